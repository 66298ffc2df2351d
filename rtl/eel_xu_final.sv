module eel_xu_final
  import eel_pkg::*;
(
    input  logic [ 5:0]       op_i,
    input  logic              sat_en_i,
    input  logic [63:0]       sum_i,
    input  logic [ 3:0][49:0] part_i,
    output logic [63:0]       result_o,
    output logic              sat_o
);

  xu_op_e op;
  assign op = xu_op_e'(op_i);

  // in range when every bit above the result sign equals the sign
  function automatic logic [49:0] clamp(input logic [49:0] value, input int unsigned bits);
    logic [49:0] above;
    logic [49:0] high;
    above = {50{1'b1}} << (bits - 1);
    high  = ~above;
    if ((value & above) == 50'd0 || (value & above) == above) return value;
    return value[49] ? above : high;
  endfunction

  logic [3:0][49:0] limited;
  logic [3:0]       changed;

  always_comb begin
    limited  = part_i;
    result_o = sum_i;
    unique case (op)
      XU_VMPYH: begin
        for (int k = 0; k < 4; k++) begin
          if (sat_en_i) limited[k] = clamp(part_i[k], 32);
          result_o[k*16+:16] = limited[k][31:16];
        end
      end
      XU_VMPYWH: begin
        for (int k = 0; k < 2; k++) begin
          if (sat_en_i) limited[k] = clamp(part_i[k], 48);
          result_o[k*32+:32] = limited[k][47:16];
        end
      end
      XU_VFIR: begin
        for (int k = 0; k < 2; k++) begin
          if (sat_en_i) limited[k] = clamp(part_i[k], 32);
          result_o[k*32+:32] = limited[k][31:0];
        end
      end
      XU_CMPY: begin
        for (int k = 0; k < 2; k++) begin
          limited[k] = clamp(part_i[k], 32);
          result_o[k*16+:16] = limited[k][31:16];
        end
        result_o[63:32] = 32'd0;
      end
      XU_LMSMAC: begin
        for (int k = 0; k < 2; k++) begin
          limited[k] = clamp(part_i[k], 16);
          result_o[k*16+:16] = limited[k][15:0];
        end
        result_o[63:32] = 32'd0;
      end
      XU_MPYI: result_o[63:32] = 32'd0;
      default: ;
    endcase
    for (int k = 0; k < 4; k++) changed[k] = (limited[k] != part_i[k]);
  end

  assign sat_o = |changed;

endmodule
