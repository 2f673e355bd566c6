"""Header order and 64-bit sequence cases."""

import random
import struct

from scapy.all import IP, UDP, Dot1AD, Dot1Q, Ether, IPOption_NOP, Raw

from gen_cases import FORMATS, Case, bin64_message, frame, group, lines_of, port, stopbit_message, stopbit_packet

SESSION = 7
PAUSE_FIRST_UNIT = 7000
PAUSE_UNITS = 400
TRAILER_FIRST_UNIT = 8000
TRAILER_UNITS = 100
TRAILER_LENGTHS = (100, 250, 400)

# Pieces of the gap P0+10 to P0+39 that line B sends, as (first offset from P0, units), in sending order
BOUNDARY_PIECES = ((12, 2), (20, 4), (14, 4), (30, 10), (10, 2), (18, 2), (24, 6))


def hdr20_packet(session, sequence, messages, count=None):
    """Session, 64-bit sequence and count, big-endian, padded to a 20-byte header."""
    body = b"".join(messages)
    return struct.pack(">IQII", session, sequence, len(messages) if count is None else count, 0) + body


def line_frame(line, payload, udp_payload=None, trailer=b""):
    """Line 0 has an 802.1Q tag and a 48-byte IPv4 header, line 1 an 802.1ad tag and no options."""
    side = "A" if line == 0 else "B"
    last = int(group(0, side).split(".")[3])
    packet = Ether(src="02:00:00:00:00:01", dst=f"01:00:5e:00:00:{last:02x}")
    if line == 0:
        packet = packet / Dot1Q(vlan=10)
        ip = IP(src="10.0.0.1", dst=group(0, side), ttl=8, options=[IPOption_NOP()] * 28)
    else:
        packet = packet / Dot1AD(vlan=20)
        ip = IP(src="10.0.0.1", dst=group(0, side), ttl=8)

    # Give a datagram shorter than the IPv4 payload its own lengths
    if trailer:
        ip.len = (60 if line == 0 else 20) + 8 + len(payload) + len(trailer)
        udp = UDP(sport=40000, dport=port(0), len=8 + len(payload))
        return packet / ip / udp / Raw(payload + trailer)
    return packet / ip / UDP(sport=40000, dport=port(0)) / Raw(payload)


def pause_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "pause_order")
    case.feed(0, "bin64")
    payloads = [hdr20_packet(SESSION, PAUSE_FIRST_UNIT + n, [bin64_message("A", rng)]) for n in range(PAUSE_UNITS)]
    case.line(0, [line_frame(0, p) for p in payloads])
    case.line(1, [line_frame(1, p) for p in payloads])
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.params["first_unit"] = PAUSE_FIRST_UNIT
    case.params["units"] = PAUSE_UNITS
    case.write()


def trailer_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "pause_trailer")
    case.feed(0, "bin64")

    # Kept frames first: short, empty and header-only payloads, each with every trailer length
    heads = []
    for kind in ("short", "empty", "header"):
        for length in TRAILER_LENGTHS:
            trailer = bytes(rng.randrange(256) for _ in range(length))
            if kind == "short":
                payload = hdr20_packet(SESSION, TRAILER_FIRST_UNIT, [])[:12]
            elif kind == "empty":
                payload = b""
            else:
                payload = hdr20_packet(SESSION, TRAILER_FIRST_UNIT, [], count=0)
            heads.append((payload, trailer))
    payloads = [hdr20_packet(SESSION, TRAILER_FIRST_UNIT + n, [bin64_message("A", rng)])
                for n in range(TRAILER_UNITS)]
    for line in (0, 1):
        kept = [line_frame(line, p, trailer=t) for p, t in heads]
        case.line(line, kept + [line_frame(line, p) for p in payloads])
    case.params["first_unit"] = TRAILER_FIRST_UNIT
    case.params["kept"] = len(heads)
    case.write()


def seq64_case(out, build, seed, first):
    rng = random.Random(seed)
    case = Case(out, build, "seq64")
    case.feed(0, "stopbit")
    case.params["first_seq"] = first

    def packet(unit, count):
        return stopbit_packet(SESSION, unit, [stopbit_message(rng.choice("NNC"), rng) for _ in range(count)])

    # Line A: the run before the gap, the run after it, then one far packet per scenario
    far = {
        "far_beyond": first + (1 << 32) + 12,
        "far_beyond_half": first + 20 + (1 << 31),
        "far_before": first + 12 - (1 << 32),
        "far_before_half": first + 10 - (1 << 31),
    }
    a_side = [packet(first, 10), packet(first + 20, 10)] + [packet(unit, 5) for unit in far.values()]
    b_side = [packet(first + 10, 20)]
    case.line(0, [frame(0, "A", p) for p in a_side])
    case.line(1, [frame(0, "B", p) for p in b_side])
    for index, (name, unit) in enumerate(far.items()):
        case.params[name] = f"{index + 2}:{unit}"
    case.write()


def boundary_case(out, build, seed, name, fmt, first):
    rng = random.Random(seed)
    case = Case(out, build, name)
    case.feed(0, fmt)
    case.params["first_seq"] = first
    message, packet, kinds, _ = FORMATS[fmt]

    def payload(offset, count):
        return packet(SESSION, first + offset, [message(rng.choice(kinds), rng) for _ in range(count)])

    # Line A: P0 to P0+9 and P0+40 to P0+49. Line B: the pieces of the gap between them.
    a_side = [payload(0, 10), payload(40, 10)]
    b_side = [payload(offset, count) for offset, count in BOUNDARY_PIECES]
    case.line(0, [frame(0, "A", p) for p in a_side])
    case.line(1, [frame(0, "B", p) for p in b_side])
    case.params["piece_first"] = ",".join(str(offset) for offset, _ in BOUNDARY_PIECES)
    case.params["piece_units"] = ",".join(str(count) for _, count in BOUNDARY_PIECES)
    case.write()


def span_case(out, build, seed, firsts):
    """Frames of the seq64_span and seq64_half parts, each run as offsets from the part's first unit and units."""
    rng = random.Random(seed)
    case = Case(out, build, "seq64_span")
    case.feed(0, "stopbit")
    trimmed, long_gap, half = firsts
    high = long_gap >> 32

    # Units from P0+10 + 2^63 on precede P0+10
    middle = 10 + (1 << 63)
    runs = {
        "trimmed_start": (trimmed, [(0, 10), (10, 7), (20, 10)], [(14, 6)]),
        "long_gap": (long_gap, [(0, 10), (((high + 2) << 32) + 2 - long_gap, 5)],
                     [(((high + 1) << 32) - 4 - long_gap, 8)]),
        "half_distance": (half, [(0, 10), (middle - 2, 5)], [(middle - 2, 5), (middle - 2, 5)]),
        "half_exact": (half, [(0, 10), (8 + (1 << 63), 1)], [(8, 4)]),
        "half_one": (half, [(0, 10), (middle - 1, 4)], []),
        "half_far": (half, [(0, 10), (middle, 5), (middle + 5, 5), (10, 5)], []),
        "half_gap": (half, [(0, 10), (20, 10), (middle, 5), (middle + 5, 5), (middle - 3, 5)], []),
        "half_moved": (half, [(0, 10), (middle - 2, 5)], [(8, 4), (middle - 2, 5)]),
        "half_publish": (half, [(0, 10), (middle - 2, 5)], [(10, 5), (middle - 2, 5)]),
        "half_inflight": (half, [(0, 10), (20, 10), (middle, 5)], [(10, 10)]),
    }

    def packet(unit, count):
        messages = [stopbit_message(rng.choice("NNC"), rng) for _ in range(count)]
        return stopbit_packet(SESSION, unit & (1 << 64) - 1, messages)

    # Place each part's frames after those of the part before, and name its first unit and frames
    a_side, b_side = [], []
    for name, (first, a_runs, b_runs) in runs.items():
        case.params[name] = f"{first}:{len(a_side)}:{len(b_side)}"
        a_side += [packet(first + offset, count) for offset, count in a_runs]
        b_side += [packet(first + offset, count) for offset, count in b_runs]
    case.line(0, [frame(0, "A", p) for p in a_side])
    case.line(1, [frame(0, "B", p) for p in b_side])
    case.write()


def session_first_case(out, build, seed):
    """Session 0x51 from FIRST_SEQ with two long gaps, then session 0x52 from FIRST_SEQ, on both lines."""
    rng = random.Random(seed)
    case = Case(out, build, "session_first_seq")
    case.feed(0, "le32")
    first = 100
    case.params["first_seq"] = first
    message, packet, kinds, _ = FORMATS["le32"]

    # Jumps of 2^30 and 1.5 * 2^30 units leave P more than 2^31 past FIRST_SEQ
    second = first + 4 + (1 << 30)
    third = second + 3 + 3 * (1 << 29)
    runs = [(0x51, first, 4), (0x51, second, 3), (0x51, third, 3)]
    runs += [(0x52, unit, 3) for unit in range(first, first + 36, 3)]
    payloads = [packet(session, unit, [message(rng.choice(kinds), rng) for _ in range(count)])
                for session, unit, count in runs]
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in payloads])
    case.line(line_b, [frame(0, "B", p) for p in payloads])
    case.params["old_session"] = 0x51
    case.params["new_session"] = 0x52
    case.params["old_first"] = ",".join(str(unit) for _, unit, _ in runs[:3])
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        offset = 0 if build == "large" else 1000
        pause_case(out, build, seed + offset + 1)
        trailer_case(out, build, seed + offset + 2)
        seq64_case(out, build, seed + offset + 3, 0x700001000 if build == "large" else 0x5FFFFFF00)

        # Put a 2^32 boundary at P0+16, inside the gap
        high = 7 if build == "large" else 6
        boundary_case(out, build, seed + offset + 4, "seq64_boundary", "stopbit", (high << 32) - 16)
        boundary_case(out, build, seed + offset + 5, "seq32_boundary", "le32", (1 << 32) - 16)

        # Start a packet below a boundary, a long gap above one, and a gap ending 2^63 units after a packet
        half = 0x300000100 if build == "large" else 0xF000000000000100
        span_case(out, build, seed + offset + 6, ((high << 32) - 16, (high << 32) + 0x1000, half))
        session_first_case(out, build, seed + offset + 7)
