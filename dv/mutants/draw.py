#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table."""

import argparse
import csv
import os
import re
import subprocess
import sys

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", "<"),
    ("<=", ">"),
    (" < ", " >= "),
    (" > ", " <= "),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|last|first|full|empty|busy|pop|push|take|grant)\b|==|!=")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|end|begin|else\s*$|assert|cover|bind|\)|\()")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]


ASSIGNMENT = re.compile(r"^(\s*[A-Za-z_][\w.\[\]:' ]*?(<=|=)(?!=))")


def candidates(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            body = text.rstrip("\n")
            if not body.strip() or SKIP.match(body) or "=" not in body and "if" not in body:
                continue
            # Mutate only the right-hand side of an assignment
            match = ASSIGNMENT.match(body)
            split = match.end() if match else 0
            for old, new in OPERATORS:
                if old in body[split:]:
                    rows.append((number, body, old, new, split))
                    break
    return rows


def shuffled(items, seed):
    # Draw with shuf so the order is reproducible from the seed alone
    source = f"/tmp/pfh_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    os.unlink(source)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", action="append", required=True,
                        help="name:test:file[,file...]")
    parser.add_argument("--count", type=int, required=True, help="mutants per unit")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table, newline="", encoding="utf-8") as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)

    added = []
    for spec in args.unit:
        name, test, files = spec.split(":", 2)
        pool = {}
        for path in files.split(","):
            for number, body, old, new, split in candidates(path):
                if (path, str(number)) in taken:
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                pool.setdefault(kind, []).append(f"{path}\t{number}\t{old}\t{new}\t{split}")
        # Draw half the unit's share from control lines
        want = {"control": (args.count + 1) // 2, "data": args.count // 2}
        for kind in ("control", "data"):
            picks = shuffled(pool.get(kind, []), args.seed + next_id)[: want[kind]]
            for pick in picks:
                path, number, old, new, split = pick.split("\t")
                with open(path, encoding="utf-8") as handle:
                    line_text = handle.read().splitlines()[int(number) - 1]
                head, tail = line_text[: int(split)], line_text[int(split):]
                mutated = head + tail.replace(old, new, 1)
                added.append({"id": str(next_id), "unit": name, "file": path, "line": number,
                              "class": kind, "old": line_text.strip(),
                              "new": mutated.strip(), "test": test})
                next_id += 1
                print(f"drew {name} {kind} {path}:{number}")

    with open(args.table, "w", newline="", encoding="utf-8") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing + added)
    print(f"table {args.table}: {len(existing)} kept, {len(added)} added")
    return 0


if __name__ == "__main__":
    sys.exit(main())
