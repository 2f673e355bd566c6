// Classic pcap reader

#pragma once

#include <cstdint>
#include <string>
#include <vector>

struct PcapFrame {
  uint64_t time_ns = 0;
  std::vector<uint8_t> bytes;
};

// Reads microsecond and nanosecond files of either byte order. Only link
// type 1 (Ethernet) is accepted. Returns false with a message on any fault.
bool read_pcap(const std::string &path, std::vector<PcapFrame> &frames, std::string &error);
