Mutation testing
================

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each row is a
one-line fault in a unit's RTL, and the test named in the row must fail when
the fault is present. That test is a unit testbench, or for row m33 a
top-level test. A fault is applied only to a copy of the tree
in the build folder, never to ``rtl/``, and no part of the product can switch
it on.

Running the mutants
-------------------

``make mutants`` runs ``sh dv/mutants/run.sh`` from the repository root. For
every selected row the runner copies ``rtl/`` and ``dv/`` into
``build/mutants/<id>/tree``, replaces the row's line there, and runs the
row's test inside the copy. A unit name as the test runs ``dv/run_unit.sh`` on
that unit testbench. A name of the form ``<suite>/<test>`` (for example
``dir-st/snoop_commit_cycle``) builds that top-level suite with
``dv/run_suite.sh`` and runs only the named test. The runner takes four rows
at a time, and ``make mutants`` a quarter of the cores (``MUTANT_PARALLEL``).
Without arguments the runner takes the rows whose test is listed in
``dv/mutants/enabled.lst``. You can also name rows (``run.sh m03 m17``), take
every row (``run.sh all``), or show the changed lines without building
(``run.sh -n``).

A unit test, or a top-level test in its ``<suite>/<test>`` form, is listed in
``enabled.lst`` once it passes, and from then on its rows run in CI. The runner
closes with ``N killed, N survived`` and exits nonzero when a selected row
survives without a waiver, times out, does not build, or has lost its line. The
status column of the table records the result of the last full run.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - ``KILLED``
     - The test failed. A failed check, an assertion and the testbench's own
       cycle watchdog all count.
   * - ``SURVIVED``
     - The test passed with the fault in place.
   * - ``WAIVED``
     - The test passed, and the row's status in the table is ``WAIVED``. This
       does not fail the run.
   * - ``TIMEOUT``
     - The simulation reached its wall-clock limit. This is not a kill.
   * - ``NOBUILD``
     - The copy did not build. This is not a kill, and the row must leave the
       table.
   * - ``GONE``
     - The old text is no longer in the file. The row must leave the table.
   * - ``NORESULT``
     - The log holds no verdict line of the test. This fails the run.

The runner compiles the testbench C++ at ``-O0`` (``MUTANT_MAKEFLAGS``), which
roughly halves each build. The Verilator options, the testbench and its
closing-line check are those of ``dv/run_unit.sh``. Only the simulation runs
under ``MUTANT_TIMEOUT``. The build of a copy has no limit of its own, so a
loaded machine slows it down but cannot turn it into a time-out. Each verdict
line gives the build and test seconds of its row.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``MUTANT_BUILD``
     - ``build/mutants``
     - Build folder for the copies and logs
   * - ``MUTANT_PARALLEL``
     - 4
     - Rows run at the same time
   * - ``MUTANT_TIMEOUT``
     - 1200
     - Wall-clock limit of the simulation of one row in seconds
   * - ``MUTANT_KEEP``
     - empty
     - Keeps the copies of killed rows when set
   * - ``MUTANT_MAKEFLAGS``
     - ``OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0``
     - Make variables for the C++ build

How the lines are drawn
-----------------------

``sh dv/mutants/draw.sh`` lists the candidate lines of every unit file, draws
15 control and 15 data lines with ``shuf``, and picks a fault for each. The
draw is reproducible because the random source of ``shuf`` is expanded from a
fixed seed (``ribadeo-htm-mutants``) by hashing it with a counter in
``sha256sum``. The draw reads the RTL, so it repeats only on the tree that it
was made from.

A candidate is a statement line of a module body: an assignment, an ``if`` or
``else if`` condition, or a case item that assigns. Declarations, port lists,
instances, loop headers, comments, blank lines, lines that hold only
``begin``, ``end`` or a case label, and the sinks of unused signals are
skipped. Checker files in ``rtl/sva/`` and the tops are not drawn from.

A condition is always control. An assignment is classed by the name of its
target, split at underscores after the suffixes ``reg``, ``next``, ``comb``,
``mem``, ``vec``, ``q`` and ``d`` are removed. It is data when the last word
names a value (for example ``addr``, ``line``, ``set``, ``tag``, ``data``,
``be``, ``mask``, ``id``, ``code``, ``op``, ``hart``). Otherwise it is control
when any word names a valid, ready, state, enable, grant, select, counter or
flag (for example ``valid``, ``ready``, ``state``, ``phase``, ``gnt``,
``pick``, ``ptr``, ``count``, ``hit``, ``req``, ``ack``, ``abort``,
``dirty``). Everything else is data. The full word lists are in the script.

The operator of a row is chosen from the line text and the seed. A hash of
both selects a starting operator in the list below, and the first operator
from there on that applies to the line is used. Only the expression is
changed, that is the part after the assignment or the condition of an ``if``.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``cond-invert``
     - Negates the condition of an ``if``
   * - ``and-or``
     - Swaps the first ``&&`` and ``||``
   * - ``eq-ne``
     - Swaps the first ``==`` and ``!=``
   * - ``const-flip``
     - Swaps the first ``1'b0`` and ``1'b1``
   * - ``drop-term``
     - Removes the first simple operand after a ``+``, ``|`` or ``^``
   * - ``off-by-one``
     - Moves a literal compared with ``==`` or ``!=`` by one, or turns ``<``
       into ``<=`` (and back, likewise for ``>``) against a constant
   * - ``mux-swap``
     - Swaps the two arms of the only ``?:`` on the line
   * - ``reset-value``
     - In a reset branch, turns a zero reset value into one, flips a bit
       value, or inverts any other value
   * - ``bit-and-or``
     - Swaps the first binary ``&`` and ``|``
   * - ``negate-rhs``
     - Inverts the whole right-hand side

The table is committed before any row is run. A row leaves the table only
when it does not build or its line is gone. Running ``draw.sh`` again then
tops each class up to 15 with new rows, numbered after the highest id so far
and drawn with the seed extended by that id. A later draw never changes an
existing row.

Results
-------

The table below holds every row with its result from the last full run. The
old and new text of each row is in ``mutants.tsv``. Line numbers refer to the
tree the row was drawn from. When a line has moved since, the runner uses the
nearest line with the same text. Rows m08 and m13 are the exceptions,
because their text occurs more than once in the file and the nearest copy is
not the one where the row was drawn. The line of m08 was moved to the copy
for the wait phase of the MSHR entry, and that of m13 to the reset of the
captured abort events of rbh_csr (``g_hart``). Both rows were run alone on
the moved lines with ``COVERAGE=0`` and were killed (m08 by the rbh_mshr unit
test in 13 s, m13 by the rbh_csr unit test in 3 s).

Rows m10, m26 and m31 of this table, and t10, t11 and t12 of the top-level
table, were drawn in ``rtl/rbh_arrays.v``. Their lines moved with the tag
RAMs, line state and R and W bits into ``rtl/rbh_arrays_tag.v`` when the
data banks became a module of their own. The rows keep their old and new
text and now name the new file and the line that holds the text on the
shipped tree.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Class
     - Operator
     - Test
     - Result
   * - m01
     - ``rtl/rbh_mshr_entry.v:481``
     - control
     - reset-value
     - rbh_mshr
     - survived, waived
   * - m02
     - ``rtl/rbh_mshr.v:564``
     - control
     - negate-rhs
     - rbh_mshr
     - killed
   * - m03
     - ``rtl/rbh_mshr_entry.v:212``
     - control
     - cond-invert
     - rbh_mshr
     - killed
   * - m04
     - ``rtl/rbh_mshr_alloc.v:203``
     - control
     - const-flip
     - rbh_mshr
     - killed
   * - m05
     - ``rtl/rbh_stpipe.v:586``
     - control
     - negate-rhs
     - rbh_stpipe
     - killed
   * - m06
     - ``rtl/rbh_csr.v:217``
     - control
     - bit-and-or
     - rbh_csr
     - killed
   * - m07
     - ``rtl/rbh_victim.v:92``
     - control
     - cond-invert
     - rbh_victim
     - killed
   * - m08
     - ``rtl/rbh_mshr_entry.v:425``
     - control
     - cond-invert
     - rbh_mshr
     - killed
   * - m09
     - ``rtl/rbh_txctl.v:231``
     - control
     - negate-rhs
     - rbh_txctl
     - killed
   * - m10
     - ``rtl/rbh_arrays_tag.v:448``
     - control
     - bit-and-or
     - rbh_arrays
     - killed
   * - m11
     - ``rtl/rbh_ld_replayq.v:69``
     - control
     - cond-invert
     - rbh_ldpipe
     - killed
   * - m12
     - ``rtl/rbh_mshr_entry.v:286``
     - control
     - const-flip
     - rbh_mshr
     - killed
   * - m13
     - ``rtl/rbh_csr.v:277``
     - control
     - cond-invert
     - rbh_csr
     - killed
   * - m15
     - ``rtl/rbh_st_port.v:278``
     - control
     - negate-rhs
     - rbh_stpipe
     - killed
   * - m17
     - ``rtl/rbh_mshr_entry.v:479``
     - data
     - reset-value
     - rbh_mshr
     - survived, waived
   * - m18
     - ``rtl/rbh_mshr_entry.v:409``
     - data
     - negate-rhs
     - rbh_mshr
     - killed
   * - m19
     - ``rtl/rbh_ldpipe.v:519``
     - data
     - negate-rhs
     - rbh_ldpipe
     - killed
   * - m20
     - ``rtl/rbh_wbuf.v:117``
     - data
     - and-or
     - rbh_mshr
     - killed
   * - m21
     - ``rtl/rbh_wbuf.v:260``
     - data
     - negate-rhs
     - rbh_mshr
     - killed
   * - m23
     - ``rtl/rbh_wbuf.v:270``
     - data
     - negate-rhs
     - rbh_mshr
     - killed
   * - m24
     - ``rtl/rbh_snoop.v:652``
     - data
     - const-flip
     - rbh_snoop
     - killed
   * - m25
     - ``rtl/rbh_ldpipe.v:457``
     - data
     - negate-rhs
     - rbh_ldpipe
     - killed
   * - m26
     - ``rtl/rbh_arrays_tag.v:263``
     - data
     - negate-rhs
     - rbh_arrays
     - killed
   * - m27
     - ``rtl/rbh_snoop.v:584``
     - data
     - negate-rhs
     - rbh_snoop
     - killed
   * - m28
     - ``rtl/rbh_wbuf.v:293``
     - data
     - negate-rhs
     - rbh_mshr
     - killed
   * - m29
     - ``rtl/rbh_ldpipe.v:391``
     - data
     - negate-rhs
     - rbh_ldpipe
     - killed
   * - m30
     - ``rtl/rbh_stpipe.v:593``
     - data
     - negate-rhs
     - rbh_stpipe
     - killed
   * - m31
     - ``rtl/rbh_arrays_tag.v:265``
     - data
     - negate-rhs
     - rbh_arrays
     - killed
   * - m32
     - ``rtl/rbh_coh.v:169``
     - control
     - bit-and-or
     - rbh_coh
     - killed
   * - m33
     - ``rtl/rbh_stpipe.v:722``
     - data
     - negate-rhs
     - dir-smt2/smt2_skid_order
     - killed

Rows m14 and m16 lost their lines when the store pipe took its port skid
register, so they left the table, and the draw script added m32 (control) and
m33 (data). Row m33 inverts the skid flag that S2 carries, which only acts in
the two-hart build, because the one-hart pipe has no skid register and the
flag is always low there. The one-hart unit testbench passed with it, so the
row names the two-hart directed test ``smt2_skid_order``, which kills it.
Row m22 had lost its line to the change of the load pipe's store check, so it
left the table earlier, and m31 took its place.

All 30 rows ran in ``make mutants`` in the ``.ci/run`` of 844a317 and in the
run of the test command on 06cfd2a (a commit of a branch whose history did
not enter this repository), both on the RTL before the snoop forwarding of
the shipped tree. Each time 28 were killed, and m01 and m17
survived and are waived.

Row m02 sets the request round-robin pointer of ``rbh_mshr`` to the inverse of
the entry just staged, so a request whose staging is cancelled by a write-back
buffer hit can be picked again ahead of other waiting entries. Every request
still goes out correctly, so it first survived. The MSHR unit testbench now
keeps one entry's request cancelled by ``wbq_hit`` while every other entry
waits, and checks that each waiting request is sent within ``2 * MSHRS``
cycles (test ``test_request_fairness``), which kills the row.

Waivers
-------

Two survivors are waived, which is the limit for the table. Both change the
reset value of a register that every allocation overwrites, so the change is
visible only on an output whose valid is low.

.. list-table::
   :header-rows: 1

   * - Row
     - Reason
   * - m01
     - ``unique_reg`` of an MSHR entry is cleared when the entry is created.
       Until then it reaches only ``granted_unique``, which ``rbh_mshr_rfb``
       forwards as ``fill_upd_unique`` for the entry being filled, and
       ``rbh_arrays`` uses that bit only with ``fill_upd_valid``. A fill is
       only ever for an entry that waits for data.
   * - m17
     - ``op_reg`` of an MSHR entry is written with ReadShared, ReadUnique or
       Upgrade when the entry is created. Until then it reaches only
       ``mreq_op``, which ``rbh_coh`` takes only with ``mreq_valid``, and a
       request is staged only for an entry in its request phase.

Top-level mutants
-----------------

The rows of ``dv/mutants/mutants_top.tsv`` are a second set of deliberate
test bugs. They sit in the logic where cache bugs are most likely to hide,
and each is run against the system testbench and the directed testbench of
the top instead of a unit testbench. The table has the columns of
``mutants.tsv``, and its ids start with ``t``.

Drawing the rows
~~~~~~~~~~~~~~~~

``dv/mutants/areas_top.lst`` lists the files of eight areas and, for each
file, a pattern of signal names. Only candidate lines whose code matches the
pattern of their file are drawn.

.. list-table::
   :header-rows: 1

   * - Area
     - Files
     - Logic
   * - ``load``
     - ``rbh_ldpipe.v``, ``rbh_ld_replayq.v``
     - Store checks, discard and replay of the load pipe
   * - ``skid``
     - ``rbh_skid.v``
     - Port skid register
   * - ``store``
     - ``rbh_stpipe.v``
     - Kill, drop, store checks and write-set update of the store pipe
   * - ``rwbits``
     - ``rbh_arrays_tag.v``
     - Setting and clearing of the read and write bits
   * - ``snoop``
     - ``rbh_snoop.v``, ``rbh_sig.v``
     - Conflict detection and the signature query
   * - ``order``
     - ``rbh_wbuf.v``, ``rbh_mshr.v``
     - Same-line ordering of the write-back buffer and the MSHRs
   * - ``abort``
     - ``rbh_txctl.v``, ``rbh_mshr_entry.v``, ``rbh_mshr_wake.v``
     - Abort discard of the sequencer and the MSHRs
   * - ``credit``
     - ``rbh_coh.v``, ``rbh_credit.v``
     - Credit counting of the coherence port

The set was drawn with this command, which draws every area on its own, one
data line first and then two control lines. An area with no data line
(``credit``) takes three control lines.

.. code-block:: sh

   MUTANT_AREAS=dv/mutants/areas_top.lst MUTANT_TABLE=dv/mutants/mutants_top.tsv \
   MUTANT_SEED=ribadeo-htm-mutants-top MUTANT_PREFIX=t MUTANT_CONTROL=2 MUTANT_DATA=1 \
   sh dv/mutants/draw.sh

Lines, classes and operators are found as for the unit set. A line inside
a two-hart generate block (``if (NUM_HARTS > 1)`` or ``if (STORE_QUERY)``)
runs on rbh_top_smt2, and so does every line of ``rbh_skid.v``, which only
the two-hart pipes instantiate. Every other line runs on rbh_top_st. The
test column holds the top and the area (for example ``st:load``).

Running the rows
~~~~~~~~~~~~~~~~

``make mutants-top`` runs every row of the table, and ``make mutants-top
MUTANTS_TOP="t01 t04"`` runs the rows you name. ``make mutants-top
MUTANTS_TOP=ci`` runs rows t01, t08, t10, t11, t12, t14, t15, t18, t20, t22 and
t23 on ``tb-st`` alone, and CI runs it after the test build of tb st. These are
the rows that ``random_mixed`` kills on its own and whose fault changes only a
few generated files. Rows t09, t21 and t24 are killed by ``random_mixed`` too,
but their copies compile most files again, so they are left out of the CI set.
The runner first checks the unmutated tree. It copies the tree to
``<build>/base-<suite>`` and runs every area test of each suite that the rows
need, and no row is run when one of these tests fails. For each row the runner
then copies the tree, applies the fault and builds the suites that
``dv/mutants/tests_top.lst`` lists for the area, with each suite's test list in
the copy cut down to the area's tests. The system testbench runs first with
``random_mixed`` at seed 1, and then the directed testbench runs the area's
directed tests. The first failing test kills the row. The suite stops there
(``STOP_ON_FAIL``), and the directed suite is not built for a row that the
system testbench has killed. A failed check, an assertion and the cycle
watchdog of the testbench count as a kill. A build error (``NOBUILD``) and the
wall-clock limit of a test (``TIMEOUT``) do not. Known failures are not used as
area tests.

The copies are built through ``ccache`` when it is installed, with the flags
of the top-level test builds (see Verification flow, section Build time), so
a copy takes from the cache every file that its fault leaves unchanged. A
fault that makes a variable constant or unused, such as a flipped tie-off,
removes it from the model's root header, which every file includes, so such
a row compiles most files again. Every copy sits at the same depth below the
build folder, which is the base directory of the cache.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``MUTANTS_TOP``
     - ``all``
     - Rows that ``make mutants-top`` runs, ``all``, ``ci`` or a list of ids
   * - ``MUTANT_AREA_TESTS``
     - ``dv/mutants/tests_top.lst``
     - Tests of each area, as ``<area> <suite> <test> <seed>``
   * - ``MUTANT_SUITES``
     - empty
     - Suites to run, for example ``tb-st``, every suite of the area when empty
   * - ``MUTANT_BASE``
     - 1
     - Set to 0 to skip the check of the unmutated tree
   * - ``MUTANT_DFG``
     - 0
     - Set to 1 to build the copies with DFG on
   * - ``MUTANT_CCACHE``
     - ``<build>/ccache`` when ``ccache`` is installed
     - Compiler cache of the top-level builds, and under make the cache of
       the Makefile. An empty value builds without it.

Each suite of a row logs its compiles (``ccache-<suite>.log`` in the row's
folder), and the run log closes that suite with a line ``compiler cache N
hits, N misses``.

Top-level results
~~~~~~~~~~~~~~~~~

Every row has run on the tree of 2a70170, whose RTL is that of b42c6e9, in
two runs of ``make mutants-top`` that followed each other in one build
folder:

- ``make mutants-top MUTANTS_TOP="t17 t03 t13 t19 t20 t21 t04 t05 t06
  t16"``. Its check of the unmutated tree ran every area test of the four
  suites (1 test on tb st, 1 on tb smt2, 55 on dir st and 9 on dir smt2), and
  all of them passed.
- ``make mutants-top MUTANT_BASE=0`` with the other 14 rows.

Together they run every row once with one check of the unmutated tree, as
``make mutants-top`` does. Both ran two rows at a time (``MUTANT_PARALLEL=2``)
with the runner of 2a70170, which builds each copy at ``-O0`` with DFG off,
without coverage and without precompiled headers. The compiler cache already
held the unmutated builds of all four suites from earlier checks with the same
RTL. The line numbers of the table are those of 2a70170. Rows t07, t08 and
t09 moved with the store pipe changes since ab9821a and keep their text. The
killing test is given as ``<suite>/<test>``, and every test ran at seed 1.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Old
     - New
     - Verdict
     - Killing test
   * - t01
     - rbh_ld_replayq
     - ``rtl/rbh_ld_replayq.v:141``
     - ``hart_mem[tail_reg] <= push_hart_oh;``
     - ``hart_mem[tail_reg] <= ~(push_hart_oh);``
     - killed
     - ``tb-st/random_mixed``
   * - t02
     - rbh_ld_replayq
     - ``rtl/rbh_ld_replayq.v:151``
     - ``end else if (do_push && tail_reg == g) begin``
     - ``end else if (!(do_push && tail_reg == g)) begin``
     - killed
     - ``dir-st/held_load_pair_order``
   * - t03
     - rbh_ld_replayq
     - ``rtl/rbh_ld_replayq.v:152``
     - ``hold_reg[g] <= push_hold;``
     - ``hold_reg[g] <= ~(push_hold);``
     - killed
     - ``dir-st/held_load_pair_order``
   * - t04
     - rbh_skid
     - ``rtl/lib/rbh_skid.v:31``
     - ``assign data  = {WIDTH{valid_reg}} & data_reg;``
     - ``assign data  = {WIDTH{valid_reg}} | data_reg;``
     - killed
     - ``tb-smt2/random_mixed``
   * - t05
     - rbh_skid
     - ``rtl/lib/rbh_skid.v:19``
     - ``valid_reg <= 1'b0;``
     - ``valid_reg <= 1'b1;``
     - killed
     - ``dir-smt2/smt2_skid_order``
   * - t06
     - rbh_skid
     - ``rtl/lib/rbh_skid.v:21``
     - ``valid_reg <= load;``
     - ``valid_reg <= ~(load);``
     - killed
     - ``tb-smt2/random_mixed``
   * - t07
     - rbh_stpipe
     - ``rtl/rbh_stpipe.v:555``
     - ``s1_late_reg  <= port_skid_valid;``
     - ``s1_late_reg  <= ~(port_skid_valid);``
     - survived, equivalent
     -
   * - t08
     - rbh_st_port
     - ``rtl/rbh_st_port.v:178``
     - ``assign skid_drop       = 1'b0;``
     - ``assign skid_drop       = 1'b1;``
     - killed
     - ``tb-st/random_mixed``
   * - t09
     - rbh_stpipe
     - ``rtl/rbh_stpipe.v:411``
     - ``assign match_xw = 1'b0;``
     - ``assign match_xw = 1'b1;``
     - killed
     - ``tb-st/random_mixed``
   * - t10
     - rbh_arrays_tag
     - ``rtl/rbh_arrays_tag.v:630``
     - ``assign snp_st_r      = snp_r_or;``
     - ``assign snp_st_r      = ~(snp_r_or);``
     - killed
     - ``tb-st/random_mixed``
   * - t11
     - rbh_arrays_tag
     - ``rtl/rbh_arrays_tag.v:418``
     - ``if (st_upd_wset[hart]) begin``
     - ``if (!(st_upd_wset[hart])) begin``
     - killed
     - ``tb-st/random_mixed``
   * - t12
     - rbh_arrays_tag
     - ``rtl/rbh_arrays_tag.v:459``
     - ``dirty_next = dirty_next & ~dropped;``
     - ``dirty_next = dirty_next | ~dropped;``
     - killed
     - ``tb-st/random_mixed``
   * - t13
     - rbh_sig
     - ``rtl/rbh_sig.v:126``
     - ``bits_next = bits_reg | ({SIG_BITS{ins_valid}} & ins_mask);``
     - ``bits_next = bits_reg & ({SIG_BITS{ins_valid}} & ins_mask);``
     - killed
     - ``dir-st/snoop_signature_shared``
   * - t14
     - rbh_snoop
     - ``rtl/rbh_snoop.v:237``
     - ``way_match[i] = snp_st_valid[i] & (snp_tag_rdata[i*TAG_W+:TAG_W] == p2_tag);``
     - ``way_match[i] = snp_st_valid[i] | (snp_tag_rdata[i*TAG_W+:TAG_W] == p2_tag);``
     - killed
     - ``tb-st/random_mixed``
   * - t15
     - rbh_snoop
     - ``rtl/rbh_snoop.v:275``
     - ``assign w_live       = |(w_hit & live);``
     - ``assign w_live       = |(w_hit | live);``
     - killed
     - ``tb-st/random_mixed``
   * - t16
     - rbh_wbuf
     - ``rtl/rbh_wbuf.v:213``
     - ``stale_reg      <= {WBUF{1'b0}};``
     - ``stale_reg      <= {WBUF{1'b1}};``
     - survived, equivalent
     -
   * - t17
     - rbh_wbuf
     - ``rtl/rbh_wbuf.v:264``
     - ``older_reg[i*WBUF+:WBUF] <= (ev_match & ~release_vec) | cc_same;``
     - ``older_reg[i*WBUF+:WBUF] <= (ev_match & ~release_vec);``
     - survived
     -
   * - t18
     - rbh_wbuf
     - ``rtl/rbh_wbuf.v:313``
     - ``assign wsq_hit = |snoop_hit;``
     - ``assign wsq_hit = ~(|snoop_hit);``
     - killed
     - ``tb-st/random_mixed``
   * - t19
     - rbh_mshr_wake
     - ``rtl/rbh_mshr_wake.v:94``
     - ``st_cut = 1'b1;``
     - ``st_cut = 1'b0;``
     - killed
     - ``dir-st/woken_store_abort``
   * - t20
     - rbh_mshr_entry
     - ``rtl/rbh_mshr_entry.v:541``
     - ``fly_reg      <= {SLOTS{1'b0}};``
     - ``fly_reg      <= {SLOTS{1'b1}};``
     - killed
     - ``tb-st/random_mixed``
   * - t21
     - rbh_mshr_entry
     - ``rtl/rbh_mshr_entry.v:205``
     - ``if (slot_hart[k] == h[0] && abort_point[h] && slot_tx[k]) begin``
     - ``if (!(slot_hart[k] == h[0] && abort_point[h] && slot_tx[k])) begin``
     - killed
     - ``tb-st/random_mixed``
   * - t22
     - rbh_credit
     - ``rtl/lib/rbh_credit.v:17``
     - ``count_reg <= {CNT_W{1'b0}};``
     - ``count_reg <= ~({CNT_W{1'b0}});``
     - killed
     - ``tb-st/random_mixed``
   * - t23
     - rbh_coh
     - ``rtl/rbh_coh.v:215``
     - ``assign mack_ready = rsp_avail & rsp_pick_ack;``
     - ``assign mack_ready = rsp_avail | rsp_pick_ack;``
     - killed
     - ``tb-st/random_mixed``
   * - t24
     - rbh_coh
     - ``rtl/rbh_coh.v:256``
     - ``assign dat_fire = dat_avail & (sdat_valid | wdat_valid);``
     - ``assign dat_fire = dat_avail & (sdat_valid);``
     - killed
     - ``tb-st/random_mixed``


Of the 24 rows, 21 are killed, 16 of them by ``random_mixed``. Rows t07 and
t16 survived and are equivalent, and row t17 survived, so ``make
mutants-top`` fails on t17. Row t19 had not run before, survived the runs
above, and is killed by the new test ``woken_store_abort``. On the older
tree of eeab5a1 row t03 was killed by ``held_store_order``, which it now
passes, and it is killed by ``held_load_pair_order``.

Row t02 keeps the hold mask of a replay-queue entry unchanged when a load is
pushed into it, and loads the mask being pushed into every other entry in
every cycle. A queued load then carries the mask of whatever load was last
in L2, so it can treat a younger held store as older, or an older one as
younger. It survived ``random_mixed`` and ``held_store_order``, which
replay a single load. The directed test ``held_load_pair_order`` replays two
loads of one doubleword, because the line's MSHR has no free slot, with a
younger store to that doubleword held between them. It checks both load
values against the core model for 30 timings of the store, the second load
and the refill, and it kills the row.

Row t07 is equivalent on rbh_top_st. The argument was first made on the tree
of ab9821a. It was checked again by reading the RTL of 4a757da, which is
that of 91c56fd, following every reader of the two registers through
``rbh_stpipe``, ``rbh_st_port``, ``rbh_st_hold``, ``rbh_ldpipe``,
``rbh_txctl`` and ``rbh_mshr_entry``. The one-hart store port and load port
tie ``port_skid_valid`` low, so the fault holds ``s1_late_reg`` high from the
first cycle after reset and ``s2_late_reg`` from the second, while the
unmutated registers stay low. They reach these signals:

- ``stblk_direct`` is read by the load pipe only as ``l2_late_reg &
  stblk_direct``. ``l2_late_reg`` follows the load port's own
  ``port_skid_valid`` and stays low in the one-hart build, and it is also
  ``ldchk_late``, so the term ``!(ldchk_late && !s2_late_reg)`` of the store
  check is true with and without the fault.
- ``push_pair`` and ``line_late`` of ``rbh_st_hold`` reach only
  ``line_order``, where they are ORed with ``hart_reg == push_hart``. With one
  hart both are 0 (``RBH_HART_W`` is 1, and every store is hart 0), so that
  term is always true.
- ``st_late_only`` reaches ``rbh_txctl`` only through ``late_next``, which
  also needs ``commit_age_reg[1]``, two cycles after an outermost TCOMMIT was
  accepted, and no MSHR-parked transactional store (``mshr_tx_busy``). The
  port hold closes the store port from the cycle after that TCOMMIT, and S0,
  S1 and S2 never stall, so a port store is in S2 or later by then. A
  transactional store in S1 is therefore a retried held store, whose entry
  stays present and keeps ``hold_tx_busy`` high until it leaves S2, or a store
  woken by an MSHR, whose slot stays live and keeps ``mshr_tx_busy`` high
  until its outcome returns from S3. Either one keeps ``late_next`` low.
- ``st_late_now`` is read only together with ``late_reg``, which stays low
  because ``late_next`` does.

No eqy run was made for the row. The third point was put to PDR on the formal
harness at proof size, as an assertion that the mutated ``st_late_only``
never meets the other terms of ``late_next`` in the unmutated design. The run
reached frame 4 and stopped at its 40-minute limit without a result, so the
waiver rests on the reading above.

The row runs on rbh_top_st only, like every row of its area.

Row t16 is equivalent. ``stale_reg`` of the write-back buffer is read only
together with ``valid_reg`` of the same entry. ``valid_reg`` is set only when
``cc_take`` or ``ev_take`` allocates the entry, and both write ``stale_reg``
in that cycle, so its reset value never reaches an output.

Rows t07 and t16 have the status ``WAIVED`` in the table, so that the runner
reports them without failing.

Row t17 drops ``cc_same`` from the order of a new eviction entry of the
write-back buffer. That term orders an eviction behind a clean copy of the
same line only when both enter the buffer in one cycle. The directed test
``clean_copy_eviction_order`` was written for this case from the interface
specification. It leaves line X, dirty before TBEGIN, as the only victim of
its set, because the seven other ways hold write-set lines. The home holds
back seven write-back acknowledgments, so one entry stays free and the
eviction of a miss on the set waits for a second one. The test then presents
the first transactional store to X and releases the acknowledgments from 8
cycles before to 10 cycles after it, one run for each distance. A last run
pushes the clean copy of X, commits, and evicts X while the home still holds
back the clean copy's acknowledgment. In every run the test checks that a
WriteBackKeep of X reaches the home ahead of any WriteBackRelease of X, that
each write-back carries the data of the reference model, and memory at the
end. It also reads the cycles in which the two entries are allocated from
the buffer's ports and reports how close they came.

The test passes on the unmutated tree of both builds, and it does not kill
t17, because it does not produce the cycle. In every run of the sweep the
store waited at the port until the eviction had entered the buffer and was
accepted 3 cycles later, so its S2 cycle, in which a clean copy is pushed,
came 5 cycles after the eviction, and it found X gone and missed. In the last
run the clean copy entered the buffer 26 cycles before the eviction, and
both WriteBacks of X were open at the home together. The sweep alone ran as
an area test of t17 in the runs above. The whole test, with the last run,
ran on c7cdbb8 against t17 alone (``make mutants-top MUTANTS_TOP=t17
MUTANT_SUITES=dir-st`` with a ``MUTANT_AREA_TESTS`` list that holds only this
test), and all 3,310 of its checks passed with the fault in place.

The cycle was then searched for at proof size. The task ``cover_order`` of
``make formal`` (Formal proofs, section Clean copy and eviction of one line)
covers it from the legal start states of the harness, with an unconstrained
snoop source. In the run of 347195b the cover point was not reached within the
task's depth of 18 cycles. A separate ``bmc3`` run of the same harness, with
the cover point turned into an assertion that the case never happens, found
no such cycle up to a depth of 23.

Reading the RTL of 4a757da explains why the directed test cannot reach the
cycle, and it closes the path that an earlier reading left open through a
held store:

- A clean copy is pushed only in the S2 cycle in which its store performs.
- An eviction waits in the last stage of the MSHR allocation until the buffer
  can take it. In each of those cycles, and in the cycle in which it enters, a
  store in S2 on its line cancels it (``e_cancel`` in ``rbh_mshr_alloc``).
  Port stores and retried held stores take part in that check, so neither can
  push a clean copy in the cycle in which an eviction of its line enters.
- A store woken by an MSHR does not take part, but it works on the line of its
  own entry. The entry holds its way from allocation, or from creation for an
  Upgrade, until it is idle again after its last woken store has returned from
  S3, and victim choice excludes the ways of held entries.

This reading is not a proof. PDR (``abc scorr; dc2; pdr``) on the same
assertion ran for 80 minutes on one core and reached frame 9 with neither a
proof nor a counterexample. No directed test was added, because there is no
trace to build one from, and without a proof the row cannot be waived. Row
t17 therefore stays a survivor and ``cover_order`` a known failure.

The first two points of the reading, and the part of the third that holds a
woken store to the line of its own entry in its wake-up phase, are now proved
for every depth by the task ``woken_store`` of ``make formal`` (Formal proofs,
section Clean copy and eviction of one line). The step that a held entry's
line is never the line of a waiting eviction is not proved, so the reading
still does not waive the row.

Row t19 stops the store wake-up register of the MSHRs from dropping a
transactional store that waits there (``wks_ready`` low) at the abort point
of its hart. It passed ``random_mixed`` and the ten directed tests of
``abort`` in the runs above. The directed test ``woken_store_abort`` was
written for it. A transactional store to an absent line waits in an MSHR, and
its refill is released inside a stream of plain partial stores to one bank,
which keeps the store pipe from taking the woken store at once. TABORT is
presented from 2 cycles before to 24 cycles after the refill, one run for
each distance. The test checks that the store is never answered after the
abort event, that plain loads of the line after TACK return the data of the
reference model, and memory at the end. It passes on the unmutated tree of
both builds. It ran on f471765 against t19 alone (``make mutants-top
MUTANTS_TOP=t19 MUTANT_SUITES=dir-st MUTANT_BASE=0`` with a
``MUTANT_AREA_TESTS`` list that holds only this test), where the assertion
``a_no_store_wake_after_abort`` of the MSHR checker failed in the run with
TABORT 6 cycles after the refill, so the test kills the row.

Build and run cost
~~~~~~~~~~~~~~~~~~

The runs on 2a70170 used cores 2 to 5 of an eight-core machine, which they
shared with other builds at a load average of 8 to 12. Each copy was built
with one compile job and ran one test at a time.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - Empty-cache build of tb st, tb smt2, dir st and dir smt2, two at a time
     - 622 s, 620 s, 586 s and 723 s
   * - Check of the unmutated tree on a warm cache (four builds of 35 s to
       69 s, then 66 tests)
     - 547 s
   * - Warm-cache build of one suite, fault in local logic
     - 41 s to 75 s
   * - Warm-cache build of one suite, fault that rebuilds most files (t09,
       t21, t24)
     - 430 s to 503 s
   * - ``random_mixed`` at seed 1 up to its first failure
     - 0 s to 31 s
   * - Both builds and the tests of a row that reaches the directed suite,
       except t17
     - 88 s to 114 s of build, 40 s to 140 s of tests
   * - Row t17, which rebuilds most files of both suites and survives
     - 956 s of build, 78 s of tests

The first run (10 rows and the check of the unmutated tree) took 1,857 s of
wall time and 3,257 s of CPU time (3,035 s user and 222 s system). The second
run (14 rows) took 1,197 s of wall time and 1,924 s of CPU time (1,744 s user
and 180 s system). All 24 rows and the check therefore took 3,054 s of wall
time and 5,181 s of CPU time with two rows at a time on a warm cache. A run
from an empty build folder also pays the four empty-cache builds in its
check, which took 586 s to 723 s each here, instead of 35 s to 69 s. That
adds roughly 1,300 s of wall time with two at a time, an estimate that was
not measured as one run.

Row t10 alone, which ``random_mixed`` kills, took 81 s of wall time and 81 s
of CPU time (77 s user and 4 s system) on the warm cache with ``make
mutants-top MUTANTS_TOP=t10 MUTANT_SUITES=tb-st MUTANT_BASE=0``, while one
other build ran beside it. Of that, 44 s went to the build of its copy of tb
st and 37 s to ``random_mixed`` up to its first failure.

The cache starts empty in CI, so every CI run pays the first build of each
suite before its first row. On the older tree of ab9821a, ``make mutants-top
MUTANTS_TOP=ci`` from an empty build folder took 3,063 s of wall time and
826 s of CPU time (751 s user and 75 s system) with one row at a time, at a
load average of about 24. Of the wall time, 1,405 s went to the build of tb
st for the check of the unmutated tree, and 1,547 s to the seven rows.
