#!/usr/bin/env bash
# Build and run the vdl_sched unit tests from the repository root (test names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/sched
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)

tests=(fair fair_mixed fair_read fair_sizes few_sizes one_qp one_qp_small qp_1024 all_kinds read_deficit refund
  exact best_effort best_effort_only pacer ack_slots disable_reset share_zero_alone
  share_zero_minimum share_zero_beside share_zero_below share_zero_pair share_one_minimum
  share_one_best share_one_sizes share_small_pair share_small_third share_small_three
  share_small_best share_wide share_full away_left_rts away_no_backlog share_write_refill)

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

rm -rf "$out/obj"
sva=()
[ -f rtl/sva/sched_sva.f ] && sva=(-f rtl/sva/sched_sva.f)
if ! verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
  --prefix Vdut -Wno-fatal "${coverage[@]}" -Irtl/include -f rtl/common.f -f rtl/sched/sched.f \
  "${sva[@]}" dv/unit/sched/tb_sched.vlt \
  --top-module vdl_sched --Mdir "$out/obj" -o tb_sched -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  dv/unit/sched/tb_sched.cpp >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
running=()
finish() {
  local test=$1
  if wait "${pids[$test]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$out/$test.log"
}

# At most $jobs tests at a time, reported in list order
declare -A pids
for test in "${tests[@]}"; do
  if [ "${#running[@]}" -ge "$jobs" ]; then
    finish "${running[0]}"
    running=("${running[@]:1}")
  fi
  "$out/obj/tb_sched" +test="$test" +verilator+rand+reset+2 +verilator+seed+3 \
    >"$out/$test.log" 2>&1 &
  pids[$test]=$!
  running+=("$test")
done
for test in "${running[@]}"; do
  finish "$test"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
