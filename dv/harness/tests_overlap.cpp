// Kills and stalls across the overlapped weight build

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kCaseTimeout = 60000;
constexpr uint64_t kWatchdog = 20000;

// Abort offsets of the first scenario, from the 64x16 job's first estimate
// beat. The step is finest where the 64x16 group runs its back stage and the
// small job's first group is taken and factored.
struct Span {
  int first;
  int last;
  int step;
};
const Span kWideSpans[] = {{0, 347, 6}, {348, 599, 2}, {600, 1260, 30}};

// Abort offsets of the second scenario, from the last issue of A's first
// group, which frees the W slot that A's last group claims
constexpr int kClaimFirst = -16;
constexpr int kClaimLast = 200;

// The abort and the port error each reach the build up to 8 cycles after
// their cycle, so the offset between them is swept wider than the 4 cycles
// either side of the claim that the race needs
constexpr int kRaceFirst = -12;
constexpr int kRaceLast = 12;
constexpr double kFullRate = 4.05;

// LLR port pauses of the fourth scenario
constexpr int kLongestPause = 40;
const int kReadyRuns[] = {7, 17, 23, 31, 41};

// B's SYM beats taken before the wrong one of the third scenario. A group's
// samples wait for its estimates, and only B's first group is sure to have
// them taken while the build is full.
constexpr size_t kHeldFrom = 160;

// Cycles that the stalled build is left to fill before TX is released
constexpr uint64_t kFillCycles = 800;

// Bench cycle at which the apply monitor started counting
uint64_t monitor_origin = 0;

// Eight antennas in one block, so that a group applies in 168 cycles
uint64_t one_block_mask(Rng& rng) {
  const int block = uniform_int(rng, 0, kNumBlocks - 1);
  return uint64_t(0xFF) << (16 * block + uniform_int(rng, 0, 8));
}

JobSpec small_spec(Rng& rng, bool downlink, int groups) {
  JobSpec spec;
  spec.downlink = downlink;
  spec.mask = one_block_mask(rng);
  spec.layers = std::min(8, kNumLayers);
  spec.gsize = 0;
  spec.groups = groups;
  spec.mod = uint32_t(rng());
  spec.reg = chance(rng, 0.2) ? 0 : reg_for(uniform(rng, 10.0, 30.0));
  spec.llr_scale = uint32_t(uniform_int(rng, 256, 4096));
  for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, uint32_t(uniform_int(rng, 4096, 32768)));
  return spec;
}

JobSpec wide_spec(Rng& rng, int groups) {
  JobSpec spec;
  spec.mask = kAllAntennas;
  spec.layers = kNumLayers;
  spec.gsize = 0;
  spec.groups = groups;
  spec.mod = uint32_t(rng());
  spec.reg = reg_for(uniform(rng, 10.0, 30.0));
  spec.llr_scale = uint32_t(uniform_int(rng, 256, 4096));
  return spec;
}

void run_to(Bench& bench, uint64_t cycle) {
  while (bench.cycle() < cycle && !bench.stopped()) bench.step();
}

// Writes ABORT and steps until the slave accepts it
uint64_t abort_now(Bench& bench, int tag) {
  const OpPtr op = bench.axil().write(hmd::kRegAbort, uint32_t(tag & 0xFF));
  bench.wait_until([&] { return op->accepted; }, 200, "the ABORT write to be accepted");
  return op->accept_cycle;
}

// An aborted job may still complete when its end-of-job beat came first
bool aborted_or_whole(Bench& bench, const JobRun* job) {
  if (job->eoj && job->status == hmd::kStOk) {
    expect_complete(bench, job);
    return false;
  }
  expect_status(bench, job, hmd::kStAbort);
  return true;
}

struct Tally {
  int cases = 0;
  int failed = 0;
};

void close_case(Bench& bench, Tally* tally, int errors_before, const std::string& what) {
  tally->cases++;
  if (bench.errors() == errors_before) return;
  tally->failed++;
  progress(bench, "FAILED " + what);
}

// Uplink 64x16 job A, then 8x8 job B with early estimates and 8x8 job C.
// B is aborted at an offset from A's first estimate beat.
void abort_behind_wide(Bench& bench, Host& host, int offset, int index, Tally* tally) {
  const int errors_before = bench.errors();
  Rng& rng = bench.rng();
  Planned a = plan_job(bench, host, wide_spec(rng, 1));
  Planned b = plan_job(bench, host, small_spec(rng, false, 2 + index % 2));
  Planned c = plan_job(bench, host, small_spec(rng, false, 3));
  if (a.run == nullptr || b.run == nullptr || c.run == nullptr) return;
  host.send(a.beats);
  host.send(b.beats);
  host.send(c.beats);

  // Time the abort from A's first estimate beat
  if (!bench.wait_until([&] { return a.run->ce_beats > 0 || a.run->ce_groups > 0; }, kCaseTimeout,
                        "the 64x16 job's estimates")) {
    return;
  }
  const uint64_t origin = bench.cycle();
  run_to(bench, origin + uint64_t(offset));
  const int b_groups_in = b.run->ce_groups;
  const uint64_t accepted = abort_now(bench, b.run->spec.tag);
  host.drain(kCaseTimeout);

  // A and C whole, B aborted
  expect_complete(bench, a.run);
  expect_complete(bench, c.run);
  const bool killed = aborted_or_whole(bench, b.run);
  const std::string what =
      format("abort of B (%d groups) %lld cycles after A's last estimate beat, B's estimates of %d groups taken, "
             "%llu B beats out, B %s",
             b.run->spec.groups, (long long)accepted - (long long)a.run->ce_done_cycle, b_groups_in,
             (unsigned long long)b.run->data_beats, killed ? "aborted" : "complete");
  progress(bench, what);
  close_case(bench, tally, errors_before, what);
}

// Two stalled downlink jobs of three 8x8 groups. TX is held low until the
// build is full, so that A2 waits for a W slot behind A0 and A1 and B0 is
// the newer group in the build.
struct Stalled {
  Planned a;
  Planned b;
  uint64_t stall = 0;
  uint64_t release = 0;
};

// With hold_b set, B's SYM beats are kept back from beat kHeldFrom of its
// first group on, so that the port takes the next B beat once it is offered.
bool stall_and_fill(Bench& bench, Host& host, Stalled* stalled, bool hold_b) {
  Rng& rng = bench.rng();
  stalled->a = plan_job(bench, host, small_spec(rng, true, 3));
  stalled->b = plan_job(bench, host, small_spec(rng, true, 3));
  if (stalled->a.run == nullptr || stalled->b.run == nullptr) return false;
  bench.sink(kTx).set_ready(0.0);
  stalled->stall = bench.cycle();
  host.send(stalled->a.beats);
  JobBeats early = stalled->b.beats;
  if (hold_b) {
    early.sym.resize(1);
    early.sym[0].resize(kHeldFrom);
  }
  host.send(early);
  if (!bench.wait_until([&] { return stalled->a.run->ce_groups == 3 && stalled->b.run->ce_groups >= 1; },
                        kCaseTimeout, "the estimates of A and of B's first group")) {
    return false;
  }
  run_to(bench, stalled->stall + kFillCycles);
  return !bench.stopped();
}

// Releases TX at the end of the fill, or at once if the fill has passed
void release_tx(Bench& bench, Stalled* stalled) {
  run_to(bench, stalled->stall + kFillCycles);
  stalled->release = bench.cycle();
  bench.sink(kTx).set_ready(1.0);
}

// Last issue of A's first group from the stall, on a clean run
int64_t calibrate_claim(Bench& bench, Host& host) {
  const int errors_before = bench.errors();
  apply_groups().clear();
  Stalled stalled;
  if (!stall_and_fill(bench, host, &stalled, false)) return -1;
  release_tx(bench, &stalled);
  host.drain(kCaseTimeout);
  expect_complete(bench, stalled.a.run);
  expect_complete(bench, stalled.b.run);

  // Show where each group applied, from the stall
  int64_t first_end = -1;
  const int64_t stall = int64_t(stalled.stall) - int64_t(monitor_origin);
  for (const ApplyGroup& group : apply_groups()) {
    const char* job = group.tag == stalled.a.run->spec.tag ? "A" : group.tag == stalled.b.run->spec.tag ? "B" : "";
    if (*job == 0) continue;
    progress(bench, format("clean stalled pair: %s%d record taken at %lld, issued %lld to %lld", job, group.group,
                           (long long)(group.taken - stall), (long long)(group.first_issue - stall),
                           (long long)(group.last_issue - stall)));
    if (*job == 'A' && group.group == 0) first_end = group.last_issue - stall;
  }
  progress(bench, format("clean stalled pair: TX released at %lld", (long long)(stalled.release - stalled.stall)));
  if (first_end < 0) bench.error("the apply monitor reported no first group of A");
  return bench.errors() == errors_before ? first_end : -1;
}

// A's last group waits for a W slot and takes the one that A0 frees. A is
// aborted at an offset across that group's back stage, and B must come out
// whole while its later groups are taken into the store A2 leaves.
void abort_in_claim(Bench& bench, Host& host, int64_t first_end, int offset, Tally* tally) {
  const int errors_before = bench.errors();
  Stalled stalled;
  if (!stall_and_fill(bench, host, &stalled, false)) return;
  const uint64_t target = uint64_t(int64_t(stalled.stall) + first_end + offset);
  if (target >= stalled.stall + kFillCycles) release_tx(bench, &stalled);
  run_to(bench, target);
  const uint64_t accepted = abort_now(bench, stalled.a.run->spec.tag);
  release_tx(bench, &stalled);
  host.drain(kCaseTimeout);

  const bool killed = aborted_or_whole(bench, stalled.a.run);
  expect_complete(bench, stalled.b.run);
  const std::string what =
      format("abort of A %lld cycles after its first group's last issue, %llu A beats out, A %s",
             (long long)(int64_t(accepted) - int64_t(stalled.stall) - first_end),
             (unsigned long long)stalled.a.run->data_beats, killed ? "aborted" : "complete");
  progress(bench, what);
  close_case(bench, tally, errors_before, what);
}

// A is aborted by register while the build is full, so that B0 becomes the
// head and claims a W slot. B ends by a wrong tag on a SYM beat of its first
// group, taken skew cycles after the ABORT write is accepted. A 64x16 uplink
// job C then runs at full rate.
void race_kills(Bench& bench, Host& host, int skew, Tally* tally) {
  const int errors_before = bench.errors();
  Stalled stalled;
  if (!stall_and_fill(bench, host, &stalled, true)) return;
  JobRun* b = stalled.b.run;
  std::vector<hmd::Beat> rest(stalled.b.beats.sym[0].begin() + kHeldFrom, stalled.b.beats.sym[0].end());
  for (size_t group = 1; group < stalled.b.beats.sym.size(); ++group) {
    rest.insert(rest.end(), stalled.b.beats.sym[group].begin(), stalled.b.beats.sym[group].end());
  }
  retag(&rest[0], unused_tag(host, {stalled.a.run->spec.tag, b->spec.tag}));

  // Place the write and the wrong beat to the cycle
  const int write_step = std::max(0, -skew);
  const int beat_step = std::max(0, skew);
  OpPtr write;
  uint64_t wrong_taken = 0;
  const uint64_t before = bench.source(kSym).taken();
  for (int step = 0; step < 200 && !bench.stopped(); ++step) {
    if (step == write_step) write = bench.axil().write(hmd::kRegAbort, uint32_t(stalled.a.run->spec.tag));
    if (step == beat_step) bench.source(kSym).push(rest[0]);
    const uint64_t now = bench.cycle();
    bench.step();
    if (wrong_taken == 0 && bench.source(kSym).taken() != before) wrong_taken = now;
    if (step >= std::max(write_step, beat_step) && wrong_taken != 0 && write && write->accepted) break;
  }
  if (!write || !write->accepted || wrong_taken == 0) {
    bench.error(format("skew %+d: the ABORT write or the wrong SYM beat was not taken", skew));
    return;
  }
  const int placed = int(int64_t(wrong_taken) - int64_t(write->accept_cycle));

  // B's later beats go into its discard window
  bench.source(kSym).push(std::vector<hmd::Beat>(rest.begin() + 1, rest.end()));
  release_tx(bench, &stalled);
  host.drain(kCaseTimeout);
  aborted_or_whole(bench, stalled.a.run);
  expect_status(bench, b, hmd::kStTag);

  // C at full rate on the W slots left behind
  bench.monitors().restart();
  Planned c = plan_job(bench, host, wide_spec(bench.rng(), 4));
  if (c.run == nullptr) return;
  host.send(c.beats);
  host.drain(kCaseTimeout);
  expect_complete(bench, c.run);
  const double rate = bench.monitors().cycles_per_element();
  const std::string what = format("wrong SYM beat of B taken %+d cycles after the ABORT of A, %llu B beats out, "
                                  "B status %d, C at %.3f cycles per element",
                                  placed, (unsigned long long)b->data_beats, b->status, rate);
  progress(bench, what);
  if (rate > kFullRate) {
    bench.error(format("skew %+d: C ran at %.3f cycles per element, above %.2f", placed, rate, kFullRate));
  }
  close_case(bench, tally, errors_before, what);
}

// Two uplink 8x8 jobs of six groups with early estimates. The LLR port is
// held low for 1, 2, ... 40 cycles, each pause followed by ready_run cycles
// high, so that a W slot frees at a sweep of points in the newer group's
// factorization.
void pause_llr(Bench& bench, Host& host, int ready_run, Tally* tally) {
  const int errors_before = bench.errors();
  Rng& rng = bench.rng();
  Planned first = plan_job(bench, host, small_spec(rng, false, 6));
  Planned second = plan_job(bench, host, small_spec(rng, false, 6));
  if (first.run == nullptr || second.run == nullptr) return;
  host.send(first.beats);
  host.send(second.beats);

  int pause = 1;
  int pauses = 0;
  uint64_t stalled_cycles = 0;
  while (!host.all_done() && !bench.stopped()) {
    bench.sink(kLlr).set_ready(0.0);
    bench.run(uint64_t(pause));
    stalled_cycles += uint64_t(pause);
    bench.sink(kLlr).set_ready(1.0);
    bench.run(uint64_t(ready_run));
    pause = pause % kLongestPause + 1;
    pauses++;
    host.service();
  }
  bench.sink(kLlr).set_ready(1.0);
  host.drain(kCaseTimeout);
  expect_complete(bench, first.run);
  expect_complete(bench, second.run);
  const std::string what = format("%d LLR pauses of 1 to %d cycles, %d cycles ready between, %llu cycles held",
                                  pauses, kLongestPause, ready_run, (unsigned long long)stalled_cycles);
  progress(bench, what);
  close_case(bench, tally, errors_before, what);
}

// Scenarios picked by +sequence=, such as "2,3", every one when empty
bool picked(const Bench& bench, int scenario) {
  const std::string& list = bench.options().sequence;
  if (list.empty()) return true;
  size_t start = 0;
  while (start <= list.size()) {
    const size_t end = std::min(list.find(',', start), list.size());
    if (std::atoi(list.substr(start, end - start).c_str()) == scenario) return true;
    start = end + 1;
  }
  return false;
}

}  // namespace

std::string test_overlap(Bench& bench, Host& host) {
  monitor_origin = bench.cycle();
  host.read(hmd::kRegId);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  quiet_ports(bench);
  Tally tallies[4];
  progress(bench, format("watchdog at %llu cycles without output", (unsigned long long)bench.options().watchdog));
  if (bench.options().watchdog == 0 || bench.options().watchdog > kWatchdog) {
    bench.error(format("the watchdog must be on at %llu cycles or fewer", (unsigned long long)kWatchdog));
  }

  // Abort of an 8x8 job behind a 64x16 job
  progress(bench, "abort of B behind a 64x16 job, swept over A's build and apply");
  int index = 0;
  for (const Span& span : kWideSpans) {
    if (!picked(bench, 1)) break;
    for (int offset = span.first; offset <= span.last && !bench.stopped(); offset += span.step) {
      abort_behind_wide(bench, host, offset, index++, &tallies[0]);
    }
  }

  // Abort of A against a port error of B
  progress(bench, "abort of A against a wrong SYM tag of B around B's claim");
  for (int skew = kRaceFirst; skew <= kRaceLast && picked(bench, 3) && !bench.stopped(); ++skew) {
    race_kills(bench, host, skew, &tallies[2]);
  }

  // Output stalls across the overlap
  progress(bench, "LLR pauses across two 8x8 jobs of six groups");
  for (int ready_run : kReadyRuns) {
    if (bench.stopped() || !picked(bench, 4)) break;
    pause_llr(bench, host, ready_run, &tallies[3]);
  }

  // Abort of a downlink job across its last group's back stage. It runs last,
  // so that a bound checker that stops the run leaves the others reported.
  progress(bench, "abort of downlink A across its last group's claim and back stage");
  const int64_t first_end = picked(bench, 2) ? calibrate_claim(bench, host) : -1;
  if (picked(bench, 2) && first_end < 0) bench.error("the clean stalled pair failed, so the claim sweep has no origin");
  for (int offset = kClaimFirst; offset <= kClaimLast && first_end >= 0 && !bench.stopped(); ++offset) {
    abort_in_claim(bench, host, first_end, offset, &tallies[1]);
  }

  const char* names[] = {"abort behind 64x16", "abort in claim", "kill race", "LLR pauses"};
  for (int scenario = 0; scenario < 4; ++scenario) {
    std::printf("[%s] %-20s %3d cases, %d failed\n", bench.options().test.c_str(), names[scenario],
                tallies[scenario].cases, tallies[scenario].failed);
  }
  return format("%d, %d, %d and %d cases of the four scenarios, %d records checked", tallies[0].cases,
                tallies[1].cases, tallies[2].cases, tallies[3].cases, host.records_checked());
}

}  // namespace tb
