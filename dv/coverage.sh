#!/usr/bin/env bash
# Line and branch coverage of the shipped RTL from the top-level tests
set -euo pipefail
cd "$(dirname "$0")/.."

data=build/tests/coverage.dat
if [[ ! -f $data ]]; then
  echo "no coverage data at $data"
  exit 1
fi
verilator_coverage --write-info build/tests/coverage.info "$data"
python3 dv/coverage_report.py build/tests/coverage.info
