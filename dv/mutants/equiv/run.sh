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

  # Reduced sizes
  # A proof with a sizes file runs both designs on a copy of vdl_params.vh with those
  # constants changed. Its eqy file puts that folder ahead of rtl/include.
  if [ -f "dv/mutants/equiv/$id/sizes" ]; then
    mkdir -p "$work/include"
    cp rtl/include/vdl_params.vh "$work/include/vdl_params.vh"
    local name value
    while IFS='=' read -r name value; do
      [ -z "$name" ] && continue
      sed -E -i "s/^localparam $name = [^;]+;/localparam $name = $value;/" "$work/include/vdl_params.vh"
      if ! grep -q "^localparam $name = $value;" "$work/include/vdl_params.vh"; then
        echo "FAIL $id (no constant $name in vdl_params.vh)"
        failed=$((failed + 1))
        return
      fi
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
