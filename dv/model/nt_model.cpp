#include "nt_model.h"

#include <algorithm>
#include <cstdio>

namespace nt {

const char *const counter_names[NUM_COUNTERS] = {
    "RX_FRAMES",      "RX_BYTES",     "RX_FCS_ERR", "RX_RUNT",     "RX_OVERSIZE", "RX_CODE_ERR",
    "RX_PREAMBLE",    "TX_FRAMES",    "TX_BYTES",   "TX_UNDERRUN", "DROP_VLAN",   "DROP_NO_BUFFER",
    "DROP_ADMISSION", "DROP_NO_DEST", "DROP_LINK",  "HOST_TRAP",   "DROP_FILTER", "DROP_GATE",
    "DROP_METER",     "DROP_FRER",    "MM_ASSEMBLY_ERR", "MM_SMD_ERR", "MM_ASSEMBLY_OK", "MM_FRAG_RX",
    "MM_FRAG_TX",     "MM_HOLD",      "TX_OVERRUN", "TC_NO_UPDATE",
};

namespace {

constexpr uint16_t ETHERTYPE_CTAG = 0x8100;
constexpr uint16_t ETHERTYPE_STAG = 0x88A8;
constexpr uint16_t ETHERTYPE_PTP = 0x88F7;
constexpr uint16_t ETHERTYPE_IPV4 = 0x0800;
constexpr uint16_t ETHERTYPE_IPV6 = 0x86DD;
constexpr int IP_PROTOCOL_UDP = 17;
constexpr uint16_t PTP_EVENT_PORT = 319;
constexpr uint16_t PTP_GENERAL_PORT = 320;
constexpr uint64_t LINK_LOCAL_BASE = 0x0180C2000000ull;

uint16_t be16(const std::vector<uint8_t> &data, size_t offset) {
  if (offset + 2 > data.size()) return 0;
  return static_cast<uint16_t>(data[offset] << 8 | data[offset + 1]);
}

bool is_udp_ptp(const std::vector<uint8_t> &data, size_t offset, uint16_t ethertype) {
  size_t udp = 0;
  if (ethertype == ETHERTYPE_IPV4) {
    if (offset + 20 > data.size() || (data[offset] >> 4) != 4) return false;
    if (data[offset + 9] != IP_PROTOCOL_UDP) return false;
    udp = offset + 4 * (data[offset] & 0xF);
  } else if (ethertype == ETHERTYPE_IPV6) {
    if (offset + 40 > data.size() || (data[offset] >> 4) != 6) return false;
    if (data[offset + 6] != IP_PROTOCOL_UDP) return false;
    udp = offset + 40;
  } else {
    return false;
  }
  uint16_t port = be16(data, udp + 2);
  return udp + 8 <= data.size() && (port == PTP_EVENT_PORT || port == PTP_GENERAL_PORT);
}

}  // namespace

uint64_t mac_of(const uint8_t *bytes) {
  uint64_t mac = 0;
  for (int i = 0; i < 6; i++) mac = mac << 8 | bytes[i];
  return mac;
}

int mac_set(uint64_t mac, int vid) {
  uint64_t key = (static_cast<uint64_t>(vid & 0xFFF) << 48) | (mac & 0xFFFFFFFFFFFFull);
  int set = 0;
  for (int bit = 0; bit < 60; bit += 11) set ^= static_cast<int>((key >> bit) & 0x7FF);
  return set;
}

// model choice: the PTP check looks through one S-tag and one C-tag
ParsedFrame parse_frame(const std::vector<uint8_t> &data) {
  ParsedFrame parsed;
  if (data.size() < 14) return parsed;
  parsed.destination = mac_of(&data[0]);
  parsed.source = mac_of(&data[6]);

  size_t offset = 12;
  uint16_t ethertype = be16(data, offset);
  if (ethertype == ETHERTYPE_CTAG) {
    uint16_t tci = be16(data, offset + 2);
    parsed.tagged = true;
    parsed.tag_pcp = tci >> 13;
    parsed.tag_dei = (tci >> 12) & 1;
    parsed.tag_vid = tci & 0xFFF;
  }
  if (ethertype == ETHERTYPE_STAG) {
    offset += 4;
    ethertype = be16(data, offset);
  }
  if (ethertype == ETHERTYPE_CTAG) {
    offset += 4;
    ethertype = be16(data, offset);
  }
  parsed.ptp = ethertype == ETHERTYPE_PTP || is_udp_ptp(data, offset + 2, ethertype);
  return parsed;
}

Model::Model(int num_ports, const StreamBuild &build) : stream(build), num_ports_(num_ports) {
  reset();
}

void Model::reset() {
  for (auto &port : ports_) {
    port = PortConfig();
    port.class_min_cells.fill(0);
    port.class_max_cells.fill(65536);
  }
  ports_[HOST_PORT].ctrl = HOST_PORT_CTRL_RESET;
  for (auto &row : counters_) row.fill(0);
  link_fault_.fill(false);
  vlan_table_.assign(NUM_VIDS, VlanEntry());
  uint16_t network = existing_mask() & 0xFF;
  vlan_table_[1].member = network;
  vlan_table_[1].untagged = network;
  mac_table_.assign(MAC_SETS * MAC_WAYS, MacEntry());
  fdb_ctrl_ = 3;
  aging_period_ = 0x1B48EB58;
  pool_cells_ = 61440;
  headroom_cells_ = 4096;
  scratch_ = 0;
  irq_enable_ = 0;

  time_origin_cycle_ = 0;
  time_origin_seconds_ = 0;
  time_origin_fraction_ = 0;
  time_inc_ns_ = 2;
  time_inc_frac_ = 0x8F5C28F6;
  time_increment_ = (static_cast<uint64_t>(time_inc_ns_) << 32) | time_inc_frac_;
  time_set_ns_ = time_set_sec_lo_ = time_set_sec_hi_ = time_adjust_ns_ = 0;
  elapsed.reset(time_increment_);

  channels_.assign(2 * num_ports_ + 1, std::deque<Request>());
  arbitration.max_depth.assign(channels_.size(), 0);
  arbitration.max_wait = 0;
  next_pick_cycle_ = 0;
  pending_ = 0;
  set_written_.assign(MAC_SETS, 0);
  pending_learns_.clear();
  stream.reset();
  if (buffer) buffer->reset();
  for (auto &port : expected)
    for (auto &queue : port) queue.clear();
  expected_total = 0;
}

uint16_t Model::existing_mask() const {
  return static_cast<uint16_t>(((1u << num_ports_) - 1) | (1u << HOST_PORT));
}

// time base

PtpTime Model::time_at(uint64_t cycle) const {
  return time_with_offset(cycle, 0);
}

uint64_t Model::time_ns(uint64_t cycle) const {
  PtpTime time = time_at(cycle);
  return time.seconds * NS_PER_SECOND + time.nanoseconds;
}

PtpTime Model::time_with_offset(uint64_t cycle, int32_t offset_ns) const {
  unsigned __int128 elapsed = static_cast<unsigned __int128>(cycle - time_origin_cycle_) * time_increment_;
  unsigned __int128 total = time_origin_fraction_ + elapsed;
  uint64_t total_ns = static_cast<uint64_t>(total >> 32);
  int64_t nanoseconds = static_cast<int64_t>(total_ns % NS_PER_SECOND) + offset_ns;
  int64_t seconds = static_cast<int64_t>(time_origin_seconds_ + total_ns / NS_PER_SECOND);
  while (nanoseconds < 0) {
    nanoseconds += NS_PER_SECOND;
    seconds--;
  }
  while (nanoseconds >= static_cast<int64_t>(NS_PER_SECOND)) {
    nanoseconds -= NS_PER_SECOND;
    seconds++;
  }
  PtpTime time;
  time.seconds = static_cast<uint64_t>(seconds) & 0xFFFFFFFFFFFFull;
  time.nanoseconds = static_cast<uint32_t>(nanoseconds);
  return time;
}

// registers

void Model::write_register(uint32_t address, uint32_t data, uint64_t cycle) {
  address &= ~3u;
  if (stream.owns(address)) {
    stream.write_register(address, data, cycle);
    return;
  }
  if (address >= reg::PORT_BASE && address < reg::PORT_BASE + reg::PORT_STRIDE * MASK_BITS) {
    int port = (address - reg::PORT_BASE) / reg::PORT_STRIDE;
    uint32_t offset = (address - reg::PORT_BASE) % reg::PORT_STRIDE;
    if (port != HOST_PORT && port >= num_ports_) return;
    PortConfig &config = ports_[port];
    switch (offset) {
      case reg::PORT_CTRL: config.ctrl = data & 0x33F; break;
      case reg::PORT_VLAN: config.vlan = data & 0x7FFF; break;
      case reg::MAX_FRAME: config.max_frame = data & 0xFFF; break;
      case reg::RX_TS_OFFSET: config.rx_ts_offset = static_cast<int32_t>(data); break;
      case reg::TX_TS_OFFSET: config.tx_ts_offset = static_cast<int32_t>(data); break;
      case reg::PCP_CLASS: config.pcp_class = data & 0xFFFFFF; break;
      case reg::PREEMPT_CLASSES: config.preempt_classes = data & 0xFF; break;
      case reg::PORT_MAX_CELLS: config.port_max_cells = data & 0x1FFFF; break;
      default:
        if (offset >= reg::CLASS_MIN_CELLS && offset < reg::CLASS_MIN_CELLS + 32)
          config.class_min_cells[(offset - reg::CLASS_MIN_CELLS) / 4] = data & 0x1FFFF;
        if (offset >= reg::CLASS_MAX_CELLS && offset < reg::CLASS_MAX_CELLS + 32)
          config.class_max_cells[(offset - reg::CLASS_MAX_CELLS) / 4] = data & 0x1FFFF;
        break;
    }
    return;
  }

  switch (address) {
    case reg::SCRATCH: scratch_ = data; break;
    case reg::IRQ_ENABLE: irq_enable_ = data & 0x1F; break;
    case reg::FDB_CTRL: fdb_ctrl_ = data & 3; break;
    case reg::AGING_PERIOD: aging_period_ = data; break;
    case reg::POOL_CELLS: pool_cells_ = data & 0x1FFFF; break;
    case reg::HEADROOM_CELLS: headroom_cells_ = data & 0x1FFFF; break;
    case reg::TIME_INC_NS:
    case reg::TIME_INC_FRAC: {
      // the new increment is first added in the third cycle after the write
      uint64_t effective = cycle + 2;
      unsigned __int128 total =
          time_origin_fraction_ + static_cast<unsigned __int128>(effective - time_origin_cycle_) * time_increment_;
      PtpTime now = time_at(effective);
      time_origin_cycle_ = effective;
      time_origin_seconds_ = now.seconds;
      time_origin_fraction_ = (static_cast<unsigned __int128>(now.nanoseconds) << 32) | static_cast<uint32_t>(total);
      if (address == reg::TIME_INC_NS)
        time_inc_ns_ = data & 0xFF;
      else
        time_inc_frac_ = data;
      time_increment_ = (static_cast<uint64_t>(time_inc_ns_) << 32) | time_inc_frac_;
      // the elapsed count of a cycle is read four cycles ahead, so it takes the increment four cycles later
      elapsed.set_increment(effective + ELAPSED_LEAD, time_increment_);
      break;
    }
    case reg::TIME_SET_NS: time_set_ns_ = data & 0x3FFFFFFF; break;
    case reg::TIME_SET_SEC_LO: time_set_sec_lo_ = data; break;
    case reg::TIME_SET_SEC_HI: time_set_sec_hi_ = data & 0xFFFF; break;
    case reg::TIME_ADJUST_NS: time_adjust_ns_ = data; break;
    case reg::TIME_CMD: {
      uint64_t effective = cycle + 2;
      uint64_t before = time_ns(effective);
      if (data & 1) {
        time_origin_cycle_ = effective;
        time_origin_seconds_ = (static_cast<uint64_t>(time_set_sec_hi_) << 32) | time_set_sec_lo_;
        time_origin_fraction_ = static_cast<unsigned __int128>(time_set_ns_) << 32;
      }
      if (data & 2) {
        unsigned __int128 elapsed = static_cast<unsigned __int128>(effective - time_origin_cycle_) * time_increment_;
        uint32_t fraction = static_cast<uint32_t>(time_origin_fraction_ + elapsed);
        PtpTime adjusted = time_with_offset(effective, static_cast<int32_t>(time_adjust_ns_));
        time_origin_cycle_ = effective;
        time_origin_seconds_ = adjusted.seconds;
        time_origin_fraction_ = (static_cast<unsigned __int128>(adjusted.nanoseconds) << 32) | fraction;
      }
      if (data & 3) stream.time_changed(before, time_ns(effective));
      break;
    }
    default: break;
  }
}

uint32_t Model::register_value(uint32_t address) const {
  address &= ~3u;
  if (stream.owns(address)) return stream.register_value(address);
  if (address >= reg::PORT_BASE && address < reg::PORT_BASE + reg::PORT_STRIDE * MASK_BITS) {
    int port = (address - reg::PORT_BASE) / reg::PORT_STRIDE;
    uint32_t offset = (address - reg::PORT_BASE) % reg::PORT_STRIDE;
    const PortConfig &config = ports_[port];
    switch (offset) {
      case reg::PORT_CTRL: return config.ctrl;
      case reg::PORT_VLAN: return config.vlan;
      case reg::MAX_FRAME: return config.max_frame;
      case reg::RX_TS_OFFSET: return static_cast<uint32_t>(config.rx_ts_offset);
      case reg::TX_TS_OFFSET: return static_cast<uint32_t>(config.tx_ts_offset);
      case reg::PCP_CLASS: return config.pcp_class;
      case reg::PREEMPT_CLASSES: return config.preempt_classes;
      case reg::PORT_MAX_CELLS: return config.port_max_cells;
      default:
        if (offset >= reg::CLASS_MIN_CELLS && offset < reg::CLASS_MIN_CELLS + 32)
          return config.class_min_cells[(offset - reg::CLASS_MIN_CELLS) / 4];
        if (offset >= reg::CLASS_MAX_CELLS && offset < reg::CLASS_MAX_CELLS + 32)
          return config.class_max_cells[(offset - reg::CLASS_MAX_CELLS) / 4];
        return 0;
    }
  }
  switch (address) {
    case reg::ID: return 0x4E540001;
    case reg::SCRATCH: return scratch_;
    case reg::IRQ_ENABLE: return irq_enable_;
    case reg::FDB_CTRL: return fdb_ctrl_;
    case reg::AGING_PERIOD: return aging_period_;
    case reg::POOL_CELLS: return pool_cells_;
    case reg::HEADROOM_CELLS: return headroom_cells_;
    case reg::TIME_INC_NS: return time_inc_ns_;
    case reg::TIME_INC_FRAC: return time_inc_frac_;
    case reg::TIME_SET_NS: return time_set_ns_;
    case reg::TIME_SET_SEC_LO: return time_set_sec_lo_;
    case reg::TIME_SET_SEC_HI: return time_set_sec_hi_;
    case reg::TIME_ADJUST_NS: return time_adjust_ns_;
    default: return 0;
  }
}

// receive

int Model::rx_error(const RxFrame &frame) const {
  if (frame.port == HOST_PORT) {
    uint32_t length = static_cast<uint32_t>(frame.data.size());
    // a transfer that ends within its prefix is a runt whatever MAX_FRAME holds
    if (length == 0) return RX_RUNT;
    if (length + 4 > ports_[HOST_PORT].max_frame) return RX_OVERSIZE;
    if (length < MIN_STORED_LENGTH) return RX_RUNT;
    return -1;
  }
  if (frame.bad_preamble) return RX_PREAMBLE;
  if (frame.code_error) return RX_CODE_ERR;
  if (frame.wire_length > ports_[frame.port].max_frame) return RX_OVERSIZE;
  if (frame.wire_length < 64) return RX_RUNT;
  if (frame.bad_fcs) return RX_FCS_ERR;
  return -1;
}

void Model::receive(const RxFrame &frame) {
  const PortConfig &config = ports_[frame.port];
  if (frame.port != HOST_PORT && !(config.ctrl & ctrl::RX_ENABLE)) return;

  // under 64 bytes: counted by the first rule that applies, and no request
  int error = rx_error(frame);
  bool short_frame = frame.port == HOST_PORT ? error == RX_RUNT : frame.wire_length < 64;
  if (frame.aborted) short_frame = frame.data.size() < MIN_STORED_LENGTH;
  if (short_frame && frame.aborted) return;
  if (short_frame) {
    counters_[frame.port][error]++;
    return;
  }

  int channel = frame.port == HOST_PORT ? 2 * num_ports_ : 2 * frame.port + (frame.preemptable ? 1 : 0);
  if (buffer) {
    uint32_t cells = static_cast<uint32_t>((frame.data.size() + CELL_BYTES - 1) / CELL_BYTES);
    buffer->receive(frame.id, channel, cells, frame.end_cycle);
  }
  Request request;
  request.made = frame.end_cycle + RX_REQ_LATENCY;
  request.channel = channel;
  request.frame = frame;
  auto &queue = channels_[channel];
  if (!queue.empty() && queue.back().made > request.made)
    model_errors.push_back("requests of channel " + std::to_string(channel) + " out of order");
  queue.push_back(request);
  pending_++;
  if (queue.size() > CHANNEL_QUEUE_DEPTH + 1)
    model_errors.push_back("channel " + std::to_string(channel) + " holds more than two requests");
}

bool Model::idle() const {
  return pending_ == 0;
}

// arbitration: one pick a cycle among the channel heads that are due

void Model::advance(uint64_t cycle) {
  while (next_pick_cycle_ <= cycle) {
    if (pending_ == 0) {
      next_pick_cycle_ = cycle + 1;
      return;
    }
    pick(next_pick_cycle_);
    next_pick_cycle_++;
  }
}

// requests held at the end of a cycle: each is written a cycle before it is made and leaves when picked
void Model::note_depth(uint64_t cycle) {
  for (size_t channel = 0; channel < channels_.size(); channel++) {
    size_t depth = 0;
    for (const Request &request : channels_[channel]) depth += request.made <= cycle + 1;
    arbitration.max_depth[channel] = std::max(arbitration.max_depth[channel], depth);
  }
}

void Model::pick(uint64_t cycle) {
  int chosen = -1;
  int chosen_rule = 4;
  uint64_t chosen_made = 0;
  for (int channel = 0; channel < static_cast<int>(channels_.size()); channel++) {
    if (channels_[channel].empty()) continue;
    const Request &head = channels_[channel].front();
    if (head.made > cycle) continue;
    int rule;
    if (cycle - head.made >= ARB_AGE_LIMIT)
      rule = 1;
    else if (channel < 2 * num_ports_ && channel % 2 == 0)
      rule = 2;
    else
      rule = 3;
    if (rule < chosen_rule || (rule == chosen_rule && head.made < chosen_made)) {
      chosen = channel;
      chosen_rule = rule;
      chosen_made = head.made;
    }
  }
  if (chosen < 0) {
    note_depth(cycle);
    return;
  }
  Request request = channels_[chosen].front();
  channels_[chosen].pop_front();
  note_depth(cycle);
  arbitration.max_wait = std::max(arbitration.max_wait, cycle - request.made);
  pending_--;
  stream.note_pick(cycle);
  if (on_pick) on_pick(request.frame, cycle);
  decide(request.frame, cycle);
  if (buffer) buffer->verdict(request.frame.id);
}

MacEntry *Model::find_entry(uint64_t mac, int vid) {
  int set = mac_set(mac, vid);
  for (int way = 0; way < MAC_WAYS; way++) {
    MacEntry &entry = mac_table_[set * MAC_WAYS + way];
    if (entry.valid && entry.mac == mac && entry.vid == vid) return &entry;
  }
  return nullptr;
}

Presence Model::mac_presence(uint64_t mac, int vid, uint64_t cycle) const {
  int set = mac_set(mac, vid);
  for (int way = 0; way < MAC_WAYS; way++) {
    const MacEntry &entry = mac_table_[set * MAC_WAYS + way];
    if (!entry.valid || entry.mac != mac || entry.vid != vid) continue;
    if (entry.is_static || !(fdb_ctrl_ & 2) || aging_period_ == 0) return Presence::PRESENT;
    uint64_t period = static_cast<uint64_t>(aging_period_) * 256;
    uint64_t age = cycle - entry.last_hit_cycle + (entry.written_clear ? period : 0);
    // a sweep visits the sets one a maintenance slot, so allow one sweep beyond two periods
    if (age < period) return Presence::PRESENT;
    if (age > 2 * period + 2 * MAC_SETS) return Presence::ABSENT;
    return Presence::EITHER;
  }
  return Presence::ABSENT;
}

bool Model::written_recently(int set, uint64_t slot) const {
  uint64_t written = set_written_[set];
  return written != 0 && slot >= written && slot - (written - 1) <= LEARN_SKIP_SLOTS;
}

// model choice: a skipped learn writes nothing and is no pending write; every source hit is a write
void Model::learn(const RxFrame &frame, const ParsedFrame &parsed, int vid, uint64_t pick_cycle, bool dropped) {
  if (frame.port == HOST_PORT) return;
  if (!(fdb_ctrl_ & 1) || !(ports_[frame.port].ctrl & ctrl::LEARN_ENABLE)) return;
  if (parsed.source & 0x010000000000ull) return;

  int set = mac_set(parsed.source, vid);
  uint16_t port_bit = static_cast<uint16_t>(1u << frame.port);
  MacEntry *entry = find_entry(parsed.source, vid);
  // model choice: a source that hits a static entry writes nothing
  if (entry && entry->is_static) return;
  if (written_recently(set, pick_cycle)) return;

  PendingLearn pending;
  pending.slot = pick_cycle;
  if (entry) {
    pending.index = static_cast<int>(entry - mac_table_.data());
    pending.entry = *entry;
  } else {
    int free_way = -1;
    for (int way = 0; way < MAC_WAYS && free_way < 0; way++) {
      if (!mac_table_[set * MAC_WAYS + way].valid) free_way = way;
    }
    if (free_way < 0) return;
    pending.index = set * MAC_WAYS + free_way;
    pending.entry.valid = true;
    pending.entry.mac = parsed.source;
    pending.entry.vid = static_cast<uint16_t>(vid);
  }
  pending.entry.mask = port_bit;
  pending.entry.hit = true;
  pending.entry.last_hit_cycle = pick_cycle;
  pending.entry.written_clear = false;
  // a frame that the filter or gate drops still holds its set for the skip window, but writes nothing
  mark_written(set, pick_cycle);
  if (!dropped) pending_learns_.push_back(pending);
}

// a learn is written late in its slot, so lookups see it from the eighth slot after
void Model::apply_learns(uint64_t slot) {
  while (!pending_learns_.empty() && pending_learns_.front().slot + LEARN_VISIBLE_SLOTS <= slot) {
    const PendingLearn &pending = pending_learns_.front();
    mac_table_[static_cast<size_t>(pending.index)] = pending.entry;
    pending_learns_.pop_front();
  }
}

bool Model::admit(int port, int traffic_class, uint32_t cells) const {
  const PortConfig &config = ports_[port];
  if (buffer) return buffer->admit_copy(port, traffic_class, config, pool_cells_, headroom_cells_);
  // limit: the class, port and pool counts are taken as empty, which holds at the light loads of the tests
  int64_t n = cells;
  int64_t pool_limit = static_cast<int64_t>(TOTAL_CELLS) - headroom_cells_;
  if (n > pool_limit) return false;
  if (n <= config.class_min_cells[traffic_class]) return true;
  return n <= config.class_max_cells[traffic_class] && n <= config.port_max_cells && n <= pool_cells_;
}

std::vector<uint8_t> Model::edit_for_port(const RxFrame &frame, const ParsedFrame &parsed, int port, int vid,
                                          int priority, int dei, const StreamOutcome &stream_outcome,
                                          size_t *unpadded) const {
  bool send_tagged = !(vlan_table_[vid].untagged & (1u << port));
  std::vector<uint8_t> out(frame.data.begin(), frame.data.begin() + 12);
  if (send_tagged) {
    uint16_t tci = static_cast<uint16_t>(priority << 13 | dei << 12 | vid);
    out.push_back(0x81);
    out.push_back(0x00);
    out.push_back(static_cast<uint8_t>(tci >> 8));
    out.push_back(static_cast<uint8_t>(tci));
  }
  size_t rest = parsed.tagged ? 16 : 12;
  out.insert(out.end(), frame.data.begin() + rest, frame.data.end());
  stream.egress_edit(out, port, stream_outcome, send_tagged, send_tagged && !parsed.tagged);
  if (unpadded) *unpadded = out.size();
  if (out.size() < MIN_STORED_LENGTH) out.resize(MIN_STORED_LENGTH, 0);
  return out;
}

// one-step correction

void Model::prepare_correction(const RxFrame &frame, TxFrame &out, long shift) {
  out.ptp = moved(locate_ptp(frame.data), shift);
  out.tc_action = tc_action(out.data, out.ptp);
  if (out.tc_action == TcAction::NONE) return;
  int32_t offset = frame.port == HOST_PORT ? 0 : ports_[frame.port].rx_ts_offset;
  out.ingress_stamp = elapsed_stamp(elapsed.at(frame.start_cycle), offset);
}

uint64_t Model::residence(const TxFrame &frame, uint64_t start_cycle) const {
  return tc_residence(frame.ingress_stamp, elapsed_stamp(elapsed.at(start_cycle), 0), ports_[frame.port].tx_ts_offset);
}

bool Model::egress_matches(const TxFrame &frame, uint64_t start_cycle, const std::vector<uint8_t> &data) const {
  if (frame.tc_action == TcAction::NONE || frame.tc_action == TcAction::UDP_NO_UPDATE) return frame.data == data;
  return frame.data.size() == data.size() && egress_data(frame, start_cycle) == data;
}

std::vector<uint8_t> Model::egress_data(const TxFrame &frame, uint64_t start_cycle) const {
  if (frame.tc_action == TcAction::NONE || frame.tc_action == TcAction::UDP_NO_UPDATE) return frame.data;
  std::vector<uint8_t> data = frame.data;
  tc_patch(data, frame.ptp, residence(frame, start_cycle));
  return data;
}

void Model::enqueue(const RxFrame &frame, const ParsedFrame &parsed, int destination, int vid, int priority, int dei,
                    int reason, uint64_t pick_cycle, bool directed, bool &refused,
                    const StreamOutcome &stream_outcome) {
  TxFrame out;
  out.id = frame.id;
  out.port = destination;
  out.pick_cycle = pick_cycle;
  out.enqueue_cycle = pick_cycle + PIPE_LATENCY;
  out.ingress_port = frame.port;
  out.reason = reason;
  out.timestamp_request = frame.timestamp_request;
  out.timestamp_tag = frame.timestamp_tag;
  int class_priority = stream_outcome.ipv_valid ? stream_outcome.ipv : priority;
  out.traffic_class = directed && frame.class_select ? frame.class_value : ports_[destination].class_of(class_priority);
  out.preemptable = destination != HOST_PORT && (ports_[destination].preempt_classes >> out.traffic_class & 1);
  if (destination == HOST_PORT) {
    out.data = frame.data;
    // model choice: a host frame's timestamp takes no RX_TS_OFFSET, as the host port section defines it
    int32_t offset = frame.port == HOST_PORT ? 0 : ports_[frame.port].rx_ts_offset;
    out.ingress_time = time_with_offset(frame.start_cycle, offset);
  } else if (directed) {
    out.data = frame.data;
  } else {
    size_t unpadded = 0;
    out.data = edit_for_port(frame, parsed, destination, vid, priority, dei, stream_outcome, &unpadded);
    prepare_correction(frame, out, static_cast<long>(unpadded) - static_cast<long>(frame.data.size()));
  }

  uint32_t cells = static_cast<uint32_t>((frame.data.size() + CELL_BYTES - 1) / CELL_BYTES);
  if (!admit(destination, out.traffic_class, cells)) {
    refused = true;
    return;
  }
  // model choice: a port in link fault is otherwise idle, so a copy reaches the head of its queue at once
  if (link_fault_[destination]) {
    counters_[destination][DROP_LINK]++;
    if (buffer) buffer->delivered(out.id, destination);
    return;
  }
  counters_[destination][TX_FRAMES]++;
  counters_[destination][TX_BYTES] += out.data.size() + 4;
  if (out.tc_action == TcAction::UDP_NO_UPDATE) counters_[destination][TC_NO_UPDATE]++;
  expected[destination][out.traffic_class].push_back(std::move(out));
  expected_total++;
}

void Model::decide(const RxFrame &frame, uint64_t pick_cycle) {
  int port = frame.port;
  const PortConfig &config = ports_[port];
  auto &count = counters_[port];

  // a frame dropped in reassembly takes its slot and counts nothing here
  if (frame.aborted) return;

  int error = rx_error(frame);
  if (error >= 0) {
    count[error]++;
    return;
  }
  count[RX_FRAMES]++;
  count[RX_BYTES] += frame.data.size() + 4;
  // model choice: a good frame that found no buffer is received like any good frame and then dropped by rule 1
  if (frame.no_buffer) {
    count[DROP_NO_BUFFER]++;
    return;
  }

  ParsedFrame parsed = parse_frame(frame.data);
  bool directed = port == HOST_PORT && (frame.directed_mask & existing_mask()) != 0;
  bool vid_zero = !parsed.tagged || parsed.tag_vid == 0;
  int vid = vid_zero ? config.pvid() : parsed.tag_vid;
  int priority = parsed.tagged ? parsed.tag_pcp : config.default_pcp();
  int dei = parsed.tagged ? parsed.tag_dei : 0;
  bool refused = false;
  StreamOutcome outcome;

  auto finish = [&](uint16_t mask, int reason) {
    if (mask == 0) {
      count[DROP_NO_DEST]++;
      return;
    }
    if (buffer) buffer->begin_admission(frame.id);
    for (int destination = 0; destination < MASK_BITS; destination++) {
      if (mask & (1u << destination))
        enqueue(frame, parsed, destination, vid, priority, dei, reason, pick_cycle, directed, refused, outcome);
    }
    if (buffer) buffer->end_admission();
    if (refused) count[DROP_ADMISSION]++;
  };

  if (directed) {
    finish(frame.directed_mask & existing_mask(), REASON_FORWARDED);
    return;
  }

  // acceptable frame types (3 acts as 0), then ingress filtering
  int accept = config.accept_types();
  if ((accept == 1 && vid_zero) || (accept == 2 && !vid_zero)) {
    count[DROP_VLAN]++;
    return;
  }
  if ((config.ctrl & ctrl::INGRESS_FILTER) && !(vlan_table_[vid].member & (1u << port))) {
    count[DROP_VLAN]++;
    return;
  }

  if ((parsed.destination & ~0xFull) == LINK_LOCAL_BASE) {
    if (config.ctrl & ctrl::TRAP_LINK_LOCAL) {
      count[HOST_TRAP]++;
      finish(1u << HOST_PORT, REASON_LINK_LOCAL);
    } else {
      count[DROP_NO_DEST]++;
    }
    return;
  }
  if (parsed.ptp && (config.ctrl & ctrl::TRAP_PTP)) {
    count[HOST_TRAP]++;
    finish(1u << HOST_PORT, REASON_PTP);
    return;
  }

  apply_learns(pick_cycle);
  expire(pick_cycle);

  // per-stream stages, then the learn behind the filter and gate
  StreamFrame stream_frame;
  stream_frame.id = frame.id;
  stream_frame.port = port;
  stream_frame.data = &frame.data;
  stream_frame.length = static_cast<uint32_t>(frame.data.size() + 4);
  stream_frame.vid = vid;
  stream_frame.priority = priority;
  stream_frame.dei = dei;
  stream_frame.pick_cycle = pick_cycle;
  stream_frame.last_byte_ns = time_ns(frame.end_cycle);
  outcome = stream.ingress(stream_frame);
  bool filtered = outcome.drop_counter == DROP_FILTER || outcome.drop_counter == DROP_GATE;
  learn(frame, parsed, vid, pick_cycle, filtered);
  if (outcome.drop_counter >= 0) {
    count[outcome.drop_counter]++;
    return;
  }

  uint16_t mask;
  int reason = REASON_FORWARDED;
  MacEntry *entry = find_entry(parsed.destination, vid);
  if (entry && mac_presence(parsed.destination, vid, pick_cycle) == Presence::EITHER)
    model_errors.push_back("frame " + std::to_string(frame.id) + " looks up an entry that may be aged");
  if (entry) {
    mask = entry->mask;
    reason = REASON_TABLE;
  } else {
    mask = existing_mask();
  }
  if (outcome.hit) mask |= outcome.record.split;
  mask &= existing_mask() & vlan_table_[vid].member & ~(1u << port);
  finish(mask, reason);
}

void Model::delivered(const TxFrame &frame) {
  if (buffer) buffer->delivered(frame.id, frame.port);
}

// entries past two aging periods are gone, and one written with its hit flag clear past one
void Model::expire(uint64_t cycle) {
  if (!(fdb_ctrl_ & 2) || aging_period_ == 0) return;
  uint64_t period = static_cast<uint64_t>(aging_period_) * 256;
  if (cycle <= period + 2 * MAC_SETS) return;
  for (MacEntry &entry : mac_table_) {
    if (!entry.valid || entry.is_static) continue;
    if (mac_presence(entry.mac, entry.vid, cycle) == Presence::ABSENT) entry = MacEntry();
  }
}

// table commands, run when the pipeline holds no frame

TableResult Model::table_command(int table, int op, uint32_t index, const std::array<uint32_t, 8> &data,
                                 uint64_t cycle, uint64_t start_cycle) {
  TableResult result;
  if (stream.owns_table(table)) {
    if (start_cycle == ~0ull) start_cycle = cycle;
    StreamModel::Result answer =
        stream.table_command(table, op, index, data, cycle, time_ns(cycle), time_ns(start_cycle));
    result.status = answer.status;
    result.index = answer.index;
    result.data = answer.data;
    result.mask = answer.mask;
    return result;
  }
  apply_learns(~0ull);
  result.data = data;
  auto entry_data = [&](const MacEntry &entry, uint32_t entry_index) {
    result.index = entry_index;
    result.data[0] = static_cast<uint32_t>(entry.mac);
    result.data[1] = static_cast<uint32_t>((entry.mac >> 32) & 0xFFFF) | (static_cast<uint32_t>(entry.vid) << 16);
    result.data[2] =
        entry.mask | (entry.is_static ? 1u << 16 : 0) | (entry.valid ? 1u << 17 : 0) | (entry.hit ? 1u << 18 : 0);
  };

  if (table == TABLE_VLAN) {
    if (index >= NUM_VIDS) {
      result.status = STATUS_BAD_ARG;
    } else if (op == OP_READ) {
      result.data[0] = vlan_table_[index].member | (static_cast<uint32_t>(vlan_table_[index].untagged) << 16);
    } else if (op == OP_WRITE) {
      vlan_table_[index].member = data[0] & 0x1FF & existing_mask();
      vlan_table_[index].untagged = (data[0] >> 16) & 0x1FF & existing_mask();
    } else {
      result.status = STATUS_BAD_ARG;
    }
    result.index = index;
    return result;
  }
  if (table != TABLE_MAC) {
    result.status = STATUS_BAD_ARG;
    return result;
  }

  expire(cycle);
  uint64_t mac = data[0] | (static_cast<uint64_t>(data[1] & 0xFFFF) << 32);
  int vid = (data[1] >> 16) & 0xFFF;
  int set = mac_set(mac, vid);
  switch (op) {
    case OP_READ: {
      if (index >= MAC_SETS * MAC_WAYS) {
        result.status = STATUS_BAD_ARG;
        break;
      }
      entry_data(mac_table_[index], index);
      break;
    }
    case OP_ADD: {
      int target = -1;
      for (int way = 0; way < MAC_WAYS && target < 0; way++) {
        const MacEntry &entry = mac_table_[set * MAC_WAYS + way];
        if (entry.valid && entry.mac == mac && entry.vid == vid) target = set * MAC_WAYS + way;
      }
      for (int way = 0; way < MAC_WAYS && target < 0; way++) {
        if (!mac_table_[set * MAC_WAYS + way].valid) target = set * MAC_WAYS + way;
      }
      if (target < 0) {
        result.status = STATUS_FULL;
        break;
      }
      MacEntry &entry = mac_table_[target];
      entry.valid = true;
      entry.mac = mac;
      entry.vid = static_cast<uint16_t>(vid);
      entry.mask = static_cast<uint16_t>(data[2] & 0x1FF);
      entry.is_static = (data[2] >> 16) & 1;
      entry.hit = (data[2] >> 18) & 1;
      entry.written_clear = !entry.hit;
      entry.last_hit_cycle = cycle;
      result.index = target;
      break;
    }
    case OP_DELETE:
    case OP_LOOKUP: {
      MacEntry *entry = find_entry(mac, vid);
      if (!entry) {
        result.status = STATUS_NOT_FOUND;
        break;
      }
      uint32_t entry_index = static_cast<uint32_t>(entry - mac_table_.data());
      entry_data(*entry, entry_index);
      if (op == OP_DELETE) *entry = MacEntry();
      break;
    }
    case OP_FLUSH: {
      bool by_port = (data[2] >> 31) & 1;
      uint32_t flush_port = index & 0xFFFF;
      if (by_port && flush_port > HOST_PORT) {
        result.status = STATUS_BAD_ARG;
        break;
      }
      for (auto &entry : mac_table_) {
        if (!entry.valid || entry.is_static) continue;
        if (by_port && entry.mask != (1u << flush_port)) continue;
        entry = MacEntry();
      }
      break;
    }
    default: result.status = STATUS_BAD_ARG; break;
  }
  return result;
}

}  // namespace nt
