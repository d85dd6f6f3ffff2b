#!/usr/bin/env bash
# Merged coverage of the unit testbenches and the top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."

out=build/coverage
jobs=${JOBS:-$(nproc)}

# Top-level tests run for coverage, chosen so that together they hit every cover point that
# the whole suite hits
tests=(write_basic write_small write_sizes write_aligned mtu_2048 pages_mix psn_wrap
  backpressure_all latency_long receive_fence read_error core_reset link_faults send_basic
  live_peer_b)
status=0
rm -rf "$out"
mkdir -p "$out/unit"

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done

# Top-level tests. The test build appends -O2 to every compile, which puts the huge coverage
# set-up functions of the slow code through the optimizer for over half an hour. A compiler
# launcher appends -O0 for the slow code and -O1 for the rest. The unit testbenches run
# meanwhile, since they mostly use one core.
launcher=$PWD/$out/compile.sh
printf '%s\n' '#!/usr/bin/env bash' 'case " $* " in' \
  '  *__pch.h.slow*) exec "$@" -O0 ;;' '  *) exec "$@" -O1 ;;' 'esac' > "$launcher"
chmod +x "$launcher"
rm -f build/tests/coverage.dat
top_start=$SECONDS
only=$(IFS='|' && echo "${tests[*]}")
OBJCACHE=$launcher COVERAGE=1 JOBS=$jobs ONLY="$only" bash dv/tests/run.sh > "$out/top.log" 2>&1 &
top_pid=$!

# Unit testbenches, one data folder each
for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  data=$PWD/$out/unit/$unit
  mkdir -p "$data"
  start=$SECONDS
  COVERAGE=1 VDL_COVERAGE_DIR=$data bash "$script" > "$out/unit_$unit.log" 2>&1
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/unit_$unit.log" | tail -n 1)
  echo "unit $unit: ${result:-no result line} ($((SECONDS - start)) s)"
  if ! compgen -G "$data/*.dat" > /dev/null; then
    echo "unit $unit wrote no coverage data, see $out/unit_$unit.log"
    status=1
  fi
done

wait "$top_pid"
echo "top-level: $(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/top.log" | tail -n 1) ($((SECONDS - top_start)) s)"
grep -E '^(FAIL|KNOWN)' "$out/top.log"
if [ ! -f build/tests/coverage.dat ]; then
  echo "the top-level tests wrote no coverage data, see $out/top.log"
  status=1
fi

# Merge and report
if [ "$status" = 0 ]; then
  verilator_coverage --write "$out/coverage.dat" build/tests/coverage.dat "$out"/unit/*/*.dat ||
    status=1
fi
if [ "$status" = 0 ]; then
  python3 dv/coverage_report.py "$out/coverage.dat" --missed "$out/missed_branches.txt" ||
    status=1
fi

[ "$status" = 0 ] && echo "coverage report done" || echo "coverage report failed"
exit "$status"
