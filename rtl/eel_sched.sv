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
  output logic perf_empty_o,

  input  irq_req_t [MaxThreads-1:0] irq_req_i = '0,
  input  logic     [MaxThreads-1:0] irq_ie_i = '0,
  output logic     [MaxThreads-1:0] vec_sel_o,
  output vec_issue_t                vec_issue_o,
  output irq_req_t [MaxThreads-1:0] irq_park_o,
  input  dbg_req_t                  dbg_i = '0,
  input  logic                      vec_ready_i = 1'b0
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

  // memop slot of a first pass, kept until its write micro-op issues
  typedef struct packed {
    logic slot;
    uop_t uop;
  } memop_uop_t;

  // stage occupancy
  logic          [ NumStages-1:0] valid_q;
  logic          [ NumStages-1:0] valid_d;
  tid_t          [ NumStages-1:0] tid_q;
  tid_t          [ NumStages-1:0] tid_d;
  logic          [ NumStages-1:0] wait_q;
  logic          [ NumStages-1:0] wait_d;
  logic          [ NumStages-1:0] first_q;
  logic          [ NumStages-1:0] first_d;
  logic          [ NumStages-1:0] mwr_q;
  logic          [ NumStages-1:0] mwr_d;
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

  // memop write micro-op
  memop_uop_t                     memop_r;
  memop_uop_t                     memop_e1_q;
  memop_uop_t                     memop_e2_q;
  memop_uop_t                     memop_e3_q;
  pkt_t                           write_pkt;
  logic                           write_slot;
  logic                           write_issue;
  tid_t                           write_tid;
  thread_vec_t                    write_due;
  thread_vec_t                    after_write_q;
  thread_vec_t                    after_write_d;
  thread_vec_t                    woken;

  // interrupt entry and debug micro-ops
  logic          [ NumStages-1:0] irq_st_q;
  thread_vec_t                    irq_pend;
  thread_vec_t                    irq_live;
  thread_vec_t                    irq_early;
  thread_vec_t                    irq_near;
  thread_vec_t                    irq_cand;
  thread_vec_t                    irq_hold;
  thread_vec_t                    irq_abandon;
  thread_vec_t                    vec_sel;
  thread_vec_t                    vec_early;
  thread_vec_t                    vec_done_q;
  thread_vec_t                    vec_owed_q;
  thread_vec_t                    vec_owed_d;
  thread_vec_t                    older_live;
  logic                           marker_slot;
  tid_t                           marker_tid;
  logic                           dbg_slot;
  logic                           dbg_sent_q;
  logic                           op_slot;
  logic                           op_issue;
  tid_t                           op_tid;
  pkt_t                           op_pkt;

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
      if (s <= StE1 && redirect_kill[tid_q[s]] && !mwr_q[s]) begin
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
      write_due[t] = 1'b0;
      for (int s = 0; s < NumStages; s++) begin
        if (valid_q[s] && tid_q[s] == tid_t'(t)) begin
          in_flight[t] = 1'b1;
          wait_hold[t] |= wait_q[s];
          if (s <= StE3) begin
            write_due[t] |= first_q[s];
          end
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
  // A thread counts as woken from the cycle its wake is recorded for a packet
  // in E3 or W, even if that packet has not parked yet, until it re-issues or
  // commits. Missing the early wake lets an owner lock the word again ahead
  // of the woken thread.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      woken[t] = replay_q[t] ||
                 (state_q[t] == TS_PARKED && woken_q[t]) ||
                 (valid_q[StE3] && tid_q[StE3] == tid_t'(t) && wake_e3_q) ||
                 (valid_q[StW] && tid_q[StW] == tid_t'(t) && wake_w_q);
    end
  end

  // The replay of a woken thread is exempt, or two woken memop threads hold
  // each other for ever. The first own turn after a write pass is skipped so
  // that the unlock wake of the memory reaches the hold first.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      thread_vec_t others;

      others = woken;
      others[t] = 1'b0;
      memop_head[t] = head_pkt_i[t].has_memop;
      memop_hold[t] = memop_head[t] &&
                      ((!replay_q[t] && |others) || after_write_q[t]) &&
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
                 !irq_hold[t] &&
                 !write_due[t] &&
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

    sel_valid      = !write_slot && !op_slot && (owner_ready || (steal_ok && steal_found));
    sel_tid        = owner_ready ? turn_q : steal_tid;
    issue          = sel_valid && !wdec_kill[sel_tid];

    grant          = '0;
    grant[sel_tid] = issue;
  end

  // write micro-op
  // A first pass in E3 was issued four cycles ago in its own turn, so this
  // turn belongs to its write micro-op. It takes no ready check and pops
  // nothing from fetch.
  assign memop_r.slot = r_pkt_q.uop[SlotD1].mem.memop;
  assign memop_r.uop = memop_r.slot ? r_pkt_q.uop[SlotD1] : r_pkt_q.uop[SlotD0];
  assign write_slot = valid_q[StE3] && first_q[StE3];
  assign write_tid = tid_q[StE3];
  assign write_issue = write_slot && !wdec_kill[write_tid];

  always_comb begin
    write_pkt = '0;
    write_pkt.mwr = 1'b1;
    write_pkt.is_wait = wait_q[StE3];
    write_pkt.uop[SlotD0+int'(memop_e3_q.slot)] = memop_e3_q.uop;
  end

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      after_write_d[t] = after_write_q[t];
      if (write_issue && write_tid == tid_t'(t)) begin
        after_write_d[t] = 1'b1;
      end else if (turn_q == tid_t'(t)) begin
        after_write_d[t] = 1'b0;
      end
    end
  end

  assign pop_valid_o      = issue;
  assign pop_tid_o        = sel_tid;
  assign r_pkt_o          = r_pkt_q;
  assign perf_issue_o     = issue;
  assign perf_issue_tid_o = sel_tid;
  assign perf_empty_o     = !issue && !write_issue;

  // next stage occupancy
  always_comb begin
    valid_d[StR] = issue || write_issue || op_issue;
    tid_d[StR]   = write_slot ? write_tid : op_slot ? op_tid : sel_tid;
    wait_d[StR]  = write_slot ? wait_q[StE3] : !op_slot && head_pkt_i[sel_tid].is_wait;
    first_d[StR] = issue && head_pkt_i[sel_tid].has_memop;
    mwr_d[StR]   = write_slot;
    for (int s = StE1; s < NumStages; s++) begin
      valid_d[s] = live[s-1] && !wdec_kill[tid_q[s-1]];
      tid_d[s]   = tid_q[s-1];
      wait_d[s]  = wait_q[s-1];
      first_d[s] = first_q[s-1];
      mwr_d[s]   = mwr_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      tid_q         <= '0;
      wait_q        <= '0;
      first_q       <= '0;
      mwr_q         <= '0;
      after_write_q <= '0;
      turn_q        <= '0;
      last_steal_q  <= '0;
    end else begin
      valid_q       <= valid_d;
      tid_q         <= tid_d;
      wait_q        <= wait_d;
      first_q       <= first_d;
      mwr_q         <= mwr_d;
      after_write_q <= after_write_d;
      turn_q  <= turn_q + 1'b1;
      if (sel_valid && !owner_ready) begin
        last_steal_q <= sel_tid;
      end
    end
  end

  // packet and write summaries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_pkt_q    <= '0;
      far_e1_q   <= '0;
      far_e2_q   <= '0;
      memop_e1_q <= '0;
      memop_e2_q <= '0;
      memop_e3_q <= '0;
    end else begin
      if (write_slot) begin
        r_pkt_q <= write_pkt;
      end else if (op_slot) begin
        r_pkt_q <= op_pkt;
      end else if (sel_valid) begin
        r_pkt_q <= head_pkt_i[sel_tid];
      end
      memop_e1_q <= memop_r;
      memop_e2_q <= memop_e1_q;
      memop_e3_q <= memop_e2_q;
      far_e1_q.wr      <= r_pkt_q.wr_long;
      far_e1_q.pwr     <= r_pkt_q.pwr_long;
      far_e1_q.usr_wr  <= r_pkt_q.usr_wr;
      far_e1_q.hist_wr <= r_pkt_q.hist_wr;
      far_e1_q.cr_wr   <= r_pkt_q.cr_wr;
      far_e2_q         <= far_e1_q;
    end
  end

  // interrupt entry
  // A pending interrupt stops the thread's issue and sends an entry micro-op
  // down the pipe behind its older packets, where eel_flow takes the entry in
  // W. It may take the turn of any thread but the reserved one, and it waits
  // while a memop first pass still owes its write micro-op. The reserved
  // thread's handler packet can follow it at once from the vector buffer,
  // while the micro-op is between R and E3 and every older packet of the
  // thread but a write micro-op has left W. An older packet that parks would
  // otherwise remove the handler packet after it has used up the buffer.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      irq_pend[t] = exists[t] && irq_req_i[t].valid && irq_ie_i[t] &&
                    state_q[t] == TS_RUNNING && !step_q[t] && !halt_q[t] && !run_ctl_i.halt[t];
      irq_live[t] = 1'b0;
      irq_early[t] = 1'b0;
      irq_near[t] = 1'b0;
      older_live[t] = 1'b0;
      for (int s = 0; s < NumStages; s++) begin
        if (valid_q[s] && tid_q[s] == tid_t'(t) && irq_st_q[s]) begin
          irq_live[t] = 1'b1;
          irq_early[t] |= s != StW;
          irq_near[t] |= s <= StE1;
        end
        if (valid_q[s] && tid_q[s] == tid_t'(t) && !irq_st_q[s] && !mwr_q[s] && s != StW) begin
          older_live[t] = 1'b1;
        end
      end
      irq_cand[t] = irq_pend[t] && !irq_live[t] && !write_due[t] && !wait_hold[t];
      vec_early[t] = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t) && irq_early[t] &&
                     !vec_done_q[t] && !older_live[t];
      vec_sel[t] = vec_early[t] || (vec_owed_q[t] && vec_ready_i);
      // ELR, SSR, CAUSE and STATUS of the entry reach E1 from W at the earliest
      irq_hold[t] = ((irq_pend[t] || irq_live[t]) && !vec_sel[t]) ||
                    (head_pkt_i[t].cr_rd && irq_near[t]);
    end
  end

  // The reserved thread sends its micro-op in its own turn or the one after,
  // so that its next own turn finds the micro-op in E2 or E3.
  always_comb begin
    logic resv_turn;
    logic resv_next;

    resv_turn = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == turn_q;
    resv_next = sched_cfg_i.resv_en && sched_cfg_i.resv_tid + tid_t'(1) == turn_q;
    marker_slot = 1'b0;
    marker_tid = '0;
    if (sched_cfg_i.resv_en && irq_cand[sched_cfg_i.resv_tid] && (resv_turn || resv_next)) begin
      marker_slot = 1'b1;
      marker_tid = sched_cfg_i.resv_tid;
    end else if (!resv_turn) begin
      for (int t = MaxThreads - 1; t >= 0; t--) begin
        if (irq_cand[t] && !(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t))) begin
          marker_slot = 1'b1;
          marker_tid = tid_t'(t);
        end
      end
    end
    if (resv_turn && marker_tid != turn_q) begin
      marker_slot = 1'b0;
    end

    dbg_slot = dbg_i.valid && !dbg_sent_q && dbg_i.tid == turn_q &&
               state_q[turn_q] == TS_HALTED && exists[turn_q];

    op_slot = !write_slot && (dbg_slot || marker_slot);
    op_tid = dbg_slot ? dbg_i.tid : marker_tid;
    op_issue = op_slot && !wdec_kill[op_tid];
    op_pkt = dbg_slot ? debug_packet(dbg_i.write, dbg_i.cr, dbg_i.num, dbg_i.data) : entry_packet(irq_req_i[marker_tid].line);
  end

  function automatic pkt_t entry_packet(input logic [IrqLineW-1:0] line);
    pkt_t pkt;
    pkt = '0;
    pkt.irq = 1'b1;
    pkt.uop[0].imm[IrqLineW-1:0] = line;
    return pkt;
  endfunction

  // A register write is a movi in X0. Other accesses are a tfrrc or tfrcr in
  // X0, where a general register is read through the M0 case of tfrrc and a
  // written value comes in imm with b_imm set.
  function automatic pkt_t debug_packet(input logic write, input logic cr, input logic [4:0] num,
                                        input logic [31:0] data);
    pkt_t    pkt;
    uop_t    uop;
    reg_id_t id;
    logic    reg_cr;

    pkt = '0;
    uop = '0;
    pkt.dbg = 1'b1;
    reg_cr = 1'b1;
    unique case (num)
      CR_M0:   id = IdM0;
      CR_M1:   id = IdM1;
      CR_CS0:  id = IdCs0;
      CR_CS1:  id = IdCs1;
      default: begin
        id = reg_id_t'(num);
        reg_cr = 1'b0;
      end
    endcase
    if (!cr) begin
      id = reg_id_t'(num);
    end
    uop.imm = data;
    if (write && !cr) begin
      uop.cls = UC_ALU;
      uop.op = 6'(ALU_MOVI);
      uop.d = '{en: 1'b1, pair: 1'b0, id: id};
      pkt.wr_short[id] = 1'b1;
    end else begin
      uop.cls = UC_FLOW;
      uop.fl.op = write ? FL_TFRCR : FL_TFRRC;
      uop.fl.cr = cr ? num : 5'(CR_M0);
      if (write) begin
        uop.b_imm = 1'b1;
        uop.d = '{en: reg_cr, pair: 1'b0, id: id};
        pkt.wr_short[id] = reg_cr;
        pkt.cr_wr = 1'b1;
      end else begin
        uop.a = '{en: !cr || reg_cr, pair: 1'b0, id: id};
        pkt.rd_mask[id] = !cr || reg_cr;
        pkt.cr_rd = 1'b1;
      end
      pkt.has_flow = 1'b1;
      pkt.flow_slot = 2'(SlotX0);
    end
    pkt.uop[SlotX0] = uop;
    return pkt;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_st_q   <= '0;
      vec_done_q <= '0;
      dbg_sent_q <= 1'b0;
    end else begin
      irq_st_q[StR] <= op_issue && !dbg_slot;
      for (int s = StE1; s < NumStages; s++) begin
        irq_st_q[s] <= irq_st_q[s-1];
      end
      for (int t = 0; t < MaxThreads; t++) begin
        if (!irq_live[t]) begin
          vec_done_q[t] <= 1'b0;
        end else if (issue && sel_tid == tid_t'(t) && vec_sel[t]) begin
          vec_done_q[t] <= 1'b1;
        end
      end
      if (!dbg_i.valid) begin
        dbg_sent_q <= 1'b0;
      end else if (op_issue && dbg_slot) begin
        dbg_sent_q <= 1'b1;
      end
    end
  end

  // entry without a handler packet
  // An entry that removes the younger packets, made by the micro-op or by a
  // packet that would park while the interrupt is pending, is reported as exc
  // with the interrupt cause, the only exc whose cause has bit 7 set. The
  // reserved thread then issues the handler packet from the vector buffer in
  // its next own turn.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic reserved;

      reserved = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t);
      irq_park_o[t].valid = irq_pend[t];
      irq_park_o[t].line = irq_req_i[t].line;
      vec_owed_d[t] = vec_owed_q[t];
      if (grant[t] || state_q[t] != TS_RUNNING || halt_q[t]) begin
        vec_owed_d[t] = 1'b0;
      end
      if (wdec_i.valid && wdec_i.exc && wdec_i.cause[7] && wdec_i.tid == tid_t'(t) &&
          irq_pend[t]) begin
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
    end else begin
      vec_owed_q <= vec_owed_d;
    end
  end

  // eel_flow claims the buffer only for a handler that runs ahead of its micro-op
  assign vec_sel_o = vec_sel;
  assign vec_issue_o.valid = issue && vec_early[sel_tid];
  assign vec_issue_o.tid = sel_tid;
  assign vec_issue_o.pc = head_pkt_i[sel_tid].pc;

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

    // an interrupt abandons a parked packet, or a woken one not yet replayed
    irq_abandon = '0;
    if (marker_slot && replay_q[marker_tid]) begin
      abandon_valid = 1'b1;
      abandon_tid   = marker_tid;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (irq_abandon == '0 && exists[t] && state_q[t] == TS_PARKED &&
            !halt_q[t] && !step_q[t] && irq_req_i[t].valid && irq_ie_i[t]) begin
          irq_abandon[t] = 1'b1;
          abandon_valid  = 1'b1;
          abandon_tid    = tid_t'(t);
        end
      end
    end
  end

  assign abandon_o.valid = abandon_valid;
  assign abandon_o.tid   = abandon_tid;

  // thread states
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic in_w;
      logic first_w;

      in_w       = wdec_i.valid && wdec_i.tid == tid_t'(t);
      first_w    = in_w && first_q[StW] && wdec_i.commit;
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
          end else if (in_w && step_q[t] && (wdec_i.commit || wdec_i.exc) && !first_w) begin
            state_d[t] = TS_HALTED;
          end else if (in_w && wdec_i.commit && wdec_i.is_wait && !first_w) begin
            state_d[t] = TS_WAITING;
          end else if (halt_q[t] && !in_flight[t]) begin
            state_d[t] = TS_HALTED;
          end
        end

        TS_WAITING: begin
          if (halt_q[t]) begin
            state_d[t] = TS_HALTED;
          end else if (run_ctl_i.resume[t] || irq_req_i[t].valid) begin
            state_d[t] = TS_RUNNING;
          end
        end

        TS_PARKED: begin
          if (halt_q[t]) begin
            if (abandon_valid && abandon_tid == tid_t'(t)) begin
              state_d[t] = TS_HALTED;
            end
          end else if (irq_abandon[t] || woken_q[t] || wake_i[t]) begin
            state_d[t] = TS_RUNNING;
          end
        end
      endcase

      replay_d[t] = replay_q[t];
      if (state_q[t] == TS_PARKED && state_d[t] == TS_RUNNING && !irq_abandon[t]) begin
        replay_d[t] = 1'b1;
      end
      if (grant[t] || state_d[t] != TS_RUNNING || (marker_slot && marker_tid == tid_t'(t))) begin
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
  // interrupt latency of the reserved thread
  // Counted from the cycle in which the routed request reaches this unit, two
  // cycles after the line, to the issue of the handler's first packet from the
  // vector buffer. The count is dropped when the request, IE or the
  // configuration changes, or the buffer was not ready.
  localparam int unsigned IrqBudget = 10;

  logic       irq_timing_q;
  logic [3:0] irq_wait_q;
  logic       irq_seen;
  logic       irq_done;
  tid_t       resv;
  sched_cfg_t irq_cfg_q;

  assign resv = sched_cfg_i.resv_tid;
  assign irq_seen = sched_cfg_i.resv_en && irq_req_i[resv].valid && irq_ie_i[resv] &&
                    state_q[resv] != TS_HALTED && !step_q[resv] && !halt_q[resv] &&
                    !run_ctl_i.halt[resv];
  assign irq_done = issue && sel_tid == resv && vec_sel[resv];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_timing_q <= 1'b0;
      irq_wait_q   <= '0;
      irq_cfg_q    <= '0;
    end else begin
      irq_cfg_q <= sched_cfg_i;
      if (!irq_timing_q) begin
        irq_timing_q <= irq_seen && vec_ready_i && !irq_live[resv] && irq_cfg_q == sched_cfg_i;
        irq_wait_q   <= 4'd1;
      end else if (irq_done || !(irq_seen || irq_live[resv] || vec_owed_q[resv]) ||
                   !vec_ready_i || irq_cfg_q != sched_cfg_i) begin
        irq_timing_q <= 1'b0;
      end else begin
        irq_wait_q <= irq_wait_q + 4'd1;
      end
    end
  end

  `EEL_ASSERT(IrqLatency, !irq_timing_q || irq_wait_q <= 4'(IrqBudget))
  `EEL_ASSERT(MarkerNotInResvTurn, !(op_issue && !dbg_slot && sched_cfg_i.resv_en &&
                                     turn_q == sched_cfg_i.resv_tid && op_tid != turn_q))
  `EEL_ASSERT(DebugHalted, !(op_issue && dbg_slot && state_q[op_tid] != TS_HALTED))
  `EEL_ASSERT(VecSelReserved, (vec_sel & ~irq_live & ~vec_owed_q) == '0)
  `EEL_ASSERT(VecOwedIdle, (vec_owed_q & (in_r | in_e1 | in_e2)) == '0)
  `EEL_COVER(IrqParkEntry, vec_owed_q != '0)
  `EEL_COVER(IrqFastIssue, irq_done)

  // reservation bound
  // The bound restarts for three cycles after a configuration change, because
  // a packet issued under the old configuration in a foreign turn can still
  // hold the first own turn by its result distance. Interrupt cycles are left
  // to IrqLatency.
  logic       resv_issue;
  logic       sb_violation;
  sched_cfg_t cfg_prev_q;
  logic [1:0] cfg_age_q;
  logic [1:0] cfg_age;
  logic       resv_eligible;
  logic       resv_eligible_q;
  logic       resv_en_q;
  logic       resv_turn_q;
  tid_t       resv_tid_q;
  logic       resv_entered;
  logic [2:0] resv_missed;
  logic [2:0] resv_missed_q;

  always_comb begin
    resv_issue = issue && sched_cfg_i.resv_en && sel_tid == sched_cfg_i.resv_tid;

    if (sched_cfg_i != cfg_prev_q) begin
      cfg_age = '0;
    end else if (cfg_age_q != 2'd3) begin
      cfg_age = cfg_age_q + 2'd1;
    end else begin
      cfg_age = cfg_age_q;
    end

    resv_eligible = sched_cfg_i.resv_en && exists[resv] && cfg_age == 2'd3 &&
                    state_q[resv] == TS_RUNNING && head_valid_i[resv] &&
                    !redirect_kill[resv] && !wdec_kill[resv] &&
                    !halt_q[resv] && !run_ctl_i.halt[resv] && !step_q[resv] &&
                    !wait_hold[resv] && !(irq_req_i[resv].valid && irq_ie_i[resv]) &&
                    !irq_live[resv];

    // an issue is judged in R, where write micro-ops count and entry micro-ops do not
    resv_entered = valid_q[StR] && tid_q[StR] == resv_tid_q && !irq_st_q[StR];
    resv_missed  = (resv_eligible_q && !resv_entered) ? resv_missed_q + 3'd1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_prev_q      <= '0;
      cfg_age_q       <= '0;
      resv_eligible_q <= 1'b0;
      resv_en_q       <= 1'b0;
      resv_turn_q     <= 1'b0;
      resv_tid_q      <= '0;
      resv_missed_q   <= '0;
    end else begin
      cfg_prev_q      <= sched_cfg_i;
      cfg_age_q       <= cfg_age;
      resv_eligible_q <= resv_eligible;
      resv_en_q       <= sched_cfg_i.resv_en;
      resv_turn_q     <= turn_q == resv;
      resv_tid_q      <= resv;
      resv_missed_q   <= resv_missed;
    end
  end

  // scoreboard shadow
  // The stages after R are tracked apart from valid_q and removed by the stage
  // control rules. A packet in R is checked against every older packet of its
  // thread, removed in this cycle or not, and its distance to a packet in
  // stage s is s.
  localparam int unsigned ShortDistance = 2;
  localparam int unsigned LongDistance = 4;
  localparam int unsigned StoreDistance = 3;

  typedef struct packed {
    logic                valid;
    tid_t                tid;
    logic                mwr;
    reg_mask_t           wr_short;
    reg_mask_t           wr_long;
    logic [NumPreds-1:0] pwr_short;
    logic [NumPreds-1:0] pwr_long;
    logic                usr_wr;
    logic                hist_wr;
    logic                cr_wr;
  } shadow_t;

  shadow_t [NumStages-1:0]     shadow;
  shadow_t [NumStages-1:StE1]  shadow_q;
  logic    [NumStages-1:0]     shadow_live;
  logic                        shadow_mismatch;
  logic                        sb_short_hit;
  logic                        sb_long_hit;
  logic                        sb_store_hit;

  always_comb begin
    shadow[StR] = '{
      valid: valid_q[StR],
      tid: tid_q[StR],
      mwr: r_pkt_q.mwr,
      wr_short: r_pkt_q.wr_short,
      wr_long: r_pkt_q.wr_long,
      pwr_short: r_pkt_q.pwr_short,
      pwr_long: r_pkt_q.pwr_long,
      usr_wr: r_pkt_q.usr_wr,
      hist_wr: r_pkt_q.hist_wr,
      cr_wr: r_pkt_q.cr_wr
    };
    for (int s = StE1; s < NumStages; s++) begin
      shadow[s] = shadow_q[s];
    end

    shadow_mismatch = 1'b0;
    for (int s = 0; s < NumStages; s++) begin
      shadow_live[s] = shadow[s].valid &&
                       !(s <= StE1 && redirect_kill[shadow[s].tid] && !shadow[s].mwr);
      shadow_mismatch |= pipe_o[s].valid != shadow_live[s];
      shadow_mismatch |= shadow_live[s] && pipe_o[s].tid != shadow[s].tid;
    end

    sb_short_hit = 1'b0;
    sb_long_hit  = 1'b0;
    sb_store_hit = 1'b0;
    for (int s = StE1; s < NumStages; s++) begin
      logic older;
      logic short_hit;
      logic long_hit;

      older     = shadow[StR].valid && shadow[s].valid && shadow[s].tid == shadow[StR].tid;
      short_hit = |(r_pkt_q.rd_mask & shadow[s].wr_short) ||
                  |(r_pkt_q.prd_mask & shadow[s].pwr_short);
      long_hit  = |(r_pkt_q.rd_mask & shadow[s].wr_long) ||
                  |(r_pkt_q.prd_mask & shadow[s].pwr_long) ||
                  (r_pkt_q.usr_rd && shadow[s].usr_wr) ||
                  (r_pkt_q.hist_rd && shadow[s].hist_wr) ||
                  (r_pkt_q.cr_rd && shadow[s].cr_wr);
      sb_short_hit |= older && short_hit && s < ShortDistance;
      sb_long_hit  |= older && long_hit && s < LongDistance;
      sb_store_hit |= older && (r_pkt_q.has_store || r_pkt_q.has_memop) && !r_pkt_q.mwr &&
                      s < StoreDistance;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      for (int s = StE1; s < NumStages; s++) begin
        shadow_q[s]       <= shadow[s-1];
        shadow_q[s].valid <= shadow_live[s-1] && !wdec_kill[shadow[s-1].tid];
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

  `EEL_ASSERT(ResvBound, resv_missed < 3'd4)
  `EEL_ASSERT(ResvEligibleIssues, !(resv_eligible_q && resv_turn_q) || resv_entered)
  `EEL_ASSERT(ResvNotForeignTurn, !(resv_en_q && resv_entered) || resv_turn_q)
  `EEL_ASSERT(ResvTurnKept, !(resv_en_q && resv_turn_q && valid_q[StR]) ||
                            tid_q[StR] == resv_tid_q)
  `EEL_ASSERT(ResvOwnTurn, !(resv_issue && sel_tid != turn_q))
  `EEL_ASSERT(ScoreboardDistance, !sb_violation)
  `EEL_ASSERT(ShadowPipe, !shadow_mismatch)
  `EEL_ASSERT(ShortResultDistance, !sb_short_hit)
  `EEL_ASSERT(LongResultDistance, !sb_long_hit)
  `EEL_ASSERT(StoreAfterOlder, !sb_store_hit)
  `EEL_ASSERT(OneIssue, $onehot0(grant))
  `EEL_ASSERT(IssueRunning, !issue || state_q[sel_tid] == TS_RUNNING)
  `EEL_ASSERT(IssueExists, !issue || exists[sel_tid])
  `EEL_ASSERT(IssueHeadValid, !issue || head_valid_i[sel_tid])
  `EEL_ASSERT(NoIssueAfterWait, !issue || !wait_hold[sel_tid])
  `EEL_ASSERT(AbandonParked, !abandon_o.valid || state_q[abandon_o.tid] == TS_PARKED ||
                             (marker_slot && marker_tid == abandon_o.tid && replay_q[marker_tid]))
  `EEL_ASSERT(RStageFromIssue, valid_q[StR] |-> $past(issue || write_issue || op_issue) && $past(tid_d[StR])
                              == tid_q[StR])
  `EEL_ASSERT(PipeE1, valid_q[StE1] |-> $past(pipe_o[StR].valid) && $past(pipe_o[StR].tid)
                      == tid_q[StE1])
  `EEL_ASSERT(PipeE2, valid_q[StE2] |-> $past(pipe_o[StE1].valid) && $past(pipe_o[StE1].tid)
                      == tid_q[StE2])
  `EEL_ASSERT(PipeE3, valid_q[StE3] |-> $past(pipe_o[StE2].valid) && $past(pipe_o[StE2].tid)
                      == tid_q[StE3])
  `EEL_ASSERT(PipeW, valid_q[StW] |-> $past(pipe_o[StE3].valid) && $past(pipe_o[StE3].tid)
                     == tid_q[StW])
  `EEL_ASSERT(WdecInW, !wdec_i.valid || (valid_q[StW] && wdec_i.tid == tid_q[StW]))
  `EEL_ASSERT(WriteOwnTurn, !write_slot || write_tid == turn_q)
  `EEL_ASSERT(WriteAfterFirst, valid_q[StR] && mwr_q[StR] |-> valid_q[StW] && first_q[StW]
                               && tid_q[StW] == tid_q[StR])
  `EEL_ASSERT(WriteNeverKilled, !(wdec_kill[tid_q[StE2]] && valid_q[StE2] && mwr_q[StE2]))
  `EEL_ASSERT(WriteOnlyMemop, !write_slot || memop_e3_q.uop.mem.memop)
  `EEL_ASSERT(FirstNotWrite, (first_q & mwr_q) == '0)
  `EEL_ASSERT_KNOWN(PopKnown, {pop_valid_o, pop_tid_o})
  `EEL_ASSERT_KNOWN(PipeKnown, pipe_o)
  `EEL_ASSERT_KNOWN(StateKnown, state_o)

  for (genvar t = 0; t < MaxThreads; t++) begin : g_thread_checks
    `EEL_ASSERT(IdleUnlessRunning, state_q[t] == TS_RUNNING || !in_flight[t] || dbg_sent_q)
    `EEL_ASSERT(AbsentHalted, exists[t] || state_q[t] == TS_HALTED)
    `EEL_ASSERT(StepOnePacket, !(step_q[t] && in_flight[t] && grant[t]))
    `EEL_ASSERT(MemopOwnTurn, !(grant[t] && memop_head[t] && turn_q != tid_t'(t)))
    `EEL_ASSERT(NothingBetweenPasses, !(grant[t] && write_due[t]))
  end
`endif

endmodule
