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
  localparam logic [AxiAddrW-1:0] RegIrqEnable = 'h100;
  localparam logic [AxiAddrW-1:0] RegIrqCfg = 'h180;
  localparam logic [AxiAddrW-1:0] ThreadBase = 'h400;
  localparam logic [AxiAddrW-1:0] ThreadCtrl = 'h000;
  localparam logic [AxiAddrW-1:0] ThreadState = 'h004;
  localparam logic [AxiAddrW-1:0] ThreadPc = 'h008;
  localparam logic [AxiAddrW-1:0] ThreadGpr = 'h080;
  localparam logic [AxiAddrW-1:0] ThreadCr = 'h100;
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlHalt = 32'h2;
  localparam logic [31:0] CtrlStep = 32'h8;
  localparam logic [31:0] SchedResvEn = 32'h2;
  localparam logic [1:0] StateHalted = 2'd0;
  localparam logic [1:0] StateWaiting = 2'd2;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned WindowCrs = 19;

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
  string irq_name = "";
  string debug_writes_name = "";
  string dlog_name = "";
  integer mode = 0;
  integer resv = -1;
  integer step_thread = -1;
  integer step_count = 0;
  integer debug_thread = -1;
  logic [31:0] sched_value;
  bit started[MaxThreads];
  logic [31:0] start_pc[MaxThreads];

  // interrupt pulses of the irq key, one item per line as in tb_irq_gen but
  // without jitter. The trace is not built in the netlist, so a pulse ends
  // at its width or in the cycle after its thread sends a data request to
  // the entry mark, an address that only the handler touches.
  int irq_items = 0;
  int unsigned item_line[NumIrq];
  int unsigned item_thread[NumIrq];
  int unsigned item_prio[NumIrq];
  longint item_start[NumIrq];
  longint item_count[NumIrq];
  longint item_period[NumIrq];
  longint item_width[NumIrq];
  longint pulse_index[NumIrq];
  longint pulse_rise[NumIrq];
  longint pulse_end[NumIrq];
  longint run_start = -1;
  logic [31:0] entry_mark = '1;
  bit mark_set = 1'b0;
  logic [MaxThreads-1:0] marked = '0;
  logic [NumIrq-1:0] irq_prev = '0;
  int unsigned irq_rises = 0;
  int unsigned irq_marks = 0;
  int unsigned irq_drops = 0;

  task automatic load_irq(input string path);
    integer file;
    integer fields[7];
    file = $fopen(path, "r");
    if (file == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6]
    ) == 7) begin
      if (irq_items >= NumIrq || fields[0] < 0 || fields[0] >= NumIrq || fields[1] < 0 ||
          fields[1] >= MaxThreads || fields[2] < 0 || fields[2] > 15 || fields[4] < 1 ||
          fields[6] < 1 || fields[6] >= fields[5]) begin
        error($sformatf("irq item %0d out of range", irq_items));
      end else begin
        item_line[irq_items]   = fields[0];
        item_thread[irq_items] = fields[1];
        item_prio[irq_items]   = fields[2];
        item_start[irq_items]  = fields[3];
        item_count[irq_items]  = fields[4];
        item_period[irq_items] = fields[5];
        item_width[irq_items]  = fields[6];
        pulse_index[irq_items] = 0;
        pulse_rise[irq_items]  = fields[3];
        pulse_end[irq_items]   = fields[3] + fields[6];
        irq_items++;
      end
    end
    if (!$feof(file)) error($sformatf("unreadable line in %s", path));
    $fclose(file);
  endtask

  function automatic longint irq_last_end();
    longint last;
    longint item_last;
    last = 0;
    for (int k = 0; k < irq_items; k++) begin
      item_last = item_start[k] + (item_count[k] - 1) * item_period[k] + item_width[k];
      if (item_last > last) last = item_last;
    end
    return last;
  endfunction

  task automatic configure_irq();
    logic [31:0] enable;
    enable = '0;
    for (int k = 0; k < irq_items; k++) begin
      axi_write(RegIrqCfg + AxiAddrW'(4 * item_line[k]), 32'(item_thread[k] | (item_prio[k] << 4)));
      enable[item_line[k]] = 1'b1;
    end
    if (irq_items > 0) axi_write(RegIrqEnable, enable);
  endtask

  // lines change at the falling edge, with the other inputs
  always @(negedge clk) begin
    logic [NumIrq-1:0] lines;
    longint now;
    lines = '0;
    if (rst_n && run_start >= 0) begin
      now = longint'(cycle) - run_start;
      for (int k = 0; k < irq_items; k++) begin
        if (pulse_index[k] >= item_count[k]) continue;
        if (marked[item_thread[k]] && now > pulse_rise[k] && now < pulse_end[k]) begin
          pulse_end[k] = now;
          irq_drops++;
        end
        if (now >= pulse_end[k]) begin
          pulse_index[k] = pulse_index[k] + 1;
          pulse_rise[k]  = item_start[k] + pulse_index[k] * item_period[k];
          pulse_end[k]   = pulse_rise[k] + item_width[k];
          if (pulse_index[k] >= item_count[k]) continue;
        end
        if (now >= pulse_rise[k]) lines[item_line[k]] = 1'b1;
      end
      marked = '0;
    end
    irq_rises += $countones(lines & ~irq_prev);
    irq_prev = lines;
    irq = lines;
  end

  always @(sample) begin
    if (rst_n && mark_set) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (dmem_req[p].valid === 1'b1 && dmem_req[p].addr === entry_mark) begin
          marked[dmem_req[p].tid] = 1'b1;
          irq_marks++;
        end
      end
    end
  end

  // registers of a thread listed in the read file, printed with a tag
  task automatic read_listed(input int thread, input string tag, input string detail);
    integer file;
    integer tid;
    logic [AxiAddrW-1:0] offset;
    string name;
    logic [31:0] value;
    file = $fopen(reads_name, "r");
    if (file == 0) begin
      error("no read file");
      return;
    end
    while (!hung && $fscanf(
        file, "%d %h %s\n", tid, offset, name
    ) == 3) begin
      if (tid != thread) continue;
      axi_read(thread_reg(tid, offset), value);
      $display("GATE %0s T%0d %0s%0s=%08h", tag, tid, detail, name, value);
    end
    $fclose(file);
  endtask

  // Single steps before the start. The trace is not built, so a step is
  // complete when STATE reads HALTED and PC has left the packet. PC answers
  // SLVERR while the thread runs, so it is read only once HALTED.
  task automatic step_packets(input int tid, input int unsigned count);
    logic [31:0] state;
    logic [31:0] pc;
    logic [31:0] last_pc;
    longint limit;
    last_pc = start_pc[tid];
    for (int unsigned i = 1; i <= count && !hung; i++) begin
      axi_write(thread_reg(tid, ThreadCtrl), CtrlStep);
      limit = longint'(cycle) + SettleCycles;
      do begin
        pc = last_pc;
        axi_read(thread_reg(tid, ThreadState), state);
        if (state[1:0] === StateHalted) axi_read(thread_reg(tid, ThreadPc), pc);
      end while (!hung && (state[1:0] !== StateHalted || pc === last_pc) &&
                 longint'(cycle) < limit);
      if (state[1:0] !== StateHalted || pc === last_pc) begin
        error(
            $sformatf(
            "step %0d of T%0d: STATE %08h PC %08h after %0d cycles", i, tid, state, pc, SettleCycles
            ));
        return;
      end
      $display("GATE STEP T%0d n=%0d pc=%08h", tid, i, pc);
      read_listed(tid, "STEP", $sformatf("n=%0d ", i));
      last_pc = pc;
    end
    $display("GATE INFO stepped T%0d %0d packets", tid, count);
  endtask

  // the register window of a thread halted at its wait, then the writes of
  // the debug write file, each read back, and the start
  task automatic debug_access(input int tid);
    integer file;
    logic [AxiAddrW-1:0] offset;
    logic [31:0] data;
    logic [31:0] value;
    wait_state(tid, StateWaiting);
    axi_write(thread_reg(tid, ThreadCtrl), CtrlHalt);
    wait_state(tid, StateHalted);
    if (hung) return;
    repeat (8) @(posedge clk);
    axi_read(thread_reg(tid, ThreadPc), value);
    $display("GATE DEBUG T%0d pc=%08h", tid, value);
    for (int n = 0; n < 32; n++) begin
      axi_read(thread_reg(tid, ThreadGpr + AxiAddrW'(4 * n)), value);
      $display("GATE DEBUG T%0d r%0d=%08h", tid, n, value);
    end
    for (int n = 0; n < WindowCrs; n++) begin
      if (n == CR_PC) continue;
      axi_read(thread_reg(tid, ThreadCr + AxiAddrW'(4 * n)), value);
      $display("GATE DEBUG T%0d c%0d=%08h", tid, n, value);
    end
    if (debug_writes_name != "") begin
      file = $fopen(debug_writes_name, "r");
      if (file == 0) begin
        error("no debug write file");
        return;
      end
      while (!hung && $fscanf(
          file, "%h %h\n", offset, data
      ) == 2) begin
        axi_write(thread_reg(tid, offset), data);
        axi_read(thread_reg(tid, offset), value);
        if (value !== data) begin
          error($sformatf(
                "T%0d window %03h reads %08h after the write of %08h", tid, offset, value, data));
        end
      end
      $fclose(file);
    end
    axi_write(thread_reg(tid, ThreadCtrl), CtrlStart);
    $display("GATE INFO debug T%0d restarted", tid);
  endtask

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
    void'($value$plusargs("resv=%d", resv));
    void'($value$plusargs("irq=%s", irq_name));
    void'($value$plusargs("step_thread=%d", step_thread));
    void'($value$plusargs("step_count=%d", step_count));
    void'($value$plusargs("debug=%d", debug_thread));
    void'($value$plusargs("debug_writes=%s", debug_writes_name));
    void'($value$plusargs("dlog=%s", dlog_name));
    if ($value$plusargs("entry_mark=%h", entry_mark)) mark_set = 1'b1;
    if (dretry_pct > 100 || iretry_pct > 100 || swake_pct > 100) begin
      $display("GATE FAIL a percentage is above 100");
      $finish;
    end
    void'($urandom(seed));
    u_dmem.retry_pct = dretry_pct;
    u_dmem.spurious_pct = swake_pct;
    u_dmem.inject_mask = MaxThreads'(inject_threads);
    out_file = $fopen(out_name, "w");
    if (dlog_name != "") u_dmem.log_file = $fopen(dlog_name, "w");
    load_image();
    if (irq_name != "") load_irq(irq_name);
    sched_value = 32'(mode);
    if (resv >= 0) sched_value = sched_value | SchedResvEn | (32'(resv) << 2);

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("GATE INFO reset released at cycle %0d", cycle);

    // start the threads of the image, cycle 0 of the pulses being that of
    // the SCHED write
    run_start = cycle;
    axi_write(RegSched, sched_value);
    configure_irq();
    for (int t = 0; t < MaxThreads; t++) begin
      if (!started[t]) continue;
      axi_write(thread_reg(t, ThreadPc), start_pc[t]);
      if (t == step_thread) step_packets(t, step_count);
      axi_write(thread_reg(t, ThreadCtrl), CtrlStart);
    end
    if (debug_thread >= 0 && !hung) debug_access(debug_thread);

    // every thread waiting after the last pulse
    while (irq_items > 0 && longint'(cycle) - run_start <= irq_last_end()) @(posedge clk);
    begin : poll_waiting
      bit all_waiting;
      bit seen[MaxThreads];
      logic [31:0] value;
      foreach (seen[t]) seen[t] = 1'b0;
      do begin
        all_waiting = 1'b1;
        for (int t = 0; t < MaxThreads; t++) begin
          if (!started[t] || hung) continue;
          axi_read(thread_reg(t, ThreadState), value);
          if (value[1:0] !== StateWaiting) begin
            all_waiting = 1'b0;
          end else if (!seen[t]) begin
            seen[t] = 1'b1;
            $display("GATE INFO T%0d waits at cycle %0d", t, cycle);
          end
        end
        if (!all_waiting) repeat (8) @(posedge clk);
      end while (!all_waiting && !hung);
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
    $display("GATE INFO irq items=%0d rises=%0d mark_requests=%0d drops=%0d", irq_items, irq_rises,
             irq_marks, irq_drops);
    if (u_dmem.log_file != 0) $fclose(u_dmem.log_file);
    if (errors + u_dmem.errors == 0) $display("GATE PASS cycles=%0d", cycle);
    else $display("GATE FAIL");
    $finish;
  end

endmodule
