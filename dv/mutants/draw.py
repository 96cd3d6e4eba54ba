#!/usr/bin/env python3
"""Draws mutant lines for one unit and appends them to the mutant table."""
import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys

# fixed operator list, tried in this order on a drawn line
CONTROL_OPS = [
    ("&&", "||"),
    ("||", "&&"),
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("if (!", "if ("),
]
DATA_OPS = [
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("<< 1", "<< 2"),
    (">> 1", ">> 2"),
]

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]


def candidate_lines(path):
    keep = []
    in_check = False
    with open(path) as source:
        for number, text in enumerate(source, start=1):
            stripped = text.strip()
            if stripped.startswith("//") or not stripped:
                continue
            # assertions and their helper logic are checks, not logic under test
            if in_check or re.search(r"\bassert\b|\bassume\b|\bcover\b|\bproperty\b|\$error"
                                     r"|\$fatal|\bchk_|\|->|\|=>", stripped):
                in_check = not stripped.endswith(";")
                continue
            if stripped.startswith(("import", "parameter", "localparam", "module", "typedef")):
                continue
            # an inverted asynchronous reset test is not synthesizable, so it never builds
            if "rst_n" in stripped:
                continue
            for klass, ops in (("control", CONTROL_OPS), ("data", DATA_OPS)):
                for old, new in ops:
                    if old in stripped:
                        keep.append((number, klass, old, new, stripped))
                        break
                else:
                    continue
                break
    return keep


def shuffled(items, seed):
    # lines are drawn with shuf from a fixed random source, so a draw is repeatable
    source = os.path.join(os.environ.get("BUILD", "build"), "mutants", "random-" + seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        block = hashlib.sha256(seed.encode()).digest()
        for _ in range(65536):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    numbers = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source], input=numbers,
                            capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="make target that must fail")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--seed", default="alford")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])

    lines = []
    for path in args.files:
        lines += [(path,) + item for item in candidate_lines(path)]
    wanted = {"control": args.control, "data": args.data}
    for path, number, klass, old, new, text in shuffled(lines, args.seed + args.unit):
        if wanted[klass] == 0 or (path, str(number)) in taken:
            continue
        wanted[klass] -= 1
        rows.append({"id": str(next_id), "unit": args.unit, "file": path, "line": str(number),
                     "class": klass, "old": text,
                     "new": text.replace(old, new, 1), "test": args.test})
        next_id += 1
    if any(wanted.values()):
        print("not enough candidate lines for", args.unit, wanted, file=sys.stderr)
        return 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
