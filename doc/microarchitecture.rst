Microarchitecture
=================

``eel_core`` holds only the unit instances and their wiring. Every shared type
is in ``eel_pkg``. The core has one clock and one active-low asynchronous reset.

.. code-block:: text

                 fetch port                          AXI4-Lite   irq
                     |                                   |        |
              +-------------+  debug, entry       +--------------+
              |  eel_fetch  |<--------------------|   eel_ctl    |
              | queues,     |  requests           +--------------+
              | S select,   |  summaries, ready          |
              | R register  |------------------+  run control, mode,
              +-------------+                  v  requests
                 ^      |  ^  grant     +-------------+  |
                 |      |  +------------|  eel_sched  |<-+
        redirect |      |               +-------------+<--- wake
                 |      | R-stage packet       | stage valids
              +-------------+  +----------------------------------+
              |  eel_flow   |--|           eel_regfile            |
              +-------------+  +----------------------------------+
                                 |  X0     |  X1     |  D0    |  D1
                              eel_xu    eel_xu    eel_du    eel_du
                                                    |         |
                                                 port 0    port 1

Pipeline
--------

Every packet passes six stages, one per cycle, and a packet's stage is its age,
so packets of one thread always commit in issue order.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S
     - ``eel_sched`` grants a thread's head packet or a micro-op, and
       ``eel_fetch`` registers it as the R-stage packet ``r_pkt``.
   * - R
     - ``eel_regfile`` reads the sources of ``r_pkt`` for its thread with the
       bypass and registers them as the E1 operands.
   * - E1
     - ALU32 in every slot, address generation, compares and ``.new``
       predicates, condition evaluation, branch resolution, the first XU
       multiply stage. Results are registered into E2.
   * - E2
     - Data requests leave from registers. The flow unit redirects fetch for
       a taken branch. ALU32 results are visible on the bypass. XU reduction.
   * - E3
     - XU rounding, saturation and packing.
   * - W
     - Data responses arrive. ``eel_flow`` decides commit, park or exception,
       and ``eel_regfile`` writes the whole packet or nothing.

Result distances
~~~~~~~~~~~~~~~~

A result is usable by a packet of the same thread issued d cycles after its
producer.

.. list-table::
   :header-rows: 1

   * - Result
     - d
     - Bypass source
   * - ALU32 register result, base update, flow result (link, tfrrc, tfrcr to
       M0 to CS1)
     - 2
     - E2 lane, then E3 and W copies
   * - ALU32 compare, predicate logic, compare-and-jump, tfrcr to P3:0
     - 2
     - E2 predicate lane
   * - XU register or predicate result, load data
     - 4
     - W lane (load data straight from the port)
   * - USR, HIST
     - 4
     - W
   * - Control registers of ``eel_flow`` (read by tfrrc in E1)
     - 4
     - none, written at commit
   * - SCHED (read by tfrrc in E1)
     - 4
     - the SCHED write register of ``eel_flow``, in the cycle before
       ``eel_ctl`` holds the value

Nothing needs more than distance 4, so a thread that issues only in its own
interleaved turn never waits on a hazard.

Stage control
-------------

``eel_sched`` owns the stage occupancy ``pipe_o``: a valid bit and a thread
number for each of R, E1, E2, E3 and W. Every unit keeps its own stage
registers for the fields it needs and qualifies them with ``pipe_o``. Two
events remove packets, and both come from registers of ``eel_flow``:

* ``redirect_o`` removes the thread's packets in S, R and E1 in the cycle it
  is seen, except a memop write micro-op, an interrupt entry micro-op and a
  debug micro-op (see Interrupts and debug access). A taken branch is decided
  at the end of E1, so its redirect is seen during its E2.
* ``wdec_q_o`` with ``park`` or ``exc`` removes the thread's packets in S, R,
  E1, E2, E3 and W in the cycle it is seen, which is the cycle after the
  decided packet's W (called W+1 below).

Each valid bit on ``pipe_o`` is the stage register of ``eel_sched`` gated by
the removal of the stage's thread, so a removed packet sends no data request,
drives no bypass, gets no W decision and causes no redirect, and no unit that
qualifies its work with ``pipe_o`` needs to know the removal rules. The E2
requests stay flop-to-port paths of the core through this gate.

Registered W decision
~~~~~~~~~~~~~~~~~~~~~

``eel_flow`` decides commit, park or exception in W from the data response
codes (``wdec_o``) and registers the same record (``wdec_q_o``). The
same-cycle decision reaches only port-to-flop paths. Everything else acts on
the registered copy.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Acts on the decision
   * - W (``wdec_o``)
     - Commit write enables of ``eel_regfile``. PC, loop and control registers
       and the trace of ``eel_flow``. Done bits and kept load data of the
       ``eel_du`` replay entries.
   * - W+1 (``wdec_q_o``)
     - Removal of the thread's packets in R to W. Issue, pop and interrupt
       entry eligibility of the thread. Thread state (PARKED, WAITING, HALTED
       after a step). Cancellation of a memop write micro-op. Interrupt vector
       bookkeeping. The park and MAC-commit counters of ``eel_ctl``. The fetch
       redirect (``redirect_o`` is registered from the W decision).

The thread issues nothing in W+1. A packet of the thread selected in S in the
W cycle is in R in W+1, is removed there and is fetched again with the replay.
Until its decision is seen, the packet that left W still counts as in flight
for halt and step, and a wait in it still holds issue.

A younger load of the thread may be in E2 in the W or E3 cycle of an older
packet that parks, and its request still leaves. It is harmless because a load
changes no memory, and its response is ignored because the packet is removed.
A store, lock-read or write-unlock reaches E2 no earlier than W+1 of every
older packet of its thread, because of the store rule below, and is removed
there if that packet parks or faults.

Scheduling
----------

Turn k (cycle count mod 4) belongs to thread k.

* Interleaved mode: the owner of the turn issues if it is ready, and no
  other thread's packet or micro-op takes the turn.
* Dynamic mode: the owner issues if it is ready. Otherwise, unless the owner
  is the reserved thread, the first ready thread in a rotating priority order
  takes the turn. The order starts after the thread that last took a turn
  that was not its own.
* Reservation: the reserved thread issues only in its own turn and its turn is
  never given away.

A thread is ready when it is RUNNING, its head packet is valid, no hazard holds
it, and no removal event names it in this cycle. Both removal events come from
registers, so they take part in the selection, and in dynamic mode another
thread can take the turn of a thread that is being removed. A thread that
issues only in its own turns (interleaved mode, or the reserved thread) never
loses a turn to its own registered decision: W and W+1 of its packet, five and
six cycles after the issue, are never its own turns, so the reservation bound
is unchanged.

Hazards are found from the write masks of the thread's own packets in R, E1
and E2, which ``eel_sched`` keeps:

* A read of a register, predicate, USR, HIST or control register (``rd_mask``,
  ``prd_mask``, ``usr_rd``, ``hist_rd``, ``cr_rd``) waits while a packet in R
  writes it, and while a packet in R, E1 or E2 writes it with a distance-4
  result (``wr_long``, ``pwr_long``, ``usr_wr``, ``hist_wr``, ``cr_wr``).
  Write masks count conditional writes, so an older long write is never hidden
  by a younger conditional short one.
* A packet with a store or memop waits while the thread has a packet in R or
  E1, so its request leaves only after every older packet has passed W and
  its decision is seen.
* A packet with a write micro-op (``mwr``) and a packet after wait or trap
  follow the rules of the scheduling section of the specification.
* After a packet with ``is_wait`` the thread issues nothing until the decision
  on that packet has been seen.

In interleaved mode a thread that is ready issues in every own turn. Only its
own state and the answers to its own accesses can cost it a turn, such as a
hazard, a wait, its write pass, the own turn after its write pass for a memop
first pass, a park, its own interrupt or its own lock-read closed for a
waiting thread (Memops).
``TurnOwnerIssues`` of ``eel_sched`` asserts the rule in every simulation.

Two memop holds serve the reserved thread's interrupt entry (``entry_hold``
of ``eel_sched_irq``):

* The reserved thread holds its own memop first pass in the cycle before its
  request arrives, while ``irq_next_o`` of ``eel_ctl`` shows the request of
  the next cycle, IE is set and no request or entry micro-op of the thread is
  pending. Its write pass would otherwise take the own turn that the entry
  micro-op needs (Interrupts and debug access). The held turn is then owed
  to the entry, as described below. A handler packet of the vector buffer
  that holds a memop is not held, although the line is still high and IE
  still set when it issues. ``irq_next_o`` is formed from IRQ_RAW,
  IRQ_ENABLE and IRQ_CFG through an OR of the routed lines, so it adds that
  OR and one gate of the memop hold to the S path.
* In dynamic mode, a memop first pass of the thread whose turn follows the
  reserved thread's turn is held while the reserved thread has a request that
  it can take and its entry micro-op has not yet issued. The turn is then left
  to the reserved micro-op, and another thread can take it if the micro-op is
  not due. The hold ends when the micro-op issues, which depends only on
  packets of the reserved thread, so it never waits on the held thread and
  cannot deadlock with the memop starvation hold.

A turn is owed when the reserved thread's own hold meets, in its own turn, a
memop first pass that only a memop hold or a hazard keeps back
(``memop_free`` of ``eel_sched``). ``eel_sched_irq`` then keeps the request that arrives in
the next cycle, with its line, until the thread's entry micro-op is sent. The
kept request counts as a pending request of the thread in every rule of
``eel_sched``. It holds the thread's issue, sends the micro-op, lets a packet
that would park take the entry (``irq_park_o``), wakes the thread from
WAITING and, in dynamic mode, holds the next thread's first pass.
``eel_fetch`` builds the micro-op from ``irq_req_o`` of ``eel_sched``, which
carries the kept request. While ``eel_ctl`` still shows a request, the line
of that request is used, so the kept line is used only once the request has
gone.

The packet of the thread's previous own turn passes W in the cycle after the
hold and can clear IE. The micro-op of a kept request is sent all the same
and is cancelled in W, like any micro-op that finds IE clear (Interrupts and
debug access). A packet that would park takes the entry only while IE is
set. Only these events end a kept request without a micro-op:

* a park or exception decision of the thread, which either takes the entry
  in the W of the parking packet or removes the held packet,
* a halt or step request of the thread,
* a change of the reservation.

A line that is still high after a halt, a step or a change of the
reservation is taken as a new request. A committed wait does not end the
kept request, which then wakes the thread as a request would. A held turn is
therefore followed by the thread's entry micro-op by its next own turn,
unless an older packet of the thread removes the held packet first or the
control port halts, steps or moves the reservation. ``ResvHeldEntry`` of
``eel_sched`` asserts this in every simulation.

Thread states are HALTED, RUNNING, WAITING and PARKED. ``wdec_q_o.park`` parks
the thread in W+1, and its wake, recorded for that packet from the cycle its
requests left in E2, makes it RUNNING again. A younger packet's request never
clears that record. A committed ``is_wait`` packet moves the thread to WAITING,
unless an entry micro-op of the thread is already behind it (Interrupts and
debug access).

S-stage partition
~~~~~~~~~~~~~~~~~

The S stage is divided between two units. ``eel_sched`` holds the turns, the
thread states, the scoreboard and the arbitration, and sees only the valid bit
and scheduling summary of each thread's head packet. ``eel_fetch`` holds the
packets, moves the granted one into its R register and builds the micro-ops.
Every signal from ``eel_fetch`` to ``eel_sched`` is a register output, with no
logic between the register and the port. In the other direction
``eel_sched`` sends the grant and its view of the interrupt requests
(``irq_req_o``), a select of registers. Nothing that the grant drives returns
to ``eel_sched`` in the same cycle. A path through S therefore crosses two
unit boundaries, from the summary registers of ``eel_fetch`` through the arbitration of ``eel_sched``
into the select of ``eel_fetch``.

.. list-table::
   :header-rows: 1

   * - Port of ``eel_fetch``
     - Direction
     - Type
     - Contents
   * - ``head_valid_o``
     - to ``eel_sched``
     - 1 bit per thread
     - The thread's queue head is valid. It is clear in the cycle after a
       vector grant of the thread, when the old head is still in the queue.
   * - ``head_sum_o``
     - to ``eel_sched``
     - ``pkt_summary_t`` per thread
     - Scheduling summary of the queue head.
   * - ``vec_ready_o``
     - to ``eel_sched``
     - 1 bit
     - The vector buffer holds a usable handler packet for the reserved
       thread, judged on the reservation and EVB of the last cycle.
   * - ``vec_sum_o``
     - to ``eel_sched``
     - ``pkt_summary_t``
     - Scheduling summary of the vector-buffer packet.
   * - ``grant_i``
     - from ``eel_sched``
     - ``grant_t``
     - The S-stage grant, at most one of its kind bits set.
   * - ``vec_pc_o``
     - to ``eel_flow``
     - 32 bits
     - Address of the vector-buffer packet, read with ``vec_issue_o`` of
       ``eel_sched``.
   * - ``dbg_i``
     - from ``eel_ctl``
     - ``dbg_req_t``
     - The debug request, a register of ``eel_ctl``, which ``eel_sched``
       receives as well.
   * - ``irq_req_i``
     - from ``eel_sched``
     - ``irq_req_t`` per thread
     - The routed interrupt requests of ``eel_ctl``, with the kept request of
       the reserved thread in place of a request that has gone.
   * - ``r_pkt_o``
     - to the execution units
     - ``pkt_t``
     - The decoded R-stage packet.

.. list-table::
   :header-rows: 1

   * - Grant
     - R-stage packet
   * - ``head[t]``
     - The queue head of thread t, which is popped.
   * - ``vec``
     - The vector-buffer packet of thread ``tid``. The thread restarts behind
       it in the next cycle and the buffer is refetched.
   * - ``write``
     - The memop write pass of the first pass now in E3 (thread ``tid``).
   * - ``dbg``
     - The debug micro-op of ``dbg_i``.
   * - ``irq``
     - The entry micro-op with the line of ``irq_req_i[tid]``.
   * - none
     - All zero. ``pipe_o`` shows R empty.

``eel_sched`` uses the vector buffer (``vec_ready_i``, ``vec_sum_i``) in
place of the reserved thread's queue head while it selects the handler packet,
and a grant of that thread then sets ``vec`` instead of ``head[t]``. It
registers the granted summary as its own R-stage record, keeps the write and
entry kinds in its stage registers, and uses both for the scoreboard and its
checks. ``dbg_summary`` of ``eel_pkg`` gives the summary of
a debug micro-op to both units.

``vec_ready_o`` is a register, so in the first cycle after a change of the
reservation or of the reserved thread's EVB it can still describe the old
vector. Two rules keep a stale vector packet from ever issuing:

* ``eel_sched`` ignores ``vec_ready_i`` in a cycle in which ``resv_en`` or
  ``resv_tid`` differs from its own register of the last cycle. A reservation
  change can come from AXI in any cycle.
* EVB is written only by a committed packet of its own thread, or by a debug
  access while the thread is halted, and the new value is visible from the
  cycle after that packet's W. ``eel_sched`` takes a handler packet ahead of
  the entry only when no older packet of the thread is in R to W or one cycle
  past W, and after an entry only from the cycle after the registered decision.
  A halted thread takes no handler packet. In each case the ready flag has
  already been formed with the new EVB.

Neither rule costs a turn in steady operation, because one cycle past W of a
packet issued in an own turn is never an own turn. The first rule delays the
handler by one cycle when the reservation of a thread is enabled again while
its buffer is still filled. The assertion ``FeVecFresh`` of ``eel_fetch``
checks in every simulation that a vector grant finds the buffer current.

Events in one cycle
~~~~~~~~~~~~~~~~~~~

The table gives the outcome when a registered park (``wdec_q_o.park``), a
selection in S, a wake (``wake_i``) and a store or memop access in E2 meet in
one cycle. A registered exception acts like the park for removal and issue.

.. list-table::
   :header-rows: 1

   * - Events in the cycle
     - Outcome
   * - Park of t, selection of t
     - t is not ready and is not selected. In dynamic mode another ready
       thread may take the turn. A packet of t selected in the cycle before
       is removed from R.
   * - Park of t, wake for t
     - The wake joins the parked packet's record. t is PARKED in the next
       cycle and RUNNING in the one after, with its replay pending.
   * - Park of t, store of t in E2
     - The store is removed in E2 and sends no request. A memop first pass
       removed there sends no lock-read and gets no write micro-op.
   * - Selection of t, wake for t
     - The selection stands. The wake is recorded for every packet of t
       between E2 and W+1, and t counts as woken for a new memop first pass
       from the next cycle.
   * - Selection of t, store of t in E2
     - Both stand. The store rule only looks at R and E1.
   * - Wake for t, store of t in E2
     - The wake is recorded for the store's packet, whose request leaves in
       this cycle.
   * - Park of t, selection of u
     - u is selected as if t were absent. For a memop first pass of u, t
       already counts as woken if a wake was recorded for its packet.
   * - Park of t, wake for u
     - Independent. The wake is recorded for the packets of u.
   * - Park of t, store of u in E2
     - The store of u leaves. Removal acts only on the packets of t.
   * - Selection of u, wake for t
     - The selection stands. If u's head is a new memop first pass, t counts
       as woken for it from the next cycle on.
   * - Selection of u, store of t in E2
     - Both stand.
   * - Wake for t, store of u in E2
     - Both stand. The wake is not recorded for u.

Review cases
~~~~~~~~~~~~

A load of thread t issues at cycle 0 and a memop first pass of t at 3 in
dynamic mode (the store rule allows 3 at the earliest). The load is answered
RETRY in W at 5, its replay entry is written there, and its park is seen at
6. At 6 the first pass is in E2 and is removed, so its lock-read never leaves,
and t issues nothing. The first pass would have given its turn at 7 to the
write micro-op, but it is no longer in E3, so no write micro-op issues. If the load commits and the first
pass itself parks or faults in W at 8, its write micro-op, issued at 7, is in
E1 at 9 and is removed there before its write-unlock can leave.

Two threads loop on memops to one bank in interleaved mode. Owner A issues a
first pass at 0 (lock-read in E2 at 3) and its write micro-op at 4
(write-unlock in E2 at 7), and the memory wakes the retried threads at 8.
Thread B issues at 1, its lock-read meets A's lock in E2 at 4, and B waits
from then on. It is retried in W at 6, and its park is seen at 7. The wake at
8 makes B RUNNING at 9, and its replay is pending from then on. A skips its
own turn at 8, the first after its write pass. A's next first pass issues at
12 and is in R at 13, when B still waits whether it re-issued at 9 (its
lock-read, sent at 12, takes the bank and is in E3) or waits for its turn at
13. So A's lock-read is closed in E1 at 14, and A joins the queue behind B. In
dynamic mode A's first pass is held in S while B counts as woken. If B's
packet is still in E3, W or W+1 when the wake comes (a B packet issued later
in dynamic mode), the wake is recorded for that packet and counts for the
hold from the next cycle, before the park is seen.

Fetch and decode
----------------

``eel_fetch`` requests 16-byte lines for each thread, finds packet boundaries
across lines, pre-decodes each packet as it enters the thread's queue, and
shows ``eel_sched`` the valid bit and summary of each thread's queue head. A
grant of the head moves it into the R register and pops it. The opcode decode
runs in R on that register. A redirect flushes the thread and restarts it at
the given address with the given loop state, and wins over a pop of the same
thread in the same cycle.

Each thread has a window of four line slots, a copy of the two lines at the
start of its most recent loop, and a queue of two pre-decoded packets. A
thread is ready for decode when its next packet is complete in the window, no
loop-end hold applies, and its queue has room. The room is counted from
registers only (queue entries plus a packet of the thread in the pre-decode
register), so the late grant from ``eel_sched`` never reaches the decode
arbiter, at the cost of one cycle before a freed entry is refilled.
Only the threads below ``NUM_THREADS`` are built with a front end and a
queue. The queue head of any other thread is never valid and shows a zero
summary, so the ports keep the width of four threads.

Every cycle the decode arbiter moves the words, addresses and loop marks of
one ready thread into the pre-decode register. In the next cycle the
pre-decoder, which the threads share, writes the ``ppkt_t`` into that thread's
queue. A redirect of the thread in that cycle drops it.

Pre-decoded packets
~~~~~~~~~~~~~~~~~~~

The pre-decoder assigns the words to slots (the last word goes to D1, a
duplex fills D0 and D1 with its two subinstructions), extracts the register
read operands of every slot, applies every illegal-packet rule of the ISA and
builds the scheduling summary. It contains the same slot decoder as the R
decoder, of which it uses only the operand and summary outputs.

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``slot[s].valid``, ``sub``
     - The slot holds an instruction. ``sub`` marks a duplex subinstruction.
   * - ``slot[s].word``
     - The instruction word, or the 14-bit subinstruction in bits 13:0.
   * - ``slot[s].a``, ``b``, ``c``
     - Register read operands, as defined for ``uop_t``.
   * - ``header.pc``, ``seq_pc``, ``next_pc``, ``loop_end``, ``loop_back``
     - Addresses and loop prediction of the packet.
   * - ``header.illegal``, ``fetch_err``
     - Fault of the packet. A faulting packet has no valid slot and an empty
       summary.
   * - ``summary.rd_mask`` to ``summary.is_trap``
     - Scheduling summary.
   * - ``header.mwr``, ``dbg``, ``irq`` and the ``dbg_`` fields
     - Set only in micro-ops, which ``eel_fetch_issue`` builds.

``pkt_t`` carries the same header (``pkt_header_t``) and summary
(``pkt_summary_t``).

A queue entry stores ``seq_pc`` and ``next_pc``, both formed as the
pre-decoder writes it, so no address arithmetic follows the queue. ``seq_pc``
is ``pc`` plus four times the word count. ``next_pc`` is the address of the
thread's following packet. The front end has already moved past a packet in
the pre-decode register, so its decode address is that following address.
Bits 1:0 are taken from the loop prediction, because a loop start address may
set them. In simulation, ``FeHeadNextPc`` and ``FeNextNextPc`` check each
stored address against the one found behind the entry (the second queue
entry, the pre-decode register or the front end).

Illegal packets and fetch errors are not dropped. They are presented as head
packets with ``illegal`` or ``fetch_err`` set, and raise their exception in W.

``.new`` predicates are one level deep. An instruction that writes a
predicate (a compare, a vector compare, predicate logic, compare-and-jump or a
tfrcr to PREDS) may be conditional on a predicate as it was before the
packet, but not on a ``.new`` predicate, and the pre-decoder marks such a
packet illegal. The producer's enable therefore depends only on predicates
read in R.

R-stage decode
~~~~~~~~~~~~~~

The S select and the R register are in ``eel_fetch_issue``, a module of
``eel_fetch`` that is laid out on its own at four threads. The next R-stage
``ppkt_t`` is an and-or of the granted sources: the four queue heads, the
vector-buffer packet and the three micro-ops. The grant drives all 478 bits
of that select, so no other logic is placed on it. The micro-ops are built
from registers only: the grant's kind bits and thread, ``dbg_i``,
``irq_req_i``, which ``eel_sched`` selects from registers, and the module's
own copy of the memop slot of its R packet,
carried to E3 with the packet's ``is_wait``. ``dbg_packet`` and
``irq_packet`` of ``eel_pkg`` build the debug and entry micro-ops.

The R decoder (``eel_decode``) turns the R register into the ``pkt_t`` that
``eel_regfile``, both ``eel_xu``, both ``eel_du`` and ``eel_flow`` receive
(``r_pkt_o``). It is combinational and runs beside the register read. Four
slot decoders produce the operation, immediates, addressing mode and condition
of each slot. The read operands are passed through unchanged, so the register
read selects come from the R-stage register. The ``header`` and ``summary``
are passed through as well.

The micro-ops are decoded as follows.

.. list-table::
   :header-rows: 1

   * - Flag
     - Decoded packet
   * - ``dbg``
     - The access in X0 with the data of ``slot[0].word`` in ``imm``. A
       general register write is a movi. Any other write is a tfrcr with
       ``b_imm`` set, writing the register id of M0, M1, CS0 or CS1 and no
       register for other control registers. A read is a tfrrc of the named
       control register, or of M0 with the general register read through
       ``slot[0].a``.
   * - ``irq``
     - No operation, with the line of ``slot[0].word[4:0]`` in
       ``uop[0].imm[4:0]``.
   * - ``mwr``
     - The memop slot decoded as usual, with ``mwr`` kept.

The slot words of a ``dbg`` or ``irq`` micro-op are data and are not decoded.

Loop prediction
~~~~~~~~~~~~~~~

The front end predicts hardware-loop back edges with its own copy of the loop
registers. ``next_pc`` is the address of the next packet it will present. A
loop setup from a register, or a tfrcr to SAn or LCn, sends the value from E2
through ``loop_upd_i``, and the thread holds a loop-end packet of that level
until it arrives. ``eel_flow`` checks every ``next_pc`` against the true next
address in E1 and redirects when they differ.

A back edge refills the line window at once from the loop-start copy and
requests only the lines after it. While a loop's speculative count is above
1, no line past the line holding its loop-end packet is requested. The copy is
dropped while the thread is halted, because code may only be replaced then. A
loop-0 body of up to two lines is served from the window without fetching at
all.

Fairness
~~~~~~~~

The fetch port and the decode arbiter follow the same rule. A vector line of
the reserved thread goes first, then the reserved thread when reservation is
enabled, then the other threads in a rotating order that starts after the
thread last served in that order. A grant to the reserved thread by its
priority does not move the rotating pointer.

A thread that keeps asking (``req_want`` for a line, ``ready`` for a decode)
is served before the rotating order has served other threads more than three
times (MaxThreads - 1). The assertions ``FeFetchFair`` and ``FeDecodeFair``
check this bound in every simulation that contains ``eel_fetch``, and the
cover points ``FeFetchPassed`` and ``FeDecodePassed`` record a thread served
after two passes. The bound counts grants, not cycles, because the reserved
thread and the vector line may take cycles in between.

Register file and bypass
------------------------

The register file holds R0 to R31, M0, M1, CS0 and CS1 of each thread as
register ids 0 to 35, the four predicates, USR and HIST. A pair operand reads
ids n (bits 31:0) and n+1 (bits 63:32). The bypass works per 32-bit register,
so a single read of an odd register takes the high half of a pair write. The
youngest write with its enable set wins, over the E2 lanes, the E3 copies and
the W lanes of the same thread, in that order, then the register array. The
thread is selected before the register, so every read port picks from the 36
registers of the R-stage thread.

A lane's ``en`` already includes the instruction's condition. A lane is used
only while its stage is valid in ``pipe_o``. In W the packet writes every lane
with ``en`` set when ``wdec_o.commit`` is set, and nothing otherwise. The write
enables take the decision of the same cycle, because the response codes
arrive late in W, and no other output of the register file depends on it.

Each slot has a register lane (``lane_e2`` for distance-2 results or the late
lane in W) and D0 and D1 also have a base-update lane. A flow instruction
places its result on the lane of its slot through ``flow_res_o``. A slot
never writes both its E2 lane and its late lane, so in W the two form one
lane, which is the W copy of the E2 lane when its ``en`` is set and the late
lane otherwise. The select comes from a register, so load data passes one
and-or before the bypass.

Read ports
~~~~~~~~~~

There are 22 bypassed 32-bit read ports. Pairs are read only by the XU
operands and by store data, so the a and b operands of D0 and D1 have no
high-half port.

.. list-table::
   :header-rows: 1

   * - Port
     - Count
     - Ids it can name
   * - a, low half, every slot
     - 4
     - 0 to 35 (tfrrc of M0 to CS1 reads through a)
   * - b, low half, D0 and D1
     - 2
     - 0 to 35 (M0 and M1 in the M register modes)
   * - b and c of X0 and X1, c of D0 and D1, low half
     - 6
     - 0 to 31
   * - High half of a, b and c of X0 and X1, and of c of D0 and D1
     - 8
     - Odd ids from 1 to 31
   * - CS0 or CS1 for D0 and D1 (``cs_o``)
     - 2
     - 34 or 35

Every stage is needed as a source, because a result of distance 2 can be the
youngest write for a reader issued 2, 3 or 4 cycles later, and the W lanes are
the only source in interleaved mode. What a port can never receive is left
out of its logic, and each rule below is checked by an assertion:

* Only flow results write M0 to CS1 (tfrcr, as single registers), and they
  travel on the slot lanes. Base updates, XU results and load data name R0 to
  R31 only.
* A port that can only name R0 to R31 selects from 32 registers, and a
  high-half port only from the 16 odd ones.
* The base-update lanes never carry a pair, so no port compares their high
  halves.
* The CS ports compare only the low halves of the slot lanes and select
  between the two CS registers of the thread.

The bypass is built in ``eel_bypass``, whose parameters fix the id bits that a
port never varies. The hierarchy is kept in synthesis, so a constant on the
port's id input would not be propagated into it.

A park or exception in W removes the thread's packets in R to W one cycle
later, when ``wdec_q`` reaches ``eel_sched``. In the decision cycle a packet of
that thread in R still reads through the bypass, including the writes of the
packet that is not committed, and is removed in the next cycle before it can
use them.

The commit trace ``rf_trace_o`` is generated only when the parameter ``TRACE``
is set, and is driven to zero otherwise.

Flow, commit and exceptions
---------------------------

``eel_flow`` resolves conditions, branches and hardware loops in E1, decides
every packet's outcome in W, and owns the architectural PC (the address of the
next packet to execute), SA0, LC0, SA1, LC1, ELR, SSR, CAUSE, EVB and STATUS of
each thread. It is built from four modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``eel_flow``
     - Flow fields of the R-stage packet, the stage registers, the running
       loop state, redirects and the debug read
   * - ``eel_flow_cond``
     - Slot conditions and ``.new`` predicates in E1
   * - ``eel_flow_branch``
     - Next address, loop back edges and loop register writes in E1
   * - ``eel_flow_commit``
     - Decision in W, exception and interrupt entry, architectural registers
   * - ``eel_flow_trace``
     - Commit trace, present only with ``TRACE`` = 1

Only the fields that a later stage needs are registered: the flow slot's
micro-op is selected in R, and the offset target (PC plus ``imm``) is added
there.

Conditions
~~~~~~~~~~

``.new`` predicates are one level deep. An instruction that writes a predicate
(an ALU32 compare, predicate logic or cmpjump) may be conditional on a
predicate before the packet but not on a ``.new`` one, and the pre-decoder
marks such a packet illegal. A predicate has at most one writer in a packet.
The enable of a writer is therefore known from ``preds_i`` and the micro-op
fields alone, both registered in R.

The ``.new`` value of Pn is the result of its writer (``cmp_e1_i[s].val[0]``,
or the compare of cmpjump inside ``eel_flow``) when the writer is enabled, and
Pn before the packet otherwise. Each slot's enable ``en_e1_o`` is its own
condition applied to that value, so it follows the E1 compares by an AND-OR
select and an XOR. In ``{ if (P1) P0 = cmp.eq(R2,R3); if (P0.new) memw(R4) =
R5 }`` with P1 false, the store reads P0 as it was before the packet, whatever
the compare gives.

``req_ok_e1_o`` tells the data units whether the packet may send requests. It
is cleared when the packet is illegal, has a fetch error, holds a trap, has a
misaligned access with its condition true, or is doomed by an owed redirect.

Branches and loops
~~~~~~~~~~~~~~~~~~

Only one bit of branch resolution depends on the E1 compares: the enable of the
flow slot, or the compare of cmpjump, which is never conditional.
``eel_flow_branch`` forms the next address, its match against the ``next_pc``
of fetch and the loop register writes once for each value of that bit, from
the operands and the running loop state, and the bit selects one of the two
results. The redirect is therefore still formed in E1 and registered, so fetch
sees a taken branch or a wrong ``next_pc`` during the packet's E2 in both
modes.

The running copy of the loop registers is updated by every packet in E1, in
program order, and is set back to the committed values when a packet of the
thread parks or faults in W, or on start or step. A redirect that loses the
port to an older one stays owed. While a redirect of a thread is owed, its
packets that reach E1 are doomed: they send no request and leave W with no
decision.

Three micro-ops are never doomed. The write micro-op of a memop follows a lock
that is already taken. The interrupt entry micro-op (``header.irq``) is younger
than the packet whose redirect is owed, and that packet commits before it (or
removes it by a park or fault), so PC holds the redirect target when the
micro-op reaches W and the entry saves it in ELR. The packets between the two
are doomed and commit nothing. Fetch is then set by the entry itself: by its W
redirect to the vector (or to PC when the entry is cancelled), by the restart
behind a handler packet taken from the vector buffer, or by the W redirect of
an older packet that parks or faults. The micro-op therefore clears the owed
redirect of its thread when it reaches E1. An owed redirect of the reserved
thread is also held while the thread has an interrupt that can be taken
(``irq_park_i``) or an entry micro-op in R, so that it can neither remove the
micro-op nor hold the thread in the turn of the handler packet. The loop state
sent with the entry's W redirect is the committed state, as for every W
redirect.

The debug micro-op (``header.dbg``) is not fetched, so it is on no path that a
redirect could correct. Its thread is HALTED with no older packet in flight,
but the redirect of the thread's last branch can still be owed when the
micro-op reaches E1, because the thread can halt once that branch has left W
and the port may have been taken in every cycle since. The micro-op is
therefore neither doomed nor removed by a redirect in R or E1, and it reads
and writes its register and commits as it would with no redirect owed. It
leaves the owed redirect in place. That redirect is sent later and points
fetch of the halted thread at the branch target, which is already its PC,
and start and step send fetch to PC again in any case. A debug write of a
loop register reaches the running copy in E1 but not the copy in
``eel_fetch``, so a redirect sent after it carries the new value, and start
reloads both copies from the committed state.

The loop state that a redirect sends (``redirect_o.sa0`` to ``lc1``) is not
registered with it. Every source of a redirect leaves the running copy of its
thread equal to the state it sends, so ``redirect_o`` reads that copy, indexed
by its registered thread number.

Decision in W
~~~~~~~~~~~~~

The outcome is decided from the faults carried from E1 and the two port
statuses, in this priority: fetch error, illegal packet, trap, misaligned
access, data ERROR, then park if any access was retried, and commit otherwise.
An ERROR on one port beats a RETRY on the other.

The decision is driven on ``wdec_o`` in W and registered on ``wdec_q_o``, which
is visible in the following cycle. In its own cycle ``wdec_o`` drives only the
commit write enables of ``eel_regfile``, the replay entries of ``eel_du`` and
the commit of the registers of ``eel_flow`` (and the trace). ``eel_sched`` and
``eel_ctl`` act on ``wdec_q_o``, and the redirect of a park or exception is
registered as every other redirect. The younger packets of a thread that parks
or faults in cycle c are removed in cycle c+1 in every stage. ``eel_flow``
handles the packets that are still valid in cycle c as follows.

.. list-table::
   :header-rows: 1

   * - Younger packet in cycle c
     - Effect in ``eel_flow``
   * - E1
     - Its update of the running loop state is overridden by the reset to
       the committed state, and its redirect loses to the redirect of W.
   * - E2
     - Its loop update to fetch (``loop_upd_o``) still leaves. The redirect
       of cycle c+1 overwrites the loop state of fetch.
   * - E3
     - Removed in W in cycle c+1, so it gets no decision.

A handler packet that leaves the vector buffer in cycle c is removed with the
others, and its claim for the entry ends in cycle c as well.

The registers of ``eel_flow`` change only when their thread has a decision in
W, an interrupt entry micro-op in W, or, for PC, a write from the control port.
STATUS holds only IE, and EVB bits 6:0 are zero.

.. list-table::
   :header-rows: 1

   * - Register
     - Per thread
     - Written by
   * - PC
     - 32 bits
     - Commit, entry, control port
   * - SA0, LC0, SA1, LC1
     - 4 x 32 bits
     - Commit
   * - ELR, SSR, CAUSE
     - 3 x 32 bits
     - Commit (tfrcr), entry
   * - EVB
     - 25 bits
     - Commit (tfrcr)
   * - STATUS.IE
     - 1 bit
     - Commit (tfrcr, rte), entry
   * - Running loop state
     - 4 x 32 bits
     - Every packet in E1, reset by park, fault, start and step
   * - Owed redirect
     - 1 + 32 bits
     - Redirect that lost the port, start and step. Cleared when sent, by a W
       redirect of the thread and by its entry micro-op in E1.

Commit trace
~~~~~~~~~~~~

The trace is generated only when ``TRACE`` is 1, as it is in every testbench.
It is registered, so a record appears in the cycle after its packet's W stage.
With ``TRACE`` = 0 ``trace_o`` is zero, and neither its record registers nor
the memop records held between two passes are built.

Park and replay
---------------

A packet whose access is answered RETRY, with no ERROR, parks: it writes
nothing, its thread's younger packets are removed in W+1, fetch is redirected
to the packet's address, and the thread is PARKED until its wake. Each ``eel_du``
keeps one replay entry per thread, a done bit and 64 bits of load data. When a
packet parks, a load of it that was answered OK sets the done bit and keeps
its data. Only the replay uses the entry: the thread's first packet to reach E2
after the park is the replay, it takes the done bit there (so a younger load
behind it sends its own request), sends no request for that load, and returns
the kept data in W. The entry is cleared when the packet commits, takes an
exception, or is abandoned by a halt or an interrupt (``abandon_o``).

Memops
------

A memop packet has one access. Its first pass issues only in the thread's own
turn and sends a lock-read in E2. Exactly four cycles later, in the thread's
next own turn, ``eel_sched`` inserts the write micro-op (``mwr``), which
computes the new value in E1 and sends the write-unlock in E2, so the lock is
held from one E2 to the next. The write micro-op is cancelled whenever its first
pass is removed. The first pass's own park or fault is seen while the write
micro-op is in E1, and removes it there. A first pass removed with the younger
packets of an older packet leaves E3 empty, and no write micro-op issues, or
it is removed together with a write micro-op already in R.

The write micro-op is a ``ppkt_t`` with ``mwr`` set, ``is_wait`` copied from
the first pass, the first pass's memop slot (``pslot_t``) in the same slot and
empty scoreboard masks. ``eel_fetch`` builds it on the ``write`` grant. The memop slot is the D slot whose word has group 01
and form 11 (bits 27:24 = 0111), as a memop packet holds one access. The R
decoder decodes it like any slot and keeps ``mwr``. It is issued while the first pass is in E3, takes
the turn without a ready check and pops nothing from fetch. The thread issues
nothing else between the two passes, and a redirect does not remove the write
micro-op. ``eel_du`` reads no register for it. The data of an OK lock-read is
registered in W together with the address and the operand (rt or the
zero-extended u5) carried from the first pass, and the write micro-op uses
them in E1 of the next cycle. A write pass whose first pass sent no lock-read
(a packet on a wrong path) sends nothing.

The first pass commits the packet's registers, PC and loop counts in W. With
the trace built, its record is held and sent at the write micro-op's W with
the write-unlock merged into ``st``, so a memop packet has one record. The
write micro-op commits nothing else, never redirects and never parks or
faults. A step or a wait of a memop packet ends at the write micro-op's W.

To bound starvation, the threads that wait for a bank are served in the order
in which they began to wait, and no memop first pass locks a bank ahead of
them. ``eel_sched`` keeps the waiting threads as a queue: for each thread the
TCM banks that it waits for (``wait_banks_q``) and, for each pair of threads,
which of the two began to wait first (``older_q``).

* A thread's access meets a lock when one of its TCM requests touches the
  bank of a lock-read that another thread sent in one of the three cycles
  before, because the lock is held until the write-unlock four cycles after
  the lock-read. ``eel_sched`` compares the banks of the data requests
  (``dmem_req_o`` of the core) in E2. A lock-read that was itself retried
  still counts.
* A thread that is not waiting joins the queue, as its youngest member, in
  the E2 of an access that meets a lock or of a lock-read that is closed
  (below). It waits on the TCM banks of all the requests of that access,
  not only on the bank that met the lock, because a packet whose requests
  touch two banks is served only when both are free. A thread whose
  lock-read was closed waits on the banks that were closed to it.
* A thread waits while the packet that joined is in E3, W, parked, woken and
  not yet re-issued, and while its replay is in R, E1 and E2, and again
  through E3 and W after each later attempt of the same packet. In the
  decision cycle it still waits only if the decision parks the packet. So
  it stops waiting when the packet commits (a memop first pass in its
  decision cycle, before its write-unlock in the next cycle), takes an
  exception or an interrupt, or is removed or abandoned. Its banks are then
  cleared, and its place in the queue is lost.
* A waiting thread keeps its place and its banks when its replay is closed
  again, and its place when it meets a lock again. When its replay sends its requests, its banks become the
  TCM banks of all its requests, so a replay that finds the bank free keeps
  it until the replay's lock-read is decided. A younger packet of a waiting thread that meets a
  lock adds its banks, and the thread then also waits while that packet is
  in flight or parked, in the same place. A park of an older packet that
  removes the packet that joined ends the wait.

For the memop first pass in R, ``eel_sched`` registers the banks closed to
it, which reach ``eel_du`` in E1 (``closed_banks_o``): the banks of every
other waiting thread if the first pass's thread is not waiting, and of every
other waiting thread that began to wait before it if it is. The reserved
thread's first passes are never closed. The banks are taken from the queue
and from the requests in E2 in the same cycle, so a lock-read in E1 sees
every access that met a lock up to the cycle before. If the lock-read touches
one of these banks, ``eel_du`` does not send it and answers it RETRY in W
itself, and ``eel_sched`` records a wake for the packet in E2
(``lock_closed_e2_o`` of ``eel_du``). The thread parks and replays in a later
own turn, so only its own access costs it turns, and a first pass to another
bank is never delayed. ``eel_du`` reports only that the lock-read was closed,
so a thread that joins by a closed lock-read waits on every bank that was
closed to it, which may include banks of other waiting threads besides its
own. It closes later first passes to those banks too, until its replay sends
its requests. The closing is made in both modes. Of the rules below, the
first three were each found necessary by the protocol model
(``doc/models.rst``). The model meets its bounds at two threads without the
hold of dynamic mode or the rule after a write pass, which were kept and not
tried off at three threads, and the exemption of the reserved thread is the
architecture's:

* A thread waits from the E2 of the access that met the lock, before its
  wake and its park. Counting it only from its wake lets a first pass that
  reaches E1 in between lock the bank after the unlock and ahead of it.
* A closed lock-read joins the queue and keeps its place. A thread whose
  closed lock-read left no mark could be closed at every attempt, or lose
  the bank to every new first pass, for as long as other threads keep
  meeting locks.
* A waiting thread stays in the queue through the lock-read that takes the
  bank, so the waiting threads behind it are closed, not locked out, during
  its lock.
* In dynamic mode a new memop first pass is also held in S while any other
  thread is woken (a wake recorded for its packet in E3, W or the cycle
  after W, before the park is seen, and after that until it re-issues or
  commits). A woken thread may always re-issue its own parked memop, even
  while another thread is woken, or two woken memop threads deadlock. The
  hold only saves the issue slot of a first pass that would be closed.
* A thread issues no memop first pass in its first own turn after its own
  write pass, so the unlock wake, which the memory sends in the cycle after the
  write-unlock request, reaches the woken state first.
* The reserved thread is exempt from the closing, so its memops can starve
  other threads that use the same bank. Its waits close the first passes of
  other threads like those of any thread.

With these rules a non-reserved thread meets the lock of another thread's new
first pass at most once before one of its attempts finds the bank free, for
any number of threads. After it joins the queue, every lock-read that reaches
E1 and touches its bank is closed, unless it is the reserved thread's or that
of a thread ahead of it in the queue. A thread ahead of it is served once, and
its next first pass joins behind it. So in one wait a thread meets the locks
of at most ``NUM_THREADS`` - 1 other non-reserved threads, each once. A memop
replay behind a thread that holds the bank is closed and meets no lock. Only
a load or store, which is never closed, meets the locks of the threads ahead
of it.

Interrupts and debug access
---------------------------

``eel_ctl`` registers the sampled lines in cycle 0 and the routed request of
each thread (``irq_req_o``, a valid bit and the line) in cycle 1. ``eel_sched``
then holds the thread's issue and sends an entry micro-op
(``ppkt_t.header.irq``, with the line in ``slot[0].word[4:0]``, which the R
decoder places in ``uop[0].imm[4:0]``) down the pipe behind the thread's older
packets. The micro-op takes a turn of its own thread. In dynamic mode it can
also take a turn whose owner leaves it unused, because the owner is not
running, shows no head packet, is being halted or has an interrupt of its own,
but never the reserved thread's turn. The reserved thread's micro-op can then
take only the turn after its own, when its own packet of its own turn is not
in R and that turn's owner leaves it unused or has its memop first pass held
by the entry hold. These conditions come from registers, so the micro-op
stays off the ready path. The micro-op waits while a memop first pass still
owes its write micro-op, and while a wait of the thread is in flight. The
reserved thread's micro-op is held by a wait only in the cycle in which the
wait's decision is seen, and otherwise follows the wait down the pipe. A
debug micro-op does not take the turn after the reserved thread's turn while
the reserved micro-op is due, and waits for a later turn of its thread. A
parked thread, or a woken thread whose replay has not issued, is abandoned
with ``abandon_o`` when the micro-op is sent. ``EntryOwnTurn`` of
``eel_sched_irq`` asserts that in interleaved mode every entry micro-op takes
a turn of its own thread.

``eel_flow`` takes the entry when the micro-op reaches W, unless STATUS.IE is
clear by then, and writes the trace record of the interrupt in that W slot.
The entry saves the committed PC in ELR in that W, after every older packet
of the thread has committed, so a redirect of the thread is not needed to put
the micro-op on the right path. A redirect does not remove the micro-op in S,
R or E1, even when it comes late from an older branch. Only an older packet
that faults or parks removes the micro-op, with the other younger packets in
the cycle after its own W, so the micro-op gets no decision, and the exception
clears IE. The micro-op is also granted in the cycle in which a redirect of its
thread is seen, because ``eel_fetch`` builds it from the grant and not from the
queue.
``EntryOnlyDecisionRemoves`` of ``eel_sched`` checks the rule.

The entry is cancelled (cover point ``IrqCancel`` of ``eel_flow_commit``) when
the micro-op reaches W with IE clear. ``eel_sched`` selects the micro-op only
while IE is set or the request is kept for a held turn (Scheduling), so a
cancel happens exactly when an older packet of the same thread clears IE and
commits while the micro-op is on its way, or after the held turn of a kept
request. That packet is a tfrcr to STATUS with bit 0 clear, or an rte whose
SSR has bit 0 clear. Without a kept request it is in R, E1, E2, E3 or W in
the cycle in which ``eel_sched`` selects the micro-op. It then commits zero
to four cycles after the selection, while the micro-op is between S and E3,
and the micro-op reaches W five cycles after its selection. With a kept
request it was issued in the own turn before the held turn and commits in
the cycle after that turn. A cancelled micro-op writes no register and no
trace record.
``wdec_o`` marks it with ``exc`` and the cause ``CauseIrqCancel`` (0x7F). No
architectural exception uses this code, and it is never written to CAUSE.
Because its bit 7 is clear, the cancel does not count as an interrupt entry.
The ``exc`` removes a handler packet already issued from the vector buffer,
and fetch is redirected to the thread's PC, the packet after the one that
cleared IE. The line stays pending and is taken once IE is set again.

In interleaved mode a non-reserved thread's micro-op is selected in the
thread's first own turn at or after the cycle in which its issue is held
(cycle 2 of the table below), and in dynamic mode possibly earlier in a turn
that another thread leaves unused. A tfrcr to STATUS issued in the thread's
last own turn before its issue is held is therefore still in flight when the
micro-op is selected. A directed test lets the thread, with IE set, issue the
tfrcr in its last own turn up to cycle 1, for example by raising the line in
turn at each offset from three cycles before to one cycle after the cycle in
which the tfrcr packet is selected.

``eel_fetch`` keeps the reserved thread's packet at EVB + 0x60 decoded in a
one-entry vector buffer. The line is requested ahead of every thread, decoded
through the shared decode stage, and refetched after each use or when EVB or
the reservation changes. While the entry micro-op is between R and E3 and
every older packet of the thread but a write micro-op has left W and the cycle
after W, ``eel_sched`` takes the buffer as the thread's head, and the thread's
own turn issues the handler's first packet from it. Waiting for the older packets
keeps a packet that parks from removing a handler packet that has already
emptied the buffer. A packet in W still counts, and its park, seen in W+1,
blocks the thread's issue there. This costs no own turn, because W+1 of a
packet issued in an own turn is never an own turn. In the cycle after the
handler packet leaves the buffer, fetch restarts the thread behind that packet
with the running loop state of ``eel_flow`` and shows no head packet for it.
The restart waits for that cycle because the grant arrives late in the cycle
from the thread select. In W, the entry keeps the younger packets
only if the handler packet came from the buffer for the current vector.
Otherwise ``wdec_o`` marks the micro-op with ``exc``, which removes the younger
packets, and fetch is redirected to the vector, or to the interrupted packet
when IE was cleared. A handler packet that reads a control register is held
while the micro-op is in R or E1, and in the cycle the micro-op is in W it
receives the new ELR, SSR, CAUSE and STATUS from ``eel_flow`` directly.

A packet that would park while its thread has a request that can be taken
(``irq_park_o`` of ``eel_sched``) takes the entry in its own W instead. ELR
receives the packet's address, the replay entries are cleared as for an
exception, the micro-op and the younger packets are removed, and fetch is
redirected to the vector.

An entry that removes the younger packets, by the micro-op or by a packet that
would park, is reported on ``wdec_o`` as ``exc`` with the interrupt cause. It
is the only ``exc`` whose cause has bit 7 set. The reserved thread then issues
the handler packet from the vector buffer in its next own turn, if the buffer
is ready, without a second micro-op.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step for the reserved thread
   * - 0
     - Line sampled into IRQ_RAW
   * - 1
     - Request routed and registered. It is shown on ``irq_next_o``, and a
       memop first pass of the own turn is held.
   * - 2
     - Issue stops
   * - p or p+4
     - Entry micro-op sent in the own turn
   * - p+1 at the latest
     - Last older packet passes W
   * - p+2 at the latest
     - Its registered decision is seen
   * - p+4 or p+8
     - Handler packet issues from the vector buffer

Here p is the thread's first own turn at or after cycle 2, so p is 2 to 5 and
the handler issues 6 to 9 cycles after the line when the micro-op takes turn
p. The last older packet was issued in the own turn p-4, no later than cycle
1, so it passes W at p+1 and its decision is seen at p+2, before the next own
turn. A packet that parks there takes the entry in its own W, and the handler
packet issues at p+4 without a micro-op.

Turn p can be lost only to the thread's own write pass, from a first pass at
p-4, because no other thread's micro-op or write pass takes an own turn. The
micro-op then takes turn p+4, which nothing can take, because the thread has
issued nothing since cycle 2, and the handler packet issues at p+8. The first
pass of p = 5 would be issued in cycle 1, which the hold of that cycle
prevents, so the handler issues at p+8 only for p of 2 to 4, and the worst
case is p = 4. Threads 0 and 1 are shown with thread 0 reserved. The mode does
not change the case, because the reserved thread, its micro-op and its write
passes use only its own turns in both modes, and in dynamic mode the turn
after p is taken only if its owner leaves it unused.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Thread 0 (reserved)
     - Thread 1
   * - 0
     - Line rises. A memop first pass issues in the own turn.
     -
   * - 1
     -
     - Own packet issues
   * - 2
     - Request seen, issue stops
     -
   * - 4
     - Own write pass takes the own turn (p)
     -
   * - 5
     - First pass passes W
     - Own packet issues
   * - 6
     - Decision on the first pass seen
     -
   * - 8
     - Entry micro-op sent in the own turn
     -
   * - 9
     -
     - Own packet issues
   * - 12
     - Handler packet issues with the micro-op in E3
     -

The worst case is therefore 12 cycles, which meets the 12-cycle target with no
margin. Without the hold of cycle 1, a first pass in that cycle would give
p = 5 and move the handler to cycle 13. The request for which a first pass
was held in cycle 1 is kept (Scheduling), so a line that is high in cycle 0
only still has its micro-op sent at p = 5 and its handler packet issued at 9.
The hold costs the reserved thread an own turn only when its own interrupt is
due, and the micro-op takes no turn of another thread, so a ready thread in
interleaved mode loses no turn to the entry. ``IrqLatency`` in ``eel_sched``
checks the 12-cycle bound from the arrival of the request in cycle 2.

A request can go away while its micro-op is in flight, and an older packet
that parks then removes the micro-op without an entry. The line is owed no
entry, so ``IrqLatency`` restarts its count from the arrival of the request
seen after the micro-op is gone, which is usually another line of the thread.
A request that stays valid, or a micro-op that reaches W, keeps the count
going from the first arrival.

A wait of the reserved thread issued in the own turn p-4 is in E3 at p and in
W at p+1, and the micro-op is sent behind it at p. The wait's decision, seen
at p+2, finds the micro-op in E1, so the thread stays RUNNING and never
becomes WAITING. The entry saves the packet after the wait in ELR, which is
what a request that wakes a waiting thread with IE set gives, and the
handler packet issues at p+4 as in the table. Were the micro-op held until
the thread had become WAITING and been woken, it would be sent at p+4 and the
handler would issue at p+8, cycle 13 for p = 5. The micro-op behind a wait is
cancelled only if an older packet clears IE, which a wait packet cannot do
because it holds no other flow instruction. Packets issued under an earlier
reservation can still be in flight, so ``eel_sched`` passes such a cancel on
to the thread state as the committed wait, and the thread becomes WAITING.

A wait in a packet with a memop ends at the W of the write micro-op. With the
packet issued at p-4, the write micro-op takes turn p and passes W at p+5, and
the entry micro-op follows it in turn p+4. The wait's decision at p+6 finds
the micro-op in E1, and the handler packet issues from the buffer at p+8, as
for any first pass at p-4. A packet of a memop and a wait in the cycle after
the line rises, which would give p = 5 and cycle 13, is held by the hold of
that cycle.

A taken branch of the reserved thread issued before cycle 2 redirects fetch
from E1, and its redirect is seen in its E2. The redirect port of
``eel_flow`` takes one redirect per cycle, with a W redirect (park, exception
or entry) ahead of an E1 redirect and both ahead of an owed one. A redirect
that loses the port stays owed and is sent in a later cycle in which the port
is free.

The micro-op never follows an own packet of the reserved thread by one
cycle. This is asserted by ``ResvEntryNotBehindOwn`` of ``eel_sched_irq``
and in the reservation proof. The micro-op takes turn p, or in dynamic mode
the turn after p only when turn p issued no own packet, so the youngest older
packet that can redirect was issued at p-4 or earlier and reaches E1 at p-2
or earlier. If its redirect takes the port, it is seen at p-1 at the latest,
before the micro-op is sent.
If it loses the port at p-2 and p-1, for example to the parks of two other
threads in W, it is still owed when the micro-op is sent at p. It must then
neither remove the micro-op nor reach the handler packet, which is a younger
packet and would be removed. The claim of ``eel_flow`` would still keep the
younger packets at the micro-op's W, so the thread would go on from the
redirect target with IE clear and no handler packet. Three rules prevent
both.

* A redirect never removes an entry micro-op (see above).
* ``eel_flow`` holds an owed redirect of the reserved thread while the thread
  has a request that can be taken or an entry micro-op in R.
* The entry micro-op clears the owed redirect of its thread in E1 and is never
  doomed by it (Branches and loops).

The owed redirect therefore costs no turn, and the handler packet issues at
p+4. ``HandlerNotRedirected`` of ``eel_sched`` asserts that no redirect of a
thread is seen while a handler packet taken from the vector buffer is in R or
E1, other than with a park or exception of the thread. The table below shows
the case with thread 0 reserved and own turns at 1, 5 and 9.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Thread 0 (reserved)
     - Threads 1 and 2
   * - 0
     - Line rises
     -
   * - 1
     - ``callr`` issues in the own turn (p-4)
     -
   * - 2
     - Request seen
     -
   * - 3
     - The callr is in E1 and loses the port, so its redirect is owed
     - Load of thread 1 parks in W
   * - 4
     - The owed redirect loses the port again
     - Load of thread 2 parks in W
   * - 5
     - Entry micro-op sent in the own turn (p). The owed redirect is held.
     -
   * - 6
     - The callr passes W and commits its target to PC
     -
   * - 7
     - Micro-op reaches E1 and clears the owed redirect
     -
   * - 9
     - Handler packet issues with the micro-op in E3
     -

Without the hold, the owed redirect takes the port at 5 and is seen at 6 with
the micro-op in R, which is kept. A micro-op removed there would be sent
again at 9, and the handler packet would issue at 13.

The case below was reduced from a random program. Thread 0 is reserved with
own turns at 1, 5 and 9, and thread 1 takes its own interrupt just before.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Thread 0 (reserved)
     - Thread 1
   * - 0
     - Line rises
     -
   * - 1
     - ``jumpr r31`` (or ``callr``) issues in the own turn
     -
   * - 2
     - Request seen. The jumpr is in R, so the turn after is not used.
     - Own turn free
   * - 3
     - The jumpr is in E1 and loses the port, so its redirect is owed
     - Entry micro-op in W redirects fetch to the vector
   * - 5
     - Entry micro-op sent in the own turn. The owed redirect is held.
     -
   * - 6
     - The jumpr passes W and commits its target to PC
     -
   * - 7
     - Micro-op reaches E1 and clears the owed redirect
     -
   * - 9
     - Handler packet issues with the micro-op in E3
     -

The micro-op is kept out of the turn after an own packet because a doomed
micro-op, sent at 2 here, would leave W at 7 with no decision and be sent
again at 9. With the micro-op exempt from doom and from removal by a
redirect, the rule is no longer needed for the bound. A micro-op sent at 2
would be kept by the redirect of the jumpr seen at 4.

In dynamic mode three other threads can take the port in every cycle from
p-2 to p+1 (a W redirect at p-2, a taken branch at p-1 and the park of an
older packet of the same thread at p, and a taken branch at p+1), so the
redirect of the packet of p-4 can still be owed when the micro-op reaches E1
at p+2 or p+3. It never removes the micro-op in S or R, it is held until the
micro-op clears it in E1, and the packet of p-4 has committed its target to
PC by then. The handler packet issues at p+4 from the vector buffer with no
redirect of the thread left to remove it, and the micro-op takes the entry in
its W with that PC in ELR. The worst case of the first table therefore holds
in both modes, and so does the bound of 12 cycles.
``EntryDecided`` of ``eel_flow_commit`` asserts that an entry micro-op that
reaches W takes, keeps or cancels the entry.

A debug access of a halted thread is a micro-op with ``ppkt_t.header.dbg`` set,
which ``eel_sched`` grants in the thread's turn from ``dbg_req_o`` of
``eel_ctl``. It carries ``dbg_write``, ``dbg_cr`` and ``dbg_num``, the write
data in ``slot[0].word`` and, for a read, the read operand in ``slot[0].a``.
``eel_fetch`` builds it with its scoreboard masks, and the R decoder builds the
micro-op below.
``eel_flow`` answers with ``dbg_rsp_o`` when it commits. The micro-op changes
neither PC nor the trace. ``eel_ctl`` holds the control port until the
answer, so the micro-op must never be lost. A redirect does not remove it in
R or E1, and an owed redirect of its thread does not doom it (Branches and
loops). Its thread is halted, so no park or fault of an older packet can
remove it either. ``DebugNotRemoved`` of ``eel_sched`` asserts that a granted
debug micro-op stays valid from R to W, and ``DebugCommits`` of ``eel_flow``
that it commits in W.

.. list-table::
   :header-rows: 1

   * - Access
     - Micro-op in slot X0
   * - Read R[n]
     - tfrrc with ``fl.cr`` = M0 and ``a`` = Rn, no destination
   * - Write R[n]
     - ALU movi with ``imm`` = value and ``d`` = Rn
   * - Read C[n]
     - tfrrc with ``fl.cr`` = n, ``a`` = id 32 to 35 for M0 to CS1
   * - Write C[n]
     - tfrcr with ``fl.cr`` = n and the value in ``imm`` (``a`` disabled),
       ``d`` = id 32 to 35 for M0 to CS1

Micro-op fields
---------------

The decoder fills ``uop_t`` as below, so that every unit reads the same field
for the same purpose. An empty slot and a nop have class ``UC_NOP`` and no
register references. ``imm`` is already sign- or zero-extended and scaled to
bytes. Register references (``a``, ``b``, ``c``, ``d``, ``base_upd``) carry an
enable, a pair flag and a register id.

.. list-table::
   :header-rows: 1

   * - Class
     - Fields
   * - ALU32
     - ``op`` is ``alu_op_e``. ``a`` = rs, ``b`` = rt, or the value ``imm``
       when ``b_imm`` is set. movhi and the duplex add read rd as ``a``. movi
       returns ``imm``. ``d`` = rd, a pair for combine, which returns
       ``{a, b}``. Compares set ``pd_en`` and ``pd``. Predicate logic reads
       ``ps`` and ``pt`` (pre-packet values from ``preds_i``). mux uses the
       condition field as its select: ``cond.en`` is set, the unit takes
       ``en_e1_i`` as the select and writes ``d`` whatever the select.
   * - Memory
     - ``mem`` gives the access. ``a`` = base rs. ``b`` = the index register
       (``AM_REG``) or M0/M1 as register id 32 or 33 (``AM_POSTM``,
       ``AM_CIRC``, ``AM_BREV``, with ``mem.msel``). ``c`` = store data (a
       pair for doublewords) or the memop register operand. ``imm`` = byte
       offset. ``d`` = load destination with ``d_long`` set. ``base_upd`` = rs
       for the post-increment modes. A memop immediate operand is in ``aux``.
   * - Flow
     - ``fl.op`` is ``flow_op_e``. ``a`` = rs (jumpr, callr, cmpjump, loop
       with a register count, tfrcr), ``b`` = rt of cmpjump. ``imm`` = byte
       offset of jump, call and cmpjump, and of the loop start. ``fl.cnt`` is
       the loop count or the trap number. ``fl.cr`` is the control register of
       tfrcr and tfrrc. call and callr write ``d`` = R31. cmpjump sets
       ``pd_en`` and ``pd``. tfrrc writes ``d`` = rd and reads M0 to CS1 as
       ``a`` = id 32 to 35. tfrcr to M0 to CS1 writes ``d`` = id 32 to 35.
   * - XU
     - ``op`` is ``xu_op_e`` and ``aux`` its aux field. ``a`` = Rss or Rs,
       ``b`` = Rtt or Rt, ``c`` = the accumulator Rdd or Rd when the operation
       reads it. ``d`` = Rdd or Rd with ``d_long`` set, or ``pd`` with
       ``pd_long`` for vector compares. ``usr_wr`` marks an instruction that
       can saturate, and ``hist_wr`` vacs.

Datapath assertions
-------------------

``eel_alu32``, ``eel_xu_simd``, ``eel_xu_reduce`` and ``eel_xu_final`` are
combinational and have no clock. Their invariants use ``EEL_ASSERT_COMB`` of
``eel_assert.svh``, a deferred immediate assertion (``assert final``) that is
removed under ``SYNTHESIS``. Each holds for any input, so none depends on a
valid bit, and each is evaluated on the settled values of every time step.

.. list-table::
   :header-rows: 1

   * - Module
     - Assertion
     - Invariant
   * - ``eel_alu32``
     - ``AluResultOrPred``
     - An operation gives a register result or a predicate, never both
   * - ``eel_alu32``
     - ``AluHighHalfOnlyComb``
     - Only combine drives bits 63:32 of the result
   * - ``eel_alu32``
     - ``AluCompareWhole``
     - A compare writes 0x00 or 0xFF
   * - ``eel_alu32``
     - ``AluCompareMatchesAdder``
     - The equality comparator agrees with a zero difference from the adder
   * - ``eel_alu32``
     - ``AluShiftFill``, ``AluShiftByZero``
     - The bits that a shift empties are zero, or the sign for an arithmetic
       right shift, and a shift by zero returns the operand
   * - ``eel_alu32``
     - ``AluMinMaxBound``
     - min and max results are bounded by both operands in the signedness of
       the operation
   * - ``eel_xu_simd``
     - ``SimdShiftInLane``
     - The shift amount is below the lane width
   * - ``eel_xu_simd``
     - ``SimdShiftFill``, ``SimdShiftByZero``
     - The same as for ALU32, per lane, with the amount taken from the low
       bits of ``b`` for the lane size
   * - ``eel_xu_simd``
     - ``SimdPredOnlyCompare``, ``SimdPredLaneWhole``
     - Only vector compares drive the predicate, and every byte of a lane
       carries the same bit
   * - ``eel_xu_simd``
     - ``SimdSatOnlyClamped``
     - The saturation flag needs the sat bit and a lane at the limit on the
       side of its exact sum
   * - ``eel_xu_reduce``
     - ``ReduceRoundHalfUnit``, ``ReduceUpperRoundHalfUnit``
     - Every lane sum differs from the exact sum of its products and
       accumulator by at most 0x8000, half a unit of the bits kept
   * - ``eel_xu_reduce``
     - ``ReduceAcsSelectsLarger``, ``ReduceHistShift``
     - vacs keeps the larger signed metric of each pair, and HIST moves up by
       exactly two bits, or not at all for other operations
   * - ``eel_xu_final``
     - ``FinalSatOnlyClamped``
     - The saturation flag needs a result lane at the limit on the side of its
       unclamped value
   * - ``eel_xu_final``
     - ``FinalSatEnabled``
     - Only cmpy and lmsmac saturate without the sat bit
   * - ``eel_xu_final``
     - ``FinalHighHalfZero``
     - cmpy, lmsmac and mpyi give zero in bits 63:32
