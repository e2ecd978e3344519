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
- 16 MSHRs with up to five parked requests each, ReadShared, ReadUnique and
  Upgrade requests, two-beat refills and in-order wake-ups.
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
review in `doc/design_review.rst`.

## Building and testing

Test command: `make -j6 lint test elab mutants coverage formal`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both tops |
| `make test` | ten unit testbenches, then the system testbench (`dv/tb`) and the directed port-level testbench (`dv/dir`) on both tops, with assertions on and random initial state |
| `make elab` | Yosys elaboration of both tops, rejecting latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit testbench (see `doc/mutants.rst`) |
| `make model` | Rumur protocol models (outside CI, installs rumur) |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7 from `syn/config.mk` (outside CI, not yet run) |

Verilator 5.052, slang, Yosys with `read_slang`, and for layout the OpenROAD
flow (`FLOW_HOME`) must be on the path. Every test ends with a line
`N passed, N failed`. Tests listed in `dv/known_failures.lst` are reported as
known failures and do not fail the run.

## Measured results

Each figure was measured by `make test` on rbh_top_st unless the row says
otherwise. The suite and test that measured it are named.

| Target | Requirement | Measured | Suite and test |
|---|---|---|---|
| Load-to-use on a hit | 3 cycles | 3 | tb and dir `load_hit_latency` |
| Loads accepted at 100 % hits | 1 per cycle | 1.0000 | dir `measure_throughput` |
| Stores accepted at 100 % hits | 1 per cycle | 0.9998 (missed) | dir `measure_throughput` |
| Abort event after a conflicting snoop | 6 cycles or less | 4, footprints of 1 to 1,024 lines | dir `measure_abort_latency` |
| Abort event after TABORT or interrupt | 6 cycles or less | 2, footprints of 1 to 1,024 lines | dir `measure_abort_latency` |
| Commit point after TCOMMIT | 3 cycles or less | 3, footprints of 1 to 1,024 lines | dir `measure_commit_latency` |
| Conflicting snoop answered | 12 cycles or less | 4 | dir `measure_snoop_bound` |
| Signature false conflicts, 256 lines overflowed | 2 % or less | 1.25 % of 10,000 | dir `measure_sig_false_conflicts` |

The Rumur models of `make model` completed without error: the message model
with 1,035,659 states and the pipeline model in three runs of 128,622,
152,400 and 575,262 states (`doc/interface.rst`, Protocol models).

## Known issues

- Store throughput misses its target: a store that follows an overlapping
  load of its hart within two cycles waits until that load has left L2, which
  keeps a replayed load from seeing a younger store (0.9998 stores per cycle).
- 4-byte stores to one bank of different lines run at one store every two
  cycles, because each needs a read and a write of a single-port bank
  (`store_byte_burst`). The throughput target's random-bank stream is met.
- `random_reset` and `random_first_cycle` of the system testbench fail after
  mid-traffic resets (a commit counter one short, a memory value no access
  wrote). The cause is not yet isolated between testbench and design.
- SymbiYosys proofs, coverage collection and cover points are not built yet.
  `make synth` and `make pnr` have not been run, so no timing figure exists.
- CI (`make -j4 lint test elab mutants`) took 17 minutes on eight cores, past
  its ten-minute aim.
- The message model runs three caches with one line, because three caches
  with two lines do not finish within five minutes (2.05 million states
  explored and 241,000 still queued at the limit). The pipeline model runs
  one set with cuts listed in `doc/interface.rst`. On a fully loaded machine
  its third run took 330 s and exceeded the limit of `make model`.
- In the two-hart build, when hart 1 made the last load or store transfer
  alone, hart 1 still wins the next cycle in which both harts present one,
  against the round-robin rule (`smt2_round_robin`).
- An MSHR entry takes at most five requests in its lifetime, because freed
  slots are not reused, and misses are allocated one at a time (at least three
  cycles each).
- A woken request that finds its line gone makes its MSHR re-request the line
  only when the entry has seen a lost copy or an abort of its own stores. No
  reason bit comes back from the pipes.
- The MSHR wake-up outputs are combinational through a 16-way pick, and the
  store-check hold at the port is combinational from the store address to
  load and store ready. Both need a timing check.
- Merge-buffer entries of a line invalidated by a snoop while its write set
  aborts are not drained before a refill of that way.
- In the two-hart build the store pipe has no unit-level test. The rule that
  never merges transactional and plain bytes, and the write order of entries
  of one doubleword, are checked only at the top level.
