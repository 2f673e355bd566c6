// Extraction engine unit tests

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

using fxtb::Bench;
using fxtb::Message;
using Uw = pfh::MicrowordBuilder;

namespace {

constexpr unsigned kBase = 100;

unsigned pick(Bench& b, unsigned n) { return unsigned(b.random()() % n); }
bool chance(Bench& b, unsigned percent) { return pick(b, 100) < percent; }

std::vector<uint8_t> random_bytes(Bench& b, unsigned n) {
  std::vector<uint8_t> out(n);
  for (auto& v : out) v = uint8_t(b.random()());
  return out;
}

// Stop-bit integer of n bytes, the last with bit 7 set, or none when stop is false
std::vector<uint8_t> stop_bit(Bench& b, unsigned n, bool stop = true) {
  std::vector<uint8_t> out(n);
  for (auto& v : out) v = uint8_t(b.random()() & 0x7Fu);
  if (stop && n > 0) out.back() |= 0x80u;
  return out;
}

void append(std::vector<uint8_t>& to, const std::vector<uint8_t>& from) {
  to.insert(to.end(), from.begin(), from.end());
}

// Byte-mode or field-mode extract slot with every field given
void set_slot(pfh::Microword& word, unsigned slot, unsigned dest, unsigned width, bool big_endian,
              bool sign, bool field_mode, unsigned offset) {
  unsigned lsb = PFH_UW_SLOT_LSB(slot);
  word.set_field(lsb + PFH_UW_SLOT_DEST, 6, dest);
  word.set_field(lsb + PFH_UW_SLOT_WIDTH, 3, width - 1);
  word.set_field(lsb + PFH_UW_SLOT_BIG_ENDIAN, 1, big_endian);
  word.set_field(lsb + PFH_UW_SLOT_SIGN, 1, sign);
  word.set_field(lsb + PFH_UW_SLOT_FIELD_MODE, 1, field_mode);
  word.set_field(lsb + PFH_UW_SLOT_OFFSET, 6, offset);
}

// Point every type of a slot and bank at one program
void dispatch_all(Bench& b, unsigned slot, unsigned bank, unsigned pc) {
  b.jump_all(slot, bank, PFH_JT_ENTRY(pc));
}

// Send messages against one program and check them
void run_messages(Bench& b, const std::vector<std::vector<uint8_t>>& messages, unsigned slot = 0,
                  unsigned bank = 0) {
  for (const auto& bytes : messages) b.send(b.make_message(bytes, slot, bank));
  b.drain();
}

// Three-microword frame that exposes the converted length at body bytes 0 and 1
std::vector<pfh::Microword> length_probe(const pfh::Microword& first) {
  return {first, Uw().bytes(0, 0, 0, 1), Uw().bytes(0, 1, 0, 1).end()};
}

pfh::Microword with_conv_advance(pfh::Microword word, unsigned amount) {
  word.set_field(PFH_UW_ADV_KIND, 2, PFH_ADV_CONV);
  word.set_field(PFH_UW_ADV_AMOUNT, 6, amount);
  return word;
}

std::vector<uint8_t> pad_to(std::vector<uint8_t> bytes, unsigned length, Bench& b) {
  while (bytes.size() < length) bytes.push_back(uint8_t(b.random()()));
  if (bytes.size() > fxtb::kMessageMax) bytes.resize(fxtb::kMessageMax);
  return bytes;
}

// Byte mode

void test_byte_modes(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  unsigned configs = 0;
  for (unsigned width = 1; width <= 8; ++width) {
    for (unsigned big_endian = 0; big_endian < 2; ++big_endian) {
      for (unsigned sign = 0; sign < 2; ++sign) {
        std::printf("  width %u %s %s\n", width, big_endian ? "big-endian" : "little-endian",
                    sign ? "signed" : "unsigned");
        for (unsigned round = 0; round < 4; ++round) {
          pfh::Microword word = Uw().end();
          unsigned slot = pick(b, 4);
          unsigned offset = round == 0 ? 0 : pick(b, 64);
          unsigned dest = round == 1 ? 40 - width / 2 : pick(b, 33);
          set_slot(word, slot, dest, width, big_endian, sign, false, offset);

          // Fill the other slots with random byte-mode reads
          for (unsigned other = 0; other < 4; ++other) {
            if (other == slot) continue;
            static const unsigned dests[] = {63, 40, 50, 62, 39, 0};
            set_slot(word, other, round == 3 ? pick(b, 40) : dests[pick(b, 6)], 1 + pick(b, 8),
                     chance(b, 50), chance(b, 50), false, pick(b, 64));
          }
          b.load(0, 0, kBase, {word});

          // Messages that hold the field, that end inside it, and negative values
          std::vector<std::vector<uint8_t>> messages;
          for (unsigned m = 0; m < 6; ++m) {
            unsigned length = offset + width + (m == 0 ? 0 : pick(b, 16));
            if (m == 1) length = offset + width - 1;
            if (m == 2) length = 1 + pick(b, 128);
            length = std::max(1u, std::min(length, 128u));
            std::vector<uint8_t> bytes = random_bytes(b, length);
            if (m == 3 || m == 4) {
              for (auto& v : bytes) v = m == 3 ? (v | 0x80u) : (v & 0x7Fu);
            }
            messages.push_back(bytes);
          }
          run_messages(b, messages);
          ++configs;
        }
      }
    }
  }
  std::printf("  %u microwords\n", configs);
}

// Stop-bit field mode

std::vector<uint8_t> stop_bit_message(Bench& b, unsigned fields, unsigned max_bytes) {
  std::vector<uint8_t> bytes;
  for (unsigned f = 0; f < fields && bytes.size() < 120; ++f) {
    unsigned n = 1 + pick(b, max_bytes);
    std::vector<uint8_t> field = stop_bit(b, n);
    if (chance(b, 30)) field[0] |= 0x40u;
    append(bytes, field);
  }
  return bytes;
}

void test_field_modes(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  for (unsigned sign = 0; sign < 2; ++sign) {
    for (unsigned index = 0; index < 12; ++index) {
      std::printf("  %s field index %u\n", sign ? "signed" : "unsigned", index);
      pfh::Microword first = Uw();
      pfh::Microword second = Uw().end();
      set_slot(first, 0, 0, 8, false, sign, true, index);
      set_slot(first, 1, 8, 1 + pick(b, 8), chance(b, 50), sign, true, pick(b, 12));
      set_slot(first, 2, 16, 8, false, sign, true, (index + 1) % 64);
      set_slot(first, 3, 36, 8, false, sign, true, index);

      // Field index from a moved cursor
      first.set_field(PFH_UW_ADV_KIND, 2, chance(b, 50) ? PFH_ADV_BYTES : PFH_ADV_FIELDS);
      first.set_field(PFH_UW_ADV_AMOUNT, 6, 1 + pick(b, 3));
      set_slot(second, 0, 24, 8, false, sign, true, index);
      set_slot(second, 3, 32, 1 + pick(b, 8), false, sign, true, pick(b, 4));
      b.load(0, 0, kBase, {first, second});

      std::vector<std::vector<uint8_t>> messages;
      for (unsigned m = 0; m < 8; ++m) {
        std::vector<uint8_t> bytes = stop_bit_message(b, index + 3, m < 4 ? 9 : 3);
        if (m == 5) bytes.resize(std::max<size_t>(1, bytes.size() / 2));
        if (m == 6) {
          // Ten bytes with no stop bit in the field read
          bytes = stop_bit_message(b, index, 3);
          append(bytes, stop_bit(b, 10, false));
          append(bytes, stop_bit(b, 2));
        }
        if (m == 7) {
          // Nine-byte integers with the sign bit set
          bytes.clear();
          for (unsigned f = 0; f < index + 3 && bytes.size() < 110; ++f) {
            std::vector<uint8_t> field = stop_bit(b, 9);
            field[0] |= 0x40u;
            append(bytes, field);
          }
        }
        if (bytes.empty()) bytes.push_back(0x80u);
        messages.push_back(bytes);
      }
      run_messages(b, messages);
    }
  }
}

// Converter cases

struct AsciiCase {
  const char* text;
  unsigned len;  // LEN field, 0 meaning 32
};

void test_ascii(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  static const AsciiCase cases[] = {
      {"0", 0},
      {"123", 0},
      {"-123.45", 0},
      {"+7;", 0},
      {"   42,", 0},
      {"  -0.5 ", 0},
      {"123456789012345678", 0},
      {"1234567890123456789", 0},
      {"-123456789012345678", 0},
      {"999999999999999999", 0},
      {"-999999999999999999", 0},
      {"92233720368.5477580", 0},
      {"92233720368.547758", 0},
      {"92233720368", 0},
      {"-92233720368", 0},
      {"92233720369", 0},
      {"-92233720369", 0},
      {"1.123456789", 0},
      {"-1.123456789", 0},
      {"0.000000000000000001", 0},
      {"12345678.12345678901", 0},
      {".5", 0},
      {"5.", 0},
      {".", 0},
      {"-", 0},
      {"+", 0},
      {"  ", 0},
      {"x", 0},
      {"1.2.3", 0},
      {"12a", 0},
      {"+ 5", 0},
      {"1 2", 0},
      {"--1", 0},
      {"  +00012.500", 0},
      {"12345", 3},
      {"12345", 1},
      {"    9", 4},
      {"    9", 5},
      {"1234567890123456789012345678901234", 31},
      {"1234567890.123456", 0},
      {"                              12", 0},
      {"                               12", 0},
  };

  // Byte mode, then the same text ending at the message end
  for (const AsciiCase& c : cases) {
    for (unsigned at_end = 0; at_end < 2; ++at_end) {
      unsigned offset = pick(b, 40);
      pfh::Microword first = with_conv_advance(Uw().ascii(8, offset, c.len), pick(b, 4));
      b.load(0, 0, kBase, length_probe(first));
      std::vector<uint8_t> bytes = random_bytes(b, offset);
      append(bytes, fxtb::text(c.text));
      if (!at_end) append(bytes, fxtb::text(";"));
      bytes = pad_to(bytes, bytes.size() + (at_end ? 0 : 4), b);
      run_messages(b, {bytes});
    }
  }
  std::printf("  byte mode, %zu texts\n", sizeof cases / sizeof cases[0]);

  // Field mode, the last character carries the stop bit
  static const char* fields[] = {"0", "42", "-1.5", "+3.25", "  7", "123456789012345678", "1234567890123456789",
                                 "1.2.3", "12a", "-", ".", "999999999999999999", "1.123456789", "   -12.000"};
  for (const char* field : fields) {
    for (unsigned index = 0; index < 3; ++index) {
      for (unsigned len : {0u, 4u, 31u}) {
        pfh::Microword first = with_conv_advance(Uw().ascii(16, index, len, true), pick(b, 3));
        b.load(0, 0, kBase, length_probe(first));
        std::vector<uint8_t> bytes;
        for (unsigned f = 0; f < index; ++f) append(bytes, stop_bit(b, 1 + pick(b, 3)));
        std::vector<uint8_t> chars = fxtb::text(field);
        chars.back() |= 0x80u;
        append(bytes, chars);
        append(bytes, random_bytes(b, pick(b, 6)));
        run_messages(b, {bytes});

        // Same field with no stop bit before the message end
        chars.back() &= 0x7Fu;
        std::vector<uint8_t> open;
        for (unsigned f = 0; f < index; ++f) append(open, stop_bit(b, 1));
        append(open, chars);
        run_messages(b, {open});
      }
    }
  }
  std::printf("  field mode, %zu fields\n", sizeof fields / sizeof fields[0]);
}

void test_varint(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  for (unsigned length = 1; length <= 10; ++length) {
    for (unsigned sign = 0; sign < 2; ++sign) {
      std::printf("  varint %u bytes %s\n", length, sign ? "signed" : "unsigned");
      for (unsigned scale : {0u, 1u, 8u, 9u, 17u, 31u, unsigned(pick(b, 32))}) {
        for (unsigned field_mode = 0; field_mode < 2; ++field_mode) {
          unsigned offset = field_mode ? pick(b, 3) : pick(b, 20);
          pfh::Microword first = with_conv_advance(Uw().varint(3, offset, scale, sign, field_mode), pick(b, 3));
          b.load(0, 0, kBase, length_probe(first));
          std::vector<std::vector<uint8_t>> messages;
          for (unsigned m = 0; m < 4; ++m) {
            std::vector<uint8_t> bytes = field_mode ? stop_bit_message(b, offset, 4) : random_bytes(b, offset);
            std::vector<uint8_t> value = stop_bit(b, length, length <= 9);
            if (m == 1) value[0] |= 0x40u;
            if (m == 2) {
              for (auto& v : value) v |= 0x7Fu;
              if (length <= 9) value.back() |= 0x80u;
            }
            if (m == 3 && length > 1) value[0] &= 0x80u;
            append(bytes, value);
            if (m != 3) append(bytes, random_bytes(b, pick(b, 4)));
            messages.push_back(pad_to(bytes, bytes.size(), b));
          }
          run_messages(b, messages);
        }
      }
    }
  }
}

void test_binary(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  for (unsigned width = 1; width <= 8; ++width) {
    for (unsigned big_endian = 0; big_endian < 2; ++big_endian) {
      for (unsigned sign = 0; sign < 2; ++sign) {
        std::printf("  binary width %u %s %s\n", width, big_endian ? "big-endian" : "little-endian",
                    sign ? "signed" : "unsigned");
        for (unsigned scale : {0u, 2u, 8u, 9u, 12u, 19u, 31u}) {
          for (unsigned field_mode = 0; field_mode < 2; ++field_mode) {
            unsigned offset = field_mode ? pick(b, 3) : pick(b, 30);
            pfh::Microword first =
                with_conv_advance(Uw().binary(32, offset, width, big_endian, sign, scale, field_mode), pick(b, 3));
            b.load(0, 0, kBase, length_probe(first));
            std::vector<std::vector<uint8_t>> messages;
            for (unsigned m = 0; m < 4; ++m) {
              std::vector<uint8_t> bytes = field_mode ? stop_bit_message(b, offset, 3) : random_bytes(b, offset);
              std::vector<uint8_t> value = random_bytes(b, width);
              if (m == 1) value[big_endian ? 0 : width - 1] |= 0x80u;
              if (m == 2) std::fill(value.begin(), value.end(), 0xFFu);
              if (m == 3) value.resize(pick(b, width));
              append(bytes, value);
              if (m != 3) append(bytes, random_bytes(b, pick(b, 4)));
              if (bytes.empty()) bytes.push_back(0);
              messages.push_back(bytes);
            }
            run_messages(b, messages);
          }
        }
      }
    }
  }
}

// Sequencing

void test_branches(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  static const char* names[] = {"equal", "not equal", "less than", "greater or equal"};
  for (unsigned cond = 0; cond < 4; ++cond) {
    for (unsigned slot = 0; slot < 4; ++slot) {
      for (unsigned field_mode = 0; field_mode < 2; ++field_mode) {
        std::printf("  %s on slot %u%s\n", names[cond], slot, field_mode ? " field mode" : "");
        unsigned imm = pick(b, 256);
        unsigned width = 1 + pick(b, 8);
        unsigned offset = field_mode ? 1 : 1 + pick(b, 8);
        unsigned target = kBase + 40 + pick(b, 100);
        pfh::Microword head = Uw().branch(cond, slot, imm, target);
        set_slot(head, slot, chance(b, 50) ? 63 : 0, width, chance(b, 50), chance(b, 50), field_mode, offset);
        b.load(0, 0, kBase, {head, Uw().end().action(0x11)});
        b.load(0, 0, target, {Uw().end().action(0x22)});

        // Values below, at and above the compare value, above 255, and past the end
        std::vector<std::vector<uint8_t>> messages;
        for (int delta : {-1, 0, 1, 256, 1000}) {
          uint64_t value = uint64_t(int64_t(imm) + delta);
          std::vector<uint8_t> bytes = {0x01};
          if (field_mode) {
            std::vector<uint8_t> groups;
            uint64_t v = value & 0x3FFFFu;
            do {
              groups.insert(groups.begin(), uint8_t(v & 0x7Fu));
              v >>= 7;
            } while (v);
            groups.back() |= 0x80u;
            append(bytes, groups);
          } else {
            for (unsigned i = 0; i < width; ++i) bytes.push_back(uint8_t(value >> (8 * i)));
          }
          append(bytes, random_bytes(b, 12));
          messages.push_back(bytes);
        }
        messages.push_back({0x01});
        messages.push_back(random_bytes(b, 20));
        run_messages(b, messages);
      }
    }
  }
}

void test_jump_action(Bench& b) {
  dispatch_all(b, 0, 0, kBase);

  // Action written by next, jump and end, and never by a branch
  std::printf("  action writes\n");
  b.load(0, 0, kBase,
         {Uw().action(0x10), Uw().jump(kBase + 5).action(0x20), Uw().end().action(0x99), Uw(), Uw(),
          Uw().branch(PFH_COND_NE, 0, 0x55, kBase + 7).bytes(0, 63, 0, 1), Uw().end(),
          Uw().bytes(1, 0, 0, 2).end().action(0x33)});
  run_messages(b, {random_bytes(b, 4), {0x55, 1}, {0x00}});

  // Last action wins and a program with no write leaves 0
  std::printf("  last action and no action\n");
  b.load(0, 0, kBase, {Uw().action(0x41), Uw().action(0x42), Uw().end()});
  run_messages(b, {random_bytes(b, 3)});
  b.load(0, 0, kBase, {Uw().bytes(0, 0, 0, 4), Uw().end()});
  run_messages(b, {random_bytes(b, 8)});

  // Jump forward and backward, and the program counter wrapping
  std::printf("  jumps and wrap\n");
  dispatch_all(b, 0, 0, 510);
  b.load(0, 0, 510, {Uw().bytes(0, 0, 0, 1).action(1), Uw().bytes(1, 1, 1, 1)});
  b.load(0, 0, 0, {Uw().bytes(2, 2, 2, 1).jump(300)});
  b.load(0, 0, 300, {Uw().bytes(3, 3, 3, 1).branch(PFH_COND_EQ, 3, 0x7E, 511), Uw().end().action(7)});
  run_messages(b, {random_bytes(b, 5), {1, 2, 3, 0x7E, 5}});

  // Branch into the wrap
  dispatch_all(b, 0, 0, kBase);
  b.load(0, 0, kBase, {Uw().bytes(0, 63, 0, 1).branch(PFH_COND_GE, 0, 0x80, 511), Uw().end().action(3)});
  b.load(0, 0, 511, {Uw().action(4)});
  b.load(0, 0, 0, {Uw().end()});
  run_messages(b, {{0x81}, {0x10}, {0x80, 0x00}});

  // Jump to itself until the step limit
  std::printf("  jump loop\n");
  b.load(0, 0, kBase, {Uw().bytes(0, 0, 0, 1).jump(kBase).action(9)});
  run_messages(b, {random_bytes(b, 2)});
}

void test_cursor(Bench& b) {
  dispatch_all(b, 0, 0, kBase);

  // Byte advance of every amount
  std::printf("  byte advance\n");
  for (unsigned amount = 0; amount < 64; ++amount) {
    b.load(0, 0, kBase,
           {Uw().bytes(0, 0, 0, 1).advance(PFH_ADV_BYTES, amount), Uw().bytes(0, 1, 0, 1).advance(PFH_ADV_BYTES, 1),
            Uw().bytes(0, 2, 0, 2).bytes(1, 4, 63, 1).end()});
    run_messages(b, {random_bytes(b, 128), random_bytes(b, 1 + pick(b, 80))});
  }

  // Field advance, including running out of stop bits
  std::printf("  field advance\n");
  for (unsigned amount = 0; amount < 20; ++amount) {
    b.load(0, 0, kBase,
           {Uw().advance(PFH_ADV_FIELDS, amount), Uw().bytes(0, 0, 0, 2).field(1, 2, 0, 4).advance(PFH_ADV_FIELDS, 1),
            Uw().field(0, 8, 0, 8).bytes(1, 16, 0, 1).end()});
    run_messages(b, {stop_bit_message(b, 30, 3), stop_bit_message(b, amount / 2 + 1, 4), random_bytes(b, 40)});
  }

  // Converted length lands one microword late and adds to that microword's own advance
  std::printf("  converted-length advance\n");
  for (unsigned round = 0; round < 40; ++round) {
    unsigned amount = pick(b, 64);
    unsigned second_kind = pick(b, 4);
    pfh::Microword first = Uw().ascii(20, pick(b, 4), 0).advance(PFH_ADV_CONV, amount);
    if (round % 3 == 1) first = Uw().varint(20, pick(b, 4), 0, false).advance(PFH_ADV_CONV, amount);
    if (round % 3 == 2) first = Uw().binary(20, pick(b, 4), 1 + pick(b, 8), false, false, 0).advance(PFH_ADV_CONV, amount);
    pfh::Microword second = Uw().bytes(0, 0, 0, 1).advance(second_kind, pick(b, 6));
    if (second_kind == PFH_ADV_CONV) second = Uw().bytes(0, 0, 0, 1).varint(28, 0, 0, false).advance(PFH_ADV_CONV, pick(b, 4));
    b.load(0, 0, kBase, {first, second, Uw().bytes(0, 1, 0, 1).bytes(1, 2, 1, 1), Uw().bytes(0, 3, 0, 1).end()});
    std::vector<uint8_t> bytes = fxtb::text(std::to_string(b.random()() % 100000000) + ".25 ");
    append(bytes, stop_bit_message(b, 20, 3));
    run_messages(b, {pad_to(bytes, 128, b), stop_bit_message(b, 40, 2)});
  }

  // Large cursor values
  std::printf("  cursor past the message end\n");
  b.load(0, 0, kBase,
         {Uw().advance(PFH_ADV_BYTES, 63), Uw().advance(PFH_ADV_BYTES, 63), Uw().bytes(0, 0, 10, 1).advance(PFH_ADV_BYTES, 63),
          Uw().advance(PFH_ADV_BYTES, 63), Uw().advance(PFH_ADV_BYTES, 63), Uw().bytes(1, 1, 0, 1).advance(PFH_ADV_BYTES, 2),
          Uw().bytes(2, 2, 0, 1).jump(kBase + 8), Uw(), Uw().end()});
  run_messages(b, {random_bytes(b, 128), random_bytes(b, 64)});
}

void test_step_limit(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  b.load(0, 0, kBase, {Uw().bytes(0, 0, 0, 1), Uw().bytes(0, 1, 1, 1), Uw().bytes(0, 2, 2, 1).end().action(5)});
  for (unsigned limit : {0u, 1u, 2u, 3u, 4u, 64u, 255u}) {
    std::printf("  step limit %u, three microwords\n", limit);
    b.set_step_limit(limit);
    run_messages(b, {random_bytes(b, 3), random_bytes(b, 1)});
  }

  // Loop until the limit
  b.load(0, 0, kBase + 20, {Uw().bytes(0, 0, 0, 1).advance(PFH_ADV_BYTES, 1), Uw().jump(kBase + 20).action(1)});
  dispatch_all(b, 0, 0, kBase + 20);
  for (unsigned limit : {1u, 2u, 7u, 64u, 255u}) {
    std::printf("  step limit %u, loop\n", limit);
    b.set_step_limit(limit);
    run_messages(b, {random_bytes(b, 128), random_bytes(b, 3)});
  }

  // Long program that ends exactly at the limit
  std::vector<pfh::Microword> program(200, Uw().advance(PFH_ADV_BYTES, 0));
  program.back() = Uw().bytes(0, 0, 0, 1).end();
  b.load(0, 0, kBase, program);
  dispatch_all(b, 0, 0, kBase);
  for (unsigned limit : {199u, 200u, 201u}) {
    std::printf("  step limit %u, 200 microwords\n", limit);
    b.set_step_limit(limit);
    run_messages(b, {random_bytes(b, 2)});
  }
  b.set_step_limit(PFH_STEP_LIMIT_RESET);
}

void test_unknown_type(Bench& b) {
  b.load(0, 0, kBase, {Uw().bytes(0, 0, 0, 8).end().action(0x5A)});
  b.load(1, 0, kBase + 1, {Uw().bytes(0, 8, 0, 8).end().action(0xA5)});
  for (unsigned t = 0; t < PFH_JT_ENTRIES; ++t) {
    b.write_jump(0, 0, t, (t % 3 == 0) ? 0 : PFH_JT_ENTRY(kBase));
    b.write_jump(1, 0, t, (t % 5 == 0) ? (kBase + 1) : PFH_JT_ENTRY(kBase + 1));
  }
  for (unsigned offset : {0u, 1u, 5u, 63u, 64u, 100u, 126u, 127u}) {
    std::printf("  type offset %u\n", offset);
    b.set_type_offset(0, offset);
    b.set_type_offset(1, 127 - offset);
    for (unsigned m = 0; m < 12; ++m) {
      unsigned length = m < 4 ? offset + m : 1 + pick(b, 128);
      length = std::max(1u, std::min(length, 128u));
      if (m == 4) length = std::max(1u, offset);
      b.send(b.make_message(random_bytes(b, length), m & 1u, 0));
    }
    b.drain();
  }
  b.set_type_offset(0, 0);
  b.set_type_offset(1, 0);
}

void test_past_end(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  for (unsigned round = 0; round < 64; ++round) {
    pfh::Microword word = Uw().end();
    for (unsigned slot = 0; slot < 4; ++slot) {
      set_slot(word, slot, 8 * slot + pick(b, 4), 1 + pick(b, 8), chance(b, 50), chance(b, 50), chance(b, 30),
               pick(b, 64));
    }
    pfh::Microword conv = word;
    unsigned op = 1 + round % 3;
    conv.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_DEST, 6, 32);
    conv.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_OP, 2, op);
    conv.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_OFFSET, 6, pick(b, 64));
    conv.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_LEN, 5, pick(b, 32));
    conv.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_FIELD_MODE, 1, chance(b, 30));
    b.load(0, 0, kBase, {conv});
    std::vector<std::vector<uint8_t>> messages;
    for (unsigned m = 0; m < 4; ++m) {
      unsigned length = m == 0 ? 1 : m == 1 ? 128 : 1 + pick(b, 64);
      messages.push_back(m == 3 ? stop_bit_message(b, 4, 3) : random_bytes(b, length));
    }
    run_messages(b, messages);
  }
  std::printf("  64 microwords with reads past the end\n");
}

// Slots that neither write nor branch, reading past the end
void test_idle_slots(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  for (unsigned dest : {63u, 40u, 62u}) {
    for (unsigned field_mode = 0; field_mode < 2; ++field_mode) {
      for (unsigned slot = 0; slot < 4; ++slot) {
        std::printf("  slot %u dest %u %s mode\n", slot, dest, field_mode ? "field" : "byte");
        pfh::Microword word = Uw().bytes(slot ^ 1u, 0, 0, 1).end();
        set_slot(word, slot, dest, 4, false, false, field_mode, 6);
        b.load(0, 0, kBase, {word});
        run_messages(b, {random_bytes(b, 4), stop_bit(b, 5, true), random_bytes(b, 12)});
      }
    }
  }

  // Idle slots after the cursor has passed the end
  b.load(0, 0, kBase, {Uw().bytes(0, 0, 0, 2).advance(PFH_ADV_BYTES, 60), Uw().end().action(1)});
  run_messages(b, {random_bytes(b, 8), random_bytes(b, 70)});
}

void test_write_order(Bench& b) {
  dispatch_all(b, 0, 0, kBase);

  // Higher slot wins within a microword
  std::printf("  slot order\n");
  b.load(0, 0, kBase, {Uw().bytes(0, 4, 0, 8).bytes(1, 6, 8, 4).bytes(2, 5, 16, 2).bytes(3, 7, 24, 1).end()});
  run_messages(b, {random_bytes(b, 32), random_bytes(b, 18)});
  b.load(0, 0, kBase, {Uw().bytes(3, 4, 0, 8).bytes(2, 6, 8, 4).bytes(1, 5, 16, 2).bytes(0, 7, 24, 1).end()});
  run_messages(b, {random_bytes(b, 32)});

  // Later microword wins over earlier
  std::printf("  microword order\n");
  b.load(0, 0, kBase,
         {Uw().bytes(3, 10, 0, 8), Uw().bytes(0, 12, 8, 4), Uw().bytes(0, 9, 16, 2).end()});
  run_messages(b, {random_bytes(b, 32)});

  // Converter wins over every slot, even slots of later microwords
  std::printf("  converter order\n");
  b.load(0, 0, kBase,
         {Uw().binary(16, 0, 8, false, false, 8).bytes(3, 16, 8, 8),
          Uw().bytes(0, 18, 16, 8).bytes(1, 20, 24, 4).binary(33, 8, 8, true, false, 8),
          Uw().bytes(3, 30, 0, 8).ascii(36, 20, 0).end()});
  run_messages(b, {random_bytes(b, 40), pad_to(fxtb::text("01234567890123456789-42.5"), 30, b)});

  // Later converter wins over earlier converter
  b.load(0, 0, kBase,
         {Uw().binary(0, 0, 8, false, false, 8), Uw().binary(4, 8, 8, false, false, 8).bytes(0, 0, 16, 8),
          Uw().varint(2, 0, 8, false, true).end()});
  run_messages(b, {random_bytes(b, 24), stop_bit_message(b, 6, 3)});
}

// Random programs

pfh::Microword random_word(Bench& b, unsigned base, unsigned length, bool last, bool every_slot_writes = false,
                           bool settled = false) {
  pfh::Microword word;
  for (auto& w : word.word) w = uint32_t(b.random()());
  for (unsigned slot = 0; slot < 4; ++slot) {
    unsigned lsb = PFH_UW_SLOT_LSB(slot);
    unsigned dest = chance(b, 40) ? 63 : chance(b, 90) ? pick(b, 40) : 40 + pick(b, 24);
    if (every_slot_writes) dest = pick(b, 40);
    word.set_field(lsb + PFH_UW_SLOT_DEST, 6, dest);
    word.set_field(lsb + PFH_UW_SLOT_FIELD_MODE, 1, chance(b, 25));
    word.set_field(lsb + PFH_UW_SLOT_OFFSET, 6, chance(b, 80) ? pick(b, 16) : pick(b, 64));
  }
  unsigned conv = PFH_UW_CONV_LSB;
  word.set_field(conv + PFH_UW_CONV_DEST, 6, chance(b, 30) ? 63 : pick(b, 40));
  word.set_field(conv + PFH_UW_CONV_OP, 2, chance(b, 30) ? 0 : 1 + pick(b, 3));
  word.set_field(conv + PFH_UW_CONV_SCALE, 5, chance(b, 70) ? pick(b, 10) : pick(b, 32));
  word.set_field(conv + PFH_UW_CONV_OFFSET, 6, chance(b, 80) ? pick(b, 16) : pick(b, 64));
  word.set_field(conv + PFH_UW_CONV_FIELD_MODE, 1, chance(b, 25));
  if (settled && word.field(conv + PFH_UW_CONV_OP, 2) == PFH_CONV_ASCII && word.field(conv + PFH_UW_CONV_FIELD_MODE, 1)) {
    word.set_field(conv + PFH_UW_CONV_LEN, 5, chance(b, 50) ? 0 : 9 + pick(b, 23));
  }

  unsigned op = pick(b, 100);
  unsigned seq_op = op < 55 ? PFH_SEQ_NEXT : op < 75 ? PFH_SEQ_BRANCH : op < 82 ? PFH_SEQ_JUMP : PFH_SEQ_END;
  if (last) seq_op = chance(b, 85) ? PFH_SEQ_END : PFH_SEQ_JUMP;
  word.set_field(PFH_UW_SEQ_OP, 2, seq_op);
  word.set_field(PFH_UW_TARGET, 9, (base + pick(b, length)) & 0x1FFu);
  if (chance(b, 60)) word.set_field(PFH_UW_IMM, 8, pick(b, 4));
  unsigned kind = pick(b, 4);
  word.set_field(PFH_UW_ADV_KIND, 2, kind);
  word.set_field(PFH_UW_ADV_AMOUNT, 6, chance(b, 85) ? pick(b, 8) : pick(b, 64));
  return word;
}

std::vector<uint8_t> random_message(Bench& b) {
  unsigned length = chance(b, 70) ? 4 + pick(b, 60) : 1 + pick(b, 128);
  switch (pick(b, 4)) {
    case 0: return random_bytes(b, length);
    case 1: {
      std::vector<uint8_t> bytes = stop_bit_message(b, 40, 4);
      bytes.resize(std::max<size_t>(1, std::min<size_t>(bytes.size(), length)));
      return bytes;
    }
    default: {
      static const char alphabet[] = "0123456789012345678901234567890123456789  ..--+,;x";
      std::vector<uint8_t> bytes(length);
      for (auto& v : bytes) {
        v = uint8_t(alphabet[pick(b, sizeof alphabet - 1)]);
        if (chance(b, 10)) v |= 0x80u;
        if (chance(b, 5)) v = uint8_t(b.random()());
      }
      return bytes;
    }
  }
}

// Message on which every stop-bit read finds its stop bit within nine bytes
std::vector<uint8_t> settled_message(Bench& b) {
  std::vector<uint8_t> bytes = random_message(b);
  unsigned run = 0;
  for (auto& v : bytes) {
    run = (v & 0x80u) ? 0 : run + 1;
    if (run == 9) {
      v |= 0x80u;
      run = 0;
    }
  }
  bytes.back() |= 0x80u;
  return bytes;
}

void test_random(Bench& b, unsigned messages, bool every_slot_writes, bool settled = false) {
  struct Use {
    unsigned slot;
    unsigned bank;
  };
  unsigned sent = 0;
  unsigned epoch = 0;
  while (sent < messages) {
    // Draw programs into a few slots and banks
    std::vector<Use> uses;
    for (unsigned i = 0; i < 3; ++i) {
      Use use{pick(b, fxtb::kSlots), pick(b, 2)};
      uses.push_back(use);
      unsigned programs = 1 + pick(b, 6);
      std::vector<unsigned> starts;
      for (unsigned p = 0; p < programs; ++p) {
        unsigned base = pick(b, 512);
        unsigned length = 1 + pick(b, 12);
        std::vector<pfh::Microword> program;
        for (unsigned k = 0; k < length; ++k) program.push_back(random_word(b, base, length, k + 1 == length, every_slot_writes, settled));
        b.load(use.slot, use.bank, base, program);
        starts.push_back(base);
      }
      for (unsigned t = 0; t < PFH_JT_ENTRIES; ++t) {
        uint32_t entry = starts[pick(b, starts.size())] & 0x1FFu;
        if (chance(b, 85)) entry |= 1u << 9;
        b.write_jump(use.slot, use.bank, t, entry);
      }
      b.set_type_offset(use.slot, chance(b, 80) ? pick(b, 8) : pick(b, 128));
    }
    unsigned limit = pick(b, 100);
    b.set_step_limit(limit < 60 ? PFH_STEP_LIMIT_RESET : limit < 85 ? 1 + pick(b, 20) : limit < 95 ? 255 : pick(b, 256));
    b.valid_percent = chance(b, 50) ? 100 : 30 + pick(b, 70);
    b.ready_percent = chance(b, 30) ? 100 : 20 + pick(b, 80);

    // Traffic on those programs
    unsigned count = 200 + pick(b, 300);
    for (unsigned m = 0; m < count; ++m) {
      const Use& use = uses[pick(b, uses.size())];
      b.send(b.make_message(settled ? settled_message(b) : random_message(b), use.slot, use.bank));
    }
    b.drain(2000000);
    sent += count;
    ++epoch;
    std::printf("  epoch %u: %u messages, step limit %u, valid %u%%, ready %u%%, %u errors\n", epoch, sent,
                b.step_limit(), b.valid_percent, b.ready_percent, b.errors());
  }
}

// Throughput and latency

void test_performance(Bench& b) {
  const double cycle_budget = 4.6;
  const uint64_t latency_budget = 12;
  dispatch_all(b, 0, 0, kBase);
  b.load(0, 0, kBase,
         {Uw().bytes(0, 0, 0, 8).bytes(1, 8, 8, 4, true).ascii(16, 12, 0).advance(PFH_ADV_BYTES, 4),
          Uw().field(0, 24, 0, 4).binary(32, 0, 4, false, false, 2),
          Uw().bytes(2, 28, 2, 2).end().action(3)});

  // Isolated messages
  b.keep_completed = true;
  b.valid_percent = 100;
  b.ready_percent = 100;
  uint64_t isolated = 0;
  for (unsigned m = 0; m < 50; ++m) {
    b.send(b.make_message(random_bytes(b, 32)));
    b.drain();
  }
  for (const auto& p : b.completed) isolated = std::max(isolated, p.first_valid - p.accepted);
  b.completed.clear();

  // Back-to-back messages at full load
  const unsigned count = 2000;
  for (unsigned m = 0; m < count; ++m) b.send(b.make_message(random_bytes(b, 32)));
  b.drain();
  b.keep_completed = false;
  if (b.completed.size() != count) {
    b.fail("performance run completed " + std::to_string(b.completed.size()) + " of " + std::to_string(count));
    return;
  }
  uint64_t loaded = 0;
  unsigned over = 0;
  std::map<uint64_t, unsigned> histogram;
  for (const auto& p : b.completed) {
    uint64_t latency = p.first_valid - p.accepted;
    loaded = std::max(loaded, latency);
    ++histogram[latency];
    if (latency > latency_budget && ++over <= 4) {
      std::printf("  message %zu of the back-to-back run took %llu cycles\n", size_t(&p - &b.completed[0]),
                  (unsigned long long)latency);
    }
  }
  double accept_rate = double(b.completed.back().accepted - b.completed.front().accepted) / (count - 1);
  double result_rate = double(b.completed.back().first_valid - b.completed.front().first_valid) / (count - 1);
  double per_message = std::max(accept_rate, result_rate);

  std::printf("  3-microword program, %u back-to-back messages\n", count);
  std::printf("  cycles per message %.3f (budget %.1f)\n", per_message, cycle_budget);
  std::printf("  latency isolated %llu cycles, at full load %llu cycles (budget %llu)\n",
              (unsigned long long)isolated, (unsigned long long)loaded, (unsigned long long)latency_budget);
  for (const auto& entry : histogram) {
    std::printf("    %u messages at %llu cycles\n", entry.second, (unsigned long long)entry.first);
  }
  std::printf("  %u of %u messages over the latency budget at full load\n", over, count);
  b.check(per_message <= cycle_budget, "throughput misses its budget");
  b.check(isolated <= latency_budget, "isolated latency misses its budget");
  b.check(loaded <= latency_budget, "latency at full load misses its budget");
}

// Banks

std::vector<pfh::Microword> bank_program(Bench& b, unsigned bank, bool settled) {
  std::vector<pfh::Microword> program;
  for (unsigned k = 0; k < 3; ++k) program.push_back(random_word(b, kBase, 4, false, settled, settled));
  pfh::Microword last = Uw().bytes(bank, 36 + bank, bank, 1 + bank).end().action(0xA0 + bank);
  if (settled) {
    for (unsigned slot = 0; slot < 4; ++slot) {
      if (slot != bank) set_slot(last, slot, 20 + slot, 1, false, false, false, slot);
    }
  }
  program.push_back(last);
  return program;
}

// End microword whose slots all write when idle slots must be avoided
pfh::Microword end_word(unsigned action, bool settled) {
  pfh::Microword word = Uw().end().action(action);
  if (settled) {
    for (unsigned slot = 0; slot < 4; ++slot) set_slot(word, slot, 8 * slot, 2, false, false, false, slot);
  }
  return word;
}

void load_bank(Bench& b, unsigned slot, unsigned bank, bool settled) {
  std::vector<pfh::Microword> program = bank_program(b, bank, settled);
  for (auto& word : program) {
    if (word.field(PFH_UW_SEQ_OP, 2) == PFH_SEQ_JUMP || word.field(PFH_UW_SEQ_OP, 2) == PFH_SEQ_BRANCH)
      word.set_field(PFH_UW_TARGET, 9, kBase + 3);
  }
  b.load(slot, bank, kBase, program);
  for (unsigned t = 0; t < PFH_JT_ENTRIES; ++t) b.write_jump(slot, bank, t, PFH_JT_ENTRY(kBase + (t % 4)));
}

void test_bank_swap(Bench& b, bool settled) {
  auto message = [&]() { return settled ? settled_message(b) : random_message(b); };
  const unsigned slot = 3;
  b.set_type_offset(slot, 1);
  load_bank(b, slot, 0, settled);
  load_bank(b, slot, 1, settled);
  load_bank(b, 5, 0, settled);
  b.valid_percent = 100;
  b.ready_percent = 70;
  for (unsigned swap = 0; swap < 20; ++swap) {
    unsigned old_bank = swap & 1u;
    unsigned new_bank = old_bank ^ 1u;

    // Last packet of the old bank, then the first of the new one with no gap
    for (unsigned m = 0; m < 5 + pick(b, 10); ++m) b.send(b.make_message(message(), slot, old_bank));
    if (chance(b, 50)) b.send(b.make_message(message(), 5, 0));
    for (unsigned m = 0; m < 5 + pick(b, 10); ++m) b.send(b.make_message(message(), slot, new_bank));
    for (unsigned i = 0; i < 3; ++i) b.step();
    b.set_active_bank(slot, new_bank);
    b.drain();

    // Reload the bank that just went idle, as software does before the next swap
    load_bank(b, slot, old_bank, settled);
  }
  std::printf("  20 swaps between packets of slot %u\n", slot);
}

void test_shadow_write(Bench& b, bool settled) {
  auto message = [&]() { return settled ? settled_message(b) : random_message(b); };
  const unsigned slot = 2;
  load_bank(b, slot, 0, settled);
  load_bank(b, 6, 1, settled);
  b.set_active_bank(6, 1);
  b.set_type_offset(slot, 2);
  b.valid_percent = 100;
  b.ready_percent = 80;
  for (unsigned round = 0; round < 6; ++round) {
    // Rewrite the shadow banks under traffic on the active ones
    for (unsigned m = 0; m < 300; ++m) {
      b.send(b.make_message(message(), m % 3 == 0 ? 6 : slot, m % 3 == 0 ? 1 : 0));
    }
    for (unsigned pc = 0; pc < 40; ++pc) {
      fxtb::Write write;
      write.slot = pc % 2 ? slot : 6;
      write.bank = pc % 2 ? 1 : 0;
      write.address = kBase + pick(b, 8);
      write.word = random_word(b, kBase, 8, chance(b, 30), settled, settled);
      b.queue_write(write);
      fxtb::Write jump;
      jump.jump = true;
      jump.slot = write.slot;
      jump.bank = write.bank;
      jump.address = pick(b, 256);
      jump.entry = b.random()() & 0x3FFu;
      b.queue_write(jump);
    }
    b.drain();
    std::printf("  round %u: %llu results, %u errors\n", round, (unsigned long long)b.results, b.errors());
  }

  // The shadow contents written under traffic are now used
  for (unsigned pc = kBase + 8; pc < kBase + 12; ++pc) {
    b.write_microword(slot, 1, pc, end_word(0x77, settled));
    b.write_microword(6, 0, pc, end_word(0x66, settled));
  }
  b.set_active_bank(slot, 1);
  b.set_active_bank(6, 0);
  for (unsigned m = 0; m < 300; ++m) {
    b.send(b.make_message(message(), m % 3 == 0 ? 6 : slot, m % 3 == 0 ? 0 : 1));
  }
  b.drain();
  std::printf("  swapped, %llu results\n", (unsigned long long)b.results);
}

// Reset

void test_reset(Bench& b) {
  dispatch_all(b, 0, 0, kBase);
  b.load(0, 0, kBase,
         {Uw().bytes(0, 0, 0, 8).ascii(8, 2, 0).advance(PFH_ADV_CONV, 1), Uw().field(1, 16, 1, 8),
          Uw().bytes(2, 24, 0, 4).end().action(0x3C)});
  b.valid_percent = 90;
  b.ready_percent = 60;
  for (unsigned round = 0; round < 12; ++round) {
    for (unsigned m = 0; m < 40; ++m) b.send(b.make_message(random_message(b)));

    // Run part of the traffic, then reset with messages in flight
    unsigned cycles = 20 + pick(b, 60);
    for (unsigned i = 0; i < cycles; ++i) b.step();

    // Queue a microcode write so it goes out in the first cycle after reset
    if (round % 3 == 0) {
      fxtb::Write write;
      write.slot = 0;
      write.bank = 0;
      write.address = kBase + 3;
      write.word = Uw().end().action(round);
      b.queue_write(write);
    }
    b.reset_in_traffic(1 + pick(b, 4));

    // A message and a microcode write in the first cycle after reset
    bool offered = b.offering();
    b.step();
    std::printf("  round %u: message offered in the first cycle after reset %s, taken %s\n", round,
                offered ? "yes" : "no", b.first_cycle_taken ? "yes" : "no");
    b.check(offered, "no message offered in the first cycle after reset");
    b.drain();
  }
  std::printf("  %llu results after 12 resets\n", (unsigned long long)b.results);
}

struct Test {
  const char* name;
  std::function<void(Bench&)> body;
};

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  unsigned print_limit = 12;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+print=", 7) == 0) print_limit = unsigned(std::strtoul(argv[i] + 7, nullptr, 0));
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }

  static const Test tests[] = {
      {"byte_modes", test_byte_modes},
      {"field_modes", test_field_modes},
      {"ascii", test_ascii},
      {"varint", test_varint},
      {"binary", test_binary},
      {"branches", test_branches},
      {"jump_action", test_jump_action},
      {"cursor", test_cursor},
      {"step_limit", test_step_limit},
      {"unknown_type", test_unknown_type},
      {"past_end", test_past_end},
      {"write_order", test_write_order},
      {"random", [](Bench& b) { test_random(b, 4000, false); }},
      {"random_written", [](Bench& b) { test_random(b, 4000, true); }},
      {"random_settled", [](Bench& b) { test_random(b, 4000, true, true); }},
      {"idle_slots", test_idle_slots},
      {"performance", test_performance},
      {"bank_swap", [](Bench& b) { test_bank_swap(b, false); }},
      {"bank_swap_settled", [](Bench& b) { test_bank_swap(b, true); }},
      {"shadow_write", [](Bench& b) { test_shadow_write(b, false); }},
      {"shadow_write_settled", [](Bench& b) { test_shadow_write(b, true); }},
      {"reset", test_reset},
  };

  const Test* test = nullptr;
  for (const Test& t : tests) {
    if (name == t.name) test = &t;
  }
  if (!test) {
    std::printf("unknown test '%s'\n", name.c_str());
    std::printf("FAIL %s\n", name.c_str());
    return 1;
  }

  std::printf("test %s seed %llu\n", name.c_str(), (unsigned long long)seed);
  Bench bench(argc, argv, seed);
  bench.print_limit = print_limit;

  // Reset and bring the RAMs to the model's all-zero contents
  bench.reset(8);
  std::printf("  clearing microcode and jump tables\n");
  bench.clear_all();
  test->body(bench);

  std::printf("  %llu messages, %llu results, %llu cycles\n", (unsigned long long)bench.accepted,
              (unsigned long long)bench.results, (unsigned long long)bench.cycle());
  std::printf("  expected: %u unknown type, %u step limit, %u field errors, %u with an action code\n",
              bench.expected_errors[0], bench.expected_errors[1], bench.expected_field_errors, bench.expected_actions);
  if (bench.errors() > 0) {
    std::printf("  %u errors, %u of them in the field-error flag alone\n", bench.errors(), bench.flag_only);
  }
  if (bench.errors() == 0 && bench.results > 0) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  if (bench.results == 0) std::printf("  no result was checked\n");
  std::printf("FAIL %s (%u errors)\n", name.c_str(), bench.errors());
  return 1;
}
