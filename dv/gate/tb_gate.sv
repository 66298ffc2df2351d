`timescale 1ns / 10ps

module tb_gate;
  import eel_pkg::*;
  import tb_pkg::*;

  localparam int unsigned ImemWords = ImemBytes / 4;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned AxiTimeout = 2000;

  // The netlist has no delays, so its outputs change in the time step of the
  // rising edge. The testbench and the data model drive inputs at the falling
  // edge and sample the outputs 2 ns later, once they have settled.
  localparam int unsigned Settle = 2;

  localparam logic [AxiAddrW-1:0] RegSched = 'h004;
  localparam logic [AxiAddrW-1:0] ThreadBase = 'h400;
  localparam logic [AxiAddrW-1:0] ThreadCtrl = 'h000;
  localparam logic [AxiAddrW-1:0] ThreadState = 'h004;
  localparam logic [AxiAddrW-1:0] ThreadPc = 'h008;
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlHalt = 32'h2;
  localparam logic [1:0] StateHalted = 2'd0;
  localparam logic [1:0] StateWaiting = 2'd2;

  logic clk;
  logic rst_n;

  imem_req_t imem_req;
  imem_rsp_t imem_rsp;
  dmem_req_t [NumPorts-1:0] dmem_req;
  dmem_rsp_t [NumPorts-1:0] dmem_rsp;
  logic [MaxThreads-1:0] dmem_wake;
  logic [NumIrq-1:0] irq;
  trace_t trace;

  logic awvalid;
  logic awready;
  logic [AxiAddrW-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AxiAddrW-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  eel_core u_core (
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

  gate_dmem #(
      .Settle(Settle)
  ) u_dmem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (dmem_req),
      .rsp_o (dmem_rsp),
      .wake_o(dmem_wake)
  );

  integer errors = 0;
  bit hung = 1'b0;
  integer cycle = 0;
  integer max_cycles = 200000;
  integer out_file;

  task automatic error(input string message);
    errors = errors + 1;
    $display("GATE ERROR cycle %0d: %s", cycle, message);
  endtask

  // injection
  int unsigned seed = 1;
  int unsigned dretry_pct = 0;
  int unsigned iretry_pct = 0;
  int unsigned swake_pct = 0;
  int unsigned inject_threads = 32'hf;
  int unsigned fetch_requests = 0;
  int unsigned fetch_retries = 0;
  int unsigned fetch_errors = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  event sample;
  always @(negedge clk) begin
    #(Settle);
    ->sample;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      error("watchdog");
      $display("GATE FAIL");
      $finish;
    end
  end

  // control outputs known from the end of reset
  always @(sample) begin
    if (rst_n) begin
      if ($isunknown(imem_req.valid)) error("imem_req_o.valid is unknown");
      for (int p = 0; p < NumPorts; p++) begin
        if ($isunknown(dmem_req[p].valid)) error($sformatf("dmem_req_o[%0d].valid is unknown", p));
      end
      if ($isunknown({awready, wready, bvalid, arready, rvalid})) begin
        error($sformatf(
              "AXI outputs unknown: awready %b wready %b bvalid %b arready %b rvalid %b",
              awready,
              wready,
              bvalid,
              arready,
              rvalid
              ));
      end
      if (errors + u_dmem.errors > 20) begin
        $display("GATE FAIL");
        $finish;
      end
    end
  end

  // instruction memory, answered two cycles after the request, as tb_imem
  logic [31:0] imem_words[ImemWords];
  imem_rsp_t imem_stage[2];

  always @(negedge clk) begin
    imem_rsp = rst_n ? imem_stage[1] : '0;
  end

  always @(sample) begin
    imem_rsp_t answer;
    answer = '0;
    if (rst_n && imem_req.valid === 1'b1) begin
      answer.valid = 1'b1;
      answer.data  = {$urandom, $urandom, $urandom, $urandom};
      fetch_requests++;
      if ($isunknown(imem_req.addr) || $isunknown(imem_req.tid)) begin
        error($sformatf(
              "fetch request with unknown fields: tid %b addr %h", imem_req.tid, imem_req.addr));
        answer.code = RSP_ERROR;
      end else if (imem_req.addr >= ImemBytes) begin
        answer.code = RSP_ERROR;
        fetch_errors++;
      end else if (inject_threads[imem_req.tid] && chance(iretry_pct)) begin
        answer.code = RSP_RETRY;
        fetch_retries++;
      end else begin
        answer.code = RSP_OK;
        answer.data = {
          imem_words[imem_req.addr[15:2]+3],
          imem_words[imem_req.addr[15:2]+2],
          imem_words[imem_req.addr[15:2]+1],
          imem_words[imem_req.addr[15:2]]
        };
      end
    end
    imem_stage[1] = rst_n ? imem_stage[0] : '0;
    imem_stage[0] = answer;
  end

  // AXI master, a transfer completes at the rising edge after a sample that
  // sees valid and ready
  task automatic axi_write(input logic [AxiAddrW-1:0] addr, input logic [31:0] data);
    int unsigned wait_cycles;
    bit address_done;
    bit data_done;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    wvalid = 1'b1;
    wdata = data;
    wstrb = 4'hf;
    address_done = 1'b0;
    data_done = 1'b0;
    wait_cycles = 0;
    while (!(address_done && data_done)) begin
      @(sample);
      if (awvalid && awready === 1'b1) address_done = 1'b1;
      if (wvalid && wready === 1'b1) data_done = 1'b1;
      @(negedge clk);
      if (address_done) awvalid = 1'b0;
      if (data_done) wvalid = 1'b0;
      wait_cycles++;
      if (wait_cycles > AxiTimeout) begin
        error($sformatf("AXI write of %03h hangs", addr));
        hung = 1'b1;
        return;
      end
    end
    bready = 1'b1;
    forever begin
      @(sample);
      if (bvalid === 1'b1) break;
      wait_cycles++;
      if (wait_cycles > AxiTimeout) begin
        error($sformatf("AXI write response of %03h hangs", addr));
        hung = 1'b1;
        return;
      end
    end
    if (bresp !== 2'd0) error($sformatf("AXI write of %03h answers %0d", addr, bresp));
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [AxiAddrW-1:0] addr, output logic [31:0] data);
    int unsigned wait_cycles;
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    wait_cycles = 0;
    forever begin
      @(sample);
      if (arready === 1'b1) break;
      wait_cycles++;
      if (wait_cycles > AxiTimeout) begin
        error($sformatf("AXI read of %03h hangs", addr));
        hung = 1'b1;
        data = 'x;
        return;
      end
    end
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    forever begin
      @(sample);
      if (rvalid === 1'b1) break;
      wait_cycles++;
      if (wait_cycles > AxiTimeout) begin
        error($sformatf("AXI read data of %03h hangs", addr));
        hung = 1'b1;
        data = 'x;
        return;
      end
    end
    data = rdata;
    if (rresp !== 2'd0) error($sformatf("AXI read of %03h answers %0d", addr, rresp));
    @(negedge clk);
    rready = 1'b0;
  endtask

  function automatic logic [AxiAddrW-1:0] thread_reg(input int tid,
                                                     input logic [AxiAddrW-1:0] offset);
    return ThreadBase + AxiAddrW'(tid * 'h200) + offset;
  endfunction

  task automatic wait_state(input int tid, input logic [1:0] state);
    logic [31:0] value;
    do begin
      axi_read(thread_reg(tid, ThreadState), value);
      if (hung) return;
      repeat (8) @(posedge clk);
    end while (value[1:0] !== state);
  endtask

  // image
  string dir;
  string out_name;
  string reads_name;
  integer mode = 0;
  bit started[MaxThreads];
  logic [31:0] start_pc[MaxThreads];

  task automatic load_image();
    integer file;
    integer tid;
    logic [31:0] addr;
    for (int i = 0; i < ImemWords; i++) imem_words[i] = 32'h0;
    $readmemh({dir, "/imem.hex"}, imem_words);
    u_dmem.clear();
    u_dmem.load({dir, "/dmem.txt"});
    file = $fopen({dir, "/threads.txt"}, "r");
    if (file == 0) begin
      error("no threads.txt");
      return;
    end
    while ($fscanf(
        file, "%d %h\n", tid, addr
    ) == 2) begin
      started[tid]  = 1'b1;
      start_pc[tid] = addr;
    end
    $fclose(file);
  endtask

  // halt every started thread and read its PC and the registers listed in
  // the read file, one "tid offset name" a line
  task automatic read_registers();
    integer file;
    integer tid;
    logic [AxiAddrW-1:0] offset;
    string name;
    logic [31:0] value;
    for (int t = 0; t < MaxThreads; t++) begin
      if (!started[t] || hung) continue;
      axi_write(thread_reg(t, ThreadCtrl), CtrlHalt);
      wait_state(t, StateHalted);
      axi_read(thread_reg(t, ThreadPc), value);
      $fdisplay(out_file, "T%0d pc=%08h", t, value);
    end
    file = $fopen(reads_name, "r");
    if (file == 0) begin
      error("no read file");
      return;
    end
    while (!hung && $fscanf(
        file, "%d %h %s\n", tid, offset, name
    ) == 3) begin
      axi_read(thread_reg(tid, offset), value);
      $fdisplay(out_file, "T%0d %0s=%08h", tid, name, value);
    end
    $fclose(file);
  endtask

  initial begin
    rst_n = 1'b0;
    irq = '0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    foreach (started[t]) started[t] = 1'b0;

    if (!$value$plusargs(
            "dir=%s", dir
        ) || !$value$plusargs(
            "out=%s", out_name
        ) || !$value$plusargs(
            "reads=%s", reads_name
        )) begin
      $display("GATE FAIL +dir, +out and +reads are required");
      $finish;
    end
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("dretry=%d", dretry_pct));
    void'($value$plusargs("iretry=%d", iretry_pct));
    void'($value$plusargs("swake=%d", swake_pct));
    void'($value$plusargs("inject_threads=%h", inject_threads));
    if (dretry_pct > 100 || iretry_pct > 100 || swake_pct > 100) begin
      $display("GATE FAIL a percentage is above 100");
      $finish;
    end
    void'($urandom(seed));
    u_dmem.retry_pct = dretry_pct;
    u_dmem.spurious_pct = swake_pct;
    u_dmem.inject_mask = MaxThreads'(inject_threads);
    out_file = $fopen(out_name, "w");
    load_image();

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("GATE INFO reset released at cycle %0d", cycle);

    // start the threads of the image
    axi_write(RegSched, 32'(mode));
    for (int t = 0; t < MaxThreads; t++) begin
      if (!started[t]) continue;
      axi_write(thread_reg(t, ThreadPc), start_pc[t]);
      axi_write(thread_reg(t, ThreadCtrl), CtrlStart);
    end
    for (int t = 0; t < MaxThreads; t++) begin
      if (!started[t]) continue;
      wait_state(t, StateWaiting);
      $display("GATE INFO T%0d waits at cycle %0d", t, cycle);
    end

    // results through the debug window and the memory
    read_registers();
    u_dmem.dump(out_file);
    $fclose(out_file);
    $display("GATE INFO finished at cycle %0d", cycle);
    $display("GATE INFO fetch requests=%0d retries=%0d errors=%0d", fetch_requests, fetch_retries,
             fetch_errors);
    $display("GATE INFO dmem requests=%0d bank_retries=%0d lock_retries=%0d l2_misses=%0d",
             u_dmem.stat_requests, u_dmem.stat_bank_retries, u_dmem.stat_lock_retries,
             u_dmem.stat_l2_misses);
    $display("GATE INFO dmem random_retries=%0d held_writes=%0d errors=%0d merged_reads=%0d",
             u_dmem.stat_random_retries, u_dmem.stat_held_writes, u_dmem.stat_errors,
             u_dmem.stat_merged_reads);
    $display("GATE INFO dmem locks=%0d unlocks=%0d wakes=%0d spurious_wakes=%0d", u_dmem.stat_locks,
             u_dmem.stat_unlocks, u_dmem.stat_wakes, u_dmem.stat_spurious_wakes);
    $display("GATE INFO dmem l2_miss_threads=%h lock_retry_threads=%h", u_dmem.l2_miss_threads,
             u_dmem.lock_retry_threads);
    if (errors + u_dmem.errors == 0) $display("GATE PASS cycles=%0d", cycle);
    else $display("GATE FAIL");
    $finish;
  end

endmodule
