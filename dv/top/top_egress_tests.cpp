#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "bench.h"
#include "frame_builder.h"
#include "top_frames.h"
#include "top_tests.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;
constexpr uint64_t DRAIN_LIMIT = 60000;
constexpr int EXPRESS_PCP = 6;
constexpr int PREEMPTABLE_PCP = 1;
constexpr uint8_t PREEMPTABLE_CLASSES = 0x0F;
constexpr int PREEMPTION_DELAY_BOUND = 20;
constexpr int FRAGMENT_ALIGN = 8;
constexpr int MIN_REMAINDER = 60;

uint64_t next_payload_id = 0x5000000;

void start(Bench &bench) {
  bench.reset(8);
  bench.wait_init();
  uint32_t build = bench.read(reg::BUILD);
  bench.egress.set_gcl_depth(1 << ((build >> 24) & 0xFF));
  for (int port = 0; port < NUM_PORTS; port++) bench.add_static(station_mac(port), 1, static_cast<uint16_t>(1u << port));
}

void enable_preemption(Bench &bench, int port, uint8_t classes, int add_frag_size = 0, bool verify = false) {
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), classes);
  uint32_t control = mm::PREEMPT_ENABLE | (verify ? 0u : mm::VERIFY_DISABLE) |
                     static_cast<uint32_t>(add_frag_size) << mm::ADD_FRAG_SHIFT;
  bench.write(reg::mm(port, reg::MM_CTRL), control);
}

uint32_t mm_status(Bench &bench, int port) {
  return bench.read(reg::mm(port, reg::MM_STATUS));
}

// fragment ends at any octet the standard allows the link partner
std::vector<size_t> random_cuts(Bench &bench, size_t length, int pieces) {
  return mm_random_cuts(bench.random, length, pieces);
}

int frame_number = 0;

// a preemptable frame from the link partner with express frames in its gaps
uint64_t send_fragmented(Bench &bench, int port, const std::vector<uint8_t> &data, const std::vector<size_t> &cuts,
                         const std::vector<std::vector<uint8_t>> &express = {}) {
  std::vector<MmPacket> packets = mm_fragments(data, cuts, frame_number++);
  std::map<size_t, std::vector<GmiiFrame>> after;
  for (size_t k = 0; k < express.size() && k + 1 < packets.size(); k++) after[k].push_back(line_frame(express[k]));
  return bench.send_preemptable(port, data, packets, after);
}

uint64_t count_fragments(const MmReceiver &receiver, char kind) {
  uint64_t count = 0;
  for (const MmFragment &fragment : receiver.log) count += fragment.kind == kind;
  return count;
}

// MAC merge on every port: the link partner sends fragments into every port and decodes every port's output

void test_mm_link(Bench &bench) {
  start(bench);
  for (int port = 0; port < NUM_PORTS; port++) enable_preemption(bench, port, PREEMPTABLE_CLASSES);
  for (int port = 0; port < NUM_PORTS; port++) {
    uint32_t status = mm_status(bench, port);
    if ((status & 7) != mm::DISABLED || !(status & mm::STATUS_ACTIVE))
      bench.error("port " + std::to_string(port) + " MM_STATUS " + std::to_string(status) +
                  " with verification disabled, expected DISABLED and PREEMPT_ACTIVE");
  }

  // partner to bridge: every port, frames cut at random boundaries with express frames between the pieces
  std::uniform_int_distribution<int> length(200, 1500);
  std::uniform_int_distribution<int> pieces(1, 4);
  for (int round = 0; round < 4; round++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int to = (port + 1 + round) % NUM_PORTS;
      if (to == port) to = (to + 1) % NUM_PORTS;
      std::vector<uint8_t> data = priority_frame(port, to, length(bench.random), PREEMPTABLE_PCP, next_payload_id);
      std::vector<size_t> cuts = random_cuts(bench, data.size(), pieces(bench.random));
      std::vector<std::vector<uint8_t>> express;
      for (size_t k = 0; k < cuts.size(); k++)
        express.push_back(priority_frame(port, to, 64 + 8 * k, EXPRESS_PCP, next_payload_id));
      send_fragmented(bench, port, data, cuts, express);
      bench.send(port, line_frame(priority_frame(port, to, 64, EXPRESS_PCP, next_payload_id)));
    }
  }
  bench.drain(DRAIN_LIMIT);

  // bridge to partner: long preemptable frames toward one port with express frames behind them
  for (int port = 0; port < NUM_PORTS; port++) {
    int to = (port + 3) % NUM_PORTS;
    bench.send(port, line_frame(priority_frame(port, to, 1500, PREEMPTABLE_PCP, next_payload_id)));
    bench.send(port, line_frame(priority_frame(port, to, 1200, PREEMPTABLE_PCP, next_payload_id)));
  }
  bench.run(150);
  for (int k = 0; k < 3; k++) {
    for (int port = 0; port < NUM_PORTS; port++) {
      int express_from = (port + 5) % NUM_PORTS;
      bench.send(express_from,
                 line_frame(priority_frame(express_from, (port + 3) % NUM_PORTS, 64, EXPRESS_PCP, next_payload_id)));
    }
    bench.run(40);
  }
  bench.drain(DRAIN_LIMIT);
  uint64_t cut = 0;
  for (int port = 0; port < NUM_PORTS; port++) {
    uint64_t continuations = count_fragments(bench.mm_receivers[port], 'C');
    cut += continuations;
    if (bench.mm_receivers[port].preemptable_frames == 0)
      bench.error("port " + std::to_string(port) + " sent no preemptable frame with an SMD-S");
  }
  printf("partner side: %llu continuation fragments received from the bridge\n", static_cast<unsigned long long>(cut));
  if (cut == 0) bench.error("no preemptable frame was cut by an express frame");

  // bridge to bridge: port 0 transmit looped to port 1 receive, which forwards to port 2 in VID 2
  const uint64_t looped = station_mac(0, 5);
  bench.add_static(looped, 1, 1u << 0);
  bench.add_static(looped, 2, 1u << 2);
  bench.write_vlan(2, (1u << 1) | (1u << 2), (1u << 1) | (1u << 2));
  bench.write(reg::port(1, reg::PORT_VLAN), 2 | PREEMPTABLE_PCP << 12);
  bench.loop(0, 1);
  uint64_t assembled_before = bench.model.counter(1, MM_ASSEMBLY_OK);
  // each preemptable frame is on port 0's line from about 210 cycles after it is sent, when two express frames come
  for (int k = 0; k < 6; k++) {
    bench.send(3, line_frame(udp_frame(looped, station_mac(3), 1400 - 100 * k, next_payload_id++,
                                       {VlanTag{TPID_CTAG, PREEMPTABLE_PCP, 0, 1}})));
    bench.run(200);
    for (int e = 0; e < 2; e++)
      bench.send(4, line_frame(udp_frame(looped, station_mac(4), 60, next_payload_id++,
                                         {VlanTag{TPID_CTAG, EXPRESS_PCP, 0, 1}}),
                               60));
    bench.run(200);
  }
  bench.drain(DRAIN_LIMIT);
  bench.loop(-1, 1);
  uint64_t assembled = bench.model.counter(1, MM_ASSEMBLY_OK) - assembled_before;
  printf("loop: %llu frames reassembled by port 1 from the fragments of port 0\n",
         static_cast<unsigned long long>(assembled));
  if (assembled < 3) bench.error("loop: fewer than three frames cut on port 0 and reassembled on port 1");
  bench.finish(DRAIN_LIMIT);
}

// verify handshake with and without a responding partner, and responses to the partner's verify

void test_mm_verify(Bench &bench) {
  start(bench);
  const int answered = 0;
  const int silent = 1;
  const int responder = 2;
  const int disabled = 3;
  bench.mm_receivers[answered].respond = true;
  for (int port : {answered, silent}) {
    bench.write(reg::mm(port, reg::MM_VERIFY_TIME), 1);
    enable_preemption(bench, port, PREEMPTABLE_CLASSES, 0, true);
  }
  bench.run(400);
  uint32_t status = mm_status(bench, answered);
  if ((status & 7) != mm::SUCCEEDED || !(status & mm::STATUS_ACTIVE))
    bench.error("answered port MM_STATUS " + std::to_string(status) + ", expected SUCCEEDED and PREEMPT_ACTIVE");
  status = mm_status(bench, silent);
  if ((status & 7) != mm::VERIFYING || (status & mm::STATUS_ACTIVE))
    bench.error("silent port MM_STATUS " + std::to_string(status) + ", expected VERIFYING and not active");
  for (int port : {answered, silent}) {
    if (bench.egress.verify_seen[port].size() != 1)
      bench.error("port " + std::to_string(port) + " sent " + std::to_string(bench.egress.verify_seen[port].size()) +
                  " verify mPackets in 400 cycles, expected 1");
  }
  if (!(bench.read(reg::IRQ_STATUS) & (1u << 10))) bench.error("IRQ_STATUS bit 10 clear after verification");

  // preemptable frames are cut only where verification succeeded
  for (int port : {answered, silent}) {
    int from = port + 4;
    bench.send(from, line_frame(priority_frame(from, port, 1500, PREEMPTABLE_PCP, next_payload_id)));
  }
  // the preemptable frames start about 225 cycles after they are sent and take 190 cycles
  bench.run(240);
  for (int port : {answered, silent}) {
    int from = port + 6;
    bench.send(from, line_frame(priority_frame(from, port, 64, EXPRESS_PCP, next_payload_id)));
  }
  bench.drain(DRAIN_LIMIT);
  if (count_fragments(bench.mm_receivers[answered], 'C') == 0)
    bench.error("port with verification succeeded did not cut its preemptable frame");
  if (count_fragments(bench.mm_receivers[silent], 'S') + count_fragments(bench.mm_receivers[silent], 'C') != 0)
    bench.error("port still verifying sent an SMD-S or SMD-C");

  // the bridge answers a valid verify with one respond, and ignores a verify with a non-zero byte
  enable_preemption(bench, responder, PREEMPTABLE_CLASSES, 0, false);
  bench.decode_mm(responder, true);
  bench.send_raw(responder, mm_verify_packet(false));
  bench.run(200);
  GmiiFrame bad = mm_verify_packet(false);
  bad.data[10] = 1;
  bench.send_raw(responder, bad);
  bench.run(200);
  if (bench.egress.respond_seen[responder].size() != 1)
    bench.error("bridge sent " + std::to_string(bench.egress.respond_seen[responder].size()) +
                " respond mPackets for one valid and one invalid verify");

  // with PREEMPT_ENABLE clear an SMD-V is a bad SFD and is not answered
  bench.decode_mm(disabled, true);
  bench.send_raw(disabled, mm_verify_packet(false));
  bench.model.add_count(disabled, RX_PREAMBLE);
  bench.run(200);
  if (!bench.egress.respond_seen[disabled].empty()) bench.error("port without the sublayer enabled answered a verify");

  // clearing PREEMPT_ENABLE returns to DISABLED
  bench.write(reg::mm(answered, reg::MM_CTRL), 0);
  bench.run(20);
  status = mm_status(bench, answered);
  if ((status & 7) != mm::DISABLED || (status & mm::STATUS_ACTIVE))
    bench.error("MM_STATUS " + std::to_string(status) + " after PREEMPT_ENABLE was cleared");
  bench.finish(DRAIN_LIMIT);
}

// lost verify, and a partner that never answers, over the verify timer counted in units of 1,024 cycles
void test_mm_verify_timeout(Bench &bench) {
  start(bench);
  const int lost = 0;
  const int silent = 1;
  const uint32_t units = 2;
  const uint64_t unit_cycles = mm::FAST_TIMER_CYCLES;
  bench.mm_receivers[lost].respond = true;
  bench.mm_receivers[lost].ignore_verifies = 1;
  for (int port : {lost, silent}) {
    bench.decode_mm(port, true);
    bench.write(reg::mm(port, reg::MM_VERIFY_TIME), units);
    bench.write(reg::port(port, reg::PREEMPT_CLASSES), PREEMPTABLE_CLASSES);
    bench.write(reg::mm(port, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::FAST_TIMER);
  }
  bench.run(static_cast<uint64_t>(mm::VERIFY_LIMIT + 1) * (units + 1) * unit_cycles + 1000);
  uint32_t status = mm_status(bench, silent);
  if ((status & 7) != mm::FAILED || (status & mm::STATUS_ACTIVE))
    bench.error("silent port MM_STATUS " + std::to_string(status) + ", expected FAILED and not active");
  status = mm_status(bench, lost);
  if ((status & 7) != mm::SUCCEEDED || !(status & mm::STATUS_ACTIVE))
    bench.error("port with one lost verify MM_STATUS " + std::to_string(status) + ", expected SUCCEEDED");
  for (int port : {lost, silent}) {
    const auto &seen = bench.egress.verify_seen[port];
    size_t expected = port == silent ? mm::VERIFY_LIMIT : 2;
    if (seen.size() != expected)
      bench.error("port " + std::to_string(port) + " sent " + std::to_string(seen.size()) + " verify mPackets, expected " +
                  std::to_string(expected));
    // the timer runs from the verify's start for MM_VERIFY_TIME to MM_VERIFY_TIME + 1 units; a verify is 80 bytes
    for (size_t k = 1; k < seen.size(); k++) {
      uint64_t apart = seen[k] - seen[k - 1];
      if (apart < units * unit_cycles || apart > (units + 1) * unit_cycles + 16)
        bench.error("verify mPackets " + std::to_string(apart) + " cycles apart, expected " +
                    std::to_string(units * unit_cycles) + " to " + std::to_string((units + 1) * unit_cycles + 16));
    }
  }

  // a respond after FAILED is ignored, and the frames of the failed port stay whole
  bench.send_raw(silent, mm_verify_packet(true));
  bench.run(200);
  if ((mm_status(bench, silent) & 7) != mm::FAILED) bench.error("a respond after FAILED changed the status");
  bench.send(4, line_frame(priority_frame(4, silent, 1500, PREEMPTABLE_PCP, next_payload_id)));
  bench.run(240);
  bench.send(5, line_frame(priority_frame(5, silent, 64, EXPRESS_PCP, next_payload_id)));
  bench.drain(DRAIN_LIMIT);
  if (count_fragments(bench.mm_receivers[silent], 'S') + count_fragments(bench.mm_receivers[silent], 'C') != 0)
    bench.error("port with verification failed sent an SMD-S or SMD-C");

  // clearing and setting PREEMPT_ENABLE starts verification again from the first attempt
  bench.mm_receivers[silent].respond = true;
  bench.write(reg::mm(silent, reg::MM_CTRL), 0);
  bench.write(reg::mm(silent, reg::MM_CTRL), mm::PREEMPT_ENABLE | mm::FAST_TIMER);
  bench.run(400);
  if ((mm_status(bench, silent) & 7) != mm::SUCCEEDED) bench.error("verification did not restart after FAILED");
  bench.finish(DRAIN_LIMIT);
}

// receive errors: each drops the preemptable frame and counts it

void send_faulty(Bench &bench, int port, int to, int pieces, MmFault fault, int deliver_at, bool bad_fcs) {
  std::vector<uint8_t> data = priority_frame(port, to, 600, PREEMPTABLE_PCP, next_payload_id);
  std::vector<size_t> cuts;
  for (int k = 1; k < pieces; k++) cuts.push_back(static_cast<size_t>(128 * k));
  std::vector<MmPacket> packets = mm_fragments(data, cuts, frame_number++, fault);
  bench.send_preemptable(port, data, packets, {}, deliver_at, bad_fcs);
  bench.send(port, line_frame(priority_frame(port, to, 64, EXPRESS_PCP, next_payload_id)));
  send_fragmented(bench, port, priority_frame(port, to, 400, PREEMPTABLE_PCP, next_payload_id), {200});
  bench.run(200);
}

void test_mm_rx_errors(Bench &bench) {
  start(bench);
  const int port = 0;
  const int to = 1;
  for (int p : {port, to}) enable_preemption(bench, p, PREEMPTABLE_CLASSES);

  // wrong mCRC on the start fragment: the frame ends there with a bad FCS, its continuations find no frame open
  send_faulty(bench, port, to, 3, MmFault::MCRC, 0, true);
  bench.egress.receive_fault(port, MM_SMD_ERR, 2);

  // a skipped fragment count drops the frame, and its later continuations find no frame open
  send_faulty(bench, port, to, 4, MmFault::FRAG_COUNT, -1, false);
  bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
  bench.egress.receive_fault(port, MM_SMD_ERR, 2);

  // no start fragment
  send_faulty(bench, port, to, 3, MmFault::NO_START, -1, false);
  bench.egress.receive_fault(port, MM_SMD_ERR, 2);

  // a continuation of another frame count
  send_faulty(bench, port, to, 3, MmFault::FRAME_NUMBER, -1, false);
  bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
  bench.egress.receive_fault(port, MM_SMD_ERR, 1);

  // a wrong FCS on the last fragment ends the frame with a bad FCS
  send_faulty(bench, port, to, 3, MmFault::FINAL_FCS, 2, true);

  // a fragment of 40 bytes with a valid mCRC is under the smallest fragment
  {
    std::vector<uint8_t> data = priority_frame(port, to, 500, PREEMPTABLE_PCP, next_payload_id);
    bench.send_preemptable(port, data, mm_fragments(data, {40, 264}, frame_number++), {}, -1);
    bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
    bench.egress.receive_fault(port, MM_SMD_ERR, 2);
    bench.run(200);
  }

  // a new start fragment while a frame is open drops the open one
  {
    std::vector<uint8_t> first = priority_frame(port, to, 500, PREEMPTABLE_PCP, next_payload_id);
    std::vector<MmPacket> packets = mm_fragments(first, {200}, frame_number++);
    packets.pop_back();
    bench.send_preemptable(port, first, packets, {}, -1);
    send_fragmented(bench, port, priority_frame(port, to, 300, PREEMPTABLE_PCP, next_payload_id), {128});
    bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
    bench.run(200);
  }

  // an unknown delimiter
  {
    GmiiFrame unknown = mm_verify_packet(false);
    unknown.preamble[6] = 0xAA;
    bench.send_raw(port, unknown);
    bench.egress.receive_fault(port, MM_SMD_ERR);
    bench.run(200);
  }

  // a received link fault drops the open frame; its continuation after the fault finds no frame open
  {
    std::vector<uint8_t> data = priority_frame(port, to, 500, PREEMPTABLE_PCP, next_payload_id);
    std::vector<MmPacket> packets = mm_fragments(data, {256}, frame_number++);
    bench.send_preemptable(port, data, {packets[0]}, {}, -1);
    bench.drivers[port].send_ordered_set(LOCAL_FAULT, 60);
    bench.model.set_link_fault(port, true);
    while (!bench.drivers[port].idle()) bench.tick();
    bench.run(128 + 64);
    bench.model.set_link_fault(port, false);
    bench.send_raw(port, packets[1].line);
    bench.egress.receive_fault(port, MM_ASSEMBLY_ERR);
    bench.egress.receive_fault(port, MM_SMD_ERR);
    bench.run(200);
  }
  send_fragmented(bench, port, priority_frame(port, to, 700, PREEMPTABLE_PCP, next_payload_id), {128, 256, 384});
  bench.finish(DRAIN_LIMIT);
}

// a link fault while the bridge has cut a preemptable frame: the rest is not sent and counts as an underrun
void test_mm_tx_fault(Bench &bench) {
  start(bench);
  const int out = 2;
  for (int port : {out, 3}) enable_preemption(bench, port, PREEMPTABLE_CLASSES);
  bench.send(0, line_frame(priority_frame(0, out, 2000, PREEMPTABLE_PCP, next_payload_id)));
  while (!bench.mm_receivers[out].in_frame()) bench.tick();
  // six express frames keep the preemptable frame cut for about 70 cycles
  for (int k = 0; k < 6; k++) {
    int from = 1 + 2 * (k % 3);
    bench.send(from, line_frame(priority_frame(from, out, 64, EXPRESS_PCP, next_payload_id), 5));
  }
  while (!bench.mm_receivers[out].assembling()) bench.tick();
  bench.drivers[out].send_ordered_set(LOCAL_FAULT, 80);
  while (!bench.drivers[out].idle()) bench.tick();
  bench.run(128 + 64);
  uint64_t fault_end = bench.cycle;

  // the cut frame is abandoned and counts as an underrun; queued frames were dropped at the head of the queue
  if (bench.mm_receivers[out].assembling()) {
    bench.mm_receivers[out].abandon();
    printf("the cut frame was abandoned at the link fault\n");
  } else {
    bench.error("the preemptable frame was not left cut when the fault began");
  }
  int dropped = 0;
  for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) {
    auto &queue = bench.model.expected[out][traffic_class];
    while (!queue.empty() && queue.front().enqueue_cycle < fault_end) {
      uint64_t length = queue.front().data.size() + FCS_BYTES;
      bool cut = traffic_class == PREEMPTABLE_PCP;
      queue.pop_front();
      bench.model.add_count(out, TX_FRAMES, ~0ull);
      bench.model.add_count(out, TX_BYTES, ~length + 1);
      bench.model.add_count(out, cut ? TX_UNDERRUN : DROP_LINK);
      dropped += !cut;
    }
  }
  printf("%d express frames dropped at the head of the queue during the fault\n", dropped);
  if (bench.mm_receivers[out].fault_sets == 0) bench.error("no remote fault sent while local fault was received");
  send_fragmented(bench, 3, priority_frame(3, out, 300, PREEMPTABLE_PCP, next_payload_id), {128});
  bench.send(0, line_frame(priority_frame(0, out, 1000, PREEMPTABLE_PCP, next_payload_id)));
  bench.finish(DRAIN_LIMIT);
}

// preemption delay and express latency at every offset of the express frame against a preemptable frame

struct DelaySample {
  int ingress_offset = 0;
  int offset = 0;  // express enqueue less the preemptable frame's start
  int delay = 0;
  int latency = 0;
};

// start less enqueue of an express frame on an idle port
int idle_start(Bench &bench, int from, int to) {
  uint64_t id = bench.send(from, line_frame(priority_frame(from, to, 64, EXPRESS_PCP, next_payload_id)));
  bench.settle(DRAIN_LIMIT);
  const Delivery *delivery = bench.delivery(id);
  if (!delivery) return 0;
  return static_cast<int>(delivery->start_cycle - delivery->expected.enqueue_cycle);
}

// egress ports 4 to 7 each take a preemptable frame from port e - 4 and an express frame from another port;
// the express frame's last byte lands `ingress offset` cycles after the preemptable frame's last byte
std::vector<DelaySample> sweep_delay(Bench &bench, int preemptable_length, int first_offset, int last_offset,
                                     int idle_reference) {
  std::vector<DelaySample> samples;
  const int lanes = 4;
  const int express_line_cycles = 9;
  for (int base = first_offset; base <= last_offset; base += lanes) {
    std::vector<uint64_t> preemptable(lanes), express(lanes, 0);
    for (int lane = 0; lane < lanes; lane++)
      preemptable[lane] = bench.send(
          lane, line_frame(priority_frame(lane, 4 + lane, preemptable_length, PREEMPTABLE_PCP, next_payload_id)));
    int64_t preemptable_end = static_cast<int64_t>(bench.cycle) + (preemptable_length + 20) / 8;
    int pending = lanes;
    while (pending > 0) {
      for (int lane = 0; lane < lanes; lane++) {
        int64_t send_at = std::max<int64_t>(preemptable_end + base + lane - express_line_cycles, 0);
        if (express[lane] == 0 && static_cast<int64_t>(bench.cycle) >= send_at) {
          int from = 4 + (lane + 1) % lanes;
          express[lane] =
              bench.send(from, line_frame(priority_frame(from, 4 + lane, 64, EXPRESS_PCP, next_payload_id), 5));
          pending--;
        }
      }
      bench.tick();
    }
    bench.settle(DRAIN_LIMIT);
    for (int lane = 0; lane < lanes; lane++) {
      const Delivery *fast = bench.delivery(express[lane]);
      const Delivery *slow = bench.delivery(preemptable[lane]);
      if (!fast || !slow) continue;
      DelaySample sample;
      sample.ingress_offset = base + lane;
      sample.delay = static_cast<int>(fast->start_cycle - fast->expected.enqueue_cycle) - idle_reference;
      sample.offset = static_cast<int>(static_cast<int64_t>(fast->expected.enqueue_cycle) -
                                       static_cast<int64_t>(slow->start_cycle));
      sample.latency = static_cast<int>(fast->start_cycle - bench.sent[express[lane]].last_byte_cycle);
      samples.push_back(sample);
    }
  }
  return samples;
}

// express enqueue less preemptable start, less the ingress offset that produced it
int calibrate(Bench &bench, int idle_reference) {
  std::vector<DelaySample> samples = sweep_delay(bench, 200, 0, 0, idle_reference);
  if (samples.empty()) {
    bench.error("calibration frames were not delivered");
    return 0;
  }
  return samples[0].offset - samples[0].ingress_offset;
}

const DelaySample *worst_delay(const std::vector<DelaySample> &samples) {
  const DelaySample *worst = nullptr;
  for (const DelaySample &sample : samples)
    if (!worst || sample.delay > worst->delay) worst = &sample;
  return worst;
}

void test_mm_preempt_delay(Bench &bench) {
  start(bench);
  for (int port = 4; port < 8; port++) enable_preemption(bench, port, PREEMPTABLE_CLASSES);
  int reference = idle_start(bench, 5, 4);
  int skew = calibrate(bench, reference);
  printf("express frame on an idle port starts %d cycles after its enqueue; offset skew %d cycles\n", reference,
         skew);

  // a 123-byte frame is never cut; a 1,000-byte frame is cut at the first boundary after the express frame waits
  int worst_latency = 0;
  for (int length : {123 + FCS_BYTES, 1000}) {
    int line_cycles = (length + 20) / 8;
    std::vector<DelaySample> samples = sweep_delay(bench, length, -8 - skew, line_cycles - skew, reference);
    const DelaySample *worst = worst_delay(samples);
    for (const DelaySample &sample : samples) worst_latency = std::max(worst_latency, sample.latency);
    if (!worst) {
      bench.error("no delay sample for " + std::to_string(length) + " bytes");
      continue;
    }
    printf("preemptable %d bytes: %zu offsets from %d to %d, worst preemption delay %d cycles at offset %d\n", length,
           samples.size(), samples.front().offset, samples.back().offset, worst->delay, worst->offset);
    if (worst->delay > PREEMPTION_DELAY_BOUND)
      bench.error("preemption delay " + std::to_string(worst->delay) + " cycles at offset " +
                  std::to_string(worst->offset) + ", over the bound of " + std::to_string(PREEMPTION_DELAY_BOUND));
  }
  printf("express latency under preemptable load: worst %d cycles from the last byte\n", worst_latency);
  if (worst_latency > EXPRESS_LATENCY_BOUND + PREEMPTION_DELAY_BOUND)
    bench.error("express latency " + std::to_string(worst_latency) + " cycles behind a preemptable frame, over " +
                std::to_string(EXPRESS_LATENCY_BOUND + PREEMPTION_DELAY_BOUND));

  // express frames entering a port between two fragments of a preemptable frame, at every fragment boundary
  const int in = 0;
  const int out = 5;
  enable_preemption(bench, in, PREEMPTABLE_CLASSES);
  int worst = 0;
  int boundaries = 0;
  for (size_t cut = 64; cut + MIN_REMAINDER <= 400; cut += FRAGMENT_ALIGN) {
    std::vector<uint8_t> data = priority_frame(in, 6, 400, PREEMPTABLE_PCP, next_payload_id);
    std::vector<uint8_t> express = priority_frame(in, out, 64, EXPRESS_PCP, next_payload_id);
    size_t before = bench.deliveries.size();
    send_fragmented(bench, in, data, {cut}, {express});
    bench.settle(DRAIN_LIMIT);
    for (size_t k = before; k < bench.deliveries.size(); k++) {
      const Delivery &delivery = bench.deliveries[k];
      if (delivery.expected.port != out) continue;
      int latency = static_cast<int>(delivery.start_cycle - bench.sent[delivery.expected.id].last_byte_cycle);
      worst = std::max(worst, latency);
      boundaries++;
    }
  }
  printf("express frame between two fragments on its ingress port: %d boundaries, worst latency %d cycles from its "
         "last byte\n",
         boundaries, worst);
  if (worst > EXPRESS_LATENCY_BOUND)
    bench.error("express latency " + std::to_string(worst) + " cycles with a preemptable frame open on its ingress");
  bench.finish(DRAIN_LIMIT);
}

// an express frame that waits in the cycle a preemptable frame reaches its minimum fragment, every ADD_FRAG_SIZE
void test_mm_min_fragment(Bench &bench) {
  start(bench);
  for (int port = 4; port < 8; port++) enable_preemption(bench, port, PREEMPTABLE_CLASSES);
  int reference = idle_start(bench, 5, 4);
  int skew = calibrate(bench, reference);
  for (int add_frag_size = 0; add_frag_size < 4; add_frag_size++) {
    for (int port = 4; port < 8; port++) enable_preemption(bench, port, PREEMPTABLE_CLASSES, add_frag_size);
    int minimum = 64 * (1 + add_frag_size);
    // the express frame waits (enqueue + reference - 4) as the last byte of the minimum fragment goes out
    int target = 1 + minimum / 8 - (reference - mm::IDLE_LINE_START);
    std::vector<DelaySample> samples = sweep_delay(bench, 600, target - skew - 10, target - skew + 9, reference);
    for (int port = 4; port < 8; port++) {
      for (const MmFragment &fragment : bench.mm_receivers[port].log)
        if ((fragment.kind == 'S' || fragment.kind == 'C') && !fragment.final &&
            static_cast<int>(fragment.bytes) < minimum)
          bench.error("fragment of " + std::to_string(fragment.bytes) + " bytes with ADD_FRAG_SIZE " +
                      std::to_string(add_frag_size));
      bench.mm_receivers[port].clear_log();
    }
    const DelaySample *worst = worst_delay(samples);
    int bound = PREEMPTION_DELAY_BOUND + (minimum - 64) / 8;
    bool hit = false;
    // the preemptable frame starts in lane 0 or 4, so the cycle of its smallest fragment is known to one cycle
    for (const DelaySample &sample : samples) {
      if (sample.offset < target - 1 || sample.offset > target + 1) continue;
      hit = true;
      printf("ADD_FRAG_SIZE %d: express enqueued at offset %d, waiting as the smallest fragment completes, delay %d "
             "cycles\n",
             add_frag_size, sample.offset, sample.delay);
    }
    if (!hit) bench.error("ADD_FRAG_SIZE " + std::to_string(add_frag_size) + ": no sample within a cycle of offset " +
                          std::to_string(target));
    if (!worst) continue;
    printf("ADD_FRAG_SIZE %d: offsets %d to %d around %d, worst delay %d cycles at offset %d\n", add_frag_size,
           samples.front().offset, samples.back().offset, target, worst->delay, worst->offset);
    if (worst->delay > bound)
      bench.error("ADD_FRAG_SIZE " + std::to_string(add_frag_size) + ": delay " + std::to_string(worst->delay) +
                  " over " + std::to_string(bound) + " cycles");
  }
  bench.finish(DRAIN_LIMIT);
}

// scheduler

constexpr int SCHED_PORT = 4;
constexpr int OPEN_TO_START = gate::OPEN_TO_PERMIT + mm::IDLE_LINE_START;
constexpr int64_t NS = 1;
constexpr int64_t US = 1000;
constexpr int64_t SECOND = 1000000000;

EgressGateEntry entry(uint8_t gates, uint32_t interval, int operation = GATE_SET) {
  EgressGateEntry result;
  result.gates = gates;
  result.interval_ns = interval;
  result.operation = operation;
  return result;
}

int64_t now_ns(Bench &bench) {
  return bench.egress.time_ns(bench.cycle);
}

int64_t round_up(int64_t value, int64_t step) {
  return (value + step - 1) / step * step;
}

void write_list(Bench &bench, int port, int64_t base, uint32_t cycle_time, const std::vector<EgressGateEntry> &entries,
                uint32_t extension = 0) {
  bench.write(reg::sched(port, reg::ADMIN_BASE_NS), static_cast<uint32_t>(base % SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_LO), static_cast<uint32_t>(base / SECOND));
  bench.write(reg::sched(port, reg::ADMIN_BASE_SEC_HI), static_cast<uint32_t>((base / SECOND) >> 32));
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_TIME), cycle_time);
  bench.write(reg::sched(port, reg::ADMIN_CYCLE_EXT), extension);
  bench.write(reg::sched(port, reg::ADMIN_LIST_LENGTH), static_cast<uint32_t>(entries.size()));
  bench.write(reg::sched(port, reg::GCL_INDEX), 0);
  for (const EgressGateEntry &item : entries) {
    bench.write(reg::sched(port, reg::GCL_DATA0), item.gates | static_cast<uint32_t>(item.operation) << 8);
    bench.write(reg::sched(port, reg::GCL_DATA1), item.interval_ns);
  }
}

// installs the admin list; returns the swap time
int64_t install(Bench &bench, int port, int64_t base, uint32_t cycle_time, const std::vector<EgressGateEntry> &entries,
                uint32_t extension = 0) {
  write_list(bench, port, base, cycle_time, entries, extension);
  uint32_t status = bench.read(reg::sched(port, reg::GATE_STATUS));
  if (status & gate::STATUS_ERROR) {
    bench.error("GATE_STATUS " + std::to_string(status) + " shows an error after the admin list was written");
    bench.write(reg::sched(port, reg::GATE_STATUS), gate::STATUS_ERROR);
  }
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE | gate::CONFIG_CHANGE);
  status = bench.read(reg::sched(port, reg::GATE_STATUS));
  if (status & gate::STATUS_ERROR) {
    bench.error("CONFIG_CHANGE refused, GATE_STATUS " + std::to_string(status));
    bench.write(reg::sched(port, reg::GATE_STATUS), gate::STATUS_ERROR);
  }
  if (!(status & gate::STATUS_PENDING) && bench.egress.swap_pending(port, bench.cycle))
    bench.error("CONFIG_PENDING clear right after CONFIG_CHANGE");
  const auto &segments = bench.egress.sched[port].segments;
  return segments.empty() ? 0 : segments.back().start_time;
}

void run_until_time(Bench &bench, int64_t t) {
  while (now_ns(bench) < t) bench.tick();
}

// every frame of the port lies in an open window of its class, from its permit to its last beat; a frame of
// a class in cut_classes is checked at its permit only, because express frames can hold it past its close
int check_windows(Bench &bench, int port, size_t from, bool whole_frames = true, uint8_t cut_classes = 0) {
  int violations = 0;
  for (size_t k = from; k < bench.deliveries.size(); k++) {
    const Delivery &delivery = bench.deliveries[k];
    if (delivery.expected.port != port) continue;
    int traffic_class = delivery.expected.traffic_class;
    bool whole = whole_frames && !(cut_classes >> traffic_class & 1);
    uint64_t permit = delivery.start_cycle - mm::IDLE_LINE_START;
    uint64_t last = whole ? delivery.end_cycle - mm::IDLE_LINE_START - 2 : permit;
    for (uint64_t cycle = permit; cycle <= last; cycle++) {
      if (bench.egress.open(port, traffic_class, cycle)) continue;
      if (violations++ < 5) {
        uint64_t opens = bench.egress.next_change(port, traffic_class, cycle, true, 20000);
        GatePosition position = bench.egress.gate_at(port, cycle);
        bench.error("port " + std::to_string(port) + " class " + std::to_string(traffic_class) + " frame " +
                    std::to_string(delivery.expected.id) + " enqueued at cycle " +
                    std::to_string(delivery.expected.enqueue_cycle) + " on the line from cycle " +
                    std::to_string(delivery.start_cycle) + " to " + std::to_string(delivery.end_cycle) +
                    " while its gate is closed at cycle " + std::to_string(cycle) + " (entry " +
                    std::to_string(position.entry) + " at list time " + std::to_string(position.list_time) +
                    " ns, PTP " + std::to_string(bench.egress.time_ns(cycle)) + " ns; opens at cycle " +
                    std::to_string(opens) + ")");
      }
      break;
    }
  }
  return violations;
}

// cycles in which a gate closes on a frame between its permit and its last beat, one a cycle and port
uint64_t predicted_overruns(Bench &bench, int port, size_t from) {
  std::set<uint64_t> cycles;
  for (size_t k = from; k < bench.deliveries.size(); k++) {
    const Delivery &delivery = bench.deliveries[k];
    if (delivery.expected.port != port) continue;
    int traffic_class = delivery.expected.traffic_class;
    bool was = true;
    for (uint64_t cycle = delivery.start_cycle - mm::IDLE_LINE_START; cycle < delivery.end_cycle - mm::IDLE_LINE_START;
         cycle++) {
      bool now = bench.egress.open(port, traffic_class, cycle);
      if (was && !now) cycles.insert(cycle);
      was = now;
    }
  }
  return cycles.size();
}

// the first frame of a class waiting behind a closed gate starts a fixed time after the gate opens
void check_open_start(Bench &bench, int port, int traffic_class, int from) {
  uint64_t open_cycle = bench.egress.next_change(port, traffic_class, bench.cycle, true, 20000);
  if (open_cycle == ~0ull) {
    bench.error("class " + std::to_string(traffic_class) + " gate does not open within 20,000 cycles");
    return;
  }
  if (bench.cycle + 300 > open_cycle) {
    bench.error("too close to the opening to queue a frame first");
    return;
  }
  uint64_t id = bench.send(from, line_frame(priority_frame(from, port, 200, traffic_class, next_payload_id)));
  bench.settle(DRAIN_LIMIT);
  const Delivery *delivery = bench.delivery(id);
  if (!delivery) return;
  int64_t after = static_cast<int64_t>(delivery->start_cycle) - static_cast<int64_t>(open_cycle);
  printf("class %d gate opens at cycle %llu, the waiting frame starts %lld cycles later\n", traffic_class,
         static_cast<unsigned long long>(open_cycle), static_cast<long long>(after));
  if (after != OPEN_TO_START)
    bench.error("class " + std::to_string(traffic_class) + " frame started " + std::to_string(after) +
                " cycles after its gate opened, expected " + std::to_string(OPEN_TO_START));
}

void random_class_traffic(Bench &bench, int port, int frames, uint8_t classes) {
  std::uniform_int_distribution<int> length(64, 1500);
  std::uniform_int_distribution<int> pick(0, 7);
  for (int k = 0; k < frames; k++) {
    int traffic_class;
    do traffic_class = pick(bench.random);
    while (!(classes >> traffic_class & 1));
    int from = k % 3;
    bench.send(from, line_frame(priority_frame(from, port, length(bench.random), traffic_class, next_payload_id)));
  }
}

void test_sched_gates(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const uint8_t preemptable = 0x02;
  enable_preemption(bench, port, preemptable);

  // class 5 (express) and class 1 (preemptable) closed in the first entry
  int64_t base = round_up(now_ns(bench) + 20 * US, US);
  int64_t swap = install(bench, port, base, 20000,
                         {entry(static_cast<uint8_t>(~0x22), 8000), entry(0xFF, 12000)});
  if (swap != base) bench.error("swap time " + std::to_string(swap) + ", expected the base time " + std::to_string(base));
  run_until_time(bench, swap + 1 * US);
  uint32_t status = bench.read(reg::sched(port, reg::GATE_STATUS));
  if (!(status & gate::STATUS_RUNNING) || (status & gate::STATUS_PENDING) || (status & 0xFF) != 0xDD)
    bench.error("GATE_STATUS " + std::to_string(status) + " in the first entry of the list");
  if (bench.read(reg::sched(port, reg::OPER_CYCLE_TIME)) != 20000) bench.error("OPER_CYCLE_TIME after the swap");
  check_open_start(bench, port, 5, 0);
  run_until_time(bench, swap + 21 * US);
  check_open_start(bench, port, 1, 1);

  // mixed traffic through four entries, every frame inside an open window of its class
  size_t first = bench.deliveries.size();
  int64_t base2 = round_up(now_ns(bench) + 10 * US, 8 * US);
  int64_t swap2 = install(bench, port, base2, 8000,
                          {entry(0x0F, 2000), entry(0xF0, 2000), entry(0x80, 1000), entry(0xFF, 3000)});
  random_class_traffic(bench, port, 40, 0xFF);
  bench.settle(DRAIN_LIMIT);
  // the traffic can drain before the swap, and a list written while a swap is pending is refused
  run_until_time(bench, swap2 + 1 * US);

  // a new list while traffic runs: a long class 0 frame is on the line at the swap
  // the swap falls 7 us into a cycle of the running list, where class 0 is open, as it is in the new list
  int64_t base3 = base2 + round_up(now_ns(bench) + 6 * US - base2, 8 * US) + 7 * US;
  int64_t swap3 = install(bench, port, base3, 6000, {entry(0x0F, 3000), entry(0xF1, 3000)});
  uint64_t swap_cycle = bench.egress.cycle_at(swap3, bench.cycle);
  // 2,000 bytes take 253 cycles to arrive and start about 35 cycles later, 100 cycles before the swap
  while (bench.cycle + 253 + 35 + 100 < swap_cycle) bench.tick();
  uint64_t spanning = bench.send(2, line_frame(priority_frame(2, port, 2000, 0, next_payload_id)));
  bench.settle(DRAIN_LIMIT);
  const Delivery *across = bench.delivery(spanning);
  if (across)
    printf("class 0 frame on the line from cycle %llu to %llu, swap at cycle %llu\n",
           static_cast<unsigned long long>(across->start_cycle), static_cast<unsigned long long>(across->end_cycle),
           static_cast<unsigned long long>(swap_cycle));
  if (across && !(across->start_cycle < swap_cycle && across->end_cycle > swap_cycle))
    bench.error("no frame on the line at the swap");
  random_class_traffic(bench, port, 20, 0xFF);
  bench.settle(DRAIN_LIMIT);
  int violations = check_windows(bench, port, first, true, preemptable);
  uint64_t overruns = predicted_overruns(bench, port, first);
  printf("%zu frames checked against the gate windows, %d violations, %llu preemptable frames cut past their close\n",
         bench.deliveries.size() - first, violations, static_cast<unsigned long long>(overruns));
  bench.model.add_count(port, TX_OVERRUN, overruns);

  // a class that never opens keeps its frames until the gates are disabled
  int64_t base4 = round_up(now_ns(bench) + 6 * US, 1 * US);
  install(bench, port, base4, 5000, {entry(0xEF, 5000)});
  run_until_time(bench, base4 + 200);
  size_t before = bench.deliveries.size();
  for (int k = 0; k < 4; k++) bench.send(k % 3, line_frame(priority_frame(k % 3, port, 300, 4, next_payload_id)));
  bench.send(0, line_frame(priority_frame(0, port, 300, 3, next_payload_id)));
  bench.run(3000);
  for (size_t k = before; k < bench.deliveries.size(); k++)
    if (bench.deliveries[k].expected.traffic_class == 4) bench.error("class 4 frame left through a gate never open");

  // a list of GCL_DEPTH entries, class 4 open in the last one only
  int depth = bench.egress.gcl_depth();
  std::vector<EgressGateEntry> full;
  for (int k = 0; k + 1 < depth; k++) full.push_back(entry(static_cast<uint8_t>(0xEF ^ (k & 3)), 100));
  full.push_back(entry(0xFF, 2000));
  int64_t base5 = round_up(now_ns(bench) + 10 * US, 1 * US);
  install(bench, port, base5, static_cast<uint32_t>(100 * (depth - 1) + 2000), full);
  first = bench.deliveries.size();
  bench.settle(DRAIN_LIMIT);
  check_windows(bench, port, first);

  // a list longer than GCL_DEPTH is refused
  write_list(bench, port, base5, 20000, {entry(0xFF, 20000)});
  bench.write(reg::sched(port, reg::ADMIN_LIST_LENGTH), static_cast<uint32_t>(depth + 1));
  bench.write(reg::sched(port, reg::GATE_CTRL), gate::ENABLE | gate::CONFIG_CHANGE);
  if (!(bench.read(reg::sched(port, reg::GATE_STATUS)) & gate::STATUS_ERROR))
    bench.error("a list of GCL_DEPTH + 1 entries was not refused");
  bench.write(reg::sched(port, reg::GATE_STATUS), gate::STATUS_ERROR);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// review case R1: a long frame of an always-open class must not run into the new list's closed window
void r1_phase(Bench &bench, bool preemption) {
  const int port = SCHED_PORT;
  enable_preemption(bench, port, preemption ? 0x08 : 0x00);
  int64_t base = round_up(now_ns(bench) + 8 * US, 1 * US);
  install(bench, port, base, 10000, {entry(0xFF, 10000)});
  run_until_time(bench, base + 500);

  // the new list closes class 3 for 5 us from its swap time
  int64_t next = round_up(now_ns(bench) + 12 * US, 1 * US);
  int64_t swap = install(bench, port, next, 10000, {entry(0xF7, 5000), entry(0xFF, 5000)});
  uint64_t swap_cycle = bench.egress.cycle_at(swap, bench.cycle);
  uint64_t open_cycle = bench.egress.cycle_at(swap + 5000, bench.cycle);

  // enqueued about 200 ns before the swap: 1,500 bytes take 480 ns
  const int length = 1500;
  uint64_t enqueue_target = swap_cycle - 78;
  uint64_t send_cycle = enqueue_target - static_cast<uint64_t>((length + 20) / 8) - 22;
  while (bench.cycle < send_cycle) bench.tick();
  size_t first = bench.deliveries.size();
  uint64_t id = bench.send(0, line_frame(priority_frame(0, port, length, 3, next_payload_id)));
  bench.settle(DRAIN_LIMIT);
  const Delivery *delivery = bench.delivery(id);
  check_windows(bench, port, first);
  if (!delivery) return;
  int64_t lead = static_cast<int64_t>(swap_cycle) - static_cast<int64_t>(delivery->expected.enqueue_cycle);
  printf("R1 with preemption %s: enqueued %lld cycles before the swap, started %lld cycles after class 3 reopened\n",
         preemption ? "on" : "off", static_cast<long long>(lead),
         static_cast<long long>(delivery->start_cycle) - static_cast<long long>(open_cycle));
  if (delivery->start_cycle < swap_cycle && delivery->end_cycle > swap_cycle)
    bench.error("R1: class 3 frame ran across the swap into the closed window");
}

void test_sched_r1(Bench &bench) {
  start(bench);
  r1_phase(bench, false);
  r1_phase(bench, true);
  bench.write(reg::sched(SCHED_PORT, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// review case S3: a frame selected while its gate is open waits behind an express frame past the close
void test_sched_s3(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  // class 2 is preemptable but preemption is off, so the two MACs take turns at frame boundaries
  bench.write(reg::port(port, reg::PREEMPT_CLASSES), 0x04);
  int64_t base = round_up(now_ns(bench) + 10 * US, 1 * US);
  int64_t swap = install(bench, port, base, 10000, {entry(0xFF, 3000), entry(0xFB, 2000), entry(0xFF, 5000)});
  size_t first = bench.deliveries.size();
  for (int round = 0; round < 3; round++) {
    int64_t close = swap + round * 10 * US + 3000;
    // the express frame (640 ns) starts about 500 ns before class 2 closes
    uint64_t close_cycle = bench.egress.cycle_at(close, bench.cycle);
    uint64_t express_send = close_cycle - 195 - 250 - 30 + static_cast<uint64_t>(round * 8);
    while (bench.cycle < express_send) bench.tick();
    bench.send(0, line_frame(priority_frame(0, port, 2000, 6, next_payload_id)));
    bench.run(250 + 20);
    bench.send(1, line_frame(priority_frame(1, port, 200, 2, next_payload_id)));
    bench.settle(DRAIN_LIMIT);
  }
  int violations = check_windows(bench, port, first);
  printf("S3: %d frames started or ran in a closed window\n", violations);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// review case S2: a time set of -37 s or +37 s while lists run
void test_sched_time_jump(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const int64_t epoch = 100 * SECOND;

  // put the time at 100 s, then run a list based there
  bench.write(reg::TIME_SET_NS, 0);
  bench.write(reg::TIME_SET_SEC_LO, 100);
  bench.write(reg::TIME_SET_SEC_HI, 0);
  bench.write(reg::TIME_CMD, 1);
  bench.run(10);
  int64_t base = epoch + round_up(now_ns(bench) - epoch + 10 * US, 10 * US);
  install(bench, port, base, 10000, {entry(0x03, 4000), entry(0x05, 6000)});
  run_until_time(bench, base + 1 * US);

  size_t first = bench.deliveries.size();
  for (int64_t jump : {-37 * SECOND, 37 * SECOND}) {
    // steady traffic in class 0 (always open) and class 1 and 2 (alternating)
    for (int k = 0; k < 12; k++) {
      int from = k % 3;
      bench.send(from, line_frame(priority_frame(from, port, 400, k % 3, next_payload_id)));
    }
    bench.run(600);
    int64_t target = now_ns(bench) + jump;
    bench.write(reg::TIME_SET_NS, static_cast<uint32_t>(target % SECOND));
    bench.write(reg::TIME_SET_SEC_LO, static_cast<uint32_t>(target / SECOND));
    bench.write(reg::TIME_CMD, 1);
    size_t before = bench.deliveries.size();
    for (int k = 0; k < 24; k++) {
      int from = k % 3;
      bench.send(from, line_frame(priority_frame(from, port, 400, k % 3, next_payload_id)));
    }
    bench.settle(DRAIN_LIMIT);
    int class1 = 0;
    for (size_t k = before; k < bench.deliveries.size(); k++) class1 += bench.deliveries[k].expected.traffic_class == 1;
    printf("time set by %+lld s: %zu frames after it, %d of class 1\n", static_cast<long long>(jump / SECOND),
           bench.deliveries.size() - before, class1);
    if (class1 == 0) bench.error("class 1 frames stopped after the time set");
  }
  int violations = check_windows(bench, port, first);
  printf("S2: %zu frames checked, %d violations\n", bench.deliveries.size() - first, violations);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// credit-based shaping: the realized rate of a shaped class under overload equals its idle slope

struct RateWindow {
  uint64_t read_cycle = 0;
  int64_t credit = 0;
  size_t deliveries = 0;
};

// reads the class's credit right after one of its frames ends, when none of its beats is in flight
RateWindow credit_after_frame(Bench &bench, int port, int traffic_class, int frames) {
  int seen = 0;
  size_t checked = bench.deliveries.size();
  while (seen < frames) {
    bench.tick();
    for (; checked < bench.deliveries.size(); checked++)
      seen += bench.deliveries[checked].expected.port == port &&
              bench.deliveries[checked].expected.traffic_class == traffic_class;
  }
  RateWindow window;
  window.deliveries = bench.deliveries.size();
  window.credit = static_cast<int32_t>(bench.read(reg::sched(port, reg::CREDIT + 4 * traffic_class)));
  window.read_cycle = bench.axil.address_cycle;
  return window;
}

void check_rate(Bench &bench, int port, int traffic_class, uint32_t idle_slope, int frames) {
  RateWindow first = credit_after_frame(bench, port, traffic_class, 2);
  RateWindow last = credit_after_frame(bench, port, traffic_class, frames);
  double bits = 0;
  int counted = 0;
  for (size_t k = first.deliveries; k < last.deliveries; k++) {
    const Delivery &delivery = bench.deliveries[k];
    if (delivery.expected.port != port || delivery.expected.traffic_class != traffic_class) continue;
    bits += 8.0 * (delivery.expected.data.size() + 24);
    counted++;
  }
  double cycles = static_cast<double>(last.read_cycle - first.read_cycle);
  double expected = idle_slope / 65536.0 * cycles;
  double realized = bits + static_cast<double>(last.credit - first.credit);
  double error = (realized - expected) / expected;
  printf("class %d: %d frames over %.0f cycles, %.0f bits sent and %+lld bits of credit against %.0f at the idle slope "
         "(%+.3f%%)\n",
         traffic_class, counted, cycles, bits, static_cast<long long>(last.credit - first.credit), expected,
         100 * error);
  if (error > 0.005 || error < -0.005)
    bench.error("class " + std::to_string(traffic_class) + " realized rate off its idle slope by " +
                std::to_string(100 * error) + "%");
}

void test_sched_cbs(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const uint32_t quarter = 16u << 16;
  const uint32_t tenth = static_cast<uint32_t>(6.4 * 65536);
  for (int traffic_class : {5, 6}) {
    bench.write(reg::sched(port, reg::HI_CREDIT + 4 * traffic_class), 0xFFFFFF);
    bench.write(reg::sched(port, reg::LO_CREDIT + 4 * traffic_class), 0xFFFFFF);
  }
  bench.write(reg::sched(port, reg::IDLE_SLOPE + 4 * 5), gate::CBS_ENABLE | quarter);
  bench.write(reg::sched(port, reg::IDLE_SLOPE + 4 * 6), gate::CBS_ENABLE | tenth);

  // class 5 alone, offered the whole line rate
  for (int k = 0; k < 20; k++) bench.send(0, line_frame(priority_frame(0, port, 1000, 5, next_payload_id)));
  check_rate(bench, port, 5, quarter, 16);
  bench.settle(DRAIN_LIMIT);
  int32_t credit = static_cast<int32_t>(bench.read(reg::sched(port, reg::CREDIT + 4 * 5)));
  printf("class 5 credit after its queue emptied: %d bits\n", credit);
  if (credit > 0) bench.error("class 5 credit positive with its queue empty");

  // each shaped class offered the whole line rate from its own port, and class 1 filling what is left
  for (int k = 0; k < 24; k++) {
    bench.send(0, line_frame(priority_frame(0, port, 1000, 5, next_payload_id)));
    for (int j = 0; j < 3; j++) bench.send(1, line_frame(priority_frame(1, port, 300, 6, next_payload_id)));
    bench.send(2, line_frame(priority_frame(2, port, 1000, 1, next_payload_id)));
  }
  check_rate(bench, port, 5, quarter, 18);
  check_rate(bench, port, 6, tenth, 20);
  bench.finish(DRAIN_LIMIT);
}

// strict priority with a shaped class and gates together
void test_sched_priority(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  const uint32_t quarter = 16u << 16;
  bench.write(reg::sched(port, reg::HI_CREDIT + 4 * 5), 0xFFFFFF);
  bench.write(reg::sched(port, reg::LO_CREDIT + 4 * 5), 0xFFFFFF);
  bench.write(reg::sched(port, reg::IDLE_SLOPE + 4 * 5), gate::CBS_ENABLE | quarter);
  int64_t base = round_up(now_ns(bench) + 10 * US, 1 * US);
  install(bench, port, base, 10000, {entry(0xFF, 6000), entry(0x7F, 4000)});
  run_until_time(bench, base);
  size_t first = bench.deliveries.size();
  for (int k = 0; k < 30; k++) {
    bench.send(0, line_frame(priority_frame(0, port, 600, 7, next_payload_id)));
    bench.send(1, line_frame(priority_frame(1, port, 800, 5, next_payload_id)));
    bench.send(2, line_frame(priority_frame(2, port, 500, k % 2 ? 2 : 0, next_payload_id)));
  }
  bench.settle(DRAIN_LIMIT);
  check_windows(bench, port, first);

  // a frame passes a waiting higher class only while that class is gated or out of credit
  int passes = 0;
  std::vector<const Delivery *> frames;
  for (size_t k = first; k < bench.deliveries.size(); k++)
    if (bench.deliveries[k].expected.port == port) frames.push_back(&bench.deliveries[k]);
  for (const Delivery *passed : frames) {
    for (const Delivery *waiting : frames) {
      if (waiting->expected.traffic_class <= passed->expected.traffic_class) continue;
      if (waiting->expected.traffic_class == 5) continue;
      uint64_t ready = waiting->expected.enqueue_cycle + TX_START_BOUND;
      if (ready >= passed->start_cycle || waiting->start_cycle <= passed->start_cycle) continue;
      // the waiting class had its gate open with room for the passing frame's whole time
      bool open = true;
      for (uint64_t cycle = ready; cycle <= passed->end_cycle && open; cycle += 4)
        open = bench.egress.open(port, waiting->expected.traffic_class, cycle);
      if (open && passes++ < 5)
        bench.error("class " + std::to_string(passed->expected.traffic_class) + " frame at cycle " +
                    std::to_string(passed->start_cycle) + " passed a waiting class " +
                    std::to_string(waiting->expected.traffic_class) + " frame with its gate open");
    }
  }
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// Set-And-Hold-MAC stops preemptable frames at a fragment boundary until Set-And-Release-MAC
void test_sched_hold(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  enable_preemption(bench, port, 0x03);
  bench.egress.hold_tracked[port] = true;
  int64_t base = round_up(now_ns(bench) + 10 * US, 1 * US);
  // every gate stays open, so only the hold stops the preemptable MAC
  int64_t swap = install(bench, port, base, 8000,
                         {entry(0xFF, 2000, GATE_HOLD), entry(0xFF, 6000, GATE_RELEASE)});
  // two ports keep the preemptable MAC busy for two list cycles after the swap
  run_until_time(bench, swap - 1 * US);
  for (int k = 0; k < 36; k++) bench.send(k % 2, line_frame(priority_frame(k % 2, port, 1500, 1, next_payload_id)));
  for (int k = 0; k < 10; k++) {
    bench.run(300);
    bench.send(2, line_frame(priority_frame(2, port, 64, 6, next_payload_id)));
  }
  run_until_time(bench, swap + 8 * US + 3 * US);
  uint32_t gate_status = bench.read(reg::sched(port, reg::GATE_STATUS));
  uint32_t status = mm_status(bench, port);
  bool hold_now = bench.egress.gate_at(port, bench.cycle).hold;
  if (static_cast<bool>(gate_status & gate::STATUS_HOLD) != hold_now || static_cast<bool>(status & mm::STATUS_HOLD) != hold_now)
    bench.error("GATE_STATUS " + std::to_string(gate_status) + " and MM_STATUS " + std::to_string(status) +
                " disagree with the hold of the running entry");
  bench.settle(DRAIN_LIMIT);

  // no fragment of a preemptable frame starts while the hold is in effect
  int held_starts = 0;
  int cut_by_hold = 0;
  for (const MmFragment &fragment : bench.mm_receivers[port].log) {
    if (fragment.kind != 'S' && fragment.kind != 'C') continue;
    uint64_t at = fragment.start_cycle - mm::IDLE_LINE_START;
    GatePosition position = bench.egress.gate_at(port, at);
    GatePosition earlier = bench.egress.gate_at(port, at > 40 ? at - 40 : 0);
    if (position.hold && earlier.hold && held_starts++ < 5)
      bench.error("preemptable fragment started at cycle " + std::to_string(fragment.start_cycle) +
                  " while the MAC was held");
    if (!fragment.final && bench.egress.gate_at(port, fragment.end_cycle).hold) cut_by_hold++;
  }
  printf("hold: %d fragments ended while the hold was in effect\n", cut_by_hold);
  if (cut_by_hold == 0) bench.error("no preemptable frame was stopped by the hold");
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.egress.hold_tracked[port] = false;
  bench.finish(DRAIN_LIMIT);
}

// the transmission overrun counter: a preemptable frame delayed by express frames past its class's close
void test_sched_overrun(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  enable_preemption(bench, port, 0x02);
  int64_t base = round_up(now_ns(bench) + 10 * US, 1 * US);
  int64_t swap = install(bench, port, base, 10000, {entry(0xFF, 4000), entry(0xFD, 6000)});
  size_t first = bench.deliveries.size();
  for (int round = 0; round < 2; round++) {
    // a 1,500-byte frame that fits the open window with about 100 ns to spare, then express frames behind it
    uint64_t close_cycle = bench.egress.cycle_at(swap + round * 10 * US + 4000, bench.cycle);
    uint64_t start_target = close_cycle - (guard_duration(1496, 22) + 100) * 100 / 256;
    uint64_t send_cycle = start_target - 190 - 22 - 11;
    while (bench.cycle < send_cycle) bench.tick();
    bench.send(0, line_frame(priority_frame(0, port, 1500, 1, next_payload_id)));
    bench.run(200 + 40);
    for (int k = 0; k < 6; k++) {
      bench.send(1 + k % 2, line_frame(priority_frame(1 + k % 2, port, 64, 6, next_payload_id), 5));
      bench.run(12);
    }
    bench.settle(DRAIN_LIMIT);
  }
  check_windows(bench, port, first, false);
  uint64_t overruns = predicted_overruns(bench, port, first);
  printf("overrun: %llu gate closes on a frame on the line\n", static_cast<unsigned long long>(overruns));
  if (overruns == 0) bench.error("no frame ran past its close, so the overrun counter was not exercised");
  bench.model.add_count(port, TX_OVERRUN, overruns);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// reset in mid-traffic with gates and preemption running, and an access in the first cycle after reset
void test_egress_reset(Bench &bench) {
  start(bench);
  const int port = SCHED_PORT;
  enable_preemption(bench, port, 0x03);
  enable_preemption(bench, 0, 0x03);
  int64_t base = round_up(now_ns(bench) + 10 * US, 1 * US);
  install(bench, port, base, 10000, {entry(0xFF, 6000), entry(0x7F, 4000)});
  run_until_time(bench, base);
  for (int k = 0; k < 10; k++) {
    bench.send(1, line_frame(priority_frame(1, port, 1500, 1, next_payload_id)));
    bench.send(2, line_frame(priority_frame(2, port, 64, 6, next_payload_id), 200));
  }
  std::vector<uint8_t> open = priority_frame(0, 1, 800, PREEMPTABLE_PCP, next_payload_id);
  std::vector<MmPacket> packets = mm_fragments(open, {256}, frame_number++);
  bench.send_preemptable(0, open, {packets[0]}, {}, -1);
  while (!bench.mm_receivers[port].assembling()) bench.tick();
  bench.run(5);
  bench.deliveries.clear();
  bench.reset(12);
  for (auto &receiver : bench.mm_receivers) receiver.clear_log();

  int saved_delay = bench.axil.max_delay;
  bench.axil.max_delay = 0;
  uint32_t status = bench.read(reg::sched(port, reg::GATE_STATUS));
  if (bench.axil.address_cycle != 0) bench.error("read after reset not accepted in the first cycle");
  // no list runs, so every gate reads open
  if (status != 0xFF) bench.error("GATE_STATUS " + std::to_string(status) + " right after reset, expected 255");
  if (bench.read(reg::mm(port, reg::MM_CTRL)) != 0) bench.error("MM_CTRL not zero after reset");
  if (bench.read(reg::mm(port, reg::MM_VERIFY_TIME)) != 10) bench.error("MM_VERIFY_TIME not 10 after reset");
  if (bench.read(reg::sched(port, reg::HI_CREDIT)) != 0xFFFF) bench.error("HI_CREDIT not 0xFFFF after reset");
  bench.axil.max_delay = saved_delay;
  bench.wait_init();
  uint32_t build = bench.read(reg::BUILD);
  bench.egress.set_gcl_depth(1 << ((build >> 24) & 0xFF));
  for (int p = 0; p < NUM_PORTS; p++) bench.add_static(station_mac(p), 1, static_cast<uint16_t>(1u << p));

  // the partner's continuation of the frame open at reset finds no frame open
  enable_preemption(bench, 0, 0x03);
  enable_preemption(bench, port, 0x03);
  bench.send_raw(0, packets[1].line);
  bench.egress.receive_fault(0, MM_SMD_ERR);
  int64_t base2 = round_up(now_ns(bench) + 10 * US, 1 * US);
  install(bench, port, base2, 10000, {entry(0xFF, 6000), entry(0x7F, 4000)});
  size_t first = bench.deliveries.size();
  for (int k = 0; k < 6; k++) {
    bench.send(1, line_frame(priority_frame(1, port, 1500, 1, next_payload_id)));
    bench.send(2, line_frame(priority_frame(2, port, 64, 6, next_payload_id), 200));
  }
  send_fragmented(bench, 0, priority_frame(0, 1, 500, PREEMPTABLE_PCP, next_payload_id), {200});
  bench.settle(DRAIN_LIMIT);
  check_windows(bench, port, first, false);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

// reduced regression for the smallest and largest builds
void test_egress_regression(Bench &bench) {
  start(bench);
  const int port = 1;
  for (int p : {0, port}) enable_preemption(bench, p, PREEMPTABLE_CLASSES);
  int depth = bench.egress.gcl_depth();
  std::vector<EgressGateEntry> full;
  for (int k = 0; k < depth; k++) full.push_back(entry(k % 2 ? 0xFF : 0xBF, 200));
  int64_t base = round_up(now_ns(bench) + 30 * US, 1 * US);
  install(bench, port, base, static_cast<uint32_t>(200 * depth), full);
  run_until_time(bench, base);
  size_t first = bench.deliveries.size();
  for (int k = 0; k < 6; k++) {
    send_fragmented(bench, 0, priority_frame(0, port, 900, PREEMPTABLE_PCP, next_payload_id), {256, 512},
                    {priority_frame(0, port, 64, EXPRESS_PCP, next_payload_id),
                     priority_frame(0, port, 64, 7, next_payload_id)});
    bench.send(2, line_frame(priority_frame(2, port, 64, EXPRESS_PCP, next_payload_id), 100));
  }
  bench.settle(DRAIN_LIMIT);
  check_windows(bench, port, first, false);
  bench.write(reg::sched(port, reg::GATE_CTRL), 0);
  bench.finish(DRAIN_LIMIT);
}

}  // namespace

const std::vector<TopTest> &top_egress_edge_tests();

const std::vector<TopTest> &top_egress_tests() {
  static std::vector<TopTest> tests;
  if (tests.empty()) {
    tests = {
        {"mm_link", test_mm_link, 200000},
        {"mm_verify", test_mm_verify, 100000},
        {"mm_verify_timeout", test_mm_verify_timeout, 100000},
        {"mm_rx_errors", test_mm_rx_errors, 100000},
        {"mm_tx_fault", test_mm_tx_fault, 100000},
        {"mm_preempt_delay", test_mm_preempt_delay, 200000},
        {"mm_min_fragment", test_mm_min_fragment, 200000},
    };
    std::vector<TopTest> sched = {
        {"sched_gates", test_sched_gates, 250000},
        {"sched_r1", test_sched_r1, 150000},
        {"sched_s3", test_sched_s3, 150000},
        {"sched_time_jump", test_sched_time_jump, 150000},
        {"sched_cbs", test_sched_cbs, 200000},
        {"sched_priority", test_sched_priority, 150000},
        {"sched_hold", test_sched_hold, 150000},
        {"sched_overrun", test_sched_overrun, 150000},
        {"egress_reset", test_egress_reset, 200000},
        {"egress_regression", test_egress_regression, 200000},
    };
    tests.insert(tests.end(), sched.begin(), sched.end());
    tests.insert(tests.end(), top_egress_edge_tests().begin(), top_egress_edge_tests().end());
  }
  return tests;
}

}  // namespace nt
