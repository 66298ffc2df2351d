Protocol models
===============

The retry, wake, replay and memop-lock rules of the data ports are checked by
two Murphi models in ``model/``, written from the interface and
microarchitecture documents before the memop and replay logic of the RTL.
``make model`` runs ``model/run.sh``, which builds every run with rumur into
``build/model/`` (``rumur --deadlock-detection stuck --threads 1``, then
``cc -O2 -mcx16 ... -lpthread``), prints one line per run and exits non-zero
when any run does not give its expected result or when rumur is missing. Two
runs are built and searched at a time (``MODEL_JOBS``), each with one search
thread (``MODEL_THREADS``), so the state counts below are repeatable. The
models are not part of CI.

Each run sets model constants by replacing their lines in a copy of the model.
The design runs must find no error. The other runs switch one rule off or
break it on purpose, and must fail with the named property. The exceptions
are ``protocol_no_request_hold`` and ``protocol_no_entry_hold``, which must
find no error for the reason given under Interrupt entry,
``protocol_interleaved_closed_keeps_banks``, which must find no error for the
reason given under Interleaved mode, and ``protocol_three_interleaved`` and
``protocol_three_interleaved_closed``, which run the design at three threads
and must fail with the named property, because the starvation bound does not
hold there (Three threads). A cover that is never met counts as an error in
rumur, so a run that must find no error also fails when a cover is missed.
Logs with the full counterexample traces are left in
``build/model/<run>.log``, and ``model/cycles.py <log>`` prints a replay-model
trace as one line per cycle (thread state, the packet in each stage with its
port answers, the bank lock and the registered decision).

Protocol model
--------------

``model/protocol.m`` works at the level of messages. It contains two threads
(``NUM_THREADS``), the two data ports and two TCM banks. Bank 0 holds word W
in row 0 and word V in row 1, and bank 1 holds word U. Each thread runs its
program twice (``ITERATIONS``):

.. list-table::
   :header-rows: 1

   * - Packet
     - Port 0
     - Port 1
   * - 0
     - memop add 1 to W or U, chosen at the first attempt (lock-read, then
       write-unlock)
     - none
   * - 1
     - load W
     - load W or V, chosen at the first attempt
   * - 2
     - load V
     - store V

With ``MEMOP_BANKS`` set to 1 every memop goes to W.

The memory decides the requests of one cycle together, in the order of the
interface: locked bank, read/write conflict and same-row merge, injected
RETRY, and the write held back when the other request is not OK. Each bank
has its own lock, and requests to different banks never conflict. A memop is
a lock-read followed by a write-unlock from the same thread, which is never
retried. A thread retried on a locked bank is woken at the unlock of that
bank, and every other retry is woken at some later step. Wakes can arrive
before the thread has seen its RETRY response, and spurious wakes can be
switched on.

The core side keeps the replay entry (done bit and data per port), the
per-packet wake record from the step the requests leave, and the rules on
new memop first passes of the two modes. A retried packet passes through two
steps, the W decision and the registered park of the next cycle, and the
other thread can act between them. A wake that arrives between the requests
and the registered park is recorded for the packet. A thread counts as woken
from the step its wake is recorded, whether the packet is still waiting for
its answers, has been decided in W or is parked, until it re-issues the
packet or the packet commits.

In dynamic mode a new memop first pass is held while another thread counts
as woken, and a woken thread may always re-issue its own parked first pass.
Every packet sends its requests in the step in which it issues.

Interleaved mode
~~~~~~~~~~~~~~~~

In interleaved mode (``INTERLEAVED``) no first pass is held for another
thread. A first pass issues in a step of its own, in which it takes the banks
of every other woken thread, and sends its lock-read in a later step, which
stands for E1 and E2. A packet of another thread that issues in between first
lets the lock-read go, because a packet issued later reaches E2 later. A
write pass is not ordered in this way, because a write micro-op that issues up
to two cycles before the first pass sends its write-unlock after the first
pass has taken the banks and before its lock-read.

A thread's banks are those on which its last requests met another thread's
lock. The model records them when the requests are served, so a wake recorded
while the packet still waits for its answers counts at once. The RTL also
counts a request that meets a lock-read which was itself retried, and the
model leaves that case out.

A lock-read to a bank that was taken is not sent. The core answers it RETRY
and records the wake for the packet, the thread's own banks are cleared, and
the thread parks and replays. The replay takes the banks again like any first
pass. The reserved thread's first passes are never closed, but its banks are
taken by the first passes of the other threads. ``HOLD_RULE`` switches the
closing off in interleaved mode and the hold off in dynamic mode.

At two threads the clearing of the banks changes nothing.
``protocol_interleaved_closed_keeps_banks`` reaches the same states as
``protocol_interleaved`` and finds no error. A thread is closed only on banks
of the other thread, which met a lock of the closed thread, and the closed
thread's own last requests were then its lock-read and write-unlock, which met
no lock.

Checks
~~~~~~

The model checks:

* lock ownership: the owner of a bank is always between its two passes on
  that bank, and a thread between its passes holds the lock,
* data: W and U together equal the number of committed memops plus the
  write-unlocks in flight, every load returns the value the memory had when
  it was served, and every committed load was served exactly once,
* stores: a store is performed at most once, never by a packet that parks,
  and exactly once by a packet that commits,
* messages: a response outside a wait, a response for a port that sent
  nothing, a retried write-unlock and a write-unlock from a thread that holds
  no lock are errors,
* no deadlock, and from every state every thread can finish (liveness),
* no lost wake: a PARKED thread always has a wake in flight or waits on a bank
  locked by another thread (with spurious wakes off),
* memop starvation: a thread is blocked during at most ``STREAK_BOUND`` lock
  holds in a row, counting only holds by a non-reserved owner whose lock-read
  was the first attempt of its packet to reach the memory,
* closed thread: a thread whose lock-read is closed while it is blocked is
  not blocked by another counted hold before one of its attempts finds the
  bank free,
* interrupt entry: from every state the pending interrupt of the reserved
  thread can still be taken (liveness), and four covers must be met, a memop
  first pass of the next thread stopped by the entry hold alone, a memop first
  pass of the reserved thread stopped by the request hold, an entry that
  abandons a parked or woken packet, and a packet that takes the entry in its
  own W,
* interleaved mode: two covers must be met, a lock-read closed for a woken
  thread, and a first pass to another bank that is sent while a bank of a
  woken thread is taken for it.

The starvation count follows the bound of the microarchitecture, which is
stated for new first passes. A lock taken by a replay after an attempt that
reached the memory is not counted, because every thread woken by one unlock
may replay and only one of them gets the lock. A replay of a closed lock-read
is counted, because the closed attempt never reached the memory. At two
threads the design runs ``protocol``, ``protocol_interleaved`` and
``protocol_interleaved_reserved`` also find no error when every hold by a
non-reserved owner is counted.

With the hold or the closing on, the bound is 1 at two threads. A thread that
meets the lock is never blocked by a second hold before one of its attempts
finds the bank free.

Interrupt entry
~~~~~~~~~~~~~~~

In runs with a reserved thread, that thread gets one interrupt request per run
(``ENTRY_IRQS``) at any step before it finishes, with IE set. The request is
announced one step before it arrives, as ``irq_next_o`` shows it one cycle
early, and in that step the reserved thread's memop first pass is held (the
request hold, ``REQUEST_HOLD``). From the arrival of the request until the
entry is taken the thread issues nothing. The entry micro-op is sent when
the thread has no memop first pass in flight and is not waiting for its write
pass. Sending it abandons a parked packet, or a woken packet that has not been
re-issued, which clears the replay entry and the woken state. A packet of the
thread that is answered RETRY after the request has arrived takes the entry in
its own W instead of parking. The handler makes no access, and the thread then
fetches the interrupted packet again.

In dynamic mode, from the arrival of the request until the micro-op is sent,
the memop first passes of the thread after the reserved one in turn order are
held as well (the entry hold, ``ENTRY_HOLD``). Interleaved mode has no entry
hold, because its micro-op takes only turns of its own thread. Both holds
also apply to the woken re-issue of a parked first pass, which the memop hold
of dynamic mode exempts.

The holds are placed in the protocol model because they are holds on memop
first passes, next to the memop hold, and only the protocol model has several
threads, a reserved thread and the memop hold. The replay model has one core
thread and no turns. The protocol model checks that the holds always end,
that they cannot deadlock with the memop hold, and that the memory rules and
the starvation bound still hold when an entry abandons a packet.

The request hold keeps the reserved thread's write pass off the own turn that
the micro-op needs, and the 12-cycle bound rests on it. The entry hold leaves
the turn after the reserved thread's turn to the reserved micro-op in dynamic
mode, which can shorten the entry, and the bound does not rest on it
(microarchitecture document, Interrupts and debug access). Neither model has
turns or a cycle count, and the request hold of the model can last any number
of steps where the RTL holds for one cycle. With either hold off,
``protocol_no_request_hold`` and ``protocol_no_entry_hold`` reach the same
states as ``protocol_reserved`` and find no error, because every order of
steps that a hold forbids is also reached by raising the request at another
step. A property stating that no held first pass issues would only restate
the rules, so none was added. The 12-cycle bound is asserted by
``IrqLatency`` of ``eel_sched`` (microarchitecture document, Interrupts and
debug access).

Neither model has branches, E1 redirects or the owed redirect of
``eel_flow``, so neither represents an entry micro-op doomed by an owed
redirect of its own thread. In the protocol model a micro-op that has been
sent always takes the entry, as under the rule in which the micro-op's W
redirect outranks and clears the owed one. The replay model's interrupt
abandons a parked packet directly and sends no micro-op.

Three threads
~~~~~~~~~~~~~

The runs ``protocol_three_*`` set ``NUM_THREADS`` to 3 in interleaved mode,
with every memop on W. Each thread runs its program once in
``protocol_three_interleaved`` and ``protocol_three_interleaved_live``, and
twice in ``protocol_three_interleaved_closed``, which raises ``STREAK_BOUND``
to 4 so that only the closed-thread check can fail. In
``protocol_three_interleaved_live`` the bound is 2, which a thread with two
other memops against it cannot exceed, so the run checks deadlock, liveness
and the other properties only.

At three threads the starvation bound does not hold. A woken thread can meet
the lock of a new first pass that issued before its wake, and a thread whose
lock-read was closed can meet the lock of a new first pass that issued after
its banks were cleared. The two cases are given under Counterexamples. The
first one does not depend on the closing and also exists in dynamic mode,
where the hold in S cannot see a wake that arrives after the first pass has
issued. The model does not show it in dynamic mode, because a first pass
there sends its lock-read in the step in which it issues.

Replay model
------------

``model/replay.m`` works cycle by cycle. It contains one core thread in stages
S, R, E1, E2, E3 and W, and a second thread that only takes and frees the
bank lock, in cycles in which the core thread has no packet in E2. The core
thread may issue in any cycle (distance 1, as in dynamic mode). A packet with
a store or a memop waits while the thread has a packet in R or E1, requests
leave in E2 and responses arrive in W. The program is:

.. list-table::
   :header-rows: 1

   * - Packet
     - Port 0
     - Port 1
   * - 0
     - load row 1
     - load row 0 (conflicts with port 0)
   * - 1
     - load row 0
     - none
   * - 2
     - none
     - store row 1
   * - 3
     - load row 1
     - store row 1 (conflicts with port 0)
   * - 4
     - memop add 1 to row 0
     - none
   * - 5 (handler)
     - load row 0
     - none

The memop first pass sends a lock-read in E2. While it is in R, E1 and E2 the
thread issues nothing, and in the cycle it is in E3 the write micro-op is
inserted in its place. The micro-op takes the data of the lock-read from the
first pass's W and sends the write-unlock in its own E2, four cycles after the
lock-read. Every request can be answered OK, RETRY or, once per run, ERROR,
except the write-unlock, which is always OK. The lock-read of a first pass in
E2 can also be closed, as in interleaved mode for a woken thread. It is then
not sent, it is answered RETRY in W, and the wake is recorded for the packet
in E2. One interrupt can abandon a parked packet instead of the ERROR. An
exception goes to the handler and continues after the faulting packet. An
interrupt goes to the handler and continues at the abandoned packet.
The W decision is ERROR first, then park if any port was retried, then
commit. It is registered, and the two copies act as follows:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - W (decision)
     - Commit of the packet and its load data checks, exception bookkeeping
       (handler return address), and the replay entry: done bits and kept
       data written from the same-cycle response on park, cleared on commit
       and on exception. A packet may still be selected in S.
   * - W + 1 (registered decision)
     - Every packet of the thread in R, E1, E2, E3 and W is removed, including
       the one selected in S in the decision cycle. The E2 request of the
       removed packet (load, store, lock-read or write-unlock) is not sent.
       The thread issues nothing, fetch is redirected, the next packet issued
       is marked as the replay, and the thread becomes PARKED unless a wake
       was recorded for the packet up to W or arrives in this cycle.

A memop write micro-op is not inserted when its first pass has been removed,
and a micro-op already in R or E1 is removed with the other packets. The
request of a younger packet that left in E2 in the decision cycle is still
sent and its response is dropped. Wake bits are recorded in the cycle they
arrive, for every packet in E2, E3 and W.

The model checks program order of commits and exceptions, load and lock-read
data against memory in program order, the store count per packet, no lost
wake, an empty pipeline while PARKED, progress (liveness), and the review
cases below.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - (a) one ERROR and one RETRY
     - The packet never parks when a port is answered ERROR.
   * - (b) entry used by another packet
     - Data taken from the entry belongs to the packet that filled it, and the
       entry is still set when it is used.
   * - (c) early wake while a younger request leaves
     - No lost wake, and the thread can finish.
   * - (d) store of a removed or parked packet
     - No store is performed by a packet that parks, faults or is removed.
   * - (e) both ports on one bank
     - The thread can finish with packets 0 and 3.
   * - (f) memop first pass three cycles behind a retried packet
     - The bank is locked by the core only while a first pass is in E3 or W
       or its write micro-op is in R, E1 or E2, so every lock is followed by
       a write-unlock.
   * - (g) one port OK, the other RETRY, another packet right behind
     - The replay entry keeps the response of the packet that parked, never
       that of the packet behind it.
   * - (h) lock-read closed in E1
     - No lost wake, and the write micro-op behind the closed first pass is
       removed before its E2, so no write-unlock is sent without the lock.

Results
-------

States are those of the search with one thread. Time is the wall-clock time
of the whole run (rumur 2025.02.02, the C compiler and the search), with two
runs in parallel on the eight-core build machine while other jobs ran on it
(load average about 4 to 5). The search alone takes at most 446 seconds
(``protocol_three_interleaved_live``), which also needs the most memory,
389 MB. The second bank and the reference values of the starvation count
raise the state counts of the two-thread runs four to five times over those of
the model with one bank, and the runs of interleaved mode reach more states
than those of dynamic mode because a first pass there takes two steps. The
state counts of ``protocol_no_request_hold`` and
``protocol_no_entry_hold`` equal that of ``protocol_reserved``, and that of
``protocol_interleaved_closed_keeps_banks`` equals that of
``protocol_interleaved``.

.. list-table::
   :header-rows: 1

   * - Run
     - Setting
     - Expected
     - States
     - Time (s)
   * - protocol
     - design
     - no error
     - 277,659
     - 18
   * - protocol_reserved
     - thread 1 reserved, one interrupt
     - no error
     - 1,208,504
     - 60
   * - protocol_reserved_spurious
     - thread 1 reserved, spurious wakes on
     - no error
     - 4,079,547
     - 191
   * - protocol_spurious
     - spurious wakes on
     - no error
     - 997,941
     - 54
   * - protocol_no_hold
     - no hold rule
     - starvation bound
     - 22,628
     - 4
   * - protocol_bound_0
     - bound 0
     - starvation bound
     - 9
     - 4
   * - protocol_hold_late
     - hold ignores a wake recorded before the W decision
     - starvation bound
     - 22,632
     - 5
   * - protocol_hold_registered
     - hold waits for the registered park
     - starvation bound
     - 22,631
     - 5
   * - protocol_unlock_wake_late
     - unlock wake delayed
     - starvation bound
     - 29,058
     - 5
   * - protocol_hold_on_replay
     - hold also applies to a woken memop replay
     - deadlock
     - 2,450
     - 4
   * - protocol_no_conflict_wake
     - no wake after a conflict retry
     - lost wake
     - 797
     - 3
   * - protocol_no_request_hold
     - thread 1 reserved, no request hold
     - no error
     - 1,208,504
     - 59
   * - protocol_no_entry_hold
     - thread 1 reserved, no entry hold
     - no error
     - 1,208,504
     - 62
   * - protocol_streak_kept_on_abandon
     - thread 1 reserved, streak kept across an abandon
     - starvation bound
     - 86,917
     - 7
   * - protocol_interleaved
     - interleaved mode
     - no error
     - 387,327
     - 22
   * - protocol_interleaved_reserved
     - interleaved mode, thread 1 reserved, one interrupt
     - no error
     - 1,601,657
     - 82
   * - protocol_interleaved_reserved_spurious
     - interleaved mode, thread 1 reserved, spurious wakes on
     - no error
     - 5,396,523
     - 265
   * - protocol_interleaved_spurious
     - interleaved mode, spurious wakes on
     - no error
     - 1,395,561
     - 76
   * - protocol_interleaved_lock_late
     - interleaved mode, banks of a woken thread known only at its W decision
     - starvation bound
     - 31,441
     - 6
   * - protocol_interleaved_no_close
     - interleaved mode, no closing
     - starvation bound
     - 23,973
     - 5
   * - protocol_interleaved_banks_at_e1
     - interleaved mode, banks taken when the lock-read is sent instead of at issue
     - starvation bound
     - 31,335
     - 5
   * - protocol_interleaved_closed_replay_exempt
     - interleaved mode, replay of a closed lock-read never closed
     - starvation bound
     - 51,990
     - 6
   * - protocol_interleaved_unlock_wake_late
     - interleaved mode, unlock wake delayed
     - starvation bound
     - 41,642
     - 6
   * - protocol_interleaved_closed_keeps_banks
     - interleaved mode, closed lock-read keeps the thread's banks
     - no error
     - 387,327
     - 21
   * - protocol_three_interleaved
     - interleaved mode, three threads, one pass
     - starvation bound
     - 4,728
     - 4
   * - protocol_three_interleaved_closed
     - interleaved mode, three threads, bound 4
     - closed thread blocked again
     - 3,377,910
     - 103
   * - protocol_three_interleaved_live
     - interleaved mode, three threads, one pass, bound 2
     - no error
     - 5,741,943
     - 451
   * - replay
     - design
     - no error
     - 9,009
     - 4
   * - replay_no_lock
     - no lock thread
     - no error
     - 3,543
     - 5
   * - replay_spurious
     - spurious wakes on
     - no error
     - 10,055
     - 3
   * - replay_wake_any_request
     - wake record reset by any request
     - lost wake
     - 470
     - 4
   * - replay_entry_kept
     - entry not cleared on exception
     - entry feeds another packet
     - 7,188
     - 3
   * - replay_retry_beats_error
     - RETRY beats ERROR
     - ERROR packet parks
     - 228
     - 2
   * - replay_retry_beats_error_hang
     - RETRY beats ERROR, priority check off
     - lost wake
     - 5,093
     - 3
   * - replay_entry_any_packet
     - done bits used by any packet
     - entry cleared before use
     - 2,599
     - 3
   * - replay_no_store_rule
     - no store rule
     - store by a removed packet
     - 1,711
     - 2
   * - replay_gate_writes_only
     - only stores and write-unlocks gated in E2
     - lock held only ahead of a write-unlock
     - 5,157
     - 3
   * - replay_gate_reads_only
     - only loads and lock-reads gated in E2
     - store by a removed packet
     - 2,965
     - 3
   * - replay_entry_late
     - entry written from the port in the cycle after W
     - replay returns another packet's data
     - 2,555
     - 3
   * - replay_wake_after_w_ignored
     - registered park ignores a wake of its own cycle
     - lost wake
     - 447
     - 4
   * - replay_mwr_kept
     - write micro-op kept when its first pass is removed
     - packet in flight while parked
     - 5,485
     - 3
   * - replay_kill_spares_r
     - registered decision does not remove the packet in R
     - packet in flight while parked
     - 449
     - 3
   * - replay_closed_no_wake
     - closed lock-read records no wake
     - lost wake
     - 7,799
     - 3

The whole script took 981 seconds.

Decisions
---------

The models needed the following rules, which the interface and the
microarchitecture did not state. The RTL and the memory models of the
testbench must follow them.

#. Every RETRY is followed by a wake. A RETRY on a locked bank is woken at the
   unlock. A RETRY from a conflict of the cycle (read and write of one bank,
   two reads in different rows) and a write held back by a RETRY on the other
   port are woken at any time from the cycle after the request. A write held
   back only by an ERROR on the other port needs no wake, because the packet
   takes the exception.
#. A wake may arrive in any cycle after the request, including the cycles
   before the RETRY response. A wake counts for the packet in every cycle from
   its E2 to its W, and also in the cycle after W, in which the registered
   decision parks the thread. A wake in that cycle keeps the thread running.
#. A thread counts as woken for the hold of dynamic mode and for the banks of
   interleaved mode from the cycle after its wake is recorded, while its
   packet is still between E2 and W and in the cycle of the registered
   decision, and until the thread re-issues the packet or the packet commits.
   The protocol model has no cycles and counts the thread from the step in
   which the wake is recorded. In interleaved mode a woken thread's banks must
   be known from its requests and not from the W decision, or a wake recorded
   before the decision is missed (``protocol_interleaved_lock_late``).
#. In dynamic mode a woken thread may re-issue its own parked memop first pass
   while another thread is also woken. Without this exemption two woken
   threads with memops hold each other forever (``protocol_hold_on_replay``).
   In interleaved mode the replay of a closed lock-read takes the banks again
   like any first pass. If it were exempt, the closed thread would lock the
   bank ahead of the woken thread that closed it
   (``protocol_interleaved_closed_replay_exempt``).
#. In interleaved mode the banks are taken when the first pass issues, not
   when its lock-read is checked in E1. A woken thread that re-issues between
   the two is no longer counted in E1, although its replay reaches E2 behind
   the lock-read (``protocol_interleaved_banks_at_e1``).
#. A closed lock-read is answered RETRY by the core, and the wake is recorded
   for the packet in E2, so the thread parks and replays without a wake from
   the memory (``replay_closed_no_wake``).
#. The unlock wake must reach the woken state before the owner can issue its
   next memop first pass. The memory sends it in the cycle after the
   write-unlock request, and a thread issues no memop first pass in its first
   own turn after its own write pass, so a registered wake is seen in time.
   The rule is needed in both modes (``protocol_unlock_wake_late``,
   ``protocol_interleaved_unlock_wake_late``). The protocol model has no
   cycles and represents it by delivering the unlock wake together with the
   unlock.
#. Only the replay of a parked packet uses the done bits. The packet is marked
   as the replay when it is the first packet of its thread issued after the
   registered park, the entry is looked up in E2, and that choice travels with
   the packet to W.
#. The starvation bound counts lock holds, not RETRY answers. Early, stale or
   spurious wakes can make a thread retry several times during one hold,
   which only costs replays. Holds by the reserved thread are not counted,
   because the reserved thread is exempt from the hold and the closing and
   can starve other threads on one word. Holds by a replay after an attempt
   that reached the memory are not counted either (Checks).
#. Every E2 request, reads as well as writes, is gated by the registered
   decision of its thread. Gating only the writes leaves a lock-read of a
   removed first pass in flight, and gating only the reads lets a store of a
   removed packet through.
#. An interrupt entry that abandons a parked or woken packet ends the woken
   state of its thread, so the memop hold no longer counts the thread, and the
   owner may lock the bank again while the handler runs. The starvation bound
   therefore counts from the packet fetched again after the handler. Counted
   across the abandon, the bound fails (``protocol_streak_kept_on_abandon``).

Counterexamples
---------------

Each failing run gives a trace that a directed test must reproduce on the RTL.
Cycles of the replay model count from reset, with packet 0 selected in S in
cycle 0, and a registered decision is named by the cycle in which it acts
(the cycle after W).

Hold rule off. Thread 1 meets the lock of thread 0. Thread 0 unlocks, wakes
thread 1 and locks W again with its next memop before thread 1 replays, so
thread 1 meets a second hold.

Hold ignores an early wake. Thread 1 meets the lock of thread 0. Thread 0
unlocks while the RETRY response of thread 1 is still on its way, so the wake
is recorded before the W decision. Thread 0 runs packets 1 and 2 and starts a
new memop while thread 1 still waits for its answer, and thread 1 meets the
second hold at its replay.

Hold waits for the registered park. As above, but thread 0 starts its new
memop after the W decision of thread 1 and before its registered park. This is
the two-thread memop loop in which the owner locks again every eight cycles.

Late unlock wake. The wake of thread 1 is still on its way when thread 0, the
owner, issues its next memop, so the hold does not see thread 1 and it meets
the second hold.

Hold on the replay. Both memop first passes are answered with an injected
RETRY, and both threads park and are woken. Each sees the other as woken and
neither re-issues.

No conflict wake. The two loads of packet 1 meet in different rows, port 1
is retried, and the thread parks with no wake on its way.

Banks known at the decision. In interleaved mode the banks of thread 1 count
only from its W decision instead of its requests. Thread 1 meets the lock of
thread 0, and the unlock wake is recorded while its RETRY response is still on
its way. Its bank is not taken yet, so thread 0 runs packets 1 and 2 and locks
W with its next memop before the W decision of thread 1, which meets this
second hold at its replay.

Closing off. As with the hold rule off, in interleaved mode. Thread 0 locks W
again with its next memop before thread 1 replays.

Banks taken in E1. Thread 1 meets the lock of thread 0 and is woken at the
unlock. Thread 0 issues its next first pass, and thread 1 re-issues its
parked memop before that lock-read is checked. Thread 1 no longer counts as
woken there, so the lock-read is sent and locks W, and the replay of thread 1,
which reaches E2 behind it, meets the second hold.

Closed replay exempt. Thread 1 meets the lock of thread 0 and is woken at the
unlock. The next first pass of thread 0 is closed, and its replay, exempt from
the closing, issues before thread 1 re-issues and locks W, so thread 1 meets
the second hold.

Late unlock wake in interleaved mode. As the late unlock wake above. The wake
of thread 1 is still on its way when thread 0 issues its next first pass,
which takes no bank and locks W.

Streak kept across an abandon. Thread 1 is reserved. Its memop first pass
meets the lock of thread 0, and the unlock wake is recorded before its RETRY
response. Thread 0 runs packets 1 and 2. The interrupt request comes, and the
first pass of thread 1 takes the entry in its own W instead of parking, so
thread 1 no longer counts as woken. Thread 0 locks W with its next memop, and
thread 1 meets this second hold when it fetches the memop again.

Three threads, wake after the issue (``protocol_three_interleaved``). In
cycles of interleaved mode, thread 0 issues a first pass at 0, locks the bank
at 3, sends the write-unlock at 7, and the memory wakes the retried threads at
8. The first pass of thread 1 (at 1) meets the lock at 4. Thread 2 issues a
new first pass at 6, when thread 1 is not yet woken, so no bank is taken, and
its lock-read at 9 locks the bank. Thread 1 replays at 9 and meets that lock
at 12. In dynamic mode the hold in S at 6 does not see thread 1 either.

Three threads, closed thread blocked again
(``protocol_three_interleaved_closed``). In cycles of interleaved mode,
thread 0 issues a first pass at 0, locks the bank at 3 and unlocks it at 7.
The first passes of thread 1 (at 1) and thread 2 (at 2) meet the lock at 4
and 5, and both threads are woken at 8. Thread 1 replays at 9, while thread 2
counts as woken, so the lock-read of thread 1 is closed, its banks are cleared
and its wake is recorded at 12. Thread 2 replays at 10, when thread 1 no longer counts
because it has re-issued, locks the bank at 13 and unlocks it at 17. Thread 0
issues its next first pass at 16, after other packets at 8 and 12. Thread 1
is woken but has no bank, and thread 2 is not woken, so no bank is taken, and
the lock-read at 19 locks the bank again. Thread 1 replays at 17 and meets
that lock at 20. In the model trace the replay of thread 2 is retried instead
of locking, and the second hold on thread 1 is the same. Without the clearing
the run still fails, through a wake after the issue as in the case above.

Wake record reset by any request. Packet 0 (S at 0) is retried on port 1 in
E2 at 3, and its wake arrives at 4 while it is in E3. Packet 1 (S at 2) sends
its request at 5, while packet 0 is in W. The request clears the record, and
the thread parks for good at 6.

Entry kept on exception. Packet 0 parks at 6 with port 0 done. Its replay
(S at 7) is answered ERROR on port 1 and takes the exception at 13. The
handler load (S at 14) is retried and parks at 20, and its replay returns the
kept data of packet 0 at its W in cycle 26.

RETRY beats ERROR. Packet 0 is answered RETRY on port 0 and ERROR on port 1
in cycle 3, and parks at W in cycle 5 instead of faulting. With the priority
check off, packet 3 (S at 14) gets ERROR on its load and its store is held
back with RETRY in cycle 17. The packet parks at 20, and because the
held-back store owes no wake the thread never leaves PARKED.

Done bits used by any packet. Packet 0 parks at 6 with port 0 done, its replay
is selected at 7 and packet 1 follows at 8. Packet 1 sees the done bit in E2
at 11 and sends no load, then the replay commits at 12 and clears the entry
before packet 1 reaches W at 13.

No store rule. Packet 0 (S at 0) parks on its conflict while packet 2 (a lone
store selected at 2) is in E2 at 5. Its store is performed and the packet is
removed at 6.

Only writes gated. Packet 3 (a load and a store) is selected
at 14 and the memop first pass at 17. Packet 3 is retried in W at 19, and in
cycle 20 its registered park removes the first pass while its lock-read
leaves in E2. The bank stays locked by a packet that no longer exists, and no
write-unlock follows.

Only reads gated. Packet 1 (S at 8) is retried with an injected RETRY and
decided in W at 13. Packet 2, a store selected three cycles behind it at 11,
is in E2 at 14 when the registered park removes it, and its store is
performed.

Entry written late. Packet 0 (S at 0) is answered OK on
port 0 and RETRY on port 1, and packet 1 (S at 1) loads row 0 on port 0 right
behind it. If the entry is written at 6 from the port, it keeps the response
of packet 1, and the replay of packet 0 returns that data at its W in
cycle 12.

Wake after W ignored. Packet 0 parks in W at 5, and its wake arrives at 6,
the cycle of the registered park. If the registered park does not look at
that wake, the thread is PARKED with no wake in flight.

Write micro-op kept. In the trace of the write-only gate (packet 3 retried at 19,
first pass removed at 20), the write micro-op is inserted at 21 although its
first pass is gone, and it sits in R of a parked thread.

Packet in R spared. Packet 0 parks in W at 5, and packet 1 is selected in S
in that same cycle. If the registered park at 6 leaves R alone, packet 1
stays in flight while the thread is PARKED.

Closed lock-read without a wake. The memop first pass (S at 24) is closed in
E2 at 27 and answered RETRY in W at 29. Its write micro-op, selected at 28, is
removed in E1 at 30 by the registered park, and without the wake of E2 the
thread is PARKED at 31 with no wake in flight.

.. list-table::
   :header-rows: 1

   * - Run
     - Directed test needed
   * - protocol_no_hold
     - Two threads run memops on one word, and the retried thread commits its
       memop after at most one hold of the other thread.
   * - protocol_hold_late
     - The owner unlocks in the cycle before a retried thread's W, and the
       owner's next memop first pass is held until the retried thread
       re-issues.
   * - protocol_hold_registered
     - Two threads loop on memops to one bank in interleaved mode, with the
       unlock wake arriving in the retried thread's W, and the owner's next
       first pass is held in the cycle of the registered park.
   * - protocol_unlock_wake_late
     - Back-to-back memops of one thread against a retried thread, and the
       second first pass waits for the woken thread.
   * - protocol_hold_on_replay
     - Two threads park on memop first passes (injected RETRY), both are
       woken in the same cycle, and both memops commit.
   * - protocol_no_conflict_wake
     - Two loads of one packet in different rows of one bank, and the thread
       is woken and commits.
   * - protocol_streak_kept_on_abandon
     - A memop first pass of the reserved thread, retried on the lock of
       another thread, takes an interrupt entry in its W, and after the
       handler returns the memop commits after at most one more hold.
   * - protocol_interleaved_lock_late
     - In interleaved mode the owner unlocks while a retried thread's
       packet is in E3, and the owner's next memop lock-read is closed until
       the retried thread re-issues.
   * - protocol_interleaved_no_close
     - Two threads run memops on one word in interleaved mode, and the
       retried thread commits its memop after at most one lock of the other
       thread.
   * - protocol_interleaved_banks_at_e1
     - In interleaved mode a woken thread re-issues its parked memop in one of
       the two cycles after the owner's next first pass issues, and that
       first pass is closed.
   * - protocol_interleaved_closed_replay_exempt
     - In interleaved mode the owner's closed first pass replays while the
       woken thread has not re-issued, and the replay is closed again.
   * - protocol_interleaved_unlock_wake_late
     - Back-to-back memops of one thread against a retried thread in
       interleaved mode, and the second lock-read is closed.
   * - protocol_three_interleaved
     - Three threads in the cycle order of the counterexample, in both modes.
       Under the current rules thread 1 meets the second hold.
   * - protocol_three_interleaved_closed
     - Three threads in the cycle order of the counterexample, in interleaved
       mode. Under the current rules thread 1 meets the second hold.
   * - replay_wake_any_request
     - A retried load packet followed at distance 2 by a load packet, with
       the wake given while the retried packet is in E3.
   * - replay_entry_kept
     - A packet parks with one load done, faults on replay, and the handler's
       parked load returns fresh data.
   * - replay_retry_beats_error
     - ERROR on one port and RETRY on the other in one packet raises the data
       ERROR exception with no replay.
   * - replay_entry_any_packet
     - A replay with a done load followed at distance 1 by a load of the same
       port, and the younger load returns memory data.
   * - replay_no_store_rule
     - A retried load followed by a store packet in dynamic mode, and the
       store is not visible before the load packet commits.
   * - replay_gate_writes_only
     - A memop first pass three cycles behind a retried packet in dynamic
       mode, and the bank is free after the registered park.
   * - replay_gate_reads_only
     - A store packet three cycles behind a retried load packet, and the
       store is not performed before the replay commits.
   * - replay_entry_late
     - One port OK and the other retried, with a load on the OK port right
       behind, and the replay returns the parked packet's own data.
   * - replay_wake_after_w_ignored
     - A wake in the cycle after the retried packet's W, and the thread
       replays without another wake.
   * - replay_mwr_kept
     - As replay_gate_writes_only, and no write micro-op is issued for the
       removed first pass.
   * - replay_kill_spares_r
     - A retried packet with the next packet selected in S in its W cycle,
       and that packet commits only after the replay.
   * - replay_closed_no_wake
     - A memop lock-read closed for a woken thread in interleaved mode, and
       the thread replays the memop with no wake from the memory.

Limits
------

The protocol model does not contain ERROR answers, the L2, halt, single step,
debug access, mode switches or interrupts of threads other than the reserved
one. Of the two modes it separates only the memop hold and the closing, and
the entry hold, and it has no turns. Its interrupt handler makes no access, IE
is always set, and the request can be neither cancelled nor raised a second
time in a run. It keeps at most one packet of each thread in flight, which is
exact for its program because every pair of neighbouring packets contains a
store or a memop. It has no cycle timing, so a lock can be held for any number
of steps and the owner can run other packets between the RETRY and the W
decision of another thread, or between that decision and the registered park.
In dynamic mode a first pass sends its lock-read in the step in which it
issues, so a wake that arrives between S and E2 of a first pass is not
represented in that mode. A request that meets a lock-read which was itself
retried is not counted as meeting a lock. It checks memops only with the add
operation and runs the program at most twice per thread.

The three-thread runs have one memop bank, and no three-thread run has a
reserved thread or dynamic mode. A trial run at three threads in interleaved
mode with thread 2 reserved, one pass and bound 2 found no error in 22,667,375
states and took 1711 seconds, so it is not in the list.

The replay model contains one core thread, no register hazards or bypass, no
branches and no L2 fills (an injected RETRY with a later wake stands for
them). Its memop first pass may issue in any cycle, which includes its own
turn, and its lock-read may be closed at any first pass. One ERROR or one
interrupt is allowed per run, and halt and single step are not modelled.
Requests of the lock thread are not modelled, only its lock, and the memop is
the last program packet, so no packet follows a write micro-op except after an
exception or an interrupt.
