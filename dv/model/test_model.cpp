// Reference model self-check

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <limits>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "pfh_choices.h"
#include "pfh_model.h"

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
    std::printf("PASS %s\n", name.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  }
}

void check_value(long long got, long long expected, const std::string& name) {
  check(got == expected, name, "expected " + std::to_string(expected) + ", got " + std::to_string(got));
}

std::vector<uint8_t> text(const char* characters) {
  return std::vector<uint8_t>(characters, characters + std::strlen(characters));
}

const int64_t kMax = std::numeric_limits<int64_t>::max();
const int64_t kMin = std::numeric_limits<int64_t>::min();

// Converter values

void test_converter() {
  std::printf("converter\n");
  using pfh::convert;

  pfh::Conversion c = convert(text("-123.45"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check_value(c.value, -12345000000LL, "ascii -123.45 value");
  check_value(c.length, 7, "ascii -123.45 length");
  check(!c.field_error, "ascii -123.45 no error");

  c = convert(text("xx  +7;"), 0, PFH_CONV_ASCII, 0, 0, 2, false);
  check_value(c.value, 700000000LL, "ascii spaces and plus");
  check_value(c.length, 4, "ascii stops at semicolon");

  c = convert(text("12345"), 0, PFH_CONV_ASCII, 3, 0, 0, false);
  check_value(c.value, 12300000000LL, "ascii LEN limits characters");
  check_value(c.length, 3, "ascii LEN length");

  c = convert(text("1.123456789"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check_value(c.value, 112345678LL, "ascii nine decimals truncate");
  c = convert(text("-1.123456789"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check_value(c.value, -112345678LL, "ascii truncation toward zero");

  c = convert(text("abc"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check(c.field_error && c.value == 0, "ascii without digit is an error");

  c = convert(text("1234567890123456789"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check(c.field_error && c.value == 0, "ascii 19 digits is an error");

  c = convert(text("999999999999999999"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check(c.field_error && c.value == kMax, "ascii overflow saturates high");
  c = convert(text("-999999999999999999"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check(c.field_error && c.value == kMin, "ascii overflow saturates low");

  c = convert(text("9223372036.85477580"), 0, PFH_CONV_ASCII, 0, 0, 0, false);
  check_value(c.value, 922337203685477580LL, "ascii 18 digits at eight decimals");

  // Field mode, last character carries the stop bit
  std::vector<uint8_t> field = {0x81, '1', '2', '.', '5' | 0x80};
  c = convert(field, 0, PFH_CONV_ASCII, 0, 0, 1, true);
  check_value(c.value, 1250000000LL, "ascii field mode value");
  check_value(c.length, 4, "ascii field mode length");
  std::vector<uint8_t> bad_field = {'1', 'x', '5' | 0x80};
  c = convert(bad_field, 0, PFH_CONV_ASCII, 0, 0, 0, true);
  check(c.field_error && c.value == 0, "ascii field mode rejects a misfit");

  // Nine-byte varint, 63 bits set
  std::vector<uint8_t> varint(8, 0x7F);
  varint.push_back(0xFF);
  c = convert(varint, 0, PFH_CONV_VARINT, PFH_CONV_LEN_VARINT(false), 8, 0, false);
  check(!c.field_error && c.value == kMax, "varint 9 bytes at SCALE 8");
  check_value(c.length, 9, "varint 9 bytes length");
  c = convert(varint, 0, PFH_CONV_VARINT, PFH_CONV_LEN_VARINT(false), 0, 0, false);
  check(c.field_error && c.value == kMax, "varint 9 bytes at SCALE 0 saturates");
  std::vector<uint8_t> endless(10, 0x01);
  c = convert(endless, 0, PFH_CONV_VARINT, PFH_CONV_LEN_VARINT(false), 8, 0, false);
  check(c.field_error && c.value == 0, "varint without stop bit in 9 bytes");

  std::vector<uint8_t> minus_one = {0xFF};
  c = convert(minus_one, 0, PFH_CONV_VARINT, PFH_CONV_LEN_VARINT(true), 8, 0, false);
  check_value(c.value, -1, "signed varint 0xFF is -1");
  std::vector<uint8_t> minus_128 = {0x7F, 0x80};
  c = convert(minus_128, 0, PFH_CONV_VARINT, PFH_CONV_LEN_VARINT(true), 8, 0, false);
  check_value(c.value, -128, "signed varint two bytes");
  std::vector<uint8_t> two_fields = {0x83, 0x01, 0x84};
  c = convert(two_fields, 0, PFH_CONV_VARINT, PFH_CONV_LEN_VARINT(false), 2, 1, true);
  check_value(c.value, 132000000LL, "varint field 1 at two decimals");
  check_value(c.length, 2, "varint field length");

  // Binary with d = 10
  std::vector<uint8_t> binary = {0x15, 0xCD, 0x5B, 0x07};  // 123456789
  c = convert(binary, 0, PFH_CONV_BINARY, PFH_CONV_LEN_BINARY(4, false, false), 10, 0, false);
  check_value(c.value, 1234567, "binary d 10 truncates");
  check_value(c.length, 4, "binary length is the width");
  std::vector<uint8_t> negative = {0xEB, 0x32, 0xA4, 0xF8};  // -123456789
  c = convert(negative, 0, PFH_CONV_BINARY, PFH_CONV_LEN_BINARY(4, false, true), 10, 0, false);
  check_value(c.value, -1234567, "signed binary d 10 toward zero");
  std::vector<uint8_t> big = {0x00, 0x00, 0x30, 0x39};  // 12345 big-endian
  c = convert(big, 0, PFH_CONV_BINARY, PFH_CONV_LEN_BINARY(4, true, false), 2, 0, false);
  check_value(c.value, 12345000000LL, "binary big-endian at two decimals");
  std::vector<uint8_t> ones(8, 0xFF);
  c = convert(ones, 0, PFH_CONV_BINARY, PFH_CONV_LEN_BINARY(8, false, false), 0, 0, false);
  check(c.field_error && c.value == kMax, "unsigned 64-bit binary saturates");
  c = convert(ones, 0, PFH_CONV_BINARY, PFH_CONV_LEN_BINARY(8, false, true), 0, 0, false);
  check(!c.field_error && c.value == -100000000LL, "signed 64-bit binary -1");
  c = convert(binary, 2, PFH_CONV_BINARY, PFH_CONV_LEN_BINARY(4, false, false), 0, 0, false);
  check(c.field_error && c.value == 0 && c.length == 4, "binary past the end");
}

// Engine programs

void test_engine() {
  std::printf("engine\n");
  using Uw = pfh::MicrowordBuilder;
  pfh::Engine engine;
  const unsigned slot = 2;
  const unsigned bank = 1;

  // Slot widths, order and converter precedence
  engine.write_jump(slot, bank, 0x10, PFH_JT_ENTRY(5));
  engine.load(slot, bank, 5,
              {Uw().bytes(0, 0, 2, 2).bytes(1, 4, 2, 2, true).bytes(2, 8, 4, 1, false, true)
                   .ascii(16, 6, 0),
               Uw().bytes(3, 16, 2, 1).bytes(0, 36, 0, 8).end().action(0x5A)});
  std::vector<uint8_t> message = {0x00, 0x10, 0x34, 0x12, 0x80, 0x00, '4', '2', 0x00};
  pfh::EngineResult r = engine.run(message, slot, bank, 1, 64);
  check(!r.error && r.type == 0x10 && r.action == 0x5A, "engine dispatch and action");
  check(r.body[0] == 0x34 && r.body[1] == 0x12, "little-endian slot write");
  check(r.body[4] == 0x12 && r.body[5] == 0x34, "big-endian slot write");
  check(r.body[8] == 0x80, "signed one-byte slot writes one byte");
  uint64_t price = 0;
  for (unsigned i = 0; i < 8; ++i) price |= uint64_t(r.body[16 + i]) << (8 * i);
  check_value(int64_t(price), 4200000000LL, "converter written after a later slot");
  check(r.body[36] == 0x00 && r.body[37] == 0x10 && r.body[39] == 0x12,
        "slot write stops at body byte 39");
  check_value(r.steps, 2, "two microwords executed");

  // Unknown types
  r = engine.run(message, slot, bank, 2, 64);
  check(r.error && r.cause == PFH_CAUSE_UNKNOWN_TYPE && r.type == 0x34, "invalid jump entry");
  r = engine.run(message, slot, bank, 20, 64);
  check(r.error && r.cause == PFH_CAUSE_UNKNOWN_TYPE && r.type == 0, "type offset past the end");

  // Step limit
  engine.write_jump(slot, bank, 0x20, PFH_JT_ENTRY(40));
  engine.load(slot, bank, 40, {Uw().jump(40)});
  std::vector<uint8_t> looping = {0x20, 0x00};
  r = engine.run(looping, slot, bank, 0, 10);
  check(r.error && r.cause == PFH_CAUSE_STEP_LIMIT && r.steps == 10, "step limit error");
  engine.write_jump(slot, bank, 0x21, PFH_JT_ENTRY(50));
  engine.load(slot, bank, 50, {Uw(), Uw(), Uw().end()});
  looping[0] = 0x21;
  r = engine.run(looping, slot, bank, 0, 3);
  check(!r.error && r.steps == 3, "end on the last allowed microword");
  r = engine.run(looping, slot, bank, 0, 2);
  check(r.error && r.cause == PFH_CAUSE_STEP_LIMIT, "one microword over the limit");

  // Branch on a slot value
  engine.write_jump(slot, bank, 0x30, PFH_JT_ENTRY(60));
  engine.load(slot, bank, 60,
              {Uw().bytes(1, PFH_DEST_NONE, 1, 1).branch(PFH_COND_EQ, 1, 7, 63),
               Uw().end().action(1), Uw().end().action(2), Uw().end().action(3)});
  std::vector<uint8_t> branch_taken = {0x30, 7};
  std::vector<uint8_t> branch_not_taken = {0x30, 8};
  check_value(engine.run(branch_taken, slot, bank, 0, 64).action, 3, "branch taken");
  check_value(engine.run(branch_not_taken, slot, bank, 0, 64).action, 1, "branch not taken");

  // Converted-length advance lands one microword late
  engine.write_jump(slot, bank, 0x31, PFH_JT_ENTRY(70));
  engine.load(slot, bank, 70,
              {Uw().ascii(PFH_DEST_NONE, 1, 0).advance(PFH_ADV_CONV, 2),
               Uw().bytes(0, 0, 0, 1), Uw().bytes(0, 1, 0, 1).end()});
  std::vector<uint8_t> advance = {0x31, '1', '2', '3', ',', 0xAB};
  r = engine.run(advance, slot, bank, 0, 64);
  check(r.body[0] == 0x31, "microword after the advance sees the old cursor");
  check(r.body[1] == 0xAB, "second microword sees the converted length");

  // Stop-bit fields from the cursor
  engine.write_jump(slot, bank, 0x32, PFH_JT_ENTRY(80));
  engine.load(slot, bank, 80,
              {Uw().advance(PFH_ADV_BYTES, 1),
               Uw().field(0, 0, 0, 2).field(1, 2, 1, 1).advance(PFH_ADV_FIELDS, 2),
               Uw().field(0, 3, 0, 1, true).field(1, 4, 3, 1).end()});
  std::vector<uint8_t> fields = {0x32, 0x01, 0x82, 0x85, 0xFF};
  r = engine.run(fields, slot, bank, 0, 64);
  check(r.body[0] == 0x82 && r.body[1] == 0x00, "stop-bit field 0 is 130");
  check(r.body[2] == 0x05, "stop-bit field 1 is 5");
  check(r.body[3] == 0xFF, "signed stop-bit field is -1");
  check(r.field_error && r.body[4] == 0, "missing field zeroes and flags");

  // Idle slots past the message end raise no flag
  engine.write_jump(slot, bank, 0x33, PFH_JT_ENTRY(90));
  engine.load(slot, bank, 90, {Uw().advance(PFH_ADV_BYTES, 4), Uw().end()});
  std::vector<uint8_t> short_message = {0x33, 0x00};
  r = engine.run(short_message, slot, bank, 0, 64);
  check(!r.error && !r.field_error, "idle slots past the end raise no field error");
}

// Frames for the model

struct FeedFormat {
  unsigned hdr_len = 12;
};

// Header: 64-bit big-endian sequence at 0, 32-bit count at 8, optional 32-bit session at 12
std::vector<uint8_t> payload(uint64_t sequence, const std::vector<std::vector<uint8_t>>& messages,
                             int session = -1, int count_override = -1) {
  std::vector<uint8_t> bytes;
  for (int i = 7; i >= 0; --i) bytes.push_back(uint8_t(sequence >> (8 * i)));
  uint32_t count = count_override >= 0 ? uint32_t(count_override) : uint32_t(messages.size());
  for (int i = 3; i >= 0; --i) bytes.push_back(uint8_t(count >> (8 * i)));
  if (session >= 0) {
    for (int i = 3; i >= 0; --i) bytes.push_back(uint8_t(uint32_t(session) >> (8 * i)));
  }
  for (const auto& message : messages) bytes.insert(bytes.end(), message.begin(), message.end());
  return bytes;
}

std::vector<uint8_t> message(uint8_t type, uint32_t value) {
  return {6, type, uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16), uint8_t(value >> 24)};
}

std::vector<std::vector<uint8_t>> messages(uint64_t first, unsigned count) {
  std::vector<std::vector<uint8_t>> list;
  for (unsigned i = 0; i < count; ++i) list.push_back(message(0x41, uint32_t(first + i)));
  return list;
}

const uint32_t kGroup = 0xEF010203;  // 239.1.2.3
const unsigned kPort = 30001;

std::vector<uint8_t> frame(const std::vector<uint8_t>& udp_payload, unsigned tags = 0,
                           bool bad_checksum = false, uint32_t group = kGroup) {
  std::vector<uint8_t> bytes = {0x01, 0x00, 0x5E, 0x01, 0x02, 0x03, 0x02, 0, 0, 0, 0, 1};
  for (unsigned t = 0; t < tags; ++t) {
    bytes.insert(bytes.end(), {0x81, 0x00, 0x00, uint8_t(10 + t)});
  }
  bytes.insert(bytes.end(), {0x08, 0x00});
  unsigned udp_length = unsigned(udp_payload.size()) + 8;
  unsigned total = udp_length + 20;
  std::vector<uint8_t> ip = {0x45, 0, uint8_t(total >> 8), uint8_t(total), 0, 0, 0x40, 0, 64, 17, 0, 0,
                             10, 0, 0, 1, uint8_t(group >> 24), uint8_t(group >> 16),
                             uint8_t(group >> 8), uint8_t(group)};
  uint32_t sum = 0;
  for (unsigned i = 0; i < 20; i += 2) sum += (unsigned(ip[i]) << 8) | ip[i + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  uint16_t checksum = uint16_t(~sum);
  if (bad_checksum) checksum ^= 1;
  ip[10] = uint8_t(checksum >> 8);
  ip[11] = uint8_t(checksum);
  bytes.insert(bytes.end(), ip.begin(), ip.end());
  bytes.insert(bytes.end(), {0x12, 0x34, uint8_t(kPort >> 8), uint8_t(kPort), uint8_t(udp_length >> 8),
                             uint8_t(udp_length), 0, 0});
  bytes.insert(bytes.end(), udp_payload.begin(), udp_payload.end());
  return bytes;
}

std::vector<uint64_t> beats(size_t bytes, uint64_t start) {
  std::vector<uint64_t> cycles;
  for (size_t k = 0; k < (bytes + 7) / 8; ++k) cycles.push_back(start + k);
  return cycles;
}

void send(pfh::Model& model, unsigned line, uint64_t sequence, unsigned count, uint64_t start,
          bool frame_error = false, int session = -1) {
  std::vector<uint8_t> bytes = frame(payload(sequence, messages(sequence, count), session));
  model.line_frame(line, bytes, beats(bytes.size(), start), frame_error, 0x1000 + start);
}

void send_payload(pfh::Model& model, unsigned line, const std::vector<uint8_t>& udp_payload,
                  uint64_t start) {
  std::vector<uint8_t> bytes = frame(udp_payload);
  model.line_frame(line, bytes, beats(bytes.size(), start), false, 0x1000 + start);
}

void recover(pfh::Model& model, uint64_t sequence, unsigned count, uint64_t start) {
  std::vector<uint8_t> bytes = payload(sequence, messages(sequence, count));
  model.recovered_packet(0, bytes, beats(bytes.size() + 8, start), false, 0x1000 + start);
}

struct Options {
  bool session = false;
  uint32_t framing = 0;
  bool narrow_sequence = false;
  uint32_t quota = 0;
  uint32_t high_water = PFH_HIGH_WATER_RESET;
  bool first_seen = true;
  uint64_t first_seq = 0;
};

// Feed 0 with a one-byte message length at message byte 0 and the type at byte 1
void configure(pfh::Model& model, uint32_t policy, uint32_t hold, uint32_t abandon,
               const Options& options = Options{}) {
  using Uw = pfh::MicrowordBuilder;
  model.write_reg(PFH_REG_MATCH_GROUP(0), kGroup);
  model.write_reg(PFH_REG_MATCH_PORT(0), kPort);
  model.write_reg(PFH_REG_MATCH_CTRL(0), PFH_MATCH_CTRL_VALID | PFH_MATCH_CTRL_FEED(0));
  model.write_reg(PFH_REG_HDR_SESSION(0), PFH_HDR_FIELD(12, false, true, options.session));
  if (options.narrow_sequence)
    model.write_reg(PFH_REG_HDR_SEQ(0), PFH_HDR_FIELD(4, false, true, true));
  else
    model.write_reg(PFH_REG_HDR_SEQ(0), PFH_HDR_FIELD(0, true, true, true));
  model.write_reg(PFH_REG_HDR_COUNT(0), PFH_HDR_FIELD(8, false, true, true));
  unsigned hdr_len = options.session ? 16 : 12;
  model.write_reg(PFH_REG_FRAMING(0),
                  options.framing ? options.framing : PFH_FRAMING(hdr_len, 0, PFH_LEN_1BYTE, false, 0));
  model.write_reg(PFH_REG_MSG(0), PFH_MSG(2, 0));
  model.write_reg(PFH_REG_HOLD(0), hold);
  model.write_reg(PFH_REG_ABANDON(0), abandon);
  if (options.quota) model.write_reg(PFH_REG_QUOTA(0), options.quota);
  model.write_reg(PFH_REG_HIGH_WATER(0), options.high_water);
  model.write_reg(PFH_REG_FIRST_SEQ_LO(0), uint32_t(options.first_seq));
  model.write_reg(PFH_REG_FIRST_SEQ_HI(0), uint32_t(options.first_seq >> 32));
  model.write_reg(PFH_REG_SLOT_CFG(0), 1);

  // Program: value to body 0, action 7
  Uw program = Uw().bytes(0, 0, 2, 4).end().action(7);
  for (unsigned w = 0; w < 4; ++w) model.write_reg(PFH_REG_UC(0, 0, w), program.word().word[w]);
  model.write_reg(PFH_REG_JT(0, 0x41), PFH_JT_ENTRY(0));
  model.write_reg(PFH_REG_BANK_SWAP, 1u);
  model.write_reg(PFH_REG_FEED_CTRL(0),
                  PFH_FEED_CTRL_ENABLE | (options.first_seen ? PFH_FEED_CTRL_FIRST_SEEN : 0) | policy);
}

pfh::Record expected_message(unsigned source, uint64_t sequence, unsigned index, uint64_t start,
                             unsigned flags = 0) {
  pfh::Record record;
  record.set_kind(PFH_KIND_MESSAGE);
  record.set_flags(flags);
  record.set_feed_source(0, source);
  record.set_type(0x41);
  record.set_action(7);
  record.set_index(index);
  record.set_sequence(sequence);
  record.set_time(0x1000 + start);
  record.set_body_word(0, uint32_t(sequence));
  return record;
}

pfh::Record expected_inserted(unsigned kind, unsigned cause, uint64_t first, uint64_t count) {
  pfh::Record record;
  record.set_kind(kind);
  record.set_feed_source(0, PFH_SOURCE_NONE);
  record.set_index(cause);
  record.set_sequence(first);
  record.set_body_word(0, first);
  record.set_body_word(1, count);
  return record;
}

void expect_records(pfh::Model& model, const std::vector<pfh::Record>& expected,
                    const std::string& name) {
  std::deque<pfh::Record>& got = model.records(0);
  bool ok = got.size() == expected.size();
  std::string detail = "expected " + std::to_string(expected.size()) + " records, got " +
                       std::to_string(got.size());
  for (size_t i = 0; ok && i < expected.size(); ++i) {
    std::string difference = expected[i].diff(got[i]);
    if (!difference.empty()) {
      ok = false;
      detail = "record " + std::to_string(i) + " " + difference + " (" + got[i].str() + ")";
    }
  }
  if (!ok && got.size() != expected.size()) {
    for (const pfh::Record& record : got) std::printf("  got %s\n", record.str().c_str());
  }
  check(ok, name, detail);
  got.clear();
}

// Registers

void test_registers() {
  std::printf("registers\n");
  pfh::Model model(pfh::Build::small());
  check_value(model.read_reg(PFH_REG_ID), PFH_ID_VALUE, "ID");
  check_value(model.read_reg(PFH_REG_BUILD), 2 | (1 << 4) | (1 << 8) | (32 << 16), "BUILD small");
  check_value(model.read_reg(PFH_REG_STEP_LIMIT), 64, "STEP_LIMIT reset");
  check_value(model.read_reg(PFH_REG_QUOTA(0)), 511, "QUOTA reset share");
  uint32_t resp = 0;
  model.read_reg(PFH_REG_FEED_CTRL(1), &resp);
  check_value(resp, PFH_RESP_SLVERR, "feed 1 unmapped in the small build");
  model.read_reg(PFH_REG_SRC_CNT_LO(2, 0), &resp);
  check_value(resp, PFH_RESP_SLVERR, "line 2 counters unmapped in the small build");
  model.read_reg(PFH_REG_SRC_CNT_LO(PFH_SRC_RECOVERY, 0), &resp);
  check_value(resp, PFH_RESP_OKAY, "recovery counters mapped");
  model.read_reg(PFH_REG_JT(0, 0), &resp);
  check_value(resp, PFH_RESP_SLVERR, "jump table window is write-only");
  check_value(model.write_reg(PFH_REG_HOLD(0), 425), PFH_RESP_OKAY, "HOLD written while disabled");
  model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE);
  check_value(model.write_reg(PFH_REG_HOLD(0), 500), PFH_RESP_SLVERR, "HOLD refused while enabled");
  check_value(model.read_reg(PFH_REG_HOLD(0)), 425, "refused write changes nothing");
  check_value(model.write_reg(0x00002, 0), PFH_RESP_SLVERR, "unaligned access");
}

// Two lines, a duplicate and a trimmed packet

void test_two_lines() {
  std::printf("two lines\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1000, 5000);
  send(model, 0, 100, 5, 1000);
  send(model, 1, 100, 5, 1200);
  send(model, 1, 100, 10, 1400);
  send(model, 0, 105, 5, 1600);
  model.advance_to(3000);

  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 5; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  for (unsigned i = 5; i < 10; ++i) expected.push_back(expected_message(1, 100 + i, i, 1400));
  expect_records(model, expected, "duplicate dropped, B trimmed to 105-109");
  check_value(model.feed_counters(0)[PFH_CNT_PACKETS], 4, "feed packets decided");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 2, "feed duplicates");
  check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], 1, "line 0 duplicates");
  check_value(model.source_counters(1)[PFH_CNT_PACKETS], 2, "line 1 packets admitted");
  check_value(model.next_sequence(0), 110, "P after the trimmed packet");
  check(model.direct_mode(0), "feed stays in direct mode");

  // Same unit on both lines in one cycle, the lower line wins
  send(model, 1, 110, 1, 4000);
  send(model, 0, 110, 1, 4000);
  model.advance_to(5000);
  expect_records(model, {expected_message(0, 110, 0, 4000)}, "same-cycle tie to line 0");
  check_value(model.source_counters(1)[PFH_CNT_DUPLICATES], 2, "line 1 copy adds a second duplicate");

  // Filter counts
  std::vector<uint8_t> bad = frame(payload(111, messages(111, 1)), 0, true);
  model.line_frame(0, bad, beats(bad.size(), 6000), false, 0);
  std::vector<uint8_t> tagged = frame(payload(111, messages(111, 1)), 2);
  model.line_frame(1, tagged, beats(tagged.size(), 6100), false, 0x1000 + 6100);
  std::vector<uint8_t> three_tags = frame(payload(112, messages(112, 1)), 3);
  model.line_frame(1, three_tags, beats(three_tags.size(), 6200), false, 0);
  model.advance_to(7000);
  check_value(model.source_counters(0)[PFH_CNT_MALFORMED], 1, "bad checksum is malformed");
  check_value(model.source_counters(1)[PFH_CNT_DROPPED], 1, "third tag is dropped");
  expect_records(model, {expected_message(1, 111, 0, 6100)}, "two VLAN tags accepted");

  // No FIFO room on line 0, so line 1's copy is the only one the tracker sees
  std::vector<uint8_t> full = frame(payload(112, messages(112, 2)));
  model.line_frame(0, full, beats(full.size(), 8000), false, 0x1000 + 8000, false);
  send(model, 1, 112, 2, 8200);
  model.advance_to(9000);
  expect_records(model, {expected_message(1, 112, 0, 8200), expected_message(1, 113, 1, 8200)},
                 "copy fills the units of a packet without FIFO room");
  check_value(model.source_counters(0)[PFH_CNT_DROPPED], 1, "no FIFO room counts dropped");
  check_value(model.source_counters(0)[PFH_CNT_PACKETS], 3, "no FIFO room is not admitted");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 3, "no FIFO room is no duplicate");

  // Lost on the other line too, so the units form a gap
  std::vector<uint8_t> lost = frame(payload(114, messages(114, 1)));
  model.line_frame(0, lost, beats(lost.size(), 9000), false, 0, false);
  send(model, 0, 115, 1, 9200);
  model.advance_to(9300);
  check_value(model.open_gaps(0), 1, "no FIFO room on both lines opens a gap");
}

// Frame error on the leading line, the other line fills the rest

void test_frame_error() {
  std::printf("frame error\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1000, 5000);

  // Payload of 42 bytes releases messages ending before byte 32 (units 100-102)
  send(model, 0, 100, 5, 1000, true);
  send(model, 1, 100, 5, 1003);
  model.advance_to(3000);
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 3; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  pfh::Record error;
  error.set_kind(PFH_KIND_ERROR);
  error.set_flags(PFH_FLAG_FRAME_ERROR);
  error.set_feed_source(0, 0);
  error.set_index(PFH_CAUSE_FRAME_ERROR);
  error.set_sequence(103);
  error.set_time(0x1000 + 1000);
  error.set_body_word(0, 100);
  error.set_body_word(1, 3);
  expected.push_back(error);
  expected.push_back(expected_message(1, 103, 3, 1003));
  expected.push_back(expected_message(1, 104, 4, 1003));
  expect_records(model, expected, "deferred copy fills the given-back units");
  check_value(model.feed_counters(0)[PFH_CNT_ERRORS], 1, "one error record");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 0, "deferred copy is no duplicate");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "no gap record");
}

// Gap under each policy

void test_gap(uint32_t policy, bool recovered) {
  bool publish = policy & PFH_FEED_CTRL_PUBLISH;
  std::string name = std::string(publish ? "publish-through" : "stall") +
                     (recovered ? " recovered" : " abandoned");
  std::printf("gap %s\n", name.c_str());
  pfh::Model model(pfh::Build::small());
  configure(model, policy, 1000, 5000);

  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 2000);
  uint64_t decided = 2000 + 7;  // last beat of the 60-byte frame
  model.advance_to(decided + 1000 - pfh::kRaceGuard);
  check_value(model.open_gaps(0), 1, name + ": gap open");
  check(model.requests(0).empty(), name + ": no request before HOLD");
  model.advance_to(decided + 1000 + pfh::kRaceGuard);
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, 101, 1},
        name + ": request for 101");

  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000)};
  if (publish) {
    expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1));
    expected.push_back(expected_message(0, 102, 0, 2000));
  }
  if (recovered) {
    recover(model, 101, 1, 3500);
    model.advance_to(8000);
    unsigned flags = PFH_FLAG_RECOVERED | (publish ? PFH_FLAG_OUT_OF_ORDER : 0);
    expected.push_back(expected_message(PFH_SOURCE_RECOVERY, 101, 0, 3500, flags));
    if (!publish) expected.push_back(expected_message(0, 102, 0, 2000));
    check_value(model.feed_counters(0)[PFH_CNT_RECOVERED], 1, name + ": recovered counted");
  } else {
    model.advance_to(decided + 5000 + pfh::kRaceGuard);
    if (publish) {
      expected.push_back(expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 101, 1));
    } else {
      expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 101, 1));
      expected.push_back(expected_message(0, 102, 0, 2000));
    }
    send(model, 1, 101, 1, 9000);
    model.advance_to(10000);
    check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, name + ": copy after abandon is late");
    check_value(model.feed_counters(0)[PFH_CNT_GAPS], publish ? 2 : 1, name + ": gap records counted");
  }
  expect_records(model, expected, name + ": records");
  check(model.warnings().empty(), name + ": no timing warning");
  check_value(model.next_sequence(0), 103, name + ": P after the gap");
  check(model.direct_mode(0), name + ": back to direct mode");
}

// Recovered fills that keep ending short leave the abandon deadline where it was
void test_short_fills() {
  std::printf("short fills\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1000, 5000);

  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 2000);
  uint64_t decided = 2000 + 7;
  for (uint64_t start : {3500u, 4700u, 5900u}) {
    std::vector<uint8_t> bytes = payload(101, messages(101, 1));
    model.recovered_packet(0, bytes, beats(bytes.size() + 8, start), true, 0x1000 + start);
  }
  model.advance_to(decided + 5000 - pfh::kRaceGuard);
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "no gap record before the first abandon deadline");
  check(model.requests(0).size() >= 3, "a request after every copy that ended short");
  model.advance_to(decided + 5000 + pfh::kRaceGuard);
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 1, "gap record at the first abandon deadline");
  check_value(model.feed_counters(0)[PFH_CNT_ERRORS], 3, "every copy ended short");
  bool found = false;
  for (const pfh::Record& record : model.records(0))
    found |= record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_ABANDON && record.sequence() == 101;
  check(found, "gap record of unit 101 with cause abandon");
  check_value(model.next_sequence(0), 103, "P past the gap");
}

pfh::Record expected_error(unsigned source, unsigned cause, uint64_t sequence, uint64_t start,
                           uint64_t first, uint64_t count) {
  pfh::Record record;
  record.set_kind(PFH_KIND_ERROR);
  record.set_feed_source(0, source);
  record.set_index(cause);
  record.set_sequence(sequence);
  record.set_time(0x1000 + start);
  record.set_body_word(0, first);
  record.set_body_word(1, count);
  return record;
}

// Gap records take the block's order against decisions within the deadline's reach

std::vector<std::pair<unsigned, pfh::Record>> in_epoch(const std::vector<pfh::Record>& records) {
  std::vector<std::pair<unsigned, pfh::Record>> order;
  for (const pfh::Record& record : records) order.push_back({0, record});
  return order;
}

void test_deadline_window() {
  std::printf("deadline window\n");
  const uint64_t hold_due = 2007 + 1000;
  const uint64_t abandon_due = 2007 + 5000;
  struct Case {
    std::string name;
    long offset;  // header of unit 103 against the abandon deadline
    bool block_packet_first;
    bool model_packet_first;
    uint64_t request_late = 64;  // first request beat against the hold deadline
  };
  const std::vector<Case> cases = {
      {"packet first, 10 after the deadline", 10, true, true},
      {"record first, 10 after the deadline", 10, false, false},
      {"record first, 20 before the deadline", -20, false, false},
      {"packet first, 20 before the deadline", -20, true, true},
      {"packet first, 63 after the deadline", 63, true, true},
      {"packet first, 64 after the deadline, outside", 64, true, false},
      {"record first, 64 before the deadline", -64, false, false},
      {"record first, 65 before the deadline, outside", -65, false, true},
      {"packet first, 10 after, request 11 late", 10, true, true, 11},
      {"packet first, 10 after, request 10 late, outside", 10, true, false, 10},
  };
  for (const Case& race : cases) {
    pfh::Model model(pfh::Build::small());
    configure(model, PFH_FEED_CTRL_PUBLISH, 1000, 5000);
    uint64_t start = uint64_t(long(abandon_due) + race.offset - 6);
    pfh::Record packet = expected_message(0, 103, 0, start);
    pfh::Record abandon = expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 101, 1);
    std::vector<pfh::Record> head = {expected_message(0, 100, 0, 1000),
                                     expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1),
                                     expected_message(0, 102, 0, 2000)};

    // Give the block's order and request, then replay
    std::vector<pfh::Record> seen = head;
    seen.push_back(race.block_packet_first ? packet : abandon);
    seen.push_back(race.block_packet_first ? abandon : packet);
    model.records_seen(0, in_epoch(seen));
    model.requests_seen(0, {pfh::SeenRequest{0, 101, 1, hold_due + race.request_late + PFH_REQ_BEATS - 1}});
    send(model, 0, 100, 1, 1000);
    send(model, 0, 102, 1, 2000);
    send(model, 0, 103, 1, start);
    model.advance_to(abandon_due + 1000);

    std::vector<pfh::Record> expected = head;
    expected.push_back(race.model_packet_first ? packet : abandon);
    expected.push_back(race.model_packet_first ? abandon : packet);
    expect_records(model, expected, "deadline window: " + race.name);
  }

  // Check that a packet stored ahead of a hold deadline and drained behind
  // its record does not pull the record ahead of a recovered packet decided
  // between them
  for (bool record_first : {false, true}) {
    pfh::Model model(pfh::Build::small());
    configure(model, PFH_FEED_CTRL_PUBLISH, 1000, 20000);
    pfh::Record recovered = expected_message(PFH_SOURCE_RECOVERY, 101, 0, 3980,
                                             PFH_FLAG_RECOVERED | PFH_FLAG_OUT_OF_ORDER);
    std::vector<pfh::Record> tail = {expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 105, 1),
                                     expected_message(0, 106, 0, 3000), expected_message(0, 107, 0, 3967)};
    std::vector<pfh::Record> order = {expected_message(0, 100, 0, 1000),
                                      expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1),
                                      expected_message(0, 102, 0, 1200), expected_message(0, 103, 0, 2500),
                                      expected_message(0, 104, 1, 2500)};
    if (!record_first) order.push_back(recovered);
    order.insert(order.end(), tail.begin(), tail.end());
    if (record_first) order.push_back(recovered);
    model.records_seen(0, in_epoch(order));
    send(model, 0, 100, 1, 1000);
    send(model, 0, 102, 1, 1200);
    send(model, 0, 103, 2, 2500);
    send(model, 0, 106, 1, 3000);
    send(model, 0, 107, 1, 3967);
    recover(model, 101, 1, 3980);
    model.advance_to(6000);
    expect_records(model, order,
                   std::string("deadline window: stored packet behind the hold record, ") +
                       (record_first ? "record first" : "recovered packet first"));
  }

  // Check that a copy that fills the gap inside the reach keeps the gap record out
  for (long offset : {10L, 64L}) {
    pfh::Model model(pfh::Build::small());
    configure(model, PFH_FEED_CTRL_PUBLISH, 1000, 5000);
    uint64_t start = uint64_t(long(hold_due) + offset - 6);
    std::vector<pfh::Record> filled = {expected_message(0, 100, 0, 1000), expected_message(1, 101, 0, start),
                                       expected_message(0, 102, 0, 2000)};
    model.records_seen(0, in_epoch(filled));
    send(model, 0, 100, 1, 1000);
    send(model, 0, 102, 1, 2000);
    send(model, 1, 101, 1, start);
    model.advance_to(abandon_due + 1000);
    std::vector<pfh::Record> expected = filled;
    if (offset >= long(pfh::kDecisionSlack))
      expected = {expected_message(0, 100, 0, 1000), expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1),
                  expected_message(0, 102, 0, 2000), expected_message(1, 101, 0, start, PFH_FLAG_OUT_OF_ORDER)};
    expect_records(model, expected,
                   "deadline window: copy " + std::to_string(offset) + " after the hold deadline" +
                       (offset >= long(pfh::kDecisionSlack) ? ", outside" : ""));
  }
}

// A packet held in header order behind a fill that waits for its last byte is decided after that
// byte, so the block can place the abandoned-gap record of a deadline due right after it first
void test_deadline_after_tail_wait() {
  std::printf("deadline after a tail wait\n");
  const uint64_t abandon_due = 2007 + 5000;
  const uint64_t fill_start = abandon_due - 17;
  pfh::Record abandon = expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 101, 1);
  pfh::Record packet = expected_message(0, 105, 0, fill_start + 1);
  for (bool record_first : {true, false}) {
    std::vector<pfh::Record> order = {
        expected_message(0, 100, 0, 1000),
        expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1),
        expected_message(0, 102, 0, 2000),
        expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 103, 1),
        expected_message(0, 104, 0, 2500),
        expected_message(1, 103, 0, fill_start, PFH_FLAG_OUT_OF_ORDER)};
    order.push_back(record_first ? abandon : packet);
    order.push_back(record_first ? packet : abandon);

    // Give the block's order, then replay with the header of 105 one cycle behind the fill's
    pfh::Model model(pfh::Build::small());
    configure(model, PFH_FEED_CTRL_PUBLISH, 1000, 5000);
    model.records_seen(0, in_epoch(order));
    send(model, 0, 100, 1, 1000);
    send(model, 0, 102, 1, 2000);
    send(model, 0, 104, 1, 2500);
    send(model, 1, 103, 1, fill_start);
    send(model, 0, 105, 1, fill_start + 1);
    model.advance_to(abandon_due + 1000);
    expect_records(model, order,
                   std::string("deadline after a tail wait: ") + (record_first ? "record first" : "packet first"));
  }
}

// Under the stall policy an abandon deadline waits while a gap lies in front of its gap
void test_stall_abandon_behind() {
  std::printf("stall abandon behind a given-back unit\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1500, 9000);

  // Open the gap 110 to 113 with the store decision of 114 and 115
  send(model, 0, 100, 10, 1000);
  send(model, 0, 114, 2, 2000);
  uint64_t opened = 2000 + 8;

  // Fill 110 and give 111 back with a zero-length message after the request has left
  std::vector<uint8_t> zero_length = {0, 0x41, 0, 0, 0, 0};
  send_payload(model, 1, payload(110, {message(0x41, 110), zero_length}), 4000);
  uint64_t ended = 4000 + 8;
  model.advance_to(opened + 9000 + pfh::kRaceGuard);
  check_value(model.open_gaps(0), 2, "stall abandon: given-back unit in front of the old gap");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "stall abandon: old gap waits past its abandon deadline");

  // Check that both gap records leave at the abandon deadline of the given-back unit
  model.advance_to(ended + 9000 - pfh::kRaceGuard);
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "stall abandon: no gap record before the front gap's deadline");
  model.advance_to(ended + 9000 + pfh::kRaceGuard);
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  expected.push_back(expected_message(1, 110, 0, 4000));
  expected.push_back(expected_error(1, PFH_CAUSE_ZERO_LEN, 111, 4000, 111, 1));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 111, 1));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 112, 2));
  expected.push_back(expected_message(0, 114, 0, 2000));
  expected.push_back(expected_message(0, 115, 1, 2000));
  expect_records(model, expected, "stall abandon: records in unit order");
  check(model.requests(0).size() == 2 && model.requests(0).front() == pfh::Request{0, 0, 110, 4} &&
            model.requests(0).back() == pfh::Request{0, 0, 111, 1},
        "stall abandon: requests of the old gap and the given-back unit");
  check_value(model.next_sequence(0), 116, "stall abandon: P past both gaps");
}

// Under publish-through a gap record waits while an unpublished gap lies in front of its gap

void test_publish_front(bool requested_first) {
  std::string name = requested_first ? "publish front, requested before the short end"
                                     : "publish front, short end before the request";
  std::printf("%s\n", name.c_str());
  pfh::Model model(pfh::Build::small());
  configure(model, PFH_FEED_CTRL_PUBLISH, 1500, 20000);

  // Emit 100 to 109 in order with the last beat held back and a frame error on it
  std::vector<uint8_t> bytes = frame(payload(100, messages(100, 10)));
  std::vector<uint64_t> cycles = beats(bytes.size(), 1000);
  uint64_t ended = requested_first ? 3000 : 2000;
  cycles.back() = ended;
  model.line_frame(0, bytes, cycles, true, 0x1000 + 1000);

  // Open the gap 110 to 119 with the store decision of 120 and 121 on line 1
  send(model, 1, 120, 2, 1200);
  uint64_t opened = 1200 + 8;

  // Check that the old gap is requested at its own hold deadline and not published
  model.advance_to(opened + 1500 + pfh::kRaceGuard);
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, 110, 10},
        name + ": old gap requested at its hold deadline");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, name + ": no gap record at the old gap's deadline");

  // Check that both gap records wait for the hold deadline of the given-back units
  model.advance_to(ended + 1500 - pfh::kRaceGuard);
  check_value(model.open_gaps(0), 2, name + ": given-back units in front of the old gap");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, name + ": no gap record before the front gap's deadline");
  model.advance_to(ended + 1500 + pfh::kRaceGuard);
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 8; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  pfh::Record error = expected_error(0, PFH_CAUSE_FRAME_ERROR, 108, 1000, 100, 8);
  error.set_flags(PFH_FLAG_FRAME_ERROR);
  expected.push_back(error);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 108, 2));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 110, 10));
  expected.push_back(expected_message(1, 120, 0, 1200));
  expected.push_back(expected_message(1, 121, 1, 1200));
  expect_records(model, expected, name + ": records in unit order");
  check(model.requests(0).size() == 2 && model.requests(0).back() == pfh::Request{0, 0, 108, 2},
        name + ": given-back units requested at their own deadline");
  check_value(model.next_sequence(0), 122, name + ": P past both gaps");
  check(model.warnings().empty(), name + ": no timing warning");
}

// Under the stall policy an abandon deadline waits until its gap's request has been queued
void test_stall_abandon_request() {
  std::printf("stall abandon after the request\n");
  const uint64_t ready = 6000;  // m_req_tready rises
  for (bool held : {true, false}) {
    std::string name = held ? "request queue full: " : "request queue free: ";
    for (bool copy : {false, true}) {
      pfh::Model model(pfh::Build::small());
      configure(model, 0, 1000, 1500);

      // Give the block's requests, one at m_req, four queued and a sixth owed until the first leaves
      std::vector<pfh::SeenRequest> sent;
      for (uint64_t i = 0; i < 6; ++i) {
        uint64_t last = held ? ready + 3 + 4 * i : 1207 + 200 * i + 1000 + 10;
        sent.push_back(pfh::SeenRequest{0, 101 + 2 * i, 1, last});
      }
      model.requests_seen(0, sent);

      // Lose every odd unit from 101 to 111, with a copy of 111 after its abandon time
      for (uint64_t i = 0; i < 7; ++i) send(model, 0, 100 + 2 * i, 1, 1000 + 200 * i);
      if (copy) send(model, 1, 111, 1, 4500);
      model.advance_to(ready - pfh::kRaceGuard);
      check_value(model.feed_counters(0)[PFH_CNT_GAPS], held ? 5 : 6,
                  name + std::string(copy ? "copy, " : "") + "gap records before m_req_tready rises");
      model.advance_to(ready + 1000);
      if (!copy) check_value(model.requests(0).size(), 6, name + "a request for every gap");

      std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000)};
      for (uint64_t i = 0; i < 6; ++i) {
        uint64_t unit = 101 + 2 * i;
        if (unit == 111 && copy && held) expected.push_back(expected_message(1, 111, 0, 4500));
        else expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, unit, 1));
        expected.push_back(expected_message(0, unit + 1, 0, 1200 + 200 * i));
      }
      expect_records(model, expected, name + (copy ? "copy of 111 after its abandon time" : "records"));
      check_value(model.feed_counters(0)[PFH_CNT_LATE], copy && !held ? 1 : 0, name + "late copies");
    }
  }
}

// Framing faults and engine errors

void test_framing() {
  std::printf("framing\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  std::vector<uint8_t> long_length = {40, 0x41, 0, 0, 0, 0};
  std::vector<uint8_t> zero_length = {0, 0x41, 0, 0, 0, 0};
  std::vector<uint8_t> oversize(130, 0);
  oversize[0] = 130;
  oversize[1] = 0x41;

  send_payload(model, 0, payload(200, {message(0x41, 200), long_length}), 1000);
  send(model, 0, 201, 1, 1200);
  send_payload(model, 0, payload(202, {message(0x41, 202), zero_length}), 1400);
  send_payload(model, 0, payload(203, {message(0x41, 203), message(0x41, 204)}, -1, 3), 1600);
  std::vector<uint8_t> trailing = payload(205, {message(0x41, 205)});
  trailing.insert(trailing.end(), {1, 2, 3});
  send_payload(model, 0, trailing, 1800);
  send_payload(model, 0, payload(206, {oversize, message(0x41, 207)}), 2000);
  send_payload(model, 0, payload(208, {message(0x42, 208)}), 2200);
  model.advance_to(3000);

  pfh::Record unknown = expected_error(0, PFH_CAUSE_UNKNOWN_TYPE, 208, 2200, 0, 0);
  unknown.set_type(0x42);
  expect_records(model,
                 {expected_message(0, 200, 0, 1000),
                  expected_error(0, PFH_CAUSE_LEN_PAST_END, 201, 1000, 201, 1),
                  expected_message(0, 201, 0, 1200),
                  expected_message(0, 202, 0, 1400),
                  expected_error(0, PFH_CAUSE_ZERO_LEN, 203, 1400, 203, 1),
                  expected_message(0, 203, 0, 1600),
                  expected_message(0, 204, 1, 1600),
                  expected_error(0, PFH_CAUSE_COUNT_MISMATCH, 205, 1600, 205, 1),
                  expected_message(0, 205, 0, 1800),
                  expected_error(0, PFH_CAUSE_COUNT_MISMATCH, 205, 1800, 206, 0),
                  expected_error(0, PFH_CAUSE_OVERSIZE, 206, 2000, 206, 0),
                  expected_message(0, 207, 1, 2000),
                  unknown},
                 "framing faults");
  check_value(model.feed_counters(0)[PFH_CNT_ERRORS], 6, "error records counted");
  check_value(model.next_sequence(0), 209, "P after the faults");

  // Malformed packets never move the tracker
  std::vector<uint8_t> short_payload = {0, 0, 0, 0, 0, 0, 0, 0};
  send_payload(model, 0, short_payload, 3000);
  send_payload(model, 0, payload(209, {message(0x41, 209)}, -1, 5), 3200);
  send_payload(model, 1, payload(300, {}), 3400);
  model.advance_to(4000);
  check_value(model.feed_counters(0)[PFH_CNT_MALFORMED], 2, "feed malformed");
  check_value(model.source_counters(0)[PFH_CNT_MALFORMED], 2, "line 0 malformed");
  check_value(model.feed_counters(0)[PFH_CNT_PACKETS], 10, "malformed and heartbeat counted as packets");
  check_value(model.next_sequence(0), 209, "P unchanged by malformed and heartbeat");
  check(model.records(0).empty(), "no record from malformed or heartbeat");
}

// A message shorter than its own length field, with and without a frame error

std::vector<uint8_t> far_length_message(uint32_t value, uint8_t length) {
  std::vector<uint8_t> bytes = message(0x41, value);
  bytes.push_back(length);
  return bytes;
}

void test_short_length_field() {
  std::printf("message shorter than its length field\n");
  for (bool frame_error : {false, true}) {
    std::string name = frame_error ? "short length field under a frame error" : "short length field";
    pfh::Model model(pfh::Build::small());
    Options options;
    options.framing = PFH_FRAMING(12, 6, PFH_LEN_1BYTE, false, 0);
    configure(model, 0, 100000, 200000, options);

    // Message 301 says 5 bytes, short of the byte at offset 6 that holds its length
    std::vector<uint8_t> bytes = frame(payload(300, {far_length_message(300, 7), far_length_message(301, 5),
                                                     far_length_message(302, 7), far_length_message(303, 7),
                                                     far_length_message(304, 7)}));
    model.line_frame(0, bytes, beats(bytes.size(), 1000), frame_error, 0x1000 + 1000);
    model.advance_to(2000);
    pfh::Record fault = frame_error ? expected_error(0, PFH_CAUSE_FRAME_ERROR, 301, 1000, 300, 1)
                                    : expected_error(0, PFH_CAUSE_LEN_PAST_END, 301, 1000, 301, 4);
    if (frame_error) fault.set_flags(PFH_FLAG_FRAME_ERROR);
    expect_records(model, {expected_message(0, 300, 0, 1000), fault}, name + ": records");
    check_value(model.next_sequence(0), 301, name + ": P returns to the message");
  }
}

// A zero length before the last beat of a packet with the frame-error flag

void test_zero_length_frame_error() {
  std::printf("zero length under a frame error\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  send(model, 0, 9000, 4, 1000);

  // Message 9005 has a zero length, the 84-byte payload releases messages ending before byte 80
  std::vector<std::vector<uint8_t>> list = messages(9004, 12);
  list[1] = {0, 0x41, 0, 0, 0, 0};
  std::vector<uint8_t> bytes = frame(payload(9004, list));
  model.line_frame(0, bytes, beats(bytes.size(), 1200), true, 0x1000 + 1200);
  send(model, 1, 9004, 12, 2000);
  model.advance_to(3000);

  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 4; ++i) expected.push_back(expected_message(0, 9000 + i, i, 1000));
  expected.push_back(expected_message(0, 9004, 0, 1200));
  expected.push_back(expected_error(0, PFH_CAUSE_ZERO_LEN, 9005, 1200, 9005, 11));
  pfh::Record error = expected_error(0, PFH_CAUSE_FRAME_ERROR, 9005, 1200, 9004, 1);
  error.set_flags(PFH_FLAG_FRAME_ERROR);
  expected.push_back(error);
  for (unsigned i = 1; i < 12; ++i) expected.push_back(expected_message(1, 9004 + i, i, 2000));
  expect_records(model, expected, "zero length record, then the frame error record");
  check_value(model.feed_counters(0)[PFH_CNT_ERRORS], 2, "zero length under a frame error: two error records");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "zero length under a frame error: no gap record");
  check(model.next_sequence(0) == 9016, "zero length under a frame error: B's copy fills the given-back units");
}

// A cut-through packet whose records end at a framing fault before its last beat

std::vector<uint8_t> far_length_frame(uint64_t first, unsigned count, int broken = -1) {
  std::vector<std::vector<uint8_t>> list;
  for (unsigned i = 0; i < count; ++i)
    list.push_back(far_length_message(uint32_t(first + i), int(i) == broken ? 5 : 7));
  return frame(payload(first, list));
}

void run_early_short_end(bool next_after) {
  std::string name = std::string("early short end, next header ") + (next_after ? "after" : "before") +
                     " the error record leaves";
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  Options options;
  options.framing = PFH_FRAMING(12, 6, PFH_LEN_1BYTE, false, 0);
  configure(model, 0, 1000, 5000, options);

  // A's 100 to 119 breaks at 102, and its two messages and error record leave by cycle 1012, before its last beat
  std::vector<uint8_t> broken = far_length_frame(100, 20, 2);
  model.line_frame(0, broken, beats(broken.size(), 1000), false, 0x1000 + 1000);
  uint64_t next_start = next_after ? 1010 : 1002;
  std::vector<uint8_t> next = far_length_frame(120, 2);
  model.line_frame(1, next, beats(next.size(), next_start), false, 0x1000 + next_start);
  model.advance_to(1012);
  for (unsigned k = 0; k < 3; ++k) model.record_left(0);

  // A sends 102 to 121 again
  std::vector<uint8_t> again = far_length_frame(102, 20);
  model.line_frame(0, again, beats(again.size(), 1500), false, 0x1000 + 1500);
  model.advance_to(3000);

  std::vector<unsigned> sources;
  for (const pfh::Record& record : model.records(0))
    if (record.kind() == PFH_KIND_MESSAGE) sources.push_back(record.source());
  std::vector<unsigned> expected(22, 0);
  if (next_after) expected[20] = expected[21] = 1;
  check(sources == expected, name + ": sources of units 100 to 121");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, name + ": no gap record");
}

void test_early_short_end() {
  std::printf("early short end\n");
  run_early_short_end(false);
  run_early_short_end(true);
}

// Feed packets counter

void test_feed_packets() {
  std::printf("feed packets counter\n");
  Options options;
  options.session = true;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1000, 5000, options);

  // Send one packet of every verdict
  send(model, 0, 100, 2, 1000, false, 1);
  send(model, 1, 100, 2, 1200, false, 1);
  send(model, 0, 500, 1, 2000, false, 2);
  send(model, 0, 101, 1, 3000, false, 1);
  send_payload(model, 0, {0, 0, 0, 0, 0, 0, 0, 0}, 3200);
  send_payload(model, 1, payload(501, {message(0x41, 501)}, 2, 5), 3400);
  send_payload(model, 0, payload(501, {}, 2), 3600);
  model.advance_to(5000);

  // Check every verdict is counted as a packet
  const auto& counts = model.feed_counters(0);
  check_value(counts[PFH_CNT_PACKETS], 7, "feed packets include every verdict");
  check_value(counts[PFH_CNT_DUPLICATES], 1, "feed duplicates");
  check_value(counts[PFH_CNT_LATE], 1, "feed late");
  check_value(counts[PFH_CNT_MALFORMED], 2, "feed malformed");
  check_value(model.source_counters(0)[PFH_CNT_MALFORMED], 1, "line 0 malformed");
  check_value(model.source_counters(1)[PFH_CNT_MALFORMED], 1, "line 1 malformed");
  check_value(model.read_reg(PFH_REG_FEED_CNT_LO(0, PFH_CNT_PACKETS)), 7, "feed packets register");
  check(counts[PFH_CNT_DUPLICATES] + counts[PFH_CNT_LATE] + counts[PFH_CNT_DROPPED] +
                counts[PFH_CNT_MALFORMED] <=
            counts[PFH_CNT_PACKETS],
        "drop counters are a subset of packets");
  check_value(model.next_sequence(0), 501, "P unchanged by the drops");
}

// Per-packet numbering

void test_per_packet() {
  std::printf("per-packet numbering\n");
  pfh::Model model(pfh::Build::small());
  configure(model, PFH_FEED_CTRL_PER_PACKET, 100000, 200000);
  send(model, 0, 7, 3, 1000);
  send(model, 1, 7, 3, 1200);
  send_payload(model, 0, payload(8, {}), 1400);
  send(model, 0, 9, 1, 1600);
  model.advance_to(3000);
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 3; ++i) {
    pfh::Record record = expected_message(0, 7, i, 1000);
    record.set_body_word(0, 7 + i);
    expected.push_back(record);
  }
  expected.push_back(expected_message(0, 9, 0, 1600));
  expect_records(model, expected, "packet sequence and message index");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "packet copy is a duplicate");
  check_value(model.next_sequence(0), 10, "empty packet takes its sequence");
}

// 32-bit sequence wrap

void test_wrap() {
  std::printf("32-bit wrap\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.narrow_sequence = true;
  configure(model, 0, 100000, 200000, options);
  send(model, 0, 0xFFFFFFFEull, 3, 1000);
  send(model, 0, 0x100000001ull, 1, 1200);
  model.advance_to(2000);
  expect_records(model,
                 {expected_message(0, 0xFFFFFFFEull, 0, 1000), expected_message(0, 0xFFFFFFFFull, 1, 1000),
                  expected_message(0, 0x100000000ull, 2, 1000),
                  expected_message(0, 0x100000001ull, 0, 1200)},
                 "sequence extended across the wrap");
  check(model.next_sequence(0) == 0x100000002ull, "P past the wrap");
}

// Far 64-bit units around a gap

void test_far_units() {
  const uint64_t p0 = 0x700001000ull;
  const std::vector<std::pair<std::string, uint64_t>> cases = {
      {"2^32 + 12 past P0", p0 + (1ull << 32) + 12},
      {"2^31 past the gap end", p0 + 20 + (1ull << 31)},
      {"2^32 before the gap", p0 + 12 - (1ull << 32)},
      {"2^31 before the gap start", p0 + 10 - (1ull << 31)},
  };
  for (const auto& far : cases) {
    std::string name = "far unit " + far.first;
    std::printf("%s\n", name.c_str());
    pfh::Model model(pfh::Build::small());
    configure(model, 0, 3000, 6000);

    // Lose P0+10 to P0+19 on line 0, send the far packet, then fill from line 1
    send(model, 0, p0, 10, 1000);
    send(model, 0, p0 + 20, 10, 1300);
    send(model, 0, far.second, 5, 1700);
    send(model, 1, p0 + 10, 20, 2100);
    uint64_t decided = beats(frame(payload(far.second, messages(far.second, 5))).size(), 1700).back();
    bool ahead = int64_t(far.second - p0) > 0;
    uint64_t missing = far.second - (p0 + 30);
    model.advance_to(decided + 3000 - pfh::kRaceGuard);
    check(model.requests(0).empty(), name + ": no request before HOLD");
    model.advance_to(decided + 3000 + pfh::kRaceGuard);
    if (ahead)
      check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p0 + 30, missing},
            name + ": request for the second gap");
    else
      check(model.requests(0).empty(), name + ": no request");
    model.advance_to(decided + 8000);

    std::vector<pfh::Record> expected;
    for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + i, i, 1000));
    for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(1, p0 + 10 + i, i, 2100));
    for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + 20 + i, i, 1300));
    if (ahead) {
      expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p0 + 30, missing));
      for (unsigned i = 0; i < 5; ++i) expected.push_back(expected_message(0, far.second + i, i, 1700));
    }
    expect_records(model, expected, name + ": records");
    check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], ahead ? 0 : 1, name + ": duplicates of line 0");
    check_value(model.feed_counters(0)[PFH_CNT_GAPS], ahead ? 1 : 0, name + ": gap records counted");
    check(model.warnings().empty(), name + ": no timing warning");
  }
}

// Gap of almost 2^63 units

void test_half_range_gap() {
  std::printf("gap of 2^63 - 2 units\n");
  const uint64_t p0 = 0x300000100ull;
  const uint64_t far = p0 + 8 + (1ull << 63);
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 3000, 6000);

  // Open one gap from P0+10 to the far unit, then fill its head from line 1
  send(model, 0, p0, 10, 1000);
  send(model, 0, far, 1, 1300);
  model.advance_to(1800);
  check_value(model.open_gaps(0), 1, "one gap up to the far unit");
  send(model, 1, p0 + 8, 4, 2000);
  uint64_t decided = beats(frame(payload(far, messages(far, 1))).size(), 1300).back();
  model.advance_to(decided + 8000);

  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + i, i, 1000));
  for (unsigned i = 0; i < 2; ++i) expected.push_back(expected_message(1, p0 + 10 + i, 2 + i, 2000));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p0 + 12, far - (p0 + 12)));
  expected.push_back(expected_message(0, far, 0, 1300));
  expect_records(model, expected, "half-range gap: records");
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p0 + 12, far - (p0 + 12)},
        "half-range gap: one request for the rest of the gap");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 1, "half-range gap: gap records counted");
}

// Units half the sequence range past P

const uint64_t kHalfRange = 1ull << 63;

uint64_t last_beat(uint64_t sequence, unsigned count, uint64_t start) {
  return beats(frame(payload(sequence, messages(sequence, count))).size(), start).back();
}

void add_expected(std::vector<pfh::Record>& expected, unsigned source, uint64_t first, unsigned from,
                  unsigned count, uint64_t start) {
  for (unsigned i = from; i < from + count; ++i) expected.push_back(expected_message(source, first + i, i, start));
}

void check_copies(pfh::Model& model, uint64_t line0, uint64_t line1, const std::string& name) {
  check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], line0, name + ": duplicates of line 0");
  check_value(model.source_counters(1)[PFH_CNT_DUPLICATES], line1, name + ": duplicates of line 1");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], line0 + line1, name + ": duplicates of the feed");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 0, name + ": late copies of the feed");
}

// A packet across P + 2^63 is stored up to that point, and a later copy gives the rest once P follows
void test_half_range_run() {
  const std::string name = "run up to P + 2^63";
  std::printf("%s\n", name.c_str());
  const uint64_t p0 = 0x300000100ull;
  const uint64_t p = p0 + 10;
  const uint64_t far = p + kHalfRange - 2;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 3000, 6000);

  // Store F and F+1 behind one gap, and drop line 1's copy as a duplicate
  send(model, 0, p0, 10, 1000);
  send(model, 0, far, 5, 1300);
  send(model, 1, far, 5, 1600);
  model.advance_to(2000);
  check_value(model.open_gaps(0), 1, name + ": one gap up to F");
  check(model.next_sequence(0) == p, name + ": P stays at P0+10");
  check_copies(model, 0, 1, name + ": before the deadlines");

  // Give the gap up, drain F and F+1 only
  uint64_t decided = last_beat(far, 5, 1300);
  model.advance_to(decided + 8000);
  std::vector<pfh::Record> expected;
  add_expected(expected, 0, p0, 0, 10, 1000);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p, far - p));
  add_expected(expected, 0, far, 0, 2, 1300);
  expect_records(model, expected, name + ": records of the run");
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p, far - p},
        name + ": one request for the gap");
  check(model.next_sequence(0) == far + 2, name + ": P at F+2");
  check_copies(model, 0, 1, name + ": after the deadlines");

  // Emit F+2 to F+4 from a later copy, as they now follow P
  uint64_t again = decided + 8200;
  send(model, 1, far, 5, again);
  model.advance_to(again + 1000);
  expected.clear();
  add_expected(expected, 1, far, 2, 3, again);
  expect_records(model, expected, name + ": records of the later copy");
  check(model.next_sequence(0) == far + 5, name + ": P at F+5");
  check_copies(model, 0, 1, name + ": after the later copy");
  check(model.warnings().empty(), name + ": no timing warning");
}

// The only useful unit of a packet is P + 2^63 - 1
void test_half_range_one() {
  const std::string name = "run of P + 2^63 - 1 alone";
  std::printf("%s\n", name.c_str());
  const uint64_t p0 = 0x300000100ull;
  const uint64_t p = p0 + 10;
  const uint64_t far = p + kHalfRange - 1;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 3000, 6000);

  send(model, 0, p0, 10, 1000);
  send(model, 0, far, 4, 1300);
  model.advance_to(2000);
  check_value(model.open_gaps(0), 1, name + ": one gap up to the unit");
  uint64_t decided = last_beat(far, 4, 1300);
  model.advance_to(decided + 8000);

  std::vector<pfh::Record> expected;
  add_expected(expected, 0, p0, 0, 10, 1000);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p, kHalfRange - 1));
  add_expected(expected, 0, far, 0, 1, 1300);
  expect_records(model, expected, name + ": records");
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p, kHalfRange - 1},
        name + ": one request of 2^63 - 1 units");
  check(model.next_sequence(0) == p + kHalfRange, name + ": P at P0+10 + 2^63");
  check_copies(model, 0, 0, name);
}

// Packets from P + 2^63 hold no useful unit, with no gap open or with one open below the highest unit seen
void test_half_range_far(bool gap_open) {
  const std::string name = std::string("packets from P + 2^63, ") + (gap_open ? "gap open" : "no gap");
  std::printf("%s\n", name.c_str());
  const uint64_t p0 = 0x300000100ull;
  const uint64_t p = p0 + 10;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 3000, 6000);

  // Send the run, and with a gap open the run behind it
  send(model, 0, p0, 10, 1000);
  if (gap_open) send(model, 0, p0 + 20, 10, 1300);
  send(model, 0, p + kHalfRange, 5, 1600);
  send(model, 0, p + kHalfRange + 5, 5, 1900);
  model.advance_to(2200);
  check_value(model.open_gaps(0), gap_open ? 1 : 0, name + ": gaps after the far packets");
  check(model.next_sequence(0) == p, name + ": P stays at P0+10");
  check_copies(model, 2, 0, name + ": far packets");

  std::vector<pfh::Record> expected;
  add_expected(expected, 0, p0, 0, 10, 1000);
  if (!gap_open) {
    // Carry on in order from P
    send(model, 0, p, 5, 2400);
    model.advance_to(2400 + 8000);
    add_expected(expected, 0, p, 0, 5, 2400);
    expect_records(model, expected, name + ": records");
    check(model.requests(0).empty(), name + ": no request");
    check(model.next_sequence(0) == p + 5, name + ": P at P0+15");
    check_copies(model, 2, 0, name + ": at the end");
    return;
  }

  // Store the part of a packet across P + 2^63 that lies before it, although its units all follow P0+29
  const uint64_t across = p + kHalfRange - 3;
  send(model, 0, across, 5, 2400);
  model.advance_to(2800);
  check_value(model.open_gaps(0), 2, name + ": a second gap up to the run across P + 2^63");
  model.advance_to(last_beat(across, 5, 2400) + 10000);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p, 10));
  add_expected(expected, 0, p0 + 20, 0, 10, 1300);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p0 + 30, across - (p0 + 30)));
  add_expected(expected, 0, across, 0, 3, 2400);
  expect_records(model, expected, name + ": records");
  check(model.requests(0).size() == 2 && model.requests(0).front() == pfh::Request{0, 0, p, 10} &&
            model.requests(0).back() == pfh::Request{0, 0, p0 + 30, across - (p0 + 30)},
        name + ": requests of both gaps");
  check(model.next_sequence(0) == p + kHalfRange, name + ": P at P0+10 + 2^63");
  check_copies(model, 2, 0, name + ": at the end");
}

// A fill moves P on before the other line's copy of a packet across P + 2^63, which then gives two more units
void test_half_range_moved() {
  const std::string name = "run up to P + 2^63 after P moved";
  std::printf("%s\n", name.c_str());
  const uint64_t p0 = 0x300000100ull;
  const uint64_t far = p0 + 8 + kHalfRange;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 3000, 6000);

  send(model, 0, p0, 10, 1000);
  send(model, 0, far, 5, 1300);
  send(model, 1, p0 + 8, 4, 1600);
  send(model, 1, far, 5, 1900);
  model.advance_to(2300);
  check_value(model.open_gaps(0), 1, name + ": one gap from P0+12");
  check(model.next_sequence(0) == p0 + 12, name + ": P at P0+12");
  check_copies(model, 0, 0, name + ": before the deadlines");

  uint64_t decided = last_beat(far, 5, 1300);
  model.advance_to(decided + 8000);
  std::vector<pfh::Record> expected;
  add_expected(expected, 0, p0, 0, 10, 1000);
  add_expected(expected, 1, p0 + 8, 2, 2, 1600);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p0 + 12, far - (p0 + 12)));
  add_expected(expected, 0, far, 0, 2, 1300);
  add_expected(expected, 1, far, 2, 2, 1900);
  expect_records(model, expected, name + ": records");
  check(model.next_sequence(0) == far + 4, name + ": P at F+4");
  check_copies(model, 0, 0, name + ": at the end");
}

// Under publish-through P passes the published gap, whose start then lies 2^63 units behind P
void test_half_range_publish() {
  const std::string name = "published gap 2^63 behind P";
  std::printf("%s\n", name.c_str());
  const uint64_t p0 = 0x300000100ull;
  const uint64_t p = p0 + 10;
  const uint64_t far = p + kHalfRange - 2;
  pfh::Model model(pfh::Build::small());
  configure(model, PFH_FEED_CTRL_PUBLISH, 3000, 6000);

  // Publish the gap at its hold deadline and drain F and F+1
  send(model, 0, p0, 10, 1000);
  send(model, 0, far, 5, 1300);
  uint64_t decided = last_beat(far, 5, 1300);
  model.advance_to(decided + 4000);
  check(model.next_sequence(0) == far + 2, name + ": P at F+2");

  // Fill the gap's head out of order, then give F+2 to F+4 from a copy after the abandon deadline
  uint64_t fill = decided + 4200;
  send(model, 1, p, 5, fill);
  model.advance_to(decided + 7000);
  uint64_t again = decided + 7200;
  send(model, 1, far, 5, again);
  model.advance_to(again + 1000);

  std::vector<pfh::Record> expected;
  add_expected(expected, 0, p0, 0, 10, 1000);
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, p, far - p));
  add_expected(expected, 0, far, 0, 2, 1300);
  for (unsigned i = 0; i < 5; ++i) expected.push_back(expected_message(1, p + i, i, fill, PFH_FLAG_OUT_OF_ORDER));
  expected.push_back(expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, p + 5, far - (p + 5)));
  add_expected(expected, 1, far, 2, 3, again);
  expect_records(model, expected, name + ": records");
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p, far - p},
        name + ": one request for the gap");
  check(model.next_sequence(0) == far + 5, name + ": P at F+5");
  check_copies(model, 0, 0, name);
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 2, name + ": gap records counted");
}

// While the fill of the gap from P0+10 is in flight, a packet from P0+10 + 2^63 precedes the gap's start and is
// a duplicate, although it lies less than 2^63 units past the fill's end
void test_half_range_inflight() {
  const std::string name = "packet from the filled gap's start + 2^63";
  std::printf("%s\n", name.c_str());
  const uint64_t p0 = 0x300000100ull;
  const uint64_t p = p0 + 10;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 3000, 6000);

  send(model, 0, p0, 10, 1000);
  send(model, 0, p0 + 20, 10, 1300);

  // Hold the fill's last beat back 2,000 cycles
  std::vector<uint8_t> bytes = frame(payload(p, messages(p, 10)));
  std::vector<uint64_t> cycles = beats(bytes.size(), 1600);
  cycles.back() += 2000;
  model.line_frame(1, bytes, cycles, false, 0x1000 + 1600);
  send(model, 0, p + kHalfRange, 5, 1900);
  model.advance_to(2400);
  check_copies(model, 1, 0, name + ": far packet with the fill in flight");
  check_value(model.open_gaps(0), 0, name + ": no gap opened for the far packet");

  model.advance_to(cycles.back() + 8000);
  std::vector<pfh::Record> expected;
  add_expected(expected, 0, p0, 0, 10, 1000);
  add_expected(expected, 1, p, 0, 10, 1600);
  add_expected(expected, 0, p0 + 20, 0, 10, 1300);
  expect_records(model, expected, name + ": records");
  check(model.requests(0).empty(), name + ": no request");
  check(model.next_sequence(0) == p0 + 30, name + ": P at P0+30");
  check_copies(model, 1, 0, name + ": at the end");
}

// A copy of a pending session whose units are held or lie 2^63 or more past its first unit is a duplicate
void test_half_range_pending() {
  const std::string name = "pending session units from its start + 2^63";
  std::printf("%s\n", name.c_str());
  const uint64_t far = 500 + kHalfRange - 2;
  Options options;
  options.session = true;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 5000, 20000, options);
  pfh::Model reference(pfh::Build::small());
  configure(reference, 0, 5000, 20000, options);

  // Leave a gap at 101, start session 2 at 500 and store a packet across 500 + 2^63
  for (pfh::Model* copy : {&model, &reference}) {
    send(*copy, 0, 100, 1, 1000, false, 1);
    send(*copy, 0, 102, 1, 1100, false, 1);
    send(*copy, 0, 500, 2, 1200, false, 2);
    send(*copy, 0, far, 2, 1400, false, 2);
  }
  send(model, 1, far + 1, 4, 1600, false, 2);
  model.advance_to(2500);
  reference.advance_to(2500);
  check(model.session(0) == 1, name + ": change still pending behind the gap at 101");
  check_value(model.source_counters(1)[PFH_CNT_DUPLICATES], 1, name + ": copy from 500 + 2^63 - 1 a duplicate");
  check_value(model.read_reg(PFH_REG_HELD(0)), reference.read_reg(PFH_REG_HELD(0)), name + ": the copy takes no block");
}

// Gaps across a 2^32 boundary

struct Piece {
  uint64_t offset;
  unsigned count;
};

// Pieces of the gap from P0+10 to P0+39, in the order they are sent
const std::vector<Piece> kBoundaryPieces = {{12, 2}, {20, 4}, {14, 4}, {30, 10}, {10, 2}, {18, 2}, {24, 6}};

// A 32-bit format carries only the low word on the wire
uint64_t wire_sequence(uint64_t unit, bool narrow) { return narrow ? (unit & 0xFFFFFFFFull) : unit; }

// Gaps open between P0+10 and P0+40 with the given offsets received
unsigned missing_runs(const std::set<uint64_t>& received) {
  unsigned runs = 0;
  for (uint64_t offset = 10; offset < 40; ++offset)
    if (!received.count(offset) && (offset == 10 || received.count(offset - 1))) ++runs;
  return runs;
}

// P as an offset from P0 once every received piece has drained
uint64_t lowest_missing(const std::set<uint64_t>& received) {
  uint64_t offset = 10;
  while (offset < 40 && received.count(offset)) ++offset;
  return offset < 40 ? offset : 50;
}

void check_next_seq_register(pfh::Model& model, uint64_t expected, const std::string& name) {
  uint64_t low = model.read_reg(PFH_REG_NEXT_SEQ_LO(0));
  uint64_t high = model.read_reg(PFH_REG_NEXT_SEQ_HI(0));
  check((high << 32 | low) == expected, name,
        "expected " + std::to_string(expected) + ", got " + std::to_string(high << 32 | low));
}

// Line 0 loses P0+10 to P0+39, and the gap is filled in pieces from line 1 or the recovery input
void run_boundary_fill(bool narrow, bool recovered, uint32_t hold, bool copy_held = false) {
  const uint64_t p0 = narrow ? (1ull << 32) - 16 : 7 * (1ull << 32) - 16;
  std::string name = std::string("boundary gap ") + (narrow ? "32-bit" : "64-bit") +
                     (recovered ? " requested and recovered" : " filled from line 1") +
                     (copy_held ? " with a copy of held units" : "");
  std::printf("%s\n", name.c_str());
  pfh::Model model(pfh::Build::small());
  Options options;
  options.narrow_sequence = narrow;
  configure(model, 0, hold, 100000, options);

  // Send both ends of the gap on line 0
  send(model, 0, wire_sequence(p0, narrow), 10, 1000);
  send(model, 0, wire_sequence(p0 + 40, narrow), 10, 1300);
  uint64_t decided = beats(frame(payload(p0 + 40, messages(p0 + 40, 10))).size(), 1300).back();
  model.advance_to(1600);
  check_value(model.open_gaps(0), 1, name + ": one gap open");
  check(model.next_sequence(0) == p0 + 10, name + ": P at the gap");

  // Let the hold deadline pass when the gap is to be requested first
  uint64_t start = 2000;
  if (recovered) {
    model.advance_to(decided + hold - pfh::kRaceGuard);
    check(model.requests(0).empty(), name + ": no request before HOLD");
    model.advance_to(decided + hold + pfh::kRaceGuard);
    check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p0 + 10, 30},
          name + ": request for the whole gap");
    start = decided + hold + 500;
  }

  // Send the pieces and follow the gaps and P after each
  std::set<uint64_t> received;
  std::vector<uint64_t> piece_start;
  for (const Piece& piece : kBoundaryPieces) {
    uint64_t wire = wire_sequence(p0 + piece.offset, narrow);
    if (recovered)
      recover(model, wire, piece.count, start);
    else
      send(model, 1, wire, piece.count, start);
    piece_start.push_back(start);
    for (unsigned i = 0; i < piece.count; ++i) received.insert(piece.offset + i);

    // Repeat the held units just past the boundary on line 0
    if (copy_held && piece.offset == 14) send(model, 0, wire_sequence(p0 + 16, narrow), 2, start + 200);
    model.advance_to(start + 300);
    std::string step = name + ": after P0+" + std::to_string(piece.offset);
    check_value(model.open_gaps(0), missing_runs(received), step + " gaps open");
    check(model.next_sequence(0) == p0 + lowest_missing(received), step + " P",
          "got P0+" + std::to_string(model.next_sequence(0) - p0));
    start += 400;
  }
  model.advance_to(start + 2000);

  // Build the records unit by unit from the piece that holds each
  unsigned source = recovered ? PFH_SOURCE_RECOVERY : 1;
  unsigned flags = recovered ? PFH_FLAG_RECOVERED : 0;
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + i, i, 1000));
  for (uint64_t offset = 10; offset < 40; ++offset) {
    for (size_t k = 0; k < kBoundaryPieces.size(); ++k) {
      const Piece& piece = kBoundaryPieces[k];
      if (offset >= piece.offset && offset < piece.offset + piece.count)
        expected.push_back(expected_message(source, p0 + offset, unsigned(offset - piece.offset),
                                            piece_start[k], flags));
    }
  }
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + 40 + i, i, 1300));
  expect_records(model, expected, name + ": records once each in order");

  check_value(model.requests(0).size(), recovered ? 1 : 0, name + ": requests");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, name + ": no gap record");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], copy_held ? 1 : 0, name + ": duplicates");
  check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], copy_held ? 1 : 0, name + ": duplicates of line 0");
  check_value(model.feed_counters(0)[PFH_CNT_RECOVERED], recovered ? 7 : 0, name + ": recovered counted");
  check(model.next_sequence(0) == p0 + 50, name + ": P past the gap");
  check_next_seq_register(model, p0 + 50, name + ": NEXT_SEQ register");
  check(model.direct_mode(0) && model.held_blocks(0) == 0, name + ": back to direct mode with nothing held");
  check(model.warnings().empty(), name + ": no timing warning");
}

void test_boundary_fill() {
  run_boundary_fill(false, false, 100000);
  run_boundary_fill(true, false, 100000);
  run_boundary_fill(false, true, 1000);
  run_boundary_fill(true, true, 1000);
  run_boundary_fill(false, false, 100000, true);
}

// The gap across the boundary reaches its abandon deadline unanswered
void run_boundary_abandon(uint32_t policy, bool narrow) {
  const uint64_t p0 = narrow ? (1ull << 32) - 16 : 7 * (1ull << 32) - 16;
  bool publish = policy & PFH_FEED_CTRL_PUBLISH;
  std::string name = std::string("boundary gap ") + (narrow ? "32-bit" : "64-bit") + " abandoned under " +
                     (publish ? "publish-through" : "stall");
  std::printf("%s\n", name.c_str());
  pfh::Model model(pfh::Build::small());
  Options options;
  options.narrow_sequence = narrow;
  configure(model, policy, 1000, 3000, options);

  send(model, 0, wire_sequence(p0, narrow), 10, 1000);
  send(model, 0, wire_sequence(p0 + 40, narrow), 10, 1300);
  uint64_t decided = beats(frame(payload(p0 + 40, messages(p0 + 40, 10))).size(), 1300).back();
  model.advance_to(decided + 1000 + pfh::kRaceGuard);
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, p0 + 10, 30},
        name + ": request for the whole gap");

  // Give the gap up at its abandon deadline
  model.advance_to(decided + 3000 + pfh::kRaceGuard);
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + i, i, 1000));
  if (publish) {
    expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, p0 + 10, 30));
    for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + 40 + i, i, 1300));
    expected.push_back(expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, p0 + 10, 30));
  } else {
    expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, p0 + 10, 30));
    for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, p0 + 40 + i, i, 1300));
  }
  expect_records(model, expected, name + ": records");
  check(model.next_sequence(0) == p0 + 50, name + ": P past the gap");
  check_next_seq_register(model, p0 + 50, name + ": NEXT_SEQ register");
  check(model.direct_mode(0) && model.open_gaps(0) == 0, name + ": back to direct mode");

  // Send late pieces from both sides of the boundary and a copy of emitted units
  uint64_t start = decided + 3000 + 500;
  send(model, 1, wire_sequence(p0 + 12, narrow), 2, start);
  send(model, 1, wire_sequence(p0 + 30, narrow), 2, start + 400);
  send(model, 1, wire_sequence(p0 + 44, narrow), 2, start + 800);
  model.advance_to(start + 2000);
  expect_records(model, {}, name + ": no record from the copies");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 2, name + ": abandoned pieces late");
  check_value(model.source_counters(1)[PFH_CNT_LATE], 2, name + ": late on line 1");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 1, name + ": emitted copy duplicate");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], publish ? 2 : 1, name + ": gap records counted");
  check_value(model.requests(0).size(), 1, name + ": one request");
  check(model.next_sequence(0) == p0 + 50, name + ": P unchanged by the copies");
  check(model.warnings().empty(), name + ": no timing warning");
}

void test_boundary_abandon() {
  run_boundary_abandon(0, false);
  run_boundary_abandon(0, true);
  run_boundary_abandon(PFH_FEED_CTRL_PUBLISH, false);
  run_boundary_abandon(PFH_FEED_CTRL_PUBLISH, true);
}

// Seventeenth gap

void test_gap_table() {
  std::printf("gap table full\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  for (unsigned k = 0; k <= 17; ++k) send(model, 0, 100 + 2 * k, 1, 1000 + 100 * k);
  model.advance_to(4000);
  expect_records(model,
                 {expected_message(0, 100, 0, 1000),
                  expected_inserted(PFH_KIND_GAP, PFH_CAUSE_TABLE_FULL, 101, 1),
                  expected_message(0, 102, 0, 1100)},
                 "oldest gap declared by the 17th");
  check_value(model.open_gaps(0), 16, "16 gaps stay open");
  check_value(model.next_sequence(0), 103, "P at the next gap");
  check_value(model.held_blocks(0), 16, "16 packets held");
  check_value(model.read_reg(PFH_REG_STORE_FREE), 512 - 16, "STORE_FREE register");
  check_value(model.read_reg(PFH_REG_HELD(0)), 16, "HELD register");
  check_value(model.read_reg(PFH_REG_STATE(0)), 16 << 8, "STATE held with 16 gaps");
  check_value(model.read_reg(PFH_REG_NEXT_SEQ_LO(0)), 103, "NEXT_SEQ low word");
  check_value(model.read_reg(PFH_REG_FEED_CNT_LO(0, PFH_CNT_GAPS)), 1, "gap counter register");
}

// Store quota

void test_quota() {
  std::printf("store quota\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.quota = 4;
  options.high_water = 2;
  configure(model, 0, 1000, 3000, options);
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  send(model, 0, 103, 1, 1200);
  model.advance_to(1290);
  expect_records(model, {expected_message(0, 100, 0, 1000)},
                 "exactly HIGH_WATER blocks free declares nothing");
  send(model, 0, 104, 1, 1300);
  model.advance_to(1500);
  expect_records(model,
                 {expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 101, 1),
                  expected_message(0, 102, 0, 1100), expected_message(0, 103, 0, 1200),
                  expected_message(0, 104, 0, 1300)},
                 "high water declares the gap");
  // Under the stall policy the declared gap is given up, so it is neither requested nor abandoned again
  model.advance_to(1107 + 3000 + pfh::kRaceGuard);
  check(model.requests(0).empty(), "declared gap given up, no request");
  expect_records(model, {}, "declared gap gives no further record");
  check_value(model.held_blocks(0), 0, "nothing held");

  // A packet larger than the quota is dropped and its units stay missing
  pfh::Model small_quota(pfh::Build::small());
  options.quota = 1;
  options.high_water = 0;
  configure(small_quota, 0, 100000, 200000, options);
  send(small_quota, 0, 100, 1, 1000);
  send(small_quota, 0, 102, 10, 1100);
  send(small_quota, 1, 101, 1, 1300);
  send(small_quota, 1, 102, 10, 1500);
  small_quota.advance_to(2000);
  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000),
                                       expected_message(1, 101, 0, 1300)};
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(1, 102 + i, i, 1500));
  expect_records(small_quota, expected, "dropped packet refilled by the other line");
  check_value(small_quota.feed_counters(0)[PFH_CNT_DROPPED], 1, "feed dropped for store room");
  check_value(small_quota.feed_counters(0)[PFH_CNT_GAPS], 0, "dropped packet opened no gap");
}

// A copy of units that a quota declaration gave up is late, and the gap sends no request
void test_quota_late_copy() {
  std::printf("copy of units given up for the quota\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.quota = 4;
  options.high_water = 2;
  configure(model, 0, 1000, 3000, options);
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  send(model, 0, 103, 1, 1200);
  send(model, 0, 104, 1, 1300);
  send(model, 1, 101, 1, 1500);
  send(model, 1, 105, 1, 1700);
  model.advance_to(6000);
  expect_records(model,
                 {expected_message(0, 100, 0, 1000), expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 101, 1),
                  expected_message(0, 102, 0, 1100), expected_message(0, 103, 0, 1200),
                  expected_message(0, 104, 0, 1300), expected_message(1, 105, 0, 1700)},
                 "gap given up at the crossing, later units emitted");
  check(model.requests(0).empty(), "gap given up before its hold deadline sends no request");
  check_value(model.source_counters(1)[PFH_CNT_LATE], 1, "line 1 counts its copy as late");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, "feed counts the copy as late");
}

// A gap that a quota declaration publishes is requested at its own hold deadline
void test_quota_publish_request() {
  std::printf("store quota under publish-through\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.quota = 4;
  options.high_water = 2;
  configure(model, PFH_FEED_CTRL_PUBLISH, 1000, 5000, options);
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  send(model, 0, 103, 1, 1200);
  send(model, 0, 104, 1, 1300);
  const uint64_t opened = 1100 + 7;  // last beat of the frame beyond the gap
  model.advance_to(1500);
  expect_records(model,
                 {expected_message(0, 100, 0, 1000),
                  expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 101, 1),
                  expected_message(0, 102, 0, 1100), expected_message(0, 103, 0, 1200),
                  expected_message(0, 104, 0, 1300)},
                 "quota publishes the gap and drains");
  check(model.requests(0).empty(), "no request at the quota declaration");

  // Step to the hold deadline one cycle at a time
  uint64_t requested = 0;
  for (uint64_t cycle = 1501; cycle <= opened + 1000 + pfh::kRaceGuard && !requested; ++cycle) {
    model.advance_to(cycle);
    if (!model.requests(0).empty()) requested = cycle;
  }
  check_value(static_cast<long long>(requested), static_cast<long long>(opened + 1000),
              "request of the quota gap at its hold deadline");
  check(model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, 101, 1},
        "request for 101");
  expect_records(model, {}, "no second gap record at the hold deadline");

  // The recovered copy leaves out of order and the abandon deadline finds nothing
  recover(model, 101, 1, 2500);
  model.advance_to(opened + 5000 + pfh::kRaceGuard);
  expect_records(model,
                 {expected_message(PFH_SOURCE_RECOVERY, 101, 0, 2500,
                                   PFH_FLAG_RECOVERED | PFH_FLAG_OUT_OF_ORDER)},
                 "recovered copy out of order, no abandoned-gap record");
  check(model.warnings().empty(), "quota request: no timing warning");
}

// Session change

void test_session() {
  std::printf("session change\n");
  Options options;
  options.session = true;

  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1000, 5000, options);
  send(model, 0, 100, 1, 1000, false, 1);
  send(model, 0, 500, 1, 2000, false, 2);
  send(model, 1, 101, 1, 3000, false, 1);
  model.advance_to(4000);
  pfh::Record session = expected_inserted(PFH_KIND_SESSION, PFH_CAUSE_SESSION, 500, 1);
  session.set_body_word(0, 1);
  session.set_body_word(1, 2);
  expect_records(model,
                 {expected_message(0, 100, 0, 1000), session, expected_message(0, 500, 0, 2000)},
                 "immediate session change");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, "closed session packet is late");
  check_value(model.session(0), 2, "new session current");

  // Old session still missing a unit when the new one starts
  pfh::Model held(pfh::Build::small());
  configure(held, 0, 1000, 5000, options);
  send(held, 0, 100, 1, 1000, false, 1);
  send(held, 0, 102, 1, 2000, false, 1);
  send(held, 0, 500, 1, 3200, false, 2);
  held.advance_to(3207 + 1000 - pfh::kRaceGuard);
  expect_records(held, {expected_message(0, 100, 0, 1000)}, "new session waits behind the gap");
  held.advance_to(3207 + 1000 + pfh::kRaceGuard);
  expect_records(held,
                 {expected_inserted(PFH_KIND_GAP, PFH_CAUSE_SESSION, 101, 1),
                  expected_message(0, 102, 0, 2000), session, expected_message(0, 500, 0, 3200)},
                 "session change at the end of HOLD");
  check_value(held.requests(0).size(), 1, "old gap was requested first");

  // New session data reaching the high-water mark
  pfh::Model full(pfh::Build::small());
  options.quota = 4;
  options.high_water = 2;
  configure(full, 0, 100000, 200000, options);
  send(full, 0, 100, 1, 1000, false, 1);
  send(full, 0, 102, 1, 1100, false, 1);
  send(full, 0, 500, 1, 1300, false, 2);
  send(full, 0, 501, 1, 1400, false, 2);
  full.advance_to(2000);
  expect_records(full,
                 {expected_message(0, 100, 0, 1000),
                  expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 101, 1),
                  expected_message(0, 102, 0, 1100), session,
                  expected_message(0, 500, 0, 1300), expected_message(0, 501, 0, 1400)},
                 "high water ends the old session");
}

// Bank swap between packets

void test_bank_swap() {
  std::printf("bank swap\n");
  using Uw = pfh::MicrowordBuilder;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  check_value(model.read_reg(PFH_REG_BANK_ACTIVE), 1, "configured bank active");

  Uw program = Uw().bytes(0, 0, 2, 4).end().action(9);
  for (unsigned w = 0; w < 4; ++w) model.write_reg(PFH_REG_UC(0, 0, w), program.word().word[w]);
  model.write_reg(PFH_REG_JT(0, 0x41), PFH_JT_ENTRY(0));
  check_value(model.write_reg(PFH_REG_BANK_SWAP, 1), PFH_RESP_OKAY, "swap to bank 0");

  send(model, 0, 100, 1, 1000);
  model.advance_to(1006);
  check_value(model.write_reg(PFH_REG_BANK_SWAP, 1), PFH_RESP_OKAY, "swap while the packet runs");
  check_value(model.read_reg(PFH_REG_BANK_BUSY), 1, "old bank busy");
  check_value(model.write_reg(PFH_REG_UC(0, 0, 3), 0), PFH_RESP_SLVERR, "write to busy bank refused");
  check_value(model.write_reg(PFH_REG_BANK_SWAP, 1), PFH_RESP_SLVERR, "swap with busy shadow refused");

  // The last beat is at 1007 and its message completes some time after it
  model.advance_to(1020);
  check(!model.reg_predictable(PFH_REG_BANK_BUSY), "BANK_BUSY unknown while the last message may run");
  check(!model.write_predictable(PFH_REG_UC(0, 1, 3), 0), "write to the old bank unknown after the last beat");
  check(!model.write_predictable(PFH_REG_BANK_SWAP, 1), "swap unknown after the last beat");
  check(model.write_predictable(PFH_REG_STEP_LIMIT, 64), "other writes stay predictable");
  check_value(model.write_reg_seen(PFH_REG_UC(0, 1, 3), 0, PFH_RESP_SLVERR), PFH_RESP_SLVERR,
              "refusal inside the window taken from the block");
  check_value(model.write_reg_seen(PFH_REG_BANK_SWAP, 1, PFH_RESP_SLVERR), PFH_RESP_SLVERR,
              "refused swap inside the window changes nothing");
  check_value(model.read_reg(PFH_REG_BANK_ACTIVE), 1, "bank 1 still active");
  model.advance_to(1007 + pfh::kRaceGuard);
  check(model.reg_predictable(PFH_REG_BANK_BUSY), "BANK_BUSY known again after the window");
  model.advance_to(2000);
  check_value(model.read_reg(PFH_REG_BANK_BUSY), 0, "old bank free after the packet");
  pfh::Record record = expected_message(0, 100, 0, 1000);
  record.set_action(9);
  expect_records(model, {record}, "packet keeps the bank it started with");
  send(model, 0, 101, 1, 3000);
  model.advance_to(4000);
  expect_records(model, {expected_message(0, 101, 0, 3000)}, "next packet uses the new bank");

  // With record departures, the old bank is unknown until the packet's record has left
  pfh::Model followed(pfh::Build::small());
  followed.follow_record_output();
  configure(followed, 0, 100000, 200000);
  for (unsigned w = 0; w < 4; ++w) followed.write_reg(PFH_REG_UC(0, 0, w), program.word().word[w]);
  followed.write_reg(PFH_REG_JT(0, 0x41), PFH_JT_ENTRY(0));
  followed.write_reg(PFH_REG_BANK_SWAP, 1);
  send(followed, 0, 100, 1, 1000);
  followed.advance_to(1006);
  check_value(followed.write_reg(PFH_REG_BANK_SWAP, 1), PFH_RESP_OKAY, "followed: swap while the packet runs");
  check_value(followed.read_reg(PFH_REG_BANK_BUSY), 1, "followed: old bank busy before the last byte");
  followed.advance_to(1007 + 10 * pfh::kRaceGuard);
  check(!followed.reg_predictable(PFH_REG_BANK_BUSY), "followed: old bank unknown until its record leaves");
  check(!followed.write_predictable(PFH_REG_UC(0, 1, 3), 0), "followed: write to the old bank unknown");
  followed.record_left(0);
  check(followed.reg_predictable(PFH_REG_BANK_BUSY), "followed: BANK_BUSY known once the record has left");
  check_value(followed.read_reg(PFH_REG_BANK_BUSY), 0, "followed: old bank free once the record has left");
  check_value(followed.write_reg(PFH_REG_UC(0, 1, 3), 0), PFH_RESP_OKAY, "followed: write to the freed bank");

  // A trimmed range frees its bank after the last byte of its own last message
  pfh::Model trimmed(pfh::Build::small());
  configure(trimmed, 0, 100000, 200000);
  for (unsigned w = 0; w < 4; ++w) trimmed.write_reg(PFH_REG_UC(0, 0, w), program.word().word[w]);
  trimmed.write_reg(PFH_REG_JT(0, 0x41), PFH_JT_ENTRY(0));
  trimmed.write_reg(PFH_REG_BANK_SWAP, 1);
  send(trimmed, 0, 100, 1, 1000);
  send(trimmed, 0, 120, 10, 1100);
  send(trimmed, 1, 101, 41, 1300);
  trimmed.advance_to(1310);
  check_value(trimmed.write_reg(PFH_REG_BANK_SWAP, 1), PFH_RESP_OKAY, "trimmed: swap after the fill is emitted");

  // The fill's run ends at unit 119, message 18, whose last byte is in the beat of cycle 1320
  trimmed.advance_to(1319);
  check(trimmed.write_predictable(PFH_REG_UC(0, 1, 3), 0), "trimmed: old bank known before the range's last byte");
  check_value(trimmed.write_reg(PFH_REG_UC(0, 1, 3), 0), PFH_RESP_SLVERR,
              "trimmed: write to the old bank refused before the range's last byte");
  trimmed.advance_to(1325);
  check(!trimmed.write_predictable(PFH_REG_UC(0, 1, 3), 0),
        "trimmed: old bank unknown after the range's last byte, before the packet's last beat");
}

// Two skewed lines with independent loss

void test_skew() {
  std::printf("skewed lines with loss\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 2000, 8000);
  uint32_t random = 12345;
  auto next_random = [&random]() {
    random = random * 1103515245u + 12345u;
    return (random >> 16) & 0x7FFFu;
  };
  uint64_t sequence = 1000;
  uint64_t total = 0;
  unsigned lost = 0;
  for (unsigned k = 0; k < 2000; ++k) {
    unsigned count = 1 + next_random() % 3;
    unsigned roll = next_random() % 100;
    bool lose_a = k > 0 && roll < 2;
    bool lose_b = roll >= 2 && roll < 4;
    uint64_t start = 1000 + 150 * uint64_t(k);
    if (!lose_a) send(model, 0, sequence, count, start);
    if (!lose_b) send(model, 1, sequence, count, start + 300);
    lost += lose_a || lose_b;
    sequence += count;
    total += count;
    model.advance_to(start);
  }
  model.advance_to(1000 + 150 * 2000 + 20000);

  std::deque<pfh::Record>& got = model.records(0);
  bool in_order = got.size() == total;
  for (size_t i = 0; in_order && i < got.size(); ++i) {
    in_order = got[i].kind() == PFH_KIND_MESSAGE && got[i].sequence() == 1000 + i;
  }
  check(in_order, "every unit once and in order", std::to_string(got.size()) + " records for " +
                                                      std::to_string(total) + " units");
  check(lost > 40, "loss was exercised", std::to_string(lost) + " packets lost on one line");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "no gap record");
  check(model.requests(0).empty(), "no recovery request");
  check_value(model.store_free(), 512, "store empty at the end");
  check(model.warnings().empty(), "no decision inside the timing tolerance",
        model.warnings().empty() ? "" : model.warnings().front());
  got.clear();
}


// Reset in mid-traffic

void test_reset() {
  std::printf("reset\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  send(model, 0, 100, 1, 500);
  send(model, 1, 200, 1, 980);
  model.advance_to(983);
  check_value(model.source_counters(1)[PFH_CNT_PACKETS], 1, "packet admitted before reset");
  model.reset();
  std::vector<uint8_t> cut = frame(payload(101, messages(101, 1)));
  model.line_frame(0, cut, beats(cut.size(), 980), false, 0);
  model.advance_to(2000);
  check_value(model.records(0).size(), 1, "only the record released before reset");
  model.records(0).clear();
  check_value(model.source_counters(1)[PFH_CNT_PACKETS], 0, "counters cleared");
  check_value(model.source_counters(0)[PFH_CNT_MALFORMED] + model.source_counters(0)[PFH_CNT_DROPPED], 1,
              "frame cut by reset is counted once");
  check_value(model.source_counters(0)[PFH_CNT_PACKETS], 0, "frame cut by reset is no packet");
  check_value(model.feed_counters(0)[PFH_CNT_PACKETS], 0, "frame cut by reset is never decided");
  check_value(model.read_reg(PFH_REG_FEED_CTRL(0)), 0, "feed disabled by reset");
  check_value(model.read_reg(PFH_REG_BANK_ACTIVE), 0, "bank 0 active after reset");
  check(model.reg_predictable(PFH_REG_HOLD(0)) && model.read_reg(PFH_REG_HOLD(0)) == 0, "HOLD reads zero after reset");
  check(model.engine().jump(0, 1, 0x41) == PFH_JT_ENTRY(0), "jump table kept through reset");

  // Hand over a recovered packet continued across a second reset
  model.reset();
  uint64_t restart = model.now() + 1;
  size_t warnings = model.warnings().size();
  std::vector<uint8_t> continued = payload(300, messages(300, 1));
  model.recovered_packet(0, continued, beats(continued.size() + 8, restart - 2), false, 0x1000 + restart - 2);
  check_value(model.warnings().size(), warnings + 1, "recovered packet continued across reset warns");
  check_value(model.source_counters(PFH_SRC_RECOVERY)[PFH_CNT_MALFORMED] +
                  model.source_counters(PFH_SRC_RECOVERY)[PFH_CNT_PACKETS],
              0, "recovered packet continued across reset is not counted");

  // Restart recovery with a prefix beat in the first cycle after reset
  configure(model, 0, 100000, 200000);
  recover(model, 400, 2, restart);
  send(model, 0, 402, 1, 2100);
  model.advance_to(3000);
  expect_records(model,
                 {expected_message(PFH_SOURCE_RECOVERY, 400, 0, restart, PFH_FLAG_RECOVERED),
                  expected_message(PFH_SOURCE_RECOVERY, 401, 1, restart, PFH_FLAG_RECOVERED),
                  expected_message(0, 402, 0, 2100)},
                 "recovered packet restarted after reset sets P");
  check_value(model.source_counters(PFH_SRC_RECOVERY)[PFH_CNT_PACKETS], 1, "restarted recovered packet is a packet");
  check_value(model.source_counters(PFH_SRC_RECOVERY)[PFH_CNT_MALFORMED], 0, "restarted recovered packet is well formed");
  check_value(model.next_sequence(0), 403, "P restarts from the first packet seen");
  check_value(model.feed_counters(0)[PFH_CNT_PACKETS], 2, "feed counts restart at zero");
  check_value(model.feed_counters(0)[PFH_CNT_RECOVERED], 1, "restarted recovered packet counted as recovered");

  // A packet dropped by the disabled feed just before the enable is flagged
  warnings = model.warnings().size();
  model.write_reg(PFH_REG_FEED_CTRL(0), 0);
  model.advance_to(4000);
  send(model, 0, 403, 1, 4100);
  model.advance_to(4120);
  check_value(model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE | PFH_FEED_CTRL_FIRST_SEEN),
              PFH_RESP_OKAY, "enable after the flush");
  check_value(model.warnings().size(), warnings + 1, "enable close to a dropped packet warns");
}

// Remainders of frames cut by reset

void test_reset_remainder() {
  std::printf("remainder of a cut frame\n");
  pfh::Model model(pfh::Build::small());
  model.advance_to(999);
  model.reset();
  configure(model, 0, 100000, 200000);
  std::vector<uint8_t> head(32, 0x5A);
  std::vector<uint64_t> head_cycles = {996, 997, 998, 999};

  // Give line 1 a frame whose last two beats follow the reset
  std::vector<uint8_t> runt = head;
  runt.insert(runt.end(), 10, 0x08);
  std::vector<uint64_t> runt_cycles = head_cycles;
  runt_cycles.insert(runt_cycles.end(), {1200, 1201});
  model.line_frame(1, runt, runt_cycles, false, 0x1000 + 996);

  // Send a remainder that misses the match table, then one that is a whole frame
  std::vector<uint8_t> miss = frame(payload(600, messages(600, 1)), 0, false, kGroup + 1);
  model.line_headless_frame(0, miss, beats(miss.size(), 1300), false, 0x1000 + 1300);
  std::vector<uint8_t> whole = frame(payload(500, messages(500, 2)));
  model.line_headless_frame(0, whole, beats(whole.size(), 1400), false, 0x1000 + 1400);
  model.advance_to(2500);

  check_value(model.source_counters(1)[PFH_CNT_MALFORMED], 1, "runt remainder is malformed");
  check_value(model.source_counters(1)[PFH_CNT_PACKETS], 0, "runt remainder is no packet");
  check_value(model.source_counters(0)[PFH_CNT_DROPPED], 1, "remainder missing the table is dropped");
  check_value(model.source_counters(0)[PFH_CNT_MALFORMED], 0, "no remainder on line 0 is malformed");
  check_value(model.source_counters(0)[PFH_CNT_PACKETS], 1, "remainder passing the filter is a packet");
  expect_records(model, {expected_message(0, 500, 0, 1400), expected_message(0, 501, 1, 1400)},
                 "remainder packet stamped at its first beat after reset");
}

// One packet contributing several ranges

void test_ranges() {
  std::printf("several ranges\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  send(model, 0, 100, 1, 1000);
  send(model, 0, 103, 2, 1200);
  send(model, 1, 100, 7, 1400);
  model.advance_to(2000);
  expect_records(model,
                 {expected_message(0, 100, 0, 1000), expected_message(1, 101, 1, 1400),
                  expected_message(1, 102, 2, 1400), expected_message(0, 103, 0, 1200),
                  expected_message(0, 104, 1, 1200), expected_message(1, 105, 5, 1400),
                  expected_message(1, 106, 6, 1400)},
                 "gap fill, drain, then the rest at P");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 0, "partial packet is no duplicate");
  check(model.direct_mode(0), "direct mode after the ranges");
}

// Fills that split a gap

void test_split() {
  std::printf("split gaps\n");
  pfh::Model stall(pfh::Build::small());
  configure(stall, 0, 100000, 200000);
  send(stall, 0, 100, 1, 1000);
  send(stall, 0, 104, 1, 1200);
  recover(stall, 102, 1, 1400);
  stall.advance_to(1500);
  check_value(stall.open_gaps(0), 2, "middle fill splits the gap");
  send(stall, 1, 101, 1, 1600);
  stall.advance_to(1700);
  check_value(stall.next_sequence(0), 103, "P stops at the upper part");
  send(stall, 1, 103, 1, 1800);
  stall.advance_to(2000);
  expect_records(stall,
                 {expected_message(0, 100, 0, 1000), expected_message(1, 101, 0, 1600),
                  expected_message(PFH_SOURCE_RECOVERY, 102, 0, 1400, PFH_FLAG_RECOVERED),
                  expected_message(1, 103, 0, 1800), expected_message(0, 104, 0, 1200)},
                 "stall fills in order");

  pfh::Model publish(pfh::Build::small());
  configure(publish, PFH_FEED_CTRL_PUBLISH, 1000, 3000);
  send(publish, 0, 100, 1, 1000);
  send(publish, 0, 105, 1, 1200);
  publish.advance_to(1207 + 1000 + pfh::kRaceGuard);
  recover(publish, 102, 2, 2500);
  publish.advance_to(1207 + 3000 + pfh::kRaceGuard);
  pfh::Record lower = expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 101, 1);
  pfh::Record upper = expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 104, 1);
  unsigned flags = PFH_FLAG_RECOVERED | PFH_FLAG_OUT_OF_ORDER;
  pfh::Record second = expected_message(PFH_SOURCE_RECOVERY, 103, 1, 2500, flags);
  expect_records(publish,
                 {expected_message(0, 100, 0, 1000),
                  expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 4),
                  expected_message(0, 105, 0, 1200),
                  expected_message(PFH_SOURCE_RECOVERY, 102, 0, 2500, flags), second, lower, upper},
                 "publish-through abandons each part");
  check(publish.requests(0).size() == 1 && publish.requests(0).front() == pfh::Request{0, 0, 101, 4},
        "one request for the whole gap");
}

// Two feeds in the large build

void test_two_feeds() {
  std::printf("two feeds\n");
  using Uw = pfh::MicrowordBuilder;
  pfh::Model model(pfh::Build::large());
  check_value(model.read_reg(PFH_REG_BUILD), 8 | (4 << 4) | (4 << 8) | (256 << 16), "BUILD large");
  check_value(model.read_reg(PFH_REG_QUOTA(3)), 1023, "QUOTA equal share");
  for (unsigned feed = 0; feed < 2; ++feed) {
    model.write_reg(PFH_REG_MATCH_GROUP(feed), kGroup);
    model.write_reg(PFH_REG_MATCH_PORT(feed), kPort);
    model.write_reg(PFH_REG_MATCH_CTRL(feed), PFH_MATCH_CTRL_VALID | PFH_MATCH_CTRL_FEED(feed));
    model.write_reg(PFH_REG_HDR_SEQ(feed), PFH_HDR_FIELD(0, true, true, true));
    model.write_reg(PFH_REG_HDR_COUNT(feed), PFH_HDR_FIELD(8, false, true, true));
    model.write_reg(PFH_REG_FRAMING(feed), PFH_FRAMING(12, 0, PFH_LEN_1BYTE, false, 0));
    model.write_reg(PFH_REG_MSG(feed), PFH_MSG(2, 3));
    model.write_reg(PFH_REG_HOLD(feed), 100000);
    model.write_reg(PFH_REG_ABANDON(feed), 200000);
  }
  model.write_reg(PFH_REG_MATCH_PORT(1), kPort);
  model.write_reg(PFH_REG_MATCH_GROUP(0), kGroup + 1);
  check_value(model.read_reg(PFH_REG_MATCH_GROUP(0)), kGroup + 1, "staged group reads back");
  model.write_reg(PFH_REG_SLOT_CFG(3), 1);
  Uw program = Uw().bytes(0, 0, 2, 4).end().action(7);
  for (unsigned w = 0; w < 4; ++w) model.write_reg(PFH_REG_UC(3, 0, w), program.word().word[w]);
  model.write_reg(PFH_REG_JT(3, 0x41), PFH_JT_ENTRY(0));
  model.write_reg(PFH_REG_BANK_SWAP, 1u << 3);
  model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE | PFH_FEED_CTRL_FIRST_SEEN);
  model.write_reg(PFH_REG_FEED_CTRL(1), PFH_FEED_CTRL_ENABLE | PFH_FEED_CTRL_FIRST_SEEN);

  // Entry 0 still holds the committed group, so it wins over entry 1
  send(model, 5, 40, 2, 1000);
  send(model, 6, 41, 1, 1200);
  model.advance_to(2000);
  pfh::Record first = expected_message(5, 40, 0, 1000);
  first.set_slot(3);
  pfh::Record second = expected_message(5, 41, 1, 1000);
  second.set_slot(3);
  expect_records(model, {first, second}, "feed 0 gets the lowest matching entry");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "line 6 copy is a duplicate");
  check_value(model.records(1).size(), 0, "feed 1 gets nothing");

  // Commit the new group, the next frames go to feed 1
  model.write_reg(PFH_REG_MATCH_CTRL(0), PFH_MATCH_CTRL_VALID | PFH_MATCH_CTRL_FEED(0));
  send(model, 6, 7, 1, 3000);
  model.advance_to(4000);
  check_value(model.records(1).size(), 1, "feed 1 record after the commit");
  check(model.records(1).size() == 1 && model.records(1).front().feed() == 1 &&
            model.records(1).front().source() == 6,
        "record names feed 1 and line 6");

  // Recovered packet naming a feed outside the build
  std::vector<uint8_t> bytes = payload(8, messages(8, 1));
  model.recovered_packet(4, bytes, beats(bytes.size() + 8, 5000), false, 0);
  check_value(model.source_counters(PFH_SRC_RECOVERY)[PFH_CNT_MALFORMED], 1, "bad prefix is malformed");
}

// A store candidate holds up the feed until its last byte

void test_store_wait() {
  std::printf("store decision order\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  send(model, 0, 99, 1, 1000);
  send(model, 1, 102, 10, 2000, true);
  send(model, 0, 100, 2, 2001);
  model.advance_to(3000);
  expect_records(model,
                 {expected_message(0, 99, 0, 1000), expected_message(0, 100, 0, 2001),
                  expected_message(0, 101, 1, 2001)},
                 "errored packet ahead of P is dropped before the in-order one");
  check_value(model.next_sequence(0), 102, "errored packet left no trace");
  check_value(model.open_gaps(0), 0, "no gap left open");
  check_value(model.feed_counters(0)[PFH_CNT_ERRORS], 0, "no error record");
}

// Length field variants

void test_length_fields() {
  std::printf("length fields\n");
  struct Variant {
    const char* name;
    uint32_t framing;
    uint8_t first_byte;
  };
  const Variant variants[] = {
      {"fixed length", PFH_FRAMING(12, 0, PFH_LEN_FIXED, false, 6), 0x55},
      {"two-byte field plus 6", PFH_FRAMING(12, 4, PFH_LEN_2BYTE, true, 6), 0x55},
      {"one-byte field minus 2", PFH_FRAMING(12, 0, PFH_LEN_1BYTE, false, 0xFE), 8},
      {"four-byte field", PFH_FRAMING(12, 2, PFH_LEN_4BYTE, false, 0), 0},
  };
  for (const Variant& variant : variants) {
    pfh::Model model(pfh::Build::small());
    configure(model, 0, 100000, 200000);
    model.write_reg(PFH_REG_FEED_CTRL(0), 0);
    model.write_reg(PFH_REG_FRAMING(0), variant.framing);
    model.advance_to(1000);
    model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE | PFH_FEED_CTRL_FIRST_SEEN);
    auto list = messages(60, 2);
    for (auto& m : list) m[0] = variant.first_byte;
    if (variant.first_byte == 0) {
      for (auto& m : list) m[2] = 6;  // four-byte length field at message byte 2 reads 6
    }
    send_payload(model, 0, payload(60, list), 1000);
    model.advance_to(2000);
    std::vector<pfh::Record> expected = {expected_message(0, 60, 0, 1000),
                                         expected_message(0, 61, 1, 1000)};
    if (variant.first_byte == 0) {
      expected[0].set_body_word(0, 6);
      expected[1].set_body_word(0, 6);
    }
    expect_records(model, expected, variant.name);
  }
}

// Give-back discards what was queued behind the errored packet

void test_give_back() {
  std::printf("give-back\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  send(model, 0, 100, 5, 1000, true);
  send(model, 1, 105, 5, 1001);
  model.advance_to(1400);
  check_value(model.next_sequence(0), 103, "P back at the first unit given back");
  check(!model.direct_mode(0), "given-back units form a gap although nothing is held");
  check_value(model.open_gaps(0), 1, "one gap for the units given back");
  send(model, 1, 103, 7, 1500);
  model.advance_to(2000);
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 3; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  pfh::Record error = expected_error(0, PFH_CAUSE_FRAME_ERROR, 103, 1000, 100, 3);
  error.set_flags(PFH_FLAG_FRAME_ERROR);
  expected.push_back(error);
  for (unsigned i = 0; i < 7; ++i) expected.push_back(expected_message(1, 103 + i, i, 1500));
  expect_records(model, expected, "queued packet discarded without records");

  // A copy deferred behind a packet that ends well is a duplicate
  pfh::Model clean(pfh::Build::small());
  configure(clean, 0, 100000, 200000);
  send(clean, 0, 100, 5, 1000);
  send(clean, 1, 100, 5, 1003);
  clean.advance_to(2000);
  check_value(clean.records(0).size(), 5, "five records from line 0");
  check_value(clean.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "deferred copy ends as a duplicate");
}

// Give-back into a full gap table

void test_full_table_give_back() {
  std::printf("give-back into a full gap table\n");
  pfh::Model model(pfh::Build::small());
  configure(model, PFH_FEED_CTRL_PUBLISH, 1000, 20000);

  // Open and publish 14 single-unit gaps and the gap 129 to 131
  for (unsigned k = 0; k < 15; ++k) send(model, 0, 100 + 2 * k, 1, 1000 + 50 * k);
  send(model, 0, 132, 1, 1800);
  model.advance_to(3000);
  check_value(model.open_gaps(0), 15, "15 published gaps");
  check_value(model.requests(0).size(), 15, "one request per published gap");
  model.records(0).clear();

  // Split the wide gap into the 16th entry with a recovered unit that ends short
  std::vector<std::vector<uint8_t>> bad = messages(130, 1);
  bad[0][0] = 120;
  std::vector<uint8_t> bytes = payload(130, bad);
  model.recovered_packet(0, bytes, beats(bytes.size() + 8, 3000), false, 0x1000 + 3000);
  model.advance_to(3200);
  pfh::Record error = expected_error(PFH_SOURCE_RECOVERY, PFH_CAUSE_LEN_PAST_END, 130, 3000, 130, 1);
  error.set_flags(PFH_FLAG_RECOVERED | PFH_FLAG_OUT_OF_ORDER);
  expect_records(model, {error, expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_TABLE_FULL, 130, 1)},
                 "unit not released given up with cause gap table full");
  check_value(model.open_gaps(0), 16, "split halves keep their entries");

  // Check that no request follows and a later copy is late
  send(model, 1, 130, 1, 3300);
  model.advance_to(3300 + 2000);
  check_value(model.requests(0).size(), 15, "no request for the given-up unit");
  expect_records(model, {}, "later copy gives no record");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, "later copy counted late");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 0, "later copy not a duplicate");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 16, "15 gap records and one abandoned-gap record");
}

// Give-back with 16 gaps behind a requested gap

void test_full_table_requested_give_back() {
  std::printf("give-back into a full table behind a requested gap\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1500, 9000);

  // Open the gap 110 to 113 and fifteen gaps of two
  send(model, 0, 100, 10, 1000);
  send(model, 0, 114, 2, 1200);
  for (unsigned i = 0; i < 15; ++i) send(model, 0, 118 + 4 * i, 2, 1260 + 60 * i);
  model.advance_to(3800);
  check_value(model.open_gaps(0), 16, "16 gaps open");
  check_value(model.requests(0).size(), 16, "every gap requested");
  check(model.requests(0).front().first == 110 && model.requests(0).front().count == 4, "first request for 110 to 113");
  model.requests(0).clear();
  model.records(0).clear();

  // Fill 110 and 111 with a packet whose second message has a zero length
  std::vector<std::vector<uint8_t>> bad = messages(110, 2);
  bad[1][0] = 0;
  send_payload(model, 1, payload(110, bad), 3900);
  model.advance_to(4300);
  expect_records(model,
                 {expected_message(1, 110, 0, 3900), expected_error(1, PFH_CAUSE_ZERO_LEN, 111, 3900, 111, 1)},
                 "unit 110 emitted and 111 given back");
  check_value(model.open_gaps(0), 16, "unit 111 joins the gap behind it");
  check_value(model.requests(0).size(), 1, "joined gap requested at once");
  if (!model.requests(0).empty()) {
    check_value(model.requests(0).front().first, 111, "request starts at the unit given back");
    check_value(model.requests(0).front().count, 3, "request runs to the end of the joined gap");
  }
  model.requests(0).clear();

  // Check that the joined gap is given up at the first gap's abandon deadline
  model.advance_to(10400);
  check(!model.records(0).empty(), "a record by the first abandon deadline");
  if (!model.records(0).empty()) {
    std::string difference =
        expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 111, 3).diff(model.records(0).front());
    check(difference.empty(), "joined gap given up whole at the first abandon deadline", difference);
  }
  check_value(model.requests(0).size(), 0, "no further request");
}

// Copies of a pending session's units

void send_pending_session(pfh::Model& model, bool copies) {
  Options options;
  options.session = true;
  configure(model, 0, 5000, 20000, options);
  send(model, 0, 100, 1, 1000, false, 1);
  send(model, 0, 102, 1, 1100, false, 1);
  send(model, 0, 500, 2, 1200, false, 2);
  send(model, 1, 500, 4, 1400, false, 2);
  if (copies) {
    send(model, 0, 502, 2, 1600, false, 2);
    send(model, 1, 500, 2, 1800, false, 2);
    send(model, 1, 499, 1, 1900, false, 2);
  }
  model.advance_to(2500);
}

void test_pending_session_copies() {
  std::printf("copies of a pending session's units\n");
  pfh::Model model(pfh::Build::small());
  send_pending_session(model, true);
  pfh::Model reference(pfh::Build::small());
  send_pending_session(reference, false);

  // Check the verdicts while the change is pending
  check(model.session(0) == 1, "change still pending behind the gap at 101");
  check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], 1, "line 0 copy of held units a duplicate");
  check_value(model.source_counters(1)[PFH_CNT_DUPLICATES], 2, "line 1 copies of held or earlier units duplicates");
  check_value(model.read_reg(PFH_REG_HELD(0)), reference.read_reg(PFH_REG_HELD(0)),
              "duplicates take no store block");

  // Fill the old gap and check the new session's sources
  model.records(0).clear();
  send(model, 1, 101, 1, 2600, false, 1);
  model.advance_to(3000);
  pfh::Record session = expected_inserted(PFH_KIND_SESSION, PFH_CAUSE_SESSION, 500, 1);
  session.set_body_word(0, 1);
  session.set_body_word(1, 2);
  expect_records(model,
                 {expected_message(1, 101, 0, 2600), expected_message(0, 102, 0, 1100), session,
                  expected_message(0, 500, 0, 1200),
                  expected_message(0, 501, 1, 1200), expected_message(1, 502, 2, 1400),
                  expected_message(1, 503, 3, 1400)},
                 "trimmed copy supplies 502 and 503");
  check_value(model.read_reg(PFH_REG_HELD(0)), 0, "nothing held after the change");
}

// Early session end behind records still in flight

void test_session_end_wait() {
  std::printf("early session end waits for records in flight\n");
  Options options;
  options.session = true;
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  configure(model, 0, 5000, 20000, options);
  send(model, 0, 100, 1, 1000, false, 1);
  send(model, 0, 102, 1, 1100, false, 1);
  send(model, 0, 500, 1, 1200, false, 2);
  send(model, 1, 101, 1, 1300, false, 1);
  model.advance_to(1400);
  size_t released = model.records(0).size();
  check_value(released, 3, "old session records released");
  check(model.session(0) == 1, "old session open while its records are in flight");

  // Check that a copy decided while the end waits is late, as if the end had acted
  send(model, 1, 102, 1, 1500, false, 1);
  model.advance_to(1600);
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, "copy during the wait late");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 0, "copy during the wait no duplicate");
  check_value(model.feed_either(0)[PFH_CNT_LATE], 0, "copy during the wait counts exactly");

  // Let the records leave, then check that a copy is late
  for (size_t i = 0; i < released; ++i) model.record_left(0);
  model.advance_to(1700);
  check(model.session(0) == 2, "session ends once the records have left");
  send(model, 1, 100, 1, 1800, false, 1);
  model.advance_to(1900);
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 2, "copy after the end late");

  // Check the same wait for a change with nothing missing
  pfh::Model direct(pfh::Build::small());
  direct.follow_record_output();
  configure(direct, 0, 5000, 20000, options);
  send(direct, 0, 100, 3, 1000, false, 1);
  send(direct, 0, 500, 1, 1100, false, 2);
  send(direct, 1, 100, 1, 1200, false, 1);
  send(direct, 1, 102, 1, 1300, false, 1);
  direct.advance_to(1400);
  check(direct.session(0) == 1, "change with nothing missing waits for the records in flight");
  check_value(direct.feed_counters(0)[PFH_CNT_LATE], 2, "copies during that wait late");
  check_value(direct.feed_either(0)[PFH_CNT_LATE], 0, "copies during that wait count exactly");
  for (size_t i = direct.records(0).size(); i > 0; --i) direct.record_left(0);
  direct.advance_to(1500);
  check(direct.session(0) == 2, "session ends once the records have left");
}

// Gap of a pending session

void test_pending_session_gap() {
  std::printf("gap of a pending session\n");
  Options options;
  options.session = true;
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 1000, 5000, options);
  send(model, 0, 100, 1, 1000, false, 1);
  send(model, 0, 102, 1, 1100, false, 1);
  send(model, 0, 500, 1, 1200, false, 2);
  send(model, 0, 502, 1, 1300, false, 2);
  send(model, 1, 101, 1, 1400, false, 1);

  // Check that the gap at 501 keeps the deadline of the decision of 502
  model.advance_to(1300 + 1000 - pfh::kRaceGuard);
  check(model.session(0) == 2, "old session ended once 101 arrived");
  check(model.requests(0).empty(), "no request before the hold time of 501");
  model.advance_to(1300 + 1000 + pfh::kDecisionSlack);
  check_value(model.requests(0).size(), 1, "request for 501 one hold time after 502 was decided");
  if (!model.requests(0).empty()) {
    check_value(model.requests(0).front().session, 2, "request names the new session");
    check_value(model.requests(0).front().first, 501, "request names 501");
  }
}

// Copies around a session end

void test_session_end_window() {
  std::printf("copies near a session end may count either way\n");
  Options options;
  options.session = true;
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  configure(model, 0, 5000, 20000, options);
  send(model, 0, 100, 1, 1000, false, 1);
  send(model, 0, 102, 1, 1100, false, 1);
  send(model, 0, 500, 1, 1200, false, 2);

  // Check that a copy well before the end falls due counts exactly
  send(model, 1, 100, 1, 1250, false, 1);
  model.advance_to(1400);
  check_value(model.feed_either(0)[PFH_CNT_DUPLICATES], 0, "copy long before the end counts exactly");

  // Fill the gap, so the end falls due, with a copy decided just before it and one just after
  send(model, 1, 102, 1, 1460, false, 1);
  send(model, 1, 101, 1, 1500, false, 1);
  send(model, 1, 100, 1, 1530, false, 1);
  model.advance_to(1550);
  check_value(model.feed_either(0)[PFH_CNT_DUPLICATES], 1, "copy just before the end falls due");
  check_value(model.feed_either(0)[PFH_CNT_LATE], 1, "copy just after the end falls due");

  // Check a copy while the records are in flight, past the window
  send(model, 0, 101, 1, 1600, false, 1);
  model.advance_to(1700);
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 2, "copy during the wait late");
  check_value(model.feed_either(0)[PFH_CNT_LATE], 1, "copy during the wait counts exactly");
  size_t released = model.records(0).size();
  for (size_t i = 0; i < released; ++i) model.record_left(0);
  model.advance_to(1710);
  check(model.session(0) == 2, "session ended once the records left");
  for (size_t i = released; i < model.records(0).size(); ++i) model.record_left(0);

  // Check late copies after the end
  send(model, 1, 102, 1, 1740, false, 1);
  send(model, 0, 100, 1, 1900, false, 1);
  model.advance_to(2000);
  check_value(model.feed_either(0)[PFH_CNT_LATE], 1, "late copies after the end count exactly");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 2, "duplicates");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 4, "late copies");
  check_value(model.source_either(1)[PFH_CNT_DUPLICATES], 1, "line 1 duplicate either way");
  check_value(model.source_either(1)[PFH_CNT_LATE], 1, "line 1 late copy either way");
  check_value(model.source_either(0)[PFH_CNT_DUPLICATES] + model.source_either(0)[PFH_CNT_LATE], 0,
              "line 0 copies exact");
  uint32_t below = 0, above = 0;
  model.read_slack(PFH_REG_FEED_CNT_LO(0, PFH_CNT_DUPLICATES), &below, &above);
  check(below == 1 && above == 1, "feed duplicates may read 1 lower or 1 higher");
  model.read_slack(PFH_REG_FEED_CNT_LO(0, PFH_CNT_LATE), &below, &above);
  check(below == 1 && above == 1, "feed late copies may read 1 lower or 1 higher");
  model.read_slack(PFH_REG_FEED_CNT_LO(0, PFH_CNT_GAPS), &below, &above);
  check(below == 0 && above == 0, "other counters exact");

  // An end forced by the quota falls due at the store decision, however long it waits
  pfh::Model forced(pfh::Build::small());
  forced.follow_record_output();
  Options small_quota = options;
  small_quota.quota = 4;
  small_quota.high_water = 2;
  configure(forced, 0, 100000, 200000, small_quota);
  send(forced, 0, 100, 1, 1000, false, 1);
  send(forced, 0, 102, 1, 1100, false, 1);
  send(forced, 0, 500, 1, 1300, false, 2);
  send(forced, 0, 501, 1, 1400, false, 2);
  send(forced, 1, 100, 1, 1420, false, 1);
  forced.advance_to(1490);
  check(forced.session(0) == 2, "quota ends the session at once in the model");
  check_value(forced.feed_either(0)[PFH_CNT_LATE], 1, "copy near the end either way");
  send(forced, 1, 102, 1, 1600, false, 1);
  forced.advance_to(1700);
  check_value(forced.feed_either(0)[PFH_CNT_LATE], 1, "copy while the records are in flight counts exactly");
  size_t forced_released = forced.records(0).size();
  for (size_t i = 0; i < forced_released; ++i) forced.record_left(0);
  send(forced, 1, 100, 1, 1900, false, 1);
  forced.advance_to(2000);
  check_value(forced.feed_either(0)[PFH_CNT_LATE], 1, "copy once the records have left counts exactly");
  check_value(forced.feed_counters(0)[PFH_CNT_LATE], 3, "all three copies late in the model");

  // A change with nothing missing falls due at the new session's decision
  pfh::Model direct(pfh::Build::small());
  direct.follow_record_output();
  configure(direct, 0, 5000, 20000, options);
  send(direct, 0, 100, 1, 1000, false, 1);
  send(direct, 1, 100, 1, 1050, false, 1);
  send(direct, 0, 500, 1, 1100, false, 2);
  send(direct, 1, 100, 1, 1120, false, 1);
  send(direct, 1, 100, 1, 1200, false, 1);
  direct.advance_to(1300);
  check_value(direct.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "copy ahead of the new session a duplicate");
  check_value(direct.feed_either(0)[PFH_CNT_DUPLICATES], 0, "that copy counts exactly");
  check_value(direct.feed_counters(0)[PFH_CNT_LATE], 2, "copies behind the new session late");
  check_value(direct.feed_either(0)[PFH_CNT_LATE], 1, "only the copy near the end either way");
}

// Header order with room in every verdict queue

void test_header_order_one_cycle() {
  std::printf("copies one header cycle apart\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);

  // Give line 1's copy a VLAN tag less, so its header completes one cycle earlier
  std::vector<uint8_t> tagged = frame(payload(100, messages(100, 2)), 1);
  std::vector<uint8_t> plain = frame(payload(100, messages(100, 2)));
  model.line_frame(0, tagged, beats(tagged.size(), 1000), false, 0x1000 + 1000);
  model.line_frame(1, plain, beats(plain.size(), 1000), false, 0x1000 + 1000);
  model.advance_to(1200);
  expect_records(model, {expected_message(1, 100, 0, 1000), expected_message(1, 101, 1, 1000)},
                 "earlier header wins across lines");
  check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], 1, "later header a duplicate");
}

// A deferred copy holds up the later packets of its line

void test_defer_order() {
  std::printf("deferred copy and its line\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);

  // Line 0 emits 100 to 129 and ends short, line 1 copies 125 to 129 and then sends 130 to 139
  send(model, 0, 100, 30, 1000, true);
  send(model, 1, 125, 5, 1005);
  send(model, 1, 130, 10, 1016);
  model.advance_to(1025);
  check_value(model.feed_counters(0)[PFH_CNT_PACKETS], 2, "line 1 packet behind the deferred copy not yet decided");
  model.advance_to(3000);

  // Messages ending within the first 176 payload bytes stand (units 100 to 126)
  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 27; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  pfh::Record error = expected_error(0, PFH_CAUSE_FRAME_ERROR, 127, 1000, 100, 27);
  error.set_flags(PFH_FLAG_FRAME_ERROR);
  expected.push_back(error);
  for (unsigned i = 2; i < 5; ++i) expected.push_back(expected_message(1, 125 + i, i, 1005));
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(1, 130 + i, i, 1016));
  expect_records(model, expected, "deferred copy fills the end, then its line goes on");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "no gap record");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 0, "no duplicate");
  check(model.requests(0).empty(), "no recovery request");
  check_value(model.next_sequence(0), 140, "P after line 1's packet");

  // Another source is not held up by the deferred copy
  pfh::Model other(pfh::Build::small());
  configure(other, 0, 100000, 200000);
  send(other, 0, 100, 30, 1000);
  send(other, 1, 125, 5, 1005);
  recover(other, 130, 2, 1012);
  other.advance_to(1020);
  check_value(other.feed_counters(0)[PFH_CNT_PACKETS], 3, "recovered packet decided past the deferred copy");
  other.advance_to(3000);
  check_value(other.records(0).size(), 32, "32 records");
  check_value(other.feed_counters(0)[PFH_CNT_RECOVERED], 1, "recovered packet emitted");
  check_value(other.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "deferred copy ends as a duplicate");
}

// Copies of one unit decided in the block's order where it is free

pfh::Model::RecordSeen seen_message(unsigned source, uint64_t start, uint64_t unit, uint64_t left) {
  pfh::Model::RecordSeen seen;
  seen.source = source;
  seen.time = 0x1000 + start;
  seen.kind = PFH_KIND_MESSAGE;
  seen.unit = unit;
  seen.left = left;
  return seen;
}

void test_order_freedom() {
  std::printf("decision order left free\n");

  // Line 0 sends 100 to 103, then 104 ten cycles ahead of line 1's copy.
  // The block took line 1's copy, which is free only while line 0's four
  // earlier verdicts may still be pending at the older copy's header.
  for (bool free : {true, false}) {
    std::string name = free ? "verdict queue full" : "verdict queue short";
    pfh::Model model(pfh::Build::small());
    configure(model, 0, 100000, 200000);
    std::vector<pfh::Model::RecordSeen> seen;
    for (unsigned n = 0; n < 4; ++n) {
      uint64_t start = 1000 + 20 * n;
      seen.push_back(seen_message(0, start, 100 + n, free ? 2000 : start + 20));
    }
    seen.push_back(seen_message(1, 1090, 104, free ? 2100 : 1120));
    model.records_seen(seen);
    for (unsigned n = 0; n < 5; ++n) send(model, 0, 100 + n, 1, 1000 + 20 * n);
    send(model, 1, 104, 1, 1090);
    model.advance_to(3000);
    std::vector<pfh::Record> expected;
    for (unsigned n = 0; n < 4; ++n) expected.push_back(expected_message(0, 100 + n, 0, 1000 + 20 * n));
    expected.push_back(free ? expected_message(1, 104, 0, 1090) : expected_message(0, 104, 0, 1080));
    expect_records(model, expected, name + ": unit 104 from " + (free ? "line 1" : "line 0"));
    check_value(model.source_counters(free ? 0 : 1)[PFH_CNT_DUPLICATES], 1, name + ": other copy is the duplicate");
  }

  // Line 0 sends 100 to 102 and 104 of one session, 103 is lost, and both
  // lines send 200 of the next session with headers complete in the same
  // cycle, so the change waits for its deadline. The block stored line 1's
  // copy, which is free only while line 0's four earlier verdicts may be
  // pending.
  for (bool free : {true, false}) {
    std::string name = free ? "new session, verdict queue full" : "new session, verdict queue short";
    pfh::Model model(pfh::Build::small());
    Options options;
    options.session = true;
    configure(model, 0, 1000, 200000, options);
    std::vector<pfh::Model::RecordSeen> seen;
    const uint64_t units[] = {100, 101, 102, 104};
    for (unsigned n = 0; n < 4; ++n) {
      uint64_t start = 1000 + 20 * n;
      seen.push_back(seen_message(0, start, units[n], free || n == 3 ? 2200 : start + 20));
    }
    seen.push_back(seen_message(1, 1090, 200, 2210));
    model.records_seen(seen);
    for (unsigned n = 0; n < 4; ++n) send(model, 0, units[n], 1, 1000 + 20 * n, false, 1);
    send(model, 0, 200, 1, 1090, false, 2);
    send(model, 1, 200, 1, 1090, false, 2);
    model.advance_to(4000);
    unsigned source = 2;
    for (const pfh::Record& record : model.records(0))
      if (record.kind() == PFH_KIND_MESSAGE && record.sequence() == 200) source = record.source();
    check_value(source, free ? 1 : 0, name + ": unit 200 from " + (free ? "line 1" : "line 0"));
    check_value(model.source_counters(free ? 0 : 1)[PFH_CNT_DUPLICATES], 1, name + ": other copy is the duplicate");
  }

  // Line 0 emits 100 to 104, line 1 copies 100 to 109 after line 0's last
  // beat, and line 0 sends 105 to 109 thirty cycles later. The block took
  // line 0's 105 to 109, which is free only while line 0's first packet may
  // not have ended at line 1's header, so that line 1's copy may be deferred.
  for (bool free : {true, false}) {
    std::string name = free ? "overlapped packet in flight" : "overlapped packet ended";
    pfh::Model model(pfh::Build::small());
    configure(model, 0, 100000, 200000);
    std::vector<pfh::Model::RecordSeen> seen;
    for (unsigned i = 0; i < 5; ++i) seen.push_back(seen_message(0, 1000, 100 + i, free ? 1030 : 1020));
    for (unsigned i = 0; i < 5; ++i) seen.push_back(seen_message(0, 1050, 105 + i, 1070));
    model.records_seen(seen);
    send(model, 0, 100, 5, 1000);
    send(model, 1, 100, 10, 1020);
    send(model, 0, 105, 5, 1050);
    model.advance_to(3000);
    std::vector<pfh::Record> expected;
    for (unsigned i = 0; i < 5; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
    for (unsigned i = 0; i < 5; ++i)
      expected.push_back(free ? expected_message(0, 105 + i, i, 1050) : expected_message(1, 105 + i, 5 + i, 1020));
    expect_records(model, expected, name + ": 105 to 109 from " + (free ? "line 0" : "line 1"));
  }

  // Unit 101 is published, line 0 sends 103 to 107, and a recovered 101
  // completes two cycles after 107's header. The block took the recovered
  // packet first, which is free only while line 0's four earlier verdicts
  // may still be pending at 107's header.
  for (bool free : {true, false}) {
    std::string name = free ? "recovered packet past a full verdict queue" : "recovered packet past a short queue";
    pfh::Model model(pfh::Build::small());
    configure(model, PFH_FEED_CTRL_PUBLISH, 500, 5000);
    std::vector<pfh::Model::RecordSeen> seen;
    seen.push_back(seen_message(0, 1000, 100, 1010));
    seen.push_back(seen_message(0, 1100, 102, 1110));
    for (unsigned n = 0; n < 4; ++n) {
      uint64_t start = 1700 + 20 * n;
      seen.push_back(seen_message(0, start, 103 + n, free ? 2000 : start + 20));
    }
    seen.push_back(seen_message(pfh::kSourceRecovery, 1785, 101, free ? 2050 : 1820));
    seen.push_back(seen_message(0, 1780, 107, free ? 2100 : 1800));
    model.records_seen(seen);
    send(model, 0, 100, 1, 1000);
    send(model, 0, 102, 1, 1100);
    model.advance_to(1650);
    for (unsigned n = 0; n < 5; ++n) send(model, 0, 103 + n, 1, 1700 + 20 * n);
    recover(model, 101, 1, 1785);
    model.advance_to(3000);
    std::vector<uint64_t> units;
    for (const pfh::Record& record : model.records(0))
      if (record.kind() == PFH_KIND_MESSAGE) units.push_back(record.sequence());
    std::vector<uint64_t> expected = {100, 102, 103, 104, 105, 106};
    if (free) expected.insert(expected.end(), {101, 107});
    else expected.insert(expected.end(), {107, 101});
    check(units == expected, name + ": recovered unit " + (free ? "ahead of" : "behind") + " unit 107");
  }
}

// Copies of a drained run

void test_drain_copies() {
  std::printf("copies of a drained run\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);

  // Line 0 loses 101 and stores 102 to 105, line 1 fills 101 and then copies the drained units
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 2, 1200);
  send(model, 0, 104, 2, 1400);
  send(model, 1, 101, 1, 2000);
  send(model, 1, 102, 2, 2300);
  send(model, 1, 104, 3, 2600);
  send(model, 0, 106, 1, 3000);
  model.advance_to(4000);

  expect_records(model,
                 {expected_message(0, 100, 0, 1000), expected_message(1, 101, 0, 2000),
                  expected_message(0, 102, 0, 1200), expected_message(0, 103, 1, 1200),
                  expected_message(0, 104, 0, 1400), expected_message(0, 105, 1, 1400),
                  expected_message(1, 106, 2, 2600)},
                 "copy beyond the drained units emits only its new unit");
  check_value(model.source_counters(1)[PFH_CNT_DUPLICATES], 1, "copy of drained units is a duplicate");
  check_value(model.source_counters(0)[PFH_CNT_DUPLICATES], 1, "line 0's late copy of the new unit is a duplicate");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 2, "feed duplicates");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "no gap record");
  check_value(model.next_sequence(0), 107, "P after the last unit");
}

// Feed disable with packets held and a gap open, then a fresh start

void test_disable() {
  std::printf("feed disable\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);

  // Line 0 emits 100, loses 101 and stores 102 to 105
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 2, 1200);
  send(model, 0, 104, 2, 1400);
  model.advance_to(2000);
  unsigned held = model.held_blocks(0);
  check(held > 0 && model.open_gaps(0) == 1, "packets held behind one gap before the disable");
  pfh::Counters before = model.feed_counters(0);
  unsigned free_before = model.store_free();

  // Disable and look at what is left
  check_value(model.write_reg(PFH_REG_FEED_CTRL(0), 0), PFH_RESP_OKAY, "disable accepted");
  check_value(model.held_blocks(0), 0, "held packets discarded");
  check_value(model.open_gaps(0), 0, "gap removed");
  check_value(model.store_free(), free_before + held, "held blocks return to the free list");
  check(model.flushing(0), "feed flushing after the disable");
  check(!model.reg_predictable(PFH_REG_STATE(0)), "STATE not predictable while flushing");
  check(!model.reg_predictable(PFH_REG_HELD(0)), "HELD not predictable while flushing");
  check(!model.reg_predictable(PFH_REG_STORE_FREE), "STORE_FREE not predictable while flushing");
  check(!model.write_predictable(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE),
        "enable not predictable while flushing");
  check_value(model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_FIRST_SEEN), PFH_RESP_OKAY,
              "write that leaves the feed disabled accepted");

  // Line 1 delivers 101 while the feed is disabled
  send(model, 1, 101, 1, 2100);
  model.advance_to(2000 + 8 * held + 1000);
  check(!model.flushing(0), "flush over after its bound");
  check(model.records(0).size() == 1, "no record of the feed after the disable");
  check(model.requests(0).empty(), "no recovery request after the disable");
  pfh::Counters after = model.feed_counters(0);
  check(after.value == before.value, "feed counters unchanged by the disable and the dropped packet");
  check_value(model.source_counters(1)[PFH_CNT_PACKETS], 1, "packet of the disabled feed counted at its line");
  check_value(model.source_counters(1)[PFH_CNT_DUPLICATES] + model.source_counters(1)[PFH_CNT_LATE], 0,
              "dropped packet counted nowhere else");
  check(model.reg_predictable(PFH_REG_STATE(0)), "STATE predictable after the flush");
  check_value(model.read_reg(PFH_REG_STATE(0)), PFH_STATE_DIRECT, "STATE after the flush");
  check_value(model.read_reg(PFH_REG_HELD(0)), 0, "HELD after the flush");
  check_value(model.read_reg(PFH_REG_NEXT_SEQ_LO(0)), 0, "NEXT_SEQ after the flush");
  check_value(model.read_reg(PFH_REG_SESSION_LO(0)), 0, "SESSION after the flush");

  // Enable again, and a copy of an old unit starts the feed afresh
  check_value(model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE | PFH_FEED_CTRL_FIRST_SEEN), PFH_RESP_OKAY,
              "enable after the flush");
  model.records(0).clear();
  uint64_t start = model.now() + 200;
  send(model, 1, 100, 2, start);
  send(model, 0, 102, 1, start + 300);
  model.advance_to(start + 1000);
  expect_records(model,
                 {expected_message(1, 100, 0, start), expected_message(1, 101, 1, start),
                  expected_message(0, 102, 0, start + 300)},
                 "old units decided as new traffic after the enable");
  check_value(model.feed_counters(0)[PFH_CNT_PACKETS], before[PFH_CNT_PACKETS] + 2, "feed counters keep counting");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, "no gap record from the removed gap");

  // An enable while flushing is refused
  model.write_reg(PFH_REG_FEED_CTRL(0), 0);
  check_value(model.write_reg(PFH_REG_FEED_CTRL(0), PFH_FEED_CTRL_ENABLE), PFH_RESP_SLVERR,
              "enable inside the flush bound answered as refused");
  check_value(model.read_reg(PFH_REG_FEED_CTRL(0)), 0, "refused enable changes nothing");
}

// Late copies need a unit in one of the last eight abandoned ranges

void test_remembered_ranges() {
  std::printf("remembered abandoned ranges\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 425, 850);

  // Line 0 loses 110, 120 and so on up to 190, and every gap reaches its abandon deadline
  uint64_t cycle = 1000;
  for (uint64_t unit = 100; unit < 200; ++unit) {
    if (unit % 10 == 0 && unit != 100) continue;
    send(model, 0, unit, 1, cycle);
    cycle += 20;
  }
  model.advance_to(cycle + 2000);
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 9, "nine gap records at the abandon deadlines");

  // The ninth newest range is forgotten, the eighth is not
  send(model, 1, 110, 1, cycle + 2000);
  send(model, 1, 120, 1, cycle + 2300);
  model.advance_to(cycle + 3000);
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "copy in a forgotten range is a duplicate");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, "copy in a remembered range is late");
}

// A packet whose header completed before a tail wait is not held by it

void test_tail_wait_order() {
  std::printf("tail wait and header order\n");
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);

  // Line 0 emits 100 to 129, line 1 copies 125 to 129 (deferred) and then sends 130 to 139
  send(model, 0, 100, 30, 1000);
  send(model, 1, 125, 5, 1005);
  send(model, 1, 130, 10, 1016);

  // A recovered packet ahead of P completes its header one cycle after line 1's and waits for its last byte
  recover(model, 150, 40, 1021);
  model.advance_to(1040);
  check_value(model.records(0).size(), 40, "line 1's packet decided once its deferred copy is, before the tail wait ends");
  model.advance_to(3000);
  check_value(model.records(0).size(), 40, "recovered packet held behind the gap at 140");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "deferred copy ends as a duplicate");
  check_value(model.next_sequence(0), 140, "P after line 1's packet");
  check_value(model.open_gaps(0), 1, "one gap below the recovered packet");
}

// An out-of-order emit waits for its last byte

void test_out_of_order_wait() {
  std::printf("out-of-order emit\n");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  configure(model, PFH_FEED_CTRL_PUBLISH, 425, 100000);

  // Line 0 loses 101, and its hold deadline publishes the gap
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  model.advance_to(2000);
  check_value(model.records(0).size(), 3, "100, the gap record and 102");
  for (unsigned k = 0; k < 3; ++k) model.record_left(0);

  // A fill of the published gap with a frame error is lost
  send(model, 1, 101, 1, 2100, true);
  model.advance_to(2300);
  check_value(model.records(0).size(), 3, "frame-errored out-of-order fill leaves no record");
  check_value(model.feed_counters(0)[PFH_CNT_ERRORS], 0, "and no error record");
  check_value(model.open_gaps(0), 1, "published gap still open");

  // A clean fill is emitted at its last byte
  send(model, 1, 96, 6, 2400);
  model.advance_to(2408);
  check_value(model.records(0).size(), 3, "out-of-order fill not emitted before its last byte");
  model.advance_to(2420);
  check_value(model.records(0).size(), 4, "out-of-order fill emitted at its last byte");
  send(model, 0, 101, 1, 2430);
  model.advance_to(2500);
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], 1, "later copy of the out-of-order unit is a duplicate");
  check_value(model.open_gaps(0), 0, "gap filled");
}

// Ingress filter checks, one failing field at a time

struct FrameShape {
  unsigned ethertype = 0x0800;
  unsigned version = 4;
  unsigned ihl = 5;
  int total_adjust = 0;
  unsigned fragment = 0;
  unsigned protocol = 17;
  int udp_adjust = 0;
  unsigned port = kPort;
  size_t cut = 0;
};

std::vector<uint8_t> shaped_frame(const std::vector<uint8_t>& udp_payload, const FrameShape& shape) {
  std::vector<uint8_t> bytes = {0x01, 0x00, 0x5E, 0x01, 0x02, 0x03, 0x02, 0, 0, 0, 0, 1,
                                uint8_t(shape.ethertype >> 8), uint8_t(shape.ethertype)};
  unsigned udp_length = unsigned(int(udp_payload.size()) + 8 + shape.udp_adjust);
  unsigned total = unsigned(int(udp_payload.size()) + 8 + int(shape.ihl) * 4 + shape.total_adjust);
  std::vector<uint8_t> ip(shape.ihl * 4, 0);
  ip[0] = uint8_t((shape.version << 4) | shape.ihl);
  ip[2] = uint8_t(total >> 8);
  ip[3] = uint8_t(total);
  ip[6] = uint8_t(shape.fragment >> 8);
  ip[7] = uint8_t(shape.fragment);
  ip[8] = 64;
  ip[9] = uint8_t(shape.protocol);
  ip[12] = 10;
  ip[15] = 1;
  ip[16] = uint8_t(kGroup >> 24);
  ip[17] = uint8_t(kGroup >> 16);
  ip[18] = uint8_t(kGroup >> 8);
  ip[19] = uint8_t(kGroup);
  uint32_t sum = 0;
  for (size_t i = 0; i < ip.size(); i += 2) sum += (unsigned(ip[i]) << 8) | ip[i + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  ip[10] = uint8_t(~sum >> 8);
  ip[11] = uint8_t(~sum);
  bytes.insert(bytes.end(), ip.begin(), ip.end());
  bytes.insert(bytes.end(), {0x12, 0x34, uint8_t(shape.port >> 8), uint8_t(shape.port),
                             uint8_t(udp_length >> 8), uint8_t(udp_length), 0, 0});
  bytes.insert(bytes.end(), udp_payload.begin(), udp_payload.end());
  if (shape.cut) bytes.resize(bytes.size() - shape.cut);
  return bytes;
}

void test_filter() {
  std::printf("ingress filter\n");
  struct Case {
    const char* name;
    FrameShape shape;
    unsigned counter;
  };
  std::vector<Case> cases;
  FrameShape shape;
  shape.ethertype = 0x86DD;
  cases.push_back({"IPv6 Ethertype", shape, PFH_CNT_DROPPED});
  shape = FrameShape{};
  shape.version = 6;
  cases.push_back({"IP version 6", shape, PFH_CNT_DROPPED});
  shape = FrameShape{};
  shape.ihl = 4;
  cases.push_back({"IHL 4", shape, PFH_CNT_MALFORMED});
  shape = FrameShape{};
  shape.total_adjust = -20;
  cases.push_back({"total length below IHL * 4 + 8", shape, PFH_CNT_MALFORMED});
  shape = FrameShape{};
  shape.fragment = 0x2000;
  cases.push_back({"MF set", shape, PFH_CNT_DROPPED});
  shape = FrameShape{};
  shape.fragment = 0x0001;
  cases.push_back({"fragment offset", shape, PFH_CNT_DROPPED});
  shape = FrameShape{};
  shape.protocol = 6;
  cases.push_back({"TCP", shape, PFH_CNT_DROPPED});
  shape = FrameShape{};
  shape.udp_adjust = -20;
  cases.push_back({"UDP length below 8", shape, PFH_CNT_MALFORMED});
  shape = FrameShape{};
  shape.udp_adjust = 1;
  cases.push_back({"UDP length past the IP total", shape, PFH_CNT_MALFORMED});
  shape = FrameShape{};
  shape.port = kPort + 1;
  cases.push_back({"no match", shape, PFH_CNT_DROPPED});

  std::vector<uint8_t> udp_payload = payload(100, messages(100, 1));
  uint64_t start = 1000;
  for (const Case& item : cases) {
    pfh::Model model(pfh::Build::small());
    configure(model, 0, 100000, 200000);
    std::vector<uint8_t> bytes = shaped_frame(udp_payload, item.shape);
    model.line_frame(1, bytes, beats(bytes.size(), start), false, 0);
    model.advance_to(start + 500);
    const pfh::Counters& counts = model.source_counters(1);
    bool only = counts[item.counter] == 1 && counts[PFH_CNT_PACKETS] == 0 &&
                counts[PFH_CNT_DROPPED] + counts[PFH_CNT_MALFORMED] == 1;
    check(only && model.records(0).empty(), std::string("filter: ") + item.name);
  }

  // IPv4 options and a frame short of the Ethernet minimum are fine
  pfh::Model model(pfh::Build::small());
  configure(model, 0, 100000, 200000);
  shape = FrameShape{};
  shape.ihl = 7;
  std::vector<uint8_t> options_frame = shaped_frame(udp_payload, shape);
  model.line_frame(0, options_frame, beats(options_frame.size(), 1000), false, 0x2000);
  model.advance_to(2000);
  check_value(model.records(0).size(), 1, "filter: IPv4 options accepted");
  model.records(0).clear();

  // A frame that stops inside its payload is admitted, cut short and counted malformed
  shape = FrameShape{};
  shape.cut = 4;
  std::vector<uint8_t> cut = shaped_frame(payload(101, messages(101, 1)), shape);
  model.line_frame(0, cut, beats(cut.size(), 3000), false, 0x3000);
  model.advance_to(4000);
  check_value(model.source_counters(0)[PFH_CNT_PACKETS], 2, "filter: cut frame admitted");
  check_value(model.source_counters(0)[PFH_CNT_MALFORMED], 1, "filter: cut frame counted malformed");
  pfh::Record error = expected_error(0, PFH_CAUSE_FRAME_ERROR, 101, 0x2000, 101, 0);
  error.set_flags(PFH_FLAG_FRAME_ERROR);
  expect_records(model, {error}, "filter: cut frame carries the frame-error flag");
}

// Random traffic against the invariants

void check_invariants(pfh::Model& model, unsigned feed, uint64_t first_unit, uint64_t sequence,
                      const std::string& name);

struct Lcg {
  uint32_t state;
  unsigned below(unsigned limit) {
    state = state * 1103515245u + 12345u;
    return ((state >> 8) & 0xFFFFFFu) % limit;
  }
};

void test_random(uint32_t seed, uint32_t policy) {
  std::string name = "seed " + std::to_string(seed) + (policy ? " publish-through" : " stall");
  std::printf("random %s\n", name.c_str());
  Lcg random{seed};
  pfh::Model model(pfh::Build::small());
  Options options;
  options.quota = 24 + random.below(40);
  options.high_water = 2 + random.below(6);
  uint32_t hold = 425 + random.below(2000);
  uint32_t abandon = hold + random.below(3000);
  configure(model, policy, hold, abandon, options);

  const uint64_t first_unit = 5000;
  uint64_t sequence = first_unit;
  uint64_t cycle = 1000;
  uint64_t recovery_free = 0;
  size_t requests_seen = 0;
  std::vector<uint64_t> line_free = {0, 0};
  for (unsigned k = 0; k < 1500; ++k) {
    unsigned count = 1 + random.below(4);
    auto list = messages(sequence, count);
    if (random.below(100) == 0) list[random.below(count)][1] = 0x42;
    std::vector<uint8_t> bytes = frame(payload(sequence, list));
    for (unsigned line = 0; line < 2; ++line) {
      if (k > 0 && random.below(100) < 6) continue;
      uint64_t start = std::max(cycle + (line ? random.below(700) : 0), line_free[line]);
      line_free[line] = start + (bytes.size() + 7) / 8 + 1;
      bool frame_error = random.below(100) < 2;
      model.line_frame(line, bytes, beats(bytes.size(), start), frame_error, start);
    }
    sequence += count;
    cycle += 40 + random.below(120);
    model.advance_to(cycle - 800);

    // Answer recovery requests from the known traffic
    std::deque<pfh::Request>& requests = model.requests(0);
    while (requests_seen < requests.size()) {
      const pfh::Request& request = requests[requests_seen++];
      if (random.below(100) < 30) continue;
      uint64_t start = std::max(cycle, recovery_free);
      std::vector<uint8_t> recovered = payload(request.first, messages(request.first, unsigned(request.count)));
      recovery_free = start + (recovered.size() + 7) / 8 + 2;
      model.recovered_packet(0, recovered, beats(recovered.size() + 8, start), false, start);
    }
  }
  model.advance_to(cycle + 4 * abandon + 10000);

  check_invariants(model, 0, first_unit, sequence, name);
}

// Check one feed against the block invariants
void check_invariants(pfh::Model& model, unsigned feed, uint64_t first_unit, uint64_t sequence,
                      const std::string& name) {
  std::deque<pfh::Record>& got = model.records(feed);
  std::set<uint64_t> emitted;
  std::vector<std::pair<uint64_t, uint64_t>> declared;
  bool once = true;
  bool increasing = true;
  uint64_t last_live = 0;
  bool any_live = false;
  for (const pfh::Record& record : got) {
    bool live = !(record.flags() & PFH_FLAG_OUT_OF_ORDER);
    bool takes_unit = record.kind() == PFH_KIND_MESSAGE ||
                      (record.kind() == PFH_KIND_ERROR && record.index() >= PFH_CAUSE_OVERSIZE &&
                       record.index() != PFH_CAUSE_FRAME_ERROR);
    if (takes_unit) {
      if (!emitted.insert(record.sequence()).second) once = false;
      if (live) {
        if (any_live && record.sequence() <= last_live) increasing = false;
        last_live = record.sequence();
        any_live = true;
      }
    }
    if (record.kind() == PFH_KIND_GAP || record.kind() == PFH_KIND_ABANDON)
      declared.push_back({record.body_word(0), record.body_word(0) + record.body_word(1)});
  }
  uint64_t uncovered = 0;
  for (uint64_t unit = first_unit; unit < model.next_sequence(feed); ++unit) {
    if (emitted.count(unit)) continue;
    bool inside = false;
    for (const auto& range : declared) inside = inside || (unit >= range.first && unit < range.second);
    if (!inside) ++uncovered;
  }
  check(once, name + ": every unit at most once");
  check(increasing, name + ": live units strictly increase");
  check_value(uncovered, 0, name + ": every unit below P emitted or declared");
  check(model.next_sequence(feed) == sequence, name + ": P reaches the end",
        std::to_string(model.next_sequence(feed)) + " of " + std::to_string(sequence));
  check_value(model.held_blocks(feed), 0, name + ": nothing held at the end");
  check_value(model.store_free(), model.build().store_blocks, name + ": store free at the end");
  got.clear();
}


// Four feeds on eight lines of the large build

void test_random_large(uint32_t seed) {
  std::string name = "large seed " + std::to_string(seed);
  std::printf("random %s\n", name.c_str());
  using Uw = pfh::MicrowordBuilder;
  Lcg random{seed};
  pfh::Model model(pfh::Build::large());
  for (unsigned feed = 0; feed < 4; ++feed) {
    model.write_reg(PFH_REG_MATCH_GROUP(feed), kGroup + feed);
    model.write_reg(PFH_REG_MATCH_PORT(feed), kPort);
    model.write_reg(PFH_REG_MATCH_CTRL(feed), PFH_MATCH_CTRL_VALID | PFH_MATCH_CTRL_FEED(feed));
    model.write_reg(PFH_REG_HDR_SEQ(feed), PFH_HDR_FIELD(4, false, true, true));
    model.write_reg(PFH_REG_HDR_COUNT(feed), PFH_HDR_FIELD(8, false, true, true));
    model.write_reg(PFH_REG_FRAMING(feed), PFH_FRAMING(12, 0, PFH_LEN_1BYTE, false, 0));
    model.write_reg(PFH_REG_MSG(feed), PFH_MSG(2, feed));
    model.write_reg(PFH_REG_HOLD(feed), 425 + random.below(1500));
    model.write_reg(PFH_REG_ABANDON(feed), 3000 + random.below(3000));
    model.write_reg(PFH_REG_QUOTA(feed), 16 + random.below(48));
    model.write_reg(PFH_REG_SLOT_CFG(feed), 1);
    Uw program = Uw().bytes(0, 0, 2, 4).end().action(7);
    for (unsigned w = 0; w < 4; ++w) model.write_reg(PFH_REG_UC(feed, 0, w), program.word().word[w]);
    model.write_reg(PFH_REG_JT(feed, 0x41), PFH_JT_ENTRY(0));
  }
  model.write_reg(PFH_REG_BANK_SWAP, 0xF);
  for (unsigned feed = 0; feed < 4; ++feed) {
    uint32_t policy = (feed & 1) ? PFH_FEED_CTRL_PUBLISH : 0;
    model.write_reg(PFH_REG_FEED_CTRL(feed), PFH_FEED_CTRL_ENABLE | PFH_FEED_CTRL_FIRST_SEEN | policy);
  }

  // Sequences start just below a 32-bit wrap
  const uint64_t first_unit = 0xFFFFFF00ull;
  std::vector<uint64_t> sequence(4, first_unit);
  std::vector<uint64_t> line_free(8, 0);
  uint64_t cycle = 1000;
  for (unsigned k = 0; k < 3000; ++k) {
    unsigned feed = random.below(4);
    unsigned count = 1 + random.below(4);
    std::vector<uint8_t> bytes = frame(payload(sequence[feed], messages(sequence[feed], count)), 0,
                                       false, kGroup + feed);
    bool first_packet = sequence[feed] == first_unit;
    for (unsigned copy = 0; copy < 2; ++copy) {
      unsigned line = 2 * feed + copy;
      if (!first_packet && random.below(100) < 5) continue;
      uint64_t start = std::max(cycle + (copy ? random.below(500) : 0), line_free[line]);
      line_free[line] = start + (bytes.size() + 7) / 8 + 1;
      model.line_frame(line, bytes, beats(bytes.size(), start), random.below(100) < 2, start);
    }
    sequence[feed] += count;
    cycle += 10 + random.below(60);
    model.advance_to(cycle - 600);
  }
  model.advance_to(cycle + 20000);
  for (unsigned feed = 0; feed < 4; ++feed) {
    for (const pfh::Record& record : model.records(feed)) {
      if (record.feed() != feed) {
        check(false, name + ": record of feed " + std::to_string(feed) + " names another feed");
        break;
      }
    }
    check_invariants(model, feed, first_unit, sequence[feed], name + " feed " + std::to_string(feed));
  }
}

}  // namespace

// Frame error on an in-order packet while a drain may still hold blocks

void run_drain_frame_error(int seen_variant) {
  const char* names[] = {"no block answer", "stored by the block", "emitted by the block"};
  std::string name = std::string("drain frame error, ") + names[seen_variant];
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  if (seen_variant == 1) model.packets_seen({});
  if (seen_variant == 2) model.packets_seen({{0, 0x1000 + 2100}});
  configure(model, 0, 3000, 6000);

  // Unit 101 lost on A, 102 to 105 held, B fills 101, and A's 106 errs while the drain's records are still out
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 4; ++k) send(model, 0, 102 + k, 1, 1100 + 100 * k);
  send(model, 1, 101, 1, 2000);
  send(model, 0, 106, 1, 2100, true);
  model.advance_to(2200);
  for (size_t k = model.records(0).size(); k > 0; --k) model.record_left(0);
  send(model, 1, 106, 1, 2300);
  model.advance_to(3000);

  unsigned errors = 0;
  bool last_is_copy = false;
  for (const pfh::Record& record : model.records(0)) {
    errors += record.kind() == PFH_KIND_ERROR;
    last_is_copy = record.kind() == PFH_KIND_MESSAGE && record.sequence() == 106 && record.source() == 1;
  }
  check_value(model.records(0).size(), 7 + (seen_variant == 1 ? 0 : 1), name + ": records");
  check_value(errors, seen_variant == 1 ? 0 : 1, name + ": frame error records");
  check(last_is_copy, name + ": B's copy fills unit 106");
  bool answer_warning = false;
  for (const std::string& warning : model.warnings())
    answer_warning = answer_warning || warning.find("taken as emitted") != std::string::npos;
  check(answer_warning == (seen_variant == 0), name + ": warning only without the block's answer");
  check_value(model.warnings().size(), seen_variant == 0 ? 1 : 0, name + ": no other warning");
}

void test_drain_frame_error() {
  std::printf("drain frame error\n");
  for (int variant = 0; variant < 3; ++variant) run_drain_frame_error(variant);
}

// Counters wait for a deferred copy only until the records it waited on have left

void test_redecision_window() {
  std::printf("redecision window\n");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  configure(model, 0, 1000, 5000);
  send(model, 0, 100, 5, 1000, true);
  send(model, 1, 100, 5, 1003);
  model.advance_to(1100);
  uint32_t duplicates = PFH_REG_FEED_CNT_LO(0, PFH_CNT_DUPLICATES);
  check(!model.reg_predictable(duplicates), "counters unknown while the errored packet's records are out");

  // The three messages and the frame error record leave, then the copy's own two
  for (unsigned k = 0; k < 4; ++k) model.record_left(0);
  model.advance_to(1100 + 64);
  check(!model.reg_predictable(duplicates), "counters unknown within 64 cycles of the last record");
  model.advance_to(1100 + 66);
  check(model.reg_predictable(duplicates), "counters known 64 cycles after the last record");
}

// A short end taken after the next in-order header, or before it

void run_late_short_end(bool next_seen) {
  std::string name = std::string("late short end, next packet ") + (next_seen ? "stored" : "discarded");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{0, 0x1000 + 1000}, {1, 0x1000 + 1300}, {1, 0x1000 + 1330}};
  if (next_seen) seen.insert({0, 0x1000 + 1011});
  model.packets_seen(seen);
  configure(model, 0, 1000, 5000);

  // A's 100 errs after releasing 100 to 102, and A's 105 completes its header before those records leave
  send(model, 0, 100, 5, 1000, true);
  send(model, 0, 105, 2, 1011);
  model.advance_to(1100);
  for (unsigned k = 0; k < 4; ++k) model.record_left(0);
  send(model, 1, 100, 5, 1300);
  send(model, 1, 105, 2, 1330);
  model.advance_to(3000);

  std::vector<unsigned> sources;
  for (const pfh::Record& record : model.records(0))
    if (record.kind() == PFH_KIND_MESSAGE) sources.push_back(record.source());
  std::vector<unsigned> expected = {0, 0, 0, 1, 1, next_seen ? 0u : 1u, next_seen ? 0u : 1u};
  check(sources == expected, name + ": sources of units 100 to 106");
  check_value(model.feed_counters(0)[PFH_CNT_DUPLICATES], next_seen ? 1 : 0, name + ": B's 105 a duplicate");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, name + ": no gap record");
  check_value(model.warnings().size(), 0, name + ": no warning");
}

void test_late_short_end() {
  std::printf("late short end\n");
  run_late_short_end(false);
  run_late_short_end(true);
}

// A quota declaration that the block placed after a later out-of-order fill

void run_quota_after(bool after_fill) {
  std::string name = std::string("quota declared ") + (after_fill ? "after the fill" : "at once");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{pfh::kSourceRecovery, 0x1000 + 1900}};
  std::pair<unsigned, uint64_t> ahead = after_fill ? std::make_pair(pfh::kSourceRecovery, uint64_t(0x1000 + 1900))
                                                   : std::make_pair(0u, uint64_t(0x1000 + 1300));
  model.packets_seen(seen, {{0, 127}}, {{{0, 127}, ahead}});
  Options options;
  options.quota = 20;
  options.high_water = 10;
  configure(model, PFH_FEED_CTRL_PUBLISH, 500, 5000, options);

  // Unit 101 lost and published at its hold deadline, so 102 to 126 drain and their records stay out
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 5; ++k) send(model, 0, 102 + 5 * k, 5, 1100 + 50 * k);

  // 127 to 132 lost, and the drained blocks may still count when 138 and 143 are stored
  send(model, 0, 133, 5, 1800);
  send(model, 0, 138, 5, 1850);
  recover(model, 101, 1, 1900);
  send(model, 0, 143, 5, 2000);
  model.advance_to(4000);

  int quota_at = -1, fill_at = -1, index = 0;
  unsigned gaps = 0;
  for (const pfh::Record& record : model.records(0)) {
    if (record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_QUOTA && record.sequence() == 127) quota_at = index;
    if (record.source() == PFH_SOURCE_RECOVERY) fill_at = index;
    gaps += record.kind() == PFH_KIND_GAP;
    ++index;
  }
  check(quota_at >= 0 && fill_at >= 0, name + ": quota gap record and recovered fill present");
  check(after_fill ? quota_at > fill_at : quota_at < fill_at, name + ": quota gap record placed as in the block");
  check_value(gaps, 2, name + ": gap records");
}

// A quota declaration that waits for a drain while the abandon deadline of a published gap acts

void run_quota_behind_deadline(bool deadline_first) {
  std::string name = std::string("quota declared ") + (deadline_first ? "after" : "before") + " an abandon deadline";
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  model.packets_seen({}, {{0, 127}}, {});
  pfh::Record abandon = expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 101, 1);
  pfh::Record quota = expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 127, 6);
  std::vector<pfh::Record> order = {expected_message(0, 100, 0, 1000),
                                    expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1)};
  for (unsigned k = 0; k < 5; ++k)
    for (unsigned i = 0; i < 5; ++i) order.push_back(expected_message(0, 102 + 5 * k + i, i, 1100 + 50 * k));
  order.push_back(deadline_first ? abandon : quota);
  order.push_back(deadline_first ? quota : abandon);
  model.records_seen(0, in_epoch(order));
  Options options;
  options.quota = 20;
  options.high_water = 10;
  configure(model, PFH_FEED_CTRL_PUBLISH, 500, 1000, options);

  // 101 is published and drains 102 to 126, whose records stay out, and falls due for abandon at
  // about 2110. 127 to 132 are lost, and the stores of 133 to 152 meet the high-water mark.
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 5; ++k) send(model, 0, 102 + 5 * k, 5, 1100 + 50 * k);
  send(model, 0, 133, 5, 1800);
  send(model, 0, 138, 5, 1850);
  send(model, 0, 143, 5, 2000);
  send(model, 0, 148, 5, 2200);
  model.advance_to(4000);

  int quota_at = -1, abandon_at = -1, index = 0;
  for (const pfh::Record& record : model.records(0)) {
    if (record.kind() == PFH_KIND_GAP && record.index() == PFH_CAUSE_QUOTA && record.sequence() == 127) quota_at = index;
    if (record.kind() == PFH_KIND_ABANDON && record.sequence() == 101) abandon_at = index;
    ++index;
  }
  check(quota_at >= 0 && abandon_at >= 0, name + ": quota gap record and abandoned-gap record present");
  check(deadline_first ? abandon_at < quota_at : quota_at < abandon_at, name + ": records placed as in the block");
}

void test_quota_after() {
  std::printf("quota declared after a fill\n");
  run_quota_after(false);
  run_quota_after(true);
  run_quota_behind_deadline(true);
  run_quota_behind_deadline(false);
}

// An old-session packet decided while an early session end waits is late, whatever the block's output shows

void run_early_end_in_block(bool next_seen) {
  std::string name = std::string("early session end, next old packet ") + (next_seen ? "in" : "not in") +
                     " the block's output";
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{0, 0x1000 + 1000}, {1, 0x1000 + 1005}};
  if (next_seen) seen.insert({0, 0x1000 + 1020});
  model.packets_seen(seen);
  Options options;
  options.session = true;
  configure(model, 0, 3000, 6000, options);

  // Session 2 starts on B while A's 100 to 104 are in flight, and A's 105 follows in session 1
  send(model, 0, 100, 5, 1000, false, 1);
  send(model, 1, 7, 2, 1005, false, 2);
  send(model, 0, 105, 2, 1020, false, 1);
  model.advance_to(1100);
  for (unsigned k = 0; k < 12; ++k) model.record_left(0);
  model.advance_to(3000);

  std::vector<unsigned> kinds;
  for (const pfh::Record& record : model.records(0)) kinds.push_back(record.kind());
  std::vector<unsigned> expected(5, PFH_KIND_MESSAGE);
  expected.push_back(PFH_KIND_SESSION);
  expected.insert(expected.end(), 2, PFH_KIND_MESSAGE);
  check(kinds == expected, name + ": records");
  check_value(model.feed_counters(0)[PFH_CNT_LATE], 1, name + ": late copies");
  check_value(model.session(0), 2, name + ": new session current");
}

// A later session's first 32-bit sequence under FIRST_SEEN, extended against the old P

void test_session_extension() {
  std::printf("later session extended against P\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.session = true;
  options.narrow_sequence = true;
  configure(model, 0, 3000, 6000, options);
  send(model, 0, 0xFFFFFFF0u, 2, 1000, false, 1);
  send(model, 0, 0x100000005ull, 1, 1200, false, 2);
  model.advance_to(2000);

  std::vector<std::pair<unsigned, uint64_t>> records;
  for (const pfh::Record& record : model.records(0)) records.push_back({record.kind(), record.sequence()});
  std::vector<std::pair<unsigned, uint64_t>> expected = {{PFH_KIND_MESSAGE, 0xFFFFFFF0u},
                                                         {PFH_KIND_MESSAGE, 0xFFFFFFF1u},
                                                         {PFH_KIND_SESSION, 0x100000005ull},
                                                         {PFH_KIND_MESSAGE, 0x100000005ull}};
  check(records == expected, "new session starts past the 2^32 boundary");
  check_value(model.session(0), 2, "new session current");
  check(model.next_sequence(0) == 0x100000006ull, "P follows the new session's first packet");
}

// A later session's first 32-bit sequence under FIRST_SEEN clear, with the old P 2^31 or more past FIRST_SEQ

void test_session_first_seq() {
  std::printf("later session extended against FIRST_SEQ\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.session = true;
  options.narrow_sequence = true;
  options.first_seen = false;
  options.first_seq = 100;
  configure(model, 0, 500, 900, options);

  // Give up two long gaps, so that P reads 2,684,354,670
  const uint64_t second = 104 + (1ull << 30);
  const uint64_t third = second + 3 + 3 * (1ull << 29);
  send(model, 0, 100, 4, 1000, false, 0x51);
  send(model, 1, 100, 4, 1010, false, 0x51);
  send(model, 0, second, 3, 1300, false, 0x51);
  send(model, 1, second, 3, 1310, false, 0x51);
  send(model, 0, third, 3, 3000, false, 0x51);
  send(model, 1, third, 3, 3010, false, 0x51);
  model.advance_to(4500);
  check(model.next_sequence(0) == 2684354670ull, "P before the new session",
        "got " + std::to_string(model.next_sequence(0)));

  // Both lines send the new session from unit 100, B 28 cycles behind A
  send(model, 0, 100, 3, 5000, false, 0x52);
  send(model, 1, 100, 3, 5028, false, 0x52);
  for (unsigned k = 0; k < 11; ++k) {
    send(model, 0, 103 + 3 * k, 3, 5200 + 200 * k, false, 0x52);
    send(model, 1, 103 + 3 * k, 3, 5210 + 200 * k, false, 0x52);
  }
  model.advance_to(9000);

  std::vector<pfh::Record> expected;
  for (unsigned i = 0; i < 4; ++i) expected.push_back(expected_message(0, 100 + i, i, 1000));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 104, second - 104));
  for (unsigned i = 0; i < 3; ++i) expected.push_back(expected_message(0, second + i, i, 1300));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, second + 3, third - second - 3));
  for (unsigned i = 0; i < 3; ++i) expected.push_back(expected_message(0, third + i, i, 3000));
  pfh::Record session = expected_inserted(PFH_KIND_SESSION, PFH_CAUSE_SESSION, 100, 1);
  session.set_body_word(0, 0x51);
  session.set_body_word(1, 0x52);
  expected.push_back(session);
  for (unsigned i = 0; i < 3; ++i) expected.push_back(expected_message(0, 100 + i, i, 5000));
  for (unsigned k = 0; k < 11; ++k)
    for (unsigned i = 0; i < 3; ++i) expected.push_back(expected_message(0, 103 + 3 * k + i, i, 5200 + 200 * k));
  expect_records(model, expected, "new session from FIRST_SEQ, led by A's first packet");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 2, "new session from FIRST_SEQ: no gap record after the change");
  check(model.next_sequence(0) == 136, "new session from FIRST_SEQ: P reads 136",
        "got " + std::to_string(model.next_sequence(0)));
}

void test_early_end_in_block() {
  std::printf("early session end in the block\n");
  run_early_end_in_block(false);
  run_early_end_in_block(true);
}

// A fill of the oldest gap that the block ended after a later out-of-order fill

void run_fill_end(bool fill_first) {
  std::string name = std::string("fill end ") + (fill_first ? "before" : "after") + " the recovered fill";
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::pair<unsigned, uint64_t> recovered = {pfh::kSourceRecovery, 0x1000 + 1915};
  std::vector<std::pair<unsigned, uint64_t>> order = {{0, 0x1000 + 1000}, {0, 0x1000 + 1100}, {0, 0x1000 + 1700},
                                                      {1, 0x1000 + 1900}, {0, 0x1000 + 1800}};
  order.insert(order.begin() + (fill_first ? 5 : 4), recovered);
  std::set<std::pair<unsigned, uint64_t>> seen(order.begin(), order.end());
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> first_record;
  for (size_t k = 0; k < order.size(); ++k) first_record[order[k]] = {0, k};
  model.packets_seen(seen, {}, {}, first_record);
  configure(model, PFH_FEED_CTRL_PUBLISH, 500, 5000);

  // Unit 101 is published at its hold deadline, then 104 lost on A is filled by B while 105 is held
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  model.advance_to(1650);
  send(model, 0, 103, 1, 1800);
  send(model, 0, 105, 1, 1800);
  send(model, 1, 104, 1, 1900);
  recover(model, 101, 1, 1915);
  model.advance_to(2000);
  for (size_t k = model.records(0).size(); k > 0; --k) model.record_left(0);
  model.advance_to(3000);

  std::vector<uint64_t> units;
  for (const pfh::Record& record : model.records(0))
    if (record.kind() == PFH_KIND_MESSAGE) units.push_back(record.sequence());
  std::vector<uint64_t> expected = {100, 102, 103, 104};
  if (fill_first) expected.insert(expected.end(), {105, 101});
  else expected.insert(expected.end(), {101, 105});
  check(units == expected, name + ": order of the drained unit and the recovered one");
}

// A recovered fill whose last beat comes before the fill of the oldest gap has ended

void run_fill_end_after_recovered(bool fill_first) {
  std::string name = std::string("long fill end ") + (fill_first ? "before" : "after") + " the recovered fill";
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::pair<unsigned, uint64_t> recovered = {pfh::kSourceRecovery, 0x1000 + 1915};
  std::vector<std::pair<unsigned, uint64_t>> order = {{0, 0x1000 + 1000}, {0, 0x1000 + 1100}, {1, 0x1000 + 1900},
                                                      {0, 0x1000 + 1800}};
  order.insert(order.begin() + (fill_first ? 4 : 3), recovered);
  std::set<std::pair<unsigned, uint64_t>> seen(order.begin(), order.end());
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> first_record;
  for (size_t k = 0; k < order.size(); ++k) first_record[order[k]] = {0, k};
  model.packets_seen(seen, {}, {}, first_record);
  configure(model, PFH_FEED_CTRL_PUBLISH, 500, 5000);

  // Unit 101 is published, then B's copy of 103 to 142 fills the gap in front of the held 143. The
  // recovered 101 has fully arrived 18 cycles before B's last beat.
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  model.advance_to(1650);
  send(model, 0, 143, 1, 1800);
  send(model, 1, 103, 40, 1900);
  recover(model, 101, 1, 1915);
  model.advance_to(2100);
  for (size_t k = model.records(0).size(); k > 0; --k) model.record_left(0);
  model.advance_to(3000);

  std::vector<uint64_t> units;
  for (const pfh::Record& record : model.records(0))
    if (record.kind() == PFH_KIND_MESSAGE) units.push_back(record.sequence());
  std::vector<uint64_t> expected = {100, 102};
  for (uint64_t unit = 103; unit < 143; ++unit) expected.push_back(unit);
  if (fill_first) expected.insert(expected.end(), {143, 101});
  else expected.insert(expected.end(), {101, 143});
  check(units == expected, name + ": order of the drained unit and the recovered one");
}

// An abandon deadline of a published gap that acts before the fill of the oldest gap has ended

void run_fill_end_after_abandon(bool record_first) {
  std::string name = std::string("fill end ") + (record_first ? "after" : "before") + " an abandon deadline";
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  pfh::Record abandon = expected_inserted(PFH_KIND_ABANDON, PFH_CAUSE_ABANDON, 101, 1);
  pfh::Record drained = expected_message(0, 105, 0, 1800);
  std::vector<pfh::Record> order = {expected_message(0, 100, 0, 1000),
                                    expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1),
                                    expected_message(0, 102, 0, 1100), expected_message(0, 103, 0, 1700),
                                    expected_message(1, 104, 0, 1900)};
  order.push_back(record_first ? abandon : drained);
  order.push_back(record_first ? drained : abandon);
  std::set<std::pair<unsigned, uint64_t>> seen;
  std::map<std::pair<unsigned, uint64_t>, std::pair<unsigned, uint64_t>> first_record;
  for (size_t k = 0; k < order.size(); ++k) {
    if (order[k].kind() != PFH_KIND_MESSAGE) continue;
    std::pair<unsigned, uint64_t> key = {order[k].source(), order[k].time()};
    seen.insert(key);
    first_record[key] = {0, k};
  }
  model.packets_seen(seen, {}, {}, first_record);
  model.records_seen(0, in_epoch(order));
  configure(model, PFH_FEED_CTRL_PUBLISH, 500, 850);

  // Unit 101 is published and falls due for abandon at 1957, while B's fill of 104 lost on A ends
  // at the latest when its record leaves at 2000
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  model.advance_to(1650);
  send(model, 0, 103, 1, 1700);
  send(model, 0, 105, 1, 1800);
  send(model, 1, 104, 1, 1900);
  model.advance_to(2000);
  for (size_t k = model.records(0).size(); k > 0; --k) model.record_left(0);
  model.advance_to(3000);
  expect_records(model, order, name + ": abandoned-gap record against the drained unit");
}

void test_fill_end() {
  std::printf("fill end\n");
  run_fill_end(true);
  run_fill_end(false);
  run_fill_end_after_recovered(true);
  run_fill_end_after_recovered(false);
  run_fill_end_after_abandon(true);
  run_fill_end_after_abandon(false);
}

// Session change while the fill of the oldest gap is in flight

void test_session_during_fill() {
  std::printf("session change during a fill\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.session = true;
  configure(model, 0, 3000, 6000, options);

  // Unit 101 lost on A, 102 and 103 held, B's long copy of 101 fills while A starts session 2
  send(model, 0, 100, 1, 1000, false, 1);
  send(model, 0, 102, 1, 1100, false, 1);
  send(model, 0, 103, 1, 1200, false, 1);
  std::vector<uint8_t> fill = frame(payload(101, messages(101, 1), 1));
  std::vector<uint64_t> slow;
  for (size_t k = 0; k < (fill.size() + 7) / 8; ++k) slow.push_back(1400 + 40 * k);
  model.line_frame(1, fill, slow, false, 0x1000 + 1400);
  std::vector<uint8_t> bytes = frame(payload(5, messages(5, 1), 2));
  model.line_frame(0, bytes, beats(bytes.size(), 1403), false, 0x1000 + 1403);
  model.advance_to(3000);
  std::vector<unsigned> kinds;
  for (const pfh::Record& record : model.records(0)) kinds.push_back(record.kind());
  std::vector<unsigned> expected = {PFH_KIND_MESSAGE, PFH_KIND_MESSAGE, PFH_KIND_MESSAGE, PFH_KIND_MESSAGE,
                                    PFH_KIND_SESSION, PFH_KIND_MESSAGE};
  check(kinds == expected, "old session drains behind the fill before the session record");
  check_value(model.session(0), 2, "new session current");
  check_value(model.held_blocks(0), 0, "nothing held");
}

// A fill of the oldest gap with a frame error while a drain may be under way

// Line 1 fills 101 and the run behind it drains with its records still out,
// then line 1's copy of 106 carries a frame error. Variants: 0 the block
// stored it (no record), 1 it emitted it, 2 no drain was under way, 3 it was
// decided long before its last byte with fewer than DRAIN_THRESHOLD blocks
// held, 4 the same with DRAIN_THRESHOLD 2.
void run_fill_frame_error(int variant) {
  const char* names[] = {"stored by the block", "emitted by the block", "without a drain",
                         "below DRAIN_THRESHOLD", "at DRAIN_THRESHOLD 2"};
  std::string name = std::string("fill frame error, ") + names[variant];
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{1, 0x1000 + 1400}, {pfh::kSourceRecovery, 0x1000 + 2600}};
  for (uint64_t start : {1000, 1100, 1200, 1300, 1500, 2000}) seen.insert({0, 0x1000 + start});
  if (variant == 1) seen.insert({1, 0x1000 + 2300});
  model.packets_seen(seen);
  if (variant == 4) model.write_reg(PFH_REG_DRAIN_THRESHOLD(0), 2);
  configure(model, 0, 100000, 200000);

  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 4; ++k) send(model, 0, 102 + k, 1, 1100 + 100 * k);
  send(model, 1, 101, 1, 1400);
  model.advance_to(1490);
  size_t left = 0;
  if (variant == 2)
    for (; left < model.records(0).size(); ++left) model.record_left(0);
  send(model, 0, 107, 1, 2000);

  // The last beat of the slow copy comes 200 cycles after its header
  std::vector<uint8_t> bytes = frame(payload(106, messages(106, 1)));
  std::vector<uint64_t> cycles = beats(bytes.size(), 2300);
  if (variant >= 3) cycles.back() += 200;
  model.line_frame(1, bytes, cycles, true, 0x1000 + 2300);

  // The records out leave before the recovered copy of 106 arrives
  model.advance_to(2550);
  for (; left < model.records(0).size(); ++left) model.record_left(0);
  recover(model, 106, 1, 2600);
  model.advance_to(3000);

  bool lost = variant == 0 || variant == 4;
  unsigned errors = 0;
  std::vector<uint64_t> units;
  for (const pfh::Record& record : model.records(0)) {
    errors += record.kind() == PFH_KIND_ERROR;
    if (record.kind() == PFH_KIND_MESSAGE) units.push_back(record.sequence());
  }
  check_value(errors, lost ? 0 : 1, name + ": frame error records");
  check(units == std::vector<uint64_t>({100, 101, 102, 103, 104, 105, 106, 107}), name + ": units in order");
  bool recovered_fill = !model.records(0).empty() && model.records(0).size() >= 2 &&
                        model.records(0)[model.records(0).size() - 2].source() == PFH_SOURCE_RECOVERY &&
                        model.records(0)[model.records(0).size() - 2].flags() == PFH_FLAG_RECOVERED;
  check(recovered_fill, name + ": recovered copy fills 106 with the recovered flag");
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 0, name + ": no gap record");
  check_value(model.warnings().size(), 0, name + ": no warning");
}

void test_fill_frame_error() {
  std::printf("fill frame error behind a drain\n");
  for (int variant = 0; variant < 5; ++variant) run_fill_frame_error(variant);
}

// A fill stored behind a drain that crosses HIGH_WATER declares the next gap

void test_fill_quota() {
  std::printf("fill behind a drain crosses the high-water mark\n");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{1, 0x1000 + 1400}, {1, 0x1000 + 2000}};
  for (uint64_t start : {1000, 1100, 1200, 1300, 1500, 1600, 1700, 1800, 1900}) seen.insert({0, 0x1000 + start});
  model.packets_seen(seen, {{0, 110}}, {{{0, 110}, {0, 0x1000 + 1800}}});
  Options options;
  options.quota = 12;
  options.high_water = 4;
  configure(model, 0, 100000, 200000, options);

  // Line 0 loses 101, 105 and 110. Line 1 fills 101, whose held run drains
  // with its records still out, then fills 105 while 106 to 109 and 111 are held.
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 3; ++k) send(model, 0, 102 + k, 1, 1100 + 100 * k);
  send(model, 1, 101, 1, 1400);
  for (unsigned k = 0; k < 4; ++k) send(model, 0, 106 + k, 1, 1500 + 100 * k);
  send(model, 0, 111, 1, 1900);
  send(model, 1, 105, 1, 2000);
  send(model, 1, 110, 1, 2200);
  model.advance_to(3000);

  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000), expected_message(1, 101, 0, 1400)};
  for (unsigned k = 0; k < 3; ++k) expected.push_back(expected_message(0, 102 + k, 0, 1100 + 100 * k));
  expected.push_back(expected_message(1, 105, 0, 2000));
  for (unsigned k = 0; k < 4; ++k) expected.push_back(expected_message(0, 106 + k, 0, 1500 + 100 * k));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 110, 1));
  expected.push_back(expected_message(0, 111, 0, 1900));
  expect_records(model, expected, "stored fill drains its run, then the quota gap record");
  check_value(model.source_counters(1)[PFH_CNT_LATE], 1, "line 1's copy of the given-up unit is late");
  check_value(model.warnings().size(), 0, "fill quota: no warning");
}

// A fill of a gap that a quota declaration publishes while that declaration
// waits for an in-order packet in flight

void test_waiting_publication_fill() {
  std::printf("fill of a gap published by a waiting declaration\n");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.quota = 4;
  options.high_water = 2;
  configure(model, PFH_FEED_CTRL_PUBLISH, 100000, 200000, options);

  // Line 0 sends 100, then 101 to 110 with its last beat 2,000 cycles late
  send(model, 0, 100, 1, 1000);
  std::vector<uint8_t> bytes = frame(payload(101, messages(101, 10)));
  std::vector<uint64_t> cycles = beats(bytes.size(), 1100);
  cycles.back() += 2000;
  model.line_frame(0, bytes, cycles, false, 0x1000 + 1100);

  // Line 1 skips 111 and stores 112 to 114, whose last store crosses HIGH_WATER, then fills 111
  for (unsigned k = 0; k < 3; ++k) send(model, 1, 112 + k, 1, 1200 + 100 * k);
  send(model, 1, 111, 1, 1600);
  model.advance_to(4000);

  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000)};
  for (unsigned i = 0; i < 10; ++i) expected.push_back(expected_message(0, 101 + i, i, 1100));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 111, 1));
  pfh::Record fill = expected_message(1, 111, 0, 1600, PFH_FLAG_OUT_OF_ORDER);
  if (!pfh::choice::kWaitingPublicationFillAtDecision) expected.push_back(fill);
  for (unsigned k = 0; k < 3; ++k) expected.push_back(expected_message(1, 112 + k, 0, 1200 + 100 * k));
  if (pfh::choice::kWaitingPublicationFillAtDecision) expected.push_back(fill);
  expect_records(model, expected,
                 pfh::choice::kWaitingPublicationFillAtDecision ? "fill at its decision, behind the declared run"
                                                                : "fill right behind the declaration's record");
}

// A fill that waits for its last byte behind a drain while its hold deadline falls due

void run_fill_wait_deadline(bool requested) {
  std::string name = std::string("fill wait across the hold deadline, ") +
                     (requested ? "request seen" : "no request seen");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{1, 0x1000 + 1400}, {1, 0x1000 + 2300}};
  for (uint64_t start : {1000, 1100, 1180, 1260, 1340, 1500}) seen.insert({0, 0x1000 + start});
  model.packets_seen(seen);
  if (requested) model.requests_seen(0, {{0, 106, 1, 1507 + 1000 + 10}});
  model.write_reg(PFH_REG_DRAIN_THRESHOLD(0), 2);
  configure(model, 0, 1000, 100000);

  // Line 1 fills 101 and the run behind it drains with its records out, then
  // line 0 loses 106 and line 1's copy of it ends 400 cycles after its header
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 4; ++k) send(model, 0, 102 + k, 1, 1100 + 80 * k);
  send(model, 1, 101, 1, 1400);
  send(model, 0, 107, 1, 1500);
  std::vector<uint8_t> bytes = frame(payload(106, messages(106, 1)));
  std::vector<uint64_t> cycles = beats(bytes.size(), 2300);
  cycles.back() += 400;
  model.line_frame(1, bytes, cycles, false, 0x1000 + 2300);
  model.advance_to(3200);

  std::vector<uint64_t> units;
  for (const pfh::Record& record : model.records(0))
    if (record.kind() == PFH_KIND_MESSAGE) units.push_back(record.sequence());
  check(units == std::vector<uint64_t>({100, 101, 102, 103, 104, 105, 106, 107}), name + ": units in order");
  bool request = model.requests(0).size() == 1 && model.requests(0).front() == pfh::Request{0, 0, 106, 1};
  check(request == requested, name + ": request of 106 only while the fill waits");
  check_value(model.warnings().size(), requested ? 0 : 1, name + ": warnings");
}

void test_fill_wait_deadline() {
  std::printf("fill wait across a deadline\n");
  run_fill_wait_deadline(true);
  run_fill_wait_deadline(false);
}

// Frame of ten 120-byte messages from first, 20 store blocks
std::vector<uint8_t> large_frame(uint64_t first) {
  std::vector<std::vector<uint8_t>> large;
  for (unsigned k = 0; k < 10; ++k) {
    std::vector<uint8_t> body(120, 0);
    body[0] = 120;
    body[1] = 0x41;
    for (unsigned b = 0; b < 4; ++b) body[2 + b] = uint8_t((first + k) >> (8 * b));
    large.push_back(body);
  }
  return frame(payload(first, large));
}

// A fill behind a drain that does not fit in the quota is emitted, never dropped

void test_fill_over_quota() {
  std::printf("fill behind a drain over the quota\n");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{1, 0x1000 + 1300}, {1, 0x1000 + 1600}};
  for (uint64_t start : {1000, 1100, 1500}) seen.insert({0, 0x1000 + start});
  model.packets_seen(seen);
  Options options;
  options.quota = 4;
  options.high_water = 0;
  configure(model, 0, 100000, 200000, options);

  // Line 1 fills 101 and 102 drains with its record out, then line 1's copy
  // of 94 to 103 fills 103 with more blocks than the quota
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  send(model, 1, 101, 1, 1300);
  send(model, 0, 104, 1, 1500);
  std::vector<uint8_t> bytes = large_frame(94);
  model.line_frame(1, bytes, beats(bytes.size(), 1600), false, 0x1000 + 1600);
  model.advance_to(2200);

  expect_records(model,
                 {expected_message(0, 100, 0, 1000), expected_message(1, 101, 0, 1300),
                  expected_message(0, 102, 0, 1100), expected_message(1, 103, 9, 1600),
                  expected_message(0, 104, 0, 1500)},
                 "fill over the quota emitted behind the drain");
  check_value(model.feed_counters(0)[PFH_CNT_DROPPED], 0, "fill over the quota not dropped");
  check_value(model.warnings().size(), 0, "fill over the quota: no warning");
}

// The blocks of a stored out-of-order fill count at a later store decision

void test_fill_blocks_counted() {
  std::printf("stored out-of-order fill blocks\n");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{1, 0x1000 + 1900}};
  for (uint64_t start : {1000, 1100, 1800, 2000, 2100}) seen.insert({0, 0x1000 + start});
  model.packets_seen(seen, {{0, 104}}, {{{0, 104}, {1, 0x1000 + 1900}}});
  Options options;
  options.quota = 20;
  options.high_water = 4;
  configure(model, PFH_FEED_CTRL_PUBLISH, 500, 100000, options);

  // Unit 101 is published at its hold deadline and 102 drains with its record out
  send(model, 0, 100, 1, 1000);
  send(model, 0, 102, 1, 1100);
  model.advance_to(1650);
  send(model, 0, 103, 1, 1800);

  // Line 1's copy of 92 to 101 takes 20 blocks
  std::vector<uint8_t> bytes = large_frame(92);
  model.line_frame(1, bytes, beats(bytes.size(), 1900), false, 0x1000 + 1900);

  // Line 0 loses 104, and the store of 106 meets the mark only with the fill's blocks
  send(model, 0, 105, 1, 2000);
  send(model, 0, 106, 1, 2100);
  model.advance_to(2450);

  std::vector<pfh::Record> expected = {
      expected_message(0, 100, 0, 1000), expected_inserted(PFH_KIND_GAP, PFH_CAUSE_HOLD_EXPIRY, 101, 1),
      expected_message(0, 102, 0, 1100), expected_message(0, 103, 0, 1800),
      expected_message(1, 101, 9, 1900, PFH_FLAG_OUT_OF_ORDER),
      expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 104, 1), expected_message(0, 105, 0, 2000),
      expected_message(0, 106, 0, 2100)};
  expect_records(model, expected, "fill blocks count against the quota until its records leave");
  check_value(model.warnings().size(), 0, "fill blocks: no warning");
}

// A fill of the oldest gap stored behind a drain that ends short at its drain

void run_stored_fill_short(bool stored) {
  std::string name = std::string("stored fill ends short, ") + (stored ? "stored by the block" : "emitted by the block");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  std::set<std::pair<unsigned, uint64_t>> seen = {{1, 0x1000 + 1500}, {1, 0x1000 + 1700}};
  for (uint64_t start : {1000, 1100, 1200, 1300, 1400}) seen.insert({0, 0x1000 + start});
  if (!stored) seen.insert({{0, 0x1000 + 1600}, {pfh::kSourceRecovery, 0x1000 + 1800}});
  model.packets_seen(seen);
  configure(model, 0, 3000, 6000);

  // Line 1 fills 101 and the run behind it drains with its records out, then
  // line 0 loses 106 and stores 107, and line 1's copy of 106 runs past its end
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 4; ++k) send(model, 0, 102 + k, 1, 1100 + 100 * k);
  send(model, 1, 101, 1, 1500);
  send(model, 0, 107, 1, 1600);
  std::vector<uint8_t> long_length = {40, 0x41, 0, 0, 0, 0};
  send_payload(model, 1, payload(106, {long_length}), 1700);

  // The recovered copy of 106 is decided before the fill's records leave
  recover(model, 106, 1, 1800);
  model.advance_to(2000);
  for (size_t k = model.records(0).size(); k > 0; --k) model.record_left(0);
  model.advance_to(10000);

  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000), expected_message(1, 101, 0, 1500)};
  for (unsigned k = 0; k < 4; ++k) expected.push_back(expected_message(0, 102 + k, 0, 1100 + 100 * k));
  expected.push_back(expected_error(1, PFH_CAUSE_LEN_PAST_END, 106, 1700, 106, 1));
  if (stored) {
    expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 106, 2));
  } else {
    expected.push_back(expected_message(PFH_SOURCE_RECOVERY, 106, 0, 1800, PFH_FLAG_RECOVERED));
    expected.push_back(expected_message(0, 107, 0, 1600));
  }
  expect_records(model, expected, name + ": records");
  size_t requests = stored ? 1 : 0;
  bool request = model.requests(0).size() == requests &&
                 (!stored || model.requests(0).front() == pfh::Request{0, 0, 106, 2});
  check(request, name + ": request of the given-back units only when stored");
  check_value(model.source_counters(pfh::kSourceRecovery)[PFH_CNT_DUPLICATES], stored ? 1 : 0,
              name + ": recovered copy is a duplicate only when stored");
  check_value(model.warnings().size(), 0, name + ": no warning");
}

void test_stored_fill_short() {
  std::printf("stored fill ends short\n");
  run_stored_fill_short(true);
  run_stored_fill_short(false);
}

// The first packet stored behind a new gap crosses the high-water mark

void run_quota_own_gap(uint32_t policy) {
  std::string name = std::string("quota declares the packet's own gap, ") + (policy ? "publish" : "stall");
  pfh::Model model(pfh::Build::small());
  Options options;
  options.quota = 22;
  options.high_water = 4;
  configure(model, policy, 100000, 200000, options);

  // Line 0 loses 101, and 102 to 111 take 20 blocks, leaving 2 of the quota free
  send(model, 0, 100, 1, 1000);
  std::vector<uint8_t> bytes = large_frame(102);
  model.line_frame(0, bytes, beats(bytes.size(), 1100), false, 0x1000 + 1100);
  model.advance_to(3000);

  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000),
                                       expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 101, 1)};
  for (unsigned k = 0; k < 10; ++k) expected.push_back(expected_message(0, 102 + k, k, 1100));
  expect_records(model, expected, name + ": gap record ahead of the packet");
  check_value(model.held_blocks(0), 0, name + ": nothing held");
  check_value(model.warnings().size(), 0, name + ": no warning");
}

void test_quota_own_gap() {
  std::printf("quota declares the packet's own gap\n");
  run_quota_own_gap(0);
  run_quota_own_gap(PFH_FEED_CTRL_PUBLISH);
}

// A quota declaration due while a drained packet will end short acts on the units it gives back

void run_quota_give_back(bool block_record) {
  std::string name = std::string("quota declaration behind a short end, ") +
                     (block_record ? "crossing taken from the block" : "crossing on the model's count");
  pfh::Model model(pfh::Build::small());
  model.follow_record_output();
  const unsigned behind = block_record ? 3 : 5;
  std::set<std::pair<unsigned, uint64_t>> seen = {{0, 0x1000 + 1000}};
  for (unsigned k = 0; k < 5; ++k) seen.insert({0, 0x1000 + 1100 + 100 * k});
  for (unsigned k = 0; k < behind; ++k) seen.insert({0, 0x1000 + 1800 + 100 * k});
  if (block_record)
    model.packets_seen(seen, {{0, 106}}, {{{0, 106}, {0, 0x1000 + 1500}}});
  else
    model.packets_seen(seen);
  Options options;
  options.quota = 8;
  options.high_water = 4;
  configure(model, 0, 3000, 6000, options);

  // Line 0 loses 101, and the store of 106 declares it. 106's message runs past its payload.
  send(model, 0, 100, 1, 1000);
  for (unsigned k = 0; k < 4; ++k) send(model, 0, 102 + k, 1, 1100 + 100 * k);
  std::vector<uint8_t> broken = payload(106, messages(106, 1));
  broken[12] = 14;
  send_payload(model, 0, broken, 1500);
  send(model, 0, 107, 1, 1600);

  // With the drain's records still out, line 0 loses 108 and stores behind it
  for (unsigned k = 0; k < behind; ++k) send(model, 0, 109 + k, 1, 1800 + 100 * k);
  send(model, 1, 108, 1, 2500);
  model.advance_to(2600);
  check_value(model.source_counters(1)[PFH_CNT_LATE], 1, name + ": copy of the named gap late");
  check(model.requests(0).empty(), name + ": no request yet");

  // Release the output, so 106 ends short and gives back 106 and 107
  for (size_t k = model.records(0).size(); k > 0; --k) model.record_left(0);
  model.advance_to(12000);
  std::vector<pfh::Record> expected = {expected_message(0, 100, 0, 1000),
                                       expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 101, 1)};
  for (unsigned k = 0; k < 4; ++k) expected.push_back(expected_message(0, 102 + k, 0, 1100 + 100 * k));
  expected.push_back(expected_error(0, PFH_CAUSE_LEN_PAST_END, 106, 1500, 106, 1));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_QUOTA, 106, 2));
  expected.push_back(expected_inserted(PFH_KIND_GAP, PFH_CAUSE_ABANDON, 108, 1));
  for (unsigned k = 0; k < behind; ++k) expected.push_back(expected_message(0, 109 + k, 0, 1800 + 100 * k));
  expect_records(model, expected, name + ": quota record for the given-back units, abandon for 108");
  check_value(model.requests(0).size(), 1, name + ": one request");
  if (!model.requests(0).empty()) {
    check_value(model.requests(0).front().first, 108, name + ": request names 108");
    check_value(model.requests(0).front().count, 1, name + ": request of one unit");
  }
  check_value(model.feed_counters(0)[PFH_CNT_GAPS], 3, name + ": gap records");
  check_value(model.held_blocks(0), 0, name + ": nothing held");
}

void test_quota_give_back() {
  std::printf("quota declaration behind a short end\n");
  run_quota_give_back(false);
  run_quota_give_back(true);
}

int main() {
  test_converter();
  test_engine();
  test_registers();
  test_two_lines();
  test_frame_error();
  test_gap(0, true);
  test_gap(0, false);
  test_gap(PFH_FEED_CTRL_PUBLISH, true);
  test_gap(PFH_FEED_CTRL_PUBLISH, false);
  test_short_fills();
  test_stall_abandon_behind();
  test_publish_front(true);
  test_publish_front(false);
  test_stall_abandon_request();
  test_deadline_window();
  test_deadline_after_tail_wait();
  test_framing();
  test_short_length_field();
  test_zero_length_frame_error();
  test_feed_packets();
  test_per_packet();
  test_wrap();
  test_far_units();
  test_half_range_gap();
  test_half_range_run();
  test_half_range_one();
  test_half_range_far(false);
  test_half_range_far(true);
  test_half_range_moved();
  test_half_range_publish();
  test_half_range_inflight();
  test_half_range_pending();
  test_boundary_fill();
  test_boundary_abandon();
  test_gap_table();
  test_quota();
  test_quota_late_copy();
  test_quota_publish_request();
  test_session();
  test_bank_swap();
  test_skew();
  test_reset();
  test_reset_remainder();
  test_ranges();
  test_split();
  test_two_feeds();
  test_store_wait();
  test_length_fields();
  test_give_back();
  test_full_table_give_back();
  test_full_table_requested_give_back();
  test_pending_session_copies();
  test_session_end_wait();
  test_session_end_window();
  test_pending_session_gap();
  test_header_order_one_cycle();
  test_defer_order();
  test_order_freedom();
  test_session_extension();
  test_session_first_seq();
  test_waiting_publication_fill();
  test_drain_copies();
  test_disable();
  test_remembered_ranges();
  test_tail_wait_order();
  test_out_of_order_wait();
  test_filter();
  test_drain_frame_error();
  test_session_during_fill();
  test_redecision_window();
  test_late_short_end();
  test_early_short_end();
  test_quota_after();
  test_early_end_in_block();
  test_fill_end();
  test_fill_frame_error();
  test_fill_quota();
  test_fill_blocks_counted();
  test_stored_fill_short();
  test_quota_own_gap();
  test_quota_give_back();
  test_fill_over_quota();
  test_fill_wait_deadline();
  for (uint32_t seed = 1; seed <= 3; ++seed) {
    test_random(seed, 0);
    test_random(seed, PFH_FEED_CTRL_PUBLISH);
  }
  for (uint32_t seed = 1; seed <= 2; ++seed) test_random_large(seed);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
