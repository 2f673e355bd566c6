"""Packets that end short ahead of packets decided after their last record."""

import random
import struct

from gen_cases import Case, bin64_packet, frame, lines_of
from gen_order import hdr20_packet

SESSION = 7
BROKEN_LENGTH = 1


def long_message(rng, length):
    """A bin64 add of 100 to 120 bytes, its length field covering the padding."""
    instrument = rng.randrange(1, 1 << 32)
    ident = rng.randrange(1, 1 << 63)
    price = rng.randrange(-(1 << 40), 1 << 40)
    quantity = rng.randrange(1, 1 << 32)
    head = struct.pack(">HBBIQqII", length, 0x41, rng.choice(b"BS"), instrument, ident, price, quantity, 0)
    return head + bytes(rng.randrange(256) for _ in range(length - len(head)))


def messages(rng, count, lengths=None):
    lengths = lengths or [rng.randint(100, 120) for _ in range(count)]
    return [long_message(rng, length) for length in lengths]


def broken(messages_in, cut, length=BROKEN_LENGTH):
    """Give message cut a length of one byte by default, shorter than its own two-byte length field."""
    result = [bytearray(m) for m in messages_in]
    result[cut][0:2] = length.to_bytes(2, "big")
    return [bytes(m) for m in result]


class Plan:
    """Frames of lines A and B in sending order, each named for the test."""

    def __init__(self, case, build):
        self.case = case
        self.build = build
        self.frames = {"A": [], "B": []}

    def add(self, side, name, payload):
        self.case.params[name] = f"{'AB'.index(side)}:{len(self.frames[side])}"
        self.frames[side].append(frame(0, side, payload))

    def write(self):
        line_a, line_b = lines_of(self.build, 0)
        self.case.line(line_a, self.frames["A"])
        self.case.line(line_b, self.frames["B"])
        self.case.write()


def prefix(plan, rng, packet, first, packets=3, count=4):
    for n in range(packets):
        plan.add("A", f"prefix{n}", packet(first + n * count, messages(rng, count)))
    return first + packets * count


def behind_case(out, build, seed, name, x_count, x_lengths=None):
    """B's packet X breaks at its first message while stored behind a gap, Y of A is stored behind X."""
    rng = random.Random(seed)
    case = Case(out, build, name)
    case.feed(0, "bin64")
    plan = Plan(case, build)
    first = 0x5000 if build == "large" else 0x6000
    u = prefix(plan, rng, lambda unit, m: hdr20_packet(SESSION, unit, m), first)
    x_end = u + 2 + x_count
    good = {
        "x": messages(rng, x_count, x_lengths),
        "y": messages(rng, 2),
        "fill": messages(rng, 2),
        "z": messages(rng, 4),
    }
    plan.add("B", "x", hdr20_packet(SESSION, u + 2, broken(good["x"], 0)))
    plan.add("A", "y", hdr20_packet(SESSION, x_end, good["y"]))
    plan.add("B", "fill", hdr20_packet(SESSION, u, good["fill"]))
    plan.add("A", "z", hdr20_packet(SESSION, x_end + 2, good["z"]))

    # B sends X, Y and Z again in three packets, cut at other places
    again = good["x"] + good["y"] + good["z"]
    cuts = (0, 6, x_count, len(again))
    for n in range(3):
        plan.add("B", f"again{n}", hdr20_packet(SESSION, u + 2 + cuts[n], again[cuts[n]:cuts[n + 1]]))
    case.params["u"] = u
    case.params["x_units"] = x_count
    plan.write()


def cut_case(out, build, seed):
    """A's long packet S, emitted in cut-through, breaks at its tenth of 18 messages, once with a zero length."""
    rng = random.Random(seed)
    case = Case(out, build, "short_end_cut")
    case.feed(0, "bin64")
    plan = Plan(case, build)
    first = 0x7000 if build == "large" else 0x8000
    v = prefix(plan, rng, lambda unit, m: hdr20_packet(SESSION, unit, m), first)
    cut, count = 9, 18
    s_good = messages(rng, count)
    n_good = messages(rng, 4)
    plan.add("A", "s", hdr20_packet(SESSION, v, broken(s_good, cut)))
    plan.add("A", "s_zero", hdr20_packet(SESSION, v, broken(s_good, cut, 0)))

    # The next packet comes from either line, and the other line sends the given-back units again
    for side in "AB":
        plan.add(side, f"next_{side}", hdr20_packet(SESSION, v + count, n_good))
    again = s_good[cut:] + n_good
    for side in "AB":
        plan.add(side, f"again0_{side}", hdr20_packet(SESSION, v + cut, again[:5]))
        plan.add(side, f"again1_{side}", hdr20_packet(SESSION, v + cut + 5, again[5:]))
    case.params["v"] = v
    case.params["cut"] = cut
    case.params["s_units"] = count
    plan.write()


def zero_error_case(out, build, seed):
    """A's packet S of 12 units has a zero length in its second message, and B sends S whole."""
    rng = random.Random(seed)
    case = Case(out, build, "short_end_zero")
    case.feed(0, "bin64")
    plan = Plan(case, build)
    v = prefix(plan, rng, lambda unit, m: hdr20_packet(SESSION, unit, m), 8992)
    cut, count = 1, 12
    s_good = messages(rng, count)
    plan.add("A", "s", hdr20_packet(SESSION, v, broken(s_good, cut, 0)))
    plan.add("B", "again", hdr20_packet(SESSION, v, s_good))
    case.params["v"] = v
    case.params["cut"] = cut
    case.params["s_units"] = count
    plan.write()


def packet_case(out, build, seed):
    """Per-packet numbering: X breaks at its first message in round 0 and at its sixth in round 1."""
    rng = random.Random(seed)
    case = Case(out, build, "short_end_packet")
    case.feed(0, "bin64")
    plan = Plan(case, build)
    first = 0x9000 if build == "large" else 0xA000
    u = prefix(plan, rng, lambda unit, m: bin64_packet(SESSION, unit, m), first, count=1)
    for round_number, cut in enumerate((0, 5)):
        good = {"x": messages(rng, 12), "y": messages(rng, 3), "fill": messages(rng, 2), "z": messages(rng, 4)}
        plan.add("B", f"x{round_number}", bin64_packet(SESSION, u + 1, broken(good["x"], cut)))
        plan.add("A", f"y{round_number}", bin64_packet(SESSION, u + 2, good["y"]))
        plan.add("B", f"fill{round_number}", bin64_packet(SESSION, u, good["fill"]))
        plan.add("A", f"z{round_number}", bin64_packet(SESSION, u + 3, good["z"]))
        for n, key in enumerate(("x", "y", "z")):
            plan.add("B", f"again{round_number}_{n}", bin64_packet(SESSION, u + 1 + n, good[key]))
        case.params[f"u{round_number}"] = u
        case.params[f"cut{round_number}"] = cut
        u += 4
    plan.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        base = seed + (0 if build == "large" else 1000)
        behind_case(out, build, base + 1, "short_end", 12)
        behind_case(out, build, base + 2, "short_end_long", 18, [113] * 12 + [112] * 6)
        cut_case(out, build, base + 3)
        packet_case(out, build, base + 4)
        zero_error_case(out, build, base + 5)
