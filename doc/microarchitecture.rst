Microarchitecture
=================

This document describes how the units of ``rbh_cache`` work together. The
ports seen by the core, the home node and software are specified in the
interface specification. Here you find the contracts
between units: which cycle a signal belongs to, who owns a decision, and what
happens when two units touch one line in the same cycle. The unit port lists
in ``rtl/`` are authoritative for names and widths.

Clock, reset and conventions
----------------------------

The block has one clock and one synchronous active-low reset (``rst_n``).
Every control flop is reset. RAM contents are not reset and are never read
before they are written, because the valid flops are.

A signal marked *comb* in a port list is computed in the cycle it is used and
must be derived from flops of the sender plus at most one compare stage, to
keep each stage within the 2.60 ns budget. All state updates named ``*_upd_*``
take effect at the end of the cycle in which they are asserted.

Hart-indexed vectors carry hart ``h`` in bits ``[h]`` or ``[h*W +: W]``. The
hart field of an access record is one bit wide in both tops.

Access record
-------------

Loads and stores parked in an MSHR, woken from it, or presented to it travel
as an ``RBH_ACC_W``-bit record with the fields defined in ``rbh_defs.vh``:
store flag, hart, core tag, transactional flag, doubleword index within the
line, byte enables and store data (zero for loads). The line address travels
beside it.

Pipelines and their cycles
--------------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Load pipe
     - Store pipe
     - Snoop pipe
   * - 0
     - L0: accepted at the port, or injected from a wake-up or the replay
       queue, and registered
     - S0: accepted with a merge-buffer entry reserved, or injected from a
       wake-up or the held-store buffer
     - P0: accepted from the SNP channel
   * - 1
     - L1: tag copy A and one bank of all ways read
     - S1: tag copy B read
     - P1: tag copy C read, line-state set sent (``snp_st_set``);
       signature query issued (``ssq``)
   * - 2
     - L2: tag compare, state read, same-hart store check (``ldchk``),
       forwarding from S2 and the merge buffer (``fwd``), R set, MSHR
       presentation (``ldm``), hit broadcast (``l2_hit``)
     - S2: tag compare, state read, perform (``st_upd``, merge-buffer entry),
       MSHR presentation (``stm``)
     - P2: check, conflict detection (``conf_det``), MSHR and wbuf lookups,
       state change (``snp_upd``), hit broadcast (``p2_hit``)
   * - 3
     - L3: registered response
     - S3: registered response
     - P3: abort point of a conflicting hart, line read started and the
       merge-buffer bytes of the line registered
   * - 4+
     -
     -
     - response waits in its slot for RSP and DAT credits

The request for a RAM port is made in the cycle before its data is needed
(cycle 1) and is granted combinationally by ``rbh_arrays``. Read data appears
on the unit's ``*_rdata`` bus in the next cycle.

The snoop pipe sends its line-state set in P1 as well. ``rbh_arrays``
registers it as a one-hot set select and returns the line state of that set
in P2, taken from the state flops in that cycle. This is the same state that
a read with the P2 set would give, and the wide set mux stays off the P2
answer. The PLRU touches of the load, store and fill updates are registered
and written into the PLRU flops one cycle later. The victim choice reads
every set through the pending touches, so it sees the same PLRU as with an
immediate update.

Same-cycle rules
----------------

These rules settle every case where two pipes touch one line in one cycle.

- Snoop before store. A store in S2 whose hit way equals the snoop's P2 hit
  (``p2_hit_*``) treats the line as invalid when ``p2_hit_inv`` is set and as
  shared otherwise. The store pipe compares the P2 hit with every way of its
  set and forms its perform decision (``st_upd_valid``) and its hold decision
  for each way, so the tag match only selects the outcome of the matching
  way. The way it reports
  (``st_upd_way``, ``stm_way``) comes from the tag match alone and is
  therefore the matching way even in a cycle in which the snoop takes the
  line.
- Load R bits seen by snoops. A snoop in P2 treats the R bit that the load in
  L2 is setting (``l2_hit_*`` with ``l2_hit_tx``) as already set.
- Load R bits seen by stores (two harts). A store in S2 treats a transactional
  load of the other hart in L2 on the same set and way as a set R bit.
- Eviction yields to hits. An eviction is cancelled and retried when its
  victim line is the line of the load in L2, of the store in S2 (not a
  wake-up) or of the snoop in P2, in the eviction cycle or in the
  victim-choice cycle. The MSHRs compare line addresses from the stage
  registers (``ld_tag_req`` one cycle late with ``ldm_line``, ``stblk_valid``
  with ``stm_line``, ``ssq_*`` one cycle late), not hit ways, so the late hit
  and perform decisions never reach the allocation. A victim in an invalid
  way is never cancelled, and woken requests never touch a victim because
  their way is held. The waiting eviction (see `MSHR allocation`_) is
  checked in the same way in every cycle it waits. A hit seen in
  a cycle in which the other eviction owns the event ports is kept and
  cancels the eviction at its next turn.
- Commit and abort points. A snoop in P2 in the commit-point cycle of hart
  ``h`` ignores that hart's R and W bits and signature. A snoop in P2 in the
  abort-point cycle of hart ``h`` treats that hart's W lines as already
  invalid and ignores its R bits and signature.

``rbh_arrays`` applies same-line updates in this order, the later one winning:
load R set, store dirty and W set, upgrade, fill, snoop, allocation, then the
flash commit or abort clear.

Transactions
------------

``rbh_txctl`` registers every abort detection (``*_det``) it receives, so the
abort point is the cycle after detection. Detection sources are the snoop pipe
(P2), the load pipe (uncacheable in L1 or later, other-hart W line in L2), the
store pipe (uncacheable, other-hart R or W line in S2, other-hart signature
hit on a store miss) and the MSHRs (capacity, at victim choice). The command
channel, the interrupt and the TM enable are sampled in ``rbh_txctl`` itself.

At the abort point (``abort_point[h]``) the following happens in the same
cycle, and every unit removes its transactional requests of hart ``h``:

- ``rbh_arrays`` clears valid on lines with W of hart ``h`` and clears the
  hart's R and W bits.
- ``rbh_sig`` of the hart clears.
- The load pipe drops transactional loads of the hart in L0 to L3 and in the
  replay queue. A woken load that is dropped still reports ``wkf_ok``.
- The store pipe drops transactional stores of the hart in S0 to S3, in the
  held-store buffer and in the merge buffer. It releases their wbuf
  reservations.
- The MSHRs drop parked transactional requests of the hart that are not in
  flight in a pipe. An entry left without requests still completes its
  coherence transaction and installs its line without R or W bits.

The commit point of hart ``h`` is decided at the end of the previous cycle from
``commit_pending``, ``st_tx_busy``, ``mshr_tx_busy`` and the absence of any
detection or registered abort request. ``st_tx_busy[h]`` is high while a
transactional store of the hart is being accepted or presented as a wake-up,
is in S1 or S2 and does not perform in this cycle, or waits in the held-store
buffer. A store that the hart's abort point kills in S1 or S2 still counts in
that cycle, so the abort point and the S0 choice stay off the flag.
``mshr_tx_busy[h]``
is high while any MSHR holds a transactional request of the hart. In the commit
point ``rbh_arrays`` clears the hart's R and W bits and its signature clears.

In the two-hart build a store that waited in the skid register beside its
hart's outermost TCOMMIT reaches S2 one cycle too late for that rule. The
sequencer therefore registers ``late_reg`` when, two cycles after the
TCOMMIT, the hart's only transactional store work is that store in S1
(``st_late_only``) and no MSHR holds a transactional request. In the next
cycle the commit point is raised at once (``commit_now``) if the store
performs (``st_late_now``) and no abort request arrives. ``commit_point`` is
then combinational, and so is everything it clears. The store pipe merges the
store as plain, its W bit is cleared with the others, and a clean copy it
pushes enters the write-back buffer already stale. The snoop pipe and the
store pipe's cross-hart check use the registered ``commit_early`` instead, so
that a snoop or check in that cycle sees the hart live and its conflict
aborts the hart, and no combinational loop forms through the perform
decision.

``commit_pending[h]`` is high from the cycle after an outermost TCOMMIT is
accepted until the commit or abort point. A store of that hart in S1 with
``commit_pending`` set raises ``st_tag_commit_prio``, and no allocation tag
write takes copy B from it. The store pipe keeps every other store's lookup
as well, because it leaves S1 empty for a copy-B write that waits (see
`Misses, wake-ups and MSHR slots`_).

``port_hold[h]`` drops the hart's load and store ready from the acceptance of
an outermost TCOMMIT (or of any TCOMMIT in the aborted state) until the commit
event or the abort acknowledgment.

RAM ports and arbitration
-------------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Priority, highest first
   * - Tag copy A
     - victim tag read (``vt``) unless a load holds it off, allocation tag
       write except against the first port load that meets it, load
   * - Tag copy B
     - allocation tag write that has waited four cycles unless
       ``st_tag_commit_prio``, store, allocation tag write. The store pipe
       empties S1 before the fourth cycle, so the first rule never takes a
       store's lookup.
   * - Tag copy C
     - snoop, allocation tag write
   * - Data macro (bank ``b``, way ``w``)
     - snoop line read, refill beat, clean-copy or eviction line read, aged
       merge-buffer write, aged merge-buffer read, load, other merge-buffer
       write, other merge-buffer read. A merge-buffer operation on the load's
       set is granted together with the load. No refill beat, clean-copy or
       eviction line read is granted on way ``w`` while a snoop drains a line
       in that way.

``rbh_arrays`` is built from one ``rbh_arrays_tag`` and eight
``rbh_arrays_bank`` instances. The tag module holds the tag RAMs, the line
state, the PLRU and every grant in this table, and it selects the load's
bank among the read data of all banks. Each bank module holds the macros of
the eight ways of its bank and steers the granted set and write data to them.
It also selects the merge-buffer and line read data by the way registered
with the read.

Each way of a data bank is its own single-port macro. A load reads all eight
macros of its bank, and a line read or a refill beat uses one way in each of
its banks. The merge buffer offers up to one read and one write per bank in a
cycle, each on its own way, and they are granted per macro, so a partial
store can read one way while an earlier one writes another way of the same
bank. Only two operations that need one macro exclude each other, and a load
is refused while a line read or refill beat takes any way of its bank.

A merge-buffer read or write on the load's set shares the cycle with the
load, because each macro of the bank then sees one address. A shared read
returns the same word to both. A shared write replaces the read of its way,
so the bank registers the written doubleword and returns it as that way's
load data in the next cycle. ``rbh_arrays_tag`` compares the two
merge-buffer sets of each bank with the load's set (``ld_bank_set``) for the
grant. With this rule, loads and stores of one hart to one doubleword never
take the bank from each other, in either order and at any distance.

A merge-buffer operation is aged when its entry, as the oldest ready entry of
its kind (read or write) in its bank, was refused 14 times since its last
grant. An aged operation, or an entry whose line is being drained, marks the
whole bank aged for that cycle. Only then does an operation on another set
outrank a load, so a store stream that leaves banks free never delays a load.

A line read occupies all eight banks of one way for one cycle, and its 512
bits appear on ``line_rdata`` in the next cycle. Only one line read is granted
per cycle (snoop, then clean copy, then eviction). A snoop can wait for the
data of a clean copy, so the clean-copy read goes ahead of an eviction.

The snoop pipe reports every way in which a response slot drains its line or
waits for its line read (``snp_drain_ways``, one bit per way for all sets). A
refill beat for such a way stays in the refill buffer with its credit, and a
clean-copy or eviction line read of such a way waits, so the drained entries
and the snoop line read never wait for their macros. The mask comes from the
slot registers, so it adds only a way select to the grant. The unit whose read
was granted captures ``line_rdata``: the snoop pipe into its response slot,
and the wbuf for eviction and clean-copy reads on the capture strobe
(``wbe_cap_*``, ``cc_cap_*``) that the MSHR or the store pipe asserts in that
cycle. After a snoop line read, ``rbh_cache`` lays the merge-buffer bytes of
the line over ``line_rdata`` before either unit sees it (see `Snoop
forwarding`_).

A snoop that invalidates a dirty line reads it after the end of P2. Until that
read is granted and the drain of the line has ended, the snoop pipe reports
the way in ``snp_lock_mask`` for the victim set, and the MSHRs treat it like a
way locked by a clean-copy read, so no refill overwrites the line before the
snoop has read it and the merge-buffer entries of the line have written.

An eviction or clean-copy line read is requested only when the store merge
buffer holds no entry for that set and way that must be written first. The
requester drives ``*_drain_*`` with the line, and ``*_drain_busy`` stays high
until those entries have written. The clean-copy queue drains the line at its
head in this way. The snoop pipe drives one drain for each response slot
(``snp_drain_*`` carries one set, way, valid and busy bit per slot), so every
snoop that takes data has its line drained at once. No slot waits for the
drain. It reads its line once and takes the bytes of the entries that have
not written yet from the merge buffer (see `Snoop forwarding`_). After the
read, of the line or of its clean copy, the slot keeps the drain, and with it
the way lock, until ``snp_drain_busy`` drops, and only then frees its credit.
A snoop line read of a line whose clean copy is still queued is also the read
of that copy (see `Clean copies and snoops`_).

The entries of a drained line are urgent. On a bank that holds an urgent
entry, the merge buffer picks its read and its write among the urgent entries
of the first class present (snoop drains, then the clean copy, which a snoop
may wait for, then evictions) and marks the bank aged, so neither a load nor
an older entry of another line on the same macro can hold the drain back.

Store merge buffer
------------------

The merge buffer (``rbh_st_smb``) is a unit of its own beside the store pipe
in ``rbh_cache``, and it is laid out on its own. The store pipe fills it at S2
and reads back its occupancy, the drain state of the clean-copy line and the
forwarded bytes. These are the store pipe's ports to it:

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``smb_fill_valid``
     - out
     - the store in S2 performs (``st_upd_valid``)
   * - ``smb_fill_set``, ``smb_fill_way``, ``smb_fill_dw``
     - out
     - set, hit way and doubleword of the store
   * - ``smb_fill_be``, ``smb_fill_data``
     - out
     - byte enables and data of the store
   * - ``smb_fill_hart``, ``smb_fill_tx``
     - out
     - hart and transactional flag of the store
   * - ``smb_fill_wset``
     - out
     - the line is in the write set of the store's hart
   * - ``smb_fill_hold``
     - out
     - the entry waits for a clean-copy read of its line
   * - ``smb_used``
     - in
     - valid entries, for the reservation at S0
   * - ``smb_cc_set``, ``smb_cc_way``
     - out
     - line of the clean copy at the head of the queue
   * - ``smb_cc_busy``
     - in
     - entries older than that clean copy still hold bytes of its line
   * - ``smb_cc_pop``, ``smb_cc_pop_set``, ``smb_cc_pop_way``
     - out
     - a clean copy is read in this cycle, by the head read or by a snoop
       line read, which releases the held entries of its line
   * - ``smb_fwd_mask``, ``smb_fwd_data``
     - in
     - bytes forwarded to the load in L2, below the bytes of S2

The bank requests, the line drains, the load forwarding address and the
snoop line read with its forwarded bytes (see `Snoop forwarding`_) go between
the merge buffer and the arrays, the snoop, the MSHRs and the load pipe
directly.

Entries are reserved at S0 and filled at S2, so S2 never waits for one. An
entry holds set, way, doubleword, byte mask, data, hart, a transactional flag
and a hold flag. A transactional store never merges into an entry without the
transactional flag, and a plain store never merges into a transactional one.
Transactional entries of a hart become plain at its commit point and are
discarded at its abort point. A clean-copy push drains only the entries of its
line that are older than the push. Entries created after the push carry the
hold flag until the clean-copy read is done. A held entry may already read its
doubleword, but it writes only after the hold clears. Entries for one doubleword
write in creation order.

Two entries of one doubleword do not each need a read. When the only older
entry of an entry's doubleword has the same transactional, write-set, hold
and hart flags, the younger entry takes its bytes below its own and the older
entry is retired, unless the older entry uses its bank in that cycle. A
partial entry whose only older entry is full and of another class copies the
missing bytes from it instead, where every hart that sees the younger entry
also sees the older one and an abort that drops the older entry also drops
the younger one. A held entry behind a plain partial entry is therefore full
before the clean-copy read, and a further entry of a doubleword adds at most
one cycle to a drain.

The bank requests (``smb_rd_*``, ``smb_wr_*`` and ``smb_aged``) are formed
from registers of the merge buffer alone. Each entry compares its line with
every drain (``snp_drain_*``, ``ev_drain_*`` and the clean-copy line) and
registers the result as its urgent flags, so an entry turns urgent in the
second cycle of a drain. The busy outputs (``snp_drain_busy``,
``ev_drain_busy`` and ``smb_cc_busy``) still compare in the cycle itself,
because an eviction or clean-copy line read must never pass an entry of its
line. No drain input reaches a bank request in its own cycle. In the first
cycle of a drain the bank picks stay as they were, which can delay such a
read by one cycle.

For every pair of entries, a rank bit per kind (read or write) tells whether
the other entry goes first, either by a higher drain class or by the same
class and an earlier creation. A bank pick is one test of the bank
candidates against the entry's rank mask, and it picks the same entry as the
class choice followed by the oldest pick.

The load pipe sends the forwarding address (``fwd_set``, ``fwd_dw``) from L1,
one cycle ahead of ``fwd_valid`` and ``fwd_way_oh``. The merge buffer
compares it with every entry at the end of L1, and with the fill address for
an entry created in that cycle, so only the way match of the tag compare is
left for L2.

A merge-buffer entry may point at a way whose line has become invalid only
while a snoop slot or a queued clean copy keeps that way locked. No way is
refilled, and no invalid way is chosen as a victim, while an entry still
points at it. The merge-buffer line checker of the cache body asserts the
first rule whenever a store in S2 reads the state of an entry's set, and the
second in every cycle. Each exit point meets these rules as follows:

- An eviction drains the entries of the line before its line read, and the
  way stays locked until the read is granted. A snoop that takes data reads
  the line, or its clean copy, at once and keeps the way locked until the
  entries of the line have written.
- An abort point discards every transactional entry of the hart in the same
  cycle in which its write-set lines become invalid. The plain entries of such
  a line that are older than the line's first transactional store are older
  than its clean-copy push. The queued copy keeps the way locked. The queue
  drains these entries before its own copy read, and a snoop that reads the
  copy first keeps the way locked until they have written.
- A plain store that performs on a write-set line of its own hart has an
  undefined outcome. Its entry is marked and is discarded at the hart's abort
  point like a transactional one, and such a store does not perform in the
  abort-point cycle itself but is held.
- A line with a merge-buffer entry is dirty, so a snoop that invalidates it
  takes data and keeps the way locked until the line has drained, unless the
  line is in a write set. Then the snoop aborts the hart and the abort point
  applies.

The held-store buffer keeps addresses, not ways, and a store in S2 takes its
way from the lookup of that cycle, with the snoop of the same cycle applied
first.

A clean-copy entry records its hart. From the commit point of that hart the
entry no longer answers snoops (it is still sent to the home), because the
array then holds the committed data and a later silent drop of the line must
not expose the pre-transaction data. At the abort point of that hart the
entry becomes an ordinary WriteBackKeep, which holds the current data.

Clean copies and snoops
-----------------------

The clean-copy queue (``rbh_st_ccq``) holds up to four copies still to be
read, in push order, and at most one per line. Its head drains its line and
reads it at clean-copy priority, below refill beats and never in a way that a
snoop drains. The read is captured by the write-back buffer in the next cycle
(``cc_cap_*``).

A snoop line read of a line whose copy is queued reads that copy as well,
wherever the copy stands in the queue. The snoop pipe names the slot on
``snp_copy_read``, the queue frees the entry, and the write-back buffer
captures the read on ``cc_cap_*`` as for a head read. The entry leaves a hole
that the read pointer skips one cycle later, and the queue counts the hole as
taken until then. A snoop line read is never granted beside a clean-copy
read, so at most one copy is read in a cycle.

A response slot sets ``copy_wait_reg`` in P2 when the line is valid and the
snoop is answered from the array, or when it is answered from the write-back
buffer whose entry has no data yet, either a clean copy of a valid line or
any entry of an invalid line.

An abort turns its hart's queued copies into write-backs, and its write-set
lines become invalid, while the copies stay queued until they are read. A
snoop that finds its line invalid in P2 therefore names the copy by the ID of
its write-back entry (``snp_copy_by_id``, ``snp_copy_id``). In P3 the queue
matches that ID and returns the copy's set and way (``snp_copy_set``,
``snp_copy_way``), which the slot keeps, and from then on the slot works as
below. The way stays locked by the queue entry. When no entry holds the ID,
the copy has already been read and the slot waits for the buffer. While the
queue reports a copy of the slot's line (``snp_copy_present``), the slot's
next line read is the copy read. The copy read waits until the cycle after P3,
because a snoop of a live write-set line aborts its hart in P3 and the W bits
of the line stay set until then. It does not wait for the entries older than
the copy, but it keeps the drain and the way lock until they have written,
because the line is already invalid and a refill of the way would otherwise
take their bytes. The write-back buffer captures the read with the bytes of
the entries that are not held, which is the line as it was before the
transactional store that pushed the copy. A slot that waits for the clean
copy takes the same bytes as its data and clears its wait for the buffer. A
slot answered from the array takes the bytes of the held entries as well, so
it never reads the line a second time. When the queue reads the copy first,
the slot clears ``copy_wait_reg`` and takes its data from the write-back
buffer or reads the line as usual.

Snoop forwarding
----------------

A snoop line read never waits for the merge buffer. In the cycle of the read
the merge buffer selects the entries of the read's set and way, leaving out
transactional and write-set entries, and for each byte keeps the youngest
selected entry of its doubleword (by ``dep_reg``). It registers two results,
each a byte mask and the data of the eight doublewords:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Entries taken
   * - ``copy_fwd_*``
     - Every entry without the hold flag, which is the line as it stood at
       the push of a queued clean copy.
   * - ``line_fwd_*``
     - The entries above, and the held entries when the slot was answered
       from the array (``snp_lr_held``), which is the line as it is now.

In the next cycle ``rbh_cache`` lays ``line_fwd_*`` over ``line_rdata`` for
the snoop pipe and ``copy_fwd_*`` for the write-back buffer. Both masks are
registered from the read request, so they are clear after eviction and
clean-copy reads. The merge buffer's forwarding mux ends in a register, so
the forwarding adds one byte select between the data macros and the units
that capture the read.

The result is the line that the drain leaves in the array. No entry of the
line writes in the cycle of the read, because the read holds the macros of
its way in every bank, and an entry that wrote earlier is in the read data.
No store joins the line after P1, because a store in S2 beside the snoop's P2
no longer finds the line unique. The entries of a line on one doubleword
write in creation order, so the youngest byte is the last one written. A
held entry writes only after the copy read, so neither the read data nor the
copy bytes contain it.

The slot data is complete in the capture cycle, and the drain goes on beside
the data beats. The checker ``rbh_snoop_fwd_sva`` replays every merge-buffer
write of a slot's set and way onto the raw read until the drain ends, and
asserts that the result equals the slot data (``a_fwd_equals_writes``). For
a slot that read only the clean copy, it also asserts that the result equals
the copy that the write-back buffer captured (``a_copy_equals_writes``). A
read that leaves the held entries out must forward the same bytes to both
(``a_copy_equals_line``).

Snoop data bound
----------------

The interface specification (section Snoop timing) bounds the second data
beat of a snoop at 14 cycles after acceptance. A snoop is accepted in P0
(cycle ``c``), and ``rbh_coh`` registers every DAT-out beat, so a beat that
the snoop pipe sends in cycle ``t`` is seen at the port in ``t+1``. Every
slot must therefore send its second beat by ``c+13``, with the credits that
the specification names.

One slot alone
~~~~~~~~~~~~~~

A slot answered from the array reads its line in P3 (``c+3``), and its
SnpResp leaves in the same cycle. The read is captured with the forwarded
bytes in ``c+4``, and the first beat leaves from ``line_rdata`` in that cycle.
A copy read waits one cycle longer, because a live write-set line keeps its
W bits until the abort point in P3 and a slot found by its write-back entry
learns its set and way in P3. A slot answered from the write-back buffer
with its data present reads the buffer in P2. A slot whose copy the
clean-copy queue reads first takes the data from the buffer's read port
instead. Any other slot holds the copy's way in ``snp_drain_ways`` from P3
on, so only a slot found by its write-back entry can have its copy read by
the queue as late as P3. From P4 on every slot reads the copy itself. The
buffer then captures the queue's read in ``c+4`` and reports the data in
``c+5``.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15 15

   * - Case
     - Read
     - First beat
     - Second beat at the port
   * - Answered from the array, with or without merge-buffer entries
     - ``c+3``
     - ``c+4``
     - ``c+6``
   * - Copy of a live write-set line
     - ``c+4``
     - ``c+5``
     - ``c+7``
   * - Copy of a line already invalid in P2, found by its write-back entry
     - ``c+4``
     - ``c+5``
     - ``c+7``
   * - Line answered from the array with its copy still queued
     - ``c+4``
     - ``c+5``
     - ``c+7``
   * - Copy found by its write-back entry and read first by the queue
     - ``c+5`` (buffer)
     - ``c+6``
     - ``c+8``

The following add nothing. A snoop line read is granted in every cycle in
which it is requested, ahead of refill beats, clean-copy and eviction reads
and every merge-buffer operation on its way. The copies queued ahead of the
line's own copy are skipped, because the snoop read is the copy read. The
number of merge-buffer entries of the line, their doublewords and their
order in the bank picks change only the time at which the drain ends, which
frees the slot's credit but does not hold its data.

Slots together
~~~~~~~~~~~~~~

The four response slots share the line-read port at one read per cycle, the
RSP channel at one response per cycle and DAT-out at one beat per cycle. Each
goes to the oldest slot that is ready, and each slot uses the line-read port
once and RSP once. An older slot therefore delays a younger one by at most
one cycle. A younger slot delays an older one only through the read port of
the write-back buffer, which goes to the snoop in P2 first, so only a slot
that waits for the buffer, and by one cycle for each younger snoop. Let
``E`` be the cycles from acceptance to the first cycle in which a slot alone
can send its first beat. From the table, ``E`` is at most 5 for a slot that
reads its line and 6 for one that waits for the buffer.

Take a slot ``j`` and the last cycle ``t0`` before its second beat in which
DAT-out was idle or carried a beat of a younger slot. Every beat from ``t0``
to the second beat of ``j`` belongs to one of ``n`` slots that are ``j`` or
older and whose data was complete in ``t0`` or later. Let ``s`` be the oldest
of them, accepted in cycle ``a``. The ``n`` slots were accepted in different
cycles, so ``j`` was accepted in ``a+n-1`` or later, and its second beat
leaves by ``t0+2n-1``. Slot ``s`` is ready by ``a+E`` alone and later by one
cycle for each older slot in flight, of which there are at most ``4-n``, so
``t0`` is at most ``a+E+4-n``. The second beat of ``j`` then leaves by
``a+E+3+n``, which is at most ``E+4 = 9`` cycles after the acceptance of
``j``, and is seen at the port 10 cycles after it. When ``s`` waits for the
write-back buffer, the younger slots of the ``n`` can delay it as well, so
``s`` is ready by ``a+6+3`` and the second beat of ``j`` leaves by
``a+8+2n``, which is at most 13 cycles after the acceptance of ``j``. It is
seen at the port 14 cycles after it, which meets the bound with no margin.
A slot that frees and takes a new snoop inside this window must first return
its credit, which moves the new acceptance later by more than its two beats.

Measured bound
~~~~~~~~~~~~~~

The second data beat at the port, in cycles after acceptance, is the
largest over the seeds of each test of ``make dir-st``, run on the RTL of
this section. Every figure is within the 10 cycles derived above for slots
that read their lines.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Test
     - Largest
   * - ``snoop_queued_copies``
     - 7
   * - ``snoop_queued_copies_full``
     - 9
   * - ``snoop_after_abort_copy``
     - 8
   * - ``snoop_drain_refill_way``
     - 7
   * - ``snoop_commit_queued_copy``
     - 7
   * - ``snoop_commit_copy_burst``
     - 9
   * - ``snoop_bound_commit_burst``
     - 10
   * - ``snoop_bound_four_ways``
     - 10
   * - ``snoop_bound_mixed_slots``
     - 10
   * - ``snoop_bound_class_change``
     - 10
   * - ``snoop_bound_refill_traffic``
     - 9
   * - ``snoop_rank``
     - 10
   * - ``snoop_bound_random``
     - 10

Wbuf reservations
-----------------

The store port opens for a cycle only if ``wb_rsv_room`` was high at the end
of the previous one. That output promises a reservation in the next cycle,
whatever the victim and reservation traffic of the current one, so a
transactional store from the port always gets one. Woken and held
transactional stores enter S0 only while ``wb_rsv_ok`` is high. The store pipe
raises ``wb_rsv_req`` for every transactional store that enters S0. The store
keeps the reservation until S2, where it either allocates its clean-copy entry
(``cc_alloc_valid``, which consumes the reservation) or releases it
(``wb_rsv_rel``). A store discarded by an abort releases its reservation.
``wbe_ready`` for victim entries is high only while at least two free entries
are unreserved.

Both builds have eight write-back-buffer entries, which IDs 16 to 23 name on
the coherence port. The proofs build ``rbh_cache`` with four. ``WBUF`` must be
4 to 8, and the bound checker of the buffer flags any other size at
elaboration, because below four the reservations of stores in S0 to S2 can
keep a victim from its two entries.

Misses, wake-ups and MSHR slots
-------------------------------

A load in L2 presents itself to the MSHRs (``ldm_valid``) when it missed or
when it is cacheable, not discarded, and not a woken request. The MSHRs answer
combinationally with ``ldm_match`` (an entry holds the line) and ``ldm_park``
(the load was taken into an entry, either a match with a free slot or a newly
allocated entry for a miss). A load that is presented, hit, and not matched is
answered by the pipe. A load that is matched or missed but not parked goes to
the replay queue. Stores do the same at S2 through ``stm_*``, where
``stm_shared`` marks a hit on a shared line (an Upgrade) with its way in
``stm_way``. A store that is not parked is held (see `Held-store buffer`_). A
load and a store that both miss on one line in one cycle share one new entry.

Loads and stores of one hart are ordered without holding either port. Every
store that a fresh load (one in its first pass from the port) must see is, when
the load is in L2, either in S2, in the merge buffer, in the held-store buffer
or parked in an MSHR. Every held store is older than a fresh load. The
load pipe therefore presents each fresh or replayed load in L2 to the store
pipe (``ldchk``):

- A store of the same hart in S2 for the first time, to overlapping bytes, is
  accepted in the same cycle as a fresh load and is older. When it performs in
  this cycle its bytes are forwarded over the merge buffer's bytes, and
  otherwise the load replays. The store pipe drives those bytes on
  ``fwd_mask`` and ``fwd_data`` without waiting for the perform decision,
  because a load that replays drops its data. The doubleword compare is made
  one cycle earlier. The load pipe compares its load in L1 with the store in
  S1 (``stchk_dwa``) and registers the result, which it drives as
  ``ldchk_same_dw`` in L2, because both pipes advance every cycle.
- A held store to overlapping bytes makes the load replay when it
  is older. A fresh load treats every held store as older, and the hold slots
  occupied at that point, plus the slot that a push takes in the same cycle,
  become the load's hold mask (``ldchk_hold``). The mask travels with the load
  through the replay queue and L1 and L2, and a bit is cleared when its slot
  is freed.
- A store parked in an MSHR is found by the load's own MSHR match.

A replayed load must not see a younger store. A store in S2 for the first time
is younger than every load in the replay queue and every replayed load in L1
or L2, and a store retried from hold slot ``k`` is younger than those loads
whose mask lacks bit ``k``. The store pipe probes the load pipe with its S2
store (``stblk``), and a store that overlaps such a load neither performs nor
parks but is held, or held again. No younger overlapping store
reaches the merge buffer or the array while an older load of its hart waits
to replay, so a replayed load may forward from every merge-buffer entry. The
held-store buffer keeps the order of each line and a store only waits for
older loads, which only wait for older stores, so the wait always ends.

Both core ports drive ready from flops only. Each pipe keeps a port-open
register. A request promised a slot goes ahead of wake-ups, replays and
held-store retries. The load pipe opens its port only when its wake-up skid
register and its replay queue end the cycle empty, and a load wake-up or
replay that has to wait closes the port for the next cycle.

The store pipe decides from its own flops and ``wb_rsv_room`` only, because
the S2 outcome, the store valids and the wake-up valid arrive late in the
cycle. It counts every store in S1 and S2, and one in S0, as a merge-buffer
fill. Every port store among them counts as a hold push, and S0 holds one
whenever the port is open or the skid register is full. No held store is
counted as leaving. The port opens when, after all of these, the merge
buffer and the held-store buffer keep room for the next store, and for one
more in the two-hart build. It also stays closed for one cycle when a held
store was eligible to retry, a store wake-up was refused in the previous
cycle, or a copy-B tag write waits while the store in S1 looks up copy B
(``st_tag_wait`` from ``rbh_arrays``, which is set once the write has waited
a cycle), while the port could take a store. A refused wake-up therefore enters one cycle later
than it would with an exact count.

While a copy-B write waits and the store in S1 looks up copy B, S0 takes
no wake-up or retry either, so S1 is empty one or two cycles later (two when
a store waits in the skid register) and the write is granted before it
reaches the four cycles after which ``rbh_arrays`` would take a store's
lookup. A killed or uncacheable store in S1 makes no lookup, so the write is
granted in that cycle and S0 stays free for a wake-up or a retry. A wake-up and
a retry that both want a free S0 take turns (``retry_turn_reg``). The write
then needs at most every second free S0 cycle, because it is granted in the
cycle after the one it kept free, and the next write cannot wait before the
third cycle after a grant (the MSHR tag stage asks for no copy-B write in the
cycle after a grant, which ``rbh_cache_sva`` asserts). A free S0 cycle comes at least
every third cycle while a retry or wake-up waits, so the oldest eligible held
store enters within 12 cycles and a refused wake-up within 13.
``rbh_stpipe_sva`` checks both bounds, counting only cycles in which the
merge buffer has room.

A store that performs in S2 is counted as a hold push all the same, so the
held-store buffer needs more entries than an exact count would. With 8
entries the port stays open with up to four held stores (three in the
two-hart build).

MSHR allocation
---------------

A new entry is visible to the CAM from the cycle after allocation. Its victim
is found later in a three-stage pipeline shared by the whole MSHR file (tag
read, victim choice, eviction), which can start a new allocation every cycle.
Beside the eviction stage sits one waiting-eviction register. Victim choice
excludes the ways held by entries of its set and the ways in the eviction
stage and the waiting register, so no way is chosen twice. A victim that finds
the eviction stage still busy is dropped, and its entry tries again after
three cycles. A copy-A tag write lets a victim tag read go first, because it
only has to land before the fill. For the same reason it lets one port load
(``ld_tag_fresh``) go first (``tw_a_waited_reg``), so the tag writes that
trail a burst of misses do not make sparse hits behind the burst replay.
Replayed and woken loads never hold it off, so a write still lands while a
replay chain keeps the ports closed. The victim tag read in turn waits while a
load asks for copy A, for at most 20 cycles, so a burst of misses reaches the
MSHRs on consecutive cycles and is then allocated one per cycle, instead of
making its own loads replay. Only loads that can still make progress hold the
read off:

- a woken load (``ld_tag_woken``) always, because its entry has to finish,
- a fresh load from the port (``ld_tag_fresh``) while an MSHR is free after
  the load in L2 and the store in S2 have taken theirs.

A replayed load does not hold the read off on its own. When a burst has more
misses than there are MSHRs, the loads that found no entry replay in nearly
every cycle and wait for these very allocations, so a wait for them would let
the reads leave only once every 21 cycles. A hit that loses copy A to a victim
tag read replays.

A victim tag read that takes copy A from a load of any kind and whose
allocation then fails owes copy A to the next load (``load_owed_reg``). The
allocation fails when it is dropped at victim choice, cancelled, or bounced
off a full waiting register. The next victim tag read waits while a load asks
and the debt is open, and the debt is cleared when a load asks for copy A
while neither a victim tag read nor a copy-A tag write does.
This keeps a hit moving while the MSHRs are full and their evictions bounce
because the home withholds its write-back acknowledgments. The victim tag read
is then retried in nearly every cycle, and without the debt a replayed hit
would wait for the acknowledgments. An allocation that succeeds owes nothing,
so a burst of misses is still allocated one per cycle. ``rbh_mshr_sva``
rebuilds the debt from the grants and the allocation events, and asserts that
the victim tag read yields to a load while it is open
(``a_vt_repays_load``) and to no replayed load otherwise
(``a_vt_replay_no_hold``).

The debt gives the bound of a hit in the interface specification. A hit that
enters in cycle e asks for copy A in L1 in e+1. A victim tag read that refuses
it there reaches victim choice in e+2 and the E stage in e+3. With the
write-back buffer full the E stage resolves in its first cycle, so a bounce or
cancel opens the debt from e+4. The refused hit is pushed into the replay
queue from L2 in e+2 and popped into L0 in e+3, so it asks for copy A again in
e+4, the first cycle in which any load can take the debt. The victim tag read
then yields, and with no copy-A tag write waiting the hit is granted and
responds in e+6. An allocation dropped at victim choice opens the debt one
cycle earlier, when another load in L1 can take it, and a successful
allocation opens none.

An eviction that needs a write-back-buffer entry (a WriteBack or an Evict)
and cannot take it in its cycle moves into the waiting register, with its
entry, set, way, victim tag, kind and signature bits. It cannot take the entry
while ``wbe_ready`` is low, while its line drains from the merge buffer, or
while its line read is not granted. The eviction stage is then free for the
next victim, so a miss that needs no entry (an invalid way or a silent drop)
is allocated and sends its request while the older eviction waits for the
home's acknowledgments. The table lists what the eviction stage does with its
victim.

The signature bits and a kind that depends on the read set
(``RBH_VK_WB_KEEP``, ``RBH_VK_SILENT``) are taken at victim choice, from R
bits that clear at the end of a commit or abort point. The eviction stage and
the waiting register therefore clear the bit of a hart at its commit or abort
point, including a victim chosen in the point cycle. An insert presented in
the point cycle itself is dropped by the signature, whose clear wins, so the
late commit point stays off the insert port. A victim that is left in no read set becomes an ordinary
eviction, a WriteBackKeep turning into a WriteBackRelease and a silent drop
into an Evict. An eviction that leaves in the point cycle itself keeps the
kind of a read-set line, because the line was still in the read set when it
left. ``rbh_mshr_alloc_sva`` checks that the bits are clear and no insert of
the hart is made in the cycle after a point, and that the kind matches the
bits.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
     - Event to the entry
   * - Go
     - The victim needs no entry, or the waiting register is empty and the
       entry, the drain and the line read are all available.
     - ``alloc_done``
   * - Cancel
     - A pipe stage holds the victim line (see `Same-cycle rules`_).
     - ``alloc_fail``, retry after three cycles
   * - Wait
     - The victim needs an entry that it cannot take now, and the waiting
       register is empty.
     - none, the eviction moves to the waiting register
   * - Drop
     - The victim needs an entry and the waiting register is full, which
       means ``wbe_ready`` is low.
     - ``alloc_fail``, retry after three cycles
   * - Hold
     - The waiting eviction owns the event ports.
     - none

An entry whose eviction is dropped this way is marked as bounced until the
waiting register empties, and the tag read picks it only when no unmarked
entry is ready. Round robin applies within each group. A miss that can
proceed, such as one to a free way, then enters the pipe in its first ready
cycle instead of waiting behind up to 15 retries that must bounce again, so
its read leaves as soon as with the wbuf empty. ``rbh_mshr_sva`` checks the
order of the pick (``a_bounced_pick_last``).

While the register is full, misses to its set are not picked for a tag read,
and a victim of that set in victim choice is dropped, as is one of the set
of an eviction that moves to the register in that cycle. No miss can then
pass the older eviction in its own set or take its way. A miss to the
evicted line itself follows the eviction's write-back as before. The victim
stays valid until the eviction goes, so an access to it hits and cancels the
eviction, and afterwards the request of a new miss to the line waits while
the wbuf holds it. Misses to the line of the waiting entry merge into that
entry as secondaries. An eviction still never takes the last free entry,
because ``wbe_ready`` needs two unreserved entries (see `Wbuf
reservations`_).

The waiting register and the eviction stage share the event ports
(``alloc_done``, ``alloc_fail`` and their ID and way, ``alloc_upd_*`` and
``sig_ins_*``). The waiting eviction owns them while ``wbe_ready`` is high or
the eviction stage is empty, and the stage owns them otherwise. The choice
reads flops and ``wbe_ready`` only, so the victim's set and way reach the
line decode of ``rbh_arrays`` before the late grant decision. The drain and
line-read requests (``ev_drain_*``, ``ev_lr_*``) and the wbuf entry request
(``wbe_*``) name the waiting eviction whenever the register is full. The
stage's own eviction can then go only if it needs no entry. ``rbh_mshr_sva``
checks the register (``a_wait_*``).

MSHR requests and wake-ups
--------------------------

MSHR requests are staged round robin among the entries that are ready to send,
starting after the entry staged last. The stage takes the next request in the
cycle in which its request leaves, so requests can leave on consecutive
cycles. A staged request that ``wbq_hit``
cancels is staged again only after the other ready entries, so every entry
waiting to send is staged within ``MSHRS`` picks.

An entry parks a new request in its lowest free slot and records it in an
age matrix as younger than every live request, so slots freed by wake-ups or
an abort are used again. A slot freed while the entry wakes its requests
stays unused until CompAck, which bounds the requests served by one response.

A parked request is wakeable when no older live request of its hart in the
entry, parked or in flight, is ordered ahead of it. Two requests of one hart
are ordered when they overlap in bytes of one doubleword and at least one is a
store. A transactional store is also ordered behind every older plain store
of its hart, wherever its bytes are. Without that rule a transactional store
to another doubleword could be performed first, make the line a write-set
line and push its clean copy, and the plain store performed after it would
be lost at an abort. Every store of an entry is to one line, so the rule
costs nothing beyond the order of the stores of one hart across TBEGIN.
``rbh_mshr_entry_sva`` checks that no transactional store is woken with an
older plain store of its hart still live in the entry.

The held-store buffer keeps the same order without a rule of its own. A
store from the port is held behind every held entry of its line and hart,
in flight or not, and a held store retries only after every older entry of
its line is in flight. A store in S2 that finds an MSHR entry for its line
parks in it or is held, and is never performed past a store parked there.
The two-hart skid registers hold stores of the other hart only.

Each pipe has a wake-up register, loaded with the oldest wakeable request of
the entry picked round robin, so ``wkl_*`` and ``wks_*`` come from flops and a
request is in flight from the cycle it is picked. The age and round-robin
choices do not read ``abort_point``, because it arrives late in the cycle. In
the abort-point cycle an entry can therefore offer a transactional request of
the aborting hart, which the abort discards. Such a pick is cancelled after
the round robin, and that pipe gets no wake-up in the cycle.

The load pipe takes every wake-up (``wkl_valid``) ahead of the replay queue,
either in the cycle it is offered or, when a port load was promised that
cycle, later from its skid register (two entries deep in the two-hart build).
The store pipe accepts one
when ``wks_ready`` is high, which guarantees a merge-buffer entry, and the
register holds it until then. A transactional store waiting in that register
is dropped at the abort point of its hart, because it could otherwise reach
the store pipe after the abort is acknowledged. A store that waits there while
its entry yields to a write-back is parked again in its slot (see `Reads and
write-backs of one line`_). A woken request is in flight until its pipe reports
``wkf_valid`` in cycle 3 after it entered the pipe, with the MSHR id and slot.
``wkf_ok`` means it completed (responded, performed or was discarded).
Otherwise ``wkf_why`` gives the reason (``RBH_WKF_RETRY`` for a lost port, a
cross-hart or ordering conflict, or a clean copy that cannot be pushed yet,
``RBH_WKF_ABSENT`` when the line was not found, ``RBH_WKF_SHARED`` when a store
found it shared) and the request goes back to its slot and is woken again
later. A woken request never enters the replay queue or the held-store buffer.
When a woken request comes back with ``RBH_WKF_ABSENT`` or ``RBH_WKF_SHARED``,
its entry wakes nothing more. Once every request in flight has come back, the
entry sends CompAck and then a new request for the line with the same ID, a
ReadUnique when a store remains and a ReadShared otherwise. The remaining
requests keep their order and wake after the new fill. An entry whose line
has a write-back waiting for its CompAck also stops waking, and wakes the
rest after the CompAck without a new request (see `Reads and write-backs of
one line`_).

An Upgrade entry whose shared copy a SnpInvalidate takes (``snl_valid``) keeps
its Upgrade and its way. From then on it expects refill data and no
UpgradeGrant, also when the request has not yet left, for example while it
waits for a write-back of the same line.

Held-store buffer
-----------------

``rbh_st_hold`` keeps up to 8 held stores in free slots, so a held store
never blocks the stores behind it. Each entry records its store, what it
waits for (``RBH_HOLD_WAIT_*``), a ready flag, an in-flight flag, a row of an
age matrix (the entries that are older) and a row of a same-line matrix (the
older entries of its line that it must follow). A column clears when its slot
frees, so a new entry takes any free slot. The lowest free slot is kept in a
register (``push_oh_reg``), updated with the pushes and frees of each cycle,
so the late push decision of S2 only gates it on its way to the entry. The
load pipe gets this register itself on ``hold_push_slot`` in every cycle, and
a replaying fresh load takes that slot into its mask whether or not the store
in S2 is pushed.

A store in S2 from the port is held behind a held entry of its line in these
cases, and the entry goes into its same-line row when it is pushed:

- the entry is of the same hart,
- the entry was pushed in the previous cycle and the S2 store waited beside
  it in the skid register (``pair_reg``, ``s2_late_reg``),
- the entry waits for ``SLOT`` or ``MSHR`` and the S2 store misses or finds
  its line shared (``need_line``).

Any other held entry of the line belongs to the other hart and is passed, so
a store that hits a unique line is performed at once, and the two harts'
stores to the line are ordered by their perform cycles. The last case keeps
a held store that waits for an MSHR slot or an MSHR from losing each freed
one to newer misses of the other hart. It needs the tag compare, so it is
kept out of ``perform``, which never holds for a store that needs its line.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Wait
     - Held when, in S2
     - Ready when
   * - ``NONE``
     - The line has older held stores that it follows, the tag read was
       lost, or a snoop, clean copy or cross-hart check stopped it
     - At once. The same-line row still holds it back.
   * - ``SLOT``
     - ``stm_match`` without ``stm_park``. The entry records
       ``stm_match_oh``.
     - ``st_room`` is high for the recorded MSHR (``room_one`` or the entry
       is free).
   * - ``MSHR``
     - A miss or upgrade with no MSHR match and no free MSHR
     - ``st_free`` is high.
   * - ``LOAD``
     - ``stblk_hit``
     - A load response of the hart, a load of the hart in L2 that
       ``ldchk_hit`` does not stop, or the hart's abort point.

The MSHR outputs are levels taken from the entry flops, and every waiting
entry samples them in every cycle, so no freed slot is missed. A store that
fails its retry samples the level of its S2 cycle again, so an event seen
while it was in flight is not lost either.

An entry is eligible to retry when it is ready, not in flight, not being
discarded, every older entry of its line is in flight, and (for a
transactional store) ``wb_rsv_ok`` is high. The oldest entry is found both
with and without the transactional entries, and ``wb_rsv_ok`` selects
between the two, because it settles late in the cycle. The oldest eligible entry enters
S0 when the port does not take S0, no copy-B write waits for it, and no
wake-up has the turn, and it carries its one-hot
slot through S1 and S2 (``s1_slot_reg``, ``s2_slot_reg``). In S2 a retried
store with an older entry of its line still held is held again, so a younger
same-line store that entered right behind an older one never passes it. The
S2 outcome then frees the slot (performed, parked or discarded) or returns
the store to it with a new wait.

At an abort point every transactional entry of the hart that is not in
flight frees its slot at once. An entry in flight is marked dead and frees
its slot when it leaves S2, because the pipe still carries the slot number.
Freed slots are reported to the load pipe on ``hold_pop_slot`` in the cycle
after they are freed, so a load's hold mask (``ldchk_hold``) keeps naming the
held stores that are older than the load. A slot offered on
``hold_push_slot`` and not written is reported in the same way. Both are
taken from a register, so the S2 outcome and the abort point stay off the
load pipe's masks. A mask bit of such a slot is left for one cycle, in which
the slot is not live, so it finds no held store and names no store in S2.
The bit is cleared before a store written into the slot can be live.

A woken load skips the store check, because every older store to its line
is older in its entry, which wakes requests in age order, or has performed.
A woken store is never blocked by a replayed load, because it was parked only
when no older overlapping load of its hart was waiting to replay.

The store pipe drives the drain registers that close both ports of a hart
while a replay chain drains (interface specification, section Replay
chains). ``rbh_st_hold`` reports, per hart, the entries held for ``LOAD`` or
``NONE`` that follow no entry of their line waiting for ``SLOT`` or ``MSHR``
(``drain``), and the same entries per slot (``slot_short``). A load in L2
that ``ldchk_hit`` stops on such an entry, or on the store in S2 while that
store is pushed with one of these waits, starts a closure. The early start
compares the hart and doubleword address of the load that ``rbh_cache``
reports refused in L1 (``ld_refuse``, with ``ld_tag_hart_oh`` and
``ld_tag_dwa`` from the L1 flops of the load pipe) with the port store in
S0, and that store's address with the port load accepted in the same cycle
(``ld_addr``). Byte enables are not compared, so a refused load of the
doubleword starts a closure even where it does not overlap the store. Each
hart has a closing flop (``close_reg``) and a counter of closed cycles
(``count_reg``). ``drain_hold`` is ORed into ``port_hold`` at both pipes, so
ready still comes from flops, and ``rbh_stpipe_sva`` checks the bound of 16
cycles (``a_drain_bound``).

Port skid registers
-------------------

In the two-hart build each pipe has one port skid register, and both harts
see ready high whenever the port is open, the skid register is empty and the
hart's port is not held. When both harts are accepted in one cycle, one
request enters L0 or S0 and the other is written into the skid register. In
the next cycle the skid register enters ahead of everything else, and ready
is low for both harts, so a request never waits more than one cycle and the
skid register never holds more than one. The one-hart build generates no skid
register. Both pipes build theirs from ``rbh_skid``, a valid flop and a payload
register that reads as zero while empty.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Contents
   * - Load pipe skid
     - Hart 1's load (hart 0 always enters first), its tx flag as qualified
       by the transaction state of the acceptance cycle, and a discard flag
       for a transactional load of a hart that was aborted or at its abort
       point in that cycle.
   * - Store pipe skid
     - The store of the hart that waits, with its tx, drop and reservation
       flags taken in the acceptance cycle. Hart 0's store enters first unless
       ``ld_accept`` shows that only hart 1's load was accepted in that cycle.
   * - Load pipe wake-up spare
     - A second wake-up skid entry. The port can take L0 in two cycles
       running (a port load, then the skid register), so a second wake-up can
       arrive while the first one still waits.

The store order rule keeps a store from entering after a load of its hart
accepted in the same cycle, which the L2/S2 check would read the wrong way
round. The opposite case cannot be avoided by the order rule. A load that
waited (accepted in cycle ``t``) can reach L2 beside a store of its hart that
was accepted in ``t+1`` and did not wait. Each pipe therefore carries a late
bit through its stages (``l1_late_reg``, ``l2_late_reg``, ``s1_late_reg``,
``s2_late_reg``). When a late load meets a store in S2 that is not late, the
store is younger. The store pipe then leaves it out of the load's check and
forwarding (``ldchk_late``), the load pipe leaves its hold slot out of the
load's hold mask, and the store is blocked by the load like any store that
meets an older load (``stblk_direct``).

A held store takes its write-back-buffer reservation in the cycle it enters
S0, one cycle after the ``wb_rsv_room`` promise covered, and a victim may
have taken the last unreserved entry in between. It then enters without a
reservation (``skid_rsv`` low), and in S2 a clean copy that it would need
blocks it (``rsv_missing``). The store is held and retries with
a reservation like any held store.

Refill and fill
---------------

Refill beats from ``rbh_coh`` land in the refill buffer, whose size equals the
DAT credits (``RFB_BEATS``). Each beat is written to its four banks of the
reserved way when the bank port is granted, and ``rfd_release`` returns one
credit per beat written. A beat whose way a snoop drains waits at the head of
the buffer, and the beats behind it wait too. In the cycle in which the last beat is written, the
entry queries every signature (``sfq``), and in the next cycle it drives
``fill_upd`` with the granted state and ``fill_upd_rset`` set for each hart
that is transactional and hits. Wake-ups start in the cycle after that.

Reads and write-backs of one line
---------------------------------

``rbh_coh`` takes one request per cycle on REQ out, round robin between the
MSHR request staged in ``rbh_mshr`` and the request that ``rbh_wbuf``
presents, which is its lowest-numbered entry that may send. Two combinational
checks keep the reads and write-backs of a line apart, one for each
direction.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - High when
     - Effect
   * - ``wbq_hit``
     - ``rbh_wbuf``
     - a valid write-back-buffer entry, sent or not, holds the line of the
       staged MSHR request (``wbq_line``)
     - ``mreq_valid`` is low, so the read waits for the acknowledgment
   * - ``wreq_hold``
     - ``rbh_mshr``
     - an MSHR entry whose read is open holds the line of the presented
       write-back (``wreq_line``)
     - the write-back takes no turn in the REQ round robin

An entry's read is open in its wait, wake-up and CompAck phases, from the
cycle after its request is taken to the cycle in which its CompAck is taken
(``read_open``). A CompAck taken in cycle ``t`` is on the port in ``t+1``, and
a write-back held until ``t`` can be taken in ``t+1`` at the earliest, so it
is on the port in ``t+2``. A read and a write-back of one line are never both
ready in one cycle, because a valid entry of the line drops the read through
``wbq_hit``. A write-back entry created in the cycle in which the read is taken
presents itself in the next cycle at the earliest, when the entry is already
waiting, so the hold needs no bypass. The WriteBack's data beats follow its
request as before, because the buffer offers a beat only for a sent entry.

The hold path runs from the buffer's send choice through its line multiplexer
to the 16 line compares of the entries, their OR and the arbitration into the
REQ flops, ``mreq_ready`` and ``wreq_ready``. It mirrors the path of
``wbq_hit``, which runs from the staged request through a 16-way line
multiplexer and 8 compares into the same arbitration. In the unit layouts the
compares and the OR are the only logic between the input and output budgets
of ``rbh_mshr``.

The buffer presents its lowest-numbered entry that holds its data and has no
older unsent entry of the same line, whatever the order in which the entries
were created. A held entry therefore keeps every higher-numbered entry off the
port until the CompAck, and loses the port only to a lower-numbered entry that
becomes ready. The CompAck must never wait for the buffer. Before its CompAck
an entry waits for its data or grant, for its parked requests to be woken, and
for an RSP-out credit. The data and the credits come from the home, which
serves the read without any other request of this cache. Loads and plain
stores are woken without the buffer, but a woken transactional store enters S0
only when it can take a buffer reservation, and it holds none while it waits
in the store wake-up register. The buffer may be full behind the held entry
(the ``yield_wake_store`` test builds this case), so an entry yields to a
write-back of its line. While the presented write-back matches it
(``yield_reg``, registered from the hold compare), the entry wakes no further
request and lets the woken ones return. A store of the entry that waits in the
store wake-up register and is not taken is cut there (``st_drop``) and parked
again, with its slot kept live and its order kept. The entry then sends its
CompAck. Because the yield is registered, the entry can still wake one request
in the first cycle in which the write-back is presented. A store woken then
either enters S0 or is cut in the next cycle, and a load returns from its
pipe, so the window delays the CompAck by a few cycles and no more.

Requests still parked are woken after the CompAck in a second wake-up, on the
line and way that the entry still holds (``acked_reg``), and the entry then
ends without a second CompAck. The read is closed by then, so the write-back
leaves, and the buffer sends the entries behind it, which frees entries for
the reservations of the woken stores. A snoop in the second wake-up is
answered from the line's state like that of any line in the cache, and a
woken request that finds the line gone asks for it again with a new request,
which ``wbq_hit`` keeps behind the write-back. Each held write-back thus
waits for one CompAck, and that CompAck waits only for the home and for pipe
passes of requests already woken, so the buffer always drains.

``rbh_coh_sva`` records the reads open on the port and asserts that no
WriteBack or Evict of such a line is sent, in every test
(``a_wb_after_compack``). ``rbh_mshr_sva`` asserts that a store of a yielding
entry that the store pipe does not take is gone from the store wake-up
register in the next cycle (``a_yield_store_parked``).

Signature
---------

A query presented in cycle ``t`` returns its hit in cycle ``t+1``. The hit
includes an insert of the same line made in cycle ``t``, and is forced low when
the signature clears in cycle ``t``. The hash matrices are reloaded from the
seed registers in every cycle in which the hart has no transaction, so a new
seed takes effect at the next outermost TBEGIN.

Protocol errors
---------------

``rbh_coh`` flags DAT-in beats whose transaction ID expects no data and
RSP-in messages whose ID expects no such response. ``rbh_snoop`` flags a snoop
to a line whose MSHR has received data but not yet sent CompAck. Each flag is
a one-cycle pulse to ``rbh_csr``, and the offending message is dropped.

The expectations come from the entries as flags (``exp_grant``, ``exp_data``,
``exp_ack`` and ``exp_evict_ack``). A write-back-buffer entry raises
``exp_ack`` only after both of its beats have left, and it is freed in the
cycle in which the acknowledgment is taken. An MSHR entry that takes its
UpgradeGrant lowers ``exp_data`` in that same cycle and keeps it low through
a flag (``granted_reg``) until its next request, so a beat that arrives
beside or after the grant is dropped.
