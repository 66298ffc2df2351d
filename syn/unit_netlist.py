#!/usr/bin/env python3
import re
import sys
from pathlib import Path


def plain(name):
    return re.sub(r"\W", "_", name)


def main():
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    text = source.read_text()

    # Yosys names each elaborated module type$path as an escaped identifier,
    # which link_design of OpenSTA cannot find, so every module gets a plain name.
    modules = set(re.findall(r"^module \\(\S+) ", text, re.M))
    if not modules:
        print(f"unit_netlist: no escaped module name in {source}", file=sys.stderr)
        sys.exit(1)
    text = re.sub(r"\\(\S+) ",
                  lambda match: plain(match.group(1)) + " " if match.group(1) in modules else match.group(0),
                  text)
    target.write_text(text)


if __name__ == "__main__":
    main()
