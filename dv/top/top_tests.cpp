#include "top_tests.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

#include "bench.h"
#include "frame_builder.h"
#include "pcap_file.h"
#include "top_frames.h"

namespace nt {

namespace {

constexpr uint64_t BROADCAST = 0xFFFFFFFFFFFFull;
constexpr int MIN_LENGTH = 64;
constexpr int MAX_LENGTH = 2000;
constexpr int FCS_BYTES = 4;
constexpr int PREAMBLE_BYTES = 8;
constexpr double CYCLE_NS = 2.56;
constexpr uint64_t DRAIN_LIMIT = 60000;

std::vector<std::vector<uint8_t>> load_cases(Bench &bench, const std::string &name) {
  std::string path = bench.options.cases_dir + "/" + name;
  try {
    return read_pcap(path);
  } catch (const std::exception &failure) {
    bench.fatal(failure.what());
  }
}

uint64_t next_payload_id = 1;

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  if (bench.read(reg::ID) != 0x4E540001) bench.error("ID register");
  uint32_t build = bench.read(reg::BUILD);
  if (static_cast<int>(build & 0xF) != NUM_PORTS || static_cast<int>((build >> 4) & 0xF) != NUM_PORTS / 2)
    bench.error("BUILD register reads " + std::to_string(build));
}

// each port sends one frame from its station so the table holds every station before traffic starts
void learn_stations(Bench &bench, int station = 0) {
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.send(port, line_frame(udp_frame(BROADCAST, station_mac(port, station), 60, next_payload_id++)));
    bench.run(40);
  }
  bench.drain(DRAIN_LIMIT);
}

std::array<uint32_t, 8> mac_key(uint64_t mac, int vid) {
  std::array<uint32_t, 8> key{};
  key[0] = static_cast<uint32_t>(mac);
  key[1] = static_cast<uint32_t>(mac >> 32 & 0xFFFF) | static_cast<uint32_t>(vid) << 16;
  return key;
}

// pick slot of a frame that left somewhere, from the model
uint64_t pick_slot(Bench &bench, uint64_t id) {
  for (const Delivery &delivery : bench.deliveries)
    if (delivery.expected.id == id) return delivery.expected.pick_cycle;
  bench.error("frame " + std::to_string(id) + " was never delivered");
  return 0;
}

// two new sources of one set from two ports, their frames starting in one cycle on idle lines so that the
// terminates, and with an idle pipeline the picks, are `apart` cycles apart
void learn_pair(Bench &bench, uint64_t first, int apart, bool second_learned) {
  uint64_t second = first ^ 0x801;
  if (mac_set(first, 1) != mac_set(second, 1)) bench.error("learn window: sources in different sets");
  bench.drain(DRAIN_LIMIT);
  // the terminate sits at byte length + 12 from the start character
  const int first_length = 60;
  uint64_t a = bench.send(1, line_frame(udp_frame(BROADCAST, first, first_length, next_payload_id++)));
  uint64_t b = bench.send(2, line_frame(udp_frame(BROADCAST, second, first_length + 8 * apart, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);
  uint64_t slots = pick_slot(bench, b) - pick_slot(bench, a);
  if (slots != static_cast<uint64_t>(apart))
    bench.error("learn window: picks " + std::to_string(slots) + " slots apart, wanted " + std::to_string(apart));
  bench.table(TABLE_MAC, OP_LOOKUP, 0, mac_key(first, 1));
  TableResult found = bench.table(TABLE_MAC, OP_LOOKUP, 0, mac_key(second, 1));
  if ((found.status == STATUS_DONE) != second_learned)
    bench.error("learn window: second source " + std::string(second_learned ? "not learned" : "learned") + " " +
                std::to_string(apart) + " slots after the first");
}

struct RateWindow {
  uint64_t first_start = ~0ull;
  uint64_t last_start = 0;
  uint64_t last_end = 0;
  uint64_t wire_bytes = 0;
  uint64_t last_wire_bytes = 0;
  uint64_t frames = 0;
};

double gigabits(uint64_t bytes, uint64_t cycles) {
  return cycles ? static_cast<double>(bytes) * 8 / (static_cast<double>(cycles) * CYCLE_NS) : 0.0;
}

// full-rate traffic from every port to one other port, every egress port fed by exactly one ingress port
void run_line_rate_phase(Bench &bench, const char *title, const std::vector<std::vector<int>> &lengths, int shift) {
  size_t first_delivery = bench.deliveries.size();
  std::vector<std::vector<uint64_t>> ids(NUM_PORTS);
  size_t most = 0;
  for (const auto &list : lengths) most = std::max(most, list.size());
  for (size_t k = 0; k < most; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      if (k >= lengths[port].size()) continue;
      ids[port].push_back(
          bench.send(port, line_frame(unicast(port, (port + shift) % NUM_PORTS, lengths[port][k], next_payload_id))));
    }
  }
  bench.drain(400000);

  // rates between the first and the last start, which leaves out the store-and-forward delay at either end
  std::vector<RateWindow> ingress(NUM_PORTS), egress(NUM_PORTS);
  for (int port = 0; port < NUM_PORTS; port++) {
    for (size_t k = 0; k < ids[port].size(); k++) {
      const GmiiSent &sent = bench.sent[ids[port][k]];
      RateWindow &window = ingress[port];
      uint64_t bytes = lengths[port][k] + PREAMBLE_BYTES + AVERAGE_GAP;
      window.first_start = std::min(window.first_start, sent.start_cycle);
      window.last_start = std::max(window.last_start, sent.start_cycle);
      window.last_end = std::max(window.last_end, sent.end_cycle);
      window.wire_bytes += bytes;
      window.last_wire_bytes = bytes;
      window.frames++;
    }
  }
  for (size_t i = first_delivery; i < bench.deliveries.size(); i++) {
    const Delivery &delivery = bench.deliveries[i];
    RateWindow &window = egress[delivery.expected.port];
    uint64_t bytes = delivery.expected.data.size() + FCS_BYTES + PREAMBLE_BYTES + AVERAGE_GAP;
    window.first_start = std::min(window.first_start, delivery.start_cycle);
    window.last_start = std::max(window.last_start, delivery.start_cycle);
    window.last_end = std::max(window.last_end, delivery.end_cycle);
    window.wire_bytes += bytes;
    window.last_wire_bytes = bytes;
    window.frames++;
  }

  double offered = 0, achieved = 0;
  for (int port = 0; port < NUM_PORTS; port++) {
    const RateWindow &out = egress[port];
    int from = (port - shift + NUM_PORTS) % NUM_PORTS;
    const RateWindow &in = ingress[from];
    if (out.frames != in.frames) {
      bench.error(std::string(title) + ": port " + std::to_string(port) + " sent " + std::to_string(out.frames) +
                  " of " + std::to_string(in.frames) + " frames");
      continue;
    }
    double in_rate = gigabits(in.wire_bytes - in.last_wire_bytes, in.last_start - in.first_start);
    double out_rate = gigabits(out.wire_bytes - out.last_wire_bytes, out.last_start - out.first_start);
    offered += in_rate;
    achieved += out_rate;
    uint64_t lag = out.last_end - in.last_end;
    printf(
        "%s: port %d to port %d, %llu frames, offered %.3f Gb/s, achieved %.3f Gb/s, last frame out %llu cycles "
        "after it arrived\n",
        title, from, port, static_cast<unsigned long long>(out.frames), in_rate, out_rate,
        static_cast<unsigned long long>(lag));

    // a transmitter that keeps up holds back at most the frame ahead of the last one
    uint64_t bound = EXPRESS_LATENCY_BOUND + 2 * ((MAX_LENGTH + PREAMBLE_BYTES + LANES - 1) / LANES);
    if (lag > bound)
      bench.error(std::string(title) + ": port " + std::to_string(port) + " ends " + std::to_string(lag) +
                  " cycles after its input, over " + std::to_string(bound));
  }
  printf("%s: aggregate offered %.2f Gb/s, achieved %.2f Gb/s\n", title, offered, achieved);

  // gaps between frames that were already queued when the one ahead ended
  std::vector<const Delivery *> previous(NUM_PORTS, nullptr);
  uint64_t gaps = 0, gap_bytes = 0, outside = 0;
  for (size_t i = first_delivery; i < bench.deliveries.size(); i++) {
    const Delivery &delivery = bench.deliveries[i];
    const Delivery *ahead = previous[delivery.expected.port];
    previous[delivery.expected.port] = &delivery;
    if (!ahead || delivery.expected.enqueue_cycle + TX_START_BOUND >= ahead->end_cycle) continue;
    gaps++;
    gap_bytes += delivery.gap_before;
    if (delivery.gap_before < MIN_TX_GAP || delivery.gap_before > MAX_TX_GAP) {
      if (outside++ < 5)
        bench.error(std::string(title) + ": port " + std::to_string(delivery.expected.port) + " gap of " +
                    std::to_string(delivery.gap_before) + " bytes at cycle " + std::to_string(delivery.start_cycle) +
                    " between frames of " + std::to_string(ahead->expected.data.size() + FCS_BYTES) + " and " +
                    std::to_string(delivery.expected.data.size() + FCS_BYTES) + " bytes, the second enqueued at " +
                    std::to_string(delivery.expected.enqueue_cycle));
    }
  }
  if (gaps) {
    double average = static_cast<double>(gap_bytes) / static_cast<double>(gaps);
    printf("%s: %llu gaps between queued frames, %.2f bytes on average, %llu outside 9 to 15\n", title,
           static_cast<unsigned long long>(gaps), average, static_cast<unsigned long long>(outside));
    if (average > AVERAGE_GAP + 0.5)
      bench.error(std::string(title) + ": average gap between queued frames over 12 bytes");
  }
}

// tests

void test_line_rate(Bench &bench) {
  start(bench);
  learn_stations(bench);

  // every length from 64 to 2,000 exactly once, spread over the ports by a stride coprime with the count
  const int count = MAX_LENGTH - MIN_LENGTH + 1;
  std::vector<std::vector<int>> sweep(NUM_PORTS);
  for (int i = 0; i < count; i++) sweep[i % NUM_PORTS].push_back(MIN_LENGTH + (i * 997) % count);
  run_line_rate_phase(bench, "length sweep", sweep, 1);

  std::vector<std::vector<int>> mix(NUM_PORTS);
  std::uniform_int_distribution<int> any_length(MIN_LENGTH, MAX_LENGTH);
  std::uniform_int_distribution<int> draw(0, 9);
  for (int port = 0; port < NUM_PORTS; port++) {
    for (int k = 0; k < 160; k++) {
      int kind = draw(bench.random);
      mix[port].push_back(kind < 4 ? MIN_LENGTH : kind < 5 ? 1518 : kind < 6 ? MAX_LENGTH : any_length(bench.random));
    }
  }
  std::uniform_int_distribution<int> any_shift(1, NUM_PORTS - 1);
  run_line_rate_phase(bench, "random mix", mix, any_shift(bench.random));

  for (int port = 0; port < NUM_PORTS; port++) {
    if (bench.read_counter(port, TX_UNDERRUN) != 0) bench.error("TX_UNDERRUN on port " + std::to_string(port));
  }
  printf("start lanes: %llu in lane 0, %llu in lane 4 (port 0)\n",
         static_cast<unsigned long long>(bench.drivers[0].starts_in_lane[0]),
         static_cast<unsigned long long>(bench.drivers[0].starts_in_lane[1]));
  bench.finish(DRAIN_LIMIT);
}

void check_latency(Bench &bench, uint64_t id, const char *what, int expected_copies) {
  int copies = 0;
  uint64_t last_byte = bench.sent[id].last_byte_cycle;
  for (const Delivery &delivery : bench.deliveries) {
    if (delivery.expected.id != id) continue;
    copies++;
    uint64_t latency = delivery.start_cycle - last_byte;
    printf("%s: port %d starts %llu cycles after the last byte (enqueue +%llu)\n", what, delivery.expected.port,
           static_cast<unsigned long long>(latency),
           static_cast<unsigned long long>(delivery.start_cycle - delivery.expected.enqueue_cycle));
    if (latency > EXPRESS_LATENCY_BOUND)
      bench.error(std::string(what) + ": port " + std::to_string(delivery.expected.port) + " latency " +
                  std::to_string(latency) + " cycles over 48");
    if (delivery.start_cycle > delivery.expected.enqueue_cycle + TX_START_BOUND)
      bench.error(std::string(what) + ": start more than 15 cycles after the enqueue");
  }
  if (copies != expected_copies)
    bench.error(std::string(what) + ": " + std::to_string(copies) + " copies, expected " +
                std::to_string(expected_copies));
}

void test_latency(Bench &bench) {
  start(bench);
  learn_stations(bench);

  uint64_t id = bench.send(0, line_frame(unicast(0, 1, MIN_LENGTH, next_payload_id)));
  bench.drain(DRAIN_LIMIT);
  check_latency(bench, id, "unicast", 1);

  id = bench.send(2, line_frame(udp_frame(station_mac(0, 99), station_mac(2), 60, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);
  check_latency(bench, id, "flooded", NUM_PORTS - 1);

  // eight express frames whose terminates share one cycle, each to its own idle egress port
  std::vector<uint64_t> ids;
  for (int port = 0; port < NUM_PORTS; port++)
    ids.push_back(bench.send(port, line_frame(unicast(port, (port + 1) % NUM_PORTS, MIN_LENGTH, next_payload_id))));
  bench.drain(DRAIN_LIMIT);
  for (int port = 0; port < NUM_PORTS; port++) {
    if (bench.sent[ids[port]].end_cycle != bench.sent[ids[0]].end_cycle) bench.error("terminates not aligned");
    check_latency(bench, ids[port], ("simultaneous from port " + std::to_string(port)).c_str(), 1);
  }
  bench.finish(DRAIN_LIMIT);
}

void test_forwarding(Bench &bench) {
  start(bench);
  // a period of zero stops aging until the aging phase below
  bench.write(reg::AGING_PERIOD, 0);

  // flooding, and learning from the floods
  learn_stations(bench, 1);

  // unicast to every learned station
  std::vector<uint64_t> unicast_ids;
  for (int port = 0; port < NUM_PORTS; port++) {
    std::vector<uint8_t> data = unicast(port, (port + 3) % NUM_PORTS, 64 + 37 * port, next_payload_id, 1);
    unicast_ids.push_back(bench.send(port, line_frame(data, 5, GapMode::MINIMUM)));
  }
  bench.drain(DRAIN_LIMIT);

  // table content of a learned entry
  std::array<uint32_t, 8> key{};
  uint64_t mac = station_mac(2, 1);
  key[0] = static_cast<uint32_t>(mac);
  key[1] = static_cast<uint32_t>(mac >> 32) | 1u << 16;
  bench.table(TABLE_MAC, OP_LOOKUP, 0, key);

  // station move: station 0.1 appears behind another port
  bench.send(NUM_PORTS - 3, line_frame(udp_frame(station_mac(3, 1), station_mac(0, 1), 100, next_payload_id++)));
  bench.run(60);
  bench.send(2, line_frame(udp_frame(station_mac(0, 1), station_mac(2, 1), 200, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);

  // multicast by static entries
  uint64_t group = 0x01005E000001ull;
  uint16_t members = NUM_PORTS == 8 ? 0x4A : 0x0A;
  bench.add_static(group, 1, members);
  bench.add_static(0x01005E000002ull, 1, 0x3);
  for (int port : {0, 3, 1}) {
    bench.send(port, line_frame(udp_frame(group, station_mac(port, 1), 300, next_payload_id++)));
    bench.run(30);
  }
  bench.send(2, line_frame(udp_frame(0x01005E000002ull, station_mac(2, 1), 80, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);

  // static unicast entry wins over learning
  bench.add_static(station_mac(1, 7), 1, 1u << 2);
  bench.send(1, line_frame(udp_frame(BROADCAST, station_mac(1, 7), 60, next_payload_id++)));
  bench.run(60);
  bench.send(0, line_frame(udp_frame(station_mac(1, 7), station_mac(0, 1), 60, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);

  // learn window: a learn nine slots after a pending write of its set is skipped, ten slots after it is not
  const uint64_t skipped = 0x02000A5A0000ull;
  learn_pair(bench, skipped, LEARN_SKIP_SLOTS, false);
  learn_pair(bench, 0x02000A6B1000ull, LEARN_SKIP_SLOTS + 1, true);
  // a later frame learns the skipped source
  bench.send(3, line_frame(udp_frame(BROADCAST, skipped ^ 0x801, 60, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);
  TableResult later = bench.table(TABLE_MAC, OP_LOOKUP, 0, mac_key(skipped ^ 0x801, 1));
  if (later.status != STATUS_DONE) bench.error("learn window: skipped source not learned by a later frame");

  // an add writes the hit flag as given
  for (uint32_t hit : {0u, 1u}) {
    std::array<uint32_t, 8> entry = mac_key(0x02000C000000ull + hit, 1);
    entry[2] = 1u << 3 | hit << 18;
    bench.table(TABLE_MAC, OP_ADD, 0, entry);
    bench.table(TABLE_MAC, OP_LOOKUP, 0, mac_key(0x02000C000000ull + hit, 1));
  }

  // delete, lookup of a missing key, then flooding again
  key[0] = static_cast<uint32_t>(station_mac(3, 1));
  key[1] = static_cast<uint32_t>(station_mac(3, 1) >> 32) | 1u << 16;
  bench.table(TABLE_MAC, OP_DELETE, 0, key);
  bench.table(TABLE_MAC, OP_LOOKUP, 0, key);
  bench.send(0, line_frame(udp_frame(station_mac(3, 1), station_mac(0, 1), 70, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);

  // flush the dynamic entries of port 1, then a frame to its station floods; a port above 8 is refused
  std::array<uint32_t, 8> flush{};
  flush[2] = 1u << 31;
  for (uint32_t port : {9u, 15u, 0x108u}) {
    TableResult refused = bench.table(TABLE_MAC, OP_FLUSH, port, flush);
    if (refused.status != STATUS_BAD_ARG) bench.error("flush of port " + std::to_string(port) + " not refused");
  }
  bench.table(TABLE_MAC, OP_FLUSH, 1, flush);
  bench.send(0, line_frame(udp_frame(station_mac(1, 1), station_mac(0, 1), 70, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);

  // admission: a class with no cells refuses every copy, a reserve admits it again
  const int refusing = NUM_PORTS - 2;
  bench.write(reg::port(refusing, reg::CLASS_MAX_CELLS), 0);
  bench.write(reg::port(refusing, reg::CLASS_MAX_CELLS + 4 * 5), 0);
  bench.write(reg::port(refusing, reg::CLASS_MIN_CELLS + 4 * 5), 64);
  bench.send(0, line_frame(udp_frame(BROADCAST, station_mac(0, 1), 500, next_payload_id++)));
  bench.run(60);
  bench.send(1, line_frame(udp_frame(station_mac(refusing, 1), station_mac(1, 1), 90, next_payload_id++)));
  bench.run(60);
  bench.send(1, line_frame(udp_frame(station_mac(refusing, 1), station_mac(1, 1), 90, next_payload_id++,
                                     {VlanTag{TPID_CTAG, 5, 0, 1}})));
  bench.drain(DRAIN_LIMIT);
  bench.write(reg::port(refusing, reg::PORT_MAX_CELLS), 2);
  bench.write(reg::port(refusing, reg::CLASS_MAX_CELLS), 65536);
  bench.send(2, line_frame(udp_frame(station_mac(refusing, 1), station_mac(2, 1), 64, next_payload_id++)));
  bench.run(60);
  bench.send(2, line_frame(udp_frame(station_mac(refusing, 1), station_mac(2, 1), 65, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);
  bench.write(reg::port(refusing, reg::PORT_MAX_CELLS), 65536);

  // headroom bounds both rules: with two cells left for the pool a three-cell copy is refused, reserve or not
  bench.write(reg::HEADROOM_CELLS, TOTAL_CELLS - 2);
  bench.send(2, line_frame(udp_frame(station_mac(refusing, 1), station_mac(2, 1), 64, next_payload_id++)));
  bench.run(60);
  bench.send(2, line_frame(udp_frame(station_mac(refusing, 1), station_mac(2, 1), 65, next_payload_id++)));
  bench.run(60);
  bench.send(2, line_frame(udp_frame(station_mac(refusing, 1), station_mac(2, 1), 65, next_payload_id++,
                                     {VlanTag{TPID_CTAG, 5, 0, 1}})));
  bench.drain(DRAIN_LIMIT);
  bench.write(reg::HEADROOM_CELLS, 4096);

  // with a period of zero, a station last hit many sweeps' time ago is still held
  const uint64_t unaged = station_mac(NUM_PORTS - 1, 1);
  if (bench.cycle < bench.sent[unicast_ids.back()].end_cycle + 3 * MAC_SETS)
    bench.error("aging: too little time since the last hit to tell a period of zero");
  if (bench.table(TABLE_MAC, OP_LOOKUP, 0, mac_key(unaged, 1)).status != STATUS_DONE)
    bench.error("aging: entry removed with a period of zero");

  // aging with a short period: present within one period, gone after two
  const uint32_t period = 16;
  bench.write(reg::AGING_PERIOD, period);
  uint64_t aged = station_mac(NUM_PORTS - 1, 5);
  bench.send(NUM_PORTS - 1, line_frame(udp_frame(BROADCAST, aged, 60, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);
  key[0] = static_cast<uint32_t>(aged);
  key[1] = static_cast<uint32_t>(aged >> 32) | 1u << 16;
  TableResult present = bench.table(TABLE_MAC, OP_LOOKUP, 0, key, false);
  if (present.status != STATUS_DONE) bench.error("aging: entry gone within one period");
  bench.run(2 * period * 256 + 2 * MAC_SETS + 512);
  if (bench.model.mac_presence(aged, 1, bench.cycle) != Presence::ABSENT)
    bench.error("aging: model still holds the entry");
  TableResult absent = bench.table(TABLE_MAC, OP_LOOKUP, 0, key, false);
  if (absent.status != STATUS_NOT_FOUND) bench.error("aging: entry still present after two periods");
  std::array<uint32_t, 8> static_key{};
  static_key[0] = static_cast<uint32_t>(group);
  static_key[1] = static_cast<uint32_t>(group >> 32) | 1u << 16;
  TableResult kept = bench.table(TABLE_MAC, OP_LOOKUP, 0, static_key, false);
  if (kept.status != STATUS_DONE) bench.error("aging removed a static entry");

  bench.finish(DRAIN_LIMIT);
}

void test_vlan(Bench &bench) {
  start(bench);
  const uint16_t all_network = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  bench.write_vlan(10, 0x0F, 0x02);
  bench.write_vlan(20, 0x15, 0x00);
  bench.write_vlan(30, all_network, 0x00);
  bench.write(reg::port(0, reg::PORT_VLAN), 10 | 5 << 12);
  bench.write(reg::port(2, reg::PORT_CTRL), 0x207 | 1 << ctrl::ACCEPT_SHIFT);
  bench.write(reg::port(3, reg::PORT_CTRL), 0x207 | 2 << ctrl::ACCEPT_SHIFT);
  bench.write(reg::port(1, reg::PORT_CTRL), 0x207 | ctrl::INGRESS_FILTER);
  bench.write(reg::port(2, reg::PCP_CLASS), 0xFAC688 ^ (3u << 9));
  const int any_type = NUM_PORTS == 8 ? 6 : 0;
  bench.write(reg::port(any_type, reg::PORT_CTRL), 0x207 | 3 << ctrl::ACCEPT_SHIFT);

  auto tagged = [](int from, int vid, int pcp, int dei, int length) {
    return udp_frame(BROADCAST, station_mac(from, 2), length, next_payload_id++, {VlanTag{TPID_CTAG, pcp, dei, vid}});
  };
  auto plain = [](int from, int length) {
    return udp_frame(BROADCAST, station_mac(from, 2), length, next_payload_id++);
  };

  std::vector<std::pair<int, std::vector<uint8_t>>> frames = {
      {0, plain(0, 60)},              // PVID 10: untagged on port 1, tagged on 2 and 3 with PCP 5
      {0, tagged(0, 20, 3, 1, 120)},  // members 2 and 4, tagged, DEI kept
      {0, tagged(0, 0, 6, 0, 60)},    // priority-tagged takes PVID 10
      {1, tagged(1, 0, 6, 1, 60)},    // VID 1 untagged everywhere: tag removed, padded to 60
      {2, plain(2, 90)},              // port 2 takes only tagged frames
      {2, tagged(2, 10, 3, 0, 90)},   // accepted, class remapped on port 2
      {2, tagged(2, 0, 2, 0, 90)},    // priority-tagged refused on port 2
      {3, tagged(3, 10, 1, 0, 90)},   // port 3 takes only untagged frames
      {3, plain(3, 200)},             // accepted in VID 1
      {1, tagged(1, 20, 0, 0, 90)},   // port 1 filters: not a member of VID 20
      {1, tagged(1, 10, 7, 0, 90)},   // member of VID 10
      {4 % NUM_PORTS, tagged(4 % NUM_PORTS, 30, 4, 0, 1500)},  // tagged on every other port
      {0, tagged(0, 99, 0, 0, 90)},                            // VID without members: no destination
      {any_type, plain(any_type, 80)},                         // acceptable types 3 admit every frame
      {any_type, tagged(any_type, 1, 2, 0, 80)},
      {any_type, tagged(any_type, 0, 3, 0, 80)},
  };
  for (auto &[port, data] : frames) {
    bench.send(port, line_frame(data));
    bench.run(40);
  }

  // scapy frames: S-tagged, priority-tagged and eCPRI
  std::vector<std::vector<uint8_t>> cases = load_cases(bench, "vlan.pcap");
  for (size_t i = 0; i < cases.size(); i++) {
    int port = 5 % NUM_PORTS;
    if (i == 3) port = 1;
    bench.send(port, line_frame(cases[i]));
    bench.run(40);
  }
  bench.finish(DRAIN_LIMIT);
}

void test_host(Bench &bench) {
  start(bench);
  learn_stations(bench);
  bench.write(reg::port(0, reg::PORT_CTRL), 0x207 | ctrl::TRAP_PTP);
  bench.write(reg::port(1, reg::PORT_CTRL), 0x207 | ctrl::TRAP_PTP);
  bench.write(reg::port(1, reg::RX_TS_OFFSET), 1000);
  bench.write(reg::port(3, reg::RX_TS_OFFSET), static_cast<uint32_t>(-250));
  bench.write(reg::port(2, reg::TX_TS_OFFSET), 40);
  bench.write(reg::port(3, reg::PORT_CTRL), 0x207 & ~ctrl::TRAP_LINK_LOCAL);

  // traps, with the host holding back
  std::vector<std::vector<uint8_t>> ptp = load_cases(bench, "ptp.pcap");
  std::vector<std::vector<uint8_t>> link_local = load_cases(bench, "link_local.pcap");
  for (int round = 0; round < 6; round++) {
    for (size_t i = 0; i < ptp.size(); i++) {
      bench.send(static_cast<int>((i + round) % 2), line_frame(ptp[i], 5, GapMode::MINIMUM));
    }
  }
  bench.run(300);
  for (const auto &frame : ptp) bench.send(2, line_frame(frame));
  for (const auto &frame : link_local) bench.send(1, line_frame(frame));
  for (const auto &frame : link_local) bench.send(3, line_frame(frame));
  bench.drain(DRAIN_LIMIT);

  // directed frames, with and without a class in the prefix
  HostTxFrame directed;
  directed.directed_mask = NUM_PORTS == 8 ? 0x26 : 0x06;
  directed.timestamp_request = true;
  directed.timestamp_tag = 7;
  directed.class_select = true;
  directed.class_value = 6;
  directed.data = udp_frame(station_mac(5, 3), station_mac(8, 3), 300, next_payload_id++);
  bench.send_host(directed);
  directed.class_select = false;
  directed.timestamp_tag = 8;
  directed.directed_mask = 0xF8;
  directed.data =
      udp_frame(station_mac(3, 3), station_mac(8, 3), 120, next_payload_id++, {VlanTag{TPID_CTAG, 4, 0, 77}});
  bench.send_host(directed);

  // forwarded by the tables, as if received on port 8
  HostTxFrame forwarded;
  forwarded.data = udp_frame(BROADCAST, station_mac(8, 4), 60, next_payload_id++);
  bench.send_host(forwarded);
  forwarded.data = udp_frame(station_mac(2), station_mac(8, 4), 700, next_payload_id++);
  bench.send_host(forwarded);

  // a link-local frame from the host without a directed mask: port 8 traps nothing at reset, so no destination
  HostTxFrame link_local_out;
  link_local_out.data = link_local[0];
  bench.send_host(link_local_out);

  // a directed copy back to the host carries the host ingress timestamp, taken at the first word after the prefix
  bench.write(reg::port(HOST_PORT, reg::RX_TS_OFFSET), 77);
  HostTxFrame looped;
  looped.directed_mask = 0x101;
  looped.data = udp_frame(station_mac(0, 3), station_mac(8, 7), 150, next_payload_id++);
  bench.send_host(looped);

  // transfers whose tlast comes within the prefix, then a frame that must still be framed right
  HostTxFrame cut;
  cut.directed_mask = 0x1;
  cut.prefix_words = 1;
  bench.send_host(cut);
  cut.prefix_words = 2;
  bench.send_host(cut);
  looped.directed_mask = 0x1;
  looped.data = udp_frame(station_mac(0, 3), station_mac(8, 7), 90, next_payload_id++);
  bench.send_host(looped);

  // length limits of the host channel
  HostTxFrame runt;
  runt.directed_mask = 0x1;
  runt.data = raw_frame(station_mac(0), station_mac(8, 5), 59, next_payload_id++);
  bench.send_host(runt);
  HostTxFrame oversize = runt;
  oversize.data = raw_frame(station_mac(0), station_mac(8, 5), MAX_LENGTH - 3, next_payload_id++);
  bench.send_host(oversize);
  HostTxFrame longest = runt;
  longest.data = udp_frame(station_mac(0), station_mac(8, 5), MAX_LENGTH - 4, next_payload_id++);
  bench.send_host(longest);
  bench.drain(DRAIN_LIMIT);

  // a table entry toward the host, once the host is a member of VID 1
  bench.write_vlan(1, static_cast<uint16_t>((1u << NUM_PORTS) - 1) | 0x100,
                   static_cast<uint16_t>((1u << NUM_PORTS) - 1));
  bench.add_static(station_mac(8, 9), 1, 0x100);
  bench.send(2, line_frame(udp_frame(station_mac(8, 9), station_mac(2), 64, next_payload_id++)));
  bench.send(3, line_frame(udp_frame(BROADCAST, station_mac(3), 64, next_payload_id++)));
  bench.drain(DRAIN_LIMIT);

  uint32_t irq_status = bench.read(reg::IRQ_STATUS);
  if (!(irq_status & 1)) bench.error("IRQ_STATUS bit 0 clear after transmit timestamps");

  // time set and adjust, seen in the ingress timestamps of trapped frames
  bench.write(reg::TIME_SET_NS, 999999000);
  bench.write(reg::TIME_SET_SEC_LO, 0x56789ABC);
  bench.write(reg::TIME_SET_SEC_HI, 0x1234);
  bench.write(reg::TIME_CMD, 1);
  bench.send(0, line_frame(ptp[0]));
  bench.drain(DRAIN_LIMIT);
  bench.write(reg::TIME_ADJUST_NS, static_cast<uint32_t>(-500000000));
  bench.write(reg::TIME_CMD, 2);
  bench.send(1, line_frame(ptp[1]));
  bench.drain(DRAIN_LIMIT);

  // a read of TIME_NS returns the time of a cycle between its address and its data, and latches the seconds
  uint32_t nanoseconds = bench.read(reg::TIME_NS);
  PtpTime earliest = bench.model.time_at(bench.axil.address_cycle);
  PtpTime latest = bench.model.time_at(bench.axil.done_cycle);
  uint64_t seconds = bench.read(reg::TIME_SEC_LO) | static_cast<uint64_t>(bench.read(reg::TIME_SEC_HI)) << 32;
  bool in_window = earliest.seconds == latest.seconds
                       ? nanoseconds >= earliest.nanoseconds && nanoseconds <= latest.nanoseconds
                       : nanoseconds >= earliest.nanoseconds || nanoseconds <= latest.nanoseconds;
  bool seconds_match = seconds == earliest.seconds || seconds == latest.seconds;
  if (!in_window || !seconds_match)
    bench.error("TIME_NS read " + std::to_string(seconds) + "." + std::to_string(nanoseconds) + " outside " +
                std::to_string(earliest.seconds) + "." + std::to_string(earliest.nanoseconds) + " to " +
                std::to_string(latest.seconds) + "." + std::to_string(latest.nanoseconds));
  bench.finish(DRAIN_LIMIT);
}

void test_rx_errors(Bench &bench) {
  start(bench);
  learn_stations(bench);
  bench.write(reg::port(2, reg::PORT_CTRL), 0x207 & ~ctrl::RX_ENABLE);
  const int limited = NUM_PORTS - 1;
  bench.write(reg::port(limited, reg::MAX_FRAME), 1518);

  auto frame = [](int length_with_fcs) {
    GmiiFrame out = line_frame(length_with_fcs >= 64
                                   ? unicast(0, 1, length_with_fcs, next_payload_id)
                                   : raw_frame(station_mac(1), station_mac(0), length_with_fcs - 4, next_payload_id++),
                               5, GapMode::MINIMUM);
    return out;
  };

  auto build_list = [&frame]() {
    std::vector<GmiiFrame> frames;
    frames.push_back(frame(64));
    GmiiFrame preamble = frame(100);
    preamble.bad_preamble_index = 2;
    frames.push_back(preamble);
    GmiiFrame sfd = frame(101);
    sfd.bad_preamble_index = 6;
    frames.push_back(sfd);
    frames.push_back(frame(65));
    GmiiFrame error_char = frame(130);
    error_char.error_char_index = 40;
    frames.push_back(error_char);
    GmiiFrame other_control = frame(131);
    other_control.error_char_index = 70;
    other_control.error_char = CHAR_SEQUENCE;
    frames.push_back(other_control);
    GmiiFrame no_terminate = frame(150);
    no_terminate.no_terminate = true;
    no_terminate.gap = 16;
    frames.push_back(no_terminate);
    frames.push_back(frame(MAX_LENGTH));
    frames.push_back(frame(MAX_LENGTH + 1));
    frames.push_back(frame(63));
    frames.push_back(frame(40));
    GmiiFrame runt_fcs = frame(50);
    runt_fcs.bad_fcs = true;
    frames.push_back(runt_fcs);
    GmiiFrame fcs = frame(400);
    fcs.bad_fcs = true;
    frames.push_back(fcs);
    frames.push_back(frame(67));

    // precedence: the first rule in the order decides
    GmiiFrame preamble_fcs = frame(90);
    preamble_fcs.bad_preamble_index = 0;
    preamble_fcs.bad_fcs = true;
    frames.push_back(preamble_fcs);
    GmiiFrame code_oversize = frame(MAX_LENGTH + 10);
    code_oversize.error_char_index = 100;
    frames.push_back(code_oversize);
    GmiiFrame oversize_fcs = frame(MAX_LENGTH + 5);
    oversize_fcs.bad_fcs = true;
    frames.push_back(oversize_fcs);
    GmiiFrame runt_code = frame(48);
    runt_code.error_char_index = 20;
    frames.push_back(runt_code);
    GmiiFrame preamble_runt = frame(44);
    preamble_runt.bad_preamble_index = 3;
    frames.push_back(preamble_runt);
    frames.push_back(frame(69));

    return frames;
  };

  for (int round = 0; round < 3; round++) {
    for (const GmiiFrame &item : build_list()) bench.send(0, item);
  }

  // a port with receive disabled counts nothing
  bench.send(2, frame(64));
  GmiiFrame disabled_fcs = frame(80);
  disabled_fcs.bad_fcs = true;
  bench.send(2, disabled_fcs);

  // MAX_FRAME of a port is inclusive
  bench.send(limited, line_frame(unicast(limited, 1, 1518, next_payload_id), 5, GapMode::MINIMUM));
  bench.send(limited, line_frame(unicast(limited, 1, 1519, next_payload_id), 5, GapMode::MINIMUM));
  bench.finish(DRAIN_LIMIT);
}

void test_runt_storm(Bench &bench) {
  start(bench);
  learn_stations(bench);

  // some runts carry an error character or a bad preamble, and make no request either
  std::uniform_int_distribution<int> runt_length(20, 63);
  for (int port = 1; port < NUM_PORTS; port++) {
    for (int k = 0; k < 2500; k++) {
      int length = runt_length(bench.random);
      GmiiFrame runt =
          line_frame(raw_frame(station_mac(0), station_mac(port), length - 4, next_payload_id++), 5, GapMode::MINIMUM);
      if (k % 4 == 1) runt.error_char_index = length / 2;
      if (k % 8 == 3) runt.bad_preamble_index = k % 7;
      if (k % 8 == 7) runt.bad_fcs = true;
      bench.send(port, runt);
    }
  }
  std::uniform_int_distribution<int> any_length(MIN_LENGTH, 1518);
  for (int k = 0; k < 300; k++) {
    int length = k % 3 == 0 ? MIN_LENGTH : any_length(bench.random);
    bench.send(0, line_frame(unicast(0, 1, length, next_payload_id)));
  }
  bench.finish(DRAIN_LIMIT);
}

// a fault received on a port changes what that port transmits and drops the frames toward it
void fault_phase(Bench &bench, int port, uint8_t code) {
  uint64_t fault_sets = bench.monitors[port].fault_sets;
  bench.drivers[port].send_ordered_set(code, 800);
  bench.run(40);
  if (!(bench.read(reg::port(port, reg::PORT_STATUS)) & 1))
    bench.error("PORT_STATUS of port " + std::to_string(port) + " clear while a fault is received");
  bench.model.set_link_fault(port, true);
  for (int k = 0; k < 4; k++) {
    bench.send(0, line_frame(unicast(0, port, 100 + 50 * k, next_payload_id)));
    bench.run(30);
  }
  while (!bench.drivers[port].idle() || !bench.model.idle()) bench.tick();
  bench.run(40);
  bench.model.set_link_fault(port, false);
  uint64_t sent_sets = bench.monitors[port].fault_sets - fault_sets;
  printf("port %d: %llu fault ordered sets transmitted, DROP_LINK %llu\n", port,
         static_cast<unsigned long long>(sent_sets),
         static_cast<unsigned long long>(bench.model.counter(port, DROP_LINK)));
  if (code == LOCAL_FAULT && sent_sets == 0) bench.error("no remote fault sent while local fault is received");
  if (code == REMOTE_FAULT && sent_sets != 0) bench.error("fault sets sent while remote fault is received");

  bench.run(128 + 64);
  if (bench.read(reg::port(port, reg::PORT_STATUS)) & 1)
    bench.error("PORT_STATUS of port " + std::to_string(port) + " still set 128 cycles after the fault");
  bench.send(0, line_frame(unicast(0, port, 300, next_payload_id)));
  bench.drain(DRAIN_LIMIT);
}

void test_link_fault(Bench &bench) {
  start(bench);
  learn_stations(bench);
  fault_phase(bench, 3, LOCAL_FAULT);
  if (!(bench.read(reg::IRQ_STATUS) & 0x8)) bench.error("IRQ_STATUS.3 clear after a link fault");
  fault_phase(bench, NUM_PORTS - 1, REMOTE_FAULT);

  // a frame on the line when a fault begins is sent to its end, then remote fault follows
  const int busy = 3;
  uint64_t long_frame = bench.send(0, line_frame(unicast(0, busy, MAX_LENGTH, next_payload_id)));
  while (!bench.monitors[busy].in_frame()) bench.tick();
  uint64_t sets_before = bench.monitors[busy].fault_sets;
  bench.drivers[busy].send_ordered_set(LOCAL_FAULT, 800);
  bench.model.set_link_fault(busy, true);
  while (bench.monitors[busy].in_frame()) bench.tick();
  bench.run(40);
  if (bench.monitors[busy].fault_sets == sets_before) bench.error("no remote fault after the frame on the line");
  bool delivered = false;
  for (const Delivery &delivery : bench.deliveries) delivered |= delivery.expected.id == long_frame;
  if (!delivered) bench.error("frame on the line when the fault began was not sent whole");
  while (!bench.drivers[busy].idle()) bench.tick();
  bench.run(128 + 64);
  bench.model.set_link_fault(busy, false);

  // the state follows the last fault ordered set: local fault, then remote fault on the same port
  const int switched = NUM_PORTS - 1;
  uint64_t first_sets = bench.monitors[switched].fault_sets;
  bench.drivers[switched].send_ordered_set(LOCAL_FAULT, 240);
  bench.drivers[switched].send_ordered_set(REMOTE_FAULT, 240);
  bench.run(80);
  if (bench.monitors[switched].fault_sets == first_sets)
    bench.error("no remote fault sent while local fault is received");
  while (bench.drivers[switched].queued_chars() > 4 * 120) bench.tick();
  uint64_t remote_start = bench.monitors[switched].fault_sets;
  bench.run(40);
  if (bench.monitors[switched].fault_sets != remote_start)
    bench.error("fault sets still sent after remote fault followed local fault");
  if (!(bench.read(reg::port(switched, reg::PORT_STATUS)) & 1))
    bench.error("PORT_STATUS clear while remote fault follows local fault");
  while (!bench.drivers[switched].idle()) bench.tick();
  bench.run(128 + 64);
  if (bench.read(reg::port(switched, reg::PORT_STATUS)) & 1)
    bench.error("PORT_STATUS still set 128 cycles after the last fault ordered set");

  // a port with TX_ENABLE clear holds its queues and sends them once enabled again
  const int held = 1;
  bench.write(reg::port(held, reg::PORT_CTRL), 0x207 & ~ctrl::TX_ENABLE);
  uint64_t frames_before = bench.monitors[held].frames;
  for (int k = 0; k < 6; k++) {
    bench.send(0, line_frame(unicast(0, held, 80 + 200 * k, next_payload_id)));
    bench.send(2, line_frame(unicast(2, held, 1500 - 200 * k, next_payload_id)));
  }
  bench.run(2000);
  if (bench.monitors[held].frames != frames_before) bench.error("port with TX_ENABLE clear transmitted");
  bench.write(reg::port(held, reg::PORT_CTRL), 0x207);
  bench.finish(DRAIN_LIMIT);
}

// three ports fill one egress port at three times its rate while a fourth sends high priority frames
void test_priority(Bench &bench) {
  start(bench);
  learn_stations(bench);
  const int egress_port = 3;
  for (int k = 0; k < 30; k++) {
    for (int port : {0, 1, 2}) {
      bench.send(port, line_frame(udp_frame(station_mac(egress_port), station_mac(port), 1496, next_payload_id++,
                                            {VlanTag{TPID_CTAG, k % 3, 0, 1}})));
    }
  }
  const int express_port = NUM_PORTS - 1;
  for (int k = 0; k < 24; k++) {
    int priority = 4 + k % 4;
    bench.send(express_port, line_frame(udp_frame(station_mac(egress_port), station_mac(express_port), 120,
                                                  next_payload_id++, {VlanTag{TPID_CTAG, priority, 0, 1}}),
                                        AVERAGE_GAP + 8 * (150 + 37 * (k % 5)), GapMode::MINIMUM));
  }
  bench.finish(DRAIN_LIMIT);
}

// short frames at minimum gaps on every port and a steady host stream, nearly all into one egress port, so the
// order of that port is the pick order of the pipeline (its queue stays within the descriptors of one port)
void test_arbitration(Bench &bench) {
  start(bench);
  learn_stations(bench);
  const int shared_port = 2;
  std::uniform_int_distribution<int> extra(0, 8);
  for (int k = 0; k < 150; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int destination = port == shared_port ? shared_port + 1 : shared_port;
      bench.send(port, line_frame(unicast(port, destination, MIN_LENGTH + extra(bench.random), next_payload_id),
                                  MIN_RX_GAP + extra(bench.random) / 2, GapMode::MINIMUM));
      // a runt with an error character makes no request, so it moves no pick
      if (k % 10 == port % 10) {
        GmiiFrame runt = line_frame(raw_frame(station_mac(destination), station_mac(port), 40, next_payload_id++),
                                    MIN_RX_GAP, GapMode::MINIMUM);
        runt.error_char_index = 12;
        bench.send(port, runt);
      }
    }
  }
  bench.host_in.valid_probability = 1.0;
  for (int k = 0; k < 100; k++) {
    HostTxFrame frame;
    frame.directed_mask = 1u << shared_port;
    frame.class_select = true;
    frame.class_value = 0;
    frame.data = udp_frame(station_mac(shared_port), station_mac(8, 6), 60, next_payload_id++);
    bench.send_host(frame);
  }
  bench.finish(DRAIN_LIMIT);
}

void mixed_traffic(Bench &bench, int frames_per_port) {
  std::uniform_int_distribution<int> any_length(MIN_LENGTH, 1518);
  for (int k = 0; k < frames_per_port; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int length = k % 4 == 0 ? MIN_LENGTH : any_length(bench.random);
      bench.send(port,
                 line_frame(unicast(port, (port + 1 + k % (NUM_PORTS - 1)) % NUM_PORTS, length, next_payload_id), 24));
    }
  }
}

void check_first_cycle_access(Bench &bench) {
  // management transfers in the first cycle after reset ends
  int saved_delay = bench.axil.max_delay;
  bench.axil.max_delay = 0;
  uint32_t id = bench.read(reg::ID);
  if (bench.axil.address_cycle != 0) bench.error("read after reset not accepted in the first cycle");
  if (id != 0x4E540001) bench.error("ID read right after reset returned " + std::to_string(id));
  bench.write(reg::SCRATCH, 0x5A5AA5A5);
  if (bench.read(reg::SCRATCH) != 0x5A5AA5A5) bench.error("SCRATCH during initialization");
  if (bench.read(reg::STATUS) & 1) bench.error("INIT_DONE set right after reset");
  if (bench.read(reg::counter(0, RX_FRAMES)) != 0) bench.error("counter read during initialization not zero");
  bench.axil.max_delay = saved_delay;
}

void test_reset(Bench &bench) {
  // reset alone
  bench.reset(10);
  check_first_cycle_access(bench);
  bench.wait_init();

  // register reset values and access types
  const uint32_t globals[] = {reg::FDB_CTRL,    reg::AGING_PERIOD,  reg::POOL_CELLS, reg::HEADROOM_CELLS,
                              reg::TIME_INC_NS, reg::TIME_INC_FRAC, reg::IRQ_ENABLE};
  for (uint32_t address : globals) {
    uint32_t value = bench.read(address);
    if (value != bench.model.register_value(address))
      bench.error("register " + std::to_string(address) + " resets to " + std::to_string(value));
  }
  for (int port : {0, NUM_PORTS - 1, HOST_PORT}) {
    for (uint32_t offset : {reg::PORT_CTRL, reg::PORT_VLAN, reg::MAX_FRAME, reg::PCP_CLASS, reg::PORT_MAX_CELLS,
                            reg::CLASS_MIN_CELLS + 12, reg::CLASS_MAX_CELLS + 28}) {
      uint32_t value = bench.read(reg::port(port, offset));
      if (value != bench.model.register_value(reg::port(port, offset)))
        bench.error("port " + std::to_string(port) + " register " + std::to_string(offset) + " resets to " +
                    std::to_string(value));
    }
  }
  bench.write(reg::SCRATCH, 0x11223344);
  bench.write(reg::SCRATCH, 0xAABBCCDD, 0x5);
  if (bench.read(reg::SCRATCH) != 0x11BB33DD) bench.error("SCRATCH byte strobes");
  bench.write(reg::ID, 0);
  if (bench.read(reg::ID) != 0x4E540001) bench.error("write to ID changed it");

  // the two low address bits are ignored
  bench.write(reg::SCRATCH + 2, 0x01020304);
  if (bench.read(reg::SCRATCH + 1) != 0x01020304) bench.error("SCRATCH at an unaligned address");
  bench.write(reg::SCRATCH + 3, 0xF0F0F0F0, 0x2);
  if (bench.read(reg::SCRATCH) != 0x0102F004) bench.error("SCRATCH byte strobe at an unaligned address");
  if (bench.read(reg::ID + 3) != 0x4E540001) bench.error("ID at an unaligned address");
  bench.read(0x0044, AXI_SLVERR);
  bench.write(0x0F00, 1, 0xF, AXI_SLVERR);
  if (!(bench.read(reg::IRQ_STATUS) & 0x10)) bench.error("IRQ_STATUS.4 clear after initialization");
  bench.write(reg::IRQ_ENABLE, 0x10);
  bench.run(3);
  bench.write(reg::IRQ_STATUS, 0x10);
  if (bench.read(reg::IRQ_STATUS) & 0x10) bench.error("IRQ_STATUS.4 not cleared by a write of one");
  bench.write(reg::IRQ_ENABLE, 0);

  // reset in mid-traffic, with frames on the line in both directions
  learn_stations(bench);
  mixed_traffic(bench, 40);
  HostTxFrame trap;
  trap.directed_mask = 0x3;
  trap.data = udp_frame(station_mac(1), station_mac(8), 1000, next_payload_id++);
  bench.send_host(trap);
  bench.run(2200);

  // frames in flight on both stream ports when reset falls
  for (int port = 0; port < NUM_PORTS; port++)
    bench.send(port, line_frame(raw_frame(0x0180C200000Eull, station_mac(port), 1496, next_payload_id++)));
  for (int i = 0; i < 20000 && !bench.host_out.in_frame(); i++) bench.tick();
  trap.data = udp_frame(station_mac(1), station_mac(8), 1500, next_payload_id++);
  bench.send_host(trap);
  bench.run(30);
  bench.deliveries.clear();
  bench.reset(20);
  check_first_cycle_access(bench);
  bench.wait_init();

  // the bridge starts clean: tables relearned, counters from zero
  learn_stations(bench);
  mixed_traffic(bench, 20);
  bench.send_host(trap);
  bench.drain(DRAIN_LIMIT);

  // one high-word latch for all counters: a high word returns the latch of the last low-word read, whichever
  // counter it belongs to (every count here is under 2^32, so the latch holds zero)
  uint32_t low = bench.read(reg::counter(1, RX_BYTES) + 2);
  if (low != static_cast<uint32_t>(bench.model.counter(1, RX_BYTES)))
    bench.error("RX_BYTES low word of port 1 at an unaligned address reads " + std::to_string(low));
  uint64_t latched = bench.model.counter(1, RX_BYTES) >> 32;
  for (int n : {TX_FRAMES, DROP_LINK, RX_FRAMES}) {
    for (int port : {0, NUM_PORTS - 1, HOST_PORT}) {
      uint32_t high = bench.read(reg::counter(port, n) + 4);
      if (high != latched)
        bench.error("high word of port " + std::to_string(port) + " " + counter_names[n] + " after the low word of "
                    "port 1 RX_BYTES reads " + std::to_string(high));
    }
  }
  bench.finish(DRAIN_LIMIT);
}

void smoke_body(Bench &bench, int frames_per_port) {
  start(bench);
  learn_stations(bench);
  mixed_traffic(bench, frames_per_port);
  bench.drain(DRAIN_LIMIT);

  bench.add_static(0x01005E000007ull, 1, 0x7);
  bench.write_vlan(50, static_cast<uint16_t>((1u << NUM_PORTS) - 1), 0x1);
  bench.send(3, line_frame(udp_frame(0x01005E000007ull, station_mac(3), 200, next_payload_id++)));
  bench.send(1,
             line_frame(udp_frame(BROADCAST, station_mac(1), 300, next_payload_id++, {VlanTag{TPID_CTAG, 5, 0, 50}})));
  bench.write(reg::port(0, reg::PORT_CTRL), 0x207 | ctrl::TRAP_PTP);
  std::vector<std::vector<uint8_t>> ptp = load_cases(bench, "ptp.pcap");
  bench.send(0, line_frame(ptp[0]));
  HostTxFrame directed;
  directed.directed_mask = 0x6;
  directed.timestamp_request = true;
  directed.timestamp_tag = 3;
  directed.data = udp_frame(station_mac(2), station_mac(8), 400, next_payload_id++);
  bench.send_host(directed);
  GmiiFrame bad = line_frame(unicast(2, 3, 200, next_payload_id));
  bad.bad_fcs = true;
  bench.send(2, bad);
  bench.send(2, line_frame(raw_frame(station_mac(3), station_mac(2), 40, next_payload_id++)));
  bench.finish(DRAIN_LIMIT);
}

void test_smoke(Bench &bench) {
  smoke_body(bench, 4);
}

void test_random_init(Bench &bench) {
  smoke_body(bench, 12);
}

void test_regression(Bench &bench) {
  smoke_body(bench, 10);
  std::vector<std::vector<int>> burst(NUM_PORTS);
  std::uniform_int_distribution<int> any_length(MIN_LENGTH, MAX_LENGTH);
  for (int port = 0; port < NUM_PORTS; port++)
    for (int k = 0; k < 40; k++) burst[port].push_back(k % 2 ? MIN_LENGTH : any_length(bench.random));
  run_line_rate_phase(bench, "burst", burst, 1);
  bench.finish(DRAIN_LIMIT);
}

// a frame that finds no free cell in a bank is dropped and counted in DROP_NO_BUFFER
void test_no_buffer(Bench &bench) {
  start(bench);
  learn_stations(bench);

  // 1,924-byte frames take 60 cells, the same number in every bank, so the banks run out together
  const int banks = NUM_PORTS / 2;
  const int channels = 2 * NUM_PORTS + 1;
  const int spares_per_channel = 2;
  const int frame_length = 1924;
  const int per_bank = static_cast<int>((frame_length - FCS_BYTES) / CELL_BYTES) / banks;
  const int bank_cells = static_cast<int>(TOTAL_CELLS) / banks;
  // once the free lists are empty, a channel still has its own spares but not the other channels'
  const int reachable = bank_cells - (channels - 1) * spares_per_channel;
  const int fill_frames = (reachable / per_bank - 2) / NUM_PORTS * NUM_PORTS;
  const int fitting = (reachable - fill_frames * per_bank) / per_bank;
  const int refused = 3;
  const int held_ports = NUM_PORTS / 2;
  const int last_source = NUM_PORTS - 1;

  // no headroom and a pool of the whole buffer, so admission never refuses before the banks are empty
  bench.write(reg::HEADROOM_CELLS, 0);
  bench.write(reg::POOL_CELLS, TOTAL_CELLS);
  for (int port = 0; port < held_ports; port++)
    bench.write(reg::port(port, reg::PORT_CTRL), bench.model.port_config(port).ctrl & ~ctrl::TX_ENABLE);
  auto held_for = [&](int from) { return from < held_ports ? (from + 1) % held_ports : from % held_ports; };
  for (int k = 0; k < fill_frames / NUM_PORTS; k++)
    for (int port = 0; port < NUM_PORTS; port++)
      bench.send(port, line_frame(unicast(port, held_for(port), frame_length, next_payload_id)));
  while (!bench.traffic_idle()) bench.run(100);
  bench.run(200);

  std::vector<uint64_t> ids;
  for (int k = 0; k < fitting + refused; k++) {
    GmiiFrame frame = line_frame(unicast(last_source, held_for(last_source), frame_length, next_payload_id));
    frame.no_buffer = k >= fitting;
    ids.push_back(bench.send(last_source, frame));
  }
  while (!bench.traffic_idle()) bench.run(100);
  bench.run(200);
  printf("no buffer: %d frames of %d cells held, then %d from port %d, of which the last %d find no cell\n",
         fill_frames, per_bank * banks, fitting + refused, last_source, refused);

  // the held frames are never sent, so only the ingress counts are compared here
  for (int port = 0; port < NUM_PORTS; port++) {
    for (int n : {RX_FRAMES, RX_BYTES, DROP_NO_BUFFER, DROP_ADMISSION, DROP_NO_DEST}) {
      uint64_t observed = bench.read_counter(port, n);
      uint64_t expected = bench.model.counter(port, n);
      if (observed != expected)
        bench.error("no buffer: port " + std::to_string(port) + " " + counter_names[n] + " " +
                    std::to_string(observed) + ", expected " + std::to_string(expected));
    }
  }

  // a reset empties the buffer, and the bridge works from there
  bench.reset(8);
  bench.wait_init();
  learn_stations(bench);
  mixed_traffic(bench, 10);
  bench.finish(DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_tests() {
  static const std::vector<TopTest> tests = {
      {"line_rate", test_line_rate, 900000},
      {"latency", test_latency, 120000},
      {"forwarding", test_forwarding, 200000},
      {"vlan", test_vlan, 120000},
      {"host", test_host, 150000},
      {"rx_errors", test_rx_errors, 150000},
      {"runt_storm", test_runt_storm, 200000},
      {"link_fault", test_link_fault, 120000},
      {"priority", test_priority, 200000},
      {"arbitration", test_arbitration, 120000},
      {"reset", test_reset, 300000},
      {"random_init", test_random_init, 200000},
      {"smoke", test_smoke, 150000},
      {"regression", test_regression, 300000},
      {"no_buffer", test_no_buffer, 300000},
  };
  return tests;
}

}  // namespace nt
