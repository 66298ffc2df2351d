module tb_irq_gen
  import eel_pkg::*;
  import tb_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  longint            cycle_i,
    input  longint            run_start_i,
    input  trace_t            trace_i,
    output logic [NumIrq-1:0] irq_o
);

  localparam int unsigned MaxEntries = 4096;

  // pulse trains from the irq= key
  int          items = 0;
  int unsigned item_line   [NumIrq];
  int unsigned item_thread [NumIrq];
  int unsigned item_prio   [NumIrq];
  longint      item_start  [NumIrq];
  longint      item_count  [NumIrq];
  longint      item_period [NumIrq];
  longint      item_width  [NumIrq];

  // per item: the pulse in progress, its rise and its end
  longint      pulse_index [NumIrq];
  longint      pulse_rise  [NumIrq];
  longint      pulse_end   [NumIrq];

  // each rise is delayed by up to this many cycles
  int unsigned jitter = 0;

  // lines raised by the testbench itself, held until their entry
  logic        [NumIrq-1:0] manual_q;

  // entries seen on the trace, per thread in order
  int unsigned entry_count [MaxThreads];
  int unsigned entry_line  [MaxThreads][MaxEntries];
  logic        [NumIrq-1:0] entered_q;

  // record of every edge driven on irq_o, for the replay of wakes
  string       edge_path = "";
  int          edge_fd = 0;
  logic        [NumIrq-1:0] edge_prev_q;

  function automatic void parse(string value);
    string item;
    int from = 0;
    int fields[7];
    for (int i = 0; i <= value.len(); i++) begin
      if (i < value.len() && value[i] != ",") continue;
      item = value.substr(from, i - 1);
      from = i + 1;
      if ($sscanf(item, "%d:%d:%d:%d:%d:%d:%d", fields[0], fields[1], fields[2], fields[3],
                  fields[4], fields[5], fields[6]) != 7) begin
        tb_error($sformatf("irq: bad item '%s'", item));
        continue;
      end
      if (items >= NumIrq) begin
        tb_error("irq: more items than lines");
        continue;
      end
      if (fields[0] < 0 || fields[0] >= NumIrq || fields[2] < 0 || fields[2] > 15 ||
          fields[1] < 0 || fields[1] >= MaxThreads || fields[4] < 1 ||
          fields[6] < 1 || fields[6] >= fields[5]) begin
        tb_error($sformatf("irq: item '%s' out of range", item));
        continue;
      end
      for (int k = 0; k < items; k++) begin
        if (item_line[k] == fields[0]) tb_error($sformatf("irq: line %0d listed twice", fields[0]));
      end
      item_line[items]   = fields[0];
      item_thread[items] = fields[1];
      item_prio[items]   = fields[2];
      item_start[items]  = longint'(fields[3]);
      item_count[items]  = longint'(fields[4]);
      item_period[items] = longint'(fields[5]);
      item_width[items]  = longint'(fields[6]);
      items++;
    end
  endfunction

  function automatic void check_jitter();
    for (int k = 0; k < items; k++) begin
      if (longint'(jitter) + item_width[k] >= item_period[k]) begin
        tb_error($sformatf("irq: jitter %0d does not fit line %0d", jitter, item_line[k]));
      end
    end
  endfunction

  // the cycle after which no pulse is high any more
  function automatic longint last_end();
    longint last = 0;
    for (int k = 0; k < items; k++) begin
      longint item_last = item_start[k] + (item_count[k] - 1) * item_period[k] +
          longint'(jitter) + item_width[k];
      if (item_last > last) last = item_last;
    end
    return last;
  endfunction

  function automatic void raise(logic [NumIrq-1:0] lines);
    manual_q = manual_q | lines;
  endfunction

  function automatic void drop(logic [NumIrq-1:0] lines);
    manual_q = manual_q & ~lines;
  endfunction

  function automatic void plan_pulse(int k, longint index);
    pulse_index[k] = index;
    pulse_rise[k]  = item_start[k] + index * item_period[k] + longint'(pick(0, jitter));
    pulse_end[k]   = pulse_rise[k] + item_width[k];
  endfunction

  function automatic void open_edges();
    if (edge_fd != 0) $fclose(edge_fd);
    edge_fd = $fopen(edge_path, "w");
    if (edge_fd == 0) tb_error($sformatf("irq: cannot open %s", edge_path));
  endfunction

  function automatic string line_target(int unsigned line);
    for (int k = 0; k < items; k++) begin
      if (item_line[k] == line) return $sformatf(" T%0d", item_thread[k]);
    end
    return "";
  endfunction

  initial begin
    if ($value$plusargs("irq_log=%s", edge_path)) open_edges();
  end

  final begin
    if (edge_fd != 0) $fclose(edge_fd);
  end

  // a reset in mid-run restarts the record, as it does the commit logs
  always @(negedge rst_ni) begin
    if (edge_fd != 0) open_edges();
  end

  // same sampling and cycle count as the rise notes of the timed log
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_prev_q <= '0;
    end else begin
      for (int line = 0; line < NumIrq; line++) begin
        if (edge_fd != 0 && irq_o[line] && !edge_prev_q[line]) begin
          $fdisplay(edge_fd, "%0d irq L%0d%s rise", cycle_i, line, line_target(line));
        end
        if (edge_fd != 0 && !irq_o[line] && edge_prev_q[line]) begin
          $fdisplay(edge_fd, "%0d irq L%0d fall", cycle_i, line);
        end
      end
      edge_prev_q <= irq_o;
    end
  end

  // the pulse state is kept per item, so a reset in mid-run starts every train again
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o     <= '0;
      manual_q  = '0;
      entered_q = '0;
      foreach (entry_count[t]) entry_count[t] = 0;
      for (int k = 0; k < items; k++) plan_pulse(k, 0);
    end else begin
      longint now;
      logic [NumIrq-1:0] lines;
      now = cycle_i - run_start_i;

      // entry seen, drop its line from the next cycle
      entered_q = '0;
      if (trace_i.valid && trace_i.exc && trace_i.cause >= CauseIrq &&
          trace_i.cause < CauseIrq + 16'(NumIrq)) begin
        automatic int unsigned line = 32'(trace_i.cause - CauseIrq);
        entered_q[line] = 1'b1;
        manual_q[line] = 1'b0;
        if (entry_count[trace_i.tid] < MaxEntries) begin
          entry_line[trace_i.tid][entry_count[trace_i.tid]] = line;
        end
        entry_count[trace_i.tid]++;
      end

      lines = manual_q;
      for (int k = 0; k < items; k++) begin
        if (pulse_index[k] >= item_count[k]) continue;
        if (entered_q[item_line[k]] && now >= pulse_rise[k]) pulse_end[k] = now + 1;
        if (now + 1 >= pulse_end[k]) begin
          plan_pulse(k, pulse_index[k] + 1);
          if (pulse_index[k] >= item_count[k]) continue;
        end
        if (now + 1 >= pulse_rise[k]) lines[item_line[k]] = 1'b1;
      end
      irq_o <= lines;
    end
  end

endmodule
