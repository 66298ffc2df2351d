+incdir+.
eel_pkg.sv
// fetch
eel_decode_slot.sv
eel_predecode.sv
eel_decode.sv
eel_fetch_thread.sv
eel_fetch_issue.sv
eel_fetch.sv
// sched
eel_sched_issue.sv
eel_sched_thread.sv
eel_sched_irq.sv
eel_sched.sv
// regfile
eel_bypass.sv
eel_regfile.sv
// xu
eel_alu32.sv
eel_xu_simd.sv
eel_xu_mul.sv
eel_xu_reduce.sv
eel_xu_final.sv
eel_xu.sv
// du
eel_agu.sv
eel_du.sv
// flow
eel_flow_cond.sv
eel_flow_branch.sv
eel_flow_trace.sv
eel_flow_commit.sv
eel_flow.sv
// ctl
eel_ctl.sv
eel_core.sv
