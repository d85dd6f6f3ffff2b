#!/usr/bin/env python3
"""Summarize an lcov file for the files under rtl/, per unit and in total."""
import collections
import os
import sys

TARGET = 90.0


def main():
    lines = collections.defaultdict(lambda: [0, 0])
    branches = collections.defaultdict(lambda: [0, 0])
    unit = None
    with open(sys.argv[1]) as handle:
        for row in handle:
            row = row.strip()
            if row.startswith("SF:"):
                path = os.path.relpath(row[3:])
                parts = path.split(os.sep)
                unit = parts[1] if parts[0] == "rtl" and len(parts) > 2 and parts[1] != "sva" else None
            elif unit and row.startswith("DA:"):
                hits = int(row[3:].split(",")[1])
                lines[unit][1] += 1
                lines[unit][0] += hits > 0
            elif unit and row.startswith("BRDA:"):
                hits = row.split(",")[3]
                branches[unit][1] += 1
                branches[unit][0] += hits not in ("-", "0")
    if not lines:
        print("no RTL lines in the coverage data")
        return 1
    print("%-8s %16s %16s" % ("unit", "lines", "branches"))
    total_line = [0, 0]
    total_branch = [0, 0]
    for name in sorted(lines):
        hit, count = lines[name]
        bhit, bcount = branches[name]
        total_line[0] += hit
        total_line[1] += count
        total_branch[0] += bhit
        total_branch[1] += bcount
        print("%-8s %9d/%-6d %9d/%-6d" % (name, hit, count, bhit, bcount))
    line_pct = 100.0 * total_line[0] / total_line[1]
    branch_pct = 100.0 * total_branch[0] / total_branch[1] if total_branch[1] else 0.0
    print("total line coverage %.1f %%, branch coverage %.1f %% (target %.0f %%)"
          % (line_pct, branch_pct, TARGET))
    return 0 if line_pct >= TARGET and (total_branch[1] == 0 or branch_pct >= TARGET) else 1


if __name__ == "__main__":
    sys.exit(main())
