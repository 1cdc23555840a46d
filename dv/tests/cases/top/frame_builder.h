#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace nt {

constexpr uint16_t TPID_CTAG = 0x8100;
constexpr uint16_t TPID_STAG = 0x88A8;

struct VlanTag {
  uint16_t tpid = TPID_CTAG;
  int pcp = 0;
  int dei = 0;
  int vid = 0;
};

// station address of a test host behind port p, index n
uint64_t station_mac(int port, int index = 0);

// IPv4 UDP frame of exactly `length` bytes without FCS, carrying `id` at the start of the payload
std::vector<uint8_t> udp_frame(uint64_t destination, uint64_t source, int length, uint64_t id,
                               const std::vector<VlanTag> &tags = {});

// frame of any length (runts too) with an ethertype outside the parsed set
std::vector<uint8_t> raw_frame(uint64_t destination, uint64_t source, int length, uint64_t id);

void put_mac(std::vector<uint8_t> &frame, size_t offset, uint64_t mac);

}  // namespace nt
