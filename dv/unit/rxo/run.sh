#!/usr/bin/env bash
# Build the vdl_rxo testbench and run its scenarios from the repository root (names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/rxo
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)

tests=(
  "write_one_qp 1"
  "write_imm 2"
  "reorder 3"
  "send_rnr 4"
  "send_owner 34"
  "read 5"
  "read_bad_sink 11"
  "read_late_sink 12"
  "read_no_job 15"
  "read_copies 30"
  "read_in_order 19"
  "read_held_miss 20"
  "read_past_end 21"
  "read_nak_epsn 22"
  "read_share 23"
  "hold_share 24"
  "hold_error 25"
  "hold_two 26"
  "hold_reset 27"
  "hold_three 29"
  "backpressure 6"
  "ready_after_valid 10"
  "records 9"
  "records_share 28"
  "error_flush 7"
  "error_late 13"
  "write_error 16"
  "write_error_slow 17"
  "write_error_reset 18"
  "ring_wrap 14"
  "reset 8"
  "reset_rwqe 31"
  "reset_record 32"
  "reset_keep_rq 33"
)

# Named tests only, rwqe for the receive WQE lookup
want_rwqe=1
if [ $# -gt 0 ]; then
  want_rwqe=0
  for name in "$@"; do [ "$name" = rwqe ] && want_rwqe=1; done
  chosen=()
  for name in "$@"; do
    found=0
    for entry in "${tests[@]}"; do
      if [ "${entry%% *}" = "$name" ]; then
        chosen+=("$entry")
        found=1
      fi
    done
    if [ "$found" = 0 ] && [ "$name" != rwqe ]; then
      echo "FAIL unknown test $name"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  tests=("${chosen[@]}")
fi

passed=0
failed=0
if [ ${#tests[@]} -gt 0 ]; then
  if ! verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
    -Wno-fatal "${coverage[@]}" --prefix Vdut --top-module vdl_rxo -Irtl/include \
    -f rtl/common.f -f rtl/rxo/rxo.f -f rtl/sva/common_sva.f -f rtl/sva/rxo_sva.f \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir "$out/obj" -o tb_rxo dv/unit/rxo/tb_rxo.cpp >"$out/build.log" 2>&1; then
    echo "FAIL build (see $out/build.log)"
    echo "0 passed, $((${#tests[@]} + want_rwqe)) failed"
    exit 1
  fi

  # Scenarios side by side, reported in list order
  run_case() {
    "$out/obj/tb_rxo" "$1" "$2" +verilator+rand+reset+2 +verilator+seed+"$2" >"$out/$1.log" 2>&1
    echo $? >"$out/$1.status"
  }
  export -f run_case
  export out
  rm -f "$out"/*.status
  printf '%s\n' "${tests[@]}" | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_case "$@"' _

  for entry in "${tests[@]}"; do
    read -r name _ <<<"$entry"
    if [ "$(cat "$out/$name.status" 2>/dev/null)" = 0 ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    tail -n 4 "$out/$name.log"
  done
fi

# Receive WQE lookup alone, with fetches held up for one QP
if [ "$want_rwqe" = 1 ]; then
  rm -f "$out/rwqe.log"
  if verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique \
    -Wno-fatal "${coverage[@]}" --prefix Vrwqe --top-module vdl_rxo_rwqe -Irtl/include -Irtl/rxo \
    -f rtl/common.f rtl/rxo/vdl_rxo_rwqe.v rtl/sva/vdl_rxo_rwqe_sva.sv \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir "$out/rwqe" -o tb_rwqe dv/unit/rxo/tb_rwqe.cpp >"$out/rwqe_build.log" 2>&1; then
    "$out/rwqe/tb_rwqe" +verilator+rand+reset+2 +verilator+seed+5 >"$out/rwqe.log" 2>&1
    rwqe_status=$?
    grep -E "^(PASS|FAIL)|mismatch" "$out/rwqe.log"
  else
    echo "FAIL rwqe build (see $out/rwqe_build.log)"
  fi
  rwqe_summary=$(tail -n 1 "$out/rwqe.log" 2>/dev/null)
  if [ "${rwqe_status:-1}" != 0 ]; then
    echo "FAIL rwqe (exit ${rwqe_status:-1})"
    failed=$((failed + 1))
  elif [[ $rwqe_summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    failed=$((failed + 1))
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
