// Records, requests and microwords

#include <cstdio>
#include <sstream>

#include "pfh_model.h"

namespace pfh {

namespace {

uint64_t load_le(const uint8_t* data, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= uint64_t(data[i]) << (8 * i);
  return value;
}

void store_le(uint8_t* data, unsigned count, uint64_t value) {
  for (unsigned i = 0; i < count; ++i) data[i] = uint8_t(value >> (8 * i));
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

const char* kind_name(unsigned kind) {
  switch (kind) {
    case PFH_KIND_MESSAGE: return "message";
    case PFH_KIND_GAP: return "gap";
    case PFH_KIND_ABANDON: return "abandoned";
    case PFH_KIND_SESSION: return "session";
    case PFH_KIND_ERROR: return "error";
    default: return "kind?";
  }
}

}  // namespace

// Record fields

Record Record::from_bytes(const uint8_t* data) {
  Record record;
  for (unsigned i = 0; i < PFH_REC_BYTES; ++i) record.bytes[i] = data[i];
  return record;
}

unsigned Record::index() const { return unsigned(load_le(&bytes[PFH_REC_INDEX], 2)); }
uint64_t Record::sequence() const { return load_le(&bytes[PFH_REC_SEQ], 8); }
uint64_t Record::time() const { return load_le(&bytes[PFH_REC_TIME], 8); }
uint64_t Record::body_word(unsigned word) const {
  return load_le(&bytes[PFH_REC_BODY + 8 * word], 8);
}

void Record::set_feed_source(unsigned feed, unsigned source) {
  bytes[PFH_REC_FEED_SOURCE] = uint8_t((feed & 0xFu) | ((source & 0xFu) << 4));
}
void Record::set_index(unsigned value) { store_le(&bytes[PFH_REC_INDEX], 2, value); }
void Record::set_sequence(uint64_t value) { store_le(&bytes[PFH_REC_SEQ], 8, value); }
void Record::set_time(uint64_t value) { store_le(&bytes[PFH_REC_TIME], 8, value); }
void Record::set_body_word(unsigned word, uint64_t value) {
  store_le(&bytes[PFH_REC_BODY + 8 * word], 8, value);
}

std::string Record::str() const {
  std::ostringstream out;
  out << kind_name(kind()) << " flags=" << hex(flags()) << " feed=" << feed()
      << " source=" << hex(source()) << " slot=" << slot() << " type=" << hex(type())
      << " action=" << hex(action()) << (kind() == PFH_KIND_MESSAGE ? " index=" : " cause=")
      << index() << " seq=" << sequence() << " time=" << hex(time()) << " body=";
  char text[4];
  for (unsigned i = PFH_REC_BODY; i < PFH_REC_BYTES; ++i) {
    std::snprintf(text, sizeof text, "%02x", bytes[i]);
    out << text;
  }
  return out.str();
}

std::string Record::diff(const Record& actual) const {
  struct Field {
    const char* name;
    uint64_t expected;
    uint64_t got;
  };
  const Field fields[] = {
      {"kind", kind(), actual.kind()},
      {"flags", flags(), actual.flags()},
      {"feed", feed(), actual.feed()},
      {"source", source(), actual.source()},
      {"slot", bytes[PFH_REC_SLOT], actual.bytes[PFH_REC_SLOT]},
      {"type", type(), actual.type()},
      {"action", action(), actual.action()},
      {kind() == PFH_KIND_MESSAGE ? "index" : "cause", index(), actual.index()},
      {"sequence", sequence(), actual.sequence()},
      {"time", time(), actual.time()},
  };
  for (const Field& field : fields) {
    if (field.expected != field.got) {
      return std::string(field.name) + ": expected " + hex(field.expected) + ", got " +
             hex(field.got);
    }
  }
  for (unsigned i = PFH_REC_BODY; i < PFH_REC_BYTES; ++i) {
    if (bytes[i] != actual.bytes[i]) {
      return "body byte " + std::to_string(i - PFH_REC_BODY) + ": expected " + hex(bytes[i]) +
             ", got " + hex(actual.bytes[i]);
    }
  }
  return "";
}

// Recovery requests

std::array<uint64_t, PFH_REQ_BEATS> Request::beats() const {
  return {(uint64_t(PFH_REQ_TAG) << 56) | (uint64_t(feed & 0xFFu) << 48), session, first, count};
}

Request Request::from_beats(const uint64_t* beats) {
  Request request;
  request.feed = PFH_REQ_FEED(beats[0]);
  request.session = beats[1];
  request.first = beats[2];
  request.count = beats[3];
  return request;
}

std::string Request::str() const {
  std::ostringstream out;
  out << "request feed=" << feed << " session=" << hex(session) << " first=" << first
      << " count=" << count;
  return out.str();
}

bool Request::operator==(const Request& other) const {
  return feed == other.feed && session == other.session && first == other.first &&
         count == other.count;
}

// Microword bit fields

uint64_t Microword::field(unsigned lsb, unsigned width) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void Microword::set_field(unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      word[bit / 32] |= mask;
    else
      word[bit / 32] &= ~mask;
  }
}

// Microword builder

MicrowordBuilder::MicrowordBuilder() {
  for (unsigned k = 0; k < 4; ++k) uw_.set_field(PFH_UW_SLOT_LSB(k) + PFH_UW_SLOT_DEST, 6, PFH_DEST_NONE);
  uw_.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_DEST, 6, PFH_DEST_NONE);
}

MicrowordBuilder& MicrowordBuilder::bytes(unsigned slot, unsigned dest, unsigned offset,
                                          unsigned width, bool big_endian, bool sign) {
  unsigned lsb = PFH_UW_SLOT_LSB(slot);
  uw_.set_field(lsb + PFH_UW_SLOT_DEST, 6, dest);
  uw_.set_field(lsb + PFH_UW_SLOT_WIDTH, 3, width - 1);
  uw_.set_field(lsb + PFH_UW_SLOT_BIG_ENDIAN, 1, big_endian);
  uw_.set_field(lsb + PFH_UW_SLOT_SIGN, 1, sign);
  uw_.set_field(lsb + PFH_UW_SLOT_FIELD_MODE, 1, 0);
  uw_.set_field(lsb + PFH_UW_SLOT_OFFSET, 6, offset);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::field(unsigned slot, unsigned dest, unsigned index,
                                          unsigned width, bool sign) {
  unsigned lsb = PFH_UW_SLOT_LSB(slot);
  uw_.set_field(lsb + PFH_UW_SLOT_DEST, 6, dest);
  uw_.set_field(lsb + PFH_UW_SLOT_WIDTH, 3, width - 1);
  uw_.set_field(lsb + PFH_UW_SLOT_BIG_ENDIAN, 1, 0);
  uw_.set_field(lsb + PFH_UW_SLOT_SIGN, 1, sign);
  uw_.set_field(lsb + PFH_UW_SLOT_FIELD_MODE, 1, 1);
  uw_.set_field(lsb + PFH_UW_SLOT_OFFSET, 6, index);
  return *this;
}

namespace {

void set_converter(Microword& uw, unsigned op, unsigned dest, unsigned scale, unsigned len,
                   unsigned offset, bool field_mode) {
  uw.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_DEST, 6, dest);
  uw.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_SCALE, 5, scale);
  uw.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_LEN, 5, len);
  uw.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_OFFSET, 6, offset);
  uw.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_FIELD_MODE, 1, field_mode);
  uw.set_field(PFH_UW_CONV_LSB + PFH_UW_CONV_OP, 2, op);
}

}  // namespace

MicrowordBuilder& MicrowordBuilder::ascii(unsigned dest, unsigned offset, unsigned max_chars,
                                          bool field_mode) {
  set_converter(uw_, PFH_CONV_ASCII, dest, 0, max_chars & 0x1Fu, offset, field_mode);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::varint(unsigned dest, unsigned offset, unsigned scale,
                                           bool sign, bool field_mode) {
  set_converter(uw_, PFH_CONV_VARINT, dest, scale, PFH_CONV_LEN_VARINT(sign), offset, field_mode);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::binary(unsigned dest, unsigned offset, unsigned width,
                                           bool big_endian, bool sign, unsigned scale,
                                           bool field_mode) {
  set_converter(uw_, PFH_CONV_BINARY, dest, scale, PFH_CONV_LEN_BINARY(width, big_endian, sign),
                offset, field_mode);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::next() {
  uw_.set_field(PFH_UW_SEQ_OP, 2, PFH_SEQ_NEXT);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::end() {
  uw_.set_field(PFH_UW_SEQ_OP, 2, PFH_SEQ_END);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::jump(unsigned target) {
  uw_.set_field(PFH_UW_SEQ_OP, 2, PFH_SEQ_JUMP);
  uw_.set_field(PFH_UW_TARGET, 9, target);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::branch(unsigned cond, unsigned cmp_slot, unsigned imm,
                                           unsigned target) {
  uw_.set_field(PFH_UW_SEQ_OP, 2, PFH_SEQ_BRANCH);
  uw_.set_field(PFH_UW_COND, 2, cond);
  uw_.set_field(PFH_UW_CMP_SLOT, 2, cmp_slot);
  uw_.set_field(PFH_UW_IMM, 8, imm);
  uw_.set_field(PFH_UW_TARGET, 9, target);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::action(unsigned code) {
  uw_.set_field(PFH_UW_COND, 2, PFH_COND_WRITE_ACTION);
  uw_.set_field(PFH_UW_IMM, 8, code);
  return *this;
}

MicrowordBuilder& MicrowordBuilder::advance(unsigned kind, unsigned amount) {
  uw_.set_field(PFH_UW_ADV_KIND, 2, kind);
  uw_.set_field(PFH_UW_ADV_AMOUNT, 6, amount);
  return *this;
}

}  // namespace pfh
