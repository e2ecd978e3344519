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
  makes its entry send CompAck and request the line again. An eviction that
  waits for a write-back entry waits beside the allocation pipe, so later
  misses to other sets send their reads meanwhile.
- 8-entry write-back buffer for WriteBack and Evict, which answers snoops for
  lines it holds. A write-back of a line leaves only after the CompAck of
  that line's read.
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

Test command: `make -j$(nproc) MUTANTS_TOP=ci formal test mutants mutants-top lint elab coverage`.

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
| `make mutants-top` | the 24 planted faults of `dv/mutants/mutants_top.tsv`, each run against the system test and the directed tests of its area. `MUTANTS_TOP=ci`, which the test command uses, runs rows t01, t08, t10, t11, t12, t14, t15, t18, t20, t22 and t23 against the system test of rbh_top_st alone |
| `make coverage` | line and branch coverage of the shipped RTL and the cover points of `rtl/sva/rbh_cover.sv`, merged from the `make test` runs (90 % required, exclusions in `dv/coverage/exclude.lst`) |
| `make formal` | SymbiYosys proofs, bounded checks and reach covers of the cache body at proof size, started from a legal cache state (see Formal proofs) |
| `make soak` | the random tests of both tops for 4 seeds of 2,000 items per core |
| `make model` | Rumur protocol models (installs rumur): the message model at three caches with one line and, cut down, with two lines, and four runs of the pipeline model |
| `make model-full` | the message model at one line without shortcuts, then at two lines without the cuts, with two caches and with three caches, which runs for hours and has not finished at three caches (see Known issues) |
| `make model-bounded` | the message model without the cuts at three caches and two lines to a depth of 13 steps |
| `make synth` | OpenROAD flow synthesis of both tops on ASAP7 and a timing summary of each netlist |
| `make gatesim` | Icarus simulation of a synthesized netlist from an unknown state |
| `make pnr` | OpenROAD layout of each unit of both tops and its layout checks |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and,
for synthesis and layout, the OpenROAD flow (`FLOW_HOME`) must be on the path.
Every test ends with a line `N passed, N failed`. A line of
`dv/known_failures.lst` waives one named check of a test or formal task, and
any other failure of that run still fails it (Verification flow, section Known
failures). The build options and build times of the testbenches are given
in Verification flow, section Build time.

## Measured results

Each latency and rate is a `MEASURE` line printed by the named test. The
figures below, other than the rows named in the next paragraph, come from one
`.ci/run` of 844a317 on a clean clone with an empty HOME, on the RTL before
the snoop, write-back order and miss-path changes of the shipped tree. The
same tests passed against their targets in the `.ci/run` of 1adc380, but
their printed figures were not compared row by row. The run of 844a317 passed in
1,264 s (21 minutes) on the eight cores of an otherwise idle machine (load
average 1.5 at the start), with 7,220 s of user and 484 s of system CPU
time. The two-core time is given under Known issues.

The rows of the snoop data behind queued clean copies, of the miss beside a
waiting eviction and of the response after the last refill beat come from
the `.ci/run` of 1adc380 on a clean clone with an empty HOME, on the eight
cores of the machine, in which tb st passed 56 tests and tb smt2 54 with 1
known failure each, dir st 107 with 2 known failures, dir smt2 112 with 1
known failure, the 11 unit runs, `make formal` 21 checks with 2 known
failures (`cover_order`, `snoop_data`), `make mutants` with 28 killed and 2
waived, the 11 rows of `MUTANTS_TOP=ci` killed, and lint and elab clean, in
2,932 s. It failed only at the coverage check, whose test for files with
procedural code matched the word "always" in a comment of `rtl/rbh_arrays.v`,
which now holds only instances. The check now looks for `always` blocks,
and run again on the data of the same run it passed with 99.8 % of lines
(1,996 of 2,000), 99.9 % of branches (801 of 802) and 105 cover points (1
excluded). The whole test command has not been run again after that fix.

The rows of the same-doubleword streams, of the reads of more misses than
MSHRs, of the byte and strided stores and of the snoop of a committed line
with its copy queued come from the `.ci/run` of d7cdd07, whose RTL is that
of the shipped tree, on a clean clone with an empty HOME. In it tb st passed
58 tests and tb smt2 55 with 1 known failure each, dir st 126 and dir smt2
131 with 3 known failures each, and `make formal` 22 checks with 1 known
failure (`cover_order`), with the 11 unit runs, `make mutants` with 28
killed and 2 waived, the 11 rows of `MUTANTS_TOP=ci` killed, coverage at
99.7 % of lines (2,028 of 2,034) and 99.8 % of branches (818 of 820) with 105
cover points (1 excluded), and lint and elab clean. It passed in 2,121 s on
the eight cores of the machine, while layout runs and a synthesis shared it.
The other rows were not compared with that run row by row.

| Target | Requirement | Top | Measured | Make target and test |
|---|---|---|---|---|
| Load-to-use on a hit | 3 cycles | rbh_top_st | 3, also streaming and under a plain or transactional miss | `make dir-st`, `load_hit_latency`, `measure_throughput` and `load_hit_under_miss`; `make tb-st`, `load_hit_latency` |
| Load-to-use on a hit | 3 cycles | rbh_top_smt2 | 3 from entry, also streaming and under a miss. A load that waits in the skid register responds 4 cycles after acceptance (missed, not measured) | `make dir-smt2`, the same tests; `make tb-smt2`, `load_hit_latency` |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_st | 1.0000 loads, 1.0000 stores | `make dir-st`, `measure_throughput` |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 loads, 1.0000 stores | `make dir-smt2`, `measure_throughput` |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | both tops | 1.0000 loads, 1.0000 stores | `make dir-st` and `make dir-smt2`, `same_dw_pairs` |
| Same-hart load and store streams to one doubleword, 600 of each presented in every cycle with full byte enables, rotating bytes and disjoint halves | 1 load and 1 store per cycle | both tops, each hart of rbh_top_smt2 | no cycle with either port closed, 600 cycles for 600 of each. With a snoop line read in mid-stream, 1,218 cycles for 600 loads on rbh_top_st (Known issues) | `make dir-st` and `make dir-smt2`, `same_dw_stream_full`, `same_dw_stream_rotate`, `same_dw_stream_halves` and `same_dw_stream`; `same_dw_replay_drain` |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_st | 1.0000 and 1.0000 in alternate cycles, in bursts with gaps and streaming | `make dir-st`, `turn_taking_throughput` |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 and 1.0000 with the harts alternating, in bursts with gaps, with hart 0 or hart 1 streaming, and with both harts presenting in every cycle | `make dir-smt2`, `turn_taking_throughput` and `smt2_round_robin` |
| Byte stores to one doubleword | 1 per cycle | both tops | 1.000 (dir), 1,000 per 1,000 cycles (tb) | `make dir-st`, `make dir-smt2`, `make tb-st` and `make tb-smt2`, `store_byte_burst` |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_st | 0.572 (dir), 500 per 1,000 cycles (tb), missed | `make dir-st` and `make tb-st`, `store_strided_rate` |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_smt2 | 0.562 (dir), 500 per 1,000 cycles (tb), missed | `make dir-smt2` and `make tb-smt2`, `store_strided_rate` |
| Store hits to other lines beside held stores | 1 store per cycle | rbh_top_st | 149 of 150 cycles with one held store and 149 with two. Port closed 6 and 7 cycles after the refill, one per woken and held store | `make dir-st`, `store_hold_retry_throughput` |
| Store hits to other lines beside held stores | 1 store per cycle | rbh_top_smt2 | 150 of 150 cycles with one held store and 150 with two. Port closed 7 and 8 cycles after the refill | `make dir-smt2`, `store_hold_retry_throughput` |
| Misses to 16 sets issued back to back | requests on consecutive cycles | both tops | consecutive cycles | `make dir-st` and `make dir-smt2`, `sixteen_misses_back_to_back` |
| Reads of more load misses than MSHRs, to different sets | first 16 reads on consecutive cycles | both tops, each hart of rbh_top_smt2 | with 20 and 32 loads, reads 1 cycle apart and the sixteenth 37 cycles after the first acceptance, as with 16 loads alone. With 24 misses, every third a store, largest gap 5 and sixteenth read at 36, against 6 and 42 with 16 such misses alone | `make dir-st` and `make dir-smt2`, `miss_burst_20`, `miss_burst_32`, `miss_burst_mixed` and `misses_beyond_mshrs` |
| Abort event after a conflicting snoop | 6 cycles or less | both tops | 4, footprints of 1 to 1,024 lines | `make dir-st` and `make dir-smt2`, `measure_abort_latency`; `make tb-st` and `make tb-smt2`, `measure_abort_latency` |
| Abort event after TABORT or interrupt | 6 cycles or less | both tops | 2 after TABORT and after `irq`, footprints of 1 to 1,024 lines | `make dir-st` and `make dir-smt2`, `measure_abort_latency` |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_st | 3, footprints of 1 to 1,024 lines | `make dir-st`, `measure_commit_latency`; `make tb-st`, `measure_commit_latency` |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_smt2 | 3, also when the committing hart's store waits in the skid register (that store then responds with the commit event) | `make tb-smt2` and `make dir-smt2`, `measure_commit_latency`; `make dir-smt2`, `smt2_commit_latency_skid` |
| Conflicting snoop answered | 12 cycles or less | both tops | 4 (last data beat 7 in tb) | `make dir-st` and `make dir-smt2`, `measure_snoop_bound`; `make tb-st` and `make tb-smt2`, `measure_snoop_bound` |
| Snoop data behind queued clean copies | second data beat within 14 cycles of acceptance (interface specification, Snoop timing) | rbh_top_st | 11 behind up to 4 queued copies, 10 behind a full queue, 12 after an abort with the copy queued, 10 with refill beats into the drained way, 13 for a line committed with its copy queued, 7 in tb (`random_clean_copy_snoops` included) | `make dir-st`, `snoop_queued_copies`, `snoop_queued_copies_full`, `snoop_after_abort_copy`, `snoop_drain_refill_way`, `snoop_commit_queued_copy`; `make tb-st`, `random_clean_copy_snoops` |
| Snoop data behind queued clean copies | second data beat within 14 cycles of acceptance | rbh_top_smt2 | 11 behind up to 4 queued copies, 12 with the queue full from both harts, 10 behind a full queue of the other test, 12 after an abort with the copy queued, 10 with refill beats into the drained way, 7 in tb | `make dir-smt2`, `snoop_queued_copies`, `snoop_copy_worst`, `snoop_queued_copies_full`, `snoop_after_abort_copy`, `snoop_drain_refill_way`; `make tb-smt2`, `random_clean_copy_snoops` |
| Read of a miss to a free way while an eviction waits for a write-back entry | as with an empty write-back buffer (interface specification, Write-back buffer) | both tops | 9 cycles from acceptance with the buffer empty and 9 with an eviction waiting, for each hart | `make dir-st` and `make dir-smt2`, `miss_beside_waiting_eviction` |
| Response after the last refill beat of a miss alone in its MSHR | 8 cycles, 9 for a load and 10 for a store with a port access in every cycle (interface specification, Accesses) | rbh_top_st | 8 for plain and transactional loads and stores, 9 and 10 with the port busy | `make dir-st`, `refill_response_bound` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_st | 1.24 % of 10,000 (dir), 122 per 10,000 (tb) | `make dir-st` and `make tb-st`, `measure_sig_false_conflicts` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_smt2 | 1.24 % for hart 0 and 1.41 % for hart 1 (dir), 122 per 10,000 for hart 0 (tb) | `make dir-smt2` and `make tb-smt2`, `measure_sig_false_conflicts` |
| Line and branch coverage | 90 % | both tops | 99.7 % of lines (2,028 of 2,034), 99.8 % of branches (818 of 820), 104 of 105 cover points hit and 1 excluded as unreachable (run of d7cdd07) | `make coverage` |
| Mutants killed | 30 rows, at most 2 waived | all units | 28 killed, 2 waived | `make mutants` |
| Top-level mutants | none set | both tops | 24 of 24 run on the RTL of b42c6e9: 21 killed, 2 equivalent and waived (t07, t16), 1 survived (t17) | `make mutants-top`; CI runs 11 of the killed rows (`MUTANTS_TOP=ci`) |

`make coverage` merged the 11 unit runs and the runs of both tops with no
line or branch exclusion. The two mutants of `make mutants` that survived are
waived with their reasons in Mutation testing, section Waivers. In the same
`.ci/run` the 11 rows of `MUTANTS_TOP=ci` were killed. Its `make formal` run
is given below.

`make formal` checks the cache body at 2 sets, 2 ways, 2 MSHRs and one hart,
with an unconstrained snoop source. Every task starts from a legal cache state
instead of from reset: line valid, unique and dirty bits, PLRU bits and the
directory record are free in the first cycle, held to the rules that the
single-writer check asserts in every cycle, with no R or W bit, transaction,
MSHR, buffer or pipeline entry (Formal proofs, section Start state). The
clearing of the R and W bits and of the transactional buffer entries at the
commit and abort points is proved for every depth, and a reach cover shows an
abort point with a transactional store in the held-store buffer at proof size
(cycle 5), so that part of the proof is not vacuous. The other properties are
bounded. The reach covers run in CI in the same environment, and `make
formal` fails when a depth is less than the cycle of a property's last event
plus the time the property allows. A third cover task looks for a clean copy
and an eviction of one line entering the write-back buffer in one cycle, the
case of top-level mutant t17. It is not reached within its depth of 18 and
is a known failure (see Known issues). The task `woken_store` proves for every depth the
first steps of the reading that explains why (a woken store keeps the line of
its own MSHR entry), but not the whole case. The figures below are those of the
`make formal` inside the `.ci/run` of 844a317 described under Measured
results, three tasks at a time: 20 checks passed (11 tasks and the depth
checks of 9 bounded tasks) with 1 known failure, in 1,870 seconds of engine
time and 699 seconds from the start of sby to the end of the last task.

| Property | Task | Proved or bounded | CI depth | Result | Engine time (s) | Events (first cycle) |
|---|---|---|---|---|---|---|
| Strong isolation, line reads | `isolation_read` | Bounded | 14 | passed | 81 | snoop line read 5, eviction line read 7 |
| Strong isolation, data on DAT-out | `isolation_data` | Bounded | 12 | passed | 543 | snoop beat 8, clean-copy beat 9, eviction beat 11 |
| Strong isolation, data in the write-back buffer | `isolation_wbuf` | Bounded | 9 | passed | 29 | eviction line read 7 |
| Atomic commit | `commit` | Bounded | 12 | passed | 59 | commit with W lines 5 |
| Abort cleanliness | `abort` | Bounded | 9 | passed | 30 | abort with W lines 5 |
| Single writer or multiple readers | `swmr` | Bounded | 13 | passed | 109 | SnpInvalidate of a unique line accepted 2 and answered 6, eviction beat 11, refill in E 12 |
| Bounded snoop response | `snoop` | Bounded | 16 | passed | 53 | SnpInvalidate of a unique line 2, snoop answered with data 2 |
| Bounded snoop response, data beats | `snoop_data` | Bounded | 20 | passed (run alone with sby on the shipped RTL, on a loaded machine) | 764 | snoop answered with data 2, snoop behind another line's clean copy 7 |
| Commit and abort clears | `flash` | Proved for every depth | unbounded | proved | 112 | abort with a transactional store in the held-store buffer 5 |
| Reach of the control events | `cover_control` | Cover | 20 | passed | 94 | all 8 reached |
| Woken store on its entry's line | `woken_store` | Proved for every depth | unbounded | proved by k-induction, run with `FORMAL_TASKS=woken_store` on the tree that added it | 4 | woken store in S2 13 |
| Reach of the data events | `cover_data` | Cover | 20 | passed | 71 | all 4 reached |
| Clean copy and eviction of one line in one cycle | `cover_order` | Cover | 18 | known failure, not reached | 134 | none |

`make model` passed on the model files of the shipped tree, which are
unchanged since 56dcbe6, with its default of four threads, pinned to two
cores of the shared machine (`taskset -c 6,7`) at a load average of about
19. The message model ran to completion without error at
three caches and one line with back-to-back transactions (314,584 states,
30 s), and at three caches and two lines cut down (355,007 states, 61 s). The
two-line run keeps the R and W bits, requester-wins, clean copies and the
deadlock check, and it leaves out a read and a write-back of one cache in
progress together, evictions of read-set lines and TABORT. The one-line run
checks each of these, and `make model-full` and `make model-bounded` check
them at two lines. The four runs of the pipeline model passed without error
(170,978, 158,748, 654,058 and 357,384 states, in 35 s, 28 s, 133 s and 62 s).
Run 4 checks a store that passes a held store of the other line and a store
held behind an older load of its hart, without transactions. On an earlier
tree, with the same model at two lines without the cuts, the first step of
`make model-full` ran one line without shortcuts to completion without error
(1,035,659 states, 595 s), and `make model-bounded` checked three caches and
two lines to 13 steps without error (5,135,778 states, 3,572 s). The message
model at three caches and two lines without the cuts has not finished (see
Known issues). The figures are given in the interface specification, section
Protocol models.

## Synthesis

`make synth` synthesizes each top at full size and times the netlist at the
slow corner against the 384 MHz clock, before placement. Each top must keep
260 ps of setup slack as room for wire delay. The netlist is also timed for
hold at the fast corner with an ideal clock, and a path between two units
with negative hold slack fails the target, as a setup slack below the margin
does. The method and the worst paths are given in Synthesis and layout,
section Synthesis.

| Top | Commit | Standard cells | Macros | Area | Worst setup slack at WC | Worst hold slack between units at BC | Result |
|---|---|---|---|---|---|---|---|
| rbh_top_st | dd0abcf | 423,048 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 80,003 um2 | +360.2 ps | -16.9 ps, 325 failing paths | fails the hold check |

dd0abcf has the RTL of the shipped tree. Its synthesis of rbh_top_st took 31
minutes of Yosys time beside layout runs and a `.ci/run`. The setup margin
holds, and the worst setup path runs from `rst_n` into the merge buffer. The
hold check fails, because with an ideal clock a flop of one unit reaches a
flop or macro pin of another unit through too little delay at BC. The worst
path runs from the victim way of the MSHR allocation into the write enable
of a tag macro, and the others run between the snoop pipe, the MSHRs, the
coherence engine and the tag arrays. The unit layouts repair hold only
against the 50 ps minimum input delay that each unit assumes, while an
output is held only to -50 ps, so nothing in the flow repairs these paths
(see Known issues). `make gatesim` passes on this netlist (23 checks, every
control output known after reset and through the test). rbh_top_smt2 has not
been synthesized on the RTL of the shipped tree.

The earlier syntheses of bdfb003, before the fixes of the shipped tree and
before the hold check, gave 393,739 cells and +429.2 ps for rbh_top_st and
518,211 cells and +369.1 ps for rbh_top_smt2, and `make gatesim` passed on
both netlists (23 checks each, every control output known after reset and
through the test).

The grant flag added to the MSHR entries at 7d0012b grew rbh_top_st by 9,066
cells, 8,300 of them in the 16 entries (3,779 to 4,302 cells each). The flag
adds one flop and a few gates. A generic Yosys synthesis of one entry grows
from 3,594 to 3,612 cells, the same flow on the entry alone gives 4,574 cells
before and 4,486 after, and four identical entries in one rbh_mshr map to
between 4,061 and 4,575 cells, so the growth is the spread of the ABC area
mapping and not logic that the RTL adds.

## Soak

`make soak` runs the random tests of the system testbench on both tops, seed
by seed. The sizes, the hand runs and the faults that the soak found are
given in Verification flow, section Soak.

| Commit | Size | Runs passed | Runs failed | Wall time of the runs |
|---|---|---|---|---|
| 4a796e2 | 4 seeds of 2,000 items per core, both tops (the default) | 80 | 0 | 2,258 s with 7 jobs, builds included |
| 85f2853 | 2 seeds of 500 items per core, both tops | 32 | 0 | 1,100 s with 3 jobs |
| 0c0668b | 5 seeds (1001 to 1005) of 800 items per core, both tops, as `make soak JOBS=1 SOAK_ITEMS=800 SOAK_FIRST=1001 SOAK_SEEDS=3` and then `SOAK_FIRST=1004 SOAK_SEEDS=2` | 100 | 0 | 4,203 s with 1 job on one core, builds not included |

## Layout

`make pnr` places and routes the design unit by unit with the stock OpenROAD
flow on ASAP7, because a whole top is far over the 40,000 cells that one
layout run can take. The units, their sizes, the port budgets and the checks
are given in Synthesis and layout, section Layout.

### Results

These unit runs pass `make pnr` on the RTL of the shipped tree (every net
routed, no router DRC violation, no negative setup or hold slack at WC and
BC): rbh_sig, rbh_csr, rbh_victim and rbh_wbuf of both tops, rbh_coh and
rbh_txctl, whose one netlist serves both tops, rbh_ldpipe of both tops and
rbh_mshr of rbh_top_smt2. The RTL of each of these units is unchanged in the
shipped tree since its run (dd0abcf has the RTL of the shipped tree, and
b1c92c8 its MSHR RTL). rbh_stpipe, rbh_st_smb, rbh_snoop, the tag and state unit and the data bank of the
arrays, and rbh_mshr of rbh_top_st have no passing run on the RTL of the
shipped tree. They are listed under Known issues with their best figures.

| Unit | Top | RTL | Placed cells | Cell area | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | Routed nets | DRC | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| rbh_sig | rbh_top_st | 835e45b | 18,834 | 2,282 um2 | 34.7 % | +351.7 ps | +1,094.4 ps | +37.6 ps | +3.4 ps | 18,865 | 0 | 154 min |
| rbh_sig | rbh_top_smt2 | beabc1c | 23,938 | 2,833 um2 | 34.5 % | +361.1 ps | +1,072.7 ps | +34.1 ps | +4.4 ps | 24,001 | 0 | 65 min |
| rbh_coh | both tops | 8f26b64 | 4,769 | 580 um2 | 33.0 % | +686.0 ps | +852.2 ps | +15.6 ps | +4.4 ps | 5,701 | 0 | 10 min |
| rbh_csr | rbh_top_st | e85f9eb | 1,364 | 185 um2 | 40.3 % | +683.1 ps | +845.6 ps | +13.7 ps | +3.8 ps | 1,436 | 0 | 13 min |
| rbh_csr | rbh_top_smt2 | e85f9eb | 2,095 | 287 um2 | 38.4 % | +634.2 ps | +821.0 ps | +19.4 ps | +3.8 ps | 2,214 | 0 | 17 min |
| rbh_victim | rbh_top_st | e85f9eb | 215 | 20 um2 | 44.3 % | +473.9 ps | +760.2 ps | +131.3 ps | +87.0 ps | 262 | 0 | 3 min |
| rbh_victim | rbh_top_smt2 | e85f9eb | 300 | 29 um2 | 43.3 % | +403.7 ps | +729.7 ps | +151.2 ps | +98.7 ps | 363 | 0 | 9 min |
| rbh_mshr | rbh_top_smt2 | b1c92c8 | 20,467 | 2,775 um2 | 37.8 % | +317.8 ps | +689.5 ps | +14.4 ps | +3.6 ps | 21,092 | 0 | 79 min |
| rbh_ldpipe | rbh_top_st | dd0abcf | 5,978 | 699 um2 | 41.9 % | +484.6 ps | +764.2 ps | +11.6 ps | +3.1 ps | 6,999 | 0 | 44 min |
| rbh_ldpipe | rbh_top_smt2 | dd0abcf | 6,932 | 819 um2 | 41.1 % | +424.3 ps | +736.8 ps | +23.3 ps | +2.1 ps | 8,012 | 0 | 47 min |
| rbh_wbuf | rbh_top_st | e497bd0 | 40,976 | 4,955 um2 | 38.3 % | +89.1 ps | +529.6 ps | +13.2 ps | +3.6 ps | 41,117 | 0 | 193 min |
| rbh_wbuf | rbh_top_smt2 | a8a20ba | 41,783 | 4,989 um2 | 38.5 % | +120.5 ps | +567.7 ps | +14.8 ps | +3.2 ps | 41,927 | 0 | 55 min |
| rbh_txctl | rbh_top_st | a12c0cd | 994 | 105 um2 | 45.5 % | +500.0 ps | +776.8 ps | +37.0 ps | +4.2 ps | 1,230 | 0 | 8 min |
| rbh_txctl | rbh_top_smt2 | a12c0cd | 994 | 105 um2 | 45.5 % | +500.0 ps | +776.8 ps | +37.0 ps | +4.2 ps | 1,230 | 0 | 6 min |

The runs of rbh_coh, rbh_csr, rbh_txctl and rbh_sig of rbh_top_smt2, of
rbh_wbuf of both tops and of rbh_mshr of rbh_top_smt2 used the hold-repair
margin of 5 ps of `syn/config.mk`, and so did the runs of rbh_ldpipe of both
tops. The others ran before that margin was
added, and they pass without it. The reason for the margin, for the larger
die of rbh_coh and for the hand-placed macros of the arrays is given in
Synthesis and layout, section Layout results. The run of rbh_mshr of
rbh_top_smt2 used 2 threads beside a second layout and test builds, and the
runs of rbh_ldpipe 2 threads each beside other layouts, a synthesis and a
`.ci/run`. The runs
of rbh_wbuf of rbh_top_smt2 (6 threads) and rbh_coh (4 threads) ran beside
test builds on the other cores, with the router of rbh_wbuf at 13.4 GB at
most.

## Known issues

- In rbh_top_smt2 a load that waits one cycle in the load skid register,
  because both harts were accepted in that cycle, responds 4 cycles after
  acceptance instead of the 3 of the load-to-use target. The interface
  specification counts the latency from entry. No test measures a hit load
  from acceptance.
- Strided 4-byte stores to one bank of different lines need a read and a
  write of one single-port macro each. They run at 0.572 stores per cycle on
  rbh_top_st and 0.562 on rbh_top_smt2 (`make dir-st` and `make dir-smt2`),
  and at 500 per 1,000 cycles on both tops (`make tb-st` and `make tb-smt2`).
  The test `store_strided_rate` of each of the four suites is listed in
  `dv/known_failures.lst` for its rate check alone. The directed figures are
  of the strided stores alone. The earlier figures of 0.726 and 0.718 were of
  a stream that mixed them with byte stores to one doubleword.
- A victim tag read takes tag copy A from replayed loads, so that a burst of
  more load misses than MSHRs sends its first 16 reads on consecutive
  cycles. When the MSHRs are full and the evictions of new misses bounce,
  because the home withholds its write-back acknowledgments, the victim read
  is retried in nearly every cycle, and a load that hits replays until the
  acknowledgments come. In `hit_under_bounce` (`make dir-st` and `make
  dir-smt2`) a hit got no response within 2,000 cycles, against the test's
  bound of 30. The interface specification sets no bound on a hit that loses
  its tag lookup. Both runs are listed in `dv/known_failures.lst` for that
  latency alone.
- A load and a store of one hart to one doubleword in every cycle run at
  full rate until a load of the stream is replayed for another reason, such
  as a snoop line read. The next store to its bytes is then held for it, the
  later loads replay on the held stores, and the later stores are held behind
  those of their line, so the stream never returns to full rate. With one
  SnpShared of another dirty line in mid-stream, 600 loads took 1,218 cycles
  on rbh_top_st and 1,662 on rbh_top_smt2, against at most 608
  (`make dir-st` and `make dir-smt2`, `same_dw_replay_drain`). The port
  rules of the interface specification let new accesses enter while the held
  stores and replayed loads wait, and each new one joins them. Both runs are
  listed in `dv/known_failures.lst` for their cycle counts alone. This is a
  break of the specification, so no release is made.
- Woken stores close the store port one cycle each. With 16 stores woken by
  four refills under a stream of store hits, the port was closed 16 cycles
  and took 0.9615 stores per cycle on rbh_top_st and 15 cycles and 0.9639 on
  rbh_top_smt2 (`make dir-st` and `make dir-smt2`, `store_wake_throughput`).
- The interface specification leaves free the outcome of a TCOMMIT whose own
  store misses beside the other hart's store to the line. The design
  commits exactly when the other hart's store enters the store pipe first
  (34 of 68 runs of `smt2_pair_commit_miss_commit` in `make dir-smt2`).
- A store held for a free parked-request slot of its line's MSHR retries,
  in practice, only when that MSHR completes, because slots freed while the
  entry wakes its parked requests stay unused until the CompAck. With the
  line's five parked stores taking turns with the wake-ups of other entries,
  the held store answered 80 to 90 cycles after the refill and 4 to 8 cycles
  after the CompAck (dir `hold_retry_wake_storm`). The interface
  specification sets no bound on that wait and does not say which freed
  slot counts.
- The APB masters of the top-level testbenches fail a test after 16 wait
  states, a bound that the shipped RTL cannot reach, because it ties
  `s_apb_pready` high. The bound is kept so that the masters follow the APB
  protocol, and it is not counted as a passed check.
- The testbenches make no check for unknown values, because their Verilator
  models are two-state. Unknown control outputs after reset are checked by
  `make gatesim` only.
- The assertion `a_apb_setup_access` of the rbh_csr checker checks the
  testbench's own APB master (a setup phase before every access phase), not
  the design. It is kept as a check of the unit's inputs.
- The unit testbench of the store pipe ties `stblk_hit` low, because it has
  no load pipe, so the assertion `a_order_block` of the store-pipe checker is
  enabled only in the top-level tests, and no cover point shows that they
  reach it.
- The tests `measure_sig_false_conflicts` of both top-level testbenches
  check that every signature hit is one that the hash formula predicts, but
  not that every predicted hit is seen, because the design chooses which 8
  of the 264 lines read stay in the cache. A signature that never hits
  would pass them. The directed test `snoop_signature_shared` fails on such
  a signature.
- The wall-clock limits of a test (2,400 s, or 1,200 s for a unit run), of a
  formal task (3,600 s from the start of sby, waiting time included) and of a
  mutant row (1,200 s) are close on a loaded or two-core machine. On a machine
  at a load average of about 25, dir smt2 `measure_sig_false_conflicts` took
  2,362 s, past the 1,200 s limit of that time, and dir st
  `measure_abort_latency` took over 11 minutes at `-O0`.
- Verilator 5.052 loses the writes through a class handle made by a function
  that is no class method and is called from an `always` block without a
  timing control. The system testbench's entry-order model was such a
  function and is now a method of the core model. A count of the writes in
  the C++ that Verilator generated for every testbench, with and without its
  gate optimization, found no other lost write. Line coverage counts such a
  function as run, so it cannot show the loss.
- The drain checks of the merge buffer checker (`a_snp_urgent`,
  `a_ev_urgent`) failed in the `|=>` form in tb smt2 `random_races_reset`,
  in a cycle where a clocked display of the same signals in the same checker
  showed neither a drain hit nor the flag. They now read the last cycle's
  hits from flops and pass. The cause in Verilator 5.052 was not traced.
- The formal checks are bounded except for the commit and abort clears and
  the woken-store steps of `woken_store`. PDR
  gave no proof of the other properties within 10 to 13 minutes each in
  earlier runs, and the invariants that k-induction would need are not
  written. The legal start state frees the line states, PLRU bits and
  directory record, but the credit counters and the allocation and
  arbitration pointers start at their reset values. The rule that no valid
  line holds the marker byte in the start state is argued in Formal proofs
  and not asserted, because the assertion made the data task about eight
  times slower per cycle.
- The message model at the required three caches and two lines finishes
  only with the cuts of `make model` (one request per cache, no eviction of a
  read-set line, no TABORT). Without them (`make model-full`) the best run
  found 24,980,000 states with 10,400,000 still queued after 3,345 s on three
  threads, with no error. A run with two threads and a 6 GB memory cap found
  21,970,000 states, about 10,060,000 still queued, when its 5,700 s limit ran
  out. Deadlock freedom with those behaviours at three caches and two lines is
  therefore unchecked. `make model-bounded` checks the invariants in every
  state within 13 steps, and the one-line run of `make model` checks them and
  deadlock freedom at one line.
- Run 4 of the pipeline model, which checks held stores of two lines and
  stores held behind older loads, has no transactions. With them it found
  4,190,000 states and did not finish within its 300 s limit. The abort point
  as the event that retries a store held for a load, and transactional held
  stores beside a held store of the other line, are not checked by a model.
- The 300 s limits of `make model` leave little margin on a heavily loaded
  machine. Run 3 of the pipeline model took 133 s in the run above, but
  835 s with two threads at a load average of about 25 in an earlier run.
- `make mutants-top` fails, because row t17 survives. Every one of the 24
  rows has run on the RTL of b42c6e9 (Mutation testing, section Top-level
  results): 21 were killed, and t07 and t16 are equivalent and waived with
  their reasons. Row t19 survived the tests of its area until the directed
  test `woken_store_abort` was added, which killed it in a run of that test
  alone on its copy. Row t17 drops the order of an eviction behind a clean
  copy of the same line that enters the write-back buffer in the same cycle.
  The directed test `clean_copy_eviction_order` checks that order at the
  home, but its closest approach from the ports put the clean copy 5 cycles
  after the eviction. The formal reach cover of that cycle (`make formal`,
  task `cover_order`, listed in `dv/known_failures.lst`) is not reached
  within 18 cycles at proof size, a separate `bmc3` run found no such cycle
  up to depth 23, and PDR gave no proof that it is unreachable in 80
  minutes. The task `woken_store` of `make formal` proves for every depth that
  only a woken store can push a clean copy unseen by the eviction and that a
  woken store keeps the line of its own MSHR entry. The last step, that a
  held entry's line is never the line of a waiting eviction, is not proved
  (Formal proofs, section Clean copy and eviction of one line). The row is
  therefore neither killed nor shown equivalent. CI runs the 11 rows that the system test kills and whose copies compile
  only the files of their fault.
- The snoop data bound of the interface specification (Snoop timing) is
  derived in Microarchitecture, section Snoop data bound, with a margin of
  one cycle for a line committed with its clean copy still queued. The
  derivation does not rule out that line reads of other response slots, or a
  further entry of the line on one doubleword (which needs stores of changing
  class, such as plain stores on a write-set line of their own hart, whose
  outcome is undefined), meet that case and exceed the bound. No run has
  shown it.
- While a snoop drains a way, refill beats into that way wait in the refill
  buffer until the drain ends, so a steady stream of snoops to one way can
  delay the refills of other lines into it. Nothing waits on such a refill in
  a cycle, so this cannot deadlock.
- The write-back hold is combinational from the request line of the
  write-back buffer through the 16 MSHR line compares to the REQ arbitration.
  `make synth` of rbh_top_st on 6f1b830, which has the hold but not the last
  two changes (the yield parking and the drained-way hold), kept +439.9 ps of
  setup slack at WC, over the 260 ps margin. The shipped RTL was not
  synthesized.
- The test builds of `dv/run_suite.sh` and `dv/run_unit.sh` pass
  `-Wno-fatal` to Verilator, so there a size override outside the ranges of
  the interface specification (Build variants) only warns. `make lint`
  rejects such overrides in Verilator and slang for four cases.
- `make pnr` does not pass for every unit on the shipped RTL, so no release
  is tagged. All runs below are at the 2,600 ps clock with the 780 ps and
  50 ps port budgets (`make pnr TOPS=<top> UNITS=<unit>`).
  - rbh_mshr of rbh_top_st on b1c92c8, whose MSHR RTL is that of the shipped
    tree, routed with no DRC violation and +343.7 ps of setup slack at WC,
    and failed hold at BC by -1.4 ps, from the input `ldm_line[15]` into
    `l3_line_reg[15]` of the allocation pipe (79 minutes, 2 threads). It is
    the first run on this RTL.
  - The tag and state unit `rbh_arrays_tag` of rbh_top_st on 2ab95f7, before
    the bank grant of the shipped tree, routed with no DRC violation in 80
    minutes with 2 threads, +162.6 ps of setup slack at WC and +26.6 ps of
    hold slack at WC, and failed hold at BC by -2.4 ps from the input
    `tw_tag[4]` into the data pin of a tag macro. It has not run on the
    shipped RTL, nor in rbh_top_smt2.
  - The data bank `rbh_arrays_bank` on dd0abcf, with the register that
    hands a shared merge-buffer write to the load, routed with no DRC
    violation in 51 minutes with 2 threads and +968.9 ps of setup slack at
    WC, and failed hold at BC by -5.2 ps from the input `smb_wdata[26]` into
    the data pin of a data macro. `syn/config.mk` now repairs the hold of
    both array units to 15 ps, and neither has run with that margin.
  - rbh_stpipe, rbh_st_smb and rbh_snoop have not been laid out on the
    shipped RTL. Their last passing runs were made before the fixes of the
    snoop data bound, the write-back order and the miss path.
- `make synth` fails on rbh_top_st at dd0abcf (the RTL of the shipped tree),
  because 325 hold paths between units fail at BC with an ideal clock, worst
  -16.9 ps (Synthesis). Each unit layout repairs hold on its inputs only to
  the 50 ps minimum input delay that `syn/constraints.sdc` assumes, and its
  outputs are held only to -50 ps, so the budgets do not compose and no step
  repairs these paths. The mend is a minimum output delay that supplies the
  50 ps, after which every unit has to be laid out again. `make synth` of
  rbh_top_smt2, and so its `make gatesim`, were not finished on the shipped
  RTL.
- `.ci/run` of 3cb702d on a clean clone with an empty HOME, pinned to two
  cores (`taskset -c 0,1`) while layout runs used the other six, passed in
  4,035 s (67 minutes) with 7,390 s of user and 461 s of system CPU time,
  within the aim of 100 minutes. It ran lint and elab clean, `make formal`
  with 22 checks passed and 1 known failure (`cover_order`), tb st 55 and tb
  smt2 53 passed with 1 known failure each, dir st 98 and dir smt2 102
  passed with 3 known failures each, the 11 unit runs, `make mutants` with 28
  killed and 2 waived, the 11 rows of `MUTANTS_TOP=ci` killed, and coverage
  at 99.8 % of lines and 99.9 % of branches with 105 cover points (1
  excluded). It ran on the RTL before the changes of the shipped tree, whose two-core time has not been measured.