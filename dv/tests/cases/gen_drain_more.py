"""Fills of the oldest or a published gap stored behind a drain."""

import random

from gen_cases import Case, frame, le32_message, le32_packet, lines_of
from gen_drain_wait import LONG_FRAMES, long_frame_payloads


def more_case(out, build, seed, packets=70, next_session=6):
    rng = random.Random(seed)
    case = Case(out, build, "drain_more")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    payloads = long_frame_payloads(rng, packets)

    # Cut B's copy of frame 44 after 20 messages, keeping its count of 29,
    # once at a message boundary and once 10 bytes into the 21st message
    fill = LONG_FRAMES[0]
    header, body = payloads[fill][:12], payloads[fill][12:]
    count_short = header + body[:20 * 48]
    length_short = header + body[:20 * 48 + 10]

    # Packets of the next session, numbered from FIRST_SEQ again
    session, unit = [], 100
    for _ in range(next_session):
        count = rng.randint(1, 5)
        session.append(le32_packet(8, unit, [le32_message(rng.choice("ade"), rng) for _ in range(count)]))
        unit += count

    frames_a = [frame(0, "A", p) for p in payloads] + [frame(0, "A", p) for p in session]
    frames_b = [frame(0, "B", p) for p in payloads] + [frame(0, "B", p) for p in (count_short, length_short)]
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, frames_a)
    case.line(line_b, frames_b)
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.params["packets"] = packets
    case.params["lost_both"] = 20
    case.params["fill"] = fill
    case.params["fill_released"] = 20
    case.params["count_short"] = packets
    case.params["length_short"] = packets + 1
    case.params["next_session"] = packets
    case.params["next_session_count"] = next_session
    case.params["hold"] = 3000
    case.params["abandon"] = 4000
    case.params["long_abandon"] = 20000
    case.params["recovery_hold"] = 1000
    case.params["b_skew_cycles"] = 100
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        more_case(out, build, seed + (0 if build == "large" else 1000))
