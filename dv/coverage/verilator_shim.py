#!/usr/bin/env python3
import os
import stat
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

# bind modules added when the build holds their target
BINDS = {"eel_core.sv": HERE / "eel_cover.sv", "eel_sched.sv": HERE / "eel_cover_sched.sv"}

# Lint is the job of the lint targets. A warning must not stop a measurement.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-Wno-fatal"]


def option(args, names, default=None):
    for index, arg in enumerate(args[:-1]):
        if arg in names:
            return args[index + 1]
    return default


def main():
    real = os.environ["EEL_COV_VERILATOR"]
    args = sys.argv[1:]
    if "--lint-only" in args or not {"--binary", "--build"} & set(args):
        os.execv(real, [real] + args)

    top = option(args, ("--top-module", "--top"))
    mdir = Path(option(args, ("--Mdir", "-Mdir"), "obj_dir"))
    mdir.mkdir(parents=True, exist_ok=True)

    sources = {Path(arg).name for arg in args}
    extra = COVERAGE_FLAGS + [str(path) for name, path in BINDS.items() if name in sources]
    code = subprocess.call([real] + args + extra)
    if code != 0:
        return code

    out = option(args, ("-o",), f"V{top}")
    binary = Path(out) if Path(out).is_absolute() else mdir / out
    if not binary.is_file():
        print(f"coverage shim: no binary at {binary}", file=sys.stderr)
        return 1

    # The unit makefiles run their binaries with fixed arguments from their own
    # folder, where every run would overwrite one coverage.dat. The binary is
    # wrapped so that each run writes its own file into the data folder.
    data_dir = Path(os.environ["EEL_COV_DATA"])
    data_dir.mkdir(parents=True, exist_ok=True)
    real_binary = binary.with_name(binary.name + ".real")
    binary.replace(real_binary)
    binary.write_text(
        "#!/bin/sh\n"
        f"data=$(mktemp --suffix=.dat '{data_dir}/{binary.name}.XXXXXX')\n"
        f"exec '{real_binary}' \"$@\" \"+verilator+coverage+file+$data\"\n")
    binary.chmod(binary.stat().st_mode | stat.S_IXUSR | stat.S_IXGRP | stat.S_IXOTH)
    return 0


if __name__ == "__main__":
    sys.exit(main())
