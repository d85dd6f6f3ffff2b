#!/usr/bin/env bash
# Prove one block's netlist equal to its RTL with gatesyn and eqcheck
# usage: equiv_block.sh NAME TOP PARAMS RESETS CLOCKS BOXES synth|NETLIST -- SOURCES (lists by commas, - for none)
set -u -o pipefail
name=$1 top=$2 params=$3 resets=$4 clocks=$5 boxes=$6 netlist=$7
shift 8
sources=("$@")
build=${BUILD:-build}
synth_dir=$build/equiv/${name%-routed}
dir=$build/equiv/$name
flow_vars=$build/syn/flow.vars
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
synth_threads=${EQUIV_SYN_THREADS:-3}
check_threads=${EQUIV_THREADS:-2}
check_slots=${EQUIV_CHECK_SLOTS:-1}
budget=${EQUIV_BUDGET:-1800}
start=$SECONDS

result() {
  local verdict=$1
  shift
  local line="$name $verdict $((SECONDS - start)) s${*:+ ($*)}"
  echo "$line"

  # An empty result.txt would pass make equiv and never be redone, so a failed write (a full disk) stops here
  echo "$line" >"$dir/result.txt" || { rm -f "$dir/result.txt"; exit 1; }
  exit 0
}

mkdir -p "$dir"
rm -f "$dir/result.txt"
. "$flow_vars" || result failed "no $flow_vars"
split() { [ "$1" = - ] || tr , ' ' <<<"$1"; }

# Synthesis with stages, one block at a time
if [ "$netlist" = synth ]; then
  rm -rf "$dir/in" "$dir/syn"
  mkdir -p "$dir/in"
  synth_args=()
  for reset in $(split "$resets"); do synth_args+=(-reset "$reset"); done
  for parameter in $(split "$params"); do synth_args+=(-param "$parameter"); done
  for module in $(split "$boxes"); do synth_args+=(-blackbox "$module"); done
  flock "$build/equiv/synth.lock" "$gatesyn" tools/equiv_synth.tcl -stages "$dir/in/stages" \
    -top "$top" -name "$name" -out "$dir/syn" -libs "$WC_LIB_FILES" \
    -lefs "$TECH_LEF $SC_LEF $ADDITIONAL_LEFS" -dont_use "$DONT_USE_CELLS" \
    -sdc syn/constraints.sdc -threads "$synth_threads" "${synth_args[@]}" -- "${sources[@]}" \
    >"$dir/synth.log" 2>&1 || result failed "synthesis exit $?, see $dir/synth.log"
  cp "$dir/syn/netlist.v" "$dir/in/net.v"

  # Reference, with the RAM macros as boxes at their pins
  ref_args=()
  for library in $WC_LIB_FILES; do ref_args+=(--lib "$library"); done
  for parameter in $(split "$params"); do ref_args+=(-G "$parameter"); done
  for module in $(split "$boxes"); do ref_args+=(--blackbox "$module"); done
  files=()
  for word in "${sources[@]}"; do
    case $word in
      +incdir+*) ref_args+=(-I "${word#+incdir+}") ;;
      *) files+=("$word") ;;
    esac
  done
  "$gatesyn" ref --top "$top" -D VDL_RAM_MACROS "${ref_args[@]}" --findings "$dir/in/findings.txt" \
    -o "$dir/in/ref.v" "${files[@]}" >"$dir/ref.log" 2>&1 ||
    result failed "reference exit $?, see $dir/ref.log"
else
  [ -f "$synth_dir/in/ref.v" ] || result failed "no reference in $synth_dir"
  [ -f "$netlist" ] || result failed "no netlist $netlist"
  rm -rf "$dir/in"
  mkdir -p "$dir/in"
  cp "$synth_dir/in/ref.v" "$synth_dir/in/ref.v.boxes" "$synth_dir/in/findings.txt" "$dir/in/"
  cp -r "$synth_dir/in/stages" "$dir/in/stages"
  cp "$netlist" "$dir/in/net.v"
fi

notes=()
[ "$boxes" = - ] || notes+=("$(split "$boxes" | wc -w) modules as boxes")

# Values that the RTL leaves open may take any value in the netlist. This is stated in the result.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$dir/in/findings.txt"; then
  golden_x=dont_care
  notes+=("open values of the RTL taken as don't care")
fi
if grep -qE '^stop ' "$dir/in/findings.txt"; then
  result failed "the reference stops: $(grep -m1 '^stop ' "$dir/in/findings.txt")"
fi

# Clocks that the block has, none for pure logic
block_clocks=()
for clock in $(split "$clocks"); do
  grep -qE "^ *input $clock;" "$dir/in/ref.v" && block_clocks+=("$clock")
done

# Job, run in the block's folder with the inputs one folder below
clock_list=$(sed "s/[^ ][^ ]*/'&'/g; s/ /, /g" <<<"${block_clocks[*]}")
library_list=$(sed "s/[^ ][^ ]*/'&'/g; s/ /, /g" <<<"$WC_LIB_FILES")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$library_list]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  [ ${#block_clocks[@]} -gt 0 ] && echo "clock: [$clock_list]"
  echo "hints: ['in/stages']"
  echo "threads: $check_threads"
  echo "budget_wall_s: $budget"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$dir/job.yaml"
# Several clocks need the control rule off, so glitches and crossings are not checked here
if [ ${#block_clocks[@]} -gt 1 ]; then
  echo "control_rule: off" >>"$dir/job.yaml"
  notes+=("control rule off for several clocks")
fi
[ -n "${EQUIV_JOB_EXTRA:-}" ] && echo "$EQUIV_JOB_EXTRA" >>"$dir/job.yaml"

# Wait for one of the check slots
lock_dir=$(realpath "$build/equiv")
while :; do
  for ((slot = 0; slot < check_slots; slot++)); do
    exec {lock_fd}>"$lock_dir/check.$slot.lock"
    flock -n "$lock_fd" && break 2
    exec {lock_fd}>&-
  done
  sleep 5
done

rm -f "$dir/report.json"
(cd "$dir" && timeout $((budget + 300)) "$eqcheck" --config job.yaml >eqcheck.out 2>&1)
code=$?
exec {lock_fd}>&-

# The checker's own wall time, which leaves out the wait for the lock, and the compare points
read -r check_time points open_points < <(python3 -c '
import json, sys
report = json.load(open(sys.argv[1]))
golden = report["designs"][0]["compare_points"]
print(round(report["resources"]["wall_s"]), golden["collected"], golden["open"])' "$dir/report.json" 2>/dev/null ||
  echo "unknown unknown unknown")
verdict=$(grep -m1 'Verdict:' "$dir/eqcheck.out" | sed 's/.*Verdict: //')
note_text=$(printf ', %s' "${notes[@]}")
case $code in
  0) result proved "check $check_time s, $points compare points${notes:+$note_text}" ;;
  124) result failed "time-out after $((budget + 300)) s" ;;
  *) result failed "exit $code after $check_time s, $open_points of $points compare points open: ${verdict:-no verdict, see $dir/eqcheck.out}" ;;
esac
