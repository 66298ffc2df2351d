tb.vlt
../../rtl/eel_pkg.sv
tb_pkg.sv
tb_dmem.sv
tb_dmem_unit.sv
