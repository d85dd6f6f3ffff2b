#!/usr/bin/env bash
# Runs every unit testbench and the top-level suite, then prints the total
set -uo pipefail
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
logs=build/logs
mkdir -p "$logs"
rm -f "$logs"/*.status "$logs"/*.times "$logs"/*.log
total_pass=0
total_fail=0
status=0

# One suite: its output and exit code go to build/logs
run_suite() {
  local name=$1 script=$2 suite_jobs=$3 niceness=$4
  local start=$SECONDS
  JOBS=$suite_jobs nice -n "$niceness" bash "$script" > "$logs/$name.log" 2>&1
  local rc=$? cpu
  times > "$logs/$name.times"
  cpu=$(tail -n 1 "$logs/$name.times" | awk '{split($1, user, /[ms]/); split($2, kernel, /[ms]/);
    printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2]}')
  echo "$rc $((SECONDS - start)) $cpu" > "$logs/$name.status"
}
export -f run_suite
export logs

# The top-level build and its long runs take longest, so they start first with every job. The
# unit suites run beside them with two jobs each at a lower priority, so that they mostly take
# the cores the top-level suite leaves idle.
run_suite top dv/tests/run.sh "$jobs" 0 &
top_pid=$!
suites=()
for script in dv/unit/*/run.sh; do suites+=("unit_$(basename "$(dirname "$script")") $script"); done
printf '%s\n' "${suites[@]}" | xargs -P "$(( (jobs + 3) / 4 ))" -L 1 bash -c 'run_suite "$1" "$2" 2 10' _
wait "$top_pid"

report() {
  local name=$1
  local log=$logs/$name.log
  local rc seconds cpu line
  read -r rc seconds cpu < "$logs/$name.status" 2>/dev/null || rc=1
  echo "== $name (${seconds:-?} s, cpu ${cpu:-?} s)"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z $line ]]; then
    tail -n 20 "$log"
    echo "$name: no result line (exit $rc)"
    total_fail=$((total_fail + 1))
    status=1
    return
  fi
  local pass fail
  pass=$(sed -E 's/^([0-9]+) passed.*/\1/' <<< "$line")
  fail=$(sed -E 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/' <<< "$line")
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  grep -E '^(PASS|FAIL|KNOWN|TARGET|cover points)' "$log" || true
  echo "$name: $line"
  if [[ $rc -ne 0 || $fail -ne 0 ]]; then
    tail -n 20 "$log"
    status=1
  fi
}

for suite in "${suites[@]}"; do
  report "${suite%% *}"
done
report top

echo "$total_pass passed, $total_fail failed"
exit $status
