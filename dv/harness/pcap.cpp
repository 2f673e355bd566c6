// Classic pcap reader

#include "pcap.h"

#include <cstdio>
#include <memory>

namespace {

uint32_t load32(const uint8_t *p, bool swap) {
  uint32_t v = uint32_t(p[0]) | uint32_t(p[1]) << 8 | uint32_t(p[2]) << 16 | uint32_t(p[3]) << 24;
  if (swap) v = __builtin_bswap32(v);
  return v;
}

}  // namespace

bool read_pcap(const std::string &path, std::vector<PcapFrame> &frames, std::string &error) {
  std::unique_ptr<FILE, int (*)(FILE *)> file(fopen(path.c_str(), "rb"), fclose);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }

  // Check the global header
  uint8_t global[24];
  if (fread(global, 1, sizeof global, file.get()) != sizeof global) {
    error = path + ": short global header";
    return false;
  }
  uint32_t magic = load32(global, false);
  bool swap = false;
  bool nanoseconds = false;
  switch (magic) {
    case 0xA1B2C3D4u: break;
    case 0xD4C3B2A1u: swap = true; break;
    case 0xA1B23C4Du: nanoseconds = true; break;
    case 0x4D3CB2A1u: swap = true; nanoseconds = true; break;
    default:
      error = path + ": not a classic pcap file";
      return false;
  }
  uint32_t link_type = load32(global + 20, swap) & 0x0FFFFFFFu;
  if (link_type != 1) {
    error = path + ": link type " + std::to_string(link_type) + " is not Ethernet";
    return false;
  }

  // Read the records
  frames.clear();
  for (;;) {
    uint8_t record[16];
    size_t got = fread(record, 1, sizeof record, file.get());
    if (got == 0) break;
    if (got != sizeof record) {
      error = path + ": truncated record header";
      return false;
    }
    uint64_t seconds = load32(record, swap);
    uint64_t fraction = load32(record + 4, swap);
    uint32_t captured = load32(record + 8, swap);
    uint32_t original = load32(record + 12, swap);
    if (captured != original) {
      error = path + ": frame " + std::to_string(frames.size()) + " was cut at capture";
      return false;
    }
    PcapFrame frame;
    frame.time_ns = seconds * 1000000000ull + (nanoseconds ? fraction : fraction * 1000ull);
    frame.bytes.resize(captured);
    if (fread(frame.bytes.data(), 1, captured, file.get()) != captured) {
      error = path + ": truncated frame data";
      return false;
    }
    frames.push_back(std::move(frame));
  }
  return true;
}
