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
figures come from one run of `.ci/run` on a clean clone of 20a2ec7 with an
empty `HOME`, which runs the test command above, pinned to two cores of an
8-core machine (`taskset -c 0,1`) while layout runs used the other
six. In it tb st passed 61 tests and tb smt2 59 with 1 known failure each,
dir st 171 and dir smt2 181 with 4 known failures each, and the 11 unit runs
passed. `make formal` passed 26 checks with 1 known failure (`cover_order`),
lint and elab were clean, `make coverage` passed with 99.8 % of lines and
99.9 % of branches, `make mutants` killed 28 rows and waived 2, and the 11
rows of `MUTANTS_TOP=ci` were killed. The run took 6,795 seconds (113
minutes). The shipped tree differs from 20a2ec7 in the documents and in the
lines of mutant rows m08 and m13, which were run alone on their new lines
(Mutation testing, section Results).

| Target | Requirement | Top | Measured | Make target and test |
|---|---|---|---|---|
| Load-to-use on a hit | 3 cycles | rbh_top_st | 3, also streaming and under a plain or transactional miss | `make dir-st`, `load_hit_latency`, `measure_throughput` and `load_hit_under_miss`; `make tb-st`, `load_hit_latency` |
| Load-to-use on a hit | 3 cycles | rbh_top_smt2 | 3 from entry, also streaming and under a miss. A load that waits in the skid register responds 4 cycles after acceptance (missed, not measured) | `make dir-smt2`, the same tests; `make tb-smt2`, `load_hit_latency` |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_st | 1.0000 loads, 1.0000 stores | `make dir-st`, `measure_throughput` |
| Loads and stores accepted at 100 % hits | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 loads, 1.0000 stores | `make dir-smt2`, `measure_throughput` |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | both tops | 1.0000 loads, 1.0000 stores | `make dir-st` and `make dir-smt2`, `same_dw_pairs` |
| Same-hart load and store streams to one doubleword, 600 of each presented in every cycle with full byte enables, rotating bytes and disjoint halves | 1 load and 1 store per cycle | both tops, each hart of rbh_top_smt2 | no cycle with either port closed, 600 cycles for 600 of each. With a snoop line read in mid-stream, 607 cycles and 7 closed at each port with full byte enables and 602 and 2 with rotating bytes, against at most 608 and 8 | `make dir-st` and `make dir-smt2`, `same_dw_stream_full`, `same_dw_stream_rotate`, `same_dw_stream_halves` and `same_dw_stream`; `same_dw_replay_drain` |
| Same-hart streams to one doubleword disturbed once by a snoop, refill, miss, clean copy, eviction or transaction | 1 load and 1 store per cycle, at most 608 cycles and 8 closed cycles per port for 600 of each | both tops, each hart of rbh_top_smt2 | after a snoop, a refill, a clean-copy push or a transaction, at most 607 cycles and 7 closed with every byte pattern. After a miss in the stream's set, 614 cycles and 14 closed with full byte enables (missed, Known issues) and at most 607 with byte loads | `make dir-st` and `make dir-smt2`, `same_dw_chain_snoop`, `same_dw_chain_refill`, `same_dw_chain_load_miss`, `same_dw_chain_store_miss`, `same_dw_chain_clean_copy`, `same_dw_chain_victim` and `same_dw_chain_txn` |
| A same-doubleword stream of hart 0 beside a refused load of hart 1 to another line with the stream's set and doubleword index | no closure of hart 0 without a refused load of its own | rbh_top_smt2 | 0 cycles with only hart 0's port closed in the run in which only the load of hart 1 is refused | `make dir-smt2`, `same_dw_chain_other_hart` |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_st | 1.0000 and 1.0000 in alternate cycles, in bursts with gaps and streaming | `make dir-st`, `turn_taking_throughput` |
| Loads and stores entering per cycle with a request presented or waiting | 1 load and 1 store per cycle | rbh_top_smt2 | 1.0000 and 1.0000 with the harts alternating, in bursts with gaps, with hart 0 or hart 1 streaming, and with both harts presenting in every cycle | `make dir-smt2`, `turn_taking_throughput` and `smt2_round_robin` |
| Byte stores to one doubleword | 1 per cycle | both tops | 1.000 (dir), 1,000 per 1,000 cycles (tb) | `make dir-st`, `make dir-smt2`, `make tb-st` and `make tb-smt2`, `store_byte_burst` |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_st | 0.572 (dir), 500 per 1,000 cycles (tb), missed | `make dir-st` and `make tb-st`, `store_strided_rate` |
| Strided 4-byte stores to one bank | 1 per cycle | rbh_top_smt2 | 0.562 (dir), 500 per 1,000 cycles (tb), missed | `make dir-smt2` and `make tb-smt2`, `store_strided_rate` |
| Store hits to other lines beside held stores | 1 store per cycle | rbh_top_st | 149 of 150 cycles with one held store and 149 with two. Port closed 6 and 7 cycles after the refill, one per woken and held store | `make dir-st`, `store_hold_retry_throughput` |
| Store hits to other lines beside held stores | 1 store per cycle | rbh_top_smt2 | 150 of 150 cycles with one held store and 150 with two. Port closed 7 and 8 cycles after the refill | `make dir-smt2`, `store_hold_retry_throughput` |
| Misses to 16 sets issued back to back | requests on consecutive cycles | both tops | consecutive cycles | `make dir-st` and `make dir-smt2`, `sixteen_misses_back_to_back` |
| Reads of more load misses than MSHRs, to different sets | first 16 reads on consecutive cycles | both tops, each hart of rbh_top_smt2 | with 20 and 32 loads, reads 1 cycle apart and the sixteenth 37 cycles after the first acceptance, as with 16 loads alone. With 24 misses, every third a store, largest gap 3 and sixteenth read at 33, against 7 and 43 with 16 such misses alone. The first 19 loads of the burst of 20 are accepted on consecutive cycles and the twentieth 123 cycles after the first, because the load port stays closed while a load waits in the replay queue for an MSHR | `make dir-st` and `make dir-smt2`, `miss_burst_20`, `miss_burst_32`, `miss_burst_mixed` and `misses_beyond_mshrs` |
| Load hit while the MSHRs are full and their evictions bounce, with the write-back acknowledgments withheld | response within 6 cycles of entry (interface specification, Accesses) | both tops, each hart of rbh_top_smt2 | 6 cycles for each of the six hits. 6 cycles from entry, which was its presentation, when each hart builds the state alone, with 16 misses presented on consecutive cycles and the acknowledgments held for 3,000 cycles | `make dir-st` and `make dir-smt2`, `hit_under_bounce` |
| Load and store hits while the home holds the reads of 16 misses | 3 cycles after entry (interface specification, Accesses) | both tops, each hart of rbh_top_smt2 | 3 for every plain and transactional hit, also beside a store miss that waits for an MSHR | `make dir-st` and `make dir-smt2`, `full_mshr_hits` |
| Abort event after a conflicting snoop | 6 cycles or less | both tops | 4, footprints of 1 to 1,024 lines | `make dir-st` and `make dir-smt2`, `measure_abort_latency`; `make tb-st` and `make tb-smt2`, `measure_abort_latency` |
| Abort event after TABORT or interrupt | 6 cycles or less | both tops | 2 after TABORT and after `irq`, footprints of 1 to 1,024 lines | `make dir-st` and `make dir-smt2`, `measure_abort_latency` |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_st | 3, footprints of 1 to 1,024 lines | `make dir-st`, `measure_commit_latency`; `make tb-st`, `measure_commit_latency` |
| Commit point after TCOMMIT | 3 cycles or less | rbh_top_smt2 | 3, also when the committing hart's store waits in the skid register (that store then responds with the commit event) | `make tb-smt2` and `make dir-smt2`, `measure_commit_latency`; `make dir-smt2`, `smt2_commit_latency_skid` |
| Conflicting snoop answered | 12 cycles or less | both tops | 4 (last data beat 6 in `make tb-st` and `make tb-smt2`) | `make dir-st` and `make dir-smt2`, `measure_snoop_bound`; `make tb-st` and `make tb-smt2`, `measure_snoop_bound` |
| Snoop data behind queued clean copies | second data beat within 14 cycles of acceptance (interface specification, Snoop timing) | rbh_top_st | 7 behind up to 4 queued copies, 9 behind a full queue, 8 after an abort with the copy queued, 7 with refill beats into the drained way, 7 for a line committed with its copy queued, 9 for four such lines of one way snooped back to back, 10 for two to four such lines in every order in one way or in four ways of one set, 10 beside dirty lines and after a second copy, 9 with refills and store traffic, 10 under merge-buffer ranking (1,764 snoops in 504 runs) and in the random ranking profiles (416 snoops in 96 runs), last data beat 8 in tb over 299 snoops | `make dir-st`, `snoop_queued_copies`, `snoop_queued_copies_full`, `snoop_after_abort_copy`, `snoop_drain_refill_way`, `snoop_commit_queued_copy`, `snoop_commit_copy_burst`, `snoop_bound_commit_burst`, `snoop_bound_four_ways`, `snoop_bound_mixed_slots`, `snoop_bound_class_change`, `snoop_bound_refill_traffic`, `snoop_rank`, `snoop_bound_random`; `make tb-st`, `random_clean_copy_snoops` |
| Snoop data behind queued clean copies | second data beat within 14 cycles of acceptance | rbh_top_smt2 | 7 behind up to 4 queued copies, 7 with the queue full from both harts, 9 behind a full queue of the other test, 8 after an abort with the copy queued, 7 with refill beats into the drained way, 9 for four committed lines of one way snooped back to back, 10 for two to four such lines in every order in one way or in four ways of one set, 10 beside dirty lines and after a second copy, 9 with refills and store traffic, 10 under merge-buffer ranking with either hart and with both (7,056 snoops in 2,016 runs) and in the random ranking profiles (416 snoops in 96 runs), last data beat 9 over 626 snoops in tb (Known issues) | `make dir-smt2`, `snoop_queued_copies`, `snoop_copy_worst`, `snoop_queued_copies_full`, `snoop_after_abort_copy`, `snoop_drain_refill_way`, `snoop_commit_copy_burst`, `snoop_bound_commit_burst`, `snoop_bound_four_ways`, `snoop_bound_mixed_slots`, `snoop_bound_class_change`, `snoop_bound_refill_traffic`, `snoop_rank`, `snoop_rank_hart1`, `snoop_rank_both_harts`, `snoop_bound_random`; `make tb-smt2`, `random_clean_copy_snoops` |
| Read of a miss to a free way while an eviction waits for a write-back entry | as with an empty write-back buffer (interface specification, Write-back buffer) | both tops | 9 cycles from acceptance with the buffer empty and 9 with an eviction waiting, for each hart | `make dir-st` and `make dir-smt2`, `miss_beside_waiting_eviction` |
| Response after the last refill beat of a miss alone in its MSHR | 8 cycles, 9 for a load and 10 for a store with a port access in every cycle (interface specification, Accesses) | rbh_top_st | 8 for plain and transactional loads and stores, 9 and 10 with the port busy | `make dir-st`, `refill_response_bound` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_st | 1.23 % of 10,000 (dir), 122 per 10,000 (tb) | `make dir-st` and `make tb-st`, `measure_sig_false_conflicts` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | rbh_top_smt2 | 1.23 % for hart 0 and 1.39 % for hart 1 (dir), 122 per 10,000 for hart 0 (tb) | `make dir-smt2` and `make tb-smt2`, `measure_sig_false_conflicts` |
| Line and branch coverage | 90 % | both tops | 99.8 % of lines (2,110 of 2,114), 99.9 % of branches (855 of 856), 104 of 105 cover points hit and 1 excluded as unreachable | `make coverage` |
| Mutants killed | 30 rows, at most 2 waived | all units | 28 killed, 2 waived | `make mutants` |
| Top-level mutants | none set | both tops | 24 of 24 run on the RTL of b42c6e9: 21 killed, 2 equivalent and waived (t07, t16), 1 survived (t17) | `make mutants-top`; CI runs 11 of the killed rows (`MUTANTS_TOP=ci`), all killed in the run above |

`make coverage` merged the 11 unit runs, 232 runs of rbh_top_st and 240 of
rbh_top_smt2 with no line or branch exclusion. The two mutants of `make
mutants` that survived are waived with their reasons in Mutation testing,
section Waivers. The `make formal` of the same run is given below.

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
`make formal` inside the two-core run described under Measured results, two
tasks at a time beside the test builds: 26 checks passed (14 tasks and the
depth checks of 12 tasks) with 1 known failure, in 1,292 seconds of engine
time and 1,253 seconds from the start of sby to the end of the last task.

| Property | Task | Proved or bounded | CI depth | Result | Engine time (s) | Events (first cycle) |
|---|---|---|---|---|---|---|
| Strong isolation, line reads | `isolation_read` | Bounded | 14 | passed | 93 | snoop line read 5, eviction line read 7 |
| Strong isolation, data on DAT-out from the write-back buffer | `isolation_data_wb` | Bounded | 12 | passed | 92 | clean-copy beat 9, eviction beat 11 |
| Strong isolation, data on DAT-out from the snoop slots | `isolation_data_snoop` | Bounded | 10 | passed | 151 | snoop beat 7 |
| DAT-out carries the beat of its source | `isolation_data_path` | Bounded | 12 | passed | 27 | snoop beat 7, clean-copy beat 9, eviction beat 11 |
| Strong isolation, data in the write-back buffer | `isolation_wbuf` | Bounded | 9 | passed | 24 | eviction line read 7 |
| Atomic commit | `commit` | Bounded | 12 | passed | 48 | commit with W lines 5 |
| Abort cleanliness | `abort` | Bounded | 9 | passed | 28 | abort with W lines 5 |
| Single writer or multiple readers | `swmr` | Bounded | 13 | passed | 126 | SnpInvalidate of a unique line accepted 2 and answered 6, eviction beat 11, refill in E 12 |
| Bounded snoop response | `snoop` | Bounded | 16 | passed | 59 | SnpInvalidate of a unique line 2, snoop answered with data 2 |
| Bounded snoop response, data beats | `snoop_data` | Bounded | 20 | passed | 78 | snoop answered with data 2, snoop behind another line's clean copy 7 |
| Commit and abort clears | `flash` | Proved for every depth | unbounded | proved | 187 | abort with a transactional store in the held-store buffer 5 |
| Reach of the control events | `cover_control` | Cover | 20 | passed | 115 | all 10 reached |
| Woken store on its entry's line | `woken_store` | Proved for every depth | unbounded | proved by k-induction | 9 | woken store in S2 13 |
| Reach of the data events | `cover_data` | Cover | 20 | passed | 68 | all 4 reached |
| Clean copy and eviction of one line in one cycle | `cover_order` | Cover | 18 | known failure, not reached | 187 | none |

The three tasks of data on DAT-out replaced one task that checked DAT-out
itself to a depth of 12 and did not finish within an hour (Formal proofs,
section Properties).

`make model` passed on the model files of the shipped tree, which are
unchanged since 56dcbe6, with its default of four threads, pinned to two
cores (`taskset -c 6,7`) of an 8-core machine at a load average of about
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
260 ps of setup slack as room for wire delay, and the step fails below it.
Hold is not timed on this netlist, because the minimum port budgets of the
units compose and each unit layout holds its own ports to them. The method
and the worst paths of 79942f6 are given in Synthesis and layout, section Synthesis.

| Top | Commit | Standard cells | Macros | Area | Worst setup slack at WC | Result |
|---|---|---|---|---|---|---|
| rbh_top_st | 0f09141 | 455,022 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 83,313 um2 | +427.7 ps | pass |
| rbh_top_smt2 | 0f09141 | 580,687 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 97,430 um2 | +339.9 ps | pass |

The RTL and the flow files of 0f09141 are those of the shipped tree. The
worst setup path of rbh_top_st runs from the reset input into the
merge-buffer data registers, and that of rbh_top_smt2 lies within one MSHR
entry. `make gatesim` passed on both netlists (23 checks each, every control
output known after reset and through the test). Yosys took 28 minutes
for rbh_top_st and 39 for rbh_top_smt2 on one core each, beside layout
runs, and peaked at 2.3 GB and 3.2 GB.

## Soak

`make soak` runs the random tests of the system testbench on both tops, seed
by seed. The soaks that were run, with their sizes, results and wall times,
the longer runs and the faults that the soak found are given in Verification
flow, section Soak.

## Layout

`make pnr` places and routes the design unit by unit with the stock OpenROAD
flow on ASAP7, because a whole top is far over the 40,000 cells that one
layout run can take. The units, their sizes, the port budgets and the checks
are given in Synthesis and layout, section Layout.

### Results

The runs below pass `make pnr` with the constraints of the shipped tree
(every net routed, no router DRC violation, no negative setup or hold slack
at WC and BC). Each ran on the commit given, and for each unit the RTL and the
flow files that the run reads are the same in the shipped tree. The commits
930ddd1, a243fc8, f86e767, e1b1183 and edf2969 were made on a branch whose
history did not enter this repository, so they cannot be checked out here.
The last tree of that branch was committed here as 2481d9a, and the unit
files of each such run were compared with that tree when the run was
recorded. The units
without a run here, and those whose RTL changed, are listed under Known
issues.

| Unit | Top | RTL | Placed cells | Cell area | Utilization | Setup WC | Setup BC | Hold WC | Hold BC | Routed nets | DRC | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| rbh_arrays_bank | both tops | 930ddd1 | 6,775 | 602 um2 | 34.6 % | +968.0 ps | +1,325.2 ps | +46.6 ps | +7.1 ps | 7,448 | 0 | 29 min |
| rbh_arrays_tag | rbh_top_st | e1b1183 | 22,345 | 2,566 um2 | 21.7 % | +142.1 ps | +541.9 ps | +22.3 ps | +7.7 ps | 23,708 | 0 | 63 min |
| rbh_arrays_tag | rbh_top_smt2 | 20a2ec7 | 28,836 | 3,348 um2 | 25.3 % | +79.4 ps | +491.4 ps | +59.5 ps | +9.8 ps | 30,129 | 0 | 87 min |
| rbh_coh | both tops | 930ddd1 | 4,814 | 583 um2 | 33.2 % | +685.6 ps | +852.1 ps | +15.5 ps | +4.4 ps | 5,746 | 0 | 18 min |
| rbh_csr | rbh_top_st | 930ddd1 | 1,364 | 185 um2 | 40.3 % | +683.1 ps | +845.6 ps | +13.7 ps | +3.8 ps | 1,436 | 0 | 8 min |
| rbh_csr | rbh_top_smt2 | 930ddd1 | 2,095 | 287 um2 | 38.4 % | +634.2 ps | +821.0 ps | +19.4 ps | +3.8 ps | 2,214 | 0 | 10 min |
| rbh_ldpipe | rbh_top_st | e1b1183 | 6,025 | 709 um2 | 41.3 % | +449.5 ps | +744.9 ps | +9.1 ps | +3.7 ps | 7,051 | 0 | 22 min |
| rbh_ldpipe | rbh_top_smt2 | e1b1183 | 6,915 | 817 um2 | 41.4 % | +444.3 ps | +740.0 ps | +24.1 ps | +2.7 ps | 7,999 | 0 | 25 min |
| rbh_mshr | rbh_top_st | a243fc8 | 21,857 | 2,893 um2 | 37.9 % | +325.5 ps | +690.0 ps | +18.2 ps | +2.0 ps | 22,468 | 0 | 77 min |
| rbh_mshr | rbh_top_smt2 | f86e767 | 21,170 | 2,838 um2 | 37.8 % | +315.7 ps | +696.4 ps | +14.1 ps | +0.9 ps | 21,781 | 0 | 43 min |
| rbh_sig | rbh_top_st | 20a2ec7 | 18,842 | 2,283 um2 | 34.7 % | +356.2 ps | +1,101.6 ps | +35.8 ps | +3.6 ps | 18,873 | 0 | 61 min |
| rbh_sig | rbh_top_smt2 | f86e767 | 23,938 | 2,833 um2 | 34.5 % | +361.1 ps | +1,072.7 ps | +34.1 ps | +4.4 ps | 24,001 | 0 | 72 min |
| rbh_snoop | rbh_top_st | 0f09141 | 22,135 | 2,683 um2 | 39.5 % | +270.7 ps | +671.4 ps | +15.7 ps | +3.4 ps | 23,299 | 0 | 63 min |
| rbh_snoop | rbh_top_smt2 | 20a2ec7 | 22,531 | 2,674 um2 | 39.7 % | +239.1 ps | +648.1 ps | +17.5 ps | +3.4 ps | 23,717 | 0 | 30 min |
| rbh_stpipe | rbh_top_st | e1b1183 | 15,390 | 1,940 um2 | 38.7 % | +306.3 ps | +660.8 ps | +25.0 ps | +3.3 ps | 16,070 | 0 | 36 min |
| rbh_stpipe | rbh_top_smt2 | e1b1183 | 17,035 | 2,148 um2 | 39.1 % | +224.3 ps | +646.1 ps | +14.5 ps | +2.4 ps | 17,908 | 0 | 33 min |
| rbh_txctl | both tops | 930ddd1 | 994 | 105 um2 | 45.5 % | +500.0 ps | +776.8 ps | +37.0 ps | +4.2 ps | 1,230 | 0 | 6 min |
| rbh_victim | rbh_top_st | 930ddd1 | 215 | 20 um2 | 44.3 % | +473.9 ps | +760.2 ps | +81.3 ps | +37.0 ps | 262 | 0 | 3 min |
| rbh_victim | rbh_top_smt2 | 930ddd1 | 300 | 29 um2 | 43.3 % | +403.7 ps | +729.7 ps | +101.2 ps | +48.7 ps | 363 | 0 | 3 min |
| rbh_wbuf | rbh_top_st | 20a2ec7 | 40,976 | 4,955 um2 | 38.3 % | +89.1 ps | +529.6 ps | +13.2 ps | +3.6 ps | 41,117 | 0 | 62 min |
| rbh_wbuf | rbh_top_smt2 | edf2969 | 41,783 | 4,989 um2 | 38.5 % | +120.5 ps | +567.7 ps | +14.8 ps | +3.2 ps | 41,927 | 0 | 100 min |

The data bank has no hart count, and rbh_coh and rbh_txctl have one netlist
for both tops, so one run serves both. The array units repair hold to 15 ps
and the others to 5 ps (`HOLD_SLACK_MARGIN` in `syn/config.mk`). The reason
for the margins, for the larger die of rbh_coh and for the fixed
macro placement of the arrays is given in Synthesis and layout, section Layout
results. The runs used 1 to 3 threads each, beside up to three other layouts,
the syntheses of both tops, test builds and a `.ci/run`. The runs of 20a2ec7
were held at times while memory was short, rbh_sig of rbh_top_st for 16
minutes and rbh_wbuf of rbh_top_st for 13, and their wall times include
that.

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
- A miss in the set of a same-doubleword stream refuses two of its loads,
  once when the victim tag read takes tag copy A and once at the refill
  beats, and each refusal closes both ports of the hart for 7 cycles while
  the replay chain drains. With full byte enables, 600 loads and 600 stores
  took 614 cycles with 14 closed at each port on both tops and both harts
  (`make dir-st` and `make dir-smt2`, `same_dw_chain_load_miss`,
  `same_dw_chain_store_miss` and `same_dw_chain_victim`), against the tests'
  608 cycles and 8 closed. The interface specification (Replay chains)
  allows 8 cycles for each refused load but does not bound how many loads one
  miss refuses. The stream returns to full rate after the refill. The six
  runs are listed in `dv/known_failures.lst` for the cycle counts
  with full byte enables alone.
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
  the held store answered 89 to 110 cycles after the home sent the refill and
  4 to 8 cycles after the CompAck (dir `hold_retry_wake_storm`). The interface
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
- The unit testbench of the store pipe ties off the merge buffer's
  forwarding into snoop line reads, because its snoop model reads a line
  only after the drain has emptied the way. That forwarding is checked in
  the top-level tests alone.
- The tests `measure_sig_false_conflicts` of both top-level testbenches
  check that every signature hit is one that the hash formula predicts, but
  not that every predicted hit is seen, because the design chooses which 8
  of the 264 lines read stay in the cache. A signature that never hits
  would pass them. The directed test `snoop_signature_shared` fails on such
  a signature.
- The wall-clock limits of a test (2,400 s, or 1,200 s for a unit run), of a
  formal task (5,400 s from the start of sby, waiting time included) and of a
  mutant row (1,200 s) are close on a loaded or two-core machine. Once two
  formal tasks had reached the limit in a run pinned to two cores of a
  loaded machine, sby 0.68 did not exit, and `make formal` waited until sby
  was stopped. On a machine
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
- In `random_clean_copy_snoops` of `make tb-smt2` the last data beat of a
  snoop came at most 9 cycles after acceptance over 626 snoops in the run
  of Measured results, and at most 10 over 649 in an earlier run. This is
  within the bound of 14 and within the 10 cycles that Microarchitecture
  (Snoop data bound) derives for slots that read their lines, but up from 7
  on the RTL before the single line read of a snoop slot. Which slots
  delayed those snoops has not been traced.
- A reading of the RTL of the replay-chain closure, the copy-A debt and the
  snoop data (Design review, section Review of the RTL of the snoop fold,
  replay chains and copy-A debt) found these cases, which no test shows:
  - No assertion checks the bytes of a snoop's copy read, which the
    write-back buffer captures as the clean copy. Only the tests compare
    them with the model (RR-2).
  - The closure, the snoop forwarding and the copy-A debt have no required
    cover points, and no assertion checks the rules of the closure (RR-7).
  - A load that meets a store held for an immediate retry closes both ports
    of its hart for up to 16 cycles (RR-4), and in rbh_top_smt2 a load and
    store that wait in the skid registers never start a closure (RR-5).
  - The copy-A debt is not set for a cancelled waiting eviction, clears on a
    load that is then refused its bank, and can go to the other hart (RR-6).
    It is one bit, so two allocations that fail in one cycle after each
    refused a load repay one load. With the MSHRs full and evictions
    bouncing, a probe of 400 back-to-back hits on rbh_top_st took them at
    about one load every two cycles, each answered within 6 cycles of
    acceptance. The interface specification sets no rate for that case.
  - A snoop slot that folds waits until no merge-buffer entry of its set
    and way is left, not only the entries older than its line read. Stores
    of the hart that merge into such an entry in every cycle would keep the
    slot, its SNP credit and the drain of that way until they stop. This
    needs the hart to regain the line (an Upgrade answered) before the
    older entries drain, which no test reaches. Latching the entries present
    at the read would end the fold on them alone.
- While a snoop drains a way, refill beats into that way wait in the refill
  buffer until the drain ends, so a steady stream of snoops to one way can
  delay the refills of other lines into it. Nothing waits on such a refill in
  a cycle, so this cannot deadlock.
- The write-back hold is combinational from the request line of the
  write-back buffer through the 16 MSHR line compares to the REQ arbitration.
  `make synth` of 0f09141 kept +427.7 ps (rbh_top_st) and +339.9 ps
  (rbh_top_smt2) of setup slack at WC over all paths, above the 260 ps
  margin, with the snoop forwarding, which adds byte selects to the merge
  buffer and one between the data macros and DAT-out (Design review, RR-3).
- The test builds of `dv/run_suite.sh` and `dv/run_unit.sh` pass
  `-Wno-fatal` to Verilator, so there a size override outside the ranges of
  the interface specification (Build variants) only warns. `make lint`
  rejects such overrides in Verilator and slang for four cases.
- `make pnr` has not run for every unit with the RTL and constraints of
  the shipped tree, so no release is tagged. rbh_st_smb of both tops has no
  run on its current RTL under the minimum output delay of 0 ps of
  `syn/constraints.sdc`, which makes the hold budgets of the units compose
  (`make pnr TOPS=<top> UNITS=rbh_st_smb`, 2,600 ps clock). Both passed on
  0c0668b under the earlier minimum output delay of 50 ps, before the fixes
  of the snoop data bound, the write-back order and the miss path and before
  the snoop forwarding. A run of rbh_top_smt2 under the current constraints
  was stopped after 86 minutes, at 30 % of the first pass of the detailed
  router, to free memory for the units whose RTL had changed. On 0c0668b the
  unit of rbh_top_smt2 took 126 minutes of flow time with two threads
  (Synthesis and layout, section Layout results).
- The test command took 113 minutes on two cores (Measured results),
  against the aim of half an hour in the requirements, and leaves only 7
  minutes to the 120 minutes within which a CI run must finish. On two
  cores the directed suite of rbh_top_smt2 took 68 minutes from the start
  of its build to the end of its last test, and the 30 rows of `make
  mutants`, run one at a time after the unit runs, took 20 minutes.