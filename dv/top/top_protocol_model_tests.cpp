#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_builder.h"
#include "stream_frames.h"
#include "top_frames.h"
#include "top_recovery.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int EXPRESS_PCP = 6;
constexpr int PREEMPTABLE_PCP = 1;
constexpr uint8_t PREEMPTABLE_CLASSES = 0x0F;
constexpr int PREEMPTION_DELAY_BOUND = 20;
constexpr int IDLE_PORT_START = 12;

uint64_t next_payload_id = 0x7000000;

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  for (int port = 0; port < NUM_PORTS; port++) bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
}

// terminate cycle of a frame sent on `port` now
uint64_t predicted_end(Bench &bench, int port, const GmiiFrame &frame) {
  GmiiDriver copy = bench.drivers[port];
  copy.on_end = nullptr;
  copy.on_start = nullptr;
  copy.send(frame);
  return bench.cycle + (copy.queued_chars() - 1) / LANES;
}

// a frame whose terminate falls in `end_cycle`; 0 when that cycle can no longer be met
uint64_t send_ending_at(Bench &bench, int port, GmiiFrame frame, uint64_t end_cycle, bool raw = false) {
  frame.gap = MIN_RX_GAP;
  frame.gap_mode = GapMode::MINIMUM;
  while (true) {
    uint64_t predicted = predicted_end(bench, port, frame);
    if (predicted == end_cycle) break;
    if (predicted > end_cycle) {
      bench.error("port " + std::to_string(port) + ": cannot end a frame in cycle " + std::to_string(end_cycle));
      return 0;
    }
    bench.tick();
  }
  return raw ? bench.send_raw(port, frame) : bench.send(port, frame);
}

uint32_t mm_status(Bench &bench, int port) {
  return bench.read(reg::mm(port, reg::MM_STATUS));
}

const char *status_name(uint32_t status) {
  static const char *const names[] = {"DISABLED", "INITIAL", "VERIFYING", "SUCCEEDED", "FAILED"};
  uint32_t value = status & 7;
  return value <= 4 ? names[value] : "undefined";
}

void expect_status(Bench &bench, int port, int verify_status, bool active, const std::string &what) {
  uint32_t status = mm_status(bench, port);
  printf("%s: port %d MM_STATUS %s%s\n", what.c_str(), port, status_name(status),
         status & mm::STATUS_ACTIVE ? ", PREEMPT_ACTIVE" : "");
  if (static_cast<int>(status & 7) != verify_status || static_cast<bool>(status & mm::STATUS_ACTIVE) != active)
    bench.error(what + ": port " + std::to_string(port) + " MM_STATUS " + std::to_string(status) + ", expected " +
                status_name(static_cast<uint32_t>(verify_status)) + (active ? " and active" : " and not active"));
}

std::vector<const MmFragment *> logged(const Bench &bench, int port, char kind) {
  std::vector<const MmFragment *> found;
  for (const MmFragment &fragment : bench.mm_receivers[port].log)
    if (fragment.kind == kind) found.push_back(&fragment);
  return found;
}

uint64_t count_logged(const Bench &bench, int port, char kind) {
  return logged(bench, port, kind).size();
}

// respond after a verify timeout and after the last attempt

constexpr uint32_t VERIFY_UNITS = 2;
constexpr uint64_t UNIT_CYCLES = mm::FAST_TIMER_CYCLES;
// the timer ends between these two counts of cycles after the verify's start character
constexpr uint64_t TIMER_EARLIEST = VERIFY_UNITS * UNIT_CYCLES;
constexpr uint64_t TIMER_LATEST = (VERIFY_UNITS + 1) * UNIT_CYCLES;

void start_verify(Bench &bench, int port) {
  bench.decode_mm(port, true);
  bench.write(reg::mm(port, reg::MM_VERIFY_TIME), VERIFY_UNITS);
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), PREEMPTABLE_CLASSES);
  bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::FAST_TIMER);
}

struct PlannedRespond {
  int port = 0;
  uint64_t end_cycle = 0;
  bool planned = false;
  bool sent = false;
};

// sends every planned respond so that its terminate falls in its cycle; the line must be idle by then
void send_planned(Bench &bench, std::vector<PlannedRespond> &plan) {
  for (PlannedRespond &respond : plan) {
    if (!respond.planned || respond.sent) continue;
    GmiiFrame frame = mm_verify_packet(true);
    frame.gap = MIN_RX_GAP;
    frame.gap_mode = GapMode::MINIMUM;
    uint64_t predicted = predicted_end(bench, respond.port, frame);
    if (predicted == respond.end_cycle) {
      bench.send_raw(respond.port, frame);
      respond.sent = true;
    } else if (predicted > respond.end_cycle) {
      bench.error("port " + std::to_string(respond.port) + ": respond planned to end in cycle " +
                  std::to_string(respond.end_cycle) + " cannot be placed");
      respond.sent = true;
    }
  }
}

// the line carries back-to-back mPackets from before `from` to after `to`, so a queued verify had no free point
bool line_busy(const Bench &bench, int port, uint64_t from, uint64_t to) {
  uint64_t covered = 0;
  bool started = false;
  for (const MmFragment &fragment : bench.mm_receivers[port].log) {
    if (fragment.end_cycle < from) continue;
    if (!started) {
      if (fragment.start_cycle > from) return false;
      started = true;
    } else if (fragment.start_cycle > covered + 3) {
      return false;
    }
    covered = fragment.end_cycle;
    if (covered >= to) return true;
  }
  return false;
}

struct WholeFrameTrial {
  int offset = 0;
  uint64_t preemptable_id = 0;
  uint64_t express_id = 0;
};

// a preemptable frame from one port and an express frame from another whose terminate follows it by `offset`
// cycles on the receive lines, so the express frame is enqueued about `offset - 12` cycles after the
// preemptable frame's start character
std::vector<WholeFrameTrial> express_behind_preemptable(Bench &bench, int port, int preemptable_from, int express_from,
                                                         int length) {
  std::vector<WholeFrameTrial> trials;
  for (int offset = 8; offset <= length / 8 + 24; offset += 12) {
    WholeFrameTrial trial;
    trial.offset = offset;
    uint64_t end = bench.cycle + static_cast<uint64_t>(length / 8 + 20);
    trial.preemptable_id = send_ending_at(
        bench, preemptable_from,
        line_frame(priority_frame(preemptable_from, port, length, PREEMPTABLE_PCP, next_payload_id)), end);
    trial.express_id = send_ending_at(bench, express_from,
                                      line_frame(priority_frame(express_from, port, 64, EXPRESS_PCP, next_payload_id)),
                                      end + static_cast<uint64_t>(offset));
    bench.settle(DRAIN_LIMIT);
    trials.push_back(trial);
  }
  return trials;
}

void test_mm_verify_window(Bench &bench) {
  start(bench);
  const int held_by_express = 0;
  const int held_late = 1;
  const int held_by_disable = 2;
  const int last_attempt = 3;
  const int after_failure = 5;
  const int sources[2][2] = {{4, 5}, {6, 7}};
  const uint64_t respond_after[2] = {16, 512};
  const int burst_frames[2] = {4, 5};
  const int burst_length = 2000;

  // the retry of one port is held by TX_ENABLE clear, set right after its first verify
  start_verify(bench, held_by_disable);
  while (count_logged(bench, held_by_disable, 'V') == 0) {
    bench.tick();
    if (bench.cycle > 20000) bench.fatal("no verify mPacket from port " + std::to_string(held_by_disable));
  }
  bench.write(reg::port(held_by_disable, reg::PORT_CTRL),
              bench.model.port_config(held_by_disable).ctrl & ~ctrl::TX_ENABLE);
  for (int port : {held_by_express, held_late, last_attempt, after_failure}) start_verify(bench, port);

  std::vector<PlannedRespond> plan(5);
  plan[0].port = held_by_express;
  plan[1].port = held_late;
  plan[2].port = held_by_disable;
  plan[3].port = last_attempt;
  plan[4].port = after_failure;
  bool bursts_sent[2] = {false, false};
  bool disabled_read = false;
  uint64_t limit = bench.cycle + 40000;
  while (true) {
    for (int k = 0; k < 2; k++) {
      int port = k == 0 ? held_by_express : held_late;
      auto verifies = logged(bench, port, 'V');
      if (verifies.empty()) continue;
      uint64_t first = verifies[0]->start_cycle;
      // the express frames reach the line about 290 cycles after they start on the receive lines
      if (!bursts_sent[k] && bench.cycle >= first + TIMER_EARLIEST - 360) {
        for (int frame = 0; frame < burst_frames[k]; frame++)
          for (int from : sources[k])
            bench.send(from, line_frame(priority_frame(from, port, burst_length, EXPRESS_PCP, next_payload_id)));
        bursts_sent[k] = true;
      }
      if (!plan[k].planned) {
        plan[k].end_cycle = first + TIMER_LATEST + respond_after[k];
        plan[k].planned = true;
      }
    }
    {
      auto verifies = logged(bench, held_by_disable, 'V');
      uint64_t first = verifies[0]->start_cycle;
      if (!plan[2].planned) {
        plan[2].end_cycle = first + TIMER_LATEST + 1500;
        plan[2].planned = true;
      }
      // the retry waits for TX_ENABLE, so the status stays VERIFYING
      if (!disabled_read && plan[0].sent && plan[1].sent && bench.cycle >= first + TIMER_LATEST + 1000) {
        expect_status(bench, held_by_disable, mm::VERIFYING, false, "retry held by TX_ENABLE, before the respond");
        disabled_read = true;
      }
    }
    {
      auto verifies = logged(bench, last_attempt, 'V');
      if (verifies.size() >= static_cast<size_t>(mm::VERIFY_LIMIT) && !plan[3].planned) {
        plan[3].end_cycle = verifies[mm::VERIFY_LIMIT - 1]->start_cycle + TIMER_EARLIEST - 32;
        plan[3].planned = true;
      }
    }
    {
      auto verifies = logged(bench, after_failure, 'V');
      if (verifies.size() >= static_cast<size_t>(mm::VERIFY_LIMIT) && !plan[4].planned) {
        plan[4].end_cycle = verifies[mm::VERIFY_LIMIT - 1]->start_cycle + TIMER_LATEST + 16;
        plan[4].planned = true;
      }
    }
    send_planned(bench, plan);
    bool all_sent = true;
    for (const PlannedRespond &respond : plan) all_sent &= respond.sent;
    if (all_sent) break;
    bench.tick();
    if (bench.cycle > limit) bench.fatal("the planned responds were not all sent by cycle " + std::to_string(limit));
  }
  bench.settle(DRAIN_LIMIT);
  bench.run(400);

  // respond after the first timer ended, with the retry held back by express frames
  for (int k = 0; k < 2; k++) {
    int port = k == 0 ? held_by_express : held_late;
    auto verifies = logged(bench, port, 'V');
    uint64_t first = verifies[0]->start_cycle;
    uint64_t respond_end = plan[k].end_cycle;
    printf("port %d: verify at %llu, express frames from %d and %d, respond ending at %llu (%llu cycles after the "
           "latest timer end), %zu verify mPackets in all\n",
           port, static_cast<unsigned long long>(first), sources[k][0], sources[k][1],
           static_cast<unsigned long long>(respond_end), static_cast<unsigned long long>(respond_after[k]),
           verifies.size());
    if (!line_busy(bench, port, first + TIMER_EARLIEST, respond_end + 64))
      bench.error("port " + std::to_string(port) + ": the line had a free point between the earliest timer end and "
                  "64 cycles after the respond, so the retry was not held back");
    for (size_t n = 1; n < verifies.size(); n++)
      if (verifies[n]->start_cycle <= respond_end)
        bench.error("port " + std::to_string(port) + ": verify retry at " + std::to_string(verifies[n]->start_cycle) +
                    " ahead of the respond");
    expect_status(bench, port, mm::SUCCEEDED, true, "respond after the verify timer, retry held by express frames");
  }

  // respond after the first timer ended, with the retry held back by TX_ENABLE
  {
    auto verifies = logged(bench, held_by_disable, 'V');
    printf("port %d: verify at %llu, TX_ENABLE cleared, respond ending at %llu (1500 cycles after the latest timer "
           "end)\n",
           held_by_disable, static_cast<unsigned long long>(verifies[0]->start_cycle),
           static_cast<unsigned long long>(plan[2].end_cycle));
    if (verifies.size() != 1)
      bench.error("port " + std::to_string(held_by_disable) + " sent " + std::to_string(verifies.size()) +
                  " verify mPackets with TX_ENABLE clear, expected 1");
    expect_status(bench, held_by_disable, mm::SUCCEEDED, true, "respond after the verify timer, retry held by TX_ENABLE");
    bench.write(reg::port(held_by_disable, reg::PORT_CTRL),
                bench.model.port_config(held_by_disable).ctrl | ctrl::TX_ENABLE);
    bench.run(400);
    printf("port %d: %llu verify mPackets after TX_ENABLE was set again\n", held_by_disable,
           static_cast<unsigned long long>(count_logged(bench, held_by_disable, 'V') - 1));
    expect_status(bench, held_by_disable, mm::SUCCEEDED, true, "TX_ENABLE set again");
  }

  // respond to the third verify, late in its timer
  {
    auto verifies = logged(bench, last_attempt, 'V');
    uint64_t third = verifies[mm::VERIFY_LIMIT - 1]->start_cycle;
    printf("port %d: verify mPackets at", last_attempt);
    for (const MmFragment *verify : verifies) printf(" %llu", static_cast<unsigned long long>(verify->start_cycle));
    printf(", respond ending at %llu (%llu cycles after the third)\n", static_cast<unsigned long long>(plan[3].end_cycle),
           static_cast<unsigned long long>(plan[3].end_cycle - third));
    if (verifies.size() != static_cast<size_t>(mm::VERIFY_LIMIT))
      bench.error("port " + std::to_string(last_attempt) + " sent " + std::to_string(verifies.size()) +
                  " verify mPackets, expected " + std::to_string(mm::VERIFY_LIMIT));
    expect_status(bench, last_attempt, mm::SUCCEEDED, true, "respond to the last verify attempt");
  }

  // respond after the third timer ended: verification stays failed
  {
    auto verifies = logged(bench, after_failure, 'V');
    uint64_t third = verifies[mm::VERIFY_LIMIT - 1]->start_cycle;
    printf("port %d: respond ending at %llu, %llu cycles after the third verify\n", after_failure,
           static_cast<unsigned long long>(plan[4].end_cycle), static_cast<unsigned long long>(plan[4].end_cycle - third));
    if (verifies.size() != static_cast<size_t>(mm::VERIFY_LIMIT))
      bench.error("port " + std::to_string(after_failure) + " sent " + std::to_string(verifies.size()) +
                  " verify mPackets, expected " + std::to_string(mm::VERIFY_LIMIT));
    expect_status(bench, after_failure, mm::FAILED, false, "respond after the last timer ended");
  }

  // every port whose verification succeeded cuts a preemptable frame for an express frame
  for (int port : {held_by_express, held_late, held_by_disable, last_attempt}) {
    uint64_t before = count_logged(bench, port, 'C');
    int from = port + 4;
    int express_from = (port + 5) % NUM_PORTS;
    uint64_t end = bench.cycle + 220;
    send_ending_at(bench, from, line_frame(priority_frame(from, port, 1500, PREEMPTABLE_PCP, next_payload_id)), end);
    send_ending_at(bench, express_from,
                   line_frame(priority_frame(express_from, port, 64, EXPRESS_PCP, next_payload_id)), end + 80);
    bench.settle(DRAIN_LIMIT);
    if (count_logged(bench, port, 'C') == before)
      bench.error("port " + std::to_string(port) + ": preemptable frame not cut after verification succeeded");
  }
  printf("verify mPackets in all after the cut frames:");
  for (int port : {held_by_express, held_late, held_by_disable, last_attempt})
    printf(" port %d %llu", port, static_cast<unsigned long long>(count_logged(bench, port, 'V')));
  printf("\n");
  bench.finish(DRAIN_LIMIT);
}

// express frames behind a preemptable frame, after a failed verification and after a successful one

void test_mm_failed_express(Bench &bench) {
  start(bench);
  const int failed = 0;
  const int succeeded = 1;
  bench.mm_receivers[succeeded].respond = true;
  for (int port : {failed, succeeded}) start_verify(bench, port);
  bench.run(mm::VERIFY_LIMIT * TIMER_LATEST + 200);
  expect_status(bench, failed, mm::FAILED, false, "partner never answers");
  expect_status(bench, succeeded, mm::SUCCEEDED, true, "partner answers");

  const int length = 1000;
  struct Sweep {
    int port;
    int preemptable_from;
    int express_from;
    std::vector<WholeFrameTrial> trials;
  };
  Sweep sweeps[2] = {{failed, 4, 5, {}}, {succeeded, 6, 7, {}}};
  for (Sweep &sweep : sweeps)
    sweep.trials = express_behind_preemptable(bench, sweep.port, sweep.preemptable_from, sweep.express_from, length);

  for (const Sweep &sweep : sweeps) {
    bool whole = sweep.port == failed;
    int inside = 0;
    int worst_wait = 0;
    printf("port %d (%s): %d-byte preemptable frame, 64-byte express frame\n", sweep.port,
           whole ? "verification failed" : "verification succeeded", length);
    printf("  offset  preemptable start..end  express enqueue  express start  wait  after end\n");
    for (const WholeFrameTrial &trial : sweep.trials) {
      const Delivery *preemptable = bench.delivery(trial.preemptable_id);
      const Delivery *express = bench.delivery(trial.express_id);
      if (!preemptable || !express) {
        bench.error("port " + std::to_string(sweep.port) + ": offset " + std::to_string(trial.offset) +
                    ": a frame of the trial did not arrive");
        continue;
      }
      uint64_t enqueue = express->expected.enqueue_cycle;
      int64_t wait = static_cast<int64_t>(express->start_cycle) - static_cast<int64_t>(enqueue);
      int64_t after_end = static_cast<int64_t>(express->start_cycle) - static_cast<int64_t>(preemptable->end_cycle);
      printf("  %6d  %10llu..%-10llu  %15llu  %13llu  %4lld  %9lld\n", trial.offset,
             static_cast<unsigned long long>(preemptable->start_cycle),
             static_cast<unsigned long long>(preemptable->end_cycle), static_cast<unsigned long long>(enqueue),
             static_cast<unsigned long long>(express->start_cycle), static_cast<long long>(wait),
             static_cast<long long>(after_end));
      // the preemptable MAC takes its sop beat 4 cycles before the start character
      bool waiting_on_frame = enqueue + mm::IDLE_LINE_START > preemptable->start_cycle &&
                              enqueue < preemptable->end_cycle;
      if (!waiting_on_frame) continue;
      inside++;
      worst_wait = std::max(worst_wait, static_cast<int>(wait));
      std::string where = "port " + std::to_string(sweep.port) + " offset " + std::to_string(trial.offset) + ": ";
      if (whole) {
        if (after_end < 1 || after_end > 3)
          bench.error(where + "express frame started " + std::to_string(after_end) +
                      " cycles after the preemptable frame's terminate, expected 1 to 3");
      } else if (wait > IDLE_PORT_START + PREEMPTION_DELAY_BOUND) {
        bench.error(where + "express frame waited " + std::to_string(wait) + " cycles, bound " +
                    std::to_string(IDLE_PORT_START + PREEMPTION_DELAY_BOUND));
      }
    }
    uint64_t starts = count_logged(bench, sweep.port, 'S');
    uint64_t continuations = count_logged(bench, sweep.port, 'C');
    printf("  %d express frames enqueued while the preemptable frame was on the line, longest wait %d cycles, %llu "
           "start and %llu continuation fragments\n",
           inside, worst_wait, static_cast<unsigned long long>(starts), static_cast<unsigned long long>(continuations));
    if (inside < 6)
      bench.error("port " + std::to_string(sweep.port) + ": only " + std::to_string(inside) +
                  " express frames were enqueued while the preemptable frame was on the line");
    if (whole && starts + continuations != 0)
      bench.error("port with verification failed sent an SMD-S or SMD-C");
    if (!whole && continuations == 0) bench.error("port with verification succeeded cut no frame");
  }
  bench.finish(DRAIN_LIMIT);
}

// every mPacket of a preemptable frame lost, and the last fragment of a frame lost

void check_merge_counters(Bench &bench, int port, const std::string &what) {
  const int counters[] = {RX_FRAMES, RX_FCS_ERR, MM_ASSEMBLY_ERR, MM_SMD_ERR, MM_ASSEMBLY_OK, MM_FRAG_RX};
  printf("%s:", what.c_str());
  for (int n : counters) {
    uint64_t observed = bench.read_counter(port, n);
    uint64_t expected = bench.model.counter(port, n);
    printf(" %s %llu", counter_names[n], static_cast<unsigned long long>(observed));
    if (observed != expected)
      bench.error(what + ": port " + std::to_string(port) + " " + counter_names[n] + " " + std::to_string(observed) +
                  ", expected " + std::to_string(expected));
  }
  printf("\n");
}

void test_mm_lost_frame(Bench &bench) {
  start(bench);
  const int port = 0;
  const int to = 1;
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), PREEMPTABLE_CLASSES);
  bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::VERIFY_DISABLE);
  int frame_count = 0;
  auto frame = [&](int length) { return priority_frame(port, to, length, PREEMPTABLE_PCP, next_payload_id); };
  auto express = [&]() { return line_frame(priority_frame(port, to, 64, EXPRESS_PCP, next_payload_id)); };
  auto whole_frame = [&](int length, const std::vector<size_t> &cuts) {
    std::vector<uint8_t> data = frame(length);
    std::map<size_t, std::vector<GmiiFrame>> between;
    if (!cuts.empty()) between[0].push_back(express());
    bench.send_preemptable(port, data, mm_fragments(data, cuts, frame_count++ & 3), between);
    bench.settle(DRAIN_LIMIT);
  };
  auto lose_last_fragment = [&]() {
    std::vector<uint8_t> data = frame(600);
    std::vector<MmPacket> packets = mm_fragments(data, {200, 400}, frame_count++ & 3);
    packets.pop_back();
    bench.send_preemptable(port, data, packets, {}, -1);
    bench.egress.receive_fault(port, MM_FRAG_RX);
    bench.settle(DRAIN_LIMIT);
  };
  auto before = [&]() {
    std::array<uint64_t, 4> values{};
    const int counters[] = {MM_ASSEMBLY_ERR, MM_SMD_ERR, MM_ASSEMBLY_OK, MM_FRAG_RX};
    for (int k = 0; k < 4; k++) values[static_cast<size_t>(k)] = bench.read_counter(port, counters[k]);
    return values;
  };

  whole_frame(600, {200, 400});
  check_merge_counters(bench, port, "frame count 0 received whole from three fragments");

  // a short frame lost whole: the next frame count is received with no counter
  std::array<uint64_t, 4> at_start = before();
  frame_count++;
  whole_frame(600, {200});
  check_merge_counters(bench, port, "frame count 1 (one mPacket) lost, frame count 2 received");

  // a cut frame lost whole while the express frame between its fragments arrives
  frame_count++;
  bench.send(port, express());
  bench.settle(DRAIN_LIMIT);
  whole_frame(400, {200});
  check_merge_counters(bench, port, "frame count 3 (two mPackets) lost, frame count 0 received");
  std::array<uint64_t, 4> after_losses = before();
  if (after_losses[0] != at_start[0] || after_losses[1] != at_start[1])
    bench.error("a frame lost whole moved MM_ASSEMBLY_ERR or MM_SMD_ERR");

  // the last fragment lost: the frame stays open through idle and an express frame, with no counter
  {
    lose_last_fragment();
    bench.run(2000);
    bench.send(port, express());
    bench.settle(DRAIN_LIMIT);
    bench.run(1000);
    check_merge_counters(bench, port, "last fragment of frame count 1 lost, 3,000 cycles later");
    whole_frame(300, {128});
    bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
    check_merge_counters(bench, port, "start fragment of frame count 2 after the open frame");
  }

  // the last fragment lost and the next frame's start fragment lost: its continuation drops the open frame
  {
    lose_last_fragment();
    bench.run(1000);
    check_merge_counters(bench, port, "last fragment of frame count 3 lost");
    std::vector<uint8_t> next = frame(600);
    std::vector<MmPacket> next_packets = mm_fragments(next, {200, 400}, frame_count++ & 3);
    next_packets.erase(next_packets.begin());
    bench.send_preemptable(port, next, next_packets, {}, -1);
    bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
    bench.egress.receive_fault(port, MM_SMD_ERR);
    bench.settle(DRAIN_LIMIT);
    check_merge_counters(bench, port, "frame count 0 without its start fragment");
    whole_frame(300, {128});
    check_merge_counters(bench, port, "frame count 1 received");
  }
  bench.finish(DRAIN_LIMIT);
}

// frames of one recovery function picked one to five cycles apart

struct RecoveryFrame {
  int number = 0;  // -1 for a tagless frame
  bool pass = false;
};

struct RecoveryGroup {
  int function = 0;
  uint64_t destination = 0;
  std::vector<RecoveryFrame> frames;
};

struct PlacedFrame {
  uint64_t id = 0;
  int function = 0;
  int distance = 0;
  RecoveryFrame frame;
};

constexpr int LISTENER = 0;
constexpr int SHORT_VECTOR = 0;
constexpr int LONG_VECTOR = 1;
constexpr int MATCH = 2;
constexpr int INDIVIDUAL = 3;
constexpr int SEQUENCE_BEHIND = 4;
constexpr int SHORT_HISTORY = 4;
constexpr int RECOVERY_FRAME_LENGTH = 100;

uint64_t recovery_destination(int stream) {
  return 0x02CC00000000ull + static_cast<uint64_t>(stream);
}

// the groups of one distance, numbered from `base`, each frame with the outcome the recovery rules give when it
// sees the decision of the frame before it
std::vector<RecoveryGroup> recovery_groups(int base) {
  std::vector<RecoveryGroup> groups;
  auto add = [&](int stream, std::vector<RecoveryFrame> frames) {
    RecoveryGroup group;
    group.function = stream;
    group.destination = recovery_destination(stream);
    group.frames = frames;
    groups.push_back(group);
  };
  for (int stream : {SHORT_VECTOR, LONG_VECTOR}) {
    int history = stream == SHORT_VECTOR ? SHORT_HISTORY : FRER_HISTORY;
    bool take_no_sequence = stream == LONG_VECTOR;
    // a duplicate of the first number after TakeAny, and of a number just passed
    add(stream, {{base, true}, {base, false}});
    add(stream, {{base + 1, true}, {base + 1, false}, {base + 1, false}});
    // a skip and the number skipped, then a duplicate of that number from the history
    add(stream, {{base + 3, true}, {base + 2, true}});
    add(stream, {{base + 2, false}, {base + 4, true}});
    // a step of history - 1 twice: the second is rogue unless the first moved RecovSeqNum
    int far = base + 4 + (history - 1);
    add(stream, {{far, true}, {far + history - 1, true}});
    // a tagless frame between a number and its duplicate changes nothing
    int last = far + history;
    add(stream, {{last, true}, {-1, take_no_sequence}, {last, false}});
  }
  add(MATCH, {{base, true}, {base, false}});
  // the number before the last passed: a duplicate only when the state is old
  add(MATCH, {{base + 1, true}, {base, true}});
  add(MATCH, {{base + 5, true}, {base + 5, false}, {base + 6, true}});
  // an individual vector function ahead of a match sequence function on one stream
  add(INDIVIDUAL, {{base, true}, {base, false}});
  add(INDIVIDUAL, {{base + 1, true}, {base + 2, true}, {base + 1, false}});
  return groups;
}

void test_frer_back_to_back(Bench &bench) {
  start(bench);
  std::array<uint32_t, 8> gate_open{};
  gate_open[0] = 0x2;
  bench.table(TABLE_GATE, OP_WRITE, 0, gate_open);
  std::array<uint32_t, 8> filter{};
  bench.table(TABLE_FILTER, OP_WRITE, 0, filter);
  const int senders[] = {1, 2, 3};
  for (int port : senders) bench.write(reg::ID_PORT_CFG + 4 * static_cast<uint32_t>(port), KEY_NULL);

  HandleRecord record;
  for (int stream : {SHORT_VECTOR, LONG_VECTOR, MATCH}) {
    record = HandleRecord();
    record.recovery_valid = true;
    record.recovery = static_cast<uint32_t>(stream);
    recovery_stream(bench, recovery_destination(stream), LISTENER, 40 + static_cast<uint32_t>(stream), record);
  }
  record = HandleRecord();
  record.individual_valid = true;
  record.individual = INDIVIDUAL;
  record.recovery_valid = true;
  record.recovery = SEQUENCE_BEHIND;
  recovery_stream(bench, recovery_destination(INDIVIDUAL), LISTENER, 40 + INDIVIDUAL, record);

  std::map<uint64_t, uint64_t> picks;
  bench.model.on_pick = [&](const RxFrame &frame, uint64_t cycle) { picks[frame.id] = cycle; };

  std::vector<PlacedFrame> placed;
  std::map<uint64_t, int> measured;
  int base = 100;
  for (int distance = 1; distance <= 5; distance++) {
    // every function starts from TakeAny
    write_recovery(bench, SHORT_VECTOR, false, SHORT_HISTORY, false);
    write_recovery(bench, LONG_VECTOR, false, FRER_HISTORY, true);
    write_recovery(bench, MATCH, true, 2, false);
    write_recovery(bench, INDIVIDUAL, false, SHORT_HISTORY, false);
    write_recovery(bench, SEQUENCE_BEHIND, true, 2, false);
    for (const RecoveryGroup &group : recovery_groups(base)) {
      uint64_t first_end = bench.cycle + 30;
      std::vector<uint64_t> ids;
      for (size_t k = 0; k < group.frames.size(); k++) {
        const RecoveryFrame &frame = group.frames[k];
        int port = senders[k];
        std::vector<uint8_t> data =
            udp_frame(group.destination, station_mac(port), RECOVERY_FRAME_LENGTH - FCS_BYTES, next_payload_id++);
        if (frame.number >= 0) data = with_rtag(data, static_cast<uint16_t>(frame.number));
        uint64_t id = send_ending_at(bench, port, line_frame(data), first_end + k * static_cast<uint64_t>(distance));
        ids.push_back(id);
        PlacedFrame entry;
        entry.id = id;
        entry.function = group.function;
        entry.distance = distance;
        entry.frame = frame;
        placed.push_back(entry);
      }
      bench.run(40);
      for (size_t k = 1; k < ids.size(); k++) {
        auto previous = picks.find(ids[k - 1]);
        auto current = picks.find(ids[k]);
        if (previous == picks.end() || current == picks.end()) {
          bench.error("distance " + std::to_string(distance) + ": a frame of the group was not picked");
          continue;
        }
        measured[current->second - previous->second]++;
        if (current->second - previous->second != static_cast<uint64_t>(distance))
          bench.error("distance " + std::to_string(distance) + ": frames picked " +
                      std::to_string(current->second - previous->second) + " cycles apart");
      }
    }
    bench.settle(DRAIN_LIMIT);
    base += 200;

    // the state each function was left in, then its counter row
    for (int function : {SHORT_VECTOR, LONG_VECTOR, MATCH, SEQUENCE_BEHIND}) read_recovery(bench, function, false);
    read_recovery(bench, INDIVIDUAL, true);
    for (int function : {SHORT_VECTOR, LONG_VECTOR, MATCH, INDIVIDUAL, SEQUENCE_BEHIND})
      bench.check_family(FAMILY_RECOVERY, function);
  }
  bench.model.on_pick = nullptr;

  // every frame passed or discarded as the rules give for a decision that sees the one before it
  std::map<int, std::array<int, 4>> outcomes;
  for (const PlacedFrame &entry : placed) {
    bool passed = bench.delivery(entry.id) != nullptr;
    std::array<int, 4> &count = outcomes[entry.distance];
    count[0] += passed;
    count[1] += !passed;
    if (passed && !entry.frame.pass) count[2]++;
    if (!passed && entry.frame.pass) count[3]++;
    if (passed != entry.frame.pass)
      bench.error("distance " + std::to_string(entry.distance) + ", function " + std::to_string(entry.function) +
                  ": frame " + (entry.frame.number < 0 ? std::string("tagless") : std::to_string(entry.frame.number)) +
                  (passed ? " passed, expected a discard" : " discarded, expected to pass"));
  }
  printf("pairs of frames in a group by cycles between their picks:");
  for (const auto &[apart, pairs] : measured) printf(" %llu: %d", static_cast<unsigned long long>(apart), pairs);
  printf("\n");
  printf("distance  passed  discarded  passed in error  discarded in error\n");
  for (const auto &[distance, count] : outcomes)
    printf("%8d  %6d  %9d  %15d  %18d\n", distance, count[0], count[1], count[2], count[3]);
  for (int function : {SHORT_VECTOR, LONG_VECTOR, MATCH, INDIVIDUAL, SEQUENCE_BEHIND}) {
    printf("function %d row:", function);
    for (int n = 0; n < 6; n++)
      printf(" %llu", static_cast<unsigned long long>(bench.model.stream.family_counter(FAMILY_RECOVERY, function, n)));
    printf("\n");
  }
  bench.finish(DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_protocol_model_tests() {
  static const std::vector<TopTest> tests = {
      {"mm_verify_window", test_mm_verify_window, 100000},
      {"mm_failed_express", test_mm_failed_express, 100000},
      {"mm_lost_frame", test_mm_lost_frame, 100000},
      {"frer_back_to_back", test_frer_back_to_back, 100000},
  };
  return tests;
}

}  // namespace nt
