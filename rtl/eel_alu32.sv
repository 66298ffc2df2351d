`include "eel_assert.svh"

module eel_alu32
  import eel_pkg::*;
(
    input  logic [         5:0]      op_i,
    input  logic [        31:0]      a_i,
    input  logic [        31:0]      b_i,
    input  logic [        31:0]      imm_i,
    input  logic [         1:0]      ps_i,
    input  logic [         1:0]      pt_i,
    input  logic [NumPreds-1:0][7:0] preds_i,
    input  logic                     sel_i,
    output logic [        63:0]      result_o,
    output logic [         7:0]      pred_o
);

  alu_op_e op;
  assign op = alu_op_e'(op_i);

  // shared adder, subtracts for everything but add
  logic        invert;
  logic [31:0] sum;
  logic        eq;
  logic        ltu;
  logic        lts;

  assign invert = (op != ALU_ADD);
  assign sum = a_i + (b_i ^ {32{invert}}) + {31'd0, invert};

  // the compares have their own comparator, off the adder and its opcode decode,
  // because a compare result feeds the .new predicates late in E1
  assign eq = (a_i == b_i);
  assign ltu = a_i < b_i;
  assign lts = (a_i[31] ^ b_i[31]) ? a_i[31] : ltu;

  // shifter
  logic [ 4:0] shamt;
  logic [31:0] shl;
  logic [31:0] shr;

  assign shamt = b_i[4:0];
  assign shl   = a_i << shamt;
  assign shr   = 32'($signed({(op == ALU_SRA) & a_i[31], a_i}) >>> shamt);

  // predicate sources
  logic [7:0] ps_val;
  logic [7:0] pt_val;

  assign ps_val = preds_i[ps_i];
  assign pt_val = preds_i[pt_i];

  logic [31:0] low;

  always_comb begin
    low = 32'd0;
    unique case (op)
      ALU_ADD, ALU_SUB: low = sum[31:0];
      ALU_AND:          low = a_i & b_i;
      ALU_OR:           low = a_i | b_i;
      ALU_XOR:          low = a_i ^ b_i;
      ALU_ANDN:         low = a_i & ~b_i;
      ALU_SLL:          low = shl;
      ALU_SRL, ALU_SRA: low = shr;
      ALU_MIN:          low = lts ? a_i : b_i;
      ALU_MAX:          low = lts ? b_i : a_i;
      ALU_MINU:         low = ltu ? a_i : b_i;
      ALU_MAXU:         low = ltu ? b_i : a_i;
      ALU_MUX:          low = sel_i ? a_i : b_i;
      ALU_COMB:         low = b_i;
      ALU_TFR:          low = a_i;
      ALU_SXTB:         low = {{24{a_i[7]}}, a_i[7:0]};
      ALU_SXTH:         low = {{16{a_i[15]}}, a_i[15:0]};
      ALU_ZXTB:         low = {24'd0, a_i[7:0]};
      ALU_ZXTH:         low = {16'd0, a_i[15:0]};
      ALU_MOVI:         low = imm_i;
      ALU_MOVHI:        low = {imm_i[31:16], a_i[15:0]};
      default:          low = 32'd0;
    endcase
  end

  assign result_o = {(op == ALU_COMB) ? a_i : 32'd0, low};

  always_comb begin
    pred_o = 8'd0;
    unique case (op)
      ALU_CMPEQ:  pred_o = {8{eq}};
      ALU_CMPGT:  pred_o = {8{~lts & ~eq}};
      ALU_CMPGTU: pred_o = {8{~ltu & ~eq}};
      ALU_PAND:   pred_o = ps_val & pt_val;
      ALU_POR:    pred_o = ps_val | pt_val;
      ALU_PXOR:   pred_o = ps_val ^ pt_val;
      ALU_PNOT:   pred_o = ~ps_val;
      default:    pred_o = 8'd0;
    endcase
  end

`ifndef SYNTHESIS
  /* verilator coverage_off */
  // invariants
  logic signed [31:0] low_signed;
  logic signed [31:0] a_signed;
  logic signed [31:0] b_signed;
  logic               shifting;
  logic        [31:0] vacated;
  logic        [31:0] fill;
  logic               bound_ok;

  assign shifting = (op == ALU_SLL) | (op == ALU_SRL) | (op == ALU_SRA);
  assign vacated = (op == ALU_SLL) ? ~(32'hFFFF_FFFF << shamt) : ~(32'hFFFF_FFFF >> shamt);
  assign fill = {32{(op == ALU_SRA) & a_i[31]}} & vacated;

  assign low_signed = low;
  assign a_signed = a_i;
  assign b_signed = b_i;
  assign bound_ok = (op == ALU_MIN && low_signed <= a_signed && low_signed <= b_signed)
      || (op == ALU_MAX && low_signed >= a_signed && low_signed >= b_signed)
      || (op == ALU_MINU && low <= a_i && low <= b_i)
      || (op == ALU_MAXU && low >= a_i && low >= b_i);

  `EEL_ASSERT_COMB(AluResultOrPred, low == '0 || pred_o == '0)
  `EEL_ASSERT_COMB(AluHighHalfOnlyComb, op == ALU_COMB || result_o[63:32] == '0)
  `EEL_ASSERT_COMB(AluCompareWhole,
                   !(op inside {ALU_CMPEQ, ALU_CMPGT, ALU_CMPGTU}) || pred_o inside {8'h00, 8'hFF})
  `EEL_ASSERT_COMB(AluCompareMatchesAdder, !invert || ((sum == '0) == eq))
  `EEL_ASSERT_COMB(AluShiftFill, !shifting || (low & vacated) == fill)
  `EEL_ASSERT_COMB(AluShiftByZero, !shifting || shamt != '0 || low == a_i)
  `EEL_ASSERT_COMB(AluMinMaxBound, !(op inside {ALU_MIN, ALU_MAX, ALU_MINU, ALU_MAXU}) || bound_ok)
  /* verilator coverage_on */
`endif

endmodule
