// Ethernet, IPv4 and UDP header parse

#pragma once

#include <cstdint>
#include <vector>

struct ParsedFrame {
  bool ipv4 = false;
  bool udp = false;
  bool checksum_ok = false;
  unsigned vlan_tags = 0;
  uint32_t destination = 0;
  uint16_t port = 0;
  uint32_t payload_offset = 0;
  uint32_t payload_length = 0;
};

inline ParsedFrame parse_frame(const std::vector<uint8_t> &bytes) {
  ParsedFrame parsed;
  auto load16 = [&](size_t offset) { return uint16_t(bytes[offset] << 8 | bytes[offset + 1]); };

  // Skip up to two VLAN tags
  size_t offset = 12;
  if (bytes.size() < offset + 2) return parsed;
  uint16_t type = load16(offset);
  while ((type == 0x8100 || type == 0x88A8) && parsed.vlan_tags < 2 && bytes.size() >= offset + 6) {
    offset += 4;
    ++parsed.vlan_tags;
    type = load16(offset);
  }
  offset += 2;
  if (type != 0x0800 || bytes.size() < offset + 20 || bytes[offset] >> 4 != 4) return parsed;

  // IPv4 header
  size_t header = (bytes[offset] & 0xF) * 4u;
  if (header < 20 || bytes.size() < offset + header) return parsed;
  parsed.ipv4 = true;
  uint32_t sum = 0;
  for (size_t i = 0; i < header; i += 2) sum += load16(offset + i);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  parsed.checksum_ok = sum == 0xFFFF;
  parsed.destination = uint32_t(load16(offset + 16)) << 16 | load16(offset + 18);
  uint16_t total = load16(offset + 2);
  bool fragment = (load16(offset + 6) & 0x3FFF) != 0;
  if (bytes[offset + 9] != 17 || fragment || total < header + 8) return parsed;

  // UDP header
  size_t udp = offset + header;
  if (bytes.size() < udp + 8) return parsed;
  uint16_t length = load16(udp + 4);
  if (length < 8 || length > total - header) return parsed;
  parsed.port = load16(udp + 2);
  parsed.payload_offset = uint32_t(udp + 8);
  parsed.payload_length = length - 8u;
  parsed.udp = bytes.size() >= parsed.payload_offset + parsed.payload_length;
  return parsed;
}
