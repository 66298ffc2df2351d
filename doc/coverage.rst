Code coverage
=============

Code coverage of the RTL is measured with Verilator over the whole top-level
suite and the unit testbenches, and is run with ``make coverage``.

Measurement
-----------

The core testbench is built with ``--coverage-line`` and ``--coverage-user``
and the two bind modules of ``dv/coverage``. Its C++ main is replaced by
``dv/coverage/tb_main_cov.cpp``, which writes one data file per run next to the
run's commit log, because the runner starts every run in the same folder. The
suite is then run by ``dv/run_tests.py`` with ``--tb-bin``, so the cases,
random programs, injected, reset and measurement runs are exactly those of
``make test-top``. The ISS and the plain memory unit testbench are not
instrumented, so they are taken from the build folder of ``make test``
(``--bin-build``) and built there only if they are missing.

Every unit testbench under ``dv/unit`` is built and run by its own Makefile,
without its lint step (``-o lint``), which ``make test`` runs. The unit
testbenches run after the core suite, up to ``--jobs`` at a time, and share the
jobs among their builds (``JOBS`` of each Makefile).
The coverage script places ``dv/coverage/verilator_shim.py`` first on the path
and passes it as ``VERILATOR``. The shim adds the coverage options and the bind
module of any bound unit in the build, and wraps the binary so that each run
writes its own data file. Lint-only calls pass through unchanged. Lint warnings
are not fatal in coverage builds, because the lint targets report them.

In ``eel_core``, ``eel_alu32``, ``eel_xu_simd``, ``eel_xu_reduce`` and
``eel_xu_final`` the logic that only feeds assertions is placed between
``verilator coverage_off`` and ``coverage_on``, so it counts no points.
``verilator_coverage`` merges every data file into ``merged.dat``. The script
then sums every point over its instances and testbenches, so a point is hit
when any run reached it. Only the files of ``rtl/eel_core.f`` count, grouped
into units by the comments of that file. The line figure counts Verilator's
line points (one per statement block, ``if``, ``else`` and ``case`` item) and
the branch figure counts its branch points (both arms of every ``if`` and
``?:``).

Trace parameter
~~~~~~~~~~~~~~~

The commit trace is measured with ``TRACE = 1``, the value set by the core
testbench and by the unit testbenches of ``flow``, ``irq``, ``du`` and
``regfile``. With ``TRACE = 0`` the trace generate blocks of ``eel_du``,
``eel_regfile`` and ``eel_flow_commit`` reduce to a constant assignment of
zero, which carries no line or branch point, so nothing is excluded for them.
The ``du`` and ``regfile`` unit testbenches also run a ``TRACE = 0`` build and
check that the trace outputs stay zero. ``eel_flow_trace`` is instantiated only
with ``TRACE = 1``.

Targets
~~~~~~~

``make coverage`` exits non-zero unless all of the following hold:

* the total line and branch figures are both at least 90%,
* every cover point of the test plan (``dv/coverage``) was hit. The
  designers' own cover points (``EEL_COVER`` in the RTL) are reported with
  their counts, and one that was never hit is listed as a known issue,
* the core suite and every unit testbench passed,
* every exclusion matches at least one point.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - File in ``build/coverage``
     - Contents
   * - ``report.txt``
     - Figures per unit, exclusions and cover points, as printed
   * - ``missed.txt``
     - Every point that was never hit, as file, line, kind and comment
   * - ``annotated/``
     - Sources annotated by ``verilator_coverage``
   * - ``merged.dat``
     - The merged data
   * - ``suite.log``, ``unit/*.log``
     - Output of the core suite and of each unit testbench

``python3 scripts/coverage.py --report-only`` reports the last data again, and
``--quick`` runs the quick core suite, which never meets the target.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line: a file name (or
``*`` for every RTL file), a Python regular expression and the reason,
separated by a vertical bar with a space on either side. The expression is
searched in the source lines of a
point's block, joined by single spaces, so an exclusion survives edits above
it. Excluded points count neither as hit nor as missed, and an exclusion that
matches no point fails the run.

An exclusion is written only for a point that no test can reach, or that
Verilator cannot count. A reachable point that is missed gets a directed test.

.. list-table::
   :header-rows: 1

   * - File
     - Block
     - Points
     - Reason
   * - every RTL file
     - A case item, if arm or else arm whose only statement is ``return``
     - 19
     - Verilator 5.052 places the counter of such a block after the return, so
       the point never counts even when the block runs. A small module with a
       function whose case items each return a constant shows every item at
       zero while the same function written with assignments counts every
       item. The blocks are arms of the decode functions of
       ``eel_decode_slot`` and ``eel_xu``.
   * - ``eel_decode_slot.sv``
     - Register-form arm of ``dec_alu``
     - 1
     - The arm ends with a return, so its branch counter is placed after the
       return for the same reason. The line point of the same ``if`` shows
       that the arm runs.
   * - ``eel_decode_slot.sv``
     - ``default`` item of the subinstruction case in ``dec_sub``
     - 1
     - The case lists all eight values of the three-bit opcode.
   * - ``eel_fetch.sv``
     - Write into the second queue entry while both entries are full
     - 1
     - A thread is granted decode only while its queue entries and its packet
       in pre-decode hold fewer than two packets, so no packet arrives in a
       cycle that starts with both entries full.
   * - ``eel_flow.sv``
     - ``default`` item of the control register read
     - 1
     - Control register numbers 19 to 31 make the packet illegal in the
       pre-decoder, which clears its slots, and the control port answers
       DECERR for them. No micro-op in E1 carries such a number.
   * - ``eel_regfile.sv``
     - Bodies of ``port_mask`` and ``port_bits``
     - 2
     - Both functions are called only in parameter values of the read port
       instances, so they run during elaboration and never in simulation.

Cover points
------------

The test-plan cover points are SVA cover properties in two bind modules, so the
RTL is not edited for them. ``eel_cover`` is bound into ``eel_core`` and sees
the unit connections there. ``eel_cover_sched`` is bound into ``eel_sched`` and
is therefore also present in the scheduler's unit testbench.

.. list-table::
   :header-rows: 1

   * - Module
     - Points
     - Event
   * - ``eel_cover``
     - ``ModeImm``, ``ModePostIncImm``, ``ModeRegIndex``, ``ModePostIncM``, ``ModeCircular``, ``ModeBitReverse``
     - A memory micro-op of each addressing mode is in R
   * - ``eel_cover``
     - ``LoopBack0``, ``LoopBack1``
     - A packet with a loop-0 or loop-1 back edge is in R
   * - ``eel_cover``
     - ``ExcFetchError``, ``ExcIllegal``, ``ExcTrap``, ``ExcMisaligned``, ``ExcDataError``
     - A packet takes the exception of each cause in W
   * - ``eel_cover``
     - ``InterruptEntry``
     - The trace carries an interrupt entry
   * - ``eel_cover``
     - ``ParkKeptLoad``
     - A packet parks with one port answered OK and the other RETRY, so a load is kept
   * - ``eel_cover``
     - ``ReplayKeptLoad``
     - A packet that parked with a kept load commits
   * - ``eel_cover``
     - ``ParkEarlyWake``
     - A packet parks in the cycle its own thread is woken
   * - ``eel_cover``
     - ``ErrorBeatsRetry``
     - A packet takes the data ERROR exception with ERROR on one port and RETRY on the other
   * - ``eel_cover``
     - ``SameRowMerge``
     - Two reads of one TCM bank and row are both answered OK
   * - ``eel_cover``
     - ``BankConflictReads``
     - Two reads of one TCM bank in different rows, port 0 answered OK and port 1 RETRY
   * - ``eel_cover``
     - ``BankConflictWrite``
     - A read and a write of one TCM bank, the read answered OK and the write RETRY
   * - ``eel_cover``
     - ``MemopLockRead``, ``MemopWriteUnlock``
     - A lock-read and a write-unlock request leave
   * - ``eel_cover_sched``
     - ``HaltedToRunning``, ``RunningToWaiting``, ``RunningToParked``, ``ParkedToRunning``, ``WaitingToRunning``, ``RunningToHalted``, ``ParkedToHalted``, ``WaitingToHalted``
     - Each thread state transition, on any thread
   * - ``eel_cover_sched``
     - ``IssueInterleaved``, ``IssueInterleavedResv``, ``IssueDynamic``, ``IssueDynamicResv``
     - A packet issues in each mode, with and without reservation
   * - ``eel_cover_sched``
     - ``TurnTaken``
     - In dynamic mode one thread issues in two cycles in a row, so it took a turn that was not its own
   * - ``eel_cover_sched``
     - ``ParkedAbandoned``
     - A parked packet is abandoned (``abandon_o``)
   * - ``eel_cover_sched``
     - ``VectorIssued``
     - The scheduler issues an interrupt vector (``vec_issue_o``)
   * - ``eel_cover_sched``
     - ``LockReadClosed``
     - A memop lock-read in E2 is closed by ``eel_du`` and not sent (``lock_closed_i``)
   * - ``eel_cover_sched``
     - ``ClosedJoinsQueue``
     - A closed lock-read of a thread that does not wait for a bank, which joins the queue
   * - ``eel_cover_sched``
     - ``ReplayClosedBehind``
     - The replay of a waiting thread is closed by a thread that began to wait before it
   * - ``eel_cover_sched``
     - ``ClosedSameCycle``
     - A lock-read is closed while no other thread waited when it was in R, so only a request that met a lock in that cycle closed it

The cover points of the RTL (``EEL_COVER``) are reported with these, under the
module that holds them. After the split of ``eel_flow`` and ``eel_sched`` the
interrupt points are in ``eel_flow_commit`` and ``eel_sched_irq``.

Results
-------

On the current sources, with the queue of threads that wait for a bank in
``eel_sched`` and the simulations started from a random initial state,
``make coverage`` in a run of ``.ci/run`` (four jobs on eight cores beside
other runs, 2022 s) gave 814 of 814 line points and 909 of 910 branch points,
and every cover point was hit (42 of the test plan and 13 of the RTL). The
one missed branch point is the age saturation of ``eel_sched`` described
below. The points ``ClosedJoinsQueue``, ``ReplayClosedBehind`` and
``ClosedSameCycle`` of ``eel_cover_sched`` cover the queue. Two arms that the
own-turn rule of interleaved mode had put out of reach of the earlier cases
are reached by the two cases below: the arm of ``eel_sched`` that passes a
cancelled entry micro-op on as the committed wait, and the read of SSR in
``eel_flow`` that forwards the IE bit of an interrupt entry (``irq_fwd``).

Both arms need an entry micro-op in a turn that is not its thread's own. In
interleaved mode every turn now stays with its owner (``EntryOwnTurn`` of
``eel_sched_irq``), so the arms are reached only in dynamic mode, with the
micro-op in a turn whose owner leaves it unused. On the earlier sources such
a micro-op could take another thread's turn in interleaved mode too. Each new
case writes SCHED with dynamic mode from its program, so the runs of both
testbench modes go on in dynamic mode. The hits below were counted on the
coverage build of the core testbench, with only these cases run through
``dv/run_tests.py --tb-bin``. All six runs of each case also pass on the
plain build.

.. list-table::
   :header-rows: 1

   * - Case
     - Arm
     - Runs that reach it
     - Hits per run
   * - ``v_irq_wait_cancel_dynamic``
     - ``eel_sched``, cancel passed on as the committed wait
       (``wait_done_q``)
     - 6 of 6
     - 1
   * - ``i_irq_entry_ssr_next``
     - ``eel_flow``, SSR read from the entry in W (``irq_fwd``)
     - 6 of 6
     - 10

The entry micro-op is selected only while IE is set, and it is cancelled only
when an older packet of its thread clears IE, so it must be selected no later
than the W cycle of that packet. The entry hold of a wait (``entry_wait``)
lets it follow a wait in flight only if its thread was reserved in the cycle
before the selection. A reserved thread issues only in its own turns, so the
packet that clears IE issues in turn x and the wait in turn x+4. While the
reservation holds, the micro-op can take only turn x+4, which the wait takes,
and turn x+5, which is skipped because the wait is then in R (``resv_in_r``).
By the next own turn (x+8) IE is clear. The micro-op can therefore be
selected only in the cycle in which the reservation ends, as the micro-op of
a thread that is no longer reserved, and such a micro-op takes a turn of
another thread only in dynamic mode. Packets issued before the reservation
began can be closer together, but again only in dynamic mode.
``v_irq_wait_cancel`` ends the reservation in interleaved mode and no longer
reaches the arm.

In ``v_irq_wait_cancel_dynamic`` threads 1 and 2 are not started. Thread 3
ends the reservation of thread 0 so that SCHED changes in the cycle after the
wait issues (x+5, turn 1), and line 0 of thread 0 rises one cycle earlier in
each frame, so that in one frame its request arrives in that cycle. The commit
logs of every run match the ISS replay, which also fails a thread that leaves
a wait before a line routed to it rises. With the arm disabled (the condition
``wait_done_q[wdec_i.tid]`` replaced by 0, run with
``scripts/mutants.py trial``), thread 0 leaves the wait without a line, and
both quick runs of the case fail in the ISS replay. The proof ``sched_resv``
(``doc/formal.rst``) checks that the thread is not RUNNING in the cycle after
the arm.

A handler packet that reads a control register is held while the entry
micro-op is in R or E1, so it receives the forwarded SSR only when it issues
exactly three cycles after the micro-op. The reserved thread issues the
handler packet from the vector buffer in its own turn, so the micro-op must
take the turn after the own turn. It does so only when no packet of the thread
other than a write pass issued in the own turn (``ResvEntryNotBehindOwn``),
and only in dynamic mode, when the next thread leaves that turn unused. In
``i_irq_entry_ssr_next`` reserved thread 0 waits with IE set while thread 1 is
not started, and its line rises every 101 cycles, so the wake falls on every
phase of the four turns. A thread woken in turn 1 sends the micro-op at once,
and 10 of the 40 entries of each run forward SSR. The handler clears SSR
before its ``rte``, so a read that missed the forward would return 0 where the
ISS replay gives 1. With the SSR read reduced to ``ssr_q[e1_tid]``
(``scripts/mutants.py trial``), both quick runs fail at the first forwarded
read, which returns 0. In the data of a ``make coverage`` run of ``.ci/run``
on the current RTL, ``i_irq_entry_read`` forwarded ELR in two entries of one
mode-1 run with injection and never forwarded SSR.

The figures below were measured with ``make coverage JOBS=2`` (the build folder
``build``), which runs ``scripts/coverage.py``, on the RTL of commit
``e72e9f1``. Those sources hold the reserved thread's entry micro-op behind its
own wait, the debug micro-op that is never doomed or removed, and the window
and PC accesses refused while a start or step is in ``run_ctl_q``. The case
``v_irq_wait_cancel`` was added for this measurement. The data came from the
four-thread core suite (754 runs of the directed cases, the random programs,
and the injected, reset and measurement runs, which all passed, and four runs
of the known issue ``i_irq_wait_memop``, which stop at ``IrqLatency``) and from
every unit testbench: ``ctl`` (two and four threads), ``decode`` (decoder and
fetch testbenches), ``du`` (with and without trace), ``flow`` (two and four
threads), ``irq``, ``regfile`` (full, small and without trace), ``sched`` (two
and four threads) and ``xu``. The two-thread runs of the core suite are left
out, because the coverage build of the core testbench has four threads. The
unit testbenches ran after the core suite, as many at a time as there were
jobs. The whole run took 738 s with two jobs beside a layout and a synthesis
run. The line and branch figures are the points hit over the points counted,
after exclusions.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points
     - Line
     - Branch points
     - Branch
   * - ctl
     - 78 / 78
     - 100.0%
     - 70 / 70
     - 100.0%
   * - du
     - 53 / 53
     - 100.0%
     - 34 / 34
     - 100.0%
   * - fetch
     - 176 / 176
     - 100.0%
     - 338 / 338
     - 100.0%
   * - flow
     - 123 / 123
     - 100.0%
     - 158 / 158
     - 100.0%
   * - regfile
     - 64 / 64
     - 100.0%
     - 58 / 58
     - 100.0%
   * - sched
     - 108 / 108
     - 100.0%
     - 125 / 126
     - 99.2%
   * - xu
     - 178 / 178
     - 100.0%
     - 82 / 82
     - 100.0%
   * - total
     - 780 / 780
     - 100.0%
     - 865 / 866
     - 99.9%

Both totals meet the target. The package and ``eel_core`` hold no statements
and have no points. ``verilator_coverage`` prints lower figures in its own
summary because it counts every instance and the testbench code separately.

One branch point is missed and is not excluded. It is the arm of
``eel_sched`` that holds the age of an interrupt request at 15
(``irq_age_q``), in the logic that only feeds ``IrqLatency``. The age counts
the cycles in which the reserved thread has a request with IE set, and it
restarts once the entry micro-op has cleared IE in W, five cycles after the
micro-op is sent. Reaching 15 therefore needs a micro-op sent about ten cycles
after the request is seen, which is close to the bound that ``IrqLatency``
checks. No run got there and no directed case was found for it, but the arm
has not been shown to be unreachable either, so it stays in the figure.

On those sources the arm of ``eel_sched`` that passes a cancelled entry
micro-op on as the committed wait was missed by the first run and was reached
by ``v_irq_wait_cancel``. The case ends the reservation from thread 2 so that
SCHED changes in the cycle after the wait issues. The micro-op of the thread,
no longer reserved, could then take the next turn in interleaved mode. Every
one of its six runs reached the arm once. With the arm disabled
(the condition ``wait_done_q[wdec_i.tid]`` replaced by 0), the thread ran on
past the wait and both quick runs of the case failed in the ISS replay.

The else arm in ``eel_fetch_thread`` that is taken when a line being copied
into the loop-start buffer is answered ERROR is reached only by the
``looperr`` test of the fetch testbench. The core suite does not reach it,
because the top-level instruction memory answers ERROR by address and no
program takes a back edge into a line that answers ERROR. The test answers
ERROR to the refetch made by the first back edge of a loop, on the start line
in thread 0 and on the line after it in thread 1. The packet at the failed
line must be presented with ``fetch_err`` at its own address and every other
packet must match the reference walk. After a redirect to the faulting packet,
as the exception would make, the loop must run out with a rebuilt copy, which
is checked by a bound on the requests of the two start lines.

Every cover point of the test plan was hit, the least often
``eel_cover.ExcFetchError`` with 12 hits. Every cover point of the RTL was hit
as well.

.. list-table::
   :header-rows: 1

   * - RTL cover point
     - Hits
   * - ``eel_fetch.FeDecodePassed``
     - 218772
   * - ``eel_fetch.FeFetchPassed``
     - 1026801
   * - ``eel_flow.BranchRedirect``
     - 501277
   * - ``eel_flow.DoomedPacket``
     - 4361
   * - ``eel_flow.LoopBothEnds``
     - 36737
   * - ``eel_flow.NextPcMismatch``
     - 8448
   * - ``eel_flow.RedirectOwed``
     - 61793
   * - ``eel_flow_commit.IrqCancel``
     - 175
   * - ``eel_flow_commit.IrqKeep``
     - 14722
   * - ``eel_flow_commit.ParkEntry``
     - 4335
   * - ``eel_sched.IrqFastIssue``
     - 15113
   * - ``eel_sched_irq.IrqParkEntry``
     - 5110

``eel_flow_commit.IrqCancel`` is aimed at by the case ``i_irq_cancel``, in
which interrupt lines rise at every distance from a packet that clears
STATUS.IE, and by the ``flow`` unit testbench. The report gives the total
over all runs only.

The directed tests added for this measurement are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Points
   * - ``i_irq_entry_read``
     - ELR and SSR read by the first handler packet while the entry is in W
       (``eel_flow``)
   * - ``c_vector_line_faults``
     - Vector lines with a parse field of 11, a packet longer than four words
       and a fetch error (``eel_fetch``)
   * - ``ctl`` unit testbench
     - Reads of the thread CTRL register and of PERF_CLEAR (``eel_ctl``)
   * - ``looperr`` (fetch testbench)
     - ERROR on a line copied into the loop-start buffer
       (``eel_fetch_thread``)
   * - ``v_irq_wait_cancel``
     - A cancelled entry micro-op behind a committed wait, passed on as the
       wait (``eel_sched``)
