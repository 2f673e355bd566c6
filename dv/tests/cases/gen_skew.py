"""Skewed line pairs at line rate with a long held drain."""

import random

from gen_cases import Case, frame, stop_bit, stopbit_packet
from gen_targets import line_pair, stopbit_order

SHORTEST = 8
LONGEST = 56


def padded_message(rng):
    """A stopbit order of 8 to 56 bytes, its fields followed by zero bytes."""
    length = rng.randint(SHORTEST, LONGEST)

    # Long messages are mostly new orders, of at most 23 bytes before padding
    if length >= 24 and rng.random() < 0.7:
        body = bytearray(stopbit_order(rng, False))
    else:
        fields = stop_bit(rng.randrange(1, 1 << 14)) + stop_bit(rng.randrange(1, 1 << 28))
        body = bytearray([0, 0x43]) + fields
    body += bytes(length - len(body))
    body[0] = length
    return bytes(body)


def skew_drain_case(out, build, seed, packets):
    rng = random.Random(seed)
    case = Case(out, build, "skew_drain")
    case.nano = True
    case.params["first_seq"] = 1
    feeds = range(4) if build == "large" else range(1)
    gbps = 25.0 if build == "large" else 10.0
    for feed in feeds:
        case.feed(feed, "stopbit")

        # One to five messages a packet, back to back at line rate on both lines
        payloads = []
        unit = 1
        for _ in range(packets):
            messages = [padded_message(rng) for _ in range(rng.randint(1, 5))]
            payloads.append(stopbit_packet(7, unit, messages))
            unit += len(messages)
        line_pair(case, build, feed, payloads, gbps)
        case.copies[feed] = [frame(feed, "A", p) for p in payloads]

    # Feed 0 loses a frame on both lines twice. A alone loses the frames that
    # start at the given cycles after the drain behind each of them begins.
    case.params["hold"] = 3000
    case.params["abandon"] = 4500
    case.params["b_skew_cycles"] = 100
    case.params["first_lost_both"] = 40
    case.params["next_lost_both_after"] = 3000
    case.params["a_lost_after"] = "100,800,1000,1200"
    case.params["tail_cycles"] = 3000
    case.write()


def quota_feeds(case, build, rng, packets, first):
    """Four feeds of one to five messages a packet, numbered from first, at 25 Gb/s on both lines."""
    case.nano = True
    case.params["first_seq"] = first
    for feed in range(4):
        case.feed(feed, "stopbit")
        payloads = []
        unit = first
        for _ in range(packets):
            messages = [padded_message(rng) for _ in range(rng.randint(1, 5))]
            payloads.append(stopbit_packet(7, unit, messages))
            unit += len(messages)
        line_pair(case, build, feed, payloads, 25.0)
        case.copies[feed] = [frame(feed, "A", p) for p in payloads]


def quota_drain_case(out, build, seed, packets):
    rng = random.Random(seed)
    case = Case(out, build, "quota_drain")
    quota_feeds(case, build, rng, packets, 1)

    # Feed 0 loses two frames on both lines, so that two quota declarations
    # follow each other. A alone then loses two frames this far apart, placed
    # by the test from the frames' store blocks just ahead of the second
    # crossing. The publish-through run holds its gaps for longer than the
    # first crossing takes, so that the quota declarations publish them.
    case.params["hold"] = 3000
    case.params["publish_hold"] = 12000
    case.params["abandon"] = 20000
    case.params["b_skew_cycles"] = 100
    case.params["lost_both"] = "40,100"
    case.params["a_only_apart"] = 2
    case.params["tail_frames"] = 300
    case.write()


def quota_fill_case(out, build, seed, packets):
    rng = random.Random(seed)
    case = Case(out, build, "quota_fill")
    quota_feeds(case, build, rng, packets, 500)

    # Feed 0 loses two frames on both lines. A alone loses the frame that
    # starts once HELD comes within held_margin blocks of HIGH_WATER behind
    # the second gap, as the test reads it.
    case.params["hold"] = 12000
    case.params["abandon"] = 20000
    case.params["b_skew_cycles"] = 100
    case.params["lost_both"] = "40,100"
    case.params["held_margin"] = 6
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        skew_drain_case(out, build, seed + (0 if build == "large" else 1000), 800 if build == "large" else 340)

    # Write the quota drain case for the large build only, because at 10 Gb/s
    # B's copy cannot end within a few cycles of a later store of A
    quota_drain_case(out, "large", seed + 2000, 900)
    quota_fill_case(out, "large", seed + 3000, 900)
