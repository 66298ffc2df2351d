# Eelpout-DSP core

Eelpout-DSP is the execution core of a four-thread, four-slot VLIW fixed-point
DSP for the layer-1 cluster of a 5G NR modem. Each packet holds up to four
32-bit instructions for two 64-bit SIMD multiply slots (X0, X1) and two
load/store slots (D0, D1). Threads share one six-stage pipeline in interleaved
or dynamic mode, and one thread can be reserved for real-time work. The RTL is
SystemVerilog for ASAP7 at 400 MHz.

Each thread's queue of pre-decoded packets sits in `eel_fetch`, which sends
`eel_sched` only their scheduling summaries. `eel_sched` returns a one-hot
grant in S, and `eel_fetch` moves the granted queue head, the reserved
thread's interrupt-vector packet or a micro-op into its R register.

```
               fetch port (128 b)                     AXI4-Lite   irq[31:0]
                      |                                    |          |
               +-------------+   debug and entry    +----------------------+
               |  eel_fetch  |<---------------------|       eel_ctl        |
               | queues,     |   requests           | control, counters,   |
               | S select,   |                      | interrupt registers  |
               | R register, |   summaries, ready   +----------------------+
               | R decode    |------------+                   |
               +-------------+            v                   |
                  ^     |  ^  grant  +-------------+          |
                  |     |  +---------|  eel_sched  |<---------+
         redirect |     |            | turns, SB,  |<---- data wake
                  |     |            | park, wake  |
                  |     | R packet   +-------------+
                  |     v                   | stage valids
               +-------------+   +--------------------------------------+
               |  eel_flow   |<->|              eel_regfile             |
               | predicates, |   | 4 x 32 x 32 b, pairs, P0-P3, M, CS,  |
               | loops, PC,  |   | USR, HIST, bypass, atomic commit     |
               | commit,     |   +--------------------------------------+
               | exceptions  |      | X0       | X1       | D0     | D1
               +-------------+   +------+   +------+   +------+ +------+
                                 |eel_xu|   |eel_xu|   |eel_du| |eel_du|
                                 +------+   +------+   +------+ +------+
                                                          |        |
                                                     64 b port 0  port 1
```

## Features

| Feature | Unit | Top-level test |
|---|---|---|
| Packets of one to four words, duplex subinstructions, right-aligned slot rule, every illegal-packet rule (a predicate writer conditional on a `.new` predicate included) | `eel_fetch` | `duplex`, `illegal`, `c_base_dest_illegal`, `c_new_chain_illegal`, `c_implicit_write_illegal`, random programs |
| Per-thread queues of pre-decoded packets with retry and error handling, the S select and R register behind the grant of `eel_sched`, opcode decode in R, loop back-edge prediction, loop-0 buffer, loop start lines, fair fetch and decode arbitration | `eel_fetch` | `hwloop`, `loop_threads`, `c_loop_lines`, `fetch_error`; line refetches in the fetch unit tests `loop`, `longloop` and `looperr`; fairness by the assertions `FeFetchFair` and `FeDecodeFair` in every run (`m_fetch_fair` only reports the waits) |
| Interleaved and dynamic issue, reservation, scoreboard, park and wake on the registered W decision, memop starvation hold of dynamic mode, the queue of threads that wait for a bank and the lock-read closed in E1 for the threads ahead of it in both modes | `eel_sched` | every case in both modes, `m_dyn_chain`, `m_resv`, `c_resv_loop_reg`, `c_mode_switch_park`, `c_memop_behind_fault`, `c_memop_two_loops`, `c_grant_redirect`, `c_grant_mode_switch`, `t_turn_entry`, `t_turn_resv_next`, `t_turn_resv_hold`, `t_turn_memop_starve`, `t_turn_memop_bank`, `t_turn_lock_meet`, `c_memop_closed_bank`, `c_memop_queue_*` (the `lock_wait` bound on the holds that a waiting thread meets) |
| 4 x 32 x 32-bit registers with pairs, P0 to P3, M0, M1, CS0, CS1, USR, HIST, bypass and atomic commit | `eel_regfile` | every case |
| ALU32 in every slot; SIMD, multiplies, dot product, sliding-window FIR, complex multiply, LMS multiply-accumulate, SAD, ACS with HIST in X0 and X1 | `eel_xu`, `eel_alu32` | `alu32`, `xu`, `c_acs_x0`, the six kernels `k_*` |
| Address generation in every mode (circular and bit-reversed included), loads and stores of every size, unaligned doublewords, replay entries, memops, a lock-read closed for the bank of a waiting thread | `eel_du` | `mem_modes`, `unaligned_d`, `c_circ_wide`, `memop`, `c_memop_*` (`c_memop_closed_bank` and `c_memop_queue_*` included), `c_fault_entry_clear`, `c_replay_other_thread` |
| Conditions and one-level `.new` predicates, branches, compare-and-jump, two loop levels, precise exceptions, trap and rte, wait, commit trace (with `TRACE` set) | `eel_flow` | `pred_new`, `c_new_disabled_producer`, `c_pred_new_disabled`, `flow`, `c_loop_end_branch`, `trap`, `misalign`, `data_error`, `c_error_beats_retry` |
| Interrupt routing and priority, wait and resume, wake by a pulse too short to be taken, the reserved thread's vector buffer, entry cancelled by a cleared IE, the reserved thread's request kept for the own turn that its entry hold took | `eel_ctl`, `eel_sched`, `eel_flow`, `eel_fetch` | `i_irq_*` (`i_irq_cancel`, `i_irq_wake_pulse`, `i_irq_dropped_line_park`, `i_irq_wait_line_drop`, `i_irq_wait_rise_held`, `i_irq_wait_rise_drop`, `i_irq_wait_rise_short` and `i_irq_wait_memop` included), `i_grant_vector_evb`, `i_grant_vector_axi`, `i_grant_vector_writepass`, `i_grant_vector_loop`, `i_grant_entry_memop`, `i_grant_vector_memop`, `i_irq_register_jump`, `i_irq_branch_parks`, `i_irq_park_sweep`, `i_irq_branch_doomed`, `i_irq_redirect_sweep`, `i_irq_redirect_spacing`, `a_irq_route`, `a_irq_route_busy`, `i_irq_pulse_sweep`, `i_irq_pulse_sweep_busy`, `i_irq_pulse_owed` |
| AXI4-Lite control port: thread start, halt, resume, step, debug window, performance counters, one read and one write at a time | `eel_ctl` | `a_step`, `a_resume`, `a_debug_regs`, `a_debug_sched`, `a_grant_debug_memop`, `a_perf_clear`, `d_dbg_redir_halt`, `d_dbg_redir_step`, `d_dbg_redir_resv_irq`, `d_dbg_halt_access`, `d_dbg_halt_access_owed`, `d_dbg_halt_access_resv`, `d_dbg_resp_held`, `a_state_halt_pending`, the window accesses right behind a start or step in the `eel_ctl` unit testbench, halt and mode-change runs, second-transfer runs of the `a_` cases, error responses and every performance counter in every run |

Every program of `dv/tests/cases` and every random program runs in
interleaved and dynamic mode, with and without injected fetch and data
retries, and each thread's commit log must equal the ISS's. The data memory
at the end of a run must equal the image with the logged stores applied, and
every run first reads the reset value of every control register
(`dv/tb/README.rst`). Kernel outputs are also checked against NumPy
fixed-point models (`dv/kernels`). The core is also built with two threads
(`NUM_THREADS` = 2), and the `t2_` cases and a set of the others run on that
build in both modes against the ISS modelling two threads. The fetch unit
tests are run by `make test` from the fetch testbench in `dv/unit/decode`,
which has no scheduling mode.

## Results

Each target is the figure of the customer requirements (*Requirements*, by
paragraph) or, for the clock period and the cell budgets, of the architecture
plan (*Eelpout-DSP core architecture*, Budgets). The measured figure is the
one recorded in the document named in the last column, and a row names the
sources where that document gives earlier ones.

| Target | Measured | Measured by |
|---|---|---|
| Issue bound: a ready, reserved thread issues at least once every four cycles in both modes, under random load and retries from the other threads, proved and measured (*Requirements*, Targets) | 4 cycles in both modes (`m_resv`, 644 intervals in each mode); proved by `sched_resv` | `make test`, `make formal` (`doc/formal.rst`) |
| Interrupt latency: at most 12 cycles from the assertion of a reserved thread's line to its first handler packet issuing, worst case over random traffic (*Requirements*, Targets) | 12 cycles, the worst of 36 interrupts (18 in each mode, `i_irq_latency`, worst 12 and mean 8.2 in interleaved mode, worst 9 and mean 7.3 in dynamic mode). The worst case worked out in `doc/microarchitecture.rst` (Interrupts and debug access) is 12 cycles in both modes, and `IrqLatency` checks it in every run. The worst measured was 9 cycles while an entry micro-op could take another thread's turn, which interleaved mode no longer allows | `make test` |
| MAC utilization: four threads running a 16-bit FIR with TCM hits sustain at least 90% of eight MACs per cycle (*Requirements*, Targets) | 93.7% (`k_fir`, 32 taps and 256 outputs per thread, interleaved), with no bank-conflict retry | `make test` |
| Dynamic-mode speedup: one thread running dependent ALU-only packets reaches at least 1.8 times its interleaved packet rate (*Requirements*, Targets) | 2.00 (`m_dyn_chain`) | `make test` |
| Fetch and decode fairness: no bound in cycles is stated | 16 cycles between records and 29 between fetch requests of one thread, the longest over both modes (`m_fetch_fair`), reported only | `make test` |
| Clock: 2.5 ns (400 MHz) at the ASAP7 slow corner (*Eelpout-DSP core architecture*, Budgets), full core with the trace off | met: worst setup slack +13.6 ps, 0 of 24064 endpoints failing, no input-to-output path, with a 50 ps setup uncertainty, a 40 ps input transition and a 4 fF output load. The worst path is the fetch request address `imem_req_o` of `eel_fetch`, whose slack moves between runs (-5.2 ps in two runs on two earlier versions of the scheduler's wait queue) | `make synth` (`doc/synthesis.rst`) |
| Layout: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, for every unit (*Requirements*, Verification and sign-off) | met by the eight units laid out again on the current sources, with `eel_fetch` not finished. These eight were laid out on the current sources and settings and are routed with no DRC violation and no slew, capacitance or fanout violation, and meet setup and hold at both corners with the port delays kept after the clock tree, each checked on one OpenSTA thread against the final database with its extracted parasitics: `eel_regfile` at two threads and 16 registers (WC +9.5 ps setup, BC +7.8 ps hold), `eel_bypass` (WC +8.4 ps, BC +38.7 ps), `eel_fetch_issue`, `eel_sched`, `eel_flow`, `eel_xu`, `eel_du` and `eel_ctl`. The worst setup slack is +8.4 ps at WC in `eel_bypass` and the worst hold slack +3.9 ps at BC in `eel_du`. `eel_fetch` at one thread was still in detailed routing on these sources (Known issues); its layout on the same sources and settings before the report's new checks passed with WC +40.5 ps and BC +6.1 ps, and its global-route database passes the new constraint checks. `eel_regfile` was laid out with `PNR_CORES=4` and `eel_du`, `eel_ctl` and `eel_fetch_issue` with one thread, every other unit with the default two, which `syn/config.mk` makes one for `eel_bypass` | `make pnr` (units run apart and checked with `syn/pnr_report.py`, `doc/synthesis.rst`, Layout) |
| Gate level: the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known (*Requirements*, Verification and sign-off) | On the netlist of the current sources (279332 cells) five runs pass against the ISS: `four_threads` and `c_memop_queue_four` (with `lock_wait`) in both modes and `c_memop_shared` in mode 0; `c_memop_shared` in mode 1 ends equal to the ISS but fails the event check of its list entry, lock retries in two threads (Known issues). On the netlist of the sources before the last two changes of the scheduler's wait state (280558 cells) the same runs gave the same cycle counts, and `k_sad` (outputs equal to the NumPy model), `i_irq_latency` (18 entries replayed), `a_step` and `a_debug_regs` passed in both modes; `k_fir` was stopped there without a verdict, and `c_replay_other_thread` and `soak_9` were not run. Every control output known after reset | `dv/gate/run.py --only` and `--case` (`doc/synthesis.rst`, Gate-level check) |
| Cells of `eel_fetch`: 30000 | 86013, over | `make synth` |
| Cells of `eel_sched`: 10000 | 5175 | `make synth` |
| Cells of `eel_regfile`: 110000 | 96304 | `make synth` |
| Cells of each `eel_xu`: 28000 | 23251 (X0), 23205 (X1) | `make synth` |
| Cells of each `eel_du`: 9000 | 8182 (D0), 8103 (D1) | `make synth` |
| Cells of `eel_flow`: 15000 | 21610, over | `make synth` |
| Cells of `eel_ctl`: 8000 | 7487 | `make synth` |
| Cells of the full core with the trace off: about 240000 | 279332, over | `make synth` |
| Proofs at two threads and reduced register counts of the reservation bound, the scoreboard and commit atomicity (*Requirements*, Verification and sign-off) | 5 of 5 proofs pass on the current sources (two threads, eight registers in the register file), the fifth proving that the interrupt request flag of `eel_ctl`, on which the reservation bound's one left-out turn depends, is the valid bit of the next cycle's request. Each of the nine planted faults makes its proof fail | `make formal`, `formal/run.sh --faults` (`doc/formal.rst`) |
| Coverage: 90% of the RTL's lines and branches, every exclusion with a reason, the test plan's cover points (*Requirements*, Verification and sign-off) | lines 100.0% (814 points), branches 99.9% (909 of 910; the saturation of a request age that only feeds the `IrqLatency` assertion), all 42 test-plan and 13 RTL cover points hit, on the current sources | `make coverage` (`doc/coverage.rst`) |
| Mutants: 30 one-line RTL faults, a survivor given a new test or proved equivalent, at most two waived (*Requirements*, Verification and sign-off) | 29 killed and row 9 proved equivalent with eqy, none waived, on the current sources | `make mutants` (`doc/mutants.rst`) |
| Protocol models: the memory protocol and the replay pipeline checked for ownership, data, order and deadlock (*Requirements*, paragraph on model checking) | 46 of 46 runs give their expected result on the current sources (5177 s with two jobs), the registered W decision, the reserved thread's interrupt entry, the entry holds of both modes and the queue of threads that wait for a bank with the lock-read closed in both modes included. The design runs meet the starvation bound and the queue bound at two and three threads, with and without a reserved thread; four threads did not finish in 30 minutes and are not in the list (`doc/models.rst`) | `make model` (`doc/models.rst`) |
| Soak: no figure is stated, and a release has no known data corruption or hang (*Requirements*, Verification and sign-off) | On the queue of waiting threads, 750 new programs of three and four threads (550 with their memops crowded onto one or two TCM banks), 6750 runs in both modes with control tests, overlapping AXI transfers and resets in mid-traffic, and the `lock_wait` bound in 3402 runs of programs without interrupts. Three runs failed: a store packet on two banks starved in interleaved mode behind a memop loop alternating between them, fixed since (the thread now waits on every bank of its packet; the program and `c_memop_queue_store_two_banks` pass), and two runs whose reset found no L2 access in flight, a limit of the crowded stimulus. No run differed from the ISS or hung. The campaigns on earlier sources are in `dv/tb/README.rst` | `make soak` with `SOAK_SHAPES` and `SOAK_CROWD=1`, seeds from 8500000 (`dv/tb/README.rst`) |
| CI time: `.ci/run` aims at half an hour (*Requirements*, Verification and sign-off) | 66 minutes (3937 s) on the current sources from a fresh clone with an empty HOME, with four jobs on eight cores beside four to seven layouts; 43.2 minutes on a quieter machine on the sources before the queue of waiting threads; 49 minutes on two cores on the sources before the last interrupt and debug changes. Not met (Known issues) | `.ci/run` |

The four performance figures and the fairness report are those of the
`RESULT` lines of `make test` in the last `.ci/run` on the current sources,
which `dv/tb/README.rst` (Measurements) records. The stage-by-stage slack of
`make synth`, the per-unit layout figures and the gate-level cycle counts are
in `doc/synthesis.rst`, and the earlier soak campaigns in `dv/tb/README.rst`.

## Known issues

No release has been made. `make synth` passes on the current sources, and
every unit of `make pnr` but `eel_fetch` was laid out and passes on them.

- The layout of `eel_fetch` at one thread on the current sources and
  settings had not finished detailed routing when these results were
  written (12660 violations after its first pass, with other layouts
  beside it). Its sources, settings and budgets are those of its last
  layout, which passed the report without its new constraint checks (WC
  +40.5 ps setup, BC +6.1 ps hold), and its global-route database of the
  current run passes those checks. No plain `make pnr` of all nine units in
  one run has been made on the current settings.

- `eel_fetch` and `eel_regfile` are laid out at reduced sizes only (one
  thread, and two threads with 16 registers), as the requirements allow past
  40,000 cells, so no layout of the full-size units exists.
- OpenSTA on more than one thread finds no path for some pass-through pairs
  of `eel_bypass` (`doc/synthesis.rst`, Layout), so that unit is laid out on
  one thread. The other units are repaired by the flow on `PNR_CORES`
  threads. Their final databases are timed on one thread by
  `syn/pnr_report.py`, so a path that their repair missed fails the report
  but is not repaired.
- `eel_regfile` was laid out on four threads (`PNR_CORES=4`), in 3 hours 40
  minutes with up to 22.2 GB in detailed routing, and `eel_du`, `eel_ctl` and
  `eel_fetch_issue` on one thread. They were not laid out on the default two
  threads of plain `make pnr` with the current settings. Because the repair
  times with OpenSTA on that many threads, a run on two threads may end with
  other figures.
- Two runs of the crowded soak (`SOAK_CROWD=1`) fail in the testbench, not
  in the core: `soak_8504109` and `soak_8504549` with `+reset_at` reach their
  first L2 access only after the 4000-cycle window in which the testbench
  looks for traffic in flight to reset into, and stop with `reset at cycle
  ... without data_in_flight, l2_waiting, axi_in_flight`. The crowded
  stimulus was not changed, so that the recorded programs stay as run.
- The protocol model has one packet per thread in flight, so it does not
  cover a younger packet of a waiting thread. A younger memop first pass of
  a waiting thread is closed only by the threads ahead of that thread, and
  if the older packet then commits (its meeting was counted against a
  lock-read that was itself retried), the younger one may lock the bank once
  ahead of the threads behind it. This was found by reasoning, and no test
  or assertion targets it. Four non-reserved threads are checked by the
  top-level cases and the `eel_sched` unit testbench, not by the model.
- The RTL is not formatted with Verible. `verible-verilog-format --verify`
  with its default options (no flags file is kept) would change 17 of the
  28 files of `rtl/`, about 1400 lines, most of them in `eel_core.sv`,
  `eel_sched.sv`, `eel_flow.sv` and `eel_ctl.sv`. No file was reformatted,
  because the layouts and the old text of the mutation table were made on
  the sources as they stand.
- CI takes longer than its aim. The requirements aim at half an hour for
  `.ci/run` once coverage, formal and mutants are part of it, and the last
  run on the current sources took 66 minutes with four jobs on eight cores
  beside four to seven layouts, and the run before the queue cases were added 43.2
  minutes on a quieter machine (`.ci/run`). Most of the time goes to `make
  coverage` (2022 s in an earlier run of the current suite), which runs the
  unit suites and the whole top-level suite again on instrumented builds,
  and to the top-level suite of `make test` (1725 s there, 1049 results).
  The two-core time of the current suite was not measured.
- `PC` can read with bits 1:0 set. `rte` and a loop back edge jump to ELR,
  SA0 or SA1 as written, while `jumpr` clears the two bits, so a thread whose
  ELR, SA0 or SA1 was written with them set and that is halted behind such a
  jump shows them in `PC` and C[11] (`doc/interface.rst`, thread registers).
  The ISS does the same. This was found by reading the RTL and the ISS, and
  was not run.
- Two units are over their cell budgets (`make synth`, `doc/synthesis.rst`).
  `eel_fetch` has 86.0k cells against 30k: its four thread front ends take
  about 12k each (six 128-bit lines, the loop start lines and 32-bit loop
  arithmetic per thread), its nine queued pre-decoded packets about 27k, and
  it now also holds the S select and the R packet register. Reaching the
  budget needs line storage shared by the threads. `eel_flow` has 21.6k
  against 15k, mostly about 3000 flops of which the running and committed
  loop registers take 1024. The full core has 279.3k cells against about
  240k.
- A debug micro-op is now never doomed or removed by a redirect, so a
  debug access to a halted thread always gets its answer. The case that needs
  this, an owed redirect of the halted thread when the access reaches E1, was
  not reached by any top-level run (in `d_dbg_halt_access_owed` the redirect
  port stayed busy for at most 3 cycles in a row, and the access was answered
  at least 13 cycles after the halted thread's last branch), and is driven only by the `eel_flow` unit testbench and
  checked by `DebugNotRemoved` and `DebugCommits` in every run.
- Line coverage is 100% and branch coverage 909 of 910. The missed branch
  is the saturation of a request age that only the `IrqLatency` assertion
  reads, which no run reaches (`doc/coverage.rst`).
- The fetch and decode fairness bound is stated in grants and checked by
  assertions in `eel_fetch` in every simulation. The top-level measurement
  (`m_fetch_fair`) reports the longest waits in cycles without a bound,
  because the specification gives none in cycles.
- Programs that take interrupts are compared with the ISS run that replays the
  RTL's interrupt positions, not between modes, because the positions depend
  on timing.
- ISSUED[t] and EMPTY are checked against bounds, not exact values, because
  packets that issue and are removed leave no record in the timed log, and
  EMPTY has a lower bound only in runs without memops and interrupt entries.
- The two-thread runs of the core are not part of `make coverage` or `make
  mutants`, which build the four-thread core only. The loop-start line
  answered ERROR in `eel_fetch_thread` is reached only by the fetch unit
  testbench, because the instruction memory model of the core testbench
  answers ERROR by address only.
- The `$isunknown` assertions on the ports cannot fail under Verilator, which
  simulates two states, so known control outputs are checked only by the
  gate-level runs in Icarus (`make gatesim`). On the netlist of the current
  sources (279332 cells) six runs have a verdict, `four_threads`,
  `c_memop_queue_four` and `c_memop_shared` in both modes. On the netlist of
  the sources before the last two changes of the scheduler's wait state
  (280558 cells) 14 runs have a verdict: the interrupts of reserved thread 0 (`i_irq_latency`), single
  steps (`a_step`), a halt with window reads and writes (`a_debug_regs`),
  `k_sad`, `four_threads` and `c_memop_queue_four` in both modes and
  `c_memop_shared` in both, of which mode 1 fails only its event check.
  `k_fir` has no verdict on it, and on the netlist of the sources before the
  own-turn rule (277394 cells) it passed in both modes. No gate-level run
  has a reset in mid-traffic or a control test of the `ctl` key.
- `c_memop_shared` in mode 1 at gate level fails the event check of its list
  entry, which needs lock retries in two threads, although its registers and
  memory equal the ISS. A lock-read held back for a waiting thread never
  reaches the port, so the memops of this case now meet a lock at the port
  only rarely (one retry in mode 1 and two in mode 0, against 57 on an
  earlier netlist). The entry was not changed.
  The netlist has no commit trace, so the gate-level testbench
  ends a pulse at the handler's data request to an entry mark instead of at the
  entry, places the entries for the ISS replay from the writes of the thread,
  and makes none of the checks of the timed log. Its data memory model is a
  second implementation of the rules of `tb_dmem`, because Icarus cannot
  compile `tb_dmem`, and the random streams of the two simulators differ, so a
  gate-level run does not repeat the retries of the RTL run with the same seed.
- The protocol and replay models leave out parts of the design, which
  `doc/models.rst` lists. Neither model has cycles or turns, so the entry hold
  of dynamic mode is modelled but the 12-cycle latency is not, and the run
  with the hold off gives no error. That bound is checked by `IrqLatency` in
  `eel_sched` in every simulation.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The RTL and its file list `eel_core.f` |
| `doc/` | Specification (`isa.rst`, `interface.rst`, `microarchitecture.rst`, `models.rst`), the design review, and the results of the proofs, coverage, mutants, synthesis and layout |
| `dv/` | Testbenches, the instruction-set simulator (`dv/iss`), the assembler (`dv/asm`), kernel models (`dv/kernels`), test programs (`dv/tests/cases`) |
| `model/` | Murphi models of the memory protocol and the replay pipeline |
| `formal/` | SymbiYosys harnesses and proof scripts |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `scripts/` | Elaboration, coverage and mutation scripts |
| `include/` | C register header |

## Running

The tests need Verilator 5, slang, Yosys with `read_slang`, gcc, make and
Python 3 with NumPy, and SymbiYosys with yices and bitwuzla for the proofs.
The CI entry point `.ci/run` installs verilator, yosys, gcc, make, ccache,
python3 and NumPy from Debian when they are missing, and stops with an error
when slang, SymbiYosys, yices or bitwuzla is missing. It then runs the test
command:

```
make lint test elab formal coverage mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/eel_core.f` at 4 threads and 32 registers, at 2 threads and 16 registers, and with the trace on (`TRACE=1`), and on every unit of `make pnr` alone at the parameters it is laid out with in `syn/config.mk` |
| `make test` | Unit testbenches (`dv/run_unit.py`), then every program of `dv/tests/cases` and the random programs on the RTL in both modes with and without injected retries, each thread's commit log compared with the ISS (`dv/run_tests.py`), and a set of them on a second build of the core with two threads. Every simulation starts from a random initial state drawn from the seed of its run (`dv/tb/README.rst`, Initial state) |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make model` | The Murphi models (needs the Debian package `rumur`), outside CI |
| `make measure` | Only the measurement runs, printing one `RESULT` line each |
| `make soak SOAK_FIRST=N SOAK_SEEDS=M` | M random programs from seed N in more shapes (memops, memops of several threads on shared words, XU operations, duplex packets, nested and register-counted loops, circular and bit-reversed addressing, calls nested three deep, interrupts, streaming loops with post-increment, `mux`, `combine` and predicate logic, one to four threads), each run in both modes with injection, control traffic and resets and compared with the ISS (`dv/tb/README.rst`), outside CI |
| `make formal` | SymbiYosys proofs at two threads and eight registers of the reservation bound, the scoreboard, commit atomicity and the interrupt request flag (`doc/formal.rst`) |
| `make coverage` | Line, branch and cover-point coverage over the unit and top-level tests (`doc/coverage.rst`) |
| `make mutants` | The mutation table of one-line RTL faults, each planted in a copy of the RTL (`doc/mutants.rst`) |
| `make synth` | Synthesis of the full-size core on ASAP7 with the trace off and timing at the slow corner (`doc/synthesis.rst`), outside CI |
| `make synth-unit UNIT=... PARAMS=...` | The same for one unit alone, outside CI |
| `make pnr` | Layout with the OpenROAD flow unit by unit from one `syn/config.mk` and one SDC, `eel_regfile` at 2 threads and 16 registers beside its largest bypass port (`eel_bypass`) alone, `eel_fetch` at one thread beside its S select and R register (`eel_fetch_issue`) alone at four threads, every other unit at full size, both corners (`doc/synthesis.rst`), outside CI |
| `make gatesim` | The netlist of `make synth` in Icarus Verilog with the ASAP7 cell models, started from X, running `k_fir`, `k_sad`, `c_memop_shared`, `c_replay_other_thread`, the soak program of seed 9, `four_threads`, `i_irq_latency` (interrupts of reserved thread 0), `a_step` (single steps) and `a_debug_regs` (halt, register window reads and writes) in both modes, with a data memory model that has the bank conflicts, L2 misses and locks of the core testbench's, and data and fetch retries in twelve of the eighteen runs, checked against the ISS (for `i_irq_latency` its replay with the entries placed from the thread's writes) through memory and debug-window reads and against the NumPy model, outside CI (`doc/synthesis.rst`) |

The Murphi models need `rumur`, which Debian serves under that name.

### CI time

CI must finish `.ci/run` within two hours on a machine with two cores, and
aims at half an hour. Every runner takes its job count from the cores that it
may use (`nproc`, or `JOBS=` on the make command line), and its Verilator
builds, C++ compiles and parallel runs stay within that count, so a two-core
machine runs two jobs at a time. Within one build folder, `make test` builds
the ISS, the plain core and memory unit testbenches and the unit testbenches
once, and `make coverage` and the baselines of `make mutants` reuse them.
Coverage builds only its instrumented testbenches. The verilated C++ is compiled
through ccache, with the cache in the build folder, so a mutant's build
recompiles little more than the files that its change touches, and its
compiler outputs are removed once its verdict is in, so the thirty mutants do
not hold thirty builds on disk. The proofs run as many at a time as there are
jobs.

| Target | 2 cores |
|---|---|
| `lint` | 16 s |
| `test` | 768 s |
| `elab` | 8 s |
| `formal` | 45 s |
| `coverage` | 763 s |
| `mutants` | 493 s |
| total | 2093 s |

Each figure is the wall time of one target, run in the order of the test
command from a fresh clone in one build folder with an empty HOME, pinned to
two cores with `taskset -c 0,1`, on an earlier suite of about 630 top-level
runs, with the tools already installed. The whole of `.ci/run` on the
sources before the last interrupt and debug changes (736 top-level results,
12 of them known issues), from a fresh clone with an empty HOME and pinned to
two cores with `taskset`, took 49 minutes beside layout runs on the other
cores of the machine. On the current sources it passed in 66 minutes
(3937 s) from a fresh clone with an empty HOME, with four jobs on eight
cores beside four to seven layouts: lint, the 8 unit suites, 1049 top-level results
passed with none failed and none known, elab, 5 of 5 proofs, coverage of 814
of 814 lines and 909 of 910 branches with all 55 cover points hit, and 29
mutants killed with row 9 surviving as recorded equivalent (423 s). An
earlier run of the same suite took 1725 s for the top-level results, 2022 s
for coverage and 665 s for the mutants. It has not been timed on two cores. The longest chain of `make
test` and `make coverage` is the register file unit testbench, whose two
configurations each build and then run 100,000 cycles one after the other.
