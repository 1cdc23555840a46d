#include <algorithm>
#include <cstdio>
#include <set>

#include "bench.h"
#include "frame_builder.h"
#include "stream_frames.h"
#include "top_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr int PREAMBLE_BYTES = 8;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int64_t US = 1000;
constexpr int64_t SECOND = 1000000000;
constexpr int SCHED_PORT = 4;

uint64_t next_payload_id = 0x9000000;
uint16_t next_sequence = 1;

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  uint32_t build = bench.read(reg::BUILD);
  bench.egress.set_gcl_depth(1 << ((build >> 24) & 0xFF));
  for (int port = 0; port < NUM_PORTS; port++) bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
}

int64_t now_ns(Bench &bench) {
  return bench.egress.time_ns(bench.cycle);
}

int64_t round_up(int64_t value, int64_t step) {
  return (value + step - 1) / step * step;
}

void run_until_time(Bench &bench, int64_t t) {
  while (now_ns(bench) < t) bench.tick();
}

EgressGateEntry entry(uint8_t gates, uint32_t interval) {
  EgressGateEntry result;
  result.gates = gates;
  result.interval_ns = interval;
  return result;
}

void write_list(Bench &bench, int port, int64_t base, uint32_t cycle_time, const std::vector<EgressGateEntry> &entries) {
  bench.write(reg::sched(port, reg::ADMIN_BASE_NS), static_cast<uint32_t>(base % SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_LO), static_cast<uint32_t>(base / SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_HI), static_cast<uint32_t>((base / SECOND) >> 32));
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_TIME), cycle_time);
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_EXT), 0);
  bench.write(reg::sched(port, reg::ADMIN_LIST_LENGTH), static_cast<uint32_t>(entries.size()));
  bench.write(reg::sched(port, reg::GCL_INDEX), 0);
  for (const EgressGateEntry &item : entries) {
    bench.write(reg::sched(port, reg::GCL_DATA0), item.gates | static_cast<uint32_t>(item.operation) << 8);
    bench.write(reg::sched(port, reg::GCL_DATA1), item.interval_ns);
  }
}

// installs the admin list and returns the swap time the model placed
int64_t install(Bench &bench, int port, int64_t base, uint32_t cycle_time, const std::vector<EgressGateEntry> &entries) {
  write_list(bench, port, base, cycle_time, entries);
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE | gate::CONFIG_CHANGE);
  uint32_t status = bench.read(reg::sched(port, reg::GATE_STATUS));
  if (status & gate::STATUS_ERROR) {
    bench.error("CONFIG_CHANGE refused, GATE_STATUS " + std::to_string(status));
    bench.write(reg::sched(port, reg::GATE_STATUS), gate::STATUS_ERROR);
  }
  const auto &segments = bench.egress.sched[port].segments;
  return segments.empty() ? 0 : segments.back().start_time;
}

// every frame of the port lies in an open window of its class, from its permit to its last beat
int check_windows(Bench &bench, int port, size_t from) {
  int violations = 0;
  for (size_t k = from; k < bench.deliveries.size(); k++) {
    const Delivery &delivery = bench.deliveries[k];
    if (delivery.expected.port != port) continue;
    int traffic_class = delivery.expected.traffic_class;
    uint64_t permit = delivery.start_cycle - mm::IDLE_LINE_START;
    for (uint64_t cycle = permit; cycle <= delivery.end_cycle - mm::IDLE_LINE_START - 2; cycle++) {
      if (bench.egress.open(port, traffic_class, cycle)) continue;
      if (violations++ < 5) {
        GatePosition position = bench.egress.gate_at(port, cycle);
        bench.error("port " + std::to_string(port) + " class " + std::to_string(traffic_class) + " frame " +
                    std::to_string(delivery.expected.id) + " on the line from cycle " +
                    std::to_string(delivery.start_cycle) + " to " + std::to_string(delivery.end_cycle) +
                    " while its gate is closed at cycle " + std::to_string(cycle) + " (entry " +
                    std::to_string(position.entry) + " at list time " + std::to_string(position.list_time) +
                    " ns, PTP " + std::to_string(bench.egress.time_ns(cycle)) + " ns)");
      }
      break;
    }
  }
  return violations;
}

void set_tx_enable(Bench &bench, int port, bool on) {
  uint32_t control = bench.read(reg::port(port, reg::PORT_CTRL));
  bench.write(reg::port(port, reg::PORT_CTRL), on ? control | ctrl::TX_ENABLE : control & ~ctrl::TX_ENABLE);
}

// line rate with every frame's R-TAG stripped on its egress port

// a null stream for each station, in VID 1 through the open gate 0, stripped on the station's port
void strip_every_station(Bench &bench) {
  constexpr uint32_t OPEN_ADMIN = 0x2;
  std::array<uint32_t, 8> gate_record{};
  gate_record[0] = OPEN_ADMIN;
  bench.table(TABLE_GATE, OP_WRITE, 0, gate_record);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.write(reg::ID_PORT_CFG + 4 * static_cast<uint32_t>(port), KEY_NULL);
    uint32_t handle = 16 + static_cast<uint32_t>(port);
    uint64_t destination = station_mac(port);
    bench.write(reg::ID_KEY_CTRL, KEY_NULL);
    bench.write(reg::ID_KEY_PORTS, 0);
    bench.write(reg::ID_KEY_HANDLE, handle);
    std::array<uint32_t, 8> key{};
    key[0] = static_cast<uint32_t>(destination);
    key[1] = static_cast<uint32_t>(destination >> 32 & 0xFFFF) | 1u << 16;
    bench.table(TABLE_STREAM, OP_ADD, 0, key);
    std::array<uint32_t, 8> record{};
    record[4] = (1u << port) << 16;
    bench.table(TABLE_STREAM, OP_WRITE, HANDLE_RECORD_BASE + handle, record);
  }
}

// frame of `length` bytes with FCS, an R-TAG included, untagged or with a C-tag in VID 1 that the port pops
std::vector<uint8_t> rtag_frame(int from, int to, int length, bool tagged) {
  std::vector<VlanTag> tags;
  if (tagged) tags.push_back(VlanTag{TPID_CTAG, 0, 0, 1});
  std::vector<uint8_t> plain =
      udp_frame(station_mac(to), station_mac(from), length - FCS_BYTES - RTAG_BYTES, next_payload_id++, tags);
  return with_rtag(plain, next_sequence++);
}

struct GapFigures {
  uint64_t gaps = 0;
  uint64_t bytes = 0;
  uint64_t outside = 0;
};

// every port sends to one other port at full rate while the egress ports hold their first frames, so each egress
// port then sends a backlog that lasts to its last frame
void strip_phase(Bench &bench, const std::string &title, const std::vector<std::vector<int>> &lengths, int shift,
                 bool tagged, GapFigures &total) {
  size_t first_delivery = bench.deliveries.size();
  size_t most = 0;
  int longest = 0;
  for (const auto &list : lengths) {
    most = std::max(most, list.size());
    for (int length : list) longest = std::max(longest, length);
  }
  for (int port = 0; port < NUM_PORTS; port++) set_tx_enable(bench, port, false);
  std::vector<uint64_t> sent(NUM_PORTS, 0);
  for (size_t k = 0; k < most; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      if (k >= lengths[port].size()) continue;
      bench.send(port, line_frame(rtag_frame(port, (port + shift) % NUM_PORTS, lengths[port][k], tagged)));
      sent[(port + shift) % NUM_PORTS]++;
    }
  }

  // the stripped frames leave six bytes sooner each, so the hold covers that and three of the longest frames
  uint64_t hold = (RTAG_BYTES * most + 3 * (static_cast<uint64_t>(longest) + PREAMBLE_BYTES + AVERAGE_GAP)) / LANES +
                  EXPRESS_LATENCY_BOUND;
  bench.run(hold);
  for (int port = 0; port < NUM_PORTS; port++) set_tx_enable(bench, port, true);
  bench.drain(400000);

  std::vector<uint64_t> delivered(NUM_PORTS, 0);
  std::vector<const Delivery *> previous(NUM_PORTS, nullptr);
  GapFigures figures;
  for (size_t i = first_delivery; i < bench.deliveries.size(); i++) {
    const Delivery &delivery = bench.deliveries[i];
    int port = delivery.expected.port;
    if (port >= NUM_PORTS) continue;
    delivered[port]++;
    const Delivery *ahead = previous[port];
    previous[port] = &delivery;
    if (!ahead || delivery.expected.enqueue_cycle + TX_START_BOUND >= ahead->end_cycle) continue;
    figures.gaps++;
    figures.bytes += static_cast<uint64_t>(delivery.gap_before);
    if (delivery.gap_before < MIN_TX_GAP || delivery.gap_before > MAX_TX_GAP) {
      if (figures.outside++ < 5)
        bench.error(title + ": port " + std::to_string(port) + " gap of " + std::to_string(delivery.gap_before) +
                    " bytes at cycle " + std::to_string(delivery.start_cycle) + " between stripped frames of " +
                    std::to_string(ahead->expected.data.size() + FCS_BYTES) + " and " +
                    std::to_string(delivery.expected.data.size() + FCS_BYTES) + " bytes");
    }
  }
  uint64_t queued = 0;
  for (int port = 0; port < NUM_PORTS; port++) {
    queued += sent[port] > 0 ? sent[port] - 1 : 0;
    if (delivered[port] != sent[port])
      bench.error(title + ": port " + std::to_string(port) + " sent " + std::to_string(delivered[port]) + " of " +
                  std::to_string(sent[port]) + " frames");
  }
  double average = figures.gaps ? static_cast<double>(figures.bytes) / static_cast<double>(figures.gaps) : 0.0;
  printf("%s: %llu gaps between queued stripped frames, %.2f bytes on average, %llu outside 9 to 15\n",
         title.c_str(), static_cast<unsigned long long>(figures.gaps), average,
         static_cast<unsigned long long>(figures.outside));
  // the hold keeps every port's queue from running dry, so every frame after its port's first one counts
  if (figures.gaps != queued)
    bench.error(title + ": " + std::to_string(figures.gaps) + " of " + std::to_string(queued) +
                " frames were queued when the frame ahead ended");
  if (average > AVERAGE_GAP + 0.5) bench.error(title + ": average gap between queued stripped frames over 12 bytes");
  total.gaps += figures.gaps;
  total.bytes += figures.bytes;
  total.outside += figures.outside;
}

void test_line_rate_rtag(Bench &bench) {
  start(bench);
  strip_every_station(bench);
  uint16_t all = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  bench.write_vlan(1, all, all);
  GapFigures total;
  int shift = 1;
  for (bool tagged : {false, true}) {
    for (int length : {64, 65, 127, 1500}) {
      int count = length < 200 ? 64 : 20;
      std::vector<std::vector<int>> lengths(NUM_PORTS, std::vector<int>(static_cast<size_t>(count), length));
      std::string title = std::to_string(length) + (tagged ? " bytes with a C-tag popped" : " bytes");
      strip_phase(bench, title, lengths, shift, tagged, total);
      shift = shift % (NUM_PORTS - 1) + 1;
    }
  }
  std::uniform_int_distribution<int> any_length(64, 2000);
  std::uniform_int_distribution<int> draw(0, 9);
  std::vector<std::vector<int>> mix(NUM_PORTS);
  for (auto &list : mix) {
    for (int k = 0; k < 40; k++) {
      int kind = draw(bench.random);
      list.push_back(kind < 4 ? 64 : kind < 5 ? 65 : kind < 6 ? 1518 : any_length(bench.random));
    }
  }
  strip_phase(bench, "random mix", mix, NUM_PORTS - 1, false, total);
  for (int port = 0; port < NUM_PORTS; port++)
    if (bench.read_counter(port, TX_UNDERRUN) != 0) bench.error("TX_UNDERRUN on port " + std::to_string(port));
  printf("line rate with R-TAG strip: %llu gaps, %.2f bytes on average, %llu outside 9 to 15\n",
         static_cast<unsigned long long>(total.gaps),
         total.gaps ? static_cast<double>(total.bytes) / static_cast<double>(total.gaps) : 0.0,
         static_cast<unsigned long long>(total.outside));
  bench.finish(DRAIN_LIMIT);
}

// gate lists after a time change with an admin swap pending (design review S2)

// GATE_STATUS gate states against the model's, allowing for the cycles between the read's address and its answer
void check_gate_status(Bench &bench, int port, const std::string &when) {
  uint32_t status = bench.read(reg::sched(port, reg::GATE_STATUS));
  uint64_t seen = bench.axil.address_cycle;
  bool match = false;
  for (uint64_t cycle = seen > 2 ? seen - 2 : 0; cycle <= seen + 4 && !match; cycle++)
    match = (status & 0xFF) == bench.egress.gate_at(port, cycle).gates;
  if (!match) {
    GatePosition position = bench.egress.gate_at(port, seen);
    bench.error("port " + std::to_string(port) + " " + when + ": GATE_STATUS gates " + std::to_string(status & 0xFF) +
                " at cycle " + std::to_string(seen) + ", the model has " + std::to_string(position.gates) +
                " (entry " + std::to_string(position.entry) + " at list time " +
                std::to_string(position.list_time) + " ns)");
  }
}

void time_command(Bench &bench, int64_t offset, bool adjust) {
  if (adjust) {
    bench.write(reg::TIME_ADJUST_NS, static_cast<uint32_t>(static_cast<int32_t>(offset)));
    bench.write(reg::TIME_CMD, 2);
    return;
  }
  int64_t target = now_ns(bench) + offset;
  bench.write(reg::TIME_SET_NS, static_cast<uint32_t>(target % SECOND));
  bench.write(reg::TIME_SET_SEC_LO, static_cast<uint32_t>(target / SECOND));
  bench.write(reg::TIME_SET_SEC_HI, static_cast<uint32_t>((target / SECOND) >> 32));
  bench.write(reg::TIME_CMD, 1);
}

void send_three_classes(Bench &bench, int port, int frames) {
  for (int k = 0; k < frames; k++) {
    int from = k % 3;
    bench.send(from, line_frame(priority_frame(from, port, 300, k % 3, next_payload_id)));
  }
}

void test_sched_time_swap(Bench &bench) {
  start(bench);
  const int swapping = SCHED_PORT;
  const int running = SCHED_PORT + 1;
  const int64_t epoch = 100 * SECOND;
  bench.write(reg::TIME_SET_NS, 0);
  bench.write(reg::TIME_SET_SEC_LO, static_cast<uint32_t>(epoch / SECOND));
  bench.write(reg::TIME_SET_SEC_HI, 0);
  bench.write(reg::TIME_CMD, 1);
  bench.run(10);

  // class 0 always open, classes 1 and 2 in turn; the second port runs a list of another cycle time
  int64_t base = epoch + round_up(now_ns(bench) - epoch + 10 * US, 10 * US);
  install(bench, swapping, base, 10000, {entry(0x03, 4000), entry(0x05, 6000)});
  install(bench, running, base, 7000, {entry(0x05, 3000), entry(0x03, 4000)});
  run_until_time(bench, base + 1 * US);

  // each change moves the time by a whole number of seconds and 3,300 ns, so the old rhythm is off the new one
  struct Change {
    int64_t offset;
    bool adjust;
  };
  // the time stays past the lists' base times, so every replacement comes within one list cycle
  const Change changes[] = {{37 * SECOND + 3300, false},
                            {-37 * SECOND - 3300, false},
                            {900003300, true},
                            {-900003300, true}};
  size_t first = bench.deliveries.size();
  int round = 0;
  for (const Change &change : changes) {
    std::string name = std::string(change.adjust ? "adjustment" : "set") + " by " +
                       std::to_string(change.offset) + " ns";

    // an admin list 1.5 s ahead, still pending after every change but a set far forward
    if (!bench.egress.swap_pending(swapping, bench.cycle)) {
      uint8_t odd = round % 2 ? 0x09 : 0x11;
      install(bench, swapping, now_ns(bench) + 1500 * 1000 * US, 8000, {entry(odd, 3000), entry(0x07, 5000)});
      if (!bench.egress.swap_pending(swapping, bench.cycle)) bench.error(name + ": the admin swap is not pending");
    }
    send_three_classes(bench, swapping, 6);
    send_three_classes(bench, running, 6);
    bench.run(400);
    time_command(bench, change.offset, change.adjust);
    size_t before = bench.deliveries.size();
    send_three_classes(bench, swapping, 18);
    send_three_classes(bench, running, 18);

    // after the replacement, the gate states follow the lists on the new time
    uint64_t limit = bench.cycle + 20000;
    while (bench.egress.swap_pending(running, bench.cycle) && bench.cycle < limit) bench.tick();
    if (bench.cycle >= limit) bench.error(name + ": the model places the replacement more than 20,000 cycles ahead");
    bench.run(100);
    for (int k = 0; k < 5; k++) {
      check_gate_status(bench, swapping, "after the " + name);
      check_gate_status(bench, running, "after the " + name);
      bench.run(433);
    }
    bench.settle(DRAIN_LIMIT);
    int passed = 0;
    for (size_t k = before; k < bench.deliveries.size(); k++)
      passed += bench.deliveries[k].expected.traffic_class == 1 && bench.deliveries[k].expected.port == swapping;
    printf("%s: %zu frames after it, %d of class 1 on port %d, swap %s\n", name.c_str(),
           bench.deliveries.size() - before, passed, swapping,
           bench.egress.swap_pending(swapping, bench.cycle) ? "still pending" : "made");
    if (passed == 0) bench.error("class 1 frames stopped after the " + name);
    round++;
  }
  int violations = check_windows(bench, swapping, first) + check_windows(bench, running, first);
  printf("S2 with a swap pending: %zu frames checked, %d violations\n", bench.deliveries.size() - first, violations);
  bench.write(reg::sched(swapping, reg::GATE_CTRL), 0);
  bench.write(reg::sched(running, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// start permit: a selected frame whose window closes before it can start, with open-class frames behind it

constexpr int OPEN_TO_START = gate::OPEN_TO_PERMIT + mm::IDLE_LINE_START;
constexpr uint64_t RETURNED_PICK_BOUND = 24;

struct PermitRound {
  uint64_t line_frame = 0;
  uint64_t held = 0;
  std::vector<uint64_t> behind;
  int64_t close = 0;
  uint64_t reopen_cycle = 0;
};

// a long frame of class `long_class` on the line as class 2 closes, a class 2 frame enqueued while it was open,
// then frames of class `open_class` behind it
PermitRound permit_round(Bench &bench, int64_t close, int64_t reopen, int long_class, int open_class, int shift) {
  const int port = SCHED_PORT;
  PermitRound round;
  round.close = close;
  uint64_t close_cycle = bench.egress.cycle_at(close, bench.cycle);
  round.reopen_cycle = bench.egress.cycle_at(reopen, bench.cycle);

  // the 2,000-byte frame takes 253 cycles to arrive and starts about 35 cycles after its last byte, about 500 ns
  // before the close plus `shift` cycles; the 200-byte class 2 frame arrives while it is on the line
  uint64_t long_send = static_cast<uint64_t>(static_cast<int64_t>(close_cycle) - 195 - 253 - 35 + shift);
  while (bench.cycle < long_send) bench.tick();
  round.line_frame = bench.send(0, line_frame(priority_frame(0, port, 2000, long_class, next_payload_id)));
  bench.run(253 + 40);
  round.held = bench.send(1, line_frame(priority_frame(1, port, 200, 2, next_payload_id)));
  bench.run(30);
  for (int k = 0; k < 3; k++)
    round.behind.push_back(bench.send(2, line_frame(priority_frame(2, port, 300, open_class, next_payload_id))));
  bench.settle(DRAIN_LIMIT);
  return round;
}

// returns whether the class 2 frame missed its permit, which is the case the round is for
bool check_permit_round(Bench &bench, const PermitRound &round, const std::string &title) {
  const Delivery *line = bench.delivery(round.line_frame);
  const Delivery *held = bench.delivery(round.held);
  if (!line || !held) return false;
  const int port = SCHED_PORT;
  if (!(held->expected.enqueue_cycle < line->end_cycle && bench.egress.open(port, 2, held->expected.enqueue_cycle)))
    bench.error(title + ": the class 2 frame was not enqueued in its window while the long frame was on the line");

  // the held frame's permit fails once it no longer fits before the close, with the FCS, preamble and delimiter;
  // a frame offered before that starts in its window, and the round makes no case
  int64_t needed = guard_duration(static_cast<int>(held->expected.data.size()), 12);
  uint64_t fail_cycle = bench.egress.cycle_at(round.close - needed + 1, held->expected.enqueue_cycle);
  if (fail_cycle > line->end_cycle)
    bench.error(title + ": the class 2 frame still fits when the long frame ends, so the case was not made");
  if (held->start_cycle - mm::IDLE_LINE_START < fail_cycle) {
    printf("%s: the class 2 frame started with its permit at cycle %llu, before it failed at %llu\n", title.c_str(),
           static_cast<unsigned long long>(held->start_cycle), static_cast<unsigned long long>(fail_cycle));
    return false;
  }

  // an open-class frame of the same MAC starts within 24 cycles of the later of the failed permit and the long
  // frame's terminate, ahead of the returned frame
  const Delivery *first = nullptr;
  for (uint64_t id : round.behind) {
    const Delivery *delivery = bench.delivery(id);
    if (delivery && (!first || delivery->start_cycle < first->start_cycle)) first = delivery;
  }
  if (first) {
    uint64_t from = std::max(fail_cycle, line->end_cycle);
    printf("%s: long frame ends at cycle %llu, class 2 permit fails from %llu, first open-class frame starts %lld "
           "cycles after the later, class 2 frame starts %lld cycles after its class reopens\n",
           title.c_str(), static_cast<unsigned long long>(line->end_cycle),
           static_cast<unsigned long long>(fail_cycle),
           static_cast<long long>(first->start_cycle) - static_cast<long long>(from),
           static_cast<long long>(held->start_cycle) - static_cast<long long>(round.reopen_cycle));
    if (first->start_cycle > from + RETURNED_PICK_BOUND || held->start_cycle < first->start_cycle)
      bench.error(title + ": the open-class frame queued behind the held class 2 frame starts at cycle " +
                  std::to_string(first->start_cycle) + ", more than " + std::to_string(RETURNED_PICK_BOUND) +
                  " cycles after cycle " + std::to_string(from) + " or behind the held frame");
  }

  // the held frame leaves in its class's next window, as soon as the gate lets it
  if (held->start_cycle < round.reopen_cycle || held->start_cycle > round.reopen_cycle + OPEN_TO_START)
    bench.error(title + ": the held class 2 frame starts at cycle " + std::to_string(held->start_cycle) +
                ", its class reopens at " + std::to_string(round.reopen_cycle) + " (at most " +
                std::to_string(OPEN_TO_START) + " cycles later expected)");
  return true;
}

void test_sched_permit(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const int64_t cycle_time = 5 * US;
  const int64_t close_offset = 1500;
  const int64_t closed_for = 1000;
  size_t first = bench.deliveries.size();

  // classes 1 and 2 on the preemptable MAC with preemption off, the long frame express (review case S3)
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), 0x06);
  int64_t base = round_up(now_ns(bench) + 10 * US, 1 * US);
  int64_t swap = install(bench, port, base, static_cast<uint32_t>(cycle_time),
                         {entry(0xFF, static_cast<uint32_t>(close_offset)), entry(0xFB, static_cast<uint32_t>(closed_for)),
                          entry(0xFF, static_cast<uint32_t>(cycle_time - close_offset - closed_for))});
  int64_t next_cycle = swap + cycle_time;
  for (int round = 0; round < 2; round++) {
    int64_t close = next_cycle + close_offset;
    PermitRound made = permit_round(bench, close, close + closed_for, 6, 1, 0);
    if (!check_permit_round(bench, made, "behind express traffic, round " + std::to_string(round)))
      bench.error("behind express traffic, round " + std::to_string(round) + ": the case was not made");
    next_cycle = base + round_up(now_ns(bench) - base + 1 * US, cycle_time);
  }

  // every class express: the long frame is class 0, and the class 2 frame is picked near the long frame's end,
  // which moves over the cycles where the frame still fits at its pick and no longer at its start
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), 0x00);
  int cases = 0;
  for (int round = 0; round < 8; round++) {
    int64_t close = next_cycle + close_offset;
    PermitRound made = permit_round(bench, close, close + closed_for, 0, 1, 6 * round - 76);
    cases += check_permit_round(bench, made, "on one MAC, round " + std::to_string(round));
    next_cycle = base + round_up(now_ns(bench) - base + 1 * US, cycle_time);
  }
  printf("on one MAC: %d of 8 rounds with the class 2 frame past its permit\n", cases);
  if (cases < 4) bench.error("on one MAC: only " + std::to_string(cases) + " rounds made the case, at least 4 wanted");
  int violations = check_windows(bench, port, first);
  printf("start permit: %zu frames checked against the windows, %d violations\n", bench.deliveries.size() - first,
         violations);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// admin gate list read-back through GCL_DATA0 and GCL_DATA1, before and after a swap

uint32_t data0_of(const EgressGateEntry &item) {
  return item.gates | static_cast<uint32_t>(item.operation) << 8;
}

// reads every admin entry against the entries the test wrote and the model's
void check_admin_entries(Bench &bench, int port, const std::vector<EgressGateEntry> &expected,
                         const std::string &when) {
  int wrong = 0;
  for (size_t i = 0; i < expected.size(); i++) {
    bench.write(reg::sched(port, reg::GCL_INDEX), static_cast<uint32_t>(i));
    uint32_t data0 = bench.read(reg::sched(port, reg::GCL_DATA0));
    uint32_t data1 = bench.read(reg::sched(port, reg::GCL_DATA1));
    uint32_t want0 = data0_of(expected[i]);
    uint32_t want1 = std::max(expected[i].interval_ns, gate::MIN_INTERVAL_NS);
    if (want0 != bench.egress.register_value(reg::sched(port, reg::GCL_DATA0)) ||
        want1 != bench.egress.register_value(reg::sched(port, reg::GCL_DATA1)))
      bench.error(when + ": the model's admin entry " + std::to_string(i) + " differs from the entry written");
    if ((data0 != want0 || data1 != want1) && wrong++ < 5)
      bench.error("port " + std::to_string(port) + " " + when + ": admin entry " + std::to_string(i) +
                  " reads GCL_DATA0 " + std::to_string(data0) + " and GCL_DATA1 " + std::to_string(data1) +
                  ", expected " + std::to_string(want0) + " and " + std::to_string(want1));
  }
  if (bench.read(reg::sched(port, reg::GCL_INDEX)) != expected.size() - 1)
    bench.error(when + ": GCL_INDEX moved on a read");
}

void test_sched_gcl_readback(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const size_t length = static_cast<size_t>(std::min(bench.egress.gcl_depth(), 12));

  // after initialization every admin entry holds all gates closed, op 0 and an interval of 32
  std::vector<EgressGateEntry> closed(length, entry(0x00, gate::MIN_INTERVAL_NS));
  check_admin_entries(bench, port, closed, "after initialization");

  // random entries, an interval under 32 and one of 10^9
  std::uniform_int_distribution<uint32_t> any_gates(0, 255);
  std::uniform_int_distribution<uint32_t> any_interval(300, 3000);
  std::vector<EgressGateEntry> written;
  for (size_t i = 0; i < length; i++) {
    EgressGateEntry item = entry(static_cast<uint8_t>(any_gates(bench.random) | 0x01), any_interval(bench.random));
    // op 3 acts as 0; hold and release are left out because preemption is off
    item.operation = i % 2 ? 3 : 0;
    written.push_back(item);
  }
  written[2].interval_ns = 5;
  written[3].interval_ns = 1000000000;
  uint32_t cycle_time = 0;
  for (const EgressGateEntry &item : written) cycle_time += std::max(item.interval_ns, gate::MIN_INTERVAL_NS);
  cycle_time = std::min<uint32_t>(cycle_time, 40000);
  int64_t base = round_up(now_ns(bench) + 20 * US, 1 * US);
  write_list(bench, port, base, cycle_time, written);
  check_admin_entries(bench, port, written, "as written");

  // byte strobes: the bytes left out keep the stored entry's value
  bench.write(reg::sched(port, reg::GCL_INDEX), 4);
  bench.write(reg::sched(port, reg::GCL_DATA0), 0x2A5, 0x1);
  bench.write(reg::sched(port, reg::GCL_DATA1), 0x000777, 0x1);
  written[4].gates = 0xA5;
  written[4].interval_ns = (written[4].interval_ns & ~0xFFu) | 0x77;
  written[4].interval_ns = std::max(written[4].interval_ns, gate::MIN_INTERVAL_NS);
  check_admin_entries(bench, port, written, "after a write of the low bytes");

  // a written GCL_DATA0 is kept for the next GCL_DATA1 write and is not read back
  bench.write(reg::sched(port, reg::GCL_INDEX), 5);
  bench.write(reg::sched(port, reg::GCL_DATA0), 0x0F0);
  uint32_t before = bench.read(reg::sched(port, reg::GCL_DATA0));
  if (before != data0_of(written[5]))
    bench.error("GCL_DATA0 reads " + std::to_string(before) + " after a write, expected the stored entry");
  bench.write(reg::sched(port, reg::GCL_DATA1), 700);
  written[5].gates = 0xF0;
  written[5].operation = 0;
  written[5].interval_ns = 700;
  check_admin_entries(bench, port, written, "after a GCL_DATA1 write");

  // every entry reads back while the swap is pending, and a write then is refused and changes nothing
  write_list(bench, port, base, cycle_time, written);
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE | gate::CONFIG_CHANGE);
  if (!bench.egress.swap_pending(port, bench.cycle)) bench.error("no swap pending after CONFIG_CHANGE");
  check_admin_entries(bench, port, written, "with the swap pending");
  bench.write(reg::sched(port, reg::GCL_INDEX), 0);
  bench.write(reg::sched(port, reg::GCL_DATA0), 0x0FF);
  bench.write(reg::sched(port, reg::GCL_DATA1), 999);
  if (!(bench.read(reg::sched(port, reg::GATE_STATUS)) & gate::STATUS_ERROR))
    bench.error("a GCL_DATA1 write with a swap pending was not refused");
  bench.write(reg::sched(port, reg::GATE_STATUS), gate::STATUS_ERROR);
  check_admin_entries(bench, port, written, "after a refused write");

  // after the swap the admin list still holds what was written, not the list it replaced
  run_until_time(bench, base + 1 * US);
  check_admin_entries(bench, port, written, "after the swap");

  // a second list that rewrites two entries only runs with the others as they were
  std::vector<EgressGateEntry> second = written;
  second[0] = entry(0x81, 2000);
  second[1] = entry(0x7E, 3000);
  second.resize(4);
  second[2].interval_ns = 1500;
  second[3] = entry(0xFF, 4000);
  bench.write(reg::sched(port, reg::GCL_INDEX), 0);
  for (int i : {0, 1}) {
    bench.write(reg::sched(port, reg::GCL_DATA0), data0_of(second[static_cast<size_t>(i)]));
    bench.write(reg::sched(port, reg::GCL_DATA1), second[static_cast<size_t>(i)].interval_ns);
  }
  bench.write(reg::sched(port, reg::GCL_INDEX), 3);
  bench.write(reg::sched(port, reg::GCL_DATA0), data0_of(second[3]));
  bench.write(reg::sched(port, reg::GCL_DATA1), second[3].interval_ns);
  bench.write(reg::sched(port, reg::GCL_INDEX), 2);
  bench.write(reg::sched(port, reg::GCL_DATA1), second[2].interval_ns, 0x3);
  // the entry takes the GCL_DATA0 value written last, entry 3's
  second[2].interval_ns = (written[2].interval_ns & ~0xFFFFu) | 1500;
  second[2].gates = second[3].gates;
  second[2].operation = second[3].operation;
  bench.write(reg::sched(port, reg::ADMIN_LIST_LENGTH), 4);
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_TIME), 10000);
  int64_t base2 = round_up(now_ns(bench) + 20 * US, 1 * US);
  bench.write(reg::sched(port, reg::ADMIN_BASE_NS), static_cast<uint32_t>(base2 % SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_LO), static_cast<uint32_t>(base2 / SECOND));
  std::vector<EgressGateEntry> expected = written;
  for (size_t i = 0; i < second.size(); i++) expected[i] = second[i];
  check_admin_entries(bench, port, expected, "after rewriting four entries");
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE | gate::CONFIG_CHANGE);
  run_until_time(bench, base2 + 500);

  // the oper list then shows the entries the model holds, the unwritten one included
  size_t first = bench.deliveries.size();
  for (int k = 0; k < 16; k++) {
    check_gate_status(bench, port, "in the second list");
    bench.send(k % 3, line_frame(priority_frame(k % 3, port, 200, k % 8, next_payload_id)));
    bench.run(97 + 13 * k);
  }
  bench.settle(DRAIN_LIMIT);
  check_windows(bench, port, first);
  check_admin_entries(bench, port, expected, "after the second swap");
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// gate changes in the cycle a MAC takes a frame's last beat: class 0 keeps the port busy with short frames while
// the list closes class 7 for 100 ns in every 220 ns, and class 7 frames wait for their windows
void test_sched_gate_frame_end(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const int busy_source = 0, gated_source = 1;
  // five closings a cycle, because a list cycle takes at least 1,024 ns
  const uint32_t closed_ns = 100, open_ns = 120;
  const int pairs = 5;
  std::vector<EgressGateEntry> list;
  for (int k = 0; k < pairs; k++) {
    list.push_back(entry(0x7F, closed_ns));
    list.push_back(entry(0xFF, open_ns));
  }
  int64_t base = round_up(now_ns(bench) + 10 * US, US);
  int64_t swap = install(bench, port, base, pairs * (closed_ns + open_ns), list);
  run_until_time(bench, swap - 2 * US);

  // class 0 at line rate from one port, lengths drawn so that frame ends fall at every offset into the list cycle
  size_t first = bench.deliveries.size();
  std::uniform_int_distribution<int> short_length(64, 160);
  const int busy_frames = 700;
  for (int k = 0; k < busy_frames; k++) {
    bench.send(busy_source,
               line_frame(priority_frame(busy_source, port, short_length(bench.random), 0, next_payload_id)));
    if (k % 10 == 0)
      bench.send(gated_source, line_frame(priority_frame(gated_source, port, 64 + k % 40, 7, next_payload_id)));
  }
  bench.settle(DRAIN_LIMIT);

  // the harness takes a frame's last beat from the MAC two cycles before its terminate leaves the line
  int changes_at_end = 0;
  for (size_t k = first; k < bench.deliveries.size(); k++) {
    const Delivery &delivery = bench.deliveries[k];
    if (delivery.expected.port != port) continue;
    uint64_t last_beat = delivery.end_cycle - mm::IDLE_LINE_START - 2;
    if (bench.egress.gate_at(port, last_beat).gates != bench.egress.gate_at(port, last_beat - 1).gates)
      changes_at_end++;
  }
  int violations = check_windows(bench, port, first);
  printf("gate changes at a frame's last beat: %d of %zu frames, %d in a closed window\n", changes_at_end,
         bench.deliveries.size() - first, violations);
  if (changes_at_end == 0) bench.error("no gate change fell in the cycle of a frame's last beat");
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_egress_edge_tests() {
  static const std::vector<TopTest> tests = {
      {"line_rate_rtag", test_line_rate_rtag, 400000},
      {"sched_time_swap", test_sched_time_swap, 200000},
      {"sched_permit", test_sched_permit, 150000},
      {"sched_gcl_readback", test_sched_gcl_readback, 150000},
      {"sched_gate_frame_end", test_sched_gate_frame_end, 200000},
  };
  return tests;
}

}  // namespace nt
