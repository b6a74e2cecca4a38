// Detector and precoder arithmetic

#ifndef HMD_ARITH_H
#define HMD_ARITH_H

#include <array>
#include <cstdint>
#include <vector>

namespace hmd {

// Every function below follows the Arithmetic chapter of the specification
// bit for bit. Integers carry their own binary point (F=n), as the chapter
// names it next to each value.

__extension__ typedef __int128 Wide;

// Rounding and clamping operators
int64_t rnd(Wide x, int shift);
int64_t sat(Wide x, int bits);
int64_t usat(Wide x, int bits);
int bitlen(uint64_t x);

struct Cx {
    int64_t re;
    int64_t im;
};

// Reciprocal and inverse square root
//   1/v       ~ mr * 2^(-22 - 2k)
//   1/sqrt(v) ~ ms * 2^(-22 - k)
// A zero input gives k = 0, mr = ms = 2^24 - 1 and sets zero.
struct RecipOut {
    int k;
    uint32_t mr;
    uint32_t ms;
    bool zero;
};

constexpr int kRecipSegments = 18;

struct RecipTable {
    std::array<uint32_t, kRecipSegments + 1> bound;  // b[0..18], F=22
    std::array<uint32_t, kRecipSegments> x0;         // expansion points, F=22
    std::array<std::array<int32_t, 3>, kRecipSegments> recip;  // c0, c1, c2, F=24
    std::array<std::array<int32_t, 3>, kRecipSegments> rsqrt;  // c0, c1, c2, F=24
};

const RecipTable& recip_table();
RecipOut recip(uint32_t v);

// Weight build of one group
//   h[ant][layer]  16-bit I/Q channel estimates, num_ant rows, layers columns
//   mask           antenna mask, bit k for antenna k; inactive antennas are zeroed
//   reg            regularization, unsigned, squared estimate LSBs
struct GroupIn {
    int layers;
    uint64_t mask;
    uint32_t reg;
    int num_ant;
    std::vector<std::vector<Cx>> h;
};

struct WeightOut {
    std::vector<std::vector<Cx>> G;   // G[i][j], i <= j, 40-bit exact, reg on the diagonal
    int f;                            // block floating point exponent
    std::vector<std::vector<Cx>> A;   // A[i][j], i <= j, 18-bit at F=16
    std::vector<int64_t> d;           // clamped pivots, F=32
    std::vector<RecipOut> piv;        // inverse square root of each pivot
    std::vector<std::vector<Cx>> L;   // L[i][j], i > j, 18-bit at F=16
    std::vector<std::vector<Cx>> Z;   // Z[l][c], antenna columns then identity column num_ant + m
    std::vector<uint32_t> dd;         // dd[m], diagonal of the inverse, F=16
    std::vector<std::vector<Cx>> Wf;  // Wf[l][k], 24-bit at F=15
    std::vector<int> e;               // row exponents
    std::vector<std::vector<Cx>> Wm;  // Wm[l][k], 16-bit mantissas
    std::vector<int> sh;              // apply shift per row, signed
    bool near_singular;

    // Copied from the input for the apply step
    int layers;
    int num_ant;
    uint64_t mask;
    uint32_t reg;

    // Pivot of each column before the clamp, F=32 (may be negative)
    std::vector<int64_t> residue;
};

WeightOut weight_build(const GroupIn& in);

// The same build in its three stages, for unit testbenches
//   gram_stage          G, f and A, plus the copied input fields
//   cholesky_stage      d, piv, L and near_singular from A and layers
//   substitution_stage  Z, dd, Wf, e, Wm and sh
WeightOut gram_stage(const GroupIn& in);
void cholesky_stage(WeightOut& w);
void substitution_stage(const GroupIn& in, WeightOut& w);

// Gain and variance of one layer
//   mg, kg   1/mu = mg * 2^(2 - 2kg)
//   cm, cs   LLR multiplier and shift
// llr_scale is the descriptor field LLRS (F=8). The three-argument form used
// by the unit testbenches takes LLRS = 1.0 (256).
struct LayerParams {
    uint32_t mg;
    int kg;
    uint32_t cm;
    int cs;

    // Intermediate values, for debug and unit checks
    uint32_t s2;
    uint32_t eta;
    uint32_t mu;
    uint64_t nu2;
    uint32_t mn;
    int kn;
};

LayerParams layer_params(uint32_t dd, int f, uint32_t reg, uint32_t llr_scale = 256);

// Gray labeling
//   mod code 0..3 gives Q = 2, 4, 6, 8 bits per symbol
int bits_per_symbol(int mod_code);
int gray_level(int levels_bits, unsigned code);     // n for m bits c0..c(m-1), c0 in bit 0
int64_t level_position(int mod_code, int level);    // P(n) = n * dK at F=12
int64_t level_spacing(int mod_code);                // dK at F=12

// One-dimensional max-log LLR of bit ci (0 <= ci < m) before scaling, F=24
int64_t llr_distance(int mod_code, int ci, int64_t z);

// Apply and demap of one resource element
//   y[ant]  16-bit I/Q samples, num_ant entries; inactive antennas are zeroed
//   mod[l]  modulation code of layer l
// llr holds the LLRs numbered as in LLR packing. saturated counts saturated
// LLRs, or saturated parts of z when symbol_out is set.
struct ReOut {
    std::vector<Cx> xa;
    std::vector<Cx> z;
    std::vector<int> llr;
    int saturated;
};

ReOut apply_re(const WeightOut& w, const std::vector<LayerParams>& params,
               const std::vector<int>& mod, bool symbol_out, const std::vector<Cx>& y);

// Weighted Jacobi build of one uplink group
//   P[l]        clamped diagonal of A, F=16
//   rp[l]       reciprocal of P[l]: 1/P ~ mr * 2^(-6 - 2k) in value terms
//   Hm[l][k]    conjugated estimates, L x num_ant, zero for masked antennas
//   shm[l]      matched-filter shift, signed
//   X[i][j]     exact products A[i][j] * mr[i], L x L, zero diagonal
//   Rm, er, shr iteration matrix mantissas, row exponents and row shifts
//   dd[l]       diagonal of P^-1, F=16, for layer_params
// w holds the exact-mode factorization (d, piv, L and residue) as well, and
// near_singular is its pivot clamp flag. A flagged group is built and applied
// in exact mode, so its Jacobi fields are for unit testbenches only.
struct JacobiOut {
    WeightOut w;
    std::vector<uint32_t> P;
    std::vector<RecipOut> rp;
    std::vector<std::vector<Cx>> Hm;
    std::vector<int> shm;
    std::vector<std::vector<Cx>> X;
    std::vector<std::vector<Cx>> Rm;
    std::vector<int> er;
    std::vector<int> shr;
    std::vector<uint32_t> dd;
    bool near_singular;
};

JacobiOut jacobi_build(const GroupIn& in);

// Vectors of one resource element, L entries each, 16-bit I/Q at F=12
//   b  matched filter, T = P^-1 b, s[n] the estimate after n iterations
struct JacobiTrace {
    std::vector<Cx> b;
    std::vector<Cx> T;
    std::vector<std::vector<Cx>> s;
};

// Jacobi apply and demap of one resource element. iterations is K (1 to 4)
// and weight is w (unsigned F=15, 1 to 32768). xa = s(K); z, the LLRs and
// the saturation count follow from xa as in apply_re.
ReOut jacobi_apply_re(const JacobiOut& j, int iterations, uint32_t weight,
                      const std::vector<LayerParams>& params, const std::vector<int>& mod,
                      bool symbol_out, const std::vector<Cx>& y, JacobiTrace* trace = nullptr);

// Pivot threshold of a column, max(2^21, A[j][j] * 2^6) at F=32
int64_t pivot_threshold(int64_t diagonal);

// Downlink precoder
//
// GroupIn is read as on the uplink: h[k][l] is lane k mod 16 of the CE beat
// of block k / 16 and layer l, and reg is the descriptor's alpha. power[l] is
// the layer's power field (unsigned, F=14), one entry per layer.
//
// The weight build fills G (the downlink Gram H H^H + alpha I), f, A, d, piv,
// L, residue, near_singular, Z (antenna columns only) and Wf. dd, e, Wm and sh
// of WeightOut stay empty.
WeightOut precode_gram_stage(const GroupIn& in);
void precode_substitution_stage(const GroupIn& in, WeightOut& w);

struct PrecodeOut {
    WeightOut w;

    // Power normalization per layer
    std::vector<uint32_t> power;     // pw[l]
    std::vector<uint64_t> n;         // squared norm of row l of Wf, F=30
    std::vector<Wide> m;             // pw[l] * n[l]
    std::vector<int> q;              // m is reduced by 4^q
    std::vector<uint32_t> v;         // input of the inverse square root
    std::vector<RecipOut> rs;        // ks and ms of v
    std::vector<int> pe;             // 16 - bitlen(pw[l])
    std::vector<uint32_t> g;         // normalized gain, unsigned 24 bits

    // Coefficients per antenna row
    std::vector<std::vector<Cx>> cf;   // cf[k][l], 24-bit at F=21
    std::vector<int> e;                // e[k], row exponent
    std::vector<std::vector<Cx>> Cm;   // Cm[k][l], 16-bit mantissas
    std::vector<int> sh;               // sh[k], apply shift 12 to 21

    // Copied from the weight build
    bool near_singular;
    int layers;
    int num_ant;
    uint64_t mask;
};

// Normalization of the rows of w.Wf to the layer powers, then alignment
PrecodeOut power_stage(const WeightOut& w, const std::vector<uint32_t>& power);

// e, Cm and sh from cf; power_stage calls it, and unit testbenches may set cf
void align_stage(PrecodeOut& p);

// The whole downlink build of one group
PrecodeOut precode_build(const GroupIn& in, const std::vector<uint32_t>& power);

// Downlink apply of one resource element
//   s[l]  16-bit I/Q layer symbols at F=12; entries at or above layers are ignored
// tx holds num_ant antenna samples, zero for masked antennas. saturated
// counts the parts of tx that sat16 clamped.
struct TxOut {
    std::vector<Cx> tx;
    int saturated;
};

TxOut apply_tx(const PrecodeOut& p, const std::vector<Cx>& s);

// K-best mode

// Layers of a K-best group, 1 to kKbestMaxLayers
constexpr int kKbestMaxLayers = 8;

// kbest_build runs the sorted factorization and the forward substitution of
// one uplink group. Its w holds G, f and A as in the exact mode, d, piv, L,
// residue and near_singular by position (the factorization of A[p[i]][p[j]]),
// Z for the antenna columns, e, Wm and sh (the W slot rows), and the copied
// input fields. mod[l] is the modulation code of layer l and llr_scale the
// descriptor's LLRS.
struct KbestOut {
    WeightOut w;
    std::vector<int> perm;        // perm[l], the layer at position l
    std::vector<int> mod;         // modulation code of position l
    uint32_t s2;                  // sigma'^2 in the units of A, F=32
    RecipOut noise;               // reciprocal of max(s2, 1)
    uint32_t llr_scale;           // LLRS
};

KbestOut kbest_build(const GroupIn& in, const std::vector<int>& mod, uint32_t llr_scale);

// Row l of the K-best record in block R of the W slot, as 16 words of 32 bits
// (bit 32 * i + b of the row is bit b of word i), laid out as HMD_KB_ROW_*
std::vector<std::vector<uint32_t>> kbest_record_rows(const KbestOut& k);

// Search constants of level v, which is position L - 1 - v
//   rs[u]   Rs[l][L - 1 - u] for the levels u < v above it, 18-bit I/Q at F=16
struct KbestLevelConst {
    std::vector<Cx> rs;
    uint32_t gi;
    int k;
    uint32_t md;
    int ed;
    uint32_t mv;
    int ev;
    int mod;
    int layer;
};

struct KbestConst {
    int layers;
    std::vector<KbestLevelConst> level;
    uint32_t cm;
    int cs;
};

KbestConst kbest_constants(const KbestOut& k);

// A survivor or candidate: its signed PED (40 bits, F=24) and the level pair
// (nI, nQ) it chose at each level so far
struct KbestPath {
    int64_t ped;
    std::vector<std::array<int, 2>> lev;
};

// Survivors after each level, in list order, and the final list with the
// index of its best candidate. survivors[v] is the list that level v passes
// on, so survivors[L - 1] equals final_list. A candidate is numbered by its
// index in final_list, and lev[v] of a path is its pair at level v, which is
// position L - 1 - v.
struct KbestTrace {
    std::vector<std::vector<KbestPath>> survivors;
    std::vector<KbestPath> final_list;
    int best;
};

// One element: yt[l] is the apply output of position l (16-bit I/Q, F=12),
// llr the LLRs numbered as in LLR packing in the job's layer order, and
// saturated the count of saturated LLRs
struct KbestReOut {
    std::vector<Cx> yt;
    std::vector<int> llr;
    int saturated;
};

// One level of the search: the children of the survivors in, and the next
// survivors (or, at the last level, the final list in survivor order). Level
// 0 expands the root and ignores in. yt_level is the apply output of position
// L - 1 - v.
std::vector<KbestPath> kbest_level(const KbestConst& c, int v, const Cx& yt_level,
                                   const std::vector<KbestPath>& in);

// The list LLRs of one element from its apply output and a final list, which
// need not be one that the search can form
KbestReOut kbest_list_llrs(const KbestConst& c, const std::vector<Cx>& yt, const std::vector<KbestPath>& list);

// The search and the list LLRs of one element from its apply output
KbestReOut kbest_search(const KbestConst& c, const std::vector<Cx>& yt, KbestTrace* trace = nullptr);

// Apply, search and LLRs of one element from its samples
KbestReOut kbest_apply_re(const KbestOut& k, const KbestConst& c, const std::vector<Cx>& y,
                          KbestTrace* trace = nullptr);

}  // namespace hmd

#endif
