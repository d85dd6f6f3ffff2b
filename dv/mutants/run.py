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
PROOF_LIMIT = 900
# Jobs of one mutant's unit build and cases. Mutants run side by side, one per job of JOBS.
TEST_JOBS = 2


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


def apply_mutant(row, folder):
    """Rewrite the row's line in the copy under folder; False when the line is gone."""
    path, number, old, new = row[2], row[3], row[6], row[7]
    target = os.path.join(folder, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # Edits above a drawn line move it, so the exact match nearest the drawn line number
        # is taken. Equal text at the same distance above and below is ambiguous.
        matches = [at for at, text in enumerate(lines) if text.strip() == old]
        if not matches:
            return False
        matches.sort(key=lambda at: abs(at - index))
        if len(matches) > 1 and abs(matches[0] - index) == abs(matches[1] - index):
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row):
    ident, test = row[0], row[8]
    folder = os.path.join(WORK, ident)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part),
                        ignore=shutil.ignore_patterns("mutants"))
    if not apply_mutant(row, folder):
        return ident, "line gone", ""
    try:
        result = subprocess.run(["bash", test], cwd=folder, capture_output=True, text=True,
                                timeout=TIME_LIMIT, env=dict(os.environ, JOBS=str(TEST_JOBS)))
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


def prove_one(row):
    # A row in equivalent.tsv has no test that can fail, so its proof is run instead.
    ident = row[0]
    try:
        result = subprocess.run(["bash", "dv/mutants/equiv/run.sh", ident], cwd=ROOT,
                                capture_output=True, text=True, timeout=PROOF_LIMIT,
                                env=dict(os.environ, EQY_JOBS="2"))
    except subprocess.TimeoutExpired:
        return ident, "proof time-out", ""
    if result.returncode != 0:
        return ident, "proof failed", result.stdout[-400:]
    return ident, "proved", ""


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--apply":
        rows = [row for row in read_rows("mutants.tsv") if row[0] == sys.argv[2]]
        return 0 if rows and apply_mutant(rows[0], sys.argv[3]) else 1

    admitted = {line.strip() for line in open(os.path.join(HERE, "admitted.txt"))
                if line.strip() and not line.startswith("#")}
    waived = {row[0]: row[1] for row in read_rows("waivers.tsv")}
    if len(waived) > 2:
        print("more than two waived mutants")
        print("0 passed, 1 failed")
        return 1
    equivalent = {row[0] for row in read_rows("equivalent.tsv")}
    known = {row[0]: row[1] for row in read_rows("known_issues.tsv")}
    rows = [row for row in read_rows("mutants.tsv") if row[1] in admitted]
    # Mutant ids on the command line run those rows alone
    chosen = set(sys.argv[1:])
    unknown = chosen - {row[0] for row in rows}
    if unknown:
        print("not admitted: %s" % " ".join(sorted(unknown)))
        print("0 passed, 1 failed")
        return 1
    if chosen:
        rows = [row for row in rows if row[0] in chosen]
    if not rows:
        print("no admitted mutants")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(WORK, exist_ok=True)
    jobs = max(1, int(os.environ.get("JOBS", os.cpu_count() or 1)))
    passed = 0
    failed = 0
    known_count = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        work = [pool.submit(prove_one if row[0] in equivalent else run_one, row) for row in rows]
        for future in work:
            ident, outcome, detail = future.result()
            note = ""
            if outcome == "survived" and ident in waived:
                note = " (waived: %s)" % waived[ident]
                passed += 1
            elif outcome in ("killed", "proved"):
                passed += 1
            elif ident in known:
                note = " (known issue: %s)" % known[ident]
                known_count += 1
            else:
                failed += 1
            print("%s %s%s" % (ident, outcome, note), flush=True)
            if detail:
                print(detail)
    if known_count:
        print("%d known issues" % known_count)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
