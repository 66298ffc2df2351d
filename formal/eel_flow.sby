[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL eel_pkg.sv eel_flow_cond.sv eel_flow_branch.sv eel_flow_trace.sv eel_flow_commit.sv eel_flow.sv eel_flow_fv.sv --top eel_flow_fv
prep -top eel_flow_fv

[files]
rtl/eel_pkg.sv
rtl/eel_assert.svh
rtl/eel_flow_cond.sv
rtl/eel_flow_branch.sv
rtl/eel_flow_trace.sv
rtl/eel_flow_commit.sv
rtl/eel_flow.sv
formal/eel_flow_fv.sv
