module eel_regfile_fv
  import eel_pkg::*;
(
  input logic                       clk_i,
  input pkt_t                       r_pkt_i,
  input pipe_t                      pipe_i,
  input lane_t     [NumSlots-1:0]   lane_e2_i,
  input lane_t     [NumPorts-1:0]   base_e2_i,
  input pres_t     [NumSlots-1:0]   pred_e2_i,
  input flow_res_t                  flow_res_i,
  input xu_w_t     [1:0]            xu_w_i,
  input lane_t     [NumPorts-1:0]   ld_w_i,
  input wdec_t                      wdec_i
);

  localparam int unsigned NumThreads = 2;
  localparam int unsigned NumGprs = 8;
  localparam int unsigned EarlyLanes = NumSlots + 1 + NumPorts;
  localparam int unsigned LateLanes = NumSlots;
  localparam int unsigned AllLanes = EarlyLanes + LateLanes;
  localparam int unsigned EarlyPreds = NumSlots + 1;

  // writes of a packet leaving E2
  typedef struct packed {
    lane_t [EarlyLanes-1:0]   lane;
    logic [1:0]               flow_slot;
    pres_t [EarlyPreds-1:0]   pred;
    logic                     pall_en;
    logic [NumPreds-1:0][7:0] pall;
    logic                     usr_en;
    logic                     usr;
    logic                     hist_en;
    logic [31:0]              hist;
  } early_t;

  typedef logic [NumRegIds-1:0][31:0] regs_t;

  function automatic logic reg_exists(int unsigned id);
    return id < NumGprs || (id >= IdM0 && id <= IdCs1);
  endfunction

  function automatic logic hits(lane_t lane, int unsigned id, logic high);
    if (high) begin
      return lane.en && lane.pair && int'(lane.id | RegIdW'(1)) == id;
    end
    return lane.en && int'(lane.id) == id;
  endfunction

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  opnd_t     [NumSlots-1:0]       opnd;
  logic      [NumPorts-1:0][31:0] cs;
  logic      [NumPreds-1:0][ 7:0] preds;
  logic      [31:0]               usr;
  logic      [31:0]               hist;
  rf_trace_t                      rf_trace;

  eel_regfile #(
    .NUM_THREADS(NumThreads),
    .NUM_GPRS   (NumGprs),
    .TRACE      (1'b0)
  ) u_dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .r_pkt_i   (r_pkt_i),
    .pipe_i    (pipe_i),
    .opnd_o    (opnd),
    .cs_o      (cs),
    .preds_o   (preds),
    .usr_o     (usr),
    .hist_o    (hist),
    .lane_e2_i (lane_e2_i),
    .base_e2_i (base_e2_i),
    .pred_e2_i (pred_e2_i),
    .flow_res_i(flow_res_i),
    .xu_w_i    (xu_w_i),
    .ld_w_i    (ld_w_i),
    .wdec_i    (wdec_i),
    .rf_trace_o(rf_trace)
  );

  // stage occupancy moves as eel_sched moves it, and a park or exception removes every
  // packet of its thread in the next cycle, when the registered decision reaches eel_sched
  pipe_t pipe_q;
  wdec_t wdec_q;

  always_ff @(posedge clk_i) begin
    pipe_q <= pipe_i;
    wdec_q <= rst_n ? wdec_i : '0;
  end

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      assume (int'(pipe_i[s].tid) < NumThreads);
    end
    if (!rst_n) begin
      assume (pipe_i == '0);
    end else begin
      for (int s = StE1; s < NumStages; s++) begin
        assume (!pipe_i[s].valid || (pipe_q[s-1].valid && pipe_q[s-1].tid == pipe_i[s].tid));
      end
      for (int s = StR; s < NumStages; s++) begin
        assume (!(wdec_q.valid && (wdec_q.park || wdec_q.exc) && pipe_i[s].valid
                  && pipe_i[s].tid == wdec_q.tid));
      end
    end
  end

  // writes entering E2
  early_t early;

  always_comb begin
    early = '0;
    for (int s = 0; s < NumSlots; s++) begin
      early.lane[s] = lane_e2_i[s];
      early.pred[s] = pred_e2_i[s];
    end
    early.lane[NumSlots] = flow_res_i.lane;
    early.lane[NumSlots].en = flow_res_i.valid && flow_res_i.lane.en;
    early.flow_slot = flow_res_i.slot;
    early.pred[NumSlots] = flow_res_i.pred;
    early.pred[NumSlots].en = flow_res_i.valid && flow_res_i.pred.en;
    for (int p = 0; p < NumPorts; p++) begin
      early.lane[NumSlots+1+p] = base_e2_i[p];
    end
    early.pall_en = flow_res_i.valid && flow_res_i.pall_en;
    early.pall    = flow_res_i.pall;
    early.usr_en  = flow_res_i.valid && flow_res_i.usr_en;
    early.usr     = flow_res_i.usr[0];
    early.hist_en = flow_res_i.valid && flow_res_i.hist_en;
    early.hist    = flow_res_i.hist;
  end

  // decoder and flow guarantees on a packet in E2
  // M0 to CS1 are written only by flow results, never as a pair
  always_comb begin
    if (pipe_i[StE2].valid) begin
      assume (!(flow_res_i.valid && flow_res_i.lane.en && lane_e2_i[flow_res_i.slot].en));
      for (int p = 0; p < NumPorts; p++) begin
        assume (!(base_e2_i[p].en && base_e2_i[p].pair));
        assume (!(base_e2_i[p].en && base_e2_i[p].id >= IdM0));
      end
      for (int s = 0; s < NumSlots; s++) begin
        assume (!(lane_e2_i[s].en && lane_e2_i[s].pair && lane_e2_i[s].id >= IdM0));
      end
      assume (!(flow_res_i.valid && flow_res_i.lane.en && flow_res_i.lane.pair
                && flow_res_i.lane.id >= IdM0));
    end
  end

  early_t e3_q;
  early_t w_q;

  always_ff @(posedge clk_i) begin
    e3_q <= early;
    w_q  <= e3_q;
  end

  // every write of the packet in W
  lane_t [AllLanes-1:0] lanes;

  always_comb begin
    for (int l = 0; l < EarlyLanes; l++) begin
      lanes[l] = w_q.lane[l];
    end
    for (int s = 0; s < LateLanes; s++) begin
      lanes[EarlyLanes+s] = (s < 2) ? xu_w_i[s].lane : ld_w_i[s-2];
    end
  end

  // a legal packet writes each register, predicate, USR and HIST at most once
  logic [NumRegIds-1:0][4:0]  writers;
  logic [NumPreds-1:0][3:0]   pred_writers;
  logic [1:0]                 hist_writers;
  logic                       usr_set;

  always_comb begin
    for (int i = 0; i < NumRegIds; i++) begin
      writers[i] = '0;
      for (int l = 0; l < AllLanes; l++) begin
        writers[i] += 5'(hits(lanes[l], i, 1'b0)) + 5'(hits(lanes[l], i, 1'b1));
      end
    end
    for (int k = 0; k < NumPreds; k++) begin
      pred_writers[k] = 4'(w_q.pall_en);
      for (int e = 0; e < EarlyPreds; e++) begin
        pred_writers[k] += 4'(w_q.pred[e].en && w_q.pred[e].pd == 2'(k));
      end
      for (int x = 0; x < 2; x++) begin
        pred_writers[k] += 4'(xu_w_i[x].pred.en && xu_w_i[x].pred.pd == 2'(k));
      end
    end
    hist_writers = 2'(w_q.hist_en) + 2'(xu_w_i[0].hist_en) + 2'(xu_w_i[1].hist_en);
    usr_set = xu_w_i[0].usr_set || xu_w_i[1].usr_set;
  end

  always_comb begin
    if (rst_n && pipe_i[StW].valid) begin
      for (int i = 0; i < NumRegIds; i++) begin
        assume (writers[i] <= 5'd1);
      end
      for (int l = 0; l < AllLanes; l++) begin
        assume (!(lanes[l].en && lanes[l].pair && lanes[l].id[0]));
      end
      for (int l = EarlyLanes; l < AllLanes; l++) begin
        assume (!(lanes[l].en && lanes[l].id >= IdM0));
      end
      // a slot writes its early lane or its late lane, not both
      for (int s = 0; s < LateLanes; s++) begin
        assume (!(lanes[EarlyLanes+s].en && lanes[s].en));
        assume (!(lanes[EarlyLanes+s].en && lanes[NumSlots].en && w_q.flow_slot == 2'(s)));
      end
      for (int k = 0; k < NumPreds; k++) begin
        assume (pred_writers[k] <= 4'd1);
      end
      assume (hist_writers <= 2'd1);
      assume (!(w_q.usr_en && usr_set));
    end
  end

  // eel_flow decides only the packet in W, with exactly one outcome
  always_comb begin
    if (wdec_i.valid) begin
      assume (pipe_i[StW].valid && wdec_i.tid == pipe_i[StW].tid);
      assume (32'(wdec_i.commit) + 32'(wdec_i.park) + 32'(wdec_i.exc) == 32'd1);
    end
  end

  // reference state
  regs_t [NumThreads-1:0]                    gpr_q;
  logic  [NumThreads-1:0][NumPreds-1:0][7:0] pred_q;
  logic  [NumThreads-1:0]                    ovf_q;
  logic  [NumThreads-1:0][31:0]              hist_q;
  logic                                      commit;
  logic  [TidW-1:0]                          w_tid;

  assign commit = wdec_i.valid && wdec_i.commit;
  assign w_tid  = pipe_i[StW].tid;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      gpr_q  <= '0;
      pred_q <= '0;
      ovf_q  <= '0;
      hist_q <= '0;
    end else if (commit) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (w_tid == tid_t'(t)) begin
          for (int i = 0; i < NumRegIds; i++) begin
            for (int l = 0; l < AllLanes; l++) begin
              if (reg_exists(i) && hits(lanes[l], i, 1'b0)) begin
                gpr_q[t][i] <= lanes[l].data[31:0];
              end
              if (reg_exists(i) && hits(lanes[l], i, 1'b1)) begin
                gpr_q[t][i] <= lanes[l].data[63:32];
              end
            end
          end

          for (int k = 0; k < NumPreds; k++) begin
            if (w_q.pall_en) begin
              pred_q[t][k] <= w_q.pall[k];
            end
            for (int e = 0; e < EarlyPreds; e++) begin
              if (w_q.pred[e].en && w_q.pred[e].pd == 2'(k)) begin
                pred_q[t][k] <= w_q.pred[e].val;
              end
            end
            for (int x = 0; x < 2; x++) begin
              if (xu_w_i[x].pred.en && xu_w_i[x].pred.pd == 2'(k)) begin
                pred_q[t][k] <= xu_w_i[x].pred.val;
              end
            end
          end

          if (w_q.usr_en) begin
            ovf_q[t] <= w_q.usr;
          end else if (usr_set) begin
            ovf_q[t] <= 1'b1;
          end

          if (w_q.hist_en) begin
            hist_q[t] <= w_q.hist;
          end
          for (int x = 0; x < 2; x++) begin
            if (xu_w_i[x].hist_en) begin
              hist_q[t] <= xu_w_i[x].hist;
            end
          end
        end
      end
    end
  end

  // the register file holds exactly the reference state
  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        for (int i = 0; i < NumRegIds; i++) begin
          if (reg_exists(i)) begin
            assert (u_dut.gpr[t][i] == gpr_q[t][i]);
          end
        end
        assert (u_dut.pred_q[t] == pred_q[t]);
        assert (u_dut.ovf_q[t] == ovf_q[t]);
        assert (u_dut.hist_q[t] == hist_q[t]);
      end
    end
  end

endmodule
