// Arithmetic model against double precision

#include <cmath>
#include <complex>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "hmd_arith.h"

namespace {

using Complex = std::complex<double>;
using Matrix = std::vector<std::vector<Complex>>;

int failures = 0;

void check(bool ok, const std::string& what) {
    std::printf("  %-58s %s\n", what.c_str(), ok ? "ok" : "FAIL");
    if (!ok) {
        failures++;
    }
}

double to_db(double x) {
    return 10.0 * std::log10(std::max(x, 1e-300));
}

Complex to_complex(const hmd::Cx& a) {
    return Complex(double(a.re), double(a.im));
}

// Invert a Hermitian positive definite matrix by Gauss-Jordan
Matrix invert(Matrix a) {
    const int n = int(a.size());
    Matrix inv(n, std::vector<Complex>(n, 0.0));
    for (int i = 0; i < n; i++) {
        inv[i][i] = 1.0;
    }
    for (int col = 0; col < n; col++) {
        int pivot = col;
        for (int r = col + 1; r < n; r++) {
            if (std::abs(a[r][col]) > std::abs(a[pivot][col])) {
                pivot = r;
            }
        }
        std::swap(a[col], a[pivot]);
        std::swap(inv[col], inv[pivot]);
        Complex scale = 1.0 / a[col][col];
        for (int c = 0; c < n; c++) {
            a[col][c] *= scale;
            inv[col][c] *= scale;
        }
        for (int r = 0; r < n; r++) {
            if (r != col && a[r][col] != 0.0) {
                Complex factor = a[r][col];
                for (int c = 0; c < n; c++) {
                    a[r][c] -= factor * a[col][c];
                    inv[r][c] -= factor * inv[col][c];
                }
            }
        }
    }
    return inv;
}

int64_t clip16(double x) {
    long v = std::lround(x);
    return std::min<long>(32767, std::max<long>(-32768, v));
}

// Reciprocal unit
void test_recip() {
    std::printf("reciprocal and inverse square root\n");

    hmd::RecipOut zero = hmd::recip(0);
    check(zero.zero && zero.k == 0 && zero.mr == 0xFFFFFF && zero.ms == 0xFFFFFF, "zero input");

    // Check the exponent at range edges
    bool k_ok = true;
    std::mt19937_64 rng(11);
    std::vector<uint32_t> values = {1, 2, 3, 4, 8, 9, 0x7FFFFFFFu, 0x80000000u, 0x80000001u, 0xFFFFFFFFu};
    for (int i = 0; i < 100000; i++) {
        values.push_back(uint32_t(rng() >> (32 + rng() % 32)) | 1u);
    }
    double worst_r = 0.0;
    double worst_s = 0.0;
    for (uint32_t v : values) {
        hmd::RecipOut r = hmd::recip(v);
        double x = double(v) / std::ldexp(1.0, 2 * r.k);
        k_ok = k_ok && !r.zero && r.k >= 0 && r.k <= 16 && x > 0.5 && x <= 2.0;
        double approx_r = std::ldexp(double(r.mr), -22 - 2 * r.k);
        double approx_s = std::ldexp(double(r.ms), -22 - r.k);
        worst_r = std::max(worst_r, std::abs(approx_r * v - 1.0));
        worst_s = std::max(worst_s, std::abs(approx_s * std::sqrt(double(v)) - 1.0));
    }
    check(k_ok, "exponent normalizes every input into (0.5, 2]");
    std::printf("  worst relative error over %zu inputs: 1/v %.2e, 1/sqrt(v) %.2e\n",
                values.size(), worst_r, worst_s);
    check(worst_r < 1e-4 && worst_s < 1e-4, "relative error below 1e-4 over the full input range");

    // Sweep the normalized range; v = xi exactly when k = 11
    double sum_r = 0.0;
    double sum_s = 0.0;
    uint64_t count = 0;
    bool sweep_k = true;
    for (uint32_t v = (1u << 21) + 1; v <= (1u << 23); v++) {
        hmd::RecipOut r = hmd::recip(v);
        sweep_k = sweep_k && r.k == 11;
        double x = std::ldexp(double(v), -22);
        double er = std::ldexp(double(r.mr), -22) - 1.0 / x;
        double es = std::ldexp(double(r.ms), -22) - 1.0 / std::sqrt(x);
        sum_r += er * er;
        sum_s += es * es;
        count++;
    }
    double mse_r = to_db(sum_r / count);
    double mse_s = to_db(sum_s / count);
    check(sweep_k, "exponent 11 across the normalized sweep");
    std::printf("  MSE over %llu normalized inputs: 1/x %.1f dB, 1/sqrt(x) %.1f dB\n",
                (unsigned long long)count, mse_r, mse_s);
    check(mse_r <= -78.0, "reciprocal MSE at or below -78 dB");
    check(mse_s <= -82.0, "inverse square root MSE at or below -82 dB");
}

struct Scenario {
    std::string name;
    int num_ant;
    int layers;
    uint64_t mask;
    double snr_db;
    int groups;
    int mod;
    uint32_t llr_scale;
};

struct Errors {
    double w_num = 0.0;
    double w_den = 0.0;
    double z_num = 0.0;
    double z_den = 0.0;
    double dd_worst = 0.0;
    double llr_abs = 0.0;
    int llr_count = 0;
    int llr_worst = 0;
    int sat_mismatch = 0;
    int exact_mismatch = 0;
    int symbol_mismatch = 0;
    bool gram_exact = true;
    bool flag_clear = true;
};

// LLRs of one element rebuilt from z with the integer formulas
bool llr_stage_matches(const hmd::ReOut& out, const std::vector<hmd::LayerParams>& params, int mod,
                       int layers) {
    static const double kPower[4] = {2.0, 10.0, 42.0, 170.0};
    const int m = mod + 1;
    const int64_t spacing = std::llround(4096.0 / std::sqrt(kPower[mod]));
    std::vector<int64_t> position(1u << m);
    for (unsigned code = 0; code < position.size(); code++) {
        int n = 0;
        for (int i = m - 1; i >= 0; i--) {
            int sign = 1 - 2 * int((code >> i) & 1);
            n = i == m - 1 ? sign : sign * ((1 << (m - 1 - i)) - n);
        }
        position[code] = n * spacing;
    }
    int saturated = 0;
    size_t index = 0;
    for (int l = 0; l < layers; l++) {
        for (int i = 0; i < 2 * m; i++) {
            int64_t part = i % 2 == 0 ? out.z[l].re : out.z[l].im;
            int64_t best[2] = {INT64_MAX, INT64_MAX};
            for (unsigned code = 0; code < position.size(); code++) {
                int64_t diff = part - position[code];
                int bit = (code >> (i / 2)) & 1;
                best[bit] = std::min(best[bit], diff * diff);
            }
            // Round half up, then floor toward minus infinity
            const int shift = params[l].cs;
            const hmd::Wide unit = hmd::Wide(1) << shift;
            hmd::Wide scaled = hmd::Wide(best[1] - best[0]) * params[l].cm + unit / 2;
            hmd::Wide value = scaled >= 0 ? scaled / unit : -((-scaled + unit - 1) / unit);
            if (value > 127 || value < -127) {
                saturated++;
                value = value > 0 ? 127 : -127;
            }
            if (index >= out.llr.size() || out.llr[index++] != int(value)) {
                return false;
            }
        }
    }
    return index == out.llr.size() && saturated == out.saturated;
}

// One scenario of random Rayleigh groups
void run_scenario(const Scenario& sc, std::mt19937_64& rng) {
    const double scale = 2048.0;
    const double sigma2 = scale * scale / std::pow(10.0, sc.snr_db / 10.0);
    const uint32_t reg = uint32_t(std::lround(sigma2));
    const uint32_t llrs = sc.llr_scale;
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    std::uniform_int_distribution<unsigned> pick(0, 255);
    Errors err;

    for (int g = 0; g < sc.groups; g++) {
        hmd::GroupIn in{sc.layers, sc.mask, reg, sc.num_ant, {}};
        in.h.assign(sc.num_ant, std::vector<hmd::Cx>(sc.layers, hmd::Cx{0, 0}));
        Matrix h(sc.num_ant, std::vector<Complex>(sc.layers, 0.0));
        for (int k = 0; k < sc.num_ant; k++) {
            for (int l = 0; l < sc.layers; l++) {
                in.h[k][l] = hmd::Cx{clip16(scale * normal(rng)), clip16(scale * normal(rng))};
                if ((sc.mask >> k) & 1) {
                    h[k][l] = to_complex(in.h[k][l]);
                }
            }
        }

        hmd::WeightOut w = hmd::weight_build(in);
        err.flag_clear = err.flag_clear && !w.near_singular;

        // Double-precision MMSE
        Matrix gram(sc.layers, std::vector<Complex>(sc.layers, 0.0));
        for (int i = 0; i < sc.layers; i++) {
            for (int j = 0; j < sc.layers; j++) {
                for (int k = 0; k < sc.num_ant; k++) {
                    gram[i][j] += std::conj(h[k][i]) * h[k][j];
                }
            }
            gram[i][i] += double(reg);
        }
        for (int i = 0; i < sc.layers; i++) {
            for (int j = i; j < sc.layers; j++) {
                err.gram_exact = err.gram_exact && to_complex(w.G[i][j]) == gram[i][j];
            }
        }
        Matrix ginv = invert(gram);
        Matrix wt(sc.layers, std::vector<Complex>(sc.num_ant, 0.0));
        for (int l = 0; l < sc.layers; l++) {
            for (int k = 0; k < sc.num_ant; k++) {
                for (int m = 0; m < sc.layers; m++) {
                    wt[l][k] += ginv[l][m] * std::conj(h[k][m]);
                }
            }
        }

        // Stored weights in value terms
        for (int l = 0; l < sc.layers; l++) {
            for (int k = 0; k < sc.num_ant; k++) {
                if ((sc.mask >> k) & 1) {
                    Complex model = to_complex(w.Wm[l][k]) * std::ldexp(1.0, w.e[l] - w.f - 23);
                    err.w_num += std::norm(model - wt[l][k]);
                    err.w_den += std::norm(wt[l][k]);
                }
            }
        }

        // Diagonal of the inverse in the units of A
        std::vector<hmd::LayerParams> params;
        std::vector<double> mu_true(sc.layers);
        for (int l = 0; l < sc.layers; l++) {
            double dd_true = ginv[l][l].real() * std::ldexp(1.0, 2 * w.f + 32);
            err.dd_worst = std::max(err.dd_worst, std::abs(w.dd[l] / dd_true - 1.0));
            params.push_back(hmd::layer_params(w.dd[l], w.f, reg, llrs));
            mu_true[l] = 1.0 - double(reg) * ginv[l][l].real();
        }

        // Resource elements
        const std::vector<int> mods(sc.layers, sc.mod);
        const int bits = hmd::bits_per_symbol(sc.mod) / 2;
        const double norm = std::sqrt(sc.mod == 0 ? 2.0 : sc.mod == 1 ? 10.0 : sc.mod == 2 ? 42.0 : 170.0);
        for (int re = 0; re < 168; re++) {
            std::vector<Complex> x(sc.layers);
            for (int l = 0; l < sc.layers; l++) {
                unsigned code_i = pick(rng) & ((1u << bits) - 1);
                unsigned code_q = pick(rng) & ((1u << bits) - 1);
                x[l] = Complex(hmd::gray_level(bits, code_i), hmd::gray_level(bits, code_q)) / norm;
            }
            std::vector<hmd::Cx> y(sc.num_ant);
            std::vector<Complex> yd(sc.num_ant, 0.0);
            for (int k = 0; k < sc.num_ant; k++) {
                Complex sum = 0.0;
                for (int l = 0; l < sc.layers; l++) {
                    sum += to_complex(in.h[k][l]) * x[l];
                }
                sum += std::sqrt(sigma2) * Complex(normal(rng), normal(rng));
                y[k] = hmd::Cx{clip16(sum.real()), clip16(sum.imag())};
                if ((sc.mask >> k) & 1) {
                    yd[k] = to_complex(y[k]);
                }
            }

            hmd::ReOut out = hmd::apply_re(w, params, mods, false, y);
            hmd::ReOut symbols = hmd::apply_re(w, params, mods, true, y);
            bool same = symbols.llr.empty() && symbols.saturated == 0;
            for (int l = 0; l < sc.layers; l++) {
                same = same && symbols.z[l].re == out.z[l].re && symbols.z[l].im == out.z[l].im;
            }
            err.symbol_mismatch += !same;
            // LLRs within 2 LSB of the clamp may land on either side of it
            int sure_sat = 0;
            int near_sat = 0;
            int index = 0;
            for (int l = 0; l < sc.layers; l++) {
                Complex est = 0.0;
                for (int k = 0; k < sc.num_ant; k++) {
                    est += wt[l][k] * yd[k];
                }
                Complex unbiased = est / mu_true[l];
                Complex model = to_complex(out.z[l]) / 4096.0;
                err.z_num += std::norm(model - unbiased);
                err.z_den += std::norm(unbiased);

                // Max-log LLR in double
                double eta = 1.0 - mu_true[l];
                double gain = double(llrs) / 256.0 * mu_true[l] / eta;
                for (int i = 0; i < 2 * bits; i++) {
                    double part = (i % 2 == 0) ? unbiased.real() : unbiased.imag();
                    double best[2] = {1e300, 1e300};
                    for (unsigned code = 0; code < (1u << bits); code++) {
                        double diff = part - hmd::gray_level(bits, code) / norm;
                        int bit = (code >> (i / 2)) & 1;
                        best[bit] = std::min(best[bit], diff * diff);
                    }
                    double llr = gain * (best[1] - best[0]);
                    int got = out.llr[index++];
                    if (std::abs(llr) > 129.5) {
                        sure_sat++;
                    } else if (std::abs(llr) > 125.5) {
                        near_sat++;
                    }
                    if (std::abs(llr) < 126.0) {
                        int diff = int(std::lround(std::abs(got - llr)));
                        err.llr_worst = std::max(err.llr_worst, diff);
                        err.llr_abs += std::abs(got - llr);
                        err.llr_count++;
                    }
                }
            }
            err.sat_mismatch += out.saturated < sure_sat || out.saturated > sure_sat + near_sat;
            err.exact_mismatch += !llr_stage_matches(out, params, sc.mod, sc.layers);
        }
    }

    double w_db = to_db(err.w_num / err.w_den);
    double z_db = to_db(err.z_num / err.z_den);
    double llr_mean = err.llr_count ? err.llr_abs / err.llr_count : 0.0;
    std::printf("%s: %d groups, %d x %d, SNR %.0f dB\n", sc.name.c_str(), sc.groups, sc.num_ant,
                sc.layers, sc.snr_db);
    std::printf("  W error %.1f dB, z error %.1f dB, dd worst relative %.2e\n", w_db, z_db, err.dd_worst);
    std::printf("  LLR error against max-log: mean %.3f, worst %d LSB over %d LLRs\n", llr_mean,
                err.llr_worst, err.llr_count);
    check(err.gram_exact, "Gram matrix exact");
    check(err.flag_clear, "near-singular flag clear");
    check(w_db < -50.0, "W within -50 dB of double-precision MMSE");
    check(z_db < -50.0, "z within -50 dB of unbiased MMSE estimate");
    check(err.dd_worst < 1e-3, "diagonal of the inverse within 1e-3");
    check(err.llr_count > 0 && llr_mean < 0.5 && err.llr_worst <= 2, "LLRs within 2 LSB of max-log");
    check(err.sat_mismatch == 0, "saturated LLR count within the clamp tolerance");
    check(err.exact_mismatch == 0, "LLRs and saturated count exact from z");
    check(err.symbol_mismatch == 0, "symbol mode gives the same z, none saturated");
}

// Rank-deficient channel without regularization
void test_singular(std::mt19937_64& rng) {
    std::printf("rank-deficient channel, zero regularization\n");
    std::normal_distribution<double> normal(0.0, 1448.0);
    hmd::GroupIn in{4, ~0ull, 0, 64, {}};
    in.h.assign(64, std::vector<hmd::Cx>(4, hmd::Cx{0, 0}));
    for (int k = 0; k < 64; k++) {
        for (int l = 0; l < 3; l++) {
            in.h[k][l] = hmd::Cx{clip16(normal(rng)), clip16(normal(rng))};
        }
        in.h[k][3] = in.h[k][1];
    }
    hmd::WeightOut w = hmd::weight_build(in);
    check(w.near_singular, "near-singular flag raised");
    hmd::LayerParams prm = hmd::layer_params(w.dd[3], w.f, 0, 256);
    check(prm.eta == 0 && prm.nu2 == 1, "eta zero and nu2 clamped to one LSB");

    // Every LLR of the group saturates
    std::vector<hmd::LayerParams> params;
    for (int l = 0; l < 4; l++) {
        params.push_back(hmd::layer_params(w.dd[l], w.f, 0, 256));
    }
    std::vector<hmd::Cx> y(64);
    for (int k = 0; k < 64; k++) {
        y[k] = hmd::Cx{clip16(normal(rng)), clip16(normal(rng))};
    }
    hmd::ReOut out = hmd::apply_re(w, params, std::vector<int>(4, 3), false, y);
    int nonzero_unsaturated = 0;
    for (int v : out.llr) {
        nonzero_unsaturated += (v != 127 && v != -127 && v != 0);
    }
    std::printf("  %d of %zu LLRs saturated\n", out.saturated, out.llr.size());
    check(nonzero_unsaturated == 0, "every nonzero LLR saturated");
}

// Gray labels against the cellular tables
void test_labels() {
    std::printf("Gray labeling\n");
    const int qam16[4] = {1, -1, 3, -3};
    const int qam64[8] = {3, -3, 5, -5, 1, -1, 7, -7};
    bool ok = hmd::gray_level(1, 0) == 1 && hmd::gray_level(1, 1) == -1;
    for (unsigned c = 0; c < 4; c++) {
        ok = ok && hmd::gray_level(2, c) == qam16[c];
    }
    for (unsigned c = 0; c < 8; c++) {
        ok = ok && hmd::gray_level(3, c) == qam64[c];
    }

    // Neighbouring levels differ in one bit
    for (int m = 1; m <= 4; m++) {
        std::vector<unsigned> by_level(1u << (m + 1), 0);
        for (unsigned c = 0; c < (1u << m); c++) {
            by_level[hmd::gray_level(m, c) + (1 << m)] = c;
        }
        for (int n = -(1 << m) + 1; n + 2 < (1 << m); n += 2) {
            unsigned a = by_level[n + (1 << m)];
            unsigned b = by_level[n + 2 + (1 << m)];
            ok = ok && __builtin_popcount(a ^ b) == 1;
        }
    }
    check(ok, "levels match QPSK, 16- and 64-QAM tables and are Gray");

    // Recursion of the Arithmetic chapter, evaluated from c0 outwards
    std::function<int(int, unsigned)> level = [&](int m, unsigned code) {
        int sign = 1 - 2 * int(code & 1);
        return m == 1 ? sign : sign * ((1 << (m - 1)) - level(m - 1, code >> 1));
    };
    bool recursion = true;
    for (int m = 1; m <= 4; m++) {
        for (unsigned c = 0; c < (1u << m); c++) {
            recursion = recursion && hmd::gray_level(m, c) == level(m, c);
        }
    }
    check(recursion, "levels follow the recursion for m = 1 to 4");

    // 256-QAM in the nested form of the cellular specification
    bool qam256 = true;
    for (unsigned c = 0; c < 16; c++) {
        int s0 = 1 - 2 * int(c & 1);
        int s1 = 1 - 2 * int((c >> 1) & 1);
        int s2 = 1 - 2 * int((c >> 2) & 1);
        int s3 = 1 - 2 * int((c >> 3) & 1);
        qam256 = qam256 && hmd::gray_level(4, c) == s0 * (8 - s1 * (4 - s2 * (2 - s3)));
    }
    check(qam256, "256-QAM levels match the nested cellular form");
}

// Cholesky reads the lower triangle of A as the conjugate of the upper
void test_hermitian(std::mt19937_64& rng) {
    std::printf("Hermitian mirror of A\n");
    std::normal_distribution<double> normal(0.0, 1448.0);
    const int layers = 8;
    hmd::GroupIn in{layers, ~0ull, 3000, 64, {}};
    in.h.assign(64, std::vector<hmd::Cx>(layers, hmd::Cx{0, 0}));
    for (int k = 0; k < 64; k++) {
        for (int l = 0; l < layers; l++) {
            in.h[k][l] = hmd::Cx{clip16(normal(rng)), clip16(normal(rng))};
        }
    }
    hmd::WeightOut w = hmd::gram_stage(in);
    hmd::WeightOut reference = w;
    hmd::cholesky_stage(reference);

    // Fill the lower triangle, which the factorization must not read
    for (int i = 0; i < layers; i++) {
        for (int j = 0; j < i; j++) {
            w.A[i][j] = hmd::Cx{12345, -999};
        }
    }
    hmd::cholesky_stage(w);
    bool unread = true;
    for (int i = 0; i < layers; i++) {
        unread = unread && w.d[i] == reference.d[i];
        for (int j = 0; j < i; j++) {
            unread = unread && w.L[i][j].re == reference.L[i][j].re && w.L[i][j].im == reference.L[i][j].im;
        }
    }
    check(unread, "stored lower triangle of A is never read");

    // Rebuild L L^H in value terms against both readings of the mirror
    Matrix lv(layers, std::vector<Complex>(layers, 0.0));
    for (int i = 0; i < layers; i++) {
        lv[i][i] = std::sqrt(std::ldexp(double(w.d[i]), -32));
        for (int j = 0; j < i; j++) {
            lv[i][j] = std::ldexp(1.0, -16) * to_complex(w.L[i][j]);
        }
    }
    double conj_err = 0.0;
    double plain_err = 0.0;
    double norm = 0.0;
    bool complex_entries = false;
    for (int i = 0; i < layers; i++) {
        for (int j = 0; j < layers; j++) {
            Complex product = 0.0;
            for (int k = 0; k < layers; k++) {
                product += lv[i][k] * std::conj(lv[j][k]);
            }
            const hmd::Cx& upper = i <= j ? w.A[i][j] : w.A[j][i];
            Complex a = std::ldexp(1.0, -16) * to_complex(upper);
            Complex conj_a = i <= j ? a : std::conj(a);
            conj_err += std::norm(product - conj_a);
            plain_err += std::norm(product - a);
            norm += std::norm(conj_a);
            complex_entries = complex_entries || (i != j && upper.im != 0);
        }
    }
    double conj_db = to_db(conj_err / norm);
    double plain_db = to_db(plain_err / norm);
    std::printf("  L L^H error against A: %.1f dB with the conjugate mirror, %.1f dB without\n", conj_db,
                plain_db);
    check(complex_entries, "A has complex entries off the diagonal");
    check(conj_db < -60.0, "L L^H matches A with the conjugate mirror");
    check(plain_db > -20.0, "L L^H does not match A with a plain mirror");
}

// Pivot threshold relative to the column's diagonal
hmd::WeightOut two_by_two(int64_t a00, int64_t c, int64_t a11) {
    hmd::WeightOut w{};
    w.layers = 2;
    w.A = {{hmd::Cx{a00, 0}, hmd::Cx{c, 0}}, {hmd::Cx{0, 0}, hmd::Cx{a11, 0}}};
    hmd::cholesky_stage(w);
    return w;
}

void test_pivot_threshold() {
    std::printf("pivot threshold\n");
    check(hmd::pivot_threshold(0) == 2097152 && hmd::pivot_threshold(32767) == 2097152 &&
              hmd::pivot_threshold(32768) == 2097152 && hmd::pivot_threshold(32769) == 2097216 &&
              hmd::pivot_threshold(65536) == 4194304,
          "threshold is max(2^21, A[j][j] * 2^6)");

    // With a00 = 2^16 the first pivot is 2^32, clamped to 2^32 - 1, and
    // L[1][0] = rnd(rnd(c * 2^16, 12) * ms, 26) for a real c
    hmd::RecipOut top = hmd::recip(0xFFFFFFFFu);
    check(top.k == 16 && std::abs(int64_t(top.ms) - (1 << 22)) < 420,
          "inverse square root of 2^32 - 1 is 2^22 within 1e-4, k = 16");
    auto l10 = [&](int64_t c) { return (c * 16 * int64_t(top.ms) + (int64_t(1) << 25)) >> 26; };

    // Walk c across the point where the pivot a11 * 2^16 - L[1][0]^2 meets the
    // threshold, checking every pivot exactly
    auto walk = [&](int64_t a11, int64_t first, int64_t last, bool* clamped_above_floor, bool* kept) {
        const int64_t threshold = std::max(int64_t(1) << 21, a11 * 64);
        bool exact = true;
        for (int64_t c = first; c <= last; c++) {
            hmd::WeightOut w = two_by_two(65536, c, a11);
            const int64_t l = l10(c);
            const int64_t residue = a11 * 65536 - l * l;
            const bool clamp = residue < threshold;
            exact = exact && w.d[0] == 0xFFFFFFFFll && w.residue[0] == (int64_t(1) << 32) &&
                    w.L[1][0].re == l && w.L[1][0].im == 0 && w.residue[1] == residue &&
                    w.d[1] == (clamp ? threshold : residue) && w.near_singular == clamp;
            *clamped_above_floor = *clamped_above_floor || (clamp && residue >= (int64_t(1) << 21));
            *kept = *kept || !clamp;
        }
        return exact;
    };

    // A full-scale column: the relative threshold 2^22 decides, around c = 65503
    bool full_clamped = false;
    bool full_kept = false;
    check(walk(65536, 65500, 65506, &full_clamped, &full_kept),
          "pivots of a 2^16 column for c = 65500 to 65506, clamped below 2^22");
    check(full_clamped && full_kept, "a pivot between 2^21 and 2^22 is clamped to 2^22 with the flag");

    // A column of 0.75 full scale: the relative threshold 3 * 2^20 decides
    bool large_clamped = false;
    bool large_kept = false;
    check(walk(49152, 56700, 56760, &large_clamped, &large_kept),
          "pivots of a 49152 column for c = 56700 to 56760, clamped below 3 * 2^20");
    check(large_clamped && large_kept, "a pivot between 2^21 and 3 * 2^20 is clamped with the flag");

    // A small column: the floor 2^21 decides, the relative threshold 2^18 would not
    hmd::WeightOut small = two_by_two(65536, 16380, 4096);
    check(l10(16380) == 16380 && small.residue[1] == 131056 && small.d[1] == 2097152 && small.near_singular,
          "pivot 131056 of a 4096 column clamped to 2^21");
    hmd::WeightOut small_mid = two_by_two(65536, 16370, 4096);
    check(l10(16370) == 16370 && small_mid.residue[1] == 458556 && small_mid.d[1] == 2097152 &&
              small_mid.near_singular,
          "pivot 458556 of a 4096 column, above 2^18, clamped to the floor");
    hmd::WeightOut small_kept = two_by_two(65536, 8000, 4096);
    check(l10(8000) == 8000 && small_kept.d[1] == 4096 * 65536 - 8000 * 8000 && !small_kept.near_singular,
          "pivot of a 4096 column with c = 8000 kept");

    // A zero column takes the floor, and the floor itself is not clamped
    hmd::WeightOut zero = two_by_two(65536, 0, 0);
    check(zero.residue[1] == 0 && zero.d[1] == 2097152 && zero.near_singular, "zero column clamped to 2^21");
    hmd::WeightOut floor_edge = two_by_two(65536, 0, 32);
    check(floor_edge.d[1] == 2097152 && !floor_edge.near_singular, "pivot equal to the threshold kept");
}

// Constellation levels on one spacing
void test_level_spacing() {
    std::printf("constellation levels\n");
    check(hmd::level_spacing(0) == 2896 && hmd::level_spacing(1) == 1295 &&
              hmd::level_spacing(2) == 632 && hmd::level_spacing(3) == 314,
          "spacings 2896, 1295, 632, 314");
    check(hmd::level_position(0, 1) == 2896 && hmd::level_position(0, -1) == -2896 &&
              hmd::level_position(1, 3) == 3885 && hmd::level_position(2, 7) == 4424 &&
              hmd::level_position(3, 15) == 4710 && hmd::level_position(3, -13) == -4082,
          "P(n) = n * dK, not n * 4096 / sqrt(K) rounded per level");

    // 16-QAM by hand: levels -3885, -1295, 1295, 3885
    check(hmd::llr_distance(1, 0, 1295) == 6708100, "16-QAM c0 at z = 1295: D = 2590^2");
    check(hmd::llr_distance(1, 0, 0) == 0, "16-QAM c0 at z = 0: D = 0");
    check(hmd::llr_distance(1, 1, 2590) == 0, "16-QAM c1 at the midpoint 2590: D = 0");
    check(hmd::llr_distance(1, 1, 2591) == -5180, "16-QAM c1 at 2591: D = 1294^2 - 1296^2");

    // Every midpoint between neighbouring levels is an exact tie for the bit
    // that tells them apart
    bool ties = true;
    for (int mod = 0; mod < 4; mod++) {
        const int m = mod + 1;
        const int64_t spacing = hmd::level_spacing(mod);
        for (unsigned a = 0; a < (1u << m); a++) {
            for (unsigned b = 0; b < (1u << m); b++) {
                int na = hmd::gray_level(m, a);
                int nb = hmd::gray_level(m, b);
                if (nb != na + 2) {
                    continue;
                }
                int bit = __builtin_ctz(a ^ b);
                ties = ties && __builtin_popcount(a ^ b) == 1 &&
                       hmd::llr_distance(mod, bit, (na + 1) * spacing) == 0;
            }
        }
    }
    check(ties, "midpoints of neighbouring levels give D = 0 for every modulation");
}

// Downlink Gram and the half-up rounding of its conjugate
void test_precode_gram() {
    std::printf("downlink Gram\n");
    hmd::GroupIn in{2, 0x3, 0, 2, {}};
    in.h = {{hmd::Cx{300, 0}, hmd::Cx{0, 1}}, {hmd::Cx{298, 0}, hmd::Cx{0, -1}}};
    hmd::WeightOut up = hmd::gram_stage(in);
    hmd::WeightOut down = hmd::precode_gram_stage(in);
    check(up.f == 1 && down.f == 1, "diagonal 178804 gives f = 1");
    check(up.G[0][1].re == 0 && up.G[0][1].im == 2 && down.G[0][1].re == 0 && down.G[0][1].im == -2,
          "Gd[0][1] = conj(G[0][1]) = -2j");
    check(down.G[0][0].re == 178804 && down.G[1][1].re == 2 && down.A[0][0].re == 44701,
          "Gd diagonal 178804 and 2, A[0][0] = 44701");
    check(up.A[0][1].im == 1 && down.A[0][1].im == 0,
          "A rounds -2 / 4 half up to 0, not to the conjugate of 1");
}

hmd::WeightOut weights_of(int layers, int ants, uint64_t mask, const std::vector<std::vector<hmd::Cx>>& wf) {
    hmd::WeightOut w{};
    w.layers = layers;
    w.num_ant = ants;
    w.mask = mask;
    w.Wf = wf;
    return w;
}

// Power normalization by hand, with ms from the reciprocal unit
void test_power_stage() {
    std::printf("downlink power normalization\n");

    // One coefficient 2^20 at unit power: n = 2^40, m = 2^54, q = 12,
    // v = 2^30, k = 15, pe = 1, shift 20, so cf = g = rnd(ms, 1)
    {
        hmd::WeightOut w = weights_of(1, 4, 0xF, {{hmd::Cx{1 << 20, 0}, hmd::Cx{0, 0}, hmd::Cx{0, 0},
                                                   hmd::Cx{0, 0}}});
        hmd::PrecodeOut p = hmd::power_stage(w, {16384});
        const int64_t g = (int64_t(p.rs[0].ms) + 1) >> 1;
        check(p.n[0] == (uint64_t(1) << 40) && p.m[0] == (hmd::Wide(1) << 54) && p.q[0] == 12 &&
                  p.v[0] == (1u << 30) && p.rs[0].k == 15 && p.pe[0] == 1,
              "n = 2^40, m = 2^54, q = 12, v = 2^30, ks = 15, pe = 1");
        check(p.g[0] == uint32_t(g) && p.cf[0][0].re == g && p.cf[0][0].im == 0 && p.cf[1][0].re == 0,
              "g = rnd(2^15 ms, 16) and cf[0][0] = g");
        check(std::abs(g - (1 << 21)) < 210, "unit power gives |cf| = 2^21 within 1e-4");
        const int e = std::max(0, int(std::floor(std::log2(double(g)))) + 1 - 15);
        check(p.e[0] == e && p.sh[0] == 21 - e && p.Cm[0][0].re == (g + (int64_t(1) << (e - 1))) >> e,
              "row exponent, mantissa and shift of the single coefficient");
    }

    // A negative shift: Wf = j, pw = 2^15, n = 1, m = v = 2^15, ks = 7,
    // pe = 0, shift -1, so cf = conj(j) * 2g exactly
    {
        hmd::WeightOut w = weights_of(1, 1, 0x1, {{hmd::Cx{0, 1}}});
        hmd::PrecodeOut p = hmd::power_stage(w, {32768});
        const int64_t g = (int64_t(p.rs[0].ms) + 1) >> 1;
        check(p.q[0] == 0 && p.v[0] == 32768 && p.rs[0].k == 7 && p.pe[0] == 0,
              "q = 0, v = 2^15, ks = 7, pe = 0");
        check(p.cf[0][0].re == 0 && p.cf[0][0].im == -2 * g, "shift -1 is an exact left shift of the conjugate");
    }

    // A reduction with rounding and a masked antenna left out of the norm:
    // n = 3 * 2^40, pw = 65535, q = 13, v = 196605 * 2^14, ks = 16, shift 21
    {
        hmd::Cx big{1 << 20, 0};
        hmd::WeightOut w = weights_of(1, 4, 0x7, {{big, big, big, hmd::Cx{5000, 5000}}});
        hmd::PrecodeOut p = hmd::power_stage(w, {65535});
        const int64_t g = (int64_t(65535) * p.rs[0].ms + (1 << 15)) >> 16;
        check(p.n[0] == 3 * (uint64_t(1) << 40) && p.q[0] == 13 && p.v[0] == 196605u * 16384u &&
                  p.rs[0].k == 16 && p.pe[0] == 0 && p.g[0] == uint32_t(g),
              "n = 3 * 2^40 without the masked antenna, q = 13, ks = 16");
        check(p.cf[1][0].re == ((g + 1) >> 1) && p.cf[2][0].im == 0, "cf = rnd(2^20 g, 21)");
    }

    // v clamps to 2^32 - 1 when the rounding of m reaches 2^32
    {
        hmd::WeightOut w = weights_of(1, 3, 0x7, {{hmd::Cx{131071, 511}, hmd::Cx{31, 7}, hmd::Cx{3, 1}}});
        hmd::PrecodeOut p = hmd::power_stage(w, {1});
        const int64_t g = (int64_t(32768) * p.rs[0].ms + (1 << 15)) >> 16;
        const int64_t expect_re = (131071 * g + (int64_t(1) << 23)) >> 24;
        const int64_t expect_im = int64_t(std::floor((-511.0 * double(g) + 8388608.0) / 16777216.0));
        check(p.n[0] == 17179869182ull && p.q[0] == 1 && p.v[0] == 0xFFFFFFFFu && p.pe[0] == 15,
              "m = 2^34 - 2 rounds to 2^32 and v clamps to 2^32 - 1");
        check(p.cf[0][0].re == expect_re && p.cf[0][0].im == expect_im, "cf with shift ks + q + pe - 8 = 24");
    }

    // A zero row returns the full-scale inverse square root and zero coefficients
    {
        hmd::WeightOut w = weights_of(2, 2, 0x3, {{hmd::Cx{1000, -1000}, hmd::Cx{0, 0}},
                                                  {hmd::Cx{0, 0}, hmd::Cx{0, 0}}});
        hmd::PrecodeOut p = hmd::power_stage(w, {16384, 16384});
        check(p.n[1] == 0 && p.v[1] == 0 && p.rs[1].zero && p.rs[1].ms == 0xFFFFFF &&
                  p.cf[0][1].re == 0 && p.cf[0][1].im == 0 && p.cf[1][1].re == 0,
              "zero row: v = 0, full-scale ms with the flag, cf zero");
        check(p.e[1] == 0 && p.sh[1] == 21 && p.Cm[1][0].re == 0 && p.Cm[1][1].im == 0,
              "all-zero antenna row: e = 0, sh = 21");
    }
}

// Alignment of each antenna row to its largest part
void test_align_stage() {
    std::printf("downlink row alignment\n");
    hmd::PrecodeOut p{};
    p.layers = 2;
    p.num_ant = 3;
    p.mask = 0x7;
    p.cf = {{hmd::Cx{1000000, -5}, hmd::Cx{-3, 262143}},
            {hmd::Cx{-8388608, 0}, hmd::Cx{8388607, 1}},
            {hmd::Cx{16384, -16385}, hmd::Cx{0, 0}}};
    hmd::align_stage(p);
    check(p.e[0] == 5 && p.sh[0] == 16 && p.Cm[0][0].re == 31250 && p.Cm[0][0].im == 0 &&
              p.Cm[0][1].re == 0 && p.Cm[0][1].im == 8192,
          "peak 1000000: e = 5, sh = 16, parts 31250, 0, 0, 8192");
    check(p.e[1] == 9 && p.sh[1] == 12 && p.Cm[1][0].re == -16384 && p.Cm[1][1].re == 16384 &&
              p.Cm[1][1].im == 0,
          "peak 2^23: e = 9, sh = 12, parts -16384 and 16384");
    check(p.e[2] == 0 && p.sh[2] == 21 && p.Cm[2][0].re == 16384 && p.Cm[2][0].im == -16385,
          "peak 16385: e = 0, sh = 21, parts kept");
}

// Downlink apply by hand
void test_apply_tx() {
    std::printf("downlink apply\n");
    hmd::PrecodeOut p{};
    p.layers = 2;
    p.num_ant = 4;
    p.mask = 0xB;
    p.Cm = {{hmd::Cx{100, 0}, hmd::Cx{0, 50}},
            {hmd::Cx{1, 0}, hmd::Cx{0, 0}},
            {hmd::Cx{32767, 0}, hmd::Cx{32767, 0}},
            {hmd::Cx{32767, -32767}, hmd::Cx{0, 0}}};
    p.sh = {12, 12, 12, -1};
    std::vector<hmd::Cx> s(16, hmd::Cx{30000, 30000});
    s[0] = hmd::Cx{4096, 0};
    s[1] = hmd::Cx{0, 4096};
    hmd::TxOut out = hmd::apply_tx(p, s);
    check(out.tx.size() == 4 && out.tx[0].re == 50 && out.tx[0].im == 0,
          "100 * 4096 + 50j * 4096j = 204800, shifted 12: 50");
    check(out.tx[1].re == 1 && out.tx[1].im == 0, "4096 shifted 12 rounds to 1, lanes at or above L ignored");
    check(out.tx[2].re == 0 && out.tx[2].im == 0, "masked antenna is zero");
    check(out.tx[3].re == 32767 && out.tx[3].im == -32768 && out.saturated == 2,
          "negative shift saturates both parts to 32767 and -32768, two counted");

    // Rounding half up at the shift
    p.Cm[0] = {hmd::Cx{1, 0}, hmd::Cx{0, 0}};
    p.Cm[1] = {hmd::Cx{-1, 0}, hmd::Cx{0, 0}};
    p.sh = {13, 13, 13, 21};
    p.Cm[3] = {hmd::Cx{-32768, 0}, hmd::Cx{-32768, 0}};
    s[0] = hmd::Cx{4096, -12288};
    s[1] = hmd::Cx{-32768, 0};
    out = hmd::apply_tx(p, s);
    check(out.tx[0].re == 1 && out.tx[0].im == -1 && out.tx[1].re == 0 && out.tx[1].im == 2,
          "halves round up: 0.5 to 1, -1.5 to -1, -0.5 to 0, 1.5 to 2");
    check(out.tx[3].re == 448 && out.tx[3].im == 192 && out.saturated == 0,
          "full-scale coefficients at shift 21: 939524096 and 402653184 give 448 and 192");
}

// The downlink weight build equals the uplink build of the conjugate channel
bool matches_uplink_of_conjugate(const hmd::GroupIn& in, const hmd::WeightOut& down) {
    hmd::GroupIn conj_in = in;
    for (auto& row : conj_in.h) {
        for (auto& value : row) {
            value.im = -value.im;
        }
    }
    hmd::WeightOut up = hmd::weight_build(conj_in);
    bool same = up.f == down.f && up.near_singular == down.near_singular;
    for (int l = 0; l < in.layers && same; l++) {
        same = up.d[l] == down.d[l];
        for (int k = 0; k < in.num_ant && same; k++) {
            same = up.Z[l][k].re == down.Z[l][k].re && up.Z[l][k].im == down.Z[l][k].im &&
                   up.Wf[l][k].re == down.Wf[l][k].re && up.Wf[l][k].im == down.Wf[l][k].im;
        }
    }
    return same && int(down.Z[0].size()) == in.num_ant;
}

struct DlScenario {
    std::string name;
    int num_ant;
    int layers;
    uint64_t mask;
    double snr_db;
    int groups;
    double spread_db;
};

// Random QAM symbol of a layer at F=12, on the level spacing
hmd::Cx layer_symbol(int mod, std::mt19937_64& rng) {
    const int m = mod + 1;
    unsigned ci = unsigned(rng() & ((1u << m) - 1));
    unsigned cq = unsigned(rng() & ((1u << m) - 1));
    return hmd::Cx{hmd::gray_level(m, ci) * hmd::level_spacing(mod),
                   hmd::gray_level(m, cq) * hmd::level_spacing(mod)};
}

void run_downlink(const DlScenario& sc, std::mt19937_64& rng, bool copies) {
    const double scale = 2048.0;
    const double sigma2 = copies ? 0.0 : scale * scale / std::pow(10.0, sc.snr_db / 10.0);
    const uint32_t alpha = uint32_t(std::lround(sigma2));
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    std::uniform_real_distribution<double> unit(0.0, 1.0);

    double c_num = 0.0;
    double c_den = 0.0;
    double layer_worst_db = -300.0;
    double power_worst_db = 0.0;
    double power_cm_worst_db = 0.0;
    double tx_num = 0.0;
    double tx_den = 0.0;
    int saturated = 0;
    bool gram_exact = true;
    bool conj_same = true;
    bool flags_right = true;

    for (int g = 0; g < sc.groups; g++) {
        hmd::GroupIn in{sc.layers, sc.mask, alpha, sc.num_ant, {}};
        in.h.assign(sc.num_ant, std::vector<hmd::Cx>(sc.layers, hmd::Cx{0, 0}));
        Matrix h(sc.num_ant, std::vector<Complex>(sc.layers, 0.0));
        for (int k = 0; k < sc.num_ant; k++) {
            for (int l = 0; l < sc.layers; l++) {
                in.h[k][l] = hmd::Cx{clip16(scale * normal(rng)), clip16(scale * normal(rng))};
            }
            if (copies) {
                in.h[k][sc.layers - 1] = in.h[k][0];
            }
            for (int l = 0; l < sc.layers; l++) {
                h[k][l] = ((sc.mask >> k) & 1) ? to_complex(in.h[k][l]) : 0.0;
            }
        }

        // Layer powers within the spread
        std::vector<uint32_t> power(sc.layers);
        const double top = 4096.0 + unit(rng) * (65535.0 - 4096.0);
        for (int l = 0; l < sc.layers; l++) {
            double value = top * std::pow(10.0, -unit(rng) * sc.spread_db / 10.0);
            power[l] = uint32_t(std::max(std::ceil(top / 251.0), std::round(value)));
        }

        hmd::PrecodeOut p = hmd::precode_build(in, power);
        flags_right = flags_right && p.near_singular == copies;
        conj_same = conj_same && matches_uplink_of_conjugate(in, p.w);

        // Double-precision regularized zero forcing
        Matrix gram(sc.layers, std::vector<Complex>(sc.layers, 0.0));
        for (int i = 0; i < sc.layers; i++) {
            for (int j = 0; j < sc.layers; j++) {
                for (int k = 0; k < sc.num_ant; k++) {
                    gram[i][j] += h[k][i] * std::conj(h[k][j]);
                }
            }
            gram[i][i] += double(alpha);
        }
        for (int i = 0; i < sc.layers; i++) {
            for (int j = i; j < sc.layers; j++) {
                gram_exact = gram_exact && to_complex(p.w.G[i][j]) == gram[i][j];
            }
        }
        if (copies) {
            // A clamped group is still normalized to the programmed powers
            for (int l = 0; l < sc.layers; l++) {
                double sum_cf = 0.0;
                for (int k = 0; k < sc.num_ant; k++) {
                    sum_cf += std::norm(to_complex(p.cf[k][l]) * std::ldexp(1.0, -21));
                }
                power_worst_db = std::max(power_worst_db, std::abs(to_db(sum_cf * 16384.0 / power[l])));
            }
            continue;
        }
        Matrix ginv = invert(gram);
        Matrix pre(sc.num_ant, std::vector<Complex>(sc.layers, 0.0));
        for (int l = 0; l < sc.layers; l++) {
            double norm = 0.0;
            for (int k = 0; k < sc.num_ant; k++) {
                Complex x = 0.0;
                for (int m = 0; m < sc.layers; m++) {
                    x += ginv[l][m] * h[k][m];
                }
                pre[k][l] = std::conj(x);
                norm += std::norm(x);
            }
            double target = std::sqrt(power[l] / 16384.0 / norm);
            for (int k = 0; k < sc.num_ant; k++) {
                pre[k][l] *= target;
            }
        }

        // Coefficients and delivered power per layer
        for (int l = 0; l < sc.layers; l++) {
            double num = 0.0;
            double den = 0.0;
            double sum_cf = 0.0;
            double sum_cm = 0.0;
            for (int k = 0; k < sc.num_ant; k++) {
                if (!((sc.mask >> k) & 1)) {
                    continue;
                }
                Complex cf = to_complex(p.cf[k][l]) * std::ldexp(1.0, -21);
                Complex cm = to_complex(p.Cm[k][l]) * std::ldexp(1.0, p.e[k] - 21);
                c_num += std::norm(cf - pre[k][l]);
                c_den += std::norm(pre[k][l]);
                num += std::norm(cm - pre[k][l]);
                den += std::norm(pre[k][l]);
                sum_cf += std::norm(cf);
                sum_cm += std::norm(cm);
            }
            layer_worst_db = std::max(layer_worst_db, to_db(num / den));
            double want = power[l] / 16384.0;
            power_worst_db = std::max(power_worst_db, std::abs(to_db(sum_cf / want)));
            power_cm_worst_db = std::max(power_cm_worst_db, std::abs(to_db(sum_cm / want)));
        }

        // Antenna samples of unit-power symbols
        std::vector<int> mods(sc.layers);
        for (int l = 0; l < sc.layers; l++) {
            mods[l] = int(rng() % 4);
        }
        for (int re = 0; re < 168; re++) {
            std::vector<hmd::Cx> s(16, hmd::Cx{int64_t(rng() % 65536) - 32768, 0});
            for (int l = 0; l < sc.layers; l++) {
                s[l] = layer_symbol(mods[l], rng);
            }
            hmd::TxOut out = hmd::apply_tx(p, s);
            saturated += out.saturated;
            for (int k = 0; k < sc.num_ant; k++) {
                Complex want = 0.0;
                for (int l = 0; l < sc.layers; l++) {
                    want += pre[k][l] * to_complex(s[l]);
                }
                tx_num += std::norm(to_complex(out.tx[k]) - want);
                tx_den += std::norm(want);
            }
        }
    }

    std::printf("%s%s: %d groups, %d x %d, SNR %.0f dB, power spread %.0f dB\n", sc.name.c_str(),
                copies ? ", copied layer, zero alpha" : "", sc.groups, sc.num_ant, sc.layers, sc.snr_db,
                sc.spread_db);
    check(gram_exact, "Gram H H^H + alpha I exact");
    check(conj_same, "weights equal the uplink build of the conjugate channel");
    check(flags_right, copies ? "near-singular flag raised" : "near-singular flag clear");
    if (copies) {
        std::printf("  worst power error %.4f dB\n", power_worst_db);
        check(power_worst_db < 0.01, "layer powers within 0.01 dB (cf)");
        return;
    }
    double c_db = to_db(c_num / c_den);
    double tx_db = to_db(tx_num / tx_den);
    std::printf("  cf error %.1f dB, worst layer of Cm %.1f dB, tx error %.1f dB\n", c_db, layer_worst_db, tx_db);
    std::printf("  worst power error: cf %.4f dB, Cm %.4f dB\n", power_worst_db, power_cm_worst_db);
    check(c_db < -50.0, "cf within -50 dB of double-precision RZF");
    check(layer_worst_db < -40.0, "every layer of Cm within -40 dB");
    check(power_worst_db < 0.01 && power_cm_worst_db < 0.1, "layer powers within 0.01 dB (cf), 0.1 dB (Cm)");
    check(tx_db < -40.0, "tx within -40 dB of double-precision P s");
    check(saturated == 0, "no saturated antenna samples");
}

// Weighted Jacobi in double precision, Eq. 2.90 and 2.91
//   s(0) = (I - R) T, s(n) = s(n-1) + w (T - R s(n-1) - s(n-1))
// with P = diag(G), R = P^-1 (G - P) and T = P^-1 H^H y.
std::vector<std::vector<Complex>> jacobi_double(const Matrix& gram, const std::vector<Complex>& matched,
                                                int iterations, double weight) {
    const int n = int(gram.size());
    std::vector<Complex> t(n);
    for (int i = 0; i < n; i++) {
        t[i] = matched[i] / gram[i][i].real();
    }
    auto product = [&](const std::vector<Complex>& v) {
        std::vector<Complex> out(n, 0.0);
        for (int i = 0; i < n; i++) {
            for (int j = 0; j < n; j++) {
                if (j != i) {
                    out[i] += gram[i][j] * v[j] / gram[i][i].real();
                }
            }
        }
        return out;
    };
    std::vector<std::vector<Complex>> s(iterations + 1, std::vector<Complex>(n));
    std::vector<Complex> rt = product(t);
    for (int i = 0; i < n; i++) {
        s[0][i] = t[i] - rt[i];
    }
    for (int k = 1; k <= iterations; k++) {
        std::vector<Complex> u = product(s[k - 1]);
        for (int i = 0; i < n; i++) {
            s[k][i] = s[k - 1][i] + weight * (t[i] - u[i] - s[k - 1][i]);
        }
    }
    return s;
}

struct JacobiScenario {
    std::string name;
    int num_ant;
    int layers;
    uint64_t mask;
    double snr_db;
    int groups;
    int mod;
    int iterations;
    uint32_t weight;
};

// Model Jacobi against double-precision Jacobi of the same K and weight
void run_jacobi(const JacobiScenario& sc, std::mt19937_64& rng, double limit_db) {
    const double scale = 2048.0;
    const double sigma2 = scale * scale / std::pow(10.0, sc.snr_db / 10.0);
    const uint32_t reg = uint32_t(std::lround(sigma2));
    const int layers = sc.layers;
    const int iterations = sc.iterations;
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    std::uniform_int_distribution<unsigned> pick(0, 255);

    std::vector<double> step_num(iterations + 1, 0.0);
    std::vector<double> step_den(iterations + 1, 0.0);
    std::vector<double> mmse_num(iterations + 1, 0.0);
    double mmse_den = 0.0;
    double t_num = 0.0;
    double t_den = 0.0;
    double r_worst = 0.0;
    double dd_worst = 0.0;
    bool flag_clear = true;
    bool shifts_in_range = true;
    int exact_mismatch = 0;
    int symbol_mismatch = 0;
    int saturated = 0;

    for (int g = 0; g < sc.groups; g++) {
        hmd::GroupIn in{layers, sc.mask, reg, sc.num_ant, {}};
        in.h.assign(sc.num_ant, std::vector<hmd::Cx>(layers, hmd::Cx{0, 0}));
        Matrix h(sc.num_ant, std::vector<Complex>(layers, 0.0));
        for (int k = 0; k < sc.num_ant; k++) {
            for (int l = 0; l < layers; l++) {
                in.h[k][l] = hmd::Cx{clip16(scale * normal(rng)), clip16(scale * normal(rng))};
                if ((sc.mask >> k) & 1) {
                    h[k][l] = to_complex(in.h[k][l]);
                }
            }
        }
        hmd::JacobiOut j = hmd::jacobi_build(in);
        flag_clear = flag_clear && !j.near_singular && !j.w.near_singular;

        Matrix gram(layers, std::vector<Complex>(layers, 0.0));
        for (int r = 0; r < layers; r++) {
            for (int c = 0; c < layers; c++) {
                for (int k = 0; k < sc.num_ant; k++) {
                    gram[r][c] += std::conj(h[k][r]) * h[k][c];
                }
            }
            gram[r][r] += double(reg);
        }
        Matrix ginv = invert(gram);

        // Iteration matrix and diagonal of P^-1 in value terms
        std::vector<hmd::LayerParams> params;
        for (int r = 0; r < layers; r++) {
            shifts_in_range = shifts_in_range && j.shm[r] >= -24 && j.shm[r] <= 26 && j.shr[r] >= 0 &&
                              j.shr[r] <= 31;
            // R of the rounded A, whose 18-bit entries are the build's input
            auto entry = [&](int row, int col) {
                return col >= row ? to_complex(j.w.A[row][col]) : std::conj(to_complex(j.w.A[col][row]));
            };
            double row_peak = 0.0;
            for (int c = 0; c < layers; c++) {
                if (c != r) {
                    row_peak = std::max(row_peak, std::abs(entry(r, c)) / double(j.P[r]));
                }
            }
            for (int c = 0; c < layers; c++) {
                Complex want = c == r ? 0.0 : entry(r, c) / double(j.P[r]);
                Complex got = to_complex(j.Rm[r][c]) * std::ldexp(1.0, -j.shr[r]);
                r_worst = std::max(r_worst, std::abs(got - want) / row_peak);
            }
            double dd_true = std::ldexp(1.0, 2 * j.w.f + 32) / gram[r][r].real();
            dd_worst = std::max(dd_worst, std::abs(j.dd[r] / dd_true - 1.0));
            params.push_back(hmd::layer_params(j.dd[r], j.w.f, reg, 64));
        }

        const std::vector<int> mods(layers, sc.mod);
        const int bits = hmd::bits_per_symbol(sc.mod) / 2;
        const double norm = std::sqrt(sc.mod == 0 ? 2.0 : sc.mod == 1 ? 10.0 : sc.mod == 2 ? 42.0 : 170.0);
        for (int re = 0; re < 56; re++) {
            std::vector<Complex> x(layers);
            for (int l = 0; l < layers; l++) {
                unsigned code_i = pick(rng) & ((1u << bits) - 1);
                unsigned code_q = pick(rng) & ((1u << bits) - 1);
                x[l] = Complex(hmd::gray_level(bits, code_i), hmd::gray_level(bits, code_q)) / norm;
            }
            std::vector<hmd::Cx> y(sc.num_ant);
            std::vector<Complex> yd(sc.num_ant, 0.0);
            for (int k = 0; k < sc.num_ant; k++) {
                Complex sum = 0.0;
                for (int l = 0; l < layers; l++) {
                    sum += to_complex(in.h[k][l]) * x[l];
                }
                sum += std::sqrt(sigma2) * Complex(normal(rng), normal(rng));
                y[k] = hmd::Cx{clip16(sum.real()), clip16(sum.imag())};
                if ((sc.mask >> k) & 1) {
                    yd[k] = to_complex(y[k]);
                }
            }

            hmd::JacobiTrace trace;
            hmd::ReOut out = hmd::jacobi_apply_re(j, iterations, sc.weight, params, mods, false, y, &trace);
            hmd::ReOut symbols = hmd::jacobi_apply_re(j, iterations, sc.weight, params, mods, true, y);
            saturated += symbols.saturated;
            exact_mismatch += !llr_stage_matches(out, params, sc.mod, layers);
            bool same = symbols.llr.empty() && int(trace.s.size()) == iterations + 1;
            for (int l = 0; l < layers; l++) {
                same = same && symbols.z[l].re == out.z[l].re && symbols.z[l].im == out.z[l].im &&
                       out.xa[l].re == trace.s[iterations][l].re && out.xa[l].im == trace.s[iterations][l].im;
            }
            symbol_mismatch += !same;

            std::vector<Complex> matched(layers, 0.0);
            std::vector<Complex> mmse(layers, 0.0);
            for (int l = 0; l < layers; l++) {
                for (int k = 0; k < sc.num_ant; k++) {
                    matched[l] += std::conj(h[k][l]) * yd[k];
                }
            }
            for (int l = 0; l < layers; l++) {
                for (int m = 0; m < layers; m++) {
                    mmse[l] += ginv[l][m] * matched[m];
                }
                mmse_den += std::norm(mmse[l]);
                Complex t_true = matched[l] / gram[l][l].real();
                t_num += std::norm(to_complex(trace.T[l]) / 4096.0 - t_true);
                t_den += std::norm(t_true);
            }
            std::vector<std::vector<Complex>> ref =
                jacobi_double(gram, matched, iterations, double(sc.weight) / 32768.0);
            for (int n = 0; n <= iterations; n++) {
                for (int l = 0; l < layers; l++) {
                    Complex got = to_complex(trace.s[n][l]) / 4096.0;
                    step_num[n] += std::norm(got - ref[n][l]);
                    step_den[n] += std::norm(ref[n][l]);
                    mmse_num[n] += std::norm(got - mmse[l]);
                }
            }
        }
    }

    std::printf("Jacobi %s: %d groups, %d x %d, SNR %.0f dB, K = %d, w = %u/32768\n", sc.name.c_str(),
                sc.groups, sc.num_ant, layers, sc.snr_db, iterations, sc.weight);
    std::printf("  T error %.1f dB, worst R entry %.2e of its row peak, dd worst relative %.2e\n",
                to_db(t_num / t_den), r_worst, dd_worst);
    double worst_step = -300.0;
    for (int n = 0; n <= iterations; n++) {
        double step_db = to_db(step_num[n] / step_den[n]);
        worst_step = std::max(worst_step, step_db);
        std::printf("  s(%d): %.1f dB from double Jacobi, %.1f dB from double MMSE\n", n, step_db,
                    to_db(mmse_num[n] / mmse_den));
    }
    check(flag_clear, "near-singular flag clear");
    check(shifts_in_range, "shm within -24 to 26, shr within 0 to 31");
    check(r_worst < std::ldexp(1.0, -13), "R within 2^-13 of its row peak of A[i][j] / P[i]");
    check(dd_worst < 1e-4, "dd within 1e-4 of 2^32 / P");
    check(to_db(t_num / t_den) < -60.0, "T within -60 dB of P^-1 H^H y");
    char text[80];
    std::snprintf(text, sizeof(text), "every s(n) within %.0f dB of double Jacobi", limit_db);
    check(worst_step < limit_db, text);
    check(exact_mismatch == 0, "LLRs and saturated count exact from z");
    check(symbol_mismatch == 0 && saturated == 0, "xa = s(K), symbol mode gives the same z, none saturated");
    if (sc.weight == 32768 && iterations == 4) {
        bool closer = mmse_num[4] < mmse_num[1] && mmse_num[1] < mmse_num[0];
        check(closer, "s(4) nearer double MMSE than s(1), s(1) nearer than s(0)");
    }
}

// Jacobi build of a hand-made group with antenna k carrying layer k alone
hmd::JacobiOut diagonal_group(const std::vector<hmd::Cx>& column_peaks, uint32_t reg, uint64_t mask = ~0ull) {
    const int layers = int(column_peaks.size());
    hmd::GroupIn in{layers, mask, reg, 64, {}};
    in.h.assign(64, std::vector<hmd::Cx>(layers, hmd::Cx{0, 0}));
    for (int l = 0; l < layers; l++) {
        in.h[l][l] = column_peaks[l];
    }
    return hmd::jacobi_build(in);
}

void test_jacobi_build() {
    std::printf("Jacobi build by hand\n");

    // 181^2 = 32761 gives f = 0, so A = G. A diagonal of 29 clamps its pivot
    // 29 * 2^16 to 2^21, and 32 meets the floor exactly
    hmd::JacobiOut weak = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{5, 2}}, 0);
    check(weak.w.f == 0 && weak.w.A[1][1].re == 29 && weak.near_singular && weak.w.near_singular &&
              weak.P[1] == 32 && weak.P[0] == 32761,
          "A[1][1] = 29 flagged and clamped to P = 32");
    hmd::JacobiOut edge = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{4, 4}}, 0);
    check(edge.w.A[1][1].re == 32 && !edge.near_singular && edge.P[1] == 32, "A[1][1] = 32 not flagged");

    // A zero column, a masked one and one lifted by the regularization
    hmd::JacobiOut zero = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{0, 0}, hmd::Cx{100, 0}}, 0);
    check(zero.near_singular && zero.P[1] == 32 && zero.rp[1].k == 2 && !zero.rp[1].zero,
          "zero column flagged, P = 32 with k = 2");
    hmd::JacobiOut masked = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{100, 0}}, 0, ~0ull ^ 2);
    check(masked.near_singular && masked.w.A[1][1].re == 0, "column on a masked antenna flagged");
    hmd::JacobiOut lifted = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{0, 0}}, 40);
    check(!lifted.near_singular && lifted.w.A[1][1].re == 40, "zero column with A[1][1] = reg = 40 not flagged");

    // A weak layer 40 dB below the strongest is flagged, 30 dB below is not
    hmd::JacobiOut low = diagonal_group({hmd::Cx{2000, 0}, hmd::Cx{20, 0}}, 0);
    hmd::JacobiOut mid = diagonal_group({hmd::Cx{2000, 0}, hmd::Cx{64, 0}}, 0);
    check(low.near_singular && low.w.A[1][1].re == 6 && !mid.near_singular && mid.w.A[1][1].re == 64,
          "layer 40 dB down (A = 6) flagged, 30 dB down (A = 64) not");

    // Every diagonal below 2^5 clamps its pivot, so the floor on P only acts in flagged groups
    bool floor_flags = true;
    for (int64_t part = 0; part <= 8; part++) {
        hmd::JacobiOut j = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{part, 1}}, 0);
        floor_flags = floor_flags && j.near_singular == (j.w.A[1][1].re < 32);
    }
    check(floor_flags, "flag set exactly when A[1][1] = part^2 + 1 is below 32");

    // A copied column has a regular diagonal and is not flagged
    {
        hmd::GroupIn in{3, ~0ull, 0, 64, {}};
        in.h.assign(64, std::vector<hmd::Cx>(3, hmd::Cx{0, 0}));
        for (int k = 0; k < 64; k++) {
            in.h[k][0] = hmd::Cx{int64_t(37 * k % 2001) - 1000, int64_t(53 * k % 1999) - 1000};
            in.h[k][1] = hmd::Cx{int64_t(71 * k % 1997) - 1000, int64_t(29 * k % 2003) - 1000};
            in.h[k][2] = in.h[k][0];
        }
        hmd::JacobiOut copy = hmd::jacobi_build(in);
        hmd::WeightOut exact = hmd::weight_build(in);
        check(copy.near_singular && exact.near_singular && copy.w.d == exact.d,
              "copied column flagged by the exact factorization of the Jacobi build");
    }

    // Conjugated estimates saturate at -32768
    {
        hmd::GroupIn in{2, ~0ull, 0, 64, {}};
        in.h.assign(64, std::vector<hmd::Cx>(2, hmd::Cx{0, 0}));
        in.h[0][0] = hmd::Cx{-32768, -32768};
        in.h[1][1] = hmd::Cx{100, 32767};
        in.h[2][0] = hmd::Cx{5, 7};
        hmd::JacobiOut j = hmd::jacobi_build(in);
        check(j.Hm[0][0].re == -32768 && j.Hm[0][0].im == 32767 && j.Hm[1][1].im == -32767 &&
                  j.Hm[0][2].re == 5 && j.Hm[0][2].im == -7 && j.Hm[1][0].re == 0,
              "Hm = (re h, sat16(-im h)), -32768 conjugates to 32767");
    }

    // One layer: R is empty, shr = 0, and s(n) = s(n-1) + w (T - s(n-1))
    {
        hmd::JacobiOut one = diagonal_group({hmd::Cx{181, 0}}, 0);
        check(one.shr[0] == 0 && one.er[0] == 0 && one.Rm[0][0].re == 0 && one.shm[0] == 2 * one.rp[0].k - 12,
              "one layer: shr = 0, shm = 2k - 12 at f = 0");
        std::vector<hmd::LayerParams> params{hmd::layer_params(one.dd[0], one.w.f, 0, 256)};
        std::vector<hmd::Cx> y(64, hmd::Cx{0, 0});
        y[0] = hmd::Cx{181, -362};
        hmd::JacobiTrace trace;
        hmd::ReOut out = hmd::jacobi_apply_re(one, 3, 16384, params, {0}, true, y, &trace);
        const hmd::Cx t = trace.T[0];
        bool halving = trace.s[0][0].re == t.re && trace.s[0][0].im == t.im;
        for (int n = 1; n <= 3; n++) {
            halving = halving && trace.s[n][0].re == trace.s[n - 1][0].re && trace.s[n][0].im == trace.s[n - 1][0].im;
        }
        check(std::abs(t.re - 4096) <= 1 && std::abs(t.im + 8192) <= 1,
              "T of y = h (1 - 2j) is 4096 - 8192j within one LSB");
        check(halving && out.xa[0].re == t.re, "s(0) = T is a fixed point of the update");
    }
}

// Weight and rounding of the update on a two-layer group
void test_jacobi_update() {
    std::printf("Jacobi update\n");
    hmd::JacobiOut j = diagonal_group({hmd::Cx{181, 0}, hmd::Cx{128, 0}}, 0);
    std::vector<hmd::LayerParams> params;
    for (int l = 0; l < 2; l++) {
        params.push_back(hmd::layer_params(j.dd[l], j.w.f, 0, 256));
    }
    std::vector<hmd::Cx> y(64, hmd::Cx{0, 0});
    y[0] = hmd::Cx{181, 0};
    y[1] = hmd::Cx{0, 128};

    // With R = 0 every update keeps s(0) = T, whatever the weight
    bool kept = true;
    for (uint32_t weight : {1u, 12345u, 32768u}) {
        hmd::JacobiTrace trace;
        hmd::jacobi_apply_re(j, 4, weight, params, {0, 0}, true, y, &trace);
        for (int n = 0; n <= 4; n++) {
            for (int l = 0; l < 2; l++) {
                kept = kept && trace.s[n][l].re == trace.T[l].re && trace.s[n][l].im == trace.T[l].im;
            }
        }
    }
    check(kept, "diagonal Gram: s(n) = T for w = 1, 12345 and 32768");

    // Coupled layers: the model's update equals the formula applied to its own trace
    hmd::GroupIn in{2, ~0ull, 0, 64, {}};
    in.h.assign(64, std::vector<hmd::Cx>(2, hmd::Cx{0, 0}));
    for (int k = 0; k < 64; k++) {
        in.h[k][0] = hmd::Cx{int64_t(97 * k % 4001) - 2000, int64_t(61 * k % 3989) - 2000};
        in.h[k][1] = hmd::Cx{(in.h[k][0].re * 3) / 5 + int64_t(13 * k % 1001) - 500, int64_t(41 * k % 3001) - 1500};
        y[k] = hmd::Cx{in.h[k][0].re - in.h[k][1].im, in.h[k][0].im + in.h[k][1].re};
    }
    hmd::JacobiOut coupled = hmd::jacobi_build(in);
    params.clear();
    for (int l = 0; l < 2; l++) {
        params.push_back(hmd::layer_params(coupled.dd[l], coupled.w.f, 0, 256));
    }
    bool recurrence = true;
    for (uint32_t weight : {1u, 20000u, 32767u, 32768u}) {
        hmd::JacobiTrace trace;
        hmd::jacobi_apply_re(coupled, 4, weight, params, {0, 0}, true, y, &trace);
        for (int n = 1; n <= 4; n++) {
            for (int l = 0; l < 2; l++) {
                const int other = 1 - l;
                auto row = [&](const std::vector<hmd::Cx>& v, bool imag) {
                    const hmd::Cx& r = coupled.Rm[l][other];
                    const hmd::Cx& x = v[other];
                    const hmd::Wide acc = imag ? hmd::Wide(r.re) * x.im + hmd::Wide(r.im) * x.re
                                               : hmd::Wide(r.re) * x.re - hmd::Wide(r.im) * x.im;
                    return hmd::sat(hmd::rnd(acc, coupled.shr[l]), 16);
                };
                for (int part = 0; part < 2; part++) {
                    const bool imag = part == 1;
                    const int64_t t = imag ? trace.T[l].im : trace.T[l].re;
                    const int64_t prev = imag ? trace.s[n - 1][l].im : trace.s[n - 1][l].re;
                    const int64_t e = t - row(trace.s[n - 1], imag) - prev;
                    const int64_t want = hmd::sat(prev + hmd::rnd(hmd::Wide(weight) * e, 15), 16);
                    const int64_t got = imag ? trace.s[n][l].im : trace.s[n][l].re;
                    recurrence = recurrence && got == want;
                }
            }
        }
    }
    check(coupled.er[0] > 0 && coupled.shr[0] > 0, "coupled layers: row exponent and shift set");
    check(recurrence, "s(n) = sat16(s(n-1) + rnd(w e, 15)) for w = 1, 20000, 32767 and 32768");
}

}  // namespace

int main() {
    std::mt19937_64 rng(20240611);

    test_recip();
    test_labels();
    test_level_spacing();
    test_pivot_threshold();
    test_hermitian(rng);
    test_precode_gram();
    test_power_stage();
    test_align_stage();
    test_apply_tx();

    const std::vector<Scenario> scenarios = {
        {"64 x 16, 256-QAM", 64, 16, ~0ull, 30.0, 12, 3, 16},
        {"64 x 16, 64-QAM", 64, 16, ~0ull, 20.0, 8, 2, 64},
        {"64 x 16, QPSK", 64, 16, ~0ull, 10.0, 8, 0, 2},
        {"64 x 1", 64, 1, ~0ull, 10.0, 8, 1, 64},
        {"16 x 4 reduced size", 16, 4, 0xFFFFull, 20.0, 8, 3, 64},
        {"32 of 64 antennas, 8 layers", 64, 8, 0x0000FFFF0000FFFFull, 25.0, 8, 2, 64},
        {"8 antennas in one block, 2 layers", 64, 2, 0x00000000FF000000ull, 15.0, 8, 1, 64},
    };
    for (const Scenario& sc : scenarios) {
        run_scenario(sc, rng);
    }
    test_singular(rng);

    const std::vector<DlScenario> downlink = {
        {"downlink 64 x 16", 64, 16, ~0ull, 20.0, 12, 24.0},
        {"downlink 64 x 16, 10 dB", 64, 16, ~0ull, 10.0, 6, 24.0},
        {"downlink 64 x 16, 30 dB", 64, 16, ~0ull, 30.0, 6, 24.0},
        {"downlink 64 x 2", 64, 2, ~0ull, 20.0, 12, 24.0},
        {"downlink 16 x 4 reduced size", 16, 4, 0xFFFFull, 20.0, 8, 12.0},
        {"downlink 32 of 64 antennas, 8 layers", 64, 8, 0x0000FFFF0000FFFFull, 25.0, 8, 24.0},
        {"downlink 8 antennas, 2 layers", 64, 2, 0x00000000FF000000ull, 15.0, 8, 0.0},
    };
    for (const DlScenario& sc : downlink) {
        run_downlink(sc, rng, false);
    }
    run_downlink({"downlink 64 x 8", 64, 8, ~0ull, 0.0, 6, 24.0}, rng, true);

    test_jacobi_build();
    test_jacobi_update();
    const std::vector<JacobiScenario> jacobi = {
        {"64 x 16, 256-QAM", 64, 16, ~0ull, 30.0, 8, 3, 4, 32768},
        {"64 x 16, 64-QAM", 64, 16, ~0ull, 20.0, 8, 2, 2, 32768},
        {"64 x 16, 16-QAM, w = 0.75", 64, 16, ~0ull, 15.0, 8, 1, 3, 24576},
        {"64 x 16, QPSK, w = 0.5", 64, 16, ~0ull, 10.0, 6, 0, 1, 16384},
        {"64 x 8", 64, 8, ~0ull, 20.0, 6, 3, 4, 32768},
        {"32 of 64 antennas, 8 layers", 64, 8, 0x0000FFFF0000FFFFull, 25.0, 6, 2, 4, 30000},
        {"16 x 4 reduced size", 16, 4, 0xFFFFull, 20.0, 6, 1, 4, 32768},
        {"64 x 1", 64, 1, ~0ull, 10.0, 4, 1, 2, 32768},
    };
    for (const JacobiScenario& sc : jacobi) {
        run_jacobi(sc, rng, -50.0);
    }

    std::printf("%s: %d failure(s)\n", failures ? "FAILED" : "passed", failures);
    return failures ? 1 : 0;
}
