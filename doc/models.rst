Protocol models
===============

The retry, wake, replay and memop-lock rules of the data ports are checked by
two Murphi models in ``model/``, written from the interface and
microarchitecture documents before the memop and replay logic of the RTL.
``make model`` runs ``model/run.sh``, which builds every run with rumur into
``build/model/`` (``rumur --deadlock-detection stuck``, then
``cc -O2 -mcx16 ... -lpthread``), prints one line per run and exits non-zero
when any run does not give its expected result or when rumur is missing. The
models are not part of CI.

Each run sets model constants by replacing their lines in a copy of the model.
The design runs must find no error. The other runs switch one rule off or
break it on purpose, and must fail with the named property. Logs with the full
counterexample traces are left in ``build/model/<run>.log``.

Protocol model
--------------

``model/protocol.m`` works at the level of messages. It contains two threads,
the two data ports and one TCM bank with two rows. Word W (the memop target) is
in row 0 and word V in row 1. Each thread runs its program twice:

.. list-table::
   :header-rows: 1

   * - Packet
     - Port 0
     - Port 1
   * - 0
     - memop add 1 to W (lock-read, then write-unlock)
     - none
   * - 1
     - load W
     - load W or V, chosen at the first attempt
   * - 2
     - load V
     - store V

The memory decides the requests of one cycle together, in the order of the
interface: locked bank, read/write conflict and same-row merge, injected
RETRY, and the write held back when the other request is not OK. A memop is a
lock-read followed by a write-unlock from the same thread, which is never
retried. A thread retried on the locked bank is woken at the unlock, and
every other retry is woken at some later step. Wakes can arrive before the
thread has seen its RETRY response, and spurious wakes can be switched on. The
core side keeps the replay entry (done bit and data per port), the per-packet
wake record from the cycle the requests leave, and the scheduler hold on new
memop first passes.

The model checks:

* lock ownership: the owner is always between its two passes, and a thread
  between its passes holds the lock,
* data: W equals the number of committed memops plus the write-unlocks in
  flight, every load returns the value the memory had when it was served, and
  every committed load was served exactly once,
* stores: a store is performed at most once, never by a packet that parks,
  and exactly once by a packet that commits,
* messages: a response outside a wait, a response for a port that sent
  nothing, a retried write-unlock and a write-unlock from a thread that holds
  no lock are errors,
* no deadlock, and from every state both threads can finish (liveness),
* no lost wake: a PARKED thread always has a wake in flight or waits on a bank
  locked by the other thread (with spurious wakes off),
* memop starvation: a thread is blocked during at most ``STREAK_BOUND`` lock
  holds in a row by a non-reserved owner.

With the hold rule on, the bound is 1. A thread that meets the lock is never
blocked by a second hold before one of its attempts finds the bank free.

Replay model
------------

``model/replay.m`` works cycle by cycle. It contains one core thread in stages
S, R, E1, E2, E3 and W, and a second thread that only takes and frees the
bank lock. The core thread may issue in any cycle (distance 1, as in dynamic
mode), a packet with a store waits while the thread has a packet in R or E1,
requests leave in E2 and responses arrive in W. The program is:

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
   * - handler
     - load row 0
     - none

Every request can be answered OK, RETRY or, once per run, ERROR, and one
interrupt can abandon a parked packet instead of the ERROR. An exception goes
to the handler and continues after the faulting packet. An interrupt goes to
the handler and continues at the abandoned packet.

The W decision is ERROR first, then park if any port was retried, then
commit. A park or an exception removes the thread's packets in S to E3, and
the redirect blocks issue in the next cycle. The request of a younger packet
in E2 still leaves in that cycle and its response is dropped. The replay entry
is set at park and cleared on commit, on exception and on abandon.

The model checks the review cases below, program order of commits and
exceptions, load data against memory in program order, store count per
packet, no lost wake, an empty pipeline while PARKED, and progress (liveness).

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

Results
-------

Run times are for eight cores. Compilation of each verifier takes about
7 seconds and is not included. State counts of the failing runs depend on the
order in which the search threads reach the error.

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
     - 40,999
     - 6
   * - protocol_reserved
     - thread 1 reserved
     - no error
     - 36,695
     - 3
   * - protocol_spurious
     - spurious wakes on
     - no error
     - 156,516
     - 12
   * - protocol_no_hold
     - no hold rule
     - starvation bound
     - about 600
     - 0
   * - protocol_bound_0
     - bound 0
     - starvation bound
     - 5
     - 0
   * - protocol_hold_late
     - hold ignores a wake recorded before the park
     - starvation bound
     - about 4,000
     - 0
   * - protocol_unlock_wake_late
     - unlock wake delayed
     - starvation bound
     - about 1,400
     - 0
   * - protocol_hold_on_replay
     - hold also applies to a woken memop replay
     - deadlock
     - about 70
     - 0
   * - protocol_no_conflict_wake
     - no wake after a conflict retry
     - lost wake
     - about 100
     - 0
   * - replay
     - design
     - no error
     - 7,414
     - 1
   * - replay_no_lock
     - no lock thread
     - no error
     - 2,332
     - 0
   * - replay_spurious
     - spurious wakes on
     - no error
     - 7,943
     - 2
   * - replay_wake_any_request
     - wake record reset by any request
     - lost wake
     - about 100
     - 0
   * - replay_entry_kept
     - entry not cleared on exception
     - entry feeds another packet
     - about 6,000
     - 1
   * - replay_retry_beats_error
     - RETRY beats ERROR
     - ERROR packet parks
     - about 100
     - 0
   * - replay_retry_beats_error_hang
     - RETRY beats ERROR, priority check off
     - lost wake
     - about 3,000
     - 0
   * - replay_entry_any_packet
     - done bits used by any packet
     - entry cleared before use
     - about 1,300
     - 0
   * - replay_no_store_rule
     - no store rule
     - store by a removed packet
     - about 2,000
     - 0

The whole script takes about 70 seconds with four runs in parallel.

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
   before the RETRY response. A wake in the cycle the request leaves in E2 or
   in the cycle of the W decision counts for that packet.
#. The hold on new memop first passes counts a thread as woken from the cycle
   its wake is recorded, even while its packet is still between E2 and W, and
   until the thread re-issues the packet or the packet commits.
#. A woken thread may re-issue its own parked memop first pass while another
   thread is also woken. Without this exemption two woken threads with memops
   hold each other forever.
#. The unlock wake must be seen by the hold before the owner can issue its
   next memop first pass. The memory sends it in the cycle after the
   write-unlock request, and a thread issues no memop first pass in its first
   own turn after its own write pass, so a registered wake is seen in time.
   The protocol model has no cycles and represents this rule by delivering
   the unlock wake together with the unlock.
#. Only the replay of a parked packet uses the done bits. The packet is marked
   as the replay when it is the first packet of its thread issued after the
   park, the entry is looked up in E2, and that choice travels with the packet
   to W.
#. The starvation bound counts lock holds, not RETRY answers. Early, stale or
   spurious wakes can make a thread retry several times during one hold,
   which only costs replays. Holds by the reserved thread are not counted,
   because the reserved thread is exempt from the hold and can starve other
   threads on one word.

Note that the wake sentence of the interface ("in the cycle after the request,
with the RETRY response") reads as if the RETRY response came one cycle after
the request. It comes two cycles later, and the models allow the wake from the
cycle after the request onward.

Counterexamples
---------------

Each failing run gives a trace that a directed test must reproduce on the RTL.

Hold rule off. Thread 1 locks W, thread 0 meets the lock and waits. Thread 1
unlocks, wakes thread 0 and locks W again with its next memop before thread 0
replays, so thread 0 meets a second hold.

Hold ignores an early wake. Thread 1 meets the lock of thread 0. Thread 0
unlocks while the RETRY response of thread 1 is still on its way, so the wake
is recorded before the park. Thread 0 starts a new memop because thread 1 is
not yet parked, and thread 1 meets the second hold at its replay.

Late unlock wake. The wake of thread 0 is still on its way when thread 1, the
owner, issues its next memop, so the hold does not see thread 0 and it meets
the second hold.

Hold on the replay. Both memop first passes are answered with an injected
RETRY, and both threads park and are woken. Each sees the other as woken and neither
re-issues.

No conflict wake. The two loads of packet 1 meet in different rows, port 1
is retried, and the thread parks with no wake on its way.

Wake record reset by any request. Packet 0 is retried in E2, its wake arrives
while it is in E3, and packet 1 (issued one cycle later) sends its request in
the cycle packet 0 is in W. The request clears the record and packet 0 parks
for good.

Entry kept on exception. Packet 3 parks with its load done, the replay gets
ERROR on the store and takes the exception. The handler load is retried and
parks, and its replay returns the load data of packet 3.

RETRY beats ERROR. Packet 3 gets ERROR on its load, and its store is held back
with RETRY. The packet parks instead of faulting, and because the held-back
store owes no wake the thread never leaves PARKED.

Done bits used by any packet. Packet 0 parks with port 0 done, its replay is
followed by packet 1 at distance 1. Packet 1 sees the done bit in E2 and sends
no load, then packet 0 commits and clears the entry before packet 1 reaches W.

No store rule. Packet 0 parks on a conflict while packet 2 (a lone store
issued two cycles later) is in E2. Its store is performed and the packet is
removed.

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
   * - protocol_unlock_wake_late
     - Back-to-back memops of one thread against a retried thread, and the
       second first pass waits for the woken thread.
   * - protocol_hold_on_replay
     - Two threads park on memop first passes (injected RETRY), both are
       woken in the same cycle, and both memops commit.
   * - protocol_no_conflict_wake
     - Two loads of one packet in different rows of one bank, and the thread
       is woken and commits.
   * - replay_wake_any_request
     - A retried load packet followed at distance 1 by a load packet, with
       the wake given in the cycle before the retried packet's W.
   * - replay_entry_kept
     - A load and store packet parks with the load done, faults on replay,
       and the handler's parked load returns fresh data.
   * - replay_retry_beats_error
     - ERROR on one port and RETRY on the other in one packet raises the data
       ERROR exception with no replay.
   * - replay_entry_any_packet
     - A replay with a done load followed at distance 1 by a load of the same
       port, and the younger load returns memory data.
   * - replay_no_store_rule
     - A retried load followed by a store packet in dynamic mode, and the
       store is not visible before the load packet commits.

Limits
------

The protocol model does not contain ERROR answers, the L2, interrupts, halt
or single step. It keeps at most one packet of each thread in flight, which is
exact for its program because every pair of neighbouring packets contains a
store or a memop. It has no cycle timing, so a lock can be held for any number
of steps and the owner can run other packets between the RETRY and the W
decision of another thread. It checks memops only with the add operation and
runs the program twice per thread.

The replay model contains one core thread, no register hazards or bypass, no
branches, no memop passes and no L2 fills (an injected RETRY with a later wake
stands for them). One ERROR or one interrupt is allowed per run, and halt and
single step are not modelled. Requests of the lock thread are not modelled,
only its lock.
