#!/usr/bin/env python3
"""Top-level test cases: pcaps of the team wire formats."""

import argparse
import os
import random
import struct
import sys

from scapy.all import IP, UDP, Dot1AD, Dot1Q, Ether, Raw, wrpcap

# Addressing of feed f, side A or B
def group(feed, side):
    return f"239.{1 if side == 'A' else 2}.0.{feed + 1}"


def port(feed):
    return 20000 + feed


def lines_of(build, feed):
    return (2 * feed, 2 * feed + 1) if build == "large" else (0, 1)


def frame(feed, side, payload, vlans=(), bad_checksum=False, dst_group=None, dst_port=None):
    destination = dst_group or group(feed, side)
    last = int(destination.split(".")[3])
    packet = Ether(src="02:00:00:00:00:01", dst=f"01:00:5e:00:00:{last:02x}")
    for index, tag in enumerate(vlans):
        packet = packet / (Dot1AD(vlan=tag) if index == 0 and len(vlans) == 2 else Dot1Q(vlan=tag))
    ip = IP(src="10.0.0.1", dst=destination, ttl=8)
    if bad_checksum:
        ip.chksum = 0x1234
    return packet / ip / UDP(sport=40000, dport=dst_port or port(feed)) / Raw(payload)


# Format bin64: big-endian, 64-bit packet sequence, message count
def bin64_message(kind, rng):
    instrument = rng.randrange(1, 1 << 32)
    ident = rng.randrange(1, 1 << 63)
    price = rng.randrange(-(1 << 40), 1 << 40)
    quantity = rng.randrange(1, 1 << 32)
    side = rng.choice(b"BS")
    if kind == "A":
        return struct.pack(">HBBIQqII", 32, 0x41, side, instrument, ident, price, quantity, 0)
    if kind == "X":
        return struct.pack(">HBBIQII", 24, 0x58, 0, instrument, ident, quantity, 0)
    return struct.pack(">HBBIQqIIQ", 40, 0x54, side, instrument, ident, price, quantity, 0,
                       rng.randrange(1 << 64))


def bin64_packet(session, sequence, messages, count=None):
    body = b"".join(messages)
    return struct.pack(">IQI", session, sequence, len(messages) if count is None else count) + body


# Format le32: little-endian, 32-bit message sequence
def le32_message(kind, rng):
    instrument = rng.randrange(1, 1 << 32)
    order = rng.randrange(1, 1 << 63)
    price = rng.randrange(-(1 << 30), 1 << 30)
    quantity = rng.randrange(1, 1 << 32)
    flags = rng.randrange(1 << 16)
    if kind == "a":
        return struct.pack("<BBHQIiIQ", 32, 0x61, flags, order, instrument, price, quantity,
                           rng.randrange(1 << 64))
    if kind == "d":
        return struct.pack("<BBHQI", 16, 0x64, flags, order, instrument)
    return struct.pack("<BBHQIiIQQQ", 48, 0x65, flags, order, instrument, price, quantity,
                       rng.randrange(1 << 64), rng.randrange(1 << 64), rng.randrange(1 << 64))


def le32_packet(session, sequence, messages, count=None):
    body = b"".join(messages)
    return struct.pack("<III", session, sequence & 0xFFFFFFFF,
                       len(messages) if count is None else count) + body


# Format stopbit: stop-bit integers and ASCII prices, 64-bit message sequence
def stop_bit(value):
    groups = []
    while True:
        groups.append(value & 0x7F)
        value >>= 7
        if value == 0:
            break
    groups.reverse()
    groups[-1] |= 0x80
    return bytes(groups)


def stop_ascii(text):
    data = bytearray(text.encode())
    data[-1] |= 0x80
    return bytes(data)


def stopbit_message(kind, rng):
    instrument = rng.randrange(1, 1 << 28)
    order = rng.randrange(1, 1 << 56)
    if kind == "N":
        price = f"{rng.randrange(0, 100000)}.{rng.randrange(0, 10000):04d}"
        fields = (stop_bit(instrument) + stop_bit(order) + stop_bit(rng.randrange(1, 1 << 20)) +
                  stop_ascii(price) + stop_ascii(rng.choice("BS")))
        return bytes([2 + len(fields), 0x4E]) + fields
    fields = stop_bit(instrument) + stop_bit(order)
    return bytes([2 + len(fields), 0x43]) + fields


def stopbit_packet(session, sequence, messages, count=None):
    body = b"".join(messages)
    return struct.pack("<IQI", session, sequence, len(messages) if count is None else count) + body


FORMATS = {
    "bin64": (bin64_message, bin64_packet, "AXT", True),
    "le32": (le32_message, le32_packet, "adae", False),
    "stopbit": (stopbit_message, stopbit_packet, "NNC", False),
}


def stream(fmt, rng, packets, first, session=7, most=4, kinds=None):
    """Payloads of one feed, in sequence order, with their first units."""
    message, packet, default_kinds, per_packet = FORMATS[fmt]
    kinds = kinds or default_kinds
    result = []
    unit = first
    for _ in range(packets):
        messages = [message(rng.choice(kinds), rng) for _ in range(rng.randint(1, most))]
        result.append((unit, packet(session, unit, messages)))
        unit += 1 if per_packet else len(messages)
    return result


class Case:
    def __init__(self, out, build, name):
        self.dir = os.path.join(out, "cases", build, name)
        self.build = build
        self.name = name
        self.lines = {}
        self.copies = {}
        self.feeds = {}
        self.params = {}
        self.match = []
        self.nano = False

    def feed(self, feed, fmt):
        self.feeds[feed] = fmt
        for side in "AB":
            self.match.append((len(self.match), group(feed, side), port(feed), feed, side))

    def line(self, line, frames, spacing_us=0.0):
        for index, item in enumerate(frames):
            item.time = index * spacing_us * 1e-6
        self.lines[line] = frames

    def write(self):
        os.makedirs(self.dir, exist_ok=True)
        with open(os.path.join(self.dir, "case.txt"), "w") as text:
            text.write(f"# generated by gen_cases.py, case {self.name}\n")
            for entry in self.match:
                text.write("match %d %s %d %d %s\n" % entry)
            for feed, fmt in sorted(self.feeds.items()):
                text.write(f"feed {feed} {fmt}\n")
            for line, frames in sorted(self.lines.items()):
                wrpcap(os.path.join(self.dir, f"line{line}.pcap"), frames, nano=self.nano)
                text.write(f"line {line} line{line}.pcap\n")
            for feed, frames in sorted(self.copies.items()):
                for index, item in enumerate(frames):
                    item.time = index * 1e-6
                wrpcap(os.path.join(self.dir, f"feed{feed}.pcap"), frames)
                text.write(f"copy {feed} feed{feed}.pcap\n")
            for key, value in sorted(self.params.items()):
                text.write(f"param {key} {value}\n")
        count = sum(len(frames) for frames in self.lines.values())
        print(f"  {self.build}/{self.name}: {count} frames on {len(self.lines)} lines")


def pair_case(out, build, name, fmt, seed, packets=200, feeds=(0,), first=1, spacing_us=0.0,
              most=4, kinds=None, b_copy=True):
    rng = random.Random(seed)
    case = Case(out, build, name)
    case.params["first_seq"] = first
    for feed in feeds:
        case.feed(feed, fmt)
        payloads = stream(fmt, rng, packets, first, most=most, kinds=kinds)
        line_a, line_b = lines_of(build, feed)
        case.line(line_a, [frame(feed, "A", p) for _, p in payloads], spacing_us)
        if b_copy:
            case.line(line_b, [frame(feed, "B", p) for _, p in payloads], spacing_us)
        case.copies[feed] = [frame(feed, "A", p) for _, p in payloads]
    case.write()


def duplicates_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "duplicates")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")
    payloads = [p for _, p in stream("bin64", rng, 120, 1)]
    a_side, b_side = [], []
    for index, payload in enumerate(payloads):
        a_side.append(payload)
        if index % 17 == 5:
            a_side.append(payload)
        b_side.append(payload)
        if index % 7 == 3:
            b_side.append(payloads[max(0, index - 3)])
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in a_side])
    case.line(line_b, [frame(0, "B", p) for p in b_side])
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.write()


def trim_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "trim")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    kinds = "adae"
    a_side = [le32_packet(7, 100, [le32_message(rng.choice(kinds), rng) for _ in range(5)])]
    b_side = [le32_packet(7, 100, [le32_message(rng.choice(kinds), rng) for _ in range(10)])]
    tail = stream("le32", rng, 20, 110)
    a_side += [p for _, p in tail]
    b_side += [p for _, p in tail]
    line_a, line_b = lines_of(build, 0)

    # B's long packet must arrive after A's short one has been decided
    case.line(line_a, [frame(0, "A", p) for p in a_side], spacing_us=2.0)
    case.line(line_b, [frame(0, "B", p) for p in b_side], spacing_us=2.0)
    case.params["b_delay_cycles"] = 400
    case.copies[0] = [frame(0, "B", p) for p in b_side]
    case.write()


def malformed_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "malformed")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")
    payloads = stream("bin64", rng, 40, 1, kinds="A")
    a_frames = []
    for unit, payload in payloads:
        adds = [bin64_message("A", rng) for _ in range(3)]
        if unit == 5:
            a_frames.append(frame(0, "A", payload, bad_checksum=True))
        elif unit == 10:
            # Count above the messages present, within the bound of 4 x 24 bytes
            a_frames.append(frame(0, "A", bin64_packet(7, unit, adds, count=4)))
        elif unit == 15:
            # Count beyond what the payload could hold at the minimum length
            a_frames.append(frame(0, "A", bin64_packet(7, unit, adds[:2], count=200)))
        elif unit == 20:
            # Count below the messages present
            a_frames.append(frame(0, "A", bin64_packet(7, unit, adds, count=2)))
        elif unit == 25:
            # Payload shorter than HDR_LEN
            a_frames.append(frame(0, "A", payload[:10]))
        else:
            a_frames.append(frame(0, "A", payload))
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, a_frames, spacing_us=1.0)
    case.line(line_b, [frame(0, "B", p) for _, p in payloads], spacing_us=1.0)
    case.params["b_delay_cycles"] = 300
    case.copies[0] = [frame(0, "A", p) for _, p in payloads]
    case.write()


def two_ranges_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "two_ranges")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    messages = [le32_message(rng.choice("adae"), rng) for _ in range(10)]
    a_side = [le32_packet(7, 100 + 2 * i, messages[2 * i:2 * i + 2]) for i in range(5) if i not in (1, 3)]
    b_side = [le32_packet(7, 100, messages)]
    tail = stream("le32", rng, 20, 110)
    a_side += [p for _, p in tail]
    b_side += [p for _, p in tail]
    line_a, line_b = lines_of(build, 0)

    # A packs two units a packet and loses 102 to 103 and 106 to 107
    case.line(line_a, [frame(0, "A", p) for p in a_side], spacing_us=1.0)
    case.line(line_b, [frame(0, "B", p) for p in b_side], spacing_us=1.0)
    case.params["b_delay_cycles"] = 2000
    case.copies[0] = [frame(0, "B", p) for p in b_side]
    case.write()


def session_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "session_change")
    case.params["first_seq"] = 1
    case.feed(0, "le32")
    old = stream("le32", rng, 30, 1, session=7)
    new = stream("le32", rng, 30, 1, session=9)
    line_a, line_b = lines_of(build, 0)

    # Both lines lose the same old-session packet, so data is held at the change
    frames_a = [frame(0, "A", p) for i, (_, p) in enumerate(old + new) if i != 27]
    frames_b = [frame(0, "B", p) for i, (_, p) in enumerate(old + new) if i != 27]
    case.line(line_a, frames_a, spacing_us=0.5)
    case.line(line_b, frames_b, spacing_us=0.5)
    case.copies[0] = [frame(0, "A", p) for _, p in old + new]
    case.write()


def framing_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "framing")
    case.params["first_seq"] = 1
    case.feed(0, "le32")
    payloads = stream("le32", rng, 40, 1, kinds="ad")
    a_frames = []
    for index, (unit, payload) in enumerate(payloads):
        count = struct.unpack_from("<I", payload, 8)[0]
        adds = [le32_message("a", rng) for _ in range(count)]
        if index == 5:
            # Last message claims more bytes than the payload holds
            last = bytearray(adds[-1])
            last[0] = 60
            a_frames.append(frame(0, "A", le32_packet(7, unit, adds[:-1] + [bytes(last)])))
        elif index == 10:
            # A message of zero length
            first = bytearray(adds[0])
            first[0] = 0
            a_frames.append(frame(0, "A", le32_packet(7, unit, [bytes(first)] + adds[1:])))
        elif index == 15:
            # A message longer than 128 bytes
            big = bytes([130, 0x61]) + bytes(rng.randrange(256) for _ in range(128))
            a_frames.append(frame(0, "A", le32_packet(7, unit, [big] + adds[1:])))
        elif index == 20:
            # A type byte with no jump table entry
            odd = bytearray(adds[0])
            odd[1] = 0x7A
            a_frames.append(frame(0, "A", le32_packet(7, unit, [bytes(odd)] + adds[1:])))
        else:
            a_frames.append(frame(0, "A", payload))
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, a_frames, spacing_us=1.0)
    case.line(line_b, [frame(0, "B", p) for _, p in payloads], spacing_us=1.0)
    case.params["b_delay_cycles"] = 300
    case.params["unknown_type"] = 0x7A
    case.copies[0] = [frame(0, "A", p) for _, p in payloads]
    case.write()


def match_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "match")
    case.params["first_seq"] = 1
    feeds = range(4) if build == "large" else range(1)
    for feed in feeds:
        case.feed(feed, "bin64")

    # A shadowed entry for the same address and port must lose to the lower index
    case.match.append((len(case.match), group(0, "A"), port(0), max(feeds), "B"))
    for feed in feeds:
        payloads = stream("bin64", rng, 30, 1)
        line_a, line_b = lines_of(build, feed)
        a_frames, b_frames = [], []
        for index, (_, payload) in enumerate(payloads):
            tags = [(), (100,), (200, 300)][index % 3]
            a_frames.append(frame(feed, "A", payload, vlans=tags))
            b_frames.append(frame(feed, "B", payload, vlans=tags[::-1]))
            if index % 5 == 2:
                a_frames.append(frame(feed, "A", payload, dst_port=port(feed) + 100))
                b_frames.append(frame(feed, "B", payload, dst_group="239.9.9.9"))
        case.line(line_a, a_frames)
        case.line(line_b, b_frames)
        case.copies[feed] = [frame(feed, "A", p) for _, p in payloads]
    case.write()


def stage_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "stage")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")
    payloads = stream("bin64", rng, 6, 1)
    line_a, _ = lines_of(build, 0)
    frames = []
    for index, (_, payload) in enumerate(payloads):
        frames.append(frame(0, "A", payload, dst_group="239.7.7.7" if index % 2 else None))
    case.line(line_a, frames)
    case.write()


def timed_line(case, line, frames, times_cycles):
    """Place frames at given cycles, 425 cycles a microsecond."""
    for item, cycle in zip(frames, times_cycles):
        item.time = cycle / 425.0 * 1e-6
    case.lines[line] = frames


def bank_swap_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "bank_swap")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")

    # Long packets back to back, so the swap lands inside one of them
    payloads = [bin64_packet(7, 1 + n, [bin64_message("A", rng) for _ in range(40)]) for n in range(8)]
    line_a, _ = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in payloads])
    case.params["swap_packet"] = 3
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.write()


def defer_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "defer_head")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    line_a, line_b = lines_of(build, 0)
    a_frames, a_times, b_frames, b_times, copies = [], [], [], [], []

    # A's long packet is emitted while B's short copy of its end is decided,
    # and B's next packet is ready behind that deferred copy
    def round_trip(first, start):
        long_messages = [le32_message("e", rng) for _ in range(30)]
        follow = [le32_message("a", rng) for _ in range(10)]
        a_frames.append(frame(0, "A", le32_packet(7, first, long_messages)))
        a_times.append(start)
        b_frames.append(frame(0, "B", le32_packet(7, first + 25, long_messages[25:])))
        b_times.append(start + 68)
        b_frames.append(frame(0, "B", le32_packet(7, first + 30, follow)))
        b_times.append(start + 68)
        copies.append(frame(0, "A", le32_packet(7, first, long_messages)))
        copies.append(frame(0, "B", le32_packet(7, first + 30, follow)))

    round_trip(100, 0)
    round_trip(140, 3000)

    # Tail on both lines
    for index, (_, payload) in enumerate(stream("le32", rng, 20, 180)):
        a_frames.append(frame(0, "A", payload))
        a_times.append(6000 + 425 * index)
        b_frames.append(frame(0, "B", payload))
        b_times.append(6200 + 425 * index)
        copies.append(frame(0, "A", payload))
    # The MAC model times every line from its own first frame, so B's lead-in is a skew
    timed_line(case, line_a, a_frames, a_times)
    timed_line(case, line_b, b_frames, [time - 68 for time in b_times])
    case.params["b_skew_cycles"] = 68
    case.copies[0] = copies
    case.write()


def drain_copies_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "drain_copies")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    line_a, line_b = lines_of(build, 0)
    packets = []
    unit = 100
    for count in [1, 1] + [20] * 12:
        messages = [le32_message(rng.choice("adae"), rng) for _ in range(count)]
        packets.append((unit, le32_packet(7, unit, messages), messages))
        unit += count
    extension = [le32_message("a", rng) for _ in range(5)]
    cycles_per_byte = 8.0 / (25.0 if build == "large" else 10.0) * 0.425

    # Line A loses the fill packet and stores the twelve behind it
    a_frames = [frame(0, "A", packets[0][1])] + [frame(0, "A", p) for _, p, _ in packets[2:]]
    a_times = [0] + [300 + 300 * k for k in range(12)]

    # Line B fills, then copies single units of the stored run while it drains
    fill = frame(0, "B", packets[1][1])
    start = a_times[-1] + 800
    b_frames, b_times = [fill], [start]
    clock = start + int(len(fill) * cycles_per_byte) + 40
    for first, _, messages in packets[2:]:
        for index in (0, 10, 19):
            copy = frame(0, "B", le32_packet(7, first + index, [messages[index]]))
            b_frames.append(copy)
            b_times.append(clock)
            clock += int((len(copy) + 24) * cycles_per_byte) + 4

    # B's last copy reaches past the run, and A sends those new units later
    last_first, _, last_messages = packets[-1]
    b_frames.append(frame(0, "B", le32_packet(7, last_first + 19, last_messages[19:] + extension)))
    b_times.append(clock)
    a_frames.append(frame(0, "A", le32_packet(7, unit, extension)))
    a_times.append(clock + 400)

    # Tail on both lines
    for index, (_, payload) in enumerate(stream("le32", rng, 6, unit + len(extension))):
        a_frames.append(frame(0, "A", payload))
        a_times.append(clock + 1200 + 300 * index)
        b_frames.append(frame(0, "B", payload))
        b_times.append(clock + 1350 + 300 * index)
    timed_line(case, line_a, a_frames, a_times)
    timed_line(case, line_b, b_frames, [time - start for time in b_times])
    case.params["b_skew_cycles"] = start
    case.params["stored_first"] = packets[2][0]
    case.params["stored_end"] = unit
    case.params["copies"] = 36
    case.copies[0] = [frame(0, "A", p[1]) for p in packets]
    case.write()


def feed_disable_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "feed_disable")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    line_a, line_b = lines_of(build, 0)
    payloads = []
    unit = 100
    for _ in range(26):
        messages = [le32_message(rng.choice("adae"), rng) for _ in range(12)]
        payloads.append((unit, le32_packet(7, unit, messages)))
        unit += 12

    # A loses packets 1 and 10 and stores the rest up to 13, B fills packet 1 only
    kept = [0] + list(range(2, 10)) + list(range(11, 14))
    timed_line(case, line_a, [frame(0, "A", payloads[n][1]) for n in kept], [300 * n for n in kept])
    timed_line(case, line_b, [frame(0, "B", payloads[1][1])], [0])
    case.params["b_skew_cycles"] = 300 * 13 + 800
    case.params["drained_first"] = payloads[2][0]
    case.params["drained_end"] = payloads[10][0]

    # Later packets go to the lines from the test, from the copies
    case.copies[0] = [frame(0, "A", p) for _, p in payloads]

    # The other feeds of the large build run clean alongside
    if build == "large":
        for feed in (1, 2, 3):
            case.feed(feed, "le32")
            stream_payloads = stream("le32", rng, 160, 1)
            other_a, other_b = lines_of(build, feed)
            times = [150 * n for n in range(len(stream_payloads))]
            timed_line(case, other_a, [frame(feed, "A", p) for _, p in stream_payloads], times)
            timed_line(case, other_b, [frame(feed, "B", p) for _, p in stream_payloads], times)
            case.copies[feed] = [frame(feed, "A", p) for _, p in stream_payloads]
    case.write()


def short_packet(unit, messages, cut):
    """A le32 packet whose message cut claims more bytes than are left."""
    broken = [bytearray(m) for m in messages]
    broken[cut][0] = 120
    return le32_packet(7, unit, [bytes(m) for m in broken])


def planned_lines(case, build, a_plan, b_plan):
    """Place (cycle, payload) plans on lines A and B, B timed from its first frame."""
    line_a, line_b = lines_of(build, 0)
    start = b_plan[0][0]
    case.nano = True
    timed_line(case, line_a, [frame(0, "A", p) for _, p in a_plan], [t for t, _ in a_plan])
    timed_line(case, line_b, [frame(0, "B", p) for _, p in b_plan], [t - start for t, _ in b_plan])
    case.params["b_skew_cycles"] = start


def drained_framing_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "drained_framing")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    messages = [[le32_message("a", rng) for _ in range(5)] for _ in range(15)]
    good = [le32_packet(7, 100 + 5 * n, messages[n]) for n in range(15)]
    bad = {n: short_packet(100 + 5 * n, messages[n], 2) for n in (3, 8)}

    # Round 1: A stores 2 to 4 behind the loss of 1, and packet 3 breaks at
    # its third message. B copies 2 to 4 while they are held, then fills 1.
    # Round 2: the same on 6 to 9, but B copies 8 and 9 after the drain.
    a_plan = [(0, good[0]), (300, good[2]), (600, bad[3]), (900, good[4]),
              (12000, good[5]), (12300, good[7]), (12600, bad[8]), (12900, good[9])]
    b_plan = [(1100, good[2]), (1250, good[3]), (1400, good[4]), (1600, good[1]),
              (13500, good[6]), (14500, good[8]), (14650, good[9])]
    for n in range(10, 15):
        a_plan.append((16000 + 300 * (n - 10), good[n]))
        b_plan.append((16150 + 300 * (n - 10), good[n]))
    planned_lines(case, build, a_plan, b_plan)
    case.params["broken_units"] = "115,140"
    case.copies[0] = [frame(0, "A", p) for p in good]
    case.write()


def ooo_framing_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "ooo_framing")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    messages = [[le32_message("a", rng) for _ in range(5)] for _ in range(14)]
    good = [le32_packet(7, 100 + 5 * n, messages[n]) for n in range(14)]
    bad = {n: short_packet(100 + 5 * n, messages[n], 2) for n in (1, 6)}

    # Round 1: both lines lose 1 until its gap is published, then A's late
    # copy of 1 breaks at its third message and B's good copy follows.
    # Round 2: the same on 6 with no good copy until after the abandon
    # deadline.
    a_plan = [(0, good[0]), (300, good[2]), (600, good[3]), (2400, bad[1]), (2800, good[4]), (3600, good[5]),
              (8300, good[7]), (8600, good[8]), (10400, bad[6])]
    b_plan = [(3200, good[1]), (3400, good[4]), (3900, good[5])]
    for n in range(9, 14):
        a_plan.append((15500 + 300 * (n - 9), good[n]))
        b_plan.append((15650 + 300 * (n - 9), good[n]))
    b_plan.append((17500, good[6]))
    planned_lines(case, build, a_plan, b_plan)
    case.params["broken_units"] = "105,130"
    case.copies[0] = [frame(0, "A", p) for p in good]
    case.write()


def drained_framing_packet_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "drained_framing_packet")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")
    messages = [[bin64_message("A", rng) for _ in range(3 if n == 8 else 5)] for n in range(14)]
    good = [bin64_packet(7, n, messages[n]) for n in range(14)]
    bad = {}
    for n, cut in ((4, 2), (8, 0)):
        broken = [bytearray(m) for m in messages[n]]
        broken[cut][0:2] = (120).to_bytes(2, "big")
        bad[n] = bin64_packet(7, n, [bytes(m) for m in broken])

    # Round 1: stored packet 4 breaks after releasing two messages, so it is
    # not given back. Round 2: stored packet 8 breaks at its first message and
    # is given back, and B's copy after the drain fills it.
    a_plan = [(0, good[1]), (300, good[3]), (600, bad[4]), (3000, good[5]),
              (12000, good[6]), (12300, bad[8]), (16000, good[9])]
    b_plan = [(1100, good[3]), (1250, good[4]), (1600, good[2]),
              (13500, good[7]), (14500, good[8]), (16150, good[9])]
    for n in range(10, 14):
        a_plan.append((16000 + 300 * (n - 9), good[n]))
        b_plan.append((16150 + 300 * (n - 9), good[n]))
    planned_lines(case, build, a_plan, b_plan)
    case.params["broken_units"] = "4,8"
    case.copies[0] = [frame(0, "A", p) for p in good[1:]]
    case.write()


def defer_drain_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "defer_drain")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    good = [le32_packet(7, 100 + 5 * n, [le32_message("a", rng) for _ in range(5)]) for n in range(10)]
    long_messages = [le32_message("a", rng) for _ in range(40)]
    behind = le32_packet(7, 150, long_messages)
    tail = stream("le32", rng, 5, 190, kinds="a")

    # A stores 2 to 9 (32 blocks) behind the loss of 1, B fills 1, and A's
    # long packet arrives in the drain. B's copy of it follows at once.
    a_plan = [(0, good[0])] + [(300 * n, good[n]) for n in range(2, 10)] + [(3900, behind)]
    a_plan += [(12000 + 300 * n, p) for n, (_, p) in enumerate(tail)]
    b_plan = [(3000, good[1]), (4000, behind)]
    planned_lines(case, build, a_plan, b_plan)
    case.params["behind_first"] = 150
    case.params["behind_last"] = 189
    case.copies[0] = [frame(0, "A", p) for p in good + [behind]] + [frame(0, "A", p) for _, p in tail]
    case.write()


def session_high_water_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "session_high_water")
    case.params["first_seq"] = 1
    case.feed(0, "le32")
    old = stream("le32", rng, 20, 1, session=7)
    new = stream("le32", rng, 80, 1, session=9)
    line_a, line_b = lines_of(build, 0)

    # Both lines lose one old-session packet, so the new session piles up behind it
    frames_a = [frame(0, "A", p) for i, (_, p) in enumerate(old + new) if i != 17]
    frames_b = [frame(0, "B", p) for i, (_, p) in enumerate(old + new) if i != 17]
    case.line(line_a, frames_a, spacing_us=0.5)
    case.line(line_b, frames_b, spacing_us=0.5)
    case.params["old_packets"] = len(old)
    case.copies[0] = [frame(0, "A", p) for _, p in old + new]
    case.write()


def full_load_case(out, build, seed, packets):
    rng = random.Random(seed)
    case = Case(out, build, "full_load")
    case.params["first_seq"] = 1
    feeds = (0, 1, 2, 3) if build == "large" else (0,)
    for feed in feeds:
        case.feed(feed, "bin64")
        payloads = [bin64_packet(7, 1 + n, [bin64_message("A", rng) for _ in range(rng.randint(20, 40))])
                    for n in range(packets)]
        line_a, line_b = lines_of(build, feed)
        case.line(line_a, [frame(feed, "A", p) for p in payloads])
        case.line(line_b, [frame(feed, "B", p) for p in payloads])
        case.copies[feed] = [frame(feed, "A", p) for p in payloads]
    case.write()


def engine_order_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "engine_order")
    case.params["first_seq"] = 1
    swap_feed, swap_packet, packets, spacing = 2, 60, 120, 170
    for feed in range(4):
        case.feed(feed, "le32")
        payloads = stream("le32", rng, packets, 1, kinds="ade")
        line_a, line_b = lines_of(build, feed)

        # The swapped feed pauses once, so the swap falls between two of its packets
        times = [spacing * n + (1500 if feed == swap_feed and n >= swap_packet else 0) for n in range(packets)]
        timed_line(case, line_a, [frame(feed, "A", p) for _, p in payloads], times)
        timed_line(case, line_b, [frame(feed, "B", p) for _, p in payloads], times)
        case.copies[feed] = [frame(feed, "A", p) for _, p in payloads]
        if feed == swap_feed:
            case.params["swap_unit"] = payloads[swap_packet][0]
    case.params["swap_feed"] = swap_feed
    case.params["swap_packet"] = swap_packet
    case.write()


def loss_random_case(out, build, seed, packets):
    rng = random.Random(seed)
    case = Case(out, build, "loss_random")
    formats = ("bin64", "le32", "stopbit", "le32") if build == "large" else ("le32",)
    for feed, fmt in enumerate(formats):
        case.feed(feed, fmt)

        # Start le32 feeds below the 32-bit wrap, so that the run crosses it
        first = 0xFFFFFA00 if fmt == "le32" else 1
        case.params[f"first_seq_{feed}"] = first
        payloads = [p for _, p in stream(fmt, rng, packets, first, most=5)]
        line_a, line_b = lines_of(build, feed)
        case.line(line_a, [frame(feed, "A", p) for p in payloads])
        case.line(line_b, [frame(feed, "B", p) for p in payloads])
        case.copies[feed] = [frame(feed, "A", p) for p in payloads]
    case.write()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=20261)
    args = parser.parse_args()
    print(f"gen_cases: seed {args.seed}, output {args.out}")
    for build in ("large", "small"):
        seed = args.seed + (0 if build == "large" else 1000)
        pair_case(args.out, build, "pair", "bin64", seed + 1)
        pair_case(args.out, build, "le32_pair", "le32", seed + 2)
        pair_case(args.out, build, "stopbit_pair", "stopbit", seed + 3)
        pair_case(args.out, build, "same_cycle", "bin64", seed + 4, packets=40)
        pair_case(args.out, build, "wrap", "le32", seed + 5, packets=60, first=0xFFFFFFC0)
        pair_case(args.out, build, "light", "bin64", seed + 6, packets=100, spacing_us=1.0,
                  kinds="A", b_copy=False)
        pair_case(args.out, build, "latch", "bin64", seed + 7, packets=8, first=0x1FFFFFFFE,
                  spacing_us=1.0, b_copy=False)
        if build == "large":
            pair_case(args.out, build, "quad", "bin64", seed + 8, packets=150, feeds=(0, 1, 2, 3))
        duplicates_case(args.out, build, seed + 9)
        trim_case(args.out, build, seed + 10)
        malformed_case(args.out, build, seed + 11)
        match_case(args.out, build, seed + 12)
        stage_case(args.out, build, seed + 13)
        two_ranges_case(args.out, build, seed + 14)
        session_case(args.out, build, seed + 15)
        framing_case(args.out, build, seed + 16)
        bank_swap_case(args.out, build, seed + 17)
        pair_case(args.out, build, "gap_table", "le32", seed + 18, packets=44, spacing_us=1.0, most=1,
                  b_copy=False)
        defer_case(args.out, build, seed + 19)
        session_high_water_case(args.out, build, seed + 20)
        drain_copies_case(args.out, build, seed + 24)
        feed_disable_case(args.out, build, seed + 25)
        drained_framing_case(args.out, build, seed + 26)
        ooo_framing_case(args.out, build, seed + 27)
        defer_drain_case(args.out, build, seed + 28)
        drained_framing_packet_case(args.out, build, seed + 29)
        full_load_case(args.out, build, seed + 21, 60 if build == "large" else 30)
        if build == "large":
            engine_order_case(args.out, build, seed + 22)
        loss_random_case(args.out, build, seed + 26, 400 if build == "large" else 600)

    # Write the full-rate target cases
    from gen_targets import write_cases as write_target_cases
    write_target_cases(args.out, args.seed + 23)

    # Write the held-mode corner cases
    from gen_held import write_cases as write_held_cases
    write_held_cases(args.out, args.seed + 40)

    # Write the deadline, step limit and reset pulse cases
    from gen_limits import write_cases as write_limit_cases
    write_limit_cases(args.out, args.seed + 60)

    # Write the header order and 64-bit sequence cases
    from gen_order import write_cases as write_order_cases
    write_order_cases(args.out, args.seed + 60)

    # Write the skewed held-drain case
    from gen_skew import write_cases as write_skew_cases
    write_skew_cases(args.out, args.seed + 80)
    # Write the cases of packets that could wait behind a drain
    from gen_drain_wait import write_cases as write_drain_wait_cases
    write_drain_wait_cases(args.out, args.seed + 80)

    # Write the case of more fills stored behind a drain
    from gen_drain_more import write_cases as write_drain_more_cases
    write_drain_more_cases(args.out, args.seed + 90)

    # Write the cases of short ends ahead of later packets
    from gen_short_end import write_cases as write_short_end_cases
    write_short_end_cases(args.out, args.seed + 100)

    # Write the cases of declarations that fall due during a drain
    from gen_drain_declare import write_cases as write_drain_declare_cases
    write_drain_declare_cases(args.out, args.seed + 100)
    return 0


if __name__ == "__main__":
    sys.exit(main())
