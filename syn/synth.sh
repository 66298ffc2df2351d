#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/synth}")
# --timing-only times the netlist already in the output folder again, and
# --check-budgets times every budgeted unit of that netlist alone
option=${2:-}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
top=${EEL_TOP:-eel_core}
params=${EEL_PARAMS:-NUM_THREADS 4 NUM_GPRS 32}
flow_args=(-C "$flow_home" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/orfs"
  EEL_TOP="$top" EEL_PARAMS="$params")

# yosys abc hangs on a long TMPDIR
export TMPDIR=/tmp

mkdir -p "$out"

variant() {
  make -s "${flow_args[@]}" print-FLOW_VARIANT | sed -n 's/^FLOW_VARIANT: //p'
}
wc_libs() {
  make -s "${flow_args[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'
}

# Each unit is linked alone from a copy of the hierarchical netlist, because
# OpenSTA cannot link a module whose name is an escaped identifier.
unit_netlist() {
  python3 "$root/syn/unit_netlist.py" "$1" "$out/units.v"
}

# run units.tcl for every top-level instance, two at a time, fetch first
run_units() {
  local mode=$1
  local failed=0
  local instance module
  mkdir -p "$out/$mode"
  rm -f "$out/$mode"/*
  while IFS=$'\t' read -r instance module; do
    if [ -n "$(jobs -rp | sed -n 2p)" ]; then
      wait -n || failed=1
    fi
    STA_MODE=$mode STA_LIBS="$(wc_libs)" STA_NETLIST="$out/units.v" STA_INSTANCE="$instance" \
      STA_MODULE="$module" STA_SDC="$root/syn/constraint.sdc" STA_OUT="$out/$mode" \
      sta -no_init -no_splash -exit "$root/syn/units.tcl" \
      >"$out/$mode/${instance//[^A-Za-z0-9_]/_}.log" 2>&1 &
  done < <(sort -t $'\t' -k1,1 "$out/sta_units.tsv" | awk -F'\t' '$1 == "u_fetch"' ;
           sort -t $'\t' -k1,1 "$out/sta_units.tsv" | awk -F'\t' '$1 != "u_fetch"' ;
           cat "$out/sta_nested.tsv")
  while [ -n "$(jobs -rp)" ]; do
    wait -n || failed=1
  done
  return $failed
}

if [ "$option" = --check-budgets ]; then
  if [ "$top" != eel_core ] || [ ! -s "$out/sta_units.tsv" ] || [ ! -s "$out/sta_nested.tsv" ]; then
    echo "synth: --check-budgets needs the full-core timing in $out" >&2
    exit 1
  fi
  unit_netlist "$out/orfs/results/asap7/$top/$(variant)/1_2_yosys.v"
  if ! run_units check; then
    echo "synth: a unit timing run failed, see $out/check" >&2
    exit 1
  fi
  python3 "$root/syn/budget.py" "$out" --timed "$out/check"
  exit $?
fi

rm -f "$out"/sta_*.txt "$out"/sta_*.tsv "$out"/summary.txt

# The flow does not see a change of the top or its parameters and would keep
# the netlist of the last run, so the folder of a run with others is cleared.
stamp="$top $params"
if [ "$option" != --timing-only ] && [ "$(cat "$out/params.txt" 2>/dev/null)" != "$stamp" ]; then
  rm -rf "$out/orfs"
fi

# synthesis
start=$(date +%s)
if [ "$option" = --timing-only ]; then
  echo "synth: synthesis skipped, timing the netlist in $out/orfs"
elif ! make "${flow_args[@]}" synth >"$out/flow.log" 2>&1; then
  tail -n 40 "$out/flow.log"
  echo "synth: the flow failed, see $out/flow.log" >&2
  exit 1
else
  echo "$stamp" >"$out/params.txt"
  echo "synth: synthesis took $(($(date +%s) - start)) s"
fi

variant=$(variant)
results=$out/orfs/results/asap7/$top/$variant
reports=$out/orfs/reports/asap7/$top/$variant
logs=$out/orfs/logs/asap7/$top/$variant
wc_libs=$(wc_libs)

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

# the top-level instances
proc unit_names {} {
  set units {}
  foreach cell [get_cells *] {
    if {[get_property $cell is_hierarchical]} {
      dict set units [get_full_name $cell] [get_property $cell ref_name]
    }
  }
  return $units
}

proc unit_of {units pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return port
  }
  set head [string range $name 0 [expr {$slash - 1}]]
  return [expr {[dict exists $units $head] ? $head : "top"}]
}

# units in the order a path visits them, glue cells of the top and core ports left out
proc path_units {units pins} {
  set visited {}
  foreach pin $pins {
    set unit [unit_of $units $pin]
    if {$unit ne "port" && $unit ne "top" && $unit ne [lindex $visited end]} {
      lappend visited $unit
    }
  }
  return $visited
}

proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Latest arrival and earliest required time of a pin over both transitions,
# so that the slack holds for the arrival and the rest of the path together.
# The same for hold with the earliest arrival.
proc pin_timing {pin} {
  set late -1e30
  set required 1e30
  set early 1e30
  set needed -1e30
  foreach rf {rise fall} {
    set arrival [get_property $pin arrival_max_$rf]
    set slack [get_property $pin slack_max_$rf]
    if {[finite $arrival] && [finite $slack]} {
      set late [expr {max($late, $arrival)}]
      set required [expr {min($required, $arrival + $slack)}]
    }
    set arrival [get_property $pin arrival_min_$rf]
    set slack [get_property $pin slack_min_$rf]
    if {[finite $arrival] && [finite $slack]} {
      set early [expr {min($early, $arrival)}]
      set needed [expr {max($needed, $arrival - $slack)}]
    }
  }
  if {$late < -1e29 || $early > 1e29} {
    return {}
  }
  return [list $late [expr {$required - $late}] $early [expr {$early - $needed}]]
}

# Units laid out alone inside another unit. Their boundary is a crossing of
# its own, which the net of a port bit may share with the boundary of the
# outer unit, so they are timed from the paths through their ports instead.
set nested_units {
  u_fetch/u_issue
  {u_regfile/g_slot[0].g_opnd[0].g_half[0].g_port.u_bypass}
}

# the layout regions that hold a pin, outermost first, none for the top
proc region_of {units nested pin} {
  set unit [unit_of $units $pin]
  if {$unit eq "port" || $unit eq "top"} {
    return {}
  }
  set name [get_full_name $pin]
  set chain [list $unit]
  foreach inner $nested {
    if {[string first $inner/ $name] == 0} {
      lappend chain $inner
    }
  }
  return $chain
}

# boundaries between two regions, two units side by side sharing one
proc region_crossings {from to} {
  set common 0
  while {$common < [llength $from] && $common < [llength $to]
         && [lindex $from $common] eq [lindex $to $common]} {
    incr common
  }
  set count [expr {[llength $from] + [llength $to] - 2 * $common}]
  return [expr {$common == 0 ? $count - 1 : $count}]
}

# Crossings of a path up to and including the one at the boundary of the
# instance, and in all. The boundary is where the path enters the instance
# for an input and where it leaves for an output, which differ on a path
# through the instance.
proc nested_crossings {units nested instance direction pins} {
  set entering [expr {$direction eq "input"}]
  set previous {}
  set total 0
  set at -1
  foreach pin $pins {
    set region [region_of $units $nested $pin]
    if {$region eq {}} {
      continue
    }
    set inside [expr {[lindex $region end] eq $instance}]
    if {$previous ne {} && $region ne $previous} {
      incr total [region_crossings $previous $region]
      if {$inside != $was_inside && $inside == $entering && $at < 0} {
        set at $total
      }
    }
    set previous $region
    set was_inside $inside
  }
  return [list $at $total]
}

# Every port bit of a nested unit, timed at the cells across its boundary:
# the latest arrival and earliest required time of the loads inside for an
# input and outside for an output, their hold timing, and the crossings of
# the worst path through those loads.
proc write_nested_boundary {file nested} {
  set units [unit_names]
  set stream [open $file w]
  foreach instance $nested {
    foreach pin [get_pins -of_objects [get_cells $instance]] {
      set direction [get_property $pin direction]
      set net [get_nets -of_objects $pin]
      set driver ""
      set kind none
      set loads {}
      if {$net ne ""} {
        set connected [$net connected_pin_iterator]
        while {[$connected has_next]} {
          set other [$connected next]
          set name [get_full_name $other]
          set way [get_property $other direction]
          set top [expr {[string first / $name] < 0}]
          if {[$other is_leaf] && $way eq "output"} {
            set driver $other
            set kind [get_full_name [get_cells -of_objects $other]]
          } elseif {$top && $way eq "input"} {
            set driver $other
            set kind port
          } elseif {$top && $way eq "output"} {
            set output 1
          } elseif {[$other is_leaf] && $way eq "input"} {
            set inside [expr {[string first $instance/ $name] == 0}]
            if {$inside == ($direction eq "input")} {
              lappend loads $other
            }
          }
        }
        $connected finish
      }
      if {[info exists output]} {
        set kind "$kind core_output"
        unset output
      }
      set late -1e30
      set required 1e30
      set early 1e30
      set needed -1e30
      foreach load $loads {
        set times [pin_timing $load]
        if {[llength $times]} {
          lassign $times arrival slack first hold
          set late [expr {max($late, $arrival)}]
          set required [expr {min($required, $arrival + $slack)}]
          set early [expr {min($early, $first)}]
          set needed [expr {max($needed, $first - $hold)}]
        }
      }
      set timing {- - - - - -}
      if {$kind ne "port" && $late > -1e29 && $early < 1e29} {
        set paths [find_timing_paths -through $loads -path_delay max -group_path_count 1 \
                     -endpoint_path_count 1]
        if {[llength $paths]} {
          set points {}
          foreach point [get_property [lindex $paths 0] points] {
            lappend points [$point pin]
          }
          # Only the top-level boundaries and this instance's own are counted,
          # because the blocks of the top-level units count no nested boundary.
          lassign [nested_crossings $units [list $instance] $instance $direction $points] \
            at total
          set timing [list $late [expr {$required - $late}] $early [expr {$early - $needed}] \
                        $at $total]
        }
      }
      set driver_name [expr {$driver eq "" ? "-" : [get_full_name $driver]}]
      puts $stream [join [concat [list [get_full_name $pin] $direction $driver_name $kind] \
                            $timing] "\t"]
    }
  }
  close $stream
}

# every unit port bit, with the timing of the pin that drives its net and the
# unit crossings of the worst path that arrives there
proc write_boundary {file} {
  set units [unit_names]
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
        set times [pin_timing $driver]
        if {$late ne "" && $late ne "NULL" && [llength $times]} {
          set before [expr {[llength [path_units $units [$late pins]]] - 1}]
          set timing [concat $times [list $before]]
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

  set stream [open $out/sta_units.tsv w]
  dict for {instance module} [unit_names] {
    puts $stream "$instance\t$module"
  }
  close $stream

  write_nested_boundary $out/sta_nested_boundary.tsv $nested_units
  set stream [open $out/sta_nested.tsv w]
  foreach instance $nested_units {
    puts $stream "$instance\t[get_property [get_cells $instance] ref_name]"
  }
  close $stream

  # paths that cross units, with the units they visit
  set units [unit_names]
  set cells {}
  foreach cell [get_cells *] {
    dict set cells [get_full_name $cell] $cell
  }
  # a pattern is instance/port, or from>to for the inputs of to driven by from
  proc unit_pins {cells patterns} {
    set pins {}
    foreach pattern $patterns {
      if {[regexp {^(.+)>(.+)$} $pattern -> from to]} {
        foreach pin [get_pins -of_objects [dict get $cells $to]] {
          set net [get_nets -of_objects $pin]
          if {[get_property $pin direction] ne "input" || $net eq ""} {
            continue
          }
          set connected [$net connected_pin_iterator]
          while {[$connected has_next]} {
            set other [$connected next]
            if {[$other is_leaf] && [get_property $other direction] eq "output"
                && [string first $from/ [get_full_name $other]] == 0} {
              lappend pins $pin
              break
            }
          }
          $connected finish
        }
        continue
      }
      set slash [string first / $pattern]
      set instance [string range $pattern 0 [expr {$slash - 1}]]
      set port [string range $pattern [expr {$slash + 1}] end]
      foreach pin [get_pins -of_objects [dict get $cells $instance]] {
        set name [string range [get_full_name $pin] [expr {$slash + 1}] end]
        if {[regsub {\[[0-9]+\]$} $name {}] eq $port} {
          lappend pins $pin
        }
      }
    }
    return $pins
  }

  # Each path is given by the unit ports it passes, in order.
  set stream [open $out/sta_crossings.tsv w]
  foreach {name groups} {
    grant {{u_fetch>u_sched} {u_sched>u_fetch}}
    enable {{u_flow/en_e1_o}}
    enable_operand {{u_regfile/opnd_o} {u_flow/en_e1_o}}
    request {{u_flow/req_ok_e1_o}}
    request_operand {{u_regfile/opnd_o} {g_du[0].u_du/misalign_e1_o g_du[1].u_du/misalign_e1_o}
                     {u_flow/req_ok_e1_o}}
    request_address {{g_du[0].u_du/opnd_i g_du[1].u_du/opnd_i}
                     {g_du[0].u_du/misalign_e1_o g_du[1].u_du/misalign_e1_o} {u_flow/req_ok_e1_o}}
  } {
    set through {}
    set found 1
    foreach group $groups {
      set pins [unit_pins $cells $group]
      if {[llength $pins] == 0} {
        set found 0
      }
      lappend through -through $pins
    }
    set ends {}
    if {$found} {
      set ends [find_timing_paths {*}$through -path_delay max -group_path_count 1 \
        -endpoint_path_count 1]
    }
    if {[llength $ends] == 0} {
      puts $stream "$name\t-"
      continue
    }
    set path [lindex $ends 0]
    set points {}
    foreach point [get_property $path points] {
      lappend points [$point pin]
    }
    puts $stream [join [list $name [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] \
      [join [path_units $units $points] " "]] "\t"]
    report_checks {*}$through -path_delay max -fields {fanout cap slew} -digits 1 \
      > $out/sta_crossing_$name.txt
  }
  close $stream
}
TCL

STA_TOP="$top" STA_LIBS="$wc_libs" STA_NETLIST="$results/1_2_yosys.v" STA_SDC="$root/syn/constraint.sdc" \
  STA_OUT="$out" sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/sta.log" 2>&1 || {
  tail -n 20 "$out/sta.log"
  echo "synth: static timing failed, see $out/sta.log" >&2
  exit 1
}

# port-to-port paths of every unit, for syn/budget.py
if [ "$top" = eel_core ]; then
  unit_netlist "$results/1_2_yosys.v"
  if ! run_units pairs; then
    echo "synth: a unit timing run failed, see $out/pairs" >&2
    exit 1
  fi
fi
echo "synth: synthesis and timing took $(($(date +%s) - start)) s"

python3 "$root/syn/report.py" "$out" "$top" | tee "$out/summary.txt"
exit "${PIPESTATUS[0]}"
