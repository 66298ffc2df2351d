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

    def run(self, image, name, irq_lines=None):
        work = image.parent
        log = work / f"{name}.log"
        cmd = [str(self.iss), "--dir", str(image), "--log", str(log)]
        if irq_lines is not None:
            fake = work / f"{name}.rtl"
            fake.write_text("".join(row + "\n" for row in irq_lines))
            cmd += ["--irq-log", str(fake)]
        result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        rows = log.read_text().splitlines() if log.exists() else []
        return result.returncode, result.stdout, rows


def thread_rows(rows, tid):
    return [row for row in rows if row.startswith(f"T{tid} ")]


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


def check_wait(checker):
    image = checker.assemble("i_irq_wait")
    code, _, base = checker.run(image, "base")
    checker.expect(code == 0, "i_irq_wait: plain run failed")
    first_wait = len(thread_rows(base, 0))

    # woken with IE clear, so the log only shows that more records follow
    fake, _ = insert(base, 0, first_wait, 0, kind="wake")
    fake, _ = insert(fake, 1, len(thread_rows(base, 1)), 0, kind="wake")
    code, text, woken = checker.run(image, "wake", fake)
    checker.expect(code == 0, f"i_irq_wait: wake replay failed: {text.strip()}")
    own = thread_rows(woken, 0)
    after_wait = RECORD_RE.match(own[first_wait - 1]).group(4)
    checker.expect(len(own) > first_wait and own[first_wait].startswith(f"T0 {after_wait} C"),
                   "i_irq_wait: T0 does not go on after the wait with IE clear")
    checker.expect(not any(" X " in row for row in own),
                   "i_irq_wait: T0 took an entry while IE was clear")

    # second wait, with IE set
    second_wait = len(own)
    fake, line = insert(woken, 0, second_wait, 2)
    code, text, taken = checker.run(image, "entry_after_wait", fake)
    checker.expect(code == 0, f"i_irq_wait: entry after wait failed: {text.strip()}")
    own = thread_rows(taken, 0)
    after_wait = RECORD_RE.match(own[second_wait - 1]).group(4)
    checker.expect(own[second_wait] == line and line.split()[1] == after_wait,
                   "i_irq_wait: entry is not at the packet after the wait")
    checker.expect(any(f"r6={after_wait}" in row for row in own[second_wait:]),
                   "i_irq_wait: ELR read after rte is not the packet after the wait")

    # at the final wait, so the thread ends only after its handler ran
    final_wait = len(own)
    fake, line = insert(taken, 0, final_wait, 2)
    code, text, final = checker.run(image, "entry_at_end", fake)
    own = thread_rows(final, 0)
    checker.expect(code == 0 and own[final_wait] == line,
                   f"i_irq_wait: entry at the final wait failed: {text.strip()}")
    wait_pc = own[final_wait - 1].split()[1]
    checker.expect(own[-1].split()[1] == wait_pc and
                   any("status=00000001" in row for row in own[final_wait:-1]),
                   "i_irq_wait: the thread does not run its handler to rte and wait again")

    code, _, again = checker.run(image, "fixpoint", final)
    checker.expect(code == 0 and again == final, "i_irq_wait: replay of its own log differs")

    # a wake without an entry while IE is set
    fake, _ = insert(woken, 0, second_wait, 0, kind="wake")
    code, text, _ = checker.run(image, "wake_ie_set", fake)
    checker.expect(code == 3 and "STATUS.IE set" in text,
                   f"i_irq_wait: wake with IE set and no entry not caught (exit {code})")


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
