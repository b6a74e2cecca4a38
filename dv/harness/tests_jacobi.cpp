// Uplink Jacobi scenarios

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 4000000;
constexpr uint64_t kChainTimeout = 2000000;
constexpr int64_t kIdleLimit = 64;
constexpr uint32_t kJacobiBuilt = 1u << 26;
constexpr int kModeBit = 3;
constexpr int kNearSingularBit = 5;

bool start(Bench& bench, Host& host) {
  host.read(hmd::kRegId);
  const uint32_t config = host.read(hmd::kRegConfig);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  progress(bench, format("block enabled, CONFIG 0x%08x", config));
  if (config & kJacobiBuilt) return true;
  bench.error("CONFIG[26] is clear, so the block has no Jacobi mode to test");
  return false;
}

uint32_t uniform_mods(int code) {
  return uint32_t(0x55555555u) * uint32_t(code & 3);
}

// Weight kinds: plain Jacobi, one half, the smallest step and any legal value
const char* const kWeightKinds[] = {"w=32768", "w=16384", "w=1", "w random"};

uint32_t weight_of(Rng& rng, int kind) {
  switch (kind) {
    case 0:
      return 32768;
    case 1:
      return 16384;
    case 2:
      return 1;
    default:
      return uint32_t(uniform_int(rng, 1, 32768));
  }
}

JobSpec shaped(Rng& rng, int antennas, int layers, int iterations, int gsize, int groups) {
  JobSpec spec;
  spec.jacobi = true;
  spec.iterations = iterations;
  spec.jacobi_weight = weight_of(rng, uniform_int(rng, 0, 3));
  spec.groups = groups;
  spec.mask = random_mask(rng, std::min(antennas, kNumAnt));
  spec.layers = std::min(layers, std::min(kNumLayers, antennas));
  spec.gsize = gsize;
  spec.mod = uint32_t(rng());
  spec.reg = reg_for(20.0);
  spec.llr_scale = 1024;
  for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, 16384);
  return spec;
}

// The iteration count, weight kind, antenna count and group size cycle with
// the job index, so that 16 jobs meet every pair of iteration count and
// weight kind. Layer counts come from a shuffled deck of 1 to 16.
JobSpec random_spec(Rng& rng, int groups, int index, std::vector<int>* deck, int* weight_kind) {
  static const int kAntennas[] = {64, 48, 32, 16, 8};
  JobSpec spec;
  spec.jacobi = true;
  spec.iterations = index % 4 + 1;
  *weight_kind = (index + index / 4) % 4;
  spec.jacobi_weight = weight_of(rng, *weight_kind);
  const int antennas = chance(rng, 0.25) ? uniform_int(rng, 8, kNumAnt) : std::min(kAntennas[index % 5], kNumAnt);
  spec.mask = random_mask(rng, antennas);
  if (deck->empty()) {
    for (int layers = 1; layers <= kNumLayers; ++layers) deck->push_back(layers);
    std::shuffle(deck->begin(), deck->end(), rng);
  }
  // Keep a layer count above the antenna count for a later, wider job
  const int most = std::min(kNumLayers, antennas);
  if (deck->back() <= most) {
    spec.layers = deck->back();
    deck->pop_back();
  } else {
    spec.layers = uniform_int(rng, 1, most);
  }
  spec.gsize = index % 3;
  spec.groups = spec.gsize == 2 ? std::min(groups, 3) : groups;
  spec.mod = chance(rng, 0.5) ? uniform_mods(uniform_int(rng, 0, 3)) : uint32_t(rng());
  spec.symbols_out = chance(rng, 0.3);
  spec.llr_scale = uint32_t(std::lround(std::exp(uniform(rng, std::log(16.0), std::log(65535.0)))));
  const double pick = uniform(rng, 0.0, 1.0);
  spec.reg = pick < 0.1 ? 0 : pick < 0.2 ? uint32_t(rng() & 0x3FFFFFF) : reg_for(uniform(rng, 5.0, 35.0));
  return spec;
}

void randomize_ports(Bench& bench) {
  Rng& rng = bench.rng();
  bench.sink(kLlr).set_ready(uniform(rng, 0.3, 1.0));
  bench.sink(kTx).set_ready(uniform(rng, 0.3, 1.0));
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(uniform(rng, 0.0, 0.3));
}

void steady_ports(Bench& bench, double ready) {
  bench.sink(kLlr).set_ready(ready);
  bench.sink(kTx).set_ready(ready);
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
}

JobRun* run_spec(Host& host, JobSpec spec, const ChannelSettings& channel = ChannelSettings()) {
  spec.tag = host.free_tag();
  return host.run_job(spec, host.make_groups(spec, channel));
}

JobSpec exact_of(const JobSpec& jacobi) {
  JobSpec spec = jacobi;
  spec.jacobi = false;
  spec.iterations = 1;
  return spec;
}

JobSpec downlink_spec(Rng& rng, int antennas, int layers, int groups) {
  JobSpec spec = shaped(rng, antennas, layers, 1, 0, groups);
  spec.jacobi = false;
  spec.downlink = true;
  spec.jacobi_weight = uint32_t(uniform_int(rng, 0, 65535));
  return spec;
}

// Array issues of one group: nb sample beats per element, and on a Jacobi
// group one pass for the initial estimate and one per iteration. A
// near-singular group of a Jacobi job runs in exact mode.
int64_t own_issues(const JobSpec& spec, bool jacobi) {
  const int64_t per_element = jacobi ? spec.block_count() + 1 + spec.iterations : spec.block_count();
  return int64_t(spec.elements()) * per_element;
}

// The monitor's groups of one run, with the issues each record counted that
// belong to the group taken before it
struct Traced {
  ApplyGroup seen;
  const JobSpec* spec = nullptr;
  int64_t carried_in = 0;
  int64_t carried_out = 0;
};

// Splits the monitor's issue counts between the groups. The run must start
// from an idle array, so nothing is carried into its first group. Returns the
// number of inconsistent records.
int trace(Bench& bench, const std::map<int, const JobSpec*>& by_tag, std::vector<Traced>* out) {
  int mismatched = 0;
  int64_t carried = 0;
  for (const ApplyGroup& group : apply_groups()) {
    auto found = by_tag.find(group.tag);
    if (found == by_tag.end()) {
      if (!out->empty()) {
        bench.error(format("apply monitor: record of tag %d among the groups of this run", group.tag));
        mismatched++;
      }
      continue;
    }
    Traced entry;
    entry.seen = group;
    entry.spec = found->second;
    entry.carried_in = carried;
    const bool mode = (group.flags >> kModeBit) & 1;
    const bool near_singular = (group.flags >> kNearSingularBit) & 1;
    const bool jacobi = entry.spec->jacobi && !near_singular;
    const int64_t own = own_issues(*entry.spec, jacobi);
    entry.carried_out = own + carried - group.issues;
    const bool mode_ok = mode == jacobi || (near_singular && entry.spec->jacobi);
    if (entry.carried_out < 0 || (!jacobi && entry.carried_out != 0) || !mode_ok ||
        group.layers != entry.spec->layers || group.gsize != entry.spec->gsize) {
      if (++mismatched <= 4) {
        bench.error(format("apply monitor: tag %d group %d counted %lld issues with MODE %d, %d layers and GSIZE "
                           "%d, expected %lld of its own and %lld carried in from the group before, MODE %d, %d "
                           "and %d",
                           group.tag, group.group, (long long)group.issues, int(mode), group.layers, group.gsize,
                           (long long)own, (long long)carried, int(jacobi),
                           entry.spec->layers, entry.spec->gsize));
      }
      entry.carried_out = std::max<int64_t>(0, entry.carried_out);
    }
    carried = entry.carried_out;
    out->push_back(entry);
  }
  return mismatched;
}

// Kinds of change between two jobs
std::string change_of(const JobSpec& from, const JobSpec& to) {
  auto mode = [](const JobSpec& spec) {
    return spec.downlink ? std::string("downlink") : spec.jacobi ? format("Jacobi K=%d", spec.iterations)
                                                                 : std::string("exact");
  };
  std::string text = mode(from) + " to " + mode(to);
  if (from.mask != to.mask || from.layers != to.layers) text += ", shape";
  return text;
}

struct Boundary {
  std::string chain;
  std::string change;
  std::string from;
  std::string to;
  int64_t idle = 0;
  bool bound = false;
  int64_t outgoing_idle = 0;
};

// Idle cycles between the last issue of one job and the first of the next.
// Where the next group's record was taken before the last pass of the group
// before it, the gap at the take says nothing, and every idle cycle inside
// the next group's span is counted instead, an upper bound.
void find_boundaries(const std::string& chain, const std::vector<Traced>& traced, std::vector<Boundary>* list) {
  for (size_t i = 1; i < traced.size(); ++i) {
    const Traced& before = traced[i - 1];
    const Traced& after = traced[i];
    if (before.seen.tag == after.seen.tag) continue;
    Boundary entry;
    entry.chain = chain;
    entry.change = change_of(*before.spec, *after.spec);
    entry.from = before.spec->describe();
    entry.to = after.spec->describe();
    entry.outgoing_idle = before.seen.last_issue - before.seen.first_issue + 1 - before.seen.issues;
    if (before.carried_out == 0) {
      entry.idle = after.seen.first_issue - before.seen.last_issue - 1;
    } else {
      entry.idle = after.seen.last_issue - after.seen.first_issue + 1 - after.seen.issues;
      entry.bound = true;
    }
    list->push_back(entry);
  }
}

// Jobs pushed with admission off, so that every input waits at the ports
// before the first job starts, then run to the end. A copy of the last job
// closes the chain, because the monitor reports a group only when the next
// record is taken.
std::vector<JobRun*> run_chain(Bench& bench, Host& host, const std::string& name, const std::vector<JobSpec>& jobs,
                               std::vector<Boundary>* boundaries, int* mismatched) {
  progress(bench, "chain: " + name);
  apply_groups().clear();
  host.enable(false);
  std::vector<JobSpec> specs = jobs;
  specs.push_back(jobs.back());
  specs.back().groups = 2;
  std::vector<JobRun*> runs;
  for (JobSpec spec : specs) {
    spec.tag = host.free_tag();
    JobRun* run = host.run_job(spec, host.make_groups(spec, ChannelSettings()));
    if (run == nullptr) break;
    runs.push_back(run);
    std::printf("    %s\n", run->spec.describe().c_str());
  }
  host.enable(true);
  host.drain(kChainTimeout);
  for (JobRun* run : runs) expect_complete(bench, run);
  if (bench.stopped() || runs.size() != specs.size()) return runs;

  // Every group but the closing job's last must have been reported
  std::map<int, const JobSpec*> by_tag;
  for (const JobRun* run : runs) by_tag[run->spec.tag] = &run->spec;
  std::vector<Traced> traced;
  *mismatched += trace(bench, by_tag, &traced);
  size_t expected = 0;
  for (const JobRun* run : runs) expected += size_t(run->spec.groups);
  if (traced.size() + 1 != expected) {
    bench.error(format("chain %s: the apply monitor reported %zu groups, expected %zu", name.c_str(), traced.size(),
                       expected - 1));
    (*mismatched)++;
  }
  if (bench.options().verbose) {
    for (const Traced& entry : traced) {
      std::printf("    apply: tag %d group %d, %lld issues from cycle %lld to %lld, taken at %lld, %lld carried in\n",
                  entry.seen.tag, entry.seen.group, (long long)entry.seen.issues, (long long)entry.seen.first_issue,
                  (long long)entry.seen.last_issue, (long long)entry.seen.taken, (long long)entry.carried_in);
    }
  }
  find_boundaries(name, traced, boundaries);
  return runs;
}

// Design review R2: 12-subcarrier groups at four iterations, every input
// offered at once, so that the next build waits on the slot whose last
// elements still read R. Few antennas and layers give the shortest builds.
int r2_stream(Bench& bench, Host& host, double ready, int* mismatched) {
  const struct {
    int antennas;
    int layers;
    int groups;
  } kShapes[] = {{8, 2, 8}, {16, 4, 8}, {8, 1, 8}, {64, 16, 5}, {8, 8, 6}, {16, 2, 8}};
  progress(bench, format("four iterations, back-to-back groups and jobs, LLR ready %.0f%%", ready * 100.0));
  steady_ports(bench, ready);
  apply_groups().clear();
  std::vector<JobRun*> runs;
  int groups = 0;
  for (const auto& shape : kShapes) {
    host.wait_room(4, kJobTimeout);
    JobRun* run = run_spec(host, shaped(bench.rng(), shape.antennas, shape.layers, 4, 0, shape.groups));
    if (run == nullptr) break;
    runs.push_back(run);
    groups += run->spec.groups;
    progress(bench, "pushed " + run->spec.describe());
  }

  // Close with an exact job so that the last Jacobi group is reported
  JobRun* closing = run_spec(host, exact_of(shaped(bench.rng(), 16, 2, 1, 0, 2)));
  if (closing != nullptr) runs.push_back(closing);
  host.drain(kJobTimeout);
  for (JobRun* run : runs) expect_complete(bench, run);

  std::map<int, const JobSpec*> by_tag;
  for (const JobRun* run : runs) by_tag[run->spec.tag] = &run->spec;
  std::vector<Traced> traced;
  *mismatched += trace(bench, by_tag, &traced);
  int64_t overlapped = 0;
  for (const Traced& entry : traced) overlapped += entry.carried_in > 0 ? 1 : 0;
  std::printf("[%s]   %zu groups reported by the apply monitor, %lld of them taken while the group before still "
              "issued passes\n",
              bench.options().test.c_str(), traced.size(), (long long)overlapped);
  return groups;
}

// Abort of a Jacobi job while its elements run the iteration loop. The next
// job is pushed before the abort in half of the cases.
void abort_in_loop(Bench& bench, Host& host) {
  const struct {
    double fraction;
    double ready;
  } kCases[] = {{0.0, 1.0}, {0.05, 1.0}, {0.3, 0.3}, {0.45, 1.0}, {0.7, 0.5}, {0.97, 1.0}};
  int index = 0;
  for (const auto& entry : kCases) {
    const bool queued = index % 2 == 1;
    JobSpec spec = shaped(bench.rng(), 64, 16, 4, 0, 3);
    spec.mod = uniform_mods(3);
    spec.tag = host.free_tag();
    const uint64_t total = uint64_t(spec.groups) * spec.elements() * spec.beats_per_element();
    const uint64_t at = std::max<uint64_t>(1, uint64_t(entry.fraction * double(total)));
    progress(bench, format("abort of %s at output beat %llu of %llu, LLR ready %.0f%%, next job %s",
                           spec.describe().c_str(), (unsigned long long)at, (unsigned long long)total,
                           entry.ready * 100.0, queued ? "queued behind it" : "pushed after it ends"));
    steady_ports(bench, entry.ready);
    JobRun* job = host.run_job(spec, host.make_groups(spec, ChannelSettings()));
    if (job == nullptr) return;
    JobSpec next_spec = index % 3 == 2 ? exact_of(shaped(bench.rng(), 48, 12, 1, 1, 2))
                                       : shaped(bench.rng(), 32, 8, 1 + index % 4, 1, 2);
    JobRun* next = queued ? run_spec(host, next_spec) : nullptr;
    bench.wait_until([&] { return job->data_beats >= at || job->eoj; }, kJobTimeout, "output of the job to abort");
    const uint64_t before = job->data_beats;
    host.abort(job->spec.tag);
    if (!queued) host.wait_done(kJobTimeout);
    if (!queued) next = run_spec(host, next_spec);
    host.drain(kJobTimeout);
    expect_status(bench, job, hmd::kStAbort);
    expect_complete(bench, next);
    std::printf("[%s]   %llu LLR beats before the abort, %llu in all\n", bench.options().test.c_str(),
                (unsigned long long)before, (unsigned long long)job->data_beats);
    index++;
  }
}

// Abort of a Jacobi job timed against the weight build of its next group
void abort_in_build(Bench& bench, Host& host) {
  const int kDelays[] = {0, 60, 150, 250, 350, 450, 600, 800};
  int index = 0;
  for (int delay : kDelays) {
    JobSpec spec = shaped(bench.rng(), 64, 16, 1 + index % 4, 0, 3);
    spec.tag = host.free_tag();
    progress(bench, format("abort of %s %d cycles after the second group's estimates", spec.describe().c_str(),
                           delay));
    steady_ports(bench, 1.0);
    JobRun* job = host.run_job(spec, host.make_groups(spec, ChannelSettings()));
    if (job == nullptr) return;
    bench.wait_until([&] { return job->ce_groups >= 2; }, kJobTimeout, "the second group's estimates");
    bench.run(uint64_t(delay));
    const uint64_t before = job->data_beats;
    host.abort(job->spec.tag);
    host.drain(kJobTimeout);
    expect_status(bench, job, hmd::kStAbort);
    std::printf("[%s]   %llu LLR beats before the abort, %llu in all\n", bench.options().test.c_str(),
                (unsigned long long)before, (unsigned long long)job->data_beats);

    // The next job must come out whole and bit-exact
    JobSpec next_spec = shaped(bench.rng(), 64, 16, 4 - index % 4, 0, 2);
    if (index % 4 == 3) next_spec = exact_of(next_spec);
    JobRun* next = run_spec(host, next_spec);
    host.drain(kJobTimeout);
    expect_complete(bench, next);
    index++;
  }
}

void print_boundaries(Bench& bench, const std::vector<Boundary>& boundaries, int* over) {
  std::printf("apply array idle cycles at each job boundary (make test-top_jacobi_b2b), limit %lld\n",
              (long long)kIdleLimit);
  std::printf("  %-36s %-58s %-58s %6s %9s\n", "change", "outgoing job", "incoming job", "idle", "drain");
  std::map<std::string, std::pair<int, int64_t>> worst;
  for (const Boundary& entry : boundaries) {
    const bool above = entry.idle > kIdleLimit;
    std::printf("  %-36s %-58s %-58s %s%4lld %9lld%s\n", entry.change.c_str(), entry.from.c_str(), entry.to.c_str(),
                entry.bound ? "<=" : "  ", (long long)entry.idle, (long long)entry.outgoing_idle,
                above ? "  over" : "");
    auto& slot = worst[entry.change];
    slot.first++;
    slot.second = std::max(slot.second, entry.idle);
    if (!above) continue;
    (*over)++;
    bench.error(format("%s -> %s: apply array idle for %s%lld cycles, limit %lld", entry.from.c_str(),
                       entry.to.c_str(), entry.bound ? "up to " : "", (long long)entry.idle, (long long)kIdleLimit));
  }
  std::printf("worst apply idle per kind of change (make test-top_jacobi_b2b), limit %lld\n", (long long)kIdleLimit);
  std::printf("  %-40s %10s %8s\n", "change", "boundaries", "worst");
  for (const auto& entry : worst) {
    std::printf("  %-40s %10d %8lld\n", entry.first.c_str(), entry.second.first, (long long)entry.second.second);
  }
  std::printf("  \"<=\" marks a boundary whose incoming record was taken before the last pass of the outgoing "
              "group, where the idle shown is every idle cycle of the incoming group's span\n");
  std::printf("  drain is every idle cycle inside the outgoing group's span, where a Jacobi group's last passes "
              "wait on the array latency\n");
}

}  // namespace

// Random uplink Jacobi jobs, every output beat against the model
std::string test_jacobi(Bench& bench, Host& host) {
  if (!start(bench, host)) return "Jacobi mode not built";
  Rng& rng = bench.rng();
  const int total = bench.options().groups > 0 ? bench.options().groups : 120;
  std::map<std::string, int> coverage;
  std::vector<JobRun*> runs;
  std::vector<int> deck;
  int groups_sent = 0;

  // Random jobs
  while (groups_sent < total && !bench.stopped()) {
    host.wait_room(4, kJobTimeout);
    bench.wait_until([&] { return bench.source(kRx).pending() < 2000; }, kJobTimeout, "room for the next job");
    int weight_kind = 0;
    JobSpec spec = random_spec(rng, std::min(total - groups_sent, uniform_int(rng, 1, 4)), int(runs.size()), &deck,
                               &weight_kind);
    ChannelSettings channel;
    channel.snr_db = uniform(rng, 5.0, 35.0);
    const double odd = uniform(rng, 0.0, 1.0);
    if (odd < 0.05) channel.zero_layer = uniform_int(rng, 0, spec.layers - 1);
    if (odd >= 0.05 && odd < 0.08 && spec.layers > 1) channel.copy_layer = uniform_int(rng, 1, spec.layers - 1);
    randomize_ports(bench);
    spec.tag = host.free_tag();
    JobRun* job = host.run_job(spec, host.make_groups(spec, channel));
    if (job == nullptr) break;
    runs.push_back(job);
    groups_sent += spec.groups;
    progress(bench, format("job %zu: %s, %d of %d groups%s", runs.size(), spec.describe().c_str(), groups_sent, total,
                           channel.zero_layer >= 0 ? ", a zero column" : channel.copy_layer >= 0 ? ", a copied column"
                                                                                                 : ""));

    coverage[format("K=%d", spec.iterations)] += spec.groups;
    coverage[kWeightKinds[weight_kind]] += spec.groups;
    coverage[format("K=%d %s", spec.iterations, kWeightKinds[weight_kind])] += spec.groups;
    coverage[format("%2d antennas", spec.antennas())] += spec.groups;
    coverage[format("%2d layers", spec.layers)] += spec.groups;
    coverage[format("S=%d", spec.subcarriers())] += spec.groups;
    coverage[spec.symbols_out ? "symbol output" : "LLR output"] += spec.groups;
    for (int layer = 0; layer < spec.layers; ++layer) coverage[format("mod %d layers", spec.mod_of(layer))]++;
    if (channel.zero_layer >= 0) coverage["zero column"] += spec.groups;
    if (channel.copy_layer >= 0) coverage["copied column"] += spec.groups;
    if (chance(rng, 0.3)) host.poke();
  }
  host.drain(kJobTimeout);
  uint32_t flagged = 0;
  for (JobRun* job : runs) {
    expect_complete(bench, job);
    flagged += job->ns_groups;
  }
  std::printf("[%s] %zu random Jacobi jobs, %u near-singular groups\n", bench.options().test.c_str(), runs.size(),
              flagged);

  // Four iterations, design review R2
  int mismatched = 0;
  int stream_groups = 0;
  for (double ready : {1.0, 0.5}) {
    if (bench.stopped()) break;
    stream_groups += r2_stream(bench, host, ready, &mismatched);
  }

  std::printf("[%s] groups by setting\n", bench.options().test.c_str());
  for (const auto& entry : coverage) std::printf("  %-24s %6d\n", entry.first.c_str(), entry.second);
  for (int iterations = 1; iterations <= 4; ++iterations) {
    for (const char* kind : kWeightKinds) {
      if (coverage.count(format("K=%d %s", iterations, kind)) == 0) {
        bench.error(format("no group ran with K=%d and %s", iterations, kind));
      }
    }
  }
  for (int layers = 1; layers <= kNumLayers; ++layers) {
    if (coverage.count(format("%2d layers", layers)) == 0) bench.error(format("no group ran with %d layers", layers));
  }
  return format("%zu random jobs, %d groups bit-exact, %d groups in four-iteration streams, %d monitor mismatches, "
                "%d records checked",
                runs.size(), groups_sent, stream_groups, mismatched, host.records_checked());
}

// Jobs of other modes and iteration counts back to back, and aborts in the
// iteration loop and in the next group's build
std::string test_jacobi_b2b(Bench& bench, Host& host) {
  if (!start(bench, host)) return "Jacobi mode not built";
  Rng& rng = bench.rng();
  std::vector<Boundary> boundaries;
  int mismatched = 0;
  int jobs = 0;

  // Chains at a steady pace, measured on the array
  steady_ports(bench, 1.0);
  std::vector<std::pair<std::string, std::vector<JobSpec>>> chains;
  {
    // Both orders of exact and Jacobi, and two iteration counts in a row
    const int kIterations[] = {0, 2, 0, 4, 1, 0, 3};
    std::vector<JobSpec> list;
    for (int iterations : kIterations) {
      JobSpec spec = shaped(rng, 64, 16, std::max(1, iterations), 0, 2);
      list.push_back(iterations == 0 ? exact_of(spec) : spec);
    }
    chains.emplace_back("exact and Jacobi alternating", list);
  }
  {
    std::vector<JobSpec> list;
    for (int iterations : {1, 4, 2, 3, 1, 3, 4}) list.push_back(shaped(rng, 64, 16, iterations, 0, 2));
    chains.emplace_back("Jacobi iteration counts", list);
  }
  {
    std::vector<JobSpec> list;
    for (int iterations : {3, 1, 4, 2}) {
      list.push_back(shaped(rng, 64, 16, iterations, 0, 2));
      list.push_back(downlink_spec(rng, 64, 16, 2));
    }
    list.pop_back();
    chains.emplace_back("Jacobi and downlink alternating", list);
  }
  {
    std::vector<JobSpec> list;
    const int kShapes[][2] = {{64, 16}, {32, 8}, {64, 16}, {16, 4}, {64, 4}, {48, 16}, {64, 16}};
    for (const auto& shape : kShapes) list.push_back(shaped(rng, shape[0], shape[1], 2, 0, 2));
    chains.emplace_back("Jacobi shapes at K=2", list);
  }
  {
    std::vector<JobSpec> list;
    for (int i = 0; i < 3; ++i) {
      list.push_back(shaped(rng, 64, 16, 4, i, 1));
      list.push_back(exact_of(shaped(rng, 64, 16, 1, i, 1)));
    }
    list.push_back(shaped(rng, 64, 16, 3, 0, 2));
    chains.emplace_back("single-group jobs, exact and Jacobi", list);
  }
  for (const auto& chain : chains) {
    if (bench.stopped()) break;
    jobs += int(run_chain(bench, host, chain.first, chain.second, &boundaries, &mismatched).size());
  }

  // Aborts
  if (!bench.stopped()) abort_in_loop(bench, host);
  if (!bench.stopped()) abort_in_build(bench, host);

  int over = 0;
  print_boundaries(bench, boundaries, &over);
  if (boundaries.empty()) bench.error("no job boundary was measured");
  return format("%d chained jobs, %zu boundaries measured, %d over %lld cycles, %d monitor mismatches, %d records "
                "checked",
                jobs, boundaries.size(), over, (long long)kIdleLimit, mismatched, host.records_checked());
}

}  // namespace tb
