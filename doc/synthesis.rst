Synthesis and layout
====================

The core is synthesized for ASAP7 with the OpenROAD flow scripts, whose flow
must be found in ``$FLOW_HOME``. One configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) serve three runs, each started from
the repository root and run outside CI:

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Output
   * - ``make synth``
     - Synthesis of the full core (``NUM_THREADS`` = 4, ``NUM_GPRS`` = 32) and
       static timing at the slow corner
     - ``build/synth``
   * - ``make synth-unit UNIT=... PARAMS="..."``
     - The same for one unit alone
     - ``build/synth-UNIT``
   * - ``make pnr``
     - Layout of every unit alone, with the stock flow from floorplan to the
       final report
     - ``build/pnr``
   * - ``make gatesim``
     - Top-level tests on the netlist of ``make synth``
     - ``build/gate``

The core's ``TRACE`` parameter stays at its default of 0 in every run, so the
commit trace and the logic that feeds only it are not built.

Synthesis
---------

``syn/synth.sh`` runs the flow's synthesis step, times the netlist with
OpenSTA at the slow corner (SS, 0.63 V, 100 C, NLDM, RVT) and calls
``syn/report.py``, which prints the summary and writes it to
``build/synth/summary.txt``. A second argument ``--timing-only`` times the
netlist already in the output folder again without synthesizing it, and
``--check-budgets`` times each unit of it alone (under Unit port budgets). The
full core took 17 minutes to synthesize and 3 minutes to time, the pairs of
every unit included, in the last run.

The sources are the files of ``rtl/eel_core.f``. The slang front end defines
``SYNTHESIS``, so every assertion is removed. The hierarchy is kept
(``SYNTH_HIERARCHICAL`` with a keep size of 0) so that cells can be counted per
unit, which also blocks optimization across unit boundaries. The register file
is built from flops, and ``SYNTH_MEMORY_MAX_BITS`` is raised to 8192 to allow
it. No adder map is used, and the flow's Kogge-Stone carry map applies.

Timing is run on the synthesized netlist with ideal clocks and no wire load,
before any buffering or sizing by OpenROAD, so the numbers are an early
estimate.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - ``clk_i`` period
     - 2500 ps
     - 400 MHz target
   * - Clock uncertainty for setup, before the clock tree
     - 50 ps
     - 20 ps of clock jitter and 30 ps for the skew of a clock tree that is
       not yet built.
   * - Clock uncertainty for hold, before the clock tree
     - 20 ps
     - The skew estimate alone, because jitter moves the launching and the
       capturing edge of a hold check together.
   * - Clock uncertainty after clock tree synthesis, unit layout
     - 20 ps setup, 0 ps hold, and the port delays moved by 30 ps later and
       20 ps earlier
     - Inside the unit the tree exists and its skew is timed with propagated
       clocks, so only the jitter is left. A path through a unit port keeps
       the full 50 ps and 20 ps, because its other end is in a unit whose tree
       was built apart. ``syn/post_cts.tcl`` sets both in layout.
   * - Core input transition
     - 40 ps
     - A core input is taken to be driven by a flop or buffer of the memory
       system or the SoC over a short wire. It is set on every core input
       except ``clk_i``.
   * - Core output load
     - 4 fF
     - A short wire and the input of the receiving block. It is set on every
       core output.
   * - Core input delay, max
     - 1000 ps
     - 40% of the period, the port budget of the architecture. Data and fetch
       responses, the response codes and the AXI inputs come from flops of the
       memory system near the end of its own cycle.
   * - Core input delay, min
     - 0 ps
     - The memory flops are assumed to switch at the clock edge with no credit
       for their clock-to-output delay, which is the worst case for hold.
   * - Core output delay, max
     - 1000 ps
     - 40% of the period is left to the receiver.
   * - Core output delay, min
     - 0 ps
     - The receiving flops are taken to need no hold time.
   * - Input to output, max
     - 0 ps
     - No input port may reach an output port in the same cycle.
       ``set_max_delay`` of 0 ps from every input except ``rst_ni`` to every
       output is below any input delay, so every such path fails.

``rst_ni`` is an asynchronous reset that drives only the asynchronous clear of
the flops, and the SoC releases it synchronously. It has the input delays of
the other inputs. Before layout its net is not buffered, so ``rst_ni`` is a
false path in the timing of ``make synth``. Layout sets ``EEL_LAYOUT``, which
drops the false path, and recovery and removal are checked from placement on.

The input transition and the output load belong to the core ports. A unit
synthesized or laid out alone gets them only on the bits that are wired to a
core port, never on a port that faces another unit. The input-to-output limit
applies to the full core only.

Unit port budgets
~~~~~~~~~~~~~~~~~

A unit synthesized or laid out alone takes its port budgets from the timing
of the full core in ``make synth``, so that a path that crosses units has the
same period in the unit runs as in the core. The budgets are generated by
``syn/budget.py`` into ``syn/budgets.tcl``, which ``syn/constraint.sdc`` reads
for every design other than ``eel_core``. The table is regenerated and
checked after a change of the sources or of the constraints:

.. code-block:: text

   make synth
   python3 syn/budget.py build/synth --write syn/budgets.tcl
   syn/synth.sh build/synth --check-budgets

With ``--keep syn/budgets.tcl`` the generator keeps the delays and limits of
the earlier table for every port bit whose constant state did not change, so
that units already laid out keep their budgets. A new port whose other side
kept its delay takes the rest of the cycle, so that the two still add up.
The table of the current sources was written this way, and added only the
ports of the closed banks and the kept request of ``eel_sched`` and
``eel_du``.

``make synth`` writes what the generator needs: the timing of every unit port
bit (``sta_boundary.tsv``) and the pass-through pairs of every unit instance
(``pairs/``). For the pairs, ``syn/synth.sh`` links each unit alone from a
copy of the core netlist (``syn/unit_netlist.py`` gives its modules plain
names, because OpenSTA cannot link a module with an escaped name) and runs
``syn/units.tcl``, which finds every input bit that reaches an output bit
through logic alone and times the longest and the shortest path of each pair
with no input transition or load. ``eel_xu`` takes the budgets of X0 and
``eel_du`` those of D0.

Each unit run charges the full setup uncertainty, while the core charges it
once per path. The budgets therefore share the period less the setup
uncertainty, 2450 ps, and the output delay of a driving port and the input
delay of every port that it drives add up to 2450 ps. Their minimum delays
add up to the hold uncertainty of 20 ps.

The units add up to the core as follows. A path from a flop of unit A to a
flop of unit B is allowed ``2500 - 50 - O`` ps in A, where ``O`` is the output
delay of its port, and ``2500 - 50 - I`` ps less the setup time in B, where
``I`` is the input delay. With ``O + I = 2450`` the two parts add up to
2450 ps less the setup time, the period less the jitter and a 30 ps allowance
for the difference between the insertion delays of the two units' trees in
the assembled core. For hold, A must hold its output ``20 - m_A`` ps past the
edge and B must add ``20 + t_hold - m_B`` ps, so with ``m_A + m_B = 20`` the
two parts add up to the hold time and a 20 ps allowance for the same
difference the other way round. Each unit is timed against the clock at one
of its own flops (the reference pin below), so the allowances cover the
difference between the two reference flops. Passing units therefore give a
core that meets setup and hold at both corners, provided that the tree of
the assembled core keeps the reference flops of any two units within 30 ps
for setup and 20 ps for hold. A pass-through limit is charged the same
uncertainty once, so a path through several units keeps one allowance per
crossing.

After its clock tree a unit is timed with propagated clocks, so its paths
from flop to flop need only the jitter. ``syn/post_cts.tcl`` therefore sets
the uncertainty to 20 ps for setup and 0 ps for hold, and moves every port
delay by the dropped terms, 30 ps later for the maximum and 20 ps earlier for
the minimum, and every pass-through limit by the same 30 ps and 20 ps. Each
unit's share of a path through its ports is then what it was before the tree,
and the sums above hold in every stage and in the sign-off.

The net between two units is split on its worst path. The pin that drives
it gives the latest arrival ``a`` and the earliest required time over both
transitions, and their difference ``s`` is the slack of a path that arrives
as late and continues as long as any path through the net. Each unit crossing
of that path keeps 70 ps of slack, 35 ps on either side of the boundary, for
the output buffer, the short wire and the input buffer that the netlist of
``make synth`` does not have. The rest of the slack is shared equally among
the ``k + 1`` segments of the path, the parts of it in one unit each, so a
short segment between two ports gets as much room for the wires and the
placement that ``make synth`` does not model as a long one. With ``j``
crossings up to and including this one and ``k`` in all, the input delay is

.. code-block:: text

   a + 35 (2j - 1) + j (s - 70 k) / (k + 1)

The crossings before the net are counted on the worst path that arrives at its
driver. Those after it are found by following the pass-through pair whose
output explains the required time of the net to within 15 ps, net by net.
When ``s`` is below ``70 k`` the slack is shared equally among the crossings,
and ``syn/budget.py`` lists the path as short of its allowances. For hold the
input delay is the earliest arrival less half of the hold slack, and the
output delay is 20 ps less that, so each side keeps half of the hold slack.

A path from an input bit to an output bit of one unit through logic alone is
a pass-through pair. It is constrained from its own worst path instead of
from the delays of its two ports, which the worst paths of other pairs and
flops set. That path is the latest arrival at the input, the pair's delay
and the earliest required time at the output, placed on the period by the
rule above with the crossings on both sides, and the pair gets what lies
between its two boundaries. Each pair has a ``set_max_delay`` and a
``set_min_delay`` from its input bit to its output bit. OpenSTA adds the input
delay to the arrival and takes the output delay and the uncertainty from such
a limit, so both limits are written with the delays of the two ports and the
uncertainty included. A limit of 1300 ps between ports of 150 ps and 500 ps
would leave the logic only 600 ps. The minimum lets the pair give up half of
the hold slack of its shortest path. Paths from a port to a flop and from a
flop to a port keep the delays of their port.

A bit wired to a core port keeps the core's delays (1000 ps and 0 ps), and
only such bits get the input transition or the output load. A bit that is
tied off or left open in the core carries no path there (for example the
trace bits with ``TRACE`` at 0 and the upper halves of the DU base lanes), so
the paths from or to it are false paths. The other bits each have their own
pair of delays.

In the core one balanced clock tree reaches every flop, so the two ends of a
path between units see the same insertion delay, and budgets taken with an
ideal clock hold. A unit laid out alone builds a tree of its own. In layout
(``EEL_LAYOUT``) its port delays are therefore given with ``-reference_pin``
at the clock pin of one of its flops, the first by name, so that at every
corner the port is timed against the clock as it reaches the unit's flops.
Before the tree is built the clock is ideal and the reference changes
nothing. The unit's own clock skew, 25 ps or less in the units laid out, is
the error of this model. A unit without flops (``eel_bypass``) builds no tree,
and its port delays refer to its clock port ``clk_i``.

``syn/budget.py`` reads the written table back and fails when:

* a port bit of a budgeted instance has no delay pair, or more than one,
* the bits given the transition or load, or the bits taken as tied off,
  differ from those that the core timing marks,
* a pass-through pair has no limit, or more than one, a false path counting
  as one,
* a limit names a pair of bits between which no path runs,
* the delays across a boundary between two budgeted instances do not add up
  to 2450 ps and 20 ps.

``syn/synth.sh build/synth --check-budgets`` then times every budgeted unit
alone, linked from the netlist of ``make synth``, with its budgets, and fails
when a unit misses setup or hold. In layout a unit without budgets is an
error, and ``make synth-unit`` warns and uses the core's delays.

The table below is printed by ``syn/budget.py build/synth --rst`` from the
netlist of the closing synthesis (275516 cells), timed again with
``syn/synth.sh build/synth --timing-only``. It counts the port bits without
``clk_i``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port bits
     - Wired to core ports
     - Pass-through pairs
     - Limits
   * - ``eel_fetch``
     - 2624
     - 167
     - 3410
     - 1052
   * - ``eel_sched``
     - 1059
     - 5
     - 3762
     - 3003
   * - ``eel_regfile``
     - 3325
     - 1
     - 0
     - 0
   * - ``eel_xu``
     - 627
     - 1
     - 555
     - 169
   * - ``eel_du``
     - 984
     - 172
     - 797
     - 365
   * - ``eel_flow``
     - 4836
     - 937
     - 1247
     - 1113
   * - ``eel_ctl``
     - 476
     - 139
     - 0
     - 0
   * - ``eel_fetch_issue``
     - 2945
     - 1
     - 0
     - 0
   * - ``eel_bypass``
     - 2490
     - 1
     - 6816
     - 6260

Report
~~~~~~

``syn/report.py`` prints the cells per unit against the budgets of the
architecture plan, the latches and combinational loops, the setup slack, the
worst setup path of every stage, of every stage and unit, the three
port-to-flop paths, the paths across units and the input-to-output paths.
Cells are standard cells
after mapping, counted for each instance below the top together with its
submodules, so a unit may be split into any number of modules. The stage of a
path is the stage in which its logic runs, found from the name of the end
register.

The run fails when the flow or the timing run fails, or when:

* a report or section is missing, or a line of the endpoint table cannot be
  read,
* an instance below the top is not a known unit, or a unit has no cells,
* a latch or a combinational loop is found,
* the full core has no S-stage or R-stage endpoint,
* a port-to-flop path or a path across units is not found,
* an input reaches an output in the same cycle.

Negative slack of the other paths is printed and does not fail the run.

.. list-table::
   :header-rows: 1

   * - Port-to-flop path
     - From
     - To
   * - Load data to the E1 operands
     - ``dmem_rsp_i`` data
     - ``opnd_o`` of ``eel_regfile``
   * - Retry code to the commit enables
     - ``dmem_rsp_i`` code
     - ``value_q`` of ``eel_regfile``
   * - Response code to the DU replay entries
     - ``dmem_rsp_i`` code
     - ``done_q`` and ``kept_q`` of ``eel_du``

A path across units is the worst path through the unit ports below, in that
order. Its crossings are counted on the path itself as the changes of unit
between its cells, glue cells of the top left out, and it must keep 70 ps of
slack for each of them.

.. list-table::
   :header-rows: 1

   * - Path
     - Through
   * - ``grant``
     - An input of ``eel_sched`` driven by ``eel_fetch``, then an input of
       ``eel_fetch`` driven by ``eel_sched``
   * - ``enable``
     - ``en_e1_o`` of ``eel_flow``
   * - ``enable_operand``
     - ``opnd_o`` of ``eel_regfile``, then ``en_e1_o`` of ``eel_flow``
   * - ``request``
     - ``req_ok_e1_o`` of ``eel_flow``
   * - ``request_operand``
     - ``opnd_o`` of ``eel_regfile``, ``misalign_e1_o`` of either DU, then
       ``req_ok_e1_o``
   * - ``request_address``
     - ``opnd_i`` of either DU, ``misalign_e1_o`` of either DU, then
       ``req_ok_e1_o``

Results
~~~~~~~

The figures are from ``make synth`` of the current sources with the
constraints above, with the trace off. No latch and no combinational loop is
found, no path runs from an input port to an output port, and every endpoint
meets the 2.5 ns clock at the slow corner. The worst path is the fetch
request address, from the line window pointer ``hd_q`` of a fetch thread
through the request arbiter of ``eel_fetch`` to ``imem_req_o``, with 13.6 ps.
``eel_fetch`` did not change, and the same path had 39.1 ps, 25.8 ps, 13.1 ps
and 77.9 ps in runs on earlier sources, and -5.2 ps in two runs on the
sources one and two scheduler changes before the current ones, so it follows
the spread of synthesis between runs. The sources before the S select and
the R packet register moved into ``eel_fetch`` missed by 0.3 ps on the same
outputs, when the request address was a mux on the encoded thread number. It
is now an and-or over the one-hot fetch grant.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Worst setup slack
     - 13.6 ps
   * - Failing endpoints
     - 0 of 24064
   * - Input-to-output paths
     - 0

Two units are over their cell budgets. ``eel_fetch`` holds four thread
front ends of about 12000 cells each, with six 128-bit lines, the loop start
lines and 32-bit loop arithmetic per thread, about 27000 cells of packet
queues (nine pre-decoded packets of 478 bits, each queue entry with its own
``seq_pc`` and ``next_pc``), and the S select with the R packet register,
which came from ``eel_sched``. ``eel_flow`` holds about 3000 flops, of which
the running and the committed loop registers take 1024 and the PC, ELR, SSR
and CAUSE of the four threads 512. Cell counts of units that did not change
move by up to a few hundred cells between runs. ``eel_fetch``, with no change
of its own, had 85884 cells in the run of the sources before the own-turn
rule, 90198 and 93132 in the two runs after it, after the scheduler began to
read the head-valid and memop bits of its queues, 86553 in the two runs of
the sources just before the current ones, and 86013 in the run of the
current sources. The cause was not analysed. The run of the current sources
took 1851 s of synthesis and 3244 s in all, on a machine shared with layouts
and simulations.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Budget
   * - ``eel_fetch``
     - 86013
     - 30000
   * - ``eel_sched``
     - 5175
     - 10000
   * - ``eel_regfile``
     - 96304
     - 110000
   * - ``eel_xu`` X0
     - 23251
     - 28000
   * - ``eel_xu`` X1
     - 23205
     - 28000
   * - ``eel_du`` D0
     - 8182
     - 9000
   * - ``eel_du`` D1
     - 8103
     - 9000
   * - ``eel_flow``
     - 21610
     - 15000
   * - ``eel_ctl``
     - 7487
     - 8000
   * - Total
     - 279332
     - 240000

The table gives the worst setup path of every stage in the units that set
it. The stage is the one in which the logic runs, found from the name of the
end register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Slack (ps)
     - End register
   * - S
     - ``eel_sched``
     - 583.2
     - ``pipe_o`` (stage valid of R, from the routed interrupt request of
       ``eel_ctl``)
   * - R
     - ``eel_regfile``
     - 601.7
     - ``opnd_o`` (load data from a port)
   * - R
     - ``eel_flow``
     - 1197.5
     - ``e1_pkt_q`` (from the R register through the R decoder)
   * - R
     - ``eel_xu`` X1
     - 1803.1
     - ``e1_q`` (from the R register through the R decoder)
   * - E1
     - ``eel_flow``
     - 718.5
     - ``owed_pc_q``
   * - E1
     - ``eel_xu`` X0
     - 799.7
     - ``e2_q``
   * - E1
     - ``eel_du`` D0
     - 1012.5
     - ``access_e2_q`` (from the request permission of ``eel_flow``)
   * - E2
     - ``eel_xu`` X0 and X1
     - 1165.8
     - ``e3_q``
   * - E3
     - ``eel_sched``
     - 1319.7
     - ``wake_w_q`` (from ``dmem_wake_i``)
   * - W
     - ``eel_du`` D1
     - 756.9
     - ``done_q`` (response code)
   * - W
     - ``eel_regfile``
     - 726.4
     - ``value_q`` (commit enable)
   * - Other
     - ``eel_fetch``
     - 186.3
     - ``head_q`` (from the interrupt lines of ``eel_ctl``)
   * - Other
     - ``eel_ctl``
     - 677.3
     - ``irq_cfg_q`` (AXI address)
   * - Output
     - ``eel_fetch``
     - 13.6
     - ``imem_req_o`` (from the line window pointer ``hd_q``)

.. list-table::
   :header-rows: 1

   * - Port-to-flop path
     - Slack (ps)
   * - Load data to the E1 operands
     - 601.7
   * - Retry code to the commit enables
     - 726.4
   * - Response code to the DU replay entries
     - 756.9

Every path across units keeps its allowances. The grant runs from the
summary flops of ``eel_fetch`` through the ``eel_sched`` hazard check and
arbitration back into the ``eel_fetch`` select, two crossings, with 666.1 ps
to spare. Before the move it ran from the scheduling configuration in
``eel_ctl`` through five crossings and was 86.5 ps short. The worst path
through the E1 slot enables starts at the E1 micro-op register of a DU, whose
compare enable selects the ``.new`` source in ``eel_flow``, and not at the
operand flops of ``eel_regfile``. The request permission is qualified by the
misalignment of both DUs, and a DU qualifies its misalignment with its own
slot enable, so the worst path through ``req_ok_e1_o`` runs through the
enable of one DU into the misalignment of the other and crosses four or five
boundaries. ``syn/budget.py`` lists no path short of its allowances.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Crossings
     - Allowance (ps)
     - Units in order
   * - ``grant``
     - 806.1
     - 2
     - 140
     - ``eel_fetch``, ``eel_sched``, ``eel_fetch``
   * - ``enable``
     - 1079.0
     - 2
     - 140
     - ``eel_du`` D0, ``eel_flow``, ``eel_du`` D0
   * - ``enable_operand``
     - 1134.4
     - 3
     - 210
     - ``eel_regfile``, ``eel_xu`` X0, ``eel_flow``, ``eel_du`` D0
   * - ``request``
     - 1166.5
     - 4
     - 280
     - ``eel_du`` D0, ``eel_flow``, ``eel_du`` D0, ``eel_flow``, ``eel_du`` D0
   * - ``request_operand``
     - 1222.0
     - 5
     - 350
     - ``eel_regfile``, ``eel_xu`` X0, ``eel_flow``, ``eel_du`` D0,
       ``eel_flow``, ``eel_du`` D0
   * - ``request_address``
     - 1266.4
     - 5
     - 350
     - ``eel_regfile``, ``eel_du`` D0, ``eel_flow``, ``eel_du`` D0,
       ``eel_flow``, ``eel_du`` D0

The budget table was generated from the run of the sources before the
interrupt entry changes of ``eel_flow`` and ``eel_sched``, and every unit was
laid out with it. On the final netlist ``syn/budget.py --check`` found 53
problems, all of them port bits whose constant state had changed: the cause
bits of the registered W decision (``wdec_q_o`` of ``eel_flow``, ``wdec_i``
of ``eel_sched``), which ``eel_sched`` now reads, and two bits of the R
packet (296 now live, 306 now constant) between ``eel_fetch``, ``eel_flow``
and ``eel_regfile``. The table was written again with ``--keep``, which takes
the delays and limits of those bits from the final timing and keeps every
other entry, so the units that had been laid out keep their budgets. The
check then finds no problem and no path short of its allowances.

On the netlist of the current sources, with the own-turn rule of
``eel_sched``, the check found 119 problems, all of them pass-through pairs of
``eel_sched`` without a limit: the new inputs (``irq_next_i`` from
``eel_ctl``, ``dmem_req_i``) and the head-valid and summary bits that the
rule reads now reach ``grant_o`` and ``abandon_o``. The table was written
again with ``--keep``, which gives a pair that the earlier table has no limit
for the limit of the new timing, moved by the difference between the kept
and the new delays of its two ports, because a limit includes both. Only
lines were added to the table, and the check then finds no problem and no
path short of its allowances.

The scheduler's performance outputs (``perf_issue_o``, ``perf_issue_tid_o``,
``perf_empty_o``) then moved to flops, so no path runs through the unit to
them any more, and on the netlist of the current sources the check found
1038 problems, all of them kept limits of ``eel_sched`` to those outputs that
name no path. ``--keep`` now keeps of an earlier limit only the pairs
between which the new timing records a path. Written again this way, the
table lost 782 lines, all of them limits of ``eel_sched`` to the performance
outputs, and gained none, and the check finds no problem and no path short of
its allowances.

Each budgeted unit was timed alone with its budgets on the netlist of the
current sources (``syn/synth.sh build/synth --check-budgets``), and
``syn/budget.py --check`` finds no problem in the table and no path short of
its allowances. Setup fails in ``eel_sched`` alone, on three bits of
``grant_o`` from ``irq_next_i``, by up to 59.9 ps. The same paths met their
limits by 76.3 ps on the netlist of the sources two scheduler changes before,
whose logic on them differs by one more load on the selected thread. The
cause was not analysed. The layout of ``eel_sched`` is timed on these paths
under Layout, Results. Hold fails in ``eel_ctl``, on the 32 endpoints ``irq_raw_q`` that
``irq_i`` reaches through one or two gates, by up to 32.5 ps. The 0 ps
minimum input delay and the 20 ps hold uncertainty fail them in the full
core as well, and layout adds the hold buffers. It also fails in
``eel_sched`` on five outputs, the performance outputs among them, by up to
37.7 ps: they leave flops through one inverter (80.3 ps), against the
minimum output delay kept from the table in which they were driven through
logic. The layout of ``eel_sched`` repairs them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup slack (ps)
     - Hold slack (ps)
     - Failing
     - Worst setup path
   * - ``eel_fetch``
     - 18.0
     - 2.2
     - 0
     - ``hd_q`` to ``imem_req_o`` (core output)
   * - ``eel_sched``
     - -59.9
     - -37.7
     - 3 (setup), 5 (hold)
     - ``irq_next_i`` to ``grant_o``
   * - ``eel_regfile``
     - 226.7
     - 15.0
     - 0
     - ``ld_w_i`` to ``opnd_o``
   * - ``eel_xu``
     - 291.5
     - 20.1
     - 0
     - ``opnd_i`` to ``cmp_e1_o``
   * - ``eel_du``
     - 171.9
     - 5.0
     - 0
     - ``req_ok_e1_i`` to ``access_e2_q``
   * - ``eel_flow``
     - 127.5
     - 25.3
     - 0
     - ``pipe_i`` to ``redirect_pc_q``
   * - ``eel_ctl``
     - 207.7
     - -32.5
     - 32 (hold)
     - ``irq_enable_q`` to ``irq_next_o``
   * - ``eel_fetch_issue``
     - 187.0
     - 14.5
     - 0
     - ``grant_i`` to the R packet register
   * - ``eel_bypass``
     - 79.5
     - 68.8
     - 0
     - ``w_i`` to ``value_o``

``make synth-unit UNIT=eel_sched`` synthesizes the scheduler alone and times
it with the same budgets. With the entry micro-op behind a wait and without
the debug micro-op change it met them with 158.1 ps of setup slack on 391
endpoints, the worst path running from a stage thread number to ``pipe_o``.
It was not run on the final sources, whose ``eel_sched`` is timed in the
table above.
Before the move the same run missed by 39.8 ps on 34 outputs, from
``head_pkt_i`` to ``vec_issue_o``. ``make synth-unit`` of the other units has
not been run with the current budgets.

History
~~~~~~~

The clock was closed in two attempts on the restructured core. Before the
restructure, the second of two attempts on the original structure left the
figures of the first row. The first attempt on the restructured core failed on
the pop of the thread select, which restarted a thread behind its
interrupt handler packet in the same cycle and so reached the line window and
in-flight tracking of ``eel_fetch``, and on the issue events reaching the
counters of ``eel_ctl``. The restart now follows one cycle after the pop, and
the issue events are registered before the counters.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst setup slack (ps)
     - Failing endpoints
     - Cells
   * - Original structure, second attempt
     - -964.9
     - 5622 of 32987
     - 368040
   * - Restructured core, first attempt
     - -463.1
     - 4251 of 23353
     - 292833
   * - Restructured core, second attempt
     - +72.6
     - 0 of 23391
     - 289706
   * - After the area changes of ``eel_ctl`` and ``eel_xu``
     - +72.6
     - 0 of 23329
     - 279297
   * - After the SCHED read at distance 4 and the clear of the cycle counter
     - +72.6
     - 0 of 23329
     - 279498
   * - With the clock uncertainty, input transition and output load
     - -0.3
     - 10 of 23329
     - 279498

Layout
------

``make pnr`` lays out each unit alone with the stock flow, from synthesis of
the unit through floorplan, placement, clock tree, global and detailed
routing, fill and the final report with extracted parasitics. The full core is
far past what the router handles on the design machines, so layout runs unit
by unit from one configuration and one constraint file. ``PNR_UNITS`` selects
units, for example ``make pnr PNR_UNITS=eel_du``, and ``PNR_CORES`` the
threads of each run (2 by default). Each unit runs with ``EEL_LAYOUT=1``, and
its results are placed in ``build/pnr/{results,reports,logs}/asap7/UNIT/base``.
``PNR_STAGE`` stops the flow after an earlier stage: ``grt`` after global
routing, and ``synth`` or ``floorplan`` to check the set-up of a unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells after synthesis of the unit
   * - ``eel_regfile``
     - ``NUM_THREADS`` = 2, ``NUM_GPRS`` = 16
     - 64621
   * - ``eel_bypass``
     - ``NUM_GPRS`` = 32, ``NUM_LANES`` = 6, ``NUM_PAIRS`` = 4,
       ``FIXED_MASK`` = 0, ``FIXED_BITS`` = 0
     - 3347
   * - ``eel_xu``
     - ``SLOT`` = 0
     - 23371
   * - ``eel_du``
     - ``PORT`` = 0
     - 7913
   * - ``eel_fetch``
     - ``NUM_THREADS`` = 1
     - 35158 (in the full core at four threads 90198 in ``make synth`` of
       the current sources, 84563 in the run with the interrupt entry
       changes, whose netlist had 275577 cells)
   * - ``eel_sched``, ``eel_flow``, ``eel_ctl``
     - ``NUM_THREADS`` = 4
     - 5008, 21118, 6851
   * - ``eel_fetch_issue``
     - None, always four threads
     - 3185

Two units are laid out at a reduced size, because the router cannot finish
them here at full size. ``eel_regfile`` holds 22 ``eel_bypass`` instances,
one for each operand port and CS read, and that bypass logic takes 46000 to
55000 cells at every size, because it shrinks with neither the threads nor
the registers. No size of the unit comes below 46000 cells, so the smallest
size that meets the current budgets is laid out, two threads and 16
registers (with 8 registers the unit synthesizes larger and misses by
35 ps). Beside it, the largest bypass port is laid out alone at full size as
a nested unit (below). ``eel_fetch`` is laid out at one thread, at which it
builds one front end and one packet queue, and the S select and R packet
register that it holds are laid out alone at four threads in
``eel_fetch_issue``. One thread is a size for this layout only, which the
core does not support.

The floorplan is sized for 50% utilization and placement aims at a density of
0.60. ``eel_sched`` is sized for 20% utilization. That was set when it had
2809 ports, more than the edge of a die for 50% utilization holds at the
default spacing of two tracks, and is kept for its 1060 ports on 460 um2 of
cells. ``eel_flow`` and ``eel_fetch`` place their pins one track apart
instead. ``eel_fetch_issue`` has 2946 ports on 511 um2 of
cells. The edge of a die for 50% utilization has about 2840 tracks on M4 and
M5, too few even one track apart, so its pins are placed one track apart on a
die for 25% utilization, whose edge has 3935 tracks. ``eel_bypass`` has 2491
ports on 333 um2 of cells, more than the 2330 tracks of a die for 50%
utilization, and its pins are placed one track apart on a die for 25%
utilization as well, whose edge has 3210 tracks. Both corners are defined
(``CORNERS`` = WC BC, the SS and FF libraries), and the flow repairs setup
and hold against both, aiming 20 ps past zero (``SETUP_SLACK_MARGIN`` and
``HOLD_SLACK_MARGIN``) because detailed routing and the extracted parasitics
take some slack back after the last repair.

``eel_regfile`` is placed on a die for 35% utilization at a density of 0.50.
At 50% and 0.60 its detailed routing still had 15376 violations after three
passes. The edge of the 35% die (145.9 um square, about 12150 tracks) holds
its 3326 port bits at the default spacing of two tracks. A layout with pins
one track apart and the common repair ended with 2 router violations, 24 slew
violations and -17.0 ps of setup at WC from ``xu_w_i[116]``, the late W lane
enable of X0, to ``opnd_o[69]``. Its setup repair therefore aims 60 ps past
zero, and its buffering leaves 20% of the slew and capacitance limits spare
(``SLEW_MARGIN`` and ``CAP_MARGIN``). The ports take the unit budgets of ``syn/budgets.tcl``, and
reset is timed, so recovery and removal are checked once the reset net has
been buffered in placement. The flow copies the constraints only when it
synthesizes a unit, so ``syn/config.mk`` makes a newer budget table start the
unit's layout again from synthesis.

Two nested units are laid out alone with budgets of their own:

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Contents
   * - ``eel_fetch_issue``
     - ``u_fetch.u_issue``
     - The S select and the R packet register of ``eel_fetch``
   * - ``eel_bypass``
     - ``u_regfile.g_slot[0].g_opnd[0].g_half[0].g_port.u_bypass``
     - The bypass of the low half of operand a of slot 0, with no fixed id
       bits

The boundary of a nested unit is a unit crossing with the same allowance of
70 ps. A net that enters ``eel_fetch`` and goes on to ``eel_fetch_issue``
crosses both boundaries, and its worst path may run elsewhere in
``eel_fetch``, so the ports of a nested unit are timed from the cells across
its boundary, the loads inside it for an input and those outside for an
output. The latest arrival and the earliest required time of those loads give
``a`` and ``s``. The crossings ``j`` and ``k`` are counted on the worst path
through them, one for every boundary of a top-level unit and of the nested
unit itself that the path passes, where ``j`` ends where the path enters the
unit for an input and where it leaves for an output. The boundaries of other
nested units are not counted, as the blocks of the top-level units count
none, so the budgets of one nested unit do not change when another is added.
The input delay follows the rule of the unit port budgets. For hold the
input delay is the earliest arrival at those loads less half of their hold
slack. ``syn/synth.sh`` writes this timing to ``sta_nested_boundary.tsv``
and finds the pass-through pairs of the nested units with those of the other
units.

``eel_fetch_issue`` has no pass-through pair, because its inputs end and its
outputs start at the R register. ``eel_bypass`` has no flop, and every path
through it is a pass-through pair, from the id, the register array and the
stage lanes to ``value_o``. A pair of a nested unit is placed on the period
like the pair of a top-level unit, with the latest arrival at its input bit,
its own delay and the earliest required time at its output bit. The crossings
before it are those of its input bit up to its boundary, and those after it
are the output boundary and the crossings that follow it on the worst path
through the output bit.

The six bypass ports with no fixed id bits, operand a of every slot and
operand b of the D slots, are the largest (3154 cells each in the closing
synthesis). Their worst paths have the same slack in the core, 662.4 ps from
the load data of ``dmem_rsp_i`` into ``opnd_o``, so the first of them sets
the budgets. The worst R-stage path of the core, 577.2 ps, runs through the
low-half ports of the other b and c operands (3082 cells), whose ids are
limited to R0 to R31. Timed alone on the closing netlist with its budgets
(``--check-budgets``), the chosen port meets them with 179.2 ps of setup and
89.8 ps of hold slack. Synthesized alone with the parameters of the table
above, ``eel_bypass`` has 3347 cells, with a mix of cells that differs from
that of the instance in the core. The parameters of the other two port sizes
also give more cells alone (3157 against 3082 and 2055 against 2041), and
without ``NUM_PAIRS`` the unit has 3600 cells, so the parameters, the
``reg_id_t`` masks included, reach the flow. Before its layout,
``eel_bypass`` was taken through floorplan (``make pnr PNR_UNITS=eel_bypass
PNR_STAGE=floorplan``), where its setup slack was 79.9 ps and its hold slack
-5.9 ps, before the hold repair that the flow makes after global routing. Its
layout is given under Results below.

The block of ``eel_fetch`` in the budget table does not count the boundary
of ``eel_fetch_issue``, nor does the block of ``eel_regfile`` count that of
``eel_bypass``, so the blocks of a nested unit and of the unit that holds it
are not the two sides of one boundary. The check that the delays across a
boundary add up to 2450 ps and 20 ps is therefore not made for a nested
unit, whose other side is the rest of the holding unit with no budgets of
its own. The other checks of ``syn/budget.py`` and the unit timing of
``--check-budgets`` include both nested units. A layout of ``eel_fetch`` or
``eel_regfile`` that holds its nested unit as a block would need its own
budgets built again with that boundary counted.

The clock uncertainty keeps its skew estimate until the clock tree is built.
``syn/post_cts.tcl``, which the flow runs at the end of clock tree synthesis
(``POST_CTS_TCL``) before it writes ``4_cts.sdc``, then sets the setup
uncertainty to the jitter alone (20 ps) and the hold uncertainty to 0, and
the later stages read them from that file. The timing repair of the clock
tree stage runs before the hook, so it would see the skew estimate and the
pass-through limits below without their latency. It is skipped in layout
(``SKIP_CTS_REPAIR_TIMING``), and setup and hold are repaired after global
routing against the final constraints. The hook also moves the port delays
and the pass-through limits by the dropped terms (see Unit port budgets above), so
that only the paths inside the unit get the skew estimate back, and
``syn/pnr_report.py`` fails a unit whose clock tree log lacks the hook's
three lines.

With a propagated clock OpenSTA adds the insertion delay of the reference
flop to the arrival at every input, but a ``set_max_delay`` or
``set_min_delay`` gets no clock latency at its output. The hook therefore
applies the pass-through limits again, raised by the insertion delay of the
reference flop (its latest arrival for the maximum and its earliest for the
minimum). ``eel_bypass`` has no flop and no tree, so its limits are not
raised. Before this was done, a run of ``eel_flow`` with the per-path
budgets entered the repair of the clock tree stage 128.7 ps short on
``en_e1_o[1]`` (the 20 ps repair margin included), a pass-through limit that
had 89.8 ps of slack after placement, and it was stopped there. Timed on the
clock tree database of ``eel_du``, the hook raised the limits by 106.4 ps and
the limit from ``en_e1_i`` to ``misalign_e1_o`` went from 84.2 ps to 220.6 ps
of slack, 30 ps of it from the smaller uncertainty.

``syn/pnr_report.py`` checks every unit and prints one line per unit and
corner. The flow's own final report gives the worst corner only, so the script
also loads the final database with its extracted parasitics
(``6_final.odb``, ``6_final.spef``) through the flow's ``run`` target and
times each corner on its own, with OpenSTA on one thread. It takes the worst path of each corner and
check, then lists only the endpoints at or below zero slack, because listing
every endpoint of a unit with thousands of pass-through limits
(``eel_bypass``) took longer than its layout. It names up to five failing
paths per corner and check. A unit fails when:

* a stage log is missing or left as ``.tmp.log`` (a failed stage), or a final
  result is missing,
* a section of ``6_finish.rpt`` is missing or holds a line that cannot be
  read, or the route log, route metrics or ``5_route_drc.rpt`` are missing,
* the detailed router reports a DRC violation, or a net is not routed,
* slew, capacitance or fanout limits are violated,
* setup or hold slack is negative at either corner,
* the worst setup or hold slack of the corner run differs from the final
  report by more than 1 ps,
* the corner run did not time on exactly one thread,
* a library read for WC is not an SS library, or one read for BC is not an
  FF library,
* the timed database holds a clock other than the one of
  ``syn/constraint.sdc``, or that clock has another period or source port,
* an input or output other than ``clk_i`` lacks a minimum or a maximum delay
  against that clock, on either edge,
* ``check_setup`` reports anything, such as an unconstrained endpoint, an
  unclocked flop, a combinational loop or a port without a delay,
* a driver has no parasitics from ``6_final.spef``, other than an input port
  or a cell output that drives nothing (such as the dummy loads that the clock
  tree adds),
* the flow's copy of the constraints (``1_2_yosys.sdc``) differs from
  ``syn/constraint.sdc``.

The clock is taken from the ``create_clock`` line of ``syn/constraint.sdc`` and
the variable that it names, and the report fails when either cannot be read or
the period is not the 2500 ps (400 MHz) of the requirements.
The port delays are checked on the constraints that the corner run writes
back from the loaded database with ``write_sdc``, because OpenSTA returns no
port delay to Tcl. A check that prints no result fails the unit like a failed
check. On ``eel_bypass`` the checks add about 1 s to a corner run of about
20 s, and on the clock tree database of ``eel_regfile`` about 1.3 s, because
``check_setup`` reuses the arrival times that the corner timing needs anyway.

The corner timing runs on one thread because with one thread per core it
missed pass-through paths of ``eel_bypass``. On the same ``6_final.odb``,
``6_final.spef`` and written ``6_final.sdc`` it found no path from
``w_i[244]`` to ``value_o[28]`` and gave +75.2 ps of setup at WC and +85.8 ps
of hold at BC, where one thread gives +8.4 ps on that pair and +38.7 ps of hold,
as the flow's final report does. The report checks the thread count
that OpenSTA reports in the corner run, because a platform or user script
that sets it again would bring the fault back unseen.

The same fault hides failing paths from the flow's own repair, so
``eel_bypass`` is laid out on one thread in every stage (``syn/config.mk``
sets ``NUM_CORES`` to 1 for it, whatever ``PNR_CORES`` gives). On the global
route database of a two-thread layout, one thread timed ``id_i[0]`` to
``value_o[13]`` at -1003.5 ps at WC, through a chain of ten buffers that
placement had put on the id net, while two and four threads found no path for
that pair and gave -10.4 ps as the worst slack. That layout passed the flow
with +2.0 ps of setup in ``6_finish.rpt`` and failed the corner run with
-952.6 ps on the same pair. Laid out on one thread, the repair after global
routing saw the paths and the unit passes (Results). The other units have no
such difference between the flow's final report and the one-thread corner
run, and keep ``PNR_CORES`` threads.

``make pnr PNR_UNITS=...`` checks only the units it is given. When units of
``syn/config.mk`` are left out, the last line of the report names them in
place of the sign-off line.

A run stopped after ``synth`` or ``floorplan`` always fails the report,
because it is neither routed nor timed. After ``floorplan`` the report also
gives the die and the tracks of its edge on M4 and M5, which the ports must
fit at the spacing of ``syn/config.mk``, because the pins are placed only in
the place stage, and it lists any line of the flow's setup check
(unconstrained ports and endpoints, unclocked flops, loops).

The flow warns (STA-1111) that the XOR, XNOR and half-adder arcs of the fast
library do not match those of the slow library. The warning comes from the
platform's libraries and is left as it is.

Results
~~~~~~~

Each unit of the table below was laid out with the budget table of
``syn/budgets.tcl`` and the port delays and pass-through limits moved by
``syn/post_cts.tcl`` after the clock tree, on its own with ``EEL_LAYOUT=1``.
Every unit but ``eel_fetch`` was laid out on the current sources and
settings, each from its own synthesis, with ``make pnr PNR_UNITS=...`` or, for ``eel_du``,
``eel_ctl`` and ``eel_fetch_issue``, its flow command on one thread. Two to
seven ran at a time. ``eel_regfile`` ran on four threads, ``eel_bypass`` on
one as ``syn/config.mk`` sets, and the others on the default two. Every unit
was then checked with ``syn/pnr_report.py``, which passes each of them on the
rules under Layout above. The table gives the final report with extracted
parasitics at each corner. The run of ``eel_fetch`` on these sources was
still in detailed routing when the table was written (12660 violations after
the first pass), so its rows are those of its previous layout, on the same
sources, settings and budgets, checked without the report's constraint
checks. Its global-route database of the current run passes those checks
(``make pnr PNR_STAGE=grt`` report, +21.9 ps of setup at WC).

.. list-table::
   :header-rows: 1

   * - Unit
     - Corner
     - Cells
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
     - Result
   * - ``eel_regfile`` (two threads, 16 registers)
     - WC
     - 73313
     - 7752.8
     - +9.5
     - +31.0
     - Pass
   * - ``eel_regfile`` (two threads, 16 registers)
     - BC
     - 73313
     - 7752.8
     - +386.2
     - +7.8
     - Pass
   * - ``eel_du``
     - WC
     - 9265
     - 1064.1
     - +104.0
     - +37.5
     - Pass
   * - ``eel_du``
     - BC
     - 9265
     - 1064.1
     - +220.1
     - +3.9
     - Pass
   * - ``eel_xu``
     - WC
     - 24500
     - 2756.4
     - +87.9
     - +23.9
     - Pass
   * - ``eel_xu``
     - BC
     - 24500
     - 2756.4
     - +475.8
     - +10.8
     - Pass
   * - ``eel_fetch_issue``
     - WC
     - 7248
     - 788.7
     - +32.6
     - +33.0
     - Pass
   * - ``eel_fetch_issue``
     - BC
     - 7248
     - 788.7
     - +202.7
     - +14.0
     - Pass
   * - ``eel_ctl``
     - WC
     - 8908
     - 1024.5
     - +38.9
     - +44.9
     - Pass
   * - ``eel_ctl``
     - BC
     - 8908
     - 1024.5
     - +310.4
     - +14.2
     - Pass
   * - ``eel_bypass``
     - WC
     - 5712
     - 491.1
     - +8.4
     - +119.4
     - Pass
   * - ``eel_bypass``
     - BC
     - 5712
     - 491.1
     - +186.7
     - +38.7
     - Pass
   * - ``eel_flow``
     - WC
     - 26173
     - 2993.8
     - +87.1
     - +22.8
     - Pass
   * - ``eel_flow``
     - BC
     - 26173
     - 2993.8
     - +300.2
     - +6.7
     - Pass
   * - ``eel_fetch`` (one thread)
     - WC
     - 40264
     - 4551.6
     - +40.5
     - +38.8
     - Pass
   * - ``eel_fetch`` (one thread)
     - BC
     - 40264
     - 4551.6
     - +310.0
     - +6.1
     - Pass
   * - ``eel_sched``
     - WC
     - 6311
     - 640.7
     - +77.7
     - +43.7
     - Pass
   * - ``eel_sched``
     - BC
     - 6311
     - 640.7
     - +292.1
     - +10.7
     - Pass

The worst setup path of ``eel_bypass`` is the pass-through limit from
``w_i[244]`` to ``value_o[28]``, whose 2523 ps are the written limit of
2493 ps moved by 30 ps after the clock tree.

``eel_regfile`` at two threads and 16 registers passes with the settings of
Layout above, laid out on four threads (``PNR_CORES=4``). Global routing left
+62.8 ps of setup at WC after the repair, and the final report with extracted
parasitics +9.5 ps, so detailed routing took back about 53 ps. Detailed
routing went from 43299 violations after its first pass to none, in
2 hours 58 minutes of the run's 3 hours 40 minutes and at up to 22.2 GB, with
no other layout beside it for most of that time. A run on the default two
threads has not been made, and since the repair times with OpenSTA on as many
threads, its result may differ. The earlier attempts at this size
are under Earlier layouts. ``eel_fetch`` is laid out at the layout-only size
of one thread (``doc/interface.rst``), and the S select and R register that it
holds at that size are the four-thread ones of ``eel_fetch_issue``.

The layouts ran two to four at a time with one or two threads each, on a
machine shared with simulations and ``make synth``. ``eel_du`` took 51 minutes
from synthesis to the corner report, ``eel_fetch_issue`` 79 minutes,
``eel_bypass`` 38 minutes, ``eel_xu`` 2 hours 16 minutes and ``eel_ctl`` 2 hours
9 minutes. ``eel_flow`` took about 91 minutes and ``eel_fetch`` at one thread
about 2 hours 21 minutes. ``eel_du`` on the current sources took 22 minutes
each beside at most one other large run, and ``eel_sched`` on the current
sources 92 minutes with three threads, beside ``make synth``, the test suite
and simulations that kept the load of the eight-core machine at 8 to 15.

Earlier layouts
~~~~~~~~~~~~~~~

The layouts of the table below were made on the sources before the own-turn
rule of interleaved mode, with the same budget table but with the post-tree
uncertainty of 20 ps and 0 ps applied to every path and the port delays not
moved, so each unit took back 30 ps of setup and 20 ps of hold at each port
that its budget had reserved (Design review, row 27). They are not a
sign-off under the current constraints, and the units whose RTL has not
changed since (``eel_du``, ``eel_xu``, ``eel_flow``, ``eel_fetch_issue``,
``eel_bypass``, ``eel_fetch``) are laid out again above where the table says
so.

.. list-table::
   :header-rows: 1

   * - Unit
     - Corner
     - Cells
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
     - Result
   * - ``eel_regfile`` (two threads, 16 registers)
     - WC
     - 73313
     - 7752.8
     - +9.5
     - +31.0
     - Pass
   * - ``eel_regfile`` (two threads, 16 registers)
     - BC
     - 73313
     - 7752.8
     - +386.2
     - +7.8
     - Pass
   * - ``eel_du``
     - WC
     - 9174
     - 1059.5
     - +162.8
     - +29.5
     - Pass
   * - ``eel_du``
     - BC
     - 9174
     - 1059.5
     - +276.1
     - +10.2
     - Pass
   * - ``eel_ctl``
     - WC
     - 8568
     - 1001.7
     - +244.1
     - +33.5
     - Pass
   * - ``eel_ctl``
     - BC
     - 8568
     - 1001.7
     - +366.3
     - +16.8
     - Pass
   * - ``eel_xu``
     - WC
     - 24376
     - 2747.3
     - +122.4
     - +22.8
     - Pass
   * - ``eel_xu``
     - BC
     - 24376
     - 2747.3
     - +503.2
     - +16.6
     - Pass
   * - ``eel_flow``
     - WC
     - 26072
     - 2986.5
     - +113.2
     - +24.5
     - Pass
   * - ``eel_flow``
     - BC
     - 26072
     - 2986.5
     - +330.4
     - +14.6
     - Pass
   * - ``eel_sched``
     - WC
     - 4820
     - 496.0
     - +106.9
     - +17.8
     - Pass
   * - ``eel_sched``
     - BC
     - 4820
     - 496.0
     - +342.6
     - +13.9
     - Pass
   * - ``eel_fetch_issue``
     - WC
     - 7074
     - 775.9
     - +69.9
     - +38.9
     - Pass
   * - ``eel_fetch_issue``
     - BC
     - 7074
     - 775.9
     - +229.3
     - +20.1
     - Pass
   * - ``eel_fetch``
     - WC
     - 39824
     - 4522.0
     - +52.9
     - +38.7
     - Pass
   * - ``eel_fetch``
     - BC
     - 39824
     - 4522.0
     - +325.5
     - +7.4
     - Pass
   * - ``eel_bypass``
     - WC
     - 5711
     - 490.7
     - +30.3
     - +140.3
     - Pass
   * - ``eel_bypass``
     - BC
     - 5711
     - 490.7
     - +214.1
     - +58.3
     - Pass

``eel_fetch`` was laid out then with a budget table in which bit 296 of
``r_pkt_o`` was constant and bit 306 live. Its routed database, timed again
at both corners with its final SDC edited to the corrected table, gave the
same figures. The edit and the run are not part of ``make pnr``. The first
layout of ``eel_regfile`` at 50% utilization reached detailed routing after
32 minutes with +48.9 ps of setup and +19.2 ps of hold after global routing
at WC, and its first three passes left 48541, 16312 and 15376 violations at
up to 18.7 GB, when it was stopped in its fourth pass after three hours.
The second, at 35% and 0.50, had +41.4 ps of setup at WC after global
routing and was stopped in its first pass of detailed routing for memory,
beside other runs. The third, at 35% and 0.50 with its pins one track apart
and the common repair margins, finished with 2 router violations, 24 slew
violations and -17.0 ps of setup at WC on three endpoints.

Earlier layouts, made before the S select and the R packet register moved into
``eel_fetch``, before the clock uncertainty and before the per-path budgets,
are not in the table. In those, ``eel_du``, ``eel_ctl`` and ``eel_xu`` met
timing at both corners, ``eel_flow`` missed setup at WC by 39.7 ps on the E1
slot enables, ``eel_sched`` missed by 205.6 ps at WC in the S select (both of
its attempts used), and ``eel_regfile`` and ``eel_fetch`` reached global
routing only. ``eel_du`` was also laid out once with the per-path budgets of
the sources before the move (routed, no DRC violation, WC +207.5 ps of setup
and +57.3 ps of hold, BC +276.0 ps and +35.0 ps). A first ``eel_flow`` run
with the per-path budgets stopped at the clock tree because the pass-through
limits lacked the clock latency, since fixed in ``syn/post_cts.tcl``.

Gate-level check
----------------

``make gatesim`` runs top-level tests on the netlist of ``make synth``
(``NETLIST`` selects another netlist). ``dv/gate/run.py`` compiles the netlist
with the ASAP7 standard-cell models of the platform (``verilog/stdcell``, RVT,
typical corner), the testbench ``dv/gate/tb_gate.sv`` and its data memory
model ``dv/gate/gate_dmem.sv`` in Icarus Verilog once. For every run of its
list it then assembles the case, runs the instruction-set simulator, runs the
testbench and compares the results with the simulator. It runs ``JOBS`` runs
at a time. The netlist is never committed, and the runs are not part of CI.

The runs below were made on a netlist of 280558 cells that contains the
queue of threads waiting for a TCM bank (``doc/microarchitecture.rst``,
Memops), synthesized from the sources before the last two changes of
``eel_sched``. Those end a wait when an older packet's park removes the
packet that joined the queue, and let a waiting thread wait on every bank of
its packet's requests. Both change only the wait state of the scheduler. The
netlist was copied into the build folder of ``make gatesim`` and run with
``dv/gate/run.py --netlist NETLIST --build build/gate --jobs 2`` and
``--only`` for the cases of the list, in five calls (``c_memop_shared`` with
``four_threads``, ``k_sad``, ``i_irq_latency``, ``a_step`` with
``a_debug_regs``, and ``k_fir``). The two runs of ``c_memop_queue_four``
were made with ``--case c_memop_queue_four --seed 1`` and ``--mode 0`` or
``--mode 1``, one job each, in build folders of their own. At most two runs
were simulated at a time on a loaded machine. Each call compiled the netlist
in about three minutes, which the times of the table leave out. The testbench
ran 190 to 280 cycles a minute, and ``k_fir`` only about 62.

.. list-table::
   :header-rows: 1

   * - Case
     - Mode
     - Seed
     - Data, fetch retry rate, spurious wake rate
     - Cycles
     - Time (min)
     - Result
   * - ``c_memop_shared``
     - 0
     - 11
     - 10 %, 10 %, 2 %
     - 903
     - 3.6
     - Pass
   * - ``c_memop_shared``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - 1247
     - 4.8
     - Fail, lock retries in one thread only
   * - ``four_threads``
     - 0
     - 1
     - none
     - 788
     - 3.1
     - Pass
   * - ``four_threads``
     - 1
     - 13
     - 10 %, 10 %, 2 %
     - 832
     - 3.2
     - Pass
   * - ``k_sad``
     - 0
     - 11
     - 10 %, 10 %, 2 %
     - 2025
     - 8.7
     - Pass
   * - ``k_sad``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - 1837
     - 8.3
     - Pass
   * - ``i_irq_latency``
     - 0
     - 1
     - none
     - 7248
     - 38.1
     - Pass
   * - ``i_irq_latency``
     - 1
     - 1
     - none
     - 7248
     - 38.3
     - Pass
   * - ``a_step``
     - 0
     - 1
     - none
     - 1486
     - 5.3
     - Pass
   * - ``a_step``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - 1438
     - 5.2
     - Pass
   * - ``a_debug_regs``
     - 0
     - 1
     - none
     - 1294
     - 5.8
     - Pass
   * - ``a_debug_regs``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - 1310
     - 6.0
     - Pass
   * - ``c_memop_queue_four``
     - 0
     - 1
     - none
     - 1976
     - 9.2
     - Pass
   * - ``c_memop_queue_four``
     - 1
     - 1
     - none
     - 2284
     - 9.8
     - Pass

Every run that passed ended with registers and memory equal to the ISS and
every control output known after reset. The ``k_sad`` outputs equal the
NumPy model, each ``i_irq_latency`` run replayed its 18 interrupt entries in
the ISS, and both ``a_step`` runs finished their seven steps with PC and
the registers equal to the ISS after each. ``c_memop_shared`` in mode 1 also
ended with registers and memory equal to the ISS, but it fails the event
check of its list entry, because only T1 was retried on a locked bank and
the run needs such retries in two threads. A lock-read closed in ``eel_du``
never reaches the port, so the memops of this case meet a lock at the port
only rarely (two retries in mode 0 and one in mode 1, against 57 in
mode 0 on the netlist of 281673 cells). For the same reason both runs of
``c_memop_queue_four`` met the ``lock_wait`` bound of 1:3 with a single wait
seen at the ports (``lock_wait waits=1 most=1:1``), so the bound was checked
on that wait only.

The two ``k_fir`` runs were stopped by hand after 32 minutes side by side, at
cycle 1988 in mode 0 and 2093 in mode 1, because at about 62 cycles a minute
they would have needed well over an hour. Up to then the writes of every
thread equalled the first of its 64 groups of stores in the ISS log by
address and size (27 or 28 groups in mode 0, 15 to 19 in mode 1), but the
runs have no verdict. ``c_replay_other_thread`` and ``soak_9`` were not run
on this netlist.

On the netlist of the current sources (279332 cells) six runs were made
with ``dv/gate/run.py --only c_memop_shared --only four_threads --jobs 2``
and, one job each, ``--case c_memop_queue_four --seed 1`` in both modes.
``four_threads`` and ``c_memop_queue_four`` pass in both modes and
``c_memop_shared`` in mode 0, each with the same cycle count as on the
netlist of 280558 cells (``c_memop_queue_four`` with one wait of 1:1 seen at
the ports), and ``c_memop_shared`` in mode 1 again ends equal to the ISS and
fails only its event check. The other runs of the list were not made on this
netlist.

Before the queue, ``i_irq_latency`` passed in both modes with the same
cycle counts on the netlist of 281673 cells, and ``k_sad``, ``c_memop_shared``
and ``four_threads`` passed in both modes on the netlist of 286515 cells.

The list of ``dv/gate/run.py`` holds the runs below, each with the events
that its data model must see at least once.

.. list-table::
   :header-rows: 1

   * - Case
     - Mode
     - Seed
     - Data, fetch retry rate, spurious wake rate
     - Events required of the data model
   * - ``k_fir``
     - 0
     - 1
     - none
     - none
   * - ``k_fir``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - none
   * - ``k_sad``
     - 0
     - 11
     - 10 %, 10 %, 2 %
     - none
   * - ``k_sad``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - none
   * - ``c_memop_shared``
     - 0
     - 11
     - 10 %, 10 %, 2 %
     - A retry on a locked bank, in at least two threads
   * - ``c_memop_shared``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - As in mode 0
   * - ``c_replay_other_thread``
     - 0
     - 11
     - 10 %, 10 %, 2 %
     - A bank conflict retry and an L2 miss
   * - ``c_replay_other_thread``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - As in mode 0
   * - ``soak_9``
     - 0
     - 11
     - 10 %, 10 %, 2 %
     - L2 misses in at least three threads and a retry on a locked bank
   * - ``soak_9``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - As in mode 0
   * - ``four_threads``
     - 0
     - 1
     - none
     - none
   * - ``four_threads``
     - 1
     - 13
     - 10 %, 10 %, 2 %
     - none
   * - ``a_step``
     - 0
     - 1
     - none
     - none
   * - ``a_step``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - none
   * - ``a_debug_regs``
     - 0
     - 1
     - none
     - none
   * - ``a_debug_regs``
     - 1
     - 12
     - 10 %, 10 %, 2 %
     - none
   * - ``i_irq_latency``
     - 0
     - 1
     - none
     - none
   * - ``i_irq_latency``
     - 1
     - 1
     - none
     - none

``k_fir`` runs ``vfir`` in X0 and X1 beside doubleword loads and stores on
all four threads. ``k_sad`` runs one thread whose inner loop pairs two
doubleword loads in D0 and D1 with two ``vrsad`` in X0 and X1, at every byte
offset of the reference rows. ``c_memop_shared`` has two threads adding to
one word with memops while a third runs memops of every operation and size on
another word of the same bank, so the threads retry on each other's locks and
are woken by the write-unlock. ``c_replay_other_thread`` answers one port of a
packet RETRY (a bank conflict between the ports or an L2 miss) while two
other threads load on both ports right behind it, so the replay must return
the data kept from the first answer. ``soak_9`` is the random program of
``make soak`` for seed 9 (memops, shared-word memops, vector and duplex
packets, an L2 line per thread), which ``dv/gate/run.py`` writes with
``randprog.py`` and the options of its shape. Its four threads miss in L2
and retry on the locks of the shared words. ``four_threads`` runs
independent programs on all four threads, with loads, stores, byte accesses
and a memop. ``a_step`` steps thread 1 seven packets from its start address
through CTRL.step while thread 0 runs, and the steps include a packet that
parks on a bank conflict and one that parks on an L2 miss. ``a_debug_regs``
halts thread 0 at its wait, reads its register window, writes R1 to R3 and M1
through the window and starts it again. ``i_irq_latency`` reserves thread 0,
which takes 18 pulses of its line 5 while it runs memops and loads and
threads 1 to 3 run random programs. The options ``--case``, ``--mode``,
``--seed``, ``--dretry``, ``--iretry``, ``--swake``, ``--need`` and
``--entry-mark`` of ``dv/gate/run.py`` replace the list with a single run,
and ``--only CASE`` keeps the runs of the list of that case.

The netlist has no delays and the cell models hold no initial value, so every
flop starts at X and only reset brings the control state to a known value.
The testbench holds ``rst_ni`` low for 10 cycles, drives every input at the
falling clock edge and samples the outputs 2 ns later. Icarus ignores the
timing checks of the cell models and warns about them.

Both memory models answer every request two cycles later. The fetch model is
that of ``tb_imem``: a fetch is answered RETRY at the fetch retry rate, and
ERROR above the 64 KB of instruction memory. The data model implements the
rules of ``tb_dmem`` (``doc/interface.rst``, Data ports), with the constants
and random distributions of ``tb_pkg``: eight TCM banks of 64-bit rows, bank
conflicts between the ports, L2 lines of 64 bytes that are filled 4 to 40
cycles after their first miss, bank locks from a lock-read to its
write-unlock, random retries at the data retry rate, writes held back beside
a failed request, and the wakes of each retry with the delays of
``tb_dmem``. It is written again for Icarus, which cannot compile
``tb_dmem`` (functions with output arguments, members of indexed packed
arrays) or ``tb_imem`` (part selects of struct members), and which crashes
on the initialized local variable of ``wake_delay`` in ``tb_pkg`` and on
local unpacked arrays in automatic functions. The random streams of Icarus
and Verilator differ, so a seed does not give the same retries in both
simulators.

After reset the testbench writes SCHED with the mode and the reservation of
the ``resv`` key, programs the lines of the ``irq`` key, writes PC and
CTRL.start of every thread of the image, and polls STATE until every thread
is WAITING after the last pulse has ended. It then halts each thread, reads
its PC, and reads through the debug window every register that the thread
writes in the simulator log together with R0, SCHED (C17) and TID (C18), or
the whole window (R0 to R31, C0 to C18 but PC) for a thread that takes
interrupts. Finally it writes every non-zero word of the TCM and the L2. The
data model writes every request it decides to a data log, with its cycle,
thread, port and answer. For a case with ``lock_wait`` the runner turns the
data log into the port log of the core testbench, with every answer two
cycles after its request, and applies the bound as ``dv/run_tests.py`` does
(``dv/tb/README.rst``, Lock waits).

Interrupts and control tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``irq``, ``resv``, ``step``, ``debug`` and ``debug_write`` keys are driven
as the core testbench drives them (``dv/tb/README.rst``), written again in
``tb_gate.sv`` for Icarus. The netlist has no commit trace, so the parts of
the core testbench that read the trace are replaced as follows.

.. list-table::
   :header-rows: 1

   * - Key
     - Core testbench
     - Gate-level testbench
   * - ``irq``
     - A pulse ends after WIDTH cycles or in the cycle after the trace shows
       the entry of its line, and a rise may be delayed by jitter.
     - A pulse ends after WIDTH cycles or in the cycle after its thread sends
       a data request to the entry mark, an address that only the handler
       accesses (``--entry-mark``, 0xE000 for ``i_irq_latency``). There is no
       jitter. A thread may have one line only.
   * - ``step``
     - Each step must end HALTED with exactly one new record, and PC must
       equal its next PC.
     - A step is complete when STATE reads HALTED and PC has moved. PC and
       every register that the thread writes in the simulator log must then
       equal the simulator state after as many records.
   * - ``debug``
     - The window is compared with the replay after the records that the
       trace counts when the thread is halted at its wait.
     - The window is compared with the replay after the thread's records up
       to its first wait, where the plain simulator log of the thread ends.
       The registers written through the window and not written again by the
       thread must end at the written values.

The entries of an interrupt case are placed for the replay of the simulator
(``dv/iss/README.rst``, Interrupt replay) from the writes of the thread. The
writes that the data model answered OK, leaving out the requests of the two
cycles after a request of the thread that was answered otherwise (they belong
to packets that the park removes), are grouped by cycle. Each group that
writes the entry mark starts a handler. The entry lies between the record of
the group before it and the record of the next write of the replay so far,
and each position of that span is tried in the replay, earliest first. The
first that the replay accepts (so STATUS.IE is set there) and that gives the
same groups up to the mark is kept. At the end the groups of the thread must
equal those of the replay with every entry, and the registers and memory are
compared with that replay. Positions between two writes give the same
registers apart from ELR, which is not compared after an interrupt entry, as
in ``dv/run_tests.py``. The replay gets no line record, so it does not check
that a line rose more than two cycles before its entry. It ends the thread at
the next wait after its last entry, so a thread that goes on after a wait
without an entry is found only by its writes or by the state it ends in.

The core testbench also checks the reset values of the control port, the
error responses, the performance counters, the port rules of
``tb_port_checks`` and the keys that need the timed log (``expect_abandon``,
``issue_gap``, ``progress``, ``error_beats_retry``, ``expect_wakes`` and
``resv_interval``). The gate-level testbench makes none of these, and a case
with one of those keys or with ``ctl``, ``halt_mask``, ``resume`` or
``perf_clear`` fails before it runs. No gate-level run has a reset in
mid-traffic.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - ``imem_req_o.valid``, ``dmem_req_o[p].valid``, ``s_axi_awready_o``,
       ``s_axi_wready_o``, ``s_axi_bvalid_o``, ``s_axi_arready_o``,
       ``s_axi_rvalid_o`` in every cycle from the end of reset
     - Known (0 or 1)
   * - Address, size, write enable, lock, unlock and thread of every data
       request, address and thread of every fetch request
     - Known
   * - Memops, as checked by the data model
     - No write-unlock without the lock of its bank, at another address or
       other than 4 cycles after its lock-read, no lock-read served while
       its bank is locked, no lock held longer, no write-unlock beside a
       failed request, and as many write-unlocks as lock-reads
   * - Every AXI transfer
     - Completes within 2000 cycles with OKAY
   * - Every started thread
     - Reaches WAITING within 20000 cycles
   * - PC after the halt
     - The next PC of the thread's last record in the simulator log
   * - Registers read through the debug window
     - The simulator's state after the thread's last record (of the replay for
       an interrupt or ``debug`` case), SCHED equal to the value written
       before the start and TID equal to the thread number, except the
       registers of ``mask_reg`` and ELR after an interrupt entry
   * - Every step of the ``step`` key
     - STATE HALTED within 3000 cycles, then PC and the registers that the
       thread writes equal to the simulator's state after as many records
   * - Window of the ``debug`` key
     - PC, R0 to R31 and C0 to C18 (but C11) equal to the replay's state at
       the thread's first wait, and every write read back
   * - Writes of a thread that takes interrupts
     - Equal, group by group, to those of the replay with the placed entries,
       with at least one entry
   * - Memory words
     - The image with the stores of the simulator log applied, except the
       words of ``mask_store``, which must hold the values of
       ``expect_word``
   * - Outputs of a kernel case (``check`` key)
     - The NumPy model of ``dv/kernels`` applied to the inputs of the image
   * - Injection, as counted by the models
     - At least one random data retry and one wake when the data retry rate
       is not zero, one fetch retry when the fetch retry rate is not zero,
       and the events of the list

The list was run on the netlist of the current sources (277394 cells, trace
off), two runs at a time beside other work that kept the load of the
eight-core machine at 12 to 15. The twelve runs from ``k_fir`` to
``four_threads`` were run first, as ``make gatesim JOBS=2`` ran them before
the interrupt and control cases joined the list, with the testbench of that
time. For these cases it differed only in polling the started threads for
WAITING one after the other. They took 3308 s (55 minutes), most of it in the two ``k_fir``
runs side by side. The runs of ``i_irq_latency`` and ``a_step`` were then
started with ``dv/gate/run.py --only i_irq_latency --only a_step --jobs 2``
on the same netlist. The two ``i_irq_latency`` runs simulated only about 140
cycles a minute side by side, so the run in mode 0 was stopped by hand after
12 minutes, near cycle 1860, to give its place to ``a_step``. Up to then
thread 0 had taken 11 entries, and its 140 groups of writes equalled the first
140 of the replay with those entries placed, but the run has no verdict.
The run of ``a_debug_regs`` in mode 0 was started alone with
``dv/gate/run.py --case a_debug_regs --mode 0 --seed 1`` once a place was
free, and its run in mode 1 was not made. Icarus compiles the netlist in under a minute and then
simulates 240 to 400 cycles a minute, depending on the case and the load,
with 1.3 GB of memory per run. Every cycle count and model count of the
twelve runs equals that of the netlist before (275577 cells).

The RTL runs of the cases (``dv/run_tests.py``) pass on the same sources: 38
runs of the five directed cases of the list, 8 of ``i_irq_latency`` and 20 of
``a_step`` and ``a_debug_regs``, and ``soak_9`` passes its nine runs of
``dv/run_tests.py --soak 1 --soak-first 9``. Before the netlist runs,
``tb_gate.sv`` and the runner were also checked by building the testbench
with Verilator around the RTL in place of the netlist, where the six runs of
the three new cases pass with 18 interrupt entries placed in each
``i_irq_latency`` run. That build is not part of the project.

The cycles are counted from the start of reset. A thread is seen WAITING by
polling about every 10 cycles, so that figure can be up to about 20 cycles
late, and the run ends after the register reads. Retries are counted per
port, and the random data retries do not include the writes held back beside
a retry.

.. list-table::
   :header-rows: 1

   * - Case
     - Mode
     - Last thread WAITING
     - End
     - Bank, lock, L2 and random data retries
     - Fetch retries
     - Wall time
     - Result
   * - ``k_fir``
     - 0
     - 4496
     - 6204
     - 0, 0, 0, 0
     - 0
     - 1442 s
     - Pass, and the 1024 output words match the NumPy model. The two loads of
       a packet share a row 260 times and are merged.
   * - ``k_fir``
     - 1
     - 7496
     - 9204
     - 0, 0, 0, 575
     - 746
     - 2336 s
     - Pass, as in mode 0, with 48 writes held back beside a retry.
   * - ``k_sad``
     - 0
     - 1562
     - 2033
     - 0, 0, 0, 34
     - 28
     - 308 s
     - Pass, and the 33 output words match the NumPy model.
   * - ``k_sad``
     - 1
     - 1372
     - 1845
     - 0, 0, 0, 38
     - 34
     - 352 s
     - Pass, as in mode 0.
   * - ``c_memop_shared``
     - 0
     - 838
     - 1171
     - 0, 57, 0, 9
     - 29
     - 223 s
     - Pass. All three threads retry on a locked bank, 62 lock-reads are each
       followed by their write-unlock, and the shared word ends at 0x32.
   * - ``c_memop_shared``
     - 1
     - 748
     - 1083
     - 0, 46, 0, 3
     - 28
     - 212 s
     - Pass, as in mode 0.
   * - ``c_replay_other_thread``
     - 0
     - 918
     - 1515
     - 20, 0, 10, 39
     - 45
     - 308 s
     - Pass. The L2 misses fall in one thread, and 81 pairs of reads are
       merged.
   * - ``c_replay_other_thread``
     - 1
     - 728
     - 1327
     - 17, 0, 10, 32
     - 46
     - 243 s
     - Pass, as in mode 0.
   * - ``soak_9``
     - 0
     - 666
     - 1904
     - 0, 3, 15, 13
     - 36
     - 346 s
     - Pass. All four threads miss in L2, three retry on a locked bank, and the
       three shared words end at the values of the program.
   * - ``soak_9``
     - 1
     - 586
     - 1824
     - 0, 5, 16, 13
     - 35
     - 363 s
     - Pass, as in mode 0.
   * - ``four_threads``
     - 0
     - 266
     - 772
     - 0, 3, 0, 0
     - 0
     - 161 s
     - Pass. Threads 2 and 3 retry on a locked bank. Every control output is
       known from the first cycle after reset.
   * - ``four_threads``
     - 1
     - 256
     - 764
     - 0, 2, 0, 5
     - 3
     - 164 s
     - Pass, as in mode 0.
   * - ``a_step``
     - 0
     - 1213
     - 1486
     - 1, 0, 1, 0
     - 0
     - 384 s
     - Pass. Every one of the seven steps of thread 1 ends HALTED with PC and
       the 11 listed registers equal to the simulator state, and the steps
       park once on a bank conflict and once on an L2 miss.
   * - ``a_step``
     - 1
     - 1167
     - 1438
     - 1, 0, 1, 10
     - 10
     - 343 s
     - Pass, as in mode 0.
   * - ``a_debug_regs``
     - 0
     - 897
     - 1294
     - 0, 0, 0, 0
     - 0
     - 332 s
     - Pass. The window of thread 0 at its wait equals the replay, the four
       writes read back, and the thread stores the written values.
   * - ``i_irq_latency``
     - 1
     - 5797
     - 7228
     - 7, 4, 16, 0
     - 0
     - 1982 s
     - Pass. All 18 pulses of line 5 end at the handler's request, 18 entries
       of thread 0 are placed in the replay, and its writes, its whole window
       (but ELR) and the memory equal the replay. 258 lock-reads are each
       followed by their write-unlock.

Before the data model had bank conflicts, L2 misses and locks, ``four_threads``
and ``k_sad`` passed in both modes on the netlist of 275577 cells and on the
netlists before it, and ``k_fir`` passed on the netlist of 279297 cells in mode 1 alone.
