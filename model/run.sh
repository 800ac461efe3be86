#!/usr/bin/env bash
# Check the Murphi protocol models and confirm that each rule they rely on is needed.
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../build/model}
threads=${MODEL_THREADS:-0}
limit=${MODEL_TIME_LIMIT:-300}
cflags=(-std=gnu11 -O2 -mcx16)

mkdir -p "$build"
failures=0

for tool in rumur gcc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 2
  fi
done

# add NAME MODEL EXPECT [CONST=VALUE ...]
# EXPECT is "pass", or a regular expression that the violation found must match
names=()
declare -A expects

add() {
  local name=$1 model=$2 expect=$3
  shift 3
  local src="$build/$name.m"

  cp "$here/$model.m" "$src"
  for setting in "$@"; do
    local key=${setting%%=*} value=${setting#*=}
    if ! grep -Eq "^  $key: (true|false);" "$src"; then
      echo "model: $name: no constant $key in $model.m" >&2
      exit 2
    fi
    sed -i -E "s/^  $key: (true|false);/  $key: $value;/" "$src"
  done
  names+=("$name")
  expects[$name]=$expect
}

build_one() {
  local name=$1 log="$build/$1.log"
  rm -f "$build/$name"
  rumur --quiet --threads "$threads" --deadlock-detection off \
    --output "$build/$name.c" "$build/$name.m" > "$log" 2>&1 &&
    gcc "${cflags[@]}" -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1
}

run_one() {
  local name=$1 expect=${expects[$1]} log="$build/$1.log"
  local verdict detail start elapsed status found

  if [ ! -x "$build/$name" ]; then
    echo "model: $name: build failed, see $log" >&2
    failures=$((failures + 1))
    printf '%-28s %5s  %s\n' "$name" "-" "FAIL: build failed"
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" >> "$log" 2>&1
  status=$?
  elapsed=$(($(date +%s) - start))

  detail=$(grep -m1 -E "states, .* rules fired" "$log" | sed -E 's/^[[:space:]]*//')
  found=$(grep -m1 -E "failed|violated|^[[:space:]]+[a-z].*[a-z]$" "$log" |
          sed -E 's/^[[:space:]]*//; s/^Assertion failed: [^ ]*: //')
  if [ "$status" -eq 124 ]; then
    verdict="FAIL: timed out after ${limit}s"
    failures=$((failures + 1))
  elif [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
    if [ "$expect" = pass ]; then
      verdict="pass"
    else
      verdict="FAIL: no counterexample"
      failures=$((failures + 1))
    fi
  elif grep -q "error(s) found" "$log"; then
    if [ "$expect" = pass ]; then
      verdict="FAIL: $found"
      failures=$((failures + 1))
    elif grep -Eq "$expect" "$log"; then
      verdict="counterexample: $found"
    else
      verdict="FAIL: unexpected counterexample: $found"
      failures=$((failures + 1))
    fi
  else
    verdict="FAIL: verifier exited with $status"
    failures=$((failures + 1))
  fi
  printf '%-28s %4ss  %s\n' "$name" "$elapsed" "$verdict"
  if [ -n "$detail" ]; then
    printf '%-28s        %s\n' "" "$detail"
  fi
}

# message model, one scenario per run
atomics=(USE_LOCAL_WRITE=false LINK_A_DROP=false)
requester=(USE_LOCAL_WRITE=false USE_FLAG_WRITE=false USE_EMU=false)
local_order=(USE_NAT=false USE_RD=false USE_FAR_WRITE=false LINK_A_DROP=false)
local_link=(USE_EMU=false USE_FAR_WRITE=false)
progress=(TIMEOUTS=false USE_LOCAL_WRITE=false USE_FAR_WRITE=false)

add msgs_atomics ntb_msgs pass "${atomics[@]}"
add msgs_requester_link ntb_msgs pass "${requester[@]}"
add msgs_local_order ntb_msgs pass "${local_order[@]}"
add msgs_local_link ntb_msgs pass "${local_link[@]}"
add msgs_progress ntb_msgs pass "${progress[@]}"

# pipeline model
sync=(LOCK_PART=false SYNC_PART=true)

add pipe_lock ntb_pipe pass
add pipe_sync_mixed ntb_pipe pass "${sync[@]}"
add pipe_sync_fetchadd ntb_pipe pass "${sync[@]}" SYNC_MIXED=false
add pipe_sync_cross_word ntb_pipe pass "${sync[@]}" SYNC_CROSS_WORD=true

# each rule removed in turn must give a counterexample
lost_update="line holds each applied atomic once|ahead of an earlier posted write|same old value"
add no_stamp_at_lock_exit ntb_msgs "$lost_update" "${atomics[@]}" STAMP_AT_LOCK_EXIT=false
add no_posted_seq_order ntb_msgs "$lost_update" "${atomics[@]}" POSTED_IN_SEQ_ORDER=false
add no_native_lock_hold ntb_msgs "at most one atomic owns the line" \
  "${atomics[@]}" NATIVE_LOCK_UNTIL_QUIET=false
add no_tag_quarantine ntb_msgs "completion on a free tag|new owner of its tag" \
  "${atomics[@]}" TAG_QUARANTINE=false
add no_orphan_mark ntb_msgs "completion it does not expect" \
  "${requester[@]}" ORPHAN_AT_LINK_DOWN=false
add no_atomic_cpl_after_write ntb_msgs "a completed atomic took effect" \
  "${atomics[@]}" ATOMIC_CPL_AFTER_WRITE=false
add no_crossing_after_local ntb_msgs "missed host A's earlier local write" \
  "${local_order[@]}" CROSSING_AFTER_LOCAL=false
add no_flush_advances_sent ntb_msgs "liveness" "${progress[@]}" FLUSH_ADVANCES_SENT=false

add no_compare_sees_update ntb_pipe "atomic holds its line|older atomic|compare stage stalled" COMPARE_SEES_UPDATE=false
add no_park_behind_parked ntb_pipe "older atomic of its line" PARK_BEHIND_PARKED=false
add no_exit_waits_for_line ntb_pipe "older atomic of its line" EXIT_WAITS_FOR_LINE=false
add no_admit_before_compare ntb_pipe "liveness|compare stage stalled" ADMIT_BEFORE_COMPARE=false
add no_result_bypass ntb_pipe "stale word" "${sync[@]}" RESULT_BYPASS=false
add no_full_write_wait ntb_pipe "serial order|stale word" "${sync[@]}" FULL_WRITE_WAITS_RMW=false
add no_np_after_local_writes ntb_pipe "overtook its host's earlier write" \
  "${sync[@]}" NP_AFTER_LOCAL_WRITES=false

# build the verifiers in parallel, then run them one at a time so their times mean something
jobs=${MODEL_JOBS:-$(nproc)}
for name in "${names[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  build_one "$name" &
done
wait

for name in "${names[@]}"; do
  run_one "$name"
done

echo
if [ "$failures" -ne 0 ]; then
  echo "model: $failures of ${#names[@]} runs failed"
  exit 1
fi
echo "model: all ${#names[@]} runs as expected"
