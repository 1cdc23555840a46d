#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "top_tests.h"
#include "verilated.h"

namespace {

std::string plusarg(VerilatedContext *context, const char *name) {
  std::string match = context->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : std::string();
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  nt::Options options;
  options.test = plusarg(context.get(), "test=");
  std::string seed = plusarg(context.get(), "seed=");
  if (!seed.empty()) options.seed = std::strtoull(seed.c_str(), nullptr, 0);
  std::string out_dir = plusarg(context.get(), "out=");
  if (!out_dir.empty()) options.out_dir = out_dir;
  std::string cases_dir = plusarg(context.get(), "cases=");
  if (!cases_dir.empty()) options.cases_dir = cases_dir;

  std::vector<nt::TopTest> tests = nt::top_tests();
  tests.insert(tests.end(), nt::top_stream_tests().begin(), nt::top_stream_tests().end());
  tests.insert(tests.end(), nt::top_egress_tests().begin(), nt::top_egress_tests().end());
  tests.insert(tests.end(), nt::top_busy_bank_tests().begin(), nt::top_busy_bank_tests().end());
  tests.insert(tests.end(), nt::top_tc_tests().begin(), nt::top_tc_tests().end());
  tests.insert(tests.end(), nt::top_buffer_tests().begin(), nt::top_buffer_tests().end());

  tests.insert(tests.end(), nt::top_stream_bound_tests().begin(), nt::top_stream_bound_tests().end());
  tests.insert(tests.end(), nt::top_protocol_model_tests().begin(), nt::top_protocol_model_tests().end());
  tests.insert(tests.end(), nt::top_egress_rule_tests().begin(), nt::top_egress_rule_tests().end());
  tests.insert(tests.end(), nt::top_port_rule_tests().begin(), nt::top_port_rule_tests().end());
  const nt::TopTest *test = nullptr;
  for (const nt::TopTest &entry : tests) {
    if (options.test == entry.name) test = &entry;
  }
  if (!test) {
    printf("ERROR unknown test '%s'; tests:", options.test.c_str());
    for (const nt::TopTest &entry : tests) printf(" %s", entry.name);
    printf("\nFAIL %s\n", options.test.c_str());
    return 1;
  }

  printf("%s: seed %llu, %d ports\n", test->name, static_cast<unsigned long long>(options.seed), nt::NUM_PORTS);
  nt::Bench bench(context.get(), options);
  bench.set_watchdog(test->watchdog_cycles);
  test->run(bench);
  return bench.finish();
}
