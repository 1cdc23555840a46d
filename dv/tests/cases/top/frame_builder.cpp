#include "frame_builder.h"

namespace nt {

namespace {

constexpr uint16_t ETHERTYPE_IPV4 = 0x0800;
constexpr uint16_t ETHERTYPE_LOCAL = 0x88B5;
constexpr uint16_t UDP_SOURCE_PORT = 50000;
constexpr uint16_t UDP_DESTINATION_PORT = 50001;
constexpr int IPV4_HEADER = 20;
constexpr int UDP_HEADER = 8;

void put16(std::vector<uint8_t> &frame, uint16_t value) {
  frame.push_back(static_cast<uint8_t>(value >> 8));
  frame.push_back(static_cast<uint8_t>(value));
}

void put64(std::vector<uint8_t> &frame, uint64_t value) {
  for (int shift = 56; shift >= 0; shift -= 8) frame.push_back(static_cast<uint8_t>(value >> shift));
}

void fill_payload(std::vector<uint8_t> &frame, size_t length, uint64_t id) {
  uint32_t state = static_cast<uint32_t>(id * 2654435761u) | 1;
  while (frame.size() < length) {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    frame.push_back(static_cast<uint8_t>(state));
  }
}

}  // namespace

uint64_t station_mac(int port, int index) {
  return 0x020000000000ull | static_cast<uint64_t>(index & 0xFFFF) << 8 | static_cast<uint64_t>(port);
}

void put_mac(std::vector<uint8_t> &frame, size_t offset, uint64_t mac) {
  for (int i = 0; i < 6; i++) frame[offset + i] = static_cast<uint8_t>(mac >> (40 - 8 * i));
}

std::vector<uint8_t> udp_frame(uint64_t destination, uint64_t source, int length, uint64_t id,
                               const std::vector<VlanTag> &tags) {
  std::vector<uint8_t> frame(12);
  put_mac(frame, 0, destination);
  put_mac(frame, 6, source);
  for (const VlanTag &tag : tags) {
    put16(frame, tag.tpid);
    put16(frame, static_cast<uint16_t>(tag.pcp << 13 | tag.dei << 12 | (tag.vid & 0xFFF)));
  }
  put16(frame, ETHERTYPE_IPV4);

  size_t ip_start = frame.size();
  int ip_length = length - static_cast<int>(ip_start);
  uint16_t total = static_cast<uint16_t>(ip_length);
  frame.insert(frame.end(), {0x45, 0x00});
  put16(frame, total);
  put16(frame, static_cast<uint16_t>(id));
  frame.insert(frame.end(), {0x40, 0x00, 0x40, 17, 0x00, 0x00});
  frame.insert(frame.end(), {10, 0, static_cast<uint8_t>(source), 1});
  frame.insert(frame.end(), {10, 0, static_cast<uint8_t>(destination), 2});
  uint32_t sum = 0;
  for (int i = 0; i < IPV4_HEADER; i += 2) sum += frame[ip_start + i] << 8 | frame[ip_start + i + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  frame[ip_start + 10] = static_cast<uint8_t>(~sum >> 8);
  frame[ip_start + 11] = static_cast<uint8_t>(~sum);

  put16(frame, UDP_SOURCE_PORT);
  put16(frame, UDP_DESTINATION_PORT);
  put16(frame, static_cast<uint16_t>(ip_length - IPV4_HEADER));
  put16(frame, 0);
  put64(frame, id);
  fill_payload(frame, static_cast<size_t>(length), id);
  return frame;
}

std::vector<uint8_t> raw_frame(uint64_t destination, uint64_t source, int length, uint64_t id) {
  std::vector<uint8_t> frame(12);
  put_mac(frame, 0, destination);
  put_mac(frame, 6, source);
  put16(frame, ETHERTYPE_LOCAL);
  put64(frame, id);
  fill_payload(frame, static_cast<size_t>(length), id);
  frame.resize(static_cast<size_t>(length));
  return frame;
}

}  // namespace nt
