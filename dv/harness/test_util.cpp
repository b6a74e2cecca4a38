// Helpers shared by the top-level scenarios

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>

#include "tests.h"

namespace tb {

std::string format(const char* text, ...) {
  char buffer[512];
  va_list args;
  va_start(args, text);
  std::vsnprintf(buffer, sizeof(buffer), text, args);
  va_end(args);
  return buffer;
}

void progress(Bench& bench, const std::string& text) {
  std::printf("[%s] cycle %llu: %s\n", bench.options().test.c_str(), (unsigned long long)bench.cycle(),
              text.c_str());
  std::fflush(stdout);
}

uint32_t reg_for(double snr_db) {
  return uint32_t(std::lround(noise_variance(snr_db)));
}

// Antennas spread over every block, or gathered into a few
uint64_t random_mask(Rng& rng, int antennas) {
  if (antennas >= kNumAnt) return kAllAntennas;
  std::vector<int> pool;
  if (chance(rng, 0.5)) {
    for (int ant = 0; ant < kNumAnt; ++ant) pool.push_back(ant);
  } else {
    // Gather the antennas into a few blocks, leaving others inactive
    std::vector<int> blocks;
    for (int block = 0; block < kNumBlocks; ++block) blocks.push_back(block);
    std::shuffle(blocks.begin(), blocks.end(), rng);
    const int needed = (antennas + 15) / 16;
    blocks.resize(size_t(uniform_int(rng, needed, kNumBlocks)));
    for (int block : blocks) {
      for (int lane = 0; lane < kLanes; ++lane) pool.push_back(16 * block + lane);
    }
  }
  std::shuffle(pool.begin(), pool.end(), rng);
  uint64_t mask = 0;
  for (int i = 0; i < antennas; ++i) mask |= uint64_t(1) << pool[size_t(i)];
  return mask;
}

// Check the host's view of a job
bool expect_status(Bench& bench, const JobRun* job, int status) {
  if (job == nullptr) return false;
  if (job->eoj && job->status == status) return true;
  bench.error(format("%s ended with status %d, expected %d", job->spec.describe().c_str(), job->status, status));
  return false;
}

void expect_complete(Bench& bench, const JobRun* job) {
  if (!expect_status(bench, job, hmd::kStOk)) return;
  const uint64_t beats = uint64_t(job->spec.groups) * job->spec.elements() * job->spec.beats_per_element();
  if (job->data_beats != beats || job->groups_out != uint32_t(job->spec.groups)) {
    bench.error(format("%s delivered %llu data beats in %u groups, expected %llu", job->spec.describe().c_str(),
                       (unsigned long long)job->data_beats, job->groups_out, (unsigned long long)beats));
  }
}

// Pick a tag that no live job holds
int unused_tag(Host& host, std::initializer_list<int> avoid) {
  for (int tag = 200; tag < 256; ++tag) {
    if (host.live(tag) != nullptr) continue;
    if (std::find(avoid.begin(), avoid.end(), tag) != avoid.end()) continue;
    return tag;
  }
  return 255;
}

void retag(hmd::Beat* beat, int tag) {
  beat->user = (beat->user & ~0xFFu) | uint32_t(tag & 0xFF);
}

// Quiet every port
void quiet_ports(Bench& bench) {
  bench.axil().set_timing(AxilTiming{0, 1.0});
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
  bench.sink(kLlr).set_ready(1.0);
  bench.sink(kTx).set_ready(1.0);
}

// Push a job and make its beats
Planned plan_job(Bench& bench, Host& host, JobSpec spec, int tag) {
  Planned planned;
  spec.tag = tag >= 0 ? tag : host.free_tag();
  const std::vector<GroupData> groups = host.make_groups(spec, ChannelSettings());
  planned.run = host.submit(spec);
  if (planned.run == nullptr) {
    bench.error(format("push of %s refused with reason %d", spec.describe().c_str(), host.last_reason()));
    return planned;
  }
  planned.beats = host.make_beats(*planned.run, groups);
  return planned;
}

}  // namespace tb
