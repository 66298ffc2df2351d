#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# cell budgets at full size with the trace off
UNITS = [
    ("eel_fetch", "u_fetch", 30000),
    ("eel_sched", "u_sched", 10000),
    ("eel_regfile", "u_regfile", 110000),
    ("eel_xu x0", "g_xu[0].u_xu", 28000),
    ("eel_xu x1", "g_xu[1].u_xu", 28000),
    ("eel_du d0", "g_du[0].u_du", 9000),
    ("eel_du d1", "g_du[1].u_du", 9000),
    ("eel_flow", "u_flow", 15000),
    ("eel_ctl", "u_ctl", 8000),
]
TOTAL_BUDGET = 240000

# slack kept in make synth for each crossing between units
CROSSING = 70

# Stage of the logic in front of a register, from the register name. A register
# named for stage N holds the packet of stage N, so its input is built in the
# stage before.
STAGE_RULES = [
    (r"^(r_pkt|pipe)_", "S"),
    (r"^(opnd|cs|preds|usr|hist)_o$|e1", "R"),
    (r"e2|^(redirect|dmem_req|flow_res|loop_upd)_|^(run|owed|owed_pc)_q$", "E1"),
    (r"e3", "E2"),
    (r"^w_|_w_", "E3"),
    (r"^(value|pred|ovf|hist|done|kept|pc|lc|sa|elr|ssr|cause|status|evb|replay)_q$|^trace_o$", "W"),
]
STAGE_ORDER = ["S", "R", "E1", "E2", "E3", "W", "other"]


def fail(message):
    print(f"synth: {message}", file=sys.stderr)
    sys.exit(1)


def read(out, name):
    path = out / name
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"report {name} is missing or empty")
    return path.read_text()


def unit_of(name, top="eel_core"):
    for label, path, _ in UNITS:
        if name.startswith(path + "/"):
            return label
    return top


def stage_of(pin):
    if "/" not in pin:
        return "port"
    if pin.startswith(("u_fetch/", "u_ctl/")):
        return "other"
    name = re.sub(r"\[[^\]]*\]", "", pin.rsplit("/", 2)[-2])
    register = name.split("$")[0].split(".")[-1]
    for pattern, stage in STAGE_RULES:
        if re.search(pattern, register):
            return stage
    return "other"


def module_tree(stat):
    # every module block gives its own cells and its submodule instances
    local = {}
    children = {}
    for block in re.split(r"^=== ", stat, flags=re.M)[1:]:
        name, _, body = block.partition(" ===\n")
        if name == "design hierarchy":
            continue
        count = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
        if not count:
            fail(f"no cell count for module {name} in synth_stat.txt")
        local[name] = int(count.group(1))
        children[name] = []
        listed = re.search(r"^\s+\d+\s+-\s+submodules\n((?:\s+\d+\s+-\s+\S+\n?)*)", body, re.M)
        if listed:
            for line in listed.group(1).splitlines():
                number, _, child = line.split()
                children[name].append((child, int(number)))
    if not local:
        fail("no module found in synth_stat.txt")
    for name, subs in children.items():
        for child, _ in subs:
            if child not in local:
                fail(f"submodule {child} of {name} has no block in synth_stat.txt")
    return local, children


def total_cells(module, local, children):
    return local[module] + sum(number * total_cells(child, local, children)
                               for child, number in children[module])


def instance_path(module, top):
    # slang names each elaborated module after its instance, as type$top.path
    _, _, path = module.partition("$")
    return path[len(top) + 1:] if path.startswith(top + ".") else path


def main():
    out = Path(sys.argv[1] if len(sys.argv) > 1 else "build/synth")
    top = sys.argv[2] if len(sys.argv) > 2 else "eel_core"
    stat = read(out, "synth_stat.txt")
    check = read(out, "synth_check.txt")
    yosys_log = read(out, "yosys.log")
    summary = read(out, "sta_summary.txt")
    endpoints = read(out, "sta_endpoints.tsv")

    # cells per unit, by instance path below the top
    local, children = module_tree(stat)
    if top not in local:
        fail(f"no block for {top} in synth_stat.txt")
    total = total_cells(top, local, children)
    if top != "eel_core":
        print(f"Cells of {top}: {total}")
        rows = []
        pending = [(child, number) for child, number in children[top]]
        while pending:
            module, number = pending.pop()
            rows.append((module, number * total_cells(module, local, children)))
            pending.extend((child, number * count) for child, count in children[module])
        for module, cells in sorted(rows, key=lambda row: -row[1]):
            print(f"  {module:<40}{cells:>9}")
        timing_report(out, top, stat, check, yosys_log, summary, endpoints)
        return
    load = read(out, "sta_port_load.txt")
    retry = read(out, "sta_port_retry.txt")
    replay = read(out, "sta_port_replay.txt")
    through_file = out / "sta_port_through.tsv"
    if not through_file.is_file():
        fail("report sta_port_through.tsv is missing")
    through = through_file.read_text()
    per_unit = {label: 0 for label, _, _ in UNITS}
    paths = {path: label for label, path, _ in UNITS}
    for module, number in children[top]:
        path = instance_path(module, top)
        if path not in paths:
            fail(f"instance {path} ({module}) of {top} is not a known unit")
        per_unit[paths[path]] += number * total_cells(module, local, children)
    missing = [label for label, path, _ in UNITS if per_unit[label] == 0]
    if missing:
        fail(f"no cells found for {', '.join(missing)}")
    print("Cells per unit")
    print(f"  {'unit':<14}{'cells':>9}{'budget':>9}{'ratio':>8}")
    for label, _, budget in UNITS:
        print(f"  {label:<14}{per_unit[label]:>9}{budget:>9}{per_unit[label] / budget:>8.2f}")
    print(f"  {'top wiring':<14}{local[top]:>9}")
    print(f"  {'total':<14}{total:>9}{TOTAL_BUDGET:>9}{total / TOTAL_BUDGET:>8.2f}")
    ok = timing_report(out, top, stat, check, yosys_log, summary, endpoints, fatal=False)

    # port-to-flop paths
    print()
    print("Port-to-flop paths")
    for title, name, text in (("load data to E1 operands", "sta_port_load.txt", load),
                              ("retry code to commit enables", "sta_port_retry.txt", retry),
                              ("response code to DU replay entries", "sta_port_replay.txt", replay)):
        row = out / (name + ".tsv")
        if text.startswith("no path found") or not row.is_file():
            print(f"  {title}: no path found")
            ok = False
            continue
        start, end, slack = row.read_text().strip().split("\t")
        print(f"  {title}: slack {float(slack):.1f}  {start} -> {end}")

    # paths across units against their crossing allowances
    print()
    print("Paths across units (allowance 70 ps per crossing)")
    for line in read(out, "sta_crossings.tsv").splitlines():
        fields = line.split("\t")
        if len(fields) != 5:
            print(f"  {fields[0]}: no path found")
            ok = False
            continue
        name, slack, start, end, visited = fields
        crossings = len(visited.split()) - 1
        allowance = CROSSING * crossings
        print(f"  {name:<16} slack {float(slack):>7.1f}  crossings {crossings}  allowance {allowance:>5.0f}"
              f"  margin {float(slack) - allowance:>7.1f}  {start} -> {end} ({visited})")

    # An input must not reach an output in the same cycle.
    rows = [line.split("\t") for line in through.splitlines() if line.strip()]
    if any(len(row) != 3 for row in rows):
        fail("sta_port_through.tsv has a malformed line")
    print()
    print(f"Input-to-output paths: {len(rows)}")
    for start, end, slack in rows:
        print(f"  {start} -> {end}  slack {float(slack):.1f}")
    if rows:
        ok = False

    if not ok:
        fail("a check failed (see above)")


def timing_report(out, top, stat, check, yosys_log, summary, endpoints, fatal=True):
    ok = True

    # latches and loops
    latches = re.findall(r"^\s+(\d+)\s+(?:[\d.]+\s+)?(DHL\S+|DLL\S+)$", stat, re.M)
    loops = re.findall(r"found logic loop", check, re.I)
    sta_loops = re.search(r"(\d+) combinational loops?", summary)
    print()
    print(f"Latches: {sum(int(n) for n, _ in latches)}")
    print(f"Logic loops: {len(loops)} in yosys check, "
          f"{sta_loops.group(1) if sta_loops else 0} in timing")
    if latches or loops or sta_loops:
        ok = False
    warnings = sorted(set(
        line.strip() for line in yosys_log.splitlines()
        if line.startswith("Warning:") and "with more than 6 inputs bits" not in line))
    print(f"Yosys warnings: {len(warnings)}")
    for line in warnings[:20]:
        print(f"  {line}")

    # slack
    wns = re.search(r"^wns max (-?[\d.]+)", summary, re.M)
    tns = re.search(r"^tns max (-?[\d.]+)", summary, re.M)
    worst = re.search(r"^worst slack max (-?[\d.]+)", summary, re.M)
    if not (wns and tns and worst):
        fail("slack summary is incomplete")
    print()
    print("Setup at the slow corner (ps)")
    print(f"  worst slack {float(worst.group(1)):.1f}")
    print(f"  WNS {float(wns.group(1)):.1f}")
    print(f"  TNS {float(tns.group(1)):.1f}")
    if top == "eel_core":
        cycle = read(out, "sta_cycle.txt")
        cycle_worst = re.search(r"^worst slack max (-?[\d.]+)", cycle, re.M)
        cycle_tns = re.search(r"^tns max (-?[\d.]+)", cycle, re.M)
        if not (cycle_worst and cycle_tns):
            fail("sta_cycle.txt is incomplete")
        print(f"  without the input-to-output limit: worst slack {float(cycle_worst.group(1)):.1f}, "
              f"TNS {float(cycle_tns.group(1)):.1f}")

    # worst paths by stage and unit
    paths = []
    for line in endpoints.splitlines():
        fields = line.split("\t")
        if len(fields) != 3:
            fail(f"unparsed line in sta_endpoints.tsv: {line}")
        paths.append((fields[0], fields[1], float(fields[2])))
    if not paths:
        fail("no timed endpoint found")
    failing = [p for p in paths if p[2] < 0]
    print(f"  failing endpoints {len(failing)} of {len(paths)}")

    def key_of(end):
        stage = stage_of(end)
        return ("output" if stage == "port" else stage, unit_of(end, top))

    groups = {}
    counts = {}
    for start, end, slack in paths:
        key = key_of(end)
        if key not in groups or slack < groups[key][2]:
            groups[key] = (start, end, slack)
        counts[key] = counts.get(key, 0) + (slack < 0)
    stages = STAGE_ORDER + ["output"]

    # The S and R rows are always printed. The full core must have both.
    print()
    print("Worst setup path per stage (stage of the logic, by end register)")
    for stage in stages:
        keys = [key for key in groups if key[0] == stage]
        if not keys:
            if stage in ("S", "R"):
                print(f"  {stage:<6} no endpoint found")
                if top == "eel_core":
                    ok = False
            continue
        key = min(keys, key=lambda k: groups[k][2])
        start, end, slack = groups[key]
        count = sum(counts[k] for k in keys)
        print(f"  {stage:<6} {key[1]:<12} {slack:>8.1f} {count:>6} failing  {start} -> {end}")

    if top != "eel_core":
        return ok
    print()
    print("Worst setup path per stage and unit")
    order = {name: i for i, name in enumerate(stages)}
    for key in sorted(groups, key=lambda k: (order[k[0]], k[1])):
        start, end, slack = groups[key]
        print(f"  {key[0]:<6} {key[1]:<12} {slack:>8.1f} {counts[key]:>6} failing  {start} -> {end}")
    if fatal and not ok:
        fail("a check failed (see above)")
    return ok


if __name__ == "__main__":
    main()
