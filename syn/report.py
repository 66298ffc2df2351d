#!/usr/bin/env python3
import re
import sys
from pathlib import Path

UNITS = [
    ("eel_fetch", "u_fetch", 10000),
    ("eel_sched", "u_sched", 5000),
    ("eel_regfile", "u_regfile", 45000),
    ("eel_xu x0", "g_xu[0].u_xu", 12000),
    ("eel_xu x1", "g_xu[1].u_xu", 12000),
    ("eel_du d0", "g_du[0].u_du", 5000),
    ("eel_du d1", "g_du[1].u_du", 5000),
    ("eel_flow", "u_flow", 4000),
    ("eel_ctl", "u_ctl", 5000),
]
TOTAL_BUDGET = 105000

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


def unit_of(name):
    for label, path, _ in UNITS:
        if name.startswith(path + "/") or f"eel_core.{path}" in name:
            return label
    return "eel_core"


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


def cell_counts(stat):
    # the hierarchy table lists the cells of each module without its submodules
    table = stat.split("=== design hierarchy ===", 1)
    if len(table) < 2:
        # a unit without submodules has no hierarchy table
        blocks = re.findall(r"^=== (eel_\S+) ===$.*?^\s+(\d+)\s+\S+\s+cells$", stat, re.M | re.S)
        if len(blocks) != 1:
            fail("synth_stat.txt has no design hierarchy")
        return {blocks[0][0]: int(blocks[0][1])}
    counts = {}
    for line in table[1].splitlines()[5:]:
        row = re.match(r"^\s+(\d+)\s+\S+\s+(eel_\S+)$", line)
        if not row:
            break
        counts[row.group(2)] = int(row.group(1))
    return counts


def main():
    out = Path(sys.argv[1] if len(sys.argv) > 1 else "build/synth")
    top = sys.argv[2] if len(sys.argv) > 2 else "eel_core"
    stat = read(out, "synth_stat.txt")
    check = read(out, "synth_check.txt")
    yosys_log = read(out, "yosys.log")
    summary = read(out, "sta_summary.txt")
    endpoints = read(out, "sta_endpoints.tsv")
    ok = True

    # cells per unit
    counts = cell_counts(stat)
    if not counts:
        fail("no module found in synth_stat.txt")
    if top != "eel_core":
        if top not in counts:
            fail(f"no total for {top} in synth_stat.txt")
        print(f"Cells of {top}: {counts[top]}")
        for module, cells in sorted(counts.items(), key=lambda item: -item[1]):
            if module != top:
                print(f"  {module:<40}{cells:>9}")
        timing_report(out, stat, check, yosys_log, summary, endpoints)
        return
    load = read(out, "sta_port_load.txt")
    retry = read(out, "sta_port_retry.txt")
    per_unit = {label: 0 for label, _, _ in UNITS}
    per_unit["eel_core"] = 0
    total = counts.pop("eel_core", None)
    if total is None:
        fail("no total for eel_core in synth_stat.txt")
    for module, cells in counts.items():
        per_unit[unit_of(module)] += cells
    per_unit["eel_core"] = total - sum(per_unit.values())
    print("Cells per unit")
    print(f"  {'unit':<14}{'cells':>9}{'budget':>9}{'ratio':>8}")
    for label, _, budget in UNITS:
        print(f"  {label:<14}{per_unit[label]:>9}{budget:>9}{per_unit[label] / budget:>8.2f}")
    print(f"  {'top wiring':<14}{per_unit['eel_core']:>9}")
    print(f"  {'total':<14}{total:>9}{TOTAL_BUDGET:>9}{total / TOTAL_BUDGET:>8.2f}")
    ok = timing_report(out, stat, check, yosys_log, summary, endpoints, fatal=False)

    # the two port paths
    print()
    print("Port-to-flop paths")
    for title, name, text in (("load data to E1 operands", "sta_port_load.txt", load),
                              ("retry code to commit enables", "sta_port_retry.txt", retry)):
        row = (out / (name + ".tsv"))
        if text.startswith("no path found") or not row.is_file():
            print(f"  {title}: no path found")
            ok = False
            continue
        start, end, slack = row.read_text().strip().split("\t")
        print(f"  {title}: slack {float(slack):.1f}  {start} -> {end}")

    if not ok:
        fail("a check failed (see above)")


def timing_report(out, stat, check, yosys_log, summary, endpoints, fatal=True):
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

    # worst paths by stage and unit
    paths = []
    for line in endpoints.splitlines():
        fields = line.split("\t")
        if len(fields) == 3:
            paths.append((fields[0], fields[1], float(fields[2])))
    if not paths:
        fail("no timed endpoint found")
    failing = [p for p in paths if p[2] < 0]
    print(f"  failing endpoints {len(failing)} of {len(paths)}")

    groups = {}
    for start, end, slack in paths:
        stage = "output" if stage_of(end) == "port" else stage_of(end)
        key = (stage, unit_of(end))
        if key not in groups or slack < groups[key][2]:
            groups[key] = (start, end, slack)
    print()
    print("Worst setup path per stage and unit (stage of the logic, by end register)")
    order = {name: i for i, name in enumerate(STAGE_ORDER + ["output"])}
    for key in sorted(groups, key=lambda k: (order.get(k[0], 99), k[1])):
        start, end, slack = groups[key]
        count = sum(1 for s, e, sl in failing
                    if (("output" if stage_of(e) == "port" else stage_of(e)), unit_of(e)) == key)
        print(f"  {key[0]:<6} {key[1]:<12} {slack:>8.1f} {count:>6} failing  {start} -> {end}")
    if fatal and not ok:
        fail("a check failed (see above)")
    return ok


if __name__ == "__main__":
    main()
