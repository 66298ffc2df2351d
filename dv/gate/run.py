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
# control tests other than step and debug, and the checks that need the timed log of the trace,
# which the netlist does not build
UNSUPPORTED_KEYS = {"ctl", "halt_mask", "resume", "perf_clear", "expect_abandon", "issue_gap", "progress",
                    "error_beats_retry", "expect_wakes", "resv_interval"}

# case, mode, seed, data retry %, fetch retry %, spurious wake %, the events of the data model
# that the run must see at least once, and the address that only the interrupt handler accesses
RUNS = [
    ("k_fir", 0, 1, 0, 0, 0, ()),
    ("k_fir", 1, 12, 10, 10, 2, ()),
    ("i_irq_latency", 1, 1, 0, 0, 0, (), {"entry_mark": 0xE000}),
    ("i_irq_latency", 0, 1, 0, 0, 0, (), {"entry_mark": 0xE000}),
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
    ("a_step", 0, 1, 0, 0, 0, ()),
    ("a_step", 1, 12, 10, 10, 2, ()),
    ("a_debug_regs", 0, 1, 0, 0, 0, ()),
    ("a_debug_regs", 1, 12, 10, 10, 2, ()),
]
STAT_RE = re.compile(r"\b(\w+)=([0-9a-f]+)\b")
WINDOW = {f"r{n}" for n in range(32)} | {f"c{n}" for n in range(19) if n != 11}
STEP_RE = re.compile(r"GATE STEP T(\d) n=(\d+) (pc|[rc]\d+)=([0-9a-fx]{8})")
DEBUG_RE = re.compile(r"GATE DEBUG T(\d) (pc|[rc]\d+)=([0-9a-fx]{8})")
DLOG_RE = re.compile(r"(\d+) T(\d) p(\d) code=(\d) we=(\d) lock=(\d) unlock=(\d) addr=([0-9a-f]{8}) bytes=(\d+)")
CR_OF = dict(run_tests.CR_NAMES)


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


def final_state(records, tid, sched, size):
    state = run_tests.window_state(records, tid, len(records), size)
    state["c17"] = sched
    state["pc"] = int(records[-1].split("-> ")[1], 16)
    return state


def register_reads(iss_text, started, window_threads=(), extra=()):
    # every register the thread writes, its SCHED and TID, and R0, or the whole window for a thread
    # that takes interrupts, whose handler the plain ISS log does not show
    threads = run_tests.split_threads(iss_text)
    rows = []
    for tid in started:
        names = {"r0", "c17", "c18"} | {name for thread, name in extra if thread == tid}
        if tid in window_threads:
            names |= WINDOW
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


def compare(results, image, iss_text, sched, reads, config, overrides):
    problems = []
    threads = run_tests.split_threads(iss_text)
    size = run_tests.packet_sizes(image)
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
        state = final_state(threads[tid], tid, sched, size)
        state.update(overrides.get(tid, {}))
        names = ["pc"] + [name for (thread, name) in reads if thread == tid and name not in masked_registers]
        for name in names:
            value = seen.get((tid, name))
            if value is None:
                problems.append(f"T{tid} {name} was not read")
            elif state[name] is None:
                continue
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


# The data log as the port log of the core testbench, for the lock_wait check of dv/run_tests.py.
# Every request is answered two cycles after the cycle of its row, and the rows are in request
# order, which is answer order.
def port_rows(dlog_text):
    kinds = {(0, 0, 0): "read", (1, 0, 0): "write", (0, 1, 0): "lock", (1, 0, 1): "unlock"}
    sizes = {1: "b", 2: "h", 4: "w", 8: "d"}
    codes = {0: "ok", 1: "retry", 2: "error"}
    rows = []
    for line in dlog_text.splitlines():
        match = DLOG_RE.fullmatch(line)
        if not match:
            raise ValueError(f"unparsed data log line '{line}'")
        cycle, tid, port, code, we, lock, unlock = (int(match.group(index)) for index in range(1, 8))
        kind = kinds.get((we, lock, unlock))
        if kind is None or code not in codes or int(match.group(9)) not in sizes:
            raise ValueError(f"data log line '{line}' has no port log row")
        rows.append(f"{cycle + 2} T{tid} p{port} {kind} {match.group(8)} {sizes[int(match.group(9))]} "
                    f"{codes[code]}\n")
    return "".join(rows)


def irq_items(config):
    items = []
    for item in config.get("irq", "").split(","):
        if item.strip():
            items.append([int(field, 0) for field in item.split(":")])
    return items


# every step against the ISS state after as many records of the thread, from its start address
def step_problems(text, threads, tid, count, sched, size, listed):
    records = threads.get(tid, [])
    if len(records) < count:
        return [f"step: the ISS has {len(records)} records of T{tid}, {count} steps were made"]
    problems = []
    printed = {}
    for line in text.splitlines():
        if not line.startswith("GATE STEP "):
            continue
        match = STEP_RE.fullmatch(line)
        if not match:
            problems.append(f"step: unparsed row '{line}'")
            continue
        thread, number, name, value = int(match.group(1)), int(match.group(2)), match.group(3), match.group(4)
        if thread != tid or not 1 <= number <= count:
            problems.append(f"step: unexpected row '{line}'")
            continue
        state = run_tests.window_state(records, tid, number, size)
        state["c17"] = sched
        state["pc"] = int(records[number - 1].split("-> ")[1], 16)
        printed.setdefault(number, set()).add(name)
        if name not in state:
            problems.append(f"step {number}: T{tid} {name} is not in the window")
        elif state[name] is not None and value != f"{state[name]:08x}":
            problems.append(f"step {number}: T{tid} {name} reads {value}, the ISS gives {state[name]:08x}")
    complete = [number for number in range(1, count + 1) if printed.get(number) == {"pc"} | set(listed)]
    if len(complete) != count:
        problems.append(f"step: {len(complete)} of {count} steps printed PC and the {len(listed)} listed registers")
    return problems


# The window of a thread halted at its first wait, where the plain ISS log of the thread ends, against
# the ISS state after those records. The replay goes on past the wait, so the registers that the
# window writes and the thread does not write again end at the written value.
def debug_problems(text, plain, replay, tid, sched, size, writes):
    rows = {}
    for line in text.splitlines():
        if not line.startswith("GATE DEBUG "):
            continue
        match = DEBUG_RE.fullmatch(line)
        if not match or int(match.group(1)) != tid:
            return [f"debug: unparsed row '{line}'"], {}
        rows[match.group(2)] = match.group(3)
    if set(rows) != WINDOW | {"pc"}:
        return [f"debug: the window lists {len(rows)} values, {len(WINDOW) + 1} expected"], {}
    count = len(plain.get(tid, []))
    records = replay.get(tid, [])
    if count == 0 or len(records) < count:
        return [f"debug: the ISS has {len(records)} records of T{tid}, the window was read after {count}"], {}
    state = run_tests.window_state(records, tid, count, size)
    state["c17"], problem = run_tests.expected_sched(replay, tid, count, sched, "")
    state["pc"] = int(records[count - 1].split("-> ")[1], 16)
    problems = [problem] if problem else []
    for name, value in sorted(rows.items()):
        if state[name] is not None and value != f"{state[name]:08x}":
            problems.append(f"debug: T{tid} {name} reads {value} after {count} records, the ISS gives "
                            f"{state[name]:08x}")
    later = set()
    for row in records[count:]:
        for name, _ in run_tests.WRITE_RE.findall(row + " "):
            later.add(f"c{CR_OF[name]}" if name in CR_OF else "c4" if re.fullmatch(r"p[0-3]", name) else name)
    overrides = {name: value for name, value in writes.items() if name not in later}
    return problems, overrides


def debug_writes(config):
    writes = {}
    for item in config.get("debug_write", "").split(","):
        if item.strip():
            name, _, value = item.strip().partition(":")
            writes[name] = int(value, 16)
    return writes


# Writes of a thread answered OK, grouped by cycle, leaving out the requests of the two cycles after a
# request of the thread that was not answered OK, because they belong to younger packets that the
# park removes.
def gate_store_groups(dlog_text, tid):
    cycles = {}
    for line in dlog_text.splitlines():
        match = DLOG_RE.fullmatch(line)
        if not match:
            raise ValueError(f"unparsed data log line '{line}'")
        if int(match.group(2)) == tid:
            cycles.setdefault(int(match.group(1)), []).append(match)
    groups = []
    blocked = set()
    for cycle in sorted(cycles):
        if cycle in blocked:
            continue
        rows = cycles[cycle]
        if any(int(row.group(4)) != 0 for row in rows):
            blocked |= {cycle + 1, cycle + 2}
            continue
        stores = tuple(sorted((int(row.group(8), 16), int(row.group(9))) for row in rows if row.group(5) == "1"))
        if stores:
            groups.append(stores)
    return groups


# stores of each record of a thread in an ISS log, with the index of the record
def iss_store_groups(records):
    groups = []
    for index, row in enumerate(records):
        if " C " not in row:
            continue
        stores = tuple(sorted((int(address, 16), run_tests.STORE_BYTES[kind])
                              for address, kind, _ in run_tests.STORE_RE.findall(row)))
        if stores:
            groups.append((index, stores))
    return groups


def run_replay(iss_binary, image, folder, rtl_rows, resumes, name):
    rtl_log = folder / f"{name}.rtl"
    rtl_log.write_text("".join(row + "\n" for row in rtl_rows))
    log = folder / f"{name}.log"
    log.unlink(missing_ok=True)
    cmd = [str(iss_binary), "--dir", str(image), "--log", str(log), "--irq-log", str(rtl_log)]
    for tid in resumes:
        cmd += ["--resume", str(tid)]
    code, text = run(cmd, folder / f"{name}.out", 600)
    return code, log.read_text() if log.is_file() else "", text


# The trace is not built in the netlist, so the position of each interrupt entry is found from the
# writes of the thread. The entry comes before the handler's write to the entry mark and after the
# write before it. Each position of that span is tried in the ISS replay, earliest first, and the
# first that the replay accepts and that gives the same writes up to the mark is kept. The replay
# rejects an entry where STATUS.IE is clear. Positions between two writes give the same registers
# apart from ELR, which the final comparison leaves out after an interrupt entry, as the RTL runner
# does.
def replay_entries(iss_binary, image, folder, dlog_text, config, mark, resume_rows, resumes):
    items = irq_items(config)
    rows = list(resume_rows)
    code, text, out = run_replay(iss_binary, image, folder, rows, resumes, "replay0")
    if code != 0:
        return None, [f"ISS replay without entries exited with {code}: {out.strip()[-200:]}"], 0
    entries = 0
    for tid in sorted({item[1] for item in items}):
        lines = [item[0] for item in items if item[1] == tid]
        if len(lines) != 1:
            return None, [f"T{tid} has {len(lines)} lines, which its writes cannot tell apart"], entries
        try:
            gate = gate_store_groups(dlog_text, tid)
        except ValueError as problem:
            return None, [str(problem)], entries
        marks = [index for index, group in enumerate(gate) if any(address == mark for address, _ in group)]
        others = [row for row in rows if not row.startswith(f"T{tid} ")]
        for count, position in enumerate(marks):
            records = run_tests.split_threads(text).get(tid, [])
            iss = iss_store_groups(records)
            if [group for _, group in iss[:position]] != gate[:position]:
                return None, [f"T{tid} writes differ from the ISS before entry {count + 1}"], entries
            low = iss[position - 1][0] + 1 if position else 0
            high = iss[position][0] if position < len(iss) else len(records)
            accepted = False
            for place in range(low, high + 1):
                pc = int(records[place - 1].split("-> ")[1], 16) if place else start_pc(image, tid)
                trial = others + records[:place] + [f"T{tid} {pc:08x} X {0x80 + lines[0]:04x} -> 00000000"]
                code, trial_text, _ = run_replay(iss_binary, image, folder, trial, resumes,
                                                 f"replay_T{tid}_{count + 1}")
                if code != 0:
                    continue
                trial_groups = iss_store_groups(run_tests.split_threads(trial_text).get(tid, []))
                if [group for _, group in trial_groups[:position + 1]] == gate[:position + 1]:
                    rows, text = trial, trial_text
                    accepted = True
                    entries += 1
                    break
            if not accepted:
                return None, [f"no position from record {low} to {high} of T{tid} fits entry {count + 1}"], entries
        final = iss_store_groups(run_tests.split_threads(text).get(tid, []))
        if [group for _, group in final] != gate:
            return None, [f"T{tid} writes differ from the ISS replay with {len(marks)} entries"], entries
    return text, [], entries


def start_pc(image, tid):
    for row in (image / "threads.txt").read_text().splitlines():
        fields = row.split()
        if int(fields[0]) == tid:
            return int(fields[1], 16)
    return 0


def run_case(binary, iss_binary, build, case, mode, seed, dretry, iretry, swake, needs, options=None):
    options = options or {}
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
    if "irq" in config and "entry_mark" not in options:
        return label, ["an interrupt case needs the address of its entry mark"], 0
    iss_log = folder / "iss.log"
    iss_log.unlink(missing_ok=True)
    code, _ = run([str(iss_binary), "--dir", str(image), "--log", str(iss_log)], folder / "iss.out", 600)
    if code != 0 or not iss_log.is_file():
        return label, [f"ISS failed, see {folder / 'iss.out'}"], 0
    iss_text = iss_log.read_text()
    plain = run_tests.split_threads(iss_text)
    size = run_tests.packet_sizes(image)
    sched = run_tests.sched_value(config, run_tests.Run(mode, seed))

    # plusargs of the keys
    extra = []
    if "resv" in config:
        extra.append(f"+resv={int(config['resv'], 0)}")
    irq_threads = set()
    if "irq" in config:
        items = irq_items(config)
        irq_threads = {item[1] for item in items}
        (folder / "irq.txt").write_text("".join(" ".join(str(field) for field in item) + "\n" for item in items))
        extra += [f"+irq={folder / 'irq.txt'}", f"+entry_mark={options['entry_mark']:08x}"]
    step_thread = None
    if "step" in config:
        step_thread, _, step_count = config["step"].partition(":")
        step_thread, step_count = int(step_thread), int(step_count)
        extra += [f"+step_thread={step_thread}", f"+step_count={step_count}"]
    debug_thread = None
    writes = debug_writes(config)
    if "debug" in config:
        debug_thread = int(config["debug"])
        offsets = [(GPR_OFFSET if name[0] == "r" else CR_OFFSET) + 4 * int(name[1:]) for name in writes]
        (folder / "debug_writes.txt").write_text(
            "".join(f"{offset:03x} {value:08x}\n" for offset, value in zip(offsets, writes.values())))
        extra += [f"+debug={debug_thread}", f"+debug_writes={folder / 'debug_writes.txt'}"]
    dlog = folder / "dmem.log"
    dlog.unlink(missing_ok=True)
    extra.append(f"+dlog={dlog}")

    started = [int(row.split()[0]) for row in (image / "threads.txt").read_text().splitlines()]
    window_extra = [(debug_thread, name) for name in writes] if debug_thread is not None else []
    read_rows = register_reads(iss_text, started, irq_threads, window_extra)
    reads_file = folder / "reads.txt"
    reads_file.write_text("".join(row + "\n" for row in read_rows))
    reads = [(int(row.split()[0]), row.split()[2]) for row in read_rows]
    results = folder / "results.txt"
    results.unlink(missing_ok=True)
    print(f"gatesim: running {label}", flush=True)
    begin = time.monotonic()
    code, text = run(["vvp", "-n", str(binary), f"+dir={image}", f"+out={results}", f"+reads={reads_file}",
                      f"+mode={mode}", f"+seed={seed}", f"+dretry={dretry}", f"+iretry={iretry}",
                      f"+swake={swake}", f"+max_cycles={MAX_CYCLES}"] + extra,
                     folder / "sim.log", RUN_TIMEOUT)
    seconds = time.monotonic() - begin
    lines = [f"  {line}" for line in text.splitlines()
             if line.startswith("GATE") and not line.startswith(("GATE STEP", "GATE DEBUG"))]
    print(f"gatesim: {label}\n" + "\n".join(lines[:60]), flush=True)
    if code is None:
        return label, [f"vvp timed out after {RUN_TIMEOUT} s, see {folder / 'sim.log'}"], seconds
    verdict = [line for line in text.splitlines() if line.startswith("GATE PASS") or line.startswith("GATE FAIL")]
    if code != 0 or not verdict or not verdict[-1].startswith("GATE PASS"):
        return label, [f"the testbench did not pass, see {folder / 'sim.log'}"], seconds
    if not results.is_file() or not dlog.is_file():
        return label, ["the testbench wrote no results or no data log"], seconds

    problems = stat_problems(run_stats(text), dretry, iretry, needs)
    if "lock_wait" in config:
        port_log = folder / "ports.log"
        try:
            port_log.write_text(port_rows(dlog.read_text()))
        except ValueError as problem:
            return label, problems + [f"lock_wait: {problem}"], seconds
        waited, summary = run_tests.lock_wait_problems(config, run_tests.Run(mode, seed), port_log)
        problems += waited
        if summary:
            print(f"gatesim: {label}, {summary}", flush=True)
    if step_thread is not None:
        if f"GATE INFO stepped T{step_thread} {step_count} packets" not in text:
            problems.append("the steps did not finish")
        problems += step_problems(text, plain, step_thread, step_count, sched, size,
                                  [name for thread, name in reads if thread == step_thread])

    # the reference: the plain ISS log, or its replay past the debug wait and with the entries
    reference = iss_text
    resume_rows = []
    if debug_thread is not None:
        # one record past the wait lets the replay go on from it through the resume
        records = plain.get(debug_thread, [])
        if not records:
            return label, problems + [f"the ISS has no record of T{debug_thread}"], seconds
        after = int(records[-1].split("-> ")[1], 16)
        resume_rows = records + [f"T{debug_thread} {after:08x} C -> {after:08x}"]
    if irq_threads:
        reference, replay_problems, entries = replay_entries(
            iss_binary, image, folder, dlog.read_text(), config, options["entry_mark"], resume_rows,
            [debug_thread] if resume_rows else [])
        problems += replay_problems
        if reference is None:
            return label, problems, seconds
        if entries == 0:
            problems.append("no interrupt entry was taken")
        print(f"gatesim: {label}, {entries} interrupt entries replayed", flush=True)
    elif resume_rows:
        code, reference, out = run_replay(iss_binary, image, folder, resume_rows, [debug_thread], "replay")
        if code != 0:
            return label, problems + [f"ISS replay exited with {code}: {out.strip()[-200:]}"], seconds
    overrides = {}
    if debug_thread is not None:
        window_problems, written = debug_problems(text, plain, run_tests.split_threads(reference), debug_thread,
                                                  sched, size, writes)
        problems += window_problems
        overrides[debug_thread] = written

    result_text = results.read_text()
    problems += compare(result_text, image, reference, sched, reads, config, overrides)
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
    parser.add_argument("--entry-mark", type=lambda text: int(text, 16),
                        help="hex address that only the interrupt handler writes, with --case")
    parser.add_argument("--only", action="append", default=[],
                        help="the runs of the list of this case only, may be repeated")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    models = [Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell" / name for name in CELL_MODELS]
    for path in [args.netlist] + models:
        if not path.is_file():
            fail(f"{path} not found")
    if args.case:
        options = {"entry_mark": args.entry_mark} if args.entry_mark is not None else {}
        runs = [(args.case, args.mode, args.seed, args.dretry, args.iretry, args.swake, tuple(args.need), options)]
    elif args.only:
        runs = [run_row for run_row in RUNS if run_row[0] in args.only]
        if {run_row[0] for run_row in runs} != set(args.only):
            fail(f"the list holds no run of {', '.join(sorted(set(args.only) - {row[0] for row in runs}))}")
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
