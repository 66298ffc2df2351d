Mutation testing
================

The mutation table in ``dv/mutants/table.rst`` holds deliberate bugs that
test the testbenches. Each is planted alone in a copy of the RTL, and none is
ever applied to ``rtl/``. Each row names the test that is expected to notice
its bug. A mutant is killed when that test fails on the mutated copy and
passes on the unmutated one.

Drawing lines
-------------

``scripts/mutants.py draw`` reads every file of ``rtl/eel_core.f`` except
``eel_pkg.sv`` and ``eel_core.sv``. Blank lines, comments, declarations,
assertions and cover statements (including the continuation lines of an
``EEL_ASSERT`` call), instance port connections and ``for`` headers are
skipped. Every other line is classified as follows.

.. list-table::
   :header-rows: 1

   * - Class
     - Lines
   * - control
     - ``if`` and ``case`` headers, numbered case items, lines with ``&&``,
       ``||``, ``==``, ``!=`` or an ordering compare, and assignments to
       control names (valid bits, enables, states, holds, kills, counts,
       pointers and similar)
   * - datapath
     - assignments to other names whose right side holds arithmetic, a
       bitwise operator, a shift or a mux

A line enters the pool of its class only if an operator of that class applies
to it. Each pool is shuffled with
``shuf --random-source=build/mutants/random_<seed>.bin``, where the source is
the concatenation of SHA-256 over ``"<seed>:<block>"`` for blocks 0 to 4095,
and the first lines of each pool are taken, half of the count from the
control pool unless ``--control`` gives another number. The table is the
stored draw. A later draw must use a seed that has not been used, skips the
lines already in the table and only adds rows, numbered on from the highest
row in the table.

.. list-table::
   :header-rows: 1

   * - Seed
     - Command
     - Rows
   * - 1
     - ``python3 scripts/mutants.py draw --count 30 --seed 1``
     - 1 to 30, of which 11, 17, 29 and 30 were later removed
   * - 2
     - ``python3 scripts/mutants.py draw --count 4 --control 1 --seed 2``
     - 29 to 32, one control row and three datapath rows to replace the
       removed ones, of which 30 was later removed
   * - 3
     - ``python3 scripts/mutants.py draw --count 1 --control 0 --seed 3``
     - 33, a datapath row to replace row 30

The operator of a row is taken from the operators of its class that apply to
the line, in the order of the list below, as entry (n - 1) modulo their
number, where n is the row number. Every operator acts on the first place in
the line where it applies.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
     - Classes
   * - negate condition
     - ``if (c)`` becomes ``if (!(c))``
     - control
   * - swap && and ||
     - one ``&&`` becomes ``||`` or the reverse
     - control
   * - swap == and !=
     - one equality becomes an inequality or the reverse
     - control
   * - flip comparison
     - ``<`` becomes ``>=``, ``>`` becomes ``<=``, ``>=`` becomes ``<``
     - control
   * - constant off by one
     - a sized constant, or a plain number outside brackets, moves by one
       within its width
     - both
   * - invert bit
     - ``1'b0``, ``1'b1``, ``'0`` or ``'1`` is inverted
     - both
   * - drop OR term
     - one operand of ``|`` or ``||`` is removed
     - both
   * - swap mux operands
     - ``c ? a : b`` becomes ``c ? b : a``
     - both
   * - swap + and -
     - one binary ``+`` becomes ``-`` or the reverse
     - datapath
   * - force valid to 0
     - the right side of an assignment to a valid bit becomes ``1'b0``
     - control

Tests
-----

A row is run against the unit testbench of its file, as listed below. The
draw takes the testbench named after the file's group in ``rtl/eel_core.f``
or, if there is none, the one whose Makefile names the file. A file without a
unit testbench would be given the top-level cases ``ctlreg``,
``flow``, ``loop_threads``, ``i_irq`` and ``m_resv``, compared against the
ISS. A survivor can later be moved to a directed top-level case.

.. list-table::
   :header-rows: 1

   * - Files
     - Test
   * - ``eel_decode_slot``, ``eel_predecode``, ``eel_decode``,
       ``eel_fetch_thread``, ``eel_fetch``
     - ``make -C dv/unit/decode run``
   * - ``eel_sched``, ``eel_sched_issue``, ``eel_sched_thread``,
       ``eel_sched_irq``
     - ``make -C dv/unit/sched run``
   * - ``eel_bypass``, ``eel_regfile``
     - ``make -C dv/unit/regfile run``
   * - ``eel_alu32``, ``eel_xu``, ``eel_xu_simd``, ``eel_xu_mul``,
       ``eel_xu_reduce``, ``eel_xu_final``
     - ``make -C dv/unit/xu run``
   * - ``eel_agu``, ``eel_du``
     - ``make -C dv/unit/du run``
   * - ``eel_flow``, ``eel_flow_cond``, ``eel_flow_branch``,
       ``eel_flow_commit``, ``eel_flow_trace``
     - ``make -C dv/unit/flow run``
   * - ``eel_ctl``
     - ``make -C dv/unit/ctl run``

Removed rows
------------

A row is identified by its old text. When the RTL moves a line, the row
follows it to its new file and line number. Only a change of text removes a
row, and so does a mutant that no longer builds. The rows below left the table
when the scheduler and the flow unit were split into several files. Their
numbers 29 and 30 were given again to rows of the second draw, so the list
names them by seed. When the S select and the R packet register moved from
``eel_sched`` into ``eel_fetch``, the old text of every row was still found,
so no row left the table and no draw was made.

.. list-table::
   :header-rows: 1

   * - Seed 1 row
     - Old text
     - Reason
   * - 11
     - ``e1_stage.loop_wr = e1_act ? loop_wr : '0;`` in ``eel_flow``
     - Line gone. The loop-write bits now come from ``eel_flow_branch``, and
       the line reads ``outcome.loop_wr``.
   * - 17
     - ``loop_after[{e1_flow.fl.level, 1'b1}] = e1_flow.fl.regcount ? e1_rs :``
       in ``eel_flow``
     - Line gone. The loop setup moved to ``eel_flow_branch`` with new signal
       names.
   * - 29
     - ``loop_upd_d.lc = loop_upd_d.level ? loop_after[LoopLc1] :
       loop_after[LoopLc0];`` in ``eel_flow``
     - Line gone. The statement now reads ``outcome.loop_after`` and is split
       over two lines.
   * - 30
     - ``trace_cr_num = w_q.rte ? CR_STATUS : w_q.cr_num;`` in ``eel_flow``
     - Line gone. The trace mux moved to ``eel_flow_commit`` and reads
       ``w_i``.

Row 31 of the second draw happens to fall on the trace mux of the removed
row 30, in its new place in ``eel_flow_commit``.

Row 30 of the second draw left the table when the reduction stage of
``eel_xu`` was rebuilt around one shared adder per lane. Its old text
``part_o[k] = part_o[k] + round;`` is gone, because the rounding constant now
enters that adder as its third operand. The third draw (seed 3) replaced it
with row 33.

Row 13 differs from the scheduler's current line only in the spacing that
Verible applied, so its old and new text were realigned and the row stays.

The entry micro-op behind a wait in ``eel_sched``, the refused window
accesses in ``eel_ctl`` and the earlier changes since the area run moved the
lines of 18 rows (2, 4 to 6, 8 to 10, 12 to 14, 20 to 22, 26, 27, 29, 31 and
33). Their old text was still found, so only the line column was set to the
current lines, and each row plants the same fault as before. Row 29 names
``if (!rst_ni) begin``, which occurs five times in ``eel_xu``, and its new
line is still the reset of the E3 register ``e3_q``.

The queue of threads that wait for a bank in ``eel_sched`` moved the lines of
rows 2, 8 and 13. Their old text was still found, so only the line column was
set to the current lines. The rows were not run again after this change.

Running
-------

``make mutants`` copies ``rtl/`` once into ``build/mutants/snapshot``, so that
every run sees the same sources, and then runs as many rows in parallel as the
machine has cores (``--jobs``), the top-level rows first. When there are at
least as many rows as jobs, each row builds and runs its cases with one job.
Each row gets its own copy in ``build/mutants/m<nn>/rtl``. The line is found
by its old text, because line numbers drift as the RTL changes, and when the
text occurs more than once the occurrence nearest to the recorded line number
is mutated. A unit testbench is run as ``make -C dv/unit/<unit> -o lint run
ROOT=<copy> BUILD=<folder>``, which builds it from the copy and skips its
lint step. For a top-level row the core testbench is built from the copy with
Verilator and ``dv/run_tests.py`` is given the binary with ``--tb-bin`` and
its own folder with ``--build``. Verilator runs with ``-Wno-fatal`` added,
because a mutant often leaves a signal unused, which is not a build failure
of interest here. ``make`` compiles the verilated C++ through ccache, with the
cache in the build folder, so that a mutant's build recompiles mainly the
files that its change touches.

Every distinct test is also run once on the unmutated snapshot. A mutant
whose test fails on the snapshot as well cannot be counted as killed. While
``rtl/`` still matches the snapshot, these baseline runs use the testbenches
that ``make test`` built in the same build folder (``--build``), and build
them there with the plain Verilator if they are missing.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counted as
   * - killed
     - the test failed, including a cycle watchdog or an assertion of the
       testbench, and its baseline passed
     - killed
   * - survived
     - the test passed
     - survived
   * - time-out
     - the test passed no verdict within 1800 s of wall-clock time
     - survived
   * - no baseline
     - the test failed, but it also fails without the mutant
     - survived
   * - not built
     - the mutated copy did not compile
     - not built
   * - line gone
     - the old text is no longer in the file
     - not built

The script prints one line per row, the run time and the closing line
``N killed, N survived, N not built``, writes the results into the result
column of the table and exits with status 1 if a survivor has no waiver. A
row recorded as equivalent keeps that result while its mutant survives. A
single row can be rerun with ``python3 scripts/mutants.py run --record <number>``.

Results
-------

The first draw (seed 1) gave 30 rows, 15 in control logic and 15 in the
datapath. The first full run of ``make mutants`` took 919 s with six jobs on a
shared eight-core machine, and every baseline passed.

After the scheduler and the flow unit were split, 26 rows were moved to their
new places and four were removed (see above). The second draw (seed 2) brought
the table back to 30 rows, 15 in control logic and 15 in the datapath. Their
tests are spread over the units as follows: 10 rows in ``decode``, 6 in ``xu``,
5 in ``sched``, 5 in ``ctl``, 2 in ``flow`` and 2 in ``du``. The full run of
``make mutants`` with three parallel jobs on this table took 1364 s on a
shared machine, and every baseline passed. After row 4 was treated, a second full
run took 727 s, with every baseline passing again, and exited with status 0.
The run after the area changes took 435 s with two jobs beside layout runs,
and ``python3 dv/mutants/equiv.py`` proved row 9 equivalent again. The next
run, ``make mutants JOBS=2``, was made on the RTL of commit ``e72e9f1`` after
the entry micro-op behind a wait, the kept debug micro-op and the refused
window accesses. It took 480 s with two jobs beside a layout and a synthesis
run, every baseline passed, and ``python3 dv/mutants/equiv.py 9`` proved row 9
equivalent on the changed ``eel_ctl``. ``make mutants`` in the last
``.ci/run`` on the current sources (commit ``2c3046c``, with the own-turn
rule) took 480 s with eight jobs on a shared machine, and every baseline
passed. Row 9 survived again, and ``python3 dv/mutants/equiv.py 9`` proved it
equivalent on the current ``eel_ctl``. The run
prints ``(waived)`` beside row 9 because its waiver column holds the note of
the equivalence.

.. list-table::
   :header-rows: 1

   * - Run
     - Killed
     - Survived
     - Not built
   * - first full run
     - 22
     - 8
     - 0
   * - after the treatment below
     - 27
     - 1 equivalent, 2 waived
     - 0
   * - rows 16, 18, 25, 26 and 27 after the decode moved to the pre-decoder
       and the R decoder
     - 5
     - 0
     - 0
   * - full run after the split and the second draw
     - 28
     - 2 (rows 4 and 9)
     - 0
   * - second full run after the treatment below
     - 29
     - 1 (row 9, equivalent), none waived
     - 0
   * - full run after the area changes of ``eel_ctl`` and ``eel_xu``, with
       row 33 in place of row 30
     - 29
     - 1 (row 9, equivalent, proved again on the new ``eel_ctl``), none
       waived
     - 0
   * - full run on commit ``e72e9f1``, after the entry micro-op behind a
       wait, the kept debug micro-op and the refused window accesses
     - 29
     - 1 (row 9, equivalent, proved again on the changed ``eel_ctl``), none
       waived
     - 0
   * - full run in ``.ci/run`` on the current sources (commit ``2c3046c``)
     - 29
     - 1 (row 9, recorded equivalent, not proved again on the current
       ``eel_ctl``), none waived
     - 0

Survivors
---------

.. list-table::
   :header-rows: 1

   * - Row
     - Mutant
     - Treatment
   * - 4
     - the PC write capture in ``eel_ctl`` is enabled when no PC write is
       pending
     - The mutant passes on the value that ``wr_data`` held one cycle before
       the write was accepted. The master of the core testbench usually sets
       up the PC value a cycle early, so ``ctlreg`` and ``hwloop`` passed on
       the split RTL. ``tb_ctl`` now writes a new PC to every thread and
       compares ``pc_wr_data_o``, so the row runs against it again. Killed.
   * - 9
     - the default of ``wr_ok`` in ``eel_ctl`` is 0
     - Every region that can answer anything but DECERR assigns ``wr_ok``, so
       the default is never used. Proved with eqy (see below).
   * - 12
     - the EMPTY counter of ``eel_ctl`` does not count
     - ``tb_ctl`` now drives random performance events and compares every
       counter, EMPTY included, with its own count. Killed.
   * - 18
     - debug register accesses give a control-register number to general
       registers and M0 to control registers
     - The sched testbench did not check the debug micro-op, so the row was
       first moved to the top-level case ``a_debug_regs``. The micro-op is now
       built by the R decoder of ``eel_fetch``, and ``tb_decode`` checks it.
       Killed.
   * - 23, 24
     - the memop immediate gains bit 5, and the memop OR drops its operand,
       in ``eel_du``
     - ``tb_du`` reports ``TB FAIL`` but exits with 0, so its ``make run``
       passes. The script now treats a ``TB FAIL`` line as a failure. Killed.
   * - 27
     - the decode round-robin pointer of ``eel_fetch`` stays on the thread
       that was just taken
     - Results do not change, only the order in which waiting threads are
       decoded. The assertion ``FeDecodeFair`` of ``eel_fetch`` now bounds
       that order and fails every multi-thread run of ``tb_fetch``. Killed.

Row 11 of the first draw was waived until it was removed. An inactive E1
packet never commits, and the loop registers and the trace take ``loop_wr``
only on commit.

Equivalence
-----------

``python3 dv/mutants/equiv.py`` proves the equivalent rows with ``eqy``. It
plants the mutant in a copy of ``rtl/``, as ``run`` does, and compares the
named module of the copy with the same module of ``rtl/``. Each partition is
proved with the ``sat`` strategy by temporal induction, to a depth of 10, and
the script exits with status 1 unless every partition is proved.

.. list-table::
   :header-rows: 1

   * - Row
     - Module
     - Nets left out of matching
     - Result
   * - 9
     - ``eel_ctl``
     - ``wr_ok``, ``wr_known``
     - equivalent, 452 partitions proved in 45 s on commit ``e72e9f1``
       (316 partitions in 118 s on the sources of the area run)

The two nets are left out so that the write response is compared as a whole
rather than through the changed default. The same setup applied to row 10
fails on the partition of ``wr_resp``, which shows that the proof can fail.
