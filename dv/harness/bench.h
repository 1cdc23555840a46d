#pragma once

#include <array>
#include <functional>
#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "axil.h"
#include "axis.h"
#include "gmii.h"
#include "mm_link.h"
#include "nt_model.h"
#include "nt_model_egress.h"

class Vtb_nt_bridge;
class VerilatedContext;

namespace nt {

#ifndef NT_NUM_PORTS
#define NT_NUM_PORTS 8
#endif

#ifndef NT_STREAM_TABLE_SIZE
#define NT_STREAM_TABLE_SIZE 4096
#endif
#ifndef NT_METER_COUNT
#define NT_METER_COUNT 1024
#endif
#ifndef NT_FRER_HISTORY
#define NT_FRER_HISTORY 32
#endif
#ifndef NT_GCL_DEPTH
#define NT_GCL_DEPTH 64
#endif

constexpr int NUM_PORTS = NT_NUM_PORTS;
constexpr int STREAM_TABLE_SIZE = NT_STREAM_TABLE_SIZE;
constexpr int METER_COUNT = NT_METER_COUNT;
constexpr int FRER_HISTORY = NT_FRER_HISTORY;
constexpr int GCL_DEPTH = NT_GCL_DEPTH;
constexpr uint64_t INIT_CYCLES = 528;
// the units enter and leave reset this many cycles after rst_n falls and rises
constexpr int RESET_STAGES = 2;
constexpr int EXPRESS_LATENCY_BOUND = 48;

struct Options {
  std::string test;
  uint64_t seed = 1;
  std::string out_dir = ".";
  std::string cases_dir = "dv/tests/cases/top";
};

// a frame matched at an egress port
struct Delivery {
  TxFrame expected;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  int gap_before = -1;
};

struct TimestampEntry {
  int port = 0;
  uint8_t tag = 0;
  PtpTime time;
  uint64_t start_cycle = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext *context, const Options &options);
  ~Bench();

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  void reset(int cycles);
  void wait_init();
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }

  // management port
  uint32_t read(uint32_t address, int expect_response = AXI_OKAY);
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xF, int expect_response = AXI_OKAY);
  uint64_t read_counter(int port, int n);
  TableResult table(int table, int op, uint32_t index, std::array<uint32_t, 8> data = {}, bool compare = true);
  void add_static(uint64_t mac, int vid, uint16_t mask);
  void write_vlan(int vid, uint16_t member, uint16_t untagged);

  // traffic
  uint64_t send(int port, GmiiFrame frame);
  uint64_t send_host(HostTxFrame frame);
  // `deliver_at` names the packet whose end brings the frame so far to the model (-1 none, past the end the last)
  uint64_t send_preemptable(int port, const std::vector<uint8_t> &data, std::vector<MmPacket> packets,
                            const std::map<size_t, std::vector<GmiiFrame>> &express_after = {}, int deliver_at = 1 << 20,
                            bool bad_fcs = false);
  uint64_t send_raw(int port, GmiiFrame frame);
  void decode_mm(int port, bool on) { mm_decode[port] = on; }
  void loop(int from, int to) { loop_from[to] = from; }
  bool traffic_idle() const;
  void drain(uint64_t limit);
  // until every line is idle and the model expects nothing more, without the quiet time of drain
  void settle(uint64_t limit);

  // end of test
  void check_counters();
  void check_family(int family, int row);
  void check_timestamps();
  // drain within drain_limit cycles, then compare the counters and timestamps with the model
  void finish(uint64_t drain_limit);
  // latest delivery of the frame with this id, or null
  const Delivery *delivery(uint64_t id) const;
  void check_captures();
  void check_priority();
  bool priority_excused(const Delivery &waiting, const Delivery &passed) const;
  int finish();

  // interrupt output after the last clock edge
  bool irq_pin() const;

  void error(const std::string &text);
  void note(const std::string &text);
  [[noreturn]] void fatal(const std::string &text);
  void write_coverage();

  Options options;
  Model model;
  std::mt19937_64 random;
  uint64_t cycle = 0;
  uint64_t total_cycles = 0;
  // from the fall of rst_n until the units leave reset; cycle 0 is the first cycle after it
  bool in_reset = false;
  // the units have not yet reset their outputs
  bool reset_first_cycle = false;
  bool units_in_reset = false;
  bool rst_low = false;
  bool host_backpressure = true;

  std::array<GmiiDriver, NUM_PORTS> drivers;
  std::array<GmiiMonitor, NUM_PORTS> monitors;
  std::array<MmReceiver, NUM_PORTS> mm_receivers;
  std::array<bool, NUM_PORTS> mm_decode{};
  std::array<int, NUM_PORTS> loop_from{};
  // ports whose shapers or gates let a lower class pass are left out of the strict priority check
  std::array<bool, NUM_PORTS> strict_priority{};
  EgressModel egress;
  AxisSource host_in;
  AxisSink host_out;
  AxilMaster axil;
  PcapWriter host_capture;

  // called with every frame matched at a network port, for tests that loop frames back
  std::function<void(const GmiiReceived &, const TxFrame &)> on_egress;
  // called at the end of every cycle, for tests that follow the model's state over time
  std::function<void()> on_tick;

  std::map<uint64_t, GmiiSent> sent;
  std::map<uint64_t, uint64_t> host_last_cycle;
  std::vector<Delivery> deliveries;
  // frame numbers in each port's capture that a test cut short on purpose, which tshark must call malformed
  std::array<std::set<uint64_t>, NUM_PORTS> cut_frames;
  std::vector<TimestampEntry> expected_timestamps;
  uint64_t underruns = 0;
  uint64_t first_tready_cycle = ~0ull;
  uint64_t errors = 0;

 private:
  void on_gmii_end(const GmiiSent &end);
  void on_gmii_frame(const GmiiReceived &received);
  void on_host_frame(const HostRxFrame &received);
  void on_mm_frame(const MmReceived &received);
  void loop_receive(int from, const std::vector<uint8_t> &data, uint64_t start, uint64_t end, bool preemptable,
                    int fragments);
  bool match(int port, const std::vector<uint8_t> &data, uint64_t start_cycle, TxFrame &matched, std::string &why);

  VerilatedContext *context_;
  std::unique_ptr<Vtb_nt_bridge> dut_;
  uint64_t next_id_ = 1;
  uint64_t watchdog_ = 2000000;
  std::map<uint64_t, GmiiFrame> gmii_frames_;
  std::map<uint64_t, RxFrame> host_frames_;
  std::map<uint64_t, RxFrame> mm_frames_;
  std::map<uint64_t, uint64_t> mm_first_packet_;
  std::map<uint64_t, uint64_t> mm_start_cycle_;
  std::array<uint64_t, NUM_PORTS> last_txd_{};
  std::array<uint8_t, NUM_PORTS> last_txc_{};
  int reported_ = 0;
};

}  // namespace nt
