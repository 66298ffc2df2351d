module eel_flow_fv
  import eel_pkg::*;
(
  input logic                                clk_i,
  input pkt_t                                r_pkt_i,
  input pipe_t                               pipe_i,
  input logic      [NumPreds-1:0][7:0]       preds_i,
  input logic      [31:0]                    usr_i,
  input logic      [31:0]                    hist_i,
  input opnd_t     [NumSlots-1:0]            opnd_i,
  input pres_t     [NumSlots-1:0]            cmp_e1_i,
  input logic      [NumPorts-1:0]            misalign_e1_i,
  input dstat_t    [NumPorts-1:0]            dstat_w_i,
  input run_ctl_t                            run_ctl_i,
  input logic                                pc_wr_valid_i,
  input tid_t                                pc_wr_tid_i,
  input logic      [31:0]                    pc_wr_data_i,
  input sched_cfg_t                          sched_cfg_i,
  input rf_trace_t                           rf_trace_i,
  input trace_st_t [NumPorts-1:0]            st_w_i,
  input vec_issue_t                          vec_issue_i,
  input logic      [31:0]                    vec_pc_i,
  input irq_req_t  [MaxThreads-1:0]          irq_park_i
);

  localparam int unsigned NumThreads = 2;

  // faults of one packet known by the end of E1
  typedef struct packed {
    logic fetch_err;
    logic illegal;
    logic trap;
    logic misalign;
  } fault_t;

  // control registers of one thread
  typedef struct packed {
    logic [31:0]       pc;
    logic [3:0][31:0]  loop;
    logic [31:0]       elr;
    logic [31:0]       ssr;
    logic [31:0]       cause;
    logic [31:0]       evb;
    logic              ie;
  } ctrl_t;

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  logic      [NumSlots-1:0]         en_e1;
  logic                             req_ok_e1;
  flow_res_t                        flow_res;
  redirect_t                        redirect;
  loop_upd_t                        loop_upd;
  wdec_t                            wdec;
  wdec_t                            wdec_q;
  logic      [MaxThreads-1:0][31:0] pc;
  logic                             sched_wr_valid;
  logic      [31:0]                 sched_wr_data;
  trace_t                           trace;
  logic      [MaxThreads-1:0]       irq_ie;
  logic      [MaxThreads-1:0][31:0] evb;
  logic [MaxThreads-1:0][3:0][31:0] run;
  dbg_rsp_t                         dbg_rsp;

  eel_flow #(
    .NUM_THREADS(NumThreads)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .r_pkt_i         (r_pkt_i),
    .pipe_i          (pipe_i),
    .preds_i         (preds_i),
    .usr_i           (usr_i),
    .hist_i          (hist_i),
    .opnd_i          (opnd_i),
    .cmp_e1_i        (cmp_e1_i),
    .misalign_e1_i   (misalign_e1_i),
    .en_e1_o         (en_e1),
    .req_ok_e1_o     (req_ok_e1),
    .flow_res_o      (flow_res),
    .redirect_o      (redirect),
    .loop_upd_o      (loop_upd),
    .dstat_w_i       (dstat_w_i),
    .wdec_o          (wdec),
    .wdec_q_o        (wdec_q),
    .run_ctl_i       (run_ctl_i),
    .pc_wr_valid_i   (pc_wr_valid_i),
    .pc_wr_tid_i     (pc_wr_tid_i),
    .pc_wr_data_i    (pc_wr_data_i),
    .pc_o            (pc),
    .sched_cfg_i     (sched_cfg_i),
    .sched_wr_valid_o(sched_wr_valid),
    .sched_wr_data_o (sched_wr_data),
    .rf_trace_i      (rf_trace_i),
    .st_w_i          (st_w_i),
    .trace_o         (trace),
    .vec_issue_i     (vec_issue_i),
    .vec_pc_i        (vec_pc_i),
    .irq_park_i      (irq_park_i),
    .irq_ie_o        (irq_ie),
    .evb_o           (evb),
    .run_o           (run),
    .dbg_rsp_o       (dbg_rsp)
  );

  // stage occupancy moves as eel_sched moves it, and a registered park or
  // exception removes every packet of its thread
  pipe_t pipe_q;
  logic  kill_q;
  tid_t  kill_tid_q;

  always_ff @(posedge clk_i) begin
    pipe_q <= pipe_i;
    kill_q <= rst_n && wdec.valid && (wdec.park || wdec.exc);
    kill_tid_q <= wdec.tid;
  end

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      assume (int'(pipe_i[s].tid) < NumThreads);
    end
    assume (int'(pc_wr_tid_i) < NumThreads);
    if (!rst_n) begin
      assume (pipe_i == '0);
    end else begin
      for (int s = StE1; s < NumStages; s++) begin
        assume (!pipe_i[s].valid || (pipe_q[s-1].valid && pipe_q[s-1].tid == pipe_i[s].tid));
      end
      for (int s = 0; s < NumStages; s++) begin
        assume (!(kill_q && pipe_i[s].valid && pipe_i[s].tid == kill_tid_q));
      end
    end
  end

  // faults carried with each packet
  fault_t e1_pkt_q;
  fault_t e1_fault;
  fault_t e2_fault_q;
  fault_t e3_fault_q;
  fault_t w_fault_q;

  always_comb begin
    e1_fault = e1_pkt_q;
    e1_fault.misalign = |misalign_e1_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      e1_pkt_q   <= '0;
      e2_fault_q <= '0;
      e3_fault_q <= '0;
      w_fault_q  <= '0;
    end else begin
      e1_pkt_q.fetch_err <= r_pkt_i.header.fetch_err;
      e1_pkt_q.illegal   <= r_pkt_i.header.illegal;
      e1_pkt_q.trap      <= r_pkt_i.summary.is_trap;
      e1_pkt_q.misalign  <= 1'b0;
      e2_fault_q         <= e1_fault;
      e3_fault_q         <= e2_fault_q;
      w_fault_q          <= e3_fault_q;
    end
  end

  logic port_error;
  logic port_retry;

  always_comb begin
    port_error = 1'b0;
    port_retry = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      port_error |= dstat_w_i[p].active && dstat_w_i[p].code == RSP_ERROR;
      port_retry |= dstat_w_i[p].active && dstat_w_i[p].code == RSP_RETRY;
    end
  end

  // registered copy of the decision
  wdec_t wdec_shadow_q;

  always_ff @(posedge clk_i) begin
    wdec_shadow_q <= rst_n ? wdec : '0;
  end

  // outcome of the packet in W
  always_comb begin
    if (rst_n) begin
      assert (wdec_q == wdec_shadow_q);
      assert (!(kill_q && wdec.valid && wdec.tid == kill_tid_q));
      assert (32'(wdec.commit) + 32'(wdec.park) + 32'(wdec.exc) == 32'(wdec.valid));
      assert (!wdec.valid || (pipe_i[StW].valid && wdec.tid == pipe_i[StW].tid));
      assert (!wdec.commit || !(|w_fault_q || port_error || port_retry));
      assert (!wdec.park || port_retry);
      assert (!wdec.park || !port_error);
      assert (!(pipe_i[StE1].valid && |e1_fault) || !req_ok_e1);
    end
  end

  // control registers before and after each cycle
  ctrl_t [NumThreads-1:0] ctrl;
  ctrl_t [NumThreads-1:0] ctrl_q;
  logic  [NumThreads-1:0] quiet_q;
  logic  [NumThreads-1:0] parked_q;
  logic  [NumThreads-1:0] excepted_q;
  logic  [NumThreads-1:0] pc_written_q;
  logic                   commit_q;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      ctrl[t].pc    = u_dut.u_commit.pc_q[t];
      ctrl[t].loop  = u_dut.u_commit.loop_q[t];
      ctrl[t].elr   = u_dut.u_commit.elr_q[t];
      ctrl[t].ssr   = u_dut.u_commit.ssr_q[t];
      ctrl[t].cause = u_dut.u_commit.cause_q[t];
      ctrl[t].evb   = u_dut.u_commit.evb_q[t];
      ctrl[t].ie    = u_dut.u_commit.ie_q[t];
    end
  end

  always_ff @(posedge clk_i) begin
    ctrl_q   <= ctrl;
    commit_q <= rst_n && wdec.commit;
    for (int t = 0; t < NumThreads; t++) begin
      quiet_q[t]      <= rst_n && !(pipe_i[StW].valid && pipe_i[StW].tid == tid_t'(t));
      parked_q[t]     <= rst_n && wdec.valid && wdec.tid == tid_t'(t) && wdec.park;
      excepted_q[t]   <= rst_n && wdec.valid && wdec.tid == tid_t'(t) && wdec.exc;
      pc_written_q[t] <= pc_wr_valid_i && pc_wr_tid_i == tid_t'(t);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (quiet_q[t] || parked_q[t]) begin
          assert (ctrl[t].loop == ctrl_q[t].loop);
          assert (ctrl[t].elr == ctrl_q[t].elr);
          assert (ctrl[t].ssr == ctrl_q[t].ssr);
          assert (ctrl[t].cause == ctrl_q[t].cause);
          assert (ctrl[t].evb == ctrl_q[t].evb);
          assert (ctrl[t].ie == ctrl_q[t].ie);
        end
        if (parked_q[t] || (quiet_q[t] && !pc_written_q[t])) begin
          assert (ctrl[t].pc == ctrl_q[t].pc);
        end
        if (excepted_q[t]) begin
          assert (ctrl[t].loop == ctrl_q[t].loop);
          assert (ctrl[t].evb == ctrl_q[t].evb);
        end
      end
      assert (!sched_wr_valid || commit_q);
    end
  end

endmodule
