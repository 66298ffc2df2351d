module eel_ctl
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4,
  parameter int unsigned NUM_GPRS = 32
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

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

  input  logic [NumIrq-1:0]             irq_i,
  output irq_req_t [MaxThreads-1:0]     irq_req_o,
  output logic [MaxThreads-1:0]         irq_next_o,

  output dbg_req_t                      dbg_req_o,
  input  dbg_rsp_t                      dbg_rsp_i,

  output run_ctl_t                      run_ctl_o,
  output sched_cfg_t                    sched_cfg_o,
  input  logic                          sched_wr_valid_i,
  input  logic [31:0]                   sched_wr_data_i,
  input  thread_state_e [MaxThreads-1:0] state_i,
  output logic                          pc_wr_valid_o,
  output tid_t                          pc_wr_tid_o,
  output logic [31:0]                   pc_wr_data_o,
  input  logic [MaxThreads-1:0][31:0]   pc_i,

  input  logic                          perf_issue_i,
  input  tid_t                          perf_issue_tid_i,
  input  logic                          perf_empty_i,
  input  logic                          perf_park_i,
  input  logic [1:0][3:0]               perf_macs_i,
  input  logic                          perf_macs_commit_i
);

  `include "eel_assert.svh"

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // register offsets
  localparam logic [AxiAddrW-1:0] OffId = 12'h000;
  localparam logic [AxiAddrW-1:0] OffSched = 12'h004;
  localparam logic [AxiAddrW-1:0] OffCycleLo = 12'h008;
  localparam logic [AxiAddrW-1:0] OffCycleHi = 12'h00C;
  localparam logic [AxiAddrW-1:0] OffMacs = 12'h020;
  localparam logic [AxiAddrW-1:0] OffEmpty = 12'h024;
  localparam logic [AxiAddrW-1:0] OffRetries = 12'h028;
  localparam logic [AxiAddrW-1:0] OffPerfClear = 12'h02C;
  localparam logic [AxiAddrW-1:0] OffIrqEnable = 12'h100;
  localparam logic [AxiAddrW-1:0] OffIrqRaw = 12'h104;
  localparam logic [AxiAddrW-1:0] OffIrqPending = 12'h108;

  localparam logic [8:0] ThrCtrl = 9'h000;
  localparam logic [8:0] ThrState = 9'h004;
  localparam logic [8:0] ThrPc = 9'h008;

  // control registers that the debug window cannot write
  localparam logic [4:0] NumCrs = 5'd19;

  typedef struct packed {
    logic [3:0] prio;
    tid_t       target;
  } irq_cfg_t;

  typedef enum logic [1:0] {
    DEC_NONE,
    DEC_GLOBAL,
    DEC_IRQ,
    DEC_THREAD
  } region_e;

  logic                        active_q;
  logic                        read_turn_q;

  // write channel
  logic                        aw_take;
  logic                        w_take;
  logic                        aw_held_q;
  logic [AxiAddrW-1:0]         aw_addr_q;
  logic                        w_held_q;
  logic [31:0]                 w_data_q;
  logic [3:0]                  w_strb_q;
  logic                        wr_fire;
  logic [AxiAddrW-1:0]         wr_addr;
  logic [31:0]                 wr_data;
  logic [3:0]                  wr_strb;
  logic                        bvalid_q;
  logic [1:0]                  bresp_q;
  logic [1:0]                  wr_resp;

  // read channel
  logic                        rd_fire;
  logic                        rvalid_q;
  logic [31:0]                 rdata_q;
  logic [1:0]                  rresp_q;
  logic [31:0]                 rd_data;
  logic [1:0]                  rd_resp;

  // registers
  sched_cfg_t                  sched_q;
  logic [63:0]                 cycle_q;
  logic [31:0]                 cycle_hi_q;
  logic [MaxThreads-1:0][31:0] issued_q;
  logic [31:0]                 macs_q;
  logic [3:0]                  macs_w_q;
  logic [31:0]                 empty_q;
  logic [31:0]                 retries_q;
  logic [NumIrq-1:0]           irq_enable_q;
  logic [NumIrq-1:0]           irq_raw_q;
  irq_cfg_t [NumIrq-1:0]       irq_cfg_q;
  logic [MaxThreads-1:0]       halt_pending_q;
  logic [MaxThreads-1:0]       halt_pending;
  logic [MaxThreads-1:0]       halted;
  run_ctl_t                    run_ctl_d;
  run_ctl_t                    run_ctl_q;
  logic                        pc_wr_valid_d;
  logic                        pc_wr_valid_q;
  tid_t                        pc_wr_tid_q;
  logic [31:0]                 pc_wr_data_q;
  logic                        perf_clear;
  logic                        sched_axi_wr;
  irq_req_t [MaxThreads-1:0]   irq_req_q;

  // read decode
  region_e                     rd_region;
  tid_t                        rd_tid;
  logic [8:0]                  rd_offset;
  logic                        rd_window;

  // debug window
  dbg_req_t                    dbg_q;
  logic                        dbg_wr_start;
  logic                        dbg_rd_start;
  logic                        dbg_done;

  // no transfer is accepted while the logic is in reset
  // Reads and writes are accepted in alternate cycles, so that no ready depends on a valid
  // of the same cycle and a read never meets a write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      read_turn_q <= 1'b0;
    end else begin
      active_q    <= 1'b1;
      read_turn_q <= !read_turn_q;
    end
  end

  // write address and data
  assign s_axi_awready_o = active_q && !read_turn_q && !aw_held_q && !bvalid_q && !dbg_q.valid;
  assign s_axi_wready_o = active_q && !read_turn_q && !w_held_q && !bvalid_q && !dbg_q.valid;
  assign aw_take = s_axi_awvalid_i && s_axi_awready_o;
  assign w_take = s_axi_wvalid_i && s_axi_wready_o;

  assign wr_fire = (aw_held_q || aw_take) && (w_held_q || w_take);
  assign wr_addr = aw_held_q ? aw_addr_q : s_axi_awaddr_i;
  assign wr_data = w_held_q ? w_data_q : s_axi_wdata_i;
  assign wr_strb = w_held_q ? w_strb_q : s_axi_wstrb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
    end else begin
      if (wr_fire) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        bvalid_q  <= !dbg_wr_start;
        bresp_q   <= wr_resp;
      end else if (dbg_done && dbg_q.write) begin
        bvalid_q <= 1'b1;
        bresp_q  <= RespOkay;
      end else begin
        if (aw_take) begin
          aw_held_q <= 1'b1;
          aw_addr_q <= s_axi_awaddr_i;
        end
        if (w_take) begin
          w_held_q <= 1'b1;
          w_data_q <= s_axi_wdata_i;
          w_strb_q <= s_axi_wstrb_i;
        end
        if (bvalid_q && s_axi_bready_i) begin
          bvalid_q <= 1'b0;
        end
      end
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o = bresp_q;

  // address decode
  function automatic region_e region_of(input logic [AxiAddrW-1:0] addr);
    if (addr < 12'h100) begin
      return DEC_GLOBAL;
    end else if (addr < 12'h200) begin
      return DEC_IRQ;
    end else if (addr >= 12'h400 && addr < 12'h400 + 12'(NUM_THREADS * 12'h200)) begin
      return DEC_THREAD;
    end
    return DEC_NONE;
  endfunction

  // thread t sits at 0x400 + 0x200 t, so address bits 11:9 hold t + 2
  function automatic tid_t thread_of(input logic [2:0] block);
    return TidW'(block - 3'd2);
  endfunction

  // R[n] below NUM_GPRS and C0 to C18
  function automatic logic window_known(input logic [8:0] offset);
    if (offset[1:0] != 2'b00) begin
      return 1'b0;
    end else if (offset >= 9'h080 && offset < 9'h100) begin
      return 32'(offset[6:2]) < NUM_GPRS;
    end else if (offset >= 9'h100 && offset < 9'h180) begin
      return offset[6:2] < NumCrs;
    end
    return 1'b0;
  endfunction

  function automatic logic window_read_only(input logic cr, input logic [4:0] num);
    return cr && (num == CR_PC || num == CR_TID);
  endfunction

  // write decode
  logic                        wr_ok;
  logic                        wr_known;
  region_e                     wr_region;
  tid_t                        wr_tid;
  logic [8:0]                  wr_offset;

  assign wr_region = region_of(wr_addr);
  assign wr_tid = thread_of(wr_addr[11:9]);
  assign wr_offset = wr_addr[8:0];

  always_comb begin
    wr_known = 1'b0;
    wr_ok = 1'b1;
    unique case (wr_region)
      DEC_GLOBAL: begin
        wr_known = wr_addr == OffSched || wr_addr == OffPerfClear
                   || wr_addr == OffId || wr_addr == OffCycleLo || wr_addr == OffCycleHi
                   || (wr_addr >= 12'h010 && wr_addr < 12'h020 && wr_addr[1:0] == 2'b00)
                   || wr_addr == OffMacs || wr_addr == OffEmpty || wr_addr == OffRetries;
        wr_ok = wr_addr == OffSched || wr_addr == OffPerfClear;
      end
      DEC_IRQ: begin
        wr_known = wr_addr == OffIrqEnable || wr_addr == OffIrqRaw || wr_addr == OffIrqPending
                   || (wr_addr >= 12'h180 && wr_addr[1:0] == 2'b00);
        wr_ok = wr_addr == OffIrqEnable || wr_addr >= 12'h180;
      end
      DEC_THREAD: begin
        wr_known = wr_offset == ThrCtrl || wr_offset == ThrState || wr_offset == ThrPc
                   || window_known(wr_offset);
        wr_ok = wr_offset == ThrCtrl
                || ((wr_offset == ThrPc || window_known(wr_offset))
                    && halted[wr_tid] && !window_read_only(wr_offset[8], wr_offset[6:2]));
      end
      default: begin
        wr_known = 1'b0;
      end
    endcase
  end

  always_comb begin
    if (!wr_known) begin
      wr_resp = RespDecerr;
    end else if (!wr_ok || wr_strb != 4'hF) begin
      wr_resp = RespSlverr;
    end else begin
      wr_resp = RespOkay;
    end
  end

  logic wr_do;
  assign wr_do = wr_fire && wr_resp == RespOkay;

  // run control and pc writes
  always_comb begin
    run_ctl_d = '0;
    pc_wr_valid_d = 1'b0;
    if (wr_do && wr_region == DEC_THREAD) begin
      // start and step act only on a halted thread, resume only on a waiting one
      if (wr_offset == ThrCtrl) begin
        run_ctl_d.start[wr_tid] = wr_data[0] && halted[wr_tid];
        run_ctl_d.halt[wr_tid] = wr_data[1];
        run_ctl_d.resume[wr_tid] = wr_data[2] && state_i[wr_tid] == TS_WAITING;
        run_ctl_d.step[wr_tid] = wr_data[3] && halted[wr_tid] && !wr_data[0];
      end
      if (wr_offset == ThrPc) begin
        pc_wr_valid_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_ctl_q     <= '0;
      pc_wr_valid_q <= 1'b0;
      pc_wr_tid_q   <= '0;
      pc_wr_data_q  <= '0;
    end else begin
      run_ctl_q     <= run_ctl_d;
      pc_wr_valid_q <= pc_wr_valid_d;
      if (pc_wr_valid_d) begin
        pc_wr_tid_q  <= wr_tid;
        pc_wr_data_q <= {wr_data[31:2], 2'b00};
      end
    end
  end

  assign run_ctl_o = run_ctl_q;

  // A start or step sent in the last cycle reaches the thread state one cycle
  // later, so the thread already counts as running. Otherwise a window access
  // taken in that cycle would wait for a micro-op that is never granted.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      halted[t] = state_i[t] == TS_HALTED && !run_ctl_q.start[t] && !run_ctl_q.step[t];
    end
  end
  assign pc_wr_valid_o = pc_wr_valid_q;
  assign pc_wr_tid_o = pc_wr_tid_q;
  assign pc_wr_data_o = pc_wr_data_q;

  // halt pending
  // A halt that reaches a HALTED thread is dropped, as in eel_sched. The
  // scheduler ends a halt in the cycle that state_i turns HALTED, and this
  // register follows one cycle later, so every reader takes the masked value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_pending_q <= '0;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (state_i[t] == TS_HALTED) begin
          halt_pending_q[t] <= 1'b0;
        end else if (run_ctl_q.halt[t]) begin
          halt_pending_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      halt_pending[t] = halt_pending_q[t] && state_i[t] != TS_HALTED;
    end
  end

  // scheduling register
  // a thread's write and an axi write in one cycle both apply, the thread's last
  assign sched_axi_wr = wr_do && wr_addr == OffSched;

  // register layout: bit 0 mode, bit 1 reservation enable, bits 3:2 reserved thread
  function automatic sched_cfg_t sched_of(input logic [3:0] bits);
    sched_cfg_t cfg;
    cfg.dynamic = bits[0];
    cfg.resv_en = bits[1];
    cfg.resv_tid = bits[3:2];
    return cfg;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_q <= '0;
    end else if (sched_wr_valid_i) begin
      sched_q <= sched_of(sched_wr_data_i[3:0]);
    end else if (sched_axi_wr) begin
      sched_q <= sched_of(wr_data[3:0]);
    end
  end

  assign sched_cfg_o = sched_q;

  logic unused_sched_high;
  assign unused_sched_high = ^sched_wr_data_i[31:4];

  // interrupt registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_raw_q    <= '0;
      irq_cfg_q    <= '0;
    end else begin
      irq_raw_q <= irq_i;
      if (wr_do && wr_addr == OffIrqEnable) begin
        irq_enable_q <= wr_data;
      end
      if (wr_do && wr_region == DEC_IRQ && wr_addr >= 12'h180) begin
        irq_cfg_q[wr_addr[6:2]] <= irq_cfg_t'({wr_data[7:4], wr_data[1:0]});
      end
    end
  end

  // interrupt routing
  // Each thread keeps the lines of the highest priority, one priority bit at a
  // time from bit 3 down, and then takes the lowest line left, so a tie goes to
  // the lower line. The request carries line zero when it is not valid.
  function automatic irq_req_t irq_lowest(input logic [NumIrq-1:0] lines);
    logic [NumIrq-1:0]                  any;
    logic [NumIrq-1:0][IrqLineW-1:0]    line;
    any = lines;
    line = '0;
    for (int level = 0; level < IrqLineW; level++) begin
      for (int i = 0; i < (NumIrq >> (level + 1)); i++) begin
        line[i] = any[2*i] ? line[2*i] : line[2*i+1] | IrqLineW'(1 << level);
        any[i]  = any[2*i] || any[2*i+1];
      end
    end
    return '{valid: any[0], line: line[0]};
  endfunction

  logic [NumIrq-1:0]       irq_pending;
  logic [3:0][NumIrq-1:0]  irq_prio_bits;

  assign irq_pending = irq_raw_q & irq_enable_q;

  always_comb begin
    for (int k = 0; k < NumIrq; k++) begin
      for (int b = 0; b < 4; b++) begin
        irq_prio_bits[b][k] = irq_cfg_q[k].prio[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_req_q <= '0;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        logic [NumIrq-1:0] lines;
        logic [NumIrq-1:0] higher;
        irq_req_t          best;

        for (int k = 0; k < NumIrq; k++) begin
          lines[k] = irq_pending[k] && irq_cfg_q[k].target == tid_t'(t);
        end
        for (int b = 3; b >= 0; b--) begin
          higher = lines & irq_prio_bits[b];
          if (higher != '0) begin
            lines = higher;
          end
        end
        best = irq_lowest(lines);
        irq_req_q[t].valid <= best.valid && t < NUM_THREADS;
        irq_req_q[t].line  <= best.line;
      end
    end
  end

  assign irq_req_o = irq_req_q;

  // A request of the next cycle is valid exactly when some enabled line is
  // routed to the thread, whatever its priority.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      irq_next_o[t] = 1'b0;
      for (int k = 0; k < NumIrq; k++) begin
        irq_next_o[t] |= irq_pending[k] && irq_cfg_q[k].target == tid_t'(t);
      end
      irq_next_o[t] &= t < NUM_THREADS;
    end
  end

  // debug accesses
  // A window access of a halted thread is carried out by a micro-op in the
  // thread's turn. Both channels are held off until it is done, so the thread
  // cannot be started underneath it.
  assign dbg_wr_start = wr_fire && wr_resp == RespOkay && wr_region == DEC_THREAD
                        && window_known(wr_offset);
  assign dbg_done = dbg_q.valid && dbg_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_q <= '0;
    end else if (dbg_wr_start) begin
      dbg_q.valid <= 1'b1;
      dbg_q.tid   <= wr_tid;
      dbg_q.write <= 1'b1;
      dbg_q.cr    <= wr_offset[8];
      dbg_q.num   <= wr_offset[6:2];
      dbg_q.data  <= wr_data;
    end else if (dbg_rd_start) begin
      dbg_q.valid <= 1'b1;
      dbg_q.tid   <= rd_tid;
      dbg_q.write <= 1'b0;
      dbg_q.cr    <= rd_offset[8];
      dbg_q.num   <= rd_offset[6:2];
      dbg_q.data  <= '0;
    end else if (dbg_done) begin
      dbg_q.valid <= 1'b0;
    end
  end

  assign dbg_req_o = dbg_q;

  // performance counters
  assign perf_clear = wr_do && wr_addr == OffPerfClear && wr_data[0];

  // The park and commit inputs follow W by one cycle, so the multiply counts of the W
  // packet are held for one cycle to meet them.
  // Issue events are registered once more before they reach the counter
  // adders, which keeps the port-to-adder path short.
  logic issue_q;
  tid_t issue_tid_q;
  logic empty_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      macs_w_q     <= '0;
      issue_q      <= 1'b0;
      issue_tid_q  <= '0;
      empty_turn_q <= 1'b0;
    end else begin
      macs_w_q     <= perf_macs_i[0] + perf_macs_i[1];
      issue_q      <= perf_issue_i;
      issue_tid_q  <= perf_issue_tid_i;
      empty_turn_q <= perf_empty_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q   <= '0;
      issued_q  <= '0;
      macs_q    <= '0;
      empty_q   <= '0;
      retries_q <= '0;
    end else begin
      if (perf_clear) begin
        cycle_q   <= '0;
        issued_q  <= '0;
        macs_q    <= '0;
        empty_q   <= '0;
        retries_q <= '0;
      end else begin
        cycle_q <= cycle_q + 64'd1;
        if (issue_q) begin
          issued_q[issue_tid_q] <= issued_q[issue_tid_q] + 32'd1;
        end
        if (perf_macs_commit_i) begin
          macs_q <= macs_q + 32'(macs_w_q);
        end
        if (empty_turn_q) begin
          empty_q <= empty_q + 32'd1;
        end
        if (perf_park_i) begin
          retries_q <= retries_q + 32'd1;
        end
      end
    end
  end

  // read channel
  assign s_axi_arready_o = active_q && read_turn_q && !rvalid_q && !dbg_q.valid;
  assign rd_fire = s_axi_arvalid_i && s_axi_arready_o;


  assign rd_region = region_of(s_axi_araddr_i);
  assign rd_tid = thread_of(s_axi_araddr_i[11:9]);
  assign rd_offset = s_axi_araddr_i[8:0];

  always_comb begin
    rd_data = '0;
    rd_resp = RespOkay;
    rd_window = 1'b0;
    unique case (rd_region)
      DEC_GLOBAL: begin
        if (s_axi_araddr_i == OffId) begin
          rd_data = CoreId;
        end else if (s_axi_araddr_i == OffSched) begin
          rd_data = {28'b0, sched_q.resv_tid, sched_q.resv_en, sched_q.dynamic};
        end else if (s_axi_araddr_i == OffCycleLo) begin
          rd_data = cycle_q[31:0];
        end else if (s_axi_araddr_i == OffCycleHi) begin
          rd_data = cycle_hi_q;
        end else if (s_axi_araddr_i >= 12'h010 && s_axi_araddr_i < 12'h020
                     && s_axi_araddr_i[1:0] == 2'b00) begin
          rd_data = issued_q[s_axi_araddr_i[3:2]];
        end else if (s_axi_araddr_i == OffMacs) begin
          rd_data = macs_q;
        end else if (s_axi_araddr_i == OffEmpty) begin
          rd_data = empty_q;
        end else if (s_axi_araddr_i == OffRetries) begin
          rd_data = retries_q;
        end else if (s_axi_araddr_i == OffPerfClear) begin
          rd_data = '0;
        end else begin
          rd_resp = RespDecerr;
        end
      end
      DEC_IRQ: begin
        if (s_axi_araddr_i == OffIrqEnable) begin
          rd_data = irq_enable_q;
        end else if (s_axi_araddr_i == OffIrqRaw) begin
          rd_data = irq_raw_q;
        end else if (s_axi_araddr_i == OffIrqPending) begin
          rd_data = irq_pending;
        end else if (s_axi_araddr_i >= 12'h180 && s_axi_araddr_i[1:0] == 2'b00) begin
          rd_data = {24'b0, irq_cfg_q[s_axi_araddr_i[6:2]].prio, 2'b00,
                     irq_cfg_q[s_axi_araddr_i[6:2]].target};
        end else begin
          rd_resp = RespDecerr;
        end
      end
      DEC_THREAD: begin
        if (rd_offset == ThrCtrl) begin
          rd_data = '0;
        end else if (rd_offset == ThrState) begin
          rd_data = {27'b0, halt_pending[rd_tid], 2'b00, state_i[rd_tid]};
        end else if (rd_offset == ThrPc) begin
          if (halted[rd_tid]) begin
            rd_data = pc_i[rd_tid];
          end else begin
            rd_resp = RespSlverr;
          end
        end else if (window_known(rd_offset)) begin
          if (!halted[rd_tid]) begin
            rd_resp = RespSlverr;
          end else if (rd_offset[8] && rd_offset[6:2] == CR_PC) begin
            rd_data = pc_i[rd_tid];
          end else begin
            rd_window = 1'b1;
          end
        end else begin
          rd_resp = RespDecerr;
        end
      end
      default: begin
        rd_resp = RespDecerr;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q   <= 1'b0;
      rdata_q    <= '0;
      rresp_q    <= RespOkay;
      cycle_hi_q <= '0;
    end else begin
      if (rd_fire) begin
        rvalid_q <= !dbg_rd_start;
        rdata_q  <= rd_data;
        rresp_q  <= rd_resp;
        if (s_axi_araddr_i == OffCycleLo) begin
          cycle_hi_q <= cycle_q[63:32];
        end
      end else if (dbg_done && !dbg_q.write) begin
        rvalid_q <= 1'b1;
        rdata_q  <= dbg_rsp_i.data;
        rresp_q  <= RespOkay;
      end else if (rvalid_q && s_axi_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign dbg_rd_start = rd_fire && rd_window;

  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rdata_o = rdata_q;
  assign s_axi_rresp_o = rresp_q;

  // assertions
  `EEL_ASSERT(CtlMacsRange, perf_macs_i[0] <= 4'd4 && perf_macs_i[1] <= 4'd4)
  `EEL_ASSERT(CtlBvalidHeld, bvalid_q && !s_axi_bready_i |=> bvalid_q)
  `EEL_ASSERT(CtlRvalidHeld, rvalid_q && !s_axi_rready_i |=> rvalid_q && $stable(rdata_q))
  `EEL_ASSERT(CtlNoAcceptWhileResp, bvalid_q |-> !aw_take && !w_take)
  `EEL_ASSERT(CtlNoReadWhileResp, rvalid_q |-> !rd_fire)
  `EEL_ASSERT(CtlRunPulse, $onehot0(run_ctl_q.start) && $onehot0(run_ctl_q.halt))
  `EEL_ASSERT(CtlOneDebug, !(dbg_wr_start && dbg_rd_start))
  `EEL_ASSERT(CtlReadOrWrite, !(rd_fire && wr_fire))
  `EEL_ASSERT(CtlDebugHalted, dbg_q.valid |-> state_i[dbg_q.tid] == TS_HALTED)
  `EEL_ASSERT(CtlDebugNoResp, dbg_q.valid |-> (dbg_q.write ? !bvalid_q : !rvalid_q))
  `EEL_ASSERT(CtlDebugRspExpected, dbg_rsp_i.valid |-> dbg_q.valid)
  `EEL_ASSERT_KNOWN(CtlBvalidKnown, s_axi_bvalid_o)
  `EEL_ASSERT_KNOWN(CtlRvalidKnown, s_axi_rvalid_o)

  `EEL_ASSERT(CtlStateHaltedNoPending,
              rd_fire && rd_region == DEC_THREAD && rd_offset == ThrState
              |-> rd_data[1:0] != TS_HALTED || !rd_data[4])

  for (genvar t = 0; t < MaxThreads; t++) begin : g_halt
    `EEL_ASSERT(CtlHaltOfHalted,
                run_ctl_q.halt[t] && state_i[t] == TS_HALTED |=> !halt_pending_q[t])
  end

  for (genvar t = NUM_THREADS; t < MaxThreads; t++) begin : g_absent
    `EEL_ASSERT(CtlIrqThread, !irq_req_q[t].valid)
  end

endmodule
