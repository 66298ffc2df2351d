module tb_trace_mon
  import eel_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_THREADS = 4
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,
    input trace_t trace_i
);

  int fd = 0;
  int timed_fd = 0;
  int unsigned records[MaxThreads];
  logic [31:0] last_next_pc[MaxThreads];

  function automatic void open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) tb_error($sformatf("trace: cannot open %s", path));
    foreach (records[t]) records[t] = 0;
  endfunction

  // the same records, each led by its cycle, for the measurements
  function automatic void open_timed(string path);
    timed_fd = $fopen(path, "w");
    if (timed_fd == 0) tb_error($sformatf("trace: cannot open %s", path));
  endfunction

  function automatic void note(string text);
    if (timed_fd != 0) $fdisplay(timed_fd, "%0d %s", cycle_i, text);
  endfunction

  function automatic void close();
    if (fd != 0) $fclose(fd);
    if (timed_fd != 0) $fclose(timed_fd);
    fd = 0;
    timed_fd = 0;
  endfunction

  function automatic string reg_name(reg_id_t id);
    case (id)
      IdM0: return "m0";
      IdM1: return "m1";
      IdCs0: return "cs0";
      IdCs1: return "cs1";
      default: return $sformatf("r%0d", id);
    endcase
  endfunction

  // only these control registers are traced under their own name
  function automatic string cr_name(cr_num_e num);
    case (num)
      CR_SA0: return "sa0";
      CR_LC0: return "lc0";
      CR_SA1: return "sa1";
      CR_LC1: return "lc1";
      CR_USR: return "usr";
      CR_HIST: return "hist";
      CR_ELR: return "elr";
      CR_SSR: return "ssr";
      CR_CAUSE: return "cause";
      CR_EVB: return "evb";
      CR_STATUS: return "status";
      CR_SCHED: return "sched";
      default: return "";
    endcase
  endfunction

  function automatic string store_text(trace_st_t st);
    case (st.size)
      SZ_B: return $sformatf("[%08h]b=%02h", st.addr, st.data[7:0]);
      SZ_H: return $sformatf("[%08h]h=%04h", st.addr, st.data[15:0]);
      SZ_W: return $sformatf("[%08h]w=%08h", st.addr, st.data[31:0]);
      default: return $sformatf("[%08h]d=%016h", st.addr, st.data);
    endcase
  endfunction

  function automatic bit has_writes(trace_t tr);
    foreach (tr.gpr[i]) if (tr.gpr[i].en) return 1;
    foreach (tr.cr[i]) if (tr.cr[i].en) return 1;
    foreach (tr.st[i]) if (tr.st[i].en) return 1;
    return tr.pred_en != '0;
  endfunction

  function automatic string format_record(trace_t tr);
    string line;
    string prefix = $sformatf("T%0d %08h", tr.tid, tr.pc);

    if (tr.exc) begin
      if (has_writes(tr)) tb_error($sformatf("trace: %s exception record with writes", prefix));
      return $sformatf("%s X %04h -> %08h", prefix, tr.cause, tr.next_pc);
    end

    line = {prefix, " C"};

    // registers by id
    for (int id = 0; id < NumRegIds; id++) begin
      int hits = 0;
      foreach (tr.gpr[i]) begin
        if (tr.gpr[i].en && tr.gpr[i].id == reg_id_t'(id)) begin
          if (hits == 0)
            line = {line, $sformatf(" %s=%08h", reg_name(reg_id_t'(id)), tr.gpr[i].data)};
          hits++;
        end
      end
      if (hits > 1)
        tb_error($sformatf("trace: %s writes %s twice", prefix, reg_name(reg_id_t'(id))));
    end
    foreach (tr.gpr[i]) begin
      if (tr.gpr[i].en && int'(tr.gpr[i].id) >= NumRegIds) begin
        tb_error($sformatf("trace: %s writes register id %0d", prefix, tr.gpr[i].id));
      end
    end

    for (int p = 0; p < NumPreds; p++) begin
      if (tr.pred_en[p]) line = {line, $sformatf(" p%0d=%02h", p, tr.pred[p])};
    end

    // control registers by number
    for (int num = 0; num < 32; num++) begin
      int hits = 0;
      foreach (tr.cr[i]) begin
        if (tr.cr[i].en && int'(tr.cr[i].num) == num) begin
          if (cr_name(tr.cr[i].num) == "") begin
            tb_error($sformatf("trace: %s lists control register %0d", prefix, num));
          end else if (hits == 0) begin
            line = {line, $sformatf(" %s=%08h", cr_name(tr.cr[i].num), tr.cr[i].data)};
          end
          hits++;
        end
      end
      if (hits > 1) tb_error($sformatf("trace: %s writes control register %0d twice", prefix, num));
    end

    for (int p = 0; p < NumPorts; p++) begin
      if (tr.st[p].en) line = {line, " ", store_text(tr.st[p])};
    end

    return $sformatf("%s -> %08h", line, tr.next_pc);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && trace_i.valid) begin
      if (int'(trace_i.tid) >= NUM_THREADS) begin
        tb_error($sformatf("trace: record of thread %0d", trace_i.tid));
      end else begin
        automatic string line = format_record(trace_i);
        records[trace_i.tid]++;
        last_next_pc[trace_i.tid] = trace_i.next_pc;
        if (fd != 0) $fdisplay(fd, "%s", line);
        if (timed_fd != 0) $fdisplay(timed_fd, "%0d %s", cycle_i, line);
      end
    end
  end

endmodule
