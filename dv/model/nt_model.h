#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "nt_model_buffer.h"
#include "nt_model_stream.h"
#include "nt_model_tc.h"

namespace nt {

constexpr int HOST_PORT = 8;
constexpr int MASK_BITS = 9;
constexpr int NUM_CLASSES = 8;
constexpr int NUM_COUNTERS = 28;
constexpr int RX_REQ_LATENCY = 5;
constexpr int PIPE_LATENCY = 16;
constexpr int ARB_AGE_LIMIT = 16;
constexpr int TX_START_BOUND = 15;
constexpr int PICK_START_LEAD = 4;
constexpr int CHANNEL_QUEUE_DEPTH = 2;
constexpr int LEARN_SKIP_SLOTS = 9;
constexpr int LEARN_VISIBLE_SLOTS = 8;
constexpr uint32_t HOST_PORT_CTRL_RESET = 0x007;
constexpr uint32_t TOTAL_CELLS = 65536;
constexpr int MAC_SETS = 2048;
constexpr int MAC_WAYS = 4;
constexpr int NUM_VIDS = 4096;
constexpr uint32_t CELL_BYTES = 32;
constexpr uint32_t DESCRIPTORS_PER_PORT = 2048;
constexpr int MIN_STORED_LENGTH = 60;
constexpr int TXTS_DEPTH = 16;
constexpr uint32_t NS_PER_SECOND = 1000000000u;
constexpr int ELAPSED_LEAD = 4;

enum Counter {
  RX_FRAMES,
  RX_BYTES,
  RX_FCS_ERR,
  RX_RUNT,
  RX_OVERSIZE,
  RX_CODE_ERR,
  RX_PREAMBLE,
  TX_FRAMES,
  TX_BYTES,
  TX_UNDERRUN,
  DROP_VLAN,
  DROP_NO_BUFFER,
  DROP_ADMISSION,
  DROP_NO_DEST,
  DROP_LINK,
  HOST_TRAP,
  DROP_FILTER,
  DROP_GATE,
  DROP_METER,
  DROP_FRER,
  MM_ASSEMBLY_ERR,
  MM_SMD_ERR,
  MM_ASSEMBLY_OK,
  MM_FRAG_RX,
  MM_FRAG_TX,
  MM_HOLD,
  TX_OVERRUN,
  TC_NO_UPDATE,
};

extern const char *const counter_names[NUM_COUNTERS];

enum Reason { REASON_FORWARDED = 0, REASON_PTP = 1, REASON_LINK_LOCAL = 2, REASON_TABLE = 3 };

// register map
namespace reg {
constexpr uint32_t ID = 0x0000;
constexpr uint32_t BUILD = 0x0004;
constexpr uint32_t STATUS = 0x0008;
constexpr uint32_t SCRATCH = 0x000C;
constexpr uint32_t IRQ_STATUS = 0x0010;
constexpr uint32_t IRQ_ENABLE = 0x0014;
constexpr uint32_t FDB_CTRL = 0x0018;
constexpr uint32_t AGING_PERIOD = 0x001C;
constexpr uint32_t POOL_CELLS = 0x0020;
constexpr uint32_t HEADROOM_CELLS = 0x0024;
constexpr uint32_t TIME_INC_NS = 0x0100;
constexpr uint32_t TIME_INC_FRAC = 0x0104;
constexpr uint32_t TIME_SET_NS = 0x0108;
constexpr uint32_t TIME_SET_SEC_LO = 0x010C;
constexpr uint32_t TIME_SET_SEC_HI = 0x0110;
constexpr uint32_t TIME_ADJUST_NS = 0x0114;
constexpr uint32_t TIME_CMD = 0x0118;
constexpr uint32_t TIME_NS = 0x0120;
constexpr uint32_t TIME_SEC_LO = 0x0124;
constexpr uint32_t TIME_SEC_HI = 0x0128;
constexpr uint32_t TXTS_INFO = 0x0180;
constexpr uint32_t TXTS_NS = 0x0184;
constexpr uint32_t TXTS_SEC_LO = 0x0188;
constexpr uint32_t TXTS_SEC_HI = 0x018C;
constexpr uint32_t TBL_CMD = 0x0200;
constexpr uint32_t TBL_INDEX = 0x0204;
constexpr uint32_t TBL_STATUS = 0x0208;
constexpr uint32_t TBL_DATA0 = 0x0220;
constexpr uint32_t PORT_BASE = 0x1000;
constexpr uint32_t PORT_STRIDE = 0x100;
constexpr uint32_t PORT_CTRL = 0x00;
constexpr uint32_t PORT_VLAN = 0x04;
constexpr uint32_t MAX_FRAME = 0x08;
constexpr uint32_t RX_TS_OFFSET = 0x0C;
constexpr uint32_t TX_TS_OFFSET = 0x10;
constexpr uint32_t PCP_CLASS = 0x14;
constexpr uint32_t PREEMPT_CLASSES = 0x18;
constexpr uint32_t PORT_STATUS = 0x1C;
constexpr uint32_t PORT_MAX_CELLS = 0x20;
constexpr uint32_t CLASS_MIN_CELLS = 0x40;
constexpr uint32_t CLASS_MAX_CELLS = 0x60;
constexpr uint32_t COUNTER_BASE = 0x2000;
constexpr uint32_t COUNTER_STRIDE = 0x100;

constexpr uint32_t port(int p, uint32_t offset) {
  return PORT_BASE + PORT_STRIDE * p + offset;
}
constexpr uint32_t counter(int p, int n) {
  return COUNTER_BASE + COUNTER_STRIDE * p + 8 * n;
}
}  // namespace reg

namespace ctrl {
constexpr uint32_t RX_ENABLE = 1u << 0;
constexpr uint32_t TX_ENABLE = 1u << 1;
constexpr uint32_t LEARN_ENABLE = 1u << 2;
constexpr uint32_t INGRESS_FILTER = 1u << 3;
constexpr int ACCEPT_SHIFT = 4;
constexpr uint32_t TRAP_PTP = 1u << 8;
constexpr uint32_t TRAP_LINK_LOCAL = 1u << 9;
}  // namespace ctrl

enum TableId { TABLE_MAC = 0, TABLE_VLAN = 1 };
enum TableOp { OP_READ = 0, OP_WRITE = 1, OP_ADD = 2, OP_DELETE = 3, OP_LOOKUP = 4, OP_FLUSH = 5 };
enum TableStatus { STATUS_DONE = 0, STATUS_NOT_FOUND = 1, STATUS_FULL = 2, STATUS_BAD_ARG = 3 };

struct PtpTime {
  uint64_t seconds = 0;
  uint32_t nanoseconds = 0;
  bool operator==(const PtpTime &other) const { return seconds == other.seconds && nanoseconds == other.nanoseconds; }
};

// frame as seen at an ingress port, without FCS
struct RxFrame {
  uint64_t id = 0;
  int port = 0;
  std::vector<uint8_t> data;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  uint32_t wire_length = 0;
  bool bad_preamble = false;
  bool code_error = false;
  bool bad_fcs = false;
  bool no_buffer = false;
  bool preemptable = false;
  int fragments = 1;
  // dropped in reassembly: `end_cycle` is the cycle of the delimiter that dropped it
  bool aborted = false;

  // host prefix
  uint16_t directed_mask = 0;
  bool timestamp_request = false;
  uint8_t timestamp_tag = 0;
  bool class_select = false;
  uint8_t class_value = 0;
};

struct TxFrame {
  uint64_t id = 0;
  int port = 0;
  int traffic_class = 0;
  std::vector<uint8_t> data;
  uint64_t pick_cycle = 0;
  uint64_t enqueue_cycle = 0;
  bool preemptable = false;

  // toward the host
  int ingress_port = 0;
  int reason = 0;
  PtpTime ingress_time;

  bool timestamp_request = false;
  uint8_t timestamp_tag = 0;

  // one-step correction, finished when the frame starts on the line
  TcAction tc_action = TcAction::NONE;
  PtpLocation ptp;
  uint64_t ingress_stamp = 0;
};

struct TableResult {
  int status = STATUS_DONE;
  uint32_t index = 0;
  std::array<uint32_t, 8> data{};
  // per-stream tables: the bits of each word the command defines
  std::array<uint32_t, 8> mask{};
};

struct MacEntry {
  bool valid = false;
  uint64_t mac = 0;
  uint16_t vid = 0;
  uint16_t mask = 0;
  bool is_static = false;
  bool hit = false;
  uint64_t last_hit_cycle = 0;
  // written with the hit flag clear, so the first sweep may remove it
  bool written_clear = false;
};

enum class Presence { PRESENT, ABSENT, EITHER };

struct PortConfig {
  uint32_t ctrl = 0x207;
  uint32_t vlan = 0x001;
  uint32_t max_frame = 2000;
  int32_t rx_ts_offset = 0;
  int32_t tx_ts_offset = 0;
  uint32_t pcp_class = 0xFAC688;
  uint32_t preempt_classes = 0;
  uint32_t port_max_cells = 65536;
  std::array<uint32_t, NUM_CLASSES> class_min_cells{};
  std::array<uint32_t, NUM_CLASSES> class_max_cells{};

  int pvid() const { return vlan & 0xFFF; }
  int default_pcp() const { return (vlan >> 12) & 7; }
  int accept_types() const { return (ctrl >> ctrl::ACCEPT_SHIFT) & 3; }
  int class_of(int priority) const { return (pcp_class >> (3 * priority)) & 7; }
};

struct ParsedFrame {
  uint64_t destination = 0;
  uint64_t source = 0;
  bool tagged = false;
  int tag_pcp = 0;
  int tag_dei = 0;
  int tag_vid = 0;
  bool ptp = false;
};

ParsedFrame parse_frame(const std::vector<uint8_t> &data);
uint64_t mac_of(const uint8_t *bytes);
int mac_set(uint64_t mac, int vid);

class Model {
 public:
  explicit Model(int num_ports, const StreamBuild &build = StreamBuild());

  void reset();
  void write_register(uint32_t address, uint32_t data, uint64_t cycle);
  uint32_t register_value(uint32_t address) const;

  void receive(const RxFrame &frame);
  void advance(uint64_t cycle);
  bool idle() const;

  // `cycle` is at or after the command's answer and `start_cycle` the write that started it
  TableResult table_command(int table, int op, uint32_t index, const std::array<uint32_t, 8> &data, uint64_t cycle,
                            uint64_t start_cycle = ~0ull);
  uint64_t time_ns(uint64_t cycle) const;
  Presence mac_presence(uint64_t mac, int vid, uint64_t cycle) const;

  PtpTime time_at(uint64_t cycle) const;
  PtpTime time_with_offset(uint64_t cycle, int32_t offset_ns) const;

  // the frame as it leaves a port whose start character is in `start_cycle`
  std::vector<uint8_t> egress_data(const TxFrame &frame, uint64_t start_cycle) const;
  bool egress_matches(const TxFrame &frame, uint64_t start_cycle, const std::vector<uint8_t> &data) const;
  uint64_t residence(const TxFrame &frame, uint64_t start_cycle) const;
  ElapsedCount elapsed;

  // a copy read whole by its port, which frees its cells in the buffer model
  void delivered(const TxFrame &frame);
  // follows buffer occupancy for admission when set; otherwise the counts are taken as empty
  BufferModel *buffer = nullptr;

  // request queue use as the arbitration sees it, since reset
  struct ArbitrationStats {
    std::vector<size_t> max_depth;
    uint64_t max_wait = 0;
  };
  ArbitrationStats arbitration;

  // called with every request the arbitration picks, before its decision
  std::function<void(const RxFrame &, uint64_t)> on_pick;

  uint64_t counter(int port, int n) const { return counters_[port][n]; }
  void add_count(int port, int n, uint64_t amount = 1) { counters_[port][n] += amount; }
  int num_ports() const { return num_ports_; }
  const PortConfig &port_config(int port) const { return ports_[port]; }
  uint16_t existing_mask() const;
  void set_link_fault(int port, bool fault) { link_fault_[port] = fault; }

  // egress queues the scoreboard matches against, per port and class in enqueue order
  std::deque<TxFrame> expected[MASK_BITS][NUM_CLASSES];
  uint64_t expected_total = 0;
  std::vector<std::string> model_errors;
  StreamModel stream;

 private:
  struct PendingLearn {
    uint64_t slot = 0;
    int index = 0;
    MacEntry entry;
  };
  std::deque<PendingLearn> pending_learns_;
  void apply_learns(uint64_t slot);

  struct Request {
    uint64_t made = 0;
    int channel = 0;
    RxFrame frame;
  };

  struct VlanEntry {
    uint16_t member = 0;
    uint16_t untagged = 0;
  };

  void pick(uint64_t cycle);
  void note_depth(uint64_t cycle);
  void decide(const RxFrame &frame, uint64_t pick_cycle);
  void learn(const RxFrame &frame, const ParsedFrame &parsed, int vid, uint64_t pick_cycle, bool dropped);
  MacEntry *find_entry(uint64_t mac, int vid);
  void expire(uint64_t cycle);
  void enqueue(const RxFrame &frame, const ParsedFrame &parsed, int destination, int vid, int priority, int dei,
               int reason, uint64_t pick_cycle, bool directed, bool &refused, const StreamOutcome &stream);
  std::vector<uint8_t> edit_for_port(const RxFrame &frame, const ParsedFrame &parsed, int port, int vid, int priority,
                                     int dei, const StreamOutcome &stream, size_t *unpadded = nullptr) const;
  void prepare_correction(const RxFrame &frame, TxFrame &out, long shift);
  bool admit(int port, int traffic_class, uint32_t cells) const;
  int rx_error(const RxFrame &frame) const;

  int num_ports_;
  std::array<PortConfig, MASK_BITS> ports_;
  std::array<std::array<uint64_t, NUM_COUNTERS>, MASK_BITS> counters_{};
  std::array<bool, MASK_BITS> link_fault_{};
  std::vector<VlanEntry> vlan_table_;
  std::vector<MacEntry> mac_table_;
  uint32_t fdb_ctrl_ = 3;
  uint32_t aging_period_ = 0x1B48EB58;
  uint32_t pool_cells_ = 61440;
  uint32_t headroom_cells_ = 4096;
  uint32_t scratch_ = 0;
  uint32_t irq_enable_ = 0;

  // time base: value at time_origin_cycle_ in 2^-32 ns, plus the increment a cycle
  uint64_t time_origin_cycle_ = 0;
  uint64_t time_origin_seconds_ = 0;
  unsigned __int128 time_origin_fraction_ = 0;
  uint64_t time_increment_ = (2ull << 32) | 0x8F5C28F6ull;
  uint32_t time_inc_ns_ = 2;
  uint32_t time_inc_frac_ = 0x8F5C28F6;
  uint32_t time_set_ns_ = 0;
  uint32_t time_set_sec_lo_ = 0;
  uint32_t time_set_sec_hi_ = 0;
  uint32_t time_adjust_ns_ = 0;

  std::vector<std::deque<Request>> channels_;
  uint64_t next_pick_cycle_ = 0;
  size_t pending_ = 0;

  // last pipeline slot that wrote each set of the MAC table
  std::vector<uint64_t> set_written_;
  void mark_written(int set, uint64_t slot) { set_written_[set] = slot + 1; }
  bool written_recently(int set, uint64_t slot) const;
};

}  // namespace nt
