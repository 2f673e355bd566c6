// Extraction engine and converter

#include <limits>
#include <stdexcept>

#include "pfh_choices.h"
#include "pfh_model.h"

namespace pfh {

namespace {

constexpr unsigned kMaxStopBytes = 9;
constexpr unsigned kMaxDigits = 18;
constexpr unsigned kBodyBytes = PFH_REC_BODY_BYTES;
constexpr unsigned kPcMask = PFH_UC_WORDS - 1;

__int128 power_of_ten(unsigned exponent) {
  __int128 value = 1;
  for (unsigned i = 0; i < exponent; ++i) value *= 10;
  return value;
}

// Start of stop-bit field index counted from cursor, false when the message ends first
bool field_start(const uint8_t* message, size_t length, size_t cursor, unsigned index,
                 size_t& start) {
  size_t position = cursor;
  for (unsigned field = 0; field < index; ++field) {
    while (position < length && !(message[position] & 0x80u)) ++position;
    if (position >= length) return false;
    ++position;
  }
  start = position;
  return true;
}

// Stop-bit integer at start, most significant group first
struct StopBitValue {
  __int128 value = 0;
  bool error = false;
  unsigned length = 0;
};

StopBitValue read_stop_bit(const uint8_t* message, size_t length, size_t start, bool sign) {
  StopBitValue result;
  uint64_t raw = 0;
  bool stopped = false;
  while (result.length < kMaxStopBytes && start + result.length < length) {
    uint8_t byte = message[start + result.length];
    raw = (raw << 7) | (byte & 0x7Fu);
    ++result.length;
    if (byte & 0x80u) {
      stopped = true;
      break;
    }
  }
  if (!stopped) {
    result.error = true;
    return result;
  }
  result.value = raw;
  if (sign && (message[start] & 0x40u)) result.value -= __int128(1) << (7 * result.length);
  return result;
}

// Binary field of width bytes at start
StopBitValue read_binary(const uint8_t* message, size_t length, size_t start, unsigned width,
                         bool big_endian, bool sign) {
  StopBitValue result;
  result.length = width;
  if (start + width > length) {
    result.error = true;
    return result;
  }
  uint64_t raw = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned shift = big_endian ? 8 * (width - 1 - i) : 8 * i;
    raw |= uint64_t(message[start + i]) << shift;
  }
  result.value = raw;
  if (sign && width < 8 && (raw >> (8 * width - 1)) & 1u) result.value -= __int128(1) << (8 * width);
  if (sign && width == 8) result.value = int64_t(raw);
  return result;
}

// ASCII decimal parser state
struct AsciiParse {
  bool negative = false;
  bool point = false;
  bool fits = true;  // every character fitted the form
  unsigned digits = 0;
  unsigned decimals = 0;
  unsigned consumed = 0;
  __int128 value = 0;
};

// Parse up to limit characters, stopping at the first character that does not fit
AsciiParse parse_ascii(const uint8_t* text, size_t limit, bool clear_last_bit7) {
  enum class Phase { spaces, sign, digits };
  AsciiParse parse;
  Phase phase = Phase::spaces;
  for (size_t i = 0; i < limit; ++i) {
    uint8_t c = text[i];
    if (clear_last_bit7 && i + 1 == limit) c &= 0x7Fu;
    if (phase == Phase::spaces && c == ' ') {
      ++parse.consumed;
      continue;
    }
    if (phase != Phase::digits && phase != Phase::sign) phase = Phase::sign;
    if (phase == Phase::sign) {
      phase = Phase::digits;
      if (c == '+' || c == '-') {
        parse.negative = c == '-';
        ++parse.consumed;
        continue;
      }
    }
    if (c >= '0' && c <= '9') {
      ++parse.digits;
      if (parse.point) ++parse.decimals;
      if (parse.digits <= kMaxDigits) parse.value = parse.value * 10 + (c - '0');
      ++parse.consumed;
    } else if (c == '.' && !parse.point) {
      parse.point = true;
      ++parse.consumed;
    } else {
      parse.fits = false;
      break;
    }
  }
  return parse;
}

Conversion convert_ascii(const uint8_t* message, size_t length, size_t cursor, unsigned len_field,
                         unsigned offset, bool field_mode) {
  Conversion result;
  unsigned max_chars = len_field == 0 ? 32 : len_field;
  size_t start = 0;
  AsciiParse parse;

  // Locate and parse the characters
  if (!field_mode) {
    start = cursor + offset;
    size_t available = start < length ? length - start : 0;
    size_t limit = available < max_chars ? available : max_chars;
    parse = parse_ascii(message + (start < length ? start : length), limit, false);
    result.length = parse.consumed;
    if (!choice::kAsciiStopsAtMessageEnd && parse.fits && limit < max_chars) {
      result.field_error = true;
      return result;
    }
  } else {
    if (!field_start(message, length, cursor, offset, start)) {
      result.field_error = true;
      return result;
    }
    // A field-mode string is bounded by its stop bit, not by LEN
    size_t end = start;
    while (end < length && !(message[end] & 0x80u)) ++end;
    if (end >= length) {
      result.field_error = true;
      return result;
    }
    size_t bytes = end - start + 1;
    result.length = unsigned(bytes);
    parse = parse_ascii(message + start, bytes, true);
    if (!parse.fits || parse.consumed != bytes) {
      result.field_error = true;
      return result;
    }
  }

  // Reject empty or long digit strings
  if (parse.digits == 0 || parse.digits > kMaxDigits) {
    result.field_error = true;
    return result;
  }

  Conversion scaled = rescale(parse.negative ? -parse.value : parse.value, parse.decimals);
  result.value = scaled.value;
  result.field_error = scaled.field_error;
  return result;
}

}  // namespace

// Rescale a decimal to 1e-8

Conversion rescale(__int128 value, unsigned decimals) {
  Conversion result;
  __int128 scaled = decimals <= 8 ? value * power_of_ten(8 - decimals)
                                  : value / power_of_ten(decimals - 8);
  const __int128 high = std::numeric_limits<int64_t>::max();
  const __int128 low = std::numeric_limits<int64_t>::min();
  if (scaled > high) {
    result.value = std::numeric_limits<int64_t>::max();
    result.field_error = true;
  } else if (scaled < low) {
    result.value = std::numeric_limits<int64_t>::min();
    result.field_error = true;
  } else {
    result.value = int64_t(scaled);
  }
  return result;
}

// Convert one source

Conversion convert(const uint8_t* message, size_t length, size_t cursor, unsigned op,
                   unsigned len_field, unsigned scale, unsigned offset, bool field_mode) {
  if (op == PFH_CONV_NONE) return Conversion{};
  if (op == PFH_CONV_ASCII) return convert_ascii(message, length, cursor, len_field, offset, field_mode);

  Conversion result;
  bool sign = (len_field >> 4) & 1u;
  size_t start = cursor + offset;
  if (field_mode && !field_start(message, length, cursor, offset, start)) {
    result.field_error = true;
    if (op == PFH_CONV_BINARY) result.length = (len_field & 7u) + 1;
    return result;
  }

  StopBitValue source = op == PFH_CONV_VARINT
                            ? read_stop_bit(message, length, start, sign)
                            : read_binary(message, length, start, (len_field & 7u) + 1,
                                          (len_field >> 3) & 1u, sign);
  result.length = source.length;
  if (source.error) {
    // A varint without a stop bit converts no length, a binary keeps its width
    result.field_error = true;
    if (op == PFH_CONV_VARINT) result.length = 0;
    return result;
  }
  Conversion scaled = rescale(source.value, scale);
  result.value = scaled.value;
  result.field_error = scaled.field_error;
  return result;
}

Conversion convert(const std::vector<uint8_t>& message, size_t cursor, unsigned op,
                   unsigned len_field, unsigned scale, unsigned offset, bool field_mode) {
  return convert(message.data(), message.size(), cursor, op, len_field, scale, offset, field_mode);
}

// Store microcode and jump tables

Engine::Engine()
    : code_(size_t(PFH_PROTO_SLOTS) * kBanks * PFH_UC_WORDS),
      jumps_(size_t(PFH_PROTO_SLOTS) * kBanks * PFH_JT_ENTRIES, 0) {}

void Engine::write_microword(unsigned slot, unsigned bank, unsigned pc, const Microword& uw) {
  code_.at((size_t(slot) * kBanks + bank) * PFH_UC_WORDS + (pc & kPcMask)) = uw;
}

void Engine::write_jump(unsigned slot, unsigned bank, unsigned type, uint32_t entry) {
  jumps_.at((size_t(slot) * kBanks + bank) * PFH_JT_ENTRIES + (type & 0xFFu)) = entry & 0x3FFu;
}

const Microword& Engine::microword(unsigned slot, unsigned bank, unsigned pc) const {
  return code_.at((size_t(slot) * kBanks + bank) * PFH_UC_WORDS + (pc & kPcMask));
}

uint32_t Engine::jump(unsigned slot, unsigned bank, unsigned type) const {
  return jumps_.at((size_t(slot) * kBanks + bank) * PFH_JT_ENTRIES + (type & 0xFFu));
}

unsigned Engine::load(unsigned slot, unsigned bank, unsigned pc,
                      const std::vector<Microword>& program) {
  for (const Microword& uw : program) write_microword(slot, bank, pc++, uw);
  return pc;
}

// Execute one message

EngineResult Engine::run(const std::vector<uint8_t>& message, unsigned slot, unsigned bank,
                         unsigned type_offset, unsigned step_limit) const {
  return run(message.data(), message.size(), slot, bank, type_offset, step_limit);
}

EngineResult Engine::run(const uint8_t* message, size_t length, unsigned slot, unsigned bank,
                         unsigned type_offset, unsigned step_limit) const {
  EngineResult result;

  // Dispatch on the type byte
  if (type_offset >= length) {
    result.error = true;
    result.cause = PFH_CAUSE_UNKNOWN_TYPE;
    return result;
  }
  result.type = message[type_offset];
  uint32_t entry = jump(slot, bank, result.type);
  if (!(entry & (1u << 9))) {
    result.error = true;
    result.cause = PFH_CAUSE_UNKNOWN_TYPE;
    return result;
  }

  struct ConverterWrite {
    unsigned dest;
    int64_t value;
  };
  std::vector<ConverterWrite> converter_writes;
  std::array<uint8_t, kBodyBytes> body{};
  unsigned pc = entry & kPcMask;
  size_t cursor = 0;
  size_t late_advance = 0;
  bool late_pending = false;
  uint8_t action = 0;
  bool field_error = false;

  for (;;) {
    // Enforce the step limit
    if (result.steps >= step_limit) {
      result.error = true;
      result.cause = PFH_CAUSE_STEP_LIMIT;
      return result;
    }
    const Microword& uw = microword(slot, bank, pc);
    ++result.steps;

    // Run the extract slots in order, so the higher slot wins
    std::array<uint64_t, 4> value{};
    unsigned seq_op = unsigned(uw.field(PFH_UW_SEQ_OP, 2));
    unsigned compared_slot = unsigned(uw.field(PFH_UW_CMP_SLOT, 2));
    for (unsigned k = 0; k < 4; ++k) {
      unsigned lsb = PFH_UW_SLOT_LSB(k);
      unsigned dest = unsigned(uw.field(lsb + PFH_UW_SLOT_DEST, 6));
      unsigned width = unsigned(uw.field(lsb + PFH_UW_SLOT_WIDTH, 3)) + 1;
      bool big_endian = uw.field(lsb + PFH_UW_SLOT_BIG_ENDIAN, 1);
      bool sign = uw.field(lsb + PFH_UW_SLOT_SIGN, 1);
      bool field_mode = uw.field(lsb + PFH_UW_SLOT_FIELD_MODE, 1);
      unsigned offset = unsigned(uw.field(lsb + PFH_UW_SLOT_OFFSET, 6));

      StopBitValue source;
      size_t start = cursor + offset;
      if (!field_mode) {
        source = read_binary(message, length, start, width, big_endian, sign);
      } else if (field_start(message, length, cursor, offset, start)) {
        source = read_stop_bit(message, length, start, sign);
      } else {
        source.error = true;
      }
      value[k] = source.error ? 0 : uint64_t(source.value);
      bool used = dest < kBodyBytes || (seq_op == PFH_SEQ_BRANCH && compared_slot == k);
      if (source.error && (used || choice::kIdleSlotErrors)) field_error = true;

      for (unsigned i = 0; i < width && dest < kBodyBytes; ++i) {
        if (dest + i < kBodyBytes) body[dest + i] = uint8_t(value[k] >> (8 * i));
      }
    }

    // Convert, writing back after the whole message
    unsigned conv_lsb = PFH_UW_CONV_LSB;
    unsigned conv_op = unsigned(uw.field(conv_lsb + PFH_UW_CONV_OP, 2));
    Conversion conversion =
        convert(message, length, cursor, conv_op, unsigned(uw.field(conv_lsb + PFH_UW_CONV_LEN, 5)),
                unsigned(uw.field(conv_lsb + PFH_UW_CONV_SCALE, 5)),
                unsigned(uw.field(conv_lsb + PFH_UW_CONV_OFFSET, 6)),
                uw.field(conv_lsb + PFH_UW_CONV_FIELD_MODE, 1));
    if (conv_op != PFH_CONV_NONE) {
      if (conversion.field_error) field_error = true;
      unsigned dest = unsigned(uw.field(conv_lsb + PFH_UW_CONV_DEST, 6));
      if (dest < kBodyBytes) converter_writes.push_back({dest, conversion.value});
    }

    // Select the next microword
    unsigned cond = unsigned(uw.field(PFH_UW_COND, 2));
    unsigned imm = unsigned(uw.field(PFH_UW_IMM, 8));
    unsigned target = unsigned(uw.field(PFH_UW_TARGET, 9));
    bool done = false;
    switch (seq_op) {
      case PFH_SEQ_BRANCH: {
        uint64_t compared = value[compared_slot];
        bool taken = false;
        switch (cond) {
          case PFH_COND_EQ: taken = compared == imm; break;
          case PFH_COND_NE: taken = compared != imm; break;
          case PFH_COND_LT: taken = compared < imm; break;
          default: taken = compared >= imm; break;
        }
        pc = taken ? target : ((pc + 1) & kPcMask);
        break;
      }
      case PFH_SEQ_END:
        done = true;
        break;
      case PFH_SEQ_JUMP:
        pc = target;
        break;
      default:
        pc = (pc + 1) & kPcMask;
        break;
    }
    if (seq_op != PFH_SEQ_BRANCH && (cond & PFH_COND_WRITE_ACTION)) action = uint8_t(imm);
    if (done) break;

    // Advance from the cursor this microword saw
    unsigned adv_kind = unsigned(uw.field(PFH_UW_ADV_KIND, 2));
    unsigned adv_amount = unsigned(uw.field(PFH_UW_ADV_AMOUNT, 6));
    size_t seen = cursor;
    bool add_late = late_pending;
    size_t pending = late_advance;
    late_pending = false;
    late_advance = 0;
    switch (adv_kind) {
      case PFH_ADV_BYTES:
        cursor = seen + adv_amount;
        break;
      case PFH_ADV_FIELDS: {
        size_t start = length;
        cursor = field_start(message, length, seen, adv_amount, start) ? start : length;
        break;
      }
      case PFH_ADV_CONV:
        late_pending = true;
        late_advance = conversion.length + adv_amount;
        break;
      default:
        break;
    }

    // The converted-length advance of the previous microword lands now
    if (add_late) cursor = (choice::kConvertedAdvanceAdds ? cursor : seen) + pending;
  }

  // Converter writes land last, in microword order
  for (const ConverterWrite& write : converter_writes) {
    for (unsigned i = 0; i < 8 && write.dest + i < kBodyBytes; ++i) {
      body[write.dest + i] = uint8_t(uint64_t(write.value) >> (8 * i));
    }
  }

  result.action = action;
  result.field_error = field_error;
  result.body = body;
  return result;
}

}  // namespace pfh
