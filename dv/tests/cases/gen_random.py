#!/usr/bin/env python3
"""Random wire formats, their microcode and pcaps."""

import argparse
import os
import random
import sys

from scapy.all import wrpcap

from gen_cases import frame, group, lines_of, port

CASES = {"large": 40, "small": 200}
BODY = 40
DEST_NONE = 63
STOP_CHARS = b";|/xZ,"


def put(buffer, offset, width, value, big_endian):
    data = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "big" if big_endian else "little")
    buffer[offset:offset + width] = data


def stop_bit(value, groups, signed):
    if signed:
        value &= (1 << (7 * groups)) - 1
    data = bytearray((value >> (7 * (groups - 1 - i))) & 0x7F for i in range(groups))
    data[-1] |= 0x80
    return bytes(data)


def decimal_text(rng):
    """Mostly prices that fit 1e-8 fixed point, sometimes any of up to 18 digits."""
    if rng.random() < 0.75:
        whole, decimals = rng.randint(0, 10), rng.randint(0, 8)
    else:
        whole = rng.randint(0, 18)
        decimals = rng.randint(0, 18 - whole)
    digits = "".join(rng.choice("0123456789") for _ in range(max(1, whole + decimals)))
    text = digits
    if decimals or rng.random() < 0.2:
        point = len(digits) - decimals
        text = digits[:point] + "." + digits[point:]
    sign = rng.choice(("", "", "+", "-"))
    return " " * rng.choice((0, 0, 1, 2)) + sign + text


def broken_text(rng):
    return rng.choice(("", "-", "1.2.3", " 12a", "1234567890123456789", "+-5", "."))


class Item:
    """One field of a message body, with how the program reads it."""

    def __init__(self, kind, **options):
        self.kind = kind
        self.__dict__.update(options)

    def fixed_width(self):
        return self.width if self.kind in ("int", "price", "select", "text") else None

    def encode(self, rng, select_value=None):
        if self.kind in ("int", "price"):
            bits = 8 * self.width if self.kind == "int" else rng.randint(1, 8 * self.width)
            data = bytearray(self.width)
            put(data, 0, self.width, rng.getrandbits(bits), self.big_endian)
            return bytes(data)
        if self.kind == "select":
            data = bytearray(1)
            data[0] = select_value if select_value is not None else rng.randrange(256)
            return bytes(data)
        if self.kind == "text":
            text = decimal_text(rng) if rng.random() > 0.04 else broken_text(rng)
            text = text[-self.width:] if len(text) > self.width else text
            if len(text) < self.width:
                text = text.rjust(self.width) if self.right else text + rng.choice((" ", ";", "x")) * (
                    self.width - len(text))
            return text.encode()
        if self.kind == "ascii":
            text = decimal_text(rng) if rng.random() > 0.04 else broken_text(rng)
            return text.encode() + bytes([rng.choice(STOP_CHARS)])
        if self.kind in ("varint", "field"):
            groups = rng.randint(1, 9 if self.kind == "varint" else self.most)
            return stop_bit(rng.getrandbits(rng.randint(1, 7 * groups)), groups, self.signed)
        if self.kind == "field_select":
            return stop_bit(select_value if select_value is not None else rng.randrange(128), 1, False)
        if self.kind == "field_text":
            text = decimal_text(rng) if rng.random() > 0.04 else broken_text(rng) or "?"
            data = bytearray(text.encode())
            data[-1] |= 0x80
            return bytes(data)
        raise ValueError(self.kind)


class Word:
    """One microword under construction."""

    def __init__(self):
        self.slots = []
        self.conv = None
        self.advance = None
        self.sequence = "next"

    def text(self):
        parts = list(self.slots)
        if self.conv:
            parts.append(self.conv)
        if self.advance:
            parts.append(self.advance)
        parts.append(self.sequence)
        return " ; ".join(parts)


def dest(rng, width):
    if rng.random() < 0.08:
        return DEST_NONE
    if rng.random() < 0.1:
        return rng.randint(0, BODY - 1)
    return rng.randint(0, BODY - width)


class Format:
    def __init__(self, rng, number):
        self.rng = rng
        self.number = number
        self.draw_header()
        self.draw_framing()
        self.draw_types()

    # Draw the application header
    def draw_header(self):
        rng = self.rng
        self.per_packet = rng.random() < 0.3
        self.fields = {}
        names = ["sequence", "count"] + (["session"] if rng.random() < 0.85 else [])
        rng.shuffle(names)
        offset = rng.randint(0, 4)
        for name in names:
            wide = rng.random() < 0.5
            self.fields[name] = (offset, wide, rng.random() < 0.5)
            offset += (8 if wide else 4) + rng.choice((0, 0, 1, 2, 4))
        self.hdr_len = offset + rng.choice((0, 0, 2, 4, 8))

    def field_reg(self, name):
        if name not in self.fields:
            return 0
        offset, wide, big_endian = self.fields[name]
        return offset | wide << 8 | big_endian << 9 | 1 << 10

    def put_header(self, payload, name, value):
        offset, wide, big_endian = self.fields[name]
        put(payload, offset, 8 if wide else 4, value, big_endian)

    # Draw the length field and the message prefix
    def draw_framing(self):
        rng = self.rng
        self.len_width = rng.choices((0, 1, 2, 4), weights=(15, 35, 35, 15))[0]
        self.len_big_endian = rng.random() < 0.5
        taken = set()
        self.len_offset = 0
        if self.len_width:
            self.len_offset = rng.choice((0, 0, 1, 2))
            taken.update(range(self.len_offset, self.len_offset + self.len_width))
        self.type_offset = rng.choice([k for k in range(0, 8) if k not in taken])
        taken.add(self.type_offset)
        self.prefix = max(taken) + 1 + rng.choice((0, 0, 1, 2))
        self.style = rng.choice(("binary", "binary", "stopbit", "mixed"))

    # Draw the message types and their layouts
    def draw_types(self):
        rng = self.rng
        count = rng.randint(1, 5)
        self.types = []
        for type_byte in rng.sample(range(256), count):
            style = self.style if self.style != "mixed" else rng.choice(("binary", "stopbit"))
            items = self.binary_items() if style == "binary" else self.stopbit_items()
            self.types.append({"byte": type_byte, "style": style, "items": items,
                               "branch": rng.random() < 0.4, "action": rng.randrange(256)})
        sizes = [self.longest(t) for t in self.types]
        self.fixed_length = max(sizes) + self.rng.randint(0, 4) if self.len_width == 0 else None
        shortest = self.fixed_length or min(self.shortest(t) for t in self.types)
        self.min_len = rng.choice((shortest, rng.randint(1, shortest)))
        if self.len_width == 0:
            self.len_adjust = self.fixed_length
        else:
            floor = self.len_offset + self.len_width
            self.len_adjust = rng.choice((0, floor, rng.randint(-8, min(8, shortest - 1))))

    def binary_items(self):
        rng = self.rng
        items = []
        for _ in range(rng.randint(1, 10)):
            if self.longest({"items": items}) > 90:
                break
            pick = rng.random()
            if pick < 0.55:
                items.append(Item("int", width=rng.randint(1, 8), big_endian=rng.random() < 0.5,
                                  signed=rng.random() < 0.3))
            elif pick < 0.75:
                items.append(Item("price", width=rng.randint(1, 8), big_endian=rng.random() < 0.5,
                                  signed=rng.random() < 0.5, scale=rng.randint(0, 18)))
            elif pick < 0.87:
                items.append(Item("text", width=rng.randint(1, 20), right=rng.random() < 0.6))
            elif pick < 0.94:
                items.append(Item("ascii"))
            else:
                items.append(Item("varint", signed=rng.random() < 0.4, scale=rng.randint(0, 18)))
        if rng.random() < 0.5:
            items.insert(rng.randint(0, len(items)), Item("select", width=1, signed=rng.random() < 0.3))

        # End some binary layouts with stop-bit fields
        if rng.random() < 0.2 and self.longest({"items": items}) < 70:
            items += [self.stop_field(rng) for _ in range(rng.randint(1, 3))]
        return items

    def stop_field(self, rng):
        return Item("field", most=rng.randint(1, 9), signed=rng.random() < 0.3, width=rng.randint(1, 8),
                    scale=rng.randint(0, 18), convert=rng.random() < 0.25)

    def stopbit_items(self):
        rng = self.rng
        items = []
        for _ in range(rng.randint(1, 9)):
            if self.longest({"items": items}) > 90:
                break
            pick = rng.random()
            if pick < 0.6:
                items.append(self.stop_field(rng))
            else:
                items.append(Item("field_text"))
        if rng.random() < 0.5:
            items.insert(rng.randint(0, len(items)), Item("field_select"))

        # Start some stop-bit layouts with binary integers
        if rng.random() < 0.3:
            items[:0] = [Item("int", width=rng.randint(1, 8), big_endian=rng.random() < 0.5,
                              signed=rng.random() < 0.3) for _ in range(rng.randint(1, 2))]
        return items

    def longest(self, type_def):
        total = self.prefix
        for item in type_def["items"]:
            fixed = item.fixed_width()
            if fixed is not None:
                total += fixed
            elif item.kind in ("ascii", "field_text"):
                total += 23
            elif item.kind == "field_select":
                total += 1
            else:
                total += 9
        return total

    def shortest(self, type_def):
        total = self.prefix
        for item in type_def["items"]:
            fixed = item.fixed_width()
            total += fixed if fixed is not None else 1
        return total

    # Write the program of every type
    def microcode(self):
        lines = [f"# random format {self.number}", "", f"program random{self.number}",
                 f"type_offset {self.type_offset}", ""]
        for index, type_def in enumerate(self.types):
            lines.append(f"entry 0x{type_def['byte']:02x} t{index}")
        lines.append("")
        for index, type_def in enumerate(self.types):
            lines += self.type_program(f"t{index}", type_def)
            lines.append("")
        return "\n".join(lines) + "\n"

    def type_program(self, label, type_def):
        rng = self.rng
        items = type_def["items"]
        select = next((i for i, item in enumerate(items) if item.kind in ("select", "field_select")), None)
        branch = type_def["branch"] and select is not None
        head, tail = (items[:select + 1], items[select + 1:]) if branch else (items, [])
        head_words, state = self.walk(head, Walk(self.prefix), rng)
        lines = [f"{label}:"]
        if not branch:
            head_words[-1].sequence = f"end action={type_def['action']}" if rng.random() < 0.8 else "end"
            return lines + ["  " + word.text() for word in head_words]

        # Branch on the selector, then walk the rest twice with other destinations
        compare = head_words[-1]
        condition = rng.choice(("eq", "ne", "lt", "ge"))
        type_def["compare"] = (condition, rng.randrange(128))
        immediate = type_def["compare"][1]
        compare.sequence = f"branch if={condition} slot={compare.select_slot} imm={immediate} to={label}_alt"
        lines += ["  " + word.text() for word in head_words]
        joined = rng.random() < 0.5
        for path in ("main", "alt"):
            words, _ = self.walk(tail, state.copy(), rng)
            if path == "alt":
                lines.append(f"{label}_alt:")
            if joined:
                words[-1].sequence = f"jump to={label}_join" if path == "main" else "next"
            else:
                words[-1].sequence = f"end action={rng.randrange(256)}"
            lines += ["  " + word.text() for word in words]
        if joined:
            lines.append(f"{label}_join:")
            lines.append(f"  x dest={dest(rng, 1)} off=0 w=1 ; end action={type_def['action']}")
        return lines

    def walk(self, items, state, rng):
        words = [Word()]
        for item in items:
            state.place(item, words, rng)
        return words, state

    # Build one message of a type
    def message(self, type_def, rng, truncate=False, unknown=False):
        """Truncated messages stay at the minimum length, so that no packet is malformed."""
        body = bytearray()
        compare = type_def.get("compare")
        for item in type_def["items"]:
            value = None
            if item.kind in ("select", "field_select") and compare:
                immediate = compare[1]
                value = rng.choice((immediate, max(0, immediate - 1), min(127, immediate + 1), rng.randrange(128)))
            body += item.encode(rng, value)
        length = self.prefix + len(body)
        if self.fixed_length:
            body += bytes(rng.randrange(256) for _ in range(max(0, self.fixed_length - length)))
            length = self.fixed_length
        elif truncate and length - 1 >= max(self.min_len, self.prefix + 1):
            length = rng.randint(max(self.min_len, self.prefix + 1), length - 1)
            body = body[:length - self.prefix]
        message = bytearray(rng.randrange(256) for _ in range(self.prefix)) + body
        message = message[:length]
        type_byte = type_def["byte"]
        if unknown:
            known = {t["byte"] for t in self.types}
            type_byte = rng.choice([b for b in range(256) if b not in known])
        message[self.type_offset] = type_byte
        if self.len_width:
            put(message, self.len_offset, self.len_width, length - self.len_adjust, self.len_big_endian)
        return bytes(message)

    def registers(self):
        framing = (self.hdr_len | self.len_offset << 8 | {0: 0, 1: 1, 2: 2, 4: 3}[self.len_width] << 16 |
                   self.len_big_endian << 18 | (self.len_adjust & 0xFF) << 24)
        return {"hdr_session": self.field_reg("session"), "hdr_seq": self.field_reg("sequence"),
                "hdr_count": self.field_reg("count"), "framing": framing}

    def describe(self):
        parts = ["per-packet" if self.per_packet else "per-message"]
        for name in ("session", "sequence", "count"):
            if name in self.fields:
                offset, wide, big_endian = self.fields[name]
                parts.append(f"{name} {64 if wide else 32}{'be' if big_endian else 'le'}@{offset}")
            else:
                parts.append(f"no {name}")
        parts.append(f"hdr {self.hdr_len}")
        if self.len_width:
            parts.append(f"len {self.len_width}{'be' if self.len_big_endian else 'le'}@{self.len_offset}"
                         f" adj {self.len_adjust}")
        else:
            parts.append(f"fixed {self.fixed_length}")
        parts.append(f"type@{self.type_offset}")
        kinds = ",".join(f"{t['style'][0]}{len(t['items'])}{'b' if t.get('compare') else ''}" for t in self.types)
        parts.append(f"types {kinds}")
        return " ".join(parts)


class Walk:
    """Cursor state while a program walks the items of a message."""

    def __init__(self, prefix):
        self.position = prefix
        self.cursor = 0
        self.field_mode = False
        self.field = 0

    def copy(self):
        other = Walk(0)
        other.__dict__.update(self.__dict__)
        return other

    def new_word(self, words):
        words.append(Word())
        return words[-1]

    def advance_to(self, words, target):
        while self.cursor < target:
            step = min(63, target - self.cursor)
            word = words[-1]
            if word.advance:
                word = self.new_word(words)
            word.advance = f"adv bytes {step}"
            self.cursor += step
            self.new_word(words)

    def enter_fields(self, words):
        if not self.field_mode:
            self.advance_to(words, self.position)
            self.field_mode = True
            self.field = 0

    def place(self, item, words, rng):
        if item.kind.startswith("field"):
            self.place_field(item, words, rng)
        else:
            self.place_bytes(item, words, rng)

    def place_bytes(self, item, words, rng):
        width = item.fixed_width()

        # Variable fields convert at the cursor and advance by the converted length
        if width is None:
            if self.position != self.cursor:
                self.advance_to(words, self.position)
            word = words[-1]
            if word.conv or word.advance:
                word = self.new_word(words)
            if item.kind == "ascii":
                limit = rng.choice((0, 24, 28))
                word.conv = f"conv ascii dest={dest(rng, 8)} off=0" + (f" len={limit}" if limit else "")
                word.advance = "adv conv 1"
            else:
                sign = " signed" if item.signed else ""
                word.conv = f"conv varint dest={dest(rng, 8)} off=0 scale={item.scale}{sign}"
                word.advance = "adv conv 0"

            # Leave the next word empty, because it still sees the old cursor
            self.new_word(words)
            self.new_word(words)
            self.cursor = 0
            self.position = 0
            return

        # Step the cursor when the field lies beyond the window
        relative = self.position - self.cursor
        if relative > 63 or (relative + width > 64 and rng.random() < 0.7):
            self.advance_to(words, self.position)
            relative = 0
        word = words[-1]
        order = " be" if getattr(item, "big_endian", False) else ""
        sign = " signed" if getattr(item, "signed", False) else ""
        if item.kind in ("int", "select"):
            if len(word.slots) == 4 or word.advance:
                word = self.new_word(words)
            target = DEST_NONE if item.kind == "select" and rng.random() < 0.5 else dest(rng, width)
            if item.kind == "select":
                word.select_slot = len(word.slots)
            word.slots.append(f"x dest={target} off={relative} w={width}{order}{sign}")
        else:
            if word.conv or word.advance:
                word = self.new_word(words)
            if item.kind == "price":
                word.conv = f"conv binary dest={dest(rng, 8)} off={relative} w={width}{order}{sign} scale={item.scale}"
            else:
                word.conv = f"conv ascii dest={dest(rng, 8)} off={relative} len={width}"
        self.position += width

    def place_field(self, item, words, rng):
        self.enter_fields(words)
        word = words[-1]
        if self.field > 3 and rng.random() < 0.4:
            if word.advance:
                word = self.new_word(words)
            word.advance = f"adv fields {self.field}"
            self.field = 0
            word = self.new_word(words)
        sign = " signed" if getattr(item, "signed", False) else ""
        if item.kind == "field_text" or (item.kind == "field" and item.convert):
            if word.conv or word.advance:
                word = self.new_word(words)
            if item.kind == "field_text":
                word.conv = f"conv ascii dest={dest(rng, 8)} field={self.field}"
            else:
                word.conv = f"conv varint dest={dest(rng, 8)} field={self.field} scale={item.scale}{sign}"
        else:
            if len(word.slots) == 4 or word.advance:
                word = self.new_word(words)
            width = getattr(item, "width", 1)
            target = DEST_NONE if item.kind == "field_select" and rng.random() < 0.5 else dest(rng, width)
            if item.kind == "field_select":
                word.select_slot = len(word.slots)
            word.slots.append(f"x dest={target} field={self.field} w={width}{sign}")
        self.field += 1


def write_case(out, build, number, seed, step_limit):
    rng = random.Random(seed)
    fmt = Format(rng, number)

    # Give each case of a large-build group of four its own feed and slot
    feed = number % 4 if build == "large" else 0
    slot = 2 * feed + rng.randrange(2) if build == "large" else rng.randrange(8)
    if fmt.fields["sequence"][1]:
        first = rng.choice((1, rng.getrandbits(40), (1 << 32) - rng.randint(1, 40)))
    else:
        first = rng.choice((1, rng.getrandbits(40), ((1 << 32) - rng.randint(1, 40)) | rng.getrandbits(8) << 32))
    first_seen = rng.random() < 0.2
    if first_seen and not fmt.fields["sequence"][1]:
        first &= 0xFFFFFFFF
    session = rng.getrandbits(64 if fmt.fields.get("session", (0, False))[1] else 32)
    ctrl = (1 << 1 if rng.random() < 0.3 else 0) | (1 << 2 if fmt.per_packet else 0) | (1 << 3 if first_seen else 0)

    # Build the packets in sequence order
    payloads = []
    unit = first
    for index in range(rng.randint(4, 12)):
        messages = []
        heartbeat = index not in (0,) and rng.random() < 0.04
        budget = rng.choice((200, 600, 1400))
        while not heartbeat and len(messages) < 10:
            type_def = rng.choice(fmt.types)
            message = fmt.message(type_def, rng, truncate=rng.random() < 0.03, unknown=rng.random() < 0.02)
            if messages and sum(map(len, messages)) + len(message) > budget:
                break
            messages.append(message)
            if rng.random() < 0.25:
                break
        payload = bytearray(rng.randrange(256) for _ in range(fmt.hdr_len))
        if "session" in fmt.fields:
            fmt.put_header(payload, "session", session)
        fmt.put_header(payload, "sequence", unit)
        fmt.put_header(payload, "count", len(messages))
        payloads.append(bytes(payload) + b"".join(messages))
        unit += 1 if fmt.per_packet else len(messages)

    # Lose packets on one line at a time, never the first or the last
    line_a, line_b = lines_of(build, feed)
    spacing_us = rng.choice((0.0, 0.5, 1.0, 2.0))
    a_frames, b_frames = [], []
    errors = 0
    delay_us = 0.0
    for index, payload in enumerate(payloads):
        edge = index in (0, len(payloads) - 1)
        lost = None if edge else rng.choices((None, "A", "B"), weights=(84, 8, 8))[0]
        for side, frames in (("A", a_frames), ("B", b_frames)):
            if lost == side:
                continue
            item = frame(feed, side, payload)
            item.time = (index * spacing_us + delay_us) * 1e-6
            frames.append(item)

        # Flag a frame error on A's copy of some packets that B also carries.
        # Later packets wait until the errored frame has ended and 300 cycles
        # more at 10 Gb/s, because its end may be reported up to 64 cycles late.
        if lost is None and index > 0 and rng.random() < 0.05:
            errors |= 1 << (len(a_frames) - 1)
            delay_us += (len(a_frames[-1]) + 24) * 8 / 10e3 + 300 / 425
    name = f"case{number:03d}"
    wrpcap(os.path.join(out, f"{name}_a.pcap"), a_frames, nano=True)
    wrpcap(os.path.join(out, f"{name}_b.pcap"), b_frames, nano=True)
    with open(os.path.join(out, f"{name}.uc"), "w") as text:
        text.write(fmt.microcode())
    registers = fmt.registers()
    fields = [f"case {number}", f"seed {seed}", f"feed {feed}", f"slot {slot}", f"ctrl {ctrl:#x}",
              f"first_seq {first:#x}", f"step_limit {step_limit}", f"skew {rng.randint(150, 600)}",
              f"line_a {line_a}", f"line_b {line_b}", f"min_len {fmt.min_len}",
              f"ready {rng.choice((100, 100, 100, rng.randint(50, 90)))}"]
    fields.append(f"errors_a {errors:#x}")
    fields += [f"{key} {value:#x}" for key, value in registers.items()]
    return " ".join(fields) + " desc " + fmt.describe()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=31337)
    parser.add_argument("--build", choices=("large", "small"), action="append")
    args = parser.parse_args()
    print(f"gen_random: seed {args.seed}, output {args.out}")
    for build in args.build or ("large", "small"):
        folder = os.path.join(args.out, "cases", build, "random")
        os.makedirs(folder, exist_ok=True)
        lines = []
        group_size = 4 if build == "large" else 1
        base = args.seed * 1000003 + (0 if build == "small" else 500000)
        for number in range(CASES[build]):
            # Draw STEP_LIMIT once per group, since the cases of a group share it
            group_rng = random.Random(base + 900000 + number // group_size)
            step_limit = group_rng.randint(3, 10) if group_rng.random() < 0.1 else 64
            lines.append(write_case(folder, build, number, base + number, step_limit))
        with open(os.path.join(folder, "cases.txt"), "w") as text:
            text.write(f"# generated by gen_random.py, seed {args.seed}\n")
            for feed in range(4 if build == "large" else 1):
                for index, side in enumerate("AB"):
                    text.write(f"match {2 * feed + index} {group(feed, side)} {port(feed)} {feed} {side}\n")
            text.write("\n".join(lines) + "\n")
        print(f"  {build}/random: {len(lines)} formats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
