// K-best LLRs of the reference model for the accuracy groups

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#include "hmd_arith.h"
#include "stimulus.h"

int main(int argc, char** argv) {
  if (argc != 3) {
    std::printf("usage: %s GROUPS OUT\n", argv[0]);
    return 2;
  }
  std::vector<tb::CaseGroup> cases;
  std::string problem;
  if (!tb::load_groups(argv[1], &cases, &problem)) {
    std::printf("model_run: %s\n", problem.c_str());
    return 1;
  }
  std::ofstream file(argv[2], std::ios::binary);
  const int32_t count = int32_t(cases.size());
  file.write("HMDMDL1", 8);
  file.write(reinterpret_cast<const char*>(&count), sizeof(count));
  size_t index = 0;
  for (const tb::CaseGroup& item : cases) {
    const tb::JobSpec& spec = item.spec;
    std::vector<int> mods;
    for (int layer = 0; layer < spec.layers; ++layer) mods.push_back(spec.mod_of(layer));
    const hmd::GroupIn in{spec.layers, spec.mask, spec.reg, tb::kNumAnt, item.data.h};
    const hmd::KbestOut build = hmd::kbest_build(in, mods, spec.llr_scale);
    const hmd::KbestConst constants = hmd::kbest_constants(build);

    // One element at a time, LLRs unpacked to [layer][bit]
    std::vector<int16_t> z(size_t(spec.elements()) * spec.layers * 2, 0);
    std::vector<int8_t> llr(size_t(spec.elements()) * spec.layers * 8, 0);
    for (int element = 0; element < spec.elements(); ++element) {
      const hmd::KbestReOut out = hmd::kbest_apply_re(build, constants, item.data.y[size_t(element)]);
      int number = 0;
      for (int layer = 0; layer < spec.layers; ++layer) {
        for (int bit = 0; bit < hmd::bits_per_symbol(mods[size_t(layer)]); ++bit, ++number) {
          llr[(size_t(element) * spec.layers + layer) * 8 + bit] = int8_t(out.llr[size_t(number)]);
        }
      }
    }
    const int32_t header[4] = {spec.elements(), spec.layers, 0, build.w.near_singular ? 1 : 0};
    file.write(reinterpret_cast<const char*>(header), sizeof(header));
    file.write(reinterpret_cast<const char*>(z.data()), std::streamsize(z.size() * 2));
    file.write(reinterpret_cast<const char*>(llr.data()), std::streamsize(llr.size()));
    if (++index % (cases.size() / 10 + 1) == 0) {
      std::printf("model_run: %zu of %zu groups searched\n", index, cases.size());
      std::fflush(stdout);
    }
  }
  std::printf("model_run: wrote %s\n", argv[2]);
  return file ? 0 : 1;
}
