#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "top_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int NUM_BANKS = NUM_PORTS / 2;
constexpr int NUM_CHANNELS = 2 * NUM_PORTS + 1;
constexpr int BANK_CELLS = static_cast<int>(TOTAL_CELLS) / NUM_BANKS;
constexpr int SPARES_PER_BANK = 2 * NUM_CHANNELS;
constexpr int FREE_UNIT = 64;
constexpr int WORDS_PER_CELL = static_cast<int>(CELL_BYTES) / LANES;
// a sending reader comes back to a bank once every cell of the rotation, one word a cycle
constexpr int ROTATION = NUM_BANKS * WORDS_PER_CELL;
constexpr int MIN_LENGTH = 64;

// long frames of a whole number of cells in every bank, so that they leave the banks' free counts even
constexpr int LONG_CELLS_PER_BANK = 9;
constexpr int LONG_LENGTH = LONG_CELLS_PER_BANK * NUM_BANKS * static_cast<int>(CELL_BYTES) + FCS_BYTES;
constexpr int BUSY_PORTS = NUM_PORTS - 1;
constexpr int EXPRESS_PORT = NUM_PORTS - 1;
constexpr int EXPRESS_EGRESS = 0;
// the terminate follows the start character by the preamble, the SFD and the frame
constexpr int START_TO_TERMINATE_LONG = (LANES + LONG_LENGTH) / LANES;
constexpr int START_TO_TERMINATE_EXPRESS = (LANES + MIN_LENGTH) / LANES;
constexpr int SETTLE_CYCLES = 8;
// bank read wait of 1 and egress of 12 in the latency budget, for a port idle for 16 cycles or more
constexpr int IDLE_PORT_START_BOUND = 13;
constexpr uint64_t TRIAL_LIMIT = 2000;

uint64_t next_payload_id = 0x6000000;

// frames sent by each ingress port since reset; a channel's preferred first bank advances with each one
std::vector<int> frames_sent;

int preferred_bank(int port) {
  return (port + frames_sent[port]) % NUM_BANKS;
}

uint64_t send_counted(Bench &bench, int from, int to, int length) {
  GmiiFrame frame;
  frame.data = unicast(from, to, length, next_payload_id);
  frames_sent[from]++;
  return bench.send(from, frame);
}

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  frames_sent.assign(NUM_PORTS, 0);
  for (int port = 0; port < NUM_PORTS; port++) bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
}

const Delivery *delivery_of(const Bench &bench, size_t from, uint64_t id) {
  for (size_t i = from; i < bench.deliveries.size(); i++)
    if (bench.deliveries[i].expected.id == id) return &bench.deliveries[i];
  return nullptr;
}

// warm-up frames toward the idle port until `port` prefers `bank`
void turn_preferred_bank(Bench &bench, int port, int bank) {
  int destination = port == EXPRESS_EGRESS ? EXPRESS_EGRESS + 1 : EXPRESS_EGRESS;
  while (preferred_bank(port) != bank) {
    send_counted(bench, port, destination, MIN_LENGTH);
    bench.run(20);
  }
}

struct Trial {
  int latency = -1;
  int enqueue_offset = 0;
  int long_start_late = 0;
  int enqueue_to_start = -1;
  int long_enqueue_to_start = 0;
};

// free cells a bank when the express frame takes its first cell: every long frame stored, none read yet
int express_choice_level() {
  return BANK_CELLS - SPARES_PER_BANK - BUSY_PORTS * LONG_CELLS_PER_BANK;
}

// seven long frames started one cycle apart on their egress ports, then the express frame toward the idle port
// with its terminate `offset` cycles after the first long frame's; `aligned` ends the long frames in one cycle,
// so that they are picked one a cycle and the express frame also waits behind them in the arbitration
Trial run_trial(Bench &bench, bool aligned, int offset, int relative_bank) {
  Trial trial;
  size_t first_delivery = bench.deliveries.size();

  int long_bank = preferred_bank(0);
  for (int port = 1; port < BUSY_PORTS; port++)
    if (preferred_bank(port) != long_bank) bench.error("busy bank: long frames would start in different banks");
  int express_bank = preferred_bank(EXPRESS_PORT);
  if ((express_bank - long_bank + NUM_BANKS) % NUM_BANKS != relative_bank)
    bench.error("busy bank: express frame not on the intended bank");

  std::vector<uint64_t> long_ids(BUSY_PORTS);
  uint64_t express_id = 0;
  int express_send = START_TO_TERMINATE_LONG - START_TO_TERMINATE_EXPRESS + offset;
  int last_send = std::max(BUSY_PORTS - 1, express_send);
  for (int t = 0; t <= last_send; t++) {
    for (int port = 0; port < BUSY_PORTS; port++)
      if (t == (aligned ? 0 : port)) long_ids[port] = send_counted(bench, port, port + 1, LONG_LENGTH);
    if (t == express_send) express_id = send_counted(bench, EXPRESS_PORT, EXPRESS_EGRESS, MIN_LENGTH);
    bench.tick();
  }

  // wait for every frame of the trial to leave, then let the lines and the buffer settle
  uint64_t started = bench.cycle;
  while (true) {
    bool pending = !bench.traffic_idle();
    for (int port = 0; port < NUM_PORTS && !pending; port++) {
      pending = bench.monitors[port].in_frame();
      for (int traffic_class = 0; traffic_class < NUM_CLASSES && !pending; traffic_class++)
        pending = !bench.model.expected[port][traffic_class].empty();
    }
    if (!pending) break;
    if (bench.cycle - started > TRIAL_LIMIT) {
      bench.error("busy bank: trial at offset " + std::to_string(offset) + " still running after " +
                  std::to_string(TRIAL_LIMIT) + " cycles");
      break;
    }
    bench.tick();
  }
  bench.run(SETTLE_CYCLES);

  // the case itself: terminates as intended and the seven long frames started one cycle apart
  const GmiiSent &express_sent = bench.sent[express_id];
  const GmiiSent &first_long = bench.sent[long_ids[0]];
  if (static_cast<int>(express_sent.end_cycle - first_long.end_cycle) != offset)
    bench.error("busy bank: express terminate " + std::to_string(express_sent.end_cycle) + " not " +
                std::to_string(offset) + " cycles after the long frames' " + std::to_string(first_long.end_cycle));
  const Delivery *express = delivery_of(bench, first_delivery, express_id);
  const Delivery *long0 = delivery_of(bench, first_delivery, long_ids[0]);
  if (!express || !long0) return trial;
  for (int port = 0; port < BUSY_PORTS; port++) {
    const Delivery *delivery = delivery_of(bench, first_delivery, long_ids[port]);
    if (!delivery) continue;
    int late = static_cast<int>(delivery->start_cycle - long0->start_cycle) - port;
    trial.long_start_late = std::max(trial.long_start_late, late);
    // the long frames start on idle ports as well, so the same bound applies to them
    int wait = static_cast<int>(delivery->start_cycle - delivery->expected.enqueue_cycle);
    trial.long_enqueue_to_start = std::max(trial.long_enqueue_to_start, wait);
    if (wait > IDLE_PORT_START_BOUND)
      bench.error(std::string("busy bank: ") + (aligned ? "aligned" : "staggered") + " offset " +
                  std::to_string(offset) + ": long frame toward port " + std::to_string(port + 1) + " started " +
                  std::to_string(wait) + " cycles after its enqueue, over " + std::to_string(IDLE_PORT_START_BOUND));
  }

  trial.latency = static_cast<int>(express->start_cycle - express_sent.last_byte_cycle);
  trial.enqueue_offset = static_cast<int>(express->expected.enqueue_cycle - long0->expected.enqueue_cycle);
  trial.enqueue_to_start = static_cast<int>(express->start_cycle - express->expected.enqueue_cycle);
  if (trial.enqueue_to_start > IDLE_PORT_START_BOUND)
    bench.error(std::string("busy bank: ") + (aligned ? "aligned" : "staggered") + " offset " +
                std::to_string(offset) + ", express first bank " + std::to_string(express_bank) +
                " with the long frames in bank " + std::to_string(long_bank) + ": started " +
                std::to_string(trial.enqueue_to_start) + " cycles after its enqueue, over " +
                std::to_string(IDLE_PORT_START_BOUND));
  if (trial.latency > EXPRESS_LATENCY_BOUND)
    bench.error(std::string("busy bank: ") + (aligned ? "aligned" : "staggered") + " offset " +
                std::to_string(offset) + ", express first bank " + std::to_string(express_bank) +
                " with the long frames in bank " + std::to_string(long_bank) + ": started " +
                std::to_string(trial.latency) + " cycles after its last byte, over " +
                std::to_string(EXPRESS_LATENCY_BOUND) + " (enqueue " + std::to_string(trial.enqueue_offset) +
                " cycles after the first long frame's, start " +
                std::to_string(express->start_cycle - express->expected.enqueue_cycle) + " after its own)");
  return trial;
}

int sweep(Bench &bench, bool aligned) {
  const char *name = aligned ? "aligned" : "staggered";
  std::vector<std::vector<Trial>> table(NUM_BANKS);
  for (int relative_bank = 0; relative_bank < NUM_BANKS; relative_bank++) {
    // the long channels share their preferred bank, and the express channel keeps its distance to it
    int long_bank = preferred_bank(0);
    for (int port = 1; port < BUSY_PORTS; port++) turn_preferred_bank(bench, port, long_bank);
    turn_preferred_bank(bench, EXPRESS_PORT, (long_bank + relative_bank) % NUM_BANKS);
    bench.drain(DRAIN_LIMIT);
    for (int offset = 0; offset < ROTATION; offset++)
      table[relative_bank].push_back(run_trial(bench, aligned, offset, relative_bank));
  }

  int worst = -1;
  printf("busy bank, %s long frames: express latency from its last byte by terminate offset\n", name);
  printf("  bank  ");
  for (int offset = 0; offset < ROTATION; offset++) printf("%4d", offset);
  printf("\n");
  for (int relative_bank = 0; relative_bank < NUM_BANKS; relative_bank++) {
    printf("  +%d    ", relative_bank);
    for (const Trial &trial : table[relative_bank]) {
      printf("%4d", trial.latency);
      worst = std::max(worst, trial.latency);
    }
    printf("\n");
  }
  int late = 0, slowest = 0, slowest_long = 0;
  for (const auto &row : table) {
    for (const Trial &trial : row) {
      late = std::max(late, trial.long_start_late);
      slowest = std::max(slowest, trial.enqueue_to_start);
      slowest_long = std::max(slowest_long, trial.long_enqueue_to_start);
    }
  }
  printf("  enqueue offset from the first long frame (bank +0):");
  for (const Trial &trial : table[0]) printf(" %d", trial.enqueue_offset);
  printf("\n  long frames: start at most %d cycles later than one cycle apart and %d cycles after the enqueue",
         late, slowest_long);
  printf("\nbusy bank, %s long frames: worst express latency %d cycles (bound %d), worst enqueue to start %d "
         "cycles (bound %d)\n",
         name, worst, EXPRESS_LATENCY_BOUND, slowest, IDLE_PORT_START_BOUND);
  return worst;
}

void test_express_busy_banks(Bench &bench) {
  start(bench);
  int level = express_choice_level();
  int margin = std::min(level % FREE_UNIT, FREE_UNIT - 1 - level % FREE_UNIT);
  printf("busy bank: %d-byte long frames, %d cells a bank each; about %d free cells a bank at the express frame's "
         "first-bank choice, %d from the edge of its %d-cell unit\n",
         LONG_LENGTH, LONG_CELLS_PER_BANK, level, margin, FREE_UNIT);
  // the first-bank prediction needs the banks tied at every choice
  if (margin < 16) bench.error("busy bank: free count too close to a unit edge for the first-bank prediction");

  int staggered = sweep(bench, false);
  int aligned = sweep(bench, true);
  int worst = std::max(staggered, aligned);
  printf("busy bank: worst express latency %d cycles over %d trials\n", worst, 2 * NUM_BANKS * ROTATION);
  bench.drain(DRAIN_LIMIT);
  bench.check_counters();
  bench.check_timestamps();
}

}  // namespace

const std::vector<TopTest> &top_busy_bank_tests() {
  static const std::vector<TopTest> tests = {
      {"express_busy_banks", test_express_busy_banks, 400000},
  };
  return tests;
}

}  // namespace nt
