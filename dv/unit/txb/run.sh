#!/usr/bin/env bash
# Build and run the vdl_txb unit tests from the repository root (test names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/txb
mkdir -p "$out"
jobs=${JOBS:-$(nproc)}
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)
root=$PWD

tests=(write_ack opcodes segments backpressure read_error tx_enable path_update reset throughput)
sweep_parts=8

# Named tests only. The sweep is one test in eight parts, and sweep.N names part N alone.
parts=()
for ((part = 0; part < sweep_parts; part++)); do
  parts+=("$part")
done
if [ $# -gt 0 ]; then
  chosen=()
  parts=()
  for name in "$@"; do
    if [[ " ${tests[*]} " == *" $name "* ]]; then
      chosen+=("$name")
    elif [ "$name" = sweep ]; then
      for ((part = 0; part < sweep_parts; part++)); do
        parts+=("$part")
      done
    elif [[ $name =~ ^sweep\.([0-9]+)$ ]] && [ "${BASH_REMATCH[1]}" -lt "$sweep_parts" ]; then
      parts+=("${BASH_REMATCH[1]}")
    else
      echo "FAIL unknown test $name"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  tests=("${chosen[@]}")
fi

# Build once. Most of the run is the model's wide merge logic, which -O2 makes only 5 % faster
# than -O1, so the model is compiled at -O1 and the code that runs once at -O0.
rm -rf "$out/obj"
if ! verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
  --prefix Vdut -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/txb/txb.f \
  -f rtl/sva/common_sva.f -f rtl/sva/txb_sva.f --top-module vdl_txb \
  --Mdir "$out/obj" -o tb_txb -CFLAGS "-I$root/dv/unit/txb" -LDFLAGS -lz -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  dv/unit/txb/tb_txb.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# At most $jobs runs at a time, the sweep split by start offset
runs=()
for test in "${tests[@]}"; do
  runs+=("$test +test=$test")
done
for part in "${parts[@]}"; do
  runs+=("sweep.$part +test=sweep +part=$part/$sweep_parts")
done

rm -f "$out"/*.status
printf '%s\n' "${runs[@]}" | xargs -d '\n' -n 1 -P "$jobs" bash -c \
  'set -- $1; name=$1; shift; "'"$out"'/obj/tb_txb" "$@" +verilator+rand+reset+2 +verilator+seed+11 >"'"$out"'/$name.log" 2>&1; echo $? >"'"$out"'/$name.status"' _

passed=0
failed=0
for entry in "${runs[@]}"; do
  name=${entry%% *}
  if [ "$(cat "$out/$name.status" 2>/dev/null)" = 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  grep -v '^- ' "$out/$name.log" | tail -n 8
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
