[tasks]
resv
scoreboard

[options]
mode prove
resv: depth 12
scoreboard: depth 8

[engines]
resv: smtbmc yices
scoreboard: abc pdr

[script]
resv: read_slang -D SYNTHESIS -D FORMAL -D PROOF_RESV eel_pkg.sv eel_sched_issue.sv eel_sched_thread.sv eel_sched_irq.sv eel_sched.sv eel_sched_fv.sv --top eel_sched_fv
scoreboard: read_slang -D SYNTHESIS -D FORMAL -D PROOF_SCOREBOARD eel_pkg.sv eel_sched_issue.sv eel_sched_thread.sv eel_sched_irq.sv eel_sched.sv eel_sched_fv.sv --top eel_sched_fv
prep -top eel_sched_fv

[files]
rtl/eel_pkg.sv
rtl/eel_assert.svh
rtl/eel_sched_issue.sv
rtl/eel_sched_thread.sv
rtl/eel_sched_irq.sv
rtl/eel_sched.sv
formal/eel_sched_fv.sv
