#include "nt_model_tc.h"

namespace nt {

namespace {

constexpr uint16_t ETHERTYPE_CTAG = 0x8100;
constexpr uint16_t ETHERTYPE_STAG = 0x88A8;
constexpr uint16_t ETHERTYPE_RTAG = 0xF1C1;
constexpr uint16_t ETHERTYPE_PTP = 0x88F7;
constexpr uint16_t ETHERTYPE_IPV4 = 0x0800;
constexpr uint16_t ETHERTYPE_IPV6 = 0x86DD;
constexpr int RTAG_BYTES = 6;
constexpr int IP_PROTOCOL_UDP = 17;
constexpr int IPV6_HEADER = 40;
constexpr int IPV6_EXT_LIMIT = 4;
constexpr int UDP_HEADER = 8;
constexpr uint16_t PTP_EVENT_PORT = 319;
constexpr uint16_t PTP_GENERAL_PORT = 320;
constexpr size_t CORRECTION = 8;
constexpr int TRAILER_BYTES = 2;
// a shorter message keeps its trailer, though its correction is updated
constexpr int MIN_TRAILER_MESSAGE = 44;
constexpr uint64_t STAMP_MASK = (1ull << 48) - 1;

uint16_t be16(const std::vector<uint8_t> &data, size_t offset) {
  if (offset + 2 > data.size()) return 0;
  return static_cast<uint16_t>(data[offset] << 8 | data[offset + 1]);
}

bool ipv6_extension(int next) {
  return next == 0 || next == 43 || next == 44 || next == 60;
}

uint32_t add_words(uint32_t sum, const std::vector<uint8_t> &data, size_t offset, size_t length) {
  for (size_t i = 0; i < length; i += 2) sum += be16(data, offset + i);
  return sum;
}

}  // namespace

// elapsed count

void ElapsedCount::reset(uint64_t increment) {
  segments_.assign(1, Segment{0, 0, increment});
}

void ElapsedCount::set_increment(uint64_t cycle, uint64_t increment) {
  unsigned __int128 value = at(cycle);
  while (!segments_.empty() && segments_.back().cycle >= cycle) segments_.pop_back();
  segments_.push_back(Segment{cycle, value, increment});
}

unsigned __int128 ElapsedCount::at(uint64_t cycle) const {
  for (auto segment = segments_.rbegin(); segment != segments_.rend(); ++segment) {
    if (segment->cycle <= cycle)
      return segment->value + static_cast<unsigned __int128>(cycle - segment->cycle) * segment->increment;
  }
  return 0;
}

// the parse of the receive side: an outer C- or S-tag, a second C-tag, an R-TAG, IPv4 options and up to four
// IPv6 extension headers, UDP to port 319 or 320
PtpLocation locate_ptp(const std::vector<uint8_t> &frame) {
  PtpLocation where;
  size_t offset = 12;
  uint16_t ethertype = be16(frame, offset);
  if (ethertype == ETHERTYPE_CTAG || ethertype == ETHERTYPE_STAG) {
    offset += 4;
    ethertype = be16(frame, offset);
    if (ethertype == ETHERTYPE_CTAG) {
      offset += 4;
      ethertype = be16(frame, offset);
    }
  }
  if (ethertype == ETHERTYPE_RTAG) {
    offset += RTAG_BYTES;
    ethertype = be16(frame, offset);
  }
  offset += 2;

  if (ethertype == ETHERTYPE_PTP) {
    where.message = offset;
  } else if (ethertype == ETHERTYPE_IPV4 || ethertype == ETHERTYPE_IPV6) {
    size_t udp = 0;
    if (ethertype == ETHERTYPE_IPV4) {
      if (offset + 20 > frame.size() || (frame[offset] >> 4) != 4 || (frame[offset] & 0xF) < 5) return where;
      if ((be16(frame, offset + 6) & 0x1FFF) != 0 || frame[offset + 9] != IP_PROTOCOL_UDP) return where;
      udp = offset + 4 * (frame[offset] & 0xF);
    } else {
      if (offset + IPV6_HEADER > frame.size() || (frame[offset] >> 4) != 6) return where;
      int next = frame[offset + 6];
      udp = offset + IPV6_HEADER;
      for (int skipped = 0; skipped < IPV6_EXT_LIMIT && ipv6_extension(next); skipped++) {
        if (udp + 8 > frame.size()) return where;
        if (next == 44 && (be16(frame, udp + 2) & 0xFFF8) != 0) return where;
        size_t length = next == 44 ? 8 : 8 * (static_cast<size_t>(frame[udp + 1]) + 1);
        next = frame[udp];
        udp += length;
      }
      if (next != IP_PROTOCOL_UDP) return where;
      where.ipv6 = true;
    }
    uint16_t port = be16(frame, udp + 2);
    if (udp + UDP_HEADER > frame.size() || (port != PTP_EVENT_PORT && port != PTP_GENERAL_PORT)) return where;
    where.udp = true;
    where.udp_port = port;
    where.udp_header = udp;
    where.udp_end = udp + be16(frame, udp + 4);
    where.message = udp + UDP_HEADER;
  } else {
    return where;
  }
  // a frame that ends before the end of the correction field is sent unchanged
  if (where.message + CORRECTION + 8 > frame.size()) return PtpLocation();
  where.found = true;
  where.message_type = frame[where.message] & 0xF;
  where.two_step = (frame[where.message + 6] >> 1) & 1;
  where.message_length = be16(frame, where.message + 2);
  return where;
}

PtpLocation moved(const PtpLocation &where, long shift) {
  PtpLocation result = where;
  if (!where.found) return result;
  result.message = static_cast<size_t>(static_cast<long>(where.message) + shift);
  if (where.udp) {
    result.udp_header = static_cast<size_t>(static_cast<long>(where.udp_header) + shift);
    result.udp_end = static_cast<size_t>(static_cast<long>(where.udp_end) + shift);
  }
  return result;
}

TcAction tc_action(const std::vector<uint8_t> &frame, const PtpLocation &where) {
  if (!where.found || where.message + CORRECTION + 8 > frame.size()) return TcAction::NONE;
  if (where.udp && where.udp_port != PTP_EVENT_PORT) return TcAction::NONE;
  if (where.message_type > 3 || where.two_step) return TcAction::NONE;
  if (!where.udp) return TcAction::ETHERNET;
  bool trailer = where.udp_end - where.udp_header == static_cast<size_t>(where.message_length) + UDP_HEADER + TRAILER_BYTES;
  if (trailer) return TcAction::UDP_TRAILER;
  return where.ipv6 ? TcAction::UDP_NO_UPDATE : TcAction::UDP_CLEAR;
}

int64_t correction_of(const std::vector<uint8_t> &frame, const PtpLocation &where) {
  uint64_t value = 0;
  for (size_t i = 0; i < 8; i++) value = value << 8 | frame[where.message + CORRECTION + i];
  return static_cast<int64_t>(value);
}

TcAction tc_patch(std::vector<uint8_t> &frame, const PtpLocation &where, uint64_t residence) {
  TcAction action = tc_action(frame, where);
  if (action == TcAction::NONE || action == TcAction::UDP_NO_UPDATE) return action;
  size_t field = where.message + CORRECTION;
  int64_t old_words = add_words(0, frame, field, 8);
  uint64_t corrected = static_cast<uint64_t>(correction_of(frame, where)) + residence;
  for (size_t i = 0; i < 8; i++) frame[field + i] = static_cast<uint8_t>(corrected >> (56 - 8 * i));
  int64_t new_words = add_words(0, frame, field, 8);

  if (action == TcAction::UDP_CLEAR) {
    frame[where.udp_header + 6] = 0;
    frame[where.udp_header + 7] = 0;
  } else if (action == TcAction::UDP_TRAILER) {
    // the first octet is the high one when the trailer sits on a word boundary of the datagram
    size_t trailer = where.message + static_cast<size_t>(where.message_length);
    if (where.message_length < MIN_TRAILER_MESSAGE || trailer + TRAILER_BYTES > frame.size()) return action;
    bool even = (where.message_length & 1) == 0;
    size_t high = even ? trailer : trailer + 1;
    size_t low = even ? trailer + 1 : trailer;
    int64_t value = frame[high] << 8 | frame[low];
    int64_t adjusted = ((value + old_words - new_words) % 0xFFFF + 0xFFFF) % 0xFFFF;
    if (adjusted == 0) adjusted = 0xFFFF;
    frame[high] = static_cast<uint8_t>(adjusted >> 8);
    frame[low] = static_cast<uint8_t>(adjusted);
  }
  return action;
}

uint64_t elapsed_stamp(unsigned __int128 count, int32_t offset_ns) {
  uint64_t stamp = static_cast<uint64_t>(count >> 16) & STAMP_MASK;
  return (stamp + (static_cast<uint64_t>(static_cast<int64_t>(offset_ns)) << 16)) & STAMP_MASK;
}

uint64_t tc_residence(uint64_t ingress_stamp, uint64_t egress_stamp, int32_t tx_offset_ns) {
  uint64_t offset = static_cast<uint64_t>(static_cast<int64_t>(tx_offset_ns)) << 16;
  return (egress_stamp + offset - ingress_stamp) & STAMP_MASK;
}

}  // namespace nt
