#!/usr/bin/env bash
# Prove the mutants of equivalent.tsv equivalent to the RTL, from the repository root
set -u

passed=0
failed=0

prove() {
  local id=$1
  local work=build/equiv/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  if ! python3 dv/mutants/run.py --apply "$id" "$work"; then
    echo "FAIL $id (mutant not applied)"
    failed=$((failed + 1))
    return
  fi
  if eqy -j "${EQY_JOBS:-4}" -d "$work/eqy" "dv/mutants/equiv/$id/$id.eqy" >"$work/eqy.log" 2>&1 &&
    grep -q "DONE (PASS" "$work/eqy.log"; then
    echo "PASS $id"
    passed=$((passed + 1))
  else
    echo "FAIL $id (see $work/eqy.log)"
    failed=$((failed + 1))
  fi
}

if [ $# -gt 0 ]; then
  for id in "$@"; do prove "$id"; done
else
  prove M06
  prove M19
  prove M25
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
