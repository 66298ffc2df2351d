set clk_period 2500
set input_max [expr {0.40 * $clk_period}]
set input_min 0
set output_max [expr {0.40 * $clk_period}]
set output_min 0

create_clock -name clk -period $clk_period [get_ports clk_i]

# inputs
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]

# Reset is asserted asynchronously and reaches only the clear pins of the
# flops, so it is not timed until the reset tree is built after placement.
set_false_path -from [get_ports rst_ni]

# outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
