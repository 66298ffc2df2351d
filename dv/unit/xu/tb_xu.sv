module tb_xu
  import eel_pkg::*;
;

  import "DPI-C" function void xu_model(
    input  int              op,
    input  int              aux,
    input  longint unsigned a,
    input  longint unsigned b,
    input  longint unsigned c,
    input  int unsigned     hist,
    output longint unsigned result,
    output int              pred,
    output int              ovf,
    output int unsigned     hist_out,
    output int              macs
  );

  import "DPI-C" function void alu_model(
    input  int              op,
    input  int unsigned     a,
    input  int unsigned     b,
    input  int unsigned     imm,
    input  int unsigned     preds,
    input  int              ps,
    input  int              pt,
    input  int              sel,
    output longint unsigned result,
    output int              pred
  );

  localparam int unsigned RandomPerCase = 150;
  localparam int unsigned AluTxns = 40000;
  localparam int unsigned Depth = 8;

  typedef struct {
    logic                     valid;
    int                       kill;
    uop_t                     uop;
    opnd_t                    opnd;
    logic [NumPreds-1:0][7:0] preds;
    logic [31:0]              hist;
    logic                     en_e1;
    pres_t                    cmp;
    lane_t                    lane_e2;
    pres_t                    pred_e2;
    xu_w_t                    w;
    logic [3:0]               macs;
  } txn_t;

  logic                      clk;
  logic                      rst_n;

  uop_t                      r_uop;
  pipe_t                     pipe;
  opnd_t                     opnd;
  logic  [NumPreds-1:0][7:0] preds;
  logic  [        31:0]      hist;
  logic                      en_e1;
  pres_t                     cmp_e1;
  lane_t                     lane_e2;
  pres_t                     pred_e2;
  xu_w_t                     w;
  logic  [         3:0]      macs;

  eel_xu #(
      .SLOT(SlotX1)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .r_uop_i(r_uop),
      .pipe_i(pipe),
      .opnd_i(opnd),
      .preds_i(preds),
      .hist_i(hist),
      .en_e1_i(en_e1),
      .cmp_e1_o(cmp_e1),
      .lane_e2_o(lane_e2),
      .pred_e2_o(pred_e2),
      .w_o(w),
      .macs_o(macs)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  txn_t stage   [Depth];
  int   errors;
  int   checked;
  int   seed;
  int   sat_seen[   64];
  int   ops_seen[   64];

  // operand generators
  function automatic logic [15:0] edge_half();
    logic [15:0] set[8] = '{
        16'h8000,
        16'h7FFF,
        16'h0000,
        16'hFFFF,
        16'h0001,
        16'h4000,
        16'h8001,
        16'hC000
    };
    if ($urandom_range(3) == 0) return 16'($urandom);
    return set[$urandom_range(7)];
  endfunction

  function automatic logic [7:0] edge_byte();
    logic [7:0] set[6] = '{8'h80, 8'h7F, 8'h00, 8'hFF, 8'h01, 8'hFE};
    if ($urandom_range(3) == 0) return 8'($urandom);
    return set[$urandom_range(5)];
  endfunction

  function automatic logic [31:0] edge_word();
    logic [31:0] set[6] = '{
        32'h8000_0000,
        32'h7FFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'h0000_0001,
        32'h4000_0000
    };
    if ($urandom_range(3) == 0) return $urandom;
    return set[$urandom_range(5)];
  endfunction

  function automatic logic [63:0] operand(int mode);
    logic [63:0] v;
    unique case (mode)
      0: v = {$urandom, $urandom};
      1: for (int k = 0; k < 4; k++) v[k*16+:16] = edge_half();
      2: for (int k = 0; k < 8; k++) v[k*8+:8] = edge_byte();
      3: for (int k = 0; k < 2; k++) v[k*32+:32] = edge_word();
      4: v = 64'h8000_8000_8000_8000;
      5: begin
        logic [15:0] tie[5] = '{16'h4000, 16'h0001, 16'h8000, 16'hC000, 16'h0003};
        for (int k = 0; k < 4; k++) v[k*16+:16] = tie[$urandom_range(4)];
      end
      6: begin
        logic [63:0] big[4] = '{
            64'h7FFF_FFFF_FFFF_FFFF,
            64'h8000_0000_0000_0000,
            64'h7FFF_FFFF_7FFF_FFFF,
            64'h8000_0000_8000_0000
        };
        v = big[$urandom_range(3)];
      end
      default: v = {$urandom, $urandom};
    endcase
    return v;
  endfunction

  function automatic logic [4:0] aux_mask(xu_op_e op);
    unique case (op)
      XU_VADD, XU_VSUB, XU_VFIR, XU_VMPYH, XU_VMPYWH: return 5'b00111;
      XU_VMAX, XU_VMIN, XU_VMAXU, XU_VMINU, XU_VCMPEQ, XU_VCMPGT, XU_VCMPGTU, XU_VASL, XU_VASR,
      XU_VLSR, XU_VDMPY:
      return 5'b00011;
      XU_MPY: return 5'b01001;
      XU_CMPY, XU_VRSAD: return 5'b00001;
      XU_VACS: return 5'b00100;
      default: return 5'b00000;
    endcase
  endfunction

  function automatic logic is_pair_result(xu_op_e op);
    return !(op inside {XU_MPYI, XU_CMPY, XU_LMSMAC, XU_VACS, XU_VCMPEQ, XU_VCMPGT, XU_VCMPGTU});
  endfunction

  function automatic txn_t empty_txn();
    txn_t t;
    t.valid = 1'b0;
    t.kill = Depth;
    t.uop = '0;
    t.opnd = '0;
    t.preds = '0;
    t.hist = '0;
    t.en_e1 = 1'b0;
    t.cmp = '0;
    t.lane_e2 = '0;
    t.pred_e2 = '0;
    t.w = '0;
    t.macs = '0;
    return t;
  endfunction

  function automatic int pick_kill();
    if ($urandom_range(15) != 0) return Depth;
    return $urandom_range(StE2, StW);
  endfunction

  function automatic txn_t xu_txn(xu_op_e op, logic [4:0] aux, logic [63:0] a, logic [63:0] b,
                                  logic [63:0] c);
    txn_t            t;
    longint unsigned result;
    int              pred;
    int              ovf;
    int unsigned     hist_out;
    int              macs_count;
    logic            vcmp;
    t = empty_txn();
    t.valid = 1'b1;
    t.kill = pick_kill();
    t.uop.cls = UC_XU;
    t.uop.op = 6'(op);
    t.uop.aux = aux;
    t.uop.d.en = 1'b1;
    t.uop.d.pair = is_pair_result(op);
    t.uop.d.id = 6'($urandom_range(0, 15) * 2);
    t.uop.pd = 2'($urandom);
    t.opnd.a = a;
    t.opnd.b = b;
    t.opnd.c = c;
    t.preds = {$urandom};
    t.hist = $urandom;
    t.en_e1 = 1'($urandom);
    vcmp = op inside {XU_VCMPEQ, XU_VCMPGT, XU_VCMPGTU};
    if (vcmp) begin
      t.uop.d = '0;
      t.uop.pd_long = 1'b1;
    end

    xu_model(int'(op), int'(aux), a, b, c, t.hist, result, pred, ovf, hist_out, macs_count);

    t.w.lane.en = !vcmp;
    t.w.lane.pair = t.uop.d.pair;
    t.w.lane.id = t.uop.d.id;
    t.w.lane.data = result;
    t.w.pred.en = vcmp;
    t.w.pred.pd = t.uop.pd;
    t.w.pred.val = 8'(pred);
    t.w.usr_set = 1'(ovf);
    t.w.hist_en = (op == XU_VACS);
    t.w.hist = hist_out;
    t.macs = 4'(macs_count);
    return t;
  endfunction

  function automatic txn_t alu_txn();
    txn_t            t;
    longint unsigned result;
    int              pred;
    alu_op_e         op;
    logic            pred_op;
    t = empty_txn();
    t.valid = 1'b1;
    t.kill = pick_kill();
    op = alu_op_e'($urandom_range(int'(ALU_ADD), int'(ALU_MOVHI)));
    pred_op = op inside {ALU_CMPEQ, ALU_CMPGT, ALU_CMPGTU, ALU_PAND, ALU_POR, ALU_PXOR, ALU_PNOT};
    t.uop.cls = UC_ALU;
    t.uop.op = 6'(op);
    t.uop.b_imm = ($urandom_range(3) == 0);
    t.uop.imm = ($urandom_range(1) == 0) ? $urandom : 32'(signed'(12'($urandom)));
    t.uop.ps = 2'($urandom);
    t.uop.pt = 2'($urandom);
    t.uop.pd_en = pred_op;
    t.uop.pd = 2'($urandom);
    t.uop.d.en = !pred_op;
    t.uop.d.pair = (op == ALU_COMB);
    t.uop.d.id = 6'($urandom_range(0, 35));
    t.opnd.a = {$urandom, ($urandom_range(1) == 0) ? $urandom : edge_word()};
    t.opnd.b = {$urandom, ($urandom_range(1) == 0) ? $urandom : edge_word()};
    if ($urandom_range(7) == 0) t.opnd.b[31:0] = t.opnd.a[31:0];
    t.opnd.c = {$urandom, $urandom};
    t.preds  = {$urandom};
    t.hist   = $urandom;
    t.en_e1  = 1'($urandom);

    // the decoder places the movhi immediate in the high half
    if (op == ALU_MOVHI) t.uop.imm[15:0] = 16'd0;

    alu_model(int'(op), t.opnd.a[31:0], t.uop.b_imm ? t.uop.imm : t.opnd.b[31:0],
              (op == ALU_MOVHI) ? t.uop.imm >> 16 : t.uop.imm, t.preds, int'(t.uop.ps),
              int'(t.uop.pt), int'(t.en_e1), result, pred);

    t.cmp.en = pred_op;
    t.cmp.pd = t.uop.pd;
    t.cmp.val = 8'(pred);
    t.lane_e2.en = !pred_op && (t.en_e1 || op == ALU_MUX);
    t.lane_e2.pair = t.uop.d.pair;
    t.lane_e2.id = t.uop.d.id;
    t.lane_e2.data = result;
    t.pred_e2.en = pred_op && t.en_e1;
    t.pred_e2.pd = t.uop.pd;
    t.pred_e2.val = 8'(pred);
    return t;
  endfunction

  function automatic logic alive(txn_t t, int st);
    return t.valid && st < t.kill;
  endfunction

  // comparisons
  task automatic fail(string what, string detail);
    errors++;
    if (errors <= 20) $display("ERROR %s %s", what, detail);
  endtask

  task automatic check_pres(string what, pres_t got, pres_t exp, txn_t t);
    checked++;
    if (got.en !== exp.en || (exp.en && (got.pd !== exp.pd || got.val !== exp.val))) begin
      fail(what, $sformatf("op %0d got %p exp %p a %h b %h", t.uop.op, got, exp, t.opnd.a, t.opnd.b
           ));
    end
  endtask

  task automatic check_lane(string what, lane_t got, lane_t exp, txn_t t);
    checked++;
    if (got.en !== exp.en ||
        (exp.en && (got.pair !== exp.pair || got.id !== exp.id || got.data !== exp.data))) begin
      fail(what, $sformatf(
           "cls %0d op %0d aux %b got %h exp %h a %h b %h c %h",
           t.uop.cls,
           t.uop.op,
           t.uop.aux,
           got.data,
           exp.data,
           t.opnd.a,
           t.opnd.b,
           t.opnd.c
           ));
    end
  endtask

  task automatic check_outputs();
    txn_t  t;
    pres_t no_pred;
    lane_t no_lane;
    xu_w_t exp_w;
    no_pred = '0;
    no_lane = '0;

    t = stage[StE1];
    check_pres("cmp_e1", cmp_e1, alive(t, StE1) ? t.cmp : no_pred, t);

    t = stage[StE2];
    check_lane("lane_e2", lane_e2, alive(t, StE2) ? t.lane_e2 : no_lane, t);
    check_pres("pred_e2", pred_e2, alive(t, StE2) ? t.pred_e2 : no_pred, t);

    t = stage[StW];
    exp_w = alive(t, StW) ? t.w : '0;
    check_lane("w.lane", w.lane, exp_w.lane, t);
    check_pres("w.pred", w.pred, exp_w.pred, t);
    checked++;
    if (w.usr_set !== exp_w.usr_set || w.hist_en !== exp_w.hist_en ||
        (exp_w.hist_en && w.hist !== exp_w.hist)) begin
      fail("w.flags", $sformatf(
           "op %0d aux %b usr %b/%b hist_en %b/%b hist %h/%h a %h b %h c %h",
           t.uop.op,
           t.uop.aux,
           w.usr_set,
           exp_w.usr_set,
           w.hist_en,
           exp_w.hist_en,
           w.hist,
           exp_w.hist,
           t.opnd.a,
           t.opnd.b,
           t.opnd.c
           ));
    end
    checked++;
    if (macs !== (alive(t, StW) ? t.macs : 4'd0)) begin
      fail("macs", $sformatf("op %0d got %0d exp %0d", t.uop.op, macs, t.macs));
    end
    if (alive(t, StW) && t.uop.cls == UC_XU) begin
      ops_seen[t.uop.op]++;
      if (exp_w.usr_set) sat_seen[t.uop.op]++;
    end
  endtask

  // one cycle, with stage[k] in pipeline stage k
  task automatic step(txn_t next);
    for (int k = Depth - 1; k > 0; k--) stage[k] = stage[k-1];
    stage[0] = next;

    r_uop = stage[0].uop;
    for (int st = 0; st < NumStages; st++) begin
      pipe[st].valid = alive(stage[st], st);
      pipe[st].tid   = '0;
    end
    opnd  = stage[StE1].opnd;
    preds = stage[StE1].preds;
    hist  = stage[StE1].hist;
    en_e1 = stage[StE1].en_e1;

    #1;
    check_outputs();
    @(posedge clk);
    #1;
  endtask

  task automatic random_case(xu_op_e op, logic [4:0] aux);
    for (int n = 0; n < RandomPerCase; n++) begin
      int mode_a = $urandom_range(6);
      int mode_b = (mode_a == 4 || mode_a == 5) ? mode_a : $urandom_range(6);
      int mode_c = ($urandom_range(1) == 1) ? 6 : $urandom_range(3);
      step(xu_txn(op, aux, operand(mode_a), operand(mode_b), operand(mode_c)));
      if ($urandom_range(7) == 0) step(empty_txn());
    end
  endtask

  // directed boundary cases
  task automatic directed();
    step(xu_txn(XU_VMPYH, 5'b00111, 64'h8000_8000_8000_8000, 64'h8000_8000_8000_8000, 64'd0));
    step(xu_txn(XU_VMPYH, 5'b00011, 64'h8000_8000_8000_8000, 64'h8000_8000_8000_8000, 64'd0));
    step(xu_txn(XU_VMPYH, 5'b00011, 64'h4000_4000_4000_4000, 64'h0001_0001_0003_0001, 64'd0));
    step(xu_txn(XU_VMPYH, 5'b00001, 64'h8000_8000_8000_8000, 64'h0001_FFFF_0001_FFFF, 64'd0));
    step(xu_txn(XU_VMPYWH, 5'b00111, 64'h8000_0000_8000_0000, 64'h0000_0000_8000_8000, 64'd0));
    step(xu_txn(XU_CMPY, 5'b00000, 64'h8000_8000, 64'h7FFF_8000, 64'd0));
    step(xu_txn(XU_CMPY, 5'b00001, 64'h8000_8000, 64'h8000_8000, 64'd0));
    step(xu_txn(XU_LMSMAC, 5'b00000, 64'h8000, 64'h8000_8000, 64'h7FFF_7FFF));
    step(xu_txn(XU_LMSMAC, 5'b00000, 64'h7FFF, 64'h8000_7FFF, 64'h8000_8000));
    step(xu_txn(XU_VFIR, 5'b00111, 64'h8000_8000_8000, 64'h8000_8000, 64'h7FFF_FFFF_7FFF_FFFF));
    step(xu_txn(XU_VFIR, 5'b00011, 64'h8000_8000_8000, 64'h8000_8000, 64'h7FFF_FFFF_7FFF_FFFF));
    step(xu_txn(
         XU_VDMPY,
         5'b00011,
         64'h8000_8000_8000_8000,
         64'h8000_8000_8000_8000,
         64'h7FFF_FFFF_FFFF_FFFF
         ));
    step(xu_txn(XU_MPY, 5'b00001, 64'h8000_0000, 64'h8000_0000, 64'h7FFF_FFFF_FFFF_FFFF));
    step(xu_txn(XU_MPY, 5'b01001, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF));
    step(xu_txn(
         XU_VRSAD,
         5'b00001,
         64'hFF00_FF00_FF00_FF00,
         64'h00FF_00FF_00FF_00FF,
         64'hFFFF_FFFF_FFFF_FFFF
         ));
    step(xu_txn(XU_VACS, 5'b00100, 64'h8000_7FFF, 64'h7FFF, 64'd0));
    step(xu_txn(XU_VACS, 5'b00000, 64'h8000_7FFF, 64'h7FFF, 64'd0));
    for (int z = 0; z < 4; z++) begin
      step(xu_txn(XU_VADD, 5'(4 | z), 64'h7FFF_FFFF_7FFF_7F7F, 64'h0000_0001_0001_0101, 64'd0));
      step(xu_txn(XU_VSUB, 5'(4 | z), 64'h8000_0000_8000_8080, 64'h0000_0001_0001_0101, 64'd0));
      step(xu_txn(XU_VADD, 5'(4 | z), 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'd0));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    checked = 0;
    for (int k = 0; k < 64; k++) begin
      sat_seen[k] = 0;
      ops_seen[k] = 0;
    end
    for (int k = 0; k < Depth; k++) stage[k] = empty_txn();
    r_uop = '0;
    pipe  = '0;
    opnd  = '0;
    preds = '0;
    hist  = '0;
    en_e1 = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    directed();

    // every op with every legal aux value
    for (int op = 0; op < 26; op++) begin
      logic [4:0] mask;
      if (op == 15) continue;
      mask = aux_mask(xu_op_e'(op));
      for (int aux = 0; aux < 32; aux++) begin
        if ((5'(aux) & ~mask) != 0) continue;
        random_case(xu_op_e'(op), 5'(aux));
      end
    end

    // ALU32 mixed with XU traffic
    for (int n = 0; n < AluTxns; n++) begin
      if ($urandom_range(3) == 0) begin
        xu_op_e op;
        do op = xu_op_e'($urandom_range(0, 25)); while (op == 15);
        step(xu_txn(
             op,
             5'($urandom) & aux_mask(
                 op
             ),
             operand(
                 $urandom_range(6)
             ),
             operand(
                 $urandom_range(6)
             ),
             operand(
                 $urandom_range(6))
             ));
      end else if ($urandom_range(7) == 0) begin
        step(empty_txn());
      end else begin
        step(alu_txn());
      end
    end
    repeat (Depth) step(empty_txn());

    for (int k = 0; k < 26; k++) begin
      if (k != 15 && ops_seen[k] == 0) fail("coverage", $sformatf("op %0d never reached W", k));
    end

    // saturation must have been reached for every op that can saturate
    foreach (sat_seen[k]) begin
      if (xu_op_e'(k) inside {XU_VADD, XU_VSUB, XU_VFIR, XU_VMPYH, XU_VMPYWH, XU_CMPY, XU_LMSMAC,
                              XU_VACS} && sat_seen[k] == 0) begin
        fail("coverage", $sformatf("op %0d never saturated", k));
      end
    end

    if (errors == 0) $display("TB PASS xu seed %0d, %0d checks", seed, checked);
    else $display("TB FAIL xu seed %0d, %0d checks, %0d errors", seed, checked, errors);
    $finish;
  end

endmodule
