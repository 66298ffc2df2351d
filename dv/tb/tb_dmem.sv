module tb_dmem
  import eel_pkg::*;
  import tb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  dmem_req_t [  NumPorts-1:0] req_i,
    output dmem_rsp_t [  NumPorts-1:0] rsp_o,
    output logic      [MaxThreads-1:0] wake_o
);

  logic        [           7:0] tcm_mem             [TcmBytes];
  logic        [           7:0] l2_mem              [ L2Bytes];

  // injection settings
  int unsigned                  retry_pct = 0;
  int unsigned                  spurious_pct = 0;
  logic        [MaxThreads-1:0] inject_mask = '1;
  int unsigned                  fill_min = 4;
  int unsigned                  fill_max = 40;

  // statistics
  int unsigned                  stat_requests;
  int unsigned                  stat_bank_retries;
  int unsigned                  stat_lock_retries;
  int unsigned                  stat_l2_misses;
  int unsigned                  stat_random_retries;
  int unsigned                  stat_errors;
  int unsigned                  stat_merged_reads;
  int unsigned                  stat_wakes;

  longint                       cycle;

  // bank locks
  logic                         lock_valid          [NumBanks];
  tid_t                         lock_owner          [NumBanks];
  logic        [          31:0] lock_addr           [NumBanks];
  longint                       lock_cycle          [NumBanks];
  logic        [MaxThreads-1:0] lock_waiters        [NumBanks];

  // l2 presence and fills in flight
  bit                           l2_present          [ L2Lines];
  bit                           l2_filling          [ L2Lines];
  logic        [MaxThreads-1:0] fill_waiters        [ L2Lines];
  int unsigned                  fill_line_q         [       $];
  longint                       fill_due_q          [       $];

  // wakes waiting for their cycle
  longint                       wake_due_q          [       $];
  tid_t                         wake_tid_q          [       $];

  dmem_rsp_t   [  NumPorts-1:0] stage_q;

  // image loading and backdoor access

  task automatic clear();
    for (int unsigned i = 0; i < TcmBytes; i++) tcm_mem[i] = 8'h00;
    for (int unsigned i = 0; i < L2Bytes; i++) l2_mem[i] = 8'h00;
  endtask

  function automatic target_e target_of(logic [31:0] addr, int unsigned bytes);
    longint first = longint'(addr);
    longint last = first + longint'(bytes) - 1;
    if (last < longint'(TcmBase) + longint'(TcmBytes)) return TGT_TCM;
    if (first >= longint'(L2Base) && last < longint'(L2Base) + longint'(L2Bytes)) return TGT_L2;
    return TGT_NONE;
  endfunction

  function automatic logic [7:0] peek_byte(logic [31:0] addr);
    case (target_of(
        addr, 1
    ))
      TGT_TCM: return tcm_mem[addr-TcmBase];
      TGT_L2:  return l2_mem[addr-L2Base];
      default: return 8'h00;
    endcase
  endfunction

  function automatic void poke_byte(logic [31:0] addr, logic [7:0] value);
    case (target_of(
        addr, 1
    ))
      TGT_TCM: tcm_mem[addr-TcmBase] = value;
      TGT_L2:  l2_mem[addr-L2Base] = value;
      default: tb_error($sformatf("dmem: write to unmapped byte %08h", addr));
    endcase
  endfunction

  function automatic logic [31:0] peek_word(logic [31:0] addr);
    logic [31:0] word;
    for (int unsigned i = 0; i < 4; i++) word[8*i+:8] = peek_byte(addr + i);
    return word;
  endfunction

  function automatic void poke_word(logic [31:0] addr, logic [31:0] word);
    for (int unsigned i = 0; i < 4; i++) poke_byte(addr + i, word[8*i+:8]);
  endfunction

  task automatic load(string path);
    int fd;
    int unsigned words = 0;
    logic [31:0] addr;
    logic [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("dmem: cannot open %s", path));
      return;
    end
    forever begin
      if ($fscanf(fd, "%h %h\n", addr, word) != 2) break;
      if (addr[1:0] != 2'b00 || target_of(addr, 4) == TGT_NONE) begin
        tb_error($sformatf("dmem: bad image address %08h in %s", addr, path));
        break;
      end
      poke_word(addr, word);
      words++;
    end
    if (!$feof(fd)) tb_error($sformatf("dmem: unreadable line in %s", path));
    $fclose(fd);
    $display("TB INFO dmem loaded %0d words from %s", words, path);
  endtask

  // final contents, for the comparison with the stores of the commit log
  string dump_path = "";

  function automatic void dump_words(int fd, logic [31:0] base, int unsigned bytes);
    logic [31:0] word;
    for (int unsigned offset = 0; offset < bytes; offset += 4) begin
      word = peek_word(base + offset);
      if (word != '0) $fdisplay(fd, "%08h %08h", base + offset, word);
    end
  endfunction

  function automatic void dump(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("dmem: cannot open %s", path));
      return;
    end
    dump_words(fd, TcmBase, TcmBytes);
    dump_words(fd, L2Base, L2Bytes);
    $fclose(fd);
  endfunction

  initial void'($value$plusargs("dmem_dump=%s", dump_path));

  final begin
    if (dump_path != "") dump(dump_path);
  end

  // request geometry

  function automatic int unsigned size_bytes(mem_size_e size);
    return 1 << size;
  endfunction

  // 64-bit rows touched by a tcm request, as global row numbers
  function automatic void tcm_rows(dmem_req_t req, output int unsigned first_row,
                                   output int unsigned last_row);
    first_row = req.addr >> 3;
    last_row  = (req.addr + size_bytes(req.size) - 1) >> 3;
  endfunction

  function automatic int unsigned bank_of_row(int unsigned row);
    return row % NumBanks;
  endfunction

  function automatic logic [NumBanks-1:0] tcm_banks(dmem_req_t req);
    int unsigned first_row;
    int unsigned last_row;
    logic [NumBanks-1:0] banks = '0;
    tcm_rows(req, first_row, last_row);
    banks[bank_of_row(first_row)] = 1'b1;
    banks[bank_of_row(last_row)]  = 1'b1;
    return banks;
  endfunction

  // two tcm reads share a bank in different rows
  function automatic bit row_clash(dmem_req_t a, dmem_req_t b);
    int unsigned rows_a[2];
    int unsigned rows_b[2];
    tcm_rows(a, rows_a[0], rows_a[1]);
    tcm_rows(b, rows_b[0], rows_b[1]);
    foreach (rows_a[i]) begin
      foreach (rows_b[j]) begin
        if (bank_of_row(rows_a[i]) == bank_of_row(rows_b[j]) && rows_a[i] != rows_b[j]) return 1;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned l2_line(logic [31:0] addr);
    return (addr - L2Base) / L2LineBytes;
  endfunction

  // wake scheduling

  function automatic void schedule_wake(tid_t tid, longint due);
    wake_due_q.push_back(due);
    wake_tid_q.push_back(tid);
  endfunction

  function automatic void start_fill(int unsigned line, tid_t tid, longint now);
    fill_waiters[line][tid] = 1'b1;
    if (!l2_filling[line]) begin
      l2_filling[line] = 1'b1;
      fill_line_q.push_back(line);
      fill_due_q.push_back(now + longint'(pick(fill_min, fill_max)));
    end
  endfunction

  function automatic void complete_fills(longint now);
    int unsigned index = 0;
    while (index < fill_line_q.size()) begin
      if (fill_due_q[index] <= now) begin
        automatic int unsigned line = fill_line_q[index];
        l2_present[line] = 1'b1;
        l2_filling[line] = 1'b0;
        for (int t = 0; t < MaxThreads; t++) begin
          if (fill_waiters[line][t]) schedule_wake(tid_t'(t), now + longint'(pick(0, 3)));
        end
        fill_waiters[line] = '0;
        fill_line_q.delete(index);
        fill_due_q.delete(index);
      end else begin
        index++;
      end
    end
  endfunction

  function automatic logic [MaxThreads-1:0] due_wakes(longint now);
    logic [MaxThreads-1:0] wakes = '0;
    int unsigned index = 0;
    while (index < wake_due_q.size()) begin
      if (wake_due_q[index] <= now) begin
        wakes[wake_tid_q[index]] = 1'b1;
        wake_due_q.delete(index);
        wake_tid_q.delete(index);
      end else begin
        index++;
      end
    end
    return wakes;
  endfunction

  // outcome of the requests of one cycle

  function automatic void serve(dmem_req_t [NumPorts-1:0] req, longint now,
                                output dmem_rsp_t [NumPorts-1:0] rsp);
    rsp_code_e code[NumPorts];
    target_e target[NumPorts];
    bit decided[NumPorts];
    bit unlock_ok[NumPorts];
    bit wake_soon = 0;
    bit any_fail = 0;
    tid_t tid = req[0].valid ? req[0].tid : req[1].tid;

    for (int p = 0; p < NumPorts; p++) begin
      rsp[p].valid = req[p].valid;
      rsp[p].code = RSP_OK;
      rsp[p].rdata = {$urandom, $urandom};
      code[p] = RSP_OK;
      decided[p] = !req[p].valid;
      unlock_ok[p] = 0;
      target[p] = TGT_NONE;
      if (req[p].valid) begin
        stat_requests++;
        target[p] = target_of(req[p].addr, size_bytes(req[p].size));
      end
    end

    // unmapped, split across targets, memop outside the tcm
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && (target[p] == TGT_NONE ||
                          ((req[p].lock || req[p].unlock) && target[p] != TGT_TCM))) begin
        code[p] = RSP_ERROR;
        decided[p] = 1;
        stat_errors++;
      end
    end

    // the owner's write-unlock is never retried
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && req[p].unlock) begin
        automatic int unsigned bank = bank_of_row(req[p].addr >> 3);
        if (!lock_valid[bank] || lock_owner[bank] != req[p].tid) begin
          tb_error($sformatf(
                   "dmem: T%0d write-unlock of %08h without holding bank %0d",
                   req[p].tid,
                   req[p].addr,
                   bank
                   ));
        end else begin
          if (lock_addr[bank] != req[p].addr) begin
            tb_error($sformatf(
                     "dmem: T%0d write-unlock of %08h, lock was taken at %08h",
                     req[p].tid,
                     req[p].addr,
                     lock_addr[bank]
                     ));
          end
          if (now - lock_cycle[bank] != longint'(LockHold)) begin
            tb_error($sformatf(
                     "dmem: T%0d write-unlock %0d cycles after its lock-read",
                     req[p].tid,
                     now - lock_cycle[bank]
                     ));
          end
          unlock_ok[p] = 1;
          decided[p]   = 1;
        end
      end
    end

    // banks locked by another thread
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && target[p] == TGT_TCM) begin
        automatic logic [NumBanks-1:0] banks = tcm_banks(req[p]);
        for (int b = 0; b < NumBanks; b++) begin
          if (banks[b] && lock_valid[b] && lock_owner[b] != req[p].tid) begin
            code[p] = RSP_RETRY;
            decided[p] = 1;
            lock_waiters[b][req[p].tid] = 1'b1;
          end
        end
        if (code[p] == RSP_RETRY) stat_lock_retries++;
      end
    end

    // bank conflicts between the two ports
    if (!decided[0] && !decided[1] && target[0] == TGT_TCM && target[1] == TGT_TCM && (tcm_banks(
            req[0]
        ) & tcm_banks(
            req[1]
        )) != '0) begin
      if (req[0].we && !req[1].we) begin
        code[0] = RSP_RETRY;
        decided[0] = 1;
        stat_bank_retries++;
        wake_soon = 1;
      end else if (!req[0].we && req[1].we) begin
        code[1] = RSP_RETRY;
        decided[1] = 1;
        stat_bank_retries++;
        wake_soon = 1;
      end else if (!req[0].we && !req[1].we) begin
        if (row_clash(req[0], req[1])) begin
          code[1] = RSP_RETRY;
          decided[1] = 1;
          stat_bank_retries++;
          wake_soon = 1;
        end else begin
          stat_merged_reads++;
        end
      end
    end

    // l2 lines that are not present
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && target[p] == TGT_L2) begin
        automatic int unsigned first_line = l2_line(req[p].addr);
        automatic int unsigned last_line = l2_line(req[p].addr + size_bytes(req[p].size) - 1);
        if (!l2_present[first_line] || !l2_present[last_line]) begin
          code[p] = RSP_RETRY;
          decided[p] = 1;
          stat_l2_misses++;
          if (!l2_present[first_line]) start_fill(first_line, req[p].tid, now);
          if (!l2_present[last_line]) start_fill(last_line, req[p].tid, now);
        end
      end
    end

    // random retries
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && inject_mask[req[p].tid] && chance(retry_pct)) begin
        code[p] = RSP_RETRY;
        decided[p] = 1;
        stat_random_retries++;
        wake_soon = 1;
      end
    end

    // writes wait for every request of the cycle
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && code[p] != RSP_OK) any_fail = 1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && req[p].we && code[p] == RSP_OK && any_fail) begin
        if (unlock_ok[p]) begin
          tb_error($sformatf(
                   "dmem: T%0d write-unlock shares a cycle with a failed request", req[p].tid));
        end else begin
          code[p]   = RSP_RETRY;
          wake_soon = 1;
        end
      end
    end

    // reads see memory before the writes of the cycle
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && !req[p].we && code[p] == RSP_OK) begin
        rsp[p].rdata = '0;
        for (int unsigned i = 0; i < size_bytes(req[p].size); i++) begin
          rsp[p].rdata[8*i+:8] = peek_byte(req[p].addr + i);
        end
        if (req[p].lock) begin
          automatic int unsigned bank = bank_of_row(req[p].addr >> 3);
          if (lock_valid[bank]) begin
            tb_error($sformatf(
                     "dmem: T%0d lock-read of %08h while bank %0d is already locked",
                     req[p].tid,
                     req[p].addr,
                     bank
                     ));
          end
          lock_valid[bank] = 1'b1;
          lock_owner[bank] = req[p].tid;
          lock_addr[bank]  = req[p].addr;
          lock_cycle[bank] = now;
        end
      end
    end

    // writes, port 0 first
    for (int p = 0; p < NumPorts; p++) begin
      if (req[p].valid && req[p].we && code[p] == RSP_OK) begin
        for (int q = 0; q < NumPorts; q++) begin
          if (req[q].valid && code[q] != RSP_OK) begin
            tb_error("dmem: write performed beside a request that was not answered OK");
          end
        end
        for (int unsigned i = 0; i < size_bytes(req[p].size); i++) begin
          poke_byte(req[p].addr + i, req[p].wdata[8*i+:8]);
        end
        if (unlock_ok[p]) begin
          automatic int unsigned bank = bank_of_row(req[p].addr >> 3);
          lock_valid[bank] = 1'b0;
          for (int t = 0; t < MaxThreads; t++) begin
            if (lock_waiters[bank][t]) schedule_wake(tid_t'(t), now);
          end
          lock_waiters[bank] = '0;
        end
      end
    end

    if (wake_soon) schedule_wake(tid, now + longint'(wake_delay()));

    for (int p = 0; p < NumPorts; p++) rsp[p].code = code[p];
  endfunction

  function automatic int unsigned fills_pending();
    return fill_line_q.size();
  endfunction

  function automatic void forget_all();
    for (int b = 0; b < NumBanks; b++) begin
      lock_valid[b]   = 1'b0;
      lock_waiters[b] = '0;
    end
    for (int unsigned line = 0; line < L2Lines; line++) begin
      l2_present[line]   = 1'b0;
      l2_filling[line]   = 1'b0;
      fill_waiters[line] = '0;
    end
    fill_line_q.delete();
    fill_due_q.delete();
    wake_due_q.delete();
    wake_tid_q.delete();
  endfunction

  // cycle n starts at the nth rising edge, and each edge samples the requests
  // of the cycle that ends there
  logic reset_seen_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      stage_q <= '0;
      rsp_o <= '0;
      wake_o <= '0;
      reset_seen_q <= 1'b1;
      stat_requests = 0;
      stat_bank_retries = 0;
      stat_lock_retries = 0;
      stat_l2_misses = 0;
      stat_random_retries = 0;
      stat_errors = 0;
      stat_merged_reads = 0;
      stat_wakes = 0;
    end else begin
      automatic longint request_cycle = cycle;
      automatic longint now = cycle + 1;
      automatic dmem_rsp_t [NumPorts-1:0] answer;
      automatic logic [MaxThreads-1:0] wakes;

      if (reset_seen_q) begin
        forget_all();
        reset_seen_q <= 1'b0;
      end

      complete_fills(request_cycle);

      for (int b = 0; b < NumBanks; b++) begin
        if (lock_valid[b] && request_cycle - lock_cycle[b] > longint'(LockHold)) begin
          tb_error($sformatf(
                   "dmem: bank %0d locked by T%0d since cycle %0d and not unlocked",
                   b,
                   lock_owner[b],
                   lock_cycle[b]
                   ));
          lock_valid[b] = 1'b0;
        end
      end

      if (req_i[0].valid || req_i[1].valid) begin
        serve(req_i, request_cycle, answer);
      end else begin
        answer = '0;
      end

      wakes = due_wakes(now);
      for (int t = 0; t < MaxThreads; t++) begin
        if (inject_mask[t] && chance(spurious_pct)) wakes[t] = 1'b1;
      end
      stat_wakes += $countones(wakes);

      cycle   <= now;
      stage_q <= answer;
      rsp_o   <= stage_q;
      wake_o  <= wakes;
    end
  end

endmodule
