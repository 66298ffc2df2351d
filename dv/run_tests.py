#!/usr/bin/env python3
import argparse
import concurrent.futures
import fcntl
import os
import random
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path
from typing import NamedTuple

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
CASES = DV / "tests" / "cases"
KNOWN_ISSUES = DV / "tests" / "known_issues.txt"
BUILD = ROOT / "build"
TB_BUILD = BUILD / "tb"
BIN_BUILD = BUILD
ISS_BUILD = BIN_BUILD / "iss"
ASSEMBLER = DV / "asm" / "eelasm.py"
RANDPROG = DV / "asm" / "randprog.py"
KERNEL_CHECK = DV / "kernels" / "check.py"

RUN_TIMEOUT = 1800

# Every variable without an initial value starts from a value drawn from the seed of the
# run, so a rerun with the same +seed starts from the same state.
X_INITIAL = ["--x-initial", "unique"]


def initial_state(seed):
    return ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
TWO_THREAD_RANDOM_NAMES = set()
BUILD_TIMEOUT = 3600



@dataclass(frozen=True)
class Run:
    mode: int
    seed: int
    dretry: int = 0
    iretry: int = 0
    swake: int = 0
    inject_threads: int = 0xF
    reset_at: int = 0
    extra: tuple = ()
    lock_wait: bool = True

    @property
    def tag(self):
        text = f"m{self.mode}_s{self.seed}_d{self.dretry}_i{self.iretry}_w{self.swake}"
        if self.inject_threads != 0xF:
            text += f"_t{self.inject_threads:x}"
        if self.reset_at:
            text += f"_r{self.reset_at}"
        for item in self.extra:
            text += "_" + re.sub(r"[^0-9a-z]+", "", item.split("=")[0]) + item.split("=")[-1]
        return text

    @property
    def label(self):
        text = (f"mode={self.mode} seed={self.seed} dretry={self.dretry} iretry={self.iretry} "
                f"swake={self.swake}")
        if self.inject_threads != 0xF:
            text += f" inject_threads={self.inject_threads:x}"
        if self.reset_at:
            text += f" reset_at={self.reset_at}"
        if self.extra:
            text += " " + " ".join(self.extra)
        return text

    def plusargs(self):
        args = [f"+mode={self.mode}", f"+seed={self.seed}", f"+dretry={self.dretry}",
                f"+iretry={self.iretry}", f"+swake={self.swake}",
                f"+inject_threads={self.inject_threads:x}"]
        if self.reset_at:
            args += [f"+reset_at={self.reset_at}", "+stale_rsp=1"]
        return args + list(self.extra) + initial_state(self.seed)


class Row(NamedTuple):
    name: str
    label: str
    passed: bool
    detail: str
    problems: tuple = ()

    def failures(self):
        return self.problems or (self.detail,)


QUICK_RUNS = [Run(0, 1), Run(1, 1)]
INJECTED_RUNS = [
    Run(0, 11, 10, 10, 2),
    Run(1, 12, 10, 10, 2),
    Run(0, 13, 30, 0, 5),
    Run(1, 14, 0, 30, 0),
]
FULL_RUNS = QUICK_RUNS + INJECTED_RUNS

# reset in mid-traffic, on cases that touch l2 so that a thread is parked on a fill
RESET_RUNS = [
    Run(0, 21, 10, 5, 0, reset_at=30),
    Run(1, 22, 10, 5, 0, reset_at=45),
]
RESET_CASES = ("rand_", "store_l2")

# reset between the two passes of a memop, after its lock-read was answered OK, also run by
# every case with lock_wait so that its check starts again at the reset
LOCK_RESET_CASE = "c_memop_shared"
LOCK_WAIT_KEY_RE = re.compile(r"\s*\.config\s+lock_wait=")
LOCK_RESET_EXTRA = ("+reset_on_lock=1",)
LOCK_RESET_RUNS = [
    Run(0, 61, 5, 5, 0, reset_at=20, extra=LOCK_RESET_EXTRA),
    Run(1, 62, 5, 5, 0, reset_at=60, extra=LOCK_RESET_EXTRA),
]

# measurement runs, where the reserved thread of m_resv gets no injected retry
MAC_CASE = "k_fir"
MAC_RUN = Run(0, 1)
MAC_TARGET = 0.90
DYN_CASE = "m_dyn_chain"
DYN_RUNS = [Run(0, 1), Run(1, 1)]
DYN_TARGET = 1.8
RESV_CASE = "m_resv"
RESV_RUNS = [Run(0, 31, 10, 10, 2, inject_threads=0xE), Run(1, 32, 10, 10, 2, inject_threads=0xE)]
RESV_TARGET = 4
IRQ_CASE = "i_irq_latency"
IRQ_EXTRA = ("+irq_jitter=60", "+vec_retry=50")
IRQ_RUNS = [Run(0, 51, 10, 10, 2, extra=IRQ_EXTRA), Run(1, 52, 10, 10, 2, extra=IRQ_EXTRA)]
IRQ_TARGET = 12
# cycles from the issue of a packet in S to its trace record, the cycle after its W
ISSUE_TO_RECORD = 6
FAIR_CASE = "m_fetch_fair"
FAIR_EXTRA = ("+note_fetch=1",)
FAIR_RUNS = [Run(0, 71, 0, 30, 0, extra=FAIR_EXTRA), Run(1, 72, 0, 30, 0, extra=FAIR_EXTRA)]
MEASURE_RUNS = {MAC_CASE: [MAC_RUN], DYN_CASE: DYN_RUNS, RESV_CASE: RESV_RUNS, IRQ_CASE: IRQ_RUNS,
                FAIR_CASE: FAIR_RUNS}
MEASURE_CASES = tuple(MEASURE_RUNS)
# measurements without a bound in the specification
UNBOUNDED = ("fetch_fairness",)

# own turns in interleaved mode, checked with turn_interval while every other thread is retried
TURN_SEED = 35
TURN_KEY_RE = re.compile(r"\s*\.config\s+turn_interval=(\S+)")

# halt and restart, and mode and reservation changes, in mid-traffic
CONTROL_RUNS = [
    Run(0, 41, 10, 10, 2, extra=("+ctl=halt",)),
    Run(1, 42, 10, 10, 2, extra=("+ctl=halt",)),
    Run(0, 43, 5, 5, 0, extra=("+ctl=sched",)),
    Run(1, 44, 5, 5, 0, extra=("+ctl=sched",)),
]
CONTROL_CASES = ("rand_", "four_threads", "loop_threads")

# reads of ID that overlap the writes of the control port
OVERLAP_RUNS = [
    Run(0, 81, 5, 5, 0, extra=("+axi_overlap=50",)),
    Run(1, 82, 5, 5, 0, extra=("+axi_overlap=50",)),
]
OVERLAP_CASES = ("a_",)

# a second read or write presented while the first one's response is held back
SECOND_RUNS = [
    Run(0, 91, 5, 5, 0, extra=("+axi_second=50",)),
    Run(1, 92, 5, 5, 0, extra=("+axi_second=50",)),
]
SECOND_CASES = ("a_",)

# the core built with two threads: the t2_ cases, which start, reserve, route to or read the
# window of the missing threads 2 and 3, and the first random program, whose threads 2 and 3
# are then not started, with injection, and the listed cases, which use threads 0 and 1 only,
# once in each mode
FULL_THREADS = 4
TWO_THREADS = 2
TWO_THREAD_PREFIX = "t2_"
TWO_THREAD_CASES = ("a_debug_regs", "a_irq_route", "a_step", "c_memop_trap", "c_mode_switch_park",
                    "i_irq_cancel", "i_irq_loop", "i_irq_wait", "m_dyn_chain", "memop", "hwloop")
TWO_THREAD_RANDOM = 1
TWO_THREAD_RUNS = QUICK_RUNS + INJECTED_RUNS[:2]
# thread 1 reserved, with retries and spurious wakes for thread 0 only
TWO_THREAD_RESV_CASE = "t2_resv"
TWO_THREAD_RESV_RUNS = [Run(0, 33, 10, 10, 2, inject_threads=0x1),
                        Run(1, 34, 10, 10, 2, inject_threads=0x1)]
TWO_THREAD_SUFFIX = "@t2"

# soak programs: the shape of a program follows from its seed, so a seed on the command line
# is enough to repeat it. Rows 8 to 15 add the later shapes to rows 0 to 7, rows 16 and 17
# hold the interrupt traffic of the reserved thread, and rows 18 and 19 the streaming loops.
# Seeds below SOAK_TRAFFIC_FIRST keep the sixteen rows and seeds below SOAK_STREAM_FIRST the
# eighteen rows that they were run with.
ALL_SHAPES = ("--memops", "--vector", "--loops", "--addressing")
LATER_SHAPES = ("--shared", "--duplex", "--brev", "--calls")
SOAK_SHAPES = [
    (),
    ("--memops", "--vector"),
    ("--loops", "--addressing", "--irq"),
    ALL_SHAPES + ("--irq", "--packets", "150"),
    ("--threads", "2") + ALL_SHAPES + ("--packets", "150"),
    ("--threads", "1") + ALL_SHAPES + ("--irq", "--packets", "200"),
    ("--threads", "3", "--memops", "--loops", "--packets", "100"),
    ("--vector", "--addressing", "--packets", "100"),
    LATER_SHAPES,
    ("--memops", "--vector", "--shared", "--duplex"),
    ("--loops", "--addressing", "--irq", "--brev", "--calls"),
    ALL_SHAPES + ("--irq", "--packets", "150") + LATER_SHAPES,
    ("--threads", "2") + ALL_SHAPES + ("--packets", "150", "--shared", "--calls"),
    ("--threads", "1") + ALL_SHAPES + ("--irq", "--packets", "200", "--duplex", "--brev",
                                       "--calls"),
    ("--threads", "3", "--memops", "--loops", "--packets", "100", "--shared", "--duplex"),
    ("--vector", "--addressing", "--packets", "100", "--duplex", "--brev", "--calls"),
    ("--traffic",),
    ("--traffic", "--memops", "--vector", "--addressing", "--duplex"),
    ("--stream",),
    ALL_SHAPES + ("--irq", "--packets", "150", "--stream") + LATER_SHAPES,
]
SOAK_TRAFFIC_FIRST = 7_000_000
SOAK_EARLIER_ROWS = 16
SOAK_STREAM_FIRST = 8_100_000
SOAK_TRAFFIC_ROWS = 18
MEMOP_SHAPES = ("--memops", "--shared")
# the lock_wait bound needs waits that end only when the access is served, which an interrupt
# entry breaks, and a halt or a reservation of the control tests
SOAK_ENTRY_SHAPES = ("--irq", "--traffic")
SOAK_CONTROL_TESTS = ("+ctl=halt", "+ctl=sched")
SOAK_PREFIX = "soak_"
GENERATED_PREFIXES = ("rand_", SOAK_PREFIX)

UNIT_SEEDS_QUICK = [1]
UNIT_SEEDS_FULL = [1, 2, 3]

TB_FILES = DV / "tb" / "tb.f"
UNIT_FILES = DV / "tb" / "tb_dmem_unit.f"
CORE_FILES = ROOT / "rtl" / "eel_core.f"


class Setup(Exception):
    pass


def machine_jobs():
    return len(os.sched_getaffinity(0)) or 1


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
    cmd += X_INITIAL
    for file_list in file_lists:
        cmd += ["-F", str(file_list)]
    cmd += list(extra)
    out_dir.mkdir(parents=True, exist_ok=True)

    # runs that share a build folder take turns, and a build that is up to date returns at once
    with open(out_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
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


# errors that $error reports before the run stops at $stop, so that a run goes on past an
# assertion and its logs and memory are still compared
ERROR_LIMIT = 1000
END_RE = re.compile(r"TB (?:PASS|FAIL assertions=(\d+)) cycles=(\d+)")
ASSERTION_RE = re.compile(r"assertion (\w+) failed in (?:TOP\.)?(\S+)")


# the error reports of a run, one problem per assertion and scope, and the count of report lines
def error_reports(text):
    counts = {}
    lines = 0
    for row in text.splitlines():
        if "%Error:" not in row or row.rstrip().endswith("Verilog $stop"):
            continue
        lines += 1
        match = ASSERTION_RE.search(row)
        if match:
            name = match.group(1)
            key = f"assertion {name} failed in {match.group(2).removesuffix('.' + name)}"
        else:
            key = f"error report '{row.split('%Error:', 1)[1].strip()}'"
        counts[key] = counts.get(key, 0) + 1
    problems = [f"{key} ({count} report{'s' if count > 1 else ''})"
                for key, count in counts.items()]
    return problems, lines


KNOWN_RE = re.compile(r'(\S+)\s+(\S+)\s+(assert:\w+|"[^"]+")(?:\s+(.*))?$')
FIELD_RE = re.compile(r"\+?[a-z][a-z0-9_]*(?:=[^\s,|=]+)?")


def label_fields(label):
    return {field.lstrip("+") for field in label.split()}


@dataclass(frozen=True)
class KnownIssue:
    line: int
    case: str
    runs: tuple
    failure: str
    reason: str

    # an empty run list stands for every testbench run of the case
    def selects(self, row, any_run=False):
        if row.name != self.case:
            return False
        fields = label_fields(row.label)
        if not self.runs or any_run:
            return any(field.startswith("mode=") for field in fields)
        return any(selector <= fields for selector in self.runs)

    def matches(self, problem):
        if self.failure.startswith("assert:"):
            return problem.startswith(f"assertion {self.failure[7:]} failed in ")
        return self.failure[1:-1] in problem


def parse_runs(text):
    if text == "*":
        return ()
    runs = []
    for selector in text.split("|"):
        fields = selector.split(",")
        if not all(FIELD_RE.fullmatch(field) for field in fields):
            return None
        runs.append(frozenset(field.lstrip("+") for field in fields))
    return tuple(runs)


def read_known_issues():
    if not KNOWN_ISSUES.exists():
        raise Setup(f"known issues list not found at {KNOWN_ISSUES}")
    entries = []
    bad = []
    for number, row in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        if row[0].isspace():
            if entries:
                entries[-1][4].append(row.strip())
            else:
                bad.append(f"line {number}: a reason continued before the first entry")
            continue
        match = KNOWN_RE.match(row)
        runs = parse_runs(match.group(2)) if match else None
        if runs is None:
            bad.append(f"line {number}: not CASE RUNS FAILURE REASON: '{row[:60]}'")
            continue
        entries.append([number, match.group(1), runs, match.group(3),
                        [match.group(4).strip()] if match.group(4) else []])
    issues = []
    for number, case, runs, failure, reason in entries:
        if not reason:
            bad.append(f"line {number}: the entry of {case} gives no reason")
        issues.append(KnownIssue(number, case, runs, failure, " ".join(reason)))
    if bad:
        raise Setup(f"malformed {KNOWN_ISSUES.name}: " + "; ".join(bad))
    return issues


# A failing row is known when every one of its problems matches an entry that selects it. An
# entry that selects a row whose problems do not match it is stale.
# With any_run, as in the coverage build, an entry selects every testbench run of its case and
# is never stale.
def judge(row, issues, any_run=False):
    listed = [issue for issue in issues if issue.selects(row, any_run)]
    failures = () if row.passed else row.failures()
    stale = [issue for issue in listed
             if not any_run and not any(issue.matches(problem) for problem in failures)]
    unlisted = [problem for problem in failures
                if not any(issue.matches(problem) for issue in listed)]
    if row.passed:
        status = "PASS"
    elif listed and not unlisted:
        status = "KNOWN"
    else:
        status = "FAIL"
    return status, listed, stale, unlisted


def split_threads(text):
    threads = {}
    for row in text.splitlines():
        row = row.rstrip()
        match = re.match(r"T(\d+) ", row)
        if match:
            threads.setdefault(int(match.group(1)), []).append(row)
    return threads


RECORD_RE = re.compile(r"T\d+ [0-9a-f]{8} "
                       r"(C( [a-z]+\d*=[0-9a-f]+| \[[0-9a-f]{8}\][bhwd]=[0-9a-f]+)* "
                       r"|X [0-9a-f]{4} )-> [0-9a-f]{8}")


def unparsed_lines(text, name):
    rows = [row for row in text.splitlines()
            if row.strip() and not RECORD_RE.fullmatch(row.rstrip())]
    if rows:
        return [f"{len(rows)} unparsed lines in the {name} log, first '{rows[0]}'"]
    return []


STORE_RE = re.compile(r"\[([0-9a-f]{8})\]([bhwd])=([0-9a-f]+)")
STORE_BYTES = {"b": 1, "h": 2, "w": 4, "d": 8}


def read_config(image):
    config = {}
    for row in (image / "config.txt").read_text().splitlines():
        key, _, value = row.partition("=")
        if value:
            config[key.strip()] = value.strip()
    return config


def parse_number(text):
    return int(text, 0)


def masked_addresses(config):
    if not config.get("mask_store"):
        return set()
    return {parse_number(item) for item in config["mask_store"].split(",") if item.strip()}


def masked_registers(config):
    return {item.strip() for item in config.get("mask_reg", "").split(",") if item.strip()}


def expected_words(config):
    words = []
    for item in config.get("expect_word", "").split(","):
        if item.strip():
            address, _, value = item.partition(":")
            words.append((parse_number(address), parse_number(value) & 0xFFFFFFFF))
    return words


# keys of config.txt that the runner, the testbench or the kernel generator reads, so that a
# misspelt key fails instead of leaving its check out
CONFIG_KEYS = {"check", "seed", "mask_store", "mask_reg", "expect_word", "modes", "irq", "ctl",
               "debug", "debug_write", "expect_abandon", "issue_gap", "progress", "resv",
               "max_cycles", "vector", "step", "expect_wakes", "error_beats_retry",
               "resume", "resv_interval", "perf_clear", "halt_mask", "turn_interval",
               "owed_entries", "lock_wait"}


def case_modes(config):
    if "modes" not in config:
        return {0, 1}
    return {int(item) for item in config["modes"].split(",") if item.strip()}


# a store is masked when it touches the word at a listed address
def mask_stores(threads, masked, registers=()):
    if registers:
        pattern = re.compile(r" (" + "|".join(registers) + r")=[0-9a-f]+")
        threads = {tid: [pattern.sub(r" \1=*", row) for row in rows]
                   for tid, rows in threads.items()}
    if not masked:
        return threads

    def replace(match):
        address = int(match.group(1), 16)
        end = address + STORE_BYTES[match.group(2)]
        if any(address < item + 4 and item < end for item in masked):
            return f"[{match.group(1)}]{match.group(2)}=*"
        return match.group(0)

    return {tid: [STORE_RE.sub(replace, row) for row in rows] for tid, rows in threads.items()}


# a generated program must stay legal, and the plain ISS run takes no interrupt. The traps
# of the traffic shape are its only exceptions.
def generated_exceptions(log_text):
    rows = [row for row in log_text.splitlines()
            if re.match(r"T\d [0-9a-f]{8} X (?![0-9a-f]{2}05 )", row)]
    if not rows:
        return []
    return [f"the generated program took {len(rows)} exceptions on the ISS, first '{rows[0]}'"]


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


# final memory from the image and the store records in log order
def rebuild_memory(image, log_text):
    memory = {}
    for row in (image / "dmem.txt").read_text().splitlines():
        fields = row.split()
        if len(fields) == 2:
            address, word = int(fields[0], 16), int(fields[1], 16)
            for index in range(4):
                memory[address + index] = (word >> (8 * index)) & 0xFF
    for row in log_text.splitlines():
        if " C " not in row:
            continue
        for address, kind, data in STORE_RE.findall(row):
            address, data = int(address, 16), int(data, 16)
            for index in range(STORE_BYTES[kind]):
                memory[address + index] = (data >> (8 * index)) & 0xFF
    return memory


def check_words(image, log_text, words):
    memory = rebuild_memory(image, log_text)
    problems = []
    for address, value in words:
        seen = sum(memory.get(address + index, 0) << (8 * index) for index in range(4))
        if seen != value:
            problems.append(f"word {address:08x} is {seen:08x}, expected {value:08x}")
    return problems


# data memory of the testbench at the end of the run against the image and the store records,
# so that a write at the ports that differs from its trace record is seen even if nothing
# loads it again
def memory_problems(image, log_text, dump):
    if not dump.exists():
        return [f"the testbench wrote no memory dump {dump.name}"]
    seen = {}
    for row in dump.read_text().splitlines():
        fields = row.split()
        if len(fields) != 2 or not all(re.fullmatch(r"[0-9a-f]{8}", field) for field in fields):
            return [f"unparsed line in {dump.name}: '{row}'"]
        seen[int(fields[0], 16)] = int(fields[1], 16)
    expected = {}
    for address, value in rebuild_memory(image, log_text).items():
        word = address & ~3
        expected[word] = expected.get(word, 0) | value << (8 * (address & 3))
    wrong = [address for address in sorted(set(seen) | set(expected))
             if seen.get(address, 0) != expected.get(address, 0)]
    if not wrong:
        return []
    first = wrong[0]
    return [f"memory: {len(wrong)} words differ from the image and the logged stores, first "
            f"{first:08x} holds {seen.get(first, 0):08x}, expected {expected.get(first, 0):08x}"]


ABANDON_RE = re.compile(r"\d+ (?:retry|error) T(\d+) |\d+ T(\d+) ([0-9a-f]{8}) ([CX]) (\S+)")


# an interrupt entry at one of the packets while it is parked, seen as a retry of its thread
# since the thread's last record
def abandon_problems(timed_log, packets):
    parked = set()
    entries = 0
    text = timed_log.read_text() if timed_log.exists() else ""
    for row in text.splitlines():
        match = ABANDON_RE.match(row)
        if not match:
            continue
        if match.group(1) is not None:
            parked.add(int(match.group(1)))
            continue
        tid = int(match.group(2))
        if (tid in parked and match.group(4) == "X" and match.group(5).startswith("008")
                and int(match.group(3), 16) in packets):
            entries += 1
        parked.discard(tid)
    if entries == 0:
        return ["no interrupt entry abandoned a parked packet of expect_abandon"]
    return []


PARK_RECORD_RE = re.compile(r"(\d+) T(\d+) [0-9a-f]{8} (?:C|X ([0-9a-f]{4})) ")
ANSWER_RE = re.compile(r"(\d+) (retry|error) T(\d+) port\d$")
# interrupt causes are 0x80 + line, and no exception sets bit 7 (a trap gives 0x05 + u8 << 8)
CAUSE_IRQ_BIT = 0x80


def is_entry(cause):
    return cause is not None and bool(cause & CAUSE_IRQ_BIT)


# Packets that parked, from the answers other than OK and the records of the timed log. The
# answers of one thread in one cycle belong to the packet in W. Unless that packet was removed,
# an ERROR makes it fault (a record with cause 3 in the next cycle), and a RETRY alone parks
# it (no record) or turns it into an interrupt entry (an entry record). Either way the thread's
# younger packets are removed in the next cycle, so the answers of the two cycles after it
# belong to removed packets, as do those in the cycle of any other exception record and the
# cycle after.
def derive_parks(timed_log):
    parks, _, problems = park_events(timed_log)
    return len(parks), problems


# the same, as the (cycle, thread) of each answer that parked a packet and of each that was
# followed by an interrupt entry instead
def park_events(timed_log):
    records = {}
    answers = {}
    for row in timed_log.read_text().splitlines():
        match = PARK_RECORD_RE.match(row)
        if match:
            cause = int(match.group(3), 16) if match.group(3) else None
            records.setdefault(int(match.group(2)), {})[int(match.group(1))] = cause
            continue
        match = ANSWER_RE.match(row)
        if match:
            kinds = answers.setdefault(int(match.group(3)), {})
            kinds.setdefault(int(match.group(1)), set()).add(match.group(2))
    parks = []
    entered = []
    problems = []
    for tid, cycles in sorted(answers.items()):
        outcome = records.get(tid, {})
        faults = {cycle for cycle, cause in outcome.items()
                  if cause is not None and not is_entry(cause)}
        removed_until = -1
        for cycle in sorted(cycles):
            if cycle <= removed_until or cycle in faults or cycle - 1 in faults:
                continue
            removed_until = cycle + 2
            after = outcome.get(cycle + 1, "none")
            if "error" in cycles[cycle]:
                if after != 0x3:
                    problems.append(f"T{tid} answered ERROR in cycle {cycle}, but its next-cycle "
                                    f"record is not a data error ({after})")
            elif after == "none":
                parks.append((cycle, tid))
            elif not is_entry(after):
                problems.append(f"T{tid} answered RETRY in cycle {cycle}, but the packet has a "
                                f"record in the next cycle")
            else:
                entered.append((cycle, tid))
    return parks, entered, problems


# the RETRIES counter read at the end of the run against the parks derived from the timed log.
# After a PERF_CLEAR the count is judged with the other counters.
def park_problems(timed_log, output, cleared=False):
    counter = info_value(output, "parked")
    if counter is None:
        return ["the testbench printed no RETRIES counter"]
    if not timed_log.exists():
        return [f"no timed log {timed_log.name} to count the parks from"]
    parks, problems = derive_parks(timed_log)
    if counter != parks and not cleared:
        problems.append(f"RETRIES reads {counter}, {parks} packets parked")
    return [f"parks: {problem}" for problem in problems]


COUNTER_RECORD_RE = re.compile(r"(\d+) T(\d+) ([0-9a-f]{8}) (?:C|X ([0-9a-f]{4})) ")
PERF_CLEAR_RE = re.compile(r"(\d+) perf clear sent=(\d+) done=(\d+)$")
PERF_READ_RE = re.compile(r"(\d+) perf (\w+) (\w+)=(\d+) sent=(\d+) done=(\d+)$")
PERF_MARK_RE = re.compile(r"(\d+) perf (release|debug)$")
def counter_names(threads):
    return (("empty_before", "cycle") + tuple(f"issued{tid}" for tid in range(threads))
            + ("macs", "parked", "empty"))


# a memop packet's record waits for its write micro-op, which issues four stages behind the
# first pass
MEMOP_RECORD_DELAY = 4
# cycles allowed on either side between an event and the counter that shows it, and between the
# write of PERF_CLEAR and its effect
COUNT_MARGIN = 3


def image_has_memop(image):
    for row in (image / "imem.hex").read_text().split():
        word = int(row, 16)
        if word >> 30 and (word >> 26) & 3 == 1 and (word >> 24) & 3 == 3:
            return True
    return False


def read_perf_log(timed_log):
    log = {"release": None, "clear": None, "reads": {}, "debug": [], "records": []}
    for row in timed_log.read_text().splitlines():
        match = PERF_CLEAR_RE.match(row)
        if match:
            log["clear"] = (int(match.group(2)), int(match.group(3)))
            continue
        match = PERF_READ_RE.match(row)
        if match:
            log["reads"].setdefault(match.group(2), {})[match.group(3)] = (
                int(match.group(4)), int(match.group(5)), int(match.group(6)))
            continue
        match = PERF_MARK_RE.match(row)
        if match:
            if match.group(2) == "release":
                log["release"] = int(match.group(1))
            else:
                log["debug"].append(int(match.group(1)))
            continue
        match = COUNTER_RECORD_RE.match(row)
        if match:
            cause = int(match.group(4), 16) if match.group(4) else None
            log["records"].append((int(match.group(1)), int(match.group(2)),
                                   int(match.group(3), 16), cause))
    return log


# The counters read by the testbench against the timed log. Each event is given the window of
# cycles in which its counter may change. It is certainly counted when that window lies after
# the origin (the release of reset or the PERF_CLEAR write) and before the read request, and
# possibly counted when the two overlap. ISSUED[t] is only bounded below, because packets that
# are issued and then removed leave no trace. EMPTY is bounded above by the cycles that no
# counted packet took, and below only when no memop write micro-op and no interrupt entry
# micro-op can take a cycle, as these count neither as issued nor, for the write micro-op, as
# empty.
def counter_problems(timed_log, image, config, control, threads):
    if not timed_log.exists():
        return [f"no timed log {timed_log.name} to check the counters against"], None
    log = read_perf_log(timed_log)
    if log["release"] is None:
        return ["the timed log notes no release of reset"], None
    if "final" not in log["reads"]:
        return ["the testbench noted no final read of the counters"], None
    parks, entered, _ = park_events(timed_log)
    macs = packet_macs(image)

    issues = {}
    mac_events = []
    for cycle, tid, pc, cause in log["records"]:
        if not is_entry(cause):
            issue = cycle - ISSUE_TO_RECORD
            issues.setdefault(tid, []).append((issue - MEMOP_RECORD_DELAY, issue))
        if cause is None and macs(pc):
            mac_events.append((cycle - MEMOP_RECORD_DELAY, cycle, macs(pc)))
    for cycle, tid in parks + entered:
        issue = cycle + 1 - ISSUE_TO_RECORD
        issues.setdefault(tid, []).append((issue, issue))
    park_counts = [(cycle + 1, cycle + 1, 1) for cycle, _ in parks]
    entries = any(is_entry(cause) for *_, cause in log["records"])
    bounded = (not entries and "irq" not in config and control != "route"
               and not image_has_memop(image))

    problems = []
    cycle_problems = []
    cleared_cycles = 0
    sets = ["final"]
    clear = log["clear"]
    if "perf_clear" in config:
        if clear is None or "cleared" not in log["reads"]:
            return ["the testbench noted no PERF_CLEAR write and read back"], None
        cycles = [record[0] for record in log["records"]]
        if not any(cycle < clear[0] for cycle in cycles) or not any(
                cycle > clear[1] + COUNT_MARGIN for cycle in cycles):
            problems.append("PERF_CLEAR was not written while the threads ran")
        sets.insert(0, "cleared")
    elif clear is not None:
        return ["PERF_CLEAR was written without a perf_clear key"], None

    for name in sets:
        values = log["reads"][name]
        missing = [counter for counter in counter_names(threads) if counter not in values]
        if missing:
            problems.append(f"no {name} read of {', '.join(missing)}")
            continue
        if clear is not None and values["empty_before"][1] >= clear[1]:
            first, last = clear[0], clear[1] + COUNT_MARGIN
        else:
            first = last = log["release"]

        def certain(start, end, sent):
            return start > last + COUNT_MARGIN and end < sent - COUNT_MARGIN

        def possible(start, end, done):
            return end >= first - COUNT_MARGIN and start <= done + COUNT_MARGIN

        def judge(counter, value, low, high, how, found=problems):
            low = max(0, low)
            if not low <= value <= high:
                expected = f"{low}" if low == high else f"{low} to {high}"
                found.append(f"{name} {counter} reads {value}, expected {expected} ({how})")

        value, sent, done = values["cycle"]
        judge("CYCLE", value, sent - last - 1, done - first + 1, "cycles since the origin",
              cycle_problems if first != log["release"] else problems)
        cleared_cycles += first != log["release"]
        for tid in range(threads):
            value, sent, done = values[f"issued{tid}"]
            low = sum(1 for start, end in issues.get(tid, []) if certain(start, end, sent))
            judge(f"ISSUED[{tid}]", value, low, done - first + 1,
                  "at least the records and parks of the thread")
        for counter, events, label in (("MACS", mac_events, "macs"),
                                       ("RETRIES", park_counts, "parked")):
            value, sent, done = values[label]
            low = sum(count for start, end, count in events if certain(start, end, sent))
            high = sum(count for start, end, count in events if possible(start, end, done))
            judge(counter, value, low, high, "from the timed log")

        before, sent_before, done_before = values["empty_before"]
        after, sent_after, done_after = values["empty"]
        issued = sum(values[f"issued{tid}"][0] for tid in range(threads))
        judge("EMPTY", after, before, before + done_after - sent_before + 1,
              "the first read plus at most the cycles between the reads")
        judge("EMPTY", after, 0, done_after - first + 1 - issued,
              f"cycles since the origin less the {issued} packets issued")
        if bounded:
            debug = sum(1 for cycle in log["debug"]
                        if first - COUNT_MARGIN <= cycle <= done_before + COUNT_MARGIN)
            low = max(0, sent_before - last - 1 - issued - debug)
            judge("EMPTY", before, low, done_before - first + 1,
                  f"cycles since the origin less the {issued} packets issued and {debug} debug "
                  f"micro-ops")
    return ([f"counters: {problem}" for problem in problems],
            [f"counters: {problem}" for problem in cycle_problems] if cleared_cycles else None)


RECORD_AT_RE = re.compile(r"(\d+) T(\d+) [0-9a-f]{8} ([CX]) ")


# ERROR on one port and RETRY on the other in one cycle must give the exception record of the
# thread in the next cycle, where a park would give a replay and a later record
def error_retry_problems(timed_log):
    answers = {}
    records = {}
    text = timed_log.read_text() if timed_log.exists() else ""
    for row in text.splitlines():
        match = ANSWER_RE.match(row)
        if match:
            key = (int(match.group(1)), int(match.group(3)))
            answers.setdefault(key, set()).add(match.group(2))
            continue
        match = RECORD_AT_RE.match(row)
        if match:
            records.setdefault(int(match.group(2)), []).append((int(match.group(1)),
                                                                match.group(3)))
    both = sorted(key for key, kinds in answers.items() if kinds == {"retry", "error"})
    if not both:
        return ["error_beats_retry: no cycle with ERROR and RETRY to one thread"]
    for cycle, tid in both:
        later = [record for record in records.get(tid, []) if record[0] > cycle]
        if not later or later[0] != (cycle + 1, "X"):
            seen = f"{later[0][1]} record at cycle {later[0][0]}" if later else "no record"
            return [f"error_beats_retry: T{tid} answered ERROR and RETRY at cycle {cycle}, "
                    f"exception record expected at {cycle + 1}, seen {seen}"]
    return []


# the reservation bound holds while the other threads are retried, so it is checked in every
# run without resets or control traffic in which the reserved thread gets no injection
def reservation_problems(config, config_run, timed_log):
    if not config.get("resv_interval") or config_run.reset_at or config_run.extra:
        return []
    reserved = parse_number(config["resv"])
    injected = config_run.dretry or config_run.iretry or config_run.swake
    if injected and config_run.inject_threads >> reserved & 1:
        return []
    bound = parse_number(config["resv_interval"])
    kept, excluded = reserved_intervals(timed_log, reserved)
    if not kept:
        return [f"resv_interval: no interval of reserved thread T{reserved}"]
    if max(kept) > bound:
        return [f"resv_interval: T{reserved} went {max(kept)} cycles between records, bound "
                f"{bound} ({len(kept)} intervals, {excluded} excluded)"]
    return []


# start address of every packet of the image that holds a memop
def memop_packets(image):
    words = [int(row, 16) for row in (image / "imem.hex").read_text().split()]
    packets = set()
    start = 0
    memop = False
    for index, word in enumerate(words):
        if word >> 30 and (word >> 26) & 3 == 1 and (word >> 24) & 3 == 3:
            memop = True
        if word >> 30 in (0, 2):
            if memop:
                packets.add(4 * start)
            start = index + 1
            memop = False
    return packets


# Issue cycles of a thread from its records. A packet issues six cycles before its record, and
# a memop packet's record waits for its write pass, which issues four cycles after the first
# pass, so such a record stands for two issues. An exception record, or a record outside the
# addresses of the checked code, gives None, which splits the intervals.
def issue_cycles(own, memops, first, last):
    issues = []
    for cycle, pc, exc in own:
        if exc or not first <= pc <= last:
            issues.append(None)
            continue
        if pc in memops:
            issues.append(cycle - ISSUE_TO_RECORD - MEMOP_RECORD_DELAY)
        issues.append(cycle - ISSUE_TO_RECORD)
    return issues


# In interleaved mode a ready thread issues in each of its own turns, whatever the other threads
# do, and so does the reserved thread in both modes. The check covers thread T from its first
# record at FIRST to its last record at LAST, in runs of mode 0, or of both modes for the
# reserved thread, without resets or control traffic in which T gets no injected retry or wake.
# An interval is left out when it touches an exception record of T or a record outside FIRST
# to LAST, such as a handler, or when an answer other than OK to T falls into it, because T's
# own accesses may cost it turns.
def turn_problems(config, config_run, timed_log, image):
    items = [item for item in config.get("turn_interval", "").split(",") if item.strip()]
    if not items or config_run.reset_at or config_run.extra:
        return []
    reserved = parse_number(config["resv"]) if "resv" in config else None
    injected = config_run.dretry or config_run.iretry or config_run.swake
    records, events = read_timed(timed_log)
    memops = memop_packets(image)
    problems = []
    for item in items:
        tid, first, last, bound = (parse_number(field) for field in item.split(":"))
        if config_run.mode != 0 and tid != reserved:
            continue
        if injected and config_run.inject_threads >> tid & 1:
            continue
        own = [(cycle, pc, exc) for cycle, thread, pc, exc in records if thread == tid]
        starts = [index for index, (_, pc, exc) in enumerate(own) if pc == first and not exc]
        ends = [index for index, (_, pc, exc) in enumerate(own) if pc == last and not exc]
        if not starts or not ends or ends[-1] <= starts[0]:
            problems.append(f"turn_interval: no records of T{tid} from {first:08x} to "
                            f"{last:08x}")
            continue
        issues = issue_cycles(own[starts[0]:ends[-1] + 1], memops, first, last)
        # an answer arrives in W, five cycles after the issue of its packet
        answers = sorted(cycle - ISSUE_TO_RECORD + 1 for cycle, thread in events if thread == tid)
        kept = []
        excluded = 0
        for start, end in zip(issues, issues[1:]):
            if start is None or end is None:
                continue
            if any(start <= issue < end for issue in answers):
                excluded += 1
            else:
                kept.append((start, end))
        if not kept:
            problems.append(f"turn_interval: no interval of T{tid} from {first:08x} to "
                            f"{last:08x}")
            continue
        long = [(start, end) for start, end in kept if end - start > bound]
        if long:
            lost = sum((end - start - 1) // bound for start, end in long)
            shown = ", ".join(f"{start}+{end - start}" for start, end in long[:12])
            more = f" and {len(long) - 12} more" if len(long) > 12 else ""
            problems.append(f"turn_interval: T{tid} went {max(end - start for start, end in long)} "
                            f"cycles between issues, bound {bound}, in {len(long)} of "
                            f"{len(kept)} intervals ({excluded} excluded), {lost} turns lost, "
                            f"at issue cycle+interval {shown}{more}")
    return problems


LINE_EDGE_RE = re.compile(r"(\d+) irq L(\d+)(?: T\d+)? (rise|fall)$")
ENTRY_AT_RE = re.compile(r"(\d+) T(\d+) [0-9a-f]{8} X ([0-9a-f]{4}) ")
# the request follows the line two cycles later, after the sample into IRQ_RAW and the routing
REQUEST_DELAY = 2


# Entries of thread T whose micro-op issued after the request had followed its line down, which
# only a turn held for the coming entry allows. A line that is high again does not count.
def owed_entries(timed_log, line_log, tid):
    rows = []
    for path in (line_log, timed_log):
        for row in path.read_text().splitlines():
            match = LINE_EDGE_RE.match(row) or ENTRY_AT_RE.match(row)
            if match:
                rows.append((int(match.group(1)), match))
    falls = {}
    owed = 0
    for cycle, match in sorted(rows, key=lambda item: item[0]):
        if match.re is LINE_EDGE_RE:
            line = int(match.group(2))
            if match.group(3) == "rise":
                falls.pop(line, None)
            else:
                falls[line] = cycle
            continue
        cause = int(match.group(3), 16)
        if int(match.group(2)) != tid or not is_entry(cause):
            continue
        fall = falls.get(cause - CAUSE_IRQ_BIT)
        if fall is not None and cycle - ISSUE_TO_RECORD >= fall + REQUEST_DELAY:
            owed += 1
    return owed


def owed_problems(config, config_run, timed_log, line_log):
    if not config.get("owed_entries") or config_run.reset_at or config_run.extra:
        return []
    tid, low0, low1 = (parse_number(field) for field in config["owed_entries"].split(":"))
    injected = config_run.dretry or config_run.iretry or config_run.swake
    if injected and config_run.inject_threads >> tid & 1:
        return []
    if not timed_log.exists() or not line_log.exists():
        return ["owed_entries: no timed log or line record to count the entries from"]
    want = low1 if config_run.mode else low0
    owed = owed_entries(timed_log, line_log, tid)
    if owed < want:
        return [f"owed_entries: T{tid} made {owed} entries after the request had gone, at "
                f"least {want} expected"]
    return []


# cycle checks that follow from the scheduling rules alone, so they are made only in runs
# without injected retries, spurious wakes, resets or control traffic
def timing_problems(config, config_run, timed_log):
    problems = reservation_problems(config, config_run, timed_log)
    if (config_run.dretry or config_run.iretry or config_run.swake or config_run.reset_at
            or config_run.extra):
        return problems
    records, events = read_timed(timed_log)
    if config.get("issue_gap"):
        first, second, gap0, gap1 = (parse_number(item) for item in config["issue_gap"].split(":"))
        want = gap1 if config_run.mode else gap0
        last = {}
        gaps = []
        for cycle, tid, pc, exc in records:
            if pc == second and not exc and last.get(tid, (None, 0))[0] == first:
                gaps.append(cycle - last[tid][1])
            last[tid] = (None if exc else pc, cycle)
        if not gaps:
            problems.append(f"issue_gap: no record of {second:08x} right after {first:08x}")
        elif any(gap != want for gap in gaps):
            problems.append(f"issue_gap: records {want} cycles apart expected, seen {gaps}")
    for item in [item for item in config.get("progress", "").split(",") if item.strip()]:
        tid, pc, limit, retries = (parse_number(field) for field in item.split(":"))
        times = [cycle for cycle, thread, where, exc in records
                 if thread == tid and where == pc and not exc]
        if len(times) < 2:
            problems.append(f"progress: fewer than two records of T{tid} at {pc:08x}")
            continue
        worst = max(later - earlier for earlier, later in zip(times, times[1:]))
        most = max(sum(1 for cycle, thread in events if thread == tid and earlier < cycle <= later)
                   for earlier, later in zip(times, times[1:]))
        if worst > limit or most > retries:
            problems.append(f"progress: T{tid} at {pc:08x} took up to {worst} cycles and "
                            f"{most} retries per iteration, bound {limit} and {retries}")
    return problems


PORT_ANSWER_RE = re.compile(r"(\d+) T(\d+) p\d (read|write|lock|unlock) ([0-9a-f]{8}) ([bhwd]) "
                            r"(ok|retry|error)")
PORT_NOTE_RE = re.compile(r"\d+ (?:wake T\d+|reset)")
TCM_BYTES = 0x40000
BANK_BYTES = 8
BANKS = 8


def touched_banks(address, size):
    last = address + STORE_BYTES[size] - 1
    if last >= TCM_BYTES:
        return []
    return sorted({address // BANK_BYTES % BANKS, last // BANK_BYTES % BANKS})


def reserved_thread(config, config_run):
    resv = config.get("resv")
    for item in config_run.extra:
        if item.startswith("+resv="):
            resv = item.split("=", 1)[1]
    return None if resv is None else parse_number(resv)


# Waits for a locked bank, from the port log alone. A wait of thread T on bank B starts when an
# access of T that touches B is answered RETRY while another thread holds the lock of B, and
# ends when an access of T that touches B is answered OK. Every hold of another non-reserved
# thread that retried T in the wait counts once, and it counts as new when its owner's previous
# lock-read at the port was not answered RETRY. A lock-read closed in the core never reaches the
# port, so the replay behind it counts as new. Lines are in answer order, which is request order,
# so every lock-read is seen before the requests that it can retry.
def lock_wait_problems(config, config_run, port_log):
    if "lock_wait" not in config:
        return [], ""
    new_text, _, all_text = config["lock_wait"].partition(":")
    new_bound = None if new_text.strip() == "*" else parse_number(new_text)
    all_bound = parse_number(all_text)
    reserved = reserved_thread(config, config_run)
    if not port_log.exists():
        return [f"lock_wait: no port log {port_log.name}"], ""
    locks = {}
    fresh = {}
    waits = {}
    answers = 0
    started = 0
    most_new = 0
    most_all = 0
    over = []
    for row in port_log.read_text().splitlines():
        if PORT_NOTE_RE.fullmatch(row):
            if row.endswith(" reset"):
                locks.clear()
                fresh.clear()
                waits.clear()
            continue
        match = PORT_ANSWER_RE.fullmatch(row)
        if not match:
            return [f"lock_wait: unparsed line in {port_log.name}: '{row}'"], ""
        answers += 1
        cycle, tid = int(match.group(1)), int(match.group(2))
        kind, code = match.group(3), match.group(6)
        banks = touched_banks(int(match.group(4), 16), match.group(5))
        for bank in banks:
            owner = locks.get(bank)
            if code == "ok":
                waits.pop((tid, bank), None)
                continue
            if code != "retry" or owner is None or owner[0] == tid:
                continue
            wait = waits.get((tid, bank))
            if wait is None:
                wait = waits[(tid, bank)] = {"start": cycle, "holds": {}, "over": False}
                started += tid != reserved
            if owner[0] != reserved:
                wait["holds"][owner[:2]] = owner[2]
            if tid == reserved:
                continue
            new = sum(wait["holds"].values())
            total = len(wait["holds"])
            most_new = max(most_new, new)
            most_all = max(most_all, total)
            if wait["over"] or ((new_bound is None or new <= new_bound) and total <= all_bound):
                continue
            wait["over"] = True
            holds = ", ".join(f"T{holder} from {since}" + (" new" if is_new else "")
                              for (holder, since), is_new in wait["holds"].items())
            over.append(f"lock_wait: T{tid} waiting on bank {bank} from cycle {wait['start']} "
                        f"was retried at cycle {cycle} by {new} new and {total} counted holds, "
                        f"bound {new_text.strip()}:{all_bound}, holds of {holds}")
        if kind == "lock":
            if code == "ok":
                for bank in banks:
                    locks[bank] = (tid, cycle, fresh.get(tid, True))
            fresh[tid] = code != "retry"
        elif kind == "unlock":
            for bank in banks:
                if locks.get(bank, (None,))[0] == tid:
                    del locks[bank]
    summary = f"lock_wait waits={started} most={most_new}:{most_all}"
    if answers == 0:
        return [f"lock_wait: the port log {port_log.name} holds no answered request"], summary
    if len(over) > 1:
        over = [over[0] + f" (first of {len(over)} waits over the bound)"]
    return over, summary


def kernel_check(log, image):
    code, text = run([sys.executable, str(KERNEL_CHECK), str(log), str(image)])
    if code == 0:
        return []
    rows = [row.strip() for row in text.splitlines() if row.strip()]
    return ["; ".join(rows[:3]) or f"kernel check exited with {code}"]


def last_line(text):
    rows = [row for row in text.splitlines() if row.strip()]
    return rows[-1] if rows else ""


def reset_problems(text, on_lock=False):
    rows = [row for row in text.splitlines() if row.startswith("TB INFO reset at")]
    if not rows:
        return ["no reset was applied"]
    if on_lock and "TB INFO first access after reset" not in text:
        return ["no access to the locked bank after the reset"]
    fields = dict(item.split("=") for item in rows[0].split()[4:])
    missing = [name for name, value in fields.items() if name != "cycle" and value != "1"]
    if missing:
        return [f"reset at cycle {fields.get('cycle')} without {', '.join(missing)}"]
    return []


CR_NAMES = {"sa0": 0, "lc0": 1, "sa1": 2, "lc1": 3, "m0": 5, "m1": 6, "usr": 7, "cs0": 8,
            "cs1": 9, "hist": 10, "elr": 12, "ssr": 13, "cause": 14, "evb": 15, "status": 16}
WRITE_RE = re.compile(r" ([a-z]+\d*)=([0-9a-f]+)(?= )")


# SCHED as the testbench writes it before the threads start
def sched_value(config, config_run):
    resv = int(config.get("resv", "-1"), 0)
    for item in config_run.extra:
        if item.startswith("+resv="):
            resv = int(item.split("=", 1)[1], 0)
    value = config_run.mode
    if resv >= 0:
        value |= 0x2 | resv << 2
    return value


# SCHED is shared by the threads, so the window shows the last write of any thread, which is
# known only when no other thread writes it. The sched control test ends on the value it
# started from, but its writes race with those of the program.
def expected_sched(reference, tid, count, initial, control):
    writers = sorted(thread for thread, rows in reference.items()
                     if any(" sched=" in row for row in rows))
    if any(thread != tid for thread in writers) or (writers and control == "sched"):
        return None, f"debug: SCHED is written by T{writers[-1]}, so its value is unknown"
    value = initial
    for row in reference.get(tid, [])[:count]:
        match = re.search(r" sched=([0-9a-f]+)", row)
        if match:
            value = int(match.group(1), 16)
    return value, None


# bytes of the packet at each address, which ends at the first word with parse bits 10 or 00
def packet_sizes(image):
    words = [int(row, 16) for row in (image / "imem.hex").read_text().split()]

    def size(pc):
        for index in range(4):
            slot = pc // 4 + index
            if slot >= len(words) or words[slot] >> 30 in (0, 2):
                break
        return 4 * (index + 1)

    return size


EXCEPTION_RE = re.compile(r"T\d+ ([0-9a-f]{8}) X ([0-9a-f]{4}) ")
CAUSE_TRAP = 0x05
CR_ELR, CR_SSR, CR_CAUSE, CR_STATUS = 12, 13, 14, 16


# The window registers of a thread after its first count records, from the reset values. An
# exception record lists no register, so its entry is applied here: CAUSE from the record, SSR
# from STATUS, STATUS cleared, and ELR the packet address, or the next packet for a trap. The
# ELR of an interrupt entry is left unknown (None).
def window_state(records, tid, count, size):
    state = {f"r{n}": 0 for n in range(32)}
    state.update({f"c{n}": 0 for n in range(19)})
    state["c18"] = tid
    preds = [0, 0, 0, 0]
    for row in records[:count]:
        match = EXCEPTION_RE.match(row)
        if match:
            pc, cause = int(match.group(1), 16), int(match.group(2), 16)
            state[f"c{CR_CAUSE}"] = cause
            state[f"c{CR_SSR}"] = state[f"c{CR_STATUS}"]
            state[f"c{CR_STATUS}"] = 0
            if cause & 0x80:
                state[f"c{CR_ELR}"] = None
            elif cause & 0xFF == CAUSE_TRAP:
                state[f"c{CR_ELR}"] = pc + size(pc)
            else:
                state[f"c{CR_ELR}"] = pc
            continue
        for name, value in WRITE_RE.findall(row + " "):
            value = int(value, 16)
            if re.fullmatch(r"r\d+", name):
                state[name] = value
            elif re.fullmatch(r"p[0-3]", name):
                preds[int(name[1])] = value
            elif name in CR_NAMES:
                state[f"c{CR_NAMES[name]}"] = value
    state["c4"] = preds[0] | preds[1] << 8 | preds[2] << 16 | preds[3] << 24
    return state


# registers read through the debug window against the ISS state after the same records
def debug_problems(output, reference, expected, sched, control, size):
    rows = [row.split()[2:] for row in output.splitlines() if row.startswith("TB DEBUG ")]
    if not rows:
        return ["debug: the testbench printed no register window"] if expected else []
    # every register of the window but PC, which is in the first row
    window = {f"r{n}" for n in range(32)} | {f"c{n}" for n in range(19) if n != 11}
    printed = {row[1].split("=")[0] for row in rows[1:]}
    if len(rows[0]) != 3 or not rows[0][1].startswith("records=") or printed != window:
        return [f"debug: the register window lists {len(printed)} registers, "
                f"{len(window)} expected"]
    tid = int(output.split("TB DEBUG T", 1)[1].split()[0])
    head = dict(item.split("=") for item in rows[0][1:])
    count = int(head["records"])
    records = reference.get(tid, [])
    if len(records) < count:
        return [f"debug: the ISS has {len(records)} records of T{tid}, the window was read after {count}"]
    state = window_state(records, tid, count, size)
    expected_pc = int(records[count - 1].split("-> ")[1], 16) if count else None
    state["c17"], problem = expected_sched(reference, tid, count, sched, control)
    problems = [problem] if problem else []
    if expected_pc is not None and int(head["pc"], 16) != expected_pc:
        problems.append(f"debug: T{tid} PC reads {head['pc']}, the ISS gives {expected_pc:08x}")
    for row in rows[1:]:
        name, value = row[1].split("=")
        if state[name] is not None and int(value, 16) != state[name]:
            problems.append(f"debug: T{tid} {name} reads {value}, expected {state[name]:08x}")
    return problems


ACCESS_RE = re.compile(r"TB ACCESS T(\d) records=(\d+) ([rc]\d+)=([0-9a-f]{8})$")
ACCESS_COUNT_RE = re.compile(r"TB INFO halt_access T(\d) accesses=(\d+) ")


# every register read of the halt_access control test against the ISS state after the records
# that the thread had committed when the read was answered
def access_problems(output, reference, sched, size):
    rows = [line for line in output.splitlines() if line.startswith("TB ACCESS ")]
    counts = [(int(tid), int(count)) for tid, count in ACCESS_COUNT_RE.findall(output)]
    if not counts:
        return ["halt_access: the testbench printed no count of its accesses"]
    problems = []
    for tid, count in counts:
        if count == 0:
            problems.append(f"halt_access: T{tid} was never halted")
    if len(rows) != sum(count for _, count in counts):
        problems.append(f"halt_access: {len(rows)} access rows, "
                        f"{sum(count for _, count in counts)} counted")
    states = {}
    for line in rows:
        match = ACCESS_RE.fullmatch(line)
        if not match:
            problems.append(f"halt_access: unparsed row '{line}'")
            continue
        tid, count, name, value = (int(match.group(1)), int(match.group(2)), match.group(3),
                                   int(match.group(4), 16))
        records = reference.get(tid, [])
        if len(records) < count:
            problems.append(f"halt_access: the ISS has {len(records)} records of T{tid}, "
                            f"{name} was read after {count}")
            continue
        if (tid, count) not in states:
            states[tid, count] = window_state(records, tid, count, size)
            states[tid, count]["c17"], problem = expected_sched(reference, tid, count, sched,
                                                                "halt_access")
            if problem:
                problems.append(problem)
        if name not in states[tid, count] or name == "c11":
            problems.append(f"halt_access: T{tid} {name} is not in the window")
            continue
        expected = states[tid, count][name]
        if expected is not None and value != expected:
            problems.append(f"halt_access: T{tid} {name} reads {value:08x} after {count} records, "
                            f"the ISS gives {expected:08x}")
    if len(problems) > 8:
        problems[8:] = [f"and {len(problems) - 8} more"]
    return problems


# the window of a thread that the core lacks answers DECERR to every access, which the
# testbench checks, so only its closing row is required here
def absent_debug_problems(output, tid):
    if not re.search(rf"^TB DEBUG T{tid} absent accesses=\d+$", output, re.M):
        return [f"debug: no row for the DECERR window of the missing thread T{tid}"]
    return []


REPLAY_RE = re.compile(r"eel_iss: replay entries=(\d+) wakes_ie_clear=(\d+) wakes_ie_set=(\d+)")


# the replay's count of wakes without an entry, so that a wake case cannot pass without one
def wake_problems(expected, iss_text):
    match = REPLAY_RE.search(iss_text)
    if not match:
        return ["expect_wakes: the ISS replay printed no wake count"]
    want_clear, want_set = (int(item) for item in expected.split(":"))
    clear, ie_set = int(match.group(2)), int(match.group(3))
    if clear < want_clear or ie_set < want_set:
        return [f"expect_wakes: {clear} wakes without entry with IE clear and {ie_set} with IE "
                f"set, at least {want_clear} and {want_set} expected"]
    return []


@dataclass(frozen=True)
class Job:
    case: Path
    threads: int = FULL_THREADS

    @property
    def name(self):
        return self.case.stem + ("" if self.threads == FULL_THREADS else TWO_THREAD_SUFFIX)


@dataclass
class CaseRun:
    case: str
    run: Run
    image: Path
    timed_log: Path
    output: str


def run_case(job, runs, tb_bin, iss_bin):
    case = job.case
    name = job.name
    results = []
    finished = []
    work = TB_BUILD / "run" / name
    image = work / "image"
    if work.exists():
        shutil.rmtree(work)
    image.mkdir(parents=True)

    code, text = run([sys.executable, str(ASSEMBLER), str(case), "-o", str(image)],
                     log=work / "asm.out")
    if code != 0:
        return [Row(name, "assemble", False, f"assembler failed: {tail(text, 3).strip()}")], []
    for file_name in ("imem.hex", "dmem.txt", "threads.txt", "config.txt"):
        if not (image / file_name).exists():
            return [Row(name, "assemble", False, f"assembler wrote no {file_name}")], []
    config = read_config(image)
    unknown = sorted(set(config) - CONFIG_KEYS)
    if unknown:
        return [Row(name, "assemble", False, f"unknown config keys {', '.join(unknown)}")], []
    masked = masked_addresses(config)
    registers = masked_registers(config)
    words = expected_words(config)
    abandoned = {parse_number(item) for item in config.get("expect_abandon", "").split(",") if item}
    modes = case_modes(config)
    debug_thread = int(config["debug"]) if "debug" in config else None
    debug_absent = debug_thread is not None and debug_thread >= job.threads

    iss_log = work / "iss.log"
    iss_threads_arg = ["--threads", str(job.threads)]
    code, text = run([str(iss_bin), "--dir", str(image), "--log", str(iss_log)] + iss_threads_arg,
                     log=work / "iss.out")
    if code != 0 or not iss_log.exists():
        return [Row(name, "iss", False, f"ISS failed: {tail(text, 3).strip()}")], []
    iss_log_text = iss_log.read_text()
    iss_threads = mask_stores(split_threads(iss_log_text), masked, registers)
    if not iss_threads:
        return [Row(name, "iss", False, "ISS log is empty")], []
    problems = unparsed_lines(iss_log_text, "ISS")
    if problems:
        return [Row(name, "iss", False, problems[0])], []
    if name.startswith(GENERATED_PREFIXES):
        problems = generated_exceptions(iss_log_text)
        if problems:
            return [Row(name, "iss", False, problems[0])], []
    if config.get("check"):
        problems = kernel_check(iss_log, image)
        results.append(Row(name, f"iss check={config['check']}", not problems,
                           "; ".join(problems) or "kernel outputs match", tuple(problems)))

    # the ISS takes its interrupts and wakes from each testbench log, so these runs are
    # compared with their own replay, and runs with interrupts not with each other
    replay = any(key in config for key in ("irq", "ctl", "debug", "resume"))
    comparable = not any(key in config for key in ("irq", "ctl"))
    first_threads = None
    first_label = None
    for config_run in [item for item in runs if item.mode in modes]:
        tag = config_run.tag
        label = config_run.label
        rtl_log = work / f"rtl_{tag}.log"
        timed_log = work / f"rtl_{tag}.tlog"
        line_log = work / f"rtl_{tag}.irq"
        memory_dump = work / f"rtl_{tag}.mem"
        port_log = work / f"rtl_{tag}.port"
        cmd = [str(tb_bin), f"+dir={image}", f"+log={rtl_log}", f"+tlog={timed_log}",
               f"+dmem_dump={memory_dump}"]
        waits_checked = "lock_wait" in config and config_run.lock_wait
        if waits_checked:
            cmd.append(f"+port_log={port_log}")
        if replay:
            cmd.append(f"+irq_log={line_log}")
        cmd += config_run.plusargs()
        cmd.append("+iss_records=" + ",".join(str(len(iss_threads.get(tid, [])))
                                                for tid in range(4)))
        cmd.append(f"+verilator+error+limit+{ERROR_LIMIT}")
        code, text = run(cmd, log=work / f"rtl_{tag}.out")
        verdict = last_line(text) if code is not None else text
        reports, reported = error_reports(text if code is not None else "")
        ended = END_RE.fullmatch(verdict)
        if not ended:
            stop = verdict or f"testbench exited with {code}"
            problems = reports + [f"{stop} (commit log and memory not compared)"]
            results.append(Row(name, label, False, "; ".join(problems), tuple(problems)))
            continue
        counted = int(ended.group(1) or 0)
        problems = list(reports)
        if counted != reported:
            problems.append(f"the simulator counted {counted} errors, the output reports "
                            f"{reported}")
        if code == 0 and (counted or reported):
            problems.append("testbench exited with 0 after an error report")
        elif code != 0 and not counted:
            problems.append(f"testbench exited with {code} after TB PASS")
        log_text = rtl_log.read_text() if rtl_log.exists() else ""
        rtl_threads = mask_stores(split_threads(log_text), masked, registers)
        reference = iss_threads
        problems += unparsed_lines(log_text, "testbench")
        if replay:
            replay_log = work / f"iss_{tag}.log"
            # the timed log gives the cycles that the line record is matched against
            replay_cmd = [str(iss_bin), "--dir", str(image), "--log", str(replay_log),
                          "--irq-log", str(timed_log), "--line-log", str(line_log)]
            replay_cmd += iss_threads_arg
            if debug_thread is not None and not debug_absent:
                replay_cmd += ["--resume", str(debug_thread)]
            if "resume" in config:
                tid, _, count = config["resume"].partition(":")
                replay_cmd += ["--resume", tid] * int(count)
            code, iss_text = run(replay_cmd, log=work / f"iss_{tag}.out")
            if code != 0:
                problems.append(f"ISS replay exited with {code}: {tail(iss_text, 2).strip()}")
            elif config.get("expect_wakes"):
                problems += wake_problems(config["expect_wakes"], iss_text)
            replay_text = replay_log.read_text() if replay_log.exists() else ""
            reference = mask_stores(split_threads(replay_text), masked, registers)
            problems += unparsed_lines(replay_text, "ISS replay")
            if not reference:
                problems.append("the ISS replay log is empty")
            if debug_absent:
                problems += absent_debug_problems(text, debug_thread)
            else:
                control = config.get("ctl", "")
                for item in config_run.extra:
                    if item.startswith("+ctl="):
                        control = item.split("=", 1)[1]
                problems += debug_problems(text, reference, debug_thread is not None,
                                           sched_value(config, config_run), control,
                                           packet_sizes(image))
                if control == "halt_access":
                    problems += access_problems(text, reference, sched_value(config, config_run),
                                                packet_sizes(image))
        problems += compare_logs(reference, rtl_threads, "iss", "rtl")
        if any(item.startswith("+axi_overlap=") for item in config_run.extra):
            if "TB INFO axi read of ID accepted while a write was open" not in text:
                problems.append("no AXI read overlapped a write")
            if "debug_write" in config and not info_value(text, "debug_overlaps"):
                problems.append("no AXI transfer was presented beside a debug access")
        if any(item.startswith("+axi_second=") for item in config_run.extra):
            if not info_value(text, "second_reads") or not info_value(text, "second_writes"):
                problems.append("no second AXI read or write waited beside a held response")
        if config_run.reset_at:
            on_lock = "+reset_on_lock=1" in config_run.extra
            problems = reset_problems(text, on_lock) + problems
        elif comparable and first_threads is None:
            first_threads = rtl_threads
            first_label = label
        elif comparable:
            problems += compare_logs(first_threads, rtl_threads, f"[{first_label}]", "this run")
        if config.get("check"):
            problems += kernel_check(rtl_log, image)
        if words:
            problems += check_words(image, log_text, words)
        problems += memory_problems(image, log_text, memory_dump)
        if abandoned:
            problems += abandon_problems(timed_log, abandoned)
        if config.get("error_beats_retry"):
            problems += error_retry_problems(timed_log)
        problems += timing_problems(config, config_run, timed_log)
        problems += turn_problems(config, config_run, timed_log, image)
        problems += owed_problems(config, config_run, timed_log, line_log)
        waited, wait_summary = [], ""
        if waits_checked:
            waited, wait_summary = lock_wait_problems(config, config_run, port_log)
        problems += waited
        problems += park_problems(timed_log, text, "perf_clear" in config)
        control = config.get("ctl", "")
        for item in config_run.extra:
            if item.startswith("+ctl="):
                control = item.split("=", 1)[1]
        counted, cycle_counted = counter_problems(timed_log, image, config, control,
                                                  job.threads)
        problems += counted
        # CYCLE after PERF_CLEAR is judged in a row of its own, so that the other counters of
        # the case stay checked while it is a known issue
        if "perf_clear" in config:
            if cycle_counted is None:
                cycle_counted = ["CYCLE after PERF_CLEAR was not judged"]
            cycle_row = Row(f"{name}_cycle", label, not cycle_counted,
                            "; ".join(cycle_counted) or "CYCLE restarted at PERF_CLEAR",
                            tuple(cycle_counted))
        else:
            cycle_row = None
        cycles = ended.group(2)
        if problems == reports:
            detail = "; ".join(problems + [f"every other check passed, cycles={cycles}"])
        else:
            detail = "; ".join(problems)
        if problems:
            results.append(Row(name, label, False, detail, tuple(problems)))
        else:
            results.append(Row(name, label, True, " ".join(
                item for item in (f"cycles={cycles}", wait_summary) if item)))
            finished.append(CaseRun(name, config_run, image, timed_log, text))
        if cycle_row:
            results.append(cycle_row)
    return results, finished


# measurements from the timed logs

TIMED_RE = re.compile(r"(\d+) T(\d+) ([0-9a-f]{8}) ([CX]) ")
EVENT_RE = re.compile(r"(\d+) (retry|error) T(\d+) ")

# 16x16 multiplies per instruction of the multiplying XU operations. A slot has four 16x16
# multipliers, of which a 32x16 lane takes two and a 32x32 multiply (mpy, mpyi) all four.
XU_MACS = {16: 4, 17: 4, 18: 4, 19: 4, 20: 4, 21: 4, 22: 4, 23: 2}


def read_timed(path):
    records = []
    events = []
    for row in Path(path).read_text().splitlines():
        match = TIMED_RE.match(row)
        if match:
            records.append((int(match.group(1)), int(match.group(2)), int(match.group(3), 16),
                            match.group(4) == "X"))
            continue
        match = EVENT_RE.match(row)
        if match:
            events.append((int(match.group(1)), int(match.group(3))))
    return records, events


def packet_macs(image):
    words = [int(row, 16) for row in (image / "imem.hex").read_text().split()]
    cache = {}

    def macs(pc):
        if pc not in cache:
            count = 0
            for index in range(4):
                slot = pc // 4 + index
                word = words[slot] if slot < len(words) else 0
                parse = word >> 30
                if parse != 0 and (word >> 26) & 3 == 3:
                    count += XU_MACS.get((word >> 20) & 0x3F, 0)
                if parse in (0, 2):
                    break
            cache[pc] = count
        return cache[pc]

    return macs


def info_value(text, key):
    match = re.search(rf"\b{key}=(\d+)", text)
    return int(match.group(1)) if match else None


def measure_mac(item):
    records, _ = read_timed(item.timed_log)
    macs = packet_macs(item.image)
    mac_records = [(cycle, macs(pc)) for cycle, tid, pc, exc in records if not exc and macs(pc)]
    if not mac_records:
        return None, "no MAC packet in the trace", False
    first = mac_records[0][0]
    last = mac_records[-1][0]
    total = sum(count for _, count in mac_records)
    window = last - first + 1
    value = total / (8 * window)
    counter = info_value(item.output, "macs")
    bank_retries = info_value(item.output, "bank_retries")
    lock_retries = info_value(item.output, "lock_retries")
    how = (f"{total} MACs of {len(mac_records)} committed MAC packets counted from the trace, "
           f"over the {window} cycles from the first to the last MAC packet commit of the four "
           f"threads, {MAC_CASE} in interleaved mode without injection, MACS counter {counter}, "
           f"bank conflict retries {bank_retries}, lock retries {lock_retries}")
    passed = value >= MAC_TARGET and bank_retries == 0 and counter == total
    return f"{100 * value:.1f}%", how, passed


def packets_per_cycle(item):
    records, _ = read_timed(item.timed_log)
    times = [cycle for cycle, tid, pc, exc in records]
    if len(times) < 2:
        return None, 0
    return (len(times) - 1) / (times[-1] - times[0]), len(times)


def measure_dynamic(items):
    by_mode = {item.run.mode: item for item in items}
    if set(by_mode) != {0, 1}:
        return None, "a run of each mode is needed", False
    rate0, count0 = packets_per_cycle(by_mode[0])
    rate1, count1 = packets_per_cycle(by_mode[1])
    if not rate0 or not rate1:
        return None, "too few records", False
    value = rate1 / rate0
    how = (f"{DYN_CASE}, one thread, packets per cycle between its first and last commit: "
           f"dynamic {rate1:.4f} over {count1} packets, interleaved {rate0:.4f} over {count0}")
    return f"{value:.3f}", how, value >= DYN_TARGET


# intervals between consecutive records of the reserved thread, without those that hold a retried or
# faulted access of thread 0 or that start or end at an exception record
def reserved_intervals(timed_log, reserved=0):
    records, events = read_timed(timed_log)
    times = [(cycle, exc) for cycle, tid, pc, exc in records if tid == reserved]
    stalls = sorted(cycle for cycle, tid in events if tid == reserved)
    kept = []
    excluded = 0
    for (start, start_exc), (end, end_exc) in zip(times, times[1:]):
        if start_exc or end_exc or any(start <= cycle < end for cycle in stalls):
            excluded += 1
        else:
            kept.append(end - start)
    return kept, excluded


def measure_reserved(items):
    worst = 0
    counts = []
    for item in sorted(items, key=lambda entry: entry.run.mode):
        kept, excluded = reserved_intervals(item.timed_log)
        if not kept:
            return None, f"no interval of thread 0 in mode {item.run.mode}", False
        worst = max(worst, max(kept))
        counts.append(f"mode {item.run.mode}: {len(kept)} intervals, {excluded} excluded, "
                      f"longest {max(kept)}")
    if len(counts) != 2:
        return None, "a run of each mode is needed", False
    how = (f"{RESV_CASE}, longest interval between consecutive commits of reserved thread 0 "
           f"while threads 1 to 3 see 10% data and fetch retries; intervals with a retry or "
           f"error answer to thread 0 or an exception record of thread 0 are excluded; "
           + "; ".join(counts))
    return str(worst), how, worst <= RESV_TARGET


IRQ_RISE_RE = re.compile(r"(\d+) irq L(\d+)$")
ENTRY_RE = re.compile(r"(\d+) T(\d+) [0-9a-f]{8} X ([0-9a-f]{4}) -> ([0-9a-f]{8})")


# cycles from the rise of a line of the reserved thread to the issue of the first handler
# packet, which is its trace record less the six stages
def irq_latencies(item, config):
    resv = int(config.get("resv", "-1"), 0)
    lines = {int(field.split(":")[0]) for field in config.get("irq", "").split(",") if field
             and int(field.split(":")[1]) == resv}
    rises = {}
    entry = None
    latencies = []
    lost = 0
    for row in Path(item.timed_log).read_text().splitlines():
        match = IRQ_RISE_RE.match(row)
        if match:
            if int(match.group(2)) in lines:
                rises[int(match.group(2))] = int(match.group(1))
            continue
        match = ENTRY_RE.match(row)
        if match and int(match.group(2)) == resv and 0x80 <= int(match.group(3), 16) < 0xA0:
            line = int(match.group(3), 16) - 0x80
            entry = (line, int(match.group(4), 16))
            continue
        match = TIMED_RE.match(row)
        if match and int(match.group(2)) == resv and entry is not None:
            line, vector = entry
            entry = None
            if int(match.group(3), 16) != vector or line not in rises:
                lost += 1
                continue
            latencies.append(int(match.group(1)) - ISSUE_TO_RECORD - rises.pop(line))
    return latencies, lost


def measure_irq(items):
    worst = 0
    counts = []
    for item in sorted(items, key=lambda entry: entry.run.mode):
        config = read_config(item.image)
        latencies, lost = irq_latencies(item, config)
        if not latencies:
            return None, f"no interrupt of the reserved thread in mode {item.run.mode}", False
        worst = max(worst, max(latencies))
        counts.append(f"mode {item.run.mode}: {len(latencies)} interrupts, worst {max(latencies)}, "
                      f"mean {sum(latencies) / len(latencies):.1f}"
                      + (f", {lost} entries not matched" if lost else ""))
    if len(counts) != 2:
        return None, "a run of each mode is needed", False
    how = (f"{IRQ_CASE}, cycles from the rise of irq_i to the issue of the first handler packet of "
           f"reserved thread 0, taken as its trace record less {ISSUE_TO_RECORD} cycles, lines "
           f"raised at random times, 10% data and fetch retries on every thread and 50% on the "
           f"vector line; " + "; ".join(counts))
    return str(worst), how, worst <= IRQ_TARGET


FETCH_RE = re.compile(r"(\d+) fetch T(\d+)$")


# longest wait of each thread between its records and between its fetch requests, from its
# first to its last record
def fairness_gaps(item):
    records, _ = read_timed(item.timed_log)
    fetches = []
    for row in Path(item.timed_log).read_text().splitlines():
        match = FETCH_RE.match(row)
        if match:
            fetches.append((int(match.group(1)), int(match.group(2))))
    gaps = {}
    for tid in sorted({thread for _, thread, _, _ in records}):
        times = [cycle for cycle, thread, _, _ in records if thread == tid]
        asks = [cycle for cycle, thread in fetches if thread == tid and times[0] <= cycle <= times[-1]]
        issue = max((b - a for a, b in zip(times, times[1:])), default=0)
        fetch = max((b - a for a, b in zip(asks, asks[1:])), default=0)
        gaps[tid] = (issue, fetch)
    return gaps


def measure_fairness(items):
    worst_issue = 0
    worst_fetch = 0
    counts = []
    for item in sorted(items, key=lambda entry: entry.run.mode):
        gaps = fairness_gaps(item)
        if len(gaps) != 4:
            return None, f"{len(gaps)} threads ran in mode {item.run.mode}, four are needed", False
        worst_issue = max(worst_issue, max(issue for issue, _ in gaps.values()))
        worst_fetch = max(worst_fetch, max(fetch for _, fetch in gaps.values()))
        counts.append(f"mode {item.run.mode}: " + ", ".join(
            f"T{tid} {issue}/{fetch}" for tid, (issue, fetch) in sorted(gaps.items())))
    if len(counts) != 2:
        return None, "a run of each mode is needed", False
    how = (f"{FAIR_CASE}, four threads, 30% fetch retries, longest cycles of each thread between "
           f"consecutive records and between consecutive fetch requests (issue/fetch); no bound "
           f"is stated in the specification, so the figure is reported and not checked; "
           + "; ".join(counts))
    return f"{worst_issue}/{worst_fetch}", how, True


def measure(finished):
    rows = []
    lines = []

    def pick(case, runs):
        return [item for item in finished if item.case == case and item.run in runs]

    plans = [
        ("mac_utilization", lambda: measure_mac(pick(MAC_CASE, [MAC_RUN])[0])
         if pick(MAC_CASE, [MAC_RUN]) else (None, f"no passing {MAC_CASE} run", False)),
        ("dynamic_speedup", lambda: measure_dynamic(pick(DYN_CASE, DYN_RUNS))),
        ("reservation_interval", lambda: measure_reserved(pick(RESV_CASE, RESV_RUNS))),
        ("irq_latency", lambda: measure_irq(pick(IRQ_CASE, IRQ_RUNS))),
        ("fetch_fairness", lambda: measure_fairness(pick(FAIR_CASE, FAIR_RUNS))),
    ]
    for name, plan in plans:
        value, how, passed = plan()
        lines.append(f"RESULT {name} {value if value is not None else 'none'} ({how})")
        kind = "report" if name in UNBOUNDED else "target"
        rows.append(Row(f"measure_{name}", kind, passed, value if value is not None else how))
    return rows, lines


def run_unit(seeds, jobs):
    unit_bin = verilator_build("tb_dmem_unit", [UNIT_FILES], BIN_BUILD / "tb" / "unit",
                               "tb_dmem_unit", jobs, extra=["--main"])
    logs = TB_BUILD / "unit"
    logs.mkdir(parents=True, exist_ok=True)
    results = []
    for seed in seeds:
        code, text = run([str(unit_bin), f"+seed={seed}"] + initial_state(seed),
                         log=logs / f"seed{seed}.out")
        verdict = last_line(text) if code is not None else text
        passed = code == 0 and any(row.startswith("DMEM UNIT PASS") for row in text.splitlines())
        detail = next((row for row in text.splitlines() if row.startswith("DMEM UNIT")), verdict)
        results.append(Row("dmem_unit", f"seed={seed}", passed, detail))
    return results


def random_cases(quick, filters):
    global TWO_THREAD_RANDOM_NAMES
    require_file(RANDPROG, "random program generator")
    code, text = run([sys.executable, str(RANDPROG), "--list-seeds"])
    if code != 0:
        raise Setup(f"randprog.py --list-seeds failed\n{tail(text)}")
    seeds = text.split()
    if not seeds:
        raise Setup("randprog.py lists no seeds")
    TWO_THREAD_RANDOM_NAMES = {f"rand_{seed}" for seed in seeds[:TWO_THREAD_RANDOM]}
    if quick:
        seeds = seeds[:1]
    out_dir = TB_BUILD / "random"
    out_dir.mkdir(parents=True, exist_ok=True)
    cases = []
    for seed in seeds:
        case = out_dir / f"rand_{seed}.eas"
        if not any(selected(job.name, filters) for job in case_jobs(case)):
            continue
        code, text = run([sys.executable, str(RANDPROG), "--seed", seed, "-o", str(case)])
        if code != 0:
            raise Setup(f"randprog.py --seed {seed} failed\n{tail(text)}")
        cases.append(case)
    return cases


def soak_row(seed):
    if seed < SOAK_TRAFFIC_FIRST:
        return seed % SOAK_EARLIER_ROWS
    if seed < SOAK_STREAM_FIRST:
        return seed % SOAK_TRAFFIC_ROWS
    return seed % len(SOAK_SHAPES)


def soak_lock_wait(row):
    options = SOAK_SHAPES[row]
    return (any(item in MEMOP_SHAPES for item in options)
            and not any(item in SOAK_ENTRY_SHAPES for item in options))


# every thread ends with a load that parks on an l2 fill, which the reset in mid-traffic waits for
def soak_shape(seed, crowd=False):
    options = SOAK_SHAPES[soak_row(seed)] + ("--l2-touch",)
    if soak_lock_wait(soak_row(seed)):
        options += ("--lock-wait",)
    if crowd and any(item in MEMOP_SHAPES for item in options):
        options += ("--crowd",)
    return options


# with rows given, the seeds of other rows are passed over, so every seed keeps its program
def soak_seeds(first, count, rows=None):
    seeds = []
    seed = first
    while len(seeds) < count:
        if rows is None or soak_row(seed) in rows:
            seeds.append(seed)
        seed += 1
    return seeds


def soak_cases(seeds, crowd=False):
    require_file(RANDPROG, "random program generator")
    out_dir = TB_BUILD / "soak"
    out_dir.mkdir(parents=True, exist_ok=True)
    cases = []
    for seed in seeds:
        case = out_dir / f"{SOAK_PREFIX}{seed}.eas"
        code, text = run([sys.executable, str(RANDPROG), "--seed", str(seed), "-o", str(case)]
                         + list(soak_shape(seed, crowd)))
        if code != 0:
            raise Setup(f"randprog.py --seed {seed} failed\n{tail(text)}")
        cases.append(case)
    return cases


# runs of one soak program: both modes without injection, both modes with random retries
# and spurious wakes, and one run of each control test, the AXI overlap, the reset and with
# memops the reset between the passes of a memop in a random mode, all with seeds drawn
# from the program's seed
def soak_runs(seed):
    rng = random.Random(seed)

    def tb_seed():
        return rng.randrange(1, 1 << 31)

    def injection():
        return dict(dretry=rng.choice([0, 5, 10, 20, 40]), iretry=rng.choice([0, 5, 10, 20, 40]),
                    swake=rng.choice([0, 0, 2, 5]),
                    inject_threads=0xF if rng.random() < 0.7 else rng.randrange(1, 16))

    runs = [Run(0, tb_seed()), Run(1, tb_seed())]
    runs += [Run(mode, tb_seed(), **injection()) for mode in (0, 1)]
    for extra in (("+ctl=halt",), ("+ctl=sched",), ("+axi_overlap=50",)):
        runs.append(Run(rng.randint(0, 1), tb_seed(), **injection(), extra=extra,
                        lock_wait=not set(extra) & set(SOAK_CONTROL_TESTS)))
    runs.append(Run(rng.randint(0, 1), tb_seed(), **injection(), reset_at=rng.randint(20, 80)))
    if any(item in MEMOP_SHAPES for item in soak_shape(seed)):
        runs.append(Run(rng.randint(0, 1), tb_seed(), **injection(), reset_at=rng.randint(1, 40),
                        extra=LOCK_RESET_EXTRA))
    return runs


def soak_summary(results, seeds, crowd=False):
    lines = []
    for mode in (0, 1):
        rows = [row for row in results if row[1].startswith(f"mode={mode} ")]
        passed = sum(1 for row in rows if row[2])
        lines.append(f"mode {mode}: {len(rows)} runs, {passed} passed, {len(rows) - passed} failed")
    other = [row for row in results if not row[1].startswith("mode=")]
    failing = sorted({row[0] for row in results if not row[2]})
    text = (f"SOAK {len(seeds)} programs{' crowded' if crowd else ''}, seeds {seeds[0]} to "
            f"{seeds[-1]}; " + "; ".join(lines)
            + f"; {len(other)} assembly or ISS failures; failing programs: "
            + (" ".join(failing) or "none"))
    shapes = {}
    for row in results:
        match = re.match(rf"{SOAK_PREFIX}(\d+)", row[0])
        if match:
            shapes.setdefault(soak_row(int(match.group(1))), []).append(row)
    for shape, rows in sorted(shapes.items()):
        runs = [row for row in rows if row[1].startswith("mode=")]
        passed = sum(1 for row in runs if row[2])
        text += (f"\nSOAK shape {shape}: {len({row[0] for row in rows})} programs, {len(runs)} runs, "
                 f"{passed} passed, {len(rows) - passed} failed")
    return text


def selected(name, filters):
    return not filters or any(pattern in name for pattern in filters)


def case_jobs(case):
    name = case.stem
    if name.startswith(TWO_THREAD_PREFIX):
        return [Job(case, TWO_THREADS)]
    jobs = [Job(case)]
    if name in TWO_THREAD_CASES or name in TWO_THREAD_RANDOM_NAMES:
        jobs.append(Job(case, TWO_THREADS))
    return jobs


# a mode-0 run with retries and wakes for every thread but those that turn_interval checks
def turn_runs(case):
    checked = 0
    for row in case.read_text().splitlines():
        match = TURN_KEY_RE.match(row)
        if match:
            checked = 0
            for item in match.group(1).split(","):
                if item.strip():
                    checked |= 1 << parse_number(item.split(":")[0])
    others = 0xF & ~checked
    if not checked or not others:
        return []
    return [Run(0, TURN_SEED, 10, 10, 2, inject_threads=others)]


def case_runs(job, quick, measure_only):
    name = job.case.stem
    if job.threads != FULL_THREADS:
        if measure_only:
            return []
        if quick or name in TWO_THREAD_CASES:
            return list(QUICK_RUNS)
        if name == TWO_THREAD_RESV_CASE:
            return TWO_THREAD_RUNS + TWO_THREAD_RESV_RUNS
        return list(TWO_THREAD_RUNS)
    if measure_only:
        return list(MEASURE_RUNS.get(name, []))
    if quick:
        return list(QUICK_RUNS)
    runs = list(FULL_RUNS)
    if any(name.startswith(prefix) for prefix in RESET_CASES):
        runs += RESET_RUNS
    if name == LOCK_RESET_CASE or any(LOCK_WAIT_KEY_RE.match(row)
                                      for row in job.case.read_text().splitlines()):
        runs += LOCK_RESET_RUNS
    if any(name.startswith(prefix) for prefix in CONTROL_CASES):
        runs += CONTROL_RUNS
    if any(name.startswith(prefix) for prefix in OVERLAP_CASES):
        runs += OVERLAP_RUNS
    if any(name.startswith(prefix) for prefix in SECOND_CASES):
        runs += SECOND_RUNS
    runs += turn_runs(job.case)
    # the plain runs already hold those of MAC_CASE and DYN_CASE
    if name in (RESV_CASE, IRQ_CASE, FAIR_CASE):
        runs += MEASURE_RUNS[name]
    return runs


def main():
    global BUILD, TB_BUILD, BIN_BUILD, ISS_BUILD
    started = time.monotonic()
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="one run per mode, no injection")
    parser.add_argument("--measure", action="store_true", help="only the measurement runs")
    parser.add_argument("--jobs", type=int, default=machine_jobs(),
                        help="parallel builds and cases (default: the cores of this machine)")
    parser.add_argument("--build", help="build folder (default build)")
    parser.add_argument("--bin-build", help="build folder of the ISS and the plain testbenches, "
                        "shared with other runs (default: the build folder)")
    parser.add_argument("--tb-bin", help="use this testbench binary instead of building one")
    parser.add_argument("--known-any-run", action="store_true",
                        help="match known issues by case and failure only, for a testbench whose "
                             "random draws differ from the plain build's")
    parser.add_argument("--tb2-bin", help="use this two-thread testbench binary instead of "
                        "building one")
    parser.add_argument("--iss-bin", help="use this ISS binary instead of building one")
    parser.add_argument("--soak", type=int, metavar="COUNT",
                        help="run COUNT random programs of new seeds instead of the suite")
    parser.add_argument("--soak-first", type=int, metavar="SEED",
                        help="first seed of --soak, required with it")
    parser.add_argument("--soak-shapes", metavar="ROWS",
                        help="comma-separated shape rows of --soak, whose seeds alone are run")
    parser.add_argument("--soak-crowd", action="store_true",
                        help="crowd the memops of --soak programs onto one or two banks")
    parser.add_argument("filters", nargs="*", help="run the cases whose names contain one of these")
    args = parser.parse_args()
    soak = args.soak is not None
    if soak and (args.soak_first is None or args.soak < 1 or args.quick or args.measure
                 or args.filters):
        parser.error("--soak takes a count of at least 1 and --soak-first, and no filters, "
                     "--quick or --measure")
    rows = None
    if args.soak_shapes is not None:
        try:
            rows = {int(item) for item in args.soak_shapes.split(",")}
        except ValueError:
            rows = set()
        if not soak or not rows or not rows <= set(range(len(SOAK_SHAPES))):
            parser.error(f"--soak-shapes takes rows 0 to {len(SOAK_SHAPES) - 1}, with --soak")
    if args.soak_crowd and not soak:
        parser.error("--soak-crowd takes --soak")
    if args.build:
        BUILD = Path(args.build).resolve()
        TB_BUILD = BUILD / "tb"
    BIN_BUILD = Path(args.bin_build).resolve() if args.bin_build else BUILD
    ISS_BUILD = BIN_BUILD / "iss"

    results = []
    try:
        require_tool("verilator")
        issues = read_known_issues()

        if selected("dmem_unit", args.filters) and not args.measure and not soak:
            require_file(UNIT_FILES, "memory unit test file list")
            results += run_unit(UNIT_SEEDS_QUICK if args.quick else UNIT_SEEDS_FULL,
                                max(1, args.jobs))

        cases = sorted(CASES.glob("*.eas"))
        if soak:
            seeds = soak_seeds(args.soak_first, args.soak, rows)
            cases = soak_cases(seeds, args.soak_crowd)
        elif args.measure:
            cases = [case for case in cases if case.stem in MEASURE_CASES]
        else:
            cases += random_cases(args.quick, args.filters)
        jobs = [job for case in cases for job in case_jobs(case)
                if selected(job.name, args.filters)
                and not (args.measure and job.threads != FULL_THREADS)]
        left_out = set()
        if args.tb_bin and not args.tb2_bin and any(job.threads != FULL_THREADS for job in jobs):
            # a given four-thread binary says nothing of the two-thread build
            print("NOTE two-thread runs left out, --tb-bin was given without --tb2-bin")
            left_out = {job.name for job in jobs if job.threads != FULL_THREADS}
            jobs = [job for job in jobs if job.threads == FULL_THREADS]
        if not jobs and not results:
            raise Setup(f"no test case in {CASES} matches {args.filters or 'anything'}")

        tb_bins = {}
        if jobs:
            require_file(ASSEMBLER, "assembler")
            if args.iss_bin:
                iss_bin = Path(args.iss_bin).resolve()
                require_file(iss_bin, "ISS binary")
            else:
                iss_bin = build_iss()
            builds = {job.threads for job in jobs}
            if FULL_THREADS in builds and args.tb_bin:
                tb_bins[FULL_THREADS] = Path(args.tb_bin).resolve()
                require_file(tb_bins[FULL_THREADS], "testbench binary")
            elif FULL_THREADS in builds:
                require_file(CORE_FILES, "core file list")
                tb_bins[FULL_THREADS] = verilator_build("tb_eel_core", [CORE_FILES, TB_FILES],
                                                        BIN_BUILD / "tb" / "obj", "tb_eel_core",
                                                        max(1, args.jobs))
            if TWO_THREADS in builds and args.tb2_bin:
                tb_bins[TWO_THREADS] = Path(args.tb2_bin).resolve()
                require_file(tb_bins[TWO_THREADS], "two-thread testbench binary")
            elif TWO_THREADS in builds:
                require_file(CORE_FILES, "core file list")
                tb_bins[TWO_THREADS] = verilator_build(
                    "tb_eel_core", [CORE_FILES, TB_FILES], BIN_BUILD / "tb" / "obj_t2",
                    "tb_eel_core", max(1, args.jobs), extra=[f"-GNUM_THREADS={TWO_THREADS}"])
    except Setup as problem:
        print(f"ERROR {problem}")
        print("0 passed, 1 failed")
        return 1

    tally = Tally(issues, args.known_any_run)
    for row in results:
        tally.report(row)

    finished = []
    if soak:
        runs_of = {job: soak_runs(int(job.case.stem[len(SOAK_PREFIX):])) for job in jobs}
    else:
        runs_of = {job: case_runs(job, args.quick, args.measure) for job in jobs}
    # cases with the most runs start first to shorten the tail, and report in name order
    order = sorted(jobs, key=lambda job: -len(runs_of[job]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {job: pool.submit(run_case, job, runs_of[job], tb_bins[job.threads], iss_bin)
                   for job in order}
        for job in jobs:
            rows, done = futures[job].result()
            for row in rows:
                tally.report(row)
            results += rows
            finished += done
            # the files of a passing soak program are removed to bound the disk space
            if soak and all(row[2] for row in rows):
                shutil.rmtree(TB_BUILD / "run" / job.name, ignore_errors=True)

    if soak:
        print(soak_summary(results, seeds, args.soak_crowd))
    elif args.measure or (not args.quick and not args.filters):
        rows, lines = measure(finished)
        for row in rows:
            tally.report(row)
        results += rows
        for line in lines:
            print(line)
        BUILD.mkdir(parents=True, exist_ok=True)
        (BUILD / "results.txt").write_text("\n".join(lines) + "\n")

    # an entry that selects no run is judged only where the whole suite ran
    if not (soak or args.quick or args.measure or args.filters):
        tally.unused(left_out)
    counts = tally.counts
    failed = counts["FAIL"] + counts["STALE"]
    if counts["KNOWN"]:
        print(f"{counts['KNOWN']} known")
    if counts["STALE"]:
        print(f"{counts['STALE']} known issues no longer occur")
    print(f"{counts['PASS']} passed, {failed} failed")
    print(f"total time {time.monotonic() - started:.0f} s")
    return 1 if failed else 0


class Tally:
    def __init__(self, issues, any_run=False):
        self.issues = issues
        self.any_run = any_run
        self.counts = {"PASS": 0, "KNOWN": 0, "FAIL": 0, "STALE": 0}
        self.used = set()
        self.names = set()

    def report(self, row):
        status, listed, stale, unlisted = judge(row, self.issues, self.any_run)
        self.counts[status] += 1
        self.names.add(row.name)
        self.used.update(issue.line for issue in listed)
        text = f"{status:5} {row.name} {row.label} {row.detail}"
        if status == "FAIL" and listed:
            text += " (not a known issue: " + "; ".join(unlisted) + ")"
        for issue in stale:
            self.counts["STALE"] += 1
            text += (f"\nSTALE {row.name} {row.label} known issue of line {issue.line} "
                     f"({issue.failure}) no longer occurs")
        print(text, flush=True)

    def unused(self, left_out):
        for issue in self.issues:
            if self.any_run or issue.line in self.used or issue.case in left_out:
                continue
            where = "no run of the case" if issue.case in self.names else "no case of the suite"
            self.counts["STALE"] += 1
            print(f"STALE {issue.case} known issue of line {issue.line} ({issue.failure}) "
                  f"selects {where}")


if __name__ == "__main__":
    sys.exit(main())
