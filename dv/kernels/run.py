#!/usr/bin/env python3
import argparse
import collections
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

from gen import KERNELS  # noqa: E402

ASSEMBLER = ROOT / "dv" / "asm" / "eelasm.py"
CHECKER = HERE / "check.py"
CASES = ROOT / "dv" / "tests" / "cases"


def packets_per_thread(log):
    counts = collections.Counter()
    for row in log.read_text().splitlines():
        if row.startswith("T"):
            counts[row.split()[0]] += 1
    return " ".join(f"{tid}={counts[tid]}" for tid in sorted(counts))


def main():
    parser = argparse.ArgumentParser(description="run the kernel cases on the ISS and check their outputs")
    parser.add_argument("--iss", required=True, help="eel_iss binary")
    parser.add_argument("--build", required=True, help="folder for images and logs")
    parser.add_argument("kernels", nargs="*", help="kernels to run (all when none is given)")
    args = parser.parse_args()

    failed = 0
    for name in args.kernels or list(KERNELS):
        work = pathlib.Path(args.build) / name
        work.mkdir(parents=True, exist_ok=True)
        log = work / "iss.log"
        steps = [
            [sys.executable, str(ASSEMBLER), str(CASES / f"{name}.eas"), "-o", str(work)],
            [args.iss, "--dir", str(work), "--log", str(log)],
            [sys.executable, str(CHECKER), str(log), str(work)],
        ]
        for step in steps:
            done = subprocess.run(step, capture_output=True, text=True)
            if done.returncode != 0:
                break
        verdict = (done.stdout + done.stderr).strip().splitlines()
        if done.returncode == 0:
            print(f"PASS {name}: packets {packets_per_thread(log)}")
        else:
            failed += 1
            print(f"FAIL {name}: " + "\n  ".join(verdict[:12]))
    print(f"{len(args.kernels or KERNELS) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
