// Accuracy through the top level

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kRunTimeout = 4000000;
constexpr const char* kPortFile = "port.bin";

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

// Runs every group as a one-group job with the given output select
void run_pass(Bench& bench, Host& host, Capture& capture, const std::vector<CaseGroup>& cases, bool symbols,
              std::vector<JobRun*>* runs) {
  size_t index = 0;
  for (const CaseGroup& item : cases) {
    if (!host.wait_room(4, kRunTimeout) || bench.stopped()) break;
    JobSpec spec = item.spec;
    spec.tag = host.free_tag();
    spec.groups = 1;
    spec.symbols_out = symbols;
    JobRun* job = host.submit(spec);
    runs->push_back(job);
    if (job == nullptr) {
      bench.error("push of " + spec.describe() + " refused with reason " + std::to_string(host.last_reason()));
      break;
    }
    if (!symbols && item.copy_layer < 0) job->refs[0] = &item.data;
    capture.expect(spec.tag, int(index), symbols);
    host.send(host.make_beats(*job, {item.data}));
    index++;
    if (index % std::max<size_t>(1, cases.size() / 10) == 0) {
      progress(bench, std::to_string(index) + " of " + std::to_string(cases.size()) + " groups pushed with " +
                          (symbols ? "equalized-symbol" : "LLR") + " output");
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

}  // namespace tb
