foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
set module [regsub -all {[^A-Za-z0-9_]} [string map {\\ {}} $env(STA_MODULE)] _]
link_design $module
set unit_file [regsub -all {[^A-Za-z0-9_]} $env(STA_INSTANCE) _]
set unit_out $env(STA_OUT)

proc is_port {object} {
  return [expr {[string first / [get_full_name $object]] < 0}]
}

if {$env(STA_MODE) eq "pairs"} {
  create_clock -name clk -period 2500 [get_ports clk_i]
  set_input_delay 0 -clock clk [all_inputs -no_clocks]
  set_output_delay 0 -clock clk [all_outputs]

  # input bits that reach each output bit through logic alone
  set reach {}
  set ports {}
  foreach output [all_outputs] {
    foreach start [get_fanin -to $output -startpoints_only -flat] {
      if {[is_port $start] && [get_property $start direction] eq "input"
          && [get_full_name $start] ni {clk_i rst_ni}} {
        dict lappend reach [get_full_name $start] $output
        dict set ports [get_full_name $start] $start
      }
    }
  }

  # longest and shortest path of every pair, with no input delay or load
  set stream [open $unit_out/$unit_file.tsv w]
  dict for {input outputs} $reach {
    set timed {}
    foreach delay {max min} {
      foreach end [find_timing_paths -from [dict get $ports $input] -to $outputs \
                     -path_delay $delay -group_path_count 1000000 -endpoint_path_count 1] {
        set output [get_full_name [get_property $end endpoint]]
        dict set timed $output $delay [expr {[sta::PathEnd_data_arrival_time $end] * 1e12}]
      }
    }
    foreach output $outputs {
      set output [get_full_name $output]
      set row [list $input $output]
      foreach delay {max min} {
        if {[dict exists $timed $output $delay]} {
          lappend row [dict get $timed $output $delay]
        } else {
          lappend row -
        }
      }
      puts $stream [join $row "\t"]
    }
  }
  close $stream
} else {
  # the unit alone with its own budgets
  set ::env(EEL_UNIT) [lindex [split $env(STA_MODULE) $] 0]
  read_sdc $env(STA_SDC)
  set stream [open $unit_out/$unit_file.txt w]
  foreach delay {max min} {
    set ends [find_timing_paths -path_delay $delay -group_path_count 1000000 -endpoint_path_count 1 \
                -sort_by_slack]
    set failing 0
    foreach end $ends {
      if {[get_property $end slack] < 0} {
        incr failing
      }
    }
    if {[llength $ends] == 0} {
      puts $stream "$delay none"
      continue
    }
    set worst [lindex $ends 0]
    puts $stream [join [list $delay [get_property $worst slack] $failing [llength $ends] \
                          [get_full_name [get_property $worst startpoint]] \
                          [get_full_name [get_property $worst endpoint]]] "\t"]
  }
  close $stream
  report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
    > $unit_out/$unit_file.rpt
  report_checks -path_delay min -group_path_count 5 -fields {fanout cap slew} -digits 1 \
    >> $unit_out/$unit_file.rpt
}
