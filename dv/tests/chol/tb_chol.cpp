// Weight build testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_chol_top.h"
#include "hmd_arith.h"
#include "verilated.h"

#ifndef TB_NUM_ANT
#define TB_NUM_ANT 64
#endif
#ifndef TB_NUM_LAYERS
#define TB_NUM_LAYERS 16
#endif

namespace {

constexpr int kNumAnt = TB_NUM_ANT;
constexpr int kNumLayers = TB_NUM_LAYERS;
constexpr int kNumBlocks = kNumAnt / 16;
constexpr int kBuildBudget = 560;
constexpr uint64_t kWatchdog = 40000;

// Descriptor, token and record fields, as in rtl/hmd_defs.vh
constexpr int kDescTag = 0;
constexpr int kDescDir = 8;
constexpr int kDescMode = 9;
constexpr int kDescIter = 10;
constexpr int kDescGsize = 12;
constexpr int kDescOutsel = 14;
constexpr int kDescLayers = 15;
constexpr int kDescGroups = 20;
constexpr int kDescMask = 30;
constexpr int kDescMod = 94;
constexpr int kDescReg = 126;
constexpr int kDescJw = 158;
constexpr int kDescLlrs = 174;
constexpr int kDescPower = 190;
constexpr int kDescKbest = 446;
constexpr int kDescWidth = 447;
constexpr int kTokBank = 0;
constexpr int kTokCtx = 1;
constexpr int kTokTag = 3;
constexpr int kTokGroup = 11;
constexpr int kTokFirst = 21;
constexpr int kTokLast = 22;
constexpr int kTokSeq = 23;
constexpr int kRecCtx = 0;
constexpr int kRecTag = 2;
constexpr int kRecGroup = 10;
constexpr int kRecFirst = 20;
constexpr int kRecLast = 21;
constexpr int kRecDir = 22;
constexpr int kRecMode = 23;
constexpr int kRecLayers = 24;
constexpr int kRecBlocks = 29;
constexpr int kRecMod = 33;
constexpr int kRecOutsel = 65;
constexpr int kRecNs = 66;
constexpr int kRecGsize = 67;
constexpr int kRecIter = 69;
constexpr int kRecJw = 71;
constexpr int kRecKbest = 87;
constexpr int kRecKbS2 = 88;
constexpr int kRecKbMr = 120;
constexpr int kRecKbKr = 144;
constexpr int kRecKbLlrs = 149;
constexpr int kKbRowBits = 355;
constexpr int kShiftW = 6;
constexpr int kLaneWords = kNumBlocks * kNumLayers;
constexpr int kBusWords = kLaneWords > 16 ? kLaneWords : 16;
constexpr int kJacobiBlock = 4;
constexpr int kJacobiShiftRow = 16;
constexpr int kJrW = 24;

// Estimate gate figures of the weight build
constexpr int kPivotCycles = 17;
constexpr int kBuildTail = 50;
constexpr int kPrecodeCycles = 30 + 16;
constexpr int kJacobiTail = 30;
constexpr int kKbPivotCycles = 27;
constexpr int kKbBuildTail = 30;
constexpr int kApplyUnit = 168;
constexpr int kKbInterval = 4;
constexpr int kKbTail = 14 + 186 + 3;
constexpr int kRowMin = 8;
constexpr int kBlockChunks = 16 / (kNumLayers / 2);
constexpr uint32_t kReportOnes = 0xFFFF;

// The largest build estimate of a group of one or two estimate beats, with
// the row period of two antenna blocks in each mode
constexpr int kShortRow = std::max(2 * kBlockChunks, kRowMin);
constexpr int kShortBuild = std::max({2 * kPivotCycles + 2 * kShortRow + kBuildTail + kPrecodeCycles,
                                      2 * kKbPivotCycles + 3 * kShortRow + kKbBuildTail,
                                      std::max(3 * kNumLayers, 2 * kPivotCycles) + kJacobiTail});
static_assert(kNumLayers < 8 ? (kNumLayers == 4 ? kShortBuild == 162 : kNumLayers != 2 || kShortBuild == 194)
                             : kShortBuild == 146,
              "short build differs from the documented figure");

template <typename W>
void put_bits(W& word, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
        int bit = lsb + i;
        uint32_t mask = 1u << (bit % 32);
        if ((value >> i) & 1) {
            word[bit / 32] |= mask;
        } else {
            word[bit / 32] &= ~mask;
        }
    }
}

template <typename W>
uint64_t get_bits(const W& word, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
        int bit = lsb + i;
        value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
}

int64_t sign_extend(uint64_t value, int width) {
    return int64_t(value << (64 - width)) >> (64 - width);
}

using Channel = std::vector<std::vector<hmd::Cx>>;

// A job shares its settings, context and bank among its groups
struct Job {
    int id = 0;
    std::string kind;
    int layers = 1;
    uint64_t mask = 0;
    uint32_t reg = 0;
    uint32_t mod = 0;
    int gsize = 0;
    bool outsel = false;
    uint32_t llrs = 0;
    int tag = 0;
    int ctx = -1;
    int bank = 0;
    bool timed = false;
    int kill_group = -1;
    int kill_after_take = -1;
    int kill_after_beat = -1;
    int kill_after_write = -1;
    bool kill_at_take = false;
    bool killed = false;
    bool downlink = false;
    bool jacobi = false;
    bool kbest = false;
    int iter = 1;
    uint32_t weight = 32768;
    bool must_flag = false;
    std::vector<uint32_t> power;
    std::vector<int> groups;
};

struct Group {
    int id = 0;
    int job = 0;
    int index = 0;
    bool first = true;
    bool last = true;
    hmd::GroupIn in;
    hmd::WeightOut expect;
    hmd::PrecodeOut precode;
    hmd::JacobiOut jac;
    hmd::KbestOut kb;
    std::vector<std::vector<uint32_t>> kb_rows;
    bool use_jacobi = false;
    bool kb_checked = false;
    int seq = 0;

    int beats_sent = 0;
    int beats_total = 0;
    bool killed = false;
    bool skipped = false;
    bool taken = false;
    bool left = false;
    bool applied = false;
    int prm_next = 0;
    uint64_t last_beat_cycle = 0;
    uint64_t take_cycle = 0;
    uint64_t done_cycle = 0;
    uint64_t prm_cycle = 0;
    uint64_t ready_cycle = 0;
    uint64_t claim_cycle = 0;
    int pending_estimate = 0;
    int writes = 0;

    // Estimate gate figures from the descriptor
    int build_estimate = 0;
    int apply_estimate = 0;
};

// What the build wrote into one W slot, checked when the slot is offered
struct SlotImage {
    uint32_t rows[5][16][16] = {};
    bool row_written[5][16] = {};
    int row_count[5][16] = {};
    int shift[64] = {};
    bool shift_written[64] = {};
    uint32_t jr[16] = {};
    bool jr_written[16] = {};
    int writes = 0;
};

class Bench {
public:
    explicit Bench(uint32_t seed) : rng_(seed), top_(std::make_unique<Vtb_chol_top>()) {}

    int run();
    int run_short_resets();

private:
    std::mt19937_64 rng_;
    std::unique_ptr<Vtb_chol_top> top_;
    uint64_t cycle_ = 0;
    uint64_t last_progress_ = 0;
    int errors_ = 0;
    std::vector<Job> jobs_;
    std::vector<Group> groups_;

    // K-best cases are drawn from their own generator, so that the cases
    // before them see the same draws as without them
    std::mt19937_64 kb_rng_{7};

    // Cases for the short build report, from a generator of their own too
    std::mt19937_64 short_rng_{11};
    int kb_slots_checked_ = 0;
    int kb_rows_checked_ = 0;
    int dl_slots_checked_ = 0;

    // Channel-estimate driver
    size_t next_group_ = 0;
    std::deque<int> in_gram_;
    // Groups in the weight build, oldest (the head) first
    std::deque<int> in_chol_;
    int bank_job_[2] = {-1, -1};
    uint8_t kill_ = 0;
    int seq_ = 0;
    int overlapped_ = 0;
    int kills_at_take_ = 0;

    // Build report model: the groups in the build in this cycle, oldest
    // first, and the groups that enter or leave it from the next cycle
    std::vector<int> build_model_;
    std::vector<int> build_entering_;
    std::vector<int> build_killed_;
    bool model_take_seen_ = false;
    uint64_t model_take_cycle_ = 0;

    // The build as the report registers saw it in the cycle before
    struct ReportView {
        bool valid = false;
        bool both = false;
        int head = -1;
        int youngest = -1;
    };
    ReportView report_view_;
    long report_checks_ = 0;
    long idle_checks_ = 0;
    long forming_checks_ = 0;
    long work_checks_ = 0;
    long apart_checks_ = 0;
    int short_groups_ = 0;

    int head() const { return in_chol_.empty() ? -1 : in_chol_.front(); }

    // Parameter step model
    struct PendingPrm {
        int group;
        int slot;
        uint64_t due;
    };
    std::deque<PendingPrm> prm_pending_;
    int prm_layer_ = -1;
    PendingPrm prm_active_{};

    // Writes into each W slot since its record
    SlotImage image_[2];

    // Apply model
    int app_state_ = 0;
    int app_slot_ = 0;
    int app_group_ = -1;
    int app_block_ = 0;
    uint64_t app_release_at_ = 0;
    std::vector<int> app_blocks_;

    void fail(const std::string& what, int group) {
        errors_++;
        if (errors_ <= 20) {
            std::printf("  ERROR cycle %llu group %d: %s\n", (unsigned long long)cycle_, group, what.c_str());
        }
    }

    Channel gaussian(int layers, double rms);
    int add_job(const std::string& kind, int layers, uint64_t mask, uint32_t reg, int count,
                const std::vector<Channel>& channels, bool downlink = false, bool jacobi = false,
                bool kbest = false);
    int add_kbest(const std::string& kind, int layers, uint64_t mask, uint32_t reg, int count,
                  const std::vector<Channel>& channels);
    Channel kb_gaussian(int layers, double rms);
    uint64_t kb_mask(int min_antennas);
    void build_kbest_cases();
    void build_short_cases();
    void check_kbest_slot(const Group& g, int slot);
    Channel copied(int layers, int source, int target, int how);
    void build_cases();
    bool job_alive(const Job& job) const;
    bool ctx_free(int ctx) const;
    void estimate(Group& g) const;
    int countdown(const Group& g, uint64_t cycle);
    int finish(const Group& g, uint64_t cycle);
    void clear_build_model();
    void update_build_model();
    void check_build_reports();
    void report_build_checks();

    void kill_job(Job& job);
    void drive_kill();
    void drive_kill_at_take();
    void drive_ce();
    void drive_prm();
    void drive_apply();
    void check_slot();
    void check_jacobi_slot(const Group& g, int slot);
    void check_dl_slot(const Group& g, int slot);
    void observe_writes();
    void observe();
    void tick();
    void step();
    void reset();
    void pulse_reset();
    void forget_all_but(int job);
    bool finished() const;
    void report();
};

Channel Bench::gaussian(int layers, double rms) {
    std::normal_distribution<double> normal(0.0, rms > 0.0 ? rms : 1.0);
    Channel h(kNumAnt, std::vector<hmd::Cx>(layers));
    for (auto& row : h) {
        for (auto& x : row) {
            double re = rms > 0.0 ? normal(rng_) : 0.0;
            double im = rms > 0.0 ? normal(rng_) : 0.0;
            x.re = int64_t(std::max(-32768.0, std::min(32767.0, std::round(re))));
            x.im = int64_t(std::max(-32768.0, std::min(32767.0, std::round(im))));
        }
    }
    return h;
}

// Channels are given for the first groups, and drawn at 2^11 rms for the rest
int Bench::add_job(const std::string& kind, int layers, uint64_t mask, uint32_t reg, int count,
                   const std::vector<Channel>& channels, bool downlink, bool jacobi, bool kbest) {
    const uint64_t all = kNumAnt == 64 ? ~uint64_t(0) : ((uint64_t(1) << kNumAnt) - 1);
    Job job;
    job.id = int(jobs_.size());
    job.kind = kind;
    job.layers = std::min(layers, kNumLayers);
    job.mask = mask & all;
    job.reg = reg;
    job.mod = uint32_t(rng_());
    job.gsize = int(rng_() % 3);
    job.outsel = rng_() & 1;
    job.llrs = uint32_t(rng_() & 0xFFFF);
    job.tag = 0x20 + job.id % 0xC0;
    job.bank = job.id % 2;
    job.downlink = downlink;
    job.jacobi = jacobi;
    job.kbest = kbest;
    job.iter = 1 + int(rng_() % 4);
    job.weight = (rng_() % 4) == 0 ? 32768u : uint32_t(1 + rng_() % 32768);

    // Layer powers within the 24 dB spread, the first at unit power
    for (int l = 0; l < job.layers; l++) {
        job.power.push_back(l == 0 ? 16384u : uint32_t(300 + rng_() % 65236));
    }

    int active = 0;
    for (int b = 0; b < kNumBlocks; b++) {
        active += ((job.mask >> (16 * b)) & 0xFFFF) != 0;
    }

    for (int i = 0; i < count; i++) {
        Group g;
        g.id = int(groups_.size());
        g.job = job.id;
        g.index = i;
        g.first = (i == 0);
        g.last = (i == count - 1);
        g.in.layers = job.layers;
        g.in.mask = job.mask;
        g.in.reg = reg;
        g.in.num_ant = kNumAnt;
        g.in.h = i < int(channels.size()) ? channels[i] : gaussian(job.layers, 2048.0);
        for (auto& row : g.in.h) {
            row.resize(job.layers);
        }
        if (kbest) {
            std::vector<int> mod(job.layers);
            for (int l = 0; l < job.layers; l++) {
                mod[l] = int((job.mod >> (2 * l)) & 3);
            }
            g.kb = hmd::kbest_build(g.in, mod, job.llrs);
            g.kb_rows = hmd::kbest_record_rows(g.kb);
            g.expect = g.kb.w;
        } else if (downlink) {
            g.precode = hmd::precode_build(g.in, job.power);
            g.expect = g.precode.w;
        } else {
            // A Jacobi group is factored too, and built exactly when a pivot
            // is clamped
            g.expect = hmd::weight_build(g.in);
            if (jacobi) {
                g.jac = hmd::jacobi_build(g.in);
                g.use_jacobi = !g.expect.near_singular;
                if (g.use_jacobi) {
                    g.expect.dd = g.jac.dd;
                }
            }
        }
        g.beats_total = active * job.layers;
        job.groups.push_back(g.id);
        groups_.push_back(g);
    }
    jobs_.push_back(job);
    return job.id;
}

// A channel whose layer target is an exact copy of layer source: the same
// (how 0), twice it (1), times j (2), or all zero (3)
Channel Bench::copied(int layers, int source, int target, int how) {
    Channel h = gaussian(layers, 1024.0);
    for (int k = 0; k < kNumAnt; k++) {
        const hmd::Cx x = h[k][source];
        switch (how) {
            case 0:
                h[k][target] = x;
                break;
            case 1:
                h[k][target] = hmd::Cx{2 * x.re, 2 * x.im};
                break;
            case 2:
                h[k][target] = hmd::Cx{-x.im, x.re};
                break;
            default:
                h[k][target] = hmd::Cx{0, 0};
                break;
        }
    }
    return h;
}

void Bench::build_cases() {
    const int full = kNumLayers;
    const uint64_t all = kNumAnt == 64 ? ~uint64_t(0) : ((uint64_t(1) << kNumAnt) - 1);
    std::uniform_int_distribution<int> full_scale(-32768, 32767);
    int full_scale_group = 0;

    // Random channels at a realistic scale, each on an idle pipeline
    for (int i = 0; i < 3; i++) {
        int job = add_job("random", full, all, 42000, 1, {gaussian(full, 2048.0)});
        jobs_[job].timed = true;
    }

    // A job of groups back to back, the estimates offered as early as taken
    {
        std::vector<Channel> channels;
        for (int i = 0; i < 6; i++) {
            channels.push_back(gaussian(full, 1024.0 + 256.0 * i));
        }
        add_job("back-to-back", full, all, 20000, 6, channels);
    }

    // Full-scale estimates
    {
        Channel h = gaussian(full, 1.0);
        for (auto& row : h) {
            for (auto& x : row) {
                x.re = full_scale(rng_);
                x.im = (rng_() & 7) == 0 ? -32768 : full_scale(rng_);
            }
        }
        full_scale_group = int(groups_.size());
        add_job("full-scale", full, all, 1u << 20, 1, {h});
    }

    // Nearly collinear layers
    {
        Channel base = gaussian(1, 2048.0);
        Channel noise = gaussian(full, 8.0);
        Channel h(kNumAnt, std::vector<hmd::Cx>(full));
        for (int k = 0; k < kNumAnt; k++) {
            for (int l = 0; l < full; l++) {
                h[k][l].re = base[k][0].re + noise[k][l].re;
                h[k][l].im = base[k][0].im + noise[k][l].im;
            }
        }
        add_job("ill-conditioned", full, all, 16, 1, {h});
    }

    // Two equal layers and almost no regularization
    {
        Channel h = gaussian(full, 2048.0);
        for (int k = 0; k < kNumAnt; k++) {
            h[k][full - 1] = h[k][0];
        }
        add_job("near-singular", full, all, 1, 1, {h});
    }

    // A single layer
    {
        int job = add_job("one-layer", 1, all, 5000, 1, {gaussian(1, 2048.0)});
        jobs_[job].timed = true;
    }

    // Eight layers on two blocks with a ragged mask
    if (kNumBlocks >= 2) {
        uint64_t mask = kNumBlocks == 4 ? 0x00FF3FFF0000FFF0ull : 0xFFF0FF0Full;
        add_job("8-layer-2-block", 8, mask, 30000, 2, {});
    }

    // Sixteen antennas in one block at full layers
    add_job("one-block", full, uint64_t(0xFFFF) << (16 * (kNumBlocks - 1)), 60000, 1, {});

    // Fewer antennas than layers and no regularization
    {
        uint64_t mask = (kNumLayers > 2) ? (uint64_t(1) << (kNumLayers / 2)) - 1 : 1;
        add_job("rank-deficient", full, mask, 0, 1, {gaussian(full, 2048.0)});
    }

    // Zero channel and tiny estimates
    add_job("zero", full, all, 0, 1, {gaussian(full, 0.0)});
    add_job("tiny", full, all, 3, 1, {gaussian(full, 3.0)});

    // Random layer counts and block patterns
    for (int i = 0; i < 8; i++) {
        int layers = 1 + int(rng_() % kNumLayers);
        uint64_t mask = 0;
        while (mask == 0) {
            for (int b = 0; b < kNumBlocks; b++) {
                if (rng_() & 1) {
                    mask |= (rng_() & 0xFFFF) << (16 * b);
                }
            }
        }
        add_job("random-shape", layers, mask, uint32_t(rng_() % 100000), 1 + int(rng_() % 2), {});
    }

    // Downlink groups on an idle pipeline, then back to back
    for (int i = 0; i < 3; i++) {
        int job = add_job("dl-random", full, all, 42000, 1, {gaussian(full, 2048.0)}, true);
        jobs_[job].timed = true;
    }
    add_job("dl-back-to-back", full, all, 20000, 4, {}, true);
    add_job("dl-full-scale", full, all, 1u << 20, 1, {groups_[full_scale_group].in.h}, true);
    {
        int job = add_job("dl-one-layer", 1, all, 5000, 1, {gaussian(1, 2048.0)}, true);
        jobs_[job].timed = true;
    }
    if (kNumBlocks >= 2) {
        uint64_t mask = kNumBlocks == 4 ? 0x00FF3FFF0000FFF0ull : 0xFFF0FF0Full;
        add_job("dl-8-layer-2-block", std::min(8, full), mask, 30000, 2, {}, true);
    }
    add_job("dl-zero", full, all, 0, 1, {gaussian(full, 0.0)}, true);
    add_job("dl-tiny", full, all, 3, 1, {gaussian(full, 3.0)}, true);
    for (int i = 0; i < 6; i++) {
        int layers = 1 + int(rng_() % kNumLayers);
        uint64_t mask = 0;
        while (mask == 0) {
            for (int b = 0; b < kNumBlocks; b++) {
                if (rng_() & 1) {
                    mask |= (rng_() & 0xFFFF) << (16 * b);
                }
            }
        }
        add_job("dl-random-shape", layers, mask, uint32_t(rng_() % 100000), 1 + int(rng_() % 2), {}, true);
    }

    // Jacobi groups on an idle pipeline, then back to back and between exact
    // and downlink groups
    for (int i = 0; i < 2; i++) {
        int job = add_job("jac-random", full, all, 42000, 1, {gaussian(full, 2048.0)}, false, true);
        jobs_[job].timed = true;
    }
    add_job("jac-back-to-back", full, all, 20000, 4, {}, false, true);
    add_job("exact-between", full, all, 20000, 1, {});
    add_job("jac-after-exact", full, all, 20000, 2, {}, false, true);
    add_job("dl-between", full, all, 20000, 1, {}, true);
    add_job("jac-after-dl", full, all, 20000, 1, {}, false, true);
    add_job("jac-full-scale", full, all, 1u << 20, 1, {groups_[full_scale_group].in.h}, false, true);

    // A layer far below the others, a zero column and a zero channel, all
    // under the diagonal floor
    {
        Channel h = gaussian(full, 2048.0);
        Channel weak = gaussian(1, 16.0);
        int layer = int(rng_() % full);
        for (int k = 0; k < kNumAnt; k++) {
            h[k][layer] = weak[k][0];
        }
        int job = add_job("jac-weak-layer", full, all, 0, 1, {h}, false, true);
        jobs_[job].must_flag = true;
        job = add_job("jac-zero-column", full, all, 0, 1, {copied(full, 0, layer, 3)}, false, true);
        jobs_[job].must_flag = true;
        job = add_job("jac-zero", full, all, 0, 1, {gaussian(full, 0.0)}, false, true);
        jobs_[job].must_flag = true;
        add_job("jac-tiny", full, all, 3, 1, {gaussian(full, 3.0)}, false, true);
    }

    // Every layer count, on random masks that a push accepts
    for (int layers = 1; layers <= full; layers++) {
        uint64_t mask = 0;
        while (__builtin_popcountll(mask) < std::max(8, layers)) {
            mask = 0;
            for (int b = 0; b < kNumBlocks; b++) {
                if (rng_() & 1) {
                    mask |= (rng_() & 0xFFFF) << (16 * b);
                }
            }
        }
        add_job("jac-layers", layers, mask, uint32_t(rng_() % 100000), 1, {}, false, true);
    }
    if (kNumBlocks >= 2) {
        uint64_t mask = kNumBlocks == 4 ? 0x00FF3FFF0000FFF0ull : 0xFFF0FF0Full;
        add_job("jac-8-layer-2-block", std::min(8, full), mask, 30000, 2, {}, false, true);
    }
    add_job("jac-one-block", full, uint64_t(0xFFFF) << (16 * (kNumBlocks - 1)), 60000, 1, {}, false, true);

    // Rank-deficient channels at zero regularization, in both directions:
    // a layer that is an exact copy of another, twice another, another
    // times j, or zero. Every such group must be flagged.
    if (full >= 2) {
        const char* names[4] = {"exact-copy", "scaled-copy", "rotated-copy", "zero-column"};
        const char* prefixes[3] = {"", "dl-", "jac-"};
        for (int dir = 0; dir < 3; dir++) {
            for (int how = 0; how < 4; how++) {
                int target = (how == 3) ? int(rng_() % full) : full - 1;
                int source = (how == 3) ? 0 : int(rng_() % (full - 1));
                std::string kind = std::string(prefixes[dir]) + names[how];
                int job = add_job(kind, full, all, 0, 1, {copied(full, source, target, how)}, dir == 1, dir == 2);
                jobs_[job].must_flag = true;
            }
        }
    }

    // Kills: a job dropped while its second group is factored and its first
    // is in apply, while the second group is in the backward substitution,
    // while the second group is still in the Gram, and right at a take.
    // The job after each kill is checked.
    {
        int job = add_job("killed-fact", full, all, 42000, 3, {});
        jobs_[job].kill_group = 1;
        jobs_[job].kill_after_take = 60;
        add_job("after-kill", full, all, 42000, 1, {});

        job = add_job("killed-bwd", full, all, 42000, 2, {});
        jobs_[job].kill_group = 1;
        jobs_[job].kill_after_take = 340;
        add_job("after-kill", full, all, 42000, 1, {});

        job = add_job("killed-gram", full, all, 42000, 3, {});
        jobs_[job].kill_group = 1;
        jobs_[job].kill_after_beat = 20;
        add_job("after-kill", full, all, 42000, 1, {});

        job = add_job("killed-take", full, all, 42000, 2, {});
        jobs_[job].kill_group = 0;
        jobs_[job].kill_after_take = 0;
        job = add_job("after-kill", full, all, 42000, 1, {});
        jobs_[job].timed = true;

        job = add_job("dl-killed-precode", full, all, 42000, 2, {}, true);
        jobs_[job].kill_group = 1;
        jobs_[job].kill_after_write = 6;
        add_job("after-kill", full, all, 42000, 1, {});

        // A lone group killed in the cycle in which the next job's group is
        // offered to the build
        for (int dir = 0; dir < 2; dir++) {
            job = add_job(dir ? "dl-killed-at-take" : "killed-at-take", full, all, 42000, 1, {}, dir == 1);
            jobs_[job].kill_group = 0;
            jobs_[job].kill_at_take = true;
            add_job(dir ? "dl-after-kill" : "after-kill", full, all, 42000, 1, {}, dir == 1);
        }

        job = add_job("dl-killed-fact", full, all, 42000, 2, {}, true);
        jobs_[job].kill_group = 0;
        jobs_[job].kill_after_take = 100;
        job = add_job("dl-after-kill", full, all, 42000, 1, {}, true);
        jobs_[job].timed = true;

        // Jacobi builds killed while the rows of R and the copy are written,
        // after a number of W rows, and at the take
        job = add_job("jac-killed-rows", full, all, 42000, 2, {}, false, true);
        jobs_[job].kill_group = 1;
        jobs_[job].kill_after_take = 20;
        add_job("jac-after-kill", full, all, 42000, 1, {}, false, true);

        job = add_job("jac-killed-copy", full, all, 42000, 2, {}, false, true);
        jobs_[job].kill_group = 1;
        jobs_[job].kill_after_write = 1 + int(rng_() % (kNumLayers * kNumBlocks));
        add_job("after-kill", full, all, 42000, 1, {});

        if (full >= 2) {
            Channel copy = copied(full, 0, full - 1, 0);
            job = add_job("jac-killed-fallback", full, all, 0, 2, {gaussian(full, 2048.0), copy}, false, true);
            jobs_[job].kill_group = 1;
            jobs_[job].kill_after_take = 17 * full + 40;
            add_job("jac-after-kill", full, all, 42000, 1, {}, false, true);
        }

        job = add_job("jac-killed-take", full, all, 42000, 2, {}, false, true);
        jobs_[job].kill_group = 0;
        jobs_[job].kill_after_take = 0;
        job = add_job("jac-after-kill", full, all, 42000, 1, {}, false, true);
        jobs_[job].timed = true;
    }

    build_kbest_cases();
    build_short_cases();

    // The flag of every rank-deficient case comes from the model, which must
    // raise it
    for (const Job& job : jobs_) {
        if (job.must_flag && !groups_[job.groups[0]].expect.near_singular) {
            fail("model does not flag the " + job.kind + " case", job.groups[0]);
        }
    }
}

// Groups of one or two estimate beats in each mode, and a downlink job at one
// antenna block, whose build outlasts its apply at 12 subcarriers, so that
// the two build reports differ
void Bench::build_short_cases() {
    std::swap(rng_, short_rng_);
    const uint64_t one_block = 0xFFFF;
    const uint64_t two_blocks = kNumBlocks > 1 ? 0xFFFFFFFFull : one_block;
    const int short_layers = kNumBlocks > 1 ? 1 : 2;

    std::vector<int> added;
    added.push_back(add_job("dl-one-block", kNumLayers, one_block, 20000, 2, {}, true));
    added.push_back(add_job("short-dl", 2, one_block, 20000, 1, {}, true));
    added.push_back(add_job("short-exact", short_layers, two_blocks, 20000, 1, {}));
    added.push_back(add_job("short-jacobi", short_layers, two_blocks, 20000, 1, {}, false, true));
    added.push_back(add_job("short-kbest", short_layers, two_blocks, 20000, 1, {}, false, false, true));
    for (int job : added) {
        jobs_[job].gsize = 0;
        jobs_[job].outsel = jobs_[job].outsel && !jobs_[job].kbest;
    }
    std::swap(rng_, short_rng_);
}

// A K-best job, drawn from the K-best generator
int Bench::add_kbest(const std::string& kind, int layers, uint64_t mask, uint32_t reg, int count,
                     const std::vector<Channel>& channels) {
    std::swap(rng_, kb_rng_);
    const int job = add_job(kind, std::min(layers, hmd::kKbestMaxLayers), mask, reg, count, channels, false, false,
                            true);
    std::swap(rng_, kb_rng_);
    jobs_[job].outsel = false;
    return job;
}

Channel Bench::kb_gaussian(int layers, double rms) {
    std::swap(rng_, kb_rng_);
    Channel h = gaussian(layers, rms);
    std::swap(rng_, kb_rng_);
    return h;
}

// A mask of at least min_antennas antennas over random blocks
uint64_t Bench::kb_mask(int min_antennas) {
    const uint64_t all = kNumAnt == 64 ? ~uint64_t(0) : ((uint64_t(1) << kNumAnt) - 1);
    uint64_t mask = 0;
    while (__builtin_popcountll(mask & all) < std::min(min_antennas, kNumAnt)) {
        mask = 0;
        for (int b = 0; b < kNumBlocks; b++) {
            if (kb_rng_() & 1) {
                mask |= (kb_rng_() | kb_rng_()) << (16 * b) & (uint64_t(0xFFFF) << (16 * b));
            }
        }
    }
    return mask & all;
}

// K-best groups: every layer count on idle and busy pipelines, ragged masks,
// regularization from zero up, rank-deficient channels, the other modes on
// both sides, and kills while a group is half built
void Bench::build_kbest_cases() {
    const uint64_t all = kNumAnt == 64 ? ~uint64_t(0) : ((uint64_t(1) << kNumAnt) - 1);
    const int most = std::min(kNumLayers, hmd::kKbestMaxLayers);

    // Idle pipeline, all antennas, for the build time
    for (int i = 0; i < 2; i++) {
        int job = add_kbest("kb-timed", most, all, 42000, 1, {kb_gaussian(most, 2048.0)});
        jobs_[job].timed = true;
    }

    // Every layer count, each at zero and at a drawn regularization
    for (int layers = 1; layers <= most; layers++) {
        add_kbest("kb-layers", layers, kb_mask(8), 0, 1, {kb_gaussian(layers, 2048.0)});
        add_kbest("kb-layers", layers, kb_mask(8 + int(kb_rng_() % 56)), uint32_t(kb_rng_() % 200000), 2, {});
    }
    add_kbest("kb-8-antennas", most, 0xFFull, 30000, 1, {});
    add_kbest("kb-one-block", most, uint64_t(0xFFFF) << (16 * (kNumBlocks - 1)), 60000, 1, {});
    add_kbest("kb-strong-reg", most, all, 0xFFFFFFFFu, 1, {});
    add_kbest("kb-zero", most, all, 0, 1, {kb_gaussian(most, 0.0)});
    add_kbest("kb-tiny", most, all, 3, 1, {kb_gaussian(most, 3.0)});

    // Unequal layer powers, so that the sorted order moves
    {
        Channel h = kb_gaussian(most, 2048.0);
        for (int l = 0; l < most; l++) {
            const int64_t scale = 1 + int64_t(kb_rng_() % 8);
            for (auto& row : h) {
                row[l].re = std::max<int64_t>(-32768, std::min<int64_t>(32767, row[l].re * scale / 4));
                row[l].im = std::max<int64_t>(-32768, std::min<int64_t>(32767, row[l].im * scale / 4));
            }
        }
        add_kbest("kb-unequal", most, all, 1000, 1, {h});
    }

    // Rank-deficient channels at zero regularization, and a weak layer
    if (most >= 2) {
        const char* names[4] = {"kb-exact-copy", "kb-scaled-copy", "kb-rotated-copy", "kb-zero-column"};
        for (int how = 0; how < 4; how++) {
            std::swap(rng_, kb_rng_);
            const int target = (how == 3) ? int(rng_() % most) : most - 1;
            const int source = (how == 3) ? 0 : int(rng_() % (most - 1));
            Channel h = copied(most, source, target, how);
            std::swap(rng_, kb_rng_);
            int job = add_kbest(names[how], most, all, 0, 1, {h});
            jobs_[job].must_flag = true;
        }
        Channel h = kb_gaussian(most, 2048.0);
        Channel weak = kb_gaussian(1, 16.0);
        const int layer = int(kb_rng_() % most);
        for (int k = 0; k < kNumAnt; k++) {
            h[k][layer] = weak[k][0];
        }
        int job = add_kbest("kb-weak-layer", most, all, 0, 1, {h});
        jobs_[job].must_flag = true;
        Channel base = kb_gaussian(1, 2048.0);
        Channel noise = kb_gaussian(most, 8.0);
        Channel near(kNumAnt, std::vector<hmd::Cx>(most));
        for (int k = 0; k < kNumAnt; k++) {
            for (int l = 0; l < most; l++) {
                near[k][l] = hmd::Cx{base[k][0].re + noise[k][l].re, base[k][0].im + noise[k][l].im};
            }
        }
        add_kbest("kb-ill-conditioned", most, all, 16, 1, {near});
    }

    // Next to the other modes, in both orders
    std::swap(rng_, kb_rng_);
    add_job("exact-before-kb", kNumLayers, all, 20000, 1, {});
    std::swap(rng_, kb_rng_);
    add_kbest("kb-after-exact", most, all, 20000, 2, {});
    std::swap(rng_, kb_rng_);
    add_job("exact-after-kb", kNumLayers, all, 20000, 1, {});
    add_job("jac-before-kb", kNumLayers, all, 20000, 1, {}, false, true);
    std::swap(rng_, kb_rng_);
    add_kbest("kb-after-jac", most, all, 20000, 1, {});
    std::swap(rng_, kb_rng_);
    add_job("jac-after-kb", kNumLayers, all, 20000, 1, {}, false, true);
    add_job("dl-before-kb", kNumLayers, all, 20000, 1, {}, true);
    std::swap(rng_, kb_rng_);
    add_kbest("kb-after-dl", most, all, 20000, 1, {});
    std::swap(rng_, kb_rng_);
    add_job("dl-after-kb", kNumLayers, all, 20000, 1, {}, true);
    std::swap(rng_, kb_rng_);
    add_kbest("kb-back-to-back", most, kb_mask(32), 20000, 4, {});

    // Kills while the second group is factored, while its W rows are
    // written, and right at the take, each followed by a checked group
    int job = add_kbest("kb-killed-fact", most, all, 42000, 2, {});
    jobs_[job].kill_group = 1;
    jobs_[job].kill_after_take = 13 * most;
    add_kbest("kb-after-kill", most, all, 42000, 1, {});

    job = add_kbest("kb-killed-rows", most, all, 42000, 2, {});
    jobs_[job].kill_group = 1;
    jobs_[job].kill_after_write = 1 + int(kb_rng_() % (most * kNumBlocks));
    add_kbest("kb-after-kill", most, all, 42000, 1, {});

    job = add_kbest("kb-killed-take", most, all, 42000, 2, {});
    jobs_[job].kill_group = 0;
    jobs_[job].kill_after_take = 0;
    job = add_kbest("kb-after-kill", most, all, 42000, 1, {});
    jobs_[job].timed = true;
}

bool Bench::job_alive(const Job& job) const {
    for (int id : job.groups) {
        const Group& g = groups_[id];
        if (g.skipped) {
            continue;
        }
        if (g.killed ? !g.left : !g.applied) {
            return true;
        }
    }
    return false;
}

// A context is free when no job that holds it has work left, and it is not
// killed
bool Bench::ctx_free(int ctx) const {
    if ((kill_ >> ctx) & 1) {
        return false;
    }
    for (const Job& job : jobs_) {
        if (job.ctx == ctx && job_alive(job)) {
            return false;
        }
    }
    return true;
}

// Build and apply estimates of a group at its take. A group of one or two
// estimate beats must fit within the short build.
void Bench::estimate(Group& g) const {
    const Job& job = jobs_[g.job];
    const bool jacobi = job.jacobi && !job.downlink;
    const bool kbest = job.kbest && !job.downlink;
    const int layers = job.layers;
    int blocks = 0;
    for (int b = 0; b < kNumBlocks; b++) {
        blocks += ((job.mask >> (16 * b)) & 0xFFFF) != 0;
    }
    const int row = std::max(blocks * kBlockChunks, kRowMin);

    if (jacobi) {
        g.build_estimate = std::max(kNumLayers * (blocks + 1), kPivotCycles * layers) + kJacobiTail;
    } else if (kbest) {
        g.build_estimate = kKbPivotCycles * layers + row * (layers + 1) + kKbBuildTail;
    } else {
        g.build_estimate = kPivotCycles * layers + row * layers + kBuildTail + (job.downlink ? kPrecodeCycles : 0);
    }

    int element = job.downlink ? blocks : std::max((layers + 3) / 4, jacobi ? blocks + 1 + job.iter : blocks);
    if (kbest) {
        element = std::max(blocks, kKbInterval);
    }
    g.apply_estimate = (kApplyUnit * element) << job.gsize;
    if (kbest) {
        g.apply_estimate += kKbTail;
    }
}

// Build cycles left, loaded two cycles after the take
int Bench::countdown(const Group& g, uint64_t cycle) {
    if (cycle < g.take_cycle + 2) {
        fail("build countdown read before its load", g.id);
        return 0;
    }
    return std::max(g.build_estimate - int(cycle - g.take_cycle - 2), 0);
}

// Predicted end of the apply, loaded a cycle after the countdown and held at
// the apply estimate
int Bench::finish(const Group& g, uint64_t cycle) {
    if (cycle < g.take_cycle + 3) {
        fail("predicted finish read before its load", g.id);
        return 0;
    }
    return std::max(g.build_estimate + g.apply_estimate - int(cycle - g.take_cycle - 3), g.apply_estimate);
}

void Bench::clear_build_model() {
    build_model_.clear();
    build_entering_.clear();
    build_killed_.clear();
    model_take_seen_ = false;
    report_view_ = ReportView();
}

// Bring the model to this cycle: groups taken or killed in the cycle before,
// and a group whose completion is reported now
void Bench::update_build_model() {
    for (int id : build_killed_) {
        build_model_.erase(std::remove(build_model_.begin(), build_model_.end(), id), build_model_.end());
    }
    build_killed_.clear();
    build_model_.insert(build_model_.end(), build_entering_.begin(), build_entering_.end());
    build_entering_.clear();

    if (top_->bld_group_done) {
        auto it = std::find_if(build_model_.begin(), build_model_.end(), [&](int id) {
            return jobs_[groups_[id].job].ctx == int(top_->bld_group_ctx)
                && groups_[id].last == bool(top_->bld_group_last);
        });
        if (it != build_model_.end()) {
            build_model_.erase(it);
        }
    }
    if (build_model_.size() > 2) {
        fail("more than two groups in the build model", build_model_.back());
    }
}

// Both build reports against the model, every cycle
void Bench::check_build_reports() {
    const uint32_t pending = top_->build_pending_cycles;
    const uint32_t shorter = top_->build_short_cycles;
    report_checks_++;

    // The reports are idle and formed together
    if ((pending == 0) != (shorter == 0)) {
        fail("build_short_cycles " + std::to_string(shorter) + " and build_pending_cycles " + std::to_string(pending)
                 + " disagree on idle",
             -1);
    }
    if ((pending == kReportOnes) != (shorter == kReportOnes)) {
        fail("build_short_cycles " + std::to_string(shorter) + " and build_pending_cycles " + std::to_string(pending)
                 + " disagree on the estimate window",
             -1);
    }

    const bool forming =
        model_take_seen_ && cycle_ >= model_take_cycle_ + 1 && cycle_ <= model_take_cycle_ + 3;
    uint32_t want_pending = 0;
    uint32_t want_short = 0;
    int youngest = -1;
    if (build_model_.empty()) {
        idle_checks_++;
    } else if (forming) {
        want_pending = kReportOnes;
        want_short = kReportOnes;
        forming_checks_++;
    } else if (!report_view_.valid) {
        fail("build report with no group in the build the cycle before", build_model_.back());
        return;
    } else {
        // The registers took the youngest group and the base a cycle ago
        const Group& y = groups_[report_view_.youngest];
        youngest = y.id;
        const uint64_t before = cycle_ - 1;
        int base = countdown(y, before);
        if (report_view_.both) {
            base = std::max(base, finish(groups_[report_view_.head], before));
        }
        const int full_charge = std::max(y.apply_estimate, y.build_estimate);
        const int short_charge = std::max(y.apply_estimate, kShortBuild);
        want_pending = uint32_t(base + full_charge);
        want_short = uint32_t(base + short_charge);
        if (int(pending) - int(shorter) != full_charge - short_charge) {
            fail("build_pending_cycles - build_short_cycles is " + std::to_string(int(pending) - int(shorter))
                     + ", want " + std::to_string(full_charge - short_charge) + " (P " + std::to_string(y.apply_estimate)
                     + ", B " + std::to_string(y.build_estimate) + ")",
                 y.id);
        }
        work_checks_++;
        apart_checks_ += full_charge != short_charge;
    }
    if (pending != want_pending || shorter != want_short) {
        fail("build reports are " + std::to_string(pending) + " and " + std::to_string(shorter) + ", want "
                 + std::to_string(want_pending) + " and " + std::to_string(want_short),
             youngest);
    }

    // Keep this cycle's view, and the groups a kill takes out from the next
    report_view_.valid = !build_model_.empty();
    report_view_.both = build_model_.size() == 2;
    report_view_.head = build_model_.empty() ? -1 : build_model_.front();
    report_view_.youngest = build_model_.empty() ? -1 : build_model_.back();
    for (int id : build_model_) {
        if ((top_->kill >> jobs_[groups_[id].job].ctx) & 1) {
            build_killed_.push_back(id);
        }
    }
}

// Counts of the build report checks, each of which must have run
void Bench::report_build_checks() {
    std::printf("  build reports: short build %d cycles, %ld cycles checked, %ld idle, %ld forming, %ld with work, "
                "%ld of them with the reports apart, %d groups of one or two beats\n",
                kShortBuild, report_checks_, idle_checks_, forming_checks_, work_checks_, apart_checks_,
                short_groups_);
    if (idle_checks_ == 0 || forming_checks_ == 0 || work_checks_ == 0 || apart_checks_ == 0) {
        fail("a build report check never ran", -1);
    }
}

void Bench::reset() {
    clear_build_model();
    top_->rst_n = 0;
    top_->s_ce_valid = 0;
    top_->prm_req_ready = 0;
    top_->prm_we = 0;
    top_->prm_done = 0;
    top_->app_take = 0;
    top_->app_release = 0;
    top_->kill = 0;
    for (int i = 0; i < 5; i++) {
        tick();
    }
    top_->rst_n = 1;
    tick();
}

// Hold rst_n low for exactly one cycle, with the inputs idle
void Bench::pulse_reset() {
    clear_build_model();
    top_->rst_n = 0;
    top_->s_ce_valid = 0;
    top_->prm_req_ready = 0;
    top_->prm_we = 0;
    top_->prm_done = 0;
    top_->app_take = 0;
    top_->app_release = 0;
    top_->kill = 0;
    tick();
    top_->rst_n = 1;
}

// After a reset, drop every job but one and start the models from idle
void Bench::forget_all_but(int keep) {
    for (Job& job : jobs_) {
        if (job.id == keep) {
            // Its beats may have started before the reset
            job.ctx = -1;
            for (int id : job.groups) {
                Group& g = groups_[id];
                g.beats_sent = 0;
                g.taken = false;
                g.left = false;
                g.applied = false;
                g.prm_next = 0;
                g.writes = 0;
                g.last_beat_cycle = 0;
                g.take_cycle = 0;
                g.done_cycle = 0;
                g.prm_cycle = 0;
                g.ready_cycle = 0;
                g.claim_cycle = 0;
            }
            continue;
        }
        job.killed = true;
        for (int id : job.groups) {
            groups_[id].skipped = true;
            groups_[id].left = true;
        }
    }
    next_group_ = size_t(jobs_[keep].groups.front());
    in_gram_.clear();
    in_chol_.clear();
    bank_job_[0] = -1;
    bank_job_[1] = -1;
    kill_ = 0;
    seq_ = 0;
    prm_pending_.clear();
    prm_layer_ = -1;
    prm_active_ = PendingPrm{};
    image_[0] = SlotImage();
    image_[1] = SlotImage();
    app_state_ = 0;
    app_slot_ = 0;
    app_group_ = -1;
    app_block_ = 0;
    app_blocks_.clear();
}

void Bench::tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
}

// Kill a job: drop its groups in flight and skip the rest
void Bench::kill_job(Job& job) {
    job.killed = true;
    kill_ |= uint8_t(1u << job.ctx);
    std::printf("  cycle %llu: kill job %d (%s), ctx %d:", (unsigned long long)cycle_, job.id, job.kind.c_str(),
                job.ctx);
    for (int id : job.groups) {
        Group& member = groups_[id];
        if (member.applied) {
            std::printf(" group %d applied", id);
        } else if (member.taken || member.beats_sent > 0) {
            member.killed = true;
            std::printf(" group %d dropped", id);
        } else {
            member.skipped = true;
        }
    }
    std::printf("\n");
}

// Kill levels
// A kill takes every group of the job in flight, and the rest of the job is
// never sent. The level drops once nothing holds the job.
void Bench::drive_kill() {
    for (Job& job : jobs_) {
        if (job.kill_group < 0 || job.killed) {
            continue;
        }
        const Group& g = groups_[job.groups[job.kill_group]];
        bool start = (job.kill_after_take >= 0 && g.taken && cycle_ >= g.take_cycle + job.kill_after_take)
            || (job.kill_after_beat >= 0 && g.beats_sent >= job.kill_after_beat)
            || (job.kill_after_write >= 0 && g.writes >= job.kill_after_write);
        if (!start) {
            continue;
        }
        kill_job(job);
    }

    // A group dropped in the Gram has left
    for (Group& g : groups_) {
        if (g.killed && !g.taken && !g.left && !((top_->gram_busy_ctx >> jobs_[g.job].ctx) & 1)) {
            g.left = true;
            in_gram_.erase(std::remove(in_gram_.begin(), in_gram_.end(), g.id), in_gram_.end());
        }
    }

    for (const Job& job : jobs_) {
        if (!job.killed || !((kill_ >> job.ctx) & 1)) {
            continue;
        }
        bool busy = ((top_->chol_busy_ctx >> job.ctx) & 1) || ((top_->gram_busy_ctx >> job.ctx) & 1)
            || job_alive(job);
        for (const auto& pending : prm_pending_) {
            busy = busy || groups_[pending.group].job == job.id;
        }
        if (app_group_ >= 0 && app_state_ != 0 && groups_[app_group_].job == job.id) {
            busy = true;
        }
        if (!busy) {
            kill_ &= uint8_t(~(1u << job.ctx));
        }
    }
    top_->kill = kill_;
}

// Kill a group alone in the build in the cycle in which the next job's group
// is offered to it, so that the kill's front flush meets the take
void Bench::drive_kill_at_take() {
    if (!top_->gh_take) {
        return;
    }
    for (Job& job : jobs_) {
        if (!job.kill_at_take || job.killed) {
            continue;
        }
        const Group& g = groups_[job.groups[job.kill_group]];
        if (!g.taken || in_chol_.size() != 1 || in_chol_.front() != g.id) {
            continue;
        }
        kill_job(job);
        kills_at_take_++;
        top_->kill = kill_;
        top_->eval();
    }
}

// Channel estimates
void Bench::drive_ce() {
    top_->s_ce_valid = 0;
    while (next_group_ < groups_.size() && groups_[next_group_].skipped) {
        next_group_++;
    }
    if (next_group_ >= groups_.size()) {
        return;
    }
    Group& g = groups_[next_group_];
    Job& job = jobs_[g.job];

    if (g.first && g.beats_sent == 0 && job.ctx < 0) {
        // A job starts when its bank is free and a context is free. A timed
        // job starts on an idle pipeline.
        int owner = bank_job_[job.bank];
        if (owner >= 0 && job_alive(jobs_[owner])) {
            for (int id : jobs_[owner].groups) {
                if (!groups_[id].left && !groups_[id].skipped) {
                    return;
                }
            }
        }
        if (job.timed) {
            for (const Group& other : groups_) {
                if (other.id < g.id && !other.skipped && (other.killed ? !other.left : !other.applied)) {
                    return;
                }
            }
        }
        int ctx = -1;
        for (int c = 0; c < 4 && ctx < 0; c++) {
            if (ctx_free(c)) {
                ctx = c;
            }
        }
        if (ctx < 0) {
            return;
        }
        job.ctx = ctx;
        bank_job_[job.bank] = job.id;
        auto& desc = job.bank ? top_->bank1_desc : top_->bank0_desc;
        for (int bit = 0; bit < kDescWidth; bit += 32) {
            put_bits(desc, bit, std::min(32, kDescWidth - bit), 0);
        }
        put_bits(desc, kDescTag, 8, job.tag);
        put_bits(desc, kDescDir, 1, job.downlink);
        put_bits(desc, kDescMode, 1, job.jacobi);
        put_bits(desc, kDescIter, 2, job.iter - 1);
        put_bits(desc, kDescJw, 16, job.weight);
        for (int l = 0; l < int(job.power.size()); l++) {
            put_bits(desc, kDescPower + 16 * l, 16, job.power[l]);
        }
        put_bits(desc, kDescGsize, 2, job.gsize);
        put_bits(desc, kDescOutsel, 1, job.outsel);
        put_bits(desc, kDescLayers, 5, job.layers);
        put_bits(desc, kDescGroups, 10, job.groups.size());
        put_bits(desc, kDescMask, 32, job.mask & 0xFFFFFFFFu);
        put_bits(desc, kDescMask + 32, 32, job.mask >> 32);
        put_bits(desc, kDescMod, 32, job.mod);
        put_bits(desc, kDescReg, 32, job.reg);
        put_bits(desc, kDescLlrs, 16, job.llrs);
        put_bits(desc, kDescKbest, 1, job.kbest);
    }
    if (job.ctx < 0 || g.killed) {
        if (g.killed) {
            next_group_++;
        }
        return;
    }
    if (g.beats_sent == 0) {
        g.seq = seq_;
    }

    // Random gaps, none for timed jobs
    if (!job.timed && (rng_() % 4) == 0) {
        return;
    }

    // Active blocks in order, one beat per layer
    int active_index = g.beats_sent / job.layers;
    int layer = g.beats_sent % job.layers;
    int block = 0;
    for (int b = 0, n = 0; b < kNumBlocks; b++) {
        if ((job.mask >> (16 * b)) & 0xFFFF) {
            if (n++ == active_index) {
                block = b;
                break;
            }
        }
    }
    for (int lane = 0; lane < 16; lane++) {
        int ant = 16 * block + lane;
        const hmd::Cx& x = g.in.h[ant][layer];
        bool on = (job.mask >> ant) & 1;
        top_->s_ce_data[lane] = on ? (uint32_t(uint16_t(x.re)) | (uint32_t(uint16_t(x.im)) << 16)) : 0;
    }
    uint32_t tok = uint32_t(job.bank) << kTokBank;
    tok |= uint32_t(job.ctx) << kTokCtx;
    tok |= uint32_t(job.tag) << kTokTag;
    tok |= uint32_t(g.index) << kTokGroup;
    tok |= uint32_t(g.first) << kTokFirst;
    tok |= uint32_t(g.last) << kTokLast;
    tok |= uint32_t(g.seq) << kTokSeq;
    top_->s_ce_tok = tok;
    top_->s_ce_block = block;
    top_->s_ce_layer = layer;
    top_->s_ce_last = (g.beats_sent + 1 == g.beats_total);
    top_->s_ce_valid = 1;
}

// Parameter step: take the requests, then write the slot a little later
void Bench::drive_prm() {
    top_->prm_req_ready = (rng_() % 3) != 0;
    top_->prm_we = 0;
    top_->prm_done = 0;

    // The step of a killed job stops
    prm_pending_.erase(std::remove_if(prm_pending_.begin(), prm_pending_.end(),
                                      [&](const PendingPrm& p) { return groups_[p.group].killed; }),
                       prm_pending_.end());
    if (prm_layer_ >= 0 && groups_[prm_active_.group].killed) {
        prm_layer_ = -1;
    }

    if (prm_layer_ < 0 && !prm_pending_.empty() && cycle_ >= prm_pending_.front().due) {
        prm_active_ = prm_pending_.front();
        prm_pending_.pop_front();
        // Skip the step of a K-best slot, which is READY once its rows are written
        prm_layer_ = jobs_[groups_[prm_active_.group].job].kbest ? -1 : 0;
    }
    if (prm_layer_ >= 0) {
        const Group& g = groups_[prm_active_.group];
        top_->prm_slot = prm_active_.slot;
        if (prm_layer_ < g.in.layers) {
            top_->prm_we = 1;
            top_->prm_layer = prm_layer_;
            top_->prm_data = rng_() & ((uint64_t(1) << 51) - 1);
            prm_layer_++;
        } else {
            top_->prm_done = 1;
            prm_layer_ = -1;
        }
    }
}

// Record of the offered slot against its group
void Bench::check_slot() {
    auto rec = [&](int lsb, int width) { return get_bits(top_->app_rec, lsb, width); };
    int tag = int(rec(kRecTag, 8));
    int index = int(rec(kRecGroup, 10));
    app_group_ = -1;
    for (const Group& g : groups_) {
        if (jobs_[g.job].tag == tag && g.index == index && !g.applied && g.done_cycle != 0) {
            app_group_ = g.id;
            break;
        }
    }
    if (app_group_ < 0) {
        fail("READY slot of no built group", -1);
        return;
    }
    const Group& g = groups_[app_group_];
    const Job& job = jobs_[g.job];
    if (int(rec(kRecCtx, 2)) != job.ctx || int(rec(kRecLayers, 5)) != job.layers || rec(kRecFirst, 1) != g.first
        || rec(kRecLast, 1) != g.last || rec(kRecDir, 1) != uint64_t(job.downlink)
        || rec(kRecMode, 1) != uint64_t(job.jacobi) || uint32_t(rec(kRecMod, 32)) != job.mod
        || int(rec(kRecGsize, 2)) != job.gsize || rec(kRecOutsel, 1) != uint64_t(job.outsel)) {
        fail("record fields differ", g.id);
    }
    if (int(rec(kRecIter, 2)) != (job.jacobi ? job.iter - 1 : 0)
        || uint32_t(rec(kRecJw, 16)) != (job.jacobi ? job.weight : 0)) {
        fail("record iteration count or weight differs", g.id);
    }
    if (rec(kRecKbest, 1) != uint64_t(job.kbest)) {
        fail("record K-best bit differs", g.id);
    }
    const uint64_t want_s2 = job.kbest ? g.kb.s2 : 0;
    const uint64_t want_mr = job.kbest ? g.kb.noise.mr : 0;
    const uint64_t want_kr = job.kbest ? uint64_t(g.kb.noise.k) : 0;
    const uint64_t want_llrs = job.kbest ? job.llrs : 0;
    if (rec(kRecKbS2, 32) != want_s2 || rec(kRecKbMr, 24) != want_mr || rec(kRecKbKr, 5) != want_kr
        || rec(kRecKbLlrs, 16) != want_llrs) {
        char text[200];
        std::snprintf(text, sizeof(text), "record K-best fields s2 %llu mr %llu kr %llu llrs %llu, want %llu %llu %llu %llu",
                      (unsigned long long)rec(kRecKbS2, 32), (unsigned long long)rec(kRecKbMr, 24),
                      (unsigned long long)rec(kRecKbKr, 5), (unsigned long long)rec(kRecKbLlrs, 16),
                      (unsigned long long)want_s2, (unsigned long long)want_mr, (unsigned long long)want_kr,
                      (unsigned long long)want_llrs);
        fail(text, g.id);
    }
    uint64_t blocks = rec(kRecBlocks, 4);
    app_blocks_.clear();
    for (int b = 0; b < kNumBlocks; b++) {
        bool active = (job.mask >> (16 * b)) & 0xFFFF;
        if (active != bool((blocks >> b) & 1)) {
            fail("record block mask differs", g.id);
        }
        if (active) {
            app_blocks_.push_back(b);
        }
    }
    if (rec(kRecNs, 1) != uint64_t(g.expect.near_singular)) {
        fail("near-singular flag differs", g.id);
    }
    if (job.must_flag && !rec(kRecNs, 1)) {
        fail("rank-deficient " + job.kind + " group not flagged", g.id);
    }

    // A downlink slot is checked as written, then read back
    if (job.downlink) {
        check_dl_slot(g, top_->app_slot);
    }

    // A Jacobi slot is checked as written, then read back with R
    if (g.use_jacobi) {
        check_jacobi_slot(g, top_->app_slot);
        app_blocks_.push_back(kJacobiBlock);
    }

    // A K-best slot was checked as written at bld_done, and its record rows
    // are read back from block R
    if (job.kbest) {
        if (!g.kb_checked) {
            fail("K-best slot offered before its contents were checked", g.id);
        }
        app_blocks_.push_back(kJacobiBlock);
    }
}

// Every W row, shift and record row of a K-best slot against the model, when
// bld_done rises: each row written exactly once, nothing outside L
void Bench::check_kbest_slot(const Group& g, int slot) {
    const SlotImage& image = image_[slot];
    const Job& job = jobs_[g.job];
    const int layers = g.in.layers;
    auto pack = [](const hmd::Cx& x) { return uint32_t(uint16_t(x.re)) | (uint32_t(uint16_t(x.im)) << 16); };

    int want_writes = 0;
    for (int b = 0; b <= kJacobiBlock; b++) {
        const bool antenna_block = b < kJacobiBlock;
        if (antenna_block && b >= kNumBlocks) {
            continue;
        }
        const bool active = !antenna_block || ((job.mask >> (16 * b)) & 0xFFFF) != 0;
        for (int row = 0; row < kNumLayers; row++) {
            const bool wanted = active && row < layers;
            if (!wanted) {
                if (image.row_count[b][row] != 0) {
                    fail("block " + std::to_string(b) + " row " + std::to_string(row) + " written outside the group",
                         g.id);
                }
                continue;
            }
            want_writes++;
            if (image.row_count[b][row] != 1) {
                fail("block " + std::to_string(b) + " row " + std::to_string(row) + " written "
                         + std::to_string(image.row_count[b][row]) + " times",
                     g.id);
                continue;
            }
            for (int lane = 0; lane < 16; lane++) {
                uint32_t want = 0;
                if (antenna_block) {
                    want = pack(g.expect.Wm[row][16 * b + lane]);
                } else if (32 * lane < kKbRowBits) {
                    want = g.kb_rows[row][lane];
                    if (32 * lane + 32 > kKbRowBits) {
                        want &= (1u << (kKbRowBits - 32 * lane)) - 1;
                    }
                }
                const uint32_t got = image.rows[b][row][lane];
                if (got != want) {
                    char text[200];
                    std::snprintf(text, sizeof(text), "%s block %d row %d word %d is %08x, want %08x",
                                  antenna_block ? "W" : "record", b, row, lane, got, want);
                    fail(text, g.id);
                }
            }
            kb_rows_checked_ += !antenna_block;
        }
    }
    if (image.writes != want_writes) {
        fail(std::to_string(image.writes) + " rows written, want " + std::to_string(want_writes), g.id);
    }
    for (int entry = 0; entry < 64; entry++) {
        if (entry < layers) {
            if (!image.shift_written[entry] || image.shift[entry] != g.expect.sh[entry]) {
                fail("shift of position " + std::to_string(entry) + " is " + std::to_string(image.shift[entry])
                         + ", want " + std::to_string(g.expect.sh[entry]),
                     g.id);
            }
        } else if (image.shift_written[entry]) {
            fail("shift entry " + std::to_string(entry) + " written outside the group", g.id);
        }
    }
    kb_slots_checked_++;
}

// Every antenna granule and shift of a downlink slot against the model:
// each granule of an active block written once, in 16 writes of one
// antenna lane of every block, and nothing outside the active blocks
void Bench::check_dl_slot(const Group& g, int slot) {
    const SlotImage& image = image_[slot];
    const Job& job = jobs_[g.job];
    auto pack = [](const hmd::Cx& x) { return uint32_t(uint16_t(x.re)) | (uint32_t(uint16_t(x.im)) << 16); };

    int blocks = 0;
    for (int b = 0; b <= kJacobiBlock; b++) {
        const bool active = b < kNumBlocks && ((job.mask >> (16 * b)) & 0xFFFF) != 0;
        blocks += active;
        for (int lane = 0; lane < 16; lane++) {
            const int ant = 16 * b + lane;
            const int count = image.row_count[b][lane];
            if (!active) {
                if (count != 0 || (ant < 64 && image.shift_written[ant])) {
                    fail("antenna " + std::to_string(ant) + " outside the active blocks written", g.id);
                }
                continue;
            }
            if (count != 1) {
                fail("antenna " + std::to_string(ant) + " written " + std::to_string(count) + " times", g.id);
                continue;
            }
            for (int word = 0; word < 16; word++) {
                const uint32_t want = word < g.in.layers ? pack(g.precode.Cm[ant][word]) : 0;
                if (image.rows[b][lane][word] != want) {
                    char text[160];
                    std::snprintf(text, sizeof(text), "written Cm antenna %d word %d is %08x, want %08x", ant, word,
                                  image.rows[b][lane][word], want);
                    fail(text, g.id);
                }
            }
            if (!image.shift_written[ant] || image.shift[ant] != g.precode.sh[ant]) {
                fail("written shift of antenna " + std::to_string(ant) + " is " + std::to_string(image.shift[ant])
                         + ", want " + std::to_string(g.precode.sh[ant]),
                     g.id);
            }
        }
    }
    if (image.writes != 16 || blocks == 0) {
        fail(std::to_string(image.writes) + " downlink writes to " + std::to_string(blocks) + " blocks, want 16",
             g.id);
    }
    dl_slots_checked_++;
}

// Every W row, shift and inverse diagonal entry of a Jacobi slot against
// the model, rows and lanes outside L zero
void Bench::check_jacobi_slot(const Group& g, int slot) {
    const SlotImage& image = image_[slot];
    const Job& job = jobs_[g.job];
    const hmd::JacobiOut& j = g.jac;
    const int layers = g.in.layers;
    auto pack = [](const hmd::Cx& x) { return uint32_t(uint16_t(x.re)) | (uint32_t(uint16_t(x.im)) << 16); };
    auto word = [](uint32_t w) {
        char text[40];
        std::snprintf(text, sizeof(text), "%d%+dj", int(int16_t(w & 0xFFFF)), int(int16_t(w >> 16)));
        return std::string(text);
    };

    int blocks = 0;
    for (int b = 0; b <= kJacobiBlock; b++) {
        const bool antenna_block = b < kJacobiBlock;
        const bool active = !antenna_block || ((job.mask >> (16 * b)) & 0xFFFF) != 0;
        if (antenna_block && b >= kNumBlocks) {
            continue;
        }
        blocks += active;
        for (int row = 0; row < kNumLayers; row++) {
            if (!active) {
                if (image.row_written[b][row]) {
                    fail("row " + std::to_string(row) + " of inactive block " + std::to_string(b) + " written", g.id);
                }
                continue;
            }
            if (!image.row_written[b][row]) {
                fail("block " + std::to_string(b) + " row " + std::to_string(row) + " not written", g.id);
                continue;
            }
            for (int lane = 0; lane < 16; lane++) {
                uint32_t want = 0;
                if (antenna_block && row < layers) {
                    want = pack(j.Hm[row][16 * b + lane]);
                } else if (!antenna_block && row < layers && lane < layers) {
                    want = pack(j.Rm[row][lane]);
                }
                uint32_t got = image.rows[b][row][lane];
                if (got != want) {
                    fail(std::string(antenna_block ? "Hm" : "Rm") + " block " + std::to_string(b) + " row "
                             + std::to_string(row) + " lane " + std::to_string(lane) + " is " + word(got) + ", want "
                             + word(want),
                         g.id);
                }
            }
        }
    }
    if (image.writes != blocks * kNumLayers) {
        fail(std::to_string(image.writes) + " W rows written, want " + std::to_string(blocks * kNumLayers), g.id);
    }

    for (int l = 0; l < kNumLayers; l++) {
        const int entries[2] = {l, kJacobiShiftRow + l};
        const int wants[2] = {l < layers ? j.shm[l] : 0, l < layers ? j.shr[l] : 0};
        for (int e = 0; e < 2; e++) {
            if (!image.shift_written[entries[e]]) {
                fail("shift entry " + std::to_string(entries[e]) + " not written", g.id);
            } else if (image.shift[entries[e]] != wants[e]) {
                fail("shift entry " + std::to_string(entries[e]) + " is " + std::to_string(image.shift[entries[e]])
                         + ", want " + std::to_string(wants[e]),
                     g.id);
            }
        }
        const uint32_t want_jr = l < layers ? j.rp[l].mr : 0;
        if (!image.jr_written[l]) {
            fail("mr of layer " + std::to_string(l) + " not written", g.id);
        } else if (image.jr[l] != want_jr) {
            fail("mr of layer " + std::to_string(l) + " is " + std::to_string(image.jr[l]) + ", want "
                     + std::to_string(want_jr),
                 g.id);
        }
    }
}

// Apply side: take the oldest READY slot, read every active block, release
void Bench::drive_apply() {
    top_->app_take = 0;
    top_->app_release = 0;
    if (app_state_ == 0) {
        if (top_->app_valid) {
            check_slot();
            if (app_group_ >= 0 && groups_[app_group_].ready_cycle == 0) {
                groups_[app_group_].ready_cycle = cycle_;
            }
            if (app_group_ >= 0) {
                app_slot_ = top_->app_slot;
                top_->app_take = 1;
                app_block_ = 0;
                app_state_ = 1;
            }
        }
        return;
    }
    if (app_state_ == 3) {
        if (cycle_ >= app_release_at_) {
            top_->app_release = 1;
            top_->app_release_slot = app_slot_;
            app_state_ = 0;
            app_group_ = -1;
        }
        return;
    }

    // Address a block, then compare it in the next cycle
    Group& g = groups_[app_group_];
    if (app_state_ == 2 && jobs_[g.job].downlink) {
        // Antenna lane a, layer l at word a * NUM_LAYERS + l, one shift per antenna
        int b = app_blocks_[app_block_ - 1];
        for (int lane = 0; lane < 16; lane++) {
            const int ant = 16 * b + lane;
            for (int l = 0; l < g.in.layers; l++) {
                uint64_t word = get_bits(top_->app_rd_coef, (lane * kNumLayers + l) * 32, 32);
                int64_t re = sign_extend(word & 0xFFFF, 16);
                int64_t im = sign_extend(word >> 16, 16);
                const hmd::Cx& want = g.precode.Cm[ant][l];
                if (re != want.re || im != want.im) {
                    char text[160];
                    std::snprintf(text, sizeof(text), "Cm antenna %d layer %d is %lld%+lldj, want %lld%+lldj", ant, l,
                                  (long long)re, (long long)im, (long long)want.re, (long long)want.im);
                    fail(text, g.id);
                }
            }
            int64_t shift = int64_t(get_bits(top_->app_shift_vec, ant * kShiftW, kShiftW));
            if (shift != g.precode.sh[ant]) {
                fail("shift of antenna " + std::to_string(ant) + " is " + std::to_string(shift) + ", want "
                         + std::to_string(g.precode.sh[ant]),
                     g.id);
            }
        }
    } else if (app_state_ == 2 && g.use_jacobi) {
        // Hm rows of the antenna blocks, R rows in block 4, both shifts and mr
        const int b = app_blocks_[app_block_ - 1];
        const int layers = g.in.layers;
        auto pack = [](const hmd::Cx& x) { return uint32_t(uint16_t(x.re)) | (uint32_t(uint16_t(x.im)) << 16); };
        for (int row = 0; row < kNumLayers; row++) {
            for (int lane = 0; lane < 16; lane++) {
                uint32_t want = 0;
                if (b < kJacobiBlock && row < layers) {
                    want = pack(g.jac.Hm[row][16 * b + lane]);
                } else if (b == kJacobiBlock && row < layers && lane < layers) {
                    want = pack(g.jac.Rm[row][lane]);
                }
                if (uint32_t(get_bits(top_->app_rd_coef, (row * 16 + lane) * 32, 32)) != want) {
                    fail("read-back of block " + std::to_string(b) + " row " + std::to_string(row) + " lane "
                             + std::to_string(lane) + " differs",
                         g.id);
                }
            }
        }
        for (int l = 0; l < layers; l++) {
            int shm = int(sign_extend(get_bits(top_->app_shift_vec, l * kShiftW, kShiftW), kShiftW));
            int shr = int(sign_extend(get_bits(top_->app_shift_vec, (kJacobiShiftRow + l) * kShiftW, kShiftW), kShiftW));
            uint32_t mr = uint32_t(get_bits(top_->app_jr_vec, l * kJrW, kJrW));
            if (shm != g.jac.shm[l] || shr != g.jac.shr[l] || mr != g.jac.rp[l].mr) {
                fail("read-back of the shifts or mr of layer " + std::to_string(l) + " differs", g.id);
            }
        }
    } else if (app_state_ == 2 && jobs_[g.job].kbest && app_blocks_[app_block_ - 1] == kJacobiBlock) {
        // Rows at or above L keep what an earlier group left in the slot
        for (int row = 0; row < g.in.layers; row++) {
            for (int lane = 0; lane < 16; lane++) {
                uint32_t want = 0;
                if (32 * lane < kKbRowBits) {
                    want = g.kb_rows[row][lane];
                    if (32 * lane + 32 > kKbRowBits) {
                        want &= (1u << (kKbRowBits - 32 * lane)) - 1;
                    }
                }
                if (uint32_t(get_bits(top_->app_rd_coef, (row * 16 + lane) * 32, 32)) != want) {
                    fail("read-back of record row " + std::to_string(row) + " word " + std::to_string(lane)
                             + " differs",
                         g.id);
                }
            }
        }
    } else if (app_state_ == 2) {
        int b = app_blocks_[app_block_ - 1];
        // A Jacobi group built on the exact path keeps the shifts of R above
        // the layer entries, which the exact apply never reads
        const int unused_from = jobs_[g.job].jacobi ? kJacobiShiftRow + kNumLayers : kNumLayers;
        for (int entry = unused_from; entry < 64; entry++) {
            if (get_bits(top_->app_shift_vec, entry * kShiftW, kShiftW) != 0) {
                fail("uplink shift entry " + std::to_string(entry) + " is not zero", g.id);
            }
        }
        for (int l = 0; l < g.in.layers; l++) {
            for (int lane = 0; lane < 16; lane++) {
                uint64_t word = get_bits(top_->app_rd_coef, (l * 16 + lane) * 32, 32);
                int64_t re = sign_extend(word & 0xFFFF, 16);
                int64_t im = sign_extend(word >> 16, 16);
                const hmd::Cx& want = g.expect.Wm[l][16 * b + lane];
                if (re != want.re || im != want.im) {
                    char text[160];
                    std::snprintf(text, sizeof(text), "W layer %d antenna %d is %lld%+lldj, want %lld%+lldj", l,
                                  16 * b + lane, (long long)re, (long long)im, (long long)want.re,
                                  (long long)want.im);
                    fail(text, g.id);
                }
            }
            int64_t shift = sign_extend(get_bits(top_->app_shift_vec, l * kShiftW, kShiftW), kShiftW);
            if (shift != g.expect.sh[l]) {
                fail("shift of row " + std::to_string(l) + " is " + std::to_string(shift) + ", want "
                         + std::to_string(g.expect.sh[l]),
                     g.id);
            }
        }
    }
    if (app_block_ < int(app_blocks_.size())) {
        top_->app_rd_slot = app_slot_;
        top_->app_rd_block = app_blocks_[app_block_++];
        app_state_ = 2;
        return;
    }
    g.applied = true;
    std::printf("  cycle %llu: job %d group %d (%s) checked, %d layers, %zu blocks%s\n", (unsigned long long)cycle_,
                g.job, g.index, jobs_[g.job].kind.c_str(), g.in.layers, app_blocks_.size(),
                g.expect.near_singular ? ", near-singular" : "");
    // Apply holds the slots of the back-to-back job for long, so that the
    // next groups are factored while no slot is free
    int hold = jobs_[g.job].kind == "back-to-back" ? 400 + int(rng_() % 800) : int(rng_() % 200);
    app_release_at_ = cycle_ + hold;
    app_state_ = 3;
    last_progress_ = cycle_;
}

// W slot writes, collected per slot from its record on
void Bench::observe_writes() {
    if (top_->bld_rec_we) {
        image_[top_->bld_rec_slot] = SlotImage();
    }
    // A downlink write carries antenna lane bld_row of every block, block b
    // in lane b of kNumLayers words, and hmd_wbuf writes the blocks of the
    // slot's record. Any other write carries a row of 16 words. Both repeat
    // their data to fill the bus, and their shifts likewise.
    const int head_id = head();
    const bool dl_write = head_id >= 0 && jobs_[groups_[head_id].job].downlink;
    const uint64_t dl_mask = dl_write ? jobs_[groups_[head_id].job].mask : 0;
    auto active = [&](int b) { return ((dl_mask >> (16 * b)) & 0xFFFF) != 0; };
    if (top_->bld_write) {
        SlotImage& image = image_[top_->bld_slot];
        const int block = top_->bld_block;
        const int row = top_->bld_row;
        const int period = dl_write ? kLaneWords : 16;
        if (block > kJacobiBlock || row >= 16 || (dl_write && block != 0)) {
            fail("W row write outside the slot", head_id);
        } else {
            bool repeated = true;
            for (int word = period; word < kBusWords; word++) {
                repeated = repeated && top_->bld_wdata[word] == top_->bld_wdata[word % period];
            }
            if (!repeated) {
                fail("W write does not repeat its data across the bus", head_id);
            }
            for (int b = 0; b < (dl_write ? kNumBlocks : 1); b++) {
                const int target = dl_write ? b : block;
                if (dl_write && !active(b)) {
                    continue;
                }
                for (int lane = 0; lane < 16; lane++) {
                    const bool stored = !dl_write || lane < kNumLayers;
                    image.rows[target][row][lane] = stored ? top_->bld_wdata[kNumLayers * b + lane] : 0;
                }
                image.row_written[target][row] = true;
                image.row_count[target][row]++;
            }
        }
        image.writes++;
    }
    if (top_->bld_shift_we) {
        SlotImage& image = image_[top_->bld_slot];
        const uint32_t mask = (1u << kShiftW) - 1;
        for (int b = 0; b < kNumBlocks; b++) {
            const uint32_t lane_shift = (uint32_t(top_->bld_shift) >> (kShiftW * b)) & mask;
            if (!dl_write && lane_shift != (uint32_t(top_->bld_shift) & mask)) {
                fail("shift write differs between lanes", head_id);
            }
            const int entry = dl_write ? 16 * b + top_->bld_shift_row : top_->bld_shift_row;
            if ((dl_write ? active(b) : b == 0) && entry < 64) {
                image.shift[entry] = int(sign_extend(lane_shift, kShiftW));
                image.shift_written[entry] = true;
            }
        }
    }
    if (top_->jr_we) {
        SlotImage& image = image_[top_->jr_slot];
        if (top_->jr_layer >= kNumLayers) {
            fail("mr write outside the layers", head());
        } else {
            image.jr[top_->jr_layer] = top_->jr_data & ((1u << kJrW) - 1);
            image.jr_written[top_->jr_layer] = true;
        }
    }
}

// Events of the current cycle, after the inputs are set
void Bench::observe() {
    observe_writes();
    update_build_model();
    check_build_reports();

    if (top_->s_ce_valid && top_->s_ce_ready) {
        Group& g = groups_[next_group_];
        if (g.beats_sent == 0) {
            in_gram_.push_back(g.id);
            seq_ = (seq_ + 1) % 16;
        }
        if (++g.beats_sent == g.beats_total) {
            g.last_beat_cycle = cycle_;
            next_group_++;
        }
        last_progress_ = cycle_;
    }

    // A group leaves the weight build, and the next can be taken in the
    // same cycle
    // A completed group must be the head. A killed group leaves at once, and
    // two groups killed together leave oldest first.
    if (top_->bld_group_done) {
        auto it = std::find_if(in_chol_.begin(), in_chol_.end(), [&](int id) {
            return jobs_[groups_[id].job].ctx == int(top_->bld_group_ctx)
                && groups_[id].last == bool(top_->bld_group_last);
        });
        if (it == in_chol_.end()) {
            fail("group done with no group of its context and last flag", -1);
        } else {
            Group& g = groups_[*it];
            g.left = true;
            if (!g.killed) {
                if (it != in_chol_.begin()) {
                    fail("a group completed ahead of an older group", g.id);
                }
                if (g.prm_next != ((jobs_[g.job].downlink || jobs_[g.job].kbest) ? 0 : g.in.layers)) {
                    fail("group left before all parameter requests", g.id);
                }
                if (jobs_[g.job].kbest && !g.kb_checked) {
                    fail("K-best group left without bld_done", g.id);
                }
                if (g.done_cycle == 0) {
                    fail("group left without bld_done", g.id);
                }
            }
            in_chol_.erase(it);
        }
        last_progress_ = cycle_;
    }

    if (top_->gh_take) {
        while (!in_gram_.empty() && groups_[in_gram_.front()].killed) {
            groups_[in_gram_.front()].left = true;
            in_gram_.pop_front();
        }
        if (in_gram_.empty() || in_chol_.size() >= 2) {
            fail("hand-over with no group in the Gram, or two groups in hmd_chol", -1);
        } else {
            const bool idle = in_chol_.empty();
            in_chol_.push_back(in_gram_.front());
            in_gram_.pop_front();
            Group& g = groups_[in_chol_.back()];
            g.taken = true;
            g.take_cycle = cycle_;
            estimate(g);
            if (g.beats_total <= 2) {
                short_groups_++;
                if (g.build_estimate > kShortBuild) {
                    fail("build estimate " + std::to_string(g.build_estimate) + " of a group of "
                             + std::to_string(g.beats_total) + " beats above the short build",
                         g.id);
                }
            }
            build_entering_.push_back(g.id);
            model_take_seen_ = true;
            model_take_cycle_ = cycle_;
            if (idle && top_->build_pending_cycles != 0) {
                fail("build_pending_cycles not zero while idle", g.id);
            }
            if (!idle) {
                overlapped_++;
            }
        }
        last_progress_ = cycle_;
    }

    // The estimate is formed over the four cycles after the take
    for (int id : in_chol_) {
        if (cycle_ == groups_[id].take_cycle + 4) {
            groups_[id].pending_estimate = top_->build_pending_cycles;
            if (top_->build_pending_cycles == 0) {
                fail("build_pending_cycles zero with a group in build", id);
            }
        }
    }

    if (top_->prm_req_valid && top_->prm_req_ready) {
        if (in_chol_.empty()) {
            fail("parameter request with no group", -1);
        } else {
            Group& g = groups_[in_chol_.front()];
            const Job& job = jobs_[g.job];
            int layer = top_->prm_req_layer;
            if (job.downlink || job.kbest) {
                fail(std::string("parameter request for a ") + (job.kbest ? "K-best" : "downlink") + " group", g.id);
            } else if (layer != g.prm_next) {
                fail("parameter request out of order", g.id);
            } else if (top_->prm_req_dd != g.expect.dd[layer]) {
                fail("dd[" + std::to_string(layer) + "] is " + std::to_string(top_->prm_req_dd) + ", want "
                         + std::to_string(g.expect.dd[layer]),
                     g.id);
            }
            if (sign_extend(top_->prm_req_f, 5) != g.expect.f || top_->prm_req_reg != job.reg
                || top_->prm_req_llrs != job.llrs
                || top_->prm_req_ctx != job.ctx || bool(top_->prm_req_last) != (layer == g.in.layers - 1)) {
                fail("parameter request fields differ", g.id);
            }
            g.prm_next++;
            if (top_->prm_req_last) {
                g.prm_cycle = cycle_;
                prm_pending_.push_back({g.id, int(top_->prm_req_slot), cycle_ + 5 + rng_() % 40});
            }
        }
        last_progress_ = cycle_;
    }

    // Claims, W writes and completions belong to the head
    if (top_->bld_claim && !in_chol_.empty()) {
        groups_[in_chol_.front()].claim_cycle = cycle_;
    }

    if (top_->bld_write && !in_chol_.empty()) {
        groups_[in_chol_.front()].writes++;
    }

    if (top_->bld_done) {
        if (in_chol_.empty()) {
            fail("bld_done with no group", -1);
        } else {
            Group& g = groups_[in_chol_.front()];
            g.done_cycle = cycle_;
            if (jobs_[g.job].kbest) {
                check_kbest_slot(g, top_->bld_slot);
                g.kb_checked = true;
                prm_pending_.push_back({g.id, int(top_->bld_slot), cycle_ + 1});
            }
        }
    }
}

bool Bench::finished() const {
    for (const Job& job : jobs_) {
        if (job.ctx < 0 || job_alive(job)) {
            return false;
        }
    }
    return kill_ == 0 && app_state_ == 0;
}

// One cycle of the drivers and the checks
void Bench::step() {
    drive_kill();
    drive_ce();
    drive_prm();
    drive_apply();
    top_->clk = 0;
    top_->eval();
    drive_kill_at_take();
    observe();
    tick();
}

// One-cycle resets at a drawn point after a group of each kind is taken,
// each followed by a group of the same kind that must come out exact
int Bench::run_short_resets() {
    const uint64_t all = kNumAnt == 64 ? ~uint64_t(0) : ((uint64_t(1) << kNumAnt) - 1);
    struct Kind {
        const char* name;
        bool downlink;
        bool jacobi;
        bool kbest;
    };
    const Kind kinds[] = {{"uplink", false, false, false},
                          {"downlink", true, false, false},
                          {"jacobi", false, true, false},
                          {"kbest", false, false, true}};
    constexpr int kRounds = 4;
    std::printf("chol: %d antennas, %d layers, one-cycle resets in the weight build\n", kNumAnt, kNumLayers);
    reset();

    int checked = 0;
    int both_full = 0;
    for (const Kind& kind : kinds) {
        for (int round = 0; round < kRounds; round++) {
            // Two groups to cut, one in the build and one behind it, then
            // the group that checks the block after the reset
            const int layers = kind.kbest ? std::min(kNumLayers, hmd::kKbestMaxLayers) : kNumLayers;
            const int cut = add_job(std::string(kind.name) + "-cut", layers, all, 20000, 2,
                                    {gaussian(layers, 2048.0), gaussian(layers, 2048.0)}, kind.downlink, kind.jacobi,
                                    kind.kbest);
            const int next = add_job(std::string(kind.name) + "-after-reset", layers, all, 20000, 1,
                                     {gaussian(layers, 2048.0)}, kind.downlink, kind.jacobi, kind.kbest);
            jobs_[cut].outsel = jobs_[cut].outsel && !kind.kbest;
            jobs_[next].outsel = jobs_[next].outsel && !kind.kbest;
            const int victim = jobs_[cut].groups.front();
            const int second = jobs_[cut].groups.back();
            uint64_t hold = rng_() % 320;

            // The first round of an exact kind resets with both stores full
            const bool both = round == 0 && !kind.jacobi;
            last_progress_ = cycle_;
            while (both ? !(groups_[second].taken && (in_chol_.size() < 2 || cycle_ >= groups_[second].take_cycle + hold % 4))
                        : !(groups_[victim].taken && cycle_ >= groups_[victim].take_cycle + hold)) {
                step();
                if (cycle_ - last_progress_ > kWatchdog) {
                    fail("no progress before the reset, watchdog expired", victim);
                    return errors_;
                }
            }
            if (both) {
                hold = cycle_ - groups_[victim].take_cycle;
            }
            const bool full = in_chol_.size() == 2;
            both_full += full;
            pulse_reset();
            forget_all_but(next);

            last_progress_ = cycle_;
            while (!finished()) {
                step();
                if (cycle_ - last_progress_ > kWatchdog) {
                    fail("no progress after the reset, watchdog expired", jobs_[next].groups.front());
                    return errors_;
                }
            }
            const bool applied = groups_[jobs_[next].groups.front()].applied;
            if (!applied) {
                fail("the group after the reset was not applied", jobs_[next].groups.front());
            }
            checked += applied;
            std::printf("  %s: reset %llu cycles after the take, %s, the next group %s\n", kind.name,
                        (unsigned long long)hold, full ? "both stores full" : "one group in the build",
                        applied ? "checked" : "missing");
        }
    }
    if (both_full == 0) {
        fail("no reset came with both stores full", -1);
    }
    report_build_checks();
    std::printf("chol: %d groups checked after one-cycle resets, %d resets with both stores full, %llu cycles, "
                "%d errors\n",
                checked, both_full, (unsigned long long)cycle_, errors_);
    return errors_;
}

int Bench::run() {
    build_cases();
    std::printf("chol: %d antennas, %d layers, %zu jobs, %zu groups\n", kNumAnt, kNumLayers, jobs_.size(),
                groups_.size());
    reset();

    last_progress_ = cycle_;
    while (!finished()) {
        step();
        if (cycle_ - last_progress_ > kWatchdog) {
            fail("no progress, watchdog expired", -1);
            std::printf("  state: next group %zu, in chol %d, apply state %d, kill %x\n", next_group_, head(),
                        app_state_, kill_);
            std::printf("  ports: s_ce_ready %d, app_valid %d, chol busy %x, gram busy %x, prm valid %d\n",
                        int(top_->s_ce_ready), int(top_->app_valid), int(top_->chol_busy_ctx),
                        int(top_->gram_busy_ctx), int(top_->prm_req_valid));
            break;
        }
        if (Verilated::gotFinish()) {
            fail("simulation stopped", -1);
            break;
        }
    }
    report();
    return errors_;
}

// Build time, from the last estimate beat into hmd_gram to bld_done and to
// the last parameter request
void Bench::report() {
    int worst = 0;
    int worst_dl = 0;
    int worst_jac = 0;
    int worst_jac_take = 0;
    int worst_kb = 0;
    for (const Job& job : jobs_) {
        if (!job.timed) {
            continue;
        }
        for (int id : job.groups) {
            const Group& g = groups_[id];
            if (g.killed || g.done_cycle == 0) {
                continue;
            }
            if (job.kbest) {
                // The W slot is ready at bld_done, with no parameter step
                const int build = int(g.done_cycle - g.last_beat_cycle);
                const int from_take = int(g.done_cycle - g.take_cycle);
                std::printf("  kbest build time job %d (%s, %d layers, %d antennas): %d cycles from the last "
                            "estimate beat to W ready, %d from the hand-over, pending estimate %d\n",
                            job.id, job.kind.c_str(), job.layers, __builtin_popcountll(job.mask), build, from_take,
                            g.pending_estimate);
                if (job.layers == std::min(kNumLayers, hmd::kKbestMaxLayers)) {
                    worst_kb = std::max(worst_kb, build);
                }
                if (g.pending_estimate < from_take - 4) {
                    fail("K-best pending estimate below the build time", g.id);
                }
                continue;
            }
            int to_done = int(g.done_cycle - g.last_beat_cycle);
            int to_prm = job.downlink ? 0 : int(g.prm_cycle - g.last_beat_cycle);
            int blocks = 0;
            for (int b = 0; b < kNumBlocks; b++) {
                blocks += ((job.mask >> (16 * b)) & 0xFFFF) != 0;
            }
            int demap = (job.layers + 3) / 4;
            int element = job.downlink ? blocks
                                       : std::max(demap, job.jacobi ? blocks + 1 + job.iter : blocks);
            int apply = 14 * (12 << job.gsize) * element;
            std::printf("  build time job %d (%s, %d layers): %d cycles to bld_done, %d to the last parameter "
                        "request, pending estimate %d for %d\n",
                        job.id, job.kind.c_str(), job.layers, to_done, to_prm, g.pending_estimate,
                        int(g.ready_cycle - g.take_cycle - 4) +
                            std::max(apply, int(g.ready_cycle - g.take_cycle - 4)));
            if (job.jacobi) {
                // The slot is ready once both the W writes and the parameter
                // requests are done
                int from_beat = std::max(to_done, to_prm);
                int from_take = from_beat - int(g.take_cycle - g.last_beat_cycle);
                std::printf("  jacobi job %d: %d cycles from the last estimate beat, %d from the hand-over, to the "
                            "end of the build; slot offered %d cycles after the last beat\n",
                            job.id, from_beat, from_take, int(g.ready_cycle - g.last_beat_cycle));
                if (job.layers == 16 && kNumAnt == 64) {
                    worst_jac = std::max(worst_jac, from_beat);
                    worst_jac_take = std::max(worst_jac_take, from_take);
                }
                continue;
            }
            if (job.layers == 16 && kNumAnt == 64) {
                int& figure = job.downlink ? worst_dl : worst;
                figure = std::max(figure, std::max(to_done, to_prm));
            }
        }
    }
    if (kNumAnt == 64 && kNumLayers == 16) {
        std::printf("  weight build at 64x16: %d cycles uplink, %d cycles downlink, budget %d\n", worst, worst_dl,
                    kBuildBudget);
        std::printf("  jacobi build at 64x16: %d cycles from the last estimate beat, %d from the hand-over\n",
                    worst_jac, worst_jac_take);
        if (worst == 0 || worst_dl == 0 || worst_jac == 0) {
            fail("no 64x16 build was timed in each direction and mode", -1);
        } else if (worst >= kBuildBudget || worst_dl >= kBuildBudget) {
            fail("weight build over budget", -1);
        }
    }

    std::printf("  kbest build at %dx%d: %d cycles for %d layers, budget %d\n", kNumAnt, kNumLayers, worst_kb,
                std::min(kNumLayers, hmd::kKbestMaxLayers), kBuildBudget);
    if (worst_kb == 0) {
        fail("no K-best build was timed", -1);
    } else if (worst_kb >= kBuildBudget) {
        fail("K-best build over budget", -1);
    }
    std::printf("  kbest slots checked at bld_done: %d, record rows checked: %d\n", kb_slots_checked_,
                kb_rows_checked_);
    std::printf("  downlink slots checked as written: %d\n", dl_slots_checked_);
    if (dl_slots_checked_ == 0) {
        fail("no downlink slot was checked as written", -1);
    }

    // The claim waits while apply holds both slots. Full-size groups that
    // claimed late show that the factorization went on without a slot.
    int claim_min = 1 << 30;
    int claim_max = 0;
    for (const Group& g : groups_) {
        if (g.claim_cycle != 0 && g.in.layers == kNumLayers) {
            int wait = int(g.claim_cycle - g.take_cycle);
            claim_min = std::min(claim_min, wait);
            claim_max = std::max(claim_max, wait);
        }
    }
    std::printf("  claim after take at full layers: %d to %d cycles\n", claim_min, claim_max);
    if (claim_max < claim_min + 100) {
        fail("no claim waited for a free W slot", -1);
    }

    // The next group's factorization must have run beside an older group
    std::printf("  groups taken while an older group was in the build: %d\n", overlapped_);
    if (overlapped_ == 0) {
        fail("no group was taken beside an older group", -1);
    }

    // A lone group that no take met is built as usual, but one of them must
    // meet a take
    int at_take = 0;
    for (const Job& job : jobs_) {
        at_take += job.kill_at_take;
    }
    std::printf("  kills in the cycle of a take: %d of %d\n", kills_at_take_, at_take);
    if (kills_at_take_ == 0) {
        fail("no kill met the cycle of a take", -1);
    }

    int checked = 0;
    int dropped = 0;
    for (const Group& g : groups_) {
        checked += g.applied;
        dropped += g.killed;
    }
    report_build_checks();
    std::printf("chol: %d groups checked, %d dropped by kills, %llu cycles, %d errors\n", checked, dropped,
                (unsigned long long)cycle_, errors_);
}

}  // namespace

int main(int argc, char** argv) {
    Verilated::commandArgs(argc, argv);
    uint32_t seed = 1;
    bool short_resets = false;
    for (int i = 1; i < argc; i++) {
        std::string arg = argv[i];
        if (arg.rfind("+seed=", 0) == 0) {
            seed = uint32_t(std::strtoul(arg.c_str() + 6, nullptr, 10));
        }
        if (arg == "+short_resets") {
            short_resets = true;
        }
    }
    Bench bench(seed);
    int errors = short_resets ? bench.run_short_resets() : bench.run();
    std::printf("%s\n", errors ? "chol: FAIL" : "chol: all checks passed");
    return errors ? 1 : 0;
}
