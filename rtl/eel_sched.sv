`include "eel_assert.svh"

module eel_sched
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic         [MaxThreads-1:0] head_valid_i,
  input  pkt_summary_t [MaxThreads-1:0] head_sum_i,
  input  logic                          vec_ready_i,
  input  pkt_summary_t                  vec_sum_i,
  output grant_t                        grant_o,

  output pipe_t pipe_o,

  // only the valid, tid and outcome fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input redirect_t                  redirect_i,
  input wdec_t                      wdec_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic      [MaxThreads-1:0] wake_i,
  // only the valid, size, lock, tid and address fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input dmem_req_t [NumPorts-1:0]   dmem_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output bank_mask_t                closed_banks_o,
  input  logic      [NumPorts-1:0]  lock_closed_i,

  input  run_ctl_t                       run_ctl_i,
  input  sched_cfg_t                     sched_cfg_i,
  output thread_state_e [MaxThreads-1:0] state_o,
  output logic          [MaxThreads-1:0] fetch_en_o,
  output kill_t                          abandon_o,

  output logic perf_issue_o,
  output tid_t perf_issue_tid_o,
  output logic perf_empty_o,

  input  irq_req_t [MaxThreads-1:0] irq_req_i,
  input  logic     [MaxThreads-1:0] irq_next_i,
  input  logic     [MaxThreads-1:0] irq_ie_i,
  output vec_issue_t                vec_issue_o,
  output irq_req_t [MaxThreads-1:0] irq_req_o,
  output irq_req_t [MaxThreads-1:0] irq_park_o,
  input  dbg_req_t                  dbg_i
);

  typedef logic [MaxThreads-1:0] thread_vec_t;

  // stage occupancy
  logic          [ NumStages-1:0] valid_q;
  logic          [ NumStages-1:0] valid_d;
  tid_t          [ NumStages-1:0] tid_q;
  tid_t          [ NumStages-1:0] tid_d;
  logic          [ NumStages-1:0] wait_q;
  logic          [ NumStages-1:0] wait_d;
  logic          [ NumStages-1:0] first_q;
  logic          [ NumStages-1:0] first_d;
  logic          [ NumStages-1:0] mwr_q;
  logic          [ NumStages-1:0] mwr_d;
  logic          [ NumStages-1:0] irq_st_q;
  logic          [      StE1:StR] dbg_st_q;
  logic          [ NumStages-1:0] live;
  pkt_summary_t                   r_sum_q;
  pkt_summary_t                   r_sum_d;

  // packet that left W in the last cycle, decided on wdec_i now
  logic                           dec_valid_q;
  tid_t                           dec_tid_q;
  logic                           dec_first_q;
  logic                           dec_wait_q;
  logic                           dec_plain_q;
  thread_vec_t                    decided;

  // wake records
  logic                           wake_e3_q;
  logic                           wake_w_q;
  logic                           wake_dec_q;

  // removal events
  thread_vec_t                    exists;
  thread_vec_t                    redirect_kill;
  thread_vec_t                    wdec_kill;

  // per-thread occupancy and holds
  thread_vec_t                    in_r;
  thread_vec_t                    in_e1;
  thread_vec_t                    in_e2;
  thread_vec_t                    in_flight;
  thread_vec_t                    wait_hold;
  thread_vec_t                    entry_wait;
  thread_vec_t                    entry_wait_q;
  thread_vec_t                    entry_wait_d;
  thread_vec_t                    write_due;
  thread_vec_t                    woken;
  thread_vec_t                    met;
  bank_mask_t    [MaxThreads-1:0] sent_banks;
  thread_vec_t                    sent;
  thread_vec_t                    closed;

  // queue of threads waiting for a bank
  bank_mask_t    [MaxThreads-1:0] wait_banks_q;
  bank_mask_t    [MaxThreads-1:0] wait_banks_d;
  thread_vec_t   [MaxThreads-1:0] older_q;
  thread_vec_t   [MaxThreads-1:0] older_d;
  thread_vec_t                    wait_live;
  thread_vec_t                    waiting;
  logic          [ NumStages-1:0] wait_st_q;
  logic          [ NumStages-1:0] wait_st_d;
  logic                           wait_dec_q;
  thread_vec_t                    wait_park_q;
  thread_vec_t                    wait_park_d;
  bank_mask_t                     closed_r;
  bank_mask_t                     closed_e1_q;
  bank_mask_t                     closed_e2_q;
  logic          [2:0]            lock_valid_q;
  tid_t          [2:0]            lock_tid_q;
  logic          [2:0][2:0]       lock_bank_q;
  logic                           lock_now;
  tid_t                           lock_now_tid;
  logic          [2:0]            lock_now_bank;
  thread_vec_t                    head_memop;
  thread_vec_t                    hold;
  thread_vec_t                    head_cr_rd;

  // heads as the scheduler sees them, with the vector packet in place of the
  // reserved thread's queue head
  logic                           resv_en_q;
  tid_t                           resv_tid_q;
  logic                           vec_ready;
  thread_vec_t                    head_valid;
  pkt_summary_t  [MaxThreads-1:0] head_sum;

  // selection
  tid_t                           turn;
  thread_vec_t                    grant;
  logic                           issue;
  tid_t                           sel_tid;

  // memop write micro-op
  logic                           write_slot;
  tid_t                           write_tid;

  // thread control
  wdec_t                          thread_dec;
  thread_vec_t                    wait_done_q;
  thread_state_e [MaxThreads-1:0] state;
  thread_vec_t                    halt;
  thread_vec_t                    step;
  thread_vec_t                    woken_park;
  thread_vec_t                    replay;

  // interrupt entry and debug micro-ops
  irq_req_t      [MaxThreads-1:0] irq_req;
  thread_vec_t                    irq_owed;
  thread_vec_t                    memop_free;
  thread_vec_t                    irq_hold;
  thread_vec_t                    irq_live;
  thread_vec_t                    vec_sel;
  thread_vec_t                    vec_early;
  thread_vec_t                    vec_owed;
  thread_vec_t                    entry_hold;
  logic                           marker_slot;
  tid_t                           marker_tid;
  logic                           dbg_slot;
  logic                           dbg_sent;
  logic                           op_slot;
  tid_t                           op_tid;

  // removal events
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      exists[t]        = t < NUM_THREADS;
      redirect_kill[t] = redirect_i.valid && redirect_i.tid == tid_t'(t);
      wdec_kill[t]     = wdec_i.valid && (wdec_i.park || wdec_i.exc) && wdec_i.tid == tid_t'(t);
    end
  end

  // Both removals come from flops of eel_flow, so they clear pipe_o in the
  // cycle they are seen and every E2 request stays a flop-to-port path. The
  // registered decision arrives one cycle after W and removes R to W. A
  // redirect spares the write micro-op, the entry micro-op and the debug
  // micro-op. The entry saves the committed PC in its own W, so a late
  // redirect of an older branch does not put it on a wrong path. A debug
  // micro-op is never fetched, and eel_ctl waits for its answer, so it must
  // reach W even when an owed redirect of its halted thread goes out.
  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      live[s] = valid_q[s] && !wdec_kill[tid_q[s]];
      if (s <= StE1 && redirect_kill[tid_q[s]] && !mwr_q[s] && !irq_st_q[s] && !dbg_st_q[s]) begin
        live[s] = 1'b0;
      end
      pipe_o[s].valid = live[s];
      pipe_o[s].tid   = tid_q[s];
    end
  end

  // occupancy per thread
  // The decided packet still counts as in flight and as a pending wait
  // until its outcome is seen.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      decided[t]   = dec_valid_q && dec_tid_q == tid_t'(t);
      in_r[t]      = valid_q[StR] && tid_q[StR] == tid_t'(t);
      in_e1[t]     = valid_q[StE1] && tid_q[StE1] == tid_t'(t);
      in_e2[t]     = valid_q[StE2] && tid_q[StE2] == tid_t'(t);
      in_flight[t] = decided[t];
      wait_hold[t] = decided[t] && dec_wait_q;
      write_due[t] = 1'b0;
      for (int s = 0; s < NumStages; s++) begin
        if (valid_q[s] && tid_q[s] == tid_t'(t)) begin
          in_flight[t] = 1'b1;
          wait_hold[t] |= wait_q[s];
          if (s <= StE3) begin
            write_due[t] |= first_q[s];
          end
        end
      end
    end
  end

  // entry hold of a wait
  // The reserved thread's entry micro-op may follow a wait, which keeps the
  // handler of a line that rises just after the wait within the latency
  // bound, and is held only in the wait's decision cycle. The hold is
  // registered from the stages of the last cycle, apart from a wait just
  // issued into R, to keep it off the grant path. A thread whose reservation
  // has just ended is safe with it, because the entry finishes the wait.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic reserved;
      logic reserved_next;

      reserved        = resv_en_q && resv_tid_q == tid_t'(t);
      reserved_next   = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == tid_t'(t);
      entry_wait_d[t] = live[StW] && tid_q[StW] == tid_t'(t) && wait_q[StW];
      for (int s = StR; s < StW; s++) begin
        entry_wait_d[t] |= live[s] && tid_q[s] == tid_t'(t) && wait_q[s] && !reserved_next;
      end
      entry_wait[t] = entry_wait_q[t] || (in_r[t] && wait_q[StR] && !reserved);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wait_q <= '0;
    end else begin
      entry_wait_q <= entry_wait_d;
    end
  end

  // wait finished by an entry
  // A committed wait with an entry micro-op of its thread behind it leaves
  // the thread RUNNING, and the entry saves the packet after the wait in ELR,
  // as if the request had woken the thread at once. The micro-op is
  // cancelled only if an older packet cleared IE, which needs packets issued
  // under an earlier reservation. Its decision is then passed on as the
  // committed wait, so that the thread still waits.
  always_comb begin
    thread_dec         = wdec_i;
    thread_dec.is_wait = wdec_i.is_wait && !irq_live[wdec_i.tid];
    if (wdec_i.valid && wdec_i.exc && wdec_i.cause == CauseIrqCancel &&
        wait_done_q[wdec_i.tid]) begin
      thread_dec.exc     = 1'b0;
      thread_dec.commit  = 1'b1;
      thread_dec.is_wait = 1'b1;
    end
  end

  // The record lasts until the micro-op has left W, whose decision is seen
  // in the cycle after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_done_q <= '0;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (wdec_i.valid && wdec_i.tid == tid_t'(t) && wdec_i.is_wait && irq_live[t]) begin
          wait_done_q[t] <= 1'b1;
        end else if (!irq_live[t]) begin
          wait_done_q[t] <= 1'b0;
        end
      end
    end
  end

  // woken as the memop hold of dynamic mode sees it
  // A thread counts as woken from the cycle its wake is recorded for a packet
  // in E3, W or the cycle after W, before the park is seen, until it
  // re-issues or commits.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      woken[t] = replay[t] ||
                 (state[t] == TS_PARKED && woken_park[t]) ||
                 (valid_q[StE3] && tid_q[StE3] == tid_t'(t) && wake_e3_q) ||
                 (valid_q[StW] && tid_q[StW] == tid_t'(t) && wake_w_q) ||
                 (dec_valid_q && dec_tid_q == tid_t'(t) && wake_dec_q);
    end
  end

  // data requests in E2
  // A lock-read holds its bank until the write-unlock four cycles later, so a
  // TCM request of another thread in the three cycles between meets the lock
  // if it touches that bank. A retried lock-read still counts as a lock.
  always_comb begin
    lock_now      = 1'b0;
    lock_now_tid  = '0;
    lock_now_bank = '0;
    sent          = '0;
    met           = '0;
    sent_banks    = '0;
    for (int p = 0; p < NumPorts; p++) begin
      logic [2:0] first;
      logic [2:0] last;
      logic       tcm;

      // an unaligned doubleword also touches the next bank
      first = dmem_req_i[p].addr[5:3];
      last  = first + 3'(dmem_req_i[p].size == SZ_D && dmem_req_i[p].addr[2:0] != '0);
      tcm   = dmem_req_i[p].addr[31:18] == '0;
      if (dmem_req_i[p].valid && dmem_req_i[p].lock) begin
        lock_now      = 1'b1;
        lock_now_tid  = dmem_req_i[p].tid;
        lock_now_bank = first;
      end
      if (dmem_req_i[p].valid) begin
        sent[dmem_req_i[p].tid] = 1'b1;
        if (tcm) begin
          sent_banks[dmem_req_i[p].tid][first] = 1'b1;
          sent_banks[dmem_req_i[p].tid][last]  = 1'b1;
        end
        for (int k = 0; k < 3; k++) begin
          if (tcm && lock_valid_q[k] && lock_tid_q[k] != dmem_req_i[p].tid &&
              (lock_bank_q[k] == first || lock_bank_q[k] == last)) begin
            met[dmem_req_i[p].tid] = 1'b1;
          end
        end
      end
    end
    for (int t = 0; t < MaxThreads; t++) begin
      closed[t]     = lock_closed_i != '0 && tid_q[StE2] == tid_t'(t);
      head_memop[t] = head_sum_i[t].has_memop;
    end
  end

  // waiting threads
  // A thread waits while the packet that met a lock or had its lock-read
  // closed is in flight, parked or woken, and while its replay is in flight.
  // A replay that is decided without a park ends the wait, which for a memop
  // first pass is the cycle before its write-unlock.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic park_now;

      park_now       = dec_valid_q && dec_tid_q == tid_t'(t) && wait_dec_q && wdec_i.valid &&
                       wdec_i.park;
      wait_park_d[t] = park_now || (wait_park_q[t] && (state[t] == TS_PARKED || replay[t]));
      wait_live[t]   = (wait_park_q[t] && (state[t] == TS_PARKED || replay[t])) || park_now;
      for (int s = 0; s < NumStages; s++) begin
        wait_live[t] |= valid_q[s] && tid_q[s] == tid_t'(t) && wait_st_q[s];
      end
      waiting[t] = wait_live[t] && wait_banks_q[t] != '0;
    end
  end

  // A thread joins the queue as its youngest member. It waits on every TCM
  // bank of the packet's requests, not only on the bank that met the lock,
  // because a packet on two banks is served only when both are free. A
  // replay that sends its requests takes their banks, which drops the other
  // banks that a closed lock-read left it, and a younger packet of the
  // thread only adds banks.
  always_comb begin
    older_d = older_q;
    for (int t = 0; t < MaxThreads; t++) begin
      logic replay_e2;

      replay_e2       = valid_q[StE2] && tid_q[StE2] == tid_t'(t) && wait_st_q[StE2];
      wait_banks_d[t] = wait_live[t] ? wait_banks_q[t] : '0;
      if (closed[t]) begin
        wait_banks_d[t] = waiting[t] ? wait_banks_q[t] : closed_e2_q;
      end else if (sent[t] && (met[t] || (replay_e2 && waiting[t]))) begin
        wait_banks_d[t] = waiting[t] && !replay_e2 ? wait_banks_q[t] | sent_banks[t] :
                                                     sent_banks[t];
      end

      if ((closed[t] || met[t]) && !waiting[t]) begin
        for (int u = 0; u < MaxThreads; u++) begin
          older_d[u][t] = (u != t);
          older_d[t][u] = 1'b0;
        end
      end
    end
  end

  // banks closed to the memop first pass in R
  // Taken from the queue and from the requests of this cycle, so that the
  // lock-read in E1 sees every access that met a lock up to the cycle before.
  // Only the threads ahead of it in the queue close it, and the reserved
  // thread is never closed.
  always_comb begin
    tid_t r;
    tid_t e;

    r        = tid_q[StR];
    e        = tid_q[StE2];
    closed_r = '0;
    for (int u = 0; u < MaxThreads; u++) begin
      if (tid_t'(u) != r && waiting[u] && (older_q[u][r] || !waiting[r])) begin
        closed_r |= wait_banks_q[u];
      end
    end
    if (e != r && met[e] && (waiting[e] ? older_q[e][r] || !waiting[r] : !waiting[r])) begin
      closed_r |= sent_banks[e];
    end
    if (!valid_q[StR] || !first_q[StR] ||
        (sched_cfg_i.resv_en && sched_cfg_i.resv_tid == r)) begin
      closed_r = '0;
    end
  end

  assign closed_banks_o = valid_q[StE1] && first_q[StE1] ? closed_e1_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_banks_q <= '0;
      older_q      <= '0;
      closed_e1_q  <= '0;
      closed_e2_q  <= '0;
      lock_valid_q <= '0;
      lock_tid_q   <= '0;
      lock_bank_q  <= '0;
    end else begin
      wait_banks_q <= wait_banks_d;
      older_q      <= older_d;
      closed_e1_q  <= closed_r;
      closed_e2_q  <= closed_banks_o;
      lock_valid_q <= {lock_valid_q[1:0], lock_now};
      lock_tid_q   <= {lock_tid_q[1:0], lock_now_tid};
      lock_bank_q  <= {lock_bank_q[1:0], lock_now_bank};
    end
  end

  // vector packet
  // The ready flag of eel_fetch is registered from the reservation of the
  // last cycle, so it is not used in the cycle after a reservation change.
  assign vec_ready = vec_ready_i && sched_cfg_i.resv_en == resv_en_q &&
                     sched_cfg_i.resv_tid == resv_tid_q;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      head_valid[t] = vec_sel[t] ? vec_ready : head_valid_i[t];
      head_sum[t]   = vec_sel[t] ? vec_sum_i : head_sum_i[t];
    end
  end

  // holds other than the hazards and the memop hold
  // The control-register read hold of an entry counts only for the vector
  // packet, because an entry in flight holds a queue head anyway. It takes
  // the vector summary, so the select of the head summaries stays off the
  // issue hold.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      hold[t] = state[t] != TS_RUNNING ||
                wait_hold[t] ||
                redirect_kill[t] ||
                wdec_kill[t] ||
                halt[t] ||
                run_ctl_i.halt[t] ||
                irq_hold[t] ||
                write_due[t] ||
                (step[t] && in_flight[t]);
      head_cr_rd[t] = vec_sum_i.cr_rd;
    end
  end

  // first passes that only a memop hold or a hazard keeps back
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      memop_free[t] = head_valid[t] && head_sum[t].has_memop && !hold[t];
    end
  end

  eel_sched_issue #(
    .NUM_THREADS(NUM_THREADS)
  ) u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .head_valid_i (head_valid),
    .head_sum_i   (head_sum),
    .r_sum_i      (r_sum_q),
    .in_r_i       (in_r),
    .in_e1_i      (in_e1),
    .in_e2_i      (in_e2),
    .hold_i       (hold),
    .woken_i      (woken),
    .replay_i     (replay),
    .entry_hold_i (entry_hold),
    .slot_taken_i (write_slot || op_slot),
    .write_issue_i(write_slot),
    .write_tid_i  (write_tid),
    .sched_cfg_i  (sched_cfg_i),
    .turn_o       (turn),
    .issue_o      (issue),
    .sel_tid_o    (sel_tid),
    .grant_o      (grant)
  );

  eel_sched_thread #(
    .NUM_THREADS(NUM_THREADS)
  ) u_thread (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wdec_i       (thread_dec),
    .dec_first_i  (dec_first_q),
    .wake_dec_i   (wake_dec_q),
    .wake_i       (wake_i),
    .in_flight_i  (in_flight),
    .grant_i      (grant),
    .run_ctl_i    (run_ctl_i),
    .irq_req_i    (irq_req),
    .irq_ie_i     (irq_ie_i),
    .marker_slot_i(marker_slot),
    .marker_tid_i (marker_tid),
    .state_o      (state),
    .halt_o       (halt),
    .step_o       (step),
    .woken_o      (woken_park),
    .replay_o     (replay),
    .fetch_en_o   (fetch_en_o),
    .abandon_o    (abandon_o)
  );

  eel_sched_irq #(
    .NUM_THREADS(NUM_THREADS)
  ) u_irq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .irq_req_i    (irq_req_i),
    .irq_next_i   (irq_next_i),
    .irq_ie_i     (irq_ie_i),
    .dbg_i        (dbg_i),
    .vec_ready_i  (vec_ready),
    .sched_cfg_i  (sched_cfg_i),
    .run_halt_i   (run_ctl_i.halt),
    .turn_i       (turn),
    .state_i      (state),
    .halt_i       (halt),
    .step_i       (step),
    .head_valid_i (head_valid_i),
    .head_memop_i (head_memop),
    .stage_valid_i(valid_q),
    .stage_tid_i  (tid_q),
    .stage_irq_i  (irq_st_q),
    .stage_mwr_i  (mwr_q),
    .decided_i    (decided & {MaxThreads{dec_plain_q}}),
    .write_due_i  (write_due),
    .wait_hold_i  (entry_wait),
    .wdec_kill_i  (wdec_kill),
    .head_cr_rd_i (head_cr_rd),
    .memop_free_i (memop_free),
    .write_slot_i (write_slot),
    .issue_i      (issue),
    .sel_tid_i    (sel_tid),
    .grant_i      (grant),
    .wdec_i       (wdec_i),
    .irq_hold_o   (irq_hold),
    .irq_live_o   (irq_live),
    .vec_sel_o    (vec_sel),
    .vec_early_o  (vec_early),
    .vec_owed_o   (vec_owed),
    .entry_hold_o (entry_hold),
    .irq_req_o    (irq_req),
    .irq_owed_o   (irq_owed),
    .irq_park_o   (irq_park_o),
    .marker_slot_o(marker_slot),
    .marker_tid_o (marker_tid),
    .dbg_slot_o   (dbg_slot),
    .dbg_sent_o   (dbg_sent),
    .op_slot_o    (op_slot),
    .op_tid_o     (op_tid)
  );

  // write micro-op
  // A first pass in E3 was issued four cycles ago in its own turn, so this
  // turn belongs to its write micro-op. It takes no ready check and pops
  // nothing from fetch. A first pass removed in this cycle takes its write
  // micro-op with it.
  assign write_slot = live[StE3] && first_q[StE3];
  assign write_tid = tid_q[StE3];

  assign state_o = state;

  // performance events
  // The select ends late in the cycle, so the events leave from flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_issue_o     <= 1'b0;
      perf_issue_tid_o <= '0;
      perf_empty_o     <= 1'b0;
    end else begin
      perf_issue_o     <= issue;
      perf_issue_tid_o <= sel_tid;
      perf_empty_o     <= !issue && !write_slot;
    end
  end

  // eel_flow claims the buffer only for a handler that runs ahead of its micro-op
  assign vec_issue_o.valid = issue && vec_early[sel_tid];
  assign vec_issue_o.tid   = sel_tid;

  // eel_fetch builds the entry micro-op with the line of the request taken here
  assign irq_req_o = irq_req;

  // grant to eel_fetch
  always_comb begin
    grant_o.head  = grant & ~vec_sel;
    grant_o.vec   = issue && vec_sel[sel_tid];
    grant_o.write = write_slot;
    grant_o.dbg   = op_slot && dbg_slot;
    grant_o.irq   = op_slot && !dbg_slot;
    grant_o.tid   = tid_d[StR];
  end

  // R-stage summary, a copy of the one eel_fetch registers with its packet
  always_comb begin
    r_sum_d = '0;
    if (write_slot) begin
      r_sum_d.is_wait = wait_q[StE3];
    end else if (op_slot && dbg_slot) begin
      r_sum_d = dbg_summary(dbg_i.write, dbg_i.cr, dbg_i.num);
    end else if (issue) begin
      r_sum_d = head_sum[sel_tid];
    end
  end

  // next stage occupancy
  always_comb begin
    valid_d[StR] = issue || write_slot || op_slot;
    tid_d[StR]   = write_slot ? write_tid : op_slot ? op_tid : sel_tid;
    wait_d[StR]  = write_slot ? wait_q[StE3] : !op_slot && head_sum[sel_tid].is_wait;
    first_d[StR] = issue && head_sum[sel_tid].has_memop;
    mwr_d[StR]   = write_slot;
    for (int s = StE1; s < NumStages; s++) begin
      valid_d[s] = live[s-1];
      tid_d[s]   = tid_q[s-1];
      wait_d[s]  = wait_q[s-1];
      first_d[s] = first_q[s-1];
      mwr_d[s]   = mwr_q[s-1];
    end
  end

  // packets of waiting threads
  // The replay of a waiting thread is marked at its issue, and a packet leaves
  // E2 marked when it met a lock, had its lock-read closed or was marked.
  always_comb begin
    wait_st_d[StR] = issue && replay[sel_tid] && wait_park_q[sel_tid];
    for (int s = StE1; s < NumStages; s++) begin
      wait_st_d[s] = wait_st_q[s-1];
    end
    wait_st_d[StE3] = wait_st_q[StE2] || lock_closed_i != '0 || met[tid_q[StE2]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      tid_q       <= '0;
      wait_q      <= '0;
      first_q     <= '0;
      mwr_q       <= '0;
      wait_st_q   <= '0;
      wait_dec_q  <= 1'b0;
      wait_park_q <= '0;
      irq_st_q    <= '0;
      dbg_st_q    <= '0;
      dec_valid_q <= 1'b0;
      dec_tid_q   <= '0;
      dec_first_q <= 1'b0;
      dec_wait_q  <= 1'b0;
      dec_plain_q <= 1'b0;
      resv_en_q   <= 1'b0;
      resv_tid_q  <= '0;
      r_sum_q     <= '0;
    end else begin
      valid_q       <= valid_d;
      tid_q         <= tid_d;
      wait_q        <= wait_d;
      first_q       <= first_d;
      mwr_q         <= mwr_d;
      wait_st_q     <= wait_st_d;
      wait_dec_q    <= wait_st_q[StW];
      wait_park_q   <= wait_park_d;
      irq_st_q[StR] <= !write_slot && op_slot && !dbg_slot;
      for (int s = StE1; s < NumStages; s++) begin
        irq_st_q[s] <= irq_st_q[s-1];
      end
      dbg_st_q[StR]  <= grant_o.dbg;
      dbg_st_q[StE1] <= dbg_st_q[StR];
      dec_valid_q <= live[StW];
      dec_tid_q   <= tid_q[StW];
      dec_first_q <= first_q[StW];
      dec_wait_q  <= wait_q[StW];
      dec_plain_q <= !irq_st_q[StW] && !mwr_q[StW];
      resv_en_q   <= sched_cfg_i.resv_en;
      resv_tid_q  <= sched_cfg_i.resv_tid;
      r_sum_q     <= r_sum_d;
    end
  end

  // wake record of the packets in E3, W and the cycle after W
  // A lock-read closed by eel_du is answered RETRY in W, so its packet takes
  // a wake in E2 and replays as soon as it has parked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_e3_q  <= 1'b0;
      wake_w_q   <= 1'b0;
      wake_dec_q <= 1'b0;
    end else begin
      wake_e3_q  <= wake_i[tid_q[StE2]] || lock_closed_i != '0;
      wake_w_q   <= wake_e3_q || wake_i[tid_q[StE3]];
      wake_dec_q <= wake_w_q || wake_i[tid_q[StW]];
    end
  end

`ifndef SYNTHESIS
  // interrupt latency of the reserved thread
  // Counted from the cycle in which the routed request reaches this unit, two
  // cycles after the line, to the issue of the handler's first packet from the
  // vector buffer. The count is dropped when the request, IE or the
  // configuration changes, or the buffer was not ready. An entry clears IE in
  // its W, so the count goes on from its decision until the handler issues.
  // A request that went away while its micro-op was in flight is not owed an
  // entry once that micro-op is removed without one. The count then restarts
  // from the arrival of the request now seen, which may be another line. A
  // request kept by eel_sched_irq counts as seen until its micro-op is sent.
  localparam int unsigned IrqBudget = 10;

  logic       irq_timing_q;
  logic [3:0] irq_wait_q;
  logic       irq_seen;
  logic       irq_done;
  logic       irq_entered;
  logic       irq_entered_q;
  logic       irq_seen_q;
  logic       irq_lapsed_q;
  logic       irq_dropped;
  logic [3:0] irq_age_q;
  tid_t       resv;
  sched_cfg_t irq_cfg_q;

  assign resv = sched_cfg_i.resv_tid;
  assign irq_seen = sched_cfg_i.resv_en && irq_req[resv].valid && irq_ie_i[resv] &&
                    state[resv] != TS_HALTED && !step[resv] && !halt[resv] &&
                    !run_ctl_i.halt[resv];
  assign irq_done = issue && sel_tid == resv && vec_sel[resv];
  assign irq_entered = wdec_i.valid && wdec_i.exc && wdec_i.cause[7] && wdec_i.tid == resv &&
                       irq_seen_q;
  assign irq_dropped = irq_lapsed_q && !irq_live[resv] && !vec_owed[resv] && !irq_entered &&
                       !irq_entered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_timing_q  <= 1'b0;
      irq_wait_q    <= '0;
      irq_cfg_q     <= '0;
      irq_entered_q <= 1'b0;
      irq_seen_q    <= 1'b0;
      irq_lapsed_q  <= 1'b0;
      irq_age_q     <= 4'd1;
    end else begin
      irq_cfg_q  <= sched_cfg_i;
      irq_seen_q <= irq_seen;

      // age of the request now seen
      if (!irq_seen) begin
        irq_age_q <= 4'd1;
      end else if (irq_age_q != 4'hF) begin
        irq_age_q <= irq_age_q + 4'd1;
      end

      if (!irq_timing_q || irq_dropped) begin
        irq_lapsed_q <= 1'b0;
      end else if (!irq_seen) begin
        irq_lapsed_q <= 1'b1;
      end

      if (irq_done || state[resv] != TS_RUNNING || halt[resv] || !irq_timing_q) begin
        irq_entered_q <= 1'b0;
      end else if (irq_entered) begin
        irq_entered_q <= 1'b1;
      end
      if (!irq_timing_q) begin
        irq_timing_q <= irq_seen && vec_ready && !irq_live[resv] && irq_cfg_q == sched_cfg_i;
        irq_wait_q   <= 4'd1;
      end else if (irq_dropped) begin
        irq_timing_q <= irq_seen && vec_ready && irq_cfg_q == sched_cfg_i && !halt[resv];
        irq_wait_q   <= irq_age_q;
      end else if (irq_done ||
                   !(irq_seen || irq_live[resv] || vec_owed[resv] || irq_entered ||
                     irq_entered_q) ||
                   !vec_ready || irq_cfg_q != sched_cfg_i || halt[resv]) begin
        irq_timing_q <= 1'b0;
      end else begin
        irq_wait_q <= irq_wait_q + 4'd1;
      end
    end
  end

  `EEL_ASSERT(IrqLatency, !irq_timing_q || irq_wait_q <= 4'(IrqBudget))
  `EEL_ASSERT(VecOwedIdle, (vec_owed & (in_r | in_e1 | in_e2)) == '0)
  `EEL_COVER(IrqFastIssue, irq_done)

  // reservation bound
  // The bound restarts for three cycles after a configuration change, because
  // a packet issued under the old configuration in a foreign turn can still
  // hold the first own turn by its result distance. Interrupt cycles, those of
  // a kept request included, are left to IrqLatency. So is the own turn that
  // the entry hold takes from a memop first pass, and ResvHeldEntry checks
  // that the thread's entry micro-op then follows by the next own turn. Only
  // a park or exception decision of the thread, which removes the held
  // packet, a halt, a step or a change of the reservation may end the wait
  // for it.
  sched_cfg_t cfg_prev_q;
  logic [1:0] cfg_age_q;
  logic [1:0] cfg_age;
  logic       resv_ready;
  logic       resv_held;
  logic       held_end;
  logic       held_wait_q;
  logic [2:0] held_age_q;
  logic       resv_eligible;
  logic       resv_eligible_q;
  logic       resv_turn_q;
  logic       resv_entered;
  logic [2:0] resv_missed;
  logic [2:0] resv_missed_q;

  always_comb begin
    if (sched_cfg_i != cfg_prev_q) begin
      cfg_age = '0;
    end else if (cfg_age_q != 2'd3) begin
      cfg_age = cfg_age_q + 2'd1;
    end else begin
      cfg_age = cfg_age_q;
    end

    resv_ready = sched_cfg_i.resv_en && exists[resv] && cfg_age == 2'd3 &&
                 state[resv] == TS_RUNNING && head_valid[resv] &&
                 !redirect_kill[resv] && !wdec_kill[resv] &&
                 !halt[resv] && !run_ctl_i.halt[resv] && !step[resv] &&
                 !wait_hold[resv] && !(irq_req[resv].valid && irq_ie_i[resv]) &&
                 !irq_owed[resv] && !irq_live[resv];
    resv_held = resv_ready && turn == resv && entry_hold[resv] && head_sum[resv].has_memop &&
                !write_due[resv];
    resv_eligible = resv_ready && !resv_held;
    held_end = (grant_o.irq && grant_o.tid == resv) || wdec_kill[resv] || halt[resv] ||
               run_ctl_i.halt[resv] || step[resv] || sched_cfg_i.resv_en != cfg_prev_q.resv_en ||
               sched_cfg_i.resv_tid != cfg_prev_q.resv_tid;

    // an issue is judged in R, where write micro-ops count and entry micro-ops do not
    resv_entered = valid_q[StR] && tid_q[StR] == resv_tid_q && !irq_st_q[StR];
    resv_missed  = (resv_eligible_q && !resv_entered) ? resv_missed_q + 3'd1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_prev_q      <= '0;
      cfg_age_q       <= '0;
      resv_eligible_q <= 1'b0;
      resv_turn_q     <= 1'b0;
      resv_missed_q   <= '0;
      held_wait_q     <= 1'b0;
      held_age_q      <= '0;
    end else begin
      cfg_prev_q      <= sched_cfg_i;
      cfg_age_q       <= cfg_age;
      resv_eligible_q <= resv_eligible;
      resv_turn_q     <= turn == resv;
      resv_missed_q   <= resv_missed;
      // a second hold while the first waits does not restart the count
      if (held_wait_q && !held_end) begin
        held_age_q <= held_age_q + 3'(held_age_q != 3'd7);
      end else begin
        held_wait_q <= resv_held;
        held_age_q  <= 3'd1;
      end
    end
  end

  `EEL_ASSERT(ResvBound, resv_missed < 3'd4)
  `EEL_ASSERT(ResvHeldEntry, !(held_wait_q && !held_end && held_age_q >= 3'd4))
  `EEL_ASSERT(ResvEligibleIssues, !(resv_eligible_q && resv_turn_q) || resv_entered)
  `EEL_ASSERT(ResvNotForeignTurn, !(resv_en_q && resv_entered) || resv_turn_q)
  `EEL_ASSERT(ResvTurnKept, !(resv_en_q && resv_turn_q && valid_q[StR]) ||
                            tid_q[StR] == resv_tid_q)

  // scoreboard shadow
  // The stages after R are tracked apart from valid_q and removed by the stage
  // control rules. A packet in R is checked against every older packet of its
  // thread, removed in this cycle or not, and its distance to a packet in
  // stage s is s.
  localparam int unsigned ShortDistance = 2;
  localparam int unsigned LongDistance = 4;
  localparam int unsigned StoreDistance = 3;

  typedef struct packed {
    logic                valid;
    tid_t                tid;
    logic                mwr;
    logic                irq;
    logic                dbg;
    reg_mask_t           wr_short;
    reg_mask_t           wr_long;
    logic [NumPreds-1:0] pwr_short;
    logic [NumPreds-1:0] pwr_long;
    logic                usr_wr;
    logic                hist_wr;
    logic                cr_wr;
  } shadow_t;

  shadow_t [NumStages-1:0]    shadow;
  shadow_t [NumStages-1:StE1] shadow_q;
  logic    [NumStages-1:0]    shadow_live;
  logic                       shadow_mismatch;
  logic                       sb_short_hit;
  logic                       sb_long_hit;
  logic                       sb_store_hit;

  always_comb begin
    shadow[StR] = '{
      valid: valid_q[StR],
      tid: tid_q[StR],
      mwr: mwr_q[StR],
      irq: irq_st_q[StR],
      dbg: dbg_st_q[StR],
      wr_short: r_sum_q.wr_short,
      wr_long: r_sum_q.wr_long,
      pwr_short: r_sum_q.pwr_short,
      pwr_long: r_sum_q.pwr_long,
      usr_wr: r_sum_q.usr_wr,
      hist_wr: r_sum_q.hist_wr,
      cr_wr: r_sum_q.cr_wr
    };
    for (int s = StE1; s < NumStages; s++) begin
      shadow[s] = shadow_q[s];
    end

    shadow_mismatch = 1'b0;
    for (int s = 0; s < NumStages; s++) begin
      shadow_live[s] = shadow[s].valid && !wdec_kill[shadow[s].tid] &&
                       !(s <= StE1 && redirect_kill[shadow[s].tid] && !shadow[s].mwr &&
                         !shadow[s].irq && !shadow[s].dbg);
      shadow_mismatch |= pipe_o[s].valid != shadow_live[s];
      shadow_mismatch |= shadow_live[s] && pipe_o[s].tid != shadow[s].tid;
    end

    sb_short_hit = 1'b0;
    sb_long_hit  = 1'b0;
    sb_store_hit = 1'b0;
    for (int s = StE1; s < NumStages; s++) begin
      logic older;
      logic short_hit;
      logic long_hit;

      older     = shadow[StR].valid && shadow[s].valid && shadow[s].tid == shadow[StR].tid;
      short_hit = |(r_sum_q.rd_mask & shadow[s].wr_short) ||
                  |(r_sum_q.prd_mask & shadow[s].pwr_short);
      long_hit  = |(r_sum_q.rd_mask & shadow[s].wr_long) ||
                  |(r_sum_q.prd_mask & shadow[s].pwr_long) ||
                  (r_sum_q.usr_rd && shadow[s].usr_wr) ||
                  (r_sum_q.hist_rd && shadow[s].hist_wr) ||
                  (r_sum_q.cr_rd && shadow[s].cr_wr);
      sb_short_hit |= older && short_hit && s < ShortDistance;
      sb_long_hit  |= older && long_hit && s < LongDistance;
      sb_store_hit |= older && (r_sum_q.has_store || r_sum_q.has_memop) &&
                      !mwr_q[StR] && s < StoreDistance;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      for (int s = StE1; s < NumStages; s++) begin
        shadow_q[s]       <= shadow[s-1];
        shadow_q[s].valid <= shadow_live[s-1];
      end
    end
  end

  `EEL_ASSERT(ShadowPipe, !shadow_mismatch)
  `EEL_ASSERT(ShortResultDistance, !sb_short_hit)
  `EEL_ASSERT(LongResultDistance, !sb_long_hit)
  `EEL_ASSERT(StoreAfterOlder, !sb_store_hit)

  // entry micro-op and handler packet under redirects
  // The records follow the grants to eel_fetch. An entry micro-op leaves R to
  // W only by a park or exception of its thread. A redirect of the reserved
  // thread must never reach a handler packet taken from the vector buffer,
  // because the claim of eel_flow would then keep the younger packets with no
  // handler packet among them. eel_flow holds an owed redirect for that.
  logic [NumStages-1:0] entry_q;
  logic [NumStages-1:0] handler_q;
  tid_t [NumStages-1:0] track_tid_q;
  logic                 entry_lost;
  logic                 handler_redirected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      handler_q   <= '0;
      track_tid_q <= '0;
    end else begin
      entry_q[StR]     <= grant_o.irq;
      handler_q[StR]   <= grant_o.vec;
      track_tid_q[StR] <= grant_o.tid;
      for (int s = StE1; s < NumStages; s++) begin
        entry_q[s]     <= entry_q[s-1] && !wdec_kill[track_tid_q[s-1]];
        handler_q[s]   <= handler_q[s-1] && pipe_o[s-1].valid;
        track_tid_q[s] <= track_tid_q[s-1];
      end
    end
  end

  always_comb begin
    entry_lost         = 1'b0;
    handler_redirected = 1'b0;
    for (int s = 0; s < NumStages; s++) begin
      entry_lost |= entry_q[s] && !wdec_kill[track_tid_q[s]] &&
                    !(pipe_o[s].valid && pipe_o[s].tid == track_tid_q[s]);
      handler_redirected |= s <= StE1 && handler_q[s] && redirect_kill[track_tid_q[s]] &&
                            !wdec_kill[track_tid_q[s]];
    end
  end

  `EEL_ASSERT(EntryOnlyDecisionRemoves, !entry_lost)
  `EEL_ASSERT(HandlerNotRedirected, !handler_redirected)

  // debug micro-op
  // The record follows the debug grants to eel_fetch and is never cleared, so
  // a debug micro-op removed by any rule on its way from R to W is seen. Its
  // halted thread has no other packet in flight, and eel_flow checks the
  // commit in W.
  logic [NumStages-1:0] debug_q;
  tid_t                 debug_tid_q;
  logic                 debug_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debug_q     <= '0;
      debug_tid_q <= '0;
    end else begin
      debug_q <= {debug_q[NumStages-2:0], grant_o.dbg};
      if (grant_o.dbg) begin
        debug_tid_q <= grant_o.tid;
      end
    end
  end

  always_comb begin
    debug_lost = 1'b0;
    for (int s = 0; s < NumStages; s++) begin
      debug_lost |= debug_q[s] && !(pipe_o[s].valid && pipe_o[s].tid == debug_tid_q);
    end
  end

  `EEL_ASSERT(DebugOneInFlight, !grant_o.dbg || debug_q == '0)
  `EEL_ASSERT(DebugNotRemoved, !debug_lost)

  // own turns in interleaved mode
  // An owner that nothing of its own holds issues in its turn. Of the holds on
  // a memop first pass only its own write pass and its own coming request may
  // cost it the turn. A lock-read closed in E1 costs turns only by its park.
  logic owner_free;
  logic owner_memop_held;

  always_comb begin
    logic reserved;

    reserved = sched_cfg_i.resv_en && sched_cfg_i.resv_tid == turn;
    owner_memop_held = head_sum[turn].has_memop &&
                       ((reserved && irq_next_i[turn] && irq_ie_i[turn] &&
                         !irq_req_i[turn].valid && !irq_live[turn]) ||
                        (!reserved && u_issue.after_write_q[turn]));
    owner_free = exists[turn] && head_valid[turn] && !hold[turn] && !u_issue.hazard[turn] &&
                 !owner_memop_held;
  end

  `EEL_ASSERT(TurnOwnerIssues, sched_cfg_i.dynamic || !owner_free || (issue && sel_tid == turn))

  // stage control
  `EEL_ASSERT(IssueRunning, !issue || state[sel_tid] == TS_RUNNING)
  `EEL_ASSERT(NoIssueAfterWait, !issue || !wait_hold[sel_tid])
  `EEL_ASSERT(NoIssueOnKill, !issue || !wdec_kill[sel_tid])
  `EEL_ASSERT(RStageFromIssue, valid_q[StR] |-> $past(issue || write_slot || op_slot) &&
                               $past(tid_d[StR]) == tid_q[StR])
  `EEL_ASSERT(PipeE1, valid_q[StE1] |-> $past(pipe_o[StR].valid) && $past(pipe_o[StR].tid)
                      == tid_q[StE1])
  `EEL_ASSERT(PipeE2, valid_q[StE2] |-> $past(pipe_o[StE1].valid) && $past(pipe_o[StE1].tid)
                      == tid_q[StE2])
  `EEL_ASSERT(PipeE3, valid_q[StE3] |-> $past(pipe_o[StE2].valid) && $past(pipe_o[StE2].tid)
                      == tid_q[StE3])
  `EEL_ASSERT(PipeW, valid_q[StW] |-> $past(pipe_o[StE3].valid) && $past(pipe_o[StE3].tid)
                     == tid_q[StW])
  `EEL_ASSERT(WdecAfterW, !wdec_i.valid || (dec_valid_q && wdec_i.tid == dec_tid_q))

  // memop passes
  `EEL_ASSERT(WriteOwnTurn, !write_slot || write_tid == turn)
  `EEL_ASSERT(WriteAfterFirst, valid_q[StR] && mwr_q[StR] |-> valid_q[StW] && first_q[StW]
                               && tid_q[StW] == tid_q[StR])
  // a first pass on a wrong path gets no decision, and its write micro-op goes on empty
  `EEL_ASSERT(WriteCancelled, valid_q[StE2] && mwr_q[StE2] |-> $past(
                              !(wdec_i.valid && !wdec_i.commit && wdec_i.tid == tid_q[StE1])))
  `EEL_ASSERT(FirstNotWrite, (first_q & mwr_q) == '0)
  `EEL_ASSERT_KNOWN(GrantKnown, grant_o)
  `EEL_ASSERT_KNOWN(PipeKnown, pipe_o)
  `EEL_ASSERT_KNOWN(StateKnown, state_o)

  for (genvar t = 0; t < MaxThreads; t++) begin : g_thread_checks
    `EEL_ASSERT(IdleUnlessRunning, state[t] == TS_RUNNING || !in_flight[t] || dbg_sent)
    `EEL_ASSERT(StepOnePacket, !(step[t] && in_flight[t] && grant[t]))
    `EEL_ASSERT(NothingBetweenPasses, !(grant[t] && write_due[t]))
  end
`endif

endmodule
