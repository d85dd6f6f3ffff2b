#!/bin/sh
# One table row per laid-out block, from its synthesis report and its pnr_check.txt
# usage: pnr_summary.sh SYN_BUILD BLOCK...

set -u
build=$1
shift
status=0
printf '%-28s %8s %6s %6s %6s %9s %9s %9s %9s %9s %s\n' block cells macros opens drc \
  setup_wc hold_wc setup_bc hold_bc crossing result

for block in "$@"; do
  synth=$build/$block/report.txt
  check=$build/pnr/reports/asap7/$(echo "$block" | tr / _)/base/pnr_check.txt
  for file in "$synth" "$check"; do
    test -s "$file" || { echo "$block: no $file"; status=1; continue 2; }
  done
  awk -v block="$block" '
    FNR == 1 { file++ }
    file == 1 && $1 == "cells" { cells = $2 }
    file == 1 && $1 == "macros" { macros = $2 }
    file == 2 && /^opens / { value["opens"] = $2 }
    file == 2 && /^drc violations / { value["drc"] = $3 }
    file == 2 && /^extraction / { value["extraction"] = $2 }
    file == 2 && /^(setup|hold) slack (WC|BC) \(ps\) / { value[$1 "_" $3] = $5 }
    file == 2 && /^crossing (clk to tck|tck to clk) (WC|BC) \(ps\) / {
      if ($7 !~ /^-?[0-9.]+$/) untimed = 1
      else if (crossing == "" || $7 + 0 < crossing + 0) crossing = $7
    }
    file == 2 && /^(pass|fail)$/ { result = $1 }
    file == 2 && !/^(opens|drc violations|extraction|(setup|hold) slack (WC|BC) \(ps\)|crossing (clk to tck|tck to clk) (WC|BC) \(ps\)) / && !/^(pass|fail)$/ {
      print block ": unparsed line: " $0; bad = 1
    }
    END {
      split("opens drc extraction setup_WC hold_WC setup_BC hold_BC", names, " ")
      for (i = 1; i <= 7; i++) if (!(names[i] in value)) { print block ": no " names[i]; bad = 1 }
      if (cells == "" || macros == "" || result == "") { print block ": incomplete reports"; bad = 1 }
      if (bad) exit 1
      printf "%-28s %8s %6s %6s %6s %9s %9s %9s %9s %9s %s\n", block, cells, macros, value["opens"],
        value["drc"], value["setup_WC"], value["hold_WC"], value["setup_BC"], value["hold_BC"],
        untimed ? "untimed" : crossing == "" ? "-" : crossing, result
      exit result != "pass"
    }' "$synth" "$check" || status=1
done

exit $status
