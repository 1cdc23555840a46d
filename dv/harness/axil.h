#pragma once

#include <cstdint>
#include <random>

namespace nt {

constexpr int AXI_OKAY = 0;
constexpr int AXI_SLVERR = 2;

struct AxilPins {
  bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
  uint32_t awaddr = 0, wdata = 0, araddr = 0;
  uint8_t wstrb = 0;
};

// one AXI4-Lite transfer at a time, with random delays on every channel
class AxilMaster {
 public:
  std::mt19937_64 *random = nullptr;
  int max_delay = 3;

  void start_write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  void start_read(uint32_t address);
  bool busy() const { return state_ != State::IDLE; }
  void drive(AxilPins &pins);
  void sample(uint64_t cycle, bool awready, bool wready, bool bvalid, int bresp, bool arready, bool rvalid,
              uint32_t rdata, int rresp);
  void abort() { state_ = State::IDLE; }

  uint32_t read_data = 0;
  int response = 0;
  uint64_t write_cycle = 0;
  uint64_t address_cycle = 0;
  uint64_t done_cycle = 0;

 private:
  int delay();
  enum class State { IDLE, WRITE, READ } state_ = State::IDLE;
  uint32_t address_ = 0, data_ = 0;
  uint8_t strobe_ = 0;
  bool aw_done_ = false, w_done_ = false, ar_done_ = false;
  int aw_wait_ = 0, w_wait_ = 0, b_wait_ = 0, ar_wait_ = 0, r_wait_ = 0;
  AxilPins pins_;
};

}  // namespace nt
