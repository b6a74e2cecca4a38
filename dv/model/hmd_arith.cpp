// Detector and precoder arithmetic

#include "hmd_arith.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <stdexcept>

namespace hmd {

namespace {

constexpr int kMantBits = 24;
constexpr int kCholBits = 18;
constexpr int kWorkBits = 24;
constexpr int kAccBits = 40;
constexpr int kWeightBits = 16;
constexpr int kSymbolBits = 16;
constexpr int kCoefBits = 24;
constexpr int kCoefFrac = 21;
constexpr int64_t kPivotMin = int64_t(1) << 21;
constexpr int kPivotRelShift = 6;
constexpr int64_t kLlrMax = 127;
constexpr int64_t kJacobiDiagMin = int64_t(1) << 5;
constexpr int kJacobiIterMax = 4;

Wide shift_left(Wide x, int n) {
    return x * (Wide(1) << n);
}

// Floor division by 2^n, exact for negative values
Wide floor_shift(Wide x, int n) {
    Wide scale = Wide(1) << n;
    Wide q = x / scale;
    if (q * scale != x && x < 0) {
        q -= 1;
    }
    return q;
}

int64_t narrow(Wide x) {
    if (x > Wide(INT64_MAX) || x < Wide(INT64_MIN)) {
        throw std::overflow_error("hmd model value exceeds 64 bits");
    }
    return int64_t(x);
}

Wide rnd_wide(Wide x, int shift) {
    if (shift <= 0) {
        return shift_left(x, -shift);
    }
    return floor_shift(x + (Wide(1) << (shift - 1)), shift);
}

Wide sat_wide(Wide x, int bits) {
    Wide hi = (Wide(1) << (bits - 1)) - 1;
    Wide lo = -(Wide(1) << (bits - 1));
    return x > hi ? hi : (x < lo ? lo : x);
}

Cx cmul(const Cx& a, const Cx& b) {
    return Cx{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

Cx conj(const Cx& a) {
    return Cx{a.re, -a.im};
}

Cx rnd_sat(const Cx& a, int shift, int bits) {
    return Cx{sat(rnd_wide(a.re, shift), bits), sat(rnd_wide(a.im, shift), bits)};
}

// Scale a wide complex sum by an unsigned mantissa and round
Cx scale_sat(const Cx& a, uint32_t mant, int shift, int bits) {
    return Cx{sat(rnd_wide(Wide(a.re) * mant, shift), bits),
              sat(rnd_wide(Wide(a.im) * mant, shift), bits)};
}

void check_acc(const Cx& a, int bits) {
    int64_t lim = int64_t(1) << (bits - 1);
    if (a.re >= lim || a.re < -lim || a.im >= lim || a.im < -lim) {
        throw std::overflow_error("hmd model accumulator exceeds its width");
    }
}

RecipTable build_recip_table() {
    RecipTable t{};
    t.bound[0] = 1u << 21;
    for (int i = 1; i < kRecipSegments; i++) {
        double point = std::pow(4.0, double(i) / kRecipSegments);
        t.bound[i] = uint32_t(std::llround(256.0 * point)) << 13;
    }
    t.bound[kRecipSegments] = 1u << 23;

    for (int s = 0; s < kRecipSegments; s++) {
        t.x0[s] = uint32_t((uint64_t(t.bound[s]) + t.bound[s + 1]) / 2);
        double x0 = double(t.x0[s]) / double(1 << 22);
        double one = double(1 << 24);
        t.recip[s][0] = int32_t(std::llround(one / x0));
        t.recip[s][1] = int32_t(std::llround(-one / (x0 * x0)));
        t.recip[s][2] = int32_t(std::llround(one / (x0 * x0 * x0)));
        t.rsqrt[s][0] = int32_t(std::llround(one * std::pow(x0, -0.5)));
        t.rsqrt[s][1] = int32_t(std::llround(-0.5 * one * std::pow(x0, -1.5)));
        t.rsqrt[s][2] = int32_t(std::llround(0.375 * one * std::pow(x0, -2.5)));
    }
    return t;
}

uint32_t taylor(const std::array<int32_t, 3>& c, int64_t t) {
    int64_t u = c[1] + rnd(Wide(c[2]) * t, 22);
    int64_t w = c[0] + rnd(Wide(u) * t, 22);
    return uint32_t(usat(rnd_wide(w, 2), kMantBits));
}

}  // namespace

int64_t rnd(Wide x, int shift) {
    return narrow(rnd_wide(x, shift));
}

int64_t sat(Wide x, int bits) {
    return narrow(sat_wide(x, bits));
}

int64_t usat(Wide x, int bits) {
    Wide hi = (Wide(1) << bits) - 1;
    return narrow(x > hi ? hi : (x < 0 ? Wide(0) : x));
}

int bitlen(uint64_t x) {
    int n = 0;
    while (x != 0) {
        n++;
        x >>= 1;
    }
    return n;
}

const RecipTable& recip_table() {
    static const RecipTable table = build_recip_table();
    return table;
}

RecipOut recip(uint32_t v) {
    RecipOut out{0, (1u << kMantBits) - 1, (1u << kMantBits) - 1, true};
    if (v == 0) {
        return out;
    }

    // Normalize to (0.5, 2]
    int k = 0;
    while (k < 16 && uint64_t(v) > (uint64_t(2) << (2 * k))) {
        k++;
    }
    uint64_t xi = uint64_t(floor_shift(Wide(v) << 22, 2 * k));

    // Find the segment
    const RecipTable& table = recip_table();
    int s = 0;
    for (int i = 1; i < kRecipSegments; i++) {
        if (xi >= table.bound[i]) {
            s = i;
        }
    }

    // Evaluate both polynomials
    int64_t t = int64_t(xi) - int64_t(table.x0[s]);
    out.k = k;
    out.mr = taylor(table.recip[s], t);
    out.ms = taylor(table.rsqrt[s], t);
    out.zero = false;
    return out;
}

namespace {

std::vector<std::vector<Cx>> masked_estimates(const GroupIn& in) {
    std::vector<std::vector<Cx>> h(in.num_ant, std::vector<Cx>(in.layers, Cx{0, 0}));
    for (int k = 0; k < in.num_ant; k++) {
        if ((in.mask >> k) & 1) {
            for (int l = 0; l < in.layers; l++) {
                h[k][l] = in.h[k][l];
            }
        }
    }
    return h;
}

// One entry of the forward substitution from its right-hand side (F=31),
// with the rows of Z above l already formed
Cx forward_entry(const WeightOut& w, int l, int c, Wide sre, Wide sim) {
    for (int j = 0; j < l; j++) {
        Cx p = cmul(w.L[l][j], w.Z[j][c]);
        sre -= p.re;
        sim -= p.im;
    }
    Cx sr{sat(rnd_wide(sre, 9), 32), sat(rnd_wide(sim, 9), 32)};
    return scale_sat(sr, w.piv[l].ms, 13 + w.piv[l].k, kWorkBits);
}

// Row exponents, mantissas and apply shifts of the W slot from 24-bit rows
void weight_rows(WeightOut& w, const std::vector<std::vector<Cx>>& rows) {
    const int layers = w.layers;
    const int ants = w.num_ant;
    w.e.assign(layers, 0);
    w.sh.assign(layers, 0);
    w.Wm.assign(layers, std::vector<Cx>(ants, Cx{0, 0}));
    for (int l = 0; l < layers; l++) {
        uint64_t peak_row = 0;
        for (int k = 0; k < ants; k++) {
            if ((w.mask >> k) & 1) {
                peak_row = std::max<uint64_t>(peak_row, uint64_t(std::llabs(rows[l][k].re)));
                peak_row = std::max<uint64_t>(peak_row, uint64_t(std::llabs(rows[l][k].im)));
            }
        }
        w.e[l] = std::max(0, bitlen(peak_row) - 15);
        for (int k = 0; k < ants; k++) {
            w.Wm[l][k] = rnd_sat(rows[l][k], w.e[l], kWeightBits);
        }
        w.sh[l] = w.f + 11 - w.e[l];
    }
}

}  // namespace

WeightOut gram_stage(const GroupIn& in) {
    const int layers = in.layers;
    const int ants = in.num_ant;
    if (layers < 1 || layers > 16 || ants < 1 || ants > 64 || int(in.h.size()) < ants) {
        throw std::invalid_argument("weight_build: bad group size");
    }

    WeightOut w{};
    w.layers = layers;
    w.num_ant = ants;
    w.mask = in.mask;
    w.reg = in.reg;
    w.near_singular = false;
    std::vector<std::vector<Cx>> h = masked_estimates(in);

    // Form the Gram matrix
    w.G.assign(layers, std::vector<Cx>(layers, Cx{0, 0}));
    for (int i = 0; i < layers; i++) {
        for (int j = i; j < layers; j++) {
            Cx acc{0, 0};
            for (int k = 0; k < ants; k++) {
                Cx p = cmul(conj(h[k][i]), h[k][j]);
                acc.re += p.re;
                acc.im += p.im;
            }
            if (i == j) {
                acc.re += in.reg;
            }
            check_acc(acc, kAccBits);
            w.G[i][j] = acc;
        }
    }

    // Pick the block exponent
    uint64_t peak = 0;
    for (int i = 0; i < layers; i++) {
        peak = std::max<uint64_t>(peak, uint64_t(w.G[i][i].re));
    }
    int p = bitlen(peak);
    w.f = int(floor_shift(p - 16 + 1, 1));

    w.A.assign(layers, std::vector<Cx>(layers, Cx{0, 0}));
    for (int i = 0; i < layers; i++) {
        for (int j = i; j < layers; j++) {
            w.A[i][j] = rnd_sat(w.G[i][j], 2 * w.f, kCholBits);
        }
    }
    return w;
}

void cholesky_stage(WeightOut& w) {
    const int layers = w.layers;
    w.near_singular = false;
    w.d.assign(layers, 0);
    w.residue.assign(layers, 0);
    w.piv.assign(layers, RecipOut{});
    w.L.assign(layers, std::vector<Cx>(layers, Cx{0, 0}));
    for (int j = 0; j < layers; j++) {
        for (int i = j; i < layers; i++) {
            // The lower triangle of A is the conjugate of the upper
            Cx a = conj(w.A[j][i]);
            a.re *= int64_t(1) << 16;
            a.im *= int64_t(1) << 16;
            for (int k = 0; k < j; k++) {
                Cx p = cmul(w.L[i][k], conj(w.L[j][k]));
                a.re -= p.re;
                a.im -= p.im;
            }

            if (i == j) {
                int64_t pivot = a.re;
                int64_t threshold = pivot_threshold(w.A[j][j].re);
                w.residue[j] = pivot;
                if (pivot < threshold) {
                    pivot = threshold;
                    w.near_singular = true;
                }
                pivot = std::min<int64_t>(pivot, 0xFFFFFFFFll);
                w.d[j] = pivot;
                w.piv[j] = recip(uint32_t(pivot));
            } else {
                Cx ar = rnd_sat(a, 12, 24);
                w.L[i][j] = scale_sat(ar, w.piv[j].ms, 10 + w.piv[j].k, kCholBits);
            }
        }
    }
}

void substitution_stage(const GroupIn& in, WeightOut& w) {
    const int layers = w.layers;
    const int ants = w.num_ant;
    std::vector<std::vector<Cx>> h = masked_estimates(in);

    // Forward substitution over antenna and identity columns
    const int cols = ants + layers;
    w.Z.assign(layers, std::vector<Cx>(cols, Cx{0, 0}));
    for (int c = 0; c < cols; c++) {
        for (int l = 0; l < layers; l++) {
            Wide sre;
            Wide sim;
            if (c < ants) {
                Cx b = conj(h[c][l]);
                sre = shift_left(b.re, 23 - w.f);
                sim = shift_left(b.im, 23 - w.f);
            } else {
                sre = (c - ants == l) ? (Wide(1) << 31) : 0;
                sim = 0;
            }
            w.Z[l][c] = forward_entry(w, l, c, sre, sim);
        }
    }

    // Diagonal of the inverse
    w.dd.assign(layers, 0);
    for (int m = 0; m < layers; m++) {
        Wide sum = 0;
        for (int l = 0; l < layers; l++) {
            const Cx& z = w.Z[l][ants + m];
            sum += Wide(z.re) * z.re + Wide(z.im) * z.im;
        }
        w.dd[m] = uint32_t(usat(rnd_wide(sum, 14), 32));
    }

    // Backward substitution
    w.Wf.assign(layers, std::vector<Cx>(ants, Cx{0, 0}));
    for (int k = 0; k < ants; k++) {
        for (int l = layers - 1; l >= 0; l--) {
            Wide tre = Wide(w.Z[l][k].re) << 16;
            Wide tim = Wide(w.Z[l][k].im) << 16;
            for (int j = l + 1; j < layers; j++) {
                Cx p = cmul(conj(w.L[j][l]), w.Wf[j][k]);
                tre -= p.re;
                tim -= p.im;
            }
            Cx tr{sat(rnd_wide(tre, 9), 32), sat(rnd_wide(tim, 9), 32)};
            w.Wf[l][k] = scale_sat(tr, w.piv[l].ms, 13 + w.piv[l].k, kWorkBits);
        }
    }

    weight_rows(w, w.Wf);
}

WeightOut weight_build(const GroupIn& in) {
    WeightOut w = gram_stage(in);
    cholesky_stage(w);
    substitution_stage(in, w);
    return w;
}

LayerParams layer_params(uint32_t dd, int f, uint32_t reg, uint32_t llr_scale) {
    LayerParams prm{};
    const int64_t one = int64_t(1) << 24;

    // Normalized variance, gain and interference
    prm.s2 = uint32_t(usat(rnd_wide(reg, 2 * f - 16), 32));
    int64_t eta = std::min<int64_t>(one, rnd(Wide(prm.s2) * dd, 24));
    int64_t mu = one - eta;
    int64_t nu2 = std::max<int64_t>(1, rnd(Wide(mu) * eta, 24));
    int64_t muc = std::max<int64_t>(1, mu);
    prm.eta = uint32_t(eta);
    prm.mu = uint32_t(mu);
    prm.nu2 = uint64_t(nu2);

    RecipOut gain = recip(uint32_t(muc));
    RecipOut noise = recip(uint32_t(nu2));
    prm.mg = gain.mr;
    prm.kg = gain.k;
    prm.mn = noise.mr;
    prm.kn = noise.k;

    // LLR multiplier
    int64_t c1 = rnd(Wide(mu) * mu, 24);
    int64_t c2 = rnd(Wide(c1) * noise.mr, 22);
    int64_t c3 = c2 * int64_t(llr_scale);
    int ce = std::max(0, bitlen(uint64_t(c3)) - 16);
    prm.cm = uint32_t(std::min<int64_t>(0xFFFF, rnd(c3, ce)));
    prm.cs = 32 + 2 * noise.k - ce;
    return prm;
}

int bits_per_symbol(int mod_code) {
    return 2 * (mod_code + 1);
}

int gray_level(int levels_bits, unsigned code) {
    // Innermost bit first: n_1 = 1 - 2c, n_m = (1 - 2c0) * (2^(m-1) - n_(m-1))
    int n = 1 - 2 * int((code >> (levels_bits - 1)) & 1);
    for (int i = levels_bits - 2; i >= 0; i--) {
        int sign = 1 - 2 * int((code >> i) & 1);
        n = sign * ((1 << (levels_bits - 1 - i)) - n);
    }
    return n;
}

int64_t level_spacing(int mod_code) {
    // round(4096 / sqrt(K)) for K = 2, 10, 42, 170
    static const int64_t kSpacing[4] = {2896, 1295, 632, 314};
    return kSpacing[mod_code & 3];
}

int64_t level_position(int mod_code, int level) {
    return level * level_spacing(mod_code);
}

namespace {

// Positions P(n) indexed by the label bits of one dimension
struct LevelTable {
    std::array<std::array<int64_t, 16>, 4> position;

    LevelTable() : position() {
        for (int mod_code = 0; mod_code < 4; mod_code++) {
            int m = bits_per_symbol(mod_code) / 2;
            for (unsigned code = 0; code < (1u << m); code++) {
                position[mod_code][code] = level_position(mod_code, gray_level(m, code));
            }
        }
    }
};

const LevelTable& level_table() {
    static const LevelTable table;
    return table;
}

}  // namespace

int64_t llr_distance(int mod_code, int ci, int64_t z) {
    const int m = bits_per_symbol(mod_code) / 2;
    const std::array<int64_t, 16>& position = level_table().position[mod_code];
    int64_t best[2] = {INT64_MAX, INT64_MAX};
    for (unsigned code = 0; code < (1u << m); code++) {
        int64_t diff = z - position[code];
        int64_t dist = diff * diff;
        int bit = (code >> ci) & 1;
        best[bit] = std::min(best[bit], dist);
    }
    return best[1] - best[0];
}

namespace {

// z, LLRs and saturation count of one element from its biased estimate xa
void demap_element(ReOut& out, const std::vector<LayerParams>& params, const std::vector<int>& mod,
                   bool symbol_out) {
    const int layers = int(out.xa.size());
    out.z.assign(layers, Cx{0, 0});
    out.llr.clear();
    out.saturated = 0;
    for (int l = 0; l < layers; l++) {
        // Remove the bias
        const LayerParams& prm = params[l];
        Wide zre = rnd_wide(Wide(out.xa[l].re) * prm.mg, 2 * prm.kg - 2);
        Wide zim = rnd_wide(Wide(out.xa[l].im) * prm.mg, 2 * prm.kg - 2);
        out.z[l] = Cx{sat(zre, kSymbolBits), sat(zim, kSymbolBits)};
        if (symbol_out) {
            out.saturated += (out.z[l].re != zre) + (out.z[l].im != zim);
            continue;
        }

        // Max-log LLRs, b0 first
        const int q = bits_per_symbol(mod[l]);
        for (int i = 0; i < q; i++) {
            int64_t part = (i % 2 == 0) ? out.z[l].re : out.z[l].im;
            int64_t dist = llr_distance(mod[l], i / 2, part);
            int64_t value = rnd(Wide(dist) * prm.cm, prm.cs);
            if (value > kLlrMax || value < -kLlrMax) {
                out.saturated++;
                value = value > 0 ? kLlrMax : -kLlrMax;
            }
            out.llr.push_back(int(value));
        }
    }
}

// Exact-mode apply of the W slot rows to one element
std::vector<Cx> apply_rows(const WeightOut& w, const std::vector<Cx>& y) {
    const int layers = w.layers;
    std::vector<Cx> xa(layers, Cx{0, 0});
    for (int l = 0; l < layers; l++) {
        Cx acc{0, 0};
        for (int k = 0; k < w.num_ant; k++) {
            if ((w.mask >> k) & 1) {
                Cx p = cmul(w.Wm[l][k], y[k]);
                acc.re += p.re;
                acc.im += p.im;
            }
        }
        check_acc(acc, kAccBits);
        xa[l] = rnd_sat(acc, w.sh[l], kSymbolBits);
    }
    return xa;
}

}  // namespace

ReOut apply_re(const WeightOut& w, const std::vector<LayerParams>& params,
               const std::vector<int>& mod, bool symbol_out, const std::vector<Cx>& y) {
    ReOut out{};
    out.xa = apply_rows(w, y);
    demap_element(out, params, mod, symbol_out);
    return out;
}

JacobiOut jacobi_build(const GroupIn& in) {
    JacobiOut j{};
    j.w = gram_stage(in);
    const int layers = j.w.layers;
    const int ants = j.w.num_ant;
    const int f = j.w.f;
    std::vector<std::vector<Cx>> h = masked_estimates(in);

    // Factor as in exact mode for the flag, because a copied column has a
    // regular diagonal
    cholesky_stage(j.w);
    j.near_singular = j.w.near_singular;

    // Clamp and invert the diagonal
    j.P.assign(layers, 0);
    j.rp.assign(layers, RecipOut{});
    for (int l = 0; l < layers; l++) {
        j.P[l] = uint32_t(std::max(j.w.A[l][l].re, kJacobiDiagMin));
        j.rp[l] = recip(j.P[l]);
    }

    // Matched filter rows and shifts
    j.Hm.assign(layers, std::vector<Cx>(ants, Cx{0, 0}));
    j.shm.assign(layers, 0);
    for (int l = 0; l < layers; l++) {
        for (int k = 0; k < ants; k++) {
            j.Hm[l][k] = Cx{h[k][l].re, sat(-Wide(h[k][l].im), kSymbolBits)};
        }
        j.shm[l] = 2 * f + 2 * j.rp[l].k - 12;
    }

    // Iteration matrix, one exponent per row
    j.X.assign(layers, std::vector<Cx>(layers, Cx{0, 0}));
    j.Rm.assign(layers, std::vector<Cx>(layers, Cx{0, 0}));
    j.er.assign(layers, 0);
    j.shr.assign(layers, 0);
    for (int r = 0; r < layers; r++) {
        uint64_t peak = 0;
        for (int c = 0; c < layers; c++) {
            if (c == r) {
                continue;
            }
            const Cx a = c > r ? j.w.A[r][c] : conj(j.w.A[c][r]);
            j.X[r][c] = Cx{a.re * int64_t(j.rp[r].mr), a.im * int64_t(j.rp[r].mr)};
            peak = std::max<uint64_t>(peak, uint64_t(std::llabs(j.X[r][c].re)));
            peak = std::max<uint64_t>(peak, uint64_t(std::llabs(j.X[r][c].im)));
        }
        j.er[r] = std::max(0, bitlen(peak) - 15);
        for (int c = 0; c < layers; c++) {
            j.Rm[r][c] = rnd_sat(j.X[r][c], j.er[r], kWeightBits);
        }
        j.shr[r] = peak > 0 ? 22 + 2 * j.rp[r].k - j.er[r] : 0;
    }

    // Diagonal of P^-1 for the parameter step
    j.dd.assign(layers, 0);
    for (int l = 0; l < layers; l++) {
        j.dd[l] = uint32_t(usat(rnd_wide(j.rp[l].mr, 2 * j.rp[l].k - 10), 32));
    }
    return j;
}

namespace {

// R v with one rounding per row
std::vector<Cx> jacobi_product(const JacobiOut& j, const std::vector<Cx>& v) {
    const int layers = int(v.size());
    std::vector<Cx> out(layers, Cx{0, 0});
    for (int r = 0; r < layers; r++) {
        Cx acc{0, 0};
        for (int c = 0; c < layers; c++) {
            Cx p = cmul(j.Rm[r][c], v[c]);
            acc.re += p.re;
            acc.im += p.im;
        }
        check_acc(acc, kAccBits);
        out[r] = rnd_sat(acc, j.shr[r], kSymbolBits);
    }
    return out;
}

}  // namespace

ReOut jacobi_apply_re(const JacobiOut& j, int iterations, uint32_t weight,
                      const std::vector<LayerParams>& params, const std::vector<int>& mod,
                      bool symbol_out, const std::vector<Cx>& y, JacobiTrace* trace) {
    if (iterations < 1 || iterations > kJacobiIterMax || weight < 1 || weight > 32768) {
        throw std::invalid_argument("jacobi_apply_re: iteration count or weight out of range");
    }
    const int layers = j.w.layers;
    const uint64_t mask = j.w.mask;

    // Matched filter and T = P^-1 b
    std::vector<Cx> b(layers, Cx{0, 0});
    std::vector<Cx> t(layers, Cx{0, 0});
    for (int l = 0; l < layers; l++) {
        Cx acc{0, 0};
        for (int k = 0; k < j.w.num_ant; k++) {
            if ((mask >> k) & 1) {
                Cx p = cmul(j.Hm[l][k], y[k]);
                acc.re += p.re;
                acc.im += p.im;
            }
        }
        check_acc(acc, kAccBits);
        b[l] = rnd_sat(acc, j.shm[l], kSymbolBits);
        t[l] = scale_sat(b[l], j.rp[l].mr, 22, kSymbolBits);
    }

    // Initial estimate s(0) = (I - R) T
    std::vector<std::vector<Cx>> s(iterations + 1, std::vector<Cx>(layers, Cx{0, 0}));
    std::vector<Cx> rt = jacobi_product(j, t);
    for (int l = 0; l < layers; l++) {
        s[0][l] = Cx{sat(Wide(t[l].re) - rt[l].re, kSymbolBits),
                     sat(Wide(t[l].im) - rt[l].im, kSymbolBits)};
    }

    // Weighted iterations
    for (int n = 1; n <= iterations; n++) {
        std::vector<Cx> u = jacobi_product(j, s[n - 1]);
        for (int l = 0; l < layers; l++) {
            const Cx& prev = s[n - 1][l];
            const int64_t ere = t[l].re - u[l].re - prev.re;
            const int64_t eim = t[l].im - u[l].im - prev.im;
            s[n][l] = Cx{sat(Wide(prev.re) + rnd_wide(Wide(weight) * ere, 15), kSymbolBits),
                         sat(Wide(prev.im) + rnd_wide(Wide(weight) * eim, 15), kSymbolBits)};
        }
    }

    ReOut out{};
    out.xa = s[iterations];
    demap_element(out, params, mod, symbol_out);
    if (trace != nullptr) {
        trace->b = b;
        trace->T = t;
        trace->s = s;
    }
    return out;
}

int64_t pivot_threshold(int64_t diagonal) {
    return std::max(kPivotMin, diagonal * (int64_t(1) << kPivotRelShift));
}

namespace {

int bitlen_wide(Wide x) {
    int n = 0;
    while (x != 0) {
        n++;
        x >>= 1;
    }
    return n;
}

}  // namespace

WeightOut precode_gram_stage(const GroupIn& in) {
    // Conjugate the uplink sums before rounding, because rnd rounds half up
    // and is not odd
    WeightOut w = gram_stage(in);
    for (int i = 0; i < w.layers; i++) {
        for (int j = i; j < w.layers; j++) {
            w.G[i][j] = conj(w.G[i][j]);
            w.A[i][j] = rnd_sat(w.G[i][j], 2 * w.f, kCholBits);
        }
    }
    return w;
}

void precode_substitution_stage(const GroupIn& in, WeightOut& w) {
    const int layers = w.layers;
    const int ants = w.num_ant;
    std::vector<std::vector<Cx>> h = masked_estimates(in);

    // Forward substitution with the channel as right-hand side
    w.Z.assign(layers, std::vector<Cx>(ants, Cx{0, 0}));
    for (int c = 0; c < ants; c++) {
        for (int l = 0; l < layers; l++) {
            Wide sre = shift_left(h[c][l].re, 23 - w.f);
            Wide sim = shift_left(h[c][l].im, 23 - w.f);
            for (int j = 0; j < l; j++) {
                Cx p = cmul(w.L[l][j], w.Z[j][c]);
                sre -= p.re;
                sim -= p.im;
            }
            Cx sr{sat(rnd_wide(sre, 9), 32), sat(rnd_wide(sim, 9), 32)};
            w.Z[l][c] = scale_sat(sr, w.piv[l].ms, 13 + w.piv[l].k, kWorkBits);
        }
    }

    // Backward substitution
    w.Wf.assign(layers, std::vector<Cx>(ants, Cx{0, 0}));
    for (int k = 0; k < ants; k++) {
        for (int l = layers - 1; l >= 0; l--) {
            Wide tre = Wide(w.Z[l][k].re) << 16;
            Wide tim = Wide(w.Z[l][k].im) << 16;
            for (int j = l + 1; j < layers; j++) {
                Cx p = cmul(conj(w.L[j][l]), w.Wf[j][k]);
                tre -= p.re;
                tim -= p.im;
            }
            Cx tr{sat(rnd_wide(tre, 9), 32), sat(rnd_wide(tim, 9), 32)};
            w.Wf[l][k] = scale_sat(tr, w.piv[l].ms, 13 + w.piv[l].k, kWorkBits);
        }
    }
    w.dd.clear();
    w.e.clear();
    w.Wm.clear();
    w.sh.clear();
}

PrecodeOut power_stage(const WeightOut& w, const std::vector<uint32_t>& power) {
    const int layers = w.layers;
    const int ants = w.num_ant;
    if (int(power.size()) < layers || int(w.Wf.size()) < layers) {
        throw std::invalid_argument("power_stage: missing layer");
    }

    PrecodeOut p{};
    p.w = w;
    p.near_singular = w.near_singular;
    p.layers = layers;
    p.num_ant = ants;
    p.mask = w.mask;
    p.power.assign(power.begin(), power.begin() + layers);
    p.n.assign(layers, 0);
    p.m.assign(layers, 0);
    p.q.assign(layers, 0);
    p.v.assign(layers, 0);
    p.rs.assign(layers, RecipOut{});
    p.pe.assign(layers, 0);
    p.g.assign(layers, 0);
    p.cf.assign(ants, std::vector<Cx>(layers, Cx{0, 0}));

    for (int l = 0; l < layers; l++) {
        const uint32_t pw = p.power[l] & 0xFFFF;
        if (pw == 0) {
            throw std::invalid_argument("power_stage: zero layer power");
        }

        // Squared norm of the row and its reduction to 32 bits
        Wide norm = 0;
        for (int k = 0; k < ants; k++) {
            if ((w.mask >> k) & 1) {
                norm += Wide(w.Wf[l][k].re) * w.Wf[l][k].re + Wide(w.Wf[l][k].im) * w.Wf[l][k].im;
            }
        }
        p.n[l] = uint64_t(norm);
        p.m[l] = norm * pw;
        p.q[l] = std::max(0, (bitlen_wide(p.m[l]) - 32 + 1) / 2);
        p.v[l] = uint32_t(usat(rnd_wide(p.m[l], 2 * p.q[l]), 32));
        p.rs[l] = recip(p.v[l]);

        // Gain with the power normalized to 16 bits
        p.pe[l] = 16 - bitlen(pw);
        p.g[l] = uint32_t(rnd(Wide(uint64_t(pw) << p.pe[l]) * p.rs[l].ms, 16));

        // Conjugated, scaled coefficients
        const int shift = p.rs[l].k + p.q[l] + p.pe[l] - 8;
        for (int k = 0; k < ants; k++) {
            Cx c = conj(w.Wf[l][k]);
            p.cf[k][l] = Cx{sat(rnd_wide(Wide(c.re) * p.g[l], shift), kCoefBits),
                            sat(rnd_wide(Wide(c.im) * p.g[l], shift), kCoefBits)};
        }
    }
    align_stage(p);
    return p;
}

void align_stage(PrecodeOut& p) {
    const int layers = p.layers;
    const int ants = p.num_ant;
    p.e.assign(ants, 0);
    p.sh.assign(ants, 0);
    p.Cm.assign(ants, std::vector<Cx>(layers, Cx{0, 0}));
    for (int k = 0; k < ants; k++) {
        uint64_t peak = 0;
        for (int l = 0; l < layers; l++) {
            peak = std::max<uint64_t>(peak, uint64_t(std::llabs(p.cf[k][l].re)));
            peak = std::max<uint64_t>(peak, uint64_t(std::llabs(p.cf[k][l].im)));
        }
        p.e[k] = std::max(0, bitlen(peak) - 15);
        for (int l = 0; l < layers; l++) {
            p.Cm[k][l] = rnd_sat(p.cf[k][l], p.e[k], kWeightBits);
        }
        p.sh[k] = kCoefFrac - p.e[k];
    }
}

PrecodeOut precode_build(const GroupIn& in, const std::vector<uint32_t>& power) {
    WeightOut w = precode_gram_stage(in);
    cholesky_stage(w);
    precode_substitution_stage(in, w);
    return power_stage(w, power);
}

TxOut apply_tx(const PrecodeOut& p, const std::vector<Cx>& s) {
    TxOut out{};
    out.tx.assign(p.num_ant, Cx{0, 0});
    for (int k = 0; k < p.num_ant; k++) {
        if (!((p.mask >> k) & 1)) {
            continue;
        }
        Cx acc{0, 0};
        for (int l = 0; l < p.layers; l++) {
            Cx prod = cmul(p.Cm[k][l], s[l]);
            acc.re += prod.re;
            acc.im += prod.im;
        }
        check_acc(acc, kAccBits);
        Wide re = rnd_wide(acc.re, p.sh[k]);
        Wide im = rnd_wide(acc.im, p.sh[k]);
        out.tx[k] = Cx{sat(re, kSymbolBits), sat(im, kSymbolBits)};
        out.saturated += (out.tx[k].re != re) + (out.tx[k].im != im);
    }
    return out;
}

namespace {

constexpr int kKbestKeep = 10;
constexpr int kKbestRowWords = 16;
constexpr int kKbestLWidth = 36;
constexpr int kKbestDLsb = 288;
constexpr int kKbestMsLsb = 320;
constexpr int kKbestKLsb = 344;
constexpr int kKbestPermLsb = 349;
constexpr int kKbestModLsb = 353;
constexpr int kKbestTargetBits = 24;
constexpr int kKbestPedBits = 40;
constexpr int64_t kKbestEstimateMax = int64_t(1) << 16;
constexpr int kLevelShift = 10;

// Reciprocal of the level spacing (truncated, as the RTL constants are)
int64_t inverse_spacing(int mod_code) {
    static const int64_t kInverse[4] = {5793, 12955, 26546, 53430};
    return kInverse[mod_code & 3];
}

// A with rows and columns in position order, upper triangle
std::vector<std::vector<Cx>> permuted_gram(const WeightOut& w, const std::vector<int>& perm) {
    const int layers = int(perm.size());
    std::vector<std::vector<Cx>> ap(layers, std::vector<Cx>(layers, Cx{0, 0}));
    for (int i = 0; i < layers; i++) {
        for (int j = i; j < layers; j++) {
            int u = perm[i];
            int v = perm[j];
            ap[i][j] = u <= v ? w.A[u][v] : conj(w.A[v][u]);
        }
    }
    return ap;
}

// Exact-mode factorization of A in the order perm
WeightOut factor_permuted(const WeightOut& w, const std::vector<int>& perm) {
    WeightOut wp = w;
    wp.A = permuted_gram(w, perm);
    cholesky_stage(wp);
    return wp;
}

// Unsigned field of a record row, LSB first
void put_field(std::vector<uint32_t>& row, int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; b++) {
        if ((value >> b) & 1) {
            row[(lsb + b) / 32] |= 1u << ((lsb + b) % 32);
        }
    }
}

// 16-bit mantissa and exponent of an unsigned product
uint32_t mantissa16(Wide value, int& exponent) {
    exponent = std::max(0, bitlen_wide(value) - 16);
    return uint32_t(std::min<int64_t>(0xFFFF, rnd(value, exponent)));
}

int levels_of(int mod_code) {
    return 1 << (bits_per_symbol(mod_code) / 2);
}

// Estimate (bI, bQ) of a path at level v, F=10
std::array<int64_t, 2> level_estimate(const KbestLevelConst& lc, int v, const Cx& yt,
                                      const std::vector<std::array<int, 2>>& lev) {
    Wide tre = shift_left(yt.re, 4);
    Wide tim = shift_left(yt.im, 4);
    for (int u = 0; u < v; u++) {
        const Cx& r = lc.rs[u];
        const int ni = lev[u][0];
        const int nq = lev[u][1];
        tre -= Wide(r.re) * ni - Wide(r.im) * nq;
        tim -= Wide(r.re) * nq + Wide(r.im) * ni;
    }
    const int64_t t[2] = {sat(tre, kKbestTargetBits), sat(tim, kKbestTargetBits)};
    std::array<int64_t, 2> b{};
    for (int axis = 0; axis < 2; axis++) {
        int64_t x = rnd(Wide(t[axis]) * lc.gi, lc.k);
        b[axis] = std::min(kKbestEstimateMax, std::max(-kKbestEstimateMax, x));
    }
    return b;
}

// PED increment of the level pair (ni, nq) against the estimate, F=24
int64_t level_increment(const KbestLevelConst& lc, const std::array<int64_t, 2>& b, int ni, int nq) {
    const int64_t ei = b[0] - int64_t(ni) * (1 << kLevelShift);
    const int64_t eq = b[1] - int64_t(nq) * (1 << kLevelShift);
    const int64_t q8 = rnd(Wide(ei) * ei + Wide(eq) * eq, 12);
    const int64_t dist = rnd(Wide(lc.md) * q8, 40 - lc.ed);
    const int64_t noise = rnd(Wide(lc.mv) * (int64_t(ni) * ni + int64_t(nq) * nq), 32 - lc.ev);
    return dist - noise;
}

// Nearest level c and its neighbour c' on one axis
std::array<int, 2> nearest_levels(int64_t b, int levels) {
    const int top = levels - 1;
    int64_t c = 2 * int64_t(floor_shift(b, kLevelShift + 1)) + 1;
    c = std::min<int64_t>(top, std::max<int64_t>(-top, c));
    int64_t other = b >= c * (1 << kLevelShift) ? c + 2 : c - 2;
    if (other > top) {
        other = c - 2;
    } else if (other < -top) {
        other = c + 2;
    }
    return {int(c), int(other)};
}

// Label bits of a level on one axis, c0 in bit 0
unsigned level_code(int levels_bits, int level) {
    for (unsigned code = 0; code < (1u << levels_bits); code++) {
        if (gray_level(levels_bits, code) == level) {
            return code;
        }
    }
    throw std::logic_error("level_code: not a level of the modulation");
}

}  // namespace

KbestOut kbest_build(const GroupIn& in, const std::vector<int>& mod, uint32_t llr_scale) {
    if (in.layers < 1 || in.layers > kKbestMaxLayers || int(mod.size()) < in.layers) {
        throw std::invalid_argument("kbest_build: bad layer count or modulation list");
    }
    KbestOut k{};
    k.w = gram_stage(in);
    const int layers = k.w.layers;
    const int ants = k.w.num_ant;

    // Choose the positions one column at a time
    std::vector<int> order;
    std::vector<bool> chosen(layers, false);
    for (int j = 0; j < layers; j++) {
        std::vector<int> trial = order;
        for (int u = 0; u < layers; u++) {
            if (!chosen[u]) {
                trial.push_back(u);
            }
        }
        WeightOut wp = factor_permuted(k.w, trial);

        // Updated diagonal of every layer left, from the columns before j
        int best = -1;
        Wide best_diag = 0;
        for (int i = j; i < layers; i++) {
            const int u = trial[i];
            Wide diag = Wide(k.w.A[u][u].re) << 16;
            for (int c = 0; c < j; c++) {
                diag -= Wide(wp.L[i][c].re) * wp.L[i][c].re + Wide(wp.L[i][c].im) * wp.L[i][c].im;
            }
            if (best < 0 || diag < best_diag) {
                best = u;
                best_diag = diag;
            }
        }
        order.push_back(best);
        chosen[best] = true;
    }
    k.perm = order;

    // Factor in the chosen order
    WeightOut wp = factor_permuted(k.w, order);
    k.w.d = wp.d;
    k.w.piv = wp.piv;
    k.w.L = wp.L;
    k.w.residue = wp.residue;
    k.w.near_singular = wp.near_singular;

    // Forward substitution of the permuted channel, antenna columns only
    std::vector<std::vector<Cx>> h = masked_estimates(in);
    k.w.Z.assign(layers, std::vector<Cx>(ants, Cx{0, 0}));
    for (int c = 0; c < ants; c++) {
        for (int l = 0; l < layers; l++) {
            Cx b = conj(h[c][order[l]]);
            k.w.Z[l][c] = forward_entry(k.w, l, c, shift_left(b.re, 23 - k.w.f),
                                        shift_left(b.im, 23 - k.w.f));
        }
    }
    k.w.dd.clear();
    k.w.Wf.clear();
    weight_rows(k.w, k.w.Z);

    // Modulations by position and the noise term
    k.mod.assign(layers, 0);
    for (int l = 0; l < layers; l++) {
        k.mod[l] = mod[order[l]] & 3;
    }
    k.s2 = uint32_t(usat(rnd_wide(in.reg, 2 * k.w.f - 16), 32));
    k.noise = recip(std::max<uint32_t>(k.s2, 1));
    k.llr_scale = llr_scale;
    return k;
}

std::vector<std::vector<uint32_t>> kbest_record_rows(const KbestOut& k) {
    const int layers = k.w.layers;
    std::vector<std::vector<uint32_t>> rows(layers, std::vector<uint32_t>(kKbestRowWords, 0));
    const uint64_t half = (uint64_t(1) << (kKbestLWidth / 2)) - 1;
    for (int l = 0; l < layers; l++) {
        std::vector<uint32_t>& row = rows[l];
        for (int j = l + 1; j < layers; j++) {
            const Cx& v = k.w.L[j][l];
            put_field(row, kKbestLWidth * j, kKbestLWidth / 2, uint64_t(v.re) & half);
            put_field(row, kKbestLWidth * j + kKbestLWidth / 2, kKbestLWidth / 2, uint64_t(v.im) & half);
        }
        put_field(row, kKbestDLsb, 32, uint64_t(k.w.d[l]));
        put_field(row, kKbestMsLsb, 24, k.w.piv[l].ms);
        put_field(row, kKbestKLsb, 5, uint64_t(k.w.piv[l].k));
        put_field(row, kKbestPermLsb, 4, uint64_t(k.perm[l]));
        put_field(row, kKbestModLsb, 2, uint64_t(k.mod[l]));
    }
    return rows;
}

KbestConst kbest_constants(const KbestOut& k) {
    KbestConst c{};
    const int layers = k.w.layers;
    c.layers = layers;
    c.level.assign(layers, KbestLevelConst{});
    for (int v = 0; v < layers; v++) {
        const int l = layers - 1 - v;
        KbestLevelConst& lc = c.level[v];
        const int64_t spacing = level_spacing(k.mod[l]);

        // Off-diagonal row of R times the spacing of each position above
        lc.rs.assign(v, Cx{0, 0});
        for (int u = 0; u < v; u++) {
            const int j = layers - 1 - u;
            const Cx r = conj(k.w.L[j][l]);
            const int64_t dk = level_spacing(k.mod[j]);
            lc.rs[u] = Cx{sat(rnd_wide(Wide(r.re) * dk, 12), kCholBits),
                          sat(rnd_wide(Wide(r.im) * dk, 12), kCholBits)};
        }

        // Estimate gain and the two metric weights
        lc.gi = uint32_t(rnd(Wide(k.w.piv[l].ms) * inverse_spacing(k.mod[l]), 24));
        lc.k = k.w.piv[l].k;
        lc.md = mantissa16(Wide(k.w.d[l]) * spacing * spacing, lc.ed);
        lc.mv = mantissa16(Wide(k.s2) * spacing * spacing, lc.ev);
        lc.mod = k.mod[l];
        lc.layer = k.perm[l];
    }

    // LLR multiplier from the noise reciprocal
    int ce = 0;
    c.cm = mantissa16(Wide(k.llr_scale) * k.noise.mr, ce);
    c.cs = 22 + 2 * k.noise.k - ce;
    return c;
}

std::vector<KbestPath> kbest_level(const KbestConst& c, int v, const Cx& yt_level,
                                   const std::vector<KbestPath>& in) {
    const int layers = c.layers;
    if (v < 0 || v >= layers) {
        throw std::invalid_argument("kbest_level: level out of range");
    }
    const KbestLevelConst& lc = c.level[v];
    const int levels = levels_of(lc.mod);
    const bool last = v == layers - 1;
    std::vector<KbestPath> parents = in;
    if (v == 0) {
        parents.assign(1, KbestPath{0, {}});
    }

    // Expand every survivor in list order
    std::vector<KbestPath> children;
    for (size_t s = 0; s < parents.size(); s++) {
        const KbestPath& parent = parents[s];
        const std::array<int64_t, 2> b = level_estimate(lc, v, yt_level, parent.lev);
        const std::array<int, 2> ci = nearest_levels(b[0], levels);
        const std::array<int, 2> cq = nearest_levels(b[1], levels);

        std::vector<std::array<int, 2>> pairs;
        const int count = v == 0 ? 4 : (last ? 1 : (s == 0 ? 4 : 2));
        if (count == 4) {
            pairs = {{ci[0], cq[0]}, {ci[1], cq[0]}, {ci[0], cq[1]}, {ci[1], cq[1]}};
        } else if (count == 2) {
            const int64_t unit = int64_t(1) << kLevelShift;
            const int64_t di = b[0] - ci[1] * unit;
            const int64_t dci = b[0] - ci[0] * unit;
            const int64_t dq = b[1] - cq[1] * unit;
            const int64_t dcq = b[1] - cq[0] * unit;
            const bool take_i = di * di - dci * dci <= dq * dq - dcq * dcq;
            pairs = {{ci[0], cq[0]}, take_i ? std::array<int, 2>{ci[1], cq[0]}
                                            : std::array<int, 2>{ci[0], cq[1]}};
        } else {
            pairs = {{ci[0], cq[0]}};
        }

        for (const std::array<int, 2>& pair : pairs) {
            KbestPath child = parent;
            child.lev.resize(v);
            child.lev.push_back(pair);
            child.ped = sat(Wide(parent.ped) + level_increment(lc, b, pair[0], pair[1]), kKbestPedBits);
            children.push_back(child);
        }
    }
    if (last && v > 0) {
        return children;
    }

    // Keep the smallest metrics, the lower child number on a tie
    std::vector<int> index(children.size());
    for (size_t i = 0; i < index.size(); i++) {
        index[i] = int(i);
    }
    std::stable_sort(index.begin(), index.end(),
                     [&](int a, int b) { return children[a].ped < children[b].ped; });
    std::vector<KbestPath> kept;
    for (size_t i = 0; i < index.size() && int(i) < kKbestKeep; i++) {
        kept.push_back(children[index[i]]);
    }
    return kept;
}

namespace {

// Best candidate, the first of the smallest metric
int kbest_best(const std::vector<KbestPath>& list) {
    int best = 0;
    for (size_t i = 1; i < list.size(); i++) {
        if (list[i].ped < list[best].ped) {
            best = int(i);
        }
    }
    return best;
}

}  // namespace

KbestReOut kbest_list_llrs(const KbestConst& c, const std::vector<Cx>& yt, const std::vector<KbestPath>& list) {
    const int layers = c.layers;
    if (int(yt.size()) < layers || list.empty()) {
        throw std::invalid_argument("kbest_list_llrs: missing position or candidate");
    }
    KbestReOut out{};
    out.yt.assign(yt.begin(), yt.begin() + layers);
    const KbestPath& top = list[kbest_best(list)];

    // List LLRs per position, placed at the bit numbers of the job's layers
    std::vector<int> first_bit(layers + 1, 0);
    std::vector<int> mod_of_layer(layers, 0);
    for (int v = 0; v < layers; v++) {
        mod_of_layer[c.level[v].layer] = c.level[v].mod;
    }
    for (int l = 0; l < layers; l++) {
        first_bit[l + 1] = first_bit[l] + bits_per_symbol(mod_of_layer[l]);
    }
    out.llr.assign(first_bit[layers], 0);
    out.saturated = 0;
    for (int v = 0; v < layers; v++) {
        const KbestLevelConst& lc = c.level[v];
        const int m = bits_per_symbol(lc.mod) / 2;
        const int levels = 1 << m;
        const std::array<int64_t, 2> b = level_estimate(lc, v, yt[layers - 1 - v], top.lev);
        for (int i = 0; i < 2 * m; i++) {
            const int axis = i % 2;
            const int ci = i / 2;
            const int x = int((level_code(m, top.lev[v][axis]) >> ci) & 1);

            // Smallest metric of the list with the bit flipped
            bool found = false;
            int64_t other = 0;
            for (const KbestPath& cand : list) {
                const int bit = int((level_code(m, cand.lev[v][axis]) >> ci) & 1);
                if (bit != x && (!found || cand.ped < other)) {
                    other = cand.ped;
                    found = true;
                }
            }

            // Otherwise move the best candidate to the nearest level with the bit flipped
            if (!found) {
                const int n = top.lev[v][axis];
                const int o = top.lev[v][1 - axis];
                int flip = 0;
                int64_t flip_dist = -1;
                for (int level = -(levels - 1); level <= levels - 1; level += 2) {
                    if (int((level_code(m, level) >> ci) & 1) == x) {
                        continue;
                    }
                    const int64_t dist = std::llabs(b[axis] - int64_t(level) * (1 << kLevelShift));
                    if (flip_dist < 0 || dist < flip_dist ||
                        (dist == flip_dist && std::abs(level) < std::abs(flip))) {
                        flip = level;
                        flip_dist = dist;
                    }
                }
                const int64_t now = axis == 0 ? level_increment(lc, b, n, o) : level_increment(lc, b, o, n);
                const int64_t moved = axis == 0 ? level_increment(lc, b, flip, o) : level_increment(lc, b, o, flip);
                other = sat(Wide(top.ped) - now + moved, kKbestPedBits);
            }

            const int64_t m0 = x == 0 ? top.ped : other;
            const int64_t m1 = x == 0 ? other : top.ped;
            int64_t value = rnd(Wide(m1 - m0) * c.cm, c.cs);
            if (value > kLlrMax || value < -kLlrMax) {
                out.saturated++;
                value = value > 0 ? kLlrMax : -kLlrMax;
            }
            out.llr[first_bit[lc.layer] + i] = int(value);
        }
    }
    return out;
}

KbestReOut kbest_search(const KbestConst& c, const std::vector<Cx>& yt, KbestTrace* trace) {
    const int layers = c.layers;
    if (int(yt.size()) < layers) {
        throw std::invalid_argument("kbest_search: missing position");
    }

    // Search the levels from the last position down
    std::vector<std::vector<KbestPath>> lists;
    std::vector<KbestPath> list;
    for (int v = 0; v < layers; v++) {
        list = kbest_level(c, v, yt[layers - 1 - v], list);
        lists.push_back(list);
    }

    if (trace != nullptr) {
        trace->survivors = lists;
        trace->final_list = list;
        trace->best = kbest_best(list);
    }
    return kbest_list_llrs(c, yt, list);
}

KbestReOut kbest_apply_re(const KbestOut& k, const KbestConst& c, const std::vector<Cx>& y,
                          KbestTrace* trace) {
    return kbest_search(c, apply_rows(k.w, y), trace);
}

}  // namespace hmd
