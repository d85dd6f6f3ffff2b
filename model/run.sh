#!/bin/bash
# Build and check the Murphi models. With "variants", check instead that
# each disabled design rule gives a counterexample.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=$(realpath -m "${BUILD:-build}")/model
mkdir -p "$out"

command -v rumur > /dev/null || {
  echo "rumur is not installed (Debian package rumur)"
  exit 1
}

# build NAME MODEL THREADS [CONST=VALUE ...]
build() {
  local name=$1 model=$2 threads=$3
  shift 3
  cp "$root/model/$model" "$out/$name.m"
  local setting
  for setting in "$@"; do
    sed -E -i "s/^(\s*${setting%%=*}:\s*)[^;]+;/\1${setting#*=};/" "$out/$name.m"
    grep -Eq "^\s*${setting%%=*}:\s*${setting#*=};" "$out/$name.m" || {
      echo "$name: no constant ${setting%%=*} in $model"
      return 1
    }
  done
  rumur --quiet --deadlock-detection stuck --pack-state off --threads "$threads" \
    --output "$out/$name.c" "$out/$name.m" > "$out/$name.build.log" 2>&1 &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$out/$name.build.log" 2>&1 || {
      echo "$name: build failed, see $out/$name.build.log"
      return 1
    }
}

# Verifier exit status is zero only when no error was found.
check() {
  "$out/$1" > "$out/$1.log" 2>&1
}

states() {
  sed -nE 's/^\s*([0-9]+) states,.*/\1/p' "$out/$1.log" | tail -1
}

failure() {
  grep -E -m1 '(failed|violated|deadlock)' "$out/$1.log" | sed -E 's/^\s+//'
}

# run_group MODEL NAME:THREADS:SETTINGS... (settings joined by commas)
# Runs the named builds of MODEL in parallel and reports them as one model.
status=0
run_group() {
  local model=$1
  shift
  local names=() spec name threads settings
  local builds=() failed=0
  for spec in "$@"; do
    IFS=: read -r name threads settings <<< "$spec"
    IFS=, read -r -a list <<< "$settings"
    build "$name" "$model" "$threads" "${list[@]}" &
    builds+=($!)
    names+=("$name")
  done
  for i in "${builds[@]}"; do
    wait "$i" || failed=1
  done
  if [ $failed -ne 0 ]; then
    status=1
    return
  fi

  local start end pids=() results=() i total=0 count
  start=$(date +%s.%N)
  for name in "${names[@]}"; do
    check "$name" &
    pids+=($!)
  done
  for i in "${!pids[@]}"; do
    if wait "${pids[$i]}"; then results[$i]=0; else results[$i]=1; fi
  done
  end=$(date +%s.%N)

  for i in "${!names[@]}"; do
    name=${names[$i]}
    count=$(states "$name")
    total=$((total + ${count:-0}))
    if [ "$mode" = variants ]; then
      if [ "${results[$i]}" -eq 0 ]; then
        echo "  $name: no counterexample found"
        status=1
      else
        echo "  $name: $(failure "$name")"
      fi
    elif [ "${results[$i]}" -ne 0 ]; then
      echo "  $name: $(failure "$name"), trace in $out/$name.log"
      status=1
    elif [ ${#names[@]} -gt 1 ]; then
      printf '  %-22s %12d states\n' "$name" "$(states "$name")"
    fi
  done
  local label=$model
  [ ${#names[@]} -eq 1 ] && label=${names[0]}
  printf "%-16s %12d states %8.1f s\n" "$label" "$total" "$(awk "BEGIN { print $end - $start }")"
}

mode=${1:-design}
case $mode in
  design)
    # One run per start choice of the message model. Each runs alone on one thread, so that
    # its time is comparable with the five-minute limit.
    run_group msg.m msg_dup_ack:1:FirstRun=1,LastRun=1
    run_group msg.m msg_bitmap:1:FirstRun=2,LastRun=2
    run_group msg.m msg_timeout:1:FirstRun=3,LastRun=3
    run_group msg.m msg_retry_limit:1:FirstRun=4,LastRun=4
    run_group ctx_pipe.m ctx_pipe:1:
    run_group reset.m reset:1:
    ;;
  variants)
    run_group msg.m \
      msg_no_read_mask:2:ReadMask=false,FirstRun=3,LastRun=3 \
      msg_no_cumulative:2:KeepCumulative=false,FirstRun=1,LastRun=1 \
      msg_no_straddle_fix:2:StraddleFix=false,FirstRun=3,LastRun=3 \
      msg_no_probe:2:ProbeUna=false,FirstRun=1,LastRun=1 \
      msg_old_msn:2:MsnCountsPassed=false,FirstRun=3,LastRun=3
    run_group ctx_pipe.m \
      ctx_no_wait:2:WaitOneCycle=false \
      ctx_free_in_modify:2:FreeAfterWriteBack=false \
      ctx_no_zero_fill:2:ZeroOnAllocate=false
    run_group reset.m \
      reset_drain_payload:1:DrainWaitsForPayload=false \
      reset_drain_response:1:DrainWaitsForResponse=false \
      reset_drain_line:1:DrainWaitsForLine=false \
      reset_stale_fetch:1:DropStaleSendFetch=false \
      reset_stale_rwqe:1:DropStaleReceiveRead=false \
      reset_parked_send:1:DropParkedSends=false \
      reset_old_completion:1:DropOldCompletions=false \
      reset_stale_error:1:DropStaleErrors=false \
      reset_queued_report:1:DropQueuedReports=false \
      reset_report_in_reset:1:ResetIgnoresReports=false \
      reset_report_late:1:ResetWaitsForReports=false \
      reset_stale_line_error:1:RetryStaleLineError=false
    ;;
  *)
    echo "usage: $0 [design|variants]"
    exit 2
    ;;
esac
exit $status
