#include "axis.h"

namespace nt {

void AxisSource::send(const HostTxFrame &frame) {
  frames_.push_back(frame);
}

void AxisSource::abort() {
  frames_.clear();
  words_.clear();
  valid_ = false;
  accepted_ = 0;
  first_data_cycle_ = 0;
}

void AxisSource::drive(bool &valid, uint64_t &data, uint8_t &keep, bool &last) {
  if (words_.empty() && !frames_.empty()) {
    const HostTxFrame &frame = frames_.front();
    uint64_t word0 = frame.directed_mask & 0x1FFu;
    if (frame.timestamp_request) word0 |= 1ull << 16;
    word0 |= static_cast<uint64_t>(frame.timestamp_tag) << 24;
    if (frame.class_select) word0 |= (8ull | (frame.class_value & 7)) << 32;
    words_.push_back({word0, 0xFF, false});
    if (!frame.data.empty() || frame.prefix_words > 1) words_.push_back({0, 0xFF, false});
    for (size_t offset = 0; offset < frame.data.size(); offset += 8) {
      Word word{0, 0, false};
      for (size_t i = 0; i < 8 && offset + i < frame.data.size(); i++) {
        word.data |= static_cast<uint64_t>(frame.data[offset + i]) << (8 * i);
        word.keep |= static_cast<uint8_t>(1u << i);
      }
      words_.push_back(word);
    }
    words_.back().last = true;
  }
  if (!valid_ && !words_.empty()) {
    std::uniform_real_distribution<double> draw(0.0, 1.0);
    valid_ = draw(*random) < valid_probability;
  }
  valid = valid_;
  data = valid_ ? words_.front().data : 0;
  keep = valid_ ? words_.front().keep : 0;
  last = valid_ && words_.front().last;
}

void AxisSource::handshake(uint64_t cycle, bool ready) {
  if (!valid_ || !ready) return;
  Word word = words_.front();
  words_.pop_front();
  valid_ = false;
  if (accepted_++ == PREFIX_WORDS) first_data_cycle_ = cycle;
  if (word.last) {
    HostTxFrame frame = frames_.front();
    frames_.pop_front();
    uint64_t first_data = first_data_cycle_;
    accepted_ = 0;
    first_data_cycle_ = 0;
    if (on_last) on_last(frame, cycle, first_data);
  }
}

bool AxisSink::drive_ready() {
  std::uniform_real_distribution<double> draw(0.0, 1.0);
  return draw(*random) < ready_probability;
}

void AxisSink::abort() {
  words_.clear();
  keeps_.clear();
}

void AxisSink::sample(uint64_t cycle, bool valid, bool ready, uint64_t data, uint8_t keep, bool last) {
  if (!valid || !ready) return;
  words_.push_back(data);
  keeps_.push_back(keep);
  if (!last) {
    if (keep != 0xFF && on_error) on_error("m_axis: partial tkeep before tlast");
    return;
  }
  if (keep == 0 || (keep & (keep + 1)) != 0) {
    if (on_error) on_error("m_axis: tkeep on the last word is not contiguous from byte 0");
  }
  HostRxFrame frame;
  frame.end_cycle = cycle;
  if (words_.size() < PREFIX_WORDS + 1) {
    if (on_error) on_error("m_axis: frame shorter than its prefix");
  } else {
    frame.word0 = words_[0];
    frame.word1 = words_[1];
    for (size_t w = PREFIX_WORDS; w < words_.size(); w++) {
      for (int i = 0; i < 8; i++) {
        if (keeps_[w] & (1u << i)) frame.data.push_back(static_cast<uint8_t>(words_[w] >> (8 * i)));
      }
    }
    frames++;
    if (on_frame) on_frame(frame);
  }
  words_.clear();
  keeps_.clear();
}

}  // namespace nt
