// Top-level test scenarios

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include <string>

#include "host.h"

namespace tb {

using TestBody = std::string (*)(Bench& bench, Host& host);

struct TestEntry {
  const char* name;
  TestBody body;
  const char* about;
};

const TestEntry* find_test(const std::string& name);

// Tests kept in their own files
std::string test_accuracy(Bench& bench, Host& host);
std::string test_mix(Bench& bench, Host& host);
std::string test_reconfig(Bench& bench, Host& host);
// Downlink scenarios
std::string test_downlink(Bench& bench, Host& host);
std::string test_dl_accuracy(Bench& bench, Host& host);
std::string test_dl_throughput(Bench& bench, Host& host);

void list_tests();

}  // namespace tb

#endif
