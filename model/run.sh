#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/model
mkdir -p "$build"

for tool in rumur cc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool is not installed (apt package rumur)" >&2
    exit 1
  fi
done

# name, model, expected result ("pass" or the text of the expected failure), constants
runs=(
  "protocol|protocol|pass|"
  "protocol_reserved|protocol|pass|RESERVATION : true;"
  "protocol_reserved_spurious|protocol|pass|RESERVATION : true;SPURIOUS_WAKE : true;"
  "protocol_spurious|protocol|pass|SPURIOUS_WAKE : true;"
  "protocol_no_hold|protocol|pass|HOLD_RULE : false;"
  "protocol_no_after_write_hold|protocol|pass|AFTER_WRITE_PASS_HOLD : false;"
  "protocol_no_request_hold|protocol|pass|RESERVATION : true;REQUEST_HOLD : false;"
  "protocol_no_entry_hold|protocol|pass|RESERVATION : true;ENTRY_HOLD : false;"
  "protocol_bound_0|protocol|lock starvation bound|STREAK_BOUND : 0;"
  "protocol_hold_on_replay|protocol|deadlock|HOLD_EXEMPTS_REPLAY : false;"
  "protocol_no_conflict_wake|protocol|no lost wake|CONFLICT_WAKE : false;"
  "protocol_streak_kept_on_abandon|protocol|lock starvation bound|RESERVATION : true;STREAK_KEPT_ON_ABANDON : true;"
  "protocol_no_close|protocol|queue bound|CLOSE_RULE : false;"
  "protocol_interleaved|protocol|pass|INTERLEAVED : true;"
  "protocol_interleaved_reserved|protocol|pass|RESERVATION : true;INTERLEAVED : true;"
  "protocol_interleaved_reserved_spurious|protocol|pass|RESERVATION : true;INTERLEAVED : true;SPURIOUS_WAKE : true;"
  "protocol_interleaved_spurious|protocol|pass|INTERLEAVED : true;SPURIOUS_WAKE : true;"
  "protocol_interleaved_no_close|protocol|queue bound|INTERLEAVED : true;CLOSE_RULE : false;"
  "protocol_interleaved_no_order|protocol|every thread can finish|INTERLEAVED : true;QUEUE_ORDER : false;"
  "protocol_interleaved_closed_replay_exempt|protocol|queue bound|INTERLEAVED : true;CLOSED_REPLAY_EXEMPT : true;"
  "protocol_interleaved_wait_ends_at_send|protocol|queue bound|INTERLEAVED : true;WAIT_ENDS_AT_SEND : true;"
  "protocol_interleaved_reserved_no_close|protocol|queue bound|RESERVATION : true;INTERLEAVED : true;RESERVED_CLOSES : false;"
  "protocol_interleaved_closed_no_mark|protocol|queue bound|INTERLEAVED : true;CLOSED_JOINS : false;"
  "protocol_three|protocol|pass|NUM_THREADS : 3;ITERATIONS : 1;MEMOP_BANKS : 1;"
  "protocol_three_no_close|protocol|lock starvation bound|NUM_THREADS : 3;ITERATIONS : 1;MEMOP_BANKS : 1;CLOSE_RULE : false;"
  "protocol_three_interleaved|protocol|pass|NUM_THREADS : 3;ITERATIONS : 1;MEMOP_BANKS : 1;INTERLEAVED : true;"
  "protocol_three_interleaved_closed|protocol|pass|NUM_THREADS : 3;MEMOP_BANKS : 1;INTERLEAVED : true;RANDOM_RETRY : false;"
  "protocol_three_interleaved_reserved|protocol|pass|NUM_THREADS : 3;ITERATIONS : 1;MEMOP_BANKS : 1;INTERLEAVED : true;RESERVATION : true;RANDOM_RETRY : false;"
  "protocol_three_interleaved_wait_from_wake|protocol|lock starvation bound|NUM_THREADS : 3;ITERATIONS : 1;MEMOP_BANKS : 1;INTERLEAVED : true;WAIT_FROM_WAKE : true;"
  "protocol_three_interleaved_banks_at_issue|protocol|lock starvation bound|NUM_THREADS : 3;ITERATIONS : 1;MEMOP_BANKS : 1;INTERLEAVED : true;BANKS_TAKEN_AT_ISSUE : true;"
  "replay|replay|pass|"
  "replay_no_lock|replay|pass|LOCK_THREAD : false;"
  "replay_spurious|replay|pass|SPURIOUS_WAKE : true;"
  "replay_wake_any_request|replay|no lost wake|WAKE_CLEARED_BY_ANY_REQUEST : true;"
  "replay_entry_kept|replay|replay entry feeds another packet|ENTRY_KEPT_ON_EXCEPTION : true;"
  "replay_retry_beats_error|replay|packet with an ERROR parks|RETRY_BEATS_ERROR : true;"
  "replay_retry_beats_error_hang|replay|no lost wake|RETRY_BEATS_ERROR : true;CHECK_ERROR_PRIORITY : false;"
  "replay_entry_any_packet|replay|replay entry cleared before use|ENTRY_USED_BY_ANY_PACKET : true;"
  "replay_no_store_rule|replay|store performed by a removed packet|NO_STORE_RULE : true;"
  "replay_gate_writes_only|replay|lock held only ahead of a write-unlock|GATE_READS : false;"
  "replay_gate_reads_only|replay|store performed by a removed packet|GATE_WRITES : false;"
  "replay_entry_late|replay|replay returns another packet's data|ENTRY_WRITTEN_LATE : true;"
  "replay_wake_after_w_ignored|replay|no lost wake|WAKE_AFTER_W_IGNORED : true;"
  "replay_mwr_kept|replay|parked thread has no packet in flight|MWR_KEPT_ON_REMOVAL : true;"
  "replay_kill_spares_r|replay|parked thread has no packet in flight|KILL_SPARES_R : true;"
  "replay_closed_no_wake|replay|no lost wake|CLOSED_NO_WAKE : true;"
)

check() {
  local name=$1 model=$2 constants=$3
  local source="$build/$name.m"
  cp "$root/model/$model.m" "$source"

  # constants are replaced in place so that line numbers in traces still match
  local setting key
  IFS=';' read -ra settings <<<"$constants"
  for setting in "${settings[@]}"; do
    setting=${setting# }
    [[ -z $setting ]] && continue
    key=${setting%% :*}
    sed -i "s/^  $key : .*;/  $setting;/" "$source"
    if ! grep -q "^  $setting;" "$source"; then
      echo "model: $name sets unknown constant $key" >"$build/$name.log"
      return
    fi
  done

  local start=$SECONDS
  {
    rumur --deadlock-detection stuck --threads "$threads" --output "$build/$name.c" "$source" &&
      cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread &&
      "$build/$name"
  } >"$build/$name.log" 2>&1
  echo "$((SECONDS - start))" >"$build/$name.time"
}

# arguments name the runs to make, all of them by default
selected() {
  (($# == 1)) && return 0
  local name=$1 wanted
  shift
  for wanted; do
    [[ $name == "$wanted" ]] && return 0
  done
  return 1
}

# one search thread per run keeps the state counts of failing runs repeatable
threads=${MODEL_THREADS:-1}
jobs_max=${MODEL_JOBS:-2}
for entry in "${runs[@]}"; do
  IFS='|' read -r name model expect constants <<<"$entry"
  selected "$name" "$@" || continue
  rm -f "$build/$name.log" "$build/$name.time"
  check "$name" "$model" "$constants" &
  while (($(jobs -rp | wc -l) >= jobs_max)); do
    wait -n
  done
done
wait

failures=0
count=0
printf '%-40s %-10s %8s %6s  %s\n' run result states time detail
for entry in "${runs[@]}"; do
  IFS='|' read -r name model expect constants <<<"$entry"
  selected "$name" "$@" || continue
  count=$((count + 1))
  log="$build/$name.log"
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' "$log" | tail -1)
  time=$(cat "$build/$name.time" 2>/dev/null || echo "?")
  found=$(grep -m1 -A2 'error trace for the error' "$log" | tail -1 | sed 's/^[[:space:]]*//')
  if [[ -z $found ]]; then
    found=$(grep -m1 'liveness property .* violated' "$log" | sed 's/^[[:space:]]*//')
  fi

  if [[ $expect == pass ]]; then
    if grep -q 'No error found' "$log"; then
      result=PASS
      detail="no error"
    else
      result=FAIL
      detail=${found:-$(tail -1 "$log")}
    fi
  else
    if grep -q 'error(s) found' "$log" && [[ $found == *"$expect"* ]]; then
      result=PASS
      detail="caught: $expect"
    else
      result=FAIL
      detail="expected \"$expect\", got: ${found:-no error}"
    fi
  fi

  [[ $result == FAIL ]] && failures=$((failures + 1))
  printf '%-40s %-10s %8s %5ss  %s\n' "$name" "$result" "${states:-?}" "$time" "$detail"
done

if ((failures)); then
  echo "model: $failures of $count runs failed, logs in $build"
  exit 1
fi
echo "model: all $count runs passed"
