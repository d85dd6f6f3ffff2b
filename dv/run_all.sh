#!/usr/bin/env bash
# Runs every unit testbench and the top-level suite, then prints the total
set -uo pipefail
cd "$(dirname "$0")/.."

mkdir -p build/logs
total_pass=0
total_fail=0
status=0

run_suite() {
  local name=$1 script=$2
  local log=build/logs/$name.log
  echo "== $name"
  bash "$script" > "$log" 2>&1
  local rc=$?
  local line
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
  grep -E '^(PASS|FAIL|KNOWN|TARGET)' "$log" || true
  echo "$name: $line"
  if [[ $rc -ne 0 || $fail -ne 0 ]]; then
    tail -n 20 "$log"
    status=1
  fi
}

for script in dv/unit/*/run.sh; do
  run_suite "unit_$(basename "$(dirname "$script")")" "$script"
done
run_suite top dv/tests/run.sh

echo "$total_pass passed, $total_fail failed"
exit $status
