#pragma once

#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace nt {

// one row of tshark's field output, in the order asked for
using TsharkRow = std::function<bool(const std::vector<std::string> &fields)>;

// tshark on the capture at `path` with a display filter (empty for every frame) and preferences (name:value),
// handing each row of `fields` to `row` until it returns false. A line of another field count and a nonzero exit
// status are errors, and false is returned only when tshark could not be started.
bool tshark_fields(Bench &bench, const std::string &path, const std::string &filter,
                   const std::vector<std::string> &preferences, const std::vector<std::string> &fields,
                   const TsharkRow &row);

}  // namespace nt
