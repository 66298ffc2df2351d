`verilator_config

// the models are behavioural and update their state with blocking
// assignments inside clocked processes
lint_off -rule BLKSEQ -file "*dv/tb/*"

// whole port structs are passed into functions that read only some fields
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// the checks sample reset on the clock to test the quiet-during-reset rule
lint_off -rule SYNCASYNCNET -file "*dv/tb/*"

// package constants are shared, and a testbench top uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/eel_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/tb/tb_pkg.sv"
