#pragma once

#include <cstdint>

#include "bench.h"

namespace nt {

struct HandleRecord;

void write_recovery(Bench &bench, uint32_t function, bool match, int history, bool take_no_sequence = false);

// the sequence state, or with `individual` the individual state, of a recovery function
void read_recovery(Bench &bench, uint32_t function, bool individual);

// a null stream on VLAN 1 to `destination`, forwarded to `listener`, whose handle record is `record`
void recovery_stream(Bench &bench, uint64_t destination, int listener, uint32_t handle, const HandleRecord &record);

}  // namespace nt
