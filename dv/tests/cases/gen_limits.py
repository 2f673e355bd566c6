"""Deadline, step limit and reset pulse cases."""

import random

from scapy.all import Ether

from gen_cases import (Case, bin64_message, bin64_packet, frame, le32_message, le32_packet, lines_of, pair_case,
                       timed_line)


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


def padded(packet):
    """Pad a frame to the 60-byte Ethernet minimum, as a MAC delivers it without FCS."""
    data = bytes(packet)
    return Ether(data + bytes(max(0, 60 - len(data))))


def reset_empty_case(out, build, seed, packets=40):
    rng = random.Random(seed)
    case = Case(out, build, "reset_empty")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")
    line_a, line_b = lines_of(build, 0)

    # Open each line with an empty payload, bare on A and padded on B
    payloads = [bin64_packet(7, 1 + n, [bin64_message(rng.choice("AXT"), rng) for _ in range(rng.randint(1, 4))])
                for n in range(packets)]
    a_frames = [frame(0, "A", b"")] + [frame(0, "A", p) for p in payloads]
    b_frames = [padded(frame(0, "B", b""))] + [frame(0, "B", p) for p in payloads]
    case.params["short_from"] = len(a_frames)

    # Follow with payloads shorter than the 16-byte header, sent after a second reset
    a_frames += [frame(0, "A", payloads[0][:10]), frame(0, "A", payloads[1][:15])]
    b_frames += [padded(frame(0, "B", payloads[0][:1])), frame(0, "B", payloads[1][:15])]
    case.line(line_a, a_frames, spacing_us=1.0)
    case.line(line_b, b_frames, spacing_us=1.0)
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        base = seed + (0 if build == "large" else 1000)
        quota_request_case(out, build, base + 1)
        step_limit_case(out, build, base + 2)
        pair_case(out, build, "reset_pulse", "bin64", base + 3, packets=150,
                  feeds=(0, 1) if build == "large" else (0,))
        reset_empty_case(out, build, base + 4)
        pair_case(out, build, "abandon_after_request", "bin64", base + 5, packets=40, most=2,
                  feeds=(0, 1) if build == "large" else (0,))
