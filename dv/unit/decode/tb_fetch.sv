module tb_fetch;
  import eel_pkg::*;

  localparam int unsigned MemWords = 8192;
  localparam logic [31:0] ErrBase = 32'h0000_8000;
  localparam int unsigned NumThreads = 4;

  logic                        clk;
  logic                        rst_n;
  imem_req_t                   imem_req;
  imem_rsp_t                   imem_rsp;
  redirect_t                   redirect;
  loop_upd_t                   loop_upd;
  logic       [MaxThreads-1:0] fetch_en;
  sched_cfg_t                  sched_cfg;
  logic                        pop_valid;
  tid_t                        pop_tid;
  logic       [MaxThreads-1:0] head_valid;

  pkt_summary_t [MaxThreads-1:0]            head_sum;
  logic                                     vec_ready;
  pkt_summary_t                             vec_sum;
  logic         [          31:0]            vec_pc;
  grant_t                                   grant;
  grant_t                                   inject;
  dbg_req_t                                 dbg;
  irq_req_t     [MaxThreads-1:0]            irq_req;
  logic         [MaxThreads-1:0][     31:0] evb;
  logic         [MaxThreads-1:0][3:0][31:0] run_loop;
  pkt_t                                     r_pkt;

  // a queue head pop as eel_sched grants it, or an injected grant
  always_comb begin
    grant = inject;
    if (pop_valid) begin
      grant.head[pop_tid] = 1'b1;
      grant.tid = pop_tid;
    end
  end

  eel_fetch #(
      .NUM_THREADS(NumThreads)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .imem_req_o(imem_req),
      .imem_rsp_i(imem_rsp),
      .redirect_i(redirect),
      .loop_upd_i(loop_upd),
      .fetch_en_i(fetch_en),
      .sched_cfg_i(sched_cfg),
      .head_valid_o(head_valid),
      .head_sum_o(head_sum),
      .vec_ready_o(vec_ready),
      .vec_sum_o(vec_sum),
      .vec_pc_o(vec_pc),
      .grant_i(grant),
      .dbg_i(dbg),
      .irq_req_i(irq_req),
      .evb_i(evb),
      .run_i(run_loop),
      .r_pkt_o(r_pkt)
  );

  // R packet of every pop, against the summary that the scheduler saw and the
  // header of the reference walk
  typedef struct {
    logic [31:0] pc;
    logic [31:0] seq_pc;
    logic [31:0] next_pc;
    logic [1:0]  loop_end;
    logic [1:0]  loop_back;
    logic        fetch_err;
    logic        bad;
  } exp_t;

  exp_t         pop_exp;
  logic         pop_exp_on = 1'b0;
  exp_t         r_exp;
  logic         r_exp_on = 1'b0;
  int           r_thread;
  pkt_summary_t r_sum;
  logic         r_valid = 1'b0;
  int           r_errors = 0;

  always_ff @(posedge clk) begin
    r_valid  <= rst_n && (pop_valid || inject.vec);
    r_exp_on <= rst_n && (pop_valid || inject.vec) && pop_exp_on;
    r_exp    <= pop_exp;
    r_thread <= int'(grant.tid);
    if (pop_valid) r_sum <= head_sum[pop_tid];
    else if (inject.vec) r_sum <= vec_sum;
    if (r_valid && r_pkt.summary !== r_sum) begin
      r_errors++;
      $display("FAIL cycle %0d T%0d R packet summary differs from the head summary", cycle,
               r_thread);
    end
    if (r_exp_on && (r_pkt.header.pc !== r_exp.pc || r_pkt.header.seq_pc !== r_exp.seq_pc ||
                     r_pkt.header.next_pc !== r_exp.next_pc ||
                     r_pkt.header.loop_end !== r_exp.loop_end ||
                     r_pkt.header.loop_back !== r_exp.loop_back ||
                     r_pkt.header.fetch_err !== r_exp.fetch_err ||
                     (r_exp.bad && !r_pkt.header.illegal))) begin
      r_errors++;
      if (r_errors < 10) begin
        $display(
            "FAIL cycle %0d T%0d pc %h/%h seq %h/%h next %h/%h end %b/%b back %b/%b err %b/%b bad %b ill %b",
            cycle, r_thread, r_pkt.header.pc, r_exp.pc, r_pkt.header.seq_pc, r_exp.seq_pc,
            r_pkt.header.next_pc, r_exp.next_pc, r_pkt.header.loop_end, r_exp.loop_end,
            r_pkt.header.loop_back, r_exp.loop_back, r_pkt.header.fetch_err, r_exp.fetch_err,
            r_exp.bad, r_pkt.header.illegal);
      end
    end
  end

  always #5 clk = ~clk;

  logic      [          31:0] mem             [  MemWords];
  logic      [          31:0] starts          [         $];
  int                         retry_pct;
  logic      [MaxThreads-1:0] retry_mask = '1;
  int                         errors = 0;
  int                         popped = 0;
  int                         n_back = 0;
  int                         n_back_thread   [MaxThreads] = '{default: 0};
  int                         n_ferr = 0;
  int                         n_bad = 0;
  int                         n_upd = 0;
  int                         n_held = 0;
  int                         n_ignored = 0;
  int                         n_reload = 0;
  int                         n_stop = 0;
  int                         n_starve = 0;
  int                         n_copy_err      [MaxThreads][2] = '{default: '{default: 0}};
  int                         n_vec = 0;
  int                         cycle = 0;
  string                      test;

  // instruction memory, answers two cycles after each request
  imem_req_t                  req_d1;
  imem_req_t                  req_d2;
  logic                       retry_d2;
  logic                       inject_d1;
  logic                       inject_d2;
  int                         line_reqs       [MaxThreads]                 [logic [31:0]];

  // one ERROR injected per thread, on request number inject_nth of line inject_addr
  logic      [          31:0] inject_addr     [MaxThreads] = '{default: '0};
  int                         inject_nth      [MaxThreads] = '{default: 0};

  always_ff @(posedge clk) begin
    req_d1    <= rst_n ? imem_req : '0;
    req_d2    <= req_d1;
    retry_d2  <= retry_mask[req_d1.tid] && $urandom_range(99) < retry_pct;
    inject_d1 <= 1'b0;
    inject_d2 <= inject_d1;
    if (imem_req.valid && rst_n) begin
      line_reqs[imem_req.tid][imem_req.addr]++;
      inject_d1 <= imem_req.addr == inject_addr[imem_req.tid] &&
                   line_reqs[imem_req.tid][imem_req.addr] == inject_nth[imem_req.tid];
    end
  end

  always_comb begin
    imem_rsp = '0;
    if (req_d2.valid) begin
      imem_rsp.valid = 1'b1;
      if (inject_d2) begin
        // send the inverted line, so that a copy of ERROR data shows up as wrong packets
        imem_rsp.code = RSP_ERROR;
        for (int i = 0; i < 4; i++) imem_rsp.data[32*i+:32] = ~mem[req_d2.addr[31:2]+i];
      end else if (req_d2.addr >= ErrBase) begin
        imem_rsp.code = RSP_ERROR;
      end else if (retry_d2) begin
        imem_rsp.code = RSP_RETRY;
      end else begin
        imem_rsp.code = RSP_OK;
        for (int i = 0; i < 4; i++) imem_rsp.data[32*i+:32] = mem[req_d2.addr[31:2]+i];
      end
    end
  end

  // reference walk of each thread, packet by packet
  typedef struct {
    int          due;
    logic        level;
    logic [31:0] sa;
    logic [31:0] lc;
  } upd_t;

  logic [31:0] w_pc[MaxThreads];
  logic [31:0] w_sa[MaxThreads][2];
  logic [31:0] w_lc[MaxThreads][2];
  upd_t upd_q[MaxThreads][$];

  // the walk sees the injected ERROR from back edge number w_err_after until the
  // next redirect, because the window holds the failed line until then
  logic [31:0] w_err_line[MaxThreads] = '{default: '0};
  int w_err_after[MaxThreads] = '{default: 0};
  logic w_err_on[MaxThreads] = '{default: 1'b0};

  function automatic logic [31:0] near_start(logic [31:0] pc);
    int k;
    k = $urandom_range(starts.size() - 1);
    for (int i = 0; i < starts.size(); i++) begin
      if (starts[i] >= pc) begin
        k = i - int'($urandom_range(6));
        if (k < 0) k = 0;
        break;
      end
    end
    return starts[k];
  endfunction

  function automatic exp_t walk(int t);
    exp_t e;
    int n;
    logic [31:0] w;
    logic [31:0] last;
    logic dup;
    logic back0;
    logic back1;
    logic found;
    e.pc = w_pc[t];
    e.fetch_err = 1'b0;
    e.bad = 1'b0;
    n = 4;
    last = '0;
    for (int i = 0; i < 4; i++) begin
      if (e.pc + 32'(4 * i) >= ErrBase ||
          (w_err_on[t] && (e.pc + 32'(4 * i)) >> 4 == w_err_line[t] >> 4)) begin
        e.fetch_err = 1'b1;
        last = '0;
        n = i + 1;
        break;
      end
      last = mem[(e.pc>>2)+i];
      if (last[31:30] == 2'b11) e.bad = 1'b1;
      if (last[31:30] == 2'b10 || last[31:30] == 2'b00) begin
        n = i + 1;
        break;
      end
    end
    if (!e.fetch_err && n == 4 && last[31:30] == 2'b01) e.bad = 1'b1;
    if (e.fetch_err) e.bad = 1'b0;
    dup = !e.fetch_err && last[31:30] == 2'b00;
    e.loop_end = e.fetch_err ? 2'b00 : dup ? last[15:14] : last[29:28];
    e.seq_pc = e.pc + 32'(4 * n);

    // loop rules
    back0 = e.loop_end[0] && w_lc[t][0] > 1;
    back1 = 1'b0;
    if (e.loop_end[0]) w_lc[t][0] = back0 ? w_lc[t][0] - 1 : 0;
    if (!back0 && e.loop_end[1]) begin
      back1 = w_lc[t][1] > 1;
      w_lc[t][1] = back1 ? w_lc[t][1] - 1 : 0;
    end
    e.loop_back = {back1, back0};
    e.next_pc = back0 ? w_sa[t][0] : back1 ? w_sa[t][1] : e.seq_pc;
    if (e.loop_back != 2'b00 && w_err_after[t] > 0) begin
      w_err_after[t]--;
      w_err_on[t] = w_err_after[t] == 0;
    end

    // loop register writers
    found = 1'b0;
    for (int i = 0; i < n && !e.fetch_err && !found; i++) begin
      w = mem[(e.pc>>2)+i];
      if (w[31:30] != 2'b00 && w[27:26] == 2'b10) begin
        found = 1'b1;
        if (w[25:22] == 4'd5) begin
          w_sa[t][w[21]] = e.pc + {{20{w[19]}}, w[19:10], 2'b00};
          if (!w[20]) begin
            w_lc[t][w[21]] = {22'd0, w[9:0]};
          end else begin
            w_lc[t][w[21]] = $urandom_range(6);
            upd_q[t].push_back('{cycle + 3 + $urandom_range(3), w[21], w_sa[t][w[21]],
                               w_lc[t][w[21]]});
          end
        end else if (w[25:22] == 4'd9 && w[21:19] == 3'd0) begin
          if (w[17]) w_lc[t][w[18]] = $urandom_range(6);
          else w_sa[t][w[18]] = near_start(e.pc);
          upd_q[t].push_back('{cycle + 3 + $urandom_range(3), w[18], w_sa[t][w[18]], w_lc[t][w[18]]
                             });
        end
      end
    end
    w_pc[t] = {e.next_pc[31:2], 2'b00};
    return e;
  endfunction

  // program image
  function automatic logic [29:0] body();
    logic [29:0] b;
    b = 30'($urandom());
    if (b[27:26] == 2'b10) b[27:26] = 2'b11;
    return b;
  endfunction

  // one-word loop packet of a random level, its start up to 24 words back
  function automatic logic [31:0] loop_word(logic reg_count, int unsigned max_count);
    return {
      2'b10,
      2'b00,
      2'b10,
      4'd5,
      1'($urandom),
      reg_count,
      10'(-$urandom_range(24)),
      10'($urandom_range(max_count))
    };
  endfunction

  task automatic gen_image();
    int a;
    int n;
    int r;
    starts.delete();
    while (a < MemWords - 8) begin
      starts.push_back(32'(4 * a));
      r = $urandom_range(99);
      if (r < 4) begin
        mem[a] = loop_word(1'b0, 5);
        a += 1;
      end else if (r < 6) begin
        mem[a] = loop_word(1'b1, 31);
        a += 1;
      end else if (r < 9) begin
        mem[a]   = {2'b01, body()};
        mem[a+1] = {2'b10, 2'b00, 2'b10, 4'd9, 3'd0, 2'($urandom), 17'($urandom)};
        a += 2;
      end else if (r < 11) begin
        n = $urandom_range(1, 4);
        for (int i = 0; i < n; i++) mem[a+i] = {(i == n - 1) ? 2'b10 : 2'b01, body()};
        mem[a+$urandom_range(n-1)][31:30] = 2'b11;
        a += n;
      end else if (r < 13) begin
        for (int i = 0; i < 4; i++) mem[a+i] = {2'b01, body()};
        a += 4;
      end else begin
        n = $urandom_range(1, 4);
        for (int i = 0; i < n; i++) mem[a+i] = {2'b01, body()};
        r = $urandom_range(99);
        if ($urandom_range(2) == 0) begin
          mem[a+n-1][31:30] = 2'b00;
          mem[a+n-1][15:14] = (r < 10) ? 2'b01 : (r < 15) ? 2'b10 : (r < 17) ? 2'b11 : 2'b00;
        end else begin
          mem[a+n-1][31:30] = 2'b10;
          mem[a+n-1][29:28] = (r < 10) ? 2'b01 : (r < 15) ? 2'b10 : (r < 17) ? 2'b11 : 2'b00;
        end
        a += n;
      end
    end
    for (int i = a; i < MemWords; i++) mem[i] = {2'b10, 30'd0};
  endtask

  // packet of n words at byte address a, loop-end marks on its last word
  task automatic put_packet(int a, int n, logic [1:0] marks);
    for (int i = 0; i < n; i++) begin
      mem[a/4+i] = {(i == n - 1) ? 2'b10 : 2'b01, 2'b00, 2'b00, body() [25:0]};
    end
    mem[a/4+n-1][29:28] = marks;
  endtask

  // k_fir shape: 16 packets of four words from a+4, each across two lines, and a
  // two-word loop-end packet, so the body covers 17 lines
  task automatic put_long_body(int a, int packets, logic [1:0] marks);
    for (int i = 0; i < packets - 1; i++) put_packet(a + 16 * i, 4, 2'b00);
    put_packet(a + 16 * (packets - 1), 2, marks);
  endtask

  task automatic do_redirect(int t, logic [31:0] pc, logic [31:0] sa0, logic [31:0] lc0,
                             logic [31:0] sa1, logic [31:0] lc1);
    redirect.valid = 1'b1;
    redirect.tid = tid_t'(t);
    redirect.pc = pc;
    redirect.sa0 = sa0;
    redirect.lc0 = lc0;
    redirect.sa1 = sa1;
    redirect.lc1 = lc1;
    w_pc[t] = pc;
    w_sa[t][0] = sa0;
    w_lc[t][0] = lc0;
    w_sa[t][1] = sa1;
    w_lc[t][1] = lc1;
    w_err_on[t] = 1'b0;
    upd_q[t].delete();
  endtask

  // the packet is checked in R, one cycle after its pop
  task automatic check_pop(int t);
    exp_t e;
    e = walk(t);
    popped++;
    if (e.loop_back != 2'b00) begin
      n_back++;
      n_back_thread[t]++;
    end
    if (e.fetch_err) n_ferr++;
    if (e.bad) n_bad++;
    pop_exp = e;
    pop_exp_on = 1'b1;
  endtask

  // The vector packet is walked from its own address without loop prediction,
  // and the thread goes on behind it with the loop state of run_loop.
  task automatic check_vec(int t);
    exp_t e;
    if (vec_pc !== {evb[t][31:7], 7'h60}) begin
      errors++;
      $display("FAIL cycle %0d vector packet at %h for EVB %h", cycle, vec_pc, evb[t]);
    end
    w_pc[t] = vec_pc;
    w_lc[t] = '{default: '0};
    e = walk(t);
    n_vec++;
    pop_exp = e;
    pop_exp_on = 1'b1;
    w_sa[t][0] = run_loop[t][0];
    w_lc[t][0] = run_loop[t][1];
    w_sa[t][1] = run_loop[t][2];
    w_lc[t][1] = run_loop[t][3];
    w_err_on[t] = 1'b0;
    upd_q[t].delete();
  endtask

  // one cycle of stimulus: redirects, loop updates and pops
  task automatic drive(int pop_pct, int redirect_per_mille, logic [MaxThreads-1:0] pop_mask);
    int t;
    logic [MaxThreads-1:0] busy;
    redirect = '0;
    loop_upd = '0;
    pop_valid = 1'b0;
    busy = '0;

    if ($urandom_range(999) < redirect_per_mille) begin
      t = $urandom_range(NumThreads - 1);
      do_redirect(t, starts[$urandom_range(starts.size()-1)], starts[$urandom_range(starts.size()-1
                  )], $urandom_range(4), starts[$urandom_range(starts.size()-1)], $urandom_range(3
                  ));
      w_sa[t][0] = near_start(w_pc[t]);
      redirect.sa0 = w_sa[t][0];
      busy[t] = 1'b1;
    end

    for (int i = 0; i < NumThreads; i++) begin
      if (!busy[i] && upd_q[i].size() != 0 && upd_q[i][0].due <= cycle && !loop_upd.valid) begin
        loop_upd.valid = 1'b1;
        n_upd++;
        loop_upd.tid = tid_t'(i);
        loop_upd.level = upd_q[i][0].level;
        loop_upd.sa = upd_q[i][0].sa;
        loop_upd.lc = upd_q[i][0].lc;
        void'(upd_q[i].pop_front());
      end
    end

    // now and then the reserved thread takes its packet from the vector buffer
    inject = '0;
    t = int'(sched_cfg.resv_tid);
    if (sched_cfg.resv_en && vec_ready && !busy[t] && pop_mask[t] && $urandom_range(99) < 3) begin
      inject.vec = 1'b1;
      inject.tid = tid_t'(t);
      check_vec(t);
    end

    t = $urandom_range(NumThreads - 1);
    for (int i = 0; i < NumThreads; i++) begin
      int u;
      u = (t + i) % NumThreads;
      if (!pop_valid && !inject.vec && pop_mask[u] && head_valid[u] &&
          $urandom_range(99) < pop_pct) begin
        pop_valid = 1'b1;
        pop_tid   = tid_t'(u);
        if (!busy[u]) check_pop(u);
      end
    end
  endtask

  // internal events, counted to show that the random test reaches them
  for (genvar t = 0; t < NumThreads; t++) begin : g_count
    always_ff @(posedge clk) begin
      if (u_dut.g_thread[t].g_on.u_thread.complete && u_dut.g_thread[t].g_on.u_thread.hold)
        n_held++;
      if (u_dut.g_thread[t].g_on.u_thread.ign_q != '0) n_ignored++;
      if (u_dut.g_thread[t].g_on.u_thread.reload) n_reload++;
      if (u_dut.g_thread[t].g_on.u_thread.stop_on) n_stop++;
      if (u_dut.g_thread[t].g_on.u_thread.stop_starve) n_starve++;
      for (int j = 0; j < 2; j++) begin
        if (u_dut.g_thread[t].g_on.u_thread.cap_q[j] &&
            u_dut.g_thread[t].g_on.u_thread.rsp_valid_i &&
            u_dut.g_thread[t].g_on.u_thread.rsp_code_i == RSP_ERROR &&
            u_dut.g_thread[t].g_on.u_thread.rsp_slot_i ==
            2'(u_dut.g_thread[t].g_on.u_thread.cap_slot_q + 2'(j)) &&
            !u_dut.g_thread[t].g_on.u_thread.flush_o && fetch_en[t])
          n_copy_err[t][j]++;
      end
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
    pop_exp_on = 1'b0;
    cycle++;
  endtask

  task automatic step_until_vec_ready();
    for (int waited = 0; !vec_ready && waited < 50; waited++) step();
  endtask

  initial begin
    int cycles;
    int seed;
    int count;
    clk = 1'b0;
    rst_n = 1'b0;
    redirect = '0;
    loop_upd = '0;
    pop_valid = 1'b0;
    pop_tid = '0;
    fetch_en = '0;
    sched_cfg = '0;
    evb = '0;
    run_loop = '0;
    inject = '0;
    dbg = '0;
    irq_req = '0;
    retry_pct = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("iretry=%d", retry_pct)) retry_pct = 10;
    void'($urandom(seed));
    gen_image();
    for (int t = 0; t < MaxThreads; t++) begin
      w_pc[t] = '0;
      w_sa[t] = '{default: '0};
      w_lc[t] = '{default: '0};
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (test == "random") begin
      // four threads, random pops, retries, redirects and loop state
      sched_cfg.resv_en = 1'b1;
      sched_cfg.resv_tid = 2'd2;
      fetch_en = 4'b1111;
      for (int t = 0; t < NumThreads; t++) begin
        do_redirect(t, starts[t*100], starts[t*100], 3, starts[t*100+1], 2);
        step();
      end
      redirect = '0;
      for (int c = 0; c < cycles; c++) begin
        if (c % 5000 == 2500) fetch_en[1] = 1'b0;
        if (c % 5000 == 3500) fetch_en[1] = 1'b1;
        drive(40, 8, 4'b1111);
        step();
      end

    end else if (test == "loop") begin
      // loop 0 bodies inside one line and across two lines, served without refetch
      retry_pct = 0;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, 2'b00, body() [25:0]};
      mem[0]   = {2'b01, 2'b00, 2'b00, body() [25:0]};
      mem[2]   = {2'b10, 2'b01, 2'b00, body() [25:0]};
      mem[6]   = {2'b01, 2'b00, 2'b00, body() [25:0]};
      mem[7]   = {2'b01, 2'b00, 2'b00, body() [25:0]};
      mem[9]   = {2'b10, 2'b01, 2'b00, body() [25:0]};
      starts   = '{32'h0};
      fetch_en = 4'b0001;
      do_redirect(0, 32'h0, 32'h0, 40, 32'h0, 0);
      step();
      redirect = '0;
      for (int c = 0; c < 300; c++) begin
        drive(100, 0, 4'b0001);
        step();
      end
      count = popped;
      $display("loop in one line: %0d packets, line 0 requested %0d times", popped,
               line_reqs[0][32'h0]);
      if (popped < 80 || line_reqs[0][32'h0] > 1) begin
        errors++;
        $display("FAIL one-line loop refetched");
      end

      line_reqs[0].delete();
      pop_valid = 1'b0;
      do_redirect(0, 32'h18, 32'h18, 30, 32'h0, 0);
      step();
      redirect = '0;
      for (int c = 0; c < 300; c++) begin
        drive(100, 0, 4'b0001);
        step();
      end
      $display("loop over two lines: %0d packets, lines requested %0d and %0d times",
               popped - count, line_reqs[0][32'h10], line_reqs[0][32'h20]);
      if (popped - count < 60 || line_reqs[0][32'h10] > 1 || line_reqs[0][32'h20] > 1) begin
        errors++;
        $display("FAIL two-line loop refetched");
      end

    end else if (test == "turns") begin
      // interleaved turns, every thread in a loop of three lines that is fetched again
      retry_pct = 0;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, 2'b00, body() [25:0]};
      mem[11][29:28] = 2'b01;
      starts = '{32'h0};
      fetch_en = 4'b1111;
      for (int t = 0; t < NumThreads; t++) begin
        do_redirect(t, 32'h0, 32'h0, 1000, 32'h0, 0);
        step();
      end
      redirect = '0;
      count = 0;
      for (int c = 0; c < 2000; c++) begin
        int t;
        t = cycle % NumThreads;
        pop_valid = 1'b0;
        if (head_valid[t]) begin
          pop_valid = 1'b1;
          pop_tid   = tid_t'(t);
          check_pop(t);
        end else if (c > 100) begin
          count++;
        end
        step();
      end
      $display("turns: %0d packets, %0d turns missed after warm-up", popped, count);
      if (count != 0) begin
        errors++;
        $display("FAIL interleaved turns missed");
      end

    end else if (test == "longloop") begin
      // four interleaved threads, each in a 17-line loop body that the port can
      // only just carry, and every thread must pop in every own turn
      int missed [MaxThreads];
      int passes;
      retry_pct = 0;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, 2'b00, body() [25:0]};
      for (int t = 0; t < NumThreads; t++) put_long_body(32'h1000 * t + 32'h154, 17, 2'b01);
      starts   = '{32'h0};
      fetch_en = 4'b1111;
      passes   = 40;
      for (int t = 0; t < NumThreads; t++) begin
        do_redirect(t, 32'h1000 * t + 32'h154, 32'h1000 * t + 32'h154, passes, 32'h0, 0);
        step();
      end
      redirect = '0;
      missed   = '{default: 0};
      for (int c = 0; c < 17 * 4 * passes + 200; c++) begin
        int t;
        t = cycle % NumThreads;
        pop_valid = 1'b0;
        if (head_valid[t]) begin
          pop_valid = 1'b1;
          pop_tid   = tid_t'(t);
          check_pop(t);
        end else if (c > 100) begin
          missed[t]++;
        end
        step();
      end
      for (int t = 0; t < NumThreads; t++) begin
        $display(
            "longloop: T%0d %0d turns missed, start line requested %0d times, line after the end %0d times",
            t, missed[t], line_reqs[t][32'h1000*t+32'h150], line_reqs[t][32'h1000*t+32'h260]);
        count = missed[t];
        if (count != 0 || line_reqs[t][32'h1000*t+32'h150] > 2 ||
            line_reqs[t][32'h1000*t+32'h260] > 2) begin
          errors++;
          $display("FAIL longloop thread %0d", t);
        end
      end
      if (n_back < NumThreads * (passes - 1)) begin
        errors++;
        $display("FAIL longloop took %0d back edges", n_back);
      end

    end else if (test == "resv") begin
      // reserved thread 0 pops only in its own turn, in nested loops whose starts
      // are in different lines, while threads 1 to 3 take every other cycle and
      // see 30% fetch retries
      int missed;
      int other;
      retry_pct  = 30;
      retry_mask = 4'b1110;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, 2'b00, body() [25:0]};
      mem[32'h11c/4] = {2'b01, 2'b00, 2'b10, 4'd5, 1'b0, 1'b0, 10'd2, 10'd6};
      put_packet(32'h120, 1, 2'b00);
      put_long_body(32'h124, 8, 2'b01);
      put_packet(32'h1a4, 2, 2'b10);
      for (int t = 1; t < NumThreads; t++) put_long_body(32'h1000 * t + 32'h154, 17, 2'b01);
      starts = '{32'h0};
      sched_cfg.resv_en = 1'b1;
      sched_cfg.resv_tid = 2'd0;
      fetch_en = 4'b1111;
      do_redirect(0, 32'h11c, 32'h0, 0, 32'h11c, 40);
      step();
      for (int t = 1; t < NumThreads; t++) begin
        do_redirect(t, 32'h1000 * t + 32'h154, 32'h1000 * t + 32'h154, 1000, 32'h0, 0);
        step();
      end
      redirect = '0;
      missed = 0;
      other = 1;
      for (int c = 0; c < 3000; c++) begin
        pop_valid = 1'b0;
        if (cycle % NumThreads == 0) begin
          if (head_valid[0]) begin
            pop_valid = 1'b1;
            pop_tid   = 2'd0;
            check_pop(0);
          end else if (c > 100) begin
            missed++;
          end
        end else begin
          for (int i = 0; i < NumThreads - 1; i++) begin
            int u;
            u = 1 + (other + i - 1) % (NumThreads - 1);
            if (!pop_valid && head_valid[u]) begin
              pop_valid = 1'b1;
              pop_tid   = tid_t'(u);
              check_pop(u);
              other = u % (NumThreads - 1) + 1;
            end
          end
        end
        step();
      end
      $display("resv: %0d packets, reserved thread missed %0d turns in %0d loop backs", popped,
               missed, n_back_thread[0]);
      if (missed != 0 || n_back_thread[0] < 80) begin
        errors++;
        $display("FAIL reserved thread missed turns");
      end

    end else if (test == "looperr") begin
      // the refetch of the loop start lines at the first back edge is answered ERROR,
      // on the start line in thread 0 and on the line after it in thread 1, and the
      // fault is followed by a redirect to its packet with the loop state of the walk
      logic [31:0] loop_start[2];
      logic [31:0] fault_pc  [2];
      int          faults    [2];
      int          since     [2];
      int          next;
      retry_pct = 0;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, 2'b00, body() [25:0]};
      loop_start = '{32'h200, 32'h400};
      fault_pc = '{32'h200, 32'h410};
      mem[32'h22c/4][29:28] = 2'b01;
      mem[32'h43c/4][29:28] = 2'b10;
      starts = '{32'h0};
      fetch_en = 4'b0011;
      do_redirect(0, loop_start[0], loop_start[0], 6, 32'h0, 0);
      step();
      do_redirect(1, loop_start[1], 32'h0, 0, loop_start[1], 6);
      step();
      redirect = '0;
      for (int t = 0; t < 2; t++) begin
        inject_addr[t] = {fault_pc[t][31:4], 4'd0};
        inject_nth[t]  = 2;
        w_err_line[t]  = fault_pc[t];
        w_err_after[t] = 1;
      end
      faults = '{0, 0};
      since  = '{-1, -1};
      next   = 0;

      for (int c = 0; c < 800; c++) begin
        redirect  = '0;
        pop_valid = 1'b0;

        // exception entry five cycles after the faulting packet left
        for (int t = 0; t < 2; t++) begin
          if (since[t] >= 0) since[t]++;
          if (since[t] >= 5 && !redirect.valid) begin
            do_redirect(t, fault_pc[t], w_sa[t][0], w_lc[t][0], w_sa[t][1], w_lc[t][1]);
            since[t] = -1;
          end
        end

        for (int i = 0; i < 2; i++) begin
          int t;
          t = (next + i) % 2;
          if (!pop_valid && head_valid[t] && !(redirect.valid && redirect.tid == tid_t'(t))) begin
            pop_valid = 1'b1;
            pop_tid   = tid_t'(t);
            next      = 1 - t;
            // packets behind the fault are popped but never reach W
            if (since[t] < 0) begin
              if (u_dut.head_q[t].header.fetch_err) begin
                faults[t]++;
                if (u_dut.head_q[t].header.pc !== fault_pc[t]) begin
                  errors++;
                  $display("FAIL looperr T%0d fetch error at %h, expected %h", t,
                           u_dut.head_q[t].header.pc, fault_pc[t]);
                end
                since[t] = 0;
              end
              check_pop(t);
            end
          end
        end
        step();
      end

      for (int t = 0; t < 2; t++) begin
        $display(
            "looperr: T%0d %0d fetch error, copy of line %0d answered ERROR %0d times, lines %h and %h requested %0d and %0d times, LC %0d",
            t, faults[t], t, n_copy_err[t][t], loop_start[t], loop_start[t] + 32'h10,
            line_reqs[t][loop_start[t]], line_reqs[t][loop_start[t]+32'h10], w_lc[t][t]);
        if (faults[t] != 1 || n_copy_err[t][t] != 1 || n_copy_err[t][1-t] != 0) begin
          errors++;
          $display("FAIL looperr T%0d fetch error not seen exactly once on the copy", t);
        end
        if (w_lc[t][t] != 0) begin
          errors++;
          $display("FAIL looperr T%0d loop did not run out", t);
        end
      end

      // after the failed copy the loop must build a new one, not refetch at every back edge
      if (line_reqs[0][32'h200] > 4 || line_reqs[1][32'h400] > 2 || line_reqs[1][32'h410] > 4) begin
        errors++;
        $display("FAIL looperr loop start copy not rebuilt");
      end

    end else if (test == "inject") begin
      // the grants other than a queue head: the memop write pass, the debug and
      // entry micro-ops and the vector packet, with the vector buffer following
      // changes of EVB and of the reserved thread
      uop_t         first;
      pkt_summary_t sum;
      int           waited;
      retry_pct = 0;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, 2'b00, body() [25:0]};
      mem[32'h100/4] = {2'b10, 2'b00, 2'b01, 2'b11, 2'd1, 2'd2, 1'b0, 5'd5, 6'd3, 5'd7, 3'd0};
      put_packet(32'h460, 2, 2'b00);
      starts = '{32'h0};
      sched_cfg.resv_en = 1'b1;
      sched_cfg.resv_tid = 2'd0;
      evb[0] = 32'h400;
      evb[1] = 32'ha00;
      fetch_en = 4'b0011;
      do_redirect(0, 32'h100, 32'h0, 0, 32'h0, 0);
      step();
      do_redirect(1, 32'h200, 32'h0, 0, 32'h0, 0);
      step();
      redirect = '0;

      // memop first pass, then three cycles of thread 1, then the write pass
      waited = 0;
      while (!(head_valid[0] && vec_ready) && waited < 50) begin
        step();
        waited++;
      end
      if (vec_pc !== 32'h460 || vec_sum.has_mem) begin
        errors++;
        $display("FAIL inject vector packet at %h, expected 460", vec_pc);
      end
      pop_valid = 1'b1;
      pop_tid   = 2'd0;
      check_pop(0);
      step();
      pop_valid = 1'b0;
      first = r_pkt.uop[SlotD1];
      if (!first.mem.memop || !r_pkt.summary.has_memop) begin
        errors++;
        $display("FAIL inject first pass is no memop");
      end
      for (int c = 0; c < 3; c++) begin
        pop_valid = head_valid[1];
        pop_tid   = 2'd1;
        if (pop_valid) check_pop(1);
        step();
      end
      pop_valid = 1'b0;
      inject = '0;
      inject.write = 1'b1;
      inject.tid = 2'd0;
      step();
      inject = '0;
      if (!r_pkt.header.mwr || r_pkt.uop[SlotD1] !== first || r_pkt.uop[SlotD0].cls != UC_NOP ||
          r_pkt.summary != '0) begin
        errors++;
        $display("FAIL inject write pass mwr %b memop %b", r_pkt.header.mwr,
                 r_pkt.uop[SlotD1].mem.memop);
      end

      // debug write of R7, debug read of M1 and an entry micro-op on line 19
      dbg = '{valid: 1'b1, tid: 2'd3, write: 1'b1, cr: 1'b0, num: 5'd7, data: 32'hdead_beef};
      inject.dbg = 1'b1;
      inject.tid = 2'd3;
      step();
      if (!r_pkt.header.dbg || r_pkt.uop[0].cls != UC_ALU || r_pkt.uop[0].op != 6'(ALU_MOVI) ||
          r_pkt.uop[0].imm !== 32'hdead_beef || r_pkt.uop[0].d.id != 6'd7 ||
          r_pkt.summary !== dbg_summary(1'b1, 1'b0, 5'd7)) begin
        errors++;
        $display("FAIL inject debug write");
      end
      dbg = '{valid: 1'b1, tid: 2'd3, write: 1'b0, cr: 1'b1, num: 5'(CR_M1), data: 32'h0};
      step();
      sum = '0;
      sum.rd_mask[IdM1] = 1'b1;
      sum.cr_rd = 1'b1;
      sum.has_flow = 1'b1;
      if (!r_pkt.header.dbg || r_pkt.uop[0].fl.op != FL_TFRRC || r_pkt.uop[0].a.id != IdM1 ||
          !r_pkt.uop[0].a.en || r_pkt.summary !== sum) begin
        errors++;
        $display("FAIL inject debug read of M1");
      end
      dbg = '0;
      irq_req[1] = '{valid: 1'b1, line: 5'd19};
      inject = '0;
      inject.irq = 1'b1;
      inject.tid = 2'd1;
      step();
      inject = '0;
      irq_req = '0;
      if (!r_pkt.header.irq || r_pkt.header.dbg || r_pkt.uop[0].imm[4:0] != 5'd19 ||
          r_pkt.summary != '0) begin
        errors++;
        $display("FAIL inject entry micro-op");
      end

      // vector packet, then thread 0 goes on behind it
      step_until_vec_ready();
      inject.vec = 1'b1;
      inject.tid = 2'd0;
      step();
      inject = '0;
      if (r_pkt.header.pc !== 32'h460 || r_pkt.header.seq_pc !== 32'h468 ||
          r_pkt.header.next_pc !== 32'h468 || head_valid[0] || vec_ready) begin
        errors++;
        $display("FAIL inject vector packet pc %h seq %h next %h head %b ready %b",
                 r_pkt.header.pc, r_pkt.header.seq_pc, r_pkt.header.next_pc, head_valid[0],
                 vec_ready);
      end
      w_pc[0] = 32'h468;
      w_sa[0] = '{default: '0};
      w_lc[0] = '{default: '0};
      upd_q[0].delete();
      waited = 0;
      while (!head_valid[0] && waited < 50) begin
        step();
        waited++;
      end
      pop_valid = 1'b1;
      pop_tid   = 2'd0;
      check_pop(0);
      step();
      pop_valid = 1'b0;
      step();

      // The ready flag may still describe the old vector in the first cycle
      // after a change, never in the second.
      for (int k = 0; k < 2; k++) begin
        logic [31:0] want;
        step_until_vec_ready();
        if (k == 0) evb[0] = 32'h800;
        else sched_cfg.resv_tid = 2'd1;
        want = k == 0 ? 32'h860 : 32'ha60;
        step();
        step();
        if (vec_ready) begin
          errors++;
          $display("FAIL inject vector buffer ready two cycles after a change");
        end
        step_until_vec_ready();
        if (vec_pc !== want || !vec_ready) begin
          errors++;
          $display("FAIL inject vector buffer at %h, expected %h", vec_pc, want);
        end
      end
      $display("inject: write pass, debug and entry micro-ops and vector packets checked");

    end else if (test == "rate") begin
      // one thread popping whenever it can, one-word packets
      retry_pct = 0;
      for (int i = 0; i < MemWords; i++) mem[i] = {2'b10, 2'b00, body() [27:0]};
      starts   = '{32'h0};
      fetch_en = 4'b0001;
      do_redirect(0, 32'h0, 32'h0, 0, 32'h0, 0);
      step();
      redirect = '0;
      repeat (20) begin
        drive(100, 0, 4'b0001);
        step();
      end
      count = popped;
      for (int c = 0; c < 1000; c++) begin
        drive(100, 0, 4'b0001);
        step();
      end
      $display("rate: %0d packets in 1000 cycles", popped - count);
      if (popped - count < 600) begin
        errors++;
        $display("FAIL rate below 0.6 packets per cycle");
      end
    end

    $display(
        "events: loop backs %0d, fetch errors %0d, parse faults %0d, loop updates %0d, held %0d thread-cycles, ignoring %0d thread-cycles",
        n_back, n_ferr, n_bad, n_upd, n_held, n_ignored);
    $display(
        "loop lines: %0d back edges from the buffer, %0d thread-cycles stopped at the loop end, %0d released",
        n_reload, n_stop, n_starve);
    $display("vector packets: %0d", n_vec);
    if (test == "random" && n_vec == 0) begin
      errors++;
      $display("FAIL no vector packet taken");
    end
    errors += r_errors;
    if (errors == 0 && popped > 0)
      $display("PASS fetch test=%s seed=%0d packets=%0d", test, seed, popped);
    else $display("FAIL fetch test=%s seed=%0d errors=%0d packets=%0d", test, seed, errors, popped);
    $finish;
  end

endmodule
