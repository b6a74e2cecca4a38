// Groups file reading and writing

#pragma once

#include <cstdint>
#include <fstream>
#include <string>
#include <vector>

#include "hmd_arith.h"

namespace hmd {

template <typename T>
bool read_items(std::ifstream& in, T* items, size_t count) {
    in.read(reinterpret_cast<char*>(items), std::streamsize(count * sizeof(T)));
    return bool(in);
}

template <typename T>
void write_items(std::ofstream& out, const T* items, size_t count) {
    out.write(reinterpret_cast<const char*>(items), std::streamsize(count * sizeof(T)));
}

// Magic and group count of a groups file, as dv/scripts/gen_groups.py writes them
inline bool read_groups_start(std::ifstream& in, const char* magic, int32_t* count) {
    char found[8] = {};
    return read_items(in, found, 8) && std::string(found, 8) == std::string(magic, 8) && read_items(in, count, 1);
}

// Channel of one group from its header and interleaved estimates
inline GroupIn group_channel(const uint32_t* header, int layers, int antennas, const std::vector<int16_t>& h) {
    GroupIn group{layers, uint64_t(header[8]) | (uint64_t(header[9]) << 32), header[5], antennas, {}};
    group.h.assign(antennas, std::vector<Cx>(layers));
    for (int k = 0; k < antennas; k++) {
        for (int l = 0; l < layers; l++) {
            const size_t at = (size_t(k) * layers + l) * 2;
            group.h[k][l] = Cx{h[at], h[at + 1]};
        }
    }
    return group;
}

}  // namespace hmd
