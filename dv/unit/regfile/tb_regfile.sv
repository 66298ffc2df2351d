module tb_regfile;
  import eel_pkg::*;

  parameter int unsigned NUM_THREADS = 4;
  parameter int unsigned NUM_GPRS = 32;
  parameter bit          TRACE = 1'b1;

  localparam int unsigned NumOpnds = 3;

  // one 32-bit register write of a packet
  typedef struct packed {
    logic        en;
    logic        is_long;
    logic        pair;
    logic        half;
    reg_id_t     id;
    logic [31:0] data;
  } gpr_wr_t;

  typedef struct packed {
    logic       en;
    logic       is_long;
    logic       all;
    logic [1:0] pd;
    logic [7:0] val;
  } pred_wr_t;

  class Packet;
    int          tid;
    reg_ref_t    src[NumSlots][NumOpnds];
    logic        msel[NumPorts];
    bit          cs_use[NumPorts];
    bit          pred_use[NumPreds];
    bit          usr_use;
    bit          hist_use;

    // what the units drive for this packet
    lane_t       lane_e2[NumSlots];
    lane_t       base_e2[NumPorts];
    pres_t       pred_e2[NumSlots];
    flow_res_t   flow;
    xu_w_t       xu_w[2];
    lane_t       ld_w[NumPorts];

    // the same writes as the model sees them
    gpr_wr_t     gpr_wr[$];
    pred_wr_t    pred_wr[$];
    bit          usr_decl;
    bit          hist_decl;

    logic [63:0] exp_opnd[NumSlots][NumOpnds];
    logic [31:0] exp_cs[NumPorts];
    logic [7:0]  exp_pred[NumPreds];
    logic        exp_ovf;
    logic [31:0] exp_hist;
  endclass

  logic                     clk;
  logic                     rst_n;
  pkt_t                     r_pkt;
  pipe_t                    pipe;
  opnd_t [NumSlots-1:0]     opnd;
  logic [NumPorts-1:0][31:0] cs_val;
  logic [NumPreds-1:0][7:0] preds;
  logic [31:0]              usr_val;
  logic [31:0]              hist_val;
  lane_t [NumSlots-1:0]     lane_e2;
  lane_t [NumPorts-1:0]     base_e2;
  pres_t [NumSlots-1:0]     pred_e2;
  flow_res_t                flow_res;
  xu_w_t [1:0]              xu_w;
  lane_t [NumPorts-1:0]     ld_w;
  wdec_t                    wdec;
  rf_trace_t                rf_trace;

  eel_regfile #(
    .NUM_THREADS(NUM_THREADS),
    .NUM_GPRS   (NUM_GPRS),
    .TRACE      (TRACE)
  ) dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .r_pkt_i   (r_pkt),
    .pipe_i    (pipe),
    .opnd_o    (opnd),
    .cs_o      (cs_val),
    .preds_o   (preds),
    .usr_o     (usr_val),
    .hist_o    (hist_val),
    .lane_e2_i (lane_e2),
    .base_e2_i (base_e2),
    .pred_e2_i (pred_e2),
    .flow_res_i(flow_res),
    .xu_w_i    (xu_w),
    .ld_w_i    (ld_w),
    .wdec_i    (wdec),
    .rf_trace_o(rf_trace)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference state
  logic [31:0] arch_gpr[NUM_THREADS][NumRegIds];
  logic [7:0]  arch_pred[NUM_THREADS][NumPreds];
  logic        arch_ovf[NUM_THREADS];
  logic [31:0] arch_hist[NUM_THREADS];

  Packet       stage[NumStages];
  int unsigned cov[string];
  int unsigned errors;
  int          last_tid;

  function automatic bit exists(int id);
    return id < int'(NUM_GPRS) || (id >= int'(IdM0) && id <= int'(IdCs1));
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("TB ERROR t=%0t %s", $time, msg);
  endfunction

  function automatic void hit(string bin);
    if (cov.exists(bin)) cov[bin]++;
    else cov[bin] = 1;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic lane_t rand_lane();
    lane_t lane;
    lane.en   = 1'($urandom);
    lane.pair = 1'($urandom);
    lane.id   = RegIdW'($urandom_range(0, 63));
    lane.data = rand64();
    return lane;
  endfunction

  function automatic pres_t rand_pres();
    pres_t pres;
    pres.en  = 1'($urandom);
    pres.pd  = 2'($urandom);
    pres.val = 8'($urandom);
    return pres;
  endfunction

  // register choice, biased so that packets collide often
  // M0 to CS1 (ids 32 to 35) are written only by flow results on the early slot lanes and
  // read only through the a operands and the D-slot b operands, never as a pair
  int hot_ids[] = '{0, 1, 2, 3, 4, 5, 20, 21, 30, 31, 32, 33, 34, 35};

  function automatic int pick_id(bit pair, bit spr_ok);
    int id;
    do begin
      if ($urandom_range(0, 99) < 70) id = hot_ids[$urandom_range(0, hot_ids.size() - 1)];
      else id = $urandom_range(0, NumRegIds - 1);
      if (pair) id = id & ~1;
    end while (id >= int'(IdM0) && (pair || !spr_ok));
    return id;
  endfunction

  // packet generation
  function automatic lane_t make_write(Packet p, ref bit used[NumRegIds], input bit is_long,
                                       input bit allow_pair, input bit spr_ok);
    lane_t lane;
    int    id;
    bit    pair;
    lane = rand_lane();
    lane.en = 1'b0;
    pair = allow_pair && $urandom_range(0, 99) < 40;
    for (int attempt = 0; attempt < 8; attempt++) begin
      id = pick_id(pair, spr_ok);
      if (!used[id] && !(pair && used[id+1])) begin
        used[id] = 1'b1;
        if (pair) used[id+1] = 1'b1;
        lane.en   = $urandom_range(0, 99) < 80;
        lane.pair = pair;
        lane.id   = RegIdW'(id);
        p.gpr_wr.push_back('{lane.en, is_long, pair, 1'b0, RegIdW'(id), lane.data[31:0]});
        if (pair) p.gpr_wr.push_back('{lane.en, is_long, 1'b1, 1'b1, RegIdW'(id + 1), lane.data[63:32]});
        return lane;
      end
    end
    return lane;
  endfunction

  function automatic pres_t make_pred(Packet p, ref bit used[NumPreds], input bit is_long);
    pres_t pres;
    int    k;
    pres = rand_pres();
    pres.en = 1'b0;
    k = $urandom_range(0, NumPreds - 1);
    if (!used[k]) begin
      used[k] = 1'b1;
      pres.en = $urandom_range(0, 99) < 80;
      pres.pd = 2'(k);
      p.pred_wr.push_back('{pres.en, is_long, 1'b0, 2'(k), pres.val});
    end
    return pres;
  endfunction

  function automatic void make_writes(Packet p);
    bit used[NumRegIds];
    bit pused[NumPreds];
    int flow_slot;
    bit any_usr_set;

    foreach (used[i]) used[i] = 1'b0;
    foreach (pused[i]) pused[i] = 1'b0;

    // idle lanes carry noise with en clear
    for (int s = 0; s < NumSlots; s++) begin
      p.lane_e2[s] = rand_lane();
      p.lane_e2[s].en = 1'b0;
      p.pred_e2[s] = rand_pres();
      p.pred_e2[s].en = 1'b0;
    end
    for (int x = 0; x < 2; x++) begin
      p.xu_w[x].lane = rand_lane();
      p.xu_w[x].lane.en = 1'b0;
      p.xu_w[x].pred = rand_pres();
      p.xu_w[x].pred.en = 1'b0;
      p.xu_w[x].usr_set = 1'b0;
      p.xu_w[x].hist_en = 1'b0;
      p.xu_w[x].hist = $urandom;
    end
    for (int q = 0; q < NumPorts; q++) begin
      p.ld_w[q] = rand_lane();
      p.ld_w[q].en = 1'b0;
      p.base_e2[q] = rand_lane();
      p.base_e2[q].en = 1'b0;
    end
    p.flow = '{valid: 1'b0, slot: 2'($urandom), lane: rand_lane(), pred: rand_pres(),
               pall_en: 1'b0, pall: $urandom, usr_en: 1'b0, usr: $urandom, hist_en: 1'b0,
               hist: $urandom};
    p.flow.lane.en = 1'b0;
    p.flow.pred.en = 1'b0;
    p.usr_decl = 1'b0;
    p.hist_decl = 1'b0;

    // flow instruction in one slot
    flow_slot = ($urandom_range(0, 99) < 30) ? $urandom_range(0, NumSlots - 1) : -1;
    if (flow_slot >= 0) begin
      p.flow.valid = 1'b1;
      p.flow.slot = 2'(flow_slot);
      if ($urandom_range(0, 99) < 70) p.flow.lane = make_write(p, used, 1'b0, 1'b0, 1'b1);
      if ($urandom_range(0, 99) < 15) begin
        p.flow.pall_en = $urandom_range(0, 99) < 80;
        for (int k = 0; k < NumPreds; k++) begin
          pused[k] = 1'b1;
          p.pred_wr.push_back('{p.flow.pall_en, 1'b0, 1'b1, 2'(k), p.flow.pall[8*k+:8]});
        end
      end else if ($urandom_range(0, 99) < 30) begin
        p.flow.pred = make_pred(p, pused, 1'b0);
      end
    end

    // register lanes of the slots
    for (int s = 0; s < NumSlots; s++) begin
      if (s != flow_slot) begin
        case ($urandom_range(0, 2))
          0: ;
          1: p.lane_e2[s] = make_write(p, used, 1'b0, 1'b1, 1'b1);
          default: begin
            if (s < 2) p.xu_w[s].lane = make_write(p, used, 1'b1, 1'b1, 1'b0);
            else p.ld_w[s-2] = make_write(p, used, 1'b1, 1'b1, 1'b0);
          end
        endcase
      end
      if ($urandom_range(0, 99) < 25) p.pred_e2[s] = make_pred(p, pused, 1'b0);
    end
    for (int q = 0; q < NumPorts; q++) begin
      if ($urandom_range(0, 99) < 30) p.base_e2[q] = make_write(p, used, 1'b0, 1'b0, 1'b0);
    end
    for (int x = 0; x < 2; x++) begin
      if ($urandom_range(0, 99) < 20) p.xu_w[x].pred = make_pred(p, pused, 1'b1);
    end

    // USR and HIST
    if (p.flow.valid && $urandom_range(0, 99) < 10) begin
      p.usr_decl = 1'b1;
      p.flow.usr_en = $urandom_range(0, 99) < 80;
    end else begin
      for (int x = 0; x < 2; x++) begin
        if ($urandom_range(0, 99) < 15) begin
          p.usr_decl = 1'b1;
          p.xu_w[x].usr_set = 1'($urandom);
        end
      end
    end
    any_usr_set = p.xu_w[0].usr_set || p.xu_w[1].usr_set;
    if (p.flow.valid && $urandom_range(0, 99) < 10) begin
      p.hist_decl = 1'b1;
      p.flow.hist_en = $urandom_range(0, 99) < 80;
    end else if ($urandom_range(0, 99) < 10) begin
      p.hist_decl = 1'b1;
      p.xu_w[$urandom_range(0, 1)].hist_en = 1'($urandom);
    end
    if (any_usr_set) hit("usr_set");
  endfunction

  // new packets are generated after the stages have advanced, and a read waits in the
  // scheduler while the packet in E1 writes the register or a packet in E1 to E3 writes it late
  function automatic bit gpr_hazard(int tid, int id);
    for (int st = StE1; st <= StE3; st++) begin
      if (stage[st] != null && stage[st].tid == tid) begin
        foreach (stage[st].gpr_wr[w]) begin
          if (int'(stage[st].gpr_wr[w].id) == id && (st == StE1 || stage[st].gpr_wr[w].is_long)) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit pred_hazard(int tid, int k);
    for (int st = StE1; st <= StE3; st++) begin
      if (stage[st] != null && stage[st].tid == tid) begin
        foreach (stage[st].pred_wr[w]) begin
          if (int'(stage[st].pred_wr[w].pd) == k && (st == StE1 || stage[st].pred_wr[w].is_long)) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit state_hazard(int tid, bit is_usr);
    for (int st = StE1; st <= StE3; st++) begin
      if (stage[st] != null && stage[st].tid == tid) begin
        if (is_usr ? stage[st].usr_decl : stage[st].hist_decl) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int pick_read(int tid, bit pair, bit spr_ok);
    int id;
    for (int attempt = 0; attempt < 6; attempt++) begin
      id = -1;
      if ($urandom_range(0, 99) < 50) begin
        int st;
        st = $urandom_range(StE2, StW);
        if (stage[st] != null && stage[st].tid == tid && stage[st].gpr_wr.size() > 0) begin
          id = int'(stage[st].gpr_wr[$urandom_range(0, stage[st].gpr_wr.size() - 1)].id);
          if (pair) id = id & ~1;
          if (id >= int'(IdM0) && (pair || !spr_ok)) id = -1;
        end
      end
      if (id < 0) id = pick_id(pair, spr_ok);
      if (!gpr_hazard(tid, id) && !(pair && gpr_hazard(tid, id + 1))) return id;
    end
    return -1;
  endfunction

  function automatic Packet new_packet(int tid);
    Packet p;
    p = new();
    p.tid = tid;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumOpnds; o++) begin
        int  id;
        bit  pair;
        bit  spr_ok;
        pair = (s < SlotD0 || o == 2) && $urandom_range(0, 99) < 35;
        spr_ok = o == 0 || (s >= SlotD0 && o == 1);
        id = ($urandom_range(0, 99) < 85) ? pick_read(tid, pair, spr_ok) : -1;
        p.src[s][o].en = id >= 0;
        p.src[s][o].pair = (id >= 0) ? pair : 1'($urandom);
        p.src[s][o].id = (id >= 0) ? RegIdW'(id) : RegIdW'($urandom_range(0, 63));
      end
    end
    for (int q = 0; q < NumPorts; q++) begin
      p.msel[q] = 1'($urandom);
      p.cs_use[q] = !gpr_hazard(tid, (p.msel[q] ? int'(IdCs1) : int'(IdCs0)));
    end
    for (int k = 0; k < NumPreds; k++) p.pred_use[k] = !pred_hazard(tid, k);
    p.usr_use = !state_hazard(tid, 1'b1);
    p.hist_use = !state_hazard(tid, 1'b0);
    make_writes(p);
    return p;
  endfunction

  // expected values for the packet in R
  function automatic logic [31:0] model_gpr(int tid, int id, bit read_pair, int read_half);
    logic [31:0] value;
    int          from;
    bit          skipped;
    gpr_wr_t     found;
    value = arch_gpr[tid][id];
    from = -1;
    skipped = 1'b0;
    found = '0;
    for (int st = StE2; st <= StW; st++) begin
      if (stage[st] != null && stage[st].tid == tid) begin
        foreach (stage[st].gpr_wr[w]) begin
          if (int'(stage[st].gpr_wr[w].id) == id) begin
            if (stage[st].gpr_wr[w].is_long && st != StW) begin
              $fatal(1, "testbench generated a read of a late write at stage %0d", st);
            end
            if (from < 0 && stage[st].gpr_wr[w].en) begin
              value = stage[st].gpr_wr[w].data;
              from = st;
              found = stage[st].gpr_wr[w];
            end else if (from < 0) begin
              skipped = 1'b1;
            end
          end
        end
      end
    end
    if (!exists(id)) begin
      hit("gpr_missing");
      return '0;
    end
    if (id >= int'(IdM0) && from >= 0) hit($sformatf("spr_from_stage%0d", from));
    case (from)
      StE2: hit("gpr_from_e2");
      StE3: hit("gpr_from_e3");
      StW: hit(found.is_long ? "gpr_from_w_late" : "gpr_from_w");
      default: hit("gpr_from_array");
    endcase
    if (from >= 0) begin
      if (found.pair && !read_pair && found.half) hit("single_read_of_pair_high");
      if (found.pair && !read_pair && !found.half) hit("single_read_of_pair_low");
      if (!found.pair && read_pair) hit(read_half != 0 ? "pair_read_high_from_single" : "pair_read_low_from_single");
      if (found.pair && read_pair) hit("pair_read_from_pair");
    end
    if (skipped) hit(from < 0 ? "cond_off_to_array" : "cond_off_to_older");
    return value;
  endfunction

  function automatic logic [7:0] model_pred(int tid, int k);
    for (int st = StE2; st <= StW; st++) begin
      if (stage[st] != null && stage[st].tid == tid) begin
        foreach (stage[st].pred_wr[w]) begin
          if (int'(stage[st].pred_wr[w].pd) == k && stage[st].pred_wr[w].en) begin
            if (stage[st].pred_wr[w].all) hit("pred_from_pall");
            if (stage[st].pred_wr[w].is_long) hit("pred_from_w_late");
            else hit($sformatf("pred_from_stage%0d", st));
            return stage[st].pred_wr[w].val;
          end
        end
      end
    end
    hit("pred_from_array");
    return arch_pred[tid][k];
  endfunction

  function automatic logic usr_after(Packet p, logic ovf);
    if (p.flow.usr_en) return p.flow.usr[0];
    return ovf || p.xu_w[0].usr_set || p.xu_w[1].usr_set;
  endfunction

  function automatic bit usr_written(Packet p);
    return p.flow.usr_en || p.xu_w[0].usr_set || p.xu_w[1].usr_set;
  endfunction

  function automatic bit hist_written(Packet p);
    return p.flow.hist_en || p.xu_w[0].hist_en || p.xu_w[1].hist_en;
  endfunction

  function automatic logic [31:0] hist_after(Packet p, logic [31:0] hist);
    if (p.flow.hist_en) return p.flow.hist;
    if (p.xu_w[0].hist_en) return p.xu_w[0].hist;
    if (p.xu_w[1].hist_en) return p.xu_w[1].hist;
    return hist;
  endfunction

  function automatic void expect_reads(Packet p);
    Packet w;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumOpnds; o++) begin
        p.exp_opnd[s][o] = '0;
        if (p.src[s][o].en) begin
          p.exp_opnd[s][o][31:0] = model_gpr(p.tid, int'(p.src[s][o].id), p.src[s][o].pair, 0);
          if (p.src[s][o].pair) begin
            p.exp_opnd[s][o][63:32] = model_gpr(p.tid, int'(p.src[s][o].id) + 1, 1'b1, 1);
          end
        end
      end
    end
    for (int q = 0; q < NumPorts; q++) begin
      if (p.cs_use[q]) p.exp_cs[q] = model_gpr(p.tid, (p.msel[q] ? int'(IdCs1) : int'(IdCs0)), 1'b0, 0);
    end
    for (int k = 0; k < NumPreds; k++) begin
      if (p.pred_use[k]) p.exp_pred[k] = model_pred(p.tid, k);
    end
    w = stage[StW];
    p.exp_ovf = arch_ovf[p.tid];
    p.exp_hist = arch_hist[p.tid];
    if (w != null && w.tid == p.tid) begin
      if (usr_written(w) && p.usr_use) hit("usr_from_w");
      if (hist_written(w) && p.hist_use) hit("hist_from_w");
      if (usr_written(w)) p.exp_ovf = usr_after(w, arch_ovf[p.tid]);
      if (hist_written(w)) p.exp_hist = hist_after(w, arch_hist[p.tid]);
    end
  endfunction

  // checks
  function automatic void check_e1(Packet p);
    for (int s = 0; s < NumSlots; s++) begin
      if (opnd[s].a !== p.exp_opnd[s][0]) fail($sformatf("slot %0d a got %h exp %h", s, opnd[s].a, p.exp_opnd[s][0]));
      if (opnd[s].b !== p.exp_opnd[s][1]) fail($sformatf("slot %0d b got %h exp %h", s, opnd[s].b, p.exp_opnd[s][1]));
      if (opnd[s].c !== p.exp_opnd[s][2]) fail($sformatf("slot %0d c got %h exp %h", s, opnd[s].c, p.exp_opnd[s][2]));
    end
    for (int q = 0; q < NumPorts; q++) begin
      if (p.cs_use[q] && cs_val[q] !== p.exp_cs[q]) fail($sformatf("cs %0d got %h exp %h", q, cs_val[q], p.exp_cs[q]));
    end
    for (int k = 0; k < NumPreds; k++) begin
      if (p.pred_use[k] && preds[k] !== p.exp_pred[k]) fail($sformatf("p%0d got %h exp %h", k, preds[k], p.exp_pred[k]));
    end
    if (usr_val[31:1] !== '0) fail($sformatf("usr upper bits %h", usr_val));
    if (p.usr_use && usr_val[0] !== p.exp_ovf) fail($sformatf("usr got %h exp %h", usr_val, p.exp_ovf));
    if (p.hist_use && hist_val !== p.exp_hist) fail($sformatf("hist got %h exp %h", hist_val, p.exp_hist));
  endfunction

  function automatic void check_trace(Packet p);
    logic [31:0] want[int];
    logic [31:0] got[int];
    if (p != null) begin
      foreach (p.gpr_wr[w]) begin
        if (p.gpr_wr[w].en && exists(int'(p.gpr_wr[w].id))) want[int'(p.gpr_wr[w].id)] = p.gpr_wr[w].data;
      end
    end
    for (int e = 0; e < TraceGprs; e++) begin
      if (rf_trace.gpr[e].en) begin
        if (got.exists(int'(rf_trace.gpr[e].id))) fail($sformatf("trace id %0d twice", rf_trace.gpr[e].id));
        got[int'(rf_trace.gpr[e].id)] = rf_trace.gpr[e].data;
      end
    end
    foreach (want[id]) begin
      if (!got.exists(id)) fail($sformatf("trace misses id %0d", id));
      else if (got[id] !== want[id]) fail($sformatf("trace id %0d got %h exp %h", id, got[id], want[id]));
    end
    foreach (got[id]) begin
      if (!want.exists(id)) fail($sformatf("trace has extra id %0d", id));
    end

    for (int k = 0; k < NumPreds; k++) begin
      bit       en;
      logic [7:0] val;
      en = 1'b0;
      val = '0;
      if (p != null) begin
        foreach (p.pred_wr[w]) begin
          if (int'(p.pred_wr[w].pd) == k && p.pred_wr[w].en) begin
            en = 1'b1;
            val = p.pred_wr[w].val;
          end
        end
      end
      if (rf_trace.pred_en[k] !== en) fail($sformatf("trace pred_en[%0d] got %b", k, rf_trace.pred_en[k]));
      else if (en && rf_trace.pred[k] !== val) fail($sformatf("trace p%0d got %h exp %h", k, rf_trace.pred[k], val));
    end

    if (p == null) begin
      if (rf_trace.usr_en || rf_trace.hist_en) fail("trace usr or hist without a packet");
    end else begin
      if (rf_trace.usr_en !== usr_written(p)) fail("trace usr_en");
      else if (usr_written(p) && rf_trace.usr !== {31'b0, usr_after(p, arch_ovf[p.tid])}) fail("trace usr value");
      if (rf_trace.hist_en !== hist_written(p)) fail("trace hist_en");
      else if (hist_written(p) && rf_trace.hist !== hist_after(p, arch_hist[p.tid])) fail("trace hist value");
    end
  endfunction

  function automatic void check_state();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < NumRegIds; i++) begin
        logic [31:0] want;
        want = exists(i) ? arch_gpr[t][i] : 32'h0;
        if (dut.gpr[t][i] !== want) fail($sformatf("state T%0d id %0d got %h exp %h", t, i, dut.gpr[t][i], want));
      end
      for (int k = 0; k < NumPreds; k++) begin
        if (dut.pred_q[t][k] !== arch_pred[t][k]) fail($sformatf("state T%0d p%0d", t, k));
      end
      if (dut.ovf_q[t] !== arch_ovf[t]) fail($sformatf("state T%0d ovf", t));
      if (dut.hist_q[t] !== arch_hist[t]) fail($sformatf("state T%0d hist", t));
    end
  endfunction

  // stimulus
  function automatic void drive(bit commit);
    Packet r, e2, w;
    r = stage[StR];
    e2 = stage[StE2];
    w = stage[StW];

    for (int st = 0; st < NumStages; st++) begin
      pipe[st].valid = stage[st] != null;
      pipe[st].tid = (stage[st] != null) ? tid_t'(stage[st].tid) : tid_t'($urandom_range(0, NUM_THREADS - 1));
    end

    r_pkt = '0;
    for (int s = 0; s < NumSlots; s++) begin
      r_pkt.uop[s].a = (r != null) ? r.src[s][0] : reg_ref_t'($urandom);
      r_pkt.uop[s].b = (r != null) ? r.src[s][1] : reg_ref_t'($urandom);
      r_pkt.uop[s].c = (r != null) ? r.src[s][2] : reg_ref_t'($urandom);
      r_pkt.uop[s].imm = $urandom;
      r_pkt.uop[s].b_imm = 1'($urandom);
    end
    for (int q = 0; q < NumPorts; q++) begin
      r_pkt.uop[SlotD0+q].mem.msel = (r != null) ? r.msel[q] : 1'($urandom);
    end

    // stages without a packet drive noise, so every source must be qualified
    for (int s = 0; s < NumSlots; s++) begin
      lane_e2[s] = (e2 != null) ? e2.lane_e2[s] : rand_lane();
      pred_e2[s] = (e2 != null) ? e2.pred_e2[s] : rand_pres();
    end
    for (int q = 0; q < NumPorts; q++) begin
      base_e2[q] = (e2 != null) ? e2.base_e2[q] : rand_lane();
      ld_w[q] = (w != null) ? w.ld_w[q] : rand_lane();
    end
    if (e2 != null) begin
      flow_res = e2.flow;
    end else begin
      flow_res = '{valid: 1'($urandom), slot: 2'($urandom), lane: rand_lane(), pred: rand_pres(),
                   pall_en: 1'($urandom), pall: $urandom, usr_en: 1'($urandom), usr: $urandom,
                   hist_en: 1'($urandom), hist: $urandom};
    end
    for (int x = 0; x < 2; x++) begin
      if (w != null) begin
        xu_w[x] = w.xu_w[x];
      end else begin
        xu_w[x] = '{lane: rand_lane(), pred: rand_pres(), usr_set: 1'($urandom),
                    hist_en: 1'($urandom), hist: $urandom};
      end
    end

    wdec = '0;
    wdec.valid = w != null;
    wdec.tid = pipe[StW].tid;
    wdec.commit = (w != null) ? commit : 1'($urandom);
    wdec.park = (w != null) && !commit && 1'($urandom);
    wdec.exc = (w != null) && !commit && !wdec.park;
    wdec.pc = $urandom;
  endfunction

  function automatic void commit_packet(Packet p);
    foreach (p.gpr_wr[w]) begin
      if (p.gpr_wr[w].en && exists(int'(p.gpr_wr[w].id))) arch_gpr[p.tid][p.gpr_wr[w].id] = p.gpr_wr[w].data;
    end
    foreach (p.pred_wr[w]) begin
      if (p.pred_wr[w].en) arch_pred[p.tid][p.pred_wr[w].pd] = p.pred_wr[w].val;
    end
    if (usr_written(p)) arch_ovf[p.tid] = usr_after(p, arch_ovf[p.tid]);
    if (hist_written(p)) arch_hist[p.tid] = hist_after(p, arch_hist[p.tid]);
  endfunction

  function automatic void remove_younger(int tid, int last_stage);
    for (int st = StR; st <= last_stage; st++) begin
      if (stage[st] != null && stage[st].tid == tid) begin
        stage[st] = null;
        hit("removed");
      end
    end
  endfunction

  int unsigned cycles;
  int unsigned seed;
  int unsigned issue_pct;
  bit          commit;
  int          kill_tid;
  int          quiet_tid;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    last_tid = 0;
    quiet_tid = -1;
    foreach (stage[st]) stage[st] = null;
    for (int t = 0; t < NUM_THREADS; t++) begin
      foreach (arch_gpr[t][i]) arch_gpr[t][i] = '0;
      foreach (arch_pred[t][k]) arch_pred[t][k] = '0;
      arch_ovf[t] = 1'b0;
      arch_hist[t] = '0;
    end

    rst_n = 1'b0;
    drive(1'b0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned n = 0; n < cycles; n++) begin
      // the issue rate changes in phases to mix dense and sparse traffic
      issue_pct = ((n / 2000) % 2 == 0) ? 90 : 50;
      commit = $urandom_range(0, 99) < 80;
      drive(commit);
      #1;

      check_state();
      if (stage[StE1] != null) check_e1(stage[StE1]);
      if (TRACE) check_trace(stage[StW]);
      else if (rf_trace !== '0) fail("trace driven without TRACE");
      if (stage[StR] != null) expect_reads(stage[StR]);

      @(posedge clk);

      // outcome of the W packet and removals
      // a park or exception removes the thread's packets from every stage one cycle
      // later, when the registered decision reaches the scheduler
      kill_tid = -1;
      if (stage[StW] != null) begin
        if (commit) begin
          commit_packet(stage[StW]);
          hit("commit");
        end else begin
          kill_tid = stage[StW].tid;
          hit("no_commit");
        end
      end
      if ($urandom_range(0, 99) < 3) begin
        remove_younger($urandom_range(0, NUM_THREADS - 1), StE1);
      end

      // advance and issue
      for (int st = StW; st > StR; st--) stage[st] = stage[st-1];
      stage[StR] = null;
      if ($urandom_range(0, 99) < issue_pct) begin
        int tid;
        tid = ($urandom_range(0, 99) < 60) ? last_tid : $urandom_range(0, NUM_THREADS - 1);
        if (tid != quiet_tid) begin
          stage[StR] = new_packet(tid);
          last_tid = tid;
        end
      end
      quiet_tid = kill_tid;
      if (kill_tid >= 0) remove_younger(kill_tid, StW);

      @(negedge clk);
    end

    $display("coverage:");
    foreach (cov[bin]) $display("  %-28s %0d", bin, cov[bin]);
    begin
      string need[$];
      need = '{"gpr_from_e2", "gpr_from_e3", "gpr_from_w", "gpr_from_w_late", "gpr_from_array",
               "single_read_of_pair_high", "single_read_of_pair_low", "pair_read_high_from_single",
               "pair_read_low_from_single", "pair_read_from_pair", "cond_off_to_array",
               "cond_off_to_older", "pred_from_stage2", "pred_from_stage3", "pred_from_stage4",
               "pred_from_w_late", "pred_from_pall", "pred_from_array", "usr_from_w", "usr_set",
               "hist_from_w", "commit", "no_commit", "removed", "spr_from_stage2",
               "spr_from_stage3", "spr_from_stage4"};
      if (NUM_GPRS < 32) need.push_back("gpr_missing");
      foreach (need[i]) begin
        if (!cov.exists(need[i])) fail($sformatf("coverage bin %s never hit", need[i]));
      end
    end
    if (errors == 0) $display("TB PASS cycles=%0d", cycles);
    else $display("TB FAIL errors=%0d", errors);
    $finish;
  end

endmodule
