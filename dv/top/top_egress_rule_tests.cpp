#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr int LINE_EXTRA_BYTES = 24;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int64_t US = 1000;
constexpr int64_t SECOND = 1000000000;

uint64_t next_payload_id = 0xB000000;

GmiiFrame line_frame(const std::vector<uint8_t> &data, int gap = AVERAGE_GAP) {
  GmiiFrame frame;
  frame.data = data;
  frame.gap = gap;
  return frame;
}

std::vector<uint8_t> unicast(int from, int to, int stored_length) {
  return udp_frame(station_mac(to), station_mac(from), stored_length, next_payload_id++);
}

// tagged in VID 1 with priority `pcp`
std::vector<uint8_t> priority_frame(int from, int to, int stored_length, int pcp) {
  return udp_frame(station_mac(to), station_mac(from), stored_length, next_payload_id++,
                   {VlanTag{TPID_CTAG, pcp, 0, 1}});
}

int line_cycles(int stored_length) {
  return (stored_length + FCS_BYTES + LINE_EXTRA_BYTES + 7) / 8;
}

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  uint32_t build = bench.read(reg::BUILD);
  bench.egress.set_gcl_depth(1 << ((build >> 24) & 0xFF));
  for (int port = 0; port < NUM_PORTS; port++) bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
}

std::vector<int> other_ports(int port, size_t most) {
  std::vector<int> ports;
  for (int other = 0; other < NUM_PORTS && ports.size() < most; other++)
    if (other != port) ports.push_back(other);
  return ports;
}

size_t queued(const Bench &bench, int port) {
  size_t count = 0;
  for (const auto &queue : bench.model.expected[port]) count += queue.size();
  return count;
}

void set_tx_enable(Bench &bench, int port, bool on) {
  uint32_t control = bench.model.port_config(port).ctrl;
  bench.write(reg::port(port, reg::PORT_CTRL), on ? control | ctrl::TX_ENABLE : control & ~ctrl::TX_ENABLE);
}

uint64_t admission_drops(Bench &bench, bool from_design) {
  uint64_t total = 0;
  for (int port = 0; port < NUM_PORTS; port++)
    total += from_design ? bench.read_counter(port, DROP_ADMISSION) : bench.model.counter(port, DROP_ADMISSION);
  return total;
}

// link fault discards

constexpr int FAULT_HOLD_CYCLES = 128;
constexpr int SETS_PER_CYCLE = 2;
constexpr int FAULT_PORT = 2;
constexpr int FAULT_SENDERS = 6;

struct FaultWatch {
  int port = 0;
  uint64_t seen = 0;
  uint64_t first_set = ~0ull;
};

struct PortFigures {
  uint64_t design_drops = 0, model_drops = 0, design_sent = 0, model_sent = 0;
};

PortFigures port_figures(Bench &bench, int port) {
  PortFigures figures;
  figures.design_drops = bench.read_counter(port, DROP_LINK);
  figures.model_drops = bench.model.counter(port, DROP_LINK);
  figures.design_sent = bench.read_counter(port, TX_FRAMES);
  figures.model_sent = bench.model.counter(port, TX_FRAMES);
  return figures;
}

void report_figures(Bench &bench, int port, const PortFigures &before, const std::string &title) {
  PortFigures after = port_figures(bench, port);
  printf("%s: DROP_LINK %llu, model %llu; TX_FRAMES %llu, model %llu\n", title.c_str(),
         static_cast<unsigned long long>(after.design_drops - before.design_drops),
         static_cast<unsigned long long>(after.model_drops - before.model_drops),
         static_cast<unsigned long long>(after.design_sent - before.design_sent),
         static_cast<unsigned long long>(after.model_sent - before.model_sent));
}

struct FaultOutcome {
  size_t queued = 0;
  size_t held = 0;
  int waited = 0;
  int discarded_late = 0;
  uint64_t begin = 0;
  uint64_t end = 0;
};

// local fault on the receive line of `port` in every cycle for `cycles` cycles, from the next cycle
FaultOutcome fault_episode(Bench &bench, int port, int cycles, FaultWatch &watch, const std::string &title) {
  FaultOutcome outcome;
  outcome.queued = queued(bench, port);
  std::array<int, 2> on_line = {bench.monitors[port].in_frame() ? 1 : 0, 0};
  bench.drivers[port].send_ordered_set(LOCAL_FAULT, cycles * SETS_PER_CYCLE);
  outcome.begin = bench.cycle;
  std::vector<uint64_t> held = bench.egress.fault_begins(port, on_line);
  outcome.held = held.size();
  watch.seen = bench.monitors[port].fault_sets;
  watch.first_set = ~0ull;

  outcome.end = outcome.begin + static_cast<uint64_t>(cycles) + FAULT_HOLD_CYCLES;
  while (bench.cycle < outcome.end) bench.tick();
  bench.egress.fault_ends(port);
  bench.run(64);

  for (const Delivery &delivery : bench.deliveries) {
    if (delivery.expected.port != port || delivery.start_cycle < outcome.begin) continue;
    if (std::find(held.begin(), held.end(), delivery.expected.id) == held.end()) continue;
    if (delivery.start_cycle >= outcome.end) outcome.waited++;
  }
  outcome.discarded_late = bench.egress.fault_settled(port, held);

  if (watch.first_set == ~0ull) {
    bench.error(title + ": no remote fault sent while local fault was received");
  } else {
    for (const Delivery &delivery : bench.deliveries) {
      if (delivery.expected.port != port) continue;
      if (delivery.start_cycle >= watch.first_set && delivery.start_cycle < outcome.end)
        bench.error(title + ": frame " + std::to_string(delivery.expected.id) + " started at cycle " +
                    std::to_string(delivery.start_cycle) + " during the fault (remote fault sent from " +
                    std::to_string(watch.first_set) + ", fault ends at " + std::to_string(outcome.end) + ")");
    }
  }
  printf("%s: %zu frames queued at the fault begin, %zu of them on the line or possibly picked, %d sent after the "
         "fault, model DROP_LINK now %llu\n",
         title.c_str(), outcome.queued, outcome.held, outcome.waited,
         static_cast<unsigned long long>(bench.model.counter(port, DROP_LINK)));
  return outcome;
}

// frames of random length from every sender to `to`, back to back, for about `cycles` cycles on each line
void send_for(Bench &bench, const std::vector<int> &senders, int to, uint64_t cycles, int shortest, int longest) {
  std::uniform_int_distribution<int> length(shortest, longest);
  for (int from : senders) {
    uint64_t busy = 0;
    while (busy < cycles) {
      int stored = length(bench.random);
      bench.send(from, line_frame(unicast(from, to, stored)));
      busy += static_cast<uint64_t>(line_cycles(stored));
    }
  }
}

void test_link_fault_discard(Bench &bench) {
  start(bench);
  const int port = FAULT_PORT;
  std::vector<int> senders = other_ports(port, FAULT_SENDERS);
  FaultWatch watch;
  watch.port = port;
  bench.on_tick = [&bench, &watch]() {
    uint64_t sets = bench.monitors[watch.port].fault_sets;
    if (sets != watch.seen && watch.first_set == ~0ull) watch.first_set = bench.cycle;
    watch.seen = sets;
  };

  // twenty 128-byte frames at line rate, the fault begins while one is on the line
  PortFigures before = port_figures(bench, port);
  for (int k = 0; k < 20; k++) {
    int from = senders[static_cast<size_t>(k) % senders.size()];
    bench.send(from, line_frame(unicast(from, port, 128 - FCS_BYTES)));
  }
  bench.run(80);
  uint64_t limit = bench.cycle + 2000;
  while (!bench.monitors[port].in_frame() && bench.cycle < limit) bench.tick();
  if (!bench.monitors[port].in_frame()) bench.fatal("no frame toward the faulted port started");
  FaultOutcome directed = fault_episode(bench, port, 600, watch, "fault of 600 cycles");
  bench.drain(DRAIN_LIMIT);
  report_figures(bench, port, before, "fault of 600 cycles");
  if (directed.queued < 10) bench.error("fault of 600 cycles: only " + std::to_string(directed.queued) +
                                        " frames queued at the fault begin, the case was not made");

  // long faults under load: traffic stops 400 cycles before the fault ends, so no enqueue meets its end
  // The reference gives no rate at which a faulted port's queue heads are discarded, so the load comes
  // from two senders, whose backlog is discarded well within the fault. From six senders the backlog can
  // outlast the fault, and the frames that have not reached the head by its end are sent after it.
  const int fault_cycles = 3000;
  const std::vector<int> load_senders(senders.begin(), senders.begin() + 2);
  std::uniform_int_distribution<int> lead(600, 1000);
  int other = NUM_PORTS > FAULT_SENDERS + 1 ? NUM_PORTS - 1 : -1;
  for (int round = 0; round < 3; round++) {
    std::string title = "fault of 3,000 cycles, round " + std::to_string(round);
    int lead_cycles = lead(bench.random);
    uint64_t traffic = static_cast<uint64_t>(lead_cycles + fault_cycles - 400);
    before = port_figures(bench, port);
    send_for(bench, load_senders, port, traffic, 60, 129);
    if (other >= 0) send_for(bench, {other}, senders[0], traffic, 60, 1500);
    bench.run(static_cast<uint64_t>(lead_cycles));
    FaultOutcome outcome = fault_episode(bench, port, fault_cycles, watch, title);
    if (outcome.queued < 10)
      bench.error(title + ": only " + std::to_string(outcome.queued) + " frames queued at the fault begin");
    bench.drain(DRAIN_LIMIT);
    report_figures(bench, port, before, title);
  }

  // the port passes frames again
  for (int k = 0; k < 12; k++) {
    int from = senders[static_cast<size_t>(k) % senders.size()];
    bench.send(from, line_frame(unicast(from, port, 200)));
  }
  bench.on_tick = nullptr;
  bench.finish(DRAIN_LIMIT);
}

// guard band and start permit

constexpr int GATE_PORT = NUM_PORTS - 1;
constexpr uint32_t WINDOW_NS = 300;
constexpr uint32_t CLOSED_NS = 1000;
constexpr int OPEN_TO_START = gate::OPEN_TO_PERMIT + mm::IDLE_LINE_START;
constexpr int OPENINGS = 3;

int64_t round_up(int64_t value, int64_t step) {
  return (value + step - 1) / step * step;
}

EgressGateEntry entry(uint8_t gates, uint32_t interval) {
  EgressGateEntry result;
  result.gates = gates;
  result.interval_ns = interval;
  return result;
}

void install(Bench &bench, int port, const std::vector<EgressGateEntry> &entries) {
  uint32_t cycle_time = 0;
  for (const EgressGateEntry &item : entries) cycle_time += item.interval_ns;
  int64_t base = round_up(bench.egress.time_ns(bench.cycle) + 10 * US, 1 * US);
  bench.write(reg::sched(port, reg::ADMIN_BASE_NS), static_cast<uint32_t>(base % SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_LO), static_cast<uint32_t>(base / SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_HI), 0);
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_TIME), cycle_time);
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_EXT), 0);
  bench.write(reg::sched(port, reg::ADMIN_LIST_LENGTH), static_cast<uint32_t>(entries.size()));
  bench.write(reg::sched(port, reg::GCL_INDEX), 0);
  for (const EgressGateEntry &item : entries) {
    bench.write(reg::sched(port, reg::GCL_DATA0), item.gates);
    bench.write(reg::sched(port, reg::GCL_DATA1), item.interval_ns);
  }
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE | gate::CONFIG_CHANGE);
  if (bench.read(reg::sched(port, reg::GATE_STATUS)) & gate::STATUS_ERROR) bench.fatal("CONFIG_CHANGE refused");
  uint64_t swap = bench.egress.sched[port].segments.back().from_cycle;
  while (bench.cycle < swap + 8) bench.tick();
}

uint64_t next_open(Bench &bench, int port, int traffic_class, uint64_t from, bool to_open) {
  uint64_t at = bench.egress.next_change(port, traffic_class, from, to_open, 4000);
  if (at == ~0ull) bench.fatal("the gate of class " + std::to_string(traffic_class) + " never changes");
  return at;
}

std::string guard_figures(Bench &bench, int port, int traffic_class, int length, uint64_t pick) {
  int64_t close = 0, now = 0;
  bench.egress.close_time(port, traffic_class, pick, close, now);
  int64_t offer_close = 0, offer_now = 0;
  bench.egress.close_time(port, traffic_class, pick + gate::OPEN_TO_PERMIT, offer_close, offer_now);
  return "G - t " + std::to_string(close - now) + " ns at the opening, " + std::to_string(offer_close - offer_now) +
         " ns at the offer, S " + std::to_string(guard_duration(length, gate::SELECT_BYTES) + gate::PICK_LEAD_NS) +
         " ns, permit needs " + std::to_string(guard_duration(length, gate::START_BYTES)) + " ns";
}

// every frame of the port starts with its permit: gate open and the frame before its close at its offer
int check_starts(Bench &bench, int port, size_t from) {
  int violations = 0;
  for (size_t k = from; k < bench.deliveries.size(); k++) {
    const Delivery &delivery = bench.deliveries[k];
    if (delivery.expected.port != port) continue;
    uint64_t offer = delivery.start_cycle - mm::IDLE_LINE_START;
    int length = static_cast<int>(delivery.expected.data.size());
    if (bench.egress.permit(port, delivery.expected.traffic_class, length, offer)) continue;
    if (violations++ < 5)
      bench.error("port " + std::to_string(port) + " class " + std::to_string(delivery.expected.traffic_class) +
                  " frame of " + std::to_string(length) + " bytes started at cycle " +
                  std::to_string(delivery.start_cycle) + " without its permit");
  }
  return violations;
}

// the held head leaves while the gates stop; the list is shown again at its position once the line is idle
void release_head(Bench &bench, int port, uint64_t id) {
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  uint64_t limit = bench.cycle + 2000;
  while (!bench.delivery(id) && bench.cycle < limit) bench.tick();
  if (!bench.delivery(id)) bench.error("frame " + std::to_string(id) + " not sent with the gates stopped");
  bench.run(40);
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE);
  bench.run(8);
}

struct GatedTrial {
  int length = 0;
  uint64_t head = 0;
  uint64_t behind = 0;
  std::vector<uint64_t> openings;
  int eligible_at = -1;
};

// the head frame of `head_class` and, after it, a 60-byte frame of `behind_class` are enqueued while their gates
// are closed; the model decides at each opening whether the head is eligible
GatedTrial gated_trial(Bench &bench, int port, int head_class, int behind_class, int length, bool with_behind) {
  GatedTrial trial;
  trial.length = length;
  uint64_t close = next_open(bench, port, head_class, bench.cycle, false);
  while (bench.cycle < close) bench.tick();
  trial.head = bench.send(0, line_frame(priority_frame(0, port, length, head_class)));
  if (with_behind) {
    bench.run(static_cast<uint64_t>(line_cycles(length)));
    trial.behind = bench.send(1, line_frame(priority_frame(1, port, 60, behind_class)));
  }
  uint64_t at = bench.cycle;
  for (int k = 0; k < OPENINGS; k++) {
    at = next_open(bench, port, head_class, at, true);
    trial.openings.push_back(at);
    if (trial.eligible_at < 0 && bench.egress.eligible(port, head_class, length, at)) trial.eligible_at = k;
    at++;
  }
  uint64_t last = trial.openings.back() + (WINDOW_NS + CLOSED_NS / 2) * 100 / 256;
  while (bench.cycle < last) bench.tick();
  return trial;
}

void check_trial(Bench &bench, int port, const GatedTrial &trial, const std::string &title, bool exact_start) {
  const Delivery *head = bench.delivery(trial.head);
  const Delivery *behind = trial.behind ? bench.delivery(trial.behind) : nullptr;
  uint64_t first = trial.openings.front();
  if (head && head->expected.enqueue_cycle >= first)
    bench.error(title + ": the head frame was enqueued at cycle " + std::to_string(head->expected.enqueue_cycle) +
                ", not before the opening at " + std::to_string(first));

  // the head starts in the first window in which it is eligible, and in none before
  if (trial.eligible_at >= 0) {
    uint64_t opening = trial.openings[static_cast<size_t>(trial.eligible_at)];
    uint64_t window_end = opening + WINDOW_NS * 100 / 256 + 1;
    bool in_window = head && head->start_cycle >= opening && head->start_cycle <= window_end;
    bool on_time = head && (!exact_start || head->start_cycle <= opening + OPEN_TO_START);
    if (!in_window || !on_time)
      bench.error(title + ": eligible at the opening in cycle " + std::to_string(opening) + ", expected to start " +
                  (exact_start ? "by cycle " + std::to_string(opening + OPEN_TO_START) : "in that window") +
                  ", started " +
                  (head ? "at cycle " + std::to_string(head->start_cycle)
                        : "in none of " + std::to_string(OPENINGS) + " openings"));
  } else if (head) {
    bench.error(title + ": the head frame is eligible at none of " + std::to_string(OPENINGS) +
                " openings but started at cycle " + std::to_string(head->start_cycle));
  }

  // the frame behind follows an eligible head, or starts at the opening when the head is not picked
  if (!trial.behind) return;
  if (trial.eligible_at == 0) {
    if (!behind || (head && behind->start_cycle < head->start_cycle))
      bench.error(title + ": the 60-byte frame " +
                  (behind ? "started ahead of the eligible head frame" : std::string("was not sent")));
  } else if (!behind || behind->start_cycle < first || behind->start_cycle > first + OPEN_TO_START) {
    bench.error(title + ": the 60-byte frame behind the head starts " +
                (behind ? "at cycle " + std::to_string(behind->start_cycle) : std::string("in no window")) +
                ", expected by the opening + " + std::to_string(OPEN_TO_START) + " (" +
                std::to_string(first + OPEN_TO_START) + ")");
  }
}

void guard_band(Bench &bench, bool one_mac, bool preemptable_load) {
  start(bench);
  const int port = GATE_PORT;
  const int head_class = 5;
  const int behind_class = 2;
  bench.strict_priority[port] = false;
  size_t first = bench.deliveries.size();

  // frames leave tagged, so their length as stored is their length as they leave
  uint16_t ports = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  bench.write_vlan(1, ports, static_cast<uint16_t>(ports & ~(1u << port)));

  // one MAC: the head's size across the boundary of its window
  if (one_mac) {
    install(bench, port, {entry(1u << head_class | 1u << behind_class, WINDOW_NS), entry(0x00, CLOSED_NS)});
    int eligible = 0, refused = 0;
    for (int length : {850, 852, 853, 854, 856, 858, 862, 863, 866, 869, 875, 880, 891, 900, 908, 909, 920}) {
      std::string title = "class 5 head of " + std::to_string(length) + " bytes";
      GatedTrial trial = gated_trial(bench, port, head_class, behind_class, length, true);
      printf("%s: %s, %s\n", title.c_str(),
             trial.eligible_at >= 0 ? ("eligible at opening " + std::to_string(trial.eligible_at)).c_str()
                                    : "eligible at no opening",
             guard_figures(bench, port, head_class, length, trial.openings.front()).c_str());
      check_trial(bench, port, trial, title, true);
      (trial.eligible_at >= 0 ? eligible : refused)++;
      if (!bench.delivery(trial.head)) release_head(bench, port, trial.head);
      bench.settle(DRAIN_LIMIT);
    }
    printf("one MAC: %d sizes eligible, %d not\n", eligible, refused);
    if (!eligible || !refused) bench.error("one MAC: the sizes do not straddle the boundary of the window");
  }

  // preemptable load: class 7 express in its window while class 1 preemptable frames hold the line
  if (preemptable_load) {
    const int express_class = 7;
    const int preemptable_class = 1;
    bench.write(reg::port(port, reg::PREEMPT_CLASSES), 0x0F);
    bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::VERIFY_DISABLE);
    install(bench, port, {entry(static_cast<uint8_t>(1u << express_class | 0x0F), WINDOW_NS), entry(0x0F, CLOSED_NS)});
    std::uniform_int_distribution<int> load_length(1000, 1500);
    std::uniform_int_distribution<int> skew(0, 150);
    for (int round = 0; round < 4; round++) {
      std::string title = "class 7 express head of 848 bytes under preemptable load, round " + std::to_string(round);
      for (int k = 0; k < 7; k++)
        for (int from : {1, 2})
          bench.send(from, line_frame(priority_frame(from, port, load_length(bench.random), preemptable_class)));
      bench.run(static_cast<uint64_t>(skew(bench.random)));
      GatedTrial trial = gated_trial(bench, port, express_class, 0, 848, false);
      printf("%s: %s, %s\n", title.c_str(),
             trial.eligible_at >= 0 ? ("eligible at opening " + std::to_string(trial.eligible_at)).c_str()
                                    : "eligible at no opening",
             guard_figures(bench, port, express_class, 848, trial.openings.front()).c_str());
      check_trial(bench, port, trial, title, false);
      if (!bench.delivery(trial.head)) release_head(bench, port, trial.head);
      bench.settle(DRAIN_LIMIT);
    }
  }

  int violations = check_starts(bench, port, first);
  printf("guard band: %zu frames checked against their permit, %d violations\n", bench.deliveries.size() - first,
         violations);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

void test_guard_band_permit(Bench &bench) { guard_band(bench, true, false); }

void test_guard_band_preempt(Bench &bench) { guard_band(bench, false, true); }

// descriptors of a port

constexpr int DESC_PORT = 1;
constexpr int FILL_FRAMES = 2100;

void wait_picked(Bench &bench) {
  uint64_t limit = bench.cycle + 40000;
  while (!bench.traffic_idle() && bench.cycle < limit) bench.run(100);
  if (!bench.traffic_idle()) bench.error("the fill was still arriving after 40,000 cycles");
  bench.run(100);
}

void test_desc_count(Bench &bench) {
  start(bench);
  BufferModel buffer(NUM_PORTS);
  bench.model.buffer = &buffer;
  const int port = DESC_PORT;
  std::vector<int> senders = other_ports(port, NUM_PORTS);
  std::uniform_int_distribution<int> length(60, 200);

  for (int round = 0; round < 2; round++) {
    std::string title = "fill " + std::to_string(round);
    set_tx_enable(bench, port, false);
    uint64_t design_before = admission_drops(bench, true);
    uint64_t model_before = admission_drops(bench, false);
    size_t delivered_before = bench.deliveries.size();
    for (int k = 0; k < FILL_FRAMES; k++) {
      int from = senders[static_cast<size_t>(k) % senders.size()];
      bench.send(from, line_frame(unicast(from, port, length(bench.random))));
    }
    wait_picked(bench);

    uint64_t model_refused = admission_drops(bench, false) - model_before;
    uint32_t model_admitted = buffer.queued_copies(port);
    uint64_t refused = admission_drops(bench, true) - design_before;
    if (model_admitted != DESCRIPTORS_PER_PORT || model_refused != FILL_FRAMES - DESCRIPTORS_PER_PORT)
      bench.error(title + ": the model admits " + std::to_string(model_admitted) + " and refuses " +
                  std::to_string(model_refused) + " of " + std::to_string(FILL_FRAMES));
    for (int from : senders) {
      uint64_t observed = bench.read_counter(from, DROP_ADMISSION);
      if (observed != bench.model.counter(from, DROP_ADMISSION))
        bench.error(title + ": port " + std::to_string(from) + " DROP_ADMISSION " + std::to_string(observed) +
                    ", expected " + std::to_string(bench.model.counter(from, DROP_ADMISSION)));
    }

    set_tx_enable(bench, port, true);
    bench.drain(DRAIN_LIMIT * 2);
    size_t sent = 0;
    for (size_t k = delivered_before; k < bench.deliveries.size(); k++) sent += bench.deliveries[k].expected.port == port;
    printf("%s: %zu of %d frames admitted and sent, %llu counted in DROP_ADMISSION (model %u and %llu)\n",
           title.c_str(), sent, FILL_FRAMES, static_cast<unsigned long long>(refused), model_admitted,
           static_cast<unsigned long long>(model_refused));
    if (sent != DESCRIPTORS_PER_PORT)
      bench.error(title + ": " + std::to_string(sent) + " frames sent after the port was enabled, expected " +
                  std::to_string(DESCRIPTORS_PER_PORT));
    if (buffer.queued_copies(port) != 0) bench.error(title + ": the model still holds copies after the drain");
  }
  bench.finish(DRAIN_LIMIT);
  bench.model.buffer = nullptr;
}

}  // namespace

const std::vector<TopTest> &top_egress_rule_tests() {
  static const std::vector<TopTest> tests = {
      {"link_fault_discard", test_link_fault_discard, 200000},
      {"guard_band_permit", test_guard_band_permit, 300000},
      {"guard_band_preempt", test_guard_band_preempt, 300000},
      {"desc_count", test_desc_count, 400000},
  };
  return tests;
}

}  // namespace nt
