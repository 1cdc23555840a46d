#include "ptp_frames.h"

#include <algorithm>

namespace nt {

namespace {

constexpr uint16_t ETHERTYPE_IPV4 = 0x0800;
constexpr uint16_t ETHERTYPE_IPV6 = 0x86DD;
constexpr uint16_t ETHERTYPE_PTP = 0x88F7;
constexpr int IPV4_HEADER = 20;
constexpr int UDP_HEADER = 8;
constexpr int IP_PROTOCOL_UDP = 17;
constexpr int HEADER_LENGTH = 34;
constexpr uint16_t TLV_ORGANIZATION_EXTENSION = 0x0003;
constexpr size_t MIN_FRAME = 60;

void put16(std::vector<uint8_t> &frame, uint16_t value) {
  frame.push_back(static_cast<uint8_t>(value >> 8));
  frame.push_back(static_cast<uint8_t>(value));
}

void put_bytes(std::vector<uint8_t> &frame, uint64_t value, int count) {
  for (int shift = 8 * (count - 1); shift >= 0; shift -= 8) frame.push_back(static_cast<uint8_t>(value >> shift));
}

int control_field(int message_type) {
  switch (message_type) {
    case ptp::SYNC: return 0;
    case ptp::DELAY_REQ: return 1;
    case ptp::FOLLOW_UP: return 2;
    case ptp::DELAY_RESP: return 3;
    case ptp::MANAGEMENT: return 4;
    default: return 5;
  }
}

std::vector<uint8_t> ptp_message(const PtpFrameSpec &spec) {
  int length = ptp_base_length(spec.message_type) + spec.tlv_bytes;
  std::vector<uint8_t> message;
  message.push_back(static_cast<uint8_t>(spec.message_type & 0xF));
  message.push_back(2);
  put16(message, static_cast<uint16_t>(length));
  message.push_back(0);
  message.push_back(0);
  put16(message, spec.two_step ? 0x0200 : 0x0000);
  put_bytes(message, static_cast<uint64_t>(spec.correction), 8);
  put_bytes(message, 0, 4);
  put_bytes(message, 0x020000FFFE000000ull | (spec.source & 0xFFFFFF), 8);
  put16(message, 1);
  put16(message, spec.sequence);
  message.push_back(static_cast<uint8_t>(control_field(spec.message_type)));
  message.push_back(spec.message_type == ptp::DELAY_REQ || spec.message_type == ptp::PDELAY_REQ ? 0x7F : 0);

  // body: a timestamp, then whatever the type carries, with recognisable values
  uint32_t seed = static_cast<uint32_t>(spec.sequence) * 2654435761u + static_cast<uint32_t>(spec.message_type);
  while (static_cast<int>(message.size()) < ptp_base_length(spec.message_type)) {
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    message.push_back(static_cast<uint8_t>(seed));
  }
  // seconds in the first timestamp fit in 48 bits and nanoseconds stay under 10^9
  message[HEADER_LENGTH] = 0;
  message[HEADER_LENGTH + 6] &= 0x1F;

  // a management message is a GET with the empty management TLV
  if (spec.message_type == ptp::MANAGEMENT) {
    const uint8_t tail[] = {0, 0, 0, 0, 0x00, 0x01, 0x00, 0x02, 0x00, 0x00};
    std::copy(tail, tail + sizeof(tail), message.end() - sizeof(tail));
  }

  if (spec.tlv_bytes >= 10) {
    put16(message, TLV_ORGANIZATION_EXTENSION);
    put16(message, static_cast<uint16_t>(spec.tlv_bytes - 4));
    put_bytes(message, 0x0080C2, 3);
    put_bytes(message, 0x000001, 3);
    for (int i = 10; i < spec.tlv_bytes; i++) message.push_back(static_cast<uint8_t>(i));
  }
  return message;
}

uint32_t sum_words(const uint8_t *data, size_t length, uint32_t sum) {
  for (size_t i = 0; i + 1 < length; i += 2) sum += static_cast<uint32_t>(data[i] << 8 | data[i + 1]);
  if (length & 1) sum += static_cast<uint32_t>(data[length - 1] << 8);
  return sum;
}

uint16_t fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(sum);
}

}  // namespace

int ptp_base_length(int message_type) {
  switch (message_type) {
    case ptp::SYNC:
    case ptp::DELAY_REQ:
    case ptp::FOLLOW_UP:
    case ptp::SIGNALING: return 44;
    case ptp::ANNOUNCE: return 64;
    default: return 54;
  }
}

bool ptp_event(int message_type) {
  return message_type <= ptp::PDELAY_RESP;
}

std::vector<uint8_t> ptp_frame(const PtpFrameSpec &spec) {
  std::vector<uint8_t> frame(12);
  put_mac(frame, 0, spec.destination);
  put_mac(frame, 6, spec.source);
  for (const VlanTag &tag : spec.tags) {
    put16(frame, tag.tpid);
    put16(frame, static_cast<uint16_t>(tag.pcp << 13 | tag.dei << 12 | (tag.vid & 0xFFF)));
  }
  std::vector<uint8_t> message = ptp_message(spec);
  if (spec.transport == PtpTransport::ETHERNET) {
    put16(frame, ETHERTYPE_PTP);
    frame.insert(frame.end(), message.begin(), message.end());
    if (frame.size() < MIN_FRAME) frame.resize(MIN_FRAME, 0);
    return frame;
  }

  std::vector<uint8_t> payload = message;
  for (int i = 0; i < spec.trailer; i++)
    payload.push_back(static_cast<uint8_t>(i < 2 ? spec.trailer_value >> (8 - 8 * i) : 0));
  uint16_t udp_length = static_cast<uint16_t>(UDP_HEADER + payload.size());
  uint16_t port = spec.udp_port ? spec.udp_port : ptp_event(spec.message_type) ? ptp::EVENT_PORT : ptp::GENERAL_PORT;
  bool ipv6 = spec.transport == PtpTransport::IPV6;

  uint8_t source_address[16] = {};
  uint8_t destination_address[16] = {};
  size_t address_bytes = ipv6 ? 16 : 4;
  if (ipv6) {
    source_address[0] = 0xFE;
    source_address[1] = 0x80;
    for (int i = 0; i < 6; i++) source_address[10 + i] = static_cast<uint8_t>(spec.source >> (40 - 8 * i));
    destination_address[0] = 0xFF;
    destination_address[1] = 0x0E;
    destination_address[14] = 0x01;
    destination_address[15] = 0x81;
  } else {
    source_address[0] = 10;
    source_address[1] = 4;
    source_address[2] = static_cast<uint8_t>(spec.source >> 8);
    source_address[3] = static_cast<uint8_t>(spec.source);
    destination_address[0] = 224;
    destination_address[1] = 0;
    destination_address[2] = 1;
    destination_address[3] = 129;
  }

  // IPv4 options of no-operations, or an IPv6 hop-by-hop header holding one PadN option
  size_t extension = static_cast<size_t>(spec.ip_extension ? (ipv6 ? 8 : 4 * spec.ip_extension) : 0);
  size_t ip_start = frame.size() + 2;
  if (ipv6) {
    put16(frame, ETHERTYPE_IPV6);
    frame.insert(frame.end(), {0x60, 0x00, 0x00, 0x00});
    put16(frame, static_cast<uint16_t>(extension + udp_length));
    frame.push_back(extension ? 0 : IP_PROTOCOL_UDP);
    frame.push_back(1);
  } else {
    put16(frame, ETHERTYPE_IPV4);
    frame.push_back(static_cast<uint8_t>(0x45 + extension / 4));
    frame.push_back(0);
    put16(frame, static_cast<uint16_t>(IPV4_HEADER + extension + udp_length));
    put16(frame, spec.sequence);
    frame.insert(frame.end(), {0x00, 0x00, 0x01, IP_PROTOCOL_UDP, 0x00, 0x00});
  }
  frame.insert(frame.end(), source_address, source_address + address_bytes);
  frame.insert(frame.end(), destination_address, destination_address + address_bytes);
  if (ipv6 && extension) {
    frame.insert(frame.end(), {IP_PROTOCOL_UDP, 0x00, 0x01, 0x04, 0x00, 0x00, 0x00, 0x00});
  } else if (extension) {
    frame.insert(frame.end(), extension, 0x01);
  }
  if (!ipv6) {
    size_t header = IPV4_HEADER + extension;
    uint16_t header_sum = static_cast<uint16_t>(~fold(sum_words(&frame[ip_start], header, 0)));
    frame[ip_start + 10] = static_cast<uint8_t>(header_sum >> 8);
    frame[ip_start + 11] = static_cast<uint8_t>(header_sum);
  }

  size_t udp_start = frame.size();
  put16(frame, port);
  put16(frame, port);
  put16(frame, udp_length);
  put16(frame, 0);
  frame.insert(frame.end(), payload.begin(), payload.end());

  if (!spec.zero_checksum) {
    uint32_t sum = sum_words(source_address, address_bytes, 0);
    sum = sum_words(destination_address, address_bytes, sum);
    sum += IP_PROTOCOL_UDP + udp_length;
    sum = sum_words(&frame[udp_start], udp_length, sum);
    uint16_t checksum = static_cast<uint16_t>(~fold(sum));
    if (checksum == 0) checksum = 0xFFFF;
    frame[udp_start + 6] = static_cast<uint8_t>(checksum >> 8);
    frame[udp_start + 7] = static_cast<uint8_t>(checksum);
  }
  if (frame.size() < MIN_FRAME) frame.resize(MIN_FRAME, 0);
  return frame;
}

}  // namespace nt
