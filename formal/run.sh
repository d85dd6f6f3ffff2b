#!/usr/bin/env bash
# Runs every formal proof and the simulator runs of its concurrent form, one line each.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
build=$(realpath -m "${BUILD:-build}")
out=$build/formal
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-900}

# name, folder, sby file, task, longest first so that no long proof starts last
proofs=(
  "fifo_ram fifo fifo.sby ram"
  "obs_snap_steady obs_snap obs_snap.sby steady"
  "ctx_hazard ctx ctx.sby hazard"
  "rxp_buf rxp_buf rxp_buf.sby -"
  "ctx_pool ctx ctx.sby pool"
  "dma_read dma dma.sby read"
  "obs_snap_resets obs_snap obs_snap.sby resets"
  "dma_write dma dma.sby write"
  "fifo fifo fifo.sby flops"
  "skid skid skid.sby -"
)
# Report order
names=(fifo fifo_ram skid ctx_hazard ctx_pool dma_read dma_write rxp_buf obs_snap_steady obs_snap_resets)

mkdir -p "$out"
rm -f "$out"/*.result "$out/proofs.tsv"

# Inputs of every proof at its last pass. A proof whose inputs hash the same is not run again,
# unless FORMAL_PROVE_ALL=1.
recorded=$root/formal/proofs.tsv

# Everything a proof reads: its folder, the files its sby file copies in, and the versions of
# the tools. The prover gives the same answer on the same inputs.
proof_digest() {
  local name=$1 folder=$2 file=$3 task=$4 path
  {
    echo "$name $folder $file $task"
    {
      find "$root/formal/$folder" -type f
      sed -n '/^\[files\]/,/^\[/{/^\[/d;/^\s*$/d;p}' "$root/formal/$folder/$file" |
        awk '{print "'"$root/formal/$folder/"'" $NF}'
    } | while read -r path; do realpath -m "$path"; done | sort -u | while read -r path; do
      echo "${path#"$root"/}"
      if [ -f "$path" ]; then sha256sum < "$path"; else echo missing; fi
    done
    yosys -V 2>&1
    sby --version 2>&1
    bitwuzla --version 2>&1
  } | sha256sum | cut -d' ' -f1
}

# One proof: its result line goes to NAME.result in the output folder
run_one() {
  local name=$1 folder=$2 file=$3 task=$4
  local dir=$out/$name
  local sby_file=$root/formal/$folder/$file
  local task_args=()
  [ "$task" != "-" ] && task_args=("$task")
  local digest
  digest=$(proof_digest "$@")

  # Mode, depth and engine as the file sets them for this task
  local mode depth engine
  mode=$(sed -n 's/^\(\('"$task"'\): \)\{0,1\}mode \(.*\)$/\3/p' "$sby_file" | head -1)
  depth=$(sed -n 's/^\(\('"$task"'\): \)\{0,1\}depth \(.*\)$/\3/p' "$sby_file" | head -1)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$sby_file" | head -1)

  local start end status note=
  start=$(date +%s)
  if [ "${FORMAL_PROVE_ALL:-0}" != 1 ] && [ -f "$recorded" ] &&
    grep -q -x "$name	$digest" "$recorded"; then
    status=PASS
    note=" (inputs as at its recorded pass)"
  elif command -v sby > /dev/null; then
    (cd "$root/formal/$folder" &&
      timeout "$limit" sby -f "$file" "${task_args[@]}" -d "$dir" > "$out/$name.log" 2>&1)
    local code=$?
    if [ $code -eq 124 ]; then
      status=TIMEOUT
    else
      status=$(awk '{print $1; exit}' "$dir/status" 2> /dev/null)
      [ -z "$status" ] && status=ERROR
    fi
  else
    echo "sby not found" > "$out/$name.log"
    status=ERROR
  fi
  end=$(date +%s)

  # A bounded run states its depth, a failure the step it failed at
  local reach
  if [ "$status" = PASS ] && [ "$mode" = prove ]; then
    reach=unbounded
  elif [ "$status" = FAIL ]; then
    local step
    step=$(grep -o 'step [0-9]*' "$dir/logfile.txt" 2> /dev/null | tail -1 | cut -d' ' -f2)
    reach="failed at step ${step:-?}"
  else
    reach="depth ${depth:-20}"
  fi

  printf '%-16s %-8s %-18s %-18s %5d s%s\n' "$name" "$status" "$engine" "$reach" \
    $((end - start)) "$note" > "$out/$name.result"
  if [ "$status" = PASS ]; then
    printf '%s\t%s\n' "$name" "$digest" >> "$out/proofs.tsv"
  fi
}

export -f run_one proof_digest
export root out limit recorded

# The simulator runs of the concurrent forms take one job beside the proofs
sim_log=$out/sim.txt
(cd "$root" && FORMAL_SIM_JOBS=1 BUILD=$build bash tools/formal_sim.sh) > "$sim_log" 2>&1 &
sim_pid=$!

printf '%s\n' "${proofs[@]}" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _
wait "$sim_pid"

# Report in list order
passed=0
failed=0
for name in "${names[@]}"; do
  if [ -f "$out/$name.result" ]; then
    cat "$out/$name.result"
    if [ "$(awk '{print $2}' "$out/$name.result")" = PASS ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    printf '%-16s %-8s\n' "$name" ERROR
    failed=$((failed + 1))
  fi
done

# Concurrent forms of the same properties in the simulator
sim_summary=$(tail -n 1 "$sim_log")
grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$sim_log"
if [[ $sim_summary =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  passed=$((passed + BASH_REMATCH[1]))
  failed=$((failed + BASH_REMATCH[2]))
else
  echo "simulator runs gave no result line, see $sim_log"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
