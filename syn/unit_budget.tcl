# port bits given as a port name and its bit ranges, none for a scalar port
proc budget_ports {spec} {
  set ports {}
  foreach {name spans} $spec {
    if {[llength $spans] == 0} {
      lappend ports [get_ports $name]
    }
    foreach span $spans {
      lassign [split $span -] low high
      if {$high eq ""} {
        set high $low
      }
      for {set bit $low} {$bit <= $high} {incr bit} {
        lappend ports [get_ports "$name\[$bit\]"]
      }
    }
  }
  return $ports
}

# the clock pin that the port delays of a unit laid out alone refer to
proc budget_reference_pin {} {
  set clock_pins {}
  foreach pin [all_registers -clock_pins] {
    dict set clock_pins [get_full_name $pin] $pin
  }
  # A unit without flops (eel_bypass) builds no clock tree, so its ports refer
  # to the clock at its own clock port, which has no insertion delay.
  if {[dict size $clock_pins] == 0} {
    set port [get_ports -quiet clk_i]
    if {$port eq ""} {
      error "no flop and no clock port in [current_design] to refer the port delays to"
    }
    return $port
  }
  return [dict get $clock_pins [lindex [lsort [dict keys $clock_pins]] 0]]
}

# OpenSTA adds the clock latency of the reference pin to the arrival of a
# path that starts at an input, but a set_max_delay or set_min_delay takes
# no latency at the output. The pass-through limits are therefore raised by
# that latency, which is 0 while the clock is ideal.
proc budget_limits {unit latency_max latency_min} {
  foreach limit [dict get $unit limits] {
    lassign $limit late early from to
    set from [budget_ports $from]
    set to [budget_ports $to]
    set_max_delay [expr {$late + $latency_max}] -from $from -to $to
    set_min_delay [expr {$early + $latency_min}] -from $from -to $to
  }
}
