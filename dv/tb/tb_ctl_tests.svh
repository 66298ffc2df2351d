// control-port registers after reset, before anything is written

string reset_differences[$];

// reads go out without a random delay, which keeps the check short and sends the first one in the
// first cycle after reset, as +stale_rsp requires
task automatic expect_reset_value(logic [AxiAddrW-1:0] addr, string name, logic [31:0] expected);
  logic [31:0] value;
  u_axi.no_delay = 1;
  u_axi.read(addr, value, RespOkay);
  if (!reset_hit && value !== expected) begin
    reset_differences.push_back($sformatf(
                                "%s reads %08h after reset, expected %08h", name, value, expected));
  end
endtask

// CYCLE_LO and EMPTY count every cycle from the release while nothing issues, so each must lie
// between the cycles elapsed before the request and after the response
task automatic expect_reset_count(logic [AxiAddrW-1:0] addr, string name);
  logic [31:0] value;
  longint low = cycle - release_cycle - 1;
  longint high;
  u_axi.no_delay = 1;
  u_axi.read(addr, value, RespOkay);
  high = cycle - release_cycle + 1;
  if (!reset_hit && ($isunknown(value) || longint'(value) < low || longint'(value) > high)) begin
    reset_differences.push_back(
        $sformatf("%s reads %0d after reset, expected %0d to %0d", name, value, low, high));
  end
endtask

task automatic check_reset_values();
  longint started = cycle;
  reset_differences.delete();

  expect_reset_value(RegId, "ID", ResetId);
  expect_reset_count(RegCycleLo, "CYCLE_LO");
  expect_reset_value(RegCycleHi, "CYCLE_HI", 32'h0);
  expect_reset_count(RegEmpty, "EMPTY");
  expect_reset_value(RegSched, "SCHED", 32'h0);
  for (int t = 0; t < NUM_THREADS; t++) begin
    expect_reset_value(RegIssued + AxiAddrW'(4 * t), $sformatf("ISSUED[%0d]", t), 32'h0);
  end
  expect_reset_value(RegMacs, "MACS", 32'h0);
  expect_reset_value(RegRetries, "RETRIES", 32'h0);

  // interrupts
  if (irq !== '0) tb_error($sformatf("irq_i is %08h during the reset check", irq));
  expect_reset_value(RegIrqEnable, "IRQ_ENABLE", 32'h0);
  expect_reset_value(RegIrqRaw, "IRQ_RAW", 32'h0);
  expect_reset_value(RegIrqPending, "IRQ_PENDING", 32'h0);
  for (int line = 0; line < NumIrq; line++) begin
    expect_reset_value(RegIrqCfg + AxiAddrW'(4 * line), $sformatf("IRQ_CFG[%0d]", line), 32'h0);
  end

  // threads, with the full register window
  for (int t = 0; t < NUM_THREADS; t++) begin
    expect_reset_value(thread_reg(tid_t'(t), ThreadCtrl), $sformatf("T%0d CTRL", t), 32'h0);
    expect_reset_value(thread_reg(tid_t'(t), ThreadState), $sformatf("T%0d STATE", t), 32'h0);
    expect_reset_value(thread_reg(tid_t'(t), ThreadPc), $sformatf("T%0d PC", t), 32'h0);
    for (int n = 0; n < NUM_GPRS; n++) begin
      expect_reset_value(thread_reg(tid_t'(t), ThreadGpr + AxiAddrW'(4 * n)), $sformatf(
                         "T%0d R[%0d]", t, n), 32'h0);
    end
    for (int n = 0; n < ResetCrCount; n++) begin
      expect_reset_value(thread_reg(tid_t'(t), ThreadCr + AxiAddrW'(4 * n)), $sformatf(
                         "T%0d C[%0d]", t, n), n == ResetCrTid ? 32'(t) : 32'h0);
    end
  end
  for (int t = NUM_THREADS; t < MaxThreads; t++) expect_absent(tid_t'(t));
  if (reset_hit) return;

  foreach (reset_differences[i]) tb_error({"reset: ", reset_differences[i]});
  $display("TB INFO reset values checked in %0d cycles, %0d differences", cycle - started,
           reset_differences.size());
endtask

// the block of a thread that the core lacks answers DECERR, and a write to it has no effect
task automatic expect_absent(tid_t tid);
  logic [31:0] value;
  logic [AxiAddrW-1:0] offsets[$] = '{ThreadCtrl, ThreadState, ThreadPc, ThreadGpr,
                                      ThreadGpr + AxiAddrW'(4 * (NUM_GPRS - 1)), ThreadCr,
                                      ThreadCr + AxiAddrW'(4 * ResetCrTid)};
  foreach (offsets[i]) begin
    if (reset_hit) return;
    u_axi.no_delay = 1;
    u_axi.read(thread_reg(tid, offsets[i]), value, RespDecErr);
  end
  if (reset_hit) return;
  u_axi.no_delay = 1;
  u_axi.write(thread_reg(tid, ThreadPc), 32'h0000_0100, RespDecErr);
endtask

// threads.txt may list threads that the core lacks, and their start answers DECERR
task automatic start_absent_threads();
  logic [31:0] value;
  for (int t = NUM_THREADS; t < MaxThreads; t++) begin
    if (!absent_thread[t] || reset_hit) continue;
    u_axi.write(thread_reg(tid_t'(t), ThreadPc), start_pc[t], RespDecErr);
    u_axi.write(thread_reg(tid_t'(t), ThreadCtrl), CtrlStart, RespDecErr);
    u_axi.read(thread_reg(tid_t'(t), ThreadState), value, RespDecErr);
    $display("TB INFO T%0d is not present, its start answered DECERR", t);
  end
endtask

// the register window of a thread that the core lacks, every access answered DECERR

task automatic debug_absent(tid_t tid);
  logic [31:0] value;
  int unsigned accesses = 0;
  int from = 0;
  u_axi.read(thread_reg(tid, ThreadState), value, RespDecErr);
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlHalt, RespDecErr);
  u_axi.read(thread_reg(tid, ThreadPc), value, RespDecErr);
  accesses += 3;
  for (int n = 0; n < 32; n++) begin
    u_axi.read(thread_reg(tid, ThreadGpr + AxiAddrW'(4 * n)), value, RespDecErr);
    accesses++;
  end
  for (int n = 0; n <= int'(CR_TID); n++) begin
    u_axi.read(thread_reg(tid, ThreadCr + AxiAddrW'(4 * n)), value, RespDecErr);
    accesses++;
  end
  for (int i = 0; i <= debug_writes.len(); i++) begin
    string item;
    int n;
    logic [31:0] data;
    if (i < debug_writes.len() && debug_writes[i] != ",") continue;
    item = debug_writes.substr(from, i - 1);
    from = i + 1;
    if (item.len() < 4) continue;
    if ($sscanf(item.substr(1, item.len() - 1), "%d:%h", n, data) != 2 ||
        (item[0] != "r" && item[0] != "c")) begin
      tb_error($sformatf("bad debug_write item '%s'", item));
      continue;
    end
    u_axi.write(thread_reg(tid, (item[0] == "r" ? ThreadGpr : ThreadCr) + AxiAddrW'(4 * n)), data,
                RespDecErr);
    accesses++;
  end
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStart, RespDecErr);
  u_axi.read(thread_reg(tid, ThreadState), value, RespDecErr);
  accesses += 2;
  if (error_count == 0) $display("TB DEBUG T%0d absent accesses=%0d", tid, accesses);
endtask

// performance counters, each read noted in the timed log with the cycles of its request and
// response. EMPTY is read first and last, around the ISSUED reads, so that the runner can bound
// it from both sides.

task automatic read_counter(string set, string name, logic [AxiAddrW-1:0] addr,
                            output logic [31:0] value);
  longint sent = cycle;
  u_axi.read(addr, value, RespOkay);
  u_trace.note($sformatf("perf %s %s=%0d sent=%0d done=%0d", set, name, value, sent, cycle));
endtask

task automatic read_counters(string set, output string text);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  longint sent;
  longint done;

  read_counter(set, "empty_before", RegEmpty, value);

  // CYCLE_HI is captured by the read of CYCLE_LO
  sent = cycle;
  u_axi.read(RegCycleLo, low, RespOkay);
  done = cycle;
  u_axi.read(RegCycleHi, high, RespOkay);
  u_trace.note($sformatf("perf %s cycle=%0d sent=%0d done=%0d", set, {high, low}, sent, done));
  text = $sformatf("cycles=%0d", {high, low});

  for (int t = 0; t < NUM_THREADS; t++) begin
    read_counter(set, $sformatf("issued%0d", t), RegIssued + AxiAddrW'(4 * t), value);
    text = {text, $sformatf(" issued%0d=%0d", t, value)};
  end
  read_counter(set, "macs", RegMacs, value);
  text = {text, $sformatf(" macs=%0d", value)};
  read_counter(set, "parked", RegRetries, value);
  text = {text, $sformatf(" parked=%0d", value)};
  read_counter(set, "empty", RegEmpty, value);
  text = {text, $sformatf(" empty=%0d", value)};
endtask

// PERF_CLEAR in mid-run, read back at once, then a write with bit 0 clear, which must clear
// nothing

task automatic clear_counters();
  string text;
  longint sent;
  while (cycle - run_start < perf_clear_at && !reset_hit) @(posedge clk);
  if (reset_hit) return;
  sent = cycle;
  u_axi.write(RegPerfClear, 32'h1, RespOkay);
  u_trace.note($sformatf("perf clear sent=%0d done=%0d", sent, cycle));
  read_counters("cleared", text);
  u_axi.write(RegPerfClear, 32'hffff_fffe, RespOkay);
  $display("TB INFO perf clear written in run cycle %0d", sent - run_start);
endtask

// halt every started thread a few times in mid-run and start it again

task automatic halt_and_restart();
  logic [31:0] value;
  int unsigned records;
  longint limit;
  for (int round = 0; round < 3; round++) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t] || error_count > 0) continue;
      repeat (pick(5, 60)) @(posedge clk);
      if (u_trace.records[t] + HaltMargin > iss_records[t]) continue;
      u_axi.read(thread_reg(tid_t'(t), ThreadState), value, RespOkay);
      if (value[1:0] == TS_WAITING || value[1:0] == TS_HALTED) continue;
      u_axi.write(thread_reg(tid_t'(t), ThreadCtrl), CtrlHalt, RespOkay);

      // a wait packet already in the pipeline may win the race with the halt
      limit = cycle + longint'(SettleCycles);
      do begin
        u_axi.read(thread_reg(tid_t'(t), ThreadState), value, RespOkay);
      end while (value[1:0] != TS_HALTED && value[1:0] != TS_WAITING && cycle < limit &&
                 error_count == 0);
      if (value[1:0] == TS_WAITING) begin
        $display("TB INFO T%0d reached its wait before the halt", t);
        continue;
      end
      if (value[1:0] != TS_HALTED) begin
        tb_error($sformatf("T%0d STATE reads %08h %0d cycles after the halt", t, value,
                           SettleCycles));
      end
      repeat (pick(2, 30)) @(posedge clk);
      records = u_trace.records[t];
      check_pc(tid_t'(t));
      repeat (pick(2, 30)) @(posedge clk);
      if (u_trace.records[t] != records) tb_error($sformatf("T%0d commits while HALTED", t));
      u_axi.read(thread_reg(tid_t'(t), ThreadState), value, RespOkay);
      if (value[1:0] != TS_HALTED || value[StateHaltPending]) begin
        tb_error($sformatf("T%0d STATE reads %08h while it stays halted", t, value));
      end
      u_axi.write(thread_reg(tid_t'(t), ThreadCtrl), CtrlStart, RespOkay);
      $display("TB INFO halted T%0d after %0d records", t, records);
    end
  end
endtask

// PC of a halted thread is the next address of its last record
task automatic check_pc(tid_t tid);
  logic [31:0] value;
  logic [31:0] expected;
  expected = u_trace.records[tid] == 0 ? start_pc[tid] : u_trace.last_next_pc[tid];
  u_axi.read(thread_reg(tid, ThreadPc), value, RespOkay);
  if (value !== expected) begin
    tb_error($sformatf("T%0d PC reads %08h while HALTED, the trace gives %08h", tid, value,
                       expected));
  end
endtask

// mode and reservation changes while the threads run

task automatic change_sched();
  logic [31:0] value;
  logic [31:0] values[3];
  int unsigned tid;
  do tid = pick(0, NUM_THREADS - 1); while (!start_thread[tid]);
  values[0] = sched_value ^ 32'h1;
  values[1] = values[0] | SchedResvEn | (32'(tid) << 2);
  values[2] = sched_value;
  foreach (values[i]) begin
    repeat (pick(20, 120)) @(posedge clk);
    u_axi.write(RegSched, values[i], RespOkay);
    u_axi.read(RegSched, value, RespOkay);
    if (value !== values[i]) tb_error($sformatf("SCHED reads %08h after writing %08h", value,
                                                values[i]));
    $display("TB INFO sched=%08h at cycle=%0d", values[i], cycle - run_start);
  end
endtask

// single step from the start address, one record per step

task automatic step_packets(tid_t tid, int unsigned count);
  logic [31:0] value;
  int unsigned records;
  longint limit;
  for (int unsigned i = 0; i < count && error_count == 0 && !reset_hit; i++) begin
    records = u_trace.records[tid];
    u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStep, RespOkay);
    if (reset_hit) return;
    limit = cycle + longint'(SettleCycles);
    do begin
      u_axi.read(thread_reg(tid, ThreadState), value, RespOkay);
    end while ((value[1:0] != TS_HALTED || u_trace.records[tid] == records) && cycle < limit &&
               error_count == 0 && !reset_hit);
    repeat (8) @(posedge clk);
    if (reset_hit) return;
    if (u_trace.records[tid] != records + 1) begin
      tb_error($sformatf("step %0d of T%0d gives %0d records, STATE %08h", i + 1, tid,
                         u_trace.records[tid] - records, value));
    end
    check_pc(tid);
  end
  $display("TB INFO stepped T%0d %0d packets", tid, count);
endtask

// CTRL.resume ends WAITING and is ignored in every other state

task automatic resume_ignored(tid_t tid);
  logic [31:0] old_state;
  logic [31:0] new_state;
  u_axi.read(thread_reg(tid, ThreadState), old_state, RespOkay);
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlResume, RespOkay);
  u_axi.read(thread_reg(tid, ThreadState), new_state, RespOkay);
  if (old_state[1:0] == TS_WAITING) tb_error($sformatf("T%0d is WAITING too early", tid));
  if (old_state[1:0] == TS_HALTED && new_state[1:0] != TS_HALTED) begin
    tb_error($sformatf("T%0d STATE reads %08h after a resume while HALTED", tid, new_state));
  end
  $display("TB INFO resume of T%0d in STATE %08h", tid, old_state);
endtask

task automatic resume_waits(tid_t tid, int unsigned count);
  logic [31:0] value;
  int unsigned records;
  longint limit;
  for (int unsigned i = 0; i < count && error_count == 0 && !reset_hit; i++) begin
    wait_state(tid, TS_WAITING, value);
    records = u_trace.records[tid];
    repeat (pick(2, 40)) @(posedge clk);
    if (u_trace.records[tid] != records) tb_error($sformatf("T%0d left its wait alone", tid));
    u_axi.write(thread_reg(tid, ThreadCtrl), CtrlResume, RespOkay);
    limit = cycle + longint'(SettleCycles);
    while (u_trace.records[tid] == records && cycle < limit && error_count == 0) begin
      @(posedge clk);
    end
    if (u_trace.records[tid] == records) begin
      u_axi.read(thread_reg(tid, ThreadState), value, RespOkay);
      tb_error($sformatf("T%0d commits nothing %0d cycles after resume %0d, STATE %08h", tid,
                         SettleCycles, i + 1, value));
    end
  end
  $display("TB INFO resumed T%0d %0d times", tid, count);
endtask

// register window of a thread halted at its wait

task automatic debug_access(tid_t tid);
  logic [31:0] value;
  int from = 0;
  wait_state(tid, TS_WAITING, value);
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlHalt, RespOkay);
  wait_state(tid, TS_HALTED, value);
  if (error_count > 0) return;
  repeat (8) @(posedge clk);
  u_axi.read(thread_reg(tid, ThreadPc), value, RespOkay);
  $display("TB DEBUG T%0d records=%0d pc=%08h", tid, u_trace.records[tid], value);
  for (int n = 0; n < 32; n++) begin
    u_axi.read(thread_reg(tid, ThreadGpr + AxiAddrW'(4 * n)), value, RespOkay);
    $display("TB DEBUG T%0d r%0d=%08h", tid, n, value);
  end
  for (int n = 0; n <= int'(CR_TID); n++) begin
    if (n == int'(CR_PC)) continue;
    u_axi.read(thread_reg(tid, ThreadCr + AxiAddrW'(4 * n)), value, RespOkay);
    $display("TB DEBUG T%0d c%0d=%08h", tid, n, value);
  end

  // writes, each read back
  for (int i = 0; i <= debug_writes.len(); i++) begin
    string item;
    int n;
    logic [AxiAddrW-1:0] offset;
    logic [31:0] data;
    logic [31:0] seen;
    if (i < debug_writes.len() && debug_writes[i] != ",") continue;
    item = debug_writes.substr(from, i - 1);
    from = i + 1;
    if (item.len() < 4) continue;
    if ($sscanf(item.substr(1, item.len() - 1), "%d:%h", n, data) != 2 ||
        (item[0] != "r" && item[0] != "c")) begin
      tb_error($sformatf("bad debug_write item '%s'", item));
      continue;
    end
    offset = (item[0] == "r" ? ThreadGpr : ThreadCr) + AxiAddrW'(4 * n);
    u_axi.write(thread_reg(tid, offset), data, RespOkay);
    u_axi.read(thread_reg(tid, offset), seen, RespOkay);
    if (seen !== data) tb_error($sformatf("T%0d %s reads %08h after the write", tid, item, seen));
  end
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStart, RespOkay);
  $display("TB INFO debug T%0d restarted", tid);
endtask

// interrupt routing: random targets and priorities with ties, some lines masked

logic [NumIrq-1:0] route_raised;
logic [NumIrq-1:0] route_enabled;
logic [NumIrq-1:0] route_absent;
logic [       1:0] route_target  [NumIrq];
logic [       3:0] route_prio    [NumIrq];
int unsigned       route_base    [MaxThreads];

task automatic route_round(bit threads_halted);
  logic [31:0] value;
  for (int line = 0; line < NumIrq; line++) begin
    // a line routed to a thread that the core lacks is the request of no thread
    route_absent[line] = NUM_THREADS < MaxThreads && chance(25);
    if (route_absent[line]) begin
      route_target[line] = 2'(pick(NUM_THREADS, MaxThreads - 1));
    end else begin
      do route_target[line] = 2'(pick(0, NUM_THREADS - 1));
      while (!start_thread[route_target[line]]);
    end
    route_prio[line] = chance(20) ? 4'(pick(0, 15)) : 4'(pick(4, 6));
    u_axi.write(RegIrqCfg + AxiAddrW'(4 * line), {24'h0, route_prio[line], 2'b00, route_target[line]},
                RespOkay);
    if (route_absent[line]) begin
      u_axi.read(RegIrqCfg + AxiAddrW'(4 * line), value, RespOkay);
      if (value !== {24'h0, route_prio[line], 2'b00, route_target[line]}) begin
        tb_error($sformatf("IRQ_CFG[%0d] reads %08h after routing it to missing thread %0d", line,
                           value, route_target[line]));
      end
    end
  end
  route_raised  = {$urandom} & {$urandom | $urandom};
  route_enabled = {$urandom | $urandom};
  foreach (route_base[t]) route_base[t] = u_irq.entry_count[t];

  if (threads_halted) begin
    u_axi.write(RegIrqEnable, 32'h0, RespOkay);
    u_irq.raise(route_raised);
    repeat (3) @(posedge clk);
    u_axi.read(RegIrqRaw, value, RespOkay);
    if (value !== route_raised) tb_error($sformatf("IRQ_RAW reads %08h, lines %08h", value,
                                                   route_raised));
    u_axi.read(RegIrqPending, value, RespOkay);
    if (value !== 32'h0) tb_error($sformatf("IRQ_PENDING reads %08h with no line enabled", value));
    u_axi.write(RegIrqEnable, route_enabled, RespOkay);
    repeat (3) @(posedge clk);
    u_axi.read(RegIrqPending, value, RespOkay);
    if (value !== (route_raised & route_enabled)) begin
      tb_error($sformatf("IRQ_PENDING reads %08h, lines %08h enable %08h", value, route_raised,
                         route_enabled));
    end
  end else begin
    u_axi.write(RegIrqEnable, route_enabled, RespOkay);
    u_irq.raise(route_raised);
  end
  u_axi.read(RegIrqEnable, value, RespOkay);
  if (value !== route_enabled) tb_error($sformatf("IRQ_ENABLE reads %08h", value));
  $display("TB INFO route lines=%08h enable=%08h absent=%08h", route_raised, route_enabled,
           route_absent);
endtask

// each thread takes its pending lines by falling priority, ties to the lower line
task automatic check_route();
  logic [31:0] value;
  int unsigned expected[MaxThreads][$];
  longint limit = cycle + longint'(SettleCycles);
  bit done;

  for (int priority_level = 15; priority_level >= 0; priority_level--) begin
    for (int line = 0; line < NumIrq; line++) begin
      if (route_raised[line] && route_enabled[line] && !route_absent[line] &&
          route_prio[line] == 4'(priority_level))
        expected[route_target[line]].push_back(line);
    end
  end
  do begin
    @(posedge clk);
    done = 1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (u_irq.entry_count[t] < route_base[t] + expected[t].size()) done = 0;
    end
  end while (!done && cycle < limit);

  for (int t = 0; t < NUM_THREADS; t++) begin
    int unsigned seen = u_irq.entry_count[t] - route_base[t];
    if (seen != expected[t].size()) begin
      tb_error($sformatf("route: T%0d took %0d entries, expected %0d", t, seen, expected[t].size()));
      continue;
    end
    foreach (expected[t][i]) begin
      if (u_irq.entry_line[t][route_base[t] + i] != expected[t][i]) begin
        tb_error($sformatf("route: entry %0d of T%0d is line %0d, expected line %0d", i + 1, t,
                           u_irq.entry_line[t][route_base[t] + i], expected[t][i]));
        break;
      end
    end
  end

  // masked lines and lines of missing threads stay raw and are never taken
  u_axi.read(RegIrqRaw, value, RespOkay);
  if (value !== (route_raised & (~route_enabled | route_absent))) begin
    tb_error($sformatf("IRQ_RAW reads %08h after the entries, masked %08h, to missing threads %08h",
                       value, route_raised & ~route_enabled, route_raised & route_absent));
  end
  u_axi.read(RegIrqPending, value, RespOkay);
  if (value !== (route_raised & route_enabled & route_absent)) begin
    tb_error($sformatf("IRQ_PENDING reads %08h after the entries, lines of missing threads %08h",
                       value, route_raised & route_enabled & route_absent));
  end
  u_irq.drop('1);
  repeat (4) @(posedge clk);
endtask

// window accesses sent at once behind a halt, a start and halt, and a step

// registers whose first access after a halt is a write. The program must leave both at zero, and
// each is written back to zero before the thread runs again.
localparam int unsigned AccessScratchGpr = 29;
localparam int unsigned AccessScratchCr = int'(CR_CS1);
localparam logic [31:0] AccessPattern = 32'h5eed_0000;

int unsigned access_count[MaxThreads];

function automatic logic [AxiAddrW-1:0] window_reg(bit control, int unsigned n);
  return (control ? ThreadCr : ThreadGpr) + AxiAddrW'(4 * n);
endfunction

function automatic string window_name(bit control, int unsigned n);
  return $sformatf("%s%0d", control ? "c" : "r", n);
endfunction

// control registers read through a micro-op, every one but PC
function automatic int unsigned access_cr(int unsigned index);
  int unsigned n = index % (int'(CR_TID) + 1);
  return n == int'(CR_PC) ? int'(CR_TID) : n;
endfunction

// Repeated while the thread is not yet HALTED and the access answers SLVERR. The records are
// counted at the OKAY answer, when the thread can commit nothing more.
task automatic access_at_once(tid_t tid, string what, bit write, bit control, int unsigned n,
                              logic [31:0] data, output logic [31:0] value,
                              output int unsigned records);
  longint sent = cycle;
  int unsigned tries = 0;
  string direction = "read";
  if (write) direction = "write";
  value   = 'x;
  records = 0;
  do begin
    u_axi.no_delay = 1;
    u_axi.okay_or_slverr = 1;
    if (write) u_axi.write(thread_reg(tid, window_reg(control, n)), data, RespOkay);
    else u_axi.read(thread_reg(tid, window_reg(control, n)), value, RespOkay);
    tries++;
  end while (u_axi.last_resp != RespOkay && cycle < sent + longint'(SettleCycles) &&
             error_count == 0 && !reset_hit);
  if (error_count > 0 || reset_hit) return;
  if (u_axi.last_resp != RespOkay) begin
    tb_error($sformatf("%s: T%0d %s answered SLVERR for %0d cycles", what, tid,
                       window_name(control, n), SettleCycles));
    return;
  end
  records = u_trace.records[tid];
  u_trace.note($sformatf("access T%0d %s %s %s sent=%0d done=%0d tries=%0d", tid, what,
                         direction, window_name(control, n), sent, cycle, tries));
endtask

// every value read is printed with the records of the thread, and the runner compares it with
// the ISS state after the same records
task automatic print_access(tid_t tid, int unsigned records, bit control, int unsigned n,
                            logic [31:0] value);
  $display("TB ACCESS T%0d records=%0d %s=%08h", tid, records, window_name(control, n), value);
  access_count[tid]++;
endtask

task automatic read_window(tid_t tid, bit control, int unsigned n);
  logic [31:0] value;
  u_axi.read(thread_reg(tid, window_reg(control, n)), value, RespOkay);
  print_access(tid, u_trace.records[tid], control, n, value);
endtask

// a scratch register written behind the halt is read back and cleared again
task automatic restore_scratch(tid_t tid, bit control, int unsigned n, logic [31:0] data);
  logic [31:0] value;
  u_axi.read(thread_reg(tid, window_reg(control, n)), value, RespOkay);
  if (value !== data) begin
    tb_error($sformatf("T%0d %s reads %08h after the write of %08h", tid, window_name(control, n),
                       value, data));
  end
  u_axi.write(thread_reg(tid, window_reg(control, n)), 32'h0, RespOkay);
  read_window(tid, control, n);
endtask

task automatic halt_access_thread(tid_t tid, int unsigned round);
  logic [31:0] value;
  logic [31:0] data;
  int unsigned records;
  int unsigned kind = (round + int'(tid)) % 4;
  int unsigned gpr = 1 + (round * 7 + int'(tid)) % (NUM_GPRS - 1);
  int unsigned cr = access_cr(round * 5 + int'(tid));
  bit control = kind == 1 || kind == 3;
  int unsigned n = kind == 0 ? gpr : kind == 1 ? cr :
                   kind == 2 ? AccessScratchGpr : AccessScratchCr;
  bit write = kind >= 2;

  // halt, then the first access in the next cycle
  data = AccessPattern | 32'(round);
  u_trace.note($sformatf("access T%0d halt", tid));
  u_axi.no_delay = 1;
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlHalt, RespOkay);
  access_at_once(tid, "halt", write, control, n, data, value, records);
  if (error_count > 0 || reset_hit) return;
  if (write) restore_scratch(tid, control, n, data);
  else print_access(tid, records, control, n, value);
  read_window(tid, 0, 1 + gpr % (NUM_GPRS - 1));
  check_pc(tid);
  if (u_trace.records[tid] != records) tb_error($sformatf("T%0d commits while HALTED", tid));
  u_axi.read(thread_reg(tid, ThreadState), value, RespOkay);
  if (value[1:0] != TS_HALTED || value[StateHaltPending]) begin
    tb_error($sformatf("T%0d STATE reads %08h while it stays halted", tid, value));
  end

  // start and halt back to back
  u_trace.note($sformatf("access T%0d start", tid));
  u_axi.no_delay = 1;
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStart, RespOkay);
  u_axi.no_delay = 1;
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlHalt, RespOkay);
  access_at_once(tid, "start_halt", 0, 0, gpr, 'x, value, records);
  if (error_count > 0 || reset_hit) return;
  print_access(tid, records, 0, gpr, value);

  // one step, unless the final wait could be in it
  if (u_trace.records[tid] + HaltMargin <= iss_records[tid]) begin
    u_trace.note($sformatf("access T%0d step", tid));
    u_axi.no_delay = 1;
    u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStep, RespOkay);
    access_at_once(tid, "step", 0, 1, cr, 'x, value, records);
    if (error_count > 0 || reset_hit) return;
    print_access(tid, records, 1, cr, value);
  end
  check_pc(tid);
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStart, RespOkay);
endtask

// Each thread of halt_mask is halted in turn after a gap that sweeps 1 to 17 cycles, and its
// register window is accessed at once. Rounds go on until every such thread is too close to its
// final wait.
task automatic halt_access();
  int unsigned gap_offset = seed % 17;
  bit halted;
  int unsigned round = 0;
  do begin
    halted = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t] || !halt_mask[t] || error_count > 0 || reset_hit) continue;
      repeat (1 + (round * 5 + t * 3 + gap_offset) % 17) @(posedge clk);
      if (u_trace.records[t] + HaltMargin > iss_records[t]) continue;
      halt_access_thread(tid_t'(t), round);
      halted = 1;
    end
    round++;
  end while (halted && error_count == 0 && !reset_hit);
  for (int t = 0; t < NUM_THREADS; t++) begin
    if (start_thread[t] && halt_mask[t]) begin
      $display("TB INFO halt_access T%0d accesses=%0d rounds=%0d", t, access_count[t], round);
    end
  end
endtask

// window accesses whose response is held while an access of the other direction is accepted

localparam int unsigned HeldGpr = 5;
localparam int unsigned HeldLongest = 6;
localparam logic [31:0] HeldPattern = 32'ha5e1_0000;

int unsigned held_read_beside;
int unsigned held_write_beside;

// The write's response is held for `hold` cycles, and the read of the same register is presented
// from the cycle after the write is accepted, so it must return the written value.
task automatic held_write_then_read(tid_t tid, logic [31:0] data, int unsigned hold);
  logic [AxiAddrW-1:0] addr = thread_reg(tid, ThreadGpr + AxiAddrW'(4 * HeldGpr));
  logic [31:0] value;
  u_axi.write_send(addr, data);
  fork
    u_axi.write_take(RespOkay, hold);
    begin
      u_axi.read_send(addr);
      u_axi.read_take(value, RespOkay);
    end
  join
  if (value !== data) begin
    tb_error($sformatf("T%0d r%0d reads %08h beside the held write of %08h, hold %0d", tid,
                       HeldGpr, value, data, hold));
  end
  if (u_axi.read_beside_b) held_read_beside++;
endtask

// the mirror: the read's data is held, and a write of the same register is accepted behind it
task automatic held_read_then_write(tid_t tid, logic [31:0] previous, logic [31:0] data,
                                    int unsigned hold);
  logic [AxiAddrW-1:0] addr = thread_reg(tid, ThreadGpr + AxiAddrW'(4 * HeldGpr));
  logic [31:0] value;
  logic [31:0] readback;
  u_axi.read_send(addr);
  fork
    u_axi.read_take(value, RespOkay, hold);
    begin
      u_axi.write_send(addr, data);
      u_axi.write_take(RespOkay);
    end
  join
  if (u_axi.write_beside_r) held_write_beside++;
  u_axi.read(addr, readback, RespOkay);
  if (value !== previous || readback !== data) begin
    tb_error($sformatf("T%0d r%0d reads %08h held and %08h next, expected %08h and %08h, hold %0d",
                       tid, HeldGpr, value, readback, previous, data, hold));
  end
endtask

task automatic held_round(tid_t tid, int unsigned round);
  logic [AxiAddrW-1:0] addr = thread_reg(tid, ThreadGpr + AxiAddrW'(4 * HeldGpr));
  logic [31:0] value;
  logic [31:0] original;
  logic [31:0] data;
  int unsigned records;

  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlHalt, RespOkay);
  wait_state(tid, TS_HALTED, value);
  if (error_count > 0 || reset_hit) return;
  records = u_trace.records[tid];
  u_axi.read(addr, original, RespOkay);

  for (int unsigned hold = 0; hold <= HeldLongest && error_count == 0 && !reset_hit; hold++) begin
    data = HeldPattern | 32'(round << 8) | 32'(hold);
    held_write_then_read(tid, data, hold);
    held_read_then_write(tid, data, ~data, hold);
  end

  // the loop counts in the register, so the log comparison shows a bad restore
  u_axi.write(addr, original, RespOkay);
  u_axi.read(addr, value, RespOkay);
  if (value !== original) tb_error($sformatf("T%0d r%0d reads %08h after its restore to %08h", tid,
                                             HeldGpr, value, original));
  check_pc(tid);
  if (u_trace.records[tid] != records) tb_error($sformatf("T%0d commits while HALTED", tid));
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStart, RespOkay);
endtask

task automatic resp_held();
  held_read_beside  = 0;
  held_write_beside = 0;
  for (int unsigned round = 0; round < 3; round++) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t] || !halt_mask[t] || error_count > 0 || reset_hit) continue;
      repeat (pick(10, 80)) @(posedge clk);
      if (u_trace.records[t] + HaltMargin > iss_records[t]) begin
        tb_error($sformatf("T%0d is too close to its wait for round %0d", t, round));
        continue;
      end
      held_round(tid_t'(t), round);
    end
  end
  if (error_count > 0 || reset_hit) return;
  $display("TB INFO resp_held read_beside_write=%0d write_beside_read=%0d", held_read_beside,
           held_write_beside);
  if (held_read_beside == 0 || held_write_beside == 0) begin
    tb_error("resp_held: no access was accepted while a response of the other direction was held");
  end
endtask

// STATE read in every odd cycle behind a halt that lands just after a lock-read

localparam int unsigned StateGaps = 8;
localparam int unsigned StateAfterHalt = 6;

int unsigned state_reads[MaxThreads];
int unsigned state_pending[MaxThreads];

task automatic wait_lock_read(tid_t tid);
  longint limit = cycle + longint'(SettleCycles);
  bit seen = 0;
  while (!seen && cycle < limit && error_count == 0 && !reset_hit) begin
    @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      if (dmem_req[p].valid && dmem_req[p].lock && dmem_req[p].tid == tid) seen = 1;
    end
  end
  if (!seen && !reset_hit) tb_error($sformatf("T%0d sends no lock-read", tid));
endtask

// Each read is presented in the cycle after the previous one completes, and the first in the
// cycle after the write is accepted, so they are accepted in consecutive odd cycles. The
// offsets in the rows count from the acceptance of the write.
task automatic poll_after_halt(tid_t tid, string what, bit running, output string row);
  logic [31:0] value;
  longint written;
  longint offset;
  int unsigned halted_reads = 0;

  row = "";
  u_axi.write_send(thread_reg(tid, ThreadCtrl), CtrlHalt);
  written = cycle;
  fork
    u_axi.write_take(RespOkay);
    while (halted_reads < StateAfterHalt && cycle < written + longint'(SettleCycles) &&
           error_count == 0 && !reset_hit) begin
      u_axi.read_send(thread_reg(tid, ThreadState));
      offset = cycle - written;
      u_axi.read_take(value, RespOkay);
      if (error_count > 0 || reset_hit) break;
      row = {row, $sformatf(" +%0d:%02h", offset, value[7:0])};
      state_reads[tid]++;
      if (value[1:0] != TS_HALTED && value[StateHaltPending]) state_pending[tid]++;
      if (value[1:0] == TS_HALTED && value[StateHaltPending]) begin
        tb_error($sformatf("%s: T%0d STATE reads %08h, HALTED with a halt pending, +%0d", what,
                           tid, value, offset));
      end else if (value[1:0] != TS_HALTED && (halted_reads > 0 || !running)) begin
        tb_error($sformatf("%s: T%0d STATE reads %08h after HALTED, +%0d", what, tid, value,
                           offset));
      end
      if (value[1:0] == TS_HALTED) halted_reads++;
    end
  join
  if (halted_reads == 0 && error_count == 0 && !reset_hit) begin
    tb_error($sformatf("%s: T%0d STATE never reads HALTED", what, tid));
  end
endtask

task automatic state_halt_thread(tid_t tid, int unsigned gap);
  string row;
  int unsigned records;

  wait_lock_read(tid);
  repeat (gap) @(posedge clk);
  poll_after_halt(tid, "halt", 1, row);
  if (error_count > 0 || reset_hit) return;
  $display("TB INFO state_halt T%0d gap=%0d reads%s", tid, gap, row);
  records = u_trace.records[tid];
  check_pc(tid);

  // a halt of a thread that is already HALTED leaves no halt pending
  poll_after_halt(tid, "halt again", 0, row);
  if (error_count > 0 || reset_hit) return;
  $display("TB INFO state_halt T%0d again reads%s", tid, row);
  if (u_trace.records[tid] != records) tb_error($sformatf("T%0d commits while HALTED", tid));
  u_axi.write(thread_reg(tid, ThreadCtrl), CtrlStart, RespOkay);
endtask

task automatic state_halt();
  for (int unsigned gap = 0; gap < StateGaps; gap++) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!start_thread[t] || !halt_mask[t] || error_count > 0 || reset_hit) continue;
      if (u_trace.records[t] + HaltMargin > iss_records[t]) begin
        tb_error($sformatf("T%0d is too close to its wait for gap %0d", t, gap));
        continue;
      end
      state_halt_thread(tid_t'(t), gap);
    end
  end
  if (error_count > 0 || reset_hit) return;
  for (int t = 0; t < NUM_THREADS; t++) begin
    if (!start_thread[t] || !halt_mask[t]) continue;
    $display("TB INFO state_halt T%0d reads=%0d pending=%0d", t, state_reads[t],
             state_pending[t]);
    if (state_pending[t] == 0) begin
      tb_error($sformatf("state_halt: no read of T%0d showed its halt pending", t));
    end
  end
endtask
