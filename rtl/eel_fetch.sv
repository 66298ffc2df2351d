module eel_fetch
  import eel_pkg::*;
#(
    parameter int unsigned NUM_THREADS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    output imem_req_t imem_req_o,
    input  imem_rsp_t imem_rsp_i,

    input redirect_t                   redirect_i,
    input loop_upd_t                   loop_upd_i,
    input logic       [MaxThreads-1:0] fetch_en_i,
    input sched_cfg_t                  sched_cfg_i,

    output logic         [MaxThreads-1:0] head_valid_o,
    output pkt_summary_t [MaxThreads-1:0] head_sum_o,
    output logic                          vec_ready_o,
    output pkt_summary_t                  vec_sum_o,
    output logic         [          31:0] vec_pc_o,
    input  grant_t                        grant_i,
    input  dbg_req_t                      dbg_i,
    input  irq_req_t     [MaxThreads-1:0] irq_req_i,

    input logic [MaxThreads-1:0][     31:0] evb_i,
    input logic [MaxThreads-1:0][3:0][31:0] run_i,

    output pkt_t r_pkt_o
);

  `include "eel_assert.svh"

  // the scheduling mode does not change fetch
  // verilator lint_off UNUSEDSIGNAL
  logic unused_mode;
  assign unused_mode = sched_cfg_i.dynamic;
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned LineSlots = 4;
  localparam int unsigned SlotW = $clog2(LineSlots);

  typedef struct packed {
    logic             live;
    logic             sent;
    logic             vec;
    tid_t             tid;
    logic [SlotW-1:0] slot;
  } flight_t;

  // first requester at or after the rotating pointer, the reserved thread first
  function automatic logic [MaxThreads-1:0] pick(input logic [MaxThreads-1:0] want,
                                                 input tid_t start, input logic resv_en,
                                                 input tid_t resv_tid);
    logic [MaxThreads-1:0] grant;
    tid_t t;
    grant = '0;
    if (resv_en && want[resv_tid]) begin
      grant[resv_tid] = 1'b1;
    end else begin
      for (int i = MaxThreads - 1; i >= 0; i--) begin
        t = start + tid_t'(i);
        if (want[t]) grant = MaxThreads'(1) << t;
      end
    end
    return grant;
  endfunction

  function automatic tid_t onehot_tid(input logic [MaxThreads-1:0] oh);
    tid_t t;
    t = '0;
    for (int i = 0; i < MaxThreads; i++) begin
      if (oh[i]) t = tid_t'(i);
    end
    return t;
  endfunction

  // packet buffers, two per thread
  logic    [MaxThreads-1:0]                     head_v_q;
  logic    [MaxThreads-1:0]                     next_v_q;
  logic    [MaxThreads-1:0]                     head_valid_q;
  ppkt_t   [MaxThreads-1:0]                     head_q;
  ppkt_t   [MaxThreads-1:0]                     next_q;

  // interrupt vector buffer of the reserved thread
  logic                                         vb_stale;
  logic                                         vb_want;
  logic                                         vb_dec;
  logic                                         vb_inflight;
  logic    [          31:0]                     vb_addr_q;
  tid_t                                         vb_tid_q;
  logic                                         vb_line_v_q;
  logic                                         vb_err_q;
  logic    [     LineW-1:0]                     vb_line_q;
  logic                                         vb_v_q;
  logic                                         vb_v_d;
  logic                                         vb_usable_q;
  logic                                         vb_usable_d;
  logic                                         vec_ready_q;
  ppkt_t                                        vb_pkt_q;
  logic    [  NumSlots-1:0][        31:0]       vb_words;
  logic    [           2:0]                     vb_nwords;
  logic                                         vb_bad_parse;
  logic    [           1:0]                     vb_marks;
  logic    [           3:0]                     vb_flow_op;
  logic    [           4:0]                     vb_flow_cr;

  // decode stage register
  logic                                         s2_valid_q;
  logic                                         s2_vec_q;
  tid_t                                         s2_tid_q;
  logic    [  NumSlots-1:0][        31:0]       s2_words_q;
  logic    [           2:0]                     s2_nwords_q;
  logic                                         s2_bad_parse_q;
  logic                                         s2_fetch_err_q;
  logic    [          31:0]                     s2_pc_q;
  logic    [          31:0]                     s2_seq_pc;
  logic    [          31:0]                     s2_next_pc;
  logic    [           1:0]                     s2_next_low_q;
  logic    [           1:0]                     s2_loop_end_q;
  logic    [           1:0]                     s2_loop_back_q;

  // per-thread front ends
  logic    [MaxThreads-1:0]                     redirect_hit;
  logic    [MaxThreads-1:0]                     pop_hit;
  logic    [MaxThreads-1:0]                     vec_pop;
  logic    [MaxThreads-1:0]                     restart;
  logic    [MaxThreads-1:0]                     vec_pop_q;
  logic    [          31:2]                     vec_next_q;
  logic    [MaxThreads-1:0]                     line_want;
  logic    [MaxThreads-1:0]                     req_want;
  logic    [MaxThreads-1:0][        31:0]       req_addr;
  logic    [MaxThreads-1:0][   SlotW-1:0]       req_slot;
  logic    [MaxThreads-1:0]                     req_grant;
  logic    [MaxThreads-1:0]                     flush;
  logic    [MaxThreads-1:0]                     ready;
  logic    [MaxThreads-1:0]                     take;

  logic    [MaxThreads-1:0][NumSlots-1:0][31:0] t_words;
  logic    [MaxThreads-1:0][         2:0]       t_nwords;
  logic    [MaxThreads-1:0]                     t_bad_parse;
  logic    [MaxThreads-1:0]                     t_fetch_err;
  logic    [MaxThreads-1:0][        31:0]       t_pc;
  logic    [MaxThreads-1:0][         1:0]       t_next_low;
  logic    [MaxThreads-1:0][         1:0]       t_loop_end;
  logic    [MaxThreads-1:0][         1:0]       t_loop_back;

  flight_t                                      flight1_q;
  flight_t                                      flight2_q;

  for (genvar t = 0; t < MaxThreads; t++) begin : g_thread
    assign redirect_hit[t] = redirect_i.valid && redirect_i.tid == tid_t'(t);
    assign vec_pop[t] = grant_i.vec && grant_i.tid == tid_t'(t);
    assign pop_hit[t] = grant_i.head[t] || vec_pop[t];
    assign restart[t] = redirect_hit[t] || vec_pop_q[t];

    if (t < NUM_THREADS) begin : g_on
      logic              upd_hit;
      logic              rsp_hit;
      logic [31:2]       restart_pc;
      logic [ 1:0][31:0] restart_sa;
      logic [ 1:0][31:0] restart_lc;
      logic       credit;
      logic [1:0] used;

      assign upd_hit = loop_upd_i.valid && loop_upd_i.tid == tid_t'(t);
      assign rsp_hit = imem_rsp_i.valid && flight2_q.live && !flight2_q.vec &&
                       flight2_q.tid == tid_t'(t);

      // after the handler packet leaves the vector buffer the thread goes on
      // behind it with the running loop state of eel_flow
      assign restart_pc = redirect_hit[t] ? redirect_i.pc[31:2] : vec_next_q;
      assign restart_sa = redirect_hit[t] ? {redirect_i.sa1, redirect_i.sa0} :
                                            {run_i[t][2], run_i[t][0]};
      assign restart_lc = redirect_hit[t] ? {redirect_i.lc1, redirect_i.lc0} :
                                            {run_i[t][3], run_i[t][1]};
      // credit is taken from registers only, so the late grant from eel_sched never reaches the
      // decode arbiter, at the cost of one cycle before a freed buffer is refilled
      assign used = 2'(head_v_q[t]) + 2'(next_v_q[t]) + 2'(s2_valid_q && s2_tid_q == tid_t'(t));
      assign credit = used < 2'd2;

      eel_fetch_thread #(
          .LINE_SLOTS(LineSlots)
      ) u_thread (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .redirect_valid_i(restart[t]),
          .redirect_pc_i(restart_pc),
          .redirect_sa_i(restart_sa),
          .redirect_lc_i(restart_lc),
          .loop_upd_valid_i(upd_hit),
          .loop_upd_level_i(loop_upd_i.level),
          .loop_upd_sa_i(loop_upd_i.sa),
          .loop_upd_lc_i(loop_upd_i.lc),
          .fetch_en_i(fetch_en_i[t]),
          .req_want_o(line_want[t]),
          .req_addr_o(req_addr[t]),
          .req_slot_o(req_slot[t]),
          .req_grant_i(req_grant[t]),
          .rsp_valid_i(rsp_hit),
          .rsp_slot_i(flight2_q.slot),
          .rsp_code_i(imem_rsp_i.code),
          .rsp_data_i(imem_rsp_i.data),
          .flush_o(flush[t]),
          .credit_i(credit),
          .ready_o(ready[t]),
          .take_i(take[t]),
          .words_o(t_words[t]),
          .nwords_o(t_nwords[t]),
          .bad_parse_o(t_bad_parse[t]),
          .fetch_err_o(t_fetch_err[t]),
          .pc_o(t_pc[t]),
          .next_low_o(t_next_low[t]),
          .loop_end_o(t_loop_end[t]),
          .loop_back_o(t_loop_back[t])
      );
    end else begin : g_off
      logic unused_run;
      assign unused_run = ^run_i[t];
      assign line_want[t] = 1'b0;
      assign req_addr[t] = '0;
      assign req_slot[t] = '0;
      assign flush[t] = 1'b0;
      assign ready[t] = 1'b0;
      assign t_words[t] = '0;
      assign t_nwords[t] = 3'd1;
      assign t_bad_parse[t] = 1'b0;
      assign t_fetch_err[t] = 1'b0;
      assign t_pc[t] = '0;
      assign t_next_low[t] = '0;
      assign t_loop_end[t] = '0;
      assign t_loop_back[t] = '0;
    end
  end

  // fetch arbitration
  // A thread being redirected asks for no line. A thread restarting behind
  // the vector packet may still be granted, and its request is dropped, so
  // the late grant never reaches the fetch port.
  assign req_want = line_want & ~redirect_hit;

  tid_t req_rr_q;
  tid_t req_tid;
  logic req_rotate;

  // a vector line request goes first, it is rare
  assign req_grant = vb_want ? '0 :
                     pick(req_want, req_rr_q, sched_cfg_i.resv_en, sched_cfg_i.resv_tid);
  assign req_tid   = vb_want ? vb_tid_q : onehot_tid(req_grant);

  // a grant to the reserved thread by its priority leaves the rotating pointer alone
  assign req_rotate = req_grant != '0 &&
                      !(sched_cfg_i.resv_en && req_grant[sched_cfg_i.resv_tid]);

  // The address is an and-or over the one-hot grant rather than a mux on
  // req_tid, because the port's output delay leaves this path no room for the
  // encoder.
  always_comb begin
    imem_req_o = '0;
    imem_req_o.valid = vb_want || req_grant != '0;
    imem_req_o.tid = req_tid;
    imem_req_o.addr = vb_want ? {vb_addr_q[31:4], 4'd0} : '0;
    for (int t = 0; t < MaxThreads; t++) begin
      imem_req_o.addr |= {32{req_grant[t]}} & req_addr[t];
    end
  end

  // requests in flight, dropped when their thread flushes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_rr_q  <= '0;
      flight1_q <= '0;
      flight2_q <= '0;
    end else begin
      if (req_rotate) req_rr_q <= req_tid + tid_t'(1);
      flight1_q.sent <= imem_req_o.valid;
      flight1_q.vec <= vb_want;
      flight1_q.live <= vb_want || (imem_req_o.valid && !flush[req_tid]);
      flight1_q.tid <= req_tid;
      flight1_q.slot <= req_slot[req_tid];
      flight2_q <= flight1_q;
      flight2_q.live <= flight1_q.live &&
                        (flight1_q.vec ? !vb_stale : !flush[flight1_q.tid]);
    end
  end

  // decode arbitration
  tid_t dec_rr_q;
  tid_t take_tid;
  logic take_any;
  logic take_rotate;

  assign take = vb_dec ? '0 : pick(ready, dec_rr_q, sched_cfg_i.resv_en, sched_cfg_i.resv_tid);
  assign take_tid = onehot_tid(take);
  assign take_any = take != '0;
  assign take_rotate = take_any && !(sched_cfg_i.resv_en && take[sched_cfg_i.resv_tid]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_rr_q <= '0;
      s2_valid_q <= 1'b0;
      s2_vec_q <= 1'b0;
      s2_tid_q <= '0;
      s2_words_q <= '0;
      s2_nwords_q <= 3'd1;
      s2_bad_parse_q <= 1'b0;
      s2_fetch_err_q <= 1'b0;
      s2_pc_q <= '0;
      s2_loop_end_q <= '0;
      s2_loop_back_q <= '0;
      s2_next_low_q <= '0;
    end else begin
      s2_valid_q <= take_any || vb_dec;
      s2_vec_q <= vb_dec;
      if (vb_dec) begin
        s2_tid_q <= vb_tid_q;
        s2_words_q <= vb_words;
        s2_nwords_q <= vb_nwords;
        s2_bad_parse_q <= vb_bad_parse;
        s2_fetch_err_q <= vb_err_q;
        s2_pc_q <= vb_addr_q;
        s2_loop_end_q <= vb_marks;
        s2_loop_back_q <= '0;
        s2_next_low_q <= '0;
      end else if (take_any) begin
        if (take_rotate) dec_rr_q <= take_tid + tid_t'(1);
        s2_tid_q <= take_tid;
        s2_words_q <= t_words[take_tid];
        s2_nwords_q <= t_nwords[take_tid];
        s2_bad_parse_q <= t_bad_parse[take_tid];
        s2_fetch_err_q <= t_fetch_err[take_tid];
        s2_pc_q <= t_pc[take_tid];
        s2_loop_end_q <= t_loop_end[take_tid];
        s2_loop_back_q <= t_loop_back[take_tid];
        s2_next_low_q <= t_next_low[take_tid];
      end
    end
  end

  // pre-decoder
  // The front end has moved past the packet in s2, so its decode address is
  // the packet's following address. The vector packet never takes a loop
  // back edge.
  assign s2_seq_pc  = s2_pc_q + {27'd0, s2_nwords_q, 2'b00};
  assign s2_next_pc = s2_vec_q ? s2_seq_pc : {t_pc[s2_tid_q][31:2], s2_next_low_q};

  ppkt_t dec_pkt;
  logic  dec_wr;

  eel_predecode u_predecode (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s2_valid_q),
      .words_i(s2_words_q),
      .nwords_i(s2_nwords_q),
      .bad_parse_i(s2_bad_parse_q),
      .fetch_err_i(s2_fetch_err_q),
      .pc_i(s2_pc_q),
      .seq_pc_i(s2_seq_pc),
      .next_pc_i(s2_next_pc),
      .loop_end_i(s2_loop_end_q),
      .loop_back_i(s2_loop_back_q),
      .pkt_o(dec_pkt)
  );

  assign dec_wr = s2_valid_q && !s2_vec_q && !restart[s2_tid_q];

  // The grant from eel_sched arrives late, so a thread restarts behind its
  // handler packet one cycle after the packet leaves the vector buffer. Its
  // stale head is hidden in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_pop_q  <= '0;
      vec_next_q <= '0;
    end else begin
      vec_pop_q <= vec_pop;
      if (vec_pop != '0) vec_next_q <= vb_pkt_q.header.next_pc[31:2];
    end
  end

  // packet queues, built only for the threads of this configuration
  for (genvar t = 0; t < MaxThreads; t++) begin : g_buf
    if (t < NUM_THREADS) begin : g_on
      logic wr;
      logic head_v_d;

      assign wr = dec_wr && s2_tid_q == tid_t'(t);
      assign head_v_d = !restart[t] && (head_v_q[t] ? next_v_q[t] || !pop_hit[t] || wr : wr);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          head_v_q[t] <= 1'b0;
          next_v_q[t] <= 1'b0;
          head_valid_q[t] <= 1'b0;
          head_q[t] <= '0;
          next_q[t] <= '0;
        end else begin
          head_v_q[t] <= head_v_d;
          head_valid_q[t] <= head_v_d && !vec_pop[t];
          if (restart[t]) begin
            next_v_q[t] <= 1'b0;
          end else begin
            unique case ({
              head_v_q[t], next_v_q[t]
            })
              2'b00: begin
                if (wr) head_q[t] <= dec_pkt;
              end
              2'b10: begin
                if (pop_hit[t]) begin
                  if (wr) head_q[t] <= dec_pkt;
                end else if (wr) begin
                  next_v_q[t] <= 1'b1;
                  next_q[t]   <= dec_pkt;
                end
              end
              default: begin
                if (pop_hit[t]) begin
                  head_q[t]   <= next_q[t];
                  next_v_q[t] <= wr;
                  if (wr) begin
                    next_q[t] <= dec_pkt;
                  end
                end
              end
            endcase
          end
        end
      end
    end else begin : g_off
      assign head_v_q[t] = 1'b0;
      assign next_v_q[t] = 1'b0;
      assign head_valid_q[t] = 1'b0;
      assign head_q[t] = '0;
      assign next_q[t] = '0;
    end
  end

  // scheduling view
  // Every field that eel_sched reads comes straight from a register.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      head_sum_o[t] = head_q[t].summary;
    end
  end

  assign head_valid_o = head_valid_q;
  assign vec_ready_o  = vec_ready_q;
  assign vec_sum_o    = vb_pkt_q.summary;
  assign vec_pc_o     = vb_pkt_q.header.pc;

  // vector line parse
  // The first handler packet starts a line, so it never crosses one. It is
  // decoded without loop prediction, and a packet that ends or sets up a loop
  // is not used from the buffer.
  always_comb begin
    logic       found;
    logic [1:0] last;

    vb_words = vb_line_q;
    vb_nwords = 3'd4;
    found = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      if (!found && (vb_words[i][31:30] == 2'b10 || vb_words[i][31:30] == 2'b00)) begin
        vb_nwords = 3'(i + 1);
        found = 1'b1;
      end
    end
    vb_bad_parse = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      if (3'(i) < vb_nwords && vb_words[i][31:30] == 2'b11) begin
        vb_bad_parse = 1'b1;
      end
    end
    last = 2'(vb_nwords - 3'd1);
    if (vb_nwords == 3'd4 && vb_words[3][31:30] == 2'b01) begin
      vb_bad_parse = 1'b1;
    end
    vb_marks = vb_words[last][31:30] == 2'b00 ? vb_words[last][15:14] : vb_words[last][29:28];
    if (vb_err_q) begin
      vb_nwords = 3'd1;
      vb_bad_parse = 1'b0;
      vb_marks = '0;
    end
  end

  function automatic logic loop_free(input logic [1:0] loop_end, input logic has_flow,
                                     input flow_op_e op, input logic [4:0] cr);
    return loop_end == '0 && !(has_flow && (op == FL_LOOP || (op == FL_TFRCR && cr <= CR_LC1)));
  endfunction

  assign vb_flow_op = dec_pkt.slot[dec_pkt.summary.flow_slot].word[25:22];
  assign vb_flow_cr = dec_pkt.slot[dec_pkt.summary.flow_slot].word[21:17];

  // vector buffer
  logic [31:0] vb_target;

  assign vb_target = {evb_i[sched_cfg_i.resv_tid][31:7], VecIrq};
  assign vb_stale = sched_cfg_i.resv_en &&
                    (vb_addr_q != vb_target || vb_tid_q != sched_cfg_i.resv_tid);
  assign vb_inflight = (flight1_q.sent && flight1_q.vec && flight1_q.live) ||
                       (flight2_q.sent && flight2_q.vec && flight2_q.live);
  assign vb_want = sched_cfg_i.resv_en && !vb_stale && !vb_v_q && !vb_line_v_q && !vb_inflight &&
                   !(s2_valid_q && s2_vec_q) && fetch_en_i[vb_tid_q];
  assign vb_dec = vb_line_v_q && !vb_stale;

  always_comb begin
    vb_v_d = vb_v_q;
    vb_usable_d = vb_usable_q;
    if (vb_stale) begin
      vb_v_d = 1'b0;
    end else if (s2_valid_q && s2_vec_q) begin
      vb_v_d = 1'b1;
      vb_usable_d = loop_free(dec_pkt.header.loop_end, dec_pkt.summary.has_flow,
                              flow_op_e'(vb_flow_op), vb_flow_cr);
    end else if (vec_pop != '0) begin
      vb_v_d = 1'b0;
    end
  end

  // ready flag
  // The flag is registered from the configuration and EVB of this cycle, so
  // in the first cycle after a change it still describes the old vector.
  // eel_sched takes no vector packet in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_v_q      <= 1'b0;
      vb_usable_q <= 1'b0;
      vec_ready_q <= 1'b0;
    end else begin
      vb_v_q      <= vb_v_d;
      vb_usable_q <= vb_usable_d;
      vec_ready_q <= sched_cfg_i.resv_en && !vb_stale && vb_v_d && vb_usable_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_addr_q   <= {25'd0, VecIrq};
      vb_tid_q    <= '0;
      vb_line_v_q <= 1'b0;
      vb_err_q    <= 1'b0;
      vb_line_q   <= '0;
      vb_pkt_q    <= '0;
    end else if (vb_stale) begin
      vb_addr_q   <= vb_target;
      vb_tid_q    <= sched_cfg_i.resv_tid;
      vb_line_v_q <= 1'b0;
    end else begin
      if (imem_rsp_i.valid && flight2_q.vec && flight2_q.live && imem_rsp_i.code != RSP_RETRY) begin
        vb_line_v_q <= 1'b1;
        vb_err_q    <= imem_rsp_i.code == RSP_ERROR;
        vb_line_q   <= imem_rsp_i.data;
      end else if (vb_dec) begin
        vb_line_v_q <= 1'b0;
      end
      if (s2_valid_q && s2_vec_q) begin
        vb_pkt_q <= dec_pkt;
      end
    end
  end

  // S select and R register, then the R-stage opcode decoder
  ppkt_t r_ppkt;

  eel_fetch_issue u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head_q),
      .vec_i(vb_pkt_q),
      .grant_i(grant_i),
      .dbg_i(dbg_i),
      .irq_req_i(irq_req_i),
      .r_pkt_o(r_ppkt)
  );

  eel_decode u_decode (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pkt_i(r_ppkt),
      .pkt_o(r_pkt_o)
  );

  // fairness counters
  // Each counts the grants of the rotating order that went to other threads
  // while this thread kept asking and was passed over.
  localparam int unsigned PassW = 3;
  localparam int unsigned PassBound = MaxThreads - 1;

  logic [MaxThreads-1:0][PassW-1:0] req_pass_q;
  logic [MaxThreads-1:0][PassW-1:0] dec_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pass_q <= '0;
      dec_pass_q <= '0;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (!req_want[t] || req_grant[t]) req_pass_q[t] <= '0;
        else if (req_rotate && req_pass_q[t] != '1) req_pass_q[t] <= req_pass_q[t] + PassW'(1);
        if (!ready[t] || take[t]) dec_pass_q[t] <= '0;
        else if (take_rotate && dec_pass_q[t] != '1) dec_pass_q[t] <= dec_pass_q[t] + PassW'(1);
      end
    end
  end

  for (genvar t = 0; t < MaxThreads; t++) begin : g_fair
    `EEL_ASSERT(FeFetchFair, req_want[t] && !req_grant[t] && req_rotate |->
                32'(req_pass_q[t]) < PassBound)
    `EEL_ASSERT(FeDecodeFair, ready[t] && !take[t] && take_rotate |->
                32'(dec_pass_q[t]) < PassBound)
    `EEL_COVER(FeFetchPassed, req_grant[t] && 32'(req_pass_q[t]) == PassBound - 1)
    `EEL_COVER(FeDecodePassed, take[t] && 32'(dec_pass_q[t]) == PassBound - 1)
  end

  // protocol and queue checks
  `EEL_ASSERT(FeRspTiming, imem_rsp_i.valid == flight2_q.sent)
  `EEL_ASSERT(FeReqAligned, imem_req_o.valid |-> imem_req_o.addr[3:0] == 4'd0)
  `EEL_ASSERT(FeReqEnabled, imem_req_o.valid |-> fetch_en_i[imem_req_o.tid])
  `EEL_ASSERT(FeReqThread, imem_req_o.valid |-> 32'(imem_req_o.tid) < NUM_THREADS)
  `EEL_ASSERT(FePopValid, grant_i.head != '0 |-> (grant_i.head & ~head_valid_o) == '0)
  `EEL_ASSERT(FeVecPopReady, grant_i.vec |-> vec_ready_o)
  `EEL_ASSERT(FeVecReserved, grant_i.vec |-> sched_cfg_i.resv_en &&
              grant_i.tid == sched_cfg_i.resv_tid)
  `EEL_ASSERT(FeVecFresh, grant_i.vec |-> !vb_stale && vb_tid_q == grant_i.tid)
  `EEL_ASSERT(FeVecReadyLate, $stable(sched_cfg_i) && $stable(evb_i) |->
              vec_ready_o == (sched_cfg_i.resv_en && vb_v_q && vb_usable_q && !vb_stale))
  `EEL_ASSERT(FeHeadHidden, head_valid_o == (head_v_q & ~vec_pop_q))

`ifndef SYNTHESIS
  // following address of each queued packet, found behind it in the queue,
  // the pre-decode register or the front end
  logic [MaxThreads-1:0][31:0] follow_head;
  logic [MaxThreads-1:0][31:0] follow_next;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      follow_next[t] = s2_valid_q && !s2_vec_q && s2_tid_q == tid_t'(t) ? s2_pc_q : t_pc[t];
      follow_head[t] = next_v_q[t] ? next_q[t].header.pc : follow_next[t];
    end
  end

  for (genvar t = 0; t < MaxThreads; t++) begin : g_follow
    `EEL_ASSERT(FeHeadNextPc, head_v_q[t] && !restart[t] |->
                head_q[t].header.next_pc[31:2] == follow_head[t][31:2])
    `EEL_ASSERT(FeNextNextPc, next_v_q[t] && !restart[t] |->
                next_q[t].header.next_pc[31:2] == follow_next[t][31:2])
  end
`endif
  `EEL_ASSERT(FeVecAligned, vb_addr_q[3:0] == 4'd0)
  `EEL_ASSERT(FeVecOneFlight, !(vb_want && vb_inflight))
  `EEL_ASSERT(FeNextNeedsHead, (next_v_q & ~head_v_q) == '0)
  `EEL_ASSERT(FeBufOverflow,
              dec_wr && head_v_q[s2_tid_q] && next_v_q[s2_tid_q] |-> pop_hit[s2_tid_q])
  `EEL_ASSERT(
      FeResvFetch,
      sched_cfg_i.resv_en && req_want[sched_cfg_i.resv_tid] && !vb_want
        |-> req_grant[sched_cfg_i.resv_tid])
  `EEL_ASSERT(FeResvDecode,
              sched_cfg_i.resv_en && ready[sched_cfg_i.resv_tid] && !vb_dec
                |-> take[sched_cfg_i.resv_tid])
  `EEL_ASSERT(FeOneTake, $onehot0(take))
  `EEL_ASSERT(FeOneGrant, $onehot0(req_grant))
  `EEL_ASSERT_KNOWN(FeReqKnown, imem_req_o.valid)
  `EEL_ASSERT_KNOWN(FeHeadKnown, head_valid_o)

endmodule
