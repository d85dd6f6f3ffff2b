#!/usr/bin/env bash
# Runs every formal check's concurrent assertions in poppy, once per seed given.
set -u

poppy=${POPPY:-poppy}
out=${BUILD:-build}/formal/sim
jobs=${FORMAL_SIM_JOBS:-1}
seeds=("$@")
[ ${#seeds[@]} -eq 0 ] && seeds=(1 2 3)

# name, file list, top, extra options
runs=(
  "fifo|formal/fifo/fifo_sim.f|fifo_tb|"
  "fifo_ram|formal/fifo/fifo_sim.f|fifo_tb|-G RAM=1 -G DEPTH=8 -G ADDR_W=3"
  "skid|formal/skid/skid_sim.f|skid_tb|"
  "ctx|formal/ctx/ctx_sim.f|ctx_tb|"
  "dma_read|formal/dma/dma_sim.f|dma_read_tb|"
  "dma_write|formal/dma/dma_sim.f|dma_write_tb|"
  "rxp_buf|formal/rxp_buf/rxp_buf_sim.f|rxp_buf_tb|"
  "obs_snap_steady|formal/obs_snap/obs_snap_sim.f|obs_snap_tb|--timescale 1ns/10ps"
  "obs_snap_resets|formal/obs_snap/obs_snap_sim.f|obs_snap_tb|--timescale 1ns/10ps -G CORE_RESETS=1"
)

mkdir -p "$out"
rm -f "$out"/*.result

if ! command -v "$poppy" > /dev/null; then
  echo "$poppy not found"
  echo "0 passed, $((${#runs[@]} * ${#seeds[@]})) failed"
  exit 1
fi

# One run: its result line goes to NAME_SEED.result
sim_one() {
  local name=$1 list=$2 top=$3 options=$4 seed=$5
  local log=$out/${name}_$seed.log
  local start end result
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$poppy" sim -f "$list" --top "$top" $options --seed "$seed" > "$log" 2>&1
  local code=$?
  end=$(date +%s)

  # A run passes only if it reached its end line and raised nothing.
  if [ $code -eq 0 ] && ! grep -q '^ERROR' "$log" && grep -q "^${top}: " "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  printf '%-16s seed %-4s %-5s %4d s  %s\n' "$name" "$seed" "$result" $((end - start)) \
    "$(grep "^${top}: " "$log" | tail -1 | cut -d' ' -f2-)" > "$out/${name}_$seed.result"
}
export -f sim_one
export poppy out

for run in "${runs[@]}"; do
  for seed in "${seeds[@]}"; do
    printf '%s|%s\n' "$run" "$seed"
  done
done | xargs -P "$jobs" -I{} bash -c 'IFS="|" read -r n l t o s <<< "{}"; sim_one "$n" "$l" "$t" "$o" "$s"'

# Report in list order
passed=0
failed=0
for run in "${runs[@]}"; do
  name=${run%%|*}
  for seed in "${seeds[@]}"; do
    result=$out/${name}_$seed.result
    if [ -f "$result" ]; then
      cat "$result"
      if [ "$(awk '{print $4}' "$result")" = PASS ]; then
        passed=$((passed + 1))
      else
        failed=$((failed + 1))
      fi
    else
      printf '%-16s seed %-4s %-5s\n' "$name" "$seed" ERROR
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
