module eel_flow
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  pkt_t                          r_pkt_i,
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

  input  vec_issue_t                    vec_issue_i = '0,
  input  irq_req_t [MaxThreads-1:0]     irq_park_i = '0,
  output logic [MaxThreads-1:0]         irq_ie_o,
  output logic [MaxThreads-1:0][31:0]   evb_o,
  output logic [MaxThreads-1:0][3:0][31:0] run_o,
  output dbg_rsp_t                      dbg_rsp_o
);

  `include "eel_assert.svh"

  localparam int unsigned NumLoopRegs = 4;
  localparam int unsigned LoopSa0 = 0;
  localparam int unsigned LoopLc0 = 1;
  localparam int unsigned LoopSa1 = 2;
  localparam int unsigned LoopLc1 = 3;

  typedef logic [NumLoopRegs-1:0][31:0] loop_regs_t;
  typedef logic [MaxThreads-1:0] thread_vec_t;

  localparam thread_vec_t ThreadMask = thread_vec_t'((1 << NUM_THREADS) - 1);

  // per-packet flow state carried from E1 to W
  typedef struct packed {
    logic                    doomed;
    logic                    mwr;
    logic                    memop;
    logic                    dbg;
    logic                    irq;
    logic [31:0]             pc;
    logic [31:0]             next_pc;
    logic [NumLoopRegs-1:0]  loop_wr;
    loop_regs_t              loop_val;
    logic                    fault;
    logic                    trap;
    logic [15:0]             cause;
    logic [6:0]              vector;
    logic                    is_wait;
    logic                    rte;
    logic                    cr_en;
    cr_num_e                 cr_num;
  } flow_stage_t;

  // architectural state
  logic [MaxThreads-1:0][31:0]  pc_q;
  loop_regs_t [MaxThreads-1:0]  loop_q;
  logic [MaxThreads-1:0][31:0]  elr_q;
  logic [MaxThreads-1:0][31:0]  ssr_q;
  logic [MaxThreads-1:0][31:0]  cause_q;
  logic [MaxThreads-1:0][31:0]  evb_q;
  logic [MaxThreads-1:0][31:0]  status_q;

  // running loop state and pending redirects
  loop_regs_t [MaxThreads-1:0]  run_q;
  thread_vec_t                  owed_q;
  thread_vec_t                  owed_d;
  logic [MaxThreads-1:0][31:0]  owed_pc_q;
  logic [MaxThreads-1:0][31:0]  owed_pc_d;

  // stage registers
  // The whole packet is staged into E1 and synthesis keeps only the fields used.
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_t                         e1_pkt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0]                  e1_offset_pc_q;
  logic                         e1_offset_match_q;
  logic                         e1_seq_match_q;
  flow_stage_t                  e2_q;
  flow_stage_t                  e3_q;
  flow_stage_t                  w_q;

  assign pc_o = pc_q;

  // R: branch and loop start targets

  /* verilator lint_off UNUSEDSIGNAL */
  uop_t r_flow_uop;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_flow_uop = r_pkt_i.uop[r_pkt_i.flow_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_pkt_q <= '0;
      e1_offset_pc_q <= '0;
      e1_offset_match_q <= 1'b0;
      e1_seq_match_q <= 1'b0;
    end else begin
      e1_pkt_q <= r_pkt_i;
      e1_offset_pc_q <= r_pkt_i.pc + r_flow_uop.imm;
      e1_offset_match_q <= (r_pkt_i.pc + r_flow_uop.imm) == r_pkt_i.next_pc;
      e1_seq_match_q <= r_pkt_i.seq_pc == r_pkt_i.next_pc;
    end
  end

  // E1: packet state

  tid_t        e1_tid;
  logic        e1_live;
  logic        e1_doomed;
  logic        e1_fault_pkt;
  logic        e1_act;
  /* verilator lint_off UNUSEDSIGNAL */
  uop_t        e1_flow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0]  e1_fs;
  logic        e1_has_flow;
  flow_op_e    e1_fop;
  logic [31:0] e1_rs;
  logic [31:0] e1_rt;
  loop_regs_t  e1_run;

  assign e1_tid = pipe_i[StE1].tid;
  assign e1_live = pipe_i[StE1].valid &&
                   !(redirect_o.valid && redirect_o.tid == e1_tid);
  // The write micro-op follows a lock that is already taken, so an owed
  // redirect never dooms it.
  assign e1_doomed = owed_q[e1_tid] && !e1_pkt_q.mwr;
  assign e1_fault_pkt = e1_pkt_q.fetch_err || e1_pkt_q.illegal || e1_pkt_q.is_trap;
  assign e1_act = e1_live && !e1_doomed && !e1_fault_pkt && !e1_pkt_q.mwr && !e1_pkt_q.irq;
  assign e1_fs = e1_pkt_q.flow_slot;
  assign e1_flow = e1_pkt_q.uop[e1_fs];
  assign e1_has_flow = e1_pkt_q.has_flow && e1_flow.cls == UC_FLOW;
  assign e1_fop = e1_flow.fl.op;
  // a debug write from the control port carries its value in imm
  assign e1_rs = (e1_pkt_q.dbg && e1_flow.b_imm) ? e1_flow.imm : opnd_i[e1_fs].a[31:0];
  assign e1_rt = opnd_i[e1_fs].b[31:0];
  assign e1_run = run_q[e1_tid];

  // An entry micro-op of the same thread in W hands its ELR, SSR, CAUSE and
  // STATUS to a handler packet in E1, which the scheduler lets in one cycle
  // before the entry is written.
  logic irq_fwd;

  assign irq_fwd = pipe_i[StW].valid && w_q.irq && !w_q.doomed && status_q[e1_tid][0] &&
                   pipe_i[StW].tid == e1_tid;

  // compare of cmpjump
  logic e1_cmpj;
  logic e1_cmpj_res;

  assign e1_cmpj = e1_has_flow && e1_fop == FL_CMPJ;

  always_comb begin
    unique case (e1_flow.fl.cmp)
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
    .valid_i(pipe_i[StE1].valid),
    .uop_i(e1_pkt_q.uop),
    .preds_i(preds_i),
    .cmp_i(cmp_e1_i),
    .cmpj_i(e1_cmpj),
    .cmpj_pd_i(e1_flow.pd),
    .cmpj_res_i(e1_cmpj_res),
    .en_o(slot_en)
  );

  assign en_e1_o = slot_en;

  assign req_ok_e1_o = !e1_pkt_q.illegal && !e1_pkt_q.fetch_err && !e1_pkt_q.is_trap &&
                       !(|misalign_e1_i) && !e1_doomed;

  // branch resolution
  logic        flow_en;
  logic        taken;
  logic [31:0] target;
  logic        target_match;

  assign flow_en = e1_has_flow && slot_en[e1_fs];

  always_comb begin
    taken = 1'b0;
    target = e1_offset_pc_q;
    target_match = e1_offset_match_q;
    if (e1_has_flow) begin
      unique case (e1_fop)
        FL_JUMP, FL_CALL: taken = flow_en;
        FL_JUMPR, FL_CALLR: begin
          taken = flow_en;
          target = {e1_rs[31:2], 2'b00};
          target_match = target == e1_pkt_q.next_pc;
        end
        FL_CMPJ: taken = e1_cmpj_res;
        FL_RTE: begin
          taken = 1'b1;
          target = irq_fwd ? pc_q[e1_tid] : elr_q[e1_tid];
          target_match = target == e1_pkt_q.next_pc;
        end
        default: taken = 1'b0;
      endcase
    end
  end

  // hardware loops
  logic        lc0_above;
  logic        lc1_above;
  logic        back0;
  logic        back1;
  logic        exam1;
  loop_regs_t  loop_after;
  logic [NumLoopRegs-1:0] loop_wr;
  logic [31:0] e1_next;
  logic        next_match;

  assign lc0_above = |e1_run[LoopLc0][31:1];
  assign lc1_above = |e1_run[LoopLc1][31:1];
  assign back0 = !taken && e1_pkt_q.loop_end[0] && lc0_above;
  assign exam1 = !taken && e1_pkt_q.loop_end[1] && !back0;
  assign back1 = exam1 && lc1_above;

  always_comb begin
    loop_after = e1_run;
    loop_wr = '0;

    if (!taken && e1_pkt_q.loop_end[0]) begin
      loop_wr[LoopLc0] = 1'b1;
      loop_after[LoopLc0] = lc0_above ? e1_run[LoopLc0] - 32'd1 : '0;
    end
    if (exam1) begin
      loop_wr[LoopLc1] = 1'b1;
      loop_after[LoopLc1] = lc1_above ? e1_run[LoopLc1] - 32'd1 : '0;
    end

    if (flow_en && e1_fop == FL_LOOP) begin
      loop_wr[{e1_flow.fl.level, 1'b0}] = 1'b1;
      loop_wr[{e1_flow.fl.level, 1'b1}] = 1'b1;
      loop_after[{e1_flow.fl.level, 1'b0}] = e1_offset_pc_q;
      loop_after[{e1_flow.fl.level, 1'b1}] = e1_flow.fl.regcount ? e1_rs :
                                                                  {22'd0, e1_flow.fl.cnt};
    end
    if (flow_en && e1_fop == FL_TFRCR && e1_flow.fl.cr <= CR_LC1) begin
      loop_wr[e1_flow.fl.cr[1:0]] = 1'b1;
      loop_after[e1_flow.fl.cr[1:0]] = e1_rs;
    end
  end

  always_comb begin
    if (taken) begin
      e1_next = target;
      next_match = target_match;
    end else if (back0) begin
      e1_next = e1_run[LoopSa0];
      next_match = e1_run[LoopSa0] == e1_pkt_q.next_pc;
    end else if (back1) begin
      e1_next = e1_run[LoopSa1];
      next_match = e1_run[LoopSa1] == e1_pkt_q.next_pc;
    end else begin
      e1_next = e1_pkt_q.seq_pc;
      next_match = e1_seq_match_q;
    end
  end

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
      e1_cause = {e1_flow.fl.cnt[7:0], CauseTrap[7:0]};
      e1_vector = VecTrap;
    end else if (|misalign_e1_i) begin
      e1_cause = CauseMisalign;
      e1_vector = VecMisalign;
    end else begin
      e1_fault = 1'b0;
    end
  end

  // control register read of tfrrc
  logic [31:0] cr_read;

  always_comb begin
    unique case (e1_flow.fl.cr)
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
      CR_SSR:    cr_read = irq_fwd ? status_q[e1_tid] : ssr_q[e1_tid];
      CR_CAUSE:  cr_read = irq_fwd ? {16'd0, w_q.cause} : cause_q[e1_tid];
      CR_EVB:    cr_read = evb_q[e1_tid];
      CR_STATUS: cr_read = irq_fwd ? (status_q[e1_tid] & ~32'd1) : status_q[e1_tid];
      CR_SCHED:  cr_read = {28'd0, sched_cfg_i.resv_tid, sched_cfg_i.resv_en,
                            sched_cfg_i.dynamic};
      CR_TID:    cr_read = {{(32 - TidW) {1'b0}}, e1_tid};
      default:   cr_read = '0;
    endcase
  end

  // flow result for E2
  flow_res_t flow_res_d;
  flow_res_t flow_res_q;
  logic      e1_tfrcr;

  assign e1_tfrcr = flow_en && e1_fop == FL_TFRCR;

  always_comb begin
    flow_res_d = '0;
    flow_res_d.valid = e1_act && e1_has_flow;
    flow_res_d.slot = e1_fs;
    flow_res_d.lane.pair = 1'b0;
    flow_res_d.lane.id = e1_flow.d.id;
    flow_res_d.pred.pd = e1_flow.pd;
    flow_res_d.pred.val = {8{e1_cmpj_res}};
    flow_res_d.pall = e1_rs;
    flow_res_d.usr = {31'd0, e1_rs[0]};
    flow_res_d.hist = e1_rs;

    unique case (e1_fop)
      FL_CALL, FL_CALLR: flow_res_d.lane.data = {32'd0, e1_pkt_q.seq_pc};
      FL_TFRRC:          flow_res_d.lane.data = {32'd0, cr_read};
      default:           flow_res_d.lane.data = {32'd0, e1_rs};
    endcase

    if (flow_res_d.valid && flow_en) begin
      flow_res_d.lane.en = e1_flow.d.en &&
                           (e1_fop == FL_CALL || e1_fop == FL_CALLR || e1_fop == FL_TFRRC ||
                            e1_fop == FL_TFRCR);
      flow_res_d.pred.en = e1_cmpj;
      flow_res_d.pall_en = e1_tfrcr && e1_flow.fl.cr == CR_PREDS;
      flow_res_d.usr_en = e1_tfrcr && e1_flow.fl.cr == CR_USR;
      flow_res_d.hist_en = e1_tfrcr && e1_flow.fl.cr == CR_HIST;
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
    if (flow_en && e1_fop == FL_LOOP) begin
      loop_upd_d.valid = e1_act && e1_flow.fl.regcount;
      loop_upd_d.level = e1_flow.fl.level;
    end else if (e1_tfrcr && e1_flow.fl.cr <= CR_LC1) begin
      loop_upd_d.valid = e1_act;
      loop_upd_d.level = e1_flow.fl.cr[1];
    end
    loop_upd_d.sa = loop_upd_d.level ? loop_after[LoopSa1] : loop_after[LoopSa0];
    loop_upd_d.lc = loop_upd_d.level ? loop_after[LoopLc1] : loop_after[LoopLc0];
  end

  // a debug write of a halted thread leaves the fetch copy alone, start reloads it
  assign loop_upd_o.valid = loop_upd_q.valid && pipe_i[StE2].valid && !e2_q.dbg;
  assign loop_upd_o.tid = loop_upd_q.tid;
  assign loop_upd_o.level = loop_upd_q.level;
  assign loop_upd_o.sa = loop_upd_q.sa;
  assign loop_upd_o.lc = loop_upd_q.lc;

  // stage state for E2
  flow_stage_t e1_stage;
  logic        e1_redirect;

  assign e1_redirect = e1_act && !next_match && !e1_pkt_q.dbg;

  always_comb begin
    e1_stage = '0;
    e1_stage.doomed = e1_doomed;
    e1_stage.mwr = e1_pkt_q.mwr;
    e1_stage.memop = e1_pkt_q.has_memop;
    e1_stage.dbg = e1_pkt_q.dbg;
    e1_stage.irq = e1_pkt_q.irq;
    e1_stage.pc = e1_pkt_q.pc;
    e1_stage.next_pc = e1_pkt_q.is_trap ? e1_pkt_q.seq_pc : e1_next;
    e1_stage.loop_wr = e1_act ? loop_wr : '0;
    // A trap carries its next packet address for ELR, and a write to ELR up to
    // SCHED carries its value in place of SA0, which such a packet never writes.
    e1_stage.loop_val = loop_after;
    e1_stage.fault = e1_fault;
    e1_stage.trap = e1_pkt_q.is_trap && !e1_pkt_q.fetch_err && !e1_pkt_q.illegal;
    e1_stage.cause = e1_pkt_q.irq ? (CauseIrq | 16'(e1_pkt_q.uop[0].imm[IrqLineW-1:0])) : e1_cause;
    e1_stage.vector = e1_vector;
    e1_stage.is_wait = e1_pkt_q.is_wait;
    e1_stage.rte = flow_en && e1_fop == FL_RTE;
    e1_stage.cr_en = e1_tfrcr && e1_flow.fl.cr >= CR_ELR && e1_flow.fl.cr <= CR_SCHED;
    e1_stage.cr_num = cr_num_e'(e1_flow.fl.cr);
    if (e1_stage.cr_en) begin
      unique case (e1_flow.fl.cr)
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

  // W: decision

  tid_t        w_tid;
  logic        w_valid;
  logic        data_err;
  logic        data_retry;
  logic        w_exc;
  logic        w_park;
  logic        w_commit;
  logic        w_kill;
  logic [31:0] w_cr_val;
  logic        w_retry;
  logic        park_entry;
  logic [15:0] park_cause;
  logic        w_irq;
  logic        irq_take;
  logic        irq_keep;
  logic        irq_kill;

  assign w_cr_val = w_q.loop_val[LoopSa0];
  assign w_tid = pipe_i[StW].tid;
  assign w_valid = pipe_i[StW].valid && !w_q.doomed && !w_q.irq;

  always_comb begin
    data_err = 1'b0;
    data_retry = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      data_err |= dstat_w_i[p].active && dstat_w_i[p].code == RSP_ERROR;
      data_retry |= dstat_w_i[p].active && dstat_w_i[p].code == RSP_RETRY;
    end
  end

  // A packet that would park while its thread's interrupt is pending takes the
  // entry instead, with ELR at the packet, to avoid a second pass of the entry
  // micro-op after the abandon.
  assign w_exc = w_valid && (w_q.fault || data_err);
  assign w_retry = w_valid && !w_q.fault && !data_err && data_retry;
  assign w_park = w_retry && !irq_park_i[w_tid].valid;
  assign park_entry = w_retry && irq_park_i[w_tid].valid;
  assign park_cause = CauseIrq | 16'(irq_park_i[w_tid].line);
  assign w_commit = w_valid && !w_q.fault && !data_err && !data_retry;
  assign w_kill = w_exc || w_retry;

  assign wdec_o.valid = w_valid || irq_kill;
  assign wdec_o.tid = w_tid;
  assign wdec_o.commit = w_commit;
  assign wdec_o.park = w_park;
  assign wdec_o.exc = w_exc || irq_kill || park_entry;
  assign wdec_o.is_wait = w_commit && w_q.is_wait;
  assign wdec_o.cause = park_entry ? park_cause :
                        w_q.fault || irq_take ? w_q.cause : CauseDataErr;
  assign wdec_o.pc = w_q.pc;

  // interrupt entry micro-op
  // The entry takes effect when the micro-op reaches W, after every older
  // packet of the thread. The younger packets and fetch are kept only when
  // the handler's first packet was already issued from the vector buffer for
  // the vector that is current now. Otherwise they are removed and fetch is
  // sent to the vector, or back to the next packet when IE was cleared.
  thread_vec_t fast_q;
  thread_vec_t fast_d;
  logic [MaxThreads-1:0][31:0] fast_pc_q;
  logic [MaxThreads-1:0][31:0] fast_pc_d;

  assign w_irq = pipe_i[StW].valid && !w_q.doomed && w_q.irq;
  assign irq_take = w_irq && status_q[w_tid][0];
  assign irq_keep = irq_take && fast_q[w_tid] && fast_pc_q[w_tid] == {evb_q[w_tid][31:7], VecIrq};
  assign irq_kill = w_irq && !irq_keep;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      fast_d[t] = fast_q[t];
      fast_pc_d[t] = fast_pc_q[t];
      if (vec_issue_i.valid && vec_issue_i.tid == tid_t'(t)) begin
        fast_d[t] = 1'b1;
        fast_pc_d[t] = vec_issue_i.pc;
      end
      // a doomed micro-op ends the claim as well
      if (((pipe_i[StW].valid && w_q.irq) || w_kill) && w_tid == tid_t'(t)) begin
        fast_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_q <= '0;
      fast_pc_q <= '0;
    end else begin
      fast_q <= fast_d;
      fast_pc_q <= fast_pc_d;
    end
  end

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      irq_ie_o[t] = status_q[t][0];
    end
  end

  assign evb_o = evb_q;
  assign run_o = run_q;

  // exception entry
  logic        entry;
  logic [15:0] entry_cause;
  logic [6:0]  entry_vector;
  logic [31:0] entry_elr;
  logic [31:0] entry_pc;
  logic        arch_commit;

  assign entry = w_exc || irq_take || park_entry;
  assign entry_cause = irq_take ? w_q.cause : wdec_o.cause;
  assign entry_vector = irq_take || park_entry ? VecIrq : w_q.fault ? w_q.vector : VecDataErr;
  assign entry_elr = irq_take ? pc_q[w_tid] : w_q.fault && w_q.trap ? w_q.next_pc : w_q.pc;
  assign entry_pc = {evb_q[w_tid][31:7], entry_vector};
  assign arch_commit = w_commit && !w_q.mwr;

  // redirects

  logic        w_redirect;
  redirect_t   redirect_d;
  redirect_t   redirect_q;
  thread_vec_t start_req;
  thread_vec_t owed_pick;
  logic        owed_any;
  tid_t        owed_tid;

  assign w_redirect = w_kill || irq_kill;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      start_req[t] = (run_ctl_i.start[t] || run_ctl_i.step[t]) && t < NUM_THREADS;
    end
  end

  always_comb begin
    owed_any = 1'b0;
    owed_tid = '0;
    for (int t = MaxThreads - 1; t >= 0; t--) begin
      if (owed_q[t] || start_req[t]) begin
        owed_any = 1'b1;
        owed_tid = tid_t'(t);
      end
    end
  end

  always_comb begin
    redirect_d = '0;
    owed_pick = '0;
    if (w_redirect) begin
      redirect_d.valid = 1'b1;
      redirect_d.tid = w_tid;
      redirect_d.pc = w_park ? w_q.pc : (w_irq && !irq_take) ? pc_q[w_tid] : entry_pc;
      {redirect_d.lc1, redirect_d.sa1, redirect_d.lc0, redirect_d.sa0} = loop_q[w_tid];
    end else if (e1_redirect) begin
      redirect_d.valid = 1'b1;
      redirect_d.tid = e1_tid;
      redirect_d.pc = e1_next;
      {redirect_d.lc1, redirect_d.sa1, redirect_d.lc0, redirect_d.sa0} = loop_after;
    end else if (owed_any) begin
      owed_pick[owed_tid] = 1'b1;
      redirect_d.valid = 1'b1;
      redirect_d.tid = owed_tid;
      if (start_req[owed_tid]) begin
        redirect_d.pc = pc_q[owed_tid];
        {redirect_d.lc1, redirect_d.sa1, redirect_d.lc0, redirect_d.sa0} = loop_q[owed_tid];
      end else begin
        redirect_d.pc = owed_pc_q[owed_tid];
        {redirect_d.lc1, redirect_d.sa1, redirect_d.lc0, redirect_d.sa0} = run_q[owed_tid];
      end
    end
  end

  // A redirect that loses the port stays owed. Packets of its thread that reach
  // E1 meanwhile are on a wrong path: they send no request and leave W with no
  // decision.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      owed_d[t] = owed_q[t];
      owed_pc_d[t] = owed_pc_q[t];
      if (start_req[t]) begin
        owed_d[t] = 1'b1;
        owed_pc_d[t] = pc_q[t];
      end
      if (e1_redirect && e1_tid == tid_t'(t) && w_redirect) begin
        owed_d[t] = 1'b1;
        owed_pc_d[t] = e1_next;
      end
      if (owed_pick[t]) begin
        owed_d[t] = 1'b0;
      end
      if (w_redirect && w_tid == tid_t'(t)) begin
        owed_d[t] = 1'b0;
      end
    end
  end

  assign redirect_o = redirect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q <= '0;
      owed_q <= '0;
      owed_pc_q <= '0;
    end else begin
      redirect_q <= redirect_d;
      owed_q <= owed_d;
      owed_pc_q <= owed_pc_d;
    end
  end

  // architectural and running state

  logic [MaxThreads-1:0][31:0] pc_d;
  loop_regs_t [MaxThreads-1:0] loop_d;
  loop_regs_t [MaxThreads-1:0] run_d;
  logic [MaxThreads-1:0][31:0] elr_d;
  logic [MaxThreads-1:0][31:0] ssr_d;
  logic [MaxThreads-1:0][31:0] cause_d;
  logic [MaxThreads-1:0][31:0] evb_d;
  logic [MaxThreads-1:0][31:0] status_d;

  always_comb begin
    pc_d = pc_q;
    loop_d = loop_q;
    run_d = run_q;
    elr_d = elr_q;
    ssr_d = ssr_q;
    cause_d = cause_q;
    evb_d = evb_q;
    status_d = status_q;

    for (int t = 0; t < MaxThreads; t++) begin
      logic here;

      here = w_tid == tid_t'(t);

      // running loop state in program order
      if (e1_act && e1_tid == tid_t'(t)) begin
        run_d[t] = loop_after;
      end

      // commit
      if (arch_commit && here) begin
        // a debug access of a halted thread leaves its PC alone
        if (!w_q.dbg) begin
          pc_d[t] = w_q.next_pc;
        end
        for (int l = 0; l < NumLoopRegs; l++) begin
          if (w_q.loop_wr[l]) begin
            loop_d[t][l] = w_q.loop_val[l];
          end
        end
        if (w_q.rte) begin
          status_d[t] = ssr_q[t];
        end
        if (w_q.cr_en) begin
          unique case (w_q.cr_num)
            CR_ELR:    elr_d[t] = w_cr_val;
            CR_SSR:    ssr_d[t] = w_cr_val;
            CR_CAUSE:  cause_d[t] = w_cr_val;
            CR_EVB:    evb_d[t] = w_cr_val;
            CR_STATUS: status_d[t] = w_cr_val;
            default:   ;
          endcase
        end
      end

      // exception entry
      if (entry && here) begin
        pc_d[t] = entry_pc;
        elr_d[t] = entry_elr;
        ssr_d[t] = status_q[t];
        status_d[t] = status_q[t] & ~32'd1;
        cause_d[t] = {16'd0, entry_cause};
      end

      // control port
      if (pc_wr_valid_i && pc_wr_tid_i == tid_t'(t) && !(w_valid && here)) begin
        pc_d[t] = pc_wr_data_i;
      end

      // back to the committed loop state
      if (start_req[t]) begin
        run_d[t] = loop_q[t];
      end
      if (w_redirect && here) begin
        run_d[t] = loop_q[t];
      end

      if (t >= NUM_THREADS) begin
        pc_d[t] = '0;
        loop_d[t] = '0;
        run_d[t] = '0;
        elr_d[t] = '0;
        ssr_d[t] = '0;
        cause_d[t] = '0;
        evb_d[t] = '0;
        status_d[t] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
      loop_q <= '0;
      run_q <= '0;
      elr_q <= '0;
      ssr_q <= '0;
      cause_q <= '0;
      evb_q <= '0;
      status_q <= '0;
    end else begin
      pc_q <= pc_d;
      loop_q <= loop_d;
      run_q <= run_d;
      elr_q <= elr_d;
      ssr_q <= ssr_d;
      cause_q <= cause_d;
      evb_q <= evb_d;
      status_q <= status_d;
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

  assign dbg_rsp_o.valid = w_commit && w_q.dbg;
  assign dbg_rsp_o.data = dbg_data_q;

  // SCHED write
  logic        sched_wr_valid_q;
  logic [31:0] sched_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_wr_valid_q <= 1'b0;
      sched_wr_data_q <= '0;
    end else begin
      sched_wr_valid_q <= arch_commit && w_q.cr_en && w_q.cr_num == CR_SCHED;
      sched_wr_data_q <= w_cr_val;
    end
  end

  assign sched_wr_valid_o = sched_wr_valid_q;
  assign sched_wr_data_o = sched_wr_data_q;

  // commit trace

  logic        trace_cr_en;
  cr_num_e     trace_cr_num;
  logic [31:0] trace_cr_val;

  always_comb begin
    trace_cr_en = w_q.cr_en || w_q.rte;
    trace_cr_num = w_q.rte ? CR_STATUS : w_q.cr_num;
    trace_cr_val = w_q.rte ? ssr_q[w_tid] : w_cr_val;
  end

  eel_flow_trace #(
    .NUM_THREADS(NUM_THREADS)
  ) u_trace (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .commit_i(arch_commit && !w_q.dbg),
    .hold_i(w_q.memop),
    .release_i(w_commit && w_q.mwr),
    .exc_i(entry),
    .tid_i(w_tid),
    .pc_i(irq_take ? pc_q[w_tid] : w_q.pc),
    .next_pc_i(w_q.next_pc),
    .vector_pc_i(entry_pc),
    .cause_i(entry_cause),
    .loop_wr_i(w_q.loop_wr),
    .loop_val_i(w_q.loop_val),
    .cr_en_i(trace_cr_en),
    .cr_num_i(trace_cr_num),
    .cr_val_i(trace_cr_val),
    .rf_trace_i(rf_trace_i),
    .st_i(st_w_i),
    .trace_o(trace_o)
  );

  // assertions

  `EEL_ASSERT(WdecOneOutcome, !wdec_o.valid || $onehot({wdec_o.commit, wdec_o.park, wdec_o.exc}))
  `EEL_ASSERT(WdecOnlyInW, !wdec_o.valid || pipe_i[StW].valid)
  `EEL_ASSERT(RedirectAligned, !redirect_o.valid || redirect_o.pc[1:0] == 2'b00)
  `EEL_ASSERT(RedirectThread, !redirect_o.valid || int'(redirect_o.tid) < NUM_THREADS)
  `EEL_ASSERT(OwedThread, (owed_q & ~ThreadMask) == '0)
  `EEL_ASSERT(LoopUpdFlow, !loop_upd_o.valid || pipe_i[StE2].valid)
  `EEL_ASSERT(FlowResSlot, !flow_res_o.valid || flow_res_o.slot == flow_res_q.slot)
  `EEL_ASSERT(WKillEndsOwed, !(w_kill && owed_d[w_tid]))
  `EEL_ASSERT(IrqNotDebug, !(w_irq && w_q.dbg))
  `EEL_ASSERT(IrqNoPacketOutcome, !(w_irq && w_valid))
  `EEL_ASSERT(IrqKeepFast, irq_keep |-> fast_q[w_tid])
  `EEL_COVER(IrqKeep, irq_keep)
  `EEL_COVER(IrqCancel, w_irq && !irq_take)
  `EEL_ASSERT(ParkEntryIe, park_entry |-> status_q[w_tid][0])
  `EEL_COVER(ParkEntry, park_entry)
  `EEL_ASSERT(SchedWriteOnCommit, !sched_wr_valid_o || $past(arch_commit))
  logic trace_writes;

  always_comb begin
    trace_writes = |trace_o.pred_en;
    for (int i = 0; i < TraceGprs; i++) trace_writes |= trace_o.gpr[i].en;
    for (int i = 0; i < TraceCrs; i++) trace_writes |= trace_o.cr[i].en;
    for (int p = 0; p < NumPorts; p++) trace_writes |= trace_o.st[p].en;
  end

  `EEL_ASSERT(ExcNoWrites, !(trace_o.valid && trace_o.exc && trace_writes))
  `EEL_ASSERT_KNOWN(WdecKnown, wdec_o.valid)
  `EEL_ASSERT_KNOWN(RedirectKnown, redirect_o.valid)

  `EEL_COVER(NextPcMismatch, e1_act && !next_match && !taken)
  `EEL_COVER(BranchRedirect, e1_act && taken && !next_match)
  `EEL_COVER(RedirectOwed, |owed_q)
  `EEL_COVER(DoomedPacket, w_q.doomed && pipe_i[StW].valid)
  `EEL_COVER(LoopBothEnds, e1_act && e1_pkt_q.loop_end == 2'b11)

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
      fault_r_q  <= r_pkt_i.fetch_err || r_pkt_i.illegal || r_pkt_i.is_trap;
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

  // control registers of a thread change only with its W decision, its
  // interrupt entry or, for PC, a control port write
  logic [NUM_THREADS-1:0] ctrl_event;
  logic [NUM_THREADS-1:0] pc_written;
  logic [NUM_THREADS-1:0] parked;
  logic [NUM_THREADS-1:0] excepted;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ctrl_event[t] = (wdec_o.valid && wdec_o.tid == tid_t'(t)) || (w_irq && w_tid == tid_t'(t));
      pc_written[t] = pc_wr_valid_i && pc_wr_tid_i == tid_t'(t);
      parked[t]     = wdec_o.valid && wdec_o.park && wdec_o.tid == tid_t'(t);
      excepted[t]   = wdec_o.valid && wdec_o.exc && wdec_o.tid == tid_t'(t);
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_ctrl_checks
    `EEL_ASSERT(CtrlOnEvent, !ctrl_event[t] |=> $stable({loop_q[t], elr_q[t], ssr_q[t], cause_q[t],
                                                        evb_q[t], status_q[t]}))
    `EEL_ASSERT(PcOnEvent, !(ctrl_event[t] || pc_written[t]) |=> $stable(pc_q[t]))
    `EEL_ASSERT(ParkKeepsCtrl, parked[t] |=> $stable({pc_q[t], loop_q[t], elr_q[t], ssr_q[t],
                                                      cause_q[t], evb_q[t], status_q[t]}))
    `EEL_ASSERT(ExcKeepsLoop, excepted[t] |=> $stable({loop_q[t], evb_q[t]}))
  end
`endif

endmodule
