`include "eel_assert.svh"

module eel_sched
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [MaxThreads-1:0] head_valid_i,
  input  pkt_t [MaxThreads-1:0] head_pkt_i,
  output logic                  pop_valid_o,
  output tid_t                  pop_tid_o,

  output pkt_t  r_pkt_o,
  output pipe_t pipe_o,

  // only the valid, tid and outcome fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input redirect_t                  redirect_i,
  input wdec_t                      wdec_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic      [MaxThreads-1:0] wake_i,

  input  run_ctl_t                       run_ctl_i,
  input  sched_cfg_t                     sched_cfg_i,
  output thread_state_e [MaxThreads-1:0] state_o,
  output logic          [MaxThreads-1:0] fetch_en_o,
  output kill_t                          abandon_o,

  output logic perf_issue_o,
  output tid_t perf_issue_tid_o,
  output logic perf_empty_o
);

  // distance-4 writes of a packet in E1 or E2
  typedef struct packed {
    reg_mask_t           wr;
    logic [NumPreds-1:0] pwr;
    logic                usr_wr;
    logic                hist_wr;
    logic                cr_wr;
  } far_wr_t;

  typedef logic [MaxThreads-1:0] thread_vec_t;

  // stage occupancy
  logic          [ NumStages-1:0] valid_q;
  logic          [ NumStages-1:0] valid_d;
  tid_t          [ NumStages-1:0] tid_q;
  tid_t          [ NumStages-1:0] tid_d;
  logic          [ NumStages-1:0] wait_q;
  logic          [ NumStages-1:0] wait_d;
  logic          [ NumStages-1:0] live;
  pkt_t                           r_pkt_q;
  far_wr_t                        far_e1_q;
  far_wr_t                        far_e2_q;
  logic                           wake_e3_q;
  logic                           wake_w_q;

  // turn and selection
  tid_t                           turn_q;
  tid_t                           last_steal_q;
  thread_vec_t                    exists;
  thread_vec_t                    redirect_kill;
  thread_vec_t                    wdec_kill;
  thread_vec_t                    ready;
  thread_vec_t                    steal_cand;
  thread_vec_t                    grant;
  logic                           owner_ready;
  logic                           steal_ok;
  logic                           steal_found;
  tid_t                           steal_tid;
  logic                           sel_valid;
  tid_t                           sel_tid;
  logic                           issue;

  // per-thread hazards and holds
  thread_vec_t                    in_r;
  thread_vec_t                    in_e1;
  thread_vec_t                    in_e2;
  thread_vec_t                    in_flight;
  thread_vec_t                    wait_hold;
  thread_vec_t                    hazard;
  thread_vec_t                    memop_head;
  thread_vec_t                    memop_hold;

  // thread control
  thread_state_e [MaxThreads-1:0] state_q;
  thread_state_e [MaxThreads-1:0] state_d;
  thread_vec_t                    halt_q;
  thread_vec_t                    halt_d;
  thread_vec_t                    step_q;
  thread_vec_t                    step_d;
  thread_vec_t                    woken_q;
  thread_vec_t                    woken_d;
  thread_vec_t                    replay_q;
  thread_vec_t                    replay_d;
  thread_vec_t                    abandon_req;
  logic                           abandon_valid;
  tid_t                           abandon_tid;

  // removal events
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      exists[t]        = t < NUM_THREADS;
      redirect_kill[t] = redirect_i.valid && redirect_i.tid == tid_t'(t);
      wdec_kill[t]     = wdec_i.valid && (wdec_i.park || wdec_i.exc) && wdec_i.tid == tid_t'(t);
    end
  end

  // redirect_i comes from a flop in eel_flow, so its removal of R and E1 is
  // shown on pipe_o in the same cycle. wdec_i arrives late and only clears
  // stages on their way into the next cycle.
  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      live[s] = valid_q[s];
      if (s <= StE1 && redirect_kill[tid_q[s]]) begin
        live[s] = 1'b0;
      end
      pipe_o[s].valid = live[s];
      pipe_o[s].tid   = tid_q[s];
    end
  end

  // occupancy per thread
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      in_r[t]      = valid_q[StR] && tid_q[StR] == tid_t'(t);
      in_e1[t]     = valid_q[StE1] && tid_q[StE1] == tid_t'(t);
      in_e2[t]     = valid_q[StE2] && tid_q[StE2] == tid_t'(t);
      in_flight[t] = 1'b0;
      wait_hold[t] = 1'b0;
      for (int s = 0; s < NumStages; s++) begin
        if (valid_q[s] && tid_q[s] == tid_t'(t)) begin
          in_flight[t] = 1'b1;
          wait_hold[t] |= wait_q[s];
        end
      end
    end
  end

  // scoreboard
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      reg_mask_t                reg_busy;
      logic      [NumPreds-1:0] pred_busy;
      logic                     usr_busy;
      logic                     hist_busy;
      logic                     cr_busy;

      reg_busy  = '0;
      pred_busy = '0;
      usr_busy  = 1'b0;
      hist_busy = 1'b0;
      cr_busy   = 1'b0;

      if (in_r[t]) begin
        reg_busy |= r_pkt_q.wr_short | r_pkt_q.wr_long;
        pred_busy |= r_pkt_q.pwr_short | r_pkt_q.pwr_long;
        usr_busy |= r_pkt_q.usr_wr;
        hist_busy |= r_pkt_q.hist_wr;
        cr_busy |= r_pkt_q.cr_wr;
      end
      if (in_e1[t]) begin
        reg_busy |= far_e1_q.wr;
        pred_busy |= far_e1_q.pwr;
        usr_busy |= far_e1_q.usr_wr;
        hist_busy |= far_e1_q.hist_wr;
        cr_busy |= far_e1_q.cr_wr;
      end
      if (in_e2[t]) begin
        reg_busy |= far_e2_q.wr;
        pred_busy |= far_e2_q.pwr;
        usr_busy |= far_e2_q.usr_wr;
        hist_busy |= far_e2_q.hist_wr;
        cr_busy |= far_e2_q.cr_wr;
      end

      hazard[t] = |(head_pkt_i[t].rd_mask & reg_busy) ||
                  |(head_pkt_i[t].prd_mask & pred_busy) ||
                  (head_pkt_i[t].usr_rd && usr_busy) ||
                  (head_pkt_i[t].hist_rd && hist_busy) ||
                  (head_pkt_i[t].cr_rd && cr_busy);

      // store rule
      if ((head_pkt_i[t].has_store || head_pkt_i[t].has_memop) && (in_r[t] || in_e1[t])) begin
        hazard[t] = 1'b1;
      end
    end
  end

  // memop first pass
  // a thread woken from PARKED holds back new memops of the other threads
  // until its replay has issued, so that a memop owner cannot lock the word
  // again ahead of it. The replay of a woken thread is itself exempt, because
  // two woken threads would otherwise hold each other. The reserved thread is
  // exempt as well.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      thread_vec_t others;

      others = replay_q;
      others[t] = 1'b0;
      memop_head[t] = head_pkt_i[t].has_memop;
      memop_hold[t] = memop_head[t] && !replay_q[t] && |others &&
                      !(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t));
    end
  end

  // ready
  // wdec_i is kept off the selection path because it arrives late. A thread
  // that it removes is dropped after selection, and the turn stays empty.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      ready[t] = exists[t] &&
                 state_q[t] == TS_RUNNING &&
                 head_valid_i[t] &&
                 !hazard[t] &&
                 !wait_hold[t] &&
                 !redirect_kill[t] &&
                 !halt_q[t] &&
                 !run_ctl_i.halt[t] &&
                 !memop_hold[t] &&
                 !(step_q[t] && in_flight[t]);
    end
  end

  // turn owner, then the rotating steal in dynamic mode
  always_comb begin
    owner_ready = ready[turn_q];
    steal_ok = sched_cfg_i.dynamic && !owner_ready &&
               !(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == turn_q);

    steal_cand = ready & ~memop_head;
    if (sched_cfg_i.resv_en) begin
      steal_cand[sched_cfg_i.resv_tid] = 1'b0;
    end

    steal_found = 1'b0;
    steal_tid   = '0;
    for (int i = 1; i <= MaxThreads; i++) begin
      tid_t cand;
      cand = last_steal_q + tid_t'(i);
      if (!steal_found && steal_cand[cand]) begin
        steal_found = 1'b1;
        steal_tid   = cand;
      end
    end

    sel_valid      = owner_ready || (steal_ok && steal_found);
    sel_tid        = owner_ready ? turn_q : steal_tid;
    issue          = sel_valid && !wdec_kill[sel_tid];

    grant          = '0;
    grant[sel_tid] = issue;
  end

  assign pop_valid_o      = issue;
  assign pop_tid_o        = sel_tid;
  assign r_pkt_o          = r_pkt_q;
  assign perf_issue_o     = issue;
  assign perf_issue_tid_o = sel_tid;
  assign perf_empty_o     = !issue;

  // next stage occupancy
  always_comb begin
    valid_d[StR] = issue;
    tid_d[StR]   = sel_tid;
    wait_d[StR]  = head_pkt_i[sel_tid].is_wait;
    for (int s = StE1; s < NumStages; s++) begin
      valid_d[s] = live[s-1] && !wdec_kill[tid_q[s-1]];
      tid_d[s]   = tid_q[s-1];
      wait_d[s]  = wait_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      tid_q        <= '0;
      wait_q       <= '0;
      turn_q       <= '0;
      last_steal_q <= '0;
    end else begin
      valid_q <= valid_d;
      tid_q   <= tid_d;
      wait_q  <= wait_d;
      turn_q  <= turn_q + 1'b1;
      if (sel_valid && !owner_ready) begin
        last_steal_q <= sel_tid;
      end
    end
  end

  // packet and write summaries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_pkt_q  <= '0;
      far_e1_q <= '0;
      far_e2_q <= '0;
    end else begin
      if (sel_valid) begin
        r_pkt_q <= head_pkt_i[sel_tid];
      end
      far_e1_q.wr      <= r_pkt_q.wr_long;
      far_e1_q.pwr     <= r_pkt_q.pwr_long;
      far_e1_q.usr_wr  <= r_pkt_q.usr_wr;
      far_e1_q.hist_wr <= r_pkt_q.hist_wr;
      far_e1_q.cr_wr   <= r_pkt_q.cr_wr;
      far_e2_q         <= far_e1_q;
    end
  end

  // wake record of the packets in E3 and W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_e3_q <= 1'b0;
      wake_w_q  <= 1'b0;
    end else begin
      wake_e3_q <= wake_i[tid_q[StE2]];
      wake_w_q  <= wake_e3_q || wake_i[tid_q[StE3]];
    end
  end

  // abandon one parked thread per cycle
  always_comb begin
    abandon_valid = 1'b0;
    abandon_tid   = '0;
    for (int t = 0; t < MaxThreads; t++) begin
      abandon_req[t] = exists[t] && state_q[t] == TS_PARKED && halt_q[t];
      if (abandon_req[t] && !abandon_valid) begin
        abandon_valid = 1'b1;
        abandon_tid   = tid_t'(t);
      end
    end
  end

  assign abandon_o.valid = abandon_valid;
  assign abandon_o.tid   = abandon_tid;

  // thread states
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic in_w;

      in_w       = wdec_i.valid && wdec_i.tid == tid_t'(t);
      state_d[t] = state_q[t];
      halt_d[t]  = halt_q[t];
      step_d[t]  = step_q[t];
      woken_d[t] = 1'b0;

      if (run_ctl_i.halt[t] && state_q[t] != TS_HALTED) begin
        halt_d[t] = 1'b1;
      end

      unique case (state_q[t])
        TS_HALTED: begin
          if (run_ctl_i.start[t]) begin
            state_d[t] = TS_RUNNING;
          end else if (run_ctl_i.step[t]) begin
            state_d[t] = TS_RUNNING;
            step_d[t]  = 1'b1;
          end
        end

        TS_RUNNING: begin
          if (in_w && wdec_i.park) begin
            state_d[t] = TS_PARKED;
            woken_d[t] = wake_w_q || wake_i[t];
          end else if (in_w && step_q[t] && (wdec_i.commit || wdec_i.exc)) begin
            state_d[t] = TS_HALTED;
          end else if (in_w && wdec_i.commit && wdec_i.is_wait) begin
            state_d[t] = TS_WAITING;
          end else if (halt_q[t] && !in_flight[t]) begin
            state_d[t] = TS_HALTED;
          end
        end

        TS_WAITING: begin
          if (halt_q[t]) begin
            state_d[t] = TS_HALTED;
          end else if (run_ctl_i.resume[t]) begin
            state_d[t] = TS_RUNNING;
          end
        end

        TS_PARKED: begin
          if (halt_q[t]) begin
            if (abandon_valid && abandon_tid == tid_t'(t)) begin
              state_d[t] = TS_HALTED;
            end
          end else if (woken_q[t] || wake_i[t]) begin
            state_d[t] = TS_RUNNING;
          end
        end
      endcase

      replay_d[t] = replay_q[t];
      if (state_q[t] == TS_PARKED && state_d[t] == TS_RUNNING) begin
        replay_d[t] = 1'b1;
      end
      if (grant[t] || state_d[t] != TS_RUNNING) begin
        replay_d[t] = 1'b0;
      end

      if (state_d[t] == TS_HALTED) begin
        halt_d[t] = 1'b0;
        step_d[t] = 1'b0;
      end

      if (!exists[t]) begin
        state_d[t] = TS_HALTED;
        halt_d[t]  = 1'b0;
        step_d[t]  = 1'b0;
        woken_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxThreads; t++) begin
        state_q[t] <= TS_HALTED;
      end
      halt_q   <= '0;
      step_q   <= '0;
      woken_q  <= '0;
      replay_q <= '0;
    end else begin
      state_q  <= state_d;
      halt_q   <= halt_d;
      step_q   <= step_d;
      woken_q  <= woken_d;
      replay_q <= replay_d;
    end
  end

  assign state_o = state_q;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      fetch_en_o[t] = exists[t] &&
                      (state_q[t] != TS_HALTED || run_ctl_i.start[t] || run_ctl_i.step[t]);
    end
  end

`ifndef SYNTHESIS
  // reservation bound and scoreboard checks
  thread_vec_t       ready_full;
  logic              resv_ready;
  logic              resv_issue;
  logic        [2:0] resv_wait_q;
  sched_cfg_t        cfg_q;
  logic              sb_violation;

  always_comb begin
    ready_full = ready & ~wdec_kill;
    resv_ready = sched_cfg_i.resv_en && ready_full[sched_cfg_i.resv_tid];
    resv_issue = issue && sched_cfg_i.resv_en && sel_tid == sched_cfg_i.resv_tid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_wait_q <= '0;
      cfg_q       <= '0;
    end else begin
      cfg_q <= sched_cfg_i;
      if (resv_ready && !resv_issue && cfg_q == sched_cfg_i) begin
        resv_wait_q <= resv_wait_q + 1'b1;
      end else begin
        resv_wait_q <= '0;
      end
    end
  end

  // written from the result distances rather than the hazard terms above
  typedef struct packed {
    reg_mask_t           rd_mask;
    logic [NumPreds-1:0] prd_mask;
    logic                usr_rd;
    logic                hist_rd;
    logic                cr_rd;
    logic                ordered;
  } reads_t;

  function automatic logic too_close(int unsigned distance, reads_t reader, reg_mask_t wr_short,
                                     reg_mask_t wr_long, logic [NumPreds-1:0] pwr_short,
                                     logic [NumPreds-1:0] pwr_long, logic usr_wr, logic hist_wr,
                                     logic cr_wr);
    logic near_hit;
    logic far_hit;
    logic order_hit;

    near_hit = |(reader.rd_mask & wr_short) || |(reader.prd_mask & pwr_short);
    far_hit = |(reader.rd_mask & wr_long) || |(reader.prd_mask & pwr_long) ||
              (reader.usr_rd && usr_wr) || (reader.hist_rd && hist_wr) || (reader.cr_rd && cr_wr);
    order_hit = reader.ordered;
    return (distance < 2 && near_hit) || (distance < 4 && far_hit) || (distance < 3 && order_hit);
  endfunction

  always_comb begin
    reads_t head;
    logic   close_r;
    logic   close_e1;
    logic   close_e2;

    head.rd_mask = head_pkt_i[sel_tid].rd_mask;
    head.prd_mask = head_pkt_i[sel_tid].prd_mask;
    head.usr_rd = head_pkt_i[sel_tid].usr_rd;
    head.hist_rd = head_pkt_i[sel_tid].hist_rd;
    head.cr_rd = head_pkt_i[sel_tid].cr_rd;
    head.ordered = head_pkt_i[sel_tid].has_store || head_pkt_i[sel_tid].has_memop;
    close_r = too_close(
      1,
      head,
      r_pkt_q.wr_short,
      r_pkt_q.wr_long,
      r_pkt_q.pwr_short,
      r_pkt_q.pwr_long,
      r_pkt_q.usr_wr,
      r_pkt_q.hist_wr,
      r_pkt_q.cr_wr
    );
    close_e1 = too_close(2, head, '0, far_e1_q.wr, '0, far_e1_q.pwr, far_e1_q.usr_wr,
                         far_e1_q.hist_wr, far_e1_q.cr_wr);
    close_e2 = too_close(3, head, '0, far_e2_q.wr, '0, far_e2_q.pwr, far_e2_q.usr_wr,
                         far_e2_q.hist_wr, far_e2_q.cr_wr);
    sb_violation = issue && ((in_r[sel_tid] && close_r) || (in_e1[sel_tid] && close_e1) ||
                             (in_e2[sel_tid] && close_e2));
  end

  `EEL_ASSERT(ResvBound, resv_wait_q < 3'd4)
  `EEL_ASSERT(ResvOwnTurn, !(resv_issue && sel_tid != turn_q))
  `EEL_ASSERT(ScoreboardDistance, !sb_violation)
  `EEL_ASSERT(OneIssue, $onehot0(grant))
  `EEL_ASSERT(IssueRunning, !issue || state_q[sel_tid] == TS_RUNNING)
  `EEL_ASSERT(IssueExists, !issue || exists[sel_tid])
  `EEL_ASSERT(IssueHeadValid, !issue || head_valid_i[sel_tid])
  `EEL_ASSERT(NoIssueAfterWait, !issue || !wait_hold[sel_tid])
  `EEL_ASSERT(AbandonParked, !abandon_o.valid || state_q[abandon_o.tid] == TS_PARKED)
  `EEL_ASSERT(RStageFromIssue, valid_q[StR] |-> $past(issue) && $past(sel_tid) == tid_q[StR])
  `EEL_ASSERT(PipeE1, valid_q[StE1] |-> $past(pipe_o[StR].valid) && $past(pipe_o[StR].tid)
                      == tid_q[StE1])
  `EEL_ASSERT(PipeE2, valid_q[StE2] |-> $past(pipe_o[StE1].valid) && $past(pipe_o[StE1].tid)
                      == tid_q[StE2])
  `EEL_ASSERT(PipeE3, valid_q[StE3] |-> $past(pipe_o[StE2].valid) && $past(pipe_o[StE2].tid)
                      == tid_q[StE3])
  `EEL_ASSERT(PipeW, valid_q[StW] |-> $past(pipe_o[StE3].valid) && $past(pipe_o[StE3].tid)
                     == tid_q[StW])
  `EEL_ASSERT(WdecInW, !wdec_i.valid || (valid_q[StW] && wdec_i.tid == tid_q[StW]))
  `EEL_ASSERT_KNOWN(PopKnown, {pop_valid_o, pop_tid_o})
  `EEL_ASSERT_KNOWN(PipeKnown, pipe_o)
  `EEL_ASSERT_KNOWN(StateKnown, state_o)

  for (genvar t = 0; t < MaxThreads; t++) begin : g_thread_checks
    `EEL_ASSERT(IdleUnlessRunning, state_q[t] == TS_RUNNING || !in_flight[t])
    `EEL_ASSERT(AbsentHalted, exists[t] || state_q[t] == TS_HALTED)
    `EEL_ASSERT(StepOnePacket, !(step_q[t] && in_flight[t] && grant[t]))
    `EEL_ASSERT(MemopOwnTurn, !(grant[t] && memop_head[t] && turn_q != tid_t'(t)))
  end
`endif

endmodule
