"""Deadline, step limit and reset pulse cases."""

import random

from gen_cases import Case, frame, le32_message, le32_packet, lines_of, pair_case, timed_line


def quota_request_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "quota_request")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    # Send units 100 and 101, lose 102 and 103, then send twelve packets of six adds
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


def step_limit_case(out, build, seed, packets=48):
    rng = random.Random(seed)
    case = Case(out, build, "step_limit")
    case.params["first_seq"] = 1
    case.feed(0, "le32")

    # Space the packets of six messages so that one engine keeps up at a limit of 64
    payloads = []
    unit = 1
    for _ in range(packets):
        payloads.append(le32_packet(7, unit, [le32_message(rng.choice("ade"), rng) for _ in range(6)]))
        unit += 6
    line_a, _ = lines_of(build, 0)
    case.nano = True
    timed_line(case, line_a, [frame(0, "A", p) for p in payloads], [600 * n for n in range(packets)])
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        base = seed + (0 if build == "large" else 1000)
        quota_request_case(out, build, base + 1)
        step_limit_case(out, build, base + 2)
        pair_case(out, build, "reset_pulse", "bin64", base + 3, packets=150,
                  feeds=(0, 1) if build == "large" else (0,))
