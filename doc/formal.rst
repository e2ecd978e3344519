Formal proofs
=============

The cache body ``rbh_cache`` is checked with SymbiYosys at proof size, where
every state machine is small enough for a model checker but every unit is the
shipped RTL. Every task starts from a legal cache state with valid, dirty and
shared lines instead of from an empty cache, so the events that the properties
guard come within a few cycles. ``make formal`` elaborates the harness once
and then runs one task per property group, two cover tasks that find the
cycle of every event and a third that looks for one ordering case of the
write-back buffer.

Proof size
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped
     - Proof size
   * - ``NUM_HARTS``
     - 1 or 2
     - 1
   * - ``SETS``, ``WAYS``
     - 128, 8
     - 2, 2
   * - ``MSHRS``
     - 16
     - 2
   * - ``WBUF``
     - 8
     - 4
   * - ``SIG_BITS``
     - 4,096
     - 16
   * - ``SNP_CREDITS``
     - 4
     - 2
   * - ``SMB_ENTRIES``
     - 12
     - 4

``WBUF`` cannot go below 4, because the store port takes a transactional store
only while three write-back-buffer entries are unreserved (one for each of S0
to S2). With two entries the harness could never perform a transactional
store. The tag and data RAMs keep their behavioral models.

Environment
-----------

The harness drives every input of the body from free values and restricts them
only by the rules of the interface specification. Addresses are limited to
eight lines, four in each set, so that misses, evictions and snoops meet on the
same lines. The harness ties line address bits 37 to 3 of every load, store
and snoop address to zero. Reset is held in the first cycle only. APB is idle,
so ``TM_EN`` keeps its reset value of one.

The core side follows the Core port and Transactions sections. Inside a
transaction every access is transactional, TCOMMIT is sent only when every
transactional load has responded, and TACK only after ``m_evt_abort``.

The home side is a model of the home node and of its directory record of this
cache. It follows the Coherence port, Credits, Home-node contract and Protocol
errors sections of the interface specification:

- every message spends a credit that the cache granted, and the home never
  leaves more than 15 credits unspent with the cache,
- a refill answers an open read of the same ID, beat 0 first, with one state on
  both beats (S or E for ReadShared, E otherwise),
- an Upgrade is answered with UpgradeGrant while the directory lists the cache
  as a sharer, and with data otherwise,
- an acknowledgment answers an open WriteBack after both data beats, or an
  open Evict,
- snoops come from an unconstrained source with any operation and line, but
  use a free snoop ID (0 to 3), never a line with a snoop already outstanding,
  and never a line from the cycle of its first refill beat or UpgradeGrant
  until the CompAck,
- the home does not serve a request of this cache on a line while a snoop of
  that line is outstanding, because it runs one transaction per line.

The directory record follows the grants, the SnpResp states, WriteBackRelease
from the owner and Evict. Refill data is otherwise free.

Start state
-----------

In the first cycle reset is asserted as usual, and every register of the body
is reset except the line state of ``rbh_arrays`` (``valid_reg``,
``unique_reg``, ``dirty_reg`` and the PLRU bits) and the directory record of
the home model. The tag and data RAM models have no reset. These registers
are therefore free when reset ends, and the harness holds them to the rules
below with ``warm_`` assumptions in the first cycle after reset. The RTL is
not changed for this. ``dv/formal/run.sh`` maps the reset flops of those
registers to plain flops with the techmap file ``dv/formal/rbh_formal_free.v``
after elaboration, and stops with an error unless it finds exactly 30 of them.

.. list-table::
   :header-rows: 1
   :widths: 58 42

   * - Rule of the start state
     - Assertion that checks it in every later cycle
   * - A line that is not valid is neither unique nor dirty, and a dirty line
       is unique.
     - ``swmr_legal``
   * - A valid unique line is recorded E by the directory.
     - ``swmr_unique_granted``
   * - A valid shared line is recorded S (the assertion exempts a line with
       a snoop or a read of the cache open at the home).
     - ``swmr_shared_listed``
   * - Tag copies A, B and C of a valid line are equal and name one of the
       eight lines (the assertion exempts the cycles of a pending tag write).
     - ``swmr_tags_agree``
   * - The two ways of a set never hold one line.
     - ``swmr_one_way``
   * - No valid line holds the marker byte.
     - none, argued below

Every other register holds its reset value. The start state therefore has no
R or W bit, no transaction, no MSHR, write-back-buffer, merge-buffer,
held-store or pipeline entry, no snoop in flight, an empty signature, no credit
in either direction and no request open at the home. The PLRU bits and the
directory record of a line that the cache does not hold are left free.

The start states are reachable, and the checks from them miss nothing that a
check from reset would find:

- The reset state is one of the start states (every line invalid), so every
  trace from reset is among the traces that a task checks. A task of depth N
  checks at least what the same task from reset would check to depth N.
- Each rule but the last is also an assertion in every cycle of the
  ``swmr`` task, so a design that broke a rule within the depth would fail
  the run, from reset as well as from any other start state.
- The marker stands for a byte value that no store has written before the
  first transaction after the start, and refills never carry it before a
  commit point, so no line holds it at the start. The assertion of this rule
  (no valid line without a W bit holds the marker before the first commit
  point) was dropped to keep the DAT-out data tasks within their time limit. In
  ``isolation_wbuf`` the same assertion made cycles 0 to 6 take 62 seconds of
  ``bmc3`` against 2.5 seconds without it, so it is not asserted there either.
- A start state with valid lines is reached from reset by loads and stores
  that fill the lines in S, E or M, snoops that downgrade them, and fills
  that touch the ways in the order that gives each PLRU value. The core then
  stops and the home answers every request, so the MSHRs, buffers and pipes
  drain.

The registers that start at their reset value include a few that a drained
cache can hold at other values: the credit counts, which the home rebuilds by
granting credits in the first cycles, and the allocation and arbitration
pointers of the MSHRs, the write-back buffer and the snoop slots. A fault that
needs such a value together with a full cache is found only if a run reaches
that combination within its depth.

The marker byte is the constant ``8'h5a``. The cache moves data without
deciding anything on its value, so any one byte value stands for all, and a
constant marker made the first cycles of the data task about twenty times
faster than a free one.

Properties
----------

Each property is written as a one-expression assertion on registered history
in ``dv/formal/rbh_cache_formal.sv``. The same properties are written as
concurrent SVA in the bound checker ``rtl/sva/rbh_cache_sva.sv``, which is
listed in ``rtl/rbh_sva.f`` and runs in every top-level test. Its directory
check is the cache-side half only. A line becomes unique only in the cycle
after a fill granted E or an UpgradeGrant.

Isolation is checked on data. Only transactional stores of the first
transaction after the start may write the marker byte, and refill data never
holds it before a commit point. No DAT-out beat may carry the marker before
the first commit point, so data written by a live or aborted transaction can
never leave, whatever path it takes. The same holds for the data of every
write-back-buffer entry that carries data, which catches a clean copy or an
eviction that took transactional data a few cycles before its beats could
leave. An Evict entry is skipped, because it is marked as holding data but
never fills or sends its data register.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Task
     - Property
     - Assertions
   * - ``isolation_read``
     - No snoop response carries a line whose W bit is set.
     - A snoop or eviction line read never reads a line with a W bit.
   * - ``isolation_data_wb``
     - No data written by a live transaction leaves the cache in a clean
       copy or an eviction.
     - No DAT-out beat taken from the write-back buffer carries the marker
       before a commit point.
   * - ``isolation_data_snoop``
     - No data written by a live transaction leaves the cache in a snoop
       response.
     - No DAT-out beat taken from a snoop slot carries the marker before a
       commit point.
   * - ``isolation_data_path``
     - DAT-out sends the beat that its source gave.
     - Every DAT-out beat equals the beat that the port engine took from the
       source named by ``src``.
   * - ``isolation_wbuf``
     - The same, seen in the write-back buffer.
     - No write-back-buffer entry that carries data holds the marker before
       a commit point.
   * - ``commit``
     - Every W bit of the hart clears in exactly one cycle.
     - A W bit clears only in the cycle after a commit or abort point.
   * - ``abort``
     - After an abort nothing that the transaction wrote survives.
     - In the cycle after the abort point no line that had a W bit is valid,
       and no write-back-buffer entry holds the marker.
   * - ``flash``
     - The commit and abort points clear the transaction's state at once.
     - In the cycle after a commit point no W bit is set. In the cycle after
       an abort point every R and W bit is clear and no transactional
       merge-buffer entry or live held-store entry remains.
   * - ``woken_store``
     - A store woken by an MSHR works on the line of its own entry.
     - The ``order_`` assertions of the section Clean copy and eviction of
       one line hold in every cycle.
   * - ``swmr``
     - Single writer or multiple readers against the directory model.
     - The rules of the start state (see Start state) hold in every cycle.
   * - ``snoop``
     - Every accepted snoop is answered within the bound.
     - While the home keeps at least one RSP-out and two DAT-out credits with
       the cache from the snoop's acceptance on, its SnpResp is driven within
       12 cycles of acceptance.
   * - ``snoop_data``
     - The same, for the data of a snoop answered with data.
     - Under the same credits, the second data beat is driven within 14
       cycles of acceptance.

A snoop accepted in cycle c is late if it has no SnpResp by cycle c+12 or no
second data beat by cycle c+14, and the assertion fails in the cycle after.
Strong isolation is split in five tasks, because the line-read checks need
only the control logic while the marker checks keep the whole data path
(about 12,000 latches against 3,000), and because the buffer check costs ten
times as much as the DAT-out check (80 against 11 seconds of ``bmc3`` up to
cycle 8).

The DAT-out check is split by source. The harness copies each beat that the
port engine takes from a snoop slot or from the write-back buffer, the two
marker checks look at one copy each, and ``isolation_data_path`` checks that
DAT-out carries the copy of the source it names. A single check on DAT-out
keeps both data paths in one problem, and it did not reach cycle 11 within
an hour. ``isolation_data_snoop`` still costs the most per cycle (about 200
seconds of ``bmc3`` for cycle 9 and over 10 minutes for cycle 10), so it
runs to a depth of 10, where its event needs 8 and the data task before the
split ran to 12. No cover point shows whether a snoop whose line read takes
forwarded merge-buffer bytes can send a beat by cycle 9, so treat the
forwarding as checked for isolation in simulation only (the isolation checks
of the testbench and the assertions of the snoop forwarding checker).

Events and their reach
----------------------

A bounded check says nothing about an event that cannot happen within its
depth. Every event that a bounded property constrains is therefore a cover
point of the harness, and so is the abort point with a held transactional
store, because ``flash_abort_hold`` would hold vacuously without it. The
tasks ``cover_control`` and ``cover_data`` find the first cycle in which each
one is reached, from the same start states and under the assumptions of the
data tasks. The control tasks drop only the start rule on line data, so
every cover trace is also a trace of every task. Cycle 0 is the reset cycle,
cycle 1 is the first cycle of the start state, and a depth of N covers cycles
0 to N-1.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Cover point
     - Event
     - Task
     - Cycle
   * - ``reach_refill_e``
     - A refill granted E makes a line valid and unique
     - control
     - 12
   * - ``reach_woken_store``
     - A store woken by an MSHR is in S2
     - control
     - 13
   * - ``reach_inval_unique``
     - SnpInvalidate accepted for a valid unique line
     - control
     - 2
   * - ``reach_inval_unique_resp``
     - SnpResp of that SnpInvalidate, which updates the directory
     - control
     - 6
   * - ``reach_snoop_dirty``
     - Snoop accepted for a dirty line, which is answered with data
     - control
     - 2
   * - ``reach_snoop_read``
     - Line read for a snoop
     - control
     - 5
   * - ``reach_abort_w``
     - Abort point with W lines
     - control
     - 5
   * - ``reach_commit_w``
     - Commit point with W lines
     - control
     - 5
   * - ``reach_abort_hold``
     - Abort point with a transactional store live in the held-store buffer
     - control
     - 5
   * - ``reach_snoop_queued_copy``
     - A response slot waits for the clean copy of its line while the copy of
       another line is at the head of the clean-copy queue
     - control
     - 7
   * - ``reach_evict_read``
     - Line read for an eviction
     - data
     - 7
   * - ``reach_snoop_data``
     - DAT-out beat of a snoop response while the marker is live
     - data
     - 8
   * - ``reach_clean_copy_data``
     - DAT-out beat of a clean copy (WriteBack that keeps the line) while the
       marker is live
     - data
     - 9
   * - ``reach_eviction_data``
     - DAT-out beat of an eviction (WriteBack that releases the line) while
       the marker is live
     - data
     - 11

The marker is live from the first store of the marker until the first commit
point. A property checks an event only if its depth exceeds the event's cycle
plus the cycles that the property allows after it. The assertions of
``commit``, ``abort`` and ``flash`` look at the cycle after the commit or
abort point. The commit point has no held-store cover. It waits until no
transactional store of the hart is in the store pipe or the held-store buffer
(``st_tx_busy``), and a cover of that event would never be reached. A
SnpInvalidate of a unique line changes the directory record with its SnpResp,
which ``swmr`` checks in the cycle after. A snoop accepted in cycle c is
checked for its SnpResp up to cycle c+13 and for its second data beat up to
cycle c+15. A response slot starts to wait for a clean copy in cycle c+3, so
its second beat is checked up to 12 cycles after that event.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Task
     - Events and the cycles allowed after them
     - Depth needed
   * - ``isolation_read``
     - Snoop line read, eviction line read (0)
     - 8
   * - ``isolation_data_wb``
     - DAT-out beats of a clean copy and an eviction (0)
     - 12
   * - ``isolation_data_snoop``
     - DAT-out beat of a snoop (0)
     - 8
   * - ``isolation_data_path``
     - DAT-out beats of a clean copy, a snoop and an eviction (0)
     - 12
   * - ``isolation_wbuf``
     - Eviction line read, whose data enters the buffer in the next cycle (1)
     - 9
   * - ``commit``
     - Commit point with W lines (1)
     - 7
   * - ``abort``
     - Abort point with W lines (1)
     - 7
   * - ``flash``
     - Abort point with a transactional store in the held-store buffer (1)
     - any
   * - ``woken_store``
     - Woken store in S2 (0)
     - any
   * - ``swmr``
     - Refill in E (0), SnpResp of a SnpInvalidate of a unique line (1),
       DAT-out beat of an eviction (0)
     - 13
   * - ``snoop``
     - SnpInvalidate of a unique line and snoop of a dirty line, both
       accepted (13)
     - 16
   * - ``snoop_data``
     - Snoop of a dirty line accepted (15), slot waiting for a clean copy
       behind the copy of another line (12)
     - 20

``dv/formal/run.sh`` holds the same table. After the tasks it reads the reach
cycles from the cover tasks and fails a task whose depth does not take in each
of its events, or whose event was not reached. For ``flash`` and
``woken_store``, which are proved for every depth, it checks only that the
event is reached. When you run a few
tasks with ``FORMAL_TASKS``, the runner adds ``cover_control`` and
``cover_data`` for this check.

Clean copy and eviction of one line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a clean copy and an eviction of one line enter the write-back buffer in
the same cycle, the buffer orders the eviction behind the clean copy
(``cc_same`` in ``rbh_wbuf``). No directed test has produced that cycle from
the ports, so a planted fault that drops the order survives them (Mutation
testing, section Top-level results). The task ``cover_order`` looks for the
cycle with the cover point ``reach_clean_copy_victim``, which is reached when
``cc_alloc_valid`` and an accepted victim entry (``wbe_valid`` and
``wbe_ready``) name one line. A trace would show how to drive the case from
the ports. The task checks no property, so no depth check depends on it.

The cover point is not reached within the depth of 18, and the task is
listed in ``dv/known_failures.lst``. The RTL gives a reason to expect that it
never is. A clean copy is pushed only by a store that performs in S2, and a
store in S2 on the line of a waiting or leaving eviction cancels that
eviction (``e_cancel`` in ``rbh_mshr_alloc``). Every S2 store takes part in
that check except a store woken by an MSHR, and a woken store works on the
line of its own MSHR entry, whose way victim choice excludes while the entry
is held. This reading is not a proof. A separate ``bmc3`` run with the cover
point turned into an assertion found no such cycle up to a depth of 23, and
PDR on the same assertion reached frame 9 in 80 minutes on one core with
neither a proof nor a counterexample. Neither run is part of ``make
formal``.

The task ``woken_store`` proves the first steps of that reading for every
depth, by k-induction at the proof size of the harness. Its assertions carry
the prefix ``order_``:

- A clean copy is pushed only by a store in S2 that the eviction check sees
  (``stblk_valid``) or by a woken store, and a victim entry never enters the
  buffer beside a seen store of its line in S2.
- Every woken request is tracked from its wake-up register to S3 or L3.
  Its entry is in the wake-up phase, its slot is live and in flight and holds
  a store exactly when the request is a store, and no two requests in flight
  name one slot. A woken store carries the line of its entry.
- Every two live slots of an entry are ordered one way only, so that the
  entry offers at most one oldest store and one oldest load.
- An entry in its request, wait, wake-up or CompAck phase holds its way, and
  an entry in allocation does not.

The last step is not proved: a held entry's line is never the line of an
eviction waiting in the last allocation stage, unless a pipe stage on that
line cancels the eviction in the same cycle. It rests on the victim tags,
the tag writes of the MSHRs and the refill path. A set of candidate
assertions for those, with the final property, was put to PDR (``abc pdr``,
one output at a time) on one core. In 14 minutes PDR proved 157 of the 199
assertions, among them the victim, load and store tag reads, the tag-write
slot, the allocation stages, the request stage and the refill credits. It
proved none of the assertions on the stored refill beats, the tags of held
entries and the valid ways of their sets, and not the final property.
k-induction at a depth of 3 stopped on the order of the refill beats against
the open reads of the home model, which would need invariants over the
coherence port queues as well. The row therefore stays a survivor and
``cover_order`` a known failure.

Running the proofs
------------------

``make formal`` needs Yosys with ``read_slang``, SymbiYosys, ABC and Yices.
It elaborates the harness once and then runs every task at the depth given
in ``dv/formal/rbh_cache.sby``. Three tasks run at once unless
``FORMAL_JOBS`` gives another count, and ``FORMAL_TASKS`` picks some tasks
(for example ``make formal FORMAL_TASKS=swmr``). The work folders and logs
are placed under ``build/formal``.

A task fails the target if it runs past its time limit of 5,400 seconds,
counted from the start of sby, because under ``make -j`` sby takes its job
slots from make and can run the engines one at a time on a two-core machine.
It also fails if it stops with an error, finds a counterexample, leaves a proof undecided, keeps
no assertion or cover point, leaves a cover point unreached, or misses one of
its events. A task listed in ``dv/known_failures.lst`` does not fail the
target when its failure is the one that its line names, a counterexample
cycle or a set of unreached covers. The runner prints the cycle of every counterexample, the
reach cycle of every cover point, the depth that each bounded task needs and,
for a bounded task that stopped without a counterexample, the depth that it
completed. The time limit of a task runs from the start of sby, also while
the task waits for a job slot. The tasks are listed longest first, but sby
builds every model before it starts an engine and does not keep that order,
so under load the last engine can end close to the limit.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Engine
   * - ``isolation_read``, ``commit``, ``swmr``, ``snoop``, ``snoop_data``
     - ``abc scorr; dc2; bmc3 -c``
   * - ``isolation_data_wb``, ``isolation_data_snoop``,
       ``isolation_data_path``, ``isolation_wbuf``, ``abort``
     - ``abc dc2; bmc3 -c``
   * - ``flash``
     - ``abc scorr; dc2; pdr``
   * - ``woken_store``
     - ``smtbmc yices``, k-induction with a depth of 3
   * - ``cover_control``, ``cover_data``, ``cover_order``
     - ``smtbmc yices``

The harness reads internal signals of the body in one block of
``dv/formal/rbh_cache_formal.sv`` (References into the body, and the RAM
block after it), and ``dv/formal/run.sh`` names the registers that it frees
from reset. When you rename or move one of those registers, change these two
places. Elaboration fails on a name that no longer exists, and the runner
fails when it frees other than 30 flops.

Signal correspondence (``scorr``) merges the registers that hold equal or
constant values in every reachable state and cuts the control models from
about 4,100 latches to 2,900. On the models that keep the data path it takes
minutes and removes few latches, so the data tasks skip it.
The ``-c`` option makes ``bmc3`` use CaDiCaL instead of its default MiniSat
solver, which is several times faster on the hard cycles.

The ABC witness cannot be replayed into a trace (``aigsmt none``), because the
RAM models become flops named like memory words. To study a counterexample,
change the task's engine to ``smtbmc yices`` and rerun it with
``sby -f rbh_cache.sby <task>`` in ``build/formal``. The SMT engine writes
``engine_0/trace.vcd`` and the witness ``engine_0/trace.yw``. This command,
run in the task folder, replays the witness with every net of the body::

   yosys -p 'read_rtlil model/design_prep.il; sim -r engine_0/trace.yw -scope rbh_cache_formal -vcd sim.vcd'

Results
-------

Every task below ran in one ``make formal`` of 844a317, on the RTL before
the snoop, write-back order and miss-path changes of the shipped tree, inside the ``.ci/run`` of that commit on a clean clone with an
empty HOME, on the eight cores of an otherwise idle machine. The runner took
three tasks at a time beside the test builds of the same ``.ci/run``. The
run ended with 20 passed (11 tasks and the depth checks of 9), 0 failed and
1 known failure (``cover_order``). The engine time is the wall time from the
start of a task's engine to its end, as the runner prints it.

.. list-table::
   :header-rows: 1
   :widths: 14 20 12 8 26 10 10

   * - Task
     - Property
     - Proved or bounded
     - CI depth
     - Events (reach cycle)
     - Result
     - Engine time (s)
   * - ``isolation_read``
     - Strong isolation, line reads
     - Bounded
     - 14
     - snoop line read 5, eviction line read 7
     - Passed
     - 81
   * - ``isolation_data``
     - Strong isolation, data
     - Bounded
     - 12
     - snoop beat 8, clean-copy beat 9, eviction beat 11
     - Passed
     - 543
   * - ``isolation_wbuf``
     - Strong isolation, data in the buffer
     - Bounded
     - 9
     - eviction line read 7
     - Passed
     - 29
   * - ``commit``
     - Atomic commit
     - Bounded
     - 12
     - commit with W lines 5
     - Passed
     - 59
   * - ``abort``
     - Abort cleanliness
     - Bounded
     - 9
     - abort with W lines 5
     - Passed
     - 30
   * - ``swmr``
     - Single writer or multiple readers
     - Bounded
     - 13
     - refill in E 12, SnpResp of a SnpInvalidate of a unique line 6,
       eviction beat 11
     - Passed
     - 109
   * - ``snoop``
     - Bounded snoop response
     - Bounded
     - 16
     - SnpInvalidate of a unique line 2, snoop answered with data 2
     - Passed
     - 53
   * - ``snoop_data``
     - Bounded snoop response, data beats
     - Bounded
     - 20
     - snoop answered with data 2, slot waiting for a clean copy behind
       another line's copy 7
     - Passed
     - 555
   * - ``flash``
     - Commit and abort clears
     - Proved for every depth
     - unbounded
     - abort with a held transactional store 5
     - Proved
     - 112
   * - ``cover_control``
     - Reach of the control events
     - Cover
     - 20
     - all eight reached
     - Passed
     - 94
   * - ``woken_store``
     - Woken store on its entry's line
     - Proved for every depth
     - unbounded
     - woken store in S2 13
     - Proved
     - 4
   * - ``cover_data``
     - Reach of the data events
     - Cover
     - 20
     - all four reached
     - Passed
     - 71
   * - ``cover_order``
     - Clean copy and eviction of one line in one cycle
     - Cover
     - 18
     - not reached
     - Known failure
     - 134

The task ``woken_store`` and the cover point ``reach_woken_store`` were
added after that run. Their figures come from ``make formal
FORMAL_TASKS=woken_store FORMAL_JOBS=2`` on the tree that added them, which
also ran ``cover_control`` (now nine events, 80 seconds) and ``cover_data``
(57 seconds), and passed 4 checks. The engine times of the other tasks add up to 1,870 seconds, and the last task ended
699 seconds after sby started, within the 3,600-second limit.
``snoop_data`` and ``isolation_data`` are the longest tasks (555 and 543
seconds). The depth check of ``snoop_data`` needed 18 of its 19 cycles.

The cover point ``reach_snoop_queued_copy`` and the depth of 20 for
``snoop_data`` were added after that run, together with the snoop line read
that reads a queued clean copy. ``make formal FORMAL_TASKS=cover_control
FORMAL_JOBS=2``, run on that change before its last edit (which makes the
copy read wait one cycle longer and does not move the event), reached all
ten control events, the new one in cycle 7, in 144 seconds, and the four data
events in 98. The depth check of ``snoop_data`` now needs all 20 of its
cycles. ``snoop_data`` at depth 20 was then run alone with sby on the final
change, on two cores shared with other builds. It checked cycles 0 to 17
without a counterexample in 68 seconds of ABC time and was stopped in cycle
18 after 660 seconds of processor time. Two later trees gave
counterexamples in cycles 18 and 19. The one of cycle 19 is a snoop accepted
in cycle 4, whose P2 fell in the commit-point cycle of the transaction that
had pushed the line's clean copy. The slot read the copy, dropped it, and
read the line again after the held entry of the line's doubleword had
written, behind the line read of the other slot on the same way. The held
entry had to read its doubleword after the older plain entry wrote, and
that read met the copy read on its macro. It now copies the missing bytes
from the full older entry before the copy read (Microarchitecture, section
Snoop data bound). ``snoop_data`` at depth 20, run alone with sby on that
RTL on a loaded machine, passed with no counterexample up to cycle 19.

The ABC witness of a task can be turned into a trace by setting ``aigsmt
yices`` for the task, but the replay in ``yosys-smtbmc`` stops with "memory
not found in design" on the flops that the RAM models and the harness arrays
become, because their witness names end in a word index. The replay reads
them correctly once it skips its memory lookup for names that the witness
index of the model already holds.

The depth check was tried on a copy of this tree with the depth of
``abort`` cut from 9 to 6 and ``FORMAL_TASKS=abort``. The task passed to
depth 6, and the runner failed the target with ``abort events FAIL (depth 6
misses reach_abort_w (cycle 5 + 1))``.

Snoop behind a clean copy
~~~~~~~~~~~~~~~~~~~~~~~~~

Before the snoop pipe drained the line of every waiting response slot,
``snoop_data`` found a snoop whose second data beat left 15 cycles after
acceptance, one cycle past the bound. A transactional store to a dirty line
pushed a clean copy into the write-back buffer, and a SnpShared of that line
hit the entry while its line read was still waiting for the merge buffer. The
clean copy's line read was requested only in cycle 13, and the snoop beats
left in cycles 17 and 18. The snoop drains, the bank priority of snoop drains
over the clean copy over evictions, and the urgent drain of the clean copy
at the head of its queue are now in place, and with them the task passes.

A snoop can also meet its line's clean copy behind the copies of other
lines in the clean-copy queue. At proof size the queue holds four copies and
the merge buffer four entries, so the case arises, and the cover point
``reach_snoop_queued_copy`` reaches it in cycle 7. Transactional stores
push the copies of two lines in cycles 4 and 5, and a snoop of the second
line accepted in cycle 4 waits for its copy while the first copy is at the
head of the queue. The
snoop line read now reads the queued copy itself (Microarchitecture, section
Clean copies and snoops), and ``snoop_data`` checks the case at a CI depth of
20, the reach cycle plus the 12 cycles allowed after it plus one.

Earlier runs from reset
~~~~~~~~~~~~~~~~~~~~~~~

Before the start state was freed, every task started from reset. The first
refill in E then came in cycle 12, the first SnpInvalidate of a unique line in
21 and the DAT-out beats of a clean copy, a snoop and an eviction in 25, 30
and 31, so the checks needed depths of 22 to 40. With ``bmc3 -c`` each cycle
past 20 cost 1.4 to 1.9 times the one before, and no task got past cycle 33
within an hour on one core, so no DAT-out beat was ever checked against the
marker.

Unbounded proofs
~~~~~~~~~~~~~~~~

Only ``flash`` and ``woken_store`` are proved for every depth, ``flash`` by
PDR and ``woken_store`` by k-induction. The other properties would
need strengthening invariants over the MSHR way allocation, the victim
pipeline, the store pipe stages and the data paths before k-induction or PDR
could close them. A W bit can be cleared by a fill or a victim allocation as
well as by the commit and abort points, and a snoop invalidation leaves the W
bit of an invalid line set until the abort point, so even the commit property
needs an invariant that ties every allocated way and every pending fill to a
line without a W bit. These invariants are not written.
