// Top-level test scenarios

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include <cstdint>
#include <initializer_list>
#include <string>
#include <vector>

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
std::string test_reconfig_r12(Bench& bench, Host& host);
std::string test_reconfig_sweep(Bench& bench, Host& host);
std::string test_latency_few(Bench& bench, Host& host);
std::string test_inbuf(Bench& bench, Host& host);
std::string test_winclose(Bench& bench, Host& host);
std::string test_mix_jacobi(Bench& bench, Host& host);
std::string test_overlap(Bench& bench, Host& host);
// Uplink Jacobi scenarios
std::string test_jacobi(Bench& bench, Host& host);
std::string test_jacobi_b2b(Bench& bench, Host& host);
// Downlink scenarios
std::string test_downlink(Bench& bench, Host& host);
std::string test_dl_accuracy(Bench& bench, Host& host);
std::string test_dl_throughput(Bench& bench, Host& host);
// Completion statistics
std::string test_stats(Bench& bench, Host& host);

void list_tests();

// One group as the bound apply monitor saw it, from its W slot record. The
// issues are those between the take of this record and the next.
struct ApplyGroup {
  int tag = 0;
  int ctx = 0;
  int group = 0;
  int layers = 0;
  int blocks = 0;
  int gsize = 0;
  uint32_t modulation = 0;
  int flags = 0;
  int64_t issues = 0;
  int64_t first_issue = 0;
  int64_t last_issue = 0;
  int64_t taken = 0;
};

// Groups reported by the monitor since the list was last cleared
std::vector<ApplyGroup>& apply_groups();

// Helpers shared by the scenarios
constexpr uint64_t kAllAntennas = ~uint64_t(0) >> (64 - kNumAnt);

std::string format(const char* text, ...) __attribute__((format(printf, 1, 2)));
void progress(Bench& bench, const std::string& text);
uint32_t reg_for(double snr_db);
uint64_t random_mask(Rng& rng, int antennas);
bool expect_status(Bench& bench, const JobRun* job, int status);
void expect_complete(Bench& bench, const JobRun* job);
int unused_tag(Host& host, std::initializer_list<int> avoid);
void retag(hmd::Beat* beat, int tag);

// A job pushed now, with its beats made but not yet sent. A tag of -1 takes
// a free one.
struct Planned {
  JobRun* run = nullptr;
  JobBeats beats;
};

Planned plan_job(Bench& bench, Host& host, JobSpec spec, int tag = -1);

// Sources without gaps, sinks always ready and register accesses accepted in
// the cycle they are first driven, so that a case's offsets land on exact
// cycles
void quiet_ports(Bench& bench);

}  // namespace tb

#endif
