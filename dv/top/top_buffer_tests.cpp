#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <initializer_list>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "top_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 80000;
constexpr int NUM_BANKS = NUM_PORTS / 2;
// the bank admission plan is written for the eight-port build, whose four banks its tables name
constexpr int PLAN_BANKS = 4;

uint64_t next_payload_id = 0x7000000;

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  for (int port = 0; port < NUM_PORTS; port++) bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
}

void hold_ports(Bench &bench, const std::vector<int> &ports, bool hold) {
  for (int port : ports) {
    uint32_t ctrl = bench.model.port_config(port).ctrl;
    bench.write(reg::port(port, reg::PORT_CTRL), hold ? ctrl & ~ctrl::TX_ENABLE : ctrl | ctrl::TX_ENABLE);
  }
}

// until every frame queued toward `ports` has left and their lines are idle
void drain_ports(Bench &bench, const std::vector<int> &ports, uint64_t limit) {
  uint64_t started = bench.cycle;
  auto busy = [&]() {
    for (int port : ports) {
      if (bench.monitors[port].in_frame() || bench.mm_receivers[port].in_frame()) return true;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++)
        if (!bench.model.expected[port][traffic_class].empty()) return true;
    }
    return false;
  };
  while (busy()) {
    bench.run(50);
    if (bench.cycle - started > limit) {
      bench.error("frames toward the released ports still outstanding after " + std::to_string(limit) + " cycles");
      return;
    }
  }
  bench.run(50);
}

void wait_picked(Bench &bench) {
  while (!bench.traffic_idle()) bench.run(100);
  bench.run(100);
}

// bank admission

// two-cell frames put one cell in their first bank and one in the next
constexpr int SHORT_LENGTH = 64;
// 60 cells, 15 in every bank whatever the first bank
constexpr int LONG_LENGTH = 1924;
constexpr int LONG_CELLS = 60;
constexpr int IMBALANCE_ROUNDS = 750;
// beyond the last admitted long frame; more than the frames that fit in bank 0's own free cells
constexpr int LONG_BEYOND_LIMIT = 96;
// long frames a port sends to the skewed ports while the other ports drain their short frames
constexpr int LONG_SKEWED_FIRST = 40;
constexpr uint32_t RESET_HEADROOM = 4096;
constexpr uint64_t PROBE_LIMIT = 5000;

const std::vector<int> skewed_ports = {0, 1, 4, 5};
const std::vector<int> other_ports = {2, 3, 6, 7};

int cells_of(int length_with_fcs) {
  return (length_with_fcs - FCS_BYTES + static_cast<int>(CELL_BYTES) - 1) / static_cast<int>(CELL_BYTES);
}

// the held port of a two-cell frame by its first bank: frames that start in the first or the last bank hold
// a cell of bank 0 and go to the skewed ports; the others hold none and go to the other ports
int short_destination(int from, int first_bank) {
  static const int lower_half[PLAN_BANKS] = {4, 6, 7, 5};
  static const int upper_half[PLAN_BANKS] = {0, 2, 3, 1};
  return from < NUM_PORTS / 2 ? lower_half[first_bank] : upper_half[first_bank];
}

void report_banks(Bench &bench, const char *when) {
  const BufferModel &buffer = *bench.model.buffer;
  printf("bank admission, %s: model bank counts", when);
  for (int bank = 0; bank < NUM_BANKS; bank++) printf(" %u", buffer.bank_count(bank));
  printf(", pool %u\n", buffer.pool());
}

void compare_drop_counters(Bench &bench, const char *when) {
  for (int port = 0; port < NUM_PORTS; port++) {
    for (int n : {RX_FRAMES, DROP_NO_BUFFER, DROP_ADMISSION}) {
      uint64_t observed = bench.read_counter(port, n);
      uint64_t expected = bench.model.counter(port, n);
      if (observed != expected)
        bench.error(std::string("bank admission, ") + when + ": port " + std::to_string(port) + " " +
                    counter_names[n] + " " + std::to_string(observed) + ", expected " + std::to_string(expected));
    }
  }
}

// long frames for every sender: first to the skewed ports only, then weighted toward the other ports so that
// every port has about the same to send once released
std::vector<std::vector<int>> long_destinations(int total) {
  int per_sender = total / NUM_PORTS;
  std::vector<std::vector<int>> plan(NUM_PORTS);
  std::vector<int> skewed_count(NUM_PORTS, 0), other_count(NUM_PORTS, 0);
  for (int from = 0; from < NUM_PORTS; from++) {
    for (int k = 0; k < per_sender; k++) {
      // one of every seven later frames goes to a skewed port, whose short frames take the rest of its time
      bool skewed = k < LONG_SKEWED_FIRST || (k - LONG_SKEWED_FIRST) % 7 == 0;
      const std::vector<int> &ports = skewed ? skewed_ports : other_ports;
      int &count = skewed ? skewed_count[from] : other_count[from];
      int to = ports[static_cast<size_t>(count++) % ports.size()];
      if (to == from) to = ports[static_cast<size_t>(count++) % ports.size()];
      plan[from].push_back(to);
    }
  }
  return plan;
}

void test_bank_admission(Bench &bench) {
  if (NUM_BANKS != PLAN_BANKS) bench.fatal("bank admission: the traffic plan needs the eight-port build");
  start(bench);
  BufferModel buffer(NUM_PORTS);
  bench.model.buffer = &buffer;
  std::vector<int> all_ports;
  for (int port = 0; port < NUM_PORTS; port++) all_ports.push_back(port);

  // every port sends two-cell frames in step with the others, so the banks lose four cells each a round and
  // stay tied, and every frame starts in its channel's preferred bank; all of them are held
  hold_ports(bench, all_ports, true);
  std::map<uint64_t, int> planned_bank;
  for (int round = 0; round < IMBALANCE_ROUNDS; round++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int bank = (port + round) % NUM_BANKS;
      uint64_t id =
          bench.send(port, line_frame(unicast(port, short_destination(port, bank), SHORT_LENGTH, next_payload_id)));
      planned_bank[id] = bank;
    }
  }
  wait_picked(bench);
  int misplaced = 0;
  for (const auto &entry : planned_bank)
    if (buffer.first_bank(entry.first) != entry.second) misplaced++;
  if (misplaced || buffer.open_choices)
    bench.error("bank admission: the model places " + std::to_string(misplaced) + " of " +
                std::to_string(planned_bank.size()) + " short frames outside their preferred bank (" +
                std::to_string(buffer.open_choices) + " choices without a tie)");
  report_banks(bench, "short frames held");

  // the frames without a cell of bank 0 leave while the long frames start toward the skewed ports, which
  // leaves bank 0 with twice what banks 1 and 3 hold and bank 2 with none; long frames then fill every bank
  // evenly until bank 0 reaches its limit, with the pool far from its own and bank 0 still holding free cells
  const uint32_t skewed_frames = static_cast<uint32_t>(IMBALANCE_ROUNDS * NUM_PORTS / 2);
  const uint32_t skewed_banks[PLAN_BANKS] = {skewed_frames, skewed_frames / 2, 0, skewed_frames / 2};
  const uint32_t limit = buffer.bank_limit(RESET_HEADROOM);
  const int per_bank = LONG_CELLS / NUM_BANKS;
  const int admitted = static_cast<int>((limit - skewed_banks[0]) / per_bank);
  const int long_frames = (admitted + LONG_BEYOND_LIMIT + NUM_PORTS - 1) / NUM_PORTS * NUM_PORTS;
  const uint32_t pool_at_limit = 2 * skewed_frames + static_cast<uint32_t>(admitted * LONG_CELLS);
  printf("bank admission: bank limit %u, %d of %d long frames fit with bank 0 at %u, pool then %u of %u\n", limit,
         admitted, long_frames, skewed_banks[0] + static_cast<uint32_t>(admitted * per_bank), pool_at_limit,
         TOTAL_CELLS - RESET_HEADROOM);
  if (cells_of(LONG_LENGTH) != LONG_CELLS) bench.fatal("bank admission: long frame length");
  std::vector<std::vector<int>> destinations = long_destinations(long_frames);
  for (int k = 0; k < long_frames / NUM_PORTS; k++)
    for (int from = 0; from < NUM_PORTS; from++)
      bench.send(from,
                 line_frame(unicast(from, destinations[from][static_cast<size_t>(k)], LONG_LENGTH, next_payload_id)));
  uint64_t released = bench.cycle;
  hold_ports(bench, other_ports, false);
  drain_ports(bench, other_ports, DRAIN_LIMIT);
  hold_ports(bench, other_ports, true);
  printf("bank admission: the other ports' short frames left in %llu cycles\n",
         static_cast<unsigned long long>(bench.cycle - released));
  for (int port : other_ports)
    if (bench.model.counter(port, TX_FRAMES) != static_cast<uint64_t>(IMBALANCE_ROUNDS))
      bench.error("bank admission: a long frame reached port " + std::to_string(port) + " before it was held again");

  wait_picked(bench);
  report_banks(bench, "long frames held");
  for (int bank = 0; bank < NUM_BANKS; bank++) {
    uint32_t expected = skewed_banks[bank] + static_cast<uint32_t>(admitted * per_bank);
    if (buffer.bank_count(bank) != expected)
      bench.error("bank admission: model bank " + std::to_string(bank) + " holds " +
                  std::to_string(buffer.bank_count(bank)) + " cells, the plan " + std::to_string(expected));
  }
  uint64_t refused = 0;
  for (int port = 0; port < NUM_PORTS; port++) refused += bench.model.counter(port, DROP_ADMISSION);
  if (refused != static_cast<uint64_t>(long_frames - admitted))
    bench.error("bank admission: the model refuses " + std::to_string(refused) + " long frames, the plan " +
                std::to_string(long_frames - admitted));
  compare_drop_counters(bench, "ports held");

  // released, every admitted frame leaves whole and in order, and the counts return to zero
  released = bench.cycle;
  hold_ports(bench, all_ports, false);
  bench.drain(DRAIN_LIMIT);
  printf("bank admission: every port released, the buffer drained in %llu cycles\n",
         static_cast<unsigned long long>(bench.cycle - released));
  if (buffer.pool() != 0) bench.error("bank admission: model pool holds " + std::to_string(buffer.pool()) + " cells");

  // a headroom that leaves 15 cells a bank and a pool of 60 refuses a 61-cell frame, and admits a 60-cell
  // frame only into empty counts
  const uint32_t tight_headroom = TOTAL_CELLS - static_cast<uint32_t>(LONG_CELLS);
  bench.write(reg::HEADROOM_CELLS, tight_headroom);
  printf("bank admission: headroom %u leaves a bank limit of %u\n", tight_headroom, buffer.bank_limit(tight_headroom));
  bench.send(1, line_frame(unicast(1, 2, LONG_LENGTH + static_cast<int>(CELL_BYTES), next_payload_id)));
  bench.run(400);
  bench.send(1, line_frame(unicast(1, 2, LONG_LENGTH, next_payload_id)));
  bench.drain(PROBE_LIMIT);
  bench.write(reg::HEADROOM_CELLS, RESET_HEADROOM);

  bench.check_counters();
  bench.check_timestamps();
  bench.model.buffer = nullptr;
}

// reassembly drops right after express frames

constexpr int OPEN_FRAME_LENGTH = 300;
// data bytes of a start fragment that stays open, a multiple of 8
constexpr size_t OPEN_FRAGMENT_BYTES = 64;
// a lane-4 start after an open fragment, so the express terminate falls in lane 3 and the next start
// fragment starts in lane 0 of the next cycle
constexpr int EXPRESS_LENGTH = 71;
// a start fragment sent whole after the express frame (lane 0) or after a second open fragment (lane 4),
// each ending in lane 0 so that the next round starts in lane 0
constexpr int WHOLE_LENGTH = 64;
constexpr int WHOLE_AFTER_OPEN_LENGTH = 68;
constexpr int HOST_LENGTH = 60;
constexpr int HOST_CYCLES = 10;
constexpr int ALIGNED_ROUNDS = 24;
constexpr int OFFSET_ROUNDS = 24;
constexpr int OFFSET_PHASES = 8;
constexpr int LONGEST_ROUND = 42;

// pick bound and queue depth of the eight-port build under the arrival rule with reassembly drops
constexpr uint64_t PICK_BOUND = 26;
constexpr size_t QUEUE_DEPTH = 3;

enum class Round {
  // open fragment, express frame, start fragment sent whole: requests at c + 5, c + 6 and c + 15
  ONE_DROP,
  // open fragment, express frame, open fragment, start fragment sent whole: c + 5, c + 6, c + 17 and c + 26
  TWO_DROPS,
  // twice an open fragment and a start fragment sent whole, in lane 4 and then in lane 0: the preemptable
  // channel's requests 8, 12, 9 and 12 cycles apart
  PREEMPTABLE_ONLY,
};

// what a port's driver does at each start character, in the order the mPackets were queued
struct StartAction {
  bool drops_open_frame = false;
  RxFrame dropped;
};

struct DropPlan {
  std::vector<std::deque<StartAction>> actions;
  std::vector<int> frame_number;
  std::vector<uint64_t> last_end;
  std::vector<bool> last_express;
  std::set<uint64_t> express_ids;
  uint64_t drops = 0;
  uint64_t expected_drops = 0;
  // drops whose request falls one cycle after the request of the express frame before them
  uint64_t adjacent = 0;
  uint64_t expected_adjacent = 0;
  uint64_t next_dropped_id = 1ull << 40;
};

GmiiFrame minimum_gap(GmiiFrame frame) {
  frame.gap = MIN_RX_GAP;
  frame.gap_mode = GapMode::MINIMUM;
  return frame;
}

void queue_open(Bench &bench, DropPlan &plan, int port, int to) {
  std::vector<uint8_t> open = unicast(port, to, OPEN_FRAME_LENGTH, next_payload_id);
  std::vector<MmPacket> packets = mm_fragments(open, {OPEN_FRAGMENT_BYTES}, plan.frame_number[port]++);
  bench.send_raw(port, minimum_gap(packets[0].line));
  plan.actions[port].push_back(StartAction());
}

// the start fragment that drops the open frame; the dropped frame carries the open fragment's bytes
void mark_drop(DropPlan &plan, int port, bool adjacent) {
  StartAction &action = plan.actions[port].back();
  action.drops_open_frame = true;
  action.dropped.id = plan.next_dropped_id++;
  action.dropped.port = port;
  action.dropped.preemptable = true;
  action.dropped.aborted = true;
  action.dropped.data.assign(OPEN_FRAGMENT_BYTES, 0);
  action.dropped.wire_length = static_cast<uint32_t>(OPEN_FRAGMENT_BYTES);
  plan.expected_drops++;
  plan.expected_adjacent += adjacent;
}

// a start fragment sent whole that drops the open frame
void queue_whole(Bench &bench, DropPlan &plan, int port, int to, int length, bool adjacent) {
  std::vector<uint8_t> whole = unicast(port, to, length, next_payload_id);
  std::vector<MmPacket> packets = mm_fragments(whole, {}, plan.frame_number[port]++);
  packets[0].line = minimum_gap(packets[0].line);
  plan.actions[port].push_back(StartAction());
  mark_drop(plan, port, adjacent);
  bench.send_preemptable(port, whole, packets);
}

void queue_round(Bench &bench, DropPlan &plan, int port, Round round) {
  int to = (port + 1) % NUM_PORTS;
  if (round == Round::PREEMPTABLE_ONLY) {
    // the first whole fragment starts in lane 4 and ends in lane 4, so the second open fragment ends in lane 0
    for (int k = 0; k < 2; k++) {
      queue_open(bench, plan, port, to);
      queue_whole(bench, plan, port, to, WHOLE_LENGTH, false);
    }
    return;
  }
  queue_open(bench, plan, port, to);
  plan.express_ids.insert(
      bench.send(port, minimum_gap(line_frame(unicast(port, to, EXPRESS_LENGTH, next_payload_id)))));
  plan.actions[port].push_back(StartAction());
  if (round == Round::TWO_DROPS) {
    queue_open(bench, plan, port, to);
    mark_drop(plan, port, true);
  }
  bool after_open = round == Round::TWO_DROPS;
  queue_whole(bench, plan, port, to, after_open ? WHOLE_AFTER_OPEN_LENGTH : WHOLE_LENGTH, !after_open);
}

void host_stream(Bench &bench, int frames) {
  for (int k = 0; k < frames; k++) {
    HostTxFrame frame;
    int to = k % NUM_PORTS;
    frame.directed_mask = static_cast<uint16_t>(1u << to);
    frame.data = udp_frame(station_mac(to), station_mac(HOST_PORT), HOST_LENGTH, next_payload_id++);
    bench.send_host(frame);
  }
}

void report_queues(Bench &bench, const char *when) {
  const Model::ArbitrationStats &stats = bench.model.arbitration;
  size_t express = 0, preemptable = 0;
  for (int port = 0; port < NUM_PORTS; port++) {
    express = std::max(express, stats.max_depth[2 * port]);
    preemptable = std::max(preemptable, stats.max_depth[2 * port + 1]);
  }
  printf("reassembly drops, %s: longest wait for a pick %llu cycles, deepest queue %zu express, %zu preemptable, "
         "%zu host\n",
         when, static_cast<unsigned long long>(stats.max_wait), express, preemptable,
         stats.max_depth[2 * NUM_PORTS]);
}

void test_reassembly_drops(Bench &bench) {
  start(bench);
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.write(reg::port(port, reg::PREEMPT_CLASSES), 0);
    bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::VERIFY_DISABLE);
  }

  DropPlan plan;
  plan.actions.resize(NUM_PORTS);
  plan.frame_number.assign(NUM_PORTS, 0);
  plan.last_end.assign(NUM_PORTS, 0);
  plan.last_express.assign(NUM_PORTS, false);
  std::vector<std::function<void(const GmiiSent &)>> previous_end(NUM_PORTS);
  for (int port = 0; port < NUM_PORTS; port++) {
    // the drop is seen at the delimiter, which a lane-4 start puts in the next word
    bench.drivers[port].on_start = [&bench, &plan, port](const GmiiSent &sent) {
      if (plan.actions[port].empty()) return;
      StartAction action = plan.actions[port].front();
      plan.actions[port].pop_front();
      if (!action.drops_open_frame) return;
      RxFrame dropped = action.dropped;
      uint64_t delimiter_cycle = sent.start_cycle + (sent.start_lane == 0 ? 0 : 1);
      dropped.start_cycle = delimiter_cycle;
      dropped.end_cycle = delimiter_cycle;
      bench.model.receive(dropped);
      bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
      plan.drops++;
      if (plan.last_express[port] && delimiter_cycle == plan.last_end[port] + 1) plan.adjacent++;
    };
    previous_end[port] = bench.drivers[port].on_end;
    bench.drivers[port].on_end = [&plan, &previous_end, port](const GmiiSent &end) {
      plan.last_end[port] = end.end_cycle;
      plan.last_express[port] = plan.express_ids.count(end.id) != 0;
      previous_end[port](end);
    };
  }
  bench.host_in.valid_probability = 1.0;

  // every port at once, rounds back to back, host frames ten cycles apart
  const char *const round_names[] = {"one drop a round", "two drops a round", "preemptable requests only"};
  for (Round round : {Round::ONE_DROP, Round::TWO_DROPS, Round::PREEMPTABLE_ONLY}) {
    for (int k = 0; k < ALIGNED_ROUNDS; k++)
      for (int port = 0; port < NUM_PORTS; port++) queue_round(bench, plan, port, round);
    host_stream(bench, ALIGNED_ROUNDS * LONGEST_ROUND / HOST_CYCLES);
    bench.settle(DRAIN_LIMIT);
    report_queues(bench, (std::string("aligned, ") + round_names[static_cast<int>(round)]).c_str());
  }

  // each port from its own offset, with rounds of every kind at random
  std::uniform_int_distribution<int> offset_of(0, LONGEST_ROUND - 1);
  std::uniform_int_distribution<int> kind_of(0, 2);
  for (int phase = 0; phase < OFFSET_PHASES; phase++) {
    std::vector<int> offset(NUM_PORTS);
    for (int &value : offset) value = offset_of(bench.random);
    host_stream(bench, OFFSET_ROUNDS * LONGEST_ROUND / HOST_CYCLES);
    for (int t = 0; t < LONGEST_ROUND; t++) {
      for (int port = 0; port < NUM_PORTS; port++) {
        if (offset[port] != t) continue;
        for (int k = 0; k < OFFSET_ROUNDS; k++)
          queue_round(bench, plan, port, static_cast<Round>(kind_of(bench.random)));
      }
      bench.tick();
    }
    bench.settle(DRAIN_LIMIT);
  }
  report_queues(bench, "all rounds");
  printf("reassembly drops: %llu drops, %llu of them a cycle after their port's express frame\n",
         static_cast<unsigned long long>(plan.drops), static_cast<unsigned long long>(plan.adjacent));
  if (plan.drops != plan.expected_drops || plan.adjacent != plan.expected_adjacent)
    bench.error("reassembly drops: " + std::to_string(plan.drops) + " drops and " + std::to_string(plan.adjacent) +
                " right after an express frame, the plan " + std::to_string(plan.expected_drops) + " and " +
                std::to_string(plan.expected_adjacent));
  const Model::ArbitrationStats &stats = bench.model.arbitration;
  if (stats.max_wait > PICK_BOUND)
    bench.error("reassembly drops: a request waited " + std::to_string(stats.max_wait) + " cycles, over " +
                std::to_string(PICK_BOUND));
  for (size_t channel = 0; channel < stats.max_depth.size(); channel++)
    if (stats.max_depth[channel] > QUEUE_DEPTH)
      bench.error("reassembly drops: channel " + std::to_string(channel) + " held " +
                  std::to_string(stats.max_depth[channel]) + " requests, over " + std::to_string(QUEUE_DEPTH));

  bench.drain(DRAIN_LIMIT);
  bench.check_counters();
  bench.check_timestamps();
  for (int port = 0; port < NUM_PORTS; port++) {
    bench.drivers[port].on_start = nullptr;
    bench.drivers[port].on_end = previous_end[port];
  }
}

// reset under multicast (design review R5)

constexpr uint64_t GROUP_BASE = 0x01005E000100ull;
constexpr int HELD_ROUND_FRAMES = 24;
// a 1,924-byte frame with its preamble and an average gap
constexpr uint64_t LONG_FRAME_CYCLES = 243;
// 144 rounds of eight 60-cell frames take 17,280 cells of every bank, past the 16,384 of the bank, so the
// last frames of every port come after each bank's never-used cells are handed out
constexpr int SPREAD_ROUNDS = NUM_PORTS == 8 ? 144 : 288;

uint64_t group_of(int index) {
  return GROUP_BASE + static_cast<uint64_t>(index);
}

void add_group(Bench &bench, int index, std::initializer_list<int> ports) {
  uint16_t mask = 0;
  for (int port : ports) mask = static_cast<uint16_t>(mask | 1u << port);
  bench.add_static(group_of(index), 1, mask);
}

std::vector<uint8_t> to_group(int from, int index, int length_with_fcs) {
  return udp_frame(group_of(index), station_mac(from), length_with_fcs - FCS_BYTES, next_payload_id++);
}

// After reset a bank hands out its never-used cells in index order before any freed cell, so traffic that takes
// more than a bank's cells writes every cell again. The spares a channel takes at reset are used only by that
// channel's frames, so the preemptable channels and the host send last.
void test_reset_multicast(Bench &bench) {
  start(bench);
  const int half = NUM_PORTS / 2;
  std::vector<int> held;
  for (int port = half; port < NUM_PORTS; port++) held.push_back(port);
  hold_ports(bench, held, true);

  // each port sends to a held and a sending port, and every fourth frame to two held ports
  for (int from = 0; from < NUM_PORTS; from++) {
    int active = from < half ? (from + 1) % half : from - half;
    int held_port = from < half ? half + from : half + (from - half + 1) % half;
    int other_held = half + (held_port - half + 1) % half;
    if (other_held == from) other_held = half + (other_held - half + 1) % half;
    add_group(bench, 2 * from, {active, held_port});
    add_group(bench, 2 * from + 1, {held_port, other_held});
  }
  for (int k = 0; k < HELD_ROUND_FRAMES; k++)
    for (int from = 0; from < NUM_PORTS; from++)
      bench.send(from, line_frame(to_group(from, 2 * from + (k % 4 == 3), LONG_LENGTH)));
  // reset with frames on every receive line and copies on the sending ports' lines
  bench.run(HELD_ROUND_FRAMES * LONG_FRAME_CYCLES * 2 / 3);
  bench.deliveries.clear();
  bench.reset(20);
  bench.wait_init();

  for (int port = 0; port < NUM_PORTS; port++) {
    bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
    add_group(bench, 2 * port, {(port + 1) % NUM_PORTS, (port + 2) % NUM_PORTS});
    bench.write(reg::port(port, reg::PREEMPT_CLASSES), 0);
    bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::VERIFY_DISABLE);
  }
  const int host_group = 2 * NUM_PORTS;
  add_group(bench, host_group, {0, half});

  // every express channel at line rate, each frame to the next two ports
  for (int k = 0; k < SPREAD_ROUNDS; k++)
    for (int from = 0; from < NUM_PORTS; from++) bench.send(from, line_frame(to_group(from, 2 * from, LONG_LENGTH)));
  wait_picked(bench);

  // then one frame of every preemptable channel and one of the host
  for (int from = 0; from < NUM_PORTS; from++) {
    std::vector<uint8_t> data = to_group(from, 2 * from, LONG_LENGTH);
    bench.send_preemptable(from, data, mm_fragments(data, {}, 0));
  }
  HostTxFrame host;
  host.data = to_group(HOST_PORT, host_group, LONG_LENGTH);
  bench.send_host(host);

  int frames = SPREAD_ROUNDS * NUM_PORTS + NUM_PORTS + 1;
  int per_bank = LONG_CELLS / NUM_BANKS;
  printf("reset under multicast: %d frames of %d cells after reset, %d cells of every bank of %d\n", frames,
         LONG_CELLS, frames * per_bank, static_cast<int>(TOTAL_CELLS) / NUM_BANKS);
  bench.finish(4 * DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_buffer_tests() {
  static const std::vector<TopTest> tests = {
      {"bank_admission", test_bank_admission, 400000},
      {"reassembly_drops", test_reassembly_drops, 200000},
      {"reset_multicast", test_reset_multicast, 400000},
  };
  return tests;
}

}  // namespace nt
