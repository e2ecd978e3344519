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
  a miss every cycle. A woken request that finds its line gone or shared
  makes its entry send CompAck and request the line again.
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

`rbh_top_st` has one core port. In `rbh_top_smt2` the two harts share the
arrays, MSHRs, write-back buffer, store merge buffer and coherence port, and
each hart has its own core port, transaction state, R and W bits, signature
and TM_EN bit. A one-entry skid register on the load and on the store channel
lets both harts be accepted in one cycle. An access of one hart that
conflicts with the other hart's read or write set aborts the other hart.

The documents in `doc/` are the interface specification, Microarchitecture,
Test plan, Design review, Formal proofs, Mutation testing, Verification flow,
and Synthesis and layout.

## Building and testing

Test command: `make -j6 mutants formal lint test elab coverage`.

CI runs this command through `.ci/run` on a clean clone. The other targets
run outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops |
| `make test` | the system testbench (`dv/tb`) and the directed port-level testbench (`dv/dir`) of both tops, each built once and its tests run in parallel, then eleven unit runs (ten testbenches, rbh_stpipe also in its two-hart build), with assertions on, random initial state and coverage collection |
| `make tb-st`, `make tb-smt2`, `make dir-st`, `make dir-smt2` | one top-level suite, `ONLY=<test>` for one test of it |
| `make unit-<name>` | one unit testbench |
| `make elab` | Yosys elaboration of both tops, rejecting latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against the test its row names (see Mutation testing) |
| `make coverage` | line and branch coverage of the shipped RTL and the cover points of `rtl/sva/rbh_cover.sv`, merged from the `make test` runs (90 % required, exclusions in `dv/coverage/exclude.lst`) |
| `make formal` | SymbiYosys proofs and bounded checks of the cache body at proof size, with `FORMAL_RUN=deep` the deep depths and the reach covers (see Formal proofs) |
| `make soak` | the random tests of both tops for 2 seeds of 500 items per core |
| `make model` | Rumur protocol models (installs rumur) |
| `make synth` | OpenROAD flow synthesis of both tops on ASAP7 and a timing summary of each netlist |
| `make gatesim` | Icarus simulation of a synthesized netlist from an unknown state |
| `make pnr` | OpenROAD layout of each unit of both tops and its layout checks |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and,
for synthesis and layout, the OpenROAD flow (`FLOW_HOME`) must be on the path.
Every test ends with a line `N passed, N failed`. Tests and formal tasks
listed in `dv/known_failures.lst` are reported as known failures and do not
fail the run. The build options and build times of the testbenches are given
in Verification flow, section Build time.

## Measured results

Each latency and rate is a `MEASURE` line printed by the named test. The
rbh_top_st latencies and rates come from the CI run of 8c232c8, whose store-port open decision
differs from the shipped RTL. Those of rbh_top_smt2 come from `make
dir-smt2` and `make tb-smt2` at 6746799, on the shipped RTL.

| Target | Requirement | Top | Measured | Make target and test | Commit |
|---|---|---|---|---|---|
| Load-to-use on a hit | 3 cycles | rbh_top_st | 3 | `make tb-st` and `make dir-st`, `load_hit_latency` and dir `measure_throughput` | 8c232c8 |
| Load-to-use on a hit | 3 cycles | rbh_top_smt2 | 3. A load that waits in the skid register responds 4 cycles after acceptance (missed, not measured) | `make tb-smt2` and `make dir-smt2`, `load_hit_latency` and dir `measure_throughput` | 6746799 |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_st | 1.0000 loads, 1.0000 stores | `make dir-st`, `measure_throughput` | 8c232c8 |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 loads, 1.0000 stores | `make dir-smt2`, `measure_throughput` | 6746799 |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | rbh_top_st | 1.0000 loads, 1.0000 stores | `make dir-st`, `same_dw_pairs` | 8c232c8 |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 loads, 1.0000 stores | `make dir-smt2`, `same_dw_pairs` | 6746799 |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_st | 1.0000 and 1.0000 in alternate cycles, in bursts with gaps and streaming | `make dir-st`, `turn_taking_throughput` | 8c232c8 |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 and 1.0000 with the harts alternating, in bursts with gaps and with hart 0 or hart 1 streaming, and with both harts presenting in every cycle | `make dir-smt2`, `turn_taking_throughput` and `smt2_round_robin` | 6746799 |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_st | 0.726 (missed) | `make dir-st`, `store_byte_burst` | 2083adf |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_smt2 | not measured | none | |
| Misses to 16 sets issued back to back | requests on consecutive cycles | both tops | consecutive cycles | `make dir-st` and `make dir-smt2`, `sixteen_misses_back_to_back` | 8c232c8, 6746799 |
| Abort event after a conflicting snoop | 6 cycles or less | rbh_top_st | 4, footprints of 1 to 1,024 lines | `make dir-st`, `measure_abort_latency` | 8c232c8 |
| Abort event after a conflicting snoop | 6 cycles or less | rbh_top_smt2 | 4, footprints of 1 to 1,024 lines | `make tb-smt2`, `measure_abort_latency` | 6746799 |
| Abort event after TABORT or interrupt | 6 cycles or less | rbh_top_st | 2 after TABORT and after `irq`, footprints of 1 to 1,024 lines | `make dir-st`, `measure_abort_latency` | 8c232c8 |
| Abort event after TABORT | 6 cycles or less | rbh_top_smt2 | 2, footprints of 1 to 1,024 lines (no interrupt case) | `make tb-smt2`, `measure_abort_latency` | 6746799 |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_st | 3, footprints of 1 to 1,024 lines | `make dir-st`, `measure_commit_latency` | 8c232c8 |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_smt2 | 3, footprints of 1 to 1,024 lines. 4 when a store waits in the skid register (missed) | `make tb-smt2`, `measure_commit_latency`, and `make dir-smt2`, `smt2_commit_latency_skid` | 6746799 |
| Conflicting snoop answered | 12 cycles or less | rbh_top_st | 4 | `make dir-st`, `measure_snoop_bound` | 8c232c8 |
| Conflicting snoop answered | 12 cycles or less | rbh_top_smt2 | 4, for snoops to M, E and I lines outside transactions (no conflicting snoop) | `make tb-smt2`, `measure_snoop_bound` | 6746799 |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_st | 1.24 % of 10,000 (dir), 1.22 % (tb) | `make dir-st` and `make tb-st`, `measure_sig_false_conflicts` | 8c232c8 |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_smt2 | not measured | none | |
| Line and branch coverage | 90 % | both tops | 99.5 % of lines, 99.7 % of branches | `make coverage` | 028c119 |
| Mutants killed | 30 rows, at most 2 waived | all units | 28 killed, 2 waived | `make mutants` | 8c232c8 |

`make coverage` was recorded at 028c119, whose RTL and tests are those of the
CI run of aec2d18, before the two-hart acceptance changed. It merged the unit
and top-level runs of both tops: 1,689 of 1,697 lines and 662 of 664 branches
of the RTL of that commit, with no exclusion, and every one of the 25 cover
points of `rtl/sva/rbh_cover.sv` hit. The point for two harts storing to one
line in one cycle has since been changed to count both stores accepted in one
cycle. The CI run of 8c232c8 stopped before
coverage, because a new test failed (see Known issues).

The two mutants that survived in the CI run of 8c232c8 are waived with
their reasons in Mutation testing, section Waivers.

`make formal` checks the cache body at 2 sets, 2 ways, 2 MSHRs and one hart.
The clearing of the R and W bits and of the transactional buffer entries at
the commit and abort points is proved for every depth. The other properties
are bounded, and no counterexample exists within the CI depths below. A
bounded depth checks an event only if it exceeds the cycle in which the event
is first reached plus the time the property allows it. The deep depths are
run by `make formal FORMAL_RUN=deep` outside CI, and none of its four deep
tasks has been run to the end (see `doc/formal.rst`). `make formal` took
18 minutes with two tasks at a time (`FORMAL_JOBS=2`) on a machine loaded by
other jobs, eight of them on a depth of `isolation_data` that was then cut to
23. The engine times below add up to about 1,415 seconds.

| Property | Proved or bounded | CI depth | Deep depth | Engine time in CI (s) | Events (first cycle) |
|---|---|---|---|---|---|
| Strong isolation, line reads | Bounded | 23 | 32 | 120 | SnpInvalidate of a unique line 21, eviction beat 31 |
| Strong isolation, data | Bounded | 23 | 32 | 260 | clean-copy beat 25, snoop beat 30, eviction beat 31 |
| Atomic commit | Bounded | 24 | not needed | 132 | commit with W lines 21 |
| Abort cleanliness | Bounded | 23 | not needed | 232 | abort with W lines 20 |
| Single writer or multiple readers | Bounded | 20 | 34 | 238 | refill in E 12, SnpInvalidate of a unique line 21, eviction beat 31 |
| Bounded snoop response | Bounded | 33 | 40 | 374 | SnpInvalidate of a unique line 21, snoop answered with data 24 |
| Commit and abort clears | Proved for every depth | unbounded | unbounded | 59 | |

The deep tasks and the reach covers that give the event cycles were run one
task at a time with `sby` on `dv/formal/rbh_cache.sby`, and `make formal
FORMAL_RUN=deep` itself has never finished. The snoop and eviction cycles
were found under narrowed stimulus, so the earliest cycle in the full
environment can only be earlier.

The Rumur models of `make model` completed without error: the message model
with 1,035,659 states and the pipeline model in three runs of 128,622,
152,400 and 575,262 states (interface specification, Protocol models).

## Synthesis

`make synth` synthesizes each top at full size and times the netlist at the
slow corner against the 384 MHz clock, before placement. Each top must keep
260 ps of setup slack as room for wire delay. The method and the worst paths
are given in Synthesis and layout, section Synthesis.

| Top | Commit | Standard cells | Macros | Area | Worst setup slack | Yosys time |
|---|---|---|---|---|---|---|
| rbh_top_st | fc9e81e | 373,020 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 74,388 um2 | +344.4 ps | 8 CPU minutes |
| rbh_top_smt2 | fc9e81e | 505,670 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 89,496 um2 | +228.0 ps | about 36 minutes on the loaded machine |

The shipped RTL differs from that of fc9e81e only in a bound checker.

## Soak

`make soak` runs the random tests of the system testbench on both tops, seed
by seed. The sizes, the hand runs and the faults that the soak found are
given in Verification flow, section Soak.

| Commit | Size | Runs passed | Runs failed | Wall time of the runs |
|---|---|---|---|---|
| 85f2853 | 2 seeds of 500 items per core, both tops | 32 | 0 | 1,100 s with 3 jobs |

## Layout

`make pnr` places and routes the design unit by unit with the stock OpenROAD
flow on ASAP7, because a whole top is far over the 40,000 cells that one
layout run can take. The units, their sizes, the port budgets and the checks
are given in Synthesis and layout, section Layout.

### Results

Nine unit runs pass `make pnr` (every net routed, no router DRC violation,
no negative setup or hold slack at WC and BC): rbh_sig, rbh_wbuf, rbh_coh,
rbh_csr, rbh_txctl and rbh_victim of rbh_top_st, and rbh_coh, rbh_csr,
rbh_txctl and rbh_victim of rbh_top_smt2. The RTL of each unit is unchanged
in the shipped tree since its run. The rbh_arrays run of rbh_top_st was
stopped in its first detailed-routing pass, when the two detailed routes of
rbh_wbuf and rbh_arrays together left less than 1 GB of the machine's 23 GB
free. The other units have not been laid out on the current RTL (see Known
issues).

| Unit | Top | RTL | Placed cells | Cell area | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | Routed nets | DRC | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| rbh_wbuf | rbh_top_st | e85f9eb | 33,008 | 4,486 um2 | 36.3 % | +86.2 ps | +586.7 ps | +11.9 ps | +0.7 ps | 33,145 | 0 | 145 min |
| rbh_sig | rbh_top_st | 835e45b | 18,834 | 2,282 um2 | 34.7 % | +351.7 ps | +1,094.4 ps | +37.6 ps | +3.4 ps | 18,865 | 0 | 154 min |
| rbh_coh | rbh_top_st | e85f9eb | 4,761 | 581 um2 | 33.0 % | +631.2 ps | +828.5 ps | +15.1 ps | +4.3 ps | 5,692 | 0 | 22 min |
| rbh_coh | rbh_top_smt2 | e85f9eb | 4,761 | 581 um2 | 33.0 % | +631.2 ps | +828.5 ps | +15.1 ps | +4.3 ps | 5,692 | 0 | 24 min |
| rbh_csr | rbh_top_st | e85f9eb | 1,364 | 185 um2 | 40.3 % | +683.1 ps | +845.6 ps | +13.7 ps | +3.8 ps | 1,436 | 0 | 13 min |
| rbh_csr | rbh_top_smt2 | e85f9eb | 2,095 | 287 um2 | 38.4 % | +634.2 ps | +821.0 ps | +19.4 ps | +3.8 ps | 2,214 | 0 | 17 min |
| rbh_txctl | rbh_top_st | e85f9eb | 1,013 | 110 um2 | 44.0 % | +788.2 ps | +901.1 ps | +29.8 ps | +2.1 ps | 1,247 | 0 | 6 min |
| rbh_txctl | rbh_top_smt2 | e85f9eb | 1,089 | 115 um2 | 46.2 % | +788.7 ps | +899.0 ps | +38.0 ps | +18.9 ps | 1,323 | 0 | 11 min |
| rbh_victim | rbh_top_st | e85f9eb | 215 | 20 um2 | 44.3 % | +473.9 ps | +760.2 ps | +131.3 ps | +87.0 ps | 262 | 0 | 3 min |
| rbh_victim | rbh_top_smt2 | e85f9eb | 300 | 29 um2 | 43.3 % | +403.7 ps | +729.7 ps | +151.2 ps | +98.7 ps | 363 | 0 | 9 min |

The runs of rbh_coh and rbh_csr used the final `syn/config.mk`. The others
ran before its hold-repair margin of 5 ps was added, rbh_txctl of rbh_top_smt2
with a margin of 20 ps and the rest with none, and they pass without it. The
reason for the margin and for the larger die of rbh_coh are given in
Synthesis and layout, section Layout results.

## Known issues

- The shipped RTL has not been through a full CI run. The last CI run was
  of 8c232c8, whose store-port open decision differs from the shipped RTL.
  On the shipped RTL only the dir smt2 and tb smt2 suites have run (at
  6746799), and tb-st, dir-st, the unit tests, mutants, formal, lint and elab
  have not.
- The CI run of 8c232c8 (`.ci/run` on a clean clone with an empty HOME) took
  2,083 s (35 minutes) on eight cores, with a synthesis of rbh_top_smt2
  sharing the machine and a load average of 7 to 12 while the testbenches
  built. It failed on the new tb smt2 test `random_turns` (listed since), so
  `make coverage` did not run in it. It is past the half-hour aim.
- `make coverage` has not run on the RTL with the two-hart acceptance. Its
  last figures are those of 028c119.
- The test plan's cover points are collected only in part. `make coverage`
  checks the 25 points of `rtl/sva/rbh_cover.sv`, and the other points listed
  in the test plan (Cover points) are not collected.
- In rbh_top_smt2 a load that waits one cycle in the load skid register,
  because both harts were accepted in that cycle, responds 4 cycles after
  acceptance instead of the 3 of the load-to-use target. No test measures it
  from acceptance.
- In rbh_top_smt2 a transactional store that waits in the store skid
  register and was accepted with its hart's TCOMMIT puts the commit point
  4 cycles after the TCOMMIT, against the 3-cycle commit target (dir
  `smt2_commit_latency_skid`, measured 4).
- Strided 4-byte stores to one bank of different lines all sit in one way,
  so each needs a read and a write of one single-port macro. They run at
  0.726 stores per cycle (dir `store_byte_burst`) and 500 per 1,000 cycles
  (tb `store_byte_burst`).
- Strided and byte stores and signature false conflicts are measured on
  rbh_top_st only, because `store_byte_burst` and
  `measure_sig_false_conflicts` are in neither two-hart test list.
- On rbh_top_smt2 the path from `rst_n` to the store port's open register
  has +228.0 ps of setup slack before placement at fc9e81e, under the 260 ps
  kept for wire delay (see Synthesis). Taking `rst_n` out of the take terms of
  the open decision gave +157.7 ps, because `rst_n` also reaches the decision
  through unit outputs that are gated with it (wake-up valid, port hold), so
  that change was not kept. Before placement the reset net is not buffered.
- The formal checks are bounded except for the commit and abort clears. PDR
  gave no proof of the other properties within 10 to 13 minutes each, and
  the invariants that k-induction would need are not written. The isolation
  data check reaches 23 cycles in CI and needs 32, because the first DAT-out
  beats are a clean copy in cycle 25, a snoop in cycle 30 and an eviction in
  cycle 31, so no DAT-out beat is checked against the marker. The line-read
  check also reaches 23 and needs 32.
- The single-writer check reaches 20 cycles in CI and needs 34. The snoop
  check reaches 33 cycles in CI and needs 40, because the first snoop
  answered with data is accepted in cycle 24. CI checks the data bound only
  for snoops accepted up to cycle 17.
- `make formal FORMAL_RUN=deep` has never finished. From the measured time
  per cycle, `snoop_deep` needs about two hours on one loaded core,
  `isolation_read_deep` and `isolation_data_deep` several hours and
  `swmr_deep` several days, against one hour asked.
- `make pnr` does not pass. Only rbh_sig of rbh_top_st is routed and passes.
  rbh_wbuf and rbh_mshr of rbh_top_st reached global routing, and no unit of
  rbh_top_smt2 has been laid out (see Layout).
- `make gatesim` has not been recorded on the rbh_top_smt2 netlist of
  fc9e81e (see Layout).
- `make soak` is short (2 seeds of 500 items per core) and was not run on
  the two-hart acceptance. The new smt2 random tests (`random_turns`,
  `random_alternate`, `random_bursts`, `random_stream`) have run only in
  `make test` at their fixed seeds.
- The message model runs three caches with one line, because three caches
  with two lines do not finish within five minutes (2.05 million states
  explored and 241,000 still queued at the limit). The pipeline model runs
  one set with cuts listed in the Protocol models section of the interface
  specification. On a fully loaded machine its third run took 330 s and
  exceeded the limit of `make model`.
