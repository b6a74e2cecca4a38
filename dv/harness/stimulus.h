// Top-level stimulus

#ifndef TB_STIMULUS_H
#define TB_STIMULUS_H

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "hmd_model.h"

#ifndef TB_NUM_ANT
#define TB_NUM_ANT 64
#endif
#ifndef TB_NUM_LAYERS
#define TB_NUM_LAYERS 16
#endif

namespace tb {

constexpr int kNumAnt = TB_NUM_ANT;
constexpr int kNumLayers = TB_NUM_LAYERS;
constexpr int kNumBlocks = kNumAnt / 16;
constexpr int kSymbols = 14;
constexpr int kLanes = 16;
constexpr int kSampleBufferBeats = 1344;
constexpr double kChannelRms = 2048.0;

using Rng = std::mt19937_64;

double uniform(Rng& rng, double low, double high);
int uniform_int(Rng& rng, int low, int high);
bool chance(Rng& rng, double probability);

// Descriptor of one job as the host stages it
struct JobSpec {
  int tag = 1;
  bool downlink = false;
  bool jacobi = false;
  bool kbest = false;              // K-best mode (uplink, MODE 0)
  int iterations = 1;              // Jacobi iterations K, 1 to 4
  int gsize = 0;
  bool symbols_out = false;
  int layers = 1;
  int groups = 1;
  uint64_t mask = ~uint64_t(0);
  uint32_t mod = 0;
  uint32_t reg = 0;
  uint32_t jacobi_weight = 16384;  // unsigned F=15, 1 to 32768
  uint32_t llr_scale = 256;
  std::array<uint32_t, 8> power{};

  int subcarriers() const { return 12 << gsize; }
  int elements() const { return kSymbols * subcarriers(); }
  std::vector<int> blocks() const;
  int block_count() const { return int(blocks().size()); }
  int antennas() const;
  int mod_of(int layer) const { return int((mod >> (2 * layer)) & 3); }
  int llr_count() const;
  int ce_beats() const { return block_count() * layers; }
  int rx_beats() const { return elements() * block_count(); }
  int sym_beats() const { return elements(); }
  int beats_per_element() const;
  uint32_t power_of(int layer) const { return (power[layer / 2] >> (16 * (layer % 2))) & 0xFFFF; }
  void set_power(int layer, uint32_t value);
  uint32_t control_word() const;
  std::string describe() const;
};

// Channel and samples of one group, with the transmitted bits and, when a
// NumPy reference was loaded, its hard decisions
struct GroupData {
  std::vector<std::vector<hmd::Cx>> h;        // [antenna][layer]
  std::vector<std::vector<hmd::Cx>> y;        // [element][antenna]
  std::vector<std::vector<uint8_t>> bits;     // [element][llr number]
  std::vector<std::vector<uint8_t>> ref_bits; // [element][llr number]
  std::vector<std::vector<float>> ref_margin; // [element][llr number], level units
  std::vector<std::vector<hmd::Cx>> sym;      // [element][layer], downlink symbols at F=12
  double snr_db = 0.0;
};

struct ChannelSettings {
  double snr_db = 20.0;
  double h_rms = kChannelRms;
  int zero_layer = -1;        // this layer's channel column is zero
  int copy_layer = -1;        // this layer's column copies layer 0
  double symbol_gain = 1.0;   // downlink symbol amplitude against unit power
};

// Noise variance in squared estimate LSBs for a per-antenna SNR
double noise_variance(double snr_db, double h_rms = kChannelRms);

// Gray-labelled QAM point of bits b0 .. b(Q-1) of one layer, unit power
void qam_point(int mod_code, unsigned bits, double* re, double* im);

GroupData make_group(const JobSpec& spec, const ChannelSettings& channel, Rng& rng);

// Downlink group: the channel rows and one QAM symbol per element and layer
GroupData make_dl_group(const JobSpec& spec, const ChannelSettings& channel, Rng& rng);

// Beats of one group, with random data on the lanes of disabled antennas
std::vector<hmd::Beat> ce_beats(const JobSpec& spec, int group, const GroupData& data, Rng& rng);
std::vector<hmd::Beat> rx_beats(const JobSpec& spec, int group, const GroupData& data, Rng& rng);

// Layer-symbol beats of one downlink group, with random data in the lanes at
// or above L
std::vector<hmd::Beat> sym_beats(const JobSpec& spec, int group, const GroupData& data, Rng& rng);

uint32_t input_user(int tag, int group, int symbol);

// Groups written by dv/scripts/gen_groups.py and the references of
// dv/scripts/mmse_ref.py
struct CaseGroup {
  JobSpec spec;
  GroupData data;
  int zero_layer = -1;
  int copy_layer = -1;
};

bool load_groups(const std::string& path, std::vector<CaseGroup>* groups, std::string* error);
bool load_reference(const std::string& path, std::vector<CaseGroup>* groups, std::string* error);

// Downlink groups of dv/scripts/gen_groups.py --preset downlink
bool load_dl_groups(const std::string& path, std::vector<CaseGroup>* groups, std::string* error);

}  // namespace tb

#endif
