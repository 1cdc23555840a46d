#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vtb_nt_bridge.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace nt {

namespace {

template <typename Wide>
void put_word(Wide &wide, int index, uint64_t value) {
  wide[2 * index] = static_cast<uint32_t>(value);
  wide[2 * index + 1] = static_cast<uint32_t>(value >> 32);
}

template <typename Wide>
uint64_t get_word(const Wide &wide, int index) {
  return static_cast<uint64_t>(wide[2 * index]) | static_cast<uint64_t>(wide[2 * index + 1]) << 32;
}

template <typename T>
void put_byte(T &value, int index, uint8_t byte) {
  T mask = static_cast<T>(0xFF) << (8 * index);
  value = static_cast<T>((value & ~mask) | (static_cast<T>(byte) << (8 * index)));
}

template <typename T>
uint8_t get_byte(T value, int index) {
  return static_cast<uint8_t>(value >> (8 * index));
}

std::string hex(uint64_t value) {
  char text[32];
  snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

Bench::Bench(VerilatedContext *context, const Options &opts)
    : options(opts),
      model(NUM_PORTS, StreamBuild{NUM_PORTS, STREAM_TABLE_SIZE, METER_COUNT, FRER_HISTORY, GCL_DEPTH}),
      random(opts.seed),
      egress(model, NUM_PORTS),
      context_(context),
      dut_(new Vtb_nt_bridge(context)) {
  for (int port = 0; port < NUM_PORTS; port++) {
    drivers[port].port = port;
    drivers[port].on_end = [this](const GmiiSent &end) { on_gmii_end(end); };
    monitors[port].port = port;
    monitors[port].on_frame = [this](const GmiiReceived &received) {
      on_gmii_frame(received);
      if (!received.underrun)
        loop_receive(received.port, received.data, received.start_cycle, received.end_cycle, false, 1);
    };
    monitors[port].on_error = [this](const std::string &text) { error(text); };
    std::string path = options.out_dir + "/egress_port" + std::to_string(port) + ".pcap";
    if (!monitors[port].capture.open(path)) fatal("cannot write " + path);
    mm_receivers[port].port = port;
    mm_receivers[port].capture = &monitors[port].capture;
    mm_receivers[port].on_frame = [this](const MmReceived &received) { on_mm_frame(received); };
    mm_receivers[port].on_error = [this](const std::string &text) { error(text); };
    mm_receivers[port].on_verify = [this, port](char kind, uint64_t at) {
      egress.on_verify_seen(port, kind, at);
      if (kind != 'V' || !mm_receivers[port].respond) return;
      if (mm_receivers[port].ignore_verifies > 0) {
        mm_receivers[port].ignore_verifies--;
        return;
      }
      send_raw(port, mm_verify_packet(true));
    };
    loop_from[port] = -1;
    strict_priority[port] = true;
  }
  std::string host_path = options.out_dir + "/host_out.pcap";
  if (!host_capture.open(host_path)) fatal("cannot write " + host_path);
  host_in.random = &random;
  host_in.on_last = [this](const HostTxFrame &frame, uint64_t last_cycle, uint64_t first_data_cycle) {
    RxFrame rx = host_frames_[frame.id];
    host_frames_.erase(frame.id);
    rx.end_cycle = last_cycle;
    rx.start_cycle = first_data_cycle;
    host_last_cycle[frame.id] = last_cycle;
    model.receive(rx);
  };
  host_out.random = &random;
  host_out.on_frame = [this](const HostRxFrame &frame) { on_host_frame(frame); };
  host_out.on_error = [this](const std::string &text) { error("cycle " + std::to_string(cycle) + ": " + text); };
  axil.random = &random;

  // The units' resets power up unknown and follow rst_n only RESET_STAGES cycles late, so the checkers are
  // switched on once the first reset has reached the units.
  context_->assertOn(false);
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->eval();
}

Bench::~Bench() {
  dut_->final();
}

// errors

void Bench::error(const std::string &text) {
  errors++;
  if (reported_++ < 40) printf("ERROR %s\n", text.c_str());
}

void Bench::note(const std::string &text) {
  printf("%s\n", text.c_str());
}

void Bench::fatal(const std::string &text) {
  printf("ERROR %s\n", text.c_str());
  printf("FAIL %s (%llu errors)\n", options.test.c_str(), static_cast<unsigned long long>(errors + 1));
  fflush(stdout);
  dut_->final();
  write_coverage();
  std::exit(1);
}

void Bench::write_coverage() {
#if VM_COVERAGE
  context_->coveragep()->write((options.out_dir + "/coverage.dat").c_str());
#endif
}

// clock

void Bench::tick() {
  for (int port = 0; port < NUM_PORTS; port++) {
    uint64_t data = 0x0707070707070707ull;
    uint8_t control = 0xFF;
    if (!in_reset && loop_from[port] >= 0) {
      data = last_txd_[loop_from[port]];
      control = last_txc_[loop_from[port]];
    } else if (!in_reset) {
      drivers[port].drive(cycle, data, control);
    }
    put_word(dut_->gmii_rxd, port, data);
    put_byte(dut_->gmii_rxc, port, control);
  }

  bool valid = false, last = false;
  uint64_t data = 0;
  uint8_t keep = 0;
  if (!in_reset) host_in.drive(valid, data, keep, last);
  dut_->s_axis_tvalid = valid;
  dut_->s_axis_tdata = data;
  dut_->s_axis_tkeep = keep;
  dut_->s_axis_tlast = last;
  // ready is held without a draw while only the reset stages run, so a seed gives the same traffic
  bool ready = !host_backpressure || (in_reset && !rst_low) || host_out.drive_ready();
  dut_->m_axis_tready = ready;

  AxilPins pins;
  if (!in_reset) axil.drive(pins);
  dut_->s_axil_awvalid = pins.awvalid;
  dut_->s_axil_awaddr = static_cast<uint16_t>(pins.awaddr);
  dut_->s_axil_awprot = 0;
  dut_->s_axil_wvalid = pins.wvalid;
  dut_->s_axil_wdata = pins.wdata;
  dut_->s_axil_wstrb = pins.wstrb;
  dut_->s_axil_bready = pins.bready;
  dut_->s_axil_arvalid = pins.arvalid;
  dut_->s_axil_araddr = static_cast<uint16_t>(pins.araddr);
  dut_->s_axil_arprot = 0;
  dut_->s_axil_rready = pins.rready;
  dut_->rst_n = !rst_low;

  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  if (!in_reset) model.advance(cycle);
  for (int port = 0; port < NUM_PORTS; port++) {
    uint64_t txd = get_word(dut_->gmii_txd, port);
    uint8_t txc = get_byte(dut_->gmii_txc, port);
    if (mm_decode[port])
      mm_receivers[port].sample(cycle, txd, txc, in_reset, reset_first_cycle);
    else
      monitors[port].sample(cycle, txd, txc, in_reset, reset_first_cycle);
    last_txd_[port] = in_reset ? 0x0707070707070707ull : txd;
    last_txc_[port] = in_reset ? 0xFF : txc;
  }
  if (!in_reset) egress.advance(cycle);
  if (units_in_reset) {
    if (dut_->s_axis_tready) error("s_axis_tready high during reset");
    if (!reset_first_cycle && dut_->m_axis_tvalid) error("m_axis_tvalid high during reset");
    if (dut_->s_axil_awready || dut_->s_axil_wready || dut_->s_axil_arready)
      error("management port ready during reset");
  } else if (!in_reset) {
    if (dut_->s_axis_tready && first_tready_cycle == ~0ull) first_tready_cycle = cycle;
    host_in.handshake(cycle, dut_->s_axis_tready);
    host_out.sample(cycle, dut_->m_axis_tvalid, ready, dut_->m_axis_tdata, dut_->m_axis_tkeep, dut_->m_axis_tlast);
    axil.sample(cycle, dut_->s_axil_awready, dut_->s_axil_wready, dut_->s_axil_bvalid, dut_->s_axil_bresp,
                dut_->s_axil_arready, dut_->s_axil_rvalid, dut_->s_axil_rdata, dut_->s_axil_rresp);
  }

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  reset_first_cycle = false;
  if (!in_reset) cycle++;
  total_cycles++;
  if (on_tick) on_tick();
  if (total_cycles > watchdog_) fatal("watchdog: test still running after " + std::to_string(watchdog_) + " cycles");
  if (context_->gotFinish())
    fatal("simulation stopped by $finish or a failed assertion at cycle " + std::to_string(cycle) +
          (in_reset ? " in reset" : ""));
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

void Bench::reset(int cycles) {
  int cut_rx = 0, cut_tx = 0;
  for (int port = 0; port < NUM_PORTS; port++) {
    cut_rx += !drivers[port].idle();
    cut_tx += monitors[port].in_frame();
  }
  if (total_cycles > 0)
    printf("reset at cycle %llu: %d receive lines and %d transmit lines busy, host in %s, host out %s\n",
           static_cast<unsigned long long>(cycle), cut_rx, cut_tx, host_in.in_frame() ? "mid-frame" : "idle",
           host_out.in_frame() ? "mid-frame" : "idle");
  in_reset = true;
  for (auto &driver : drivers) driver.abort();
  host_in.abort();
  host_out.abort();
  axil.abort();
  model.reset();
  gmii_frames_.clear();
  host_frames_.clear();
  mm_frames_.clear();
  mm_first_packet_.clear();
  mm_start_cycle_.clear();
  egress.reset();
  expected_timestamps.clear();
  for (int i = 0; i < cycles + RESET_STAGES; i++) {
    rst_low = i < cycles;
    units_in_reset = i >= RESET_STAGES;
    reset_first_cycle = i <= RESET_STAGES;
    if (i == RESET_STAGES) context_->assertOn(true);
    tick();
  }
  rst_low = false;
  units_in_reset = false;
  in_reset = false;
  cycle = 0;
  first_tready_cycle = ~0ull;
}

void Bench::wait_init() {
  uint64_t limit = INIT_CYCLES + 64;
  while (true) {
    uint32_t status = read(reg::STATUS);
    // the read samples STATUS a few cycles after its address is taken
    if (status & 1) {
      if (axil.address_cycle > INIT_CYCLES + 4)
        error("INIT_DONE read set only at cycle " + std::to_string(axil.address_cycle));
      note("INIT_DONE read set at cycle " + std::to_string(axil.address_cycle));
      break;
    }
    if (first_tready_cycle < axil.address_cycle)
      error("s_axis_tready high at cycle " + std::to_string(first_tready_cycle) + " before initialization ended");
    if (axil.address_cycle > INIT_CYCLES + 4)
      fatal("STATUS.INIT_DONE still clear at cycle " + std::to_string(axil.address_cycle));
    if (cycle > limit) fatal("initialization did not end");
    if (cycle + 200 < INIT_CYCLES) run(100);
  }
}

// management port

uint32_t Bench::read(uint32_t address, int expect_response) {
  axil.start_read(address);
  uint64_t started = cycle;
  while (axil.busy()) {
    tick();
    if (cycle - started > 1000) fatal("no read response from " + hex(address));
  }
  if (axil.response != expect_response)
    error("read " + hex(address) + " response " + std::to_string(axil.response) + ", expected " +
          std::to_string(expect_response));
  return axil.read_data;
}

void Bench::write(uint32_t address, uint32_t data, uint8_t strobe, int expect_response) {
  axil.start_write(address, data, strobe);
  uint64_t started = cycle;
  while (axil.busy()) {
    tick();
    if (cycle - started > 1000) fatal("no write response from " + hex(address));
  }
  if (axil.response != expect_response)
    error("write " + hex(address) + " response " + std::to_string(axil.response) + ", expected " +
          std::to_string(expect_response));
  egress.before_write(address, axil.write_cycle);
  if (strobe == 0xF) {
    model.write_register(address, data, axil.write_cycle);
  } else {
    uint32_t merged = model.register_value(address);
    for (int i = 0; i < 4; i++) {
      if (strobe & (1u << i)) merged = (merged & ~(0xFFu << (8 * i))) | (data & (0xFFu << (8 * i)));
    }
    model.write_register(address, merged, axil.write_cycle);
  }
  if (axil.response == AXI_OKAY) egress.write_register(address, data, strobe, axil.write_cycle);

  // a port with the merge sublayer enabled is decoded by mPacket
  uint32_t word = address & ~3u;
  if (word >= reg::MM_BASE && word < reg::mm(NUM_PORTS, 0) && (word - reg::MM_BASE) % reg::UNIT_STRIDE == reg::MM_CTRL) {
    int port = static_cast<int>((word - reg::MM_BASE) / reg::UNIT_STRIDE);
    if (data & mm::PREEMPT_ENABLE) mm_decode[port] = true;
    mm_receivers[port].add_frag_size = egress.mm[port].add_frag_size();
  }
}

uint64_t Bench::read_counter(int port, int n) {
  uint64_t low = read(reg::counter(port, n));
  uint64_t high = read(reg::counter(port, n) + 4);
  return high << 32 | low;
}

bool Bench::irq_pin() const {
  return dut_->irq;
}

TableResult Bench::table(int table_id, int op, uint32_t index, std::array<uint32_t, 8> data, bool compare) {
  for (int i = 0; i < 8; i++) write(reg::TBL_DATA0 + 4 * i, data[i]);
  write(reg::TBL_INDEX, index);
  write(reg::TBL_CMD, 1u << 31 | (op & 7) << 4 | (table_id & 0xF));
  uint64_t start_cycle = axil.write_cycle;
  uint32_t status;
  uint64_t started = cycle;
  do {
    status = read(reg::TBL_STATUS);
    if (cycle - started > 20000) fatal("table command still busy after 20000 cycles");
  } while (status & 1);

  TableResult observed;
  observed.status = (status >> 1) & 3;
  observed.index = status >> 16;
  for (int i = 0; i < 8; i++) observed.data[i] = read(reg::TBL_DATA0 + 4 * i);

  TableResult expected = model.table_command(table_id, op, index, data, cycle, start_cycle);
  if (compare && model.stream.owns_table(table_id)) {
    std::string what =
        "table " + std::to_string(table_id) + " op " + std::to_string(op) + " index " + hex(index);
    if (observed.status != expected.status) {
      error(what + ": status " + std::to_string(observed.status) + ", expected " + std::to_string(expected.status));
    } else if (expected.status == STATUS_DONE) {
      if (observed.index != expected.index)
        error(what + ": result index " + hex(observed.index) + ", expected " + hex(expected.index));
      for (int i = 0; i < 8; i++) {
        if ((observed.data[i] & expected.mask[i]) != (expected.data[i] & expected.mask[i]))
          error(what + ": TBL_DATA" + std::to_string(i) + " " + hex(observed.data[i]) + ", expected " +
                hex(expected.data[i]) + " under mask " + hex(expected.mask[i]));
      }
    }
  } else if (compare) {
    std::string what =
        "table " + std::to_string(table_id) + " op " + std::to_string(op) + " index " + std::to_string(index);
    if (observed.status != expected.status) {
      error(what + ": status " + std::to_string(observed.status) + ", expected " + std::to_string(expected.status));
    } else if (expected.status == STATUS_DONE) {
      bool returns_index = (table_id == TABLE_MAC && (op == OP_ADD || op == OP_LOOKUP || op == OP_DELETE));
      if (returns_index && observed.index != expected.index)
        error(what + ": result index " + std::to_string(observed.index) + ", expected " +
              std::to_string(expected.index));
      // only reads and lookups define the data they return
      int words = 0;
      if (table_id == TABLE_MAC && (op == OP_READ || op == OP_LOOKUP)) words = 3;
      if (table_id == TABLE_VLAN && op == OP_READ) words = 1;
      for (int i = 0; i < words; i++) {
        if (observed.data[i] != expected.data[i])
          error(what + ": TBL_DATA" + std::to_string(i) + " " + hex(observed.data[i]) + ", expected " +
                hex(expected.data[i]));
      }
    }
  }
  return observed;
}

void Bench::add_static(uint64_t mac, int vid, uint16_t mask) {
  std::array<uint32_t, 8> data{};
  data[0] = static_cast<uint32_t>(mac);
  data[1] = static_cast<uint32_t>(mac >> 32 & 0xFFFF) | static_cast<uint32_t>(vid) << 16;
  data[2] = mask | 1u << 16;
  table(TABLE_MAC, OP_ADD, 0, data);
}

void Bench::write_vlan(int vid, uint16_t member, uint16_t untagged) {
  std::array<uint32_t, 8> data{};
  data[0] = member | static_cast<uint32_t>(untagged) << 16;
  table(TABLE_VLAN, OP_WRITE, static_cast<uint32_t>(vid), data);
}

// traffic

uint64_t Bench::send(int port, GmiiFrame frame) {
  frame.id = next_id_++;
  gmii_frames_[frame.id] = frame;
  drivers[port].send(frame);
  return frame.id;
}

uint64_t Bench::send_host(HostTxFrame frame) {
  frame.id = next_id_++;
  RxFrame rx;
  rx.id = frame.id;
  rx.port = HOST_PORT;
  rx.data = frame.data;
  rx.wire_length = static_cast<uint32_t>(frame.data.size());
  rx.directed_mask = frame.directed_mask;
  rx.timestamp_request = frame.timestamp_request;
  rx.timestamp_tag = frame.timestamp_tag;
  rx.class_select = frame.class_select;
  rx.class_value = frame.class_value;
  host_frames_[frame.id] = rx;
  host_in.send(frame);
  return frame.id;
}

uint64_t Bench::send_raw(int port, GmiiFrame frame) {
  frame.id = next_id_++;
  drivers[port].send(frame);
  return frame.id;
}

uint64_t Bench::send_preemptable(int port, const std::vector<uint8_t> &data, std::vector<MmPacket> packets,
                                 const std::map<size_t, std::vector<GmiiFrame>> &express_after, int deliver_at,
                                 bool bad_fcs) {
  uint64_t id = next_id_++;
  int deliver = std::min(deliver_at, static_cast<int>(packets.size()) - 1);
  for (size_t k = 0; k < packets.size(); k++) {
    GmiiFrame &line = packets[k].line;
    line.id = next_id_++;
    if (k == 0) mm_first_packet_[line.id] = id;
    if (static_cast<int>(k) == deliver) {
      RxFrame rx;
      rx.id = id;
      rx.port = port;
      rx.data.assign(data.begin(), data.begin() + static_cast<long>(packets[k].cut));
      rx.wire_length = static_cast<uint32_t>(rx.data.size() + 4);
      rx.preemptable = true;
      rx.fragments = static_cast<int>(k) + 1;
      rx.bad_fcs = bad_fcs;
      mm_frames_[line.id] = rx;
    }
    drivers[port].send(line);
    auto express = express_after.find(k);
    if (express != express_after.end())
      for (const GmiiFrame &frame : express->second) send(port, frame);
  }
  return id;
}

void Bench::on_gmii_end(const GmiiSent &end) {
  auto first = mm_first_packet_.find(end.id);
  if (first != mm_first_packet_.end()) {
    mm_start_cycle_[first->second] = end.start_cycle;
    mm_first_packet_.erase(first);
  }
  auto preemptable = mm_frames_.find(end.id);
  if (preemptable != mm_frames_.end()) {
    RxFrame rx = preemptable->second;
    mm_frames_.erase(preemptable);
    rx.start_cycle = mm_start_cycle_[rx.id];
    rx.end_cycle = end.end_cycle;
    mm_start_cycle_.erase(rx.id);
    GmiiSent whole = end;
    whole.id = rx.id;
    whole.start_cycle = rx.start_cycle;
    sent[rx.id] = whole;
    egress.receive(rx);
    model.receive(rx);
    return;
  }
  auto found = gmii_frames_.find(end.id);
  if (found == gmii_frames_.end()) return;
  const GmiiFrame &frame = found->second;
  sent[end.id] = end;
  RxFrame rx;
  rx.id = end.id;
  rx.port = end.port;
  rx.data = frame.data;
  rx.start_cycle = end.start_cycle;
  rx.end_cycle = end.end_cycle;
  rx.wire_length = static_cast<uint32_t>(frame.data.size() + 4);
  rx.bad_preamble = frame.bad_preamble_index >= 0;
  rx.code_error = frame.error_char_index >= 0 || frame.no_terminate;
  rx.bad_fcs = frame.bad_fcs;
  rx.no_buffer = frame.no_buffer;
  model.receive(rx);
  gmii_frames_.erase(found);
}

bool Bench::traffic_idle() const {
  for (const auto &driver : drivers)
    if (!driver.idle()) return false;
  for (int port = 0; port < NUM_PORTS; port++)
    if (loop_from[port] >= 0 && (monitors[loop_from[port]].in_frame() || mm_receivers[loop_from[port]].in_frame()))
      return false;
  return host_in.idle() && model.idle();
}

bool Bench::match(int port, const std::vector<uint8_t> &data, uint64_t start_cycle, TxFrame &matched,
                  std::string &why) {
  for (int traffic_class = NUM_CLASSES - 1; traffic_class >= 0; traffic_class--) {
    auto &queue = model.expected[port][traffic_class];
    if (!queue.empty() && model.egress_matches(queue.front(), start_cycle, data)) {
      matched = queue.front();
      matched.data = data;
      queue.pop_front();
      return true;
    }
  }
  for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) {
    const auto &queue = model.expected[port][traffic_class];
    for (size_t i = 1; i < queue.size(); i++) {
      if (model.egress_matches(queue[i], start_cycle, data)) {
        why = "out of order in class " + std::to_string(traffic_class) + " (expected frame " +
              std::to_string(queue.front().id) + " first, got frame " + std::to_string(queue[i].id) + ")";
        return false;
      }
    }
  }
  why = "unexpected frame of " + std::to_string(data.size()) + " bytes";
  // the nearest expected frame of the same length, to show which bytes differ
  for (int traffic_class = 0; traffic_class < NUM_CLASSES && why.find("differs") == std::string::npos; traffic_class++) {
    for (const TxFrame &candidate : model.expected[port][traffic_class]) {
      if (candidate.data.size() != data.size()) continue;
      std::vector<uint8_t> wanted = model.egress_data(candidate, start_cycle);
      size_t differ = 0;
      int count = 0;
      for (size_t i = 0; i < data.size(); i++) {
        if (data[i] != wanted[i] && count++ == 0) differ = i;
      }
      if (count > 10) continue;
      char text[96];
      snprintf(text, sizeof(text), ", differs from frame %llu of class %d at byte %zu (%02x, expected %02x)",
               static_cast<unsigned long long>(candidate.id), traffic_class, differ, data[differ], wanted[differ]);
      why += text;
      break;
    }
  }
  if (data.size() >= 14) {
    char text[96];
    snprintf(text, sizeof(text), " (DA %012llx SA %012llx type %02x%02x)",
             static_cast<unsigned long long>(mac_of(&data[0])), static_cast<unsigned long long>(mac_of(&data[6])),
             data[12], data[13]);
    why += text;
  }
  return false;
}

void Bench::on_gmii_frame(const GmiiReceived &received) {
  std::string where = "cycle " + std::to_string(received.end_cycle) + " port " + std::to_string(received.port);
  if (received.underrun) {
    underruns++;
    error(where + ": frame ended by an underrun");
    return;
  }
  TxFrame matched;
  std::string why;
  if (!match(received.port, received.data, received.start_cycle, matched, why)) {
    error(where + ": " + why);
    return;
  }
  model.delivered(matched);
  Delivery delivery;
  delivery.expected = matched;
  delivery.start_cycle = received.start_cycle;
  delivery.end_cycle = received.end_cycle;
  delivery.gap_before = received.gap_before;
  deliveries.push_back(delivery);
  if (on_egress) on_egress(received, matched);
  if (received.start_cycle < matched.enqueue_cycle)
    error(where + ": frame " + std::to_string(matched.id) + " started at " + std::to_string(received.start_cycle) +
          " before its enqueue at " + std::to_string(matched.enqueue_cycle));
  if (matched.timestamp_request) {
    TimestampEntry entry;
    entry.port = received.port;
    entry.tag = matched.timestamp_tag;
    entry.start_cycle = received.start_cycle;
    entry.time = model.time_with_offset(received.start_cycle, model.port_config(received.port).tx_ts_offset);
    expected_timestamps.push_back(entry);
  }
}

void Bench::on_mm_frame(const MmReceived &received) {
  egress.transmitted(received.frame.port, received.preemptable, received.fragments);
  on_gmii_frame(received.frame);
  loop_receive(received.frame.port, received.frame.data, received.frame.start_cycle, received.frame.end_cycle,
               received.preemptable, received.fragments);
}

// the looped receive line carries the transmit characters one cycle later
void Bench::loop_receive(int from, const std::vector<uint8_t> &data, uint64_t start, uint64_t end, bool preemptable,
                         int fragments) {
  for (int port = 0; port < NUM_PORTS; port++) {
    if (loop_from[port] != from) continue;
    RxFrame rx;
    rx.id = next_id_++;
    rx.port = port;
    rx.data = data;
    rx.start_cycle = start + 1;
    rx.end_cycle = end + 1;
    rx.wire_length = static_cast<uint32_t>(data.size() + 4);
    rx.preemptable = preemptable;
    rx.fragments = fragments;
    egress.receive(rx);
    model.receive(rx);
  }
}

void Bench::on_host_frame(const HostRxFrame &received) {
  std::string where = "cycle " + std::to_string(received.end_cycle) + " host";
  host_capture.write(received.data, received.end_cycle * 2560 / 1000);
  TxFrame matched;
  std::string why;
  if (!match(HOST_PORT, received.data, received.end_cycle, matched, why)) {
    error(where + ": " + why);
    return;
  }
  uint64_t word0 = static_cast<uint64_t>(matched.ingress_port & 0xF) |
                   static_cast<uint64_t>(matched.reason & 0xF) << 8 |
                   static_cast<uint64_t>(matched.data.size() & 0xFFFF) << 16 |
                   static_cast<uint64_t>(matched.ingress_time.nanoseconds) << 32;
  uint64_t word1 = matched.ingress_time.seconds & 0xFFFFFFFFFFFFull;
  if (received.word0 != word0 || received.word1 != word1)
    error(where + ": frame " + std::to_string(matched.id) + " prefix " + hex(received.word0) + " " +
          hex(received.word1) + ", expected " + hex(word0) + " " + hex(word1));
  model.delivered(matched);
  Delivery delivery;
  delivery.expected = matched;
  delivery.start_cycle = received.end_cycle;
  delivery.end_cycle = received.end_cycle;
  deliveries.push_back(delivery);
}

void Bench::drain(uint64_t limit) {
  uint64_t started = cycle;
  uint64_t quiet = 0;
  while (quiet < 200) {
    tick();
    bool outstanding = !traffic_idle();
    for (int port = 0; port < MASK_BITS && !outstanding; port++)
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++)
        if (!model.expected[port][traffic_class].empty()) outstanding = true;
    quiet = outstanding ? 0 : quiet + 1;
    if (cycle - started > limit) {
      error("drain: traffic still outstanding after " + std::to_string(limit) + " cycles");
      break;
    }
  }
}

void Bench::settle(uint64_t limit) {
  uint64_t started = cycle;
  auto busy = [this]() {
    if (!traffic_idle()) return true;
    for (int port = 0; port < NUM_PORTS; port++) {
      if (monitors[port].in_frame() || mm_receivers[port].in_frame()) return true;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++)
        if (!model.expected[port][traffic_class].empty()) return true;
    }
    return false;
  };
  while (busy()) {
    tick();
    if (cycle - started > limit) {
      error("traffic still outstanding after " + std::to_string(limit) + " cycles");
      return;
    }
  }
  run(16);
}

// end of test

void Bench::check_counters() {
  for (int port = 0; port < MASK_BITS; port++) {
    if (port >= NUM_PORTS && port != HOST_PORT) continue;
    for (int n = 0; n < NUM_COUNTERS; n++) {
      uint64_t observed = read_counter(port, n);
      uint64_t expected = model.counter(port, n);
      if (observed != expected)
        error("port " + std::to_string(port) + " " + counter_names[n] + " " + std::to_string(observed) + ", expected " +
              std::to_string(expected));
    }
  }
}

// one row of a counter family through the snapshot registers
void Bench::check_family(int family, int row) {
  write(reg::FAMILY_SELECT, static_cast<uint32_t>(family) << 16 | static_cast<uint32_t>(row));
  static const char *const families[] = {"filter", "meter", "recovery", "generator"};
  if (axil.response != AXI_OKAY) return;
  for (int n = 0; n < FAMILY_COUNTERS; n++) {
    uint64_t low = read(reg::FAMILY_COUNT_LO + 8 * n);
    uint64_t high = read(reg::FAMILY_COUNT_LO + 8 * n + 4);
    uint64_t observed = high << 32 | low;
    uint64_t expected = model.stream.family_counter(family, row, n);
    if (observed != expected)
      error(std::string(families[family]) + " " + std::to_string(row) + " counter " + std::to_string(n) + " " +
            std::to_string(observed) + ", expected " + std::to_string(expected));
  }
}

void Bench::finish(uint64_t drain_limit) {
  drain(drain_limit);
  check_counters();
  check_timestamps();
}

const Delivery *Bench::delivery(uint64_t id) const {
  for (auto it = deliveries.rbegin(); it != deliveries.rend(); ++it)
    if (it->expected.id == id) return &*it;
  return nullptr;
}

void Bench::check_timestamps() {
  std::vector<TimestampEntry> observed;
  for (int i = 0; i < 64; i++) {
    uint32_t info = read(reg::TXTS_INFO);
    if (!(info >> 31)) {
      if (info != 0) error("TXTS_INFO of an empty FIFO reads " + hex(info));
      break;
    }
    TimestampEntry entry;
    entry.port = (info >> 8) & 0xF;
    entry.tag = static_cast<uint8_t>(info);
    entry.time.nanoseconds = read(reg::TXTS_NS);
    entry.time.seconds = read(reg::TXTS_SEC_LO) | static_cast<uint64_t>(read(reg::TXTS_SEC_HI) & 0xFFFF) << 32;
    observed.push_back(entry);
  }
  // FIFO order: by start cycle, and ports that start in one cycle in ascending order
  auto earlier = [](const TimestampEntry &a, const TimestampEntry &b) {
    if (a.start_cycle != b.start_cycle) return a.start_cycle < b.start_cycle;
    return a.port < b.port;
  };
  std::sort(expected_timestamps.begin(), expected_timestamps.end(), earlier);
  if (expected_timestamps.size() > TXTS_DEPTH && !(read(reg::IRQ_STATUS) & 2))
    error("IRQ_STATUS bit 1 clear after " + std::to_string(expected_timestamps.size()) + " timestamps");
  size_t count = std::min<size_t>(expected_timestamps.size(), TXTS_DEPTH);
  if (observed.size() != count)
    error("transmit timestamp FIFO held " + std::to_string(observed.size()) + " entries, expected " +
          std::to_string(count));
  for (size_t i = 0; i < std::min(observed.size(), count); i++) {
    const TimestampEntry &want = expected_timestamps[i];
    const TimestampEntry &got = observed[i];
    if (got.port != want.port || got.tag != want.tag || !(got.time == want.time))
      error("timestamp entry " + std::to_string(i) + ": port " + std::to_string(got.port) + " tag " +
            std::to_string(got.tag) + " time " + std::to_string(got.time.seconds) + "." +
            std::to_string(got.time.nanoseconds) + ", expected port " + std::to_string(want.port) + " tag " +
            std::to_string(want.tag) + " time " + std::to_string(want.time.seconds) + "." +
            std::to_string(want.time.nanoseconds));
  }
  expected_timestamps.clear();
}

void Bench::check_captures() {
  std::vector<PcapWriter *> captures;
  for (auto &monitor : monitors) captures.push_back(&monitor.capture);
  captures.push_back(&host_capture);
  for (size_t index = 0; index < captures.size(); index++) {
    PcapWriter *capture = captures[index];
    const std::set<uint64_t> empty;
    const std::set<uint64_t> &cut = index < cut_frames.size() ? cut_frames[index] : empty;
    capture->close();
    if (capture->frames() == 0) continue;
    std::string command = "tshark -n -r '" + capture->path() + "' 2>&1";
    FILE *pipe = popen(command.c_str(), "r");
    if (!pipe) {
      error("cannot run tshark");
      continue;
    }
    char line[4096];
    uint64_t lines = 0;
    uint64_t malformed = 0;
    uint64_t cut_whole = 0;
    std::string first_bad;
    while (fgets(line, sizeof(line), pipe)) {
      if (strstr(line, "Running as user")) continue;
      lines++;
      bool bad = strstr(line, "Malformed") || strstr(line, "Exception") || strstr(line, "tshark:");
      bool cut_line = cut.count(lines) && !strstr(line, "Exception") && !strstr(line, "tshark:");
      if (bad && !cut_line) {
        if (malformed++ == 0) first_bad = line;
      } else if (!bad && cut_line) {
        cut_whole++;
      }
    }
    int status = pclose(pipe);
    if (status != 0) {
      error("tshark exited with status " + std::to_string(status) + " on " + capture->path() +
            (status == 127 << 8 ? " (tshark is missing)" : ""));
    } else if (malformed || cut_whole || lines != capture->frames()) {
      error("tshark on " + capture->path() + ": " + std::to_string(lines) + " lines for " +
            std::to_string(capture->frames()) + " frames, " + std::to_string(malformed) + " malformed, " +
            std::to_string(cut_whole) + " of " + std::to_string(cut.size()) + " cut frames read whole" +
            (first_bad.empty() ? "" : ", first: " + first_bad));
    }
  }
}

// a port picks its next frame when the frame ahead has been read whole, so a waiting frame of a higher class
// may be passed by at most one frame of a lower class that starts after its enqueue
// a higher class that was not eligible while a lower frame was picked and sent is not passed: its gate closed
// before it could have completed, its shaper held it, or the hold stopped its preemptable MAC
bool Bench::priority_excused(const Delivery &waiting, const Delivery &passed) const {
  int port = waiting.expected.port;
  int traffic_class = waiting.expected.traffic_class;
  if (egress.sched[port].idle_slope[traffic_class] & gate::CBS_ENABLE) return true;
  uint64_t duration = waiting.end_cycle - waiting.start_cycle;
  for (uint64_t at = waiting.expected.enqueue_cycle; at <= passed.start_cycle + duration; at++) {
    GatePosition position = egress.gate_at(port, at);
    if (!(position.gates >> traffic_class & 1)) return true;
    if (waiting.expected.preemptable && position.hold) return true;
  }
  return false;
}

// Each MAC of a port picks its next frame once the frame ahead of it on that MAC has started, so a lower class of
// the same MAC starts ahead of a frame enqueued at t only when the frame before it started by t + 4. On a port
// idle at the enqueue no lower frame starts more than 15 cycles after it.
void Bench::check_priority() {
  std::vector<std::vector<const Delivery *>> by_port(NUM_PORTS);
  for (const Delivery &delivery : deliveries) {
    int port = delivery.expected.port;
    if (port < NUM_PORTS && strict_priority[port]) by_port[port].push_back(&delivery);
  }
  uint64_t violations = 0;
  uint64_t overtakes = 0;
  uint64_t excused = 0;
  for (auto &list : by_port) {
    std::sort(list.begin(), list.end(),
              [](const Delivery *a, const Delivery *b) { return a->start_cycle < b->start_cycle; });
    std::vector<const Delivery *> before_on_mac(list.size(), nullptr);
    std::array<const Delivery *, 2> last_on_mac{};
    for (size_t k = 0; k < list.size(); k++) {
      const Delivery *&last = last_on_mac[list[k]->expected.preemptable];
      before_on_mac[k] = last;
      last = list[k];
    }
    for (size_t j = 0; j < list.size(); j++) {
      const Delivery &waiting = *list[j];
      uint64_t enqueue = waiting.expected.enqueue_cycle;
      for (size_t i = 0; i < j; i++) {
        const Delivery &passed = *list[i];
        if (passed.expected.traffic_class > waiting.expected.traffic_class && passed.expected.enqueue_cycle > enqueue)
          overtakes++;
        if (passed.expected.traffic_class >= waiting.expected.traffic_class) continue;
        if (passed.start_cycle <= enqueue) continue;
        bool idle = i == 0 || list[i - 1]->end_cycle < enqueue;
        bool late = idle && passed.start_cycle > enqueue + TX_START_BOUND;
        const Delivery *ahead = before_on_mac[i];
        bool same_mac = passed.expected.preemptable == waiting.expected.preemptable;
        bool picked_late = same_mac && ahead && ahead->start_cycle > enqueue + PICK_START_LEAD;
        if (!late && !picked_late) continue;
        if (priority_excused(waiting, passed)) {
          excused++;
          continue;
        }
        if (violations++ < 5)
          error("port " + std::to_string(passed.expected.port) + ": class " +
                std::to_string(passed.expected.traffic_class) + " frame started at " +
                std::to_string(passed.start_cycle) + " ahead of a class " +
                std::to_string(waiting.expected.traffic_class) + " frame enqueued at " + std::to_string(enqueue) +
                (late ? " on an idle port"
                      : ", behind a frame of its MAC that started at " + std::to_string(ahead->start_cycle)));
      }
    }
  }
  if (overtakes) printf("%llu frames overtaken by a higher class\n", static_cast<unsigned long long>(overtakes));
  if (excused)
    printf("%llu frames passed by a lower class while their own class was gated, shaped or held\n",
           static_cast<unsigned long long>(excused));
}

int Bench::finish() {
  for (int port = 0; port < MASK_BITS; port++) {
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) {
      for (const TxFrame &frame : model.expected[port][traffic_class])
        error("port " + std::to_string(port) + " class " + std::to_string(traffic_class) + ": frame " +
              std::to_string(frame.id) + " from port " + std::to_string(frame.ingress_port) + " never left");
      model.expected[port][traffic_class].clear();
    }
  }
  for (const std::string &text : model.model_errors) error("model: " + text);
  for (const std::string &text : model.stream.errors) error("model: " + text);
  check_priority();
  check_captures();
  printf("%s: %llu cycles, %llu errors\n", options.test.c_str(), static_cast<unsigned long long>(total_cycles),
         static_cast<unsigned long long>(errors));
  printf("%s %s\n", errors ? "FAIL" : "PASS", options.test.c_str());
  fflush(stdout);
  write_coverage();
  return errors ? 1 : 0;
}

}  // namespace nt
