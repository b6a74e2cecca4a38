// Model run of downlink groups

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
constexpr int kLanes = 16;
constexpr int kHeaderWords = 24;

}  // namespace

int main(int argc, char** argv) {
    if (argc != 3) {
        std::printf("usage: precode_run downlink.groups tx.bin\n");
        return 2;
    }
    std::ifstream in(argv[1], std::ios::binary);
    int32_t count = 0;
    if (!hmd::read_groups_start(in, "HMDDLG1\0", &count)) {
        std::printf("precode_run: %s is not a downlink groups file\n", argv[1]);
        return 1;
    }
    std::ofstream out(argv[2], std::ios::binary);
    out.write("HMDTXO1\0", 8);
    write_items(out, &count, 1);

    int flagged = 0;
    uint64_t saturated = 0;
    for (int g = 0; g < count; g++) {
        uint32_t header[kHeaderWords];
        if (!read_items(in, header, kHeaderWords) || header[0] != uint32_t(kNumAnt) || header[1] < 1 ||
            header[1] > uint32_t(kLanes)) {
            std::printf("precode_run: bad header of group %d\n", g);
            return 1;
        }
        const int layers = int(header[1]);
        const int elements = int(header[3]);
        std::vector<int16_t> h(size_t(kNumAnt) * layers * 2);
        std::vector<int16_t> s(size_t(elements) * kLanes * 2);
        std::vector<uint8_t> bits(size_t(elements) * layers * 8);
        if (!read_items(in, h.data(), h.size()) || !read_items(in, s.data(), s.size()) ||
            !read_items(in, bits.data(), bits.size())) {
            std::printf("precode_run: group %d is truncated\n", g);
            return 1;
        }

        // Weights of the group
        hmd::GroupIn group = hmd::group_channel(header, layers, kNumAnt, h);
        std::vector<uint32_t> power(layers);
        for (int l = 0; l < layers; l++) {
            power[l] = (header[16 + l / 2] >> (16 * (l % 2))) & 0xFFFF;
        }
        hmd::PrecodeOut p = hmd::precode_build(group, power);
        const int32_t flag[2] = {elements, p.near_singular ? 1 : 0};
        write_items(out, flag, 2);
        flagged += p.near_singular;

        // Antenna samples of every element
        std::vector<int16_t> tx(size_t(kNumAnt) * 2);
        for (int e = 0; e < elements; e++) {
            std::vector<hmd::Cx> symbols(kLanes);
            for (int l = 0; l < kLanes; l++) {
                const size_t at = (size_t(e) * kLanes + l) * 2;
                symbols[l] = hmd::Cx{s[at], s[at + 1]};
            }
            hmd::TxOut res = hmd::apply_tx(p, symbols);
            saturated += uint64_t(res.saturated);
            for (int k = 0; k < kNumAnt; k++) {
                tx[2 * k] = int16_t(res.tx[k].re);
                tx[2 * k + 1] = int16_t(res.tx[k].im);
            }
            write_items(out, tx.data(), tx.size());
        }
        if ((g + 1) % 20 == 0 || g + 1 == count) {
            std::printf("precode_run: %d of %d groups\n", g + 1, count);
        }
    }
    std::printf("precode_run: %d groups near-singular, %llu saturated parts\n", flagged,
                (unsigned long long)saturated);
    return out ? 0 : 1;
}
