module tb_du;
  import eel_pkg::*;

  parameter bit TRACE = 1'b1;

  logic                     clk_i = 1'b0;
  logic                     rst_ni = 1'b0;
  uop_t                     r_uop_i;
  logic                     r_mwr_i;
  pipe_t                    pipe_i;
  opnd_t                    opnd_i;
  logic [NumPreds-1:0][7:0] preds_i;
  logic [31:0]              cs_i;
  logic                     en_e1_i;
  logic                     req_ok_e1_i;
  bank_mask_t               closed_banks_e1_i;
  logic                     misalign_e1_o;
  pres_t                    cmp_e1_o;
  lane_t                    lane_e2_o;
  lane_t                    base_e2_o;
  pres_t                    pred_e2_o;
  dmem_req_t                dmem_req_o;
  logic                     lock_closed_e2_o;
  dmem_rsp_t                dmem_rsp_i;
  lane_t                    ld_w_o;
  dstat_t                   stat_w_o;
  trace_st_t                st_w_o;
  wdec_t                    wdec_i;
  kill_t                    abandon_i;

  always #5 clk_i = ~clk_i;

  eel_du #(
    .PORT(0),
    .TRACE(TRACE)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .r_uop_i(r_uop_i),
    .r_mwr_i(r_mwr_i),
    .pipe_i(pipe_i),
    .opnd_i(opnd_i),
    .preds_i(preds_i),
    .cs_i(cs_i),
    .en_e1_i(en_e1_i),
    .req_ok_e1_i(req_ok_e1_i),
    .closed_banks_e1_i(closed_banks_e1_i),
    .misalign_e1_o(misalign_e1_o),
    .cmp_e1_o(cmp_e1_o),
    .lane_e2_o(lane_e2_o),
    .base_e2_o(base_e2_o),
    .pred_e2_o(pred_e2_o),
    .dmem_req_o(dmem_req_o),
    .lock_closed_e2_o(lock_closed_e2_o),
    .dmem_rsp_i(dmem_rsp_i),
    .ld_w_o(ld_w_o),
    .stat_w_o(stat_w_o),
    .st_w_o(st_w_o),
    .wdec_i(wdec_i),
    .abandon_i(abandon_i)
  );

  // standalone address generator for directed and bulk vectors
  addr_mode_e  agu_mode;
  mem_size_e   agu_size;
  logic [31:0] agu_base;
  logic [31:0] agu_index;
  logic [31:0] agu_imm;
  logic [31:0] agu_cs;
  logic [31:0] agu_addr;
  logic [31:0] agu_next;
  logic        agu_misalign;

  eel_agu u_agu (
    .clk_i(clk_i),
    .rst_ni(1'b1),
    .mode_i(agu_mode),
    .size_i(agu_size),
    .base_i(agu_base),
    .index_i(agu_index),
    .imm_i(agu_imm),
    .cs_i(agu_cs),
    .addr_o(agu_addr),
    .base_next_o(agu_next),
    .misalign_o(agu_misalign)
  );

  int errors = 0;

  `define CHECK(cond, msg) \
    if (!(cond)) begin \
      errors++; \
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg); \
    end

  // reference model

  function automatic logic [31:0] ref_circ(logic [31:0] base, logic [31:0] m, logic [31:0] start);
    longint step;
    longint length;
    longint n;
    longint limit;
    longint result;
    step = longint'($signed(m[31:16]));
    length = longint'(m[15:0]);
    n = (longint'(base) + step) & 64'hFFFF_FFFF;
    limit = (longint'(start) + length) & 64'hFFFF_FFFF;
    result = n;
    if (step >= 0) begin
      if (n >= limit) result = (n - length) & 64'hFFFF_FFFF;
    end else begin
      if (n < longint'(start)) result = (n + length) & 64'hFFFF_FFFF;
    end
    return result[31:0];
  endfunction

  function automatic logic [15:0] ref_reverse(logic [15:0] value);
    logic [15:0] result;
    for (int i = 0; i < 16; i++) result[15-i] = value[i];
    return result;
  endfunction

  function automatic void ref_agu(input addr_mode_e mode, input mem_size_e size,
                                  input logic [31:0] base, input logic [31:0] index,
                                  input logic [31:0] imm, input logic [31:0] start,
                                  output logic [31:0] addr, output logic [31:0] next);
    longint unsigned bytes;
    bytes = longint'(1) << size;
    addr = base;
    next = base;
    case (mode)
      AM_IMM:   addr = base + imm;
      AM_POSTI: next = base + imm;
      AM_REG:   addr = 32'(longint'(base) + longint'(index) * bytes);
      AM_POSTM: next = base + index;
      AM_CIRC:  next = ref_circ(base, index, start);
      AM_BREV: begin
        addr = {base[31:16], ref_reverse(base[15:0])};
        next = base + index;
      end
      default: ;
    endcase
  endfunction

  function automatic bit ref_misalign(mem_size_e size, logic [31:0] addr);
    case (size)
      SZ_H:    return addr % 2 != 0;
      SZ_W:    return addr % 4 != 0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [63:0] ref_extend(mem_size_e size, bit sign, logic [63:0] raw);
    case (size)
      SZ_B:    return sign ? {32'd0, 32'($signed(raw[7:0]))} : 64'(raw[7:0]);
      SZ_H:    return sign ? {32'd0, 32'($signed(raw[15:0]))} : 64'(raw[15:0]);
      SZ_W:    return 64'(raw[31:0]);
      default: return raw;
    endcase
  endfunction

  function automatic logic [63:0] ref_truncate(mem_size_e size, logic [63:0] value);
    case (size)
      SZ_B:    return 64'(value[7:0]);
      SZ_H:    return 64'(value[15:0]);
      SZ_W:    return 64'(value[31:0]);
      default: return value;
    endcase
  endfunction

  function automatic logic [31:0] ref_memop(memop_e op, logic [31:0] old, logic [31:0] operand);
    case (op)
      MOP_ADD: return old + operand;
      MOP_SUB: return old - operand;
      MOP_AND: return old & operand;
      default: return old | operand;
    endcase
  endfunction

  // the few ALU32 operations that check the D-slot wiring
  function automatic void ref_alu(input uop_t u, input logic [31:0] a, input logic [31:0] b,
                                  input logic [NumPreds-1:0][7:0] preds, input bit sel,
                                  output logic [63:0] result, output logic [7:0] pred);
    logic [31:0] operand;
    operand = u.b_imm ? u.imm : b;
    result = '0;
    pred = '0;
    case (alu_op_e'(u.op))
      ALU_ADD:    result = {32'd0, 32'(a + operand)};
      ALU_SUB:    result = {32'd0, 32'(a - operand)};
      ALU_XOR:    result = 64'(a ^ operand);
      ALU_TFR:    result = 64'(a);
      ALU_COMB:   result = {a, operand};
      ALU_MUX:    result = 64'(sel ? a : operand);
      ALU_MOVI:   result = 64'(u.imm);
      ALU_CMPEQ:  pred = (a == operand) ? 8'hff : 8'h00;
      ALU_CMPGT:  pred = ($signed(a) > $signed(operand)) ? 8'hff : 8'h00;
      ALU_CMPGTU: pred = (a > operand) ? 8'hff : 8'h00;
      ALU_PAND:   pred = preds[u.ps] & preds[u.pt];
      ALU_PNOT:   pred = ~preds[u.ps];
      default:    ;
    endcase
  endfunction

  // stimulus

  typedef struct {
    bit          valid;
    tid_t        tid;
    uop_t        uop;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [31:0] cs;
    bit          en;
    bit          other_fault;
    rsp_code_e   other_code;
    bit          replay;
    bit          sent;
    rsp_code_e   code;
    logic [63:0] rdata;
    logic [7:0]  pred;
    bit          mwr;
    bit          locked;
    logic [31:0] old;
    logic [31:0] operand;
    logic [31:0] lock_addr;
    bank_mask_t  banks;
    bit          closed;
    int          tag;
  } packet_t;

  // packets of the directed case of closed banks
  localparam int TagClosed = 1;
  localparam int TagClosedWrite = 2;
  localparam int TagOpen = 3;
  localparam int TagOpenWrite = 4;
  localparam int TagLoad = 5;
  localparam int TagL2 = 6;
  localparam int TagL2Write = 7;
  localparam int NumTags = 8;

  function automatic rsp_code_e random_code(int retry_pct, int error_pct);
    int roll;
    roll = $urandom_range(99);
    if (roll < error_pct) return RSP_ERROR;
    if (roll < error_pct + retry_pct) return RSP_RETRY;
    return RSP_OK;
  endfunction

  function automatic logic [31:0] random_word();
    case ($urandom_range(5))
      0: return 32'($urandom_range(255));
      1: return 32'hFFFF_FF00 | 32'($urandom_range(255));
      2: return 32'h8000_0000 ^ 32'($urandom_range(255));
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [31:0] random_circ_start();
    case ($urandom_range(3))
      0: return 32'($urandom_range(255));
      1: return 32'hFFFF_0000 | 32'($urandom_range(16'hffff));
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [15:0] random_length();
    case ($urandom_range(5))
      0: return 16'd0;
      1: return 16'($urandom_range(1, 4));
      2: return 16'd16;
      3: return 16'hFFFF;
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic logic [15:0] random_step(logic [15:0] length);
    int magnitude;
    case ($urandom_range(6))
      0: magnitude = 0;
      1: magnitude = (length == 0) ? 0 : $urandom_range(int'(length) - 1);
      2: magnitude = int'(length);
      3: magnitude = int'(length) + $urandom_range(64);
      4: magnitude = 32768;
      default: magnitude = $urandom_range(32767);
    endcase
    if (magnitude > 32767) magnitude = 32767;
    if ($urandom_range(1) != 0) return 16'(-magnitude);
    return 16'(magnitude);
  endfunction

  // circular operands: a buffer, a base near it and an increment
  function automatic void random_circ(output logic [31:0] base, output logic [31:0] m,
                                      output logic [31:0] start);
    logic [15:0] length;
    logic [15:0] step;
    start = random_circ_start();
    length = random_length();
    step = random_step(length);
    base = start + 32'($urandom_range(int'(length) + 128)) - 32'd64;
    m = {step, length};
  endfunction

  function automatic reg_ref_t random_reg(bit pair);
    reg_ref_t ref_out;
    ref_out.en = 1'b1;
    ref_out.pair = pair;
    ref_out.id = reg_id_t'($urandom_range(31));
    if (pair) ref_out.id[0] = 1'b0;
    return ref_out;
  endfunction

  function automatic packet_t random_packet(tid_t tid);
    packet_t p;
    uop_t    u;
    int      kind;
    int      size_bytes;
    alu_op_e alu_ops[12] = '{ALU_ADD, ALU_SUB, ALU_XOR, ALU_TFR, ALU_COMB, ALU_MUX, ALU_MOVI,
                             ALU_CMPEQ, ALU_CMPGT, ALU_CMPGTU, ALU_PAND, ALU_PNOT};

    p = '{default: '0, other_code: RSP_OK, code: RSP_OK};
    u = '0;
    p.valid = 1'b1;
    p.tid = tid;
    p.a = {$urandom, random_word()};
    p.b = {$urandom, random_word()};
    p.c = {$urandom, $urandom};
    p.cs = $urandom;
    p.en = $urandom_range(99) < 85;
    p.other_fault = $urandom_range(99) < 4;
    p.other_code = random_code(15, 3);
    p.banks = ($urandom_range(99) < 40) ? bank_mask_t'($urandom) : '0;

    kind = $urandom_range(99);
    if (kind < 10) begin
      u.cls = UC_NOP;
    end else if (kind < 30) begin
      u.cls = UC_ALU;
      u.op = 6'(alu_ops[$urandom_range(11)]);
      u.b_imm = $urandom_range(3) == 0;
      u.imm = random_word();
      u.ps = 2'($urandom);
      u.pt = 2'($urandom);
      case (alu_op_e'(u.op))
        ALU_CMPEQ, ALU_CMPGT, ALU_CMPGTU, ALU_PAND, ALU_PNOT: begin
          u.pd_en = 1'b1;
          u.pd = 2'($urandom);
        end
        ALU_COMB: u.d = random_reg(1'b1);
        default:  u.d = random_reg(1'b0);
      endcase
      if ((alu_op_e'(u.op) == ALU_CMPEQ) && ($urandom_range(1) != 0)) p.b[31:0] = p.a[31:0];
    end else begin
      u.cls = UC_MEM;
      kind = $urandom_range(99);
      u.mem.load = kind < 50;
      u.mem.store = (kind >= 50) && (kind < 85);
      u.mem.memop = kind >= 85;
      u.mem.sign = $urandom_range(1) != 0;
      u.mem.size = u.mem.memop ? mem_size_e'($urandom_range(2)) : mem_size_e'($urandom_range(3));
      u.mem.mode = u.mem.memop ? AM_IMM : addr_mode_e'($urandom_range(5));
      u.mem.msel = $urandom_range(1) != 0;
      size_bytes = 1 << u.mem.size;
      u.imm = ($urandom_range(7) == 0) ? $urandom
            : 32'(($urandom_range(511) - 256) * size_bytes);
      if ($urandom_range(99) < 75) p.a[31:0] = p.a[31:0] & ~32'(size_bytes - 1);
      case (u.mem.mode)
        AM_REG:  p.b[31:0] = ($urandom_range(1) != 0) ? 32'($urandom_range(300)) : $urandom;
        AM_CIRC: random_circ(p.a[31:0], p.b[31:0], p.cs);
        default: ;
      endcase
      if (u.mem.mode inside {AM_POSTI, AM_POSTM, AM_CIRC, AM_BREV}) begin
        u.base_upd = random_reg(1'b0);
      end
      if (u.mem.load) begin
        u.d = random_reg(u.mem.size == SZ_D);
        u.d_long = 1'b1;
      end
      if (u.mem.memop) begin
        u.mem.mop = memop_e'($urandom_range(3));
        u.mem.mop_imm = $urandom_range(1) != 0;
        u.aux = 5'($urandom);
        u.c = random_reg(1'b0);
        if ($urandom_range(3) == 0) p.c[31:0] = 32'hFFFF_FFFF - 32'($urandom_range(3));
        p.en = 1'b1;
        p.other_code = RSP_OK;
      end
    end
    p.uop = u;
    return p;
  endfunction

  function automatic bit is_mem(packet_t p);
    return p.valid && !p.mwr && (p.uop.cls == UC_MEM)
        && (p.uop.mem.load || p.uop.mem.store || p.uop.mem.memop);
  endfunction

  function automatic bit packet_misaligned(packet_t p);
    logic [31:0] addr;
    logic [31:0] next;
    ref_agu(p.uop.mem.mode, p.uop.mem.size, p.a[31:0], p.b[31:0], p.uop.imm, p.cs, addr, next);
    return is_mem(p) && p.en && ref_misalign(p.uop.mem.size, addr);
  endfunction

  function automatic bit e1_fault(packet_t p);
    return p.other_fault || packet_misaligned(p);
  endfunction

  function automatic bit is_access(packet_t p);
    return is_mem(p) && p.en && !e1_fault(p);
  endfunction

  function automatic bit lock_closed(packet_t p);
    logic [31:0] addr;
    logic [31:0] next;
    ref_agu(p.uop.mem.mode, p.uop.mem.size, p.a[31:0], p.b[31:0], p.uop.imm, p.cs, addr, next);
    return is_access(p) && p.uop.mem.memop && (addr[31:18] == '0) && p.banks[addr[5:3]];
  endfunction

  // write micro-op of a memop first pass that is entering W
  function automatic packet_t write_of(packet_t first);
    packet_t     p;
    logic [31:0] addr;
    logic [31:0] next;
    p = random_packet(first.tid);
    p.uop = first.uop;
    p.mwr = 1'b1;
    p.other_fault = 1'b0;
    p.other_code = RSP_OK;
    ref_agu(first.uop.mem.mode, first.uop.mem.size, first.a[31:0], first.b[31:0], first.uop.imm,
            first.cs, addr, next);
    p.locked = is_access(first) && first.sent && (first.code == RSP_OK);
    p.old = first.rdata[31:0];
    p.operand = first.uop.mem.mop_imm ? 32'(first.uop.aux) : first.c[31:0];
    p.lock_addr = addr;
    return p;
  endfunction

  // pipeline model

  packet_t     stage[NumStages];
  packet_t     saved[MaxThreads];
  bit          has_saved[MaxThreads];
  bit          parked[MaxThreads];
  int          wake_timer[MaxThreads];
  bit          done[MaxThreads];
  logic [63:0] kept[MaxThreads];
  dmem_rsp_t   rsp_pipe[2];
  bit          spent;
  tid_t        spent_tid;
  bit          kill;
  tid_t        kill_tid;
  int          cycle;

  int cover_circ_up;
  int cover_circ_down;
  int cover_circ_large;
  int cover_brev;
  int cover_misalign;
  int cover_sign_byte;
  int cover_sign_half;
  int cover_loads;
  int cover_stores;
  int cover_keep;
  int cover_replay_hit;
  int cover_replay_return;
  int cover_abandon;
  int cover_killed_request;
  int cover_cmp;
  int cover_lock_ok;
  int cover_unlock[4];
  int cover_write_removed;
  int cover_keep_behind;
  int cover_closed;
  int cover_open_lock;
  int cover_closed_bank_access;
  int cover_closed_bank_l2;

  task automatic drive_inputs();
    packet_t e1;
    packet_t w;
    rsp_code_e my_code;
    bit        fault;

    for (int s = 0; s < NumStages; s++) begin
      pipe_i[s].valid = stage[s].valid;
      pipe_i[s].tid = stage[s].valid ? stage[s].tid : tid_t'($urandom);
    end

    r_mwr_i = stage[StR].valid ? stage[StR].mwr : ($urandom_range(7) == 0);
    if (stage[StR].valid) begin
      r_uop_i = stage[StR].uop;
    end else begin
      packet_t junk;
      junk = random_packet(2'd0);
      r_uop_i = junk.uop;
    end

    e1 = stage[StE1];
    opnd_i.a = e1.a;
    opnd_i.b = e1.b;
    opnd_i.c = e1.c;
    cs_i = e1.cs;
    en_e1_i = e1.valid ? e1.en : ($urandom_range(1) != 0);
    if (e1.valid && !e1.mwr) req_ok_e1_i = !e1_fault(e1);
    else req_ok_e1_i = $urandom_range(1) != 0;
    for (int k = 0; k < NumPreds; k++) preds_i[k] = 8'($urandom);
    closed_banks_e1_i = e1.valid ? e1.banks : bank_mask_t'($urandom);
    stage[StE1].closed = lock_closed(e1);
    if (stage[StE1].closed) stage[StE1].code = RSP_RETRY;

    dmem_rsp_i = rsp_pipe[0];

    wdec_i = '0;
    w = stage[StW];
    if (w.valid) begin
      my_code = RSP_OK;
      if (is_access(w)) my_code = w.replay ? RSP_OK : w.code;
      fault = !w.mwr && e1_fault(w);
      wdec_i.valid = 1'b1;
      wdec_i.tid = w.tid;
      wdec_i.pc = $urandom;
      if (fault || (my_code == RSP_ERROR) || (w.other_code == RSP_ERROR)) begin
        wdec_i.exc = 1'b1;
      end else if ((my_code == RSP_RETRY) || (w.other_code == RSP_RETRY)) begin
        wdec_i.park = 1'b1;
      end else begin
        wdec_i.commit = 1'b1;
      end
    end

    abandon_i = '0;
    for (int t = 0; t < MaxThreads; t++) begin
      if (parked[t] && !abandon_i.valid && ($urandom_range(99) < 3)) begin
        abandon_i.valid = 1'b1;
        abandon_i.tid = tid_t'(t);
      end
    end
  endtask

  task automatic check_outputs();
    packet_t     p;
    logic [31:0] addr;
    logic [31:0] next;
    logic [63:0] result;
    logic [7:0]  pred;
    bit          expect_bit;

    // E1
    p = stage[StE1];
    expect_bit = packet_misaligned(p);
    `CHECK(misalign_e1_o == expect_bit, "misalign_e1_o")
    if (expect_bit) cover_misalign++;
    ref_alu(p.uop, p.a[31:0], p.b[31:0], preds_i, en_e1_i, result, pred);
    expect_bit = p.valid && (p.uop.cls == UC_ALU) && p.uop.pd_en;
    `CHECK(cmp_e1_o.en == expect_bit, "cmp_e1_o.en")
    if (expect_bit) begin
      `CHECK(cmp_e1_o.pd == p.uop.pd && cmp_e1_o.val == pred, "cmp_e1_o value")
      cover_cmp++;
    end
    stage[StE1].pred = pred;

    // E2
    p = stage[StE2];
    ref_agu(p.uop.mem.mode, p.uop.mem.size, p.a[31:0], p.b[31:0], p.uop.imm, p.cs, addr, next);
    p.replay = is_access(p) && p.uop.mem.load && done[p.tid];
    stage[StE2].replay = p.replay;
    if (p.replay) begin
      spent = 1'b1;
      spent_tid = p.tid;
      cover_replay_hit++;
    end
    expect_bit = (is_access(p) && !p.replay && !p.closed) || (p.valid && p.mwr && p.locked);
    `CHECK(dmem_req_o.valid == expect_bit, "dmem_req_o.valid")
    `CHECK(lock_closed_e2_o == (p.valid && p.closed), "lock_closed_e2_o")
    if (is_access(p) && (addr[31:18] == '0) && !p.closed && p.banks != '0) begin
      if (p.uop.mem.memop) cover_open_lock++;
      else if (p.banks[addr[5:3]]) cover_closed_bank_access++;
    end
    if (is_access(p) && p.uop.mem.memop && (addr[31:18] != '0) && p.banks[addr[5:3]]) begin
      cover_closed_bank_l2++;
    end
    if (expect_bit && dmem_req_o.valid && p.mwr) begin
      `CHECK(dmem_req_o.we && dmem_req_o.unlock && !dmem_req_o.lock, "write-unlock kind")
      `CHECK(dmem_req_o.size == p.uop.mem.size && dmem_req_o.tid == p.tid, "write-unlock size")
      `CHECK(dmem_req_o.addr == p.lock_addr, "write-unlock addr")
      `CHECK(dmem_req_o.wdata == ref_truncate(p.uop.mem.size,
                                              64'(ref_memop(p.uop.mem.mop, p.old, p.operand))),
             "write-unlock data")
      cover_unlock[p.uop.mem.mop]++;
    end else if (expect_bit && dmem_req_o.valid) begin
      `CHECK(dmem_req_o.lock == p.uop.mem.memop && !dmem_req_o.unlock, "dmem_req_o lock")
      `CHECK(dmem_req_o.we == p.uop.mem.store, "dmem_req_o.we")
      `CHECK(dmem_req_o.size == p.uop.mem.size, "dmem_req_o.size")
      `CHECK(dmem_req_o.tid == p.tid, "dmem_req_o.tid")
      `CHECK(dmem_req_o.addr == addr, "dmem_req_o.addr")
      if (p.uop.mem.store) begin
        `CHECK(dmem_req_o.wdata == ref_truncate(p.uop.mem.size, p.c), "dmem_req_o.wdata")
      end
      if (p.uop.mem.mode == AM_BREV) cover_brev++;
    end

    expect_bit = is_mem(p) && p.uop.base_upd.en && p.en;
    `CHECK(base_e2_o.en == expect_bit, "base_e2_o.en")
    if (expect_bit) begin
      `CHECK(base_e2_o.id == p.uop.base_upd.id && !base_e2_o.pair, "base_e2_o.id")
      `CHECK(base_e2_o.data == 64'(next), "base_e2_o.data")
      if (p.uop.mem.mode == AM_CIRC) begin
        logic [31:0] plain;
        plain = p.a[31:0] + {{16{p.b[31]}}, p.b[31:16]};
        if (next != plain) begin
          if (p.b[31]) cover_circ_down++;
          else cover_circ_up++;
          if (32'(p.b[31] ? -$signed(p.b[31:16]) : p.b[31:16]) >= 32'(p.b[15:0])) begin
            cover_circ_large++;
          end
        end
      end
    end

    // ALU results use the E1 select that the packet saw, kept in the packet
    ref_alu(p.uop, p.a[31:0], p.b[31:0], '0, p.en, result, pred);
    expect_bit = p.valid && (p.uop.cls == UC_ALU) && p.uop.d.en
              && (p.en || (alu_op_e'(p.uop.op) == ALU_MUX));
    `CHECK(lane_e2_o.en == expect_bit, "lane_e2_o.en")
    if (expect_bit) begin
      `CHECK(lane_e2_o.id == p.uop.d.id && lane_e2_o.pair == p.uop.d.pair, "lane_e2_o.id")
      `CHECK(lane_e2_o.data == result, $sformatf("lane_e2_o.data op %0d", p.uop.op))
    end
    expect_bit = p.valid && (p.uop.cls == UC_ALU) && p.uop.pd_en && p.en;
    `CHECK(pred_e2_o.en == expect_bit, "pred_e2_o.en")
    if (expect_bit) begin
      `CHECK(pred_e2_o.pd == p.uop.pd && pred_e2_o.val == p.pred, "pred_e2_o value")
    end

    // W
    p = stage[StW];
    ref_agu(p.uop.mem.mode, p.uop.mem.size, p.a[31:0], p.b[31:0], p.uop.imm, p.cs, addr, next);
    expect_bit = is_access(p) && p.uop.mem.load;
    `CHECK(ld_w_o.en == expect_bit, "ld_w_o.en")
    if (expect_bit) begin
      logic [63:0] raw;
      raw = p.replay ? kept[p.tid] : p.rdata;
      `CHECK(ld_w_o.id == p.uop.d.id && ld_w_o.pair == p.uop.d.pair, "ld_w_o.id")
      `CHECK(ld_w_o.data == ref_extend(p.uop.mem.size, p.uop.mem.sign, raw), "ld_w_o.data")
      if (p.replay) cover_replay_return++;
      cover_loads++;
      if (p.uop.mem.sign && (p.uop.mem.size == SZ_B) && raw[7]) cover_sign_byte++;
      if (p.uop.mem.sign && (p.uop.mem.size == SZ_H) && raw[15]) cover_sign_half++;
    end
    expect_bit = is_access(p);
    `CHECK(stat_w_o.active == expect_bit, "stat_w_o.active")
    if (expect_bit) begin
      `CHECK(stat_w_o.code == (p.replay ? RSP_OK : p.code), "stat_w_o.code")
    end
    if (is_access(p) && p.uop.mem.memop && (p.code == RSP_OK)) cover_lock_ok++;
    if (p.valid && p.closed) cover_closed++;
    if (!TRACE) begin
      `CHECK(st_w_o == '0, "st_w_o without TRACE")
    end else begin
      expect_bit = p.valid && p.mwr && p.locked;
      if (expect_bit) begin
        `CHECK(st_w_o.en && st_w_o.addr == p.lock_addr && st_w_o.size == p.uop.mem.size,
               "st_w_o of the write-unlock")
        `CHECK(st_w_o.data == ref_truncate(p.uop.mem.size,
                                           64'(ref_memop(p.uop.mem.mop, p.old, p.operand))),
               "st_w_o.data of the write-unlock")
      end
      expect_bit = is_access(p) && p.uop.mem.store && (p.code == RSP_OK);
      if (!(p.valid && p.mwr && p.locked)) begin
        `CHECK(st_w_o.en == expect_bit, "st_w_o.en")
      end
      if (expect_bit) begin
        `CHECK(st_w_o.addr == addr && st_w_o.size == p.uop.mem.size, "st_w_o.addr")
        `CHECK(st_w_o.data == ref_truncate(p.uop.mem.size, p.c), "st_w_o.data")
      end
    end
    if (is_access(p) && p.uop.mem.store && (p.code == RSP_OK)) cover_stores++;
  endtask

  // memory answers two cycles later, with random codes and data
  // An idle port carries code OK and random data, which an access that sent
  // nothing must not take for its answer.
  task automatic sample_request();
    dmem_rsp_t rsp;
    rsp = '0;
    rsp.rdata = {$urandom, $urandom};
    if (dmem_req_o.valid) begin
      rsp.valid = 1'b1;
      rsp.code = dmem_req_o.unlock ? RSP_OK : random_code(20, 5);
      rsp.rdata = dmem_req_o.we ? 64'd0 : ref_truncate(dmem_req_o.size, {$urandom, $urandom});
      stage[StE2].sent = 1'b1;
      stage[StE2].code = rsp.code;
      stage[StE2].rdata = rsp.rdata;
    end
    rsp_pipe[0] = rsp_pipe[1];
    rsp_pipe[1] = rsp;
  endtask

  task automatic advance();
    packet_t w;
    tid_t    removed_tid;
    bit      removed;
    int      pick;
    int      order[$];

    // replay entries and thread states
    w = stage[StW];
    removed = wdec_i.valid && (wdec_i.park || wdec_i.exc);
    removed_tid = wdec_i.tid;
    if (spent) done[spent_tid] = 1'b0;
    spent = 1'b0;
    if (wdec_i.valid && (wdec_i.commit || wdec_i.exc)) done[wdec_i.tid] = 1'b0;
    if (wdec_i.valid && wdec_i.park) begin
      bit keep_load;
      keep_load = is_access(w) && w.uop.mem.load && (w.replay || (w.code == RSP_OK));
      if (keep_load) begin
        kept[w.tid] = w.replay ? kept[w.tid] : w.rdata;
        cover_keep++;
        // this port's load answered OK, the other port retried, and another thread's
        // packet is one stage behind
        if (!w.replay && (w.other_code == RSP_RETRY) && stage[StE3].valid
            && (stage[StE3].tid != w.tid)) begin
          cover_keep_behind++;
        end
      end
      done[w.tid] = keep_load;
      parked[w.tid] = 1'b1;
      wake_timer[w.tid] = $urandom_range(6);
      saved[w.tid] = w;
      saved[w.tid].replay = 1'b0;
      saved[w.tid].sent = 1'b0;
      saved[w.tid].closed = 1'b0;
      saved[w.tid].code = RSP_OK;
      saved[w.tid].banks = ($urandom_range(99) < 40) ? bank_mask_t'($urandom) : '0;
      saved[w.tid].other_code = w.uop.mem.memop ? RSP_OK : random_code(15, 3);
      has_saved[w.tid] = 1'b1;
    end
    if (abandon_i.valid) begin
      done[abandon_i.tid] = 1'b0;
      parked[abandon_i.tid] = 1'b0;
      has_saved[abandon_i.tid] = 1'b0;
      cover_abandon++;
    end

    for (int t = 0; t < MaxThreads; t++) begin
      if (parked[t] && !(removed && (removed_tid == tid_t'(t)) && wdec_i.park)) begin
        if (wake_timer[t] == 0) parked[t] = 1'b0;
        else wake_timer[t]--;
      end
    end

    // issue, with a store held while the thread has a packet in R or E1
    for (int s = NumStages - 1; s > 0; s--) stage[s] = stage[s-1];
    stage[StR] = '{default: '0, other_code: RSP_OK, code: RSP_OK};
    for (int t = 0; t < MaxThreads; t++) order.push_back(t);
    order.shuffle();

    // the write micro-op enters R as its first pass enters W, and the
    // thread issues nothing else in between
    if (stage[StW].valid && is_mem(stage[StW]) && stage[StW].uop.mem.memop) begin
      stage[StR] = write_of(stage[StW]);
    end else if ($urandom_range(99) < 85) begin
      for (int k = 0; k < MaxThreads; k++) begin
        packet_t candidate;
        bit      busy;
        pick = order[k];
        if (parked[pick] || (kill && (kill_tid == tid_t'(pick)))) continue;
        candidate = has_saved[pick] ? saved[pick] : random_packet(tid_t'(pick));
        busy = (stage[StE1].valid && (stage[StE1].tid == tid_t'(pick)))
            || (stage[StE2].valid && (stage[StE2].tid == tid_t'(pick)));
        if ((candidate.uop.mem.store || candidate.uop.mem.memop) && (candidate.uop.cls == UC_MEM)
            && busy) continue;
        if (stage[StE1].valid && (stage[StE1].tid == tid_t'(pick)) && is_mem(stage[StE1])
            && stage[StE1].uop.mem.memop) continue;
        if (stage[StE2].valid && (stage[StE2].tid == tid_t'(pick)) && is_mem(stage[StE2])
            && stage[StE2].uop.mem.memop) continue;
        if (stage[StE3].valid && (stage[StE3].tid == tid_t'(pick)) && is_mem(stage[StE3])
            && stage[StE3].uop.mem.memop) continue;
        stage[StR] = candidate;
        has_saved[pick] = 1'b0;
        break;
      end
    end

    // The scheduler sees the decision one cycle later and then clears every packet of the
    // thread, also one selected in the decision cycle. The thread issues nothing then.
    kill = removed;
    kill_tid = removed_tid;
    if (removed) begin
      for (int s = StR; s <= StW; s++) begin
        if (stage[s].valid && (stage[s].tid == removed_tid)) begin
          if ((s == StE3) && stage[s].sent) cover_killed_request++;
          if (stage[s].mwr) cover_write_removed++;
          stage[s].valid = 1'b0;
        end
      end
    end
  endtask

  // closed banks, directed
  // Thread 1 runs a lock-read to closed bank 3, a lock-read to open bank 4, a
  // load to bank 3 and an L2 lock-read with the bank bits of bank 3, one at a
  // time. Nothing removes a write micro-op here, so the one behind the closed
  // lock-read reaches E2 and must stay silent.
  int directed_e2[NumTags];
  int directed_w[NumTags];

  function automatic packet_t directed_packet(int tag, bit memop, logic [31:0] base);
    packet_t p;
    uop_t    u;
    p = '{default: '0, other_code: RSP_OK, code: RSP_OK};
    u = '0;
    p.valid = 1'b1;
    p.tid = 2'd1;
    p.en = 1'b1;
    p.tag = tag;
    p.banks = 8'b0000_1000;
    p.a = {32'd0, base};
    p.c = 64'd5;
    u.cls = UC_MEM;
    u.mem.size = SZ_W;
    u.mem.mode = AM_IMM;
    u.imm = 32'h18;
    if (memop) begin
      u.mem.memop = 1'b1;
      u.mem.mop = MOP_ADD;
      u.c = random_reg(1'b0);
    end else begin
      u.mem.load = 1'b1;
      u.d = random_reg(1'b0);
      u.d_long = 1'b1;
    end
    p.uop = u;
    return p;
  endfunction

  task automatic check_directed();
    packet_t p;

    p = stage[StE2];
    if (p.valid) directed_e2[p.tag]++;
    case (p.valid ? p.tag : 0)
      TagClosed: begin
        `CHECK(!dmem_req_o.valid, "closed lock-read sent")
        `CHECK(lock_closed_e2_o, "closed lock-read without lock_closed_e2_o")
      end
      TagClosedWrite: begin
        `CHECK(!dmem_req_o.valid, "write micro-op of a closed lock-read sent a request")
      end
      TagOpen, TagLoad, TagL2: begin
        `CHECK(dmem_req_o.valid && (dmem_req_o.lock == (p.tag != TagLoad)),
               $sformatf("access %0d to an open or non-TCM bank not sent", p.tag))
      end
      default: ;
    endcase
    if (!(p.valid && (p.tag == TagClosed))) begin
      `CHECK(!lock_closed_e2_o, "lock_closed_e2_o without a closed lock-read")
    end

    p = stage[StW];
    if (p.valid) directed_w[p.tag]++;
    if (p.valid && (p.tag == TagClosed)) begin
      `CHECK(stat_w_o.active && (stat_w_o.code == RSP_RETRY), "closed lock-read not RETRY in W")
      `CHECK(!ld_w_o.en, "closed lock-read wrote a register")
    end
    if (p.valid && (p.tag == TagClosedWrite)) begin
      `CHECK(!st_w_o.en, "write micro-op of a closed lock-read traced a store")
    end
  endtask

  task automatic directed_closed();
    packet_t order[4];
    int      next;
    bit      busy;

    order[0] = directed_packet(TagClosed, 1'b1, 32'h0000_0100);
    order[1] = directed_packet(TagOpen, 1'b1, 32'h0000_0108);
    order[2] = directed_packet(TagLoad, 1'b0, 32'h0000_0100);
    order[3] = directed_packet(TagL2, 1'b1, 32'h1000_0100);
    next = 0;
    busy = 1'b0;
    stage[StR] = order[next++];

    for (cycle = 0; (cycle < 100) && ((next < 4) || busy); cycle++) begin
      drive_inputs();
      #1;
      check_outputs();
      check_directed();
      sample_request();

      for (int s = NumStages - 1; s > 0; s--) stage[s] = stage[s-1];
      stage[StR] = '{default: '0, other_code: RSP_OK, code: RSP_OK};
      busy = 1'b0;
      for (int s = StE1; s <= StW; s++) busy |= stage[s].valid;
      if (stage[StW].valid && is_mem(stage[StW]) && stage[StW].uop.mem.memop) begin
        stage[StR] = write_of(stage[StW]);
        stage[StR].tag = stage[StW].tag + 1;
        stage[StR].banks = stage[StW].banks;
      end else if (!busy && (next < 4)) begin
        stage[StR] = order[next++];
      end
      busy |= stage[StR].valid;
      @(posedge clk_i);
      #1;
    end
  endtask

  // directed and bulk address generation

  task automatic agu_vector(addr_mode_e mode, mem_size_e size, logic [31:0] base,
                            logic [31:0] index, logic [31:0] imm, logic [31:0] start);
    logic [31:0] addr;
    logic [31:0] next;
    agu_mode = mode;
    agu_size = size;
    agu_base = base;
    agu_index = index;
    agu_imm = imm;
    agu_cs = start;
    #1;
    ref_agu(mode, size, base, index, imm, start, addr, next);
    if ((mode != AM_POSTI) && (mode != AM_POSTM) && (mode != AM_CIRC) && (mode != AM_BREV)) begin
      next = agu_next;
    end
    if ((agu_addr != addr) || (agu_next != next)
        || (agu_misalign != ref_misalign(size, addr))) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR agu mode %0d size %0d base %h index %h imm %h cs %h: addr %h/%h next %h/%h",
                 mode, size, base, index, imm, start, agu_addr, addr, agu_next, next);
      end
    end
  endtask

  task automatic agu_checks(int count);
    logic [31:0] base;
    logic [31:0] m;
    logic [31:0] start;

    // examples from the instruction set
    agu_vector(AM_CIRC, SZ_W, 32'h0000_010C, {16'd40, 16'd16}, 32'd0, 32'h0000_0100);
    `CHECK(agu_next == 32'h0000_0124, "circular example")
    agu_vector(AM_CIRC, SZ_W, 32'h0000_0104, {-16'sd8, 16'd16}, 32'd0, 32'h0000_0100);
    `CHECK(agu_next == 32'h0000_010C, "circular wrap down")
    agu_vector(AM_BREV, SZ_H, 32'h1234_0001, 32'd1, 32'd0, 32'd0);
    `CHECK(agu_addr == 32'h1234_8000 && agu_next == 32'h1234_0002, "bit-reverse")
    agu_vector(AM_REG, SZ_D, 32'h0000_1000, 32'd3, 32'd0, 32'd0);
    `CHECK(agu_addr == 32'h0000_1018, "scaled index")

    for (int i = 0; i < count; i++) begin
      random_circ(base, m, start);
      agu_vector(AM_CIRC, mem_size_e'($urandom_range(3)), base, m, $urandom, start);
      agu_vector(addr_mode_e'($urandom_range(5)), mem_size_e'($urandom_range(3)), random_word(),
                 random_word(), random_word(), $urandom);
    end
  endtask

  initial begin
    int seed;
    int cycles;
    bit coverage_ok;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));

    for (int s = 0; s < NumStages; s++) stage[s] = '{default: '0, other_code: RSP_OK, code: RSP_OK};
    for (int t = 0; t < MaxThreads; t++) begin
      saved[t] = '{default: '0, other_code: RSP_OK, code: RSP_OK};
      has_saved[t] = 1'b0;
      parked[t] = 1'b0;
      wake_timer[t] = 0;
      done[t] = 1'b0;
      kept[t] = '0;
    end
    rsp_pipe[0] = '0;
    rsp_pipe[1] = '0;
    r_uop_i = '0;
    r_mwr_i = 1'b0;
    pipe_i = '0;
    opnd_i = '0;
    preds_i = '0;
    cs_i = '0;
    en_e1_i = 1'b0;
    req_ok_e1_i = 1'b0;
    dmem_rsp_i = '0;
    wdec_i = '0;
    abandon_i = '0;
    cycle = 0;
    spent = 1'b0;
    spent_tid = '0;
    kill = 1'b0;
    kill_tid = '0;

    agu_checks(cycles);

    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    directed_closed();
    for (int k = 1; k < NumTags; k++) begin
      `CHECK((directed_e2[k] == 1) && (directed_w[k] == 1),
             $sformatf("directed packet %0d seen %0d times in E2 and %0d in W", k,
                       directed_e2[k], directed_w[k]))
    end

    for (cycle = 0; cycle < cycles; cycle++) begin
      drive_inputs();
      #1;
      check_outputs();
      sample_request();
      advance();
      @(posedge clk_i);
      #1;
    end

    coverage_ok = (cover_circ_up > 0) && (cover_circ_down > 0) && (cover_circ_large > 0)
               && (cover_brev > 0) && (cover_misalign > 0) && (cover_sign_byte > 0)
               && (cover_sign_half > 0) && (cover_keep > 0) && (cover_replay_hit > 0)
               && (cover_replay_return > 0) && (cover_abandon > 0)
               && (cover_killed_request > 0) && (cover_stores > 0) && (cover_cmp > 0)
               && (cover_lock_ok > 0) && (cover_write_removed > 0) && (cover_keep_behind > 0)
               && (cover_closed > 0) && (cover_open_lock > 0) && (cover_closed_bank_access > 0)
               && (cover_closed_bank_l2 > 0)
               && (cover_unlock[0] > 0)
               && (cover_unlock[1] > 0) && (cover_unlock[2] > 0) && (cover_unlock[3] > 0);

    $display("circular wraps up %0d down %0d with |I| >= L %0d, bit-reverse %0d, misaligned %0d",
             cover_circ_up, cover_circ_down, cover_circ_large, cover_brev, cover_misalign);
    $display("loads %0d (negative byte %0d, negative half %0d), stores %0d", cover_loads,
             cover_sign_byte, cover_sign_half, cover_stores);
    $display("replay kept %0d (other port retried, other thread behind %0d), hit in E2 %0d, returned %0d, abandons %0d, killed requests %0d",
             cover_keep, cover_keep_behind, cover_replay_hit, cover_replay_return, cover_abandon,
             cover_killed_request);
    $display("memop lock-reads answered OK %0d, write-unlocks add %0d sub %0d and %0d or %0d, write micro-ops removed %0d",
             cover_lock_ok, cover_unlock[0], cover_unlock[1], cover_unlock[2], cover_unlock[3],
             cover_write_removed);
    $display("lock-reads closed %0d, open %0d, other accesses to a closed bank %0d, L2 lock-reads with a closed bank's bits %0d",
             cover_closed, cover_open_lock, cover_closed_bank_access, cover_closed_bank_l2);
    if (!coverage_ok) begin
      $display("ERROR coverage goal missed");
      errors++;
    end
    if (errors == 0) $display("TB PASS cycles=%0d", cycles);
    else $display("TB FAIL errors=%0d", errors);
    $finish;
  end

endmodule
