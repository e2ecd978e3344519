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
  and forwarding from an 8-entry store merge buffer.
- Store pipe that performs stores at S2 into the merge buffer, with a hold
  FIFO for stores that wait for an MSHR, and clean-copy pushes for the first
  transactional store to a dirty line.
- Loads and stores of one hart ordered in L2 and S2, so neither port waits
  for an overlapping access of its hart.
- 16 MSHRs with up to five parked requests each, ReadShared, ReadUnique and
  Upgrade requests, two-beat refills and in-order wake-ups. A woken request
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

Test command: `make -j6 lint test elab mutants coverage formal`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops |
| `make test` | ten unit testbenches, then the system testbench (`dv/tb`) and the directed port-level testbench (`dv/dir`) on both tops, each built once and its tests run in parallel, with assertions on, random initial state and coverage collection |
| `make elab` | Yosys elaboration of both tops, rejecting latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against the test its row names (see `doc/mutants.rst`) |
| `make coverage` | line and branch coverage of the shipped RTL and the cover points of `rtl/sva/rbh_cover.sv`, merged from the `make test` runs (90 % required, exclusions in `dv/coverage/exclude.lst`) |
| `make formal` | SymbiYosys bounded checks of the cache body at proof size (see `doc/formal.rst`) |
| `make soak` | the random tests of both tops for 40 seeds of 2,000 items per core (outside CI) |
| `make model` | Rumur protocol models (outside CI, installs rumur) |
| `make synth` | OpenROAD flow synthesis of both tops on ASAP7 and a timing summary of each netlist (outside CI) |
| `make gatesim` | Icarus simulation of a synthesized netlist from an unknown state (outside CI) |
| `make pnr` | full OpenROAD layout of both tops (outside CI, not yet run) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and,
for synthesis and layout, the OpenROAD flow (`FLOW_HOME`) must be on the path.
Every test ends with a line `N passed, N failed`. Tests and formal tasks
listed in `dv/known_failures.lst` are reported as known failures and do not
fail the run.

## Measured results

Each figure was measured by `make test` on rbh_top_st unless the row says
otherwise. The suite and test that measured it are named.

| Target | Requirement | Measured | Suite and test |
|---|---|---|---|
| Load-to-use on a hit | 3 cycles | 3 | tb and dir `load_hit_latency` |
| Loads accepted at 100 % hits | 1 per cycle | 1.0000, rbh_top_smt2 0.9999 (missed) | dir `measure_throughput` |
| Stores accepted at 100 % hits | 1 per cycle | 0.9999, rbh_top_smt2 0.9998 (missed) | dir `measure_throughput` |
| Same-hart load and store pairs to one doubleword | 1 load and 1 store per cycle | 0.9995 loads, 0.9988 stores (missed) | dir `same_dw_pairs` |
| Abort event after a conflicting snoop | 6 cycles or less | 4, footprints of 1 to 1,024 lines | dir `measure_abort_latency` |
| Abort event after TABORT or interrupt | 6 cycles or less | 2, footprints of 1 to 1,024 lines | dir `measure_abort_latency` |
| Commit point after TCOMMIT | 3 cycles or less | 3, footprints of 1 to 1,024 lines | dir `measure_commit_latency` |
| Conflicting snoop answered | 12 cycles or less | 4 | dir `measure_snoop_bound` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | 1.25 % of 10,000 | dir `measure_sig_false_conflicts` |

`make coverage` merged the unit and top-level runs of both tops: 99.5 % of
lines (1,613 of 1,621) and 99.7 % of branches (634 of 636) of the shipped RTL,
with no exclusion, and every one of the 25 cover points of
`rtl/sva/rbh_cover.sv` hit. The point for two harts storing to one line in one
cycle counts both harts presenting such stores with one of them accepted,
because the round-robin accepts one store per cycle.

`make mutants` killed 28 of the 30 deliberate test bugs of
`dv/mutants/mutants.tsv`. Two stay waived with their reasons in
`doc/mutants.rst`.

`make formal` runs bounded checks of the cache body at 2 sets, 2 ways,
2 MSHRs and one hart. No counterexample exists within these depths:

| Property | Depth (cycles) |
|---|---|
| Strong isolation | 21 |
| Atomic commit | 24 |
| Abort cleanliness | 21 |
| Single writer or multiple readers | 16 |
| Bounded snoop response | 26 |

A commit with W lines is reached in cycle 21, an abort with W lines in cycle
19 and a WriteBack data beat in cycle 24. No snoop data beat was found before
cycle 30 (see Known issues and `doc/formal.rst`).

The Rumur models of `make model` completed without error: the message model
with 1,035,659 states and the pipeline model in three runs of 128,622,
152,400 and 575,262 states (`doc/interface.rst`, Protocol models).

## Synthesis

`make synth` synthesizes each top hierarchically with the OpenROAD flow on
ASAP7 (ABC area script) and times the netlist at the slow corner against the
384 MHz clock. No placement has been made, so the slack has no wire delay.

| Top | Standard cells | Macros | Area | Worst setup slack | Yosys time |
|---|---|---|---|---|---|
| rbh_top_st | 362,304 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 72,895 um2 | +107.2 ps | 14 CPU minutes |
| rbh_top_smt2 | 486,592 | 64 fakeram7_128x64, 24 fakeram7_256x32 | 86,965 um2 | +17.8 ps | 21 CPU minutes |

The rbh_top_st figures were measured on the RTL before the load and store
ordering and MSHR re-request changes. The worst paths start at the snoop's
P2 line register and run through the line-state read, the store pipe's S2
decision and the MSHR eviction cancel into the line-state and PLRU flops. The
next worst run from the abort point to `s_st_ready` and from the snoop to an
MSHR entry.

`make soak` has not yet run in full. Its run mode was run by hand on
rbh_top_st with 1,000 items per core, seeds 101 to 108 of the eight random
tests (64 runs). 63 passed. `random_races_reset` seed 108 failed because its
race stimulus sent a snoop to a cache that the home no longer recorded as a
holder, which the home-node contract does not allow. The cache answered from
a stale write-back entry and the home wrote that data to memory. The
stimulus now snoops recorded holders only, and the seed passes. On
rbh_top_smt2, seeds 101 and 102 of `random_mixed`, `random_reset` and
`random_first_cycle` and seed 101 of `random_credit_starvation` passed
(7 runs, 1,000 items per core).

An earlier run found a lost committed store in `random_reset` seed 104
(400 items). An MSHR entry kept a shared copy's loss past the Upgrade's data
and read the line again over its woken stores. It is fixed, and
`upgrade_lost_copy_wake` reaches it.

## Known issues

- Hit throughput misses its target in both builds. The port no longer holds
  a store behind an overlapping load of its hart (loads and stores are ordered
  in L2 and S2), but the store merge buffer fills while partial stores wait
  for banks that loads are reading (dir `measure_throughput`: stores 0.9999
  per cycle, rbh_top_smt2 loads 0.9999 and stores 0.9998 with one load
  answered after 6 cycles; dir `same_dw_pairs`: 0.9995 loads and 0.9988
  stores per cycle). This is the second design of the ordering that misses.
- Merge-buffer reads and writes are scheduled per bank, not per macro, so
  4-byte stores to one bank of different lines run at 0.702 stores per cycle
  (dir `store_byte_burst`) and 500 per 1,000 cycles (tb `store_byte_burst`).
- `s_ld_ready` and `s_st_ready` are not yet functions of registered state
  only. They depend on the MSHR wake-up valid and the hold-FIFO retry, in the
  two-hart build on the other hart's valid, and the store ready on the
  transactional bit of the presented store. The interface specification
  (Handshakes) still allows this.
- Misses are allocated one at a time, so 16 misses to 16 sets leave 5 cycles
  apart (`sixteen_misses_back_to_back`). Freed MSHR slots are not reused, so an
  entry takes at most five requests in its lifetime. The MSHR wake-up outputs
  are combinational through a 16-way pick.
- An MSHR re-requests a woken line that the pipes report absent or shared,
  but the older trigger on a lost copy or an abort of its own stores is still
  present beside it.
- The formal checks are bounded and shallow. The isolation bound (21 cycles)
  ends before the first WriteBack data beat (cycle 24), so on DAT-out it rests
  on the line-read and write-back-buffer checks. The single-writer check
  reaches only 16 cycles. No snoop data beat is reached before cycle 30, so
  the snoop data bound is not shown to be exercised (`reach_snoop` is a known
  failure).
- The rule that no merge-buffer entry points at a way whose line has left
  has no assertion in the store pipe's checker yet. `smb_stale_way` passes.
- In the two-hart build the store pipe has no unit-level run. Its merge and
  cross-hart rules are checked only at the top level.
- `WBUF` below 4 does not work, because a transactional store is accepted
  only while three write-back-buffer entries are unreserved.
- Synthesis has been timed only before placement, with small margins
  (+17.8 ps on rbh_top_smt2), so the snoop-to-arrays path is expected to fail
  after placement. `make pnr` and a gate-level simulation of a synthesized
  netlist (`make gatesim`) have not been run. The gate-level testbench passes
  on the RTL in Icarus on both tops.
- CI (`make -j6 lint test elab mutants coverage formal`) took 31 minutes on
  eight cores with an empty HOME on a clean clone, just past its half-hour
  aim.
- The message model runs three caches with one line, because three caches
  with two lines do not finish within five minutes (2.05 million states
  explored and 241,000 still queued at the limit). The pipeline model runs
  one set with cuts listed in `doc/interface.rst`. On a fully loaded machine
  its third run took 330 s and exceeded the limit of `make model`.
- The test plan's model counterexample tests `model_stale_clean_copy` and
  `model_upgrade_lost_before_send`, and `tx_commit_with_store`, are not
  written.
