`include "eel_assert.svh"

module eel_regfile
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4,
  parameter int unsigned NUM_GPRS    = 32,
  parameter bit          TRACE       = 1'b0
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // only the slot operands and msel are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  pkt_t                            r_pkt_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  pipe_t                           pipe_i,
  output opnd_t     [NumSlots-1:0]        opnd_o,
  output logic      [NumPorts-1:0][31:0]  cs_o,
  output logic      [NumPreds-1:0][ 7:0]  preds_o,
  output logic      [31:0]                usr_o,
  output logic      [31:0]                hist_o,
  input  lane_t     [NumSlots-1:0]        lane_e2_i,
  input  lane_t     [NumPorts-1:0]        base_e2_i,
  input  pres_t     [NumSlots-1:0]        pred_e2_i,
  input  flow_res_t                       flow_res_i,
  input  xu_w_t     [1:0]                 xu_w_i,
  input  lane_t     [NumPorts-1:0]        ld_w_i,
  // cause, pc and is_wait are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  wdec_t                           wdec_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output rf_trace_t                       rf_trace_o
);

  localparam int unsigned ThreadW = (NUM_THREADS > 1) ? $clog2(NUM_THREADS) : 1;
  localparam int unsigned NumLanes = NumSlots + NumPorts;
  localparam int unsigned NumOpnds = 3;
  localparam int unsigned NumHalves = 2;

  // packet writes, with the slot lanes ahead of the D0 and D1 base lanes
  typedef struct packed {
    lane_t [NumLanes-1:0]     lane;
    logic [NumPreds-1:0]      pred_en;
    logic [NumPreds-1:0][7:0] pred;
    logic                     usr_en;
    logic                     usr;
    logic                     hist_en;
    logic [31:0]              hist;
  } wr_set_t;

  function automatic logic gpr_exists(reg_id_t id);
    return (int'(id) < NUM_GPRS) || (id >= IdM0 && id <= IdCs1);
  endfunction

  function automatic reg_id_t high_id(reg_id_t id);
    return id | RegIdW'(1);
  endfunction

  // architectural state
  logic [NUM_THREADS-1:0][NumRegIds-1:0][31:0] gpr;
  logic [NUM_THREADS-1:0][NumPreds-1:0][7:0]   pred_q;
  logic [NUM_THREADS-1:0]                      ovf_q;
  logic [NUM_THREADS-1:0][31:0]                hist_q;

  // stage qualifiers
  logic [ThreadW-1:0] rd_thread, w_thread;
  logic               e2_ok, e3_ok, w_ok, w_valid;

  assign rd_thread = pipe_i[StR].tid[ThreadW-1:0];
  assign w_thread = pipe_i[StW].tid[ThreadW-1:0];
  assign w_valid = pipe_i[StW].valid;
  assign e2_ok = pipe_i[StE2].valid && pipe_i[StE2].tid == pipe_i[StR].tid;
  assign e3_ok = pipe_i[StE3].valid && pipe_i[StE3].tid == pipe_i[StR].tid;
  assign w_ok = pipe_i[StW].valid && pipe_i[StW].tid == pipe_i[StR].tid;

  // E2 writes, with the flow result placed on its slot
  wr_set_t             e2_set;
  logic [NumSlots-1:0] flow_on_slot;

  always_comb begin
    e2_set = '0;
    for (int s = 0; s < NumSlots; s++) begin
      flow_on_slot[s] = flow_res_i.valid && flow_res_i.lane.en && flow_res_i.slot == 2'(s);
      e2_set.lane[s]  = flow_on_slot[s] ? flow_res_i.lane : lane_e2_i[s];
    end
    // base updates are single registers, and clearing their pair bit lets synthesis remove
    // the high-half bypass of the base lanes in every stage
    for (int p = 0; p < NumPorts; p++) begin
      e2_set.lane[NumSlots+p]      = base_e2_i[p];
      e2_set.lane[NumSlots+p].pair = 1'b0;
    end
    for (int k = 0; k < NumPreds; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (pred_e2_i[s].en && pred_e2_i[s].pd == 2'(k)) begin
          e2_set.pred_en[k] = 1'b1;
          e2_set.pred[k]    |= pred_e2_i[s].val;
        end
      end
      if (flow_res_i.valid && flow_res_i.pred.en && flow_res_i.pred.pd == 2'(k)) begin
        e2_set.pred_en[k] = 1'b1;
        e2_set.pred[k]    |= flow_res_i.pred.val;
      end
      if (flow_res_i.valid && flow_res_i.pall_en) begin
        e2_set.pred_en[k] = 1'b1;
        e2_set.pred[k]    |= flow_res_i.pall[8*k+:8];
      end
    end
    e2_set.usr_en  = flow_res_i.valid && flow_res_i.usr_en;
    e2_set.usr     = flow_res_i.usr[0];
    e2_set.hist_en = flow_res_i.valid && flow_res_i.hist_en;
    e2_set.hist    = flow_res_i.hist;
  end

  // E3 and W copies
  wr_set_t e3_set_q, w_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_set_q <= '0;
      w_set_q  <= '0;
    end else begin
      e3_set_q <= e2_set;
      w_set_q  <= e3_set_q;
    end
  end

  // late W lanes by slot
  lane_t [NumSlots-1:0] late_w;

  assign late_w[SlotX0] = xu_w_i[0].lane;
  assign late_w[SlotX1] = xu_w_i[1].lane;
  assign late_w[SlotD0] = ld_w_i[0];
  assign late_w[SlotD1] = ld_w_i[1];

  // A slot writes either its early or its late lane, so the two are merged into one
  // W lane per slot ahead of the write data and the bypass. The select is a flop, which
  // keeps the load data path to a single and-or here.
  lane_t [NumLanes-1:0] w_lane;

  for (genvar s = 0; s < NumSlots; s++) begin : g_w_lane
    assign w_lane[s] = w_set_q.lane[s].en ? w_set_q.lane[s] : late_w[s];
  end
  for (genvar p = 0; p < NumPorts; p++) begin : g_w_base
    assign w_lane[NumSlots+p] = w_set_q.lane[NumSlots+p];
  end

  // W predicate, USR and HIST writes
  logic [NumPreds-1:0]      w_pred_en;
  logic [NumPreds-1:0][7:0] w_pred;
  logic                     w_usr_set, w_usr_en, w_ovf;
  logic                     w_hist_en;
  logic [31:0]              w_hist;

  always_comb begin
    for (int k = 0; k < NumPreds; k++) begin
      w_pred_en[k] = w_set_q.pred_en[k];
      w_pred[k]    = w_set_q.pred_en[k] ? w_set_q.pred[k] : 8'h00;
      for (int x = 0; x < 2; x++) begin
        if (xu_w_i[x].pred.en && xu_w_i[x].pred.pd == 2'(k)) begin
          w_pred_en[k] = 1'b1;
          w_pred[k]    |= xu_w_i[x].pred.val;
        end
      end
    end

    w_usr_set = xu_w_i[0].usr_set || xu_w_i[1].usr_set;
    w_usr_en  = w_set_q.usr_en || w_usr_set;
    w_ovf     = w_set_q.usr_en ? w_set_q.usr : (ovf_q[w_thread] || w_usr_set);

    w_hist_en = w_set_q.hist_en || xu_w_i[0].hist_en || xu_w_i[1].hist_en;
    w_hist    = (w_set_q.hist_en ? w_set_q.hist : 32'h0)
              | (xu_w_i[0].hist_en ? xu_w_i[0].hist : 32'h0)
              | (xu_w_i[1].hist_en ? xu_w_i[1].hist : 32'h0);
  end

  // W register writes by id
  // M0 to CS1 are written only by flow results, which travel on the early slot lanes, and
  // only the high half of a pair can write an odd id beside the low lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumRegIds-1:0]       w_hit;
  logic [NumRegIds-1:0][31:0] w_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < NumRegIds; i++) begin
      w_hit[i]  = 1'b0;
      w_data[i] = '0;
      if (i < int'(IdM0)) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (w_lane[l].en && w_lane[l].id == RegIdW'(i)) begin
            w_hit[i] = 1'b1;
            w_data[i] |= w_lane[l].data[31:0];
          end
          if (l < NumSlots && i % 2 == 1 && w_lane[l].en && w_lane[l].pair
              && high_id(w_lane[l].id) == RegIdW'(i)) begin
            w_hit[i] = 1'b1;
            w_data[i] |= w_lane[l].data[63:32];
          end
        end
      end else begin
        for (int s = 0; s < NumSlots; s++) begin
          if (w_set_q.lane[s].en && w_set_q.lane[s].id == RegIdW'(i)) begin
            w_hit[i] = 1'b1;
            w_data[i] |= w_set_q.lane[s].data[31:0];
          end
        end
      end
    end
  end

  // commit
  // every write enable is an early per-register term and'ed with commit alone, because
  // wdec_i arrives late in the cycle from the data port response codes
  logic commit;

  assign commit = wdec_i.valid && wdec_i.commit;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic w_own;

    assign w_own = w_valid && w_thread == ThreadW'(t);

    for (genvar i = 0; i < NumRegIds; i++) begin : g_gpr
      if (i < NUM_GPRS || i >= IdM0) begin : g_flop
        logic        armed;
        logic        write_en;
        logic [31:0] value_q;

        assign armed = w_own && w_hit[i];
        assign write_en = commit && armed;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            value_q <= '0;
          end else if (write_en) begin
            value_q <= w_data[i];
          end
        end

        assign gpr[t][i] = value_q;
      end else begin : g_none
        assign gpr[t][i] = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pred_q[t] <= '0;
        ovf_q[t]  <= 1'b0;
        hist_q[t] <= '0;
      end else begin
        for (int k = 0; k < NumPreds; k++) begin
          if (commit && w_own && w_pred_en[k]) begin
            pred_q[t][k] <= w_pred[k];
          end
        end
        if (commit && w_own && w_usr_en) begin
          ovf_q[t] <= w_ovf;
        end
        if (commit && w_own && w_hist_en) begin
          hist_q[t] <= w_hist;
        end
      end
    end
  end

  // operand reads
  // M0 to CS1 are named only by the a operand (tfrrc in any slot) and by the D-slot b
  // operand (M register modes). Every other port reads R0 to R31, and a high-half port
  // reads odd ids only.
  function automatic reg_id_t port_mask(int unsigned s, int unsigned o, int unsigned h);
    logic wide;
    wide = h == 0 && (o == 0 || (s >= SlotD0 && o == 1));
    return {!wide, {(RegIdW - 2) {1'b0}}, h == 1};
  endfunction

  function automatic reg_id_t port_bits(int unsigned h);
    return {{(RegIdW - 1) {1'b0}}, h == 1};
  endfunction

  logic [NumRegIds-1:0][31:0] thread_gpr;
  reg_ref_t [NumSlots-1:0][NumOpnds-1:0] src;
  logic [NumSlots-1:0][NumOpnds-1:0][NumHalves-1:0][31:0] src_value;

  assign thread_gpr = gpr[rd_thread];

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign src[s][0] = r_pkt_i.uop[s].a;
    assign src[s][1] = r_pkt_i.uop[s].b;
    assign src[s][2] = r_pkt_i.uop[s].c;

    // pairs are read by the XU operands and by store data only, so the D-slot a and b
    // operands have no high-half port
    for (genvar o = 0; o < NumOpnds; o++) begin : g_opnd
      for (genvar h = 0; h < NumHalves; h++) begin : g_half
        if (h == 1 && s >= SlotD0 && o != 2) begin : g_none
          assign src_value[s][o][h] = '0;
        end else begin : g_port
          eel_bypass #(
            .NUM_GPRS  (NUM_GPRS),
            .NUM_LANES (NumLanes),
            .NUM_PAIRS (NumSlots),
            .FIXED_MASK(port_mask(s, o, h)),
            .FIXED_BITS(port_bits(h))
          ) u_bypass (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .id_i   ((h == 0) ? src[s][o].id : high_id(src[s][o].id)),
            .array_i(thread_gpr),
            .e2_ok_i(e2_ok),
            .e2_i   (e2_set.lane),
            .e3_ok_i(e3_ok),
            .e3_i   (e3_set_q.lane),
            .w_ok_i (w_ok),
            .w_i    (w_lane),
            .value_o(src_value[s][o][h])
          );
        end
      end
    end
  end

  // CS0 and CS1 come only from flow results on the early slot lanes, never from a pair
  logic [NumPorts-1:0][31:0] cs_value;

  for (genvar p = 0; p < NumPorts; p++) begin : g_cs
    eel_bypass #(
      .NUM_GPRS  (NUM_GPRS),
      .NUM_LANES (NumSlots),
      .NUM_PAIRS (0),
      .FIXED_MASK(~RegIdW'(1)),
      .FIXED_BITS(IdCs0)
    ) u_bypass (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .id_i   (r_pkt_i.uop[SlotD0+p].mem.msel ? IdCs1 : IdCs0),
      .array_i(thread_gpr),
      .e2_ok_i(e2_ok),
      .e2_i   (e2_set.lane[NumSlots-1:0]),
      .e3_ok_i(e3_ok),
      .e3_i   (e3_set_q.lane[NumSlots-1:0]),
      .w_ok_i (w_ok),
      .w_i    (w_set_q.lane[NumSlots-1:0]),
      .value_o(cs_value[p])
    );
  end

  // operand assembly
  opnd_t [NumSlots-1:0] opnd_d;
  logic [NumSlots-1:0][NumOpnds-1:0][63:0] src_word;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumOpnds; o++) begin
        src_word[s][o] = '0;
        if (src[s][o].en) begin
          src_word[s][o][31:0] = src_value[s][o][0];
          if (src[s][o].pair) begin
            src_word[s][o][63:32] = src_value[s][o][1];
          end
        end
      end
      opnd_d[s].a = src_word[s][0];
      opnd_d[s].b = src_word[s][1];
      opnd_d[s].c = src_word[s][2];
    end
  end

  // predicates, USR and HIST before the packet
  logic [NumPreds-1:0][7:0] preds_d;
  logic                     ovf_d;
  logic [31:0]              hist_d;

  always_comb begin
    for (int k = 0; k < NumPreds; k++) begin
      if (e2_ok && e2_set.pred_en[k]) begin
        preds_d[k] = e2_set.pred[k];
      end else if (e3_ok && e3_set_q.pred_en[k]) begin
        preds_d[k] = e3_set_q.pred[k];
      end else if (w_ok && w_pred_en[k]) begin
        preds_d[k] = w_pred[k];
      end else begin
        preds_d[k] = pred_q[rd_thread][k];
      end
    end
    ovf_d  = (w_ok && w_usr_en) ? w_ovf : ovf_q[rd_thread];
    hist_d = (w_ok && w_hist_en) ? w_hist : hist_q[rd_thread];
  end

  // E1 outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_o  <= '0;
      cs_o    <= '0;
      preds_o <= '0;
      usr_o   <= '0;
      hist_o  <= '0;
    end else begin
      opnd_o  <= opnd_d;
      cs_o    <= cs_value;
      preds_o <= preds_d;
      usr_o   <= {31'b0, ovf_d};
      hist_o  <= hist_d;
    end
  end

  // trace of the W packet
  if (TRACE) begin : g_trace
    always_comb begin
      rf_trace_o = '0;
      for (int s = 0; s < NumSlots; s++) begin
        rf_trace_o.gpr[2*s].en     = w_valid && w_lane[s].en && gpr_exists(w_lane[s].id);
        rf_trace_o.gpr[2*s].id     = w_lane[s].id;
        rf_trace_o.gpr[2*s].data   = w_lane[s].data[31:0];
        rf_trace_o.gpr[2*s+1].en   = w_valid && w_lane[s].en && w_lane[s].pair
                                   && gpr_exists(high_id(w_lane[s].id));
        rf_trace_o.gpr[2*s+1].id   = high_id(w_lane[s].id);
        rf_trace_o.gpr[2*s+1].data = w_lane[s].data[63:32];
      end
      for (int p = 0; p < NumPorts; p++) begin
        rf_trace_o.gpr[2*NumSlots+p].en   = w_valid && w_lane[NumSlots+p].en
                                          && gpr_exists(w_lane[NumSlots+p].id);
        rf_trace_o.gpr[2*NumSlots+p].id   = w_lane[NumSlots+p].id;
        rf_trace_o.gpr[2*NumSlots+p].data = w_lane[NumSlots+p].data[31:0];
      end
      rf_trace_o.pred_en = w_valid ? w_pred_en : '0;
      rf_trace_o.pred    = w_pred;
      rf_trace_o.usr_en  = w_valid && w_usr_en;
      rf_trace_o.usr     = {31'b0, w_ovf};
      rf_trace_o.hist_en = w_valid && w_hist_en;
      rf_trace_o.hist    = w_hist;
    end
  end else begin : g_no_trace
    assign rf_trace_o = '0;
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lanes_overlap(lane_t x, lane_t y);
    return x.en && y.en && (x.id == y.id
                         || (y.pair && x.id == high_id(y.id))
                         || (x.pair && high_id(x.id) == y.id)
                         || (x.pair && y.pair && high_id(x.id) == high_id(y.id)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // packet consistency
  lane_t [NumLanes+NumSlots-1:0] w_all;
  logic                          e2_lane_clash, w_lane_clash;
  logic                          e2_pred_clash, w_pred_clash;
  logic                          odd_pair, base_pair, slot_lane_clash;
  int unsigned                   e2_pred_writers;

  assign w_all = {late_w, w_set_q.lane};

  always_comb begin
    e2_lane_clash = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      for (int m = l + 1; m < NumLanes; m++) begin
        e2_lane_clash |= lanes_overlap(e2_set.lane[l], e2_set.lane[m]);
      end
    end

    w_lane_clash = 1'b0;
    for (int l = 0; l < NumLanes + NumSlots; l++) begin
      for (int m = l + 1; m < NumLanes + NumSlots; m++) begin
        w_lane_clash |= lanes_overlap(w_all[l], w_all[m]);
      end
    end

    e2_pred_clash = 1'b0;
    for (int k = 0; k < NumPreds; k++) begin
      e2_pred_writers = 0;
      for (int s = 0; s < NumSlots; s++) begin
        e2_pred_writers += (pred_e2_i[s].en && pred_e2_i[s].pd == 2'(k)) ? 1 : 0;
      end
      e2_pred_writers += (flow_res_i.valid && flow_res_i.pred.en && flow_res_i.pred.pd == 2'(k)) ? 1 : 0;
      e2_pred_writers += (flow_res_i.valid && flow_res_i.pall_en) ? 1 : 0;
      e2_pred_clash |= e2_pred_writers > 1;
    end

    w_pred_clash = xu_w_i[0].pred.en && xu_w_i[1].pred.en && xu_w_i[0].pred.pd == xu_w_i[1].pred.pd;
    for (int x = 0; x < 2; x++) begin
      w_pred_clash |= xu_w_i[x].pred.en && w_set_q.pred_en[xu_w_i[x].pred.pd];
    end

    odd_pair = 1'b0;
    for (int l = 0; l < NumLanes + NumSlots; l++) begin
      odd_pair |= w_all[l].en && w_all[l].pair && w_all[l].id[0];
    end
    base_pair = (base_e2_i[0].en && base_e2_i[0].pair) || (base_e2_i[1].en && base_e2_i[1].pair);

    slot_lane_clash = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_lane_clash |= w_set_q.lane[s].en && late_w[s].en;
      slot_lane_clash |= pipe_i[StE2].valid && flow_on_slot[s] && lane_e2_i[s].en;
    end
  end

  `EEL_ASSERT(ELaneClashE2, !(pipe_i[StE2].valid && e2_lane_clash))
  `EEL_ASSERT(ELaneClashW, !(w_valid && w_lane_clash))
  `EEL_ASSERT(EPredClashE2, !(pipe_i[StE2].valid && e2_pred_clash))
  `EEL_ASSERT(EPredClashW, !(w_valid && w_pred_clash))
  `EEL_ASSERT(ESlotLaneClash, !(w_valid && slot_lane_clash))
  `EEL_ASSERT(EOddPair, !(w_valid && odd_pair))
  `EEL_ASSERT(EBasePair, !(pipe_i[StE2].valid && base_pair))
  `EEL_ASSERT(ENoPairD0, !(pipe_i[StR].valid && (src[SlotD0][0].en && src[SlotD0][0].pair
                                               || src[SlotD0][1].en && src[SlotD0][1].pair)))
  `EEL_ASSERT(ENoPairD1, !(pipe_i[StR].valid && (src[SlotD1][0].en && src[SlotD1][0].pair
                                               || src[SlotD1][1].en && src[SlotD1][1].pair)))
  // only flow results on the slot lanes name M0 to CS1, and never as a pair
  logic spr_late_w, spr_base_e2, spr_pair_w, spr_narrow_read;

  always_comb begin
    spr_late_w = 1'b0;
    spr_pair_w = 1'b0;
    for (int l = 0; l < NumSlots; l++) begin
      spr_late_w |= late_w[l].en && late_w[l].id >= IdM0;
      spr_pair_w |= late_w[l].en && late_w[l].pair && late_w[l].id >= IdM0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      spr_pair_w |= w_set_q.lane[l].en && w_set_q.lane[l].pair && w_set_q.lane[l].id >= IdM0;
    end
    spr_late_w |= w_set_q.lane[NumSlots].en && w_set_q.lane[NumSlots].id >= IdM0;
    spr_late_w |= w_set_q.lane[NumSlots+1].en && w_set_q.lane[NumSlots+1].id >= IdM0;
    spr_base_e2 = (base_e2_i[0].en && base_e2_i[0].id >= IdM0)
               || (base_e2_i[1].en && base_e2_i[1].id >= IdM0);

    spr_narrow_read = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 1; o < NumOpnds; o++) begin
        if (!(s >= SlotD0 && o == 1)) begin
          spr_narrow_read |= src[s][o].en && src[s][o].id >= IdM0;
        end
      end
      for (int o = 0; o < NumOpnds; o++) begin
        spr_narrow_read |= src[s][o].en && src[s][o].pair && high_id(src[s][o].id) >= IdM0;
      end
    end
  end

  `EEL_ASSERT(ESprLateLane, !(w_valid && spr_late_w))
  `EEL_ASSERT(ESprBaseLane, !(pipe_i[StE2].valid && spr_base_e2))
  `EEL_ASSERT(ESprPair, !(w_valid && spr_pair_w))
  `EEL_ASSERT(ESprNarrowRead, !(pipe_i[StR].valid && spr_narrow_read))
  `EEL_ASSERT(EUsrClash, !(w_valid && w_set_q.usr_en && w_usr_set))
  `EEL_ASSERT(EHistClash, !w_valid || $onehot0({w_set_q.hist_en, xu_w_i[0].hist_en, xu_w_i[1].hist_en}))
  `EEL_ASSERT(ECommitValid, !wdec_i.valid || (w_valid && wdec_i.tid == pipe_i[StW].tid))
  `EEL_ASSERT(ECommitOutcome, !commit || !(wdec_i.park || wdec_i.exc))

  // commit atomicity
  // A register's write enable must be exactly a commit of its thread's W packet
  // with an enabled lane that names it. Predicates, OVF and HIST have no
  // separate enable, so they are compared with their expected next value.
  logic [NUM_THREADS-1:0]                      commit_own;
  logic [NumRegIds-1:0]                        lane_hit;
  logic [NumPreds-1:0]                         pred_written;
  logic                                        usr_written;
  logic                                        hist_written;
  logic [NUM_THREADS-1:0][NumPreds-1:0][7:0]   pred_expect_q;
  logic [NUM_THREADS-1:0]                      ovf_expect_q;
  logic [NUM_THREADS-1:0][31:0]                hist_expect_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      commit_own[t] = wdec_i.valid && wdec_i.commit && wdec_i.tid == tid_t'(t) &&
                      pipe_i[StW].valid && pipe_i[StW].tid == tid_t'(t);
    end

    for (int i = 0; i < NumRegIds; i++) begin
      lane_hit[i] = 1'b0;
      for (int l = 0; l < NumLanes + NumSlots; l++) begin
        lane_hit[i] |= w_all[l].en && w_all[l].id == RegIdW'(i);
        lane_hit[i] |= w_all[l].en && w_all[l].pair && high_id(w_all[l].id) == RegIdW'(i);
      end
    end

    for (int k = 0; k < NumPreds; k++) begin
      pred_written[k] = w_set_q.pred_en[k];
      for (int x = 0; x < 2; x++) begin
        pred_written[k] |= xu_w_i[x].pred.en && xu_w_i[x].pred.pd == 2'(k);
      end
    end
    usr_written  = w_set_q.usr_en || xu_w_i[0].usr_set || xu_w_i[1].usr_set;
    hist_written = w_set_q.hist_en || xu_w_i[0].hist_en || xu_w_i[1].hist_en;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_expect_q <= '0;
      ovf_expect_q  <= '0;
      hist_expect_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < NumPreds; k++) begin
          pred_expect_q[t][k] <= (commit_own[t] && pred_written[k]) ? w_pred[k] : pred_q[t][k];
        end
        ovf_expect_q[t]  <= (commit_own[t] && usr_written) ? w_ovf : ovf_q[t];
        hist_expect_q[t] <= (commit_own[t] && hist_written) ? w_hist : hist_q[t];
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_commit_checks
    for (genvar i = 0; i < NumRegIds; i++) begin : g_reg
      if (i < NUM_GPRS || i >= IdM0) begin : g_flop
        `EEL_ASSERT(GprWriteEnable, g_thread[t].g_gpr[i].g_flop.write_en == (commit_own[t] &&
                                    lane_hit[i]))
      end
    end
    `EEL_ASSERT(PredCommit, pred_q[t] == pred_expect_q[t])
    `EEL_ASSERT(UsrCommit, ovf_q[t] == ovf_expect_q[t])
    `EEL_ASSERT(HistCommit, hist_q[t] == hist_expect_q[t])
  end

  `EEL_ASSERT_KNOWN(EKnownOpnd, opnd_o)
  `EEL_ASSERT_KNOWN(EKnownCs, cs_o)
  `EEL_ASSERT_KNOWN(EKnownPreds, preds_o)
  `EEL_ASSERT_KNOWN(EKnownUsr, usr_o)
  `EEL_ASSERT_KNOWN(EKnownHist, hist_o)
  `EEL_ASSERT_KNOWN(EKnownTrace, rf_trace_o)
  `EEL_ASSERT(ENoTrace, TRACE || rf_trace_o == '0)
`endif

endmodule
