module tb_decode;
  import eel_pkg::*;

  logic                       clk;
  logic                       rst_n;
  logic                       valid;
  logic  [NumSlots-1:0][31:0] words;
  logic  [         2:0]       nwords;
  logic                       bad_parse;
  logic                       fetch_err;
  logic  [         1:0]       loop_end;
  pkt_t                       pkt;

  int                         errors = 0;
  int                         checks = 0;
  string                      name;

  ppkt_t                      ppkt;

  // queue-entry pre-decode followed by the R-stage decode, as in the core
  eel_predecode u_predecode (
      .clk_i(clk),
      .rst_ni(rst_n),
      .valid_i(valid),
      .words_i(words),
      .nwords_i(nwords),
      .bad_parse_i(bad_parse),
      .fetch_err_i(fetch_err),
      .pc_i(32'h0000_1000),
      .seq_pc_i(32'h0000_1000 + 32'(nwords) * 4),
      .next_pc_i(32'h0000_1000 + 32'(nwords) * 4),
      .loop_end_i(loop_end),
      .loop_back_i(2'b00),
      .pkt_o(ppkt)
  );

  eel_decode u_decode (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pkt_i(ppkt),
      .pkt_o(pkt)
  );

  // R decoder alone, for the micro-ops that eel_fetch builds with the eel_pkg functions
  ppkt_t                      op_ppkt;
  pkt_t                       op_pkt;

  eel_decode u_op_decode (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pkt_i(op_ppkt),
      .pkt_o(op_pkt)
  );

  always #5 clk = ~clk;

  // encoders, bits 29:0 of a word
  function automatic logic [29:0] alu_r(int func, int rd, int rs, int rt, int cond);
    return {2'b00, 2'b00, 1'b0, 5'(func), 5'(rd), 5'(rs), 5'(rt), 5'(cond)};
  endfunction

  function automatic logic [29:0] alu_i(int op, int rd, int rs, int imm);
    return {2'b00, 2'b00, 1'b1, 3'(op), 5'(rd), 5'(rs), 12'(imm)};
  endfunction

  function automatic logic [29:0] movi(int rd, int hi, int imm16);
    return {2'b00, 2'b00, 1'b1, 3'd7, 5'(rd), 1'(hi), 16'(imm16)};
  endfunction

  function automatic logic [29:0] mem_a(int typ, int post, int rt, int rs, int s9);
    return {2'b00, 2'b01, 2'b00, 4'(typ), 1'(post), 5'(rt), 5'(rs), 9'(s9)};
  endfunction

  function automatic logic [29:0] mem_b(int typ, int mode, int rt, int rs, int x, int low = 0);
    return {2'b00, 2'b01, 2'b01, 4'(typ), 2'(mode), 5'(rt), 5'(rs), 5'(x), 3'(low)};
  endfunction

  function automatic logic [29:0] mem_c(int typ, int rt, int rs, int cond, int u5);
    return {2'b00, 2'b01, 2'b10, 4'(typ), 5'(rt), 5'(rs), 5'(cond), 5'(u5)};
  endfunction

  function automatic logic [29:0] memop(int op, int size, int imm, int rs, int u6, int rt);
    return {2'b00, 2'b01, 2'b11, 2'(op), 2'(size), 1'(imm), 5'(rs), 6'(u6), 5'(rt), 3'd0};
  endfunction

  function automatic logic [29:0] flow (int fop, int body);
    return {2'b00, 2'b10, 4'(fop), 22'(body)};
  endfunction

  function automatic logic [29:0] xu(int op, int rd, int rs, int rt, int aux);
    return {2'b00, 2'b11, 6'(op), 5'(rd), 5'(rs), 5'(rt), 5'(aux)};
  endfunction

  function automatic logic [13:0] sub(int sel, int f);
    return {3'(sel), 11'(f)};
  endfunction

  // condition field: C, N, W, P
  function automatic int cnd(int neg, int is_new, int p);
    return 16 + neg * 8 + is_new * 4 + p;
  endfunction

  // apply a packet: parse 01 on every word but the last, which gets 10
  task automatic put(input logic [29:0] body[$], input int marks = 0, input int bad = 0,
                     input int ferr = 0);
    int n;
    n = body.size();
    words = '0;
    for (int i = 0; i < n; i++) begin
      words[i] = {(i == n - 1) ? 2'b10 : 2'b01, body[i]};
    end
    words[n-1][29:28] = 2'(marks);
    nwords = 3'(n);
    bad_parse = 1'(bad);
    fetch_err = 1'(ferr);
    loop_end = 2'(marks);
    valid = 1'b1;
    @(posedge clk);
    #1;
  endtask

  // a packet whose last word is a duplex
  task automatic put_duplex(input logic [29:0] body[$], input logic [13:0] hi,
                            input logic [13:0] lo, input int marks = 0);
    int n;
    n = body.size() + 1;
    words = '0;
    for (int i = 0; i < n - 1; i++) words[i] = {2'b01, body[i]};
    words[n-1] = {2'b00, hi, 2'(marks), lo};
    nwords = 3'(n);
    bad_parse = 1'b0;
    fetch_err = 1'b0;
    loop_end = 2'(marks);
    valid = 1'b1;
    @(posedge clk);
    #1;
  endtask

  task automatic chk(input string what, input logic [63:0] got, input logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      $display("FAIL %s: %s = %h, expected %h", name, what, got, exp);
    end
  endtask

  task automatic chk_ref(input string what, input reg_ref_t r, input int en, input int pair,
                         input int id);
    chk({what, ".en"}, 64'(r.en), 64'(en));
    if (en != 0) begin
      chk({what, ".pair"}, 64'(r.pair), 64'(pair));
      chk({what, ".id"}, 64'(r.id), 64'(id));
    end
  endtask

  function automatic logic [63:0] regs(int ids[$]);
    logic [63:0] m;
    m = '0;
    foreach (ids[i]) m[ids[i]] = 1'b1;
    return m;
  endfunction

  task automatic legal();
    chk("illegal", 64'(pkt.header.illegal), 0);
  endtask

  task automatic illegal(input string why);
    name = why;
    chk("illegal", 64'(pkt.header.illegal), 1);
    chk("rd_mask", 64'(pkt.summary.rd_mask), 0);
    chk("has_flow", 64'(pkt.summary.has_flow), 0);
    for (int s = 0; s < NumSlots; s++) chk($sformatf("uop%0d.cls", s), 64'(pkt.uop[s].cls), 0);
  endtask

  task automatic empty_slot(input int s);
    chk($sformatf("uop%0d.cls", s), 64'(pkt.uop[s].cls), UC_NOP);
    chk_ref($sformatf("uop%0d.d", s), pkt.uop[s].d, 0, 0, 0);
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    valid = 1'b0;
    words = '0;
    nwords = 3'd1;
    bad_parse = 1'b0;
    fetch_err = 1'b0;
    loop_end = '0;
    op_ppkt = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    // alu32 register form, single word goes to D1
    name  = "add";
    put('{alu_r(1, 3, 1, 2, 0)});
    legal();
    for (int s = 0; s < 3; s++) empty_slot(s);
    chk("cls", 64'(pkt.uop[3].cls), UC_ALU);
    chk("op", 64'(pkt.uop[3].op), ALU_ADD);
    chk_ref("a", pkt.uop[3].a, 1, 0, 1);
    chk_ref("b", pkt.uop[3].b, 1, 0, 2);
    chk_ref("d", pkt.uop[3].d, 1, 0, 3);
    chk("d_long", 64'(pkt.uop[3].d_long), 0);
    chk("cond.en", 64'(pkt.uop[3].cond.en), 0);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{1, 2}));
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{3}));
    chk("wr_long", 64'(pkt.summary.wr_long), 0);
    chk("seq_pc", 64'(pkt.header.seq_pc), 32'h1004);
    chk("pc", 64'(pkt.header.pc), 32'h1000);

    name = "nop";
    put('{alu_r(0, 7, 7, 7, 31)});
    legal();
    empty_slot(3);
    chk("rd_mask", 64'(pkt.summary.rd_mask), 0);
    chk("prd_mask", 64'(pkt.summary.prd_mask), 0);

    name = "conditional sxth";
    put('{alu_r(25, 9, 10, 0, cnd(1, 0, 3))});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_SXTH);
    chk("cond", 64'(pkt.uop[3].cond), 64'(5'b11011));
    chk_ref("b", pkt.uop[3].b, 0, 0, 0);
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b1000);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{10}));

    name = "reserved func";
    put('{alu_r(29, 1, 2, 3, 0)});
    illegal("reserved func");

    // compares and .new
    name = "cmp and new";
    put('{alu_r(14, 2, 4, 5, 0), alu_r(1, 6, 7, 8, cnd(0, 1, 2))});
    legal();
    empty_slot(0);
    empty_slot(1);
    chk("op2", 64'(pkt.uop[2].op), ALU_CMPEQ);
    chk("pd_en", 64'(pkt.uop[2].pd_en), 1);
    chk("pd", 64'(pkt.uop[2].pd), 2);
    chk_ref("d2", pkt.uop[2].d, 0, 0, 0);
    chk("cond3", 64'(pkt.uop[3].cond), 64'(5'b10110));
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b0100);
    chk("prd_mask", 64'(pkt.summary.prd_mask), 0);
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{6}));

    put('{alu_r(14, 2, 4, 5, 0), alu_r(1, 6, 7, 8, cnd(0, 1, 1))});
    illegal("new without producer");
    put('{xu(6, 1, 2, 4, 0), alu_r(0, 0, 0, 0, 0), alu_r(1, 6, 7, 8, cnd(0, 1, 1))});
    illegal("new from a vector compare");
    put('{alu_r(15, 5, 1, 2, 0)});
    illegal("cmp rd high bits");

    name = "cmp.gtu";
    put('{alu_r(16, 1, 1, 2, cnd(0, 0, 0))});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_CMPGTU);
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0001);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b0010);

    name = "mux";
    put('{alu_r(17, 1, 2, 3, 8 + 1)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_MUX);
    chk("cond", 64'(pkt.uop[3].cond), 64'(5'b11001));
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0010);
    chk_ref("d", pkt.uop[3].d, 1, 0, 1);
    put('{alu_r(17, 1, 2, 3, cnd(0, 0, 1))});
    illegal("mux with C");

    name = "combine";
    put('{alu_r(18, 4, 7, 9, 0)});
    legal();
    chk_ref("d", pkt.uop[3].d, 1, 1, 4);
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{4, 5}));
    put('{alu_r(18, 5, 7, 9, 0)});
    illegal("combine odd");

    name = "and.p";
    put('{alu_r(20, 3, 0, 1, 0)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_PAND);
    chk("ps", 64'(pkt.uop[3].ps), 0);
    chk("pt", 64'(pkt.uop[3].pt), 1);
    chk("pd", 64'(pkt.uop[3].pd), 3);
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0011);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b1000);
    chk("rd_mask", 64'(pkt.summary.rd_mask), 0);
    name = "not.p";
    put('{alu_r(23, 0, 2, 0, 0)});
    legal();
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0100);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b0001);
    put('{alu_r(21, 0, 6, 1, 0)});
    illegal("or.p field");

    // alu32 immediate form
    name = "addi";
    put('{alu_i(0, 4, 5, -3)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_ADD);
    chk("b_imm", 64'(pkt.uop[3].b_imm), 1);
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_FFFD);
    chk_ref("a", pkt.uop[3].a, 1, 0, 5);
    chk_ref("b", pkt.uop[3].b, 0, 0, 0);
    chk_ref("d", pkt.uop[3].d, 1, 0, 4);

    name = "ori";
    put('{alu_i(2, 4, 5, 12'h7F0)});
    chk("op", 64'(pkt.uop[3].op), ALU_OR);
    chk("imm", 64'(pkt.uop[3].imm), 32'h0000_07F0);

    name = "shifti sra";
    put('{alu_i(3, 1, 2, (2 << 5) | 5)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_SRA);
    chk("imm", 64'(pkt.uop[3].imm), 5);
    put('{alu_i(3, 1, 2, (3 << 5) | 5)});
    illegal("shifti kind 3");
    put('{alu_i(3, 1, 2, (1 << 7) | 5)});
    illegal("shifti high bits");

    name = "cmpi.gtu";
    put('{alu_i(6, 3, 2, 12'hFFF)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_CMPGTU);
    chk("imm", 64'(pkt.uop[3].imm), 32'h0000_0FFF);
    chk("pd", 64'(pkt.uop[3].pd), 3);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b1000);
    chk("wr_short", 64'(pkt.summary.wr_short), 0);
    put('{alu_i(4, 5, 2, 1)});
    illegal("cmpi rd high bits");
    name = "cmpi.gt";
    put('{alu_i(5, 0, 2, 12'hFFF)});
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_FFFF);

    name = "movi";
    put('{movi(9, 0, 16'h8001)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_MOVI);
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_8001);
    chk("rd_mask", 64'(pkt.summary.rd_mask), 0);
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{9}));
    name = "movhi";
    put('{movi(9, 1, 16'h1234)});
    legal();
    chk("op", 64'(pkt.uop[3].op), ALU_MOVHI);
    chk("imm", 64'(pkt.uop[3].imm), 32'h1234_0000);
    chk_ref("a", pkt.uop[3].a, 1, 0, 9);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{9}));

    // memory forms
    name = "memw load";
    put('{mem_a(4, 0, 2, 3, -2)});
    legal();
    chk("cls", 64'(pkt.uop[3].cls), UC_MEM);
    chk("load", 64'(pkt.uop[3].mem.load), 1);
    chk("store", 64'(pkt.uop[3].mem.store), 0);
    chk("size", 64'(pkt.uop[3].mem.size), SZ_W);
    chk("mode", 64'(pkt.uop[3].mem.mode), AM_IMM);
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_FFF8);
    chk_ref("a", pkt.uop[3].a, 1, 0, 3);
    chk_ref("d", pkt.uop[3].d, 1, 0, 2);
    chk("d_long", 64'(pkt.uop[3].d_long), 1);
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{2}));
    chk("wr_short", 64'(pkt.summary.wr_short), 0);
    chk("has_mem", 64'(pkt.summary.has_mem), 1);
    chk("has_store", 64'(pkt.summary.has_store), 0);

    name = "memb load";
    put('{mem_a(0, 0, 2, 3, 5)});
    chk("sign", 64'(pkt.uop[3].mem.sign), 1);
    chk("imm", 64'(pkt.uop[3].imm), 5);
    name = "memuh load";
    put('{mem_a(3, 0, 2, 3, 5)});
    chk("sign", 64'(pkt.uop[3].mem.sign), 0);
    chk("size", 64'(pkt.uop[3].mem.size), SZ_H);
    chk("imm", 64'(pkt.uop[3].imm), 10);

    name = "memd load post";
    put('{mem_a(5, 1, 4, 6, 1)});
    legal();
    chk("mode", 64'(pkt.uop[3].mem.mode), AM_POSTI);
    chk("imm", 64'(pkt.uop[3].imm), 8);
    chk_ref("d", pkt.uop[3].d, 1, 1, 4);
    chk_ref("base_upd", pkt.uop[3].base_upd, 1, 0, 6);
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{4, 5}));
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{6}));
    put('{mem_a(5, 0, 5, 6, 1)});
    illegal("memd odd");
    put('{mem_a(6, 0, 4, 6, 1)});
    illegal("reserved type 6");
    put('{mem_a(12, 0, 4, 6, 1)});
    illegal("reserved type 12");
    put('{mem_a(4, 1, 6, 6, 1)});
    illegal("load onto its own base");

    name = "memd store";
    put('{mem_a(11, 0, 8, 1, -1)});
    legal();
    chk("store", 64'(pkt.uop[3].mem.store), 1);
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_FFF8);
    chk_ref("c", pkt.uop[3].c, 1, 1, 8);
    chk_ref("d", pkt.uop[3].d, 0, 0, 0);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{1, 8, 9}));
    chk("has_store", 64'(pkt.summary.has_store), 1);

    name = "indexed load";
    put('{mem_b(2, 0, 1, 2, 9)});
    legal();
    chk("mode", 64'(pkt.uop[3].mem.mode), AM_REG);
    chk_ref("b", pkt.uop[3].b, 1, 0, 9);
    chk_ref("base_upd", pkt.uop[3].base_upd, 0, 0, 0);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{2, 9}));

    name = "circular store";
    put('{mem_b(9, 2, 3, 4, 1)});
    legal();
    chk("mode", 64'(pkt.uop[3].mem.mode), AM_CIRC);
    chk("msel", 64'(pkt.uop[3].mem.msel), 1);
    chk_ref("b", pkt.uop[3].b, 1, 0, 33);
    chk_ref("c", pkt.uop[3].c, 1, 0, 3);
    chk_ref("base_upd", pkt.uop[3].base_upd, 1, 0, 4);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{3, 4, 33, 35}));
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{4}));

    name = "postm and brev";
    put('{mem_b(4, 1, 3, 4, 0)});
    chk("mode", 64'(pkt.uop[3].mem.mode), AM_POSTM);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{4, 32}));
    put('{mem_b(4, 3, 3, 4, 0)});
    chk("mode", 64'(pkt.uop[3].mem.mode), AM_BREV);
    put('{mem_b(4, 1, 3, 4, 2)});
    illegal("postm x high bits");
    put('{mem_b(4, 0, 3, 4, 2, 1)});
    illegal("form b low bits");

    name = "conditional memub";
    put('{mem_c(1, 7, 8, cnd(0, 0, 2), 31)});
    legal();
    chk("cond", 64'(pkt.uop[3].cond), 64'(5'b10010));
    chk("imm", 64'(pkt.uop[3].imm), 31);
    chk("size", 64'(pkt.uop[3].mem.size), SZ_B);
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0100);

    name = "memop";
    put('{memop(1, 2, 1, 5, 3, 7)});
    legal();
    chk("memop", 64'(pkt.uop[3].mem.memop), 1);
    chk("mop", 64'(pkt.uop[3].mem.mop), MOP_SUB);
    chk("mop_imm", 64'(pkt.uop[3].mem.mop_imm), 1);
    chk("aux", 64'(pkt.uop[3].aux), 7);
    chk("imm", 64'(pkt.uop[3].imm), 12);
    chk_ref("c", pkt.uop[3].c, 0, 0, 0);
    chk("has_memop", 64'(pkt.summary.has_memop), 1);
    chk("wr_short", 64'(pkt.summary.wr_short), 0);
    chk("wr_long", 64'(pkt.summary.wr_long), 0);
    name = "memop register";
    put('{memop(3, 0, 0, 5, 3, 7)});
    chk_ref("c", pkt.uop[3].c, 1, 0, 7);
    chk("imm", 64'(pkt.uop[3].imm), 3);
    put('{memop(0, 3, 0, 5, 3, 7)});
    illegal("memop size 3");
    put('{mem_a(4, 0, 2, 3, 0), memop(0, 2, 0, 5, 3, 7)});
    illegal("memop with load");
    put('{memop(0, 2, 0, 5, 3, 7), memop(2, 2, 1, 6, 3, 7)});
    illegal("two memops");

    name = "new of a conditional compare";
    put('{alu_r(14, 2, 4, 5, cnd(0, 0, 0)), alu_r(1, 6, 7, 8, cnd(0, 1, 2))});
    legal();
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0101);

    // a predicate writer may be conditional on a predicate before the packet only
    put('{alu_r(14, 2, 4, 5, 0), alu_r(15, 1, 4, 5, cnd(0, 1, 2))});
    illegal("compare on a new predicate");
    put('{alu_r(14, 2, 4, 5, 0), alu_r(20, 1, 0, 3, cnd(1, 1, 2))});
    illegal("predicate logic on a new predicate");
    put('{alu_r(16, 3, 4, 5, 0), alu_r(23, 0, 1, 0, cnd(0, 1, 3))});
    illegal("predicate not on a new predicate");
    put('{flow (4, (0 << 20) | (1 << 18) | (2 << 13) | (3 << 8) | 4), alu_r(21, 2, 1, 0, cnd(0, 1, 1))});
    illegal("predicate logic on a new compare-and-jump result");
    name = "compare on an old predicate and a new read of it";
    put('{alu_r(14, 2, 4, 5, 0), alu_r(15, 1, 4, 5, cnd(0, 0, 2)), alu_r(1, 6, 7, 8, cnd(0, 1, 1))});
    legal();
    chk("cond2", 64'(pkt.uop[2].cond), 64'(5'b10010));
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0110);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b0110);
    name = "new read by a store of a compare result";
    put('{alu_r(14, 1, 4, 5, 0), mem_c(8, 2, 3, cnd(0, 1, 1), 0)});
    legal();
    chk("cond3", 64'(pkt.uop[3].cond), 64'(5'b10101));
    chk("prd_mask", 64'(pkt.summary.prd_mask), 0);

    name = "mux with new select";
    put('{alu_r(15, 1, 4, 5, 0), alu_r(17, 2, 3, 4, 4 + 1)});
    legal();
    chk("cond3", 64'(pkt.uop[3].cond), 64'(5'b10101));
    chk("prd_mask", 64'(pkt.summary.prd_mask), 0);
    put('{alu_r(15, 1, 4, 5, 0), alu_r(17, 2, 3, 4, 4 + 2)});
    illegal("mux new select without producer");

    // slot classes
    put('{mem_a(4, 0, 2, 3, 0), alu_r(1, 1, 1, 1, 0), alu_r(1, 4, 4, 4, 0)});
    illegal("memory in X1");
    put('{xu(0, 2, 4, 6, 0)});
    illegal("xu in D1");
    name = "xu and memory in place";
    put('{xu(0, 2, 4, 6, 0), xu(1, 8, 4, 6, 0), mem_a(4, 0, 10, 3, 0), mem_a(10, 0, 11, 3, 1)});
    legal();
    chk("cls0", 64'(pkt.uop[0].cls), UC_XU);
    chk("cls1", 64'(pkt.uop[1].cls), UC_XU);
    chk("cls2", 64'(pkt.uop[2].cls), UC_MEM);
    chk("cls3", 64'(pkt.uop[3].cls), UC_MEM);
    chk("op1", 64'(pkt.uop[1].op), XU_VSUB);
    chk("seq_pc", 64'(pkt.header.seq_pc), 32'h1010);

    // xu
    name = "vadd sat";
    put('{xu(0, 2, 4, 6, 5'b00101), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("cls1", 64'(pkt.uop[1].cls), UC_XU);
    chk("op", 64'(pkt.uop[1].op), XU_VADD);
    chk("aux", 64'(pkt.uop[1].aux), 5);
    chk_ref("a", pkt.uop[1].a, 1, 1, 4);
    chk_ref("b", pkt.uop[1].b, 1, 1, 6);
    chk_ref("c", pkt.uop[1].c, 0, 0, 0);
    chk_ref("d", pkt.uop[1].d, 1, 1, 2);
    chk("d_long", 64'(pkt.uop[1].d_long), 1);
    chk("usr_wr", 64'(pkt.uop[1].usr_wr), 1);
    chk("pkt.usr_wr", 64'(pkt.summary.usr_wr), 1);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{4, 5, 6, 7}));
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{2, 3}));

    name = "xu in X1";
    put('{xu(0, 2, 4, 6, 5'b00101), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("cls0", 64'(pkt.uop[0].cls), UC_NOP);
    chk("cls1", 64'(pkt.uop[1].cls), UC_XU);
    put('{xu(0, 2, 4, 6, 5'b00101), xu(1, 8, 10, 12, 5'b00100), alu_r(0, 0, 0, 0, 0)});
    illegal("xu in D0");
    name = "two saturating xu";
    put('{xu(0, 2, 4, 6, 5'b00101), xu(1, 8, 10, 12, 5'b00100), alu_r(0, 0, 0, 0, 0),
        alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("usr_wr", 64'(pkt.summary.usr_wr), 1);

    name = "vcmp";
    put('{xu(7, 1, 4, 6, 1), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("pd_en", 64'(pkt.uop[1].pd_en), 1);
    chk("pd_long", 64'(pkt.uop[1].pd_long), 1);
    chk("pd", 64'(pkt.uop[1].pd), 1);
    chk_ref("d", pkt.uop[1].d, 0, 0, 0);
    chk("pwr_long", 64'(pkt.summary.pwr_long), 4'b0010);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 0);
    put('{xu(7, 1, 4, 6, 4), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("vcmp sat bit");

    name = "vasl";
    put('{xu(9, 2, 4, 7, 2), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("b", pkt.uop[1].b, 1, 0, 7);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{4, 5, 7}));

    name = "vdmpy acc";
    put('{xu(16, 10, 4, 6, 3), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("c", pkt.uop[1].c, 1, 1, 10);
    chk("usr_wr", 64'(pkt.uop[1].usr_wr), 0);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{4, 5, 6, 7, 10, 11}));

    name = "vfir";
    put('{xu(17, 10, 4, 7, 5'b00110), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("b", pkt.uop[1].b, 1, 0, 7);
    chk_ref("c", pkt.uop[1].c, 0, 0, 0);
    chk("usr_wr", 64'(pkt.uop[1].usr_wr), 1);

    name = "vmpywh";
    put('{xu(19, 10, 4, 7, 5'b00011), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("b", pkt.uop[1].b, 1, 0, 7);
    chk("usr_wr", 64'(pkt.uop[1].usr_wr), 0);

    name = "mpy unsigned acc";
    put('{xu(20, 10, 3, 5, 5'b01001), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("a", pkt.uop[1].a, 1, 0, 3);
    chk_ref("b", pkt.uop[1].b, 1, 0, 5);
    chk_ref("c", pkt.uop[1].c, 1, 1, 10);
    chk_ref("d", pkt.uop[1].d, 1, 1, 10);
    put('{xu(20, 10, 3, 5, 5'b00010), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("mpy aux bit 1");

    name = "mpyi";
    put('{xu(21, 9, 3, 5, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("d", pkt.uop[1].d, 1, 0, 9);
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{9}));

    name = "cmpy";
    put('{xu(22, 9, 3, 5, 1), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("usr_wr", 64'(pkt.uop[1].usr_wr), 1);
    chk_ref("c", pkt.uop[1].c, 0, 0, 0);

    name = "lmsmac";
    put('{xu(23, 9, 3, 5, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("c", pkt.uop[1].c, 1, 0, 9);
    chk("usr_wr", 64'(pkt.uop[1].usr_wr), 1);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{3, 5, 9}));

    name = "vrsad";
    put('{xu(24, 12, 4, 6, 1), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk_ref("c", pkt.uop[1].c, 1, 1, 12);

    name = "vacs";
    put('{xu(25, 9, 3, 5, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("hist_wr", 64'(pkt.uop[1].hist_wr), 1);
    chk("pkt.hist_wr", 64'(pkt.summary.hist_wr), 1);
    chk("pkt.hist_rd", 64'(pkt.summary.hist_rd), 1);
    chk("pkt.usr_wr", 64'(pkt.summary.usr_wr), 0);
    chk_ref("d", pkt.uop[1].d, 1, 0, 9);
    put('{xu(25, 9, 3, 5, 0), xu(25, 10, 3, 5, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("two vacs");
    put('{xu(25, 9, 3, 5, 0), flow (9, (10 << 17) | (4 << 12)), alu_r(0, 0, 0, 0, 0)});
    illegal("vacs and tfrcr hist");
    put('{xu(0, 2, 4, 6, 5'b00100), flow (9, (7 << 17) | (4 << 12)), alu_r(0, 0, 0, 0, 0)});
    illegal("saturation and tfrcr usr");
    put('{xu(0, 3, 4, 6, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("xu odd pair");
    put('{xu(15, 2, 4, 6, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("xu op 15");
    put('{xu(26, 2, 4, 6, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("xu op 26");
    put('{xu(12, 2, 4, 6, 1), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)});
    illegal("and64 aux");

    // flow
    name = "conditional jump";
    put('{flow (0, (cnd(0, 0, 1) << 17) | 17'h1FFFF)});
    legal();
    chk("cls", 64'(pkt.uop[3].cls), UC_FLOW);
    chk("fl.op", 64'(pkt.uop[3].fl.op), FL_JUMP);
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_FFFC);
    chk("cond", 64'(pkt.uop[3].cond), 64'(5'b10001));
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b0010);
    chk("has_flow", 64'(pkt.summary.has_flow), 1);
    chk("flow_slot", 64'(pkt.summary.flow_slot), 3);

    name = "call";
    put('{flow (1, 20), alu_r(0, 0, 0, 0, 0)});
    legal();
    chk("flow_slot", 64'(pkt.summary.flow_slot), 2);
    chk("imm", 64'(pkt.uop[2].imm), 80);
    chk_ref("d", pkt.uop[2].d, 1, 0, 31);
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{31}));
    put('{flow (1, 20), alu_r(1, 31, 1, 1, 0)});
    illegal("call and r31 write");

    name = "callr";
    put('{flow (3, 6 << 12)});
    legal();
    chk("fl.op", 64'(pkt.uop[3].fl.op), FL_CALLR);
    chk_ref("a", pkt.uop[3].a, 1, 0, 6);
    chk_ref("d", pkt.uop[3].d, 1, 0, 31);

    name = "cmpjump";
    put('{flow (4, (1 << 20) | (2 << 18) | (3 << 13) | (4 << 8) | 8'hFE),
        alu_r(1, 1, 1, 1, cnd(0, 1, 2))});
    legal();
    chk("fl.cmp", 64'(pkt.uop[2].fl.cmp), 1);
    chk("pd", 64'(pkt.uop[2].pd), 2);
    chk_ref("a", pkt.uop[2].a, 1, 0, 3);
    chk_ref("b", pkt.uop[2].b, 1, 0, 4);
    chk("imm", 64'(pkt.uop[2].imm), 32'hFFFF_FFF8);
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b0100);
    put('{flow (4, (3 << 20) | (2 << 18) | (3 << 13) | (4 << 8))});
    illegal("cmpjump cmp 3");
    put('{flow (4, (2 << 18) | (3 << 13) | (4 << 8)), alu_r(14, 2, 1, 1, 0)});
    illegal("two predicate writes");

    name = "loop immediate";
    put('{flow (5, (1 << 21) | (10'h3FF << 10) | 100)});
    legal();
    chk("fl.op", 64'(pkt.uop[3].fl.op), FL_LOOP);
    chk("fl.level", 64'(pkt.uop[3].fl.level), 1);
    chk("fl.regcount", 64'(pkt.uop[3].fl.regcount), 0);
    chk("fl.cnt", 64'(pkt.uop[3].fl.cnt), 100);
    chk("imm", 64'(pkt.uop[3].imm), 32'hFFFF_FFFC);
    chk("cr_wr", 64'(pkt.summary.cr_wr), 1);
    chk("rd_mask", 64'(pkt.summary.rd_mask), 0);
    name = "loop register";
    put('{flow (5, (1 << 20) | (2 << 10) | 17)});
    legal();
    chk("fl.regcount", 64'(pkt.uop[3].fl.regcount), 1);
    chk_ref("a", pkt.uop[3].a, 1, 0, 17);
    put('{flow (5, (1 << 20) | (2 << 10) | (1 << 5) | 17)});
    illegal("loop register count high bits");

    name = "trap";
    put('{flow (6, 8'h5A)});
    legal();
    chk("is_trap", 64'(pkt.summary.is_trap), 1);
    chk("fl.cnt", 64'(pkt.uop[3].fl.cnt), 8'h5A);
    put('{flow (6, (1 << 8) | 8'h5A)});
    illegal("trap high bits");
    name = "rte";
    put('{flow (7, 0)});
    legal();
    chk("fl.op", 64'(pkt.uop[3].fl.op), FL_RTE);
    put('{flow (7, 4)});
    illegal("rte bits");
    name = "wait";
    put('{flow (8, 0)});
    legal();
    chk("is_wait", 64'(pkt.summary.is_wait), 1);
    put('{flow (8, 1 << 21)});
    illegal("wait bits");
    put('{flow (11, 0)});
    illegal("flow op 11");
    put('{flow (0, 0), flow (8, 0)});
    illegal("two flows");

    name = "tfrcr m1";
    put('{flow (9, (6 << 17) | (3 << 12))});
    legal();
    chk("fl.cr", 64'(pkt.uop[3].fl.cr), 6);
    chk_ref("a", pkt.uop[3].a, 1, 0, 3);
    chk_ref("d", pkt.uop[3].d, 1, 0, 33);
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{33}));
    chk("cr_wr", 64'(pkt.summary.cr_wr), 0);
    name = "tfrcr preds";
    put('{flow (9, (4 << 17) | (3 << 12))});
    legal();
    chk("pwr_short", 64'(pkt.summary.pwr_short), 4'b1111);
    put('{flow (9, (4 << 17) | (3 << 12)), alu_r(14, 3, 1, 1, 0)});
    illegal("tfrcr preds and compare");
    name = "tfrcr lc0";
    put('{flow (9, (1 << 17) | (3 << 12))});
    legal();
    chk("cr_wr", 64'(pkt.summary.cr_wr), 1);
    name = "tfrcr sched";
    put('{flow (9, (17 << 17) | (3 << 12))});
    legal();
    chk("cr_wr", 64'(pkt.summary.cr_wr), 1);
    name = "tfrcr usr";
    put('{flow (9, (7 << 17) | (3 << 12))});
    legal();
    chk("usr_wr", 64'(pkt.summary.usr_wr), 1);
    chk("cr_wr", 64'(pkt.summary.cr_wr), 0);
    put('{flow (9, (11 << 17) | (3 << 12))});
    illegal("tfrcr pc");
    put('{flow (9, (18 << 17) | (3 << 12))});
    illegal("tfrcr tid");
    put('{flow (9, (19 << 17) | (3 << 12))});
    illegal("tfrcr c19");

    name = "tfrrc cs0";
    put('{flow (10, (5 << 17) | (8 << 12))});
    legal();
    chk_ref("a", pkt.uop[3].a, 1, 0, 34);
    chk_ref("d", pkt.uop[3].d, 1, 0, 5);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{34}));
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{5}));
    name = "tfrrc sa1";
    put('{flow (10, (5 << 17) | (2 << 12))});
    chk("cr_rd", 64'(pkt.summary.cr_rd), 1);
    name = "tfrrc usr";
    put('{flow (10, (5 << 17) | (7 << 12))});
    chk("usr_rd", 64'(pkt.summary.usr_rd), 1);
    chk("cr_rd", 64'(pkt.summary.cr_rd), 0);
    name = "tfrrc hist";
    put('{flow (10, (5 << 17) | (10 << 12))});
    chk("hist_rd", 64'(pkt.summary.hist_rd), 1);
    name = "tfrrc preds";
    put('{flow (10, (5 << 17) | (4 << 12))});
    chk("prd_mask", 64'(pkt.summary.prd_mask), 4'b1111);
    name = "tfrrc tid";
    put('{flow (10, (5 << 17) | (18 << 12))});
    legal();
    chk("cr_rd", 64'(pkt.summary.cr_rd), 0);
    put('{flow (10, (5 << 17) | (20 << 12))});
    illegal("tfrrc c20");

    // duplex
    name = "duplex";
    put_duplex('{alu_r(1, 9, 9, 9, 0)}, sub(4, (2 << 8) | 8'hFB), sub(0, (1 << 8) | (3 << 5) | 2));
    legal();
    empty_slot(0);
    chk("cls1", 64'(pkt.uop[1].cls), UC_ALU);
    chk_ref("d1", pkt.uop[1].d, 1, 0, 9);
    chk("cls2", 64'(pkt.uop[2].cls), UC_MEM);
    chk("load2", 64'(pkt.uop[2].mem.load), 1);
    chk("size2", 64'(pkt.uop[2].mem.size), SZ_W);
    chk("imm2", 64'(pkt.uop[2].imm), 8);
    chk_ref("a2", pkt.uop[2].a, 1, 0, 3);
    chk_ref("d2", pkt.uop[2].d, 1, 0, 1);
    chk("cls3", 64'(pkt.uop[3].cls), UC_ALU);
    chk("op3", 64'(pkt.uop[3].op), ALU_ADD);
    chk("imm3", 64'(pkt.uop[3].imm), 32'hFFFF_FFFB);
    chk_ref("a3", pkt.uop[3].a, 1, 0, 2);
    chk_ref("d3", pkt.uop[3].d, 1, 0, 2);
    chk("rd_mask", 64'(pkt.summary.rd_mask), regs('{2, 3, 9}));
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{2, 9}));
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{1}));
    chk("seq_pc", 64'(pkt.header.seq_pc), 32'h1008);

    name = "duplex alone";
    put_duplex('{}, sub(5, (12 << 4) | 15), sub(6, (10 << 7) | 7'h40));
    legal();
    empty_slot(0);
    empty_slot(1);
    chk("op2", 64'(pkt.uop[2].op), ALU_MOVI);
    chk("imm2", 64'(pkt.uop[2].imm), 32'hFFFF_FFC0);
    chk_ref("d2", pkt.uop[2].d, 1, 0, 10);
    chk("op3", 64'(pkt.uop[3].op), ALU_TFR);
    chk_ref("a3", pkt.uop[3].a, 1, 0, 15);
    chk_ref("d3", pkt.uop[3].d, 1, 0, 12);

    name = "duplex memd";
    put_duplex('{}, sub(3, (3 << 8) | (4 << 5) | 5'h1F), sub(2, (1 << 8) | (5 << 5) | 2));
    legal();
    chk("mode2", 64'(pkt.uop[2].mem.mode), AM_POSTI);
    chk("size2", 64'(pkt.uop[2].mem.size), SZ_D);
    chk("imm2", 64'(pkt.uop[2].imm), 16);
    chk_ref("d2", pkt.uop[2].d, 1, 1, 2);
    chk_ref("base2", pkt.uop[2].base_upd, 1, 0, 5);
    chk("store3", 64'(pkt.uop[3].mem.store), 1);
    chk("imm3", 64'(pkt.uop[3].imm), 32'hFFFF_FFF8);
    chk_ref("c3", pkt.uop[3].c, 1, 1, 6);
    chk_ref("base3", pkt.uop[3].base_upd, 1, 0, 4);
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{2, 3}));
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{4, 5}));

    name = "duplex memub and store";
    put_duplex('{}, sub(1, (2 << 8) | (3 << 5) | 1), sub(7, (1 << 8) | (3 << 5) | 9));
    legal();
    chk("size2", 64'(pkt.uop[2].mem.size), SZ_B);
    chk("sign2", 64'(pkt.uop[2].mem.sign), 0);
    chk("imm2", 64'(pkt.uop[2].imm), 9);
    chk("imm3", 64'(pkt.uop[3].imm), 4);
    chk_ref("c3", pkt.uop[3].c, 1, 0, 2);
    chk("has_store", 64'(pkt.summary.has_store), 1);

    put_duplex('{alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0), alu_r(0, 0, 0, 0, 0)}, sub(4, 0), sub(
               4, 1 << 8));
    illegal("duplex packet of four words");
    put_duplex('{}, sub(4, (1 << 8) | 1), sub(6, (1 << 7) | 1));
    illegal("duplex writes one register twice");
    put_duplex('{}, sub(5, (1 << 8) | (2 << 4) | 1), sub(4, 1 << 8));
    illegal("duplex tfr high bits");

    // write conflicts
    put('{alu_r(1, 1, 2, 3, 0), alu_r(2, 1, 2, 3, 0)});
    illegal("two writes of r1");
    put('{alu_r(1, 1, 2, 3, cnd(0, 0, 0)), alu_r(2, 1, 2, 3, cnd(1, 0, 0))});
    illegal("two conditional writes");
    put('{alu_r(18, 4, 2, 3, 0), alu_r(1, 5, 2, 3, 0)});
    illegal("pair and high half");
    put('{mem_a(4, 1, 2, 6, 1), alu_r(1, 6, 2, 3, 0)});
    illegal("base update and alu");
    put('{xu(0, 2, 4, 6, 0), flow (9, (5 << 17) | (3 << 12)), mem_a(4, 0, 2, 6, 1)});
    illegal("xu and load of one pair half");
    put('{flow (9, (1 << 17) | (3 << 12))}, 1);
    illegal("loop end and tfrcr lc0");
    put('{flow (5, 100)}, 1);
    illegal("loop end and loop setup");

    name = "loop end of 1 and loop 0 setup";
    put('{flow (5, 100)}, 2);
    legal();
    chk("loop_end", 64'(pkt.header.loop_end), 2);
    chk("cr_wr", 64'(pkt.summary.cr_wr), 1);

    name = "loop end marks";
    put('{alu_r(1, 1, 2, 3, 0), alu_r(1, 4, 2, 3, 0)}, 3);
    legal();
    chk("loop_end", 64'(pkt.header.loop_end), 3);
    chk("cr_wr", 64'(pkt.summary.cr_wr), 1);
    chk("cr_rd", 64'(pkt.summary.cr_rd), 0);

    // parse and fetch faults
    put('{alu_r(1, 1, 2, 3, 0)}, 0, 1);
    illegal("parse fault");
    name = "fetch error";
    put('{alu_r(1, 1, 2, 3, 0)}, 0, 0, 1);
    chk("fetch_err", 64'(pkt.header.fetch_err), 1);
    chk("illegal", 64'(pkt.header.illegal), 0);
    chk("cls3", 64'(pkt.uop[3].cls), UC_NOP);
    chk("wr_short", 64'(pkt.summary.wr_short), 0);

    // pre-decoded slots: words in slot order, register operands extracted
    name = "slot words";
    put('{xu(0, 12, 4, 6, 0), alu_r(1, 8, 1, 2, 0), mem_a(4, 1, 10, 3, 0)});
    legal();
    chk("valid", 64'({ppkt.slot[3].valid, ppkt.slot[2].valid, ppkt.slot[1].valid,
                      ppkt.slot[0].valid}), 4'b1110);
    chk("word1", 64'(ppkt.slot[1].word), 64'({2'b01, xu(0, 12, 4, 6, 0)}));
    chk("word3", 64'(ppkt.slot[3].word), 64'({2'b10, mem_a(4, 1, 10, 3, 0)}));
    chk("sub", 64'({ppkt.slot[3].sub, ppkt.slot[2].sub}), 0);
    chk_ref("slot1.a", ppkt.slot[1].a, 1, 1, 4);
    chk_ref("slot1.b", ppkt.slot[1].b, 1, 1, 6);
    chk_ref("slot3.a", ppkt.slot[3].a, 1, 0, 3);
    chk_ref("slot3.c", ppkt.slot[3].c, 0, 0, 0);
    chk("wr_short", 64'(pkt.summary.wr_short), regs('{3, 8}));
    chk("wr_long", 64'(pkt.summary.wr_long), regs('{10, 12, 13}));
    name = "duplex slots";
    put_duplex('{alu_r(1, 9, 1, 2, 0)}, sub(4, (5 << 8) | 3), sub(1, (2 << 8) | (4 << 5) | 1));
    legal();
    chk("sub", 64'({ppkt.slot[3].sub, ppkt.slot[2].sub}), 2'b11);
    chk("word2", 64'(ppkt.slot[2].word), 64'(sub(1, (2 << 8) | (4 << 5) | 1)));
    chk("word3", 64'(ppkt.slot[3].word), 64'(sub(4, (5 << 8) | 3)));
    chk_ref("slot2.a", ppkt.slot[2].a, 1, 0, 4);
    chk_ref("slot2.c", ppkt.slot[2].c, 1, 0, 2);
    chk_ref("slot3.a", ppkt.slot[3].a, 1, 0, 5);
    chk("cls2", 64'(pkt.uop[2].cls), UC_MEM);
    chk("store2", 64'(pkt.uop[2].mem.store), 1);
    chk("imm2", 64'(pkt.uop[2].imm), 4);
    chk("op3", 64'(pkt.uop[3].op), ALU_ADD);
    chk("imm3", 64'(pkt.uop[3].imm), 3);
    chk("cls1", 64'(pkt.uop[1].cls), UC_ALU);

    // injected micro-ops, decoded in R
    op_ppkt = irq_packet(5'd19);
    #1;
    name = "entry micro-op";
    chk("irq", 64'(op_pkt.header.irq), 1);
    chk("imm", 64'(op_pkt.uop[0].imm), 19);
    for (int s = 0; s < NumSlots; s++) chk($sformatf("uop%0d.cls", s), 64'(op_pkt.uop[s].cls), 0);

    op_ppkt = dbg_packet(1'b1, 1'b0, 5'd7, 32'hdead_beef);
    #1;
    name = "debug register write";
    chk("dbg", 64'(op_pkt.header.dbg), 1);
    chk("cls", 64'(op_pkt.uop[0].cls), UC_ALU);
    chk("op", 64'(op_pkt.uop[0].op), ALU_MOVI);
    chk("imm", 64'(op_pkt.uop[0].imm), 32'hdead_beef);
    chk_ref("d", op_pkt.uop[0].d, 1, 0, 7);
    chk("wr_short", 64'(op_pkt.summary.wr_short), regs('{7}));
    for (int s = 1; s < NumSlots; s++) chk($sformatf("uop%0d.cls", s), 64'(op_pkt.uop[s].cls), 0);

    op_ppkt = dbg_packet(1'b1, 1'b1, 5'(CR_M1), 32'hdead_beef);
    #1;
    name = "debug write of M1";
    chk("cls", 64'(op_pkt.uop[0].cls), UC_FLOW);
    chk("fl.op", 64'(op_pkt.uop[0].fl.op), FL_TFRCR);
    chk("fl.cr", 64'(op_pkt.uop[0].fl.cr), CR_M1);
    chk("b_imm", 64'(op_pkt.uop[0].b_imm), 1);
    chk_ref("d", op_pkt.uop[0].d, 1, 0, IdM1);
    chk("cr_wr", 64'(op_pkt.summary.cr_wr), 1);
    chk("wr_short", 64'(op_pkt.summary.wr_short), regs('{IdM1}));

    op_ppkt = dbg_packet(1'b1, 1'b1, 5'(CR_USR), 32'hdead_beef);
    #1;
    name = "debug write of USR";
    chk("fl.op", 64'(op_pkt.uop[0].fl.op), FL_TFRCR);
    chk("fl.cr", 64'(op_pkt.uop[0].fl.cr), CR_USR);
    chk_ref("d", op_pkt.uop[0].d, 0, 0, 0);
    chk("wr_short", 64'(op_pkt.summary.wr_short), 0);

    op_ppkt = dbg_packet(1'b0, 1'b0, 5'd12, 32'h0);
    #1;
    name = "debug register read";
    chk("cls", 64'(op_pkt.uop[0].cls), UC_FLOW);
    chk("fl.op", 64'(op_pkt.uop[0].fl.op), FL_TFRRC);
    chk("fl.cr", 64'(op_pkt.uop[0].fl.cr), CR_M0);
    chk_ref("a", op_pkt.uop[0].a, 1, 0, 12);
    chk_ref("d", op_pkt.uop[0].d, 0, 0, 0);
    chk("rd_mask", 64'(op_pkt.summary.rd_mask), regs('{12}));

    op_ppkt = dbg_packet(1'b0, 1'b1, 5'(CR_STATUS), 32'h0);
    #1;
    name = "debug read of STATUS";
    chk("fl.op", 64'(op_pkt.uop[0].fl.op), FL_TFRRC);
    chk("fl.cr", 64'(op_pkt.uop[0].fl.cr), CR_STATUS);
    chk_ref("a", op_pkt.uop[0].a, 0, 0, 0);
    chk("rd_mask", 64'(op_pkt.summary.rd_mask), 0);
    chk("cr_rd", 64'(op_pkt.summary.cr_rd), 1);
    chk("has_flow", 64'(op_pkt.summary.has_flow), 1);

    // write micro-op: the memop slot is decoded as usual
    op_ppkt = '0;
    op_ppkt.header.mwr = 1'b1;
    op_ppkt.slot[SlotD1].valid = 1'b1;
    op_ppkt.slot[SlotD1].word = {2'b10, memop(1, 2, 0, 5, 3, 7)};
    op_ppkt.slot[SlotD1].a = '{en: 1'b1, pair: 1'b0, id: 6'd5};
    op_ppkt.slot[SlotD1].c = '{en: 1'b1, pair: 1'b0, id: 6'd7};
    #1;
    name = "write micro-op";
    chk("mwr", 64'(op_pkt.header.mwr), 1);
    chk("cls3", 64'(op_pkt.uop[SlotD1].cls), UC_MEM);
    chk("memop", 64'(op_pkt.uop[SlotD1].mem.memop), 1);
    chk("mop", 64'(op_pkt.uop[SlotD1].mem.mop), 1);
    chk("imm", 64'(op_pkt.uop[SlotD1].imm), 12);
    chk_ref("a", op_pkt.uop[SlotD1].a, 1, 0, 5);
    chk_ref("c", op_pkt.uop[SlotD1].c, 1, 0, 7);
    chk("rd_mask", 64'(op_pkt.summary.rd_mask), 0);
    chk("cls2", 64'(op_pkt.uop[SlotD0].cls), UC_NOP);

    valid = 1'b0;
    @(posedge clk);
    if (errors == 0) $display("PASS decode checks=%0d", checks);
    else $display("FAIL decode errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
