Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and later a second time against the specification.
Each row gives a failing case that was shown by working it through the plan,
its severity, the fix that the specification now carries, and the test or run
that covers it. "Not yet covered" means that no test in the repository runs the
case yet.

Tests and measurements run under ``make test`` and proofs under ``make
formal``, both in CI. The Murphi models run under ``make model``, and
synthesis and layout under ``make synth`` and ``make pnr``, all outside CI.
``make synth`` fails when a port-to-flop path or an S-stage or R-stage
endpoint is missing, and it reports the slack of each without failing on it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - FIR window loads at a and a+4 of one packet hit one row of one bank in
       nearly every packet. One port is retried, every MAC packet replays, and
       MAC utilization halves.
     - high
     - Two reads of one cycle in one row of a bank are served from one row
       read. The FIR packet shape uses one doubleword load per MAC packet.
     - ``measure_mac_utilization`` on ``k_fir`` (fails on any bank-conflict retry), ``c_bank_row_clash``
   * - 2
     - A store on D0 is performed while the D1 load of the same packet is
       retried by L2. An interrupt abandons the packet, another thread sees the
       store, and the replay stores again. With ERROR the abort is imprecise.
     - high
     - The memory decides both ports together and performs a write only when
       neither request is retried or answered ERROR.
     - ``c_store_beside_miss`` and ``store_l2`` (a store beside an L2 miss
       and beside a load answered ERROR, in both port orders), ``i_store_park``
       (a store beside an L2 miss, abandoned for an interrupt while parked
       and stored once after rte), ``i_irq_park`` (interrupts while threads
       park on a store beside a load of the same TCM bank, whose write the
       memory retries), and the data model's check in every run that no
       write is performed beside a request not answered OK. A packet
       answered ERROR takes its exception and does not park, so the ERROR
       case has no parked packet for an interrupt to abandon. Memory writes
       are not covered by a proof. ``flow_commit`` proves only that
       ``req_ok_e1_o`` is low for a packet whose fault is known in E1, so
       that no store request leaves it (``doc/formal.rst``, Commit
       atomicity).
   * - 3
     - A load and a store to one word in one packet. If the store is served
       first, the replayed load sees the new value and the log depends on
       arbitration.
     - high
     - A read and a write meeting on one bank serve the read and retry the
       write. Two writes of one cycle are performed port 0 first.
     - ``c_load_store_word`` and ``same_word`` in both modes with injected retries
   * - 4
     - The core is reset between the two passes of a memop and the bank stays
       locked. A memop packet with a trap sends its lock-read and never
       unlocks.
     - high
     - The memory shares the core's reset and drops locks and retried accesses.
       A packet with a fault known in E1 sends no request.
     - ``c_memop_trap``, and the ``c_memop_shared`` runs with ``+reset_on_lock``
   * - 5
     - The reserved thread's line rises between the passes of its memop, and
       the handler issues in cycle 13 or 14.
     - high
     - A memop's first pass issues only in the thread's own turn, and its
       write pass exactly four cycles later. The write pass never parks or
       faults, so it does not delay the handler. The reserved thread holds
       its memop first pass in the cycle before its request arrives.
     - ``measure_irq_latency`` on ``i_irq_latency`` (the reserved thread runs memops)
   * - 6
     - The reserved thread's load is retried during the drain before its
       handler, and the refetch of the packet and of the vector adds cycles.
     - high
     - eel_fetch keeps the reserved thread's first vector packet decoded in a
       one-entry buffer.
     - ``measure_irq_latency`` with fetch retries on the vector line and data retries on the reserved thread
   * - 7
     - In dynamic mode the reserved thread borrows a turn, is not ready at its
       own turn, and its issue interval reaches 7 or 8. A loop setup from a
       register stalled decode.
     - high
     - The reserved thread issues only in its own turns. Loop counts from
       registers reach fetch from E2, and only the loop-end packet waits.
       USR and HIST are scoreboard resources.
     - ``sched_resv`` proof, ``measure_reservation_interval`` on ``m_resv``
       in both modes, and ``c_resv_loop_reg`` in both modes, where the
       reserved thread sets up loops from registers and must issue every
       four cycles
   * - 8
     - Two threads increment one word with memops, and the woken thread's
       replay always meets the bank locked again.
     - medium
     - Threads that wait for a bank are served in the order in which they
       began to wait. A memop lock-read is closed in E1 on the banks of the
       waiting threads ahead of it, in both modes, and dynamic mode also
       holds a new memop first pass in S while another thread is woken. The
       reserved thread is never closed.
     - ``c_memop_two_loops`` in both modes with a bound per iteration, the
       ``c_memop_queue_`` cases with the ``lock_wait`` bound, and the
       protocol model runs ``protocol_no_close`` and
       ``protocol_three_no_close``. ``c_memop_shared``,
       ``c_memop_back_to_back`` and ``c_memop_all_threads`` reach the case
       but only have to finish within the cycle watchdog, which a thread
       that is held back for a while still does.
   * - 9
     - A wake arriving between a replay's request and its RETRY answer was
       ignored, and the thread hung.
     - medium
     - A thread records its wake from the cycle its requests leave in E2.
     - Early and late wakes of retried data requests in every run with
       injected data retries and in any run with a bank conflict or L2 miss,
       and spurious wakes in the runs with ``swake`` set (among them seeds 11,
       12 and 13 of every case). The runs of seed 14 and of ``m_fetch_fair``
       inject fetch retries only. ``c_load_burst``, and the lost-wake check of
       the model runs ``protocol`` and ``replay``
   * - 10
     - Single step of a packet whose two ports meet on one bank halted the
       thread after the park, so every step repeated the first pass.
     - medium
     - A stepped packet that parks waits for its wake and replays, and the
       step ends at commit or exception.
     - ``a_step``
   * - 11
     - A one-packet hardware loop in four threads redirects fetch on every
       back edge and needs more lines than the port delivers.
     - medium
     - eel_fetch predicts the back edge at decode and serves a loop-0 body of
       up to two lines from its queue.
     - ``c_loop_lines``, ``loop_threads``, the fetch unit tests ``loop``
       and ``longloop``, which bound the line requests, and the fetch unit
       test ``turns``, which requires a packet in every turn
   * - 12
     - A layout of the whole core is too large for the flow on these machines.
     - medium
     - ``make pnr`` runs unit by unit from one config and SDC. ``eel_regfile``
       is laid out at two threads and 16 registers beside its largest bypass
       port alone, and ``eel_fetch`` at one thread beside its S select and R
       register alone at four threads.
     - ``make synth`` (cells per unit) and ``make pnr``, whose results are
       given in ``doc/synthesis.rst`` (Layout). With the moved port delays
       of row 27 every unit passes, ``eel_regfile`` at two threads and 16
       registers among them. ``eel_fetch`` at one thread passed on the same
       sources before the report's constraint checks and was not laid out
       to the end again.
   * - 13
     - Dynamic mode: a load writes R1 (usable at distance 4), a younger
       packet writes R1 only under a false predicate (distance 2). A
       scoreboard that keeps one ready time per register lets a reader of R1
       issue before the load data exists.
     - high
     - The scoreboard compares a reader against the write masks of every
       older in-flight packet of its thread, and a conditional write counts,
       so the load still holds the reader. The bypass takes the youngest write
       whose condition held.
     - ``c_cond_write_hazard`` in both modes, ``sched_scoreboard`` proof
   * - 14
     - One port answers ERROR and the other RETRY. The packet parks, replays
       and gets the same answers for ever, never reaching its data-abort
       handler.
     - high
     - ERROR on either port beats RETRY on the other. The packet raises the
       data ERROR exception and clears its replay entries.
     - ``c_error_beats_retry`` in both modes with ``error_beats_retry``,
       which requires the exception record in the cycle after the answers,
       the ``flow_commit`` proof (no park with an ERROR), and the replay
       model run ``replay_retry_beats_error``
   * - 15
     - A load answered OK keeps its data in the replay entry, the replay of the
       other load faults, and the handler's first load receives the kept data.
     - high
     - The replay entries of a thread are also cleared when its packet takes
       an exception.
     - ``c_fault_entry_clear``, and the replay model run
       ``replay_entry_kept``
   * - 16
     - A younger packet's request restarts the thread's wake record and drops
       an early wake for the older packet, which then parks for ever.
     - high
     - The wake is recorded per in-flight packet from its E2, and a younger
       request never clears an older packet's record.
     - ``c_load_burst``, ``c_replay_next_load``, and the replay model run
       ``replay_wake_any_request``

Timing and area changes
-----------------------

The registered W decision, the one-level ``.new`` predicates, the pre-decoded
fetch queues and the trace parameter were reviewed in the same way before
their RTL was written. Rows 17 to 21 are the faults found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Dynamic mode. A load issues at cycle 0 and a memop first pass of the
       same thread at 3. The load is retried in W at 5 and the registered park
       appears at 6, when the lock-read leaves in E2. If only stores were
       gated, the bank would be locked with no write-unlock to follow.
     - high
     - Every data request in E2 (load, store, lock-read, write-unlock) is
       gated by its thread's registered decision, a flop-to-port path, and a
       write micro-op is cancelled whenever its first pass is removed.
     - ``c_memop_behind_fault`` (retried, trapping and erroring packets ahead
       of a memop) in both modes, the lock check of ``tb_port_checks`` in every
       run, and the replay model runs ``replay`` and ``replay_gate_writes_only``
   * - 18
     - Interleaved mode. A thread loops on a memop while another is retried on
       the locked bank. If the starvation hold waited for the registered park,
       it would still be off at the owner's next memop turn, and the retried
       thread would starve.
     - high
     - The hold of dynamic mode counts a thread as woken from the cycle its
       wake is recorded for a packet in E3 or W. A thread waits for the bank,
       and closes the lock-reads behind it, from the E2 of its access that
       met the lock, in both modes.
     - ``c_memop_two_loops`` in both modes with a bound per iteration, and the
       protocol model runs ``protocol`` and
       ``protocol_three_interleaved_wait_from_wake``
   * - 19
     - A full decode after the thread select in S adds up to about 2.65 ns
       before wire load.
     - high
     - A shared pre-decoder at queue entry assigns slots, extracts register
       numbers, checks the illegal-packet rules and builds the scheduling
       summary. S holds the scoreboard, the arbitration and a word select, and
       the opcode decode runs in R beside the register read.
     - The S and R rows of the timing table of ``make synth`` in
       ``doc/synthesis.rst``
   * - 20
     - A packet's D0 load is answered OK and its D1 load RETRY. A replay entry
       written a cycle after W takes the next packet's response.
     - high
     - The replay entries are written in W from the same-cycle response, a
       port-to-flop path.
     - ``c_replay_other_thread`` and ``c_replay_next_load`` in both modes, the
       replay model run ``replay_entry_late``, and the replay-entry port path of
       ``make synth``, which fails when the path is missing
   * - 21
     - ``{ if (P1) P0 = cmp.eq(R2,R3); if (P0.new) memw(R4) = R5 }`` with P1
       false and R2 equal to R3. If the ``.new`` value were the raw compare
       result, the store would be performed while P0 keeps its old value.
     - medium
     - The ``.new`` value is the producer's result when the producer is
       enabled and the predicate before the packet otherwise. A predicate
       writer may not itself be conditional on a ``.new`` predicate, and decode
       rejects such a packet.
     - ``c_new_disabled_producer`` and ``c_new_chain_illegal`` in both modes

Layout closure changes
----------------------

The move of the S select and the R packet register into ``eel_fetch``, the
crossing allowances, the per-path unit budgets and the clock uncertainty were
reviewed against the whole specification before their RTL was written. No
functional fault was found in packet removal at the grant, the vector buffer
against the queue head, injected micro-ops, pop against restart, or a mode
change at the grant, and the directed ``c_grant_``, ``a_grant_`` and
``i_grant_`` cases run each of them in both modes. Rows 22 to 26 are the
budget faults that the review found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - ``{ X0: P0 = cmp.eq(R2,R3); D1: if (P0.new) memw(R4) = R5 }`` in E1.
       The operands leave E1 flops in ``eel_regfile``, the compare runs in
       ``eel_xu``, the condition select in ``eel_flow`` and the enable
       returns to ``eel_du``, three crossings where two were allowed. The
       request permission (``eel_du`` address, ``req_ok`` in ``eel_flow``,
       back to ``eel_du``) has the same shape.
     - medium
     - Crossings are counted on each path with an allowance each, and the
       enable and request-permission paths are named in the report of
       ``make synth``. A path that cannot keep its allowances is shortened in
       RTL.
     - ``make synth`` of the current sources, where ``enable_operand`` has
       1134.4 ps of slack against an allowance of 210 ps, and
       ``request_operand`` and ``request_address`` have 1277.3 ps and
       1321.7 ps against 350 ps over five crossings, so no RTL change was
       needed (``doc/synthesis.rst``, Results). ``make pnr`` with the moved
       port delays meets setup and hold at both corners in ``eel_xu`` and
       ``eel_du`` (WC setup +87.9 ps and +131.3 ps). ``eel_flow`` has no
       layout with the moved port delays yet.
   * - 23
     - The ``eel_flow`` enable path took about 280 ps in layout against a
       241 ps budget, about 55 ps of it in its two port buffers. A grant path
       with 90 ps of slack in ``make synth`` passes a rule of 40 ps per
       crossing and misses in layout.
     - medium
     - Each crossing keeps 70 ps (two port buffers and a short wire), and
       the budgets give each crossing 35 ps on either side.
     - ``make synth`` of the current sources, where the grant has 836.2 ps
       of slack against an allowance of 140 ps and the ``enable`` path
       through ``eel_flow`` 1079.0 ps against 140 ps, and ``syn/budget.py`` lists no path short of
       its allowances. ``make pnr`` of ``eel_fetch_issue`` with the moved
       port delays meets setup and hold at both corners (WC setup
       +32.6 ps), and so do ``eel_sched`` (WC setup +59.4 ps) and
       ``eel_flow`` (WC setup +87.1 ps).
   * - 24
     - With a clock uncertainty u in the SDC, the grant path is timed in
       three unit runs, each subtracting u, while ``make synth`` subtracts it
       once. With u = 50 ps the path loses 100 ps. Core transition and load
       applied to every port would also land on internal unit ports.
     - medium
     - The budgets share the period less u (2450 ps), so the delays across
       every boundary add up to it. Transition and load go only to bits wired
       to core ports, and ``syn/budget.py`` fails when the marked bits differ
       from those of the core timing.
     - ``syn/budget.py`` (0 problems on the current sources) and
       ``syn/synth.sh --check-budgets`` on the netlist of the current
       sources, in which every unit meets setup and the hold misses of
       ``eel_ctl`` (32 endpoints that core inputs reach through one or two
       gates) and ``eel_sched`` (its 4 performance outputs, now
       driven from flops against the kept hold budgets) are left to layout,
       which repairs them
       (``doc/synthesis.rst``, Results), and
       ``make synth-unit`` of ``eel_sched`` with the entry micro-op behind a
       wait and without the debug micro-op change (158.1 ps of setup
       slack). ``make pnr`` with the moved port delays meets setup and hold
       at both corners in every unit (``eel_fetch`` on its previous layout).
   * - 25
     - ``eel_fetch`` laid out at two threads has a four-input grant select
       with two queues per grant bit, while the full core has four queues
       and selects among eight sources (the four queue heads, the
       vector-buffer packet and the three micro-ops,
       ``doc/microarchitecture.rst``, R-stage decode), where the review
       counted six inputs. The select that missed by 205.6 ps in
       ``eel_sched`` would pass ``make pnr`` only in its small form.
     - medium
     - The S select, the micro-op builders and the R register are one module
       (``eel_fetch_issue``) that can be laid out alone at four threads
       beside a smaller ``eel_fetch``.
     - ``make pnr`` of ``eel_fetch_issue`` alone at four threads with the
       moved port delays meets setup and hold at both corners (WC +32.6 ps
       of setup), and so does the one-thread ``eel_fetch`` beside it (WC
       +40.5 ps).
   * - 26
     - A per-path limit from a summary input of ``eel_sched`` to a grant
       output adds the ports' input and output delays, which those ports keep
       for their flop paths. A 1300 ps limit with 150 ps and 500 ps port
       delays leaves 650 ps for about 1100 ps of scoreboard and arbitration.
     - medium
     - Every pass-through limit is written with the delays of its two ports
       and the uncertainty included, and ``syn/budget.py`` fails when a
       pass-through pair has no limit or more than one.
     - ``syn/budget.py``, which found each of the 3762 pass-through pairs
       of ``eel_sched`` in the netlist of the closing synthesis (275516
       cells) constrained exactly once. On the current sources it found 119
       added pairs without a limit, which were then given limits, and it
       finds no problem since (``doc/synthesis.rst``, Unit port budgets and
       Results). ``make synth-unit`` of ``eel_sched`` as in row 24. On the
       current netlist the table was written again after the scheduler's
       performance outputs moved to flops, keeping only the limits of pairs
       between which a path still runs. ``make pnr`` of ``eel_sched`` with
       that table meets setup and hold at both corners.

Later faults
------------

Two more faults were found after that review. Row 27 was found in the
constraints that the unit layouts apply after the clock tree, on the grant
net between ``eel_sched`` and ``eel_fetch``, and is checked by ``make pnr``
with the moved port delays, whose report fails a unit without the post-tree
hook. Row 28 is a functional fault, found against the rule that only a
thread's own state and the answers to its own accesses may cost it an own
turn in interleaved mode, and is checked by the per-turn bound of the
``t_turn_`` cases and by ``TurnOwnerIssues`` and ``EntryOwnTurn`` in every
run.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - The net from ``eel_sched.grant_o[0]`` to ``eel_fetch.grant_i[0]`` has
       an output delay of 604 ps and an input delay of 1846 ps, cut for a
       setup uncertainty of 50 ps. After the clock tree each unit was timed
       with 20 ps, so the two units could pass with 2510 ps less the setup
       time between them, where the core allows 2480 ps less the setup time
       and the skew between the two trees. Hold lost the 20 ps the same way.
     - high
     - After the tree the uncertainty drops to the jitter only for paths
       inside a unit. ``syn/post_cts.tcl`` moves every port delay and
       pass-through limit by the dropped terms, so paths through unit ports
       keep the 50 ps and 20 ps their budgets were cut with, 30 ps and 20 ps
       of it as an allowance for the skew between the reference flops of two
       units in the assembled core. ``syn/pnr_report.py`` fails a unit whose
       clock tree log lacks the hook's lines.
     - ``make pnr`` on the moved delays (``doc/synthesis.rst``, Layout),
       which every unit passes (``eel_fetch`` on its previous layout). The timing report of each unit shows the
       moved delays and limits on its port and pass-through paths after the
       tree.
   * - 28
     - Interleaved mode, thread 1 ready in every own turn. An entry micro-op
       of thread 0 selected in thread 1's turn, the reserved thread's entry
       micro-op sent in the turn after its own, the hold of memop first
       passes for the reserved entry, and the hold of every memop first pass
       while another thread is woken each cost thread 1 or thread 0 an own
       turn, against the rule that only a thread's own state and the answers
       to its own accesses may cost it one. The same held for a thread that
       shares no bank with two others that meet on a lock, and for the
       reserved thread whose turn was held for a one-cycle pulse of its own
       line that was then never taken.
     - high
     - In interleaved mode an entry micro-op takes only its own thread's
       turn, and no memop first pass is held in S for another thread. Its
       lock-read is closed in E1 only when it touches a bank for which a
       thread ahead of it in the queue of waiting threads waits. The reserved thread holds its own memop first
       pass in the cycle before its request arrives, which keeps the 12-cycle
       bound with the micro-op in its own turn, and keeps that request until
       its micro-op is sent. Dynamic mode keeps the use of unused turns and
       the hold in S.
     - ``t_turn_entry``, ``t_turn_resv_next``, ``t_turn_resv_hold``,
       ``t_turn_memop_starve``, ``t_turn_memop_bank`` and
       ``t_turn_lock_meet`` (per-turn check ``turn_interval``), the
       ``i_irq_pulse_`` cases (``turn_interval`` and ``owed_entries``),
       ``c_memop_closed_bank`` and the ``c_memop_queue_`` cases for the
       starvation bound, the ``eel_sched``
       unit cases, the assertions ``TurnOwnerIssues``, ``EntryOwnTurn`` and
       ``ResvHeldEntry``, and ``IrqLatency`` in every run.
