module eel_flow
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4,
  parameter bit          TRACE = 1'b0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // the decoded packet serves every unit, and only the flow fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  pkt_t                          r_pkt_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  pipe_t                         pipe_i,

  input  logic [NumPreds-1:0][7:0]      preds_i,
  input  logic [31:0]                   usr_i,
  input  logic [31:0]                   hist_i,
  input  opnd_t [NumSlots-1:0]          opnd_i,
  input  pres_t [NumSlots-1:0]          cmp_e1_i,
  input  logic [NumPorts-1:0]           misalign_e1_i,
  output logic [NumSlots-1:0]           en_e1_o,
  output logic                          req_ok_e1_o,

  output flow_res_t                     flow_res_o,
  output redirect_t                     redirect_o,
  output loop_upd_t                     loop_upd_o,

  input  dstat_t [NumPorts-1:0]         dstat_w_i,
  output wdec_t                         wdec_o,
  output wdec_t                         wdec_q_o,

  // halt and resume act on eel_sched only
  /* verilator lint_off UNUSEDSIGNAL */
  input  run_ctl_t                      run_ctl_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          pc_wr_valid_i,
  input  tid_t                          pc_wr_tid_i,
  input  logic [31:0]                   pc_wr_data_i,
  output logic [MaxThreads-1:0][31:0]   pc_o,

  input  sched_cfg_t                    sched_cfg_i,
  output logic                          sched_wr_valid_o,
  output logic [31:0]                   sched_wr_data_o,

  input  rf_trace_t                     rf_trace_i,
  input  trace_st_t [NumPorts-1:0]      st_w_i,
  output trace_t                        trace_o,

  input  vec_issue_t                    vec_issue_i,
  input  logic [31:0]                   vec_pc_i,
  input  irq_req_t [MaxThreads-1:0]     irq_park_i,
  output logic [MaxThreads-1:0]         irq_ie_o,
  output logic [MaxThreads-1:0][31:0]   evb_o,
  output loop_regs_t [MaxThreads-1:0]   run_o,
  output dbg_rsp_t                      dbg_rsp_o
);

  `include "eel_assert.svh"

  typedef logic [MaxThreads-1:0] thread_vec_t;

  localparam thread_vec_t ThreadMask = thread_vec_t'((1 << NUM_THREADS) - 1);

  // architectural state, kept by the commit
  logic [MaxThreads-1:0][31:0]  pc_q;
  loop_regs_t [MaxThreads-1:0]  loop_q;
  logic [MaxThreads-1:0][31:0]  elr_q;
  logic [MaxThreads-1:0][31:0]  ssr_q;
  logic [MaxThreads-1:0][31:0]  cause_q;
  logic [MaxThreads-1:0][31:0]  evb_q;
  logic [MaxThreads-1:0]        ie_q;

  // running loop state and pending redirects
  loop_regs_t [MaxThreads-1:0]  run_q;
  thread_vec_t                  owed_q;
  thread_vec_t                  owed_d;
  logic [MaxThreads-1:0][31:0]  owed_pc_q;
  logic [MaxThreads-1:0][31:0]  owed_pc_d;

  // stage registers
  flow_pkt_t                    e1_pkt_q;
  flow_cond_t                   e1_cond_q;
  flow_stage_t                  e2_q;
  flow_stage_t                  e3_q;
  flow_stage_t                  w_q;

  assign pc_o = pc_q;
  assign evb_o = evb_q;
  assign run_o = run_q;

  assign irq_ie_o = ie_q;

  // R: flow fields and slot conditions

  /* verilator lint_off UNUSEDSIGNAL */
  uop_t r_flow_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  flow_pkt_t  r_pkt;
  flow_cond_t r_cond;

  assign r_flow_uop = r_pkt_i.uop[r_pkt_i.summary.flow_slot];

  always_comb begin
    r_pkt.pc = r_pkt_i.header.pc;
    r_pkt.seq_pc = r_pkt_i.header.seq_pc;
    r_pkt.next_pc = r_pkt_i.header.next_pc;
    r_pkt.offset_pc = r_pkt_i.header.dbg || r_pkt_i.header.irq ? r_flow_uop.imm :
                      r_pkt_i.header.pc + r_flow_uop.imm;
    r_pkt.loop_end = r_pkt_i.header.loop_end;
    r_pkt.fetch_err = r_pkt_i.header.fetch_err;
    r_pkt.illegal = r_pkt_i.header.illegal;
    r_pkt.is_trap = r_pkt_i.summary.is_trap;
    r_pkt.is_wait = r_pkt_i.summary.is_wait;
    r_pkt.mwr = r_pkt_i.header.mwr;
    r_pkt.dbg = r_pkt_i.header.dbg;
    r_pkt.irq = r_pkt_i.header.irq;
    r_pkt.memop = r_pkt_i.summary.has_memop;
    r_pkt.has_flow = r_pkt_i.summary.has_flow && r_flow_uop.cls == UC_FLOW;
    r_pkt.flow_slot = r_pkt_i.summary.flow_slot;
    r_pkt.fl = r_flow_uop.fl;
    r_pkt.b_imm = r_flow_uop.b_imm;
    r_pkt.d = r_flow_uop.d;
    r_pkt.pd = r_flow_uop.pd;

    for (int s = 0; s < NumSlots; s++) begin
      r_cond.cond[s] = r_pkt_i.uop[s].cond;
      r_cond.nop[s] = r_pkt_i.uop[s].cls == UC_NOP;
      r_cond.writer[s] = r_pkt_i.uop[s].cls == UC_ALU && r_pkt_i.uop[s].pd_en &&
                         !r_pkt_i.uop[s].pd_long;
      r_cond.pd[s] = r_pkt_i.uop[s].pd;
    end
    r_cond.cmpj = r_pkt.has_flow && r_flow_uop.fl.op == FL_CMPJ;
    r_cond.cmpj_pd = r_flow_uop.pd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_pkt_q <= '0;
      e1_cond_q <= '0;
    end else begin
      e1_pkt_q <= r_pkt;
      e1_cond_q <= r_cond;
    end
  end

  // E1: packet state

  tid_t        e1_tid;
  logic        e1_live;
  logic        e1_doomed;
  logic        e1_fault_pkt;
  logic        e1_act;
  logic [1:0]  e1_fs;
  flow_op_e    e1_fop;
  logic [31:0] e1_rs;
  logic [31:0] e1_rt;
  loop_regs_t  e1_run;

  // A debug micro-op is not fetched, so no redirect removes or dooms it. Its
  // thread is halted with nothing older in flight, and the owed redirect of
  // that thread's last branch can still be waiting for the port.
  assign e1_tid = pipe_i[StE1].tid;
  assign e1_live = pipe_i[StE1].valid &&
                   !(redirect_o.valid && redirect_o.tid == e1_tid && !e1_pkt_q.dbg);
  // The write micro-op follows a lock that is already taken, so an owed
  // redirect never dooms it. Neither does it doom an entry micro-op, which
  // drops the owed redirect here because its own W decides where fetch goes.
  assign e1_doomed = owed_q[e1_tid] && !e1_pkt_q.mwr && !e1_pkt_q.irq && !e1_pkt_q.dbg;
  assign e1_fault_pkt = e1_pkt_q.fetch_err || e1_pkt_q.illegal || e1_pkt_q.is_trap;
  assign e1_act = e1_live && !e1_doomed && !e1_fault_pkt && !e1_pkt_q.mwr && !e1_pkt_q.irq;
  assign e1_fs = e1_pkt_q.flow_slot;
  assign e1_fop = e1_pkt_q.fl.op;
  // a debug write from the control port carries its value in imm
  assign e1_rs = (e1_pkt_q.dbg && e1_pkt_q.b_imm) ? e1_pkt_q.offset_pc : opnd_i[e1_fs].a[31:0];
  assign e1_rt = opnd_i[e1_fs].b[31:0];
  assign e1_run = run_q[e1_tid];

  // An entry micro-op of the same thread in W hands its ELR, SSR, CAUSE and
  // STATUS to a handler packet in E1, which the scheduler lets in one cycle
  // before the entry is written.
  logic irq_fwd;

  assign irq_fwd = pipe_i[StW].valid && w_q.irq && !w_q.doomed && ie_q[e1_tid] &&
                   pipe_i[StW].tid == e1_tid;

  // compare of cmpjump
  logic e1_cmpj_res;

  always_comb begin
    unique case (e1_pkt_q.fl.cmp)
      2'd0: e1_cmpj_res = e1_rs == e1_rt;
      2'd1: e1_cmpj_res = $signed(e1_rs) > $signed(e1_rt);
      default: e1_cmpj_res = e1_rs > e1_rt;
    endcase
  end

  // conditions and .new predicates
  logic [NumSlots-1:0] slot_en;

  eel_flow_cond u_cond (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(pipe_i[StE1].valid && !e1_pkt_q.illegal),
    .cond_i(e1_cond_q),
    .preds_i(preds_i),
    .cmp_i(cmp_e1_i),
    .cmpj_res_i(e1_cmpj_res),
    .en_o(slot_en)
  );

  assign en_e1_o = slot_en;

  assign req_ok_e1_o = !e1_pkt_q.illegal && !e1_pkt_q.fetch_err && !e1_pkt_q.is_trap &&
                       !(|misalign_e1_i) && !e1_doomed;

  // branch and loop resolution
  flow_outcome_t outcome;

  eel_flow_branch u_branch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(e1_act),
    .pkt_i(e1_pkt_q),
    .rs_i(e1_rs),
    .run_i(e1_run),
    .rte_pc_i(irq_fwd ? pc_q[e1_tid] : elr_q[e1_tid]),
    .flow_en_i(slot_en[e1_fs]),
    .cmpj_res_i(e1_cmpj_res),
    .outcome_o(outcome)
  );

  // early faults
  logic        e1_fault;
  logic [15:0] e1_cause;
  logic [6:0]  e1_vector;

  always_comb begin
    e1_fault = 1'b1;
    e1_cause = CauseFetchErr;
    e1_vector = VecFetchErr;
    if (e1_pkt_q.fetch_err) begin
      e1_cause = CauseFetchErr;
      e1_vector = VecFetchErr;
    end else if (e1_pkt_q.illegal) begin
      e1_cause = CauseIllegal;
      e1_vector = VecIllegal;
    end else if (e1_pkt_q.is_trap) begin
      e1_cause = {e1_pkt_q.fl.cnt[7:0], CauseTrap[7:0]};
      e1_vector = VecTrap;
    end else if (|misalign_e1_i) begin
      e1_cause = CauseMisalign;
      e1_vector = VecMisalign;
    end else begin
      e1_fault = 1'b0;
    end
  end

  // control register read of tfrrc
  // A SCHED write that committed in the last cycle is still on its way to
  // eel_ctl, so a read at distance 4 takes it from the write register.
  logic [31:0] cr_read;

  always_comb begin
    unique case (e1_pkt_q.fl.cr)
      CR_SA0:    cr_read = e1_run[LoopSa0];
      CR_LC0:    cr_read = e1_run[LoopLc0];
      CR_SA1:    cr_read = e1_run[LoopSa1];
      CR_LC1:    cr_read = e1_run[LoopLc1];
      CR_PREDS:  cr_read = {preds_i[3], preds_i[2], preds_i[1], preds_i[0]};
      CR_M0, CR_M1, CR_CS0, CR_CS1: cr_read = e1_rs;
      CR_USR:    cr_read = usr_i;
      CR_HIST:   cr_read = hist_i;
      CR_PC:     cr_read = e1_pkt_q.pc;
      CR_ELR:    cr_read = irq_fwd ? pc_q[e1_tid] : elr_q[e1_tid];
      CR_SSR:    cr_read = irq_fwd ? {31'd0, ie_q[e1_tid]} : ssr_q[e1_tid];
      CR_CAUSE:  cr_read = irq_fwd ? {16'd0, w_q.cause} : cause_q[e1_tid];
      CR_EVB:    cr_read = evb_q[e1_tid];
      CR_STATUS: cr_read = {31'd0, ie_q[e1_tid] && !irq_fwd};
      CR_SCHED:  cr_read = sched_wr_valid_o ? {28'd0, sched_wr_data_o[3:0]} :
                           {28'd0, sched_cfg_i.resv_tid, sched_cfg_i.resv_en,
                            sched_cfg_i.dynamic};
      CR_TID:    cr_read = {{(32 - TidW) {1'b0}}, e1_tid};
      default:   cr_read = '0;
    endcase
  end

  // flow result for E2
  flow_res_t flow_res_d;
  flow_res_t flow_res_q;
  logic      e1_tfrcr;

  assign e1_tfrcr = outcome.flow_en && e1_fop == FL_TFRCR;

  always_comb begin
    flow_res_d = '0;
    flow_res_d.valid = e1_act && e1_pkt_q.has_flow;
    flow_res_d.slot = e1_fs;
    flow_res_d.lane.pair = 1'b0;
    flow_res_d.lane.id = e1_pkt_q.d.id;
    flow_res_d.pred.pd = e1_pkt_q.pd;
    flow_res_d.pred.val = {8{e1_cmpj_res}};
    flow_res_d.pall = e1_rs;
    flow_res_d.usr = {31'd0, e1_rs[0]};
    flow_res_d.hist = e1_rs;

    unique case (e1_fop)
      FL_CALL, FL_CALLR: flow_res_d.lane.data = {32'd0, e1_pkt_q.seq_pc};
      FL_TFRRC:          flow_res_d.lane.data = {32'd0, cr_read};
      default:           flow_res_d.lane.data = {32'd0, e1_rs};
    endcase

    if (flow_res_d.valid && outcome.flow_en) begin
      flow_res_d.lane.en = e1_pkt_q.d.en &&
                           (e1_fop == FL_CALL || e1_fop == FL_CALLR || e1_fop == FL_TFRRC ||
                            e1_fop == FL_TFRCR);
      flow_res_d.pred.en = e1_cond_q.cmpj;
      flow_res_d.pall_en = e1_tfrcr && e1_pkt_q.fl.cr == CR_PREDS;
      flow_res_d.usr_en = e1_tfrcr && e1_pkt_q.fl.cr == CR_USR;
      flow_res_d.hist_en = e1_tfrcr && e1_pkt_q.fl.cr == CR_HIST;
    end
  end

  always_comb begin
    flow_res_o = flow_res_q;
    if (!pipe_i[StE2].valid) begin
      flow_res_o.valid = 1'b0;
      flow_res_o.lane.en = 1'b0;
      flow_res_o.pred.en = 1'b0;
      flow_res_o.pall_en = 1'b0;
      flow_res_o.usr_en = 1'b0;
      flow_res_o.hist_en = 1'b0;
    end
  end

  // loop register update for fetch
  loop_upd_t loop_upd_d;
  loop_upd_t loop_upd_q;

  always_comb begin
    loop_upd_d = '0;
    loop_upd_d.tid = e1_tid;
    if (outcome.flow_en && e1_fop == FL_LOOP) begin
      loop_upd_d.valid = e1_act && e1_pkt_q.fl.regcount;
      loop_upd_d.level = e1_pkt_q.fl.level;
    end else if (e1_tfrcr && e1_pkt_q.fl.cr <= CR_LC1) begin
      loop_upd_d.valid = e1_act;
      loop_upd_d.level = e1_pkt_q.fl.cr[1];
    end
    loop_upd_d.sa = loop_upd_d.level ? outcome.loop_after[LoopSa1] :
                                       outcome.loop_after[LoopSa0];
    loop_upd_d.lc = loop_upd_d.level ? outcome.loop_after[LoopLc1] :
                                       outcome.loop_after[LoopLc0];
  end

  // A debug write of a halted thread leaves the fetch copy alone, start
  // reloads it. An update of a packet in E2 in its thread's park or fault
  // cycle still goes out, and the redirect of the next cycle overwrites it.
  assign loop_upd_o.valid = loop_upd_q.valid && pipe_i[StE2].valid && !e2_q.dbg;
  assign loop_upd_o.tid = loop_upd_q.tid;
  assign loop_upd_o.level = loop_upd_q.level;
  assign loop_upd_o.sa = loop_upd_q.sa;
  assign loop_upd_o.lc = loop_upd_q.lc;

  // stage state for E2
  flow_stage_t e1_stage;
  logic        e1_redirect;

  assign e1_redirect = e1_act && !outcome.next_match && !e1_pkt_q.dbg;

  always_comb begin
    e1_stage = '0;
    e1_stage.doomed = e1_doomed;
    e1_stage.mwr = e1_pkt_q.mwr;
    e1_stage.memop = e1_pkt_q.memop;
    e1_stage.dbg = e1_pkt_q.dbg;
    e1_stage.pc = e1_pkt_q.pc;
    e1_stage.irq = e1_pkt_q.irq;
    e1_stage.next_pc = e1_pkt_q.is_trap ? e1_pkt_q.seq_pc : outcome.next;
    e1_stage.loop_wr = e1_act ? outcome.loop_wr : '0;
    // A trap carries its next packet address for ELR, and a write to ELR up to
    // SCHED carries its value in place of SA0, which such a packet never writes.
    e1_stage.loop_val = outcome.loop_after;
    e1_stage.fault = e1_fault;
    e1_stage.trap = e1_pkt_q.is_trap && !e1_pkt_q.fetch_err && !e1_pkt_q.illegal;
    e1_stage.cause = e1_pkt_q.irq ? (CauseIrq | 16'(e1_pkt_q.offset_pc[IrqLineW-1:0])) : e1_cause;
    e1_stage.vector = e1_vector;
    e1_stage.is_wait = e1_pkt_q.is_wait;
    e1_stage.rte = outcome.flow_en && e1_fop == FL_RTE;
    e1_stage.cr_en = e1_tfrcr && e1_pkt_q.fl.cr >= CR_ELR && e1_pkt_q.fl.cr <= CR_SCHED;
    e1_stage.cr_num = cr_num_e'(e1_pkt_q.fl.cr);
    if (e1_stage.cr_en) begin
      unique case (e1_pkt_q.fl.cr)
        CR_EVB:    e1_stage.loop_val[LoopSa0] = {e1_rs[31:7], 7'd0};
        CR_STATUS: e1_stage.loop_val[LoopSa0] = {31'd0, e1_rs[0]};
        CR_SCHED:  e1_stage.loop_val[LoopSa0] = {28'd0, e1_rs[3:0]};
        default:   e1_stage.loop_val[LoopSa0] = e1_rs;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_res_q <= '0;
      loop_upd_q <= '0;
      e2_q <= '0;
      e3_q <= '0;
      w_q <= '0;
    end else begin
      flow_res_q <= flow_res_d;
      loop_upd_q <= loop_upd_d;
      e2_q <= e1_stage;
      e3_q <= e2_q;
      w_q <= e3_q;
    end
  end

  // W: decision, entry and architectural state

  logic        w_redirect;
  logic [31:0] w_redirect_pc;
  logic        dbg_commit;
  tid_t        w_tid;

  assign w_tid = pipe_i[StW].tid;

  eel_flow_commit #(
    .NUM_THREADS(NUM_THREADS),
    .TRACE(TRACE)
  ) u_commit (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pipe_i(pipe_i),
    .w_i(w_q),
    .dstat_w_i(dstat_w_i),
    .wdec_o(wdec_o),
    .wdec_q_o(wdec_q_o),
    .redirect_o(w_redirect),
    .redirect_pc_o(w_redirect_pc),
    .pc_wr_valid_i(pc_wr_valid_i),
    .pc_wr_tid_i(pc_wr_tid_i),
    .pc_wr_data_i(pc_wr_data_i),
    .pc_o(pc_q),
    .loop_o(loop_q),
    .elr_o(elr_q),
    .ssr_o(ssr_q),
    .cause_o(cause_q),
    .evb_o(evb_q),
    .ie_o(ie_q),
    .sched_wr_valid_o(sched_wr_valid_o),
    .sched_wr_data_o(sched_wr_data_o),
    .dbg_commit_o(dbg_commit),
    .vec_issue_i(vec_issue_i),
    .vec_pc_i(vec_pc_i),
    .irq_park_i(irq_park_i),
    .rf_trace_i(rf_trace_i),
    .st_w_i(st_w_i),
    .trace_o(trace_o)
  );

  // redirects

  logic        redirect_valid_d;
  tid_t        redirect_tid_d;
  logic [31:0] redirect_pc_d;
  logic        redirect_valid_q;
  tid_t        redirect_tid_q;
  logic [31:0] redirect_pc_q;
  thread_vec_t start_req;
  thread_vec_t owed_hold;
  thread_vec_t owed_drop;
  thread_vec_t owed_pick;
  logic        owed_any;
  tid_t        owed_tid;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      start_req[t] = (run_ctl_i.start[t] || run_ctl_i.step[t]) && t < NUM_THREADS;
    end
  end

  // An owed redirect of the reserved thread waits while the thread has an
  // interrupt that can be taken or an entry micro-op in R, so that it never
  // removes the micro-op or holds the handler packet. Every entry micro-op
  // drops the owed redirect of its thread in E1.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      owed_hold[t] = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t) &&
                     (irq_park_i[t].valid ||
                      (pipe_i[StR].valid && pipe_i[StR].tid == tid_t'(t) && r_pkt_i.header.irq));
      owed_drop[t] = e1_live && e1_pkt_q.irq && e1_tid == tid_t'(t);
    end
  end

  always_comb begin
    owed_any = 1'b0;
    owed_tid = '0;
    for (int t = MaxThreads - 1; t >= 0; t--) begin
      if ((owed_q[t] && !owed_hold[t]) || start_req[t]) begin
        owed_any = 1'b1;
        owed_tid = tid_t'(t);
      end
    end
  end

  always_comb begin
    redirect_valid_d = 1'b0;
    redirect_tid_d = '0;
    redirect_pc_d = '0;
    owed_pick = '0;
    if (w_redirect) begin
      redirect_valid_d = 1'b1;
      redirect_tid_d = w_tid;
      redirect_pc_d = w_redirect_pc;
    end else if (e1_redirect) begin
      redirect_valid_d = 1'b1;
      redirect_tid_d = e1_tid;
      redirect_pc_d = outcome.next;
    end else if (owed_any) begin
      owed_pick[owed_tid] = 1'b1;
      redirect_valid_d = 1'b1;
      redirect_tid_d = owed_tid;
      redirect_pc_d = start_req[owed_tid] ? pc_q[owed_tid] : owed_pc_q[owed_tid];
    end
  end

  // A redirect that loses the port stays owed. Packets of its thread that reach
  // E1 meanwhile are on a wrong path: they send no request and leave W with no
  // decision.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      owed_d[t] = owed_q[t] && !owed_drop[t];
      owed_pc_d[t] = owed_pc_q[t];
      if (start_req[t]) begin
        owed_d[t] = 1'b1;
        owed_pc_d[t] = pc_q[t];
      end
      if (e1_redirect && e1_tid == tid_t'(t) && w_redirect) begin
        owed_d[t] = 1'b1;
        owed_pc_d[t] = outcome.next;
      end
      if (owed_pick[t]) begin
        owed_d[t] = 1'b0;
      end
      if (w_redirect && w_tid == tid_t'(t)) begin
        owed_d[t] = 1'b0;
      end
    end
  end

  // The loop state of a redirect is the running state of its thread after the
  // redirect's own cycle, where every source above leaves it, so it is read
  // from run_q behind the register instead of being registered twice.
  assign redirect_o.valid = redirect_valid_q;
  assign redirect_o.tid = redirect_tid_q;
  assign redirect_o.pc = redirect_pc_q;
  assign {redirect_o.lc1, redirect_o.sa1, redirect_o.lc0, redirect_o.sa0} = run_q[redirect_tid_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_valid_q <= 1'b0;
      redirect_tid_q <= '0;
      redirect_pc_q <= '0;
      owed_q <= '0;
      owed_pc_q <= '0;
    end else begin
      redirect_valid_q <= redirect_valid_d;
      redirect_tid_q <= redirect_tid_d;
      redirect_pc_q <= redirect_pc_d;
      owed_q <= owed_d;
      owed_pc_q <= owed_pc_d;
    end
  end

  // running loop state
  // Every packet updates it in E1 in program order. A park or fault in W sets
  // it back to the committed state in its own cycle, which also undoes the
  // update of a younger packet of the thread in E1 in that cycle.
  loop_regs_t [MaxThreads-1:0] run_d;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      run_d[t] = run_q[t];
      if (e1_act && e1_tid == tid_t'(t)) begin
        run_d[t] = outcome.loop_after;
      end
      if (start_req[t] || (w_redirect && w_tid == tid_t'(t))) begin
        run_d[t] = loop_q[t];
      end
      if (t >= NUM_THREADS) begin
        run_d[t] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= run_d;
    end
  end

  // debug access result, read in E1 and answered when the micro-op commits
  logic [31:0] dbg_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_data_q <= '0;
    end else if (pipe_i[StE1].valid && e1_pkt_q.dbg) begin
      dbg_data_q <= cr_read;
    end
  end

  assign dbg_rsp_o.valid = dbg_commit;
  assign dbg_rsp_o.data = dbg_data_q;

  // assertions

  `EEL_ASSERT(RedirectAligned, !redirect_o.valid || redirect_o.pc[1:0] == 2'b00)
  `EEL_ASSERT(RedirectThread, !redirect_o.valid || int'(redirect_o.tid) < NUM_THREADS)
  `EEL_ASSERT(OwedThread, (owed_q & ~ThreadMask) == '0)
  `EEL_ASSERT(LoopUpdFlow, !loop_upd_o.valid || pipe_i[StE2].valid)
  `EEL_ASSERT(FlowResSlot, !flow_res_o.valid || flow_res_o.slot == flow_res_q.slot)
  `EEL_ASSERT(WKillEndsOwed, !(w_redirect && owed_d[w_tid]))
  // eel_ctl holds the control port until the answer, so a debug micro-op in W must commit
  `EEL_ASSERT(DebugCommits, !(pipe_i[StW].valid && w_q.dbg) || dbg_commit)
  `EEL_ASSERT(CmpjUnconditional, !(pipe_i[StE1].valid && e1_cond_q.cmpj) ||
                                 !e1_cond_q.cond[e1_fs].en)
  `EEL_ASSERT(NewOneLevel, !(pipe_i[StE1].valid && !e1_pkt_q.illegal) ||
                           (e1_cond_q.writer & cond_new_mask()) == '0)
  `EEL_ASSERT_KNOWN(RedirectKnown, redirect_o.valid)

  `EEL_COVER(NextPcMismatch, e1_act && !outcome.next_match && !outcome.taken)
  `EEL_COVER(BranchRedirect, e1_act && outcome.taken && !outcome.next_match)
  `EEL_COVER(RedirectOwed, |owed_q)
  `EEL_COVER(DoomedPacket, w_q.doomed && pipe_i[StW].valid)
  `EEL_COVER(LoopBothEnds, e1_act && e1_pkt_q.loop_end == 2'b11)

  function automatic logic [NumSlots-1:0] cond_new_mask();
    logic [NumSlots-1:0] mask;
    for (int s = 0; s < NumSlots; s++) begin
      mask[s] = e1_cond_q.cond[s].en && e1_cond_q.cond[s].is_new;
    end
    return mask;
  endfunction

`ifndef SYNTHESIS
  // commit decision
  // The early faults are carried again from R, apart from w_q, so that a fault
  // lost between E1 and W is seen as well.
  logic fault_r_q;
  logic fault_e1;
  logic fault_e2_q;
  logic fault_e3_q;
  logic fault_w_q;
  logic port_error;
  logic port_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_r_q  <= 1'b0;
      fault_e2_q <= 1'b0;
      fault_e3_q <= 1'b0;
      fault_w_q  <= 1'b0;
    end else begin
      fault_r_q  <= r_pkt_i.header.fetch_err || r_pkt_i.header.illegal || r_pkt_i.summary.is_trap;
      fault_e2_q <= fault_e1;
      fault_e3_q <= fault_e2_q;
      fault_w_q  <= fault_e3_q;
    end
  end

  always_comb begin
    fault_e1   = fault_r_q || |misalign_e1_i;
    port_error = 1'b0;
    port_retry = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      port_error |= dstat_w_i[p].active && dstat_w_i[p].code == RSP_ERROR;
      port_retry |= dstat_w_i[p].active && dstat_w_i[p].code == RSP_RETRY;
    end
  end

  `EEL_ASSERT(WdecExclusive, $onehot0({wdec_o.commit, wdec_o.park, wdec_o.exc}) &&
                             wdec_o.valid == (wdec_o.commit || wdec_o.park || wdec_o.exc))
  `EEL_ASSERT(CommitClean, !wdec_o.commit || !(fault_w_q || port_error || port_retry))
  `EEL_ASSERT(ParkOnRetry, !wdec_o.park || (port_retry && !port_error))
  `EEL_ASSERT(NoRequestOnFault, !(pipe_i[StE1].valid && fault_e1) || !req_ok_e1_o)
`endif

endmodule
