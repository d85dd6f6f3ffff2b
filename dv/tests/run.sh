#!/usr/bin/env bash
# Build the top-level testbench and run every test in dv/tests/tests.txt
set -u
cd "$(dirname "$0")/../.."
root=$PWD
tb=build/tb
out=build/tests
jobs=${JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
limit=${TEST_TIMEOUT:-900}
mkdir -p "$tb" "$out"

sources=(dv/tb/tb_main.cpp dv/tb/tb_tests.cpp dv/tb/tb_tests_qps.cpp dv/tb/tb_tests_prot.cpp
  dv/tb/tb_tests_readloss.cpp dv/tb/tb_tap.cpp dv/tb/tb_bench.cpp dv/tb/tb_world.cpp dv/tb/tb_link.cpp
  dv/tb/tb_pcap.cpp dv/tb/tb_check.cpp dv/tb/tb_host.cpp dv/model/vdl_model.cpp dv/model/vdl_wire.cpp
  dv/tb/tb_tests_more.cpp)
includes=(-I"$root/dv/tb" -I"$root/dv/model" -I"$root/sw/include")

for tool in g++ verilator tshark; do
  command -v "$tool" >/dev/null || echo "missing tool: $tool (the tests that need it will fail)"
done

# Model-only testbench, for tests that run the reference model at both ends
model_bin=$tb/vdl_model_tb
g++ -std=c++17 -O2 -Wall "${includes[@]}" "${sources[@]}" dv/tb/tb_no_rtl.cpp -lz -o "$model_bin" \
  >"$tb/model_build.log" 2>&1 || echo "model testbench build failed, see $tb/model_build.log"

# RTL testbench: both instances under Verilator with assertions on and random initial values
if [ "$coverage" = 1 ]; then
  mdir=$tb/cov
  # Line coverage includes branches; toggle coverage is left out, as it multiplies the build time
  cover_flags=(--coverage-line --coverage-user)
else
  mdir=$tb/rtl
  cover_flags=()
fi
rtl_bin=$mdir/vdl_tb
rm -f "$rtl_bin"
if [ -f rtl/vdl.f ] && [ -f rtl/sva/sva.f ]; then
  verilator --cc --exe --build -j "$jobs" --top-module vdl_tb_top \
    -f rtl/vdl.f -f rtl/sva/sva.f -Irtl/include dv/tb/vdl_tb_top.sv \
    --assert --no-timing --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    "${cover_flags[@]}" --output-split 4000 --output-split-cfuncs 4000 --Mdir "$mdir" -o vdl_tb \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    -CFLAGS "-std=c++17 ${includes[*]}" -LDFLAGS -lz \
    "${sources[@]/#/$root/}" "$root/dv/tb/tb_rtl.cpp" >"$tb/rtl_build.log" 2>&1 ||
    echo "RTL testbench build failed, see $tb/rtl_build.log"
else
  echo "rtl/vdl.f or rtl/sva/sva.f is missing, so the RTL testbench cannot be built"
fi

# Test list: name, seed, arguments
# ONLY selects tests by a regular expression on their names
mapfile -t lines < <(grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$' | grep -E "^(${ONLY:-.*})\s")
declare -A known
if [ -f dv/tests/known_issues.txt ]; then
  while read -r name reason; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && known[$name]=$reason
  done <dv/tests/known_issues.txt
fi

mkdir -p "$out/cov"
rm -f "$out"/*.cover "$out"/cov/*.dat
run_one() {
  local name=$1 seed=$2
  shift 2
  local bin=$rtl_bin
  if [[ " $* " == *" --a=model "* && " $* " == *" --b=model "* ]]; then
    bin=$model_bin
  fi
  local extra=()
  [ "$coverage" = 1 ] && [ "$bin" = "$rtl_bin" ] && extra=(--coverage="$out/cov/$name.dat")
  if [ ! -x "$bin" ]; then
    echo "FAIL $name (testbench not built)" >"$out/$name.log"
    return
  fi
  local start=$SECONDS
  timeout "$limit" "$bin" --name="$name" --seed="$seed" --out="$out" "$@" "${extra[@]}" \
    +verilator+seed+"$seed" >"$out/$name.log" 2>&1
  local rc=$?
  [ $rc = 124 ] && echo "FAIL $name (time-out after $limit s)" >>"$out/$name.log"
  [ $rc != 0 ] && ! grep -q "^FAIL $name" "$out/$name.log" && echo "FAIL $name (exit code $rc)" >>"$out/$name.log"
  echo "time $((SECONDS - start)) s" >>"$out/$name.log"
}
export -f run_one
export rtl_bin model_bin out coverage limit

printf '%s\n' "${lines[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
issues=0
for line in "${lines[@]}"; do
  read -r name _ <<<"$line"
  log=$out/$name.log
  time=$(grep -o '^time [0-9]* s' "$log" 2>/dev/null | tail -n 1 | cut -d' ' -f2)
  grep -h -E '^(goodput|TARGET|recovery)' "$log" 2>/dev/null
  if grep -q "^PASS $name" "$log" 2>/dev/null && ! grep -q "^FAIL $name" "$log"; then
    passed=$((passed + 1))
    if [ -n "${known[$name]+x}" ]; then
      echo "PASS $name (${time:-?} s, listed as a known issue)"
    else
      echo "PASS $name (${time:-?} s)"
    fi
  elif [ -n "${known[$name]+x}" ]; then
    issues=$((issues + 1))
    reason=$(grep -m 1 -E '^(ERROR|FAIL)' "$log" 2>/dev/null)
    echo "KNOWN $name: ${known[$name]} (first: ${reason:-no result line})"
  else
    failed=$((failed + 1))
    reason=$(grep -m 1 -E '^(ERROR|FAIL)' "$log" 2>/dev/null)
    echo "FAIL $name (${time:-?} s) ${reason:-no result line}"
  fi
done

if [ "$coverage" = 1 ]; then
  if ls "$out"/cov/*.dat >/dev/null 2>&1; then
    verilator_coverage -write "$out/coverage.dat" "$out"/cov/*.dat >/dev/null
    echo "coverage data in $out/coverage.dat"
  else
    echo "no coverage data was written"
    failed=$((failed + 1))
  fi
fi

# Cover points hit by any test of this run
if [ -f dv/tests/cover_points.txt ]; then
  declare -A hits
  for file in "$out"/*.cover; do
    [ -f "$file" ] || continue
    while read -r point count; do hits[$point]=$((${hits[$point]:-0} + count)); done <"$file"
  done
  total=0
  missing=()
  while read -r point _; do
    [ -z "$point" ] || [ "${point:0:1}" = "#" ] && continue
    total=$((total + 1))
    [ "${hits[$point]:-0}" = 0 ] && missing+=("$point")
  done <dv/tests/cover_points.txt
  echo "cover points: $((total - ${#missing[@]})) of $total hit${missing[*]:+, not hit: ${missing[*]}}"
fi

[ "$issues" -gt 0 ] && echo "$issues known issues"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
