+incdir+.
tb.vlt
tb_pkg.sv
tb_imem.sv
tb_dmem.sv
tb_axi_master.sv
tb_trace_mon.sv
tb_irq_gen.sv
tb_port_checks.sv
tb_eel_core.sv
tb_main.cpp
tb_dpi.cpp
