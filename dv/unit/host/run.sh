#!/usr/bin/env bash
# Build and run the vdl_host unit testbench from the repository root
set -u

out=build/host
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)
rm -rf "$out/obj"

if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/host/host.f \
  -f rtl/sva/host_sva.f \
  --top-module vdl_host --Mdir "$out/obj" -o tb_host -CFLAGS -O1 \
  dv/unit/host/tb_host.cpp >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$out/obj/tb_host" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
status=${PIPESTATUS[0]}
if ! tail -n 1 "$out/run.log" | grep -q "passed, .* failed$"; then
  echo "0 passed, 1 failed"
  exit 1
fi
[ "$status" -eq 0 ] && tail -n 1 "$out/run.log" | grep -q " 0 failed$"
