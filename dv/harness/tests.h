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
void list_tests();

}  // namespace tb

#endif
