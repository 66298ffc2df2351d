`include "eel_assert.svh"

module eel_xu_simd
  import eel_pkg::*;
(
    input  logic [ 5:0] op_i,
    input  logic [ 2:0] aux_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    output logic [63:0] result_o,
    output logic [ 7:0] pred_o,
    output logic        sat_o
);

  localparam int unsigned Bytes = 8;
  localparam int unsigned SliceW = 9;
  localparam int unsigned WideW = Bytes * SliceW;

  xu_op_e       op;
  logic   [1:0] lane_size;
  logic         sat_en;

  assign op = xu_op_e'(op_i);
  assign lane_size = aux_i[1:0];
  assign sat_en = aux_i[2];

  // lane boundaries per byte
  logic [Bytes-1:0] lane_top;

  always_comb begin
    for (int j = 0; j < Bytes; j++) begin
      unique case (lane_size)
        2'd0:    lane_top[j] = 1'b1;
        2'd1:    lane_top[j] = (j % 2 == 1);
        2'd2:    lane_top[j] = (j % 4 == 3);
        default: lane_top[j] = (j == 7);
      endcase
    end
  end

  // segmented adder
  // A separator bit sits above every byte. At a lane top it is 0/0 for add,
  // which kills the carry, or 1/1 for subtract, which injects the carry-in of
  // the next lane. Inside a lane it is 1/0 and propagates.
  logic             subtract;
  logic [     63:0] b_inv;
  logic [WideW-1:0] wide_a;
  logic [WideW-1:0] wide_b;
  logic [WideW-1:0] wide_sum;
  logic [     63:0] sum;
  logic [Bytes-1:0] carry_out;

  assign subtract = (op != XU_VADD);
  assign b_inv = subtract ? ~b_i : b_i;

  always_comb begin
    for (int j = 0; j < Bytes; j++) begin
      wide_a[j*SliceW+:SliceW] = {~lane_top[j] | subtract, a_i[j*8+:8]};
      wide_b[j*SliceW+:SliceW] = {lane_top[j] & subtract, b_inv[j*8+:8]};
    end
  end

  assign wide_sum = wide_a + wide_b + {{(WideW - 1) {1'b0}}, subtract};

  always_comb begin
    for (int j = 0; j < Bytes; j++) begin
      sum[j*8+:8]  = wide_sum[j*SliceW+:8];
      carry_out[j] = wide_sum[j*SliceW+8];
    end
  end

  // per-lane flags at the top byte
  logic [Bytes-1:0] byte_eq;
  logic [Bytes-1:0] top_ovf;
  logic [Bytes-1:0] top_ltu;
  logic [Bytes-1:0] top_lts;
  logic [Bytes-1:0] top_eq;

  always_comb begin
    for (int j = 0; j < Bytes; j++) begin
      byte_eq[j] = (a_i[j*8+:8] == b_i[j*8+:8]);
      top_ovf[j] = (a_i[j*8+7] == b_inv[j*8+7]) & (sum[j*8+7] != a_i[j*8+7]);
      top_ltu[j] = ~carry_out[j];
      top_lts[j] = (a_i[j*8+7] ^ b_i[j*8+7]) ? a_i[j*8+7] : top_ltu[j];
    end
    top_eq = byte_eq;
    unique case (lane_size)
      2'd0: ;
      2'd1: for (int j = 0; j < Bytes; j += 2) top_eq[j+1] = &byte_eq[j+:2];
      2'd2: for (int j = 0; j < Bytes; j += 4) top_eq[j+3] = &byte_eq[j+:4];
      default: top_eq[7] = &byte_eq;
    endcase
  end

  // broadcast to every byte of the lane
  logic [Bytes-1:0] lane_ovf;
  logic [Bytes-1:0] lane_ltu;
  logic [Bytes-1:0] lane_lts;
  logic [Bytes-1:0] lane_eq;
  logic [Bytes-1:0] lane_neg;

  always_comb begin
    for (int j = 0; j < Bytes; j++) begin
      int top;
      unique case (lane_size)
        2'd0:    top = j;
        2'd1:    top = j | 1;
        2'd2:    top = j | 3;
        default: top = 7;
      endcase
      lane_ovf[j] = top_ovf[top];
      lane_ltu[j] = top_ltu[top];
      lane_lts[j] = top_lts[top];
      lane_eq[j]  = top_eq[top];
      lane_neg[j] = a_i[top*8+7];
    end
  end

  // saturated add and subtract
  logic [63:0] addsub;
  logic        addsub_sat;

  always_comb begin
    for (int j = 0; j < Bytes; j++) begin
      if (sat_en && lane_ovf[j]) begin
        if (lane_top[j]) addsub[j*8+:8] = lane_neg[j] ? 8'h80 : 8'h7F;
        else addsub[j*8+:8] = lane_neg[j] ? 8'h00 : 8'hFF;
      end else begin
        addsub[j*8+:8] = sum[j*8+:8];
      end
    end
    addsub_sat = sat_en & |(top_ovf & lane_top);
  end

  // lane shifts
  // A left shift uses the right shifter with the word bit-reversed on the way
  // in and out. The reversal also swaps the lanes, which does not matter
  // because every lane shifts by the same amount.
  logic        left;
  logic        arith;
  logic [63:0] shift_in;
  logic [ 5:0] amount;
  logic [63:0] fill;
  logic [63:0] shift_out;
  logic [63:0] shifted;

  assign left  = (op == XU_VASL);
  assign arith = (op == XU_VASR);

  function automatic logic [63:0] reverse(input logic [63:0] value);
    for (int i = 0; i < 64; i++) reverse[i] = value[63-i];
  endfunction

  assign shift_in = left ? reverse(a_i) : a_i;

  // shift amount and sign fill per lane size
  always_comb begin
    unique case (lane_size)
      2'd0:    amount = {3'd0, b_i[2:0]};
      2'd1:    amount = {2'd0, b_i[3:0]};
      2'd2:    amount = {1'd0, b_i[4:0]};
      default: amount = b_i[5:0];
    endcase
    for (int i = 0; i < 64; i++) begin
      unique case (lane_size)
        2'd0:    fill[i] = arith & shift_in[i|7];
        2'd1:    fill[i] = arith & shift_in[i|15];
        2'd2:    fill[i] = arith & shift_in[i|31];
        default: fill[i] = arith & shift_in[63];
      endcase
    end
  end

  // right shift kept within each lane
  always_comb begin
    logic [63:0] level;
    level = shift_in;
    for (int s = 0; s < 6; s++) begin
      logic [63:0] next;
      for (int i = 0; i < 64; i++) begin
        logic same_lane;
        unique case (lane_size)
          2'd0:    same_lane = (i & 7) + (1 << s) < 8;
          2'd1:    same_lane = (i & 15) + (1 << s) < 16;
          2'd2:    same_lane = (i & 31) + (1 << s) < 32;
          default: same_lane = i + (1 << s) < 64;
        endcase
        if (!amount[s]) next[i] = level[i];
        else if (same_lane) next[i] = level[(i+(1<<s))&63];
        else next[i] = fill[i];
      end
      level = next;
    end
    shift_out = level;
  end

  assign shifted = left ? reverse(shift_out) : shift_out;

  // path metric sums, compared and selected in E2
  logic [15:0] path_lo;
  logic [15:0] path_hi;
  logic [15:0] branch;
  logic [3:0][16:0] acs_wide;
  logic [3:0][15:0] acs_sum;
  logic [3:0] acs_ovf;

  assign path_lo = a_i[15:0];
  assign path_hi = a_i[31:16];
  assign branch  = b_i[15:0];

  always_comb begin
    acs_wide[0] = {path_lo[15], path_lo} + {branch[15], branch};
    acs_wide[1] = {path_hi[15], path_hi} - {branch[15], branch};
    acs_wide[2] = {path_lo[15], path_lo} - {branch[15], branch};
    acs_wide[3] = {path_hi[15], path_hi} + {branch[15], branch};
    for (int k = 0; k < 4; k++) begin
      acs_ovf[k] = acs_wide[k][16] != acs_wide[k][15];
      if (sat_en && acs_ovf[k]) acs_sum[k] = acs_wide[k][16] ? 16'h8000 : 16'h7FFF;
      else acs_sum[k] = acs_wide[k][15:0];
    end
  end

  // result select
  always_comb begin
    result_o = 64'd0;
    pred_o = 8'd0;
    sat_o = 1'b0;
    unique case (op)
      XU_VADD, XU_VSUB: begin
        result_o = addsub;
        sat_o = addsub_sat;
      end
      XU_VMAX:
      for (int j = 0; j < Bytes; j++) result_o[j*8+:8] = lane_lts[j] ? b_i[j*8+:8] : a_i[j*8+:8];
      XU_VMIN:
      for (int j = 0; j < Bytes; j++) result_o[j*8+:8] = lane_lts[j] ? a_i[j*8+:8] : b_i[j*8+:8];
      XU_VMAXU:
      for (int j = 0; j < Bytes; j++) result_o[j*8+:8] = lane_ltu[j] ? b_i[j*8+:8] : a_i[j*8+:8];
      XU_VMINU:
      for (int j = 0; j < Bytes; j++) result_o[j*8+:8] = lane_ltu[j] ? a_i[j*8+:8] : b_i[j*8+:8];
      XU_VCMPEQ: pred_o = lane_eq;
      XU_VCMPGT: pred_o = ~lane_lts & ~lane_eq;
      XU_VCMPGTU: pred_o = ~lane_ltu & ~lane_eq;
      XU_VASL, XU_VASR, XU_VLSR: result_o = shifted;
      XU_AND64: result_o = a_i & b_i;
      XU_OR64: result_o = a_i | b_i;
      XU_XOR64: result_o = a_i ^ b_i;
      XU_VACS: begin
        result_o = acs_sum;
        sat_o = sat_en & |acs_ovf;
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  /* verilator coverage_off */
  // invariants
  logic             shifting;
  logic             comparing;
  logic [      6:0] lane_bits;
  logic [      5:0] lane_last;
  logic [      3:0] lane_bytes;
  logic [      5:0] requested;
  logic [     63:0] vacated;
  logic [     63:0] sign_fill;
  logic [Bytes-1:0] pred_split;
  logic [Bytes-1:0] byte_max;
  logic [Bytes-1:0] byte_min;
  logic [Bytes-1:0] lane_max;
  logic [Bytes-1:0] lane_min;
  logic [Bytes-1:0] lane_clamp;
  logic [      3:0] acs_clamp;
  logic             lane_clamped;
  logic             acs_clamped;

  assign shifting   = (op == XU_VASL) | (op == XU_VASR) | (op == XU_VLSR);
  assign comparing  = (op == XU_VCMPEQ) | (op == XU_VCMPGT) | (op == XU_VCMPGTU);
  assign lane_bits  = 7'd8 << lane_size;
  assign lane_last  = 6'(lane_bits - 7'd1);
  assign lane_bytes = 4'd1 << lane_size;
  assign requested  = b_i[5:0] & lane_last;

  // bits that a shift empties, and the lane sign that fills them
  for (genvar i = 0; i < 64; i++) begin : g_vacated
    logic [6:0] position;
    assign position = {1'b0, 6'(i) & lane_last};
    assign vacated[i] = left ? position < 7'(requested) : position >= lane_bits - 7'(requested);
    assign sign_fill[i] = arith & a_i[6'(i)|lane_last];
  end

  // every byte of a lane against its limit, and the lane as a whole
  for (genvar j = 0; j < Bytes; j++) begin : g_lane
    logic [Bytes-1:0] members;
    assign members = 8'((16'd1 << lane_bytes) - 16'd1) << (j & ~(int'(lane_bytes) - 1));
    assign pred_split[j] = pred_o[j] != pred_o[j|(int'(lane_bytes)-1)];
    assign byte_max[j] = result_o[j*8+:8] == (lane_top[j] ? 8'h7F : 8'hFF);
    assign byte_min[j] = result_o[j*8+:8] == (lane_top[j] ? 8'h80 : 8'h00);
    assign lane_max[j] = &(byte_max | ~members);
    assign lane_min[j] = &(byte_min | ~members);
    assign lane_clamp[j] = a_i[(j|(int'(lane_bytes)-1))*8+7] ? lane_min[j] : lane_max[j];
  end

  // an overflowing path metric sum clamps towards the sign of its wide sum
  for (genvar k = 0; k < 4; k++) begin : g_acs_clamp
    logic signed [16:0] path;
    logic signed [16:0] step;
    logic               negative;
    assign path = 17'($signed(a_i[(k%2)*16+:16]));
    assign step = 17'($signed(b_i[15:0]));
    assign negative = ((k == 0 || k == 3) ? path + step : path - step) < 0;
    assign acs_clamp[k] = result_o[k*16+:16] == (negative ? 16'h8000 : 16'h7FFF);
  end

  assign lane_clamped = (op == XU_VADD || op == XU_VSUB) && lane_clamp != '0;
  assign acs_clamped  = op == XU_VACS && acs_clamp != '0;

  `EEL_ASSERT_COMB(SimdShiftInLane, 7'(amount) < lane_bits)
  `EEL_ASSERT_COMB(SimdShiftFill, !shifting || ((result_o ^ sign_fill) & vacated) == '0)
  `EEL_ASSERT_COMB(SimdShiftByZero, !shifting || requested != '0 || result_o == a_i)
  `EEL_ASSERT_COMB(SimdPredOnlyCompare, comparing || pred_o == '0)
  `EEL_ASSERT_COMB(SimdPredLaneWhole, pred_split == '0)
  `EEL_ASSERT_COMB(SimdSatOnlyClamped, !sat_o || (sat_en && (lane_clamped || acs_clamped)))
  /* verilator coverage_on */
`endif

endmodule
