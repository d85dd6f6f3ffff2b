#!/usr/bin/env bash
# Build and run the vdl_txb unit tests from the repository root
set -u

out=build/txb
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)
root=$PWD

tests=(write_ack opcodes segments backpressure read_error tx_enable path_update reset throughput)
sweep_parts=8

# Build once
rm -rf "$out/obj"
if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  --prefix Vdut -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/txb/txb.f \
  -f rtl/sva/common_sva.f -f rtl/sva/txb_sva.f --top-module vdl_txb \
  --Mdir "$out/obj" -o tb_txb -CFLAGS "-O1 -I$root/dv/unit/txb" -LDFLAGS -lz \
  dv/unit/txb/tb_txb.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run in parallel, the sweep split by start offset
runs=()
for test in "${tests[@]}"; do
  runs+=("$test|+test=$test")
done
for ((part = 0; part < sweep_parts; part++)); do
  runs+=("sweep.$part|+test=sweep +part=$part/$sweep_parts")
done

pids=()
for entry in "${runs[@]}"; do
  IFS='|' read -r name args <<<"$entry"
  # shellcheck disable=SC2086
  "$out/obj/tb_txb" $args +verilator+rand+reset+2 +verilator+seed+11 >"$out/$name.log" 2>&1 &
  pids+=($!)
done

passed=0
failed=0
for i in "${!runs[@]}"; do
  IFS='|' read -r name _ <<<"${runs[$i]}"
  if wait "${pids[$i]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  grep -v '^- ' "$out/$name.log" | tail -n 8
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
