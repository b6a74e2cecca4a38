// Bit-exact K-best run of uplink groups

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#include "groups_file.h"
#include "hmd_arith.h"

namespace {

using hmd::read_items;
using hmd::write_items;

constexpr int kNumAnt = 64;
constexpr int kHeaderWords = 16;
constexpr int kOutHeaderWords = 16;

}  // namespace

int main(int argc, char** argv) {
    if (argc != 3) {
        std::printf("usage: kbest_run GROUPS LLRS\n");
        return 2;
    }
    std::ifstream in(argv[1], std::ios::binary);
    int32_t count = 0;
    if (!hmd::read_groups_start(in, "HMDGRP1\0", &count) || count < 0) {
        std::printf("kbest_run: %s is not an uplink groups file\n", argv[1]);
        return 1;
    }
    std::ofstream out(argv[2], std::ios::binary);
    out.write("HMDKBL1\0", 8);
    write_items(out, &count, 1);

    int flagged = 0;
    uint64_t saturated = 0;
    for (int g = 0; g < count; g++) {
        uint32_t header[kHeaderWords];
        if (!read_items(in, header, kHeaderWords) || header[0] != uint32_t(kNumAnt) || header[1] < 1 ||
            header[1] > uint32_t(hmd::kKbestMaxLayers) || header[6] == 0 || header[6] > 0xFFFF) {
            std::printf("kbest_run: group %d is not a K-best group (64 antennas, 1 to %d layers, LLRS 1 to 65535)\n",
                        g, hmd::kKbestMaxLayers);
            return 1;
        }
        const int layers = int(header[1]);
        const int elements = int(header[3]);
        std::vector<int16_t> h(size_t(kNumAnt) * layers * 2);
        std::vector<int16_t> y(size_t(elements) * kNumAnt * 2);
        std::vector<uint8_t> bits(size_t(elements) * layers * 8);
        if (!read_items(in, h.data(), h.size()) || !read_items(in, y.data(), y.size()) ||
            !read_items(in, bits.data(), bits.size())) {
            std::printf("kbest_run: group %d is truncated\n", g);
            return 1;
        }

        // Build the group
        hmd::GroupIn group = hmd::group_channel(header, layers, kNumAnt, h);
        std::vector<int> mod(layers);
        int per_element = 0;
        for (int l = 0; l < layers; l++) {
            mod[l] = int((header[7] >> (2 * l)) & 3);
            per_element += hmd::bits_per_symbol(mod[l]);
        }
        const hmd::KbestOut k = hmd::kbest_build(group, mod, header[6]);
        const hmd::KbestConst c = hmd::kbest_constants(k);

        // Search every element
        std::vector<int8_t> llr(size_t(elements) * per_element);
        int32_t group_saturated = 0;
        for (int e = 0; e < elements; e++) {
            std::vector<hmd::Cx> samples(kNumAnt);
            for (int ant = 0; ant < kNumAnt; ant++) {
                const size_t at = (size_t(e) * kNumAnt + ant) * 2;
                samples[ant] = hmd::Cx{y[at], y[at + 1]};
            }
            hmd::KbestReOut res = hmd::kbest_apply_re(k, c, samples);
            group_saturated += res.saturated;
            for (int n = 0; n < per_element; n++) {
                llr[size_t(e) * per_element + n] = int8_t(res.llr[n]);
            }
        }

        int32_t record[kOutHeaderWords] = {elements, layers, per_element, k.w.near_singular ? 1 : 0,
                                           group_saturated, k.w.f, int32_t(k.s2)};
        for (int l = 0; l < hmd::kKbestMaxLayers; l++) {
            record[7 + l] = l < layers ? k.perm[l] : -1;
        }
        write_items(out, record, kOutHeaderWords);
        write_items(out, llr.data(), llr.size());
        flagged += k.w.near_singular;
        saturated += uint64_t(group_saturated);
        if ((g + 1) % 20 == 0 || g + 1 == count) {
            std::printf("kbest_run: %d of %d groups\n", g + 1, count);
        }
    }
    std::printf("kbest_run: %d groups near-singular, %llu saturated LLRs\n", flagged, (unsigned long long)saturated);
    return out ? 0 : 1;
}
