Formal proofs
=============

The cache body ``rbh_cache`` is checked with SymbiYosys at proof size, where
every state machine is small enough for a model checker but every unit is the
shipped RTL. ``make formal`` elaborates the harness once and then runs one
bounded model check per property group, all at once.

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
store. The tag and data RAMs keep their behavioral models. Their contents start
unconstrained, as after a real reset.

Environment
-----------

The harness drives every input of the body from free values and restricts them
only by the rules of the interface specification. Addresses are limited to
eight lines, four in each set, so that misses, evictions and snoops meet on the
same lines. The harness ties line address bits 37 to 3 of every load, store
and snoop address to zero. Reset is held in the first
cycle only. APB is idle, so ``TM_EN`` keeps its reset value of one.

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

The search for a snoop data beat (``reach_snoop``) does not end in this full
environment, so that task alone keeps the ``focus_*`` assumptions of the
harness. They allow no loads and no commands, only plain cacheable stores to
line 0 and snoops to line 0, and they make the home grant a credit on every
channel in every cycle while fewer than 14 are unspent. Each of them removes
traces and adds none, so a trace found under them is also a trace of every
other task. All other tasks delete them.

Properties
----------

Each property is written as a one-expression assertion on registered history
in ``dv/formal/rbh_cache_formal.sv``. The same properties are written as
concurrent SVA in the bound checker ``rtl/sva/rbh_cache_sva.sv``, which is
listed in ``rtl/rbh_sva.f`` and runs in every top-level test. Its directory
check is the cache-side half only: a line becomes unique only in the cycle
after a fill granted E or an UpgradeGrant.

Isolation is checked on data. The harness picks one free marker byte that only
transactional stores of the first transaction may write, and that refill data
never holds before a commit point. No DAT-out beat may carry the marker before
the first commit point, so data written by a live or aborted transaction can
never leave, whatever path it takes. The same holds for the data of every
write-back-buffer entry, which catches a clean copy or an eviction that took
transactional data a few cycles before its beats could leave.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Task
     - Property
     - Assertions
   * - ``isolation``
     - No data written by a live transaction leaves the cache, and no snoop
       response carries a line whose W bit is set.
     - No DAT-out beat and no write-back-buffer entry carries the marker
       before a commit point. A snoop or eviction line read never reads a line
       with a W bit.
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
       merge-buffer entry or live hold-FIFO entry remains.
   * - ``swmr``
     - Single writer or multiple readers against the directory model.
     - A valid unique line is recorded by the directory as granted E. A dirty
       line is unique. A line is never valid in two ways of its set.
   * - ``snoop``
     - Every accepted snoop is answered within the bound.
     - While the home keeps at least one RSP-out and two DAT-out credits with
       the cache from the snoop's acceptance on, its SnpResp is driven within
       12 cycles and its second data beat within 14.

A bounded check only means something if the events it guards can happen within
its depth. The four ``reach`` tasks assert that an event never happens and
pass when the model checker finds the counterexample: a commit point with W
lines, an abort point with W lines, a snoop data beat and a WriteBack data beat.
To save time the commit, abort and WriteBack searches start a few cycles
before the event can first occur, so the cycle they report is where the event
was found, not necessarily the earliest one. The snoop search starts at reset,
so its cycle is the earliest under its narrowed stimulus.

Running the proofs
------------------

``make formal`` needs Yosys with ``read_slang``, SymbiYosys and ABC. All tasks
run at once (``FORMAL_JOBS`` sets another count), each bounded to its own
depth in ``dv/formal/rbh_cache.sby``, except ``flash``, which is a full proof.
The work folders and logs are placed under ``build/formal``. A task that runs
past its time limit (1,800 seconds), stops with an error, finds a
counterexample or leaves a proof undecided fails the target, unless it is
listed in ``dv/known_failures.lst`` with its reason. The runner prints the
cycle of every counterexample.

The engines are chosen per task.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Engine
   * - ``isolation``, ``commit``, ``abort``, ``swmr`` and the ``reach`` tasks
     - ``abc bmc3``
   * - ``snoop``
     - ``abc scorr; dc2; bmc3``
   * - ``flash``
     - ``abc scorr; dc2; pdr``

Signal correspondence (``scorr``) merges the registers that hold equal or
constant values in every reachable state. In the snoop task it cuts the
latches from 4,081 to 2,892. In one comparison on a loaded machine, frame 29
of that task took 157 seconds with it and 307 seconds without it. The other
bounded tasks keep plain ``bmc3``, with which their depths were chosen.

The ABC witness cannot be replayed into a trace (``aigsmt none``), because the
RAM models become flops named like memory words. To study a counterexample,
change the engine of its task to ``smtbmc yices`` and rerun it with
``sby -f rbh_cache.sby <task>`` in ``build/formal``. The engine writes
``engine_0/trace.vcd`` and the witness ``engine_0/trace.yw``. This command,
run in the task folder, replays the witness with every net of the body::

   yosys -p 'read_rtlil model/design_prep.il; sim -r engine_0/trace.yw -scope rbh_cache_formal -vcd sim.vcd'


Results
-------

The ``flash`` task is proved for every depth by PDR. Every other property is
checked by bounded model checking from reset to the depth in the table, where
a depth of 31 covers cycles 0 to 30. These are not proved by induction,
because the body holds about 4,000 latches at proof size and the invariants
that induction would need are not written. A PDR run on the other isolation,
commit, abort and single-writer assertions left eight of its ten outputs open
after four minutes, so they stay bounded.

Times are wall-clock seconds from the start of the tasks, including the build
of each model, in one run of ``make formal`` with all tasks in parallel on a
machine loaded by other jobs (load average 10 to 20 on eight cores). The whole
target took 14.5 minutes, of which one minute went to elaborating the harness.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth (cycles)
     - Result
     - Time (s)
   * - ``isolation``
     - 21
     - No counterexample
     - 389
   * - ``commit``
     - 24
     - No counterexample
     - 679
   * - ``abort``
     - 21
     - No counterexample
     - 341
   * - ``swmr``
     - 16
     - No counterexample
     - 111
   * - ``snoop``
     - 31
     - No counterexample
     - 795
   * - ``flash``
     - unbounded
     - Proved
     - 495
   * - ``reach_commit``
     - 32
     - Reached in cycle 21
     - 574
   * - ``reach_abort``
     - 32
     - Reached in cycle 20
     - 435
   * - ``reach_writeback``
     - 32
     - Reached in cycle 25
     - 683
   * - ``reach_snoop``
     - 32
     - Reached in cycle 30
     - 378

The bounds leave these gaps. The earliest DAT-out beats found are a WriteBack
beat in cycle 25 and a snoop beat in cycle 30, both past the 21 cycles of the
isolation task. On DAT-out that task rests on the line-read checks and on the
write-back-buffer check, and no reach task shows that a
write-back-buffer entry receives data within that bound. The abort task
covers abort points up to cycle 20, and an abort point with W lines is found
in cycle 20. The snoop task checks the response bound of every snoop
accepted up to cycle 18 and the data bound of every snoop accepted up to
cycle 16. Its depth takes in cycle 30, where the first snoop data beat leaves
under the narrowed stimulus. In that trace a plain store to line 0 is
accepted in cycle 1, its ReadUnique leaves in cycle 10 and the refill beats
arrive in cycles 11 and 12. The woken store performs in cycle 19, CompAck
leaves in cycle 23, and a SnpShared accepted in cycle 24 is answered with
data in cycle 28, its first beat leaving in cycle 30.
