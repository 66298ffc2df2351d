module eel_flow_trace
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  logic                          commit_i,
  input  logic                          hold_i,
  input  logic                          release_i,
  input  logic                          exc_i,
  input  tid_t                          tid_i,
  input  logic [31:0]                   pc_i,
  input  logic [31:0]                   next_pc_i,
  input  logic [31:0]                   vector_pc_i,
  input  logic [15:0]                   cause_i,
  input  logic [3:0]                    loop_wr_i,
  input  logic [3:0][31:0]              loop_val_i,
  input  logic                          cr_en_i,
  input  cr_num_e                       cr_num_i,
  input  logic [31:0]                   cr_val_i,
  input  rf_trace_t                     rf_trace_i,
  input  trace_st_t [NumPorts-1:0]      st_i,

  output trace_t                        trace_o
);

  `include "eel_assert.svh"

  // control register writes in register number order
  // A write above HIST comes from tfrcr or rte, which leaves SA0 and SA1
  // unwritten, so six entries always hold every write of a legal packet.
  trace_cr_t [TraceCrs-1:0] packed_cr;
  trace_cr_t                sa0;
  trace_cr_t                lc0;
  trace_cr_t                sa1;
  trace_cr_t                lc1;
  trace_cr_t                usr;
  trace_cr_t                hist;
  trace_cr_t                other;

  always_comb begin
    sa0 = '{en: loop_wr_i[0], num: CR_SA0, data: loop_val_i[0]};
    lc0 = '{en: loop_wr_i[1], num: CR_LC0, data: loop_val_i[1]};
    sa1 = '{en: loop_wr_i[2], num: CR_SA1, data: loop_val_i[2]};
    lc1 = '{en: loop_wr_i[3], num: CR_LC1, data: loop_val_i[3]};
    usr = '{en: rf_trace_i.usr_en, num: CR_USR, data: rf_trace_i.usr};
    hist = '{en: rf_trace_i.hist_en, num: CR_HIST, data: rf_trace_i.hist};
    other = '{en: cr_en_i, num: cr_num_i, data: cr_val_i};
    if (cr_en_i) begin
      packed_cr = {trace_cr_t'('0), other, hist, usr, lc1, lc0};
    end else begin
      packed_cr = {hist, usr, lc1, sa1, lc0, sa0};
    end
  end

  // record
  trace_t      rec_now;
  trace_t      rec_d;
  trace_t      rec_q;
  logic        exc_q;
  logic [31:0] vector_pc_q;

  // memop records wait for the store of their write pass
  trace_t [MaxThreads-1:0] held_q;
  logic   [MaxThreads-1:0] held_valid_q;

  always_comb begin
    rec_now = '0;
    rec_now.valid = commit_i || exc_i;
    rec_now.tid = tid_i;
    rec_now.pc = pc_i;
    rec_now.next_pc = next_pc_i;
    rec_now.exc = exc_i;
    rec_now.cause = cause_i;
    rec_now.gpr = rf_trace_i.gpr;
    rec_now.pred_en = rf_trace_i.pred_en;
    rec_now.pred = rf_trace_i.pred;
    rec_now.cr = packed_cr;
    rec_now.st = st_i;
  end

  always_comb begin
    rec_d = rec_now;
    if (commit_i && hold_i) begin
      rec_d.valid = 1'b0;
    end
    if (release_i) begin
      rec_d = held_q[tid_i];
      rec_d.valid = held_valid_q[tid_i];
      rec_d.st = st_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_valid_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (commit_i && hold_i && tid_i == tid_t'(t)) begin
          held_q[t] <= rec_now;
          held_valid_q[t] <= 1'b1;
        end else if (release_i && tid_i == tid_t'(t)) begin
          held_valid_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
      exc_q <= 1'b0;
      vector_pc_q <= '0;
    end else begin
      rec_q <= rec_d;
      exc_q <= exc_i;
      vector_pc_q <= vector_pc_i;
    end
  end

  // The outcome arrives late in W, so the writes and the next address of a
  // faulting packet are chosen after the register.
  always_comb begin
    trace_o = rec_q;
    if (exc_q) begin
      trace_o.next_pc = vector_pc_q;
      for (int i = 0; i < TraceGprs; i++) begin
        trace_o.gpr[i].en = 1'b0;
      end
      trace_o.pred_en = '0;
      for (int i = 0; i < TraceCrs; i++) begin
        trace_o.cr[i].en = 1'b0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        trace_o.st[p].en = 1'b0;
      end
    end
  end

  `EEL_ASSERT(OneOutcome, !(commit_i && exc_i))
  `EEL_ASSERT(ReleaseAlone, !(release_i && (commit_i || exc_i)))
  `EEL_ASSERT(HoldOnePerThread, !(commit_i && hold_i && held_valid_q[tid_i]))
  `EEL_ASSERT(CrFits, !(commit_i && cr_en_i && (loop_wr_i[0] || loop_wr_i[2])))

endmodule
