#include "axil.h"

namespace nt {

int AxilMaster::delay() {
  std::uniform_int_distribution<int> draw(0, max_delay);
  return draw(*random);
}

void AxilMaster::start_write(uint32_t address, uint32_t data, uint8_t strobe) {
  state_ = State::WRITE;
  address_ = address;
  data_ = data;
  strobe_ = strobe;
  aw_done_ = w_done_ = false;
  aw_wait_ = delay();
  w_wait_ = delay();
  b_wait_ = delay();
  write_cycle = 0;
}

void AxilMaster::start_read(uint32_t address) {
  state_ = State::READ;
  address_ = address;
  ar_done_ = false;
  ar_wait_ = delay();
  r_wait_ = delay();
}

void AxilMaster::drive(AxilPins &pins) {
  pins_ = AxilPins();
  if (state_ == State::WRITE) {
    if (!aw_done_ && aw_wait_-- <= 0) pins_.awvalid = true;
    if (!w_done_ && w_wait_-- <= 0) pins_.wvalid = true;
    if (aw_done_ && w_done_ && b_wait_-- <= 0) pins_.bready = true;
    pins_.awaddr = address_;
    pins_.wdata = data_;
    pins_.wstrb = strobe_;
  } else if (state_ == State::READ) {
    if (!ar_done_ && ar_wait_-- <= 0) pins_.arvalid = true;
    if (ar_done_ && r_wait_-- <= 0) pins_.rready = true;
    pins_.araddr = address_;
  }
  if (aw_wait_ < 0) aw_wait_ = 0;
  if (w_wait_ < 0) w_wait_ = 0;
  pins = pins_;
}

void AxilMaster::sample(uint64_t cycle, bool awready, bool wready, bool bvalid, int bresp, bool arready, bool rvalid,
                        uint32_t rdata, int rresp) {
  if (state_ == State::WRITE) {
    if (pins_.awvalid && awready) aw_done_ = true;
    if (pins_.wvalid && wready) w_done_ = true;
    // the cycle of a write is the one after both its address and its data are taken
    if (aw_done_ && w_done_ && write_cycle == 0) write_cycle = cycle + 1;
    if (pins_.bready && bvalid) {
      response = bresp;
      done_cycle = cycle;
      state_ = State::IDLE;
    }
  } else if (state_ == State::READ) {
    if (pins_.arvalid && arready) {
      ar_done_ = true;
      address_cycle = cycle;
    }
    if (pins_.rready && rvalid) {
      read_data = rdata;
      response = rresp;
      done_cycle = cycle;
      state_ = State::IDLE;
    }
  }
}

}  // namespace nt
