#!/usr/bin/env bash
# Build and run the vdl_dma unit testbench from the repository root
set -u

out=build/dma
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)
rm -rf "$out/obj"

if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/dma/dma.f -f rtl/sva/dma_sva.f \
  --top-module vdl_dma --Mdir "$out/obj" -o tb_dma -CFLAGS -O1 \
  dv/unit/dma/tb_dma.cpp >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$out/obj/tb_dma" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
status=${PIPESTATUS[0]}
if ! tail -n 1 "$out/run.log" | grep -q "passed, .* failed$"; then
  echo "0 passed, 1 failed"
  exit 1
fi
[ "$status" -eq 0 ] && tail -n 1 "$out/run.log" | grep -q " 0 failed$"
