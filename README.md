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
- Store pipe that performs stores at S2 into the merge buffer, with an
  8-entry held-store buffer for stores that wait for an MSHR slot, retried
  on MSHR events and kept in order per line, and clean-copy pushes for the
  first transactional store to a dirty line.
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
| `make mutants-top` | the 24 planted faults of `dv/mutants/mutants_top.tsv`, each run against the system test and the directed tests of its area (outside CI) |
| `make coverage` | line and branch coverage of the shipped RTL and the cover points of `rtl/sva/rbh_cover.sv`, merged from the `make test` runs (90 % required, exclusions in `dv/coverage/exclude.lst`) |
| `make formal` | SymbiYosys proofs, bounded checks and reach covers of the cache body at proof size, started from a legal cache state (see Formal proofs) |
| `make soak` | the random tests of both tops for 4 seeds of 2,000 items per core |
| `make model` | Rumur protocol models (installs rumur) |
| `make model-full` | the message model at three caches and two lines, which runs for hours |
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

Each latency and rate is a `MEASURE` line printed by the named test. Every
figure below comes from one `.ci/run` of 4a796e2 on a clean clone with an
empty HOME, whose RTL and tests are those of the shipped tree. The run of
4718e17 gave the same figures.

| Target | Requirement | Top | Measured | Make target and test |
|---|---|---|---|---|
| Load-to-use on a hit | 3 cycles | rbh_top_st | 3, also streaming and under a plain or transactional miss | `make dir-st`, `load_hit_latency`, `measure_throughput` and `load_hit_under_miss`; `make tb-st`, `load_hit_latency` |
| Load-to-use on a hit | 3 cycles | rbh_top_smt2 | 3 from entry, also streaming and under a miss. A load that waits in the skid register responds 4 cycles after acceptance (missed, not measured) | `make dir-smt2`, the same tests; `make tb-smt2`, `load_hit_latency` |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_st | 1.0000 loads, 1.0000 stores | `make dir-st`, `measure_throughput` |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 loads, 1.0000 stores | `make dir-smt2`, `measure_throughput` |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | both tops | 1.0000 loads, 1.0000 stores | `make dir-st` and `make dir-smt2`, `same_dw_pairs` |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_st | 1.0000 and 1.0000 in alternate cycles, in bursts with gaps and streaming | `make dir-st`, `turn_taking_throughput` |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 and 1.0000 with the harts alternating, in bursts with gaps, with hart 0 or hart 1 streaming, and with both harts presenting in every cycle | `make dir-smt2`, `turn_taking_throughput` and `smt2_round_robin` |
| Byte stores to one doubleword | 1 per cycle | both tops | 1,000 per 1,000 cycles | `make tb-st` and `make tb-smt2`, `store_byte_burst` |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_st | 0.726 (dir), 500 per 1,000 cycles (tb), missed | `make dir-st` and `make tb-st`, `store_byte_burst` |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_smt2 | 0.718 (dir), 500 per 1,000 cycles (tb), missed | `make dir-smt2` and `make tb-smt2`, `store_byte_burst` |
| Store hits to other lines beside held stores | 1 store per cycle | rbh_top_st | 149 of 150 cycles with one held store and 149 with two. Port closed 6 and 7 cycles after the refill, one per woken and held store | `make dir-st`, `store_hold_retry_throughput` |
| Store hits to other lines beside held stores | 1 store per cycle | rbh_top_smt2 | 150 of 150 cycles with one held store and 150 with two. Port closed 7 and 8 cycles after the refill | `make dir-smt2`, `store_hold_retry_throughput` |
| Misses to 16 sets issued back to back | requests on consecutive cycles | both tops | consecutive cycles | `make dir-st` and `make dir-smt2`, `sixteen_misses_back_to_back` |
| Abort event after a conflicting snoop | 6 cycles or less | both tops | 4, footprints of 1 to 1,024 lines | `make dir-st` and `make dir-smt2`, `measure_abort_latency`; `make tb-st` and `make tb-smt2`, `measure_abort_latency` |
| Abort event after TABORT or interrupt | 6 cycles or less | both tops | 2 after TABORT and after `irq`, footprints of 1 to 1,024 lines | `make dir-st` and `make dir-smt2`, `measure_abort_latency` |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_st | 3, footprints of 1 to 1,024 lines | `make dir-st`, `measure_commit_latency`; `make tb-st`, `measure_commit_latency` |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_smt2 | 3, also when the committing hart's store waits in the skid register (that store then responds with the commit event) | `make tb-smt2` and `make dir-smt2`, `measure_commit_latency`; `make dir-smt2`, `smt2_commit_latency_skid` |
| Conflicting snoop answered | 12 cycles or less | both tops | 4 (last data beat 7 in tb) | `make dir-st` and `make dir-smt2`, `measure_snoop_bound`; `make tb-st` and `make tb-smt2`, `measure_snoop_bound` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_st | 1.24 % of 10,000 (dir), 122 per 10,000 (tb) | `make dir-st` and `make tb-st`, `measure_sig_false_conflicts` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_smt2 | 1.24 % for hart 0 and 1.41 % for hart 1 (dir), 122 per 10,000 for hart 0 (tb) | `make dir-smt2` and `make tb-smt2`, `measure_sig_false_conflicts` |
| Line and branch coverage | 90 % | both tops | 99.6 % of lines (1,795 of 1,803), 99.7 % of branches (704 of 706), 97 of 98 cover points hit and 1 excluded as unreachable | `make coverage` |
| Mutants killed | 30 rows, at most 2 waived | all units | 28 killed, 2 waived | `make mutants` |

That CI run stopped before its coverage step, because a formal task timed
out (see Known issues), so `python3 dv/coverage/check.py build`, the
checker of `make coverage`, was run by hand on its data. It merged the 10
unit runs, 132 rbh_top_st runs and 114 rbh_top_smt2 runs, with no line or
branch exclusion. The two mutants that
survived are waived with their reasons in Mutation testing, section Waivers.

`make formal` checks the cache body at 2 sets, 2 ways, 2 MSHRs and one hart,
with an unconstrained snoop source. Every task starts from a legal cache state
instead of from reset: line valid, unique and dirty bits, PLRU bits and the
directory record are free in the first cycle, held to the rules that the
single-writer check asserts in every cycle, with no R or W bit, transaction,
MSHR, buffer or pipeline entry (Formal proofs, section Start state). The
clearing of the R and W bits and of the transactional buffer entries at the
commit and abort points is proved for every depth. The other properties are
bounded. The reach covers run in CI in the same environment, and `make
formal` fails when a depth is less than the cycle of a property's last event
plus the time the property allows. The figures below are those of one `make
formal` run of the formal harness on the RTL before the held-store buffer,
three tasks at a time on a loaded machine, 2,857 seconds of engine time in
all. The run inside the final `.ci/run` is described under Measured results.

| Property | Proved or bounded | CI depth | Engine time (s) | Events (first cycle) |
|---|---|---|---|---|
| Strong isolation, line reads | Bounded | 14 | 265 | snoop line read 5, eviction line read 7 |
| Strong isolation, data on DAT-out | Bounded | 12 | 614 | snoop beat 8, clean-copy beat 9, eviction beat 11 |
| Strong isolation, data in the write-back buffer | Bounded | 9 | 101 | eviction line read 7 |
| Atomic commit | Bounded | 12 | 118 | commit with W lines 5 |
| Abort cleanliness | Bounded | 9 | 100 | abort with W lines 5 |
| Single writer or multiple readers | Bounded | 13 | 534 | SnpInvalidate of a unique line accepted 2 and answered 6, eviction beat 11, refill in E 12 |
| Bounded snoop response | Bounded | 16 | 258 | SnpInvalidate of a unique line 2, snoop answered with data 2 |
| Bounded snoop response, data beats | Bounded, fails (known) | 19 | 379 | snoop answered with data 2, counterexample in cycle 18 |
| Commit and abort clears | Proved for every depth | unbounded | 106 | |
| Reach covers | Cover | 20 | 382 | all 11 events reached |

The Rumur models of `make model` completed without error: the message model
at three caches and one line with 1,035,659 states, and the pipeline model in
three runs of 128,622, 152,400 and 575,262 states (interface specification,
Protocol models). The message model at the required two lines (`make
model-full`) has not finished (see Known issues).

## Synthesis

`make synth` synthesizes each top at full size and times the netlist at the
slow corner against the 384 MHz clock, before placement. Each top must keep
260 ps of setup slack as room for wire delay. The method and the worst paths
are given in Synthesis and layout, section Synthesis.

| Top | Commit | Standard cells | Macros | Area | Worst setup slack | Yosys time |
|---|---|---|---|---|---|---|
| rbh_top_st | 4a796e2 | 382,343 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 75,523 um2 | +451.8 ps | 12 minutes (11.8 CPU minutes) |
| rbh_top_smt2 | 4a796e2 | 513,907 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 90,504 um2 | +408.4 ps | 18 minutes (18.1 CPU minutes) |

Both tops keep the 260 ps margin. The two syntheses ran side by side while
the soak and a `make formal` run shared the machine. The RTL of 4a796e2 is
that of the shipped tree. Against b8cf9db, whose only RTL difference is the
grant flag of the MSHR entries (16 flops and their gating), rbh_top_st grew
by 9,066 cells and 875 um2 and rbh_top_smt2 by 10,896 cells and 1,098 um2.
The cause of that growth has not been looked into.

## Soak

`make soak` runs the random tests of the system testbench on both tops, seed
by seed. The sizes, the hand runs and the faults that the soak found are
given in Verification flow, section Soak.

| Commit | Size | Runs passed | Runs failed | Wall time of the runs |
|---|---|---|---|---|
| 4a796e2 | 4 seeds of 2,000 items per core, both tops (the default) | 80 | 0 | 2,258 s with 7 jobs, builds included |
| 85f2853 | 2 seeds of 500 items per core, both tops | 32 | 0 | 1,100 s with 3 jobs |

## Layout

`make pnr` places and routes the design unit by unit with the stock OpenROAD
flow on ASAP7, because a whole top is far over the 40,000 cells that one
layout run can take. The units, their sizes, the port budgets and the checks
are given in Synthesis and layout, section Layout.

### Results

Fourteen unit runs pass `make pnr` (every net routed, no router DRC
violation, no negative setup or hold slack at WC and BC): rbh_sig, rbh_wbuf,
rbh_snoop, rbh_ldpipe, rbh_coh, rbh_csr, rbh_txctl and rbh_victim of
rbh_top_st, and rbh_snoop, rbh_ldpipe, rbh_coh, rbh_csr, rbh_txctl and
rbh_victim of rbh_top_smt2. The RTL of each of these units is unchanged in
the shipped tree since its run. The runs that did not finish are listed
under Known issues.

| Unit | Top | RTL | Placed cells | Cell area | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | Routed nets | DRC | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| rbh_wbuf | rbh_top_st | e85f9eb | 33,008 | 4,486 um2 | 36.3 % | +86.2 ps | +586.7 ps | +11.9 ps | +0.7 ps | 33,145 | 0 | 145 min |
| rbh_snoop | rbh_top_st | ab3272a | 20,740 | 2,560 um2 | 40.0 % | +286.2 ps | +667.4 ps | +17.3 ps | +3.7 ps | 21,875 | 0 | 54 min |
| rbh_snoop | rbh_top_smt2 | ab3272a | 20,395 | 2,656 um2 | 39.3 % | +232.5 ps | +646.6 ps | +19.5 ps | +1.8 ps | 21,535 | 0 | 51 min |
| rbh_ldpipe | rbh_top_st | ab3272a | 5,804 | 690 um2 | 40.7 % | +478.9 ps | +751.0 ps | +6.7 ps | +1.8 ps | 6,795 | 0 | 31 min |
| rbh_ldpipe | rbh_top_smt2 | ab3272a | 6,587 | 786 um2 | 41.5 % | +460.4 ps | +738.0 ps | +23.5 ps | +3.1 ps | 7,628 | 0 | 36 min |
| rbh_sig | rbh_top_st | 835e45b | 18,834 | 2,282 um2 | 34.7 % | +351.7 ps | +1,094.4 ps | +37.6 ps | +3.4 ps | 18,865 | 0 | 154 min |
| rbh_coh | rbh_top_st | e85f9eb | 4,761 | 581 um2 | 33.0 % | +631.2 ps | +828.5 ps | +15.1 ps | +4.3 ps | 5,692 | 0 | 22 min |
| rbh_coh | rbh_top_smt2 | e85f9eb | 4,761 | 581 um2 | 33.0 % | +631.2 ps | +828.5 ps | +15.1 ps | +4.3 ps | 5,692 | 0 | 24 min |
| rbh_csr | rbh_top_st | e85f9eb | 1,364 | 185 um2 | 40.3 % | +683.1 ps | +845.6 ps | +13.7 ps | +3.8 ps | 1,436 | 0 | 13 min |
| rbh_csr | rbh_top_smt2 | e85f9eb | 2,095 | 287 um2 | 38.4 % | +634.2 ps | +821.0 ps | +19.4 ps | +3.8 ps | 2,214 | 0 | 17 min |
| rbh_txctl | rbh_top_st | e85f9eb | 1,013 | 110 um2 | 44.0 % | +788.2 ps | +901.1 ps | +29.8 ps | +2.1 ps | 1,247 | 0 | 6 min |
| rbh_txctl | rbh_top_smt2 | e85f9eb | 1,089 | 115 um2 | 46.2 % | +788.7 ps | +899.0 ps | +38.0 ps | +18.9 ps | 1,323 | 0 | 11 min |
| rbh_victim | rbh_top_st | e85f9eb | 215 | 20 um2 | 44.3 % | +473.9 ps | +760.2 ps | +131.3 ps | +87.0 ps | 262 | 0 | 3 min |
| rbh_victim | rbh_top_smt2 | e85f9eb | 300 | 29 um2 | 43.3 % | +403.7 ps | +729.7 ps | +151.2 ps | +98.7 ps | 363 | 0 | 9 min |

The runs of rbh_coh, rbh_csr, rbh_snoop and rbh_ldpipe used the final
`syn/config.mk`. The others ran before its hold-repair margin of 5 ps was added, rbh_txctl of rbh_top_smt2
with a margin of 20 ps and the rest with none, and they pass without it. The
reason for the margin and for the larger die of rbh_coh are given in
Synthesis and layout, section Layout results.

`make gatesim` passes on the netlists of both tops from `make synth` at
4a796e2 (23 checks each, every control output known after reset and through
the test).

## Known issues

- `.ci/run` of 4718e17 on a clean clone with an empty HOME passed in
  2,253 s (37 minutes) on eight cores, past the half-hour aim, with
  no other job on the machine (load average 0.15 at the start and
  1.24 at the end). The longest steps were the builds of the tb smt2
  and dir smt2 testbenches, 1,943 s and 1,730 s, beside the mutant
  builds. An earlier run of 4a796e2 failed because the formal snoop task
  timed out at depth 32: sby counts the time limit of a task from its own
  start, also while it waits for one of the three job slots, and the snoop
  task had waited 22 minutes. The CI tasks now start longest first with a
  limit of 3,600 s.
- `make coverage` checks 98 cover points of `rtl/sva/rbh_cover.sv`. Three
  points of the test plan are not collected: a clean-copy push with the
  write-back buffer full, and the two-hart points for each cross-hart abort
  rule and for a woken request that finds its line invalid. The pair of a
  nesting abort and an explicit abort in one cycle is excluded in
  `dv/coverage/cover_exclude.lst`, because both need a command and a hart
  transfers one command per cycle.
- In rbh_top_smt2 a load that waits one cycle in the load skid register,
  because both harts were accepted in that cycle, responds 4 cycles after
  acceptance instead of the 3 of the load-to-use target. The interface
  specification counts the latency from entry. No test measures a hit load
  from acceptance.
- In rbh_top_smt2 a transactional store that waits in the store skid
  register and was accepted with its hart's TCOMMIT puts the commit point
  4 cycles after the TCOMMIT, against the 3-cycle commit target (dir
  `smt2_commit_latency_skid`, measured 4). Letting the committing hart's
  store enter first does not help when that hart's load was accepted in the
  same cycle, because the store must then enter after the load. A fix needs
  the load check to see an older store waiting in S1, or a commit point that
  takes a store performed in its own cycle.
- Strided 4-byte stores to one bank of different lines need a read and a
  write of one single-port macro each. They run at 0.726 stores per cycle on
  rbh_top_st and 0.718 on rbh_top_smt2 (dir `store_byte_burst`), and at 500
  per 1,000 cycles on both tops (tb `store_byte_burst`).
- A store that finds the parked-request slots of its line's MSHR full waits
  in the hold FIFO, and the hold FIFO retries only its head, every 8 cycles.
  Each retry closes the store port for a cycle, the held store takes a place
  of the 4-entry FIFO's room for the whole refill, and a store hit that lost
  its tag read to an allocation goes into the FIFO behind it, with every
  later store to that line. The port then accepts 36 of 150 store hits with
  one such store and 79 of 150 with two, and stays closed until 27 and 16
  cycles after the refill (dir `store_hold_retry_throughput`). The cause
  was found by reading the RTL, and no fix has been built.
- Woken stores close the store port one cycle each. With 16 stores woken by
  four refills under a stream of store hits, the port was closed 16 cycles
  and took 0.9615 stores per cycle (dir `store_wake_throughput`).
- The interface specification leaves free the outcome of a TCOMMIT whose own
  store misses beside the other hart's store to the line. The design
  commits exactly when the other hart's store enters the store pipe first
  (34 of 68 runs of dir smt2 `smt2_pair_commit_miss_commit`).
- The rule for an access checked in the other hart's commit-point or
  abort-point cycle is tested in its commit column only (dir smt2
  `smt2_access_in_commit_cycle`). The abort column, conflicts of both harts
  in one cycle and a store check in the cycle of a signature hit have no
  directed test.
- Dir smt2 `smt2_replayed_load_order` replays a load behind the other hart's
  store to its doubleword, but only 8 of its 112 runs replay, each for 3
  cycles, so longer replays are not driven.
- Verilator 5.052 loses the writes through a class handle made by a function
  that is no class method and is called from an `always` block without a
  timing control. The system testbench's entry-order model was such a
  function and is now a method of the core model. A count of the writes in
  the C++ that Verilator generated for every testbench, with and without its
  gate optimization, found no other lost write. Line coverage counts such a
  function as run, so it cannot show the loss.
- A WriteBackAck that arrives after the WriteBack request and before its data
  beats is taken as the acknowledgment instead of being dropped as an
  unexpected message with ERR bit 1 (dir `wb_ack_before_data`). The
  write-back buffer entry is still freed only after its beats leave, so no
  data is lost, but the home's own acknowledgment then sets ERR bit 1. The
  fix is in rbh_wbuf, whose layout it would void, and it has not been made.
- A DAT-in beat and an UpgradeGrant for one MSHR accepted in the same cycle
  are both taken. A beat or a second grant from the next cycle on is
  dropped with ERR set (dir `upgrade_grant_then_data` and
  `upgrade_grant_twice`). The interface specification gives no order for the
  same-cycle case.
- These directed tests have run on rbh_top_st only and are not in the
  rbh_top_smt2 list: `store_wake_throughput`, `store_hold_retry_throughput`,
  `proto_err_dat_late_beat`, `miss_refill_interleave`, `wb_ack_before_data`,
  `upgrade_grant_then_data`, `cover_event_snoop_late` and
  `cover_abort_pairs`.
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
  `swmr_deep` several days.
- `make pnr` does not pass for every unit, after three attempts. The runs
  that did not finish, with the stage each reached on the shipped RTL of its
  unit:
  - rbh_arrays of rbh_top_st (29,864 cells and 22 macros after synthesis)
    was stopped in the fourth pass of detailed routing. The first pass left
    10,218 violations, the second 2,724 and the third 2,324, with the router
    at 14.0 GB.
  - rbh_stpipe of rbh_top_st (38,026 cells after synthesis) finished global
    routing with +0.5 ps of setup slack at WC, so its detailed route may well
    end in a setup violation. Its detailed route was not run, because it
    needs about 11 GB beside that of rbh_arrays.
  - rbh_sig of rbh_top_smt2 (25,223 cells) finished global routing with
    +333.6 ps of setup slack at WC and was stopped in the first pass of
    detailed routing.
  - rbh_mshr of both tops, and rbh_stpipe, rbh_arrays and rbh_wbuf of
    rbh_top_smt2, have not been laid out on the shipped RTL.

  No release is tagged, because a release needs every unit to pass.
- The message model runs three caches with one line, because three caches
  with two lines do not finish within five minutes (2.05 million states
  explored and 241,000 still queued at the limit). The pipeline model runs
  one set with cuts listed in the Protocol models section of the interface
  specification. On a fully loaded machine its third run took 330 s and
  exceeded the limit of `make model`.
