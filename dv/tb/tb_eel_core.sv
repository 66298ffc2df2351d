module tb_eel_core
  import eel_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_THREADS = 4,
    parameter int unsigned NUM_GPRS = 32
);

  localparam logic [AxiAddrW-1:0] RegId = 12'h000;
  localparam logic [AxiAddrW-1:0] RegSched = 12'h004;
  localparam logic [AxiAddrW-1:0] RegCycleLo = 12'h008;
  localparam logic [AxiAddrW-1:0] RegCycleHi = 12'h00c;
  localparam logic [AxiAddrW-1:0] RegIssued = 12'h010;
  localparam logic [AxiAddrW-1:0] RegMacs = 12'h020;
  localparam logic [AxiAddrW-1:0] RegEmpty = 12'h024;
  localparam logic [AxiAddrW-1:0] RegRetries = 12'h028;
  localparam logic [AxiAddrW-1:0] ThreadBase = 12'h400;
  localparam logic [AxiAddrW-1:0] ThreadStride = 12'h200;
  localparam logic [AxiAddrW-1:0] ThreadCtrl = 12'h000;
  localparam logic [AxiAddrW-1:0] ThreadState = 12'h004;
  localparam logic [AxiAddrW-1:0] ThreadPc = 12'h008;

  localparam logic [AxiAddrW-1:0] RegUnmapped = 12'h030;

  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlvErr = 2'd2;
  localparam logic [1:0] RespDecErr = 2'd3;
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] SchedResvEn = 32'h2;

  // cycles left for the trace of the last packets after every thread waits
  localparam int unsigned DrainCycles = 16;

  // cycles to wait after +reset_at for traffic to line up
  localparam int unsigned ResetWindow = 4000;

  logic                         clk;
  logic                         rst_n;

  imem_req_t                    imem_req;
  imem_rsp_t                    imem_rsp;
  imem_rsp_t                    imem_rsp_model;
  dmem_req_t   [  NumPorts-1:0] dmem_req;
  dmem_rsp_t   [  NumPorts-1:0] dmem_rsp;
  dmem_rsp_t   [  NumPorts-1:0] dmem_rsp_model;
  logic        [MaxThreads-1:0] dmem_wake;
  logic        [MaxThreads-1:0] dmem_wake_model;
  logic        [    NumIrq-1:0] irq;
  trace_t                       trace;

  logic                         awvalid;
  logic                         awready;
  logic        [  AxiAddrW-1:0] awaddr;
  logic                         wvalid;
  logic                         wready;
  logic        [          31:0] wdata;
  logic        [           3:0] wstrb;
  logic                         bvalid;
  logic                         bready;
  logic        [           1:0] bresp;
  logic                         arvalid;
  logic                         arready;
  logic        [  AxiAddrW-1:0] araddr;
  logic                         rvalid;
  logic                         rready;
  logic        [          31:0] rdata;
  logic        [           1:0] rresp;

  // run settings
  string                        image_dir;
  string                        log_path;
  int unsigned                  mode = 0;
  int unsigned                  seed = 1;
  int unsigned                  dretry = 0;
  int unsigned                  iretry = 0;
  int unsigned                  spurious = 0;
  longint                       max_cycles = 0;
  string                        timed_log_path = "";
  int                           resv = -1;
  int unsigned                  inject_threads = 32'hf;
  longint                       reset_at = 0;
  bit                           stale_rsp = 0;
  logic        [          31:0] sched_value;

  bit                           start_thread   [MaxThreads];
  logic        [          31:0] start_pc       [MaxThreads];

  longint                       cycle;
  longint                       run_start;
  bit                           finished;
  bit                           passed;

  // mid-run reset
  bit                           reset_hit = 0;
  bit                           reset_armed = 0;

  // stale responses
  imem_rsp_t                    stale_imem;
  dmem_rsp_t   [  NumPorts-1:0] stale_dmem;
  logic                         stale_now;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign irq = '0;

  eel_core #(
      .NUM_THREADS(NUM_THREADS),
      .NUM_GPRS   (NUM_GPRS)
  ) u_core (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .imem_req_o     (imem_req),
      .imem_rsp_i     (imem_rsp),
      .dmem_req_o     (dmem_req),
      .dmem_rsp_i     (dmem_rsp),
      .dmem_wake_i    (dmem_wake),
      .irq_i          (irq),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (awaddr),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (araddr),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .trace_o        (trace)
  );

  tb_imem u_imem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (imem_req),
      .rsp_o (imem_rsp_model)
  );

  tb_dmem u_dmem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (dmem_req),
      .rsp_o (dmem_rsp_model),
      .wake_o(dmem_wake_model)
  );

  tb_axi_master u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .awaddr_o (awaddr),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .bresp_i  (bresp),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .araddr_o (araddr),
      .rvalid_i (rvalid),
      .rready_o (rready),
      .rdata_i  (rdata),
      .rresp_i  (rresp)
  );

  tb_trace_mon #(
      .NUM_THREADS(NUM_THREADS)
  ) u_trace (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cycle_i(cycle),
      .trace_i(trace)
  );

  tb_port_checks #(
      .NUM_THREADS(NUM_THREADS)
  ) u_checks (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .imem_req_i(imem_req),
      .dmem_req_i(dmem_req),
      .dmem_rsp_i(dmem_rsp),
      .awvalid_i (awvalid),
      .awready_i (awready),
      .wvalid_i  (wvalid),
      .wready_i  (wready),
      .bvalid_i  (bvalid),
      .bready_i  (bready),
      .bresp_i   (bresp),
      .arvalid_i (arvalid),
      .arready_i (arready),
      .rvalid_i  (rvalid),
      .rready_i  (rready),
      .rdata_i   (rdata),
      .rresp_i   (rresp),
      .trace_i   (trace)
  );

  // stale traffic is driven only while reset is low, because after reset the memory answers
  // no request from before it
  always @(posedge clk) begin
    stale_imem.valid <= 1'b1;
    stale_imem.code  <= RSP_OK;
    stale_imem.data  <= {$urandom, $urandom, $urandom, $urandom};
    for (int p = 0; p < NumPorts; p++) begin
      stale_dmem[p].valid <= 1'b1;
      stale_dmem[p].code  <= rsp_code_e'($urandom % 3);
      stale_dmem[p].rdata <= {$urandom, $urandom};
    end
  end

  assign stale_now = stale_rsp && !rst_n;
  assign imem_rsp  = stale_now ? stale_imem : imem_rsp_model;
  assign dmem_rsp  = stale_now ? stale_dmem : dmem_rsp_model;
  assign dmem_wake = stale_now ? '1 : dmem_wake_model;

  // data retries in the timed log
  dmem_req_t [NumPorts-1:0] req_stage1_q;
  dmem_req_t [NumPorts-1:0] req_stage2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stage1_q <= '0;
      req_stage2_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (req_stage2_q[p].valid && dmem_rsp[p].valid && dmem_rsp[p].code != RSP_OK) begin
          u_trace.note($sformatf("%s T%0d port%0d", dmem_rsp[p].code == RSP_RETRY ? "retry" : "error",
                                 req_stage2_q[p].tid, p));
        end
      end
      req_stage1_q <= dmem_req;
      req_stage2_q <= req_stage1_q;
    end
  end

  // image files

  task automatic read_config(string path);
    int fd;
    string line;
    string key;
    string value;
    int split;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      if ($fgets(line, fd) == 0) break;
      split = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "=") begin
          split = i;
          break;
        end
      end
      if (split <= 0) continue;
      key   = line.substr(0, split - 1);
      value = line.substr(split + 1, line.len() - 1);
      if (key == "max_cycles" && max_cycles == 0) max_cycles = longint'(value.atoi());
      if (key == "resv" && resv < 0) resv = value.atoi();
    end
    $fclose(fd);
  endtask

  function automatic void open_logs();
    u_trace.open(log_path);
    if (timed_log_path != "") u_trace.open_timed(timed_log_path);
  endfunction

  task automatic read_threads(string path);
    int fd;
    int unsigned tid;
    logic [31:0] pc;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      if ($fscanf(fd, "%d %h\n", tid, pc) != 2) break;
      if (tid >= NUM_THREADS) begin
        tb_error($sformatf("%s starts thread %0d of %0d", path, tid, NUM_THREADS));
      end else begin
        start_thread[tid] = 1;
        start_pc[tid] = pc;
      end
    end
    if (!$feof(fd)) tb_error($sformatf("unreadable line in %s", path));
    $fclose(fd);
  endtask

  function automatic logic [AxiAddrW-1:0] thread_reg(tid_t tid, logic [AxiAddrW-1:0] reg_offset);
    return ThreadBase + ThreadStride * AxiAddrW'(tid) + reg_offset;
  endfunction

  // run flow

  task automatic run_threads();
    logic [31:0] value;
    bit all_waiting;
    bit any_started = 0;

    if (stale_rsp) u_axi.no_delay = 1;
    u_axi.read(RegId, value, RespOkay);
    if (value !== CoreId) tb_error($sformatf("ID reads %08h", value));

    u_axi.write(RegSched, sched_value, RespOkay);
    u_axi.read(RegSched, value, RespOkay);
    if (value !== sched_value) begin
      tb_error($sformatf("SCHED reads %08h after writing %08h", value, sched_value));
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t] || reset_hit) continue;
      any_started = 1;
      u_axi.write(thread_reg(tid_t'(t), ThreadPc), start_pc[t], RespOkay);
      u_axi.write(thread_reg(tid_t'(t), ThreadCtrl), CtrlStart, RespOkay);
    end
    if (!any_started) tb_error("no thread to start");
    if (reset_hit) return;

    check_axi_errors();

    do begin
      all_waiting = 1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!start_thread[t] || reset_hit) continue;
        u_axi.read(thread_reg(tid_t'(t), ThreadState), value, RespOkay);
        if (value[1:0] != TS_WAITING) all_waiting = 0;
      end
    end while (!all_waiting && !reset_hit && error_count == 0);
  endtask

  // the first AXI transfer is driven in the first cycle after the release
  task automatic release_reset();
    @(posedge clk);
    rst_n <= 1'b1;
    #1;
    run_start = cycle;
  endtask

  // a reset in mid-traffic, asserted between clock edges
  function automatic bit data_in_flight();
    for (int p = 0; p < NumPorts; p++) begin
      if (dmem_req[p].valid || u_dmem.stage_q[p].valid || dmem_rsp_model[p].valid) return 1;
    end
    return 0;
  endfunction

  function automatic bit axi_in_flight();
    return awvalid || wvalid || bready || arvalid || rready;
  endfunction

  initial begin
    wait (reset_armed);
    while (cycle - run_start < reset_at && reset_armed) @(posedge clk);
    for (int unsigned i = 0; i < ResetWindow && reset_armed; i++) begin
      if (data_in_flight() && u_dmem.fills_pending() > 0 && axi_in_flight()) break;
      @(posedge clk);
    end
    if (reset_armed) begin
      $display("TB INFO reset at cycle=%0d data_in_flight=%0b l2_waiting=%0b axi_in_flight=%0b",
               cycle - run_start, data_in_flight(), u_dmem.fills_pending() > 0, axi_in_flight());
      #2;
    end
    if (reset_armed) begin
      rst_n = 1'b0;
      reset_hit = 1;
      reset_armed = 0;
      u_trace.close();
    end
  end

  // error responses, sent while the started threads run
  task automatic check_axi_errors();
    logic [31:0] value;
    u_axi.read(RegUnmapped, value, RespDecErr);
    u_axi.read(ThreadBase + ThreadStride * AxiAddrW'(NUM_THREADS) + ThreadState, value, RespDecErr);
    u_axi.write(RegSched, sched_value ^ 32'h1, RespSlvErr, 4'h3);
    u_axi.read(RegSched, value, RespOkay);
    if (value !== sched_value)
      tb_error($sformatf("SCHED reads %08h after a partial-strobe write", value));
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t]) continue;
      u_axi.write(thread_reg(tid_t'(t), ThreadPc), 32'h0, RespSlvErr);
      break;
    end
  endtask

  task automatic report_counters();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    string text;
    u_axi.read(RegCycleLo, low, RespOkay);
    u_axi.read(RegCycleHi, high, RespOkay);
    text = $sformatf("TB INFO core cycles=%0d", {high, low});
    for (int t = 0; t < NUM_THREADS; t++) begin
      u_axi.read(RegIssued + AxiAddrW'(4 * t), value, RespOkay);
      text = {text, $sformatf(" issued%0d=%0d", t, value)};
    end
    u_axi.read(RegMacs, value, RespOkay);
    text = {text, $sformatf(" macs=%0d", value)};
    u_axi.read(RegEmpty, value, RespOkay);
    text = {text, $sformatf(" empty=%0d", value)};
    u_axi.read(RegRetries, value, RespOkay);
    text = {text, $sformatf(" parked=%0d", value)};
    $display("%s", text);
    $display("TB INFO dmem requests=%0d bank_retries=%0d lock_retries=%0d l2_misses=%0d",
             u_dmem.stat_requests, u_dmem.stat_bank_retries, u_dmem.stat_lock_retries,
             u_dmem.stat_l2_misses);
    $display("TB INFO dmem random_retries=%0d errors=%0d merged_reads=%0d wakes=%0d",
             u_dmem.stat_random_retries, u_dmem.stat_errors, u_dmem.stat_merged_reads,
             u_dmem.stat_wakes);
    $display("TB INFO imem requests=%0d retries=%0d errors=%0d", u_imem.stat_requests,
             u_imem.stat_retries, u_imem.stat_errors);
    text = "TB INFO trace records";
    for (int t = 0; t < NUM_THREADS; t++)
      text = {text, $sformatf(" T%0d=%0d", t, u_trace.records[t])};
    $display("%s", text);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    run_start = 0;
    finished = 0;
    passed = 0;

    if (!$value$plusargs("dir=%s", image_dir)) tb_error("missing +dir=");
    if (!$value$plusargs("log=%s", log_path)) tb_error("missing +log=");
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dretry=%d", dretry));
    void'($value$plusargs("iretry=%d", iretry));
    void'($value$plusargs("swake=%d", spurious));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("tlog=%s", timed_log_path));
    void'($value$plusargs("resv=%d", resv));
    void'($value$plusargs("inject_threads=%h", inject_threads));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("stale_rsp=%d", stale_rsp));
    void'($urandom(seed));

    if (mode > 1) tb_error($sformatf("+mode=%0d is not 0 or 1", mode));
    if (dretry > 100 || iretry > 100 || spurious > 100) tb_error("a percentage is above 100");

    if (error_count == 0) begin
      read_config({image_dir, "/config.txt"});
      read_threads({image_dir, "/threads.txt"});
      u_imem.load({image_dir, "/imem.hex"});
      u_dmem.clear();
      u_dmem.load({image_dir, "/dmem.txt"});
      open_logs();
      if (max_cycles <= 0) tb_error("no max_cycles in config.txt or plusargs");
    end
    if (resv >= int'(NUM_THREADS)) tb_error($sformatf("reserved thread %0d does not exist", resv));
    sched_value = 32'(mode);
    if (resv >= 0) sched_value = sched_value | SchedResvEn | (32'(resv) << 2);

    u_imem.retry_pct = iretry;
    u_imem.inject_mask = MaxThreads'(inject_threads);
    u_dmem.retry_pct = dretry;
    u_dmem.spurious_pct = spurious;
    u_dmem.inject_mask = MaxThreads'(inject_threads);
    $display("TB INFO dir=%s mode=%0d seed=%0d dretry=%0d iretry=%0d swake=%0d max_cycles=%0d",
             image_dir, mode, seed, dretry, iretry, spurious, max_cycles);
    $display("TB INFO sched=%08h inject_threads=%0h reset_at=%0d stale_rsp=%0d", sched_value,
             inject_threads, reset_at, stale_rsp);

    if (error_count == 0) begin
      repeat (pick(2, 20)) @(posedge clk);
      release_reset();
      reset_armed = reset_at > 0;
      run_threads();
      reset_armed = 0;
    end

    // the memories keep their contents over reset, so the image is loaded again
    if (reset_hit && error_count == 0) begin
      $display("TB INFO records before reset T0=%0d T1=%0d T2=%0d T3=%0d", u_trace.records[0],
               u_trace.records[1], u_trace.records[2], u_trace.records[3]);
      repeat (pick(2, 6)) @(posedge clk);
      u_dmem.clear();
      u_dmem.load({image_dir, "/dmem.txt"});
      open_logs();
      u_axi.aborted = 0;
      reset_hit = 0;
      release_reset();
      run_threads();
    end else if (reset_at > 0 && error_count == 0) begin
      tb_error($sformatf("the threads finished before the reset at cycle %0d", reset_at));
    end

    if (error_count == 0) begin
      repeat (DrainCycles) @(posedge clk);
      report_counters();
    end
    passed   = error_count == 0;
    finished = 1;
    $finish;
  end

  // watchdog and early stop
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished && max_cycles > 0 && cycle - run_start > max_cycles) begin
      tb_error($sformatf("watchdog: threads not all waiting after %0d cycles", max_cycles));
      finished = 1;
      $finish;
    end
    if (!finished && error_count > 0 && rst_n) begin
      finished = 1;
      $finish;
    end
  end

  final begin
    u_trace.close();
    if (passed) begin
      $display("TB PASS cycles=%0d", cycle - run_start);
    end else if (error_count > 0) begin
      $display("TB FAIL %s", first_error);
    end else begin
      $display("TB FAIL stopped by an assertion error or $stop");
    end
  end

endmodule
