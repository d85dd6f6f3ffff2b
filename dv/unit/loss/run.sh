#!/usr/bin/env bash
# Unit test of the ACK and loss unit: build under Verilator with assertions and run every case, or the named ones.
set -uo pipefail

cd "$(dirname "$0")/../../.."
build=$(realpath -m "${BUILD:-build}")/loss
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)

# Shared constants for the C++ side, taken from the include files
sed -n -E \
  -e "s/^localparam ([A-Z0-9_]+) = ([0-9]+);.*/static const long \1 = \2;/p" \
  -e "s/^localparam ([A-Z0-9_]+) = [0-9]+'[dD]([0-9]+);.*/static const long \1 = \2;/p" \
  -e "s/^localparam ([A-Z0-9_]+) = [0-9]+'[hH]([0-9A-Fa-f]+);.*/static const long \1 = 0x\2;/p" \
  -e "s/^localparam ([A-Z0-9_]+) = [0-9]+'[bB]([01]+);.*/static const long \1 = 0b\2;/p" \
  rtl/include/*.vh > "$build/vdl_consts.h"

sva=()
if [[ -f rtl/sva/loss_sva.f ]]; then sva=(-f rtl/sva/common_sva.f -f rtl/sva/loss_sva.f); fi

# The cases are short next to the build, so the model is compiled at -O1, which takes a third
# of the time of -O2, and the code that runs once at -O0
verilator --cc --exe --build -j "$jobs" --assert -Wno-fatal "${coverage[@]}" -Wno-lint -Wno-style \
  -O2 -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -Irtl/include -f rtl/common.f -f rtl/loss/loss.f "${sva[@]}" \
  --top-module vdl_loss -CFLAGS "-I$build" \
  --Mdir "$build/obj" -o tb_loss dv/unit/loss/tb_loss.cpp > "$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }

# One process per case, at most $jobs at a time, in the order of the testbench
source dv/unit/cases.sh
run_cases "$build" "$build/obj/tb_loss" "" "dv/unit/loss/tb_loss.cpp" '^ *\{"([a-z0-9_]+)", +[0-9].*' "$@"
