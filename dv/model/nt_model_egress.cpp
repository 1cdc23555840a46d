#include "nt_model_egress.h"

#include <algorithm>

namespace nt {

namespace {

constexpr int64_t NS_PER_S = 1000000000;

// the write reaches the unit and is acknowledged a cycle after the management port takes it
constexpr uint64_t UNIT_WRITE_DELAY = 1;

int64_t floor_mod(int64_t value, int64_t modulus) {
  int64_t rest = value % modulus;
  return rest < 0 ? rest + modulus : rest;
}

// the first start base + n * cycle, n >= 0, no earlier than `earliest`
int64_t place(int64_t base, int64_t cycle, int64_t earliest) {
  if (base >= earliest) return base;
  int64_t cycles = (earliest - base + cycle - 1) / cycle;
  return base + cycles * cycle;
}

}  // namespace

int64_t guard_duration(int stored_length, int overhead) {
  return ((stored_length + overhead) * 82 + 255) / 256;
}

EgressModel::EgressModel(Model &model, int num_ports) : model_(model), num_ports_(num_ports) {
  reset();
}

void EgressModel::reset() {
  for (auto &port : mm) port = MmPort();
  for (auto &port : sched) {
    port = SchedPort();
    EgressGateEntry closed;
    closed.gates = 0;
    closed.interval_ns = gate::MIN_INTERVAL_NS;
    port.admin_entries.assign(256, closed);
    port.gcl_data1 = gate::MIN_INTERVAL_NS;
    port.hi_credit.fill(0xFFFF);
    port.lo_credit.fill(0xFFFF);
  }
  history_.clear();
  for (auto &spans : preemptable_line) spans.clear();
  for (auto &list : verify_seen) list.clear();
  for (auto &list : respond_seen) list.clear();
  hold_.fill(false);
}

int64_t EgressModel::time_ns(uint64_t cycle) const {
  if (cycle < history_.size()) return history_[cycle];
  PtpTime time = model_.time_at(cycle);
  return static_cast<int64_t>(time.seconds) * NS_PER_S + time.nanoseconds;
}

uint64_t EgressModel::cycle_at(int64_t t, uint64_t from) const {
  int64_t now = time_ns(from);
  if (now >= t) return from;
  uint64_t cycle = from + static_cast<uint64_t>((t - now) * 100 / 256);
  while (cycle > from && time_ns(cycle) >= t) cycle--;
  while (time_ns(cycle) < t) cycle++;
  return cycle;
}

// registers

void EgressModel::before_write(uint32_t address, uint64_t cycle) {
  if ((address & ~3u) == reg::TIME_CMD) {
    jump_cycle_ = cycle + 2;
    time_before_jump_ = time_ns(jump_cycle_);
  }
}

void EgressModel::write_register(uint32_t address, uint32_t data, uint8_t strobe, uint64_t cycle) {
  address &= ~3u;
  if (strobe != 0xF) {
    // bytes without their strobe keep the value a read would return
    uint32_t kept = register_value(address);
    uint32_t mask = 0;
    for (int i = 0; i < 4; i++)
      if (strobe & (1u << i)) mask |= 0xFFu << (8 * i);
    data = (data & mask) | (kept & ~mask);
  }
  if (address == reg::TIME_CMD && (data & 3)) {
    // the cycles from the command's effect on were recorded before the model knew of it
    if (history_.size() > jump_cycle_) history_.resize(jump_cycle_);
    int64_t jump = time_ns(jump_cycle_) - time_before_jump_;
    if (jump != 0) time_jump(jump_cycle_, jump);
    return;
  }
  if (address >= reg::MM_BASE && address < reg::MM_BASE + reg::UNIT_STRIDE * NUM_NETWORK_PORTS) {
    int port = static_cast<int>((address - reg::MM_BASE) / reg::UNIT_STRIDE);
    uint32_t offset = (address - reg::MM_BASE) % reg::UNIT_STRIDE;
    if (port >= num_ports_) return;
    if (offset == reg::MM_CTRL) mm[port].ctrl = data & 0x133;
    if (offset == reg::MM_VERIFY_TIME) mm[port].verify_time = data & 0xFF;
    return;
  }
  if (address < reg::SCHED_BASE || address >= reg::SCHED_BASE + reg::UNIT_STRIDE * NUM_NETWORK_PORTS) return;
  int port = static_cast<int>((address - reg::SCHED_BASE) / reg::UNIT_STRIDE);
  uint32_t offset = (address - reg::SCHED_BASE) % reg::UNIT_STRIDE;
  if (port >= num_ports_) return;
  SchedPort &state = sched[port];
  uint64_t effect = cycle + UNIT_WRITE_DELAY;
  switch (offset) {
    case reg::GATE_CTRL: {
      bool was = state.gate_ctrl & gate::ENABLE;
      state.gate_ctrl = data & gate::ENABLE;
      if (!was && (data & gate::ENABLE)) {
        // an installed oper list shows again at its running position
        const EgressGateSegment *last = nullptr;
        for (const EgressGateSegment &segment : state.segments)
          if (segment.running) last = &segment;
        if (last) {
          EgressGateSegment resumed = *last;
          resumed.from_cycle = effect + 1;
          resumed.end_time = INT64_MAX;
          state.segments.back().end_time = INT64_MAX;
          state.segments.push_back(resumed);
        }
      }
      if (was && !(data & gate::ENABLE)) {
        // every gate opens and the lists stop
        while (!state.segments.empty() && state.segments.back().from_cycle > effect) state.segments.pop_back();
        if (!state.segments.empty()) state.segments.back().end_time = INT64_MAX;
        EgressGateSegment stopped;
        stopped.from_cycle = effect + 1;
        state.segments.push_back(stopped);
      }
      if ((data & gate::CONFIG_CHANGE) && (data & gate::ENABLE)) config_change(port, effect);
      break;
    }
    case reg::GATE_STATUS:
      if (data & gate::STATUS_ERROR) state.error = false;
      break;
    case reg::ADMIN_BASE_NS: state.admin_base_ns = data & 0x3FFFFFFF; break;
    case reg::ADMIN_BASE_SEC_LO: state.admin_base_sec_lo = data; break;
    case reg::ADMIN_BASE_SEC_HI: state.admin_base_sec_hi = data & 0xFFFF; break;
    case reg::ADMIN_CYCLE_TIME: state.admin_cycle = data & 0x3FFFFFFF; break;
    case reg::ADMIN_CYCLE_EXT: state.admin_extension = data & 0x3FFFFFFF; break;
    case reg::ADMIN_LIST_LENGTH: state.admin_length = data & 0x1FF; break;
    case reg::GCL_INDEX: state.gcl_index = data & 0xFF; break;
    case reg::GCL_DATA0: state.gcl_data0 = data & 0x3FF; break;
    case reg::GCL_DATA1: {
      state.gcl_data1 = data & 0x3FFFFFFF;
      if (swap_pending(port, effect)) {
        state.error = true;
        break;
      }
      EgressGateEntry entry;
      entry.gates = static_cast<uint8_t>(state.gcl_data0);
      entry.operation = static_cast<int>((state.gcl_data0 >> 8) & 3);
      entry.interval_ns = std::max(state.gcl_data1, gate::MIN_INTERVAL_NS);
      if (state.gcl_index < state.admin_entries.size()) state.admin_entries[state.gcl_index] = entry;
      state.gcl_index = (state.gcl_index + 1) & 0xFF;
      break;
    }
    default:
      if (offset >= reg::IDLE_SLOPE && offset < reg::IDLE_SLOPE + 32)
        state.idle_slope[(offset - reg::IDLE_SLOPE) / 4] = data & (gate::CBS_ENABLE | 0x7FFFFF);
      if (offset >= reg::HI_CREDIT && offset < reg::HI_CREDIT + 32)
        state.hi_credit[(offset - reg::HI_CREDIT) / 4] = data & 0xFFFFFF;
      if (offset >= reg::LO_CREDIT && offset < reg::LO_CREDIT + 32)
        state.lo_credit[(offset - reg::LO_CREDIT) / 4] = data & 0xFFFFFF;
      break;
  }
}

uint32_t EgressModel::register_value(uint32_t address) const {
  address &= ~3u;
  if (address >= reg::MM_BASE && address < reg::MM_BASE + reg::UNIT_STRIDE * NUM_NETWORK_PORTS) {
    const MmPort &port = mm[(address - reg::MM_BASE) / reg::UNIT_STRIDE];
    uint32_t offset = (address - reg::MM_BASE) % reg::UNIT_STRIDE;
    if (offset == reg::MM_CTRL) return port.ctrl;
    if (offset == reg::MM_VERIFY_TIME) return port.verify_time;
  }
  if (address >= reg::SCHED_BASE && address < reg::SCHED_BASE + reg::UNIT_STRIDE * NUM_NETWORK_PORTS) {
    const SchedPort &port = sched[(address - reg::SCHED_BASE) / reg::UNIT_STRIDE];
    uint32_t offset = (address - reg::SCHED_BASE) % reg::UNIT_STRIDE;
    const EgressGateEntry &stored = port.admin_entries[port.gcl_index % port.admin_entries.size()];
    if (offset == reg::GCL_DATA0) return stored.gates | static_cast<uint32_t>(stored.operation) << 8;
    if (offset == reg::GCL_DATA1) return stored.interval_ns;
  }
  return 0;
}

void EgressModel::config_change(int port, uint64_t cycle) {
  SchedPort &state = sched[port];
  bool refused = state.admin_length == 0 || static_cast<int>(state.admin_length) > gcl_depth_ ||
                 state.admin_cycle < gate::MIN_CYCLE_NS || state.admin_cycle > gate::MAX_CYCLE_NS ||
                 swap_pending(port, cycle);
  if (refused) {
    state.error = true;
    return;
  }
  EgressGateSegment next;
  next.running = true;
  next.list.base_ns = static_cast<int64_t>((static_cast<uint64_t>(state.admin_base_sec_hi) << 32) |
                                           state.admin_base_sec_lo) *
                          NS_PER_S +
                      state.admin_base_ns;
  next.list.cycle_ns = state.admin_cycle;
  next.list.extension_ns = state.admin_extension;
  next.list.entries.assign(state.admin_entries.begin(), state.admin_entries.begin() + state.admin_length);
  int64_t swap = place(next.list.base_ns, next.list.cycle_ns, time_ns(cycle) + gate::SWAP_LEAD_NS);
  next.from_cycle = cycle_at(swap, cycle);
  next.start_time = swap;
  next.admin = true;
  if (!state.segments.empty()) state.segments.back().end_time = swap - state.segments.back().delta;
  state.segments.push_back(next);
  state.swaps++;
}

// the running list keeps its rhythm in elapsed time until it is placed again on the new time, and a pending admin
// swap is placed again by the swap rule; the earlier of the two ends the old rhythm
void EgressModel::time_jump(uint64_t cycle, int64_t jump) {
  int64_t now = time_ns(cycle);
  for (int port = 0; port < num_ports_; port++) {
    SchedPort &state = sched[port];
    if (state.segments.empty()) continue;
    std::vector<EgressGateSegment> pending;
    while (!state.segments.empty() && state.segments.back().from_cycle > cycle) {
      pending.push_back(state.segments.back());
      state.segments.pop_back();
    }
    const EgressGateSegment *admin = nullptr;
    for (const EgressGateSegment &segment : pending)
      if (segment.admin) admin = &segment;
    EgressGateSegment swap;
    int64_t swap_time = INT64_MAX;
    if (admin) {
      swap = *admin;
      swap_time = place(swap.list.base_ns, swap.list.cycle_ns, now + gate::SWAP_LEAD_NS);
      swap.start_time = swap_time;
      swap.end_time = INT64_MAX;
    }
    EgressGateSegment current = state.segments.empty() ? EgressGateSegment() : state.segments.back();
    if (!current.running) {
      if (admin) {
        swap.from_cycle = cycle_at(swap_time, cycle);
        state.segments.push_back(swap);
      }
      continue;
    }
    EgressGateSegment kept = current;
    kept.from_cycle = cycle;
    kept.delta = current.delta + jump;
    kept.start_time = now - kept.delta;
    kept.admin = false;
    state.segments.back().end_time = kept.start_time;

    EgressGateSegment replacement = current;
    replacement.delta = 0;
    replacement.admin = false;
    replacement.start_time = place(current.list.base_ns, current.list.cycle_ns, now + gate::SWAP_LEAD_NS);
    replacement.end_time = INT64_MAX;
    if (replacement.start_time < swap_time) {
      replacement.from_cycle = cycle_at(replacement.start_time, cycle);
      kept.end_time = replacement.start_time - kept.delta;
      state.segments.push_back(kept);
      if (admin) replacement.end_time = swap_time;
      state.segments.push_back(replacement);
    } else {
      kept.end_time = swap_time - kept.delta;
      state.segments.push_back(kept);
    }
    if (admin) {
      swap.from_cycle = cycle_at(swap_time, cycle);
      state.segments.push_back(swap);
    }
  }
}

// gates

GatePosition EgressModel::position(const EgressGateSegment &segment, int64_t list_time) const {
  GatePosition result;
  if (!segment.running || segment.list.entries.empty()) return result;
  const EgressGateList &list = segment.list;
  result.running = true;

  // a cycle that ends within the extension before a swap is not started again
  if (segment.end_time != INT64_MAX && list.extension_ns > 0) {
    int64_t first = segment.end_time - list.extension_ns;
    int64_t start = list.base_ns + ((first - list.base_ns + list.cycle_ns - 1) / list.cycle_ns) * list.cycle_ns;
    if (first <= list.base_ns) start = list.base_ns;
    if (start < segment.end_time && start > segment.start_time && list_time >= start) list_time = start - 1;
  }
  result.list_time = list_time;

  int64_t phase = floor_mod(list_time - list.base_ns, list.cycle_ns);
  int64_t offset = 0;
  int entry = static_cast<int>(list.entries.size()) - 1;
  int running_entries = 0;
  for (size_t i = 0; i < list.entries.size(); i++) {
    if (offset >= list.cycle_ns) break;
    running_entries = static_cast<int>(i) + 1;
    if (phase < offset + list.entries[i].interval_ns && entry == static_cast<int>(list.entries.size()) - 1 &&
        phase >= offset)
      entry = static_cast<int>(i);
    offset += list.entries[i].interval_ns;
  }
  if (entry >= running_entries) entry = running_entries - 1;
  result.entry = entry;
  result.gates = list.entries[entry].gates;
  for (int back = 0; back < running_entries; back++) {
    int i = floor_mod(entry - back, running_entries);
    int operation = list.entries[i].operation;
    if (operation == GATE_HOLD || operation == GATE_RELEASE) {
      result.hold = operation == GATE_HOLD;
      break;
    }
  }
  return result;
}

const EgressGateSegment *EgressModel::segment_at(int port, uint64_t cycle) const {
  const EgressGateSegment *current = nullptr;
  for (const EgressGateSegment &segment : sched[port].segments)
    if (segment.from_cycle <= cycle) current = &segment;
  return current;
}

GatePosition EgressModel::gate_at(int port, uint64_t cycle) const {
  const EgressGateSegment *current = segment_at(port, cycle);
  if (!current) return GatePosition();
  return position(*current, time_ns(cycle) - current->delta);
}

// guard band

// run close and cycle close of the running list; a pending swap or replacement and an extended cycle are not
// taken into account
bool EgressModel::close_time(int port, int traffic_class, uint64_t cycle, int64_t &close, int64_t &now) const {
  const EgressGateSegment *segment = segment_at(port, cycle);
  now = time_ns(cycle) - (segment ? segment->delta : 0);
  close = INT64_MAX;
  if (!segment || !segment->running || segment->list.entries.empty()) return true;
  GatePosition at = position(*segment, now);
  if (!(at.gates >> traffic_class & 1)) return false;

  const EgressGateList &list = segment->list;
  auto open_in = [&](size_t i) { return (list.entries[i].gates >> traffic_class & 1) != 0; };
  auto run_from = [&](size_t first) {
    int64_t sum = 0;
    for (size_t i = first; i < list.entries.size() && sum < gate::RUN_LIMIT_NS; i++) {
      if (!open_in(i)) return sum;
      sum += list.entries[i].interval_ns;
    }
    return gate::RUN_LIMIT_NS;
  };
  int64_t cycle_start = now - floor_mod(now - list.base_ns, list.cycle_ns);
  size_t opened = static_cast<size_t>(at.entry);
  int64_t offset = 0;
  for (size_t i = 0; i < opened; i++) offset += list.entries[i].interval_ns;
  while (opened > 0 && open_in(opened - 1)) offset -= list.entries[--opened].interval_ns;
  int64_t run_close = cycle_start + offset + std::min(run_from(opened), gate::RUN_LIMIT_NS);
  int64_t cycle_close = cycle_start + list.cycle_ns + (open_in(0) ? run_from(0) : 0);
  close = std::min(run_close, cycle_close);
  return true;
}

bool EgressModel::permit(int port, int traffic_class, int length, uint64_t cycle) const {
  int64_t close = 0, now = 0;
  if (!close_time(port, traffic_class, cycle, close, now)) return false;
  return close == INT64_MAX || guard_duration(length, gate::START_BYTES) <= close - now;
}

// the test at the pick covers the lead to the offer, so a frame picked with its MAC idle passes its permit
bool EgressModel::eligible(int port, int traffic_class, int stored_length, uint64_t cycle, bool held) const {
  int64_t close = 0, now = 0;
  if (!close_time(port, traffic_class, cycle, close, now)) return false;
  int64_t duration = guard_duration(stored_length, gate::SELECT_BYTES) + gate::PICK_LEAD_NS;
  if (close != INT64_MAX && duration > close - now) return false;
  if (!held || !express_class(port, traffic_class)) return true;

  // the express rule takes the close time of the cycle before the pick, so not the opening cycle
  if (cycle == 0) return false;
  int64_t close_before = 0, now_before = 0;
  if (!close_time(port, traffic_class, cycle - 1, close_before, now_before)) return false;
  return close_before == INT64_MAX || duration + preemption_wait_ns(port) <= close_before - now;
}

bool EgressModel::express_class(int port, int traffic_class) const {
  return !(model_.port_config(port).preempt_classes >> traffic_class & 1);
}

// waits of the guard band's table: a frame cut after its smallest fragment, or one sent whole
int EgressModel::preemption_wait_cycles(int port) const {
  static constexpr std::array<int, 4> CUT_CYCLES = {18, 26, 34, 42};
  constexpr int WHOLE_CYCLES = 259;
  bool active = mm[port].enabled() && (mm[port].ctrl & mm::VERIFY_DISABLE);
  return active ? CUT_CYCLES[static_cast<size_t>(mm[port].add_frag_size())] : WHOLE_CYCLES;
}

// the waits at 18/7 ns a cycle, rounded up
int64_t EgressModel::preemption_wait_ns(int port) const {
  return (static_cast<int64_t>(preemption_wait_cycles(port)) * 18 + 6) / 7;
}

// A frame picked on an idle port starts on the line 11 cycles after its pick, so it holds from 10 cycles before
// its start character. The MAC's last slot is seen 4 or 5 cycles before the terminate, and the MAC still counts
// as sending in the cycle after it. The line leaves two cycles of doubt either side of both ends.
LineHold EgressModel::preemptable_hold(int port, uint64_t pick) const {
  constexpr int64_t FROM_START = 10;
  constexpr int64_t TO_END = 3;
  constexpr int64_t DOUBT = 2;
  int64_t at = static_cast<int64_t>(pick);
  LineHold hold = LineHold::IDLE;
  for (const LineSpan &span : preemptable_line[port]) {
    int64_t first = static_cast<int64_t>(span.start) - FROM_START;
    int64_t last = static_cast<int64_t>(span.end) - TO_END;
    if (at >= first + DOUBT && at <= last - DOUBT) return LineHold::HELD;
    if (at >= first - DOUBT && at <= last + DOUBT) hold = LineHold::EDGE;
  }
  return hold;
}

bool EgressModel::swap_pending(int port, uint64_t cycle) const {
  for (const EgressGateSegment &segment : sched[port].segments)
    if (segment.from_cycle > cycle) return true;
  return false;
}

uint64_t EgressModel::next_change(int port, int traffic_class, uint64_t from, bool to_open, uint64_t limit) const {
  bool was = open(port, traffic_class, from == 0 ? 0 : from - 1);
  for (uint64_t cycle = from; cycle < from + limit; cycle++) {
    bool now = open(port, traffic_class, cycle);
    if (now != was && now == to_open) return cycle;
    was = now;
  }
  return ~0ull;
}

void EgressModel::advance(uint64_t cycle) {
  while (history_.size() <= cycle) {
    PtpTime time = model_.time_at(history_.size());
    history_.push_back(static_cast<int64_t>(time.seconds) * NS_PER_S + time.nanoseconds);
  }
  for (int port = 0; port < num_ports_; port++) {
    if (!hold_tracked[port]) continue;
    bool hold = gate_at(port, cycle).hold;
    if (hold && !hold_[port]) model_.add_count(port, MM_HOLD);
    hold_[port] = hold;
  }
}

// link fault

void EgressModel::discard(int port, const TxFrame &frame) {
  model_.add_count(port, TX_FRAMES, ~0ull);
  model_.add_count(port, TX_BYTES, ~static_cast<uint64_t>(frame.data.size() + 4) + 1);
  if (frame.tc_action == TcAction::UDP_NO_UPDATE) model_.add_count(port, TC_NO_UPDATE, ~0ull);
  model_.add_count(port, DROP_LINK);
  model_.delivered(frame);
}

// each MAC takes its frames from its highest class first, so the frames it has on the line or may hold picked
// are the first of that order
std::vector<uint64_t> EgressModel::fault_begins(int port, const std::array<int, 2> &on_line) {
  model_.set_link_fault(port, true);
  std::vector<uint64_t> held;
  std::array<int, 2> keep = {on_line[0] + 1, on_line[1] + 1};
  for (int traffic_class = NUM_CLASSES - 1; traffic_class >= 0; traffic_class--) {
    std::deque<TxFrame> &queue = model_.expected[port][traffic_class];
    std::deque<TxFrame> kept;
    for (const TxFrame &frame : queue) {
      int &left = keep[frame.preemptable ? 1 : 0];
      if (left > 0) {
        left--;
        held.push_back(frame.id);
        kept.push_back(frame);
      } else {
        discard(port, frame);
      }
    }
    queue.swap(kept);
  }
  return held;
}

void EgressModel::fault_ends(int port) {
  model_.set_link_fault(port, false);
}

int EgressModel::fault_settled(int port, const std::vector<uint64_t> &held) {
  int discarded = 0;
  for (auto &queue : model_.expected[port]) {
    std::deque<TxFrame> kept;
    for (const TxFrame &frame : queue) {
      if (std::find(held.begin(), held.end(), frame.id) != held.end()) {
        discard(port, frame);
        discarded++;
      } else {
        kept.push_back(frame);
      }
    }
    queue.swap(kept);
  }
  return discarded;
}

// MAC merge

void EgressModel::receive(const RxFrame &frame) {
  if (frame.port >= num_ports_ || !frame.preemptable || !mm[frame.port].enabled()) return;
  if (!(model_.port_config(frame.port).ctrl & ctrl::RX_ENABLE)) return;
  model_.add_count(frame.port, MM_FRAG_RX, static_cast<uint64_t>(frame.fragments - 1));
  if (frame.fragments >= 2 && !frame.bad_fcs && !frame.code_error) model_.add_count(frame.port, MM_ASSEMBLY_OK);
}

void EgressModel::receive_fault(int port, int counter, uint64_t amount) {
  model_.add_count(port, counter, amount);
}

void EgressModel::transmitted(int port, bool preemptable, int fragments) {
  if (preemptable && fragments > 1) model_.add_count(port, MM_FRAG_TX, static_cast<uint64_t>(fragments - 1));
}

void EgressModel::on_verify_seen(int port, char kind, uint64_t cycle) {
  if (kind == 'V') verify_seen[port].push_back(cycle);
  if (kind == 'R') respond_seen[port].push_back(cycle);
}

}  // namespace nt
