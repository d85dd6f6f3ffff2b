# Case runner of the single-program unit testbenches, sourced by their run.sh

# Run each case in a process of its own, at most $jobs at a time, and print the total.
# Arguments: the build folder, the testbench, its plusargs, the files that list the cases, the
# sed pattern of a case name in them, then the cases named on the command line, if any.
run_cases() {
  local folder=$1 bench=$2 plusargs=$3 sources=$4 pattern=$5
  shift 5
  local cases=("$@") name log passed=0 failed=0
  if [ ${#cases[@]} -eq 0 ]; then
    # shellcheck disable=SC2086
    mapfile -t cases < <(sed -n -E "s/$pattern/\1/p" $sources)
  fi
  if [ ${#cases[@]} -eq 0 ]; then
    echo "FAIL no cases found in $sources"
    echo "0 passed, 1 failed"
    return 1
  fi

  rm -f "$folder"/case_*.log "$folder"/case_*.status
  printf '%s\n' "${cases[@]}" | xargs -n 1 -P "$jobs" bash -c \
    'CASE=$1 "'"$bench"'" '"$plusargs"' >"'"$folder"'/case_$1.log" 2>&1; echo $? >"'"$folder"'/case_$1.status"' _

  # A case that printed no result line, passed nothing or exited non-zero has failed
  for name in "${cases[@]}"; do
    log=$folder/case_$name.log
    grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$log"
    if grep -q -E '^1 passed, 0 failed$' "$log" && [ "$(cat "$folder/case_$name.status" 2>/dev/null)" = 0 ]; then
      passed=$((passed + 1))
    else
      echo "FAIL $name"
      failed=$((failed + 1))
    fi
  done
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}
