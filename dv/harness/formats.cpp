// Team wire formats

#include "formats.h"

extern "C" {
#include "pfh_regs.h"
}

uint32_t HeaderField::reg() const { return PFH_HDR_FIELD(offset, wide, big_endian, present); }

uint64_t HeaderField::read(const uint8_t *payload) const {
  unsigned bytes = wide ? 8 : 4;
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; ++i) {
    unsigned k = big_endian ? i : bytes - 1 - i;
    value = value << 8 | payload[offset + k];
  }
  return value;
}

uint32_t FeedFormat::framing_reg() const {
  return PFH_FRAMING(hdr_len, len_offset, len_width, len_big_endian, len_adjust);
}

uint32_t FeedFormat::msg_reg(uint32_t slot) const { return PFH_MSG(min_msg_len, slot); }

namespace {

FeedFormat make_bin64() {
  FeedFormat f;
  f.name = "bin64";
  f.microcode = "bin64.uc";
  f.per_packet = true;
  f.session = {0, false, true, true};
  f.sequence = {4, true, true, true};
  f.count = {12, false, true, true};
  f.hdr_len = 16;
  f.len_offset = 0;
  f.len_width = PFH_LEN_2BYTE;
  f.len_big_endian = true;
  f.min_msg_len = 24;
  return f;
}

FeedFormat make_le32() {
  FeedFormat f;
  f.name = "le32";
  f.microcode = "le32.uc";
  f.per_packet = false;
  f.session = {0, false, false, true};
  f.sequence = {4, false, false, true};
  f.count = {8, false, false, true};
  f.hdr_len = 12;
  f.len_offset = 0;
  f.len_width = PFH_LEN_1BYTE;
  f.len_big_endian = false;
  f.min_msg_len = 16;
  return f;
}

FeedFormat make_stopbit() {
  FeedFormat f;
  f.name = "stopbit";
  f.microcode = "stopbit.uc";
  f.per_packet = false;
  f.session = {0, false, false, true};
  f.sequence = {4, true, false, true};
  f.count = {12, false, false, true};
  f.hdr_len = 16;
  f.len_offset = 0;
  f.len_width = PFH_LEN_1BYTE;
  f.len_big_endian = false;
  f.min_msg_len = 4;
  return f;
}

const std::vector<FeedFormat> &formats() {
  static const std::vector<FeedFormat> table = {make_bin64(), make_le32(), make_stopbit()};
  return table;
}

}  // namespace

const FeedFormat *find_format(const std::string &name) {
  for (auto &format : formats())
    if (format.name == name) return &format;
  return nullptr;
}

// Session at 0, a 64-bit big-endian sequence at 4 and a 32-bit count at 12, in a 20-byte header
const FeedFormat &hdr20_format() {
  static const FeedFormat format = [] {
    FeedFormat f = *find_format("bin64");
    f.name = "hdr20";
    f.per_packet = false;
    f.sequence = {4, true, true, true};
    f.count = {12, false, true, true};
    f.hdr_len = 20;
    return f;
  }();
  return format;
}

PayloadView view_payload(const FeedFormat &format, const std::vector<uint8_t> &payload) {
  PayloadView view;
  if (payload.size() < format.hdr_len) return view;
  view.header_ok = true;
  view.session = format.session.present ? format.session.read(payload.data()) : 0;
  view.sequence = format.sequence.read(payload.data());
  view.count = format.count.read(payload.data());

  // Walk the messages
  uint32_t offset = format.hdr_len;
  while (offset < payload.size()) {
    uint32_t length;
    if (format.len_width == PFH_LEN_FIXED) {
      length = format.len_adjust & 0xFF;
    } else {
      unsigned bytes = format.len_width == PFH_LEN_1BYTE ? 1 : format.len_width == PFH_LEN_2BYTE ? 2 : 4;
      if (offset + format.len_offset + bytes > payload.size()) return view;
      uint64_t field = 0;
      for (unsigned i = 0; i < bytes; ++i) {
        unsigned k = format.len_big_endian ? i : bytes - 1 - i;
        field = field << 8 | payload[offset + format.len_offset + k];
      }
      length = uint32_t(int64_t(field) + int8_t(format.len_adjust & 0xFF));
    }
    if (length == 0 || offset + length > payload.size()) return view;
    view.message_offset.push_back(offset);
    view.message_length.push_back(length);
    offset += length;
  }
  view.framing_ok = view.message_offset.size() == view.count;
  return view;
}
