#!/usr/bin/env python3
"""Apply each admitted mutant to a copy of the tree and run its killing test."""
import concurrent.futures
import hashlib
import glob
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "mutants")
WORK = os.path.join(os.path.abspath(os.path.join(ROOT, os.environ.get("BUILD", "build"))),
                    "mutants")
TIME_LIMIT = int(os.environ.get("MUTANT_TIME_LIMIT", "900"))
# The proofs take 400 to 500 s alone and about twice that on two loaded cores
PROOF_LIMIT = int(os.environ.get("MUTANT_PROOF_LIMIT", "2400"))
# Each mutant builds its model with one job, so JOBS mutants keep JOBS cores busy
TEST_JOBS = 1
RESULT = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
# Verilator, the compiler and make leave these in a build log when a mutant does not build.
# Only build logs are searched, because a failed assertion also prints %Error.
BUILD_ERROR = re.compile(r"^%Error|make: \*\*\*|: error: |undefined reference", re.M)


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


def run_one(row, whole_suite=False):
    """Run the row's test against its mutant. The whole unit suite runs instead on request."""
    ident = row[0]
    command = shlex.split(row[8])
    if whole_suite:
        command = command[:1]
    folder = os.path.join(WORK, ident)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for part in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part),
                        ignore=shutil.ignore_patterns("mutants"))
    if not apply_mutant(row, folder):
        return ident, "line gone", "", 0
    start = time.time()
    # Each copy builds into its own folder, whatever BUILD or OUT the run was given
    environment = dict(os.environ, JOBS=str(TEST_JOBS), BUILD=os.path.join(folder, "build"))
    environment.pop("OUT", None)
    process = subprocess.Popen(["bash"] + command, cwd=folder, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True,
                               env=environment)
    try:
        log, _ = process.communicate(timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        # The test binaries run in the script's own process group, so they go with it
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return ident, "time-out after %d s" % TIME_LIMIT, "", TIME_LIMIT
    seconds = time.time() - start
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(log)

    # A kill needs a model that built and a test that ran and failed
    for build_log in glob.glob(os.path.join(folder, "build", "**", "*build.log"), recursive=True):
        with open(build_log, errors="replace") as handle:
            if BUILD_ERROR.search(handle.read()):
                return ident, "no build", log[-400:], seconds
    if "unknown test" in log or "no cases found" in log:
        return ident, "test not found", log[-400:], seconds
    counts = RESULT.findall(log)
    if not counts:
        return ident, "no result line", log[-400:], seconds
    passed, failed = (int(count) for count in counts[-1])
    if process.returncode != 0 and failed > 0:
        return ident, "killed", "", seconds
    if process.returncode == 0 and failed == 0 and passed > 0:
        return ident, "survived", "", seconds
    return ident, "unclear result (exit %d, %d passed, %d failed)" % (
        process.returncode, passed, failed), log[-400:], seconds


def proof_digest(row, proof):
    # Everything a proof reads: the mutant row, the shared include and common folders, the
    # mutant's unit, the proof's own folder and the proof scripts, and the prover's version
    paths = ["rtl/include", "rtl/common", os.path.join("rtl", row[1]), os.path.dirname(proof),
             "dv/mutants/equiv/run.sh", "dv/mutants/equiv/ram_1r1w.v",
             "dv/mutants/equiv/ram_array.v"]
    files = []
    for path in paths:
        full = os.path.join(ROOT, path)
        if os.path.isdir(full):
            for folder, _, names in os.walk(full):
                files += [os.path.join(folder, name) for name in names]
        elif os.path.isfile(full):
            files.append(full)
    digest = hashlib.sha256("\t".join(row).encode())
    for name in sorted(set(files)):
        digest.update(os.path.relpath(name, ROOT).encode())
        with open(name, "rb") as handle:
            digest.update(handle.read())
    version = subprocess.run(["yosys", "-V"], capture_output=True, text=True).stdout
    digest.update(version.encode())
    return digest.hexdigest()


def prove_one(row, proof, recorded):
    # A row in equivalent.tsv has no test that can fail, so its proof is run instead. A proof
    # whose inputs are exactly those of its recorded pass is not run again, unless
    # MUTANT_PROVE_ALL=1, because the prover gives the same answer on the same inputs.
    ident = row[0]
    digest = proof_digest(row, proof)
    if recorded.get(ident) == digest and os.environ.get("MUTANT_PROVE_ALL") != "1":
        return ident, "proved, inputs as at its recorded pass", "", 0
    start = time.time()
    try:
        result = subprocess.run(["bash", "dv/mutants/equiv/run.sh", ident], cwd=ROOT,
                                capture_output=True, text=True, timeout=PROOF_LIMIT,
                                env=dict(os.environ, EQY_JOBS="2"))
    except subprocess.TimeoutExpired:
        return ident, "proof time-out", "", PROOF_LIMIT
    seconds = time.time() - start
    if result.returncode != 0:
        return ident, "proof failed", result.stdout[-400:], seconds
    with open(os.path.join(WORK, "proofs.tsv"), "a") as handle:
        handle.write("%s\t%s\n" % (ident, digest))
    return ident, "proved", "", seconds


def main():
    args = sys.argv[1:]
    if len(args) == 3 and args[0] == "--apply":
        rows = [row for row in read_rows("mutants.tsv") if row[0] == args[1]]
        return 0 if rows and apply_mutant(rows[0], args[2]) else 1
    whole_suite = bool(args) and args[0] == "--suite"
    if whole_suite:
        args = args[1:]

    admitted = {line.strip() for line in open(os.path.join(HERE, "admitted.txt"))
                if line.strip() and not line.startswith("#")}
    waived = {row[0]: row[1] for row in read_rows("waivers.tsv")}
    if len(waived) > 2:
        print("more than two waived mutants")
        print("0 passed, 1 failed")
        return 1
    equivalent = {row[0]: row[2] for row in read_rows("equivalent.tsv")}
    recorded = {row[0]: row[1] for row in read_rows("proofs.tsv")}
    known = {row[0]: row[1] for row in read_rows("known_issues.tsv")}
    rows = [row for row in read_rows("mutants.tsv") if row[1] in admitted]

    # Mutant ids on the command line run those rows alone, waived ones included
    chosen = set(args)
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
    if os.path.exists(os.path.join(WORK, "proofs.tsv")):
        os.remove(os.path.join(WORK, "proofs.tsv"))
    jobs = max(1, int(os.environ.get("JOBS", os.cpu_count() or 1)))
    passed = 0
    failed = 0
    known_count = 0
    outcomes = {}
    start = time.time()

    # Waived survivors are listed, not run, unless named
    to_run = []
    for row in rows:
        if row[0] in waived and not chosen and not whole_suite:
            outcomes[row[0]] = ("waived, not run", "", 0)
        else:
            to_run.append(row)

    # Longest first: the send queue builds take longest
    to_run.sort(key=lambda row: row[1] != "sq")
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        work = [pool.submit(prove_one, row, equivalent[row[0]], recorded) if row[0] in equivalent
                else pool.submit(run_one, row, whole_suite) for row in to_run]
        for future in concurrent.futures.as_completed(work):
            ident, outcome, detail, seconds = future.result()
            outcomes[ident] = (outcome, detail, seconds)

    for row in rows:
        ident = row[0]
        outcome, detail, seconds = outcomes[ident]
        note = ""
        if outcome in ("survived", "waived, not run") and ident in waived:
            note = " (waived: %s)" % waived[ident]
            passed += 1
        elif outcome == "killed" or outcome.startswith("proved"):
            passed += 1
        elif ident in known:
            note = " (known issue: %s)" % known[ident]
            known_count += 1
        else:
            failed += 1
        test = "" if ident in equivalent else " by " + row[8]
        if outcome.startswith("waived"):
            test = ""
        print("%s %s%s%s, %d s" % (ident, outcome, test if outcome == "killed" else "", note,
                                   seconds), flush=True)
        if detail:
            print(detail)
    print("wall time %d s with %d jobs" % (time.time() - start, jobs))
    if known_count:
        print("%d known issues" % known_count)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
