module eel_xu_reduce
  import eel_pkg::*;
(
    input  logic [ 5:0]       op_i,
    input  logic [ 1:0]       aux_i,
    input  logic [ 3:0][33:0] product_i,
    input  logic [63:0]       acc_i,
    input  logic [63:0]       early_i,
    input  logic [31:0]       hist_i,
    output logic [63:0]       sum_o,
    output logic [31:0]       hist_o,
    output logic [ 3:0][49:0] part_o,
    output logic              sat_o
);

  localparam logic [49:0] Round = 50'h8000;

  xu_op_e op;
  logic   accumulate;
  logic   rounding;
  logic   conjugate;
  logic   fractional;

  assign op = xu_op_e'(op_i);
  assign accumulate = aux_i[0];
  assign rounding = aux_i[0];
  assign conjugate = aux_i[0];
  assign fractional = aux_i[1];

  logic [3:0][63:0] product;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      product[k] = 64'($signed(product_i[k]));
    end
  end

  // 64-bit sum of four aligned terms and the accumulator
  logic [ 3:0][63:0] term;
  logic [63:0]       acc;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      term[k] = product[k];
    end
    unique case (op)
      XU_VDMPY: begin
        if (fractional) begin
          for (int k = 0; k < 4; k++) term[k] = product[k] << 1;
        end
      end
      XU_MPY, XU_MPYI: begin
        term[1] = product[1] << 16;
        term[2] = product[2] << 16;
        term[3] = product[3] << 32;
      end
      default: ;
    endcase
    acc = 64'd0;
    if (accumulate && (op == XU_VDMPY || op == XU_MPY || op == XU_VRSAD)) acc = acc_i;
  end

  logic [63:0] total;
  assign total = acc + term[0] + term[1] + term[2] + term[3];

  // add-compare-select
  logic [3:0][15:0] metric;
  logic [1:0]       survivor;

  assign metric = early_i;
  assign survivor[0] = $signed(metric[1]) > $signed(metric[0]);
  assign survivor[1] = $signed(metric[3]) > $signed(metric[2]);

  always_comb begin
    sum_o  = total;
    hist_o = hist_i;
    if (op == XU_VACS) begin
      sum_o  = {32'd0, survivor[1] ? metric[3] : metric[2], survivor[0] ? metric[1] : metric[0]};
      hist_o = {hist_i[29:0], survivor};
    end
  end

  // narrow sums for the rounding and saturating operations
  logic [ 3:0][49:0] wide;
  logic [49:0]       round;
  logic [ 1:0][49:0] rounded;
  logic [ 1:0]       clamp;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      wide[k] = 50'($signed(product_i[k]));
    end
    round   = rounding ? Round : 50'd0;
    part_o  = '0;
    rounded = '0;
    clamp   = 2'b00;
    unique case (op)
      XU_VMPYH: begin
        for (int k = 0; k < 4; k++) part_o[k] = (fractional ? wide[k] << 1 : wide[k]) + round;
      end
      XU_VMPYWH: begin
        for (int k = 0; k < 2; k++) begin
          part_o[k] = ((wide[2*k+1] << 16) + wide[2*k]) << fractional;
          part_o[k] = part_o[k] + round;
        end
      end
      XU_VFIR: begin
        for (int k = 0; k < 2; k++) begin
          part_o[k] = (fractional ? (wide[2*k] + wide[2*k+1]) << 1 : wide[2*k] + wide[2*k+1]);
          if (accumulate) part_o[k] = part_o[k] + 50'($signed(acc_i[k*32+:32]));
        end
      end
      XU_CMPY: begin
        if (conjugate) begin
          part_o[0] = ((wide[0] + wide[1]) << 1) + Round;
          part_o[1] = ((wide[3] - wide[2]) << 1) + Round;
        end else begin
          part_o[0] = ((wide[0] - wide[1]) << 1) + Round;
          part_o[1] = ((wide[2] + wide[3]) << 1) + Round;
        end
      end
      XU_LMSMAC: begin
        for (int k = 0; k < 2; k++) begin
          rounded[k] = (wide[k] << 1) + Round;
          clamp[k]   = ($signed(rounded[k]) > $signed(50'h7FFF_FFFF));
          if (clamp[k]) rounded[k] = 50'h7FFF_FFFF;
          part_o[k] = 50'($signed(rounded[k][31:16])) + 50'($signed(acc_i[k*16+:16]));
        end
      end
      default: ;
    endcase
  end

  assign sat_o = (op == XU_LMSMAC) & |clamp;

endmodule
