module tb_ctl
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4,
  parameter int unsigned NUM_GPRS = 32
);

  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;
  localparam logic [1:0] RespDecerr = 2'd3;
  localparam int unsigned Timeout = 200;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;

  logic                          awvalid = 1'b0;
  logic                          awready;
  logic [AxiAddrW-1:0]           awaddr = '0;
  logic                          wvalid = 1'b0;
  logic                          wready;
  logic [31:0]                   wdata = '0;
  logic [3:0]                    wstrb = '0;
  logic                          bvalid;
  logic                          bready = 1'b0;
  logic [1:0]                    bresp;
  logic                          arvalid = 1'b0;
  logic                          arready;
  logic [AxiAddrW-1:0]           araddr = '0;
  logic                          rvalid;
  logic                          rready = 1'b0;
  logic [31:0]                   rdata;
  logic [1:0]                    rresp;

  logic [NumIrq-1:0]             irq = '0;
  irq_req_t [MaxThreads-1:0]     irq_req;
  logic     [MaxThreads-1:0]     irq_next;
  dbg_req_t                      dbg_req;
  dbg_rsp_t                      dbg_rsp = '0;
  run_ctl_t                      run_ctl;
  sched_cfg_t                    sched_cfg;
  thread_state_e [MaxThreads-1:0] state = {MaxThreads{TS_HALTED}};
  logic [MaxThreads-1:0][31:0]   pc = '0;
  logic                          pc_wr_valid;
  tid_t                          pc_wr_tid;
  logic [31:0]                   pc_wr_data;
  logic                          sched_wr_valid = 1'b0;
  logic [31:0]                   sched_wr_data = '0;

  int unsigned                   errors = 0;

  // performance events
  logic                          perf_issue = 1'b0;
  tid_t                          perf_issue_tid = '0;
  logic                          perf_empty = 1'b0;
  logic                          perf_park = 1'b0;
  logic [1:0][3:0]               perf_macs = '0;
  logic                          perf_macs_commit = 1'b0;
  int unsigned                   checks = 0;

  eel_ctl #(
    .NUM_THREADS(NUM_THREADS),
    .NUM_GPRS(NUM_GPRS)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .s_axi_awvalid_i(awvalid),
    .s_axi_awready_o(awready),
    .s_axi_awaddr_i(awaddr),
    .s_axi_wvalid_i(wvalid),
    .s_axi_wready_o(wready),
    .s_axi_wdata_i(wdata),
    .s_axi_wstrb_i(wstrb),
    .s_axi_bvalid_o(bvalid),
    .s_axi_bready_i(bready),
    .s_axi_bresp_o(bresp),
    .s_axi_arvalid_i(arvalid),
    .s_axi_arready_o(arready),
    .s_axi_araddr_i(araddr),
    .s_axi_rvalid_o(rvalid),
    .s_axi_rready_i(rready),
    .s_axi_rdata_o(rdata),
    .s_axi_rresp_o(rresp),
    .irq_i(irq),
    .irq_req_o(irq_req),
    .irq_next_o(irq_next),
    .dbg_req_o(dbg_req),
    .dbg_rsp_i(dbg_rsp),
    .run_ctl_o(run_ctl),
    .sched_cfg_o(sched_cfg),
    .sched_wr_valid_i(sched_wr_valid),
    .sched_wr_data_i(sched_wr_data),
    .state_i(state),
    .pc_wr_valid_o(pc_wr_valid),
    .pc_wr_tid_o(pc_wr_tid),
    .pc_wr_data_o(pc_wr_data),
    .pc_i(pc),
    .perf_issue_i(perf_issue),
    .perf_issue_tid_i(perf_issue_tid),
    .perf_empty_i(perf_empty),
    .perf_park_i(perf_park),
    .perf_macs_i(perf_macs),
    .perf_macs_commit_i(perf_macs_commit)
  );

  always #5 clk = ~clk;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endfunction

  // AXI master
  task automatic axi_write(input logic [AxiAddrW-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    int unsigned waited;
    bit          aw_done;
    bit          w_done;

    repeat ($urandom_range(0, 2)) @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    aw_done = 0;
    w_done = 0;
    waited = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (++waited > Timeout) begin
        fail($sformatf("write %03h not accepted", addr));
        return;
      end
    end
    bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > Timeout) begin
        fail($sformatf("write %03h has no response", addr));
        return;
      end
    end while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [AxiAddrW-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned waited;

    repeat ($urandom_range(0, 2)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > Timeout) begin
        fail($sformatf("read %03h not accepted", addr));
        return;
      end
    end while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > Timeout) begin
        fail($sformatf("read %03h has no response", addr));
        return;
      end
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic expect_write(input logic [AxiAddrW-1:0] addr, input logic [31:0] data,
                              input logic [1:0] want);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    checks++;
    if (resp !== want) fail($sformatf("write %03h answered %0d, expected %0d", addr, resp, want));
  endtask

  task automatic expect_read(input logic [AxiAddrW-1:0] addr, input logic [31:0] want_data,
                             input logic [1:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    checks++;
    if (resp !== want) begin
      fail($sformatf("read %03h answered %0d, expected %0d", addr, resp, want));
    end else if (want == RespOkay && data !== want_data) begin
      fail($sformatf("read %03h gave %08h, expected %08h", addr, data, want_data));
    end
  endtask

  // routing model
  logic [NumIrq-1:0] enable_m;
  logic [NumIrq-1:0][1:0] target_m;
  logic [NumIrq-1:0][3:0] prio_m;

  function automatic irq_req_t route(input logic [NumIrq-1:0] lines, input int t);
    irq_req_t best;
    int       best_prio;
    best = '0;
    best_prio = -1;
    if (t >= NUM_THREADS) return best;
    for (int k = 0; k < NumIrq; k++) begin
      if (lines[k] && enable_m[k] && target_m[k] == 2'(t) && int'(prio_m[k]) > best_prio) begin
        best_prio = int'(prio_m[k]);
        best.valid = 1'b1;
        best.line = IrqLineW'(k);
      end
    end
    return best;
  endfunction

  // the request follows the line two cycles later
  logic [NumIrq-1:0] irq_d1 = '0;
  logic [NumIrq-1:0] irq_d2 = '0;
  bit                route_check = 0;
  int unsigned       route_hits = 0;

  always @(posedge clk) begin
    irq_d1 <= irq;
    irq_d2 <= irq_d1;
    if (route_check) begin
      for (int t = 0; t < MaxThreads; t++) begin
        irq_req_t want;
        irq_req_t next;
        want = route(irq_d2, t);
        next = route(irq_d1, t);
        checks++;
        if (irq_next[t] !== next.valid) begin
          fail($sformatf("thread %0d next request %0d, expected %0d", t, irq_next[t], next.valid));
        end
        if (irq_req[t].valid !== want.valid ||
            (want.valid && irq_req[t].line !== want.line)) begin
          fail($sformatf("thread %0d request %0d/%0d, expected %0d/%0d", t, irq_req[t].valid,
                         irq_req[t].line, want.valid, want.line));
        end
        if (want.valid) route_hits++;
      end
    end
  end

  function automatic logic [31:0] cfg_word(input logic [3:0] prio, input logic [1:0] target);
    return (32'(prio) << 4) | 32'(target);
  endfunction

  task automatic configure(input bit dense);
    for (int k = 0; k < NumIrq; k++) begin
      target_m[k] = 2'($urandom_range(0, 3));
      prio_m[k] = dense ? 4'($urandom_range(6, 7)) : 4'($urandom_range(0, 15));
      expect_write(12'h180 + 12'(4 * k), cfg_word(prio_m[k], target_m[k]) | 32'hFFFF_FF0C,
                   RespOkay);
    end
    enable_m = $urandom();
    expect_write(12'h100, enable_m, RespOkay);
    for (int k = 0; k < NumIrq; k++) begin
      expect_read(12'h180 + 12'(4 * k), cfg_word(prio_m[k], target_m[k]), RespOkay);
    end
    expect_read(12'h100, enable_m, RespOkay);
  endtask

  task automatic routing_phase(input bit dense);
    irq <= '0;
    configure(dense);
    repeat (3) @(posedge clk);
    route_check = 1;
    repeat (60) begin
      @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        irq <= $urandom() & $urandom();
      end
    end
    route_check = 0;
    repeat (2) @(posedge clk);
    expect_read(12'h104, irq, RespOkay);
    expect_read(12'h108, irq & enable_m, RespOkay);
  endtask

  // tie on priority goes to the lower line, and masking hides a line
  task automatic directed_routing();
    irq <= '0;
    for (int k = 0; k < NumIrq; k++) begin
      target_m[k] = 2'd0;
      prio_m[k] = 4'd5;
      expect_write(12'h180 + 12'(4 * k), 32'h50, RespOkay);
    end
    enable_m = 32'hFFFF_FFFF;
    expect_write(12'h100, enable_m, RespOkay);
    irq <= 32'h0000_8100;
    repeat (3) @(posedge clk);
    checks++;
    if (!irq_req[0].valid || irq_req[0].line != 5'd8) fail("tie not given to line 8");
    enable_m[8] = 1'b0;
    expect_write(12'h100, enable_m, RespOkay);
    repeat (3) @(posedge clk);
    checks++;
    if (!irq_req[0].valid || irq_req[0].line != 5'd15) fail("masked line 8 still routed");
    prio_m[20] = 4'd15;
    expect_write(12'h180 + 12'(4 * 20), 32'hF0, RespOkay);
    irq <= 32'h0010_8100;
    repeat (3) @(posedge clk);
    checks++;
    if (!irq_req[0].valid || irq_req[0].line != 5'd20) fail("priority 15 on line 20 lost");
    expect_read(12'h104, 32'h0010_8100, RespOkay);
    expect_read(12'h108, 32'h0010_8000, RespOkay);
    irq <= '0;
    repeat (3) @(posedge clk);
    checks++;
    if (irq_req[0].valid) fail("request stayed after the line dropped");
    expect_read(12'h108, '0, RespOkay);

    // read-only registers and strobes
    expect_write(12'h104, 32'h1, RespSlverr);
    expect_write(12'h108, 32'h1, RespSlverr);
    expect_read(12'h10C, '0, RespDecerr);
    begin
      logic [1:0] resp;
      axi_write(12'h100, 32'h0, 4'h3, resp);
      checks++;
      if (resp != RespSlverr) fail("partial strobe accepted");
      expect_read(12'h100, enable_m, RespOkay);
    end
    expect_read(12'h000, CoreId, RespOkay);
  endtask

  // debug responder
  logic [31:0] dbg_value;
  int unsigned dbg_reads = 0;
  int unsigned dbg_writes = 0;
  dbg_req_t    dbg_seen;
  bit          dbg_expect = 0;

  // registers that a debug write has set, keyed by {tid, cr, num}
  logic [31:0] dbg_regs[bit [7:0]];

  function automatic logic [31:0] window_value(input tid_t tid, input logic cr,
                                               input logic [4:0] num);
    if (dbg_regs.exists({tid, cr, num})) return dbg_regs[{tid, cr, num}];
    return {8'hD0 | 8'(tid), 7'd0, cr, 11'd0, num};
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      dbg_rsp <= '0;
      if (dbg_req.valid && rst_n) begin
        if (!dbg_expect) fail("debug micro-op requested unexpectedly");
        if (state[dbg_req.tid] != TS_HALTED)
          fail($sformatf("debug micro-op for thread %0d, which is not halted", dbg_req.tid));
        dbg_seen = dbg_req;
        repeat ($urandom_range(2, 12)) @(posedge clk);
        // the other channel may still hold the response of an earlier transfer
        checks++;
        if (dbg_req.write ? bvalid : rvalid) fail("response given before the micro-op finished");
        dbg_rsp.valid <= 1'b1;
        dbg_rsp.data  <= dbg_req.write ? 32'hBAD0_BAD0 :
                         window_value(dbg_req.tid, dbg_req.cr, dbg_req.num);
        if (dbg_req.write) begin
          dbg_regs[{dbg_req.tid, dbg_req.cr, dbg_req.num}] = dbg_req.data;
          dbg_writes++;
        end else begin
          dbg_reads++;
        end
        @(posedge clk);
        dbg_rsp <= '0;
      end
    end
  end

  task automatic debug_window();
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [AxiAddrW-1:0] block;
      block = 12'h400 + 12'(t * 12'h200);
      pc[t] = 32'h1000 + 32'(t * 16);

      // not halted
      state[t] = TS_RUNNING;
      expect_read(block + 12'h080 + 12'h4, '0, RespSlverr);
      expect_write(block + 12'h100 + 12'h4 * 12'(CR_STATUS), 32'h1, RespSlverr);
      expect_read(block + 12'h008, '0, RespSlverr);
      state[t] = TS_HALTED;

      // reads and writes of registers through the micro-op
      dbg_expect = 1;
      for (int n = 0; n < 4; n++) begin
        int unsigned num;
        num = $urandom_range(0, NUM_GPRS - 1);
        expect_read(block + 12'h080 + 12'(4 * num), window_value(tid_t'(t), 1'b0, 5'(num)),
                    RespOkay);
        checks++;
        if (dbg_seen.tid != tid_t'(t) || dbg_seen.cr || dbg_seen.write || dbg_seen.num != 5'(num))
          fail("read micro-op fields");
        expect_write(block + 12'h080 + 12'(4 * num), 32'h5A00_0000 + num, RespOkay);
        checks++;
        if (dbg_seen.tid != tid_t'(t) || dbg_seen.cr || !dbg_seen.write ||
            dbg_seen.num != 5'(num) || dbg_seen.data != 32'h5A00_0000 + num)
          fail("write micro-op fields");
      end
      expect_read(block + 12'h100 + 12'h4 * 12'(CR_CAUSE),
                  window_value(tid_t'(t), 1'b1, 5'(CR_CAUSE)), RespOkay);
      expect_write(block + 12'h100 + 12'h4 * 12'(CR_EVB), 32'h2000, RespOkay);
      checks++;
      if (!dbg_seen.cr || !dbg_seen.write || dbg_seen.num != 5'(CR_EVB)) fail("cr write fields");
      dbg_expect = 0;

      // answered without a micro-op
      expect_read(block + 12'h100 + 12'h4 * 12'(CR_PC), pc[t], RespOkay);
      expect_write(block + 12'h100 + 12'h4 * 12'(CR_PC), 32'h0, RespSlverr);
      expect_write(block + 12'h100 + 12'h4 * 12'(CR_TID), 32'h0, RespSlverr);
      expect_read(block + 12'h100 + 12'h4 * 12'd19, '0, RespDecerr);
      expect_read(block + 12'h100 + 12'h4 * 12'd31, '0, RespDecerr);
      if (NUM_GPRS < 32) begin
        expect_read(block + 12'h080 + 12'(4 * NUM_GPRS), '0, RespDecerr);
      end
      expect_read(block + 12'h008, pc[t], RespOkay);

      // write-only control
      expect_read(block, '0, RespOkay);
    end
    if (NUM_THREADS < MaxThreads) begin
      expect_read(12'h400 + 12'(NUM_THREADS * 12'h200) + 12'h080, '0, RespDecerr);
    end
  endtask

  // counters against a model of the events driven
  task automatic perf_counters();
    logic [31:0] issued[MaxThreads];
    logic [31:0] empty;
    logic [31:0] parks;
    logic [31:0] macs;
    logic [1:0][3:0] last_macs;
    logic [31:0] data;
    logic [1:0] resp;

    expect_write(12'h02C, 32'h1, RespOkay);
    for (int t = 0; t < MaxThreads; t++) issued[t] = '0;
    empty = '0;
    parks = '0;
    macs = '0;
    // the commit strobe comes one cycle after W, with the multiply counts of W
    last_macs = perf_macs;
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(posedge clk);
      perf_issue       <= 1'($urandom_range(0, 1));
      perf_issue_tid   <= tid_t'($urandom_range(0, NUM_THREADS - 1));
      perf_empty       <= 1'($urandom_range(0, 1));
      perf_park        <= ($urandom_range(0, 7) == 0);
      perf_macs[0]     <= 4'($urandom_range(0, 4));
      perf_macs[1]     <= 4'($urandom_range(0, 4));
      perf_macs_commit <= 1'($urandom_range(0, 1));
      #1;
      if (perf_issue) issued[perf_issue_tid]++;
      if (perf_empty) empty++;
      if (perf_park) parks++;
      if (perf_macs_commit) macs += 32'(last_macs[0]) + 32'(last_macs[1]);
      last_macs = perf_macs;
    end
    @(posedge clk);
    perf_issue <= 1'b0;
    perf_empty <= 1'b0;
    perf_park <= 1'b0;
    perf_macs_commit <= 1'b0;
    repeat (2) @(posedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_read(12'h010 + 12'(4 * t), issued[t], RespOkay);
    end
    expect_read(12'h024, empty, RespOkay);
    expect_read(12'h028, parks, RespOkay);
    expect_read(12'h020, macs, RespOkay);
    checks += 3 + NUM_THREADS;
    if (empty == 0 || parks == 0 || macs == 0) fail("performance events were not driven");

    expect_write(12'h02C, 32'h1, RespOkay);
    expect_read(12'h024, '0, RespOkay);
    expect_read(12'h020, '0, RespOkay);

    // PERF_CLEAR is a mapped register, so a read of it is not answered DECERR
    axi_read(12'h02C, data, resp);
    checks++;
    if (resp !== RespOkay) fail($sformatf("read of PERF_CLEAR answered %0d", resp));
  endtask

  // pc writes of halted threads reach the core with their thread and value
  // a tfrcr to SCHED from the core sets the scheduling register like an AXI write
  task automatic sched_writes();
    logic [3:0] bits;
    for (int i = 0; i < 8; i++) begin
      bits = 4'($urandom);
      @(posedge clk);
      sched_wr_valid <= 1'b1;
      sched_wr_data  <= {28'($urandom), bits};
      @(posedge clk);
      sched_wr_valid <= 1'b0;
      sched_wr_data  <= $urandom;
      @(posedge clk);
      #1;
      if (sched_cfg.dynamic !== bits[0] || sched_cfg.resv_en !== bits[1]
          || sched_cfg.resv_tid !== bits[3:2]) begin
        fail($sformatf("sched_cfg_o %b after a core write of %b", sched_cfg, bits));
      end
      expect_read(12'h004, {28'b0, bits}, RespOkay);
      checks += 2;
    end
  endtask

  // window accesses right behind a start or step
  // The thread state follows run_ctl one cycle late, as in eel_sched. A window
  // read taken in the cycle after the start or step would wait for a micro-op
  // that the running thread is never granted, so it must be refused.
  bit          follow_run = 0;
  int unsigned cycle = 0;
  int unsigned run_cycle = 0;
  int unsigned race_hits = 0;

  // With follow_halt the thread state and halt behave as in eel_sched.
  // halt_model stands for the halt of the scheduler, which ends in the cycle
  // that the state turns HALTED.
  bit                    follow_halt = 0;
  logic [MaxThreads-1:0] halt_model = '0;
  int unsigned           halt_wait[MaxThreads];
  int unsigned           halted_cycle[MaxThreads];
  int unsigned           pending_reads = 0;
  int unsigned           halted_reads = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (awvalid && awready && awaddr[8:0] == 9'h000 && (wdata[0] || wdata[3])) begin
      run_cycle <= cycle;
    end
    if (follow_run && arvalid && arready && cycle == run_cycle + 1) begin
      race_hits <= race_hits + 1;
    end
    if (follow_run) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (run_ctl.start[t] || run_ctl.step[t]) state[t] <= TS_RUNNING;
      end
    end
    if (follow_halt) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (state[t] == TS_HALTED) begin
          if (run_ctl.start[t]) state[t] <= TS_RUNNING;
        end else if (halt_model[t]) begin
          if (halt_wait[t] == 0) begin
            state[t]        <= TS_HALTED;
            halt_model[t]   <= 1'b0;
            halted_cycle[t] <= cycle + 1;
          end else begin
            halt_wait[t] <= halt_wait[t] - 1;
          end
        end else if (run_ctl.halt[t]) begin
          halt_model[t] <= 1'b1;
          halt_wait[t]  <= $urandom_range(0, 5);
        end
      end
    end
  end

  task automatic start_race();
    follow_run = 1;
    dbg_expect = 1;
    for (int gap = 0; gap < 6; gap++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int kind = 0; kind < 2; kind++) begin
          logic [AxiAddrW-1:0] block;
          block = 12'h400 + 12'(t * 12'h200);
          state[t] = TS_HALTED;
          @(posedge clk);
          fork
            begin
              logic [1:0] resp;
              axi_write(block, kind == 0 ? 32'h1 : 32'h8, 4'hF, resp);
              checks++;
              if (resp !== RespOkay) fail($sformatf("start or step of thread %0d refused", t));
            end
            begin
              logic [31:0] data;
              logic [ 1:0] resp;
              repeat (gap) @(posedge clk);
              axi_read(block + 12'h080 + 12'h4 * 12'd3, data, resp);
              checks++;
              if (resp == RespOkay && data !== window_value(tid_t'(t), 1'b0, 5'd3)) begin
                fail($sformatf("window read of thread %0d gave %08h", t, data));
              end
            end
          join
          repeat (2) @(posedge clk);
        end
        state[t] = TS_HALTED;
      end
    end
    dbg_expect = 0;
    follow_run = 0;
  endtask

  task automatic pc_writes();
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [31:0] value;
      value = $urandom() & 32'hFFFF_FFFC;
      state[t] = TS_HALTED;
      fork
        begin
          expect_write(12'h400 + 12'(t * 12'h200) + 12'h008, value | 32'h3, RespOkay);
        end
        begin
          int unsigned waited;
          waited = 0;
          do begin
            @(posedge clk);
            #1;
            waited++;
          end while (!pc_wr_valid && waited < Timeout);
          checks++;
          if (!pc_wr_valid || pc_wr_tid != tid_t'(t) || pc_wr_data != value)
            fail($sformatf("pc write of thread %0d not passed on", t));
        end
      join
    end
  endtask

  // debug accesses behind a response that the master holds
  int unsigned read_beside_b = 0;
  int unsigned write_beside_r = 0;

  always @(posedge clk) begin
    if (dbg_req.valid && !dbg_req.write && bvalid) read_beside_b <= read_beside_b + 1;
    if (dbg_req.valid && dbg_req.write && rvalid) write_beside_r <= write_beside_r + 1;
  end

  // A debug write of R5 is answered while BREADY is held low, and a debug read
  // of R5 is presented from the cycle after the write is accepted. With
  // read_first the roles are swapped, and the read returns the older value.
  task automatic held_response(input int t, input bit read_first, input int unsigned hold);
    logic [AxiAddrW-1:0] addr;
    logic [31:0]         older;
    logic [31:0]         value;
    logic [31:0]         data;
    logic [ 1:0]         bresp_seen;
    logic [ 1:0]         rresp_seen;
    bit                  first_taken;
    bit                  second_done;

    addr = 12'h400 + 12'(t * 12'h200) + 12'h080 + 12'h4 * 12'd5;
    older = window_value(tid_t'(t), 1'b0, 5'd5);
    value = $urandom();
    first_taken = 0;
    second_done = 0;
    bresp_seen = 2'bxx;
    rresp_seen = 2'bxx;
    data = 'x;

    fork
      begin
        int unsigned waited;
        bit          aw_done;
        bit          w_done;

        if (read_first) wait (first_taken);
        awvalid <= 1'b1;
        awaddr  <= addr;
        wvalid  <= 1'b1;
        wdata   <= value;
        wstrb   <= 4'hF;
        aw_done = 0;
        w_done = 0;
        waited = 0;
        while (!(aw_done && w_done) && waited <= Timeout) begin
          @(posedge clk);
          waited++;
          if (awvalid && awready) begin
            aw_done = 1;
            awvalid <= 1'b0;
          end
          if (wvalid && wready) begin
            w_done = 1;
            wvalid <= 1'b0;
          end
        end
        if (!read_first) first_taken = 1;
        waited = 0;
        if (read_first) bready <= 1'b1;
        do begin
          @(posedge clk);
          waited++;
        end while (!(bvalid && (bready || !read_first)) && waited <= Timeout);
        if (!read_first) begin
          wait (second_done);
          repeat (hold) @(posedge clk);
          bready <= 1'b1;
          @(posedge clk);
        end
        if (bvalid) bresp_seen = bresp;
        bready <= 1'b0;
        if (read_first) second_done = 1;
      end
      begin
        int unsigned waited;

        if (!read_first) wait (first_taken);
        arvalid <= 1'b1;
        araddr  <= addr;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!arready && waited <= Timeout);
        arvalid <= 1'b0;
        if (read_first) first_taken = 1;
        if (!read_first) rready <= 1'b1;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!(rvalid && (rready || read_first)) && waited <= Timeout);
        if (read_first) begin
          wait (second_done);
          repeat (hold) @(posedge clk);
          rready <= 1'b1;
          @(posedge clk);
        end
        if (rvalid) begin
          data = rdata;
          rresp_seen = rresp;
        end
        rready <= 1'b0;
        if (!read_first) second_done = 1;
      end
    join

    checks += 3;
    if (bresp_seen !== RespOkay) begin
      fail($sformatf("write of R5 of thread %0d answered %b", t, bresp_seen));
    end
    if (rresp_seen !== RespOkay) begin
      fail($sformatf("read of R5 of thread %0d answered %b", t, rresp_seen));
    end
    if (data !== (read_first ? older : value)) begin
      fail($sformatf("read of R5 of thread %0d gave %08h, expected %08h", t, data,
                     read_first ? older : value));
    end
    expect_read(addr, value, RespOkay);
  endtask

  task automatic held_responses();
    dbg_expect = 1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      state[t] = TS_HALTED;
      for (int hold = 0; hold < 4; hold++) begin
        held_response(t, hold[0], 32'(hold));
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end
    end
    dbg_expect = 0;
  endtask

  // STATE of thread t read back to back, each read against the model
  task automatic state_stream(input int t, input int unsigned cycles);
    logic [31:0] want;
    bit          open;

    open = 0;
    want = '0;
    araddr  <= 12'h400 + 12'(t * 12'h200) + 12'h004;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    for (int unsigned n = 0; n < cycles || arvalid || open; n++) begin
      @(posedge clk);
      if (rvalid && rready) begin
        open = 0;
        checks++;
        if (rresp !== RespOkay || rdata !== want) begin
          fail($sformatf("STATE of thread %0d read %08h, expected %08h", t, rdata, want));
        end
      end
      if (arvalid && arready) begin
        open = 1;
        want = {27'b0, halt_model[t], 2'b00, state[t]};
        if (halt_model[t]) pending_reads++;
        if (state[t] == TS_HALTED && cycle == halted_cycle[t]) halted_reads++;
        if (n + 1 >= cycles) arvalid <= 1'b0;
      end
      if (n > cycles + Timeout) begin
        fail($sformatf("STATE reads of thread %0d not answered", t));
        break;
      end
    end
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endtask

  task automatic write_ctrl(input int t, input logic [31:0] bits, input int unsigned cycles);
    fork
      expect_write(12'h400 + 12'(t * 12'h200), bits, RespOkay);
      state_stream(t, cycles);
    join
  endtask

  task automatic halt_state();
    follow_halt = 1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      state[t] = TS_HALTED;
      halted_cycle[t] = 0;
    end
    @(posedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int round = 0; round < 8; round++) begin
        write_ctrl(t, 32'h1, 12);
        checks++;
        if (state[t] != TS_RUNNING) fail($sformatf("thread %0d did not start", t));
        write_ctrl(t, 32'h2, 24);
        checks++;
        if (state[t] != TS_HALTED) fail($sformatf("thread %0d did not halt", t));

        // a halt of a halted thread, and a halt beside a start, are dropped
        write_ctrl(t, 32'h2, 12);
        write_ctrl(t, 32'h3, 12);
        checks++;
        if (state[t] != TS_RUNNING) fail($sformatf("thread %0d did not start", t));
        write_ctrl(t, 32'h2, 24);
        checks++;
        if (state[t] != TS_HALTED) fail($sformatf("thread %0d did not halt", t));
      end
    end
    follow_halt = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed_routing();
    for (int i = 0; i < 12; i++) begin
      routing_phase(i % 3 == 0);
    end
    debug_window();
    perf_counters();
    sched_writes();
    pc_writes();
    start_race();
    held_responses();
    halt_state();

    repeat (5) @(posedge clk);
    if (route_hits == 0) fail("no routed request was seen");
    if (dbg_reads == 0 || dbg_writes == 0) fail("no debug micro-op was seen");
    if (race_hits == 0) fail("no window read was taken in the cycle after a start or step");
    if (read_beside_b == 0 || write_beside_r == 0) fail("no debug access beside a held response");
    if (pending_reads == 0) fail("no STATE read with a halt pending");
    if (halted_reads == 0) fail("no STATE read in the first cycle of HALTED");
    $display("checks %0d, routed %0d, debug reads %0d, writes %0d, reads behind a start %0d",
             checks, route_hits, dbg_reads, dbg_writes, race_hits);
    $display("debug beside a held response %0d/%0d, STATE reads pending %0d, first HALTED %0d",
             read_beside_b, write_beside_r, pending_reads, halted_reads);
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
