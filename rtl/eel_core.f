+incdir+.
eel_pkg.sv
// fetch
eel_fetch.sv
// sched
eel_sched.sv
// regfile
eel_regfile.sv
// xu
eel_xu.sv
// du
eel_du.sv
// flow
eel_flow.sv
// ctl
eel_ctl.sv
eel_core.sv
