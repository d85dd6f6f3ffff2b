#!/usr/bin/env bash
# Build and run the vdl_obs unit testbench, then the OpenOCD session, from the repository root
set -u

out=build/obs
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)
rm -rf "$out/obj" "$out/bitbang" "$out/cover" "$out/cover.log"

if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/obs/obs.f -f rtl/sva/obs_sva.f \
  --top-module vdl_obs --Mdir "$out/obj" -o tb_obs -CFLAGS -O1 \
  dv/unit/obs/tb_obs.cpp >"$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$out/obj/tb_obs" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/run.log"
status=${PIPESTATUS[0]}
summary=$(tail -n 1 "$out/run.log")
if ! echo "$summary" | grep -q "^[0-9]* passed, [0-9]* failed$"; then
  summary="0 passed, 1 failed"
  status=1
fi
passed=${summary%% passed*}
failed=${summary#*passed, }
failed=${failed%% failed}

# TAP controller paths through Pause, Exit2 and the Capture exits
if verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
  -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/obs/obs.f -f rtl/sva/obs_sva.f \
  --top-module vdl_obs --Mdir "$out/cover" -o tb_obs_cover -CFLAGS -O1 \
  dv/unit/obs/tb_obs_cover.cpp >"$out/cover_build.log" 2>&1; then
  "$out/cover/tb_obs_cover" +verilator+rand+reset+2 +verilator+seed+7 | tee "$out/cover.log"
else
  tail -n 30 "$out/cover_build.log"
fi
cover_summary=$(tail -n 1 "$out/cover.log" 2>/dev/null)
if [[ $cover_summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
else
  echo "FAIL tap cases (no result line)"
  failed=$((failed + 1))
fi

# OpenOCD shifts a snapshot out through the remote_bitbang server
bitbang_ok=0
if command -v openocd >/dev/null &&
  verilator --cc --exe --build -j "${JOBS:-$(nproc)}" -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f \
    -f rtl/obs/obs.f \
    --top-module vdl_obs --Mdir "$out/bitbang" -o tb_obs_bitbang -CFLAGS -O1 \
    dv/unit/obs/tb_obs_bitbang.cpp >"$out/bitbang_build.log" 2>&1; then
  rm -f "$out/port"
  "$out/bitbang/tb_obs_bitbang" "$out/port" >"$out/server.log" 2>&1 &
  server=$!
  for _ in $(seq 100); do
    [ -s "$out/port" ] && break
    sleep 0.1
  done
  if [ -s "$out/port" ] && VDL_BITBANG_PORT=$(cat "$out/port") timeout 300 \
    openocd -f dv/unit/obs/bitbang.cfg >"$out/openocd.log" 2>&1; then
    wait "$server"
    got=$(grep -m 1 "^SNAPSHOT" "$out/openocd.log")
    want=$(grep -m 1 "^SNAPSHOT" "$out/server.log")
    if [ -n "$want" ] && [ "$(echo $got)" = "$(echo $want)" ]; then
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

echo "$passed passed, $failed failed"
[ "$status" -eq 0 ] && [ "$failed" -eq 0 ]
