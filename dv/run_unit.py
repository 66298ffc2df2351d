#!/usr/bin/env python3

import argparse
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

UNITS = ["decode", "sched", "regfile", "du", "xu", "flow"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "unit"))
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    passed = 0
    failed = 0
    for unit in args.units or UNITS:
        folder = os.path.join(ROOT, "dv", "unit", unit)
        unit_build = os.path.join(build, unit)
        log = os.path.join(build, f"{unit}.log")
        if not os.path.isfile(os.path.join(folder, "Makefile")):
            print(f"FAIL unit {unit}: no testbench Makefile")
            failed += 1
            continue
        start = time.time()
        with open(log, "w") as handle:
            proc = subprocess.run(["make", "-C", folder, "run", f"BUILD={unit_build}"],
                                  stdout=handle, stderr=subprocess.STDOUT)
        with open(log) as handle:
            verdicts = [line.strip() for line in handle if line.startswith("TB ")]
        runs_passed = sum(line.startswith("TB PASS") for line in verdicts)
        runs_failed = sum(not line.startswith("TB PASS") for line in verdicts)
        ok = proc.returncode == 0 and runs_passed > 0 and runs_failed == 0
        elapsed = time.time() - start
        if ok:
            print(f"PASS unit {unit}: {runs_passed} runs ({elapsed:.0f} s)")
            passed += 1
        else:
            print(f"FAIL unit {unit}: exit {proc.returncode}, {runs_passed} runs passed, "
                  f"{runs_failed} failed ({elapsed:.0f} s), see {log}")
            failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
