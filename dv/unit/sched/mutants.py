#!/usr/bin/env python3
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"
BUILD = ROOT / "build" / "sched" / "mut"

MUTANTS = {
    "no_e2_hazard": ("      if (in_e2[t]) begin\n", "      if (1'b0) begin\n"),
    "short_as_long": ("reg_busy |= r_pkt_q.wr_short | r_pkt_q.wr_long;", "reg_busy |= r_pkt_q.wr_long;"),
    "store_rule_r_only": ("&& (in_r[t] || in_e1[t])) begin", "&& (in_r[t])) begin"),
    "resv_steal": ("      steal_cand[sched_cfg_i.resv_tid] = 1'b0;", ""),
    "give_resv_turn": ("!(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == turn_q);", "1'b1;"),
    "no_rotation": ("        last_steal_q <= sel_tid;", ""),
    "no_wait_hold": ("                 !wait_hold[t] &&", "                 1'b1 &&"),
    "no_step_hold": ("                 !(step_q[t] && in_flight[t]);", "                 1'b1;"),
    "lose_wake": ("<= wake_e3_q || wake_i[tid_q[StE3]];", "<= wake_e3_q;"),
    "no_wdec_e3_kill": ("valid_d[s] = live[s-1] && !wdec_kill[tid_q[s-1]];",
                        "valid_d[s] = live[s-1] && (s == StW || !wdec_kill[tid_q[s-1]]);"),
    "no_memop_hold": ("memop_hold[t] = memop_head[t] && !replay_q[t]", "memop_hold[t] = 1'b0 && !replay_q[t]"),
    "memop_steal": ("steal_cand = ready & ~memop_head;", "steal_cand = ready;"),
    "hold_own_replay": ("memop_head[t] && !replay_q[t] && |others", "memop_head[t] && |others"),
}


def run(name, old, new):
    source = (RTL / "eel_sched.sv").read_text()
    if source.count(old) != 1:
        return f"{name}: pattern not found"
    work = BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    (work / "eel_sched.sv").write_text(source.replace(old, new))
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-I" + str(RTL),
         "--timescale", "1ns/1ps", "--top-module", "tb_sched", "-j", "2", "--Mdir", str(work / "obj"),
         "-o", "Vtb", str(RTL / "eel_pkg.sv"), str(work / "eel_sched.sv"), str(HERE / "tb_sched.sv")],
        capture_output=True, text=True)
    if build.returncode != 0:
        return f"{name}: build failed"
    sim = subprocess.run([str(work / "obj" / "Vtb"), "+seed=1"], capture_output=True, text=True)
    lines = (sim.stdout + sim.stderr).splitlines()
    if any(line.startswith("PASS") for line in lines):
        return f"{name}: survived"
    first = next((line for line in lines if "ERROR" in line or "Assertion failed" in line), "no message")
    return f"{name}: killed ({first.strip()})"


def main():
    results = [run(name, old, new) for name, (old, new) in MUTANTS.items()]
    for line in results:
        print(line)
    return 0 if all(": killed" in line for line in results) else 1


if __name__ == "__main__":
    sys.exit(main())
