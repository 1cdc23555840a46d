#pragma once

#include <cstdint>
#include <vector>

#include "frame_builder.h"
#include "gmii.h"

namespace nt {

GmiiFrame line_frame(const std::vector<uint8_t> &data, int gap = AVERAGE_GAP, GapMode mode = GapMode::AVERAGE,
                     bool bad_fcs = false);

// from station `station` behind `from` to the same station behind `to`, `length_with_fcs` octets with the FCS,
// carrying the next payload id of `next_id`
std::vector<uint8_t> unicast(int from, int to, int length_with_fcs, uint64_t &next_id, int station = 0,
                             const std::vector<VlanTag> &tags = {});

// tagged in VID 1 with priority `pcp`
std::vector<uint8_t> priority_frame(int from, int to, int length_with_fcs, int pcp, uint64_t &next_id);

}  // namespace nt
