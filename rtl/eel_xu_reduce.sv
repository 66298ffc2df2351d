`include "eel_assert.svh"

module eel_xu_reduce
  import eel_pkg::*;
#(
    parameter int unsigned PartW  = 50,
    parameter int unsigned UpperW = 34
) (
    input  logic [ 5:0]             op_i,
    input  logic [ 1:0]             aux_i,
    input  logic [ 3:0][      33:0] product_i,
    input  logic [63:0]             acc_i,
    input  logic [63:0]             early_i,
    input  logic [31:0]             hist_i,
    output logic [63:0]             sum_o,
    output logic [31:0]             hist_o,
    output logic [ 1:0][ PartW-1:0] part_o,
    output logic [ 1:0][UpperW-1:0] upper_o,
    output logic                    sat_o
);

  localparam logic [PartW-1:0] Round = PartW'('h8000);
  localparam logic [PartW-1:0] LmsStep = PartW'('h1_0000);
  localparam logic [33:0] LmsLimit = 34'h0_4000_0000;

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

  // lane sums of the rounding and saturating operations
  // Lanes 2 and 3 serve vmpyh alone. A lane that an operation does not use
  // carries an unspecified value, which eel_xu_final leaves out of the result
  // and of the saturation flag.
  logic [      1:0][PartW-1:0] wide;
  logic [      1:0][PartW-1:0] first;
  logic [      1:0][PartW-1:0] second;
  logic [      1:0][PartW-1:0] third;
  logic [      1:0]            carry;
  logic [      1:0][PartW-1:0] sum;
  logic [      1:0]            clamp;
  logic [PartW-1:0]            round;

  assign round   = rounding ? Round : '0;
  assign wide[0] = PartW'($signed(product_i[0]));
  assign wide[1] = PartW'($signed(product_i[1]));

  // Only (-32768)^2 rounds past the 32-bit limit of lmsmac, so its clamp is
  // found from the product. The accumulator is added in the high half, where
  // the clamp takes away one, and the high half is then shifted down.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      clamp[k] = (product_i[k] == LmsLimit);
    end
  end

  always_comb begin
    first  = '0;
    second = '0;
    third  = '0;
    carry  = 2'b00;
    unique case (op)
      XU_VMPYH: begin
        for (int k = 0; k < 2; k++) begin
          first[k]  = wide[k] << fractional;
          second[k] = round;
        end
      end
      XU_VMPYWH: begin
        for (int k = 0; k < 2; k++) begin
          first[k]  = PartW'($signed(product_i[2*k+1])) << (16 + fractional);
          second[k] = PartW'($signed(product_i[2*k])) << fractional;
          third[k]  = round;
        end
      end
      XU_VFIR: begin
        for (int k = 0; k < 2; k++) begin
          first[k]  = PartW'($signed(product_i[2*k])) << fractional;
          second[k] = PartW'($signed(product_i[2*k+1])) << fractional;
          if (accumulate) third[k] = PartW'($signed(acc_i[k*32+:32]));
        end
      end
      XU_CMPY: begin
        first[0]  = wide[0] << 1;
        second[0] = (PartW'($signed(product_i[1])) << 1) ^ {PartW{~conjugate}};
        carry[0]  = ~conjugate;
        first[1]  = PartW'($signed(product_i[3])) << 1;
        second[1] = (PartW'($signed(product_i[2])) << 1) ^ {PartW{conjugate}};
        carry[1]  = conjugate;
        for (int k = 0; k < 2; k++) third[k] = Round;
      end
      XU_LMSMAC: begin
        for (int k = 0; k < 2; k++) begin
          first[k]  = wide[k] << 1;
          second[k] = PartW'($signed(acc_i[k*16+:16])) << 16;
          third[k]  = clamp[k] ? Round - LmsStep : Round;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      sum[k] = first[k] + second[k] + third[k] + PartW'(carry[k]);
      part_o[k] = (op == XU_LMSMAC) ? PartW'($signed(sum[k]) >>> 16) : sum[k];
    end
    for (int k = 0; k < 2; k++) begin
      upper_o[k] = (fractional ? product_i[k+2] << 1 : product_i[k+2]) + UpperW'(round);
    end
  end

  assign sat_o = (op == XU_LMSMAC) & |clamp;

`ifndef SYNTHESIS
  /* verilator coverage_off */
  // invariants
  localparam logic signed [PartW-1:0] HalfUnit = PartW'('h8000);

  logic        [3:0][ PartW-1:0] extended;
  logic        [3:0][ PartW-1:0] scaled;
  logic        [1:0][ PartW-1:0] cmpy_exact;
  logic        [1:0][ PartW-1:0] exact;
  logic        [1:0][ PartW-1:0] error;
  logic        [1:0]             lane_rounds;
  logic        [1:0][UpperW-1:0] upper_error;
  logic signed [1:0][      15:0] best;

  for (genvar k = 0; k < 4; k++) begin : g_scaled
    assign extended[k] = PartW'($signed(product_i[k]));
    assign scaled[k]   = extended[k] << fractional;
  end

  assign cmpy_exact[0] = conjugate ? extended[0] + extended[1] : extended[0] - extended[1];
  assign cmpy_exact[1] = conjugate ? extended[3] - extended[2] : extended[3] + extended[2];

  // the lane sum before rounding, and what rounding added to it
  for (genvar k = 0; k < 2; k++) begin : g_lane
    logic [PartW-1:0] fir_acc;
    logic [PartW-1:0] lms_acc;

    assign fir_acc = {PartW{accumulate}} & PartW'($signed(acc_i[k*32+:32]));
    assign lms_acc = PartW'($signed(acc_i[k*16+:16])) << 16;

    always_comb begin
      unique case (op)
        XU_VMPYH:  exact[k] = scaled[k];
        XU_VMPYWH: exact[k] = (scaled[2*k+1] << 16) + scaled[2*k];
        XU_VFIR:   exact[k] = scaled[2*k] + scaled[2*k+1] + fir_acc;
        XU_CMPY:   exact[k] = cmpy_exact[k] << 1;
        XU_LMSMAC: exact[k] = (extended[k] << 1) + lms_acc;
        default:   exact[k] = sum[k];
      endcase
    end

    assign error[k] = sum[k] - exact[k];
    assign lane_rounds[k] = $signed(error[k]) >= -HalfUnit && $signed(error[k]) <= HalfUnit;
    assign upper_error[k] = upper_o[k] - UpperW'(scaled[k+2]);
  end

  for (genvar k = 0; k < 2; k++) begin : g_best
    assign best[k] = $signed(metric[2*k]) > $signed(metric[2*k+1]) ? metric[2*k] : metric[2*k+1];
  end

  `EEL_ASSERT_COMB(ReduceRoundHalfUnit, lane_rounds == 2'b11)
  `EEL_ASSERT_COMB(ReduceUpperRoundHalfUnit,
                   upper_error[0] <= UpperW'(HalfUnit) && upper_error[1] <= UpperW'(HalfUnit))
  `EEL_ASSERT_COMB(ReduceAcsSelectsLarger, op != XU_VACS || sum_o == {32'd0, best[1], best[0]})
  `EEL_ASSERT_COMB(ReduceHistShift, op == XU_VACS ? hist_o[31:2] == hist_i[29:0] : hist_o == hist_i)
  /* verilator coverage_on */
`endif

endmodule
