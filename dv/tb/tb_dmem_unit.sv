module tb_dmem_unit;

  import eel_pkg::*;
  import tb_pkg::*;

  // longest wait for a wake, from the latest fill plus the latest wake after it
  localparam int unsigned WakeWindow = 48;

  logic                         clk;
  logic                         rst_n;

  dmem_req_t   [  NumPorts-1:0] req;
  dmem_rsp_t   [  NumPorts-1:0] rsp;
  logic        [MaxThreads-1:0] wake;

  longint                       cycle;
  int unsigned                  checks;

  dmem_req_t   [  NumPorts-1:0] sent    [longint];
  dmem_rsp_t   [  NumPorts-1:0] got     [longint];
  longint                       wake_log[MaxThreads][$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_dmem u_dmem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp),
      .wake_o(wake)
  );

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) sent[cycle] = req;
  end

  // responses and wakes are sampled in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        automatic bit expected = sent.exists(cycle - 2) && sent[cycle-2][p].valid;
        if (rsp[p].valid != expected) begin
          tb_error($sformatf(
                   "unit: port %0d response valid=%0d in cycle %0d, expected %0d",
                   p,
                   rsp[p].valid,
                   cycle,
                   expected
                   ));
        end
      end
      got[cycle-2] = rsp;
      for (int t = 0; t < MaxThreads; t++) if (wake[t]) wake_log[t].push_back(cycle);
    end
  end

  function automatic void check(bit condition, string msg);
    checks++;
    if (!condition) tb_error($sformatf("unit: %s", msg));
  endfunction

  function automatic dmem_req_t rd(tid_t tid, logic [31:0] addr, mem_size_e size, bit lock = 0);
    dmem_req_t r = '0;
    r.valid = 1'b1;
    r.tid   = tid;
    r.addr  = addr;
    r.size  = size;
    r.lock  = lock;
    return r;
  endfunction

  function automatic dmem_req_t wr(tid_t tid, logic [31:0] addr, mem_size_e size, logic [63:0] data,
                                   bit unlock = 0);
    dmem_req_t r = '0;
    r.valid = 1'b1;
    r.we = 1'b1;
    r.tid = tid;
    r.addr = addr;
    r.size = size;
    r.wdata = data;
    r.unlock = unlock;
    return r;
  endfunction

  // drive one cycle of requests and return its cycle number
  task automatic put(dmem_req_t r0, dmem_req_t r1, output longint at);
    @(negedge clk);
    req[0] = r0;
    req[1] = r1;
    at = cycle;
    @(posedge clk);
    #1;
    req = '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  function automatic rsp_code_e code_of(longint at, int port);
    return got[at][port].code;
  endfunction

  function automatic logic [63:0] data_of(longint at, int port);
    return got[at][port].rdata;
  endfunction

  function automatic longint first_wake_after(tid_t tid, longint at);
    foreach (wake_log[tid][i]) if (wake_log[tid][i] > at) return wake_log[tid][i];
    return -1;
  endfunction

  function automatic bit wake_between(tid_t tid, longint first, longint last);
    foreach (wake_log[tid][i]) begin
      if (wake_log[tid][i] >= first && wake_log[tid][i] <= last) return 1;
    end
    return 0;
  endfunction

  task automatic expect_wake(tid_t tid, longint at, string what);
    longint woken;
    idle(WakeWindow);
    woken = first_wake_after(tid, at);
    check(woken > at && woken <= at + longint'(WakeWindow), $sformatf(
          "%s: T%0d not woken after the retry in cycle %0d", what, tid, at));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req   = '0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    foreach (wake_log[t]) wake_log[t].delete();
  endtask

  // directed cases

  task automatic test_basic();
    longint c0;
    longint c1;
    longint c2;
    put(wr(0, 32'h100, SZ_W, 64'h1122_3344), '0, c0);
    put(rd(0, 32'h100, SZ_W), rd(0, 32'h101, SZ_B), c1);
    put(rd(0, 32'h102, SZ_H), '0, c2);
    idle(3);
    check(code_of(c0, 0) == RSP_OK, "basic write not OK");
    check(code_of(c1, 0) == RSP_OK && data_of(c1, 0) == 64'h1122_3344, "basic word read");
    check(code_of(c1, 1) == RSP_OK && data_of(c1, 1) == 64'h33, "byte read not zero-extended");
    check(code_of(c2, 0) == RSP_OK && data_of(c2, 0) == 64'h1122, "halfword read");
    check(u_dmem.peek_word(32'h100) == 32'h1122_3344, "basic write not in memory");
  endtask

  task automatic test_same_row();
    longint c;
    int unsigned merged = u_dmem.stat_merged_reads;
    u_dmem.poke_word(32'h200, 32'haaaa_0001);
    u_dmem.poke_word(32'h204, 32'hbbbb_0002);
    put(rd(1, 32'h200, SZ_W), rd(1, 32'h204, SZ_W), c);
    idle(3);
    check(code_of(c, 0) == RSP_OK && code_of(c, 1) == RSP_OK, "same-row reads not both OK");
    check(data_of(c, 0) == 64'haaaa_0001 && data_of(c, 1) == 64'hbbbb_0002, "same-row read data");
    check(u_dmem.stat_merged_reads == merged + 1, "same-row reads not counted as merged");
  endtask

  task automatic test_row_clash();
    longint c;
    put(rd(1, 32'h200, SZ_W), rd(1, 32'h240, SZ_W), c);
    idle(3);
    check(code_of(c, 0) == RSP_OK && code_of(c, 1) == RSP_RETRY, "row clash: port 1 not retried");
    expect_wake(1, c, "row clash");
  endtask

  task automatic test_read_write_bank();
    longint c0;
    longint c1;
    u_dmem.poke_word(32'h300, 32'h0000_0300);
    u_dmem.poke_word(32'h348, 32'h0000_0348);
    put(wr(2, 32'h300, SZ_W, 64'hdead_0300), rd(2, 32'h340, SZ_W), c0);
    put(rd(2, 32'h308, SZ_W), wr(2, 32'h348, SZ_W, 64'hdead_0348), c1);
    idle(3);
    check(code_of(c0, 0) == RSP_RETRY && code_of(c0, 1) == RSP_OK, "write beside read of its bank");
    check(code_of(c1, 0) == RSP_OK && code_of(c1, 1) == RSP_RETRY, "read beside write of its bank");
    check(u_dmem.peek_word(32'h300) == 32'h0000_0300, "retried write on port 0 was performed");
    check(u_dmem.peek_word(32'h348) == 32'h0000_0348, "retried write on port 1 was performed");
    expect_wake(2, c1, "read and write of one bank");
  endtask

  task automatic test_two_writes();
    longint c;
    put(wr(0, 32'h400, SZ_W, 64'haaaa_aaaa), wr(0, 32'h402, SZ_H, 64'hbbbb), c);
    idle(3);
    check(code_of(c, 0) == RSP_OK && code_of(c, 1) == RSP_OK, "two writes not both OK");
    check(u_dmem.peek_word(32'h400) == 32'hbbbb_aaaa, "two writes not performed port 0 first");
  endtask

  task automatic test_l2();
    longint c0;
    longint c1;
    longint c2;
    u_dmem.poke_word(32'h1000_0010, 32'h1234_5678);
    u_dmem.poke_word(32'h500, 32'h0000_0500);
    put(wr(3, 32'h500, SZ_W, 64'h5555_5555), rd(3, 32'h1000_0010, SZ_W), c0);
    idle(3);
    check(code_of(c0, 1) == RSP_RETRY, "l2 miss not retried");
    check(code_of(c0, 0) == RSP_RETRY, "write beside an l2 miss not retried");
    check(u_dmem.peek_word(32'h500) == 32'h0000_0500, "write beside an l2 miss was performed");
    expect_wake(3, c0, "l2 fill");

    put(wr(3, 32'h500, SZ_W, 64'h5555_5555), rd(3, 32'h1000_0010, SZ_W), c1);
    idle(3);
    check(code_of(c1, 0) == RSP_OK && code_of(c1, 1) == RSP_OK, "replay after the fill not OK");
    check(data_of(c1, 1) == 64'h1234_5678, "l2 read data");
    check(u_dmem.peek_word(32'h500) == 32'h5555_5555, "write of the replay not performed");

    // a doubleword over two l2 lines needs both
    put(rd(3, 32'h1000_003c, SZ_D), '0, c2);
    idle(3);
    check(code_of(c2, 0) == RSP_RETRY, "doubleword into an absent l2 line not retried");
    expect_wake(3, c2, "second l2 line");
    put(wr(3, 32'h1000_003c, SZ_D, 64'h0102_0304_0506_0708), '0, c2);
    idle(3);
    check(code_of(c2, 0) == RSP_OK, "doubleword write over two present l2 lines");
    check(u_dmem.peek_word(32'h1000_0040) == 32'h0102_0304, "l2 doubleword upper half");
  endtask

  task automatic test_errors();
    longint c0;
    longint c1;
    longint c2;
    u_dmem.poke_word(32'h600, 32'h0000_0600);
    put(wr(0, 32'h600, SZ_W, 64'h6666_6666), rd(0, 32'h2000_0000, SZ_W), c0);
    put(wr(0, 32'h3000_0000, SZ_W, 64'h1), rd(0, 32'h600, SZ_W), c1);
    put(rd(0, 32'h0003_fffc, SZ_D), rd(0, 32'h1000_0000, SZ_B, 1), c2);
    idle(3);
    check(code_of(c0, 1) == RSP_ERROR && code_of(c0, 0) == RSP_RETRY, "write beside an error");
    check(u_dmem.peek_word(32'h600) == 32'h0000_0600, "write beside an error was performed");
    check(code_of(c1, 0) == RSP_ERROR && code_of(c1, 1) == RSP_OK, "unmapped write");
    check(code_of(c2, 0) == RSP_ERROR, "doubleword over the end of the tcm");
    check(code_of(c2, 1) == RSP_ERROR, "memop to l2");
  endtask

  task automatic test_cross_row();
    longint c0;
    longint c1;
    longint c2;
    put(wr(1, 32'h705, SZ_D, 64'h8877_6655_4433_2211), '0, c0);
    put(rd(1, 32'h705, SZ_D), '0, c1);
    idle(3);
    check(code_of(c0, 0) == RSP_OK && code_of(c1, 0) == RSP_OK, "crossing doubleword not OK");
    check(data_of(c1, 0) == 64'h8877_6655_4433_2211, "crossing doubleword read data");
    check(u_dmem.peek_byte(32'h707) == 8'h33 && u_dmem.peek_byte(32'h708) == 8'h44,
          "crossing doubleword bytes around the row boundary");

    // rows 0xe7 (bank 7) and 0xe8 (bank 0)
    put(rd(1, 32'h73d, SZ_D), rd(1, 32'h740, SZ_W), c1);
    put(rd(1, 32'h73d, SZ_D), rd(1, 32'h700, SZ_W), c2);
    idle(3);
    check(code_of(c1, 0) == RSP_OK && code_of(c1, 1) == RSP_OK,
          "crossing read with a same-row read");
    check(code_of(c2, 0) == RSP_OK && code_of(c2, 1) == RSP_RETRY,
          "crossing read against another row of its second bank");
    expect_wake(1, c2, "crossing read clash");
  endtask

  task automatic test_locks();
    longint lock_at;
    longint c1;
    longint c2;
    longint c3;
    longint unlock_at;
    longint c5;
    u_dmem.poke_word(32'h800, 32'd10);
    idle(WakeWindow);
    foreach (wake_log[t]) wake_log[t].delete();

    put(rd(0, 32'h800, SZ_W, 1), '0, lock_at);
    put(rd(1, 32'h840, SZ_W), '0, c1);
    put(rd(1, 32'h808, SZ_W), '0, c2);
    put(rd(0, 32'h840, SZ_W), '0, c3);
    put(wr(0, 32'h800, SZ_W, 64'd11, 1), '0, unlock_at);
    put(rd(2, 32'h840, SZ_W), '0, c5);
    idle(3);
    check(unlock_at - lock_at == longint'(LockHold), "lock sequence spacing");
    check(code_of(lock_at, 0) == RSP_OK && data_of(lock_at, 0) == 64'd10, "lock-read");
    check(code_of(c1, 0) == RSP_RETRY, "other thread not retried on a locked bank");
    check(code_of(c2, 0) == RSP_OK, "other thread retried on an unlocked bank");
    check(code_of(c3, 0) == RSP_OK, "owner retried on its own locked bank");
    check(code_of(unlock_at, 0) == RSP_OK, "write-unlock not OK");
    check(code_of(c5, 0) == RSP_OK, "bank still locked after the write-unlock");
    check(u_dmem.peek_word(32'h800) == 32'd11, "write-unlock not performed");
    check(!wake_between(1, c1 + 1, unlock_at), "waiter woken before the unlock");
    expect_wake(1, unlock_at, "unlock");

    // a failed lock-read takes no lock
    put(rd(0, 32'h800, SZ_W, 1), '0, lock_at);
    put(rd(1, 32'h800, SZ_W, 1), '0, c1);
    put(rd(2, 32'h880, SZ_W), '0, c2);
    put('0, '0, c3);
    put(wr(0, 32'h800, SZ_W, 64'd12, 1), '0, unlock_at);
    put(rd(2, 32'h880, SZ_W), '0, c5);
    idle(3);
    check(code_of(c1, 0) == RSP_RETRY, "lock-read of a locked bank not retried");
    check(code_of(c5, 0) == RSP_OK, "retried lock-read took a lock");
    idle(WakeWindow);

    // the model flags a late write-unlock
    begin
      int unsigned errors = error_count;
      $display("UNIT INFO a late write-unlock follows and must be flagged");
      put(rd(3, 32'h900, SZ_W, 1), '0, lock_at);
      idle(4);
      put(wr(3, 32'h900, SZ_W, 64'd1, 1), '0, unlock_at);
      idle(3);
      check(error_count > errors, "late write-unlock not flagged");
      error_count = errors;
      if (errors == 0) first_error = "";
    end
  endtask

  task automatic test_reset();
    longint lock_at;
    longint c;
    put(rd(0, 32'ha00, SZ_W, 1), '0, lock_at);
    do_reset();
    put(rd(1, 32'ha40, SZ_W), rd(1, 32'h1000_0010, SZ_W), c);
    idle(3);
    check(code_of(c, 0) == RSP_OK, "lock survived reset");
    check(code_of(c, 1) == RSP_RETRY, "l2 line present after reset");
    expect_wake(1, c, "fill after reset");
  endtask

  // every random retry is followed by a wake, and a write is performed only
  // when both ports are OK
  task automatic test_random();
    int unsigned early = 0;
    int unsigned retries = 0;
    u_dmem.retry_pct = 30;
    for (int unsigned i = 0; i < 300; i++) begin
      longint c;
      logic [31:0] addr = 32'h4000 + 32'(i * 64);
      logic [31:0] value = $urandom;
      u_dmem.poke_word(addr, 32'h0);
      put(wr(tid_t'(i % 4), addr, SZ_W, 64'(value)), rd(tid_t'(i % 4), addr + 8, SZ_W), c);
      idle(3);
      if (code_of(c, 0) == RSP_OK && code_of(c, 1) == RSP_OK) begin
        check(u_dmem.peek_word(addr) == value, "random: OK write not performed");
      end else begin
        retries++;
        check(code_of(c, 0) == RSP_RETRY, "random: write beside a retry not retried");
        check(u_dmem.peek_word(addr) == 32'h0, "random: write beside a retry was performed");
        expect_wake(tid_t'(i % 4), c, "random retry");
        if (first_wake_after(tid_t'(i % 4), c) == c + 1) early++;
      end
    end
    u_dmem.retry_pct = 0;
    check(retries > 50, "random: too few retries injected");
    check(early > 0, "random: no wake in the cycle after the request");
  endtask

  task automatic test_spurious();
    int unsigned wakes_before = u_dmem.stat_wakes;
    u_dmem.spurious_pct = 20;
    idle(50);
    u_dmem.spurious_pct = 0;
    check(u_dmem.stat_wakes > wakes_before, "no spurious wake");
  endtask

  initial begin
    static int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    req = '0;
    u_dmem.clear();
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;

    test_basic();
    test_same_row();
    test_row_clash();
    test_read_write_bank();
    test_two_writes();
    test_l2();
    test_errors();
    test_cross_row();
    test_locks();
    test_reset();
    test_random();
    test_spurious();

    if (error_count == 0) $display("DMEM UNIT PASS checks=%0d", checks);
    else $display("DMEM UNIT FAIL errors=%0d first: %s", error_count, first_error);
    $finish;
  end

endmodule
