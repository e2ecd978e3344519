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

The searches for a snoop data beat and an eviction beat did not end within
half an hour in this full environment, so the ``cover_snoop`` and ``cover_eviction`` tasks keep the
``focus_*`` assumptions of the harness. Both allow no loads and no commands,
and make the home grant a credit on every channel in every cycle while fewer
than 14 are unspent. ``cover_snoop`` allows only plain cacheable stores to line
0 and snoops to line 0. ``cover_eviction`` allows only plain cacheable stores to
the four lines of set 0 and no snoops. Each assumption removes traces and adds
none, so a trace found under them is also a trace of every other task. All
other tasks delete them.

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
   * - ``isolation_read``
     - No snoop response carries a line whose W bit is set.
     - A snoop or eviction line read never reads a line with a W bit.
   * - ``isolation_data``
     - No data written by a live transaction leaves the cache.
     - No DAT-out beat and no write-back-buffer entry carries the marker
       before a commit point.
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

Strong isolation is split in two tasks, because the line-read checks need only
the control logic while the marker checks keep the whole data path (about
12,000 latches against 4,000). Every deep task keeps the same assertions as
the CI task of the same name without ``_deep``, so the two differ only in
depth.

Events and their reach
----------------------

A bounded check says nothing about an event that cannot happen within its
depth. Every event that a bounded property constrains is therefore a cover
point of the harness, and the cover tasks report the first cycle in which each
one is reached. Cycle 0 is the reset cycle, and a depth of N covers cycles 0 to
N-1. The SMT engine checks the cover points cycle by cycle from reset, so the
cycle that ``cover_events`` reports is the earliest in the full environment.
``cover_eviction`` and ``cover_snoop`` search under narrowed stimulus (see
Environment), so their cycles are the earliest under that stimulus and can
only be later than the earliest in the full environment.

.. list-table::
   :header-rows: 1
   :widths: 24 46 18 12

   * - Cover point
     - Event
     - Task
     - Cycle
   * - ``reach_refill_e``
     - Second refill beat granted E
     - ``cover_events``
     - 12
   * - ``reach_abort_w``
     - Abort point with W lines
     - ``cover_events``
     - 20
   * - ``reach_commit_w``
     - Commit point with W lines
     - ``cover_events``
     - 21
   * - ``reach_inval_unique``
     - SnpInvalidate accepted for a valid unique line
     - ``cover_events``
     - 21
   * - ``reach_clean_copy_data``
     - DAT-out beat of a clean copy (WriteBack that keeps the line)
     - ``cover_events``
     - 25
   * - ``reach_snoop_dirty``
     - Snoop accepted for a dirty line, which is answered with data
     - ``cover_snoop``
     - 24
   * - ``reach_snoop_data``
     - DAT-out beat of a snoop response
     - ``cover_snoop``
     - 30
   * - ``reach_eviction_data``
     - DAT-out beat of an eviction (WriteBack that releases the line)
     - ``cover_eviction``
     - 31

A property is checked on an event only if its depth exceeds the event's cycle
plus the time that the property allows the event to complete. The assertions of
``commit`` and ``abort`` look at the cycle after the commit or abort point. A
SnpInvalidate of a unique line changes the directory record only with its
SnpResp, which is due within 12 cycles. A snoop accepted in cycle c must drive
its SnpResp by cycle c+12 and its second data beat by cycle c+14, and a late
one fails in the cycle after. A snoop task of depth N therefore checks the
response bound of every snoop accepted up to cycle N-14 and the data bound of
every snoop accepted up to cycle N-16.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Property
     - Events that it constrains
     - Depth needed
   * - Isolation, line reads
     - Snoop line read of a unique line (SnpInvalidate accepted in 21),
       eviction line read (before the eviction beat of 31)
     - 32
   * - Isolation, data
     - DAT-out beats of a clean copy (25), a snoop (30) and an eviction (31)
     - 32
   * - Atomic commit
     - Commit point with W lines (21)
     - 23
   * - Abort cleanliness
     - Abort point with W lines (20)
     - 22
   * - Single writer
     - Refill in E (12), SnpInvalidate of a unique line (21, answered by 33),
       eviction (31)
     - 34
   * - Snoop bound
     - SnpInvalidate of a unique line (21), snoop answered with data (24)
     - 40

Running the proofs
------------------

``make formal`` needs Yosys with ``read_slang``, SymbiYosys and ABC, and the
deep run also needs Yices. It elaborates the harness once and then runs the CI
set: ``isolation_read``, ``isolation_data``, ``commit``, ``abort``, ``swmr``
and ``snoop`` at their CI depths and the ``flash`` proof.
``make formal FORMAL_RUN=deep`` runs the deep set outside CI:
``isolation_read_deep``, ``isolation_data_deep``, ``swmr_deep`` and
``snoop_deep`` at the depths needed above, and the three cover tasks. Three
tasks run at once unless ``FORMAL_JOBS`` gives another count, and
``FORMAL_TASKS`` picks some tasks of the chosen set (for example
``make formal FORMAL_RUN=deep FORMAL_TASKS=snoop_deep``). The depths are set
in ``dv/formal/rbh_cache.sby``, and the work folders and logs are placed under
``build/formal``.

A task fails the target if it runs past its time limit (3,600 seconds in the
CI set, 14,400 seconds for a deep task and 3,600 seconds for a cover task),
stops with an error, finds a counterexample, leaves a proof undecided, keeps
no assertion or cover point, or leaves a cover point unreached. A task listed
in ``dv/known_failures.lst`` with its reason does not fail the target. The
runner prints the cycle of every counterexample, the reach cycle of every
cover point and, for a bounded task that stopped without a counterexample,
the depth that it completed.

The time limit of a task runs from the start of sby, also while the task
waits for one of the ``FORMAL_JOBS`` job slots, so the CI tasks are started
longest first. With the tasks listed in their file order and a limit of 1,800
seconds, the snoop task once spent 22 minutes waiting on a loaded machine and
timed out at depth 32.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Engine
   * - ``isolation_read``, ``commit``, ``swmr``, ``snoop`` and their deep forms
     - ``abc scorr; dc2; bmc3 -c``
   * - ``isolation_data``, ``abort`` and the deep form
     - ``abc dc2; bmc3 -c``
   * - ``flash``
     - ``abc scorr; dc2; pdr``
   * - Cover tasks
     - ``smtbmc yices``

Signal correspondence (``scorr``) merges the registers that hold equal or
constant values in every reachable state and cuts the control models from
about 4,100 latches to 2,900. On the models that keep the data path it takes
about eight minutes and removes only 100 of 12,000 latches, so
``isolation_data`` and ``abort`` skip it. The ``-c`` option makes ``bmc3`` use
CaDiCaL instead of its default MiniSat solver, which cuts the time of the
hard cycles several-fold (see Engine measurements).

The ABC witness cannot be replayed into a trace (``aigsmt none``), because the
RAM models become flops named like memory words. To study a counterexample of
a CI task, change its engine to ``smtbmc yices`` and rerun it with
``sby -f rbh_cache.sby <task>`` in ``build/formal``. The SMT engine writes
``engine_0/trace.vcd`` and the witness ``engine_0/trace.yw``. This command,
run in the task folder, replays the witness with every net of the body::

   yosys -p 'read_rtlil model/design_prep.il; sim -r engine_0/trace.yw -scope rbh_cache_formal -vcd sim.vcd'

Results
-------

The ``flash`` task is proved for every depth by PDR. Every other property is
checked by bounded model checking from reset to its depth. Times are engine
seconds of one run of ``make formal`` with ``FORMAL_JOBS=2`` on the shared
eight-core machine at a load average of 11 to 16. ``isolation_data`` was run
alone afterwards with ``FORMAL_TASKS=isolation_data``, because the first run
still had it at depth 24 (see Engine measurements).

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Proved or bounded
     - CI depth
     - Deep depth
     - Engine
     - Result
     - Time (s)
   * - ``isolation_read``
     - Strong isolation, line reads
     - Bounded
     - 23
     - 32
     - ``scorr; dc2; bmc3 -c``
     - No counterexample
     - 120
   * - ``isolation_data``
     - Strong isolation, data
     - Bounded
     - 23
     - 32
     - ``dc2; bmc3 -c``
     - No counterexample
     - 260
   * - ``commit``
     - Atomic commit
     - Bounded
     - 24
     - not needed
     - ``scorr; dc2; bmc3 -c``
     - No counterexample
     - 132
   * - ``abort``
     - Abort cleanliness
     - Bounded
     - 23
     - not needed
     - ``dc2; bmc3 -c``
     - No counterexample
     - 232
   * - ``swmr``
     - Single writer or multiple readers
     - Bounded
     - 20
     - 34
     - ``scorr; dc2; bmc3 -c``
     - No counterexample
     - 238
   * - ``snoop``
     - Bounded snoop response
     - Bounded
     - 33
     - 40
     - ``scorr; dc2; bmc3 -c``
     - No counterexample
     - 374
   * - ``flash``
     - Commit and abort clears
     - Proved for every depth
     - unbounded
     - unbounded
     - ``scorr; dc2; pdr``
     - Proved
     - 59

The run took 18 minutes of wall time with two tasks at a time, of which about
eight went to ``isolation_data`` at depth 24 before it was stopped in cycle 23.
At depth 23 the engine times add up to about 1,415 seconds, so with three
tasks at a time, one minute of elaboration and the model builds the CI set
takes about 11 minutes on this machine.

Atomic commit and abort cleanliness reach their events within CI. The CI
``snoop`` task checks the response bound of every snoop accepted up to cycle
19 and the data bound up to cycle 17. ``swmr`` reaches the refill in E but
neither the SnpResp of a SnpInvalidate of a unique line nor an eviction.
``isolation_data`` ends before the first DAT-out beat, so within CI it checks
the write-back-buffer entries only.

Deep runs
~~~~~~~~~

The deep set has not been run to the end. The first table gives the earlier
runs with the default ``bmc3`` solver, one task at a time on the machine at a
load average of 20 to 35. Each was stopped by hand, so the cycle given is the
last that it checked without a counterexample.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Engine
     - Result
     - Time (s)
   * - Isolation, all seven assertions
     - 32
     - ``bmc3``
     - Stopped in cycle 23
     - 1,300
   * - ``swmr_deep``
     - 34
     - ``bmc3``
     - Stopped in cycle 19
     - 1,620
   * - ``snoop_deep``
     - 40
     - ``scorr; dc2; bmc3``
     - Stopped in cycle 33
     - 1,620
   * - ``cover_events``
     - 34
     - ``smtbmc yices``
     - Reached all five points
     - 639
   * - ``cover_eviction``
     - 34
     - ``smtbmc yices``
     - Reached in cycle 31
     - 144
   * - ``cover_snoop``
     - 34
     - ``smtbmc yices``
     - Reached in cycles 24 and 30
     - 203

In those runs Yices completed isolation cycle 22 after 631 seconds and had
not completed cycle 23 after a further 7 minutes. On ``swmr_deep`` Yices had
not completed cycle 18 after 20 minutes, and ``bmc3`` completed cycle 18 after
700 seconds. The ``cover_events`` time is that of a run that also searched for
the eviction beat in the full environment. That search had not ended after 37
minutes (cycle 27), which is why the eviction beat has its own narrowed task.

To run the deep set when the machine is free, start each deep task on its own
core, for example::

   make formal FORMAL_RUN=deep FORMAL_JOBS=4 FORMAL_TASKS="snoop_deep isolation_data_deep isolation_read_deep swmr_deep"
   make formal FORMAL_RUN=deep FORMAL_JOBS=3 FORMAL_TASKS="cover_events cover_eviction cover_snoop"

Engine measurements
~~~~~~~~~~~~~~~~~~~

Each model below was written by SymbiYosys for one task and then run with
``yosys-abc`` alone (``fold; strash``, the preprocessing and ``bmc3 -v``), one
or two solvers at a time, on the shared eight-core machine at a load average
of 11 to 16. The table gives the seconds that ``bmc3`` spent on each cycle,
which is the time from the end of one cycle to the end of the next. Cycles
before 16 took under 10 seconds each in every model. A dash means that the run
was stopped earlier.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``swmr``, ``bmc3 -c``
     - ``swmr``, ``scorr; dc2; bmc3 -c``
     - ``snoop``, ``scorr; dc2; bmc3 -c``
     - ``isolation_read``, ``scorr; dc2; bmc3 -c``
     - DAT-out marker check, ``dc2; bmc3 -c``
     - Write-back-buffer marker check, ``dc2; bmc3 -c``
   * - Latches
     - 4,198
     - 3,009
     - 2,901
     - 2,861
     - 11,995
     - 10,715
   * - 16
     - 48
     - 26
     - 26
     - 1
     - 5
     - 6
   * - 17
     - 44
     - 36
     - 3
     - 1
     - 10
     - 4
   * - 18
     - 50
     - 43
     - 3
     - 11
     - 5
     - 22
   * - 19
     - 79
     - 53
     - 3
     - 24
     - 38
     - 28
   * - 20
     - ``-``
     - 104
     - 4
     - 7
     - 23
     - 15
   * - 21
     - ``-``
     - 179
     - 7
     - 14
     - 29
     - 40
   * - 22
     - ``-``
     - ``-``
     - 5
     - 49
     - 63
     - 66
   * - 23
     - ``-``
     - ``-``
     - 11
     - 137
     - 104
     - over 500, stopped
   * - 24
     - ``-``
     - ``-``
     - 10
     - 154
     - 164
     - ``-``
   * - 25
     - ``-``
     - ``-``
     - 7
     - 289
     - over 400, stopped
     - ``-``
   * - 26 to 31
     - ``-``
     - ``-``
     - 16, 17, 10, 25, 45, 53
     - ``-``
     - ``-``
     - ``-``
   * - 32 to 34
     - ``-``
     - ``-``
     - 106, 260, 371
     - ``-``
     - ``-``
     - ``-``
   * - Total to the last cycle
     - 230
     - 448
     - 1,019
     - 696
     - 494
     - 217

For comparison, the earlier runs with the default solver (see the first
table of Deep runs) completed ``swmr`` cycle 18 after 700 seconds, against 112
and 151 seconds here, and ``snoop`` cycle 32 after 1,430 seconds, against 387
seconds here. The combined isolation model with all seven assertions spent
eight minutes in ``scorr``, completed cycle 21 after a further 230 seconds and
had not completed cycle 22 after five more minutes, while its two halves
completed cycle 22 after 118 and 225 seconds. That is why isolation runs as two
tasks.

From cycle 20 on, each further cycle costs 1.4 (``snoop``) to 1.9
(``isolation_read``) times the one before, and the write-back-buffer check
jumps by more than seven times at cycle 23, the cycle in which a clean copy
can first fill a buffer entry. Extrapolated at these rates, ``snoop_deep``
needs about two hours on one loaded core, ``isolation_data_deep`` and
``isolation_read_deep`` need several hours, and ``swmr_deep`` several days.
None of the deep tasks can therefore end within an hour on one core with these
engines. The deep tasks keep a time limit of four hours, and a task that
reaches it fails and reports the depth that it completed.

Three more engines were measured on the ``swmr`` model. The ABC9 form
``&get -n; &scorr; &dc2; &put`` gives the same 3,009 latches within seconds,
against minutes for ``scorr``, and ``bmc3 -c`` then spent 26, 38, 37, 50, 73,
106 and 185 seconds on cycles 16 to 22, about the same as after ``scorr``.
With Glucose (``bmc3 -g``) instead of CaDiCaL, cycles 16 to 19 took 18, 38,
107 and 138 seconds. SymbiYosys with ``smtbmc bitwuzla`` took 50, 44, 69, 87 and
114 seconds on cycles 16 to 20 and completed cycle 20 after 570 seconds,
against 269 seconds for ``scorr; dc2; bmc3 -c``.

PDR (``abc scorr; dc2; pdr``) was also run for 600 seconds on the ``swmr`` and
``snoop`` models. Both ended undecided, ``swmr`` in frame 6 and ``snoop`` in
frame 9.

Unbounded proofs
~~~~~~~~~~~~~~~~

PDR (``abc scorr; dc2; pdr``) was run on each property group on its own. On
``commit`` it reached frame 9 after 799 seconds with no proof, and on
``abort`` it reached frame 8 after 372 seconds while two of its five outputs
timed out in every frame. On ``swmr`` and ``snoop`` it ended undecided after
600 seconds (see Engine measurements). K-induction would need strengthening
invariants over the MSHR way allocation, the victim pipeline, the store pipe
stages and the data paths. A W bit can be cleared by a fill or a victim
allocation as well as by the commit and abort points, and a snoop
invalidation leaves the W bit of an invalid line set until the abort point,
so even the commit property needs an invariant that ties every allocated way
and every pending fill to a line without a W bit, including stores still in
flight to that way. These invariants are not written, so no property other
than ``flash`` is proved for every depth.

Open gaps
~~~~~~~~~

No DAT-out beat is checked against the marker, because the CI depth of
``isolation_data`` ends at cycle 22, before the first DAT-out beat of a clean
copy (25), a snoop (30) and an eviction (31), and its deep run would take
several hours. The write-back-buffer marker check and the snoop and eviction
line reads are checked up to cycle 22.

The ``snoop`` task of the CI set checks the response bound of every snoop
accepted up to cycle 19 and the data bound up to cycle 17. The first snoop
answered with data is accepted in cycle 24, so no snoop answered with data is
checked against its bound.

The ``swmr`` task of the CI set reaches the refill in E (12) but not the
SnpResp of a SnpInvalidate of a unique line (due by cycle 33) or an eviction
(31).

None of the four deep tasks can end within an hour on one core with the
engines measured here.
