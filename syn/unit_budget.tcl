# The budget of a port is one pair (maximum, minimum) in ps, or a pair per
# bit in bit order after the word bits.
proc port_budget {table port} {
  set full [get_full_name $port]
  set index 0
  regexp {\[([0-9]+)\]$} $full -> index
  set value [dict get $table [regsub {\[[0-9]+\]$} $full {}]]
  if {[lindex $value 0] eq "bits"} {
    return [lindex $value 1 $index]
  }
  return $value
}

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

# The port delays of a unit from its table, moved later by shift_max and
# earlier by shift_min. A port missing from the table is an error unless
# fallback is set, in which case it gets the core's delays.
proc budget_port_delays {table io_ref shift_max shift_min fallback core_in core_out} {
  foreach direction {input output} {
    if {$direction eq "input"} {
      set ports [all_inputs -no_clocks]
      set core $core_in
    } else {
      set ports [all_outputs]
      set core $core_out
    }
    foreach port $ports {
      set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
      if {[dict exists $table $name]} {
        lassign [port_budget $table $port] delay_max delay_min
      } elseif {$fallback} {
        puts "Warning: no budget for $direction $name of [current_design], using the core's"
        lassign $core delay_max delay_min
      } else {
        error "no budget for $direction $name of [current_design]"
      }
      set_${direction}_delay -clock clk -max [expr {$delay_max + $shift_max}] {*}$io_ref $port
      set_${direction}_delay -clock clk -min [expr {$delay_min - $shift_min}] {*}$io_ref $port
    }
  }
}

# OpenSTA adds the clock latency of the reference pin to the arrival of a
# path that starts at an input, but a set_max_delay or set_min_delay takes
# no latency at the output. The pass-through limits are therefore raised by
# that latency, which is 0 while the clock is ideal, and moved with the port
# delays by shift_max and shift_min.
proc budget_limits {unit latency_max latency_min shift_max shift_min} {
  foreach limit [dict get $unit limits] {
    lassign $limit late early from to
    set from [budget_ports $from]
    set to [budget_ports $to]
    set_max_delay [expr {$late + $latency_max + $shift_max}] -from $from -to $to
    set_min_delay [expr {$early + $latency_min - $shift_min}] -from $from -to $to
  }
}
