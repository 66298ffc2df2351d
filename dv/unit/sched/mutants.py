#!/usr/bin/env python3
import os
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = pathlib.Path(os.environ.get("SCHED_MUTANT_RTL", ROOT / "rtl"))
BUILD = pathlib.Path(os.environ.get("SCHED_MUTANT_BUILD", ROOT / "build" / "sched" / "mut"))
JOBS = os.environ.get("SCHED_MUTANT_JOBS", "2")

MUTANTS = {
    "no_e2_hazard": ("eel_sched_issue.sv", "      if (in_e2_i[t]) begin\n", "      if (1'b0) begin\n"),
    "short_as_long": ("eel_sched_issue.sv", "reg_busy |= r_sum_i.wr_short | r_sum_i.wr_long;",
                      "reg_busy |= r_sum_i.wr_long;"),
    "store_rule_r_only": ("eel_sched_issue.sv", "&& (in_r_i[t] || in_e1_i[t])) begin", "&& (in_r_i[t])) begin"),
    "resv_steal": ("eel_sched_issue.sv", "      steal_cand[sched_cfg_i.resv_tid] = 1'b0;", ""),
    "give_resv_turn": ("eel_sched_issue.sv", "!(sched_cfg_i.resv_en && sched_cfg_i.resv_tid == turn_q);",
                       "1'b1;"),
    "no_rotation": ("eel_sched_issue.sv", "        last_steal_q <= sel_tid;", ""),
    "no_wait_hold": ("eel_sched.sv", "                wait_hold[t] ||", "                1'b0 ||"),
    "no_step_hold": ("eel_sched.sv", "                (step[t] && in_flight[t]);", "                1'b0;"),
    "lose_wake": ("eel_sched.sv", "<= wake_e3_q || wake_i[tid_q[StE3]];", "<= wake_e3_q;"),
    "lose_late_wake": ("eel_sched.sv", "<= wake_w_q || wake_i[tid_q[StW]];", "<= wake_w_q;"),
    "no_w_kill": ("eel_sched.sv", "      live[s] = valid_q[s] && !wdec_kill[tid_q[s]];",
                  "      live[s] = valid_q[s] && (s == StW || !wdec_kill[tid_q[s]]);"),
    "issue_on_kill": ("eel_sched.sv", "                wdec_kill[t] ||", "                1'b0 ||"),
    "decided_not_in_flight": ("eel_sched.sv", "      in_flight[t] = decided[t];", "      in_flight[t] = 1'b0;"),
    "decided_wait_lost": ("eel_sched.sv", "      wait_hold[t] = decided[t] && dec_wait_q;",
                          "      wait_hold[t] = 1'b0;"),
    "no_decided_woken": ("eel_sched.sv", "(dec_valid_q && dec_tid_q == tid_t'(t) && wake_dec_q);", "1'b0;"),
    "no_memop_hold": ("eel_sched_issue.sv", "memop_hold[t] = memop_head[t] &&", "memop_hold[t] = 1'b0 &&"),
    "memop_steal": ("eel_sched_issue.sv", "steal_cand = ready & ~memop_head;", "steal_cand = ready;"),
    "hold_own_replay": ("eel_sched_issue.sv", "(((!replay_i[t] && |others) || after_write_q[t]) &&",
                        "((|others || after_write_q[t]) &&"),
    "hold_on_any_wake": ("eel_sched_issue.sv", "others = sched_cfg_i.dynamic ? woken_i : '0;",
                         "others = woken_i;"),
    "close_any_order": ("eel_sched.sv", "if (tid_t'(u) != r && waiting[u] && (older_q[u][r] || !waiting[r])) begin",
                        "if (tid_t'(u) != r && waiting[u]) begin"),
    "closed_not_queued": ("eel_sched.sv", "wait_banks_d[t] = waiting[t] ? wait_banks_q[t] : closed_e2_q;",
                          "wait_banks_d[t] = waiting[t] ? wait_banks_q[t] : '0;"),
    "no_same_cycle": ("eel_sched.sv", "      closed_r |= sent_banks[e];\n", "      closed_r |= '0;\n"),
    "same_cycle_any_order": ("eel_sched.sv",
                             "if (e != r && met[e] && (waiting[e] ? older_q[e][r] || !waiting[r] : !waiting[r])) begin",
                             "if (e != r && met[e]) begin"),
    "wait_ends_at_lock": ("eel_sched.sv",
                          "wait_st_d[StE3] = wait_st_q[StE2] || lock_closed_i != '0 || met[tid_q[StE2]];",
                          "wait_st_d[StE3] = lock_closed_i != '0 || met[tid_q[StE2]];"),
    "wait_from_park": ("eel_sched.sv",
                       "wait_st_d[StE3] = wait_st_q[StE2] || lock_closed_i != '0 || met[tid_q[StE2]];",
                       "wait_st_d[StE3] = wait_st_q[StE2];"),
    "resv_closed": ("eel_sched.sv", "        (sched_cfg_i.resv_en && sched_cfg_i.resv_tid == r)) begin",
                    "        1'b0) begin"),
    "join_not_youngest": ("eel_sched.sv", "          older_d[u][t] = (u != t);", "          older_d[u][t] = 1'b0;"),
    "replay_keeps_banks": ("eel_sched.sv", "end else if (sent[t] && (met[t] || (replay_e2 && waiting[t]))) begin",
                           "end else if (sent[t] && met[t]) begin"),
    "younger_replaces_banks": ("eel_sched.sv",
                               "wait_banks_d[t] = waiting[t] && !replay_e2 ? wait_banks_q[t] | sent_banks[t] :",
                               "wait_banks_d[t] = waiting[t] && !replay_e2 ? sent_banks[t] :"),
    "closed_not_woken": ("eel_sched.sv", "<= wake_i[tid_q[StE2]] || lock_closed_i != '0;",
                         "<= wake_i[tid_q[StE2]];"),
    "entry_in_any_turn": ("eel_sched_irq.sv", "end else if (!resv_turn && turn_free) begin",
                          "end else if (!resv_turn) begin"),
    "no_hold_before_request": ("eel_sched_irq.sv", "entry_hold_o[resv] = sched_cfg_i.resv_en && irq_next_i[resv]",
                               "entry_hold_o[resv] = 1'b0 && irq_next_i[resv]"),
    "write_wait_lost": ("eel_sched.sv", "      r_sum_d.is_wait = wait_q[StE3];", "      r_sum_d.is_wait = 1'b0;"),
    "r_sum_of_turn": ("eel_sched.sv", "      r_sum_d = head_sum[sel_tid];", "      r_sum_d = head_sum[turn];"),
    "grant_tid_of_issue": ("eel_sched.sv", "    grant_o.tid   = tid_d[StR];", "    grant_o.tid   = sel_tid;"),
    "debug_grant_lost": ("eel_sched.sv", "    grant_o.dbg   = op_slot && dbg_slot;", "    grant_o.dbg   = 1'b0;"),
    "debug_cr_as_gpr": ("eel_sched.sv", "r_sum_d = dbg_summary(dbg_i.write, dbg_i.cr, dbg_i.num);",
                        "r_sum_d = dbg_summary(dbg_i.write, 1'b0, dbg_i.num);"),
    "debug_resent": ("eel_sched_irq.sv", "dbg_slot = dbg_i.valid && !dbg_sent_q && dbg_i.tid == turn_i &&",
                     "dbg_slot = dbg_i.valid && dbg_i.tid == turn_i &&"),
}


UNIT = ["eel_sched_issue.sv", "eel_sched_thread.sv", "eel_sched_irq.sv", "eel_sched.sv"]


# The baseline runs the same way with the file unchanged.
def run(name, file, old, new):
    source = (RTL / file).read_text()
    if old is not None and source.count(old) != 1:
        return f"{name}: pattern not found"
    work = BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    (work / file).write_text(source if old is None else source.replace(old, new))
    sources = [str(work / f) if f == file else str(RTL / f) for f in UNIT]
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique", "-Wno-fatal",
         "-Wno-lint", "-I" + str(RTL), "--timescale", "1ns/1ps", "--top-module", "tb_sched",
         "-j", JOBS, "--Mdir", str(work / "obj"), "-o", "Vtb", str(RTL / "eel_pkg.sv"), *sources,
         str(HERE / "tb_sched.sv")],
        capture_output=True, text=True)
    if build.returncode != 0:
        return f"{name}: build failed"
    sim = subprocess.run([str(work / "obj" / "Vtb"), "+seed=1", "+verilator+rand+reset+2",
                          "+verilator+seed+1"], capture_output=True, text=True)
    lines = (sim.stdout + sim.stderr).splitlines()
    if any(line.startswith("PASS") for line in lines):
        return f"{name}: survived"
    first = next((line for line in lines if "ERROR" in line or "Assertion failed" in line), "no message")
    return f"{name}: killed ({first.strip()})"


def main():
    # a mutant counts as killed only against a baseline that passes
    baseline = run("baseline", "eel_sched.sv", None, None)
    if not baseline.endswith(": survived"):
        print(baseline.replace("baseline: killed", "baseline: failed"))
        print("mutants not run, the unchanged sources fail the testbench")
        return 1
    print("baseline: passed")
    results = [run(name, *mutant) for name, mutant in MUTANTS.items()]
    for line in results:
        print(line)
    return 0 if all(": killed" in line for line in results) else 1


if __name__ == "__main__":
    sys.exit(main())
