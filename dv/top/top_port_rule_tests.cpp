#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "ptp_frames.h"
#include "stream_frames.h"
#include "top_capture.h"
#include "top_frames.h"
#include "top_recovery.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr uint64_t BROADCAST = 0xFFFFFFFFFFFFull;

uint64_t next_payload_id = 0x9000000;

std::string hex(uint64_t value, int digits) {
  char text[24];
  snprintf(text, sizeof(text), "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

// reset of one to six cycles with frames on every line

// start cycles count from the first cycle with rst_n high, and the bench's cycle 0 is the first after reset
struct InitFrame {
  uint64_t after_rise;
  int length;
  uint64_t start() const { return after_rise - RESET_STAGES; }
};

// the last frame starts during initialization and ends after it
const InitFrame INIT_FRAMES[] = {{121, 200}, {199, 300}, {472, 1500}};

void reset_phase(Bench &bench, int width, bool bad_fcs, int station) {
  const char *kind = bad_fcs ? "bad FCS" : "good FCS";

  for (int port = 0; port < NUM_PORTS; port++)
    bench.send(port, line_frame(udp_frame(BROADCAST, station_mac(port, station), 1500, next_payload_id++), AVERAGE_GAP,
                                GapMode::AVERAGE, bad_fcs));
  bench.run(60);
  for (int port = 0; port < NUM_PORTS; port++)
    if (bench.drivers[port].idle()) bench.error("port " + std::to_string(port) + " idle when rst_n falls");
  bench.reset(width);

  std::vector<std::vector<uint64_t>> starts(NUM_PORTS);
  for (int port = 0; port < NUM_PORTS; port++)
    bench.drivers[port].on_start = [&starts, port](const GmiiSent &sent) { starts[port].push_back(sent.start_cycle); };
  if (bench.read(reg::STATUS) & 1) bench.error("INIT_DONE set right after a reset of " + std::to_string(width));

  // the line is ignored until the first start after initialization, so the model is not given these frames
  for (const InitFrame &frame : INIT_FRAMES) {
    while (bench.cycle < frame.start()) bench.tick();
    for (int port = 0; port < NUM_PORTS; port++)
      bench.send_raw(port, line_frame(udp_frame(BROADCAST, station_mac(port, station + 1), frame.length - FCS_BYTES,
                                                next_payload_id++),
                                      AVERAGE_GAP, GapMode::AVERAGE, bad_fcs));
  }
  bench.tick();
  uint32_t status = bench.read(reg::STATUS);
  if (status & 1)
    bench.error("reset of " + std::to_string(width) + ": INIT_DONE read set at cycle " +
                std::to_string(bench.axil.address_cycle) + ", so the frames of the case did not start during "
                "initialization");
  bench.wait_init();

  for (int port = 0; port < NUM_PORTS; port++) {
    bench.drivers[port].on_start = nullptr;
    bool placed = starts[port].size() == std::size(INIT_FRAMES);
    for (size_t k = 0; placed && k < starts[port].size(); k++) placed = starts[port][k] == INIT_FRAMES[k].start();
    if (!placed)
      bench.error("port " + std::to_string(port) + ": frames of the case not started 121, 199 and 472 cycles after "
                  "rst_n rose");
  }
  uint64_t waited = 0;
  while (!bench.traffic_idle()) {
    bench.tick();
    if (++waited > 2000) bench.fatal("receive lines still busy after initialization");
  }

  // receive works from the first start after initialization
  for (int port = 0; port < NUM_PORTS; port++)
    bench.send(port, line_frame(udp_frame(BROADCAST, station_mac(port, station + 2), 96, next_payload_id++)));
  bench.settle(DRAIN_LIMIT);
  uint64_t errors = bench.errors;
  bench.check_counters();
  printf("reset of %d cycles, %s: %s\n", width, kind, bench.errors == errors ? "counters as the model" : "counters differ");
}

void test_reset_one_cycle(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  int station = 10;
  for (int width : {1, 2, 6}) {
    for (bool bad_fcs : {true, false}) {
      reset_phase(bench, width, bad_fcs, station);
      station += 3;
    }
  }
  bench.finish(DRAIN_LIMIT);
}

// PTP event messages cut by the end of their frame

constexpr int TAGGED_VID = 20;
constexpr int CORRECTION_END = 16;

struct CutLayout {
  const char *name;
  PtpTransport transport;
  std::vector<VlanTag> tags;
  int ip_extension;
};

// what tshark must read in a frame, taken from the frame as sent and the correction rule
struct CutExpect {
  std::string ethertype;
  std::string vid;
  std::string checksum;
  std::string header;
  bool correction = false;
  int64_t corrected = 0;
};

struct CutSent {
  std::string what;
  CutExpect expect;
  bool cut = false;
};

std::string join_vids(const std::vector<VlanTag> &tags) {
  std::string text;
  for (const VlanTag &tag : tags) text += (text.empty() ? "" : ",") + std::to_string(tag.vid);
  return text;
}

void start_tc(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
    bench.add_static(station_mac(port), TAGGED_VID, static_cast<uint16_t>(1u << port));
  }
  bench.write_vlan(TAGGED_VID, static_cast<uint16_t>((1u << NUM_PORTS) - 1), 0);
}

// tshark reads the headers, the UDP checksum and, in whole frames, the correction field of every frame of the case
void tshark_cut_frames(Bench &bench, const std::vector<std::map<uint64_t, CutSent>> &sent) {
  const std::vector<std::string> fields = {"frame.number", "eth.type", "vlan.id", "udp.checksum", "ip.hdr_len",
                                           "ipv6.plen", "ptp.v2.correction.ns", "ptp.v2.correction.subns"};
  for (int port = 0; port < NUM_PORTS; port++) {
    if (sent[port].empty()) continue;
    std::string path = bench.monitors[port].capture.path();
    bench.monitors[port].capture.close();
    size_t read = 0;
    auto check = [&](const std::vector<std::string> &values) {
      auto found = sent[port].find(std::strtoull(values[0].c_str(), nullptr, 10));
      if (found == sent[port].end()) return true;
      read++;
      const CutExpect &want = found->second.expect;
      std::string where = "tshark on port " + std::to_string(port) + " frame " + values[0] + " (" +
                          found->second.what + "): ";
      if (values[1] != want.ethertype) bench.error(where + "ethertype " + values[1] + ", sent " + want.ethertype);
      if (values[2] != want.vid) bench.error(where + "VID " + values[2] + ", sent " + want.vid);
      if (values[3] != want.checksum) bench.error(where + "UDP checksum " + values[3] + ", expected " + want.checksum);
      std::string header = values[4] + values[5];
      if (header != want.header) bench.error(where + "IP header length " + header + ", sent " + want.header);
      if (!want.correction) return true;
      int64_t nanoseconds = std::strtoll(values[6].c_str(), nullptr, 10);
      double subns = std::strtod(values[7].c_str(), nullptr);
      double want_subns = static_cast<double>(want.corrected & 0xFFFF) / 65536.0;
      // tshark rounds the fraction as it prints it
      if (values[6].empty() || nanoseconds != (want.corrected >> 16) || std::abs(subns - want_subns) > 1e-5)
        bench.error(where + "correction " + values[6] + " ns + " + values[7] + ", expected " +
                    std::to_string(want.corrected >> 16) + " ns + " + std::to_string(want_subns));
      return true;
    };
    if (!tshark_fields(bench, path, "", {}, fields, check)) return;
    if (read != sent[port].size())
      bench.error("tshark on " + path + ": " + std::to_string(read) + " frames of the case read, " +
                  std::to_string(sent[port].size()) + " delivered");
  }
}

void test_tc_cut_ptp(Bench &bench) {
  start_tc(bench);
  const std::vector<VlanTag> tag = {VlanTag{TPID_CTAG, 5, 0, TAGGED_VID}};
  const std::vector<VlanTag> two_tags = {VlanTag{TPID_CTAG, 3, 0, TAGGED_VID}, VlanTag{TPID_CTAG, 0, 0, 33}};
  const std::vector<CutLayout> layouts = {
      {"IPv4 with 16 option octets", PtpTransport::IPV4, {}, 4},
      {"IPv4 with 20 option octets", PtpTransport::IPV4, {}, 5},
      {"tagged IPv4 with 16 option octets", PtpTransport::IPV4, tag, 4},
      {"tagged IPv4 with 40 option octets", PtpTransport::IPV4, tag, 10},
      {"IPv6", PtpTransport::IPV6, {}, 0},
      {"tagged IPv6 with a hop-by-hop header", PtpTransport::IPV6, tag, 1},
      {"PTP over Ethernet", PtpTransport::ETHERNET, {}, 0},
      {"PTP over Ethernet with two tags", PtpTransport::ETHERNET, two_tags, 0},
  };

  // ids of the frames sent, with what tshark must read once the frame is delivered
  std::map<uint64_t, CutSent> cases;
  std::vector<std::map<uint64_t, CutSent>> delivered(NUM_PORTS);
  std::map<int, uint64_t> reached;
  bench.on_egress = [&](const GmiiReceived &received, const TxFrame &matched) {
    auto found = cases.find(matched.id);
    if (found == cases.end()) return;
    CutSent entry = found->second;
    if (entry.expect.correction) entry.expect.corrected = correction_of(received.data, matched.ptp);
    uint64_t number = bench.monitors[received.port].capture.frames();
    if (entry.cut) bench.cut_frames[received.port].insert(number);
    delivered[received.port][number] = entry;
  };

  int to = 0;
  uint16_t sequence = 1;
  for (const CutLayout &layout : layouts) {
    bool udp = layout.transport != PtpTransport::ETHERNET;
    for (int trailer : {0, 2}) {
      if (!udp && trailer) continue;
      PtpFrameSpec spec;
      spec.destination = station_mac(to);
      spec.source = station_mac((to + 1) % NUM_PORTS, 1);
      spec.tags = layout.tags;
      spec.transport = layout.transport;
      spec.message_type = ptp::SYNC;
      spec.sequence = sequence++;
      spec.correction = 0x0000123456780000ll + sequence;
      spec.trailer = trailer;
      spec.ip_extension = layout.ip_extension;
      std::vector<uint8_t> whole = ptp_frame(spec);
      PtpLocation where = locate_ptp(whole);
      if (!where.found) bench.fatal(std::string(layout.name) + ": no PTP message in the frame as built");
      int message = static_cast<int>(where.message);
      int checksum_at = static_cast<int>(where.udp_header) + 6;

      // every end from P to P + 15 that makes a frame, then ends that reach the correction field, then the whole
      std::vector<int> ends;
      for (int end = std::max(message, 60); end < message + CORRECTION_END; end++) ends.push_back(end);
      for (int beyond : {16, 17, 25, 33, 38})
        if (message + beyond >= 60 && message + beyond < static_cast<int>(whole.size())) ends.push_back(message + beyond);
      ends.push_back(static_cast<int>(whole.size()));

      for (int end : ends) {
        std::vector<uint8_t> data(whole.begin(), whole.begin() + end);
        bool corrected = end >= message + CORRECTION_END;
        CutSent entry;
        entry.cut = end < static_cast<int>(whole.size());
        entry.what = std::string(layout.name) + (trailer ? " with a trailer" : "") + ", P " +
                     std::to_string(message) + ", " + std::to_string(end) + " octets";
        CutExpect &expect = entry.expect;
        expect.ethertype = layout.tags.empty() ? hex(whole[12] << 8 | whole[13], 4) : "0x8100";
        expect.vid = join_vids(layout.tags);
        if (udp) {
          uint16_t checksum = static_cast<uint16_t>(data[checksum_at] << 8 | data[checksum_at + 1]);
          bool cleared = corrected && layout.transport == PtpTransport::IPV4 && !trailer;
          expect.checksum = hex(cleared ? 0 : checksum, 4);
          size_t ip = where.udp_header - (layout.transport == PtpTransport::IPV4 ? 20 + 4 * layout.ip_extension
                                                                                  : 40 + (layout.ip_extension ? 8 : 0));
          expect.header = layout.transport == PtpTransport::IPV4 ? std::to_string(4 * (data[ip] & 0xF))
                                                                 : std::to_string(data[ip + 4] << 8 | data[ip + 5]);
        }
        // tshark reads the correction field of a whole message only
        expect.correction = corrected && !entry.cut;
        uint64_t id = bench.send((to + 1) % NUM_PORTS, line_frame(data));
        cases[id] = entry;
        reached[end - message]++;
        bench.run(20);
      }
      to = (to + 1) % NUM_PORTS;
    }
  }
  bench.finish(DRAIN_LIMIT);
  bench.on_egress = nullptr;

  size_t total = 0;
  for (const auto &port : delivered) total += port.size();
  printf("top_tc_cut_ptp: %zu frames sent, %zu delivered; frames by octets past P:", cases.size(), total);
  for (const auto &[past, count] : reached) printf(" %d:%llu", past, static_cast<unsigned long long>(count));
  printf("\n");
  tshark_cut_frames(bench, delivered);
}

// recovery functions on the match algorithm keep no history

constexpr int LISTENER = 0;
constexpr int TALKER = 1;
constexpr uint32_t SEQUENCE_FUNCTION = 10;
constexpr uint32_t INDIVIDUAL_FUNCTION = 11;
constexpr uint32_t VECTOR_FUNCTION = 12;

uint64_t recovery_destination(int stream) {
  return 0x02CD00000000ull + static_cast<uint64_t>(stream);
}

void send_numbered(Bench &bench, int stream, int number) {
  std::vector<uint8_t> data = udp_frame(recovery_destination(stream), station_mac(TALKER), 96, next_payload_id++);
  bench.send(TALKER, line_frame(with_rtag(data, static_cast<uint16_t>(number))));
}

void test_frer_match_history(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  std::array<uint32_t, 8> gate_open{};
  gate_open[0] = 0x2;
  bench.table(TABLE_GATE, OP_WRITE, 0, gate_open);
  std::array<uint32_t, 8> filter{};
  bench.table(TABLE_FILTER, OP_WRITE, 0, filter);
  bench.write(reg::ID_PORT_CFG + 4 * TALKER, KEY_NULL);

  const uint32_t functions[] = {SEQUENCE_FUNCTION, INDIVIDUAL_FUNCTION, VECTOR_FUNCTION};
  HandleRecord record;
  record.recovery_valid = true;
  record.recovery = SEQUENCE_FUNCTION;
  recovery_stream(bench, recovery_destination(0), LISTENER, 60, record);
  record = HandleRecord();
  record.individual_valid = true;
  record.individual = INDIVIDUAL_FUNCTION;
  recovery_stream(bench, recovery_destination(1), LISTENER, 61, record);
  record = HandleRecord();
  record.recovery_valid = true;
  record.recovery = VECTOR_FUNCTION;
  recovery_stream(bench, recovery_destination(2), LISTENER, 62, record);

  int number = 700;
  for (int history : {8, 26, 30}) {
    write_recovery(bench, SEQUENCE_FUNCTION, true, history);
    write_recovery(bench, INDIVIDUAL_FUNCTION, true, history);
    write_recovery(bench, VECTOR_FUNCTION, false, history);
    for (uint32_t function : functions)
      for (bool individual : {false, true}) read_recovery(bench, function, individual);

    // the pass that clears TakeAny, then the next number and its duplicate
    for (int step : {0, 1, 1}) {
      for (int stream = 0; stream < 3; stream++) send_numbered(bench, stream, number + step);
      bench.settle(DRAIN_LIMIT);
      for (uint32_t function : functions)
        for (bool individual : {false, true}) read_recovery(bench, function, individual);
    }
    for (uint32_t function : functions) bench.check_family(FAMILY_RECOVERY, static_cast<int>(function));
    number += 1000;
  }
  bench.finish(DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_port_rule_tests() {
  static const std::vector<TopTest> tests = {
      {"reset_one_cycle", test_reset_one_cycle, 400000},
      {"tc_cut_ptp", test_tc_cut_ptp, 200000},
      {"frer_match_history", test_frer_match_history, 200000},
  };
  return tests;
}

}  // namespace nt
