#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace nt {

// elapsed count: every cycle adds the time increment, and time sets and adjustments never touch it
class ElapsedCount {
 public:
  void reset(uint64_t increment);
  // the increment added from `cycle` on
  void set_increment(uint64_t cycle, uint64_t increment);
  // value at the start of `cycle` in 2^-32 ns
  unsigned __int128 at(uint64_t cycle) const;

 private:
  struct Segment {
    uint64_t cycle = 0;
    unsigned __int128 value = 0;
    uint64_t increment = 0;
  };
  std::vector<Segment> segments_;
};

// how the correction stage treats a frame
enum class TcAction {
  NONE,           // not a one-step event message on the event port, or not PTP
  ETHERNET,       // correction updated
  UDP_TRAILER,    // correction updated, the two trailing octets keep the UDP checksum
  UDP_CLEAR,      // IPv4 without the trailing octets: correction updated, checksum cleared
  UDP_NO_UPDATE,  // IPv6 without the trailing octets: sent unchanged and counted
};

struct PtpLocation {
  bool found = false;
  bool udp = false;
  bool ipv6 = false;
  size_t message = 0;
  size_t udp_header = 0;
  size_t udp_end = 0;
  uint16_t udp_port = 0;
  int message_type = -1;
  bool two_step = false;
  int message_length = 0;
};

// found as the receive side parses the frame
PtpLocation locate_ptp(const std::vector<uint8_t> &frame);
// the same message after the editor moved it by `shift` bytes
PtpLocation moved(const PtpLocation &where, long shift);
TcAction tc_action(const std::vector<uint8_t> &frame, const PtpLocation &where);

// adds `residence` (2^-16 ns) to the correction field and keeps the UDP checksum as the action requires
TcAction tc_patch(std::vector<uint8_t> &frame, const PtpLocation &where, uint64_t residence);

// elapsed stamps as carried with a frame: 32 bits of nanoseconds and 16 of fraction, the offset on the nanoseconds
uint64_t elapsed_stamp(unsigned __int128 count, int32_t offset_ns);
// residence in 2^-16 ns, modulo 2^48
uint64_t tc_residence(uint64_t ingress_stamp, uint64_t egress_stamp, int32_t tx_offset_ns);

int64_t correction_of(const std::vector<uint8_t> &frame, const PtpLocation &where);

}  // namespace nt
