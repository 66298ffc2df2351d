module eel_flow_branch
  import eel_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  logic                          valid_i,
  // the fault, trap and pass fields of the packet are handled elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input  flow_pkt_t                     pkt_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [31:0]                   rs_i,
  input  loop_regs_t                    run_i,
  input  logic [31:0]                   rte_pc_i,
  input  logic                          flow_en_i,
  input  logic                          cmpj_res_i,

  output flow_outcome_t                 outcome_o
);

  `include "eel_assert.svh"

  // Every result below is formed twice, once for each value of the flow
  // slot's decision (its enable, or the compare of cmpjump), and the late
  // decision only picks one of the two. Only that bit follows the E1
  // compares, so the redirect and the running loop state stay off the
  // .new select.
  flow_op_e op;
  logic     is_branch;

  assign op = pkt_i.fl.op;
  assign is_branch = pkt_i.has_flow &&
                     (op == FL_JUMP || op == FL_CALL || op == FL_JUMPR || op == FL_CALLR ||
                      op == FL_CMPJ);

  // taken target
  logic [31:0] target;
  logic        target_match;

  always_comb begin
    target = pkt_i.offset_pc;
    if (op == FL_JUMPR || op == FL_CALLR) begin
      target = {rs_i[31:2], 2'b00};
    end else if (op == FL_RTE) begin
      target = rte_pc_i;
    end
    target_match = target == pkt_i.next_pc;
  end

  // loop back edges when not taken
  logic        lc0_above;
  logic        lc1_above;
  logic        back0;
  logic        back1;
  logic [31:0] fall_next;
  logic        fall_match;

  assign lc0_above = |run_i[LoopLc0][31:1];
  assign lc1_above = |run_i[LoopLc1][31:1];
  assign back0 = pkt_i.loop_end[0] && lc0_above;
  assign back1 = pkt_i.loop_end[1] && !back0 && lc1_above;

  always_comb begin
    if (back0) begin
      fall_next = run_i[LoopSa0];
    end else if (back1) begin
      fall_next = run_i[LoopSa1];
    end else begin
      fall_next = pkt_i.seq_pc;
    end
    fall_match = fall_next == pkt_i.next_pc;
  end

  // outcome for one decision
  function automatic flow_outcome_t resolve(logic decision);
    flow_outcome_t result;
    logic          taken;

    result = '0;
    result.flow_en = pkt_i.has_flow && (op == FL_CMPJ || decision);
    taken = is_branch ? decision : pkt_i.has_flow && op == FL_RTE;
    result.taken = taken;
    result.next = taken ? target : fall_next;
    result.next_match = taken ? target_match : fall_match;
    result.loop_after = run_i;

    if (!taken && pkt_i.loop_end[0]) begin
      result.loop_wr[LoopLc0] = 1'b1;
      result.loop_after[LoopLc0] = lc0_above ? run_i[LoopLc0] - 32'd1 : '0;
    end
    if (!taken && pkt_i.loop_end[1] && !back0) begin
      result.loop_wr[LoopLc1] = 1'b1;
      result.loop_after[LoopLc1] = lc1_above ? run_i[LoopLc1] - 32'd1 : '0;
    end

    if (result.flow_en && op == FL_LOOP) begin
      result.loop_wr[{pkt_i.fl.level, 1'b0}] = 1'b1;
      result.loop_wr[{pkt_i.fl.level, 1'b1}] = 1'b1;
      result.loop_after[{pkt_i.fl.level, 1'b0}] = pkt_i.offset_pc;
      result.loop_after[{pkt_i.fl.level, 1'b1}] = pkt_i.fl.regcount ? rs_i :
                                                                     {22'd0, pkt_i.fl.cnt};
    end
    if (result.flow_en && op == FL_TFRCR && pkt_i.fl.cr <= CR_LC1) begin
      result.loop_wr[pkt_i.fl.cr[1:0]] = 1'b1;
      result.loop_after[pkt_i.fl.cr[1:0]] = rs_i;
    end
    return result;
  endfunction

  flow_outcome_t outcome_off;
  flow_outcome_t outcome_on;
  logic          decision;

  assign outcome_off = resolve(1'b0);
  assign outcome_on = resolve(1'b1);
  assign decision = op == FL_CMPJ ? cmpj_res_i : flow_en_i;
  assign outcome_o = decision ? outcome_on : outcome_off;

  `EEL_ASSERT(TakenNeedsFlow, !valid_i || !outcome_o.taken || pkt_i.has_flow)
  `EEL_ASSERT(OneLoopBack, !(back0 && back1))

endmodule
