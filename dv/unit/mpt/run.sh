#!/usr/bin/env bash
# Build the vdl_mpt testbench and run its scenarios from the repository root (names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/mpt
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)

tests=(
  "contig 1"
  "pagelist_4k 2"
  "pagelist_2m 3"
  "thrash 4"
  "stream 8"
  "ooo_errors 5"
  "rewrite 6"
  "reset 7"
  "lines_256 9"
  "lines_shared 10"
  "prefetch_lines 11"
  "errors_qpn 12"
  "rewrite_in_use 13"
  "rewrite_sq_busy 14"
  "zero_length 15"
  "fetch_share 16"
  "drain_query 17"
  "qp_reset_pgl 18"
  "stale_line_error 19"
  "stale_reads_fail 20"
)

# Named tests only
if [ $# -gt 0 ]; then
  chosen=()
  for name in "$@"; do
    found=0
    for entry in "${tests[@]}"; do
      if [ "${entry%% *}" = "$name" ]; then
        chosen+=("$entry")
        found=1
      fi
    done
    if [ "$found" = 0 ]; then
      echo "FAIL unknown test $name"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  tests=("${chosen[@]}")
fi

if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" --prefix Vdut --top-module vdl_mpt -Irtl/include \
  -f rtl/common.f -f rtl/mpt/mpt.f -f rtl/sva/common_sva.f -f rtl/sva/mpt_sva.f \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir "$out/obj" -o tb_mpt dv/unit/mpt/tb_mpt.cpp >"$out/build.log" 2>&1; then
  echo "FAIL build (see $out/build.log)"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Scenarios side by side, reported in list order
run_case() {
  "$out/obj/tb_mpt" "$1" "$2" +verilator+rand+reset+2 +verilator+seed+"$2" >"$out/$1.log" 2>&1
  echo $? >"$out/$1.status"
}
export -f run_case
export out
rm -f "$out"/*.status
printf '%s\n' "${tests[@]}" | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_case "$@"' _

passed=0
failed=0
for entry in "${tests[@]}"; do
  read -r name _ <<<"$entry"
  if [ "$(cat "$out/$name.status" 2>/dev/null)" = 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 4 "$out/$name.log"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
