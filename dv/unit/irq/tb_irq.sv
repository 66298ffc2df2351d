module tb_irq
  import eel_pkg::*;
;

  localparam int unsigned ImemWords = 16384;
  localparam int unsigned Timeout = 400;
  localparam logic [31:0] Vector = 32'h0000_0860;
  localparam logic [31:0] AckBase = 32'h0000_2100;
  localparam logic [31:0] Counts = 32'h0000_2000;
  localparam logic [31:0] Results = 32'h0000_3800;
  localparam logic [31:0] Cells = 32'h0000_2200;
  localparam int unsigned NumLines = 3;
  localparam int unsigned LatencyTarget = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  imem_req_t                 imem_req;
  imem_rsp_t                 imem_rsp;
  dmem_req_t [NumPorts-1:0]  dmem_req;
  dmem_rsp_t [NumPorts-1:0]  dmem_rsp;
  logic [MaxThreads-1:0]     wake;
  logic [NumIrq-1:0]         irq;
  trace_t                    trace;

  logic                      awvalid;
  logic                      awready;
  logic [AxiAddrW-1:0]       awaddr;
  logic                      wvalid;
  logic                      wready;
  logic [31:0]               wdata;
  logic                      bvalid;
  logic                      bready;
  logic [1:0]                bresp;
  logic                      arvalid;
  logic                      arready;
  logic [AxiAddrW-1:0]       araddr;
  logic                      rvalid;
  logic                      rready;
  logic [31:0]               rdata;
  logic [1:0]                rresp;

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned mode = 0;
  int unsigned dretry = 0;
  int unsigned iretry = 0;

  eel_core #(
      .TRACE(1'b1)
  ) u_core (
    .clk_i(clk),
    .rst_ni(rst_n),
    .imem_req_o(imem_req),
    .imem_rsp_i(imem_rsp),
    .dmem_req_o(dmem_req),
    .dmem_rsp_i(dmem_rsp),
    .dmem_wake_i(wake),
    .irq_i(irq),
    .s_axi_awvalid_i(awvalid),
    .s_axi_awready_o(awready),
    .s_axi_awaddr_i(awaddr),
    .s_axi_wvalid_i(wvalid),
    .s_axi_wready_o(wready),
    .s_axi_wdata_i(wdata),
    .s_axi_wstrb_i(4'hF),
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
    .trace_o(trace)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // instruction memory, two cycles, random retries
  logic [31:0] imem_words[ImemWords];
  imem_rsp_t   imem_stage;

  always @(posedge clk) begin
    imem_rsp <= imem_stage;
    imem_stage <= '0;
    if (imem_req.valid) begin
      imem_stage.valid <= 1'b1;
      if ($urandom_range(0, 99) < iretry) begin
        imem_stage.code <= RSP_RETRY;
      end else begin
        imem_stage.code <= RSP_OK;
        for (int i = 0; i < 4; i++) begin
          imem_stage.data[32*i+:32] <= imem_words[(imem_req.addr >> 2) + i];
        end
      end
    end
  end

  // data memory, two cycles, random retries with a later wake
  logic [7:0] dmem[logic [31:0]];
  dmem_rsp_t [NumPorts-1:0] dmem_stage;
  int unsigned wake_at[MaxThreads][$];
  int unsigned acks[NumLines];

  function automatic logic [7:0] read_byte(input logic [31:0] addr);
    return dmem.exists(addr) ? dmem[addr] : 8'h00;
  endfunction

  always @(posedge clk) begin
    logic any_retry;
    logic [NumPorts-1:0] retry;

    dmem_rsp <= dmem_stage;
    dmem_stage <= '0;
    any_retry = 1'b0;
    retry = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (dmem_req[p].valid && !dmem_req[p].unlock && $urandom_range(0, 99) < dretry) begin
        retry[p] = 1'b1;
        any_retry = 1'b1;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (dmem_req[p].valid) begin
        dmem_stage[p].valid <= 1'b1;
        if (retry[p] || (any_retry && dmem_req[p].we)) begin
          dmem_stage[p].code <= RSP_RETRY;
          wake_at[dmem_req[p].tid].push_back(cycle + $urandom_range(1, 6));
        end else begin
          logic [63:0] data;
          dmem_stage[p].code <= RSP_OK;
          data = '0;
          for (int b = 0; b < (1 << dmem_req[p].size); b++) begin
            if (dmem_req[p].we) begin
              dmem[dmem_req[p].addr + b] = dmem_req[p].wdata[8*b+:8];
            end else begin
              data[8*b+:8] = read_byte(dmem_req[p].addr + b);
            end
          end
          dmem_stage[p].rdata <= data;
          if (dmem_req[p].we && dmem_req[p].addr >= AckBase &&
              dmem_req[p].addr < AckBase + 4 * NumIrq) begin
            int line;
            line = int'((dmem_req[p].addr - AckBase) >> 2);
            irq[line] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int t = 0; t < MaxThreads; t++) begin
      wake[t] <= 1'b0;
      while (wake_at[t].size() > 0 && wake_at[t][0] <= cycle) begin
        void'(wake_at[t].pop_front());
        wake[t] <= 1'b1;
      end
    end
  end

  // AXI master
  task automatic axi_write(input logic [AxiAddrW-1:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited;
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > Timeout) begin
        fail($sformatf("write %03h hung", addr));
        return;
      end
    end while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [AxiAddrW-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned waited;
    arvalid <= 1'b1;
    araddr  <= addr;
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > Timeout) begin
        fail($sformatf("read %03h hung", addr));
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

  task automatic write_ok(input logic [AxiAddrW-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    if (resp != 2'd0) fail($sformatf("write %03h answered %0d", addr, resp));
  endtask

  task automatic read_expect(input logic [AxiAddrW-1:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp != 2'd0) fail($sformatf("read %03h answered %0d", addr, resp));
    else if (data != want) fail($sformatf("read %03h gave %08h, expected %08h", addr, data, want));
  endtask

  function automatic logic [31:0] mem_word(input logic [31:0] addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  // interrupt sources: line, thread
  int unsigned line_of[NumLines] = '{3, 7, 12};
  int unsigned thread_of[NumLines] = '{0, 0, 1};
  int unsigned prio_of[NumLines] = '{5, 9, 4};
  int unsigned raised[NumLines];
  bit          sources_on = 0;

  // latency of the reserved thread, from the line to the handler's first issue
  int unsigned lat_start = 0;
  bit          lat_open = 0;
  int unsigned lat_max = 0;
  int unsigned lat_count = 0;
  int unsigned lat_sum = 0;

  always @(posedge clk) begin
    if (sources_on) begin
      for (int i = 0; i < NumLines; i++) begin
        if (!irq[line_of[i]] && $urandom_range(0, 99) == 0) begin
          bit measure;
          measure = thread_of[i] == 0 && !lat_open && u_core.irq_ie[0] &&
                    u_core.thread_state[0] != TS_HALTED &&
                    !irq[line_of[0]] && !irq[line_of[1]] &&
                    !u_core.u_sched.irq_live[0];
          irq[line_of[i]] <= 1'b1;
          raised[i]++;
          // the line is first high in the next cycle, from which the bound counts
          if (measure) begin
            lat_open  = 1;
            lat_start = cycle + 1;
          end
        end
      end
    end
    if (lat_open && u_core.grant.tid == 2'd0 &&
        ((u_core.grant.head[0] && u_core.u_fetch.head_q[0].header.pc == Vector) ||
         (u_core.grant.vec && u_core.vec_pc == Vector))) begin
      int unsigned latency;
      latency = cycle - lat_start;
      lat_open = 0;
      lat_count++;
      lat_sum += latency;
      if (latency > lat_max) lat_max = latency;
      if (latency > LatencyTarget) fail($sformatf("interrupt latency %0d cycles", latency));
    end
    if (lat_open && cycle > lat_start + 60) begin
      fail("handler never issued");
      lat_open = 0;
    end
  end

  // interrupt records in the trace
  int unsigned entries[NumLines];

  always @(posedge clk) begin
    if (trace.valid && trace.exc && trace.cause[15:7] == 9'h001) begin
      int line;
      bit  known;
      line = int'(trace.cause[4:0]);
      known = 0;
      for (int i = 0; i < NumLines; i++) begin
        if (line_of[i] == line) begin
          known = 1;
          entries[i]++;
          if (thread_of[i] != int'(trace.tid)) fail("interrupt taken by the wrong thread");
        end
      end
      if (!known) fail($sformatf("entry for line %0d that was never raised", line));
      if (trace.next_pc != Vector) fail($sformatf("entry to %08h", trace.next_pc));
    end else if (trace.valid && trace.exc) begin
      fail($sformatf("unexpected exception cause %04h at %08h", trace.cause, trace.pc));
    end
  end

  task automatic load_image(input string dir);
    int          fd;
    logic [31:0] addr;
    logic [31:0] word;
    for (int i = 0; i < ImemWords; i++) imem_words[i] = '0;
    $readmemh({dir, "/imem.hex"}, imem_words);
    fd = $fopen({dir, "/dmem.txt"}, "r");
    while ($fscanf(fd, "%h %h", addr, word) == 2) begin
      for (int b = 0; b < 4; b++) dmem[addr + b] = word[8*b+:8];
    end
    $fclose(fd);
  endtask

  initial begin
    string       dir;
    int unsigned seed;
    logic [31:0] jump_pc;
    logic [31:0] data;
    logic [ 1:0] resp;

    // reset falls at time 0, so that the flops with an asynchronous reset take it before the
    // first clock edge instead of holding their initial values until then
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    wdata = '0;
    araddr = '0;
    irq = '0;
    imem_stage = '0;
    dmem_stage = '0;
    wake = '0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("dretry=%d", dretry));
    void'($value$plusargs("iretry=%d", iretry));
    void'($urandom(seed));
    load_image(dir);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // reserved thread 0, lines routed and enabled
    write_ok(12'h004, 32'(mode) | 32'h2);
    for (int i = 0; i < NumLines; i++) begin
      write_ok(12'h180 + 12'(4 * line_of[i]), (32'(prio_of[i]) << 4) | 32'(thread_of[i]));
    end
    write_ok(12'h100, (32'd1 << line_of[0]) | (32'd1 << line_of[1]) | (32'd1 << line_of[2]));
    write_ok(12'h408, 32'h100);
    write_ok(12'h608, 32'h400);
    write_ok(12'h400, 32'h1);
    write_ok(12'h600, 32'h1);

    sources_on = 1;
    repeat (2500) @(posedge clk);
    sources_on = 0;
    wait (irq == '0);
    repeat (20) @(posedge clk);
    begin
      int unsigned waited;
      waited = 0;
      while ((u_core.thread_state[0] != TS_WAITING || u_core.thread_state[1] != TS_WAITING) &&
             waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) fail("threads did not finish");
    end

    // program results and handler counts
    // the add of a packet reads the register before the packet's own load
    if (mem_word(Results) != 32'd1437) fail($sformatf("thread 0 sum %0d", mem_word(Results)));
    if (mem_word(Results + 4) != 32'd60) fail("thread 0 outer count");
    if (mem_word(Cells) != 32'd60) fail($sformatf("memop count %0d", mem_word(Cells)));
    if (mem_word(Results + 16) != 32'd1200) fail("thread 1 count");
    if (mem_word(Results + 20) != 32'd1596) fail("thread 1 sum");
    for (int i = 0; i < NumLines; i++) begin
      if (mem_word(Counts + 4 * line_of[i]) != raised[i] || entries[i] != raised[i]) begin
        fail($sformatf("line %0d raised %0d, handled %0d, entries %0d", line_of[i], raised[i],
                       mem_word(Counts + 4 * line_of[i]), entries[i]));
      end
    end

    // debug window on a halted thread
    axi_read(12'h480, data, resp);
    if (resp != 2'd2) fail("register read of a waiting thread not refused");
    write_ok(12'h400, 32'h2);
    write_ok(12'h600, 32'h2);
    repeat (4) @(posedge clk);
    read_expect(12'h404, 32'h0);
    read_expect(12'h480 + 12'd4 * 12'd6, 32'd1437);
    read_expect(12'h480 + 12'd4 * 12'd7, 32'd60);
    read_expect(12'h680 + 12'd4 * 12'd12, 32'd1200);
    write_ok(12'h480 + 12'd4 * 12'd20, 32'hCAFE_0001);
    read_expect(12'h480 + 12'd4 * 12'd20, 32'hCAFE_0001);
    read_expect(12'h680 + 12'd4 * 12'd20, 32'h0);
    read_expect(12'h500 + 12'd4 * 12'(CR_EVB), 32'h800);
    read_expect(12'h500 + 12'd4 * 12'(CR_STATUS), 32'h1);
    read_expect(12'h700 + 12'd4 * 12'(CR_TID), 32'h1);
    write_ok(12'h500 + 12'd4 * 12'(CR_ELR), 32'h1234_5678);
    read_expect(12'h500 + 12'd4 * 12'(CR_ELR), 32'h1234_5678);
    write_ok(12'h500 + 12'd4 * 12'(CR_M1), 32'h0004_0010);
    read_expect(12'h500 + 12'd4 * 12'(CR_M1), 32'h0004_0010);
    write_ok(12'h500 + 12'd4 * 12'(CR_PREDS), 32'hFF00_FF00);
    read_expect(12'h500 + 12'd4 * 12'(CR_PREDS), 32'hFF00_FF00);
    write_ok(12'h500 + 12'd4 * 12'(CR_LC1), 32'd17);
    read_expect(12'h500 + 12'd4 * 12'(CR_LC1), 32'd17);

    // single step of the wait loop
    axi_read(12'h408, jump_pc, resp);
    write_ok(12'h400, 32'h8);
    repeat (30) @(posedge clk);
    read_expect(12'h404, 32'h0);
    read_expect(12'h408, jump_pc - 32'd4);
    write_ok(12'h400, 32'h8);
    repeat (30) @(posedge clk);
    read_expect(12'h404, 32'h0);
    read_expect(12'h408, jump_pc);

    $display("interrupts raised %0d %0d %0d, latency measured %0d, max %0d, mean %0.2f",
             raised[0], raised[1], raised[2], lat_count, lat_max,
             lat_count == 0 ? 0.0 : real'(lat_sum) / real'(lat_count));
    if (lat_count == 0) fail("no latency measured");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("TB FAIL timeout");
    $finish;
  end

endmodule
