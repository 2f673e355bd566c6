// Team wire formats

#pragma once

#include <cstdint>
#include <string>
#include <vector>

// Header field as programmed in HDR_SESSION, HDR_SEQ and HDR_COUNT
struct HeaderField {
  uint32_t offset = 0;
  bool wide = false;
  bool big_endian = false;
  bool present = true;
  uint32_t reg() const;
  uint64_t read(const uint8_t *payload) const;
};

struct FeedFormat {
  std::string name;
  std::string microcode;  // file under dv/tests/cases
  bool per_packet = false;
  HeaderField session, sequence, count;
  uint32_t hdr_len = 0;
  uint32_t len_offset = 0;
  uint32_t len_width = 0;
  bool len_big_endian = false;
  uint32_t len_adjust = 0;
  uint32_t min_msg_len = 0;

  uint32_t framing_reg() const;
  uint32_t msg_reg(uint32_t slot) const;
};

const FeedFormat *find_format(const std::string &name);
const FeedFormat &hdr20_format();

// Message boundaries found by walking a payload the way the framing
// registers describe. Stops at the first framing fault.
struct PayloadView {
  bool header_ok = false;
  uint64_t session = 0;
  uint64_t sequence = 0;
  uint64_t count = 0;
  std::vector<uint32_t> message_offset;
  std::vector<uint32_t> message_length;
  bool framing_ok = false;
};

PayloadView view_payload(const FeedFormat &format, const std::vector<uint8_t> &payload);
