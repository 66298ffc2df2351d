module eel_core
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4,
  parameter int unsigned NUM_GPRS = 32,
  parameter bit          TRACE = 1'b0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  output imem_req_t                     imem_req_o,
  input  imem_rsp_t                     imem_rsp_i,

  output dmem_req_t [NumPorts-1:0]      dmem_req_o,
  input  dmem_rsp_t [NumPorts-1:0]      dmem_rsp_i,
  input  logic [MaxThreads-1:0]         dmem_wake_i,

  input  logic [NumIrq-1:0]             irq_i,

  input  logic                          s_axi_awvalid_i,
  output logic                          s_axi_awready_o,
  input  logic [AxiAddrW-1:0]           s_axi_awaddr_i,
  input  logic                          s_axi_wvalid_i,
  output logic                          s_axi_wready_o,
  input  logic [31:0]                   s_axi_wdata_i,
  input  logic [3:0]                    s_axi_wstrb_i,
  output logic                          s_axi_bvalid_o,
  input  logic                          s_axi_bready_i,
  output logic [1:0]                    s_axi_bresp_o,
  input  logic                          s_axi_arvalid_i,
  output logic                          s_axi_arready_o,
  input  logic [AxiAddrW-1:0]           s_axi_araddr_i,
  output logic                          s_axi_rvalid_o,
  input  logic                          s_axi_rready_i,
  output logic [31:0]                   s_axi_rdata_o,
  output logic [1:0]                    s_axi_rresp_o,

  output trace_t                        trace_o
);

  // front end
  logic [MaxThreads-1:0]                head_valid;
  pkt_summary_t [MaxThreads-1:0]        head_sum;
  grant_t                               grant;
  logic [MaxThreads-1:0]                fetch_en;

  // pipeline
  pkt_t                                 r_pkt;
  pipe_t                                pipe;
  redirect_t                            redirect;
  loop_upd_t                            loop_upd;
  wdec_t                                wdec;
  wdec_t                                wdec_q;
  kill_t                                abandon;

  // thread control
  run_ctl_t                             run_ctl;
  sched_cfg_t                           sched_cfg;
  thread_state_e [MaxThreads-1:0]       thread_state;
  logic                                 sched_wr_valid;
  logic [31:0]                          sched_wr_data;
  logic                                 pc_wr_valid;
  tid_t                                 pc_wr_tid;
  logic [31:0]                          pc_wr_data;
  logic [MaxThreads-1:0][31:0]          arch_pc;

  // operands in E1
  opnd_t [NumSlots-1:0]                 opnd;
  logic [NumPorts-1:0][31:0]            cs_val;
  logic [NumPreds-1:0][7:0]             preds;
  logic [31:0]                          usr_val;
  logic [31:0]                          hist_val;
  logic [NumSlots-1:0]                  slot_en;
  logic                                 req_ok;
  pres_t [NumSlots-1:0]                 cmp_e1;
  logic [NumPorts-1:0]                  misalign;
  bank_mask_t                           closed_banks;

  // results
  lane_t [NumSlots-1:0]                 lane_e2;
  lane_t [NumPorts-1:0]                 base_e2;
  logic [NumPorts-1:0]                  lock_closed;
  pres_t [NumSlots-1:0]                 pred_e2;
  flow_res_t                            flow_res;
  xu_w_t [1:0]                          xu_w;
  lane_t [NumPorts-1:0]                 ld_w;
  dstat_t [NumPorts-1:0]                dstat_w;
  trace_st_t [NumPorts-1:0]             st_w;
  rf_trace_t                            rf_trace;

  // interrupts and debug
  irq_req_t [MaxThreads-1:0]            irq_req;
  irq_req_t [MaxThreads-1:0]            irq_entry_req;
  logic [MaxThreads-1:0]                irq_next;
  logic [MaxThreads-1:0]                irq_ie;
  logic [MaxThreads-1:0][31:0]          evb;
  logic [MaxThreads-1:0][3:0][31:0]     run_loop;
  logic                                 vec_ready;
  pkt_summary_t                         vec_sum;
  logic [31:0]                          vec_pc;
  vec_issue_t                           vec_issue;
  irq_req_t [MaxThreads-1:0]            irq_park;
  dbg_req_t                             dbg_req;
  dbg_rsp_t                             dbg_rsp;

  // performance events
  logic                                 perf_issue;
  tid_t                                 perf_issue_tid;
  logic                                 perf_empty;
  logic [1:0][3:0]                      perf_macs;

  eel_fetch #(
    .NUM_THREADS(NUM_THREADS)
  ) u_fetch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .imem_req_o(imem_req_o),
    .imem_rsp_i(imem_rsp_i),
    .redirect_i(redirect),
    .loop_upd_i(loop_upd),
    .fetch_en_i(fetch_en),
    .sched_cfg_i(sched_cfg),
    .head_valid_o(head_valid),
    .head_sum_o(head_sum),
    .vec_ready_o(vec_ready),
    .vec_sum_o(vec_sum),
    .vec_pc_o(vec_pc),
    .grant_i(grant),
    .dbg_i(dbg_req),
    .irq_req_i(irq_entry_req),
    .evb_i(evb),
    .run_i(run_loop),
    .r_pkt_o(r_pkt)
  );

  eel_sched #(
    .NUM_THREADS(NUM_THREADS)
  ) u_sched (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .head_valid_i(head_valid),
    .head_sum_i(head_sum),
    .vec_ready_i(vec_ready),
    .vec_sum_i(vec_sum),
    .grant_o(grant),
    .pipe_o(pipe),
    .redirect_i(redirect),
    .wdec_i(wdec_q),
    .wake_i(dmem_wake_i),
    .dmem_req_i(dmem_req_o),
    .closed_banks_o(closed_banks),
    .lock_closed_i(lock_closed),
    .run_ctl_i(run_ctl),
    .sched_cfg_i(sched_cfg),
    .state_o(thread_state),
    .fetch_en_o(fetch_en),
    .abandon_o(abandon),
    .perf_issue_o(perf_issue),
    .perf_issue_tid_o(perf_issue_tid),
    .perf_empty_o(perf_empty),
    .irq_req_i(irq_req),
    .irq_next_i(irq_next),
    .irq_ie_i(irq_ie),
    .vec_issue_o(vec_issue),
    .irq_req_o(irq_entry_req),
    .irq_park_o(irq_park),
    .dbg_i(dbg_req)
  );

  eel_regfile #(
    .NUM_THREADS(NUM_THREADS),
    .NUM_GPRS(NUM_GPRS),
    .TRACE(TRACE)
  ) u_regfile (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .r_pkt_i(r_pkt),
    .pipe_i(pipe),
    .opnd_o(opnd),
    .cs_o(cs_val),
    .preds_o(preds),
    .usr_o(usr_val),
    .hist_o(hist_val),
    .lane_e2_i(lane_e2),
    .base_e2_i(base_e2),
    .pred_e2_i(pred_e2),
    .flow_res_i(flow_res),
    .xu_w_i(xu_w),
    .ld_w_i(ld_w),
    .wdec_i(wdec),
    .rf_trace_o(rf_trace)
  );

  for (genvar x = 0; x < 2; x++) begin : g_xu
    eel_xu #(
      .SLOT(x)
    ) u_xu (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .r_uop_i(r_pkt.uop[x]),
      .pipe_i(pipe),
      .opnd_i(opnd[x]),
      .preds_i(preds),
      .hist_i(hist_val),
      .en_e1_i(slot_en[x]),
      .cmp_e1_o(cmp_e1[x]),
      .lane_e2_o(lane_e2[x]),
      .pred_e2_o(pred_e2[x]),
      .w_o(xu_w[x]),
      .macs_o(perf_macs[x])
    );
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_du
    eel_du #(
      .PORT(p),
      .TRACE(TRACE)
    ) u_du (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .r_uop_i(r_pkt.uop[SlotD0+p]),
      .r_mwr_i(r_pkt.header.mwr),
      .pipe_i(pipe),
      .opnd_i(opnd[SlotD0+p]),
      .preds_i(preds),
      .cs_i(cs_val[p]),
      .en_e1_i(slot_en[SlotD0+p]),
      .req_ok_e1_i(req_ok),
      .closed_banks_e1_i(closed_banks),
      .misalign_e1_o(misalign[p]),
      .cmp_e1_o(cmp_e1[SlotD0+p]),
      .lane_e2_o(lane_e2[SlotD0+p]),
      .base_e2_o(base_e2[p]),
      .pred_e2_o(pred_e2[SlotD0+p]),
      .dmem_req_o(dmem_req_o[p]),
      .dmem_rsp_i(dmem_rsp_i[p]),
      .lock_closed_e2_o(lock_closed[p]),
      .ld_w_o(ld_w[p]),
      .stat_w_o(dstat_w[p]),
      .st_w_o(st_w[p]),
      .wdec_i(wdec),
      .abandon_i(abandon)
    );
  end

  eel_flow #(
    .NUM_THREADS(NUM_THREADS),
    .TRACE(TRACE)
  ) u_flow (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .r_pkt_i(r_pkt),
    .pipe_i(pipe),
    .preds_i(preds),
    .usr_i(usr_val),
    .hist_i(hist_val),
    .opnd_i(opnd),
    .cmp_e1_i(cmp_e1),
    .misalign_e1_i(misalign),
    .en_e1_o(slot_en),
    .req_ok_e1_o(req_ok),
    .flow_res_o(flow_res),
    .redirect_o(redirect),
    .loop_upd_o(loop_upd),
    .dstat_w_i(dstat_w),
    .wdec_o(wdec),
    .wdec_q_o(wdec_q),
    .run_ctl_i(run_ctl),
    .pc_wr_valid_i(pc_wr_valid),
    .pc_wr_tid_i(pc_wr_tid),
    .pc_wr_data_i(pc_wr_data),
    .pc_o(arch_pc),
    .sched_cfg_i(sched_cfg),
    .sched_wr_valid_o(sched_wr_valid),
    .sched_wr_data_o(sched_wr_data),
    .rf_trace_i(rf_trace),
    .st_w_i(st_w),
    .trace_o(trace_o),
    .vec_issue_i(vec_issue),
    .vec_pc_i(vec_pc),
    .irq_park_i(irq_park),
    .irq_ie_o(irq_ie),
    .evb_o(evb),
    .run_o(run_loop),
    .dbg_rsp_o(dbg_rsp)
  );

  eel_ctl #(
    .NUM_THREADS(NUM_THREADS),
    .NUM_GPRS(NUM_GPRS)
  ) u_ctl (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .s_axi_awready_o(s_axi_awready_o),
    .s_axi_awaddr_i(s_axi_awaddr_i),
    .s_axi_wvalid_i(s_axi_wvalid_i),
    .s_axi_wready_o(s_axi_wready_o),
    .s_axi_wdata_i(s_axi_wdata_i),
    .s_axi_wstrb_i(s_axi_wstrb_i),
    .s_axi_bvalid_o(s_axi_bvalid_o),
    .s_axi_bready_i(s_axi_bready_i),
    .s_axi_bresp_o(s_axi_bresp_o),
    .s_axi_arvalid_i(s_axi_arvalid_i),
    .s_axi_arready_o(s_axi_arready_o),
    .s_axi_araddr_i(s_axi_araddr_i),
    .s_axi_rvalid_o(s_axi_rvalid_o),
    .s_axi_rready_i(s_axi_rready_i),
    .s_axi_rdata_o(s_axi_rdata_o),
    .s_axi_rresp_o(s_axi_rresp_o),
    .irq_i(irq_i),
    .irq_req_o(irq_req),
    .irq_next_o(irq_next),
    .dbg_req_o(dbg_req),
    .dbg_rsp_i(dbg_rsp),
    .run_ctl_o(run_ctl),
    .sched_cfg_o(sched_cfg),
    .sched_wr_valid_i(sched_wr_valid),
    .sched_wr_data_i(sched_wr_data),
    .state_i(thread_state),
    .pc_wr_valid_o(pc_wr_valid),
    .pc_wr_tid_o(pc_wr_tid),
    .pc_wr_data_o(pc_wr_data),
    .pc_i(arch_pc),
    .perf_issue_i(perf_issue),
    .perf_issue_tid_i(perf_issue_tid),
    .perf_empty_i(perf_empty),
    .perf_park_i(wdec_q.valid & wdec_q.park),
    .perf_macs_i(perf_macs),
    .perf_macs_commit_i(wdec_q.valid & wdec_q.commit)
  );

  // port rules
  `include "eel_assert.svh"

`ifndef SYNTHESIS
  /* verilator coverage_off */
  localparam logic [1:0] AxiOkay = 2'd0;
  localparam logic [1:0] AxiExOkay = 2'd1;

  // reset
  logic [NumPorts-1:0] data_valid;
  logic                ports_quiet;

  for (genvar p = 0; p < NumPorts; p++) begin : g_data_valid
    assign data_valid[p] = dmem_req_o[p].valid;
  end

  assign ports_quiet = !imem_req_o.valid && data_valid == '0 && !s_axi_awready_o &&
      !s_axi_wready_o && !s_axi_arready_o;

  `EEL_ASSERT(CoreQuietInReset, !rst_ni |-> ports_quiet, clk_i, 1'b1)

  // fetch
  logic [1:0] fetch_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_sent_q <= '0;
    end else begin
      fetch_sent_q <= {fetch_sent_q[0], imem_req_o.valid};
    end
  end

  `EEL_ASSERT(CoreFetchRspTiming, imem_rsp_i.valid == fetch_sent_q[1])
  `EEL_ASSERT(CoreFetchRspCode,
              imem_rsp_i.valid |-> imem_rsp_i.code inside {RSP_OK, RSP_RETRY, RSP_ERROR})

  // data ports
  dmem_req_t [         3:0][NumPorts-1:0] data_sent_q;
  logic      [         1:0][NumPorts-1:0] lock_granted_q;
  logic      [NumPorts-1:0]               lock_granted;
  logic      [NumPorts-1:0]               unlock_sent;
  logic      [NumPorts-1:0]               grant_released;
  logic      [NumPorts-1:0]               unlock_matched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_sent_q    <= '0;
      lock_granted_q <= '0;
    end else begin
      data_sent_q    <= {data_sent_q[2:0], dmem_req_o};
      lock_granted_q <= {lock_granted_q[0], lock_granted};
    end
  end

  function automatic logic [63:0] size_mask(mem_size_e size);
    return ~({64{1'b1}} << (7'd8 << size));
  endfunction

  always_comb begin
    grant_released = '0;
    unlock_matched = '0;
    for (int p = 0; p < NumPorts; p++) begin
      lock_granted[p] = data_sent_q[1][p].valid && data_sent_q[1][p].lock &&
          dmem_rsp_i[p].valid && dmem_rsp_i[p].code == RSP_OK;
      unlock_sent[p] = dmem_req_o[p].valid && dmem_req_o[p].unlock;
      for (int q = 0; q < NumPorts; q++) begin
        if (lock_granted_q[1][p] && unlock_sent[q] && data_sent_q[3][p].tid == dmem_req_o[q].tid &&
            data_sent_q[3][p].addr == dmem_req_o[q].addr) begin
          grant_released[p] = 1'b1;
          unlock_matched[q] = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_data
    `EEL_ASSERT(CoreDataRspTiming, dmem_rsp_i[p].valid == data_sent_q[1][p].valid)
    `EEL_ASSERT(CoreDataRspCode,
                dmem_rsp_i[p].valid |-> dmem_rsp_i[p].code inside {RSP_OK, RSP_RETRY, RSP_ERROR})
    `EEL_ASSERT(CoreDataThread, dmem_req_o[p].valid |-> 32'(dmem_req_o[p].tid) < NUM_THREADS)
    `EEL_ASSERT(CoreReadDataSized,
                dmem_rsp_i[p].valid && dmem_rsp_i[p].code == RSP_OK && !data_sent_q[1][p].we |->
                (dmem_rsp_i[p].rdata & ~size_mask(data_sent_q[1][p].size)) == '0)
    `EEL_ASSERT(CoreLockReleased, lock_granted_q[1][p] |-> grant_released[p])
    `EEL_ASSERT(CoreUnlockOwed, unlock_sent[p] |-> unlock_matched[p])
  end

  `EEL_ASSERT(CoreDataOneThread, &data_valid |-> dmem_req_o[0].tid == dmem_req_o[1].tid)

  // axi4-lite
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic write_addr_q;
  logic write_data_q;
  logic strobe_partial_q;
  logic read_open_q;
  logic odd_cycle_q;

  assign aw_take = s_axi_awvalid_i && s_axi_awready_o;
  assign w_take  = s_axi_wvalid_i && s_axi_wready_o;
  assign b_take  = s_axi_bvalid_o && s_axi_bready_i;
  assign ar_take = s_axi_arvalid_i && s_axi_arready_o;
  assign r_take  = s_axi_rvalid_o && s_axi_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q     <= 1'b0;
      write_data_q     <= 1'b0;
      strobe_partial_q <= 1'b0;
      read_open_q      <= 1'b0;
      odd_cycle_q      <= 1'b0;
    end else begin
      write_addr_q <= aw_take || (write_addr_q && !b_take);
      write_data_q <= w_take || (write_data_q && !b_take);
      if (w_take) strobe_partial_q <= s_axi_wstrb_i != 4'hF;
      read_open_q <= ar_take || (read_open_q && !r_take);
      odd_cycle_q <= !odd_cycle_q;
    end
  end

  `EEL_ASSERT(CoreAxiAwHeld,
              s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(s_axi_awaddr_i))
  `EEL_ASSERT(CoreAxiWHeld,
              s_axi_wvalid_i && !s_axi_wready_o |=>
              s_axi_wvalid_i && $stable(s_axi_wdata_i) && $stable(s_axi_wstrb_i))
  `EEL_ASSERT(CoreAxiArHeld,
              s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable(s_axi_araddr_i))
  `EEL_ASSERT(CoreAxiBHeld,
              s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(s_axi_bresp_o))
  `EEL_ASSERT(CoreAxiRHeld,
              s_axi_rvalid_o && !s_axi_rready_i |=>
              s_axi_rvalid_o && $stable(s_axi_rresp_o) && $stable(s_axi_rdata_o))
  `EEL_ASSERT(CoreAxiBAfterWrite, s_axi_bvalid_o |-> write_addr_q && write_data_q)
  `EEL_ASSERT(CoreAxiRAfterRead, s_axi_rvalid_o |-> read_open_q)
  `EEL_ASSERT(CoreAxiOneWrite,
              (!aw_take || !write_addr_q || b_take) && (!w_take || !write_data_q || b_take))
  `EEL_ASSERT(CoreAxiOneRead, !ar_take || !read_open_q || r_take)
  `EEL_ASSERT(CoreAxiReadPhase, s_axi_arready_o |-> odd_cycle_q)
  `EEL_ASSERT(CoreAxiWritePhase, s_axi_awready_o || s_axi_wready_o |-> !odd_cycle_q)
  `EEL_ASSERT(CoreAxiRespCode,
              !(s_axi_bvalid_o && s_axi_bresp_o == AxiExOkay) &&
              !(s_axi_rvalid_o && s_axi_rresp_o == AxiExOkay))
  `EEL_ASSERT(CoreAxiStrobeError, s_axi_bvalid_o && strobe_partial_q |-> s_axi_bresp_o != AxiOkay)

  // trace
  if (!TRACE) begin : g_trace_off
    `EEL_ASSERT(CoreTraceOff, trace_o == '0)
  end
  /* verilator coverage_on */
`endif

endmodule
