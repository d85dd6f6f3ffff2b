#!/usr/bin/env bash
# Build and run the vdl_rxp unit tests from the repository root (test names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/rxp
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)
root=$PWD

tests=(good sizes corrupt line_rate buffer_full queue_full frees not_ready reset)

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

# Build once
rm -rf "$out/obj"
if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  --prefix Vdut -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/rxp/rxp.f \
  -f rtl/sva/common_sva.f -f rtl/sva/rxp_sva.f --top-module vdl_rxp \
  --Mdir "$out/obj" -o tb_rxp -CFLAGS "-I$root/dv/unit/rxp" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS -lz \
  dv/unit/rxp/tb_rxp.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run in parallel
pids=()
for test in "${tests[@]}"; do
  "$out/obj/tb_rxp" "+test=$test" +verilator+rand+reset+2 +verilator+seed+13 >"$out/$test.log" 2>&1 &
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
  grep -v '^- ' "$out/${tests[$i]}.log" | tail -n 8
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
