#!/usr/bin/env python3
"""Line, branch and cover point figures of the shipped RTL against the coverage target."""
import argparse
import collections
import glob
import os
import re
import sys

TARGET = 90.0


class ReportError(Exception):
    pass


def read_file_list(path, files):
    with open(path) as handle:
        for number, row in enumerate(handle, 1):
            row = row.split("//")[0].strip()
            if not row or row.startswith("+incdir+"):
                continue
            if row.startswith("-f "):
                read_file_list(row[3:].strip(), files)
            elif row.startswith(("-", "+")):
                raise ReportError("%s:%d: unexpected option %s" % (path, number, row))
            else:
                files.add(os.path.normpath(row))
    return files


def holds_logic(path):
    """True when a file has a procedural block or a continuous assignment, so that its
    coverage points must appear in the data. A file of instances alone has none."""
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return re.search(r"\b(always|always_comb|always_ff|assign)\b", text) is not None


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, row in enumerate(handle, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            fields = row.split(None, 2)
            if len(fields) < 3:
                raise ReportError("%s:%d: an exclusion needs a file, lines and a reason" % (path, number))
            name, span, reason = fields
            try:
                first, _, last = span.partition("-")
                first = int(first)
                last = int(last) if last else first
            except ValueError:
                raise ReportError("%s:%d: bad line range %s" % (path, number, span))
            exclusions.append({"file": os.path.normpath(name), "first": first, "last": last,
                               "reason": reason, "lines": 0, "branches": 0, "where": number})
    return exclusions


def excluded(exclusions, name, line):
    for entry in exclusions:
        if entry["file"] == name and entry["first"] <= line <= entry["last"]:
            return entry
    return None


def expand(span, line):
    """Lines named by a span such as 33-34,40, or the point's own line."""
    lines = set()
    for part in span.split(",") if span else [str(line)]:
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path, shipped, exclusions):
    """Returns per-unit [hit, total] for lines and branches, the unhit branches and the
    shipped files seen. A line or branch counts once, whatever the instance or parameter set,
    and is hit when any instance hit it."""
    line_hits = {}
    branch_hits = {}
    with open(path, encoding="latin-1") as handle:
        for number, row in enumerate(handle, 1):
            row = row.rstrip("\n")
            if not row or row.startswith("#"):
                continue
            try:
                body, count = row[3:].rsplit("' ", 1)
                fields = dict(pair.split("\x02", 1) for pair in body.split("\x01") if pair)
                name = os.path.normpath(fields["f"])
                line = int(fields["l"])
                hit = int(count) > 0
                kind = fields["t"]
            except (KeyError, ValueError):
                raise ReportError("%s:%d: cannot parse a coverage point" % (path, number))
            if not row.startswith("C '"):
                raise ReportError("%s:%d: cannot parse a coverage point" % (path, number))
            if name not in shipped or kind == "user":
                continue
            if kind not in ("line", "branch"):
                raise ReportError("%s:%d: unknown point type %s" % (path, number, kind))
            for covered in expand(fields.get("S", ""), line):
                line_hits[(name, covered)] = line_hits.get((name, covered), False) or hit
            if kind == "branch":
                key = (name, line, fields.get("n", ""), fields.get("o", ""))
                branch_hits[key] = branch_hits.get(key, False) or hit

    lines = collections.defaultdict(lambda: [0, 0])
    branches = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    seen = set()
    for table, hits, label in ((lines, line_hits, "lines"), (branches, branch_hits, "branches")):
        for key, hit in hits.items():
            name, line = key[0], key[1]
            seen.add(name)
            entry = excluded(exclusions, name, line)
            if entry:
                entry[label] += 1
                continue
            unit = name.split(os.sep)[1]
            table[unit][1] += 1
            table[unit][0] += hit
            if label == "branches" and not hit:
                missed[name].append("%d:%s" % (line, key[3]))
    return lines, branches, missed, seen


def read_cover_points(path, count_files):
    points = []
    with open(path) as handle:
        for row in handle:
            row = row.strip()
            if row and not row.startswith("#"):
                points.append(row.split()[0])
    if not count_files:
        raise ReportError("no cover point counts from the top-level tests")
    hits = collections.Counter()
    for name in count_files:
        with open(name) as handle:
            for number, row in enumerate(handle, 1):
                fields = row.split()
                if not fields:
                    continue
                if len(fields) != 2 or not fields[1].isdigit():
                    raise ReportError("%s:%d: cannot parse %s" % (name, number, row.strip()))
                hits[fields[0]] += int(fields[1])
    return points, hits


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def verdict(value):
    return "met" if value >= TARGET else "MISS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--files", default="rtl/vdl.f")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--cover-points", default="dv/tests/cover_points.txt")
    parser.add_argument("--cover-counts", default="build/tests/*.cover")
    parser.add_argument("--missed", help="write every unhit branch here")
    args = parser.parse_args()

    try:
        shipped = read_file_list(args.files, set())
        exclusions = read_exclusions(args.exclusions)
        lines, branches, missed, seen = read_data(args.data, shipped, exclusions)
        points, hits = read_cover_points(args.cover_points, sorted(glob.glob(args.cover_counts)))
    except (OSError, ReportError) as error:
        print("coverage report failed: %s" % error)
        return 1
    if not seen:
        print("coverage report failed: no shipped RTL file in %s" % args.data)
        return 1

    # Per unit
    print("%-8s %22s %22s" % ("unit", "lines", "branches"))
    total_line = [0, 0]
    total_branch = [0, 0]
    for unit in sorted(set(lines) | set(branches)):
        hit, count = lines[unit]
        branch_hit, branch_count = branches[unit]
        total_line[0] += hit
        total_line[1] += count
        total_branch[0] += branch_hit
        total_branch[1] += branch_count
        print("%-8s %7d/%-6d %6.1f %% %7d/%-6d %6.1f %%"
              % (unit, hit, count, percent(hit, count),
                 branch_hit, branch_count, percent(branch_hit, branch_count)))

    # Exclusions
    failures = []
    for entry in exclusions:
        print("excluded %s:%d-%d, %d lines and %d branches: %s"
              % (entry["file"], entry["first"], entry["last"], entry["lines"], entry["branches"],
                 entry["reason"]))
        if entry["lines"] + entry["branches"] == 0:
            failures.append("exclusion on line %d of %s matches no coverage point"
                            % (entry["where"], args.exclusions))

    # A shipped file with logic must have points, or it would drop out of the figures unseen
    without = sorted(shipped - seen)
    wiring = [name for name in without if not holds_logic(name)]
    missing = [name for name in without if holds_logic(name)]
    if wiring:
        print("no coverage points in %d files of instances only: %s"
              % (len(wiring), " ".join(wiring)))
    if missing:
        failures.append("no coverage points in %d shipped files with logic: %s"
                        % (len(missing), " ".join(missing)))

    if args.missed:
        with open(args.missed, "w") as handle:
            for name in sorted(missed):
                handle.write("%s %s\n" % (name, " ".join(missed[name])))

    # Figures against the targets
    line_pct = percent(*total_line)
    branch_pct = percent(*total_branch)
    not_hit = [point for point in points if hits[point] == 0]
    print("lines        %5.1f %% (%d of %d), target %.0f %%, %s"
          % (line_pct, total_line[0], total_line[1], TARGET, verdict(line_pct)))
    print("branches     %5.1f %% (%d of %d), target %.0f %%, %s"
          % (branch_pct, total_branch[0], total_branch[1], TARGET, verdict(branch_pct)))
    print("cover points %d of %d hit, target all, %s%s"
          % (len(points) - len(not_hit), len(points), "MISS" if not_hit else "met",
             ", not hit: " + " ".join(not_hit) if not_hit else ""))
    if line_pct < TARGET:
        failures.append("line coverage below %.0f %%" % TARGET)
    if branch_pct < TARGET:
        failures.append("branch coverage below %.0f %%" % TARGET)
    if not_hit:
        failures.append("%d cover points not hit" % len(not_hit))

    for failure in failures:
        print("coverage report failed: %s" % failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
