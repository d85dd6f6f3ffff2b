#!/usr/bin/env bash
# Gate-level runs of the synthesized vdl_top with poppy
# usage: gls.sh build NETLIST | test NAME SEED ARGS.. | reset NETLIST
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

case $1 in
  build)
    netlist=$2
    # Side a is the netlist, renamed so that side b can stay RTL in the same build
    sed 's/^module vdl_top\b/module vdl_top_gates/' "$netlist" >"$build/vdl_top_gates.v"
    grep -q '^module vdl_top_gates' "$build/vdl_top_gates.v" || { echo "no module vdl_top in $netlist"; exit 1; }
    sed 's/^  vdl_top u_a (/  vdl_top_gates u_a (/' dv/tb/vdl_tb_top.sv >"$build/vdl_tb_top.sv"
    grep -q 'vdl_top_gates u_a' "$build/vdl_tb_top.sv" || { echo "no instance u_a in dv/tb/vdl_tb_top.sv"; exit 1; }
    harness=()
    for source in dv/tb/tb_*.cpp dv/model/*.cpp; do
      [ "$source" = dv/tb/tb_no_rtl.cpp ] || harness+=("$PWD/$source")
    done
    rm -rf "$build/tb"
    start=$SECONDS
    guarded "$poppy" verilate --cc --exe --build -j "$jobs" --top-module vdl_tb_top \
      -f rtl/vdl.f -Irtl/include "${cell_models[@]}" "${ram_models[@]}" "$build/vdl_top_gates.v" \
      "$build/vdl_tb_top.sv" --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      --Mdir "$build/tb" -o vdl_tb -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
      -CFLAGS "-std=c++17 -O2 -I$PWD/dv/tb -I$PWD/dv/model -I$PWD/sw/include" \
      "${harness[@]}" -LDFLAGS -lz >"$build/tb.log" 2>&1 || { tail -n 20 "$build/tb.log"; exit 1; }
    echo "testbench built in $((SECONDS - start)) s" | tee -a "$build/tb.log"
    ;;
  test)
    [ $# -ge 3 ] || { echo "gls.sh: no such test in dv/tests/tests.txt"; exit 1; }
    name=$2 seed=$3
    shift 3
    mkdir -p "$build/tests"
    start=$SECONDS
    guarded timeout "${GLS_TIMEOUT:-7200}" "$build/tb/vdl_tb" --name="$name" --seed="$seed" --out="$build/tests" \
      "$@" +verilator+seed+"$seed" >"$build/tests/$name.log" 2>&1
    code=$?
    echo "time $((SECONDS - start)) s, exit $code" >>"$build/tests/$name.log"
    tail -n 3 "$build/tests/$name.log"
    [ $code -eq 0 ] && grep -q "^PASS $name" "$build/tests/$name.log" && ! grep -q "^FAIL $name" "$build/tests/$name.log"
    ;;
  reset)
    netlist=$2
    start=$SECONDS
    guarded "$poppy" sim -nospecify "${cell_models[@]}" "${ram_models[@]}" "$netlist" syn/gls/vdl_reset_check.sv \
      --top vdl_reset_check >"$build/reset.log" 2>&1
    code=$?
    echo "time $((SECONDS - start)) s, exit $code" >>"$build/reset.log"
    grep -v -i 'warning' "$build/reset.log" | tail -n 25
    exit $code
    ;;
  *)
    echo "gls.sh: unknown step $1"
    exit 2
    ;;
esac
