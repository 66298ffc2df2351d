`include "eel_assert.svh"

module eel_bypass
  import eel_pkg::*;
#(
  parameter int unsigned NUM_GPRS  = 32,
  parameter int unsigned NUM_LANES = 6,
  // lanes that can carry a pair come first
  parameter int unsigned NUM_PAIRS = NUM_LANES,
  // id bits that the port can only ever see at one value
  parameter reg_id_t     FIXED_MASK = '0,
  parameter reg_id_t     FIXED_BITS = '0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  reg_id_t                    id_i,
  input  logic [NumRegIds-1:0][31:0] array_i,
  input  logic                       e2_ok_i,
  input  lane_t [NUM_LANES-1:0]      e2_i,
  input  logic                       e3_ok_i,
  input  lane_t [NUM_LANES-1:0]      e3_i,
  input  logic                       w_ok_i,
  input  lane_t [NUM_LANES-1:0]      w_i,
  output logic [31:0]                value_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hit_low(lane_t lane, reg_id_t id);
    return lane.en && lane.id == id;
  endfunction

  function automatic logic hit_high(lane_t lane, reg_id_t id);
    return lane.en && lane.pair && (lane.id | RegIdW'(1)) == id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg_id_t              id;
  logic                 exists;
  logic [NUM_LANES-1:0] e2_low, e2_high;
  logic [NUM_LANES-1:0] e3_low, e3_high;
  logic [NUM_LANES-1:0] w_low, w_high;
  logic [31:0]          e2_data, e3_data, w_data, array_data;
  logic                 e2_sel, e3_sel, w_sel, array_sel;

  // The fixed bits are forced here because the hierarchy is kept in synthesis and a
  // constant on id_i would not reach the compares and the array select.
  assign id = (id_i & ~FIXED_MASK) | (FIXED_BITS & FIXED_MASK);
  assign exists = (int'(id) < NUM_GPRS) || (id >= IdM0 && id <= IdCs1);

  // lane matches
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      e2_low[l]  = hit_low(e2_i[l], id);
      e2_high[l] = (l < int'(NUM_PAIRS)) && hit_high(e2_i[l], id);
      e3_low[l]  = hit_low(e3_i[l], id);
      e3_high[l] = (l < int'(NUM_PAIRS)) && hit_high(e3_i[l], id);
      w_low[l]   = hit_low(w_i[l], id);
      w_high[l]  = (l < int'(NUM_PAIRS)) && hit_high(w_i[l], id);
    end
  end

  // one-hot data per stage
  always_comb begin
    e2_data = '0;
    e3_data = '0;
    w_data  = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      e2_data |= ({32{e2_low[l]}} & e2_i[l].data[31:0]) | ({32{e2_high[l]}} & e2_i[l].data[63:32]);
      e3_data |= ({32{e3_low[l]}} & e3_i[l].data[31:0]) | ({32{e3_high[l]}} & e3_i[l].data[63:32]);
      w_data  |= ({32{w_low[l]}} & w_i[l].data[31:0]) | ({32{w_high[l]}} & w_i[l].data[63:32]);
    end
  end

  assign array_data = array_i[id];

  // youngest stage wins
  // the selects depend on ids and enables only, so late load data passes just the and-or of
  // its stage and the final and-or below
  assign e2_sel = exists && e2_ok_i && |{e2_low, e2_high};
  assign e3_sel = exists && !e2_sel && e3_ok_i && |{e3_low, e3_high};
  assign w_sel = exists && !e2_sel && !e3_sel && w_ok_i && |{w_low, w_high};
  assign array_sel = exists && !e2_sel && !e3_sel && !w_sel;

  assign value_o = ({32{e2_sel}} & e2_data)
                 | ({32{e3_sel}} & e3_data)
                 | ({32{w_sel}} & w_data)
                 | ({32{array_sel}} & array_data);

  `EEL_ASSERT(EOneHitE2, !e2_ok_i || $onehot0({e2_low, e2_high}))
  `EEL_ASSERT(EOneHitE3, !e3_ok_i || $onehot0({e3_low, e3_high}))
  `EEL_ASSERT(EOneHitW, !w_ok_i || $onehot0({w_low, w_high}))

endmodule
