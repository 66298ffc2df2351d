module tb_sched
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
);

  localparam int unsigned Cycles = 200000;

  typedef struct {
    tid_t tid;
    int   issued;
    int   removed;
    logic wake;
    bit   first;
    bit   mwr;
    bit   dbg;
    bit   closed;
    pkt_summary_t summary;
    logic [NumPorts-1:0]       access;
    logic [NumPorts-1:0][31:0] addr;
    mem_size_e [NumPorts-1:0]  size;
    bit   lock_sent;
    bit   replay;
    bit   marked;
    bit   met;
    bank_mask_t closing;
    bank_mask_t same;
    bit   behind;
  } flight_t;

  // requests of the packet in E2 as the bank queue sees them
  typedef struct {
    bit         valid;
    tid_t       tid;
    bit         closed;
    bit         replay;
    bank_mask_t met;
    bank_mask_t sent;
    bank_mask_t closed_banks;
  } e2_event_t;

  typedef logic [MaxThreads-1:0] thread_vec_t;

  logic                           clk;
  logic                           rst_n;

  logic          [MaxThreads-1:0] head_valid;
  pkt_summary_t  [MaxThreads-1:0] head_sum;
  logic                           vec_ready;
  pkt_summary_t                   vec_sum;
  grant_t                         grant;
  pipe_t                          pipe;
  redirect_t                      redirect;
  wdec_t                          wdec;
  logic          [MaxThreads-1:0] wake;
  dmem_req_t     [NumPorts-1:0]   dmem_req;
  bank_mask_t                     closed_banks;
  logic          [NumPorts-1:0]   lock_closed;
  run_ctl_t                       run_ctl;
  sched_cfg_t                     sched_cfg;
  thread_state_e [MaxThreads-1:0] state;
  logic          [MaxThreads-1:0] fetch_en;
  kill_t                          abandon;
  logic                           perf_issue;
  tid_t                           perf_issue_tid;
  logic                           perf_empty;

  irq_req_t      [MaxThreads-1:0] irq_req;
  logic          [MaxThreads-1:0] irq_next;
  logic          [MaxThreads-1:0] irq_ie;
  vec_issue_t                     vec_issue;
  irq_req_t      [MaxThreads-1:0] irq_park;
  irq_req_t      [MaxThreads-1:0] irq_taken;
  dbg_req_t                       dbg;

  eel_sched #(
    .NUM_THREADS(NUM_THREADS)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .head_valid_i    (head_valid),
    .head_sum_i      (head_sum),
    .vec_ready_i     (vec_ready),
    .vec_sum_i       (vec_sum),
    .grant_o         (grant),
    .pipe_o          (pipe),
    .redirect_i      (redirect),
    .wdec_i          (wdec),
    .wake_i          (wake),
    .dmem_req_i      (dmem_req),
    .closed_banks_o  (closed_banks),
    .lock_closed_i   (lock_closed),
    .run_ctl_i       (run_ctl),
    .sched_cfg_i     (sched_cfg),
    .state_o         (state),
    .fetch_en_o      (fetch_en),
    .abandon_o       (abandon),
    .perf_issue_o    (perf_issue),
    .perf_issue_tid_o(perf_issue_tid),
    .perf_empty_o    (perf_empty),
    .irq_req_i       (irq_req),
    .irq_next_i      (irq_next),
    .irq_ie_i        (irq_ie),
    .vec_issue_o     (vec_issue),
    .irq_req_o       (irq_taken),
    .irq_park_o      (irq_park),
    .dbg_i           (dbg)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus knobs, changed per phase
  int unsigned   head_pct;
  int unsigned   hazard_regs;
  int unsigned   redirect_pct;
  int unsigned   park_pct;
  int unsigned   exc_pct;
  int unsigned   wake_pct;
  int unsigned   halt_pct;
  int unsigned   cfg_pct;
  int unsigned   memop_pct;
  int unsigned   dbg_pct;

  // reference model state
  int            cycle;
  tid_t          turn;
  tid_t          last_steal;
  thread_state_e model_state   [MaxThreads];
  bit            halt_pending  [MaxThreads];
  bit            stepping      [MaxThreads];
  bit            woken         [MaxThreads];
  bit            replay        [MaxThreads];
  bit            after_write   [MaxThreads];
  flight_t       flight        [$];
  bit            redirect_due  [MaxThreads];
  bit            head_gone     [MaxThreads];
  sched_cfg_t    prev_cfg;
  bit            dbg_sent;
  bit            dbg_done;
  bank_mask_t    closed_prev;
  bit            ring_valid    [4];
  tid_t          ring_tid      [4];
  logic [2:0]    ring_bank     [4];

  // bank queue
  // A thread is in the queue while wait_banks is not empty and its wait is
  // live. Ages come from a join count, so a lower wait_since is further ahead.
  bank_mask_t    wait_banks    [MaxThreads];
  int            wait_since    [MaxThreads];
  bit            wait_parked   [MaxThreads];
  bit            wait_by_close [MaxThreads];
  thread_vec_t   wait_owners   [MaxThreads];
  int            wait_lock_at  [MaxThreads][MaxThreads];
  int            wait_joins;

  // results
  int            errors;
  int            issued        [MaxThreads];
  int            steals;
  int            parks;
  int            abandons;
  int            waits;
  int            steps_done;
  int            hazard_stalls;
  int            memop_holds;
  int            early_wake_holds;
  int            after_write_holds;
  int            write_issues;
  int            write_removed;
  int            write_redirected;
  int            lock_read_gated;
  int            lock_read_closed;
  int            random_closed_behind;
  int            random_closed_same;
  int            decision_cycle_issues;
  int            dbg_ops;
  int            dbg_redirected;
  int            resv_eligible;
  int            resv_wait;
  int            resv_worst;
  int            resv_issues;

  function automatic int unsigned chance(int unsigned pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  function automatic reg_mask_t random_regs(int unsigned count);
    reg_mask_t mask;
    mask = '0;
    for (int i = 0; i < count; i++) begin
      if (chance(15) != 0) begin
        mask[NumRegIds-1-$urandom_range(3)] = 1'b1;
      end else begin
        mask[$urandom_range(hazard_regs-1)] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic pkt_summary_t random_summary();
    pkt_summary_t summary;
    summary           = '0;
    summary.rd_mask   = random_regs($urandom_range(3));
    summary.wr_short  = random_regs($urandom_range(2));
    summary.wr_long   = chance(40) != 0 ? random_regs($urandom_range(1, 2)) : '0;
    summary.prd_mask  = chance(30) != 0 ? 4'($urandom()) : '0;
    summary.pwr_short = chance(30) != 0 ? 4'($urandom()) : '0;
    summary.pwr_long  = chance(15) != 0 ? 4'($urandom()) : '0;
    summary.usr_rd    = chance(10) != 0;
    summary.usr_wr    = chance(10) != 0;
    summary.hist_rd   = chance(5) != 0;
    summary.hist_wr   = chance(5) != 0;
    summary.cr_rd     = chance(5) != 0;
    summary.cr_wr     = chance(5) != 0;
    summary.has_mem   = chance(40) != 0;
    summary.has_store = summary.has_mem && chance(40) != 0;
    summary.has_memop = summary.has_mem && !summary.has_store && chance(memop_pct) != 0;
    summary.has_flow  = chance(20) != 0;
    summary.flow_slot = 2'($urandom());
    summary.is_wait   = chance(2) != 0;
    summary.is_trap   = chance(2) != 0;
    return summary;
  endfunction

  // write micro-op of a memop packet: no scoreboard masks
  function automatic pkt_summary_t write_of(pkt_summary_t first);
    pkt_summary_t summary;
    summary         = '0;
    summary.is_wait = first.is_wait;
    return summary;
  endfunction

  // TCM address of a random access, mostly in banks 0 to 3
  // Bank 7 makes an unaligned doubleword wrap to bank 0. A memop stays in
  // banks 0 and 1 so that its locks meet often.
  function automatic logic [31:0] random_addr(bit memop, mem_size_e size);
    logic [31:0] addr;
    addr      = 32'($urandom_range(32'h3ffff));
    addr[5:3] = memop ? 3'($urandom_range(1)) : chance(10) != 0 ? 3'd7 : 3'($urandom_range(3));
    if (size == SZ_W) addr[1:0] = '0;
    if (!memop && chance(15) != 0) addr[31:28] = 4'h1;
    return addr;
  endfunction

  function automatic flight_t fresh_entry(tid_t tid);
    flight_t entry;
    entry.tid       = tid;
    entry.issued    = cycle;
    entry.removed   = -1;
    entry.wake      = 0;
    entry.first     = 0;
    entry.mwr       = 0;
    entry.dbg       = 0;
    entry.closed    = 0;
    entry.summary   = '0;
    entry.access    = '0;
    entry.addr      = '0;
    entry.size      = '{default: SZ_W};
    entry.lock_sent = 0;
    entry.replay    = 0;
    entry.marked    = 0;
    entry.met       = 0;
    entry.closing   = '0;
    entry.same      = '0;
    entry.behind    = 0;
    return entry;
  endfunction

  // debug micro-op summary
  // A general register write is a short write outside the flow unit. Every
  // other access goes through the flow unit, and only M0, M1, CS0 and CS1 of
  // the control registers have register ids.
  function automatic pkt_summary_t debug_summary(dbg_req_t req);
    pkt_summary_t summary;
    reg_id_t      id;
    bit           has_id;
    summary = '0;
    id      = reg_id_t'(req.num);
    has_id  = !req.cr;
    if (req.cr) begin
      case (req.num)
        CR_M0:   id = IdM0;
        CR_M1:   id = IdM1;
        CR_CS0:  id = IdCs0;
        CR_CS1:  id = IdCs1;
        default: ;
      endcase
      has_id = id != reg_id_t'(req.num);
    end
    if (req.write) begin
      summary.wr_short[id] = has_id;
      summary.cr_wr        = req.cr;
    end else begin
      summary.rd_mask[id] = has_id;
      summary.cr_rd       = 1'b1;
    end
    summary.has_flow  = req.cr || !req.write;
    summary.flow_slot = 2'(SlotX0);
    return summary;
  endfunction

  function automatic int age(flight_t entry);
    return cycle - entry.issued;
  endfunction

  // present at the start of this cycle
  function automatic bit present(flight_t entry);
    return entry.removed < 0 || cycle < entry.removed;
  endfunction

  // distance rule of the reference: result of distance d usable d cycles on
  function automatic bit blocked(tid_t t, pkt_summary_t head);
    foreach (flight[i]) begin
      int           d;
      pkt_summary_t older;
      if (flight[i].tid != t || !present(flight[i])) continue;
      d     = age(flight[i]);
      older = flight[i].summary;
      if (d < 2 && ((head.rd_mask & older.wr_short) != 0 ||
                    (head.prd_mask & older.pwr_short) != 0)) begin
        return 1;
      end
      if (d < 4) begin
        if ((head.rd_mask & older.wr_long) != 0 ||
            (head.prd_mask & older.pwr_long) != 0) return 1;
        if (head.usr_rd && older.usr_wr) return 1;
        if (head.hist_rd && older.hist_wr) return 1;
        if (head.cr_rd && older.cr_wr) return 1;
      end
      if (d < 3 && (head.has_store || head.has_memop)) return 1;
    end
    return 0;
  endfunction

  function automatic bit busy(tid_t t);
    foreach (flight[i]) begin
      if (flight[i].tid == t && present(flight[i])) return 1;
    end
    return 0;
  endfunction

  function automatic bit wait_pending(tid_t t);
    foreach (flight[i]) begin
      if (flight[i].tid == t && present(flight[i]) && flight[i].summary.is_wait) return 1;
    end
    return 0;
  endfunction

  function automatic int in_stage(int stage);
    foreach (flight[i]) begin
      if (present(flight[i]) && age(flight[i]) == stage + 1) return i;
    end
    return -1;
  endfunction

  // the packet that left W in the last cycle, decided in this one
  function automatic int decided();
    foreach (flight[i]) begin
      if (present(flight[i]) && age(flight[i]) == NumStages + 1) return i;
    end
    return -1;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // bank queue
  int most_owners;

  task automatic queue_reset();
    for (int t = 0; t < MaxThreads; t++) begin
      wait_banks[t]    = '0;
      wait_since[t]    = 0;
      wait_parked[t]   = 0;
      wait_by_close[t] = 0;
      wait_owners[t]   = '0;
    end
    for (int k = 0; k < 4; k++) begin
      ring_valid[k] = 0;
      ring_tid[k]   = '0;
      ring_bank[k]  = '0;
    end
    wait_joins  = 0;
    closed_prev = '0;
  endtask

  function automatic bit queue_waits(thread_vec_t live, int t);
    return live[t] && wait_banks[t] != '0;
  endfunction

  // u closes the first pass of r if r does not wait or began to wait later
  function automatic bit queue_ahead(thread_vec_t live, int u, int r);
    return u != r && queue_waits(live, u) &&
           (!queue_waits(live, r) || wait_since[u] < wait_since[r]);
  endfunction

  function automatic bank_mask_t queue_banks(thread_vec_t live, int r);
    bank_mask_t banks;
    banks = '0;
    for (int u = 0; u < MaxThreads; u++) begin
      if (queue_ahead(live, u, r)) banks |= wait_banks[u];
    end
    return banks;
  endfunction

  // A thread that meets a lock in this cycle and does not wait yet joins as
  // the youngest, so it closes only a first pass whose thread does not wait.
  function automatic bank_mask_t same_cycle_banks(thread_vec_t live, e2_event_t e2, int r);
    int e;
    e = int'(e2.tid);
    if (!e2.valid || e2.closed || e2.met == '0 || e == r) return '0;
    if (queue_waits(live, e) ? queue_ahead(live, e, r) : !queue_waits(live, r)) return e2.sent;
    return '0;
  endfunction

  // end of a cycle: waits that are over lose their banks, and the packet in
  // E2 joins, keeps its place or changes its banks
  task automatic queue_step(thread_vec_t live, e2_event_t e2);
    thread_vec_t was_waiting;
    int          e;

    for (int t = 0; t < MaxThreads; t++) was_waiting[t] = queue_waits(live, t);
    for (int t = 0; t < MaxThreads; t++) begin
      if (!live[t]) begin
        wait_banks[t]    = '0;
        wait_by_close[t] = 0;
        wait_owners[t]   = '0;
      end
    end
    if (!e2.valid) return;

    e = int'(e2.tid);
    if (!was_waiting[e] && (e2.closed || e2.met != '0)) begin
      wait_joins++;
      wait_since[e]    = wait_joins;
      wait_banks[e]    = e2.closed ? e2.closed_banks : e2.sent;
      wait_by_close[e] = e2.closed;
      wait_owners[e]   = '0;
    end else if (was_waiting[e] && !e2.closed) begin
      if (e2.replay) wait_banks[e] = e2.sent;
      else if (e2.met != '0) wait_banks[e] = wait_banks[e] | e2.sent;
    end
  endtask

  // Another thread's lock, taken in cycle lock_at, retried an access of a
  // waiting thread. Two packets of the thread in flight may meet one lock.
  task automatic queue_owner(string where, tid_t t, tid_t owner, int lock_at);
    if (wait_banks[t] == '0) begin
      fail($sformatf("%s: thread %0d retried on the lock of thread %0d without waiting", where, t,
                     owner));
      return;
    end
    if (wait_owners[t][owner] && wait_lock_at[t][owner] != lock_at) begin
      fail($sformatf("%s: thread %0d met two locks of thread %0d in one wait", where, t, owner));
    end
    wait_owners[t][owner]  = 1'b1;
    wait_lock_at[t][owner] = lock_at;
    if ($countones(wait_owners[t]) > NUM_THREADS - 1) begin
      fail($sformatf("%s: thread %0d met %0d locks in one wait", where, t,
                     $countones(wait_owners[t])));
    end
    if ($countones(wait_owners[t]) > most_owners) most_owners = $countones(wait_owners[t]);
  endtask

  // inputs of this cycle
  task automatic drive();
    int w;

    // debug access to a halted thread
    // The request is held until its micro-op is decided, and the thread is
    // not started in the meantime. Redirects of the thread, as an owed
    // redirect of its last branch would send, are made more likely while the
    // micro-op is in flight.
    if (dbg_done) begin
      dbg      = '0;
      dbg_done = 0;
    end else if (!dbg.valid && chance(dbg_pct) != 0) begin
      tid_t t;
      t = tid_t'($urandom_range(NUM_THREADS - 1));
      if (model_state[t] == TS_HALTED) begin
        dbg.valid = 1'b1;
        dbg.tid   = t;
        dbg.write = 1'($urandom());
        dbg.cr    = 1'($urandom());
        dbg.num   = 5'($urandom());
        dbg.data  = $urandom();
      end
    end

    for (int t = 0; t < MaxThreads; t++) begin
      if (head_gone[t]) head_valid[t] = 1'b0;
      head_gone[t] = 0;
      if (!head_valid[t] && chance(head_pct) != 0) begin
        head_valid[t] = 1'b1;
        head_sum[t]   = random_summary();
      end
    end

    // registered decision on the packet that left W in the last cycle
    wdec = '0;
    w    = decided();
    if (w >= 0) begin
      int unsigned roll;
      roll       = $urandom_range(99);
      wdec.valid = 1'b1;
      wdec.tid   = flight[w].tid;
      wdec.pc    = $urandom();
      if (flight[w].mwr || flight[w].dbg) begin
        wdec.commit  = 1'b1;
        wdec.is_wait = flight[w].summary.is_wait;
        if (flight[w].dbg) dbg_done = 1;
      end else if (flight[w].closed || roll < park_pct || (flight[w].met && roll < 90)) begin
        wdec.park = 1'b1;
      end else if (roll < park_pct + exc_pct) begin
        wdec.exc   = 1'b1;
        wdec.cause = CauseTrap;
      end else begin
        wdec.commit  = 1'b1;
        wdec.is_wait = flight[w].summary.is_wait;
      end
    end

    // the redirect of a park or exception comes with the decision or one cycle later
    redirect = '0;
    for (int t = 0; t < MaxThreads; t++) begin
      if (redirect_due[t]) begin
        redirect.valid  = 1'b1;
        redirect.tid    = tid_t'(t);
        redirect_due[t] = 0;
        break;
      end
    end
    if (!redirect.valid && wdec.valid && !wdec.commit && chance(50) != 0) begin
      redirect.valid = 1'b1;
      redirect.tid   = wdec.tid;
    end
    if (!redirect.valid && chance(redirect_pct) != 0) begin
      redirect.valid = 1'b1;
      redirect.tid   = tid_t'($urandom_range(NUM_THREADS - 1));
    end
    if (!redirect.valid && dbg.valid && dbg_sent && chance(30) != 0) begin
      redirect.valid = 1'b1;
      redirect.tid   = dbg.tid;
    end
    redirect.pc = $urandom();

    for (int t = 0; t < MaxThreads; t++) begin
      wake[t] = chance(wake_pct) != 0;
    end

    // Interrupts are left to the interrupt testbench. The vector buffer is
    // offered at random, and with no interrupt taken it must never be
    // granted.
    irq_req   = '0;
    irq_next  = '0;
    irq_ie    = '0;
    vec_ready = sched_cfg.resv_en && chance(50) != 0;
    vec_sum   = random_summary();

    // Data requests of the packet in E2. A lock-read to a bank that its E1
    // stage showed closed is not sent and is reported closed, as eel_du
    // does, which must park its packet and wake it at once.
    dmem_req    = '0;
    lock_closed = '0;
    w           = in_stage(StE2);
    if (w >= 0 && !(wdec.valid && (wdec.park || wdec.exc) && wdec.tid == flight[w].tid)) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!flight[w].access[p] || (flight[w].mwr && !flight[w].lock_sent)) continue;
        if (flight[w].first && closed_prev[flight[w].addr[p][5:3]]) begin
          lock_closed[p]   = 1'b1;
          flight[w].closed = 1;
          continue;
        end
        dmem_req[p].valid  = 1'b1;
        dmem_req[p].tid    = flight[w].tid;
        dmem_req[p].size   = flight[w].size[p];
        dmem_req[p].addr   = flight[w].addr[p];
        dmem_req[p].we     = flight[w].mwr || flight[w].summary.has_store;
        dmem_req[p].lock   = flight[w].first;
        dmem_req[p].unlock = flight[w].mwr;
        dmem_req[p].wdata  = {$urandom(), $urandom()};
        if (flight[w].first) flight[w].lock_sent = 1;
      end
    end

    run_ctl = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      case (model_state[t])
        TS_HALTED: begin
          if (!(dbg.valid && dbg.tid == tid_t'(t)) && chance(20) != 0) begin
            if (chance(30) != 0) run_ctl.step[t] = 1'b1;
            else run_ctl.start[t] = 1'b1;
          end
        end
        TS_WAITING: run_ctl.resume[t] = chance(10) != 0;
        default: ;
      endcase
      if (chance(halt_pct) != 0) run_ctl.halt[t] = 1'b1;
      if (model_state[t] == TS_PARKED && chance(halt_pct * 10) != 0) run_ctl.halt[t] = 1'b1;
    end

    if (chance(cfg_pct) != 0) begin
      sched_cfg.dynamic  = chance(50) != 0;
      sched_cfg.resv_en  = chance(60) != 0;
      sched_cfg.resv_tid = tid_t'($urandom_range(NUM_THREADS - 1));
    end
  endtask

  // one cycle of the reference, checked against the outputs
  // performance events of the last cycle
  bit   perf_issue_due;
  bit   perf_empty_due;
  tid_t perf_tid_due;

  task automatic step_model();
    bit            ready        [MaxThreads];
    bit            ready_early  [MaxThreads];
    bit            kill_w       [MaxThreads];
    bit            sel;
    tid_t          sel_tid;
    bit            own;
    bit            do_issue;
    thread_state_e next_state   [MaxThreads];
    bit            abandon_done;
    int            w;
    bit            woken_hold   [MaxThreads];
    bit            record_woken [MaxThreads];
    int            e3;
    int            dec;
    bit            write_slot;
    bit            write_issue;
    bit            op_slot;
    e2_event_t     e2;
    int            e2_entry;
    thread_vec_t   live;
    bit            replay_issue;

    for (int t = 0; t < MaxThreads; t++) begin
      kill_w[t] = wdec.valid && (wdec.park || wdec.exc) && wdec.tid == tid_t'(t);
    end

    // woken as the memop hold sees it, from the wakes recorded up to the last cycle
    for (int t = 0; t < MaxThreads; t++) begin
      woken_hold[t]   = replay[t] || (model_state[t] == TS_PARKED && woken[t]);
      record_woken[t] = 0;
    end
    // ages 4 to 6 are E3, W and the cycle after W
    foreach (flight[i]) begin
      if (present(flight[i]) && age(flight[i]) >= 4 && flight[i].wake) begin
        woken_hold[flight[i].tid]   = 1;
        record_woken[flight[i].tid] = 1;
      end
    end

    // a first pass in E3 gives this turn to its write micro-op
    e3          = in_stage(StE3);
    dec         = decided();
    write_slot  = e3 >= 0 && flight[e3].first && !kill_w[flight[e3].tid];
    write_issue = write_slot;
    op_slot     = !write_slot && dbg.valid && !dbg_sent && dbg.tid == turn &&
                  int'(turn) < NUM_THREADS && model_state[turn] == TS_HALTED;

    // wake record, from the cycle the requests leave in E2
    foreach (flight[i]) begin
      if (present(flight[i]) && age(flight[i]) >= 3 && wake[flight[i].tid]) flight[i].wake = 1;
      if (present(flight[i]) && age(flight[i]) == 3 && flight[i].closed) begin
        flight[i].wake = 1;
        lock_read_closed++;
      end
    end

    // requests of this cycle as the bank queue sees them
    e2       = '{default: '0};
    e2_entry = in_stage(StE2);
    if (e2_entry >= 0 && (lock_closed != '0 || dmem_req[0].valid || dmem_req[1].valid)) begin
      e2.valid        = 1;
      e2.tid          = flight[e2_entry].tid;
      e2.closed       = lock_closed != '0;
      e2.replay       = flight[e2_entry].replay;
      e2.closed_banks = flight[e2_entry].closing;
      for (int p = 0; p < NumPorts; p++) begin
        logic [2:0] first;
        logic [2:0] last;
        bit         met;
        if (!dmem_req[p].valid || dmem_req[p].addr[31:18] != '0) continue;
        first = dmem_req[p].addr[5:3];
        last  = first;
        if (dmem_req[p].size == SZ_D && dmem_req[p].addr[2:0] != '0) last = first + 3'd1;
        e2.sent[first] = 1'b1;
        e2.sent[last]  = 1'b1;
        met            = 0;
        for (int k = 1; k <= 3; k++) begin
          int i;
          i = (cycle + 4 - k) % 4;
          if (ring_valid[i] && ring_tid[i] != e2.tid &&
              (ring_bank[i] == first || ring_bank[i] == last)) begin
            met = 1;
          end
        end
        if (met) begin
          e2.met[first] = 1'b1;
          e2.met[last]  = 1'b1;
        end
      end
    end

    // live waits: a marked packet between R and W, its park until the
    // replay issues, and its decision if that parks it
    live = '0;
    for (int t = 0; t < MaxThreads; t++) live[t] = wait_parked[t];
    foreach (flight[i]) begin
      if (present(flight[i]) && flight[i].marked && age(flight[i]) >= 1 &&
          age(flight[i]) <= NumStages) begin
        live[flight[i].tid] = 1'b1;
      end
    end
    if (dec >= 0 && flight[dec].marked && wdec.valid && wdec.park) live[flight[dec].tid] = 1'b1;

    // banks closed to the first pass in R, seen in E1 in the next cycle
    w = in_stage(StR);
    if (w >= 0 && flight[w].first &&
        !(sched_cfg.resv_en && sched_cfg.resv_tid == flight[w].tid)) begin
      bank_mask_t queued;
      bank_mask_t same;
      queued            = queue_banks(live, int'(flight[w].tid));
      same              = same_cycle_banks(live, e2, int'(flight[w].tid));
      flight[w].closing = queued | same;
      flight[w].same    = same & ~queued;
      flight[w].behind  = queue_waits(live, int'(flight[w].tid));
    end
    w = in_stage(StE1);
    begin
      bank_mask_t shown;
      shown = w >= 0 && flight[w].first ? flight[w].closing : '0;
      if (closed_banks !== shown) begin
        fail($sformatf("thread %0d closed banks %h, expected %h", w >= 0 ? flight[w].tid : 0,
                       closed_banks, shown));
      end
    end
    if (e2.closed) begin
      if (flight[e2_entry].behind) random_closed_behind++;
      if (flight[e2_entry].same[flight[e2_entry].addr[0][5:3]]) random_closed_same++;
    end

    // expected occupancy
    for (int s = 0; s < NumStages; s++) begin
      int i;
      bit exp_valid;
      i         = in_stage(s);
      exp_valid = i >= 0 && !kill_w[flight[i].tid];
      if (exp_valid && s <= StE1 && redirect.valid && redirect.tid == flight[i].tid &&
          !flight[i].mwr && !flight[i].dbg) begin
        exp_valid = 0;
      end
      if (pipe[s].valid !== exp_valid || (exp_valid && pipe[s].tid !== flight[i].tid)) begin
        fail($sformatf(
             "stage %0d expected %0b/%0d got %0b/%0d",
             s,
             exp_valid,
             exp_valid ? flight[i].tid : 0,
             pipe[s].valid,
             pipe[s].tid
             ));
      end
    end
    if (in_stage(StR) >= 0 && u_dut.r_sum_q !== flight[in_stage(StR)].summary)
      fail("R-stage summary differs from the granted packet");

    // readiness
    for (int t = 0; t < MaxThreads; t++) begin
      bit hold;
      hold = t >= NUM_THREADS || model_state[t] != TS_RUNNING || !head_valid[t];
      hold |= redirect.valid && redirect.tid == tid_t'(t);
      hold |= kill_w[t];
      hold |= halt_pending[t] || run_ctl.halt[t];
      hold |= stepping[t] && busy(tid_t'(t));
      hold |= wait_pending(tid_t'(t));
      foreach (flight[i]) begin
        if (flight[i].tid == tid_t'(t) && present(flight[i]) && flight[i].first &&
            age(flight[i]) <= 4) begin
          hold = 1;
        end
      end
      if (head_valid[t] && head_sum[t].has_memop &&
          !(sched_cfg.resv_en && sched_cfg.resv_tid == tid_t'(t))) begin
        bit other_woken;
        bit other_replay;
        other_woken  = 0;
        other_replay = 0;
        for (int u = 0; u < MaxThreads; u++) begin
          if (u != t && woken_hold[u] && sched_cfg.dynamic) other_woken = 1;
          if (u != t && (replay[u] || (model_state[u] == TS_PARKED && woken[u]))) other_replay = 1;
        end
        if ((!replay[t] && other_woken) || after_write[t]) begin
          if (!hold) begin
            memop_holds++;
            if (after_write[t]) after_write_holds++;
            else if (!other_replay) early_wake_holds++;
          end
          hold = 1;
        end
      end
      ready_early[t] = !hold && !blocked(tid_t'(t), head_sum[t]);
      if (!hold && !ready_early[t]) hazard_stalls++;
      ready[t] = ready_early[t];
    end

    // turn rules
    sel     = 0;
    own     = 0;
    sel_tid = turn;
    if (write_slot) begin
      if (flight[e3].tid != turn) fail("write micro-op outside its thread's turn");
    end else if (op_slot) begin
      // the debug micro-op takes the turn
    end else if (ready_early[turn]) begin
      sel = 1;
      own = 1;
    end else if (sched_cfg.dynamic && !(sched_cfg.resv_en && sched_cfg.resv_tid == turn)) begin
      for (int i = 1; i <= MaxThreads; i++) begin
        tid_t c;
        c = last_steal + tid_t'(i);
        if (ready_early[c] && !head_sum[c].has_memop &&
            !(sched_cfg.resv_en && sched_cfg.resv_tid == c)) begin
          sel     = 1;
          sel_tid = c;
          break;
        end
      end
    end
    do_issue = sel && !kill_w[sel_tid];
    replay_issue = do_issue && wait_parked[sel_tid];

    begin
      logic [MaxThreads-1:0] head_grant;
      head_grant = '0;
      if (do_issue) head_grant[sel_tid] = 1'b1;
      if (grant.head !== head_grant || (do_issue && grant.tid !== sel_tid)) begin
        fail($sformatf(
             "issue expected %b/%0d got %b/%0d (turn %0d)", head_grant, sel_tid, grant.head,
             grant.tid, turn));
      end
    end
    if (grant.write !== write_issue || (write_issue && grant.tid !== flight[e3].tid)) begin
      fail($sformatf(
           "write grant expected %0b/%0d got %0b/%0d", write_issue, write_issue ? flight[e3].tid : 0,
           grant.write, grant.tid));
    end
    if (grant.dbg !== op_slot || (op_slot && grant.tid !== dbg.tid)) begin
      fail($sformatf("debug grant expected %0b/%0d got %0b/%0d", op_slot, dbg.tid, grant.dbg,
                     grant.tid));
    end
    if (grant.vec !== 1'b0 || grant.irq !== 1'b0) begin
      fail("vector or entry grant without an interrupt");
    end
    if (perf_issue !== perf_issue_due || perf_empty !== perf_empty_due ||
        (perf_issue_due && perf_issue_tid !== perf_tid_due)) begin
      fail("perf outputs");
    end
    perf_issue_due = do_issue;
    perf_empty_due = !(do_issue || write_issue);
    perf_tid_due   = sel_tid;
    if (do_issue && sched_cfg.resv_en && sel_tid == sched_cfg.resv_tid && sel_tid != turn) begin
      fail("reserved thread issued outside its turn");
    end

    // reservation bound, counting only the cycles the reserved thread is ready
    if (sched_cfg != prev_cfg) resv_wait = 0;
    prev_cfg = sched_cfg;
    if (sched_cfg.resv_en && ready[sched_cfg.resv_tid]) begin
      resv_eligible++;
      resv_wait++;
      if (do_issue && sel_tid == sched_cfg.resv_tid) begin
        resv_issues++;
        if (resv_wait > resv_worst) resv_worst = resv_wait;
        if (resv_wait > 4) fail($sformatf("reserved thread waited %0d cycles", resv_wait));
        resv_wait = 0;
      end
    end else begin
      resv_wait = 0;
    end

    // thread states
    abandon_done = 0;
    for (int t = 0; t < MaxThreads; t++) begin
      bit at_w;
      bit first_w;
      at_w          = wdec.valid && wdec.tid == tid_t'(t);
      first_w       = at_w && wdec.commit && dec >= 0 && flight[dec].first;
      next_state[t] = model_state[t];
      case (model_state[t])
        TS_HALTED: begin
          if (run_ctl.start[t]) begin
            next_state[t] = TS_RUNNING;
          end else if (run_ctl.step[t]) begin
            next_state[t] = TS_RUNNING;
            stepping[t]   = 1;
          end
        end
        TS_RUNNING: begin
          if (at_w && wdec.park) begin
            next_state[t] = TS_PARKED;
            woken[t]      = flight[dec].wake;
            parks++;
          end else if (at_w && stepping[t] && (wdec.commit || wdec.exc) && !first_w) begin
            next_state[t] = TS_HALTED;
            steps_done++;
          end else if (at_w && wdec.commit && wdec.is_wait && !first_w) begin
            next_state[t] = TS_WAITING;
            waits++;
          end else if (halt_pending[t] && !busy(tid_t'(t))) begin
            next_state[t] = TS_HALTED;
          end
        end
        TS_WAITING: begin
          if (halt_pending[t]) next_state[t] = TS_HALTED;
          else if (run_ctl.resume[t]) next_state[t] = TS_RUNNING;
        end
        TS_PARKED: begin
          if (halt_pending[t]) begin
            if (!abandon_done) begin
              abandon_done = 1;
              abandons++;
              next_state[t] = TS_HALTED;
              if (abandon.valid !== 1'b1 || abandon.tid !== tid_t'(t)) fail("abandon expected");
            end
          end else if (woken[t] || wake[t]) begin
            next_state[t] = TS_RUNNING;
            woken[t]      = 0;
          end
        end
        default: ;
      endcase
      if (state[t] !== model_state[t]) begin
        fail($sformatf(
             "thread %0d state expected %s got %s", t, model_state[t].name(), state[t].name()));
      end
      if (fetch_en[t] !== (t < NUM_THREADS &&
                           (model_state[t] != TS_HALTED || run_ctl.start[t] || run_ctl.step[t]))) begin
        fail($sformatf("thread %0d fetch enable", t));
      end
    end
    if (!abandon_done && abandon.valid !== 1'b0) fail("unexpected abandon");

    for (int t = 0; t < MaxThreads; t++) begin
      if (run_ctl.halt[t] && model_state[t] != TS_HALTED) halt_pending[t] = 1;
      if (next_state[t] == TS_HALTED) begin
        halt_pending[t] = 0;
        stepping[t]     = 0;
      end
      if (next_state[t] != TS_PARKED) woken[t] = 0;
      if (model_state[t] == TS_PARKED && next_state[t] == TS_RUNNING) replay[t] = 1;
      if ((do_issue && sel_tid == tid_t'(t)) || next_state[t] != TS_RUNNING) replay[t] = 0;
      model_state[t] = next_state[t];
    end

    // removals take effect from the next cycle
    foreach (flight[i]) begin
      int a;
      a = age(flight[i]);
      if (!present(flight[i])) continue;
      if (redirect.valid && redirect.tid == flight[i].tid && a <= 2) begin
        if (flight[i].mwr) write_redirected++;
        else if (flight[i].dbg) dbg_redirected++;
        else flight[i].removed = cycle + 1;
      end
      if (kill_w[flight[i].tid] && a <= NumStages) begin
        if (flight[i].mwr) write_removed++;
        if (flight[i].first && a == StE2 + 1) lock_read_gated++;
        if (a == StR + 1 && flight[i].issued == cycle - 1) decision_cycle_issues++;
        flight[i].removed = cycle + 1;
      end
    end
    if (wdec.valid && !wdec.commit && !(redirect.valid && redirect.tid == wdec.tid)) begin
      redirect_due[wdec.tid] = 1;
    end
    if (redirect.valid) head_gone[redirect.tid] = 1;

    // issue
    if (do_issue) begin
      flight_t entry;
      entry         = fresh_entry(sel_tid);
      entry.first   = head_sum[sel_tid].has_memop;
      entry.summary = head_sum[sel_tid];
      entry.replay  = replay_issue;
      entry.marked  = replay_issue;
      if (head_sum[sel_tid].has_mem) begin
        entry.access[0] = 1'b1;
        entry.access[1] = !entry.first && chance(30) != 0;
        for (int p = 0; p < NumPorts; p++) begin
          entry.size[p] = !entry.first && chance(30) != 0 ? SZ_D : SZ_W;
          entry.addr[p] = random_addr(entry.first, entry.size[p]);
        end
      end
      flight.push_back(entry);
      issued[sel_tid]++;
      if (!own) steals++;
      head_gone[sel_tid] = 1;
    end
    if (sel && !own) last_steal = sel_tid;
    if (write_issue) begin
      flight_t entry;
      entry           = fresh_entry(flight[e3].tid);
      entry.mwr       = 1;
      entry.summary   = write_of(flight[e3].summary);
      entry.access[0] = flight[e3].access[0];
      entry.addr[0]   = flight[e3].addr[0];
      entry.lock_sent = flight[e3].lock_sent;
      flight.push_back(entry);
      write_issues++;
    end
    if (op_slot) begin
      flight_t entry;
      entry         = fresh_entry(dbg.tid);
      entry.dbg     = 1;
      entry.summary = debug_summary(dbg);
      flight.push_back(entry);
      dbg_ops++;
    end
    if (!dbg.valid) dbg_sent = 0;
    else if (op_slot) dbg_sent = 1;
    for (int t = 0; t < MaxThreads; t++) begin
      if (write_issue && flight[e3].tid == tid_t'(t)) after_write[t] = 1;
      else if (turn == tid_t'(t)) after_write[t] = 0;
    end

    // bank queue at the end of the cycle
    // A marked packet that parks keeps the wait until its replay issues, or
    // until the thread halts or is abandoned.
    if (dec >= 0 && flight[dec].marked && wdec.valid && wdec.park) wait_parked[flight[dec].tid] = 1;
    for (int t = 0; t < MaxThreads; t++) begin
      if (!(model_state[t] == TS_PARKED || (model_state[t] == TS_RUNNING && replay[t]))) begin
        wait_parked[t] = 0;
      end
    end
    queue_step(live, e2);
    if (e2.valid && (e2.closed || e2.met != '0)) begin
      flight[e2_entry].marked = 1;
      flight[e2_entry].met    = e2.met != '0;
    end
    ring_valid[cycle % 4] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (dmem_req[p].valid && dmem_req[p].lock) begin
        ring_valid[cycle % 4] = 1;
        ring_tid[cycle % 4]   = dmem_req[p].tid;
        ring_bank[cycle % 4]  = dmem_req[p].addr[5:3];
      end
    end
    closed_prev = closed_banks;

    // retire
    while (flight.size() > 0 && (cycle + 1 - flight[0].issued > NumStages + 1 ||
                                 (flight[0].removed >= 0 && flight[0].removed <= cycle + 1))) begin
      void'(flight.pop_front());
    end
    for (int i = flight.size() - 1; i >= 0; i--) begin
      if (flight[i].removed >= 0 && flight[i].removed <= cycle + 1) flight.delete(i);
    end

    turn = turn + 1'b1;
    cycle++;
  endtask

  // directed cases of the own turns and of the bank queue
  // Threads run short loops of plain and memop packets, and every packet is
  // decided in the cycle after its W. In interleaved mode the watched thread
  // must issue in each of its turns in which it runs, shows a head and owes
  // no write pass. In both modes a memop head waits in the first own turn
  // after its write pass.
  //   0: line 3 of thread 0 rises every 60 to 80 cycles, no reservation
  //   1: the same with thread 0 reserved and a memop in its loop, every
  //      fourth line a one-cycle pulse that holds a first pass
  //   2: the same with thread 0 reserved and a memop in the loop of thread 1
  //   3: every packet of thread 1 parks on an L2 miss, memops in thread 0
  //   4: thread 1 is retried on the lock of thread 0, whose next lock-read
  //      is closed until the replay of thread 1
  //   5: thread 0 loads a word of bank 5 and is retried on the memop lock of
  //      thread 1, and thread 2 runs a memop to bank 2 and loads of banks 0
  //      and 1
  //   6: threads 0 and 1 run memops to two words of bank 5, and each closes
  //      the other's lock-read in turn
  //   7: threads 0 to 2 run memops to three words of bank 5, and thread 3
  //      loads a fourth word of that bank
  //   8: every 64 cycles thread 1 runs a memop to bank 5, thread 2 a load of
  //      it and thread 0 a memop to it, so that the load meets the lock of
  //      thread 1 while the first pass of thread 0 is in R
  //   9 to 13: cases 4 to 8 in dynamic mode
  localparam int unsigned TurnCycles = 2000;
  localparam int unsigned TurnCases = 14;

  int turn_lost    [TurnCases];
  int turn_checked [TurnCases];
  int turn_entries [TurnCases];
  int turn_parks   [TurnCases];
  int turn_closed  [TurnCases];
  int turn_retries [TurnCases];
  int turn_memops  [TurnCases][MaxThreads];
  int early_held;
  int pulse_entries;
  int after_write_skips;
  int closed_foreign;
  int closed_by_queue;
  int closed_behind;
  int closed_same_cycle;
  int closed_then_served;

  function automatic int case_base(int kind);
    return kind >= 9 ? kind - 5 : kind;
  endfunction

  function automatic int case_threads(int kind);
    case (case_base(kind))
      5, 8:    return 3;
      7:       return NUM_THREADS;
      default: return 2;
    endcase
  endfunction

  task automatic turn_reset();
    rst_n       = 1'b0;
    head_valid  = '0;
    head_sum    = '0;
    vec_sum     = '0;
    vec_ready   = 1'b0;
    redirect    = '0;
    wdec        = '0;
    wake        = '0;
    irq_req     = '0;
    irq_next    = '0;
    irq_ie      = '0;
    dmem_req    = '0;
    lock_closed = '0;
    dbg         = '0;
    run_ctl     = '0;
    sched_cfg   = '0;
    queue_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TCM word of a directed request
  function automatic logic [31:0] turn_addr(int base, int t, int pos, bit memop);
    if (base == 8) return 32'h4028 + 32'(64 * t);
    if (base == 7) return 32'h4028 + 32'(64 * t);
    if (base == 6) return t == 0 ? 32'h4028 : 32'h4068;
    if (base == 5) begin
      case (t)
        0:       return 32'h4068;
        1:       return 32'h4028;
        default: return memop ? 32'h4010 : pos == 1 ? 32'h4040 : 32'h4048;
      endcase
    end
    if (t == 0) return memop ? 32'h4000 : 32'h4008;
    return base == 4 ? 32'h4040 : 32'h4410;
  endfunction

  task automatic turn_case(int kind);
    int          base;
    int          threads;
    int          watched;
    bit          loop_memop  [MaxThreads][8];
    int          loop_len    [MaxThreads];
    int          pos         [MaxThreads];
    int          grant_kind  [8];
    tid_t        grant_tid   [8];
    int          grant_pos   [8];
    bit          grant_retry [8];
    bit          grant_closed[8];
    bit          grant_live  [8];
    bit          grant_first [8];
    bit          grant_replay[8];
    bit          grant_marked[8];
    bank_mask_t  grant_expect[8];
    bank_mask_t  grant_same  [8];
    bit          grant_behind[8];
    bit          w_valid;
    tid_t        w_tid;
    int          rise_at;
    int          wake_at     [MaxThreads];
    int          fetch_at    [MaxThreads];
    int          lock_at     [NumBanks];
    tid_t        lock_owner  [NumBanks];
    bank_mask_t  closed_e2;
    bit          replaying;
    bit          round_done  [MaxThreads];
    bit          entry_vec;
    bit          after_write_due;
    bit          line;
    bit          line_q;
    bit          line_qq;
    int          ie_at;
    int          rise_after;
    bit          pulse;
    int          entry_due_at;
    string       where;

    base    = case_base(kind);
    threads = case_threads(kind);
    watched = base == 5 ? 2 : base >= 3 ? 0 : 1;
    where   = $sformatf("directed case %0d", kind);
    turn_reset();
    sched_cfg = '0;
    sched_cfg.dynamic = kind >= 9;
    if (base == 1 || base == 2) begin
      sched_cfg.resv_en  = 1'b1;
      sched_cfg.resv_tid = '0;
    end
    loop_len   = '{default: 3};
    loop_memop = '{default: '{default: 0}};
    case (base)
      1: loop_memop[0][1] = 1;
      2: loop_memop[1][0] = 1;
      3, 4: begin
        loop_memop[0][0] = 1;
        loop_len[1] = 1;
      end
      5: begin
        loop_len[0] = 1;
        loop_len[1] = 1;
        loop_memop[1][0] = 1;
        loop_memop[2][0] = 1;
      end
      6: begin
        loop_len[0] = 1;
        loop_len[1] = 1;
        loop_memop[0][0] = 1;
        loop_memop[1][0] = 1;
      end
      7: begin
        for (int t = 0; t < 3; t++) begin
          loop_len[t]      = 1;
          loop_memop[t][0] = 1;
        end
        loop_len[3] = 1;
      end
      8: begin
        loop_len         = '{default: 1};
        loop_memop[0][0] = 1;
        loop_memop[1][0] = 1;
      end
      default: ;
    endcase
    pos             = '{default: 0};
    grant_kind      = '{default: 0};
    grant_tid       = '{default: '0};
    grant_pos       = '{default: 0};
    grant_retry     = '{default: 0};
    grant_closed    = '{default: 0};
    grant_live      = '{default: 0};
    grant_first     = '{default: 0};
    grant_replay    = '{default: 0};
    grant_marked    = '{default: 0};
    grant_expect    = '{default: '0};
    grant_same      = '{default: '0};
    grant_behind    = '{default: 0};
    w_valid         = 0;
    w_tid           = '0;
    rise_at         = base <= 2 ? 50 + $urandom_range(3) : -1;
    wake_at         = '{default: -1};
    fetch_at        = '{default: -1};
    lock_at         = '{default: -1};
    lock_owner      = '{default: '0};
    closed_e2       = '0;
    replaying       = 0;
    round_done      = '{default: 0};
    entry_vec       = 0;
    after_write_due = 0;
    line            = 0;
    line_q          = 0;
    line_qq         = 0;
    ie_at           = 0;
    rise_after      = -1;
    pulse           = 0;
    entry_due_at    = -1;

    for (int n = 0; n < TurnCycles; n++) begin
      int          slot;
      int          kind_w;
      tid_t        turn_now;
      int          s_e2;
      int          s_e1;
      int          s_r;
      logic [2:0]  e2_bank;
      bit          e2_first;
      bit          e2_retry;
      tid_t        e2_owner;
      int          e2_lock_at;
      e2_event_t   e2;
      thread_vec_t live;
      bit          kill;

      // inputs
      run_ctl = '0;
      if (n == 0) run_ctl.start = MaxThreads'((1 << threads) - 1);
      // a round starts in turn 1, after the own turn of thread 0
      if (n % 64 == 1) round_done = '{default: 0};
      for (int t = 0; t < MaxThreads; t++) begin
        head_valid[t]         = t < threads && !(fetch_at[t] >= 0 && n < fetch_at[t]) &&
                                !(base == 8 && round_done[t]);
        head_sum[t]           = '0;
        head_sum[t].has_mem   = loop_memop[t][pos[t]];
        head_sum[t].has_memop = loop_memop[t][pos[t]];
      end
      vec_ready = sched_cfg.resv_en;
      // In case 1 every other line rises just before an own turn of a memop
      // first pass, which the reserved thread must then hold.
      if (rise_at < 0 && rise_after >= 0 && n >= rise_after && n % 4 == 3 &&
          loop_memop[0][pos[0]]) begin
        rise_at = n;
      end
      if (n == rise_at) line = 1;
      if (pulse && n == rise_at + 1) line = 0;
      irq_next[0]     = line_q;
      irq_req[0]      = '{valid: line_qq, line: line_qq ? 5'd3 : 5'd0};
      irq_ie[0]       = base <= 2 && n >= ie_at;
      wake = '0;
      for (int t = 0; t < MaxThreads; t++) begin
        if (n == wake_at[t]) wake[t] = 1'b1;
      end

      // decision on the packet that left W in the last cycle
      // A packet retried on a lock or with its lock-read closed parks, and
      // its thread's head goes back to it.
      wdec   = '0;
      slot   = (n + 2) % 8;
      kind_w = grant_kind[slot];
      if (w_valid) begin
        wdec.valid  = 1'b1;
        wdec.tid    = w_tid;
        wdec.commit = 1'b1;
        if (kind_w == 3) begin
          // entry micro-op: kept behind a handler packet of the buffer
          if (!entry_vec) begin
            wdec.commit = 1'b0;
            wdec.exc    = 1'b1;
            wdec.cause  = CauseIrq | 16'd3;
          end
          // the entry clears IE, and the handler drops the line and returns
          line      = 0;
          irq_ie[0] = 1'b0;
          ie_at     = n + 10;
          rise_at   = n + 60 + $urandom_range(20);
          turn_entries[kind]++;
          pulse = 0;
          if (kind == 1 && turn_entries[kind] % 2 == 0) begin
            rise_after = rise_at;
            rise_at    = -1;
            pulse      = turn_entries[kind] % 4 == 0;
          end
        end else if (base == 3 && kind_w == 1 && w_tid == tid_t'(1) && !replaying) begin
          wdec.commit = 1'b0;
          wdec.park   = 1'b1;
          replaying   = 1;
          turn_parks[kind]++;
          wake_at[1]  = n + 10 + $urandom_range(30);
          fetch_at[1] = wake_at[1] + 6;
        end else if (base == 3 && kind_w == 1 && w_tid == tid_t'(1)) begin
          replaying = 0;
        end else if (kind_w == 1 && (grant_retry[slot] || grant_closed[slot])) begin
          wdec.commit = 1'b0;
          wdec.park   = 1'b1;
          pos[w_tid]  = grant_pos[slot];
          round_done[w_tid] = 0;
          turn_parks[kind]++;
          if (grant_retry[slot]) turn_retries[kind]++;
        end else if (kind_w == 1 && loop_memop[w_tid][grant_pos[slot]]) begin
          turn_memops[kind][w_tid]++;
        end
      end
      kill = wdec.valid && !wdec.commit;

      // Data requests of the packet in E2, answered by a model of the TCM
      // locks. A lock-read to a bank that its E1 stage showed closed is not
      // sent, as eel_du would do.
      dmem_req    = '0;
      lock_closed = '0;
      s_e2        = (n + 5) % 8;
      e2_bank     = '0;
      e2_first    = 0;
      e2_retry    = 0;
      e2_owner    = '0;
      e2_lock_at  = -1;
      if (u_dut.valid_q[StE2] && !(kill && wdec.tid == u_dut.tid_q[StE2])) begin
        tid_t        t_e2;
        logic [31:0] addr;
        logic [2:0]  bank;

        t_e2 = u_dut.tid_q[StE2];
        addr = turn_addr(base, int'(t_e2), grant_pos[s_e2],
                         u_dut.first_q[StE2] || u_dut.mwr_q[StE2]);
        if (base == 3 && t_e2 == tid_t'(1)) addr = 32'h1000_0000 + 32'(64 * n);
        bank                 = addr[5:3];
        e2_bank              = bank;
        e2_first             = u_dut.first_q[StE2];
        dmem_req[0].valid    = 1'b1;
        dmem_req[0].tid      = t_e2;
        dmem_req[0].size     = SZ_W;
        dmem_req[0].addr     = addr;
        if (u_dut.mwr_q[StE2]) begin
          dmem_req[0].we     = 1'b1;
          dmem_req[0].unlock = 1'b1;
          lock_at[bank]      = -1;
        end else if (u_dut.first_q[StE2] && closed_e2[bank]) begin
          dmem_req[0]        = '0;
          lock_closed[0]     = 1'b1;
          grant_closed[s_e2] = 1;
          turn_closed[kind]++;
        end else if (base >= 4 && addr[31:18] == '0 && lock_at[bank] >= 0 &&
                     lock_owner[bank] != t_e2 && n - lock_at[bank] <= 3) begin
          grant_retry[s_e2] = 1;
          e2_retry          = 1;
          e2_owner          = lock_owner[bank];
          e2_lock_at        = lock_at[bank];
          wake_at[t_e2]     = lock_at[bank] + 5;
          fetch_at[t_e2]    = wake_at[t_e2] + 12;
        end
        if (u_dut.first_q[StE2] && !lock_closed[0]) begin
          dmem_req[0].lock = 1'b1;
          if (!grant_retry[s_e2]) begin
            lock_at[bank]    = n;
            lock_owner[bank] = t_e2;
          end
        end
      end

      #1;
      turn_now = tid_t'(n % 4);
      if (u_dut.turn !== turn_now) fail($sformatf("%s turn out of step", where));

      if (kind == 1 && turn_now == '0 && irq_next[0] && !irq_req[0].valid &&
          head_sum[0].has_memop) begin
        if (grant.head[0]) fail("reserved memop first pass issued before its request");
        early_held++;
        if (irq_ie[0] && !grant.write && entry_due_at < 0) entry_due_at = n + 4;
      end

      // a held turn is owed to the entry, even when the line was a pulse
      if (grant.irq && grant.tid == '0) begin
        if (!irq_taken[0].valid || irq_taken[0].line != 5'd3) begin
          fail("reserved entry micro-op sent without the line of its request");
        end
        if (entry_due_at >= 0 && !irq_req[0].valid) pulse_entries++;
        entry_due_at = -1;
      end else if (n == entry_due_at) begin
        fail($sformatf("held turn of cycle %0d not followed by the entry micro-op", n - 4));
        entry_due_at = -1;
      end

      // packets in flight as the grants left them
      for (int s = 0; s < NumStages; s++) begin
        int g;
        bit shown;
        g     = (n + 7 - s) % 8;
        shown = grant_live[g] && !(kill && wdec.tid == grant_tid[g]);
        if (pipe[s].valid !== shown || (shown && pipe[s].tid !== grant_tid[g])) begin
          fail($sformatf("%s stage %0d expected %0b/%0d got %0b/%0d", where, s, shown,
                         grant_tid[g], pipe[s].valid, pipe[s].tid));
        end
      end

      // requests of this cycle as the queue sees them
      e2 = '{default: '0};
      if (dmem_req[0].valid || lock_closed != '0) begin
        e2.valid        = 1;
        e2.tid          = grant_tid[s_e2];
        e2.closed       = lock_closed != '0;
        e2.replay       = grant_replay[s_e2];
        e2.closed_banks = grant_expect[s_e2];
        if (dmem_req[0].valid && dmem_req[0].addr[31:18] == '0) begin
          e2.sent[e2_bank] = 1'b1;
          for (int k = 1; k <= 3; k++) begin
            int e;
            e = (n + 4 - k) % 4;
            if (ring_valid[e] && ring_tid[e] != e2.tid && ring_bank[e] == e2_bank) begin
              e2.met[e2_bank] = 1'b1;
            end
          end
        end
      end

      // live waits: a marked packet between R and W, its park until the
      // replay issues, and its decision if that parks it
      live = '0;
      for (int t = 0; t < MaxThreads; t++) live[t] = wait_parked[t];
      for (int a = 1; a <= NumStages; a++) begin
        int g;
        g = (n + 8 - a) % 8;
        if (grant_live[g] && grant_marked[g]) live[grant_tid[g]] = 1'b1;
      end
      if (wdec.valid && wdec.park && grant_marked[(n + 2) % 8]) live[wdec.tid] = 1'b1;

      // banks closed to the first pass in R, seen in E1 in the next cycle
      s_r = (n + 7) % 8;
      if (grant_live[s_r] && grant_first[s_r] &&
          !(sched_cfg.resv_en && sched_cfg.resv_tid == grant_tid[s_r])) begin
        bank_mask_t queued;
        bank_mask_t same;
        queued            = queue_banks(live, int'(grant_tid[s_r]));
        same              = same_cycle_banks(live, e2, int'(grant_tid[s_r]));
        grant_expect[s_r] = queued | same;
        grant_same[s_r]   = same & ~queued;
        grant_behind[s_r] = queue_waits(live, int'(grant_tid[s_r]));
      end

      s_e1 = (n + 6) % 8;
      if (!(grant_live[s_e1] && grant_first[s_e1])) begin
        if (closed_banks !== '0) fail($sformatf("%s banks closed without a first pass", where));
      end else begin
        if (closed_banks !== grant_expect[s_e1]) begin
          fail($sformatf("%s thread %0d closed banks %h, expected %h", where, grant_tid[s_e1],
                         closed_banks, grant_expect[s_e1]));
        end
        if (base == 5 && grant_tid[s_e1] == tid_t'(2) && closed_banks != '0) closed_foreign++;
      end

      // closed lock-reads and a closed thread's replay that takes the bank
      if (e2.closed) begin
        if ((grant_expect[s_e2] & ~grant_same[s_e2]) != '0) closed_by_queue++;
        if (grant_behind[s_e2]) closed_behind++;
        if (grant_same[s_e2][e2_bank]) closed_same_cycle++;
      end
      if (e2.valid && e2_first && !e2.closed && !e2_retry && e2.replay &&
          queue_waits(live, int'(e2.tid)) && wait_by_close[e2.tid]) begin
        closed_then_served++;
      end

      // own turns of the watched thread
      if (turn_now == tid_t'(watched) && state[watched] == TS_RUNNING && head_valid[watched] &&
          !(grant.write && grant.tid == tid_t'(watched)) && n > 8) begin
        if (after_write_due && head_sum[watched].has_memop) begin
          if (grant.head[watched]) fail("memop first pass issued right after its write pass");
          after_write_skips++;
        end else if (!sched_cfg.dynamic) begin
          turn_checked[kind]++;
          if (!grant.head[watched]) begin
            turn_lost[kind]++;
            if (turn_lost[kind] <= 5) begin
              $display("%s: thread %0d lost its turn in cycle %0d", where, watched, n);
            end
          end
        end
      end
      if (turn_now == tid_t'(watched)) after_write_due = grant.write && grant.tid == tid_t'(watched);

      // bookkeeping of the grants
      slot = n % 8;
      grant_kind[slot]   = 0;
      grant_tid[slot]    = grant.tid;
      grant_pos[slot]    = pos[grant.tid];
      grant_retry[slot]  = 0;
      grant_closed[slot] = 0;
      grant_live[slot]   = grant.head != '0 || grant.vec || grant.irq || grant.write;
      grant_first[slot]  = grant.head != '0 && head_sum[grant.tid].has_memop;
      grant_replay[slot] = grant.head != '0 && wait_parked[grant.tid];
      grant_marked[slot] = grant_replay[slot];
      grant_expect[slot] = '0;
      grant_same[slot]   = '0;
      grant_behind[slot] = 0;
      if (grant.head != '0 || grant.vec || grant.irq) wait_parked[grant.tid] = 0;
      if (grant.head != '0) grant_kind[slot] = 1;
      if (grant.vec) grant_kind[slot] = 2;
      if (grant.irq) grant_kind[slot] = 3;
      if (grant.write) grant_kind[slot] = 4;
      if (grant.irq) entry_vec = 0;
      if (grant.vec) entry_vec = 1;
      for (int t = 0; t < MaxThreads; t++) begin
        if (grant.head[t]) begin
          pos[t]        = (pos[t] + 1) % loop_len[t];
          round_done[t] = 1;
        end
      end

      // a park or exception removes R to W of its thread
      if (kill) begin
        for (int a = 1; a <= NumStages; a++) begin
          int g;
          g = (n + 8 - a) % 8;
          if (grant_tid[g] == wdec.tid) grant_live[g] = 0;
        end
      end
      if (wdec.valid && wdec.park && grant_marked[(n + 2) % 8]) wait_parked[wdec.tid] = 1;

      queue_step(live, e2);
      if (e2.closed || e2.met != '0) grant_marked[s_e2] = 1;
      if (e2_retry) queue_owner(where, e2.tid, e2_owner, e2_lock_at);

      // lock-reads sent in this cycle
      ring_valid[n % 4] = dmem_req[0].valid && dmem_req[0].lock;
      ring_tid[n % 4]   = dmem_req[0].tid;
      ring_bank[n % 4]  = dmem_req[0].addr[5:3];

      closed_e2 = closed_banks;
      w_valid   = pipe[StW].valid;
      w_tid     = pipe[StW].tid;
      line_qq   = line_q;
      line_q    = line;
      @(negedge clk);
    end
    $display("%s: own turns %0d lost %0d, entries %0d, parks %0d, retried %0d, closed %0d", where,
             turn_checked[kind], turn_lost[kind], turn_entries[kind], turn_parks[kind],
             turn_retries[kind], turn_closed[kind]);
    if (turn_lost[kind] != 0) fail($sformatf("%s lost own turns", where));
    if (base <= 2 && turn_entries[kind] < 20) fail($sformatf("%s too few entries", where));
    if (base >= 3 && turn_parks[kind] < 20) fail($sformatf("%s too few parks", where));
    if (base >= 4 && base != 6 && turn_retries[kind] < 20) begin
      fail($sformatf("%s too few retried accesses", where));
    end
    if (base >= 4 && turn_closed[kind] < 10) fail($sformatf("%s too few closed lock-reads", where));
    for (int t = 0; t < MaxThreads; t++) begin
      if (loop_memop[t].or() && turn_memops[kind][t] < 20) begin
        fail($sformatf("%s: thread %0d committed %0d memops", where, t, turn_memops[kind][t]));
      end
    end
  endtask

  task automatic set_phase(int phase);
    head_pct     = 70;
    hazard_regs  = 8;
    redirect_pct = 2;
    park_pct     = 8;
    exc_pct      = 3;
    wake_pct     = 10;
    halt_pct     = 0;
    cfg_pct      = 0;
    dbg_pct      = 2;
    memop_pct    = (phase % 2 == 0) ? 5 : 40;
    case (phase % 6)
      0: begin
        sched_cfg = '0;
      end
      1: begin
        sched_cfg   = '{dynamic: 1'b1, resv_en: 1'b0, resv_tid: '0};
        hazard_regs = 4;
      end
      2: begin
        sched_cfg = '{
          dynamic: 1'b1,
          resv_en: 1'b1,
          resv_tid: tid_t'($urandom_range(NUM_THREADS - 1))
        };
        head_pct = 90;
      end
      3: begin
        sched_cfg = '{
          dynamic: 1'b0,
          resv_en: 1'b1,
          resv_tid: tid_t'($urandom_range(NUM_THREADS - 1))
        };
        park_pct = 20;
        wake_pct = 3;
      end
      4: begin
        cfg_pct      = 2;
        halt_pct     = 1;
        redirect_pct = 5;
      end
      default: begin
        sched_cfg.dynamic = 1'b1;
        cfg_pct           = 1;
        halt_pct          = 2;
        head_pct          = 95;
        hazard_regs       = 16;
        park_pct          = 4;
      end
    endcase
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    cycle = 0;
    // cases 5 and 7 need a third thread
    most_owners = 0;
    for (int k = 0; k < TurnCases; k++) begin
      if (case_threads(k) <= NUM_THREADS && (case_base(k) != 7 || NUM_THREADS > 2)) turn_case(k);
    end
    $display("directed cases: first passes held before a request %0d, after a write pass %0d,",
             early_held, after_write_skips);
    $display("  issued with another thread's banks closed %0d", closed_foreign);
    $display("directed cases: entries after a one-cycle pulse %0d", pulse_entries);
    $display("directed cases: lock-reads closed by a waiting thread %0d, of a waiting thread %0d,",
             closed_by_queue, closed_behind);
    $display("  by a request of the same cycle %0d, closed threads served later %0d",
             closed_same_cycle, closed_then_served);
    $display("  most locks of other threads met in one wait %0d", most_owners);
    if (closed_by_queue == 0) fail("directed cases never closed a lock-read for a waiting thread");
    if (closed_behind == 0) fail("directed cases never closed the replay of a waiting thread");
    // the lock that the request of the same cycle meets is a third thread's
    if (NUM_THREADS > 2 && closed_same_cycle == 0) begin
      fail("directed cases never closed a lock-read by a request of its R cycle");
    end
    if (closed_then_served == 0) begin
      fail("directed cases never served a thread that joined by a closed lock-read");
    end
    if (pulse_entries == 0) fail("directed case 1 never took an entry after a pulse");
    if (early_held == 0) fail("directed case 1 never held a first pass before a request");
    if (after_write_skips == 0) fail("directed case 4 never replayed a closed lock-read");
    if (NUM_THREADS > 2 && closed_foreign == 0) begin
      fail("directed case 5 never issued a first pass past another thread's closed bank");
    end

    rst_n      = 1'b0;
    head_valid = '0;
    head_sum   = '0;
    vec_sum    = '0;
    redirect   = '0;
    wdec       = '0;
    wake       = '0;
    irq_req    = '0;
    irq_next   = '0;
    irq_ie     = '0;
    dmem_req   = '0;
    lock_closed = '0;
    dbg        = '0;
    vec_ready  = 1'b0;
    run_ctl    = '0;
    sched_cfg  = '0;
    cycle      = 0;
    turn       = '0;
    last_steal = '0;
    lock_read_gated       = 0;
    lock_read_closed      = 0;
    random_closed_behind  = 0;
    random_closed_same    = 0;
    queue_reset();
    decision_cycle_issues = 0;
    dbg_sent              = 0;
    dbg_done              = 0;
    dbg_ops               = 0;
    dbg_redirected        = 0;
    prev_cfg   = '0;
    for (int t = 0; t < MaxThreads; t++) begin
      model_state[t]  = TS_HALTED;
      halt_pending[t] = 0;
      stepping[t]     = 0;
      woken[t]        = 0;
      replay[t]       = 0;
      after_write[t]  = 0;
      redirect_due[t] = 0;
      head_gone[t]    = 0;
      issued[t]       = 0;
    end

    perf_issue_due = 0;
    perf_empty_due = 0;
    perf_tid_due   = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < Cycles; n++) begin
      if (n % 5000 == 0) set_phase(n / 5000);
      drive();
      #1;
      step_model();
      @(negedge clk);
    end

    $display("seed %0d threads %0d cycles %0d", seed, NUM_THREADS, Cycles);
    for (int t = 0; t < NUM_THREADS; t++) $display("  issued[%0d] %0d", t, issued[t]);
    $display("  steals %0d parks %0d abandons %0d waits %0d steps %0d", steals, parks, abandons,
             waits, steps_done);
    $display("  hazard stalls %0d memop holds %0d (early wake %0d, after write %0d)", hazard_stalls,
             memop_holds, early_wake_holds, after_write_holds);
    $display("  write micro-ops %0d, removed %0d, kept through a redirect %0d", write_issues,
             write_removed, write_redirected);
    $display("  lock-reads removed in E2 %0d, closed in E2 %0d", lock_read_gated,
             lock_read_closed);
    $display("  bank queue joins %0d, replays of waiting threads closed %0d, closed by a request",
             wait_joins, random_closed_behind);
    $display("    of the same cycle %0d", random_closed_same);
    $display("  issues removed in R after their decision cycle %0d", decision_cycle_issues);
    $display("  debug micro-ops %0d, kept through a redirect %0d", dbg_ops, dbg_redirected);
    if (dbg_ops == 0 || dbg_redirected == 0) fail("debug coverage goal missed");
    if (write_issues == 0 || write_removed == 0 || after_write_holds == 0 ||
        early_wake_holds == 0 || lock_read_gated == 0 || lock_read_closed == 0 ||
        decision_cycle_issues == 0) begin
      fail("memop coverage goal missed");
    end
    $display("  reserved thread: ready cycles %0d issues %0d longest interval %0d", resv_eligible,
             resv_issues, resv_worst);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
