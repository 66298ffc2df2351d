#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import hashlib
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
CORE_LIST = RTL / "eel_core.f"
UNIT_DIR = ROOT / "dv" / "unit"
TABLE = ROOT / "dv" / "mutants" / "table.rst"
TEST_BUILD = ROOT / "build"
BUILD = TEST_BUILD / "mutants"
ISS_BIN = TEST_BUILD / "iss" / "eel_iss"

COLUMNS = ["number", "file", "line", "old", "new", "operator", "class", "test", "result",
           "waiver"]
CODE_COLUMNS = ("old", "new")
UNTESTED = "not run"
TEST_TIMEOUT = 1800
# parallel builds and cases within one row, set from --jobs
ROW_JOBS = 1
EXCLUDED = {"eel_pkg.sv", "eel_core.sv"}

TOP_CASES = ["ctlreg", "flow", "loop_threads", "i_irq", "m_resv"]

# line filter

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|"
    r"module|endmodule|import|genvar|function|endfunction|task|endtask|package|endpackage|"
    r"struct|enum|union|`\w+|\}\s*\w+\s*;|\w+_[te]\s+(\[[^\]]*\]\s*)*\w+)")
ASSERTION = re.compile(r"`EEL_(ASSERT|COVER)|\b(assert|assume|cover)\s+property\b")
NO_MUTATE = re.compile(r"^(for\s*\(|\.\w+\s*\(|\w+\s+u_\w+|\w+\s*#\s*\(|\)\s*u_\w+)")
CONTROL_LINE = re.compile(
    r"^(end\s+else\s+if|else\s+if|if)\s*\(|^(unique\s+|priority\s+)?case[zx]?\s*\(|"
    r"^\d+'[dhb][0-9a-fA-F_]+(\s*,\s*\d+'[dhb][0-9a-fA-F_]+)*\s*:|&&|\|\||==|!=|"
    r"(?<![<>=!])(<|>|>=)(?![<>=])")
CONTROL_NAME = re.compile(
    r"valid|_v\b|_v_|\ben\b|_en\b|_en_|\ben_|ready|stall|kill|flush|state|busy|hold|wake|retry|"
    r"lock|owed|doomed|live|fault|err|exc|illegal|trap|irq|pending|req|ack|mode|_ok|done|hit|"
    r"miss|full|empty|head|tail|ptr|count|cnt|turn|sel|replay|park|start|commit|release|clear|"
    r"_wr|wr_|_rd\b|_we\b|\bwe\b|act|step|any_|is_|has_|match|last|first|grant|pick")
ASSIGNMENT = re.compile(r"^(assign\s+)?([\w\.\[\]:\s']+?)\s*(<=|\|=|&=|=)(?!=)\s*(.*)$")
DATA_OPERATION = re.compile(r"\?|[+\-*^&|~]|<<|>>")


def strip_comment(text):
    return re.sub(r"\s*//.*$", "", text)


def candidate_lines(path):
    rows = []
    in_block = False
    depth = 0
    # lines under `ifndef SYNTHESIS only feed assertions
    checker = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if in_block:
            if "*/" in text:
                in_block = False
            continue
        if text.startswith("/*"):
            in_block = "*/" not in text
            continue
        if depth > 0:
            depth += text.count("(") - text.count(")")
            continue
        if checker:
            checker += 1 if re.match(r"`if(n)?def\b", text) else 0
            checker -= 1 if text.startswith("`endif") else 0
            continue
        if text.startswith("`ifndef SYNTHESIS"):
            checker = 1
            continue
        code = strip_comment(text)
        if not code or code.startswith("//") or code.startswith("*"):
            continue
        if ASSERTION.search(code):
            depth = code.count("(") - code.count(")")
            continue
        if DECLARATION.match(code) or NO_MUTATE.match(code):
            continue
        rows.append((number, text))
    return rows


# operators

def find_close(text, start):
    level = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            level += 1
        elif text[index] == ")":
            level -= 1
            if level == 0:
                return index
    return -1


def op_negate(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    opening = match.end() - 1
    closing = find_close(code, opening)
    if closing < 0:
        return None
    inner = code[opening + 1:closing]
    return code[:opening + 1] + "!(" + inner + ")" + code[closing:]


def op_logic_swap(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    other = "||" if match.group() == "&&" else "&&"
    return code[:match.start()] + other + code[match.end():]


def op_equal_swap(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    other = "!=" if match.group() == "==" else "=="
    return code[:match.start()] + other + code[match.end():]


def outside_brackets(code, position):
    return code[:position].count("[") == code[:position].count("]")


def op_relation(code):
    flips = {"<": ">=", ">": "<=", ">=": "<"}
    for match in re.finditer(r"(?<![<>=!\-])(>=|<|>)(?![<>=])", code):
        if not outside_brackets(code, match.start()):
            continue
        return code[:match.start()] + flips[match.group()] + code[match.end():]
    return None


def op_constant(code):
    for match in re.finditer(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b", code):
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        changed = value - 1 if value > 0 else value + 1
        if changed >= 1 << width:
            continue
        digits = {10: str(changed), 16: format(changed, "x"),
                  2: format(changed, f"0{width}b")}[base]
        text = f"{width}'{match.group(2)}{digits}"
        return code[:match.start()] + text + code[match.end():]
    for match in re.finditer(r"(?<![\w'\.\$])(\d+)(?![\w'\.]|\s*\{)", code):
        if not outside_brackets(code, match.start()):
            continue
        value = int(match.group(1))
        changed = value - 1 if value > 0 else value + 1
        return code[:match.start()] + str(changed) + code[match.end():]
    return None


def op_invert_bit(code):
    match = re.search(r"1'b[01]\b|(?<![\w\d])'[01]\b", code)
    if not match:
        return None
    old = match.group()
    new = old[:-1] + ("0" if old.endswith("1") else "1")
    return code[:match.start()] + new + code[match.end():]


OPERAND = r"!?~?[\w\$]+(\[[^\]]*\])*(\.\w+(\[[^\]]*\])*)*"


def op_drop_or(code):
    for match in re.finditer(r"(?<=[\w\)\]])\s*(\|\||\|(?![|=]))\s*(" + OPERAND + r")(?=\s*([)\];,|}]|$))",
                             code):
        return code[:match.start()] + code[match.end():]
    return None


def op_mux_swap(code):
    question = code.find("?")
    if question < 0 or code.count("?") != 1:
        return None
    level = 0
    colon = -1
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in "([{":
            level += 1
        elif char in ")]}":
            level -= 1
        elif char == ":" and level == 0:
            colon = index
            break
    if colon < 0:
        return None
    level = 0
    end = -1
    for index in range(colon + 1, len(code)):
        char = code[index]
        if char in "([{":
            level += 1
        elif char in ")]}":
            if level == 0:
                end = index
                break
            level -= 1
        elif char in ";," and level == 0:
            end = index
            break
    if end < 0:
        return None
    first = code[question + 1:colon].strip()
    second = code[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return code[:question + 1] + " " + second + " : " + first + code[end:]


def op_plus_minus(code):
    for match in re.finditer(r"(?<=[\w\)\]\s])(?<![+\-])([+\-])(?![+\-:=>])", code):
        if not outside_brackets(code, match.start()):
            continue
        before = code[:match.start()].rstrip()
        if not before or not re.search(r"[\w\)\]]$", before):
            continue
        other = "-" if match.group() == "+" else "+"
        return code[:match.start()] + other + code[match.end():]
    return None


def op_valid_zero(code):
    match = re.match(r"^(assign\s+)?([\w\.\[\]]*valid[\w\.\[\]]*\s*(<=|=)\s*)(.+);$", code)
    if not match or match.group(4).strip() in ("1'b0", "'0"):
        return None
    return code[:match.start(4)] + "1'b0;"


OPERATORS = [
    ("negate condition", op_negate),
    ("swap && and ||", op_logic_swap),
    ("swap == and !=", op_equal_swap),
    ("flip comparison", op_relation),
    ("constant off by one", op_constant),
    ("invert bit", op_invert_bit),
    ("drop OR term", op_drop_or),
    ("swap mux operands", op_mux_swap),
    ("swap + and -", op_plus_minus),
    ("force valid to 0", op_valid_zero),
]
CONTROL_OPERATORS = {"negate condition", "swap && and ||", "swap == and !=", "flip comparison",
                     "constant off by one", "invert bit", "drop OR term", "swap mux operands",
                     "force valid to 0"}
DATA_OPERATORS = {"constant off by one", "invert bit", "drop OR term", "swap mux operands",
                  "swap + and -"}


def applicable(text, kind):
    code = strip_comment(text)
    allowed = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    result = []
    for name, function in OPERATORS:
        if name not in allowed:
            continue
        new = function(code)
        if new is not None and new != code:
            result.append((name, new))
    return result


def classify(text):
    code = strip_comment(text)
    code = re.sub(r"^(default|[A-Z]\w*(\s*,\s*[A-Z]\w*)*)\s*:\s*", "", code)
    if CONTROL_LINE.search(code):
        return "control"
    match = ASSIGNMENT.match(code)
    target = match.group(2) if match else ""
    source = match.group(4) if match else code
    if CONTROL_NAME.search(target):
        return "control"
    if DATA_OPERATION.search(re.sub(r"\[[^\]]*\]", "", source)):
        return "datapath"
    return None


# table

def read_table(path=TABLE):
    lines = path.read_text().splitlines()
    start = next(index for index, row in enumerate(lines) if row.startswith(".. csv-table::"))
    body = []
    for row in lines[start + 1:]:
        if row.startswith("   :"):
            continue
        if row.strip() and not row.startswith("   "):
            break
        if row.strip():
            body.append(row[3:])
    reader = csv.DictReader(io.StringIO("\n".join(body)), skipinitialspace=True)
    rows = [dict(row) for row in reader]
    for row in rows:
        for column in CODE_COLUMNS:
            text = row[column]
            if text.startswith("``") and text.endswith("``"):
                row[column] = text[2:-2]
    return rows


TABLE_HEAD = """Mutation table
==============

Every row below is a deliberate bug, planted by ``scripts/mutants.py`` in a
copy of the RTL to measure whether the named test notices it. None of these
changes is ever applied to ``rtl/``.

.. csv-table::
   :header-rows: 1
   :widths: auto

"""


def write_table(rows, path=TABLE):
    buffer = io.StringIO()
    writer = csv.writer(buffer, lineterminator="\n")
    writer.writerow(COLUMNS)
    for row in rows:
        writer.writerow([f"``{row[column]}``" if column in CODE_COLUMNS else row.get(column, "")
                         for column in COLUMNS])
    body = "".join("   " + line + "\n" for line in buffer.getvalue().splitlines())
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(TABLE_HEAD + body)


# draw

def random_stream(seed, path):
    # shuf reads as many bytes as it needs, so a long counter-mode stream is written
    data = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(4096))
    path.write_bytes(data)


def shuffle(lines, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def core_files():
    files = []
    group = None
    for row in CORE_LIST.read_text().splitlines():
        row = row.strip()
        if row.startswith("//"):
            group = row[2:].strip()
        elif row.endswith(".sv"):
            files.append((Path(row).name, group))
    return files


# A file is tested by the unit testbench named after its group in eel_core.f, or else by
# the one whose makefile names it.
def unit_of(file_name, group):
    if group and (UNIT_DIR / group / "Makefile").is_file():
        return group
    for makefile in sorted(UNIT_DIR.glob("*/Makefile")):
        if re.search(rf"\b{re.escape(file_name)}\b", makefile.read_text()):
            return makefile.parent.name
    return None


def test_for(file_name, group):
    unit = unit_of(file_name, group)
    if unit:
        return f"make -C dv/unit/{unit} run"
    return "python3 dv/run_tests.py --quick " + " ".join(TOP_CASES)


def draw(args):
    rows = read_table() if TABLE.exists() else []
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "datapath": []}
    groups = dict(core_files())
    for name in sorted(groups):
        if name in EXCLUDED:
            continue
        for number, text in candidate_lines(RTL / name):
            if (f"rtl/{name}", text) in taken:
                continue
            kind = classify(text)
            if kind and applicable(text, kind):
                pools[kind].append(f"{name}:{number}:{text}")
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / f"random_{args.seed}.bin"
    random_stream(args.seed, source)
    for kind, lines in pools.items():
        (BUILD / f"pool_{args.seed}_{kind}.txt").write_text("\n".join(lines) + "\n")
    control = args.count // 2 if args.control is None else min(args.control, args.count)
    picked = {"control": shuffle(pools["control"], source)[:control],
              "datapath": shuffle(pools["datapath"], source)[:args.count - control]}
    number = max((int(row["number"]) for row in rows), default=0)
    for kind in ("control", "datapath"):
        for entry in picked[kind]:
            file_name, line, text = entry.split(":", 2)
            number += 1
            choices = applicable(text, kind)
            operator, new = choices[(number - 1) % len(choices)]
            rows.append({"number": str(number), "file": f"rtl/{file_name}", "line": line,
                         "old": text, "new": new, "operator": operator, "class": kind,
                         "test": test_for(file_name, groups[file_name]), "result": UNTESTED,
                         "waiver": ""})
    print(f"pools: {len(pools['control'])} control, {len(pools['datapath'])} datapath lines")
    if args.dry_run:
        for row in rows[-args.count:]:
            print(f"{row['number']:>3} {row['class']:8} {row['file']}:{row['line']} "
                  f"[{row['operator']}]\n      {row['old']}\n   -> {row['new']}")
        return 0
    write_table(rows)
    print(f"{args.count} rows added to {TABLE.relative_to(ROOT)}")
    return 0


# apply and run

def apply_mutant(row, work, source=RTL):
    copy = work / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(source, copy)
    target = copy / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    wanted = row["old"].strip()
    matches = [index for index, text in enumerate(lines) if text.strip() == wanted]
    if not matches:
        return None
    recorded = int(row["line"]) - 1
    index = min(matches, key=lambda candidate: abs(candidate - recorded))
    indent = re.match(r"\s*", lines[index]).group()
    ending = "\n" if lines[index].endswith("\n") else ""
    comment = re.search(r"\s*//.*$", wanted)
    lines[index] = indent + row["new"] + (comment.group() if comment else "") + ending
    target.write_text("".join(lines))
    return index + 1


def plain_env():
    return {key: value for key, value in os.environ.items()
            if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def child_env():
    env = plain_env()
    env["PATH"] = f"{make_wrapper()}{os.pathsep}{env['PATH']}"
    return env


def make_wrapper():
    # mutants often leave a signal unused or a width uneven, which must not stop the build
    folder = BUILD / "bin"
    folder.mkdir(parents=True, exist_ok=True)
    wrapper = folder / "verilator"
    real = None
    for entry in os.environ.get("PATH", "").split(os.pathsep):
        candidate = Path(entry) / "verilator"
        if candidate.exists() and Path(entry).resolve() != folder.resolve():
            real = candidate
            break
    if real is None:
        raise SystemExit("verilator is not on PATH")
    wrapper.write_text(f'#!/bin/sh\nexec "{real}" "$@" -Wno-fatal\n')
    wrapper.chmod(0o755)
    return folder


def run_command(cmd, log, timeout, env=None):
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.time() - start


def run_unit(unit, work, env, timeout, shared=False):
    log = work / "test.log"
    if shared:
        cmd = ["make", "-C", f"dv/unit/{unit}", "-o", "lint", "run",
               f"BUILD={TEST_BUILD / 'unit' / unit}", f"JOBS={ROW_JOBS}"]
    else:
        build = work / "unit"
        build.mkdir(parents=True, exist_ok=True)
        cmd = ["make", "-C", f"dv/unit/{unit}", "-o", "lint", "run", f"ROOT={work}",
               f"BUILD={build}", f"JOBS={ROW_JOBS}"]
    code, seconds = run_command(cmd, log, timeout, env)
    if code is None:
        return "time-out", seconds
    text = log.read_text()
    # some testbenches print their verdict and still exit with 0
    if code == 0 and not re.search(r"^TB FAIL", text, re.M):
        return "survived", seconds
    if code == 0:
        return "killed", seconds
    failed = re.findall(r"make(?:\[\d+\])?: \*\*\* \[([^\]]+)\] Error", text)
    if failed and failed[-1].split(": ")[-1].startswith("run"):
        return "killed", seconds
    return "not built", seconds


def run_top(cases, work, env, timeout, shared=False):
    log = work / "test.log"
    obj = work / "obj"
    start = time.time()
    cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--quick", "--jobs", str(ROW_JOBS),
           "--build", str(work), "--iss-bin", str(ISS_BIN)]
    if shared:
        cmd += ["--bin-build", str(TEST_BUILD)]
    else:
        build = ["verilator", "--cc", "--exe", "--build", "--timing", "--assert", "-Wall", "-O2",
                 "--x-initial", "unique", "-j", str(ROW_JOBS), "--top-module", "tb_eel_core",
                 "-Mdir", str(obj), "-o", "tb_eel_core", "-F", str(work / "rtl" / "eel_core.f"),
                 "-F", str(ROOT / "dv" / "tb" / "tb.f")]
        code, _ = run_command(build, work / "build.log", timeout, env)
        if code != 0:
            return ("time-out" if code is None else "not built"), time.time() - start
        cmd += ["--tb-bin", str(obj / "tb_eel_core")]
    cmd += cases
    code, _ = run_command(cmd, log, timeout - (time.time() - start), env)
    seconds = time.time() - start
    if code is None:
        return "time-out", seconds
    text = log.read_text()
    if code == 0:
        return "survived", seconds
    # a listed failure that went away shows as STALE
    if re.search(r"^(?:FAIL|STALE) ", text, re.M):
        return "killed", seconds
    return "not built", seconds


def parse_test(test):
    unit = re.match(r"make -C dv/unit/(\w+) run", test)
    if unit:
        return "unit", unit.group(1)
    top = re.match(r"python3 dv/run_tests.py --quick (.+)$", test)
    if top:
        return "top", top.group(1).split()
    raise SystemExit(f"cannot read test '{test}'")


def run_test(test, work, env, timeout, shared=False):
    # a build left by an earlier run may be newer than the fresh copy, so it is removed
    for stale in ("unit", "obj", "tb"):
        shutil.rmtree(work / stale, ignore_errors=True)
    kind, what = parse_test(test)
    if kind == "unit":
        return run_unit(what, work, env, timeout, shared)
    return run_top(what, work, env, timeout, shared)


def run_row(row, folder, env, timeout):
    work = folder / f"m{int(row['number']):02d}"
    work.mkdir(parents=True, exist_ok=True)
    line = apply_mutant(row, work, folder / "snapshot")
    if line is None:
        return "line gone", 0.0, "-"
    result, seconds = run_test(row["test"], work, env, timeout)
    drop_objects(work)
    return result, seconds, line


# Thirty verilated builds with their precompiled headers take several GB, so a
# row's compiler outputs are removed once its verdict is in. Logs are kept.
def drop_objects(work):
    for path in work.rglob("*"):
        if path.is_file() and path.suffix in (".gch", ".o", ".a", ".cpp", ".h", ".d"):
            path.unlink()


def same_tree(first, second):
    names = {path.relative_to(first) for path in first.rglob("*") if path.is_file()}
    names |= {path.relative_to(second) for path in second.rglob("*") if path.is_file()}
    return all((first / name).is_file() and (second / name).is_file()
               and (first / name).read_bytes() == (second / name).read_bytes()
               for name in names)


# While rtl/ matches the snapshot, a baseline reuses the testbench builds of the test target,
# which are made with the plain verilator, and makes them there if they are missing. It runs
# again on a copy if rtl/ changed meanwhile.
def run_base(test, folder, work, env, timeout):
    work.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(work / "rtl", ignore_errors=True)
    snapshot = folder / "snapshot"
    if same_tree(RTL, snapshot):
        result, _ = run_test(test, work, plain_env(), timeout, shared=True)
        if same_tree(RTL, snapshot):
            return result == "survived"
    shutil.copytree(snapshot, work / "rtl")
    result, _ = run_test(test, work, env, timeout)
    return result == "survived"


def use_build(build):
    global TEST_BUILD, BUILD, ISS_BIN
    TEST_BUILD = Path(build).resolve()
    BUILD = TEST_BUILD / "mutants"
    ISS_BIN = TEST_BUILD / "iss" / "eel_iss"


def run(args):
    global ROW_JOBS
    use_build(args.build)
    rows = read_table(Path(args.table))
    if args.rows:
        rows = [row for row in rows if row["number"] in args.rows]
    if not rows:
        raise SystemExit("no rows to run")
    env = child_env()
    if any(parse_test(row["test"])[0] == "top" for row in rows):
        code, _ = run_command(["make", "-C", "dv/iss", f"BUILD={ISS_BIN.parent}"],
                              BUILD / "iss.log", TEST_TIMEOUT, env)
        if code != 0:
            raise SystemExit("ISS build failed")
    folder = Path(args.work).resolve() if args.work else BUILD
    # rtl/ is copied once so that the baselines and every mutant see the same sources
    shutil.rmtree(folder / "snapshot", ignore_errors=True)
    shutil.copytree(RTL, folder / "snapshot")
    start = time.time()
    results = {}
    tests = sorted({row["test"] for row in rows})
    # the top-level rows each build the whole core, so they start first
    order = sorted(rows, key=lambda row: parse_test(row["test"])[0] != "top")
    workers = max(1, min(args.jobs, len(tests) + len(rows)))
    ROW_JOBS = max(1, args.jobs // workers)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        # every test must also pass on the unmutated copy, or its kills count for nothing
        bases = {test: pool.submit(run_base, test, folder, folder / f"base{index}", env,
                                   args.timeout)
                 for index, test in enumerate(tests)}
        futures = {pool.submit(run_row, row, folder, env, args.timeout): row for row in order}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, seconds, line = future.result()
            if result == "killed" and not bases[row["test"]].result():
                result = "no baseline"
            results[row["number"]] = result
            waived = " (waived)" if result != "killed" and row.get("waiver") else ""
            print(f"{row['number']:>3} {result:11}{waived:9} {row['file']}:{line} "
                  f"[{row['operator']}] {seconds:5.0f} s", flush=True)
        for test, base in bases.items():
            if not base.result():
                print(f"  baseline fails: {test}")
    killed = sum(1 for result in results.values() if result == "killed")
    not_built = sum(1 for result in results.values() if result in ("not built", "line gone"))
    survived = len(results) - killed - not_built
    open_survivors = [row["number"] for row in rows
                      if results[row["number"]] in ("survived", "time-out", "no baseline")
                      and not row.get("waiver")]
    if args.record:
        table = read_table(Path(args.table))
        for row in table:
            # an equivalence proved by eqy or mcy stands while the mutant still survives
            if row["number"] in results and not (row["result"] == "equivalent"
                                                 and results[row["number"]] == "survived"):
                row["result"] = results[row["number"]]
        write_table(table, Path(args.table))
    print(f"run time {time.time() - start:.0f} s")
    print(f"{killed} killed, {survived} survived, {not_built} not built")
    return 1 if open_survivors else 0


def trial(args):
    global ROW_JOBS
    ROW_JOBS = max(1, args.jobs)
    row = {"number": args.name, "file": args.file, "line": "1", "old": args.old, "new": args.new,
           "operator": "trial", "test": args.test}
    env = child_env()
    work = BUILD / "trial" / args.name
    work.mkdir(parents=True, exist_ok=True)
    if args.old == "-":
        shutil.rmtree(work / "rtl", ignore_errors=True)
        shutil.copytree(RTL, work / "rtl")
        line = "-"
    else:
        line = apply_mutant(row, work)
        if line is None:
            print(f"{args.name} line gone")
            return 1
    if parse_test(args.test)[0] == "top" and not ISS_BIN.exists():
        run_command(["make", "-C", "dv/iss", f"BUILD={ISS_BIN.parent}"], BUILD / "iss.log",
                    TEST_TIMEOUT, env)
    result, seconds = run_test(args.test, work, env, args.timeout)
    print(f"{args.name} {result} {args.file}:{line} {seconds:.0f} s")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    parse_draw = commands.add_parser("draw", help="draw lines and add rows to the table")
    parse_draw.add_argument("--count", type=int, default=30)
    parse_draw.add_argument("--seed", type=int, default=1)
    parse_draw.add_argument("--control", type=int, help="control rows among them, half by default")
    parse_draw.add_argument("--dry-run", action="store_true")

    parse_run = commands.add_parser("run", help="run the rows of the table")
    parse_run.add_argument("--table", default=str(TABLE))
    parse_run.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)) or 1,
                           help="jobs shared by the rows that run in parallel (default: the "
                           "cores of this machine)")
    parse_run.add_argument("--timeout", type=int, default=TEST_TIMEOUT)
    parse_run.add_argument("--build", default=str(TEST_BUILD),
                           help="build folder of the test target, whose builds are reused")
    parse_run.add_argument("--work", help="folder for the RTL copies (default: mutants in the "
                           "build folder)")
    parse_run.add_argument("--record", action="store_true", help="write results into the table")
    parse_run.add_argument("rows", nargs="*")

    parse_trial = commands.add_parser("trial", help="run one mutant outside the table")
    parse_trial.add_argument("--name", required=True)
    parse_trial.add_argument("--file", required=True)
    parse_trial.add_argument("--old", required=True, help="'-' runs the unmutated copy")
    parse_trial.add_argument("--new", default="")
    parse_trial.add_argument("--test", required=True)
    parse_trial.add_argument("--timeout", type=int, default=TEST_TIMEOUT)
    parse_trial.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)) or 1,
                             help="parallel builds and cases (default: the cores of this machine)")

    args = parser.parse_args()
    handlers = {"draw": draw, "run": run, "trial": trial}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
