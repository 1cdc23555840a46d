#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "top_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr int LINE_EXTRA_BYTES = 24;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int64_t US = 1000;
constexpr int64_t SECOND = 1000000000;

uint64_t next_payload_id = 0xB000000;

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
      bench.send(from, line_frame(unicast(from, to, stored + FCS_BYTES, next_payload_id)));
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
    bench.send(from, line_frame(unicast(from, port, 128, next_payload_id)));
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
    bench.send(from, line_frame(unicast(from, port, 200 + FCS_BYTES, next_payload_id)));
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

constexpr uint64_t NEVER = ~0ull;

// the cycles of a window in which the head's class can be picked
struct WindowPicks {
  uint64_t opening = 0;
  uint64_t close = 0;
  // first cycle eligible by either reading of the preemptable MAC's hold, and by both
  uint64_t first_possible = NEVER;
  uint64_t first_certain = NEVER;
  // latest start on the line of a head picked from the first possible cycle to the first certain one
  uint64_t latest_start = 0;
  LineHold hold = LineHold::IDLE;
};

struct GatedTrial {
  int traffic_class = 0;
  int length = 0;
  uint64_t head = 0;
  uint64_t behind = 0;
  uint64_t load = 0;
  std::vector<uint64_t> openings;
  std::vector<WindowPicks> windows;
};

// frames of the preemptable MAC as the port's line shows them; a frame still open counts up to now
std::vector<LineSpan> line_spans(const Bench &bench, int port) {
  std::vector<LineSpan> spans;
  bool open = false;
  uint64_t first = 0;
  for (const MmFragment &fragment : bench.mm_receivers[port].log) {
    if (fragment.kind == 'E') continue;
    if (fragment.kind != 'C' || !open) first = fragment.start_cycle;
    open = !fragment.final && (fragment.kind == 'S' || fragment.kind == 'C');
    if (!open) spans.push_back({first, fragment.end_cycle});
  }
  if (open) spans.push_back({first, bench.cycle});
  return spans;
}

// Every cycle of each window is tested as a pick, with the rule of the preemptable MAC's hold where the line shows
// it. The line places each end of the hold only to within two cycles either side (EgressModel::preemptable_hold),
// so in those cycles either rule is accepted, and in no others.
void decide(Bench &bench, int port, GatedTrial &trial) {
  bench.egress.preemptable_line[port] = line_spans(bench, port);
  uint64_t wait = static_cast<uint64_t>(bench.egress.preemption_wait_cycles(port));
  trial.windows.clear();
  for (uint64_t opening : trial.openings) {
    WindowPicks picks;
    picks.opening = opening;
    picks.close = next_open(bench, port, trial.traffic_class, opening, false);
    for (uint64_t cycle = opening; cycle < picks.close && picks.first_certain == NEVER; cycle++) {
      LineHold hold = bench.egress.preemptable_hold(port, cycle);
      bool free_rule = bench.egress.eligible(port, trial.traffic_class, trial.length, cycle, false);
      bool held_rule = bench.egress.eligible(port, trial.traffic_class, trial.length, cycle, true);
      bool may = hold == LineHold::IDLE ? free_rule : hold == LineHold::HELD ? held_rule : free_rule || held_rule;
      bool must = hold == LineHold::IDLE ? free_rule : hold == LineHold::HELD ? held_rule : free_rule && held_rule;
      if (!may) continue;
      if (picks.first_possible == NEVER) {
        picks.first_possible = cycle;
        picks.hold = hold;
      }
      picks.latest_start = std::max(picks.latest_start, cycle + OPEN_TO_START + (hold == LineHold::IDLE ? 0 : wait));
      if (must) picks.first_certain = cycle;
    }
    trial.windows.push_back(picks);
  }
}

// up to `count` openings of the trial's class from `from`, each run past its window, until the head and the frame
// behind it have been sent
void run_openings(Bench &bench, int port, GatedTrial &trial, uint64_t from, int count) {
  uint64_t at = from;
  auto sent = [&]() { return bench.delivery(trial.head) && (!trial.behind || bench.delivery(trial.behind)); };
  for (int k = 0; k < count && !sent(); k++) {
    at = next_open(bench, port, trial.traffic_class, at, true);
    trial.openings.push_back(at);
    uint64_t last = at + (WINDOW_NS + CLOSED_NS / 2) * 100 / 256;
    while (bench.cycle < last) bench.tick();
    at++;
  }
  decide(bench, port, trial);
}

// the head frame of `head_class` and, after it, a 60-byte frame of `behind_class` are enqueued while their gates
// are closed
GatedTrial gated_trial(Bench &bench, int port, int head_class, int behind_class, int length, bool with_behind) {
  GatedTrial trial;
  trial.traffic_class = head_class;
  trial.length = length;
  uint64_t close = next_open(bench, port, head_class, bench.cycle, false);
  while (bench.cycle < close) bench.tick();
  trial.head = bench.send(0, line_frame(priority_frame(0, port, length + FCS_BYTES, head_class, next_payload_id)));
  if (with_behind) {
    bench.run(static_cast<uint64_t>(line_cycles(length)));
    trial.behind = bench.send(1, line_frame(priority_frame(1, port, 60 + FCS_BYTES, behind_class, next_payload_id)));
  }
  run_openings(bench, port, trial, bench.cycle, OPENINGS);
  return trial;
}

std::string relative(uint64_t cycle, uint64_t opening) {
  if (cycle == NEVER) return "none";
  int64_t offset = static_cast<int64_t>(cycle) - static_cast<int64_t>(opening);
  return (offset >= 0 ? "+" : "") + std::to_string(offset);
}

std::string hold_name(LineHold hold) {
  return hold == LineHold::IDLE ? "line free" : hold == LineHold::HELD ? "preemptable MAC holds" : "edge of the hold";
}

std::string window_text(const WindowPicks &picks) {
  if (picks.first_possible == NEVER) return "eligible at no cycle of the window";
  return "eligible from cycle " + relative(picks.first_possible, picks.opening) + " (" + hold_name(picks.hold) +
         (picks.first_certain != picks.first_possible ? ", surely from " + relative(picks.first_certain, picks.opening)
                                                      : std::string()) +
         "), start by " + relative(picks.latest_start, picks.opening);
}

// The head starts in the first window in which it is surely eligible, or in an earlier one in which it may be, and
// within the wait its pick allows. A head eligible in no window stays queued while the gates run.
void check_trial(Bench &bench, const GatedTrial &trial, const std::string &title) {
  const Delivery *head = bench.delivery(trial.head);
  const Delivery *behind = trial.behind ? bench.delivery(trial.behind) : nullptr;
  uint64_t first = trial.openings.front();
  if (head && head->expected.enqueue_cycle >= first)
    bench.error(title + ": the head frame was enqueued at cycle " + std::to_string(head->expected.enqueue_cycle) +
                ", not before the opening at " + std::to_string(first));

  int started = -1;
  int certain = -1;
  for (size_t k = 0; k < trial.windows.size(); k++) {
    if (head && head->start_cycle >= trial.windows[k].opening) started = static_cast<int>(k);
    if (certain < 0 && trial.windows[k].first_certain != NEVER) certain = static_cast<int>(k);
  }
  if (head && started < 0) {
    bench.error(title + ": the head frame started at cycle " + std::to_string(head->start_cycle) +
                ", before the opening at " + std::to_string(first));
  } else if (head) {
    const WindowPicks &picks = trial.windows[static_cast<size_t>(started)];
    std::string observed = "started at opening " + std::to_string(started) + " " +
                           relative(head->start_cycle, picks.opening) + " (cycle " +
                           std::to_string(head->start_cycle) + ")";
    if (certain >= 0 && certain < started) {
      const WindowPicks &expected = trial.windows[static_cast<size_t>(certain)];
      bench.error(title + ": at opening " + std::to_string(certain) + " (cycle " + std::to_string(expected.opening) +
                  ") " + window_text(expected) + ", but " + observed);
    } else if (picks.first_possible == NEVER || head->start_cycle < picks.first_possible + OPEN_TO_START ||
               head->start_cycle > picks.latest_start) {
      bench.error(title + ": at opening " + std::to_string(started) + " (cycle " + std::to_string(picks.opening) +
                  ") " + window_text(picks) + ", but " + observed);
    }
  } else if (certain >= 0) {
    const WindowPicks &expected = trial.windows[static_cast<size_t>(certain)];
    bench.error(title + ": at opening " + std::to_string(certain) + " (cycle " + std::to_string(expected.opening) +
                ") " + window_text(expected) + ", but started in none of " + std::to_string(trial.openings.size()) +
                " openings");
  }

  // the frame behind follows an eligible head, or starts at the opening when the head is not picked
  if (!trial.behind) return;
  const WindowPicks &opening = trial.windows.front();
  if (opening.first_certain != NEVER) {
    if (!behind || (head && behind->start_cycle < head->start_cycle))
      bench.error(title + ": the 60-byte frame " +
                  (behind ? "started ahead of the eligible head frame" : std::string("was not sent")));
  } else if (opening.first_possible == NEVER &&
             (!behind || behind->start_cycle < first || behind->start_cycle > first + OPEN_TO_START)) {
    bench.error(title + ": the 60-byte frame behind the head starts " +
                (behind ? "at cycle " + std::to_string(behind->start_cycle) : std::string("in no window")) +
                ", expected by the opening + " + std::to_string(OPEN_TO_START) + " (" +
                std::to_string(first + OPEN_TO_START) + ")");
  }
}

void guard_band_permit(Bench &bench) {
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
  install(bench, port, {entry(1u << head_class | 1u << behind_class, WINDOW_NS), entry(0x00, CLOSED_NS)});
  int eligible = 0, refused = 0;
  for (int length : {850, 852, 853, 854, 856, 858, 862, 863, 866, 869, 875, 880, 891, 900, 908, 909, 920}) {
    std::string title = "class 5 head of " + std::to_string(length) + " bytes";
    GatedTrial trial = gated_trial(bench, port, head_class, behind_class, length, true);
    bool at_opening = trial.windows.front().first_certain == trial.openings.front();
    printf("%s: %s, %s\n", title.c_str(), window_text(trial.windows.front()).c_str(),
           guard_figures(bench, port, head_class, length, trial.openings.front()).c_str());
    check_trial(bench, trial, title);
    (at_opening ? eligible : refused)++;
    if (!bench.delivery(trial.head)) release_head(bench, port, trial.head);
    bench.settle(DRAIN_LIMIT);
  }
  printf("one MAC: %d sizes eligible, %d not\n", eligible, refused);
  if (!eligible || !refused) bench.error("one MAC: the sizes do not straddle the boundary of the window");

  int violations = check_starts(bench, port, first);
  printf("guard band: %zu frames checked against their permit, %d violations\n", bench.deliveries.size() - first,
         violations);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// express head under preemptable load

constexpr int EXPRESS_CLASS = 7;
constexpr int PREEMPTABLE_CLASS = 1;
constexpr uint8_t PREEMPTABLE_GATES = 0x0F;
constexpr int LOAD_LENGTH = 1000;
constexpr int LOAD_OPENINGS = 2;
constexpr int64_t HELD_PICK_NS = 23;

void set_add_frag_size(Bench &bench, int port, int add_frag_size) {
  bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::VERIFY_DISABLE |
                                               static_cast<uint32_t>(add_frag_size) << mm::ADD_FRAG_SHIFT);
  bench.run(8);
}

// an express frame cut into no preemptable frame goes back: every cut must be followed by an express frame
int returned_express(Bench &bench, int port) {
  const std::vector<MmFragment> &log = bench.mm_receivers[port].log;
  int returns = 0;
  for (size_t k = 0; k + 1 < log.size(); k++) {
    bool cut = (log[k].kind == 'S' || log[k].kind == 'C') && !log[k].final;
    if (!cut || log[k + 1].kind == 'E') continue;
    if (returns++ < 5)
      bench.error("port " + std::to_string(port) + ": preemptable frame cut at cycle " +
                  std::to_string(log[k].end_cycle) + " with no express frame after the cut, so an express frame "
                  "offered there went back");
  }
  return returns;
}

// mPackets of the preemptable frame that started on the line at `start`
std::vector<MmFragment> load_fragments(const Bench &bench, int port, uint64_t start) {
  std::vector<MmFragment> fragments;
  for (const MmFragment &fragment : bench.mm_receivers[port].log) {
    if (fragment.kind == 'S' && fragment.start_cycle == start) fragments.push_back(fragment);
    else if (fragment.kind == 'C' && !fragments.empty() && !fragments.back().final) fragments.push_back(fragment);
  }
  return fragments;
}

// cycles from the send of a preemptable frame of LOAD_LENGTH bytes to its start on the idle line
uint64_t load_latency(Bench &bench, int port) {
  uint64_t sent = bench.cycle;
  uint64_t id = bench.send(1, line_frame(
      priority_frame(1, port, LOAD_LENGTH + FCS_BYTES, PREEMPTABLE_CLASS, next_payload_id)));
  bench.settle(DRAIN_LIMIT);
  const Delivery *delivery = bench.delivery(id);
  if (!delivery) bench.fatal("the preemptable calibration frame was not sent");
  return delivery->start_cycle - sent;
}

// the express head waits in its closed gate while a preemptable frame is sent so that it starts on the line
// `offset` cycles before the opening (after it, for a negative offset)
GatedTrial load_trial(Bench &bench, int port, int length, int offset, uint64_t latency) {
  GatedTrial trial;
  trial.traffic_class = EXPRESS_CLASS;
  trial.length = length;
  uint64_t close = next_open(bench, port, EXPRESS_CLASS, bench.cycle, false);
  while (bench.cycle < close) bench.tick();
  uint64_t opening = next_open(bench, port, EXPRESS_CLASS, close, true);
  trial.head = bench.send(0, line_frame(priority_frame(0, port, length + FCS_BYTES, EXPRESS_CLASS, next_payload_id)));
  uint64_t send_at = opening - static_cast<uint64_t>(offset) - latency;
  if (send_at < bench.cycle) bench.fatal("offset " + std::to_string(offset) + " does not fit the closed interval");
  while (bench.cycle < send_at) bench.tick();
  trial.load = bench.send(1, line_frame(
      priority_frame(1, port, LOAD_LENGTH + FCS_BYTES, PREEMPTABLE_CLASS, next_payload_id)));
  run_openings(bench, port, trial, close, LOAD_OPENINGS);
  return trial;
}

// the cases each ADD_FRAG_SIZE must make
struct LoadFigures {
  int sent_held = 0;
  int refused_held = 0;
  int smallest_first = 0;
  int shortest_last = 0;
  int waited_for_end = 0;
  int worst_wait = 0;
};

void load_sweep(Bench &bench, int port, int add_frag_size, uint64_t latency) {
  set_add_frag_size(bench, port, add_frag_size);
  int64_t wait_ns = bench.egress.preemption_wait_ns(port);

  // a head picked under the hold is sent in the window when D(L) + 23 + P <= W, up to `boundary` bytes
  int boundary = 0;
  while (guard_duration(boundary + 1, gate::SELECT_BYTES) + HELD_PICK_NS + wait_ns <= static_cast<int64_t>(WINDOW_NS))
    boundary++;
  int smallest = min_fragment_bytes(add_frag_size) + MCRC_BYTES;
  int line = line_cycles(LOAD_LENGTH);

  // A head picked under the hold is offered 8 cycles after the opening at the earliest, and the load's MAC sends
  // frame bytes 8k to 8k + 7 in cycle k - 3 of the load's line, so its last boundary that leaves 60 bytes is still
  // ahead of a head whose opening comes `last_cut` cycles after the load's start.
  int last_cut = (LOAD_LENGTH - MIN_FINAL_FRAGMENT + MCRC_BYTES) / 8 - 12;
  std::vector<int> offsets = {-30, -12, -10, -8, -6, 60};
  for (int step : {-3, -2, -1, 0, 1, 2, 3, 8}) offsets.push_back(last_cut + step);
  offsets.push_back(line - 8);
  offsets.push_back(line + 4);
  const std::vector<int> held_offsets = {-8, 60, last_cut};
  const std::vector<int> refused_offsets = {-30, -10, -6, 60, last_cut, line - 8, line + 4};

  // The cycle after the opening shows 2 to 5 ns past the open instant, so a head at the boundary is always eligible
  // under the hold, one 16 bytes over never, and one 6 bytes over as the model finds.
  LoadFigures figures;
  for (int length : {boundary, boundary + 6, boundary + 16}) {
    const std::vector<int> &trial_offsets =
        length == boundary ? offsets : length < boundary + 16 ? held_offsets : refused_offsets;
    for (int offset : trial_offsets) {
      std::string title = "ADD_FRAG_SIZE " + std::to_string(add_frag_size) + ", express head of " +
                          std::to_string(length) + " bytes, load starting " + std::to_string(std::abs(offset)) +
                          (offset >= 0 ? " cycles before the opening" : " cycles after the opening");
      GatedTrial trial = load_trial(bench, port, length, offset, latency);
      const Delivery *head = bench.delivery(trial.head);
      const Delivery *load = bench.delivery(trial.load);
      const WindowPicks &picks = trial.windows.front();
      std::vector<MmFragment> fragments;
      if (load) fragments = load_fragments(bench, port, load->start_cycle);
      std::string pieces;
      for (const MmFragment &fragment : fragments)
        pieces += (pieces.empty() ? "" : ", ") + std::to_string(fragment.bytes);
      std::string load_text = load ? "started " + relative(load->start_cycle, picks.opening) : "not sent";
      std::string head_text = head ? "started " + relative(head->start_cycle, picks.opening) : "not sent";
      printf("%s: load %s in mPackets of %s bytes; %s; head %s\n", title.c_str(), load_text.c_str(), pieces.c_str(),
             window_text(picks).c_str(), head_text.c_str());
      check_trial(bench, trial, title);
      bool held = picks.first_possible != NEVER && picks.hold == LineHold::HELD;
      bool in_first = head && (trial.openings.size() == 1 || head->start_cycle < trial.openings[1]);
      if (held && in_first) {
        figures.sent_held++;
        int waited = static_cast<int>(head->start_cycle - picks.first_possible) - OPEN_TO_START;
        figures.worst_wait = std::max(figures.worst_wait, waited);
        if (fragments.size() == 1 && load && head->start_cycle > load->end_cycle) figures.waited_for_end++;
      }
      if (!in_first && picks.first_possible == NEVER && bench.egress.preemptable_hold(port, picks.opening + 1) ==
                                                            LineHold::HELD)
        figures.refused_held++;
      if (fragments.size() > 1 && static_cast<int>(fragments.front().bytes) == smallest) figures.smallest_first++;
      if (fragments.size() > 1 && fragments.back().bytes < static_cast<size_t>(MIN_FINAL_FRAGMENT + 8))
        figures.shortest_last++;
      if (!head) release_head(bench, port, trial.head);
      bench.settle(DRAIN_LIMIT);
    }
  }
  printf("ADD_FRAG_SIZE %d: P %lld ns, boundary %d bytes; %d heads sent while the preemptable MAC held the line, "
         "worst wait %d cycles (table %d); %d refused while it held; %d loads cut at their smallest first fragment, "
         "%d at their last boundary; %d heads waited for a load too short to cut\n",
         add_frag_size, static_cast<long long>(wait_ns), boundary, figures.sent_held, figures.worst_wait,
         bench.egress.preemption_wait_cycles(port), figures.refused_held, figures.smallest_first,
         figures.shortest_last, figures.waited_for_end);
  std::string prefix = "ADD_FRAG_SIZE " + std::to_string(add_frag_size) + ": ";
  if (!figures.sent_held) bench.error(prefix + "no head was sent while the preemptable MAC held the line");
  if (!figures.refused_held) bench.error(prefix + "no head was refused while the preemptable MAC held the line");
  if (!figures.smallest_first) bench.error(prefix + "no load was cut at its smallest first fragment");
  if (!figures.shortest_last) bench.error(prefix + "no load was cut at its last boundary");
  if (!figures.waited_for_end) bench.error(prefix + "no head waited for a load past its last boundary");
}

void guard_band_preempt(Bench &bench) {
  start(bench);
  const int port = GATE_PORT;
  bench.strict_priority[port] = false;
  size_t first = bench.deliveries.size();
  uint16_t ports = static_cast<uint16_t>((1u << NUM_PORTS) - 1);
  bench.write_vlan(1, ports, static_cast<uint16_t>(ports & ~(1u << port)));
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), PREEMPTABLE_GATES);
  set_add_frag_size(bench, port, 0);
  install(bench, port,
          {entry(static_cast<uint8_t>(1u << EXPRESS_CLASS | PREEMPTABLE_GATES), WINDOW_NS),
           entry(PREEMPTABLE_GATES, CLOSED_NS)});

  // class 7 express in its window while class 1 preemptable frames of 1,000 to 1,500 bytes hold the line
  std::uniform_int_distribution<int> load_length(1000, 1500);
  std::uniform_int_distribution<int> skew(0, 150);
  for (int round = 0; round < 4; round++) {
    std::string title = "class 7 express head of 848 bytes under preemptable load, round " + std::to_string(round);
    for (int k = 0; k < 7; k++)
      for (int from : {1, 2})
        bench.send(from, line_frame(
            priority_frame(from, port, load_length(bench.random) + FCS_BYTES, PREEMPTABLE_CLASS, next_payload_id)));
    bench.run(static_cast<uint64_t>(skew(bench.random)));
    GatedTrial trial = gated_trial(bench, port, EXPRESS_CLASS, 0, 848, false);
    printf("%s: %s, %s\n", title.c_str(), window_text(trial.windows.front()).c_str(),
           guard_figures(bench, port, EXPRESS_CLASS, 848, trial.openings.front()).c_str());
    check_trial(bench, trial, title);
    if (!bench.delivery(trial.head)) release_head(bench, port, trial.head);
    bench.settle(DRAIN_LIMIT);
  }

  // heads across the boundary of the wait, the load placed at every part of the express pick's path
  uint64_t latency = load_latency(bench, port);
  printf("preemptable frame of %d bytes: %llu cycles from its send to its start on the idle line\n", LOAD_LENGTH,
         static_cast<unsigned long long>(latency));
  for (int add_frag_size : {0, 3}) load_sweep(bench, port, add_frag_size, latency);

  int returns = returned_express(bench, port);
  int violations = check_starts(bench, port, first);
  printf("guard band: %zu frames checked against their permit, %d violations; %d express frames went back\n",
         bench.deliveries.size() - first, violations, returns);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

void test_guard_band_permit(Bench &bench) { guard_band_permit(bench); }

void test_guard_band_preempt(Bench &bench) { guard_band_preempt(bench); }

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
      bench.send(from, line_frame(unicast(from, port, length(bench.random) + FCS_BYTES, next_payload_id)));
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
