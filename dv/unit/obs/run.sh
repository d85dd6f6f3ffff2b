#!/usr/bin/env bash
# Build and run the vdl_obs unit testbench, then the OpenOCD session, from the repository root.
# Names as arguments run those alone: cases of tb_obs, tap_paths or openocd_snapshot.
set -u

out=$(realpath -m "${BUILD:-build}")/obs
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)
rm -rf "$out/obj" "$out/bitbang" "$out/cover.log"
optimize="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

cases=()
want_cover=1
want_openocd=1
if [ $# -gt 0 ]; then
  want_cover=0
  want_openocd=0
  for name in "$@"; do
    case $name in
      tap_paths) want_cover=1 ;;
      openocd_snapshot) want_openocd=1 ;;
      *) cases+=("$name") ;;
    esac
  done
else
  mapfile -t cases < <(sed -n -E 's/^ *\{"([a-z0-9_]+)", +[0-9].*/\1/p' dv/unit/obs/tb_obs.cpp)
  if [ ${#cases[@]} -eq 0 ]; then
    echo "FAIL no cases found in dv/unit/obs/tb_obs.cpp"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

if ! verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/obs/obs.f -f rtl/sva/obs_sva.f \
  --top-module vdl_obs --Mdir "$out/obj" -o tb_obs -MAKEFLAGS "$optimize" \
  dv/unit/obs/tb_obs.cpp >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# One process per case of tb_obs, at most $jobs at a time
rm -f "$out"/case_*.log "$out"/case_*.status
if [ ${#cases[@]} -gt 0 ]; then
  printf '%s\n' "${cases[@]}" | xargs -n 1 -P "$jobs" bash -c \
    'CASE=$1 "'"$out"'/obj/tb_obs" +verilator+rand+reset+2 +verilator+seed+7 >"'"$out"'/case_$1.log" 2>&1; echo $? >"'"$out"'/case_$1.status"' _
fi
passed=0
failed=0
for name in "${cases[@]}"; do
  log=$out/case_$name.log
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$log"
  if grep -q -E '^1 passed, 0 failed$' "$log" && [ "$(cat "$out/case_$name.status" 2>/dev/null)" = 0 ]; then
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
done

# TAP controller paths through Pause, Exit2 and the Capture exits, linked to the same model
if [ "$want_cover" = 1 ]; then
  if make -C "$out/obj" -f Vvdl_obs.mk -f "$PWD/dv/unit/link.mk" $optimize BENCH=tb_obs_cover \
    SOURCE="$PWD/dv/unit/obs/tb_obs_cover.cpp" MAIN=tb_obs tb_obs_cover >"$out/cover_build.log" 2>&1; then
    "$out/obj/tb_obs_cover" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/cover.log"
    cover_status=${PIPESTATUS[0]}
  else
    tail -n 30 "$out/cover_build.log"
  fi
  cover_summary=$(tail -n 1 "$out/cover.log" 2>/dev/null)
  if [ "${cover_status:-1}" != 0 ]; then
    echo "FAIL tap cases (exit ${cover_status:-1})"
    failed=$((failed + 1))
  elif [[ $cover_summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    echo "FAIL tap cases (no result line)"
    failed=$((failed + 1))
  fi
fi

# OpenOCD shifts a snapshot out through the remote_bitbang server
if [ "$want_openocd" = 1 ]; then
  bitbang_ok=0
  if command -v openocd >/dev/null &&
    make -C "$out/obj" -f Vvdl_obs.mk -f "$PWD/dv/unit/link.mk" $optimize BENCH=tb_obs_bitbang \
      SOURCE="$PWD/dv/unit/obs/tb_obs_bitbang.cpp" MAIN=tb_obs tb_obs_bitbang >"$out/bitbang_build.log" 2>&1; then
    rm -f "$out/port"
    "$out/obj/tb_obs_bitbang" "$out/port" >"$out/server.log" 2>&1 &
    server=$!
    for _ in $(seq 100); do
      [ -s "$out/port" ] && break
      sleep 0.1
    done
    if [ -s "$out/port" ] && VDL_BITBANG_PORT=$(cat "$out/port") timeout 300 \
      openocd -f dv/unit/obs/bitbang.cfg >"$out/openocd.log" 2>&1; then
      wait "$server"
      server_status=$?
      got=$(grep -m 1 "^SNAPSHOT" "$out/openocd.log")
      want=$(grep -m 1 "^SNAPSHOT" "$out/server.log")
      if [ "$server_status" = 0 ] && [ -n "$want" ] && [ "$(echo $got)" = "$(echo $want)" ]; then
        bitbang_ok=1
      fi
    else
      kill "$server" 2>/dev/null
    fi
  fi
  if [ "$bitbang_ok" -eq 1 ]; then
    echo "PASS openocd_snapshot"
    passed=$((passed + 1))
  else
    echo "FAIL openocd_snapshot"
    failed=$((failed + 1))
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
