Synthesis
=========

The full core (``NUM_THREADS`` = 4, ``NUM_GPRS`` = 32) is synthesized for
ASAP7 with the OpenROAD flow scripts and timed with OpenSTA at the slow corner
(SS, 0.63 V, 100 C, NLDM, RVT). The run is started from the repository root:

.. code-block:: text

   make synth

The flow configuration is ``syn/config.mk`` and the constraints are
``syn/constraint.sdc``. ``syn/synth.sh`` runs the flow's synthesis step,
times the netlist and calls ``syn/report.py``, which prints the summary below
and writes it to ``build/synth/summary.txt``. Every report is placed in
``build/synth``. The flow must be found in ``$FLOW_HOME``.

The script exits with an error when the flow or the timing run fails, when a
report is missing, or when a latch or a combinational loop is found. Negative
slack is printed and does not fail the run. The synthesis step is repeated only
when a source file has changed, and takes about 35 minutes.

Flow settings
-------------

The sources are the files of ``rtl/eel_core.f``. The slang front end defines
``SYNTHESIS``, so every assertion is removed. The hierarchy is kept
(``SYNTH_HIERARCHICAL`` with a keep size of 0) so that cells can be counted per
unit, which also blocks optimization across unit boundaries. The register file
is built from flops, and ``SYNTH_MEMORY_MAX_BITS`` is raised to 8192 to allow
it. No adder map is used, and the flow's Kogge-Stone carry map applies.

Timing is run on the synthesized netlist with ideal clocks and no wire load,
before any buffering or sizing by OpenROAD. High-fanout nets are only buffered
by ABC, so the numbers are an early estimate.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value (ps)
     - Reason
   * - ``clk_i`` period
     - 2500
     - 400 MHz target
   * - Input delay, max
     - 1000
     - 40% of the period, the port budget of the architecture. Data and fetch
       responses, the response codes and the AXI inputs come from flops of the
       memory system near the end of its own cycle.
   * - Input delay, min
     - 0
     - The memory flops are assumed to switch at the clock edge with no credit
       for their clock-to-output delay, which is the worst case for hold.
   * - Output delay, max
     - 1000
     - 40% of the period is left to the receiver. Requests leave from flops
       in E2, so the core needs little of its 1500 ps.
   * - Output delay, min
     - 0
     - The receiving flops are taken to need no hold time.

``rst_ni`` is an asynchronous reset. It drives only the asynchronous clear of
the flops, and the SoC releases it synchronously. It is given the same input
delays as the other inputs, and the only timing exception is a false path from
``rst_ni``, because the reset tree is not built before placement. The false
path must be removed once the reset net is buffered, so that recovery and
removal are checked.

Cells per unit
--------------

Cells are standard cells after mapping, counted over each unit and its
submodules.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Budget
   * - ``eel_fetch``
     - 70949
     - 10000
   * - ``eel_sched``
     - 7748
     - 5000
   * - ``eel_regfile``
     - 135073
     - 45000
   * - ``eel_xu`` X0
     - 28052
     - 12000
   * - ``eel_xu`` X1
     - 27731
     - 12000
   * - ``eel_du`` D0
     - 7039
     - 5000
   * - ``eel_du`` D1
     - 7058
     - 5000
   * - ``eel_flow``
     - 25299
     - 4000
   * - ``eel_ctl``
     - 4518
     - 5000
   * - Total
     - 313469
     - 105000

The core is three times its budget. In ``eel_regfile`` each of the 28 read
ports (``eel_bypass``) takes about 3800 cells, mostly its own 36-to-1 selection
of the thread's registers, and the ports together hold about 107000 cells.
Each of the four fetch threads (``eel_fetch_thread``) takes about 7600 cells.

Timing at the slow corner
-------------------------

No latch and no combinational loop is found.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Worst negative slack
     - -312.8 ps
   * - Total negative slack
     - -258560 ps
   * - Failing endpoints
     - 1151 of 26916

Every failing path starts in E1 at the immediate select (``b_imm``) of the
X0 micro-op register, passes the ALU32 compare and the ``.new`` predicate
resolution of ``eel_flow_cond``, and ends in a register written at the end of
E1. The table gives the worst path per stage and unit.
The stage is the one in which the logic runs, found from the name of the end
register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Slack (ps)
     - Failing
     - End register
   * - S
     - ``eel_sched``
     - 1550.7
     - 0
     - ``r_pkt_o``
   * - R
     - ``eel_regfile``
     - 981.8
     - 0
     - ``opnd_o`` (load data from port 1)
   * - R
     - ``eel_flow``
     - 1506.5
     - 0
     - ``e1_offset_match_q``
   * - E1
     - ``eel_flow``
     - -312.8
     - 909
     - ``redirect_o``
   * - E1
     - ``eel_flow``
     - -213.0
     - 132
     - ``owed_pc_q``
   * - E1
     - ``eel_xu`` X0
     - -152.6
     - 31
     - ``lane_e2_o``
   * - E1
     - ``eel_du`` D1
     - -108.8
     - 27
     - ``lane_e2_o``
   * - E1
     - ``eel_xu`` X1
     - -105.8
     - 25
     - ``lane_e2_o``
   * - E1
     - ``eel_du`` D0
     - -100.3
     - 27
     - ``lane_e2_o``
   * - E2
     - ``eel_xu`` X0
     - 1190.4
     - 0
     - ``e3_q``
   * - E3
     - ``eel_xu`` X0
     - 1811.7
     - 0
     - ``w_q``
   * - W
     - ``eel_regfile``
     - 814.9
     - 0
     - ``value_q`` (commit enable)
   * - Output
     - ``eel_fetch``
     - 328.9
     - 0
     - ``imem_req_o``

In the worst path the ALU32 compare of X0 is ready at 860 ps, the ``.new``
resolution of ``eel_flow_cond`` takes a further 1300 ps because it evaluates
the slot conditions in five serial rounds, and the branch and redirect logic
of ``eel_flow`` adds 600 ps. The same resolution feeds ``en_e1_o``, which
gates the E2 lanes of every slot.

The figures above were taken before the ALU32 compares were given their own
comparator, off the shared adder and its opcode decode. In a synthesis of
``eel_alu32`` alone this moves the compare result from 1343 ps to 685 ps after
the operands, for 21 more cells. The ``.new`` resolution remains too slow
after this change. It can be made a late select: the enables of the four
slots are computed from the micro-op fields alone for each of the 32 values of
the five compare results (four slots and the compare-and-jump), and the
compare results select one of them.

Port-to-flop paths
------------------

Both paths start at ``dmem_rsp_i`` with the 1000 ps input delay.

.. list-table::
   :header-rows: 1

   * - Path
     - Arrival (ps)
     - Slack (ps)
   * - Load data through the byte extension of ``eel_du`` and the bypass into
       the E1 operand registers (``opnd_o``)
     - 1507
     - 981.8
   * - Retry code through the outcome of ``eel_flow`` into the register-file
       write enables (``value_q``)
     - 1648
     - 814.9

Both paths meet timing with more than 800 ps to spare. The full paths are in
``build/synth/sta_port_load.txt`` and ``build/synth/sta_port_retry.txt``.

Second attempt
--------------

Two changes were made against the failing E1 paths: the unsigned compare of
``eel_alu32`` was taken off the shared adder, and ``eel_flow_cond`` now
resolves the chain of ``.new`` conditions for every combination of the five
compare results from the early micro-op fields, so that the late compare
results only select one combination. The figures below are from ``make synth``
on the design after both changes, which by then also held memops, interrupts,
the debug window and the loop start buffer.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Budget
   * - ``eel_fetch``
     - 97543
     - 10000
   * - ``eel_sched``
     - 9763
     - 5000
   * - ``eel_regfile``
     - 132818
     - 45000
   * - ``eel_xu`` X0
     - 27914
     - 12000
   * - ``eel_xu`` X1
     - 27502
     - 12000
   * - ``eel_du`` D0
     - 8329
     - 5000
   * - ``eel_du`` D1
     - 8244
     - 5000
   * - ``eel_flow``
     - 50577
     - 4000
   * - ``eel_ctl``
     - 8249
     - 5000
   * - Total
     - 370941
     - 105000

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Worst negative slack
     - -988.1 ps
   * - Total negative slack
     - -1321774 ps
   * - Failing endpoints
     - 5577 of 32981
   * - Load data to the E1 operands
     - +822.7 ps
   * - Retry code to the commit enables
     - +789.9 ps

The E1 paths through ``eel_flow`` improved only to -295 ps (``redirect_o``),
and the slot lanes of X0, X1, D0 and D1 still fail by 55 to 76 ps. The worst
paths are new. The retry code of a data response now reaches the fetch request
port (``imem_req_o``, -988 ps) and the fetch unit's in-flight tracking (-426 ps)
through the same cycle, and also the empty-cycle counter of ``eel_ctl``
(-258 ps). A port input must not reach a port output in one cycle, so the
fetch request must be made independent of the W decision of the same cycle.
These misses remain open after the two attempts.
