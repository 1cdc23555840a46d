#include <algorithm>
#include <cstdio>
#include <initializer_list>
#include <map>
#include <set>

#include "bench.h"
#include "frame_builder.h"
#include "pcap_file.h"
#include "stream_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr uint64_t BROADCAST = 0xFFFFFFFFFFFFull;
constexpr uint64_t DRAIN_LIMIT = 80000;
constexpr int FCS = 4;
constexpr uint32_t OPEN_ADMIN = 0x2;
constexpr uint32_t ENABLE_BIT = 1u << 31;
constexpr int UPPER_PORTS = NUM_PORTS > 4 ? NUM_PORTS - 4 : 1;

uint64_t next_id = 1ull << 40;

GmiiFrame line(const std::vector<uint8_t> &data, int gap = AVERAGE_GAP, GapMode mode = GapMode::AVERAGE) {
  GmiiFrame frame;
  frame.data = data;
  frame.gap = gap;
  frame.gap_mode = mode;
  return frame;
}

std::vector<uint8_t> to_station(int from, int to, int length_with_fcs, int station = 0,
                                const std::vector<VlanTag> &tags = {}) {
  return udp_frame(station_mac(to, station), station_mac(from, station), length_with_fcs - FCS, next_id++, tags);
}

int log2_of(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

void begin(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  uint32_t build = bench.read(reg::BUILD);
  uint32_t expected = static_cast<uint32_t>(NUM_PORTS) | static_cast<uint32_t>(NUM_PORTS / 2) << 4 |
                      static_cast<uint32_t>(log2_of(STREAM_TABLE_SIZE)) << 8 |
                      static_cast<uint32_t>(log2_of(METER_COUNT)) << 12 | static_cast<uint32_t>(FRER_HISTORY) << 16 |
                      static_cast<uint32_t>(log2_of(GCL_DEPTH)) << 24;
  if (build != expected) bench.error("BUILD reads " + std::to_string(build) + ", expected " + std::to_string(expected));
}

void learn_stations(Bench &bench, int station = 0) {
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.send(port, line(udp_frame(BROADCAST, station_mac(port, station), 60, next_id++)));
    bench.run(40);
  }
  bench.drain(DRAIN_LIMIT);
}


// a frame whose terminate falls in `end_cycle`, sent on an idle line; false when that cycle has passed
bool send_ending_at(Bench &bench, int port, const std::vector<uint8_t> &data, uint64_t end_cycle,
                    uint64_t *id = nullptr, bool bad_fcs = false) {
  GmiiFrame frame = line(data, MIN_RX_GAP, GapMode::MINIMUM);
  frame.bad_fcs = bad_fcs;
  while (true) {
    GmiiDriver copy = bench.drivers[port];
    copy.on_end = nullptr;
    copy.send(frame);
    uint64_t predicted = bench.cycle + (copy.queued_chars() - 1) / LANES;
    if (predicted == end_cycle) break;
    if (predicted > end_cycle) {
      bench.error("port " + std::to_string(port) + ": cannot end a frame in cycle " + std::to_string(end_cycle));
      return false;
    }
    bench.tick();
  }
  uint64_t sent = bench.send(port, frame);
  if (id) *id = sent;
  return true;
}

// first cycle whose PTP time is at or after `time_ns`
uint64_t cycle_at(Bench &bench, uint64_t time_ns) {
  uint64_t cycle = bench.cycle;
  if (bench.model.time_ns(cycle) >= time_ns) {
    while (cycle > 0 && bench.model.time_ns(cycle - 1) >= time_ns) cycle--;
    return cycle;
  }
  uint64_t step = 1;
  while (bench.model.time_ns(cycle + step) < time_ns) step *= 2;
  uint64_t low = cycle, high = cycle + step;
  while (high - low > 1) {
    uint64_t middle = (low + high) / 2;
    if (bench.model.time_ns(middle) >= time_ns)
      high = middle;
    else
      low = middle;
  }
  return high;
}

void write_meter(Bench &bench, uint32_t meter, uint32_t cir, uint32_t eir, uint32_t cbs, uint32_t ebs,
                 uint32_t flags) {
  std::array<uint32_t, 8> data{};
  data[0] = cir;
  data[1] = eir;
  data[2] = cbs;
  data[3] = ebs;
  data[4] = flags;
  bench.table(TABLE_METER, OP_WRITE, meter, data);
}

void write_recovery(Bench &bench, uint32_t function, bool match, int history, bool take_no_sequence = false,
                    uint32_t reset_period = 0, bool latent = false, int paths = 2, uint32_t difference = 0,
                    uint32_t latent_period = 0, uint32_t latent_reset = 0) {
  std::array<uint32_t, 8> data{};
  data[0] = (match ? 1u : 0) | (take_no_sequence ? 2u : 0) | (latent ? 4u : 0) |
            static_cast<uint32_t>(history) << 8 | static_cast<uint32_t>(paths) << 16;
  data[1] = reset_period | difference << 16;
  data[2] = latent_period | latent_reset << 16;
  bench.table(TABLE_RECOVERY, OP_WRITE, function, data);
}

void read_recovery(Bench &bench, uint32_t function, bool individual = false) {
  std::array<uint32_t, 8> data{};
  data[7] = individual ? 1 : 0;
  bench.table(TABLE_RECOVERY, OP_READ, function, data);
}

// 4.24 bytes a cycle of a bit rate
uint32_t rate_field(double bits_per_second) {
  return static_cast<uint32_t>(bits_per_second / 8 / 390.625e6 * 16777216.0 + 0.5);
}


// a command that writes only its first `words` data words and checks status and index against the model
void fast_table(Bench &bench, int table, int op, uint32_t index, const std::array<uint32_t, 8> &data, int words) {
  for (int i = 0; i < words; i++) bench.write(reg::TBL_DATA0 + 4 * static_cast<uint32_t>(i), data[static_cast<size_t>(i)]);
  bench.write(reg::TBL_INDEX, index);
  bench.write(reg::TBL_CMD, 1u << 31 | static_cast<uint32_t>(op) << 4 | static_cast<uint32_t>(table));
  uint64_t start = bench.axil.write_cycle;
  uint32_t status;
  do status = bench.read(reg::TBL_STATUS);
  while (status & 1);
  TableResult expected = bench.model.table_command(table, op, index, data, bench.cycle, start);
  int code = (status >> 1) & 3;
  if (code != expected.status || (code == STATUS_DONE && (status >> 16) != expected.index))
    bench.error("table " + std::to_string(table) + " op " + std::to_string(op) + " index " + std::to_string(index) +
                ": status " + std::to_string(code) + " index " + std::to_string(status >> 16) + ", expected " +
                std::to_string(expected.status) + " index " + std::to_string(expected.index));
}

// stream identification

void id_port(Bench &bench, int port, uint32_t config) {
  bench.write(reg::ID_PORT_CFG + 4 * static_cast<uint32_t>(port), config);
}

std::array<uint32_t, 8> mac_key(uint64_t mac, int vid) {
  std::array<uint32_t, 8> key{};
  key[0] = static_cast<uint32_t>(mac);
  key[1] = static_cast<uint32_t>(mac >> 32 & 0xFFFF) | static_cast<uint32_t>(vid) << 16;
  return key;
}

// key words K0 to K9 of an IP flow
std::array<uint32_t, 10> ip_key(const IpFlow &flow, bool with_ports) {
  std::array<uint32_t, 10> key{};
  int octets = flow.ipv6 ? 16 : 4;
  for (int i = 0; i < octets; i++) {
    int bit = 8 * (octets - 1 - i);
    key[bit / 32] |= static_cast<uint32_t>(flow.source[i]) << (bit % 32);
    key[4 + bit / 32] |= static_cast<uint32_t>(flow.destination[i]) << (bit % 32);
  }
  if (with_ports && flow.protocol == 17)
    key[8] = static_cast<uint32_t>(flow.source_port) << 16 | flow.destination_port;
  key[9] = KEY_IP | (flow.ipv6 ? 4u : 0u) | static_cast<uint32_t>(flow.dscp) << 8 |
           static_cast<uint32_t>(flow.protocol) << 16;
  return key;
}

TableResult stream_command(Bench &bench, int op, const std::array<uint32_t, 10> &key, uint32_t handle = 0) {
  bench.write(reg::ID_KEY_CTRL, key[9]);
  bench.write(reg::ID_KEY_PORTS, key[8]);
  bench.write(reg::ID_KEY_HANDLE, handle);
  std::array<uint32_t, 8> data{};
  std::copy(key.begin(), key.begin() + 8, data.begin());
  return bench.table(TABLE_STREAM, op, 0, data);
}

TableResult add_mac_stream(Bench &bench, int type, uint64_t mac, int vid, uint32_t handle) {
  std::array<uint32_t, 10> key{};
  auto words = mac_key(mac, vid);
  key[0] = words[0];
  key[1] = words[1];
  key[9] = static_cast<uint32_t>(type);
  return stream_command(bench, OP_ADD, key, handle);
}

void write_record(Bench &bench, uint32_t handle, const HandleRecord &record) {
  std::array<uint32_t, 8> data{};
  data[0] = record.filter;
  data[1] = record.seqgen | (record.seqgen_valid ? ENABLE_BIT : 0);
  data[2] = record.individual | (record.individual_valid ? ENABLE_BIT : 0);
  data[3] = record.recovery | (record.recovery_valid ? ENABLE_BIT : 0);
  data[4] = record.rtag_insert | static_cast<uint32_t>(record.rtag_strip) << 16;
  data[5] = record.split;
  bench.table(TABLE_STREAM, OP_WRITE, HANDLE_RECORD_BASE + handle, data);
}

HandleRecord filter_record(uint32_t filter) {
  HandleRecord record;
  record.filter = filter;
  return record;
}

void write_filter(Bench &bench, uint32_t filter, uint32_t max_sdu, int gate, int meter = -1,
                  bool block_oversize = false, bool blocked = false) {
  std::array<uint32_t, 8> data{};
  data[0] = max_sdu;
  data[1] = static_cast<uint32_t>(gate);
  data[2] = meter >= 0 ? (static_cast<uint32_t>(meter) | 1u << 16) : 0;
  data[3] = (block_oversize ? 1u : 0) | (blocked ? 2u : 0);
  bench.table(TABLE_FILTER, OP_WRITE, filter, data);
}

void admin_gate(Bench &bench, int gate, bool open, int ipv = -1, bool close_on_invalid = false,
                bool closed_invalid = false) {
  std::array<uint32_t, 8> data{};
  data[0] = (open ? OPEN_ADMIN : 0) | (ipv >= 0 ? (1u << 5 | static_cast<uint32_t>(ipv) << 2) : 0) |
            (close_on_invalid ? 1u << 8 : 0) | (closed_invalid ? 1u << 9 : 0);
  bench.table(TABLE_GATE, OP_WRITE, static_cast<uint32_t>(gate), data);
}

// a stream of its own filter, open gate 0 and no meter
void simple_stream(Bench &bench, int type, uint64_t mac, int vid, uint32_t handle, const HandleRecord &record) {
  add_mac_stream(bench, type, mac, vid, handle);
  write_record(bench, handle, record);
}

void check_stream_irq(Bench &bench, uint32_t bits) {
  uint32_t status = bench.read(reg::IRQ_STATUS);
  uint32_t expected = bench.model.stream.irq_status() & bits;
  if ((status & bits) != expected)
    bench.error("IRQ_STATUS reads " + std::to_string(status) + ", expected bits " + std::to_string(expected) +
                " of " + std::to_string(bits));
}

// identification by port configuration and content, table operations, filter and generator counters
void test_stream_id(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  admin_gate(bench, 0, true);
  for (uint32_t filter = 1; filter <= 8; filter++) write_filter(bench, filter, 0, 0);

  id_port(bench, 0, KEY_NULL);
  id_port(bench, 1, KEY_SOURCE_MAC);
  id_port(bench, 2, KEY_NULL | 0x10 | 0x20);
  id_port(bench, 3, 3 | 0x10);

  // null stream to station 4 behind port 0, R-TAG inserted toward port 4 from generator 1
  HandleRecord null_record = filter_record(1);
  null_record.seqgen_valid = true;
  null_record.seqgen = 1;
  null_record.rtag_insert = 1u << (NUM_PORTS - 1);
  simple_stream(bench, KEY_NULL, station_mac(NUM_PORTS - 1), 1, 1, null_record);
  // source stream from station 1, split to two more ports
  HandleRecord source_record = filter_record(2);
  source_record.split = static_cast<uint16_t>(1u << 0 | 1u << 2);
  simple_stream(bench, KEY_SOURCE_MAC, station_mac(1), 1, 2, source_record);
  // IP streams: IPv4 with ports on port 2, IPv6 without ports on port 3
  IpFlow v4 = ipv4_flow(0x0A000102, 0x0A000203, 46, 2152);
  stream_command(bench, OP_ADD, ip_key(v4, true), 3);
  HandleRecord v4_record = filter_record(3);
  v4_record.seqgen_valid = true;
  v4_record.seqgen = 3;
  v4_record.rtag_insert = 1u << 1;
  write_record(bench, 3, v4_record);
  IpFlow v6;
  v6.ipv6 = true;
  for (int i = 0; i < 16; i++) {
    v6.source[i] = static_cast<uint8_t>(0x20 + i);
    v6.destination[i] = static_cast<uint8_t>(0x40 + i);
  }
  v6.dscp = 10;
  stream_command(bench, OP_ADD, ip_key(v6, false), 4);
  write_record(bench, 4, filter_record(4));
  // a null entry for the IPv4 flow's destination: port 2 must look the IP frame up by its IP key only
  simple_stream(bench, KEY_NULL, station_mac(1), 1, 5, filter_record(5));

  for (int k = 0; k < 6; k++) {
    bench.send(0, line(to_station(0, NUM_PORTS - 1, 64 + 30 * k)));
    bench.send(1, line(to_station(1, 3, 100 + 7 * k)));
    bench.send(2, line(ip_frame(station_mac(1), station_mac(2), v4, 120 + k, next_id++)));
    bench.send(2, line(to_station(2, 1, 90 + k)));
    bench.send(3, line(ip_frame(station_mac(0), station_mac(3), v6, 140 + k, next_id++)));
    IpFlow other = v6;
    other.dscp = 11;
    bench.send(3, line(ip_frame(station_mac(0), station_mac(3), other, 140 + k, next_id++)));
    IpFlow v4_other_ports = v4;
    v4_other_ports.destination_port = 2153;
    bench.send(2, line(ip_frame(station_mac(1), station_mac(2), v4_other_ports, 100, next_id++)));
  }
  bench.drain(DRAIN_LIMIT);

  // the scapy set: IPv6 behind a hop-by-hop header, IPv4 with options, and the IPv6 flow behind a C-tag and an R-TAG
  std::vector<std::vector<uint8_t>> scapy_frames;
  try {
    scapy_frames = read_pcap(bench.options.cases_dir + "/stream.pcap");
  } catch (const std::exception &failure) {
    bench.fatal(failure.what());
  }
  IpFlow hop;
  hop.ipv6 = true;
  const uint8_t hop_source[16] = {0x20, 0x01, 0x0d, 0xb8, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0x10};
  std::copy(hop_source, hop_source + 16, hop.source.begin());
  hop.destination = hop.source;
  hop.destination[15] = 0x20;
  hop.dscp = 46;
  hop.source_port = 5000;
  hop.destination_port = 6000;
  IpFlow optioned = ipv4_flow(0x0A010001, 0x0A010002, 34, 8000);
  optioned.source_port = 7000;
  stream_command(bench, OP_ADD, ip_key(hop, true), 7);
  write_record(bench, 7, filter_record(7));
  stream_command(bench, OP_ADD, ip_key(optioned, true), 8);
  write_record(bench, 8, filter_record(8));
  for (const auto &data : scapy_frames) bench.send(2, line(data));
  bench.drain(DRAIN_LIMIT);

  // table operations
  stream_command(bench, OP_LOOKUP, ip_key(v4, true));
  std::array<uint32_t, 10> null_key{};
  null_key[0] = mac_key(station_mac(NUM_PORTS - 1), 1)[0];
  null_key[1] = mac_key(station_mac(NUM_PORTS - 1), 1)[1];
  null_key[9] = KEY_NULL;
  TableResult where = stream_command(bench, OP_LOOKUP, null_key);
  if (bench.read(reg::ID_KEY_HANDLE) != bench.model.stream.register_value(reg::ID_KEY_HANDLE))
    bench.error("ID_KEY_HANDLE after a lookup");
  bench.table(TABLE_STREAM, OP_READ, where.index);
  bench.table(TABLE_STREAM, OP_READ, HANDLE_RECORD_BASE + 3);
  bench.table(TABLE_STREAM, OP_READ, STREAM_TABLE_SIZE + STASH_SLOTS);
  bench.table(TABLE_STREAM, OP_WRITE, 5);
  bench.table(TABLE_STREAM, 5, 0);
  stream_command(bench, OP_ADD, null_key, STREAM_TABLE_SIZE);
  std::array<uint32_t, 10> no_type = null_key;
  no_type[9] = 0;
  stream_command(bench, OP_ADD, no_type, 9);
  stream_command(bench, OP_LOOKUP, no_type);
  // a held key takes the new handle in place; a key with stray bits above its fields is the same key
  std::array<uint32_t, 10> stray = null_key;
  stray[1] |= 0xF0000000u;
  stray[5] = 0x1234;
  stream_command(bench, OP_ADD, stray, 6);
  write_record(bench, 6, filter_record(6));
  for (int k = 0; k < 3; k++) bench.send(0, line(to_station(0, NUM_PORTS - 1, 200)));
  bench.drain(DRAIN_LIMIT);
  stream_command(bench, OP_DELETE, null_key);
  stream_command(bench, OP_DELETE, null_key);
  stream_command(bench, OP_LOOKUP, null_key);
  for (int k = 0; k < 3; k++) bench.send(0, line(to_station(0, NUM_PORTS - 1, 210)));
  bench.drain(DRAIN_LIMIT);
  if (bench.read(reg::ID_TABLE_STATUS) != bench.model.stream.register_value(reg::ID_TABLE_STATUS))
    bench.error("ID_TABLE_STATUS");

  for (int filter = 1; filter <= 8; filter++) bench.check_family(FAMILY_FILTER, filter);
  bench.check_family(FAMILY_SEQGEN, 1);
  bench.check_family(FAMILY_SEQGEN, 3);
  bench.table(TABLE_SEQGEN, OP_READ, 1);
  bench.finish(DRAIN_LIMIT);
}


// table fill with random keys to the first refused add, under full traffic of streams already held
void top_up(Bench &bench, int length) {
  for (int port = 0; port < NUM_PORTS; port++) {
    if (bench.drivers[port].queued_chars() > 400) continue;
    int to = (port + NUM_PORTS / 2) % NUM_PORTS;
    bench.send(port, line(to_station(port, to, length + (port * 13) % 40)));
  }
}

void test_stream_table(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  admin_gate(bench, 0, true);
  write_filter(bench, 1, 0, 0);
  for (int port = 0; port < NUM_PORTS; port++) {
    id_port(bench, port, KEY_NULL);
    HandleRecord record = filter_record(1);
    record.seqgen_valid = true;
    record.seqgen = static_cast<uint32_t>(port);
    record.rtag_insert = static_cast<uint16_t>(1u << port);
    simple_stream(bench, KEY_NULL, station_mac(port), 1, static_cast<uint32_t>(port + 1), record);
  }

  bench.axil.max_delay = 0;
  bench.write(reg::ID_KEY_CTRL, KEY_NULL);
  bench.write(reg::ID_KEY_HANDLE, 100);
  std::uniform_int_distribution<uint32_t> word;
  std::uniform_int_distribution<int> any_vid(1, 4094);
  std::vector<std::array<uint32_t, 8>> held;
  int accepted = 0, refused = 0, stashed = 0, attempts = 0;
  const int traffic_from = STREAM_TABLE_SIZE / 2;
  while (refused == 0 && attempts < 2 * STREAM_TABLE_SIZE) {
    attempts++;
    if (accepted >= traffic_from) top_up(bench, 64 + attempts % 64);
    std::array<uint32_t, 8> data{};
    data[0] = word(bench.random);
    data[1] = (word(bench.random) & 0xFFFF) | static_cast<uint32_t>(any_vid(bench.random)) << 16;
    // every eighth add under traffic is followed by the delete of an earlier key
    bench.write(reg::TBL_DATA0, data[0]);
    bench.write(reg::TBL_DATA0 + 4, data[1]);
    bench.write(reg::TBL_CMD, 1u << 31 | OP_ADD << 4 | TABLE_STREAM);
    uint64_t start = bench.axil.write_cycle;
    uint32_t status;
    do status = bench.read(reg::TBL_STATUS);
    while (status & 1);
    TableResult expected = bench.model.table_command(TABLE_STREAM, OP_ADD, 0, data, bench.cycle, start);
    int code = (status >> 1) & 3;
    if (code != expected.status || (code == STATUS_DONE && (status >> 16) != expected.index)) {
      bench.error("fill add " + std::to_string(attempts) + ": status " + std::to_string(code) + " index " +
                  std::to_string(status >> 16) + ", expected " + std::to_string(expected.status) + " index " +
                  std::to_string(expected.index));
      if (bench.errors > 20) break;
    }
    if (expected.status == STATUS_DONE) {
      accepted++;
      held.push_back(data);
      if (expected.index >= static_cast<uint32_t>(STREAM_TABLE_SIZE)) stashed++;
    } else {
      refused++;
    }
    if (accepted >= traffic_from && attempts % 8 == 0 && !held.empty()) {
      size_t victim = static_cast<size_t>(word(bench.random)) % held.size();
      bench.write(reg::TBL_DATA0, held[victim][0]);
      bench.write(reg::TBL_DATA0 + 4, held[victim][1]);
      bench.table(TABLE_STREAM, OP_DELETE, 0, held[victim]);
      held.erase(held.begin() + static_cast<long>(victim));
      accepted--;
    }
  }
  int entries = bench.model.stream.held();
  printf("stream table of %d entries: %d keys held (%.1f%%) at the first refused add, %d in the stash, %d adds\n",
         STREAM_TABLE_SIZE, entries, 100.0 * entries / STREAM_TABLE_SIZE, stashed, attempts);
  if (entries < STREAM_TABLE_SIZE * 9 / 10)
    bench.error("stream table held " + std::to_string(entries) + " keys at the first refused add, under 90%");
  if (refused == 0) bench.error("the table never refused an add");
  check_stream_irq(bench, irq::STREAM_TABLE);
  if (bench.read(reg::ID_TABLE_STATUS) != bench.model.stream.register_value(reg::ID_TABLE_STATUS))
    bench.error("ID_TABLE_STATUS after the fill");
  bench.axil.max_delay = 3;
  bench.drain(DRAIN_LIMIT);
  for (int port = 0; port < NUM_PORTS; port++) bench.check_family(FAMILY_SEQGEN, port);
  bench.check_family(FAMILY_FILTER, 1);
  bench.finish(DRAIN_LIMIT);
}

// maximum SDU, blocked-due-to-oversize, unmatched frames, closed gate with its invalid-receive state
void test_stream_filter(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  admin_gate(bench, 0, true);
  admin_gate(bench, 1, false, -1, true);
  write_filter(bench, 1, 200, 0);
  write_filter(bench, 2, 300, 0, -1, true);
  write_filter(bench, 3, 0, 1);
  write_filter(bench, 4, 0, 0);
  bench.table(TABLE_FILTER, OP_READ, 2);
  std::array<uint32_t, 8> bad_meter{};
  bad_meter[2] = static_cast<uint32_t>(METER_COUNT);
  bench.table(TABLE_FILTER, OP_WRITE, 5, bad_meter);
  bench.table(TABLE_FILTER, OP_WRITE, FILTER_COUNT);
  bench.table(TABLE_FILTER, 2, 1);
  for (int port = 0; port < 4; port++) id_port(bench, port, KEY_NULL);
  bench.write(0x5000 + 4 * 2, 1);
  if (bench.read(0x5000 + 4 * 2) != 1) bench.error("FILTER_PORT of port 2");
  for (int k = 0; k < 4; k++) simple_stream(bench, KEY_NULL, station_mac(4 + k % UPPER_PORTS), 1, k + 1,
                                            filter_record(static_cast<uint32_t>(k + 1)));

  // SDU limit counts destination address to FCS
  for (int length : {199, 200, 201, 200}) {
    bench.send(0, line(to_station(0, 4, length)));
    bench.run(30);
  }
  bench.drain(DRAIN_LIMIT);
  const int blocked_port = 4 + 1 % UPPER_PORTS;
  // an oversize frame blocks the filter until software clears the state
  for (int length : {300, 301, 100, 64}) {
    bench.send(0, line(to_station(0, blocked_port, length)));
    bench.run(30);
  }
  bench.drain(DRAIN_LIMIT);
  bench.table(TABLE_FILTER, OP_READ, 2);
  write_filter(bench, 2, 300, 0, -1, true, false);
  bench.send(0, line(to_station(0, blocked_port, 100)));
  bench.drain(DRAIN_LIMIT);

  // a closed gate with CLOSE_ON_INVALID stays closed until its state is cleared; a dropped frame learns nothing
  const int gated_port = 4 + 2 % UPPER_PORTS;
  const uint64_t new_source = station_mac(1, 9);
  bench.send(1, line(udp_frame(station_mac(gated_port), new_source, 120, next_id++)));
  bench.drain(DRAIN_LIMIT);
  bench.table(TABLE_GATE, OP_READ, 1);
  bench.table(TABLE_MAC, OP_LOOKUP, 0, mac_key(new_source, 1));
  admin_gate(bench, 1, true, -1, true, true);
  bench.send(1, line(to_station(1, gated_port, 130)));
  bench.drain(DRAIN_LIMIT);
  admin_gate(bench, 1, true, -1, true, false);
  bench.send(1, line(to_station(1, gated_port, 140)));
  bench.drain(DRAIN_LIMIT);

  // unmatched frames: dropped on a port with NO_MATCH_DROP, forwarded on another
  for (int port : {2, 3}) {
    bench.send(port, line(to_station(port, 0, 90)));
    bench.send(port, line(to_station(port, 4, 90)));
  }
  bench.drain(DRAIN_LIMIT);
  for (int filter = 1; filter <= 4; filter++) bench.check_family(FAMILY_FILTER, filter);
  bench.finish(DRAIN_LIMIT);
}


// stream gates

struct ListEntry {
  bool open;
  int ipv;
  uint32_t interval;
};

void gate_list(Bench &bench, int gate, const std::vector<ListEntry> &entries) {
  for (size_t k = 0; k < entries.size(); k++) {
    std::array<uint32_t, 8> data{};
    data[0] = (entries[k].open ? 1u : 0) | (entries[k].ipv >= 0 ? (1u << 4 | static_cast<uint32_t>(entries[k].ipv) << 1) : 0);
    data[1] = entries[k].interval;
    bench.table(TABLE_GATE_LIST, OP_WRITE, static_cast<uint32_t>(gate) * 256 + static_cast<uint32_t>(k), data);
  }
}

std::array<uint32_t, 8> gate_words(uint32_t length, uint32_t cycle, uint64_t base, bool admin_open, bool change) {
  std::array<uint32_t, 8> data{};
  data[0] = 1u | (admin_open ? OPEN_ADMIN : 0) | (change ? 1u << 16 : 0);
  data[1] = length;
  data[2] = cycle;
  data[3] = static_cast<uint32_t>(base % 1000000000ull);
  data[4] = static_cast<uint32_t>(base / 1000000000ull);
  data[5] = static_cast<uint32_t>((base / 1000000000ull) >> 32);
  return data;
}

// the swap or restart time the engine computed, read back until it is known, checked against the rule and adopted
uint64_t settle_gate(Bench &bench, int gate, uint64_t wait = 650) {
  bench.run(wait);
  uint64_t start = 0;
  std::string why;
  for (int attempt = 0; attempt < 60; attempt++) {
    TableResult state = bench.table(TABLE_GATE, OP_READ, static_cast<uint32_t>(gate), {}, false);
    bool resync = (state.data[1] >> 18) & 1;
    start = (static_cast<uint64_t>(state.data[5] >> 16) << 32 | state.data[7]) * 1000000000ull + state.data[6];
    if (!resync && start != 0) {
      const Gate &model = bench.model.stream.gate(gate);
      if (model.unresolved ? bench.model.stream.resolve_gate(gate, start, why) : start == model.last_start_ns)
        return start;
      if (!model.unresolved)
        why = "swap time " + std::to_string(start) + ", expected " + std::to_string(model.last_start_ns);
    }
    bench.run(50);
  }
  bench.error("gate " + std::to_string(gate) + ": " + why);
  return start;
}

TableResult config_change(Bench &bench, int gate, uint32_t length, uint32_t cycle, uint64_t base, bool admin_open) {
  TableResult result = bench.table(TABLE_GATE, OP_WRITE, static_cast<uint32_t>(gate),
                                   gate_words(length, cycle, base, admin_open, true));
  return result;
}

// two frames of one stream whose last bytes fall one cycle apart on either side of `time_ns`
void straddle(Bench &bench, uint64_t time_ns, int first_port, int second_port, int to, int length = 64) {
  uint64_t boundary = cycle_at(bench, time_ns);
  send_ending_at(bench, first_port, to_station(first_port, to, length), boundary - 1);
  send_ending_at(bench, second_port, to_station(second_port, to, length), boundary);
}

// class 0 frames that hold port `to` busy, so a frame of a higher class must pass them
void backlog(Bench &bench, int to) {
  for (int port : {2, 3}) bench.send(port, line(udp_frame(station_mac(to, 1), station_mac(port, 1), 1996, next_id++)));
}

void test_stream_gate(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  learn_stations(bench, 1);
  const int to = NUM_PORTS - 4;
  for (int port : {0, 1, 5, 6}) id_port(bench, port, KEY_NULL);
  write_filter(bench, 1, 0, 1);
  simple_stream(bench, KEY_NULL, station_mac(to), 1, 1, filter_record(1));

  // a list swapped in at its base time from the admin state
  std::vector<ListEntry> first = {{true, -1, 400}, {false, -1, 400}, {true, 7, 400}};
  gate_list(bench, 1, first);
  bench.table(TABLE_GATE_LIST, OP_READ, 256 + 2);
  uint64_t base = bench.model.time_ns(bench.cycle) + 8000;
  config_change(bench, 1, 3, 1200, base, false);
  settle_gate(bench, 1);
  straddle(bench, base, 0, 1, to);
  straddle(bench, base + 400, 0, 1, to);
  backlog(bench, to);
  straddle(bench, base + 800, 0, 1, to);
  straddle(bench, base + 1200 + 400, 0, 1, to, 100);
  bench.drain(DRAIN_LIMIT);
  if (!(bench.read(reg::IRQ_STATUS) & irq::STREAM_GATE_SWAP)) bench.error("IRQ_STATUS bit 5 clear after a swap");
  bench.write(reg::IRQ_STATUS, irq::STREAM_GATE_SWAP);

  // a swap that cuts an open entry short, with a long frame whose first byte is before it and last byte after
  std::vector<ListEntry> second = {{false, -1, 300}, {true, -1, 300}};
  gate_list(bench, 1, second);
  uint64_t now = bench.model.time_ns(bench.cycle);
  uint64_t swap = base + ((now + 8000 - base) / 1200 + 1) * 1200 + 1000;
  config_change(bench, 1, 2, 600, swap, false);
  settle_gate(bench, 1);
  uint64_t swap_cycle = cycle_at(bench, swap);
  send_ending_at(bench, 0, to_station(0, to, 1500), swap_cycle - 1);
  send_ending_at(bench, 1, to_station(1, to, 1500), swap_cycle);
  straddle(bench, swap + 300, 0, 1, to);
  straddle(bench, swap + 600 * 3 + 300, 0, 1, to, 90);
  bench.drain(DRAIN_LIMIT);

  // a swap five nanoseconds after an entry starts leaves that state shorter than the look-back
  std::vector<ListEntry> third = {{false, -1, 200}, {true, -1, 200}};
  gate_list(bench, 1, third);
  now = bench.model.time_ns(bench.cycle);
  uint64_t open_start = swap + ((now + 8000 - swap) / 600 + 1) * 600 + 300;
  uint64_t short_swap = open_start + 5;
  config_change(bench, 1, 2, 400, short_swap, false);
  settle_gate(bench, 1);
  uint64_t open_cycle = cycle_at(bench, open_start);
  uint64_t closed_cycle = cycle_at(bench, short_swap);
  send_ending_at(bench, 0, to_station(0, to, 64), open_cycle - 1);
  send_ending_at(bench, 1, to_station(1, to, 64), open_cycle);
  if (closed_cycle > open_cycle + 1) send_ending_at(bench, 5, to_station(5, to, 64), closed_cycle - 1);
  send_ending_at(bench, 6, to_station(6, to, 64), closed_cycle + 1);
  bench.drain(DRAIN_LIMIT);

  // a base time long past starts at the first cycle start after the computation
  gate_list(bench, 1, first);
  config_change(bench, 1, 3, 1200, 1000, true);
  uint64_t past_start = settle_gate(bench, 1, 0);
  now = bench.model.time_ns(bench.cycle);
  uint64_t later_start = past_start + ((now + 2000 - past_start) / 1200 + 1) * 1200;
  straddle(bench, later_start, 0, 1, to);
  straddle(bench, later_start + 400, 0, 1, to);
  bench.drain(DRAIN_LIMIT);

  // a list with an entry under 82 ns is refused and the running list goes on
  std::vector<ListEntry> short_list = {{true, -1, 400}, {false, -1, 81}};
  gate_list(bench, 1, short_list);
  config_change(bench, 1, 2, 1200, 1000, true);
  check_stream_irq(bench, irq::STREAM_GATE_ERROR);
  TableResult refused = bench.table(TABLE_GATE, OP_READ, 1);
  if (!((refused.data[1] >> 19) & 1)) bench.error("gate ERROR clear after a refused list");
  now = bench.model.time_ns(bench.cycle);
  straddle(bench, past_start + ((now + 3000 - past_start) / 1200 + 1) * 1200 + 400, 0, 1, to);
  bench.drain(DRAIN_LIMIT);
  gate_list(bench, 1, first);

  // a time set of 37 s forward and back: admin state until the list restarts from its base time
  for (int64_t offset : {37, -37}) {
    PtpTime time = bench.model.time_at(bench.cycle);
    bench.write(reg::TIME_SET_NS, time.nanoseconds);
    bench.write(reg::TIME_SET_SEC_LO, static_cast<uint32_t>(static_cast<int64_t>(time.seconds) + offset));
    bench.write(reg::TIME_SET_SEC_HI, 0);
    bench.write(reg::TIME_CMD, 1);
    uint64_t changed = bench.axil.write_cycle + 2;
    bench.run(70);
    bench.send(0, line(to_station(0, to, 64)));
    // the engine restarts every gate within 5,400 cycles of the change
    uint64_t restart = settle_gate(bench, 1, 5500);
    printf("time set by %lld s: gate 1 restarts %lld ns after the change\n", static_cast<long long>(offset),
           static_cast<long long>(restart - bench.model.time_ns(changed)));
    now = bench.model.time_ns(bench.cycle);
    uint64_t next_cycle = restart + ((now + 2000 - restart) / 1200 + 1) * 1200;
    straddle(bench, next_cycle, 0, 1, to);
    straddle(bench, next_cycle + 400, 0, 1, to);
    bench.drain(DRAIN_LIMIT);
  }

  bench.check_family(FAMILY_FILTER, 1);
  bench.finish(DRAIN_LIMIT);
}

// all 256 gates switching together every 82 ns, frames of every eighth gate ending at random cycles
void test_stream_gate_all(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  for (int port = 0; port < NUM_PORTS; port++) id_port(bench, port, KEY_NULL);
  bench.axil.max_delay = 0;
  const int step = 8;
  auto egress = [&](int gate) { return (gate / step) % NUM_PORTS; };
  auto destination = [&](int gate) { return station_mac(egress(gate), 0) | static_cast<uint64_t>(gate) << 16; };
  for (int gate = 0; gate < GATE_COUNT; gate++) {
    for (int k = 0; k < 2; k++) {
      std::array<uint32_t, 8> entry{};
      entry[0] = (k == gate % 2) ? 1u : 0u;
      entry[1] = 82;
      fast_table(bench, TABLE_GATE_LIST, OP_WRITE, static_cast<uint32_t>(gate * 256 + k), entry, 2);
    }
    if (gate % step) continue;
    std::array<uint32_t, 8> filter{};
    filter[1] = static_cast<uint32_t>(gate);
    fast_table(bench, TABLE_FILTER, OP_WRITE, static_cast<uint32_t>(gate), filter, 4);
    simple_stream(bench, KEY_NULL, destination(gate), 1, static_cast<uint32_t>(gate),
                  filter_record(static_cast<uint32_t>(gate)));
    bench.add_static(destination(gate), 1, static_cast<uint16_t>(1u << egress(gate)));
  }
  // the base leaves every change, issued one after another, far enough ahead to take the base as its swap time
  uint64_t base = bench.model.time_ns(bench.cycle) + 10000 + 200 * 256;
  for (int gate = 0; gate < GATE_COUNT; gate++)
    fast_table(bench, TABLE_GATE, OP_WRITE, static_cast<uint32_t>(gate), gate_words(2, 164, base, false, true), 6);
  // changes issued late may start a cycle after the base, so the gates that carry frames are read back
  for (int gate = 0; gate < GATE_COUNT; gate += step) settle_gate(bench, gate, 0);
  for (int gate : {77, 255}) settle_gate(bench, gate, 0);
  bench.axil.max_delay = 3;
  while (bench.model.time_ns(bench.cycle) < base) bench.tick();

  std::uniform_int_distribution<int> any_gate(0, GATE_COUNT - 1);
  std::uniform_int_distribution<int> any_length(60, 124);
  uint64_t near[2] = {0, 0};
  for (int k = 0; k < 3000; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      if (bench.drivers[port].queued_chars() > 200) continue;
      int gate = any_gate(bench.random) / step * step;
      while (egress(gate) == port) gate = (gate + step) % GATE_COUNT;
      bench.send(port, line(udp_frame(destination(gate), station_mac(port), any_length(bench.random), next_id++), 5,
                            GapMode::MINIMUM));
    }
    bench.tick();
  }
  bench.drain(DRAIN_LIMIT);
  // frames whose last byte fell in the cycle before a change or in the cycle of it
  for (const auto &entry : bench.sent) {
    uint64_t time = bench.model.time_ns(entry.second.end_cycle);
    if (time < base) continue;
    uint64_t into = (time - base) % 82;
    if (into < 3) near[1]++;
    if (into >= 80) near[0]++;
  }
  printf("frames ending within one cycle before a change: %llu, within one cycle after: %llu\n",
         static_cast<unsigned long long>(near[0]), static_cast<unsigned long long>(near[1]));
  if (near[0] < 20 || near[1] < 20) bench.error("too few frames near the gate changes");
  for (int gate : {0, 8, 128, 248}) bench.check_family(FAMILY_FILTER, gate);
  bench.finish(DRAIN_LIMIT);
}


// flow meters

// every egress port sends a C-tag, green frames keep their priority and yellow ones leave with DEI set
void remark_all(Bench &bench) {
  bench.write_vlan(1, static_cast<uint16_t>((1u << NUM_PORTS) - 1) | 1u << HOST_PORT, 0);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.write(reg::EDIT_BASE + 0x100 * static_cast<uint32_t>(port) + reg::REMARK_GREEN, 0x76543210);
    bench.write(reg::EDIT_BASE + 0x100 * static_cast<uint32_t>(port) + reg::REMARK_YELLOW, 0xFEDCBA98);
    bench.write(reg::EDIT_BASE + 0x100 * static_cast<uint32_t>(port) + reg::REMARK_CTRL, 3);
  }
}

const double METER_RATES[] = {100e6, 1e9, 5e9, 10e9, 25e9};

// random meters over random traffic; every frame's color shows in its drop or its remarked tag
void test_meter(Bench &bench) {
  begin(bench);
  const int stations = 4;
  for (int station = 0; station < stations; station++) learn_stations(bench, station);
  remark_all(bench);
  admin_gate(bench, 0, true);
  for (int port = 0; port < NUM_PORTS; port++) id_port(bench, port, KEY_NULL);

  const int half = NUM_PORTS / 2;
  const int meters = half * stations;
  std::uniform_int_distribution<int> any_rate(0, 4);
  std::uniform_int_distribution<int> any_burst(64, 6000);
  std::uniform_int_distribution<int> percent(0, 99);
  std::uniform_int_distribution<uint32_t> any_byte(0, 255);
  for (int meter = 0; meter < meters; meter++) {
    uint32_t flags = 0;
    if (percent(bench.random) < 50) flags |= 1;
    if (percent(bench.random) < 50) flags |= 2;
    if (percent(bench.random) < 15) flags |= 4;
    if (percent(bench.random) < 15) flags |= 8;
    if (percent(bench.random) < 50) flags |= 16;
    flags |= (any_byte(bench.random) & 0x55) << 8;
    uint32_t eir = percent(bench.random) < 20 ? 0 : rate_field(METER_RATES[any_rate(bench.random)]);
    write_meter(bench, static_cast<uint32_t>(meter), rate_field(METER_RATES[any_rate(bench.random)] / 4), eir,
                static_cast<uint32_t>(any_burst(bench.random)), static_cast<uint32_t>(any_burst(bench.random)), flags);
    write_filter(bench, static_cast<uint32_t>(meter), 0, 0, meter);
    int to = half + meter % half;
    int station = meter / half;
    simple_stream(bench, KEY_NULL, station_mac(to, station), 1, static_cast<uint32_t>(meter),
                  filter_record(static_cast<uint32_t>(meter)));
  }
  bench.table(TABLE_METER, OP_READ, 3);
  bench.table(TABLE_METER, OP_WRITE, static_cast<uint32_t>(METER_COUNT));
  if (bench.read(reg::METER_INFO) != bench.model.stream.register_value(reg::METER_INFO)) bench.error("METER_INFO");

  // ports of the lower half send to the upper half, one ingress port for each egress port
  std::uniform_int_distribution<int> any_length(64, 1518);
  std::uniform_int_distribution<int> any_station(0, stations - 1);
  std::uniform_int_distribution<int> any_gap(5, 40);
  for (int k = 0; k < 60; k++) {
    for (int port = 0; port < half; port++) {
      VlanTag tag{TPID_CTAG, static_cast<int>(any_byte(bench.random) & 7), static_cast<int>(any_byte(bench.random) & 1), 1};
      int station = any_station(bench.random);
      bench.send(port, line(udp_frame(station_mac(port + half, station), station_mac(port, station),
                                      any_length(bench.random) - FCS, next_id++, {tag}),
                            any_gap(bench.random), GapMode::MINIMUM));
    }
  }
  bench.drain(DRAIN_LIMIT);
  for (int meter = 0; meter < meters; meter++) bench.check_family(FAMILY_METER, meter);

  // two ports on one coupled meter in consecutive cycles, both orders, near the bucket limits
  const uint32_t coupled = static_cast<uint32_t>(meters);
  write_filter(bench, coupled, 0, 0, static_cast<int>(coupled));
  simple_stream(bench, KEY_NULL, station_mac(half, stations), 1, coupled, filter_record(coupled));
  learn_stations(bench, stations);
  int colors_second[3] = {0, 0, 0};
  for (int order = 0; order < 2; order++) {
    for (int slack : {-1, 0, 1, 200}) {
      const int first_length = 600, second_length = 400;
      write_meter(bench, coupled, rate_field(100e6), rate_field(100e6),
                  static_cast<uint32_t>(first_length + second_length + slack), 500, 2);
      int first_port = order ? 1 : 0, second_port = order ? 0 : 1;
      uint64_t end = bench.cycle + 400;
      send_ending_at(bench, first_port, to_station(first_port, half, first_length, stations), end);
      uint64_t second_id = 0;
      send_ending_at(bench, second_port, to_station(second_port, half, second_length, stations), end + 1, &second_id);
      bench.drain(DRAIN_LIMIT);
      int color = COLOR_RED;
      for (const Delivery &delivery : bench.deliveries) {
        if (delivery.expected.id != second_id) continue;
        color = (delivery.expected.data[14] >> 4) & 1 ? COLOR_YELLOW : COLOR_GREEN;
      }
      colors_second[color]++;
    }
  }
  printf("second frame on the coupled meter: %d green, %d yellow, %d red\n", colors_second[0], colors_second[1],
         colors_second[2]);
  if (!colors_second[0] || !colors_second[1]) bench.error("coupled meter cases did not reach both bucket sides");

  // mark-all-frames-red: a frame over both buckets is red and keeps the meter red until its next write
  write_meter(bench, coupled, rate_field(100e6), 0, 64, 0, 8);
  for (int k = 0; k < 3; k++) bench.send(k % 2, line(to_station(k % 2, half, 200, stations)));
  bench.drain(DRAIN_LIMIT);

  bench.check_family(FAMILY_METER, meters);
  for (int filter = 0; filter < 4; filter++) bench.check_family(FAMILY_FILTER, filter);
  bench.finish(DRAIN_LIMIT);
}

// realized green and yellow rates over 400,000 cycles, counted as bytes plus the change of the bucket
void test_meter_rate(Bench &bench) {
  begin(bench);
  const double rates[] = {100e6, 1e9, 10e9, 25e9};
  struct Measured {
    uint32_t meter;
    bool excess;
    double rate;
    std::vector<int> ports;
  };
  std::vector<Measured> measured;
  for (int k = 0; k < 4; k++) {
    std::vector<int> committed_ports = k < 3 ? std::vector<int>{0} : std::vector<int>{1, 2};
    std::vector<int> excess_ports = k < 3 ? std::vector<int>{3} : std::vector<int>{4, 5};
    measured.push_back({static_cast<uint32_t>(k), false, rates[k], committed_ports});
    measured.push_back({static_cast<uint32_t>(4 + k), true, rates[k], excess_ports});
  }
  // every frame is metered and then has no destination, since its VLAN holds only the ingress port
  for (int port = 0; port < NUM_PORTS; port++) {
    id_port(bench, port, KEY_NULL);
    bench.write_vlan(10 + port, static_cast<uint16_t>(1u << port), 0);
  }
  admin_gate(bench, 0, true);
  for (const Measured &entry : measured) {
    uint32_t field = rate_field(entry.rate);
    if (entry.excess)
      write_meter(bench, entry.meter, 0, field, 0, 4000, 0);
    else
      write_meter(bench, entry.meter, field, 0, 4000, 0, 0);
    write_filter(bench, entry.meter, 0, 0, static_cast<int>(entry.meter));
    for (int port : entry.ports)
      simple_stream(bench, KEY_NULL, 0x02AA00000000ull | entry.meter, 10 + port, entry.meter * 16 + static_cast<uint32_t>(port),
                    filter_record(entry.meter));
  }

  // offered load above every rate: shares of 10%, 30% and 60% of a port for the three lower rates
  // each port takes its meters in turn, one frame each time its line runs short
  std::vector<std::vector<uint32_t>> rotation(NUM_PORTS);
  for (const Measured &entry : measured)
    for (int port : entry.ports) rotation[static_cast<size_t>(port)].push_back(entry.meter);
  std::vector<size_t> turn(NUM_PORTS, 0);
  auto offer = [&](uint64_t until) {
    while (bench.cycle < until) {
      for (int port = 0; port < NUM_PORTS; port++) {
        const auto &meters = rotation[static_cast<size_t>(port)];
        if (meters.empty() || bench.drivers[port].queued_chars() > 3000) continue;
        uint32_t meter = meters[turn[static_cast<size_t>(port)]++ % meters.size()];
        int index = static_cast<int>(meter % 4);
        int length = index == 3 ? 1500 : index == 0 ? 200 : index == 1 ? 600 : 1200;
        bench.send(port, line(udp_frame(0x02AA00000000ull | meter, station_mac(port), length - FCS, next_id++,
                                        {VlanTag{TPID_CTAG, 0, 0, 10 + port}})));
      }
      bench.run(4);
    }
  };
  struct Reading {
    uint64_t time;
    unsigned __int128 level;
    uint64_t bytes;
  };
  auto reading = [&](const Measured &entry) {
    Reading value;
    TableResult state = bench.table(TABLE_METER, OP_READ, entry.meter, {}, false);
    value.time = bench.read(reg::METER_READ_TIME);
    uint32_t low = entry.excess ? state.data[6] : state.data[5];
    uint32_t high = entry.excess ? (state.data[7] >> 16) & 0xFFF : state.data[7] & 0xFFF;
    value.level = static_cast<unsigned __int128>(high) << 32 | low;
    bench.write(reg::FAMILY_SELECT, static_cast<uint32_t>(FAMILY_METER) << 16 | entry.meter);
    int n = entry.excess ? 3 : 1;
    value.bytes = bench.read(reg::FAMILY_COUNT_LO + 8 * n) | static_cast<uint64_t>(bench.read(reg::FAMILY_COUNT_LO + 8 * n + 4)) << 32;
    return value;
  };

  offer(bench.cycle + 20000);
  std::vector<Reading> first;
  for (const Measured &entry : measured) first.push_back(reading(entry));
  offer(first.back().time + 400000 + 50);
  std::vector<Reading> last;
  for (const Measured &entry : measured) last.push_back(reading(entry));
  for (size_t i = 0; i < measured.size(); i++) {
    const Measured &entry = measured[i];
    double window = static_cast<double>(last[i].time - first[i].time);
    double change = (static_cast<double>(last[i].level) - static_cast<double>(first[i].level)) / 16777216.0;
    double bytes = static_cast<double>(last[i].bytes - first[i].bytes) + change;
    double realized = bytes / window;
    double target = rate_field(entry.rate) / 16777216.0;
    double error = (realized - target) / target;
    printf("%s %6.1f Gb/s: %.0f bytes over %.0f cycles, realized %.6f bytes a cycle against %.6f, %+.4f%%\n",
           entry.excess ? "EIR" : "CIR", entry.rate / 1e9, bytes, window, realized, target, 100 * error);
    if (window < 400000) bench.error("meter window shorter than 400,000 cycles");
    if (error > 0.005 || error < -0.005)
      bench.error(std::string(entry.excess ? "EIR" : "CIR") + " of " + std::to_string(entry.rate) +
                  " b/s realized off by more than 0.5%");
  }
  bench.drain(DRAIN_LIMIT);
  for (const Measured &entry : measured) bench.check_family(FAMILY_METER, static_cast<int>(entry.meter));
  bench.finish(DRAIN_LIMIT);
}


// frame replication and elimination

uint64_t frame_number(const std::vector<uint8_t> &data) {
  // the payload id follows the UDP header
  size_t offset = ethertype_offset(data);
  if (offset + 8 <= data.size() && data[offset] == 0xF1 && data[offset + 1] == 0xC1) offset += RTAG_BYTES;
  size_t id = offset + 2 + 20 + 8;
  uint64_t value = 0;
  for (int i = 0; i < 8 && id + static_cast<size_t>(i) < data.size(); i++) value = value << 8 | data[id + static_cast<size_t>(i)];
  return value;
}

void test_frer(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  admin_gate(bench, 0, true);
  write_filter(bench, 0, 0, 0);
  bench.write(reg::FRER_TICK, 100);
  const int history = FRER_HISTORY;

  // talker on port 0 to a listener on port 6; copies leave on ports 2 and 3 with an R-TAG from generator 0,
  // come back on ports 4 and 5 with random loss on each path, and leave toward the listener stripped
  const int talker = 0, first_out = 2, second_out = 3, first_in = 4, second_in = 5, listener = 6;
  const uint64_t listener_mac = 0x02BB00000006ull;
  bench.write(reg::port(first_in, reg::PORT_VLAN), 2);
  bench.write(reg::port(second_in, reg::PORT_VLAN), 2);
  bench.write_vlan(2, static_cast<uint16_t>(1u << first_in | 1u << second_in | 1u << listener), 0x1FF);
  bench.add_static(listener_mac, 1, 1u << first_out);
  bench.add_static(listener_mac, 2, 1u << listener);
  id_port(bench, talker, KEY_NULL);
  id_port(bench, first_in, KEY_NULL);
  id_port(bench, second_in, KEY_NULL);
  HandleRecord talk = filter_record(0);
  talk.seqgen_valid = true;
  talk.seqgen = 0;
  talk.rtag_insert = 1u << first_out | 1u << second_out;
  talk.split = 1u << second_out;
  simple_stream(bench, KEY_NULL, listener_mac, 1, 1, talk);
  HandleRecord listen = filter_record(0);
  listen.recovery_valid = true;
  listen.recovery = 0;
  listen.rtag_strip = 1u << listener;
  simple_stream(bench, KEY_NULL, listener_mac, 2, 2, listen);
  write_recovery(bench, 0, false, history, false, 10);
  read_recovery(bench, 0);

  std::uniform_int_distribution<int> percent(0, 99);
  std::map<uint64_t, int> lost_path;
  std::vector<uint64_t> heard;
  uint64_t sequence = 0;
  std::set<uint64_t> dropped_both;
  bench.on_egress = [&](const GmiiReceived &received, const TxFrame &frame) {
    int port = received.port;
    if (port == first_out || port == second_out) {
      size_t offset = ethertype_offset(received.data);
      uint16_t number = static_cast<uint16_t>(received.data[offset + 4] << 8 | received.data[offset + 5]);
      int path = port == first_out ? 1 : 2;
      if (lost_path[number] == path || dropped_both.count(number)) return;
      bench.send(path == 1 ? first_in : second_in, line(received.data, 24));
    } else if (port == listener) {
      heard.push_back(frame_number(received.data));
    }
  };
  std::vector<uint64_t> spoken;
  auto talk_frames = [&](int count, int loss_percent, bool both_lost_once) {
    for (int k = 0; k < count; k++) {
      uint16_t number = static_cast<uint16_t>(bench.model.stream.generator(0) + k);
      int draw = percent(bench.random);
      lost_path[number] = draw < loss_percent ? 1 : draw < 2 * loss_percent ? 2 : 0;
      if (both_lost_once && k == count / 2) dropped_both.insert(number);
    }
    for (int k = 0; k < count; k++) {
      // one length for every frame, so that a copy on one path never overtakes the number before it on the other
      std::vector<uint8_t> data = udp_frame(listener_mac, station_mac(talker), 252, next_id++);
      spoken.push_back(frame_number(data));
      bench.send(talker, line(data, 40));
    }
    bench.drain(DRAIN_LIMIT);
    sequence += static_cast<uint64_t>(count);
  };
  talk_frames(300, 15, false);
  bench.run(10 * 100 + 100 + 2200);

  // after a pause past the reset period the numbers jump to 65,530 and wrap with one number lost on both paths,
  // then a second pause resets the function again
  std::array<uint32_t, 8> next{};
  next[0] = 65530;
  bench.table(TABLE_SEQGEN, OP_WRITE, 0, next);
  talk_frames(12, 10, true);
  read_recovery(bench, 0);
  bench.run(10 * 100 + 100 + 2200);
  talk_frames(6, 0, false);
  read_recovery(bench, 0);
  bench.on_egress = nullptr;

  // the listener hears each number once, in order, except the one lost on both paths
  std::vector<uint64_t> wanted;
  for (size_t k = 0; k < spoken.size(); k++) {
    uint16_t number = static_cast<uint16_t>(k < 300 ? k : 65530 + (k - 300));
    if (k >= 300 && k < 312 && dropped_both.count(number)) continue;
    wanted.push_back(spoken[k]);
  }
  if (heard != wanted) {
    size_t first = 0;
    while (first < heard.size() && first < wanted.size() && heard[first] == wanted[first]) first++;
    bench.error("listener heard " + std::to_string(heard.size()) + " frames, wanted " + std::to_string(wanted.size()) +
                " in order; first difference at frame " + std::to_string(first) + ": heard " +
                (first < heard.size() ? std::to_string(heard[first]) : "none") + ", wanted " +
                (first < wanted.size() ? std::to_string(wanted[first]) : "none"));
  }
  for (size_t k = 1; k < heard.size(); k++) {
    if (heard[k] == heard[k - 1]) bench.error("listener heard a duplicate");
  }
  bench.check_family(FAMILY_RECOVERY, 0);
  bench.check_family(FAMILY_SEQGEN, 0);

  // copies of one number on two ports: the first has a bad FCS, or is red at a meter that was never written
  id_port(bench, first_in, KEY_SOURCE_MAC);
  const uint64_t copy_source = station_mac(7, 3);
  HandleRecord red = filter_record(1);
  red.recovery_valid = true;
  red.recovery = 1;
  write_filter(bench, 1, 0, 0, 1);
  simple_stream(bench, KEY_SOURCE_MAC, copy_source, 2, 3, red);
  HandleRecord good = filter_record(0);
  good.recovery_valid = true;
  good.recovery = 1;
  const uint64_t copy_destination = 0x02BB00000016ull;
  bench.add_static(copy_destination, 2, 1u << listener);
  simple_stream(bench, KEY_NULL, copy_destination, 2, 4, good);
  write_recovery(bench, 1, false, history);
  for (int number : {100, 101}) {
    std::vector<uint8_t> data = with_rtag(udp_frame(copy_destination, copy_source, 200, next_id++), static_cast<uint16_t>(number));
    uint64_t end = bench.cycle + 300;
    send_ending_at(bench, first_in, data, end, nullptr, number == 100);
    send_ending_at(bench, second_in, data, end + 20);
    bench.drain(DRAIN_LIMIT);
  }
  bench.check_family(FAMILY_RECOVERY, 1);

  // vector recovery at both history lengths and match recovery with old, duplicate, rogue and tagless frames
  const int probe = 7;
  id_port(bench, probe, KEY_NULL);
  const int lengths[] = {2, history};
  for (int variant = 0; variant < 3; variant++) {
    uint32_t function = 2 + static_cast<uint32_t>(variant);
    bool match = variant == 2;
    write_recovery(bench, function, match, match ? 2 : lengths[variant], variant == 1);
    uint64_t destination = 0x02BB00000020ull + function;
    bench.add_static(destination, 1, 1u << listener);
    HandleRecord record = filter_record(0);
    record.recovery_valid = true;
    record.recovery = function;
    simple_stream(bench, KEY_NULL, destination, 1, 10 + function, record);
    const int numbers[] = {10, 11, 13, 12, 12, 11, 9, 40, 41, 7, -1, 42, 42, 300, 43, 75, 44, -1, 45};
    for (int number : numbers) {
      std::vector<uint8_t> data = udp_frame(destination, station_mac(probe), 100, next_id++);
      if (number >= 0) data = with_rtag(data, static_cast<uint16_t>(number));
      bench.send(probe, line(data, 40));
    }
    bench.drain(DRAIN_LIMIT);
    read_recovery(bench, function);
    bench.check_family(FAMILY_RECOVERY, static_cast<int>(function));
  }

  // individual recovery drops the second copy of a number arriving on one port pair without a sequence function
  HandleRecord individual = filter_record(0);
  individual.individual_valid = true;
  individual.individual = 5;
  write_recovery(bench, 5, true, 2);
  const uint64_t individual_destination = 0x02BB00000030ull;
  bench.add_static(individual_destination, 1, 1u << listener);
  simple_stream(bench, KEY_NULL, individual_destination, 1, 20, individual);
  for (int number : {5, 5, 6, 7, 7, 6}) {
    bench.send(probe, line(with_rtag(udp_frame(individual_destination, station_mac(probe), 100, next_id++),
                                     static_cast<uint16_t>(number)), 40));
  }
  bench.drain(DRAIN_LIMIT);
  read_recovery(bench, 5, true);
  bench.check_family(FAMILY_RECOVERY, 5);

  // latent error detection: frames on one path only raise the error, and after a clear both paths keep it quiet
  const uint64_t latent_destination = 0x02BB00000040ull;
  bench.add_static(latent_destination, 1, 1u << listener);
  HandleRecord latent = filter_record(0);
  latent.recovery_valid = true;
  latent.recovery = 6;
  simple_stream(bench, KEY_NULL, latent_destination, 1, 21, latent);
  write_recovery(bench, 6, false, history, false, 0, true, 2, 5, 20, 0);
  bench.write(reg::IRQ_ENABLE, irq::FRER_LATENT);
  for (int number = 0; number < 12; number++)
    bench.send(probe, line(with_rtag(udp_frame(latent_destination, station_mac(probe), 100, next_id++),
                                     static_cast<uint16_t>(number)), 40));
  bench.drain(DRAIN_LIMIT);
  bench.run(20 * 100 + 200 + 2200);
  read_recovery(bench, 6);
  uint32_t latent_status = bench.read(reg::FRER_LATENT);
  if (latent_status != (0x80000000u | 6)) bench.error("FRER_LATENT reads " + std::to_string(latent_status));
  if (!(bench.read(reg::IRQ_STATUS) & irq::FRER_LATENT)) bench.error("IRQ_STATUS bit 9 clear after a latent error");
  bench.write(reg::FRER_LATENT, 0x80000000u);
  bench.write(reg::IRQ_STATUS, irq::FRER_LATENT);
  write_recovery(bench, 6, false, history, false, 0, true, 2, 5, 20, 0);
  id_port(bench, 1, KEY_NULL);
  for (int number = 0; number < 12; number++) {
    std::vector<uint8_t> data = with_rtag(udp_frame(latent_destination, station_mac(probe), 100, next_id++),
                                          static_cast<uint16_t>(number));
    bench.send(probe, line(data, 40));
    bench.send(1, line(data, 40));
  }
  bench.drain(DRAIN_LIMIT);
  bench.run(20 * 100 + 200 + 2200);
  read_recovery(bench, 6);
  if (bench.read(reg::FRER_LATENT) & 0x80000000u) bench.error("FRER_LATENT set again with both paths working");
  if (bench.read(reg::IRQ_STATUS) & irq::FRER_LATENT) bench.error("IRQ_STATUS bit 9 set again with both paths working");
  bench.write(reg::IRQ_ENABLE, 0);
  bench.check_family(FAMILY_RECOVERY, 6);

  bench.model.stream.settle(bench.cycle);
  bench.finish(DRAIN_LIMIT);
}


// frames with an S-tag alone, with and without an R-TAG, flooded in their port's VLAN: ports that push a C-tag
// ahead of the S-tag and ports that leave the frame as received, each with R-TAG insert, rewrite and strip
void test_vlan_stag(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  admin_gate(bench, 0, true);
  write_filter(bench, 0, 0, 0);

  const int vid = 40;
  const uint16_t network = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  const int pushing[] = {1, 3 % NUM_PORTS};
  uint16_t untagged = network;
  for (int port : pushing) untagged = static_cast<uint16_t>(untagged & ~(1u << port));
  bench.write_vlan(vid, network, untagged);
  const int sources[] = {0, NUM_PORTS - 1};
  for (int port : sources) {
    bench.write(reg::port(port, reg::PORT_VLAN), static_cast<uint32_t>(vid) | 5u << 12);
    id_port(bench, port, KEY_NULL);
  }

  // a null stream on broadcast in VID 40 inserts on a pushing and a plain port and strips on another such pair
  HandleRecord record = filter_record(0);
  record.seqgen_valid = true;
  record.seqgen = 3;
  record.rtag_insert = static_cast<uint16_t>(1u << 3 % NUM_PORTS | 1u << 2);
  record.rtag_strip = static_cast<uint16_t>(1u << 1 | 1u << (NUM_PORTS - 2));
  simple_stream(bench, KEY_NULL, BROADCAST, vid, 40, record);
  std::array<uint32_t, 8> next{};
  next[0] = 65533;
  bench.table(TABLE_SEQGEN, OP_WRITE, 3, next);

  // unknown unicast floods in the same VID without a stream entry
  const uint64_t unknown = 0x02CC00000040ull;
  const int lengths[] = {64, 65, 70, 127, 300, 1500};
  uint16_t number = 65530;
  int sent = 0;
  for (int length : lengths) {
    for (bool carries_rtag : {false, true}) {
      for (uint64_t destination : {BROADCAST, unknown}) {
        int from = sources[sent % 2];
        int pcp = sent % 8;
        // the R-TAG adds six octets, so the frame keeps its length on the line
        int body = length - FCS - (carries_rtag ? RTAG_BYTES : 0);
        std::vector<uint8_t> data = udp_frame(destination, station_mac(from, 4), body, next_id++,
                                              {VlanTag{TPID_STAG, pcp, sent % 3 == 0, 100 + sent}});
        if (carries_rtag) data = with_rtag(data, number++);
        bench.send(from, line(data, 24));
        sent++;
      }
    }
  }
  bench.drain(DRAIN_LIMIT);
  bench.check_family(FAMILY_SEQGEN, 3);
  printf("S-tag: %d frames with an S-tag alone, half of them with an R-TAG\n", sent);
  bench.finish(DRAIN_LIMIT);
}

// numbers sent on one recovery path
struct WrapPath {
  int port = 0;
  std::vector<int> numbers;
};

// recovery across the wrap of the sequence number: 65,535 then 0 at one function, a number lost after the wrap,
// and a reset timeout; then two paths across the wrap with losses on each, and the match algorithm
void test_frer_wrap(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  admin_gate(bench, 0, true);
  write_filter(bench, 0, 0, 0);
  const uint32_t tick = 100;
  const uint32_t reset_ticks = 10;
  bench.write(reg::FRER_TICK, tick);

  const int first_in = 4 % NUM_PORTS, second_in = 5 % NUM_PORTS, listener = 6 % NUM_PORTS;
  id_port(bench, first_in, KEY_NULL);
  id_port(bench, second_in, KEY_NULL);
  const uint32_t vector_function = 7, match_function = 8;
  const uint64_t vector_destination = 0x02BB00000057ull, match_destination = 0x02BB00000058ull;
  for (uint32_t function : {vector_function, match_function}) {
    uint64_t destination = function == vector_function ? vector_destination : match_destination;
    bench.add_static(destination, 1, static_cast<uint16_t>(1u << listener));
    HandleRecord record = filter_record(0);
    record.recovery_valid = true;
    record.recovery = function;
    record.rtag_strip = static_cast<uint16_t>(1u << listener);
    simple_stream(bench, KEY_NULL, destination, 1, 50 + function, record);
  }
  write_recovery(bench, vector_function, false, 4, false, reset_ticks);
  write_recovery(bench, match_function, true, 2, false, reset_ticks);

  std::map<uint64_t, int> number_of;
  std::vector<uint64_t> heard;
  bench.on_egress = [&](const GmiiReceived &received, const TxFrame &) {
    if (received.port == listener) heard.push_back(frame_number(received.data));
  };
  // both paths carry the same frame for a number; a path leaves out the numbers it loses
  auto send_paths = [&](uint64_t destination, const std::vector<WrapPath> &paths) {
    std::map<int, std::vector<uint8_t>> frames;
    for (const WrapPath &path : paths) {
      for (int number : path.numbers) {
        if (!frames.count(number)) {
          frames[number] = with_rtag(udp_frame(destination, station_mac(path.port, 5), 120, next_id++),
                                     static_cast<uint16_t>(number));
          number_of[frame_number(frames[number])] = number;
        }
        bench.send(path.port, line(frames[number], 40));
      }
    }
    bench.drain(DRAIN_LIMIT);
  };
  auto pause_past_reset = [&]() { bench.run(reset_ticks * tick + tick + 2200); };
  // the order of two copies picked in one slot follows the arbitration, so two paths are compared as a set
  auto expect_heard = [&](const char *what, std::vector<int> wanted, bool in_order) {
    std::vector<int> got;
    for (uint64_t id : heard) got.push_back(number_of.count(id) ? number_of[id] : -1);
    heard.clear();
    if (!in_order) {
      std::sort(got.begin(), got.end());
      std::sort(wanted.begin(), wanted.end());
    }
    if (got != wanted) {
      std::string text = std::string(what) + ": listener heard";
      for (int number : got) text += " " + std::to_string(number);
      text += ", wanted";
      for (int number : wanted) text += " " + std::to_string(number);
      bench.error(text);
    }
  };

  // counts worked out by hand from the vector algorithm, beside the model's
  auto expect_counts = [&](const char *what, std::initializer_list<std::pair<int, uint64_t>> counts) {
    bench.write(reg::FAMILY_SELECT, static_cast<uint32_t>(FAMILY_RECOVERY) << 16 | vector_function);
    for (const auto &[n, wanted] : counts) {
      uint64_t low = bench.read(reg::FAMILY_COUNT_LO + 8 * static_cast<uint32_t>(n));
      uint64_t high = bench.read(reg::FAMILY_COUNT_LO + 8 * static_cast<uint32_t>(n) + 4);
      if ((high << 32 | low) != wanted)
        bench.error(std::string(what) + ": recovery counter " + std::to_string(n) + " reads " +
                    std::to_string(high << 32 | low) + ", wanted " + std::to_string(wanted));
    }
  };
  constexpr int PASSED = 0, OUT_OF_ORDER = 2, LOST = 4, RESETS = 6;

  // one path: 65,534, 1, 3 and 4 never come, and each counts as lost when it leaves the history of 4, after the wrap
  send_paths(vector_destination, {{first_in, {65532, 65533, 65535, 0, 2, 5, 6, 7, 8}}});
  expect_heard("one path across the wrap", {65532, 65533, 65535, 0, 2, 5, 6, 7, 8}, true);
  read_recovery(bench, vector_function);
  bench.check_family(FAMILY_RECOVERY, static_cast<int>(vector_function));
  expect_counts("one path", {{PASSED, 9}, {OUT_OF_ORDER, 3}, {LOST, 4}, {RESETS, 0}});
  pause_past_reset();
  read_recovery(bench, vector_function);
  bench.check_family(FAMILY_RECOVERY, static_cast<int>(vector_function));
  expect_counts("pause after one path", {{RESETS, 1}});

  // two paths after the reset, each losing numbers around the wrap, 65,535 and 2 lost on both
  send_paths(vector_destination, {{first_in, {65532, 65533, 0, 1, 3, 4}}, {second_in, {65532, 65534, 0, 3, 4, 5}}});
  expect_heard("two paths across the wrap", {65532, 65533, 65534, 0, 1, 3, 4, 5}, false);
  read_recovery(bench, vector_function);
  pause_past_reset();
  read_recovery(bench, vector_function);
  bench.check_family(FAMILY_RECOVERY, static_cast<int>(vector_function));
  expect_counts("two paths", {{PASSED, 17}, {LOST, 5}, {RESETS, 2}});

  // the match algorithm discards only the repeat of the last number, across the wrap as elsewhere
  send_paths(match_destination, {{first_in, {65534, 65535, 65535, 0, 0, 1, 65535, 2}}});
  expect_heard("match across the wrap", {65534, 65535, 0, 1, 65535, 2}, true);
  read_recovery(bench, match_function);
  bench.check_family(FAMILY_RECOVERY, static_cast<int>(match_function));
  bench.on_egress = nullptr;

  bench.model.stream.settle(bench.cycle);
  bench.finish(DRAIN_LIMIT);
}

// reset in mid-traffic with the per-stream state in use, and access in the first cycle after reset
void stream_setup(Bench &bench) {
  admin_gate(bench, 0, true);
  for (int port = 0; port < NUM_PORTS; port++) id_port(bench, port, KEY_NULL);
  for (int to = 0; to < NUM_PORTS; to++) {
    uint32_t index = static_cast<uint32_t>(to);
    write_meter(bench, index, rate_field(5e9), rate_field(2e9), 3000, 3000, 2);
    write_filter(bench, index, 1200, 0, to);
    HandleRecord record = filter_record(index);
    record.seqgen_valid = true;
    record.seqgen = index;
    record.rtag_insert = static_cast<uint16_t>(1u << to);
    simple_stream(bench, KEY_NULL, station_mac(to), 1, index + 1, record);
  }
  write_recovery(bench, 0, false, FRER_HISTORY, false, 0);
}

void stream_traffic(Bench &bench, int frames_per_port) {
  std::uniform_int_distribution<int> any_length(64, 1518);
  for (int k = 0; k < frames_per_port; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int to = (port + 1 + k % (NUM_PORTS - 1)) % NUM_PORTS;
      bench.send(port, line(to_station(port, to, any_length(bench.random)), 24));
    }
  }
}

void test_stream_reset(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  stream_setup(bench);
  stream_traffic(bench, 12);
  bench.run(1500);
  bench.deliveries.clear();
  bench.reset(20);

  // the per-stream regions answer from the first cycle after reset, and counters read zero meanwhile
  bench.axil.max_delay = 0;
  uint32_t config = bench.read(reg::ID_PORT_CFG);
  if (bench.axil.address_cycle != 0) bench.error("ID_PORT_CFG read after reset not taken in the first cycle");
  if (config != 0) bench.error("ID_PORT_CFG after reset reads " + std::to_string(config));
  bench.write(reg::FAMILY_SELECT, 1u << 16);
  if (bench.read(reg::FAMILY_COUNT_LO) != 0) bench.error("family counter during initialization not zero");
  for (uint32_t address : {reg::METER_INFO, reg::FRER_TICK, reg::ID_TABLE_STATUS, static_cast<uint32_t>(0x5000)}) {
    uint32_t value = bench.read(address);
    if (value != bench.model.stream.register_value(address))
      bench.error("register " + std::to_string(address) + " after reset reads " + std::to_string(value));
  }
  bench.axil.max_delay = 3;
  bench.wait_init();

  // every table is back to its initial state
  bench.table(TABLE_STREAM, OP_READ, 0);
  bench.table(TABLE_STREAM, OP_READ, HANDLE_RECORD_BASE + 1);
  bench.table(TABLE_FILTER, OP_READ, 1);
  bench.table(TABLE_GATE, OP_READ, 0);
  bench.table(TABLE_METER, OP_READ, 1, {}, false);
  bench.table(TABLE_RECOVERY, OP_READ, 0);
  bench.table(TABLE_SEQGEN, OP_READ, 1);
  for (int family = 0; family < FAMILY_COUNT; family++) bench.check_family(family, 1);

  learn_stations(bench);
  stream_setup(bench);
  stream_traffic(bench, 8);
  bench.drain(DRAIN_LIMIT);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.check_family(FAMILY_METER, port);
    bench.check_family(FAMILY_FILTER, port);
    bench.check_family(FAMILY_SEQGEN, port);
  }
  bench.finish(DRAIN_LIMIT);
}

// the reduced regression of the smallest and largest builds: every per-stream unit carries traffic
void test_stream_regression(Bench &bench) {
  begin(bench);
  learn_stations(bench);
  stream_setup(bench);
  std::vector<ListEntry> list = {{true, -1, 2000}, {false, -1, 300}, {true, 5, 700}};
  gate_list(bench, 1, list);
  write_filter(bench, 0, 1200, 1, 0);
  config_change(bench, 1, 3, 3000, bench.model.time_ns(bench.cycle) + 8000, true);
  settle_gate(bench, 1);
  stream_traffic(bench, 10);
  bench.drain(DRAIN_LIMIT);

  // recovery on one port at the build's history length
  const int probe = NUM_PORTS - 1;
  const uint64_t destination = 0x02BB00000050ull;
  bench.add_static(destination, 1, 1u << 0);
  HandleRecord record = filter_record(NUM_PORTS);
  write_filter(bench, NUM_PORTS, 0, 0);
  record.recovery_valid = true;
  record.recovery = 0;
  record.rtag_strip = 1u << 0;
  simple_stream(bench, KEY_NULL, destination, 1, 40, record);
  for (int number : {1, 2, 2, 4, 3, 3, -1, 5, 90, 6})
    bench.send(probe, line(number < 0 ? udp_frame(destination, station_mac(probe), 100, next_id++)
                                      : with_rtag(udp_frame(destination, station_mac(probe), 100, next_id++),
                                                  static_cast<uint16_t>(number)),
                           40));
  bench.drain(DRAIN_LIMIT);
  read_recovery(bench, 0);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.check_family(FAMILY_METER, port);
    bench.check_family(FAMILY_FILTER, port);
  }
  bench.check_family(FAMILY_RECOVERY, 0);
  bench.finish(DRAIN_LIMIT);
}

// statistics read while traffic moves them

constexpr int RESERVED_FIRST = 28;
constexpr int RESERVED_LAST = 31;

struct WatchedRow {
  int family;
  int row;
};

// every value a counter or a family row took in the model, in order, for reads taken while they move
struct CounterTrail {
  std::map<std::pair<int, int>, std::vector<uint64_t>> port;
  std::map<std::pair<int, int>, std::vector<std::array<uint64_t, FAMILY_COUNTERS>>> family;

  void sample(const Bench &bench, const std::vector<WatchedRow> &rows) {
    for (int p = 0; p < MASK_BITS; p++) {
      if (p >= NUM_PORTS && p != HOST_PORT) continue;
      for (int n = 0; n < NUM_COUNTERS; n++) {
        auto &values = port[{p, n}];
        uint64_t value = bench.model.counter(p, n);
        if (values.empty() || values.back() != value) values.push_back(value);
      }
    }
    for (const WatchedRow &watched : rows) {
      std::array<uint64_t, FAMILY_COUNTERS> value{};
      for (int n = 0; n < FAMILY_COUNTERS; n++) value[n] = bench.model.stream.family_counter(watched.family, watched.row, n);
      auto &values = family[{watched.family, watched.row}];
      if (values.empty() || values.back() != value) values.push_back(value);
    }
  }
};

struct PortRead {
  int port;
  int n;
  uint64_t value;
  uint64_t cycle;
};

struct RowRead {
  WatchedRow watched;
  std::array<uint64_t, FAMILY_COUNTERS> value;
  uint64_t cycle;
};

// the position of a read value in its trail, which may not fall behind the previous read of that counter
template <typename Value>
bool place_read(const std::vector<Value> &trail, const Value &value, size_t &position) {
  for (size_t i = position; i < trail.size(); i++) {
    if (trail[i] == value) {
      position = i;
      return true;
    }
  }
  return false;
}

void test_stats(Bench &bench) {
  begin(bench);
  for (int port = 0; port < NUM_PORTS; port++)
    bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
  admin_gate(bench, 0, true);
  admin_gate(bench, 1, false);

  // four streams from ports 0 to 3 into the upper ports: metered with an SDU limit, gated shut, numbered, and
  // recovered
  const int streams = 4;
  const int upper = NUM_PORTS / 2;
  const uint32_t meter = 1, sdu_limit = 1000;
  const uint32_t generator = 2, recovery = 3;
  for (int port = 0; port < streams; port++) id_port(bench, port, KEY_NULL);
  write_meter(bench, meter, rate_field(2e9), rate_field(3e9), 4000, 4000, 0);
  write_filter(bench, 1, sdu_limit, 0, static_cast<int>(meter));
  write_filter(bench, 2, 0, 1);
  write_filter(bench, 3, 0, 0);
  write_filter(bench, 4, 0, 0);
  write_recovery(bench, recovery, false, 8);
  std::vector<uint64_t> destinations;
  for (int k = 0; k < streams; k++) {
    uint64_t destination = station_mac(upper + k % upper, 1);
    destinations.push_back(destination);
    bench.add_static(destination, 1, static_cast<uint16_t>(1u << (upper + k % upper)));
    HandleRecord record = filter_record(static_cast<uint32_t>(k + 1));
    if (k == 2) {
      record.seqgen_valid = true;
      record.seqgen = generator;
      record.rtag_insert = static_cast<uint16_t>(1u << (upper + k % upper));
    }
    if (k == 3) {
      record.recovery_valid = true;
      record.recovery = recovery;
    }
    simple_stream(bench, KEY_NULL, destination, 1, static_cast<uint32_t>(50 + k), record);
  }
  std::vector<WatchedRow> rows = {{FAMILY_FILTER, 1}, {FAMILY_FILTER, 2}, {FAMILY_METER, static_cast<int>(meter)},
                                  {FAMILY_SEQGEN, static_cast<int>(generator)},
                                  {FAMILY_RECOVERY, static_cast<int>(recovery)}};

  CounterTrail trail;
  trail.sample(bench, rows);
  bench.on_tick = [&bench, &trail, &rows]() { trail.sample(bench, rows); };

  // stream traffic on the lower ports, plain traffic with receive errors from the upper ports back to them
  std::uniform_int_distribution<int> any_length(64, 1518);
  std::uniform_int_distribution<int> percent(0, 99);
  int number = 0;
  const int frames = 120;
  for (int k = 0; k < frames; k++) {
    for (int port = 0; port < streams; port++) {
      std::vector<uint8_t> data =
          udp_frame(destinations[port], station_mac(port), any_length(bench.random) - FCS, next_id++);
      if (port == 3) {
        int draw = percent(bench.random);
        number += draw < 15 ? 0 : draw < 25 ? 2 : draw < 30 ? -1 : 1;
        number = std::max(number, 0);
        data = with_rtag(data, static_cast<uint16_t>(number));
      }
      bench.send(port, line(data));
    }
    for (int port = upper; port < NUM_PORTS; port++) {
      int draw = percent(bench.random);
      // a frame to a station behind its own ingress port has no destination left
      int to = draw >= 10 && draw < 13 ? port : (port - upper + k) % upper;
      GmiiFrame frame = line(to_station(port, to, draw < 5 ? 40 : any_length(bench.random)));
      frame.bad_fcs = draw >= 5 && draw < 10;
      bench.send(port, frame);
    }
  }

  // reads while the counters move: a port counter as low then high word, a family row through its snapshot
  const int watched_counters[] = {RX_FRAMES, RX_BYTES,   RX_FCS_ERR, RX_RUNT,   TX_FRAMES,  TX_BYTES,
                                  DROP_FILTER, DROP_GATE, DROP_METER, DROP_FRER, DROP_NO_DEST};
  std::uniform_int_distribution<int> any_port(0, NUM_PORTS - 1);
  std::uniform_int_distribution<size_t> any_counter(0, std::size(watched_counters) - 1);
  std::uniform_int_distribution<size_t> any_row(0, rows.size() - 1);
  std::vector<PortRead> port_reads;
  std::vector<RowRead> row_reads;
  while (!bench.traffic_idle()) {
    if (percent(bench.random) < 80) {
      PortRead read{any_port(bench.random), watched_counters[any_counter(bench.random)], 0, bench.cycle};
      uint64_t low = bench.read(reg::counter(read.port, read.n));
      uint64_t high = bench.read(reg::counter(read.port, read.n) + 4);
      read.value = high << 32 | low;
      port_reads.push_back(read);
    } else {
      RowRead read{rows[any_row(bench.random)], {}, bench.cycle};
      bench.write(reg::FAMILY_SELECT, static_cast<uint32_t>(read.watched.family) << 16 |
                                          static_cast<uint32_t>(read.watched.row));
      for (int n = 0; n < FAMILY_COUNTERS; n++) {
        uint64_t low = bench.read(reg::FAMILY_COUNT_LO + 8 * static_cast<uint32_t>(n));
        uint64_t high = bench.read(reg::FAMILY_COUNT_LO + 8 * static_cast<uint32_t>(n) + 4);
        read.value[static_cast<size_t>(n)] = high << 32 | low;
      }
      row_reads.push_back(read);
    }
  }
  bench.drain(DRAIN_LIMIT);
  bench.on_tick = nullptr;

  // every read value is one the counter held, in the order read
  std::map<std::pair<int, int>, size_t> port_position;
  int moving_port_reads = 0;
  for (const PortRead &read : port_reads) {
    auto key = std::make_pair(read.port, read.n);
    const auto &values = trail.port[key];
    if (read.value != 0 && read.value != values.back()) moving_port_reads++;
    if (!place_read(values, read.value, port_position[key]))
      bench.error("port " + std::to_string(read.port) + " " + counter_names[read.n] + " read " +
                  std::to_string(read.value) + " at cycle " + std::to_string(read.cycle) +
                  ", not a value the counter held at or after the previous read");
  }
  std::map<std::pair<int, int>, size_t> row_position;
  int moving_row_reads = 0;
  static const char *const family_names[] = {"filter", "meter", "recovery", "generator"};
  for (const RowRead &read : row_reads) {
    auto key = std::make_pair(read.watched.family, read.watched.row);
    const auto &values = trail.family[key];
    if (read.value != values.front() && read.value != values.back()) moving_row_reads++;
    if (!place_read(values, read.value, row_position[key])) {
      std::string text;
      for (uint64_t value : read.value) text += " " + std::to_string(value);
      bench.error(std::string(family_names[read.watched.family]) + " row " + std::to_string(read.watched.row) +
                  " snapshot at cycle " + std::to_string(read.cycle) + " reads" + text +
                  ", not a state the row held at or after the previous snapshot");
    }
  }
  printf("statistics read while moving: %zu port counter reads (%d between the first and last value), %zu family "
         "snapshots (%d between)\n",
         port_reads.size(), moving_port_reads, row_reads.size(), moving_row_reads);
  if (moving_port_reads < 20 || moving_row_reads < 5) bench.error("too few reads caught the counters moving");

  // every watched counter moved, so the final compare checks a count and not only a zero
  for (const WatchedRow &watched : rows) {
    const auto &final_row = trail.family[{watched.family, watched.row}].back();
    int used = 0;
    for (uint64_t value : final_row) used += value != 0;
    printf("%s row %d:", family_names[watched.family], watched.row);
    for (uint64_t value : final_row) printf(" %llu", static_cast<unsigned long long>(value));
    printf("\n");
    if (used == 0) bench.error(std::string(family_names[watched.family]) + " row " + std::to_string(watched.row) +
                               " never moved");
    bench.check_family(watched.family, watched.row);
  }
  for (int n : watched_counters) {
    uint64_t total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += bench.model.counter(port, n);
    if (total == 0) bench.error(std::string(counter_names[n]) + " never moved");
  }

  // latent error resets come from scan visits, which the model does not follow, so they are counted from the
  // rule here: each comes at the first visit at least the period after the last one, a visit every scan
  const uint32_t latent_function = 7, tick = 100, latent_reset = 30;
  const uint64_t scan_cycles = 1024;
  bench.write(reg::FRER_TICK, tick);
  write_recovery(bench, latent_function, false, 8, false, 0, true, 2, 0, 0, latent_reset);
  uint64_t restarted = bench.cycle;
  uint64_t earliest = (latent_reset - 1) * tick + 1, latest = latent_reset * tick + scan_cycles;
  for (uint64_t resets = 1; resets <= 2; resets++) {
    // a read inside the window where exactly `resets` have surely happened
    uint64_t from = resets * latest, to = (resets + 1) * earliest;
    if (from >= to) {
      bench.error("latent reset windows overlap");
      break;
    }
    bench.run(restarted + (from + to) / 2 - bench.cycle);
    bench.write(reg::FAMILY_SELECT, static_cast<uint32_t>(FAMILY_RECOVERY) << 16 | latent_function);
    for (int n = 0; n < FAMILY_COUNTERS; n++) {
      uint64_t low = bench.read(reg::FAMILY_COUNT_LO + 8 * static_cast<uint32_t>(n));
      uint64_t high = bench.read(reg::FAMILY_COUNT_LO + 8 * static_cast<uint32_t>(n) + 4);
      uint64_t expected = n == FAMILY_COUNTERS - 1 ? resets : bench.model.stream.family_counter(FAMILY_RECOVERY, static_cast<int>(latent_function), n);
      if ((high << 32 | low) != expected)
        bench.error("recovery row " + std::to_string(latent_function) + " counter " + std::to_string(n) + " reads " +
                    std::to_string(high << 32 | low) + ", expected " + std::to_string(expected) + " at " +
                    std::to_string(bench.cycle - restarted) + " cycles after the write");
    }
  }

  // reserved counters read zero in both words
  for (int port = 0; port < MASK_BITS; port++) {
    if (port >= NUM_PORTS && port != HOST_PORT) continue;
    for (int n = RESERVED_FIRST; n <= RESERVED_LAST; n++) {
      uint32_t low = bench.read(reg::counter(port, n));
      uint32_t high = bench.read(reg::counter(port, n) + 4);
      if (low != 0 || high != 0)
        bench.error("port " + std::to_string(port) + " reserved counter " + std::to_string(n) + " reads " +
                    std::to_string(high) + ":" + std::to_string(low));
    }
  }
  bench.finish(DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_stream_tests() {
  static const std::vector<TopTest> tests = {
      {"stream_id", test_stream_id, 400000},
      {"stream_table", test_stream_table, 600000},
      {"stream_filter", test_stream_filter, 400000},
      {"stream_gate", test_stream_gate, 600000},
      {"stream_gate_all", test_stream_gate_all, 800000},
      {"meter", test_meter, 600000},
      {"meter_rate", test_meter_rate, 1200000},
      {"frer", test_frer, 600000},
      {"frer_wrap", test_frer_wrap, 200000},
      {"vlan_stag", test_vlan_stag, 150000},
      {"stream_reset", test_stream_reset, 400000},
      {"stream_regression", test_stream_regression, 400000},
      {"stats", test_stats, 600000},
  };
  return tests;
}

}  // namespace nt
