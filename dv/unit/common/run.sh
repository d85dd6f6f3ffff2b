#!/usr/bin/env bash
# Build and run the common-library unit tests from the repository root
set -u

out=$(realpath -m "${BUILD:-build}")/common
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc)

# The models are small, so the C++ is compiled without optimization to keep builds short
flags=(--cc --exe --assert --x-assign unique --x-initial unique --prefix Vdut -Wno-fatal
  "${coverage[@]}"
  -f rtl/common.f -f rtl/sva/common_sva.f
  -CFLAGS "-O0 -I$PWD/dv/unit/common" -LDFLAGS -lz)
make_flags=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
jobs=${JOBS:-$(nproc)}

# name | top | testbench | parameters | testbench defines
tests=(
  "fifo_d2|vdl_fifo|tb_fifo.cpp|-GWIDTH=16 -GDEPTH=2 -GADDR_W=1|-DDEPTH=2"
  "fifo_d8|vdl_fifo|tb_fifo.cpp|-GWIDTH=16 -GDEPTH=8 -GADDR_W=3|-DDEPTH=8"
  "fifo_ram_d4|vdl_fifo_ram|tb_fifo.cpp|-GWIDTH=16 -GDEPTH=4 -GADDR_W=2|-DDEPTH=4 -DRAM_FIFO"
  "fifo_ram_d32|vdl_fifo_ram|tb_fifo.cpp|-GWIDTH=16 -GDEPTH=32 -GADDR_W=5|-DDEPTH=32 -DRAM_FIFO"
  "skid|vdl_skid|tb_fifo.cpp|-GWIDTH=16|-DDEPTH=2 -DSKID"
  "fifo_mark_d2|vdl_fifo_mark|tb_fifo_mark.cpp|-GWIDTH=16 -GQPN_W=3 -GDEPTH=2 -GADDR_W=1|-DDEPTH=2"
  "fifo_mark_d8|vdl_fifo_mark|tb_fifo_mark.cpp|-GWIDTH=16 -GQPN_W=3 -GDEPTH=8 -GADDR_W=3|-DDEPTH=8"
  "ram_1r1w|vdl_ram_1r1w|tb_ram.cpp|-GWIDTH=40 -GDEPTH=64 -GADDR_W=6|-DWIDTH=40 -DDEPTH=64"
  "ram_1p|vdl_ram_1p|tb_ram.cpp|-GWIDTH=40 -GDEPTH=64 -GADDR_W=6|-DWIDTH=40 -DDEPTH=64 -DONE_PORT"
  "sync_2|vdl_sync|tb_sync.cpp|-GWIDTH=4 -GSTAGES=2|-DWIDTH=4 -DSTAGES=2"
  "sync_3|vdl_sync|tb_sync.cpp|-GWIDTH=4 -GSTAGES=3|-DWIDTH=4 -DSTAGES=3"
  "rst_sync|vdl_rst_sync|tb_sync.cpp||-DRESET_SYNC"
  "crc32_64|vdl_crc32_64|tb_crc32_64.cpp||"
  "rr_arb_5|vdl_rr_arb|tb_arb.cpp|-GN=5|-DVEC_N=5 -DARBITER"
  "rr_arb_8|vdl_rr_arb|tb_arb.cpp|-GN=8|-DVEC_N=8 -DARBITER"
  "find_next_5|vdl_find_next|tb_arb.cpp|-GN=5 -GIDX_W=3|-DVEC_N=5 -DVEC_IDX_W=3 -DFIND_NEXT"
  "find_next_8|vdl_find_next|tb_arb.cpp|-GN=8 -GIDX_W=3|-DVEC_N=8 -DVEC_IDX_W=3 -DFIND_NEXT"
  "find_next_13|vdl_find_next|tb_arb.cpp|-GN=13 -GIDX_W=4|-DVEC_N=13 -DVEC_IDX_W=4 -DFIND_NEXT"
  "find_next_1024|vdl_find_next|tb_arb.cpp|-GN=1024 -GIDX_W=10|-DVEC_N=1024 -DVEC_IDX_W=10 -DFIND_NEXT"
  "pri_enc_1|vdl_pri_enc|tb_arb.cpp|-GN=1 -GIDX_W=1|-DVEC_N=1 -DVEC_IDX_W=1"
  "pri_enc_8|vdl_pri_enc|tb_arb.cpp|-GN=8 -GIDX_W=3|-DVEC_N=8 -DVEC_IDX_W=3"
  "pri_enc_13|vdl_pri_enc|tb_arb.cpp|-GN=13 -GIDX_W=4|-DVEC_N=13 -DVEC_IDX_W=4"
  "pri_enc_1024|vdl_pri_enc|tb_arb.cpp|-GN=1024 -GIDX_W=10|-DVEC_N=1024 -DVEC_IDX_W=10"
  "ram_macro|tb_ram_macro|tb_ram_macro.cpp|dv/unit/common/tb_ram_macro.v +define+VDL_RAM_MACROS -y syn/models|"
)

# Every model links the same Verilator runtime, coverage included, so it is compiled once and
# copied in. The copies are newer than the generated makefile, so make takes them as built.
build() {
  local name=$1 top=$2 bench=$3 params=$4 defines=$5
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  {
    # shellcheck disable=SC2086
    verilator "${flags[@]}" --top-module "$top" $params --Mdir "$dir" -o "tb_$name" \
      -CFLAGS "$defines -DTEST_NAME=$name" "dv/unit/common/$bench" &&
      if [ -f "$out/runtime/verilated.o" ]; then
        cp "$out"/runtime/verilated*.o "$dir/"
      fi &&
      make -s -C "$dir" -f Vdut.mk "${make_flags[@]}"
  } >"$dir/build.log" 2>&1
}

# The first model builds the runtime
rm -rf "$out/runtime"
IFS='|' read -r name top bench params defines <<<"${tests[0]}"
if build "$name" "$top" "$bench" "$params" "$defines"; then
  mkdir -p "$out/runtime"
  cp "$out/$name"/verilated*.o "$out/runtime/"
fi

# The rest build in parallel
running=0
for entry in "${tests[@]:1}"; do
  IFS='|' read -r name top bench params defines <<<"$entry"
  build "$name" "$top" "$bench" "$params" "$defines" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Run from a random initial state
passed=0
failed=0
for entry in "${tests[@]}"; do
  IFS='|' read -r name _ <<<"$entry"
  binary=$out/$name/tb_$name
  if [ ! -x "$binary" ]; then
    echo "FAIL $name (build, see $out/$name/build.log)"
    failed=$((failed + 1))
    continue
  fi
  if "$binary" +verilator+rand+reset+2 +verilator+seed+7 >"$out/$name/run.log" 2>&1; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 12 "$out/$name/run.log"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
