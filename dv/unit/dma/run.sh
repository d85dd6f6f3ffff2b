#!/usr/bin/env bash
# Build and run the vdl_dma unit testbench from the repository root (case names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/dma
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)
rm -rf "$out/obj"

if ! verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/dma/dma.f -f rtl/sva/dma_sva.f \
  --top-module vdl_dma --Mdir "$out/obj" -o tb_dma -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  dv/unit/dma/tb_dma.cpp >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# One process per case, at most $jobs at a time, in the order of the testbench
source dv/unit/cases.sh
run_cases "$out" "$out/obj/tb_dma" "+verilator+rand+reset+2 +verilator+seed+7" "dv/unit/dma/tb_dma.cpp dv/unit/dma/tb_dma_order.h" '^ *c\.name = "([a-z0-9_]+)";.*' "$@"
