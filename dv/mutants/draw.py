#!/usr/bin/env python3
"""Draw mutant lines from the RTL of some units and append them to the table."""
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r"(?<![<>=!])>=", ">"),
    ("lt_to_le", r"(?<![<>=!])< (?!=)", "<= "),
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus_to_plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w(])(?!=)", ""),
    ("bitand_to_bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
]

DECLARATION = re.compile(r"^\s*(input|output|wire|reg|localparam|parameter|integer|genvar|`|//|module|endmodule|end\b|begin\b|else\s*$)")
# Loop headers, replication counts and reset branches give faults that do not build
# or that every test catches at once, so they are not drawn
SKIP = re.compile(r"\bfor\s*\(|\{\s*\{|\{\s*\(|\brst_n\b")
CONTROL = re.compile(r"\b(if|case|valid|ready|state|grant|stall|busy|full|empty|done|enable|_en\b|hit|ok)\b|_valid|_ready|_state|_en\b")


def candidates(unit):
    rows = []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".v"):
            continue
        path = os.path.join("rtl", unit, name)
        in_block_comment = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                line = text.rstrip("\n")
                if "/*" in line:
                    in_block_comment = "*/" not in line
                    continue
                if in_block_comment:
                    in_block_comment = "*/" not in line
                    continue
                if DECLARATION.match(line):
                    continue
                code = line.split("//")[0]
                if SKIP.search(code):
                    continue
                for op_name, pattern, _ in OPERATORS:
                    if re.search(pattern, code):
                        rows.append((path, number))
                        break
    return rows


def mutate(line):
    code, sep, comment = line.partition("//")
    for op_name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return op_name, new + sep + comment
    return None, None


def existing():
    seen = set()
    next_id = 1
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for row in handle:
                if row.startswith("#") or not row.strip():
                    continue
                fields = row.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                seen.add((fields[2], int(fields[3])))
                next_id = max(next_id, int(fields[0][1:]) + 1)
    return seen, next_id


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="vidalia")
    args = parser.parse_args()

    seen, next_id = existing()
    new_rows = []
    for unit in args.unit:
        pool = [row for row in candidates(unit) if row not in seen]
        text = {}
        for path, number in pool:
            with open(os.path.join(ROOT, path)) as handle:
                text.setdefault(path, handle.read().split("\n"))
        control = [row for row in pool if CONTROL.search(text[row[0]][row[1] - 1])]
        data = [row for row in pool if row not in control]
        drawn = []
        for group, count in ((control, (args.count + 1) // 2), (data, args.count // 2)):
            listing = "".join("%s:%d\n" % row for row in group)
            drawn += subprocess.run(
                ["bash", "-c", "shuf -n %d --random-source=<(yes %s)" % (count, args.seed)],
                input=listing, capture_output=True, text=True, check=True).stdout.split()
        for item in drawn:
            path, number = item.rsplit(":", 1)
            number = int(number)
            old = text[path][number - 1]
            op_name, new = mutate(old)
            kind = "control" if CONTROL.search(old) else "data"
            test = "dv/unit/%s/run.sh" % unit
            new_rows.append(["M%02d" % next_id, unit, path, str(number), op_name, kind,
                             old.strip(), new.strip(), test])
            next_id += 1

    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs. Each row is one planted fault, applied by dv/mutants/run.py\n")
            handle.write("# to a copy of the RTL and run against its test. The RTL itself never holds them.\n")
            handle.write("\t".join(["id", "unit", "file", "line", "operator", "kind", "old", "new", "test"]) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))


if __name__ == "__main__":
    sys.exit(main())
