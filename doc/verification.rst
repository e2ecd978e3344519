Verification flow
=================

The design is verified at two levels. Ten units have testbenches of their
own, and ``rbh_stpipe`` is also built in its two-hart form, so ``make unit``
makes eleven runs. At the top level, the system testbench (``dv/tb``) and the
directed port-level testbench (``dv/dir``) are each built once per top and
run the tests of their lists in parallel on that binary. The tests are
described in the Test plan. Every run has the bound checkers of its units
(``rtl/sva/``) on, starts from random initial state, and collects coverage.

Running the tests
-----------------

``make test`` runs the four top-level suites (``tb-st``, ``tb-smt2``,
``dir-st``, ``dir-smt2``) and the unit runs, and starts the suites first.
You can run one suite with ``make dir-smt2``, one test of it with ``make dir-smt2 ONLY=<test>``, and one
unit with ``make unit-<name>``. The test lists are ``dv/tests/tests_st.lst``
and ``dv/tests/tests_smt2.lst`` for the system testbench and
``dv/dir/tests_st.lst`` and ``dv/dir/tests_smt2.lst`` for the directed one.
Each line gives a test and its seed.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``JOBS``
     - 2
     - C++ compile jobs of one Verilator build
   * - ``PARALLEL``
     - a quarter of the cores, at least 1 and at most 4
     - Tests of one suite run at the same time
   * - ``TEST_TIMEOUT``
     - 2400 (1200 for a unit run)
     - Wall-clock limit of one test in seconds
   * - ``COVERAGE``
     - 1
     - 0 builds and runs the tests without coverage instrumentation

Every test ends with a line ``N passed, N failed``. A test with no such line,
a nonzero exit or a time-out fails. A measurement prints a line
``MEASURE <name> <measured> <target> <PASS or FAIL>``, which the runner copies
into its report.

Known failures
~~~~~~~~~~~~~~

Each line of ``dv/known_failures.lst`` names a suite, a test, unit run or
formal task, the one check whose failure it waives, and the reason. The run
of a listed test is reported as ``XFAIL``, which does not fail the suite, only
in these cases:

- The check is a ``MEASURE`` name, that measurement reads ``FAIL``, and it is
  the only failed check that the summary counts.
- The check is an assertion label, and that assertion stopped the run before
  any check failed.

A listed formal task is ``XFAIL`` only when its counterexample is in the
cycle that the line names (``cycle=19``), or when its unreached covers are
exactly those named (``unreached=reach_clean_copy_victim``). Any other
failure of a listed run fails the suite. This includes another failed check,
another counterexample cycle, a time-out, a crash, a missing summary and an
undecided proof. A listed run that passes is reported as ``XPASS`` and also
fails the suite, so that you remove its line.

The strided store rate is measured in a test of its own
(``store_strided_rate``), so that ``store_byte_burst`` keeps its data checks
and its byte-store rate outside the list. With one data byte planted wrong in
a copy of the testbench, ``store_byte_burst`` and the listed
``store_strided_rate`` each fail ``make dir-st`` and ``make tb-st``.

The APB slave has zero wait states, so ``s_apb_pready`` is tied high and a
check of it could never fail. No testbench counts it as a check. The APB
masters of the two top-level testbenches hold the access phase until
``s_apb_pready`` is high, and fail the test after 16 wait states. Every
completed access is then checked against the register map of the interface
specification: ``s_apb_pslverr`` must be high exactly for the accesses that
the map refuses, and a read that fails or that completes in reset must return
zero. In the system testbench a monitor makes this check, so it also covers
the accesses that a test drives by hand. The rbh_csr unit testbench and
checker check what the interface asks of the port in reset: a read returns
zero, ``m_irq`` stays low and nothing written is kept. The unit test ``APB
access in reset`` starts reset in the access phase of a read, while the
registers still hold written values.

The testbenches run on Verilator, whose models are two-state, so
``$isunknown`` is never true in them and they make no check for unknown
values. An unknown control output after reset is caught by ``make gatesim``,
which runs the netlist in Icarus from an unknown state.

To follow a directed test cycle by cycle, run its binary with ``+trace``.
With ``+trace_ready`` it also prints every cycle in which a presented load or
store sees ready low, and why each port closes for the next cycle.

A binary that you run without ``+verilator+coverage+file+`` writes its
coverage data beside itself (``coverage.dat``). The runners name a file in
the ``coverage`` folder of the build instead, which is the data that
``make coverage`` reads.

Build time
----------

The test command starts one make job per core (``make -j$(nproc)``) and
names ``formal`` first, so that the formal tasks start at once and the
top-level suites and unit runs fill the other job slots. Every target then
runs a quarter of the cores in parallel, at least one and at most four:
``PARALLEL`` tests of a suite, ``MUTANT_PARALLEL`` mutant rows, and
``FORMAL_JOBS`` formal tasks (2 when the quarter is one core, 3 otherwise).
``nproc`` counts only the cores that the process may use, so a run under
``taskset`` scales down with it. The Makefile takes ``CORES`` from ``nproc`` and you can set it by hand.

Each Verilator build runs ``JOBS`` compile jobs. The runners pass
``--build-jobs``, ``--output-groups 0`` and ``--verilate-jobs 1`` to
Verilator instead of ``-j``, because ``-j`` also pastes the generated C++ into
that many files and runs the passes of Verilator itself on that many
threads, which spin on a loaded machine.

Compile levels
~~~~~~~~~~~~~~

A top-level testbench is compiled one generated file per job, with the model
files at ``-Og`` and the test programs, the initialization code and the
Verilator runtime at ``-O0``. Verilator turns each test program into a
coroutine, and gcc takes many minutes to optimize one with a few hundred
suspension points, although it does little work per cycle. Files with more
than 128 ``co_await`` points therefore take the level of the slow files
(``dv/compile.mk``). The DFG optimization is off (``-fno-dfg``), for the
compiler cache described below. Unit testbenches are compiled at ``-O0``,
one generated file per job, with DFG off.

Coverage instrumentation makes the model files of a top-level testbench
about 60 % larger (165 MB of C++ against 103 MB for the rbh_top_st system
testbench), and gcc at ``-Os`` spends most of a build on them. The table
gives the CPU time (user and system) of builds and runs of the rbh_top_st
testbenches with coverage at b42c6e9 and at the checker change below
(938bc75), taken on the eight-core machine with two cores for each measurement and other
builds on the remaining cores.

.. list-table::
   :header-rows: 1

   * - Build of the rbh_top_st testbench
     - Build
     - Tests
   * - System testbench, every model file at ``-Os``, DFG on (the earlier flow)
     - 1,986 s for the build and the 56 tests together
     -
   * - System testbench, ``-Os``, no coverage
     - 395 s
     - 110 s
   * - System testbench, ``-Os``, coverage off for the testbench files only
     - 1,575 s
     - not run
   * - System testbench, every file at ``-O0``, DFG off
     - 287 s
     - 866 s
   * - Directed testbench, every file at ``-O0``, DFG off
     - 364 s
     - 1,297 s for its 88 tests
   * - Directed testbench, model files at ``-O1``
     - 505 s
     -
   * - Directed testbench, model files at ``-Og``
     - 373 s
     -

.. list-table::
   :header-rows: 1

   * - CPU time of a directed rbh_top_st test
     - ``-O0``
     - ``-Og``
     - ``-O1``
     - ``-O0``, new tag check
   * - ``measure_sig_false_conflicts``
     - 719 s
     - 224 s
     - 209 s
     - 557 s
   * - ``measure_abort_latency``
     - 173 s
     - 58 s
     - 49 s
     - 128 s
   * - ``measure_commit_latency``
     - 41 s
     - 14 s
     - 13 s
     - 31 s

At ``-Og`` a build costs about what it costs at ``-O0``, and the tests run
about as fast as at ``-O1``. Excluding the testbench files from coverage
(a Verilator configuration file with ``coverage_off``) saved little, because
nearly all of the instrumentation is in the RTL.

A profile of ``measure_sig_false_conflicts`` at ``-O0`` put about a quarter
of the time in one check of the cache checker: whether a line sits in two
ways of a set, which compared the tags of every way pair of all 128 sets in
every cycle. The checker now compares the tags of a set only in the cycle
after its valid bits or a tag of it changed, and keeps the flag of every
other set. The two forms were checked equal in every cycle after reset by a
SymbiYosys proof at 4 sets of 4 ways (k-induction), which fails when the
tag-write term is dropped. The test took 23 % to 26 % less CPU time with it
(last column).

Compiler cache
~~~~~~~~~~~~~~

When ``ccache`` is on the path, the Makefile compiles every Verilator build
through it, with the cache in ``build/ccache``. ``.ci/run`` installs it. A
mutant copy differs from the test build of its testbench in one RTL line, so
only the few generated files that the fault changes are compiled again. For
this to work, these settings are needed:

- Every build runs with ``-fno-dfg``. The DFG optimization numbers its
  temporaries across the whole model, so one changed line renames them in
  nearly every file. With DFG on, 97 of the 113 generated files of the
  rbh_mshr testbench differed after a one-line fault in ``rbh_wbuf``, and
  with DFG off, 2 of them.
- gcc writes a different precompiled header in every build. ``dv/compile.mk``
  writes a checksum of the preprocessed header beside it, and ccache hashes
  that file instead (``CCACHE_PCH_EXTSUM``). ``CCACHE_BASEDIR`` makes the
  paths inside the tree relative, so copies at other depths still hit.
- Mutant copies are built with the flags and the coverage of the test
  builds. ``make mutants`` runs the unit tests first, and ``make
  mutants-top`` in the test command waits for the system test build of
  rbh_top_st.

The main program (``dv/sim_main.cpp``) takes the class name of its model from
``dv/compile.mk``, and not from ``-CFLAGS``, which Verilator passes to every
compile. The Verilator runtime objects then compile alike in every build of
one compile level, so they are compiled once and taken from the cache after
that.

A copy of the rbh_top_st system testbench with row t01 of the top-level
table took 141 of its 142 compiles from the cache, and the row was built in
48 s and killed in 1 s. A row whose fault changes how Verilator splits the
model into files compiles most of them again (rows t09, t21 and t24 of the
top-level table, 430 s to 503 s each in the ``make mutants-top`` runs of
2a70170), so these rows stay out of CI.

Coverage
--------

``make coverage`` depends on ``make test`` and reads the coverage data of its
runs. ``dv/coverage/check.py`` merges the data of every unit and top-level
run with ``verilator_coverage`` and fails when lines or branches of the
shipped RTL fall below 90 %, or when a cover point declared in
``rtl/sva/rbh_cover.sv`` is not hit. Every exclusion in
``dv/coverage/exclude.lst`` must carry its reason. A cover point that cannot
be hit is named in ``dv/coverage/cover_exclude.lst`` with the reason, and the
check then fails if that point is hit after all. A point missing from the
coverage data counts as missed. The cover points of ``rbh_cover.sv`` are
listed in the Test plan, section Cover points.

Mutants
-------

``make mutants`` is described in Mutation testing. It builds each copy
without a time limit of its own and applies ``MUTANT_TIMEOUT`` (1,200 s) to
the simulation only. A hung mutant is killed by the cycle watchdog of its
testbench. The rows of the largest testbenches are started first.

Soak
----

``make soak`` runs the eight random tests of the system testbench on both
tops, and four more on rbh_top_smt2, seed by seed, so that a soak stopped
early has still run every test. Its default size is 4 seeds (101 to 104) of
2,000 items per core, 80 runs in all. ``SOAK_SEEDS``, ``SOAK_FIRST`` and
``SOAK_ITEMS`` change the size, and ``SOAK_TIMEOUT`` (7,200 s) limits one
run. It builds its two testbenches without coverage, with one compile job per
generated file like the test suites, and ``JOBS`` sets both the compile jobs
and the runs at a time.

.. list-table::
   :header-rows: 1

   * - Commit
     - Size
     - Runs passed
     - Runs failed
     - Wall time of the runs
   * - 4a796e2
     - 4 seeds of 2,000 items per core, both tops (the default)
     - 80
     - 0
     - 2,258 s with 7 jobs, builds included
   * - 85f2853
     - 2 seeds of 500 items per core, both tops
     - 32
     - 0
     - 1,100 s with 3 jobs
   * - 0c0668b
     - 5 seeds (1001 to 1005) of 800 items per core, both tops, as ``make soak
       JOBS=1 SOAK_ITEMS=800 SOAK_FIRST=1001 SOAK_SEEDS=3`` and then
       ``SOAK_FIRST=1004 SOAK_SEEDS=2``
     - 100
     - 0
     - 4,203 s with 1 job on one core, builds not included
   * - e1b1183
     - 20 seeds (5201 to 5220) of the tests' own sizes for the 10 random tests
       of ``dv/tests/tests_st.lst`` and the 14 of ``dv/tests/tests_smt2.lst``,
       then seeds 5221 to 5234 (to 5235 for the clean copies) of
       ``random_clean_copy_snoops``, ``random_clean_copy_misses``,
       ``random_races`` and ``random_races_reset`` on both tops, on the
       binaries of ``make tb-st`` and ``make tb-smt2`` with ``COVERAGE=0``
     - 593
     - 3
     - 6,026 s and then 1,103 s with 1 to 2 jobs, builds not included

The commit e1b1183 was made on a branch whose history did not enter this
repository. Its tree differs from 2481d9a in one line of rbh_snoop, which
keeps the way of a slot that reads only a clean copy locked, and in tests
and checkers.

The soak at the default size ran on 4a796e2 with ``JOBS=7``. Its two builds
took 518 s of its 2,258 s. A run took 52 to 150 s on rbh_top_st and 31 to
324 s on rbh_top_smt2. A ``make formal`` run and the two syntheses of ``make
synth`` shared the machine with it.

The soak of 0c0668b used seeds that no earlier soak had used, one run at a
time on one core. Its two testbenches were built beforehand by ``make soak
JOBS=1 SOAK_SEEDS=0``, which took 693 s, so its own builds found nothing to
do. Its two parts took 2,381 s and 1,822 s. A run took 16 to 43 s on
rbh_top_st and 10 to 112 s on rbh_top_smt2, while layout runs and other test
builds used the other cores.

The soak of e1b1183 ran on the binaries of ``make tb-st`` and ``make tb-smt2``
with ``COVERAGE=0``, one test and seed at a time with the arguments of the
suite runner, on one core and later two. No make target runs it as listed.
Its first part took 6,026 s and its second 1,103 s. A passing run took
3 to 39 s on rbh_top_st and 5 to 76 s on rbh_top_smt2, while layout runs and
other test builds used the other cores. Its failures are given under Faults
found.

Longer runs
~~~~~~~~~~~

Longer runs were made on the binaries of the soak of 85f2853,
with a larger ``+items`` than ``make soak`` then passed by default, and
recorded at b7fb841 and af5b07a. No make target ran them as listed. All of
them passed.

.. list-table::
   :header-rows: 1

   * - Top
     - Tests
     - Seed
     - Items per core
   * - rbh_top_st
     - ``random_mixed``, ``random_reset``, ``random_races_reset``
     - 101
     - 2,000
   * - rbh_top_st
     - ``random_races``, ``random_first_cycle``
     - 103
     - 2,000
   * - rbh_top_smt2
     - ``random_mixed``, ``random_reset``
     - 103
     - 2,000
   * - rbh_top_smt2
     - ``random_races_reset``
     - 103
     - 1,000

On 0c0668b, ``random_races_reset`` of rbh_top_smt2 ran alone on the
binary of its soak at seeds 1006 and 1007 with 4,000 items per core
(``+items=4000``). It was chosen because, at the soak's seeds, its four harts
ended the most transactions, about 11,200 per run of 800 items against 10,400
to 11,000 for ``random_races`` and about 1,600 for ``random_turns``. Both runs
passed.

.. list-table::
   :header-rows: 1

   * - Seed
     - Checks passed
     - Transactions ended
     - Committed
     - Conflict aborts
     - Wall time
   * - 1006
     - 744,496
     - 54,414
     - 5,536
     - 26,848
     - 382 s
   * - 1007
     - 743,309
     - 53,894
     - 5,660
     - 26,952
     - 372 s

Faults found
~~~~~~~~~~~~

Earlier soaks found two faults, and both are fixed. A committed store lost
in ``random_reset`` seed 104 (400 items) is covered by
``upgrade_lost_copy_wake``. The failure of ``random_races_reset`` seed 108
(1,000 items) was in the race stimulus, which snoops only the caches that
the home records as holders, as the home-node contract requires.

The soak of e1b1183 failed three runs.

- ``random_credit_starvation`` of rbh_top_st at seed 5207 stopped at the
  home's order check in cycle 2,371, because caching agent 1 sent an Evict
  of a line while the CompAck of its own read of that line still waited for
  a response credit. The agent now holds every WriteBack and Evict until its
  pending CompAck has been sent, as the interface specification (section
  Ordering) requires, and the seed passes.
- ``random_clean_copy_snoops`` of rbh_top_smt2 at seeds 5204 and 5228
  stopped at the assertion ``a_smb_line_valid`` of the merge-buffer line
  checker. Seed 5204 found a fault of the design. A slot that read only a
  clean copy freed its way before the older merge-buffer entries had
  written, and such a slot now keeps its way locked until they have. Seed
  5228 found a fault of the checker. A snoop that meets a live write-set
  line invalidates it in P2, and the transactional entries of that hart on
  the line stay in the merge buffer until the abort point in P3 drops them.
  The checker now allows exactly that cycle, and both seeds pass. The same
  cycle stopped ``random_snoop_partial`` (seeds 21 and 22 of both tops),
  ``random_plain_tbegin`` (seed 31 of rbh_top_smt2) and the directed
  ``snoop_fwd_commit_sweep`` and ``snoop_fwd_abort_sweep`` of rbh_top_smt2.
