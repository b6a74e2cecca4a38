// Pivot residue of copied columns

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "hmd_arith.h"
#include "stimulus.h"

namespace {

using Complex = std::complex<double>;

enum Kind { kExact, kScaled, kRotated, kScaledRotated, kKinds };
const char* kKindName[kKinds] = {"exact copy", "scaled copy", "phase-rotated copy", "scaled and rotated copy"};

// Scale buckets of scaled copies, by log2 of the factor
constexpr int kBuckets = 7;
const char* kBucketName[kBuckets] = {"1/16 to 1/8", "1/8 to 1/4", "1/4 to 1/2", "1/2 to 1", "1 to 2",
                                     "2 to 4", "exactly 1"};

struct Tally {
    std::vector<double> ratios;
    int unflagged = 0;
    double worst = 0.0;
    std::string worst_case;
    std::vector<std::string> misses;
    double worst_relative = -1.0;

    // relative: 2^-10 of the column's diagonal is at or above the floor
    void add(double ratio, bool flagged, bool relative, const std::string& what) {
        if (relative) {
            worst_relative = std::max(worst_relative, ratio);
        }
        if (ratios.empty() || ratio > worst) {
            worst = ratio;
            worst_case = what;
        }
        ratios.push_back(ratio);
        if (!flagged) {
            unflagged++;
            misses.push_back(what);
        }
    }
};

int16_t clip16(double x) {
    return int16_t(std::min(32767.0, std::max(-32768.0, std::round(x))));
}

double log2_or_floor(double x) {
    return x > 0.0 ? std::log2(x) : -99.0;
}

std::string power_of_two(double x) {
    char text[32];
    if (x <= 0.0) {
        return "<=0";
    }
    std::snprintf(text, sizeof(text), "2^%.2f", std::log2(x));
    return text;
}

void print_tally(const char* name, const Tally& t, bool list_misses) {
    if (t.ratios.empty()) {
        return;
    }
    std::vector<double> sorted = t.ratios;
    std::sort(sorted.begin(), sorted.end());
    const size_t n = sorted.size();
    const size_t negative = size_t(std::count_if(sorted.begin(), sorted.end(), [](double r) { return r <= 0.0; }));
    std::printf("  %-24s %5zu copies, %4.1f%% <= 0, median %s, 99%% %s, 99.9%% %s, worst %s, "
                "worst above the floor %s, %d not flagged\n",
                name, n, 100.0 * double(negative) / double(n), power_of_two(sorted[n / 2]).c_str(),
                power_of_two(sorted[n * 99 / 100]).c_str(), power_of_two(sorted[n * 999 / 1000]).c_str(),
                power_of_two(t.worst).c_str(), power_of_two(t.worst_relative).c_str(), t.unflagged);
    if (list_misses) {
        for (size_t i = 0; i < t.misses.size() && i < 12; i++) {
            std::printf("      not flagged: %s\n", t.misses[i].c_str());
        }
    }
}

// Copies of earlier columns at zero regularization
int random_copies(int trials, uint64_t seed) {
    std::mt19937_64 rng(seed);
    std::normal_distribution<double> normal(0.0, 2048.0 / std::sqrt(2.0));
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    Tally kind[kKinds];
    Tally bucket[kBuckets];
    int zero_columns = 0;
    int zero_unflagged = 0;
    int left_out = 0;

    for (int trial = 0; trial < trials; trial++) {
        const int antennas = 8 + int(rng() % 57);
        const int layers = 2 + int(rng() % std::min(15, antennas - 1));
        uint64_t mask = 0;
        std::vector<int> order(64);
        for (int k = 0; k < 64; k++) {
            order[k] = k;
        }
        std::shuffle(order.begin(), order.end(), rng);
        for (int k = 0; k < antennas; k++) {
            mask |= uint64_t(1) << order[k];
        }

        hmd::GroupIn in{layers, mask, 0, 64, {}};
        std::vector<std::vector<Complex>> h(64, std::vector<Complex>(layers, 0.0));
        for (int k = 0; k < 64; k++) {
            for (int l = 0; l < layers; l++) {
                h[k][l] = Complex(normal(rng), normal(rng));
            }
        }

        // One to three copies, each of a random earlier column
        const int copies = 1 + int(rng() % std::min(3, layers - 1));
        std::vector<int> target(layers, -1);
        std::vector<Kind> kinds(layers, kExact);
        std::vector<double> factors(layers, 1.0);
        std::vector<bool> source(layers, false);
        for (int c = 0; c < copies; c++) {
            int j = 1 + int(rng() % (layers - 1));
            int i = int(rng() % j);
            // A column read as a source is never overwritten afterwards
            if (target[j] >= 0 || source[j]) {
                continue;
            }
            Kind k = Kind(rng() % kKinds);
            double scale = (k == kScaled || k == kScaledRotated) ? std::exp2(-4.0 + 6.0 * unit(rng)) : 1.0;
            double angle = (k == kRotated || k == kScaledRotated) ? 2.0 * M_PI * unit(rng) : 0.0;
            for (int a = 0; a < 64; a++) {
                h[a][j] = h[a][i] * std::polar(scale, angle);
            }
            target[j] = i;
            source[i] = true;
            kinds[j] = k;
            factors[j] = scale;
        }

        // A zero column in one trial of eight
        int zero = -1;
        if (rng() % 8 == 0) {
            zero = 1 + int(rng() % (layers - 1));
            if (target[zero] < 0 && !source[zero]) {
                for (int a = 0; a < 64; a++) {
                    h[a][zero] = 0.0;
                }
            } else {
                zero = -1;
            }
        }

        // A copy clipped to 16 bits is no longer a copy, so it is left out
        std::vector<bool> clipped(layers, false);
        for (int l = 0; l < layers; l++) {
            for (int k = 0; k < 64; k++) {
                clipped[l] = clipped[l] || std::abs(h[k][l].real()) > 32767.0 || std::abs(h[k][l].imag()) > 32767.0;
            }
        }

        in.h.assign(64, std::vector<hmd::Cx>(layers, hmd::Cx{0, 0}));
        for (int k = 0; k < 64; k++) {
            for (int l = 0; l < layers; l++) {
                in.h[k][l] = hmd::Cx{clip16(h[k][l].real()), clip16(h[k][l].imag())};
            }
        }
        hmd::WeightOut w = hmd::gram_stage(in);
        hmd::cholesky_stage(w);

        for (int j = 1; j < layers; j++) {
            const int64_t diag = w.A[j][j].re;
            const bool flagged = w.residue[j] < hmd::pivot_threshold(diag);
            if (j == zero) {
                zero_columns++;
                zero_unflagged += flagged ? 0 : 1;
                continue;
            }
            if (target[j] < 0) {
                continue;
            }
            if (clipped[j] || clipped[target[j]]) {
                left_out++;
                continue;
            }
            const double ratio = double(w.residue[j]) / (double(diag) * 65536.0);
            char what[200];
            int64_t peak = 0;
            for (int l = 0; l < layers; l++) {
                peak = std::max<int64_t>(peak, w.A[l][l].re);
            }
            std::snprintf(what, sizeof(what),
                          "trial %d, %d antennas, %d layers, column %d copies %d, factor %.4f, A[j][j] %lld of "
                          "peak %lld, residue %lld, ratio 2^%.2f",
                          trial, antennas, layers, j, target[j], factors[j], (long long)diag, (long long)peak,
                          (long long)w.residue[j], log2_or_floor(ratio));
            const bool relative = hmd::pivot_threshold(diag) > hmd::pivot_threshold(0);
            kind[kinds[j]].add(ratio, flagged, relative, what);
            if (kinds[j] == kScaled || kinds[j] == kScaledRotated) {
                int b = std::min(5, std::max(0, int(std::floor(std::log2(factors[j]))) + 4));
                bucket[b].add(ratio, flagged, relative, what);
            } else {
                bucket[6].add(ratio, flagged, relative, what);
            }
        }
    }

    std::printf("copied columns at zero regularization, %d channels, 8 to 64 antennas, 2 to 16 layers\n",
                trials);
    int unflagged = zero_unflagged;
    for (int k = 0; k < kKinds; k++) {
        print_tally(kKindName[k], kind[k], true);
        unflagged += kind[k].unflagged;
    }
    std::printf("  by scale factor of the copy\n");
    for (int b = 0; b < kBuckets; b++) {
        print_tally(kBucketName[b], bucket[b], false);
    }
    std::printf("  zero columns: %d, %d not flagged\n", zero_columns, zero_unflagged);
    std::printf("  copies left out because 16-bit clipping broke them: %d\n", left_out);
    std::printf("  threshold: 2^-10 of A[j][j], floor %lld at F=32\n",
                (long long)hmd::pivot_threshold(0));
    return unflagged;
}

// Smallest pivot ratio of the accuracy groups
bool accuracy_groups(const std::string& path) {
    std::vector<tb::CaseGroup> groups;
    std::string error;
    if (!tb::load_groups(path, &groups, &error)) {
        std::printf("%s\n", error.c_str());
        return false;
    }
    double smallest = 1e9;
    std::string where;
    int flagged_groups = 0;
    std::vector<double> by_column(16, 1e9);
    for (size_t g = 0; g < groups.size(); g++) {
        const tb::CaseGroup& item = groups[g];
        hmd::GroupIn in{item.spec.layers, item.spec.mask, item.spec.reg, 64, item.data.h};
        hmd::WeightOut w = hmd::gram_stage(in);
        hmd::cholesky_stage(w);
        flagged_groups += w.near_singular ? 1 : 0;
        for (int j = 0; j < item.spec.layers; j++) {
            double ratio = double(w.residue[j]) / (double(w.A[j][j].re) * 65536.0);
            by_column[j] = std::min(by_column[j], ratio);
            if (ratio < smallest) {
                smallest = ratio;
                where = "group " + std::to_string(g) + " column " + std::to_string(j) + ", SNR " +
                        std::to_string(int(item.data.snr_db)) + " dB";
            }
        }
    }
    std::printf("%zu accuracy groups: smallest pivot ratio %.4f (2^%.2f) at %s, %d groups flagged\n",
                groups.size(), smallest, std::log2(smallest), where.c_str(), flagged_groups);
    std::printf("  smallest ratio by column:");
    for (int j = 0; j < 16; j++) {
        std::printf(" %.3f", by_column[j]);
    }
    std::printf("\n");
    return flagged_groups == 0 && !groups.empty();
}

}  // namespace

int main(int argc, char** argv) {
    int unflagged = random_copies(20000, 77);
    bool regular = argc > 1 ? accuracy_groups(argv[1]) : true;
    if (argc <= 1) {
        std::printf("no accuracy groups given\n");
        regular = false;
    }
    std::printf("%d copied or zero columns not flagged, accuracy groups %s\n", unflagged,
                regular ? "clear" : "flagged or missing");
    return unflagged == 0 && regular ? 0 : 1;
}
