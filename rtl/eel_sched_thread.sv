`include "eel_assert.svh"

module eel_sched_thread
  import eel_pkg::*;
#(
  parameter int unsigned NUM_THREADS = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // the registered decision on the packet that left W in the last cycle
  /* verilator lint_off UNUSEDSIGNAL */
  input wdec_t                 wdec_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                  dec_first_i,
  input logic                  wake_dec_i,
  input logic [MaxThreads-1:0] wake_i,
  input logic [MaxThreads-1:0] in_flight_i,
  input logic [MaxThreads-1:0] grant_i,

  input run_ctl_t                  run_ctl_i,
  input irq_req_t [MaxThreads-1:0] irq_req_i,
  input logic     [MaxThreads-1:0] irq_ie_i,
  input logic                      marker_slot_i,
  input tid_t                      marker_tid_i,

  output thread_state_e [MaxThreads-1:0] state_o,
  output logic          [MaxThreads-1:0] halt_o,
  output logic          [MaxThreads-1:0] step_o,
  output logic          [MaxThreads-1:0] woken_o,
  output logic          [MaxThreads-1:0] replay_o,
  output logic          [MaxThreads-1:0] fetch_en_o,
  output kill_t                          abandon_o
);

  typedef logic [MaxThreads-1:0] thread_vec_t;

  thread_state_e [MaxThreads-1:0] state_q;
  thread_state_e [MaxThreads-1:0] state_d;
  thread_vec_t                    exists;
  thread_vec_t                    halt_q;
  thread_vec_t                    halt_d;
  thread_vec_t                    step_q;
  thread_vec_t                    step_d;
  thread_vec_t                    woken_q;
  thread_vec_t                    woken_d;
  thread_vec_t                    replay_q;
  thread_vec_t                    replay_d;
  thread_vec_t                    abandon_req;
  thread_vec_t                    irq_abandon;
  logic                           abandon_valid;
  tid_t                           abandon_tid;

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      exists[t] = t < NUM_THREADS;
    end
  end

  // abandon one parked thread per cycle
  always_comb begin
    abandon_valid = 1'b0;
    abandon_tid   = '0;
    for (int t = 0; t < MaxThreads; t++) begin
      abandon_req[t] = exists[t] && state_q[t] == TS_PARKED && halt_q[t];
      if (abandon_req[t] && !abandon_valid) begin
        abandon_valid = 1'b1;
        abandon_tid   = tid_t'(t);
      end
    end

    // an interrupt abandons a parked packet, or a woken one not yet replayed
    irq_abandon = '0;
    if (marker_slot_i && replay_q[marker_tid_i]) begin
      abandon_valid = 1'b1;
      abandon_tid   = marker_tid_i;
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (irq_abandon == '0 && exists[t] && state_q[t] == TS_PARKED &&
            !halt_q[t] && !step_q[t] && irq_req_i[t].valid && irq_ie_i[t]) begin
          irq_abandon[t] = 1'b1;
          abandon_valid  = 1'b1;
          abandon_tid    = tid_t'(t);
        end
      end
    end
  end

  assign abandon_o.valid = abandon_valid;
  assign abandon_o.tid   = abandon_tid;

  // thread states
  // The decision names the packet one cycle after its W, so in_flight_i
  // still counts that packet until its outcome is seen here.
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      logic decided;
      logic first_pass;

      decided    = wdec_i.valid && wdec_i.tid == tid_t'(t);
      first_pass = decided && dec_first_i && wdec_i.commit;
      state_d[t] = state_q[t];
      halt_d[t]  = halt_q[t];
      step_d[t]  = step_q[t];
      woken_d[t] = 1'b0;

      if (run_ctl_i.halt[t] && state_q[t] != TS_HALTED) begin
        halt_d[t] = 1'b1;
      end

      unique case (state_q[t])
        TS_HALTED: begin
          if (run_ctl_i.start[t]) begin
            state_d[t] = TS_RUNNING;
          end else if (run_ctl_i.step[t]) begin
            state_d[t] = TS_RUNNING;
            step_d[t]  = 1'b1;
          end
        end

        TS_RUNNING: begin
          if (decided && wdec_i.park) begin
            state_d[t] = TS_PARKED;
            woken_d[t] = wake_dec_i || wake_i[t];
          end else if (decided && step_q[t] && (wdec_i.commit || wdec_i.exc) && !first_pass) begin
            state_d[t] = TS_HALTED;
          end else if (decided && wdec_i.commit && wdec_i.is_wait && !first_pass) begin
            state_d[t] = TS_WAITING;
          end else if (halt_q[t] && !in_flight_i[t]) begin
            state_d[t] = TS_HALTED;
          end
        end

        TS_WAITING: begin
          if (halt_q[t]) begin
            state_d[t] = TS_HALTED;
          end else if (run_ctl_i.resume[t] || irq_req_i[t].valid) begin
            state_d[t] = TS_RUNNING;
          end
        end

        TS_PARKED: begin
          if (halt_q[t]) begin
            if (abandon_valid && abandon_tid == tid_t'(t)) begin
              state_d[t] = TS_HALTED;
            end
          end else if (irq_abandon[t] || woken_q[t] || wake_i[t]) begin
            state_d[t] = TS_RUNNING;
          end
        end
      endcase

      replay_d[t] = replay_q[t];
      if (state_q[t] == TS_PARKED && state_d[t] == TS_RUNNING && !irq_abandon[t]) begin
        replay_d[t] = 1'b1;
      end
      if (grant_i[t] || state_d[t] != TS_RUNNING ||
          (marker_slot_i && marker_tid_i == tid_t'(t))) begin
        replay_d[t] = 1'b0;
      end

      if (state_d[t] == TS_HALTED) begin
        halt_d[t] = 1'b0;
        step_d[t] = 1'b0;
      end

      if (!exists[t]) begin
        state_d[t] = TS_HALTED;
        halt_d[t]  = 1'b0;
        step_d[t]  = 1'b0;
        woken_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxThreads; t++) begin
        state_q[t] <= TS_HALTED;
      end
      halt_q   <= '0;
      step_q   <= '0;
      woken_q  <= '0;
      replay_q <= '0;
    end else begin
      state_q  <= state_d;
      halt_q   <= halt_d;
      step_q   <= step_d;
      woken_q  <= woken_d;
      replay_q <= replay_d;
    end
  end

  always_comb begin
    for (int t = 0; t < MaxThreads; t++) begin
      fetch_en_o[t] = exists[t] &&
                      (state_q[t] != TS_HALTED || run_ctl_i.start[t] || run_ctl_i.step[t]);
    end
  end

  assign state_o  = state_q;
  assign halt_o   = halt_q;
  assign step_o   = step_q;
  assign woken_o  = woken_q;
  assign replay_o = replay_q;

`ifndef SYNTHESIS
  for (genvar t = 0; t < MaxThreads; t++) begin : g_thread_checks
    `EEL_ASSERT(AbsentHalted, exists[t] || state_q[t] == TS_HALTED)
    `EEL_ASSERT(ParkFromRunning, !(state_q[t] != TS_PARKED && state_d[t] == TS_PARKED) ||
                                 state_q[t] == TS_RUNNING)
  end

  `EEL_ASSERT(AbandonParked, !abandon_o.valid || state_q[abandon_o.tid] == TS_PARKED ||
                             (marker_slot_i && marker_tid_i == abandon_o.tid &&
                              replay_q[marker_tid_i]))
`endif

endmodule
