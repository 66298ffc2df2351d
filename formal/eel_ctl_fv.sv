module eel_ctl_fv
  import eel_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 s_axi_awvalid_i,
  input logic          [AxiAddrW-1:0]         s_axi_awaddr_i,
  input logic                                 s_axi_wvalid_i,
  input logic          [31:0]                 s_axi_wdata_i,
  input logic          [3:0]                  s_axi_wstrb_i,
  input logic                                 s_axi_bready_i,
  input logic                                 s_axi_arvalid_i,
  input logic          [AxiAddrW-1:0]         s_axi_araddr_i,
  input logic                                 s_axi_rready_i,
  input logic          [NumIrq-1:0]           irq_i,
  input dbg_rsp_t                             dbg_rsp_i,
  input logic                                 sched_wr_valid_i,
  input logic          [31:0]                 sched_wr_data_i,
  input thread_state_e [MaxThreads-1:0]       state_i,
  input logic          [MaxThreads-1:0][31:0] pc_i,
  input logic                                 perf_issue_i,
  input tid_t                                 perf_issue_tid_i,
  input logic                                 perf_empty_i,
  input logic                                 perf_park_i,
  input logic          [1:0][3:0]             perf_macs_i,
  input logic                                 perf_macs_commit_i
);

  localparam int unsigned NumThreads = 2;

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  irq_req_t [MaxThreads-1:0] irq_req;
  logic     [MaxThreads-1:0] irq_next;
  logic     [MaxThreads-1:0] irq_next_q;

  eel_ctl #(
    .NUM_THREADS(NumThreads)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .s_axi_awvalid_i   (s_axi_awvalid_i),
    .s_axi_awready_o   (),
    .s_axi_awaddr_i    (s_axi_awaddr_i),
    .s_axi_wvalid_i    (s_axi_wvalid_i),
    .s_axi_wready_o    (),
    .s_axi_wdata_i     (s_axi_wdata_i),
    .s_axi_wstrb_i     (s_axi_wstrb_i),
    .s_axi_bvalid_o    (),
    .s_axi_bready_i    (s_axi_bready_i),
    .s_axi_bresp_o     (),
    .s_axi_arvalid_i   (s_axi_arvalid_i),
    .s_axi_arready_o   (),
    .s_axi_araddr_i    (s_axi_araddr_i),
    .s_axi_rvalid_o    (),
    .s_axi_rready_i    (s_axi_rready_i),
    .s_axi_rdata_o     (),
    .s_axi_rresp_o     (),
    .irq_i             (irq_i),
    .irq_req_o         (irq_req),
    .irq_next_o        (irq_next),
    .dbg_req_o         (),
    .dbg_rsp_i         (dbg_rsp_i),
    .run_ctl_o         (),
    .sched_cfg_o       (),
    .sched_wr_valid_i  (sched_wr_valid_i),
    .sched_wr_data_i   (sched_wr_data_i),
    .state_i           (state_i),
    .pc_wr_valid_o     (),
    .pc_wr_tid_o       (),
    .pc_wr_data_o      (),
    .pc_i              (pc_i),
    .perf_issue_i      (perf_issue_i),
    .perf_issue_tid_i  (perf_issue_tid_i),
    .perf_empty_i      (perf_empty_i),
    .perf_park_i       (perf_park_i),
    .perf_macs_i       (perf_macs_i),
    .perf_macs_commit_i(perf_macs_commit_i)
  );

  // flag of the last cycle
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      irq_next_q <= '0;
    end else begin
      irq_next_q <= irq_next;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < MaxThreads; t++) begin
        assert (irq_req[t].valid == irq_next_q[t]);
        assert (!irq_next[t] || t < NumThreads);
      end
    end
  end

endmodule
