Test plan
=========

The top-level testbench connects two Ribadeo-HTM instances and two behavioral
caching agents to a behavioral home node that follows the home-node contract
of the interface specification. Each hart is driven by a core model that keeps
a register checkpoint and restores it on abort. A transaction-level reference
model, written from the interface specification, predicts every response and
coherence message, and checks each run against a serial order built from the
recorded commit points. Committed transactions must match that order, and
aborted ones must leave no effect on memory or on any load value. The
testbench also has a cycle watchdog: a run fails when no response, event or
coherence message has moved for 2,000 cycles while work is outstanding.

In the two-hart build the model derives from the port the cycle in which each
accepted load and store enters its pipe. Of two requests of one channel
accepted in one cycle, the one that the interface specification lets enter
second gets the next cycle, and the testbench checks that both harts then see
ready low on that channel. Accesses of the two harts of one cache take effect
in the order in which they are performed, which for an access that responds is
the cycle before its response.

The home node of the directed testbench checks the rules of the interface
specification, section Ordering, in every test. A run fails when the cache
sends a second read of a line while one is open, a read of a line while a
WriteBack or Evict of it waits for its acknowledgment, or a WriteBack or
Evict of a line while a ReadShared, ReadUnique or Upgrade of it waits for its
CompAck. A CompAck in the same cycle as the WriteBack or Evict counts as sent
first, because the channels have no order between them.

Tests named ``smt2_`` run on ``rbh_top_smt2`` only. The test lists say which
other tests run on each top and in which testbench. Where the system
testbench (tb) and the directed testbench (dir) each have a test of one name,
the row describes both versions when they differ. Test names are stable,
because other documents and the regression scripts refer to them.

Home-node checks
----------------

The home node of the system testbench checks the coherence port of each
cache and caching agent as it receives messages. The checks below fail the
test with a message that names the port, the line and the transaction IDs.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Check
     - Rule
     - Tests
   * - Read and write-back order
     - No WriteBack or Evict of a line arrives while a ReadShared,
       ReadUnique or Upgrade of that line from the same port waits for its
       CompAck, and no read arrives while a WriteBack or Evict of the line
       from that port waits for its acknowledgment (interface
       specification, sections Ordering and Home-node contract). A CompAck
       in the cycle of the request, and an acknowledgment driven in the
       cycle before it, count as first, because the channels are not
       ordered.
     - Every test
   * - Current data after a snoop
     - Every snoop answer with data, and home memory after a snoop of the
       owner answered without data, holds each byte as the reference model
       gives it at the snoop's acceptance. The check runs three cycles after
       the answer, so that a commit seen in the same cycle is published.
     - ``random_clean_copy_snoops``
   * - Snoop timing
     - SnpResp within 12 cycles and the last data beat within 14 cycles of
       acceptance, for every snoop during which the cache holds at least one
       RSP-out credit and two DAT-out credits. A snoop short of credits is
       counted and not checked.
     - ``measure_snoop_bound``, ``random_clean_copy_snoops``

Directed tests
--------------

Reset, port basics and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Checks
   * - ``reset_outputs``
     - Holds ``rst_n`` low for 1, 2 and 10 cycles while a load, a store, a
       TBEGIN and an APB write to SEED0 are presented.
     - Every ready, credit and valid output and ``m_irq`` low while in reset.
       No request and no APB write is taken. SEED0 and CTRL read their reset
       values afterwards, the requests then complete, and the TBEGIN opens a
       transaction that commits.
   * - ``reset_first_cycle``
     - Presents a load, a store, a TBEGIN and an APB read in the first cycle
       after reset.
     - The requests may be accepted and are then handled normally (a miss for
       the access). SNP, RSP-in and DAT-in credits reach 4 each within 8
       cycles.
   * - ``reset_mid_traffic``
     - Resets the block, the home node and the core models together in the
       middle of random traffic with misses, snoops and a live transaction.
     - Quiet outputs in reset, reset values afterwards, and a clean run of
       new traffic after reset.
   * - ``reset_in_flight``
     - Resets for 1 and 3 cycles while a WriteBack waits for DAT-out credits
       or for its acknowledgment, a SnpResp waits for an RSP-out credit,
       snoop data waits for DAT-out credits, the second refill beat is on
       the wire, or the refill has just completed. A load, a store and a
       TBEGIN are presented in the first cycle after reset, a transactional
       store in the next.
     - Quiet outputs in reset, no message of the old traffic after it, all
       cache credits granted within 8 cycles. The line in flight is read
       again, the transaction commits, and memory matches the model.
   * - ``load_hit_latency``
     - Warms lines, then issues loads with every byte-enable pattern class.
     - Response exactly 3 cycles after acceptance. Bytes outside ``be`` zero.
   * - ``access_order_same_hart``
     - Five accesses of one hart to one missing line whose refill the home
       holds back: a load, a store, a load of half of the stored doubleword,
       a store and a load. There is no hit case and no store and load
       accepted in one cycle.
     - One read request for the line. The third load returns the bytes of
       the first store and the last load those of the second.
   * - ``uncacheable_access``
     - Plain and transactional uncacheable loads and stores in idle. Then, in
       a transaction, a transactional cacheable load, a transactional
       uncacheable store, and a transactional uncacheable load in the
       aborted state. Plain uncacheable accesses while active or aborted are
       not presented.
     - In idle, an error response 3 cycles after acceptance, with zero data
       for a load. The cacheable load does not abort. The uncacheable store
       aborts with cause uncacheable and the access's line. The load in the
       aborted state gets no response.
   * - ``store_byte_burst``
     - Back-to-back byte stores to one doubleword, all hits.
     - One store accepted per cycle. Every doubleword of the lines read
       back. Final memory contents.
   * - ``store_strided_rate``
     - Back-to-back 4-byte stores at a 64-byte stride, all hits.
     - One store accepted per cycle. Every doubleword of the lines read
       back. Final memory contents.
   * - ``apb_register_map``
     - Reads every register after reset, writes every field, writes read-only
       registers, misaligned and unmapped offsets (both builds).
     - Reset values, access types, PSLVERR cases, failed reads return 0,
       failed writes have no effect.
   * - ``apb_abort_registers``
     - Aborts of every cause, then commits.
     - ABORT_CAUSE, ABORT_ADDR_LO and ABORT_ADDR_HI match the last abort
       event, the counters count events.
   * - ``apb_err_irq``
     - Injects each protocol error with IRQ_EN clear and set, then clears ERR
       bits one at a time, once in the same cycle as a new error.
     - Sticky bits, RW1C, set wins over clear, ``m_irq`` level.
   * - ``apb_seed_change``
     - Writes SEED0 and SEED1 during a transaction with overflowed read-set
       lines and between transactions.
     - Signature hits follow the old matrices until the next outermost
       TBEGIN, and the new ones after.
   * - ``status_event_cycle``
     - Fourteen transactions of one transactional store hit each. Each ends
       with a TCOMMIT or a TABORT presented in a planned cycle, and an APB
       read of STATUS is started so that its access cycle falls from 4
       cycles before to 2 cycles after the commit or abort event (both
       builds).
     - Active reads 1 up to and including the cycle of ``m_evt_commit``, and
       up to the abort point at an abort. Aborted reads 1 from the cycle of
       ``m_evt_abort``. The run fails unless one read sampled in the cycle of
       ``m_evt_commit`` and reads sampled in the abort point and in the cycle
       of ``m_evt_abort``.

Coherence
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Checks
   * - ``agents_only``
     - Random plain traffic of the two caching agents alone, 4,000 items
       each, with the cores idle and the home starving credits at times.
     - The home's final check passes and more than 1,000 home transactions
       complete.
   * - ``miss_refill_basic``
     - A store miss, a store hit and two load hits to that line (one with
       partial byte enables), then a load miss to another line. The refill
       beats are neither separated nor interleaved with other refills.
     - One ReadUnique for the store miss and one ReadShared for the load
       miss. The hits respond 3 cycles after acceptance and return the
       stored and initial bytes, and an agent load sees the store. CompAck
       and ID reuse are not checked.
   * - ``upgrade_grant``
     - Store to a shared line, another cache holding it S.
     - One Upgrade sent and one UpgradeGrant received, and an agent load
       sees the store. CompAck is not checked.
   * - ``upgrade_lost_copy``
     - SnpInvalidate to the shared line while the Upgrade is outstanding.
     - Answer I without data, data accepted for the Upgrade, store performed.
   * - ``upgrade_lost_copy_wake``
     - As ``upgrade_lost_copy`` with a store, three loads and a second store
       parked behind the Upgrade, in 32 rounds, plain and transactional. In
       each round a SnpShared to another dirty line reads it while the woken
       requests run, so some of them retry.
     - Both stores are seen by an agent after the wake-ups (and after the
       commit). At least one round retries a woken request after the data.
   * - ``upgrade_wake_order``
     - A load misses, then a store and a second load to the same doubleword
       merge, the refill grants S and another cache holds the line S.
     - Only the first load wakes before the Upgrade. The second load returns
       the stored value. CompAck for the read and the Upgrade are both sent.
   * - ``two_misses_one_set``
     - A load miss and a store miss to one set in adjacent cycles from both
       pipes, then hits and a snoop on both lines.
     - Both lines are installed under their own tags and answer correctly.
   * - ``secondary_miss_overflow``
     - tb: eight stores and then eight loads to the doublewords of one
       missing line. dir: eight stores to the doublewords of one missing
       line and eight byte stores to one doubleword of another, then loads
       of both.
     - Every access completes without a watchdog failure. tb: a load
       accepted after the store to its doubleword returns that store's
       data. dir: memory matches the model.
   * - ``all_mshrs_busy``
     - More misses to different lines than there are MSHRs while the home
       holds the refills back, then releasing them. tb: twenty lines, each
       with a store or load and a second load. dir: 24 load misses and 6
       store misses.
     - No request is lost and every access completes. dir: the stored lines
       read back and memory matches the model. Ready is not checked.
   * - ``eviction_kinds``
     - Twelve plain dirty lines into one set and twelve plain clean lines
       into another. No read-set line is evicted.
     - At least 4 WriteBackRelease for the dirty lines and at least 4 Evict
       for the clean ones. Every line reads back, and an agent reads the
       dirty lines.
   * - ``cover_dirty_eviction``
     - Eight dirty lines fill a set, and a ninth line of the set is loaded.
     - Exactly one WriteBackRelease, the new line is not evicted, and the
       lines read back with memory as the model predicts.
   * - ``eviction_cancel_on_hit``
     - Seven write-set lines leave one victim in a set, and a miss on the set
       evicts it. A transactional load, a transactional store or a SnpShared
       hits the victim at every offset from 0 to 14 cycles after the miss,
       each in a run of its own.
     - The eviction is retried, the hit keeps its R or W bit, and a later
       conflicting snoop aborts the transaction. A victim kept shared by the
       snoop leaves through Evict, one taken before it through
       WriteBackRelease.
   * - ``clean_copy_eviction_order``
     - Seven write-set lines leave a line that was dirty before TBEGIN as the
       only victim of its set, and seven unacknowledged write-backs leave one
       write-back entry free, so the eviction of a miss on the set waits. The
       first transactional store to the victim is presented, and the
       acknowledgments are released from 8 cycles before to 10 cycles after
       it, each in a run of its own. A last run pushes the clean copy,
       commits, and evicts the line while the home still holds back the
       clean copy's acknowledgment (both builds).
     - When both a WriteBackKeep and a WriteBackRelease of the line are sent,
       the WriteBackKeep reaches the home first. In the sweep every
       write-back of the line carries its data from before the transaction,
       and an abort names capacity and the missing line. In the last run the
       clean copy carries the data from before the transaction and the
       eviction the committed data. Memory matches the reference model.
   * - ``snoop_queued_copies``
     - Lines A to D are dirty, and one byte store each to doubleword 3
       leaves four partial merge-buffer entries on one bank while a load to
       doubleword 3 of line E enters in every cycle. After TBEGIN the last 1
       to 4 of the lines get a transactional store each on consecutive
       cycles, and SnpShared or SnpInvalidate to D is accepted 0 to 4 cycles
       after the last store, with credits available, each in a run of its
       own. Four more runs send SnpShared 1 cycle after the last store
       without the byte stores and loads (both builds).
     - The SnpResp comes within 12 cycles and the second data beat within 14
       cycles of acceptance. A snoop ordered after the store to D aborts the
       transaction (conflict on D, within 6 cycles) and carries the line from
       before TBEGIN with state I. One ordered before it carries the same
       data with state S or I and no abort.
   * - ``snoop_copy_worst``
     - Two-hart build only. Transactional stores of hart 1 to lines A and B
       and of hart 0 to lines C and D fill the clean-copy queue with D's copy
       last. Every line and the dirty line F have a partial merge-buffer
       entry on one bank, A to C have more on four other banks, and a load
       to that bank of line E enters in every cycle. SnpShared or
       SnpInvalidate to F and then to D, one cycle apart, 0 to 4 cycles after
       the store to D, with credits available.
     - The second data beat of both snoops comes within 14 cycles of
       acceptance. D's answer and the abort of hart 0 follow the order of
       the snoop and the store to D as in ``snoop_queued_copies``, F returns
       its current data, and hart 1 does not abort.
   * - ``snoop_queued_copies_full``
     - As ``snoop_queued_copies``, with the copy queue as full as the store
       port allows. After TBEGIN six transactional stores to dirty lines are
       presented back to back (on rbh_top_smt2 three from each hart, with
       hart 1 one cycle ahead), and the store to D comes last. Byte stores
       leave a partial merge-buffer entry on every bank, loads stream over
       every bank, and two or three SnpShared of other dirty lines are
       accepted in the cycles just before the snoop to D, which is a
       SnpShared or SnpInvalidate 0 to 4 cycles after the store to D. Each
       case is a run of its own (both builds).
     - The SnpResp of D comes within 12 cycles and its second data beat
       within 14 cycles of acceptance. The answer and the abort follow the
       order of the snoop and the store to D as in ``snoop_queued_copies``,
       the data matches the reference model, the other snoops answer S with
       their lines, hart 1 never aborts, and memory matches the model after
       the flush.
   * - ``snoop_after_abort_copy``
     - Lines Y1, Y2, Y3 and X are dirty, each with a byte store on
       doubleword 3, while loads keep that bank busy. Transactional stores
       push their clean copies in that order, X's last. SnpInvalidate to Y1
       aborts the transaction, and SnpShared or SnpInvalidate to X is
       accepted 1 to 6 cycles later, so that from 2 cycles on it finds X
       invalid with its copy still queued. Each case runs once without and
       once with six held line reads of other lines, all refilled into X's
       way, served as the snoop of X is accepted (both builds).
     - The abort names a conflict on Y1. The snoop of X carries the line
       from before TBEGIN with state I, and its second data beat comes
       within 14 cycles of acceptance.
   * - ``snoop_copy_way_reuse``
     - As ``snoop_after_abort_copy``, with SnpInvalidate to X 2, 4 or 6
       cycles after the one to Y1. Seven more lines fill X's set, and a
       plain store is presented 18 to 34 cycles after the first byte store,
       either to a new line of that set, which can only take X's way, or to
       one of the seven lines. Each case is a run of its own (both builds,
       each hart in turn).
     - The snoop of X answers I with the line from before TBEGIN. A load of
       the new line and memory after the flush match the reference model.
   * - ``snoop_commit_queued_copy``
     - One-hart build. Lines A, B, C and X are dirty, each with a byte store
       on doubleword 3 while loads keep that bank busy. Transactional stores
       to doubleword 3 of A, B, C and X push four copies, X's last, so that
       X's held entry shares the doubleword of its older plain entry. The
       transaction commits, and SnpShared or SnpInvalidate to X is sent 0 to
       4 cycles after the commit event, each in a run of its own.
     - No abort. The snoop carries the committed line with state S or I, and
       its second data beat comes within 14 cycles of acceptance.
   * - ``snoop_commit_copy_burst``
     - As ``snoop_commit_queued_copy``, with SnpShared or SnpInvalidate to
       all four lines accepted in four consecutive cycles, 0 to 4 cycles
       after the commit event. The four lines sit in one way with their
       entries on one doubleword, so they share one data macro, and the four
       slots share DAT-out (both builds).
     - No abort. Each snoop carries its committed line with state S or I,
       and each second data beat comes within 14 cycles of acceptance.
   * - ``snoop_drain_refill_way``
     - Lines A, B, C and X are dirty and alone in their sets, so they sit in
       way 0, and a byte store each leaves four partial merge-buffer entries
       on doubleword 3 while loads keep that bank busy. A transactional store
       pushes X's clean copy, and SnpShared or SnpInvalidate to X is accepted
       one cycle later. Six held line reads of lines alone in their sets, so
       refilled into way 0, are served 0 to 5 cycles after the snoop is sent,
       each in a run of its own (both builds).
     - The answer and the abort follow the order of the snoop and the store
       to X as in ``snoop_queued_copies``, the data is the line from before
       TBEGIN, the second data beat comes within 14 cycles of acceptance,
       and memory matches the reference model after the flush.
   * - ``snoop_bound_commit_burst``
     - Two to four dirty lines alone in their sets (way 0) each get a byte
       store on doubleword 3 while loads keep that bank busy. Transactional
       stores to doubleword 3 push their clean copies, X's last, and the
       transaction commits. SnpShared or SnpInvalidate to every line is
       accepted back to back from 0 to 2 cycles after the commit event, in
       every order of the lines, each case in a run of its own (both
       builds).
       From seed 2 on, a random gap of 0 or 1 cycle is left between the
       snoops.
     - No abort. Every snoop carries the committed line with state S or I,
       its SnpResp comes within 12 cycles and its second data beat within 14
       cycles of acceptance, and memory matches the reference model after
       the flush.
   * - ``snoop_bound_four_ways``
     - As ``snoop_bound_commit_burst`` with four committed lines in one set,
       so each sits in its own way and their entries share bank 3. The
       partial entries are created in line order, ahead of every held
       entry, and the lines are snooped in every order, 0 or 1 cycles after
       the commit event (both builds).
     - As ``snoop_bound_commit_burst``.
   * - ``snoop_bound_mixed_slots``
     - As ``snoop_bound_commit_burst`` with one or two committed lines, and
       the other slots taken by dirty lines whose own byte stores leave
       partial entries on bank 3. X's snoop is placed first to last among
       the four, 0 to 2 cycles after the commit event (both builds).
     - As ``snoop_bound_commit_burst``.
   * - ``snoop_bound_class_change``
     - As ``snoop_bound_commit_burst`` with one or four lines, except that a
       first transaction pushes the copy of X alone and commits. A plain byte
       store to doubleword 3 of X follows, and a second transaction pushes
       the copies of the other lines and a second copy of X, X's last, and
       commits. X is snooped first or last, 0 to 3 cycles after the second
       commit event (both builds). On rbh_top_smt2 the loads come from hart
       1, so they go on through the port holds of hart 0.
     - As ``snoop_bound_commit_burst``, with the data of both transactions.
   * - ``snoop_bound_refill_traffic``
     - Four committed lines, with and without the second copy of X, are
       snooped back to back with X last. Six held line reads of lines alone
       in their sets, so refilled into way 0, are served 0 to 5 cycles after
       the first snoop, and a plain store to another line with random byte
       enables is presented in every cycle (both builds).
     - As ``snoop_bound_commit_burst``.
   * - ``snoop_rank``
     - Three or four dirty lines of one set, so in three or four ways, each
       get a plain byte store on doubleword 3 (a partial entry) and a
       transactional store to its upper bytes (a held entry behind the
       pushed clean copy), while loads keep bank 3 busy. The partial stores
       come in the reverse of the snoop order or in snoop order. The
       transactional stores follow all of them in either order, or each
       follows its own line's partial store. The transaction commits right
       after its last store, and SnpShared or SnpInvalidate to every line is
       accepted back to back in line order 0 to 2 cycles after the commit
       event. Runs are repeated with six held reads of lines refilled into
       way 0, the way of the first copy, served 0 to 5 cycles after the
       first transactional store (both builds, hart 0).
     - As ``snoop_bound_commit_burst``. The test prints each snoop's second
       beat and the cycle of each line's WriteBackKeep, and the worst second
       beat as a ``MEASURE`` line.
   * - ``snoop_rank_hart1``
     - As ``snoop_rank`` with every store and the transaction on hart 1 and
       the loads on hart 0 (rbh_top_smt2).
     - As ``snoop_rank``.
   * - ``snoop_rank_both_harts``
     - As ``snoop_rank`` at 0 or 1 cycle after the commit event, with the
       partial stores of one hart under the transaction of the other, each
       way round, and with the lines shared out between two transactions
       that both commit, each line's partial store coming from the other
       hart (rbh_top_smt2).
     - As ``snoop_rank``, with no abort of either hart.
   * - ``snoop_bound_random``
     - Six named profiles with fixed seeds (``one_set_one_bank``,
       ``one_set_mixed_banks``, ``two_sets_one_bank``,
       ``copies_beside_dirty``, ``three_sets_spaced`` and
       ``six_lines_one_set``) of 16 runs each. A run takes four to six dirty
       lines in one to three sets, gives committed lines a partial and a
       held entry or a held entry alone and the other lines a partial entry,
       in a random step order, and snoops every line in a random order and
       operation, 0 to 2 cycles apart, from 0 to 3 cycles after the last
       commit event. On rbh_top_smt2 every store and transaction comes from
       a random hart. A third of the runs add the held refills of
       ``snoop_rank``.
     - As ``snoop_rank``, with the worst second beat of each profile.
   * - ``read_wb_order``
     - A plain store or a load misses on an absent line, and a transactional
       store joins the miss. The home grants no RSP-out credit until 0, 3, 12
       or 40 cycles after the refill, which grants E, or S with the load
       (both builds).
     - The home's ordering check passes, so no WriteBack or Evict of the
       line reaches the home while its read waits for its CompAck. No Upgrade
       goes out before that CompAck, the transaction commits, and memory
       matches the reference model.
   * - ``yield_wake_store``
     - A plain store misses on line L, and two transactional stores to other
       doublewords of L park on its ReadUnique. The home grants no REQ credit
       while seven misses on full sets fill the write-back buffer with unsent
       evictions from the top entry down. After the refill the first
       transactional store pushes the clean copy of L into entry 0, and the
       second waits in the store wake-up register for a write-back entry
       while the clean copy is presented and held. The REQ credits then
       return (both builds).
     - The store waits behind the held clean copy for at least one cycle,
       the read of L sends its CompAck, and every store completes within
       3,000 cycles. No WriteBack or Evict of L reaches the home while its
       read is open, the transaction commits, and memory matches the
       reference model.
   * - ``wbuf_same_line_order``
     - A miss on a line whose WriteBack the home holds back.
     - The read is sent only after WriteBackAck and returns the written-back
       data.
   * - ``snoop_state_matrix``
     - SnpShared to an M line and to an E line, SnpInvalidate to the
       resulting S line, then SnpShared to a dirty victim whose WriteBack
       the home holds back. There is no transaction and no signature hit.
     - M answers S and its data reaches memory. E answers S and S answers I,
       both without data, and the invalidated line misses again. The
       write-back buffer answers I with the line's data. When ten more owned
       lines of the set do not evict the victim, the test notes it and skips
       the write-back buffer case without failing.
   * - ``cover_snoop_states``
     - SnpShared and SnpInvalidate to an absent, a shared, an exclusive and a
       modified line, outside transactions.
     - Answer state and data as the snoop answer table gives, and the lines
       read back.
   * - ``snoop_signature_shared``
     - A transaction reads X granted E, X is evicted silently, another cache
       reads X (SnpShared) and then writes it (SnpInvalidate).
     - The SnpShared is answered S without data, and the SnpInvalidate
       aborts the transaction.
   * - ``snoop_absent_wbuf_data``
     - A dirty read-set line is evicted and its WriteBackKeep is held at the
       home while SnpShared and SnpInvalidate arrive.
     - The snoops carry the wbuf data. SnpShared is answered S while the
       signature hits and I after commit.
   * - ``snoop_clean_copy_race``
     - The first transactional store to a line dirty before TBEGIN, with a
       snoop of each kind before, during and after the clean-copy line read
       and while the WriteBackKeep is held at the home.
     - The snoop aborts the transaction and carries the pre-transaction data.
   * - ``snoop_after_commit_stale_copy``
     - As above, the transaction commits, then a snoop arrives while the
       WriteBackKeep is still held.
     - The snoop carries the committed data from the array, not the clean
       copy.
   * - ``snoop_store_same_cycle``
     - A snoop and a store to one line accepted in the same cycle, for
       shared, unique and write-set lines.
     - The snoop is ordered first. The store misses or upgrades afterwards.
   * - ``snoop_load_same_cycle``
     - A SnpInvalidate and a transactional load to one valid line accepted in
       the same cycle.
     - The snoop sees the load's R bit and aborts the transaction.
   * - ``snoop_commit_cycle``
     - Conflicting snoops accepted at every offset from 6 cycles before to 2
       cycles after the expected commit point.
     - Accepted at ``E`` - 4 or earlier: abort. Accepted at ``E`` - 3 or
       later: committed data and no abort.
   * - ``snoop_abort_cycle``
     - Snoops to write-set and read-set lines at every offset around an
       explicit abort.
     - Accepted at ``E`` - 3 or later: answered as absent or with the clean
       copy, no second abort.
   * - ``snoop_event_cycle_sets``
     - SnpShared and SnpInvalidate to a line of the read set and of the
       write set, accepted at every offset from ``E`` - 6 to ``E`` + 1 of a
       commit and of an explicit abort.
     - A conflicting snoop at ``E`` - 4 or earlier aborts the transaction
       (cause conflict when its request arrives no later than TABORT).
       Otherwise exactly one event in its placed cycle. Answers as the snoop
       table gives for the state the snoop sees, with committed data from a
       committed write set.
   * - ``smb_stale_way``
     - Stores to a line queue in the store merge buffer behind loads, once
       all transactional and once plain stores followed by transactional
       ones. A SnpInvalidate takes the line and aborts the transaction, and a
       miss refills the freed way with another line.
     - No byte of the old line's stores reaches the new line, in load values
       or in memory.
   * - ``sixteen_misses_back_to_back``
     - Sixteen load misses to sixteen sets on consecutive cycles, with 15 REQ
       credits held by the cache (both builds).
     - The sixteen ReadShared requests leave on consecutive cycles.
   * - ``miss_burst_20``, ``miss_burst_32``, ``miss_burst_mixed``
     - 20 or 32 load misses, or 24 misses with a store every third one, to
       different absent sets, presented on consecutive cycles with a home
       latency of 60 cycles, after the same run with 16 misses alone (both
       builds, each hart in turn).
     - One read per line. The first 16 reads leave on consecutive cycles,
       or in the mixed run no further apart than with 16 misses alone, and
       the sixteenth leaves no later after the first acceptance than with
       16 misses alone. Every load value as the reference model predicts.
   * - ``hit_under_bounce``
     - 23 sets with every way dirty and a present clean line. The home holds
       every write-back acknowledgment, eight misses leave seven
       WriteBackRelease messages open and one eviction waiting, and 15 more
       misses fill the MSHRs and bounce in the eviction stage. Six loads of
       the present line follow, on each hart in turn (both builds). Then
       each hart in turn builds the state alone: its stores make the 23
       sets dirty, its load brings in a clean line, and with the
       acknowledgments held for 3,000 cycles seven misses are answered,
       sixteen misses to the other sets are presented on consecutive
       cycles, and 60 cycles after the last is accepted the hart loads the
       clean line.
     - Every load of the present line, each the only load presented and so
       entering in its acceptance cycle, responds within 6 cycles of entry,
       as the interface specification bounds a hit that loses its tag lookup
       only to bouncing allocations. None of the bouncing misses responds before the
       acknowledgments are released, in the second part none has sent its
       read when the clean line is loaded, and every load value and memory
       match the reference model.
   * - ``bounce_hit_kinds``
     - The state of ``hit_under_bounce``, with 16 misses waiting, made by
       each hart in turn. Every hart then loads a clean line plainly, begins
       a transaction, loads a dirty line transactionally and presents a
       transactional store to it. The acknowledgments are released and
       every transaction commits (both builds).
     - Every plain and transactional load hit responds within 30 cycles of
       acceptance. No store is accepted while seven write-backs are open.
       The commit points come within 3 cycles of TCOMMIT, and every load
       value and memory match the reference model.
   * - ``bounce_hit_nearly_full``
     - As ``bounce_hit_kinds`` with 15 misses waiting, so one MSHR is free.
       Every hart sends a load miss to an empty set and then loads a clean
       line. The read delay of a miss to an empty set with the write-back
       buffer empty is taken first, on each hart (both builds).
     - The read of the miss to the empty set leaves no later after
       acceptance than with the buffer empty (interface specification,
       section Write-back buffer). Every load hit responds within 30 cycles,
       and load values and memory match the reference model.
   * - ``bounce_snoops``
     - With 16 misses waiting, eight snoops arrive: SnpShared to a dirty
       line, SnpInvalidate and SnpShared to two lines whose
       WriteBackRelease is held, SnpShared to the line of a waiting miss,
       SnpInvalidate to dirty lines of a waiting set and of the set whose
       eviction waits, SnpShared to another line of that set and
       SnpInvalidate to a clean line. Every hart loads a clean line
       meanwhile (both builds, misses from each hart in turn).
     - Answers as the snoop answer table gives, with the data of the array
       or of the held write-back. Every SnpResp within 12 cycles of
       acceptance and every second data beat within 14. Load hits within 30
       cycles, and memory matches the reference model.
   * - ``bounce_drain_order``
     - With 16 misses waiting, every hart presents two load misses to empty
       sets, two plain stores to one doubleword of an absent line and a
       store miss to another absent line, and the other hart a load miss to
       the set whose eviction waits. The acknowledgments are released by
       rising ID (both builds, misses from each hart in turn).
     - No store is accepted before the release. The waiting miss reads
       after the release, and the later miss to its set reads after that
       set's first eviction. Every line is read once, each full set writes
       back one victim (two for the set with two misses) with its data, and
       every access answers with the values of the reference model.
   * - ``bounce_back_to_back``
     - Seven WriteBackRelease messages held, and in a second run one more
       miss waiting for an entry. Then 16, or 15 beside the waiting miss,
       load misses to empty sets on consecutive cycles with 15 REQ credits
       and a home latency of 60 cycles, from each hart and from the harts in
       turn. Each burst first runs with the write-back buffer empty (both
       builds).
     - The reads leave on consecutive cycles, and the last leaves no later
       after the first acceptance than with the buffer empty. Load values
       and memory match the reference model.
   * - ``full_mshr_hits``
     - The home holds the reads of 16 load misses to empty sets, made by
       each hart in turn, and a store miss of the same hart waits for an
       MSHR. Every hart then makes plain load and store hits, begins a
       transaction, makes transactional load and store hits and commits,
       one access at a time (both builds).
     - Every load and store hit responds 3 cycles after acceptance, the
       commit point comes within 3 cycles of TCOMMIT, no miss responds
       before its read is served, and load values and memory match the
       reference model.
   * - ``snoop_refill_race``
     - A snoop to a line with a read outstanding, before the refill data.
     - Answered as absent, the read completes.
   * - ``proto_err_dat_in``
     - DAT-in beats to write-back buffer IDs 16, 18, 20 and 22, one at a
       time. Beats for a free MSHR, for an ID above 23, for an Upgrade
       without a lost copy and a third beat are not sent.
     - ERR reads bit 0 only after each beat, ``m_irq`` follows IRQ_EN, and
       writing the bit clears it and ``m_irq``. Six misses after each beat
       complete, so the credit came back.
   * - ``proto_err_rsp_in``
     - WriteBackAck to free MSHR IDs 0 and 6, UpgradeGrant to write-back
       buffer IDs 18 and 20, then a WriteBackAck and an EvictAck to an MSHR
       whose ReadShared is outstanding.
     - ERR reads bit 1 only after each message, ``m_irq`` and the clear as
       above, misses keep completing, and the held read completes.
   * - ``proto_err_snoop_compack``
     - A snoop between refill data and CompAck.
     - ERR bit 2, no SnpResp, credit returned.
   * - ``proto_err_dat_late_beat``
     - A third DAT-in beat (beat 0 or beat 1, random data) right behind both
       refill beats of a ReadShared and of a ReadUnique with parked loads and
       stores, while CompAck is held back by withholding RSP-out credits.
     - No CompAck before the extra beat. ERR reads bit 0, ``m_irq`` within 4
       cycles of the beat, credits all back, one CompAck and no second read.
       Every doubleword of the line holds the refill with the parked stores,
       never the extra beat.
   * - ``upgrade_grant_then_data``
     - A plain store to a shared line sends an Upgrade. The home sends
       UpgradeGrant and, one cycle later, a DAT-in beat 0 of junk for the
       same ID.
     - ERR reads bit 0 only, the DAT-in credit comes back, and every
       doubleword of the line and of memory after the flush matches the
       model.
   * - ``upgrade_grant_twice``
     - As ``upgrade_grant_then_data`` with a second UpgradeGrant for the same
       ID one cycle after the first, in place of the beat.
     - ERR reads bit 1 only, the RSP-in credit comes back, and every
       doubleword of the line and of memory after the flush matches the
       model.
   * - ``upgrade_grant_with_data``
     - As ``upgrade_grant_then_data`` with the junk beat 0 sent in the same
       cycle as the UpgradeGrant.
     - The store completes on the grant. ERR reads bit 0 only, both credits
       come back, and every doubleword of the line and of memory after the
       flush matches the model.
   * - ``wb_ack_before_data``
     - A committed transactional store to a dirty line pushes a clean copy
       while DAT-out credits are withheld. The home sends WriteBackAck after
       the WriteBack request and before its data, then releases the credits
       and acknowledges the complete WriteBack as usual.
     - ERR reads bit 1 after the early WriteBackAck and its RSP-in credit
       comes back. Both beats then leave, ERR stays clear after the home's
       own WriteBackAck, and every doubleword of the line matches the model.
   * - ``miss_refill_interleave``
     - Two and four held misses, loads on alternate lines and stores on the
       others, whose refill beats are sent back to back in interleaved
       orders: A0 B0 A1 B1, B0 A0 A1 B1, A0 B0 B1 A1, B0 A0 B1 A1, A0 B0 A1
       C0 B1 D0 C1 D1, D0 C0 B0 A0 D1 C1 B1 A1 and all first beats before
       all second beats.
     - Every parked request completes with the model's data, one CompAck and
       one read per line, credits all back, ERR clear, and every doubleword
       of every line and of memory after the flush matches the model.
   * - ``store_hold_full_slots``
     - Held misses to 2, 4, 6, 16 and 18 lines. One store to every line per
       round, with a load of the same doubleword in rounds 2 and 3, fills the
       five slots of each MSHR, and one to three more rounds of stores find no
       free slot (and no free MSHR past 16 lines). Every store and load to a
       missing line is followed by a store and a load hit of the same hart.
       The refills are released 48 cycles apart in a shuffled order. In the
       two-hart build the harts share the lines on separate doublewords. In
       one run per hart, the hart is transactional and owns one line alone
       with six stores, five in the slots and one held, and no store hits,
       because each transactional store reserves a write-back-buffer entry
       until it is performed. It sends TCOMMIT as soon as its last store is
       accepted and its loads have responded, with the miss outstanding.
     - Every load returns the model's data, one read per line and no
       Upgrade, the transaction commits after its last miss with the port
       held until then, both harts read every doubleword back, and memory
       after the flush matches the model. The store port must refuse a store
       at least once, so that stores are held.
   * - ``credit_grants``
     - Counts the cache's credit pulses after reset and while messages come
       and go, and starves the RSP-out, DAT-out and REQ credits in turn with
       two credits granted by the home.
     - 4 SNP, 4 RSP-in and 4 DAT-in credits outstanding at most, re-granted
       as specified. Nothing is sent without a credit.

Transactions
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Checks
   * - ``tx_commit_basic``
     - A transaction that reads one line and writes another, both hits, and
       commits. Then a transaction whose write-set line an agent reads
       (SnpShared), and one whose read-set line an agent writes
       (SnpInvalidate).
     - The commit, and an agent load that sees the committed store. Each
       snoop aborts its transaction with cause conflict and the line, and
       the agent's load does not see the uncommitted store.
   * - ``tx_command_matrix``
     - Every command in idle, active at depth 1, 2 and 15, during the
       commit, and aborted.
     - The outcome of the command table, ready as the port hold specifies.
   * - ``tx_nesting_depth``
     - Nests to depth 15, commits inward, and repeats with a sixteenth
       TBEGIN.
     - Commit only at the outermost TCOMMIT. Abort with cause nesting
       overflow and address 0.
   * - ``tx_tm_disabled``
     - TBEGIN with TM_EN clear, and TM_EN cleared during a transaction.
     - Abort with cause explicit, code 0. The live transaction is unaffected.
   * - ``tx_abort_explicit``
     - TABORT with random codes at several depths.
     - Cause explicit, code, address 0, event within 6 cycles.
   * - ``tx_abort_interrupt``
     - ``irq`` raised in idle, while active after a transactional store, and
       in the aborted state, then a new transaction. The TBEGIN cycle is not
       tested, and ``irq_commit_cycle`` tests the commit point.
     - No abort in idle. Abort with cause interrupt within 6 cycles while
       active, no second abort in the aborted state, and the next
       transaction commits.
   * - ``tx_abort_priority``
     - Pairs of abort sources in the same arrival cycle: snoop conflict with
       TABORT, interrupt with TABORT, interrupt with nesting overflow.
     - Lowest cause encoding reported.
   * - ``tx_aborted_state_drop``
     - Commands and transactional accesses presented in every cycle from the
       abort event to TACK, then TACK.
     - All accepted and dropped, no response, plain accesses still served,
       the next TBEGIN starts at depth 1.
   * - ``tx_abort_discards_outstanding``
     - An abort while transactional loads and stores are in the pipes, the
       replay queue, the held-store buffer, the merge buffer and parked in MSHRs, and
       plain accesses are outstanding.
     - No transactional response from the abort point on, every plain access
       answered, write set invalid, clean copies restored.
   * - ``tx_refill_after_abort``
     - Aborts a transaction whose misses wait for their refills.
     - The refills complete, CompAck is sent, the lines are installed without
       R or W bits, no response reaches the core.
   * - ``tx_port_hold_commit``
     - Plain loads and stores presented in every cycle after an outermost
       TCOMMIT.
     - Ready low until the commit event, then the accesses proceed.
   * - ``tx_port_hold_abort``
     - As above, with a conflicting snoop that aborts the transaction after
       the TCOMMIT, and a TCOMMIT in the aborted state.
     - No plain store after the TCOMMIT becomes visible. Ready stays low until
       TACK.
   * - ``tx_capacity_abort``
     - Fills every way of a set with write-set lines while a secondary miss
       waits on that set, then misses on the set.
     - Capacity abort with the missing line as address. The waiting plain miss
       completes after the abort.
   * - ``tx_clean_copy_push``
     - First transactional store to lines that were dirty before TBEGIN, then
       commit, and again with abort.
     - WriteBackKeep with the pre-transaction data. After abort a load
       returns the pre-transaction data.
   * - ``tx_smb_plain_then_tx``
     - A plain store and then a transactional store to one doubleword of a
       dirty line, both still in the store merge buffer when the clean-copy
       read is scheduled, with later stores behind them.
     - The clean copy holds the plain store but not the transactional one.
       After abort the plain store survives. No hang.
   * - ``tx_wbuf_reservation``
     - The home holds back WriteBack acknowledgments until the write-back
       buffer is full, then transactional stores that need clean copies.
     - Transactional stores wait at the port, never inside. The commit bound
       holds once they are accepted.
   * - ``woken_line_own_abort``
     - A transactional store and then plain accesses to one absent line park
       in one MSHR entry. TABORT is accepted 1 to 12 cycles after the last
       refill beat.
     - A plain access answered after the abort ran on a line read again with
       the same ID, every read gets its CompAck, every plain access
       completes, and nothing hangs.
   * - ``woken_store_abort``
     - A transactional store to an absent line parks in an MSHR. Its refill
       is released inside a stream of plain partial stores to one bank, so
       that the woken store may wait for the store pipe, and TABORT is
       presented from 2 cycles before to 24 cycles after the refill, each in
       a run of its own (both builds).
     - The transactional store is never answered after the abort event, the
       plain loads of the line after TACK return the data of the reference
       model, and memory matches it at the end.
   * - ``plain_tx_store_order``
     - Two plain stores to doubleword 2 of an absent line, the second on the
       same bytes or on its other half, and in a third mode a plain store to
       doubleword 5, then TBEGIN and transactional stores to doublewords 3
       and 2, all parked in one MSHR. TABORT 0 to 24 cycles after the refill
       (both builds).
     - The plain loads of the line after TACK return the data of the
       reference model, and memory matches it at the end.
   * - ``evict_point_sweep``
     - A line read by a transaction heads a full set, clean or dirty, and
       eight plain misses to the set evict it while TABORT is accepted 0 to
       24 cycles after the first miss. A new transaction then stores to
       another line, a SnpInvalidate of the evicted line follows, and the
       transaction commits (both builds).
     - No abort of the new transaction, and memory matches the reference
       model at the end.
   * - ``misses_beyond_mshrs``
     - 20 load misses to 20 sets on consecutive cycles with a home latency
       of 60 cycles (both builds).
     - The first 16 ReadShared requests leave on consecutive cycles.
   * - ``tx_commit_with_store``
     - A transactional store accepted in the TCOMMIT cycle to a clean line,
       a dirty line and a write-set line. A plain miss in the same full set
       is accepted 0 to 10 cycles before it, and a SnpShared to another line
       of the set 2 cycles before to 2 cycles after it.
     - Commit point at most 3 cycles after TCOMMIT. The clean copy holds the
       data from before TBEGIN. Committed data in loads and memory.
   * - ``formal_abort_store_in_flight``
     - Transactional stores to an owned clean or dirty line presented in six
       consecutive cycles, and a TABORT, a SnpInvalidate to a read-set line
       or an interrupt 0 to 6 cycles after the first. The case comes from a
       formal counterexample.
     - The transaction aborts, with cause conflict and the snooped line for
       the snoop and cause interrupt for the interrupt. After TACK the line
       reads back and memory matches the model.
   * - ``tx_abort_store_in_pipe``
     - A transactional store to a clean, dirty, write-set or absent line.
       A TABORT, an interrupt or a conflicting snoop to a read-set line
       makes its abort request arrive from 3 cycles before to 4 cycles after
       the store is accepted.
     - No store response from the abort point on. A snoop in the next
       transaction finds no W bit and carries only the data from before the
       store. Loads and memory never show the store's bytes.
   * - ``refill_abort_beats``
     - A transactional load miss (ReadShared), a transactional store to an
       absent line (ReadUnique) and one to a shared line (Upgrade) wait for
       the home. The home sends the two refill beats 4 cycles apart, and
       TABORT is presented from 2 cycles before to 16 cycles after the read
       is released, each in a run of its own. In the two-hart build hart 1
       parks a plain load of another doubleword of the line in the same
       MSHR (both builds).
     - An explicit abort with the TABORT's code within 6 cycles. In the
       two-hart build a conflict on the line is also accepted, because hart
       1's load aborts hart 0 when it is performed after hart 0's store.
       The transactional access is never answered in or after the abort
       point, and hart 1's load returns the model's data. Every read of the
       line gets its CompAck. A SnpInvalidate in the next transaction is
       answered I without data and aborts nothing, and loads and memory
       match the reference model. At least one run of each refill puts the
       abort point between the two beats.
   * - ``plain_store_before_tbegin``
     - Line X is absent and the home answers its read 40 cycles after the
       request. Plain stores to doubleword 2 of X with byte enables ff and
       0f are presented in consecutive cycles, TBEGIN in the next cycle,
       then transactional stores to doubleword 3 (ff) and doubleword 2 (94)
       two and three cycles later. After every response the transaction is
       aborted by TABORT, the home sends SnpShared X, and plain loads read
       every doubleword of X (both builds, each hart).
     - The plain stores are accepted no later than TBEGIN. The clean copy
       (WriteBackKeep of X) holds both plain stores. The SnpShared is
       answered I, with that line if it carries data, memory then holds it,
       and the loads and the final flush match the reference model, so no
       transactional byte survives the abort.
   * - ``plain_store_before_tbegin_other_dw``
     - As ``plain_store_before_tbegin`` with other scripts: the waiting
       plain store and the transactional stores on different doublewords,
       a third plain store to another doubleword, three plain stores to
       one doubleword, and TBEGIN in the cycle of the last plain store.
     - As ``plain_store_before_tbegin``.
   * - ``plain_store_before_tbegin_held``
     - As ``plain_store_before_tbegin`` with four plain stores, so that the
       first transactional store takes the last parked-request slot of X's
       MSHR and the second is held. In a second run 16 load misses to other
       sets keep every MSHR busy while the script is presented, so every
       store of X is held until the home releases the reads.
     - As ``plain_store_before_tbegin``.
   * - ``plain_store_before_tbegin_slot_full``
     - As ``plain_store_before_tbegin`` with six plain stores, so that the
       MSHR of X has no free slot and the last plain store and the
       transactional stores are held.
     - As ``plain_store_before_tbegin``.
   * - ``plain_store_before_tbegin_refill``
     - As ``plain_store_before_tbegin`` with a home latency of 20. The
       second plain store, TBEGIN and the transactional stores follow the
       first plain store by 0 to 32 cycles, each in a run of its own, so
       that they meet the read, the refill beats and the wake-ups.
     - As ``plain_store_before_tbegin``.
   * - ``plain_store_before_tbegin_hit``
     - As ``plain_store_before_tbegin_refill`` with 40 to 56 cycles, so
       that the first plain store has brought X in.
     - As ``plain_store_before_tbegin``.
   * - ``plain_store_before_tbegin_busy_pipe``
     - As ``plain_store_before_tbegin``, with 48 partial plain stores to
       bank 0 of 16 present lines presented from 20 to 44 cycles after the
       script starts, in steps of 4, so that the woken stores of X meet a
       busy store pipe.
     - As ``plain_store_before_tbegin``.
   * - ``smt2_plain_store_before_tbegin_skid``
     - Two-hart build. As ``plain_store_before_tbegin`` for one hart, with
       a store of the other hart to another line presented together with
       the second plain store, so that one of the two waits in the skid
       register. TBEGIN comes with that store or one cycle later.
     - As ``plain_store_before_tbegin``.
   * - ``plain_store_tbegin_abort_sweep``
     - Line X is absent. Plain stores to doubleword 2 of X (ff, then 0f) in
       consecutive cycles, TBEGIN in the next cycle and transactional stores
       to doublewords 3 (ff) and 2 (94) in the two cycles after it. TABORT
       follows TBEGIN by 1 cycle to 24 cycles past the home latency, each
       in a run of its own, with home latencies of 0 to 60 cycles (19
       values). Then the home sends SnpShared X, and both harts read every
       doubleword of X with plain loads (both builds, each hart).
     - The plain stores are accepted no later than TBEGIN. When a
       transactional store has responded, a WriteBackKeep of X was sent.
       Every WriteBackKeep of X holds both plain stores and no
       transactional byte. The snoop data and memory then hold the plain
       stores and no transactional byte, and the loads and the final flush
       match the reference model.
   * - ``plain_store_tbegin_commit_sweep``
     - As ``plain_store_tbegin_abort_sweep`` with TCOMMIT in place of
       TABORT, presented 1 cycle to 20 cycles past the home latency after
       the last transactional store is accepted.
     - As ``plain_store_tbegin_abort_sweep``, and the transaction commits,
       so memory and the loads hold the transactional bytes over the plain
       ones.
   * - ``plain_store_tbegin_upgrade``
     - As ``plain_store_tbegin_abort_sweep`` and
       ``plain_store_tbegin_commit_sweep`` with X read shared first, so
       that the plain stores wait for their Upgrade. TABORT or TCOMMIT
       follows in steps of 3 cycles.
     - As ``plain_store_tbegin_abort_sweep``.
   * - ``plain_store_tbegin_same_cycle``
     - One plain store to doubleword 2 of X (ff or 0f) is accepted together
       with TBEGIN, and transactional stores to doublewords 2 and 3 follow.
       X is absent, shared or dirty, the home latency is 0 to 60 cycles,
       and TABORT or TCOMMIT comes 1, 5 or 9 cycles later.
     - As ``plain_store_tbegin_abort_sweep``, with the plain store ordered
       before TBEGIN.
   * - ``plain_store_tbegin_held_other_dw``
     - Six plain stores to X fill the parked-request slots of its MSHR, so
       that the last one is held, and TBEGIN and transactional stores to
       doublewords 6 and 7 follow. In a second run 16 plain load misses to
       other sets keep every MSHR busy, so that both plain stores to
       doubleword 2 are held, and the transactional stores go to
       doublewords 3 and 6. The home latency is 30 cycles, and TABORT or
       TCOMMIT comes 1 to 40 cycles later in steps of 3.
     - As ``plain_store_tbegin_abort_sweep``.
   * - ``plain_store_tbegin_behind_load``
     - A plain load of doubleword 2 of absent line X, then a plain store to
       its low four bytes, TBEGIN and transactional stores to doublewords 3
       and 2. The store waits behind the load in the MSHR, or, with every
       MSHR busy, behind the load that replays for want of an MSHR. Home
       latencies of 0 to 60 cycles, TABORT or TCOMMIT in steps of 5.
     - As ``plain_store_tbegin_abort_sweep``.
   * - ``plain_store_tbegin_merge``
     - X is dirty. Byte stores to doublewords 2 and 5 that merge in the
       store merge buffer, TBEGIN with or after the last of them, then
       transactional stores to the same doublewords. TABORT or TCOMMIT 1 to
       12 cycles after.
     - As ``plain_store_tbegin_abort_sweep``.
   * - ``plain_store_tbegin_busy_pipe``
     - As ``plain_store_tbegin_abort_sweep`` and
       ``plain_store_tbegin_commit_sweep`` with home latencies of 0, 10,
       20, 40 and 60 cycles, while 48 partial plain stores to doubleword 2
       of 16 present lines are presented from 0 cycles to 16 cycles past
       the home latency after the script starts, in steps of 4. In the
       two-hart build the other hart presents them. TABORT comes 12 cycles
       past the home latency, TCOMMIT 2 cycles after the last
       transactional store.
     - As ``plain_store_tbegin_abort_sweep``.
   * - ``smt2_plain_store_tbegin_both_harts``
     - Two-hart build. As ``plain_store_tbegin_abort_sweep`` and
       ``plain_store_tbegin_commit_sweep`` for one hart, on an absent or
       shared line, while the other hart stores plain to doublewords 5 and
       6 or 5 and 7 of X from 3 cycles before to 6 cycles after TBEGIN, or
       12, 16 or 20 cycles past the home latency, when X is in the write
       set. Home latencies of 3, 20 and 40 cycles, and TABORT or TCOMMIT
       30 cycles past the home latency.
     - As ``plain_store_tbegin_abort_sweep``. The other hart's store may
       abort the transaction with a conflict, and its doublewords may hold
       the old or the new data in the clean copy, because stores of
       different harts are ordered by the cycles in which they are
       performed.
   * - ``smt2_plain_store_tbegin_skid_sweep``
     - Two-hart build. As ``plain_store_tbegin_abort_sweep`` and
       ``plain_store_tbegin_commit_sweep`` for one hart, with TBEGIN after
       or with the last plain store, while the other hart presents a store
       to another line in every cycle from the last plain store to the
       last transactional store, so that one store of each pair waits in
       the skid register. Home latencies of 0, 3, 10, 20, 40 and 60
       cycles, TABORT or TCOMMIT in steps of 3.
     - As ``plain_store_tbegin_abort_sweep``.
   * - ``eviction_across_abort``
     - Line X is loaded clean into an empty set. TBEGIN, a transactional
       load of X, and seven plain misses fill the other ways, so that
       tree PLRU names X as the victim of an eighth miss. A first run checks
       that with TCOMMIT and a plain load of X, which must read X again.
       In each later run TABORT is presented 0 to 19 cycles after the
       eighth miss, then TACK. The home sends SnpShared of X and of line Z,
       an untouched line whose two signature bits are those of X at the
       reset seeds. TBEGIN and a transactional store to another line
       follow, then SnpShared of X and Z and SnpInvalidate of X (both
       builds, each hart).
     - Every snoop is answered I without data, and the second transaction
       does not abort, because the signature is clear from the abort point.
   * - ``eviction_across_abort_dirty``
     - As ``eviction_across_abort`` with X dirty. Seven WriteBackRelease of
       another set wait for acknowledgments that the home holds back, so
       the WriteBackKeep of X waits for a write-back entry across the abort.
       The home releases the acknowledgments after TACK.
     - As ``eviction_across_abort``. The first run sees a WriteBackKeep of X.
   * - ``eviction_across_commit``
     - As ``eviction_across_abort`` and ``eviction_across_abort_dirty`` with
       TCOMMIT in place of TABORT.
     - As ``eviction_across_abort``, with the signature clear from the commit
       point.
   * - ``snoop_fwd_sweep``
     - Line X is present clean. Six plain stores with 1, 2, 4 and 8 byte
       enables are presented in consecutive cycles, spread over three
       doublewords of X in one script and all on one doubleword in the
       other, so that some of them still wait in the store merge buffer.
       The home sends SnpShared or SnpInvalidate of X 0 to 20 cycles after
       the last store, each in a run of its own. A second part follows
       each plain store with the same store to line W of X's set, so that
       both lines wait in the merge buffer. In a third part TBEGIN and two
       transactional stores to a dirty line Y follow the plain stores, and
       TCOMMIT or TABORT is presented 4 cycles before to 4 cycles after the
       snoop (both builds, each hart).
     - The answer is S for SnpShared and I for SnpInvalidate, always with
       data. The data equals X with the stores ordered before the snoop,
       where a store accepted in or after the snoop's cycle is left out, a
       store that responded in or before it is included, and a store in
       between may be either, together with every older store to the same
       bytes. No abort other than the TABORT. Later plain loads of X and
       W and their memory after a final SnpInvalidate match the reference
       model.
   * - ``snoop_fwd_commit_sweep``
     - As ``snoop_fwd_sweep`` with the transactional stores on X itself,
       on the doublewords and bytes of the plain stores and on others, and
       TCOMMIT presented 4 cycles before to 4 cycles after the snoop. The
       home holds the write-back acknowledgments until the transaction has
       ended, so the clean copy of X stays queued. A third script counts
       the snoop's offset from the last plain store instead, so the snoop
       also lands between the plain and the transactional stores, with
       TCOMMIT 2 cycles before to 2 cycles after it but never ahead of the
       last store.
     - A snoop accepted after a transactional store of X has responded,
       and at least 4 cycles before the commit event, aborts the
       transaction with cause conflict and X exactly 4 cycles after its
       acceptance, and is answered I with exactly the clean copy (X with
       every plain store and no transactional byte). A snoop accepted in
       the commit event's cycle minus 3 or later gets X with every store.
       A snoop ordered before every transactional store of X is checked as
       in ``snoop_fwd_sweep`` and causes no abort. Loads and memory at the
       end hold the transactional stores only after a commit.
   * - ``snoop_fwd_abort_sweep``
     - As ``snoop_fwd_commit_sweep`` with TABORT. The one-doubleword script
       places TABORT 2 cycles before to 2 cycles after the snoop and runs
       once with the home acknowledging the clean copy at once and once
       with the snoop counted from the last plain store.
     - As ``snoop_fwd_commit_sweep``. A snoop that sees the transaction
       aborted is answered I with the clean copy when it was pushed (no
       data once the home has acknowledged it), and otherwise as in
       ``snoop_fwd_sweep``. The explicit abort event follows TABORT by
       2 cycles.

Two-hart build
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Checks
   * - ``smt2_round_robin``
     - After reset, one load and one store of each hart in one cycle. Then
       both harts present a load and a store to their own hit lines in every
       cycle, 2,000 of each per hart.
     - All four first requests are accepted in their cycle. In the stream,
       both harts are accepted together in every second cycle and neither in
       between, and ready is low for both harts exactly while a request waits.
       One load and one store enter per cycle, hart 0 first and then
       alternating, with each entry dated by the hit's response 3 cycles
       later. No request waits more than one cycle. Load data and the final memory match the
       model.
   * - ``smt2_load_hits_other_w``
     - Plain and transactional loads of hart 1 to a write-set line of hart 0.
     - Hart 0 aborts with cause conflict and the line. The load does not
       return the aborted store's data.
   * - ``smt2_store_hits_other_set``
     - Stores of hart 1 to read-set and write-set lines of hart 0.
     - Hart 0 aborts. The store is performed after the abort.
   * - ``smt2_same_cycle_load_store``
     - Hart 1's transactional load and hart 0's transactional and plain store
       to one line accepted in the same cycle.
     - Hart 1 aborts.
   * - ``smt2_signature_store_hit``
     - Hart 0's read-set line overflows into its signature, hart 1 refills it
       as E and stores to it.
     - Hart 0 aborts.
   * - ``smt2_store_miss_signature``
     - A store miss of hart 1 to a line in hart 0's signature.
     - Hart 0 aborts.
   * - ``smt2_same_line_stores``
     - Both harts present a store to one line in the same cycle, plain and
       transactional.
     - Both stores are accepted in one cycle and take effect in the order in
       which they enter the store pipe, hart 0's first. Both harts read the
       bytes of the second one. Of two transactional stores, the hart of the
       first one aborts with cause conflict and the line.
   * - ``smt2_same_line_store_states``
     - As ``smt2_same_line_stores`` on an absent, shared, clean and dirty
       line, to one doubleword with overlapping bytes and to two
       doublewords, plain and transactional.
     - As above. Loads of both harts and memory hold the second store's
       bytes over the first one's, or only the winner's after an abort.
   * - ``smt2_woken_line_invalid``
     - Stores of both harts parked in one MSHR, hart 1's woken store aborts
       hart 0 and replays on the invalidated line.
     - CompAck, then a new read for the line with the same ID. Both stores
       complete or are discarded as specified.
   * - ``smt2_load_passes_parked_store``
     - Hart 0's transactional store misses, and hart 1's plain load of the
       same doubleword is accepted one cycle later and parks in the same MSHR.
       The refill is held until both wait, then released, and hart 0 commits
       unless it was aborted.
     - One ReadUnique for the line. The load returns the data from before the
       store. Hart 0 commits when the load was performed no later than the
       store, and aborts with cause conflict and the line when the store was
       performed first. Both harts then read the model's data.
   * - ``smt2_replayed_load_order``
     - Hart 0's plain load of a held M line is made to replay by a refill
       write or a SnpShared line read of another line, presented 3 cycles
       before to 10 cycles after it. Hart 1's plain store to the same
       doubleword is accepted from one cycle before the load to two cycles
       after it.
       Longer replays come from a plain store of hart 0 to a shared line,
       whose Upgrade the home holds for 8, 24 or 40 cycles, and hart 0's load
       of the same doubleword, while hart 1 stores other bytes of it from one
       cycle before to 12 cycles after the load.
     - The load returns the store's bytes exactly when the store was
       performed in an earlier cycle than the load, and the old data when
       both were performed in one cycle. Every relative timing is reached
       with a replayed load, and at least one store accepted with or after
       the load is performed before it. A load behind the held Upgrade is
       answered after its own store, with its own bytes, and at least one
       replays for more than 3 cycles. Both harts and memory then hold the
       store.
   * - ``smt2_same_cycle_stores``
     - Both harts store to overlapping bytes of one doubleword in one cycle,
       for every combination of plain and transactional stores, with hart 0's
       or hart 1's store entering first, on a line held E, held M, absent, or
       with a ReadShared already waiting in its MSHR.
     - Both stores are accepted in the planned cycle. The hart of the first
       store aborts (cause conflict, the line) exactly when that store is
       transactional, after it has responded. Plain hit stores respond 3 and
       4 cycles after acceptance. The clean copy holds the first store's
       bytes when only the second store is transactional. An absent line
       gets one ReadUnique, or two when the first hart aborts. Loads of both
       harts and memory match the reference model.
   * - ``smt2_skid_order``
     - Both harts present a load (or a store) in one cycle, then each one
       its own store (or load) to the same doubleword 0 to 2 cycles later,
       with either hart's request waiting in the skid register.
     - Every load value follows the acceptance order of its own hart.
   * - ``smt2_skid_abort``
     - A transactional store waits in the skid register while the other
       hart streams stores, and a TABORT or a conflicting snoop puts the
       abort request from 6 cycles before to 1 cycle after its acceptance.
     - A store whose abort point comes by its entry cycle gets no response.
       No W bit survives (a snoop in the next transaction does not abort it),
       and memory never holds the store's bytes.
   * - ``smt2_skid_commit``
     - A transactional store of either hart waits in the skid register, with
       TCOMMIT accepted in its acceptance or entry cycle, on a line that was
       clean or dirty at TBEGIN.
     - The commit point comes at most 3 cycles after TCOMMIT. The store
       responds no later than the commit event when it was accepted with
       TCOMMIT, and no later than the commit point otherwise. The other hart
       and a snoop see the committed data.
   * - ``smt2_skid_snoop``
     - A plain or transactional store waits in the skid register, and a
       SnpShared or SnpInvalidate to its line is accepted 0 to 2 cycles after
       the store.
     - A snoop accepted with the store carries the line from before the
       store. A later one carries the line from before or after a plain
       store, and never a transactional store's bytes. When it comes after a
       transactional store, that store's hart aborts.
   * - ``smt2_skid_reset``
     - Both harts present a load and a store in every cycle, and reset comes
       1 to 4 cycles into the stream for 1 or 3 cycles. Both harts present a
       load and a store, and hart 0 a TBEGIN, in the first cycle after reset.
     - Every ready low in reset. No response for a request from before the
       reset, the lines are read again, no waiting store reaches memory, and
       the new requests and transaction complete.
   * - ``smt2_skid_uncacheable``
     - Both harts present an uncacheable load in one cycle, then an
       uncacheable store in one cycle.
     - Error responses 3 cycles after acceptance for hart 0 and 4 for hart 1,
       whose access waits in the skid register.
   * - ``smt2_pair_set_stores``
     - Both harts store to overlapping bytes of one doubleword in one cycle,
       with the line in hart 0's or hart 1's read set, write set or
       signature, either hart's store entering first, and the other hart's
       store plain or transactional.
     - The hart that holds the line aborts with cause conflict and the line,
       4 cycles after the other hart's store enters (5 for a signature). Its
       own store responds before the abort point when it entered first and
       hit, and is discarded otherwise. The other hart never aborts. Loads of
       both harts and memory match the reference model.
   * - ``smt2_pair_both_read``
     - As ``smt2_pair_set_stores`` with the line in both harts' read sets and
       both stores transactional.
     - The second hart aborts 4 cycles after the first store enters, and its
       store is discarded. The first hart commits.
   * - ``smt2_pair_commit_stores``
     - A hart's TCOMMIT and transactional store and the other hart's plain or
       transactional store to one doubleword in one cycle, on a line held E
       or M in the committing hart's read set, write set or neither, with
       either store entering first.
     - When the committing hart's store enters first, the commit event comes
       at most 4 cycles after TCOMMIT and the other store responds no
       earlier, and memory holds it over the committed bytes. When it enters
       second, the hart aborts 4 cycles after TCOMMIT if the line was in its
       sets. Otherwise it commits, and a transactional first store of the
       other hart aborts that hart 5 cycles after TCOMMIT.
   * - ``smt2_pair_commit_window``
     - A load or store of one hart enters 3 cycles before to 2 cycles after
       the other hart's TCOMMIT, with the line in that hart's read or write
       set.
     - Entering 2 or more cycles before TCOMMIT aborts the hart and entering
       after it commits. In between, an abort event comes 4 cycles after the
       entry, and a commit event at most 3 cycles after it. A load of a
       read-set line never aborts. An access ordered after the commit sees
       the committed data.
   * - ``smt2_pair_commit_miss``
     - As ``smt2_pair_commit_stores`` with the committing hart's store entering
       first on an absent line, the other store to the same or another
       doubleword.
     - Either event, with a conflict on the line for an abort. After a
       commit the other store responds no earlier than the commit event.
       Memory follows the order of the event. All its runs end in the
       abort.
   * - ``smt2_pair_commit_miss_commit``
     - Either hart's TCOMMIT with its transactional store to an absent line,
       and the other hart's plain store to the same doubleword accepted 8
       cycles before to 8 cycles after it, with a refill latency of 2 and of
       24 cycles.
     - Either event, and an abort is a conflict on the line in which the
       committing hart's store was performed before the other store, and the
       other store is performed in or after the abort point. After a commit
       the other store was performed before the committing hart's store or in
       or after the commit point. Loads of both harts, a SnpShared (S with the
       line's data) and memory after a flush follow that order. The test
       prints how many runs committed, overall and with the committing
       hart's store entering first. In every run both stores wait for the
       refill, and the hart commits exactly when the other store enters
       first, at either refill latency (34 of 68 runs commit, measured by
       ``make dir-smt2 ONLY=smt2_pair_commit_miss_commit``).
   * - ``smt2_pair_last_slot``
     - A held ReadShared and three parked loads of hart 0, then stores of
       both harts to the line in one cycle, hart 1's plain or transactional.
     - The stores respond in entry order after the refill. A transactional
       second store pushes a clean copy holding the first store's bytes.
   * - ``smt2_snoop_both_harts``
     - A clean and a dirty line in the read sets of both harts, a line of
       both read sets that a miss of hart 0 evicts silently, and a line in
       hart 1's read set alone. The clean and the evicted line get a
       SnpShared and then a SnpInvalidate, the others a SnpInvalidate.
     - SnpShared aborts nothing and is answered S without data.
       SnpInvalidate aborts both harts within 6 cycles, with cause conflict
       and the line, and is answered I, with the array's data for the dirty
       line and without data otherwise. The line of hart 1's set aborts
       hart 1 alone, and hart 0 commits. Memory matches the model after the
       flush.
   * - ``smt2_capacity_both_harts``
     - The eight ways of a set hold write-set lines, four or one of them of
       hart 0 and the others of hart 1, and hart 0 misses on the set in its
       transaction while hart 1's plain load of the missing line waits.
       Then hart 0 owns all eight ways and hart 1 misses on the set, plain
       or in a transaction of its own, while hart 0's plain load of the line
       waits.
     - Every hart that owns a way of the set aborts with cause capacity and
       the missing line, and a hart that owns none does not abort. The
       transactional miss of an aborted hart is discarded, every other miss
       completes with the model's data, and hart 1's transaction commits.
       Memory matches the model after the flush.
   * - ``smt2_hart_registers``
     - Hart 0 holds a live transaction while hart 1 aborts by TABORT, by a
       SnpInvalidate to a line with high address bits, by an uncacheable
       store, by its ``irq``, by a sixteenth TBEGIN and by a TBEGIN with its
       TM_EN bit clear. Hart 0 then commits, hart 0's TBEGIN with its own
       TM_EN bit clear meets a live transaction of hart 1, and ``irq`` of
       both harts rises in one cycle.
     - Each event reaches its own hart only. Its cause, code and line are in
       that hart's ABORT_CAUSE, ABORT_ADDR_LO and ABORT_ADDR_HI, the
       counters of both harts match their events, and the other hart's
       registers keep their values. STATUS reads 0x03 with both harts
       active, 0x21 with hart 1 aborted and 0x01 after its TACK. Hart 1
       commits beside hart 0's explicit abort, and both harts abort with
       cause interrupt in the last step.
   * - ``smt2_seed_per_hart``
     - Hart 0 overflows one read-set line into its signature under the
       reset seeds, SEED0 and SEED1 are written, and hart 1 then overflows a
       line under the new seeds. SnpShared goes to both lines and to alias
       lines that are members under one seed pair and not under the other,
       then SnpInvalidate to each hart's own alias.
     - Every SnpShared is answered S exactly when the hash formula, with the
       seeds in force at each hart's TBEGIN, makes the line a member, and
       none aborts a hart. Each SnpInvalidate aborts the harts whose
       signatures hold the line, with cause conflict within 6 cycles.
   * - ``smt2_snoop_commit_pair``
     - One hart commits a transaction with one write-set line while the
       other hart holds a live transaction with a read-set and a write-set
       line of its own. A SnpShared or SnpInvalidate to the committing
       hart's line or to the other hart's read-set line is accepted at every
       offset from ``E`` - 6 to ``E`` + 2 of the commit event, as placed by a
       run without the snoop. Each hart takes the committing role.
     - A snoop to the committing hart's line aborts it with cause conflict
       exactly when it is accepted by ``E`` - 4. Otherwise the commit comes
       in its placed cycle and the answer carries the committed data. A
       snoop to the other hart's line never moves the commit. It is answered
       S without data for SnpShared, and a SnpInvalidate aborts the other
       hart alone, which otherwise commits. Memory matches the model after
       the flush.

Held stores and commit points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The held-store tests check data and order against the reference model and
the commit point against the commit bound. Where the testbench needs TCOMMIT
a fixed number of cycles after a store, it presents TCOMMIT relative to the
cycle in which that store was accepted, because the store port may close
before it.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Checks
   * - ``hold_commit_allocation``
     - Twelve transactional store hits, one per cycle, with TCOMMIT 1 or 2
       cycles after the last one, while a plain load miss to another set is
       accepted from 8 cycles before the stream to its last store, so that
       its allocation meets every store of the stream.
     - Commit point at most 3 cycles after TCOMMIT in every run. At least
       one run of each gap shows the allocation in the stream (a store
       accepted later than planned or answered later than 3 cycles).
       Memory and loads match the reference model.
   * - ``hold_retry_wake_storm``
     - The stream hart parks 25 stores in five held misses and then streams
       275 store misses, five stores a line. Hart 0's store is held behind
       its load that finds no MSHR slot, or for a slot of its line's MSHR,
       and may retry 12 or 24 cycles into the stream. rbh_top_st runs the
       plain stores only, because a single hart cannot stream behind its own
       TCOMMIT.
     - The held store answers within 32 cycles of the cycle from which it
       may retry (the response of its load, or the CompAck of its line's
       MSHR). A transactional store held behind its load lets the commit
       point come at most 3 cycles after TCOMMIT. The stream still runs 64
       cycles after that cycle. A hang ends at the wait limit.
   * - ``smt2_hold_commit_other_store``
     - Hart B streams ten plain store hits ending with a store to a line held
       M in no hart's set, after its own load of those bytes, and a plain load
       miss is swept through the stream. One or two cycles after hart B's
       store to the line is accepted, hart A presents TCOMMIT with a
       transactional store to it. Both harts take each role.
     - Commit point at most 3 cycles after TCOMMIT when hart A commits. The
       clean copy and the line hold the two stores in the order of their
       responses. Hart B's load returns hart A's bytes when it is performed
       in or after the commit point, which happens when it replays. At
       least one run has hart B's store held when hart A's store is
       accepted.
   * - ``smt2_skid_commit_events``
     - A transactional store of either hart waits in the skid register beside
       its TCOMMIT (cycle T), so its perform cycle T + 3 is the commit point.
       A SnpShared to a write-set line or a SnpInvalidate to a read-set line
       is accepted in T to T + 3, a load of the other hart to a write-set
       line enters in T to T + 2, or ``irq`` is high in T + 2 to T + 4.
     - An abort (cause conflict with the line, or interrupt) exactly when the
       snoop is accepted by T + 1 (E - 3), the load enters by T + 1, or
       ``irq`` is high by T + 3, and the waiting store then gets no
       response. Otherwise ``m_evt_commit`` comes in T + 4 and the snoop and
       the load return the committed data.
   * - ``held_store_order``
     - A load finds every slot of its line's MSHR taken and replays, a store
       to its doubleword follows it, and the refill comes 5 to 16 cycles
       after the store (both builds).
     - The load returns the data from before the store and the store is
       performed after it. Memory matches the reference model.
   * - ``held_load_pair_order``
     - Five loads take every slot of the MSHR of a missing line whose read
       the home holds. A load of doubleword 0 follows, a store to it 1 or 2
       cycles later, and a second load in the cycle of the store or later,
       at most 3 cycles after the first load. The refill is released 7 to
       12 cycles after the first load (one-hart build).
     - Both loads, a final load of the doubleword and memory match the
       reference model.
   * - ``clean_copy_held_load``
     - A transactional store pushes the clean copy of a dirty line, a second
       one to the line is held behind it, and loads of the second store's
       bytes follow 1 to 8 cycles later (both builds).
     - The loads return the held store's bytes, and the commit and memory
       match the reference model.
   * - ``edge_held_store_loads``
     - A store to doubleword 0 of an absent line is held because every slot
       of the line's MSHR is taken. A load of the same bytes, of overlapping
       bytes, of the other bytes of the doubleword or of another doubleword
       of the line is accepted from 2 cycles before to 4 cycles after the
       store, or from 1 cycle before to 10 cycles after the refill is
       released, each in a run of its own, plain and transactional (both
       builds).
     - Each load returns the bytes of the youngest older store of its hart
       to them, so a load accepted before the store never sees it and one
       accepted with or after it always does. A transaction commits within 3
       cycles of TCOMMIT, and memory matches the reference model.
   * - ``edge_store_beside_held``
     - A store held for a full MSHR, with a store hit to another line
       accepted from 2 cycles before to 6 cycles after it, or from 1 cycle
       before to 10 cycles after the refill, and a load of that store's
       doubleword one cycle later. Then a store to the doubleword of an
       older load that replays for want of an MSHR slot, 0 to 3 cycles after
       the load, with a second load behind it and the refill 4 to 10 cycles
       after the first load. Plain and transactional (both builds).
     - The store hit responds 3 cycles after entry. The older load returns
       the data from before the store, except when the two are accepted in
       one cycle, and the second load returns the store's bytes. Commits and
       memory match the reference model.
   * - ``edge_commit_last_store``
     - Three transactional store hits stream into one line and the last
       store goes to a clean unique line, to a line dirty before TBEGIN or to
       an absent line. TCOMMIT is accepted with the last store or 1 to 3
       cycles after it. A last set of runs holds a transactional store behind
       an older load that replays for want of an MSHR slot and presents
       TCOMMIT 1 to 5 cycles after the last load responds, with the refill at
       three distances (both builds).
     - The commit point is at most 3 cycles after TCOMMIT for the hits and
       whenever TCOMMIT follows the last CompAck, and after the refill for
       the miss. The clean copy holds the line from before the transaction,
       and memory matches the reference model.
   * - ``edge_abort_held_store``
     - A transaction with a read-set line, a write-set line that was dirty
       before TBEGIN and two transactional stores held for a full MSHR.
       TABORT, a SnpInvalidate of the read-set line or a SnpShared of the
       write-set line comes from 1 cycle before to 6 cycles after the first
       held store, or from 1 cycle before to 10 cycles after the refill is
       released, each in a run of its own (both builds).
     - The abort event comes within 6 cycles with the expected cause, no held
       store responds in or after the abort point, the SnpShared returns I
       with the clean copy or no data, and every line reads back and flushes
       with the data from before the transaction.
   * - ``edge_wbuf_full_stream``
     - Eight load misses, each to a set of eight dirty lines, fill the
       write-back buffer while the home withholds every acknowledgment for 0
       to 200 cycles. From 30 cycles later, four store misses to four more
       such sets alternate with first transactional stores to ten other
       dirty lines. The misses
       are plain, with TCOMMIT one cycle after the last store, or
       transactional, with TCOMMIT after the last response. The home then
       acknowledges 30 cycles after the data (both builds).
     - Each clean-copy line sends exactly one WriteBackKeep with its data
       from before TBEGIN, each full set exactly one WriteBackRelease with
       its victim's dirty data, and no ID is reused while open. When the
       home holds back for 60 cycles or more, at least six write-backs are
       open at once, and no store is accepted in a cycle that follows one
       with six or more open, because fewer than three entries are then free.
       With plain misses the commit point is at most 3 cycles after TCOMMIT.
       The last run held seven write-backs open at most on rbh_top_st.
   * - ``edge_snoop_merge_banks``
     - Four lines, two clean and two dirty, each take a full store, two
       partial stores to one doubleword and a byte store on banks that differ
       from line to line, while store hits to other lines fill the other
       cycles (hart 1 streams them in every cycle in the two-hart build).
       Each line is snooped with SnpShared or SnpInvalidate from the cycle of
       its first store to 6 cycles after its last one.
     - SnpResp comes within 12 cycles and the second data beat within 14.
       Each doubleword of the snoop data holds every store that responded
       before the snoop and none accepted in or after its cycle, a dirty line
       always answers with data, and memory matches the model after the
       flush.
   * - ``wbuf_full_mix``
     - A plain and then a transactional store park on each of two absent
       lines. Eight load misses to sets of dirty lines evict while the home
       withholds every acknowledgment, and the two refills are released, so
       the woken stores push clean copies and all eight write-backs are open.
       With the buffer full, two more misses need an eviction, a transaction
       loads a read-set line, a load hits, a load misses to an empty set and
       one loads a line whose WriteBackRelease is held, plain and
       transactional stores are presented, and a dirty line in the array and
       two evicted lines in the buffer are snooped. The transaction commits,
       or a SnpInvalidate of its read set or a SnpShared of a clean copy in
       the full buffer aborts it. The acknowledgments are released all at
       once, one ID at a time by rising or falling ID or shuffled, or one
       alone 80 cycles ahead of the others (both builds).
     - The home counts eight write-backs open, or the run fails. No further
       write-back and no store is accepted while they are all held, the held
       line is read only after its acknowledgment, and the snoops are answered
       within the snoop bound with the data of the snoop answer table. An
       abort comes within 6 cycles of its snoop. Each full set writes back
       one victim once with its data, each clean copy carries the line from
       before its transactional store, a commit comes within 3 cycles of
       TCOMMIT, every load matches the model and memory matches it after the
       flush.
   * - ``wbuf_full_clean_copy``
     - A plain and then a transactional store park on an absent line, eight
       load misses to sets of dirty lines evict while the home withholds
       every acknowledgment, and the refill is released. When the evictions
       hold every entry, one acknowledgment is released for the clean copy.
       A SnpShared then hits the clean copy in the full buffer, or the
       transaction commits, and the other acknowledgments follow in the
       orders of ``wbuf_full_mix`` (both builds).
     - The home counts eight write-backs open, or the run fails. The clean
       copy is sent once with the line from before the transactional store,
       and not while every entry is open. The snoop is answered I with the
       clean copy and aborts the transaction within 6 cycles, or the commit
       comes within 3 cycles of TCOMMIT. The waiting eviction completes, each
       full set writes back one victim once with its data, and memory matches
       the model after the flush.
   * - ``miss_beside_waiting_eviction``
     - Nine sets are filled with dirty lines. With the write-back buffer
       empty, each hart misses on an empty set with a load and with a store.
       The home then withholds every acknowledgment, and load misses to the
       full sets evict until one eviction waits for an entry. Each hart then
       presents a load and a store to further empty sets, and a later load
       misses on the set of the waiting eviction. The acknowledgments are
       released 120 cycles later (both builds).
     - Each load miss sends its ReadShared as many cycles after acceptance
       as the load miss with the empty buffer, and both figures are printed
       as ``MEASURE`` lines. No store is accepted while the eviction waits,
       because fewer than three entries are free. The later miss of the
       waiting set sends its read only after that set's eviction and after
       the older miss's read. Every line reads back and memory matches the
       model after the flush.
   * - ``edge2_held_loads``
     - Hart 0's loads take every slot of the MSHR of an absent line, so hart
       0's store to the low bytes of doubleword 0 and hart 1's store to its
       high bytes one cycle later are both held. One hart loads its own bytes
       from 2 cycles before to 4 cycles after the other hart's store, or from
       1 cycle before to 10 cycles after the refill is released, each in a
       run of its own (two-hart build).
     - Each load returns the bytes of the youngest older store of its own
       hart. Hart 1's store, which missed while hart 0's store waited for a
       slot, responds after it, and memory matches the reference model.
   * - ``edge2_tx_held_other``
     - Hart 0's transactional loads take every slot of the MSHR of an absent
       line and its transactional store to the line is held. Hart 1 stores to
       or loads another doubleword of the line, plain or in a transaction of
       its own, from 2 cycles before to 4 cycles after the held store, or
       from 1 cycle before to 10 cycles after the refill is released.
     - Every abort is one conflict on the line, and hart 0 aborts no earlier
       than 4 cycles after hart 1's access is accepted and at most 6 cycles
       after that access is performed. A transaction that commits saw no
       conflicting access of the other hart performed between its own access
       and its commit point. Loads, commits and memory match the reference
       model, so nothing of an aborted transaction survives.
   * - ``edge2_commit_other_store``
     - Hart 0 holds a line in its read and write sets and sends TCOMMIT from
       3 cycles before to 3 cycles after hart 1's plain or transactional
       store to the line. Then hart 0's transactional store waits behind its
       older load that replays for want of an MSHR slot, TCOMMIT comes 1 to
       5 cycles after the last load responds, and hart 1 stores to the line
       from 2 cycles before to 3 cycles after the TCOMMIT.
     - With hart 1's store entering in n and the commit point C, hart 0
       aborts with cause conflict and the event in n + 4 exactly when
       n + 2 < C, and otherwise commits within 3 cycles of a TCOMMIT with
       no miss outstanding. A store to a write-set line is performed after
       the abort point or after C. Memory matches the reference model.

Races with commands, registers and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Check
   * - ``irq_commit_cycle``
     - Raises an interrupt at every cycle from two cycles before a TCOMMIT to
       just after its commit point, with a read set and with a write set.
     - Exactly one event, a commit in the planned cycle or an abort, and the
       end checks of memory and the reference model pass.
   * - ``reset_event_window``
     - Asserts reset in each cycle from the one after TCOMMIT or TABORT until
       after the event, including the aborted state waiting for TACK, with a
       snoop in flight.
     - The event is seen only when reset comes after it, home memory never
       holds the transaction's data, and every credit is granted again
       within 8 cycles after reset.
   * - ``apb_tm_en_tbegin_cycle``
     - Writes CTRL to clear or set TM_EN from three cycles before to three
       cycles after an outermost TBEGIN, and clears it in a live transaction.
     - A TBEGIN after the write's access cycle follows the new value, one
       before it the old, and a live transaction is not affected.
   * - ``apb_seed_tbegin_cycle``
     - Writes SEED0 from two cycles before to two cycles after an outermost
       TBEGIN, then snoops members and non-members of the signature.
     - The signature uses the seed in force at the TBEGIN.
   * - ``apb_event_register_cycle``
     - Reads STATUS and the event counters from two cycles before to two
       cycles after a commit or abort event.
     - Each read returns the value the interface specification gives for its
       access cycle.
   * - ``apb_counters_under_traffic``
     - Reads the counters and the abort cause back to back during 30
       commits, TABORTs and conflict aborts.
     - Every read matches the count and cause of the events before its
       access cycle.
   * - ``proto_err_in_txn``
     - Sends unexpected DAT-in and RSP-in messages between the refill beats
       of a live transaction, and clears ERR near a new error.
     - The transaction is not aborted, every dropped message returns its
       credit, and a clear loses no error that arrives after it.
   * - ``snoop_pending_read``
     - Snoops a line with a ReadShared or ReadUnique outstanding and no data
       received, for four access kinds and both snoop kinds.
     - The transaction is not aborted and exactly one read request is sent
       for the line.
   * - ``miss_after_writeback``
     - Accesses a line again 0 to 12 cycles after its WriteBack or Evict
       left, before the acknowledgment.
     - The new read request leaves only after the acknowledgment of the
       write-back.
   * - ``smt2_access_commit_window``
     - Hart 1 loads or stores a line of hart 0's write set around hart 0's
       TCOMMIT or TABORT.
     - Hart 0 gets exactly one event. Hart 1's store performs no earlier
       than the commit point and its load is not answered before the commit
       event, and an abort names a conflict on the line (or explicit for a
       TABORT). Both outcomes are reached.
   * - ``smt2_access_in_commit_cycle``
     - Hart 1's plain load or store to a line of hart 0's write set or read
       set, checked from 2 cycles before to 2 cycles after hart 0's commit
       point. The commit point is taken from a run with the same commands and
       no access of hart 1.
     - A conflicting access checked before the commit point aborts hart 0 4
       cycles after it enters, and an access to a write-set line is then
       performed after the abort point on the data from before the
       transaction. One checked in the commit point or later leaves the
       commit in place. In the commit point a write-set access is retried
       and performed after it (loads return the committed data, stores land
       over it), and a store to the read-set line is performed in it. A load
       of the read-set line never aborts hart 0.
   * - ``smt2_access_in_abort_cycle``
     - Hart 1's plain load or store to a line of hart 0's write set, and its
       plain store to an M or an S line of hart 0's read set, checked from 3
       cycles before to 3 cycles after hart 0's abort point. The abort comes
       from a TABORT, and its abort point from a run with the same commands
       and no access of hart 1.
     - A conflict checked before the abort point, or in the TABORT's own
       cycle, aborts hart 0 with cause conflict and the line, 2 cycles after
       the check. One checked in the abort point or later leaves the explicit
       abort and its code. In the abort point a write-set access is performed
       later, after a new read of the line, on the data from before the
       transaction, and a store to the M read-set line is performed in it
       without a request. A store to the S line sends one Upgrade or
       ReadUnique. Hart 1 never aborts.
   * - ``smt2_conflicts_one_cycle``
     - Both harts are in transactions. One hart's transactional load reads a
       write-set line of the other, whose transactional store hits a line of
       the loader's read set or write set, or the loaded line itself. The
       store is accepted with the load, or 3 cycles before or after it.
     - Accepted together, both harts abort 4 cycles after entry with cause
       conflict, each with the line of the other hart's access. Three cycles
       apart, only the hart that the first check meets aborts, and the other
       commits. Memory matches the model after the flush.
   * - ``smt2_store_check_signature_hit``
     - A store miss to a line in a signature enters, and a store that meets
       the signature owner's read or write set enters 1 or 2 cycles later.
       Either hart 1 makes both plain stores against hart 0's signature and
       sets, or hart 0's transactional store misses on hart 1's signature
       while hart 1's transactional store meets hart 0's sets, accepted with
       it or 1 or 2 cycles later.
     - The signature owner aborts 5 cycles after the first store enters,
       with cause conflict and the signature line. A plain store checked in
       the cycle of the signature answer is not performed in that pass. Hart
       1's transactional store is discarded with its hart's abort, and hart 0
       keeps its transaction and commits.

Model counterexamples
~~~~~~~~~~~~~~~~~~~~~

Each counterexample found by the protocol models is kept as a directed test.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Stimulus
     - Checks
   * - ``model_stale_clean_copy``
     - Cache A commits a transaction that pushed a clean copy of X, and the
       home holds the WriteBackKeep back. Cache B reads X (SnpShared, A keeps
       X shared). A's next transaction reads X, X is dropped silently, and B
       upgrades X (SnpInvalidate).
     - A aborts and answers without data, because its clean copy is stale.
       Memory keeps the committed data, and later reads return it.
   * - ``model_upgrade_lost_before_send``
     - A store to a shared line X while a write-back of X waits in the buffer,
       then a SnpInvalidate of X before the Upgrade is sent.
     - The Upgrade is sent after the write-back, is answered with data
       granted E, and no protocol error is flagged.
   * - ``model_store_passes_replayed_load``
     - A load of X replays (it loses its bank to a refill beat, or an older
       store to X is still in S1), and a younger store to X is presented in
       each of the next four cycles.
     - The load returns the value from before the store, and the store is
       performed after it.
   * - ``model_woken_store_passes_load``
     - A load and then a store to X park in one MSHR. After the refill the
       woken load loses its bank and goes back to its slot.
     - The store is not woken while the load is in flight. The load returns
       the value from before the store, and the store is performed after it.
   * - ``model_clean_copy_after_abort``
     - A transactional store to a dirty line X pushes a clean copy, and the
       transaction aborts. The home holds the WriteBackKeep back while the
       hart runs and commits a second, empty transaction, and then a
       SnpShared of X arrives.
     - The snoop is answered with the clean copy's data. Memory holds the
       pre-transaction value after the WriteBackKeep, and later reads
       return it.

Random tests
------------

Every random test runs on the fixed seeds of its test list, with
assertions on, from random initial state (``--x-initial unique``), and is
checked by the reference model.

A core model starts a new request whenever its queue holds one, unless the
test gives it a presentation pattern. The pattern only decides when a new
request starts. A started request is never withdrawn because of it, so a hart
that starts requests only in its own cycles still makes progress while the
other hart holds a turn.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Traffic
   * - ``random_mixed``
     - Loads, stores and transactions on a small pool of lines shared with
       the other instance and the caching agents, seeds 1 to 8 on
       ``rbh_top_st`` and 1 to 4 on ``rbh_top_smt2``.
   * - ``random_backpressure``
     - As ``random_mixed`` with the core models withdrawing and delaying
       requests and the home delaying every message at random.
   * - ``random_credit_starvation``
     - The home grants one credit per channel and withholds REQ, RSP-out and
       DAT-out credits for up to 200 cycles at a time.
   * - ``random_proto_errors``
     - Injects the three protocol errors at random into ``random_mixed``. The
       reference model predicts the ERR bits, and the run must otherwise
       complete correctly.
   * - ``random_reset``
     - Resets the block, the home and the core models together at random
       cycles, 20 times per run.
   * - ``random_first_cycle``
     - After every reset of ``random_reset``, presents requests in the first
       cycle after reset.
   * - ``random_races``
     - Transactions on 20 lines of two sets, with a SnpShared, SnpInvalidate
       or home store to a line of the committing transaction sent as 40 % of
       the TCOMMITs are accepted.
   * - ``random_races_reset``
     - As ``random_races``, with 24 resets, each one edge after a WriteBack
       beat, a SnpResp or a commit or abort event of either cache. Half of
       the resets present requests in the first cycle after reset.
   * - ``random_alternate``
     - As ``random_mixed``, with every hart starting new requests only in its
       own cycles (hart 0 in even and hart 1 in odd cycles). Two-hart build
       only.
   * - ``random_bursts``
     - As ``random_mixed``, with every hart starting new requests in bursts
       of 1 to 16 cycles separated by 1 to 12 idle cycles. Two-hart build
       only.
   * - ``random_stream``
     - As ``random_mixed``, with one hart of each cache starting a request in
       every cycle and the other one in 8 % of the cycles. An even seed lets
       hart 0 stream, an odd seed hart 1. Two-hart build only.
   * - ``random_turns``
     - Both harts of each cache present stores to one line of a pool of 8 in
       the same cycle, to one doubleword in 60 % of the pairs. A pair is plain,
       transactional in both harts, or transactional in one of them, and a
       transaction may read the line first, read it back, commit or abort
       with TABORT. The agents and interrupts add conflicts. A seed that is a
       multiple of 3 lets the harts start requests in bursts. A hart must not
       commit when an access of the other hart that was performed after one
       of its transactional accesses to the line responded before its commit
       point. Every load and the final sweep must match the reference model.
       Two-hart build only.
   * - ``random_clean_copy_snoops``
     - Each hart has ten lines of its own over many sets and runs 60
       rounds. In a round it makes 2 to 4 of them dirty with partial plain
       stores, leaves byte stores to one bank in the store merge buffer,
       opens a transaction and stores to each line once more on consecutive
       cycles, while 6 to 16 transactional loads, most of them to the same
       bank of one other line, enter beside the stores. The two harts of a cache start each
       round together, so both push clean copies close together. The last
       written line is snooped in 70 % of the rounds and each other one in
       35 %, 0 to 4 cycles after its store is accepted, by a SnpShared or SnpInvalidate that the home sends in a
       turn taken before the clean copy's WriteBackKeep arrives, or by a load
       or store of a caching agent. The transaction then commits, or aborts
       by TABORT in 15 % of the rounds. The home grants 15 credits per
       channel without gaps, and the caching agents add random traffic on
       the same lines. Snoop data and timing are checked as in Home-node
       checks. The run prints the clean copies (WriteBackKeep of a line that
       the transaction wrote), those that followed the cache's previous
       copy within 8 cycles, the snoops accepted on a line of a live write
       set, those that met two or more queued copies and those answered
       with data, the aborts and the worst snoop times. It fails when there
       are fewer clean copies than rounds, fewer close copies than half the
       rounds, fewer snoops to written lines than a quarter of the rounds,
       fewer snoops answered with data or conflict aborts than an eighth of
       them, or fewer snoops that met two queued copies than a sixteenth.
       In the two-hart build an eighth of the rounds must also give a copy
       right after one of the other hart. Both builds, seed 21.
   * - ``random_clean_copy_misses``
     - As ``random_clean_copy_snoops`` with a home latency of up to 20
       cycles. After the byte stores of a round, about half of the picked
       lines are taken away by a SnpInvalidate from the home and get two
       plain stores to one doubleword, the second with partial byte
       enables, before TBEGIN. The transactional stores then meet the
       plain stores on the line's miss. Snoop data, memory and loads are
       checked as in Home-node checks. Both builds, seed 21.
   * - ``random_snoop_partial``
     - As ``random_clean_copy_snoops`` with three lines per hart, so the
       rounds of both caches and the caching agents keep meeting on them.
       Half of the written lines get a second partial transactional store.
       The last written line is snooped in 90 % of the rounds and each
       other one in 70 %, 0 to 30 cycles after its first transactional
       store is accepted. The checks and the counts that the run must reach
       are those of ``random_clean_copy_snoops``. Both builds, seeds 21 and
       22.
   * - ``random_plain_tbegin``
     - Every hart of both caches runs rounds on the same three lines. A
       round takes a line away now and then by a SnpInvalidate or
       SnpShared from the home, sent only where the directory records the
       cache as a holder. It then stores plain to the lines one to four
       times back to back, sends TBEGIN in the cycle after the last plain
       store is accepted, and stores transactionally to the same
       doublewords or others. TABORT or TCOMMIT follows 0 to 40 cycles
       later, and plain loads then read every doubleword that the round
       stored plain. The home latency is up to 30 cycles. Snoop data,
       memory and loads are checked as in Home-node checks. In an eighth
       of the rounds a plain store must answer after a transactional store
       of the round was accepted, and a sixteenth each must commit and
       abort by TABORT. Both builds, seed 31.

Target measurements
-------------------

Each measurement prints its result and fails when the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Method
     - Target
   * - ``measure_throughput``
     - 10,000 cycles of loads and stores at a 100 % hit rate to random banks
       with full and partial byte enables, no load to a doubleword its hart
       stored in the previous four cycles.
     - One load and one store accepted every cycle, every load-to-use 3
   * - ``load_hit_under_miss``
     - The home holds the refills of two load misses of hart 0, one of them
       with a secondary miss, while 48 load hits to 16 present lines follow,
       the first 16 spaced 4 cycles apart and the rest back to back. One of
       the lines is in the set of a miss. The run is made with plain loads
       and again inside a transaction, and in the two-hart build hart 1
       sends plain hits in the same cycles.
     - Every hit answers exactly 3 cycles after entry while no miss has
       answered, and the transaction commits
   * - ``turn_taking_throughput``
     - 3,000 cycles each of loads and stores at a 100 % hit rate in four
       patterns: the harts in alternate cycles, each hart in bursts of 1 to
       12 requests with gaps of 0 to 6 cycles, and hart 0 or hart 1
       streaming while the other presents in one cycle out of six (both
       builds, the one-hart build with the first three).
     - One load and one store enter per cycle in which one is presented or
       waits, no request waits more than 1 cycle (0 in the one-hart build),
       ready is low exactly in the cycles after two acceptances, and every
       hit responds 3 cycles after entry
   * - ``smt2_commit_latency_skid``
     - A transactional store of either hart waits in the skid register and
       is accepted together with TCOMMIT, on a clean and a dirty line, and
       once for hart 1 with a plain load of its own and a load of hart 0
       accepted in the same cycle.
     - Commit point at most 3 cycles after TCOMMIT, and the store answered
       no later than the commit event
   * - ``measure_abort_latency``
     - dir: write sets of 1, 64, 512 and 1,024 lines, with 8 read-set lines
       below 1,024 and some write-set lines dirty before TBEGIN, aborted by
       a SnpInvalidate to a write-set line, a TABORT or ``irq``. tb:
       footprints of 1, 64, 512 and 1,024 lines, half stores and half loads,
       aborted by a SnpInvalidate (to a read-set line, or to the store at
       footprint 1) or a TABORT.
     - Abort event at most 6 cycles after the snoop, TABORT or ``irq``, with
       cause conflict and the line for the snoop. The bound checker
       (``a_abort_leaves_nothing``) requires the write set invalid and the
       read set clear in the cycle after the abort point. After TACK, dir
       checks that a snoop finds the last write-set line absent, that
       SnpInvalidate to each read-set line does not abort a new transaction,
       and that every write-set line reads back its data from before the
       transaction. tb checks that the first write-set line misses and that
       a SnpInvalidate to a former read-set line does not abort a new
       transaction
   * - ``measure_commit_latency``
     - Footprints of 1, 64, 512 and 1,024 lines with no miss outstanding,
       each once with a store accepted with TCOMMIT, a concurrent snoop to
       another line, and a clean-copy push. In the two-hart build the store
       of each hart also waits in the skid register once: the other hart's
       load and store are accepted with the TCOMMIT, and for hart 1 its own
       plain load as well (dir footprints 1 and 512, tb footprint 1).
     - Commit point at most 3 cycles after TCOMMIT for every footprint
   * - ``refill_response_bound``
     - A plain or transactional load or store misses on an absent line and
       is the only request in its MSHR. The home sends the refill in the
       cycle after the request, or holds it and releases it later, once
       with the pipes quiet and once with hits to other lines presented on
       the same port in every cycle around the refill (both builds, hart 0).
     - Response at most 8 cycles after beat 1 of the refill on DAT-in for
       each of the four kinds with quiet pipes, and at most 9 for a load and
       10 for a store with a port access in every cycle
   * - ``measure_snoop_bound``
     - dir: four snoops with credits available, a SnpInvalidate to a
       read-set line, SnpShared to a write-set line that was clean and to
       one whose clean copy waits in the write-back buffer, and a
       SnpInvalidate to a dirty line outside a transaction. tb: four rounds
       of SnpShared and SnpInvalidate to 64 lines, a third of them owned, a
       third read and a third absent, outside transactions, with RSP and DAT
       credits available.
     - SnpResp within 12 cycles (dir and tb), answers as the snoop table
       gives and the read-set abort within 6 cycles (dir), last data beat
       within 14 cycles (tb)
   * - ``same_dw_pairs``
     - 6,000 cycles at a 100 % hit rate in which a load and a store of one
       hart meet on one doubleword at distances of 0 to 4 cycles, in both
       orders, with full and partial byte enables (both builds).
     - One load and one store accepted every cycle, every load value as the
       reference model predicts
   * - ``same_dw_stream_full``, ``same_dw_stream_rotate``, ``same_dw_stream_halves``
     - A store makes one line unique. Then one hart presents a load and a
       store of one doubleword of it in every cycle, 600 of each, with the
       other hart idle (in the two-hart build once for each hart). The byte
       enables are full on both, or byte stores rotating over the
       doubleword with byte loads three bytes ahead, or stores of bytes 0
       to 3 with loads of bytes 4 to 7.
     - No cycle in which a request waits and its port is closed, from the
       first cycle of the stream, and every load value as the reference
       model predicts. The rates are printed.
   * - ``same_dw_stream``
     - Two lines are made dirty, and hart 0 presents a load and a store of
       one doubleword of the first line in every cycle, 600 of each, once
       with each byte-enable pattern of ``same_dw_stream_full``,
       ``same_dw_stream_rotate`` and ``same_dw_stream_halves``.
     - Each port accepts its 600 requests within 600 cycles, and every load
       value and the memory after the flush are as the reference model
       predicts
   * - ``same_dw_replay_drain``
     - Two lines are made dirty. One hart presents a load and a store of one
       doubleword of the first line in every cycle, 600 of each, with full
       byte enables or with byte stores rotating over the doubleword and
       byte loads three bytes ahead. A SnpShared of the second line, in
       another set, arrives 200 cycles into the stream, so its line read
       refuses a load of the stream (in the two-hart build once for each
       hart).
     - Each port accepts its 600 requests within 608 cycles and is closed
       for at most 8 cycles, no request is accepted late before the snoop
       is sent, the snoop returns data, and every load value and the memory
       after the flush are as the reference model predicts.
   * - ``same_dw_chain_snoop``, ``same_dw_chain_refill``,
       ``same_dw_chain_load_miss``, ``same_dw_chain_store_miss``,
       ``same_dw_chain_clean_copy``, ``same_dw_chain_victim``,
       ``same_dw_chain_txn``
     - One hart presents a load and a store of one doubleword in every
       cycle, 600 of each, with the other hart idle (in the two-hart build
       once for each hart). The byte enables are full, or a byte load reads
       the byte that the store of its cycle writes, or a byte load reads the
       byte that the store three cycles later writes. In slot 200 the stream
       is disturbed once by one of these: a SnpShared of a dirty line or a
       SnpInvalidate of a clean line of the same set, the refill of a load
       miss that the home held since before the stream, a load or a store
       of the slot that misses on another line of the set, a transactional
       store of the slot that pushes the clean copy of another line of the
       set (the whole stream then runs in one transaction, on a line that
       was clean at TBEGIN), a load miss into a set whose eight ways are
       valid, so that a dirty victim is read and evicted, or a TBEGIN
       followed after 100 transactional slots by TCOMMIT, sent once their
       loads have responded.
     - The slots before the disturbance are accepted in their planned
       cycles. Each port takes at most 608 cycles for its 600 requests and
       is closed at most 8 cycles, and the port hold of the TCOMMIT may add
       3 to both. The disturbance can cost a few replayed loads, held-store
       retries, wake-ups and allocations, each closing a port for one cycle,
       but never a number of cycles that grows with the stream. Cycles that the core leaves idle before its TCOMMIT are
       not counted. Every load value as the reference model predicts, and
       memory as the model after the final flush
   * - ``same_dw_chain_other_hart`` (two-hart build)
     - Hart 0 presents a load and a store of one doubleword in every cycle,
       48 of each, with full byte enables. Hart 1 presents one load of
       another line with the same set and doubleword index, and a SnpShared
       of a dirty line in another set arrives in slot 24. The load of hart 1
       is moved from 4 cycles before to 12 cycles after the snoop, one run
       each, so that the line read refuses it in one run and a load of hart
       0 in others. A load of hart 0 is counted as replayed when it responds
       later than 3 cycles after entry.
     - At least one run refuses the load of hart 1 and replays no load of
       hart 0. In such runs hart 0 never sees ready low while hart 1 sees it
       high, at either port. In the other runs that happens for at most 8
       cycles per replayed load of hart 0. Every load value and the memory
       after the flush as the reference model predicts
   * - ``store_wake_throughput``
     - 16 stores parked in four held ReadUnique misses, then 400 store hits
       to modified lines, one presented per cycle (alternating harts in the
       two-hart build), while the four refills are released 80 cycles apart.
     - At most one closed store-port cycle per woken store and one per
       refill. The stream's rate and the delay from the last refill beat to
       each woken store's response are printed. No bound is set on the delay
   * - ``store_hold_retry_throughput``
     - Five stores fill the slots of one held miss and one or two more find
       no free slot, followed by 400 store hits. The refill is released 150
       cycles later. A third run sends 400 load hits with a store to the
       doubleword of the previous cycle's load while four refills write
       the banks.
     - While the held stores wait, at most one closed cycle per held store
       (the requirement of one store per cycle). After the refill, at most
       one closed cycle per woken store, held store and refill. In the third
       run, at most one per woken store, refill and replayed load
   * - ``measure_sig_false_conflicts``
     - A transaction reads 264 lines of one set, so that 256 of them
       overflow. dir: SnpInvalidate to random lines never read, until a
       false conflict aborts the transaction, after which the read set is
       built again, until 10,000 snoops accepted by ``E`` - 4 are counted.
       tb: 10,000 SnpShared to lines never read, drawn with a fixed seed.
     - Every hit is predicted by the hash formula and no read-set line
       leaves through Evict. dir: at most 2 % of the snoops abort the
       transaction. tb: at most 200 S answers (2 %)

Requirement corner cases
------------------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Tests
   * - A snoop arrives in the commit cycle
     - ``snoop_commit_cycle``, ``snoop_event_cycle_sets``
   * - A refill arrives for a miss whose transaction has already aborted
     - ``tx_refill_after_abort``
   * - A first transactional store hits a pre-transaction dirty line while
       its clean copy is still in the write-back buffer and a snoop hits it
     - ``snoop_clean_copy_race``
   * - Every way of a set holds a write-set line while a secondary miss waits
       on that set
     - ``tx_capacity_abort``
   * - In the two-hart build, both harts store to one line in the same cycle
     - ``smt2_same_cycle_stores``, ``smt2_same_line_stores``,
       ``smt2_same_line_store_states``, ``smt2_pair_set_stores``,
       ``smt2_pair_both_read``, ``smt2_pair_commit_stores``,
       ``smt2_pair_commit_miss``, ``smt2_pair_commit_miss_commit``,
       ``smt2_pair_last_slot``

Cover points
------------

The bound checker ``rbh_cover`` holds 105 cover points. ``make coverage`` fails
unless every one of them is hit in the ``rbh_top_st`` runs, except the seven
two-hart points, which must be hit in the ``rbh_top_smt2`` runs, and the
points that ``dv/coverage/cover_exclude.lst`` names as unreachable. The points
are these:

- The four requirement corner cases above, in the cycle the cache sees them
  (a snoop in P2 in the commit cycle, a refill for a miss of an aborted
  transaction, a snoop that hits a clean copy in the write-back buffer, and
  a capacity abort while a secondary miss waits on the set).
- Each of the six abort causes of hart 0.
- Each of the six request kinds (ReadShared, ReadUnique, Upgrade,
  WriteBackRelease, WriteBackKeep, Evict).
- SnpShared and SnpInvalidate each against a line in I, S, E and M.
- A load, a store and a command accepted in the first cycle after reset.
- Every MSHR busy, an MSHR with five parked requests, and an Upgrade that
  loses its copy to a SnpInvalidate.
- Each of the three protocol errors.
- The REQ, RSP and DAT credit counters each at zero with a message waiting.
- An eviction cancelled by a load, a store and a snoop that hold its line.
- A clean-copy push with the write-back buffer empty, one while other
  entries are reserved, and one into the last free entry, which fills the
  buffer.
- A plain and a transactional store merge buffer entry for one doubleword.
- Nesting depth 15, and the sixteenth TBEGIN.
- TBEGIN, TCOMMIT, TABORT and TACK of hart 0 presented in each of five
  states: idle, active below depth 15, active at depth 15, the port hold of a
  commit, and aborted (20 points).
- Each pair of the six abort requests arriving in one cycle (15 points).
- A snoop accepted at every offset from ``E`` - 6 to ``E`` + 2 of a commit
  event and of an abort event (18 points).
- In the two-hart build, stores of both harts to one line accepted in one
  cycle.
- In the two-hart build, each cross-hart abort rule, in the cycle of its
  check: a load on a write-set line of the other hart, a store on a read-set
  line and on a write-set line of the other hart, a store performed beside the
  other hart's transactional load to its line, and a store miss that hits the
  other hart's signature (5 points).
- In the two-hart build, a woken load or store that finds its line invalid.

The two-hart points are hit by ``smt2_load_hits_other_w``,
``smt2_store_hits_other_set``, ``smt2_same_cycle_load_store``,
``smt2_store_miss_signature`` and ``smt2_woken_line_invalid``. Three directed
tests exist for the other points:

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``cover_event_snoop_late``
     - As ``snoop_event_cycle_sets``, with the snoop accepted at ``E`` + 2.
     - Exactly one event in its placed cycle, answers as the snoop table
       gives.
   * - ``cover_abort_pairs``
     - A transactional uncacheable load, or a transactional miss to a set
       whose eight ways are in the write set, presented from 8 cycles before
       to 1 cycle after a second abort request. The second request is a
       conflicting snoop, an interrupt, TABORT, the sixteenth TBEGIN, or a
       transactional uncacheable store. Each offset is a run of its own.
     - Exactly one abort event, whose cause is one of the two and whose line
       and code are those of that cause. The interface specification leaves
       the arrival cycle of capacity and uncacheable requests to internal
       arbitration, so the test does not predict the winner.
   * - ``cover_clean_copy_wbuf_full``
     - A plain and then a transactional store park on one absent line. With
       WriteBack acknowledgments withheld, seven transactional misses evict
       dirty lines into the write-back buffer. The refill is then released.
     - Seven WriteBacks are open before the refill and eight after the woken
       transactional store pushes its clean copy. The clean copy holds the
       line with the plain store and without the transactional one, the
       transaction commits, and memory matches the model after the flush.

The following point cannot be hit and is excluded with its reason:

- A nesting overflow together with an explicit abort, because each needs an
  accepted command, and the command channel of a hart transfers one command
  per cycle.

A clean copy never enters a full buffer, because every transactional store
reserves its entry before it is pushed. The port stays closed while fewer than
three entries are unreserved, so only a woken or held store, which enters
with one unreserved entry, can take the last one.

Protocol models
---------------

``make model`` runs the two Rumur models, ``make model-full`` runs the
message model at one line without shortcuts and then at two lines, and ``make
model-bounded`` runs it at three caches and two lines to a fixed depth. None
of them is part of CI. Their results are given in the Protocol models section
of the interface specification.
