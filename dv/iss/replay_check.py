#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
ASSEMBLER = ROOT / "dv" / "asm" / "eelasm.py"
CASES = ROOT / "dv" / "tests" / "cases"
VECTOR = 0x860

RECORD_RE = re.compile(r"T(\d+) ([0-9a-f]{8}) ([CX]) .*-> ([0-9a-f]{8})$")
COUNT_RE = re.compile(r"replay entries=(\d+) wakes_ie_clear=(\d+) wakes_ie_set=(\d+) "
                      r"resumes=(\d+)")
FIRST_CYCLE = 1000
STEP = 20


class Checker:
    def __init__(self, iss, build):
        self.iss = iss
        self.build = build
        self.checks = 0
        self.failures = []

    def expect(self, condition, text):
        self.checks += 1
        if not condition:
            self.failures.append(text)

    def assemble(self, case):
        image = self.build / case / "image"
        image.mkdir(parents=True, exist_ok=True)
        subprocess.run([sys.executable, str(ASSEMBLER), str(CASES / f"{case}.eas"), "-o",
                        str(image)], check=True, stdout=subprocess.DEVNULL)
        return image

    def run(self, image, name, irq_lines=None, line_rows=None, resume=()):
        work = image.parent
        log = work / f"{name}.log"
        cmd = [str(self.iss), "--dir", str(image), "--log", str(log)]
        if irq_lines is not None:
            fake = work / f"{name}.rtl"
            fake.write_text("".join(row + "\n" for row in irq_lines))
            cmd += ["--irq-log", str(fake)]
        if line_rows is not None:
            lines = work / f"{name}.irq"
            lines.write_text("".join(row + "\n" for row in line_rows))
            cmd += ["--line-log", str(lines)]
        for tid in resume:
            cmd += ["--resume", str(tid)]
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        rows = log.read_text().splitlines() if log.exists() else []
        return result.returncode, result.stdout, rows


def thread_rows(rows, tid):
    return [row for row in rows if row.startswith(f"T{tid} ")]


def wake_counts(text):
    match = COUNT_RE.search(text)
    return tuple(int(item) for item in match.groups()) if match else None


# a stand-in timed log, one record every STEP cycles in log order
def timed(rows):
    return [f"{FIRST_CYCLE + STEP * index} {row}" for index, row in enumerate(rows)]


def cycle_of(timed_rows, tid, n):
    own = [row for row in timed_rows if row.split()[1] == f"T{tid}"]
    return int(own[n].split()[0])


def pulse(line, tid, rise, fall=None):
    target = f" T{tid}" if tid is not None else ""
    rows = [f"{rise} irq L{line}{target} rise"]
    if fall is not None:
        rows.append(f"{fall} irq L{line} fall")
    return rows


def entry(tid, pc, line):
    return f"T{tid} {pc:08x} X {0x80 + line:04x} -> {VECTOR:08x}"


# the interrupt goes before the thread's record n, or after its last record
def insert(rows, tid, n, line, pc_offset=0, kind="irq"):
    own = [index for index, row in enumerate(rows) if row.startswith(f"T{tid} ")]
    if n < len(own):
        at = own[n]
        pc = int(RECORD_RE.match(rows[at]).group(2), 16)
    else:
        at = own[-1] + 1
        pc = int(RECORD_RE.match(rows[own[-1]]).group(4), 16)
    if kind == "irq":
        new = entry(tid, pc + pc_offset, line)
    else:
        new = f"T{tid} {pc:08x} C -> {pc + 4:08x}"
    return rows[:at] + [new] + rows[at:], new


def check_loop(checker):
    image = checker.assemble("i_irq_loop")
    code, _, base = checker.run(image, "base")
    checker.expect(code == 0, "i_irq_loop: plain run failed")

    # inside the inner loop of thread 0 and the one-packet loop of thread 1
    fake, line0 = insert(base, 0, 20, 3)
    fake, line1 = insert(fake, 1, 30, 12)
    code, text, rows = checker.run(image, "two_entries", fake)
    checker.expect(code == 0, f"i_irq_loop: replay failed: {text.strip()}")
    for tid, n, line in ((0, 20, line0), (1, 30, line1)):
        own = thread_rows(rows, tid)
        checker.expect(own[:n] == thread_rows(base, tid)[:n],
                       f"i_irq_loop: T{tid} records before the entry changed")
        checker.expect(len(own) > n and own[n] == line,
                       f"i_irq_loop: T{tid} record {n + 1} is not '{line}'")
        checker.expect(len(own) > n + 1 and own[n + 1].startswith(f"T{tid} {VECTOR:08x} C"),
                       f"i_irq_loop: T{tid} does not continue at the vector")
        interrupted = RECORD_RE.match(line).group(2)
        returns = [row for row in own[n + 1:] if row.endswith(f"-> {interrupted}")]
        checker.expect(any("status=00000001" in row for row in returns[:1]),
                       f"i_irq_loop: T{tid} rte does not return to {interrupted} with IE set")

    code, _, again = checker.run(image, "fixpoint", rows)
    checker.expect(code == 0 and again == rows, "i_irq_loop: replay of its own log differs")

    fake, _ = insert(base, 0, 20, 3, pc_offset=4)
    code, text, _ = checker.run(image, "wrong_pc", fake)
    checker.expect(code == 3 and "next packet is at" in text,
                   f"i_irq_loop: wrong pc not caught (exit {code})")

    fake, _ = insert(base, 0, 2, 3)
    code, text, _ = checker.run(image, "ie_clear", fake)
    checker.expect(code == 3 and "STATUS.IE clear" in text,
                   f"i_irq_loop: entry with IE clear not caught (exit {code})")

    fake = base + [entry(2, 0x100, 5)]
    code, text, _ = checker.run(image, "not_started", fake)
    checker.expect(code == 1 and "not started" in text,
                   f"i_irq_loop: record of a thread not started accepted (exit {code})")


# a stand-in timed log and line record: a one-cycle pulse two cycles after the wait before
# record n of each wake, and a pulse from ten cycles before each entry to the cycle after it
def stand_in(rows, events):
    stamped = timed(rows)
    lines = []
    for tid, n, line, kind in events:
        if kind == "wake":
            wait = cycle_of(stamped, tid, n - 1)
            lines += pulse(line, tid, wait + 2, wait + 3)
        else:
            at = cycle_of(stamped, tid, n)
            lines += pulse(line, tid, at - 10, at + 1)
    return stamped, lines


def check_wait(checker):
    image = checker.assemble("i_irq_wait")
    code, _, base = checker.run(image, "base")
    checker.expect(code == 0, "i_irq_wait: plain run failed")
    first_wait = len(thread_rows(base, 0))
    end1 = len(thread_rows(base, 1))

    # woken with IE clear, so the log only shows that more records follow
    fake, _ = insert(base, 0, first_wait, 0, kind="wake")
    fake, _ = insert(fake, 1, end1, 0, kind="wake")
    wakes = [(0, first_wait, 1, "wake"), (1, end1, 9, "wake")]
    stamped, lines = stand_in(fake, wakes)
    code, text, woken = checker.run(image, "wake", stamped, lines)
    checker.expect(code == 0, f"i_irq_wait: wake replay failed: {text.strip()}")
    checker.expect(wake_counts(text) == (0, 2, 0, 0),
                   f"i_irq_wait: wake counts {wake_counts(text)}, expected two with IE clear")
    own = thread_rows(woken, 0)
    after_wait = RECORD_RE.match(own[first_wait - 1]).group(4)
    checker.expect(len(own) > first_wait and own[first_wait].startswith(f"T0 {after_wait} C"),
                   "i_irq_wait: T0 does not go on after the wait with IE clear")
    checker.expect(not any(" X " in row for row in own),
                   "i_irq_wait: T0 took an entry while IE was clear")

    # the same wakes without a line that allows them
    code, text, _ = checker.run(image, "wake_no_record", stamped)
    checker.expect(code == 3 and "no line record" in text,
                   f"i_irq_wait: wake without a line record not caught (exit {code})")
    other = [row.replace(" T0 ", " T1 ") if " L1 " in row else row for row in lines]
    code, text, _ = checker.run(image, "wake_other_thread", stamped, other)
    checker.expect(code == 3 and "T0 record" in text and "no line routed" in text,
                   f"i_irq_wait: wake by a line of another thread not caught (exit {code})")
    code, text, _ = checker.run(image, "wake_resume", stamped, [], resume=(0,))
    checker.expect(code == 3 and "T1 record" in text,
                   f"i_irq_wait: a restart of T0 allowed a wake of T1 (exit {code})")
    only_t1 = pulse(9, 1, cycle_of(stamped, 1, end1 - 1) + 2)
    code, text, _ = checker.run(image, "wake_resume_t0", stamped, only_t1, resume=(0,))
    checker.expect(code == 0 and wake_counts(text) == (0, 1, 0, 1),
                   f"i_irq_wait: restart of T0 by the control port refused: {text.strip()}")

    # the first and last cycles of a line that can wake T0 at its first wait
    wait = cycle_of(stamped, 0, first_wait - 1)
    after = cycle_of(stamped, 0, first_wait)
    t1_line = pulse(9, 1, cycle_of(stamped, 1, end1 - 1) + 2)
    for name, rows, allowed in (
            ("rise_last", pulse(1, 0, after - 8, after - 7), True),
            ("rise_late", pulse(1, 0, after - 7, after - 6), False),
            ("fall_first", pulse(1, 0, wait - 10, wait - 2), True),
            ("fall_early", pulse(1, 0, wait - 10, wait - 3), False)):
        code, text, _ = checker.run(image, name, stamped, rows + t1_line)
        if allowed:
            checker.expect(code == 0, f"i_irq_wait: {name} refused: {text.strip()}")
        else:
            checker.expect(code == 3 and "T0 record" in text,
                           f"i_irq_wait: {name} accepted (exit {code})")

    # second wait, with IE set
    second_wait = len(own)
    fake, line = insert(woken, 0, second_wait, 2)
    events = wakes + [(0, second_wait, 2, "entry")]
    stamped, lines = stand_in(fake, events)
    code, text, taken = checker.run(image, "entry_after_wait", stamped, lines)
    checker.expect(code == 0, f"i_irq_wait: entry after wait failed: {text.strip()}")
    own = thread_rows(taken, 0)
    after_wait = RECORD_RE.match(own[second_wait - 1]).group(4)
    checker.expect(own[second_wait] == line and line.split()[1] == after_wait,
                   "i_irq_wait: entry is not at the packet after the wait")
    checker.expect(any(f"r6={after_wait}" in row for row in own[second_wait:]),
                   "i_irq_wait: ELR read after rte is not the packet after the wait")

    # an entry needs a rise of its own line for its own thread
    unraised = [row for row in lines if " L2 " not in row]
    code, text, _ = checker.run(image, "entry_not_raised", stamped, unraised)
    checker.expect(code == 3 and "not raised" in text,
                   f"i_irq_wait: entry of a line that never rose not caught (exit {code})")
    moved = [row.replace(" T0 ", " T1 ") if " L2 " in row else row for row in lines]
    code, text, _ = checker.run(image, "entry_other_thread", stamped, moved)
    checker.expect(code == 3 and "not raised" in text,
                   f"i_irq_wait: entry of a line of another thread not caught (exit {code})")

    # at the final wait, so the thread ends only after its handler ran
    final_wait = len(own)
    fake, line = insert(taken, 0, final_wait, 2)
    events += [(0, final_wait, 2, "entry")]
    stamped, lines = stand_in(fake, events)
    code, text, final = checker.run(image, "entry_at_end", stamped, lines)
    own = thread_rows(final, 0)
    checker.expect(code == 0 and own[final_wait] == line,
                   f"i_irq_wait: entry at the final wait failed: {text.strip()}")
    wait_pc = own[final_wait - 1].split()[1]
    checker.expect(own[-1].split()[1] == wait_pc and
                   any("status=00000001" in row for row in own[final_wait:-1]),
                   "i_irq_wait: the thread does not run its handler to rte and wait again")

    code, text, again = checker.run(image, "fixpoint", timed(final), lines)
    checker.expect(code == 0 and again == final, "i_irq_wait: replay of its own log differs")
    checker.expect(wake_counts(text) == (2, 2, 0, 0),
                   f"i_irq_wait: counts {wake_counts(text)} after two entries and two wakes")

    # a short pulse is gone before the packet after a wait with IE set, which goes on
    fake, _ = insert(woken, 0, second_wait, 0, kind="wake")
    stamped, lines = stand_in(fake, wakes + [(0, second_wait, 2, "wake")])
    code, text, gone = checker.run(image, "wake_ie_set", stamped, lines)
    checker.expect(code == 0 and wake_counts(text) == (0, 2, 1, 0),
                   f"i_irq_wait: wake with IE set by a pulse that has gone refused: "
                   f"{text.strip()}")
    own = thread_rows(gone, 0)
    after_wait = RECORD_RE.match(own[second_wait - 1]).group(4)
    checker.expect(len(own) > second_wait and own[second_wait].startswith(f"T0 {after_wait} C"),
                   "i_irq_wait: T0 does not go on after the wait with IE set")

    # the same wake while the line is still high at the packet after the wait
    held = [row for row in lines if " L2 " not in row]
    held += pulse(2, 0, cycle_of(stamped, 0, second_wait - 1) + 2)
    code, text, _ = checker.run(image, "wake_ie_set_held", stamped, held)
    checker.expect(code == 3 and "STATUS.IE set" in text and "still its request" in text,
                   f"i_irq_wait: wake with IE set while the line is high not caught (exit {code})")

    code, text, _ = checker.run(image, "untimed", fake, lines)
    checker.expect(code == 1 and "without a cycle" in text,
                   f"i_irq_wait: line record with an untimed log accepted (exit {code})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--iss", required=True, type=Path)
    parser.add_argument("--build", required=True, type=Path)
    args = parser.parse_args()

    checker = Checker(args.iss.resolve(), args.build.resolve())
    check_loop(checker)
    check_wait(checker)
    for text in checker.failures:
        print(f"REPLAY FAIL {text}")
    verdict = "FAIL" if checker.failures else "PASS"
    print(f"REPLAY {verdict} checks={checker.checks}")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
