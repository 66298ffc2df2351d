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
without its lint step (``-o lint``), which ``make test`` runs.
The coverage script places ``dv/coverage/verilator_shim.py`` first on the path
and passes it as ``VERILATOR``. The shim adds the coverage options and the bind
module of any bound unit in the build, and wraps the binary so that each run
writes its own data file. Lint-only calls pass through unchanged. Lint warnings
are not fatal in coverage builds, because the lint targets report them.

``verilator_coverage`` merges every data file into ``merged.dat``. The script
then sums every point over its instances and testbenches, so a point is hit
when any run reached it. Only the files of ``rtl/eel_core.f`` count, grouped
into units by the comments of that file. The line figure counts Verilator's
line points (one per statement block, ``if``, ``else`` and ``case`` item) and
the branch figure counts its branch points (both arms of every ``if`` and
``?:``).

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
separated by `` | ``. The expression is searched in the source lines of a
point's block, joined by single spaces, so an exclusion survives edits above
it. Excluded points count neither as hit nor as missed, and an exclusion that
matches no point fails the run.

.. list-table::
   :header-rows: 1

   * - File
     - Pattern
     - Points
     - Reason
   * - every RTL file
     - a case item, if arm or else arm whose only statement is ``return``
     - 20
     - Verilator 5.052 places the counter of such a block after the return, so
       the point never counts even when the block runs. A small module with a
       function whose case items each return a constant shows every item at
       zero while the same function written with assignments counts every
       item. The blocks are arms of the decode functions of
       ``eel_decode_slot``, ``eel_xu``, ``eel_xu_final`` and ``eel_ctl``.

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

The cover points of the RTL (``EEL_COVER``) are reported with these and must
be hit as well.

Results
-------

The table gives the last complete run of ``make coverage``: the full core
suite and the unit testbenches of ``ctl``, ``decode``, ``du``, ``flow``,
``irq``, ``regfile``, ``sched`` and ``xu``. The line and branch figures are the
points hit over the points counted, after exclusions.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points
     - Line
     - Branch points
     - Branch
   * - ctl
     - 69 / 71
     - 97.2%
     - 66 / 66
     - 100.0%
   * - du
     - 53 / 53
     - 100.0%
     - 34 / 34
     - 100.0%
   * - fetch
     - 152 / 153
     - 99.3%
     - 268 / 274
     - 97.8%
   * - flow
     - 118 / 119
     - 99.2%
     - 142 / 146
     - 97.3%
   * - regfile
     - 60 / 60
     - 100.0%
     - 56 / 56
     - 100.0%
   * - sched
     - 89 / 89
     - 100.0%
     - 114 / 114
     - 100.0%
   * - xu
     - 153 / 153
     - 100.0%
     - 95 / 95
     - 100.0%
   * - total
     - 694 / 698
     - 99.4%
     - 775 / 785
     - 98.7%

Every cover point of the test plan was hit. Of the designers' own cover
points, ``eel_flow.IrqCancel`` (an interrupt entry micro-op that reaches W after
STATUS.IE was cleared) was never hit, because no test clears IE while an
interrupt is on its way.

Both totals meet the target. The package and ``eel_core`` hold no statements
and have no points. ``verilator_coverage`` prints lower figures in its own
summary because it counts every instance and the testbench code separately.

Every test-plan cover point was hit except ``InterruptEntry`` and
``VectorIssued``, and every RTL cover point except the interrupt points of
``eel_flow`` (``IrqKeep``, ``IrqCancel``) and ``eel_sched``
(``IrqFastIssue``). The core testbench of that run did not yet drive
``irq_i``, and no unit testbench in it raised an interrupt. Most points missed in ``fetch``
belong to the interrupt vector buffer for the same reason. Those in ``ctl``
are PERF_CLEAR (never written or read), a write to an unmapped address, a read
of the write-only CTRL register and a halt request in the control unit
testbench. ``eel_sched`` and ``eel_flow`` changed while that run was built, so
their missed points were not mapped to source lines.

The run failed its targets on the missed cover points, on the ``a_debug_regs``
case and the interrupt latency measurement of the core suite, and on the
``flow`` unit testbench.
