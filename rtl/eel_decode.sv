module eel_decode
  import eel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  ppkt_t pkt_i,
    output pkt_t  pkt_o
);

  `include "eel_assert.svh"

  localparam int unsigned NumCrs = 19;

  // the slot words hold data, not instructions, in a debug or entry micro-op
  logic op_pkt;

  assign op_pkt = pkt_i.header.dbg || pkt_i.header.irq;

  uop_t [NumSlots-1:0] slot_uop;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic word_valid;
    logic sub_valid;

    assign word_valid = pkt_i.slot[s].valid && !pkt_i.slot[s].sub && !op_pkt;
    assign sub_valid  = pkt_i.slot[s].valid && pkt_i.slot[s].sub && !op_pkt;

    // only the operation fields are used, the checks and summary were made at queue entry
    /* verilator lint_off UNUSEDSIGNAL */
    logic                ill;
    logic [  NumCrs-1:0] cr_wr;
    logic                cr_rd;
    logic [NumPreds-1:0] prd;
    logic [NumPreds-1:0] pwr_all;
    logic                usr_rd;
    logic                usr_tfr;
    logic                hist_rd;
    logic                cs_rd;
    /* verilator lint_on UNUSEDSIGNAL */

    eel_decode_slot #(
        .SUMMARY(1'b0)
    ) u_slot (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(pkt_i.slot[s].valid),
        .word_valid_i(word_valid),
        .word_i(pkt_i.slot[s].word[27:0]),
        .sub_valid_i(sub_valid),
        .sub_i(pkt_i.slot[s].word[13:0]),
        .uop_o(slot_uop[s]),
        .ill_o(ill),
        .cr_wr_o(cr_wr),
        .cr_rd_o(cr_rd),
        .prd_o(prd),
        .pwr_all_o(pwr_all),
        .usr_rd_o(usr_rd),
        .usr_tfr_o(usr_tfr),
        .hist_rd_o(hist_rd),
        .cs_rd_o(cs_rd)
    );
  end

  // debug access in X0
  // A register write is a movi. Other accesses are a tfrrc or tfrcr, where a
  // general register is read through the M0 case of tfrrc and a written value
  // comes in imm with b_imm set.
  uop_t dbg_uop;

  always_comb begin
    reg_id_t id;
    logic    reg_cr;

    reg_cr = 1'b1;
    unique case (pkt_i.dbg_num)
      CR_M0:  id = IdM0;
      CR_M1:  id = IdM1;
      CR_CS0: id = IdCs0;
      CR_CS1: id = IdCs1;
      default: begin
        id = reg_id_t'(pkt_i.dbg_num);
        reg_cr = 1'b0;
      end
    endcase
    if (!pkt_i.dbg_cr) begin
      id = reg_id_t'(pkt_i.dbg_num);
    end

    dbg_uop = '0;
    dbg_uop.imm = pkt_i.slot[SlotX0].word;
    if (pkt_i.dbg_write && !pkt_i.dbg_cr) begin
      dbg_uop.cls = UC_ALU;
      dbg_uop.op  = 6'(ALU_MOVI);
      dbg_uop.d   = '{en: 1'b1, pair: 1'b0, id: id};
    end else begin
      dbg_uop.cls   = UC_FLOW;
      dbg_uop.fl.op = pkt_i.dbg_write ? FL_TFRCR : FL_TFRRC;
      dbg_uop.fl.cr = pkt_i.dbg_cr ? pkt_i.dbg_num : 5'(CR_M0);
      if (pkt_i.dbg_write) begin
        dbg_uop.b_imm = 1'b1;
        dbg_uop.d = '{en: reg_cr, pair: 1'b0, id: id};
      end
    end
  end

  // packet
  always_comb begin
    pkt_o = '0;
    pkt_o.header.pc = pkt_i.header.pc;
    pkt_o.header.seq_pc = pkt_i.header.seq_pc;
    pkt_o.header.next_pc = pkt_i.header.next_pc;
    pkt_o.header.loop_end = pkt_i.header.loop_end;
    pkt_o.header.loop_back = pkt_i.header.loop_back;
    pkt_o.header.fetch_err = pkt_i.header.fetch_err;
    pkt_o.header.illegal = pkt_i.header.illegal;
    pkt_o.header.mwr = pkt_i.header.mwr;
    pkt_o.header.dbg = pkt_i.header.dbg;
    pkt_o.header.irq = pkt_i.header.irq;

    for (int s = 0; s < NumSlots; s++) begin
      pkt_o.uop[s] = slot_uop[s];
    end
    if (pkt_i.header.dbg) begin
      pkt_o.uop[SlotX0] = dbg_uop;
    end
    if (pkt_i.header.irq) begin
      pkt_o.uop[SlotX0].imm[IrqLineW-1:0] = pkt_i.slot[SlotX0].word[IrqLineW-1:0];
    end

    // register read selects come straight from the R-stage register
    for (int s = 0; s < NumSlots; s++) begin
      pkt_o.uop[s].a = pkt_i.slot[s].a;
      pkt_o.uop[s].b = pkt_i.slot[s].b;
      pkt_o.uop[s].c = pkt_i.slot[s].c;
    end

    pkt_o.summary.rd_mask = pkt_i.summary.rd_mask;
    pkt_o.summary.wr_short = pkt_i.summary.wr_short;
    pkt_o.summary.wr_long = pkt_i.summary.wr_long;
    pkt_o.summary.prd_mask = pkt_i.summary.prd_mask;
    pkt_o.summary.pwr_short = pkt_i.summary.pwr_short;
    pkt_o.summary.pwr_long = pkt_i.summary.pwr_long;
    pkt_o.summary.usr_rd = pkt_i.summary.usr_rd;
    pkt_o.summary.usr_wr = pkt_i.summary.usr_wr;
    pkt_o.summary.hist_rd = pkt_i.summary.hist_rd;
    pkt_o.summary.hist_wr = pkt_i.summary.hist_wr;
    pkt_o.summary.cr_rd = pkt_i.summary.cr_rd;
    pkt_o.summary.cr_wr = pkt_i.summary.cr_wr;
    pkt_o.summary.has_mem = pkt_i.summary.has_mem;
    pkt_o.summary.has_store = pkt_i.summary.has_store;
    pkt_o.summary.has_memop = pkt_i.summary.has_memop;
    pkt_o.summary.has_flow = pkt_i.summary.has_flow;
    pkt_o.summary.flow_slot = pkt_i.summary.flow_slot;
    pkt_o.summary.is_wait = pkt_i.summary.is_wait;
    pkt_o.summary.is_trap = pkt_i.summary.is_trap;
  end

  `EEL_ASSERT(DecOneOp, !(pkt_i.header.dbg && pkt_i.header.irq))
  `EEL_ASSERT(
      DecOpNoSlots,
      op_pkt |-> pkt_i.slot[0].valid == 1'b0 && pkt_i.slot[1].valid == 1'b0 && pkt_i.slot[2].valid == 1'b0 && pkt_i.slot[3].valid == 1'b0)
  `EEL_ASSERT(
      DecFaultNoSlots,
      pkt_i.header.illegal || pkt_i.header.fetch_err |-> pkt_i.slot[0].valid == 1'b0 && pkt_i.slot[1].valid == 1'b0 && pkt_i.slot[2].valid == 1'b0 && pkt_i.slot[3].valid == 1'b0)
  `EEL_ASSERT(DecMemSlots, pkt_o.uop[SlotX0].cls != UC_MEM && pkt_o.uop[SlotX1].cls != UC_MEM)
  `EEL_ASSERT(DecXuSlots, pkt_o.uop[SlotD0].cls != UC_XU && pkt_o.uop[SlotD1].cls != UC_XU)

endmodule
