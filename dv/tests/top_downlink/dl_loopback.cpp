// Downlink stimulus through the transaction model alone

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>
#include <vector>

#include "hmd_model.h"
#include "stimulus.h"

namespace {

using tb::CaseGroup;
using tb::GroupData;
using tb::JobSpec;
using tb::Rng;

int failures = 0;

void fail(const std::string& text) {
  if (failures < 20) std::printf("dl_loopback: FAIL %s\n", text.c_str());
  failures++;
}

// The model as a block that answers with exactly what the model expects
class Loop {
 public:
  Loop() {
    write(hmd::kRegCtrl, 1);
  }

  void write(uint32_t addr, uint32_t data) {
    model_.write(cycle_++, addr, data);
  }

  bool push(const JobSpec& spec) {
    write(hmd::kRegDControl, spec.control_word());
    write(hmd::kRegDGroups, uint32_t(spec.groups));
    write(hmd::kRegDMaskLo, uint32_t(spec.mask));
    write(hmd::kRegDMaskHi, uint32_t(spec.mask >> 32));
    write(hmd::kRegDMod, spec.mod);
    write(hmd::kRegDReg, spec.reg);
    write(hmd::kRegDLlrScale, spec.llr_scale);
    for (int i = 0; i < 8; ++i) write(hmd::kRegDPower0 + 4 * uint32_t(i), spec.power[i]);
    const size_t before = model_.errors().size();
    model_.write(cycle_++, hmd::kRegPush, 1, 0xF, hmd::kRsnNone);
    if (model_.errors().size() != before) {
      fail("push of " + spec.describe() + ": " + model_.last_error());
      return false;
    }

    // Admit the job at once, as an idle block does
    model_.note_admitted(cycle_++, spec.tag);
    return true;
  }

  void input(int port, const std::vector<hmd::Beat>& beats) {
    for (const hmd::Beat& beat : beats) {
      // Take the beat, and show TREADY high in the next cycle, so that the
      // port judges it at the front of its buffer
      model_.ready(cycle_, port);
      model_.input(cycle_, port, beat);
      model_.ready(cycle_ + 1, port);
      cycle_++;
      const hmd::InResult result = model_.result(port);
      if (result.fate != hmd::InFate::kAccepted) {
        fail("beat " + hmd::to_string(beat) + " on port " + std::to_string(port) + " was not accepted: " +
             model_.last_error());
        return;
      }
    }
  }

  // Takes the TX beats the model expects and hands them back as the block's
  std::vector<hmd::Beat> drain_tx() {
    std::vector<hmd::Beat> data;
    for (const hmd::ExpectedBeat& want : model_.expected(hmd::kOutTx)) {
      if (!model_.output(cycle_++, hmd::kOutTx, want.beat)) fail("the model refused its own beat: " + model_.last_error());
      if (!want.end_of_job) data.push_back(want.beat);
    }
    return data;
  }

  std::vector<hmd::Completion> records() const { return model_.completions(); }
  void pop() { write(hmd::kRegCmpPop, 1); }
  int errors() const { return model_.error_count(); }
  const std::vector<std::string>& messages() const { return model_.errors(); }

 private:
  hmd::Model model_;
  uint64_t cycle_ = 100;
};

// Checks of the TX beats that follow from the interface alone
void check_tx(const JobSpec& spec, const std::vector<hmd::Beat>& beats) {
  const std::vector<int> blocks = spec.blocks();
  const size_t per_group = size_t(spec.elements()) * blocks.size();
  if (beats.size() != per_group * size_t(spec.groups)) {
    fail(spec.describe() + ": " + std::to_string(beats.size()) + " TX beats, expected " +
         std::to_string(per_group * size_t(spec.groups)));
    return;
  }
  for (size_t i = 0; i < beats.size(); ++i) {
    const hmd::Beat& beat = beats[i];
    const int group = int(i / per_group);
    const int element = int((i % per_group) / blocks.size());
    const int block = blocks[i % blocks.size()];
    const uint32_t user = uint32_t(spec.tag) | (uint32_t(group) << hmd::kUserGroupLsb) |
                          (uint32_t(element / spec.subcarriers()) << hmd::kUserSymbolLsb);
    bool ok = (beat.user & ~(1u << hmd::kUserNsBit)) == user && beat.keep == ~uint64_t(0) &&
              beat.last == ((i + 1) % per_group == 0);
    for (int lane = 0; lane < tb::kLanes; ++lane) {
      ok = ok && (((spec.mask >> (16 * block + lane)) & 1) || beat.data[lane] == 0);
    }
    if (!ok) {
      fail(spec.describe() + ": TX beat " + std::to_string(i) + " malformed: " + hmd::to_string(beat));
      return;
    }
  }
}

void check_record(Loop& loop, const JobSpec& spec) {
  const std::vector<hmd::Completion> records = loop.records();
  if (records.empty()) {
    fail(spec.describe() + ": no completion record");
    return;
  }
  const hmd::Completion& record = records.front();
  if (record.tag != spec.tag || record.status != hmd::kStOk || !record.downlink ||
      record.groups_out != uint32_t(spec.groups)) {
    fail(spec.describe() + ": completion record tag " + std::to_string(record.tag) + " status " +
         std::to_string(record.status) + " groups " + std::to_string(record.groups_out));
  }
  loop.pop();
}

// Random downlink jobs over the settings the top-level tests draw from
JobSpec random_spec(Rng& rng, int index) {
  JobSpec spec;
  spec.downlink = true;
  spec.tag = 1 + index % 200;
  spec.groups = tb::uniform_int(rng, 1, 3);
  const int antennas = tb::uniform_int(rng, 8, tb::kNumAnt);
  std::vector<int> pool(tb::kNumAnt);
  for (int ant = 0; ant < tb::kNumAnt; ++ant) pool[ant] = ant;
  std::shuffle(pool.begin(), pool.end(), rng);
  spec.mask = 0;
  for (int i = 0; i < antennas; ++i) spec.mask |= uint64_t(1) << pool[i];
  spec.layers = tb::uniform_int(rng, 1, std::min(antennas, tb::kNumLayers));
  spec.gsize = index % 3;
  spec.reg = index % 5 == 0 ? 0 : uint32_t(tb::uniform_int(rng, 0, 1 << 22));
  spec.llr_scale = 1024;
  spec.mod = uint32_t(rng());
  const uint32_t bottom = uint32_t(tb::uniform_int(rng, 1, 65535 / 251));
  const uint32_t top = index % 2 == 0 ? bottom * 251 : uint32_t(tb::uniform_int(rng, int(bottom), int(bottom * 251)));
  for (int layer = 0; layer < 16; ++layer) {
    spec.set_power(layer, uint32_t(tb::uniform_int(rng, int(bottom), int(top))));
  }
  spec.set_power(0, top);
  if (spec.layers > 1) spec.set_power(spec.layers - 1, bottom);
  return spec;
}

std::vector<hmd::Beat> run(Loop& loop, const JobSpec& spec, const std::vector<GroupData>& groups, Rng& rng) {
  if (!loop.push(spec)) return {};
  for (int group = 0; group < spec.groups; ++group) {
    loop.input(hmd::kPortCe, tb::ce_beats(spec, group, groups[group], rng));
    loop.input(hmd::kPortSym, tb::sym_beats(spec, group, groups[group], rng));
  }
  std::vector<hmd::Beat> beats = loop.drain_tx();
  check_tx(spec, beats);
  check_record(loop, spec);
  return beats;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int jobs = 40;
  std::string cases;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+jobs=", 6) == 0) jobs = std::atoi(argv[i] + 6);
    if (std::strncmp(argv[i], "+cases=", 7) == 0) cases = argv[i] + 7;
  }
  Rng rng(seed);
  Loop loop;

  // Random jobs of the harness's own stimulus
  uint64_t beats = 0;
  for (int index = 0; index < jobs && failures == 0; ++index) {
    JobSpec spec = random_spec(rng, index);
    std::vector<GroupData> groups;
    tb::ChannelSettings channel;
    channel.symbol_gain = index % 7 == 0 ? 2.5 : 1.0;
    for (int group = 0; group < spec.groups; ++group) groups.push_back(tb::make_dl_group(spec, channel, rng));
    beats += run(loop, spec, groups, rng).size();
  }
  std::printf("dl_loopback: %d random downlink jobs, %llu TX beats through the model\n", jobs,
              (unsigned long long)beats);

  // NumPy groups, with the TX samples written for dv/scripts/rzf_ref.py
  if (!cases.empty()) {
    std::vector<CaseGroup> groups;
    std::string problem;
    if (!tb::load_dl_groups(cases, &groups, &problem)) {
      fail(problem);
    } else {
      std::ofstream out("tx.bin", std::ios::binary);
      const int32_t count = int32_t(groups.size());
      out.write("HMDTXO1\0", 8);
      out.write(reinterpret_cast<const char*>(&count), sizeof(count));
      int tag = 1;
      for (const CaseGroup& item : groups) {
        JobSpec spec = item.spec;
        spec.tag = tag;
        tag = tag % 200 + 1;
        spec.groups = 1;
        const std::vector<hmd::Beat> tx = run(loop, spec, {item.data}, rng);
        const std::vector<int> blocks = spec.blocks();
        const int32_t header[2] = {spec.elements(),
                                   !tx.empty() && ((tx[0].user >> hmd::kUserNsBit) & 1) ? 1 : 0};
        std::vector<int16_t> samples(size_t(spec.elements()) * tb::kNumAnt * 2, 0);
        for (size_t i = 0; i < tx.size() && i < size_t(spec.elements()) * blocks.size(); ++i) {
          for (int lane = 0; lane < tb::kLanes; ++lane) {
            const size_t at = ((i / blocks.size()) * tb::kNumAnt + size_t(16 * blocks[i % blocks.size()] + lane)) * 2;
            samples[at] = int16_t(tx[i].data[lane] & 0xFFFF);
            samples[at + 1] = int16_t(tx[i].data[lane] >> 16);
          }
        }
        out.write(reinterpret_cast<const char*>(header), sizeof(header));
        out.write(reinterpret_cast<const char*>(samples.data()), std::streamsize(samples.size() * 2));
      }
      std::printf("dl_loopback: %zu NumPy groups through the model, TX samples in tx.bin\n", groups.size());
    }
  }

  for (const std::string& text : loop.messages()) fail("model: " + text);
  if (failures != 0) {
    std::printf("dl_loopback: FAIL, %d problem(s)\n", failures);
    return 1;
  }
  std::printf("dl_loopback: PASS\n");
  return 0;
}
