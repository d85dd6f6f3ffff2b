#!/usr/bin/env bash
# Merged coverage of the unit testbenches and the top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD=$(realpath -m "${BUILD:-build}")
export BUILD
out=$BUILD/coverage
tests=${OUT:-$BUILD/tests}
status=0

for tool in verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
[ "$status" = 0 ] || exit 1

# CI collects the data in its test pass and sets COVERAGE_REUSE=1, so that nothing is
# simulated twice. Alone, the whole suite runs here once with coverage on.
if [ "${COVERAGE_REUSE:-0}" != 1 ]; then
  COVERAGE=1 bash dv/run_all.sh > "$BUILD/coverage_tests.log" 2>&1
  tail -n 1 "$BUILD/coverage_tests.log"
fi
if [ ! -f "$out/whole_run.txt" ]; then
  echo "no coverage data of a whole test run in $out, which COVERAGE=1 make test writes"
  exit 1
fi
echo "data of the $(cat "$out/whole_run.txt")"

# Merge and report
verilator_coverage --write "$out/coverage.dat" "$tests/coverage.dat" "$out"/unit/*/*.dat ||
  { echo "coverage merge failed"; exit 1; }
python3 dv/coverage_report.py "$out/coverage.dat" --missed "$out/missed_branches.txt" \
  --cover-counts "$tests/cover_hits.txt" || status=1

[ "$status" = 0 ] && echo "coverage report done" || echo "coverage report failed"
exit "$status"
