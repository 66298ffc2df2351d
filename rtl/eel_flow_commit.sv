module eel_flow_commit
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4,
  parameter bit          TRACE = 1'b0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  pipe_t                         pipe_i,
  // the memop mark is read only by the trace
  /* verilator lint_off UNUSEDSIGNAL */
  input  flow_stage_t                   w_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  dstat_t [NumPorts-1:0]         dstat_w_i,
  output wdec_t                         wdec_o,
  output wdec_t                         wdec_q_o,

  output logic                          redirect_o,
  output logic [31:0]                   redirect_pc_o,

  input  logic                          pc_wr_valid_i,
  input  tid_t                          pc_wr_tid_i,
  input  logic [31:0]                   pc_wr_data_i,

  output logic [MaxThreads-1:0][31:0]   pc_o,
  output loop_regs_t [MaxThreads-1:0]   loop_o,
  output logic [MaxThreads-1:0][31:0]   elr_o,
  output logic [MaxThreads-1:0][31:0]   ssr_o,
  output logic [MaxThreads-1:0][31:0]   cause_o,
  output logic [MaxThreads-1:0][31:0]   evb_o,
  output logic [MaxThreads-1:0]         ie_o,

  output logic                          sched_wr_valid_o,
  output logic [31:0]                   sched_wr_data_o,
  output logic                          dbg_commit_o,

  input  vec_issue_t                    vec_issue_i,
  input  logic [31:0]                   vec_pc_i,
  input  irq_req_t [MaxThreads-1:0]     irq_park_i,

  // read only with TRACE set
  /* verilator lint_off UNUSEDSIGNAL */
  input  rf_trace_t                     rf_trace_i,
  input  trace_st_t [NumPorts-1:0]      st_w_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output trace_t                        trace_o
);

  `include "eel_assert.svh"

  typedef logic [MaxThreads-1:0] thread_vec_t;

  logic [MaxThreads-1:0][31:0]  pc_q;
  loop_regs_t [MaxThreads-1:0]  loop_q;
  logic [MaxThreads-1:0][31:0]  elr_q;
  logic [MaxThreads-1:0][31:0]  ssr_q;
  logic [MaxThreads-1:0][31:0]  cause_q;
  logic [MaxThreads-1:0][31:0]  evb_q;
  // STATUS holds only IE
  logic [MaxThreads-1:0]        ie_q;

  assign pc_o = pc_q;
  assign loop_o = loop_q;
  assign elr_o = elr_q;
  assign ssr_o = ssr_q;
  assign cause_o = cause_q;
  assign evb_o = evb_q;
  assign ie_o = ie_q;

  // outcome of the packet in W

  tid_t        w_tid;
  logic        w_valid;
  logic        data_err;
  logic        data_retry;
  logic        w_exc;
  logic        w_retry;
  logic        w_park;
  logic        w_commit;
  logic        w_kill;
  logic        arch_commit;
  logic [31:0] w_cr_val;
  logic        park_entry;
  logic [15:0] park_cause;
  logic        w_irq;
  logic        irq_take;
  logic        irq_keep;
  logic        irq_kill;

  // a write to ELR up to SCHED carries its value in place of SA0
  assign w_cr_val = w_i.loop_val[LoopSa0];
  assign w_tid = pipe_i[StW].tid;
  assign w_valid = pipe_i[StW].valid && !w_i.doomed && !w_i.irq;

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
  assign w_exc = w_valid && (w_i.fault || data_err);
  assign w_retry = w_valid && !w_i.fault && !data_err && data_retry;
  assign w_park = w_retry && !irq_park_i[w_tid].valid;
  assign park_entry = w_retry && irq_park_i[w_tid].valid;
  assign park_cause = CauseIrq | 16'(irq_park_i[w_tid].line);
  assign w_commit = w_valid && !w_i.fault && !data_err && !data_retry;
  assign w_kill = w_exc || w_retry;
  assign arch_commit = w_commit && !w_i.mwr;

  assign wdec_o.valid = w_valid || irq_kill;
  assign wdec_o.tid = w_tid;
  assign wdec_o.commit = w_commit;
  assign wdec_o.park = w_park;
  assign wdec_o.exc = w_exc || irq_kill || park_entry;
  assign wdec_o.is_wait = w_commit && w_i.is_wait;
  assign wdec_o.cause = park_entry ? park_cause :
                        w_i.fault || irq_take ? w_i.cause :
                        w_irq ? CauseIrqCancel : CauseDataErr;
  assign wdec_o.pc = w_i.pc;

  // registered decision for the consumers outside the commit
  wdec_t wdec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdec_q <= '0;
    end else begin
      wdec_q <= wdec_o;
    end
  end

  assign wdec_q_o = wdec_q;

  // interrupt entry micro-op
  // The entry takes effect when the micro-op reaches W, after every older
  // packet of the thread. The younger packets and fetch are kept only when
  // the handler's first packet was already issued from the vector buffer for
  // the vector that is current now. Otherwise they are removed and fetch is
  // sent to the vector, or back to the next packet when IE was cleared.
  thread_vec_t fast_q;
  thread_vec_t fast_d;
  logic        evb_write;

  assign w_irq = pipe_i[StW].valid && !w_i.doomed && w_i.irq;
  assign irq_take = w_irq && ie_q[w_tid];
  assign irq_keep = irq_take && fast_q[w_tid];
  assign irq_kill = w_irq && !irq_keep;
  assign evb_write = arch_commit && w_i.cr_en && w_i.cr_num == CR_EVB;

  // The issued handler packet counts only for the vector it was fetched from,
  // so an EVB write ends the claim. A handler packet issued in the cycle of a
  // park or fault is removed with the younger packets one cycle later, and
  // the micro-op ends the claim in its W.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      fast_d[t] = fast_q[t];
      if (vec_issue_i.valid && vec_issue_i.tid == tid_t'(t)) begin
        fast_d[t] = vec_pc_i == {evb_q[t][31:7], VecIrq};
      end
      if (((pipe_i[StW].valid && w_i.irq) || w_kill || evb_write) && w_tid == tid_t'(t)) begin
        fast_d[t] = 1'b0;
      end
      if (t >= NUM_THREADS) begin
        fast_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_q <= '0;
    end else begin
      fast_q <= fast_d;
    end
  end

  // exception entry
  logic        entry;
  logic [15:0] entry_cause;
  logic [6:0]  entry_vector;
  logic [31:0] entry_elr;
  logic [31:0] entry_pc;

  assign entry = w_exc || irq_take || park_entry;
  assign entry_cause = irq_take ? w_i.cause : wdec_o.cause;
  assign entry_vector = irq_take || park_entry ? VecIrq : w_i.fault ? w_i.vector : VecDataErr;
  assign entry_elr = irq_take ? pc_q[w_tid] : w_i.fault && w_i.trap ? w_i.next_pc : w_i.pc;
  assign entry_pc = {evb_q[w_tid][31:7], entry_vector};

  // redirect from W
  assign redirect_o = w_kill || irq_kill;
  assign redirect_pc_o = w_park ? w_i.pc : (w_irq && !irq_take) ? pc_q[w_tid] : entry_pc;

  // architectural state
  logic [MaxThreads-1:0][31:0] pc_d;
  loop_regs_t [MaxThreads-1:0] loop_d;
  logic [MaxThreads-1:0][31:0] elr_d;
  logic [MaxThreads-1:0][31:0] ssr_d;
  logic [MaxThreads-1:0][31:0] cause_d;
  logic [MaxThreads-1:0][31:0] evb_d;
  logic [MaxThreads-1:0]       ie_d;

  always_comb begin
    pc_d = pc_q;
    loop_d = loop_q;
    elr_d = elr_q;
    ssr_d = ssr_q;
    cause_d = cause_q;
    evb_d = evb_q;
    ie_d = ie_q;

    for (int t = 0; t < MaxThreads; t++) begin
      logic here;

      here = w_tid == tid_t'(t);

      // commit
      if (arch_commit && here) begin
        // a debug access of a halted thread leaves its PC alone
        if (!w_i.dbg) begin
          pc_d[t] = w_i.next_pc;
        end
        for (int l = 0; l < NumLoopRegs; l++) begin
          if (w_i.loop_wr[l]) begin
            loop_d[t][l] = w_i.loop_val[l];
          end
        end
        if (w_i.rte) begin
          ie_d[t] = ssr_q[t][0];
        end
        if (w_i.cr_en) begin
          unique case (w_i.cr_num)
            CR_ELR:    elr_d[t] = w_cr_val;
            CR_SSR:    ssr_d[t] = w_cr_val;
            CR_CAUSE:  cause_d[t] = w_cr_val;
            CR_EVB:    evb_d[t] = {w_cr_val[31:7], 7'd0};
            CR_STATUS: ie_d[t] = w_cr_val[0];
            default:   ;
          endcase
        end
      end

      // exception entry
      if (entry && here) begin
        pc_d[t] = entry_pc;
        elr_d[t] = entry_elr;
        ssr_d[t] = {31'd0, ie_q[t]};
        ie_d[t] = 1'b0;
        cause_d[t] = {16'd0, entry_cause};
      end

      // control port
      if (pc_wr_valid_i && pc_wr_tid_i == tid_t'(t) && !(w_valid && here)) begin
        pc_d[t] = pc_wr_data_i;
      end

      if (t >= NUM_THREADS) begin
        pc_d[t] = '0;
        loop_d[t] = '0;
        elr_d[t] = '0;
        ssr_d[t] = '0;
        cause_d[t] = '0;
        evb_d[t] = '0;
        ie_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
      loop_q <= '0;
      elr_q <= '0;
      ssr_q <= '0;
      cause_q <= '0;
      evb_q <= '0;
      ie_q <= '0;
    end else begin
      pc_q <= pc_d;
      loop_q <= loop_d;
      elr_q <= elr_d;
      ssr_q <= ssr_d;
      cause_q <= cause_d;
      evb_q <= evb_d;
      ie_q <= ie_d;
    end
  end

  // SCHED write
  logic        sched_wr_valid_q;
  logic [31:0] sched_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_wr_valid_q <= 1'b0;
      sched_wr_data_q <= '0;
    end else begin
      sched_wr_valid_q <= arch_commit && w_i.cr_en && w_i.cr_num == CR_SCHED;
      sched_wr_data_q <= w_cr_val;
    end
  end

  assign sched_wr_valid_o = sched_wr_valid_q;
  assign sched_wr_data_o = sched_wr_data_q;
  assign dbg_commit_o = w_commit && w_i.dbg;

  // commit trace
  if (TRACE) begin : g_trace
    logic        trace_cr_en;
    cr_num_e     trace_cr_num;
    logic [31:0] trace_cr_val;

    always_comb begin
      trace_cr_en = w_i.cr_en || w_i.rte;
      trace_cr_num = w_i.rte ? CR_STATUS : w_i.cr_num;
      trace_cr_val = w_i.rte ? {31'd0, ssr_q[w_tid][0]} : w_cr_val;
    end

    eel_flow_trace #(
      .NUM_THREADS(NUM_THREADS)
    ) u_trace (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .commit_i(arch_commit && !w_i.dbg),
      .hold_i(w_i.memop),
      .release_i(w_commit && w_i.mwr),
      .exc_i(entry),
      .tid_i(w_tid),
      .pc_i(irq_take ? pc_q[w_tid] : w_i.pc),
      .next_pc_i(w_i.next_pc),
      .vector_pc_i(entry_pc),
      .cause_i(entry_cause),
      .loop_wr_i(w_i.loop_wr),
      .loop_val_i(w_i.loop_val),
      .cr_en_i(trace_cr_en),
      .cr_num_i(trace_cr_num),
      .cr_val_i(trace_cr_val),
      .rf_trace_i(rf_trace_i),
      .st_i(st_w_i),
      .trace_o(trace_o)
    );

    logic trace_writes;

    always_comb begin
      trace_writes = |trace_o.pred_en;
      for (int i = 0; i < TraceGprs; i++) trace_writes |= trace_o.gpr[i].en;
      for (int i = 0; i < TraceCrs; i++) trace_writes |= trace_o.cr[i].en;
      for (int p = 0; p < NumPorts; p++) trace_writes |= trace_o.st[p].en;
    end

    `EEL_ASSERT(ExcNoWrites, !(trace_o.valid && trace_o.exc && trace_writes))
  end else begin : g_no_trace
    assign trace_o = '0;
  end

  // assertions

  `EEL_ASSERT(WdecOneOutcome, !wdec_o.valid || $onehot({wdec_o.commit, wdec_o.park, wdec_o.exc}))
  `EEL_ASSERT(WdecOnlyInW, !wdec_o.valid || pipe_i[StW].valid)
  `EEL_ASSERT(WdecRegistered, !$past(rst_ni) || wdec_q_o == $past(wdec_o))
  `EEL_ASSERT(IrqNotDebug, !(w_irq && w_i.dbg))
  `EEL_ASSERT(IrqNoPacketOutcome, !(w_irq && w_valid))
  `EEL_ASSERT(IrqKeepFast, irq_keep |-> fast_q[w_tid])
  // an entry micro-op that reaches W always takes, keeps or cancels the entry
  `EEL_ASSERT(EntryDecided, !(pipe_i[StW].valid && w_i.irq) || wdec_o.valid || irq_keep)
  `EEL_COVER(IrqKeep, irq_keep)
  `EEL_COVER(IrqCancel, w_irq && !irq_take)
  `EEL_ASSERT(CancelNotEntered, entry |-> entry_cause != CauseIrqCancel)
  `EEL_ASSERT(ParkEntryIe, park_entry |-> ie_q[w_tid])
  `EEL_COVER(ParkEntry, park_entry)
  `EEL_ASSERT(SchedWriteOnCommit, !sched_wr_valid_o || $past(arch_commit))
  `EEL_ASSERT_KNOWN(WdecKnown, wdec_o.valid)

  // A park or fault removes the thread's younger packets one cycle later, so
  // the thread has no packet in W in the cycle after its decision.
  `EEL_ASSERT(NoDecisionAfterKill, !(wdec_q_o.valid && (wdec_q_o.park || wdec_q_o.exc) &&
                                     wdec_o.valid && wdec_o.tid == wdec_q_o.tid))

`ifndef SYNTHESIS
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
                                                        evb_q[t], ie_q[t]}))
    `EEL_ASSERT(PcOnEvent, !(ctrl_event[t] || pc_written[t]) |=> $stable(pc_q[t]))
    `EEL_ASSERT(ParkKeepsCtrl, parked[t] |=> $stable({pc_q[t], loop_q[t], elr_q[t], ssr_q[t],
                                                      cause_q[t], evb_q[t], ie_q[t]}))
    `EEL_ASSERT(ExcKeepsLoop, excepted[t] |=> $stable({loop_q[t], evb_q[t]}))
  end
`endif

endmodule
