#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <utility>
#include <vector>

namespace nt {

struct PortConfig;

constexpr int MAX_BANKS = 4;
constexpr int SPARES_PER_CHANNEL_BANK = 2;
constexpr int FREE_COUNT_UNIT = 64;

// buffer occupancy by bank: the first-bank rule and the stripe at receive, the admission rule with the
// class, port, pool and bank counts at the answer, and the frees when a copy leaves its port
class BufferModel {
 public:
  explicit BufferModel(int num_ports);
  void reset();

  // a frame that takes cells, when it is received on `channel`; the frames that end in one cycle
  // see the free counts of that cycle's start
  void receive(uint64_t id, int channel, uint32_t cells, uint64_t cycle);
  // once a frame: the bank and pool checks, then each copy, then the charge of the admitted frame
  void begin_admission(uint64_t id);
  bool admit_copy(int port, int traffic_class, const PortConfig &config, uint32_t pool_cells,
                  uint32_t headroom_cells);
  void end_admission();
  // after the verdict: a frame without an admitted copy returns its cells
  void verdict(uint64_t id);
  // a copy read whole by its port, or discarded at the head of its queue
  void delivered(uint64_t id, int port);

  int num_banks() const { return num_banks_; }
  uint32_t bank_cells() const { return bank_cells_; }
  uint32_t bank_limit(uint32_t headroom_cells) const;
  uint32_t bank_count(int bank) const { return bank_[bank]; }
  uint32_t pool() const { return pool_; }
  uint32_t queued_copies(int port) const { return descriptors_[port]; }
  // first bank of every frame received since reset, -1 for one never received
  int first_bank(uint64_t id) const;
  // choices the rule leaves open: the preferred bank was not among the banks tied for the most free cells
  uint64_t open_choices = 0;

 private:
  struct Frame {
    uint32_t cells = 0;
    std::array<uint32_t, MAX_BANKS> per_bank{};
    int copies = 0;
    bool charged = false;
  };
  struct Copy {
    int traffic_class = 0;
    uint32_t cells = 0;
  };

  int free_count(int bank) const;

  int num_ports_;
  int num_banks_;
  int num_channels_;
  uint32_t bank_cells_;
  std::vector<uint64_t> frames_of_channel_;
  std::array<uint32_t, MAX_BANKS> allocated_{};
  std::array<uint32_t, MAX_BANKS> bank_{};
  uint32_t pool_ = 0;
  std::vector<std::array<uint32_t, 8>> queue_;
  std::vector<uint32_t> port_;
  std::vector<uint32_t> descriptors_;
  std::map<uint64_t, Frame> frames_;
  std::map<std::pair<uint64_t, int>, Copy> copies_;
  std::map<uint64_t, int> first_banks_;

  // free counts as the cycle started, for the choices of frames that end in it
  uint64_t snapshot_cycle_ = ~0ull;
  std::array<int, MAX_BANKS> snapshot_{};

  // the frame under admission
  uint64_t admitting_ = 0;
  bool frame_fits_ = false;
  bool any_admitted_ = false;
};

}  // namespace nt
