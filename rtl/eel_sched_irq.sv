`include "eel_assert.svh"

module eel_sched_irq
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input irq_req_t [MaxThreads-1:0] irq_req_i,
  input logic     [MaxThreads-1:0] irq_next_i,
  input logic     [MaxThreads-1:0] irq_ie_i,
  // only the valid and tid fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input dbg_req_t                  dbg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                      vec_ready_i,
  // only the reservation fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input sched_cfg_t                sched_cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic     [MaxThreads-1:0] run_halt_i,

  input tid_t                           turn_i,
  input thread_state_e [MaxThreads-1:0] state_i,
  input logic          [MaxThreads-1:0] halt_i,
  input logic          [MaxThreads-1:0] step_i,
  input logic          [MaxThreads-1:0] head_valid_i,
  input logic          [MaxThreads-1:0] head_memop_i,

  input logic [ NumStages-1:0] stage_valid_i,
  input tid_t [ NumStages-1:0] stage_tid_i,
  input logic [ NumStages-1:0] stage_irq_i,
  input logic [ NumStages-1:0] stage_mwr_i,
  input logic [MaxThreads-1:0] decided_i,
  input logic [MaxThreads-1:0] write_due_i,
  input logic [MaxThreads-1:0] wait_hold_i,
  input logic [MaxThreads-1:0] wdec_kill_i,
  input logic [MaxThreads-1:0] head_cr_rd_i,
  input logic [MaxThreads-1:0] memop_free_i,
  input logic                  write_slot_i,
  input logic                  issue_i,
  input tid_t                  sel_tid_i,
  input logic [MaxThreads-1:0] grant_i,
  // only the valid, tid, exc and cause fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wdec_t                 wdec_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic     [MaxThreads-1:0] irq_hold_o,
  output logic     [MaxThreads-1:0] irq_live_o,
  output logic     [MaxThreads-1:0] vec_sel_o,
  output logic     [MaxThreads-1:0] vec_early_o,
  output logic     [MaxThreads-1:0] vec_owed_o,
  output logic     [MaxThreads-1:0] entry_hold_o,
  output irq_req_t [MaxThreads-1:0] irq_req_o,
  output logic     [MaxThreads-1:0] irq_owed_o,
  output irq_req_t [MaxThreads-1:0] irq_park_o,
  output logic                      marker_slot_o,
  output tid_t                      marker_tid_o,
  output logic                      dbg_slot_o,
  output logic                      dbg_sent_o,
  output logic                      op_slot_o,
  output tid_t                      op_tid_o
);

  typedef logic [MaxThreads-1:0] thread_vec_t;

  thread_vec_t exists;
  irq_req_t [MaxThreads-1:0] irq_req;
  thread_vec_t irq_pend;
  thread_vec_t irq_pend_q;
  thread_vec_t irq_live;
  thread_vec_t irq_early;
  thread_vec_t irq_near;
  thread_vec_t irq_cand;
  thread_vec_t idle;
  thread_vec_t next_hold;
  thread_vec_t older_live;
  thread_vec_t vec_early;
  thread_vec_t vec_sel;
  thread_vec_t vec_done_q;
  thread_vec_t vec_owed_q;
  thread_vec_t vec_owed_d;
  logic        marker_slot;
  tid_t        marker_tid;
  logic        dbg_slot;
  logic        dbg_sent_q;
  logic        op_slot;
  logic        resv_in_r;
  thread_vec_t held;
  thread_vec_t held_q;
  thread_vec_t owed_q;
  thread_vec_t owed_d;
  logic [IrqLineW-1:0] owed_line_q;
  logic [IrqLineW-1:0] owed_line_d;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      exists[t] = t < NUM_THREADS;
    end
  end

  // requests with the kept request of the reserved thread
  // The own turn that the entry hold takes from a memop first pass belongs to
  // the entry, so the request that arrives in the next cycle is kept until
  // the entry micro-op is sent. The kept line stands in only while eel_ctl
  // shows no request.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      irq_req[t].valid = irq_req_i[t].valid || owed_q[t];
      irq_req[t].line  = owed_q[t] && !irq_req_i[t].valid ? owed_line_q : irq_req_i[t].line;
    end
  end

  // interrupt entry
  // A pending interrupt stops the thread's issue and sends an entry micro-op
  // down the pipe behind its older packets. The reserved thread's handler
  // packet can follow it at once from the vector buffer while the micro-op is
  // between R and E3 and no older packet other than a write micro-op is left
  // in R to W or in the cycle after W. A packet in W still counts because its
  // park is seen only in the next cycle, and a handler packet removed then
  // would have used up the buffer. A packet one cycle past W still counts
  // because its EVB write reaches the ready flag of the buffer only in the
  // cycle after.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      irq_pend[t] = exists[t] && ((irq_req_i[t].valid && irq_ie_i[t]) || owed_q[t]) &&
                    state_i[t] == TS_RUNNING && !step_i[t] && !halt_i[t] && !run_halt_i[t];
      irq_live[t] = 1'b0;
      irq_early[t] = 1'b0;
      irq_near[t] = 1'b0;
      older_live[t] = decided_i[t];
      for (int s = 0; s < NumStages; s++) begin
        if (stage_valid_i[s] && stage_tid_i[s] == tid_t'(t) && stage_irq_i[s]) begin
          irq_live[t] = 1'b1;
          irq_early[t] |= s != StW;
          irq_near[t] |= s <= StE1;
        end
        if (stage_valid_i[s] && stage_tid_i[s] == tid_t'(t) && !stage_irq_i[s] &&
            !stage_mwr_i[s]) begin
          older_live[t] = 1'b1;
        end
      end
      irq_cand[t] = irq_pend[t] && !irq_live[t] && !write_due_i[t] && !wait_hold_i[t] &&
                    !wdec_kill_i[t];
      vec_early[t] = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t) && irq_early[t] &&
                     !vec_done_q[t] && !older_live[t];
      vec_sel[t] = vec_early[t] || (vec_owed_q[t] && vec_ready_i);
      // ELR, SSR, CAUSE and STATUS of the entry reach E1 from W at the earliest
      irq_hold_o[t] = ((irq_pend[t] || irq_live[t]) && !vec_sel[t]) ||
                      (head_cr_rd_i[t] && irq_near[t]);
    end
  end

  // owners that leave their turn unused
  // Only registered state is used, so the micro-op stays off the ready path.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      idle[t] = !exists[t] || state_i[t] != TS_RUNNING || !head_valid_i[t] || halt_i[t] ||
                run_halt_i[t] || irq_pend[t] || irq_live[t];
    end
  end

  // An entry micro-op takes a turn of its own thread. In dynamic mode it may
  // also take a turn whose owner leaves it unused, but never the reserved
  // thread's. The reserved thread's micro-op may then take the turn after
  // its own, unless its own packet of that turn is in R, so the micro-op never
  // follows an own packet by one cycle.
  assign resv_in_r = stage_valid_i[StR] && stage_tid_i[StR] == sched_cfg_i.resv_tid &&
                     !stage_mwr_i[StR] && !stage_irq_i[StR];

  always_comb begin
    logic resv_turn;
    logic resv_next;
    logic resv_due;
    logic turn_free;

    turn_free = sched_cfg_i.dynamic &&
                (idle[turn_i] || (next_hold[turn_i] && head_memop_i[turn_i]));
    resv_turn = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == turn_i;
    resv_next = sched_cfg_i.resv_en && sched_cfg_i.resv_tid + tid_t'(1) == turn_i && !resv_in_r &&
                turn_free;
    resv_due = sched_cfg_i.resv_en && irq_cand[sched_cfg_i.resv_tid] && (resv_turn || resv_next);

    // a debug access waits for the next turn rather than delay the reserved entry
    dbg_slot = dbg_i.valid && !dbg_sent_q && dbg_i.tid == turn_i &&
               state_i[turn_i] == TS_HALTED && exists[turn_i] && !resv_due;

    marker_slot = 1'b0;
    marker_tid = '0;
    if (resv_due) begin
      marker_slot = 1'b1;
      marker_tid = sched_cfg_i.resv_tid;
    end else if (!resv_turn && irq_cand[turn_i]) begin
      marker_slot = 1'b1;
      marker_tid = turn_i;
    end else if (!resv_turn && turn_free) begin
      for (int t = MaxThreads - 1; t >= 0; t--) begin
        if (irq_cand[t] && !(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t))) begin
          marker_slot = 1'b1;
          marker_tid = tid_t'(t);
        end
      end
    end
    if (write_slot_i || dbg_slot) begin
      marker_slot = 1'b0;
    end

    op_slot = !write_slot_i && (dbg_slot || marker_slot);
  end

  // first passes held for the reserved entry
  // In dynamic mode the thread whose turn follows the reserved one is held,
  // so that its turn is left to the reserved micro-op. The reserved thread
  // holds its own first pass in the cycle before its request arrives,
  // because its write pass would take the own turn that the micro-op needs.
  // A handler packet of the vector buffer is not held, though the line can
  // still be high and IE still set when it issues.
  always_comb begin
    tid_t resv;
    tid_t next;

    resv = sched_cfg_i.resv_tid;
    next = resv + tid_t'(1);
    next_hold = '0;
    next_hold[next] = sched_cfg_i.dynamic && sched_cfg_i.resv_en && irq_pend[resv] &&
                      !irq_live[resv];
    entry_hold_o = next_hold;
    entry_hold_o[resv] = sched_cfg_i.resv_en && irq_next_i[resv] && irq_ie_i[resv] &&
                         !irq_req[resv].valid && !irq_live[resv];
  end

  // kept request
  // It is taken when the hold meets, in the own turn, a first pass that only
  // a memop hold or a hazard keeps back. Its micro-op is sent even after an
  // older packet has cleared IE, and is then cancelled in W, so that the held
  // turn is always followed by the micro-op. A park or exception decision of
  // the thread, a halt, a step or a change of the reservation ends it without
  // one.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic reserved;

      reserved  = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t);
      held[t]   = reserved && turn_i == tid_t'(t) && entry_hold_o[t] && memop_free_i[t];
      owed_d[t] = owed_q[t] || (held_q[t] && irq_req_i[t].valid);
      if (!reserved || !exists[t] || halt_i[t] || run_halt_i[t] || step_i[t] || wdec_kill_i[t] ||
          (op_slot && !dbg_slot && marker_tid == tid_t'(t))) begin
        owed_d[t] = 1'b0;
      end
    end

    owed_line_d = owed_line_q;
    for (int t = 0; t < MaxThreads; t++) begin
      if (held_q[t] && !owed_q[t]) begin
        owed_line_d = irq_req_i[t].line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      owed_q      <= '0;
      owed_line_q <= '0;
    end else begin
      held_q      <= held;
      owed_q      <= owed_d;
      owed_line_q <= owed_line_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_done_q <= '0;
      dbg_sent_q <= 1'b0;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (!irq_live[t]) begin
          vec_done_q[t] <= 1'b0;
        end else if (issue_i && sel_tid_i == tid_t'(t) && vec_sel[t]) begin
          vec_done_q[t] <= 1'b1;
        end
      end
      if (!dbg_i.valid) begin
        dbg_sent_q <= 1'b0;
      end else if (op_slot && dbg_slot) begin
        dbg_sent_q <= 1'b1;
      end
    end
  end

  // entry without a handler packet
  // An entry that removes the younger packets, made by the micro-op or by a
  // packet that would park while the interrupt is pending, is reported as exc
  // with the interrupt cause, the only exc whose cause has bit 7 set. The
  // reserved thread then issues the handler packet from the vector buffer in
  // its next own turn. The entry clears IE in its W, so the registered
  // decision is matched with the request as it was pending in that cycle.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic reserved;

      reserved = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t);
      irq_park_o[t].valid = irq_pend[t] && irq_ie_i[t];
      irq_park_o[t].line = irq_req[t].line;
      vec_owed_d[t] = vec_owed_q[t];
      if (grant_i[t] || state_i[t] != TS_RUNNING || halt_i[t]) begin
        vec_owed_d[t] = 1'b0;
      end
      if (wdec_i.valid && wdec_i.exc && wdec_i.cause[7] && wdec_i.tid == tid_t'(t) &&
          irq_pend_q[t]) begin
        vec_owed_d[t] = 1'b1;
      end
      if (!reserved || !exists[t]) begin
        vec_owed_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_owed_q <= '0;
      irq_pend_q <= '0;
    end else begin
      vec_owed_q <= vec_owed_d;
      irq_pend_q <= irq_pend;
    end
  end

  assign irq_req_o     = irq_req;
  assign irq_owed_o    = owed_q;
  assign irq_live_o    = irq_live;
  assign vec_sel_o     = vec_sel;
  assign vec_early_o   = vec_early;
  assign vec_owed_o    = vec_owed_q;
  assign marker_slot_o = marker_slot;
  assign marker_tid_o  = marker_tid;
  assign dbg_slot_o    = dbg_slot;
  assign dbg_sent_o    = dbg_sent_q;
  assign op_slot_o     = op_slot;
  assign op_tid_o      = dbg_slot ? dbg_i.tid : marker_tid;

`ifndef SYNTHESIS
  `EEL_ASSERT(MarkerNotInResvTurn, !(op_slot && !dbg_slot && sched_cfg_i.resv_en &&
                                     turn_i == sched_cfg_i.resv_tid && marker_tid != turn_i))
  `EEL_ASSERT(EntryOwnTurn, !(op_slot && !dbg_slot && !sched_cfg_i.dynamic &&
                             marker_tid != turn_i))
  `EEL_ASSERT(ResvEntryNotBehindOwn, !(op_slot && !dbg_slot && sched_cfg_i.resv_en &&
                                        marker_tid == sched_cfg_i.resv_tid &&
                                        turn_i == sched_cfg_i.resv_tid + tid_t'(1) && resv_in_r))
  `EEL_ASSERT(DebugHalted, !(op_slot && dbg_slot && state_i[dbg_i.tid] != TS_HALTED))
  `EEL_ASSERT(VecSelReserved, (vec_sel & ~irq_live & ~vec_owed_q) == '0)
  `EEL_COVER(IrqParkEntry, vec_owed_q != '0)
  `EEL_COVER(IrqKeptEntry, op_slot && !dbg_slot && owed_q[marker_tid] &&
                           !irq_req_i[marker_tid].valid)
`endif

endmodule
