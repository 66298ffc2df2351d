# The clock tree exists from here on and the skew inside the unit is timed,
# so paths inside the unit keep the jitter alone. A path through a port goes
# on to another unit whose tree was built apart, and keeps the skew
# allowance that its budget was cut with: the port delays move by the
# dropped terms, so the unit's share of every such path is what it was
# before the tree.
set sdc [open [file join $::env(EEL_SYN) constraint.sdc]]
set text [read $sdc]
close $sdc
foreach name {clk_jitter clk_skew_setup clk_skew_hold} {
  if {![regexp -line "^set $name (\[0-9.\]+)\$" $text -> value]} {
    error "no $name in constraint.sdc"
  }
  set $name $value
}
set_clock_uncertainty -setup $clk_jitter [get_clocks clk]
set_clock_uncertainty -hold 0 [get_clocks clk]
puts "post_cts: clock uncertainty $clk_jitter ps for setup and 0 ps for hold"

set_propagated_clock [all_clocks]
source [file join $::env(EEL_SYN) unit_budget.tcl]
source [file join $::env(EEL_SYN) budgets.tcl]
set unit [dict get $budgets [current_design]]
set reference [budget_reference_pin]
budget_port_delays [dict get $unit delays] [list -reference_pin $reference] \
  $clk_skew_setup $clk_skew_hold 0 {} {}
puts "post_cts: port delays moved by $clk_skew_setup ps later and $clk_skew_hold ps earlier"

# pass-through limits with the insertion delay of the reference flop
set latency_max 0.0
set latency_min 0.0
# the clock port that a unit without flops refers to has no insertion delay
if {[llength [all_registers]]} {
  set latency_max [get_property $reference arrival_max_rise]
  set latency_min [get_property $reference arrival_min_rise]
}
budget_limits $unit $latency_max $latency_min $clk_skew_setup $clk_skew_hold
puts [format "post_cts: pass-through limits raised by %.1f ps for setup and %.1f ps for hold" \
  [expr {$latency_max + $clk_skew_setup}] [expr {$latency_min - $clk_skew_hold}]]
