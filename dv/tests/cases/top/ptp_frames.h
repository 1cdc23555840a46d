#pragma once

#include <cstdint>
#include <vector>

#include "frame_builder.h"

namespace nt {

namespace ptp {
constexpr int SYNC = 0x0;
constexpr int DELAY_REQ = 0x1;
constexpr int PDELAY_REQ = 0x2;
constexpr int PDELAY_RESP = 0x3;
constexpr int FOLLOW_UP = 0x8;
constexpr int DELAY_RESP = 0x9;
constexpr int PDELAY_RESP_FOLLOW_UP = 0xA;
constexpr int ANNOUNCE = 0xB;
constexpr int SIGNALING = 0xC;
constexpr int MANAGEMENT = 0xD;
constexpr uint16_t EVENT_PORT = 319;
constexpr uint16_t GENERAL_PORT = 320;
constexpr int CORRECTION_OFFSET = 8;
constexpr uint64_t MULTICAST = 0x011B19000000ull;
}  // namespace ptp

enum class PtpTransport { ETHERNET, IPV4, IPV6 };

struct PtpFrameSpec {
  uint64_t destination = ptp::MULTICAST;
  uint64_t source = 0;
  std::vector<VlanTag> tags;
  PtpTransport transport = PtpTransport::ETHERNET;
  int message_type = ptp::SYNC;
  bool two_step = false;
  int64_t correction = 0;
  uint16_t sequence = 0;
  // TLV octets appended to the message and counted in messageLength
  int tlv_bytes = 0;
  // octets after the message inside the UDP payload, and their value
  int trailer = 0;
  uint16_t trailer_value = 0;
  bool zero_checksum = false;
  // UDP ports; zero takes 319 for event messages and 320 for general ones
  uint16_t udp_port = 0;
  // IPv4 option words (1 to 10), or for IPv6 any non-zero value for one hop-by-hop header
  int ip_extension = 0;
};

// message length of the PTP message alone, without TLVs
int ptp_base_length(int message_type);
bool ptp_event(int message_type);

// the whole frame without FCS, padded to 60 bytes; UDP checksums are computed unless `zero_checksum`
std::vector<uint8_t> ptp_frame(const PtpFrameSpec &spec);

}  // namespace nt
