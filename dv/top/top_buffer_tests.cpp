#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 200000;
constexpr int NUM_BANKS = NUM_PORTS / 2;

uint64_t next_payload_id = 0x7000000;

GmiiFrame line_frame(const std::vector<uint8_t> &data, int gap = AVERAGE_GAP, GapMode mode = GapMode::AVERAGE) {
  GmiiFrame frame;
  frame.data = data;
  frame.gap = gap;
  frame.gap_mode = mode;
  return frame;
}

std::vector<uint8_t> unicast(int from, int to, int length_with_fcs) {
  return udp_frame(station_mac(to), station_mac(from), length_with_fcs - FCS_BYTES, next_payload_id++);
}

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

// until every frame toward `ports` has left and their lines are idle
void drain_ports(Bench &bench, const std::vector<int> &ports, uint64_t limit) {
  uint64_t started = bench.cycle;
  auto busy = [&]() {
    if (!bench.traffic_idle()) return true;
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
constexpr int LONG_BEYOND_LIMIT = 56;
constexpr uint32_t RESET_HEADROOM = 4096;

int cells_of(int length_with_fcs) {
  return (length_with_fcs - FCS_BYTES + static_cast<int>(CELL_BYTES) - 1) / static_cast<int>(CELL_BYTES);
}

// the held port of a two-cell frame by its first bank: frames that start in the first or the last bank hold
// a cell of bank 0 and go to ports 0, 1, 4 and 5; the others hold none and go to ports 2, 3, 6 and 7
int short_destination(int from, int first_bank) {
  static const int lower_half[NUM_BANKS] = {4, 6, 7, 5};
  static const int upper_half[NUM_BANKS] = {0, 2, 3, 1};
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

void test_bank_admission(Bench &bench) {
  if (NUM_PORTS != 8) bench.fatal("bank admission: the traffic plan needs the eight-port build");
  start(bench);
  BufferModel buffer(NUM_PORTS);
  bench.model.buffer = &buffer;
  std::vector<int> all_ports, skewed_ports = {0, 1, 4, 5}, other_ports = {2, 3, 6, 7};
  for (int port = 0; port < NUM_PORTS; port++) all_ports.push_back(port);

  // every port sends two-cell frames in step with the others, so the banks lose four cells each a round and
  // stay tied, and every frame starts in its channel's preferred bank; all of them are held
  hold_ports(bench, all_ports, true);
  std::map<uint64_t, int> planned_bank;
  for (int round = 0; round < IMBALANCE_ROUNDS; round++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int bank = (port + round) % NUM_BANKS;
      uint64_t id = bench.send(port, line_frame(unicast(port, short_destination(port, bank), SHORT_LENGTH)));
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

  // the frames without a cell of bank 0 leave, so bank 0 holds twice what banks 1 and 3 hold and bank 2 none
  hold_ports(bench, other_ports, false);
  drain_ports(bench, other_ports, DRAIN_LIMIT);
  hold_ports(bench, other_ports, true);
  report_banks(bench, "skewed frames held");
  const uint32_t skewed_frames = static_cast<uint32_t>(IMBALANCE_ROUNDS * NUM_PORTS / 2);
  const uint32_t expected_banks[NUM_BANKS] = {skewed_frames, skewed_frames / 2, 0, skewed_frames / 2};
  for (int bank = 0; bank < NUM_BANKS; bank++)
    if (buffer.bank_count(bank) != expected_banks[bank])
      bench.error("bank admission: model bank " + std::to_string(bank) + " holds " +
                  std::to_string(buffer.bank_count(bank)) + " cells, the plan " + std::to_string(expected_banks[bank]));

  // long frames to every port fill the banks evenly until bank 0 reaches its limit; the pool is then far
  // from its own, and bank 0 still has free cells for the frames being received
  const uint32_t limit = buffer.bank_limit(RESET_HEADROOM);
  const int per_bank = LONG_CELLS / NUM_BANKS;
  const int admitted = static_cast<int>((limit - expected_banks[0]) / per_bank);
  const int long_frames = admitted + LONG_BEYOND_LIMIT;
  const uint32_t pool_at_limit = 2 * skewed_frames + static_cast<uint32_t>(admitted * LONG_CELLS);
  printf("bank admission: bank limit %u, %d of %d long frames fit with bank 0 at %u, pool then %u of %u\n", limit,
         admitted, long_frames, expected_banks[0] + static_cast<uint32_t>(admitted * per_bank), pool_at_limit,
         TOTAL_CELLS - RESET_HEADROOM);
  if (cells_of(LONG_LENGTH) != LONG_CELLS) bench.fatal("bank admission: long frame length");
  std::vector<int> sent_by(NUM_PORTS, 0);
  for (int k = 0; k < long_frames; k++) {
    int from = k % NUM_PORTS;
    int to = (from + 1 + sent_by[from] % (NUM_PORTS - 1)) % NUM_PORTS;
    sent_by[from]++;
    bench.send(from, line_frame(unicast(from, to, LONG_LENGTH)));
  }
  wait_picked(bench);
  report_banks(bench, "long frames held");
  uint64_t refused = 0;
  for (int port = 0; port < NUM_PORTS; port++) refused += bench.model.counter(port, DROP_ADMISSION);
  if (refused != static_cast<uint64_t>(LONG_BEYOND_LIMIT))
    bench.error("bank admission: the model refuses " + std::to_string(refused) + " long frames, the plan " +
                std::to_string(LONG_BEYOND_LIMIT));
  compare_drop_counters(bench, "ports held");

  // released, every admitted frame leaves whole and in order, and the counts return to zero
  hold_ports(bench, all_ports, false);
  bench.drain(DRAIN_LIMIT);
  if (buffer.pool() != 0) bench.error("bank admission: model pool holds " + std::to_string(buffer.pool()) + " cells");

  // a headroom that leaves 15 cells a bank and a pool of 60 admits a 60-cell frame only into empty counts,
  // and refuses a 61-cell frame
  const uint32_t tight_headroom = TOTAL_CELLS - static_cast<uint32_t>(LONG_CELLS);
  bench.write(reg::HEADROOM_CELLS, tight_headroom);
  printf("bank admission: headroom %u leaves a bank limit of %u\n", tight_headroom, buffer.bank_limit(tight_headroom));
  bench.send(1, line_frame(unicast(1, 2, LONG_LENGTH + static_cast<int>(CELL_BYTES))));
  bench.run(400);
  bench.send(1, line_frame(unicast(1, 2, LONG_LENGTH)));
  bench.drain(DRAIN_LIMIT);
  bench.write(reg::HEADROOM_CELLS, RESET_HEADROOM);

  bench.check_counters();
  bench.check_timestamps();
  bench.model.buffer = nullptr;
}

}  // namespace

const std::vector<TopTest> &top_buffer_tests() {
  static const std::vector<TopTest> tests = {
      {"bank_admission", test_bank_admission, 400000},
  };
  return tests;
}

}  // namespace nt
