// Apply idle cycles at job boundaries

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#if __has_include("Vhmd_top__Dpi.h")
#include "Vhmd_top__Dpi.h"
#endif

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kChainTimeout = 2000000;
constexpr uint64_t kIdleLimit = 64;
constexpr uint64_t kFullMask = ~uint64_t(0) >> (64 - kNumAnt);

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

// Jobs pushed back to back, every input queued at the ports before the first
// job starts
struct Chain {
  std::string name;
  std::vector<JobSpec> jobs;
};

std::vector<Chain> make_chains(Rng& rng) {
  std::vector<Chain> chains;
  const uint32_t mixed = 0xE4E4E4E4u;

  Chain mask{"mask", {}};
  for (int antennas : {64, 48, 64, 32, 64, 16, 64}) {
    mask.jobs.push_back(job(mask_of(rng, antennas, chance(rng, 0.5)), 8, mods_of(3), 0, 2));
  }
  chains.push_back(mask);

  Chain layers{"layers", {}};
  for (int count : {16, 4, 16, 1, 8, 2, 16}) layers.jobs.push_back(job(kFullMask, count, mods_of(3), 0, 2));
  chains.push_back(layers);

  Chain modulation{"modulation", {}};
  for (uint32_t mod : {mods_of(3), mods_of(0), mixed, mods_of(1), mods_of(2), mods_of(3)}) {
    modulation.jobs.push_back(job(kFullMask, 16, mod, 0, 2));
  }
  chains.push_back(modulation);

  Chain output{"output select", {}};
  for (bool symbols : {false, true, false, true}) output.jobs.push_back(job(kFullMask, 16, mods_of(3), 0, 2, symbols));
  chains.push_back(output);

  // 64 and 8 antennas alternating, the 8-antenna jobs long enough to cover
  // the next weight build
  Chain alternate{"64 and 8 antennas alternating", {}};
  for (int i = 0; i < 3; ++i) {
    alternate.jobs.push_back(job(kFullMask, 8, mods_of(3), 0, 2));
    alternate.jobs.push_back(job(mask_of(rng, 8, i == 1), 8, mods_of(1), i == 2 ? 2 : 0, i == 2 ? 1 : 4));
  }
  alternate.jobs.push_back(job(kFullMask, 16, mods_of(3), 0, 2));
  alternate.jobs.erase(alternate.jobs.begin());
  chains.push_back(alternate);

  // Design review R12, from an idle block
  Chain review{"single 8-antenna group then 64x16", {}};
  review.jobs.push_back(job(mask_of(rng, 8, false), 4, mods_of(1), 0, 1));
  review.jobs.push_back(job(kFullMask, 16, mods_of(3), 0, 2));
  chains.push_back(review);

  // Direction, and 64 and 8 antennas alternating in opposite directions
  Chain direction{"direction", {}};
  for (int i = 0; i < 3; ++i) {
    direction.jobs.push_back(job(kFullMask, 16, mods_of(3), 0, 2, false, false));
    direction.jobs.push_back(job(kFullMask, 16, mods_of(3), 0, 2, false, true));
  }
  chains.push_back(direction);

  Chain opposite{"64 and 8 antennas alternating in opposite directions", {}};
  for (int i = 0; i < 3; ++i) {
    opposite.jobs.push_back(job(kFullMask, 8, mods_of(3), 0, 2, false, i % 2 == 1));
    opposite.jobs.push_back(job(mask_of(rng, 8, i == 1), 8, mods_of(1), i == 2 ? 2 : 0, i == 2 ? 1 : 4, false,
                                i % 2 == 0));
  }
  chains.push_back(opposite);

  // Everything at once
  Chain all{"mask, layers and modulation together", {}};
  for (int i = 0; i < 7; ++i) {
    const int antennas = i % 2 == 0 ? 64 : uniform_int(rng, 16, 63);
    all.jobs.push_back(job(mask_of(rng, antennas, chance(rng, 0.5)), uniform_int(rng, 1, 16), uint32_t(rng()), 0,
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
  if (mod_changed) parts.push_back("modulation");
  if (from.symbols_out != to.symbols_out) parts.push_back("output select");
  if (from.downlink != to.downlink) parts.push_back("direction");
  if (from.jacobi != to.jacobi) parts.push_back("mode");
  if (parts.empty()) return "none";
  std::string text = parts[0];
  for (size_t i = 1; i < parts.size(); ++i) text += " + " + parts[i];
  return text;
}

// The case the design review lists as a known issue
bool review_case(const JobSpec& from, const JobSpec& to) {
  return from.groups == 1 && from.subcarriers() == 12 && from.antennas() == 8 && to.antennas() == kNumAnt &&
         to.layers == std::min(16, kNumLayers);
}

struct Boundary {
  std::string chain;
  std::string from;
  std::string to;
  std::string change;
  int64_t gap = 0;
  bool review = false;
};

}  // namespace

std::vector<ApplyGroup>& apply_groups() {
  static std::vector<ApplyGroup> groups;
  return groups;
}

// Idle cycles of the apply array at each job boundary, from the bound
// monitor on hmd_apply
std::string test_reconfig(Bench& bench, Host& host) {
  host.read(hmd::kRegId);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  bench.sink(kLlr).set_ready(1.0);
  bench.sink(kTx).set_ready(1.0);
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);

  std::vector<Boundary> boundaries;
  std::set<int> earlier_tags;
  int mismatched = 0;
  for (const Chain& chain : make_chains(bench.rng())) {
    progress(bench, "chain: " + chain.name);
    apply_groups().clear();

    // Admission off until every job and its inputs are queued, so the next
    // job's inputs always wait at the ports
    host.enable(false);
    std::vector<JobRun*> runs;
    // The closing job's first group is reported when its second is taken
    std::vector<JobSpec> jobs = chain.jobs;
    jobs.push_back(jobs.back());
    jobs.back().groups = 2;
    for (JobSpec spec : jobs) {
      spec.tag = host.free_tag();
      JobRun* run = host.run_job(spec, host.make_groups(spec, ChannelSettings()));
      if (run == nullptr) break;
      runs.push_back(run);
      std::printf("    %s\n", run->spec.describe().c_str());
    }
    host.enable(true);
    host.drain(kChainTimeout);
    for (JobRun* run : runs) {
      const uint64_t beats = uint64_t(run->spec.groups) * run->spec.elements() * run->spec.beats_per_element();
      if (run->status != hmd::kStOk || run->data_beats != beats) {
        bench.error(format("%s ended with status %d after %llu of %llu data beats", run->spec.describe().c_str(),
                           run->status, (unsigned long long)run->data_beats, (unsigned long long)beats));
      }
    }
    if (bench.stopped()) break;
    for (const JobRun* run : runs) earlier_tags.insert(run->spec.tag);

    // Every group but the closing job's must have been reported, with one
    // issue per sample beat
    std::map<int, const JobRun*> by_tag;
    for (const JobRun* run : runs) by_tag[run->spec.tag] = run;
    const std::vector<ApplyGroup>& seen = apply_groups();
    if (bench.options().verbose) {
      for (const ApplyGroup& group : seen) {
        std::printf("    apply: tag %d group %d, %lld issues from cycle %lld to %lld, record taken at %lld\n", group.tag,
                    group.group, (long long)group.issues, (long long)group.first_issue, (long long)group.last_issue,
                    (long long)group.taken);
      }
    }
    size_t expected_groups = 0;
    for (size_t i = 0; i + 1 < runs.size(); ++i) expected_groups += size_t(runs[i]->spec.groups);
    if (seen.size() < expected_groups + 1) {
      bench.error(format("chain %s: the apply monitor reported %zu groups, expected at least %zu", chain.name.c_str(),
                         seen.size(), expected_groups + 1));
      continue;
    }
    for (const ApplyGroup& group : seen) {
      auto found = by_tag.find(group.tag);
      if (found == by_tag.end()) {
        if (earlier_tags.count(group.tag) != 0) continue;
        bench.error(format("apply monitor: record of tag %d, which no chain pushed", group.tag));
        mismatched++;
        continue;
      }
      const JobSpec& spec = found->second->spec;
      const int64_t expected = int64_t(spec.rx_beats());
      if (group.issues != expected || group.layers != spec.layers || group.gsize != spec.gsize) {
        if (++mismatched <= 4) {
          bench.error(format("apply monitor: tag %d group %d issued %lld beats with %d layers and GSIZE %d, "
                             "expected %lld, %d and %d",
                             group.tag, group.group, (long long)group.issues, group.layers, group.gsize,
                             (long long)expected, spec.layers, spec.gsize));
        }
      }
    }

    // A boundary lies between the last group of one job and the first of the next
    for (size_t i = 1; i < seen.size(); ++i) {
      const ApplyGroup& before = seen[i - 1];
      const ApplyGroup& after = seen[i];
      if (before.tag == after.tag || by_tag.count(before.tag) == 0 || by_tag.count(after.tag) == 0) continue;
      const JobSpec& from = by_tag[before.tag]->spec;
      const JobSpec& to = by_tag[after.tag]->spec;
      Boundary entry;
      entry.chain = chain.name;
      entry.from = from.describe();
      entry.to = to.describe();
      entry.change = change_of(from, to);
      entry.gap = after.first_issue - before.last_issue - 1;
      entry.review = review_case(from, to);
      boundaries.push_back(entry);
    }
  }

  // Every boundary against the limit
  std::printf("apply array idle cycles at each job boundary (make test-top_reconfig), limit %llu\n",
              (unsigned long long)kIdleLimit);
  std::printf("  %-38s %-42s %-42s %6s\n", "change", "outgoing job", "incoming job", "idle");
  std::map<std::string, std::pair<int, int64_t>> worst;
  int over = 0;
  for (const Boundary& entry : boundaries) {
    const char* note = entry.review ? "  design review R12, known issue" : entry.gap > int64_t(kIdleLimit) ? "  over" : "";
    std::printf("  %-38s %-42s %-42s %6lld%s\n", entry.change.c_str(), entry.from.c_str(), entry.to.c_str(),
                (long long)entry.gap, note);
    const std::string kind = entry.review ? "R12: one 8-antenna group, then 64x16" : entry.change;
    auto& slot = worst[kind];
    slot.first++;
    slot.second = std::max(slot.second, entry.gap);
    if (!entry.review && entry.gap > int64_t(kIdleLimit)) {
      over++;
      bench.error(format("%s -> %s: apply array idle for %lld cycles, limit %llu", entry.from.c_str(),
                         entry.to.c_str(), (long long)entry.gap, (unsigned long long)kIdleLimit));
    }
  }
  std::printf("worst apply idle per kind of change (make test-top_reconfig), limit %llu\n",
              (unsigned long long)kIdleLimit);
  std::printf("  %-40s %10s %8s\n", "change", "boundaries", "worst");
  for (const auto& entry : worst) {
    std::printf("  %-40s %10d %8lld\n", entry.first.c_str(), entry.second.first, (long long)entry.second.second);
  }
  std::printf("  mode changes are measured by make test-top_jacobi_b2b\n");
  if (boundaries.empty()) bench.error("no job boundary was measured");
  if (worst.count("R12: one 8-antenna group, then 64x16") == 0) bench.error("the R12 case was not measured");
  return format("%zu boundaries measured, %d over %llu cycles outside R12, %d monitor mismatches", boundaries.size(),
                over, (unsigned long long)kIdleLimit, mismatched);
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
