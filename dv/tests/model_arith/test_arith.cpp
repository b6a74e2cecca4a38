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
    std::vector<int64_t> position(1u << m);
    for (unsigned code = 0; code < position.size(); code++) {
        int n = 0;
        for (int i = m - 1; i >= 0; i--) {
            int sign = 1 - 2 * int((code >> i) & 1);
            n = i == m - 1 ? sign : sign * ((1 << (m - 1 - i)) - n);
        }
        position[code] = std::llround(n * 4096.0 / std::sqrt(kPower[mod]));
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

}  // namespace

int main() {
    std::mt19937_64 rng(20240611);

    test_recip();
    test_labels();
    test_hermitian(rng);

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

    std::printf("%s: %d failure(s)\n", failures ? "FAILED" : "passed", failures);
    return failures ? 1 : 0;
}
