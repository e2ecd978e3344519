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
``dir-st``, ``dir-smt2``) and the unit runs, and starts the suites first. You can run one suite with
``make dir-smt2``, one test of it with ``make dir-smt2 ONLY=<test>``, and one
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
     - 4
     - Tests of one suite run at the same time
   * - ``TEST_TIMEOUT``
     - 1200
     - Wall-clock limit of one test in seconds
   * - ``COVERAGE``
     - 1
     - Builds with coverage instrumentation when not empty

Every test ends with a line ``N passed, N failed``. A test with no such line,
a nonzero exit or a time-out fails. A test, unit run or formal task listed in
``dv/known_failures.lst`` with its reason is reported as ``XFAIL`` when it
fails, which does not fail the run. When it passes it is reported as
``XPASS`` and the run fails, so that you remove its line from the list. A measurement prints a line
``MEASURE <name> <measured> <target> <PASS or FAIL>``, which the runner copies
into its report.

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

The test command names ``mutants`` and ``formal`` first. ``make mutants``
depends on the unit runs, so make starts the unit builds first, and the
formal tasks and top-level builds follow as job slots free up. Each
Verilator build runs ``JOBS`` compile jobs. The runners pass
``--build-jobs``, ``--output-groups`` and ``--verilate-jobs 1`` to Verilator
instead of ``-j``, because ``-j`` also pastes the generated C++ into that many
files and runs the passes of Verilator itself on that many threads, which
spin on a loaded machine.

A top-level testbench is compiled one generated file per job, with the RTL
model at ``-Os``. Its test programs are the exception. Verilator turns each
into a coroutine, and gcc takes many minutes to optimize one with a few
hundred suspension points, although it does little work per cycle. A file
with more than 128 ``co_await`` points is therefore compiled at ``-O0``
(``dv/compile.mk``). Unit testbenches are compiled at ``-O0``, one
generated file per job.

Compiler cache
~~~~~~~~~~~~~~

When ``ccache`` is on the path, the Makefile compiles every Verilator build
through it, with the cache in ``build/ccache``. ``.ci/run`` installs it. A
mutant copy of a unit testbench differs from the test build of that
testbench in one RTL line, so only the few generated files that the fault
changes are compiled again. For this to work, three settings are needed:

- Unit builds run with ``-fno-dfg``. The DFG optimization numbers its
  temporaries across the whole model, so one changed line renames them in
  nearly every file. With DFG on, 97 of the 113 generated files of the
  rbh_mshr testbench differed after a one-line fault in ``rbh_wbuf``, and
  with DFG off, 2 of them.
- gcc writes a different precompiled header in every build. ``dv/compile.mk``
  writes a checksum of the preprocessed header beside it, and ccache hashes
  that file instead (``CCACHE_PCH_EXTSUM``).
- Mutant rows are built with coverage, like the unit test builds, and
  ``make mutants`` runs the unit tests first, so that the mutant copies find
  the objects in the cache.

The main program (``dv/sim_main.cpp``) takes the class name of its model from
``dv/compile.mk``, and not from ``-CFLAGS``, which Verilator passes to every
compile. The Verilator runtime objects then compile alike in every build of
one compile level, so the unit builds and the top-level builds each compile
them once and take them from the cache after that.

The top-level test builds go through the cache too, but no two of them share
their generated files, so the cache saves them little within one run. They
keep DFG on. The copies of ``make mutants-top`` are built with DFG off (see
Mutation testing). The figures below were taken from the rbh_top_st system
testbench without coverage, Verilated at DFG on and off from e497bd0 and
from copies carrying row t01 (a line of the load replay queue) or row t14 (a
line of the snoop pipe). A file is compiled again when it changed or when a
header that it includes changed. Every model file but one includes
``Vtb_top___024root.h``, and with DFG on, t14 changed that header.

.. list-table::
   :header-rows: 1

   * - DFG
     - Generated C++
     - Files changed by t01
     - Files changed by t14
     - Files compiled again for t14
   * - On
     - 74 files, 97 MB
     - 1 (1.0 MB)
     - 36 (63 MB) and the root header
     - 73
   * - Off
     - 117 files, 125 MB
     - 1 (1.9 MB)
     - 2 (2.5 MB)
     - 2

Coverage instrumentation adds about half to the generated C++ (128 MB against
83 MB for the rbh_top_st system testbench). The test builds keep it, because
``make coverage`` reads the data of the test runs.

The figures below were measured at b78bd8c, one step at a time, on a shared
eight-core machine while layout runs and other builds were using it. A single
file was timed by compiling it alone in the build folder of the named target.
The test CPU times come from two binaries, with the test program files at
``-Os`` and at ``-O0``, run side by side.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Before
     - After
     - Load average
   * - C++ of the system test program (``Vtb_top___024root__0.cpp``, 1,000
       ``co_await`` points)
     - ``make tb-st``
     - 531 s at ``-Os``
     - 113 s at ``-O0``
     - 13 to 30
   * - C++ of one directed test file (``Vtb_dir_tb_dir__18.cpp``, 250
       ``co_await`` points)
     - ``make dir-st``
     - 872 s at ``-Os``
     - 16 s at ``-O0``
     - 22 to 35
   * - C++ of the rbh_top_st system testbench with 2 jobs
     - ``make tb-st``
     - 685 s, every file at ``-Os``
     - 639 s
     - 13 to 20
   * - Whole build of the rbh_top_st system testbench
     - ``make tb-st``
     - not finished
     - 725 s
     - 15 to 20
   * - Whole build of the rbh_top_st directed testbench
     - ``make dir-st``
     - not measured
     - 2,173 s
     - 20 to 36
   * - CPU time of ``random_races`` 9, ``random_reset`` 7, ``random_mixed`` 1
       and ``measure_sig_false_conflicts`` 1
     - ``make tb-st ONLY=<test>``
     - 6.9, 4.8, 7.1 and 28.2 s
     - 6.4, 4.9, 7.0 and 29.9 s
     - about 15
   * - CPU time of ``measure_abort_latency``, with ``Vtb_dir_tb_dir__18.cpp``
       and ``__19.cpp`` at ``-Os`` before
     - ``make dir-st ONLY=measure_abort_latency``
     - 50.0 s
     - 50.3 s
     - 20 to 30
   * - Mutant rows m05, m06, m09 and m24, two at a time
     - ``MUTANT_PARALLEL=2 sh dv/mutants/run.sh m05 m06 m09 m24``
     - not reported
     - builds 35 to 266 s, simulations 6 s or less
     - 18 to 20

With these builds at b78bd8c, ``make tb-st ONLY=random_mixed`` passed its 8
runs and ``make dir-st`` passed 66 tests with its 3 known failures of that
commit. In the CI run of 8c232c8 every suite was built with this flow.
``make dir-st`` passed 69 tests with its one known failure, and the whole run
took 2,083 s. The 30 mutant rows took 1,478 s of it with four at a time, and
the six formal tasks passed.

The old flow pasted the fast C++ of the system testbench into two files of
47 MB and 40 MB. Its build was stopped after the two had compiled for three
minutes, because the machine ran out of free memory. The first of them holds
the system test program, so it takes at least as long as that file alone at
``-Os``. Verilator's conversion of the directed testbench with ``-j 2`` ran
for 16 minutes, nearly all of it in system time, against 34 s on one thread
at a lower load.

Cache and compile levels
~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured on the shared eight-core machine at a load
average of 18 to 27, the earlier flow at beabc1c and the others at 9d08063. CPU time is user plus system time. A single
file was timed by compiling it alone, without the precompiled header, in a
Verilator output folder of the directed rbh_top_st testbench with coverage.

.. list-table::
   :header-rows: 1

   * - Build
     - Flow
     - Wall time
     - CPU time
   * - rbh_mshr unit testbench, no coverage, 1 job
     - earlier flow (DFG on, pasted into one file)
     - 303 s
     - 213 s
   * - rbh_mshr unit testbench, no coverage, 2 jobs, empty cache
     - DFG off, one file per job
     - 352 s
     - 309 s
   * - rbh_mshr unit testbench, ``make unit-rbh_mshr JOBS=1``, empty cache
     - DFG off, one file per job, coverage
     - 405 s
     - 320 s
   * - Mutant row m20 (``rbh_wbuf``) against rbh_mshr, after that build
     - the same, 112 of 115 compiles taken from the cache
     - 44 s
     - not measured alone

Verilator's own passes took 31 s of CPU time for the rbh_mshr testbench and
49 s for the directed rbh_top_st testbench, so g++ takes nearly all of a
build. Of the 73 MB of C++ of the rbh_mshr testbench with DFG on, about 60 MB is its test
program. The 122 MB of the directed rbh_top_st testbench split into 39 MB of
RTL model, 47 MB of test program files with 1 to 128 ``co_await`` points,
16 MB of files with more, and 24 MB of slow (initialization) code. The
rbh_mshr unit run itself takes 3.7 s of CPU time at ``-O0``, so the unit
builds stay at ``-O0``.

.. list-table::
   :header-rows: 1

   * - File of the directed testbench
     - ``co_await`` points
     - Size
     - CPU time at ``-Os``
     - CPU time at ``-O1``
   * - ``Vtb_dir_tb_dir__75.cpp`` (RTL model)
     - 0
     - 10.1 MB
     - 18.5 s
     - 21.2 s
   * - ``Vtb_dir_tb_dir__28.cpp``
     - 32
     - 1.2 MB
     - 6.3 s
     - not measured
   * - ``Vtb_dir_tb_dir__24.cpp``
     - 88
     - 1.1 MB
     - 12.2 s
     - not measured
   * - ``Vtb_dir_tb_dir__55.cpp``
     - 61
     - 2.3 MB
     - 18.9 s
     - not measured
   * - ``Vtb_dir_tb_dir__31.cpp``
     - 102
     - 4.3 MB
     - 50.4 s
     - not measured

``-O1`` is no faster to compile than ``-Os`` on the RTL model, and test
program files below the limit of 128 ``co_await`` points compile at about
the rate of ``-O0`` files (16 s for 1.4 MB, measured at b78bd8c). The
top-level builds therefore keep their levels.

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

The last soak ran at the default size on 4a796e2 with ``JOBS=7``, and all 80
runs passed. It took 2,258 s, of which the two builds took 518 s. A run took
52 to 150 s on rbh_top_st and 31 to 324 s on rbh_top_smt2. A ``make formal``
run and the two syntheses of ``make synth`` shared the machine with it. Its
result is also given in the README under Soak.

Hand runs
~~~~~~~~~

Longer runs were started by hand on the binaries of the soak of 85f2853,
with a larger ``+items`` than ``make soak`` then passed by default, and
recorded at b7fb841 and af5b07a. No make target ran them as listed. All of them passed.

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

Faults found
~~~~~~~~~~~~

Earlier hand runs of the soak found two faults, and both are fixed. A lost
committed store in ``random_reset`` seed 104 (400 items) came from an MSHR
entry that kept a shared copy's loss past the Upgrade's data and read the
line again over its woken stores. ``upgrade_lost_copy_wake`` reaches it. In
``random_races_reset`` seed 108 (1,000 items) the race stimulus snooped a
cache that the home no longer recorded as a holder, which the home-node
contract does not allow. The stimulus now snoops recorded holders only.
