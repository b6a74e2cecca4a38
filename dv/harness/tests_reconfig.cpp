// Apply idle cycles at job boundaries and latency at few antennas

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#if __has_include("Vhmd_top__Dpi.h")
#include "Vhmd_top__Dpi.h"
#endif

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kChainTimeout = 2000000;
constexpr uint64_t kJobTimeout = 4000000;
constexpr int64_t kIdleLimit = 64;
constexpr uint64_t kLatencyLimit = 900;
constexpr uint64_t kFullMask = ~uint64_t(0) >> (64 - kNumAnt);

// The weight build at 64x16 is budgeted at 560 cycles (design review R10).
// An outgoing group that applies for less than that leaves the array idle
// for the difference at least, because the incoming group's weights need its
// own estimates.
constexpr int64_t kBuildBudget = 560;

// Jacobi jobs of the sweep run one iteration, the shortest Jacobi apply
constexpr int kSweepIterations = 1;

// Record flags of the apply monitor
constexpr int kModeBit = 3;
constexpr int kNearSingularBit = 5;

uint32_t mods_of(int code) {
  return uint32_t(0x55555555u) * uint32_t(code & 3);
}

JobSpec job(uint64_t mask, int layers, uint32_t mod, int gsize, int groups, bool symbols = false,
           bool downlink = false) {
  JobSpec spec;
  spec.downlink = downlink;
  for (int layer = 0; layer < layers; ++layer) spec.set_power(layer, 16384);
  spec.mask = mask;
  spec.layers = layers;
  spec.mod = mod;
  spec.gsize = gsize;
  spec.groups = groups;
  spec.symbols_out = symbols;
  spec.reg = uint32_t(noise_variance(20.0) + 0.5);
  spec.llr_scale = 1024;
  return spec;
}

uint64_t mask_of(Rng& rng, int antennas, bool spread) {
  if (antennas >= kNumAnt) return kFullMask;
  std::vector<int> pool;
  if (spread) {
    for (int ant = 0; ant < kNumAnt; ++ant) pool.push_back(ant);
  } else {
    // Pack the antennas into as few blocks as they need
    const int first = uniform_int(rng, 0, kNumBlocks - (antennas + 15) / 16);
    for (int ant = 16 * first; ant < 16 * first + 16 * ((antennas + 15) / 16); ++ant) pool.push_back(ant);
  }
  std::shuffle(pool.begin(), pool.end(), rng);
  uint64_t mask = 0;
  for (int i = 0; i < antennas; ++i) mask |= uint64_t(1) << pool[size_t(i)];
  return mask;
}

// Directions and modes
enum class Mode { kExact, kJacobi, kDownlink, kKbest };

const char* mode_name(Mode mode) {
  switch (mode) {
    case Mode::kExact:
      return "uplink exact";
    case Mode::kJacobi:
      return "uplink Jacobi";
    case Mode::kKbest:
      return "uplink K-best";
    default:
      return "downlink";
  }
}

JobSpec in_mode(JobSpec spec, Mode mode, int iterations) {
  spec.downlink = mode == Mode::kDownlink;
  spec.jacobi = mode == Mode::kJacobi;
  spec.kbest = mode == Mode::kKbest;
  spec.iterations = iterations;
  if (spec.kbest) spec.layers = std::min(spec.layers, 8);
  return spec;
}

// Array cycles of one element and one group at the element costs of the
// interface specification
int64_t element_cost(const JobSpec& spec) {
  const int64_t blocks = spec.block_count();
  const int64_t demap = (spec.layers + 3) / 4;
  if (spec.downlink) return blocks;
  if (spec.jacobi) return std::max(blocks + 1 + spec.iterations, demap);
  if (spec.kbest) return std::max<int64_t>(blocks, 4);
  return std::max(blocks, demap);
}

int64_t group_apply_cycles(const JobSpec& spec) {
  return int64_t(spec.elements()) * element_cost(spec);
}

// Array issues of one group: nb sample beats per element, and on a Jacobi
// group one pass for the initial estimate and one per iteration
int64_t own_issues(const JobSpec& spec, bool jacobi) {
  const int64_t per_element = jacobi ? spec.block_count() + 1 + spec.iterations : spec.block_count();
  return int64_t(spec.elements()) * per_element;
}

// Jobs pushed back to back, every input queued at the ports before the first
// job starts. Each job may carry a label that the caller uses to file its
// boundaries.
struct Chain {
  std::string name;
  std::vector<JobSpec> jobs;
  std::vector<int> labels;
};

void add(Chain* chain, const JobSpec& spec, int label = -1) {
  chain->jobs.push_back(spec);
  chain->labels.push_back(label);
}

std::vector<Chain> make_chains(Rng& rng) {
  std::vector<Chain> chains;
  const uint32_t mixed = 0xE4E4E4E4u;

  Chain mask{"mask", {}, {}};
  for (int antennas : {64, 48, 64, 32, 64, 16, 64}) {
    add(&mask, job(mask_of(rng, antennas, chance(rng, 0.5)), 8, mods_of(3), 0, 2));
  }
  chains.push_back(mask);

  Chain layers{"layers", {}, {}};
  for (int count : {16, 4, 16, 1, 8, 2, 16}) add(&layers, job(kFullMask, count, mods_of(3), 0, 2));
  chains.push_back(layers);

  Chain modulation{"modulation", {}, {}};
  for (uint32_t mod : {mods_of(3), mods_of(0), mixed, mods_of(1), mods_of(2), mods_of(3)}) {
    add(&modulation, job(kFullMask, 16, mod, 0, 2));
  }
  chains.push_back(modulation);

  Chain output{"output select", {}, {}};
  for (bool symbols : {false, true, false, true}) add(&output, job(kFullMask, 16, mods_of(3), 0, 2, symbols));
  chains.push_back(output);

  // 64 and 8 antennas alternating, the 8-antenna jobs long enough to cover
  // the next weight build
  Chain alternate{"64 and 8 antennas alternating", {}, {}};
  for (int i = 0; i < 3; ++i) {
    if (i > 0) add(&alternate, job(kFullMask, 8, mods_of(3), 0, 2));
    add(&alternate, job(mask_of(rng, 8, i == 1), 8, mods_of(1), i == 2 ? 2 : 0, i == 2 ? 1 : 4));
  }
  add(&alternate, job(kFullMask, 16, mods_of(3), 0, 2));
  chains.push_back(alternate);

  // Direction, and 64 and 8 antennas alternating in opposite directions
  Chain direction{"direction", {}, {}};
  for (int i = 0; i < 3; ++i) {
    add(&direction, job(kFullMask, 16, mods_of(3), 0, 2, false, false));
    add(&direction, job(kFullMask, 16, mods_of(3), 0, 2, false, true));
  }
  chains.push_back(direction);

  Chain opposite{"64 and 8 antennas alternating in opposite directions", {}, {}};
  for (int i = 0; i < 3; ++i) {
    add(&opposite, job(kFullMask, 8, mods_of(3), 0, 2, false, i % 2 == 1));
    add(&opposite, job(mask_of(rng, 8, i == 1), 8, mods_of(1), i == 2 ? 2 : 0, i == 2 ? 1 : 4, false, i % 2 == 0));
  }
  chains.push_back(opposite);

  // Everything at once
  Chain all{"mask, layers and modulation together", {}, {}};
  for (int i = 0; i < 7; ++i) {
    const int antennas = i % 2 == 0 ? 64 : uniform_int(rng, 16, 63);
    add(&all, job(mask_of(rng, antennas, chance(rng, 0.5)), uniform_int(rng, 1, 16), uint32_t(rng()), 0,
                  uniform_int(rng, 2, 3)));
  }
  chains.push_back(all);
  return chains;
}

// Kinds of change between two jobs
std::string change_of(const JobSpec& from, const JobSpec& to) {
  std::vector<std::string> parts;
  if (from.mask != to.mask) parts.push_back("mask");
  if (from.layers != to.layers) parts.push_back("layers");
  bool mod_changed = false;
  for (int layer = 0; layer < std::min(from.layers, to.layers); ++layer) {
    mod_changed = mod_changed || from.mod_of(layer) != to.mod_of(layer);
  }
  if (mod_changed && !from.downlink && !to.downlink) parts.push_back("modulation");
  if (from.symbols_out != to.symbols_out && !from.downlink && !to.downlink) parts.push_back("output select");
  if (from.downlink != to.downlink) parts.push_back("direction");
  if (from.jacobi != to.jacobi || (from.jacobi && from.iterations != to.iterations) || from.kbest != to.kbest) {
    parts.push_back("mode");
  }
  if (parts.empty()) return "none";
  std::string text = parts[0];
  for (size_t i = 1; i < parts.size(); ++i) text += " + " + parts[i];
  return text;
}

// One job boundary on the array. The outgoing span is the cycles from the
// first to the last issue of the outgoing group, and the take is the cycle
// the incoming group's record was taken, counted from the outgoing group's
// last issue. From the cycle the CE port took the incoming group's last
// estimate beat, the outgoing group still issues for remaining cycles, and
// the incoming group issues first after build cycles.
struct Boundary {
  std::string chain;
  size_t from_index = 0;
  size_t to_index = 0;
  JobSpec from;
  JobSpec to;
  std::string change;
  int64_t gap = 0;
  bool bound = false;
  int64_t outgoing_span = 0;
  int64_t take = 0;
  int64_t remaining = 0;
  int64_t build = 0;
  bool timed = false;
};

// Cycle of reset release, where the apply monitor counts from zero
uint64_t monitor_origin = 0;

// Cycle of a group's last estimate beat on the apply monitor's count, or -1
int64_t estimates_cycle(Bench& bench, int serial, int group) {
  for (const Monitors::Latency& entry : bench.monitors().latencies()) {
    if (entry.serial == serial && entry.group == group) return int64_t(entry.estimates) - int64_t(monitor_origin);
  }
  return -1;
}

// Runs one chain and returns its boundaries. A copy of the last job with two
// groups closes the chain, because the monitor reports a group only when the
// next record is taken. Without closed the chain runs as given, so its last
// group is never reported. The first group must find an idle array, so that
// no issue is carried into it.
std::vector<Boundary> run_chain(Bench& bench, Host& host, const Chain& chain, int* mismatched, bool closed = true) {
  progress(bench, "chain: " + chain.name);
  apply_groups().clear();
  std::vector<Boundary> boundaries;

  // Admission off until every job and its inputs are queued, so the next
  // job's inputs always wait at the ports
  host.enable(false);
  std::vector<JobSpec> jobs = chain.jobs;
  if (closed) {
    jobs.push_back(jobs.back());
    jobs.back().groups = 2;
  }
  std::vector<JobRun*> runs;
  std::map<int, size_t> index_of;
  for (JobSpec spec : jobs) {
    spec.tag = host.free_tag();
    JobRun* run = host.run_job(spec, host.make_groups(spec, ChannelSettings()));
    if (run == nullptr) break;
    index_of[spec.tag] = runs.size();
    runs.push_back(run);
    std::printf("    %s\n", run->spec.describe().c_str());
  }
  host.enable(true);
  host.drain(kChainTimeout);
  for (JobRun* run : runs) expect_complete(bench, run);
  if (bench.stopped() || runs.size() != jobs.size()) {
    bench.error(format("chain %s did not run to its end", chain.name.c_str()));
    return boundaries;
  }

  // Split each record's issue count between its group and the one before,
  // because Jacobi groups of one iteration count overlap on the array
  struct Traced {
    ApplyGroup seen;
    size_t index = 0;
    int64_t carried_out = 0;
  };
  std::vector<Traced> traced;
  int64_t carried = 0;
  for (const ApplyGroup& group : apply_groups()) {
    auto found = index_of.find(group.tag);
    if (found == index_of.end()) {
      if (!traced.empty()) {
        bench.error(format("apply monitor: record of tag %d among the groups of chain %s", group.tag,
                           chain.name.c_str()));
        (*mismatched)++;
      }
      continue;
    }
    const JobSpec& spec = runs[found->second]->spec;
    const bool mode = (group.flags >> kModeBit) & 1;
    const bool near_singular = (group.flags >> kNearSingularBit) & 1;
    const bool jacobi = spec.jacobi && !near_singular;
    const int64_t own = own_issues(spec, jacobi);
    Traced entry;
    entry.seen = group;
    entry.index = found->second;
    entry.carried_out = own + carried - group.issues;
    if (entry.carried_out < 0 || (!jacobi && entry.carried_out != 0) || mode != jacobi ||
        group.layers != spec.layers || group.gsize != spec.gsize) {
      if (++*mismatched <= 4) {
        bench.error(format("apply monitor: tag %d group %d counted %lld issues with MODE %d, %d layers and GSIZE "
                           "%d, expected %lld of its own and %lld carried in, MODE %d, %d and %d",
                           group.tag, group.group, (long long)group.issues, int(mode), group.layers, group.gsize,
                           (long long)own, (long long)carried, int(jacobi), spec.layers, spec.gsize));
      }
      entry.carried_out = std::max<int64_t>(0, entry.carried_out);
    }
    carried = entry.carried_out;
    traced.push_back(entry);
    if (bench.options().verbose) {
      std::printf("    apply: tag %d group %d, %lld issues from cycle %lld to %lld, taken at %lld\n", group.tag,
                  group.group, (long long)group.issues, (long long)group.first_issue, (long long)group.last_issue,
                  (long long)group.taken);
    }
  }
  size_t expected = 0;
  for (const JobRun* run : runs) expected += size_t(run->spec.groups);
  if (traced.size() + 1 != expected) {
    bench.error(format("chain %s: the apply monitor reported %zu groups, expected %zu", chain.name.c_str(),
                       traced.size(), expected - 1));
    (*mismatched)++;
    return boundaries;
  }

  // A boundary lies between the last group of one job and the first of the
  // next. Where the incoming record was taken before the outgoing group's
  // last pass, every idle cycle inside the incoming group's span is counted
  // instead, an upper bound.
  for (size_t i = 1; i < traced.size(); ++i) {
    const Traced& before = traced[i - 1];
    const Traced& after = traced[i];
    if (before.index == after.index) continue;
    Boundary entry;
    entry.chain = chain.name;
    entry.from_index = before.index;
    entry.to_index = after.index;
    entry.from = runs[before.index]->spec;
    entry.to = runs[after.index]->spec;
    entry.change = change_of(entry.from, entry.to);
    entry.outgoing_span = before.seen.last_issue - before.seen.first_issue + 1;
    entry.take = after.seen.taken - before.seen.last_issue;
    const int64_t estimates = estimates_cycle(bench, runs[after.index]->serial, after.seen.group);
    if (estimates >= 0) {
      entry.remaining = before.seen.last_issue - estimates;
      entry.build = after.seen.first_issue - estimates;
      entry.timed = true;
    }
    if (before.carried_out == 0) {
      entry.gap = after.seen.first_issue - before.seen.last_issue - 1;
    } else {
      entry.gap = after.seen.last_issue - after.seen.first_issue + 1 - after.seen.issues;
      entry.bound = true;
    }
    boundaries.push_back(entry);
  }
  return boundaries;
}

// Call first in a test, so that the apply monitor counts from the cycle it records
void start_block(Bench& bench, Host& host) {
  monitor_origin = bench.cycle();
  host.read(hmd::kRegId);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  bench.sink(kLlr).set_ready(1.0);
  bench.sink(kTx).set_ready(1.0);
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
}

bool full_size(Bench& bench) {
  if (kNumAnt == 64 && kNumLayers == 16) return true;
  bench.error(format("this test needs the 64x16 build, not %dx%d", kNumAnt, kNumLayers));
  return false;
}

// The 64x16 job of the sweep and of R12
JobSpec wide_job(Mode mode, int groups) {
  return in_mode(job(kFullMask, 16, mods_of(3), 0, groups), mode, kSweepIterations);
}

// Design review R12: one 12-subcarrier group at 8 antennas, then 64x16
JobSpec r12_job(Rng& rng) {
  return job(mask_of(rng, 8, false), 4, mods_of(1), 0, 1);
}

// A point of the sweep: a job at the given antennas, group size and group
// count, into a 64x16 job of the same direction and mode and back. A pair is
// on the short list while its idle on the current design is above the limit.
// make test-top_reconfig_sweep runs the other pairs, and
// make test-top_reconfig_sweep_short the short list.
enum class List { kSweep, kShort };

struct Pair {
  Mode mode = Mode::kExact;
  int antennas = 8;
  int subcarriers = 12;
  int groups = 1;
  List list = List::kSweep;
  int number = 0;
};

const Pair kPairs[] = {
    // Uplink exact, one group
    {Mode::kExact, 8, 12, 1, List::kShort},
    {Mode::kExact, 8, 24, 1, List::kShort},
    {Mode::kExact, 8, 48, 1, List::kSweep},
    {Mode::kExact, 16, 12, 1, List::kShort},
    {Mode::kExact, 16, 24, 1, List::kShort},
    {Mode::kExact, 16, 48, 1, List::kSweep},
    {Mode::kExact, 32, 12, 1, List::kShort},
    {Mode::kExact, 32, 24, 1, List::kSweep},
    {Mode::kExact, 32, 48, 1, List::kSweep},
    {Mode::kExact, 64, 12, 1, List::kSweep},
    {Mode::kExact, 64, 24, 1, List::kSweep},
    {Mode::kExact, 64, 48, 1, List::kSweep},

    // Uplink exact, several groups
    {Mode::kExact, 8, 12, 2, List::kShort},
    {Mode::kExact, 8, 12, 4, List::kSweep},
    {Mode::kExact, 8, 12, 8, List::kSweep},
    {Mode::kExact, 8, 24, 2, List::kSweep},
    {Mode::kExact, 8, 24, 4, List::kSweep},
    {Mode::kExact, 8, 24, 8, List::kSweep},
    {Mode::kExact, 16, 12, 2, List::kShort},
    {Mode::kExact, 16, 12, 4, List::kSweep},
    {Mode::kExact, 16, 12, 8, List::kSweep},
    {Mode::kExact, 16, 24, 2, List::kSweep},
    {Mode::kExact, 16, 24, 4, List::kSweep},
    {Mode::kExact, 16, 24, 8, List::kSweep},

    // Uplink Jacobi, one group
    {Mode::kJacobi, 8, 12, 1, List::kSweep},
    {Mode::kJacobi, 8, 24, 1, List::kSweep},
    {Mode::kJacobi, 8, 48, 1, List::kSweep},
    {Mode::kJacobi, 16, 12, 1, List::kSweep},
    {Mode::kJacobi, 16, 24, 1, List::kSweep},
    {Mode::kJacobi, 16, 48, 1, List::kSweep},
    {Mode::kJacobi, 32, 12, 1, List::kSweep},
    {Mode::kJacobi, 32, 24, 1, List::kSweep},
    {Mode::kJacobi, 32, 48, 1, List::kSweep},
    {Mode::kJacobi, 64, 12, 1, List::kSweep},
    {Mode::kJacobi, 64, 24, 1, List::kSweep},
    {Mode::kJacobi, 64, 48, 1, List::kSweep},

    // Uplink Jacobi, several groups
    {Mode::kJacobi, 8, 12, 2, List::kSweep},
    {Mode::kJacobi, 8, 12, 4, List::kSweep},
    {Mode::kJacobi, 8, 12, 8, List::kSweep},
    {Mode::kJacobi, 8, 24, 2, List::kSweep},
    {Mode::kJacobi, 8, 24, 4, List::kSweep},
    {Mode::kJacobi, 8, 24, 8, List::kSweep},
    {Mode::kJacobi, 16, 12, 2, List::kSweep},
    {Mode::kJacobi, 16, 12, 4, List::kSweep},
    {Mode::kJacobi, 16, 12, 8, List::kSweep},
    {Mode::kJacobi, 16, 24, 2, List::kSweep},
    {Mode::kJacobi, 16, 24, 4, List::kSweep},
    {Mode::kJacobi, 16, 24, 8, List::kSweep},

    // Downlink, one group
    {Mode::kDownlink, 8, 12, 1, List::kShort},
    {Mode::kDownlink, 8, 24, 1, List::kShort},
    {Mode::kDownlink, 8, 48, 1, List::kSweep},
    {Mode::kDownlink, 16, 12, 1, List::kShort},
    {Mode::kDownlink, 16, 24, 1, List::kShort},
    {Mode::kDownlink, 16, 48, 1, List::kSweep},
    {Mode::kDownlink, 32, 12, 1, List::kShort},
    {Mode::kDownlink, 32, 24, 1, List::kSweep},
    {Mode::kDownlink, 32, 48, 1, List::kSweep},
    {Mode::kDownlink, 64, 12, 1, List::kSweep},
    {Mode::kDownlink, 64, 24, 1, List::kSweep},
    {Mode::kDownlink, 64, 48, 1, List::kSweep},

    // Downlink, several groups
    {Mode::kDownlink, 8, 12, 2, List::kShort},
    {Mode::kDownlink, 8, 12, 4, List::kShort},
    {Mode::kDownlink, 8, 12, 8, List::kShort},
    {Mode::kDownlink, 8, 24, 2, List::kSweep},
    {Mode::kDownlink, 8, 24, 4, List::kSweep},
    {Mode::kDownlink, 8, 24, 8, List::kSweep},
    {Mode::kDownlink, 16, 12, 2, List::kShort},
    {Mode::kDownlink, 16, 12, 4, List::kShort},
    {Mode::kDownlink, 16, 12, 8, List::kShort},
    {Mode::kDownlink, 16, 24, 2, List::kSweep},
    {Mode::kDownlink, 16, 24, 4, List::kSweep},
    {Mode::kDownlink, 16, 24, 8, List::kSweep},
};

constexpr int kPairLayers = 4;

int gsize_of(int subcarriers) {
  return subcarriers == 12 ? 0 : subcarriers == 24 ? 1 : 2;
}

JobSpec pair_job(Rng& rng, const Pair& pair) {
  return in_mode(job(mask_of(rng, pair.antennas, false), kPairLayers, mods_of(1), gsize_of(pair.subcarriers),
                     pair.groups),
                 pair.mode, kSweepIterations);
}

std::vector<Pair> all_pairs() {
  std::vector<Pair> pairs(std::begin(kPairs), std::end(kPairs));
  for (size_t i = 0; i < pairs.size(); ++i) pairs[i].number = int(i);
  return pairs;
}

std::vector<int> parse_list(const std::string& text) {
  std::vector<int> list;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) list.push_back(std::atoi(item.c_str()));
  }
  return list;
}

std::string pair_name(const Pair& pair) {
  return format("%-13s %2d antennas S=%-2d x%d", mode_name(pair.mode), pair.antennas, pair.subcarriers,
                pair.groups);
}

}  // namespace

std::vector<ApplyGroup>& apply_groups() {
  static std::vector<ApplyGroup> groups;
  return groups;
}

// Idle cycles of the apply array at each job boundary, from the bound
// monitor on hmd_apply
std::string test_reconfig(Bench& bench, Host& host) {
  start_block(bench, host);
  std::vector<Boundary> boundaries;
  int mismatched = 0;
  for (const Chain& chain : make_chains(bench.rng())) {
    const std::vector<Boundary> found = run_chain(bench, host, chain, &mismatched);
    boundaries.insert(boundaries.end(), found.begin(), found.end());
    if (bench.stopped()) break;
  }

  // Every boundary against the limit
  std::printf("apply array idle cycles at each job boundary (make test-top_reconfig), limit %lld\n",
              (long long)kIdleLimit);
  std::printf("  %-38s %-42s %-42s %6s\n", "change", "outgoing job", "incoming job", "idle");
  std::map<std::string, std::pair<int, int64_t>> worst;
  int over = 0;
  for (const Boundary& entry : boundaries) {
    const bool above = entry.gap > kIdleLimit;
    std::printf("  %-38s %-42s %-42s %6lld%s\n", entry.change.c_str(), entry.from.describe().c_str(),
                entry.to.describe().c_str(), (long long)entry.gap, above ? "  over" : "");
    auto& slot = worst[entry.change];
    slot.first++;
    slot.second = std::max(slot.second, entry.gap);
    if (above) {
      over++;
      bench.error(format("%s -> %s: apply array idle for %lld cycles, limit %lld", entry.from.describe().c_str(),
                         entry.to.describe().c_str(), (long long)entry.gap, (long long)kIdleLimit));
    }
  }
  std::printf("worst apply idle per kind of change (make test-top_reconfig), limit %lld\n", (long long)kIdleLimit);
  std::printf("  %-40s %10s %8s\n", "change", "boundaries", "worst");
  for (const auto& entry : worst) {
    std::printf("  %-40s %10d %8lld\n", entry.first.c_str(), entry.second.first, (long long)entry.second.second);
  }
  std::printf("  design review R12 is measured by make test-top_reconfig_r12, mode changes by make "
              "test-top_jacobi_b2b and make test-top_reconfig_sweep\n");
  if (boundaries.empty()) bench.error("no job boundary was measured");
  return format("%zu boundaries measured, %d over %lld cycles, %d monitor mismatches", boundaries.size(), over,
                (long long)kIdleLimit, mismatched);
}

// Design review R12 from an idle block
std::string test_reconfig_r12(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  start_block(bench, host);
  Chain chain{"one 12-subcarrier group at 8 antennas, then 64x16, from an idle block", {}, {}};
  add(&chain, r12_job(bench.rng()), 0);
  add(&chain, wide_job(Mode::kExact, 2), 1);
  int mismatched = 0;
  const std::vector<Boundary> boundaries = run_chain(bench, host, chain, &mismatched);
  const Boundary* r12 = nullptr;
  for (const Boundary& entry : boundaries) {
    if (entry.from_index == 0 && entry.to_index == 1) r12 = &entry;
  }
  if (r12 == nullptr) {
    bench.error("the R12 boundary was not measured");
    return "not measured";
  }
  const int64_t outgoing = group_apply_cycles(r12->from);
  std::printf("design review R12 (make test-top_reconfig_r12), limit %lld\n", (long long)kIdleLimit);
  std::printf("  outgoing job      %s\n", r12->from.describe().c_str());
  std::printf("  incoming job      %s\n", r12->to.describe().c_str());
  std::printf("  outgoing apply    %lld cycles at the stated element cost, %lld from first to last issue\n",
              (long long)outgoing, (long long)r12->outgoing_span);
  std::printf("  incoming weights  taken %lld cycles after the outgoing group's last issue\n", (long long)r12->take);
  std::printf("  apply idle        %lld cycles%s\n", (long long)r12->gap, r12->bound ? " (upper bound)" : "");
  if (r12->gap > kIdleLimit) {
    bench.miss("idle", r12->gap,
               format("limit %lld: design review R12, %s into %s", (long long)kIdleLimit,
                      r12->from.describe().c_str(), r12->to.describe().c_str()));
  }
  return format("R12 idle %lld cycles (limit %lld), %d monitor mismatches", (long long)r12->gap,
                (long long)kIdleLimit, mismatched);
}

// Every pair of the table into a 64x16 job and back, in each direction and
// mode. reconfig_sweep runs the pairs of the passing sweep, reconfig_sweep_short
// those of the short list. +sequences=N draws N of the chosen pairs,
// +sequence=3,17 names pairs by number.
std::string test_reconfig_sweep(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  const bool short_pairs = bench.options().test == "reconfig_sweep_short";
  start_block(bench, host);

  // Choose the pairs
  std::vector<Pair> pairs;
  for (const Pair& pair : all_pairs()) {
    if ((pair.list == List::kShort) == short_pairs) pairs.push_back(pair);
  }
  if (!bench.options().sequence.empty()) {
    const std::vector<int> wanted = parse_list(bench.options().sequence);
    std::vector<Pair> named;
    for (const Pair& pair : pairs) {
      if (std::find(wanted.begin(), wanted.end(), pair.number) != wanted.end()) named.push_back(pair);
    }
    if (named.size() != wanted.size()) bench.error("+sequence names a pair that this test does not run");
    pairs = named;
  } else if (bench.options().sequences > 0 && size_t(bench.options().sequences) < pairs.size()) {
    std::shuffle(pairs.begin(), pairs.end(), bench.rng());
    pairs.resize(size_t(bench.options().sequences));
    std::sort(pairs.begin(), pairs.end(), [](const Pair& a, const Pair& b) { return a.number < b.number; });
  }
  progress(bench, format("%zu pairs of the %s", pairs.size(), short_pairs ? "short list" : "passing sweep"));

  // Each pair from an idle block, as in R12, and in a stream of one mode:
  // 64x16, then each pair's job followed by 64x16. The queue holds eight jobs
  // and admission waits until a chain is queued, so a stream takes three
  // pairs.
  struct Result {
    const Pair* pair = nullptr;
    Boundary from_idle;
    Boundary into;
    Boundary back;
    bool measured[3] = {false, false, false};
    int64_t outgoing = 0;
  };
  std::vector<Result> results(pairs.size());
  int mismatched = 0;
  auto file = [&](const Chain& chain, bool idle_block) {
    for (const Boundary& entry : run_chain(bench, host, chain, &mismatched)) {
      const int from = entry.from_index < chain.labels.size() ? chain.labels[entry.from_index] : -1;
      const int to = entry.to_index < chain.labels.size() ? chain.labels[entry.to_index] : -1;
      if (from >= 0) {
        Result& result = results[size_t(from)];
        (idle_block ? result.from_idle : result.into) = entry;
        result.measured[idle_block ? 0 : 1] = true;
        result.outgoing = group_apply_cycles(entry.from);
      }
      if (to >= 0) {
        results[size_t(to)].back = entry;
        results[size_t(to)].measured[2] = true;
      }
    }
  };
  constexpr size_t kPairsPerChain = 3;
  for (Mode mode : {Mode::kExact, Mode::kJacobi, Mode::kDownlink}) {
    std::vector<size_t> members;
    for (size_t i = 0; i < pairs.size(); ++i) {
      if (pairs[i].mode == mode) members.push_back(i);
    }
    for (size_t i : members) {
      if (bench.stopped()) break;
      results[i].pair = &pairs[i];
      Chain chain{format("pair %d from an idle block: %s, then 64x16", pairs[i].number, pair_name(pairs[i]).c_str()),
                  {},
                  {}};
      add(&chain, pair_job(bench.rng(), pairs[i]), int(i));
      add(&chain, wide_job(mode, 1));
      file(chain, true);
    }
    for (size_t first = 0; first < members.size() && !bench.stopped(); first += kPairsPerChain) {
      const size_t last = std::min(first + kPairsPerChain, members.size());
      Chain chain{format("%s stream, pairs %zu to %zu of %zu", mode_name(mode), first + 1, last, members.size()),
                  {},
                  {}};
      add(&chain, wide_job(mode, 1));
      for (size_t k = first; k < last; ++k) {
        add(&chain, pair_job(bench.rng(), pairs[members[k]]), int(members[k]));
        add(&chain, wide_job(mode, 1));
      }
      file(chain, false);
    }
  }

  // Worst idle of each pair against the limit
  const char* target = short_pairs ? "make test-top_reconfig_sweep_short" : "make test-top_reconfig_sweep";
  std::printf("apply idle cycles into a 64x16 job and back (%s), limit %lld\n", target, (long long)kIdleLimit);
  std::printf("  %4s %-37s %9s %10s %10s %8s %6s %10s %6s\n", "pair", "outgoing job", "its apply", "from idle",
              "in stream", "back", "worst", "remaining", "build");
  int over = 0;
  int measured = 0;
  int64_t worst_all = 0;
  for (const Result& result : results) {
    if (result.pair == nullptr) continue;
    if (!result.measured[0] || !result.measured[1] || !result.measured[2]) {
      bench.error(format("pair %d (%s) was not measured", result.pair->number, pair_name(*result.pair).c_str()));
      continue;
    }
    measured++;
    const Boundary* worst = &result.from_idle;
    for (const Boundary* entry : {&result.into, &result.back}) {
      if (entry->gap > worst->gap) worst = entry;
    }
    const bool bound = result.from_idle.bound || result.into.bound || result.back.bound;
    worst_all = std::max(worst_all, worst->gap);
    const bool above = worst->gap > kIdleLimit;
    const std::string remaining = worst->timed ? format("%lld", (long long)worst->remaining) : std::string("-");
    const std::string build = worst->timed ? format("%lld", (long long)worst->build) : std::string("-");
    std::printf("  %4d %-37s %9lld %10lld %10lld %8lld %6lld %10s %6s%s%s\n", result.pair->number,
                pair_name(*result.pair).c_str(), (long long)result.outgoing, (long long)result.from_idle.gap,
                (long long)result.into.gap, (long long)result.back.gap, (long long)worst->gap, remaining.c_str(),
                build.c_str(), above ? "  over" : "", bound ? "  (upper bound)" : "");
    if (above) {
      over++;
      bench.miss("idle", worst->gap,
                 format("limit %lld: pair %d, %s", (long long)kIdleLimit, result.pair->number,
                        pair_name(*result.pair).c_str()));
    }
  }
  std::printf("  its apply: the outgoing group's array cycles at the stated element cost, against a 64x16 weight "
              "build of %lld; from idle: into 64x16 from an idle block; in stream: into 64x16 after a 64x16 job; "
              "back: from 64x16 into the pair's job; remaining and build: at the worst boundary, the outgoing "
              "group's issues and the incoming group's first issue counted from the incoming group's last "
              "estimate beat\n",
              (long long)kBuildBudget);
  if (measured == 0) bench.error("no pair was measured");
  return format("%d pairs measured, worst idle %lld, %d over %lld cycles, %d monitor mismatches", measured,
                (long long)worst_all, over, (long long)kIdleLimit, mismatched);
}

// Every short outgoing job into a 64x16 job on an idle block: one group of
// 12 subcarriers at 8 antennas with 1 to 8 layers, in each direction and
// mode, then one 64x16 group of the same direction and mode (exact after
// K-best, which takes at most 8 layers)
std::string test_reconfig_short_jobs(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  start_block(bench, host);
  constexpr int kShortAntennas = 8;
  constexpr int kShortLayers = 8;
  struct ShortPair {
    int number = 0;
    Mode mode = Mode::kExact;
    int layers = 0;
    int first_antenna = 0;
    Boundary boundary;
    bool measured = false;
  };
  std::vector<ShortPair> pairs;
  for (Mode mode : {Mode::kExact, Mode::kJacobi, Mode::kKbest, Mode::kDownlink}) {
    for (int layers = 1; layers <= kShortLayers; ++layers) {
      ShortPair pair;
      pair.number = int(pairs.size());
      pair.mode = mode;
      pair.layers = layers;

      // Eight antennas in one half of a block, moved with the layer count
      // (antennas 16 to 23 at one layer)
      pair.first_antenna = kShortAntennas * ((layers + 1) % (kNumAnt / kShortAntennas));
      pairs.push_back(pair);
    }
  }
  if (!bench.kbest_built()) bench.error("this build has no K-best mode, so its short jobs cannot run");

  int mismatched = 0;
  for (ShortPair& pair : pairs) {
    if (bench.stopped()) break;
    if (pair.mode == Mode::kKbest && !bench.kbest_built()) continue;
    const uint64_t mask = ((uint64_t(1) << kShortAntennas) - 1) << pair.first_antenna;
    Chain chain{format("pair %d from an idle block: %s %dx%d at antennas %d to %d, then 64x16", pair.number,
                       mode_name(pair.mode), kShortAntennas, pair.layers, pair.first_antenna,
                       pair.first_antenna + kShortAntennas - 1),
                {},
                {}};
    add(&chain, in_mode(job(mask, pair.layers, mods_of(1), 0, 1), pair.mode, kSweepIterations), 0);
    add(&chain, wide_job(pair.mode == Mode::kKbest ? Mode::kExact : pair.mode, 1), 1);
    for (const Boundary& entry : run_chain(bench, host, chain, &mismatched)) {
      if (entry.from_index == 0 && entry.to_index == 1) {
        pair.boundary = entry;
        pair.measured = true;
      }
    }
    if (!pair.measured && !bench.stopped()) bench.error(format("pair %d was not measured", pair.number));
  }

  // Every pair against the limit
  std::printf("apply idle cycles from a short job into a 64x16 job on an idle block "
              "(make test-top_reconfig_short_jobs), limit %lld\n",
              (long long)kIdleLimit);
  std::printf("  %4s %-13s %6s %-9s %9s %6s %10s %6s\n", "pair", "mode", "layers", "antennas", "its apply", "idle",
              "remaining", "build");
  int measured = 0;
  int over = 0;
  const ShortPair* worst = nullptr;
  for (const ShortPair& pair : pairs) {
    if (!pair.measured) continue;
    measured++;
    const Boundary& entry = pair.boundary;
    const bool above = entry.gap > kIdleLimit;
    if (worst == nullptr || entry.gap > worst->boundary.gap) worst = &pair;
    std::printf("  %4d %-13s %6d %2d to %-3d %9lld %6lld %10s %6s%s%s\n", pair.number, mode_name(pair.mode),
                pair.layers, pair.first_antenna, pair.first_antenna + kShortAntennas - 1,
                (long long)group_apply_cycles(entry.from), (long long)entry.gap,
                entry.timed ? format("%lld", (long long)entry.remaining).c_str() : "-",
                entry.timed ? format("%lld", (long long)entry.build).c_str() : "-", above ? "  over" : "",
                entry.bound ? "  (upper bound)" : "");
    if (above) {
      over++;
      bench.miss("idle", entry.gap,
                 format("limit %lld: pair %d, %s %dx%d S=12 x1 at antennas %d to %d into 64x16",
                        (long long)kIdleLimit, pair.number, mode_name(pair.mode), kShortAntennas, pair.layers,
                        pair.first_antenna, pair.first_antenna + kShortAntennas - 1));
    }
  }
  std::printf("  its apply: the outgoing group's array cycles at the stated element cost; remaining and build: the "
              "outgoing group's issues and the incoming group's first issue counted from the incoming group's last "
              "estimate beat\n");
  if (measured == 0) {
    bench.error("no pair was measured");
    return "no pair measured";
  }
  return format("%d pairs measured, worst idle %lld (pair %d, %s %dx%d), %d over %lld cycles, %d monitor "
                "mismatches",
                measured, (long long)worst->boundary.gap, worst->number, mode_name(worst->mode), kShortAntennas,
                worst->layers, over, (long long)kIdleLimit, mismatched);
}

// Short outgoing jobs beyond those of reconfig_short_jobs into a 64x16 job
// on an idle block: one group at 16 antennas (one block), one group of 24
// subcarriers at 8 antennas and a job of two groups at 8 antennas, each with
// 1 to 8 layers, in each direction and mode, then one 64x16 group of the
// same direction and mode (exact after K-best)
std::string test_reconfig_short_more(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  start_block(bench, host);
  struct Shape {
    const char* name;
    int antennas;
    int subcarriers;
    int groups;
  };
  const Shape kShapes[] = {
      {"16 antennas S=12 x1", 16, 12, 1}, {"8 antennas S=24 x1", 8, 24, 1}, {"8 antennas S=12 x2", 8, 12, 2}};
  const Mode kModes[] = {Mode::kExact, Mode::kJacobi, Mode::kKbest, Mode::kDownlink};
  constexpr int kMoreLayers = 8;
  struct MorePair {
    int number = 0;
    const Shape* shape = nullptr;
    Mode mode = Mode::kExact;
    int layers = 0;
    int first_antenna = 0;
    Boundary boundary;
    bool measured = false;
  };
  std::vector<MorePair> pairs;
  for (const Shape& shape : kShapes) {
    for (Mode mode : kModes) {
      for (int layers = 1; layers <= kMoreLayers; ++layers) {
        MorePair pair;
        pair.number = int(pairs.size());
        pair.shape = &shape;
        pair.mode = mode;
        pair.layers = layers;

        // Move the antennas with the layer count, in whole blocks at 16
        pair.first_antenna = shape.antennas * ((layers + 1) % (kNumAnt / shape.antennas));
        pairs.push_back(pair);
      }
    }
  }
  if (!bench.kbest_built()) bench.error("this build has no K-best mode, so its short jobs cannot run");

  int mismatched = 0;
  for (MorePair& pair : pairs) {
    if (bench.stopped()) break;
    if (pair.mode == Mode::kKbest && !bench.kbest_built()) continue;
    const Shape& shape = *pair.shape;
    const uint64_t mask = (~uint64_t(0) >> (64 - shape.antennas)) << pair.first_antenna;
    Chain chain{format("pair %d from an idle block: %s %dx%d S=%d x%d at antennas %d to %d, then 64x16", pair.number,
                       mode_name(pair.mode), shape.antennas, pair.layers, shape.subcarriers, shape.groups,
                       pair.first_antenna, pair.first_antenna + shape.antennas - 1),
                {},
                {}};
    add(&chain,
        in_mode(job(mask, pair.layers, mods_of(1), gsize_of(shape.subcarriers), shape.groups), pair.mode,
                kSweepIterations),
        0);
    add(&chain, wide_job(pair.mode == Mode::kKbest ? Mode::kExact : pair.mode, 1), 1);
    for (const Boundary& entry : run_chain(bench, host, chain, &mismatched)) {
      if (entry.from_index == 0 && entry.to_index == 1) {
        pair.boundary = entry;
        pair.measured = true;
      }
    }
    if (!pair.measured && !bench.stopped()) bench.error(format("pair %d was not measured", pair.number));
  }

  // Every pair against the limit
  std::printf("apply idle cycles from a short job into a 64x16 job on an idle block "
              "(make test-top_reconfig_short_more), limit %lld\n",
              (long long)kIdleLimit);
  std::printf("  %4s %-19s %-13s %6s %-9s %11s %6s %10s %6s\n", "pair", "shape", "mode", "layers", "antennas",
              "group apply", "idle", "remaining", "build");
  int measured = 0;
  int over = 0;
  const MorePair* worst = nullptr;
  std::map<std::pair<int, int>, const MorePair*> worst_of;
  for (const MorePair& pair : pairs) {
    if (!pair.measured) continue;
    measured++;
    const Boundary& entry = pair.boundary;
    const bool above = entry.gap > kIdleLimit;
    if (worst == nullptr || entry.gap > worst->boundary.gap) worst = &pair;
    const std::pair<int, int> key(int(pair.shape - kShapes), int(pair.mode));
    if (worst_of[key] == nullptr || entry.gap > worst_of[key]->boundary.gap) worst_of[key] = &pair;
    std::printf("  %4d %-19s %-13s %6d %2d to %-3d %11lld %6lld %10s %6s%s%s\n", pair.number, pair.shape->name,
                mode_name(pair.mode), pair.layers, pair.first_antenna, pair.first_antenna + pair.shape->antennas - 1,
                (long long)group_apply_cycles(entry.from), (long long)entry.gap,
                entry.timed ? format("%lld", (long long)entry.remaining).c_str() : "-",
                entry.timed ? format("%lld", (long long)entry.build).c_str() : "-", above ? "  over" : "",
                entry.bound ? "  (upper bound)" : "");
    if (above) {
      over++;
      bench.miss("idle", entry.gap,
                 format("limit %lld: pair %d, %s %dx%d S=%d x%d at antennas %d to %d into 64x16",
                        (long long)kIdleLimit, pair.number, mode_name(pair.mode), pair.shape->antennas, pair.layers,
                        pair.shape->subcarriers, pair.shape->groups, pair.first_antenna,
                        pair.first_antenna + pair.shape->antennas - 1));
    }
  }
  std::printf("  group apply: one outgoing group's array cycles at the stated element cost; remaining and build: the "
              "outgoing group's issues and the incoming group's first issue counted from the incoming group's last "
              "estimate beat\n");

  // Worst case of each direction and mode, per shape and over all three
  std::printf("worst apply idle per direction and mode (make test-top_reconfig_short_more), limit %lld\n",
              (long long)kIdleLimit);
  std::printf("  %-13s", "mode");
  for (const Shape& shape : kShapes) std::printf(" %22s", shape.name);
  std::printf(" %22s\n", "all");
  for (Mode mode : kModes) {
    std::printf("  %-13s", mode_name(mode));
    const MorePair* all = nullptr;
    for (size_t shape = 0; shape < sizeof(kShapes) / sizeof(kShapes[0]); ++shape) {
      const MorePair* entry = worst_of[std::make_pair(int(shape), int(mode))];
      std::printf(" %22s", entry ? format("%lld (%d layer%s)", (long long)entry->boundary.gap, entry->layers,
                                          entry->layers == 1 ? "" : "s")
                                       .c_str()
                                 : "-");
      if (entry != nullptr && (all == nullptr || entry->boundary.gap > all->boundary.gap)) all = entry;
    }
    std::printf(" %22s\n", all ? format("%lld (pair %d)", (long long)all->boundary.gap, all->number).c_str() : "-");
  }
  if (measured == 0) {
    bench.error("no pair was measured");
    return "no pair measured";
  }
  return format("%d pairs measured, worst idle %lld (pair %d, %s %dx%d S=%d x%d), %d over %lld cycles, %d monitor "
                "mismatches",
                measured, (long long)worst->boundary.gap, worst->number, mode_name(worst->mode),
                worst->shape->antennas, worst->layers, worst->shape->subcarriers, worst->shape->groups, over,
                (long long)kIdleLimit, mismatched);
}

// Apply idle at every boundary into and out of a K-best job: each K-best
// job of the table from an idle block into a full-width exact job, in
// streams between full-width jobs of every mode, and K-best against exact
// jobs at 8 antennas
std::string test_reconfig_kbest(Bench& bench, Host& host) {
  start_block(bench, host);
  const uint32_t config = host.read(hmd::kRegConfig);
  if (!((config >> 27) & 1)) {
    bench.error(format("CONFIG 0x%08x has bit 27 clear: this build has no K-best mode", config));
    return "no K-best mode";
  }
  Rng& rng = bench.rng();
  struct KbestPair {
    int antennas;
    int subcarriers;
    int groups;
  };
  std::vector<KbestPair> pairs;
  for (int antennas : {8, 16, 32, 64}) {
    if (antennas > kNumAnt) continue;
    for (int subcarriers : {12, 24, 48}) pairs.push_back({antennas, subcarriers, 1});
  }
  for (int antennas : {8, 16}) {
    for (int groups : {2, 4}) pairs.push_back({antennas, 12, groups});
  }
  auto pair_spec = [&](const KbestPair& pair) {
    return in_mode(job(mask_of(rng, pair.antennas, false), std::min(kPairLayers, kNumLayers), mods_of(1),
                       gsize_of(pair.subcarriers), pair.groups),
                   Mode::kKbest, kSweepIterations);
  };
  auto wide = [&](Mode mode) {
    return in_mode(job(kFullMask, std::min(16, kNumLayers), mods_of(3), 0, 1), mode, kSweepIterations);
  };
  auto narrow_exact = [&]() { return job(mask_of(rng, 8, false), std::min(kPairLayers, kNumLayers), mods_of(1), 0, 1); };

  std::vector<Boundary> boundaries;
  int mismatched = 0;
  auto file = [&](const Chain& chain) {
    for (const Boundary& entry : run_chain(bench, host, chain, &mismatched)) {
      if (entry.from.kbest || entry.to.kbest) boundaries.push_back(entry);
    }
  };

  // From an idle block
  for (const KbestPair& pair : pairs) {
    if (bench.stopped()) break;
    Chain chain{format("K-best %d antennas S=%d x%d from an idle block, then full width", pair.antennas,
                       pair.subcarriers, pair.groups),
                {},
                {}};
    add(&chain, pair_spec(pair));
    add(&chain, wide(Mode::kExact));
    file(chain);
  }

  // Streams of three pairs between full-width jobs of each mode
  constexpr size_t kPairsPerChain = 3;
  for (Mode mode : {Mode::kExact, Mode::kJacobi, Mode::kDownlink, Mode::kKbest}) {
    for (size_t first = 0; first < pairs.size() && !bench.stopped(); first += kPairsPerChain) {
      const size_t last = std::min(first + kPairsPerChain, pairs.size());
      Chain chain{format("K-best pairs %zu to %zu between full-width %s jobs", first + 1, last, mode_name(mode)),
                  {},
                  {}};
      add(&chain, wide(mode));
      for (size_t k = first; k < last; ++k) {
        add(&chain, pair_spec(pairs[k]));
        add(&chain, wide(mode));
      }
      file(chain);
    }
  }

  // K-best and exact jobs at 8 antennas, in both orders
  for (int round = 0; round < 2 && !bench.stopped(); ++round) {
    Chain chain{"K-best and exact jobs at 8 antennas alternating", {}, {}};
    for (int i = 0; i < 3; ++i) {
      KbestPair pair{8, i == 2 ? 24 : 12, 1};
      if (round == 0) {
        add(&chain, pair_spec(pair));
        add(&chain, narrow_exact());
      } else {
        add(&chain, narrow_exact());
        add(&chain, pair_spec(pair));
      }
    }
    file(chain);
  }

  // KS4: K-best at 8 and 16 antennas and 8 layers into an exact 64x16 job,
  // from an idle block and behind an exact 64x16 job
  std::vector<Boundary> wide_after_kbest;
  const KbestPair kWideAfter[] = {{8, 12, 1}, {8, 24, 1}, {8, 48, 1}, {8, 12, 2},
                                  {16, 12, 1}, {16, 24, 1}, {16, 48, 1}, {16, 12, 2}};
  const size_t wide_after_cases = 2 * sizeof(kWideAfter) / sizeof(kWideAfter[0]);
  if (kNumAnt == 64 && kNumLayers == 16) {
    for (const KbestPair& pair : kWideAfter) {
      for (int stream = 0; stream < 2 && !bench.stopped(); ++stream) {
        Chain chain{format("KS4: K-best %dx8 S=%d x%d into exact 64x16%s", pair.antennas, pair.subcarriers,
                           pair.groups, stream ? ", behind an exact 64x16 job" : " from an idle block"),
                    {},
                    {}};
        if (stream) add(&chain, wide(Mode::kExact));
        add(&chain,
            in_mode(job(mask_of(rng, pair.antennas, false), 8, mods_of(3), gsize_of(pair.subcarriers), pair.groups),
                    Mode::kKbest, kSweepIterations),
            0);
        add(&chain, wide(Mode::kExact), 1);
        for (const Boundary& entry : run_chain(bench, host, chain, &mismatched)) {
          if (!entry.from.kbest && !entry.to.kbest) continue;
          boundaries.push_back(entry);
          const int from = chain.labels[entry.from_index];
          const int to = entry.to_index < chain.labels.size() ? chain.labels[entry.to_index] : -1;
          if (from == 0 && to == 1) {
            wide_after_kbest.push_back(entry);
            progress(bench, format("KS4 %s -> %s: apply idle %lld cycles, limit %lld", entry.from.describe().c_str(),
                                   entry.to.describe().c_str(), (long long)entry.gap, (long long)kIdleLimit));
          }
        }
      }
    }
    if (wide_after_kbest.size() != wide_after_cases && !bench.stopped()) {
      bench.error(format("KS4: %zu of %zu K-best to exact 64x16 boundaries measured", wide_after_kbest.size(),
                         wide_after_cases));
    }
  }

  std::printf("apply idle cycles at each boundary into and out of a K-best job (make test-top_reconfig_kbest), "
              "limit %lld\n",
              (long long)kIdleLimit);
  std::printf("  %-24s %-44s %-44s %6s %10s %6s\n", "change", "outgoing job", "incoming job", "idle", "remaining",
              "build");
  int over = 0;
  int64_t worst = 0;
  for (const Boundary& entry : boundaries) {
    const bool above = entry.gap > kIdleLimit;
    worst = std::max(worst, entry.gap);
    std::printf("  %-24s %-44s %-44s %6lld %10s %6s%s%s\n", entry.change.c_str(), entry.from.describe().c_str(),
                entry.to.describe().c_str(), (long long)entry.gap,
                entry.timed ? format("%lld", (long long)entry.remaining).c_str() : "-",
                entry.timed ? format("%lld", (long long)entry.build).c_str() : "-", above ? "  over" : "",
                entry.bound ? "  (upper bound)" : "");
    if (above) {
      over++;
      bench.error(format("%s -> %s: apply array idle for %lld cycles, limit %lld", entry.from.describe().c_str(),
                         entry.to.describe().c_str(), (long long)entry.gap, (long long)kIdleLimit));
    }
  }
  int64_t worst_ks4 = 0;
  if (!wide_after_kbest.empty()) {
    std::printf("K-best at 8 and 16 antennas, 8 layers, into exact 64x16 (design review KS4), limit %lld\n",
                (long long)kIdleLimit);
    std::printf("  %-44s %-44s %6s %10s %6s\n", "outgoing job", "incoming job", "idle", "remaining", "build");
    for (const Boundary& entry : wide_after_kbest) {
      worst_ks4 = std::max(worst_ks4, entry.gap);
      std::printf("  %-44s %-44s %6lld %10s %6s%s%s\n", entry.from.describe().c_str(), entry.to.describe().c_str(),
                  (long long)entry.gap, entry.timed ? format("%lld", (long long)entry.remaining).c_str() : "-",
                  entry.timed ? format("%lld", (long long)entry.build).c_str() : "-",
                  entry.gap > kIdleLimit ? "  over" : "", entry.bound ? "  (upper bound)" : "");
    }
  }
  if (boundaries.empty()) bench.error("no boundary of a K-best job was measured");
  return format("%zu boundaries of K-best jobs measured, worst idle %lld, %d over %lld cycles, KS4 worst %lld, %d "
                "monitor mismatches",
                boundaries.size(), (long long)worst, over, (long long)kIdleLimit, (long long)worst_ks4, mismatched);
}

// Latency from a group's last estimate beat to its first LLR or TX beat at 8
// and 16 antennas with as many layers as the antennas allow, on an idle block
// and under load
std::string test_latency_few(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  start_block(bench, host);
  struct LatencyMode {
    const char* name;
    Mode mode;
    int iterations;
  };
  const LatencyMode kModes[] = {{"uplink exact", Mode::kExact, 1},  {"Jacobi K=1", Mode::kJacobi, 1},
                                {"Jacobi K=2", Mode::kJacobi, 2},   {"Jacobi K=3", Mode::kJacobi, 3},
                                {"Jacobi K=4", Mode::kJacobi, 4},   {"downlink", Mode::kDownlink, 1}};
  const int kAntennas[] = {8, 16};
  const int loaded_groups = bench.options().groups > 0 ? bench.options().groups : 4;

  struct Row {
    std::string mode;
    std::string job;
    uint64_t idle = 0;
    uint64_t loaded = 0;
  };
  std::vector<Row> rows;
  uint64_t worst = 0;
  for (const LatencyMode& mode : kModes) {
    for (int antennas : kAntennas) {
      for (int gsize = 0; gsize < 3 && !bench.stopped(); ++gsize) {
        JobSpec spec = in_mode(job(mask_of(bench.rng(), antennas, chance(bench.rng(), 0.5)), antennas, mods_of(3),
                                   gsize, 1),
                               mode.mode, mode.iterations);
        Row row;
        row.mode = mode.name;

        // Idle block, samples offered before the estimates
        progress(bench, format("%s %dx%d S=%d on an idle block", mode.name, antennas, antennas, 12 << gsize));
        bench.monitors().restart();
        bench.sink(kLlr).set_ready(1.0);
        bench.sink(kTx).set_ready(1.0);
        SendPlan plan;
        plan.serial = true;
        plan.ce_after = std::min(kSampleBufferBeats, spec.downlink ? spec.sym_beats() : spec.rx_beats());
        spec.tag = host.free_tag();
        JobRun* single = host.run_job(spec, host.make_groups(spec, ChannelSettings()), plan);
        host.drain(kJobTimeout);
        expect_complete(bench, single);
        if (bench.monitors().latencies().size() != 1) {
          bench.error(format("%s: %zu latencies measured on an idle block, expected 1", spec.describe().c_str(),
                             bench.monitors().latencies().size()));
        }
        row.idle = bench.monitors().latency_max();

        // Groups back to back, estimates offered as early as the block takes
        // them. The LLR port is ready 95% of cycles. The TX port is always
        // ready, because a downlink element at one block is one beat a cycle.
        JobSpec loaded = spec;
        loaded.groups = loaded_groups;
        loaded.tag = host.free_tag();
        progress(bench, format("%s %dx%d S=%d, %d groups back to back", mode.name, antennas, antennas, 12 << gsize,
                               loaded_groups));
        bench.monitors().restart();
        bench.sink(kLlr).set_ready(0.95);
        JobRun* run = host.run_job(loaded, host.make_groups(loaded, ChannelSettings()));
        host.drain(kJobTimeout);
        expect_complete(bench, run);
        if (bench.monitors().latencies().size() != size_t(loaded_groups)) {
          bench.error(format("%s: %zu latencies measured under load, expected %d", loaded.describe().c_str(),
                             bench.monitors().latencies().size(), loaded_groups));
        }
        row.loaded = bench.monitors().latency_max();
        if (bench.options().verbose) bench.monitors().print_latency("  under load", true);

        row.job = format("%dx%d S=%-2d %d block%s", antennas, antennas, 12 << gsize, spec.block_count(),
                         spec.block_count() == 1 ? "" : "s");
        for (uint64_t value : {row.idle, row.loaded}) {
          if (value > kLatencyLimit) {
            bench.error(format("%s %s: %llu cycles from the last estimate beat to the first output beat, limit "
                               "%llu",
                               mode.name, row.job.c_str(), (unsigned long long)value,
                               (unsigned long long)kLatencyLimit));
          }
        }
        worst = std::max(worst, std::max(row.idle, row.loaded));
        rows.push_back(row);
      }
    }
  }

  std::printf("latency from the last estimate beat to the first output beat (make test-top_latency_few), limit %llu\n",
              (unsigned long long)kLatencyLimit);
  std::printf("  %-14s %-22s %10s %12s\n", "mode", "group", "idle", "under load");
  for (const Row& row : rows) {
    std::printf("  %-14s %-22s %10llu %12llu%s\n", row.mode.c_str(), row.job.c_str(), (unsigned long long)row.idle,
                (unsigned long long)row.loaded, std::max(row.idle, row.loaded) > kLatencyLimit ? "  over" : "");
  }
  if (rows.empty()) bench.error("no latency was measured");
  return format("%zu cases, worst latency %llu cycles (limit %llu)", rows.size(), (unsigned long long)worst,
                (unsigned long long)kLatencyLimit);
}

namespace {

// Fallback bound on the idle at any job boundary, above the limit
constexpr int64_t kIdleFallback = 306;

// Offers each group's samples or layer symbols from the cycle after the CE
// port takes the group's last estimate beat, and passes every transfer on to
// the host
class AfterEstimates : public Observer {
 public:
  AfterEstimates(Bench* bench, Host* host) : bench_(bench), host_(host) {}

  void hold(int tag, int group, int port, const std::vector<hmd::Beat>& beats) {
    held_[std::make_pair(tag, group)] = std::make_pair(port, beats);
  }
  size_t held() const { return held_.size(); }

  void on_input(int port, const hmd::Beat& beat, uint64_t cycle) override {
    host_->on_input(port, beat, cycle);
    if (port != kCe || !beat.last) return;
    const int tag = int(beat.user & 0xFF);
    const int group = int((beat.user >> hmd::kUserGroupLsb) & 0x3FF);
    auto found = held_.find(std::make_pair(tag, group));
    if (found == held_.end()) return;
    bench_->source(found->second.first).push(found->second.second);
    held_.erase(found);
  }
  void on_output(int port, const hmd::Beat& beat, uint64_t cycle) override { host_->on_output(port, beat, cycle); }
  void on_reset() override { host_->on_reset(); }

 private:
  Bench* bench_;
  Host* host_;
  std::map<std::pair<int, int>, std::pair<int, std::vector<hmd::Beat>>> held_;
};

// One job boundary as the output port shows it. The gap is the cycles
// between the outgoing job's last data beat and the incoming job's first.
// Remaining and build count the outgoing job's last data beat and the
// incoming job's first from the incoming job's last estimate beat.
struct PortBoundary {
  std::string from;
  std::string to;
  int64_t gap = 0;
  int64_t remaining = 0;
  int64_t build = 0;
  int64_t pushes = 0;
  bool measured = false;
};

// Two jobs pushed back to back on an idle block with CTRL.ENABLE set, each
// job's estimates offered at full rate from its push and each group's
// samples or symbols after its estimates, the output ports always ready
PortBoundary port_boundary(Bench& bench, Host& host, const std::vector<JobSpec>& specs) {
  PortBoundary result;
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
  bench.sink(kLlr).set_ready(1.0);
  bench.sink(kTx).set_ready(1.0);
  if (!host.all_done() || !bench.sources_empty()) {
    bench.error("a port pair started on a block that was not idle");
    return result;
  }

  // Make every group first, so that the pushes follow each other at once
  std::vector<std::vector<GroupData>> data;
  for (const JobSpec& spec : specs) data.push_back(host.make_groups(spec, ChannelSettings()));
  AfterEstimates feeder(&bench, &host);
  bench.set_observer(&feeder);
  std::vector<JobRun*> runs;
  for (size_t i = 0; i < specs.size(); ++i) {
    JobSpec spec = specs[i];
    spec.tag = host.free_tag();
    JobRun* run = host.submit(spec);
    if (run == nullptr) {
      bench.error("push of " + spec.describe() + " refused with reason " + std::to_string(host.last_reason()));
      break;
    }
    std::printf("    %s, pushed at cycle %llu\n", run->spec.describe().c_str(), (unsigned long long)run->push_cycle);
    const JobBeats beats = host.make_beats(*run, data[i]);
    const int port = spec.downlink ? kSym : kRx;
    const std::vector<std::vector<hmd::Beat>>& samples = spec.downlink ? beats.sym : beats.rx;
    for (size_t group = 0; group < beats.ce.size(); ++group) {
      bench.source(kCe).push(beats.ce[group]);
      feeder.hold(spec.tag, int(group), port, samples[group]);
    }
    runs.push_back(run);
  }
  host.drain(kJobTimeout);
  bench.set_observer(&host);
  if (feeder.held() != 0 && !bench.stopped()) {
    bench.error(format("%zu groups' samples were never offered, because their estimates were not taken",
                       feeder.held()));
  }
  for (JobRun* run : runs) expect_complete(bench, run);
  if (runs.size() != specs.size() || bench.stopped()) return result;
  const JobRun& outgoing = *runs[runs.size() - 2];
  const JobRun& incoming = *runs.back();
  if (outgoing.data_beats == 0 || incoming.data_beats == 0 || incoming.ce_groups == 0) {
    bench.error("a job of a port pair gave no data beat");
    return result;
  }
  result.from = outgoing.spec.describe();
  result.to = incoming.spec.describe();
  result.gap = int64_t(incoming.first_out_cycle) - int64_t(outgoing.last_out_cycle) - 1;
  result.remaining = int64_t(outgoing.last_out_cycle) - int64_t(incoming.ce_done_cycle);
  result.build = int64_t(incoming.first_out_cycle) - int64_t(incoming.ce_done_cycle);
  result.pushes = int64_t(incoming.push_cycle) - int64_t(outgoing.push_cycle);
  result.measured = true;
  return result;
}

}  // namespace

// Short-job boundaries at the output ports: a job of 1 to 3
// layers at antennas 16 to 23, 12 subcarriers and one group, then a 64x16
// job, on the downlink (TX port) and the uplink in exact mode (LLR port).
// The gap at a boundary of two 64x16 jobs, whose weight build is hidden
// behind the outgoing apply, is the output path's own, so the apply idle is
// the pair's gap less that one.
std::string test_reconfig_ports(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  start_block(bench, host);

  // Take every register access at once, so that the pushes follow each other
  // as closely as the host allows
  quiet_ports(bench);
  constexpr int kPortLayers = 3;
  const uint64_t short_mask = uint64_t(0xFF) << 16;
  struct Row {
    Mode mode = Mode::kExact;
    int layers = 0;
    PortBoundary seen;
    int64_t idle = 0;
  };
  std::vector<Row> rows;
  std::map<int, PortBoundary> hidden;
  for (Mode mode : {Mode::kDownlink, Mode::kExact}) {
    if (bench.stopped()) break;
    progress(bench, format("%s: two 64x16 jobs, the hidden boundary", mode_name(mode)));
    PortBoundary reference = port_boundary(bench, host, {wide_job(mode, 1), wide_job(mode, 1)});
    if (!reference.measured) continue;
    std::printf("    pushes %lld cycles apart, port gap %lld cycles, remaining %lld, build %lld\n",
                (long long)reference.pushes, (long long)reference.gap, (long long)reference.remaining,
                (long long)reference.build);
    if (reference.gap > kIdleLimit || reference.gap < 0) {
      bench.error(format("%s: the boundary of two 64x16 jobs shows a port gap of %lld cycles, so its build is not "
                         "hidden and cannot serve as the reference",
                         mode_name(mode), (long long)reference.gap));
    }
    hidden[int(mode)] = reference;
    for (int layers = 1; layers <= kPortLayers && !bench.stopped(); ++layers) {
      progress(bench, format("%s: 8x%d at antennas 16 to 23 S=12 x1, then 64x16", mode_name(mode), layers));
      Row row;
      row.mode = mode;
      row.layers = layers;

      // Stage the 64x16 job's modulation and layer powers with the short
      // job, which ignores them above its layers, so that the second push
      // rewrites only D_CONTROL and the mask
      JobSpec first = in_mode(job(short_mask, layers, mods_of(3), 0, 1), mode, kSweepIterations);
      for (int layer = layers; layer < kNumLayers; ++layer) first.set_power(layer, 16384);
      row.seen = port_boundary(bench, host, {first, wide_job(mode, 1)});
      if (!row.seen.measured) continue;
      row.idle = row.seen.gap - reference.gap;
      std::printf("    pushes %lld cycles apart, port gap %lld cycles, idle %lld, remaining %lld, build %lld\n",
                  (long long)row.seen.pushes, (long long)row.seen.gap, (long long)row.idle,
                  (long long)row.seen.remaining, (long long)row.seen.build);
      rows.push_back(row);
    }
  }

  std::printf("apply idle at the output ports from a short job into a 64x16 job on an idle block "
              "(make test-top_reconfig_ports), limit %lld, fallback %lld\n",
              (long long)kIdleLimit, (long long)kIdleFallback);
  std::printf("  %-13s %-8s %-5s %-48s %6s %8s %8s %6s %10s %6s\n", "mode", "outgoing", "port", "incoming job",
              "pushes", "port gap", "hidden", "idle", "remaining", "build");
  for (const auto& entry : hidden) {
    const Mode mode = Mode(entry.first);
    std::printf("  %-13s %-8s %-5s %-48s %6lld %8lld %8s %6s %10lld %6lld\n", mode_name(mode), "64x16",
                mode == Mode::kDownlink ? "TX" : "LLR", entry.second.to.c_str(), (long long)entry.second.pushes,
                (long long)entry.second.gap, "-", "-", (long long)entry.second.remaining,
                (long long)entry.second.build);
  }
  int over = 0;
  int above_fallback = 0;
  const Row* worst = nullptr;
  for (const Row& row : rows) {
    const bool above = row.idle > kIdleLimit;
    if (worst == nullptr || row.idle > worst->idle) worst = &row;
    above_fallback += row.idle > kIdleFallback ? 1 : 0;
    std::printf("  %-13s %-8s %-5s %-48s %6lld %8lld %8lld %6lld %10lld %6lld%s%s\n", mode_name(row.mode),
                format("8x%d", row.layers).c_str(), row.mode == Mode::kDownlink ? "TX" : "LLR", row.seen.to.c_str(),
                (long long)row.seen.pushes, (long long)row.seen.gap, (long long)hidden[int(row.mode)].gap,
                (long long)row.idle, (long long)row.seen.remaining, (long long)row.seen.build, above ? "  over" : "",
                row.idle > kIdleFallback ? "  above fallback" : "");
    if (above) {
      over++;
      bench.miss("idle", row.idle,
                 format("limit %lld: %s 8x%d S=12 x1 at antennas 16 to 23 into 64x16, port gap %lld less %lld at "
                        "two 64x16 jobs",
                        (long long)kIdleLimit, mode_name(row.mode), row.layers, (long long)row.seen.gap,
                        (long long)hidden[int(row.mode)].gap));
    }
  }
  std::printf("  pushes: cycles from the outgoing job's push to the incoming job's; port gap: cycles between the "
              "outgoing job's last data beat and the incoming job's first; hidden: "
              "that gap at two 64x16 jobs; idle: port gap less hidden; remaining and build: the outgoing job's last "
              "data beat and the incoming job's first, counted from the incoming job's last estimate beat\n");
  if (worst == nullptr) {
    bench.error("no pair was measured");
    return "no pair measured";
  }
  return format("%zu pairs measured, worst idle %lld (%s 8x%d), %d over %lld cycles, %d over the fallback of %lld",
                rows.size(), (long long)worst->idle, mode_name(worst->mode), worst->layers, over,
                (long long)kIdleLimit, above_fallback, (long long)kIdleFallback);
}

// Downlink groups of 16 layers into an uplink exact and a downlink 64x16 job,
// as a pair alone and with a third job queued behind. The CE port holds a beat
// inside the 64x16 group only while another job on the port is live, so the
// third job is what can close the port in the middle of that group.
std::string test_reconfig_hold(Bench& bench, Host& host) {
  if (!full_size(bench)) return "not run";
  start_block(bench, host);
  if (!bench.kbest_built()) bench.error("this build has no K-best mode, so the K-best job behind cannot run");
  struct Outgoing {
    const char* name;
    int antennas;
    int subcarriers;
    int64_t limit;
  };

  // The 168-cycle apply at 16 antennas S=12 is shorter than the 64x16 build,
  // the listed short-job miss, so that boundary is held to the worst idle of
  // the short-job sweep instead of the target.
  const Outgoing kOutgoing[] = {{"DL 32x16 S=12", 32, 12, kIdleLimit},
                                {"DL 16x16 S=24", 16, 24, kIdleLimit},
                                {"DL 16x16 S=12", 16, 12, kIdleFallback}};
  const Mode kIncoming[] = {Mode::kExact, Mode::kDownlink};
  enum Behind { kAlone, kSmallExact, kKbestBehind, kBehindCount };
  const char* const kBehindName[kBehindCount] = {"alone", "8x4 exact behind", "16x8 K-best behind"};
  struct Case {
    const Outgoing* outgoing = nullptr;
    Mode incoming = Mode::kExact;
    Behind behind = kAlone;
    Boundary boundary;
    bool measured = false;
  };
  std::vector<Case> cases;
  for (const Outgoing& outgoing : kOutgoing) {
    for (Mode incoming : kIncoming) {
      for (int behind = kAlone; behind < kBehindCount; ++behind) {
        Case item;
        item.outgoing = &outgoing;
        item.incoming = incoming;
        item.behind = Behind(behind);
        cases.push_back(item);
      }
    }
  }

  int mismatched = 0;
  for (Case& item : cases) {
    if (bench.stopped()) break;
    if (item.behind == kKbestBehind && !bench.kbest_built()) continue;
    const Outgoing& outgoing = *item.outgoing;
    Chain chain{format("%s x1 into %s 64x16, %s", outgoing.name, mode_name(item.incoming),
                       kBehindName[item.behind]),
                {},
                {}};

    // Give the 64x16 job two groups, so that its first is reported without
    // a job behind it
    add(&chain,
        job(mask_of(bench.rng(), outgoing.antennas, false), 16, mods_of(3), gsize_of(outgoing.subcarriers), 1, false,
            true),
        0);
    add(&chain, wide_job(item.incoming, 2), 1);
    if (item.behind == kSmallExact) add(&chain, job(mask_of(bench.rng(), 8, false), 4, mods_of(1), 0, 1), 2);
    if (item.behind == kKbestBehind) {
      add(&chain, in_mode(job(mask_of(bench.rng(), 16, false), 8, mods_of(1), 0, 1), Mode::kKbest, kSweepIterations),
          2);
    }
    for (const Boundary& entry : run_chain(bench, host, chain, &mismatched, false)) {
      if (entry.from_index == 0 && entry.to_index == 1) {
        item.boundary = entry;
        item.measured = true;
      }
    }
    if (!item.measured && !bench.stopped()) bench.error("boundary not measured: " + chain.name);
    if (item.measured) {
      progress(bench, format("apply idle %lld cycles, remaining %lld, build %lld", (long long)item.boundary.gap,
                             (long long)item.boundary.remaining, (long long)item.boundary.build));
    }
  }

  // Check every case against its own limit
  std::printf("apply idle cycles from a downlink group of 16 layers into a 64x16 job, alone and with a job "
              "behind (make test-top_reconfig_hold), limit %lld, %lld at 16 antennas S=12\n",
              (long long)kIdleLimit, (long long)kIdleFallback);
  std::printf("  %-14s %-13s %-19s %9s %6s %6s %10s %6s\n", "outgoing", "incoming", "behind", "its apply", "idle",
              "limit", "remaining", "build");
  int measured = 0;
  int over = 0;
  const Case* worst = nullptr;
  for (const Case& item : cases) {
    if (!item.measured) continue;
    measured++;
    const Boundary& entry = item.boundary;
    const int64_t limit = item.outgoing->limit;
    const bool above = entry.gap > limit;
    if (worst == nullptr || entry.gap - limit > worst->boundary.gap - worst->outgoing->limit) worst = &item;
    std::printf("  %-14s %-13s %-19s %9lld %6lld %6lld %10s %6s%s%s\n", item.outgoing->name,
                mode_name(item.incoming), kBehindName[item.behind], (long long)group_apply_cycles(entry.from),
                (long long)entry.gap, (long long)limit,
                entry.timed ? format("%lld", (long long)entry.remaining).c_str() : "-",
                entry.timed ? format("%lld", (long long)entry.build).c_str() : "-", above ? "  over" : "",
                entry.bound ? "  (upper bound)" : "");
    if (above) {
      over++;
      bench.error(format("apply idle %lld cycles above the limit of %lld: %s x1 into %s 64x16, %s",
                         (long long)entry.gap, (long long)limit, item.outgoing->name, mode_name(item.incoming),
                         kBehindName[item.behind]));
    }
  }
  std::printf("  its apply: the outgoing group's array cycles at the stated element cost; limit: the most idle "
              "cycles the case may show; remaining and build: the outgoing group's issues and the incoming group's "
              "first issue counted from the incoming group's last estimate beat\n");
  if (measured != int(cases.size()) && !bench.stopped()) {
    bench.error(format("%d of %zu cases measured", measured, cases.size()));
  }
  if (worst == nullptr) {
    bench.error("no case was measured");
    return "no case measured";
  }
  return format("%d cases measured, worst idle %lld of a limit of %lld (%s into %s 64x16, %s), %d over their "
                "limit, %d monitor mismatches",
                measured, (long long)worst->boundary.gap, (long long)worst->outgoing->limit, worst->outgoing->name,
                mode_name(worst->incoming), kBehindName[worst->behind], over, mismatched);
}

}  // namespace tb

// Called by dv/checkers/hmd_apply_mon.sv for every group that left the apply array
extern "C" void hmd_apply_mon_group(int tag, int ctx, int group, int layers, int blocks, int gsize, int modulation,
                                    int flags, long long issues, long long first_issue, long long last_issue,
                                    long long taken) {
  tb::ApplyGroup entry;
  entry.tag = tag;
  entry.ctx = ctx;
  entry.group = group;
  entry.layers = layers;
  entry.blocks = blocks;
  entry.gsize = gsize;
  entry.modulation = uint32_t(modulation);
  entry.flags = flags;
  entry.issues = issues;
  entry.first_issue = first_issue;
  entry.last_issue = last_issue;
  entry.taken = taken;
  tb::apply_groups().push_back(entry);
}
