#!/usr/bin/env bash
# Build the top-level testbench and run every test in dv/tests/tests.txt
set -u
cd "$(dirname "$0")/../.."
root=$PWD
build=$(realpath -m "${BUILD:-build}")
tb=$build/tb
out=${OUT:-$build/tests}
jobs=${JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
limit=${TEST_TIMEOUT:-1800}

shared=(dv/tb/tb_main.cpp dv/tb/tb_tests.cpp dv/tb/tb_tests_qps.cpp dv/tb/tb_tests_prot.cpp
  dv/tb/tb_tests_readloss.cpp dv/tb/tb_tap.cpp dv/tb/tb_bench.cpp dv/tb/tb_world.cpp dv/tb/tb_link.cpp
  dv/tb/tb_pcap.cpp dv/tb/tb_check.cpp dv/tb/tb_host.cpp dv/model/vdl_model.cpp dv/model/vdl_wire.cpp
  dv/tb/tb_tests_more.cpp dv/tb/tb_tests_err2.cpp dv/tb/tb_tests_rdadmit.cpp dv/tb/tb_tests_iso.cpp
  dv/tb/tb_tests_storm.cpp dv/tb/tb_tests_share0.cpp dv/tb/tb_tests_reset.cpp
  dv/tb/tb_tests_ce.cpp dv/tb/tb_tests_ring.cpp
  dv/tb/tb_tests_rwqe.cpp dv/tb/tb_tests_pgl.cpp
  dv/tb/tb_tests_resetaxi.cpp
  dv/tb/tb_tests_resetprot.cpp
  dv/tb/tb_tests_share1.cpp
  dv/tb/tb_tests_ce20.cpp
  dv/tb/tb_tests_away.cpp
  dv/tb/tb_tests_sharewrite.cpp)
includes=(-I"$root/dv/tb" -I"$root/dv/model" -I"$root/sw/include")

for tool in g++ verilator tshark; do
  command -v "$tool" >/dev/null || echo "missing tool: $tool (the tests that need it will fail)"
done

# Test list: name, seed, arguments
# ONLY selects tests by a regular expression on their names
mapfile -t lines < <(grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$' | grep -E "^(${ONLY:-.*})\s")
if [ ${#lines[@]} -eq 0 ]; then
  echo "no test matches ONLY=${ONLY:-}"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$tb" "$out"
model_only() { [[ " $* " == *" --a=model "* && " $* " == *" --b=model "* ]]; }
need_model=0
need_rtl=0
for line in "${lines[@]}"; do
  if model_only "$line"; then need_model=1; else need_rtl=1; fi
done

# Harness objects, compiled once for the model-only, RTL and coverage testbenches. An object is
# rebuilt when its source or any harness header is newer.
objects=$tb/obj
mkdir -p "$objects"
newest_header=$(ls -t dv/tb/*.h dv/model/*.h sw/include/*.h 2>/dev/null | head -n 1)
harness_flags="-std=c++17 -O2 -Wall ${includes[*]}"
compile_one() {
  local source=$1 object
  object=$objects/$(basename "${source%.cpp}").o
  if [ -f "$object" ] && [ "$object" -nt "$source" ] && [ "$object" -nt "$newest_header" ]; then
    return 0
  fi
  # shellcheck disable=SC2086
  g++ $harness_flags -c "$source" -o "$object.part" && mv "$object.part" "$object"
}
export -f compile_one
export objects newest_header harness_flags
printf '%s\n' "${shared[@]}" dv/tb/tb_no_rtl.cpp |
  xargs -P "$jobs" -I{} bash -c 'compile_one {}' >"$tb/harness_build.log" 2>&1 ||
  echo "harness build failed, see $tb/harness_build.log"
shared_objects=()
for source in "${shared[@]}"; do shared_objects+=("$objects/$(basename "${source%.cpp}").o"); done

# Model-only testbench, for tests that run the reference model at both ends
model_bin=$tb/vdl_model_tb
rm -f "$model_bin"
if [ "$need_model" = 1 ]; then
  g++ "${shared_objects[@]}" "$objects/tb_no_rtl.o" -lz -o "$model_bin" >"$tb/model_build.log" 2>&1 ||
    echo "model testbench build failed, see $tb/model_build.log"
fi

# RTL testbench: both instances under Verilator with assertions on and random initial values
if [ "$coverage" = 1 ]; then
  mdir=$tb/cov
  # Line coverage includes branches; toggle coverage is left out, as it multiplies the build time
  cover_flags=(--coverage-line --coverage-user dv/tests/coverage.vlt)
else
  mdir=$tb/rtl
  cover_flags=()
fi
rtl_bin=$mdir/vdl_tb
rm -f "$rtl_bin"
build_rtl() {
  if [ ! -f rtl/vdl.f ] || [ ! -f rtl/sva/sva.f ]; then
    echo "rtl/vdl.f or rtl/sva/sva.f is missing, so the RTL testbench cannot be built"
    return
  fi
  verilator --cc --exe --build -j "$jobs" --top-module vdl_tb_top \
    -f rtl/vdl.f -f rtl/sva/sva.f -Irtl/include dv/tb/vdl_tb_top.sv \
    --assert --no-timing --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    "${cover_flags[@]}" --output-split 4000 --output-split-cfuncs 4000 --Mdir "$mdir" -o vdl_tb \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
    -CFLAGS "-std=c++17 ${includes[*]}" \
    "$root/dv/tb/tb_rtl.cpp" "${shared_objects[@]}" -LDFLAGS -lz >"$mdir.log" 2>&1 ||
    echo "RTL testbench build failed, see $mdir.log"
}

# Known issues: name, "pattern", reason. A line of another form fails the run.
declare -A known known_pattern
bad_known=0
if [ -f dv/tests/known_issues.txt ]; then
  row_form='^([^[:space:]]+)[[:space:]]+"([^"]+)"[[:space:]]+(.+)$'
  while IFS= read -r row; do
    [[ $row =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ $row =~ $row_form ]]; then
      known[${BASH_REMATCH[1]}]=${BASH_REMATCH[3]}
      known_pattern[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      echo "FAIL dv/tests/known_issues.txt: unparsed line: $row"
      bad_known=$((bad_known + 1))
    fi
  done <dv/tests/known_issues.txt
fi

# Counts and coverage data are cleared and read for this run's tests only, so that a run with
# ONLY neither removes nor reads those of an earlier run
mkdir -p "$out/cov"
rm -f "$out/coverage.dat" "$out/cover_hits.txt"
for line in "${lines[@]}"; do
  read -r name _ <<<"$line"
  rm -f "$out/$name.cover" "$out/cov/$name.dat"
done
run_one() {
  local name=$1 seed=$2
  shift 2
  local bin=$rtl_bin
  model_only "$@" && bin=$model_bin
  local extra=()
  [ "$coverage" = 1 ] && [ "$bin" = "$rtl_bin" ] && extra=(--coverage="$out/cov/$name.dat")
  if [ ! -x "$bin" ]; then
    echo "FAIL $name (testbench not built)" >"$out/$name.log"
    return
  fi
  local start=$SECONDS
  timeout "$limit" "$bin" --name="$name" --seed="$seed" --out="$out" "$@" "${extra[@]}" \
    +verilator+seed+"$seed" >"$out/$name.log" 2>&1
  local rc=$?
  [ $rc = 124 ] && echo "FAIL $name (time-out after $limit s)" >>"$out/$name.log"
  [ $rc != 0 ] && ! grep -q "^FAIL $name" "$out/$name.log" && echo "FAIL $name (exit code $rc)" >>"$out/$name.log"

  # Wall time, and processor time, which a loaded machine does not stretch. The builtin times
  # must run in this shell, not in a command substitution, to see the test's time.
  local cpu
  times >"$out/$name.times"
  cpu=$(tail -n 1 "$out/$name.times" | awk '{split($1, user, /[ms]/); split($2, kernel, /[ms]/);
    printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2]}')
  rm -f "$out/$name.times"
  echo "time $((SECONDS - start)) s, cpu $cpu s" >>"$out/$name.log"
}
export -f run_one model_only
export rtl_bin model_bin out coverage limit

# Longest first, so that the slowest test does not start last. A test's processor time is
# taken from its log of the last run, or else from dv/tests/test_times.txt, so that a clean
# clone also starts its long runs first. Tests never timed start ahead of the rest.
declare -A listed_time
if [ -f dv/tests/test_times.txt ]; then
  while read -r name seconds; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && listed_time[$name]=$seconds
  done <dv/tests/test_times.txt
fi
recorded_time() {
  local logged
  logged=$(grep -o 'cpu [0-9]* s$' "$out/$1.log" 2>/dev/null | tail -n 1 | cut -d' ' -f2)
  echo "${logged:-${listed_time[$1]:-}}"
}
order=()
for index in "${!lines[@]}"; do
  read -r name _ <<<"${lines[$index]}"
  time=$(recorded_time "$name")
  if [ -n "$time" ]; then
    order+=("1 $((1000000 - time)) $index")
  else
    order+=("0 0 $index")
  fi
done
ordered=()
while read -r _ _ index; do
  ordered+=("${lines[$index]}")
done < <(printf '%s\n' "${order[@]}" | sort -n -k1,1 -k2,2 -k3,3)

# Model-only tests run while Verilator builds the RTL testbench, then the RTL tests
[ "$need_rtl" = 1 ] && build_rtl &
build_pid=$!
for line in "${ordered[@]}"; do model_only "$line" && printf '%s\n' "$line"; done |
  xargs -P "$jobs" -I{} bash -c 'run_one {}'
wait "$build_pid"
for line in "${ordered[@]}"; do model_only "$line" || printf '%s\n' "$line"; done |
  xargs -P "$jobs" -I{} bash -c 'run_one {}'

# A listed test is a known issue only when the testbench itself gave the verdict, every error
# it printed was printed (at most 1,000 are) and every one matches the listed pattern
known_failure() {
  local name=$1 log=$2 pattern=${known_pattern[$1]} verdict count printed
  verdict=$(grep -m 1 -E "^FAIL $name \(seed [0-9]+, [0-9]+ errors\)$" "$log") || return 1
  count=$(sed -E 's/.*, ([0-9]+) errors\)$/\1/' <<<"$verdict")
  printed=$(grep -c '^ERROR ' "$log")
  [ "$count" -gt 0 ] && [ "$count" = "$printed" ] || return 1
  ! grep '^ERROR ' "$log" | grep -q -v -E -- "$pattern"
}

passed=0
failed=$bad_known
issues=0
for line in "${lines[@]}"; do
  read -r name _ <<<"$line"
  log=$out/$name.log
  time=$(grep -o '^time [0-9]* s' "$log" 2>/dev/null | tail -n 1 | cut -d' ' -f2)
  grep -h -E '^(goodput|TARGET|recovery)' "$log" 2>/dev/null
  reason=$(grep -m 1 -E '^(ERROR|FAIL)' "$log" 2>/dev/null)
  if grep -q "^FAIL $name (time-out" "$log" 2>/dev/null; then
    failed=$((failed + 1))
    echo "FAIL $name (${time:-?} s) cut short after $limit s of wall time"
  elif grep -q "^PASS $name" "$log" 2>/dev/null && ! grep -q "^FAIL $name" "$log"; then
    if [ -n "${known[$name]+x}" ]; then
      failed=$((failed + 1))
      echo "FAIL $name (${time:-?} s) passes, so its line in dv/tests/known_issues.txt must go"
    else
      passed=$((passed + 1))
      echo "PASS $name (${time:-?} s)"
    fi
  elif [ -n "${known[$name]+x}" ] && known_failure "$name" "$log"; then
    issues=$((issues + 1))
    echo "KNOWN $name: ${known[$name]} (first: $reason)"
  elif [ -n "${known[$name]+x}" ]; then
    failed=$((failed + 1))
    unmatched=$(grep '^ERROR ' "$log" 2>/dev/null | grep -m 1 -v -E -- "${known_pattern[$name]}")
    echo "FAIL $name (${time:-?} s) listed as a known issue, but not for this failure: ${unmatched:-${reason:-no result line}}"
  else
    failed=$((failed + 1))
    echo "FAIL $name (${time:-?} s) ${reason:-no result line}"
  fi
done

# Coverage data and cover point counts of this run's tests. A run between two reference models
# exercises no RTL, so its cover points are not counted.
rtl_runs=()
for line in "${lines[@]}"; do
  model_only "$line" && continue
  read -r name _ <<<"$line"
  rtl_runs+=("$name")
done

if [ "$coverage" = 1 ]; then
  data=()
  for name in "${rtl_runs[@]}"; do
    [ -f "$out/cov/$name.dat" ] && data+=("$out/cov/$name.dat")
  done
  if [ "${#data[@]}" -gt 0 ]; then
    verilator_coverage -write "$out/coverage.dat" "${data[@]}" >/dev/null
    echo "coverage data of ${#data[@]} tests in $out/coverage.dat"
  else
    echo "no coverage data was written"
    failed=$((failed + 1))
  fi
fi

if [ -f dv/tests/cover_points.txt ] && [ "${#rtl_runs[@]}" -gt 0 ]; then
  declare -A hits
  for name in "${rtl_runs[@]}"; do
    [ -f "$out/$name.cover" ] || continue
    while read -r point count; do hits[$point]=$((${hits[$point]:-0} + count)); done <"$out/$name.cover"
  done
  total=0
  missing=()
  while read -r point _; do
    [ -z "$point" ] || [ "${point:0:1}" = "#" ] && continue
    total=$((total + 1))
    [ "${hits[$point]:-0}" = 0 ] && missing+=("$point")
  done <dv/tests/cover_points.txt
  echo "cover points: $((total - ${#missing[@]})) of $total hit by ${#rtl_runs[@]} RTL runs${missing[*]:+, not hit: ${missing[*]}}"
  for point in "${!hits[@]}"; do echo "$point ${hits[$point]}"; done | sort >"$out/cover_hits.txt"
fi

# Processor time of every test of a whole run, the source of dv/tests/test_times.txt
if [ -z "${ONLY:-}" ]; then
  {
    echo "# Processor seconds of each top-level test in one run of dv/tests/run.sh, longest first"
    for line in "${lines[@]}"; do
      read -r name _ <<<"$line"
      echo "$name $(grep -o 'cpu [0-9]* s$' "$out/$name.log" 2>/dev/null | tail -n 1 | cut -d' ' -f2)"
    done | sort -k2,2nr
  } >"$out/test_times.txt"
fi

[ "$issues" -gt 0 ] && echo "$issues known issues"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
