#!/usr/bin/env bash
# Equivalence of mutant M08 and the RTL, run from anywhere in the repository
set -u

cd "$(dirname "$0")/../.."
work=build/formal/m08
rm -rf "$work"
mkdir -p "$work/mutant"
cp -r rtl "$work/base"
cp -r rtl "$work/mutant/rtl"

command -v yosys > /dev/null || {
  echo "FAIL m08 (yosys not found)"
  exit 1
}
python3 dv/mutants/run.py --apply M08 "$work/mutant" || {
  echo "FAIL m08 (mutant not applied)"
  exit 1
}

# Reduced sizes, the same in both copies
for setting in VDL_NUM_QP=16 VDL_QPN_W=4 RXO_NUM_REC=8 RXO_REC_W=3; do
  name=${setting%%=*}
  value=${setting#*=}
  file=$(cd "$work/base" && grep -rl --include='*.vh' "^localparam $name = " .)
  if [ "$(echo "$file" | grep -c .)" -ne 1 ]; then
    echo "FAIL m08 (constant $name not defined exactly once)"
    exit 1
  fi
  sed -E -i "s/^localparam $name = [^;]+;/localparam $name = $value;/" \
    "$work/base/$file" "$work/mutant/rtl/$file"
done

start=$(date +%s)
yosys -q -l "$work/yosys.log" -s formal/m08/m08.ys > "$work/yosys.out" 2>&1
code=$?
end=$(date +%s)
if [ $code -eq 0 ] && grep -q "Equivalence successfully proven" "$work/yosys.log"; then
  echo "PASS m08 ($((end - start)) s)"
else
  echo "FAIL m08 (see $work/yosys.log)"
  exit 1
fi
