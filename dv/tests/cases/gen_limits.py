"""Deadline, step limit and reset pulse cases."""

import random

from gen_cases import Case, frame, le32_message, le32_packet, lines_of, timed_line


def quota_request_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "quota_request")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    # Units 100 and 101, the lost 102 and 103, then twelve packets of six adds
    counts = [2, 2] + [6] * 12
    firsts = [100 + sum(counts[:n]) for n in range(len(counts))]
    good = [le32_packet(7, firsts[n], [le32_message("a", rng) for _ in range(counts[n])])
            for n in range(len(counts))]
    sent = [n for n in range(len(counts)) if n != 1]
    times = [0] + [100 * (n - 1) + 300 for n in sent[1:]]
    line_a, _ = lines_of(build, 0)
    case.nano = True
    timed_line(case, line_a, [frame(0, "A", good[n]) for n in sent], times)
    case.copies[0] = [frame(0, "A", p) for p in good]
    case.params["lost_first"] = firsts[1]
    case.params["lost_count"] = counts[1]
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        base = seed + (0 if build == "large" else 1000)
        quota_request_case(out, build, base + 1)
