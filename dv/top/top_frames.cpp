#include "top_frames.h"

namespace nt {

namespace {

constexpr int FCS_BYTES = 4;

}  // namespace

GmiiFrame line_frame(const std::vector<uint8_t> &data, int gap, GapMode mode, bool bad_fcs) {
  GmiiFrame frame;
  frame.data = data;
  frame.gap = gap;
  frame.gap_mode = mode;
  frame.bad_fcs = bad_fcs;
  return frame;
}

std::vector<uint8_t> unicast(int from, int to, int length_with_fcs, uint64_t &next_id, int station,
                             const std::vector<VlanTag> &tags) {
  return udp_frame(station_mac(to, station), station_mac(from, station), length_with_fcs - FCS_BYTES, next_id++, tags);
}

std::vector<uint8_t> priority_frame(int from, int to, int length_with_fcs, int pcp, uint64_t &next_id) {
  return unicast(from, to, length_with_fcs, next_id, 0, {VlanTag{TPID_CTAG, pcp, 0, 1}});
}

}  // namespace nt
