`timescale 1ns / 10ps

// The rules and figures are those of tb_dmem. That model uses language
// features that Icarus lacks (functions with outputs, members of indexed
// packed arrays), so it is written again here with one array per field.
module gate_dmem
  import eel_pkg::*;
  import tb_pkg::*;
  // the bank count of the memory model; eel_pkg declares the same name
  import tb_pkg::NumBanks;
#(
    parameter int unsigned Settle = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  dmem_req_t [  NumPorts-1:0] req_i,
    output dmem_rsp_t [  NumPorts-1:0] rsp_o,
    output logic      [MaxThreads-1:0] wake_o
);

  localparam int unsigned MaxFills = 256;
  localparam int unsigned WakeHorizon = 64;

  logic [7:0] tcm_mem[TcmBytes];
  logic [7:0] l2_mem[L2Bytes];

  // injection settings
  int unsigned retry_pct = 0;
  int unsigned spurious_pct = 0;
  logic [MaxThreads-1:0] inject_mask = '1;
  int unsigned fill_min = 4;
  int unsigned fill_max = 40;

  // statistics
  int unsigned errors = 0;
  int unsigned stat_requests = 0;
  int unsigned stat_bank_retries = 0;
  int unsigned stat_lock_retries = 0;
  int unsigned stat_l2_misses = 0;
  int unsigned stat_random_retries = 0;
  int unsigned stat_held_writes = 0;
  int unsigned stat_errors = 0;
  int unsigned stat_merged_reads = 0;
  int unsigned stat_locks = 0;
  int unsigned stat_unlocks = 0;
  int unsigned stat_wakes = 0;
  int unsigned stat_spurious_wakes = 0;
  logic [MaxThreads-1:0] l2_miss_threads = '0;
  logic [MaxThreads-1:0] lock_retry_threads = '0;

  longint cycle = 0;

  // every decided request, one row each, when a file is open
  integer log_file = 0;

  // bank locks
  logic lock_valid[NumBanks];
  tid_t lock_owner[NumBanks];
  logic [31:0] lock_addr[NumBanks];
  longint lock_cycle[NumBanks];
  logic [MaxThreads-1:0] lock_waiters[NumBanks];

  // l2 presence and fills in flight
  bit l2_present[L2Lines];
  bit l2_filling[L2Lines];
  logic [MaxThreads-1:0] fill_waiters[L2Lines];
  int unsigned fill_line[MaxFills];
  longint fill_due[MaxFills];
  int unsigned fills = 0;

  // wakes by the cycle in which they are sent
  logic [MaxThreads-1:0] wake_plan[WakeHorizon];

  // requests of the cycle, one array per field
  logic valid[NumPorts];
  logic we[NumPorts];
  int unsigned bytes[NumPorts];
  logic lock[NumPorts];
  logic unlock[NumPorts];
  tid_t tid[NumPorts];
  logic [31:0] addr[NumPorts];
  logic [63:0] wdata[NumPorts];
  target_e target[NumPorts];
  logic [NumBanks-1:0] banks[NumPorts];
  logic [1:0] code[NumPorts];
  logic [63:0] rdata[NumPorts];
  bit decided[NumPorts];
  bit unlock_ok[NumPorts];
  bit bad[NumPorts];

  dmem_rsp_t [NumPorts-1:0] stage[2];

  // The distribution of wake_delay of tb_pkg. Icarus 13 crashes on the
  // initialized local variable of that function, so it is repeated here.
  function automatic int unsigned retry_wake_delay();
    int unsigned roll;
    roll = $urandom % 4;
    if (roll == 0) return 1;
    if (roll == 1) return 2;
    return pick(3, 24);
  endfunction

  task automatic error(input string message);
    errors++;
    $display("GATE ERROR cycle %0d: dmem: %s", cycle, message);
  endtask

  // image and final contents

  function automatic target_e target_of(input logic [31:0] address, input int unsigned count);
    longint first;
    longint last;
    first = longint'(address);
    last  = first + longint'(count) - 1;
    if (last < longint'(TcmBase) + longint'(TcmBytes)) return TGT_TCM;
    if (first >= longint'(L2Base) && last < longint'(L2Base) + longint'(L2Bytes)) return TGT_L2;
    return TGT_NONE;
  endfunction

  function automatic logic [7:0] peek_byte(input logic [31:0] address);
    if (address < TcmBase + TcmBytes) return tcm_mem[address-TcmBase];
    if (address >= L2Base && address - L2Base < L2Bytes) return l2_mem[address-L2Base];
    return 8'h00;
  endfunction

  task automatic poke_byte(input logic [31:0] address, input logic [7:0] value);
    if (address < TcmBase + TcmBytes) tcm_mem[address-TcmBase] = value;
    else if (address >= L2Base && address - L2Base < L2Bytes) l2_mem[address-L2Base] = value;
    else error($sformatf("write to unmapped byte %08h", address));
  endtask

  task automatic clear();
    for (int i = 0; i < TcmBytes; i++) tcm_mem[i] = 8'h00;
    for (int i = 0; i < L2Bytes; i++) l2_mem[i] = 8'h00;
  endtask

  task automatic load(input string path);
    integer file;
    logic [31:0] address;
    logic [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        file, "%h %h\n", address, word
    ) == 2) begin
      if (address[1:0] != 2'b00 || target_of(address, 4) == TGT_NONE) begin
        error($sformatf("bad image address %08h", address));
      end else begin
        for (int i = 0; i < 4; i++) poke_byte(address + i, word[8*i+:8]);
      end
    end
    if (!$feof(file)) error($sformatf("unreadable line in %s", path));
    $fclose(file);
  endtask

  task automatic dump(input integer file);
    logic [31:0] word;
    for (int i = 0; i < TcmBytes; i += 4) begin
      word = {tcm_mem[i+3], tcm_mem[i+2], tcm_mem[i+1], tcm_mem[i]};
      if (word !== 32'h0) $fdisplay(file, "M %08h %08h", TcmBase + i, word);
    end
    for (int i = 0; i < L2Bytes; i += 4) begin
      word = {l2_mem[i+3], l2_mem[i+2], l2_mem[i+1], l2_mem[i]};
      if (word !== 32'h0) $fdisplay(file, "M %08h %08h", L2Base + i, word);
    end
  endtask

  // geometry

  function automatic int unsigned bank_of_row(input longint row);
    return row % NumBanks;
  endfunction

  function automatic logic [NumBanks-1:0] tcm_banks(input int p);
    logic [NumBanks-1:0] result;
    result = '0;
    result[bank_of_row(addr[p]>>3)] = 1'b1;
    result[bank_of_row((addr[p]+bytes[p]-1)>>3)] = 1'b1;
    return result;
  endfunction

  function automatic bit rows_clash(input longint row_a, input longint row_b);
    return bank_of_row(row_a) == bank_of_row(row_b) && row_a != row_b;
  endfunction

  // two reads share a bank in different rows
  function automatic bit row_clash(input int a, input int b);
    longint first_a;
    longint last_a;
    longint first_b;
    longint last_b;
    bit clash;
    first_a = addr[a] >> 3;
    last_a  = (addr[a] + bytes[a] - 1) >> 3;
    first_b = addr[b] >> 3;
    last_b  = (addr[b] + bytes[b] - 1) >> 3;
    clash   = rows_clash(first_a, first_b) || rows_clash(first_a, last_b);
    clash   = clash || rows_clash(last_a, first_b) || rows_clash(last_a, last_b);
    return clash;
  endfunction

  function automatic int unsigned l2_line(input logic [31:0] address);
    return (address - L2Base) / L2LineBytes;
  endfunction

  // wakes and fills

  task automatic schedule_wake(input tid_t thread, input longint due);
    if (due <= cycle) due = cycle + 1;
    if (due - cycle >= WakeHorizon) begin
      error($sformatf("wake of T%0d %0d cycles ahead", thread, due - cycle));
    end else begin
      wake_plan[due%WakeHorizon][thread] = 1'b1;
    end
  endtask

  task automatic start_fill(input int unsigned line, input tid_t thread);
    fill_waiters[line][thread] = 1'b1;
    if (!l2_filling[line]) begin
      if (fills == MaxFills) begin
        error("too many fills in flight");
      end else begin
        l2_filling[line] = 1'b1;
        fill_line[fills] = line;
        fill_due[fills]  = cycle + longint'(pick(fill_min, fill_max));
        fills++;
      end
    end
  endtask

  task automatic complete_fills();
    int unsigned index;
    int unsigned line;
    index = 0;
    while (index < fills) begin
      if (fill_due[index] <= cycle) begin
        line = fill_line[index];
        l2_present[line] = 1'b1;
        l2_filling[line] = 1'b0;
        for (int t = 0; t < MaxThreads; t++) begin
          if (fill_waiters[line][t]) schedule_wake(tid_t'(t), cycle + longint'(pick(0, 3)));
        end
        fill_waiters[line] = '0;
        for (int i = index; i + 1 < fills; i++) begin
          fill_line[i] = fill_line[i+1];
          fill_due[i]  = fill_due[i+1];
        end
        fills--;
      end else begin
        index++;
      end
    end
  endtask

  // the requests of the cycle, decided together in the order of the contract
  task automatic serve();
    bit wake_soon;
    bit any_fail;
    int unsigned bank;
    int unsigned first_line;
    int unsigned last_line;
    logic [63:0] data;
    tid_t thread;
    wake_soon = 0;
    any_fail = 0;
    thread = valid[0] ? tid[0] : tid[1];

    for (int p = 0; p < NumPorts; p++) begin
      code[p] = RSP_OK;
      rdata[p] = {$urandom, $urandom};
      unlock_ok[p] = 0;
      target[p] = TGT_NONE;
      if (valid[p]) begin
        stat_requests++;
        target[p] = bad[p] ? TGT_NONE : target_of(addr[p], bytes[p]);
        if (target[p] == TGT_TCM) banks[p] = tcm_banks(p);
        else banks[p] = '0;
      end
    end

    // unmapped, split across targets, memop outside the tcm
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && (target[p] == TGT_NONE || ((lock[p] || unlock[p]) && target[p] != TGT_TCM))) begin
        code[p] = RSP_ERROR;
        decided[p] = 1;
        stat_errors++;
      end
    end

    // the owner's write-unlock is never retried
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && unlock[p]) begin
        bank = bank_of_row(addr[p] >> 3);
        if (!lock_valid[bank] || lock_owner[bank] != tid[p]) begin
          error($sformatf(
                "T%0d write-unlock of %08h without holding bank %0d", tid[p], addr[p], bank));
        end else begin
          if (lock_addr[bank] != addr[p]) begin
            error($sformatf(
                  "T%0d write-unlock of %08h, lock was taken at %08h",
                  tid[p],
                  addr[p],
                  lock_addr[bank]
                  ));
          end
          if (cycle - lock_cycle[bank] != longint'(LockHold)) begin
            error(
                $sformatf(
                "T%0d write-unlock %0d cycles after its lock-read", tid[p], cycle - lock_cycle[bank]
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
        for (int b = 0; b < NumBanks; b++) begin
          if (banks[p][b] && lock_valid[b] && lock_owner[b] != tid[p]) begin
            code[p] = RSP_RETRY;
            decided[p] = 1;
            lock_waiters[b][tid[p]] = 1'b1;
          end
        end
        if (code[p] == RSP_RETRY) begin
          stat_lock_retries++;
          lock_retry_threads[tid[p]] = 1'b1;
        end
      end
    end

    // bank conflicts between the two ports
    if (!decided[0] && !decided[1] && target[0] == TGT_TCM && target[1] == TGT_TCM
        && (banks[0] & banks[1]) != '0) begin
      if (we[0] && !we[1]) begin
        code[0] = RSP_RETRY;
        decided[0] = 1;
        stat_bank_retries++;
        wake_soon = 1;
      end else if (!we[0] && we[1]) begin
        code[1] = RSP_RETRY;
        decided[1] = 1;
        stat_bank_retries++;
        wake_soon = 1;
      end else if (!we[0] && !we[1]) begin
        if (row_clash(0, 1)) begin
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
        first_line = l2_line(addr[p]);
        last_line  = l2_line(addr[p] + bytes[p] - 1);
        if (!l2_present[first_line] || !l2_present[last_line]) begin
          code[p] = RSP_RETRY;
          decided[p] = 1;
          stat_l2_misses++;
          l2_miss_threads[tid[p]] = 1'b1;
          if (!l2_present[first_line]) start_fill(first_line, tid[p]);
          if (!l2_present[last_line]) start_fill(last_line, tid[p]);
        end
      end
    end

    // random retries
    for (int p = 0; p < NumPorts; p++) begin
      if (!decided[p] && inject_mask[tid[p]] && chance(retry_pct)) begin
        code[p] = RSP_RETRY;
        decided[p] = 1;
        stat_random_retries++;
        wake_soon = 1;
      end
    end

    // writes wait for every request of the cycle
    for (int p = 0; p < NumPorts; p++) begin
      if (valid[p] && code[p] != RSP_OK) any_fail = 1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (valid[p] && we[p] && code[p] == RSP_OK && any_fail) begin
        if (unlock_ok[p]) begin
          error($sformatf("T%0d write-unlock shares a cycle with a failed request", tid[p]));
        end else begin
          code[p] = RSP_RETRY;
          stat_held_writes++;
          wake_soon = 1;
        end
      end
    end

    // reads see memory before the writes of the cycle
    for (int p = 0; p < NumPorts; p++) begin
      if (valid[p] && !we[p] && code[p] == RSP_OK) begin
        data = '0;
        for (int i = 0; i < bytes[p]; i++) data[8*i+:8] = peek_byte(addr[p] + i);
        rdata[p] = data;
        if (lock[p]) begin
          bank = bank_of_row(addr[p] >> 3);
          if (lock_valid[bank]) begin
            error($sformatf(
                  "T%0d lock-read of %08h while bank %0d is already locked", tid[p], addr[p], bank
                  ));
          end
          lock_valid[bank] = 1'b1;
          lock_owner[bank] = tid[p];
          lock_addr[bank]  = addr[p];
          lock_cycle[bank] = cycle;
          stat_locks++;
        end
      end
    end

    // writes, port 0 first
    for (int p = 0; p < NumPorts; p++) begin
      if (valid[p] && we[p] && code[p] == RSP_OK) begin
        for (int q = 0; q < NumPorts; q++) begin
          if (valid[q] && code[q] != RSP_OK)
            error("write performed beside a request that was not answered OK");
        end
        for (int i = 0; i < bytes[p]; i++) poke_byte(addr[p] + i, wdata[p][8*i+:8]);
        if (unlock_ok[p]) begin
          bank = bank_of_row(addr[p] >> 3);
          lock_valid[bank] = 1'b0;
          stat_unlocks++;
          for (int t = 0; t < MaxThreads; t++) begin
            if (lock_waiters[bank][t]) schedule_wake(tid_t'(t), cycle + 1);
          end
          lock_waiters[bank] = '0;
        end
      end
    end

    if (wake_soon) schedule_wake(thread, cycle + longint'(retry_wake_delay()));
  endtask

  initial begin
    for (int b = 0; b < NumBanks; b++) begin
      lock_valid[b]   = 1'b0;
      lock_waiters[b] = '0;
    end
    for (int line = 0; line < L2Lines; line++) begin
      l2_present[line]   = 1'b0;
      l2_filling[line]   = 1'b0;
      fill_waiters[line] = '0;
    end
    for (int i = 0; i < WakeHorizon; i++) wake_plan[i] = '0;
    stage[0] = '0;
    stage[1] = '0;
    rsp_o = '0;
    wake_o = '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Requests are sampled Settle after the falling edge, once the outputs of
  // the netlist have settled. A response is driven at the falling edge two
  // cycles after its request, and a wake at the falling edge of its cycle.
  always @(negedge clk_i) begin
    dmem_req_t req;
    dmem_rsp_t [NumPorts-1:0] answer;

    rsp_o  = rst_ni ? stage[1] : '0;
    wake_o = '0;
    if (rst_ni) begin
      wake_o = wake_plan[cycle%WakeHorizon];
      stat_wakes += $countones(wake_o);
      for (int t = 0; t < MaxThreads; t++) begin
        if (inject_mask[t] && chance(spurious_pct)) begin
          wake_o[t] = 1'b1;
          stat_spurious_wakes++;
        end
      end
    end
    wake_plan[cycle%WakeHorizon] = '0;

    #(Settle);
    for (int p = 0; p < NumPorts; p++) begin
      req = req_i[p];
      valid[p] = rst_ni && req.valid === 1'b1;
      decided[p] = !valid[p];
      we[p] = req.we;
      bytes[p] = 1 << req.size;
      lock[p] = req.lock;
      unlock[p] = req.unlock;
      tid[p] = req.tid;
      addr[p] = req.addr;
      wdata[p] = req.wdata;
      // Icarus misreads $isunknown of a concatenation that holds an enum,
      // so every field is tested on its own. A request with an unknown field
      // is answered ERROR.
      bad[p] = $isunknown(req.addr) || $isunknown(req.size) || $isunknown(req.we);
      bad[p] = bad[p] || $isunknown(req.lock) || $isunknown(req.unlock) || $isunknown(req.tid);
      if (valid[p] && bad[p]) begin
        error($sformatf(
              "port %0d request with unknown fields: we %b size %b lock %b unlock %b tid %b addr %h",
              p,
              req.we,
              req.size,
              req.lock,
              req.unlock,
              req.tid,
              req.addr
              ));
      end
    end

    if (rst_ni) begin
      complete_fills();
      for (int b = 0; b < NumBanks; b++) begin
        if (lock_valid[b] && cycle - lock_cycle[b] > longint'(LockHold)) begin
          error($sformatf(
                "bank %0d locked by T%0d since cycle %0d and not unlocked",
                b,
                lock_owner[b],
                lock_cycle[b]
                ));
          lock_valid[b] = 1'b0;
        end
      end
    end

    answer = '0;
    if (valid[0] || valid[1]) begin
      serve();
      if (log_file != 0) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (valid[p]) begin
            $fdisplay(log_file,
                      "%0d T%0d p%0d code=%0d we=%0d lock=%0d unlock=%0d addr=%08h bytes=%0d",
                      cycle, tid[p], p, code[p], we[p], lock[p], unlock[p], addr[p], bytes[p]);
          end
        end
      end
      answer = {
        {valid[1], rsp_code_e'(code[1]), rdata[1]}, {valid[0], rsp_code_e'(code[0]), rdata[0]}
      };
    end
    stage[1] = rst_ni ? stage[0] : '0;
    stage[0] = answer;
  end

endmodule
