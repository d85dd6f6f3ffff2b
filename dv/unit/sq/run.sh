#!/usr/bin/env bash
# Build and run the vdl_sq unit tests from the repository root (test names as arguments run those alone)
set -u

out=$(realpath -m "${BUILD:-build}")/sq
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(-f dv/unit/coverage.vc dv/unit/coverage_trees.vlt)
root=$PWD
sva=()
[ -f rtl/sva/sq_sva.f ] && sva=(-f rtl/sva/sq_sva.f)

# The runs are short next to the build, so the model is compiled at -O1, which takes a third
# of the time of -O2, and the code that runs once at -O0
optimize=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
verilate=(verilator --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique
  -Wno-fatal -Irtl/include -f rtl/common.f -MAKEFLAGS "${optimize[*]}")

# name | testbench | arguments, longest first
tests=(
  "go_back_una|tb_sq|+test=go_back_una"
  "share_mtus|tb_sq_share|+test=share_mtus"
  "share_mtus_alone|tb_sq_share|+test=share_mtus_alone"
  "share_1024|tb_sq_share|+test=share_1024"
  "share_small_mtu_slow|tb_sq_share|+test=share_small_mtu_slow"
  "share_small_mtu|tb_sq_share|+test=share_small_mtu"
  "share_pair|tb_sq_share|+test=share_pair"
  "share_three|tb_sq_share|+test=share_three"
  "share_away_single|tb_sq_share|+test=share_away_single"
  "responses_busy|tb_sq|+test=responses_busy"
  "error_flush_deep|tb_sq|+test=error_flush_deep"
  "error_held_response|tb_sq|+test=error_held_response"
  "error_held_write|tb_sq|+test=error_held_write"
  "setup_held_fetch|tb_sq|+test=setup_held_fetch"
  "rewrite_responses|tb_sq|+test=rewrite_responses"
  "responses|tb_sq|+test=responses"
  "responses_error|tb_sq|+test=responses_error"
  "window|tb_sq|+test=window"
  "read_window|tb_sq|+test=read_window"
  "rewrite|tb_sq|+test=rewrite"
  "retx_refresh|tb_sq|+test=retx_refresh"
  "retx_covered|tb_sq|+test=retx_covered"
  "go_back_qps|tb_sq|+test=go_back_qps"
  "read|tb_sq|+test=read"
  "retransmit|tb_sq|+test=retransmit"
  "go_back_remark|tb_sq|+test=go_back_remark"
  "go_back_ack|tb_sq|+test=go_back_ack"
  "go_back|tb_sq|+test=go_back"
  "rate|tb_sq|+test=rate"
  "many_qps|tb_sq|+test=many_qps"
  "backpressure|tb_sq|+test=backpressure"
  "reset|tb_sq|+test=reset"
  "error_flush|tb_sq|+test=error_flush"
  "error_gap_1|tb_sq|+test=error_gap_1"
  "error_gap_2|tb_sq|+test=error_gap_2"
  "error_gap_3|tb_sq|+test=error_gap_3"
  "error_gap_4|tb_sq|+test=error_gap_4"
  "error_gap_5|tb_sq|+test=error_gap_5"
  "error_gap_6|tb_sq|+test=error_gap_6"
  "error_gap_7|tb_sq|+test=error_gap_7"
  "error_gap_8|tb_sq|+test=error_gap_8"
  "protection|tb_sq|+test=protection"
  "ring_wrap|tb_sq|+test=ring_wrap"
  "mtu4|tb_sq|+test=mtu4"
  "mtu3|tb_sq|+test=mtu3"
  "mtu2|tb_sq|+test=mtu2"
  "mtu1|tb_sq|+test=mtu1"
  "mtu0|tb_sq|+test=mtu0"
  "one_qp|tb_sq|+test=one_qp"
  "fetch_deep|tb_sq_fetch|+test=fetch_deep"
  "fetch_mixed|tb_sq_fetch|+test=fetch_mixed"
  "fetch_setup|tb_sq_fetch|+test=fetch_setup"
  "rdreset|tb_sq_rdreset|"
  "reset_ring|tb_sq_ring|+test=reset_ring"
  "stale_prep|tb_sq_stale|+test=stale_prep"
  "stale_sink|tb_sq_stale|+test=stale_sink"
  "stale_job|tb_sq_stale|+test=stale_job"
  "reset_post|tb_sq_stale|+test=reset_post"
  "reset_first_post|tb_sq_stale|+test=reset_first_post"
  "reset_ring_error|tb_sq_ring|+test=reset_ring_error"
  "reset_ring_late_error|tb_sq_ring|+test=reset_ring_late_error"
  "rdnak_past_end|tb_sq_rdnak|+test=past_end"
  "rdnak_rewrite|tb_sq_rdnak|+test=rewrite"
  "rdnak_axi|tb_sq_rdnak|+test=axi"
  "rdgen_reopen|tb_sq_rdgen|+test=reopen"
  "rdgen_rewrite|tb_sq_rdgen|+test=rewrite"
  "rderr|tb_sq_rderr|"
  "cmplq|tb_sq_cmplq|"
)

# Named tests only
if [ $# -gt 0 ]; then
  chosen=()
  for name in "$@"; do
    found=0
    for entry in "${tests[@]}"; do
      if [ "${entry%%|*}" = "$name" ]; then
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
needed=" $(for entry in "${tests[@]}"; do IFS='|' read -r _ bench _ <<<"$entry"; echo "$bench"; done | sort -u | tr '\n' ' ')"
wants() { [[ $needed == *" $1 "* ]]; }

# Every vdl_sq testbench links one model, and the vdl_sq_cmpl ones another. The first
# testbench of each is built with its model, the others are linked to it afterwards.
link() {
  local obj=$1 prefix=$2 main=$3 bench=$4
  shift 4
  make -C "$obj" -f "$prefix.mk" -f "$root/dv/unit/link.mk" "${optimize[@]}" BENCH="$bench" \
    SOURCE="$root/dv/unit/sq/$bench.cpp" MAIN="$main" "$@" "$bench"
}

build_sq() {
  local benches=() main=""
  for bench in tb_sq tb_sq_rdreset tb_sq_ring tb_sq_stale tb_sq_rdnak tb_sq_rdgen tb_sq_share; do
    wants "$bench" && benches+=("$bench")
  done
  [ ${#benches[@]} -eq 0 ] && return 0
  main=${benches[0]}
  rm -rf "$out/obj" "$out/sched_obj"
  if wants tb_sq_share; then
    verilator --cc --build -j "$jobs" --assert --x-assign unique --x-initial unique \
      --prefix Vsched -Wno-fatal -Irtl/include -f rtl/common.f -f rtl/sched/sched.f \
      -f rtl/sva/sched_sva.f --top-module vdl_sched --Mdir "$out/sched_obj" \
      -MAKEFLAGS "${optimize[*]}" || return 1
  fi
  local share_flags=()
  if [ "$main" = tb_sq_share ]; then
    share_flags=(-CFLAGS "-I$out/sched_obj" -LDFLAGS "$out/sched_obj/libVsched.a")
  fi
  "${verilate[@]}" --prefix Vdut "${coverage[@]}" -f rtl/sq/sq.f "${sva[@]}" \
    --top-module vdl_sq --Mdir "$out/obj" -o "$main" "${share_flags[@]}" \
    "dv/unit/sq/$main.cpp" || return 1
  for bench in "${benches[@]:1}"; do
    if [ "$bench" = tb_sq_share ]; then
      link "$out/obj" Vdut "$main" "$bench" BENCH_CPPFLAGS="-I$out/sched_obj" \
        BENCH_LIBS="$out/sched_obj/libVsched.a" || return 1
    else
      link "$out/obj" Vdut "$main" "$bench" || return 1
    fi
  done
}

build_cmpl() {
  local benches=() main=""
  for bench in tb_sq_rderr tb_sq_cmplq; do
    wants "$bench" && benches+=("$bench")
  done
  [ ${#benches[@]} -eq 0 ] && return 0
  main=${benches[0]}
  rm -rf "$out/cmpl_obj"
  "${verilate[@]}" --prefix Vcmpl "${coverage[@]}" -Irtl/sq rtl/sq/vdl_sq_cmpl.v \
    rtl/sva/vdl_sq_cmpl_sva.sv --top-module vdl_sq_cmpl --Mdir "$out/cmpl_obj" -o "$main" \
    "dv/unit/sq/$main.cpp" || return 1
  for bench in "${benches[@]:1}"; do
    link "$out/cmpl_obj" Vcmpl "$main" "$bench" || return 1
  done
}

# WQE fetch alone, against a DMA model with host latency up to 1,000 cycles
build_fetch() {
  wants tb_sq_fetch || return 0
  rm -rf "$out/fetch_obj"
  "${verilate[@]}" --prefix Vfetch rtl/sq/vdl_sq_marks.v rtl/sq/vdl_sq_fetch.v --top-module vdl_sq_fetch \
    --Mdir "$out/fetch_obj" -o tb_sq_fetch dv/unit/sq/tb_sq_fetch.cpp
}

# Models one after the other, each with every job
broken=()
build_fetch >"$out/fetch_build.log" 2>&1 || broken+=(fetch_build.log)
build_cmpl >"$out/cmpl_build.log" 2>&1 || broken+=(cmpl_build.log)
build_sq >"$out/build.log" 2>&1 || broken+=(build.log)
if [ ${#broken[@]} -gt 0 ]; then
  for log in "${broken[@]}"; do tail -n 20 "$out/$log"; done
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# At most $jobs tests at a time
binary() {
  case $1 in
    tb_sq_rderr | tb_sq_cmplq) echo "$out/cmpl_obj/$1" ;;
    tb_sq_fetch) echo "$out/fetch_obj/$1" ;;
    *) echo "$out/obj/$1" ;;
  esac
}
rm -f "$out"/*.status
for entry in "${tests[@]}"; do
  IFS='|' read -r name bench args <<<"$entry"
  echo "$name $(binary "$bench") $args"
done | xargs -d '\n' -n 1 -P "$jobs" bash -c \
  'set -- $1; name=$1; shift; "$@" +verilator+rand+reset+2 +verilator+seed+5 >"'"$out"'/$name.log" 2>&1; echo $? >"'"$out"'/$name.status"' _

# Results in list order. A case listed in dv/tests/known_issues.txt (name, "pattern", reason) is a
# known issue only when it ends with its own FAIL line, every mismatch it counted was printed (at
# most 12 are) and every one matches the pattern. Any other failure of it, or a pass, fails the run.
row_form='^([^[:space:]]+)[[:space:]]+"([^"]+)"[[:space:]]+(.+)$'
declare -A known known_pattern
while IFS= read -r row; do
  [[ $row =~ $row_form ]] || continue
  known[${BASH_REMATCH[1]}]=${BASH_REMATCH[3]}
  known_pattern[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
done <dv/tests/known_issues.txt
known_failure() {
  local name=$1 log=$2 verdict count printed
  verdict=$(grep -m 1 -E "^FAIL $name \([0-9]+ mismatches\)$" "$log") || return 1
  count=$(sed -E 's/.*\(([0-9]+) mismatches\)$/\1/' <<<"$verdict")
  printed=$(grep -c '^  mismatch at ' "$log")
  [ "$count" -gt 0 ] && [ "$count" = "$printed" ] || return 1
  ! grep '^  mismatch at ' "$log" | grep -q -v -E -- "${known_pattern[$name]}"
}

passed=0
failed=0
for entry in "${tests[@]}"; do
  name=${entry%%|*}
  log=$out/$name.log
  if [ "$(cat "$out/$name.status" 2>/dev/null)" = 0 ]; then
    if [ -n "${known[$name]+x}" ]; then
      failed=$((failed + 1))
      echo "FAIL $name passes, so its line in dv/tests/known_issues.txt must go"
    else
      passed=$((passed + 1))
    fi
  elif [ -n "${known[$name]+x}" ] && known_failure "$name" "$log"; then
    echo "KNOWN $name: ${known[$name]}"
  elif [ -n "${known[$name]+x}" ]; then
    failed=$((failed + 1))
    echo "FAIL $name is listed as a known issue, but not for this failure"
  else
    failed=$((failed + 1))
  fi
  tail -n 14 "$log"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
