Formal proofs
=============

Three properties are proved with SymbiYosys on the units that own them,
together with the request flag of ``eel_ctl`` that the reservation bound rests
on. Each harness instantiates one unit with two threads, leaves every input
free that the unit does not get from a proven source, and adds auxiliary
registers (a cycle count, shadow stage copies, reference state) so that every
assertion is one expression. The RTL is read with ``SYNTHESIS`` defined, which
leaves out its concurrent SVA. The same properties are written as concurrent
SVA in the RTL and run in the Verilator tests.

``make formal`` runs ``formal/run.sh``, which writes each proof to
``build/formal/<name>`` (``FORMAL_BUILD``), runs as many proofs at a time as
the machine has cores (``FORMAL_JOBS``) and prints one line per proof. Any
result other than PASS, including a timeout or an undecided induction, fails
the run.
``formal/run.sh --faults`` plants each fault of its list in a copy of the RTL
under ``build/formal/faults`` and expects the proof named with it to fail.

Scheduler harness
-----------------

``formal/eel_sched_fv.sv`` drives every input of ``eel_sched`` freely,
within the assumptions listed below, and derives what each packet in the
pipeline must be from the scheduler's grant alone. eel_fetch is not part of the
proof. Its side of the S/R partition is replaced by free head-valid bits and
scheduling summaries, and by the harness's own record of the packet that the
grant places in R.

.. list-table::
   :header-rows: 1

   * - Input
     - Driven as
   * - ``head_valid_i``, ``head_sum_i``
     - free per thread, any summary
   * - ``vec_ready_i``, ``vec_sum_i``
     - free, any summary
   * - ``redirect_i``, ``wake_i``, ``dmem_req_i``, ``run_ctl_i``, ``sched_cfg_i``
     - free
   * - ``irq_next_i``, ``irq_ie_i``, ``dbg_i``
     - free
   * - ``irq_req_i``
     - free line, valid bit equal to ``irq_next_i`` of the last cycle (low in
       the first cycle after reset)
   * - ``lock_closed_i``
     - free per port while E2 holds a memop first pass, low otherwise
   * - ``wdec_i``
     - constrained to the packet that left W in the last cycle
   * - ``rst_ni``
     - low in the first cycle only

The R-stage record is registered from ``grant_o``. It holds the thread, the
kind (write, entry or debug micro-op) and the summary of the granted packet:
the summary of the queue head or of the vector buffer, the ``is_wait`` bit of
the first pass in E3 for a write micro-op, ``dbg_summary`` of ``eel_pkg`` for a
debug micro-op and no summary for an entry micro-op. Every stage after R is a
shadow copy of this record. The harness asserts that the grant is consistent
with what eel_fetch can build from it:

* at most one of ``head``, ``vec``, ``write``, ``dbg`` and ``irq`` is set,
* ``head[t]`` is set only with ``head_valid_i[t]`` and names thread t,
* ``vec`` is set only with ``vec_ready_i`` and names the reserved thread under
  a reservation that is enabled and unchanged since the last cycle, because
  eel_fetch registers its ready bit from the last cycle's reservation,
* ``write`` is set exactly when a live first pass of a memop is in E3, and
  names its thread,
* ``dbg`` names the halted thread of a valid debug request, and ``irq`` names
  an existing thread for which ``irq_req_o`` shows a valid request, and whose
  request of ``eel_ctl`` is valid with IE set or whose request ``eel_sched``
  keeps for a held turn (``irq_owed``), whatever IE,
* a queue head or vector packet is granted only to a RUNNING thread that
  exists, and in interleaved mode only in its own turn.

It also asserts that the scheduler's own R summary (``r_sum_q``), stage flags
and E1 and E2 write masks match the record. Both proofs below share these
assertions. In simulation, eel_fetch checks the grant it receives with
``FePopValid``, ``FeVecPopReady``, ``FeVecReserved``, ``FeVecFresh``,
``FiOneGrant``, ``FiHeadThread``, ``FiDebugThread`` and ``FiEntryLine``.

Reservation bound
-----------------

In both modes, a reserved thread that is eligible issues in its own turn, so
it issues at least once in every four eligible cycles, and it issues nothing
outside its own turn. The reserved turn is never given to another thread. With
two threads, turns 2 and 3 belong to no thread.

The reserved thread is eligible in a cycle when all of the following hold:

* it is RUNNING with a valid head, which is ``vec_ready_i`` in the cycles in
  which the scheduler takes the vector buffer in place of the queue head,
* no redirect and no park or exception decision names it,
* no halt is pending and it is not single-stepping,
* no packet of it with ``is_wait`` is in flight or waiting for its decision,
* no interrupt is pending or kept for it and no entry micro-op of it is in
  flight,
* it is not its own turn with a memop at its head and IE set while its own
  request arrives in the next cycle,
* the scheduling configuration has not changed in this or the three previous
  cycles.

The last rule is needed because a packet issued under the previous
configuration, in a turn that was not its own, may still be within distance 4
and hold the first own turn. Interrupt cycles are left to the interrupt
latency check.

The memop rule leaves out the own turn that the entry hold of
``eel_sched_irq`` takes from a memop first pass, and only because the
thread's entry micro-op then follows. In other turns the hold costs the
thread nothing, so those cycles still count. Because each cycle is judged
one cycle later, the rule is written on the arrival of the thread's own request
and not on ``irq_next_i``, on which ``eel_sched`` holds. A flag raised without
the thread's own request, for example by a line routed to another thread, is
then a missed own turn. The proof therefore needs the flag to be the valid bit
of the next cycle's request, which is assumed here and proved on ``eel_ctl``
(Request flag). Without that assumption the proof fails on exactly such a
flag.

A left-out turn that issues nothing must be followed by the thread's entry
micro-op, granted by the next own turn, unless one of these comes first: a
park or exception decision of the thread, a pending halt, a step, or a change
of the reservation. The request may drop and IE may be cleared in the
meantime, because both inputs are free. The cycles in which ``eel_sched`` keeps the
request (``irq_owed``) are left out like a pending request, so the harness
also asserts that a kept request rises only in the cycle after the thread's
own request arrived, two cycles after its own turn, and lasts at most three
cycles. A kept request therefore leaves out no more of the thread's
cycles than one entry takes.

The harness counts consecutive eligible cycles without an issue and asserts
that the count stays below 4. An issue is a packet of the thread in the R-stage
record one cycle later, which includes the write micro-op of a memop and
excludes an entry micro-op. The harness also asserts that an eligible cycle in
the thread's own turn issues.
In simulation, ``eel_sched`` checks the same rules with ``ResvBound``,
``ResvEligibleIssues``, ``ResvNotForeignTurn`` and ``ResvTurnKept``. Their
memop rule leaves out the own turn in which ``entry_hold`` holds the first
pass, and ``ResvHeldEntry`` asserts that the entry micro-op follows it by the
next own turn, with the same exceptions as the proof.

The same proof asserts the thread state after a committed wait, other than
on the first pass of a memop. In the next cycle the thread is not RUNNING
when no entry micro-op of it was in the shadow stages with the decision, and
it is RUNNING when one was, because the entry then finishes the wait. If that
micro-op is then cancelled, the thread is not RUNNING in the cycle after the
cancel is seen.

Scoreboard
----------

For every packet that enters R and every older packet of the same thread that
is still in flight, a read of a register, predicate, USR, HIST or control
register that the older packet writes must be at least the writer's distance
away: t - p >= 2 for ``wr_short`` and ``pwr_short``, and t - p >= 4 for
``wr_long``, ``pwr_long``, ``usr_wr``, ``hist_wr`` and ``cr_wr``, where t and
p are the issue cycles. Write masks include conditional writes, so a
conditional short writer never hides an older long one. A packet with a store
or memop must also be at least 3 cycles behind every older packet of its
thread.

The shadow stages carry the thread, the issue cycle and the write masks, and
lose entries by the rules of the stage control section: a redirect removes R
and E1 except write and entry micro-ops, and the registered park or exception
decision removes R to W in the cycle it is seen. The harness also keeps the
packet that left W in the last cycle, which the decision names. It asserts that
``pipe_o`` matches the shadow stages and that the scheduler's copy of the
decided packet (valid, thread, wait) matches the harness. Write, entry and
debug micro-ops are checked like granted queue heads. In simulation,
``eel_sched`` keeps its own shadow of the stages after R and checks it with
``ShadowPipe``, ``ShortResultDistance``, ``LongResultDistance`` and
``StoreAfterOlder``.

Commit atomicity
----------------

The register-file proof compares ``eel_regfile`` at eight general registers
with a reference register file in the harness. When the W packet commits, the
reference writes exactly the enabled lanes (E2 slot, flow and base lanes and
the late XU and load lanes), the predicates, USR and HIST. Otherwise it keeps
every value. Every general register, M0, M1, CS0, CS1, predicate, OVF and HIST
of both threads must equal the reference in every cycle.

The flow proof checks the decision of ``eel_flow`` on its own:

* commit, park and exc are mutually exclusive, and exactly one is set with
  ``wdec_o.valid``,
* a packet with a fetch error, an illegal packet, a trap or a misaligned
  access (tracked by the harness from R and E1), or with ERROR or RETRY on
  either port, never commits,
* park is set only with a RETRY, and never with an ERROR on either port,
* ``req_ok_e1_o`` is low for a valid E1 packet with any of these early faults,
  so no store request leaves from such a packet,
* a thread with no packet in W, or whose W packet parks, keeps PC, SA0, LC0,
  SA1, LC1, ELR, SSR, CAUSE, EVB and STATUS.IE (PC may change only by a
  control port write), and an exception changes neither the loop registers
  nor EVB,
* a SCHED write follows a commit,
* ``wdec_q_o`` equals ``wdec_o`` of the previous cycle,
* a thread whose park or exception is on ``wdec_q_o`` gets no decision in
  that cycle, when the harness removes its packets from every stage as
  ``eel_sched`` does.

In simulation, ``GprWriteEnable``, ``PredCommit``, ``UsrCommit`` and
``HistCommit`` in ``eel_regfile`` and ``WdecExclusive``, ``CommitClean``,
``ParkOnRetry`` and ``NoRequestOnFault`` in ``eel_flow`` and ``CtrlOnEvent``,
``PcOnEvent``, ``ParkKeepsCtrl``, ``ExcKeepsLoop``, ``WdecRegistered`` and
``NoDecisionAfterKill`` in ``eel_flow_commit`` check commit atomicity.

Memory writes are performed by the memory only under the port contract. The
core guarantees that no request leaves from a packet whose fault is known in
E1, and the scheduler rule proved above keeps every store behind the W stage
of all older packets of its thread.

Request flag
------------

``formal/eel_ctl_fv.sv`` drives every input of ``eel_ctl`` freely and asserts
that, for every thread, the valid bit of ``irq_req_o`` equals ``irq_next_o``
of the last cycle, and that ``irq_next_o`` is low for a thread that does not
exist. A flag is thus never raised without a request of its own thread in
the next cycle.
The assertions of ``eel_sched``, ``TurnOwnerIssues`` included, take the flag
as it comes, and in simulation only the ``eel_ctl`` unit testbench compares it
with the routed lines.

Assumptions
-----------

Each assumption is a guarantee of another unit or of the decoder.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
   * - register file, flow
     - ``wdec`` is valid only for the packet in W and names its thread, with
       exactly one outcome (proved on ``eel_flow``).
   * - scheduler
     - The registered decision is valid only for the packet that was in W,
       and not removed, in the previous cycle, names its thread and has
       exactly one outcome.
   * - scheduler
     - ``is_wait`` of the registered decision is set only on a commit of a
       packet that holds a wait.
   * - scheduler
     - The valid bit of each thread's request equals ``irq_next_i`` of the
       last cycle (proved on ``eel_ctl``).
   * - register file, flow
     - ``pipe_i`` advances one stage per cycle and can only lose packets.
   * - flow
     - In the cycle after a park or exception in W, ``pipe_i`` holds no
       packet of that thread.
   * - register file
     - A W packet writes each register, predicate and HIST at most once, never
       both sets and writes USR, names no odd pair, and a flow result never
       shares a slot with an enabled slot lane. Base lanes are never pairs.
       No slot enables both its early lane and its late lane. Base, XU and
       load lanes name R0 to R31 only, and no lane writes M0 to CS1 as a pair.
   * - register file
     - In the cycle after a park or exception of a thread (``wdec_q``), no
       stage of ``pipe_i`` holds a packet of that thread.

Results
-------

All proofs use ``NUM_THREADS`` = 2. The register file uses ``NUM_GPRS`` = 8.
The figures below were taken on the RTL of commit ``c444694``, which holds the
own turns of interleaved mode, the entry holds of ``eel_sched_irq`` and the
memop hold that counts only a thread whose access met another thread's lock.
Run times are wall times of ``make formal JOBS=2``, which runs two proofs at a
time, on a development machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Kind
     - Run time
     - Result
   * - ``sched_resv``
     - smtbmc yices
     - k-induction, depth 12
     - 44 s
     - pass
   * - ``sched_scoreboard``
     - abc pdr
     - unbounded
     - 158 s
     - pass
   * - ``regfile_commit``
     - smtbmc bitwuzla
     - k-induction, depth 8
     - 127 s
     - pass
   * - ``flow_commit``
     - smtbmc yices
     - k-induction, depth 6
     - 8 s
     - pass
   * - ``ctl_irq_next``
     - smtbmc yices
     - k-induction, depth 8
     - 4 s
     - pass

The register-file depth is 8 because the first W packet after reset is in
step 5, so a shallower base case would never see a commit. The request-flag
depth is 8 because a line is pending only after a write of IRQ_ENABLE over the
control port, which a base case of four steps does not reach.

``formal/run.sh --faults``, which ``make`` has no target for, was run on the
same sources. Every planted fault below makes its proof fail.

.. list-table::
   :header-rows: 1

   * - Proof
     - File
     - Planted fault
     - Failing assertion
   * - ``sched_resv``
     - ``eel_sched_issue.sv``
     - ``steal_ok`` ignores the reservation, so the reserved turn is stolen
       in dynamic mode
     - a packet of another thread in R in the reserved turn
   * - ``sched_resv``
     - ``eel_sched.sv``
     - the vector buffer's ready bit is used after a change of the reserved
       thread
     - a vector grant under a reservation changed since the last cycle
   * - ``sched_resv``
     - ``eel_sched.sv``
     - a committed wait moves the thread to WAITING with an entry micro-op
       behind it
     - a thread not RUNNING after a wait with an entry micro-op in flight
   * - ``sched_resv``
     - ``eel_sched_irq.sv``
     - the reserved thread's entry hold follows the request flag of any
       thread, so a request of another thread holds its memop first pass
     - an eligible own turn without an issue, with only the other thread's
       request arriving in the next cycle
   * - ``sched_resv``
     - ``eel_sched_irq.sv``
     - the entry hold keeps no request for the held turn
     - a held own turn with no entry micro-op by the next own turn, IE
       having been cleared after the held turn
   * - ``sched_scoreboard``
     - ``eel_sched_issue.sv``
     - the E2 stage is left out of the hazard check
     - a distance-4 read at distance 3
   * - ``regfile_commit``
     - ``eel_regfile.sv``
     - predicate writes ignore ``commit``
     - a predicate differs from the reference
   * - ``flow_commit``
     - ``eel_flow_commit.sv``
     - a RETRY no longer blocks commit
     - a commit with RETRY on a port
   * - ``ctl_irq_next``
     - ``eel_ctl.sv``
     - ``irq_next_o`` ignores the target of a line, so a line routed to one
       thread raises every thread's flag
     - a flag without a request of its thread in the next cycle

The scoreboard proof covers exactly the writes that packets declare in their
masks. An interrupt entry micro-op declares none, although eel_flow writes
ELR, SSR, CAUSE and STATUS when it reaches W, so reads of those registers
behind an entry are outside this proof.
