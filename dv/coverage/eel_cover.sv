`include "eel_assert.svh"

module eel_cover
  import eel_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  // observers look at a few fields of whole structs
  /* verilator lint_off UNUSEDSIGNAL */
  input pkt_t                         r_pkt_i,
  input pipe_t                        pipe_i,
  input wdec_t                        wdec_i,
  input dstat_t    [NumPorts-1:0]     dstat_w_i,
  input dmem_req_t [NumPorts-1:0]     dmem_req_i,
  input dmem_rsp_t [NumPorts-1:0]     dmem_rsp_i,
  input logic      [MaxThreads-1:0]   dmem_wake_i,
  input trace_t                       trace_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [31:0] TcmEnd = 32'h0004_0000;
  localparam int unsigned RspDelay = 2;

  // addressing modes of issued memory micro-ops
  logic [5:0] mode_seen;

  always_comb begin
    mode_seen = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (pipe_i[StR].valid && r_pkt_i.uop[SlotD0+p].cls == UC_MEM) begin
        mode_seen[r_pkt_i.uop[SlotD0+p].mem.mode] = 1'b1;
      end
    end
  end

  `EEL_COVER(ModeImm, mode_seen[AM_IMM])
  `EEL_COVER(ModePostIncImm, mode_seen[AM_POSTI])
  `EEL_COVER(ModeRegIndex, mode_seen[AM_REG])
  `EEL_COVER(ModePostIncM, mode_seen[AM_POSTM])
  `EEL_COVER(ModeCircular, mode_seen[AM_CIRC])
  `EEL_COVER(ModeBitReverse, mode_seen[AM_BREV])

  // hardware loop back edges
  `EEL_COVER(LoopBack0, pipe_i[StR].valid && r_pkt_i.header.loop_back[0])
  `EEL_COVER(LoopBack1, pipe_i[StR].valid && r_pkt_i.header.loop_back[1])

  // exception causes
  logic w_exc;

  assign w_exc = wdec_i.valid && wdec_i.exc;

  `EEL_COVER(ExcFetchError, w_exc && wdec_i.cause == CauseFetchErr)
  `EEL_COVER(ExcIllegal, w_exc && wdec_i.cause == CauseIllegal)
  `EEL_COVER(ExcTrap, w_exc && wdec_i.cause[7:0] == CauseTrap[7:0])
  `EEL_COVER(ExcMisaligned, w_exc && wdec_i.cause == CauseMisalign)
  `EEL_COVER(ExcDataError, w_exc && wdec_i.cause == CauseDataErr)
  `EEL_COVER(InterruptEntry, trace_i.valid && trace_i.exc && trace_i.cause[7])

  // port outcomes of the packet in W
  logic [NumPorts-1:0] w_ok;
  logic [NumPorts-1:0] w_retry;
  logic [NumPorts-1:0] w_error;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      w_ok[p]    = dstat_w_i[p].active && dstat_w_i[p].code == RSP_OK;
      w_retry[p] = dstat_w_i[p].active && dstat_w_i[p].code == RSP_RETRY;
      w_error[p] = dstat_w_i[p].active && dstat_w_i[p].code == RSP_ERROR;
    end
  end

  // An access answered OK beside a RETRY can only be a read, because a write
  // next to a RETRY is itself answered RETRY, so this is a kept load.
  logic park_kept;

  assign park_kept = wdec_i.valid && wdec_i.park && ((w_ok[0] && w_retry[1]) ||
                                                     (w_ok[1] && w_retry[0]));

  `EEL_COVER(ParkKeptLoad, park_kept)
  `EEL_COVER(ParkEarlyWake, wdec_i.valid && wdec_i.park && dmem_wake_i[wdec_i.tid])
  `EEL_COVER(ErrorBeatsRetry, w_exc && wdec_i.cause == CauseDataErr &&
                              ((w_error[0] && w_retry[1]) || (w_error[1] && w_retry[0])))

  // replay of a packet that parked with a kept load
  logic [MaxThreads-1:0]       kept_q;
  logic [MaxThreads-1:0][31:0] kept_pc_q;
  logic                        replay_commit;

  assign replay_commit = wdec_i.valid && wdec_i.commit && kept_q[wdec_i.tid] &&
                         kept_pc_q[wdec_i.tid] == wdec_i.pc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q    <= '0;
      kept_pc_q <= '0;
    end else if (park_kept) begin
      kept_q[wdec_i.tid]    <= 1'b1;
      kept_pc_q[wdec_i.tid] <= wdec_i.pc;
    end else if (wdec_i.valid && (wdec_i.commit || wdec_i.exc)) begin
      kept_q[wdec_i.tid] <= 1'b0;
    end
  end

  `EEL_COVER(ReplayKeptLoad, replay_commit)

  // bank outcomes of a request pair, compared with the answer two cycles later
  logic pair_reads;
  logic pair_mixed;
  logic pair_tcm;
  logic same_bank;
  logic same_row;
  logic merge_req;
  logic clash_read_req;
  logic [NumPorts-1:0] clash_write_req;
  logic [RspDelay-1:0] merge_q;
  logic [RspDelay-1:0] clash_read_q;
  logic [RspDelay-1:0][NumPorts-1:0] clash_write_q;

  always_comb begin
    pair_reads = dmem_req_i[0].valid && dmem_req_i[1].valid &&
                 !dmem_req_i[0].we && !dmem_req_i[1].we;
    pair_mixed = dmem_req_i[0].valid && dmem_req_i[1].valid &&
                 dmem_req_i[0].we != dmem_req_i[1].we;
    pair_tcm = dmem_req_i[0].addr < TcmEnd && dmem_req_i[1].addr < TcmEnd;
    same_bank = dmem_req_i[0].addr[5:3] == dmem_req_i[1].addr[5:3];
    same_row = dmem_req_i[0].addr[17:6] == dmem_req_i[1].addr[17:6];
    merge_req = pair_reads && pair_tcm && same_bank && same_row;
    clash_read_req = pair_reads && pair_tcm && same_bank && !same_row;
    for (int p = 0; p < NumPorts; p++) begin
      clash_write_req[p] = pair_mixed && pair_tcm && same_bank && dmem_req_i[p].we;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q       <= '0;
      clash_read_q  <= '0;
      clash_write_q <= '0;
    end else begin
      merge_q       <= {merge_q[RspDelay-2:0], merge_req};
      clash_read_q  <= {clash_read_q[RspDelay-2:0], clash_read_req};
      clash_write_q <= {clash_write_q[RspDelay-2:0], clash_write_req};
    end
  end

  logic [NumPorts-1:0] rsp_ok;
  logic [NumPorts-1:0] rsp_retry;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rsp_ok[p]    = dmem_rsp_i[p].valid && dmem_rsp_i[p].code == RSP_OK;
      rsp_retry[p] = dmem_rsp_i[p].valid && dmem_rsp_i[p].code == RSP_RETRY;
    end
  end

  `EEL_COVER(SameRowMerge, merge_q[RspDelay-1] && rsp_ok[0] && rsp_ok[1])
  `EEL_COVER(BankConflictReads, clash_read_q[RspDelay-1] && rsp_ok[0] && rsp_retry[1])
  `EEL_COVER(BankConflictWrite, (clash_write_q[RspDelay-1][0] && rsp_retry[0] && rsp_ok[1]) ||
                                (clash_write_q[RspDelay-1][1] && rsp_retry[1] && rsp_ok[0]))

  // memop lock and unlock
  logic lock_req;
  logic unlock_req;

  always_comb begin
    lock_req   = 1'b0;
    unlock_req = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      lock_req   |= dmem_req_i[p].valid && dmem_req_i[p].lock;
      unlock_req |= dmem_req_i[p].valid && dmem_req_i[p].unlock;
    end
  end

  `EEL_COVER(MemopLockRead, lock_req)
  `EEL_COVER(MemopWriteUnlock, unlock_req)

endmodule

bind eel_core eel_cover u_cover (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .r_pkt_i(r_pkt),
  .pipe_i(pipe),
  .wdec_i(wdec),
  .dstat_w_i(dstat_w),
  .dmem_req_i(dmem_req_o),
  .dmem_rsp_i(dmem_rsp_i),
  .dmem_wake_i(dmem_wake_i),
  .trace_i(trace_o)
);
