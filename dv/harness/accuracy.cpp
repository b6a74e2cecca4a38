// Model run over NumPy test groups

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <vector>

#include "hmd_arith.h"
#include "stimulus.h"

namespace {

template <typename T>
void put(std::ofstream& out, const T* values, size_t count) {
  out.write(reinterpret_cast<const char*>(values), std::streamsize(sizeof(T) * count));
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::printf("usage: %s GROUPS OUTPUT\n", argv[0]);
    return 2;
  }
  std::vector<tb::CaseGroup> groups;
  std::string problem;
  if (!tb::load_groups(argv[1], &groups, &problem)) {
    std::printf("accuracy: %s\n", problem.c_str());
    return 1;
  }
  std::printf("accuracy: %zu groups from %s\n", groups.size(), argv[1]);

  std::ofstream out(argv[2], std::ios::binary);
  const int32_t count = int32_t(groups.size());
  out.write("HMDMDL1", 8);
  put(out, &count, 1);

  size_t index = 0;
  for (const tb::CaseGroup& item : groups) {
    const tb::JobSpec& spec = item.spec;

    // Weights and demapper settings, as the block forms them per group
    hmd::GroupIn in{spec.layers, spec.mask, spec.reg, tb::kNumAnt, item.data.h};
    const hmd::WeightOut weights = hmd::weight_build(in);
    std::vector<hmd::LayerParams> params;
    std::vector<int> mods;
    for (int layer = 0; layer < spec.layers; ++layer) {
      params.push_back(hmd::layer_params(weights.dd[layer], weights.f, spec.reg, spec.llr_scale));
      mods.push_back(spec.mod_of(layer));
    }

    // Equalized symbols and LLRs of every element
    const int elements = spec.elements();
    std::vector<int16_t> z(size_t(elements) * spec.layers * 2);
    std::vector<int8_t> llr(size_t(elements) * spec.layers * 8, 0);
    for (int element = 0; element < elements; ++element) {
      const std::vector<hmd::Cx>& y = item.data.y[element];
      const hmd::ReOut symbols = hmd::apply_re(weights, params, mods, true, y);
      const hmd::ReOut soft = hmd::apply_re(weights, params, mods, false, y);
      int number = 0;
      for (int layer = 0; layer < spec.layers; ++layer) {
        const size_t cell = size_t(element) * spec.layers + layer;
        z[2 * cell] = int16_t(symbols.z[layer].re);
        z[2 * cell + 1] = int16_t(symbols.z[layer].im);
        for (int bit = 0; bit < hmd::bits_per_symbol(mods[layer]); ++bit) {
          llr[8 * cell + bit] = int8_t(soft.llr[number++]);
        }
      }
    }

    const int32_t header[4] = {elements, spec.layers, weights.f, weights.near_singular ? 1 : 0};
    put(out, header, 4);
    put(out, z.data(), z.size());
    put(out, llr.data(), llr.size());
    index++;
    if (index % std::max<size_t>(1, groups.size() / 10) == 0) {
      std::printf("accuracy: %zu of %zu groups through the model\n", index, groups.size());
      std::fflush(stdout);
    }
  }
  if (!out) {
    std::printf("accuracy: could not write %s\n", argv[2]);
    return 1;
  }
  std::printf("accuracy: wrote %s\n", argv[2]);
  return 0;
}
