#include "nt_model_buffer.h"

#include <algorithm>

#include "nt_model.h"

namespace nt {

BufferModel::BufferModel(int num_ports)
    : num_ports_(num_ports),
      num_banks_(num_ports / 2),
      num_channels_(2 * num_ports + 1),
      bank_cells_(TOTAL_CELLS / static_cast<uint32_t>(num_ports / 2)) {
  reset();
}

void BufferModel::reset() {
  frames_of_channel_.assign(static_cast<size_t>(num_channels_), 0);
  allocated_.fill(0);
  bank_.fill(0);
  pool_ = 0;
  queue_.assign(MASK_BITS, std::array<uint32_t, 8>{});
  port_.assign(MASK_BITS, 0);
  descriptors_.assign(MASK_BITS, 0);
  frames_.clear();
  copies_.clear();
  first_banks_.clear();
  snapshot_cycle_ = ~0ull;
  open_choices = 0;
}

uint32_t BufferModel::bank_limit(uint32_t headroom_cells) const {
  uint32_t reserve = headroom_cells / static_cast<uint32_t>(num_banks_);
  return reserve >= bank_cells_ ? 0 : bank_cells_ - reserve;
}

// cells in a bank's free list: every channel holds two spares of each bank outside it
int BufferModel::free_count(int bank) const {
  return static_cast<int>(bank_cells_) - SPARES_PER_CHANNEL_BANK * num_channels_ -
         static_cast<int>(allocated_[bank]);
}

void BufferModel::receive(uint64_t id, int channel, uint32_t cells, uint64_t cycle) {
  if (cycle != snapshot_cycle_) {
    snapshot_cycle_ = cycle;
    for (int bank = 0; bank < num_banks_; bank++) snapshot_[bank] = free_count(bank);
  }

  // the most free cells in units of 64, ties to the channel's preferred bank
  int preferred = static_cast<int>((static_cast<uint64_t>(channel / 2) + frames_of_channel_[channel]) %
                                   static_cast<uint64_t>(num_banks_));
  frames_of_channel_[channel]++;
  int best_unit = -1;
  for (int bank = 0; bank < num_banks_; bank++) best_unit = std::max(best_unit, snapshot_[bank] / FREE_COUNT_UNIT);
  int first = -1;
  if (snapshot_[preferred] / FREE_COUNT_UNIT == best_unit) {
    first = preferred;
  } else {
    open_choices++;
    for (int step = 0; step < num_banks_ && first < 0; step++) {
      int bank = (preferred + step) % num_banks_;
      if (snapshot_[bank] / FREE_COUNT_UNIT == best_unit) first = bank;
    }
  }
  first_banks_[id] = first;

  Frame frame;
  frame.cells = cells;
  for (uint32_t k = 0; k < cells; k++) frame.per_bank[(static_cast<uint32_t>(first) + k) % num_banks_]++;
  for (int bank = 0; bank < num_banks_; bank++) allocated_[bank] += frame.per_bank[bank];
  frames_[id] = frame;
}

int BufferModel::first_bank(uint64_t id) const {
  auto found = first_banks_.find(id);
  return found == first_banks_.end() ? -1 : found->second;
}

void BufferModel::begin_admission(uint64_t id) {
  admitting_ = id;
  any_admitted_ = false;
  frame_fits_ = frames_.count(id) != 0;
}

bool BufferModel::admit_copy(int port, int traffic_class, const PortConfig &config, uint32_t pool_cells,
                             uint32_t headroom_cells) {
  if (!frame_fits_) return false;
  Frame &frame = frames_[admitting_];
  int64_t n = frame.cells;

  // every bank and the pool, with the charges of the frames before this one
  uint32_t limit = bank_limit(headroom_cells);
  for (int bank = 0; bank < num_banks_; bank++)
    if (bank_[bank] + frame.per_bank[bank] > limit) return false;
  if (pool_ + n > static_cast<int64_t>(TOTAL_CELLS) - headroom_cells) return false;
  if (descriptors_[port] >= DESCRIPTORS_PER_PORT) return false;

  int64_t queue = queue_[port][traffic_class];
  bool reserved = queue + n <= config.class_min_cells[traffic_class];
  bool shared = queue + n <= config.class_max_cells[traffic_class] && port_[port] + n <= config.port_max_cells &&
                pool_ + n <= pool_cells;
  if (!reserved && !shared) return false;

  queue_[port][traffic_class] += frame.cells;
  port_[port] += frame.cells;
  descriptors_[port]++;
  copies_[{admitting_, port}] = Copy{traffic_class, frame.cells};
  frame.copies++;
  any_admitted_ = true;
  return true;
}

void BufferModel::end_admission() {
  if (!any_admitted_) return;
  Frame &frame = frames_[admitting_];
  frame.charged = true;
  pool_ += frame.cells;
  for (int bank = 0; bank < num_banks_; bank++) bank_[bank] += frame.per_bank[bank];
}

void BufferModel::verdict(uint64_t id) {
  auto found = frames_.find(id);
  if (found == frames_.end()) return;
  if (found->second.charged) return;
  for (int bank = 0; bank < num_banks_; bank++) allocated_[bank] -= found->second.per_bank[bank];
  frames_.erase(found);
}

void BufferModel::delivered(uint64_t id, int port) {
  auto copy = copies_.find({id, port});
  if (copy == copies_.end()) return;
  queue_[port][copy->second.traffic_class] -= copy->second.cells;
  port_[port] -= copy->second.cells;
  descriptors_[port]--;
  copies_.erase(copy);

  // the last copy read frees the frame's cells
  Frame &frame = frames_[id];
  if (--frame.copies > 0) return;
  pool_ -= frame.cells;
  for (int bank = 0; bank < num_banks_; bank++) {
    bank_[bank] -= frame.per_bank[bank];
    allocated_[bank] -= frame.per_bank[bank];
  }
  frames_.erase(id);
}

}  // namespace nt
