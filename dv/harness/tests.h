// Top-level test scenarios

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include <initializer_list>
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
std::string test_jacobi_accuracy(Bench& bench, Host& host);
std::string test_jacobi_throughput(Bench& bench, Host& host);
std::string test_mix(Bench& bench, Host& host);
std::string test_reconfig(Bench& bench, Host& host);
// Downlink scenarios
std::string test_downlink(Bench& bench, Host& host);
std::string test_dl_accuracy(Bench& bench, Host& host);
std::string test_dl_throughput(Bench& bench, Host& host);
// Completion statistics
std::string test_stats(Bench& bench, Host& host);

void list_tests();

// Helpers shared by the scenarios
std::string format(const char* text, ...) __attribute__((format(printf, 1, 2)));
void progress(Bench& bench, const std::string& text);
uint32_t reg_for(double snr_db);
bool expect_status(Bench& bench, const JobRun* job, int status);
void expect_complete(Bench& bench, const JobRun* job);
int unused_tag(Host& host, std::initializer_list<int> avoid);
void retag(hmd::Beat* beat, int tag);

}  // namespace tb

#endif
