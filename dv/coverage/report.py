#!/usr/bin/env python3
"""Coverage figures of the shipped RTL from verilator_coverage output"""

import argparse
import collections
import glob
import os
import re
import sys

THRESHOLD = 90.0
ARM_COMMENTS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def shipped(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/") and path.endswith(".sv")


def unit_of(path):
    return path.split("/")[1]


def fail(message):
    print(f"coverage: {message}")
    print("coverage: FAIL")
    sys.exit(1)


# Read the exclusions, one file, line or range, anchor text and reason each.
# The anchor must still start the range, so that an edit that moves the lines
# fails the check rather than excluding other code.
def read_exclusions(path):
    ranges = collections.defaultdict(list)
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S+)\s+(\S.*)", text)
        if not match or not os.path.isfile(match.group(1)):
            fail(f"{path}:{number}: needs a file, a line or range, an anchor and a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        source = open(match.group(1)).read().split("\n")
        if last > len(source) or match.group(4) not in source[first - 1]:
            fail(f"{path}:{number}: line {first} of {match.group(1)} no longer holds '{match.group(4)}'")
        ranges[match.group(1)].append((first, last))
    return ranges


def excluded(ranges, path, line):
    return any(first <= line <= last for first, last in ranges.get(path, []))


# Read the known misses, a name and a reason each
def read_known(path):
    known = {}
    for text in open(path):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        known[name] = reason.strip()
    return known


# Parse the lcov lines that verilator_coverage wrote
def read_lines(info):
    lines = {}
    path = None
    for number, text in enumerate(open(info), 1):
        text = text.rstrip("\n")
        if text.startswith("SF:"):
            path = text[3:]
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[(path, int(line))] = lines.get((path, int(line)), 0) + int(count)
        elif text == "end_of_record" or text.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:")):
            continue
        else:
            fail(f"{info}:{number}: unparsed line '{text}'")
    return lines


# Parse the merged data file into branch arms and cover properties
def read_points(data):
    arms = collections.Counter()
    properties = collections.Counter()
    for number, text in enumerate(open(data, encoding="latin-1"), 1):
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
        if not match:
            fail(f"{data}:{number}: unparsed line")
        keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        count = int(match.group(2))
        kind = keys.get("t", "")
        if kind == "user" or keys.get("page", "").startswith("v_user"):
            properties[keys["o"]] += count
        elif kind in ("line", "branch") and keys["o"] in ARM_COMMENTS:
            arms[(keys["f"], int(keys["l"]), keys.get("n", ""), keys["o"])] += count
        elif kind != "line" or keys["o"] != "block":
            fail(f"{data}:{number}: point of unknown kind '{kind} {keys.get('o', '')}'")
    return arms, properties


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    return f"{percent(hit, total):5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--records", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--lowest", type=int, default=15)
    args = parser.parse_args()

    ranges = read_exclusions(args.exclusions)
    known = read_known(args.known)
    lines = read_lines(args.info)
    arms, properties = read_points(args.data)

    # Count lines and arms per unit
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    dropped = 0
    for (path, line), count in sorted(lines.items()):
        if not shipped(path):
            continue
        if excluded(ranges, path, line):
            dropped += 1
            continue
        for table, key in ((totals, unit_of(path)), (totals, "all"), (files, path)):
            table[key][0] += 1
            table[key][1] += count > 0
        if count == 0:
            missed.append((path, line))
    missed_arms = collections.defaultdict(list)
    for (path, line, _, comment), count in sorted(arms.items()):
        if not shipped(path):
            continue
        if excluded(ranges, path, line):
            dropped += 1
            continue
        for table, key in ((totals, unit_of(path)), (totals, "all"), (files, path)):
            table[key][2] += 1
            table[key][3] += count > 0
        if count == 0:
            missed_arms[path].append(f"{line} {comment}")
    if totals["all"][0] == 0 or totals["all"][2] == 0:
        fail("no line or branch point of the shipped RTL in the data")

    # Print the unit table
    print(f"coverage: {dropped} points excluded by {args.exclusions}")
    print(f"coverage: {'unit':<10} {'lines':>16} {'branch arms':>18}")
    for unit in sorted(totals, key=lambda name: (name == "all", name)):
        line_total, line_hit, arm_total, arm_hit = totals[unit]
        print(f"coverage: {unit:<10} {line_hit:>6}/{line_total:<6} {shown(line_hit, line_total)}"
              f" {arm_hit:>6}/{arm_total:<6} {shown(arm_hit, arm_total)}")

    # Print the least covered files and their unreached lines
    print(f"coverage: files with the most unreached lines and arms")
    ranked = sorted(files.items(), key=lambda item: (item[1][0] - item[1][1], item[1][2] - item[1][3]), reverse=True)
    for path, (line_total, line_hit, arm_total, arm_hit) in ranked[: args.lowest]:
        if line_hit == line_total and arm_hit == arm_total:
            break
        unreached = [str(line) for name, line in missed if name == path]
        print(f"coverage:   {path} lines {line_hit}/{line_total}, arms {arm_hit}/{arm_total},"
              f" unreached lines {','.join(unreached[:24]) or 'none'}{' ...' if len(unreached) > 24 else ''}")
        arms_left = missed_arms[path]
        if arms_left:
            print(f"coverage:     unreached arms {', '.join(arms_left[:12])}{' ...' if len(arms_left) > 12 else ''}")

    # Sum the harness record counters of every top-level test
    records = collections.Counter()
    for path in glob.glob(os.path.join(args.records, "*.txt")):
        for number, text in enumerate(open(path), 1):
            match = re.fullmatch(r"(\w+) (\d+)\n?", text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            records[match.group(1)] += int(match.group(2))
    if not records:
        fail(f"no record counters in {args.records}")

    # Judge every figure and cover point against the known misses
    results = []
    for name, index in (("lines", 1), ("branches", 3)):
        total = totals["all"][index - 1]
        figure = percent(totals["all"][index], total)
        under = [unit for unit in totals if unit != "all" and percent(totals[unit][index], totals[unit][index - 1]) < THRESHOLD]
        detail = f"{figure:.1f}% against {THRESHOLD:.0f}%" + (f", units under it: {' '.join(sorted(under))}" if under else "")
        results.append((f"figure/{name}", figure >= THRESHOLD, detail))
    for number, text in enumerate(open(args.points), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split()
        if len(fields) != 3 or fields[1] not in ("record", "property"):
            fail(f"{args.points}:{number}: needs a point, record or property, and a counter name")
        name, source, counter = fields
        if source == "property" and counter not in properties:
            fail(f"{args.points}:{number}: no cover property {counter} in the data")
        hits = records[counter] if source == "record" else properties[counter]
        results.append((f"point/{name}", hits > 0, f"{hits} hits"))

    unlisted = 0
    for name, passed, detail in results:
        reason = known.get(name)
        if passed:
            note = " (listed as a known issue, a candidate to take off the list)" if reason else ""
            print(f"PASS {name} {detail}{note}")
        elif reason:
            print(f"FAIL {name} {detail} (known issue: {reason})")
        else:
            print(f"FAIL {name} {detail}")
            unlisted += 1
    for name in sorted(set(known) - {name for name, _, _ in results}):
        fail(f"known issue {name} names no figure or cover point")
    passed = sum(1 for _, ok, _ in results if ok)
    print(f"{passed} passed, {len(results) - passed} failed")
    sys.exit(1 if unlisted else 0)


if __name__ == "__main__":
    main()
