`verilator_config

// package constants are shared by the units and the testbench, and not every build uses each one
lint_off -rule UNUSEDPARAM -file "*eel_pkg.sv"

// assertions sample rst_ni synchronously in their disable condition, the logic uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
