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
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "notes"]
BANNER = "# Deliberate one-line test bugs, each applied only to a copy of the tree by dv/mutants/run.sh\n"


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


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="", encoding="utf-8") as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def write_table(path, rows):
    with open(path, "w", newline="", encoding="utf-8") as handle:
        handle.write(BANNER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def relocate(args):
    rows = read_table(args.table)
    wanted = set(args.id or [])
    refused = 0
    moved = 0
    for row in rows:
        if wanted and row["id"] not in wanted:
            continue

        # Find the drawn text on exactly one line of its file
        if not os.path.exists(row["file"]):
            print(f"row {row['id']}: {row['file']} is gone, refused")
            refused += 1
            continue
        with open(row["file"], encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
            continue
        found = [number for number, text in enumerate(lines, start=1) if text.strip() == row["old"]]
        if len(found) != 1:
            where = ", ".join(str(number) for number in found) or "no line"
            print(f"row {row['id']}: the drawn text is on {where} of {row['file']}, refused")
            refused += 1
            continue
        if str(found[0]) != row["line"]:
            print(f"row {row['id']}: {row['file']} line {row['line']} moved to {found[0]}")
            row["line"] = str(found[0])
            moved += 1

    # Leave the table as it was if any row could not be placed
    if refused:
        print(f"table {args.table}: {refused} rows refused, nothing written")
        return 1
    write_table(args.table, rows)
    print(f"table {args.table}: {moved} rows moved")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--relocate", action="store_true",
                        help="find each row's line again by its drawn text")
    parser.add_argument("--id", action="append", help="row to relocate, all rows if none")
    parser.add_argument("--unit", action="append", help="name:test:file[,file...], where the test may contain colons")
    parser.add_argument("--count", type=int, help="mutants per unit")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.relocate:
        return relocate(args)
    if not args.unit or args.count is None:
        parser.error("a draw needs --unit and --count")

    existing = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)

    added = []
    for spec in args.unit:
        # The test may hold colons itself (top:small:name), the file list never does
        name, rest = spec.split(":", 1)
        test, files = rest.rsplit(":", 1)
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

    write_table(args.table, existing + added)
    print(f"table {args.table}: {len(existing)} kept, {len(added)} added")
    return 0


if __name__ == "__main__":
    sys.exit(main())
