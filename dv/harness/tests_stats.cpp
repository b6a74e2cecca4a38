// Completion statistics scenarios

#include <algorithm>
#include <cstdio>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 400000;
constexpr uint32_t kFieldMax = 0xFFFF;

// One antenna block and few layers keep every group short
JobSpec stats_spec(Host& host, int groups) {
  JobSpec spec;
  spec.tag = host.free_tag();
  spec.layers = std::min(4, kNumLayers);
  spec.groups = groups;
  spec.mask = 0xFFFF;
  spec.mod = 0x55555555;
  spec.reg = reg_for(20.0);
  spec.llr_scale = 256;
  for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, 16384);
  return spec;
}

uint32_t stray_of(const JobRun* job) { return job->record_errors >> 16; }
uint32_t port_errors_of(const JobRun* job) { return job->record_errors & 0xFFFF; }

void expect_record(Bench& bench, const JobRun* job, const char* what, uint32_t got, uint32_t want) {
  if (job == nullptr) return;
  if (!job->record) {
    bench.error(format("%s: no completion record read for %s", what, job->spec.describe().c_str()));
    return;
  }
  if (got != want) bench.error(format("%s: record of tag %d reads %u, expected %u", what, job->spec.tag, got, want));
}

// A job ends with TAG on its first estimate beat, so that its windows open on
// CE and RX. The next job, already admitted, counts the foreign beat itself as
// a stray beat on CE, takes its estimates and waits on RX while the ended
// job's leftover samples are dropped.
void stray_run(Bench& bench, Host& host, int leftovers) {
  progress(bench, format("%d leftover samples dropped while the next job waits on RX", leftovers));
  JobSpec ended_spec = stats_spec(host, 1);
  JobSpec waiting_spec = stats_spec(host, 1);
  std::vector<GroupData> ended_data = host.make_groups(ended_spec, ChannelSettings());
  std::vector<GroupData> waiting_data = host.make_groups(waiting_spec, ChannelSettings());
  JobRun* ended = host.submit(ended_spec);
  JobRun* waiting = host.submit(waiting_spec);
  if (ended == nullptr || waiting == nullptr) {
    bench.error("push refused with reason " + std::to_string(host.last_reason()));
    return;
  }
  JobBeats ended_beats = host.make_beats(*ended, ended_data);
  JobBeats waiting_beats = host.make_beats(*waiting, waiting_data);

  // Wait until both jobs have left the queue
  const uint64_t start = bench.cycle();
  while ((host.read(hmd::kRegQueueLevel) & 0xF) != 0 && !bench.stopped()) {
    if (bench.cycle() - start > 2000) {
      bench.error("the two jobs never left the queue");
      return;
    }
  }

  // End the first job with a foreign tag and wait for its end-of-job beat
  hmd::Beat foreign = ended_beats.ce[0][0];
  retag(&foreign, unused_tag(host, {ended_spec.tag, waiting_spec.tag}));
  bench.source(kCe).push({foreign});
  bench.wait_until([&] { return ended->eoj; }, kJobTimeout, "the ended job's end-of-job beat");

  // Let the next job take its estimates
  bench.source(kCe).push(waiting_beats.ce[0]);
  bench.wait_until([&] { return bench.sources_empty(); }, kJobTimeout, "the next job's estimates");
  bench.run(32);

  // Offer the leftover samples, then the next job's own
  std::vector<hmd::Beat> stray;
  const std::vector<hmd::Beat>& samples = ended_beats.rx[0];
  for (int i = 0; i < leftovers; ++i) stray.push_back(samples[size_t(i) % samples.size()]);
  bench.source(kRx).push(stray);
  bench.wait_until([&] { return bench.sources_empty(); }, uint64_t(leftovers) * 4 + 1000, "the leftover samples");
  bench.source(kRx).push(waiting_beats.rx[0]);
  host.drain(kJobTimeout);

  expect_status(bench, ended, hmd::kStTag);
  expect_complete(bench, waiting);
  expect_record(bench, ended, "port errors of the ended job", port_errors_of(ended), 1);
  expect_record(bench, ended, "stray beats of the ended job", stray_of(ended), 0);
  expect_record(bench, ended, "groups of the ended job", ended->record_groups, 0);
  expect_record(bench, waiting, "port errors of the waiting job", port_errors_of(waiting), 0);
  expect_record(bench, waiting, "stray beats of the waiting job", stray_of(waiting),
                std::min<uint32_t>(uint32_t(leftovers) + 1, kFieldMax));
  expect_record(bench, waiting, "groups of the waiting job", waiting->record_groups >> 16, 1);
  host.close_windows(7);
  bench.run(16);
}

// A job aborted in the queue counts nothing but its cycles
void dead_run(Bench& bench, Host& host) {
  progress(bench, "job aborted while queued");
  host.enable(false);
  JobSpec first_spec = stats_spec(host, 1);
  JobSpec dead_spec = stats_spec(host, 2);
  std::vector<GroupData> first_data = host.make_groups(first_spec, ChannelSettings());
  JobRun* first = host.submit(first_spec);
  JobRun* dead = host.submit(dead_spec);
  if (first == nullptr || dead == nullptr) {
    bench.error("push refused with reason " + std::to_string(host.last_reason()));
    return;
  }
  host.abort(dead_spec.tag);
  host.enable(true);
  host.send(host.make_beats(*first, first_data));
  host.drain(kJobTimeout);
  expect_complete(bench, first);
  expect_status(bench, dead, hmd::kStAbort);
  expect_record(bench, dead, "saturated count of the dead job", dead->record_saturated, 0);
  expect_record(bench, dead, "groups of the dead job", dead->record_groups, 0);
  expect_record(bench, dead, "errors of the dead job", dead->record_errors, 0);
}

// A short group in the second group ends the job after some of its output
void error_run(Bench& bench, Host& host) {
  progress(bench, "job ended by an early TLAST in its second group");
  JobSpec spec = stats_spec(host, 2);
  std::vector<GroupData> data = host.make_groups(spec, ChannelSettings());
  JobRun* job = host.submit(spec);
  if (job == nullptr) {
    bench.error("push refused with reason " + std::to_string(host.last_reason()));
    return;
  }
  JobBeats beats = host.make_beats(*job, data);
  beats.rx[1][60].last = true;
  host.send(beats);
  host.drain(kJobTimeout);
  expect_status(bench, job, hmd::kStShort);
  expect_record(bench, job, "port errors of the SHORT job", port_errors_of(job), 1);
  expect_record(bench, job, "groups of the SHORT job", job->record_groups >> 16, job->groups_out);
  host.close_windows(7);
  bench.run(16);
}

}  // namespace

std::string test_stats(Bench& bench, Host& host) {
  host.read(hmd::kRegId);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  stray_run(bench, host, 37);
  dead_run(bench, host);
  error_run(bench, host);
  stray_run(bench, host, 70000);
  host.drain(kJobTimeout);
  return format("%d records read, stray beats counted exactly and saturated at %u", host.records_checked(),
                kFieldMax);
}

}  // namespace tb
