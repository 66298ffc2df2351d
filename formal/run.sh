#!/usr/bin/env bash
# usage: formal/run.sh [--faults]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_BUILD:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-600}
parallel=${FORMAL_JOBS:-$(nproc)}
export TMPDIR=/tmp

# name, sby file, task
proofs=(
  "sched_resv eel_sched.sby resv"
  "sched_scoreboard eel_sched.sby scoreboard"
  "regfile_commit eel_regfile.sby"
  "flow_commit eel_flow.sby"
  "ctl_irq_next eel_ctl.sby"
)

# proof name, file, original text, planted text
faults=(
  "sched_resv|rtl/eel_sched_issue.sv|!(sched_cfg_i.resv_en \&\& sched_cfg_i.resv_tid == turn_q);|1'b1;"
  "sched_resv|rtl/eel_sched.sv|sched_cfg_i.resv_tid == resv_tid_q;|1'b1;"
  "sched_resv|rtl/eel_sched.sv|wdec_i.is_wait \&\& !irq_live\[wdec_i.tid\];|wdec_i.is_wait;"
  "sched_resv|rtl/eel_sched_irq.sv|resv_en \&\& irq_next_i\[resv\]|resv_en \&\& irq_next_i != '0"
  "sched_resv|rtl/eel_sched_irq.sv|(held_q\[t\] \&\& irq_req_i\[t\].valid)|(1'b0)"
  "sched_scoreboard|rtl/eel_sched_issue.sv|if (in_e2_i\[t\]) begin|if (1'b0) begin"
  "regfile_commit|rtl/eel_regfile.sv|if (commit \&\& w_own \&\& w_pred_en\[k\]) begin|if (w_own \&\& w_pred_en[k]) begin"
  "flow_commit|rtl/eel_flow_commit.sv|\&\& !data_err \&\& !data_retry;|\&\& !data_err;"
  "ctl_irq_next|rtl/eel_ctl.sv|\(irq_next_o\[t\] .=\) irq_pending\[k\] \&\& irq_cfg_q\[k\].target == tid_t'(t);|\\1 irq_pending[k];"
)

# runs one proof from a tree, prints its status word
prove() {
  local tree=$1 dir=$2 sby=$3 task=${4:-}
  local start=$SECONDS rc
  (cd "$tree" && timeout "$limit" sby -f -d "$dir" "formal/$sby" $task >"$dir.log" 2>&1)
  rc=$?
  local status=ERROR
  case $rc in
    0) status=PASS ;;
    2) status=FAIL ;;
    4) status=UNKNOWN ;;
    124) status=TIMEOUT ;;
  esac
  echo "$status $((SECONDS - start))"
}

mkdir -p "$out"
failed=0

if [ "${1:-}" != "--faults" ]; then
  for entry in "${proofs[@]}"; do
    read -r name sby task <<<"$entry"
    while (($(jobs -rp | wc -l) >= parallel)); do
      wait -n
    done
    rm -f "$out/$name.status"
    prove "$root" "$out/$name" "$sby" "$task" >"$out/$name.status" &
  done
  wait
  for entry in "${proofs[@]}"; do
    read -r name _ <<<"$entry"
    status=ERROR
    secs=0
    [ -s "$out/$name.status" ] && read -r status secs <"$out/$name.status"
    printf '%-18s %-8s %4ss\n' "$name" "$status" "$secs"
    [ "$status" = PASS ] || failed=1
  done
  exit $failed
fi

# planted faults must make their proof fail
count=0
for entry in "${faults[@]}"; do
  IFS='|' read -r name file orig planted <<<"$entry"
  count=$((count + 1))
  tree="$out/faults/$count-$name"
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r "$root/rtl" "$root/formal" "$tree/"
  sed -i "s/$orig/$planted/" "$tree/$file"
  if cmp -s "$root/$file" "$tree/$file"; then
    printf '%-18s %-8s %s\n' "$name" "NOFAULT" "pattern not found in $file"
    failed=1
    continue
  fi
  for proof in "${proofs[@]}"; do
    read -r pname sby task <<<"$proof"
    [ "$pname" = "$name" ] || continue
    read -r status secs < <(prove "$tree" "$tree/run" "$sby" "$task")
    if [ "$status" = FAIL ]; then
      printf '%-18s %-8s %4ss  %s\n' "$name" "CAUGHT" "$secs" "${file##*/}"
    else
      printf '%-18s %-8s %4ss  %s (%s)\n' "$name" "MISSED" "$secs" "${file##*/}" "$status"
      failed=1
    fi
  done
done
exit $failed
