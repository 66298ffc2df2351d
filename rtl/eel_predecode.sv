module eel_predecode
  import eel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      valid_i,
    input logic [NumSlots-1:0][31:0] words_i,
    input logic [         2:0]       nwords_i,
    input logic                      bad_parse_i,
    input logic                      fetch_err_i,
    input logic [        31:0]       pc_i,
    input logic [        31:0]       seq_pc_i,
    input logic [        31:0]       next_pc_i,
    input logic [         1:0]       loop_end_i,
    input logic [         1:0]       loop_back_i,

    output ppkt_t pkt_o
);

  `include "eel_assert.svh"

  localparam int unsigned NumCrs = 19;

  // control registers whose writes reach eel_flow or SCHED at commit
  localparam logic [NumCrs-1:0] FlowCrMask = 19'b011_1111_0000_0000_1111;

  function automatic reg_mask_t ref_mask(input reg_ref_t r);
    reg_mask_t m;
    m = '0;
    if (r.en) begin
      m[r.id] = 1'b1;
      if (r.pair) m[r.id+1] = 1'b1;
    end
    return m;
  endfunction

  function automatic logic [NumPreds-1:0] pbit(input logic [1:0] p);
    logic [NumPreds-1:0] m;
    m = '0;
    m[p] = 1'b1;
    return m;
  endfunction

  typedef logic [NumCrs-1:0] cr_mask_t;

  // slot assignment
  logic        duplex;
  logic [ 2:0] nslots;
  logic [ 1:0] last_parse;
  logic [13:0] sub_lo;
  logic [13:0] sub_hi;

  assign last_parse = words_i[2'(nwords_i-3'd1)][31:30];
  assign sub_lo = words_i[2'(nwords_i-3'd1)][13:0];
  assign sub_hi = words_i[2'(nwords_i-3'd1)][29:16];
  assign duplex = (last_parse == 2'b00);
  assign nslots = nwords_i + {2'd0, duplex};

  uop_t     [NumSlots-1:0]               slot_uop;
  logic     [NumSlots-1:0]               slot_ill;
  cr_mask_t [NumSlots-1:0]               slot_cr_wr;
  logic     [NumSlots-1:0]               slot_cr_rd;
  logic     [NumSlots-1:0][NumPreds-1:0] slot_prd;
  logic     [NumSlots-1:0][NumPreds-1:0] slot_pwr_all;
  logic     [NumSlots-1:0]               slot_usr_rd;
  logic     [NumSlots-1:0]               slot_usr_tfr;
  logic     [NumSlots-1:0]               slot_hist_rd;
  logic     [NumSlots-1:0]               slot_cs_rd;

  logic     [NumSlots-1:0]               slot_word_valid;
  logic     [NumSlots-1:0]               slot_sub_valid;
  logic     [NumSlots-1:0][        31:0] slot_word;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic        word_valid;
    logic        sub_valid;
    logic [27:0] word;
    logic [13:0] sub;
    int          k;

    assign k = s + int'(nslots) - NumSlots;
    assign sub_valid = duplex && s >= SlotD0;
    assign word_valid = !sub_valid && k >= 0 && k < NumSlots;
    assign word = words_i[k[1:0]][27:0];
    assign sub = (s == SlotD0) ? sub_lo : sub_hi;

    assign slot_word_valid[s] = word_valid;
    assign slot_sub_valid[s] = sub_valid;
    assign slot_word[s] = sub_valid ? {18'd0, sub} : words_i[k[1:0]];

    eel_decode_slot #(
        .OPERATION(1'b0)
    ) u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(valid_i),
        .word_valid_i(word_valid),
        .word_i(word),
        .sub_valid_i(sub_valid),
        .sub_i(sub),
        .uop_o(slot_uop[s]),
        .ill_o(slot_ill[s]),
        .cr_wr_o(slot_cr_wr[s]),
        .cr_rd_o(slot_cr_rd[s]),
        .prd_o(slot_prd[s]),
        .pwr_all_o(slot_pwr_all[s]),
        .usr_rd_o(slot_usr_rd[s]),
        .usr_tfr_o(slot_usr_tfr[s]),
        .hist_rd_o(slot_hist_rd[s]),
        .cs_rd_o(slot_cs_rd[s])
    );
  end

  // packet checks and summary
  logic                 ill_pkt;
  logic  [NumPreds-1:0] new_used;
  logic  [NumPreds-1:0] new_made;
  logic  [NumPreds-1:0] new_maybe;
  logic                 new_chain;
  ppkt_t                pkt;

  always_comb begin
    reg_mask_t gpr_acc;
    reg_mask_t gpr_dup;
    logic [NumPreds-1:0] pred_acc;
    logic [NumPreds-1:0] pred_dup;
    cr_mask_t cr_acc;
    cr_mask_t cr_dup;
    cr_mask_t cr_mark;
    reg_mask_t wm;
    logic [NumPreds-1:0] pm;
    logic [2:0] nflow;
    logic [2:0] nmem;
    logic any_memop;
    logic any_sat;
    logic any_usr_tfr;
    // the operation fields of a slot are decoded again in R and not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    uop_t u;
    /* verilator lint_on UNUSEDSIGNAL */

    gpr_acc = '0;
    gpr_dup = '0;
    pred_acc = '0;
    pred_dup = '0;
    cr_acc = '0;
    cr_dup = '0;
    nflow = '0;
    nmem = '0;
    any_memop = 1'b0;
    any_sat = 1'b0;
    any_usr_tfr = 1'b0;
    new_used = '0;
    new_made = '0;
    new_maybe = '0;
    new_chain = 1'b0;
    ill_pkt = bad_parse_i || (duplex && nwords_i > 3'd3);

    pkt = '0;
    pkt.header.pc = pc_i;
    pkt.header.seq_pc = seq_pc_i;
    pkt.header.next_pc = next_pc_i;
    pkt.header.loop_end = loop_end_i;
    pkt.header.loop_back = loop_back_i;

    // a loop-end mark writes the count of its level
    cr_mark = '0;
    cr_mark[CR_LC0] = loop_end_i[0];
    cr_mark[CR_LC1] = loop_end_i[1];
    cr_acc = cr_mark;

    for (int s = 0; s < NumSlots; s++) begin
      u = slot_uop[s];
      pkt.slot[s].valid = slot_word_valid[s] || slot_sub_valid[s];
      pkt.slot[s].sub = slot_sub_valid[s];
      pkt.slot[s].word = slot_word[s];
      pkt.slot[s].a = u.a;
      pkt.slot[s].b = u.b;
      pkt.slot[s].c = u.c;
      if (slot_ill[s]) ill_pkt = 1'b1;

      // slot classes
      if (u.cls == UC_MEM && s < SlotD0) ill_pkt = 1'b1;
      if (u.cls == UC_XU && s >= SlotD0) ill_pkt = 1'b1;

      // register writes, base update counted apart from the destination
      wm = ref_mask(u.d);
      if ((gpr_acc & wm) != '0) gpr_dup = gpr_dup | (gpr_acc & wm);
      gpr_acc = gpr_acc | wm;
      if (u.d_long) pkt.summary.wr_long = pkt.summary.wr_long | wm;
      else pkt.summary.wr_short = pkt.summary.wr_short | wm;
      wm = ref_mask(u.base_upd);
      gpr_dup = gpr_dup | (gpr_acc & wm);
      gpr_acc = gpr_acc | wm;
      pkt.summary.wr_short = pkt.summary.wr_short | wm;

      // predicate writes
      pm = slot_pwr_all[s] | (u.pd_en ? pbit(u.pd) : '0);
      pred_dup = pred_dup | (pred_acc & pm);
      pred_acc = pred_acc | pm;
      if (u.pd_long) pkt.summary.pwr_long = pkt.summary.pwr_long | pm;
      else pkt.summary.pwr_short = pkt.summary.pwr_short | pm;

      // control register writes
      cr_dup = cr_dup | (cr_acc & slot_cr_wr[s]);
      cr_acc = cr_acc | slot_cr_wr[s];

      // reads
      pkt.summary.rd_mask = pkt.summary.rd_mask | ref_mask(u.a) | ref_mask(u.b) | ref_mask(u.c);
      if (slot_cs_rd[s] && !u.mem.msel) pkt.summary.rd_mask[IdCs0] = 1'b1;
      if (slot_cs_rd[s] && u.mem.msel) pkt.summary.rd_mask[IdCs1] = 1'b1;
      pkt.summary.prd_mask = pkt.summary.prd_mask | slot_prd[s];
      if (u.cond.en && !u.cond.is_new)
        pkt.summary.prd_mask = pkt.summary.prd_mask | pbit(u.cond.pred);
      if (u.cond.en && u.cond.is_new) new_used = new_used | pbit(u.cond.pred);

      // a predicate writer may not depend on a .new predicate
      if (u.cond.en && u.cond.is_new && (u.pd_en || slot_pwr_all[s] != '0)) new_chain = 1'b1;
      if (u.pd_en && !u.pd_long &&
          ((u.cls == UC_ALU && u.op inside {ALU_CMPEQ, ALU_CMPGT, ALU_CMPGTU}) ||
           (u.cls == UC_FLOW && u.fl.op == FL_CMPJ))) begin
        new_made = new_made | pbit(u.pd);
        if (u.cond.en) new_maybe = new_maybe | pbit(u.pd);
      end
      pkt.summary.usr_rd  = pkt.summary.usr_rd | slot_usr_rd[s];
      pkt.summary.hist_rd = pkt.summary.hist_rd | slot_hist_rd[s];
      pkt.summary.cr_rd   = pkt.summary.cr_rd | slot_cr_rd[s];

      // class counts
      if (u.cls == UC_FLOW) begin
        nflow = nflow + 3'd1;
        pkt.summary.has_flow = 1'b1;
        pkt.summary.flow_slot = 2'(s);
        pkt.summary.is_wait = (u.fl.op == FL_WAIT);
        pkt.summary.is_trap = (u.fl.op == FL_TRAP);
      end
      if (u.cls == UC_MEM) begin
        nmem = nmem + 3'd1;
        pkt.summary.has_mem = 1'b1;
        if (u.mem.store) pkt.summary.has_store = 1'b1;
        if (u.mem.memop) begin
          pkt.summary.has_memop = 1'b1;
          any_memop = 1'b1;
        end
      end
      if (u.usr_wr) any_sat = 1'b1;
      if (slot_usr_tfr[s]) any_usr_tfr = 1'b1;
    end

    pkt.summary.usr_wr  = any_sat | any_usr_tfr;
    pkt.summary.hist_wr = cr_acc[CR_HIST];
    pkt.summary.cr_wr   = ((cr_acc & FlowCrMask) != '0);

    if (gpr_dup != '0 || pred_dup != '0 || cr_dup != '0) ill_pkt = 1'b1;
    if (any_sat && any_usr_tfr) ill_pkt = 1'b1;
    if (nflow > 3'd1) ill_pkt = 1'b1;
    if (any_memop && nmem > 3'd1) ill_pkt = 1'b1;
    if ((new_used & ~new_made) != '0) ill_pkt = 1'b1;
    if (new_chain) ill_pkt = 1'b1;

    // a .new read of a conditional compare falls back to the predicate before the packet
    pkt.summary.prd_mask = pkt.summary.prd_mask | (new_used & new_maybe);

    // faulting packets carry no work, only their addresses and loop prediction
    pkt.header.fetch_err = fetch_err_i;
    pkt.header.illegal   = ill_pkt && !fetch_err_i;
    if (ill_pkt || fetch_err_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        pkt.slot[s].valid = 1'b0;
        pkt.slot[s].sub = 1'b0;
        pkt.slot[s].a = '0;
        pkt.slot[s].b = '0;
        pkt.slot[s].c = '0;
      end
      pkt.summary.rd_mask = '0;
      pkt.summary.wr_short = '0;
      pkt.summary.wr_long = '0;
      pkt.summary.prd_mask = '0;
      pkt.summary.pwr_short = '0;
      pkt.summary.pwr_long = '0;
      pkt.summary.usr_rd = 1'b0;
      pkt.summary.usr_wr = 1'b0;
      pkt.summary.hist_rd = 1'b0;
      pkt.summary.hist_wr = 1'b0;
      pkt.summary.cr_rd = 1'b0;
      pkt.summary.cr_wr = 1'b0;
      pkt.summary.has_mem = 1'b0;
      pkt.summary.has_store = 1'b0;
      pkt.summary.has_memop = 1'b0;
      pkt.summary.has_flow = 1'b0;
      pkt.summary.flow_slot = '0;
      pkt.summary.is_wait = 1'b0;
      pkt.summary.is_trap = 1'b0;
    end
  end

  assign pkt_o = pkt;

  // invariants of a legal packet
  `EEL_ASSERT(PdNwordsRange, valid_i |-> (nwords_i >= 3'd1 && nwords_i <= 3'd4))
  `EEL_ASSERT(
      PdOneFlow,
      valid_i && !pkt.header.illegal && !pkt.header.fetch_err |-> $countones
      ({slot_uop[0].cls == UC_FLOW, slot_uop[1].cls == UC_FLOW, slot_uop[2].cls == UC_FLOW, slot_uop[3].cls == UC_FLOW}
          ) <= 1)
  `EEL_ASSERT(
      PdNoOverlap,
      valid_i && !pkt.header.illegal |-> ((pkt.summary.wr_short & pkt.summary.wr_long) == '0))
  `EEL_ASSERT(
      PdFaultEmpty,
      valid_i && (pkt.header.illegal || pkt.header.fetch_err) |-> (pkt.summary.rd_mask == '0 && pkt.summary.wr_short == '0 && pkt.summary.wr_long == '0 && !pkt.summary.has_mem))
  `EEL_ASSERT(PdNoNewChain, valid_i && new_chain |-> pkt.header.illegal || pkt.header.fetch_err)

endmodule
