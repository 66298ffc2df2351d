module tb_flow
  import eel_pkg::*;
#(
    parameter int unsigned NUM_THREADS = 4
);

  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // one packet in flight with the inputs it needs at E1 and W
  typedef struct {
    logic                      bubble;
    tid_t                      tid;
    pkt_t                      pkt;
    opnd_t [NumSlots-1:0]      opnd;
    pres_t [NumSlots-1:0]      cmp;
    logic [NumPorts-1:0]       misalign;
    dstat_t [NumPorts-1:0]     dstat;
    logic [NumPreds-1:0][7:0]  preds;
    logic                      check_en;
    logic                      from_vector;
    logic [NumSlots-1:0]       want_en;
  } entry_t;

  // dut ports
  pkt_t                        r_pkt;
  pipe_t                       pipe;
  logic [NumPreds-1:0][7:0]    preds;
  opnd_t [NumSlots-1:0]        opnd;
  pres_t [NumSlots-1:0]        cmp_e1;
  logic [NumPorts-1:0]         misalign;
  logic [NumSlots-1:0]         en_e1;
  logic                        req_ok;
  flow_res_t                   flow_res;
  redirect_t                   redirect;
  loop_upd_t                   loop_upd;
  dstat_t [NumPorts-1:0]       dstat_w;
  wdec_t                       wdec;
  wdec_t                       wdec_q;
  run_ctl_t                    run_ctl;
  logic                        pc_wr_valid;
  tid_t                        pc_wr_tid;
  logic [31:0]                 pc_wr_data;
  logic [MaxThreads-1:0][31:0] arch_pc;
  sched_cfg_t                  sched_cfg;
  logic                        sched_wr_valid;
  logic [31:0]                 sched_wr_data;
  rf_trace_t                   rf_trace;
  trace_st_t [NumPorts-1:0]    st_w;
  trace_t                      trace;

  vec_issue_t                      vec_issue;
  logic [31:0]                     vec_pc;
  irq_req_t [MaxThreads-1:0]       irq_park;
  logic [MaxThreads-1:0]           irq_ie;
  logic [MaxThreads-1:0][31:0]     evb;
  logic [MaxThreads-1:0][3:0][31:0] run_loop;
  dbg_rsp_t                        dbg_rsp;

  eel_flow #(
    .NUM_THREADS(NUM_THREADS),
    .TRACE(1'b1)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_ni),
    .r_pkt_i(r_pkt),
    .pipe_i(pipe),
    .preds_i(preds),
    .usr_i(32'd1),
    .hist_i(32'h0000_00a5),
    .opnd_i(opnd),
    .cmp_e1_i(cmp_e1),
    .misalign_e1_i(misalign),
    .en_e1_o(en_e1),
    .req_ok_e1_o(req_ok),
    .flow_res_o(flow_res),
    .redirect_o(redirect),
    .loop_upd_o(loop_upd),
    .dstat_w_i(dstat_w),
    .wdec_o(wdec),
    .wdec_q_o(wdec_q),
    .run_ctl_i(run_ctl),
    .pc_wr_valid_i(pc_wr_valid),
    .pc_wr_tid_i(pc_wr_tid),
    .pc_wr_data_i(pc_wr_data),
    .pc_o(arch_pc),
    .sched_cfg_i(sched_cfg),
    .sched_wr_valid_o(sched_wr_valid),
    .sched_wr_data_o(sched_wr_data),
    .rf_trace_i(rf_trace),
    .st_w_i(st_w),
    .trace_o(trace),
    .vec_issue_i(vec_issue),
    .vec_pc_i(vec_pc),
    .irq_park_i(irq_park),
    .irq_ie_o(irq_ie),
    .evb_o(evb),
    .run_o(run_loop),
    .dbg_rsp_o(dbg_rsp)
  );

  // pipeline with the removal rules of the scheduler
  // A park or exception removes the thread's packets in every stage one cycle
  // after W, from the registered decision. A redirect spares a debug
  // micro-op, which is also granted in a redirect cycle.

  entry_t issue_q[$];
  entry_t stage[NumStages];
  logic [NumStages-1:0] stage_valid;
  int unsigned cycle;

  function automatic logic redirect_kills(tid_t tid);
    return redirect.valid && redirect.tid == tid;
  endfunction

  function automatic logic redirect_removes(entry_t e);
    return redirect_kills(e.tid) && !e.pkt.header.dbg;
  endfunction

  function automatic logic wdec_kills(tid_t tid);
    return wdec_q.valid && (wdec_q.park || wdec_q.exc) && wdec_q.tid == tid;
  endfunction

  always_comb begin
    for (int s = 0; s < NumStages; s++) begin
      pipe[s].valid = stage_valid[s] && !(s <= StE1 && redirect_removes(stage[s])) &&
                      !wdec_kills(stage[s].tid);
      pipe[s].tid = stage[s].tid;
    end
    r_pkt = stage[StR].pkt;
    opnd = stage[StE1].opnd;
    cmp_e1 = stage[StE1].cmp;
    misalign = pipe[StE1].valid ? stage[StE1].misalign : '0;
    preds = stage[StE1].preds;
    dstat_w = pipe[StW].valid ? stage[StW].dstat : '0;
  end

  always @(posedge clk) begin
    if (rst_ni) begin
      entry_t next;
      logic   issue;

      cycle <= cycle + 1;
      for (int s = NumStages - 1; s > 0; s--) begin
        stage[s] <= stage[s-1];
        stage_valid[s] <= pipe[s-1].valid;
      end
      issue = 1'b0;
      if (random_mode) begin
        next = fetch_next();
        issue = !next.bubble;
        stage[StR] <= next;
      end else if (issue_q.size() > 0) begin
        next = issue_q.pop_front();
        issue = !next.bubble && !redirect_removes(next) && !wdec_kills(next.tid);
        stage[StR] <= next;
      end
      stage_valid[StR] <= issue;

      // a handler packet taken from the vector buffer is reported as it issues
      vec_issue.valid <= issue && next.from_vector;
      vec_issue.tid <= next.tid;
      vec_pc <= next.pkt.header.pc;
    end
  end


  // random program with a fetch model and a reference of the committed state

  typedef enum int {
    K_PLAIN, K_JUMP, K_CMPJ, K_JUMPR, K_LOOP, K_TFRCR, K_TRAP, K_ILLEGAL, K_MISALIGN
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [1:0]  ends;
    logic [31:0] imm;
    logic [31:0] rs;
    logic [31:0] rt;
    logic        cond_en;
    logic        neg;
    logic [1:0]  cmp;
    logic        level;
    logic        regcount;
    int          cnt;
    int          cr;
    logic        mem;
  } prog_t;

  localparam int unsigned ProgWords = 128;

  logic                 random_mode = 1'b0;
  int unsigned          retry_pct = 10;
  prog_t                prog[ProgWords];
  logic [31:0]          fetch_pc[MaxThreads];
  logic [3:0][31:0]     fetch_loop[MaxThreads];
  logic [31:0]          ref_pc[MaxThreads];
  logic [31:0]          ref_evb[MaxThreads];
  logic [3:0][31:0]     ref_loop[MaxThreads];
  int unsigned          ref_commits;
  int unsigned          ref_exceptions;
  int unsigned          ref_data_errors;
  int unsigned          owed_cycles;
  int unsigned          doomed_packets;
  int unsigned          predicted_loop_backs;
  int unsigned          enables_checked;

  function automatic logic [31:0] any_pc();
    return 32'($urandom_range(ProgWords - 1)) << 2;
  endfunction

  function automatic void make_program();
    for (int i = 0; i < ProgWords; i++) begin
      prog_t   p;
      int      roll;
      logic [31:0] pc;

      pc = 32'(i) << 2;
      p = '{kind: K_PLAIN, default: '0};
      roll = $urandom_range(99);
      if (roll < 12) p.kind = K_JUMP;
      else if (roll < 18) p.kind = K_CMPJ;
      else if (roll < 22) p.kind = K_JUMPR;
      else if (roll < 34) p.kind = K_LOOP;
      else if (roll < 40) p.kind = K_TFRCR;
      else if (roll < 42) p.kind = K_TRAP;
      else if (roll < 44) p.kind = K_ILLEGAL;
      else if (roll < 46) p.kind = K_MISALIGN;
      p.ends = 2'($urandom_range(3)) & 2'($urandom_range(3));
      p.imm = any_pc() - pc;
      p.rs = 32'($urandom_range(5));
      p.rt = 32'($urandom_range(5));
      p.cond_en = 1'($urandom_range(1));
      p.neg = 1'($urandom_range(1));
      p.cmp = 2'($urandom_range(2));
      p.level = 1'($urandom_range(1));
      p.regcount = 1'($urandom_range(1));
      p.cnt = $urandom_range(5);
      p.cr = $urandom_range(3);
      p.mem = $urandom_range(99) < 40;
      if (p.kind == K_JUMPR) p.rs = any_pc() | 32'($urandom_range(3));
      if (p.kind == K_TFRCR) p.rs = p.cr[0] ? 32'($urandom_range(5)) : any_pc();
      if (p.kind == K_LOOP) p.ends[p.level] = 1'b0;
      if (i % 4 == 0 && i >= 4 && i <= 20) begin
        p.kind = K_PLAIN;
        p.mem = 1'b0;
      end
      if (p.kind == K_TFRCR && p.cr[0]) p.ends[p.cr[1]] = 1'b0;
      prog[i] = p;
    end
  endfunction

  // the predicate p0 holds 0xff in even threads
  function automatic logic p0_of(int tid);
    return tid % 2 == 0;
  endfunction

  function automatic logic cmp_result(prog_t p);
    case (p.cmp)
      2'd0: return p.rs == p.rt;
      2'd1: return $signed(p.rs) > $signed(p.rt);
      default: return p.rs > p.rt;
    endcase
  endfunction

  // loop rules on a copy of the loop registers, returns the loop-back target or 1
  function automatic logic [31:0] loop_step(ref logic [3:0][31:0] regs, input logic [1:0] ends,
                                            output logic [3:0] written);
    logic back0;
    written = '0;
    back0 = 1'b0;
    if (ends[0]) begin
      written[1] = 1'b1;
      back0 = regs[1] > 1;
      regs[1] = back0 ? regs[1] - 1 : 0;
      if (back0) return regs[0];
    end
    if (ends[1]) begin
      written[3] = 1'b1;
      if (regs[3] > 1) begin
        regs[3] = regs[3] - 1;
        return regs[2];
      end
      regs[3] = 0;
    end
    return 32'd1;
  endfunction

  function automatic void setup_writes(prog_t p, logic [31:0] pc, ref logic [3:0][31:0] regs,
                                       ref logic [3:0] written);
    if (p.kind == K_LOOP) begin
      regs[{p.level, 1'b0}] = pc + p.imm;
      regs[{p.level, 1'b1}] = p.regcount ? p.rs : 32'(p.cnt);
      written[{p.level, 1'b0}] = 1'b1;
      written[{p.level, 1'b1}] = 1'b1;
    end
    if (p.kind == K_TFRCR) begin
      regs[p.cr] = p.rs;
      written[p.cr] = 1'b1;
    end
  endfunction

  function automatic entry_t fetch_next();
    entry_t      e;
    int          tid;
    prog_t       p;
    logic [31:0] pc;
    logic [31:0] next;
    logic [3:0]  written;
    logic [31:0] back;

    if (redirect.valid) begin
      fetch_pc[redirect.tid] = redirect.pc;
      fetch_loop[redirect.tid] = {redirect.lc1, redirect.sa1, redirect.lc0, redirect.sa0};
    end
    tid = $urandom_range(NUM_THREADS - 1);
    if (redirect_kills(tid_t'(tid)) || wdec_kills(tid_t'(tid)) || $urandom_range(9) == 0) begin
      return bubble();
    end

    pc = fetch_pc[tid];
    p = prog[pc[8:2]];
    back = loop_step(fetch_loop[tid], p.ends, written);
    next = back != 32'd1 ? back : pc + 4;
    setup_writes(p, pc, fetch_loop[tid], written);
    if ($urandom_range(99) < 8) next = any_pc();
    fetch_pc[tid] = next;

    e = packet(tid, pc, next);
    e.pkt.header.loop_end = p.ends;
    e.preds[0] = {8{p0_of(tid)}};
    case (p.kind)
      K_JUMP: begin
        e = with_flow(e, SlotD1, FL_JUMP, p.imm);
        if (p.cond_en) e.pkt.uop[SlotD1].cond = cond(p.neg, 0, 0);
      end
      K_CMPJ: begin
        e = with_flow(e, SlotD0, FL_CMPJ, p.imm, p.rs);
        e.pkt.uop[SlotD0].fl.cmp = p.cmp;
        e.pkt.uop[SlotD0].pd_en = 1'b1;
        e.pkt.uop[SlotD0].pd = 2'd2;
        e.opnd[SlotD0].b = {32'd0, p.rt};
      end
      K_JUMPR: e = with_flow(e, SlotX1, FL_JUMPR, 32'd0, p.rs);
      K_LOOP: begin
        e = with_flow(e, SlotD1, FL_LOOP, p.imm, p.rs, CR_SA0, p.cnt);
        e.pkt.uop[SlotD1].fl.level = p.level;
        e.pkt.uop[SlotD1].fl.regcount = p.regcount;
      end
      K_TFRCR: e = with_flow(e, SlotD1, FL_TFRCR, 32'd0, p.rs, cr_num_e'(p.cr));
      K_TRAP: e = with_flow(e, SlotD1, FL_TRAP, 32'd0, 32'd0, CR_SA0, p.cnt);
      K_ILLEGAL: e.pkt.header.illegal = 1'b1;
      K_MISALIGN: e.misalign = 2'b10;
      default: ;
    endcase
    if (p.mem) begin
      for (int port = 0; port < NumPorts; port++) begin
        int roll;
        roll = $urandom_range(99);
        e.dstat[port].active = 1'b1;
        e.dstat[port].code = roll < 3 ? RSP_ERROR : roll < 3 + retry_pct ? RSP_RETRY : RSP_OK;
      end
    end
    return e;
  endfunction

  function automatic void check_decision_pc();
    if (wdec.pc !== stage[StW].pkt.header.pc) begin
      if (errors < 10) begin
        $display("FAIL decision of t%0d names %08x, W holds %08x", wdec.tid, wdec.pc,
                 stage[StW].pkt.header.pc);
      end
      errors++;
    end
  endfunction

  function automatic void check_enables();
    enables_checked++;
    if (en_e1 !== stage[StE1].want_en) begin
      if (errors < 10) begin
        $display("FAIL enables of t%0d %08x: got %b want %b", pipe[StE1].tid,
                 stage[StE1].pkt.header.pc, en_e1, stage[StE1].want_en);
      end
      errors++;
    end
  endfunction

  function automatic void reference_check(trace_t rec);
    int          tid;
    prog_t       p;
    logic [31:0] pc;
    logic [31:0] next;
    logic [3:0]  written;
    logic [31:0] back;
    logic        taken;
    string       want;
    string       got;
    logic [3:0][31:0] regs;

    tid = int'(rec.tid);
    pc = ref_pc[tid];
    p = prog[pc[8:2]];
    got = trace_line(rec);

    if (p.kind == K_ILLEGAL) begin
      want = $sformatf("T%0d %08x X 0001 -> %08x", tid, pc, ref_evb[tid] | 32'h10);
    end else if (p.kind == K_TRAP) begin
      want = $sformatf("T%0d %08x X %04x -> %08x", tid, pc, 16'h0005 | 16'(p.cnt << 8),
                       ref_evb[tid] | 32'h50);
    end else if (p.kind == K_MISALIGN) begin
      want = $sformatf("T%0d %08x X 0002 -> %08x", tid, pc, ref_evb[tid] | 32'h20);
    end else if (p.mem && rec.exc && rec.cause == CauseDataErr) begin
      want = $sformatf("T%0d %08x X 0003 -> %08x", tid, pc, ref_evb[tid] | 32'h30);
      ref_data_errors++;
    end else begin
      case (p.kind)
        K_JUMP: begin
          taken = !p.cond_en || (p0_of(tid) ^ p.neg);
          next = pc + p.imm;
        end
        K_CMPJ: begin
          taken = cmp_result(p);
          next = pc + p.imm;
        end
        K_JUMPR: begin
          taken = 1'b1;
          next = {p.rs[31:2], 2'b00};
        end
        default: begin
          taken = 1'b0;
          next = pc + 4;
        end
      endcase
      regs = ref_loop[tid];
      written = '0;
      if (!taken) begin
        back = loop_step(regs, p.ends, written);
        next = back != 32'd1 ? back : pc + 4;
      end
      setup_writes(p, pc, regs, written);
      want = $sformatf("T%0d %08x C", tid, pc);
      if (written[0]) want = {want, $sformatf(" sa0=%08x", regs[0])};
      if (written[1]) want = {want, $sformatf(" lc0=%08x", regs[1])};
      if (written[2]) want = {want, $sformatf(" sa1=%08x", regs[2])};
      if (written[3]) want = {want, $sformatf(" lc1=%08x", regs[3])};
      want = {want, $sformatf(" -> %08x", next)};
      ref_loop[tid] = regs;
    end

    if (got != want) begin
      if (errors < 10) $display("FAIL random trace: got '%s' want '%s'", got, want);
      errors++;
    end
    if (rec.exc) ref_exceptions++;
    else ref_commits++;
    ref_pc[tid] = rec.next_pc;
  endfunction

  // monitors

  string trace_log[$];
  string redirect_log[$];
  string wdec_log[$];
  string e1_log[$];
  string res_log[$];
  string dbg_log[$];

  function automatic string cr_name(cr_num_e num);
    case (num)
      CR_SA0:    return "sa0";
      CR_LC0:    return "lc0";
      CR_SA1:    return "sa1";
      CR_LC1:    return "lc1";
      CR_USR:    return "usr";
      CR_HIST:   return "hist";
      CR_ELR:    return "elr";
      CR_SSR:    return "ssr";
      CR_CAUSE:  return "cause";
      CR_EVB:    return "evb";
      CR_STATUS: return "status";
      CR_SCHED:  return "sched";
      default:   return "bad";
    endcase
  endfunction

  function automatic string trace_line(trace_t rec);
    string line;
    if (rec.exc) begin
      return $sformatf("T%0d %08x X %04x -> %08x", rec.tid, rec.pc, rec.cause, rec.next_pc);
    end
    line = $sformatf("T%0d %08x C", rec.tid, rec.pc);
    for (int i = 0; i < TraceGprs; i++) begin
      if (rec.gpr[i].en) line = {line, $sformatf(" r%0d=%08x", rec.gpr[i].id, rec.gpr[i].data)};
    end
    for (int p = 0; p < NumPreds; p++) begin
      if (rec.pred_en[p]) line = {line, $sformatf(" p%0d=%02x", p, rec.pred[p])};
    end
    for (int i = 0; i < TraceCrs; i++) begin
      if (rec.cr[i].en) line = {line, $sformatf(" %s=%08x", cr_name(rec.cr[i].num), rec.cr[i].data)};
    end
    return {line, $sformatf(" -> %08x", rec.next_pc)};
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      if (random_mode && dut.owed_q != '0) owed_cycles <= owed_cycles + 1;
      if (random_mode && pipe[StW].valid && !wdec.valid) doomed_packets <= doomed_packets + 1;
      if (random_mode && dut.e1_act && dut.outcome.next_match && !dut.outcome.taken &&
          (dut.u_branch.back0 || dut.u_branch.back1)) begin
        predicted_loop_backs <= predicted_loop_backs + 1;
      end
      if (trace.valid && random_mode) begin
        reference_check(trace);
      end else if (trace.valid) begin
        trace_log.push_back(trace_line(trace));
      end
      if (redirect.valid) begin
        redirect_log.push_back($sformatf("t%0d %08x sa0=%0x lc0=%0d sa1=%0x lc1=%0d", redirect.tid,
                                         redirect.pc, redirect.sa0, redirect.lc0, redirect.sa1,
                                         redirect.lc1));
      end
      if (wdec.valid && !stage[StW].pkt.header.irq && !stage[StW].pkt.header.dbg)
        check_decision_pc();
      if (wdec.valid) begin
        string outcome;
        outcome = wdec.commit ? "commit" : wdec.park ? "park" : $sformatf("exc %04x", wdec.cause);
        wdec_log.push_back($sformatf("t%0d %08x %s", wdec.tid, wdec.pc, outcome));
      end
      if (pipe[StE1].valid && stage[StE1].check_en) check_enables();
      if (pipe[StE1].valid && !stage[StE1].check_en) begin
        e1_log.push_back($sformatf("t%0d %08x en=%b ok=%b", pipe[StE1].tid,
                                   stage[StE1].pkt.header.pc, en_e1, req_ok));
      end
      if (flow_res.valid && flow_res.lane.en) begin
        res_log.push_back($sformatf("lane s%0d r%0d=%08x", flow_res.slot, flow_res.lane.id,
                                    flow_res.lane.data[31:0]));
      end
      if (flow_res.valid && flow_res.pred.en) begin
        res_log.push_back($sformatf("pred s%0d p%0d=%02x", flow_res.slot, flow_res.pred.pd,
                                    flow_res.pred.val));
      end
      if (loop_upd.valid) begin
        res_log.push_back($sformatf("loop t%0d l%0d sa=%08x lc=%0d", loop_upd.tid, loop_upd.level,
                                    loop_upd.sa, loop_upd.lc));
      end
      if (sched_wr_valid) res_log.push_back($sformatf("sched %08x", sched_wr_data));
      if (dbg_rsp.valid) dbg_log.push_back($sformatf("t%0d %08x", pipe[StW].tid, dbg_rsp.data));
    end
  end

  // packet builders

  function automatic entry_t packet(int tid, logic [31:0] pc, logic [31:0] next_pc = pc + 4);
    entry_t e;
    e = '{default: '0};
    e.tid = tid_t'(tid);
    e.pkt.header.pc = pc;
    e.pkt.header.seq_pc = pc + 4;
    e.pkt.header.next_pc = next_pc;
    return e;
  endfunction

  function automatic entry_t bubble();
    entry_t e;
    e = '{default: '0};
    e.bubble = 1'b1;
    return e;
  endfunction

  // interrupt entry micro-op, with the interrupt line in its immediate
  function automatic entry_t entry_uop(int tid, logic [31:0] line);
    entry_t e;
    e = packet(tid, 32'h0);
    e.pkt.header.irq = 1'b1;
    e.pkt.uop[0].imm = line;
    return e;
  endfunction

  // handler packet from the vector buffer
  function automatic entry_t vector_packet(int tid, logic [31:0] pc);
    entry_t e;
    e = packet(tid, pc);
    e.from_vector = 1'b1;
    return e;
  endfunction

  // debug micro-ops in slot X0 as the R decoder builds them, a write with its
  // value in imm and a register read with the value on the operand
  function automatic entry_t debug_write_cr(int tid, cr_num_e cr, logic [31:0] data);
    entry_t e;
    e = with_flow(packet(tid, 32'h0), SlotX0, FL_TFRCR, data, 32'h0, cr);
    e.pkt.header.dbg = 1'b1;
    e.pkt.uop[SlotX0].b_imm = 1'b1;
    return e;
  endfunction

  function automatic entry_t debug_read(int tid, cr_num_e cr, logic [31:0] value = '0);
    entry_t e;
    e = with_flow(packet(tid, 32'h0), SlotX0, FL_TFRRC, 32'h0, value, cr);
    e.pkt.header.dbg = 1'b1;
    return e;
  endfunction

  function automatic cond_t cond(logic neg, logic is_new, int pred);
    return '{en: 1'b1, neg: neg, is_new: is_new, pred: 2'(pred)};
  endfunction

  function automatic entry_t with_flow(entry_t e, int slot, flow_op_e op,
                                       logic [31:0] imm = '0, logic [31:0] rs = '0,
                                       cr_num_e cr = CR_SA0, int cnt = 0);
    e.pkt.summary.has_flow = 1'b1;
    e.pkt.summary.flow_slot = 2'(slot);
    e.pkt.uop[slot].cls = UC_FLOW;
    e.pkt.uop[slot].fl.op = op;
    e.pkt.uop[slot].fl.cr = cr;
    e.pkt.uop[slot].fl.cnt = 10'(cnt);
    e.pkt.uop[slot].imm = imm;
    e.opnd[slot].a = {32'd0, rs};
    e.pkt.summary.is_wait = op == FL_WAIT;
    e.pkt.summary.is_trap = op == FL_TRAP;
    if (op == FL_CALL || op == FL_CALLR) begin
      e.pkt.uop[slot].d = '{en: 1'b1, pair: 1'b0, id: IdLink};
    end
    return e;
  endfunction

  function automatic entry_t with_cmp(entry_t e, int slot, int pd, logic result, cond_t c = '0);
    e.pkt.uop[slot].cls = UC_ALU;
    e.pkt.uop[slot].op = ALU_CMPEQ;
    e.pkt.uop[slot].pd_en = 1'b1;
    e.pkt.uop[slot].pd = 2'(pd);
    e.pkt.uop[slot].cond = c;
    e.cmp[slot] = '{en: 1'b1, pd: 2'(pd), val: {8{result}}};
    return e;
  endfunction

  function automatic entry_t with_alu(entry_t e, int slot, cond_t c);
    e.pkt.uop[slot].cls = UC_ALU;
    e.pkt.uop[slot].op = ALU_ADD;
    e.pkt.uop[slot].cond = c;
    return e;
  endfunction

  function automatic entry_t with_store(entry_t e, int slot, cond_t c);
    e.pkt.uop[slot].cls = UC_MEM;
    e.pkt.uop[slot].mem.store = 1'b1;
    e.pkt.uop[slot].mem.size = SZ_W;
    e.pkt.uop[slot].cond = c;
    e.pkt.summary.has_mem = 1'b1;
    e.pkt.summary.has_store = 1'b1;
    return e;
  endfunction

  // checking

  int unsigned errors = 0;
  int unsigned seed;

  task automatic expect_log(string name, ref string got[$], input string want[$]);
    int n;
    n = got.size() > want.size() ? got.size() : want.size();
    for (int i = 0; i < n; i++) begin
      string g;
      string w;
      g = i < got.size() ? got[i] : "<none>";
      w = i < want.size() ? want[i] : "<none>";
      if (g != w) begin
        $display("FAIL %s[%0d]: got '%s' want '%s'", name, i, g, w);
        errors++;
      end
    end
    got.delete();
  endtask

  task automatic run(entry_t seq[$]);
    foreach (seq[i]) issue_q.push_back(seq[i]);
    while (issue_q.size() > 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic check_pc(int tid, logic [31:0] want);
    if (arch_pc[tid] !== want) begin
      $display("FAIL pc of t%0d: got %08x want %08x", tid, arch_pc[tid], want);
      errors++;
    end
  endtask

  // tests

  task automatic test_conditions();
    entry_t e;
    entry_t seq[$];

    // .new from a compare of the same packet, old value otherwise
    e = packet(3, 32'h100);
    e = with_cmp(e, SlotX0, 1, 1'b1);
    e = with_alu(e, SlotX1, cond(1, 1, 1));
    e = with_alu(e, SlotD0, cond(0, 0, 1));
    e = with_alu(e, SlotD1, cond(0, 1, 1));
    seq.push_back(e);

    // a disabled compare leaves its .new predicate at the value before the
    // packet: { if (P1) P0 = cmp.eq(R2,R3); if (P0.new) memw(R4) = R5 }
    e = packet(3, 32'h104);
    e = with_cmp(e, SlotX0, 0, 1'b1, cond(0, 0, 1));
    e = with_store(e, SlotD0, cond(0, 1, 0));
    seq.push_back(e);

    // the same packet with P1 true stores
    e = packet(3, 32'h108);
    e.preds[1] = 8'hff;
    e = with_cmp(e, SlotX0, 0, 1'b1, cond(0, 0, 1));
    e = with_store(e, SlotD0, cond(0, 1, 0));
    seq.push_back(e);

    // a negated .new read of a disabled compare uses the old value too
    e = packet(3, 32'h10c);
    e.preds[0] = 8'hff;
    e = with_cmp(e, SlotX0, 0, 1'b0, cond(0, 0, 1));
    e = with_store(e, SlotD0, cond(1, 1, 0));
    e = with_alu(e, SlotD1, cond(0, 1, 0));
    seq.push_back(e);

    // misaligned access holds back the requests
    e = packet(3, 32'h110);
    e.misalign = 2'b01;
    seq.push_back(e);

    run(seq);
    expect_log("e1", e1_log, '{"t3 00000100 en=1001 ok=1", "t3 00000104 en=1010 ok=1",
                               "t3 00000108 en=1111 ok=1", "t3 0000010c en=1010 ok=1",
                               "t3 00000110 en=1111 ok=0"});
    expect_log("trace", trace_log, '{"T3 00000100 C -> 00000104", "T3 00000104 C -> 00000108",
                                     "T3 00000108 C -> 0000010c", "T3 0000010c C -> 00000110",
                                     "T3 00000110 X 0002 -> 00000020"});
    expect_log("redirect", redirect_log, '{"t3 00000020 sa0=0 lc0=0 sa1=0 lc1=0"});
    expect_log("wdec", wdec_log, '{"t3 00000100 commit", "t3 00000104 commit",
                                   "t3 00000108 commit", "t3 0000010c commit",
                                   "t3 00000110 exc 0002"});
    check_pc(3, 32'h20);
  endtask

  task automatic test_branches();
    entry_t e;
    entry_t seq[$];

    // start at a written PC
    @(posedge clk);
    pc_wr_valid <= 1'b1;
    pc_wr_tid <= 2'd1;
    pc_wr_data <= 32'h800;
    @(posedge clk);
    pc_wr_valid <= 1'b0;
    run_ctl.start[1] <= 1'b1;
    @(posedge clk);
    run_ctl.start[1] <= 1'b0;
    repeat (2) @(posedge clk);
    expect_log("redirect", redirect_log, '{"t1 00000800 sa0=0 lc0=0 sa1=0 lc1=0"});

    // call with a fetch that went sequential, then the wrong path is removed
    e = with_flow(packet(1, 32'h800), SlotD1, FL_CALL, 32'h100);
    seq.push_back(e);
    seq.push_back(packet(1, 32'h804));
    seq.push_back(packet(1, 32'h808));
    seq.push_back(bubble());

    // jumpr clears the low bits
    e = with_flow(packet(1, 32'h900, 32'h1000), SlotX0, FL_JUMPR, 32'h0, 32'h1003);
    seq.push_back(e);

    // a false conditional jump falls through
    e = with_flow(packet(1, 32'h1000), SlotD1, FL_JUMP, 32'h40);
    e.pkt.uop[SlotD1].cond = cond(0, 0, 2);
    seq.push_back(e);

    // cmpjump taken on its own compare, with .new users
    e = with_flow(packet(1, 32'h1004), SlotD1, FL_CMPJ, 32'hffff_fff0, 32'd5);
    e.pkt.uop[SlotD1].fl.cmp = 2'd1;
    e.pkt.uop[SlotD1].pd_en = 1'b1;
    e.pkt.uop[SlotD1].pd = 2'd3;
    e.opnd[SlotD1].b = {32'd0, 32'hffff_ffff};
    e = with_alu(e, SlotX0, cond(0, 1, 3));
    e = with_alu(e, SlotX1, cond(0, 0, 3));
    seq.push_back(e);
    seq.push_back(packet(1, 32'h1008));

    run(seq);
    expect_log("redirect", redirect_log, '{"t1 00000900 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t1 00000ff4 sa0=0 lc0=0 sa1=0 lc1=0"});
    expect_log("trace", trace_log, '{"T1 00000800 C -> 00000900", "T1 00000900 C -> 00001000",
                                     "T1 00001000 C -> 00001004", "T1 00001004 C -> 00000ff4"});
    expect_log("result", res_log, '{"lane s3 r31=00000804", "pred s3 p3=ff"});
    expect_log("e1", e1_log, '{"t1 00000800 en=1111 ok=1", "t1 00000900 en=1111 ok=1", "t1 00001000 en=0111 ok=1",
                               "t1 00001004 en=1101 ok=1"});
    wdec_log.delete();
    check_pc(1, 32'hff4);
  endtask

  task automatic test_loops();
    entry_t e;
    entry_t seq[$];

    // loop 0 of three iterations, exit mispredicted by fetch
    seq.push_back(with_flow(packet(0, 32'h1fc, 32'h200), SlotD1, FL_LOOP, 32'h4, 32'h0, CR_SA0, 3));
    for (int i = 0; i < 3; i++) begin
      e = packet(0, 32'h200, 32'h200);
      e.pkt.header.loop_end = 2'b01;
      seq.push_back(e);
    end
    seq.push_back(packet(0, 32'h200));
    repeat (2) seq.push_back(bubble());

    // loop 1 with a register count, then a packet ending both loops
    e = with_flow(packet(0, 32'h204), SlotD1, FL_LOOP, 32'hffff_fff0, 32'd2);
    e.pkt.uop[SlotD1].fl.level = 1'b1;
    e.pkt.uop[SlotD1].fl.regcount = 1'b1;
    seq.push_back(e);
    e = packet(0, 32'h208, 32'h1f4);
    e.pkt.header.loop_end = 2'b11;
    seq.push_back(e);

    // a taken jump in a loop-end packet keeps the counts
    e = with_flow(packet(0, 32'h208, 32'h1f4), SlotD1, FL_JUMP, 32'h100);
    e.pkt.header.loop_end = 2'b11;
    seq.push_back(e);

    run(seq);
    expect_log("trace", trace_log, '{
        "T0 000001fc C sa0=00000200 lc0=00000003 -> 00000200",
        "T0 00000200 C lc0=00000002 -> 00000200",
        "T0 00000200 C lc0=00000001 -> 00000200",
        "T0 00000200 C lc0=00000000 -> 00000204",
        "T0 00000204 C sa1=000001f4 lc1=00000002 -> 00000208",
        "T0 00000208 C lc0=00000000 lc1=00000001 -> 000001f4",
        "T0 00000208 C -> 00000308"});
    expect_log("redirect", redirect_log, '{"t0 00000204 sa0=200 lc0=0 sa1=0 lc1=0",
                                           "t0 00000308 sa0=200 lc0=0 sa1=1f4 lc1=1"});
    expect_log("result", res_log, '{"loop t0 l1 sa=000001f4 lc=2"});
    e1_log.delete();
    wdec_log.delete();
    check_pc(0, 32'h308);
  endtask

  task automatic test_exceptions();
    entry_t e;
    entry_t seq[$];

    seq.push_back(with_flow(packet(2, 32'h0), SlotD1, FL_TFRCR, 32'h0, 32'h1234, CR_EVB));
    seq.push_back(with_flow(packet(2, 32'h4), SlotD1, FL_TFRCR, 32'h0, 32'h1, CR_STATUS));
    e = packet(2, 32'h8);
    e.pkt.header.fetch_err = 1'b1;
    e.pkt.header.illegal = 1'b1;
    seq.push_back(e);
    seq.push_back(packet(2, 32'hc));
    repeat (6) seq.push_back(bubble());

    // handler reads the saved state
    e = with_flow(packet(2, 32'h1240), SlotD1, FL_TFRRC, 32'h0, 32'h0, CR_SSR);
    e.pkt.uop[SlotD1].d = '{en: 1'b1, pair: 1'b0, id: 6'd5};
    seq.push_back(e);
    e = with_flow(packet(2, 32'h1244), SlotD1, FL_TFRRC, 32'h0, 32'h0, CR_ELR);
    e.pkt.uop[SlotD1].d = '{en: 1'b1, pair: 1'b0, id: 6'd6};
    seq.push_back(e);
    e = with_flow(packet(2, 32'h1248), SlotD1, FL_TFRRC, 32'h0, 32'h0, CR_CAUSE);
    e.pkt.uop[SlotD1].d = '{en: 1'b1, pair: 1'b0, id: 6'd7};
    seq.push_back(e);
    e = with_flow(packet(2, 32'h124c), SlotD1, FL_TFRRC, 32'h0, 32'h0, CR_STATUS);
    e.pkt.uop[SlotD1].d = '{en: 1'b1, pair: 1'b0, id: 6'd8};
    seq.push_back(e);

    // trap links to the next packet
    seq.push_back(with_flow(packet(2, 32'h1250), SlotD1, FL_TRAP, 32'h0, 32'h0, CR_SA0, 7));
    repeat (6) seq.push_back(bubble());

    // rte restores STATUS from SSR
    seq.push_back(with_flow(packet(2, 32'h1250), SlotD1, FL_TFRCR, 32'h0, 32'h1, CR_SSR));
    seq.push_back(with_flow(packet(2, 32'h1254), SlotD1, FL_RTE));
    repeat (3) seq.push_back(bubble());

    // data ERROR on one port beats RETRY on the other
    e = packet(2, 32'h1254);
    e.dstat[0] = '{active: 1'b1, code: RSP_RETRY};
    e.dstat[1] = '{active: 1'b1, code: RSP_ERROR};
    seq.push_back(e);
    repeat (6) seq.push_back(bubble());

    // illegal beats trap, then SCHED goes out at commit
    e = with_flow(packet(2, 32'h1230), SlotD1, FL_TRAP, 32'h0, 32'h0, CR_SA0, 9);
    e.pkt.header.illegal = 1'b1;
    seq.push_back(e);
    repeat (6) seq.push_back(bubble());
    seq.push_back(with_flow(packet(2, 32'h1210), SlotD1, FL_TFRCR, 32'h0, 32'hf, CR_SCHED));

    run(seq);
    expect_log("trace", trace_log, '{
        "T2 00000000 C evb=00001200 -> 00000004",
        "T2 00000004 C status=00000001 -> 00000008",
        "T2 00000008 X 0004 -> 00001240",
        "T2 00001240 C -> 00001244",
        "T2 00001244 C -> 00001248",
        "T2 00001248 C -> 0000124c",
        "T2 0000124c C -> 00001250",
        "T2 00001250 X 0705 -> 00001250",
        "T2 00001250 C ssr=00000001 -> 00001254",
        "T2 00001254 C status=00000001 -> 00001254",
        "T2 00001254 X 0003 -> 00001230",
        "T2 00001230 X 0001 -> 00001210",
        "T2 00001210 C sched=0000000f -> 00001214"});
    expect_log("result", res_log, '{"lane s3 r5=00000001", "lane s3 r6=00000008",
                                    "lane s3 r7=00000004", "lane s3 r8=00000000",
                                    "sched 0000000f"});
    expect_log("redirect", redirect_log, '{"t2 00001240 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t2 00001250 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t2 00001254 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t2 00001230 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t2 00001210 sa0=0 lc0=0 sa1=0 lc1=0"});
    if (dut.elr_q[2] !== 32'h1230 || dut.ssr_q[2] !== 32'h0 || dut.ie_q[2] !== 1'b0) begin
      $display("FAIL exception registers elr=%08x ssr=%08x status=%08x", dut.elr_q[2],
               dut.ssr_q[2], dut.ie_q[2]);
      errors++;
    end
    e1_log.delete();
    wdec_log.delete();
    check_pc(2, 32'h1214);
  endtask

  task automatic test_park_and_owed();
    entry_t e;
    entry_t seq[$];
    entry_t load;

    // thread 0 parks in W while thread 1 mispredicts in E1
    load = packet(0, 32'h400);
    load.dstat[0] = '{active: 1'b1, code: RSP_RETRY};
    seq.push_back(load);
    seq.push_back(bubble());
    seq.push_back(bubble());
    seq.push_back(with_flow(packet(1, 32'h500), SlotD1, FL_JUMP, 32'h80));
    seq.push_back(packet(1, 32'h504));
    repeat (6) seq.push_back(bubble());
    load.dstat[0] = '{active: 1'b1, code: RSP_OK};
    seq.push_back(load);

    run(seq);
    expect_log("redirect", redirect_log, '{"t0 00000400 sa0=200 lc0=0 sa1=1f4 lc1=1",
                                           "t1 00000580 sa0=0 lc0=0 sa1=0 lc1=0"});
    expect_log("wdec", wdec_log, '{"t0 00000400 park", "t1 00000500 commit",
                                   "t0 00000400 commit"});
    expect_log("trace", trace_log, '{"T1 00000500 C -> 00000580", "T0 00000400 C -> 00000404"});
    expect_log("e1", e1_log, '{"t0 00000400 en=1111 ok=1", "t1 00000500 en=1111 ok=1",
                               "t1 00000504 en=1111 ok=0", "t0 00000400 en=1111 ok=1"});
    check_pc(0, 32'h404);
    check_pc(1, 32'h580);
  endtask

  // A park in W removes the younger packets of its thread one cycle later. The
  // loop setup in E1 in the decision cycle must not survive in the running
  // loop state, and the packet behind the parked one in W gets no decision.
  task automatic test_registered_kill();
    entry_t e;
    entry_t seq[$];
    entry_t load;

    load = packet(3, 32'h20);
    load.dstat[0] = '{active: 1'b1, code: RSP_RETRY};
    seq.push_back(load);
    seq.push_back(packet(3, 32'h24));
    seq.push_back(packet(3, 32'h28));
    e = with_flow(packet(3, 32'h2c, 32'h40), SlotD1, FL_LOOP, 32'h10, 32'd7, CR_SA0, 0);
    e.pkt.uop[SlotD1].fl.regcount = 1'b1;
    seq.push_back(e);
    seq.push_back(packet(3, 32'h30));
    seq.push_back(packet(3, 32'h34));
    repeat (6) seq.push_back(bubble());
    load.dstat[0] = '{active: 1'b1, code: RSP_OK};
    seq.push_back(load);

    run(seq);
    expect_log("wdec", wdec_log, '{"t3 00000020 park", "t3 00000020 commit"});
    expect_log("redirect", redirect_log, '{"t3 00000020 sa0=0 lc0=0 sa1=0 lc1=0"});
    expect_log("e1", e1_log, '{"t3 00000020 en=1111 ok=1", "t3 00000024 en=1111 ok=1",
                               "t3 00000028 en=1111 ok=1", "t3 0000002c en=1111 ok=1",
                               "t3 00000020 en=1111 ok=1"});
    expect_log("trace", trace_log, '{"T3 00000020 C -> 00000024"});
    expect_log("result", res_log, '{});
    if (run_loop[3] !== '0 || dut.owed_q !== '0) begin
      $display("FAIL registered kill: running loop state %h, owed %b", run_loop[3], dut.owed_q);
      errors++;
    end
    check_pc(3, 32'h24);
  endtask

  // An entry micro-op that reaches W after an older packet cleared STATUS.IE
  // is dropped with the cancel cause on wdec, CAUSE keeps its value, and fetch
  // goes back to the packet after the older one.
  task automatic test_irq_cancel();
    entry_t seq[$];
    logic [31:0] cause_before;

    seq.push_back(with_flow(packet(0, 32'h308), SlotD1, FL_TFRCR, 32'h0, 32'h1, CR_STATUS));
    seq.push_back(with_flow(packet(0, 32'h30c), SlotD1, FL_TFRCR, 32'h0, 32'h0, CR_STATUS));
    seq.push_back(entry_uop(0, 32'd5));
    repeat (4) seq.push_back(bubble());

    cause_before = dut.cause_q[0];
    run(seq);
    expect_log("trace", trace_log, '{"T0 00000308 C status=00000001 -> 0000030c",
                                     "T0 0000030c C status=00000000 -> 00000310"});
    expect_log("wdec", wdec_log, '{"t0 00000308 commit", "t0 0000030c commit",
                                   "t0 00000000 exc 007f"});
    expect_log("redirect", redirect_log, '{"t0 00000310 sa0=200 lc0=0 sa1=1f4 lc1=1"});
    e1_log.delete();
    check_pc(0, 32'h310);
    if (irq_ie[0] !== 1'b0) begin
      $display("FAIL interrupt cancel: IE still set");
      errors++;
    end
    if (dut.cause_q[0] !== cause_before) begin
      $display("FAIL interrupt cancel: CAUSE changed to %08x", dut.cause_q[0]);
      errors++;
    end
  endtask

  // An entry micro-op followed by a handler packet from the vector buffer keeps
  // that packet when the buffer held the current vector, and removes it with a
  // redirect to the vector when it held a stale one.
  task automatic test_irq_fast();
    entry_t seq[$];

    seq.push_back(with_flow(packet(1, 32'h580), SlotD1, FL_TFRCR, 32'h0, 32'h4000, CR_EVB));
    seq.push_back(with_flow(packet(1, 32'h584), SlotD1, FL_TFRCR, 32'h0, 32'h1, CR_STATUS));
    repeat (4) seq.push_back(bubble());
    seq.push_back(entry_uop(1, 32'd3));
    seq.push_back(vector_packet(1, 32'h4060));
    repeat (6) seq.push_back(bubble());

    seq.push_back(with_flow(packet(1, 32'h4064), SlotD1, FL_TFRCR, 32'h0, 32'h1, CR_STATUS));
    repeat (4) seq.push_back(bubble());
    seq.push_back(entry_uop(1, 32'd4));
    seq.push_back(vector_packet(1, 32'h5060));
    repeat (6) seq.push_back(bubble());

    run(seq);
    expect_log("trace", trace_log, '{"T1 00000580 C evb=00004000 -> 00000584",
                                     "T1 00000584 C status=00000001 -> 00000588",
                                     "T1 00000588 X 0083 -> 00004060",
                                     "T1 00004060 C -> 00004064",
                                     "T1 00004064 C status=00000001 -> 00004068",
                                     "T1 00004068 X 0084 -> 00004060"});
    expect_log("wdec", wdec_log, '{"t1 00000580 commit", "t1 00000584 commit",
                                   "t1 00004060 commit", "t1 00004064 commit",
                                   "t1 00000000 exc 0084"});
    expect_log("redirect", redirect_log, '{"t1 00004060 sa0=0 lc0=0 sa1=0 lc1=0"});
    e1_log.delete();
    check_pc(1, 32'h4060);
    if (dut.elr_q[1] !== 32'h4068 || dut.ssr_q[1] !== 32'h1 || irq_ie[1] !== 1'b0) begin
      $display("FAIL vector entry registers elr=%08x ssr=%08x ie=%b", dut.elr_q[1], dut.ssr_q[1],
               irq_ie[1]);
      errors++;
    end
  endtask

  // Random slot conditions against the rules of the instruction set: a .new
  // predicate is the result of its compare when that compare executes, and
  // the value before the packet otherwise.
  function automatic logic ref_cond(cond_t c, logic [NumPreds-1:0] old,
                                    logic [NumPreds-1:0] fresh);
    logic value;
    if (!c.en) return 1'b1;
    value = c.is_new ? fresh[c.pred] : old[c.pred];
    return value ^ c.neg;
  endfunction

  task automatic test_random_conditions(int unsigned packets);
    entry_t seq[$];

    for (int n = 0; n < packets; n++) begin
      entry_t              e;
      logic [NumPreds-1:0] old;
      logic [NumPreds-1:0] fresh;
      logic [NumPreds-1:0] free;
      logic [NumSlots-1:0] writes;
      logic [NumSlots-1:0] results;

      e = packet(n % NUM_THREADS, 32'h2000 + 32'(n) * 4);
      for (int p = 0; p < NumPreds; p++) begin
        e.preds[p] = {8{1'($urandom_range(1))}};
        old[p] = e.preds[p][0];
      end
      free = '1;
      writes = '0;

      // predicate writers, at most one per predicate
      for (int s = 0; s < NumSlots; s++) begin
        int roll;
        roll = $urandom_range(9);
        results[s] = 1'($urandom_range(1));
        if (s == SlotD1 && roll < 3) begin
          int pd;
          pd = $urandom_range(NumPreds - 1);
          if (free[pd]) begin
            e = with_flow(e, SlotD1, FL_CMPJ, 32'h100, 32'(n), CR_SA0, 0);
            e.pkt.uop[SlotD1].fl.cmp = 2'd0;
            e.pkt.uop[SlotD1].pd_en = 1'b1;
            e.pkt.uop[SlotD1].pd = 2'(pd);
            e.opnd[SlotD1].b = {32'd0, results[s] ? 32'(n) : ~32'(n)};
            free[pd] = 1'b0;
            writes[s] = 1'b1;
          end
        end else if (roll < 5) begin
          int pd;
          pd = $urandom_range(NumPreds - 1);
          if (free[pd]) begin
            cond_t c;
            c = '{en: 1'($urandom_range(1)), neg: 1'($urandom_range(1)), is_new: 1'b0,
                  pred: 2'($urandom_range(NumPreds - 1))};
            e = with_cmp(e, s, pd, results[s], c);
            free[pd] = 1'b0;
            writes[s] = 1'b1;
          end
        end
      end

      // the .new values by the rules
      fresh = old;
      for (int s = 0; s < NumSlots; s++) begin
        if (writes[s] && ref_cond(e.pkt.uop[s].cond, old, old)) begin
          fresh[e.pkt.uop[s].pd] = results[s];
        end
      end

      // other slots read old or .new predicates
      for (int s = 0; s < NumSlots; s++) begin
        if (!writes[s] && $urandom_range(3) != 0) begin
          cond_t c;
          c = '{en: 1'($urandom_range(3) != 0), neg: 1'($urandom_range(1)),
                is_new: 1'($urandom_range(1)), pred: 2'($urandom_range(NumPreds - 1))};
          if (c.is_new && free[c.pred]) c.is_new = 1'b0;
          if ($urandom_range(1) != 0) e = with_alu(e, s, c);
          else e = with_store(e, s, c);
        end
      end

      for (int s = 0; s < NumSlots; s++) begin
        e.want_en[s] = e.pkt.uop[s].cls == UC_NOP || ref_cond(e.pkt.uop[s].cond, old, fresh);
      end
      e.check_en = 1'b1;
      seq.push_back(e);
      if ($urandom_range(3) == 0) seq.push_back(bubble());
    end

    enables_checked = 0;
    run(seq);
    $display("conditions: %0d packets checked", enables_checked);
    if (enables_checked < packets / 2) begin
      $display("FAIL random conditions: too few packets reached E1");
      errors++;
    end
    trace_log.delete();
    redirect_log.delete();
    wdec_log.delete();
    res_log.delete();
  endtask

  task automatic test_random(int unsigned cycles);
    int unsigned start;

    make_program();
    for (int t = 0; t < NUM_THREADS; t++) begin
      ref_loop[t] = dut.loop_q[t];
      ref_evb[t] = dut.evb_q[t];
      fetch_loop[t] = dut.loop_q[t];
      fetch_pc[t] = 32'h100 + 32'(t) * 32'h20;
      ref_pc[t] = fetch_pc[t];
      if (dut.run_q[t] !== dut.loop_q[t]) begin
        $display("FAIL running loop state of t%0d differs from the committed state", t);
        errors++;
      end
    end
    ref_commits = 0;
    ref_exceptions = 0;
    ref_data_errors = 0;
    owed_cycles = 0;
    doomed_packets = 0;
    predicted_loop_backs = 0;
    start = cycle;
    random_mode = 1'b1;
    while (cycle - start < cycles) @(posedge clk);
    random_mode = 1'b0;
    repeat (8) @(posedge clk);
    redirect_log.delete();
    wdec_log.delete();
    e1_log.delete();
    res_log.delete();
    $display("random: %0d commits, %0d exceptions (%0d data errors) in %0d cycles", ref_commits,
             ref_exceptions, ref_data_errors, cycles);
    $display("random: %0d predicted loop backs, %0d cycles with an owed redirect, %0d packets dropped in W",
             predicted_loop_backs, owed_cycles, doomed_packets);
    if (owed_cycles == 0 || doomed_packets == 0) begin
      $display("FAIL random: owed redirects not exercised");
      errors++;
    end
    if (ref_commits < cycles / 8) begin
      $display("FAIL random: too few commits");
      errors++;
    end
  endtask

  task automatic test_debug_access();
    entry_t e;
    entry_t seq[$];

    e = with_flow(packet(1, 32'h0, 32'h40), SlotD1, FL_TFRCR, 32'h0, 32'h5678, CR_ELR);
    e.pkt.header.dbg = 1'b1;
    seq.push_back(e);
    run(seq);
    expect_log("trace", trace_log, '{});
    expect_log("redirect", redirect_log, '{});
    expect_log("wdec", wdec_log, '{"t1 00000000 commit"});
    expect_log("debug", dbg_log, '{"t1 00000000"});
    e1_log.delete();
    check_pc(1, 32'h580);
    if (dut.elr_q[1] !== 32'h5678) begin
      $display("FAIL debug write of ELR: got %08x", dut.elr_q[1]);
      errors++;
    end
  endtask

  // A debug micro-op meets the owed redirect of its thread's last branch: in
  // E1 while the redirect is owed, in E1 as it goes out and in R as it goes
  // out. Each must commit and answer, and the redirect must still reach
  // fetch. The micro-ops follow the branch closer than the scheduler allows
  // for a halted thread, which this unit does not depend on.
  task automatic test_debug_owed();
    entry_t seq[$];
    entry_t load;

    load = packet(0, 32'h400);
    load.dstat[0] = '{active: 1'b1, code: RSP_RETRY};
    for (int gap = 0; gap < 3; gap++) begin
      seq.push_back(load);
      repeat (2) seq.push_back(bubble());
      seq.push_back(with_flow(packet(1, 32'h500), SlotD1, FL_JUMP, 32'h80));
      repeat (gap) seq.push_back(bubble());
      case (gap)
        0: seq.push_back(debug_write_cr(1, CR_ELR, 32'h1234_5678));
        1: seq.push_back(debug_write_cr(1, CR_LC1, 32'd7));
        default: seq.push_back(debug_read(1, CR_ELR));
      endcase
      repeat (6) seq.push_back(bubble());
    end

    run(seq);
    expect_log("wdec", wdec_log, '{"t0 00000400 park", "t1 00000500 commit", "t1 00000000 commit",
                                   "t0 00000400 park", "t1 00000500 commit", "t1 00000000 commit",
                                   "t0 00000400 park", "t1 00000500 commit", "t1 00000000 commit"});
    expect_log("debug", dbg_log, '{"t1 00005678", "t1 00000000", "t1 12345678"});
    // the write of LC1 reaches the running state in E1, after the redirect that
    // went out beside it, and fetch keeps its loop copy
    expect_log("redirect", redirect_log, '{"t0 00000400 sa0=200 lc0=0 sa1=1f4 lc1=1",
                                           "t1 00000580 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t0 00000400 sa0=200 lc0=0 sa1=1f4 lc1=1",
                                           "t1 00000580 sa0=0 lc0=0 sa1=0 lc1=0",
                                           "t0 00000400 sa0=200 lc0=0 sa1=1f4 lc1=1",
                                           "t1 00000580 sa0=0 lc0=0 sa1=0 lc1=7"});
    expect_log("trace", trace_log, '{"T1 00000500 C -> 00000580", "T1 00000500 C -> 00000580",
                                     "T1 00000500 C -> 00000580"});
    expect_log("result", res_log, '{});
    e1_log.delete();
    check_pc(1, 32'h580);
    if (dut.elr_q[1] !== 32'h1234_5678 || dut.loop_q[1][LoopLc1] !== 32'd7 ||
        dut.owed_q !== '0) begin
      $display("FAIL debug under an owed redirect: ELR %08x, LC1 %08x, owed %b", dut.elr_q[1],
               dut.loop_q[1][LoopLc1], dut.owed_q);
      errors++;
    end

    // a start afterwards sends fetch to the committed PC and loop state
    run_ctl.start[1] <= 1'b1;
    @(posedge clk);
    run_ctl.start[1] <= 1'b0;
    repeat (2) @(posedge clk);
    expect_log("redirect", redirect_log, '{"t1 00000580 sa0=0 lc0=0 sa1=0 lc1=7"});

    // LC1 back to zero for the later tests of thread 1
    seq.delete();
    seq.push_back(debug_write_cr(1, CR_LC1, 32'd0));
    run(seq);
    expect_log("wdec", wdec_log, '{"t1 00000000 commit"});
    expect_log("debug", dbg_log, '{"t1 00000007"});
    e1_log.delete();
  endtask

  initial begin
    rst_ni = 1'b0;
    run_ctl = '0;
    pc_wr_valid = 1'b0;
    pc_wr_tid = '0;
    pc_wr_data = '0;
    sched_cfg = '0;
    vec_issue = '0;
    vec_pc = '0;
    irq_park = '0;
    rf_trace = '0;
    st_w = '0;
    cycle = 0;
    stage_valid = '0;
    foreach (stage[s]) stage[s] = '{default: '0};
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);

    // the directed tests of threads 2 and 3 leave the state of threads 0 and 1 alone, so a
    // two-thread build skips them and runs the rest in the same order
    if (NUM_THREADS == MaxThreads) test_conditions();
    test_branches();
    test_loops();
    if (NUM_THREADS == MaxThreads) test_exceptions();
    test_park_and_owed();
    test_debug_access();
    test_debug_owed();
    if (NUM_THREADS == MaxThreads) test_registered_kill();
    test_irq_cancel();
    test_irq_fast();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_random_conditions(400);
    test_random(20000);

    if (errors == 0) begin
      $display("TB PASS cycles=%0d", cycle);
    end else begin
      $display("TB FAIL %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("TB FAIL timeout");
    $finish;
  end

endmodule
