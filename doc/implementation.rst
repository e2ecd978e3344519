Synthesis and layout
====================

The design is implemented with the stock OpenROAD flow on ASAP7 at 384 MHz
(2,600 ps), with one clock for the controller and its coherence port. Both
``make synth`` and ``make pnr`` read the same ``syn/config.mk`` and
``syn/constraints.sdc``. The flow must be installed where ``FLOW_HOME``
points, and nothing from it is copied into the repository. The figures of
each run are given in the README under Synthesis and Layout.

Synthesis
---------

``make synth`` synthesizes each top at full size, hierarchically, with the
ABC area script, and times the netlist at the slow corner against the
384 MHz clock. The port budgets of ``syn/constraints.sdc`` are taken from the
clock pin of one of the block's own flops, which is ideal at 0 ps before a
clock tree exists. No placement is made, so the slack has no wire delay.

Setup between units is timed only here, because ``make pnr`` lays out each
unit on its own with setup budgets that do not add up across units (780 ps
on each side of a port). Each full top must therefore keep at least 10 % of
the period (260 ps) of setup slack before placement, as room for wire delay. ``syn/report.tcl`` exits with an
error when the worst setup slack at WC is below that margin, and ``make
synth`` then fails.

Hold is not timed in ``make synth``. The netlist has an ideal clock and none
of the hold buffers of layout, and the minimum port budgets compose from one
unit to the next (section Port budgets), so every path between two units is
held by the two unit layouts.

In ``make synth`` the Yosys time of rbh_top_st was 7.1 CPU minutes at 79942f6.
When the ABC area script was adopted at 008dbeb, it took 14 CPU minutes against
27 with the speed script, on the RTL of that commit. That older pair is the one
given in the comment of ``syn/config.mk``.

In ``make synth`` at 79942f6 both tops met the clock before placement with no
failing endpoint and kept the 260 ps margin. These were the worst paths
between units:

.. list-table::
   :header-rows: 1

   * - Top
     - Start
     - End
     - Setup slack
   * - rbh_top_st
     - ``rst_n``
     - store merge buffer age (``u_stpipe/u_smb/age_reg``)
     - +390.0 ps
   * - rbh_top_st
     - hart 0 abort point (``u_txctl.abort_point``)
     - MSHR entry (``spent_reg``)
     - +556.2 ps
   * - rbh_top_st
     - store pipe (``u_stpipe/stblk_dwa``)
     - MSHR entry (``op``)
     - +670.3 ps
   * - rbh_top_smt2
     - store pipe (``u_stpipe/stblk_dwa``)
     - MSHR entry (``upg_mark_reg``)
     - +302.4 ps
   * - rbh_top_smt2
     - store pipe (``u_stpipe/stblk_dwa``)
     - arrays (``rbits_reg``)
     - +393.4 ps

At 79942f6 the load-order block of the store pipe (``stblk_dwa``) set the
worst path of rbh_top_smt2, through the MSHR's check of older stores of the
hart, and kept the margin with 42 ps to spare. In ``make synth`` at bdfb003
the worst path of both tops runs from the snoop select of the arrays into the
spent slots of an MSHR entry (+429.2 ps on rbh_top_st and +369.1 ps on
rbh_top_smt2).

The store port's open register set the worst path of both tops at fc9e81e,
from ``rst_n`` and from the load pipe's check address through the S2 outcome
and the hold count (+228.0 ps on rbh_top_smt2). Its decision now reads only
flops of the store pipe and the write-back buffer's reservation room, and
counts every store in S1 and S2 and a possible port store as taking room, so
the path left the list of the worst paths. The held-store buffer has 8
entries, and the port closes when 8 (7 in the two-hart build) could be
needed, because a smaller buffer with the same conservative count halved the
store rate of two streaming harts.

The snoop used to set the worst path of both tops, from its P2 line register
through the line-state read into the PLRU (+156.6 ps on rbh_top_st at
835e45b). Three changes removed it. The snoop sends its line-state set in P1,
and ``rbh_arrays`` reads the state in P2 through a registered one-hot select.
The PLRU touches are written a cycle late, and the victim choice reads them
through the pending touches. The MSHR gates its load decisions with the
load's valid at the last gate. No snoop path is among the worst paths of
either top at 79942f6.

Layout
------

``make pnr`` places and routes the design unit by unit. One layout run can
take 40,000 cells. In ``make synth`` at bdfb003, rbh_top_st has 393,739
standard cells and rbh_top_smt2 518,211 at full size. A whole top is still
about 105,000
cells at the smallest size that works (2 sets, 2 ways, 2 MSHRs and 4
write-back entries), because the snoop, the store merge buffer, the
write-back buffer and the refill buffers hold whole lines at any size. Each
unit is therefore the design of its own run. ``UNIT=<module>`` in
``syn/config.mk`` makes the unit the design and reads it from the file list
of its top (``TOP``), and a unit with a hart count takes that of its top.

Every module of both tops but ``rbh_cache`` lies inside one unit run.
``rbh_arrays`` and the two tops hold only instances and wires, and
``rbh_cache`` holds, besides its instances, the two 64-byte multiplexers that
lay forwarded merge-buffer bytes over a line read (``g_lr_fwd``). That
multiplexer and the wiring between units are the only logic that no unit run
places, and both are timed in the full-top synthesis.

.. list-table::
   :header-rows: 1

   * - Module
     - Unit run
     - Size of the run
     - Cells after synthesis (rbh_top_st)
   * - rbh_stpipe, rbh_st_port, rbh_st_hold, rbh_st_ccq, rbh_skid
     - rbh_stpipe
     - full
     - 11,854 (ab9821a)
   * - rbh_st_smb
     - rbh_st_smb
     - full
     - 34,309 (ab9821a, in the synthesis of the whole top)
   * - rbh_wbuf
     - rbh_wbuf
     - full
     - 33,021
   * - rbh_mshr, rbh_mshr_entry, rbh_mshr_wake, rbh_mshr_rfb, rbh_mshr_alloc
     - rbh_mshr
     - 2 of 16 entries
     - 18,884
   * - rbh_arrays_bank, rbh_ram_sp
     - rbh_arrays_bank
     - full, one of the 8 banks
     - 3,748 and 8 macros (2d45fa4)
   * - rbh_arrays_tag, rbh_ram_sp
     - rbh_arrays_tag
     - 128 sets, 2 of 8 ways
     - 21,200 and 6 macros (2d45fa4)
   * - rbh_sig, rbh_h3
     - rbh_sig
     - 1,024 of 4,096 bits
     - 19,815
   * - rbh_snoop, rbh_coh_mesi
     - rbh_snoop
     - full
     - 17,224
   * - rbh_ldpipe, rbh_ld_replayq, rbh_skid
     - rbh_ldpipe
     - full
     - 4,641
   * - rbh_coh, rbh_coh_grant, rbh_credit
     - rbh_coh
     - full
     - 3,032
   * - rbh_csr
     - rbh_csr
     - full
     - 1,223
   * - rbh_txctl
     - rbh_txctl
     - full
     - 740
   * - rbh_victim
     - rbh_victim
     - full
     - 161

The cell counts are those after the synthesis step of the ``make pnr`` unit
runs, recorded at 191f9d4, except for rbh_mshr, which comes from its run on the RTL
of 4a757da, and for the two units of the arrays. A unit whose RTL has changed since can differ.

The MSHR unit is laid out at 2 entries, the size of the formal proofs. Its
detailed route at 4 entries (29,526 cells) did not finish within the time
that one run can have, and at 2 entries it routes in under two hours.

The arrays are laid out as two units, and ``rbh_arrays`` holds only their
instances. The data bank ``rbh_arrays_bank``, which ``rbh_arrays`` places
eight times, contains the RAMs of the eight ways of one bank, their address
and write-data selection and the way select of the merge-buffer and line
read data. ``rbh_arrays_tag`` contains everything else: the tag RAMs, the
line state with the R and W bits, the PLRU, every grant of the tag and data
RAMs and the choice of the load's bank among the banks' read data. The bank
is laid out at full size, because all of its logic scales with the eight
ways. It has no hart count, so its netlist is the same in both tops. The tag
unit keeps its 128 sets so that its tag RAMs stay ``fakeram7`` macros (the RAM
wrapper maps to macros at 128 sets only), and loses ways instead. The arrays
as one unit reached 29,864 cells and 22 macros at 2 ways, and their detailed
route did not converge within a run (see Layout results). The arrays at 8
ways, the signature at full size and the MSHR with 16 entries are each well
over the 40,000 cells of one run. The sizes recorded for them were
116,000 cells for the arrays and 61,000 for the signature at 191f9d4, and
about 100,000 for the MSHR at 835e45b. No make target measures these sizes,
and they have not been measured on the current RTL.

``make pnr`` lays out every unit once per top, except the data bank of the
arrays, which it lays out once, under the first top in ``TOPS``. rbh_coh and
rbh_txctl have no hart count either, so their two runs lay out the same
design. rbh_sig differs
between the tops, because the two-hart top also queries the signature for
stores.

You select the tops and units with ``TOPS`` and ``UNITS``, and the cores per
run with ``CORES``::

   make -C syn pnr TOPS=rbh_top_st UNITS="rbh_snoop rbh_ldpipe" CORES=2

The work folder of each run is ``build/syn/<top>-<unit>``. After the flow,
``syn/layout_report.tcl`` times the routed unit with extracted parasitics at
both corners, and ``syn/check_layout.py`` fails the run on a missing report
or unreadable figure, on more than 40,000 cells after synthesis, on an
unrouted net, on a router DRC violation, or on negative setup or hold slack
at either corner. ``make pnr`` fails if any unit fails.

Port budgets
~~~~~~~~~~~~

A unit is timed with the port budgets of the top. Each input and output has
780 ps of the 2,600 ps period outside it. The budgets are taken from the
clock pin of one of the unit's own flops (``-reference_pin``), because the
core, the home node and the APB master launch and capture behind a clock
tree like ours. Once the unit's tree is built, that pin's arrival is the
tree's delay at the corner being timed, so both sides of every port see the
same tree at WC and at BC. A fixed source latency on a virtual clock cannot
do this, because OpenSTA takes one value for both corners (its ``-min`` and
``-max`` latencies are the early and late values within one analysis, not
per corner).

The minimum budgets are chosen so that they compose. Every input assumes
that its data changes no sooner than 50 ps after the edge. Every output has
a minimum delay of 0 ps, so with the 50 ps clock uncertainty its data must
not change sooner than 50 ps after the edge, which is what the next unit's
input assumes. A path from a flop of one unit into a flop or macro of
another therefore meets hold when both unit layouts do, with the clock
trees of the two units taken as equal. Logic of ``rbh_cache`` between units
only adds delay. An output driven straight from a flop meets its budget with
the flop's clock-to-output delay and the output buffer that the flow
inserts.

With the earlier virtual clock of 350 ps, every output of a unit needed about
200 ps of hold buffers at BC (about 2,600 in rbh_snoop at 191f9d4). With the
reference pin, rbh_wbuf needed 125 and the MSHR 441 hold buffers after clock
tree synthesis, in the runs on the RTL of 835e45b given under Layout results.
A path from a unit input straight to a unit output has about 990 ps for its
logic and can fail setup at WC by construction.

The two units of the arrays take the same budgets on every port, including
the ports between them. Each grant of a data macro is formed in the tag unit
from its requests within the 990 ps of an input-to-output path, and in the
bank it steers the macro's address and write data from an input to the RAM
pins. The read data leaves the bank as a RAM output through at most the way
select, and the load's data passes the tag unit's bank choice, a registered
8-to-1 select, again from input to output. In the full top these paths run
through both units in one cycle, and ``make synth`` times them there.

Floorplan of the arrays
~~~~~~~~~~~~~~~~~~~~~~~

Every pin of the ``fakeram7`` macros lies on one vertical edge, on M4, and
the macro blocks M1 to M4. Where the macro placer put the 22 RAMs of the
arrays as one unit, detailed routing did not converge, so
``syn/arrays_floorplan.tcl`` places the RAMs of both array units at fixed positions as
``MACRO_PLACEMENT_TCL``, with every pin edge turned to an open channel. The
rows keep 4.32 um clear of each RAM on its left and right and 2.16 um above
and below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Macros
     - Die
     - Placement density
   * - rbh_arrays_bank
     - 128 sets, 8 ways, no hart count
     - 8 ``fakeram7_128x64``
     - 90.72 um by 120.96 um
     - 0.55
   * - rbh_arrays_tag
     - 128 sets, 2 ways, hart count of the top
     - 6 ``fakeram7_256x32``
     - 151.2 um by 151.2 um
     - 0.55

The bank's RAMs stand in two columns of four, even ways on the left and odd
ways on the right, with their pins facing a channel of 48.5 um in the middle
that holds the address, write-data and read-data selection. The die is as
high as a column with about 10 um above and below for the ports, because the
router's memory and time grow with the die. The load read data of ways 0 to
3 and the merge-buffer and load ports lie on the top edge, and the other
ports on the bottom edge.

The tag RAMs stand back to back in the middle of the tag unit's die, way 0
facing left and way 1 facing right, with the load copy at the top and the
snoop copy at the bottom. The die is square and as high as this column with
about 6 um to spare, so that roughly a third of it is left to cells. The
line state, the PLRU and the grants are placed on either side, and the ports
are placed freely on the die edges.

Layout results
~~~~~~~~~~~~~~

The results of the finished runs are in the README under Layout. Up to four
units were laid out at a time with 1 to 3 cores each, and test builds shared
the machine at low priority.

Detailed routing sets the pace and the memory. rbh_wbuf of rbh_top_st took
145 minutes, 100 of them in detailed routing, whose first pass left 8,003
violations and whose fifth left none, and its router peaked at 11.1 GB. Its
run on e497bd0, on a machine that was swapping, took 193 minutes, and its
passes left 6,383, 639, 298, 2 and no violations with the router at 11.1 GB.
rbh_arrays of rbh_top_st, with its 22 RAM macros, needs more. Its router
reached 14.0 GB, and after 108 minutes its first three passes had left
10,218, 2,724 and 2,324 violations, when it was stopped. That run used the
macro placer. With the floorplan of the arrays given above, on the RTL of
beabc1c, the arrays of both tops finish global routing with no overflow on
any layer. They use 13.9 % of the routing resources in rbh_top_st and 17.5 %
in rbh_top_smt2, with setup slacks at WC of +69.8 ps and +54.7 ps and no hold
violation. The router of rbh_top_st still passed 13 GB early in its first
pass. rbh_snoop took about 6 GB and 51 to 54 minutes, and rbh_ldpipe about
2 GB and half an hour. Beside one router of the arrays or of a 35,000-cell unit, only one router of
a unit of about 20,000 cells fits in 23 GB of memory. rbh_sig of
rbh_top_st was laid out on the RTL of 835e45b in a run of 154 minutes.

The first run of rbh_csr of rbh_top_st ended at -0.5 ps of hold slack at BC
after detailed routing, on a path from ``err_reg[2]`` back to its own input,
because the resizer repairs hold to zero on estimated parasitics. The flow
now repairs hold to 5 ps (``HOLD_SLACK_MARGIN``). A margin of 20 ps put a hold
buffer on nearly every input of rbh_coh and rbh_csr, whose inputs reach flops
through little logic, and stopped at the resizer's buffer limit. rbh_coh has
1,659 ports, which do not fit on the perimeter of a die sized for 35 %, so it
is floorplanned at 25 %. The two units of the arrays repair hold to 15 ps,
because their write data runs from the ports straight into the data pins of
the macros, and runs with the 5 ps margin ended 2.4 ps (tags) and 5.2 ps
(data bank) short there at BC after detailed routing.

rbh_sig of rbh_top_smt2 was laid out on the RTL of beabc1c in 65 minutes of
flow time, 46 of them in detailed routing, whose passes left 4,432, 518, 285
and no violations. rbh_mshr of rbh_top_st at 4 entries reached global routing
on the RTL of beabc1c with +3.1 ps of setup slack at WC, on a path from the
``abort_point`` input through an entry's slot kill and the store wake-up
choice into another entry's spent slots (``spent_reg``). The wake-up choice
no longer takes the abort point, and the flow repairs setup of this unit to
260 ps (``SETUP_SLACK_MARGIN``), so on the RTL of 75497cd it reaches global
routing with +261.1 ps at WC. Its router passed 6 GB in the first pass of
detailed routing on a machine that was swapping, and that pass took about 70
minutes.

rbh_mshr at 2 entries routed in 112 minutes in rbh_top_st and 63 minutes in
rbh_top_smt2, on the RTL of 4a757da. The first of these shared the machine
with a run of the arrays and swapped for part of the time. Its passes left
5,505, 1,205, 969, 28, 3, 3 and no violations, and its router stayed under
8 GB. The run of the arrays on the narrower die of 164.2 um, on 4a757da, used
19.4 % of the routing resources after global routing, against 13.9 % on the
wider die, and its router still grew to 16 GB in the first pass of detailed
routing, so the narrower die alone does not bring its layout within a run of
a few hours.

rbh_wbuf of rbh_top_smt2 routed on the RTL of a8a20ba in 55 minutes of flow
time with 6 threads, the largest run on the machine at the time and with only test
builds beside it. Its detailed-routing passes left 6,864, 629, 302, 4, 4 and
no violations, and its router peaked at 13.4 GB. The data bank of the arrays
routed in 27 minutes with 2 threads, 21.5 of them in detailed routing, whose
passes left 1,251, 137, 101, 7, 1, 1 and no violations with the router at
4.1 GB. The one run of the tag unit, on the RTL of 2d45fa4 with 2 threads,
had 21,200 cells after synthesis and 22,043 after global routing, which
used 9.5 % of the routing resources with no overflow and left +111.2 ps of
estimated setup slack at WC. Its first detailed-routing pass stood at 2,738
violations at 70 % with the router at 9.3 GB when the run was stopped. The
grant logic of the tag unit changed after that run, and the passing run of
rbh_top_st is given in the README, section Layout.

The merge buffer rbh_st_smb of rbh_top_smt2 routed on the RTL of 0c0668b
in 126 minutes of flow time, 102 of them in detailed routing with two
threads. Its global route used 29.3 % of the routing resources (46 % of M2)
with no overflow, and the passes of the detailed route left 20,154, 6,153,
5,460, 254, 22, 1, 1 and no violations, with the router at a peak of
12.6 GB. The worst setup path after routing, +26.2 ps at WC, is the
forwarding path from the ``fwd_hart`` input to the ``fwd_data`` output, as
after global routing (+37.6 ps). The router of rbh_wbuf of rbh_top_smt2
passed 9 GB within 3 minutes of its first pass with five threads, so the two
routers could not run together. Limiting the C library to two allocation
arenas (``MALLOC_ARENA_MAX=2``) left the memory of the merge buffer's router
the same to within 1 MB at each step of its first pass as in the earlier run
of c4a26a4 without the limit, so the memory is held by the router's own data
and not lost to the allocator.

rbh_st_smb of rbh_top_st then routed on the same RTL with six threads. Its
detailed route took 36 minutes, its passes left 20,038, 5,839, 5,461, 267,
1, 1 and no violations, and its router peaked at 13.6 GB. The worst setup
path, +211.3 ps at WC, runs from an entry's valid flag to the ``smb_wdata``
output.

The store pipe is laid out as two units, rbh_stpipe and the store merge
buffer rbh_st_smb, which rbh_cache now instantiates beside it. The worst
paths of rbh_stpipe run from the tag read data of the arrays through the tag
compare of S2 into the held-store buffer's slot outputs to the load pipe, so
they use both the input and the output budget (about 990 ps for their
logic). The S2 decisions are therefore formed for every way first, and the
tag match only selects among them.

The arrays are now laid out as the data bank and the tag unit. The data
bank rbh_arrays_bank was laid out on the RTL of 2d45fa4 with two cores in 27
minutes of flow time, 21 of them in detailed routing. Global routing used
12.0 % of the routing resources with no overflow. The passes of the detailed
route left 1,251, 137, 101, 7, 1, 1 and no violations, and the router peaked
at 4.1 GB. The routed bank has 4,915 placed cells (430 um2) beside its eight
RAMs, at 32.9 % utilization.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup slack
     - Hold slack
     - Worst setup path
   * - WC
     - +980.5 ps
     - +55.7 ps
     - line-read way (``lr_way_reg``) to ``line_rdata``
   * - BC
     - +1,374.6 ps
     - +5.5 ps
     - RAM read data of way 5 to ``smb_rdata``

Gate-level simulation
---------------------

The gate-level check runs on the full-size netlists of ``make synth``.
``make gatesim`` simulates the netlist of each top in Icarus from an unknown
state, and checks that it leaves reset with every control output known and
passes the 23 checks of the gate-level test. ``GATE_TOP`` with
``make -C syn gatesim-top`` selects one top.

Its results are given in the README under Synthesis.
