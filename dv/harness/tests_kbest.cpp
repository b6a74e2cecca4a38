// K-best mode through the top level

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 4000000;
constexpr uint64_t kLatencyLimit = 900;
constexpr double kCyclesPerElementLimit = 5.99;
constexpr int kKbestLayers = kNumLayers < 8 ? kNumLayers : 8;
constexpr int kElementInterval = 4;

uint32_t uniform_mods(int code) {
  return uint32_t(0x55555555u) * uint32_t(code & 3);
}

int antennas_at_most(int antennas) {
  return std::min(antennas, kNumAnt);
}

JobSpec kbest_spec(int layers, uint64_t mask, uint32_t mod, int gsize, int groups, double snr_db = 20.0) {
  JobSpec spec;
  spec.kbest = true;
  spec.layers = layers;
  spec.mask = mask;
  spec.mod = mod;
  spec.gsize = gsize;
  spec.groups = groups;
  spec.reg = reg_for(snr_db);
  spec.llr_scale = 1024;
  return spec;
}

void start(Bench& bench, Host& host) {
  host.read(hmd::kRegId);
  host.read(hmd::kRegConfig);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  progress(bench, "block enabled");
}

// A K-best test cannot run on a build without the mode, so it fails there
bool need_kbest(Bench& bench, Host& host) {
  const uint32_t config = host.read(hmd::kRegConfig);
  if ((config >> 27) & 1) return true;
  bench.error(format("CONFIG 0x%08x has bit 27 clear: this build has no K-best mode", config));
  return false;
}

JobRun* run_spec(Bench& bench, Host& host, JobSpec spec, const ChannelSettings& channel,
                 const SendPlan& plan = SendPlan()) {
  spec.tag = host.free_tag();
  JobRun* job = host.run_job(spec, host.make_groups(spec, channel), plan);
  if (job != nullptr) progress(bench, "pushed " + job->spec.describe());
  return job;
}

void expect_latency(Bench& bench, const char* what, uint64_t* worst) {
  const Monitors& monitors = bench.monitors();
  if (monitors.latencies().empty()) {
    bench.error(std::string(what) + ": no group latency was measured");
    return;
  }
  for (const Monitors::Latency& entry : monitors.latencies()) {
    *worst = std::max(*worst, entry.cycles);
    if (entry.cycles > kLatencyLimit) {
      bench.error(format("%s: group %d of job %d took %llu cycles from its last estimate beat to its first "
                         "LLR beat, limit %llu",
                         what, entry.group, entry.serial, (unsigned long long)entry.cycles,
                         (unsigned long long)kLatencyLimit));
    }
  }
}

void random_backpressure(Bench& bench) {
  Rng& rng = bench.rng();
  bench.sink(kLlr).set_ready(uniform(rng, 0.4, 1.0));
  bench.sink(kTx).set_ready(uniform(rng, 0.4, 1.0));
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(uniform(rng, 0.0, 0.3));
}

// One K-best job of the bit-exact run, with the channel it is drawn on
struct KbestPlan {
  JobSpec spec;
  ChannelSettings channel;
  const char* kind = "random";
};

}  // namespace

// K-best jobs of every layer count, modulation, antenna count and group
// size, near-singular and rank-deficient groups at zero regularization, and
// saturating LLRs, every output beat and record against the model
std::string test_kbest(Bench& bench, Host& host) {
  start(bench, host);
  if (!need_kbest(bench, host)) return "no K-best mode";
  Rng& rng = bench.rng();
  const int total = bench.options().groups > 0 ? bench.options().groups : 72;
  static const int kAntennas[] = {8, 16, 32, 48, 64};

  // Every layer count with each modulation, then mixed ones
  std::vector<KbestPlan> plans;
  int index = 0;
  for (int layers = 1; layers <= kKbestLayers; ++layers) {
    for (int code = 0; code <= 4; ++code, ++index) {
      KbestPlan plan;
      const int antennas = std::max(8, antennas_at_most(kAntennas[index % 5]));
      const uint32_t mod = code < 4 ? uniform_mods(code) : uint32_t(rng());
      plan.channel.snr_db = uniform(rng, 10.0, 30.0);
      plan.spec = kbest_spec(layers, random_mask(rng, antennas), mod, index % 3, 1, plan.channel.snr_db);
      plan.kind = code < 4 ? "uniform modulation" : "mixed modulation";
      plans.push_back(plan);
    }
  }

  // Clamped pivots at zero regularization
  for (int layers = 2; layers <= kKbestLayers; layers += 2) {
    for (int copy = 0; copy < 2; ++copy) {
      KbestPlan plan;
      plan.channel.snr_db = 30.0;
      if (copy) {
        plan.channel.copy_layer = layers - 1;
      } else {
        plan.channel.zero_layer = uniform_int(rng, 0, layers - 1);
      }
      plan.spec = kbest_spec(layers, random_mask(rng, antennas_at_most(uniform_int(rng, 8, 64))), uint32_t(rng()),
                             0, 1, 30.0);
      plan.spec.reg = 0;
      plan.kind = copy ? "copied layer, zero regularization" : "zero layer, zero regularization";
      plans.push_back(plan);
    }
  }
  {
    KbestPlan plan;
    plan.channel.snr_db = 25.0;
    plan.spec = kbest_spec(kKbestLayers, random_mask(rng, 8), uniform_mods(2), 0, 1, 25.0);
    plan.spec.reg = 0;
    plan.kind = "regular channel, zero regularization";
    plans.push_back(plan);
  }

  // Saturating LLRs
  for (int code = 0; code < 4; ++code) {
    KbestPlan plan;
    plan.channel.snr_db = 35.0;
    plan.spec = kbest_spec(std::min(4, kKbestLayers), random_mask(rng, antennas_at_most(32)), uniform_mods(code),
                           0, 1, 35.0);
    plan.spec.llr_scale = 65535;
    plan.kind = "saturating LLRs";
    plans.push_back(plan);
  }

  // Random jobs up to the group count
  int planned_groups = 0;
  for (const KbestPlan& plan : plans) planned_groups += plan.spec.groups;
  while (planned_groups < total) {
    KbestPlan plan;
    const int antennas = antennas_at_most(kAntennas[uniform_int(rng, 0, 4)]);
    plan.channel.snr_db = uniform(rng, 5.0, 35.0);
    plan.spec = kbest_spec(uniform_int(rng, 1, std::min(kKbestLayers, antennas)), random_mask(rng, antennas),
                           chance(rng, 0.5) ? uniform_mods(uniform_int(rng, 0, 3)) : uint32_t(rng()),
                           uniform_int(rng, 0, 2), std::min(total - planned_groups, uniform_int(rng, 1, 3)),
                           plan.channel.snr_db);
    plan.spec.llr_scale = uint32_t(std::lround(std::exp(uniform(rng, std::log(64.0), std::log(16384.0)))));
    if (chance(rng, 0.1)) plan.spec.reg = uint32_t(rng() & 0x3FFFFFF);
    plans.push_back(plan);
    planned_groups += plan.spec.groups;
  }
  progress(bench, format("%zu K-best jobs of %d groups planned", plans.size(), planned_groups));

  std::map<std::string, int> coverage;
  std::vector<JobRun*> runs;
  std::vector<const KbestPlan*> of_run;
  int groups_sent = 0;
  for (const KbestPlan& plan : plans) {
    if (bench.stopped()) break;
    host.wait_room(4, kJobTimeout);
    bench.wait_until([&] { return bench.source(kRx).pending() < 2000; }, kJobTimeout, "room for the next job");
    random_backpressure(bench);
    JobRun* job = run_spec(bench, host, plan.spec, plan.channel);
    if (job == nullptr) break;
    runs.push_back(job);
    of_run.push_back(&plan);
    groups_sent += plan.spec.groups;
    coverage[format("%2d antennas", plan.spec.antennas())] += plan.spec.groups;
    coverage[format("S=%d", plan.spec.subcarriers())] += plan.spec.groups;
    coverage[format("%d layers", plan.spec.layers)] += plan.spec.groups;
    coverage[plan.kind] += plan.spec.groups;
    for (int layer = 0; layer < plan.spec.layers; ++layer) coverage[format("mod %d layers", plan.spec.mod_of(layer))]++;
    if (chance(rng, 0.3)) host.poke();
  }
  host.drain(kJobTimeout);

  // Outcomes the model cannot see: every job complete, the corner groups
  // flagged and the saturating jobs saturated
  int flagged = 0;
  uint64_t saturated = 0;
  for (size_t i = 0; i < runs.size(); ++i) {
    const JobRun* job = runs[i];
    expect_complete(bench, job);
    const KbestPlan& plan = *of_run[i];
    const bool corner = plan.channel.zero_layer >= 0 || plan.channel.copy_layer >= 0;
    if (corner && job->ns_groups != uint32_t(job->spec.groups)) {
      bench.error(format("%s (%s): %u of %d groups flagged near-singular", job->spec.describe().c_str(), plan.kind,
                         job->ns_groups, job->spec.groups));
    }
    flagged += int(job->ns_groups);
    if (std::string(plan.kind) == "saturating LLRs") {
      saturated += job->llr_saturated;
      if (job->llr_saturated == 0) bench.error(job->spec.describe() + ": no LLR saturated at LLR scale 65535");
    }
  }
  for (int layers = 1; layers <= kKbestLayers; ++layers) {
    if (coverage.count(format("%d layers", layers)) == 0) bench.error(format("no group of %d layers ran", layers));
  }

  std::printf("[%s] K-best groups by setting\n", bench.options().test.c_str());
  for (const auto& entry : coverage) std::printf("  %-36s %6d\n", entry.first.c_str(), entry.second);
  return format("%zu K-best jobs, %d groups bit-exact, %d near-singular groups, %llu saturated LLRs in the "
                "saturating jobs",
                runs.size(), groups_sent, flagged, (unsigned long long)saturated);
}

// Refusals of K-best pushes, with the reasons of the interface chapter for
// this build's CONFIG[27], then a job that runs normally
std::string test_kbest_refusals(Bench& bench, Host& host) {
  start(bench, host);
  const uint32_t config = host.read(hmd::kRegConfig);
  const bool built = (config >> 27) & 1;
  progress(bench, format("CONFIG 0x%08x, K-best mode %s", config, built ? "built" : "not built"));
  const int not_built = hmd::kRsnNotBuilt;

  struct Case {
    const char* name;
    int built_reason;
    int unbuilt_reason;
    std::function<void(JobSpec&)> change;
  };
  const uint64_t eight = random_mask(bench.rng(), 8);
  const std::vector<Case> cases = {
      {"K-best with MODE 1", hmd::kRsnRange, hmd::kRsnRange, [](JobSpec& s) { s.jacobi = true; }},
      {"K-best downlink with MODE 1", hmd::kRsnRange, hmd::kRsnRange,
       [](JobSpec& s) { s.downlink = true; s.jacobi = true; }},
      {"K-best, group count 0", hmd::kRsnRange, hmd::kRsnRange, [](JobSpec& s) { s.groups = 0; }},
      {"K-best, LLR scale 0", hmd::kRsnRange, hmd::kRsnRange, [](JobSpec& s) { s.llr_scale = 0; }},
      {"K-best, layers above NUM_LAYERS", hmd::kRsnRange, hmd::kRsnRange,
       [](JobSpec& s) { s.layers = kNumLayers + 1; }},
      {"K-best downlink", 10, not_built, [](JobSpec& s) { s.downlink = true; }},
      {"K-best downlink with equalized-symbol output", 10, not_built,
       [](JobSpec& s) { s.downlink = true; s.symbols_out = true; }},
      {"K-best, equalized-symbol output", 12, not_built, [](JobSpec& s) { s.symbols_out = true; }},
      {"K-best, seven antennas", hmd::kRsnFewAnt, not_built, [](JobSpec& s) { s.mask = 0x7F; }},
      {"K-best downlink, seven antennas", hmd::kRsnFewAnt, not_built,
       [](JobSpec& s) { s.downlink = true; s.mask = 0x7F; }},
      {"K-best downlink at a 252 to 1 power spread", hmd::kRsnPower, not_built,
       [](JobSpec& s) { s.downlink = true; s.power[0] = (1u << 16) | 252u; }},
  };
  std::vector<Case> all = cases;
  if (kNumLayers >= 9) {
    all.push_back({"K-best, nine layers", 11, not_built, [](JobSpec& s) { s.layers = 9; }});
    all.push_back({"K-best, nine layers with equalized-symbol output", 11, not_built,
                   [](JobSpec& s) { s.layers = 9; s.symbols_out = true; }});
    all.push_back({"K-best downlink, nine layers", 10, not_built, [](JobSpec& s) { s.downlink = true; s.layers = 9; }});
    all.push_back({"K-best, nine layers on eight antennas", hmd::kRsnLayers, not_built,
                   [eight](JobSpec& s) { s.mask = eight; s.layers = 9; }});
  }

  int checked = 0;
  int wrong = 0;
  std::printf("[%s] refused K-best pushes\n", bench.options().test.c_str());
  std::printf("  %-52s %8s %8s\n", "push", "expected", "reason");
  for (const Case& entry : all) {
    if (bench.stopped()) break;
    JobSpec spec = kbest_spec(std::min(2, kNumLayers), kAllAntennas, uniform_mods(1), 0, 1);
    for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, 16384);
    entry.change(spec);
    spec.tag = host.free_tag();
    const int expected = built ? entry.built_reason : entry.unbuilt_reason;
    JobRun* accepted = host.submit(spec);
    const int reason = accepted != nullptr ? hmd::kRsnNone : host.last_reason();
    std::printf("  %-52s %8d %8d%s\n", entry.name, expected, reason, reason == expected ? "" : "  wrong");
    checked++;
    if (reason != expected) {
      wrong++;
      bench.error(format("push of %s (%s) gave reason %d, expected %d", spec.describe().c_str(), entry.name, reason,
                         expected));
      if (accepted != nullptr) host.abort(spec.tag);
    }
    const uint32_t error = host.read(hmd::kRegError);
    if (reason != hmd::kRsnNone && ((error & 0xF) != uint32_t(reason) || !((error >> 8) & 1))) {
      bench.error(format("ERROR reads 0x%08x after a refusal with reason %d", error, reason));
    }
    host.read(hmd::kRegIrqStatus);
    host.write(hmd::kRegError, 0x100);
    host.write(hmd::kRegIrqStatus, hmd::kIrqRefused);
  }

  // A K-best job that the build takes, or the same shape refused as not built
  JobSpec valid = kbest_spec(std::min(2, kNumLayers), kAllAntennas, uniform_mods(1), 0, 1);
  valid.tag = host.free_tag();
  ChannelSettings channel;
  JobRun* job = host.submit(valid);
  const int reason = job != nullptr ? hmd::kRsnNone : host.last_reason();
  const int expected = built ? hmd::kRsnNone : not_built;
  std::printf("  %-52s %8d %8d%s\n", "K-best, 2 layers, LLR output", expected, reason,
              reason == expected ? "" : "  wrong");
  checked++;
  if (reason != expected) {
    wrong++;
    bench.error(format("push of %s gave reason %d, expected %d", valid.describe().c_str(), reason, expected));
  }
  if (job != nullptr) host.send(host.make_beats(*job, host.make_groups(valid, channel)));
  host.drain(kJobTimeout);
  if (job != nullptr && built) expect_complete(bench, job);

  // The refusals left no job behind, so an exact job runs as before
  JobSpec exact = kbest_spec(std::min(2, kNumLayers), kAllAntennas, uniform_mods(1), 0, 1);
  exact.kbest = false;
  JobRun* after = run_spec(bench, host, exact, channel);
  host.drain(kJobTimeout);
  expect_complete(bench, after);
  host.read(hmd::kRegQueueLevel);
  return format("%d K-best pushes with the mode %s, %d with the wrong reason", checked, built ? "built" : "not built",
                wrong);
}

// Aborts and tag errors while K-best elements are in the search and while
// the next group's weights are being built. The beats of the later groups
// are held back, so that a foreign beat on RX is judged at a known time.
std::string test_kbest_errors(Bench& bench, Host& host) {
  start(bench, host);
  if (!need_kbest(bench, host)) return "no K-best mode";
  Rng& rng = bench.rng();
  int cases = 0;

  enum class Moment { kSearch, kBuild };
  enum class Fault { kAbort, kTag };
  struct Case {
    Moment moment;
    Fault fault;
    int offset;        // output beats seen, or cycles after the next group's last estimate beat
    int antennas;
  };
  std::vector<Case> list;
  for (Fault fault : {Fault::kAbort, Fault::kTag}) {
    for (int beats : {0, 1, 7, 40, 120}) list.push_back({Moment::kSearch, fault, beats, antennas_at_most(64)});
    for (int beats : {0, 20}) list.push_back({Moment::kSearch, fault, beats, 8});
    for (int delay : {0, 60, 120, 180, 240, 300, 400}) list.push_back({Moment::kBuild, fault, delay, antennas_at_most(64)});
    for (int delay : {40, 150}) list.push_back({Moment::kBuild, fault, delay, 8});
  }

  std::printf("[%s] K-best faults\n", bench.options().test.c_str());
  for (const Case& entry : list) {
    if (bench.stopped()) break;
    bench.sink(kLlr).set_ready(uniform(rng, 0.5, 1.0));
    for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(uniform(rng, 0.0, 0.2));
    JobSpec spec = kbest_spec(kKbestLayers, random_mask(rng, entry.antennas), uint32_t(rng()), 0, 3);
    spec.tag = host.free_tag();
    ChannelSettings channel;
    JobRun* job = host.submit(spec);
    if (job == nullptr) {
      bench.error("push of " + spec.describe() + " refused with reason " + std::to_string(host.last_reason()));
      break;
    }
    JobBeats beats = host.make_beats(*job, host.make_groups(spec, channel));

    // Groups 0 and 1 go out at once; group 2 is held back until after the fault
    JobBeats early;
    early.ce = {beats.ce[0], beats.ce[1]};
    early.rx = {beats.rx[0], beats.rx[1]};
    host.send(early);
    const char* moment = entry.moment == Moment::kSearch ? "output beats of group 0" : "cycles after group 1's estimates";
    if (entry.moment == Moment::kSearch) {
      bench.wait_until([&] { return job->data_beats >= uint64_t(entry.offset) + 1 || job->eoj; }, kJobTimeout,
                       "the first LLR beats");
    } else {
      bench.wait_until([&] { return job->ce_groups >= 2 || job->eoj; }, kJobTimeout, "group 1's estimates");
      bench.run(uint64_t(entry.offset));
    }
    const uint64_t beats_before = job->data_beats;
    const int expected = entry.fault == Fault::kAbort ? hmd::kStAbort : hmd::kStTag;
    if (entry.fault == Fault::kAbort) {
      host.abort(spec.tag);
      host.send(JobBeats{{beats.ce[2]}, {beats.rx[2]}, {}});
    } else {
      // Only once every sample of group 1 was taken does RX judge the foreign beat next
      bench.wait_until([&] { return bench.source(kRx).pending() == 0; }, kJobTimeout, "group 1's samples");
      hmd::Beat foreign = beats.rx[2].front();
      retag(&foreign, unused_tag(host, {spec.tag}));
      bench.source(kRx).push(foreign);
    }
    host.drain(kJobTimeout);
    expect_status(bench, job, expected);
    const uint64_t group_beats = uint64_t(spec.elements()) * spec.beats_per_element();
    std::printf("  %-6s at %3d %-34s %dx%d: %llu data beats before, %llu after (%llu a group)\n",
                entry.fault == Fault::kAbort ? "abort" : "RX tag", entry.offset, moment, spec.antennas(),
                spec.layers, (unsigned long long)beats_before, (unsigned long long)job->data_beats,
                (unsigned long long)group_beats);
    if (entry.moment == Moment::kSearch && job->data_beats < beats_before) {
      bench.error("the killed job delivered fewer beats than it had already shown");
    }
    cases++;

    // A clean K-best job after each fault
    JobRun* clean = run_spec(bench, host, kbest_spec(kKbestLayers, random_mask(rng, 8), uint32_t(rng()), 0, 1),
                             channel);
    host.drain(kJobTimeout);
    expect_complete(bench, clean);
  }
  return format("%d K-best faults, each followed by a clean K-best job", cases);
}

// K-best jobs next to exact, Jacobi and downlink jobs in both orders, and
// consecutive K-best jobs with another noise variance and a channel 6 dB
// stronger (design review KB4)
std::string test_kbest_neighbors(Bench& bench, Host& host) {
  start(bench, host);
  if (!need_kbest(bench, host)) return "no K-best mode";
  Rng& rng = bench.rng();
  enum Kind { kExact, kJacobi, kDownlink };
  static const char* const kKinds[] = {"exact", "Jacobi", "downlink"};

  auto other = [&](Kind kind, int antennas) {
    JobSpec spec = kbest_spec(std::min(kNumLayers, antennas), random_mask(rng, antennas), uint32_t(rng()),
                              uniform_int(rng, 0, 1), 2);
    spec.kbest = false;
    spec.jacobi = kind == kJacobi;
    spec.iterations = uniform_int(rng, 1, 4);
    spec.jacobi_weight = 26214;
    spec.downlink = kind == kDownlink;
    for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, uint32_t(uniform_int(rng, 8192, 32768)));
    return spec;
  };
  auto kbest = [&](int antennas) {
    return kbest_spec(std::min(kKbestLayers, antennas), random_mask(rng, antennas), uint32_t(rng()),
                      uniform_int(rng, 0, 1), 2);
  };

  // Pairs in both orders, at full width and at 8 antennas, queued while
  // admission is off so that each job's inputs wait at the ports
  int pairs = 0;
  std::vector<JobRun*> runs;
  for (int antennas : {antennas_at_most(64), 8}) {
    for (Kind kind : {kExact, kJacobi, kDownlink}) {
      for (int order = 0; order < 2 && !bench.stopped(); ++order) {
        progress(bench, format("%s %s at %d antennas", order == 0 ? "K-best, then" : "then K-best after",
                               kKinds[kind], antennas));
        random_backpressure(bench);
        host.enable(false);
        std::vector<JobSpec> specs = order == 0 ? std::vector<JobSpec>{kbest(antennas), other(kind, antennas)}
                                                : std::vector<JobSpec>{other(kind, antennas), kbest(antennas)};
        specs.push_back(kbest(antennas));
        for (const JobSpec& spec : specs) {
          JobRun* job = run_spec(bench, host, spec, ChannelSettings());
          if (job != nullptr) runs.push_back(job);
        }
        host.enable(true);
        host.drain(kJobTimeout);
        pairs++;
      }
    }
  }

  // KB4: the channel 6 dB stronger and the noise variance of another SNR,
  // both orders, back to back with the first job's search still busy
  progress(bench, "consecutive K-best jobs with another noise variance and a channel 6 dB apart (KB4)");
  int k4 = 0;
  for (int round = 0; round < 4 && !bench.stopped(); ++round) {
    bench.sink(kLlr).set_ready(uniform(rng, 0.6, 1.0));
    for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
    const bool strong_first = round % 2 == 1;
    const int antennas = round < 2 ? antennas_at_most(64) : 8;
    for (int which = 0; which < 2; ++which) {
      const bool strong = (which == 0) == strong_first;
      ChannelSettings channel;
      channel.h_rms = strong ? 2.0 * kChannelRms : kChannelRms;
      channel.snr_db = strong ? 28.0 : 12.0;
      JobSpec spec = kbest_spec(std::min(kKbestLayers, antennas), random_mask(rng, antennas), uniform_mods(2), 0,
                                2);
      spec.reg = uint32_t(std::lround(noise_variance(channel.snr_db, channel.h_rms)));
      JobRun* job = run_spec(bench, host, spec, channel);
      if (job != nullptr) runs.push_back(job);
      k4++;
    }
    host.drain(kJobTimeout);
  }
  for (JobRun* job : runs) expect_complete(bench, job);
  return format("%d pairs of K-best and exact, Jacobi or downlink jobs in both orders, %d KB4 jobs, %zu jobs "
                "bit-exact",
                pairs, k4, runs.size());
}

namespace {

// One K-best stream of the throughput test
struct StreamRow {
  int antennas = 0;
  int groups = 0;
  uint64_t elements = 0;
  double cycles = 0.0;
  double aim = 0.0;
  uint64_t latency = 0;
};

// K-best streams at every antenna count with the LLR port ready 95%. With
// judge clear the limits are only printed, for a test that runs the streams
// to reach the random state of what follows them.
std::vector<StreamRow> run_kbest_streams(Bench& bench, Host& host, bool judge) {
  Rng& rng = bench.rng();
  const int groups = bench.options().groups > 0 ? bench.options().groups : 24;
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
  std::vector<StreamRow> rows;
  for (int antennas : {64, 32, 16, 8}) {
    if (antennas > kNumAnt || bench.stopped()) continue;
    StreamRow row;
    row.antennas = antennas;
    row.groups = antennas == 64 ? groups : std::max(4, groups / 3);
    JobSpec spec = kbest_spec(kKbestLayers, random_mask(rng, antennas), uniform_mods(3), 0, row.groups);
    spec.llr_scale = 2048;
    row.aim = double(std::max(spec.block_count(), kElementInterval));
    bench.monitors().restart();
    bench.sink(kLlr).set_ready(0.95);
    progress(bench, format("%d groups of %dx%d 256-QAM, LLR port ready 95%%", row.groups, antennas, kKbestLayers));
    JobRun* job = run_spec(bench, host, spec, ChannelSettings());
    host.drain(kJobTimeout);
    expect_complete(bench, job);
    row.elements = bench.monitors().elements();
    row.cycles = bench.monitors().cycles_per_element();
    for (const Monitors::Latency& entry : bench.monitors().latencies()) {
      row.latency = std::max(row.latency, entry.cycles);
    }
    if (judge) {
      uint64_t latency = 0;
      expect_latency(bench, format("%dx%d K-best stream", antennas, kKbestLayers).c_str(), &latency);
      if (row.elements == 0 || row.cycles > kCyclesPerElementLimit) {
        bench.error(format("%dx%d K-best: %.3f cycles per element, limit %.2f", antennas, kKbestLayers, row.cycles,
                           kCyclesPerElementLimit));
      }
    }
    rows.push_back(row);
  }
  return rows;
}

void print_streams(Bench& bench, const std::vector<StreamRow>& rows, const char* target) {
  std::printf("[%s] K-best throughput at %d layers, 256-QAM, LLR port ready 95%% (%s)\n",
              bench.options().test.c_str(), kKbestLayers, target);
  std::printf("  %8s %7s %10s %16s %14s %14s\n", "antennas", "groups", "elements", "cycles/element", "element cost",
              "latency max");
  for (const StreamRow& row : rows) {
    std::printf("  %8d %7d %10llu %16.3f %14.0f %14llu\n", row.antennas, row.groups,
                (unsigned long long)row.elements, row.cycles, row.aim, (unsigned long long)row.latency);
  }
  std::fflush(stdout);
}

}  // namespace

// Throughput and latency of K-best jobs with the LLR port ready 95%, at
// every antenna count
std::string test_kbest_throughput(Bench& bench, Host& host) {
  start(bench, host);
  if (!need_kbest(bench, host)) return "no K-best mode";
  const std::vector<StreamRow> rows = run_kbest_streams(bench, host, true);
  print_streams(bench, rows, "make test-top_kbest_throughput");
  if (rows.empty()) {
    bench.error("no K-best stream was measured");
    return "no row measured";
  }
  uint64_t worst = 0;
  double slowest = 0.0;
  for (const StreamRow& row : rows) {
    worst = std::max(worst, row.latency);
    slowest = std::max(slowest, row.cycles);
  }
  return format("at most %.3f cycles per element at %d layers (limit %.2f), latency at most %llu cycles (limit "
                "%llu)",
                slowest, kKbestLayers, kCyclesPerElementLimit, (unsigned long long)worst,
                (unsigned long long)kLatencyLimit);
}

// Latency in a stream of K-best and exact jobs back to back (KB2). The
// K-best streams of the throughput test run first, unjudged, so that the
// mixed stream gets the masks, samples and port timing it always had.
std::string test_kbest_mixed(Bench& bench, Host& host) {
  start(bench, host);
  if (!need_kbest(bench, host)) return "no K-best mode";
  Rng& rng = bench.rng();
  progress(bench, "K-best streams of the throughput test, run for their random state and judged there");
  const std::vector<StreamRow> rows = run_kbest_streams(bench, host, false);
  print_streams(bench, rows, "unjudged here, make test-top_kbest_throughput judges them");

  // Mixed K-best and exact jobs back to back
  progress(bench, "mixed K-best and exact streams, LLR port ready 95%");
  bench.monitors().restart();
  bench.sink(kLlr).set_ready(0.95);
  std::vector<JobRun*> runs;
  for (int i = 0; i < 8 && !bench.stopped(); ++i) {
    const int antennas = i % 4 < 2 ? antennas_at_most(64) : 8;
    JobSpec spec = kbest_spec(std::min(kKbestLayers, antennas), random_mask(rng, antennas), uniform_mods(3), 0, 2);
    if (i % 2 == 1) {
      spec.kbest = false;
      spec.layers = std::min(kNumLayers, antennas);
    }
    host.wait_room(4, kJobTimeout);
    runs.push_back(run_spec(bench, host, spec, ChannelSettings()));
  }
  host.drain(kJobTimeout);
  for (JobRun* job : runs) expect_complete(bench, job);
  uint64_t mixed = 0;
  expect_latency(bench, "mixed K-best and exact stream", &mixed);

  std::printf("[%s] mixed K-best and exact stream, LLR port ready 95%% (make test-top_kbest_mixed)\n",
              bench.options().test.c_str());
  bench.monitors().print_latency("  latency, last estimate beat to first LLR beat", true);
  std::printf("  latency max %llu cycles over %zu groups, limit %llu\n", (unsigned long long)mixed,
              bench.monitors().latencies().size(), (unsigned long long)kLatencyLimit);
  std::fflush(stdout);
  return format("%zu jobs, latency at most %llu cycles over %zu groups (limit %llu)", runs.size(),
                (unsigned long long)mixed, bench.monitors().latencies().size(), (unsigned long long)kLatencyLimit);
}

}  // namespace tb
