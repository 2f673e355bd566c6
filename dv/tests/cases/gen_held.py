"""Held-mode corner cases."""

import random

from gen_cases import Case, bin64_message, bin64_packet, frame, le32_message, le32_packet, lines_of
from gen_cases import planned_lines, short_packet, stream

MAX_RECOVERED = 2048
MAX_LINE_PAYLOAD = 1472


def full_recovered_packet(unit, rng):
    """A bin64 packet of exactly 2,048 payload bytes: 50 trades and one add."""
    messages = [bin64_message("T", rng) for _ in range(50)] + [bin64_message("A", rng)]
    payload = bin64_packet(7, unit, messages)
    assert len(payload) == MAX_RECOVERED
    return payload


def recovery_full_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "recovery_full")
    case.params["first_seq"] = 1
    case.feed(0, "bin64")

    # Give every lost packet but one the largest recovered payload
    single, burst, mixed = [20], list(range(40, 46)), [70, 71, 90, 91]
    full = set(single + burst + mixed) - {71}
    payloads = []
    for n in range(120):
        if n in full:
            payloads.append(full_recovered_packet(1 + n, rng))
        else:
            count = rng.randint(1, 4)
            payloads.append(bin64_packet(7, 1 + n, [bin64_message(rng.choice("AXT"), rng) for _ in range(count)]))

    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in payloads])
    case.line(line_b, [frame(0, "B", p) for p in payloads])
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.params["lost_single"] = ",".join(map(str, single))
    case.params["lost_burst"] = ",".join(map(str, burst))
    case.params["lost_mixed"] = ",".join(map(str, mixed))
    case.write()


def share_payload(unit, rng, kinds, weights):
    """A bin64 packet filled with messages up to the largest line payload."""
    messages, size = [], 16
    while True:
        message = bin64_message(rng.choices(kinds, weights)[0], rng)
        if size + len(message) > MAX_LINE_PAYLOAD:
            break
        messages.append(message)
        size += len(message)
    return bin64_packet(7, unit, messages)


def output_share_case(out, build, seed, packets=160):
    rng = random.Random(seed)
    case = Case(out, build, "output_share")
    case.params["first_seq"] = 1

    # Feed 0 carries 40-byte trades and the others average 30 bytes, so the
    # whole load averages 32 bytes a message and feed 0 has a fifth of it
    totals = {}
    for feed in range(4):
        case.feed(feed, "bin64")
        if feed == 0:
            payloads = [share_payload(1 + n, rng, "T", [1]) for n in range(packets)]
        else:
            payloads = [share_payload(1 + n, rng, "XA", [1, 3]) for n in range(packets)]
        line_a, line_b = lines_of(build, feed)
        case.line(line_a, [frame(feed, "A", p) for p in payloads])
        case.line(line_b, [frame(feed, "B", p) for p in payloads])
        case.copies[feed] = [frame(feed, "A", p) for p in payloads]
        messages = sum(int.from_bytes(p[12:16], "big") for p in payloads)
        message_bytes = sum(len(p) - 16 for p in payloads)
        totals[feed] = (messages, message_bytes)
        case.params[f"messages_{feed}"] = messages
    all_messages = sum(m for m, _ in totals.values())
    all_bytes = sum(b for _, b in totals.values())
    print(f"  {build}/output_share: {all_bytes / all_messages:.1f} bytes a message, "
          f"feed 0 {100.0 * totals[0][0] / all_messages:.1f}% of the messages")
    case.write()


def table_give_back_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "table_give_back")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    messages = [[le32_message("a", rng) for _ in range(5)] for _ in range(41)]
    good = [le32_packet(7, 100 + 5 * n, messages[n]) for n in range(41)]

    # Fill the table with 16 gaps
    lost = set(range(2, 31, 2)) | {32, 33, 34}
    sent = [n for n in range(41) if n not in lost]
    a_plan = [(300 * n, good[n]) for n in sent]
    b_plan = [(300 * n + 150, good[n]) for n in sent]

    # Once the sixteenth gap is published, A's copy of 34 breaks at its third
    # message, then B's good copies of 32 to 34 come
    late = 13000
    a_plan.append((late, short_packet(270, messages[34], 2)))
    b_plan += [(late + 1500, good[34]), (late + 1800, good[32]), (late + 2100, good[33])]
    planned_lines(case, build, a_plan, b_plan)
    case.params["late_cycle"] = late
    case.params["broken_first"] = 270
    case.params["gap_first"] = 260
    case.copies[0] = [frame(0, "A", p) for p in good]
    case.write()


def table_give_back_behind_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "table_give_back_behind")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    counts = [5] * 34 + [43] + [5] * 6
    messages = [[le32_message("a", rng) for _ in range(count)] for count in counts]
    firsts = [100 + sum(counts[:n]) for n in range(len(counts))]
    good = [le32_packet(7, firsts[n], messages[n]) for n in range(len(counts))]

    # Fill the table with 16 gaps, the last of packets 32 to 34
    lost = set(range(2, 31, 2)) | {32, 33, 34}
    sent = [n for n in range(len(counts)) if n not in lost]
    a_plan = [(300 * n, good[n]) for n in sent]
    b_plan = [(300 * n + 150, good[n]) for n in sent]

    # A's long copy of 34 breaks at its last message. B's copy of 32 completes
    # while A's copy still arrives, so it is decided right behind it.
    late = 13000
    a_plan.append((late, short_packet(firsts[34], messages[34], 42)))
    b_plan += [(late + 40, good[32]), (late + 1500, good[34]), (late + 1800, good[32]), (late + 2100, good[33])]
    planned_lines(case, build, a_plan, b_plan)
    case.params["late_cycle"] = late
    case.params["broken_first"] = firsts[34]
    case.params["broken_count"] = counts[34]
    case.params["behind_first"] = firsts[32]
    case.params["rest_first"] = firsts[33]
    case.copies[0] = [frame(0, "A", p) for p in good]
    case.write()


def split_give_back_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "split_give_back")
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    good = [le32_packet(7, 100 + n, [le32_message("a", rng)]) for n in range(46)]

    # Leave one table entry free
    lost = set(range(2, 29, 2)) | {30, 31, 32}
    sent = [n for n in range(46) if n not in lost]
    a_plan = [(300 * n, good[n]) for n in sent]
    b_plan = [(300 * n + 150, good[n]) for n in sent]

    # Send B's good copies after the test's broken recovered copy
    recovered = 13000
    b_plan += [(recovered + 1500, good[31]), (recovered + 1800, good[30]), (recovered + 2100, good[32])]
    planned_lines(case, build, a_plan, b_plan)
    case.params["recovered_cycle"] = recovered
    case.params["split_unit"] = 131
    case.copies[0] = [frame(0, "A", p) for p in good]
    case.write()


def table_give_back_requested_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "table_give_back_requested")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    # Open the gap 110 to 113 and fifteen gaps of two behind it
    first = le32_packet(7, 100, [le32_message("a", rng) for _ in range(10)])
    a_plan = [(0, first), (200, le32_packet(7, 114, [le32_message("a", rng) for _ in range(2)]))]
    for i in range(15):
        a_plan.append((260 + 60 * i, le32_packet(7, 118 + 4 * i, [le32_message("a", rng) for _ in range(2)])))

    # Once every gap is requested, B fills 110 and 111 with a zero length at 111
    fill = [bytearray(le32_message("a", rng)) for _ in range(2)]
    fill[1][0] = 0
    b_plan = [(2900, le32_packet(7, 110, [bytes(m) for m in fill]))]
    planned_lines(case, build, a_plan, b_plan)
    case.params["fill_cycle"] = 2900
    case.params["given_back"] = 111
    case.params["gap_end"] = 114
    case.copies[0] = [frame(0, "A", p) for _, p in a_plan]
    case.write()


def session_copy_trim_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "session_copy_trim")
    case.params["first_seq"] = 1
    case.feed(0, "le32")
    old = [le32_packet(7, 1 + 2 * n, [le32_message("a", rng) for _ in range(2)]) for n in range(4)]
    new_messages = [le32_message("a", rng) for _ in range(10)]
    new = [le32_packet(9, 1 + 2 * n, new_messages[2 * n:2 * n + 2]) for n in range(5)]
    wide = le32_packet(9, 1, new_messages[:4])

    # Both lines lose old units 3 and 4. A's first new packet starts the
    # change, B's copy of it reaches two units further, and A's next packet
    # then holds only units B has brought.
    a_plan = [(0, old[0]), (300, old[2]), (600, old[3]), (900, new[0]), (1500, new[1])]
    b_plan = [(150, old[0]), (450, old[2]), (750, old[3]), (1200, wide)]
    for n in range(2, 5):
        a_plan.append((6000 + 300 * n, new[n]))
        b_plan.append((6150 + 300 * n, new[n]))
    planned_lines(case, build, a_plan, b_plan)
    case.params["read_cycle"] = 2500
    case.copies[0] = [frame(0, "A", p) for p in old + new]
    case.write()


def lag_drain_case(out, build, seed, packets=400):
    rng = random.Random(seed)
    case = Case(out, build, "lag_drain")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    # Short packets of one to five messages back to back on both lines
    payloads = [p for _, p in stream("le32", rng, packets, 100, most=5)]
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in payloads])
    case.line(line_b, [frame(0, "B", p) for p in payloads])
    case.copies[0] = [frame(0, "A", p) for p in payloads]

    # The held run behind the frame lost on both lines drains after its
    # abandon deadline, longest in the small build that stays inside its quota
    case.params["lost_both"] = 20
    case.params["hold"] = 1000
    case.params["abandon"] = 4000 if build == "large" else 9000
    case.params["fill_lead_cycles"] = 200
    case.params["b_skew_cycles"] = 100
    case.params["frames_after"] = 150
    case.params["copy_lost_after"] = 42
    case.write()


def publish_give_back_front_case(out, build, seed):
    rng = random.Random(seed)
    case = Case(out, build, "publish_give_back_front")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    # Line A carries 100 to 113, loses 114 to 123 and sends 128 to 131 at the end
    first = le32_packet(7, 100, [le32_message("a", rng) for _ in range(4)])
    short = le32_packet(7, 104, [le32_message("a", rng) for _ in range(10)])
    lost = le32_packet(7, 114, [le32_message("a", rng) for _ in range(10)])
    last = le32_packet(7, 128, [le32_message("a", rng) for _ in range(4)])

    # Line B carries only 124 to 127, which opens the gap behind the short packet
    behind = le32_packet(7, 124, [le32_message("a", rng) for _ in range(4)])
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in (first, short, last)])
    case.line(line_b, [frame(0, "B", behind)])
    case.copies[0] = [frame(0, "A", p) for p in (first, short, lost, behind, last)]
    case.params["short_first"] = 104
    case.params["given_back"] = 113
    case.params["gap_first"] = 114
    case.params["gap_end"] = 124
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        base = seed + (0 if build == "large" else 1000)
        recovery_full_case(out, build, base + 1)
        table_give_back_case(out, build, base + 3)
        split_give_back_case(out, build, base + 4)
        table_give_back_behind_case(out, build, base + 6)
        table_give_back_requested_case(out, build, base + 7)
        session_copy_trim_case(out, build, base + 5)
        lag_drain_case(out, build, base + 7)
        publish_give_back_front_case(out, build, base + 8)
        if build == "large":
            output_share_case(out, build, base + 2)
