// Output stalls with beats waiting at the heads of the output stores

#include <algorithm>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 4000000;
constexpr int kStallShortest = 60;
constexpr int kStallLongest = 300;
constexpr int kOpenShortest = 1;
constexpr int kOpenLongest = 10;
constexpr int kLongWait = 32;
constexpr int kLongWaitsNeeded = 10;

void start(Bench& bench, Host& host) {
  host.read(hmd::kRegId);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  progress(bench, "block enabled");
}

JobSpec kbest_job(Rng& rng) {
  JobSpec spec;
  spec.kbest = true;
  spec.layers = std::min(4, kNumLayers);
  spec.mask = random_mask(rng, std::min(16, kNumAnt));
  spec.mod = 0x55555555u;
  spec.groups = 2;
  spec.reg = reg_for(20.0);
  spec.llr_scale = 1024;
  return spec;
}

JobSpec downlink_job(Rng& rng) {
  JobSpec spec;
  spec.downlink = true;
  spec.layers = std::min(4, kNumLayers);
  spec.mask = random_mask(rng, std::min(16, kNumAnt));
  spec.reg = reg_for(20.0);
  for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, 16384);
  return spec;
}

JobSpec uplink_job(Rng& rng) {
  JobSpec spec;
  spec.layers = std::min(4, kNumLayers);
  spec.mask = random_mask(rng, std::min(32, kNumAnt));
  spec.mod = 0xAAAAAAAAu;
  spec.reg = reg_for(20.0);
  spec.llr_scale = 2048;
  return spec;
}

// TREADY of one output port: long stretches low with short ones high
struct StallPort {
  int port = 0;
  bool open = false;
  uint64_t until = 0;
  int waited = 0;
  int long_waits = 0;
  int kbest_long_waits = 0;
  uint64_t stalled = 0;

  void drive(Bench& bench) {
    Rng& rng = bench.rng();
    if (bench.cycle() >= until) {
      open = !open;
      until = bench.cycle() + uint64_t(open ? uniform_int(rng, kOpenShortest, kOpenLongest)
                                            : uniform_int(rng, kStallShortest, kStallLongest));
      bench.sink(port).set_ready(open ? 1.0 : 0.0);
    }
  }

  // Counts the cycles a beat waited and the waits of kLongWait cycles
  void watch(Bench& bench, const std::vector<int>& kbest_tags) {
    const StreamSignals& pins = bench.out_pins(port);
    if (!pins.tvalid || pins.tready) {
      waited = 0;
      return;
    }
    ++stalled;
    if (++waited != kLongWait) return;
    ++long_waits;
    const bool eoj = (pins.beat.user >> hmd::kUserEojBit) & 1;
    const int tag = int(pins.beat.user & 0xFF);
    if (!eoj && std::find(kbest_tags.begin(), kbest_tags.end(), tag) != kbest_tags.end()) ++kbest_long_waits;
  }
};

}  // namespace

// K-best, downlink and uplink jobs in turn, with TREADY low on the LLR and
// TX ports for up to 300 cycles at a time, so that the heads of the output
// beat buffer and of the K-best store wait for many cycles. Every output beat
// is checked against the model.
std::string test_stall_head(Bench& bench, Host& host) {
  start(bench, host);
  const uint32_t config = host.read(hmd::kRegConfig);
  if (!((config >> 27) & 1)) {
    bench.error(format("CONFIG 0x%08x has bit 27 clear: this build has no K-best mode", config));
    return "no K-best mode";
  }
  Rng& rng = bench.rng();
  StallPort ports[2];
  ports[0].port = kLlr;
  ports[1].port = kTx;
  for (StallPort& port : ports) bench.sink(port.port).set_ready(0.0);

  // Push the jobs with both ports stalled
  std::vector<JobRun*> runs;
  std::vector<int> kbest_tags;
  const JobSpec specs[] = {kbest_job(rng), downlink_job(rng), uplink_job(rng), downlink_job(rng),
                           kbest_job(rng)};
  for (JobSpec spec : specs) {
    spec.tag = host.free_tag();
    ChannelSettings channel;
    channel.snr_db = 20.0;
    JobRun* job = host.run_job(spec, host.make_groups(spec, channel));
    if (job == nullptr) break;
    runs.push_back(job);
    if (spec.kbest) kbest_tags.push_back(spec.tag);
    progress(bench, "pushed " + job->spec.describe());
  }

  // Stall both ports until every job has ended
  const uint64_t begin = bench.cycle();
  while (!host.all_done() && !bench.stopped()) {
    if (bench.cycle() - begin > kJobTimeout) {
      bench.error("timed out waiting for the end-of-job beats");
      break;
    }
    for (StallPort& port : ports) port.drive(bench);
    if (host.ended_unread() >= 4) host.service();
    bench.step();
    for (StallPort& port : ports) port.watch(bench, kbest_tags);
  }
  progress(bench, format("LLR waited %llu cycles with TVALID high, %d waits of %d cycles, %d of them on K-best "
                         "beats", (unsigned long long)ports[0].stalled, ports[0].long_waits, kLongWait,
                         ports[0].kbest_long_waits));
  progress(bench, format("TX waited %llu cycles with TVALID high, %d waits of %d cycles",
                         (unsigned long long)ports[1].stalled, ports[1].long_waits, kLongWait));

  for (StallPort& port : ports) bench.sink(port.port).set_ready(1.0);
  host.drain(kJobTimeout);
  for (JobRun* job : runs) expect_complete(bench, job);

  // The stalls must have held beats on both ports and K-best beats on LLR
  if (ports[0].long_waits < kLongWaitsNeeded || ports[1].long_waits < kLongWaitsNeeded ||
      ports[0].kbest_long_waits < kLongWaitsNeeded) {
    bench.error(format("too few long waits: LLR %d (K-best %d), TX %d, at least %d each", ports[0].long_waits,
                       ports[0].kbest_long_waits, ports[1].long_waits, kLongWaitsNeeded));
  }
  return format("%zu jobs, LLR %d waits of %d cycles (K-best %d), TX %d", runs.size(), ports[0].long_waits,
                kLongWait, ports[0].kbest_long_waits, ports[1].long_waits);
}

}  // namespace tb
