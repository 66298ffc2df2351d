`include "eel_assert.svh"

module eel_du
  import eel_pkg::*;
#(
  parameter int unsigned PORT  = 0,
  parameter bit          TRACE = 1'b0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  input  uop_t                     r_uop_i,
  input  logic                     r_mwr_i,
  input  pipe_t                    pipe_i,
  input  opnd_t                    opnd_i,
  input  logic [NumPreds-1:0][7:0] preds_i,
  input  logic [31:0]              cs_i,
  input  logic                     en_e1_i,
  input  logic                     req_ok_e1_i,
  input  bank_mask_t               closed_banks_e1_i,

  output logic                     misalign_e1_o,
  output pres_t                    cmp_e1_o,
  output lane_t                    lane_e2_o,
  output lane_t                    base_e2_o,
  output pres_t                    pred_e2_o,

  output dmem_req_t                dmem_req_o,
  output logic                     lock_closed_e2_o,
  input  dmem_rsp_t                dmem_rsp_i,

  output lane_t                    ld_w_o,
  output dstat_t                   stat_w_o,
  output trace_st_t                st_w_o,

  input  wdec_t                    wdec_i,
  input  kill_t                    abandon_i
);

  typedef struct packed {
    uop_class_e  cls;
    logic        mwr;
    logic [5:0]  op;
    logic [4:0]  aux;
    logic        b_imm;
    logic [31:0] imm;
    reg_ref_t    d;
    reg_ref_t    base_upd;
    logic        pd_en;
    logic [1:0]  pd;
    logic [1:0]  ps;
    logic [1:0]  pt;
    mem_uop_t    mem;
  } du_uop_t;

  typedef struct packed {
    logic        load;
    logic        store;
    logic        lock;
    logic        unlock;
    logic        closed;
    logic        sent;
    logic        replay;
    logic        sign;
    mem_size_e   size;
    memop_e      mop;
    reg_ref_t    d;
    logic [31:0] addr;
    logic [63:0] data;
  } access_t;

  // lock-read answered OK, for the write pass in the next cycle
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    memop_e      mop;
    logic [31:0] addr;
    logic [31:0] operand;
    logic [31:0] data;
  } locked_t;

  // R to E1
  du_uop_t uop_r;
  du_uop_t uop_e1_q;

  assign uop_r.cls = r_uop_i.cls;
  assign uop_r.mwr = r_mwr_i;
  assign uop_r.op = r_uop_i.op;
  assign uop_r.aux = r_uop_i.aux;
  assign uop_r.b_imm = r_uop_i.b_imm;
  assign uop_r.imm = r_uop_i.imm;
  assign uop_r.d = r_uop_i.d;
  assign uop_r.base_upd = r_uop_i.base_upd;
  assign uop_r.pd_en = r_uop_i.pd_en;
  assign uop_r.pd = r_uop_i.pd;
  assign uop_r.ps = r_uop_i.ps;
  assign uop_r.pt = r_uop_i.pt;
  assign uop_r.mem = r_uop_i.mem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_e1_q <= '0;
    end else if (pipe_i[StR].valid) begin
      uop_e1_q <= uop_r;
    end
  end

  // E1 decode
  logic valid_e1;
  logic alu_e1;
  logic mem_e1;
  logic access_e1;
  logic write_e1;
  logic unlock_e1;

  assign valid_e1 = pipe_i[StE1].valid;
  assign alu_e1 = valid_e1 & (uop_e1_q.cls == UC_ALU) & ~uop_e1_q.mwr;
  assign mem_e1 = valid_e1 & (uop_e1_q.cls == UC_MEM) & ~uop_e1_q.mwr
                & (uop_e1_q.mem.load | uop_e1_q.mem.store | uop_e1_q.mem.memop);
  assign access_e1 = mem_e1 & en_e1_i & req_ok_e1_i;
  assign write_e1 = valid_e1 & uop_e1_q.mwr & (uop_e1_q.cls == UC_MEM) & uop_e1_q.mem.memop;

  // address generation
  logic [31:0] addr_e1;
  logic [31:0] base_next_e1;
  logic        misalign_e1;

  eel_agu u_agu (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mode_i(uop_e1_q.mem.mode),
    .size_i(uop_e1_q.mem.size),
    .base_i(opnd_i.a[31:0]),
    .index_i(opnd_i.b[31:0]),
    .imm_i(uop_e1_q.imm),
    .cs_i(cs_i),
    .addr_o(addr_e1),
    .base_next_o(base_next_e1),
    .misalign_o(misalign_e1)
  );

  assign misalign_e1_o = mem_e1 & en_e1_i & misalign_e1;

  // lock-read to a bank closed for a woken thread
  // A memop is never a doubleword, so its lock-read touches the bank of its
  // address alone.
  logic closed_hit_e1;

  assign closed_hit_e1 = (addr_e1[31:18] == '0) & closed_banks_e1_i[addr_e1[5:3]];

  // ALU32
  logic [31:0] alu_b;
  logic [63:0] alu_result;
  logic [ 7:0] alu_pred;

  assign alu_b = uop_e1_q.b_imm ? uop_e1_q.imm : opnd_i.b[31:0];

  eel_alu32 u_alu (
    .op_i(uop_e1_q.op),
    .a_i(opnd_i.a[31:0]),
    .b_i(alu_b),
    .imm_i(uop_e1_q.imm),
    .ps_i(uop_e1_q.ps),
    .pt_i(uop_e1_q.pt),
    .preds_i(preds_i),
    .sel_i(en_e1_i),
    .result_o(alu_result),
    .pred_o(alu_pred)
  );

  // The .new value leaves without the slot's own condition, which would
  // otherwise close a loop through the condition logic of eel_flow.
  assign cmp_e1_o.en  = alu_e1 & uop_e1_q.pd_en;
  assign cmp_e1_o.pd  = uop_e1_q.pd;
  assign cmp_e1_o.val = alu_pred;

  // store data
  logic [63:0] size_mask_e1;
  logic [63:0] store_data_e1;

  always_comb begin
    unique case (uop_e1_q.mem.size)
      SZ_B:    size_mask_e1 = 64'h0000_0000_0000_00ff;
      SZ_H:    size_mask_e1 = 64'h0000_0000_0000_ffff;
      SZ_W:    size_mask_e1 = 64'h0000_0000_ffff_ffff;
      default: size_mask_e1 = '1;
    endcase
  end

  assign store_data_e1 = opnd_i.c & size_mask_e1;

  // memop write pass
  locked_t     locked_q;
  logic [31:0] operand_e1;
  logic [31:0] combined_e1;
  logic [31:0] new_value_e1;

  assign operand_e1 = uop_e1_q.mem.mop_imm ? {27'd0, uop_e1_q.aux} : opnd_i.c[31:0];
  assign unlock_e1 = write_e1 & locked_q.valid & (locked_q.tid == pipe_i[StE1].tid);

  always_comb begin
    unique case (locked_q.mop)
      MOP_ADD: combined_e1 = locked_q.data + locked_q.operand;
      MOP_SUB: combined_e1 = locked_q.data - locked_q.operand;
      MOP_AND: combined_e1 = locked_q.data & locked_q.operand;
      default: combined_e1 = locked_q.data | locked_q.operand;
    endcase
  end

  assign new_value_e1 = combined_e1 & size_mask_e1[31:0];

  // E1 to E2
  lane_t   lane_e2_q;
  lane_t   base_e2_q;
  pres_t   pred_e2_q;
  access_t access_e1_d;
  access_t access_e2_q;

  always_comb begin
    access_e1_d.load = access_e1 & uop_e1_q.mem.load;
    access_e1_d.store = access_e1 & uop_e1_q.mem.store;
    access_e1_d.lock = access_e1 & uop_e1_q.mem.memop;
    access_e1_d.unlock = unlock_e1;
    access_e1_d.closed = access_e1 & uop_e1_q.mem.memop & closed_hit_e1;
    access_e1_d.sent = 1'b0;
    access_e1_d.replay = 1'b0;
    access_e1_d.sign = uop_e1_q.mem.sign;
    access_e1_d.size = uop_e1_q.mem.size;
    access_e1_d.mop = uop_e1_q.mem.mop;
    access_e1_d.d = uop_e1_q.d;
    access_e1_d.addr = addr_e1;
    access_e1_d.data = store_data_e1;
    if (uop_e1_q.mem.memop) begin
      access_e1_d.data = {32'd0, operand_e1};
    end
    if (write_e1) begin
      access_e1_d.addr = locked_q.addr;
      access_e1_d.data = {32'd0, new_value_e1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_e2_q   <= '0;
      base_e2_q   <= '0;
      pred_e2_q   <= '0;
      access_e2_q <= '0;
    end else begin
      lane_e2_q.en <= alu_e1 & uop_e1_q.d.en & (en_e1_i | (uop_e1_q.op == 6'(ALU_MUX)));
      lane_e2_q.pair <= uop_e1_q.d.pair;
      lane_e2_q.id <= uop_e1_q.d.id;
      lane_e2_q.data <= alu_result;

      base_e2_q.en <= mem_e1 & uop_e1_q.base_upd.en & en_e1_i;
      base_e2_q.pair <= 1'b0;
      base_e2_q.id <= uop_e1_q.base_upd.id;
      base_e2_q.data <= {32'd0, base_next_e1};

      pred_e2_q.en <= alu_e1 & uop_e1_q.pd_en & en_e1_i;
      pred_e2_q.pd <= uop_e1_q.pd;
      pred_e2_q.val <= alu_pred;

      access_e2_q <= access_e1_d;
    end
  end

  // E2
  logic                        valid_e2;
  tid_t                        tid_e2;
  logic                        replay_e2;
  logic                        req_e2;

  logic [MaxThreads-1:0]       done_q;
  logic [MaxThreads-1:0][63:0] kept_q;

  assign valid_e2 = pipe_i[StE2].valid;
  assign tid_e2 = pipe_i[StE2].tid;

  assign lane_e2_o = '{
      en: valid_e2 & lane_e2_q.en,
      pair: lane_e2_q.pair,
      id: lane_e2_q.id,
      data: lane_e2_q.data
    };
  assign base_e2_o = '{
      en: valid_e2 & base_e2_q.en,
      pair: base_e2_q.pair,
      id: base_e2_q.id,
      data: base_e2_q.data
    };
  assign pred_e2_o = '{en: valid_e2 & pred_e2_q.en, pd: pred_e2_q.pd, val: pred_e2_q.val};

  assign replay_e2 = access_e2_q.load & done_q[tid_e2];
  assign req_e2 = valid_e2 & ~replay_e2 & ~access_e2_q.closed
                & (access_e2_q.load | access_e2_q.store | access_e2_q.lock | access_e2_q.unlock);

  assign dmem_req_o.valid = req_e2;
  assign dmem_req_o.we = access_e2_q.store | access_e2_q.unlock;
  assign dmem_req_o.size = access_e2_q.size;
  assign dmem_req_o.lock = access_e2_q.lock;
  assign dmem_req_o.unlock = access_e2_q.unlock;
  assign dmem_req_o.tid = tid_e2;
  assign dmem_req_o.addr = access_e2_q.addr;
  assign dmem_req_o.wdata = access_e2_q.data;

  assign lock_closed_e2_o = valid_e2 & access_e2_q.closed;

  // E2 to W
  access_t access_e2_d;
  access_t access_e3_q;
  access_t access_w_q;

  always_comb begin
    access_e2_d = access_e2_q;
    access_e2_d.load = valid_e2 & access_e2_q.load;
    access_e2_d.store = valid_e2 & access_e2_q.store;
    access_e2_d.lock = valid_e2 & access_e2_q.lock;
    access_e2_d.unlock = valid_e2 & access_e2_q.unlock;
    access_e2_d.closed = valid_e2 & access_e2_q.closed;
    access_e2_d.sent = req_e2;
    access_e2_d.replay = valid_e2 & replay_e2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_e3_q <= '0;
      access_w_q  <= '0;
    end else begin
      access_e3_q <= access_e2_d;
      access_w_q  <= access_e3_q;
    end
  end

  // W
  logic             valid_w;
  tid_t             tid_w;
  logic             load_w;
  logic             store_w;
  logic             lock_w;
  logic             unlock_w;
  rsp_code_e        code_w;
  logic      [63:0] raw_w;
  logic      [63:0] load_data_w;

  assign valid_w = pipe_i[StW].valid;
  assign tid_w   = pipe_i[StW].tid;
  assign load_w  = valid_w & access_w_q.load;
  assign store_w = valid_w & access_w_q.store;
  assign lock_w  = valid_w & access_w_q.lock;
  assign unlock_w = valid_w & access_w_q.unlock;

  // A closed lock-read was never sent, so it is answered RETRY here and takes
  // no lock, which leaves its write micro-op with nothing to send.
  assign code_w  = access_w_q.closed ? RSP_RETRY
                 : access_w_q.replay ? RSP_OK : dmem_rsp_i.code;
  assign raw_w   = access_w_q.replay ? kept_q[tid_w] : dmem_rsp_i.rdata;

  // load extension
  always_comb begin
    unique case (access_w_q.size)
      SZ_B:    load_data_w = {32'd0, {24{access_w_q.sign & raw_w[7]}}, raw_w[7:0]};
      SZ_H:    load_data_w = {32'd0, {16{access_w_q.sign & raw_w[15]}}, raw_w[15:0]};
      SZ_W:    load_data_w = {32'd0, raw_w[31:0]};
      default: load_data_w = raw_w;
    endcase
  end

  assign ld_w_o.en = load_w & access_w_q.d.en;
  assign ld_w_o.pair = access_w_q.d.pair;
  assign ld_w_o.id = access_w_q.d.id;
  assign ld_w_o.data = load_data_w;

  // The write-unlock is never retried, so it stays out of the outcome and
  // only reports its store to the trace.
  assign stat_w_o.active = load_w | store_w | lock_w;
  assign stat_w_o.code = code_w;

  if (TRACE) begin : g_trace
    assign st_w_o.en = (store_w & (code_w == RSP_OK)) | unlock_w;
    assign st_w_o.addr = access_w_q.addr;
    assign st_w_o.size = access_w_q.size;
    assign st_w_o.data = access_w_q.data;
  end else begin : g_no_trace
    assign st_w_o = '0;
  end

  // lock-read capture
  logic [31:0] locked_mask_w;

  always_comb begin
    unique case (access_w_q.size)
      SZ_B:    locked_mask_w = 32'h0000_00ff;
      SZ_H:    locked_mask_w = 32'h0000_ffff;
      default: locked_mask_w = 32'hffff_ffff;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= '0;
    end else begin
      locked_q.valid <= lock_w & (code_w == RSP_OK);
      locked_q.tid <= tid_w;
      locked_q.mop <= access_w_q.mop;
      locked_q.addr <= access_w_q.addr;
      locked_q.operand <= access_w_q.data[31:0];
      locked_q.data <= raw_w[31:0] & locked_mask_w;
    end
  end

  // replay entries
  logic [MaxThreads-1:0] park;
  logic [MaxThreads-1:0] keep;

  for (genvar t = 0; t < MaxThreads; t++) begin : g_entry
    logic finish;
    logic consume;

    assign park[t] = wdec_i.valid & wdec_i.park & (wdec_i.tid == tid_t'(t));
    assign keep[t] = park[t] & load_w & (tid_w == tid_t'(t)) & (code_w == RSP_OK);
    assign finish = (wdec_i.valid & (wdec_i.commit | wdec_i.exc) & (wdec_i.tid == tid_t'(t)))
                  | (abandon_i.valid & (abandon_i.tid == tid_t'(t)));

    // The done bit is spent by the replay in E2. A younger load of the thread
    // can reach E2 while the replay is still in E3 or W, and must not hit.
    assign consume = valid_e2 & replay_e2 & (tid_e2 == tid_t'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[t] <= 1'b0;
      end else if (finish) begin
        done_q[t] <= 1'b0;
      end else if (park[t]) begin
        done_q[t] <= keep[t];
      end else if (consume) begin
        done_q[t] <= 1'b0;
      end
    end

    // data only, read while the done bit is set, so it is left out of reset
    always_ff @(posedge clk_i) begin
      if (keep[t]) begin
        kept_q[t] <= raw_w;
      end
    end

    `EEL_ASSERT(ReplaySetOnPark, $rose(done_q[t]) |-> $past(park[t]))
    `EEL_ASSERT(ReplayOnlyLoad, $rose(done_q[t]) |-> $past(load_w && (tid_w == tid_t'(t))))
  end

  // unused micro-op fields
  logic unused;

  assign unused = ^{r_uop_i.cond, r_uop_i.a, r_uop_i.b, r_uop_i.c, r_uop_i.d_long,
                    r_uop_i.pd_long, r_uop_i.usr_wr, r_uop_i.hist_wr, r_uop_i.fl,
                    uop_e1_q.mem.msel, access_w_q.data[63:32],
                    opnd_i.a[63:32], opnd_i.b[63:32], pipe_i[StE1].tid, pipe_i[StE3],
                    pipe_i[StR].tid, wdec_i.is_wait, wdec_i.cause,
                    wdec_i.pc};

  // checks
  logic [2:0] align_bits;

  always_comb begin
    unique case (dmem_req_o.size)
      SZ_H:    align_bits = {2'b00, dmem_req_o.addr[0]};
      SZ_W:    align_bits = {1'b0, dmem_req_o.addr[1:0]};
      default: align_bits = 3'd0;
    endcase
  end

  `EEL_ASSERT(PortInRange, PORT < NumPorts)
  `EEL_ASSERT(ReqOnlyValid, dmem_req_o.valid |-> pipe_i[StE2].valid)
  `EEL_ASSERT(NoReqInReset, !rst_ni |-> !dmem_req_o.valid, clk_i, 1'b1)
  `EEL_ASSERT_KNOWN(ReqValidKnown, dmem_req_o.valid)
  `EEL_ASSERT_KNOWN(LoadEnKnown, ld_w_o.en)
  `EEL_ASSERT(ReqAligned, dmem_req_o.valid |-> (align_bits == 3'd0))
  `EEL_ASSERT(ReqLockRead, dmem_req_o.valid && dmem_req_o.lock |-> !dmem_req_o.we && !dmem_req_o.unlock)
  `EEL_ASSERT(ReqUnlockWrite, dmem_req_o.valid && dmem_req_o.unlock |-> dmem_req_o.we)
  `EEL_ASSERT(ReqMemopSize, dmem_req_o.valid && (dmem_req_o.lock || dmem_req_o.unlock)
                            |-> dmem_req_o.size != SZ_D)
  `EEL_ASSERT(AccessOneKind, $onehot0({access_e2_q.load, access_e2_q.store, access_e2_q.lock,
                                       access_e2_q.unlock}))
  `EEL_ASSERT(UnlockNeverRetried, unlock_w |-> dmem_rsp_i.valid && dmem_rsp_i.code == RSP_OK)
  `EEL_ASSERT(LockThenWrite, lock_w && code_w == RSP_OK |=> unlock_e1 && pipe_i[StE1].tid == $past(tid_w))
  `EEL_ASSERT(WriteNoAccess, write_e1 |-> !access_e1)
  `EEL_ASSERT(RspOnlyAfterReq, dmem_rsp_i.valid |-> access_w_q.sent)
  `EEL_ASSERT(ReqAnswered, access_w_q.sent |-> dmem_rsp_i.valid)
  `EEL_ASSERT(ReplayNotSent, access_w_q.replay |-> !access_w_q.sent)
  `EEL_ASSERT(ClosedOnlyLock, lock_closed_e2_o |-> access_e2_q.lock
                              && access_e2_q.addr[31:18] == '0)
  `EEL_ASSERT(ClosedNotSent, lock_closed_e2_o |-> !dmem_req_o.valid)
  `EEL_ASSERT(ClosedNotSentW, access_w_q.closed |-> !access_w_q.sent)
  `EEL_ASSERT(ClosedRetry, lock_w && access_w_q.closed
                           |-> stat_w_o.active && stat_w_o.code == RSP_RETRY)
  `EEL_ASSERT(ClosedNoUnlock, lock_w && access_w_q.closed |=> !unlock_e1 && !locked_q.valid)
  `EEL_ASSERT(LockNotDouble, access_e1 && uop_e1_q.mem.memop |-> uop_e1_q.mem.size != SZ_D)

endmodule
