#!/usr/bin/env bash
# Merged coverage of the unit testbenches and the top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."

out=build/coverage
jobs=${JOBS:-$(nproc)}

# Top-level tests run for coverage. The first fifteen reach every MTU, page size, link fault,
# AXI error and reset of the suite. Each later one was added for cover points that no test
# before it hit, taking the points per second of run time in turn, from the counts of a whole
# suite run. The last nine reach the READ source checks, READ response runs, the receive write
# error, the send-side rewrite, retransmission causes and full READ jobs. A test listed as a
# known issue still reaches its case, so its points count.
tests=(write_basic write_small write_sizes write_aligned mtu_2048 pages_mix psn_wrap
  backpressure_all latency_long receive_fence read_error core_reset link_faults send_basic
  live_peer_b
  modify_qp_states prot_rights_contiguous read_loss_first_bitmap core_reset_tap_doorbell
  prot_key_4k prot_below_2m tail_drop_timeout rnr_exceeded prot_above_contiguous prot_cross_4k
  prot_local_bounds prot_duplicate_invalid prot_pd_2m prot_invalid_4k prot_local_key
  prot_page_list_error ack_by_count counters_compare core_reset_tap_write retry_exceeded
  qperr_command_requester prot_region_rewrite qps_ring_wrap core_reset_tap_shift
  send_blocking_other_qp ack_by_time tap_snapshot_openocd qperr_remote_nak tap_reset_trst
  tap_reset_tms bitmap_round qps_kinds qps_many_acks qps_pool_exhaustion qps_target3_short
  read_source_past_end read_source_rewrite read_response_run_bitmap receive_write_error
  send_region_rewrite send_region_rewrite_loss retx_causes_bitmap read_jobs_full
  read_jobs_full_long)
status=0
rm -rf "$out"
mkdir -p "$out/unit"

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done

# Top-level tests, built through a compiler launcher that appends -O1 to the fast code and -O0
# to the slow code. The coverage counters make the generated code far larger than in the test
# build, and at -O2 its compile took over half an hour.
launcher=$PWD/$out/compile.sh
printf '%s\n' '#!/usr/bin/env bash' 'case " $* " in' \
  '  *__pch.h.slow*) exec "$@" -O0 ;;' '  *) exec "$@" -O1 ;;' 'esac' > "$launcher"
chmod +x "$launcher"
top=$out/top
top_start=$SECONDS
only=$(IFS='|' && echo "${tests[*]}")
OBJCACHE=$launcher COVERAGE=1 OUT=$top JOBS=$jobs ONLY="$only" bash dv/tests/run.sh > "$out/top.log" 2>&1 &
top_pid=$!

# Unit testbenches beside it, two jobs each at a lower priority, one data folder each
unit_one() {
  local unit=$1 start=$SECONDS
  local data=$PWD/$out/unit/$unit
  mkdir -p "$data"
  COVERAGE=1 JOBS=2 VDL_COVERAGE_DIR=$data nice -n 10 bash "dv/unit/$unit/run.sh" > "$out/unit_$unit.log" 2>&1
  echo "$((SECONDS - start))" > "$out/unit_$unit.time"
}
export -f unit_one
export out
units=()
for script in dv/unit/*/run.sh; do units+=("$(basename "$(dirname "$script")")"); done
printf '%s\n' "${units[@]}" | xargs -P "$(( (jobs + 1) / 2 ))" -I{} bash -c 'unit_one {}'
for unit in "${units[@]}"; do
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/unit_$unit.log" | tail -n 1)
  echo "unit $unit: ${result:-no result line} ($(cat "$out/unit_$unit.time" 2>/dev/null) s)"
  if ! compgen -G "$out/unit/$unit/*.dat" > /dev/null; then
    echo "unit $unit wrote no coverage data, see $out/unit_$unit.log"
    status=1
  fi
done

wait "$top_pid"
echo "top-level: $(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/top.log" | tail -n 1) ($((SECONDS - top_start)) s)"
grep -E '^(FAIL|KNOWN|cover points)' "$out/top.log"
if [ ! -f "$top/coverage.dat" ]; then
  echo "the top-level tests wrote no coverage data, see $out/top.log"
  status=1
fi

# Merge and report
if [ "$status" = 0 ]; then
  verilator_coverage --write "$out/coverage.dat" "$top/coverage.dat" "$out"/unit/*/*.dat ||
    status=1
fi
if [ "$status" = 0 ]; then
  python3 dv/coverage_report.py "$out/coverage.dat" --missed "$out/missed_branches.txt" \
    --cover-counts "$top/*.cover" ||
    status=1
fi

[ "$status" = 0 ] && echo "coverage report done" || echo "coverage report failed"
exit "$status"
