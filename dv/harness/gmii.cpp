#include "gmii.h"

#include <zlib.h>

#include <cstdio>

namespace nt {

uint32_t frame_crc(const std::vector<uint8_t> &data) {
  return static_cast<uint32_t>(crc32(0L, data.data(), static_cast<uInt>(data.size())));
}

// driver

void GmiiDriver::send(const GmiiFrame &frame) {
  int gap = std::max(frame.gap, MIN_RX_GAP);
  bool back_to_back = tail_since_frame_ <= gap;
  if (!back_to_back) gap_balance_ = 0;
  while (tail_since_frame_ < gap) {
    line_.push_back(Char());
    tail_position_++;
    tail_since_frame_++;
  }

  // start in lane 0 or 4: round the gap to four bytes, shortening it while the deficit allows
  int remainder = static_cast<int>(tail_position_ % 4);
  if (remainder != 0) {
    bool shorten = frame.gap_mode == GapMode::AVERAGE && back_to_back && gap_balance_ - remainder >= -3 &&
                   static_cast<int>(line_.size()) >= remainder && tail_since_frame_ - remainder >= MIN_RX_GAP;
    if (shorten) {
      for (int i = 0; i < remainder; i++) line_.pop_back();
      tail_position_ -= remainder;
      tail_since_frame_ -= remainder;
      gap_balance_ -= remainder;
    } else {
      for (int i = 0; i < 4 - remainder; i++) {
        line_.push_back(Char());
        tail_position_++;
        tail_since_frame_++;
      }
      if (frame.gap_mode == GapMode::AVERAGE && back_to_back) gap_balance_ += 4 - remainder;
    }
  }

  std::vector<uint8_t> bytes(7, PREAMBLE_BYTE);
  bytes[6] = SFD_BYTE;
  if (frame.preamble.size() == bytes.size()) bytes = frame.preamble;
  if (frame.bad_preamble_index >= 0) bytes[frame.bad_preamble_index % 7] ^= 0x10;
  bytes.insert(bytes.end(), frame.data.begin(), frame.data.end());
  if (!frame.crc_included) {
    uint32_t fcs = frame_crc(frame.data);
    if (frame.bad_fcs) fcs ^= 0x00010000;
    for (int i = 0; i < 4; i++) bytes.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  }

  Char start;
  start.value = CHAR_START;
  start.control = true;
  start.event = EVENT_START;
  start.id = frame.id;
  line_.push_back(start);
  for (size_t i = 0; i < bytes.size(); i++) {
    Char c;
    c.value = bytes[i];
    c.control = false;
    if (frame.error_char_index >= 0 && static_cast<size_t>(frame.error_char_index) + 7 == i) {
      c.value = frame.error_char;
      c.control = true;
    }
    if (i + 1 == bytes.size()) {
      c.event = EVENT_LAST;
      c.id = frame.id;
    }
    line_.push_back(c);
  }
  Char end;
  if (!frame.no_terminate) {
    end.value = CHAR_TERMINATE;
    end.control = true;
  }
  end.event = EVENT_END;
  end.id = frame.id;
  line_.push_back(end);
  tail_position_ += 1 + bytes.size() + 1;
  tail_since_frame_ = 1;
}

void GmiiDriver::drive(uint64_t cycle, uint64_t &data, uint8_t &control) {
  data = 0;
  control = 0;
  for (int lane = 0; lane < LANES; lane++) {
    Char c;
    if (!line_.empty()) {
      c = line_.front();
      line_.pop_front();
    } else {
      tail_position_++;
      if (tail_since_frame_ < 1000) tail_since_frame_++;
    }
    head_position_++;
    data |= static_cast<uint64_t>(c.value) << (8 * lane);
    if (c.control) control |= static_cast<uint8_t>(1u << lane);
    if (c.event & EVENT_START) {
      starts_in_lane[lane / 4]++;
      GmiiSent sent;
      sent.id = c.id;
      sent.port = port;
      sent.start_cycle = cycle;
      sent.start_lane = lane;
      open_.push_back(sent);
      if (on_start) on_start(sent);
    }
    if (c.event & EVENT_LAST) {
      for (auto &sent : open_)
        if (sent.id == c.id) sent.last_byte_cycle = cycle;
    }
    if (c.event & EVENT_END) {
      for (size_t i = 0; i < open_.size(); i++) {
        if (open_[i].id != c.id) continue;
        open_[i].end_cycle = cycle;
        GmiiSent sent = open_[i];
        open_.erase(open_.begin() + static_cast<long>(i));
        if (on_end) on_end(sent);
        break;
      }
    }
    if (!c.control || c.value != CHAR_IDLE) bytes_sent++;
  }
}

void GmiiDriver::send_ordered_set(uint8_t code, int count) {
  while (tail_position_ % 4 != 0) {
    line_.push_back(Char());
    tail_position_++;
  }
  for (int i = 0; i < count; i++) {
    Char sequence;
    sequence.value = CHAR_SEQUENCE;
    line_.push_back(sequence);
    for (uint8_t value : {uint8_t{0}, uint8_t{0}, code}) {
      Char data;
      data.value = value;
      data.control = false;
      line_.push_back(data);
    }
    tail_position_ += 4;
  }
  tail_since_frame_ = 1000;
}

void GmiiDriver::abort() {
  line_.clear();
  open_.clear();
  tail_position_ = head_position_;
  tail_since_frame_ = 1000;
  gap_balance_ = 0;
}

// monitor

void GmiiMonitor::error(uint64_t cycle, const std::string &text) {
  char prefix[64];
  snprintf(prefix, sizeof(prefix), "cycle %llu port %d: ", static_cast<unsigned long long>(cycle), port);
  if (on_error) on_error(prefix + text);
}

void GmiiMonitor::finish(uint64_t cycle) {
  state_ = State::IDLE;
  gap_ = 0;
  if (frame_.size() < 64) {
    error(cycle, "frame of " + std::to_string(frame_.size()) + " bytes with FCS is under 64");
  }
  GmiiReceived received;
  received.port = port;
  received.start_cycle = start_cycle_;
  received.end_cycle = cycle;
  received.underrun = underrun_;
  received.gap_before = gap_before_;
  if (frame_.size() >= 4) {
    received.data.assign(frame_.begin(), frame_.end() - 4);
    uint32_t fcs = 0;
    for (int i = 0; i < 4; i++) fcs |= static_cast<uint32_t>(frame_[frame_.size() - 4 + i]) << (8 * i);
    if (!underrun_ && fcs != frame_crc(received.data)) error(cycle, "FCS mismatch");
  }
  frames++;
  bytes += frame_.size();
  last_end_cycle = cycle;
  capture.write(received.data, cycle * 2560 / 1000);
  if (on_frame) on_frame(received);
}

void GmiiMonitor::sample(uint64_t cycle, uint64_t data, uint8_t control, bool in_reset, bool reset_first_cycle) {
  if (in_reset) {
    state_ = State::IDLE;
    gap_ = 1000;
    if (!reset_first_cycle && (data != 0x0707070707070707ull || control != 0xFF))
      error(cycle, "transmit is not idle during reset");
    return;
  }

  for (int lane = 0; lane < LANES; lane++) {
    uint8_t value = static_cast<uint8_t>(data >> (8 * lane));
    bool is_control = (control >> lane) & 1;
    switch (state_) {
      case State::IDLE:
        if (is_control && value == CHAR_START) {
          if (lane != 0 && lane != 4) error(cycle, "start in lane " + std::to_string(lane));
          if (seen_frame_ && gap_ < MIN_TX_GAP) error(cycle, "gap of " + std::to_string(gap_) + " bytes");
          if (seen_frame_ && gap_ < min_gap_seen) min_gap_seen = gap_;
          if (!seen_frame_) first_start_cycle = cycle;
          gap_before_ = seen_frame_ ? gap_ : -1;
          seen_frame_ = true;
          state_ = State::PREAMBLE;
          preamble_count_ = 0;
          preamble_bad_ = false;
          underrun_ = false;
          frame_.clear();
          start_cycle_ = cycle;
        } else if (is_control && value == CHAR_SEQUENCE && (lane == 0 || lane == 4)) {
          fault_sets++;
          lane += 3;
          gap_ += 4;
        } else if (!is_control || value != CHAR_IDLE) {
          error(cycle, "unexpected character between frames");
          gap_++;
        } else {
          gap_++;
        }
        break;
      case State::PREAMBLE:
        if (is_control) {
          error(cycle, "control character in the preamble");
          state_ = State::IDLE;
          break;
        }
        if (preamble_count_ < 6 && value != PREAMBLE_BYTE) error(cycle, "bad preamble byte");
        if (preamble_count_ == 6 && value != SFD_BYTE) error(cycle, "bad SFD");
        if (++preamble_count_ == 7) state_ = State::DATA;
        break;
      case State::DATA:
        if (!is_control) {
          frame_.push_back(value);
        } else if (value == CHAR_TERMINATE) {
          finish(cycle);
          gap_ = 1;
        } else if (value == CHAR_ERROR) {
          underrun_ = true;
        } else {
          error(cycle, "control character inside a frame");
        }
        break;
    }
  }
}

}  // namespace nt
