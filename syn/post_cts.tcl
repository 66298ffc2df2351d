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
