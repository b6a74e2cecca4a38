// K-best model against independent checks

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "hmd_arith.h"

namespace {

using Complex = std::complex<double>;

int failures = 0;

void check(bool ok, const std::string& what) {
    std::printf("  %-62s %s\n", what.c_str(), ok ? "ok" : "FAIL");
    if (!ok) {
        failures++;
    }
}

int64_t clip16(double x) {
    long v = std::lround(x);
    return std::min<long>(32767, std::max<long>(-32768, v));
}

// Level spacing and bits per axis, from the constellation tables
const int kSpacing[4] = {2896, 1295, 632, 314};

int axis_bits(int mod) {
    return mod + 1;
}

// Gray level of m axis bits, c0 first: n = (1 - 2 c0) (2^(m-1) - n(c1 ..))
int label_level(int m, const std::vector<int>& bits, int from = 0) {
    if (from == m - 1) {
        return 1 - 2 * bits[from];
    }
    return (1 - 2 * bits[from]) * ((1 << (m - 1 - from)) - label_level(m, bits, from + 1));
}

// Axis bits of a level, by search over the labels
std::vector<int> level_bits(int m, int level) {
    for (int code = 0; code < (1 << m); code++) {
        std::vector<int> bits(m);
        for (int i = 0; i < m; i++) {
            bits[i] = (code >> i) & 1;
        }
        if (label_level(m, bits) == level) {
            return bits;
        }
    }
    return {};
}

struct Group {
    hmd::GroupIn in;
    std::vector<int> mod;
};

// Random channel with a gain per layer, so that the sorted order moves
Group random_group(std::mt19937_64& rng, int ants, int layers, uint64_t mask, double scale,
                   uint32_t reg, const std::vector<int>& mod, bool spread) {
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    std::uniform_real_distribution<double> gain(0.3, 1.4);
    Group g;
    g.in = hmd::GroupIn{layers, mask, reg, ants, {}};
    g.in.h.assign(ants, std::vector<hmd::Cx>(layers, hmd::Cx{0, 0}));
    std::vector<double> gains(layers, 1.0);
    for (int l = 0; l < layers && spread; l++) {
        gains[l] = gain(rng);
    }
    for (int k = 0; k < ants; k++) {
        for (int l = 0; l < layers; l++) {
            g.in.h[k][l] = hmd::Cx{clip16(scale * gains[l] * normal(rng)), clip16(scale * gains[l] * normal(rng))};
        }
    }
    g.mod = mod;
    return g;
}

// Random level pair of a layer
std::array<int, 2> random_levels(std::mt19937_64& rng, int mod) {
    const int n = 1 << axis_bits(mod);
    std::uniform_int_distribution<int> pick(0, n - 1);
    return {2 * pick(rng) - (n - 1), 2 * pick(rng) - (n - 1)};
}

// Samples y = H s + noise, rounded to 16 bits
std::vector<hmd::Cx> samples(const Group& g, const std::vector<std::array<int, 2>>& lev, double noise_std,
                             std::mt19937_64& rng) {
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    std::vector<hmd::Cx> y(g.in.num_ant, hmd::Cx{0, 0});
    for (int k = 0; k < g.in.num_ant; k++) {
        Complex acc = 0.0;
        for (int l = 0; l < g.in.layers; l++) {
            Complex s(lev[l][0] * kSpacing[g.mod[l]] / 4096.0, lev[l][1] * kSpacing[g.mod[l]] / 4096.0);
            acc += Complex(double(g.in.h[k][l].re), double(g.in.h[k][l].im)) * s;
        }
        if (noise_std > 0.0) {
            acc += Complex(noise_std * normal(rng), noise_std * normal(rng));
        }
        y[k] = hmd::Cx{clip16(acc.real()), clip16(acc.imag())};
    }
    return y;
}

Complex value(const hmd::Cx& a, double frac) {
    return Complex(std::ldexp(double(a.re), -int(frac)), std::ldexp(double(a.im), -int(frac)));
}

// Sorted order against the rule, and L L^H against the permuted A
void test_factorization(std::mt19937_64& rng) {
    std::printf("sorted factorization\n");
    int groups = 0;
    int moved = 0;
    bool perm_ok = true;
    bool rule_ok = true;
    int double_agree = 0;
    int double_steps = 0;
    bool near_tie_only = true;
    double worst = 0.0;
    const int sizes[][2] = {{64, 8}, {64, 4}, {16, 8}, {16, 4}, {32, 6}, {64, 2}, {16, 1}, {64, 3}};
    for (const auto& size : sizes) {
        for (int rep = 0; rep < 40; rep++) {
            const int ants = size[0];
            const int layers = size[1];
            const uint64_t mask = ants == 64 ? ~0ull : ((1ull << ants) - 1);
            Group g = random_group(rng, ants, layers, mask, 2048.0, 4000, std::vector<int>(layers, 1), true);
            hmd::KbestOut k = hmd::kbest_build(g.in, g.mod, 256);
            groups++;

            std::vector<int> seen(layers, 0);
            for (int p : k.perm) {
                if (p >= 0 && p < layers) {
                    seen[p]++;
                }
            }
            bool identity = true;
            for (int l = 0; l < layers; l++) {
                perm_ok = perm_ok && seen[l] == 1;
                identity = identity && k.perm[l] == l;
            }
            moved += identity ? 0 : 1;
            if (!perm_ok) {
                continue;
            }

            // Integer rule on the stored columns: smallest updated diagonal, lowest layer on a tie
            for (int j = 0; j < layers; j++) {
                int best = -1;
                __int128 best_diag = 0;
                for (int u = 0; u < layers; u++) {
                    int pos = int(std::find(k.perm.begin(), k.perm.end(), u) - k.perm.begin());
                    if (pos < j) {
                        continue;
                    }
                    __int128 diag = __int128(k.w.A[u][u].re) << 16;
                    for (int c = 0; c < j; c++) {
                        diag -= __int128(k.w.L[pos][c].re) * k.w.L[pos][c].re +
                                __int128(k.w.L[pos][c].im) * k.w.L[pos][c].im;
                    }
                    if (best < 0 || diag < best_diag) {
                        best = u;
                        best_diag = diag;
                    }
                }
                rule_ok = rule_ok && best == k.perm[j];
            }

            // Double-precision Schur complements of A in the chosen order
            std::vector<std::vector<Complex>> a(layers, std::vector<Complex>(layers));
            for (int i = 0; i < layers; i++) {
                for (int j = 0; j < layers; j++) {
                    a[i][j] = i <= j ? value(k.w.A[i][j], 16) : std::conj(value(k.w.A[j][i], 16));
                }
            }
            std::vector<bool> used(layers, false);
            for (int j = 0; j < layers; j++) {
                double least = 1e300;
                int arg = -1;
                for (int u = 0; u < layers; u++) {
                    if (!used[u] && a[u][u].real() < least) {
                        least = a[u][u].real();
                        arg = u;
                    }
                }
                const int p = k.perm[j];
                double_steps++;
                if (arg == p) {
                    double_agree++;
                } else if (a[p][p].real() > least * (1.0 + 1e-3) + 1e-6) {
                    near_tie_only = false;
                }
                used[p] = true;
                Complex piv = a[p][p];
                for (int u = 0; u < layers; u++) {
                    for (int v = 0; v < layers; v++) {
                        if (!used[u] && !used[v]) {
                            a[u][v] -= a[u][p] * a[p][v] / piv;
                        }
                    }
                }
            }

            // Rebuild the permuted A from L and the pivots
            std::vector<std::vector<Complex>> lf(layers, std::vector<Complex>(layers, 0.0));
            for (int i = 0; i < layers; i++) {
                lf[i][i] = std::sqrt(std::ldexp(double(k.w.d[i]), -32));
                for (int j = 0; j < i; j++) {
                    lf[i][j] = value(k.w.L[i][j], 16);
                }
            }
            double peak = 0.0;
            for (int i = 0; i < layers; i++) {
                peak = std::max(peak, std::ldexp(double(k.w.A[i][i].re), -16));
            }
            for (int i = 0; i < layers; i++) {
                for (int j = 0; j <= i; j++) {
                    Complex sum = 0.0;
                    for (int c = 0; c <= j; c++) {
                        sum += lf[i][c] * std::conj(lf[j][c]);
                    }
                    const int u = k.perm[i];
                    const int v = k.perm[j];
                    Complex ref = u <= v ? value(k.w.A[u][v], 16) : std::conj(value(k.w.A[v][u], 16));
                    worst = std::max(worst, std::abs(sum - ref) / peak);
                }
            }
        }
    }
    std::printf("  %d groups, %d with a moved order; double-precision order agrees at %d of %d steps\n",
                groups, moved, double_agree, double_steps);
    std::printf("  worst |L L^H - P^T A P| relative to the largest diagonal: %.2e\n", worst);
    check(perm_ok, "every order is a permutation of the layers");
    check(rule_ok, "each position holds the smallest updated diagonal, lowest layer on a tie");
    check(near_tie_only, "double-precision order differs only at near ties (1e-3)");
    check(moved > groups / 2, "most groups with spread gains change the order");
    check(worst < 2e-4, "L L^H equals the permuted A within 2e-4 of full scale");
}

// Record rows decoded field by field
void test_record_rows(std::mt19937_64& rng) {
    std::printf("record rows\n");
    bool ok = true;
    bool high_zero = true;
    for (int layers = 1; layers <= 8; layers++) {
        std::vector<int> mod(layers);
        for (int l = 0; l < layers; l++) {
            mod[l] = (l * 3 + layers) % 4;
        }
        Group g = random_group(rng, 64, layers, ~0ull, 2048.0, 9000, mod, true);
        hmd::KbestOut k = hmd::kbest_build(g.in, g.mod, 256);
        std::vector<std::vector<uint32_t>> rows = hmd::kbest_record_rows(k);
        ok = ok && int(rows.size()) == layers;
        for (int l = 0; l < layers && ok; l++) {
            auto field = [&](int lsb, int width) {
                uint64_t v = 0;
                for (int b = 0; b < width; b++) {
                    v |= uint64_t((rows[l][(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
                }
                return v;
            };
            auto signed18 = [](uint64_t v) { return int64_t(v ^ 0x20000) - 0x20000; };
            for (int j = 0; j < 8; j++) {
                int64_t re = signed18(field(36 * j, 18));
                int64_t im = signed18(field(36 * j + 18, 18));
                if (j > l && j < layers) {
                    ok = ok && re == k.w.L[j][l].re && im == k.w.L[j][l].im;
                } else {
                    ok = ok && re == 0 && im == 0;
                }
            }
            ok = ok && field(288, 32) == uint64_t(k.w.d[l]);
            ok = ok && field(320, 24) == k.w.piv[l].ms && int(field(344, 5)) == k.w.piv[l].k;
            ok = ok && int(field(349, 4)) == k.perm[l] && int(field(353, 2)) == mod[k.perm[l]];
            for (int b = 355; b < 512; b++) {
                high_zero = high_zero && ((rows[l][b / 32] >> (b % 32)) & 1) == 0;
            }
        }
    }
    check(ok, "L below the diagonal, pivot, ms, k, layer and modulation per row");
    check(high_zero, "bits above the row width are zero");
}

// Search constants against their values
void test_constants(std::mt19937_64& rng) {
    std::printf("search constants\n");
    const int inverse[4] = {5793, 12955, 26546, 53430};
    bool rs_ok = true;
    bool gi_ok = true;
    bool m_ok = true;
    bool scale_ok = true;
    bool order_ok = true;
    for (int rep = 0; rep < 40; rep++) {
        const int layers = 1 + rep % 8;
        std::vector<int> mod(layers);
        for (int l = 0; l < layers; l++) {
            mod[l] = int(rng() % 4);
        }
        const uint32_t llrs = 1 + uint32_t(rng() % 65535);
        Group g = random_group(rng, 64, layers, ~0ull, 2048.0, 1000 + uint32_t(rng() % 200000), mod, true);
        hmd::KbestOut k = hmd::kbest_build(g.in, g.mod, llrs);
        hmd::KbestConst c = hmd::kbest_constants(k);
        order_ok = order_ok && c.layers == layers && int(c.level.size()) == layers;
        for (int v = 0; v < layers && order_ok; v++) {
            const int l = layers - 1 - v;
            const hmd::KbestLevelConst& lc = c.level[v];
            order_ok = order_ok && lc.layer == k.perm[l] && lc.mod == mod[k.perm[l]] && int(lc.rs.size()) == v;
            for (int u = 0; u < v; u++) {
                const int j = layers - 1 - u;
                Complex ref = std::conj(value(k.w.L[j][l], 0)) * double(kSpacing[mod[k.perm[j]]]) / 4096.0;
                rs_ok = rs_ok && std::abs(lc.rs[u].re - ref.real()) <= 0.5 && std::abs(lc.rs[u].im - ref.imag()) <= 0.5;
            }
            double gi = double(k.w.piv[l].ms) * inverse[lc.mod] / 16777216.0;
            gi_ok = gi_ok && std::abs(double(lc.gi) - gi) <= 0.5 && lc.k == k.w.piv[l].k;
            double dk2 = double(kSpacing[lc.mod]) * kSpacing[lc.mod];
            double cd = double(k.w.d[l]) * dk2;
            double cv = double(k.s2) * dk2;
            m_ok = m_ok && lc.md < 65536 && std::abs(std::ldexp(double(lc.md), lc.ed) - cd) <= std::ldexp(1.0, lc.ed - 1) + 1e-9 * cd;
            m_ok = m_ok && lc.mv < 65536 && std::abs(std::ldexp(double(lc.mv), lc.ev) - cv) <= std::ldexp(1.0, lc.ev - 1) + 1e-9 * cv;
            m_ok = m_ok && (lc.ed == 0 || lc.md >= 32768) && (lc.ev == 0 || lc.mv >= 32768);
        }
        double scale = std::ldexp(double(c.cm), -c.cs);
        double ref = double(llrs) / double(std::max<uint32_t>(k.s2, 1));
        scale_ok = scale_ok && std::abs(scale / ref - 1.0) < 2e-4;
    }
    check(order_ok, "level v holds position L-1-v, its layer and modulation");
    check(rs_ok, "Rs = conj(L) dK within half an LSB");
    check(gi_ok, "gi = ms idK / 2^24 within half an LSB");
    check(m_ok, "md and mv are 16-bit mantissas of d dK^2 and s2 dK^2");
    check(scale_ok, "cm 2^-cs equals LLRS / s2 within 2e-4");
}

struct SearchStats {
    int elements = 0;
    int sizes_bad = 0;
    int order_bad = 0;
    int level_bad = 0;
    int sign_bad = 0;
    int fired = 0;
    int bits = 0;
};

// Structure of the trace, and the LLR signs against the best candidate
void check_trace(const hmd::KbestConst& c, const hmd::KbestTrace& t, const hmd::KbestReOut& out,
                 const std::vector<int>& first_bit, SearchStats& st) {
    const int layers = c.layers;
    st.elements++;
    if (int(t.survivors.size()) != layers) {
        st.sizes_bad++;
        return;
    }
    for (int v = 0; v < layers; v++) {
        const std::vector<hmd::KbestPath>& list = t.survivors[v];
        size_t expect = 4;
        if (v > 0 && v == layers - 1) {
            expect = t.survivors[v - 1].size();
        } else if (v > 0) {
            expect = std::min<size_t>(10, 4 + 2 * (t.survivors[v - 1].size() - 1));
        }
        st.sizes_bad += list.size() != expect;
        const bool sorted_level = v < layers - 1 || layers == 1;
        for (size_t i = 0; i < list.size(); i++) {
            if (int(list[i].lev.size()) != v + 1) {
                st.level_bad++;
                continue;
            }
            const int n = 1 << axis_bits(c.level[v].mod);
            for (int axis = 0; axis < 2; axis++) {
                const int x = list[i].lev[v][axis];
                st.level_bad += (x % 2 == 0) || std::abs(x) > n - 1;
            }
            if (sorted_level && i > 0) {
                st.order_bad += list[i].ped < list[i - 1].ped;
            }
        }
    }
    if (t.final_list.size() != t.survivors[layers - 1].size()) {
        st.sizes_bad++;
        return;
    }

    // The best candidate, then signs of the bits the list decides
    const hmd::KbestPath& best = t.final_list[t.best];
    for (size_t i = 0; i < t.final_list.size(); i++) {
        st.order_bad += t.final_list[i].ped < best.ped || (t.final_list[i].ped == best.ped && int(i) < t.best);
    }
    for (int v = 0; v < layers; v++) {
        const hmd::KbestLevelConst& lc = c.level[v];
        const int m = axis_bits(lc.mod);
        for (int i = 0; i < 2 * m; i++) {
            const int axis = i % 2;
            const int bit = level_bits(m, best.lev[v][axis])[i / 2];
            bool in_list = false;
            for (const hmd::KbestPath& cand : t.final_list) {
                in_list = in_list || level_bits(m, cand.lev[v][axis])[i / 2] != bit;
            }
            st.bits++;
            if (!in_list) {
                st.fired++;
                continue;
            }
            const int llr = out.llr[first_bit[lc.layer] + i];
            st.sign_bad += bit == 0 ? llr < 0 : llr > 0;
        }
    }
}

std::vector<int> bit_offsets(const std::vector<int>& mod) {
    std::vector<int> first(mod.size() + 1, 0);
    for (size_t l = 0; l < mod.size(); l++) {
        first[l + 1] = first[l] + 2 * axis_bits(mod[l]);
    }
    return first;
}

// Noiseless elements at every modulation and layer count, in the job's layer order
void test_noiseless(std::mt19937_64& rng) {
    std::printf("noiseless elements\n");
    SearchStats st;
    int wrong_bits = 0;
    int wrong_levels = 0;
    int total_bits = 0;
    int moved = 0;
    int groups = 0;
    double yt_err = 0.0;
    double yt_pow = 0.0;
    for (int layers = 1; layers <= 8; layers++) {
        for (int pattern = 0; pattern < 5; pattern++) {
            for (int rep = 0; rep < 3; rep++) {
                std::vector<int> mod(layers);
                for (int l = 0; l < layers; l++) {
                    mod[l] = pattern < 4 ? pattern : int(rng() % 4);
                }
                const uint64_t mask = rep == 2 ? 0xFFFF0000FFFF0000ull : ~0ull;
                Group g = random_group(rng, 64, layers, mask, 1024.0, 3000, mod, true);
                hmd::KbestOut k = hmd::kbest_build(g.in, g.mod, 1024);
                hmd::KbestConst c = hmd::kbest_constants(k);
                groups++;
                bool identity = true;
                for (int l = 0; l < layers; l++) {
                    identity = identity && k.perm[l] == l;
                }
                moved += !identity;
                const std::vector<int> first = bit_offsets(mod);
                for (int e = 0; e < 40; e++) {
                    std::vector<std::array<int, 2>> lev(layers);
                    for (int l = 0; l < layers; l++) {
                        lev[l] = random_levels(rng, mod[l]);
                    }
                    std::vector<hmd::Cx> y = samples(g, lev, 0.0, rng);
                    hmd::KbestTrace t;
                    hmd::KbestReOut out = hmd::kbest_apply_re(k, c, y, &t);
                    check_trace(c, t, out, first, st);

                    // The apply output against R P^T s
                    for (int l = 0; l < layers; l++) {
                        Complex ref = std::sqrt(std::ldexp(double(k.w.d[l]), -32)) *
                                      Complex(lev[k.perm[l]][0], lev[k.perm[l]][1]) * double(kSpacing[mod[k.perm[l]]]);
                        for (int j = l + 1; j < layers; j++) {
                            ref += std::conj(value(k.w.L[j][l], 16)) *
                                   Complex(lev[k.perm[j]][0], lev[k.perm[j]][1]) * double(kSpacing[mod[k.perm[j]]]);
                        }
                        yt_err += std::norm(value(out.yt[l], 0) - ref);
                        yt_pow += std::norm(ref);
                    }

                    // Bits of every layer from the LLR signs and from the best candidate
                    if (int(out.llr.size()) != first[layers]) {
                        wrong_bits++;
                        continue;
                    }
                    const hmd::KbestPath& best = t.final_list[t.best];
                    for (int l = 0; l < layers; l++) {
                        const int m = axis_bits(mod[l]);
                        const int v = layers - 1 - int(std::find(k.perm.begin(), k.perm.end(), l) - k.perm.begin());
                        wrong_levels += best.lev[v][0] != lev[l][0] || best.lev[v][1] != lev[l][1];
                        const std::vector<int> bi = level_bits(m, lev[l][0]);
                        const std::vector<int> bq = level_bits(m, lev[l][1]);
                        for (int i = 0; i < 2 * m; i++) {
                            const int bit = i % 2 == 0 ? bi[i / 2] : bq[i / 2];
                            const int llr = out.llr[first[l] + i];
                            wrong_bits += bit == 0 ? llr <= 0 : llr >= 0;
                            total_bits++;
                        }
                    }
                }
            }
        }
    }
    std::printf("  %d groups (%d with a moved order), %d elements, %d bits\n", groups, moved, st.elements, total_bits);
    std::printf("  apply output against R P^T s: %.1f dB\n", 10.0 * std::log10(yt_err / yt_pow));
    std::printf("  counter-hypothesis formed from the best candidate for %d of %d bits\n", st.fired, st.bits);
    check(10.0 * std::log10(yt_err / yt_pow) < -40.0, "apply output equals R P^T s within -40 dB");
    check(wrong_levels == 0, "best candidate holds the sent levels of every layer");
    check(wrong_bits == 0, "every LLR has the sign of the sent bit, in the job's layer order");
    check(moved > groups / 2, "most groups search in a moved order");
    check(st.sizes_bad == 0, "list sizes 4, 10, ..., and the final list as the last survivors");
    check(st.order_bad == 0, "kept lists ascend by PED and the best is the first smallest");
    check(st.level_bad == 0, "every level is odd and within the constellation");
    check(st.sign_bad == 0, "LLRs decided by the list have the best candidate's sign");
    check(st.fired > 0, "the counter-hypothesis from the best candidate is exercised");
}

// Exact per-axis max-log demapper on b for one layer, in double precision
struct AxisRef {
    std::vector<double> llr;
};

AxisRef axis_demap(int mod, double bi, double bq, double d, double s2, double llrs) {
    const int m = axis_bits(mod);
    const int n = 1 << m;
    const double dk = kSpacing[mod] / 4096.0;
    AxisRef ref;
    for (int i = 0; i < 2 * m; i++) {
        const double b = i % 2 == 0 ? bi : bq;
        double best[2] = {1e300, 1e300};
        for (int level = -(n - 1); level <= n - 1; level += 2) {
            const int bit = level_bits(m, level)[i / 2];
            const double metric = d * (b - level) * (b - level) - s2 * level * level;
            best[bit] = std::min(best[bit], metric);
        }
        ref.llr.push_back((best[1] - best[0]) * dk * dk / s2 * llrs / 256.0);
    }
    return ref;
}

void test_one_layer(std::mt19937_64& rng) {
    std::printf("one layer against a per-axis max-log demapper\n");
    for (int mod = 0; mod < 4; mod++) {
        SearchStats st;
        int compared = 0;
        int close = 0;
        int sat_bad = 0;
        int saturated = 0;
        double worst = 0.0;
        for (int gidx = 0; gidx < 20; gidx++) {
            // Post-combining SNR of 2 to 22 dB
            const int ants = gidx % 2 ? 16 : 64;
            const double snr_db = 2.0 + 5.0 * mod + (gidx % 5) - 10.0 * std::log10(double(ants));
            const double scale = 1024.0;
            const uint64_t mask = ants == 64 ? ~0ull : 0xFFFFull;
            const double noise = scale * std::sqrt(1.0 / std::pow(10.0, snr_db / 10.0));
            const uint32_t reg = uint32_t(std::lround(noise * noise));
            const uint32_t llrs = (64u * (1 + gidx % 4) >> (mod / 2)) << (gidx >= 15 ? 3 : 0);
            Group g = random_group(rng, ants, 1, mask, scale, reg, {mod}, false);
            hmd::KbestOut k = hmd::kbest_build(g.in, g.mod, llrs);
            hmd::KbestConst c = hmd::kbest_constants(k);
            const std::vector<int> first = bit_offsets({mod});
            for (int e = 0; e < 300; e++) {
                std::vector<std::array<int, 2>> lev = {random_levels(rng, mod)};
                std::vector<hmd::Cx> y = samples(g, lev, noise, rng);
                hmd::KbestTrace t;
                hmd::KbestReOut out = hmd::kbest_apply_re(k, c, y, &t);
                check_trace(c, t, out, first, st);

                // Estimate in level units from the apply output
                const double root = std::sqrt(double(k.w.d[0]));
                const double bi = double(out.yt[0].re) * 65536.0 / (root * kSpacing[mod]);
                const double bq = double(out.yt[0].im) * 65536.0 / (root * kSpacing[mod]);
                AxisRef ref = axis_demap(mod, bi, bq, double(k.w.d[0]), double(k.s2), double(llrs));
                int low = 0;
                int high = 0;
                for (size_t i = 0; i < ref.llr.size(); i++) {
                    const double r = ref.llr[i];
                    const int llr = out.llr[i];
                    high += std::abs(r) > 124.0;
                    low += std::abs(r) > 130.0;
                    if (std::abs(r) < 120.0) {
                        compared++;
                        const double err = std::abs(llr - r);
                        worst = std::max(worst, err);
                        close += err <= 1.0 + 0.01 * std::abs(r);
                    }
                }
                saturated += out.saturated;
                sat_bad += out.saturated < low || out.saturated > high;
            }
        }
        std::printf("  mod %d: %d of %d LLRs within 1 LSB + 1%%, worst %.1f; %d saturated; counter-hypothesis %d of %d bits\n",
                    mod, close, compared, worst, saturated, st.fired, st.bits);
        check(compared > st.bits / 2 && close >= compared - compared / 200, "  mod " + std::to_string(mod) + " LLRs match the demapper (99.5%)");
        check(sat_bad == 0 && saturated > 0,
              "  mod " + std::to_string(mod) + " saturated count brackets the demapper's");
        check(st.sizes_bad == 0 && st.order_bad == 0 && st.level_bad == 0 && st.sign_bad == 0,
              "  mod " + std::to_string(mod) + " list of four in ascending order");
        if (mod > 0) {
            check(st.fired > 0, "  mod " + std::to_string(mod) + " counter-hypothesis exercised");
        }
    }
}

// Saturation at zero regularization and at the smallest scale
void test_saturation(std::mt19937_64& rng) {
    std::printf("LLR saturation\n");
    int all_sat_bad = 0;
    int none_sat_bad = 0;
    int bits_zero = 0;
    int bits_small = 0;
    for (int layers = 1; layers <= 8; layers++) {
        std::vector<int> mod(layers);
        for (int l = 0; l < layers; l++) {
            mod[l] = (l + layers) % 4;
        }
        const std::vector<int> first = bit_offsets(mod);
        Group g = random_group(rng, 64, layers, ~0ull, 1024.0, 0, mod, true);
        hmd::KbestOut k = hmd::kbest_build(g.in, g.mod, 256);
        hmd::KbestConst c = hmd::kbest_constants(k);
        Group h = g;
        h.in.reg = 100000;
        hmd::KbestOut ks = hmd::kbest_build(h.in, h.mod, 1);
        hmd::KbestConst cs = hmd::kbest_constants(ks);
        for (int e = 0; e < 50; e++) {
            std::vector<std::array<int, 2>> lev(layers);
            for (int l = 0; l < layers; l++) {
                lev[l] = random_levels(rng, mod[l]);
            }
            std::vector<hmd::Cx> y = samples(g, lev, 30.0, rng);
            hmd::KbestReOut out = hmd::kbest_apply_re(k, c, y);
            int full = 0;
            for (int v : out.llr) {
                full += std::abs(v) == 127;
            }
            all_sat_bad += out.saturated != first[layers] || full != first[layers];
            bits_zero += first[layers];

            hmd::KbestReOut small = hmd::kbest_apply_re(ks, cs, y);
            int peak = 0;
            for (int v : small.llr) {
                peak = std::max(peak, std::abs(v));
            }
            none_sat_bad += small.saturated != 0 || peak >= 127;
            bits_small += first[layers];
        }
    }
    std::printf("  %d LLRs at zero regularization, %d at LLRS = 1/256\n", bits_zero, bits_small);
    check(all_sat_bad == 0, "zero regularization saturates and counts every LLR");
    check(none_sat_bad == 0, "the smallest LLR scale saturates none");
}

}  // namespace

int main() {
    std::mt19937_64 rng(1517);
    test_factorization(rng);
    test_record_rows(rng);
    test_constants(rng);
    test_noiseless(rng);
    test_one_layer(rng);
    test_saturation(rng);
    std::printf("%s: %d failure(s)\n", failures ? "FAILED" : "passed", failures);
    return failures ? 1 : 0;
}
