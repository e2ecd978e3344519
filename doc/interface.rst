Interface specification
=======================

Ribadeo-HTM is a 64 KiB, 8-way, write-back L1 data-cache controller with
best-effort hardware transactional memory. Lines are 64 bytes, so the cache
has 128 sets. It serves one or two hardware threads (harts) of a core through
the core port, keeps itself coherent with a directory home node through the
coherence port, and is configured through an APB slave. It tracks, per hart,
the lines that a live transaction has read (R bit) and written (W bit). Read-set
lines that are evicted are remembered in a per-hart 4,096-bit signature.
Conflicts are resolved requester-wins: the cache that receives a conflicting
snoop aborts its own transaction.

This document specifies everything that can be seen at the ports and in the
registers. You can write a reference model and the tests from it without
reading the RTL. Names of signals, widths and encodings are those of the two
top-level modules and of the shared definitions header (``rbh_defs.vh``),
whose ``RBH_*`` macros carry the numeric values given here.

Addresses are physical and 44 bits wide. A line address is the byte address
without its low six bits (``addr[43:6]``, 38 bits). Data is little-endian: byte
lane ``i`` of a 64-bit bus (bits ``8i+7:8i``) holds the byte at offset ``i`` of
the doubleword, and byte ``j`` of a 256-bit beat holds byte ``j`` of its half
of the line.

Build variants
--------------

Two builds ship, both from one source.

.. list-table::
   :header-rows: 1

   * - Top module
     - ``NUM_HARTS``
     - Notes
   * - ``rbh_top_st``
     - 1
     - One core port.
   * - ``rbh_top_smt2``
     - 2
     - Two core ports sharing the arrays, MSHRs, write-back buffer and
       coherence port. Each hart has its own transaction state, R and W bits
       and signature.

Every core-port signal is a vector over the harts. Hart ``h`` uses bit
``[h]`` of a one-bit signal and bits ``[h*W +: W]`` of a ``W``-bit signal. The
coherence port and the APB port are shared. The differences of the two-hart
build are collected in `Two-hart build`_.

Both tops take the size parameters below, and both ship with the values of
the second column. Smaller sizes are built only for the formal proofs and the
layout runs. A value outside its range stops elaboration in Verilator, slang
and Yosys with an error that names the parameter (for example ``rbh_cache:
MSHRS must be a power of two from 2 to 16, not 32``). The upper limits come
from the transaction IDs, the one-bit hart field and the per-hart blocks of
the register map (``RBH_HARTS_MAX``, ``RBH_MSHRS_MAX`` and ``RBH_WBUF_MAX`` in
``rbh_defs.vh``). Verilator reports the error as ``USERFATAL``, which stops
it unless warnings are made non-fatal, and ``make lint`` checks that each top
is rejected with two such overrides.

.. list-table::
   :header-rows: 1
   :widths: 18 14 26 42

   * - Parameter
     - Shipped
     - Range
     - Limited by
   * - ``NUM_HARTS``
     - 1 or 2
     - 1 to 2
     - The hart field and the two per-hart register blocks.
   * - ``SETS``
     - 128
     - power of two, 2 or more
     - The set index of the line address.
   * - ``WAYS``
     - 8
     - power of two, 2 or more
     - The PLRU tree.
   * - ``MSHRS``
     - 16
     - power of two, 2 to 16
     - IDs 0 to 15 (see `Transaction IDs`_).
   * - ``WBUF``
     - 8
     - 4 to 8
     - IDs 16 to 23. Below 4, the reservations of transactional stores can
       keep an eviction from its entry (see `Write-back buffer`_).
   * - ``SIG_BITS``
     - 4,096
     - power of two, 4 or more
     - The hash index, split into row and column.
   * - ``SNP_CREDITS``, ``RSP_CREDITS``, ``RFB_BEATS``
     - 4 each
     - 1 or more
     - The credits that the cache grants on SNP, RSP in and DAT in.
   * - ``SMB_ENTRIES``
     - 12
     - 4 or more
     - The store port's room check, which counts the stores in flight.

Clock and reset
---------------

The block has one clock (``clk``) and one synchronous active-low reset
(``rst_n``). There is no other clock domain.

While ``rst_n`` is low, in every such cycle including the first:

- every ready output (``s_ld_ready``, ``s_st_ready``, ``s_cmd_ready``) and
  every credit output (``s_snp_crd``, ``s_rsp_crd``, ``s_dat_crd``) is low,
- no valid output is asserted (``m_ldr_valid``, ``m_str_valid``,
  ``m_evt_commit``, ``m_evt_abort``, ``m_req_valid``, ``m_rsp_valid``,
  ``m_dat_valid``) and ``m_irq`` is low,
- every input valid and every incoming credit pulse is ignored. APB reads
  return zero and writes have no effect.

Reset returns all control state to its reset value: line valid, unique, dirty,
R and W bits, PLRU bits, MSHRs, refill buffer, write-back buffer, store merge
buffer, held-store buffer, replay queue, snoop response slots, every credit
counter (the cache then holds no credit on any channel), transaction state,
nesting depth, signatures and every register. RAM contents (tags and data) are
not reset and are never used before they are written.

The first cycle with ``rst_n`` high is called the first cycle after reset. In
that cycle every ready output is high, and APB may access the registers. The cache starts granting its own credits (SNP, RSP in,
DAT in) in that cycle and has granted all of them within 8 cycles. It counts
credit pulses from the home from that cycle on.

A reset of the block alone discards every line, dirty lines included, and every
outstanding request and response on both ports. Coherence with the rest of the
system is then lost unless the home node forgets this cache (its directory
entries, its outstanding transactions with it and the credits in both
directions) and the core forgets its outstanding accesses and transaction. The
testbench resets its home node and core models in the same cycles as the
block.

Core port
---------

Signals
~~~~~~~

The table gives the signals of one hart.

.. list-table::
   :header-rows: 1
   :widths: 18 6 8 68

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_ld_valid``
     - in
     - 1
     - Load request valid.
   * - ``s_ld_ready``
     - out
     - 1
     - Load request accepted when high together with valid.
   * - ``s_ld_addr``
     - in
     - 44
     - Byte address. Bits ``[2:0]`` are ignored.
   * - ``s_ld_be``
     - in
     - 8
     - Byte enables of the doubleword ``addr[43:3]``. At least one bit must be
       set.
   * - ``s_ld_tag``
     - in
     - 5
     - Returned unchanged with the response.
   * - ``s_ld_tx``
     - in
     - 1
     - Transactional access.
   * - ``s_ld_uc``
     - in
     - 1
     - Uncacheable access.
   * - ``m_ldr_valid``
     - out
     - 1
     - Load response, one cycle, no ready.
   * - ``m_ldr_tag``
     - out
     - 5
     - Tag of the load.
   * - ``m_ldr_data``
     - out
     - 64
     - Load data. Bytes outside the byte enables are zero.
   * - ``m_ldr_err``
     - out
     - 1
     - Error response. The data is zero.
   * - ``s_st_valid``
     - in
     - 1
     - Store request valid.
   * - ``s_st_ready``
     - out
     - 1
     - Store request accepted when high together with valid.
   * - ``s_st_addr``, ``s_st_be``, ``s_st_tag``, ``s_st_tx``, ``s_st_uc``
     - in
     - 44, 8, 5, 1, 1
     - As for loads.
   * - ``s_st_data``
     - in
     - 64
     - Store data. Bytes outside the byte enables are ignored.
   * - ``m_str_valid``
     - out
     - 1
     - Store response, one cycle, no ready.
   * - ``m_str_tag``
     - out
     - 5
     - Tag of the store.
   * - ``m_str_err``
     - out
     - 1
     - Error response.
   * - ``s_cmd_valid``
     - in
     - 1
     - Command valid.
   * - ``s_cmd_ready``
     - out
     - 1
     - Command accepted when high together with valid.
   * - ``s_cmd_op``
     - in
     - 2
     - TBEGIN = 0, TCOMMIT = 1, TABORT = 2, TACK = 3 (``RBH_CMD_*``).
   * - ``s_cmd_code``
     - in
     - 8
     - Software abort code, used by TABORT only.
   * - ``irq``
     - in
     - 1
     - Interrupt pending (level).
   * - ``m_evt_commit``
     - out
     - 1
     - Commit event, a one-cycle pulse in the cycle after the commit point.
   * - ``m_evt_abort``
     - out
     - 1
     - Abort event, a one-cycle pulse in the cycle after the abort point.
   * - ``m_evt_cause``
     - out
     - 3
     - Abort cause, valid with ``m_evt_abort``.
   * - ``m_evt_code``
     - out
     - 8
     - Abort code, valid with ``m_evt_abort``.
   * - ``m_evt_addr``
     - out
     - 38
     - Conflict line address (byte address bits 43:6), valid with
       ``m_evt_abort``.

Outside their event pulse, ``m_evt_cause``, ``m_evt_code`` and ``m_evt_addr``
carry no meaning.

Handshakes
~~~~~~~~~~

A request is transferred in a cycle in which valid and ready are both high.
Every ready output is driven from flops of the cache and from ``rst_n`` only,
so it never depends on a valid or a payload of the same cycle. Valid must not
depend on ready either. The core may withdraw a request that has not been
transferred, and it may change the payload while valid is low. It must
withdraw every request that follows an aborted transaction before it sends
TACK, because a transactional request presented after TACK is performed as a
plain one.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Output
     - Driven from
   * - ``s_ld_ready``
     - The load pipe's port-open register, its load skid register (two-hart
       build), the hart's port-hold and drain registers and ``rst_n``. The
       port is open in a cycle when, at the end of the previous one, the
       replay queue and the wake-up skid register were left empty.
   * - ``s_st_ready``
     - The store pipe's port-open register, its store skid register
       (two-hart build), the hart's port-hold and drain registers and
       ``rst_n``. The port is open when the merge buffer and the held-store buffer have
       room for every store in flight plus the next ones, counted as if no
       store in flight had left, and no wake-up, held store or allocation tag
       write waits for the pipe while the port could take a store (see `Held
       stores`_).
   * - ``s_cmd_ready``
     - The hart's port-hold register, its transaction state and ``rst_n``.

A load or store whose ready was high is taken ahead of wake-ups, replays and
held-store retries. A load wake-up or replay that has to wait closes the load
port for the next cycle. A store wake-up that has to wait closes the store port
one cycle later, and a held store that is ready to retry closes it for the next
cycle. An allocation tag write that has waited one cycle for the store pipe's
tag lookup also closes the store port for the next cycle, and it is written in
the cycle that the port leaves free. In the two-hart build both harts can see
ready high in the same cycle and both can be accepted. A request that cannot
enter its pipe at once then waits one cycle in the skid register of its
channel (see `Two-hart build`_). Both ports of a hart also close while a
replay chain of the hart drains (see `Replay chains`_).
The store port also stays closed while fewer than three write-back-buffer
entries are free of reservations, because every transactional store reserves
one entry in its acceptance cycle for a possible clean copy.

Responses have no ready and last one cycle. There is one load response and one
store response per hart at most in any cycle. Every accepted load and store
gets exactly one response, except transactional accesses that an abort
discards and accesses dropped by the rules of `Transactions`_. Responses of
one hart can come in any order, identified by their tags. The cache places no
rule on tag reuse.

Accesses
~~~~~~~~

An access covers the doubleword ``addr[43:3]`` with its byte enables. Accesses
of one hart to overlapping bytes take effect in acceptance order, so a load
returns the bytes of the youngest older store of its hart to those bytes. A
store and a load of one hart accepted in the same cycle are ordered store
first. All other accesses may complete out of order.

A store response means that the store has been performed. A plain store is
then visible to every later access of any hart or cache. A transactional store
is then visible to later accesses of its own hart, and to everyone else from
the commit point of its transaction.

A load or store enters its pipe in its acceptance cycle. Only in the two-hart
build can it wait one cycle in a skid register first (see `Acceptance and
entry`_). Every latency of an access is counted from its entry cycle.

A load that hits responds exactly 3 cycles after entry unless it is
replayed. A load is replayed when it loses its data bank or the tag lookup to
a snoop line read, a refill write, an eviction or clean-copy line read, an
allocation (a hit then responds within 6 cycles of entry, as given below) or
a merge-buffer read or write to another set of the bank that was refused 14
times or drains a snooped line, when an older store of its hart to overlapping
bytes has not yet been performed, when it needs an MSHR or an MSHR slot and
none is free, and in the two-hart build when it hits the other hart's
write-set line. The 6-cycle bound holds while every victim tag read that takes
the hit's tag lookup belongs to an allocation that bounces or is cancelled in
the eviction stage two cycles later, and no copy-A tag write, wake-up, load
from the port skid register or, in the two-hart build, load of the other hart
comes ahead of the hit. Allocations fail that way
while the MSHRs are full and their evictions bounce because the home withholds
its write-back acknowledgments, however long it withholds them. An allocation
that is dropped at victim choice or that succeeds can cost the hit a further
replay, and no bound is set for it. ``make dir-st`` and ``make dir-smt2``
check the 6-cycle bound (``hit_under_bounce``).

A store that hits a line held unique responds 3 cycles after entry unless it
is held (see `Held stores`_). A miss responds after its refill.

A load or store that waits in an MSHR, plain or transactional, responds
exactly 8 cycles after the cycle in which beat 1 of its refill is on DAT-in
(``s_dat_valid`` with ``s_dat_beat`` high) under these conditions: it is the
first request parked in that MSHR, no other refill beat, wake-up or snoop
line read competes for the banks or its pipe, and no request from the port
enters that pipe in the cycle of the wake-up. This holds whether the home
sends the refill in the cycle after the request or much later. A port access
in every cycle delays the woken request, because a wake-up that has to wait
closes the port as `Handshakes`_ gives. A woken load then responds 9 cycles
after beat 1 and a woken store 10 cycles after it. Earlier requests parked in
the same MSHR, refill beats ahead in the refill buffer, wake-ups of other
MSHRs and snoop line reads delay the response further, and no bound is set
for them. ``make dir-st`` and ``make dir-smt2`` check the three figures
(``refill_response_bound``).

With 100 % hits and no coherence traffic, the cache accepts one load and one
store per cycle (in total over both harts in the two-hart build), and every
load responds 3 cycles after entry. This holds for stores with full and
partial byte enables to random banks, for back-to-back byte stores to one
doubleword, and for loads and stores of one hart to one doubleword in either
order and at any distance. Outside a closure of `Replay chains`_, a load
never waits at the port for a store of its hart, and a store never waits for
a load.

A replayed load still returns the bytes of the stores of its hart that were
accepted before it and none of a later one. A later store to overlapping bytes
is performed only after the replayed load has read its data, so its response
can come later than 3 cycles after entry. Partial stores to one bank of
different lines need a read and a write of that bank each, so a stream of
them is accepted at one store every two cycles.

Held stores
~~~~~~~~~~~

A store that can neither be performed nor parked in an MSHR when it looks up
its line is held in the cache's held-store buffer of 8 entries and retried
later. It stays accepted, and you see nothing of it until its response. A
store is held when one of the following applies in its lookup:

- its line has a miss in progress and that MSHR has no free parked-request
  slot,
- it misses or finds its line shared and every MSHR is in use,
- an older held store to the same line is still held and the store must
  follow it (see the order table below),
- an older load of its hart to overlapping bytes waits to replay,
- a snoop, a pending clean copy or a conflict with the other hart stops it
  in that cycle.

A held store is retried only when the event it waits for has occurred. The
events are, in the order of the list: a slot of that MSHR frees or the MSHR
completes, any MSHR becomes free, the older held stores of the line have
entered the pipe, a load of its hart responds or passes its store check, and
for the last item none, so the store is retried at once. A transactional held
store is also retried only while a write-back-buffer entry can be reserved
for it. An abort point of the store's hart also starts a retry of a store
that waits for a load. Each retry enters the store pipe like a new store and
is checked again. A store that fails again is held again, in its own place.

The following table gives how a held store is ordered.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Order against the held store
   * - Later store of its hart to the same line
     - Performed after it. The stores of one hart to one line leave the
       buffer in their order of entry.
   * - Later store of the other hart to the same line
     - Performed after it when the two stores were accepted in one cycle,
       and when the later store misses or finds the line shared while the
       held store waits for a free MSHR slot or a free MSHR. In any other
       case the order follows the cycles in which the two are performed (see
       `Accesses of different harts`_), so a later store that hits a line
       held unique can be performed first.
   * - Later store to another line
     - Not delayed. It may be performed first.
   * - Later load of its hart to overlapping bytes
     - Returns the held store's bytes. The load replays until the held
       store has been performed.
   * - Any other load
     - Not delayed. The order follows the cycles in which the two are
       performed (see `Accesses of different harts`_).
   * - Snoop to its line
     - As for any accepted store (see `Requests that meet`_). A snoop
       accepted before the held store is performed may be ordered first.
   * - Abort point of its hart
     - A transactional held store is discarded without a response. A plain
       one is kept.
   * - Commit point of its hart
     - Not reached while a transactional store of the hart is held. The
       store is performed and responds no later than the commit point.

The store port stays open while stores are held, as long as the buffer keeps
room. The port is closed in a cycle when, at the end of the previous cycle,
the held stores, the port stores that entered in the two cycles before, and
one more if the port was open or a store waited in the skid register, came to
at least 8 (7 in the two-hart build). Apart from that and from the other
stalls of `Handshakes`_, each retry of a held store closes the port for one
cycle. With one store hit per cycle to other lines, the port therefore closes
for one cycle per retry, per store wake-up and per allocation of a miss, and
for no other reason while the held stores wait for their miss.

A retry and a store wake-up that both want a cycle that the port leaves free
take turns. An allocation tag write that waits takes at most every second of
those cycles. While held stores are ready to retry, the oldest of them
therefore enters the store pipe within 12 cycles, and a store wake-up that
could not enter does so within 13 cycles. Only cycles in which the store
merge buffer has room count toward both bounds.

Replay chains
~~~~~~~~~~~~~

When a load replays, a later store of its hart to its bytes is held until the
load has read (see `Accesses`_). When the later loads read the bytes of that
store as well, they replay on it, the stores after them are held for these
loads, and the loads and stores of the hart keep waiting on each other for as
long as new ones enter. To end such a chain, the cache closes both ports of
the hart (``s_ld_ready`` and ``s_st_ready`` low) while it drains.

A closure starts in the cycle after either of these events:

- a load of the hart is refused its tag lookup or data bank in the cycle
  after it entered the load pipe, while a store of the hart to that
  doubleword enters the store pipe and a load of the hart to that
  doubleword is accepted (in the two-hart build it can still wait in the
  skid register),
- a load of the hart replays on an older store of its hart that is held for
  an older load or for a retry at once, or that is held so in that cycle.

The closure then lasts as long as the hart has a store held for an older
load, or held for a retry at once and not behind an older held store of its
line that waits for an MSHR or an MSHR slot. A closure started by a refused
load lasts at least two cycles. A closure ends after 16 cycles in a row, and
the ports then stay open until a cycle passes without a new start, because
the older load can itself wait for a refill.

A stream of one load and one store of one hart to one doubleword in every
cycle thus takes at most 8 cycles more than its length at each port for every
load of it that is refused. Note that one miss to another line of the set
can refuse more than one load of the stream.

Uncacheable accesses
~~~~~~~~~~~~~~~~~~~~

The cache has no uncacheable path.

.. list-table::
   :header-rows: 1

   * - Access (``uc`` = 1)
     - Outcome
   * - ``tx`` = 0, any hart state
     - Error response (``err`` = 1, zero data) 3 cycles after entry, no
       other effect.
   * - ``tx`` = 1, hart idle
     - Error response 3 cycles after entry, no other effect.
   * - ``tx`` = 1, hart active
     - No response. The transaction aborts with cause uncacheable and
       conflict address ``addr[43:6]``.
   * - ``tx`` = 1, hart aborted
     - Dropped, no response, no effect.

Transactions
------------

States
~~~~~~

Each hart has a transaction state: idle, active with a nesting depth of 1 to
15 (nesting is flattened), or aborted. A command or access is handled in the
state that results from everything accepted before it. Commands change the
state at the end of their acceptance cycle. The hart is aborted from its abort
point on (the cycle before ``m_evt_abort``), so a command or transactional
access accepted in that cycle is handled as in the aborted state. It is idle
from the cycle after its commit point.

Inside a transaction the core marks every access transactional (``tx`` = 1).
A non-transactional access to a line of the hart's own live read or write set
has an undefined outcome. A transactional access while the hart is idle is
performed as a plain access. A non-transactional access is performed
normally in every state, subject to the port hold.

Commands
~~~~~~~~

Every command is accepted in every state, except while the port hold blocks
the command channel.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Command
     - Idle
     - Active, depth ``d`` < 15
     - Active, depth 15
     - Aborted
   * - TBEGIN
     - Active, depth 1. If the hart's ``TM_EN`` bit is clear, the hart goes
       to aborted with cause explicit and code 0 instead.
     - Depth ``d`` + 1.
     - Abort, cause nesting overflow.
     - Dropped.
   * - TCOMMIT
     - No effect.
     - ``d`` > 1: depth ``d`` - 1. ``d`` = 1: outermost commit, see
       `Commit`_.
     - Depth 14.
     - Dropped. Port hold until TACK.
   * - TABORT
     - No effect.
     - Abort, cause explicit, code ``s_cmd_code``.
     - Abort, cause explicit, code ``s_cmd_code``.
     - Dropped.
   * - TACK
     - No effect.
     - No effect.
     - No effect.
     - Idle. Releases the port hold.

A command is ordered after every access of its hart accepted in the same or an
earlier cycle and before every later one. A transactional access accepted in
the cycle of a TBEGIN from idle is therefore a plain access, and one accepted
with a TABORT belongs to the aborted transaction.

The ``TM_EN`` bit is read when TBEGIN is accepted. In the aborted state every
TBEGIN, TCOMMIT and TABORT is dropped, and every transactional access is
accepted and dropped with no response and no effect. The core sends TACK only
after it has seen the abort event.

Port hold
~~~~~~~~~

When an outermost TCOMMIT is accepted, or any TCOMMIT in the aborted state,
the hart's ``s_ld_ready`` and ``s_st_ready`` are low from the next cycle on.
The hold keeps the plain accesses that follow a transaction from becoming
visible before the transaction is known to commit. It ends in one of two ways:

- After a commit, the hold ends in the cycle of ``m_evt_commit``.
- After an abort, ready stays low until TACK has been accepted, and may be
  high again from the cycle after.

During the hold ``s_cmd_ready`` is low, except while the hart is aborted,
so that TACK can be accepted. The core may keep valid asserted during the
hold.

Commit
~~~~~~

The core sends TCOMMIT only after every load of the transaction has responded
and every store has been accepted. An outermost TCOMMIT starts the commit. The
commit point is the single cycle in which every write-set line of the hart
becomes an ordinary dirty line, visible to everyone, and the hart's R and W
bits and signature clear. ``m_evt_commit`` follows in the next cycle.

The commit point is at most 3 cycles after the cycle in which TCOMMIT is
accepted when no transactional miss of the hart is outstanding, whatever the
size of the transaction's footprint. This includes a transactional store
accepted together with the TCOMMIT, snoops and allocations in the same cycles,
and stores that push a clean copy. A transactional miss is a transactional load
or store that was taken into an MSHR (a line miss, an upgrade of a shared
line, or a match on a line with a miss in progress) or that waits for a free
MSHR or MSHR slot. With misses outstanding, the commit point follows the
completion of the last one. Every transactional store response of the
transaction is driven no later than the commit point. In the two-hart build a
store that waits in the skid register keeps the 3-cycle bound, but when it was
accepted together with the TCOMMIT its response comes one cycle after the
commit point, together with ``m_evt_commit`` (see `Requests in a skid
register`_).

A transactional store is accepted only when a write-back-buffer entry can be
reserved for the clean copy it may have to push. A store therefore never waits
for the home to drain the write-back buffer after acceptance, and the commit
latency never depends on the home.

Aborts
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 40 34

   * - Cause
     - Code
     - Raised by
     - Conflict address (``m_evt_addr``)
   * - conflict
     - 1
     - A conflicting snoop. In the two-hart build also an access of the other
       hart (see `Two-hart build`_).
     - The snooped line, or the line of the other hart's access.
   * - capacity
     - 2
     - A miss whose set holds only write-set lines.
     - The line of that miss.
   * - uncacheable
     - 3
     - A transactional uncacheable access while active.
     - The line of the access.
   * - interrupt
     - 4
     - ``irq`` high in a cycle in which the hart is active.
     - 0
   * - nesting overflow
     - 5
     - TBEGIN at depth 15.
     - 0
   * - explicit
     - 6
     - TABORT while active, or TBEGIN from idle with ``TM_EN`` clear.
     - 0

The encodings are the ``RBH_CAUSE_*`` values. ``m_evt_code`` is the TABORT
code for an explicit abort by TABORT and 0 for every other abort.

An abort request arrives at a fixed offset after its port event for the
following causes: TABORT and TBEGIN in their acceptance cycle, an interrupt in
the cycle in which ``irq`` is sampled high, and a conflicting snoop two cycles
after the snoop is accepted. When several requests arrive in one cycle, the
lowest encoding wins. A request arriving after the first one is ignored. The
arrival of capacity and uncacheable requests depends on internal arbitration.
Two-hart conflict requests arrive as `Timing of the checks between the
harts`_ gives. When such a request can arrive in the same cycle as
another one, the order is free and either cause may be reported. Two requests
of the same cause in one cycle may report either address.

The abort point is the cycle after the winning request arrives, and
``m_evt_abort`` follows in the next cycle. So ``m_evt_abort`` comes 2 cycles
after TABORT, TBEGIN or ``irq`` sampled high, and 4 cycles after a conflicting
snoop is accepted. By the abort point:

- every write-set line of the hart is invalid and its data is gone. Where the
  line was dirty before TBEGIN, the pre-transaction data (the clean copy) is in
  the write-back buffer or in memory.
- the hart's R and W bits and its signature are clear.
- every transactional access of the hart that has not responded is discarded
  without a response, whether it is in a pipe, in the replay queue or the
  held-store buffer, parked in an MSHR, or in the store merge buffer. No transactional
  response of the hart is driven in the abort-point cycle or later until the
  hart is idle again.
- plain accesses of the hart are unaffected and get their responses.
- coherence transactions that the hart's misses started still complete. Their
  lines are installed in the granted state without R or W bits, and CompAck is
  sent as usual. Clean-copy WriteBacks still complete.

Events and snoops
~~~~~~~~~~~~~~~~~

Let ``E`` be the cycle of ``m_evt_commit`` or ``m_evt_abort``. A snoop
accepted in cycle ``E`` - 3 or later sees the transaction committed or
aborted. A snoop accepted in ``E`` - 4 or earlier sees it live. A conflicting
snoop accepted in ``E`` - 4 or earlier cancels a commit, so the transaction
aborts instead. An interrupt, or any other abort request, arriving in the
commit-point cycle (``E`` - 1) or later has no effect on the committed
transaction.

The two-hart build has one exception. When the commit point is taken in the
perform cycle of a store that waited in the skid register beside its hart's
TCOMMIT (see `Requests in a skid register`_), the hart is still live in that
cycle. A conflicting snoop accepted in ``E`` - 3, a conflicting check of the
other hart that arrives in the commit-point cycle, or an interrupt or other
abort request arriving in that cycle then cancels the commit, and the
transaction aborts.

Coherence port
--------------

Signals
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 6 8 58

   * - Channel
     - Signal
     - Dir
     - Width
     - Meaning
   * - REQ out
     - ``m_req_valid``
     - out
     - 1
     - Request valid.
   * -
     - ``m_req_op``
     - out
     - 3
     - ReadShared = 0, ReadUnique = 1, Upgrade = 2, WriteBackRelease = 3,
       WriteBackKeep = 4, Evict = 5.
   * -
     - ``m_req_addr``
     - out
     - 38
     - Line address.
   * -
     - ``m_req_txn``
     - out
     - 5
     - Transaction ID.
   * -
     - ``m_req_crd``
     - in
     - 1
     - Credit pulse from the home.
   * - SNP in
     - ``s_snp_valid``
     - in
     - 1
     - Snoop valid.
   * -
     - ``s_snp_op``
     - in
     - 1
     - SnpShared = 0, SnpInvalidate = 1.
   * -
     - ``s_snp_addr``
     - in
     - 38
     - Line address.
   * -
     - ``s_snp_id``
     - in
     - 6
     - Snoop ID chosen by the home.
   * -
     - ``s_snp_crd``
     - out
     - 1
     - Credit pulse to the home.
   * - RSP out
     - ``m_rsp_valid``
     - out
     - 1
     - Response valid.
   * -
     - ``m_rsp_op``
     - out
     - 1
     - CompAck = 0, SnpResp = 1.
   * -
     - ``m_rsp_id``
     - out
     - 6
     - Snoop ID for SnpResp, transaction ID zero-extended for CompAck.
   * -
     - ``m_rsp_state``
     - out
     - 2
     - SnpResp: final state of the line in this cache, I = 0 or S = 1.
       CompAck: 0.
   * -
     - ``m_rsp_data``
     - out
     - 1
     - SnpResp: data follows on DAT out. CompAck: 0.
   * -
     - ``m_rsp_crd``
     - in
     - 1
     - Credit pulse from the home.
   * - RSP in
     - ``s_rsp_valid``
     - in
     - 1
     - Response valid.
   * -
     - ``s_rsp_op``
     - in
     - 2
     - UpgradeGrant = 0, WriteBackAck = 1, EvictAck = 2.
   * -
     - ``s_rsp_txn``
     - in
     - 5
     - Transaction ID.
   * -
     - ``s_rsp_crd``
     - out
     - 1
     - Credit pulse to the home.
   * - DAT out
     - ``m_dat_valid``
     - out
     - 1
     - Data beat valid.
   * -
     - ``m_dat_src``
     - out
     - 1
     - WriteBack data = 0, snoop data = 1.
   * -
     - ``m_dat_id``
     - out
     - 6
     - Transaction ID zero-extended for WriteBack data, snoop ID for snoop
       data.
   * -
     - ``m_dat_beat``
     - out
     - 1
     - Beat number.
   * -
     - ``m_dat_data``
     - out
     - 256
     - Beat 0 holds bytes 0 to 31 of the line, beat 1 bytes 32 to 63.
   * -
     - ``m_dat_crd``
     - in
     - 1
     - Credit pulse from the home, one per beat.
   * - DAT in
     - ``s_dat_valid``
     - in
     - 1
     - Refill beat valid.
   * -
     - ``s_dat_txn``
     - in
     - 5
     - Transaction ID of the read or upgrade.
   * -
     - ``s_dat_beat``
     - in
     - 1
     - Beat number.
   * -
     - ``s_dat_state``
     - in
     - 2
     - Granted state, S = 1 or E = 2.
   * -
     - ``s_dat_data``
     - in
     - 256
     - Beat data, laid out as on DAT out.
   * -
     - ``s_dat_crd``
     - out
     - 1
     - Credit pulse to the home, one per beat.

Credits
~~~~~~~

Every channel is credited. A message (a beat on DAT) is sent only with a
credit, and each one spends one credit. A receiver grants one credit per
one-cycle pulse on the ``*_crd`` wire, at most one per cycle. A credit can be
spent from the cycle after its pulse. Both sides start with zero credits after
reset.

.. list-table::
   :header-rows: 1

   * - Channel
     - Granted by
     - Credits
     - Re-granted when
   * - REQ out
     - home
     - chosen by the home, at most 15 unspent
     -
   * - RSP out
     - home
     - chosen by the home, at most 15 unspent
     -
   * - DAT out
     - home
     - chosen by the home, at most 15 unspent beats
     -
   * - SNP in
     - cache
     - 4 (one per snoop response slot)
     - the slot has sent its SnpResp and its data beats
   * - RSP in
     - cache
     - 4
     - the response has been processed
   * - DAT in
     - cache
     - 4 beats (the refill buffer)
     - the beat has been written to the data array

A message dropped as a protocol error returns its credit at once. A message
sent without a credit has an undefined outcome and is not detected.

Transaction IDs
~~~~~~~~~~~~~~~

IDs 0 to 15 name the MSHRs. They are used by ReadShared, ReadUnique and
Upgrade, by their CompAck and by the UpgradeGrant and refill beats that answer
them. IDs 16 to 23 (bit 4 set) name the write-back-buffer entries. They are
used by WriteBackRelease, WriteBackKeep and Evict, by the WriteBack data beats
and by the acknowledgments. An ID is reused only after its transaction has
ended: a read or upgrade with its CompAck, a WriteBack or Evict with the home's
acknowledgment.

Snoop IDs are chosen by the home. The home reuses one only after it has
received the SnpResp and any data beats of the snoop that carried it.

A load miss sends ReadShared, a store miss ReadUnique, and a store to a line
held S Upgrade. A store that joins a load's miss before its read is sent makes
it a ReadUnique.

Ordering
~~~~~~~~

REQ is delivered in order. There is no order between channels. Two beats of
one message are sent beat 0 first, and beats of different messages may
interleave on DAT. The cache sends the data beats of a WriteBack no earlier
than its request and the data beats of a snoop no earlier than its SnpResp.
Snoop responses may leave in a different order from their snoops.

For one line, the cache has at most one ReadShared, ReadUnique or Upgrade
outstanding. A read is outstanding from its request until its CompAck is sent,
and a WriteBack or Evict from its request until its acknowledgment is
received. Reads and write-backs of one line never overlap, in either direction:

- A read of a line is not sent while a WriteBack or Evict of that line is
  outstanding.
- A WriteBack or Evict of a line is not sent while a read of that line is
  outstanding. It is sent in a later cycle than the CompAck of that read,
  never in the same cycle.

The cache may have several WriteBacks of one line outstanding (a clean copy
and a later eviction), sent in the order in which they were created. A
WriteBack or Evict that waits for a CompAck delays the write-backs of other
lines behind it. Requests parked on the read may then be served after its
CompAck, and a snoop that takes the line in between makes them read it again
with a new request, which waits for the WriteBack's acknowledgment.

Snoop timing
~~~~~~~~~~~~

The SnpResp of every snoop is driven within 12 cycles after the snoop is
accepted, and its second data beat within 14 cycles, when the home keeps at
least one RSP-out credit and two DAT-out credits available. A credit stall
delays only the response. Snoop processing never stalls the acceptance of
further snoops while SNP credits remain.

Home-node contract
~~~~~~~~~~~~~~~~~~

The cache is correct only with a home node that follows these rules.

#. The home runs one transaction per line at a time. A read or upgrade ends
   with the requester's CompAck, and a WriteBack or Evict ends with the home's
   acknowledgment.
#. Grants are S or E. ReadUnique and Upgrade are granted E, ReadShared S or
   E. Both beats of a refill carry the same state. The home writes any snooped
   dirty data to memory before it forwards the line.
#. ReadShared snoops a recorded owner with SnpShared. ReadUnique, and Upgrade
   from a current sharer, send SnpInvalidate to every other holder.
#. An Upgrade from a current sharer is answered with UpgradeGrant and no data.
   An Upgrade from a cache that is no longer a sharer is answered with data,
   granted E.
#. A WriteBack from the recorded owner updates memory and keeps the owner
   (WriteBackKeep) or removes it (WriteBackRelease). A WriteBack from any
   other cache is acknowledged, its data is dropped, and the home's record of
   that cache is unchanged. An Evict is acknowledged and leaves memory
   unchanged, and the home may remove the cache from its record of the line
   or keep it.
#. A SnpResp without data from a recorded holder means that memory is current.
   A cache drops a line silently only when memory, or its own write-back
   buffer, holds the current data.
#. The home does not snoop a line in a cache between sending that cache data
   or an UpgradeGrant for the line and receiving its CompAck.
#. A read from a cache that the home still records as a holder of the line is
   served from memory without snooping that cache. Such a cache dropped its
   copy silently, and by rule 6 memory is current.
#. Requests of one cache for one line are handled in their order of arrival.
#. The home has at most one snoop outstanding per line and cache.
#. The home acknowledges a WriteBack only after receiving both its data beats.
#. A SnpResp with final state I removes the cache from the home's record of
   the line, and final state S keeps it as a sharer (no longer the owner).

Requester-wins needs no support from the home. Livelock between transactions
that abort each other is possible and is left to the software fallback path.

Snoop answers
~~~~~~~~~~~~~

The answer depends on the line's state in the array, its R and W bits and the
signatures of every hart, the MSHR and the youngest write-back-buffer entry
for the line. A conflicting snoop is a SnpShared to a write-set line, or a
SnpInvalidate to a read-set or write-set line or to a line whose address hits
a signature. It aborts the transaction (of every hart concerned in the
two-hart build, cause conflict) and is answered as if the transaction had never
touched the line. Data for a line that is valid and in no write set comes from
the array, never from the write-back buffer. In the table, "R" means an R bit
of a live transaction, "sig" a signature hit, and "wbuf data" that the youngest
write-back-buffer entry of the line holds the line's current data (see
`Clean copies`_). An Evict entry or a stale clean copy holds no current data.

.. list-table::
   :header-rows: 1
   :widths: 28 20 20 16 16

   * - Line and buffer state
     - SnpShared answer
     - SnpInvalidate answer
     - Line afterwards
     - Abort
   * - absent, no wbuf data, no sig
     - I, no data
     - I, no data
     - absent
     - no
   * - absent, no wbuf data, sig
     - S, no data
     - I, no data
     - absent
     - SnpInvalidate only
   * - absent, wbuf data, no sig
     - I, data from wbuf
     - I, data from wbuf
     - absent
     - no
   * - absent, wbuf data, sig
     - S, data from wbuf
     - I, data from wbuf
     - absent
     - SnpInvalidate only
   * - S or E, with or without R
     - S, no data
     - I, no data
     - S (R kept) or invalid
     - SnpInvalidate, if R or sig
   * - M without W, with or without R
     - S, data from array
     - I, data from array
     - S clean (R kept) or invalid
     - SnpInvalidate, if R or sig
   * - M with W, clean copy in wbuf
     - I, clean copy from wbuf
     - I, clean copy from wbuf
     - invalid
     - yes
   * - M with W, no clean copy in wbuf (clean at TBEGIN, or clean copy
       already acknowledged)
     - I, no data
     - I, no data
     - invalid
     - yes

A write-set line is always M. When the clean copy has been created but not yet
read into the write-back buffer, the snoop response waits for it, within the
snoop bound. An answer S for an absent line keeps the home snooping this
cache for the line, because a transaction has read it.

Clean copies
~~~~~~~~~~~~

The first transactional store of a hart to a line that is dirty and not yet in
its write set pushes the line's data, the clean copy, into the write-back
buffer as a WriteBackKeep. The clean copy holds the line's current data until
the commit point of its transaction. At an abort it becomes the only copy of
the current data, and it answers snoops as above. From the commit point on it
is stale: it is still sent to the home as a WriteBackKeep, but a snoop never
takes data from it. The home keeps memory correct because a stale clean copy
reaches it either from the owner while that cache still holds newer dirty data,
or from a cache that is no longer the owner, whose data it drops.

MSHRs and the answer. A snoop to a line with a ReadShared or ReadUnique
outstanding and no data received is answered from the line's state as above
(the line is absent). A snoop to a shared line with an Upgrade pending is
answered as for S. A SnpInvalidate then takes the copy, and the MSHR expects
data instead of an UpgradeGrant. This holds whether or not the Upgrade has
been sent (it may still wait for a write-back of the same line), and the
Upgrade is still sent as an Upgrade. A snoop to a line whose refill data or
UpgradeGrant has arrived and whose CompAck has not been sent is a protocol
error (see `Protocol errors`_).

Write-back buffer
~~~~~~~~~~~~~~~~~

The write-back buffer has eight entries, named by IDs 16 to 23. An entry is
taken by a clean copy or by an eviction (a WriteBackRelease, a WriteBackKeep
of an evicted read-set line, or an Evict), and it is freed by the home's
acknowledgment. Every transactional store reserves an entry for its clean copy
when it enters the store pipe, and gives the reservation back when it is
performed without a clean copy or discarded (see `Commit`_).

An eviction takes an entry only while at least two entries are free of
reservations, so it never takes the last one. A transactional store can be
granted its reservation in the same cycle in which an eviction takes an entry,
and neither grant waits for the other. The entry that every eviction leaves
free backs such a reservation, so the store can push its clean copy in the
cycle in which it is performed, and neither the store nor the commit point
waits for the home to free an entry. At most seven entries therefore hold
evictions, and only a clean copy takes the eighth.

A miss whose victim needs an entry while fewer than two are free of
reservations waits, with its read unsent, until an acknowledgment frees one.
No bound is set on that wait, which depends on the home. One such eviction
waits at a time. Later misses go on meanwhile: a miss to a set with a free
way, or whose victim needs no entry, is allocated and sends its read as
fast as with an empty buffer. A later miss to the waiting eviction's set sends its
read only after that eviction's request, and a later miss whose victim also
needs an entry waits as well. The store port is closed in the meantime as
`Handshakes`_ gives, because fewer than three entries are free of
reservations.

Incoming responses and data
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Message
     - Expected when
     - Effect
   * - UpgradeGrant
     - MSHR ``txn`` has an Upgrade outstanding and has not lost its shared
       copy
     - Line becomes E. Parked stores perform, then CompAck.
   * - WriteBackAck
     - Entry ``txn`` is a WriteBackRelease or WriteBackKeep that has sent its
       request and both data beats
     - Entry freed.
   * - EvictAck
     - Entry ``txn`` is an Evict that has sent its request
     - Entry freed.
   * - DAT-in beat
     - MSHR ``txn`` has a ReadShared, ReadUnique or Upgrade outstanding and has
       not received both beats. An Upgrade is answered with data when the home
       no longer lists this cache as a sharer, which is normally the case after
       a SnpInvalidate took the shared copy, before or after the Upgrade was
       sent.
     - After beat 1 the line is installed in the granted state. The R bit of
       each hart with a live transaction whose signature hits the line is set.
       Parked requests wake in order, then CompAck.

Every other combination is unexpected: a grant or data for an MSHR that is
free, has not sent its request, has already received its grant or data, or
(for an UpgradeGrant) has lost its shared copy, an acknowledgment of the wrong
kind or for an entry still sending, any DAT-in or UpgradeGrant for IDs 16 to
23, any acknowledgment for IDs 0 to 15, and any ID above 23.

An UpgradeGrant and a DAT-in beat for one MSHR can arrive in the same cycle,
both expected. The MSHR then keeps the grant, and the beat is dropped as an
unexpected DAT-in beat. A later beat or grant for that Upgrade is also
unexpected.

Protocol errors
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Error
     - ``ERR`` bit
     - Handling
   * - Unexpected DAT-in beat
     - 0
     - Beat dropped, credit returned.
   * - Unexpected RSP-in message
     - 1
     - Message dropped, credit returned.
   * - Snoop to a line whose refill data or UpgradeGrant has arrived and
       whose CompAck has not been sent
     - 2
     - Snoop dropped with no SnpResp, credit returned.

The bit is set within 4 cycles after the message is received. Nothing else
changes. A refill beat sent in the wrong order, with a state other than S or
E, or with different states on its two beats has an undefined outcome and is
not detected.

Requests that meet
------------------

These rules give the outcome wherever two requests meet on one line or
resource. Where the table says the order is free, either order may be seen,
and the outcome is that of the chosen order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Snoop and store of the same line
     - A snoop accepted in or before the cycle in which the store is accepted
       is ordered first. The store then misses or upgrades (or is discarded by
       the abort). A snoop accepted in or after the cycle of the store
       response is ordered after the store, and its data contains the store.
       In between the order is free.
   * - Snoop and load of the same line
     - A snoop accepted before the load's acceptance cycle is ordered first. A
       snoop accepted in or after the cycle of the load response is ordered
       after the load. In between the order is free. If the load is
       transactional and ordered first, its R bit is seen by the snoop.
   * - Snoop in the commit-point or abort-point cycle
     - See `Events and snoops`_.
   * - Conflicting accesses of both harts checked in one cycle
     - Both harts abort. See `Accesses of different harts`_.
   * - Access of one hart checked in the other hart's commit-point or
       abort-point cycle
     - No abort. See `Accesses at the other hart's commit or abort point`_.
   * - Snoop and a pending refill of the same line
     - Before any refill data: answered as absent, and the read continues.
       After refill data and before CompAck: protocol error.
   * - Snoop, load or store hit on a line chosen as victim in the same cycle
     - The eviction is cancelled and retried. The hit is performed and keeps
       its R or W bit.
   * - Refill for a miss whose transaction has aborted
     - The coherence transaction completes, the line is installed without R or
       W bits, CompAck is sent, and no response goes to the core.
   * - New miss on a line with a WriteBack or Evict outstanding
     - The read is sent only after the acknowledgment. It then returns the
       data that the WriteBack carried.
   * - First transactional store to a line dirty before TBEGIN, with a snoop
       before the clean copy reaches the home
     - The snoop aborts the transaction and is answered with the clean copy.
   * - Transactional and plain store to one doubleword
     - They never merge in the store merge buffer. A line read for a snoop,
       an eviction or a clean copy sees exactly the stores ordered before it.
   * - Miss on a set whose every way holds a write-set line
     - Capacity abort of every hart that owns one of those lines, with the
       missing line as address. A transactional miss of an aborted hart is
       discarded. Any other miss, including a secondary miss waiting on the
       set, waits and completes after the abort frees the ways.
   * - Store accepted with TCOMMIT
     - Part of the transaction. The commit bound holds.
   * - Access accepted with TBEGIN, TABORT or TACK
     - Ordered before the command.
   * - Abort request and commit
     - An abort request arriving before the commit-point cycle cancels the
       commit. One arriving in it or later is ignored, except in the perform
       cycle of a store that waited beside the TCOMMIT (see `Requests in a
       skid register`_).
   * - Two abort requests in one cycle
     - Lowest cause encoding wins. See `Aborts`_.
   * - Credits and messages on one channel in one cycle
     - A credit pulse and a message in the same cycle are both counted.
   * - Stores of both harts to one line accepted in one cycle
     - Performed in entry order. For a line in neither hart's sets the second
       is the requester that wins, and for a line in one hart's sets the
       other hart's store wins. See `Two stores to one line in one cycle`_
       and `Two stores to a line in one hart's sets`_.

Two-hart build
--------------

The two harts share the arrays, MSHRs, write-back buffer, store merge buffer
and coherence port. Each hart has its own core port, transaction state, R and
W bits, signature, TM_EN bit and per-hart registers.

Acceptance and entry
~~~~~~~~~~~~~~~~~~~~

The load and store channels each have a one-entry skid register. A request
that has been accepted enters its pipe either in its acceptance cycle or,
when it waits in the skid register of its channel, in the next cycle. It
never waits longer. At most one load and one store enter the pipes per cycle,
in total over both harts.

``s_ld_ready`` is high for both harts in a cycle in which the load port is
open, no load waits in the load skid register and the hart's port is not
held. The same holds for ``s_st_ready`` with the store port and the store
skid register. Both harts can therefore be accepted in one cycle. The rules for
each channel are these:

- A request accepted in a cycle in which no other request of its channel is
  accepted enters in that cycle.
- When both harts are accepted in one cycle, one request enters in that cycle
  and the other waits and enters in the next cycle. Among loads, hart 0's
  load enters first. Among stores, hart 0's store enters first unless hart 1's
  load is accepted in that cycle and hart 0's load is not. In that case hart
  1's store enters first.
- In the cycle in which a request waits in the skid register, that request
  enters and ready is low for both harts on its channel.

So in every cycle in which a load is presented with ready high or waits in a
skid register, exactly one load enters the load pipe, and the same holds for
stores. A presented request sees ready low only while a request of its channel
waits, while the port is closed (`Handshakes`_) or while its hart's port is
held (`Port hold`_). At 100 % hits the cache therefore takes one load and one
store per cycle whatever the pattern in which the harts present them: in
alternate cycles, in bursts with gaps, or one hart streaming while the other
presents now and then.

Note that the order of entry follows from the port alone. The entry order in
each channel is the acceptance order, with the rule above for two requests
accepted in one cycle.

Requests in a skid register
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request that waits in a skid register has been accepted. Every rule of this
document that covers an accepted request covers it:

- It is ordered against the loads and stores of its own hart by its acceptance
  cycle (`Accesses`_), and against the commands of its hart by its acceptance
  cycle (`Commands`_).
- A snoop is ordered against it as `Requests that meet`_ gives for its
  acceptance cycle. A snoop accepted in its entry cycle falls in the interval
  in which the order is free.
- A transactional request is handled in the transaction state of its
  acceptance cycle. It is discarded when its hart is aborted in that cycle or
  reaches its abort point in the acceptance or the entry cycle, with no
  response and no effect.
- A transactional store that waits counts as not yet performed, so the commit
  point is not reached before it has performed.
- A reset discards it with no response, like every other accepted request.

A request that waits enters one cycle after its acceptance, so each latency
that `Accesses`_ and `Uncacheable accesses`_ give from entry is one cycle
longer from acceptance. A load that waits and hits, a store that waits and
hits a unique line, and an uncacheable access that waits and gets its error
response all respond 4 cycles after acceptance.

A transactional store that waits and was accepted together with its hart's
outermost TCOMMIT is performed 3 cycles after the TCOMMIT. When it is the
hart's last transactional store and no transactional miss is outstanding, that
cycle becomes the commit point and the store is performed as committed. Its
response then comes in the cycle of ``m_evt_commit``. The commit point is
taken only if no abort request and no conflicting check or snoop of the
hart arrives in that cycle. Such a request or check is not ignored as it
would be in a commit-point cycle. It aborts the hart instead, and the store is
discarded. When the store does not perform in that cycle (it misses or is
held), the commit follows its completion as usual.

Accesses of different harts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Accesses of different harts are ordered by the cycles in which they are
performed. A load is performed in the cycle in which it reads its data, and a
store in the cycle in which it writes the line. For every access that responds
this is the cycle before its response, whether it hit at once, replayed or
was woken from an MSHR. When a load and a store of different harts are
performed in one cycle, the load is ordered first. The entry order does not
decide between the harts, because a replayed or parked access can be
performed after a later access of the other hart.

Each access checks the other hart's sets in the cycle in which it is
performed, requester-wins:

- A load (plain or transactional) that hits a write-set line of the other hart
  aborts the other hart, cause conflict, and replays.
- A store that hits a read-set or write-set line of the other hart aborts the
  other hart. When the line was in its write set, the store replays after the
  abort.
- A store that is performed in the same cycle as a transactional load of the
  other hart to the same line sees that load's R bit.
- A store miss whose line hits the other hart's signature aborts the other
  hart.
- A refill sets the R bit of each hart with a live transaction whose signature
  hits the line, so a later store of the other hart to that line aborts it.

The conflict address is the line of the access. A transactional access has
no effect on an access of the other hart that is performed before it. A plain
load performed before the other hart's transactional store to its line
therefore returns the data from before that store and does not abort the
transaction.

Checks of both harts can find conflicts in one cycle. Each is then an abort
request of the other hart, so both harts abort with cause conflict, and each
reports the line of the other hart's access. This also holds when the two
accesses are to one line. For example, a transactional load of hart A to a
write-set line of hart B and a store of hart B to that line, checked in one
cycle, abort both harts. The one exception is a store checked in the cycle of
a signature answer, which `Timing of the checks between the harts`_ gives.

Accesses at the other hart's commit or abort point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let hart A reach its commit point in cycle ``C`` or its abort point in cycle
``P``, and let an access of hart B meet a line of hart A's sets. The access
is checked in cycle ``K``. For a load, and for a store that finds its line in
the cache, ``K`` is the cycle of its check against the read and write sets.
That is the cycle in which it is performed when it hits and meets no
write-set line of hart A. For a store whose line is absent, ``K`` is the cycle
in which its signature query is answered. `Timing of the checks between the
harts`_ gives ``K`` from the entry cycle.

Hart A's R and W bits and signature are still set in ``C`` and in ``P``, and
they are clear from the next cycle on. Its write-set lines are still valid in
``P`` and are invalid from ``P`` + 1. A conflict found in ``C`` or ``P`` is no
abort request, so it never aborts hart A and never changes the cause or
address of its abort. Instead, the outcome in those two cycles is the
following.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Access of hart B in ``K``
     - ``K`` = ``C``
     - ``K`` = ``P``
   * - Load (plain or transactional) to a write-set line of hart A
     - Not performed in ``K``. It replays and is performed after ``C``, and
       it returns the committed data, which includes hart A's bytes.
     - Not performed in ``K``. It replays, misses and returns the line's data
       from before hart A's first transactional store to it.
   * - Store (plain or transactional) to a write-set line of hart A
     - Not performed in ``K``. It is retried and performed after ``C``, and
       the line then holds hart B's bytes over hart A's bytes.
     - Not performed in ``K``. It is retried, misses and is performed after
       the refill of a new ReadUnique, over the line's data from before hart
       A's first transactional store to it.
   * - Store to a line held E or M in hart A's read set and not its write
       set
     - Performed in ``K`` and ordered after the commit.
     - Performed in ``K``. The line stays valid and holds the store.
   * - Store to a line held S in hart A's read set, or store miss whose
       signature query answers in ``K``
     - Parked as any miss, and performed after its UpgradeGrant or refill.
     - Parked as any miss, and performed after its UpgradeGrant or refill.

Hart A commits in ``C`` and ``m_evt_commit`` comes in ``C`` + 1 in every row.
In ``P`` no second ``m_evt_abort`` is raised. A load to a line in hart A's
read set or signature is no conflict, and it is performed as usual in any
cycle.

A conflict found in ``C`` - 1 or earlier arrives before the commit-point
cycle, so it cancels the commit and hart A aborts with cause conflict and the
line of the access as address. The abort point is then ``K`` + 1. When ``K``
is ``C`` - 1, the abort point falls in the cycle that would have been the
commit point, and ``m_evt_abort`` comes in place of ``m_evt_commit``. The
access then has the outcome of `Accesses of different harts`_, and in
particular a load or store to a write-set line of hart A is performed after
``K`` + 1 on the line's data from before hart A's first transactional store
to it. A conflict
found in ``P`` - 1 arrives in the same cycle as the request that causes the
abort, so the lowest encoding wins as `Aborts`_ gives, and the cause reported
is conflict.

From ``C`` + 1 or ``P`` + 1 on, hart A has no R or W bits and an empty
signature, so no access of hart B conflicts with it. After a commit, the
former write-set lines are ordinary dirty lines that hold hart A's data.
After an abort, they are absent.

Timing of the checks between the harts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An access is checked against the other hart's read and write sets 2 cycles
after it enters its pipe. A store that misses, unless it was woken from an
MSHR, also queries the other hart's signature, and the answer comes 3 cycles
after the store enters. A conflict found by either check is an abort request of
the other hart in that cycle, so the abort point follows one cycle later and
``m_evt_abort`` two cycles later. A load that is replayed, and a store that is
retried from the held-store buffer or woken from an MSHR, pass through their
pipe again and are checked again 2 cycles after they re-enter. A load whose
tag lookup was taken by an allocation is checked only in its next pass.

A store whose check of the read and write sets finds a conflict is also
checked only in its next pass, and is not performed in this one, when in the
same cycle the signature query of the store that entered the store pipe one
cycle before it is answered with a hit. This applies when the signature is
that of an active hart that is not at its abort point. The signature hit is
then the only abort request of the two. When it aborts the hart of the
checked store, a transactional store is discarded with that abort, so the
other hart keeps its transaction although the store met its sets.

Like every abort request (see `Aborts`_), a conflict request cancels the
commit when it arrives before the commit-point cycle, and it is ignored in
that cycle and later. Let ``n`` be the entry cycle of an access of hart B and
``C`` the commit point of hart A's transaction, with the line in hart A's sets
when the access is checked. For a check made in the first pass:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Check
     - Hart A aborts when
     - Hart A commits when
   * - Read and write sets
     - ``n`` + 2 < ``C``. ``m_evt_abort`` comes in ``n`` + 4.
     - ``n`` + 2 >= ``C``, that is ``n`` >= ``E`` - 3.
   * - Signature (store miss)
     - ``n`` + 3 < ``C``. ``m_evt_abort`` comes in ``n`` + 5.
     - ``n`` + 3 >= ``C``, that is ``n`` >= ``E`` - 4.

Here ``E`` = ``C`` + 1 is the cycle of ``m_evt_commit``. An access that enters
in ``E`` - 3 or later therefore sees the transaction committed, just as a
snoop accepted in those cycles does (`Events and snoops`_). It is ordered
after the commit. A load returns the committed data, and a store is performed
in or after the commit-point cycle (see `Accesses at the other hart's commit
or abort point`_).

The commit point comes at least one cycle after TCOMMIT is accepted. An access
of hart B that conflicts, is checked in its first pass and enters 2 or more
cycles before the cycle of TCOMMIT (3 or more for a signature query) therefore
always aborts hart A. With no transactional miss outstanding, the commit point
comes at most 3 cycles after TCOMMIT. An access that enters 1 cycle after
TCOMMIT or later therefore always sees the transaction committed, except when
the hart's store waits in the skid register beside the TCOMMIT. A conflicting
check in that store's perform cycle aborts the hart (see `Requests in a skid
register`_), so the access must enter 2 cycles after TCOMMIT or later. In between, the outcome follows from ``C`` as the table
gives.

Two stores to one line in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two stores of different harts to one line can be accepted in one cycle. They
then enter in consecutive cycles by the rule of `Acceptance and entry`_, and
they are performed in that order. Call the store that enters first X (of hart
A) and the one that enters second Y (of hart B). The table gives the outcome
when the line is in neither hart's read or write set or signature before the
two stores, and then Y is the requester that wins. "Hit" means that the line
is held E or M. "Miss" means that it is absent or held S, or that an MSHR
already has a miss of the line in progress. In every miss case X and Y wait
for the line in entry order behind any earlier requests of the line, and they
are performed in that order after the refill or UpgradeGrant. Each waits in
the line's MSHR, or in the held-store buffer when the MSHR has no free slot
left, so the order holds also when X takes the last slot.

.. list-table::
   :header-rows: 1
   :widths: 14 14 36 36

   * - X
     - Y
     - Hit
     - Miss
   * - Plain
     - Plain
     - X then Y is performed, and each responds 3 cycles after its entry. The
       line holds Y's bytes over X's bytes over its old data. No hart aborts.
     - The same result after the refill. One ReadUnique (or Upgrade) is sent
       for the line.
   * - Plain
     - Transactional
     - X is performed, then Y. The line is dirty after X, so Y pushes a clean
       copy (see `Clean copies`_) that holds X's bytes and not Y's. Y's bytes
       are in hart B's write set. No hart aborts.
     - The same result after the refill. Y pushes the clean copy when it is
       performed, and the copy holds X's bytes.
   * - Transactional
     - Plain
     - X is performed and responds, and the line enters hart A's write set.
       Y hits that write-set line and aborts hart A (cause conflict, address
       the line). X has no effect after the abort, and the line is invalid
       from hart A's abort point on. Y replays, misses, and is performed
       after the refill of a new ReadUnique. The line then holds Y's bytes
       over the line's data from before hart A's first transactional store
       to it.
     - X is performed first and responds. Y then aborts hart A as in the hit
       case and finds the line invalid after the abort. The line is read
       again with a new ReadUnique (see `MSHRs shared by the harts`_), and Y
       is performed after its refill. The line holds the same data as in the
       hit case.
   * - Transactional
     - Transactional
     - As for a plain Y, and Y's bytes are in hart B's write set. Hart A
       aborts and hart B's transaction continues.
     - As for a plain Y, and Y's bytes are in hart B's write set.

In the cases where hart A aborts, every other store of hart A's transaction is
discarded with it, as `Aborts`_ gives. X pushes a clean copy when the line is
dirty as X is performed, so the data that Y's refill returns is the line's
data from before hart A's first transactional store to it.

Two stores to a line in one hart's sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the line is in the read set, write set or signature of one hart (the
owner), the store of the other hart is the requester and the owner aborts,
whichever of the two stores enters first. The owner's store must be
transactional, because a plain store to a line of the hart's own live set has
an undefined outcome (see `States`_). The other hart's store can be plain or
transactional, and its transaction continues. The abort comes at the fixed
offset of `Timing of the checks between the harts`_ after the other hart's
store enters, with cause conflict and the line as address.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Line in
     - Owner
     - Outcome
   * - Read or write set
     - Hart A (X)
     - As the table above gives for a transactional X. The owner aborts 4
       cycles after Y enters.
   * - Signature
     - Hart A (X)
     - Both stores miss and are parked. Y's signature query aborts hart A 5
       cycles after Y enters, before X can be woken, so X is discarded
       without a response. Y is performed after the refill, and the line
       holds Y's bytes over its data from before hart A's transaction.
   * - Read set
     - Hart B (Y)
     - X hits the read-set line and aborts hart B 4 cycles after X enters. X
       is performed as for a line in no set. Y reaches its check in hart B's
       abort-point cycle and is discarded without a response.
   * - Write set
     - Hart B (Y)
     - X hits the write-set line and aborts hart B 4 cycles after X enters. X
       replays, misses, and is performed after the refill of a new
       ReadUnique, which returns the line's data from before hart B's first
       transactional store to it. Y is discarded without a response.
   * - Signature
     - Hart B (Y)
     - X misses, and its signature query aborts hart B 5 cycles after X
       enters. Y is parked behind X and is discarded. X is performed after
       the refill.

When the line is in the read sets of both harts, X aborts hart B as in the
third row, and hart A keeps the line in its sets.

A commit with the two stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a hart's outermost TCOMMIT is accepted together with the two stores,
`Timing of the checks between the harts`_ decides between its commit and its
abort:

- The committing hart's store is X and hits. The commit point comes at most 3
  cycles after TCOMMIT, which is no later than the check of Y, so the hart
  commits whichever of its sets the line was in. Y is ordered after the
  commit and is performed in or after the commit-point cycle. The line holds
  Y's bytes over X's bytes.
- The committing hart's store is X and misses. The commit point follows the
  refill, and whether it comes before the check of the woken Y depends on the
  wake-up order. The order is free. Either the hart aborts as the table for
  lines in no set gives, or it commits and Y is performed after it.
- The committing hart's store is Y and waits in the skid register. X is
  checked 2 cycles after TCOMMIT, before the commit point. If the line is in
  the committing hart's read or write set, the hart aborts, ``m_evt_abort``
  comes 4 cycles after TCOMMIT, and Y is discarded. If the line is in neither
  hart's sets and X is plain, Y hits and is performed in the commit-point
  cycle, 3 cycles after TCOMMIT, and responds with ``m_evt_commit``. If X is
  transactional, Y aborts the other hart as the table gives, waits for the
  line, and the commit point follows Y's refill.

MSHRs shared by the harts
~~~~~~~~~~~~~~~~~~~~~~~~~

Requests of both harts can be parked in one MSHR. When a woken request finds
its line invalid (the other hart's abort invalidated it), the MSHR sends
CompAck if it has not done so and then sends a new read for the line with the
same ID, keeping the remaining requests in order. At the port you see a
CompAck followed by a new ReadShared or ReadUnique for the same line.

An entry wakes its stores in the order in which they were parked, and no
request is woken ahead of an older request of its own hart to overlapping
bytes. A load and a store of different harts are woken independently, so
after the refill either can be performed first, and the order between them is
free. The outcome is that of the perform order (`Accesses of different
harts`_). A load performed first returns the data from before the store and
aborts nothing. A load performed after a transactional store aborts that
store's hart and replays.

Registers
---------

APB
~~~

The APB slave follows APB3 with a 12-bit ``s_apb_paddr`` and 32-bit data. It
has zero wait states, and ``s_apb_pready`` is always high. A write takes effect
at the end of its access cycle. Read data and ``s_apb_pslverr`` are valid in
the access cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
   * - ``s_apb_paddr``
     - in
     - 12
   * - ``s_apb_pwdata``
     - in
     - 32
   * - ``s_apb_prdata``
     - out
     - 32
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1 each
   * - ``m_irq``
     - out
     - 1

Register map
~~~~~~~~~~~~

Unlisted bits read 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 32 35

   * - Offset
     - Register
     - Access
     - Fields
     - Reset value
   * - 0x000
     - ID
     - RO
     - [31:8] 0x524248, [7:4] version 1, [3:0] ``NUM_HARTS``
     - 0x52424811 (st), 0x52424812 (smt2)
   * - 0x004
     - CTRL
     - RW
     - [h] TM_EN of hart h, [8] IRQ_EN
     - 0x00000001 (st), 0x00000003 (smt2)
   * - 0x008
     - STATUS
     - RO
     - [h] hart h active, [4+h] hart h aborted (waiting for TACK)
     - 0
   * - 0x00C
     - ERR
     - RW1C
     - [0] unexpected DAT-in, [1] unexpected RSP-in, [2] snoop to a line
       awaiting CompAck
     - 0
   * - 0x010
     - SEED0
     - RW
     - [31:0] seed of hash 0
     - 0x9E3779B9
   * - 0x014
     - SEED1
     - RW
     - [31:0] seed of hash 1
     - 0x7F4A7C15
   * - 0x040 + 0x20h
     - ABORT_CAUSE
     - RO
     - [2:0] cause, [15:8] code of the last abort
     - 0
   * - 0x044 + 0x20h
     - ABORT_ADDR_LO
     - RO
     - [31:0] byte address bits 31:0 of the conflict line (line bits 25:0
       followed by six zeros)
     - 0
   * - 0x048 + 0x20h
     - ABORT_ADDR_HI
     - RO
     - [11:0] byte address bits 43:32 of the conflict line
     - 0
   * - 0x04C + 0x20h
     - ABORT_COUNT
     - RO
     - [31:0] abort events, wrapping
     - 0
   * - 0x050 + 0x20h
     - COMMIT_COUNT
     - RO
     - [31:0] commit events, wrapping
     - 0

CTRL bits of harts that the build does not have read 0 and ignore writes. A
hart whose TM_EN is clear aborts every outermost TBEGIN (cause explicit, code
0). Clearing TM_EN does not affect a live transaction.

A STATUS read samples the hart state in its access cycle. The bits of hart
``h`` read as follows, counted in access cycles:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Bit
     - Reads 1 from
     - Through
   * - Active
     - The cycle after an outermost TBEGIN is accepted with TM_EN set.
     - The cycle of ``m_evt_commit``, one cycle after the commit point. At an
       abort, the abort point, one cycle before ``m_evt_abort``.
   * - Aborted
     - The cycle of ``m_evt_abort``. For a TBEGIN that a clear TM_EN aborts,
       the cycle after the TBEGIN, which is its abort point.
     - The cycle in which TACK is accepted.

A read whose access cycle is that of ``m_evt_commit`` therefore reads the hart
active, and a read one cycle later reads it idle unless a new TBEGIN was
accepted in the cycle of the event.

ERR bits are sticky. Writing 1 clears a bit, writing 0 leaves it. An error in
the same cycle as a clear of its bit sets the bit. ``m_irq`` is high in every
cycle in which IRQ_EN is set and ERR is not zero.

The per-hart registers take the values of an abort or commit event from the
cycle after its pulse. The address registers hold 0 for causes without an
address.

``s_apb_pslverr`` is high for an access to an offset outside this map
(including 0x018 to 0x03C, 0x054 to 0x05C, 0x074 to 0x07C and everything above,
and hart 1's block 0x060 to 0x07F in the one-hart build), for a write to a
read-only register (ID, STATUS and the per-hart registers), and for
``s_apb_paddr[1:0]`` not zero. A failed write has no effect, and a failed read
returns 0.

Signature hashes
~~~~~~~~~~~~~~~~

Each hart's signature is a vector of ``SIG_BITS`` = 4,096 bits with two H3
hashes, hash 0 seeded by SEED0 and hash 1 by SEED1. The index width is
``IW`` = 12. Row ``i`` (``i`` = 0 to 37, one per line-address bit) of the
matrix of hash ``k`` is bits ``[IW-1:0]`` of::

   (seed_k XOR ((0x9E3779B9 * (i + 1)) mod 2^32)) >> ((i + 10 * k) mod 20)

The shift differs between the two hashes so that equal or complementary seeds
still give independent hashes.
The hash of a line is the XOR of the rows whose line-address bit is 1. Insert
sets both hashed bits, and a line is a member when both its bits are set.

A read-set line of a live transaction is inserted in its hart's signature when
it is evicted (a clean one silently, a dirty one through a WriteBackKeep). The
signature clears at the commit or abort point. The matrices are reloaded from
SEED0 and SEED1 in every cycle in which the hart has no transaction, so a seed
write takes effect for a hart at its next outermost TBEGIN, and a signature is
never queried with matrices other than those of its inserts. Every snoop
queries the signatures, and so does every refill and every store miss of the
other hart.

Victim choice is part of the internal design. Your reference model learns of
dirty and clean non-read-set evictions from WriteBack and Evict requests, and
must treat any clean read-set line of a live transaction as possibly dropped
silently into the signature.

Protocol models
---------------

The protocol is checked by two Rumur models, run by ``make model`` outside CI.
``make model`` runs the message model at three caches with one line and with
two lines, the second cut down to finish within its limit, and four runs of
the pipeline model, each within 300 s. ``make model-full`` runs the message
model at one line without shortcuts and then at two lines without the cuts,
first at two caches and then at three, and ``make model-bounded`` runs it
without the cuts at three caches and two lines to a fixed depth. The
message model (``model/rbh_msg.m``) covers the coherence messages between
caches and the home, and the pipeline model (``model/rbh_pipe.m``) covers the
pipes of one cache cycle by cycle. You can
use them as an executable summary of the snoop answers, the incoming-message
rules, the home-node contract above and the ordering rules of the core port.

Message model
~~~~~~~~~~~~~

The model has three caches, a home node and one or two lines. Each cache holds
a line in I, S, E or M with one R and one W bit, a transaction state, a
signature bit, one MSHR and a write-back buffer of two entries. A signature
query may also report a false hit when another line is a member. Evictions
happen at any time to any line that is not in the write set and has no MSHR,
and clean copies are pushed into the write-back buffer by the first
transactional store to a dirty line. The home follows the home-node contract.
Channels are unordered, and any message that a state does not expect fails an
assertion.

Caches and lines are scalarsets, so Rumur counts states that differ only by a
permutation of caches or lines once, and every field that a state does not use
(an idle MSHR, a free buffer entry, an empty channel) is undefined. The home
also takes each SnpResp and CompAck in the step in which the cache sends it,
and starts a request in the step in which it is sent when the line is idle at
the home. These shortcuts remove states but no order of events. Nothing else
happens at the home for the line while such a message is in flight, and any
request or write-back that could overtake a started request can be issued
before it.

Data is tracked by age rather than value: every copy is current, old or
speculative (written by a live transaction). A committed store makes every
other copy old. The model checks:

- single writer or multiple readers,
- every valid line outside a write set holds current data, and every load
  returns it,
- a transaction commits only if no line it read was written and committed by
  another cache in the meantime (serializability at the commit points). The
  lines read are recorded apart from the R bits and the signature, so a lost R
  bit or signature entry fails this check,
- memory is current whenever no cache holds the line dirty and no write-back
  or read is in progress, so no speculative data reaches the home,
- every state can return to a state with no message in flight and no MSHR or
  buffer entry busy (deadlock freedom, a Rumur liveness property). Livelock is
  not checked.

``make model-full`` sets the constant ``TWO_LINES``, which gives the model the
required two lines. It also turns on three shortcuts, each of which removes
intermediate states but no order of events that the properties can see:

- Each transaction starts in the step that commits or aborts the previous
  one. A cache between transactions takes snoops, refills and write-backs
  exactly as a cache whose transaction has touched nothing yet.
- A WriteBack or Evict pushed while the home is idle for its line is handled
  by the home in the same step. Pushing an entry does not change the home's
  record, so any request that the home could start while the entry waits can
  be started before the push, and the entry then waits behind it as before.
- A refill or UpgradeGrant is received in the step in which the home sends
  it. Until then the requester's MSHR blocks every access and eviction of the
  line, and the home sends no snoop of it before the CompAck, so the only step
  in between that changes the outcome is an abort of the requester. That abort
  leaves the line filled and clean with the access dropped, which the model
  also reaches when the access is performed and the abort discards it, or
  when the line is only read.

At one line the first shortcut cuts the states from 1,035,659 to 314,584, and
the other two cut them further to 127,413. The properties are the same in
every run. ``make model`` runs one line with the first shortcut only, to stay
within five minutes on a loaded machine. ``make model-full`` starts with one
line and no shortcut, so the one-line result does not depend on them.

The two-line run of ``make model`` sets the constant ``CUT_DOWN`` beside
``TWO_LINES`` and has all three shortcuts. It keeps three caches, the R and W
bits, requester-wins, clean copies, every invariant and the liveness check,
and it leaves out these behaviours:

- Each cache has one request at a time. It sends no read while a write-back
  entry waits, and it pushes no entry (an eviction or a clean copy) while its
  MSHR is busy, so its write-back buffer holds one entry. A read that waits
  for a write-back of its line, a write-back beside a read of the other line
  and two buffer entries of one line are therefore not reached.
- Read-set lines are never evicted, so the signature stays empty. Signature
  hits, false hits from the other line and the silent drop of read-set lines
  are not reached.
- TABORT is not issued. Conflict aborts still discard the write set of both
  lines.

The one-line run of ``make model`` checks each of these at one line, except
false hits, which need a second line. ``make model-full`` checks all of them
at two lines with two caches, and ``make model-bounded`` at three caches to
13 steps. A form of the cut-down run that sent reads behind a write-back, but
had no clean copies, found 2,829,029 states, and its liveness check did not
end within five minutes.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Threads
     - States
     - Rules fired
     - Run time
     - Result
   * - 3 caches, 1 line, back to back (``make model``)
     - 4
     - 314,584
     - 2,694,408
     - 30 s
     - no error
   * - 3 caches, 2 lines, cut down (``make model``)
     - 4
     - 355,007
     - 3,166,424
     - 61 s
     - no error
   * - 3 caches, 1 line, no shortcut (``make model-full``)
     - 1
     - 1,035,659
     - 7,857,165
     - 595 s
     - no error
   * - 2 caches, 2 lines (``make model-full``)
     - 1
     - 1,563,659
     - 14,140,537
     - 249 s
     - no error
   * - 3 caches, 2 lines (``make model-full``)
     - 2
     - 21,970,000 found, about 10,060,000 of them still queued
     - about 159,600,000
     - not finished after 5,700 s
     - no error in the states reached
   * - 3 caches, 2 lines, 13 steps (``make model-bounded``)
     - 1
     - 5,135,778
     - 32,922,180
     - 3,572 s
     - no error to that depth

The two rows of ``make model`` come from one ``make model`` run on the model
files of 56dcbe6, which are those of the shipped tree, with its default of four
threads, pinned to two cores of a shared machine at a load average of about 19
on eight cores. The other runs were made on that machine under full load, a
load average of about 25, except the one at two caches. The runs that finished
include the liveness check, except ``make model-bounded``, which has none. With
two threads on that machine, one line without shortcuts explored every state in
about 200 s, and the 300 s limit of ``make model`` stopped it during its
liveness check.

The row at three caches and two lines is the model that ``make model-full``
builds, run with two threads, an address-space limit of 6 GB (``prlimit``) and
a time limit of 5,700 s. Its verifier was generated with
``--scalarset-schedules off`` and ``--pointer-bits 48`` and kept Rumur's
packed states. It reached the time limit at 1.6 GB, about 74 bytes per
state, with its queue still growing. An earlier run on three threads found
24,980,000 states, 10,400,000 of them queued, after 3,345 s. Such a run checks
the invariants only in the states that it reached, and it does not check
deadlock freedom, because Rumur checks a liveness property only after the
whole state space has been explored. ``make model-bounded`` checks the
invariants in every state within 13 steps of the start.

A run with two or more threads prints the rules fired and the queue of each
thread, so the table gives the sum of the last report of every thread. The run
at two caches checks every property at two lines, including deadlock freedom.

The two-line model at three caches is also known to fail when one of the
following faults is planted in a copy of it. Each run used one thread and
stopped at the first error. The same faults are also found at one line, with
and without the shortcuts.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Check that fails
     - States to the error
   * - A SnpShared that hits the write set does not abort (requester-wins lost)
     - write-set data leaves the cache
     - 102
   * - An evicted read-set line is not put into the signature
     - committed transaction read a stale value
     - 6,543
   * - A clean copy stays a WriteBackKeep at the commit point
     - memory is current when no cache holds the line dirty
     - 942,808
   * - A SnpInvalidate does not mark a waiting Upgrade as having lost its copy
     - unexpected refill data
     - 49,770

The cut-down two-line run of ``make model``, with one thread, fails on the
first fault after 82 states and on the fourth after 13,194 states. It cannot
reach the second, because it evicts no read-set line, and it explores all
318,549 states without finding the third, because a clean copy waits in its
write-back buffer only while the home is busy with the line. The one-line run
of ``make model`` fails on the second after 1,408 states and on the third
after 28,910 states.

Exhaustive symmetry reduction finds the same number of states for one line
and takes twice as long. At two lines it finds a fifth fewer states to a depth
of 12 steps but runs five times slower, so the model uses Rumur's default
heuristic.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The model is cut down as follows.

- Back-to-back transactions in ``make model``, and in its two-line run one
  request per cache, no eviction of a read-set line and no TABORT, to stay
  within five minutes (see above). Serializability across two lines and the
  sharing of the MSHR between lines are checked by that run. False signature
  hits, and reads and write-backs of two lines that are in progress together,
  are checked only by ``make model-full`` and ``make model-bounded``. The
  first finishes at two caches, but not at the required three (see the
  table), and the second stops at 13 steps. Simulation covers them, through
  the serial-order check of the system testbench and the signature tests.
- Every access is transactional. Plain data reaches the caches only through
  committed transactions, and uncacheable accesses are not modeled.
- One hart per cache, no nesting, and no capacity abort (evictions are
  spontaneous instead).
- One MSHR per cache with one parked access, and no secondary misses.
- A WriteBack and its data, a SnpResp and its data, and the two refill beats
  are each one message. The refill and its wake-ups are one step, because the
  home never snoops the line before the CompAck.
- The home's acknowledgment of a WriteBack or Evict is received in the same
  step as the home handles it.
- Credits are not modeled.

What the model decided
~~~~~~~~~~~~~~~~~~~~~~

Writing and running the model fixed these rules, which this document states
in their sections:

- A read from a cache that the home still lists is served from memory without
  snooping the requester (home rule 8). Read-set lines are dropped silently,
  so this is the normal case when a transaction reads such a line again.
- A clean copy stops answering snoops at the commit point of its transaction.
  The model found the failing case: a committed line with a clean copy still
  in the buffer is downgraded by a SnpShared, read again by the next
  transaction and dropped silently, and a SnpInvalidate then took the stale
  clean copy to memory (test ``model_stale_clean_copy``).
- An Upgrade that loses its shared copy before it is sent, while it waits for a
  write-back of the same line, still expects data. The model found the home's
  data answer flagged as unexpected (test ``model_upgrade_lost_before_send``).
- The home has at most one snoop per line and cache outstanding, handles the
  requests of one cache for one line in order, and updates its record from
  the final state of each SnpResp (home rules 9, 10 and 12).

Pipeline model
~~~~~~~~~~~~~~

The pipeline model follows one set of two ways and one hart, cycle by cycle.
A single rule advances every stage at once, and the inputs of a cycle (a new
load, a new store, a snoop, a command and a step of the home) are parameters
of that rule. The model contains:

- the load pipe (tag and bank read in L1, compare, R set and response in L2)
  with a replay queue of one entry,
- the store pipe (tag read in S1, perform in S2) with a held-store buffer of
  two entries and the write-back reservation of transactional stores,
- the store merge buffer with two entries, each with a transactional and a
  hold flag,
- the snoop pipe (check and state change in P2, abort point and line read in
  P3) with one response slot,
- victim choice, eviction into a write-back buffer of one entry and the
  clean-copy push,
- one MSHR, the two-beat refill, the fill in the cycle after the last beat
  and the wake-ups,
- the commit point, decided at the end of the previous cycle, and the abort
  point.

RAM ports are granted in the priority order of the microarchitecture, and the
same-cycle rules are those it states: snoop before store, load R bits seen by
the snoop in P2, eviction cancelled by a hit on the victim in the same cycle,
and the commit and abort masks for the snoop in P2.

A store is held in S2 for the reasons of `Held stores`_ that the model has: an
older held store of its line, an older load of its hart to the line that waits
to replay (run 4 only), an MSHR of its line without a free slot, a busy MSHR
when it needs one, and a clean copy that finds no write-back entry free.
Each entry records the event that it waits for. At the end of every cycle, an
entry that waits for a slot becomes ready when the MSHR has a free slot, has
finished or serves another line, and an entry that waits for an MSHR becomes
ready when the MSHR is free. There is no timer. A ready entry is retried when
the merge buffer has room, no wake-up takes the cycle, no store was held in
that cycle and no older entry of its line is waiting. A transactional entry is
retried only while a write-back entry can be reserved. A retry keeps its entry
while it passes through the pipe and goes back to it when it is held again. In
S2 a store is held behind every older entry of its line, so the stores of one
line are performed in order of entry. New stores are accepted while the buffer
has room.

In runs 1 to 3 a store waits at the port while an older load of its line can
still replay. Run 4 accepts it, as the RTL does, and orders the two with the
load's hold mask. A fresh load takes as its mask the held-store entries in use
when it checks the held stores, and an entry leaves every mask when it frees.
A load that has passed through the replay queue waits only for the held and
retried stores in its mask. A store in S2 for the first time is younger than
every such load, and a retried store is younger than each one whose mask
lacks its entry. A store that meets an older load of its line in the replay
queue, L1 or L2 is held until a load has been in L2 (or the abort point has
passed), and it takes no MSHR in that cycle, so a load that misses beside it
allocates the MSHR.

The home is abstract. It keeps a memory value and a directory state for each
line, answers requests after any delay, and sends a snoop of either kind to
any line at any time, except between its data and the CompAck. Because it
runs one transaction per line, it neither answers this cache's request nor
acknowledges its write-back for a line while its own snoop of that line to
this cache is outstanding.

Data is one bit per line. Every store writes the inverse of the value that the
core expects for its line, so that a store performed out of order, lost or
leaked always changes a value that is checked. The model checks that:

- every load returns the value of the youngest store of the hart to its line
  accepted before it, or the memory value,
- every valid line, with the merge buffer applied, holds the latest performed
  value, and a line outside the write set holds the committed value,
- every snoop response and every evicted line carries the committed value,
  and no snoop reads a write-set line,
- a clean copy is read before any transactional store of its line reaches the
  array, and a held merge-buffer entry always has its clean-copy read pending,
- memory holds the committed value whenever the cache holds no newer copy,
- an aborted transaction leaves no value visible to loads or snoops,
- a SnpInvalidate that touches the live read or write set, and a SnpShared
  that touches the live write set, raise a conflict,
- a line is never valid in two ways, and a write-set line is never a victim,
- every state can return to a state with no request in flight (a Rumur
  liveness property, which covers every accepted request completing or being
  discarded).

The whole model does not finish within five minutes, so the constant
``CONFIG`` in ``model/rbh_pipe.m`` selects one of four runs, and ``make
model`` checks each of them on its own. Every run has two ways and one hart.
In runs 1 to 3, stores, snoops and transactional loads go to line 0, and any
other line is loaded only outside transactions. Run 4 checks the order of
held stores. Its stores and loads go to both lines, so a store can pass a held
store of the other line, its snoops go to line 0, and it has no transactions.

.. list-table::
   :header-rows: 1

   * - Run (``CONFIG``)
     - Lines
     - MSHR slots
     - Transactions
     - States
     - Run time
     - Result
   * - 1 (``rbh_pipe``)
     - 3
     - 1
     - no
     - 170,978
     - 35 s
     - no error
   * - 2 (``rbh_pipe2``)
     - 1
     - 2
     - yes
     - 158,748
     - 28 s
     - no error
   * - 3 (``rbh_pipe3``)
     - 2
     - 1
     - yes
     - 654,058
     - 133 s
     - no error
   * - 4 (``rbh_pipe4``)
     - 2
     - 1
     - no
     - 357,384
     - 62 s
     - no error

The run times are those of the ``make model`` run of the message model
table, with four threads on two cores, and they include the liveness check.
An earlier ``make model`` run with two threads at a load average of about 25
took 194 s and 192 s for runs 1 and 2, and run 3 ran past its limit there and
took 835 s with ``LIMIT=2700``.

Run 4 also fails when its load order is removed from a copy. A store in S2
that ignores older loads waiting to replay fails the load value assertion
after 13,527 states, and a fresh load that takes an empty mask, so that it
passes older held stores of its line, fails it after 1,911 states.

Each run is also known to fail when one of the rules that the model decided
(see below) is removed. The table lists the check that fails, and a dash where
the run cannot reach the fault. These faults were planted before the
held-store buffer was modeled. With the buffer, removing the S2 check against
older held stores of the line fails the memory invariant in run 2 after 43,963
states.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Run 1
     - Run 2
     - Run 3
   * - Store ready waits for older loads of its line
     - load value assertion
     - load value assertion
     - load value assertion
   * - Wake-up waits for an older slot in flight
     - \-
     - load value assertion
     - \-
   * - Clean copy becomes a WriteBackKeep at the abort point
     - \-
     - memory invariant
     - memory invariant
   * - Woken load skips stores that were not woken
     - liveness
     - liveness
     - liveness

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To stay within five minutes the model is cut down as follows.

- Evictions happen only in run 1, which has no transactions. Three lines with
  transactions reached about 3.8 million states, and the liveness check of
  that state space did not end within five minutes. The signature is
  therefore never written, and victim choice beside a write-set line, the
  eviction of a read-set line, signature conflicts and capacity aborts are not
  checked.
- Two MSHR slots appear only in run 2, which has a single line, so wake-ups
  from two slots never meet an MSHR busy with another line. Two lines with
  two slots took 196 s, which leaves too little margin on a shared machine.
- The read and write sets hold at most line 0.
- A ReadShared is always granted S. Unique clean lines still come from a
  ReadUnique whose store is discarded.
- TACK is given in the cycle after the abort point, so the hart never stays
  in the aborted state while the pipes drain.
- At most one new load, store or snoop arrives in a cycle. A command and a
  home step can still come in the same cycle as any of them. A load and a
  store accepted in the same cycle are therefore not checked.
- A line is one doubleword in one bank, and every store writes all of its
  bytes. Byte masks, partial merges and the merge buffer's read of the old
  doubleword are not modeled. The second refill beat takes its cycle but holds
  no checked data.
- The held-store buffer has two entries. In runs 1 to 3 every store goes to
  line 0 and waits at the port behind an older load of its line. Run 4, which
  stores to both lines and holds a store behind an older load, has no
  transactions, because with them it found 4,190,000 states, with states still
  queued, when it reached the 300 s limit. The abort point as the
  event that retries a store held for a load, and transactional held stores
  beside a held store of the other line, are therefore not checked. An event
  is taken at the end of its cycle, so a
  slot that frees and is taken again in one cycle wakes no held store, and
  the retry bounds of `Held stores`_ are not checked.
- Queue depths are the smallest that still collide: one replay entry, two
  held-store entries, two merge-buffer entries, one write-back entry, one
  snoop slot and one MSHR with one slot (two in run 2).
- A snoop enters P2 in the cycle after it arrives. P1 only delays a snoop that
  arrives at any time, and the signature is read in P2, which gives the same
  answer as a query issued in P1.
- The three tag copies are one copy, compared in L2 and S2 with the valid
  flops of that cycle. An allocation waits while a store is in S1, without the
  four-cycle age limit.
- Every merge-buffer write wins the bank over a load, so the aged priority is
  not modeled. The victim is the lowest eligible way instead of the PLRU way.
- The load result is checked in L2. L3, S3 and response timing are not
  modeled, and a woken request reports its outcome in L2 or S2 rather than
  in cycle 3.
- Credits, channel timing and the refill buffer beyond one beat are not
  modeled.
- One hart, so none of the two-hart rules. Nesting, interrupts, uncacheable
  accesses and false signature hits are not modeled.
- No other cache writes memory. Serializability against other caches is left
  to the message model.

What the pipeline model decided
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing and running the model fixed these rules. The first three
counterexamples are kept as directed tests.

- A younger store must never perform ahead of an older replaying load of its
  hart to overlapping bytes. The model found a load that replayed and was then
  passed by a younger store to its line, so it returned the younger store's
  value (test ``model_store_passes_replayed_load``). The model holds such a
  store at the port. The RTL instead sends it from S2 to the held-store
  buffer until the load has read its data, so the port does not stall.
- An MSHR wakes a slot only when no older slot of the entry is in flight,
  except that a load can follow older loads in flight. The model found a woken
  store performed ahead of an older woken load that had lost its bank and gone
  back to its slot (test ``model_woken_store_passes_load``).
- At the abort point a clean copy becomes an ordinary WriteBackKeep. Its data
  is then the current line, so it answers snoops, and a later commit does not
  mark it stale. The model found the clean copy of an aborted transaction
  marked stale at the next commit, so a SnpShared was answered without data
  and memory lost the line (test ``model_clean_copy_after_abort``).
- A store that an older load of its hart stops in S2 takes no MSHR in that
  cycle. The first form of run 4 let every store in S2 allocate ahead of a
  load in L2, as runs 1 to 3 do. A replayed load that missed beside a younger
  retried store of its line then replayed, the store was held behind it, and
  the two met again in L2 and S2 after every retry, which the liveness check
  reported. The RTL does not present such a store to the MSHRs, so the load
  allocates.
- A woken load skips the same-hart store check in L1. Any store to its line
  that is older was parked ahead of it in the same MSHR entry, which wakes
  slots in order, and any other store was accepted after the load parked. The
  model found a deadlock when the load's MSHR had no free slot. The younger
  store could not park, so it circled through the held-store path, S0, S1
  and S2 and blocked every wake-up of the older load. The RTL showed the same hang
  (test ``secondary_miss_overflow``).
- The home answers no request and acknowledges no write-back of this cache for
  a line while its own snoop of that line to this cache is outstanding, and it
  does not snoop a line in the cycle in which it starts sending that line's
  data. Both follow from the home running one transaction per line.
- A SnpShared that conflicts with a write-set line is answered I. The line is
  invalidated in P2, and the response carries the clean copy's data when the
  write-back buffer holds it and no data otherwise.
- A transactional store that needs a clean copy but holds no reservation (a
  woken store, or a held one) takes a free unreserved write-back entry.
  Without one it goes back to its slot or to the held-store buffer.
