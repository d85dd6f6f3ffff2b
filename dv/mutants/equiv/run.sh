#!/usr/bin/env bash
# Prove the mutants of equivalent.tsv equivalent to the RTL, from the repository root
set -u

passed=0
failed=0

prove() {
  local id=$1
  local work=build/equiv/$id

  # A proof with a script of its own builds its designs itself
  if [ -f "dv/mutants/equiv/$id/prove.sh" ]; then
    if bash "dv/mutants/equiv/$id/prove.sh"; then
      echo "PASS $id"
      passed=$((passed + 1))
    else
      echo "FAIL $id"
      failed=$((failed + 1))
    fi
    return
  fi

  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  if ! python3 dv/mutants/run.py --apply "$id" "$work"; then
    echo "FAIL $id (mutant not applied)"
    failed=$((failed + 1))
    return
  fi

  # Reduced sizes
  # A proof with a sizes file reads both designs from copies with those constants changed,
  # the RTL from base and the mutant from rtl. A source file takes an include file from its
  # own folder first, so the copies are edited wherever the constant is defined.
  if [ -f "dv/mutants/equiv/$id/sizes" ]; then
    cp -r rtl "$work/base"
    local name value files
    while IFS='=' read -r name value; do
      [ -z "$name" ] && continue
      files=$(cd "$work/base" && grep -rl --include='*.vh' "^localparam $name = " .)
      if [ "$(echo "$files" | grep -c .)" -ne 1 ]; then
        echo "FAIL $id (constant $name not defined exactly once)"
        failed=$((failed + 1))
        return
      fi
      sed -E -i "s/^localparam $name = [^;]+;/localparam $name = $value;/" \
        "$work/base/$files" "$work/rtl/$files"
    done <"dv/mutants/equiv/$id/sizes"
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
  for id in $(awk -F'\t' '!/^#/ && $1 != "id" && NF { print $1 }' dv/mutants/equivalent.tsv); do
    prove "$id"
  done
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
