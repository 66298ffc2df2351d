#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "kernels"))
from common import TCM_SIZE, Memory  # noqa: E402
from gen import KERNELS  # noqa: E402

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
# interrupt lines, control tests and the reservation, which this testbench leaves out
UNSUPPORTED_KEYS = {"irq", "ctl", "debug", "debug_write", "step", "resume", "perf_clear", "resv"}

# case, mode, seed, data retry %, fetch retry %, spurious wake %, and the events of the data
# model that the run must see at least once
RUNS = [
    ("k_fir", 0, 1, 0, 0, 0, ()),
    ("k_fir", 1, 12, 10, 10, 2, ()),
    ("k_sad", 0, 11, 10, 10, 2, ()),
    ("k_sad", 1, 12, 10, 10, 2, ()),
    ("c_memop_shared", 0, 11, 10, 10, 2, ("lock_retries", "lock_retry_threads>=2")),
    ("c_memop_shared", 1, 12, 10, 10, 2, ("lock_retries", "lock_retry_threads>=2")),
    ("c_replay_other_thread", 0, 11, 10, 10, 2, ("bank_retries", "l2_misses")),
    ("c_replay_other_thread", 1, 12, 10, 10, 2, ("bank_retries", "l2_misses")),
    ("soak_9", 0, 11, 10, 10, 2, ("l2_miss_threads>=3", "lock_retries")),
    ("soak_9", 1, 12, 10, 10, 2, ("l2_miss_threads>=3", "lock_retries")),
    ("four_threads", 0, 1, 0, 0, 0, ()),
    ("four_threads", 1, 13, 10, 10, 2, ()),
]
STAT_RE = re.compile(r"\b(\w+)=([0-9a-f]+)\b")


def fail(message):
    print(f"gatesim: FAIL {message}")
    sys.exit(1)


# a time-out gives the code None
def run(cmd, log, timeout):
    with open(log, "w") as stream:
        try:
            result = subprocess.run(cmd, stdout=stream, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            stream.write(f"\n{Path(cmd[0]).name} timed out after {timeout} s\n")
            return None, log.read_text()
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


def compare(results, image, iss_text, mode, reads, config):
    problems = []
    threads = run_tests.split_threads(iss_text)
    masked_registers = run_tests.masked_registers(config)
    masked_words = {address & ~3 for address in run_tests.masked_addresses(config)}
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

    # registers read through the debug window, except those whose value depends on the
    # interleaving of threads
    started = [int(row.split()[0]) for row in (image / "threads.txt").read_text().splitlines()]
    for tid in started:
        if not threads.get(tid):
            problems.append(f"the ISS has no record of T{tid}")
            continue
        state = expected_state(threads[tid], tid, mode)
        names = ["pc"] + [name for (thread, name) in reads if thread == tid and name not in masked_registers]
        for name in names:
            value = seen.get((tid, name))
            if value is None:
                problems.append(f"T{tid} {name} was not read")
            elif value != f"{state[name]:08x}":
                problems.append(f"T{tid} {name} reads {value}, the ISS gives {state[name]:08x}")

    # memory words, from the image and the stores of the ISS log, and the final values that the
    # case gives for the masked words
    expected = run_tests.rebuild_memory(image, iss_text)
    words = {address & ~3 for address in expected} | set(memory)
    for address in sorted(words - masked_words):
        want = sum(expected.get(address + index, 0) << (8 * index) for index in range(4))
        have = memory.get(address, "00000000")
        if have != f"{want:08x}":
            problems.append(f"word {address:08x} is {have}, the ISS gives {want:08x}")
    for address, want in run_tests.expected_words(config):
        have = memory.get(address, "00000000")
        if have != f"{want:08x}":
            problems.append(f"word {address:08x} is {have}, the case expects {want:08x}")
    return problems


def kernel_check(results, image):
    # outputs of a kernel case against its NumPy model, from the memory of the netlist
    config = {}
    for row in (image / "config.txt").read_text().splitlines():
        key, _, value = row.partition("=")
        if value:
            config[key.strip()] = value.strip()
    name = config.get("check")
    if not name:
        return None, []
    if name not in KERNELS:
        return name, [f"no model for {name}"]
    initial = Memory.from_dmem(image / "dmem.txt")
    final = Memory()
    for line in results.splitlines():
        word = re.fullmatch(r"M ([0-9a-f]{8}) ([0-9a-fx]{8})", line)
        if not word or int(word.group(1), 16) >= TCM_SIZE:
            continue
        if "x" in word.group(2):
            return name, [f"word {word.group(1)} is {word.group(2)}, the model cannot be compared"]
        final.write(int(word.group(1), 16), int(word.group(2), 16), 4)
    module = importlib.import_module(name)
    return name, module.check(initial, final, config)


def soak_seed(case):
    if case.startswith(run_tests.SOAK_PREFIX) and case[len(run_tests.SOAK_PREFIX):].isdigit():
        return int(case[len(run_tests.SOAK_PREFIX):])
    return None


def is_case(case):
    return soak_seed(case) is not None or (run_tests.CASES / f"{case}.eas").is_file()


# a case of dv/tests/cases, or the random program that make soak runs for the seed
def case_source(case, folder):
    seed = soak_seed(case)
    if seed is None:
        source = run_tests.CASES / f"{case}.eas"
        return source if source.is_file() else None
    source = folder / f"{case}.eas"
    code, _ = run([sys.executable, str(run_tests.RANDPROG), "--seed", str(seed), "-o", str(source)]
                  + list(run_tests.soak_shape(seed)), folder / "randprog.log", 600)
    return source if code == 0 and source.is_file() else None


def run_stats(text):
    # counts of the fetch model and the data model, and the masks of threads by bit count
    stats = {}
    for line in text.splitlines():
        model = re.match(r"GATE INFO (fetch|dmem) ", line)
        if not model:
            continue
        for name, value in STAT_RE.findall(line):
            if name.endswith("_threads"):
                stats[name] = bin(int(value, 16)).count("1")
            else:
                stats[f"fetch_{name}" if model.group(1) == "fetch" else name] = int(value)
    return stats


def stat_problems(stats, dretry, iretry, needs):
    # injection or an event that did not happen would leave its paths unchecked
    names = ["fetch_requests", "fetch_retries", "requests", "bank_retries", "lock_retries", "l2_misses",
             "random_retries", "wakes", "locks", "unlocks", "l2_miss_threads", "lock_retry_threads"]
    missing = [name for name in names if name not in stats]
    if missing:
        return [f"the testbench printed no count of {', '.join(missing)}"]
    problems = []
    if dretry and stats["random_retries"] == 0:
        problems.append("no data retry was injected")
    if dretry and stats["wakes"] == 0:
        problems.append("no wake was sent")
    if iretry and stats["fetch_retries"] == 0:
        problems.append("no fetch retry was injected")
    if stats["locks"] != stats["unlocks"]:
        problems.append(f"{stats['locks']} locks and {stats['unlocks']} unlocks")
    for need in needs:
        name, _, least = need.partition(">=")
        least = int(least or 1)
        if stats.get(name, 0) < least:
            problems.append(f"{name} is {stats.get(name, 0)}, the run needs at least {least}")
    return problems


def run_case(binary, iss_binary, build, case, mode, seed, dretry, iretry, swake, needs):
    label = f"{case} mode {mode} seed {seed} dretry {dretry} iretry {iretry} swake {swake}"
    folder = build / f"{case}_m{mode}_s{seed}"
    image = folder / "image"
    image.mkdir(parents=True, exist_ok=True)
    source = case_source(case, folder)
    if not source:
        return label, [f"no case {case}"], 0
    code, _ = run([sys.executable, str(run_tests.ASSEMBLER), str(source), "-o", str(image)],
                  folder / "asm.log", 600)
    if code != 0:
        return label, [f"assembler failed, see {folder / 'asm.log'}"], 0
    config = run_tests.read_config(image)
    unsupported = sorted(UNSUPPORTED_KEYS & set(config))
    if unsupported:
        return label, [f"the testbench does not implement the keys {', '.join(unsupported)}"], 0
    iss_log = folder / "iss.log"
    iss_log.unlink(missing_ok=True)
    code, _ = run([str(iss_binary), "--dir", str(image), "--log", str(iss_log)], folder / "iss.out", 600)
    if code != 0 or not iss_log.is_file():
        return label, [f"ISS failed, see {folder / 'iss.out'}"], 0
    iss_text = iss_log.read_text()

    started = [int(row.split()[0]) for row in (image / "threads.txt").read_text().splitlines()]
    read_rows = register_reads(iss_text, started)
    reads_file = folder / "reads.txt"
    reads_file.write_text("".join(row + "\n" for row in read_rows))
    reads = [(int(row.split()[0]), row.split()[2]) for row in read_rows]
    results = folder / "results.txt"
    results.unlink(missing_ok=True)
    print(f"gatesim: running {label}", flush=True)
    begin = time.monotonic()
    code, text = run(["vvp", "-n", str(binary), f"+dir={image}", f"+out={results}", f"+reads={reads_file}",
                      f"+mode={mode}", f"+seed={seed}", f"+dretry={dretry}", f"+iretry={iretry}",
                      f"+swake={swake}", f"+max_cycles={MAX_CYCLES}"],
                     folder / "sim.log", RUN_TIMEOUT)
    seconds = time.monotonic() - begin
    lines = [f"  {line}" for line in text.splitlines() if line.startswith("GATE")]
    print(f"gatesim: {label}\n" + "\n".join(lines[:60]), flush=True)
    if code is None:
        return label, [f"vvp timed out after {RUN_TIMEOUT} s, see {folder / 'sim.log'}"], seconds
    verdict = [line for line in text.splitlines() if line.startswith("GATE PASS") or line.startswith("GATE FAIL")]
    if code != 0 or not verdict or not verdict[-1].startswith("GATE PASS"):
        return label, [f"the testbench did not pass, see {folder / 'sim.log'}"], seconds
    if not results.is_file():
        return label, ["the testbench wrote no results"], seconds

    problems = stat_problems(run_stats(text), dretry, iretry, needs)
    result_text = results.read_text()
    problems += compare(result_text, image, iss_text, mode, reads, config)
    kernel, mismatches = kernel_check(result_text, image)
    problems += [f"{kernel}: {row}" for row in mismatches]
    if kernel and not mismatches:
        print(f"gatesim: {label}, {kernel} outputs match the model", flush=True)
    return label, problems, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True, help="synthesized netlist of eel_core")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "gate")
    parser.add_argument("--jobs", type=int, default=1, help="runs at once")
    parser.add_argument("--case", help="one test case of dv/tests/cases, or soak_SEED for the random program of "
                        "make soak, instead of the run list")
    parser.add_argument("--mode", type=int, default=0, help="0 interleaved, 1 dynamic, with --case")
    parser.add_argument("--seed", type=int, default=1, help="with --case")
    parser.add_argument("--dretry", type=int, default=0, help="percentage of data requests retried, with --case")
    parser.add_argument("--iretry", type=int, default=0, help="percentage of fetches retried, with --case")
    parser.add_argument("--swake", type=int, default=0, help="chance per thread and cycle of a spurious wake")
    parser.add_argument("--need", action="append", default=[],
                        help="count of the data model that must reach a minimum (name or name>=N), with --case")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    models = [Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell" / name for name in CELL_MODELS]
    for path in [args.netlist] + models:
        if not path.is_file():
            fail(f"{path} not found")
    if args.case:
        runs = [(args.case, args.mode, args.seed, args.dretry, args.iretry, args.swake, tuple(args.need))]
    else:
        runs = RUNS
    for run_row in runs:
        if not is_case(run_row[0]):
            fail(f"no case {run_row[0]}")

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    code, text = run(["make", "-C", str(ROOT / "dv" / "iss"), f"BUILD={build / 'iss'}"],
                     build / "iss_build.log", 600)
    if code != 0:
        fail(f"ISS build failed, see {build / 'iss_build.log'}")

    # Icarus ignores the timing checks of the cell models and warns about them.
    binary = build / "tb_gate.vvp"
    binary.unlink(missing_ok=True)
    sources = ([ROOT / "rtl" / "eel_pkg.sv", ROOT / "dv" / "tb" / "tb_pkg.sv", args.netlist.resolve()] + models
               + [ROOT / "dv" / "gate" / "gate_dmem.sv", ROOT / "dv" / "gate" / "tb_gate.sv"])
    print(f"gatesim: compiling {args.netlist}", flush=True)
    code, text = run(["iverilog", "-g2012", "-o", str(binary)] + [str(path) for path in sources],
                     build / "compile.log", COMPILE_TIMEOUT)
    errors = [line for line in text.splitlines() if "error" in line.lower()]
    if code != 0 or errors or not binary.is_file():
        fail(f"iverilog failed, see {build / 'compile.log'}")

    # the longest runs come first in the list, so that two jobs finish close together
    failed = 0
    begin = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, binary, build / "iss" / "eel_iss", build, *run_row) for run_row in runs]
        for future in futures:
            label, problems, seconds = future.result()
            for line in problems[:20]:
                print(f"  {line}")
            if problems:
                failed += 1
                print(f"gatesim: FAIL {label}, {len(problems)} problems, {seconds:.0f} s", flush=True)
            else:
                print(f"gatesim: PASS {label}, registers and memory match the ISS, {seconds:.0f} s", flush=True)
    print(f"gatesim: {len(runs)} runs in {time.monotonic() - begin:.0f} s with {max(1, args.jobs)} jobs")
    if failed:
        fail(f"{failed} of {len(runs)} runs")
    print(f"gatesim: PASS {len(runs)} runs")


if __name__ == "__main__":
    main()
