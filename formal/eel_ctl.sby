[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL eel_pkg.sv eel_ctl.sv eel_ctl_fv.sv --top eel_ctl_fv
prep -top eel_ctl_fv

[files]
rtl/eel_pkg.sv
rtl/eel_assert.svh
rtl/eel_ctl.sv
formal/eel_ctl_fv.sv
