`include "eel_assert.svh"

module eel_xu_final
  import eel_pkg::*;
#(
    parameter int unsigned PartW  = 50,
    parameter int unsigned UpperW = 34
) (
    input  logic [ 5:0]             op_i,
    input  logic                    sat_en_i,
    input  logic [63:0]             sum_i,
    input  logic [ 1:0][ PartW-1:0] part_i,
    input  logic [ 1:0][UpperW-1:0] upper_i,
    output logic [63:0]             result_o,
    output logic                    sat_o
);

  localparam logic [PartW-1:0] Above32 = {PartW{1'b1}} << 31;

  xu_op_e op;
  assign op = xu_op_e'(op_i);

  // limit of every lane, one width per operation
  logic [PartW-1:0] above;
  logic             limit_low;
  logic             limit_high;

  always_comb begin
    above      = Above32;
    limit_low  = 1'b0;
    limit_high = 1'b0;
    unique case (op)
      XU_VMPYH: begin
        limit_low  = sat_en_i;
        limit_high = sat_en_i;
      end
      XU_VMPYWH: begin
        above     = {PartW{1'b1}} << 47;
        limit_low = sat_en_i;
      end
      XU_VFIR: limit_low = sat_en_i;
      XU_CMPY: limit_low = 1'b1;
      XU_LMSMAC: begin
        above     = {PartW{1'b1}} << 15;
        limit_low = 1'b1;
      end
      default: ;
    endcase
  end

  // a lane is in range when every bit above its sign equals the sign
  logic [3:0][PartW-1:0] part;
  logic [3:0][PartW-1:0] bound;
  logic [3:0]            limit;
  logic [3:0][PartW-1:0] high;
  logic [3:0][PartW-1:0] limited;
  logic [3:0]            changed;

  always_comb begin
    part  = {PartW'($signed(upper_i[1])), PartW'($signed(upper_i[0])), part_i[1], part_i[0]};
    bound = {Above32, Above32, above, above};
    limit = {limit_high, limit_high, limit_low, limit_low};
    for (int k = 0; k < 4; k++) begin
      high[k]    = part[k] & bound[k];
      changed[k] = limit[k] & (high[k] != '0) & (high[k] != bound[k]);
      limited[k] = part[k];
      if (changed[k]) limited[k] = part[k][PartW-1] ? bound[k] : ~bound[k];
    end
  end

  // packing
  always_comb begin
    result_o = sum_i;
    unique case (op)
      XU_VMPYH: begin
        for (int k = 0; k < 4; k++) result_o[k*16+:16] = limited[k][31:16];
      end
      XU_VMPYWH: begin
        for (int k = 0; k < 2; k++) result_o[k*32+:32] = limited[k][47:16];
      end
      XU_VFIR: begin
        for (int k = 0; k < 2; k++) result_o[k*32+:32] = limited[k][31:0];
      end
      XU_CMPY: begin
        for (int k = 0; k < 2; k++) result_o[k*16+:16] = limited[k][31:16];
        result_o[63:32] = 32'd0;
      end
      XU_LMSMAC: begin
        for (int k = 0; k < 2; k++) result_o[k*16+:16] = limited[k][15:0];
        result_o[63:32] = 32'd0;
      end
      XU_MPYI: result_o[63:32] = 32'd0;
      default: ;
    endcase
  end

  assign sat_o = |changed;

`ifndef SYNTHESIS
  /* verilator coverage_off */
  // invariants
  logic [3:0] half_clamped;
  logic [1:0] word_clamped;
  logic       clamp_seen;

  // a clamped lane sits at the limit on the side of its unclamped value
  for (genvar k = 0; k < 4; k++) begin : g_half_clamped
    assign half_clamped[k] = result_o[k*16+:16] == (part[k][PartW-1] ? 16'h8000 : 16'h7FFF);
  end

  for (genvar k = 0; k < 2; k++) begin : g_word_clamped
    logic [31:0] limit_value;
    assign limit_value = part[k][PartW-1] ? 32'h8000_0000 : 32'h7FFF_FFFF;
    assign word_clamped[k] = result_o[k*32+:32] == limit_value;
  end

  assign clamp_seen = (op == XU_VMPYH && half_clamped != '0)
      || ((op == XU_CMPY || op == XU_LMSMAC) && half_clamped[1:0] != '0)
      || ((op == XU_VMPYWH || op == XU_VFIR) && word_clamped != '0);

  `EEL_ASSERT_COMB(FinalSatOnlyClamped, !sat_o || clamp_seen)
  `EEL_ASSERT_COMB(FinalSatEnabled, !sat_o || sat_en_i || op == XU_CMPY || op == XU_LMSMAC)
  `EEL_ASSERT_COMB(FinalHighHalfZero,
                   !(op inside {XU_CMPY, XU_LMSMAC, XU_MPYI}) || result_o[63:32] == '0)
  /* verilator coverage_on */
`endif

endmodule
