#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace nt {

constexpr int PREFIX_WORDS = 2;

struct HostTxFrame {
  uint64_t id = 0;
  uint16_t directed_mask = 0;
  bool timestamp_request = false;
  uint8_t timestamp_tag = 0;
  bool class_select = false;
  uint8_t class_value = 0;
  std::vector<uint8_t> data;
  // words of the prefix sent when the frame has no data, for tlast within the prefix
  int prefix_words = PREFIX_WORDS;
};

struct HostRxFrame {
  uint64_t word0 = 0;
  uint64_t word1 = 0;
  std::vector<uint8_t> data;
  uint64_t end_cycle = 0;
};

// host frames into s_axis, with random gaps in tvalid
class AxisSource {
 public:
  std::mt19937_64 *random = nullptr;
  double valid_probability = 0.7;
  // the frame, the cycle of its last word and the cycle of its first word after the prefix (0 when none)
  std::function<void(const HostTxFrame &, uint64_t, uint64_t)> on_last;

  void send(const HostTxFrame &frame);
  void drive(bool &valid, uint64_t &data, uint8_t &keep, bool &last);
  void handshake(uint64_t cycle, bool ready);
  bool idle() const { return frames_.empty(); }
  bool in_frame() const { return !words_.empty(); }
  void abort();

 private:
  struct Word {
    uint64_t data;
    uint8_t keep;
    bool last;
  };
  std::deque<HostTxFrame> frames_;
  std::deque<Word> words_;
  bool valid_ = false;
  int accepted_ = 0;
  uint64_t first_data_cycle_ = 0;
};

// frames out of m_axis, with random tready
class AxisSink {
 public:
  std::mt19937_64 *random = nullptr;
  double ready_probability = 0.6;
  std::function<void(const HostRxFrame &)> on_frame;
  std::function<void(const std::string &)> on_error;

  bool drive_ready();
  void sample(uint64_t cycle, bool valid, bool ready, uint64_t data, uint8_t keep, bool last);
  void abort();
  bool in_frame() const { return !words_.empty(); }
  uint64_t frames = 0;

 private:
  std::vector<uint64_t> words_;
  std::vector<uint8_t> keeps_;
};

}  // namespace nt
