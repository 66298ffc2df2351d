#!/usr/bin/env python3
import argparse
import json
import math
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")

# the core clock of 400 MHz that the requirements state
REQUIRED_PERIOD = 2500.0

# the process corner of the libraries of each timing corner, slow and fast
CORNER_PROCESS = {"WC": "SS", "BC": "FF"}

# the logs of every stage of the flow, in order
STAGE_LOGS = [
    "1_2_yosys.log", "2_1_floorplan.log", "2_2_floorplan_macro.log", "2_3_floorplan_tapcell.log",
    "2_4_floorplan_pdn.log", "3_1_place_gp_skip_io.log", "3_2_place_iop.log", "3_3_place_gp.log",
    "3_4_place_resized.log", "3_5_place_dp.log", "4_1_cts.log", "5_1_grt.log", "5_2_route.log",
    "5_3_fillcell.log", "6_1_fill.log", "6_report.log",
]

# the last log and result of a run stopped to check the set-up of a unit
SETUP_STAGES = {
    "synth": ("1_2_yosys.log", "1_synth.odb"),
    "floorplan": ("2_4_floorplan_pdn.log", "2_floorplan.odb"),
}

# The pins are placed on M4 and M5, whose tracks are 48 nm apart.
PIN_PITCH = 0.048

# sections of the final report and the one line each must hold
FINISH_SECTIONS = {
    "report_tns": r"tns max (-?[\d.]+)",
    "report_wns": r"wns max (-?[\d.]+)",
    "report_worst_slack": r"worst slack max (-?[\d.]+)",
    "max_slew_violation_count": r"max slew violation count (\d+)",
    "max_fanout_violation_count": r"max fanout violation count (\d+)",
    "max_cap_violation_count": r"max cap violation count (\d+)",
    "setup_violation_count": r"setup violation count (\d+)",
    "hold_violation_count": r"hold violation count (\d+)",
}

# Per-corner timing of the routed design with its extracted parasitics. The
# flow's own reports give only the worst corner. Only paths at or below zero
# slack are listed per endpoint, because listing every endpoint of the bypass
# port's pass-through paths takes longer than the layout.
CORNER_LOOP = """\
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set worst_paths [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 \\
      -endpoint_path_count 1 -sort_by_slack]
    set worst [expr {[llength $worst_paths] ? [get_property [lindex $worst_paths 0] slack] : "none"}]
    set paths [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1000000 \\
      -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    set failing 0
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < 0} {
        if {$failing < 5} {
          puts [format "path %s %s %.1f %s %s" $corner $delay $slack \\
            [get_full_name [get_property $path startpoint]] \\
            [get_full_name [get_property $path endpoint]]]
        }
        incr failing
        set total [expr {$total + $slack}]
      }
    }
    puts "corner $corner $delay $worst $failing $total [llength $paths]"
  }
}
"""

# Constraint checks of the loaded database. OpenSTA has no command that
# returns the delays of a port, so they are read back from write_sdc. A port
# needs a minimum and a maximum delay on both edges against stated_clock,
# which is set at the top of the script.
CHECK_TCL = r"""
puts "timing_threads [sta::thread_count]"

# clocks
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  puts "timed_clock [get_property $clock name] [get_property $clock period] [join $sources ,]"
}

# port delays
set channel [file tempfile sdc_file]
close $channel
write_sdc -no_timestamp $sdc_file
set channel [open $sdc_file]
set sdc_lines [split [read $channel] "\n"]
close $channel
file delete $sdc_file
foreach line $sdc_lines {
  if {![regexp {^set_(input|output)_delay \S+ -clock \[get_clocks \{([^\}]*)\}\](.*) \[get_ports \{(.*)\}\]$} \
          $line -> direction clock options names]} {
    continue
  }
  if {$clock ne $stated_clock} {
    continue
  }
  set bounds {}
  foreach bound {min max} {
    if {[regexp " -${bound}( |\$)" $options]} {
      lappend bounds $bound
    }
  }
  if {$bounds eq ""} {
    set bounds {min max}
  }
  set edges {}
  foreach edge {rise fall} {
    if {[regexp " -${edge}( |\$)" $options]} {
      lappend edges $edge
    }
  }
  if {$edges eq ""} {
    set edges {rise fall}
  }
  foreach name $names {
    foreach bound $bounds {
      foreach edge $edges {
        set port_delay($direction,$name,$bound,$edge) 1
      }
    }
  }
}
set ports 0
set lacking 0
foreach {direction port_list} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $port_list {
    incr ports
    set name [get_full_name $port]
    set missing {}
    foreach bound {min max} {
      foreach edge {rise fall} {
        if {![info exists port_delay($direction,$name,$bound,$edge)] && [lsearch $missing $bound] < 0} {
          lappend missing $bound
        }
      }
    }
    if {[llength $missing]} {
      if {$lacking < 5} {
        puts "port_missing $direction $name [join $missing ,]"
      }
      incr lacking
    }
  }
}
puts "port_delays $ports $lacking"

# unconstrained endpoints, unclocked flops, loops
sta::redirect_string_begin
set failed [catch {check_setup -verbose} clean]
set report [sta::redirect_string_end]
if {$failed} {
  error $clean
}
set listed 0
foreach line [split [string trimright $report] "\n"] {
  if {![string match " *" $line]} {
    set listed 0
  } elseif {[incr listed] > 5} {
    continue
  }
  puts "setup_check_line $line"
}
puts "setup_check $clean"
"""

# Input ports and cell outputs that drive nothing have no parasitics and are
# left out. Any other driver without parasitics is timed with no wire at all.
ANNOTATION_TCL = r"""
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set report [sta::redirect_string_end]
set block [ord::get_db_block]
set sections 0
set partial ""
set listed 0
set missing 0
set floating 0
foreach line [split $report "\n"] {
  if {[regexp {^Found (\d+) (partially )?unannotated drivers} $line -> count partial]} {
    incr sections
    incr listed $count
    continue
  }
  set name [string trim $line]
  if {$name eq ""} {
    continue
  }
  set term [$block findBTerm $name]
  if {$partial eq "" && $term ne "NULL" && [$term getIoType] eq "INPUT"
      && ([$term getNet] eq "NULL" || [llength [[$term getNet] getITerms]] == 0)} {
    incr floating
    continue
  }

  # the dummy loads of the clock tree drive nothing
  set pin [$block findITerm $name]
  if {$partial eq "" && $pin ne "NULL" && ([$pin getNet] eq "NULL"
      || ([llength [[$pin getNet] getITerms]] == 1 && [llength [[$pin getNet] getBTerms]] == 0))} {
    incr floating
    continue
  }
  if {$missing < 5} {
    puts "annotation_missing $name"
  }
  incr missing
}
puts "annotation $sections $listed $floating $missing"
"""

CORNER_TCL = """\
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
puts "routed [design_is_routed]"
""" + CHECK_TCL + ANNOTATION_TCL + CORNER_LOOP

# The same after global routing (make pnr PNR_STAGE=grt), with the
# parasitics of the global routes. No net is routed yet.
GRT_TCL = """\
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing
puts "routed 0"
""" + CHECK_TCL + CORNER_LOOP


class ReportError(Exception):
    pass


def sections(text, stage):
    found = {}
    for block in re.split(r"^=+\n", text, flags=re.M):
        lines = block.strip("\n").splitlines()
        if len(lines) >= 2 and lines[0].startswith(stage + " ") and re.fullmatch(r"-+", lines[1]):
            found[lines[0][len(stage) + 1:]] = lines[2:]
    return found


def finish_figures(text):
    blocks = sections(text, "finish")
    figures = {}
    for name, pattern in FINISH_SECTIONS.items():
        if name not in blocks:
            raise ReportError(f"6_finish.rpt has no section {name}")
        lines = [line for line in blocks[name] if line.strip()]
        if len(lines) != 1 or not re.fullmatch(pattern, lines[0].strip()):
            raise ReportError(f"unparsed line in section {name} of 6_finish.rpt: {lines}")
        figures[name] = float(re.fullmatch(pattern, lines[0].strip()).group(1))

    # worst hold path of each path group, over both corners
    name = "report_checks -path_delay min"
    if name not in blocks:
        raise ReportError(f"6_finish.rpt has no section {name}")
    slacks = re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)\s*$", "\n".join(blocks[name]), re.M)
    if not slacks:
        raise ReportError(f"no slack in section {name} of 6_finish.rpt")
    figures["worst_hold"] = min(float(slack) for slack in slacks)
    return figures


def route_figures(logs, reports):
    route_log = (logs / "5_2_route.log").read_text()
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        raise ReportError("5_2_route.log reports no violation count")
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        raise ReportError("5_route_drc.rpt is missing")
    markers = len(re.findall(r"^violation type:", drc_file.read_text(), re.M))
    metrics = json.loads((logs / "5_2_route.json").read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"5_2_route.json has no {key}")
    return max(int(counts[-1]), int(metrics[key]), markers)


def stated_clock():
    """The name, period and port of the one clock of syn/constraint.sdc."""
    text = (ROOT / "syn" / "constraint.sdc").read_text()
    clocks = re.findall(r"^create_clock -name (\S+) -period (\S+) \[get_ports (\S+)\]$", text, re.M)
    if len(clocks) != 1:
        raise ReportError("syn/constraint.sdc has no single create_clock line of the expected form")
    name, period, port = clocks[0]
    if period.startswith("$"):
        values = re.findall(rf"^set {re.escape(period[1:])} ([\d.]+)$", text, re.M)
        if len(values) != 1:
            raise ReportError(f"syn/constraint.sdc does not set {period[1:]} exactly once")
        period = values[0]
    if not math.isclose(float(period), REQUIRED_PERIOD, abs_tol=0.001):
        raise ReportError(f"syn/constraint.sdc sets a period of {float(period):g} ps, not the "
                          f"required {REQUIRED_PERIOD:g} ps")
    return name, float(period), port


def corner_figures(args, unit, work, build, tcl=CORNER_TCL):
    clock = stated_clock()
    script = build / f"{unit}_corners.tcl"
    script.write_text(f"set stated_clock {{{clock[0]}}}\n" + tcl)
    # The corner run is kept to one thread. At the flow's default of one
    # thread per core it missed pass-through paths of eel_bypass and gave
    # +75.2 ps of setup and +85.8 ps of hold, where one thread and the flow's
    # final report give +8.4 ps and +38.7 ps.
    command = ["make", "-s", "-C", args.flow_home, f"DESIGN_CONFIG={ROOT / 'syn' / 'config.mk'}",
               f"WORK_HOME={work}", f"EEL_TOP={unit}", "EEL_LAYOUT=1", "NUM_CORES=1", "run",
               f"RUN_SCRIPT={script}", "RUN_LOG_NAME_STEM=7_corners"]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (build / f"{unit}_corners.log").write_text(result.stdout)
    if result.returncode != 0:
        raise ReportError(f"corner timing failed, see {build / (unit + '_corners.log')}")
    figures = {}
    routed = re.findall(r"^routed (\d)$", result.stdout, re.M)
    if not routed:
        raise ReportError("the routing check did not run")
    figures["routed"] = routed[-1] == "1"
    figures["clock"] = clock
    figures["paths"] = []
    figures["clocks"] = []
    figures["ports_missing"] = []
    figures["setup_check_lines"] = []
    figures["annotation_missing"] = []
    figures["libraries"] = {corner: [] for corner in CORNERS}
    for line in result.stdout.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "read_liberty" and len(fields) == 4 and fields[1] == "-corner":
            figures["libraries"].setdefault(fields[2], []).append(fields[3])
        elif fields[0] == "timing_threads" and len(fields) == 2:
            figures["threads"] = int(fields[1])
        elif fields[0] == "timed_clock" and len(fields) in (3, 4):
            figures["clocks"].append((fields[1], float(fields[2]), fields[3].split(",") if len(fields) == 4 else []))
        elif fields[0] == "port_missing" and len(fields) == 4:
            figures["ports_missing"].append((fields[1], fields[2], fields[3].split(",")))
        elif fields[0] == "port_delays" and len(fields) == 3:
            figures["port_delays"] = (int(fields[1]), int(fields[2]))
        elif fields[0] == "setup_check_line":
            figures["setup_check_lines"].append(line[len("setup_check_line "):])
        elif fields[0] == "setup_check" and len(fields) == 2:
            figures["setup_check"] = fields[1] == "1"
        elif fields[0] == "annotation_missing" and len(fields) == 2:
            figures["annotation_missing"].append(fields[1])
        elif fields[0] == "annotation" and len(fields) == 5:
            figures["annotation"] = tuple(int(field) for field in fields[1:])
        if line.startswith("path "):
            fields = line.split()
            if len(fields) != 6:
                raise ReportError(f"unparsed path line: {line}")
            figures["paths"].append((fields[1], "setup" if fields[2] == "max" else "hold",
                                     float(fields[3]), fields[4], fields[5]))
            continue
        if line.startswith("corner "):
            fields = line.split()
            if len(fields) != 7 or fields[3] == "none":
                raise ReportError(f"unparsed corner line: {line}")
            figures[(fields[1], fields[2])] = (float(fields[3]), int(fields[4]), float(fields[5]),
                                               int(fields[6]))
    for corner in CORNERS:
        for delay in ("max", "min"):
            if (corner, delay) not in figures:
                raise ReportError(f"no {delay} timing at corner {corner}")
    for key, check in (("threads", "thread count"), ("port_delays", "port delay check"),
                       ("setup_check", "setup check")):
        if key not in figures:
            raise ReportError(f"the {check} of the corner timing did not run")
    if tcl is CORNER_TCL:
        if "annotation" not in figures:
            raise ReportError("the parasitic annotation check did not run")
        sections, listed, floating, missing = figures["annotation"]
        if sections != 2 or listed != floating + missing:
            raise ReportError(f"unparsed parasitic annotation report: {sections} sections, "
                              f"{listed} drivers listed, {floating + missing} read")
    return figures


def constraint_problems(corners):
    """Checks of the timed database beside its slack."""
    problems = []
    name, period, port = corners["clock"]
    if corners["threads"] != 1:
        problems.append(f"the corner timing ran on {corners['threads']} threads, not one")

    # libraries of each corner
    for corner in CORNERS:
        files = corners["libraries"].get(corner, [])
        process = CORNER_PROCESS[corner]
        if not files:
            problems.append(f"no library read at corner {corner}")
        others = [Path(file).name for file in files if f"_{process}_" not in Path(file).name]
        if others:
            problems.append(f"{len(others)} libraries of corner {corner} are not {process} libraries "
                            f"({', '.join(others[:2])}{', ...' if len(others) > 2 else ''})")

    # the stated clock
    names = [clock[0] for clock in corners["clocks"]]
    if names != [name]:
        problems.append(f"clocks {', '.join(names) or 'none'} in the timed database, where "
                        f"syn/constraint.sdc has {name} alone")
    for clock_name, clock_period, sources in corners["clocks"]:
        if clock_name == name and not math.isclose(clock_period, period, abs_tol=0.001):
            problems.append(f"clock {name} has a period of {clock_period:g} ps, not {period:g} ps")
        if clock_name == name and sources != [port]:
            problems.append(f"clock {name} is on {', '.join(sources) or 'nothing'}, not {port}")

    # port delays
    ports, lacking = corners["port_delays"]
    if not ports:
        problems.append("no port to check the delays of")
    if lacking:
        problems.append(f"{lacking} of {ports} ports lack a minimum or maximum delay against clock {name}")
    for direction, port_name, bounds in corners["ports_missing"]:
        problems.append(f"{direction} {port_name} has no {' and no '.join(bounds)} delay")

    # setup check, each message with the first of its objects
    messages = []
    for line in corners["setup_check_lines"]:
        if not line.startswith(" "):
            messages.append((line.strip(), []))
        elif messages:
            messages[-1][1].append(line.strip())
        else:
            raise ReportError(f"unparsed setup check line: {line}")
    for message, objects in messages:
        listed = ", ".join(objects[:3]) + (", ..." if len(objects) > 3 else "")
        problems.append(f"setup check: {message}" + (f" ({listed})" if objects else ""))
    if not corners["setup_check"] and not messages:
        problems.append("the setup check failed without a message")

    # parasitics
    if "annotation" in corners:
        _, _, floating, missing = corners["annotation"]
        if missing:
            problems.append(f"{missing} drivers have no parasitics from 6_final.spef")
        for driver in corners["annotation_missing"]:
            problems.append(f"no parasitics on {driver}")
    return problems


def check_constraint_copy(results):
    """The flow copies SDC_FILE at synthesis, and the copy must be syn/constraint.sdc."""
    copy = results / "1_2_yosys.sdc"
    if not copy.is_file():
        raise ReportError("1_2_yosys.sdc is missing")
    if copy.read_bytes() != (ROOT / "syn" / "constraint.sdc").read_bytes():
        return ["the layout's constraints (1_2_yosys.sdc) differ from syn/constraint.sdc"]
    return []


def check_stages(logs, last):
    if not logs.is_dir():
        raise ReportError("no logs, the flow did not run")
    for name in STAGE_LOGS[:STAGE_LOGS.index(last) + 1]:
        if (logs / name.replace(".log", ".tmp.log")).is_file():
            raise ReportError(f"stage {name[:-4]} failed")
        if not (logs / name).is_file():
            raise ReportError(f"stage {name[:-4]} did not run")


def top_ports(netlist, unit):
    """Port bits of the top module of a Yosys netlist."""
    match = re.search(rf"^module {re.escape(unit)}\b.*?^endmodule", netlist, re.M | re.S)
    if not match:
        raise ReportError(f"no module {unit} in the netlist")
    bits = 0
    for high, low in re.findall(r"^\s*(?:input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\S+;",
                                match.group(0), re.M):
        bits += abs(int(high) - int(low)) + 1 if high else 1
    return bits


def setup_report(args, unit):
    """A run stopped after synthesis or floorplan, to check the set-up of a unit.

    After floorplan the die edge is checked against the ports at the pin
    spacing of the configuration, because the pins are placed in the place stage.
    """
    work = args.build.resolve()
    logs = work / "logs" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    last_log, result = SETUP_STAGES[args.stage]
    check_stages(logs, last_log)
    if not (results / result).is_file():
        raise ReportError(f"{result} is missing")
    ports = top_ports((results / "1_2_yosys.v").read_text(), unit)
    problems = [f"stopped after {args.stage}: not placed or routed, and no timing is checked"]
    if args.stage == "synth":
        metrics = json.loads((logs / "1_synth.json").read_text())
        errors = metrics.get("floorplan__flow__errors__count")
        if errors is None:
            raise ReportError("1_synth.json has no error count")
        if errors:
            problems.append(f"{errors} errors in synthesis")
        return [f"  {unit:<12} synthesized, {ports} port bits"], problems

    log = (logs / "2_1_floorplan.log").read_text()
    metrics = json.loads((logs / "2_1_floorplan.json").read_text())
    die = re.search(r"Die BBox: +\( *([\d.]+) +([\d.]+) *\) \( *([\d.]+) +([\d.]+) *\)", log)
    check = re.search(r"^Floorplan check_setup\n-+\n(.*?)^\[INFO IFP", log, re.M | re.S)
    cells = metrics.get("floorplan__design__instance__count__stdcell")
    area = metrics.get("floorplan__design__instance__area__stdcell")
    core = metrics.get("floorplan__design__core__area")
    errors = metrics.get("floorplan__flow__errors__count")
    if not die or not check or None in (cells, area, core, errors):
        raise ReportError("the floorplan log or metrics lack the die, the setup check or the counts")
    if errors:
        problems.append(f"{errors} errors in floorplan")
    for line in check.group(1).splitlines():
        if line.strip() and not line.startswith("number instances in verilog"):
            problems.append(f"setup check: {line.strip()}")
    low_x, low_y, high_x, high_y = (float(value) for value in die.groups())
    tracks = 2 * ((high_x - low_x) + (high_y - low_y)) / PIN_PITCH
    spacing = 1 if "-min_distance 1" in args.pins.get(unit, "") else 2
    if ports * spacing > tracks:
        problems.append(f"{ports} port bits {spacing} tracks apart do not fit {tracks:.0f} edge tracks")
    return [f"  {unit:<12} {int(cells)} cells, {area:.1f} um2 on {core:.1f} um2 of core, "
            f"die {high_x - low_x:.1f} um x {high_y - low_y:.1f} um, {ports} port bits, "
            f"{tracks:.0f} edge tracks, pins {'one track' if spacing == 1 else 'two tracks'} apart"], problems


def corner_rows(unit, cells, area, corners, drc, routed):
    """One row a corner, and the slack problems of the unit."""
    rows = []
    problems = []
    for corner in CORNERS:
        setup, setup_failing, setup_total, _ = corners[(corner, "max")]
        hold, hold_failing, _, _ = corners[(corner, "min")]
        rows.append(f"  {unit:<12} {corner:<3} {int(cells):>7} {area:>9.1f} {setup:>9.1f} {setup_total:>10.1f} "
                    f"{setup_failing:>6} {hold:>8.1f} {hold_failing:>6} {drc:>5} {routed:>6}")
        if setup < 0:
            problems.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            problems.append(f"hold slack {hold:.1f} ps at {corner}")
    for corner, check, slack, start, end in corners["paths"]:
        problems.append(f"{corner} {check} {slack:.1f} ps from {start} to {end}")
    return rows, problems


def grt_report(args, unit):
    """Timing after global routing: a figure on the way, never a sign-off."""
    work = args.build.resolve()
    logs = work / "logs" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    check_stages(logs, "5_1_grt.log")
    check_post_cts(logs)
    for name in ("5_1_grt.odb", "5_1_grt.sdc"):
        if not (results / name).is_file():
            raise ReportError(f"{name} is missing")
    metrics = json.loads((logs / "5_1_grt.json").read_text())
    cells = metrics.get("globalroute__design__instance__count__stdcell")
    area = metrics.get("globalroute__design__instance__area__stdcell")
    if cells is None or area is None:
        raise ReportError("5_1_grt.json has no cell count or area")
    corners = corner_figures(args, unit, work, args.build.resolve(), GRT_TCL)
    rows, problems = corner_rows(unit, cells, area, corners, "-", "grt")
    problems += check_constraint_copy(results) + constraint_problems(corners)
    return rows, ["global route only: no net is routed and no router DRC check has run"] + problems


def check_post_cts(logs):
    """The clock tree stage must have run syn/post_cts.tcl to its end."""
    log = logs / "4_1_cts.log"
    if not log.is_file():
        raise ReportError("4_1_cts.log is missing")
    text = log.read_text()
    for line in ("post_cts: clock uncertainty", "post_cts: port delays moved",
                 "post_cts: pass-through limits raised"):
        if line not in text:
            raise ReportError(f"4_1_cts.log lacks '{line}', so the unit was timed without syn/post_cts.tcl")


def unit_report(args, unit):
    work = args.build.resolve()
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    check_stages(logs, STAGE_LOGS[-1])
    check_post_cts(logs)
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef", "6_final.v"):
        if not (results / name).is_file():
            raise ReportError(f"{name} is missing")
    finish_file = reports / "6_finish.rpt"
    if not finish_file.is_file():
        raise ReportError("6_finish.rpt is missing")
    finish = finish_figures(finish_file.read_text())
    drc = route_figures(logs, reports)
    metrics = json.loads((logs / "6_report.json").read_text())
    cells = metrics.get("finish__design__instance__count__stdcell")
    area = metrics.get("finish__design__instance__area__stdcell")
    if cells is None or area is None:
        raise ReportError("6_report.json has no cell count or area")
    corners = corner_figures(args, unit, work, args.build.resolve())
    opens = 0 if corners["routed"] else 1

    problems = []
    if drc:
        problems.append(f"{drc} router DRC violations")
    if opens:
        problems.append("some nets are not routed")
    for name in ("max_slew_violation_count", "max_fanout_violation_count", "max_cap_violation_count"):
        if finish[name]:
            problems.append(f"{int(finish[name])} {name.replace('_', ' ')[:-6]}s")
    rows, slack_problems = corner_rows(unit, cells, area, corners, drc, "no" if opens else "yes")
    problems += slack_problems
    problems += check_constraint_copy(results) + constraint_problems(corners)
    worst = min(corners[(corner, "max")][0] for corner in CORNERS)
    if not math.isclose(worst, finish["report_worst_slack"], abs_tol=1.0):
        problems.append(f"corner timing {worst:.1f} ps disagrees with 6_finish.rpt "
                        f"{finish['report_worst_slack']:.1f} ps")
    worst = min(corners[(corner, "min")][0] for corner in CORNERS)
    if not math.isclose(worst, finish["worst_hold"], abs_tol=1.0):
        problems.append(f"corner hold timing {worst:.1f} ps disagrees with 6_finish.rpt "
                        f"{finish['worst_hold']:.1f} ps")
    return rows, problems


def config_pins():
    """The pin placement options of each unit in syn/config.mk."""
    text = (ROOT / "syn" / "config.mk").read_text()
    return dict(re.findall(r"^EEL_LAYOUT_PINS_(\w+) = (.*)$", text, re.M))


def layout_units():
    """The units that syn/config.mk gives a layout size."""
    text = (ROOT / "syn" / "config.mk").read_text()
    return re.findall(r"^EEL_LAYOUT_PARAMS_(\w+) =", text, re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path, help="work folder of make pnr")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--stage", choices=("finish", "grt", "floorplan", "synth"), default="finish",
                        help="the last stage that make pnr ran")
    args = parser.parse_args()
    args.pins = config_pins()
    args.flow_home = os.environ.get("FLOW_HOME", "")
    if not args.flow_home:
        print("pnr: FLOW_HOME is not set")
        sys.exit(1)

    if args.stage not in SETUP_STAGES:
        print(f"  {'unit':<12} {'cor':<3} {'cells':>7} {'area um2':>9} {'setup ps':>9} {'TNS ps':>10} "
              f"{'fail':>6} {'hold ps':>8} {'fail':>6} {'DRC':>5} {'routed':>6}")
    failed = []
    for unit in args.units:
        try:
            report = {"grt": grt_report, "floorplan": setup_report, "synth": setup_report}
            rows, problems = report.get(args.stage, unit_report)(args, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"  {unit:<12} {error}")
            failed.append(unit)
            continue
        for row in rows:
            print(row)
        for problem in problems:
            print(f"  {unit:<12} {problem}")
        if problems:
            failed.append(unit)
    if failed:
        print(f"pnr: FAIL {' '.join(failed)}")
        sys.exit(1)
    unchecked = [unit for unit in layout_units() if unit not in args.units]
    if unchecked:
        print(f"pnr: {' '.join(args.units)} pass, but {' '.join(unchecked)} were not checked")
        return
    print("pnr: every unit is routed and meets timing at both corners")


if __name__ == "__main__":
    main()
