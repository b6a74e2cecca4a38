// Downlink test scenarios

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <fstream>
#include <map>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kJobTimeout = 4000000;
constexpr double kCyclesPerElementLimit = 5.99;
constexpr uint64_t kLatencyReference = 900;
constexpr uint32_t kPowerSpread = 251;
constexpr double kPowerErrorDb = 0.1;

void start(Bench& bench, Host& host) {
  host.read(hmd::kRegId);
  const uint32_t config = host.read(hmd::kRegConfig);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  progress(bench, format("block enabled, CONFIG 0x%08x", config));
}

// Layer powers with the given spread in dB, the strongest layer between a
// quarter and four times unit power. With two layers or more one layer sits
// at each end of the spread.
void set_powers(Rng& rng, JobSpec* spec, double spread_db) {
  const double high = std::exp(uniform(rng, std::log(4096.0), std::log(65535.0)));
  const double ratio = std::min(std::pow(10.0, spread_db / 10.0), double(kPowerSpread));
  const uint32_t top = uint32_t(std::lround(high));
  const uint32_t bottom = std::max<uint32_t>(1, uint32_t(std::ceil(double(top) / ratio)));
  std::vector<uint32_t> powers(16, 0);
  for (int layer = 0; layer < 16; ++layer) {
    if (layer < spec->layers) {
      const double draw = std::exp(uniform(rng, std::log(double(bottom)), std::log(double(top))));
      powers[layer] = std::max<uint32_t>(1, uint32_t(std::lround(draw)));
    } else {
      // Unused layers carry any value, zero included
      powers[layer] = chance(rng, 0.3) ? 0 : uint32_t(uniform_int(rng, 0, 65535));
    }
  }
  if (spec->layers >= 2) {
    const int first = uniform_int(rng, 0, spec->layers - 1);
    int second = uniform_int(rng, 0, spec->layers - 2);
    second += second >= first ? 1 : 0;
    powers[first] = top;
    powers[second] = bottom;
  }
  for (int layer = 0; layer < 16; ++layer) spec->set_power(layer, powers[layer]);
}

// Exactly the largest spread allowed, 251 to 1
void set_widest_powers(Rng& rng, JobSpec* spec) {
  const uint32_t bottom = uint32_t(uniform_int(rng, 16, 65535 / kPowerSpread));
  for (int layer = 0; layer < 16; ++layer) {
    spec->set_power(layer, uint32_t(uniform_int(rng, int(bottom), int(bottom * kPowerSpread))));
  }
  spec->set_power(0, bottom * kPowerSpread);
  spec->set_power(std::max(0, spec->layers - 1), bottom);
  if (spec->layers == 1) spec->set_power(0, bottom);
}

// Descriptor fields that the downlink ignores, filled at random within range
void fill_ignored(Rng& rng, JobSpec* spec) {
  spec->mod = uint32_t(rng());
  spec->symbols_out = chance(rng, 0.5);
  spec->llr_scale = uint32_t(uniform_int(rng, 1, 65535));
  spec->jacobi_weight = uint32_t(uniform_int(rng, 0, 65535));
}

// The antenna count and group size cycle with the job index, so that a short
// run still meets each of them
JobSpec dl_spec(Rng& rng, int groups, int index) {
  static const int kAntennas[] = {64, 8, 48, 16, 32, 24, 56, 12};
  JobSpec spec;
  spec.downlink = true;
  spec.groups = groups;
  const int antennas = chance(rng, 0.25) ? uniform_int(rng, 8, kNumAnt) : std::min(kAntennas[index % 8], kNumAnt);
  spec.mask = random_mask(rng, antennas);
  const int most = std::min(kNumLayers, antennas);
  spec.layers = chance(rng, 0.3) ? most : uniform_int(rng, 1, most);
  spec.gsize = index % 3;
  const double pick = uniform(rng, 0.0, 1.0);
  spec.reg = pick < 0.15 ? 0 : pick < 0.25 ? uint32_t(rng() & 0x3FFFFFF) : reg_for(uniform(rng, 0.0, 30.0));
  if (index % 4 == 1) {
    set_widest_powers(rng, &spec);
  } else {
    set_powers(rng, &spec, index % 4 == 3 ? 0.0 : uniform(rng, 0.0, 24.0));
  }
  fill_ignored(rng, &spec);
  return spec;
}

JobSpec ul_spec(Rng& rng, int groups, int index) {
  static const int kAntennas[] = {64, 16, 48, 8, 32};
  JobSpec spec;
  spec.groups = groups;
  const int antennas = std::min(kAntennas[index % 5], kNumAnt);
  spec.mask = random_mask(rng, antennas);
  spec.layers = uniform_int(rng, 1, std::min(kNumLayers, antennas));
  spec.gsize = uniform_int(rng, 0, 2);
  spec.mod = uint32_t(rng());
  spec.symbols_out = chance(rng, 0.25);
  spec.llr_scale = uint32_t(std::lround(std::exp(uniform(rng, std::log(16.0), std::log(65535.0)))));
  spec.reg = chance(rng, 0.1) ? 0 : reg_for(uniform(rng, 5.0, 35.0));
  for (uint32_t& word : spec.power) word = uint32_t(rng());
  return spec;
}

JobSpec fixed_spec(bool downlink, int antennas, int layers, int gsize, int groups, Rng& rng) {
  JobSpec spec;
  spec.downlink = downlink;
  spec.groups = groups;
  spec.mask = random_mask(rng, std::min(antennas, kNumAnt));
  spec.layers = std::min(layers, std::min(kNumLayers, antennas));
  spec.gsize = gsize;
  spec.reg = reg_for(20.0);
  spec.mod = 0xFFFFFFFF;
  spec.llr_scale = 2048;
  for (int layer = 0; layer < 16; ++layer) spec.set_power(layer, 16384);
  return spec;
}

// Run one job with fresh groups
JobRun* run_spec(Host& host, JobSpec spec, double snr_db = 20.0, double symbol_gain = 1.0) {
  spec.tag = host.free_tag();
  ChannelSettings channel;
  channel.snr_db = snr_db;
  channel.symbol_gain = symbol_gain;
  return host.run_job(spec, host.make_groups(spec, channel));
}

void randomize_ports(Bench& bench) {
  Rng& rng = bench.rng();
  bench.sink(kTx).set_ready(uniform(rng, 0.3, 1.0));
  bench.sink(kLlr).set_ready(uniform(rng, 0.3, 1.0));
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(uniform(rng, 0.0, 0.3));
}

// Refusals that belong to the downlink
void dl_refusals(Bench& bench, Host& host) {
  progress(bench, "downlink push checks");
  struct Case {
    const char* name;
    int reason;
    void (*edit)(JobSpec&);
  };
  const Case kCases[] = {
      {"spread of exactly 251 to 1", hmd::kRsnNone,
       [](JobSpec& s) { s.set_power(0, 251 * 200); s.set_power(3, 200); }},
      {"spread of 251 to 1 plus one LSB", hmd::kRsnPower,
       [](JobSpec& s) { s.set_power(0, 251 * 200 + 1); s.set_power(3, 200); }},
      {"spread above 251 on the last layer", hmd::kRsnPower,
       [](JobSpec& s) { s.set_power(0, 65535); s.set_power(3, 261); }},
      {"zero power on a layer at L", hmd::kRsnNone, [](JobSpec& s) { s.set_power(4, 0); s.set_power(15, 0); }},
      {"large spread on layers at or above L", hmd::kRsnNone,
       [](JobSpec& s) { s.set_power(5, 65535); s.set_power(6, 1); }},
      {"zero power on a layer below L", hmd::kRsnRange, [](JobSpec& s) { s.set_power(2, 0); }},
      {"Jacobi mode", hmd::kRsnDlJacobi, [](JobSpec& s) { s.jacobi = true; }},
      {"seven antennas", hmd::kRsnFewAnt, [](JobSpec& s) { s.mask = 0x7F00; }},
      {"GSIZE 3", hmd::kRsnRange, [](JobSpec& s) { s.gsize = 3; }},
      {"LLR scale 0 on a downlink job", hmd::kRsnRange, [](JobSpec& s) { s.llr_scale = 0; }},
  };
  for (const Case& entry : kCases) {
    JobSpec spec = fixed_spec(true, 16, 4, 0, 1, bench.rng());
    spec.tag = host.free_tag();
    entry.edit(spec);
    if (entry.reason == hmd::kRsnNone) {
      JobRun* job = host.run_job(spec, host.make_groups(spec, ChannelSettings()));
      host.drain(kJobTimeout);
      expect_complete(bench, job);
      continue;
    }
    const int reason = host.push(spec);
    if (reason != entry.reason) bench.error(format("%s: reason %d, expected %d", entry.name, reason, entry.reason));
    host.read(hmd::kRegError);
    host.write(hmd::kRegError, 0x100);
    host.write(hmd::kRegIrqStatus, hmd::kIrqRefused);
  }
}

// Random downlink jobs
int dl_random(Bench& bench, Host& host, int total, std::map<std::string, int>* coverage) {
  Rng& rng = bench.rng();
  int groups_sent = 0;
  int index = 0;
  std::vector<JobRun*> runs;
  while (groups_sent < total && !bench.stopped()) {
    host.wait_room(4, kJobTimeout);
    bench.wait_until([&] { return bench.source(kSym).pending() < 2000; }, kJobTimeout, "room for the next job");
    JobSpec spec = dl_spec(rng, std::min(total - groups_sent, uniform_int(rng, 1, 4)), index++);
    randomize_ports(bench);
    const double gain = chance(rng, 0.1) ? 2.5 : 1.0;
    JobRun* job = run_spec(host, spec, 20.0, gain);
    if (job == nullptr) break;
    runs.push_back(job);
    groups_sent += spec.groups;
    progress(bench, format("downlink job %d: %s, %d of %d groups", index, job->spec.describe().c_str(), groups_sent,
                           total));
    (*coverage)[format("DL %2d antennas", spec.antennas())] += spec.groups;
    (*coverage)[format("DL %2d layers", spec.layers)] += spec.groups;
    (*coverage)[format("DL S=%d", spec.subcarriers())] += spec.groups;
    (*coverage)[spec.reg == 0 ? "DL alpha zero" : "DL alpha nonzero"] += spec.groups;
    if (index % 4 == 1) (*coverage)["DL 24 dB spread"] += spec.groups;
    if (gain > 1.0) (*coverage)["DL loud symbols"] += spec.groups;
    if (chance(rng, 0.3)) host.read(hmd::kRegStatus);
  }
  host.drain(kJobTimeout);
  uint64_t clamped = 0;
  for (JobRun* job : runs) {
    expect_complete(bench, job);
    clamped += job->tx_clamped;
  }
  std::printf("[%s] %zu random downlink jobs, %llu TX sample parts at full scale\n", bench.options().test.c_str(),
              runs.size(), (unsigned long long)clamped);
  return groups_sent;
}

// Uplink and downlink jobs in one random sequence
int mixed_random(Bench& bench, Host& host, int total, std::map<std::string, int>* coverage) {
  Rng& rng = bench.rng();
  int groups_sent = 0;
  int index = 0;
  std::vector<JobRun*> runs;
  while (groups_sent < total && !bench.stopped()) {
    host.wait_room(4, kJobTimeout);
    bench.wait_until([&] { return bench.source(kSym).pending() + bench.source(kRx).pending() < 3000; }, kJobTimeout,
                     "room for the next job");
    const bool downlink = chance(rng, 0.5);
    const int groups = std::min(total - groups_sent, uniform_int(rng, 1, 3));
    JobSpec spec = downlink ? dl_spec(rng, groups, index) : ul_spec(rng, groups, index);
    index++;
    randomize_ports(bench);
    JobRun* job = run_spec(host, spec, uniform(rng, 5.0, 30.0));
    if (job == nullptr) break;
    runs.push_back(job);
    groups_sent += spec.groups;
    (*coverage)[downlink ? "mixed, DL groups" : "mixed, UL groups"] += spec.groups;
    progress(bench, format("mixed job %d: %s, %d of %d groups", index, job->spec.describe().c_str(), groups_sent,
                           total));
  }
  host.drain(kJobTimeout);
  for (JobRun* job : runs) expect_complete(bench, job);
  return groups_sent;
}

// Alternating single-group jobs, 64 and 8 antennas, in opposite directions
struct Handover {
  std::string from;
  std::string to;
  int64_t gap = 0;
};

std::vector<Handover> alternate(Bench& bench, Host& host, int pairs, bool uplink_wide) {
  std::vector<JobRun*> runs;
  for (int i = 0; i < 2 * pairs && !bench.stopped(); ++i) {
    const bool wide = i % 2 == 0;
    const bool downlink = wide != uplink_wide;
    JobSpec spec = fixed_spec(downlink, wide ? 64 : 8, wide ? 16 : 8, 0, 1, bench.rng());
    if (!wide) spec.mask = uint64_t(0xFF) << (8 * uniform_int(bench.rng(), 0, kNumAnt / 8 - 1));
    if (downlink && wide) set_widest_powers(bench.rng(), &spec);
    host.wait_room(4, kJobTimeout);
    runs.push_back(run_spec(host, spec));
  }
  host.drain(kJobTimeout);
  std::vector<Handover> list;
  for (size_t i = 0; i < runs.size(); ++i) {
    expect_complete(bench, runs[i]);
    if (i == 0 || runs[i] == nullptr || runs[i - 1] == nullptr) continue;
    list.push_back(Handover{runs[i - 1]->spec.describe(), runs[i]->spec.describe(),
                            int64_t(runs[i]->first_out_cycle) - int64_t(runs[i - 1]->last_out_cycle) - 1});
  }
  return list;
}

void print_handovers(const char* title, const std::vector<Handover>& list) {
  std::printf("%s\n", title);
  std::printf("  %-44s %-44s %8s\n", "outgoing job", "incoming job", "gap");
  for (const Handover& entry : list) {
    std::printf("  %-44s %-44s %8lld\n", entry.from.c_str(), entry.to.c_str(), (long long)entry.gap);
  }
}

// Abort of a downlink job timed against the weight build of its next group
void dl_abort_build(Bench& bench, Host& host) {
  const int kDelays[] = {0, 100, 200, 300, 450, 600, 800};
  for (int delay : kDelays) {
    progress(bench, format("downlink abort %d cycles after the second group's estimates", delay));
    JobSpec spec = fixed_spec(true, 64, 16, 0, 3, bench.rng());
    set_powers(bench.rng(), &spec, 12.0);
    spec.tag = host.free_tag();
    std::vector<GroupData> data = host.make_groups(spec, ChannelSettings());
    JobRun* job = host.submit(spec);
    if (job == nullptr) {
      bench.error("push of " + spec.describe() + " refused with reason " + std::to_string(host.last_reason()));
      return;
    }
    host.send(host.make_beats(*job, data));
    bench.wait_until([&] { return job->ce_groups >= 2; }, kJobTimeout, "the second group's estimates");
    bench.run(uint64_t(delay));
    const uint64_t before = job->data_beats;
    host.abort(job->spec.tag);
    host.drain(kJobTimeout);
    expect_status(bench, job, hmd::kStAbort);
    std::printf("[%s]   %llu TX beats before the abort, %llu in all\n", bench.options().test.c_str(),
                (unsigned long long)before, (unsigned long long)job->data_beats);

    // The next job must come out whole and bit-exact
    JobRun* clean = run_spec(host, dl_spec(bench.rng(), 2, delay / 100));
    host.drain(kJobTimeout);
    expect_complete(bench, clean);
  }
}

// A refused push fails the case, and the jobs that were pushed run plainly
bool pushed_both(Bench& bench, Host& host, std::initializer_list<std::pair<JobRun*, std::vector<GroupData>*>> jobs) {
  bool all = true;
  for (const auto& entry : jobs) all = all && entry.first != nullptr;
  if (all) return true;
  bench.error("push refused with reason " + std::to_string(host.last_reason()));
  for (const auto& entry : jobs) {
    if (entry.first != nullptr) host.send(host.make_beats(*entry.first, *entry.second));
  }
  host.drain(kJobTimeout);
  return false;
}

// A wrong tag on one data port while a job of the other direction streams
// on the other
void cross_tag_errors(Bench& bench, Host& host) {
  for (int order = 0; order < 4; ++order) {
    const bool downlink_first = order & 1;
    const bool error_on_sym = order & 2;
    progress(bench, format("wrong tag on %s while a %s job streams, %s job queued first",
                           error_on_sym ? "SYM" : "RX", error_on_sym ? "uplink" : "downlink",
                           downlink_first ? "downlink" : "uplink"));
    JobSpec up = fixed_spec(false, 32, 4, 0, 2, bench.rng());
    JobSpec down = fixed_spec(true, 32, 4, 0, 2, bench.rng());
    up.tag = host.free_tag();
    down.tag = host.free_tag();
    std::vector<GroupData> up_data = host.make_groups(up, ChannelSettings());
    std::vector<GroupData> down_data = host.make_groups(down, ChannelSettings());
    JobRun* first = host.submit(downlink_first ? down : up);
    JobRun* second = host.submit(downlink_first ? up : down);
    JobRun* up_job = downlink_first ? second : first;
    JobRun* down_job = downlink_first ? first : second;
    if (!pushed_both(bench, host, {{up_job, &up_data}, {down_job, &down_data}})) return;
    JobBeats up_beats = host.make_beats(*up_job, up_data);
    JobBeats down_beats = host.make_beats(*down_job, down_data);
    const int stranger = unused_tag(host, {up.tag, down.tag});
    if (error_on_sym) {
      retag(&down_beats.sym[1][70], stranger);
    } else {
      retag(&up_beats.rx[1][150], stranger);
    }
    host.send(downlink_first ? down_beats : up_beats);
    host.send(downlink_first ? up_beats : down_beats);
    host.drain(kJobTimeout);
    expect_status(bench, error_on_sym ? down_job : up_job, hmd::kStTag);
    expect_complete(bench, error_on_sym ? up_job : down_job);
    host.read(hmd::kRegWinStatus);
  }

  // The uplink job's samples go wrong only after the CE port has moved on to
  // the downlink job, which must still take its symbols
  for (bool error_on_sym : {false, true}) {
    progress(bench, format("wrong tag on %s after the CE port has moved to the %s job", error_on_sym ? "SYM" : "RX",
                           error_on_sym ? "uplink" : "downlink"));
    JobSpec early = fixed_spec(error_on_sym, 16, 4, 1, 1, bench.rng());
    JobSpec later = fixed_spec(!error_on_sym, 64, 8, 0, 2, bench.rng());
    early.tag = host.free_tag();
    later.tag = host.free_tag();
    std::vector<GroupData> early_data = host.make_groups(early, ChannelSettings());
    std::vector<GroupData> later_data = host.make_groups(later, ChannelSettings());
    JobRun* early_job = host.submit(early);
    JobRun* later_job = host.submit(later);
    if (!pushed_both(bench, host, {{early_job, &early_data}, {later_job, &later_data}})) return;
    JobBeats early_beats = host.make_beats(*early_job, early_data);
    JobBeats later_beats = host.make_beats(*later_job, later_data);
    std::vector<hmd::Beat>& stream = error_on_sym ? early_beats.sym[0] : early_beats.rx[0];
    retag(&stream[stream.size() / 3], unused_tag(host, {early.tag, later.tag}));

    // Estimates of both jobs and the later job's data first
    for (const auto& group : early_beats.ce) bench.source(kCe).push(group);
    host.send(later_beats);
    bench.wait_until([&] { return early_job->ce_groups >= 1; }, kJobTimeout, "the early job's estimates");
    bench.run(300);
    const int port = error_on_sym ? kSym : kRx;
    bench.source(port).push(stream);
    host.drain(kJobTimeout);
    expect_status(bench, early_job, hmd::kStTag);
    expect_complete(bench, later_job);
  }
}

// A zero channel row with zero regularization clamps its pivot
void dl_near_singular(Bench& bench, Host& host) {
  progress(bench, "downlink group with a zero channel row and zero regularization");
  JobSpec spec = fixed_spec(true, 32, 4, 0, 2, bench.rng());
  spec.tag = host.free_tag();
  spec.reg = 0;
  ChannelSettings channel;
  channel.zero_layer = 1;
  JobRun* job = host.run_job(spec, host.make_groups(spec, channel));
  host.drain(kJobTimeout);
  expect_complete(bench, job);
  if (job != nullptr && job->ns_groups != uint32_t(spec.groups)) {
    bench.error(format("%s: %u of %d groups flagged near-singular", spec.describe().c_str(), job->ns_groups,
                       spec.groups));
  }
}

// Each layer's delivered power, from a least-squares fit of the TX samples to
// the layer symbols over the group's elements (tx = P s, solved through the
// normal equations)
std::vector<double> delivered_powers(const JobSpec& spec, const GroupData& data, const std::vector<hmd::Beat>& beats) {
  using Complex = std::complex<double>;
  const int layers = spec.layers;
  const std::vector<int> blocks = spec.blocks();
  const int elements = spec.elements();
  std::vector<std::vector<Complex>> gram(layers, std::vector<Complex>(layers));
  std::vector<std::vector<Complex>> right(layers, std::vector<Complex>(kNumAnt));
  for (int element = 0; element < elements; ++element) {
    std::vector<Complex> symbol(layers);
    for (int layer = 0; layer < layers; ++layer) {
      symbol[layer] = Complex(double(data.sym[element][layer].re), double(data.sym[element][layer].im)) / 4096.0;
    }
    for (int i = 0; i < layers; ++i) {
      for (int j = 0; j < layers; ++j) gram[i][j] += std::conj(symbol[i]) * symbol[j];
    }
    for (size_t b = 0; b < blocks.size(); ++b) {
      const hmd::Beat& beat = beats[size_t(element) * blocks.size() + b];
      for (int lane = 0; lane < kLanes; ++lane) {
        const Complex sample(double(int16_t(beat.data[lane] & 0xFFFF)), double(int16_t(beat.data[lane] >> 16)));
        for (int i = 0; i < layers; ++i) right[i][16 * blocks[b] + lane] += std::conj(symbol[i]) * sample / 4096.0;
      }
    }
  }

  // Gaussian elimination with partial pivoting
  for (int col = 0; col < layers; ++col) {
    int best = col;
    for (int row = col + 1; row < layers; ++row) {
      if (std::abs(gram[row][col]) > std::abs(gram[best][col])) best = row;
    }
    std::swap(gram[col], gram[best]);
    std::swap(right[col], right[best]);
    if (std::abs(gram[col][col]) < 1e-12) return {};
    for (int row = 0; row < layers; ++row) {
      if (row == col) continue;
      const Complex factor = gram[row][col] / gram[col][col];
      for (int k = col; k < layers; ++k) gram[row][k] -= factor * gram[col][k];
      for (int ant = 0; ant < kNumAnt; ++ant) right[row][ant] -= factor * right[col][ant];
    }
  }
  std::vector<double> powers(layers, 0.0);
  for (int layer = 0; layer < layers; ++layer) {
    for (int ant = 0; ant < kNumAnt; ++ant) powers[layer] += std::norm(right[layer][ant] / gram[layer][layer]);
  }
  return powers;
}

// Delivered layer powers at the widest spread, held to the programmed powers
// by least squares, without the model
double power_spread_check(Bench& bench, Host& host) {
  const struct {
    int antennas;
    int layers;
  } kShapes[] = {{64, 2}, {64, 2}, {64, 4}, {64, 16}, {32, 8}, {16, 16}};
  double worst = 0.0;
  std::printf("[%s] delivered layer power at a 24 dB spread, least squares over each group's elements\n",
              bench.options().test.c_str());
  std::printf("  %-44s %6s %10s %12s %10s\n", "job", "layer", "power", "delivered", "error dB");
  for (const auto& shape : kShapes) {
    JobSpec spec = fixed_spec(true, shape.antennas, shape.layers, 0, 2, bench.rng());
    set_widest_powers(bench.rng(), &spec);
    spec.reg = reg_for(20.0);
    spec.tag = host.free_tag();
    const std::vector<GroupData> data = host.make_groups(spec, ChannelSettings());
    JobRun* job = host.run_job(spec, data);
    if (job == nullptr) continue;
    job->capture = true;
    host.drain(kJobTimeout);
    expect_complete(bench, job);
    const size_t per_group = size_t(spec.elements()) * size_t(spec.block_count());
    if (job->captured.size() != per_group * size_t(spec.groups)) {
      bench.error(spec.describe() + ": TX beats missing for the power check");
      continue;
    }
    for (int group = 0; group < spec.groups; ++group) {
      const std::vector<hmd::Beat> beats(job->captured.begin() + long(per_group * group),
                                         job->captured.begin() + long(per_group * (group + 1)));
      const std::vector<double> powers = delivered_powers(spec, data[group], beats);
      if (powers.empty()) {
        bench.error(spec.describe() + ": the symbols do not determine every layer");
        continue;
      }
      for (int layer = 0; layer < spec.layers; ++layer) {
        const double programmed = double(spec.power_of(layer)) / 16384.0;
        const double error = 10.0 * std::log10(powers[layer] / programmed);
        worst = std::max(worst, std::fabs(error));
        if (group == 0 && (layer < 2 || layer == spec.layers - 1)) {
          std::printf("  %-44s %6d %10.5f %12.5f %+10.4f\n", spec.describe().c_str(), layer, programmed,
                      powers[layer], error);
        }
        if (std::fabs(error) > kPowerErrorDb) {
          bench.error(format("%s group %d layer %d: delivered power %.5f against %.5f programmed, %+.3f dB",
                             spec.describe().c_str(), group, layer, powers[layer], programmed, error));
        }
      }
    }
    std::vector<hmd::Beat>().swap(job->captured);
  }
  std::printf("[%s] delivered layer power within %.4f dB of the programmed power, limit %.2f dB\n",
              bench.options().test.c_str(), worst, kPowerErrorDb);
  return worst;
}

}  // namespace

// Random downlink jobs and the downlink's corner cases, bit-exact
std::string test_downlink(Bench& bench, Host& host) {
  start(bench, host);
  const int total = bench.options().groups > 0 ? bench.options().groups : 60;
  std::map<std::string, int> coverage;

  dl_refusals(bench, host);
  const int dl_groups = dl_random(bench, host, total, &coverage);
  dl_near_singular(bench, host);
  const double power_error = power_spread_check(bench, host);

  progress(bench, "uplink and downlink jobs in one random sequence");
  const int mixed_groups = mixed_random(bench, host, total / 2, &coverage);

  progress(bench, "alternating single-group jobs of 64 and 8 antennas in opposite directions");
  randomize_ports(bench);
  const std::vector<Handover> wide_up = alternate(bench, host, 4, true);
  const std::vector<Handover> wide_down = alternate(bench, host, 4, false);
  print_handovers("gap from one job's last output beat to the next job's first, random backpressure", wide_up);
  print_handovers("the same with the directions swapped", wide_down);

  dl_abort_build(bench, host);
  cross_tag_errors(bench, host);
  host.drain(kJobTimeout);

  std::printf("[%s] groups by setting\n", bench.options().test.c_str());
  for (const auto& entry : coverage) std::printf("  %-20s %6d\n", entry.first.c_str(), entry.second);
  std::printf("[%s] %d completion records read and checked\n", bench.options().test.c_str(), host.records_checked());
  return format("%d random downlink groups and %d mixed groups bit-exact, %zu jobs in all, layer power within %.4f dB",
                dl_groups, mixed_groups, host.jobs().size(), power_error);
}

// NumPy downlink groups through the block, with the TX samples of every group
// written for dv/scripts/rzf_ref.py
std::string test_dl_accuracy(Bench& bench, Host& host) {
  start(bench, host);
  std::vector<CaseGroup> cases;
  std::string problem;
  if (bench.options().cases.empty()) {
    bench.error("this test needs +cases= from dv/scripts/gen_groups.py --preset downlink");
    return "no groups";
  }
  if (!load_dl_groups(bench.options().cases, &cases, &problem)) {
    bench.error(problem);
    return "no groups";
  }
  const size_t limit = bench.options().groups > 0 ? std::min(cases.size(), size_t(bench.options().groups))
                                                  : cases.size();
  progress(bench, format("%zu of %zu downlink groups from %s", limit, cases.size(), bench.options().cases.c_str()));

  const std::string path = "tx.bin";
  std::ofstream out(path, std::ios::binary);
  const int32_t count = int32_t(limit);
  out.write("HMDTXO1\0", 8);
  out.write(reinterpret_cast<const char*>(&count), sizeof(count));

  // Writes the ended jobs in push order, so that the file follows the groups
  std::vector<JobRun*> runs;
  size_t written = 0;
  auto flush = [&](bool all) {
    while (written < runs.size() && (all || (runs[written] != nullptr && runs[written]->eoj))) {
      JobRun* job = runs[written];
      const int elements = cases[written].spec.elements();
      std::vector<int16_t> samples(size_t(elements) * kNumAnt * 2, 0);
      int32_t header[2] = {elements, 0};
      if (job != nullptr) {
        header[1] = job->ns_groups > 0 ? 1 : 0;
        const std::vector<int> blocks = job->spec.blocks();
        const size_t beats = std::min(job->captured.size(), size_t(elements) * blocks.size());
        for (size_t i = 0; i < beats; ++i) {
          const size_t element = i / blocks.size();
          const int block = blocks[i % blocks.size()];
          for (int lane = 0; lane < kLanes; ++lane) {
            const uint32_t word = job->captured[i].data[lane];
            const size_t at = (element * kNumAnt + size_t(16 * block + lane)) * 2;
            samples[at] = int16_t(word & 0xFFFF);
            samples[at + 1] = int16_t(word >> 16);
          }
        }
        std::vector<hmd::Beat>().swap(job->captured);
      }
      out.write(reinterpret_cast<const char*>(header), sizeof(header));
      out.write(reinterpret_cast<const char*>(samples.data()), std::streamsize(samples.size() * sizeof(int16_t)));
      written++;
    }
  };

  for (size_t index = 0; index < limit && !bench.stopped(); ++index) {
    if (!host.wait_room(4, kJobTimeout)) break;
    flush(false);
    JobSpec spec = cases[index].spec;
    spec.tag = host.free_tag();
    spec.groups = 1;
    JobRun* job = host.submit(spec);
    runs.push_back(job);
    if (job == nullptr) {
      bench.error("push of case " + spec.describe() + " refused with reason " + std::to_string(host.last_reason()));
      continue;
    }
    job->capture = true;
    host.send(host.make_beats(*job, {cases[index].data}));
    if ((index + 1) % std::max<size_t>(1, limit / 20) == 0) {
      progress(bench, format("%zu of %zu groups pushed, last %s", index + 1, limit, spec.describe().c_str()));
    }
  }
  host.drain(kJobTimeout);
  for (JobRun* job : runs) expect_complete(bench, job);
  flush(true);
  out.close();
  if (!out) bench.error("could not write " + path);
  progress(bench, format("wrote the TX samples of %zu groups to %s", written, path.c_str()));
  return format("%zu downlink groups through the block, every TX beat bit-exact against the model", written);
}

// Sustained 64x16 downlink with the TX port ready 95% of cycles
std::string test_dl_throughput(Bench& bench, Host& host) {
  start(bench, host);
  const int groups = bench.options().groups > 0 ? bench.options().groups : 48;
  bench.sink(kTx).set_ready(0.95);
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);
  progress(bench, "TX port ready 95% of cycles at random, no gaps on the input ports");

  JobSpec spec = fixed_spec(true, 64, 16, 0, groups, bench.rng());
  set_powers(bench.rng(), &spec, 24.0);
  JobRun* job = run_spec(host, spec);
  if (job != nullptr) progress(bench, "pushed " + job->spec.describe());
  host.drain(kJobTimeout);
  expect_complete(bench, job);

  const Monitors& monitors = bench.monitors();
  monitors.print_throughput("downlink throughput (make test-top_dl_throughput)");
  monitors.print_latency("downlink latency under load, last estimate beat to first TX beat "
                         "(make test-top_dl_throughput)",
                         true);
  const double cycles = monitors.cycles_per_element();
  const uint64_t loaded = monitors.latency_max();
  if (monitors.elements() == 0 || cycles > kCyclesPerElementLimit) {
    bench.error(format("throughput %.3f cycles per element, limit %.2f", cycles, kCyclesPerElementLimit));
  }
  if (monitors.latencies().size() != size_t(groups)) {
    bench.error(format("latency measured for %zu of %d groups", monitors.latencies().size(), groups));
  }

  // One group on an idle pipeline
  progress(bench, "one group on an idle pipeline");
  bench.monitors().restart();
  bench.sink(kTx).set_ready(1.0);
  JobRun* idle = run_spec(host, fixed_spec(true, 64, 16, 0, 1, bench.rng()));
  host.drain(kJobTimeout);
  expect_complete(bench, idle);
  const uint64_t idle_latency = bench.monitors().latency_max();
  std::printf("downlink latency on an idle pipeline, 64x16 S=12 (make test-top_dl_throughput): %llu cycles\n",
              (unsigned long long)idle_latency);

  // Back-to-back downlink jobs that change the antennas and layers
  progress(bench, "downlink job boundaries");
  bench.monitors().restart();
  const struct {
    int antennas;
    int layers;
  } kMix[] = {{64, 16}, {8, 8}, {64, 16}, {32, 4}, {16, 16}, {64, 2}, {48, 12}, {64, 16}};
  std::vector<JobRun*> runs;
  for (const auto& entry : kMix) {
    JobSpec next = fixed_spec(true, entry.antennas, entry.layers, 0, 1, bench.rng());
    set_powers(bench.rng(), &next, 24.0);
    runs.push_back(run_spec(host, next));
  }
  host.drain(kJobTimeout);
  for (JobRun* run : runs) expect_complete(bench, run);
  bench.monitors().print_boundaries(
      "TX gap at each downlink job boundary in cycles, end-of-job beat included (make test-top_dl_throughput)");

  // Single-group jobs of 64 and 8 antennas, alternating direction
  progress(bench, "alternating single-group jobs in opposite directions, output ports always ready");
  bench.sink(kLlr).set_ready(1.0);
  const std::vector<Handover> wide_up = alternate(bench, host, 4, true);
  const std::vector<Handover> wide_down = alternate(bench, host, 4, false);
  print_handovers("gap from one job's last output beat to the next job's first, uplink 64x16 and downlink 8x8 "
                  "(make test-top_dl_throughput)",
                  wide_up);
  print_handovers("gap from one job's last output beat to the next job's first, downlink 64x16 and uplink 8x8 "
                  "(make test-top_dl_throughput)",
                  wide_down);

  std::printf("downlink latency under load max %llu cycles, idle %llu cycles (uplink limit for reference %llu)\n",
              (unsigned long long)loaded, (unsigned long long)idle_latency, (unsigned long long)kLatencyReference);
  return format("%.3f cycles per element over %d groups (limit %.2f), latency max %llu under load, %llu idle", cycles,
                groups, kCyclesPerElementLimit, (unsigned long long)loaded, (unsigned long long)idle_latency);
}

}  // namespace tb
