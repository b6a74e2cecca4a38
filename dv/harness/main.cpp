// Top-level testbench

#include <cstdio>

#include "host.h"
#include "tests.h"

int main(int argc, char** argv) {
  const tb::Options options = tb::Options::parse(argc, argv);
  const tb::TestEntry* entry = tb::find_test(options.test);
  if (entry == nullptr) {
    std::printf("unknown test '%s'; choose one with +test=NAME:\n", options.test.c_str());
    tb::list_tests();
    std::printf("[%s] FAIL\n", options.test.c_str());
    return 2;
  }
  tb::Bench bench(argc, argv, options);
  tb::Host host(&bench);
  const std::string summary = entry->body(bench, host);
  host.finish_records();
  return bench.finish(summary);
}
