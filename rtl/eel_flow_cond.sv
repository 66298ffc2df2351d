module eel_flow_cond
  import eel_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  logic                          valid_i,
  input  flow_cond_t                    cond_i,
  input  logic [NumPreds-1:0][7:0]      preds_i,
  input  pres_t [NumSlots-1:0]          cmp_i,
  input  logic                          cmpj_res_i,

  output logic [NumSlots-1:0]           en_o
);

  `include "eel_assert.svh"

  localparam int unsigned NumResults = NumSlots + 1;
  localparam int unsigned ResultCmpj = NumSlots;

  typedef logic [NumResults-1:0] result_vec_t;

  logic [NumPreds-1:0] old_bit;
  logic [NumSlots-1:0] producer_en;

  always_comb begin
    for (int p = 0; p < NumPreds; p++) begin
      old_bit[p] = preds_i[p][0];
    end
  end

  // producer enables
  // A predicate writer may only be conditional on a predicate before the
  // packet, so its enable is settled before any compare result arrives.
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      producer_en[s] = cond_i.writer[s] &&
                       (!cond_i.cond[s].en || (old_bit[cond_i.cond[s].pred] ^ cond_i.cond[s].neg));
    end
  end

  // result that supplies each .new predicate
  result_vec_t [NumPreds-1:0] source;

  always_comb begin
    for (int p = 0; p < NumPreds; p++) begin
      source[p] = '0;
      for (int s = 0; s < NumSlots; s++) begin
        source[p][s] = producer_en[s] && cond_i.pd[s] == 2'(p);
      end
      source[p][ResultCmpj] = cond_i.cmpj && cond_i.cmpj_pd == 2'(p);
    end
  end

  // early part of each slot's condition
  logic        [NumSlots-1:0] always_en;
  result_vec_t [NumSlots-1:0] pick;
  logic        [NumSlots-1:0] early_value;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      cond_t c;

      c = cond_i.cond[s];
      always_en[s] = cond_i.nop[s] || !c.en;
      pick[s] = c.is_new ? source[c.pred] : '0;
      early_value[s] = old_bit[c.pred] ^ c.neg;
    end
  end

  // late select by the compare results
  result_vec_t results;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      results[s] = cmp_i[s].val[0];
    end
    results[ResultCmpj] = cmpj_res_i;
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      if (always_en[s]) begin
        en_o[s] = 1'b1;
      end else if (|pick[s]) begin
        en_o[s] = |(pick[s] & results) ^ cond_i.cond[s].neg;
      end else begin
        en_o[s] = early_value[s];
      end
    end
  end

  for (genvar p = 0; p < NumPreds; p++) begin : g_pred_check
    `EEL_ASSERT(OneNewSource, !valid_i || $onehot0(source[p]))
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    `EEL_ASSERT(CmpNewDriven, !(valid_i && cond_i.writer[s] && !cond_i.cond[s].en) ||
                              (cmp_i[s].en && cmp_i[s].pd == cond_i.pd[s]))
  end

endmodule
