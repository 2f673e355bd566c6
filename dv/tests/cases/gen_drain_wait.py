"""Packets that could wait behind a drain."""

import random

from gen_cases import Case, frame, le32_message, le32_packet, lines_of, stream, timed_line

CYCLES_PER_NS = 0.425
WIRE_OVERHEAD = 8 + 4 + 12


def gbps_of(build):
    return 25.0 if build == "large" else 10.0


def wire_cycles(item, gbps):
    return (max(len(bytes(item)), 60) + WIRE_OVERHEAD) * 8.0 / gbps * CYCLES_PER_NS


def send_times(frames, gbps):
    """Start cycle of each frame sent back to back at line rate."""
    times, at = [], 0.0
    for item in frames:
        times.append(at)
        at += wire_cycles(item, gbps)
    return times


def lose_after(frames_a, gbps, skip, marks):
    """Numbers of A's frames that start first at or after each mark, counting A's losses."""
    lost, at, pending = [], 0.0, sorted(marks)
    for number, item in enumerate(frames_a):
        if number in skip or number in lost:
            continue
        if pending and at >= pending[0]:
            lost.append(number)
            pending.pop(0)
            continue
        at += wire_cycles(item, gbps)
    if pending:
        raise ValueError("the stream is too short for its losses")
    return lost


def start_of(frames_a, gbps, skip, wanted):
    at = 0.0
    for number, item in enumerate(frames_a):
        if number == wanted:
            return at
        if number not in skip:
            at += wire_cycles(item, gbps)
    raise ValueError("no such frame")


def line_case(out, build, seed, publish, packets=600):
    rng = random.Random(seed)
    name = "wait_line_publish" if publish else "wait_line_stall"
    case = Case(out, build, name)
    case.params["first_seq"] = 100
    case.feed(0, "le32")
    gbps = gbps_of(build)
    payloads = stream("le32", rng, packets, 100, most=5)
    frames_a = [frame(0, "A", p) for _, p in payloads]
    frames_b = [frame(0, "B", p) for _, p in payloads]

    # Lose frame 40 on both lines, and under publish-through frame 30 as well
    both = 40
    older = 30 if publish else None
    hold = 3000
    abandon = 12000 if publish else (4500 if build == "large" else 6000)
    skip = {both} | ({older} if publish else set())
    opened = start_of(frames_a, gbps, skip, both + 1)
    deadline = opened + (hold if publish else abandon)

    # Lose frames on A alone early in the drain, and two in a row later
    marks = [deadline + 100, deadline + 800, deadline + 1200, deadline + 1600]
    alone = lose_after(frames_a, gbps, skip, marks)
    pair = [alone[-1], alone[-1] + 1]
    alone = alone[:-1]
    lost_a = skip | set(alone) | set(pair)
    end = pair[-1] + 150
    if end > packets:
        raise ValueError("the stream is too short")

    # Line B sends its copy of the older published gap once the drain is under way
    line_a = [frames_a[n] for n in range(end) if n not in lost_a]
    order_b = [n for n in range(end) if n not in skip]
    if publish:
        skew = 100
        times = send_times([frames_b[n] for n in order_b], gbps)
        position = next(i for i, t in enumerate(times) if t + skew >= deadline + 300)
        order_b.insert(position, older)
        case.params["older_lost"] = payloads[older][0]
        case.params["older_count"] = payloads[older + 1][0] - payloads[older][0]
    case.line(lines_of(build, 0)[0], line_a)
    case.line(lines_of(build, 0)[1], [frames_b[n] for n in order_b])
    case.copies[0] = frames_a[:end]

    case.params["hold"] = hold
    case.params["abandon"] = abandon
    case.params["b_skew_cycles"] = 100
    case.params["both_first"] = payloads[both][0]
    case.params["both_count"] = payloads[both + 1][0] - payloads[both][0]
    case.params["fills"] = ",".join(str(payloads[n][0]) for n in alone + pair)
    case.params["opened_cycle"] = int(opened)
    case.params["deadline_cycle"] = int(deadline)
    case.write()


def recovered_case(out, build, seed, packets=800):
    rng = random.Random(seed)
    case = Case(out, build, "wait_recovered")
    case.params["first_seq"] = 100
    case.nano = True
    gbps = gbps_of(build)
    hold, abandon, skew = 425, 6500, 100

    # Feed 0 at line rate, losing frame 40 on both lines with no copy for the host
    case.feed(0, "le32")
    payloads = stream("le32", rng, packets, 100, most=5)
    frames_a = [frame(0, "A", p) for _, p in payloads]
    both = 40
    opened = start_of(frames_a, gbps, {both}, both + 1)
    deadline = opened + abandon
    fill = lose_after(frames_a, gbps, {both}, [deadline + 100])[0]
    end = fill + 250
    kept = [n for n in range(end) if n not in (both, fill)]
    times = send_times([frames_a[n] for n in kept], gbps)
    line_a, line_b = lines_of(build, 0)
    timed_line(case, line_a, [frames_a[n] for n in kept], times)
    timed_line(case, line_b, [frame(0, "B", payloads[n][1]) for n in kept], times)
    case.copies[0] = [frames_a[n] for n in range(end) if n != both]
    fill_opened = times[kept.index(fill + 1)]

    # Feeds 1 to 3 send a packet every 200 cycles and lose one on both lines,
    # so that their gaps open right after feed 0's and are answered behind it
    for feed in (1, 2, 3):
        case.feed(feed, "le32")
        count = int(fill_opened // 200) + 40
        others = stream("le32", rng, count, 100, most=3)
        lost = int(fill_opened // 200) - 1
        feed_times = [200.0 * n for n in range(lost)] + [0.0]
        feed_times += [fill_opened + 30 * feed + 200.0 * (n - lost - 1) for n in range(lost + 1, count)]
        kept_feed = [n for n in range(count) if n != lost]
        line_a, line_b = lines_of(build, feed)
        timed_line(case, line_a, [frame(feed, "A", others[n][1]) for n in kept_feed],
                   [feed_times[n] for n in kept_feed])
        timed_line(case, line_b, [frame(feed, "B", others[n][1]) for n in kept_feed],
                   [feed_times[n] for n in kept_feed])
        case.copies[feed] = [frame(feed, "A", p) for _, p in others]
        case.params[f"lost_{feed}"] = others[lost][0]

    case.params["hold"] = hold
    case.params["abandon"] = abandon
    case.params["b_skew_cycles"] = skew
    case.params["both_first"] = payloads[both][0]
    case.params["both_count"] = payloads[both + 1][0] - payloads[both][0]
    case.params["fill_first"] = payloads[fill][0]
    case.params["fill_count"] = payloads[fill + 1][0] - payloads[fill][0]
    case.params["opened_cycle"] = int(opened)
    case.params["deadline_cycle"] = int(deadline)
    case.write()


LONG_FRAMES = (44, 45)


def long_frame_payloads(rng, packets):
    """Packets from unit 100, with the long frames carrying 29 long messages each, the most a line frame holds."""
    payloads, unit = [], 100
    for n in range(packets):
        count = 29 if n in LONG_FRAMES else rng.randint(1, 5)
        kind = "e" if n in LONG_FRAMES else None
        messages = [le32_message(kind or rng.choice("adae"), rng) for _ in range(count)]
        payloads.append(le32_packet(7, unit, messages))
        unit += count
    return payloads


def probe_case(out, build, seed, packets=70):
    rng = random.Random(seed)
    case = Case(out, build, "wait_probe")
    case.params["first_seq"] = 100
    case.feed(0, "le32")

    payloads = long_frame_payloads(rng, packets)
    line_a, line_b = lines_of(build, 0)
    case.line(line_a, [frame(0, "A", p) for p in payloads])
    case.line(line_b, [frame(0, "B", p) for p in payloads])
    case.copies[0] = [frame(0, "A", p) for p in payloads]
    case.params["lost_both"] = 20
    case.params["fill"] = LONG_FRAMES[0]
    case.params["hold"] = 3000
    case.params["abandon"] = 4000
    case.params["short_hold"] = 1000
    case.params["short_abandon"] = 2000
    case.params["long_abandon"] = 20000
    case.params["b_skew_cycles"] = 100
    case.write()


def write_cases(out, seed):
    for build in ("large", "small"):
        base = seed + (0 if build == "large" else 1000)
        line_case(out, build, base + 1, False)
        line_case(out, build, base + 2, True)
        probe_case(out, build, base + 3)
        if build == "large":
            recovered_case(out, build, base + 4)
