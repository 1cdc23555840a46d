#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>

#include "bench.h"
#include "frame_builder.h"
#include "ptp_frames.h"
#include "stream_frames.h"
#include "top_capture.h"
#include "top_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int TAGGED_VID = 20;
constexpr int OUTER_VID = 100;
constexpr int EXPRESS_PCP = 6;
constexpr int PREEMPTABLE_PCP = 1;
constexpr uint8_t PREEMPTABLE_CLASSES = 0x0F;
constexpr uint64_t SCALED_NS = 1ull << 16;
constexpr uint32_t TRIMMED_FRAC = 0x8F5C3E20;
constexpr uint32_t RETRIMMED_FRAC = 0x8F5C1000;

uint64_t next_payload_id = 0x7000000;
uint16_t next_sequence = 1;

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
    bench.add_static(station_mac(port), TAGGED_VID, static_cast<uint16_t>(1u << port));
  }
  bench.write_vlan(TAGGED_VID, static_cast<uint16_t>((1u << NUM_PORTS) - 1), 0);
}

int64_t random_correction(Bench &bench) {
  std::uniform_int_distribution<int> kind(0, 6);
  std::uniform_int_distribution<uint64_t> any;
  switch (kind(bench.random)) {
    case 0: return 0;
    case 1: return static_cast<int64_t>(any(bench.random) & 0xFFFFFFFFFFull);
    // a carry out of the low words, or through all of them
    case 2: return static_cast<int64_t>(0x0000FFFFFFFF0000ull | (any(bench.random) & 0xFFFF));
    case 3: return -static_cast<int64_t>(any(bench.random) & 0xFFFFFFFFull);
    case 4: return static_cast<int64_t>(0xFFFFFFFFFFFF0000ull | (any(bench.random) & 0xFFFF));
    // every word near all ones, so the sums of the trailer adjustment fold twice
    case 5: return static_cast<int64_t>(0xFFFEFFFFFFFEFFFFull | (any(bench.random) & 0x0001000000010000ull));
    default: return static_cast<int64_t>(any(bench.random));
  }
}

std::vector<VlanTag> tag_layout(int layout, int pcp) {
  switch (layout) {
    case 1: return {VlanTag{TPID_CTAG, pcp, 0, TAGGED_VID}};
    case 2: return {VlanTag{TPID_STAG, pcp, 0, OUTER_VID}, VlanTag{TPID_CTAG, pcp, 0, TAGGED_VID}};
    case 3: return {VlanTag{TPID_CTAG, pcp, 0, TAGGED_VID}, VlanTag{TPID_CTAG, 0, 0, 33}};
    default: return {};
  }
}

// ones' complement sum of the datagram and its pseudo header, written apart from the model
bool datagram_checksum_good(const std::vector<uint8_t> &frame, std::string &why) {
  size_t offset = 12;
  auto type_at = [&frame](size_t at) { return at + 2 <= frame.size() ? (frame[at] << 8 | frame[at + 1]) : 0; };
  while (type_at(offset) == 0x8100 || type_at(offset) == 0x88A8) offset += 4;
  if (type_at(offset) == 0xF1C1) offset += 6;
  int ethertype = type_at(offset);
  size_t ip = offset + 2;
  uint64_t sum = 0;
  auto add = [&sum, &frame](size_t from, size_t length) {
    for (size_t i = 0; i < length; i++) sum += (i & 1) ? frame[from + i] : frame[from + i] << 8;
  };
  size_t udp = 0;
  size_t udp_length = 0;
  if (ethertype == 0x0800) {
    udp = ip + 4 * (frame[ip] & 0xF);
    udp_length = static_cast<size_t>(frame[udp + 4] << 8 | frame[udp + 5]);
    if (frame[udp + 6] == 0 && frame[udp + 7] == 0) return true;
    add(ip + 12, 8);
  } else if (ethertype == 0x86DD) {
    udp = ip + 40;
    int next = frame[ip + 6];
    while (next == 0 || next == 43 || next == 60) {
      next = frame[udp];
      udp += 8 * (static_cast<size_t>(frame[udp + 1]) + 1);
    }
    udp_length = static_cast<size_t>(frame[udp + 4] << 8 | frame[udp + 5]);
    if (frame[udp + 6] == 0 && frame[udp + 7] == 0) {
      why = "zero UDP checksum over IPv6";
      return false;
    }
    add(ip + 8, 32);
  } else {
    return true;
  }
  if (udp + udp_length > frame.size()) {
    why = "UDP length past the frame";
    return false;
  }
  sum += 17 + udp_length;
  add(udp, udp_length);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  if (sum != 0xFFFF) {
    char text[64];
    snprintf(text, sizeof(text), "datagram sums to 0x%04llx", static_cast<unsigned long long>(sum));
    why = text;
    return false;
  }
  return true;
}

// what the tests gather from every corrected frame on the line
struct TcStats {
  std::map<TcAction, uint64_t> actions;
  uint64_t corrected = 0;
  uint64_t checked_datagrams = 0;
  uint64_t min_residence = ~0ull;
  uint64_t max_residence = 0;
  // per port, in line order: the correction field the model expects, or none
  std::vector<std::vector<std::pair<bool, int64_t>>> corrections = std::vector<std::vector<std::pair<bool, int64_t>>>(NUM_PORTS);
};

void watch_corrections(Bench &bench, TcStats &stats) {
  bench.on_egress = [&bench, &stats](const GmiiReceived &received, const TxFrame &matched) {
    stats.actions[matched.tc_action]++;
    bool ptp = matched.ptp.found;
    int64_t correction = ptp ? correction_of(received.data, matched.ptp) : 0;
    stats.corrections[received.port].push_back({ptp, correction});
    if (matched.tc_action != TcAction::NONE && matched.tc_action != TcAction::UDP_NO_UPDATE) {
      uint64_t residence = bench.model.residence(matched, received.start_cycle);
      stats.corrected++;
      stats.min_residence = std::min(stats.min_residence, residence);
      stats.max_residence = std::max(stats.max_residence, residence);
    }
    if (matched.ptp.udp) {
      std::string why;
      stats.checked_datagrams++;
      if (!datagram_checksum_good(received.data, why))
        bench.error("port " + std::to_string(received.port) + " frame " + std::to_string(matched.id) +
                    ": UDP checksum check failed, " + why);
    }
  };
}

void print_stats(const TcStats &stats) {
  static const char *const names[] = {"not corrected", "Ethernet", "UDP with trailer", "IPv4 checksum cleared",
                                      "IPv6 without trailer"};
  for (const auto &entry : stats.actions)
    printf("  %-22s %llu frames\n", names[static_cast<int>(entry.first)],
           static_cast<unsigned long long>(entry.second));
  if (stats.corrected)
    printf("  residence %.3f to %.3f ns over %llu corrected frames; %llu datagrams checked\n",
           static_cast<double>(stats.min_residence) / SCALED_NS, static_cast<double>(stats.max_residence) / SCALED_NS,
           static_cast<unsigned long long>(stats.corrected), static_cast<unsigned long long>(stats.checked_datagrams));
}

void require(Bench &bench, const TcStats &stats, TcAction action, uint64_t at_least, const char *what) {
  auto found = stats.actions.find(action);
  uint64_t count = found == stats.actions.end() ? 0 : found->second;
  if (count < at_least)
    bench.error(std::string(what) + ": " + std::to_string(count) + " frames, expected at least " +
                std::to_string(at_least));
}

// tshark reads back every correction field and checks every UDP checksum
void tshark_corrections(Bench &bench, const TcStats &stats) {
  const std::vector<std::string> fields = {"frame.number", "udp.checksum.status", "ptp.v2.correction.ns",
                                           "ptp.v2.correction.subns"};
  for (int port = 0; port < NUM_PORTS; port++) {
    const auto &expected = stats.corrections[port];
    if (expected.empty()) continue;
    std::string path = bench.monitors[port].capture.path();
    bench.monitors[port].capture.close();
    size_t index = 0;
    uint64_t compared = 0;
    uint64_t good_checksums = 0;
    auto check = [&](const std::vector<std::string> &values) {
      if (index >= expected.size()) {
        bench.error("tshark on " + path + ": more frames than delivered");
        return false;
      }
      const auto &want = expected[index++];
      // checksum status 0 is bad, 1 good, 3 absent (zero over IPv4) and 4 illegal (zero over IPv6)
      if (values[1] == "0" || values[1] == "4")
        bench.error("tshark on " + path + " frame " + values[0] + ": UDP checksum status " + values[1]);
      good_checksums += values[1] == "1";
      if (!want.first) return true;
      if (values[2].empty()) {
        bench.error("tshark on " + path + " frame " + values[0] + ": no correction field");
        return true;
      }
      int64_t nanoseconds = std::strtoll(values[2].c_str(), nullptr, 10);
      double subns = std::strtod(values[3].c_str(), nullptr);
      int64_t want_ns = want.second >> 16;
      double want_subns = static_cast<double>(want.second & 0xFFFF) / 65536.0;
      // tshark rounds the fraction as it prints it
      if (nanoseconds != want_ns || std::abs(subns - want_subns) > 1e-5)
        bench.error("tshark on " + path + " frame " + values[0] + ": correction " + values[2] + " ns + " + values[3] +
                    ", expected " + std::to_string(want_ns) + " ns + " + std::to_string(want_subns));
      compared++;
      return true;
    };
    if (!tshark_fields(bench, path, "", {"udp.check_checksum:TRUE"}, fields, check)) return;
    if (index != expected.size())
      bench.error("tshark on " + path + ": " + std::to_string(index) + " frames, " + std::to_string(expected.size()) +
                  " delivered");
    printf("  tshark: port %d, %llu correction fields compared, %llu UDP checksums good\n", port,
           static_cast<unsigned long long>(compared), static_cast<unsigned long long>(good_checksums));
  }
}

PtpFrameSpec ptp_spec(Bench &bench, int from, int to, int message_type, PtpTransport transport) {
  PtpFrameSpec spec;
  spec.destination = to < 0 ? ptp::MULTICAST : station_mac(to);
  spec.source = station_mac(from, 1);
  spec.transport = transport;
  spec.message_type = message_type;
  spec.sequence = next_sequence++;
  spec.correction = random_correction(bench);
  return spec;
}

// every message type, encapsulation and tag layout, with pushes, pops and rewrites on the way, behind
// long frames of other classes on busy ports, with the rate trimmed and changed and the time set and adjusted

void background(Bench &bench, int to, int count) {
  std::uniform_int_distribution<int> length(200, 1500);
  std::uniform_int_distribution<int> pcp(0, 7);
  for (int k = 0; k < count; k++) {
    int from = (to + 1 + k) % NUM_PORTS;
    if (from == to) from = (from + 1) % NUM_PORTS;
    bench.send(from, line_frame(udp_frame(station_mac(to), station_mac(from, 2), length(bench.random) - FCS_BYTES,
                                          next_payload_id++, {VlanTag{TPID_CTAG, pcp(bench.random), 0, 1}})));
  }
}

void test_tc(Bench &bench) {
  start(bench);
  TcStats stats;
  watch_corrections(bench, stats);
  bench.write(reg::TIME_INC_FRAC, TRIMMED_FRAC);

  // ports 0 and 2 send VID 1 tagged, so untagged frames get a tag pushed there; VID 20 leaves 1 and 3 untagged
  uint16_t all = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  bench.write_vlan(1, all, static_cast<uint16_t>(all & ~0x5u));
  bench.write_vlan(TAGGED_VID, all, 0xA);
  std::uniform_int_distribution<int> offset(-3000, 3000);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.write(reg::port(port, reg::RX_TS_OFFSET), static_cast<uint32_t>(offset(bench.random)));
    bench.write(reg::port(port, reg::TX_TS_OFFSET), static_cast<uint32_t>(offset(bench.random)));
  }

  const int types[] = {ptp::SYNC,      ptp::DELAY_REQ,  ptp::PDELAY_REQ, ptp::PDELAY_RESP, ptp::FOLLOW_UP,
                       ptp::DELAY_RESP, ptp::PDELAY_RESP_FOLLOW_UP, ptp::ANNOUNCE, ptp::SIGNALING, ptp::MANAGEMENT};
  const PtpTransport transports[] = {PtpTransport::ETHERNET, PtpTransport::IPV4, PtpTransport::IPV6};
  std::uniform_int_distribution<int> any_port(0, NUM_PORTS - 1);
  std::uniform_int_distribution<int> pcp(0, 7);
  std::uniform_int_distribution<int> coin(0, 1);
  std::uniform_int_distribution<int> tlv(0, 3);
  std::uniform_int_distribution<uint32_t> trailer_value(0, 0xFFFF);
  int round = 0;
  for (int layout = 0; layout < 4; layout++) {
    for (PtpTransport transport : transports) {
      for (int type : types) {
        for (int two_step = 0; two_step < 2; two_step++) {
          int to = any_port(bench.random);
          int from = (to + 1 + any_port(bench.random) % (NUM_PORTS - 1)) % NUM_PORTS;
          PtpFrameSpec spec = ptp_spec(bench, from, round % 5 == 4 ? -1 : to, type, transport);
          spec.two_step = two_step;
          spec.tags = tag_layout(layout, pcp(bench.random));
          spec.tlv_bytes = tlv(bench.random) == 0 ? 10 + 2 * tlv(bench.random) : 0;
          if (transport != PtpTransport::ETHERNET) {
            spec.trailer = coin(bench.random) ? 2 : 0;
            spec.trailer_value = static_cast<uint16_t>(trailer_value(bench.random));
            spec.zero_checksum = transport == PtpTransport::IPV4 && coin(bench.random);
          }
          if (round % 3 == 0) background(bench, to, 2);
          // an R-TAG behind the tags of every third frame, except behind an S-tag and a C-tag, which the
          // transmit side does not look through when a tag is pushed ahead of them
          std::vector<uint8_t> frame = ptp_frame(spec);
          if (round % 3 == 1 && layout != 2) frame = with_rtag(frame, static_cast<uint16_t>(round));
          bench.send(from, line_frame(frame));
          round++;

          // time sets, adjustments and a new rate while frames wait
          if (round == 60) {
            bench.write(reg::TIME_SET_NS, 999999000);
            bench.write(reg::TIME_SET_SEC_LO, 77);
            bench.write(reg::TIME_CMD, 1);
          }
          if (round == 120) bench.write(reg::TIME_INC_FRAC, RETRIMMED_FRAC);
          if (round == 150 || round == 200) {
            bench.write(reg::TIME_ADJUST_NS, static_cast<uint32_t>(round == 150 ? -700000 : 400000000));
            bench.write(reg::TIME_CMD, 2);
          }
          if (round == 180) {
            bench.write(reg::TIME_INC_NS, 3);
            bench.write(reg::TIME_INC_FRAC, 0);
          }
          if (round % 8 == 0) bench.run(200);
        }
      }
    }
  }
  bench.drain(DRAIN_LIMIT);

  // event messages to the general port and one-step Syncs from the host, directed and forwarded
  for (int type : {ptp::SYNC, ptp::DELAY_REQ}) {
    PtpFrameSpec spec = ptp_spec(bench, 1, 4 % NUM_PORTS, type, PtpTransport::IPV4);
    spec.trailer = 2;
    spec.udp_port = ptp::GENERAL_PORT;
    bench.send(1, line_frame(ptp_frame(spec)));
  }
  for (PtpTransport transport : transports) {
    HostTxFrame host;
    PtpFrameSpec spec = ptp_spec(bench, HOST_PORT, 2, ptp::SYNC, transport);
    spec.trailer = 2;
    host.data = ptp_frame(spec);
    bench.send_host(host);
    host.directed_mask = 0x8;
    spec.sequence = next_sequence++;
    host.data = ptp_frame(spec);
    bench.send_host(host);
  }
  bench.finish(DRAIN_LIMIT);

  printf("top_tc:\n");
  print_stats(stats);
  require(bench, stats, TcAction::ETHERNET, 20, "Ethernet one-step event messages corrected");
  require(bench, stats, TcAction::UDP_TRAILER, 10, "UDP one-step event messages with a trailer");
  require(bench, stats, TcAction::UDP_CLEAR, 3, "IPv4 one-step event messages without a trailer");
  require(bench, stats, TcAction::UDP_NO_UPDATE, 3, "IPv6 one-step event messages without a trailer");
  require(bench, stats, TcAction::NONE, 100, "PTP and other frames left alone");
  tshark_corrections(bench, stats);
}

// an S-tag, a C-tag and an R-TAG ahead of the message, with one more C-tag pushed on one port, none on another,
// on a third one more C-tag pushed and the R-TAG stripped, and on a fourth one more C-tag pushed and the R-TAG
// inserted, which rewrites the one the frame carries

// a null stream of its own, through an open gate 0, whose R-TAG is stripped on `strip_ports` and inserted on
// `insert_ports`
void strip_stream(Bench &bench, uint64_t destination, uint32_t handle, uint16_t strip_ports,
                  uint16_t insert_ports = 0) {
  constexpr uint32_t OPEN_ADMIN = 0x2;
  std::array<uint32_t, 8> gate{};
  gate[0] = OPEN_ADMIN;
  bench.table(TABLE_GATE, OP_WRITE, 0, gate);
  bench.write(reg::ID_KEY_CTRL, KEY_NULL);
  bench.write(reg::ID_KEY_PORTS, 0);
  bench.write(reg::ID_KEY_HANDLE, handle);
  std::array<uint32_t, 8> key{};
  key[0] = static_cast<uint32_t>(destination);
  key[1] = static_cast<uint32_t>(destination >> 32 & 0xFFFF) | 1u << 16;
  bench.table(TABLE_STREAM, OP_ADD, 0, key);
  std::array<uint32_t, 8> record{};
  record[4] = static_cast<uint32_t>(strip_ports) << 16 | insert_ports;
  bench.table(TABLE_STREAM, OP_WRITE, HANDLE_RECORD_BASE + handle, record);
}

void test_tc_rtag(Bench &bench) {
  start(bench);
  TcStats stats;
  watch_corrections(bench, stats);
  const int pushed = 2;
  const int plain = 3;
  const int stripped = 5;
  const int inserted = 6;
  uint16_t all = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  bench.write_vlan(1, all, static_cast<uint16_t>(all & ~(1u << pushed | 1u << stripped | 1u << inserted)));
  bench.write(reg::ID_PORT_CFG, KEY_NULL);
  strip_stream(bench, station_mac(stripped), 7, static_cast<uint16_t>(1u << stripped));
  strip_stream(bench, station_mac(inserted), 8, 0, static_cast<uint16_t>(1u << inserted));

  // R-TAGs behind the VLAN tags of every frame on the line, counted apart from the model
  std::array<int, NUM_PORTS> wrong{};
  auto corrections = bench.on_egress;
  bench.on_egress = [&, corrections](const GmiiReceived &received, const TxFrame &matched) {
    corrections(received, matched);
    const std::vector<uint8_t> &data = received.data;
    auto type_at = [&data](size_t at) { return at + 2 <= data.size() ? (data[at] << 8 | data[at + 1]) : 0; };
    size_t offset = 12;
    while (type_at(offset) == 0x8100 || type_at(offset) == 0x88A8) offset += 4;
    int tags = 0;
    for (; type_at(offset) == ETHERTYPE_RTAG; offset += RTAG_BYTES) tags++;
    int expected = received.port == stripped ? 0 : 1;
    if (tags != expected && wrong[received.port]++ < 3)
      bench.error("port " + std::to_string(received.port) + ": frame " + std::to_string(matched.id) + " leaves with " +
                  std::to_string(tags) + " R-TAGs behind its VLAN tags, expected " + std::to_string(expected));
  };
  for (int to : {pushed, plain, stripped, inserted}) {
    for (PtpTransport transport : {PtpTransport::ETHERNET, PtpTransport::IPV4, PtpTransport::IPV6}) {
      PtpFrameSpec spec = ptp_spec(bench, 0, to, ptp::SYNC, transport);
      spec.tags = tag_layout(2, 3);
      spec.trailer = transport == PtpTransport::ETHERNET ? 0 : 2;
      bench.send(0, line_frame(with_rtag(ptp_frame(spec), spec.sequence)));
      bench.run(100);
    }
  }
  // a frame the model cannot match is reported at once, so the drain need not wait long for it
  bench.drain(4000);
  bench.check_counters();
  bench.check_timestamps();
  printf("top_tc_rtag:\n");
  print_stats(stats);
  require(bench, stats, TcAction::ETHERNET, 4, "Ethernet Syncs behind an R-TAG");
  require(bench, stats, TcAction::UDP_TRAILER, 8, "UDP Syncs behind an R-TAG");
}

// design review S4: a one-step Sync received at 1,000,000 ns that stays 2,000 ns of elapsed count, with the time
// adjusted by -500 ns while it waits, gets 2,000 ns plus the port offsets and not 1,500 ns

struct S4Run {
  bool delivered = false;
  uint64_t residence_cycles = 0;
  int64_t correction_in = 0;
  int64_t correction_out = 0;
  int64_t time_of_day_ns = 0;
  uint64_t ingress_ns = 0;
};

constexpr int S4_IN = 0;
constexpr int S4_OUT = 3;
constexpr uint64_t S4_INGRESS_NS = 1000000;
constexpr uint64_t S4_RESIDENCE_NS = 2000;
// 2.5 ns a cycle, so that 2,000 ns is a whole number of cycles
constexpr uint32_t S4_INC_FRAC = 0x80000000u;
constexpr uint64_t S4_CYCLE_PS = 2500;
// long frames queued ahead of the Sync on the egress port, all received before it
constexpr int S4_BLOCKER_PORTS[] = {6, 1, 2, 5};
constexpr int S4_BLOCKER_LENGTH = 1800;
constexpr uint64_t S4_BLOCKER_LEAD = 270;

S4Run s4_attempt(Bench &bench, int short_blocker) {
  S4Run run;
  bench.drain(DRAIN_LIMIT);
  bench.run(50);

  // the time reaches 1,000,000 ns exactly 400 cycles after the set takes effect
  bench.write(reg::TIME_SET_NS, static_cast<uint32_t>(S4_INGRESS_NS - 400 * S4_CYCLE_PS / 1000));
  bench.write(reg::TIME_SET_SEC_LO, 5);
  bench.write(reg::TIME_CMD, 1);
  uint64_t ingress_cycle = bench.axil.write_cycle + 2 + 400;
  if (bench.cycle + S4_BLOCKER_LEAD + 20 > ingress_cycle) {
    bench.error("S4: the time set finished too late to place the Sync");
    return run;
  }

  // the first blocker is the short one, sized so that the Sync waits 2,000 ns
  while (bench.cycle + S4_BLOCKER_LEAD < ingress_cycle) bench.tick();
  for (int from : S4_BLOCKER_PORTS) {
    int length = from == S4_BLOCKER_PORTS[0] ? short_blocker : S4_BLOCKER_LENGTH;
    bench.send(from, line_frame(udp_frame(station_mac(S4_OUT), station_mac(from, 3), length - FCS_BYTES,
                                          next_payload_id++)));
  }
  while (bench.cycle < ingress_cycle) bench.tick();
  PtpFrameSpec spec = ptp_spec(bench, S4_IN, S4_OUT, ptp::SYNC, PtpTransport::ETHERNET);
  spec.correction = 0x123456789ll;
  run.correction_in = spec.correction;
  uint64_t id = bench.send(S4_IN, line_frame(ptp_frame(spec)));
  // times of day are taken as they pass, since a later change moves the model's time origin
  PtpTime in = bench.model.time_at(bench.cycle);
  PtpTime out;
  bench.on_egress = [&bench, &out, id](const GmiiReceived &received, const TxFrame &matched) {
    if (matched.id == id) out = bench.model.time_at(received.start_cycle);
  };

  // -500 ns once the Sync is queued behind the long frames
  bench.run(150);
  bench.write(reg::TIME_ADJUST_NS, static_cast<uint32_t>(-500));
  bench.write(reg::TIME_CMD, 2);
  bench.drain(DRAIN_LIMIT);

  bench.on_egress = nullptr;
  const Delivery *delivery = bench.delivery(id);
  if (!delivery) return run;
  uint64_t start = bench.sent[id].start_cycle;
  if (start != ingress_cycle) bench.error("S4: Sync started at cycle " + std::to_string(start));
  run.delivered = true;
  run.ingress_ns = in.nanoseconds;
  run.residence_cycles = delivery->start_cycle - start;
  run.time_of_day_ns = static_cast<int64_t>(out.seconds * NS_PER_SECOND + out.nanoseconds) -
                       static_cast<int64_t>(in.seconds * NS_PER_SECOND + in.nanoseconds);
  PtpLocation where = locate_ptp(delivery->expected.data);
  run.correction_out = correction_of(delivery->expected.data, where);
  return run;
}

// `blocker` starts from the length that held the last Sync 2,000 ns
void s4_case(Bench &bench, int32_t rx_offset, int32_t tx_offset, int &blocker) {
  bench.write(reg::port(S4_IN, reg::RX_TS_OFFSET), static_cast<uint32_t>(rx_offset));
  bench.write(reg::port(S4_OUT, reg::TX_TS_OFFSET), static_cast<uint32_t>(tx_offset));
  const uint64_t wanted_cycles = S4_RESIDENCE_NS * 1000 / S4_CYCLE_PS;
  // the Sync's wait grows by about a cycle for every four bytes of the short blocker, which the secant refines
  int previous_blocker = 0;
  int64_t previous_cycles = 0;
  S4Run run;
  for (int attempt = 0; attempt < 8; attempt++) {
    run = s4_attempt(bench, blocker);
    if (!run.delivered) {
      bench.error("S4: the Sync was not delivered");
      return;
    }
    printf("  attempt %d: short blocker %d bytes, residence %llu cycles\n", attempt, blocker,
           static_cast<unsigned long long>(run.residence_cycles));
    int64_t cycles = static_cast<int64_t>(run.residence_cycles);
    int64_t missing = static_cast<int64_t>(wanted_cycles) - cycles;
    if (missing == 0) break;
    double bytes_per_cycle = 4.0;
    if (attempt > 0 && cycles != previous_cycles)
      bytes_per_cycle = static_cast<double>(blocker - previous_blocker) / static_cast<double>(cycles - previous_cycles);
    previous_blocker = blocker;
    previous_cycles = cycles;
    int step = static_cast<int>(std::lround(bytes_per_cycle * static_cast<double>(missing)));
    if (step == 0) step = missing > 0 ? 1 : -1;
    blocker = std::max(64, std::min(S4_BLOCKER_LENGTH - 8, blocker + step));
  }
  if (run.residence_cycles != wanted_cycles) {
    bench.error("S4: no attempt held the Sync exactly 2,000 ns");
    return;
  }
  if (run.ingress_ns != S4_INGRESS_NS) bench.error("S4: Sync received at " + std::to_string(run.ingress_ns) + " ns");
  int64_t added = run.correction_out - run.correction_in;
  int64_t wanted = static_cast<int64_t>((S4_RESIDENCE_NS + tx_offset - rx_offset) * SCALED_NS);
  printf("S4 with RX_TS_OFFSET %d and TX_TS_OFFSET %d: time of day moved %lld ns, correction grew by %.4f ns\n",
         rx_offset, tx_offset, static_cast<long long>(run.time_of_day_ns), static_cast<double>(added) / SCALED_NS);
  if (run.time_of_day_ns != static_cast<int64_t>(S4_RESIDENCE_NS) - 500)
    bench.error("S4: the time of day moved " + std::to_string(run.time_of_day_ns) + " ns, not 1,500");
  if (added != wanted)
    bench.error("S4: correction grew by " + std::to_string(added) + " scaled ns, expected " + std::to_string(wanted));
}

void test_tc_s4(Bench &bench) {
  start(bench);
  bench.write(reg::TIME_INC_FRAC, S4_INC_FRAC);
  int blocker = 1400;
  s4_case(bench, 0, 0, blocker);
  s4_case(bench, 37, -120, blocker);
  s4_case(bench, -250, 400, blocker);
  bench.finish(DRAIN_LIMIT);
}

// design review R11: the four UDP cases, with tshark and an independent checksum over every datagram

void test_tc_udp(Bench &bench) {
  start(bench);
  TcStats stats;
  watch_corrections(bench, stats);
  bench.write(reg::TIME_INC_FRAC, TRIMMED_FRAC);
  std::uniform_int_distribution<int> offset(-2000, 2000);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.write(reg::port(port, reg::RX_TS_OFFSET), static_cast<uint32_t>(offset(bench.random)));
    bench.write(reg::port(port, reg::TX_TS_OFFSET), static_cast<uint32_t>(offset(bench.random)));
  }

  std::uniform_int_distribution<int> any_port(0, NUM_PORTS - 1);
  std::uniform_int_distribution<int> pcp(0, 7);
  std::uniform_int_distribution<int> layout(0, 2);
  std::uniform_int_distribution<uint32_t> trailer_value(0, 0xFFFF);
  const int types[] = {ptp::SYNC, ptp::DELAY_REQ, ptp::PDELAY_REQ, ptp::PDELAY_RESP};
  // IPv4 with trailer, IPv4 with trailer and zero checksum, IPv4 without trailer (with and without a checksum),
  // IPv6 with and without trailer
  struct UdpCase {
    PtpTransport transport;
    int trailer;
    bool zero_checksum;
  };
  const UdpCase cases[] = {{PtpTransport::IPV4, 2, false}, {PtpTransport::IPV4, 2, true},
                           {PtpTransport::IPV4, 0, false}, {PtpTransport::IPV4, 0, true},
                           {PtpTransport::IPV6, 2, false}, {PtpTransport::IPV6, 0, false}};
  // fewer rounds on the minimum build, which is compiled without optimization
  const int rounds = NUM_PORTS == 8 ? 8 : 4;
  for (int round = 0; round < rounds; round++) {
    for (const UdpCase &udp : cases) {
      for (int type : types) {
        int to = any_port(bench.random);
        int from = (to + 1 + any_port(bench.random) % (NUM_PORTS - 1)) % NUM_PORTS;
        PtpFrameSpec spec = ptp_spec(bench, from, to, type, udp.transport);
        spec.tags = tag_layout(layout(bench.random), pcp(bench.random));
        spec.trailer = udp.trailer;
        spec.zero_checksum = udp.zero_checksum;
        // trailers at the edges of the ones' complement range, and TLVs that make the message length odd
        uint32_t value = trailer_value(bench.random);
        const uint32_t edge_values[] = {0x0000, 0xFFFF, 0xFFFE, 0x0001};
        spec.trailer_value = static_cast<uint16_t>(round < 4 ? edge_values[round] : value);
        if (round >= rounds - 2) spec.tlv_bytes = 11 + 2 * (round - rounds + 2);
        // IPv4 options or an IPv6 hop-by-hop header on every Delay_Req and on the Syncs of every third round
        if (type == ptp::DELAY_REQ || (round % 3 == 2 && type == ptp::SYNC)) spec.ip_extension = 1 + round % 10;
        if (round % 2 == 0) background(bench, to, 1);
        bench.send(from, line_frame(ptp_frame(spec)));
      }
      bench.run(100);
    }
  }
  bench.finish(DRAIN_LIMIT);

  printf("top_tc_udp:\n");
  print_stats(stats);
  const uint64_t per_case = 4 * static_cast<uint64_t>(rounds);
  require(bench, stats, TcAction::UDP_TRAILER, 3 * per_case, "IPv4 and IPv6 with a trailer");
  require(bench, stats, TcAction::UDP_CLEAR, 2 * per_case, "IPv4 without a trailer");
  require(bench, stats, TcAction::UDP_NO_UPDATE, per_case, "IPv6 without a trailer");
  tshark_corrections(bench, stats);
}

// a one-step correction on an IPv6 Sync that express frames cut on the egress line, reassembled at the partner

void enable_preemption(Bench &bench, int port, uint8_t classes) {
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), classes);
  bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::VERIFY_DISABLE);
}

uint64_t continuations(const MmReceiver &receiver) {
  uint64_t count = 0;
  for (const MmFragment &fragment : receiver.log) count += fragment.kind == 'C';
  return count;
}

void test_tc_preempt(Bench &bench) {
  start(bench);
  TcStats stats;
  watch_corrections(bench, stats);
  bench.write(reg::TIME_INC_FRAC, TRIMMED_FRAC);
  const int in = 0;
  const int out = 4 % NUM_PORTS;
  const int express_from = 1;
  bench.write(reg::port(in, reg::RX_TS_OFFSET), static_cast<uint32_t>(-321));
  bench.write(reg::port(out, reg::TX_TS_OFFSET), 654);
  enable_preemption(bench, out, PREEMPTABLE_CLASSES);
  enable_preemption(bench, in, PREEMPTABLE_CLASSES);

  // the express frame lands at a later point of the Sync each time, so the cut sweeps over the correction field
  uint64_t cut_frames = 0;
  std::set<size_t> cuts;
  for (int delay = 0; delay < 48; delay++) {
    PtpFrameSpec spec = ptp_spec(bench, in, out, ptp::SYNC, PtpTransport::IPV6);
    spec.tags = {VlanTag{TPID_CTAG, PREEMPTABLE_PCP, 0, 1}};
    spec.trailer = 2;
    spec.trailer_value = static_cast<uint16_t>(delay * 0x0405);
    spec.tlv_bytes = 400;
    uint64_t before = continuations(bench.mm_receivers[out]);
    size_t logged = bench.mm_receivers[out].log.size();
    uint64_t id = bench.send(in, line_frame(ptp_frame(spec)));
    bench.run(static_cast<uint64_t>(35 + delay * 2));
    bench.send(express_from, line_frame(udp_frame(station_mac(out), station_mac(express_from, 4), 60,
                                                  next_payload_id++, {VlanTag{TPID_CTAG, EXPRESS_PCP, 0, 1}})));
    bench.settle(DRAIN_LIMIT);
    if (!bench.delivery(id)) bench.error("preempted Sync " + std::to_string(id) + " was not delivered");
    cut_frames += continuations(bench.mm_receivers[out]) > before;
    const auto &log = bench.mm_receivers[out].log;
    for (size_t k = logged; k < log.size(); k++)
      if (log[k].kind == 'S' && !log[k].final) cuts.insert(log[k].bytes - FCS_BYTES);
  }

  // a Sync that arrives cut into fragments on its own ingress, and is cut again on the way out
  for (size_t cut : {64, 72, 128}) {
    PtpFrameSpec spec = ptp_spec(bench, in, out, ptp::SYNC, PtpTransport::IPV6);
    spec.tags = {VlanTag{TPID_CTAG, PREEMPTABLE_PCP, 0, 1}};
    spec.trailer = 2;
    spec.tlv_bytes = 400;
    std::vector<uint8_t> data = ptp_frame(spec);
    std::vector<MmPacket> packets = mm_fragments(data, {cut}, static_cast<int>(cut / 8) & 3);
    bench.send_preemptable(in, data, packets);
    bench.run(120);
    bench.send(express_from, line_frame(udp_frame(station_mac(out), station_mac(express_from, 4), 60,
                                                  next_payload_id++, {VlanTag{TPID_CTAG, EXPRESS_PCP, 0, 1}})));
    bench.drain(DRAIN_LIMIT);
  }
  bench.finish(DRAIN_LIMIT);

  // the Sync leaves untagged, so its correction field is octets 70 to 77
  const size_t field = 14 + 40 + 8 + ptp::CORRECTION_OFFSET;
  std::string cut_list;
  bool across = false;
  for (size_t cut : cuts) {
    cut_list += " " + std::to_string(cut);
    across = across || (cut > field && cut < field + 8);
  }
  printf("top_tc_preempt: %llu of 48 Syncs cut on the egress line, after octets%s\n",
         static_cast<unsigned long long>(cut_frames), cut_list.c_str());
  print_stats(stats);
  if (cut_frames < 24) bench.error("fewer than 24 Syncs were cut by the express frame");
  if (!across || cuts.empty() || *cuts.begin() > field)
    bench.error("no cut before the correction field and across it");
  require(bench, stats, TcAction::UDP_TRAILER, 51, "IPv6 Syncs corrected");
  tshark_corrections(bench, stats);
}

}  // namespace

const std::vector<TopTest> &top_tc_tests() {
  static const std::vector<TopTest> tests = {
      {"tc", test_tc, 400000},
      {"tc_s4", test_tc_s4, 300000},
      {"tc_udp", test_tc_udp, 300000},
      {"tc_preempt", test_tc_preempt, 300000},
      {"tc_rtag", test_tc_rtag, 100000},
  };
  return tests;
}

}  // namespace nt
