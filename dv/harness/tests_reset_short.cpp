// Short resets from random state

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 4000000;
constexpr int kKbestLayers = kNumLayers < 8 ? kNumLayers : 8;

uint32_t uniform_mods(int code) {
  return uint32_t(0x55555555u) * uint32_t(code & 3);
}

// Short jobs of each kind
JobSpec exact_spec(Rng& rng) {
  JobSpec spec;
  spec.mask = random_mask(rng, std::min(uniform_int(rng, 8, 16), kNumAnt));
  spec.layers = uniform_int(rng, 1, std::min(4, kNumLayers));
  spec.gsize = uniform_int(rng, 0, 1);
  spec.mod = uniform_mods(uniform_int(rng, 0, 3));
  spec.reg = reg_for(uniform(rng, 10.0, 30.0));
  spec.llr_scale = 1024;
  return spec;
}

JobSpec downlink_spec(Rng& rng) {
  JobSpec spec;
  spec.downlink = true;
  spec.mask = random_mask(rng, std::min(uniform_int(rng, 8, 16), kNumAnt));
  spec.layers = uniform_int(rng, 1, std::min(4, kNumLayers));
  spec.gsize = uniform_int(rng, 0, 1);
  spec.reg = reg_for(uniform(rng, 10.0, 30.0));
  spec.mod = uint32_t(rng());
  spec.llr_scale = 2048;
  for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, uint32_t(uniform_int(rng, 4096, 65535)));
  return spec;
}

JobSpec kbest_spec(Rng& rng, int groups) {
  JobSpec spec;
  spec.kbest = true;
  spec.groups = groups;
  spec.layers = uniform_int(rng, std::min(2, kKbestLayers), kKbestLayers);
  spec.mask = random_mask(rng, std::max(spec.layers, std::min(uniform_int(rng, 8, 32), kNumAnt)));
  spec.gsize = 0;
  spec.mod = chance(rng, 0.5) ? uniform_mods(uniform_int(rng, 0, 3)) : uint32_t(rng());
  spec.reg = reg_for(uniform(rng, 10.0, 30.0));
  spec.llr_scale = 1024;
  return spec;
}

JobRun* run_spec(Bench& bench, Host& host, JobSpec spec) {
  spec.tag = host.free_tag();
  ChannelSettings channel;
  channel.snr_db = uniform(bench.rng(), 10.0, 30.0);
  JobRun* job = host.run_job(spec, host.make_groups(spec, channel));
  if (job != nullptr) progress(bench, "pushed " + job->spec.describe());
  return job;
}

// Offer a write and a read in the first cycle after reset
void first_cycle_access(Bench& bench, const std::string& when) {
  const AxilTiming timing = bench.axil().timing();
  bench.axil().set_timing(AxilTiming{0, 1.0});
  OpPtr write = bench.axil().write(hmd::kRegCtrl, 1);
  OpPtr read = bench.axil().read(hmd::kRegId);
  bench.step();
  bench.axil().set_timing(timing);
  const AxilSignals& pins = bench.axil_pins();
  if (!pins.awready || !pins.wready || !pins.arready) {
    bench.error(format("%s: AWREADY %d, WREADY %d, ARREADY %d in the first cycle after reset", when.c_str(),
                       int(pins.awready), int(pins.wready), int(pins.arready)));
  }
  bench.wait_until([&] { return write->done && read->done; }, 1000, "the first register accesses");
  if (read->rdata != hmd::kIdValue) bench.error(format("%s: ID read 0x%08x", when.c_str(), read->rdata));
}

// One exact, one downlink and one K-best job together, checked to the end
void three_jobs(Bench& bench, Host& host, const std::string& when) {
  progress(bench, "exact, downlink and K-best jobs after " + when);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  std::vector<JobRun*> jobs;
  jobs.push_back(run_spec(bench, host, exact_spec(bench.rng())));
  jobs.push_back(run_spec(bench, host, downlink_spec(bench.rng())));
  jobs.push_back(run_spec(bench, host, kbest_spec(bench.rng(), 1)));
  host.drain(kJobTimeout);
  for (JobRun* job : jobs) expect_complete(bench, job);
}

// Reset while the K-best levels pass elements on, so that a level's input
// valid is high at some of the reset edges
void reset_in_search(Bench& bench, Host& host, int edges) {
  JobRun* search = run_spec(bench, host, kbest_spec(bench.rng(), 3));
  run_spec(bench, host, exact_spec(bench.rng()));
  if (search == nullptr) return;
  bench.wait_until([&] { return search->data_beats >= 1; }, kJobTimeout, "K-best output before the reset");
  bench.run(uint64_t(uniform_int(bench.rng(), 0, 7)));
  progress(bench, format("reset for %d rising edge%s during the K-best search", edges, edges > 1 ? "s" : ""));
  bench.reset(edges);
}

}  // namespace

// Resets of one and two rising edges, the first from random state, with the
// bound checkers on from the first cycle after each
std::string test_reset_short(Bench& bench, Host& host) {
  const int first = bench.options().first_reset;
  if (first < 1 || first > 2) {
    bench.error("the test needs +first_reset=1 or +first_reset=2");
    return "no first reset length";
  }
  if (!bench.kbest_built()) {
    bench.error("this build has no K-best mode");
    return "no K-best mode";
  }
  progress(bench, format("out of resets of %d rising edge%s, the first from random state", first,
                         first > 1 ? "s" : ""));
  const std::string start_reset = format("the %d-edge reset at the start", first);
  first_cycle_access(bench, start_reset);
  three_jobs(bench, host, start_reset);

  int resets = 0;
  for (int edges : {1, 2}) {
    if (bench.stopped()) break;
    reset_in_search(bench, host, edges);
    const std::string when = format("the %d-edge reset in the search", edges);
    first_cycle_access(bench, when);
    three_jobs(bench, host, when);
    resets++;
  }
  return format("%d-edge reset from random state and %d resets of one and two edges in the K-best search, each "
                "followed by a first-cycle access and exact, downlink and K-best jobs",
                first, resets);
}

}  // namespace tb
