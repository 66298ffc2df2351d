package eel_pkg;

  // sizes
  localparam int unsigned MaxThreads = 4;
  localparam int unsigned TidW = 2;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumPreds = 4;
  localparam int unsigned NumRegIds = 36;
  localparam int unsigned RegIdW = 6;
  localparam int unsigned NumIrq = 32;
  localparam int unsigned LineBytes = 16;
  localparam int unsigned LineW = 128;
  localparam int unsigned AxiAddrW = 12;
  localparam int unsigned NumBanks = 8;

  // register ids beyond the general registers
  localparam logic [RegIdW-1:0] IdM0 = 6'd32;
  localparam logic [RegIdW-1:0] IdM1 = 6'd33;
  localparam logic [RegIdW-1:0] IdCs0 = 6'd34;
  localparam logic [RegIdW-1:0] IdCs1 = 6'd35;
  localparam logic [RegIdW-1:0] IdLink = 6'd31;

  localparam int unsigned SlotX0 = 0;
  localparam int unsigned SlotX1 = 1;
  localparam int unsigned SlotD0 = 2;
  localparam int unsigned SlotD1 = 3;

  // pipeline stages after S
  localparam int unsigned StR = 0;
  localparam int unsigned StE1 = 1;
  localparam int unsigned StE2 = 2;
  localparam int unsigned StE3 = 3;
  localparam int unsigned StW = 4;
  localparam int unsigned NumStages = 5;

  localparam logic [31:0] CoreId = 32'hEE1D_0100;

  typedef logic [TidW-1:0] tid_t;
  typedef logic [RegIdW-1:0] reg_id_t;
  typedef logic [NumRegIds-1:0] reg_mask_t;
  // one bit per TCM bank, address bits 5:3
  typedef logic [NumBanks-1:0] bank_mask_t;

  typedef enum logic [1:0] {
    RSP_OK    = 2'd0,
    RSP_RETRY = 2'd1,
    RSP_ERROR = 2'd2
  } rsp_code_e;

  typedef enum logic [1:0] {
    TS_HALTED  = 2'd0,
    TS_RUNNING = 2'd1,
    TS_WAITING = 2'd2,
    TS_PARKED  = 2'd3
  } thread_state_e;

  typedef enum logic [1:0] {
    SZ_B = 2'd0,
    SZ_H = 2'd1,
    SZ_W = 2'd2,
    SZ_D = 2'd3
  } mem_size_e;

  // control register numbers
  typedef enum logic [4:0] {
    CR_SA0    = 5'd0,
    CR_LC0    = 5'd1,
    CR_SA1    = 5'd2,
    CR_LC1    = 5'd3,
    CR_PREDS  = 5'd4,
    CR_M0     = 5'd5,
    CR_M1     = 5'd6,
    CR_USR    = 5'd7,
    CR_CS0    = 5'd8,
    CR_CS1    = 5'd9,
    CR_HIST   = 5'd10,
    CR_PC     = 5'd11,
    CR_ELR    = 5'd12,
    CR_SSR    = 5'd13,
    CR_CAUSE  = 5'd14,
    CR_EVB    = 5'd15,
    CR_STATUS = 5'd16,
    CR_SCHED  = 5'd17,
    CR_TID    = 5'd18
  } cr_num_e;

  // exception causes and vector offsets
  localparam logic [15:0] CauseIllegal = 16'h0001;
  localparam logic [15:0] CauseMisalign = 16'h0002;
  localparam logic [15:0] CauseDataErr = 16'h0003;
  localparam logic [15:0] CauseFetchErr = 16'h0004;
  localparam logic [15:0] CauseTrap = 16'h0005;
  localparam logic [15:0] CauseIrq = 16'h0080;

  // Marks a cancelled interrupt entry on wdec. It is outside the architectural
  // codes and never written to CAUSE, and bit 7 is clear so that it does not
  // count as an interrupt entry.
  localparam logic [15:0] CauseIrqCancel = 16'h007F;

  localparam logic [6:0] VecIllegal = 7'h10;
  localparam logic [6:0] VecMisalign = 7'h20;
  localparam logic [6:0] VecDataErr = 7'h30;
  localparam logic [6:0] VecFetchErr = 7'h40;
  localparam logic [6:0] VecTrap = 7'h50;
  localparam logic [6:0] VecIrq = 7'h60;

  // micro-op classes
  typedef enum logic [2:0] {
    UC_NOP  = 3'd0,
    UC_ALU  = 3'd1,
    UC_MEM  = 3'd2,
    UC_FLOW = 3'd3,
    UC_XU   = 3'd4
  } uop_class_e;

  typedef enum logic [5:0] {
    ALU_ADD    = 6'd1,
    ALU_SUB    = 6'd2,
    ALU_AND    = 6'd3,
    ALU_OR     = 6'd4,
    ALU_XOR    = 6'd5,
    ALU_ANDN   = 6'd6,
    ALU_SLL    = 6'd7,
    ALU_SRL    = 6'd8,
    ALU_SRA    = 6'd9,
    ALU_MIN    = 6'd10,
    ALU_MAX    = 6'd11,
    ALU_MINU   = 6'd12,
    ALU_MAXU   = 6'd13,
    ALU_CMPEQ  = 6'd14,
    ALU_CMPGT  = 6'd15,
    ALU_CMPGTU = 6'd16,
    ALU_MUX    = 6'd17,
    ALU_COMB   = 6'd18,
    ALU_TFR    = 6'd19,
    ALU_PAND   = 6'd20,
    ALU_POR    = 6'd21,
    ALU_PXOR   = 6'd22,
    ALU_PNOT   = 6'd23,
    ALU_SXTB   = 6'd24,
    ALU_SXTH   = 6'd25,
    ALU_ZXTB   = 6'd26,
    ALU_ZXTH   = 6'd27,
    ALU_MOVI   = 6'd28,
    ALU_MOVHI  = 6'd29
  } alu_op_e;

  typedef enum logic [5:0] {
    XU_VADD   = 6'd0,
    XU_VSUB   = 6'd1,
    XU_VMAX   = 6'd2,
    XU_VMIN   = 6'd3,
    XU_VMAXU  = 6'd4,
    XU_VMINU  = 6'd5,
    XU_VCMPEQ = 6'd6,
    XU_VCMPGT = 6'd7,
    XU_VCMPGTU = 6'd8,
    XU_VASL   = 6'd9,
    XU_VASR   = 6'd10,
    XU_VLSR   = 6'd11,
    XU_AND64  = 6'd12,
    XU_OR64   = 6'd13,
    XU_XOR64  = 6'd14,
    XU_VDMPY  = 6'd16,
    XU_VFIR   = 6'd17,
    XU_VMPYH  = 6'd18,
    XU_VMPYWH = 6'd19,
    XU_MPY    = 6'd20,
    XU_MPYI   = 6'd21,
    XU_CMPY   = 6'd22,
    XU_LMSMAC = 6'd23,
    XU_VRSAD  = 6'd24,
    XU_VACS   = 6'd25
  } xu_op_e;

  typedef enum logic [3:0] {
    FL_JUMP  = 4'd0,
    FL_CALL  = 4'd1,
    FL_JUMPR = 4'd2,
    FL_CALLR = 4'd3,
    FL_CMPJ  = 4'd4,
    FL_LOOP  = 4'd5,
    FL_TRAP  = 4'd6,
    FL_RTE   = 4'd7,
    FL_WAIT  = 4'd8,
    FL_TFRCR = 4'd9,
    FL_TFRRC = 4'd10
  } flow_op_e;

  typedef enum logic [2:0] {
    AM_IMM   = 3'd0,
    AM_POSTI = 3'd1,
    AM_REG   = 3'd2,
    AM_POSTM = 3'd3,
    AM_CIRC  = 3'd4,
    AM_BREV  = 3'd5
  } addr_mode_e;

  typedef enum logic [1:0] {
    MOP_ADD = 2'd0,
    MOP_SUB = 2'd1,
    MOP_AND = 2'd2,
    MOP_OR  = 2'd3
  } memop_e;

  typedef struct packed {
    logic       en;
    logic       neg;
    logic       is_new;
    logic [1:0] pred;
  } cond_t;

  typedef struct packed {
    logic       en;
    logic       pair;
    reg_id_t    id;
  } reg_ref_t;

  // memory part of a micro-op
  typedef struct packed {
    logic       load;
    logic       store;
    logic       memop;
    logic       sign;
    mem_size_e  size;
    addr_mode_e mode;
    logic       msel;
    memop_e     mop;
    logic       mop_imm;
  } mem_uop_t;

  // flow part of a micro-op
  typedef struct packed {
    flow_op_e   op;
    logic [1:0] cmp;
    logic       level;
    logic       regcount;
    logic [4:0] cr;
    logic [9:0] cnt;
  } flow_uop_t;

  // one slot of a decoded packet
  // op holds alu_op_e for UC_ALU and xu_op_e for UC_XU
  // a, b and c are the three read operands: for ALU32 a = rs and b = rt,
  // for XU a = Rss, b = Rtt and c = Rdd (accumulator), for memory a = base,
  // b = index or M register and c = store data, for flow a = rs and b = rt
  typedef struct packed {
    uop_class_e cls;
    logic [5:0] op;
    logic [4:0] aux;
    cond_t      cond;
    reg_ref_t   a;
    reg_ref_t   b;
    reg_ref_t   c;
    logic       b_imm;
    logic [31:0] imm;
    reg_ref_t   d;
    logic       d_long;
    reg_ref_t   base_upd;
    logic       pd_en;
    logic [1:0] pd;
    logic       pd_long;
    logic [1:0] ps;
    logic [1:0] pt;
    logic       usr_wr;
    logic       hist_wr;
    mem_uop_t   mem;
    flow_uop_t  fl;
  } uop_t;

  // packet header, common to pkt_t and ppkt_t
  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] seq_pc;
    logic [31:0] next_pc;
    logic [1:0]  loop_end;
    logic [1:0]  loop_back;
    logic        fetch_err;
    logic        illegal;
    logic        mwr;
    logic        dbg;
    logic        irq;
  } pkt_header_t;

  // scheduling summary, common to pkt_t and ppkt_t
  typedef struct packed {
    reg_mask_t           rd_mask;
    reg_mask_t           wr_short;
    reg_mask_t           wr_long;
    logic [NumPreds-1:0] prd_mask;
    logic [NumPreds-1:0] pwr_short;
    logic [NumPreds-1:0] pwr_long;
    logic                usr_rd;
    logic                usr_wr;
    logic                hist_rd;
    logic                hist_wr;
    logic                cr_rd;
    logic                cr_wr;
    logic                has_mem;
    logic                has_store;
    logic                has_memop;
    logic                has_flow;
    logic [1:0]          flow_slot;
    logic                is_wait;
    logic                is_trap;
  } pkt_summary_t;

  // decoded packet
  typedef struct packed {
    pkt_header_t         header;
    uop_t [NumSlots-1:0] uop;
    pkt_summary_t        summary;
  } pkt_t;

  // one slot of a pre-decoded packet: the slot's word and its register-file
  // read operands, extracted at queue entry so that R can start the read at once
  typedef struct packed {
    logic        valid;
    logic        sub;
    logic [31:0] word;
    reg_ref_t    a;
    reg_ref_t    b;
    reg_ref_t    c;
  } pslot_t;

  // pre-decoded packet, as queued by eel_fetch and issued by eel_sched; the
  // opcode decode into pkt_t runs in R
  typedef struct packed {
    pkt_header_t           header;
    logic                  dbg_write;
    logic                  dbg_cr;
    logic [4:0]            dbg_num;
    pslot_t [NumSlots-1:0] slot;
    pkt_summary_t          summary;
  } ppkt_t;

  // S-stage grant, at most one of head, vec, write, dbg and irq set
  typedef struct packed {
    logic [MaxThreads-1:0] head;
    logic                  vec;
    logic                  write;
    logic                  dbg;
    logic                  irq;
    tid_t                  tid;
  } grant_t;

  // stage occupancy, owned by eel_sched
  typedef struct packed {
    logic valid;
    tid_t tid;
  } stage_t;

  typedef stage_t [NumStages-1:0] pipe_t;

  // operands delivered to a slot in E1
  typedef struct packed {
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
  } opnd_t;

  // register result lane of one slot
  typedef struct packed {
    logic        en;
    logic        pair;
    reg_id_t     id;
    logic [63:0] data;
  } lane_t;

  // predicate result of one slot
  typedef struct packed {
    logic       en;
    logic [1:0] pd;
    logic [7:0] val;
  } pres_t;

  // flow unit result in E2, placed on the lane of its slot
  typedef struct packed {
    logic        valid;
    logic [1:0]  slot;
    lane_t       lane;
    pres_t       pred;
    logic        pall_en;
    logic [31:0] pall;
    logic        usr_en;
    logic [31:0] usr;
    logic        hist_en;
    logic [31:0] hist;
  } flow_res_t;

  // XU late result in W
  typedef struct packed {
    lane_t       lane;
    pres_t       pred;
    logic        usr_set;
    logic        hist_en;
    logic [31:0] hist;
  } xu_w_t;

  // data port status of one slot in W
  typedef struct packed {
    logic      active;
    rsp_code_e code;
  } dstat_t;

  // store seen by the trace
  typedef struct packed {
    logic        en;
    logic [31:0] addr;
    mem_size_e   size;
    logic [63:0] data;
  } trace_st_t;

  // decision on the packet in W, from eel_flow
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic        commit;
    logic        park;
    logic        exc;
    logic        is_wait;
    logic [15:0] cause;
    logic [31:0] pc;
  } wdec_t;

  // redirect of a thread's fetch, from eel_flow
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic [31:0] pc;
    logic [31:0] sa0;
    logic [31:0] lc0;
    logic [31:0] sa1;
    logic [31:0] lc1;
  } redirect_t;

  // loop register value from E2 for fetch's loop prediction
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic        level;
    logic [31:0] sa;
    logic [31:0] lc;
  } loop_upd_t;

  // kill of a thread's younger packets
  typedef struct packed {
    logic valid;
    tid_t tid;
  } kill_t;

  // run control from eel_ctl to eel_sched and eel_flow
  typedef struct packed {
    logic [MaxThreads-1:0] start;
    logic [MaxThreads-1:0] halt;
    logic [MaxThreads-1:0] resume;
    logic [MaxThreads-1:0] step;
  } run_ctl_t;

  typedef struct packed {
    logic       dynamic;
    logic       resv_en;
    tid_t       resv_tid;
  } sched_cfg_t;

  // interrupts and debug access
  localparam int unsigned IrqLineW = 5;

  typedef struct packed {
    logic                valid;
    logic [IrqLineW-1:0] line;
  } irq_req_t;

  typedef struct packed {
    logic valid;
    tid_t tid;
  } vec_issue_t;

  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic        write;
    logic        cr;
    logic [4:0]  num;
    logic [31:0] data;
  } dbg_req_t;

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
  } dbg_rsp_t;

  // top-level port types
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic [31:0] addr;
  } imem_req_t;

  typedef struct packed {
    logic             valid;
    rsp_code_e        code;
    logic [LineW-1:0] data;
  } imem_rsp_t;

  typedef struct packed {
    logic        valid;
    logic        we;
    mem_size_e   size;
    logic        lock;
    logic        unlock;
    tid_t        tid;
    logic [31:0] addr;
    logic [63:0] wdata;
  } dmem_req_t;

  typedef struct packed {
    logic        valid;
    rsp_code_e   code;
    logic [63:0] rdata;
  } dmem_rsp_t;

  typedef struct packed {
    logic        en;
    reg_id_t     id;
    logic [31:0] data;
  } trace_gpr_t;

  typedef struct packed {
    logic        en;
    cr_num_e     num;
    logic [31:0] data;
  } trace_cr_t;

  localparam int unsigned TraceGprs = 10;
  localparam int unsigned TraceCrs = 6;

  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic [31:0] pc;
    logic [31:0] next_pc;
    logic        exc;
    logic [15:0] cause;
    trace_gpr_t [TraceGprs-1:0] gpr;
    logic [NumPreds-1:0] pred_en;
    logic [NumPreds-1:0][7:0] pred;
    trace_cr_t [TraceCrs-1:0] cr;
    trace_st_t [NumPorts-1:0] st;
  } trace_t;

  // register-file writes of the packet in W, for the trace
  typedef struct packed {
    trace_gpr_t [TraceGprs-1:0] gpr;
    logic [NumPreds-1:0] pred_en;
    logic [NumPreds-1:0][7:0] pred;
    logic        usr_en;
    logic [31:0] usr;
    logic        hist_en;
    logic [31:0] hist;
  } rf_trace_t;

  // loop registers SA0, LC0, SA1, LC1 of one thread, kept by eel_flow
  localparam int unsigned NumLoopRegs = 4;
  localparam int unsigned LoopSa0 = 0;
  localparam int unsigned LoopLc0 = 1;
  localparam int unsigned LoopSa1 = 2;
  localparam int unsigned LoopLc1 = 3;

  typedef logic [NumLoopRegs-1:0][31:0] loop_regs_t;

  // fields of the packet in E1 that eel_flow uses, with the flow slot's
  // micro-op already selected in R; offset_pc holds imm for a debug access
  // or an interrupt entry
  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] seq_pc;
    logic [31:0] next_pc;
    logic [31:0] offset_pc;
    logic [1:0]  loop_end;
    logic        fetch_err;
    logic        illegal;
    logic        is_trap;
    logic        is_wait;
    logic        mwr;
    logic        dbg;
    logic        irq;
    logic        memop;
    logic        has_flow;
    logic [1:0]  flow_slot;
    flow_uop_t   fl;
    logic        b_imm;
    reg_ref_t    d;
    logic [1:0]  pd;
  } flow_pkt_t;

  // slot conditions of the packet in E1, for the .new select
  typedef struct packed {
    cond_t [NumSlots-1:0]      cond;
    logic  [NumSlots-1:0]      nop;
    logic  [NumSlots-1:0]      writer;
    logic  [NumSlots-1:0][1:0] pd;
    logic                      cmpj;
    logic  [1:0]               cmpj_pd;
  } flow_cond_t;

  // branch and loop outcome of the packet in E1 for one value of its flow
  // slot's decision
  typedef struct packed {
    logic        flow_en;
    logic        taken;
    logic [31:0] next;
    logic        next_match;
    logic [NumLoopRegs-1:0] loop_wr;
    loop_regs_t  loop_after;
  } flow_outcome_t;

  // flow state of a packet carried from E1 to W
  typedef struct packed {
    logic                   doomed;
    logic                   mwr;
    logic                   memop;
    logic                   dbg;
    logic                   irq;
    logic [31:0]            pc;
    logic [31:0]            next_pc;
    logic [NumLoopRegs-1:0] loop_wr;
    loop_regs_t             loop_val;
    logic                   fault;
    logic                   trap;
    logic [15:0]            cause;
    logic [6:0]             vector;
    logic                   is_wait;
    logic                   rte;
    logic                   cr_en;
    cr_num_e                cr_num;
  } flow_stage_t;

  // injected micro-ops
  // The R decoder builds the operation from dbg_write, dbg_cr and dbg_num, or
  // from the line in slot X0. The scoreboard masks are set here because the
  // scheduler reads them in S.
  function automatic reg_ref_t dbg_reg(input logic cr, input logic [4:0] num);
    reg_ref_t r;
    logic     reg_cr;

    reg_cr = 1'b1;
    unique case (num)
      CR_M0:  r.id = IdM0;
      CR_M1:  r.id = IdM1;
      CR_CS0: r.id = IdCs0;
      CR_CS1: r.id = IdCs1;
      default: begin
        r.id   = reg_id_t'(num);
        reg_cr = 1'b0;
      end
    endcase
    if (!cr) begin
      r.id = reg_id_t'(num);
    end
    r.en   = !cr || reg_cr;
    r.pair = 1'b0;
    return r;
  endfunction

  function automatic pkt_summary_t dbg_summary(input logic write, input logic cr,
                                               input logic [4:0] num);
    pkt_summary_t sum;
    // a debug access never reads or writes a pair
    /* verilator lint_off UNUSEDSIGNAL */
    reg_ref_t     r;
    /* verilator lint_on UNUSEDSIGNAL */

    // the masks are shifted into place because Icarus takes no variable bit
    // select of a struct member as a target
    sum = '0;
    r   = dbg_reg(cr, num);
    if (write) begin
      sum.wr_short = reg_mask_t'(r.en) << r.id;
      sum.cr_wr = cr;
    end else begin
      sum.rd_mask = reg_mask_t'(r.en) << r.id;
      sum.cr_rd = 1'b1;
    end
    sum.has_flow  = cr || !write;
    sum.flow_slot = 2'(SlotX0);
    return sum;
  endfunction

  function automatic ppkt_t dbg_packet(input logic write, input logic cr, input logic [4:0] num,
                                       input logic [31:0] data);
    ppkt_t pkt;

    pkt = '0;
    pkt.header.dbg = 1'b1;
    pkt.dbg_write = write;
    pkt.dbg_cr = cr;
    pkt.dbg_num = num;
    pkt.slot[SlotX0].word = data;
    if (!write) begin
      pkt.slot[SlotX0].a = dbg_reg(cr, num);
    end
    pkt.summary = dbg_summary(write, cr, num);
    return pkt;
  endfunction

  function automatic ppkt_t irq_packet(input logic [IrqLineW-1:0] line);
    ppkt_t pkt;

    pkt = '0;
    pkt.header.irq = 1'b1;
    pkt.slot[SlotX0].word[IrqLineW-1:0] = line;
    return pkt;
  endfunction

endpackage
