// K-best search testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <deque>
#include <vector>

#include "../prim_common/prim_tb.h"
#include "hmd_arith.h"

#ifdef TB_LIST
#include "Vtb_kbest_list_top.h"
using Top = Vtb_kbest_list_top;
#else
#include "Vhmd_kbest.h"
using Top = Vhmd_kbest;
#endif

namespace {

constexpr int kNumLayers = TB_NUM_LAYERS;
constexpr int kRows = kNumLayers < 8 ? kNumLayers : 8;
constexpr int kMaxLayers = kRows;
constexpr int kGroups = TB_GROUPS;
constexpr int kAnts = 16;
constexpr int kSearchMax = TB_SEARCH_BUDGET;
constexpr int kInterval = 4;

// Record fields
constexpr int kRecCtxLsb = 0;
constexpr int kRecTagLsb = 2;
constexpr int kRecGroupLsb = 10;
constexpr int kRecLayersLsb = 24;
constexpr int kRecModLsb = 33;
constexpr int kRecNsBit = 66;
constexpr int kRecKbestBit = 87;
constexpr int kRecS2Lsb = 88;
constexpr int kRecMrLsb = 120;
constexpr int kRecKrLsb = 144;
constexpr int kRecLlrsLsb = 149;
constexpr int kRowWidth = 355;

// Final list on the level bus
constexpr int kSurvivorWidth = 120;
constexpr int kLevelLsb = 40;
constexpr int kLevelWidth = 10;
constexpr int kCandidates = 10;

const int kSpacing[4] = {2896, 1295, 632, 314};

template <typename Words>
void put_bits(Words& words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    const uint32_t mask = uint32_t{1} << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

template <typename Words>
uint64_t get_bits(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    value |= static_cast<uint64_t>((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

template <typename Port>
void clear(Port& port) {
  for (size_t word = 0; word < Port::Words; ++word) port[word] = 0;
}

int64_t clip16(double x) {
  const long value = std::lround(x);
  return std::min<long>(32767, std::max<long>(-32768, value));
}

enum Kind { kNormal, kZeroNoise, kLargeNoise, kNearSingular, kSaturating, kKinds };
const char* const kKindNames[kKinds] = {"normal", "zero sigma2", "large sigma2", "near-singular", "saturating"};

struct Element {
  std::vector<hmd::Cx> yt;
  std::vector<hmd::KbestPath> final_list;
  std::array<uint32_t, 16> data{};
  int bytes = 0;
  int saturated = 0;
  int symbol = 0;
  bool group_last = false;
  bool job_last = false;
};

struct Group {
  int id = 0;
  int slot = 0;
  int layers = 0;
  Kind kind = kNormal;
  bool mixed = false;
  bool counter_tie = false;
  std::vector<int> mod;
  std::array<uint32_t, 6> rec{};
  std::vector<std::vector<uint32_t>> rows;
  std::vector<Element> elements;
  uint64_t ready_at = 0;
  int ctx = 0;
  int tag = 0;
  int group = 0;
  bool ns = false;
};

struct Expected {
  int group_id = 0;
  int index = 0;
  int entry = 0;
  uint64_t issued = 0;
  const Element* element = nullptr;
  const Group* group = nullptr;
};

struct Stats {
  std::array<int, 9> layers{};
  std::array<int, kKinds> kinds{};
  int mixed = 0;
  int near_singular_flag = 0;
  uint64_t counter_bits = 0;
  uint64_t list_bits = 0;
  uint64_t saturated = 0;
  int tie_elements = 0;
  int counter_tie_groups = 0;
  int counter_tie_elements = 0;
  int counter_tie_hits = 0;
  int slice_tie_elements = 0;
  int slice_tie_hits = 0;
  int withdrawn = 0;
  int killed = 0;
  int overlapped_takes = 0;
  int waited_for_drain = 0;
  uint64_t elements = 0;
  uint64_t beats = 0;
  uint64_t sustained = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int spacing_min = 1 << 30;
  int load_min = 1 << 30;
  int load_max = 0;
};

// Label bit ci of a level on an axis of m bits, as the Gray labeling of
// LLR packing gives it
int label_bit(int m, int level, int ci) {
  const int index = (level + (1 << m) - 1) / 2;
  const int gray = index ^ (index >> 1);
  return ((gray >> (m - 1 - ci)) & 1) ^ 1;
}

// Find the nearest level below and above b whose bit ci is not x, or 0
std::array<int, 2> counter_ends(int m, int64_t b, int ci, int x) {
  std::array<int, 2> ends{0, 0};
  for (int level = -((1 << m) - 1); level <= (1 << m) - 1; level += 2) {
    if (label_bit(m, level, ci) == x) continue;
    const int64_t point = int64_t{level} * 1024;
    if (point < b) ends[0] = level;
    if (point > b && ends[1] == 0) ends[1] = level;
  }
  return ends;
}

// List the positive estimates at which the counter level search of the top
// level meets a tie: both neighbours of b share bit ci, so every candidate
// has it, and the nearest levels without it lie equally far on both sides
std::vector<int64_t> counter_tie_points(int mod) {
  const int m = mod + 1;
  std::vector<int64_t> points;
  for (int64_t b = 2048; b < (int64_t{1} << m) * 1024; b += 2048) {
    const int below = static_cast<int>(b / 1024) - 1;
    for (int ci = 0; ci < m; ++ci) {
      const int x = label_bit(m, below, ci);
      if (label_bit(m, below + 2, ci) != x) continue;
      const std::array<int, 2> ends = counter_ends(m, b, ci, x);
      if (ends[0] != 0 && ends[1] != 0 && b - ends[0] * 1024 == ends[1] * 1024 - b) {
        points.push_back(b);
        break;
      }
    }
  }
  return points;
}

// Estimate of the top level from its apply output, F=10
int64_t top_estimate(const hmd::KbestLevelConst& top, int64_t y) {
  const int64_t limit = int64_t{1} << 16;
  const int64_t b = hmd::rnd(hmd::Wide(hmd::sat(hmd::Wide(y) * 16, 24)) * top.gi, top.k);
  return std::min(limit, std::max(-limit, b));
}

// List the positive multiples of 2^11 between two levels, where the slice
// meets its tie
std::vector<int64_t> slice_tie_points(int mod) {
  std::vector<int64_t> points;
  for (int64_t b = 2048; b < (int64_t{1} << (mod + 1)) * 1024; b += 2048) points.push_back(b);
  return points;
}

enum Aim { kAimAny, kAimCounter, kAimSlice };

// Move the top level's estimate onto a multiple of 2^10, where the slice
// and the counter level meet their ties, by choosing that position's apply
// output. An aimed call puts most axes on the counter level or slice ties
// above.
std::vector<hmd::Cx> tie_outputs(PrimBench& bench, const hmd::KbestConst& c, std::vector<hmd::Cx> yt,
                                 Aim aim = kAimAny) {
  const hmd::KbestLevelConst& top = c.level[0];
  const int levels = 2 << top.mod;
  const std::vector<int64_t> points = aim == kAimSlice ? slice_tie_points(top.mod) : counter_tie_points(top.mod);
  for (int axis = 0; axis < 2; ++axis) {
    int64_t target = 1024 * static_cast<int64_t>(bench.uniform(0, 2 * levels)) - 1024 * levels;
    if (aim != kAimAny && !points.empty() && bench.chance(0.8)) target = points[bench.uniform(0, points.size() - 1)];
    int64_t chosen = 0;
    int64_t error = -1;
    for (int64_t y = -32768; y < 32768; ++y) {
      const int64_t b = top_estimate(top, y);
      const int64_t distance = b > target ? b - target : target - b;
      if (error < 0 || distance < error) {
        chosen = y;
        error = distance;
      }
    }
    (axis == 0 ? yt[c.layers - 1].re : yt[c.layers - 1].im) = chosen;
  }
  return yt;
}

// Increment of a level pair against the estimate, as the search forms it
int64_t increment(const hmd::KbestLevelConst& lc, const std::array<int64_t, 2>& b, int ni, int nq) {
  const int64_t ei = b[0] - int64_t{ni} * 1024;
  const int64_t eq = b[1] - int64_t{nq} * 1024;
  const int64_t q8 = hmd::rnd(hmd::Wide(ei) * ei + hmd::Wide(eq) * eq, 12);
  return hmd::rnd(hmd::Wide(lc.md) * q8, 40 - lc.ed) -
         hmd::rnd(hmd::Wide(lc.mv) * (ni * ni + nq * nq), 32 - lc.ev);
}

// LLR of a bit from the best metric and the counter metric
int list_llr(const hmd::KbestConst& c, int64_t best, int64_t counter, int x) {
  const int64_t d = x == 0 ? counter - best : best - counter;
  const int64_t value = hmd::rnd(hmd::Wide(d) * c.cm, c.cs);
  return static_cast<int>(std::min<int64_t>(127, std::max<int64_t>(-127, value)));
}

// Count the top level bits that take the counter hypothesis on a tie at a
// positive estimate, where the two counter levels give different LLRs, and
// check that the model chose the one of smaller magnitude. A tie between the
// two levels next to b is a slice tie, and one further out a run end tie.
struct TieHits {
  int slice = 0;
  int run_end = 0;
};

TieHits counter_tie_hits(PrimBench& bench, const hmd::KbestConst& c, const std::vector<hmd::KbestPath>& list,
                         int best_index, const hmd::KbestReOut& out, const std::vector<int>& mod) {
  TieHits hits;
  const hmd::KbestLevelConst& top = c.level[0];
  if (top.mv == 0) return hits;
  const int m = top.mod + 1;
  const hmd::KbestPath& best = list[best_index];
  const hmd::Cx& y = out.yt[c.layers - 1];
  const std::array<int64_t, 2> b = {top_estimate(top, y.re), top_estimate(top, y.im)};
  int first = 0;
  for (int l = 0; l < top.layer; ++l) first += hmd::bits_per_symbol(mod[l]);

  for (int i = 0; i < 2 * m; ++i) {
    const int axis = i % 2;
    const int ci = i / 2;
    const int n = best.lev[0][axis];
    const int o = best.lev[0][1 - axis];
    const int x = label_bit(m, n, ci);
    if (b[axis] <= 0) continue;
    bool listed = false;
    for (const hmd::KbestPath& cand : list) listed = listed || label_bit(m, cand.lev[0][axis], ci) != x;
    if (listed) continue;
    const std::array<int, 2> ends = counter_ends(m, b[axis], ci, x);
    if (ends[0] == 0 || ends[1] == 0 || b[axis] - ends[0] * 1024 != ends[1] * 1024 - b[axis]) continue;

    // LLR with each end as the counter level
    std::array<int, 2> llr{};
    for (int end = 0; end < 2; ++end) {
      const int moved = ends[end];
      const int64_t now = axis == 0 ? increment(top, b, n, o) : increment(top, b, o, n);
      const int64_t then = axis == 0 ? increment(top, b, moved, o) : increment(top, b, o, moved);
      llr[end] = list_llr(c, best.ped, hmd::sat(hmd::Wide(best.ped) - now + then, 40), x);
    }
    if (llr[0] == llr[1]) continue;
    const int smaller = std::abs(ends[0]) <= std::abs(ends[1]) ? 0 : 1;
    const int model = out.llr[first + i];
    bench.check(model == llr[smaller], "model LLR %d of bit %d on the tie at b %lld, expected %d from level %d",
                model, i, static_cast<long long>(b[axis]), llr[smaller], ends[smaller]);
    (ends[1] - ends[0] == 2 ? hits.slice : hits.run_end)++;
  }
  return hits;
}

#ifdef TB_LIST
// Give every candidate the same top level on one axis, one whose bit ci
// differs from that of both levels next to a slice tie at b, so that the
// slice itself is the counter level. The search never lists such a level,
// because its own levels lie next to their estimate, so only the LLR stage
// on its own can be given this list.
bool slice_tie_list(PrimBench& bench, const hmd::KbestConst& c, const std::vector<hmd::Cx>& yt,
                    std::vector<hmd::KbestPath>& list) {
  const hmd::KbestLevelConst& top = c.level[0];
  const int m = top.mod + 1;
  const int first_axis = static_cast<int>(bench.uniform(0, 1));
  for (int turn = 0; turn < 2; ++turn) {
    const int axis = first_axis ^ turn;
    const int64_t b = top_estimate(top, axis == 0 ? yt[c.layers - 1].re : yt[c.layers - 1].im);
    if (b <= 0 || b % 2048 != 0 || b >= (int64_t{1} << m) * 1024) continue;
    const int below = static_cast<int>(b / 1024) - 1;
    std::vector<int> choices;
    for (int ci = 0; ci < m; ++ci) {
      const int shared = label_bit(m, below, ci);
      if (label_bit(m, below + 2, ci) != shared) continue;
      for (int level = -((1 << m) - 1); level <= (1 << m) - 1; level += 2) {
        if (label_bit(m, level, ci) != shared) choices.push_back(level);
      }
    }
    if (choices.empty()) continue;
    const int level = choices[bench.uniform(0, choices.size() - 1)];
    for (hmd::KbestPath& cand : list) cand.lev[0][axis] = level;
    return true;
  }
  return false;
}
#endif

// Random group through the model
Group make_group(PrimBench& bench, int id, Stats& stats) {
  std::mt19937_64 rng(bench.uniform(0, ~uint64_t{0}));
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  Group g;
  g.id = id;
  g.layers = static_cast<int>(bench.uniform(1, kMaxLayers));
  g.kind = static_cast<Kind>(bench.uniform(0, kKinds - 1));
  g.mixed = bench.chance(0.5);
  int common = static_cast<int>(bench.uniform(0, 3));

  // Aim some groups of 64- or 256-QAM at the counter level ties
  g.counter_tie = bench.chance(0.15);
  if (g.counter_tie) {
    g.kind = kNormal;
    g.mixed = false;
    common = static_cast<int>(bench.uniform(2, 3));
  }
  g.mod.assign(16, 0);
  for (int l = 0; l < g.layers; ++l) g.mod[l] = g.mixed ? static_cast<int>(bench.uniform(0, 3)) : common;

  // Channel with a gain per layer
  const double scale = 400.0 + static_cast<double>(bench.uniform(0, 2600));
  hmd::GroupIn in{g.layers, (1ull << kAnts) - 1, 0, kAnts, {}};
  if (bench.chance(0.2)) in.mask &= ~(1ull << bench.uniform(0, kAnts - 1));
  in.h.assign(kAnts, std::vector<hmd::Cx>(g.layers, hmd::Cx{0, 0}));
  std::vector<double> gains(g.layers);
  for (double& gain : gains) gain = 0.2 + 1.2 * std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  for (int k = 0; k < kAnts; ++k) {
    for (int l = 0; l < g.layers; ++l) {
      in.h[k][l] = hmd::Cx{clip16(scale * gains[l] * normal(rng)), clip16(scale * gains[l] * normal(rng))};
    }
  }
  if (g.kind == kNearSingular && g.layers > 1) {
    const int from = static_cast<int>(bench.uniform(0, g.layers - 1));
    int to = static_cast<int>(bench.uniform(0, g.layers - 2));
    if (to >= from) ++to;
    for (int k = 0; k < kAnts; ++k) in.h[k][to] = in.h[k][from];
  }

  // Noise and LLR scale
  double noise_std = scale * (0.02 + 0.3 * std::uniform_real_distribution<double>(0.0, 1.0)(rng));
  uint32_t llrs = static_cast<uint32_t>(bench.uniform(16, 2048));
  switch (g.kind) {
    case kZeroNoise:
      in.reg = 0;
      break;
    case kLargeNoise:
      in.reg = static_cast<uint32_t>(bench.uniform(1u << 28, 0xFFFFFFFFu));
      noise_std = scale * 1.5;
      break;
    case kSaturating:
      in.reg = static_cast<uint32_t>(bench.uniform(0, 64));
      llrs = static_cast<uint32_t>(bench.uniform(0x8000, 0xFFFF));
      noise_std = scale * 0.01;
      break;
    default:
      in.reg = static_cast<uint32_t>(std::min(4.0e9, noise_std * noise_std));
      break;
  }
  if (g.counter_tie) {
    in.reg = std::max<uint32_t>(in.reg, 1u << 12);
    llrs = static_cast<uint32_t>(bench.uniform(16, 256));
  }

  const hmd::KbestOut k = hmd::kbest_build(in, g.mod, llrs);
  const hmd::KbestConst c = hmd::kbest_constants(k);
  g.rows = hmd::kbest_record_rows(k);
  g.ns = k.w.near_singular;
  stats.near_singular_flag += g.ns;

  g.ctx = static_cast<int>(bench.uniform(0, 3));
  g.tag = static_cast<int>(bench.uniform(0, 255));
  g.group = id & 0x3FF;
  put_bits(g.rec, kRecCtxLsb, 2, g.ctx);
  put_bits(g.rec, kRecTagLsb, 8, g.tag);
  put_bits(g.rec, kRecGroupLsb, 10, g.group);
  put_bits(g.rec, kRecLayersLsb, 5, g.layers);
  for (int l = 0; l < 16; ++l) put_bits(g.rec, kRecModLsb + 2 * l, 2, g.mod[l]);
  put_bits(g.rec, kRecNsBit, 1, g.ns);
  put_bits(g.rec, kRecKbestBit, 1, 1);
  put_bits(g.rec, kRecS2Lsb, 32, k.s2);
  put_bits(g.rec, kRecMrLsb, 24, k.noise.mr);
  put_bits(g.rec, kRecKrLsb, 5, static_cast<uint64_t>(k.noise.k));
  put_bits(g.rec, kRecLlrsLsb, 16, llrs);

  // Elements
  const int count = static_cast<int>(bench.uniform(1, 14));
  const bool job_end = bench.chance(0.3);
  for (int e = 0; e < count; ++e) {
    Element element;
    std::vector<std::array<int, 2>> levels(g.layers);
    for (int l = 0; l < g.layers; ++l) {
      const int n = 2 << g.mod[l];
      levels[l] = {2 * static_cast<int>(bench.uniform(0, n - 1)) - (n - 1),
                   2 * static_cast<int>(bench.uniform(0, n - 1)) - (n - 1)};
    }
    std::vector<hmd::Cx> y(kAnts);
    for (int a = 0; a < kAnts; ++a) {
      std::complex<double> acc = 0.0;
      for (int l = 0; l < g.layers; ++l) {
        const std::complex<double> s(levels[l][0] * kSpacing[g.mod[l]] / 4096.0,
                                     levels[l][1] * kSpacing[g.mod[l]] / 4096.0);
        acc += std::complex<double>(static_cast<double>(in.h[a][l].re), static_cast<double>(in.h[a][l].im)) * s;
      }
      acc += std::complex<double>(noise_std * normal(rng), noise_std * normal(rng));
      y[a] = hmd::Cx{clip16(acc.real()), clip16(acc.imag())};
    }
    hmd::KbestTrace trace;
    hmd::KbestReOut out;
    bool slice_tie = false;
#ifdef TB_LIST
    slice_tie = g.counter_tie && bench.chance(0.5);
#endif
    if (slice_tie) {
      out = hmd::kbest_search(c, tie_outputs(bench, c, hmd::kbest_apply_re(k, c, y).yt, kAimSlice), &trace);
#ifdef TB_LIST
      if (slice_tie_list(bench, c, out.yt, trace.final_list)) {
        out = hmd::kbest_list_llrs(c, out.yt, trace.final_list);
        stats.slice_tie_elements++;
      }
#endif
    } else if (g.counter_tie) {
      out = hmd::kbest_search(c, tie_outputs(bench, c, hmd::kbest_apply_re(k, c, y).yt, kAimCounter), &trace);
      stats.counter_tie_elements++;
    } else if (bench.chance(0.25)) {
      out = hmd::kbest_search(c, tie_outputs(bench, c, hmd::kbest_apply_re(k, c, y).yt), &trace);
      stats.tie_elements++;
    } else {
      out = hmd::kbest_apply_re(k, c, y, &trace);
    }
    element.yt = out.yt;
    element.final_list = trace.final_list;
    element.bytes = static_cast<int>(out.llr.size());
    element.saturated = out.saturated;
    for (size_t n = 0; n < out.llr.size(); ++n) put_bits(element.data, 8 * static_cast<int>(n), 8, out.llr[n] & 0xFF);
    element.symbol = e % 14;
    element.group_last = e == count - 1;
    element.job_last = job_end && element.group_last;
    stats.saturated += out.saturated;

    // Count the bits that the list covers and those that need the counter hypothesis
    const hmd::KbestPath& best = trace.final_list[trace.best];
    for (int v = 0; v < g.layers; ++v) {
      const int m = c.level[v].mod + 1;
      for (int i = 0; i < 2 * m; ++i) {
        const int axis = i % 2;
        const int ci = i / 2;
        const int x = label_bit(m, best.lev[v][axis], ci);
        bool found = false;
        for (const hmd::KbestPath& cand : trace.final_list) found = found || label_bit(m, cand.lev[v][axis], ci) != x;
        (found ? stats.list_bits : stats.counter_bits)++;
      }
    }
    const TieHits hits = counter_tie_hits(bench, c, trace.final_list, trace.best, out, g.mod);
    stats.counter_tie_hits += hits.run_end;
    stats.slice_tie_hits += hits.slice;
    g.elements.push_back(element);
  }
  stats.layers[g.layers]++;
  stats.kinds[g.kind]++;
  stats.mixed += g.mixed;
  stats.counter_tie_groups += g.counter_tie;
  return g;
}

// Slot buffer and apply, as hmd_wbuf and hmd_apply drive the unit
class Driver {
 public:
  Driver(PrimBench& bench, Top& top, Stats& stats) : bench_(bench), top_(top), stats_(stats) {}

  bool done() const { return next_id_ >= kGroups && pending_.empty() && !active_ && expected_.empty(); }

  void cycle() {
    const uint64_t now = bench_.cycle();
    build(now);
    drive_offer(now);
    const bool issue = issue_element(now);
    top_.eval();

    // Take the offered slot when apply is free, the entry has drained and
    // the registered ready names the slot
    bool take = false;
    if (top_.rec_ready) {
      const int named = top_.rec_ready_slot;
      bench_.check(in_search_[named] == 0, "rec_ready names entry %d, which holds %d elements", named,
                   in_search_[named]);
    }
    if (offer_valid_ && !active_ && !issue) {
      Group& g = pending_.front();
      const bool drained = in_search_[g.slot] == 0;
      const bool ready = top_.rec_ready && top_.rec_ready_slot == g.slot;
      if (ready && drained && bench_.chance(0.8)) {
        take = true;
      } else if (!drained && in_search_[1 - g.slot] > 0) {
        waiting_drain_ = true;
      }
    }
    top_.rec_take = take;
    top_.eval();
    measure_load(now);
    if (take) start_group(now);

    bench_.tick(top_);
    receive();
  }

 private:
  // Build groups into free slots, in order
  void build(uint64_t now) {
    for (int s = 0; s < 2; ++s) {
      if (slot_busy_[s] || next_id_ >= kGroups) continue;
      Group g = make_group(bench_, next_id_++, stats_);
      g.slot = s;
      g.ready_at = now + bench_.uniform(0, 40);
      slot_busy_[s] = true;
      pending_.push_back(std::move(g));
    }
  }

  // Offer the oldest group once its slot is ready, and withdraw it now and then
  void drive_offer(uint64_t now) {
    offer_valid_ = false;
    top_.rec_offer_valid = 0;
    if (pending_.empty()) return;
    Group& g = pending_.front();
    if (g.ready_at > now) return;
    if (hidden_until_ > now) return;
    if (!active_ && bench_.chance(0.01)) {
      if (bench_.chance(0.5)) {
        hidden_until_ = now + bench_.uniform(1, 30);
        stats_.withdrawn++;
      } else {
        slot_busy_[g.slot] = false;
        pending_.pop_front();
        stats_.killed++;
      }
      return;
    }
    offer_valid_ = true;
    top_.rec_offer_valid = 1;
    top_.rec_offer_slot = g.slot;
    for (size_t word = 0; word < g.rec.size(); ++word) top_.rec_offer_rec[word] = g.rec[word];
    clear(top_.rec_offer_rows);
    for (int row = 0; row < g.layers; ++row) {
      for (int bit = 0; bit < kRowWidth; bit += 32) {
        const int width = std::min(32, kRowWidth - bit);
        put_bits(top_.rec_offer_rows, row * kRowWidth + bit, width, g.rows[row][bit / 32] & ((width == 32) ? ~0u : ((1u << width) - 1)));
      }
    }

    // Rows past L hold whatever the slot had before
    for (int row = g.layers; row < kRows; ++row) {
      for (int bit = 0; bit < kRowWidth; bit += 32) {
        put_bits(top_.rec_offer_rows, row * kRowWidth + bit, std::min(32, kRowWidth - bit), bench_.uniform(0, ~0u));
      }
    }
  }

  // Time the load from the cycle the offer appears to the first rec_ready
  void measure_load(uint64_t now) {
    const int id = offer_valid_ ? pending_.front().id : -1;
    if (id != offer_id_) {
      offer_id_ = id;
      offer_start_ = now;
      offer_timed_ = false;
    }
    if (offer_valid_ && top_.rec_ready && top_.rec_ready_slot == pending_.front().slot && !offer_timed_) {
      offer_timed_ = true;
      const int cycles = static_cast<int>(now - offer_start_);
      stats_.load_min = std::min(stats_.load_min, cycles);
      stats_.load_max = std::max(stats_.load_max, cycles);
    }
  }

  void start_group(uint64_t now) {
    current_ = std::move(pending_.front());
    pending_.pop_front();
    active_ = true;
    next_element_ = 0;
    next_issue_ = std::max(now + 1 + bench_.uniform(0, 3), last_issue_ + kInterval);
    if (in_search_[1 - current_.slot] > 0) stats_.overlapped_takes++;
    if (waiting_drain_) stats_.waited_for_drain++;
    waiting_drain_ = false;
    groups_.push_back(current_);
  }

  bool issue_element(uint64_t now) {
    drive_element(false, nullptr, 0);
    if (!active_ || now < next_issue_) return false;
    const Group& g = groups_.back();
    const Element& element = g.elements[next_element_];
    drive_element(true, &element, g.slot);
    if (now - last_issue_ == kInterval) stats_.sustained++;
    last_issue_ = now;
    expected_.push_back(Expected{g.id, next_element_, g.slot, now, &element, &g});
    in_search_[g.slot]++;
    stats_.elements++;
    ++next_element_;
    next_issue_ = now + (bench_.chance(0.85) ? kInterval : bench_.uniform(kInterval + 1, 12));
    if (next_element_ == static_cast<int>(g.elements.size())) {
      active_ = false;
      slot_busy_[g.slot] = false;
    }
    return true;
  }

#ifdef TB_LIST
  void drive_element(bool valid, const Element* element, int entry) {
    top_.s_valid = valid;
    if (!valid) return;
    const int layers = static_cast<int>(element->yt.size());
    top_.s_entry = entry;
    top_.s_tag = (element->job_last << 5) | (element->group_last << 4) | element->symbol;
    top_.s_count = static_cast<uint8_t>(element->final_list.size());
    for (size_t word = 0; word < std::remove_reference<decltype(top_.s_list)>::type::Words; ++word) top_.s_list[word] = bench_.uniform(0, ~0u);
    for (size_t s = 0; s < element->final_list.size(); ++s) {
      const hmd::KbestPath& path = element->final_list[s];
      put_bits(top_.s_list, kSurvivorWidth * static_cast<int>(s), 40, static_cast<uint64_t>(path.ped));
      for (int v = 0; v < layers; ++v) {
        const int lsb = kSurvivorWidth * static_cast<int>(s) + kLevelLsb + kLevelWidth * v;
        put_bits(top_.s_list, lsb, 5, static_cast<uint64_t>(path.lev[v][0]) & 31);
        put_bits(top_.s_list, lsb + 5, 5, static_cast<uint64_t>(path.lev[v][1]) & 31);
      }
    }
    clear(top_.s_y);
    for (int u = 0; u < layers; ++u) {
      const hmd::Cx& y = element->yt[layers - 1 - u];
      put_bits(top_.s_y, 32 * u, 16, static_cast<uint64_t>(y.re) & 0xFFFF);
      put_bits(top_.s_y, 32 * u + 16, 16, static_cast<uint64_t>(y.im) & 0xFFFF);
    }
  }
#else
  void drive_element(bool valid, const Element* element, int entry) {
    top_.s_elem_valid = valid;
    if (!valid) return;
    top_.s_elem_entry = entry;
    top_.s_elem_symbol = element->symbol;
    top_.s_elem_group_last = element->group_last;
    top_.s_elem_job_last = element->job_last;
    for (size_t word = 0; word < std::remove_reference<decltype(top_.s_elem_data)>::type::Words; ++word) {
      top_.s_elem_data[word] = bench_.uniform(0, ~0u);
    }
    for (size_t l = 0; l < element->yt.size(); ++l) {
      put_bits(top_.s_elem_data, 32 * static_cast<int>(l), 16, static_cast<uint64_t>(element->yt[l].re) & 0xFFFF);
      put_bits(top_.s_elem_data, 32 * static_cast<int>(l) + 16, 16, static_cast<uint64_t>(element->yt[l].im) & 0xFFFF);
    }
  }
#endif

  // Compare every beat with the model
  void receive() {
#ifdef TB_LIST
    const bool valid = top_.m_valid;
#else
    const bool valid = top_.m_beat_valid;
#endif
    if (!valid) return;
    const uint64_t now = bench_.cycle();
    bench_.check(!expected_.empty(), "beat with no element in the search");
    if (expected_.empty()) return;
    const Expected expected = expected_.front();
    expected_.pop_front();
    const Element& element = *expected.element;
    const int latency = static_cast<int>(now - expected.issued);
    stats_.latency_min = std::min(stats_.latency_min, latency);
    stats_.latency_max = std::max(stats_.latency_max, latency);
    bench_.check(latency <= kSearchMax, "group %d element %d latency %d above %d", expected.group_id,
                 expected.index, latency, kSearchMax);
    if (last_beat_ != 0) stats_.spacing_min = std::min(stats_.spacing_min, static_cast<int>(now - last_beat_));
    last_beat_ = now;
    in_search_[expected.entry]--;
    stats_.beats++;

#ifdef TB_LIST
    const auto& data = top_.m_data;
    const int bytes = top_.m_bytes;
    const int sat = top_.m_sat;
    const int entry = top_.m_entry;
    const int side = top_.m_tag;
    const int expected_side = (element.job_last << 5) | (element.group_last << 4) | element.symbol;
    bench_.check(side == expected_side, "group %d element %d side fields %02x, expected %02x", expected.group_id,
                 expected.index, side, expected_side);
#else
    const auto& data = top_.m_beat_data;
    const int bytes = top_.m_beat_bytes;
    const int sat = top_.m_beat_sat;
    const int entry = top_.m_beat_entry;
    const Group& g = *expected.group;
    bench_.check(top_.m_beat_ctx == g.ctx && top_.m_beat_tag == g.tag && top_.m_beat_group == g.group &&
                     top_.m_beat_ns == g.ns,
                 "group %d element %d group fields ctx %d tag %d group %d ns %d, expected %d %d %d %d", expected.group_id,
                 expected.index, top_.m_beat_ctx, top_.m_beat_tag, top_.m_beat_group, top_.m_beat_ns, g.ctx, g.tag,
                 g.group, g.ns);
    bench_.check(top_.m_beat_symbol == element.symbol && top_.m_beat_group_last == element.group_last &&
                     top_.m_beat_job_last == element.job_last,
                 "group %d element %d side fields", expected.group_id, expected.index);
#endif
    bench_.check(entry == expected.entry, "group %d element %d entry %d, expected %d", expected.group_id,
                 expected.index, entry, expected.entry);
    bench_.check(bytes == element.bytes, "group %d element %d bytes %d, expected %d", expected.group_id,
                 expected.index, bytes, element.bytes);
    bench_.check(sat == element.saturated, "group %d element %d saturations %d, expected %d", expected.group_id,
                 expected.index, sat, element.saturated);
    for (int n = 0; n < 64; ++n) {
      const int seen = static_cast<int>(get_bits(data, 8 * n, 8));
      const int want = static_cast<int>(get_bits(element.data, 8 * n, 8));
      bench_.check(seen == want, "group %d element %d (L %zu) byte %d is %d, expected %d", expected.group_id,
                   expected.index, element.yt.size(), n, static_cast<int8_t>(seen), static_cast<int8_t>(want));
    }

    // Keep only the groups that still have elements in the search
    while (groups_.size() > 1 && (expected_.empty() || groups_.front().id < expected_.front().group_id)) {
      if (active_ && groups_.size() == 1) break;
      groups_.pop_front();
    }
  }

  PrimBench& bench_;
  Top& top_;
  Stats& stats_;
  std::deque<Group> pending_;
  std::deque<Group> groups_;
  std::deque<Expected> expected_;
  Group current_;
  int next_id_ = 0;
  bool slot_busy_[2] = {false, false};
  int in_search_[2] = {0, 0};
  bool offer_valid_ = false;
  bool active_ = false;
  bool waiting_drain_ = false;
  int next_element_ = 0;
  uint64_t next_issue_ = 0;
  uint64_t last_issue_ = 0;
  uint64_t last_beat_ = 0;
  uint64_t hidden_until_ = 0;
  int offer_id_ = -1;
  uint64_t offer_start_ = 0;
  bool offer_timed_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Top top(bench.context());
  Stats stats;
  Driver driver(bench, top, stats);

  std::printf("[kbest] %d groups, up to %d layers\n", kGroups, kMaxLayers);
  top.rst_n = 0;
  top.rec_offer_valid = 0;
  top.rec_take = 0;
  for (int cycle = 0; cycle < 4; ++cycle) bench.tick(top);
  top.rst_n = 1;

  const uint64_t limit = static_cast<uint64_t>(kGroups) * 2000 + 10000;
  uint64_t reported = 0;
  while (!driver.done() && bench.cycle() < limit) {
    driver.cycle();
    if (stats.beats >= reported + 500) {
      reported = stats.beats;
      bench.progress("running");
    }
  }
  bench.check(driver.done(), "run did not finish within %llu cycles", static_cast<unsigned long long>(limit));
  for (int cycle = 0; cycle < 200; ++cycle) {
    bench.tick(top);
    bench.check(!
#ifdef TB_LIST
                top.m_valid,
#else
                top.m_beat_valid,
#endif
                "beat after the last element");
  }

  std::printf("[kbest] layers:");
  for (int l = 1; l <= kMaxLayers; ++l) std::printf(" L%d %d", l, stats.layers[l]);
  std::printf("\n[kbest] kinds:");
  for (int k = 0; k < kKinds; ++k) std::printf(" %s %d,", kKindNames[k], stats.kinds[k]);
  std::printf(" mixed modulation %d, near-singular flag %d\n", stats.mixed, stats.near_singular_flag);
  std::printf("[kbest] bits from the list %llu, from the counter hypothesis %llu, saturated LLRs %llu, "
              "elements on a tie %d\n",
              static_cast<unsigned long long>(stats.list_bits), static_cast<unsigned long long>(stats.counter_bits),
              static_cast<unsigned long long>(stats.saturated), stats.tie_elements);
  std::printf("[kbest] counter level ties: %d groups, %d elements, %d bits where the two run ends give different "
              "LLRs\n",
              stats.counter_tie_groups, stats.counter_tie_elements, stats.counter_tie_hits);
  std::printf("[kbest] slice ties: %d elements with the top level moved off the estimate, %d bits where the two "
              "levels next to b give different LLRs\n",
              stats.slice_tie_elements, stats.slice_tie_hits);
  std::printf("[kbest] offers withdrawn %d, killed %d, takes with the other entry in the search %d, "
              "takes after a drain %d\n",
              stats.withdrawn, stats.killed, stats.overlapped_takes, stats.waited_for_drain);
  std::printf("[kbest] %llu elements, %llu beats, %llu at the %d-cycle interval, beat spacing at least %d\n",
              static_cast<unsigned long long>(stats.elements), static_cast<unsigned long long>(stats.beats),
              static_cast<unsigned long long>(stats.sustained), kInterval, stats.spacing_min);
  std::printf("[kbest] search latency %d to %d cycles (budget %d), record load %d cycles (%d with a drain)\n",
              stats.latency_min, stats.latency_max, kSearchMax, stats.load_min, stats.load_max);
  bench.check(stats.latency_min == stats.latency_max, "latency not fixed: %d to %d", stats.latency_min,
              stats.latency_max);
  bench.check(stats.spacing_min >= kInterval, "beats closer than the element interval");
  bench.check(stats.sustained > 100 && stats.overlapped_takes > 10 && stats.withdrawn > 2 && stats.killed > 2,
              "too little protocol coverage");
  bench.check(stats.counter_bits > 100 && stats.list_bits > 100 && stats.saturated > 100,
              "too little LLR coverage");
  bench.check(stats.counter_tie_hits > 0, "no counter level tie at a positive estimate");
#ifdef TB_LIST
  bench.check(stats.slice_tie_hits > 0, "no slice tie at a positive estimate");
#endif
  for (int l = 1; l <= kMaxLayers; ++l) bench.check(stats.layers[l] > 0, "no group of %d layers", l);
  return bench.finish(10000);
}
