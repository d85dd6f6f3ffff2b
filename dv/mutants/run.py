#!/usr/bin/env python3
"""Apply each admitted mutant to a copy of the tree and run its test."""
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "mutants")
WORK = os.path.join(ROOT, "build", "mutants")
TIME_LIMIT = 900


def read_rows(name):
    rows = []
    path = os.path.join(HERE, name)
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(fields)
    return rows


def run_one(row):
    ident, unit, path, number, _, _, old, new, test = row[:9]
    folder = os.path.join(WORK, ident)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part),
                        ignore=shutil.ignore_patterns("mutants"))
    target = os.path.join(folder, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return ident, "line gone", ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    try:
        result = subprocess.run(["bash", test], cwd=folder, capture_output=True, text=True,
                                timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return ident, "time-out", ""
    log = result.stdout + result.stderr
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(log)
    if "Exiting due to" in log or "make: ***" in log:
        return ident, "no build", log[-400:]
    if result.returncode != 0:
        return ident, "killed", ""
    return ident, "survived", ""


def main():
    admitted = {line.strip() for line in open(os.path.join(HERE, "admitted.txt"))
                if line.strip() and not line.startswith("#")}
    waived = {row[0]: row[1] for row in read_rows("waivers.tsv")}
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    rows = [row for row in read_rows("mutants.tsv") if row[1] in admitted]
    if not rows:
        print("no admitted mutants")
        return 1
    os.makedirs(WORK, exist_ok=True)
    jobs = max(1, min(8, os.cpu_count() or 1))
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for ident, outcome, detail in pool.map(run_one, rows):
            note = ""
            if outcome == "survived" and ident in waived:
                note = " (waived: %s)" % waived[ident]
            elif outcome != "killed":
                bad += 1
            print("%s %s%s" % (ident, outcome, note))
            if detail:
                print(detail)
    killed = len(rows) - bad
    print("%d mutants: %d killed or waived, %d not" % (len(rows), killed, bad))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
