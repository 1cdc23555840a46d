#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "pcap_file.h"

namespace nt {

constexpr uint8_t CHAR_IDLE = 0x07;
constexpr uint8_t CHAR_START = 0xFB;
constexpr uint8_t CHAR_TERMINATE = 0xFD;
constexpr uint8_t CHAR_ERROR = 0xFE;
constexpr uint8_t CHAR_SEQUENCE = 0x9C;
constexpr uint8_t PREAMBLE_BYTE = 0x55;
constexpr uint8_t SFD_BYTE = 0xD5;
constexpr uint8_t LOCAL_FAULT = 0x01;
constexpr uint8_t REMOTE_FAULT = 0x02;
constexpr int LANES = 8;
constexpr int MIN_RX_GAP = 5;
constexpr int AVERAGE_GAP = 12;
constexpr int MIN_TX_GAP = 9;
constexpr int MAX_TX_GAP = 15;

uint32_t frame_crc(const std::vector<uint8_t> &data);

enum class GapMode { MINIMUM, AVERAGE };

// what the driver puts on the line for one frame
struct GmiiFrame {
  uint64_t id = 0;
  std::vector<uint8_t> data;
  int gap = AVERAGE_GAP;
  GapMode gap_mode = GapMode::AVERAGE;
  int bad_preamble_index = -1;
  int error_char_index = -1;
  uint8_t error_char = CHAR_ERROR;
  bool no_terminate = false;
  bool bad_fcs = false;
  // the test expects the buffer to have no cell for this frame
  bool no_buffer = false;
  // mPackets carry their own delimiter and CRC
  std::vector<uint8_t> preamble;
  bool crc_included = false;
};

struct GmiiSent {
  uint64_t id = 0;
  int port = 0;
  uint64_t start_cycle = 0;
  int start_lane = 0;
  uint64_t last_byte_cycle = 0;
  uint64_t end_cycle = 0;
};

class GmiiDriver {
 public:
  int port = 0;
  std::function<void(const GmiiSent &)> on_end;
  // called in the cycle of the start character, with the start cycle and lane filled in
  std::function<void(const GmiiSent &)> on_start;

  void send(const GmiiFrame &frame);
  void drive(uint64_t cycle, uint64_t &data, uint8_t &control);
  void send_ordered_set(uint8_t code, int count);
  void abort();
  bool idle() const { return line_.empty(); }
  size_t queued_chars() const { return line_.size(); }
  uint64_t bytes_sent = 0;
  uint64_t starts_in_lane[2] = {0, 0};

 private:
  struct Char {
    uint8_t value = CHAR_IDLE;
    bool control = true;
    int event = 0;
    uint64_t id = 0;
  };
  enum { EVENT_START = 1, EVENT_LAST = 2, EVENT_END = 4 };

  std::deque<Char> line_;
  uint64_t tail_position_ = 0;
  uint64_t head_position_ = 0;
  int tail_since_frame_ = 1000;
  int gap_balance_ = 0;
  std::vector<GmiiSent> open_;
};

struct GmiiReceived {
  int port = 0;
  std::vector<uint8_t> data;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  bool underrun = false;
  int gap_before = -1;
};

class GmiiMonitor {
 public:
  int port = 0;
  std::function<void(const GmiiReceived &)> on_frame;
  std::function<void(const std::string &)> on_error;
  PcapWriter capture;

  void sample(uint64_t cycle, uint64_t data, uint8_t control, bool in_reset, bool reset_first_cycle);
  bool in_frame() const { return state_ != State::IDLE; }
  uint64_t frames = 0;
  uint64_t bytes = 0;
  uint64_t first_start_cycle = 0;
  uint64_t last_end_cycle = 0;
  uint64_t fault_sets = 0;
  int min_gap_seen = 1000;

 private:
  void error(uint64_t cycle, const std::string &text);
  void finish(uint64_t cycle);

  enum class State { IDLE, PREAMBLE, DATA } state_ = State::IDLE;
  std::vector<uint8_t> frame_;
  int preamble_count_ = 0;
  bool preamble_bad_ = false;
  bool underrun_ = false;
  uint64_t start_cycle_ = 0;
  int gap_ = 1000;
  int gap_before_ = -1;
  bool seen_frame_ = false;
};

}  // namespace nt
