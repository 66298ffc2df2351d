[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL eel_pkg.sv eel_bypass.sv eel_regfile.sv eel_regfile_fv.sv --top eel_regfile_fv
prep -top eel_regfile_fv

[files]
rtl/eel_pkg.sv
rtl/eel_assert.svh
rtl/eel_bypass.sv
rtl/eel_regfile.sv
formal/eel_regfile_fv.sv
