module eel_flow_cond
  import eel_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  logic                          valid_i,
  input  uop_t [NumSlots-1:0]           uop_i,
  input  logic [NumPreds-1:0][7:0]      preds_i,
  input  pres_t [NumSlots-1:0]          cmp_i,
  input  logic                          cmpj_i,
  input  logic [1:0]                    cmpj_pd_i,
  input  logic                          cmpj_res_i,

  output logic [NumSlots-1:0]           en_o
);

  `include "eel_assert.svh"

  // A .new value is the compare result only when the compare itself executes,
  // and a compare may be conditional on the .new result of another compare, so
  // the conditions form a chain up to four deep. The chain is resolved here for
  // every combination of the five compare results from the early micro-op
  // fields, and the late compare results only pick one combination. The writer
  // enables come from the micro-ops, never from cmp_i[s].en, to keep en_o off a
  // loop through the slot units.
  localparam int unsigned NumResults = NumSlots + 1;
  localparam int unsigned NumCombos = 1 << NumResults;

  logic [NumSlots-1:0] writer;
  logic [NumPreds-1:0] old_bit;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      writer[s] = uop_i[s].cls == UC_ALU && uop_i[s].pd_en && !uop_i[s].pd_long;
    end
    for (int p = 0; p < NumPreds; p++) begin
      old_bit[p] = preds_i[p][0];
    end
  end

  function automatic logic cond_true(cond_t cond, logic [NumPreds-1:0] old_bits,
                                     logic [NumPreds-1:0] new_bits);
    logic bit_value;
    bit_value = cond.is_new ? new_bits[cond.pred] : old_bits[cond.pred];
    return !cond.en || (bit_value ^ cond.neg);
  endfunction

  // conditions for one assumed set of compare results
  function automatic logic [NumSlots-1:0] resolve(logic [NumResults-1:0] results);
    logic [NumPreds-1:0] new_bit;
    logic [NumSlots-1:0] enable;

    new_bit = old_bit;
    enable = '1;
    for (int round = 0; round <= NumSlots; round++) begin
      for (int s = 0; s < NumSlots; s++) begin
        enable[s] = uop_i[s].cls == UC_NOP || cond_true(uop_i[s].cond, old_bit, new_bit);
      end
      if (round < NumSlots) begin
        new_bit = old_bit;
        for (int s = 0; s < NumSlots; s++) begin
          if (writer[s] && enable[s]) begin
            new_bit[uop_i[s].pd] = results[s];
          end
        end
        if (cmpj_i) begin
          new_bit[cmpj_pd_i] = results[NumSlots];
        end
      end
    end
    return enable;
  endfunction

  logic [NumCombos-1:0][NumSlots-1:0] en_combo;
  logic [NumResults-1:0]              results;

  always_comb begin
    for (int combo = 0; combo < NumCombos; combo++) begin
      en_combo[combo] = resolve(NumResults'(combo));
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      results[s] = cmp_i[s].val[0];
    end
    results[NumSlots] = cmpj_res_i;
  end

  assign en_o = en_combo[results];

  // unconditional compares drive their .new value
  for (genvar s = 0; s < NumSlots; s++) begin : g_check
    `EEL_ASSERT(CmpNewDriven, !(valid_i && writer[s] && !uop_i[s].cond.en) ||
                              (cmp_i[s].en && cmp_i[s].pd == uop_i[s].pd))
  end

endmodule
