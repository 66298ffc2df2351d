`include "eel_assert.svh"

module eel_cover_sched
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input thread_state_e [MaxThreads-1:0] state_i,
  input logic          [  NumPorts-1:0] lock_closed_i,
  input tid_t          [ NumStages-1:0] stage_tid_i,
  input logic          [ NumStages-1:0] wait_st_i,
  input logic          [MaxThreads-1:0] waiting_i,
  input bank_mask_t                     closed_r_i,
  // observers look at a few fields of whole structs
  /* verilator lint_off UNUSEDSIGNAL */
  input sched_cfg_t                     sched_cfg_i,
  input grant_t                         grant_i,
  input kill_t                          abandon_i,
  input vec_issue_t                     vec_issue_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  // thread state transitions of any thread
  thread_state_e [MaxThreads-1:0] state_q;
  logic [3:0][3:0]                seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {MaxThreads{TS_HALTED}};
    end else begin
      state_q <= state_i;
    end
  end

  always_comb begin
    seen = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (state_q[t] != state_i[t]) seen[state_q[t]][state_i[t]] = 1'b1;
    end
  end

  `EEL_COVER(HaltedToRunning, seen[TS_HALTED][TS_RUNNING])
  `EEL_COVER(RunningToWaiting, seen[TS_RUNNING][TS_WAITING])
  `EEL_COVER(RunningToParked, seen[TS_RUNNING][TS_PARKED])
  `EEL_COVER(ParkedToRunning, seen[TS_PARKED][TS_RUNNING])
  `EEL_COVER(WaitingToRunning, seen[TS_WAITING][TS_RUNNING])
  `EEL_COVER(RunningToHalted, seen[TS_RUNNING][TS_HALTED])
  `EEL_COVER(ParkedToHalted, seen[TS_PARKED][TS_HALTED])
  `EEL_COVER(WaitingToHalted, seen[TS_WAITING][TS_HALTED])

  // packets taken from a queue head or the vector buffer
  logic pop_valid;

  assign pop_valid = grant_i.head != '0 || grant_i.vec;

  // modes, with and without reservation
  `EEL_COVER(IssueInterleaved, pop_valid && !sched_cfg_i.dynamic && !sched_cfg_i.resv_en)
  `EEL_COVER(IssueInterleavedResv, pop_valid && !sched_cfg_i.dynamic && sched_cfg_i.resv_en)
  `EEL_COVER(IssueDynamic, pop_valid && sched_cfg_i.dynamic && !sched_cfg_i.resv_en)
  `EEL_COVER(IssueDynamicResv, pop_valid && sched_cfg_i.dynamic && sched_cfg_i.resv_en)

  // Turns rotate every cycle, so one thread issuing in two cycles in a row
  // has taken at least one turn that was not its own.
  logic pop_valid_q;
  tid_t pop_tid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q <= 1'b0;
      pop_tid_q   <= '0;
    end else begin
      pop_valid_q <= pop_valid;
      pop_tid_q   <= grant_i.tid;
    end
  end

  `EEL_COVER(TurnTaken, pop_valid && pop_valid_q && grant_i.tid == pop_tid_q &&
                        sched_cfg_i.dynamic)

  // halts and interrupts
  `EEL_COVER(ParkedAbandoned, abandon_i.valid)
  `EEL_COVER(VectorIssued, vec_issue_i.valid)

  // memop lock-reads closed by eel_du for a thread ahead in the bank queue
  `EEL_COVER(LockReadClosed, lock_closed_i != '0)
  `EEL_COVER(ClosedJoinsQueue, lock_closed_i != '0 && !waiting_i[stage_tid_i[StE2]])
  `EEL_COVER(ReplayClosedBehind, lock_closed_i != '0 && wait_st_i[StE2] &&
                                 waiting_i[stage_tid_i[StE2]])

  // A first pass closed while no other thread waits was closed by a request
  // that met a lock in its R cycle.
  logic same_cycle_e1_q;
  logic same_cycle_e2_q;
  logic same_cycle_r;

  always_comb begin
    logic [MaxThreads-1:0] others;

    others                   = waiting_i;
    others[stage_tid_i[StR]] = 1'b0;
    same_cycle_r             = closed_r_i != '0 && others == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_cycle_e1_q <= 1'b0;
      same_cycle_e2_q <= 1'b0;
    end else begin
      same_cycle_e1_q <= same_cycle_r;
      same_cycle_e2_q <= same_cycle_e1_q;
    end
  end

  `EEL_COVER(ClosedSameCycle, lock_closed_i != '0 && same_cycle_e2_q)

endmodule

bind eel_sched eel_cover_sched #(
  .NUM_THREADS(NUM_THREADS)
) u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .state_i(state_o),
  .lock_closed_i(lock_closed_i),
  .stage_tid_i(tid_q),
  .wait_st_i(wait_st_q),
  .waiting_i(waiting),
  .closed_r_i(closed_r),
  .sched_cfg_i(sched_cfg_i),
  .grant_i(grant_o),
  .abandon_i(abandon_o),
  .vec_issue_i(vec_issue_o)
);
