module eel_sched_fv
  import eel_pkg::*;
(
  input logic                          clk_i,
  input logic         [MaxThreads-1:0] head_valid_i,
  input pkt_summary_t [MaxThreads-1:0] head_sum_i,
  input logic                          vec_ready_i,
  input pkt_summary_t                  vec_sum_i,
  input redirect_t                     redirect_i,
  input wdec_t                         wdec_i,
  input logic         [MaxThreads-1:0] wake_i,
  input dmem_req_t    [NumPorts-1:0]   dmem_req_i,
  input logic         [NumPorts-1:0]   lock_closed_i,
  input run_ctl_t                      run_ctl_i,
  input sched_cfg_t                    sched_cfg_i,
  input irq_req_t     [MaxThreads-1:0] irq_req_i,
  input logic         [MaxThreads-1:0] irq_next_i,
  input logic         [MaxThreads-1:0] irq_ie_i,
  input dbg_req_t                      dbg_i
);

  localparam int unsigned NumThreads = 2;
  localparam int unsigned CycleW = 4;

  typedef logic [CycleW-1:0] cycle_t;

  // issued packet as the harness sees it
  typedef struct packed {
    logic                valid;
    tid_t                tid;
    cycle_t              cycle;
    logic                is_wait;
    logic                first;
    logic                mwr;
    logic                irq;
    logic                dbg;
    reg_mask_t           wr_short;
    reg_mask_t           wr_long;
    logic [NumPreds-1:0] pwr_short;
    logic [NumPreds-1:0] pwr_long;
    logic                usr_wr;
    logic                hist_wr;
    logic                cr_wr;
  } shadow_t;

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  grant_t                         grant;
  pipe_t                          pipe;
  thread_state_e [MaxThreads-1:0] state;
  logic          [MaxThreads-1:0] fetch_en;
  kill_t                          abandon;
  logic                           perf_issue;
  tid_t                           perf_issue_tid;
  logic                           perf_empty;
  vec_issue_t                     vec_issue;
  irq_req_t      [MaxThreads-1:0] irq_taken;

  eel_sched #(
    .NUM_THREADS(NumThreads)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .head_valid_i    (head_valid_i),
    .head_sum_i      (head_sum_i),
    .vec_ready_i     (vec_ready_i),
    .vec_sum_i       (vec_sum_i),
    .grant_o         (grant),
    .pipe_o          (pipe),
    .redirect_i      (redirect_i),
    .wdec_i          (wdec_i),
    .wake_i          (wake_i),
    .dmem_req_i      (dmem_req_i),
    .closed_banks_o  (),
    .lock_closed_i   (lock_closed_i),
    .run_ctl_i       (run_ctl_i),
    .sched_cfg_i     (sched_cfg_i),
    .state_o         (state),
    .fetch_en_o      (fetch_en),
    .abandon_o       (abandon),
    .perf_issue_o    (perf_issue),
    .perf_issue_tid_o(perf_issue_tid),
    .perf_empty_o    (perf_empty),
    .irq_req_i       (irq_req_i),
    .irq_next_i      (irq_next_i),
    .irq_ie_i        (irq_ie_i),
    .vec_issue_o     (vec_issue),
    .irq_req_o       (irq_taken),
    .irq_park_o      (),
    .dbg_i           (dbg_i)
  );

  // the registered decision names the packet that left W in the last cycle,
  // with exactly one outcome
  logic w_valid_q;
  tid_t w_tid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_tid_q   <= '0;
    end else begin
      w_valid_q <= pipe[StW].valid;
      w_tid_q   <= pipe[StW].tid;
    end
  end

  always_comb begin
    if (rst_n && wdec_i.valid) begin
      assume (w_valid_q && wdec_i.tid == w_tid_q);
      assume (32'(wdec_i.commit) + 32'(wdec_i.park) + 32'(wdec_i.exc) == 32'd1);
    end
  end

  // request flag of the next cycle
  // eel_sched holds the reserved thread's memop first pass on irq_next_i, and
  // the bound is judged on the request that follows, so the flag must name the
  // next cycle's request as eel_ctl forms it (proof ctl_irq_next).
  logic [MaxThreads-1:0] irq_next_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      irq_next_q <= '0;
    end else begin
      irq_next_q <= irq_next_i;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < MaxThreads; t++) begin
        assume (irq_req_i[t].valid == irq_next_q[t]);
      end
    end
  end

  // cycle count and turn
  cycle_t cycle_q;
  tid_t   turn;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign turn = cycle_q[TidW-1:0];

  // removal events
  logic [MaxThreads-1:0] redirect_hit;
  logic [MaxThreads-1:0] wdec_hit;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      redirect_hit[t] = redirect_i.valid && redirect_i.tid == tid_t'(t);
      wdec_hit[t]     = wdec_i.valid && (wdec_i.park || wdec_i.exc) && wdec_i.tid == tid_t'(t);
    end
  end

  // R-stage record, registered from the grant
  typedef struct packed {
    logic         valid;
    tid_t         tid;
    logic         mwr;
    logic         irq;
    logic         dbg;
    pkt_summary_t summary;
  } r_record_t;

  logic      issue;
  logic      granted;
  r_record_t r_record_d;
  r_record_t r_record_q;
  shadow_t   shadow_e3;

  assign issue   = |grant.head || grant.vec;
  assign granted = issue || grant.write || grant.dbg || grant.irq;

  always_comb begin
    r_record_d       = '0;
    r_record_d.valid = granted;
    r_record_d.tid   = grant.tid;
    r_record_d.mwr   = grant.write;
    r_record_d.irq   = grant.irq;
    r_record_d.dbg   = grant.dbg;
    for (int t = 0; t < MaxThreads; t++) begin
      if (grant.head[t]) begin
        r_record_d.summary = head_sum_i[t];
      end
    end
    if (grant.vec) begin
      r_record_d.summary = vec_sum_i;
    end
    if (grant.write) begin
      r_record_d.summary.is_wait = shadow_e3.is_wait;
    end
    if (grant.dbg) begin
      r_record_d.summary = dbg_summary(dbg_i.write, dbg_i.cr, dbg_i.num);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      r_record_q <= '0;
    end else begin
      r_record_q <= r_record_d;
    end
  end

  // packet in R, from the record
  shadow_t entry;

  always_comb begin
    entry           = '0;
    entry.valid     = r_record_q.valid;
    entry.tid       = r_record_q.tid;
    entry.cycle     = cycle_q - 1'b1;
    entry.is_wait   = r_record_q.summary.is_wait;
    entry.first     = r_record_q.summary.has_memop && !r_record_q.mwr && !r_record_q.irq &&
                      !r_record_q.dbg;
    entry.mwr       = r_record_q.mwr;
    entry.irq       = r_record_q.irq;
    entry.dbg       = r_record_q.dbg;
    entry.wr_short  = r_record_q.summary.wr_short;
    entry.wr_long   = r_record_q.summary.wr_long;
    entry.pwr_short = r_record_q.summary.pwr_short;
    entry.pwr_long  = r_record_q.summary.pwr_long;
    entry.usr_wr    = r_record_q.summary.usr_wr;
    entry.hist_wr   = r_record_q.summary.hist_wr;
    entry.cr_wr     = r_record_q.summary.cr_wr;
  end

  // shadow pipeline
  // The registered decision removes the thread's packets in R to W in the
  // cycle it is seen. A write micro-op is not removed by a redirect, because
  // its first pass has already locked the bank, and neither is an entry
  // micro-op, which takes the committed state in its W, or a debug micro-op,
  // which is never fetched.
  shadow_t [NumStages-1:0] shadow;
  shadow_t [NumStages-1:0] shadow_q;
  shadow_t [NumStages-1:0] shadow_d;
  logic    [NumStages-1:0] shadow_live;
  shadow_t                 decided_q;

  assign shadow_e3 = shadow_q[StE3];

  always_comb begin
    shadow      = shadow_q;
    shadow[StR] = entry;
    for (int s = 0; s < NumStages; s++) begin
      shadow_live[s] = shadow[s].valid && !wdec_hit[shadow[s].tid] &&
                       !(s <= StE1 && redirect_hit[shadow[s].tid] && !shadow[s].mwr &&
                         !shadow[s].irq && !shadow[s].dbg);
    end

    shadow_d = '0;
    for (int s = StE1; s < NumStages; s++) begin
      shadow_d[s]       = shadow[s-1];
      shadow_d[s].valid = shadow_live[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      shadow_q  <= '0;
      decided_q <= '0;
    end else begin
      shadow_q        <= shadow_d;
      decided_q       <= shadow[StW];
      decided_q.valid <= shadow_live[StW];
    end
  end

  // a wait is reported only for a committed packet that holds one
  always_comb begin
    if (rst_n && wdec_i.valid && wdec_i.is_wait) begin
      assume (wdec_i.commit && decided_q.is_wait);
    end
  end

  // eel_du closes only the lock-read of a memop first pass in E2
  always_comb begin
    if (rst_n && lock_closed_i != '0) begin
      assume (shadow[StE2].valid && shadow[StE2].first);
    end
  end

  // stage occupancy follows the removal rules
  always_comb begin
    if (rst_n) begin
      assert (u_dut.u_issue.turn_q == turn);
      assert (w_valid_q == decided_q.valid);
      assert (u_dut.dec_valid_q == decided_q.valid);
      assert (!decided_q.valid || u_dut.dec_tid_q == decided_q.tid);
      assert (!decided_q.valid || u_dut.dec_wait_q == decided_q.is_wait);
      assert (!decided_q.valid || decided_q.cycle == cycle_q - cycle_t'(NumStages + 1));
      assert (!decided_q.valid || int'(decided_q.tid) < NumThreads);
      for (int s = 0; s < NumStages; s++) begin
        assert (pipe[s].valid == shadow_live[s]);
        assert (!shadow_live[s] || pipe[s].tid == shadow[s].tid);
        assert (!shadow[s].valid || shadow[s].cycle == cycle_q - cycle_t'(s + 1));
        assert (!shadow[s].valid || int'(shadow[s].tid) < NumThreads);
        assert (u_dut.valid_q[s] == shadow[s].valid);
        assert (!shadow[s].valid || u_dut.tid_q[s] == shadow[s].tid);
        assert (!shadow[s].valid || u_dut.wait_q[s] == shadow[s].is_wait);
        assert (!shadow[s].valid || u_dut.mwr_q[s] == shadow[s].mwr);
        assert (!shadow[s].valid || u_dut.first_q[s] == shadow[s].first);
        assert (!shadow[s].valid || state[shadow[s].tid] == TS_RUNNING || shadow[s].dbg ||
                shadow[s].irq);
      end
      assert (!shadow[StE1].valid || u_dut.u_issue.far_e1_q.wr == shadow[StE1].wr_long);
      assert (!shadow[StE1].valid || u_dut.u_issue.far_e1_q.pwr == shadow[StE1].pwr_long);
      assert (!shadow[StE1].valid || u_dut.u_issue.far_e1_q.usr_wr == shadow[StE1].usr_wr);
      assert (!shadow[StE1].valid || u_dut.u_issue.far_e1_q.hist_wr == shadow[StE1].hist_wr);
      assert (!shadow[StE1].valid || u_dut.u_issue.far_e1_q.cr_wr == shadow[StE1].cr_wr);
      assert (!shadow[StE2].valid || u_dut.u_issue.far_e2_q.wr == shadow[StE2].wr_long);
      assert (!shadow[StE2].valid || u_dut.u_issue.far_e2_q.pwr == shadow[StE2].pwr_long);
      assert (!shadow[StE2].valid || u_dut.u_issue.far_e2_q.usr_wr == shadow[StE2].usr_wr);
      assert (!shadow[StE2].valid || u_dut.u_issue.far_e2_q.hist_wr == shadow[StE2].hist_wr);
      assert (!shadow[StE2].valid || u_dut.u_issue.far_e2_q.cr_wr == shadow[StE2].cr_wr);
      assert (!shadow[StR].valid || u_dut.r_sum_q == r_record_q.summary);
      assert (!issue || int'(grant.tid) < NumThreads);
      assert (!issue || state[grant.tid] == TS_RUNNING);
      assert (sched_cfg_i.dynamic || !issue || grant.tid == turn);
    end
  end

  // grant encoding
  // The ready bit of eel_fetch is registered from the reservation of the last
  // cycle, so a vector grant also needs that reservation unchanged.
  logic       [MaxThreads+3:0] grant_kinds;
  sched_cfg_t                  cfg_last_q;

  assign grant_kinds = {grant.head, grant.vec, grant.write, grant.dbg, grant.irq};

  always_ff @(posedge clk_i) begin
    cfg_last_q <= sched_cfg_i;
  end

  always_comb begin
    if (rst_n) begin
      assert ((grant_kinds & (grant_kinds - 1'b1)) == '0);
      for (int t = 0; t < MaxThreads; t++) begin
        assert (!grant.head[t] || (head_valid_i[t] && grant.tid == tid_t'(t)));
      end
      assert (!grant.vec || (vec_ready_i && sched_cfg_i.resv_en &&
                             grant.tid == sched_cfg_i.resv_tid && cfg_last_q.resv_en &&
                             cfg_last_q.resv_tid == sched_cfg_i.resv_tid));
      assert (grant.write == (shadow_live[StE3] && shadow[StE3].first));
      assert (!grant.write || grant.tid == shadow[StE3].tid);
      assert (!grant.dbg || (dbg_i.valid && grant.tid == dbg_i.tid &&
                             state[dbg_i.tid] == TS_HALTED));
      // a request kept for the reserved entry is sent whatever IE
      assert (!grant.irq || (((irq_req_i[grant.tid].valid && irq_ie_i[grant.tid]) ||
                              u_dut.irq_owed[grant.tid]) && irq_taken[grant.tid].valid &&
                             int'(grant.tid) < NumThreads));
      assert (!(grant.irq && sched_cfg_i.resv_en && grant.tid == sched_cfg_i.resv_tid &&
                cfg_last_q == sched_cfg_i && r_record_q.valid && r_record_q.tid == grant.tid &&
                !r_record_q.mwr && !r_record_q.irq));
    end
  end

`ifdef PROOF_SCOREBOARD
  // result distances, checked when the packet is in R
  logic   [NumStages-1:0] near_hit;
  logic   [NumStages-1:0] far_hit;
  logic   [NumStages-1:0] older;
  cycle_t [NumStages-1:0] distance;

  always_comb begin
    for (int s = StE1; s < NumStages; s++) begin
      older[s]    = entry.valid && shadow[s].valid && shadow[s].tid == entry.tid;
      distance[s] = entry.cycle - shadow[s].cycle;
      near_hit[s] = |(r_record_q.summary.rd_mask & shadow[s].wr_short) ||
                    |(r_record_q.summary.prd_mask & shadow[s].pwr_short);
      far_hit[s]  = |(r_record_q.summary.rd_mask & shadow[s].wr_long) ||
                    |(r_record_q.summary.prd_mask & shadow[s].pwr_long) ||
                    (r_record_q.summary.usr_rd && shadow[s].usr_wr) ||
                    (r_record_q.summary.hist_rd && shadow[s].hist_wr) ||
                    (r_record_q.summary.cr_rd && shadow[s].cr_wr);
    end
    older[StR]    = 1'b0;
    distance[StR] = '0;
    near_hit[StR] = 1'b0;
    far_hit[StR]  = 1'b0;
  end

  always_comb begin
    if (rst_n) begin
      for (int s = StE1; s < NumStages; s++) begin
        assert (!(older[s] && near_hit[s]) || distance[s] >= cycle_t'(2));
        assert (!(older[s] && far_hit[s]) || distance[s] >= cycle_t'(4));
        // a store leaves in E2 only after every older packet has passed W
        assert (!(older[s] && (r_record_q.summary.has_store || r_record_q.summary.has_memop) &&
                  !r_record_q.mwr) || distance[s] >= cycle_t'(3));
      end
    end
  end
`endif

`ifdef PROOF_RESV
  // holds that the thread asked for itself
  logic [MaxThreads-1:0] halt_pending_q;
  logic [MaxThreads-1:0] stepping_q;
  logic [MaxThreads-1:0] wait_in_flight;
  logic [MaxThreads-1:0] irq_in_flight;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      halt_pending_q <= '0;
      stepping_q     <= '0;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (state[t] == TS_HALTED) begin
          halt_pending_q[t] <= 1'b0;
          stepping_q[t]     <= run_ctl_i.step[t];
        end else if (run_ctl_i.halt[t]) begin
          halt_pending_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      wait_in_flight[t] = 1'b0;
      irq_in_flight[t]  = 1'b0;
      for (int s = 0; s < NumStages; s++) begin
        wait_in_flight[t] |= shadow[s].valid && shadow[s].tid == tid_t'(t) && shadow[s].is_wait;
        irq_in_flight[t]  |= shadow[s].valid && shadow[s].tid == tid_t'(t) && shadow[s].irq;
      end
      // a wait stays pending until its decision is seen
      wait_in_flight[t] |= decided_q.valid && decided_q.tid == tid_t'(t) && decided_q.is_wait;
    end
  end

  // age of the scheduling configuration
  // Packets issued under an older configuration can sit closer than four
  // cycles, so the bound starts three cycles after the last change.
  sched_cfg_t cfg_prev_q;
  logic [1:0] cfg_age_q;
  logic [1:0] cfg_age;

  always_comb begin
    if (sched_cfg_i != cfg_prev_q) begin
      cfg_age = '0;
    end else if (cfg_age_q != 2'd3) begin
      cfg_age = cfg_age_q + 1'b1;
    end else begin
      cfg_age = cfg_age_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_prev_q <= sched_cfg_i;
    if (!rst_n) begin
      cfg_age_q <= '0;
    end else begin
      cfg_age_q <= cfg_age;
    end
  end

  // reserved thread, judged one cycle later when its packet is in R
  // An interrupt entry micro-op is not counted as an issue, and cycles with an
  // interrupt pending, kept or in flight are left to the latency check. An own
  // turn with a memop head and IE set is left out only when the thread's own
  // request arrives in the next cycle, because the entry hold keeps that turn
  // for the entry micro-op. A turn left out in this way that issues nothing
  // must then be followed by the thread's entry micro-op by its next own
  // turn. Only a park or exception decision of the thread, a halt, a step or
  // a change of the reservation may come first.
  tid_t resv;
  logic head_present;
  logic head_memop;
  logic ready;
  logic ready_q;
  logic entry_due;
  logic entry_due_q;
  logic eligible_q;
  logic resv_en_q;
  tid_t resv_q;
  tid_t turn_q;
  logic entered;
  logic entered_pkt;
  logic [2:0] missed_q;
  logic [2:0] missed;
  logic       held;
  logic       held_end;
  logic       held_wait_q;
  logic [1:0] held_age_q;

  always_comb begin
    resv     = sched_cfg_i.resv_tid;
    // the scheduler takes the vector buffer in place of the queue head
    head_present = u_dut.vec_sel[resv] ? vec_ready_i : head_valid_i[resv];
    head_memop   = u_dut.vec_sel[resv] ? vec_sum_i.has_memop : head_sum_i[resv].has_memop;
    ready = sched_cfg_i.resv_en && int'(resv) < NumThreads && cfg_age == 2'd3 &&
            state[resv] == TS_RUNNING && head_present &&
            !redirect_hit[resv] && !wdec_hit[resv] &&
            !halt_pending_q[resv] && !run_ctl_i.halt[resv] &&
            !stepping_q[resv] && !wait_in_flight[resv] &&
            !(irq_req_i[resv].valid && irq_ie_i[resv]) && !u_dut.irq_owed[resv] &&
            !irq_in_flight[resv];
    entry_due = turn == resv && head_memop && irq_ie_i[resv];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      entry_due_q <= 1'b0;
      resv_en_q   <= 1'b0;
      resv_q      <= '0;
      turn_q      <= '0;
      missed_q    <= '0;
    end else begin
      ready_q     <= ready;
      entry_due_q <= entry_due;
      resv_en_q   <= sched_cfg_i.resv_en;
      resv_q      <= resv;
      turn_q      <= turn;
      missed_q    <= missed;
    end
  end

  always_comb begin
    eligible_q  = ready_q && !(entry_due_q && irq_req_i[resv_q].valid);
    entered     = entry.valid && entry.tid == resv_q;
    entered_pkt = entered && !entry.irq;
    missed      = (eligible_q && !entered_pkt) ? missed_q + 1'b1 : '0;
    held        = ready_q && entry_due_q && irq_req_i[resv_q].valid && !entered_pkt;
    held_end    = (grant.irq && grant.tid == resv_q) || wdec_hit[resv_q] ||
                  halt_pending_q[resv_q] || run_ctl_i.halt[resv_q] || stepping_q[resv_q] ||
                  sched_cfg_i.resv_en != resv_en_q || sched_cfg_i.resv_tid != resv_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      held_wait_q <= 1'b0;
      held_age_q  <= '0;
    end else if (held_wait_q && !held_end) begin
      held_age_q <= held_age_q + 1'b1;
    end else begin
      held_wait_q <= held && !held_end;
      held_age_q  <= '0;
    end
  end

  // a kept request rises only in the cycle after the thread's own request
  // arrived, two cycles after its own turn, and lasts at most three cycles
  logic [MaxThreads-1:0] owed_last_q;
  logic [MaxThreads-1:0] req_last_q;
  tid_t                  turn_last_q;
  tid_t                  turn_last2_q;
  logic [2:0]            owed_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      owed_last_q  <= '0;
      req_last_q   <= '0;
      turn_last_q  <= '0;
      turn_last2_q <= '0;
      owed_age_q   <= '0;
    end else begin
      owed_last_q  <= u_dut.irq_owed;
      turn_last_q  <= turn;
      turn_last2_q <= turn_last_q;
      for (int t = 0; t < MaxThreads; t++) begin
        req_last_q[t] <= irq_req_i[t].valid;
      end
      owed_age_q <= u_dut.irq_owed == '0 ? '0 : owed_age_q + 3'(owed_age_q != 3'd7);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < MaxThreads; t++) begin
        assert (!u_dut.u_thread.halt_q[t] || halt_pending_q[t]);
        assert (!u_dut.u_thread.step_q[t] || stepping_q[t]);
      end
      for (int s = StR; s <= StE2; s++) begin
        assert (!(cfg_age == 2'd3 && sched_cfg_i.resv_en && shadow[s].valid && !shadow[s].irq &&
                  shadow[s].tid == resv) || shadow[s].cycle[TidW-1:0] == resv);
      end
      assert (missed < 3'd4);
      assert (!(held_wait_q && !held_end && held_age_q == 2'd2));
      assert (owed_age_q < 3'd4);
      for (int t = 0; t < MaxThreads; t++) begin
        assert (!(u_dut.irq_owed[t] && !owed_last_q[t]) ||
                (req_last_q[t] && turn_last2_q == tid_t'(t) && int'(t) < NumThreads));
      end
      assert (!(eligible_q && turn_q == resv_q) || entered_pkt);
      assert (!(resv_en_q && entered_pkt) || turn_q == resv_q);
      assert (!(resv_en_q && turn_q == resv_q && entry.valid) || entry.tid == resv_q);
    end
  end

  // a committed wait stops its thread, unless an entry micro-op follows it
  // and takes the entry
  logic [MaxThreads-1:0] waited;
  logic [MaxThreads-1:0] wait_stop_q;
  logic [MaxThreads-1:0] wait_entry_q;
  logic [MaxThreads-1:0] wait_behind_q;
  logic [MaxThreads-1:0] wait_cancel_q;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      waited[t] = wdec_i.valid && wdec_i.tid == tid_t'(t) && wdec_i.commit && wdec_i.is_wait &&
                  !decided_q.first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      wait_stop_q   <= '0;
      wait_entry_q  <= '0;
      wait_behind_q <= '0;
      wait_cancel_q <= '0;
    end else begin
      wait_stop_q  <= waited & ~irq_in_flight;
      wait_entry_q <= waited & irq_in_flight;
      for (int t = 0; t < MaxThreads; t++) begin
        if (waited[t] && irq_in_flight[t]) begin
          wait_behind_q[t] <= 1'b1;
        end else if (!irq_in_flight[t]) begin
          wait_behind_q[t] <= 1'b0;
        end
        wait_cancel_q[t] <= wdec_i.valid && wdec_i.tid == tid_t'(t) && wdec_i.exc &&
                            wdec_i.cause == CauseIrqCancel && decided_q.irq && wait_behind_q[t];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < MaxThreads; t++) begin
        assert (!wait_stop_q[t] || state[t] != TS_RUNNING);
        assert (!wait_entry_q[t] || state[t] == TS_RUNNING);
        assert (!wait_cancel_q[t] || state[t] != TS_RUNNING);
      end
    end
  end
`endif

endmodule
