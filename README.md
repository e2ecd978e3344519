# Ribadeo-HTM

Ribadeo-HTM is a 64 KiB, 8-way, write-back L1 data-cache controller with
best-effort hardware transactional memory. It tracks the read and write sets
of one or two hardware threads per line, keeps 16 misses outstanding,
overflows read-set lines into a 4,096-bit signature, and detects conflicts
requester-wins on a MESI directory protocol. Commit and abort take a bounded
number of cycles whatever the footprint. The RTL is Verilog-2005, the
testbenches are SystemVerilog.

```
 core port (per hart)                                   coherence port
 loads    --> rbh_ldpipe --+    +--------------+    +--> REQ out
 stores   --> rbh_stpipe --+--> |  rbh_arrays  |    |  +-> RSP out, DAT out
 commands --> rbh_txctl    |    | tags A, B, C |    |  |
 events   <--  (per hart)  |    | 8 data banks | rbh_coh <-- SNP, RSP, DAT in
                 |         |    | state, R, W, |    |  |
 APB <--> rbh_csr|         |    | PLRU flops   |    |  |
                 |     rbh_mshr <- rbh_victim  |    |  |
                 |     rbh_wbuf <-------------------+  |
                 +---- rbh_snoop <---------------------+
                       rbh_sig (per hart)
```

Two tops are built from one source: `rbh_top_st` serves one hart and
`rbh_top_smt2` serves two harts that share the arrays.

## Features

- 128 sets of 8 ways with 64-byte lines, tags in three copies (loads, stores,
  snoops) and data in eight 64-bit banks of ASAP7 SRAM macros.
- Load pipe with a 3-cycle load-to-use hit, hits under misses, a replay queue
  and forwarding from a 12-entry store merge buffer.
- Store pipe that performs stores at S2 into the merge buffer, with a hold
  FIFO for stores that wait for an MSHR, and clean-copy pushes for the first
  transactional store to a dirty line.
- Loads and stores of one hart ordered in L2 and S2, so neither port waits
  for an overlapping access of its hart.
- 16 MSHRs with up to five parked requests each, whose freed slots are used
  again, ReadShared, ReadUnique and Upgrade requests, two-beat refills and
  wake-ups in age order from registers. Allocation is pipelined and can start
  a miss every cycle. A woken request
  that finds its line gone or shared makes its entry send CompAck and request
  the line again.
- 8-entry write-back buffer for WriteBack and Evict, which answers snoops for
  lines it holds.
- Snoop pipe on its own tag copy, with four response slots and signature
  lookups on every snoop.
- Per-hart transaction sequencer with flattened nesting to depth 15 and six
  abort causes (conflict, capacity, uncacheable, interrupt, nesting overflow,
  explicit).
- Per-hart 4,096-bit read-set signature with two H3 hashes.
- APB registers for enables, per-hart abort cause and address, counters and
  signature seeds. The C register header is `sw/rbh_regs.h`.

The specification is in `doc/interface.rst`, the unit contracts in
`doc/microarchitecture.rst`, the test plan in `doc/testplan.rst` and the design
review in `doc/design_review.rst`. The formal checks are described in
`doc/formal.rst` and the deliberate test bugs in `doc/mutants.rst`.

## Building and testing

Test command: `make -j6 mutants formal lint test elab coverage`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops |
| `make test` | eleven unit testbenches, then the system testbench (`dv/tb`) and the directed port-level testbench (`dv/dir`) on both tops, each built once and its tests run in parallel, with assertions on, random initial state and coverage collection |
| `make elab` | Yosys elaboration of both tops, rejecting latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against the test its row names (see `doc/mutants.rst`) |
| `make coverage` | line and branch coverage of the shipped RTL and the cover points of `rtl/sva/rbh_cover.sv`, merged from the `make test` runs (90 % required, exclusions in `dv/coverage/exclude.lst`) |
| `make formal` | SymbiYosys proofs and bounded checks of the cache body at proof size, with `FORMAL_RUN=deep` the deep depths and the reach covers outside CI (see `doc/formal.rst`) |
| `make soak` | the eight random tests of both tops for 2 seeds of 500 items per core (outside CI) |
| `make model` | Rumur protocol models (outside CI, installs rumur) |
| `make synth` | OpenROAD flow synthesis of both tops on ASAP7 and a timing summary of each netlist (outside CI) |
| `make gatesim` | Icarus simulation of a synthesized netlist from an unknown state (outside CI) |
| `make pnr` | OpenROAD layout of each unit of both tops and its layout checks (outside CI) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and,
for synthesis and layout, the OpenROAD flow (`FLOW_HOME`) must be on the path.
Every test ends with a line `N passed, N failed`. Tests and formal tasks
listed in `dv/known_failures.lst` are reported as known failures and do not
fail the run.

To follow a directed test cycle by cycle, run its binary with `+trace`. With
`+trace_ready` it also prints every cycle in which a presented load or store
sees ready low, and why each port closes for the next cycle.

### Build time

The test command names `mutants` and `formal` first, so that make starts the
two longest chains of work before the testbench builds take every job slot.
Each Verilator build runs `JOBS` compile jobs (2 by default). The runners pass
`--build-jobs`, `--output-groups` and `--verilate-jobs 1` to Verilator instead
of `-j`, because `-j` also pastes the generated C++ into that many files and
runs the passes of Verilator itself on that many threads, which spin on a
loaded machine.

A top-level testbench is compiled one generated file per job, with the RTL
model at `-Os`. Its test programs are the exception. Verilator turns each
into a coroutine, and gcc takes many minutes to optimize one with a few
hundred suspension points, although it does little work per cycle. A file
with more than 128 `co_await` points is therefore compiled at `-O0`
(`dv/compile.mk`). Unit testbenches and mutant copies are
compiled at `-O0`, pasted into one file per job.

`make mutants` builds each copy without a time limit of its own and applies
`MUTANT_TIMEOUT` (1,200 s) to the simulation only. A hung mutant is killed by
the cycle watchdog of its testbench. The rows of the largest testbenches are
started first.

Coverage instrumentation adds about half to the generated C++ (128 MB
against 83 MB for the rbh_top_st system testbench). The test builds keep it,
because `make coverage` reads the data of the test runs.

The figures below were measured one step at a time on the shared eight-core
machine while layout runs and other builds were using it. A single file was
timed by compiling it alone in the build folder of the named target. The
test CPU times come from two binaries, with the test program files at `-Os`
and at `-O0`, run side by side.

| Step | Make target | Before | After | Load average |
|---|---|---|---|---|
| C++ of the system test program (`Vtb_top___024root__0.cpp`, 1,000 `co_await` points) | `make tb-st` | 531 s at `-Os` | 113 s at `-O0` | 13 to 30 |
| C++ of one directed test file (`Vtb_dir_tb_dir__18.cpp`, 250 `co_await` points) | `make dir-st` | 872 s at `-Os` | 16 s at `-O0` | 22 to 35 |
| C++ of the rbh_top_st system testbench with 2 jobs | `make tb-st` | 685 s, every file at `-Os` | 639 s | 13 to 20 |
| Whole build of the rbh_top_st system testbench | `make tb-st` | not finished | 725 s | 15 to 20 |
| Whole build of the rbh_top_st directed testbench | `make dir-st` | not measured | 2,173 s | 20 to 36 |
| CPU time of `random_races` 9, `random_reset` 7, `random_mixed` 1 and `measure_sig_false_conflicts` 1 | `make tb-st ONLY=<test>` | 6.9, 4.8, 7.1 and 28.2 s | 6.4, 4.9, 7.0 and 29.9 s | about 15 |
| CPU time of `measure_abort_latency`, with `Vtb_dir_tb_dir__18.cpp` and `__19.cpp` at `-Os` before | `make dir-st ONLY=measure_abort_latency` | 50.0 s | 50.3 s | 20 to 30 |
| Mutant rows m05, m06, m09 and m24, two at a time | `make mutants` | not reported | builds 35 to 266 s, simulations 6 s or less | 18 to 20 |

With these builds, `make tb-st ONLY=random_mixed` passed its 8 runs and
`make dir-st` passed 66 tests with its 3 known failures. They were made
before the passes of Verilator were held to one thread, and the two-hart
suites have not been built with the new flow yet.

The old flow pasted the fast C++ of the system testbench into two files of
47 MB and 40 MB. Its build was stopped after the two had compiled for three
minutes, because the machine ran out of free memory. The first of them holds
the system test program, so it takes at least as long as that file alone at
`-Os`. Verilator's conversion of the directed testbench with `-j 2`
ran for 16 minutes, nearly all of it in system time, against 34 s on one
thread at a lower load.

## Measured results

Each figure was measured by `make test` on rbh_top_st unless the row says
otherwise. The suite and test that measured it are named.

| Target | Requirement | Measured | Suite and test |
|---|---|---|---|
| Load-to-use on a hit | 3 cycles | 3 | tb and dir `load_hit_latency` |
| Loads accepted at 100 % hits | 1 per cycle | 1.0000, rbh_top_smt2 0.9999 (missed) | dir `measure_throughput` |
| Stores accepted at 100 % hits | 1 per cycle | 1.0000, rbh_top_smt2 0.9999 (missed) | dir `measure_throughput` |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | 1.0000 loads, 1.0000 stores, rbh_top_smt2 0.9998 and 0.9998 (missed) | dir `same_dw_pairs` |
| Strided 4-byte stores to one bank | 1 per cycle | 0.735 (missed) | dir `store_byte_burst` |
| Misses to 16 sets issued back to back | requests on consecutive cycles | consecutive cycles, both tops | dir `sixteen_misses_back_to_back` |
| Abort event after a conflicting snoop | 6 cycles or less | 4, footprints of 1 to 1,024 lines | dir `measure_abort_latency` |
| Abort event after TABORT or interrupt | 6 cycles or less | 2, footprints of 1 to 1,024 lines | dir `measure_abort_latency` |
| Commit point after TCOMMIT | 3 cycles or less | 3, footprints of 1 to 1,024 lines | dir `measure_commit_latency` |
| Conflicting snoop answered | 12 cycles or less | 4 | dir `measure_snoop_bound` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | 1.25 % of 10,000 | dir `measure_sig_false_conflicts` |

`make coverage` merged the unit and top-level runs of both tops: 99.5 % of
lines (1,689 of 1,697) and 99.7 % of branches (662 of 664) of the shipped RTL,
with no exclusion, and every one of the 25 cover points of
`rtl/sva/rbh_cover.sv` hit. In that run the point for two harts storing to one
line in one cycle counted one of the two stores accepted. It now counts both
stores accepted in one cycle, and `make coverage` has not been run since.

`make mutants` killed 28 of the 30 deliberate test bugs of
`dv/mutants/mutants.tsv`. Two stay waived with their reasons in
`doc/mutants.rst`.

`make formal` checks the cache body at 2 sets, 2 ways, 2 MSHRs and one hart.
The clearing of the R and W bits and of the transactional buffer entries at
the commit and abort points is proved for every depth. The other properties
are bounded, and no counterexample exists within the CI depths below. A
bounded depth checks an event only if it exceeds the cycle in which the event
is first reached plus the time the property allows it. The deep depths are
run by `make formal FORMAL_RUN=deep` outside CI (see `doc/formal.rst`).
`make formal` took about 13 minutes with one task at a time
(`FORMAL_JOBS=1`) on a machine loaded by other jobs.

| Property | Proved or bounded | CI depth | Depth needed | Deep run | Events (first cycle) |
|---|---|---|---|---|---|
| Strong isolation | Bounded | 21 | 32 | Stopped after cycle 22 | clean-copy beat 25, snoop beat 30, eviction beat 31 |
| Atomic commit | Bounded | 24 | 23 | Not needed | commit with W lines 21 |
| Abort cleanliness | Bounded | 23 | 22 | Not needed | abort with W lines 20 |
| Single writer or multiple readers | Bounded | 16 | 34 | Stopped after cycle 18 | refill in E 12, SnpInvalidate of a unique line 21, eviction beat 31 |
| Bounded snoop response | Bounded | 31 | 40 | Stopped after cycle 32 | SnpInvalidate of a unique line 21, snoop answered with data 24 |

The cycles are the cover points of `make formal FORMAL_RUN=deep`. The snoop
and eviction cycles were found under narrowed stimulus, so the earliest cycle
in the full environment can only be earlier.

The Rumur models of `make model` completed without error: the message model
with 1,035,659 states and the pipeline model in three runs of 128,622,
152,400 and 575,262 states (`doc/interface.rst`, Protocol models).

## Synthesis

`make synth` synthesizes each top hierarchically with the OpenROAD flow on
ASAP7 (ABC area script) and times the netlist at the slow corner against the
384 MHz clock. The port budgets of `syn/constraints.sdc` are taken from the
clock pin of one of the block's own flops, which is ideal at 0 ps before a
clock tree exists. No placement has been made, so the slack has no wire delay.

Paths between units are timed only here, because `make pnr` lays out each unit
on its own with port budgets that do not add up across units. Each full top
must therefore keep at least 10 % of the period (260 ps) of setup slack before
placement, as room for wire delay.

| Top | Commit | Standard cells | Macros | Area | Worst setup slack | Yosys time |
|---|---|---|---|---|---|---|
| rbh_top_st | fc9e81e | 373,020 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 74,388 um2 | +344.4 ps | 8 CPU minutes |
| rbh_top_smt2 | fc9e81e | 505,670 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 89,496 um2 | +228.0 ps | about 36 minutes on the loaded machine |

Both tops meet the clock before placement with no failing endpoint. The worst
paths are these:

| Top | Start | End | Setup slack |
|---|---|---|---|
| rbh_top_st | `rst_n` | store port open register (`u_stpipe/open_reg`) | +344.4 ps |
| rbh_top_st | hart 0 abort point (`u_txctl.abort_point`) | MSHR entry (`spent_reg`) | +466.5 ps |
| rbh_top_st | MSHR entry (`phase_reg`) | MSHR entry (`lost_reg`) | +562.4 ps |
| rbh_top_smt2 | `rst_n` | store port open register (`u_stpipe/open_reg`) | +228.0 ps |
| rbh_top_smt2 | store pipe (`u_stpipe/stblk_dwa`) | MSHR entry (`spent_reg`) | +444.3 ps |
| rbh_top_smt2 | store pipe (`u_stpipe/stblk_dwa`) | R bits (`rbits_reg`) | +491.9 ps |

On rbh_top_smt2 the first path misses the 260 ps margin. The snoop used to set the worst path of both tops, from its P2
line register through the line-state read into the PLRU (+156.6 ps on
rbh_top_st at 835e45b). Three changes removed it. The snoop sends its
line-state set in P1, and `rbh_arrays` reads the state in P2 through a
registered one-hot select. The PLRU touches are written a cycle late, and the
victim choice reads them through the pending touches. The MSHR gates its load
decisions with the load's valid at the last gate. Every snoop path now has
more than 400 ps of slack on both tops.

## Soak

`make soak` runs the eight random tests of the system testbench on both tops,
seed by seed, so that a soak stopped early has still run every test. Its
default size is 2 seeds (101 and 102) of 500 items per core, 32 runs in all.
`SOAK_SEEDS`, `SOAK_FIRST` and `SOAK_ITEMS` change the size. This size is
what one `make soak JOBS=3` finishes in under two hours on the shared
eight-core machine, where the two testbench builds alone took 36 minutes
each at a load of 20 to 38.

| Commit | Size | Runs passed | Runs failed | Wall time of the runs |
|---|---|---|---|---|
| 85f2853 | 2 seeds of 500 items per core, both tops | 32 | 0 | 1,100 s with 3 jobs |

A single run took 34 to 136 s on rbh_top_st and 63 to 232 s on
rbh_top_smt2. Longer runs of the same binaries were started by hand, and all
of them passed:

| Top | Tests | Seed | Items per core |
|---|---|---|---|
| rbh_top_st | `random_mixed`, `random_reset`, `random_races_reset` | 101 | 2,000 |
| rbh_top_st | `random_races`, `random_first_cycle` | 103 | 2,000 |
| rbh_top_smt2 | `random_mixed`, `random_reset` | 103 | 2,000 |
| rbh_top_smt2 | `random_races_reset` | 103 | 1,000 |

Earlier hand runs of the soak found two faults, and both are fixed. A lost
committed store in `random_reset` seed 104 (400 items) came from an MSHR
entry that kept a shared copy's loss past the Upgrade's data and read the
line again over its woken stores. `upgrade_lost_copy_wake` reaches it. In
`random_races_reset` seed 108 (1,000 items) the race stimulus snooped a
cache that the home no longer recorded as a holder, which the home-node
contract does not allow. The stimulus now snoops recorded holders only.

## Layout

`make pnr` places and routes the design unit by unit with the stock OpenROAD
flow on ASAP7, from the same `syn/config.mk` and `syn/constraints.sdc` that
`make synth` uses. One layout run can take 40,000 cells. A whole top is about
360,000 cells at full size and still about 105,000 at the smallest size that
works (2 sets, 2 ways, 2 MSHRs and 4 write-back entries), because the snoop,
the store merge buffer, the write-back buffer and the refill buffers hold
whole lines at any size. Each unit is therefore the design of its own run.
`UNIT=<module>` in `syn/config.mk` makes the unit the design and reads it from
the file list of its top (`TOP`), and a unit with a hart count takes that of
its top.

The cell counts below are those of the rbh_top_st units after synthesis.

| Unit | Size | Cells after synthesis |
|---|---|---|
| rbh_stpipe, with rbh_st_smb | full | 34,764 |
| rbh_snoop | full | 17,224 |
| rbh_wbuf | full | 33,021 |
| rbh_arrays | 128 sets, 2 ways | 29,864 and 22 macros |
| rbh_ldpipe | full | 4,641 |
| rbh_mshr_entry (one of 16) | full | 4,187 |
| rbh_mshr_wake | full | 10,360 |
| rbh_mshr_rfb | full | 7,576 |
| rbh_mshr_alloc | full | 5,528 |
| rbh_sig | 1,024 bits | 19,815 |
| rbh_coh | full | 3,032 |
| rbh_txctl | full | 740 |
| rbh_victim | full | 161 |
| rbh_csr | full | 1,223 |

The arrays keep their 128 sets so that their tag and data RAMs stay
`fakeram7` macros (the RAM wrapper maps to macros at 128 sets only), and are
laid out with 2 of their 8 ways instead. At 8 ways they are 116,000 cells.
The signature is laid out with 1,024 of its 4,096 bits, because at full size
it is 61,000 cells. The MSHR is laid out as its four submodules. Its own body
(about 7,700 cells) and the wiring logic of rbh_cache are not laid out on
their own.

You select the tops and units with `TOPS` and `UNITS`, and the cores per run
with `CORES`:

```
make -C syn pnr TOPS=rbh_top_st UNITS="rbh_snoop rbh_ldpipe" CORES=2
```

The work folder of each run is `build/syn/<top>-<unit>`. After the flow,
`syn/layout_report.tcl` times the routed unit with extracted parasitics at
both corners, and `syn/check_layout.py` fails the run on a missing report or
unreadable figure, on more than 40,000 cells after synthesis, on an unrouted
net, on a router DRC violation, or on negative setup or hold slack at either
corner. `make pnr` fails if any unit fails.

A unit is timed with the port budgets of the top: 780 ps of the 2,600 ps
period outside each input and output, and 50 ps of minimum delay, against
the virtual clock `clk_ports`. That clock has a source latency of 350 ps,
because the flops around the block sit behind a clock tree of their own.
A path from a unit input straight to a unit output has about 990 ps for its
logic and can fail setup at WC by construction. Such paths are listed below
instead of being relaxed.

The gate-level check runs on the full-size netlists of `make synth`.
`make gatesim` simulates the netlist of each top in Icarus from an unknown
state, and checks that it leaves reset with every control output known and
passes the 23 checks of the gate-level test. Both tops pass it at full size
on the netlists of 197557b. The testbench used to record responses in a
block that ran on the same edge as its cycle counter, in no fixed order, so
with these netlists it read a 3-cycle hit as 2 cycles (also in Icarus on the
RTL). It now records after the count.

The rbh_top_st netlist of fc9e81e passes it (23 checks). The rbh_top_smt2
netlist of fc9e81e has not been simulated.

### Results

The three largest units of rbh_top_st were laid out first, together, with 2
cores for rbh_stpipe and 1 each for the others, on a machine whose load
average stayed between 17 and 34. None has finished the flow yet, so no unit
passes `make pnr`. The other units of rbh_top_st have been synthesized only,
and no unit of rbh_top_smt2 has been laid out. The figures are those of
`syn/layout_report.tcl` at the last stage that each run finished
(`LAYOUT_STAGE`), with wire parasitics estimated from placement.

| Unit | Last stage | Placed cells | Cell area | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | Routed nets | DRC | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|---|
| rbh_snoop | global route | 25,453 | 2,906 um2 | 45.4 % | +54.0 ps, TNS 0 | +540.8 ps, TNS 0 | +50.0 ps | +0.2 ps | not routed | not routed | 68 min |
| rbh_wbuf | global route | 45,254 | 5,376 um2 | 43.6 % | +43.7 ps, TNS 0 | +525.8 ps, TNS 0 | +52.2 ps | +1.4 ps | not routed | not routed | 107 min |
| rbh_stpipe | global route | 43,548 | 5,002 um2 | 41.2 % | +20.6 ps, TNS 0 | +507.8 ps, TNS 0 | +39.5 ps | -0.6 ps, TNS -1.2 ps | not routed | not routed | 114 min |

The die is square, sized for 35 % utilization after synthesis (82 um for
rbh_snoop, 112 um for rbh_stpipe, 113 um for rbh_wbuf), and the utilization
in the table includes the flow's buffers. The wall time is from the start of
the run to the end of its last stage. rbh_snoop was in detailed routing when
the runs were stopped (2,358 violations after its first pass), and
rbh_wbuf and rbh_stpipe had just started it. Their work folders were kept, and
`LAYOUT_STAGE=5_1_grt` (or `4_cts`) reproduces the figures.

The worst setup path of every unit at WC runs from a unit input straight to
a unit output. The closest are these, after clock tree synthesis:

| Unit | Input | Output | Setup slack at WC |
|---|---|---|---|
| rbh_stpipe | `fwd_set` | `fwd_data` | +3.2 ps |
| rbh_stpipe | `st_tag_rdata` | `hold_pop_slot` | +58.4 ps |
| rbh_stpipe | `st_tag_rdata` | `wb_rsv_rel` | +73.3 ps |
| rbh_stpipe | `st_tag_rdata` | `fwd_mask` | +83.2 ps |
| rbh_wbuf | `wsq_line` | `wsq_clean_copy` | +18.9 ps |
| rbh_wbuf | `wsq_line` | `wsq_has_data` | +19.6 ps |
| rbh_wbuf | `wsr_id` | `wsr_data` | +156.0 ps |
| rbh_snoop | `snp_tag_rdata` | `wsr_id` | +83.8 ps |

Hold at BC is the harder check for a unit on its own. Its clock tree takes
about 130 ps at BC against the 350 ps of `clk_ports`, so every output
launched from a flop needs about 200 ps of hold buffers. The flow's repair
adds them (about 2,600 in rbh_snoop and 3,000 in rbh_stpipe), but only
after global routing for the widest outputs. After clock tree synthesis
rbh_snoop missed hold at BC by 83 ps on `sdat_data`, and rbh_stpipe by
22.7 ps on `fwd_data`, which carries merge-buffer data and is also reached
from `fwd_set` with 3.2 ps of setup slack. rbh_stpipe still misses hold at BC
by 0.6 ps after global routing, on a path between two of its own flops
(`s2_tx_reg` to `u_hold.tx_reg[3]`).

## Known issues

- In rbh_top_smt2 a load or store that waits in the skid register of its
  channel enters the pipe one cycle after acceptance. A waiting load that hits
  therefore responds 4 cycles after acceptance instead of 3, and a waiting
  transactional store accepted with its hart's TCOMMIT puts the commit point
  4 cycles after the TCOMMIT instead of 3. Both occur only in a cycle in which
  both harts are accepted on that channel.
- dir `smt2_round_robin` (rbh_top_smt2) checks the hart turn, one hart
  accepted per cycle in alternation, which the skid registers replaced. It
  stays a known failure until it is rewritten from the interface
  specification.
- The full tops have not been synthesized since the skid registers were
  added, so the setup slack of the port paths into L1 and S1 and of the store
  port's open register is not measured.
- Mutants m14 and m16 of `dv/mutants/mutants.tsv` name store-pipe lines that
  the skid register rewrote, so `make mutants` cannot apply them.
- Strided 4-byte stores to one bank of different lines all sit in one way,
  so each needs a read and a write of one single-port macro. They run at
  0.735 stores per cycle (dir `store_byte_burst`) and 500 per 1,000 cycles
  (tb `store_byte_burst`).
- The formal checks are bounded except for the commit and abort clears. PDR
  gave no proof of the other properties within 13 minutes, and the
  invariants that k-induction would need are not written. Strong isolation
  is checked to 21 cycles in CI and needs 32, because the first DAT-out
  beats are a clean copy in cycle 25, a snoop in cycle 30 and an eviction
  in cycle 31. Its deep run was stopped in cycle 23 after 21 minutes, so no
  DAT-out beat is checked against the marker.
- The single-writer check reaches 16 cycles in CI and needs 34, and its deep
  run was stopped in cycle 19 after 27 minutes. The snoop check reaches 31
  cycles in CI and needs 40, because the first snoop answered with data is
  accepted in cycle 24. CI checks the data bound only for snoops accepted up
  to cycle 15, and the deep run, stopped in cycle 33 after 27 minutes, up to
  cycle 17.
- The full-size tops have been timed only before placement. On rbh_top_smt2
  the path from `rst_n` to the store port's open register has +228.0 ps of
  setup slack at fc9e81e, under the 260 ps kept for wire delay (see
  Synthesis).
- `make gatesim` has not been run on the rbh_top_smt2 netlist of the current
  RTL (see Layout).
- `make pnr` does not pass. No unit has finished the flow, and units of
  rbh_top_smt2 have not been laid out (see Layout).
- `make soak` is short (2 seeds of 500 items per core), because the two
  testbench builds take over an hour on the shared machine.
- CI (`make -j6 lint test elab mutants coverage formal`, run by `.ci/run` on
  a clean clone with an empty HOME) passed in 45 minutes on eight cores at
  aec2d18, while a layout run on two cores and two gate-level runs shared
  the machine. That is past its half-hour aim. The mutant runs alone took
  25 minutes of it. The changes described under Build time came later, and
  CI has not been timed again with them.
- The message model runs three caches with one line, because three caches
  with two lines do not finish within five minutes (2.05 million states
  explored and 241,000 still queued at the limit). The pipeline model runs
  one set with cuts listed in `doc/interface.rst`. On a fully loaded machine
  its third run took 330 s and exceeded the limit of `make model`.
