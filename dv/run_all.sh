#!/usr/bin/env bash
# Runs every unit testbench and the top-level suite, then prints the total
set -uo pipefail
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
BUILD=$(realpath -m "${BUILD:-build}")
export BUILD
logs=$BUILD/logs
tests=${OUT:-$BUILD/tests}
mkdir -p "$logs"
rm -f "$logs"/*.status "$logs"/*.times "$logs"/*.log

# With COVERAGE=1 the same runs write their coverage data, each unit into its own folder and
# the top-level tests into the tests folder. The stamp tells make coverage that the data are whole.
coverage=${COVERAGE:-0}
coverage_dir=$BUILD/coverage
if [ "$coverage" = 1 ]; then
  rm -rf "$coverage_dir"
  mkdir -p "$coverage_dir/unit"
fi
export COVERAGE=$coverage coverage_dir
total_pass=0
total_fail=0
status=0

# One suite: its output and exit code go to the logs folder
run_suite() {
  local name=$1 script=$2 suite_jobs=$3 niceness=$4
  local start=$SECONDS data=
  if [ "$COVERAGE" = 1 ] && [ "$name" != top ]; then
    data=$coverage_dir/unit/${name#unit_}
    mkdir -p "$data"
  fi
  JOBS=$suite_jobs VDL_COVERAGE_DIR=$data nice -n "$niceness" bash "$script" > "$logs/$name.log" 2>&1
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

# Longest suite first, by its processor time in the last whole run or else in
# dv/unit/suite_times.txt, so that no long suite starts last
declare -A suite_time
for file in dv/unit/suite_times.txt "$logs/suite_times.txt"; do
  [ -f "$file" ] || continue
  while read -r name seconds; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && suite_time[$name]=$seconds
  done <"$file"
done
for suite in "${suites[@]}"; do
  echo "${suite_time[${suite%% *}]:-0} $suite"
done | sort -k1,1nr | cut -d' ' -f2- |
  xargs -P "$(( (jobs + 3) / 4 ))" -L 1 bash -c 'run_suite "$1" "$2" 2 10' _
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

# Processor time of every unit suite, the source of dv/unit/suite_times.txt
{
  echo "# Processor seconds of each unit suite in one run of dv/run_all.sh, longest first"
  for suite in "${suites[@]}"; do
    name=${suite%% *}
    [ -f "$logs/$name.status" ] && read -r _ _ cpu < "$logs/$name.status" && echo "$name $cpu"
  done | sort -k2,2nr
} > "$logs/suite_times.new"
mv "$logs/suite_times.new" "$logs/suite_times.txt"

# A failed test still counts towards coverage, but missing data or a part run does not
if [ "$coverage" = 1 ]; then
  whole=1
  for suite in "${suites[@]}"; do
    name=${suite%% *}
    if ! compgen -G "$coverage_dir/unit/${name#unit_}/*.dat" > /dev/null; then
      echo "$name wrote no coverage data"
      whole=0
    fi
  done
  [ -f "$tests/coverage.dat" ] || { echo "the top-level tests wrote no coverage data"; whole=0; }
  [ -n "${ONLY:-}" ] && { echo "ONLY is set, so the coverage data are not of the whole suite"; whole=0; }
  if [ "$whole" = 1 ]; then
    echo "whole suite, $(git rev-parse HEAD 2> /dev/null || echo "no revision")" > "$coverage_dir/whole_run.txt"
  else
    status=1
  fi
fi

echo "$total_pass passed, $total_fail failed"
exit $status
