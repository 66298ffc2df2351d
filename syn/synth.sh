#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/synth}")
# with --timing-only, the netlist already in the output folder is timed again
timing_only=${2:-}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
top=${EEL_TOP:-eel_core}
params=${EEL_PARAMS:-NUM_THREADS 4 NUM_GPRS 32}
flow_args=(-C "$flow_home" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/orfs"
  EEL_TOP="$top" EEL_PARAMS="$params")

# yosys abc hangs on a long TMPDIR
export TMPDIR=/tmp

mkdir -p "$out"
rm -f "$out"/sta_*.txt "$out"/sta_*.tsv "$out"/summary.txt

# synthesis
start=$(date +%s)
if [ "$timing_only" = --timing-only ]; then
  echo "synth: synthesis skipped, timing the netlist in $out/orfs"
elif ! make "${flow_args[@]}" synth >"$out/flow.log" 2>&1; then
  tail -n 40 "$out/flow.log"
  echo "synth: the flow failed, see $out/flow.log" >&2
  exit 1
else
  echo "synth: synthesis took $(($(date +%s) - start)) s"
fi

variant=$(make -s "${flow_args[@]}" print-FLOW_VARIANT | sed -n 's/^FLOW_VARIANT: //p')
results=$out/orfs/results/asap7/$top/$variant
reports=$out/orfs/reports/asap7/$top/$variant
logs=$out/orfs/logs/asap7/$top/$variant
wc_libs=$(make -s "${flow_args[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

cp "$reports/synth_stat.txt" "$out/synth_stat.txt"
cp "$reports/synth_check.txt" "$out/synth_check.txt"
cp "$logs/1_2_yosys.log" "$out/yosys.log"

# static timing at the slow corner
cat >"$out/sta.tcl" <<'TCL'
foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

set out $env(STA_OUT)

proc rsp_bits {low high} {
  set width [expr {[llength [get_ports dmem_rsp_i*]] / 2}]
  set ports {}
  for {set port 0} {$port < 2} {incr port} {
    for {set bit $low} {$bit <= $high} {incr bit} {
      lappend ports [get_ports "dmem_rsp_i\[[expr {$width * $port + $bit}]\]"]
    }
  }
  return $ports
}

proc write_paths {file paths} {
  set stream [open $file w]
  foreach path $paths {
    puts $stream [format "%s\t%s\t%.1f" \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] \
      [get_property $path slack]]
  }
  close $stream
}

# worst path into a named group of flops, reported in full
proc report_port_path {file from pattern} {
  set paths [find_timing_paths -from $from -path_delay max \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    if {[regexp $pattern [get_full_name $end]]} {
      # report_checks frees the path objects, so write the row first
      write_paths $file.tsv [list $path]
      report_checks -from $start -to $end -path_delay max \
        -fields {fanout cap slew} -digits 1 > $file
      return
    }
  }
  set stream [open $file w]
  puts $stream "no path found to $pattern"
  close $stream
}

# setup summary
report_worst_slack -max -digits 1 > $out/sta_summary.txt
report_wns -digits 1 >> $out/sta_summary.txt
report_tns -digits 1 >> $out/sta_summary.txt
check_setup -verbose >> $out/sta_summary.txt

# worst path of every endpoint
write_paths $out/sta_endpoints.tsv [find_timing_paths -path_delay max \
  -group_path_count 200000 -endpoint_path_count 1 -sort_by_slack]
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} \
  -digits 1 > $out/sta_worst.txt

# every unit port bit, with the timing of the pin that drives its net
proc write_boundary {file} {
  set stream [open $file w]
  foreach cell [get_cells *] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      set net [get_nets -of_objects $pin]
      set driver ""
      set kind none
      if {$net ne ""} {
        set connected [$net connected_pin_iterator]
        while {[$connected has_next]} {
          set other [$connected next]
          set name [get_full_name $other]
          set direction [get_property $other direction]
          if {[$other is_leaf] && $direction eq "output"} {
            set driver $other
            set kind [get_full_name [get_cells -of_objects $other]]
          } elseif {[string first / $name] < 0 && $direction eq "input"} {
            set driver $other
            set kind port
          } elseif {[string first / $name] < 0 && $direction eq "output"} {
            set output 1
          }
        }
        $connected finish
      }
      if {[info exists output]} {
        set kind "$kind core_output"
        unset output
      }
      set timing {- - - - -}
      if {$driver ne "" && $kind ne "port"} {
        set vertex [lindex [$driver vertices] 0]
        set late [sta::vertex_worst_arrival_path $vertex max]
        set early [sta::vertex_worst_arrival_path $vertex min]
        if {$late ne "" && $late ne "NULL" && $early ne "" && $early ne "NULL"} {
          # the input delay of a path that starts at a core input is kept apart
          set start [$late start_path]
          set external 0
          if {[string first / [get_full_name [$start pin]]] < 0} {
            set external [expr {[$start arrival] * 1e12}]
          }
          set timing [list [expr {[$late arrival] * 1e12}] [get_property $driver slack_max] \
                        [expr {[$early arrival] * 1e12}] [get_property $driver slack_min] $external]
        }
      }
      set driver_name [expr {$driver eq "" ? "-" : [get_full_name $driver]}]
      puts $stream [join [concat [list [get_full_name $pin] [get_property $pin direction] \
                                   $driver_name $kind] $timing] "\t"]
    }
  }
  close $stream
}

# port paths of the full core
if {$env(STA_TOP) eq "eel_core"} {
  report_port_path $out/sta_port_load.txt [rsp_bits 0 63] {u_regfile/.*opnd_o}
  report_port_path $out/sta_port_retry.txt [rsp_bits 64 65] {u_regfile/.*value_q}
  report_port_path $out/sta_port_replay.txt [rsp_bits 64 65] {u_du/(done|kept)_q}

  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_full_name $port] ne "rst_ni"} {
      lappend data_inputs $port
    }
  }
  write_paths $out/sta_port_through.tsv [find_timing_paths -from $data_inputs -to [all_outputs] \
    -path_delay max -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]

  # the unit budgets come from the cycle paths alone
  unset_path_exceptions -setup -from $data_inputs -to [all_outputs]
  report_worst_slack -max -digits 1 > $out/sta_cycle.txt
  report_tns -digits 1 >> $out/sta_cycle.txt
  write_boundary $out/sta_boundary.tsv
}
TCL

STA_TOP="$top" STA_LIBS="$wc_libs" STA_NETLIST="$results/1_2_yosys.v" STA_SDC="$root/syn/constraint.sdc" \
  STA_OUT="$out" sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1 || {
  tail -n 20 "$out/sta.log"
  echo "synth: static timing failed, see $out/sta.log" >&2
  exit 1
}
echo "synth: synthesis and timing took $(($(date +%s) - start)) s"

python3 "$root/syn/report.py" "$out" "$top" | tee "$out/summary.txt"
exit "${PIPESTATUS[0]}"
