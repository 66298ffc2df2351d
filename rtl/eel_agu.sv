`include "eel_assert.svh"

module eel_agu
  import eel_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  addr_mode_e        mode_i,
  input  mem_size_e         size_i,
  input  logic       [31:0] base_i,
  input  logic       [31:0] index_i,
  input  logic       [31:0] imm_i,
  input  logic       [31:0] cs_i,
  output logic       [31:0] addr_o,
  output logic       [31:0] base_next_o,
  output logic              misalign_o
);

  localparam logic signed [34:0] Span = 35'sh1_0000_0000;

  // access address
  logic [31:0] offset;
  logic [15:0] base_reversed;

  always_comb begin
    unique case (mode_i)
      AM_IMM:  offset = imm_i;
      AM_REG:  offset = index_i << size_i;
      default: offset = 32'd0;
    endcase
  end

  assign base_reversed = {<<{base_i[15:0]}};
  assign addr_o = (mode_i == AM_BREV) ? {base_i[31:16], base_reversed} : base_i + offset;

  always_comb begin
    unique case (size_i)
      SZ_H:    misalign_o = addr_o[0];
      SZ_W:    misalign_o = |addr_o[1:0];
      default: misalign_o = 1'b0;
    endcase
  end

  // post-increment
  logic [15:0] circ_step;
  logic [15:0] circ_length;
  logic        circ_down;
  logic [31:0] increment;
  logic [33:0] stepped;

  assign circ_step   = index_i[31:16];
  assign circ_length = index_i[15:0];
  assign circ_down   = circ_step[15];

  always_comb begin
    unique case (mode_i)
      AM_POSTI: increment = imm_i;
      AM_CIRC:  increment = {{16{circ_step[15]}}, circ_step};
      default:  increment = index_i;
    endcase
  end

  assign stepped = {2'b00, base_i} + {{2{increment[31]}}, increment};

  // circular wrap
  // The wrap tests are taken from exact sums that run in parallel with the
  // step adder, because comparing the wrapped step against CS + L would put
  // two carry chains in series. The carries of the two wrapped sums are then
  // folded back in as multiples of 2^32.
  logic               step_carry;
  logic               step_borrow;
  logic        [32:0] limit;
  logic signed [34:0] base_wide;
  logic signed [34:0] step_wide;
  logic signed [34:0] start_wide;
  logic signed [34:0] length_wide;
  logic signed [34:0] over_limit;
  logic signed [34:0] under_start;
  logic        [ 1:0] carries;
  logic               wrap_up;
  logic               wrap_down;
  logic        [31:0] wrapped_up;
  logic        [31:0] wrapped_down;

  assign step_carry = stepped[32] & ~stepped[33];
  assign step_borrow = stepped[33];
  assign limit = {1'b0, cs_i} + {17'd0, circ_length};

  assign base_wide = $signed({3'b000, base_i});
  assign step_wide = $signed({{19{circ_step[15]}}, circ_step});
  assign start_wide = $signed({3'b000, cs_i});
  assign length_wide = $signed({19'd0, circ_length});
  assign over_limit = base_wide + step_wide - start_wide - length_wide;
  assign under_start = base_wide + step_wide - start_wide;
  assign carries = {step_carry, limit[32]};

  always_comb begin
    unique case (carries)
      2'b10:   wrap_up = (over_limit >= Span);
      2'b01:   wrap_up = (over_limit >= -Span);
      default: wrap_up = (over_limit >= 0);
    endcase
  end

  assign wrap_down = step_borrow ? (under_start < -Span) : (under_start < 0);

  assign wrapped_up = base_i + increment - {16'd0, circ_length};
  assign wrapped_down = base_i + increment + {16'd0, circ_length};

  always_comb begin
    base_next_o = stepped[31:0];
    if (mode_i == AM_CIRC) begin
      if (circ_down && wrap_down) begin
        base_next_o = wrapped_down;
      end else if (!circ_down && wrap_up) begin
        base_next_o = wrapped_up;
      end
    end
  end

  // checks
  logic [31:0] circ_magnitude;
  logic        circ_claim;
  logic        circ_result_inside;

  // buffers near either end of the address space can wrap out by design, so
  // the invariant is only claimed away from them
  assign circ_magnitude = circ_down ? 32'(-$signed(increment)) : increment;
  assign circ_claim = (mode_i == AM_CIRC) & (cs_i >= 32'h0001_0000) & (cs_i < 32'hFFFE_0000)
                    & (base_i >= cs_i) & (base_i < limit[31:0])
                    & (circ_magnitude < {16'd0, circ_length});
  assign circ_result_inside = (base_next_o >= cs_i) & (base_next_o < limit[31:0]);

  `EEL_ASSERT(BrevKeepsHighHalf, (mode_i == AM_BREV) |-> (addr_o[31:16] == base_i[31:16]))
  `EEL_ASSERT(DoubleNeverMisaligned, (size_i == SZ_D) |-> !misalign_o)
  `EEL_ASSERT(CircStaysInBuffer, circ_claim |-> circ_result_inside)

endmodule
