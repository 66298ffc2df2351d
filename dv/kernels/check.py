#!/usr/bin/env python3
import argparse
import importlib
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from common import Memory  # noqa: E402
from gen import KERNELS  # noqa: E402


def read_config(path):
    config = {}
    for row in path.read_text().splitlines():
        key, _, value = row.partition("=")
        if value:
            config[key.strip()] = value.strip()
    return config


def main():
    parser = argparse.ArgumentParser(description="check kernel outputs rebuilt from a commit log")
    parser.add_argument("log", help="commit log of the ISS or the testbench")
    parser.add_argument("outdir", help="image folder written by the assembler")
    args = parser.parse_args()

    outdir = pathlib.Path(args.outdir)
    config = read_config(outdir / "config.txt")
    name = config.get("check")
    if not name:
        sys.exit(f"CHECK FAIL: {outdir / 'config.txt'} names no kernel (check=...)")
    if name not in KERNELS:
        sys.exit(f"CHECK FAIL: no model for '{name}'")
    module = importlib.import_module(name)

    initial = Memory.from_dmem(outdir / "dmem.txt")
    final = initial.copy()
    stores = final.apply_log(args.log)
    mismatches = module.check(initial, final, config)
    if mismatches:
        print(f"CHECK FAIL {name}: {len(mismatches)} problems after {stores} stores")
        for row in mismatches:
            print(f"  {row}")
        sys.exit(1)
    print(f"CHECK PASS {name}: {stores} stores")


if __name__ == "__main__":
    main()
