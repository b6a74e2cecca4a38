// K-best search spacing across jobs and kills

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 4000000;
constexpr int kKbestLayers = kNumLayers < 8 ? kNumLayers : 8;

// Elements enter the search at least this many cycles apart, counted between
// their last apply steps (design review KS1)
constexpr int64_t kInterval = 4;

// Halvings of the estimate delay of the second job, from 0 to kDelayMax
// cycles after the first job's last estimate beat
constexpr int kDelaySteps = 6;
constexpr int64_t kDelayMax = 1536;

// Elements of the killed job's group whose samples are held back, so that a
// foreign beat on RX is judged while the group still issues
constexpr int kHeldElements = 16;

// The apply monitor counts cycles from the release of reset
uint64_t monitor_origin = 0;

enum class Kill { kNone, kAbort, kTag };

const char* kill_name(Kill kill) {
  switch (kill) {
    case Kill::kAbort:
      return "abort";
    case Kill::kTag:
      return "RX tag error";
    default:
      return "no kill";
  }
}

// Antennas packed into as few blocks as they need, so that the block count
// drops with the antenna count
uint64_t packed_mask(Rng& rng, int antennas) {
  const int blocks = (antennas + 15) / 16;
  const int first = uniform_int(rng, 0, kNumBlocks - blocks);
  std::vector<int> pool;
  for (int ant = 16 * first; ant < 16 * (first + blocks); ++ant) pool.push_back(ant);
  std::shuffle(pool.begin(), pool.end(), rng);
  uint64_t mask = 0;
  for (int i = 0; i < antennas; ++i) mask |= uint64_t(1) << pool[size_t(i)];
  return mask;
}

JobSpec spacing_job(Rng& rng, int antennas, int groups, double snr_db) {
  JobSpec spec;
  spec.kbest = true;
  spec.layers = std::min(kKbestLayers, antennas);
  spec.mask = packed_mask(rng, antennas);
  spec.mod = chance(rng, 0.5) ? 0xFFFFFFFFu : uint32_t(rng());
  spec.gsize = 0;
  spec.groups = groups;
  spec.reg = reg_for(snr_db);
  spec.llr_scale = uint32_t(uniform_int(rng, 256, 4096));
  return spec;
}

void random_backpressure(Bench& bench) {
  Rng& rng = bench.rng();
  bench.sink(kLlr).set_ready(uniform(rng, 0.4, 1.0));
  bench.sink(kTx).set_ready(uniform(rng, 0.4, 1.0));
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(uniform(rng, 0.0, 0.3));
}

// Active blocks of a job as the apply monitor reports them, one bit a block
int block_mask(const JobSpec& spec) {
  int mask = 0;
  for (int block : spec.blocks()) mask |= 1 << block;
  return mask;
}

int block_count(int mask) {
  return __builtin_popcount(unsigned(mask));
}

// The last record of a group that the apply monitor reported
const ApplyGroup* reported(int tag, int group) {
  const ApplyGroup* found = nullptr;
  for (const ApplyGroup& entry : apply_groups()) {
    if (entry.tag == tag && entry.group == group) found = &entry;
  }
  return found;
}

// One job of A antennas, then one of B antennas with its estimates either
// queued behind A's or held until delay cycles after A's last estimate beat.
// A kill lands kill_at cycles after B's last estimate beat.
struct Case {
  int from = 64;
  int to = 8;
  int64_t delay = -1;
  Kill kill = Kill::kNone;
  int64_t kill_at = 0;
};

// What the apply monitor saw, in cycles after A's last issue
struct Outcome {
  bool measured = false;
  bool cut = false;              // A's group issued less than all of its elements
  int64_t issues = 0;
  int64_t full = 0;
  int64_t take = 0;              // B's record taken
  int64_t first = 0;             // B's first issue
  int64_t last_step = 0;         // last step of B's first element, at the earliest
  int blocks = 0;                // blocks of B's elements
  int64_t after_estimates = 0;   // A's last issue after B's last estimate beat
};

std::string describe_case(const Case& entry) {
  std::string text = format("K-best %dx%d then %dx%d", entry.from, std::min(kKbestLayers, entry.from), entry.to,
                            std::min(kKbestLayers, entry.to));
  if (entry.kill != Kill::kNone) {
    text += format(", %s %lld cycles after the second job's estimates", kill_name(entry.kill),
                   (long long)entry.kill_at);
  } else if (entry.delay < 0) {
    text += ", estimates queued";
  } else {
    text += format(", estimates %lld cycles after the first job's", (long long)entry.delay);
  }
  return text;
}

Outcome run_case(Bench& bench, Host& host, const Case& entry) {
  Rng& rng = bench.rng();
  Outcome outcome;
  const int errors_before = bench.errors();
  random_backpressure(bench);
  apply_groups().clear();
  bench.monitors().restart();

  // Queue both jobs with admission off, so that B's inputs wait at the ports
  ChannelSettings channel;
  channel.snr_db = uniform(rng, 10.0, 30.0);
  host.enable(false);
  JobSpec first_spec = spacing_job(rng, entry.from, 1, channel.snr_db);
  first_spec.tag = host.free_tag();
  JobRun* first = host.submit(first_spec);
  JobSpec second_spec = spacing_job(rng, entry.to, 2, channel.snr_db);
  second_spec.tag = host.free_tag();
  JobRun* second = host.submit(second_spec);
  if (first == nullptr || second == nullptr) {
    bench.error(describe_case(entry) + ": a push was refused with reason " + std::to_string(host.last_reason()));
    host.enable(true);
    return outcome;
  }
  const JobBeats first_beats = host.make_beats(*first, host.make_groups(first_spec, channel));
  const JobBeats second_beats = host.make_beats(*second, host.make_groups(second_spec, channel));

  // Hold back the samples of A's last elements when RX is to see a foreign tag
  std::vector<hmd::Beat> first_rx = first_beats.rx[0];
  if (entry.kill == Kill::kTag) {
    first_rx.resize(first_rx.size() - size_t(kHeldElements * first_spec.block_count()));
  }
  bench.source(kCe).push(first_beats.ce[0]);
  bench.source(kRx).push(first_rx);
  if (entry.kill != Kill::kTag) {
    for (const std::vector<hmd::Beat>& beats : second_beats.rx) bench.source(kRx).push(beats);
  }
  const bool estimates_queued = entry.delay < 0;
  if (estimates_queued) {
    for (const std::vector<hmd::Beat>& beats : second_beats.ce) bench.source(kCe).push(beats);
  }
  host.enable(true);

  // Offer B's estimates late
  if (!estimates_queued) {
    bench.wait_until([&] { return first->ce_groups >= 1 || first->eoj; }, kJobTimeout, "the first job's estimates");
    bench.run(uint64_t(entry.delay));
    for (const std::vector<hmd::Beat>& beats : second_beats.ce) bench.source(kCe).push(beats);
  }

  // Kill A while its group issues and B's weights are ready
  if (entry.kill != Kill::kNone) {
    bench.wait_until([&] { return second->ce_groups >= 1 || second->eoj; }, kJobTimeout,
                     "the second job's estimates");
    bench.run(uint64_t(std::max<int64_t>(0, entry.kill_at)));
    if (entry.kill == Kill::kAbort) {
      host.abort(first_spec.tag);
    } else {
      bench.wait_until([&] { return bench.source(kRx).pending() == 0; }, kJobTimeout, "the first job's samples");
      hmd::Beat foreign = first_beats.rx[0][first_rx.size()];
      retag(&foreign, unused_tag(host, {first_spec.tag, second_spec.tag}));
      bench.source(kRx).push(foreign);
      for (const std::vector<hmd::Beat>& beats : second_beats.rx) bench.source(kRx).push(beats);
    }
  }
  host.drain(kJobTimeout);
  if (entry.kill == Kill::kNone) {
    expect_complete(bench, first);
  } else {
    expect_status(bench, first, entry.kill == Kill::kAbort ? hmd::kStAbort : hmd::kStTag);
  }
  expect_complete(bench, second);

  // B's first group is reported when its second group's record is taken
  const ApplyGroup* outgoing = reported(first_spec.tag, 0);
  const ApplyGroup* incoming = reported(second_spec.tag, 0);
  outcome.full = int64_t(first_spec.elements()) * first_spec.block_count();
  if (outgoing == nullptr || incoming == nullptr) {
    if (entry.kill == Kill::kNone || incoming == nullptr) {
      bench.error(describe_case(entry) + ": the apply monitor did not report both jobs' first groups");
    }
    return outcome;
  }
  outcome.measured = true;
  outcome.issues = outgoing->issues;
  outcome.cut = outgoing->issues < outcome.full;
  outcome.take = incoming->taken - outgoing->last_issue;
  outcome.first = incoming->first_issue - outgoing->last_issue;
  outcome.blocks = block_count(incoming->blocks);
  outcome.last_step = outcome.first + outcome.blocks - 1;
  int64_t estimates = -1;
  for (const Monitors::Latency& latency : bench.monitors().latencies()) {
    if (latency.serial == second->serial && latency.group == 0) estimates = int64_t(latency.estimates);
  }
  if (estimates < 0) {
    bench.error(describe_case(entry) + ": the second job's first group has no estimate timing");
    outcome.measured = false;
    return outcome;
  }
  outcome.after_estimates = outgoing->last_issue - (estimates - int64_t(monitor_origin));

  // The monitor's view of both groups
  if (entry.kill == Kill::kNone && outgoing->issues != outcome.full) {
    bench.error(format("%s: the first job's group issued %lld times, expected %lld", describe_case(entry).c_str(),
                       (long long)outgoing->issues, (long long)outcome.full));
  }
  if (incoming->blocks != block_mask(second_spec) || outgoing->blocks != block_mask(first_spec)) {
    bench.error(format("%s: the apply monitor saw blocks 0x%x and 0x%x, expected 0x%x and 0x%x",
                       describe_case(entry).c_str(), outgoing->blocks, incoming->blocks, block_mask(first_spec),
                       block_mask(second_spec)));
  }

  // One-block elements have their only step at their first issue, so the
  // spacing is seen on the array as well as at the search input
  if (outcome.blocks == 1 && outcome.last_step < kInterval) {
    bench.error(format("%s: the second job's first element issued %lld cycles after the first job's last step, "
                       "at least %lld expected (KS1)",
                       describe_case(entry).c_str(), (long long)outcome.last_step, (long long)kInterval));
  }
  const int errors = bench.errors() - errors_before;
  progress(bench, format("%s: %lld of %lld issues of the first job, second job taken +%lld, first issue +%lld, "
                         "its first element's last step %s+%lld, %s",
                         describe_case(entry).c_str(), (long long)outcome.issues, (long long)outcome.full,
                         (long long)outcome.take, (long long)outcome.first, outcome.blocks == 1 ? "" : "at least ",
                         (long long)outcome.last_step,
                         errors == 0 ? "every beat as the model gives" : format("%d errors", errors).c_str()));
  return outcome;
}

struct Row {
  std::string what;
  Outcome outcome;
  bool tight = false;
  bool kill = false;
  bool ready = false;
};

}  // namespace

// Back-to-back K-best jobs whose antenna count drops, with the second job's
// weights ready as the first job's last element issues, and kills of the
// first job with the second ready at once (design review KS1). The bound
// checkers assert the interval at apply's output and at the search input,
// and the scoreboard holds every output beat to the model.
std::string test_kbest_spacing(Bench& bench, Host& host) {
  monitor_origin = bench.cycle();
  host.read(hmd::kRegId);
  const uint32_t config = host.read(hmd::kRegConfig);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  if (!((config >> 27) & 1)) {
    bench.error(format("CONFIG 0x%08x has bit 27 clear: this build has no K-best mode", config));
    return "no K-best mode";
  }
  if (kNumAnt != 64 || kNumLayers < 8) {
    bench.error(format("this test needs 64 antennas and 8 layers, not %dx%d", kNumAnt, kNumLayers));
    return "not run";
  }
  progress(bench, "block enabled");

  std::vector<Row> rows;

  // The second job's first issue within the interval of the first job's
  // last issue means that it was ready and waited only for the interval, so
  // the search input saw the tightest spacing
  auto file = [&](const Case& entry, const Outcome& outcome, bool ready) {
    Row row;
    row.what = describe_case(entry);
    row.outcome = outcome;
    row.tight = outcome.measured && outcome.first <= kInterval;
    row.kill = entry.kill != Kill::kNone;
    row.ready = ready;
    rows.push_back(row);
    return row;
  };

  // Antenna drops: estimates queued, then the latest delay that keeps the
  // second job's first issue within the interval
  struct Drop {
    int from;
    int to;
  };
  const Drop kDrops[] = {{64, 8}, {64, 32}, {48, 16}};
  int64_t kill_anchor = -1;
  int64_t ready_within = -1;
  std::vector<std::string> uncovered;
  for (const Drop& drop : kDrops) {
    if (bench.stopped()) break;
    progress(bench, format("K-best %d to %d antennas back to back", drop.from, drop.to));
    Case entry;
    entry.from = drop.from;
    entry.to = drop.to;
    int tight = 0;
    int64_t low = 0;
    int64_t high = kDelayMax;
    for (int step = -1; step < kDelaySteps && !bench.stopped(); ++step) {
      entry.delay = step < 0 ? -1 : (low + high) / 2;
      const Outcome outcome = run_case(bench, host, entry);
      const Row row = file(entry, outcome, true);
      if (row.tight) tight++;
      const bool eight = drop.from == 64 && drop.to == 8;
      if (eight && step < 0 && outcome.measured) kill_anchor = outcome.after_estimates;

      // The 8x8 job is ready within this many cycles of its last estimate beat
      if (eight && row.tight && (ready_within < 0 || outcome.after_estimates < ready_within)) {
        ready_within = outcome.after_estimates;
      }
      if (step < 0) continue;
      if (row.tight) {
        low = entry.delay;
      } else {
        high = entry.delay;
      }
    }
    progress(bench, format("K-best %d to %d antennas: the second job's first issue within %lld cycles with its "
                           "estimates up to %lld cycles after the first job's, later from %lld",
                           drop.from, drop.to, (long long)kInterval, (long long)low, (long long)high));
    if (tight == 0) uncovered.push_back(format("%d to %d antennas", drop.from, drop.to));
  }

  // Kills of a 64-antenna job while it issues, with an 8-antenna job behind
  // it. The first job's last issue came kill_anchor cycles after the second
  // job's last estimate beat when nothing was killed, and the second job was
  // ready within ready_within cycles of that beat.
  if ((kill_anchor < 0 || ready_within < 0) && !bench.stopped()) {
    bench.error("the 64 to 8 antenna cases gave no timing for the kills");
  }
  for (Kill kill : {Kill::kAbort, Kill::kTag}) {
    if (bench.stopped() || kill_anchor < 0 || ready_within < 0) break;
    progress(bench, format("%s of a 64x8 K-best job, then an 8x8 K-best job ready within %lld cycles of its "
                           "estimates",
                           kill_name(kill), (long long)ready_within));
    int covered = 0;
    const int64_t held = kill == Kill::kTag ? kHeldElements * int64_t(kInterval) : 0;
    for (int64_t early : {24, 48, 96, 160}) {
      if (bench.stopped()) break;
      Case entry;
      entry.kill = kill;
      entry.kill_at = std::max<int64_t>(0, kill_anchor - held - early);
      const Outcome outcome = run_case(bench, host, entry);
      const Row row = file(entry, outcome, entry.kill_at >= ready_within);
      if (outcome.cut && row.ready) covered++;
    }
    if (covered == 0) uncovered.push_back(format("%s in apply with the second job ready", kill_name(kill)));
  }

  // Every case, in cycles after the first job's last issue
  std::printf("[%s] K-best jobs into the search back to back (make test-top_kbest_spacing), interval %lld\n",
              bench.options().test.c_str(), (long long)kInterval);
  std::printf("  %-86s %11s %6s %6s %10s\n", "case", "issues", "take", "first", "last step");
  int tight = 0;
  int kills = 0;
  for (const Row& row : rows) {
    if (!row.outcome.measured) {
      std::printf("  %-86s %11s\n", row.what.c_str(), "not in apply");
      continue;
    }
    tight += row.tight ? 1 : 0;
    kills += row.kill && row.outcome.cut && row.ready ? 1 : 0;
    std::printf("  %-86s %5lld/%-5lld %+6lld %+6lld %s%+9lld%s%s\n", row.what.c_str(),
                (long long)row.outcome.issues, (long long)row.outcome.full, (long long)row.outcome.take,
                (long long)row.outcome.first, row.outcome.blocks == 1 ? " " : ">", (long long)row.outcome.last_step,
                row.tight ? "  tight" : "", row.kill && row.outcome.cut && row.ready ? "  cut, next ready" : "");
  }
  std::printf("  take, first and last step count from the first job's last issue, > marks a lower bound; tight: "
              "the second job's first issue within %lld cycles; cut, next ready: the kill stopped the first job's "
              "group in apply at least %lld cycles after the second job's last estimate beat\n",
              (long long)kInterval, (long long)ready_within);
  std::fflush(stdout);

  // A kind of case that never reached the tightest spacing checked nothing of KS1
  for (const std::string& what : uncovered) {
    bench.error("no case of " + what + " reached the tightest spacing at the search input");
  }
  return format("%zu cases, %d with the second job's first issue within %lld cycles of the first job's last "
                "issue, %d kills in apply with the second job ready",
                rows.size(), tight, (long long)kInterval, kills);
}

}  // namespace tb
