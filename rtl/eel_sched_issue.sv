`include "eel_assert.svh"

module eel_sched_issue
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input logic         [MaxThreads-1:0] head_valid_i,
  // the packet flags are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input pkt_summary_t [MaxThreads-1:0] head_sum_i,
  input pkt_summary_t                  r_sum_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic [MaxThreads-1:0] in_r_i,
  input logic [MaxThreads-1:0] in_e1_i,
  input logic [MaxThreads-1:0] in_e2_i,
  input logic [MaxThreads-1:0] hold_i,
  input logic [MaxThreads-1:0] woken_i,
  input logic [MaxThreads-1:0] replay_i,
  input logic [MaxThreads-1:0] entry_hold_i,
  input logic                  slot_taken_i,
  input logic                  write_issue_i,
  input tid_t                  write_tid_i,

  input sched_cfg_t sched_cfg_i,

  output tid_t                  turn_o,
  output logic                  issue_o,
  output tid_t                  sel_tid_o,
  output logic [MaxThreads-1:0] grant_o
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

  far_wr_t     far_e1_q;
  far_wr_t     far_e2_q;
  tid_t        turn_q;
  tid_t        last_steal_q;
  thread_vec_t after_write_q;
  thread_vec_t after_write_d;
  thread_vec_t hazard;
  thread_vec_t memop_head;
  thread_vec_t memop_hold;
  thread_vec_t ready;
  thread_vec_t steal_cand;
  thread_vec_t grant;
  logic        owner_ready;
  logic        steal_ok;
  logic        steal_found;
  tid_t        steal_tid;
  logic        sel_valid;
  tid_t        sel_tid;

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

      if (in_r_i[t]) begin
        reg_busy |= r_sum_i.wr_short | r_sum_i.wr_long;
        pred_busy |= r_sum_i.pwr_short | r_sum_i.pwr_long;
        usr_busy |= r_sum_i.usr_wr;
        hist_busy |= r_sum_i.hist_wr;
        cr_busy |= r_sum_i.cr_wr;
      end
      if (in_e1_i[t]) begin
        reg_busy |= far_e1_q.wr;
        pred_busy |= far_e1_q.pwr;
        usr_busy |= far_e1_q.usr_wr;
        hist_busy |= far_e1_q.hist_wr;
        cr_busy |= far_e1_q.cr_wr;
      end
      if (in_e2_i[t]) begin
        reg_busy |= far_e2_q.wr;
        pred_busy |= far_e2_q.pwr;
        usr_busy |= far_e2_q.usr_wr;
        hist_busy |= far_e2_q.hist_wr;
        cr_busy |= far_e2_q.cr_wr;
      end

      hazard[t] = |(head_sum_i[t].rd_mask & reg_busy) ||
                  |(head_sum_i[t].prd_mask & pred_busy) ||
                  (head_sum_i[t].usr_rd && usr_busy) ||
                  (head_sum_i[t].hist_rd && hist_busy) ||
                  (head_sum_i[t].cr_rd && cr_busy);

      // store rule
      if ((head_sum_i[t].has_store || head_sum_i[t].has_memop)
          && (in_r_i[t] || in_e1_i[t])) begin
        hazard[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_e1_q <= '0;
      far_e2_q <= '0;
    end else begin
      far_e1_q.wr      <= r_sum_i.wr_long;
      far_e1_q.pwr     <= r_sum_i.pwr_long;
      far_e1_q.usr_wr  <= r_sum_i.usr_wr;
      far_e1_q.hist_wr <= r_sum_i.hist_wr;
      far_e1_q.cr_wr   <= r_sum_i.cr_wr;
      far_e2_q         <= far_e1_q;
    end
  end

  // memop first pass
  // Only dynamic mode holds a first pass for a woken thread, and interleaved
  // mode closes its lock-read in E1 instead. The replay of a woken thread is
  // exempt, or two woken memop threads hold each other for ever. The first
  // own turn after a write pass is skipped so that the unlock wake of the
  // memory is recorded first.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      thread_vec_t others;

      others = sched_cfg_i.dynamic ? woken_i : '0;
      others[t] = 1'b0;
      memop_head[t] = head_sum_i[t].has_memop;
      memop_hold[t] = memop_head[t] &&
                      (entry_hold_i[t] ||
                       (((!replay_i[t] && |others) || after_write_q[t]) &&
                        !(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t))));
    end
  end

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      after_write_d[t] = after_write_q[t];
      if (write_issue_i && write_tid_i == tid_t'(t)) begin
        after_write_d[t] = 1'b1;
      end else if (turn_q == tid_t'(t)) begin
        after_write_d[t] = 1'b0;
      end
    end
  end

  // ready
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      ready[t] = t < NUM_THREADS &&
                 head_valid_i[t] &&
                 !hazard[t] &&
                 !hold_i[t] &&
                 !memop_hold[t];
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

    sel_valid      = !slot_taken_i && (owner_ready || (steal_ok && steal_found));
    sel_tid        = owner_ready ? turn_q : steal_tid;

    grant          = '0;
    grant[sel_tid] = sel_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q        <= '0;
      last_steal_q  <= '0;
      after_write_q <= '0;
    end else begin
      turn_q        <= turn_q + 1'b1;
      after_write_q <= after_write_d;
      if (sel_valid && !owner_ready) begin
        last_steal_q <= sel_tid;
      end
    end
  end

  assign turn_o       = turn_q;
  assign issue_o      = sel_valid;
  assign sel_tid_o    = sel_tid;
  assign grant_o      = grant;

`ifndef SYNTHESIS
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

    near_hit = |(reader.rd_mask & wr_short) || |(reader.prd_mask & pwr_short);
    far_hit = |(reader.rd_mask & wr_long) || |(reader.prd_mask & pwr_long) ||
              (reader.usr_rd && usr_wr) || (reader.hist_rd && hist_wr) || (reader.cr_rd && cr_wr);
    return (distance < 2 && near_hit) || (distance < 4 && far_hit) ||
           (distance < 3 && reader.ordered);
  endfunction

  logic sb_violation;

  always_comb begin
    reads_t head;
    logic   close_r;
    logic   close_e1;
    logic   close_e2;

    head.rd_mask = head_sum_i[sel_tid].rd_mask;
    head.prd_mask = head_sum_i[sel_tid].prd_mask;
    head.usr_rd = head_sum_i[sel_tid].usr_rd;
    head.hist_rd = head_sum_i[sel_tid].hist_rd;
    head.cr_rd = head_sum_i[sel_tid].cr_rd;
    head.ordered = head_sum_i[sel_tid].has_store || head_sum_i[sel_tid].has_memop;
    close_r = too_close(1, head, r_sum_i.wr_short, r_sum_i.wr_long,
                        r_sum_i.pwr_short, r_sum_i.pwr_long, r_sum_i.usr_wr,
                        r_sum_i.hist_wr, r_sum_i.cr_wr);
    close_e1 = too_close(2, head, '0, far_e1_q.wr, '0, far_e1_q.pwr, far_e1_q.usr_wr,
                         far_e1_q.hist_wr, far_e1_q.cr_wr);
    close_e2 = too_close(3, head, '0, far_e2_q.wr, '0, far_e2_q.pwr, far_e2_q.usr_wr,
                         far_e2_q.hist_wr, far_e2_q.cr_wr);
    sb_violation = sel_valid && ((in_r_i[sel_tid] && close_r) || (in_e1_i[sel_tid] && close_e1) ||
                                 (in_e2_i[sel_tid] && close_e2));
  end

  `EEL_ASSERT(ScoreboardDistance, !sb_violation)
  `EEL_ASSERT(OneIssue, $onehot0(grant))
  `EEL_ASSERT(IssueExists, !sel_valid || int'(sel_tid) < NUM_THREADS)
  `EEL_ASSERT(IssueHeadValid, !sel_valid || head_valid_i[sel_tid])
  `EEL_ASSERT(ResvOwnTurn, !(sel_valid && sched_cfg_i.resv_en && sel_tid == sched_cfg_i.resv_tid &&
                             sel_tid != turn_q))

  for (genvar t = 0; t < MaxThreads; t++) begin : g_thread_checks
    `EEL_ASSERT(MemopOwnTurn, !(grant[t] && memop_head[t] && turn_q != tid_t'(t)))
  end
`endif

endmodule
