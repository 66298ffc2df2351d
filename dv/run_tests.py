#!/usr/bin/env python3
import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
CASES = DV / "tests" / "cases"
KNOWN_ISSUES = DV / "tests" / "known_issues.txt"
BUILD = ROOT / "build"
TB_BUILD = BUILD / "tb"
ISS_BUILD = TB_BUILD / "iss"
ASSEMBLER = DV / "asm" / "eelasm.py"
RANDPROG = DV / "asm" / "randprog.py"

RUN_TIMEOUT = 1800
BUILD_TIMEOUT = 3600

# mode, seed, data retry %, fetch retry %, spurious wake %
QUICK_RUNS = [
    (0, 1, 0, 0, 0),
    (1, 1, 0, 0, 0),
]
FULL_RUNS = QUICK_RUNS + [
    (0, 11, 10, 10, 2),
    (1, 12, 10, 10, 2),
    (0, 13, 30, 0, 5),
    (1, 14, 0, 30, 0),
]
UNIT_SEEDS_QUICK = [1]
UNIT_SEEDS_FULL = [1, 2, 3]

TB_FILES = DV / "tb" / "tb.f"
UNIT_FILES = DV / "tb" / "tb_dmem_unit.f"
CORE_FILES = ROOT / "rtl" / "eel_core.f"


class Setup(Exception):
    pass


def require_tool(name):
    if shutil.which(name) is None:
        raise Setup(f"{name} is not on PATH")


def require_file(path, what):
    if not Path(path).exists():
        raise Setup(f"{what} not found at {path}")


def run(cmd, cwd=ROOT, timeout=RUN_TIMEOUT, log=None):
    try:
        result = subprocess.run(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, f"timed out after {timeout} s"
    if log is not None:
        Path(log).write_text(result.stdout)
    return result.returncode, result.stdout


def tail(text, lines=8):
    rows = [row for row in text.splitlines() if row.strip()]
    return "\n".join("    " + row for row in rows[-lines:])


def verilator_build(top, file_lists, out_dir, binary, jobs, extra=()):
    cmd = ["verilator", "--cc", "--exe", "--build", "--timing", "--assert", "-Wall",
           "-O2", "-j", str(jobs), "--top-module", top, "-Mdir", str(out_dir), "-o", binary]
    for file_list in file_lists:
        cmd += ["-F", str(file_list)]
    cmd += list(extra)
    out_dir.mkdir(parents=True, exist_ok=True)
    code, text = run(cmd, timeout=BUILD_TIMEOUT, log=out_dir / "build.log")
    if code != 0:
        raise Setup(f"verilator build of {top} failed (see {out_dir / 'build.log'})\n{tail(text)}")
    return out_dir / binary


def build_iss():
    require_tool("make")
    require_tool("gcc")
    require_file(DV / "iss" / "Makefile", "ISS makefile")
    ISS_BUILD.mkdir(parents=True, exist_ok=True)
    code, text = run(["make", "-C", str(DV / "iss"), f"BUILD={ISS_BUILD}"], timeout=BUILD_TIMEOUT)
    if code != 0:
        raise Setup(f"ISS build failed\n{tail(text)}")
    iss_bin = ISS_BUILD / "eel_iss"
    require_file(iss_bin, "ISS binary")
    return iss_bin


def read_known_issues():
    known = set()
    if not KNOWN_ISSUES.exists():
        raise Setup(f"known issues list not found at {KNOWN_ISSUES}")
    for row in KNOWN_ISSUES.read_text().splitlines():
        row = row.split("#", 1)[0].strip()
        if row:
            known.add(row.split()[0])
    return known


def split_threads(text):
    threads = {}
    for row in text.splitlines():
        row = row.rstrip()
        match = re.match(r"T(\d+) ", row)
        if match:
            threads.setdefault(int(match.group(1)), []).append(row)
    return threads


def compare_logs(reference, candidate, reference_name, candidate_name):
    problems = []
    for tid in sorted(set(reference) | set(candidate)):
        expected = reference.get(tid, [])
        actual = candidate.get(tid, [])
        for index, (want, have) in enumerate(zip(expected, actual)):
            if want != have:
                problems.append(f"T{tid} record {index + 1}: {reference_name} '{want}' "
                                f"{candidate_name} '{have}'")
                break
        else:
            if len(expected) != len(actual):
                problems.append(f"T{tid}: {reference_name} has {len(expected)} records, "
                                f"{candidate_name} {len(actual)}")
    return problems


def run_tag(config):
    mode, seed, dretry, iretry, swake = config
    return f"m{mode}_s{seed}_d{dretry}_i{iretry}_w{swake}"


def run_label(config):
    mode, seed, dretry, iretry, swake = config
    return f"mode={mode} seed={seed} dretry={dretry} iretry={iretry} swake={swake}"


def last_line(text):
    rows = [row for row in text.splitlines() if row.strip()]
    return rows[-1] if rows else ""


def run_case(case, configs, tb_bin, iss_bin):
    results = []
    work = TB_BUILD / "run" / case.stem
    image = work / "image"
    if work.exists():
        shutil.rmtree(work)
    image.mkdir(parents=True)

    code, text = run([sys.executable, str(ASSEMBLER), str(case), "-o", str(image)],
                     log=work / "asm.out")
    if code != 0:
        return [(case.stem, "assemble", False, f"assembler failed: {tail(text, 3).strip()}")]
    for name in ("imem.hex", "dmem.txt", "threads.txt", "config.txt"):
        if not (image / name).exists():
            return [(case.stem, "assemble", False, f"assembler wrote no {name}")]

    iss_log = work / "iss.log"
    code, text = run([str(iss_bin), "--dir", str(image), "--log", str(iss_log)],
                     log=work / "iss.out")
    if code != 0 or not iss_log.exists():
        return [(case.stem, "iss", False, f"ISS failed: {tail(text, 3).strip()}")]
    iss_threads = split_threads(iss_log.read_text())
    if not iss_threads:
        return [(case.stem, "iss", False, "ISS log is empty")]

    first_threads = None
    first_label = None
    for config in configs:
        tag = run_tag(config)
        label = run_label(config)
        mode, seed, dretry, iretry, swake = config
        rtl_log = work / f"rtl_{tag}.log"
        cmd = [str(tb_bin), f"+dir={image}", f"+log={rtl_log}", f"+mode={mode}", f"+seed={seed}",
               f"+dretry={dretry}", f"+iretry={iretry}", f"+swake={swake}"]
        code, text = run(cmd, log=work / f"rtl_{tag}.out")
        verdict = last_line(text) if code is not None else text
        if not verdict.startswith("TB PASS"):
            results.append((case.stem, label, False, verdict or f"testbench exited with {code}"))
            continue
        rtl_threads = split_threads(rtl_log.read_text()) if rtl_log.exists() else {}
        problems = compare_logs(iss_threads, rtl_threads, "iss", "rtl")
        if first_threads is None:
            first_threads = rtl_threads
            first_label = label
        else:
            problems += compare_logs(first_threads, rtl_threads, f"[{first_label}]", "this run")
        cycles = verdict.split("cycles=")[-1] if "cycles=" in verdict else "?"
        if problems:
            results.append((case.stem, label, False, "; ".join(problems)))
        else:
            results.append((case.stem, label, True, f"cycles={cycles}"))
    return results


def run_unit(seeds, jobs):
    unit_bin = verilator_build("tb_dmem_unit", [UNIT_FILES], TB_BUILD / "unit", "tb_dmem_unit",
                               jobs, extra=["--main"])
    results = []
    for seed in seeds:
        code, text = run([str(unit_bin), f"+seed={seed}"],
                         log=TB_BUILD / "unit" / f"seed{seed}.out")
        verdict = last_line(text) if code is not None else text
        passed = any(row.startswith("DMEM UNIT PASS") for row in text.splitlines())
        detail = next((row for row in text.splitlines() if row.startswith("DMEM UNIT")), verdict)
        results.append(("dmem_unit", f"seed={seed}", passed, detail))
    return results


def random_cases(quick, filters):
    require_file(RANDPROG, "random program generator")
    code, text = run([sys.executable, str(RANDPROG), "--list-seeds"])
    if code != 0:
        raise Setup(f"randprog.py --list-seeds failed\n{tail(text)}")
    seeds = text.split()
    if not seeds:
        raise Setup("randprog.py lists no seeds")
    if quick:
        seeds = seeds[:1]
    out_dir = TB_BUILD / "random"
    out_dir.mkdir(parents=True, exist_ok=True)
    cases = []
    for seed in seeds:
        case = out_dir / f"rand_{seed}.eas"
        if not selected(case.stem, filters):
            continue
        code, text = run([sys.executable, str(RANDPROG), "--seed", seed, "-o", str(case)])
        if code != 0:
            raise Setup(f"randprog.py --seed {seed} failed\n{tail(text)}")
        cases.append(case)
    return cases


def selected(name, filters):
    return not filters or any(pattern in name for pattern in filters)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="one run per mode, no injection")
    parser.add_argument("--jobs", type=int, default=2, help="cases run in parallel")
    parser.add_argument("--tb-bin", help="use this testbench binary instead of building one")
    parser.add_argument("--iss-bin", help="use this ISS binary instead of building one")
    parser.add_argument("filters", nargs="*", help="run the cases whose names contain one of these")
    args = parser.parse_args()

    configs = QUICK_RUNS if args.quick else FULL_RUNS
    results = []
    try:
        require_tool("verilator")
        known = read_known_issues()

        if selected("dmem_unit", args.filters):
            require_file(UNIT_FILES, "memory unit test file list")
            results += run_unit(UNIT_SEEDS_QUICK if args.quick else UNIT_SEEDS_FULL, args.jobs)

        cases = sorted(case for case in CASES.glob("*.eas") if selected(case.stem, args.filters))
        cases += random_cases(args.quick, args.filters)
        if not cases and not results:
            raise Setup(f"no test case in {CASES} matches {args.filters or 'anything'}")

        if cases:
            require_file(ASSEMBLER, "assembler")
            if args.iss_bin:
                iss_bin = Path(args.iss_bin).resolve()
                require_file(iss_bin, "ISS binary")
            else:
                iss_bin = build_iss()
            if args.tb_bin:
                tb_bin = Path(args.tb_bin).resolve()
                require_file(tb_bin, "testbench binary")
            else:
                require_file(CORE_FILES, "core file list")
                tb_bin = verilator_build("tb_eel_core", [CORE_FILES, TB_FILES], TB_BUILD / "obj",
                                         "tb_eel_core", args.jobs)
    except Setup as problem:
        print(f"ERROR {problem}")
        print("0 passed, 1 failed")
        return 1

    for row in results:
        print(format_row(row, known))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, case, configs, tb_bin, iss_bin) for case in cases]
        for future in futures:
            rows = future.result()
            for row in rows:
                print(format_row(row, known), flush=True)
            results += rows

    passed = sum(1 for row in results if row[2])
    known_failures = sum(1 for row in results if not row[2] and row[0] in known)
    failed = len(results) - passed - known_failures
    if known_failures:
        print(f"{known_failures} known")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def format_row(row, known):
    name, label, passed, detail = row
    if passed:
        status = "PASS"
    elif name in known:
        status = "KNOWN"
    else:
        status = "FAIL"
    return f"{status:5} {name} {label} {detail}"


if __name__ == "__main__":
    sys.exit(main())
