#!/usr/bin/env bash
# Build and run the vdl_sched unit tests from the repository root
set -u

out=build/sched
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)

tests=(fair fair_mixed fair_read exact best_effort best_effort_only pacer ack_slots disable_reset)

rm -rf "$out/obj"
sva=()
[ -f rtl/sva/sched_sva.f ] && sva=(-f rtl/sva/sched_sva.f)
if ! verilator --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique \
  --prefix Vdut -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/sched/sched.f \
  "${sva[@]}" \
  --top-module vdl_sched --Mdir "$out/obj" -o tb_sched -CFLAGS "-O1" \
  dv/unit/sched/tb_sched.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

pids=()
for test in "${tests[@]}"; do
  "$out/obj/tb_sched" +test="$test" +verilator+rand+reset+2 +verilator+seed+3 \
    >"$out/$test.log" 2>&1 &
  pids+=($!)
done

passed=0
failed=0
for i in "${!tests[@]}"; do
  if wait "${pids[$i]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$out/${tests[$i]}.log"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
