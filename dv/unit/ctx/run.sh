#!/usr/bin/env bash
# Unit test of the context pipeline: build under Verilator with assertions and run every case.
set -euo pipefail

cd "$(dirname "$0")/../../.."
build=build/ctx
mkdir -p "$build"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)

# Shared constants for the C++ side, taken from the include files
sed -n -E \
  -e "s/^localparam ([A-Z0-9_]+) = ([0-9]+);.*/static const long \1 = \2;/p" \
  -e "s/^localparam ([A-Z0-9_]+) = [0-9]+'[dD]([0-9]+);.*/static const long \1 = \2;/p" \
  -e "s/^localparam ([A-Z0-9_]+) = [0-9]+'[hH]([0-9A-Fa-f]+);.*/static const long \1 = 0x\2;/p" \
  -e "s/^localparam ([A-Z0-9_]+) = [0-9]+'[bB]([01]+);.*/static const long \1 = 0b\2;/p" \
  rtl/include/*.vh > "$build/vdl_consts.h"

verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert -Wno-fatal "${coverage[@]}" -Wno-lint -Wno-style \
  -O2 -CFLAGS "-O1 -std=c++17" \
  -Irtl/include -f rtl/common.f -f rtl/ctx/ctx.f -f rtl/sva/common_sva.f -f rtl/sva/ctx_sva.f \
  --top-module vdl_ctx -CFLAGS "-I$(pwd)/$build" \
  --Mdir "$build/obj" -o tb_ctx dv/unit/ctx/tb_ctx.cpp > "$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }

"$build/obj/tb_ctx" "$@"
