// Accuracy through the top level

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tests.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr uint64_t kRunTimeout = 4000000;
constexpr const char* kPortFile = "port.bin";
constexpr int kIterationsMax = 4;

// What the LLR port carried for one group
struct GroupOut {
  std::vector<int16_t> z;       // [element][layer][I, Q]
  std::vector<int8_t> llr;      // [element][layer][bit], 8 bits per layer
  int symbol_elements = 0;
  int llr_elements = 0;
  bool ns = false;
  int ns_beats = 0;
  int data_beats = 0;
};

// Passes the transfers on to the host and keeps the output beats of each
// group, keyed by the tag of its one-group job
class Capture : public Observer {
 public:
  Capture(Bench* bench, Host* host, std::vector<GroupOut>* out) : bench_(bench), host_(host), out_(out) {}

  void expect(int tag, int index, bool symbols) {
    pending_[tag] = Entry{index, symbols, 0, 0};
  }

  void on_input(int port, const hmd::Beat& beat, uint64_t cycle) override { host_->on_input(port, beat, cycle); }

  void on_output(int port, const hmd::Beat& beat, uint64_t cycle) override {
    host_->on_output(port, beat, cycle);
    auto found = pending_.find(int(beat.user & 0xFF));
    if (found == pending_.end()) return;
    Entry& entry = found->second;
    if ((beat.user >> hmd::kUserEojBit) & 1) {
      pending_.erase(found);
      return;
    }
    GroupOut& group = (*out_)[size_t(entry.index)];
    const JobRun* job = host_->live(found->first);
    if (job == nullptr) return;
    const JobSpec& spec = job->spec;
    group.data_beats++;
    if ((beat.user >> hmd::kUserNsBit) & 1) {
      group.ns = true;
      group.ns_beats++;
    }
    const int element = entry.element;
    if (element >= spec.elements()) {
      bench_->error("tag " + std::to_string(spec.tag) + ": more elements than the group holds");
      return;
    }
    if (entry.symbols) {
      for (int layer = 0; layer < spec.layers; ++layer) {
        const size_t cell = size_t(element) * spec.layers + layer;
        group.z[2 * cell] = int16_t(beat.data[layer] & 0xFFFF);
        group.z[2 * cell + 1] = int16_t(beat.data[layer] >> 16);
      }
      entry.element++;
      group.symbol_elements = entry.element;
      return;
    }

    // LLR number n sits in byte n mod 64 of beat n / 64 of the element
    int number = 0;
    for (int layer = 0; layer < spec.layers; ++layer) {
      for (int bit = 0; bit < hmd::bits_per_symbol(spec.mod_of(layer)); ++bit, ++number) {
        if (number / 64 != entry.beat) continue;
        const int byte = number % 64;
        const size_t cell = size_t(element) * spec.layers + layer;
        group.llr[8 * cell + bit] = int8_t((beat.data[byte / 4] >> (8 * (byte % 4))) & 0xFF);
      }
    }
    entry.beat++;
    if (entry.beat == spec.beats_per_element()) {
      entry.beat = 0;
      entry.element++;
      group.llr_elements = entry.element;
    }
  }

  void on_reset() override { host_->on_reset(); }

 private:
  struct Entry {
    int index;
    bool symbols;
    int element;
    int beat;
  };

  Bench* bench_;
  Host* host_;
  std::vector<GroupOut>* out_;
  std::map<int, Entry> pending_;
};

// Runs every group as a one-group job with the given output select, in
// exact mode or, with iterations above zero, in Jacobi mode
void run_pass(Bench& bench, Host& host, Capture& capture, const std::vector<CaseGroup>& cases, bool symbols,
              std::vector<JobRun*>* runs, int iterations = 0, uint32_t weight = 32768, bool kbest = false) {
  size_t index = 0;
  for (const CaseGroup& item : cases) {
    if (!host.wait_room(4, kRunTimeout) || bench.stopped()) break;
    JobSpec spec = item.spec;
    spec.tag = host.free_tag();
    spec.groups = 1;
    spec.symbols_out = symbols;
    if (iterations > 0) {
      spec.jacobi = true;
      spec.iterations = iterations;
      spec.jacobi_weight = weight;
    }
    spec.kbest = kbest;
    JobRun* job = host.submit(spec);
    runs->push_back(job);
    if (job == nullptr) {
      bench.error("push of " + spec.describe() + " refused with reason " + std::to_string(host.last_reason()));
      break;
    }
    if (!symbols && !kbest && item.copy_layer < 0) job->refs[0] = &item.data;
    capture.expect(spec.tag, int(index), symbols);
    host.send(host.make_beats(*job, {item.data}));
    index++;
    if (index % std::max<size_t>(1, cases.size() / 10) == 0) {
      progress(bench, std::to_string(index) + " of " + std::to_string(cases.size()) + " groups pushed with " +
                          (symbols ? "equalized-symbol" : "LLR") + " output" +
                          (iterations > 0 ? format(", Jacobi K = %d", iterations) : std::string()) +
                          (kbest ? ", K-best mode" : ""));
    }
  }
  host.drain(kRunTimeout);
}

bool write_port_file(const std::vector<CaseGroup>& cases, const std::vector<GroupOut>& out) {
  std::ofstream file(kPortFile, std::ios::binary);
  const int32_t count = int32_t(cases.size());
  file.write("HMDMDL1", 8);
  file.write(reinterpret_cast<const char*>(&count), sizeof(count));
  for (size_t i = 0; i < cases.size(); ++i) {
    // The port does not carry the group's exponent, so it is written as zero
    const int32_t header[4] = {cases[i].spec.elements(), cases[i].spec.layers, 0, out[i].ns ? 1 : 0};
    file.write(reinterpret_cast<const char*>(header), sizeof(header));
    file.write(reinterpret_cast<const char*>(out[i].z.data()), std::streamsize(out[i].z.size() * 2));
    file.write(reinterpret_cast<const char*>(out[i].llr.data()), std::streamsize(out[i].llr.size()));
  }
  return bool(file);
}

// NumPy's unbiased MMSE estimates of dv/scripts/mmse_ref.py, [element][layer]
bool load_estimates(const std::string& path, const std::vector<CaseGroup>& cases,
                    std::vector<std::vector<std::complex<double>>>* estimates, std::string* problem) {
  std::ifstream file(path, std::ios::binary);
  char magic[8] = {};
  int32_t count = 0;
  if (!file.read(magic, 8) || std::string(magic, 7) != "HMDREF1" ||
      !file.read(reinterpret_cast<char*>(&count), sizeof(count)) || count != int32_t(cases.size())) {
    *problem = path + ": not a reference file for these groups";
    return false;
  }
  estimates->assign(cases.size(), {});
  for (size_t i = 0; i < cases.size(); ++i) {
    const JobSpec& spec = cases[i].spec;
    int32_t shape[2] = {};
    if (!file.read(reinterpret_cast<char*>(shape), sizeof(shape)) || shape[0] != spec.elements() ||
        shape[1] != spec.layers) {
      *problem = path + ": shape of group " + std::to_string(i) + " differs";
      return false;
    }
    const size_t cells = size_t(shape[0]) * size_t(shape[1]);
    std::vector<double> parts(2 * cells);
    if (!file.read(reinterpret_cast<char*>(parts.data()), std::streamsize(parts.size() * sizeof(double)))) {
      *problem = path + ": truncated";
      return false;
    }

    // Skip the hard decisions and their margins
    file.seekg(std::streamoff(cells * 8 + cells * 8 * sizeof(float)), std::ios::cur);
    auto& group = (*estimates)[i];
    group.resize(cells);
    for (size_t cell = 0; cell < cells; ++cell) group[cell] = {parts[2 * cell], parts[2 * cell + 1]};
  }
  return bool(file);
}

// The model's exact-mode z of one group, [element][layer][I, Q] at F=12
std::vector<int16_t> exact_symbols(const CaseGroup& item) {
  const JobSpec& spec = item.spec;
  hmd::GroupIn in{spec.layers, spec.mask, spec.reg, kNumAnt, item.data.h};
  const hmd::WeightOut weights = hmd::weight_build(in);
  std::vector<hmd::LayerParams> params;
  std::vector<int> mods;
  for (int layer = 0; layer < spec.layers; ++layer) {
    params.push_back(hmd::layer_params(weights.dd[layer], weights.f, spec.reg, spec.llr_scale));
    mods.push_back(spec.mod_of(layer));
  }
  std::vector<int16_t> z(size_t(spec.elements()) * spec.layers * 2);
  for (int element = 0; element < spec.elements(); ++element) {
    const hmd::ReOut out = hmd::apply_re(weights, params, mods, true, item.data.y[element]);
    for (int layer = 0; layer < spec.layers; ++layer) {
      const size_t cell = size_t(element) * spec.layers + layer;
      z[2 * cell] = int16_t(out.z[layer].re);
      z[2 * cell + 1] = int16_t(out.z[layer].im);
    }
  }
  return z;
}

// Squared error and power, summed per SNR
struct ErrorSum {
  double error = 0.0;
  double power = 0.0;

  void add(std::complex<double> got, std::complex<double> want) {
    error += std::norm(got - want);
    power += std::norm(want);
  }
  double db() const { return 10.0 * std::log10(std::max(error, 1e-300) / std::max(power, 1e-300)); }
  std::string text() const { return power > 0.0 ? format("%.2f", db()) : "none"; }
};

// Jacobi weights of +jacobi_weight=W1,W2,..., one or more, F=15
std::vector<uint32_t> weight_option(const std::vector<uint32_t>& fallback) {
  const std::string key = "+jacobi_weight=";
  const std::string arg = Verilated::commandArgsPlusMatch("jacobi_weight=");
  if (arg.size() <= key.size()) return fallback;
  std::vector<uint32_t> weights;
  const char* text = arg.c_str() + key.size();
  while (*text != '\0') {
    char* end = nullptr;
    weights.push_back(uint32_t(std::strtoul(text, &end, 10)));
    if (end == text) return {0};
    text = *end == ',' ? end + 1 : end;
  }
  return weights;
}

}  // namespace

// NumPy groups through hmd_top, once with equalized symbols and once with
// LLRs. The beats taken from the LLR port go to port.bin for
// dv/scripts/mmse_ref.py and dv/scripts/ber.py.
std::string test_accuracy(Bench& bench, Host& host) {
  std::vector<CaseGroup> cases;
  std::string problem;
  if (bench.options().cases.empty()) {
    bench.error("this test needs +cases= from dv/scripts/gen_groups.py");
    return "no groups";
  }
  if (!load_groups(bench.options().cases, &cases, &problem) ||
      (!bench.options().reference.empty() && !load_reference(bench.options().reference, &cases, &problem))) {
    bench.error(problem);
    return "no groups";
  }
  if (cases.empty()) {
    bench.error("the groups file holds no group");
    return "no groups";
  }
  progress(bench, std::to_string(cases.size()) + " groups loaded from " + bench.options().cases);

  std::vector<GroupOut> out(cases.size());
  for (size_t i = 0; i < cases.size(); ++i) {
    const JobSpec& spec = cases[i].spec;
    out[i].z.assign(size_t(spec.elements()) * spec.layers * 2, 0);
    out[i].llr.assign(size_t(spec.elements()) * spec.layers * 8, 0);
  }
  Capture capture(&bench, &host, &out);
  bench.set_observer(&capture);

  host.read(hmd::kRegId);
  host.read(hmd::kRegConfig);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);

  // Equalized symbols, then LLRs of the same groups
  std::vector<JobRun*> symbol_runs;
  std::vector<JobRun*> llr_runs;
  progress(bench, "equalized-symbol output (OUTSEL=1)");
  run_pass(bench, host, capture, cases, true, &symbol_runs);
  progress(bench, "LLR output (OUTSEL=0)");
  run_pass(bench, host, capture, cases, false, &llr_runs);
  bench.set_observer(&host);

  // Every group complete in both passes
  int incomplete = 0;
  for (size_t i = 0; i < cases.size(); ++i) {
    const int elements = cases[i].spec.elements();
    const JobRun* symbol_job = i < symbol_runs.size() ? symbol_runs[i] : nullptr;
    const JobRun* llr_job = i < llr_runs.size() ? llr_runs[i] : nullptr;
    const bool done = symbol_job != nullptr && llr_job != nullptr && symbol_job->eoj && llr_job->eoj &&
                      symbol_job->status == hmd::kStOk && llr_job->status == hmd::kStOk &&
                      out[i].symbol_elements == elements && out[i].llr_elements == elements;
    if (done) continue;
    if (++incomplete <= 4) {
      bench.error("group " + std::to_string(i) + " did not complete in both passes: " +
                  std::to_string(out[i].symbol_elements) + " and " + std::to_string(out[i].llr_elements) + " of " +
                  std::to_string(elements) + " elements");
    }
  }
  if (incomplete > 0) bench.error(std::to_string(incomplete) + " groups incomplete");

  // Near-singular flags, which a well-conditioned set must not raise
  int flagged = 0;
  for (size_t i = 0; i < cases.size(); ++i) {
    if (!out[i].ns) continue;
    flagged++;
    if (flagged <= 4) {
      bench.error("group " + std::to_string(i) + " raised the near-singular flag on " +
                  std::to_string(out[i].ns_beats) + " of " + std::to_string(out[i].data_beats) + " beats");
    }
  }
  std::printf("[%s] near-singular flag (TUSER bit 23) raised in %d of %zu groups, limit 0\n",
              bench.options().test.c_str(), flagged, cases.size());
  std::printf("[%s] %llu LLR signs held to NumPy hard decisions, %llu wrong\n", bench.options().test.c_str(),
              (unsigned long long)host.sign_checked(), (unsigned long long)host.sign_errors());
  if (!bench.options().reference.empty() && host.sign_checked() == 0) {
    bench.error("no LLR sign was checked against NumPy");
  }

  if (!write_port_file(cases, out)) bench.error(std::string("could not write ") + kPortFile);
  progress(bench, std::string("wrote the port's equalized symbols and LLRs to ") + kPortFile);
  char summary[160];
  std::snprintf(summary, sizeof(summary), "%zu groups twice through hmd_top, %d near-singular, %d incomplete",
                cases.size(), flagged, incomplete);
  return summary;
}

// NumPy groups through hmd_top in Jacobi mode with equalized-symbol output,
// once for each iteration count. Every beat is held to the model by the
// scoreboard. The error of z is reported against the model's exact-mode z of
// the same group and against NumPy's unbiased MMSE estimate, with no limit.
std::string test_jacobi_accuracy(Bench& bench, Host& host) {
  std::vector<CaseGroup> cases;
  std::vector<std::vector<std::complex<double>>> estimates;
  std::string problem;
  if (bench.options().cases.empty() || bench.options().reference.empty()) {
    bench.error("this test needs +cases= and +ref= from dv/scripts/gen_groups.py and dv/scripts/mmse_ref.py");
    return "no groups";
  }
  if (!load_groups(bench.options().cases, &cases, &problem) ||
      !load_estimates(bench.options().reference, cases, &estimates, &problem)) {
    bench.error(problem);
    return "no groups";
  }
  if (cases.empty()) {
    bench.error("the groups file holds no group");
    return "no groups";
  }
  const std::vector<uint32_t> weights = weight_option({32768});
  for (uint32_t weight : weights) {
    if (weight < 1 || weight > 32768) {
      bench.error(format("+jacobi_weight= holds %u, outside 1 to 32768", weight));
      return "bad weight";
    }
  }
  const char* name = bench.options().test.c_str();
  progress(bench, format("%zu groups loaded from %s", cases.size(), bench.options().cases.c_str()));

  // Exact-mode z of every group from the model
  std::vector<std::vector<int16_t>> exact(cases.size());
  for (size_t i = 0; i < cases.size(); ++i) exact[i] = exact_symbols(cases[i]);
  progress(bench, "model exact-mode symbols formed");

  host.read(hmd::kRegId);
  const uint32_t config = host.read(hmd::kRegConfig);
  if (!((config >> 26) & 1)) {
    bench.error(format("CONFIG 0x%08x reports no Jacobi mode", config));
  }
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);

  // Exact mode against NumPy, for reference
  std::map<double, ErrorSum> exact_by_snr;
  ErrorSum exact_all;
  for (size_t i = 0; i < cases.size(); ++i) {
    const double snr = cases[i].data.snr_db;
    for (size_t cell = 0; cell < estimates[i].size(); ++cell) {
      const std::complex<double> z(exact[i][2 * cell] / 4096.0, exact[i][2 * cell + 1] / 4096.0);
      exact_by_snr[snr].add(z, estimates[i][cell]);
      exact_all.add(z, estimates[i][cell]);
    }
  }

  struct Row {
    uint32_t weight = 0;
    int iterations = 0;
    ErrorSum against_exact;
    ErrorSum against_numpy;
    std::map<double, ErrorSum> numpy_by_snr;
    double worst_numpy_db = -300.0;
    int worst_group = -1;
    int flagged = 0;
    int incomplete = 0;
  };
  std::vector<Row> rows;
  for (uint32_t weight : weights) {
    for (int iterations = 1; iterations <= kIterationsMax; ++iterations) {
      Row row;
      row.weight = weight;
      row.iterations = iterations;
      rows.push_back(row);
    }
  }

  for (Row& row : rows) {
    if (bench.stopped()) {
      row.incomplete = int(cases.size());
      continue;
    }
    const int iterations = row.iterations;
    const uint32_t weight = row.weight;
    std::vector<GroupOut> out(cases.size());
    for (size_t i = 0; i < cases.size(); ++i) {
      out[i].z.assign(size_t(cases[i].spec.elements()) * cases[i].spec.layers * 2, 0);
      out[i].llr.assign(size_t(cases[i].spec.elements()) * cases[i].spec.layers * 8, 0);
    }
    Capture capture(&bench, &host, &out);
    bench.set_observer(&capture);
    std::vector<JobRun*> runs;
    progress(bench, format("Jacobi mode, K = %d, weight %u/32768, equalized-symbol output", iterations, weight));
    run_pass(bench, host, capture, cases, true, &runs, iterations, weight);
    bench.set_observer(&host);

    for (size_t i = 0; i < cases.size(); ++i) {
      const JobRun* job = i < runs.size() ? runs[i] : nullptr;
      const int elements = cases[i].spec.elements();
      if (job == nullptr || !job->eoj || job->status != hmd::kStOk || out[i].symbol_elements != elements) {
        if (++row.incomplete <= 4) {
          bench.error(format("K = %d, group %zu did not complete: %d of %d elements", iterations, i,
                             out[i].symbol_elements, elements));
        }
        continue;
      }
      row.flagged += out[i].ns ? 1 : 0;
      ErrorSum group_numpy;
      const double snr = cases[i].data.snr_db;
      for (size_t cell = 0; cell < estimates[i].size(); ++cell) {
        const std::complex<double> z(out[i].z[2 * cell], out[i].z[2 * cell + 1]);
        const std::complex<double> reference(exact[i][2 * cell], exact[i][2 * cell + 1]);
        row.against_exact.add(z, reference);
        row.against_numpy.add(z / 4096.0, estimates[i][cell]);
        row.numpy_by_snr[snr].add(z / 4096.0, estimates[i][cell]);
        group_numpy.add(z / 4096.0, estimates[i][cell]);
      }
      if (group_numpy.db() > row.worst_numpy_db) {
        row.worst_numpy_db = group_numpy.db();
        row.worst_group = int(i);
      }
    }
    if (row.incomplete > 0) bench.error(format("K = %d: %d groups incomplete", iterations, row.incomplete));
    progress(bench, format("K = %d: %.2f dB against exact mode, %.2f dB against NumPy MMSE, %d flagged",
                           iterations, row.against_exact.db(), row.against_numpy.db(), row.flagged));
  }

  // Figures
  const std::string target = cases.size() >= 2000 ? "make top-jacobi-accuracy-2000" : "make test-top_jacobi_accuracy";
  std::printf("[%s] Jacobi equalized-symbol error over %zu groups (%s)\n", name, cases.size(), target.c_str());
  std::printf("  %8s %4s %18s %18s %18s %9s %11s\n", "weight", "K", "vs exact mode dB", "vs NumPy MMSE dB",
              "worst group dB", "flagged", "incomplete");
  for (const Row& row : rows) {
    const std::string worst = row.worst_group < 0 ? "none" : format("%.2f (%d)", row.worst_numpy_db, row.worst_group);
    std::printf("  %8u %4d %18s %18s %18s %9d %11d\n", row.weight, row.iterations, row.against_exact.text().c_str(),
                row.against_numpy.text().c_str(), worst.c_str(), row.flagged, row.incomplete);
  }
  std::printf("  %8s %4s %18s %18.2f\n", "exact", "", "", exact_all.db());
  std::printf("[%s] error against NumPy MMSE by SNR, dB\n", name);
  std::printf("  %8s %10s", "SNR dB", "exact");
  for (const Row& row : rows) std::printf("  %12s", format("%u K=%d", row.weight, row.iterations).c_str());
  std::printf("\n");
  for (const auto& entry : exact_by_snr) {
    std::printf("  %8.1f %10.2f", entry.first, entry.second.db());
    for (const Row& row : rows) {
      const auto found = row.numpy_by_snr.find(entry.first);
      std::printf("  %12s", found == row.numpy_by_snr.end() ? "none" : found->second.text().c_str());
    }
    std::printf("\n");
  }
  std::fflush(stdout);

  std::string summary = format("%zu groups through hmd_top in Jacobi mode, K = 4:", cases.size());
  for (const Row& row : rows) {
    if (row.iterations != kIterationsMax) continue;
    summary += format(" w %u %s dB against NumPy MMSE,", row.weight, row.against_numpy.text().c_str());
  }
  int flagged = 0;
  for (const Row& row : rows) flagged = std::max(flagged, row.flagged);
  return summary + format(" %d flagged", flagged);
}

// Jacobi throughput at 64x16 on long streams and latency on an idle pipeline,
// for K = 1 to 4
std::string test_jacobi_throughput(Bench& bench, Host& host) {
  constexpr uint64_t kTimeout = 8000000;
  constexpr uint64_t kLatencyLimit = 900;
  const char* name = bench.options().test.c_str();
  const int groups = bench.options().groups > 0 ? bench.options().groups : 24;
  const uint32_t weight = weight_option({26214}).front();
  const uint64_t all_antennas = ~uint64_t(0) >> (64 - kNumAnt);
  const int layers = std::min(16, kNumLayers);
  const int blocks = kNumAnt / 16;

  host.read(hmd::kRegId);
  host.read(hmd::kRegConfig);
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);
  for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(0.0);

  auto spec_of = [&](int iterations, int count) {
    JobSpec spec;
    spec.tag = host.free_tag();
    spec.jacobi = true;
    spec.iterations = iterations;
    spec.jacobi_weight = weight;
    spec.layers = layers;
    spec.groups = count;
    spec.mask = all_antennas;
    spec.mod = 0xFFFFFFFFu;
    spec.reg = reg_for(20.0);
    spec.llr_scale = 2048;
    return spec;
  };
  auto run = [&](const JobSpec& spec, const SendPlan& plan) {
    ChannelSettings channel;
    channel.snr_db = 20.0;
    JobRun* job = host.run_job(spec, host.make_groups(spec, channel), plan);
    if (job == nullptr) bench.error("push of " + spec.describe() + " refused with reason " +
                                    std::to_string(host.last_reason()));
    host.drain(kTimeout);
    expect_complete(bench, job);
  };

  struct Row {
    double cycles = 0.0;
    double aim = 0.0;
    uint64_t elements = 0;
    uint64_t loaded_latency = 0;
    uint64_t idle_latency = 0;
  };
  std::vector<Row> rows(kIterationsMax);
  for (int iterations = 1; iterations <= kIterationsMax; ++iterations) {
    rows[size_t(iterations - 1)].aim = double(std::max(blocks + 1 + iterations, (layers + 3) / 4));
  }
  for (int iterations = 1; iterations <= kIterationsMax && !bench.stopped(); ++iterations) {
    Row& row = rows[size_t(iterations - 1)];

    // Long stream, LLR port ready 95% of cycles
    bench.monitors().restart();
    bench.sink(kLlr).set_ready(0.95);
    progress(bench, format("K = %d: %d groups of 64x16 256-QAM, LLR port ready 95%%", iterations, groups));
    run(spec_of(iterations, groups), SendPlan());
    row.cycles = bench.monitors().cycles_per_element();
    row.elements = bench.monitors().elements();
    row.loaded_latency = bench.monitors().latency_max();
    bench.monitors().print_latency(format("K = %d, latency under load, last estimate beat to first LLR beat",
                                          iterations).c_str(),
                                   bench.options().verbose);
    if (row.elements == 0 || row.cycles > row.aim + 0.05) {
      bench.error(format("K = %d: %.3f cycles per element, the element cost is %.0f", iterations, row.cycles,
                         row.aim));
    }

    // One group on an idle pipeline, samples offered before the estimates
    bench.monitors().restart();
    bench.sink(kLlr).set_ready(1.0);
    JobSpec idle = spec_of(iterations, 1);
    SendPlan plan;
    plan.serial = true;
    plan.ce_after = std::min(kSampleBufferBeats, idle.rx_beats());
    run(idle, plan);
    row.idle_latency = bench.monitors().latency_max();
    if (bench.monitors().latencies().empty()) bench.error(format("K = %d: no latency measured", iterations));
    for (uint64_t latency : {row.idle_latency, row.loaded_latency}) {
      if (latency > kLatencyLimit) {
        bench.error(format("K = %d: latency %llu cycles, limit %llu", iterations, (unsigned long long)latency,
                           (unsigned long long)kLatencyLimit));
      }
    }
  }

  std::printf("[%s] Jacobi mode at %dx%d 256-QAM, weight %u/32768 (make test-top_jacobi_throughput)\n", name,
              kNumAnt, layers, weight);
  std::printf("  %4s %10s %18s %14s %16s %18s\n", "K", "elements", "cycles/element", "element cost",
              "idle latency", "loaded latency");
  for (int iterations = 1; iterations <= kIterationsMax; ++iterations) {
    const Row& row = rows[size_t(iterations - 1)];
    std::printf("  %4d %10llu %18.3f %14.0f %16llu %18llu\n", iterations, (unsigned long long)row.elements,
                row.cycles, row.aim, (unsigned long long)row.idle_latency,
                (unsigned long long)row.loaded_latency);
  }
  std::fflush(stdout);
  return format("K = 1 to 4: %.3f, %.3f, %.3f and %.3f cycles per element, idle latency %llu to %llu cycles",
                rows[0].cycles, rows[1].cycles, rows[2].cycles, rows[3].cycles,
                (unsigned long long)rows[0].idle_latency, (unsigned long long)rows[3].idle_latency);
}

// NumPy groups through hmd_top in K-best mode with LLR output. Every beat
// is held to the model by the scoreboard, and the LLRs go to port.bin for
// dv/scripts/kbest_accuracy.py, which holds them to the double-precision
// K-best, MMSE and max-log ML references.
std::string test_kbest_accuracy(Bench& bench, Host& host) {
  std::vector<CaseGroup> cases;
  std::string problem;
  if (bench.options().cases.empty()) {
    bench.error("this test needs +cases= from dv/scripts/kbest_accuracy.py");
    return "no groups";
  }
  if (!load_groups(bench.options().cases, &cases, &problem)) {
    bench.error(problem);
    return "no groups";
  }
  if (cases.empty()) {
    bench.error("the groups file holds no group");
    return "no groups";
  }
  progress(bench, format("%zu groups loaded from %s", cases.size(), bench.options().cases.c_str()));

  host.read(hmd::kRegId);
  const uint32_t config = host.read(hmd::kRegConfig);
  if (!((config >> 27) & 1)) {
    bench.error(format("CONFIG 0x%08x has bit 27 clear: this build has no K-best mode", config));
    return "no K-best mode";
  }
  host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
  host.enable(true);

  std::vector<GroupOut> out(cases.size());
  for (size_t i = 0; i < cases.size(); ++i) {
    const JobSpec& spec = cases[i].spec;
    out[i].z.assign(size_t(spec.elements()) * spec.layers * 2, 0);
    out[i].llr.assign(size_t(spec.elements()) * spec.layers * 8, 0);
  }
  Capture capture(&bench, &host, &out);
  bench.set_observer(&capture);
  std::vector<JobRun*> runs;
  run_pass(bench, host, capture, cases, false, &runs, 0, 32768, true);
  bench.set_observer(&host);

  int incomplete = 0;
  int flagged = 0;
  for (size_t i = 0; i < cases.size(); ++i) {
    const JobRun* job = i < runs.size() ? runs[i] : nullptr;
    flagged += out[i].ns ? 1 : 0;
    if (job != nullptr && job->eoj && job->status == hmd::kStOk && out[i].llr_elements == cases[i].spec.elements()) {
      continue;
    }
    if (++incomplete <= 4) {
      bench.error(format("group %zu did not complete: %d of %d elements", i, out[i].llr_elements,
                         cases[i].spec.elements()));
    }
  }
  if (incomplete > 0) bench.error(format("%d groups incomplete", incomplete));
  std::printf("[%s] near-singular flag raised in %d of %zu groups\n", bench.options().test.c_str(), flagged,
              cases.size());
  if (!write_port_file(cases, out)) bench.error(std::string("could not write ") + kPortFile);
  progress(bench, std::string("wrote the port's LLRs to ") + kPortFile);
  return format("%zu groups through hmd_top in K-best mode, %d near-singular, %d incomplete", cases.size(), flagged,
                incomplete);
}

}  // namespace tb
