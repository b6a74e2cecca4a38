// Top-level stimulus

#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

namespace tb {

double uniform(Rng& rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

int uniform_int(Rng& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

bool chance(Rng& rng, double probability) {
  return uniform(rng, 0.0, 1.0) < probability;
}

std::vector<int> JobSpec::blocks() const {
  std::vector<int> list;
  for (int block = 0; block < kNumBlocks; ++block) {
    if ((mask >> (16 * block)) & 0xFFFF) list.push_back(block);
  }
  return list;
}

int JobSpec::antennas() const {
  int count = 0;
  for (int ant = 0; ant < 64; ++ant) count += int((mask >> ant) & 1);
  return count;
}

int JobSpec::llr_count() const {
  int count = 0;
  for (int layer = 0; layer < layers; ++layer) count += hmd::bits_per_symbol(mod_of(layer));
  return count;
}

int JobSpec::beats_per_element() const {
  if (downlink) return block_count();
  return symbols_out ? 1 : (llr_count() + 63) / 64;
}

void JobSpec::set_power(int layer, uint32_t value) {
  const int shift = 16 * (layer % 2);
  power[layer / 2] = (power[layer / 2] & ~(0xFFFFu << shift)) | ((value & 0xFFFF) << shift);
}

uint32_t JobSpec::control_word() const {
  return uint32_t(tag & 0xFF) | (uint32_t(downlink) << 8) | (uint32_t(jacobi) << 9) |
         (uint32_t((iterations - 1) & 3) << 10) | (uint32_t(gsize & 3) << 12) |
         (uint32_t(symbols_out) << 14) | (uint32_t(kbest) << 15) | (uint32_t(layers & 0x1F) << 16);
}

std::string JobSpec::describe() const {
  static const char* const kMod[4] = {"QPSK", "16QAM", "64QAM", "256QAM"};
  if (downlink) {
    uint32_t low = 0xFFFF;
    uint32_t high = 0;
    for (int layer = 0; layer < layers; ++layer) {
      low = std::min(low, power_of(layer));
      high = std::max(high, power_of(layer));
    }
    char spread[32];
    std::snprintf(spread, sizeof(spread), "%.1f dB", low > 0 ? 10.0 * std::log10(double(high) / low) : 99.0);
    std::ostringstream text;
    text << "tag " << tag << " DL " << antennas() << "x" << layers << " S=" << subcarriers() << " " << groups
         << (groups == 1 ? " group" : " groups") << " spread " << spread << (reg == 0 ? " alpha 0" : "");
    return text.str();
  }
  bool uniform_mod = true;
  for (int layer = 1; layer < layers; ++layer) uniform_mod = uniform_mod && mod_of(layer) == mod_of(0);
  std::ostringstream text;
  text << "tag " << tag << " " << antennas() << "x" << layers << " "
       << (uniform_mod ? kMod[mod_of(0)] : "mixed") << " S=" << subcarriers() << " "
       << groups << (groups == 1 ? " group" : " groups") << (symbols_out ? " symbols" : " LLR");
  if (jacobi) text << " Jacobi K=" << iterations << " w=" << jacobi_weight;
  if (kbest) text << " K-best";
  return text.str();
}

double noise_variance(double snr_db, double h_rms) {
  return h_rms * h_rms / std::pow(10.0, snr_db / 10.0);
}

void qam_point(int mod_code, unsigned bits, double* re, double* im) {
  static const double kNorm[4] = {2.0, 10.0, 42.0, 170.0};
  const int m = hmd::bits_per_symbol(mod_code) / 2;
  unsigned code_i = 0;
  unsigned code_q = 0;
  for (int i = 0; i < m; ++i) {
    code_i |= ((bits >> (2 * i)) & 1u) << i;
    code_q |= ((bits >> (2 * i + 1)) & 1u) << i;
  }
  const double scale = 1.0 / std::sqrt(kNorm[mod_code]);
  *re = hmd::gray_level(m, code_i) * scale;
  *im = hmd::gray_level(m, code_q) * scale;
}

namespace {

int16_t clamp16(double value) {
  const double rounded = std::nearbyint(value);
  return int16_t(std::max(-32768.0, std::min(32767.0, rounded)));
}

uint32_t pack(const hmd::Cx& value) {
  return (uint32_t(value.re) & 0xFFFF) | (uint32_t(value.im) << 16);
}

uint32_t junk(Rng& rng) {
  return uint32_t(rng());
}

}  // namespace

uint32_t input_user(int tag, int group, int symbol) {
  return uint32_t(tag & 0xFF) | (uint32_t(group & 0x3FF) << 8) | (uint32_t(symbol & 0xF) << 18);
}

GroupData make_group(const JobSpec& spec, const ChannelSettings& channel, Rng& rng) {
  GroupData data;
  data.snr_db = channel.snr_db;
  std::normal_distribution<double> normal(0.0, 1.0);
  const double h_part = channel.h_rms / std::sqrt(2.0);

  // Draw the channel
  data.h.assign(kNumAnt, std::vector<hmd::Cx>(spec.layers, hmd::Cx{0, 0}));
  for (int ant = 0; ant < kNumAnt; ++ant) {
    for (int layer = 0; layer < spec.layers; ++layer) {
      hmd::Cx& value = data.h[ant][layer];
      value.re = clamp16(normal(rng) * h_part);
      value.im = clamp16(normal(rng) * h_part);
      if (layer == channel.zero_layer) value = hmd::Cx{0, 0};
      if (layer == channel.copy_layer) value = data.h[ant][0];
    }
  }

  // Draw symbols and form y = H x + n on the enabled antennas
  const double noise_part = std::sqrt(noise_variance(channel.snr_db, channel.h_rms) / 2.0);
  const int elements = spec.elements();
  data.y.assign(elements, std::vector<hmd::Cx>(kNumAnt, hmd::Cx{0, 0}));
  data.bits.assign(elements, std::vector<uint8_t>());
  std::vector<double> x_re(spec.layers);
  std::vector<double> x_im(spec.layers);
  for (int element = 0; element < elements; ++element) {
    for (int layer = 0; layer < spec.layers; ++layer) {
      const int q = hmd::bits_per_symbol(spec.mod_of(layer));
      const unsigned bits = unsigned(rng()) & ((1u << q) - 1);
      qam_point(spec.mod_of(layer), bits, &x_re[layer], &x_im[layer]);
      for (int i = 0; i < q; ++i) data.bits[element].push_back(uint8_t((bits >> i) & 1));
    }
    for (int ant = 0; ant < kNumAnt; ++ant) {
      double re = normal(rng) * noise_part;
      double im = normal(rng) * noise_part;
      for (int layer = 0; layer < spec.layers; ++layer) {
        const hmd::Cx& h = data.h[ant][layer];
        re += double(h.re) * x_re[layer] - double(h.im) * x_im[layer];
        im += double(h.re) * x_im[layer] + double(h.im) * x_re[layer];
      }
      data.y[element][ant] = hmd::Cx{clamp16(re), clamp16(im)};
    }
  }
  return data;
}

GroupData make_dl_group(const JobSpec& spec, const ChannelSettings& channel, Rng& rng) {
  GroupData data;
  data.snr_db = channel.snr_db;
  std::normal_distribution<double> normal(0.0, 1.0);
  const double h_part = channel.h_rms / std::sqrt(2.0);

  // Draw the channel rows
  data.h.assign(kNumAnt, std::vector<hmd::Cx>(spec.layers, hmd::Cx{0, 0}));
  for (int ant = 0; ant < kNumAnt; ++ant) {
    for (int layer = 0; layer < spec.layers; ++layer) {
      hmd::Cx& value = data.h[ant][layer];
      value.re = clamp16(normal(rng) * h_part);
      value.im = clamp16(normal(rng) * h_part);
      if (layer == channel.zero_layer) value = hmd::Cx{0, 0};
      if (layer == channel.copy_layer) value = data.h[ant][0];
    }
  }

  // Draw a modulation per layer and one symbol per element at F=12
  std::vector<int> mods(spec.layers);
  for (int layer = 0; layer < spec.layers; ++layer) mods[layer] = uniform_int(rng, 0, 3);
  const double unit = 4096.0 * channel.symbol_gain;
  data.sym.assign(spec.elements(), std::vector<hmd::Cx>(spec.layers, hmd::Cx{0, 0}));
  for (int element = 0; element < spec.elements(); ++element) {
    for (int layer = 0; layer < spec.layers; ++layer) {
      const int q = hmd::bits_per_symbol(mods[layer]);
      double re = 0.0;
      double im = 0.0;
      qam_point(mods[layer], unsigned(rng()) & ((1u << q) - 1), &re, &im);
      data.sym[element][layer] = hmd::Cx{clamp16(re * unit), clamp16(im * unit)};
    }
  }
  return data;
}

std::vector<hmd::Beat> ce_beats(const JobSpec& spec, int group, const GroupData& data, Rng& rng) {
  std::vector<hmd::Beat> beats;
  for (int block : spec.blocks()) {
    for (int layer = 0; layer < spec.layers; ++layer) {
      hmd::Beat beat;
      for (int lane = 0; lane < kLanes; ++lane) {
        const int ant = 16 * block + lane;
        const bool enabled = (spec.mask >> ant) & 1;
        beat.data[lane] = enabled ? pack(data.h[ant][layer]) : junk(rng);
      }
      beat.user = input_user(spec.tag, group, 0);
      beats.push_back(beat);
    }
  }
  beats.back().last = true;
  return beats;
}

std::vector<hmd::Beat> rx_beats(const JobSpec& spec, int group, const GroupData& data, Rng& rng) {
  std::vector<hmd::Beat> beats;
  const std::vector<int> blocks = spec.blocks();
  for (int element = 0; element < spec.elements(); ++element) {
    const int symbol = element / spec.subcarriers();
    for (int block : blocks) {
      hmd::Beat beat;
      for (int lane = 0; lane < kLanes; ++lane) {
        const int ant = 16 * block + lane;
        const bool enabled = (spec.mask >> ant) & 1;
        beat.data[lane] = enabled ? pack(data.y[element][ant]) : junk(rng);
      }
      beat.user = input_user(spec.tag, group, symbol);
      beats.push_back(beat);
    }
  }
  beats.back().last = true;
  return beats;
}

std::vector<hmd::Beat> sym_beats(const JobSpec& spec, int group, const GroupData& data, Rng& rng) {
  std::vector<hmd::Beat> beats;
  for (int element = 0; element < spec.elements(); ++element) {
    hmd::Beat beat;
    for (int lane = 0; lane < kLanes; ++lane) {
      beat.data[lane] = lane < spec.layers ? pack(data.sym[element][lane]) : junk(rng);
    }
    beat.user = input_user(spec.tag, group, element / spec.subcarriers());
    beats.push_back(beat);
  }
  beats.back().last = true;
  return beats;
}

// Files of the NumPy scripts
namespace {

constexpr int kHeaderWords = 16;
constexpr int kDlHeaderWords = 24;

class Reader {
 public:
  explicit Reader(const std::string& path) : in_(path, std::ios::binary), path_(path) {}

  bool ok() const { return bool(in_); }

  template <typename T>
  bool read(T* values, size_t count) {
    in_.read(reinterpret_cast<char*>(values), std::streamsize(sizeof(T) * count));
    return bool(in_);
  }

  bool magic(const char* expected) {
    char text[8];
    return read(text, 8) && std::memcmp(text, expected, 8) == 0;
  }

  const std::string& path() const { return path_; }

 private:
  std::ifstream in_;
  std::string path_;
};

// LLR number of bit i of a layer in the packing order
std::vector<int> llr_offsets(const JobSpec& spec) {
  std::vector<int> offsets;
  int next = 0;
  for (int layer = 0; layer < spec.layers; ++layer) {
    offsets.push_back(next);
    next += hmd::bits_per_symbol(spec.mod_of(layer));
  }
  return offsets;
}

}  // namespace

bool load_groups(const std::string& path, std::vector<CaseGroup>* groups, std::string* error) {
  Reader in(path);
  int32_t count = 0;
  if (!in.ok() || !in.magic("HMDGRP1") || !in.read(&count, 1)) {
    *error = path + ": not a groups file";
    return false;
  }
  for (int index = 0; index < count; ++index) {
    int32_t header[kHeaderWords];
    if (!in.read(header, kHeaderWords)) {
      *error = path + ": truncated header of group " + std::to_string(index);
      return false;
    }
    CaseGroup item;
    JobSpec& spec = item.spec;
    const int num_ant = header[0];
    spec.layers = header[1];
    spec.gsize = header[2];
    const int elements = header[3];
    item.data.snr_db = header[4] / 1000.0;
    spec.reg = uint32_t(header[5]);
    spec.llr_scale = uint32_t(header[6]);
    spec.mod = uint32_t(header[7]);
    spec.mask = uint64_t(uint32_t(header[8])) | (uint64_t(uint32_t(header[9])) << 32);
    item.zero_layer = header[10];
    item.copy_layer = header[11];
    spec.symbols_out = header[12] != 0;
    if (num_ant != kNumAnt || spec.layers < 1 || spec.layers > kNumLayers || elements != spec.elements()) {
      *error = path + ": group " + std::to_string(index) + " does not fit this build";
      return false;
    }

    std::vector<int16_t> h(size_t(num_ant) * spec.layers * 2);
    std::vector<int16_t> y(size_t(elements) * num_ant * 2);
    std::vector<uint8_t> bits(size_t(elements) * spec.layers * 8);
    if (!in.read(h.data(), h.size()) || !in.read(y.data(), y.size()) || !in.read(bits.data(), bits.size())) {
      *error = path + ": truncated data of group " + std::to_string(index);
      return false;
    }
    GroupData& data = item.data;
    data.h.assign(num_ant, std::vector<hmd::Cx>(spec.layers));
    for (int ant = 0; ant < num_ant; ++ant) {
      for (int layer = 0; layer < spec.layers; ++layer) {
        const size_t at = (size_t(ant) * spec.layers + layer) * 2;
        data.h[ant][layer] = hmd::Cx{h[at], h[at + 1]};
      }
    }
    data.y.assign(elements, std::vector<hmd::Cx>(num_ant));
    data.bits.assign(elements, std::vector<uint8_t>(spec.llr_count()));
    const std::vector<int> offsets = llr_offsets(spec);
    for (int element = 0; element < elements; ++element) {
      for (int ant = 0; ant < num_ant; ++ant) {
        const size_t at = (size_t(element) * num_ant + ant) * 2;
        data.y[element][ant] = hmd::Cx{y[at], y[at + 1]};
      }
      for (int layer = 0; layer < spec.layers; ++layer) {
        for (int i = 0; i < hmd::bits_per_symbol(spec.mod_of(layer)); ++i) {
          data.bits[element][offsets[layer] + i] = bits[(size_t(element) * spec.layers + layer) * 8 + i];
        }
      }
    }
    groups->push_back(std::move(item));
  }
  return true;
}

bool load_reference(const std::string& path, std::vector<CaseGroup>* groups, std::string* error) {
  Reader in(path);
  int32_t count = 0;
  if (!in.ok() || !in.magic("HMDREF1") || !in.read(&count, 1) || count != int32_t(groups->size())) {
    *error = path + ": not a reference file for these groups";
    return false;
  }
  for (CaseGroup& item : *groups) {
    const JobSpec& spec = item.spec;
    int32_t shape[2];
    if (!in.read(shape, 2) || shape[0] != spec.elements() || shape[1] != spec.layers) {
      *error = path + ": group shape differs";
      return false;
    }
    const size_t cells = size_t(shape[0]) * shape[1];
    std::vector<double> estimate(cells * 2);
    std::vector<uint8_t> hard(cells * 8);
    std::vector<float> margin(cells * 8);
    if (!in.read(estimate.data(), estimate.size()) || !in.read(hard.data(), hard.size()) ||
        !in.read(margin.data(), margin.size())) {
      *error = path + ": truncated";
      return false;
    }
    const std::vector<int> offsets = llr_offsets(spec);
    GroupData& data = item.data;
    data.ref_bits.assign(spec.elements(), std::vector<uint8_t>(spec.llr_count()));
    data.ref_margin.assign(spec.elements(), std::vector<float>(spec.llr_count()));
    for (int element = 0; element < spec.elements(); ++element) {
      for (int layer = 0; layer < spec.layers; ++layer) {
        for (int i = 0; i < hmd::bits_per_symbol(spec.mod_of(layer)); ++i) {
          const size_t at = (size_t(element) * spec.layers + layer) * 8 + i;
          data.ref_bits[element][offsets[layer] + i] = hard[at];
          data.ref_margin[element][offsets[layer] + i] = margin[at];
        }
      }
    }
  }
  return true;
}

bool load_dl_groups(const std::string& path, std::vector<CaseGroup>* groups, std::string* error) {
  Reader in(path);
  int32_t count = 0;
  if (!in.ok() || !in.magic("HMDDLG1") || !in.read(&count, 1)) {
    *error = path + ": not a downlink groups file";
    return false;
  }
  for (int index = 0; index < count; ++index) {
    uint32_t header[kDlHeaderWords];
    if (!in.read(header, kDlHeaderWords)) {
      *error = path + ": truncated header of group " + std::to_string(index);
      return false;
    }
    CaseGroup item;
    JobSpec& spec = item.spec;
    const int num_ant = int(header[0]);
    spec.downlink = true;
    spec.layers = int(header[1]);
    spec.gsize = int(header[2]);
    const int elements = int(header[3]);
    item.data.snr_db = int32_t(header[4]) / 1000.0;
    spec.reg = header[5];
    spec.mod = header[7];
    spec.mask = uint64_t(header[8]) | (uint64_t(header[9]) << 32);
    item.zero_layer = int32_t(header[10]);
    item.copy_layer = int32_t(header[11]);
    for (int i = 0; i < 8; ++i) spec.power[i] = header[16 + i];

    // The LLR scale is ignored on the downlink but must pass the range check
    spec.llr_scale = 1024;
    if (num_ant != kNumAnt || spec.layers < 1 || spec.layers > kNumLayers || elements != spec.elements()) {
      *error = path + ": group " + std::to_string(index) + " does not fit this build";
      return false;
    }

    std::vector<int16_t> h(size_t(num_ant) * spec.layers * 2);
    std::vector<int16_t> symbols(size_t(elements) * kLanes * 2);
    std::vector<uint8_t> bits(size_t(elements) * spec.layers * 8);
    if (!in.read(h.data(), h.size()) || !in.read(symbols.data(), symbols.size()) ||
        !in.read(bits.data(), bits.size())) {
      *error = path + ": truncated data of group " + std::to_string(index);
      return false;
    }
    GroupData& data = item.data;
    data.h.assign(num_ant, std::vector<hmd::Cx>(spec.layers));
    for (int ant = 0; ant < num_ant; ++ant) {
      for (int layer = 0; layer < spec.layers; ++layer) {
        const size_t at = (size_t(ant) * spec.layers + layer) * 2;
        data.h[ant][layer] = hmd::Cx{h[at], h[at + 1]};
      }
    }
    data.sym.assign(elements, std::vector<hmd::Cx>(spec.layers));
    for (int element = 0; element < elements; ++element) {
      for (int layer = 0; layer < spec.layers; ++layer) {
        const size_t at = (size_t(element) * kLanes + layer) * 2;
        data.sym[element][layer] = hmd::Cx{symbols[at], symbols[at + 1]};
      }
    }
    groups->push_back(std::move(item));
  }
  return true;
}

}  // namespace tb
