#!/usr/bin/env bash
# Gate-level runs of the synthesized vdl_top with poppy
# usage: gls.sh build NETLIST | test NAME | reset NETLIST
set -u -o pipefail
build=${BUILD:-build}/gls
poppy=${POPPY:-poppy}
jobs=${GLS_JOBS:-2}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
cell_models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v")
ram_models=(syn/models/*.v)
mkdir -p "$build"

# A cap on address space, and a floor on the machine's free memory below which the run is
# stopped, so that a netlist too large for the machine fails here and not in others' jobs
ulimit -v $((${GLS_MEMORY_GB:-20} * 1024 * 1024))
floor_kb=$((${GLS_FLOOR_GB:-2} * 1024 * 1024))
guarded() {
  setsid "$@" &
  local pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if [ "$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)" -lt "$floor_kb" ]; then
      kill -- -"$pid"
      wait "$pid"
      echo "stopped: the machine had less than ${GLS_FLOOR_GB:-2} GB of memory left"
      return 1
    fi
    sleep 2
  done
  wait "$pid"
}

# Wall time, processor time and peak memory of one guarded step, from GNU time. A step that
# was stopped before time could write its line gets its wall time from the shell alone.
timed() {
  local label=$1
  shift
  local figures=$build/$label.time
  rm -f "$figures"
  start=$SECONDS
  guarded /usr/bin/time -o "$figures" -f 'figures %e %U %S %M' "$@"
  local code=$?
  local line
  line=$(grep '^figures ' "$figures" 2>/dev/null | tail -n 1)
  if [ -n "$line" ]; then
    times_text=$(awk '{ printf "wall %.0f s, cpu %.0f s, peak %.1f GB", $2, $3 + $4, $5 / 1048576 }' <<<"$line")
  else
    times_text="wall $((SECONDS - start)) s, cpu not measured"
  fi
  return $code
}

# One line per step in results.txt, which make gls reads
record() {
  echo "$1 $2 $3" >>"$build/results.txt"
  echo "$1 $2 $3"
}

case $1 in
  build)
    netlist=$2
    # Side a is the netlist, renamed so that side b can stay RTL in the same build
    sed 's/^module vdl_top\b/module vdl_top_gates/' "$netlist" >"$build/vdl_top_gates.v"
    grep -q '^module vdl_top_gates' "$build/vdl_top_gates.v" || {
      record build failed "(no module vdl_top in $netlist)"
      exit 1
    }
    sed 's/^  vdl_top u_a (/  vdl_top_gates u_a (/' dv/tb/vdl_tb_top.sv >"$build/vdl_tb_top.sv"
    grep -q 'vdl_top_gates u_a' "$build/vdl_tb_top.sv" || {
      record build failed "(no instance u_a in dv/tb/vdl_tb_top.sv)"
      exit 1
    }
    harness=()
    for source in dv/tb/tb_*.cpp dv/model/*.cpp; do
      [ "$source" = dv/tb/tb_no_rtl.cpp ] || harness+=("$PWD/$source")
    done
    rm -rf "$build/tb"
    timed build "$poppy" verilate --cc --exe --build -j "$jobs" --top-module vdl_tb_top \
      -f rtl/vdl.f -Irtl/include "${cell_models[@]}" "${ram_models[@]}" "$build/vdl_top_gates.v" \
      "$build/vdl_tb_top.sv" --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      --Mdir "$build/tb" -o vdl_tb -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
      -CFLAGS "-std=c++17 -O2 -I$PWD/dv/tb -I$PWD/dv/model -I$PWD/sw/include" \
      "${harness[@]}" -LDFLAGS -lz >"$build/tb.log" 2>&1
    code=$?
    echo "$times_text, exit $code" >>"$build/tb.log"
    if [ $code -ne 0 ] || [ ! -x "$build/tb/vdl_tb" ]; then
      tail -n 20 "$build/tb.log"
      record build failed "$times_text"
      exit 1
    fi
    record build passed "$times_text"
    ;;
  test)
    name=$2
    mkdir -p "$build/tests"
    log=$build/tests/$name.log
    rm -f "$log"
    # Seed and arguments from the test list
    line=$(awk -v name="$name" '$1 == name' dv/tests/tests.txt | head -n 1)
    if [ -z "$line" ]; then
      record "$name" failed "(not in dv/tests/tests.txt)"
      exit 1
    fi
    read -r _ seed arguments <<<"$line"
    # shellcheck disable=SC2086 # the arguments are words of the test list
    timed "test_$name" timeout "${GLS_TIMEOUT:-7200}" "$build/tb/vdl_tb" --name="$name" --seed="$seed" \
      --out="$build/tests" $arguments +verilator+seed+"$seed" >"$log" 2>&1
    code=$?
    cycles=$(sed -n 's/^frames .*, cycles \([0-9]*\)$/\1/p' "$log" | tail -n 1)
    echo "$times_text, exit $code" >>"$log"
    tail -n 3 "$log"
    text="seed $seed, ${cycles:-no} cycles, $times_text"
    if [ $code -eq 0 ] && grep -q "^PASS $name" "$log" && ! grep -q "^FAIL $name" "$log"; then
      record "$name" passed "$text"
    else
      record "$name" failed "$text, exit $code"
      exit 1
    fi
    ;;
  reset)
    netlist=$2
    timed reset "$poppy" sim -nospecify "${cell_models[@]}" "${ram_models[@]}" "$netlist" \
      syn/gls/vdl_reset_check.sv --top vdl_reset_check >"$build/reset.log" 2>&1
    code=$?
    echo "$times_text, exit $code" >>"$build/reset.log"
    grep -v -i 'warning' "$build/reset.log" | tail -n 25
    # Only the bench's closing line counts, so a run that stopped early fails
    if [ $code -eq 0 ] && grep -q 'outputs low in reset and control outputs known for' "$build/reset.log"; then
      record reset passed "$times_text"
    else
      record reset failed "$times_text, exit $code"
      exit 1
    fi
    ;;
  *)
    echo "gls.sh: unknown step $1"
    exit 2
    ;;
esac
