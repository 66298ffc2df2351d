# The clock tree exists from here on and its skew is timed, so the skew
# estimate of the constraints is dropped and setup keeps the jitter alone.
set sdc [open [file join $::env(EEL_SYN) constraint.sdc]]
set text [read $sdc]
close $sdc
if {![regexp -line {^set clk_jitter ([0-9.]+)$} $text -> jitter]} {
  error "no clock jitter in constraint.sdc"
}
set_clock_uncertainty -setup $jitter [get_clocks clk]
set_clock_uncertainty -hold 0 [get_clocks clk]
puts "post_cts: clock uncertainty $jitter ps for setup and 0 ps for hold"

# pass-through limits with the insertion delay of the reference flop
set_propagated_clock [all_clocks]
source [file join $::env(EEL_SYN) unit_budget.tcl]
source [file join $::env(EEL_SYN) budgets.tcl]
set reference [budget_reference_pin]
set latency_max 0.0
set latency_min 0.0
# the clock port that a unit without flops refers to has no insertion delay
if {[llength [all_registers]]} {
  set latency_max [get_property $reference arrival_max_rise]
  set latency_min [get_property $reference arrival_min_rise]
}
budget_limits [dict get $budgets [current_design]] $latency_max $latency_min
puts [format "post_cts: pass-through limits raised by %.1f ps for setup and %.1f ps for hold" \
  $latency_max $latency_min]
