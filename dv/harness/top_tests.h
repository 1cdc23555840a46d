#pragma once

#include <cstdint>
#include <vector>

namespace nt {

class Bench;

struct TopTest {
  const char *name;
  void (*run)(Bench &);
  uint64_t watchdog_cycles;
};

const std::vector<TopTest> &top_tests();
const std::vector<TopTest> &top_egress_tests();
const std::vector<TopTest> &top_stream_tests();
const std::vector<TopTest> &top_busy_bank_tests();
const std::vector<TopTest> &top_tc_tests();
const std::vector<TopTest> &top_buffer_tests();
const std::vector<TopTest> &top_protocol_model_tests();

const std::vector<TopTest> &top_stream_bound_tests();
const std::vector<TopTest> &top_egress_rule_tests();
const std::vector<TopTest> &top_port_rule_tests();

}  // namespace nt
