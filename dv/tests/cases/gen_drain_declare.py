"""Declarations that fall due while a long drain is under way."""

import random

from gen_cases import Case, frame, le32_message, le32_packet, lines_of


def short_payloads(rng, packets, session, first):
    """Packets of one to three short messages, so that each takes one to three store blocks."""
    payloads, unit = [], first
    for _ in range(packets):
        messages = [le32_message(rng.choice("ad"), rng) for _ in range(rng.randint(1, 3))]
        payloads.append(le32_packet(session, unit, messages))
        unit += len(messages)
    return payloads


def declare_case(out, build, seed, packets=240, session_packets=60):
    rng = random.Random(seed)
    case = Case(out, build, "drain_declare")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    # The old session, then the first packets of the next one from FIRST_SEQ again
    old = short_payloads(rng, packets, 7, 100)
    new = short_payloads(rng, session_packets, 9, 100)
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in old + new])
    case.line(line_b, [frame(0, "B", p) for p in old + new])
    case.copies[0] = [frame(0, "A", p) for p in old]
    case.params["packets"] = packets
    case.params["next_session"] = packets
    case.params["next_session_count"] = session_packets
    case.params["lost_both"] = 20
    case.params["fill"] = 44
    case.params["hold"] = 3000
    case.params["abandon"] = 4000
    case.params["long_abandon"] = 12000
    case.params["quota"] = 300
    case.params["high_water"] = 150
    case.params["flow_frames"] = 40
    case.params["table_flow_frames"] = 20
    case.params["b_skew_cycles"] = 100
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        declare_case(out, build, seed + (0 if build == "large" else 1000))
