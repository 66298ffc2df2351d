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
thread (``MODEL_THREADS``), so the state counts below are repeatable. Run
names given to ``model/run.sh`` make only those runs. The models are not part
of CI.

Each run sets model constants by replacing their lines in a copy of the model.
The design runs must find no error. The other runs switch one rule off or
break it on purpose, and must fail with the named property. The exceptions
are ``protocol_no_hold`` and ``protocol_no_after_write_hold``, which must find
no error for the reason given under Queue of waiting threads, and
``protocol_no_request_hold`` and ``protocol_no_entry_hold``, which must find
no error for the reason given under Interrupt entry. A cover that is never met
counts as an error in rumur, so a run that must find no error also fails when
a cover is missed. Liveness is checked after the search, from every state
reached. Logs with the full counterexample traces are left in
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

With ``MEMOP_BANKS`` set to 1 every memop goes to W. A store writes the number
of stores performed before it plus one, so no two stores write the same value.

The threads are a scalarset, and rumur keeps one state of every group of
states that differ only in the numbering of the threads (heuristic symmetry
reduction). In runs with a reserved thread (``RESERVATION``) that thread and
the thread after it in turn order are marked at reset. Traces name the threads
``tid_t_0`` to ``tid_t_3``, which are threads 0 to 3 below.

The memory decides the requests of one cycle together, in the order of the
interface: locked bank, read/write conflict and same-row merge, injected
RETRY, and the write held back when the other request is not OK. Each bank
has its own lock, and requests to different banks never conflict. A memop is
a lock-read followed by a write-unlock from the same thread, which is never
retried. A thread retried on a locked bank is woken at the unlock of that
bank, and the wake reaches it in a step of its own after the unlock
(``UNLOCK_WAKE_STEP``). Every other retry is woken at some later step. Wakes
can arrive before the thread has seen its RETRY response, and spurious wakes
can be switched on.

The core side keeps the replay entry (done bit and data per port), the
per-packet wake record from the step the requests leave, the queue of waiting
threads and the holds on new memop first passes. A retried packet passes
through two steps, the W decision and the registered park of the next cycle,
and the other threads can act between them. A wake that arrives between the
requests and the registered park is recorded for the packet. A thread counts
as woken from the step its wake is recorded, whether the packet is still
waiting for its answers, has been decided in W or is parked, until it
re-issues the packet or the packet commits.

A memop first pass of a thread other than the reserved one issues in a step of
its own and sends its lock-read in a later step, which stands for R, E1 and
E2. A packet of another thread that issues in between first lets the
lock-read go, because a packet issued later reaches E2 later. A write pass is
not ordered in this way, because a write micro-op that issues up to two
cycles before the first pass sends its write-unlock before the lock-read.
Every other packet sends its requests in the step in which it issues.

The owner of a lock issues no memop first pass while one of its unlock wakes
is on its way (``AFTER_WRITE_PASS_HOLD``), which stands for the own turn that
a thread skips after its write pass. In dynamic mode a new memop first pass is
also held while another thread counts as woken, and a woken thread may always
re-issue its own parked first pass (``HOLD_RULE``, ``HOLD_EXEMPTS_REPLAY``).
The model has no turns, so the two modes differ only in this hold and in the
entry hold.

Queue of waiting threads
~~~~~~~~~~~~~~~~~~~~~~~~

For each thread the model keeps whether it waits and the banks it waits on,
and for each pair of waiting threads which of the two began to wait first.
The closing below is made in both modes (``CLOSE_RULE``).

A thread that is not waiting joins the queue, behind every waiting thread,
when one of its requests meets another thread's lock or when its lock-read is
closed. It waits on the banks of the requests that met the lock, or on every
bank that was closed to the lock-read. A waiting thread keeps its place when
an attempt meets a lock again or is closed again. When one of its attempts
reaches the memory, its banks become those of the requests that met a lock,
or else the banks of all its requests. A closed attempt leaves them as they
are.

The thread stops waiting, loses its place and has its banks cleared when its
packet commits, takes the interrupt entry in its own W, or is abandoned. A
memop first pass waits until its write pass. The microarchitecture ends that
wait in the decision cycle of the first pass, but a lock-read whose banks are
taken after that cycle reaches E2 only after the write-unlock, so the two
ends are the same at the level of the model.

The lock-read step of a first pass takes the banks of the threads ahead of it.
These are every waiting thread if its own thread is not waiting, and the
waiting threads that began to wait before it if it is. The reserved thread's
lock-reads are never closed, and its banks are taken like those of any other
thread. If the lock-read touches a taken bank, it is not sent. The core
answers it RETRY and records the wake for the packet, and the thread parks and
replays. The microarchitecture takes the banks in R from the queue and from
the requests in E2 of the same cycle, so a lock-read in E1 sees every access
that met a lock up to the cycle before. The lock-read step of the model sees
the same, because every request before it has been served.

With the closing on, neither the hold of dynamic mode nor the owner's hold
after its write pass is needed for the starvation bounds. Both runs with one
of them off (``protocol_no_hold``, ``protocol_no_after_write_hold``) find no
error. Each hold only removes orders of steps, so no weaker form of either
needs a run of its own for the safety properties. The hold of dynamic mode
saves the issue slot of a first pass that would be closed, and its exemption
for a woken replay is still needed against deadlock
(``protocol_hold_on_replay``).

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
* no lost wake: a PARKED thread always has a wake on its way or waits on a
  bank locked by another thread (with spurious wakes off),
* lock starvation bound: a thread meets at most ``STREAK_BOUND`` lock holds in
  a row, counting only holds by a non-reserved owner whose lock-read was the
  first issue of its packet, until one of its attempts reaches the memory and
  meets no lock,
* queue bound: a thread is blocked during at most ``NUM_THREADS`` - 1 lock
  holds in a row by non-reserved owners, every such hold counted,
* closed thread: a thread whose lock-read is closed while it is blocked is
  not blocked by another counted hold before one of its attempts finds the
  bank free,
* interrupt entry: from every state the pending interrupt of the reserved
  thread can still be taken (liveness), and four covers must be met, a memop
  first pass of the next thread stopped by the entry hold alone, a memop first
  pass of the reserved thread stopped by the request hold, an entry that
  abandons a parked or woken packet, and a packet that takes the entry in its
  own W,
* the queue: three covers must be met, a closed lock-read that joins the
  queue, the replay of a waiting thread closed by a thread that began to wait
  before it, and, with two memop banks, a first pass to one bank that is sent
  while the other bank of a waiting thread is closed to it.

The starvation count follows the bound of the microarchitecture, which is
stated for new first passes. A lock taken by a replay is not counted, because
the replay belongs to a thread that was already waiting for the bank. A closed
first pass joins the queue and keeps its place, so its replay is not new
either. A hold is therefore counted only when the owner's lock-read is the
first issue of its packet, and a closed lock-read counts as an issue. The
thread is counted once per hold, however often it is retried during it.

The queue bound rests neither on that distinction nor on the queue state of
the design. A thread is blocked from the first of its attempts that meets a
lock or is closed. The hold in place at that attempt and every later hold of
the same bank by a non-reserved owner count, whether or not an attempt of the
thread meets them, until one of its attempts is answered with no RETRY at
all. A RETRY of another cause does not end the count, because the thread
keeps its place in the queue through it. A waiting thread lets through at
most the threads ahead of it, each once, so the bound is ``NUM_THREADS`` - 1.

``STREAK_BOUND`` is 1 in every run except ``protocol_bound_0``. The queue
bound is 1 at two threads and 2 at three.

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
the starvation bounds still hold when an entry abandons a packet, which also
ends the thread's wait.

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

The runs ``protocol_three*`` set ``NUM_THREADS`` to 3, with every memop on W.
``protocol_three`` (dynamic mode) and ``protocol_three_interleaved`` run the
program once per thread. ``protocol_three_interleaved_closed`` runs it twice,
so that a thread that has been served issues new first passes while other
threads still wait, and the closed-thread check has holds to count. It leaves
out the injected RETRY answers (``RANDOM_RETRY``), which the one-pass runs
keep. With them the one-pass run needs about sixteen times the states it
needs without them (5,810,042 against 360,103), which for two passes would
come to some 75 million states. Conflict retries of packet 1 and closed
lock-reads still make threads park and replay. The design runs at three
threads find no error, with the lock starvation bound at 1 and the queue bound
at 2.

Three mutation runs need the third thread, because they find no error at two:
the closing off in dynamic mode, where the hold alone stands in front of the
bank (``protocol_three_no_close``), the wait counted from the wake, and the
banks taken at issue. At two threads the only first pass that can lock the
bank after an unlock is the owner's, and the owner issues it only after its
unlock wakes have arrived and the access of the other thread has met the
lock. With the closing off in dynamic mode, the queue bound fails already at
two threads (``protocol_no_close``). The waiting thread's replay finds the
bank free but is answered with an injected RETRY. The thread has re-issued,
so the hold does not stop the owner's next first pass, which locks the bank
before the replay comes again.

``protocol_three_interleaved_reserved`` runs three threads in interleaved mode
with one of them reserved, one pass each and no injected RETRY answers. With
injected RETRY answers the same run was tried and stopped after 30 minutes,
at 29,730,000 states with 7,106,446 more in the queue and 2.7 GB in use.

A run at four threads in interleaved mode (``NUM_THREADS`` 4, ``ITERATIONS``
1, ``MEMOP_BANKS`` 1) was tried with one search thread and stopped after
30 minutes. It had searched 21,630,000 states, with 6,818,346 more in the
queue and 2.2 GB in use, and the queue was still growing. Without injected
RETRY answers, and with the unlock wake delivered in the step of the unlock
(``UNLOCK_WAKE_STEP``), it had searched 16,150,000 states after 20 minutes
with 1,175,129 in the queue, and was stopped as well. No four-thread run is
therefore in the list, and the bound at four threads rests on the argument of
the microarchitecture document (Memops).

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
E2 can also be closed, as for a thread behind a waiting thread. It is then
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
of the whole run (rumur 2025.02.02, the C compiler, the search and the
liveness check), with two runs in parallel on the eight-core build machine
while other jobs ran on it. Because the threads are symmetric, a two-thread
run without a reserved thread needs fewer states than the same run with one.
``protocol_no_hold`` and ``protocol_interleaved`` reach the same number of
states, because without the hold in S the two modes differ only in the entry
hold. ``protocol_three`` and ``protocol_three_interleaved`` also reach the
same number of states. The state counts of ``protocol_no_request_hold`` and
``protocol_no_entry_hold`` equal that of ``protocol_reserved``.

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
     - 256,234
     - 45
   * - protocol_reserved
     - one thread reserved, one interrupt
     - no error
     - 2,506,341
     - 261
   * - protocol_reserved_spurious
     - one thread reserved, spurious wakes on
     - no error
     - 16,768,535
     - 1635
   * - protocol_spurious
     - spurious wakes on
     - no error
     - 2,046,764
     - 226
   * - protocol_no_hold
     - no memop hold in dynamic mode
     - no error
     - 260,227
     - 46
   * - protocol_no_after_write_hold
     - owner's first pass not held for its unlock wakes
     - no error
     - 264,901
     - 46
   * - protocol_no_request_hold
     - one thread reserved, no request hold
     - no error
     - 2,506,341
     - 230
   * - protocol_no_entry_hold
     - one thread reserved, no entry hold
     - no error
     - 2,506,341
     - 251
   * - protocol_bound_0
     - bound 0
     - lock starvation bound
     - 25
     - 27
   * - protocol_hold_on_replay
     - hold also applies to a woken memop replay
     - deadlock
     - 2,215
     - 25
   * - protocol_no_conflict_wake
     - no wake after a conflict retry
     - lost wake
     - 741
     - 22
   * - protocol_streak_kept_on_abandon
     - one thread reserved, streak kept across an abandon
     - lock starvation bound
     - 180,636
     - 29
   * - protocol_no_close
     - no closing
     - queue bound
     - 17,956
     - 22
   * - protocol_interleaved
     - interleaved mode
     - no error
     - 260,227
     - 38
   * - protocol_interleaved_reserved
     - interleaved mode, one thread reserved, one interrupt
     - no error
     - 2,578,645
     - 231
   * - protocol_interleaved_reserved_spurious
     - interleaved mode, one thread reserved, spurious wakes on
     - no error
     - 16,818,073
     - 1568
   * - protocol_interleaved_spurious
     - interleaved mode, spurious wakes on
     - no error
     - 2,062,814
     - 215
   * - protocol_interleaved_no_close
     - interleaved mode, no closing
     - queue bound
     - 9,600
     - 23
   * - protocol_interleaved_no_order
     - interleaved mode, a waiting thread closed by every waiting thread
     - liveness
     - 260,489
     - 39
   * - protocol_interleaved_closed_replay_exempt
     - interleaved mode, replay of a closed lock-read never closed
     - queue bound
     - 28,271
     - 18
   * - protocol_interleaved_wait_ends_at_send
     - interleaved mode, wait ended when the lock-read is sent
     - queue bound
     - 24,556
     - 20
   * - protocol_interleaved_reserved_no_close
     - interleaved mode, one thread reserved, its waits close nothing
     - queue bound
     - 88,082
     - 24
   * - protocol_interleaved_closed_no_mark
     - interleaved mode, closed lock-read leaves the queue
     - queue bound
     - 125,659
     - 19
   * - protocol_three
     - three threads, one pass
     - no error
     - 5,810,042
     - 930
   * - protocol_three_no_close
     - three threads, one pass, no closing
     - lock starvation bound
     - 1,104
     - 11
   * - protocol_three_interleaved
     - interleaved mode, three threads, one pass
     - no error
     - 5,810,042
     - 892
   * - protocol_three_interleaved_closed
     - interleaved mode, three threads, no injected RETRY
     - no error
     - 4,721,736
     - 650
   * - protocol_three_interleaved_reserved
     - interleaved mode, three threads, one pass, one thread reserved, no injected RETRY
     - no error
     - 11,855,326
     - 1504
   * - protocol_three_interleaved_wait_from_wake
     - interleaved mode, three threads, one pass, wait counted from the wake
     - lock starvation bound
     - 3,668
     - 23
   * - protocol_three_interleaved_banks_at_issue
     - interleaved mode, three threads, one pass, banks taken at issue
     - lock starvation bound
     - 2,064
     - 18
   * - replay
     - design
     - no error
     - 9,009
     - 10
   * - replay_no_lock
     - no lock thread
     - no error
     - 3,543
     - 9
   * - replay_spurious
     - spurious wakes on
     - no error
     - 10,055
     - 7
   * - replay_wake_any_request
     - wake record reset by any request
     - lost wake
     - 470
     - 6
   * - replay_entry_kept
     - entry not cleared on exception
     - entry feeds another packet
     - 7,188
     - 7
   * - replay_retry_beats_error
     - RETRY beats ERROR
     - ERROR packet parks
     - 228
     - 6
   * - replay_retry_beats_error_hang
     - RETRY beats ERROR, priority check off
     - lost wake
     - 5,093
     - 6
   * - replay_entry_any_packet
     - done bits used by any packet
     - entry cleared before use
     - 2,599
     - 5
   * - replay_no_store_rule
     - no store rule
     - store by a removed packet
     - 1,711
     - 6
   * - replay_gate_writes_only
     - only stores and write-unlocks gated in E2
     - lock held only ahead of a write-unlock
     - 5,157
     - 7
   * - replay_gate_reads_only
     - only loads and lock-reads gated in E2
     - store by a removed packet
     - 2,965
     - 7
   * - replay_entry_late
     - entry written from the port in the cycle after W
     - replay returns another packet's data
     - 2,555
     - 5
   * - replay_wake_after_w_ignored
     - registered park ignores a wake of its own cycle
     - lost wake
     - 447
     - 5
   * - replay_mwr_kept
     - write micro-op kept when its first pass is removed
     - packet in flight while parked
     - 5,485
     - 5
   * - replay_kill_spares_r
     - registered decision does not remove the packet in R
     - packet in flight while parked
     - 449
     - 4
   * - replay_closed_no_wake
     - closed lock-read records no wake
     - lost wake
     - 7,799
     - 6

The whole script made 46 runs and took 5177 seconds.

Decisions
---------

The models needed the following rules, which the interface and the
microarchitecture did not state at first. The RTL and the memory models of
the testbench must follow them.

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
#. A thread counts as woken for the hold of dynamic mode from the cycle after
   its wake is recorded, while its packet is still between E2 and W and in
   the cycle of the registered decision, and until the thread re-issues the
   packet or the packet commits. The protocol model has no cycles and counts
   the thread from the step in which the wake is recorded.
#. In dynamic mode a woken thread may re-issue its own parked memop first pass
   while another thread is also woken. Without this exemption two woken
   threads with memops hold each other forever (``protocol_hold_on_replay``).
#. The threads that wait for a bank are kept as a queue, and no memop first
   pass other than the reserved thread's locks a bank ahead of a thread that
   waits for it. The rules of the queue are given in the microarchitecture
   (Memops). The model needs each of them, and breaking one fails a starvation
   bound or liveness (Counterexamples): waiting from the access that met the
   lock and not from the wake (``protocol_three_interleaved_wait_from_wake``),
   a closed lock-read that joins the queue and keeps its place
   (``protocol_interleaved_closed_no_mark``), a wait that lasts through the
   lock (``protocol_interleaved_wait_ends_at_send``), a closed replay that is
   closed again (``protocol_interleaved_closed_replay_exempt``), waits of the
   reserved thread that close the others
   (``protocol_interleaved_reserved_no_close``) and a waiting thread closed
   only by the threads ahead of it (``protocol_interleaved_no_order``).
#. The banks closed to a first pass are taken when its lock-read is about to
   be sent, in R from the queue and from the requests in E2 of the same cycle.
   Taken when the first pass issues, they miss a thread that meets a lock
   after the issue (``protocol_three_interleaved_banks_at_issue``).
#. A closed lock-read is answered RETRY by the core, and the wake is recorded
   for the packet in E2, so the thread parks and replays without a wake from
   the memory (``replay_closed_no_wake``).
#. The memory sends the unlock wake in the cycle after the write-unlock
   request, and a thread issues no memop first pass in its first own turn
   after its own write pass, so the woken state is registered before the
   owner's next first pass. With the queue this is no longer needed for the
   starvation bounds (``protocol_no_after_write_hold``). It keeps the owner's
   first pass from being closed in E1 after the hold of dynamic mode let it
   through.
#. Only the replay of a parked packet uses the done bits. The packet is marked
   as the replay when it is the first packet of its thread issued after the
   registered park, the entry is looked up in E2, and that choice travels with
   the packet to W.
#. The starvation bounds count lock holds, not RETRY answers. Early, stale or
   spurious wakes can make a thread retry several times during one hold,
   which only costs replays. Holds by the reserved thread are not counted,
   because the reserved thread is exempt from the closing and can starve
   other threads on one word. The lock starvation bound also leaves out holds
   whose lock-read was not the first issue of its packet (Checks).
#. Every E2 request, reads as well as writes, is gated by the registered
   decision of its thread. Gating only the writes leaves a lock-read of a
   removed first pass in flight, and gating only the reads lets a store of a
   removed packet through.
#. An interrupt entry that abandons a parked or woken packet ends the woken
   state and the wait of its thread, so the owner may lock the bank again
   while the handler runs. The starvation bounds therefore count from the
   packet fetched again after the handler. Counted across the abandon, the
   lock starvation bound fails (``protocol_streak_kept_on_abandon``).

Counterexamples
---------------

Each failing run gives a trace that a directed test must reproduce on the RTL.
Cycles of the replay model count from reset, with packet 0 selected in S in
cycle 0, and a registered decision is named by the cycle in which it acts
(the cycle after W). In the protocol model a thread locks W when its
lock-read is sent and takes the lock.

Hold on the replay. Both memop first passes are answered with an injected
RETRY, and both threads park and are woken. Each sees the other as woken and
neither re-issues.

No conflict wake. The two loads of packet 1 meet in different rows, port 1
is retried, and the thread parks with no wake on its way.

Streak kept across an abandon. Thread 0 is reserved. Its memop first pass
meets the lock of thread 1, and the unlock wake is recorded before its W
decision. Thread 1 runs packets 1 and 2. The interrupt request comes, and the
first pass of thread 0 takes the entry in its own W instead of parking, which
also ends its wait. Thread 1 locks W with its next memop, and thread 0 meets
this second hold when it fetches the memop again.

Closing off (``protocol_interleaved_no_close``). Thread 0 meets the lock of
thread 1 and waits. Thread 1 unlocks, runs packets 1 and 2 and locks W again
with its next memop before thread 0 replays, so thread 0 is blocked during a
second hold.

No queue order (``protocol_interleaved_no_order``). A waiting thread is closed
by every other waiting thread. Thread 0 meets the lock of thread 1, and the
next first pass of thread 1 is closed and joins the queue. From then on the
replay of each thread is closed by the other, and neither memop can commit.

Closed replay exempt. Thread 0 meets the lock of thread 1. The next first
pass of thread 1 is closed and joins the queue behind thread 0, but its
replay, exempt from the closing, locks W before thread 0 replays. Thread 0 is
blocked during both holds of thread 1. The lock starvation bound does not see
this, because the second hold is that of a replay.

Wait ended at the send (``protocol_interleaved_wait_ends_at_send``). Thread 0
meets the lock of thread 1 and waits. Thread 1 unlocks and runs packets 1 and
2. The replay of thread 0 finds W free but is answered with an injected
RETRY, and in this run the thread leaves the queue when its lock-read is
sent. The next first pass of thread 1 is not closed and locks W, so thread 0
is blocked during a second hold. The lock starvation bound does not see it,
because the attempt that found W free reset the count.

Waits of the reserved thread ignored
(``protocol_interleaved_reserved_no_close``). Thread 0 is reserved and meets
the lock of thread 1. Its wait closes nothing, and the next first pass of
thread 1 locks W again before thread 0 replays.

Closed lock-read without a mark (``protocol_interleaved_closed_no_mark``).
Thread 0 meets the lock of thread 1 and waits. The next first pass of thread
1 is closed but does not join the queue. Thread 0 replays, locks W, runs
packets 1 and 2 and locks W again with its next memop, which nothing closes.
Thread 1 is blocked during both holds.

Three threads, hold without closing (``protocol_three_no_close``). In dynamic
mode with the closing off, thread 1 locks W and the first pass of thread 2
meets the lock. Thread 1 unlocks, and thread 0 issues a new first pass while
the unlock wake of thread 2 is still on its way, so the hold does not see
thread 2. The first pass locks W, and thread 2 meets this second new hold at
its replay. In cycles, the first pass of thread 0 is in S in the cycle of the
write-unlock or the one after.

Three threads, wait counted from the wake
(``protocol_three_interleaved_wait_from_wake``). Thread 1 locks W, and the
lock-read of thread 2 meets the lock. Thread 0 has issued a first pass.
Thread 1 unlocks, and the lock-read of thread 0 is sent before the unlock
wake of thread 2 arrives. Counted only from its wake, thread 2 is not waiting
yet, so the lock-read of thread 0 is not closed and locks W, and thread 2
meets this second new hold at its replay. In cycles, the first pass of thread
0 is in R in the cycle of the write-unlock or the one after, when the wake is
registered.

Three threads, banks taken at issue
(``protocol_three_interleaved_banks_at_issue``). Thread 1 locks W. Thread 0
issues a first pass, and only then does the lock-read of thread 2 meet the
lock. Thread 1 unlocks. The lock-read of thread 0, whose banks were taken at
its issue, is not closed and locks W, and thread 2 meets this second new hold
at its replay. In cycles, the first pass of thread 0 is in R in the cycle in
which the access of thread 2 meets the lock in E2.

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
   * - protocol_interleaved_no_close
     - Two threads run memops on one word in interleaved mode, and the
       retried thread commits its memop after at most one lock of the other
       thread.
   * - protocol_interleaved_no_order
     - Two threads loop on memops to one word, the owner's next first pass is
       closed behind the waiting thread, and both memops commit.
   * - protocol_interleaved_closed_replay_exempt
     - The owner's closed first pass replays while the waiting thread has not
       re-issued, and the replay is closed again.
   * - protocol_interleaved_wait_ends_at_send
     - The memop replay of a waiting thread finds the bank free and is
       answered RETRY by the memory, and the owner's next first pass is
       closed.
   * - protocol_interleaved_reserved_no_close
     - The reserved thread meets the lock of another thread, and that
       thread's next memop first pass is closed.
   * - protocol_interleaved_closed_no_mark
     - The owner's next first pass is closed behind the waiting thread, and
       after the waiting thread's memop the closed thread takes the bank
       before that thread's next first pass.
   * - protocol_three_no_close
     - Three threads in dynamic mode, with a third thread's memop first pass
       in S in the cycle of the write-unlock, and its lock-read is closed.
   * - protocol_three_interleaved_wait_from_wake
     - Three threads in interleaved mode, with a third thread's memop first
       pass in R in the cycle of the write-unlock or the one after, and its
       lock-read is closed.
   * - protocol_three_interleaved_banks_at_issue
     - Three threads, with a memop first pass in R in the cycle in which
       another thread's access meets the lock in E2, and its lock-read is
       closed.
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
     - A memop lock-read closed for a waiting thread, and the thread replays
       the memop with no wake from the memory.


Limits
------

The protocol model does not contain ERROR answers, the L2, halt, single step,
debug access, mode switches or interrupts of threads other than the reserved
one. It has no turns, so of the two modes it separates only the memop hold and
the entry hold. Its interrupt handler makes no access, IE is always set, and
the request can be neither cancelled nor raised a second time in a run. It
keeps at most one packet of each thread in flight, which is exact for its
program because every pair of neighbouring packets contains a store or a
memop. Two cases of the queue therefore do not arise in it, a younger packet
of a waiting thread that adds its banks to the wait, and a memop first pass
of a thread whose older packet still waits, which the closing treats as a
first pass of a waiting thread. It has no cycle timing, so a lock can be held
for any number of steps and the owner can run other packets between the RETRY
and the W decision of another thread, or between that decision and the
registered park. A request that meets a lock-read which was itself retried is
not counted as meeting a lock. It checks memops only with the add operation
and runs the program at most twice per thread.

The three-thread runs have one memop bank. Only the one-pass runs without a
reserved thread have injected RETRY answers, and no three-thread run has a
reserved thread in dynamic mode.

The replay model contains one core thread, no register hazards or bypass, no
branches and no L2 fills (an injected RETRY with a later wake stands for
them). Its memop first pass may issue in any cycle, which includes its own
turn, and its lock-read may be closed at any first pass. One ERROR or one
interrupt is allowed per run, and halt and single step are not modelled.
Requests of the lock thread are not modelled, only its lock, and the memop is
the last program packet, so no packet follows a write micro-op except after an
exception or an interrupt.
