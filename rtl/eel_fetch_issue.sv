module eel_fetch_issue
  import eel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ppkt_t    [MaxThreads-1:0] head_i,
    input ppkt_t                     vec_i,
    input grant_t                    grant_i,
    input dbg_req_t                  dbg_i,
    input irq_req_t [MaxThreads-1:0] irq_req_i,

    output ppkt_t r_pkt_o
);

  `include "eel_assert.svh"

  localparam int unsigned PktW = $bits(ppkt_t);

  typedef logic [PktW-1:0] pkt_bits_t;

  // memop slot and wait flag of a first pass, kept until its write pass
  typedef struct packed {
    logic   is_wait;
    logic   slot;
    pslot_t pslot;
  } memop_slot_t;

  // a memop packet holds exactly one access, and only a memop has group 01 form 11
  function automatic logic is_memop(input logic valid, input logic sub, input logic [3:0] major);
    return valid && !sub && major == 4'b0111;
  endfunction

  ppkt_t       r_pkt_q;
  memop_slot_t memop_r;
  memop_slot_t memop_e1_q;
  memop_slot_t memop_e2_q;
  memop_slot_t memop_e3_q;

  assign memop_r.slot = is_memop(
      r_pkt_q.slot[SlotD1].valid, r_pkt_q.slot[SlotD1].sub, r_pkt_q.slot[SlotD1].word[27:24]
  );
  assign memop_r.pslot = memop_r.slot ? r_pkt_q.slot[SlotD1] : r_pkt_q.slot[SlotD0];
  assign memop_r.is_wait = r_pkt_q.summary.is_wait;

  // injected micro-ops
  ppkt_t write_pkt;
  ppkt_t dbg_pkt;
  ppkt_t irq_pkt;

  always_comb begin
    write_pkt = '0;
    write_pkt.header.mwr = 1'b1;
    write_pkt.summary.is_wait = memop_e3_q.is_wait;
    write_pkt.slot[SlotD0+int'(memop_e3_q.slot)] = memop_e3_q.pslot;
  end

  assign dbg_pkt = dbg_packet(dbg_i.write, dbg_i.cr, dbg_i.num, dbg_i.data);
  assign irq_pkt = irq_packet(irq_req_i[grant_i.tid].line);

  // S select
  // The grant is one-hot, so the select is an and-or of the sources and an
  // empty grant loads zero.
  pkt_bits_t r_pkt_d;

  always_comb begin
    r_pkt_d = '0;
    for (int t = 0; t < MaxThreads; t++) begin
      r_pkt_d |= {PktW{grant_i.head[t]}} & pkt_bits_t'(head_i[t]);
    end
    r_pkt_d |= {PktW{grant_i.vec}} & pkt_bits_t'(vec_i);
    r_pkt_d |= {PktW{grant_i.write}} & pkt_bits_t'(write_pkt);
    r_pkt_d |= {PktW{grant_i.dbg}} & pkt_bits_t'(dbg_pkt);
    r_pkt_d |= {PktW{grant_i.irq}} & pkt_bits_t'(irq_pkt);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_pkt_q    <= '0;
      memop_e1_q <= '0;
      memop_e2_q <= '0;
      memop_e3_q <= '0;
    end else begin
      r_pkt_q    <= ppkt_t'(r_pkt_d);
      memop_e1_q <= memop_r;
      memop_e2_q <= memop_e1_q;
      memop_e3_q <= memop_e2_q;
    end
  end

  assign r_pkt_o = r_pkt_q;

  `EEL_ASSERT(FiOneGrant, $onehot0({grant_i.head, grant_i.vec, grant_i.write, grant_i.dbg,
                                    grant_i.irq}))
  `EEL_ASSERT(FiWriteOnlyMemop, grant_i.write |-> is_memop(memop_e3_q.pslot.valid,
                                                           memop_e3_q.pslot.sub,
                                                           memop_e3_q.pslot.word[27:24]))
  `EEL_ASSERT(FiHeadThread, grant_i.head != '0 |-> grant_i.head[grant_i.tid])
  `EEL_ASSERT(FiDebugThread, grant_i.dbg |-> grant_i.tid == dbg_i.tid && dbg_i.valid)
  `EEL_ASSERT(FiEntryLine, grant_i.irq |-> irq_req_i[grant_i.tid].valid)

endmodule
