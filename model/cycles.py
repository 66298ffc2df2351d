#!/usr/bin/env python3
import re
import sys

STAGES = ("R", "E1", "E2", "E3", "W")


def read_trace(path):
    text = open(path).read()
    error = re.search(r"error trace for the error:\s*\n\s*\n\s*(.*)", text)
    steps = []
    for line in text.split("\n"):
        rule = re.match(r'(Startstate "reset"|Rule "cycle", (.*)) fired\.', line)
        if rule:
            steps.append((rule.group(2) or "reset", {}))
            continue
        value = re.match(r"^([a-z_\[\]0-9.]+):(.*)$", line)
        if value and steps:
            steps[-1][1][value.group(1)] = value.group(2)
    return steps, error.group(1) if error else "no error trace"


def stage_text(state, s):
    def get(field):
        return state.get(f"pipe[{s}].{field}", "Undefined")

    if get("valid") != "true":
        return "-"
    text = get("pc")
    if get("mwr") == "true":
        text += "m"
    if get("replay") == "true":
        text += "r"
    if get("wake") == "true":
        text += "w"
    if get("stored") == "true":
        text += "s"
    codes = [get(f"code[{p}]").replace("RSP_", "") for p in range(2)]
    if s >= 4 and any(c != "Undefined" for c in codes):
        text += "(" + ",".join("-" if c == "Undefined" else c for c in codes) + ")"
    return text


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: cycles.py <replay run log>")
    steps, error = read_trace(sys.argv[1])
    failed_cycle = None
    assertion = re.match(r"Assertion failed: .*?: (.*)$", error)
    if assertion:
        # the last step names the cycle whose rule failed and changes nothing
        failed_cycle = len(steps) - 2
        error = "assertion in cycle %d: %s" % (failed_cycle, assertion.group(1))
        steps = steps[:-1] + [(steps[-1][0], None)]
    state = {}
    print("%5s  %-16s" % ("cycle", "thread") + "".join("%-14s" % s for s in STAGES) + "lock    decision")
    for cycle, (inputs, changes) in enumerate(steps):
        if changes is None:
            break
        state.update(changes)
        kill = state.get("dec.kill") == "true"
        decision = "-"
        if kill:
            decision = ("park" if state.get("dec.park") == "true" else "exception") + " " + state.get("dec.target", "")
        row = "%5d  %-16s" % (cycle, state.get("st", "").replace("TS_", ""))
        row += "".join("%-14s" % stage_text(state, s) for s in range(1, 6))
        row += "%-8s%s" % (state.get("lock", "").replace("LK_", ""), decision)
        print(row)
        if cycle + 1 < len(steps):
            inputs = steps[cycle + 1][0]
            active = [i for i in inputs.split(", ") if not i.endswith(": false") and "MEM_SERVE" not in i]
            if active:
                print("%5s  inputs %s" % ("", ", ".join(a.replace("MEM_", "") for a in active)))
    print(error)


if __name__ == "__main__":
    main()
