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
  localparam logic [AxiAddrW-1:0] RegPerfClear = 12'h02c;
  localparam logic [AxiAddrW-1:0] ThreadBase = 12'h400;
  localparam logic [AxiAddrW-1:0] ThreadStride = 12'h200;
  localparam logic [AxiAddrW-1:0] ThreadCtrl = 12'h000;
  localparam logic [AxiAddrW-1:0] ThreadState = 12'h004;
  localparam logic [AxiAddrW-1:0] ThreadPc = 12'h008;
  localparam logic [AxiAddrW-1:0] ThreadGpr = 12'h080;
  localparam logic [AxiAddrW-1:0] ThreadCr = 12'h100;
  localparam logic [AxiAddrW-1:0] RegIrqEnable = 12'h100;
  localparam logic [AxiAddrW-1:0] RegIrqRaw = 12'h104;
  localparam logic [AxiAddrW-1:0] RegIrqPending = 12'h108;
  localparam logic [AxiAddrW-1:0] RegIrqCfg = 12'h180;

  localparam logic [AxiAddrW-1:0] RegUnmapped = 12'h030;

  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlvErr = 2'd2;
  localparam logic [1:0] RespDecErr = 2'd3;
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlHalt = 32'h2;
  localparam logic [31:0] CtrlResume = 32'h4;
  localparam logic [31:0] CtrlStep = 32'h8;
  localparam int unsigned StateHaltPending = 4;
  localparam logic [31:0] SchedResvEn = 32'h2;

  // cycles left for the trace of the last packets after every thread waits
  localparam int unsigned DrainCycles = 16;

  // cycles to wait after +reset_at for traffic to line up
  localparam int unsigned ResetWindow = 4000;

  // a thread is halted only while it has this many ISS records left, so that its wait
  // cannot be in flight
  localparam int unsigned HaltMargin = 16;

  // cycles a thread may take to reach HALTED, or the expected entries to appear
  localparam int unsigned SettleCycles = 3000;

  localparam int unsigned RouteRounds = 6;

  // reset values of the control port
  localparam logic [31:0] ResetId = 32'hEE1D_0100;
  localparam int unsigned ResetCrCount = 19;
  localparam int unsigned ResetCrTid = 18;

  // cycle 0 of a run is the first cycle after the reset check, so that no irq pulse rises
  // during it
  localparam longint NotStarted = longint'(1) << 62;

  logic                         clk;
  logic                         rst_n = 1'b1;

  imem_req_t                    imem_req;
  imem_rsp_t                    imem_rsp;
  imem_rsp_t                    imem_rsp_model;
  dmem_req_t   [  NumPorts-1:0] dmem_req;
  dmem_req_t   [  NumPorts-1:0] dmem_req_model;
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
  string                        port_log_path = "";
  int                           port_fd = 0;
  int                           resv = -1;
  int unsigned                  inject_threads = 32'hf;
  longint                       reset_at = 0;
  bit                           stale_rsp = 0;
  bit                           reset_on_lock = 0;
  string                        control_test = "";
  int unsigned                  vec_retry = 0;
  bit                           note_fetch = 0;
  logic        [          31:0] vector_addr = '1;
  int                           step_thread = -1;
  int unsigned                  step_count = 0;
  int                           debug_thread = -1;
  string                        debug_writes = "";
  int                           resume_thread = -1;
  int unsigned                  resume_count = 0;
  longint                       perf_clear_at = -1;
  bit                           halt_mask      [MaxThreads] = '{default: 1'b1};
  int unsigned                  iss_records    [MaxThreads];
  logic        [          31:0] sched_value;

  bit                           start_thread   [MaxThreads];
  logic        [          31:0] start_pc       [MaxThreads];

  // threads of threads.txt that a two-thread core lacks
  bit                           absent_thread  [MaxThreads];

  longint                       cycle;
  longint                       release_cycle;
  longint                       run_start;
  bit                           finished;
  bit                           passed;

  // mid-run reset
  bit                           reset_hit = 0;
  bit                           reset_armed = 0;

  // reset between the passes of a memop
  tid_t                         lock_tid;
  logic        [          31:0] lock_addr;
  bit                           probe_armed = 0;
  bit                           probe_hide = 0;
  bit                           unlock_watch;
  dmem_req_t                    probe_req = '0;

  // stale responses
  imem_rsp_t                    stale_imem;
  dmem_rsp_t   [  NumPorts-1:0] stale_dmem;
  logic                         stale_now;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_irq_gen u_irq (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cycle_i    (cycle),
      .run_start_i(run_start),
      .trace_i    (trace),
      .irq_o      (irq)
  );

  eel_core #(
      .NUM_THREADS(NUM_THREADS),
      .NUM_GPRS   (NUM_GPRS),
      .TRACE      (1'b1)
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
      .req_i (dmem_req_model),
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
      .awaddr_i  (awaddr),
      .wvalid_i  (wvalid),
      .wready_i  (wready),
      .bvalid_i  (bvalid),
      .bready_i  (bready),
      .bresp_i   (bresp),
      .arvalid_i (arvalid),
      .arready_i (arready),
      .araddr_i  (araddr),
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
  assign imem_rsp = stale_now ? stale_imem : imem_rsp_model;
  assign dmem_rsp = stale_now ? stale_dmem : probe_hide ? '0 : dmem_rsp_model;
  assign dmem_wake = stale_now ? '1 : dmem_wake_model;

  // the probe after a lock reset takes port 0 of the model, and its answer is hidden from the core
  assign dmem_req_model = probe_req.valid ? {dmem_req[1], probe_req} : dmem_req;

  // data retries in the timed log
  // A lock-read that eel_du closes in E1 sends no request, and eel_du answers
  // it RETRY in W itself, so the note is taken from the core.
  dmem_req_t [NumPorts-1:0] req_stage1_q;
  dmem_req_t [NumPorts-1:0] req_stage2_q;
  logic      [NumPorts-1:0] closed_stage1_q;
  logic      [NumPorts-1:0] closed_stage2_q;
  tid_t                     closed_tid1_q;
  tid_t                     closed_tid2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stage1_q    <= '0;
      req_stage2_q    <= '0;
      closed_stage1_q <= '0;
      closed_stage2_q <= '0;
      closed_tid1_q   <= '0;
      closed_tid2_q   <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (req_stage2_q[p].valid && dmem_rsp[p].valid && dmem_rsp[p].code != RSP_OK) begin
          u_trace.note($sformatf("%s T%0d port%0d", dmem_rsp[p].code == RSP_RETRY ? "retry" : "error",
                                 req_stage2_q[p].tid, p));
        end
        if (closed_stage2_q[p]) u_trace.note($sformatf("retry T%0d port%0d", closed_tid2_q, p));
      end
      req_stage1_q    <= dmem_req;
      req_stage2_q    <= req_stage1_q;
      closed_stage1_q <= u_core.lock_closed;
      closed_stage2_q <= closed_stage1_q;
      closed_tid1_q   <= u_core.pipe[StE2].tid;
      closed_tid2_q   <= closed_tid1_q;
    end
  end

  // data port log, for the lock_wait check of the runner
  function automatic string port_kind(dmem_req_t req);
    if (req.lock) return "lock";
    if (req.unlock) return "unlock";
    return req.we ? "write" : "read";
  endfunction

  function automatic string size_name(mem_size_e size);
    case (size)
      SZ_B: return "b";
      SZ_H: return "h";
      SZ_W: return "w";
      default: return "d";
    endcase
  endfunction

  function automatic string code_name(rsp_code_e code);
    case (code)
      RSP_OK: return "ok";
      RSP_RETRY: return "retry";
      default: return "error";
    endcase
  endfunction

  always @(posedge clk) begin
    if (port_fd != 0 && rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (req_stage2_q[p].valid && dmem_rsp[p].valid) begin
          $fdisplay(port_fd, "%0d T%0d p%0d %s %08h %s %s", cycle, req_stage2_q[p].tid, p,
                    port_kind(req_stage2_q[p]), req_stage2_q[p].addr,
                    size_name(req_stage2_q[p].size), code_name(dmem_rsp[p].code));
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (dmem_wake[t]) $fdisplay(port_fd, "%0d wake T%0d", cycle, t);
      end
    end
  end

  // debug micro-ops in the timed log, for the EMPTY bound
  always @(posedge clk) begin
    if (rst_n && (u_checks.read_debug_done || u_checks.write_debug_done)) begin
      u_trace.note("perf debug");
    end
  end

  // fetch requests in the timed log, for the fairness measurement
  always @(posedge clk) begin
    if (note_fetch && rst_n && imem_req.valid) u_trace.note($sformatf("fetch T%0d", imem_req.tid));
  end

  // line rises in the timed log, for the latency measurement
  logic [NumIrq-1:0] irq_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_prev_q <= '0;
    end else begin
      for (int line = 0; line < NumIrq; line++) begin
        if (irq[line] && !irq_prev_q[line]) u_trace.note($sformatf("irq L%0d", line));
      end
      irq_prev_q <= irq;
    end
  end

  // image files

  function automatic string trim(string text);
    int last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " ")) last--;
    return text.substr(0, last);
  endfunction

  function automatic logic [31:0] number(string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      return 32'(text.substr(2, text.len() - 1).atohex());
    end
    return 32'(text.atoi());
  endfunction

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
      value = trim(value);
      if (key == "irq") u_irq.parse(value);
      if (key == "vector") vector_addr = number(value);
      if (key == "ctl" && control_test == "") control_test = value;
      if (key == "step") void'($sscanf(value, "%d:%d", step_thread, step_count));
      if (key == "debug") debug_thread = value.atoi();
      if (key == "debug_write") debug_writes = value;
      if (key == "resume") void'($sscanf(value, "%d:%d", resume_thread, resume_count));
      if (key == "perf_clear") perf_clear_at = longint'(value.atoi());
      if (key == "halt_mask") begin
        foreach (halt_mask[t]) halt_mask[t] = ((value.atohex() >> t) & 1) != 0;
      end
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
      if (tid >= MaxThreads) begin
        tb_error($sformatf("%s starts thread %0d", path, tid));
      end else if (tid >= NUM_THREADS) begin
        absent_thread[tid] = 1;
        start_pc[tid] = pc;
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
    bit any_started = 0;

    check_reset_values();
    if (reset_hit || error_count > 0) return;
    run_start = cycle;

    u_axi.write(RegSched, sched_value, RespOkay);
    u_axi.read(RegSched, value, RespOkay);
    if (value !== sched_value) begin
      tb_error($sformatf("SCHED reads %08h after writing %08h", value, sched_value));
    end

    // programs may write SCHED themselves, so this is checked before they run
    u_axi.write(RegSched, sched_value ^ 32'h1, RespSlvErr, 4'h3);
    u_axi.read(RegSched, value, RespOkay);
    if (value !== sched_value) begin
      tb_error($sformatf("SCHED reads %08h after a partial-strobe write", value));
    end

    if (control_test == "route") begin
      route_round(1);
    end else begin
      configure_irq();
    end
    if (reset_hit) return;

    start_absent_threads();
    if (reset_hit) return;

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t] || reset_hit) continue;
      any_started = 1;
      u_axi.write(thread_reg(tid_t'(t), ThreadPc), start_pc[t], RespOkay);
      if (t == step_thread) step_packets(tid_t'(t), step_count);
      if (reset_hit) continue;
      if (t == resume_thread) resume_ignored(tid_t'(t));
      u_axi.write(thread_reg(tid_t'(t), ThreadCtrl), CtrlStart, RespOkay);
      if (t == resume_thread) resume_ignored(tid_t'(t));
    end
    if (!any_started) tb_error("no thread to start");
    if (reset_hit) return;

    check_axi_errors();
    if (perf_clear_at >= 0) clear_counters();

    case (control_test)
      "": ;
      "halt": halt_and_restart();
      "halt_access": halt_access();
      "sched": change_sched();
      "resp_held": resp_held();
      "state_halt": state_halt();
      "route": begin
        check_route();
        for (int round = 1; round < RouteRounds && error_count == 0; round++) begin
          wait_all_waiting();
          route_round(0);
          check_route();
        end
      end
      default: tb_error($sformatf("unknown control test '%s'", control_test));
    endcase
    if (debug_thread >= int'(NUM_THREADS)) begin
      debug_absent(tid_t'(debug_thread));
    end else if (debug_thread >= 0) begin
      debug_access(tid_t'(debug_thread));
    end
    if (resume_thread >= 0) resume_waits(tid_t'(resume_thread), resume_count);

    wait_all_waiting();
  endtask

  task automatic wait_all_waiting();
    logic [31:0] value;
    bit all_waiting;
    do begin
      all_waiting = 1;
      if (cycle - run_start <= u_irq.last_end()) all_waiting = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!start_thread[t] || reset_hit) continue;
        u_axi.read(thread_reg(tid_t'(t), ThreadState), value, RespOkay);
        if (value[1:0] != TS_WAITING) all_waiting = 0;
      end
    end while (!all_waiting && !reset_hit && error_count == 0);
  endtask

  // polls STATE until the thread is in the given state
  task automatic wait_state(tid_t tid, thread_state_e state, output logic [31:0] value);
    longint limit = cycle + longint'(SettleCycles);
    do begin
      u_axi.read(thread_reg(tid, ThreadState), value, RespOkay);
    end while (value[1:0] != state && cycle < limit && !reset_hit && error_count == 0);
    if (value[1:0] != state && !reset_hit) begin
      tb_error($sformatf("T%0d STATE reads %08h, not %s after %0d cycles", tid, value, state.name(),
                         SettleCycles));
    end
  endtask

  // interrupt lines of the irq= key

  task automatic configure_irq();
    logic [31:0] enable = '0;
    for (int k = 0; k < u_irq.items; k++) begin
      u_axi.write(RegIrqCfg + AxiAddrW'(4 * u_irq.item_line[k]),
                  32'(u_irq.item_thread[k] | (u_irq.item_prio[k] << 4)), RespOkay);
      enable[u_irq.item_line[k]] = 1'b1;
    end
    if (u_irq.items > 0) u_axi.write(RegIrqEnable, enable, RespOkay);
  endtask

  `include "tb_ctl_tests.svh"

  // the first AXI transfer is driven in the first cycle after the release
  task automatic release_reset();
    @(posedge clk);
    rst_n <= 1'b1;
    #1;
    release_cycle = cycle;
    run_start = NotStarted;
    u_trace.note("perf release");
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

  // stops in the cycle after an OK answer to a lock-read, so the write pass is never sent
  task automatic wait_lock_answer();
    bit answered = 0;
    int unsigned bank;
    bit held;
    while (reset_armed && !answered) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < NumPorts; p++) begin
        if (!answered && req_stage2_q[p].valid && req_stage2_q[p].lock && dmem_rsp[p].valid &&
            dmem_rsp[p].code == RSP_OK) begin
          answered  = 1;
          lock_tid  = req_stage2_q[p].tid;
          lock_addr = req_stage2_q[p].addr;
        end
      end
    end
    if (!answered) return;

    @(posedge clk);
    #1;
    bank = int'(lock_addr[5:3]);
    held = u_dmem.lock_valid[bank] && u_dmem.lock_owner[bank] == lock_tid;
    $display("TB INFO reset at cycle=%0d lock_held=%0b", cycle - run_start, held);
    $display("TB INFO reset cuts the memop of T%0d at %08h, bank %0d", lock_tid, lock_addr, bank);
    if (!held) tb_error($sformatf("bank %0d is not locked by T%0d at the reset", bank, lock_tid));
    probe_armed  = 1;
    unlock_watch = 1;
    #1;
  endtask

  initial begin
    wait (reset_armed);
    while (cycle - run_start < reset_at && reset_armed) @(posedge clk);
    if (reset_on_lock) begin
      wait_lock_answer();
    end else begin
      for (int unsigned i = 0; i < ResetWindow && reset_armed; i++) begin
        if (data_in_flight() && u_dmem.fills_pending() > 0 && axi_in_flight()) break;
        @(posedge clk);
      end
      if (reset_armed) begin
        $display("TB INFO reset at cycle=%0d data_in_flight=%0b l2_waiting=%0b axi_in_flight=%0b",
                 cycle - run_start, data_in_flight(), u_dmem.fills_pending() > 0, axi_in_flight());
        #2;
      end
    end
    if (reset_armed) begin
      rst_n = 1'b0;
      reset_hit = 1;
      reset_armed = 0;
      u_trace.close();
      if (port_fd != 0) $fdisplay(port_fd, "%0d reset", cycle);
    end
  end

  // another thread reads the cut memop's word in the first cycle after reset, when every thread
  // is still halted
  task automatic send_probe();
    int unsigned saved_pct = u_dmem.retry_pct;
    probe_armed = 0;
    #1;
    for (int p = 0; p < NumPorts; p++) begin
      if (dmem_req[p].valid) begin
        tb_error($sformatf("data request on port %0d in the first cycle after reset", p));
      end
    end
    probe_req.valid = 1'b1;
    probe_req.we = 1'b0;
    probe_req.size = SZ_W;
    probe_req.lock = 1'b0;
    probe_req.unlock = 1'b0;
    probe_req.tid = tid_t'((int'(lock_tid) + 1) % NUM_THREADS);
    probe_req.addr = lock_addr;
    probe_req.wdata = '0;

    // random retries are off for the probe, so that its answer shows only the lock state
    u_dmem.retry_pct = 0;
    @(posedge clk);
    probe_req <= '0;
    #1;
    u_dmem.retry_pct = saved_pct;
    $display("TB INFO first access after reset T%0d addr=%08h code=%s lock_retries=%0d",
             (int'(lock_tid) + 1) % NUM_THREADS, lock_addr, u_dmem.stage_q[0].code.name(),
             u_dmem.stat_lock_retries);
    if (!u_dmem.stage_q[0].valid || u_dmem.stage_q[0].code != RSP_OK) begin
      tb_error($sformatf(
               "first access to %08h after reset answered %s, lock retries %0d",
               lock_addr,
               u_dmem.stage_q[0].code.name(),
               u_dmem.stat_lock_retries
               ));
    end

    @(posedge clk);
    #1;
    probe_hide = 1;
    @(posedge clk);
    #1;
    probe_hide = 0;
  endtask

  initial begin
    forever begin
      @(posedge rst_n);
      if (probe_armed) send_probe();
    end
  end

  // a write-unlock of the cut bank before any new lock-read of it is left over from before reset
  always @(posedge clk) begin
    if (unlock_watch && rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (dmem_req[p].valid && dmem_req[p].addr[5:3] == lock_addr[5:3]) begin
          if (dmem_req[p].unlock) begin
            tb_error($sformatf(
                     "T%0d write-unlock of %08h after reset, before a new lock-read",
                     dmem_req[p].tid,
                     dmem_req[p].addr
                     ));
          end
          if (dmem_req[p].lock) unlock_watch = 0;
        end
      end
    end
  end

  // error responses, sent while the started threads run
  typedef struct {
    logic [AxiAddrW-1:0] addr;
    bit                  write;
    logic [1:0]          resp;
  } probe_t;

  import "DPI-C" function int tb_reported_errors();

  task automatic check_axi_errors();
    logic [31:0] value;
    probe_t probes[$];
    int tid = -1;

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (start_thread[t] && t != step_thread && tid < 0) tid = t;
    end
    probes.push_back('{RegUnmapped, 0, RespDecErr});
    probes.push_back('{ThreadBase + ThreadStride * AxiAddrW'(NUM_THREADS) + ThreadState, 0,
                       RespDecErr});
    probes.push_back('{12'h10c, 0, RespDecErr});
    probes.push_back('{12'h200, 1, RespDecErr});
    probes.push_back('{12'h3fc, 0, RespDecErr});
    probes.push_back('{ThreadBase + 12'h00c, 0, RespDecErr});
    probes.push_back('{ThreadBase + 12'h040, 1, RespDecErr});
    if (tid >= 0) begin
      probes.push_back('{thread_reg(tid_t'(tid), ThreadPc), 1, RespSlvErr});
      probes.push_back('{thread_reg(tid_t'(tid), ThreadGpr + 12'h4), 0, RespSlvErr});
      probes.push_back('{thread_reg(tid_t'(tid), ThreadGpr + 12'h8), 1, RespSlvErr});
      probes.push_back('{thread_reg(tid_t'(tid), ThreadCr + 12'h14), 0, RespSlvErr});
      probes.push_back('{thread_reg(tid_t'(tid), ThreadCr + 12'h14), 1, RespSlvErr});
    end

    // a reset in mid-traffic may fall between two probes
    foreach (probes[i]) begin
      if (reset_hit) return;
      if (probes[i].write) u_axi.write(probes[i].addr, 32'h5a5a_0000 | 32'(i), probes[i].resp);
      else u_axi.read(probes[i].addr, value, probes[i].resp);
    end
  endtask

  task automatic check_locks_free();
    if (u_checks.open_locks() != 0) tb_error("a lock-read answered OK still owes its write-unlock");
    for (int b = 0; b < NumBanks; b++) begin
      if (u_dmem.lock_valid[b]) begin
        tb_error($sformatf("bank %0d is still locked by T%0d at the end of the run", b,
                           u_dmem.lock_owner[b]));
      end
    end
  endtask

  task automatic report_counters();
    string text;
    read_counters("final", text);
    $display("TB INFO core %s", text);
    $display("TB INFO dmem requests=%0d bank_retries=%0d lock_retries=%0d l2_misses=%0d",
             u_dmem.stat_requests, u_dmem.stat_bank_retries, u_dmem.stat_lock_retries,
             u_dmem.stat_l2_misses);
    $display("TB INFO dmem random_retries=%0d errors=%0d merged_reads=%0d wakes=%0d",
             u_dmem.stat_random_retries, u_dmem.stat_errors, u_dmem.stat_merged_reads,
             u_dmem.stat_wakes);
    $display("TB INFO locks released=%0d quiet cycles checked=%0d", u_checks.grants_released,
             u_checks.quiet_cycles);
    $display("TB INFO axi second_reads=%0d second_writes=%0d debug_overlaps=%0d",
             u_axi.second_reads, u_axi.second_writes, u_checks.debug_overlaps);
    $display("TB INFO imem requests=%0d retries=%0d errors=%0d vector_retries=%0d",
             u_imem.stat_requests, u_imem.stat_retries, u_imem.stat_errors,
             u_imem.stat_line_retries);
    text = "TB INFO trace records";
    for (int t = 0; t < NUM_THREADS; t++)
      text = {text, $sformatf(" T%0d=%0d", t, u_trace.records[t])};
    $display("%s", text);
  endtask

  initial begin
    string text;
    // reset falls at time 0, so that the flops with an asynchronous reset take it before the
    // first clock edge instead of holding their initial values until then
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
    if ($value$plusargs("port_log=%s", port_log_path)) begin
      port_fd = $fopen(port_log_path, "w");
      if (port_fd == 0) tb_error($sformatf("cannot open %s", port_log_path));
    end
    void'($value$plusargs("resv=%d", resv));
    void'($value$plusargs("inject_threads=%h", inject_threads));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("stale_rsp=%d", stale_rsp));
    void'($value$plusargs("reset_on_lock=%d", reset_on_lock));
    void'($value$plusargs("ctl=%s", control_test));
    void'($value$plusargs("irq_jitter=%d", u_irq.jitter));
    void'($value$plusargs("vec_retry=%d", vec_retry));
    void'($value$plusargs("note_fetch=%d", note_fetch));
    if ($value$plusargs("iss_records=%s", text)) begin
      void'($sscanf(text, "%d,%d,%d,%d", iss_records[0], iss_records[1], iss_records[2],
                    iss_records[3]));
    end else if (control_test == "halt" || control_test == "halt_access" ||
                 control_test == "resp_held" || control_test == "state_halt") begin
      tb_error($sformatf("+ctl=%s needs +iss_records=", control_test));
    end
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
    if (resv >= int'(MaxThreads)) tb_error($sformatf("reserved thread %0d does not fit", resv));
    if (debug_thread >= int'(MaxThreads)) begin
      tb_error($sformatf("debug thread %0d does not fit", debug_thread));
    end
    sched_value = 32'(mode);
    if (resv >= 0) sched_value = sched_value | SchedResvEn | (32'(resv) << 2);

    u_irq.check_jitter();
    u_imem.retry_pct = iretry;
    u_imem.line_addr = {vector_addr[31:4], 4'h0};
    u_imem.line_pct = vec_retry;
    u_imem.inject_mask = MaxThreads'(inject_threads);
    u_dmem.retry_pct = dretry;
    u_dmem.spurious_pct = spurious;
    u_dmem.inject_mask = MaxThreads'(inject_threads);
    $display("TB INFO dir=%s mode=%0d seed=%0d dretry=%0d iretry=%0d swake=%0d max_cycles=%0d",
             image_dir, mode, seed, dretry, iretry, spurious, max_cycles);
    $display("TB INFO sched=%08h inject_threads=%0h reset_at=%0d stale_rsp=%0d reset_on_lock=%0d",
             sched_value, inject_threads, reset_at, stale_rsp, reset_on_lock);
    $display("TB INFO ctl=%s irq_items=%0d irq_jitter=%0d vec_retry=%0d vector=%08h", control_test,
             u_irq.items, u_irq.jitter, vec_retry, vector_addr);

    if (error_count == 0) begin
      repeat (pick(2, 20)) @(posedge clk);
      release_reset();
      reset_armed = reset_at > 0 || reset_on_lock;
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
    end else if ((reset_at > 0 || reset_on_lock) && error_count == 0) begin
      tb_error($sformatf("the threads finished before the reset at cycle %0d", reset_at));
    end

    if (error_count == 0) begin
      repeat (DrainCycles) @(posedge clk);
      report_counters();
      check_locks_free();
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

  // With +verilator+error+limit above 1 an assertion error does not stop the run, and it is
  // seen here only through the error count of the simulator.
  final begin
    int reported;
    reported = tb_reported_errors();
    u_trace.close();
    if (port_fd != 0) $fclose(port_fd);
    if (passed && reported == 0) begin
      $display("TB PASS cycles=%0d", cycle - run_start);
    end else if (passed) begin
      $display("TB FAIL assertions=%0d cycles=%0d", reported, cycle - run_start);
    end else if (error_count > 0) begin
      $display("TB FAIL %s", first_error);
    end else begin
      $display("TB FAIL stopped by an assertion error or $stop");
    end
  end

endmodule
