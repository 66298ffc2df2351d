module eel_xu
  import eel_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input uop_t                      r_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pipe_t                     pipe_i,
    input opnd_t                     opnd_i,
    input logic  [NumPreds-1:0][7:0] preds_i,
    input logic  [        31:0]      hist_i,
    input logic                      en_e1_i,

    output pres_t       cmp_e1_o,
    output lane_t       lane_e2_o,
    output pres_t       pred_e2_o,
    output xu_w_t       w_o,
    output logic  [3:0] macs_o
);

  `include "eel_assert.svh"

  if (SLOT > SlotX1) begin : g_bad_slot
    $error("eel_xu serves slots X0 and X1 only");
  end

  // vmpywh sums need 49 bits, and the vmpyh lanes 2 and 3 need 34
  localparam int unsigned PartW = 50;
  localparam int unsigned UpperW = 34;

  typedef struct packed {
    logic        alu;
    logic        xu;
    logic [5:0]  op;
    logic [2:0]  aux;
    reg_ref_t    d;
    logic        pd_en;
    logic [1:0]  pd;
    logic [1:0]  ps;
    logic [1:0]  pt;
    logic        b_imm;
    logic [31:0] imm;
  } e1_ctl_t;

  typedef struct packed {
    logic             xu;
    logic [5:0]       op;
    logic [2:0]       aux;
    reg_ref_t         d;
    logic [1:0]       pd;
    logic             early;
    logic [63:0]      early_result;
    logic [7:0]       early_pred;
    logic             early_sat;
    logic [3:0][33:0] products;
    logic [63:0]      acc;
    logic [31:0]      hist;
    logic [3:0]       macs;
  } e2_xu_t;

  typedef struct packed {
    logic                   xu;
    logic [5:0]             op;
    logic                   sat_en;
    reg_ref_t               d;
    logic [1:0]             pd;
    logic [63:0]            total;
    logic [1:0][PartW-1:0]  part;
    logic [1:0][UpperW-1:0] upper;
    logic [7:0]             pred;
    logic                   sat;
    logic [31:0]            hist;
    logic [3:0]             macs;
  } e3_xu_t;

  function automatic logic is_early(input logic [5:0] op);
    unique case (xu_op_e'(op))
      XU_VADD, XU_VSUB, XU_VMAX, XU_VMIN, XU_VMAXU, XU_VMINU, XU_VCMPEQ, XU_VCMPGT, XU_VCMPGTU,
      XU_VASL, XU_VASR, XU_VLSR, XU_AND64, XU_OR64, XU_XOR64:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_vcmp(input logic [5:0] op);
    return op == XU_VCMPEQ || op == XU_VCMPGT || op == XU_VCMPGTU;
  endfunction

  function automatic logic can_saturate(input logic [5:0] op, input logic sat_en);
    unique case (xu_op_e'(op))
      XU_CMPY, XU_LMSMAC: return 1'b1;
      XU_VADD, XU_VSUB, XU_VFIR, XU_VMPYH, XU_VMPYWH, XU_VACS: return sat_en;
      default: return 1'b0;
    endcase
  endfunction

  // E1 control
  e1_ctl_t e1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_q <= '0;
    end else begin
      e1_q.alu <= (r_uop_i.cls == UC_ALU);
      e1_q.xu <= (r_uop_i.cls == UC_XU);
      e1_q.op <= r_uop_i.op;
      e1_q.aux <= r_uop_i.aux[2:0];
      e1_q.d <= r_uop_i.d;
      e1_q.pd_en <= r_uop_i.pd_en;
      e1_q.pd <= r_uop_i.pd;
      e1_q.ps <= r_uop_i.ps;
      e1_q.pt <= r_uop_i.pt;
      e1_q.b_imm <= r_uop_i.b_imm;
      e1_q.imm <= r_uop_i.imm;
    end
  end

  logic valid_e1;
  logic alu_e1;
  logic xu_e1;

  assign valid_e1 = pipe_i[StE1].valid;
  assign alu_e1 = valid_e1 & e1_q.alu;
  assign xu_e1 = valid_e1 & e1_q.xu;

  // ALU32
  logic [31:0] alu_b;
  logic [63:0] alu_result;
  logic [ 7:0] alu_pred;
  logic        alu_writes;

  assign alu_b = e1_q.b_imm ? e1_q.imm : opnd_i.b[31:0];

  eel_alu32 u_alu32 (
      .op_i(e1_q.op),
      .a_i(opnd_i.a[31:0]),
      .b_i(alu_b),
      .imm_i(e1_q.imm),
      .ps_i(e1_q.ps),
      .pt_i(e1_q.pt),
      .preds_i(preds_i),
      .sel_i(en_e1_i),
      .result_o(alu_result),
      .pred_o(alu_pred)
  );

  // mux writes whatever its select, so its condition is not an enable
  assign alu_writes   = (e1_q.op == ALU_MUX) | en_e1_i;

  // cmp_e1_o leaves out en_e1_i to keep the .new path free of a loop through eel_flow
  assign cmp_e1_o.en  = alu_e1 & e1_q.pd_en;
  assign cmp_e1_o.pd  = e1_q.pd;
  assign cmp_e1_o.val = alu_pred;

  lane_t lane_e2_q;
  pres_t pred_e2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_e2_q <= '0;
      pred_e2_q <= '0;
    end else begin
      lane_e2_q.en   <= alu_e1 & e1_q.d.en & alu_writes;
      lane_e2_q.pair <= e1_q.d.pair;
      lane_e2_q.id   <= e1_q.d.id;
      lane_e2_q.data <= alu_result;
      pred_e2_q.en   <= alu_e1 & e1_q.pd_en & en_e1_i;
      pred_e2_q.pd   <= e1_q.pd;
      pred_e2_q.val  <= alu_pred;
    end
  end

  always_comb begin
    lane_e2_o = lane_e2_q;
    lane_e2_o.en = lane_e2_q.en & pipe_i[StE2].valid;
    pred_e2_o = pred_e2_q;
    pred_e2_o.en = pred_e2_q.en & pipe_i[StE2].valid;
  end

  // E1 vector ALU and multiply array
  logic [63:0]       simd_result;
  logic [ 7:0]       simd_pred;
  logic              simd_sat;
  logic [ 3:0][33:0] product;
  logic [ 3:0]       macs_e1;

  eel_xu_simd u_simd (
      .op_i(e1_q.op),
      .aux_i(e1_q.aux),
      .a_i(opnd_i.a),
      .b_i(opnd_i.b),
      .result_o(simd_result),
      .pred_o(simd_pred),
      .sat_o(simd_sat)
  );

  eel_xu_mul u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .r_op_i(r_uop_i.cls == UC_XU ? r_uop_i.op : 6'(XU_VADD)),
      .r_unsigned_i(r_uop_i.aux[3]),
      .a_i(opnd_i.a),
      .b_i(opnd_i.b),
      .product_o(product),
      .macs_o(macs_e1)
  );

  e2_xu_t e2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_q <= '0;
    end else begin
      e2_q.xu <= xu_e1;
      e2_q.op <= e1_q.op;
      e2_q.aux <= e1_q.aux;
      e2_q.d <= e1_q.d;
      e2_q.pd <= e1_q.pd;
      e2_q.early <= is_early(e1_q.op);
      e2_q.early_result <= simd_result;
      e2_q.early_pred <= simd_pred;
      e2_q.early_sat <= simd_sat;
      e2_q.products <= product;
      e2_q.acc <= opnd_i.c;
      e2_q.hist <= hist_i;
      e2_q.macs <= xu_e1 ? macs_e1 : 4'd0;
    end
  end

  // E2 reduction
  logic [63:0]             reduce_sum;
  logic [ 1:0][ PartW-1:0] reduce_part;
  logic [ 1:0][UpperW-1:0] reduce_upper;
  logic                    reduce_sat;
  logic [31:0]             reduce_hist;

  eel_xu_reduce #(
      .PartW (PartW),
      .UpperW(UpperW)
  ) u_reduce (
      .op_i(e2_q.op),
      .aux_i(e2_q.aux[1:0]),
      .product_i(e2_q.products),
      .acc_i(e2_q.acc),
      .early_i(e2_q.early_result),
      .hist_i(e2_q.hist),
      .sum_o(reduce_sum),
      .hist_o(reduce_hist),
      .part_o(reduce_part),
      .upper_o(reduce_upper),
      .sat_o(reduce_sat)
  );

  e3_xu_t e3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_q <= '0;
    end else begin
      e3_q.xu <= e2_q.xu & pipe_i[StE2].valid;
      e3_q.op <= e2_q.op;
      e3_q.sat_en <= e2_q.aux[2];
      e3_q.d <= e2_q.d;
      e3_q.pd <= e2_q.pd;
      e3_q.total <= e2_q.early ? e2_q.early_result : reduce_sum;
      e3_q.part <= reduce_part;
      e3_q.upper <= reduce_upper;
      e3_q.pred <= e2_q.early_pred;
      e3_q.sat <= e2_q.early_sat | reduce_sat;
      e3_q.hist <= reduce_hist;
      e3_q.macs <= e2_q.macs;
    end
  end

  // E3 saturation and packing
  logic [63:0] final_result;
  logic        final_sat;

  eel_xu_final #(
      .PartW (PartW),
      .UpperW(UpperW)
  ) u_final (
      .op_i(e3_q.op),
      .sat_en_i(e3_q.sat_en),
      .sum_i(e3_q.total),
      .part_i(e3_q.part),
      .upper_i(e3_q.upper),
      .result_o(final_result),
      .sat_o(final_sat)
  );

  logic valid_e3;
  xu_w_t w_q;
  logic [3:0] macs_q;

  assign valid_e3 = e3_q.xu & pipe_i[StE3].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q <= '0;
      macs_q <= 4'd0;
    end else begin
      w_q.lane.en <= valid_e3 & e3_q.d.en & ~is_vcmp(e3_q.op);
      w_q.lane.pair <= e3_q.d.pair;
      w_q.lane.id <= e3_q.d.id;
      w_q.lane.data <= final_result;
      w_q.pred.en <= valid_e3 & is_vcmp(e3_q.op);
      w_q.pred.pd <= e3_q.pd;
      w_q.pred.val <= e3_q.pred;
      w_q.usr_set <= valid_e3 & (e3_q.sat | final_sat);
      w_q.hist_en <= valid_e3 & (e3_q.op == XU_VACS);
      w_q.hist <= e3_q.hist;
      macs_q <= valid_e3 ? e3_q.macs : 4'd0;
    end
  end

  logic valid_w;
  assign valid_w = pipe_i[StW].valid;

  always_comb begin
    w_o = w_q;
    w_o.lane.en = w_q.lane.en & valid_w;
    w_o.pred.en = w_q.pred.en & valid_w;
    w_o.usr_set = w_q.usr_set & valid_w;
    w_o.hist_en = w_q.hist_en & valid_w;
  end

  assign macs_o = valid_w ? macs_q : 4'd0;

  // invariants
  `EEL_ASSERT(AluXuExclusive, !(e1_q.alu && e1_q.xu))
  `EEL_ASSERT(LaneE2FromAlu, lane_e2_o.en |-> pipe_i[StE2].valid)
  `EEL_ASSERT(MacsInRange, macs_o <= 4'd4)
  `EEL_ASSERT(UsrOnlyWhenSaturating, valid_e3 && (e3_q.sat || final_sat) |-> can_saturate(
                                     e3_q.op, e3_q.sat_en))
  `EEL_ASSERT(PredOrLaneNotBoth, !(w_q.lane.en && w_q.pred.en))
  `EEL_ASSERT(HistOnlyFromVacs, w_q.hist_en |-> !w_q.pred.en)
  `EEL_ASSERT(NoXuPredWithoutValid, w_o.pred.en |-> valid_w)
  `EEL_ASSERT(XuStagesInOrder, e3_q.xu |-> $past(e2_q.xu))
  `EEL_ASSERT_KNOWN(LaneEnKnown, w_o.lane.en)
  `EEL_ASSERT_KNOWN(PredEnKnown, w_o.pred.en)
  `EEL_ASSERT_KNOWN(CmpEnKnown, cmp_e1_o.en)
  `EEL_ASSERT_KNOWN(LaneE2EnKnown, lane_e2_o.en)

endmodule
