#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "nt_model.h"

namespace nt {

constexpr int NUM_NETWORK_PORTS = 8;
constexpr uint32_t CYCLES_PER_MS = 390625;

namespace reg {
constexpr uint32_t SCHED_BASE = 0x8000;
constexpr uint32_t MM_BASE = 0x9000;
constexpr uint32_t UNIT_STRIDE = 0x100;
constexpr uint32_t GATE_CTRL = 0x00;
constexpr uint32_t GATE_STATUS = 0x04;
constexpr uint32_t ADMIN_BASE_NS = 0x08;
constexpr uint32_t ADMIN_BASE_SEC_LO = 0x0C;
constexpr uint32_t ADMIN_BASE_SEC_HI = 0x10;
constexpr uint32_t ADMIN_CYCLE_TIME = 0x14;
constexpr uint32_t ADMIN_CYCLE_EXT = 0x18;
constexpr uint32_t ADMIN_LIST_LENGTH = 0x1C;
constexpr uint32_t GCL_INDEX = 0x20;
constexpr uint32_t GCL_DATA0 = 0x24;
constexpr uint32_t GCL_DATA1 = 0x28;
constexpr uint32_t OPER_CYCLE_TIME = 0x2C;
constexpr uint32_t IDLE_SLOPE = 0x40;
constexpr uint32_t HI_CREDIT = 0x60;
constexpr uint32_t LO_CREDIT = 0x80;
constexpr uint32_t CREDIT = 0xA0;
constexpr uint32_t MM_CTRL = 0x00;
constexpr uint32_t MM_VERIFY_TIME = 0x04;
constexpr uint32_t MM_STATUS = 0x08;

constexpr uint32_t sched(int p, uint32_t offset) {
  return SCHED_BASE + UNIT_STRIDE * p + offset;
}
constexpr uint32_t mm(int p, uint32_t offset) {
  return MM_BASE + UNIT_STRIDE * p + offset;
}
}  // namespace reg

namespace gate {
constexpr uint32_t ENABLE = 1u << 0;
constexpr uint32_t CONFIG_CHANGE = 1u << 1;
constexpr uint32_t STATUS_PENDING = 1u << 8;
constexpr uint32_t STATUS_RUNNING = 1u << 9;
constexpr uint32_t STATUS_ERROR = 1u << 10;
constexpr uint32_t STATUS_HOLD = 1u << 11;
constexpr uint32_t CBS_ENABLE = 1u << 31;
constexpr int64_t SWAP_LEAD_NS = 2048;
constexpr uint32_t MIN_INTERVAL_NS = 32;
constexpr uint32_t MIN_CYCLE_NS = 1024;
constexpr uint32_t MAX_CYCLE_NS = 1000000000;
constexpr int OPEN_TO_PERMIT = 7;
constexpr int SELECT_BYTES = 22;
constexpr int START_BYTES = 12;
constexpr int64_t PICK_LEAD_NS = 18;
constexpr int64_t RUN_LIMIT_NS = (1ll << 31) - 1;
}  // namespace gate

namespace mm {
constexpr uint32_t PREEMPT_ENABLE = 1u << 0;
constexpr uint32_t VERIFY_DISABLE = 1u << 1;
constexpr uint32_t FAST_TIMER = 1u << 8;
constexpr uint32_t FAST_TIMER_CYCLES = 1024;
constexpr int ADD_FRAG_SHIFT = 4;
constexpr uint32_t STATUS_ACTIVE = 1u << 4;
constexpr uint32_t STATUS_HOLD = 1u << 5;
enum VerifyStatus { DISABLED = 0, INITIAL = 1, VERIFYING = 2, SUCCEEDED = 3, FAILED = 4 };
constexpr int VERIFY_LIMIT = 3;
constexpr int IDLE_LINE_START = 4;
}  // namespace mm

enum GateOperation { GATE_SET = 0, GATE_HOLD = 1, GATE_RELEASE = 2 };

struct EgressGateEntry {
  uint8_t gates = 0xFF;
  int operation = GATE_SET;
  uint32_t interval_ns = 0;
};

struct EgressGateList {
  int64_t base_ns = 0;
  int64_t cycle_ns = 0;
  int64_t extension_ns = 0;
  std::vector<EgressGateEntry> entries;
};

struct GatePosition {
  bool running = false;
  int entry = -1;
  uint8_t gates = 0xFF;
  bool hold = false;
  int64_t list_time = 0;
};

// a stretch of cycles in which one list runs; its time is the PTP time in ns less `delta`
struct EgressGateSegment {
  uint64_t from_cycle = 0;
  bool running = false;
  EgressGateList list;
  int64_t delta = 0;
  int64_t start_time = 0;
  int64_t end_time = INT64_MAX;
  bool admin = false;
};

// a frame's duration as the guard band counts it, in ns
int64_t guard_duration(int stored_length, int overhead);

// a frame of a port's preemptable MAC on the line, from the start character of its first mPacket to the
// terminate of its last, in bench cycles
struct LineSpan {
  uint64_t start = 0;
  uint64_t end = 0;
};

// whether the preemptable MAC may hold the line at an express pick, as the line shows it
enum class LineHold { IDLE, HELD, EDGE };

struct MmPort {
  uint32_t ctrl = 0;
  uint32_t verify_time = 10;
  bool enabled() const { return ctrl & mm::PREEMPT_ENABLE; }
  int add_frag_size() const { return (ctrl >> mm::ADD_FRAG_SHIFT) & 3; }
};

struct SchedPort {
  uint32_t gate_ctrl = 0;
  EgressGateList admin;
  uint32_t admin_base_ns = 0;
  uint32_t admin_base_sec_lo = 0;
  uint32_t admin_base_sec_hi = 0;
  uint32_t admin_cycle = 0;
  uint32_t admin_extension = 0;
  uint32_t admin_length = 0;
  uint32_t gcl_index = 0;
  uint32_t gcl_data0 = 0;
  uint32_t gcl_data1 = 0;
  std::vector<EgressGateEntry> admin_entries;
  std::array<uint32_t, NUM_CLASSES> idle_slope{};
  std::array<uint32_t, NUM_CLASSES> hi_credit{};
  std::array<uint32_t, NUM_CLASSES> lo_credit{};
  std::vector<EgressGateSegment> segments;
  bool error = false;
  uint64_t swaps = 0;
};

class EgressModel {
 public:
  EgressModel(Model &model, int num_ports);

  void reset();
  void set_gcl_depth(int depth) { gcl_depth_ = depth; }
  int gcl_depth() const { return gcl_depth_; }
  void before_write(uint32_t address, uint64_t cycle);
  void write_register(uint32_t address, uint32_t data, uint8_t strobe, uint64_t cycle);
  uint32_t register_value(uint32_t address) const;
  void advance(uint64_t cycle);

  void receive(const RxFrame &frame);
  void receive_fault(int port, int counter, uint64_t amount = 1);
  void transmitted(int port, bool preemptable, int fragments);
  void on_verify_seen(int port, char kind, uint64_t cycle);

  int64_t time_ns(uint64_t cycle) const;
  uint64_t cycle_at(int64_t t, uint64_t from) const;
  GatePosition gate_at(int port, uint64_t cycle) const;
  bool open(int port, int traffic_class, uint64_t cycle) const { return gate_at(port, cycle).gates >> traffic_class & 1; }
  bool swap_pending(int port, uint64_t cycle) const;
  // cycle of the first gate change of the class at or after `from`, within `limit` cycles (~0 when none)
  uint64_t next_change(int port, int traffic_class, uint64_t from, bool to_open, uint64_t limit) const;

  // close time G of the class in the cycle and the cycle's time t, both in the running list's ns
  bool close_time(int port, int traffic_class, uint64_t cycle, int64_t &close, int64_t &now) const;
  // the start permit of a frame of `length` bytes as it leaves, offered to its MAC in `cycle`
  bool permit(int port, int traffic_class, int length, uint64_t cycle) const;
  // a head frame of `stored_length` bytes makes its class eligible at a pick in `cycle`; `held` applies the rule of
  // an express class while the port's preemptable MAC may hold the line
  bool eligible(int port, int traffic_class, int stored_length, uint64_t cycle, bool held = false) const;
  bool express_class(int port, int traffic_class) const;

  // The longest wait of an express frame for the preemptable MAC, from its offer to its start, and its P. They
  // follow the port's present MM_CTRL, which counts preemption active only with VERIFY_DISABLE set, and no link
  // fault or verification.
  int preemption_wait_cycles(int port) const;
  int64_t preemption_wait_ns(int port) const;
  // from the frames in `preemptable_line`; a hold of the gate list is not taken into account
  LineHold preemptable_hold(int port, uint64_t pick) const;

  // link fault: the frames queued toward the port are discarded at the head of their queues, except the
  // `on_line` frames of each MAC and the one frame each MAC may hold picked, which are returned
  std::vector<uint64_t> fault_begins(int port, const std::array<int, 2> &on_line);
  void fault_ends(int port);
  // frames held at the fault begin that did not leave after it were discarded
  int fault_settled(int port, const std::vector<uint64_t> &held);

  std::array<MmPort, NUM_NETWORK_PORTS> mm;
  std::array<SchedPort, NUM_NETWORK_PORTS> sched;
  std::array<std::vector<uint64_t>, NUM_NETWORK_PORTS> verify_seen;
  std::array<std::vector<uint64_t>, NUM_NETWORK_PORTS> respond_seen;
  std::array<bool, NUM_NETWORK_PORTS> hold_tracked{};
  // filled by the test from the mPackets seen on the line
  std::array<std::vector<LineSpan>, NUM_NETWORK_PORTS> preemptable_line;
  std::vector<std::string> errors;

 private:
  void config_change(int port, uint64_t cycle);
  void time_jump(uint64_t cycle, int64_t jump);
  GatePosition position(const EgressGateSegment &segment, int64_t list_time) const;
  const EgressGateSegment *segment_at(int port, uint64_t cycle) const;
  void discard(int port, const TxFrame &frame);

  Model &model_;
  int num_ports_;
  int gcl_depth_ = 64;
  std::array<bool, NUM_NETWORK_PORTS> hold_{};
  int64_t time_before_jump_ = 0;
  uint64_t jump_cycle_ = 0;
  // PTP time of every cycle so far, because the model's time base answers only from its last set onward
  std::vector<int64_t> history_;
};

}  // namespace nt
