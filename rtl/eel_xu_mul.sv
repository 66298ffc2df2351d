module eel_xu_mul
  import eel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [5:0] r_op_i,
    input logic       r_unsigned_i,

    input  logic [63:0]       a_i,
    input  logic [63:0]       b_i,
    output logic [ 3:0][33:0] product_o,
    output logic [ 3:0]       macs_o
);

  `include "eel_assert.svh"

  localparam int unsigned MulW = 17;

  typedef struct packed {
    logic [1:0] x_half;
    logic       x_signed;
    logic [1:0] y_half;
    logic       y_signed;
  } select_t;

  // operand selection decoded in R, so that E1 sees only a 4:1 mux before the array
  select_t [3:0] select_d;
  select_t [3:0] select_q;
  logic          rsad_d;
  logic          rsad_q;
  logic    [3:0] macs_d;
  logic    [3:0] macs_q;

  function automatic select_t pick(input logic [1:0] x_half, input logic x_signed,
                                   input logic [1:0] y_half, input logic y_signed);
    select_t s;
    s.x_half   = x_half;
    s.x_signed = x_signed;
    s.y_half   = y_half;
    s.y_signed = y_signed;
    return s;
  endfunction

  logic hi_signed;
  assign hi_signed = !r_unsigned_i;

  always_comb begin
    for (int k = 0; k < 4; k++) select_d[k] = pick(2'(k), 1'b1, 2'(k), 1'b1);
    rsad_d = 1'b0;
    macs_d = 4'd0;
    unique case (xu_op_e'(r_op_i))
      XU_VDMPY, XU_VMPYH: macs_d = 4'd4;
      XU_VFIR: begin
        select_d[0] = pick(2'd0, 1'b1, 2'd0, 1'b1);
        select_d[1] = pick(2'd1, 1'b1, 2'd1, 1'b1);
        select_d[2] = pick(2'd1, 1'b1, 2'd0, 1'b1);
        select_d[3] = pick(2'd2, 1'b1, 2'd1, 1'b1);
        macs_d = 4'd4;
      end
      XU_VMPYWH: begin
        select_d[0] = pick(2'd0, 1'b0, 2'd0, 1'b1);
        select_d[1] = pick(2'd1, 1'b1, 2'd0, 1'b1);
        select_d[2] = pick(2'd2, 1'b0, 2'd1, 1'b1);
        select_d[3] = pick(2'd3, 1'b1, 2'd1, 1'b1);
        macs_d = 4'd4;
      end
      XU_MPY: begin
        select_d[0] = pick(2'd0, 1'b0, 2'd0, 1'b0);
        select_d[1] = pick(2'd1, hi_signed, 2'd0, 1'b0);
        select_d[2] = pick(2'd0, 1'b0, 2'd1, hi_signed);
        select_d[3] = pick(2'd1, hi_signed, 2'd1, hi_signed);
        macs_d = 4'd4;
      end
      XU_MPYI: begin
        select_d[0] = pick(2'd0, 1'b0, 2'd0, 1'b0);
        select_d[1] = pick(2'd1, 1'b1, 2'd0, 1'b0);
        select_d[2] = pick(2'd0, 1'b0, 2'd1, 1'b1);
        select_d[3] = pick(2'd1, 1'b1, 2'd1, 1'b1);
        macs_d = 4'd4;
      end
      XU_CMPY: begin
        select_d[0] = pick(2'd0, 1'b1, 2'd0, 1'b1);
        select_d[1] = pick(2'd1, 1'b1, 2'd1, 1'b1);
        select_d[2] = pick(2'd0, 1'b1, 2'd1, 1'b1);
        select_d[3] = pick(2'd1, 1'b1, 2'd0, 1'b1);
        macs_d = 4'd4;
      end
      XU_LMSMAC: begin
        select_d[0] = pick(2'd0, 1'b1, 2'd0, 1'b1);
        select_d[1] = pick(2'd0, 1'b1, 2'd1, 1'b1);
        macs_d = 4'd2;
      end
      XU_VRSAD: rsad_d = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      rsad_q   <= 1'b0;
      macs_q   <= 4'd0;
    end else begin
      select_q <= select_d;
      rsad_q   <= rsad_d;
      macs_q   <= macs_d;
    end
  end

  assign macs_o = macs_q;

  // multiplier array
  logic [3:0][    15:0] a_half;
  logic [3:0][    15:0] b_half;
  logic [3:0][MulW-1:0] x;
  logic [3:0][MulW-1:0] y;
  logic [3:0][    33:0] raw;

  assign a_half = a_i;
  assign b_half = b_i;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      logic [15:0] x_part;
      logic [15:0] y_part;
      x_part = a_half[select_q[k].x_half];
      y_part = b_half[select_q[k].y_half];
      x[k]   = {select_q[k].x_signed & x_part[15], x_part};
      y[k]   = {select_q[k].y_signed & y_part[15], y_part};
      raw[k] = 34'($signed(x[k]) * $signed(y[k]));
    end
  end

  // byte absolute differences from the borrow, summed in pairs
  logic [7:0][8:0] diff;
  logic [7:0][7:0] abs_diff;
  logic [3:0][8:0] diff_pair;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      diff[j] = {1'b0, a_i[j*8+:8]} - {1'b0, b_i[j*8+:8]};
      abs_diff[j] = (diff[j][7:0] ^ {8{diff[j][8]}}) + {7'd0, diff[j][8]};
    end
    for (int k = 0; k < 4; k++) begin
      diff_pair[k] = {1'b0, abs_diff[2*k]} + {1'b0, abs_diff[2*k+1]};
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      product_o[k] = rsad_q ? {25'd0, diff_pair[k]} : raw[k];
    end
  end

  `EEL_ASSERT(MacsInRange, macs_q <= 4'd4)
  `EEL_ASSERT(RsadUsesNoMultiplier, rsad_q |-> macs_q == 4'd0)

endmodule
