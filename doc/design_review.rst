Design review
=============

The plan was reviewed against the requirements before design work began. The
reviewers worked concrete cases through it and reported only faults they could
show with a failing case. A second review of the corrected plan found six more
cases. The plan was fixed for every finding, and the interface specification
and the Microarchitecture document describe the fixed design.

Each row gives the failing case, its severity, the fix and the test or run
that covers it. Test names are those of the test plan. A test is said to pass
only where it passed in ``make test``, in the system testbench (tb) or the
directed port-level testbench (dir), on the one-hart (st) or two-hart (smt2)
top. Unless a row names another run, that is the ``make test`` of the run
given in the README, section Measured results. The protocol models of ``make
model`` ran at the sizes given in the Protocol models section of the
interface specification.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A transactional read-set line is evicted silently. A SnpShared for it
       finds no line and is answered I, so the home drops the cache and a
       later remote write is never snooped. The transaction commits a stale
       view.
     - critical, isolation
     - Every snoop queries the signatures. A SnpShared to an absent line that
       hits a signature is answered S without data (Snoop answers, interface
       specification).
     - ``snoop_signature_shared`` passes in tb st and dir st. The message
       model covers it and passes.
   * - DR-2
     - After commit, a snoop hits the clean copy still waiting in the
       write-back buffer and returns the pre-transaction data, so the
       committed write is lost.
     - critical, data
     - Data for a valid line in no write set always comes from the array. The
       buffer answers only for absent lines and for write-set lines being
       aborted.
     - ``snoop_after_commit_stale_copy`` passes in tb st and dir st. The
       message model covers it and passes.
   * - DR-3
     - In the two-hart build, a transactional load in L2 and the other hart's
       store in S2 to one line read each other's bits before either update,
       so neither aborts.
     - critical, isolation
     - S2 treats a transactional load of the other hart in L2 on the same
       line as a set R bit.
     - ``smt2_same_cycle_load_store`` passes in tb smt2 and dir smt2, with a
       transactional and a plain store.
   * - DR-4
     - Two misses to one set in adjacent cycles. The second allocation writes
       back a stale tag row and undoes the first one's tag.
     - critical, data
     - One tag RAM per way in each copy, so an allocation writes only its own
       way.
     - ``two_misses_one_set`` passes in tb st and dir st.
   * - DR-5
     - An entry marked for an Upgrade and granted S wakes a store it cannot
       perform. A later load returns the value from before the store, or the
       last wake-up never comes and CompAck is never sent.
     - critical, ordering and hang
     - Only requests ahead of the first parked store wake before the Upgrade.
       The rest wake on its grant or data.
     - ``upgrade_wake_order`` passes in tb st and dir st, and the MSHR unit
       testbench runs the same sequence.
   * - DR-6
     - Eight stores to one missing line fill the merge slots and the hold
       register. The woken stores cannot pass S2, so no CompAck is sent. A
       full replay queue blocks loads the same way.
     - critical, hang
     - Waiting requests leave the pipe. The held-store buffer and replay queue
       drop ready early enough, and a woken request that cannot complete returns
       to its MSHR slot. Woken loads skip the L1 store check, so a woken load
       never waits on a younger store that waits for its entry.
     - ``secondary_miss_overflow``, ``all_mshrs_busy`` and
       ``random_credit_starvation`` pass in tb st and dir st.
   * - DR-7
     - In the two-hart build, hart 0's read-set line overflows into its
       signature, and hart 1 refills it unique and stores to it as a hit. Only
       store misses queried the signature, so hart 0 is not aborted.
     - critical, isolation
     - Every refill queries the signatures of transactional harts and sets
       the R bit of each hart that hits.
     - ``smt2_signature_store_hit`` passes in tb smt2 and dir smt2.
   * - DR-8
     - A nested transaction aborts, and a TBEGIN and a store sent before the
       core saw the abort open a new transaction. The stale store is
       performed, and the real retry can never commit.
     - critical, isolation and hang
     - The hart stays aborted, dropping every transactional access and
       command, until TACK.
     - ``tx_aborted_state_drop`` passes in tb st and dir st, and
       ``tx_command_matrix`` passes in dir st. The transaction sequencer unit
       testbench presents commands in every cycle until TACK and passes.
   * - DR-9
     - The commit point slips past 3 cycles when a store accepted with
       TCOMMIT loses its tag lookup, a load with TCOMMIT replays, or a clean
       copy must be read first.
     - critical, target
     - S2 is the performing point and merge-buffer entries are reserved at
       acceptance. Allocation never takes tag copy B from a store ahead of an
       accepted TCOMMIT. TCOMMIT follows every load response. The clean-copy
       read follows the commit without delaying it.
     - ``measure_commit_latency`` passes in tb st and dir st (3 cycles for
       footprints of 1 to 1,024 lines). In dir st the store is accepted with
       TCOMMIT and pushes a clean copy, a SnpShared is accepted in the same
       cycle and, for footprints below 1,024 lines, a load miss allocates
       one cycle before. At 1,024 lines every line of the cache is in the
       footprint, and a miss would abort the transaction for capacity, so
       no miss runs beside that commit.
       ``tx_commit_with_store`` passes in dir st and dir smt2. It stores
       with TCOMMIT to a clean, a dirty and a write-set line while a plain
       miss evicts from the same full set 0 to 10 cycles earlier and a
       SnpShared to another line of the set arrives within 2 cycles.
   * - DR-10
     - With single-port RAMs, the read of a partial store in S1 meets the
       previous store's write in S2, so byte stores run at one every two
       cycles.
     - critical, target
     - The store merge buffer takes data writes out of the store pipe, merges
       same-doubleword stores and uses banks that no load is using.
     - Not met. ``measure_throughput`` and ``same_dw_pairs`` pass in dir st
       (1.0000 loads and 1.0000 stores per cycle). In dir smt2 they also
       reach 1.0000 and 1.0000, since both harts can be accepted in one
       cycle and the request that cannot enter waits one cycle in a skid
       register.
       Strided 4-byte stores to one bank in ``store_strided_rate`` sit in one
       way, so each needs a read and a write of one macro. They run at
       0.572 stores per cycle in dir st, 0.562 in dir smt2 and one every two
       cycles in tb st and tb smt2, and are known failures in all four
       suites.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A transactional store merges into a merge-buffer entry of an earlier
       plain store to the same doubleword. The clean copy then either holds
       the transactional bytes or waits for an entry that waits for it.
     - critical, data and hang
     - Entries are marked transactional until commit and never mix plain and
       transactional bytes. A clean-copy read drains only older entries and
       holds younger ones.
     - ``tx_smb_plain_then_tx`` passes in dir st.
   * - SR-2
     - Two harts' stores park in one MSHR. Hart 1's woken store aborts hart 0,
       whose write-set line is invalidated, and replays to an invalid line.
       The MSHR has no rule for this, so CompAck never comes.
     - critical, hang
     - A woken request that finds its line invalid makes the MSHR send CompAck
       and then re-request the line with the remaining requests in order.
     - ``smt2_woken_line_invalid`` passes in dir smt2 and reaches the case
       (CompAck, then a second read with the same ID).
       ``woken_line_own_abort`` passes in dir st for one hart, whose own
       abort invalidates the woken line.
   * - SR-3
     - A load or store hits a line in the cycle it is evicted. The hit is
       performed on a leaving line, so its R or W bit is lost and a later
       conflict goes unseen.
     - critical, isolation
     - An eviction whose victim is hit in L2, S2 or P2 in the same cycle is
       cancelled and retried.
     - ``eviction_cancel_on_hit`` passes in dir st. It sends a load, a store
       or a SnpShared to the victim at every offset up to 14 cycles after the
       miss, on both sides of the eviction. An eviction whose victim takes
       a store that parks for an Upgrade is cancelled as well. A seed of
       ``random_credit_starvation`` met that case, and the test passes in tb
       st and dir st.
   * - SR-4
     - A dirty read-set line is evicted and its WriteBack waits in the
       buffer. A SnpShared finds no line and hits the signature, so it is
       answered S without data, and the home forwards stale memory data.
     - critical, data
     - When the line is absent and the buffer holds its current data, the
       data is always sent, with final state S if a signature hits.
     - ``snoop_absent_wbuf_data`` passes in dir st. The message model covers
       it and passes. It also showed that a clean copy must stop answering
       snoops at its commit point, and the pipeline model that it must
       answer again after an abort. ``model_stale_clean_copy`` and
       ``model_clean_copy_after_abort`` pass in dir st and dir smt2.
   * - SR-5
     - Plain stores that follow TCOMMIT are performed before the commit point
       and stay visible when the transaction then aborts.
     - critical, atomicity
     - Load and store ready stay low after an outermost TCOMMIT until the
       commit event or TACK.
     - ``tx_port_hold_abort`` and ``tx_port_hold_commit`` pass in dir st, and
       ``tx_port_hold_commit`` in tb st.
   * - SR-6
     - Clean copies fill the write-back buffer while the home is slow. A
       store that needs one waits for the home, so commit latency depends on
       the footprint.
     - critical, target
     - A transactional store is accepted only when a buffer entry can be
       reserved for its clean copy. S2 uses or releases the reservation, and
       buffer waits do not count as misses.
     - ``tx_wbuf_reservation`` and ``measure_commit_latency`` pass in dir st
       (commit latency 1 cycle with ten dirty lines and a slow home).

Review of the two-hart acceptance
---------------------------------

The change that lets both harts be accepted in one cycle, with a one-entry
skid register per channel in rbh_top_smt2, was reviewed against the
requirements and the changed interface specification before it was merged.
The review found the seven cases below. It also worked through the cases that
held: every ready comes from registers, a waiting request always enters in
the next cycle, one load and one store enter per cycle, a hart's own loads and
stores keep their order, and a waiting transactional request is discarded at
its hart's abort point whether that falls in its acceptance cycle, its entry
cycle or later.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SK-1
     - Both harts present a load that hits in the same cycle. Both are
       accepted, hart 0's load enters and responds 3 cycles later, and hart
       1's load waits one cycle and responds 4 cycles after acceptance.
     - critical, target
     - None. With one load pipe and both readies high, a second load taken
       in the same cycle must wait somewhere, and a hart turn would make it
       wait before acceptance instead. Listed as a known issue.
     - Not measured from acceptance by any test. ``turn_taking_throughput``
       and ``measure_throughput`` pass in dir smt2 with the latency counted
       from entry.
   * - SK-2
     - A transactional store of hart 1 is accepted with hart 1's outermost
       TCOMMIT in the same cycle as a store of hart 0, so it waits in the
       skid register and the commit point comes 4 cycles after TCOMMIT.
     - critical, target
     - The commit point is taken in the perform cycle of such a store, which
       counts as committed and responds with ``m_evt_commit``. An abort
       request or conflicting check in that cycle aborts the hart instead.
       Letting the committing hart's store enter first was rejected, because
       it fails when the other hart's load was accepted in that cycle and
       when both harts commit in one cycle.
     - ``smt2_commit_latency_skid`` and ``smt2_skid_commit`` in dir smt2.
   * - SK-3
     - A load or uncacheable access that waits gets its response 4 cycles
       after acceptance, while the Accesses and Uncacheable sections still
       give 3 cycles after acceptance.
     - minor, spec
     - Accesses now states that a request enters in its acceptance cycle
       unless it waits one cycle in a skid register, and counts every access
       latency from entry. The uncacheable error response comes 3 cycles
       after entry, and the skid-register section gives the 4 cycles from
       acceptance once. The missed load-to-use target stays SK-1.
     - ``smt2_skid_order`` passes in dir smt2 with the latency counted from
       entry. ``smt2_skid_uncacheable`` passes in dir smt2 (error responses
       3 and 4 cycles after acceptance for a load pair and a store pair).
   * - SK-4
     - Hart 0's transactional store X and hart 1's plain store Y to one line
       are accepted with hart 0's TCOMMIT. If Y's conflict request arrives
       after hart 0's commit point, hart 0 commits and the line holds Y over
       X, while the two-store table gives an abort of hart 0.
     - minor, spec
     - A new section states the bound. An access is checked 2 cycles after
       it enters (3 for the signature query of a store miss), and the request
       cancels the commit only when it arrives before the commit-point cycle.
       An access entering 3 cycles before the commit event or later is
       ordered after the commit.
       In the failing case the commit point comes 3 cycles after TCOMMIT, in
       the cycle of Y's check, so hart 0 commits and Y is performed after it,
       which the specification now gives. When X misses, the order is free.
     - ``smt2_pair_commit_stores`` (24 runs) and ``smt2_pair_commit_window``
       (48 runs, the access 3 cycles before to 2 cycles after TCOMMIT) pass
       in dir smt2. ``smt2_pair_commit_miss`` (8 runs) passes and accepts
       either event for a missing X, but every run reached the abort, so the
       commit outcome of that case is not exercised.
   * - SK-5
     - The two-store table covers only lines in neither hart's sets. When the
       line is in hart 1's signature, hart 0's first store aborts hart 1 and
       the first store wins. When it is in hart 1's read set, both harts can
       abort.
     - minor, spec
     - A second table covers a line in either hart's read set, write set or
       signature. The hart that holds the line aborts, whichever store enters
       first, because the other hart's store is the requester. The abort
       event comes 4 cycles after that store enters, or 5 for a signature
       query. No case aborts both harts. With the line in hart 1's read set,
       hart 1's own store reaches its check in hart 1's abort-point cycle and
       is discarded.
     - ``smt2_pair_set_stores`` passes in dir smt2 (24 runs: three sets, two
       owners, both entry orders, a plain or transactional other store).
       ``smt2_pair_both_read`` passes for a line in both harts' read sets.
   * - SK-6
     - A load of hart 1 enters, loses its bank and replays. A store of hart 0
       to the same doubleword enters a cycle later and is performed first, so
       the load returns it although the specification orders the harts'
       accesses by entry cycle. A plain load parked in an MSHR behind the
       other hart's transactional store is likewise woken and performed
       first, and that transaction commits.
     - minor, spec
     - The specification now orders the harts' accesses by the cycle in which
       they are performed, the cycle before the response, with a load ahead
       of a store of the other hart performed in the same cycle. Both cases
       are then serializable as the design performs them, and the requester
       check of the system testbench uses that order.
     - ``random_turns`` (tb smt2, seeds 11 to 13) and
       ``smt2_load_passes_parked_store`` (dir smt2) cover the parked load and
       passed in ``make tb-smt2`` and ``make dir-smt2``, and in ``make test``
       in the ``.ci/run`` of d19c63a. The replayed load has no directed test
       of this finding.
   * - SK-7
     - The two-store section ties the clean copy to a line dirty before
       TBEGIN, says the clean copy is taken once Y is performed, and parks
       both stores in the MSHR even when X takes its last slot.
     - minor, spec
     - The section now refers to the rule of Clean copies (a line that is
       dirty when the hart's first transactional store to it is performed),
       states that Y's clean copy holds X's bytes and not Y's, and lets Y
       wait in the held-store buffer when X takes the last MSHR slot, in
       entry order.
     - ``smt2_pair_last_slot`` passes in dir smt2 with a plain and a
       transactional Y, checking the entry order of the responses and the
       clean copy. The test sees the port only, so that X took the fifth
       slot follows from the RTL. ``smt2_same_cycle_stores`` passes and
       checks the clean copy for a plain X and transactional Y.

Review of the held-store buffer and the skid-store commit
---------------------------------------------------------

The held-store buffer and the commit point taken in the perform cycle of a
store that waited in the skid register beside TCOMMIT were reviewed against
the requirements, the interface specification and the RTL after they were
merged. The review worked the cases through by
reading, and no run was made for it. It found the four cases below, none of
which loses or corrupts data. The first three were fixed after the review.
It also worked through the cases that held: an event arriving in the cycle of
the hold or while the store is in flight, a held transactional store at its hart's abort point in and out of the pipe,
same-line order of held, retried and parked stores, the room count of the
buffer, loads that overlap held stores, a snoop to a held store's line,
reset, and for the skid-store commit a snoop, a conflicting access, an
interrupt, both harts committing and a clean copy in the commit cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HS-1
     - A copy-B tag allocation that is overdue takes the tag lookup of a
       transactional store accepted one or two cycles before TCOMMIT, while
       the commit is not yet pending. The store is held, retried and
       performed late, so the commit point comes 5 or 6 cycles after
       TCOMMIT instead of 3.
     - major, target
     - A copy-B tag write that has waited one cycle closes the store port
       for one cycle and is written in the S1 cycle that the port leaves
       free, so it never takes the lookup of an accepted store (Handshakes,
       interface specification).
     - ``hold_commit_allocation`` passes in ``make dir-st`` and ``make
       dir-smt2`` on ab9821a, and in ``make test`` in the ``.ci/run`` of
       d19c63a. On both tops 9 of the 20 runs of each gap met the allocation, and the commit point came
       at most 2 cycles after TCOMMIT.
   * - HS-2
     - In rbh_top_smt2, hart A's transactional store accepted with TCOMMIT
       to a unique line is held behind hart B's plain store to that line,
       which was held because it lost its tag lookup. The commit point comes
       about 7 cycles after TCOMMIT, and more when hart B's store waits for
       a load.
     - major, target
     - A store is held behind the other hart's held store to its line only
       when the two were accepted in one cycle, or when the held store waits
       for an MSHR slot or an MSHR and the new store misses or finds the line
       shared (Held stores, interface specification). A store that hits a
       unique line is performed at once.
     - ``smt2_hold_commit_other_store`` passes in ``make dir-smt2`` and in
       ``make test`` in the ``.ci/run`` of d19c63a. In 6 of its 72 runs hart
       B's store was still held when hart A's store was accepted, and the commit point came at most 3
       cycles after TCOMMIT.
   * - HS-3
     - A held store that is ready to retry never enters the store pipe while
       woken stores keep arriving: the port closes for the retry, but the
       wake-up takes S0 in that cycle, and the port opens again. With the
       other hart streaming store misses, the held store, and its hart's
       commit, wait without bound.
     - critical, hang
     - A held store that is ready to retry and a store wake-up that both
       want a cycle that the port leaves free take turns, so the oldest
       ready held store enters the store pipe within 12 cycles (Held stores,
       interface specification).
     - ``hold_retry_wake_storm`` passes in ``make dir-smt2`` and ``make
       dir-st``, and in ``make test`` in the ``.ci/run`` of d19c63a. A store
       held behind its load answered 3 or 4 cycles after the load's response, and one held for an MSHR slot 5 to 8
       cycles after the CompAck of that MSHR, while the other hart's stream
       ran about 600 cycles more. On rbh_top_st, which runs the plain stores
       only, the stores held behind a load answered 1 and 2 cycles after the
       load's response in ``make dir-st``.
   * - HS-4
     - In the skid-store commit the hart is still live in the commit-point
       cycle. A conflicting snoop accepted in ``E`` - 3, a conflicting check
       of the other hart arriving in that cycle, or an interrupt in that
       cycle aborts the hart, while the specification said that such events
       see the transaction committed.
     - minor, spec
     - The specification now gives the exception in Events and snoops and in
       the timing of the checks between the harts.
     - ``smt2_skid_commit_events`` passes in ``make dir-smt2`` on ab9821a,
       and in ``make test`` in the ``.ci/run`` of d19c63a. Its 28 runs gave 16
       aborts and 12 commits, each as the exception predicts. The rbh_txctl
       unit testbench also covers the skid-commit case.

Review of the release fixes
---------------------------

Three changes were reviewed against the requirements, the interface
specification and their RTL before they were merged: the copy read that a
snoop takes of a line whose clean copy is still queued, the hold of a
write-back until the CompAck of its line's read, and the waiting eviction
beside the MSHR allocation pipe. The review traced cases by hand through the
RTL and ran no simulation. It found no fault in the waiting eviction. It
read in full the three changes and the sections Ordering, Snoop timing,
Home-node contract, Snoop answers and Clean copies of the interface
specification, and read the rest of the units only where the cases led.
Unless a row names another run, a test is said to pass in the run given in
the README, section Measured results.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RF-1
     - A ReadUnique of line L has a plain store, a transactional store, a
       load and a second transactional store parked. The first
       transactional store pushes the clean copy of L, which is held at the
       REQ arbitration until the CompAck. Meanwhile evictions and other
       clean copies take every other write-back entry. The second
       transactional store then waits in the wake register for an entry
       that cannot free, its MSHR entry never leaves the wake-up to send the
       CompAck, and the held write-back blocks the buffer.
     - critical, hang
     - A store that waits in the wake register while its entry yields to a
       held write-back of its line is parked again and keeps its age. The
       entry sends its CompAck, the write-back leaves, and the store is
       woken again on the line (Microarchitecture, section Reads and
       write-backs of one line).
     - ``yield_wake_store`` reaches the case on both tops and passes. On
       the tree before the fix it stopped on an assertion with the store
       stuck behind the held copy (rbh_top_st).
   * - RF-2
     - The Microarchitecture document said that the write-back buffer sends
       in index order and that woken requests hold their reservations. The
       review read the send order as creation order. The RTL sends the
       lowest-numbered entry that has its data and no older unsent entry of
       its line, and woken stores hold no reservation while they wait.
     - minor, document
     - The document gives both as the RTL does.
     - Read against ``rbh_wbuf`` and ``rbh_st_port``, no test.
   * - RF-3
     - A snoop drains an older partial store of a write-set line in way 3
       while the home sends refill beats of five other misses into way 3,
       or while clean copies of other lines in way 3 are read. Each of these
       takes the macro of the drain, and the second data beat leaves 15
       cycles after acceptance.
     - major, snoop bound
     - The snoop pipe sends a registered mask of the ways it drains or
       reads, and the arrays grant no refill beat, clean-copy read or
       eviction read on them. A held refill beat waits in the refill buffer
       with its credit.
     - ``snoop_drain_refill_way`` passes on both tops, last beat 10 cycles
       after acceptance.
   * - RF-4
     - A snoop reaches a line after its hart aborted, with the clean copy
       still queued behind copies of other lines. The line is invalid, so
       the snoop took no copy read and waited for the queue to reach the
       copy, about 24 cycles, and without bound under a stream of refill
       beats.
     - major, snoop bound
     - A snoop that finds its line invalid and its write-back entry without
       data looks up the copy in the queue by its write-back ID and reads it
       from the entry's set and way.
     - ``snoop_after_abort_copy`` passes on both tops, last beat 12 cycles
       after acceptance.
   * - RF-5
     - After the fixes, a snoop of a line whose transaction committed with
       its clean copy still queued reads the line twice. With a held store
       of the line on the doubleword of an older plain partial store, the
       derivation gives the second data beat at 15 cycles.
     - major, snoop bound
     - A partial entry copies the missing bytes from the full older entry of
       its doubleword, or folds in an older entry of its class, so the held
       entry is full before the copy read and only its write is left. The
       case is derived at 13 cycles.
     - ``snoop_commit_queued_copy`` passes in ``make dir-st``, last beat
       13 cycles after acceptance. The formal task ``snoop_data``
       passes at depth 20, where it had found the same case, snooped in the
       commit cycle and beside the line read of the other slot, at 15
       cycles.

Review of the ordering and allocation fixes
-------------------------------------------

Two changes were reviewed against the requirements and the interface
specification (Accesses, Held stores, Transactions, Aborts, Signature hashes,
Write-back buffer, Requests that meet): the order of a transactional store
behind older plain stores of its hart in an MSHR entry, the clearing of an
eviction's signature bits at its hart's commit or abort point, the victim
tag read that does not wait for replayed loads, and the bank shared by a
load and a merge-buffer operation on the load's set. The review read the
RTL and ran two small unit testbenches, and no top-level simulation. The
store order held with the older plain store parked, in flight, in the
held-store buffer, in a skid register, itself waiting on an older load, or
returned to its slot, with an abort discarding the transactional store, and
on two harts. It cannot deadlock, because it only holds a younger request
behind an older one. The signature clear held with the point in the cycle of
the victim choice, of the move to the waiting register, of the insert and of
the write-back request, and for the other hart's point. The bank sharing
held with the load hitting the written way or another way, with the written
entry still forwarded, with a replay of the load in the same cycle, and
beside a snoop line read or refill beat.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RO-1
     - The MSHRs are full and the home withholds its write-back
       acknowledgments, so the evictions of further misses bounce and the
       victim tag read is retried in nearly every cycle. A replayed load
       does not hold it off, so a load to a present line loses tag copy A
       on every replay and its hart's load port stays closed until the
       acknowledgments come.
     - medium, progress
     - A victim tag read that took copy A from a load and whose allocation
       then fails owes copy A to the next load. A successful allocation owes
       nothing, so misses still allocate back to back.
     - ``hit_under_bounce`` on both tops, ``sixteen_misses`` of the MSHR
       unit testbench, ``a_vt_repays_load`` and ``a_vt_replay_no_hold``.

Review of the snoop fold, replay chains and copy-A debt
-------------------------------------------------------

The line read of a snoop slot that folds in the merge-buffer writes of its
drain, the closure of both ports of a hart while a replay chain drains, and
the copy-A debt of the victim tag read with the late pick of bounced entries
were reviewed from Microarchitecture and the interface specification alone.
The reviewers found no fault in the replay chains or in the copy-A debt.
They worked through one refused load in a same-doubleword stream, an abort
and a reset during a closure, the early start beside the two-hart skid
register, a replayed hit under bouncing evictions, a burst of successful
allocations and the starvation of a bounced entry. For the snoop fold they
recomputed the single-slot table and the sharing of DAT-out by four slots,
and checked a fold against writes on the same macro, the held entries
released by the copy read, and snoops meeting a commit or an abort point.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RS-1
     - Three lines committed with their clean copies queued sit in one way
       of three sets, each with a partial and a held entry on one
       doubleword, and are snooped in consecutive cycles. Their drains and
       copy reads need 12 operations of one single-port data macro from
       ``c+4``, so the last second beat reaches the port 16 cycles after
       its acceptance, against 14.
     - high, bound
     - A snoop line read does not wait for the merge buffer. The merge
       buffer registers the youngest bytes of the line's entries in the
       read cycle and they are laid over the read data, for the slot and
       for the clean copy that the write-back buffer captures. Each slot
       then needs one macro operation, and the drains go on after its
       data is complete (Microarchitecture, section Snoop forwarding).
     - ``snoop_bound_commit_burst`` on both tops, with
       ``a_data_bound``, ``a_snoop_data_bound`` and
       ``a_fwd_equals_writes``.
   * - RS-2
     - Four lines committed with their copies queued sit in four ways,
       each with a partial and a held entry on one doubleword of one bank.
       The partial entries were created in the reverse order of the snoops
       and before every held entry. The merge buffer ranks the bank's
       urgent entries by creation, so the held writes of the younger lines
       go first and the oldest snoop's second beat reaches the port at
       ``c+16``.
     - high, bound
     - The order of the bank picks does not reach the snoop data,
       because no slot waits for a drain. The creation order of urgent
       entries is kept, and it sets only when a slot frees its credit.
     - ``snoop_bound_four_ways`` on both tops, which snoops four such
       lines of one set in every order. ``snoop_rank`` on both tops, and
       ``snoop_rank_hart1`` and ``snoop_rank_both_harts`` on rbh_top_smt2,
       drive the case above with the first copy kept queued by refill
       beats into its way.
   * - RS-3
     - Microarchitecture gave 14 as the measured second beat of the
       committed-copy burst and 16 in the text above it, so a testbench
       writer could not tell which figure a test should expect.
     - low, documentation
     - The section gives one derived bound and a table of measured
       figures, each with its test.
     - Microarchitecture, section Snoop data bound.

Review of the RTL of the snoop fold, replay chains and copy-A debt
------------------------------------------------------------------

The RTL of the same three changes (rbh_stpipe, rbh_st_hold, rbh_cache,
rbh_mshr_alloc, rbh_snoop and their checkers) was then read against the
interface specification and Microarchitecture. The rows below describe the
RTL in which a snoop line read takes the merge-buffer bytes of its line
(Microarchitecture, section Snoop forwarding), so no slot folds the writes
of its drain into its data or waits for a drain. A row with no test in the
last column is a reading of the RTL only. Every new control flop is reset,
both port readies are still driven from flops, and the reading found no
deadlock in the closure, the debt or the late pick of bounced entries. The
forwarded bytes are those that the drain leaves in the array, because no
merge-buffer write is granted on the way of a line read in its cycle and no
store joins the line after P1. The slot keeps the way locked until the drain
ends, so no refill meets a late write of the line.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - The start of a closure on a refused load compared the refused load in
       L1 on set and doubleword index only, not on its hart or line. In
       rbh_top_smt2 a refused load of hart 1 to another line of that set and
       doubleword index closed both ports of hart 0 for two cycles while
       hart 0 streamed one doubleword.
     - medium, throughput
     - Fixed. The load pipe passes the hart and doubleword address of the
       load in L1 from its flops (``ld_tag_hart_oh``, ``ld_tag_dwa``), and
       the store pipe starts the closure only when both match the port store
       in S0.
     - ``same_dw_chain_other_hart`` on rbh_top_smt2.
   * - RR-2
     - The checker ``a_lr_after_drain`` checked that the copy read of a
       snoop slot waits for its drain. No read waits for a drain now, and
       the checker is gone, so a fault in the forwarded bytes would corrupt
       the snoop data or the clean copy.
     - medium, verification
     - The checker ``rbh_snoop_fwd_sva`` of the cache body checks the data
       of a slot that needs the line as it is now. ``a_fwd_equals_writes``
       lays every merge-buffer write of the slot's set and way over the raw
       read until the drain ends and compares the result with the slot
       data, and ``a_fwd_nothing_left`` checks that no byte is laid over a
       read whose line has no entry left. For a slot that reads the clean
       copy alone, ``a_copy_equals_writes`` compares the copy that the
       write-back buffer captures with the same replay, and
       ``a_copy_equals_line`` checks that a read without held entries
       forwards the same bytes to the copy and to the line. A copy read
       beside held entries of its line is checked by the tests alone.
     - The assertions run in every top-level test. The directed snoop tests of queued clean
       copies compare each snoop's data with the model, the directed
       clean-copy tests compare the WriteBackKeep data with the line before
       TBEGIN, and ``random_clean_copy_snoops`` compares the data of every
       snoop with the reference model at its acceptance.
   * - RR-3
     - New paths cross units in one cycle: the snoop slot registers through
       the oldest pick (``snp_lr_set``, ``snp_lr_way``, ``snp_lr_held``)
       into the byte selects of every merge-buffer entry and the forwarding
       registers of rbh_st_smb, and the data macros through the forwarding
       byte select of rbh_cache and the first-beat select of rbh_snoop into
       the data register of rbh_coh. Unit layouts time each side against
       its own budget only.
     - medium, timing
     - None needed so far. ``make synth`` times these paths across units
       before placement. With the forwarding, the worst setup slack over
       all paths at WC was +427.7 ps on rbh_top_st and +339.9 ps on
       rbh_top_smt2, above the 260 ps margin (README, section Synthesis).
     - ``make synth`` on both tops.
   * - RR-4
     - A closure also starts when a load meets a store held for an
       immediate retry (a lost tag read, a full clean-copy queue), so a
       store followed by a load of its bytes can close both ports of the
       hart for up to 16 cycles beside misses, and again on each replay.
     - low, throughput
     - None. The interface specification (Replay chains) allows it. The
       RTL still starts a closure on a load that stops on a store held with
       no wait or for a load.
     - No test measures it.
   * - RR-5
     - In rbh_top_smt2 the early start matches the load at acceptance and
       the store at pipe entry, so a pair that waits in the skid registers
       never matches.
     - low, throughput
     - None. The early start still compares the port load accepted in the
       cycle with the port store in S0.
     - No test.
   * - RR-6
     - The copy-A debt is not set when a waiting eviction is cancelled, it
       is cleared by a load that is then refused its bank, and it has no
       hart, so in rbh_top_smt2 the other hart's load can take it.
     - low, throughput
     - None. All three still apply. The debt is one flop for both harts.
       It is set only when a victim read that refused a load fails at
       victim choice or is cancelled or bounced in the E stage, and any
       load in L1 that meets no victim read and no copy-A tag write clears
       it.
     - No test (``hit_under_bounce`` times one hart at a time).
   * - RR-7
     - The closure, the forwarding and the copy-A debt have no cover points
       among those that ``make coverage`` requires, and no assertion checks
       the start, keep and reopen rules of Replay chains.
     - low, verification
     - None yet. ``a_drain_bound`` checks only the 16-cycle limit of a
       closure.
     - None.
   * - RR-8
     - The interface specification (Accesses) says that a load never waits
       at the port for a store of its hart, which a closure contradicts, and
       its list of replay causes omits an aged merge-buffer operation of the
       bank.
     - low, documentation
     - The interface specification now excepts a closure and lists the aged
       merge-buffer operation among the replay causes.
     - None needed.
   * - RR-9
     - A test log was committed at the top of the tree.
     - low, hygiene
     - Removed, and logs are ignored.
     - None needed.
