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
``dv/run_suite.sh`` and runs only the named test. Four rows run at a time.
Without arguments the runner takes the rows whose test is listed in
``dv/mutants/enabled.lst``. You can also name rows (``run.sh m03 m17``), take
every row (``run.sh all``), or show the changed lines without building
(``run.sh -n``).

A unit test, or a top-level test in its ``<suite>/<test>`` form, is listed in
``enabled.lst`` once it passes, and from then on its rows run in CI. The runner closes with ``N killed, N
survived`` and exits nonzero when a selected row survives without a waiver,
times out, does not build, or has lost its line. The status column of the table
records the result of the last full run.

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
nearest line with the same text. Row m08 is the exception. Its text occurs
twice in the reworked MSHR entry, and the nearest copy is the one for the
allocation and request phases, so its line number was moved to the copy for
the wait phase, where the row was drawn.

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
     - ``rtl/rbh_mshr_entry.v:379``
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
     - ``rtl/rbh_arrays.v:439``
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
     - ``rtl/rbh_csr.v:227``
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
     - ``rtl/rbh_snoop.v:521``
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
     - ``rtl/rbh_arrays.v:251``
     - data
     - negate-rhs
     - rbh_arrays
     - killed
   * - m27
     - ``rtl/rbh_snoop.v:476``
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
     - ``rtl/rbh_arrays.v:253``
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

All 30 rows ran in ``make mutants`` in the CI run of 8c232c8. 28 were killed,
and m01 and m17 survived and are waived. The mutants have not run on the
shipped RTL, whose store pipe differs from that of 8c232c8 in the port's open
decision.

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
