module eel_decode_slot
  import eel_pkg::*;
#(
    parameter bit OPERATION = 1'b1,
    parameter bit SUMMARY = 1'b1,
    localparam int unsigned NumCrs = 19
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        valid_i,
    input logic        word_valid_i,
    input logic [27:0] word_i,
    input logic        sub_valid_i,
    input logic [13:0] sub_i,

    output uop_t                uop_o,
    output logic                ill_o,
    output logic [  NumCrs-1:0] cr_wr_o,
    output logic                cr_rd_o,
    output logic [NumPreds-1:0] prd_o,
    output logic [NumPreds-1:0] pwr_all_o,
    output logic                usr_rd_o,
    output logic                usr_tfr_o,
    output logic                hist_rd_o,
    output logic                cs_rd_o
);

  `include "eel_assert.svh"

  typedef logic [NumCrs-1:0] cr_mask_t;

  typedef struct packed {
    uop_t                uop;
    logic                ill;
    cr_mask_t            cr_wr;
    logic                cr_rd;
    logic [NumPreds-1:0] prd;
    logic [NumPreds-1:0] pwr_all;
    logic                usr_rd;
    logic                usr_tfr;
    logic                hist_rd;
    logic                cs_rd;
  } slot_dec_t;

  function automatic reg_ref_t gpr(input logic [4:0] num, input logic pair);
    reg_ref_t r;
    r.en   = 1'b1;
    r.pair = pair;
    r.id   = {1'b0, num};
    return r;
  endfunction

  function automatic reg_ref_t spr(input reg_id_t id);
    reg_ref_t r;
    r.en   = 1'b1;
    r.pair = 1'b0;
    r.id   = id;
    return r;
  endfunction

  function automatic cond_t cond_field(input logic [4:0] f);
    cond_t c;
    c.en = f[4];
    c.neg = f[4] & f[3];
    c.is_new = f[4] & f[2];
    c.pred = f[4] ? f[1:0] : 2'd0;
    return c;
  endfunction

  function automatic logic [NumPreds-1:0] pbit(input logic [1:0] p);
    logic [NumPreds-1:0] m;
    m = '0;
    m[p] = 1'b1;
    return m;
  endfunction

  function automatic mem_size_e type_size(input logic [3:0] t);
    unique case (t)
      4'd0, 4'd1, 4'd8: return SZ_B;
      4'd2, 4'd3, 4'd9: return SZ_H;
      4'd4, 4'd10:      return SZ_W;
      default:          return SZ_D;
    endcase
  endfunction

  function automatic logic [31:0] scale(input logic [31:0] v, input mem_size_e sz);
    return v << sz;
  endfunction

  // memory access fields common to forms a, b and c
  function automatic slot_dec_t mem_access(input slot_dec_t s, input logic [3:0] typ,
                                           input logic [4:0] rt);
    slot_dec_t r;
    r = s;
    r.uop.cls = UC_MEM;
    r.uop.mem.size = type_size(typ);
    r.uop.mem.load = ~typ[3];
    r.uop.mem.store = typ[3];
    r.uop.mem.sign = (typ == 4'd0) || (typ == 4'd2);
    if ((typ > 4'd5 && typ < 4'd8) || typ > 4'd11) r.ill = 1'b1;
    if (r.uop.mem.size == SZ_D && rt[0]) r.ill = 1'b1;
    if (typ[3]) begin
      r.uop.c = gpr(rt, r.uop.mem.size == SZ_D);
    end else begin
      r.uop.d = gpr(rt, r.uop.mem.size == SZ_D);
      r.uop.d_long = 1'b1;
    end
    return r;
  endfunction

  function automatic slot_dec_t dec_alu(input logic [25:0] w);
    slot_dec_t s;
    logic [4:0] func;
    logic [4:0] rd;
    logic [4:0] rs;
    logic [4:0] rt;
    logic [2:0] iop;
    logic [11:0] imm12;
    s = '0;
    s.uop.cls = UC_ALU;

    // register form
    if (!w[25]) begin
      func = w[24:20];
      rd = w[19:15];
      rs = w[14:10];
      rt = w[9:5];
      s.uop.op = {1'b0, func};
      s.uop.cond = cond_field(w[4:0]);
      unique case (func) inside
        5'd0: s.uop = '0;
        [5'd1 : 5'd13]: begin
          s.uop.a = gpr(rs, 1'b0);
          s.uop.b = gpr(rt, 1'b0);
          s.uop.d = gpr(rd, 1'b0);
        end
        [5'd14 : 5'd16]: begin
          s.uop.a = gpr(rs, 1'b0);
          s.uop.b = gpr(rt, 1'b0);
          s.uop.pd_en = 1'b1;
          s.uop.pd = rd[1:0];
          if (rd[4:2] != '0) s.ill = 1'b1;
        end
        5'd17: begin
          s.uop.cond.en = 1'b1;
          s.uop.cond.neg = w[3];
          s.uop.cond.is_new = w[2];
          s.uop.cond.pred = w[1:0];
          s.uop.a = gpr(rs, 1'b0);
          s.uop.b = gpr(rt, 1'b0);
          s.uop.d = gpr(rd, 1'b0);
          if (w[4]) s.ill = 1'b1;
        end
        5'd18: begin
          s.uop.a = gpr(rs, 1'b0);
          s.uop.b = gpr(rt, 1'b0);
          s.uop.d = gpr(rd, 1'b1);
          if (rd[0]) s.ill = 1'b1;
        end
        5'd19, [5'd24 : 5'd27]: begin
          s.uop.a = gpr(rs, 1'b0);
          s.uop.d = gpr(rd, 1'b0);
        end
        [5'd20 : 5'd23]: begin
          s.uop.ps = rs[1:0];
          s.uop.pt = (func == 5'd23) ? 2'd0 : rt[1:0];
          s.uop.pd_en = 1'b1;
          s.uop.pd = rd[1:0];
          s.prd = pbit(rs[1:0]) | ((func == 5'd23) ? '0 : pbit(rt[1:0]));
          if (rd[4:2] != '0 || rs[4:2] != '0 || rt[4:2] != '0) s.ill = 1'b1;
        end
        default: s.ill = 1'b1;
      endcase
      return s;
    end

    // immediate form
    iop = w[24:22];
    rd = w[21:17];
    rs = w[16:12];
    imm12 = w[11:0];
    s.uop.a = gpr(rs, 1'b0);
    s.uop.b_imm = 1'b1;
    s.uop.imm = {{20{imm12[11]}}, imm12};
    s.uop.d = gpr(rd, 1'b0);
    unique case (iop)
      3'd0: s.uop.op = ALU_ADD;
      3'd1: s.uop.op = ALU_AND;
      3'd2: s.uop.op = ALU_OR;
      3'd3: begin
        unique case (imm12[6:5])
          2'd0: s.uop.op = ALU_SLL;
          2'd1: s.uop.op = ALU_SRL;
          default: s.uop.op = ALU_SRA;
        endcase
        s.uop.imm = {27'd0, imm12[4:0]};
        if (imm12[6:5] == 2'd3 || imm12[11:7] != '0) s.ill = 1'b1;
      end
      3'd4, 3'd5, 3'd6: begin
        s.uop.op = (iop == 3'd4) ? ALU_CMPEQ : (iop == 3'd5) ? ALU_CMPGT : ALU_CMPGTU;
        if (iop == 3'd6) s.uop.imm = {20'd0, imm12};
        s.uop.d = '0;
        s.uop.pd_en = 1'b1;
        s.uop.pd = rd[1:0];
        if (rd[4:2] != '0) s.ill = 1'b1;
      end
      default: begin
        // movhi keeps the low half of rd, so the immediate is placed in the high half
        if (w[16]) begin
          s.uop.op  = ALU_MOVHI;
          s.uop.a   = gpr(rd, 1'b0);
          s.uop.imm = {w[15:0], 16'd0};
        end else begin
          s.uop.op  = ALU_MOVI;
          s.uop.a   = '0;
          s.uop.imm = {{16{w[15]}}, w[15:0]};
        end
      end
    endcase
    return s;
  endfunction

  function automatic slot_dec_t dec_mem(input logic [25:0] w);
    slot_dec_t s;
    s = '0;
    unique case (w[25:24])
      // base plus immediate, optional post-increment
      2'd0: begin
        s = mem_access(s, w[23:20], w[18:14]);
        s.uop.a = gpr(w[13:9], 1'b0);
        s.uop.imm = scale({{23{w[8]}}, w[8:0]}, s.uop.mem.size);
        if (w[19]) begin
          s.uop.mem.mode = AM_POSTI;
          s.uop.base_upd = gpr(w[13:9], 1'b0);
        end else begin
          s.uop.mem.mode = AM_IMM;
        end
      end

      // register modes
      2'd1: begin
        s = mem_access(s, w[23:20], w[17:13]);
        s.uop.a = gpr(w[12:8], 1'b0);
        s.uop.mem.msel = w[3];
        if (w[2:0] != '0) s.ill = 1'b1;
        unique case (w[19:18])
          2'd0: begin
            s.uop.mem.mode = AM_REG;
            s.uop.b = gpr(w[7:3], 1'b0);
            s.uop.mem.msel = 1'b0;
          end
          default: begin
            s.uop.mem.mode = (w[19:18] == 2'd1) ? AM_POSTM : (w[19:18] == 2'd2) ? AM_CIRC : AM_BREV;
            s.uop.b = spr(w[3] ? IdM1 : IdM0);
            s.uop.base_upd = gpr(w[12:8], 1'b0);
            s.cs_rd = (w[19:18] == 2'd2);
            if (w[7:4] != '0) s.ill = 1'b1;
          end
        endcase
      end

      // conditional base plus immediate
      2'd2: begin
        s = mem_access(s, w[23:20], w[19:15]);
        s.uop.a = gpr(w[14:10], 1'b0);
        s.uop.cond = cond_field(w[9:5]);
        s.uop.mem.mode = AM_IMM;
        s.uop.imm = scale({27'd0, w[4:0]}, s.uop.mem.size);
      end

      // memop
      default: begin
        s.uop.cls = UC_MEM;
        s.uop.mem.memop = 1'b1;
        s.uop.mem.mop = memop_e'(w[23:22]);
        s.uop.mem.size = mem_size_e'(w[21:20]);
        s.uop.mem.mode = AM_IMM;
        s.uop.mem.mop_imm = w[19];
        s.uop.a = gpr(w[18:14], 1'b0);
        s.uop.imm = scale({26'd0, w[13:8]}, mem_size_e'(w[21:20]));
        if (w[19]) s.uop.aux = w[7:3];
        else s.uop.c = gpr(w[7:3], 1'b0);
        if (w[21:20] == 2'd3 || w[2:0] != '0) s.ill = 1'b1;
      end
    endcase
    return s;
  endfunction

  function automatic slot_dec_t dec_flow(input logic [25:0] w);
    slot_dec_t s;
    logic [3:0] fop;
    logic [4:0] crn;
    s = '0;
    fop = w[25:22];
    crn = w[16:12];
    s.uop.cls = UC_FLOW;
    s.uop.fl.op = flow_op_e'(fop);
    unique case (fop)
      4'd0, 4'd1: begin
        s.uop.cond = cond_field(w[21:17]);
        s.uop.imm  = {{13{w[16]}}, w[16:0], 2'b00};
        if (fop == 4'd1) s.uop.d = spr(IdLink);
      end
      4'd2, 4'd3: begin
        s.uop.cond = cond_field(w[21:17]);
        s.uop.a = gpr(w[16:12], 1'b0);
        if (fop == 4'd3) s.uop.d = spr(IdLink);
      end
      4'd4: begin
        s.uop.fl.cmp = w[21:20];
        s.uop.pd_en = 1'b1;
        s.uop.pd = w[19:18];
        s.uop.a = gpr(w[17:13], 1'b0);
        s.uop.b = gpr(w[12:8], 1'b0);
        s.uop.imm = {{22{w[7]}}, w[7:0], 2'b00};
        if (w[21:20] == 2'd3) s.ill = 1'b1;
      end
      4'd5: begin
        s.uop.fl.level = w[21];
        s.uop.fl.regcount = w[20];
        s.uop.fl.cnt = w[9:0];
        s.uop.imm = {{20{w[19]}}, w[19:10], 2'b00};
        s.cr_wr[w[21]?CR_SA1 : CR_SA0] = 1'b1;
        s.cr_wr[w[21]?CR_LC1 : CR_LC0] = 1'b1;
        if (w[20]) begin
          s.uop.a = gpr(w[4:0], 1'b0);
          if (w[9:5] != '0) s.ill = 1'b1;
        end
      end
      4'd6: begin
        s.uop.fl.cnt = {2'd0, w[7:0]};
        if (w[21:8] != '0) s.ill = 1'b1;
      end
      4'd7, 4'd8: begin
        if (w[21:0] != '0) s.ill = 1'b1;
        // rte reads ELR and SSR and writes STATUS through eel_flow at commit
        if (fop == 4'd7) begin
          s.cr_rd = 1'b1;
          s.cr_wr[CR_STATUS] = 1'b1;
        end
      end
      4'd9: begin
        s.uop.fl.cr = w[21:17];
        s.uop.a = gpr(w[16:12], 1'b0);
        unique case (w[21:17]) inside
          CR_PREDS: s.pwr_all = '1;
          CR_M0: s.uop.d = spr(IdM0);
          CR_M1: s.uop.d = spr(IdM1);
          CR_CS0: s.uop.d = spr(IdCs0);
          CR_CS1: s.uop.d = spr(IdCs1);
          CR_USR: begin
            s.cr_wr[CR_USR] = 1'b1;
            s.usr_tfr = 1'b1;
          end
          CR_PC, CR_TID, [5'd19 : 5'd31]: s.ill = 1'b1;
          default: s.cr_wr[w[21:17]] = 1'b1;
        endcase
      end
      4'd10: begin
        s.uop.fl.cr = crn;
        s.uop.d = gpr(w[21:17], 1'b0);
        unique case (crn) inside
          CR_PREDS: s.prd = '1;
          CR_M0: s.uop.a = spr(IdM0);
          CR_M1: s.uop.a = spr(IdM1);
          CR_CS0: s.uop.a = spr(IdCs0);
          CR_CS1: s.uop.a = spr(IdCs1);
          CR_USR: s.usr_rd = 1'b1;
          CR_HIST: s.hist_rd = 1'b1;
          CR_PC, CR_TID: ;
          [5'd19 : 5'd31]: s.ill = 1'b1;
          default: s.cr_rd = 1'b1;
        endcase
      end
      default: s.ill = 1'b1;
    endcase
    return s;
  endfunction

  function automatic slot_dec_t dec_xu(input logic [25:0] w);
    slot_dec_t s;
    logic [5:0] op;
    logic [4:0] rd;
    logic [4:0] rs;
    logic [4:0] rt;
    logic [4:0] aux;
    logic [4:0] aux_ok;
    logic d_pair;
    logic s_pair;
    logic t_pair;
    logic acc;
    s = '0;
    op = w[25:20];
    rd = w[19:15];
    rs = w[14:10];
    rt = w[9:5];
    aux = w[4:0];
    s.uop.cls = UC_XU;
    s.uop.op = op;
    s.uop.aux = aux;
    d_pair = 1'b1;
    s_pair = 1'b1;
    t_pair = 1'b1;
    acc = 1'b0;
    aux_ok = 5'b00000;
    unique case (op) inside
      [6'd0 : 6'd1]: begin
        aux_ok = 5'b00111;
        s.uop.usr_wr = aux[2];
      end
      [6'd2 : 6'd8]: aux_ok = 5'b00011;
      [6'd9 : 6'd11]: begin
        aux_ok = 5'b00011;
        t_pair = 1'b0;
      end
      [6'd12 : 6'd14]: ;
      6'd16: begin
        aux_ok = 5'b00011;
        acc = aux[0];
      end
      6'd17: begin
        aux_ok = 5'b00111;
        acc = aux[0];
        t_pair = 1'b0;
        s.uop.usr_wr = aux[2];
      end
      6'd18, 6'd19: begin
        aux_ok = 5'b00111;
        t_pair = (op == 6'd18);
        s.uop.usr_wr = aux[2];
      end
      6'd20: begin
        aux_ok = 5'b01001;
        acc = aux[0];
        s_pair = 1'b0;
        t_pair = 1'b0;
      end
      6'd21, 6'd22, 6'd23: begin
        aux_ok = (op == 6'd22) ? 5'b00001 : 5'b00000;
        d_pair = 1'b0;
        s_pair = 1'b0;
        t_pair = 1'b0;
        acc = (op == 6'd23);
        s.uop.usr_wr = (op != 6'd21);
      end
      6'd24: begin
        aux_ok = 5'b00001;
        acc = aux[0];
      end
      6'd25: begin
        aux_ok = 5'b00100;
        d_pair = 1'b0;
        s_pair = 1'b0;
        t_pair = 1'b0;
        s.uop.usr_wr = aux[2];
        s.uop.hist_wr = 1'b1;
        s.hist_rd = 1'b1;
        s.cr_wr[CR_HIST] = 1'b1;
      end
      default: s.ill = 1'b1;
    endcase
    s.uop.a = gpr(rs, s_pair);
    s.uop.b = gpr(rt, t_pair);
    if (acc) s.uop.c = gpr(rd, d_pair);

    // vector compares write a predicate instead of rd
    if (op inside {[6'd6 : 6'd8]}) begin
      s.uop.pd_en = 1'b1;
      s.uop.pd = rd[1:0];
      s.uop.pd_long = 1'b1;
      if (rd[4:2] != '0) s.ill = 1'b1;
    end else begin
      s.uop.d = gpr(rd, d_pair);
      s.uop.d_long = 1'b1;
      if (d_pair && rd[0]) s.ill = 1'b1;
    end
    if ((s_pair && rs[0]) || (t_pair && rt[0])) s.ill = 1'b1;
    if ((aux & ~aux_ok) != '0) s.ill = 1'b1;
    return s;
  endfunction

  function automatic slot_dec_t dec_word(input logic [27:0] w);
    unique case (w[27:26])
      2'd0: return dec_alu(w[25:0]);
      2'd1: return dec_mem(w[25:0]);
      2'd2: return dec_flow(w[25:0]);
      default: return dec_xu(w[25:0]);
    endcase
  endfunction

  function automatic slot_dec_t dec_sub(input logic [13:0] h);
    slot_dec_t s;
    logic [4:0] r3t;
    logic [4:0] r3s;
    logic [4:0] pair;
    s = '0;
    r3t = {2'd0, h[10:8]};
    r3s = {2'd0, h[7:5]};
    pair = {1'b0, h[10:8], 1'b0};
    unique case (h[13:11])
      3'd0, 3'd1, 3'd7: begin
        s.uop.cls = UC_MEM;
        s.uop.mem.mode = AM_IMM;
        s.uop.mem.size = (h[13:11] == 3'd7) ? SZ_B : SZ_W;
        s.uop.mem.load = (h[13:11] != 3'd1);
        s.uop.mem.store = (h[13:11] == 3'd1);
        s.uop.a = gpr(r3s, 1'b0);
        s.uop.imm = scale({27'd0, h[4:0]}, s.uop.mem.size);
        if (h[13:11] == 3'd1) begin
          s.uop.c = gpr(r3t, 1'b0);
        end else begin
          s.uop.d = gpr(r3t, 1'b0);
          s.uop.d_long = 1'b1;
        end
      end
      3'd2, 3'd3: begin
        s.uop.cls = UC_MEM;
        s.uop.mem.mode = AM_POSTI;
        s.uop.mem.size = SZ_D;
        s.uop.mem.load = (h[13:11] == 3'd2);
        s.uop.mem.store = (h[13:11] == 3'd3);
        s.uop.a = gpr(r3s, 1'b0);
        s.uop.base_upd = gpr(r3s, 1'b0);
        s.uop.imm = {{24{h[4]}}, h[4:0], 3'b000};
        if (h[13:11] == 3'd3) begin
          s.uop.c = gpr(pair, 1'b1);
        end else begin
          s.uop.d = gpr(pair, 1'b1);
          s.uop.d_long = 1'b1;
        end
      end
      3'd4: begin
        s.uop.cls = UC_ALU;
        s.uop.op = ALU_ADD;
        s.uop.a = gpr(r3t, 1'b0);
        s.uop.b_imm = 1'b1;
        s.uop.imm = {{24{h[7]}}, h[7:0]};
        s.uop.d = gpr(r3t, 1'b0);
      end
      3'd5: begin
        s.uop.cls = UC_ALU;
        s.uop.op  = ALU_TFR;
        s.uop.a   = gpr({1'b0, h[3:0]}, 1'b0);
        s.uop.d   = gpr({1'b0, h[7:4]}, 1'b0);
        if (h[10:8] != '0) s.ill = 1'b1;
      end
      3'd6: begin
        s.uop.cls = UC_ALU;
        s.uop.op = ALU_MOVI;
        s.uop.b_imm = 1'b1;
        s.uop.imm = {{25{h[6]}}, h[6:0]};
        s.uop.d = gpr({1'b0, h[10:7]}, 1'b0);
      end
      default: ;
    endcase
    return s;
  endfunction

  slot_dec_t dec;

  always_comb begin
    dec = '0;
    if (word_valid_i) dec = dec_word(word_i);
    else if (sub_valid_i) dec = dec_sub(sub_i);
  end

  // Outputs that an instance does not use are tied off here, so that their
  // logic is removed although the hierarchy is kept in synthesis.
  always_comb begin
    uop_o = dec.uop;
    if (!OPERATION) begin
      uop_o.aux = '0;
      uop_o.b_imm = 1'b0;
      uop_o.imm = '0;
      uop_o.ps = '0;
      uop_o.pt = '0;
      uop_o.mem.sign = 1'b0;
      uop_o.mem.size = SZ_B;
      uop_o.mem.mode = AM_IMM;
      uop_o.mem.mop = MOP_ADD;
      uop_o.mem.mop_imm = 1'b0;
      uop_o.fl.cmp = '0;
      uop_o.fl.level = 1'b0;
      uop_o.fl.regcount = 1'b0;
      uop_o.fl.cr = '0;
      uop_o.fl.cnt = '0;
    end
    if (!SUMMARY) begin
      uop_o.a = '0;
      uop_o.b = '0;
      uop_o.c = '0;
    end
  end

  assign ill_o = SUMMARY ? dec.ill : 1'b0;
  assign cr_wr_o = SUMMARY ? dec.cr_wr : '0;
  assign cr_rd_o = SUMMARY ? dec.cr_rd : 1'b0;
  assign prd_o = SUMMARY ? dec.prd : '0;
  assign pwr_all_o = SUMMARY ? dec.pwr_all : '0;
  assign usr_rd_o = SUMMARY ? dec.usr_rd : 1'b0;
  assign usr_tfr_o = SUMMARY ? dec.usr_tfr : 1'b0;
  assign hist_rd_o = SUMMARY ? dec.hist_rd : 1'b0;
  assign cs_rd_o = SUMMARY ? dec.cs_rd : 1'b0;

  `EEL_ASSERT(SlotOneSource, !(word_valid_i && sub_valid_i))
  `EEL_ASSERT(SlotXuLong, valid_i && dec.uop.cls == UC_XU |-> (dec.uop.d_long || dec.uop.pd_long))
  `EEL_ASSERT(SlotMemKind, valid_i && dec.uop.cls == UC_MEM |-> $onehot
                           ({dec.uop.mem.load, dec.uop.mem.store, dec.uop.mem.memop}))
  `EEL_ASSERT(
      SlotNopEmpty,
      valid_i && dec.uop.cls == UC_NOP |-> !(dec.uop.a.en || dec.uop.b.en || dec.uop.c.en || dec.uop.d.en || dec.ill))

endmodule
