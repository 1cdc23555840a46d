#include "nt_model_stream.h"

#include <algorithm>

namespace nt {

namespace {

constexpr uint16_t ETHERTYPE_CTAG = 0x8100;
constexpr uint16_t ETHERTYPE_STAG = 0x88A8;
constexpr uint16_t ETHERTYPE_IPV4 = 0x0800;
constexpr uint16_t ETHERTYPE_IPV6 = 0x86DD;
constexpr int IP_PROTOCOL_UDP = 17;
constexpr int IPV6_EXT_LIMIT = 4;
constexpr uint32_t CRC_WAY0 = 0x04C11DB7;
constexpr uint32_t CRC_WAY1 = 0x1EDC6F41;
constexpr int LATENT_BALANCE_BITS = 20;
constexpr int HOST = 8;

uint16_t be16(const std::vector<uint8_t> &data, size_t offset) {
  if (offset + 2 > data.size()) return 0;
  return static_cast<uint16_t>(data[offset] << 8 | data[offset + 1]);
}

uint64_t mac48(const std::vector<uint8_t> &data, size_t offset) {
  uint64_t mac = 0;
  for (int i = 0; i < 6; i++) mac = mac << 8 | data[offset + i];
  return mac;
}

bool ipv6_extension(int type) {
  return type == 0 || type == 43 || type == 44 || type == 60;
}

}  // namespace

// parse

StreamParse parse_stream(const std::vector<uint8_t> &data) {
  StreamParse parse;
  if (data.size() < 14) return parse;
  parse.destination = mac48(data, 0);
  parse.source = mac48(data, 6);

  size_t offset = 12;
  uint16_t type = be16(data, offset);
  if (type == ETHERTYPE_CTAG || type == ETHERTYPE_STAG) {
    parse.ctag = type == ETHERTYPE_CTAG;
    uint16_t tci = be16(data, offset + 2);
    parse.pcp = tci >> 13;
    parse.dei = (tci >> 12) & 1;
    parse.tag_count = 1;
    offset += 4;
    type = be16(data, offset);
    if (type == ETHERTYPE_CTAG) {
      parse.tag_count = 2;
      offset += 4;
      type = be16(data, offset);
    }
  }
  if (type == ETHERTYPE_RTAG && offset + 8 <= data.size()) {
    parse.rtag = true;
    parse.rtag_offset = offset;
    parse.rtag_sequence = be16(data, offset + 4);
    offset += RTAG_BYTES;
    type = be16(data, offset);
  }
  size_t ip = offset + 2;

  size_t udp = 0;
  if (type == ETHERTYPE_IPV4 && ip + 20 <= data.size() && (data[ip] >> 4) == 4 && (data[ip] & 0xF) >= 5) {
    parse.ipv4 = true;
    parse.dscp = data[ip + 1] >> 2;
    parse.protocol = data[ip + 9];
    for (int i = 0; i < 4; i++) {
      parse.ip_source[12 + i] = data[ip + 12 + i];
      parse.ip_destination[12 + i] = data[ip + 16 + i];
    }
    bool later_fragment = (be16(data, ip + 6) & 0x1FFF) != 0;
    if (parse.protocol == IP_PROTOCOL_UDP && !later_fragment) udp = ip + 4 * (data[ip] & 0xF);
  } else if (type == ETHERTYPE_IPV6 && ip + 40 <= data.size() && (data[ip] >> 4) == 6) {
    parse.ipv6 = true;
    parse.dscp = ((data[ip] & 0xF) << 2) | (data[ip + 1] >> 6);
    for (int i = 0; i < 16; i++) {
      parse.ip_source[i] = data[ip + 8 + i];
      parse.ip_destination[i] = data[ip + 24 + i];
    }
    int next = data[ip + 6];
    size_t header = ip + 40;
    bool stopped = false;
    for (int skipped = 0; skipped < IPV6_EXT_LIMIT && ipv6_extension(next); skipped++) {
      if (header + 8 > data.size()) {
        stopped = true;
        break;
      }
      int following = data[header];
      size_t length = next == 44 ? 8 : 8 + 8 * static_cast<size_t>(data[header + 1]);
      if (next == 44 && (be16(data, header + 2) & 0xFFF8) != 0) {
        next = following;
        stopped = true;
        break;
      }
      next = following;
      header += length;
    }
    parse.protocol = next;
    if (!stopped && next == IP_PROTOCOL_UDP) udp = header;
  }
  if (udp && udp + 8 <= data.size()) {
    parse.udp = true;
    parse.source_port = be16(data, udp);
    parse.destination_port = be16(data, udp + 2);
  }
  return parse;
}

// keys and hashes

uint32_t key_crc(const StreamKey &key, uint32_t polynomial) {
  uint32_t remainder = 0;
  for (int bit = KEY_WORDS * 32 - 1; bit >= 0; bit--) {
    uint32_t in = (key[bit / 32] >> (bit % 32)) & 1;
    uint32_t feedback = (remainder >> 31) ^ in;
    remainder <<= 1;
    if (feedback) remainder ^= polynomial;
  }
  return remainder;
}

StreamKey normalize_key(const StreamKey &key) {
  StreamKey normal{};
  int type = key[9] & 3;
  if (type == KEY_NULL || type == KEY_SOURCE_MAC) {
    normal[0] = key[0];
    normal[1] = key[1] & 0x0FFFFFFF;
    normal[9] = static_cast<uint32_t>(type);
  } else if (type == KEY_IP) {
    for (int i = 0; i < 9; i++) normal[i] = key[i];
    normal[9] = key[9] & 0x00FF3F07;
  }
  return normal;
}

// meter

void meter_refill(Meter &meter, uint64_t time) {
  unsigned __int128 elapsed = time - meter.last_time;
  unsigned __int128 committed_cap = static_cast<unsigned __int128>(meter.cbs) << METER_FRACTION_BITS;
  unsigned __int128 excess_cap = static_cast<unsigned __int128>(meter.ebs) << METER_FRACTION_BITS;
  unsigned __int128 committed = meter.committed + elapsed * meter.cir;
  unsigned __int128 overflow = 0;
  if (committed >= committed_cap) {
    overflow = committed - committed_cap;
    committed = committed_cap;
  }
  unsigned __int128 excess = meter.excess + elapsed * meter.eir + (meter.coupling ? overflow : 0);
  meter.committed = committed;
  meter.excess = std::min(excess, excess_cap);
  meter.last_time = time;
}

int meter_mark(Meter &meter, uint64_t time, uint32_t length, int in_color) {
  meter_refill(meter, time);
  unsigned __int128 bytes = static_cast<unsigned __int128>(length) << METER_FRACTION_BITS;
  int color;
  if (meter.mark_red_enable && meter.mark_red) {
    color = COLOR_RED;
  } else if (in_color == COLOR_GREEN && bytes <= meter.committed) {
    meter.committed -= bytes;
    color = COLOR_GREEN;
  } else if (bytes <= meter.excess) {
    meter.excess -= bytes;
    color = COLOR_YELLOW;
  } else {
    color = COLOR_RED;
  }
  if (color == COLOR_RED && meter.mark_red_enable) meter.mark_red = true;
  return color;
}

// gate list

GateAnswer gate_list_state(const GateList &list, uint64_t now_ns) {
  GateAnswer answer;
  if (list.entries.empty() || list.cycle_ns == 0) return answer;
  uint64_t position = now_ns >= list.base_ns ? (now_ns - list.base_ns) % list.cycle_ns : 0;
  uint64_t start = 0;
  const GateEntry *current = &list.entries.back();
  for (size_t k = 0; k + 1 < list.entries.size(); k++) {
    start += list.entries[k].interval_ns;
    if (position < start) {
      current = &list.entries[k];
      break;
    }
  }
  answer.open = current->open;
  answer.ipv_valid = current->ipv_valid;
  answer.ipv = current->ipv;
  return answer;
}

// stream model

StreamModel::StreamModel(const StreamBuild &build) : build_(build) {
  buckets_ = build_.table_size / 8;
  reset();
}

void StreamModel::reset() {
  id_port_cfg_.fill(0);
  key_ctrl_ = key_ports_ = key_handle_ = 0;
  table_.assign(static_cast<size_t>(build_.table_size + STASH_SLOTS), StreamEntry());
  records_.assign(static_cast<size_t>(build_.table_size), HandleRecord());
  filter_port_.fill(0);
  filters_.assign(FILTER_COUNT, Filter());
  gates_.assign(GATE_COUNT, Gate());
  for (Gate &gate : gates_) gate.admin_list.assign(static_cast<size_t>(build_.gcl_depth), GateEntry{false, false, 0, 0});
  meters_.assign(static_cast<size_t>(build_.meter_count), Meter());
  meter_read_time_ = 0;
  frer_tick_ = 0x0005F5E1;
  frer_latent_ = 0;
  generators_.fill(0);
  RecoveryConfig initial;
  initial.history = build_.frer_history;
  recovery_config_.fill(initial);
  RecoveryState fresh;
  sequence_state_.fill(fresh);
  individual_state_.fill(fresh);
  recovery_written_.fill(0);
  remark_ctrl_.fill(0);
  remark_green_.fill(0x76543210);
  remark_yellow_.fill(0xFEDCBA98);
  families_[FAMILY_FILTER].assign(FILTER_COUNT, {});
  families_[FAMILY_METER].assign(static_cast<size_t>(build_.meter_count), {});
  families_[FAMILY_RECOVERY].assign(FRER_COUNT, {});
  families_[FAMILY_SEQGEN].assign(FRER_COUNT, {});
  family_select_ = 0;
  snapshot_.fill(0);
  irq_status_ = 0;
  picks_.clear();
  recovery_commands_.clear();
  last_victims_ = 0;
  stash_moves_ = 0;
}

void StreamModel::count(int family, uint32_t row, int n, uint64_t amount) {
  families_[family][row][n] += amount;
}

StreamKey StreamModel::frame_key(const StreamFrame &frame, const StreamParse &parse) const {
  StreamKey key{};
  uint32_t config = id_port_cfg_[frame.port];
  bool ip = (parse.ipv4 || parse.ipv6) && (config & 0x10);
  if (ip) {
    for (int word = 0; word < 4; word++) {
      for (int byte = 0; byte < 4; byte++) {
        int octet = 15 - (4 * word + byte);
        key[word] |= static_cast<uint32_t>(parse.ip_source[octet]) << (8 * byte);
        key[4 + word] |= static_cast<uint32_t>(parse.ip_destination[octet]) << (8 * byte);
      }
    }
    if (parse.udp && (config & 0x20)) key[8] = static_cast<uint32_t>(parse.source_port) << 16 | parse.destination_port;
    key[9] = KEY_IP | (parse.ipv6 ? 4u : 0u) | static_cast<uint32_t>(parse.dscp) << 8 |
             static_cast<uint32_t>(parse.protocol & 0xFF) << 16;
    return key;
  }
  int type = config & 3;
  if (type != KEY_NULL && type != KEY_SOURCE_MAC) return key;
  uint64_t mac = type == KEY_NULL ? parse.destination : parse.source;
  key[0] = static_cast<uint32_t>(mac);
  key[1] = static_cast<uint32_t>(mac >> 32 & 0xFFFF) | static_cast<uint32_t>(frame.vid & 0xFFF) << 16;
  key[9] = static_cast<uint32_t>(type);
  return key;
}

int StreamModel::find_key(const StreamKey &key) const {
  for (size_t index = 0; index < table_.size(); index++) {
    if (table_[index].valid && table_[index].key == key) return static_cast<int>(index);
  }
  return -1;
}

GateAnswer StreamModel::gate_at(int index, uint64_t now_ns, bool *undecided) const {
  const Gate &gate = gates_[index];
  GateAnswer admin;
  admin.open = gate.admin_open;
  admin.ipv_valid = gate.admin_ipv_valid;
  admin.ipv = gate.admin_ipv;
  if (!gate.enable) return admin;
  const GateSegment *current = nullptr;
  for (const GateSegment &segment : gate.timeline) {
    if (segment.start_ns <= now_ns) current = &segment;
  }
  if (!current || current->admin) return admin;
  GateAnswer listed = gate_list_state(current->list, now_ns);
  bool same = listed.open == admin.open && listed.ipv_valid == admin.ipv_valid &&
              (!listed.ipv_valid || listed.ipv == admin.ipv);
  if (current->uncertain && !same && undecided) *undecided = true;
  return listed;
}

StreamOutcome StreamModel::ingress(const StreamFrame &frame) {
  StreamOutcome outcome;
  if (frame.bypass || frame.vlan_drop) return outcome;
  const std::vector<uint8_t> &data = *frame.data;
  StreamParse parse = parse_stream(data);
  outcome.sequence = parse.rtag ? parse.rtag_sequence : 0;

  // identification
  StreamKey key = frame_key(frame, parse);
  int found = (key[9] & 3) ? find_key(key) : -1;
  if (found < 0) {
    if (filter_port_[frame.port] & 1) outcome.drop_counter = 16;
    return outcome;
  }
  outcome.hit = true;
  outcome.handle = table_[found].handle;
  outcome.record = records_[outcome.handle];
  const HandleRecord &record = outcome.record;

  // filter and SDU
  uint32_t filter_index = record.filter;
  Filter &filter = filters_[filter_index];
  count(FAMILY_FILTER, filter_index, 0);
  bool oversize = filter.max_sdu != 0 && frame.length > filter.max_sdu;
  if (filter.blocked || oversize) {
    if (oversize && filter.block_oversize) filter.blocked = true;
    count(FAMILY_FILTER, filter_index, 3);
    outcome.drop_counter = 16;
    return outcome;
  }
  count(FAMILY_FILTER, filter_index, 5);

  // gate at the last byte
  Gate &gate = gates_[filter.gate];
  bool undecided = false;
  GateAnswer answer = gate_at(filter.gate, frame.last_byte_ns, &undecided);
  if (gate.enable && gate.unresolved && frame.last_byte_ns >= gate.earliest_ns)
    errors.push_back("frame " + std::to_string(frame.id) + " meets gate " + std::to_string(filter.gate) +
                     " before its change time is known");
  if (gate.enable && undecided)
    errors.push_back("frame " + std::to_string(frame.id) + " meets gate " + std::to_string(filter.gate) +
                     " while its list may or may not be placed again");
  if (gate.closed_invalid || !answer.open) {
    if (gate.close_on_invalid) gate.closed_invalid = true;
    count(FAMILY_FILTER, filter_index, 2);
    outcome.drop_counter = 17;
    return outcome;
  }
  count(FAMILY_FILTER, filter_index, 1);
  outcome.ipv_valid = answer.ipv_valid;
  outcome.ipv = answer.ipv;

  // meter
  if (filter.meter_enable && filter.meter < meters_.size()) {
    Meter &meter = meters_[filter.meter];
    int in_color = COLOR_GREEN;
    if (meter.color_aware) {
      bool yellow = (meter.dei_yellow && frame.dei) || ((meter.yellow_pcp >> frame.priority) & 1);
      if (yellow) in_color = COLOR_YELLOW;
    }
    int color = meter_mark(meter, frame.pick_cycle, frame.length, in_color);
    outcome.color = color;
    bool dropped = color == COLOR_RED || (color == COLOR_YELLOW && meter.drop_yellow);
    count(FAMILY_METER, filter.meter, 2 * color);
    count(FAMILY_METER, filter.meter, 2 * color + 1, frame.length);
    if (dropped) {
      count(FAMILY_METER, filter.meter, 6);
      count(FAMILY_METER, filter.meter, 7, frame.length);
    }
    if (color == COLOR_RED) count(FAMILY_FILTER, filter_index, 4);
    if (dropped) {
      outcome.drop_counter = 18;
      return outcome;
    }
  }

  // replication and elimination: individual, then sequence recovery, then the generator
  bool discarded = false;
  if (record.individual_valid) {
    std::array<uint64_t, FAMILY_COUNTERS> counts{};
    RecoveryState &state = individual_state_[record.individual];
    discarded = recover(record.individual, state, false, parse, frame.pick_cycle, counts) == RECOVERY_DISCARD;
    for (int n = 0; n < FAMILY_COUNTERS; n++) count(FAMILY_RECOVERY, record.individual, n, counts[n]);
  }
  if (!discarded && record.recovery_valid) {
    std::array<uint64_t, FAMILY_COUNTERS> counts{};
    RecoveryState &state = sequence_state_[record.recovery];
    discarded = recover(record.recovery, state, true, parse, frame.pick_cycle, counts) == RECOVERY_DISCARD;
    for (int n = 0; n < FAMILY_COUNTERS; n++) count(FAMILY_RECOVERY, record.recovery, n, counts[n]);
  }
  if (discarded) {
    outcome.drop_counter = 19;
    return outcome;
  }
  if (record.seqgen_valid) {
    outcome.sequence = generators_[record.seqgen];
    generators_[record.seqgen] = static_cast<uint16_t>(generators_[record.seqgen] + 1);
    count(FAMILY_SEQGEN, record.seqgen, 0);
  }
  return outcome;
}

// recovery

uint64_t StreamModel::free_slots(uint64_t from, uint64_t to) const {
  if (to <= from) return 0;
  auto first = std::lower_bound(picks_.begin(), picks_.end(), from);
  auto last = std::lower_bound(picks_.begin(), picks_.end(), to);
  return (to - from) - static_cast<uint64_t>(last - first);
}

// the scan visits every state once in 1,024 maintenance slots, plus one for each command of tables 7 and 8, and
// the reference bounds the time of those slots at every load; a frame in between could see either state
void StreamModel::timeout(int function, RecoveryState &state, uint64_t cycle) {
  const RecoveryConfig &config = recovery_config_[function];
  if (config.reset_period == 0 || state.take_any) return;
  uint64_t tick = tick_cycles();
  uint64_t earliest = state.last_pass + (static_cast<uint64_t>(config.reset_period) - 1) * tick + 1;
  uint64_t ended = state.last_pass + static_cast<uint64_t>(config.reset_period) * tick;
  if (cycle < earliest) return;
  if (cycle > ended) {
    uint64_t commands = recovery_commands(ended, cycle);
    bool scanned = free_slots(ended, cycle) >= 2 * FRER_COUNT + commands;
    bool bounded = cycle - ended > reset_bound() + reset_command_cycles() * commands;
    if (scanned || bounded) {
      state.take_any = true;
      state.history = 0;
      count(FAMILY_RECOVERY, static_cast<uint32_t>(function), 6);
      return;
    }
  }
  errors.push_back("recovery function " + std::to_string(function) + " met at cycle " + std::to_string(cycle) +
                   " while its reset timeout may or may not have run");
}

uint64_t StreamModel::recovery_commands(uint64_t from, uint64_t to) const {
  auto first = std::lower_bound(recovery_commands_.begin(), recovery_commands_.end(), from);
  auto last = std::upper_bound(recovery_commands_.begin(), recovery_commands_.end(), to);
  return static_cast<uint64_t>(last - first);
}

void StreamModel::settle(uint64_t cycle) {
  for (int function = 0; function < FRER_COUNT; function++) {
    timeout(function, sequence_state_[function], cycle);
    timeout(function, individual_state_[function], cycle);
  }
}

RecoveryOutcome StreamModel::recover(int function, RecoveryState &state, bool sequence_state,
                                     const StreamParse &parse, uint64_t cycle,
                                     std::array<uint64_t, FAMILY_COUNTERS> &counts) {
  const RecoveryConfig &config = recovery_config_[function];
  timeout(function, state, cycle);
  bool latent = sequence_state && config.latent_enable;
  const int64_t balance_max = (1 << (LATENT_BALANCE_BITS - 1)) - 1;
  const int64_t balance_min = -(1 << (LATENT_BALANCE_BITS - 1));
  auto passed = [&]() {
    counts[0]++;
    state.last_pass = cycle;
    if (latent) state.balance = std::min(balance_max, state.balance + config.latent_paths - 1);
    return RECOVERY_PASS;
  };
  auto duplicate = [&]() {
    counts[1]++;
    if (latent) state.balance = std::max(balance_min, state.balance - 1);
    return RECOVERY_DISCARD;
  };

  if (!parse.rtag) {
    counts[5]++;
    return config.take_no_sequence ? RECOVERY_PASS : RECOVERY_DISCARD;
  }
  uint16_t number = parse.rtag_sequence;
  // the first frame after TakeAny marks every number before it as seen, and the match algorithm keeps no history
  if (state.take_any) {
    state.take_any = false;
    state.recovered = number;
    if (!config.match) state.history = config.history >= 64 ? ~0ull : (1ull << config.history) - 1;
    return passed();
  }
  int delta = static_cast<int16_t>(static_cast<uint16_t>(number - state.recovered));
  if (config.match) {
    if (delta == 0) return duplicate();
    if (delta != 1) counts[2]++;
    state.recovered = number;
    return passed();
  }

  int history = config.history;
  uint64_t mask = history >= 64 ? ~0ull : (1ull << history) - 1;
  if (delta >= history || delta <= -history) {
    counts[3]++;
    return RECOVERY_DISCARD;
  }
  if (delta <= 0) {
    uint64_t bit = 1ull << -delta;
    if (state.history & bit) return duplicate();
    state.history |= bit;
    counts[2]++;
    return passed();
  }
  if (delta > 1) counts[2]++;
  for (int shift = 0; shift < delta; shift++) {
    if (!((state.history >> (history - 1)) & 1)) counts[4]++;
    state.history = (state.history << 1) & mask;
  }
  state.history |= 1;
  state.recovered = number;
  return passed();
}

// transmit edits

void StreamModel::egress_edit(std::vector<uint8_t> &data, int port, const StreamOutcome &outcome, bool tag_sent,
                              bool tag_pushed) const {
  if (port == HOST) return;
  if (outcome.hit) {
    // a tag pushed on the port adds one place to look behind
    size_t offset = 12;
    for (int tags = 0; tags < (tag_pushed ? 3 : 2); tags++) {
      uint16_t type = be16(data, offset);
      if (type != ETHERTYPE_CTAG && type != ETHERTYPE_STAG) break;
      offset += 4;
    }
    bool carries = be16(data, offset) == ETHERTYPE_RTAG;
    bool insert = (outcome.record.rtag_insert >> port) & 1;
    bool strip = (outcome.record.rtag_strip >> port) & 1;
    if (insert && carries) {
      data[offset + 4] = static_cast<uint8_t>(outcome.sequence >> 8);
      data[offset + 5] = static_cast<uint8_t>(outcome.sequence);
    } else if (insert) {
      uint8_t tag[RTAG_BYTES] = {0xF1, 0xC1, 0, 0, static_cast<uint8_t>(outcome.sequence >> 8),
                                 static_cast<uint8_t>(outcome.sequence)};
      data.insert(data.begin() + static_cast<long>(offset), tag, tag + RTAG_BYTES);
    } else if (strip && carries) {
      data.erase(data.begin() + static_cast<long>(offset), data.begin() + static_cast<long>(offset + RTAG_BYTES));
    }
  }

  if (tag_sent && port < build_.num_ports && data.size() >= 16) {
    int color = outcome.color;
    bool enabled = (remark_ctrl_[port] >> (color == COLOR_YELLOW ? 1 : 0)) & 1;
    if (enabled && color != COLOR_RED) {
      uint32_t table = color == COLOR_YELLOW ? remark_yellow_[port] : remark_green_[port];
      int priority = data[14] >> 5;
      uint32_t nibble = (table >> (4 * priority)) & 0xF;
      data[14] = static_cast<uint8_t>((data[14] & 0x0F) | (nibble & 7) << 5 | ((nibble >> 3) & 1) << 4);
    }
  }
}

}  // namespace nt
