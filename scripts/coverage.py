#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
CORE_LIST = RTL / "eel_core.f"
TB_LIST = ROOT / "dv" / "tb" / "tb.f"
UNIT_DIR = ROOT / "dv" / "unit"
COV_DIR = ROOT / "dv" / "coverage"
EXCLUSIONS = COV_DIR / "exclusions.txt"
SHIM = COV_DIR / "verilator_shim.py"
COV_MAIN = COV_DIR / "tb_main_cov.cpp"
BINDS = [COV_DIR / "eel_cover.sv", COV_DIR / "eel_cover_sched.sv"]

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
import run_unit  # noqa: E402

# a lint warning must not stop a measurement, the lint targets report it
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-Wno-fatal"]

TARGET = 90.0
RUN_TIMEOUT = 7200


class Broken(Exception):
    pass


def run(cmd, log, cwd=ROOT, env=None, timeout=RUN_TIMEOUT):
    with open(log, "w") as handle:
        try:
            return subprocess.run(cmd, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\ntimed out after {timeout} s\n")
            return None


def units_of_rtl(rtl):
    units = {}
    group = "core"
    for row in (rtl / CORE_LIST.name).read_text().splitlines():
        row = row.strip()
        if row.startswith("//"):
            group = row[2:].strip()
        elif row.endswith(".sv"):
            units[Path(row).name] = group
    # the top holds only wiring and is reported on its own
    units["eel_core.sv"] = "core"
    return units


# Line texts and exclusions are read from a copy taken when the run starts,
# because the sources can change while the run builds.
def snapshot(build):
    copy = build / "rtl"
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copy2(CORE_LIST, copy)
    for name in units_of_rtl(RTL):
        shutil.copy2(RTL / name, copy)


def changed_since(build):
    copy = build / "rtl"
    return [path.name for path in sorted(copy.iterdir())
            if not (RTL / path.name).exists() or (RTL / path.name).read_bytes() != path.read_bytes()]


# the plain testbench main never writes coverage, so it is swapped for one that does
def coverage_tb_list(build):
    rows = []
    for row in TB_LIST.read_text().splitlines():
        row = row.strip()
        if not row or row.startswith("//"):
            continue
        if row.startswith("+incdir+"):
            rows.append("+incdir+" + str((TB_LIST.parent / row[8:]).resolve()))
        elif row.startswith("-"):
            rows.append(row)
        elif Path(row).name == "tb_main.cpp":
            rows.append(str(COV_MAIN))
        else:
            rows.append(str((TB_LIST.parent / row).resolve()))
    if str(COV_MAIN) not in rows:
        raise Broken(f"no tb_main.cpp in {TB_LIST} to replace")
    path = build / "tb_cov.f"
    path.write_text("\n".join(rows) + "\n")
    return path


def core_suite(build, jobs, quick, bin_build):
    tb_bin = run_tests.verilator_build(
        "tb_eel_core", [CORE_LIST, coverage_tb_list(build)], build / "tb" / "obj_cov",
        "tb_eel_core", jobs,
        extra=COVERAGE_FLAGS + [str(path) for path in BINDS])
    cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--build", str(build),
           "--tb-bin", str(tb_bin), "--jobs", str(jobs), "--known-any-run"]
    if bin_build:
        cmd += ["--bin-build", str(bin_build)]
    if quick:
        cmd.append("--quick")
    log = build / "suite.log"
    code = run(cmd, log)
    summary = [row for row in log.read_text().splitlines() if re.match(r"\d+ passed", row)]
    text = summary[-1] if summary else "no summary"
    return "core suite", code == 0, f"{text} (see {log})"


def unit_suite(unit, build, jobs):
    env = dict(os.environ)
    shim_dir = build / "bin"
    env["PATH"] = f"{shim_dir}{os.pathsep}{env['PATH']}"
    env["EEL_COV_VERILATOR"] = shutil.which("verilator")
    env["EEL_COV_DATA"] = str(build / "data" / unit)
    unit_build = build / "unit" / unit
    log = build / "unit" / f"{unit}.log"
    # the unit lint belongs to the lint and test targets
    cmd = ["make", "-C", str(UNIT_DIR / unit), "-o", "lint", "run", f"BUILD={unit_build}",
           f"VERILATOR={shim_dir / 'verilator'}", f"JOBS={jobs}"]
    code = run(cmd, log, env=env)
    return f"unit {unit}", code == 0, f"exit {code} (see {log})"


def parse_point(row):
    key, count = row[3:].rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
    return fields, int(count)


def span_lines(text):
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(sources):
    rules = []
    for number, row in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not row.strip() or row.startswith("#"):
            continue
        parts = [part.strip() for part in row.split(" | ", 2)]
        if len(parts) != 3 or not all(parts):
            raise Broken(f"{EXCLUSIONS.name}:{number} needs a file, a pattern and a reason")
        if parts[0] != "*" and parts[0] not in sources:
            raise Broken(f"{EXCLUSIONS.name}:{number} names {parts[0]}, which is not in the RTL")
        try:
            pattern = re.compile(parts[1])
        except re.error as problem:
            raise Broken(f"{EXCLUSIONS.name}:{number} has a bad pattern: {problem}")
        rules.append({"file": parts[0], "text": parts[1], "pattern": pattern,
                      "reason": parts[2], "points": 0, "row": number})
    return rules


def excluded(rules, sources, name, span):
    # an implicit else has no source of its own and is always counted
    if not span:
        return None
    source = sources[name]
    text = " ".join(source[line - 1].strip() for line in span_lines(span) if line <= len(source))
    for rule in rules:
        if rule["file"] in ("*", name) and rule["pattern"].search(text):
            return rule
    return None


def report(build, merged, quick):
    rtl = build / "rtl"
    if not (rtl / CORE_LIST.name).exists():
        raise Broken(f"no source copy in {rtl}, run without --report-only first")
    units = units_of_rtl(rtl)
    sources = {name: (rtl / name).read_text().splitlines() for name in units}
    rules = read_exclusions(sources)

    # points are summed over instances and over testbenches
    code_points = defaultdict(int)
    cover_points = defaultdict(int)
    for row in merged.read_text().splitlines():
        if not row.startswith("C '"):
            continue
        fields, count = parse_point(row)
        name = Path(fields["f"]).name
        kind = fields["t"]
        if kind == "user":
            # parameterized copies (eel_sched__N2) count as their module
            module = fields["page"].split("/", 1)[1].split("__")[0]
            cover_points[(module, fields["o"])] += count
        elif kind in ("line", "branch") and name in units:
            span = fields.get("S", "")
            code_points[(name, kind, fields["l"], fields["n"], fields["o"], span)] += count

    hit = defaultdict(int)
    total = defaultdict(int)
    missed = []
    for (name, kind, line, column, comment, span), count in sorted(code_points.items()):
        rule = excluded(rules, sources, name, span)
        if rule:
            rule["points"] += 1
            continue
        for group in (units[name], "total"):
            total[(group, kind)] += 1
            hit[(group, kind)] += count > 0
        if count == 0:
            text = sources[name][int(line) - 1].strip() if int(line) <= len(sources[name]) else ""
            missed.append(f"{name}:{line} {kind} {comment}: {text}")

    out = []
    problems = []

    def percent(group, kind):
        return 100.0 * hit[(group, kind)] / total[(group, kind)] if total[(group, kind)] else 0.0

    out.append(f"{'unit':10} {'lines':>18} {'branches':>18}")
    for group in sorted({units[name] for name in units}) + ["total"]:
        if not total[(group, "line")] + total[(group, "branch")]:
            out.append(f"{group:10} {'no data':>18}")
            # the top and the package hold no statements
            if group != "core":
                problems.append(f"no coverage data for unit {group}")
            continue
        cells = [f"{hit[(group, k)]:5}/{total[(group, k)]:<5} {percent(group, k):5.1f}%"
                 for k in ("line", "branch")]
        out.append(f"{group:10} {cells[0]:>18} {cells[1]:>18}")
    for kind in ("line", "branch"):
        if total[("total", kind)] == 0:
            problems.append(f"no {kind} coverage data for the RTL")
        elif percent("total", kind) < TARGET:
            problems.append(f"{kind} coverage {percent('total', kind):.1f}% is below {TARGET:.0f}%")

    out.append("")
    out.append("exclusions")
    for rule in rules:
        out.append(f"  {rule['file']} '{rule['text']}' {rule['points']} points: {rule['reason']}")
        if rule["points"] == 0:
            problems.append(f"exclusion at {EXCLUSIONS.name}:{rule['row']} matches no point")

    out.append("")
    out.append("cover points")
    for (module, name), count in sorted(cover_points.items()):
        plan = module.startswith("eel_cover")
        out.append(f"  {'hit ' if count else 'MISS'} {module}.{name} {count}"
                   f"{'' if plan else ' (design)'}")
        # the test plan's points must be hit, the designers' own points are reported
        if count == 0 and plan:
            problems.append(f"cover point {module}.{name} never hit")
    if not any(module.startswith("eel_cover") for module, _ in cover_points):
        problems.append("no cover point data of the test plan")

    (build / "missed.txt").write_text("\n".join(missed) + "\n")
    out.append("")
    out.append(f"{len(missed)} uncovered points listed in {build / 'missed.txt'}")
    if quick:
        problems.append("quick run, figures are not the full suite")
    return out, problems


def main():
    started = time.monotonic()
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=run_tests.machine_jobs(),
                        help="parallel builds, units and top-level cases (default: the cores of "
                        "this machine)")
    parser.add_argument("--bin-build", help="build folder of the ISS and the plain testbenches "
                        "of the test target, which are reused")
    parser.add_argument("--quick", action="store_true", help="quick core suite, for trying out")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of the last run")
    args = parser.parse_args()
    build = Path(args.build).resolve()

    results = []
    problems = []
    data = []
    try:
        for tool in ("verilator", "verilator_coverage", "make"):
            if shutil.which(tool) is None:
                raise Broken(f"{tool} is not on PATH")
        if not args.report_only:
            snapshot(build)
            for folder in ("data", "unit", "tb"):
                shutil.rmtree(build / folder, ignore_errors=True)
            (build / "unit").mkdir(parents=True)
            (build / "bin").mkdir(parents=True, exist_ok=True)
            shim = build / "bin" / "verilator"
            shim.unlink(missing_ok=True)
            shim.symlink_to(SHIM)
            jobs = max(1, args.jobs)
            try:
                results.append(core_suite(build, jobs, args.quick, args.bin_build))
            except (run_tests.Setup, Broken) as problem:
                results.append(("core suite", False, str(problem).splitlines()[0]))

            # the core suite keeps every job busy, so the units follow it, longest first
            found = {path.parent.name for path in UNIT_DIR.glob("*/Makefile")}
            units = [unit for unit in run_unit.UNITS if unit in found]
            units += sorted(found - set(units))
            workers = min(jobs, len(units)) or 1
            with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
                tasks = [pool.submit(unit_suite, unit, build, max(1, jobs // workers))
                         for unit in units]
                results += [task.result() for task in tasks]

        data = sorted(path for path in (build / "data").rglob("*.dat") if path.stat().st_size)
        data += sorted(path for path in (build / "tb").rglob("*.cov.dat") if path.stat().st_size)
        if not data:
            raise Broken("no coverage data was written")
        merged = build / "merged.dat"
        code = run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                   build / "merge.log")
        if code != 0:
            raise Broken(f"verilator_coverage could not merge (see {build / 'merge.log'})")
        run(["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)],
            build / "annotate.log")
        lines, problems = report(build, merged, args.quick)
        for name in changed_since(build):
            problems.append(f"{name} changed during the run, so its figures may not match it")
    except Broken as problem:
        lines = []
        problems.append(str(problem))

    for name, passed, detail in results:
        print(f"{'PASS' if passed else 'FAIL':5} {name}: {detail}")
        if not passed:
            problems.append(f"{name} failed")
    print(f"{len(data)} coverage data files merged")
    print()
    print("\n".join(lines))
    (build / "report.txt").write_text("\n".join(lines) + "\n")
    print()
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"coverage {'below target' if problems else 'meets target'}, "
          f"total time {time.monotonic() - started:.0f} s")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
