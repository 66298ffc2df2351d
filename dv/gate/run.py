#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

CELL_MODELS = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
]
GPR_OFFSET = 0x080
CR_OFFSET = 0x100
COMPILE_TIMEOUT = 3600
RUN_TIMEOUT = 4 * 3600
MAX_CYCLES = 20000


def fail(message):
    print(f"gatesim: FAIL {message}")
    sys.exit(1)


def run(cmd, log, timeout):
    with open(log, "w") as stream:
        try:
            result = subprocess.run(cmd, stdout=stream, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            fail(f"{Path(cmd[0]).name} timed out after {timeout} s, see {log}")
    return result.returncode, log.read_text()


def expected_state(records, tid, mode):
    state = {f"r{n}": 0 for n in range(32)}
    state.update({f"c{n}": 0 for n in range(19)})
    state["c17"] = mode
    state["c18"] = tid
    preds = [0, 0, 0, 0]
    for row in records:
        for name, value in run_tests.WRITE_RE.findall(row + " "):
            value = int(value, 16)
            if re.fullmatch(r"r\d+", name):
                state[name] = value
            elif re.fullmatch(r"p[0-3]", name):
                preds[int(name[1])] = value
            elif name in run_tests.CR_NAMES:
                state[f"c{run_tests.CR_NAMES[name]}"] = value
    state["c4"] = preds[0] | preds[1] << 8 | preds[2] << 16 | preds[3] << 24
    state["pc"] = int(records[-1].split("-> ")[1], 16)
    return state


def register_reads(iss_text, started):
    # every register the thread writes, its SCHED and TID, and R0
    threads = run_tests.split_threads(iss_text)
    rows = []
    for tid in started:
        names = {"r0", "c17", "c18"}
        for row in threads.get(tid, []):
            for name, _ in run_tests.WRITE_RE.findall(row + " "):
                if re.fullmatch(r"r\d+", name):
                    names.add(name)
                elif re.fullmatch(r"p[0-3]", name):
                    names.add("c4")
                elif name in run_tests.CR_NAMES:
                    names.add(f"c{run_tests.CR_NAMES[name]}")
        for name in sorted(names, key=lambda item: (item[0], int(item[1:]))):
            base = GPR_OFFSET if name[0] == "r" else CR_OFFSET
            rows.append(f"{tid} {base + 4 * int(name[1:]):03x} {name}")
    return rows


def compare(results, image, iss_text, mode, reads):
    problems = []
    threads = run_tests.split_threads(iss_text)
    seen = {}
    memory = {}
    for line in results.splitlines():
        register = re.fullmatch(r"T(\d) (pc|[rc]\d+)=([0-9a-fx]{8})", line)
        word = re.fullmatch(r"M ([0-9a-f]{8}) ([0-9a-fx]{8})", line)
        if register:
            seen[(int(register.group(1)), register.group(2))] = register.group(3)
        elif word:
            memory[int(word.group(1), 16)] = word.group(2)
        else:
            problems.append(f"unparsed result line '{line}'")

    # registers read through the debug window
    started = [int(row.split()[0]) for row in (image / "threads.txt").read_text().splitlines()]
    for tid in started:
        if not threads.get(tid):
            problems.append(f"the ISS has no record of T{tid}")
            continue
        state = expected_state(threads[tid], tid, mode)
        names = ["pc"] + [name for (thread, name) in reads if thread == tid]
        for name in names:
            value = seen.get((tid, name))
            if value is None:
                problems.append(f"T{tid} {name} was not read")
            elif value != f"{state[name]:08x}":
                problems.append(f"T{tid} {name} reads {value}, the ISS gives {state[name]:08x}")

    # memory words, from the image and the stores of the ISS log
    expected = run_tests.rebuild_memory(image, iss_text)
    words = {address & ~3 for address in expected} | set(memory)
    for address in sorted(words):
        want = sum(expected.get(address + index, 0) << (8 * index) for index in range(4))
        have = memory.get(address, "00000000")
        if have != f"{want:08x}":
            problems.append(f"word {address:08x} is {have}, the ISS gives {want:08x}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True, help="synthesized netlist of eel_core")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "gate")
    parser.add_argument("--case", default="four_threads", help="test case in dv/tests/cases")
    parser.add_argument("--mode", type=int, default=0, help="0 interleaved, 1 dynamic")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    models = [Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell" / name for name in CELL_MODELS]
    for path in [args.netlist] + models:
        if not path.is_file():
            fail(f"{path} not found")
    case = run_tests.CASES / f"{args.case}.eas"
    if not case.is_file():
        fail(f"no case {args.case}")

    build = args.build.resolve()
    image = build / "image"
    image.mkdir(parents=True, exist_ok=True)
    code, text = run([sys.executable, str(run_tests.ASSEMBLER), str(case), "-o", str(image)],
                     build / "asm.log", 600)
    if code != 0:
        fail(f"assembler failed, see {build / 'asm.log'}")

    code, text = run(["make", "-C", str(ROOT / "dv" / "iss"), f"BUILD={build / 'iss'}"],
                     build / "iss_build.log", 600)
    if code != 0:
        fail(f"ISS build failed, see {build / 'iss_build.log'}")
    iss_log = build / "iss.log"
    code, text = run([str(build / "iss" / "eel_iss"), "--dir", str(image), "--log", str(iss_log)],
                     build / "iss.out", 600)
    if code != 0 or not iss_log.is_file():
        fail(f"ISS failed, see {build / 'iss.out'}")

    # Icarus ignores the timing checks of the cell models and warns about them.
    binary = build / "tb_gate.vvp"
    sources = [ROOT / "rtl" / "eel_pkg.sv", args.netlist.resolve()] + models + [ROOT / "dv" / "gate" / "tb_gate.sv"]
    print(f"gatesim: compiling {args.netlist}")
    code, text = run(["iverilog", "-g2012", "-o", str(binary)] + [str(path) for path in sources],
                     build / "compile.log", COMPILE_TIMEOUT)
    errors = [line for line in text.splitlines() if "error" in line.lower()]
    if code != 0 or errors or not binary.is_file():
        fail(f"iverilog failed, see {build / 'compile.log'}")

    started = [int(row.split()[0]) for row in (image / "threads.txt").read_text().splitlines()]
    read_rows = register_reads(iss_log.read_text(), started)
    reads_file = build / "reads.txt"
    reads_file.write_text("".join(row + "\n" for row in read_rows))
    reads = [(int(row.split()[0]), row.split()[2]) for row in read_rows]
    results = build / "results.txt"
    results.unlink(missing_ok=True)
    print(f"gatesim: running {args.case} in mode {args.mode}")
    code, text = run(["vvp", "-n", str(binary), f"+dir={image}", f"+out={results}", f"+reads={reads_file}", f"+mode={args.mode}",
                      f"+max_cycles={MAX_CYCLES}"],
                     build / "sim.log", RUN_TIMEOUT)
    for line in text.splitlines():
        if line.startswith("GATE"):
            print(f"  {line}")
    verdict = [line for line in text.splitlines() if line.startswith("GATE PASS") or line.startswith("GATE FAIL")]
    if code != 0 or not verdict or not verdict[-1].startswith("GATE PASS"):
        fail(f"the testbench did not pass, see {build / 'sim.log'}")
    if not results.is_file():
        fail("the testbench wrote no results")

    problems = compare(results.read_text(), image, iss_log.read_text(), args.mode, reads)
    for line in problems[:20]:
        print(f"  {line}")
    if problems:
        fail(f"{len(problems)} differences from the ISS")
    print(f"gatesim: PASS {args.case} mode {args.mode}, registers and memory match the ISS")


if __name__ == "__main__":
    main()
