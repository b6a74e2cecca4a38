// K-best level testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "../prim_common/prim_tb.h"
#include "Vtb_kbest_level_top.h"
#include "hmd_arith.h"

namespace {

// Sizes and the level constants layout (HMD_KB_* in the shared definitions)
constexpr int kLevels = 8;
constexpr int kKeep = 10;
// Latency of each level stage: its start, adder tree, phases and merge
constexpr int kLatency[8] = {13, 17, 20, 20, 21, 21, 21, 21};
constexpr int kInterval = 4;
constexpr int kSurvivorBits = 120;
constexpr int kListBits = 1200;
constexpr int kPedBits = 40;
constexpr int kLevelLsb = 40;
constexpr int kPairBits = 10;
constexpr int kCountBits = 4;
constexpr int kYBits = 256;
constexpr int kTagBits = 16;
constexpr int kRowBits = 324;
constexpr int kRsLsb = 0;
constexpr int kRsBits = 18;
constexpr int kGiLsb = 252;
constexpr int kKLsb = 269;
constexpr int kMdLsb = 274;
constexpr int kEdLsb = 290;
constexpr int kMvLsb = 296;
constexpr int kEvLsb = 312;
constexpr int kModLsb = 318;
constexpr int kLayerLsb = 320;
constexpr uint64_t kPivotMin = uint64_t{1} << 21;
constexpr uint64_t kPivotMax = 0xFFFFFFFFull;

// Largest and smallest PED of a list into level 7: seven nearest pairs of
// QPSK at the largest pivot with both estimates clipped, plus one neighbour
// pair, and seven of the largest noise terms (256-QAM corners)
constexpr int64_t kPedMax = 470315867648;
constexpr int64_t kPedMin = -155288700;

// Largest PED of a final list, one more nearest pair above kPedMax
constexpr int64_t kPedLast = 536890413056;
constexpr int kDrainCycles = 21 * kLevels + 16;
const int kSpacing[4] = {2896, 1295, 632, 314};

using Complex = std::complex<double>;
using Path = hmd::KbestPath;

// Port bit access for narrow and wide ports
template <typename Port>
void put_bits(Port& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    const bool one = (value >> bit) & 1;
    if constexpr (std::is_integral<Port>::value) {
      const Port mask = static_cast<Port>(Port{1} << position);
      port = one ? static_cast<Port>(port | mask) : static_cast<Port>(port & ~mask);
    } else {
      const uint32_t mask = uint32_t{1} << (position % 32);
      port[position / 32] = one ? (port[position / 32] | mask) : (port[position / 32] & ~mask);
    }
  }
}

template <typename Port>
uint64_t get_bits(const Port& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    uint64_t one;
    if constexpr (std::is_integral<Port>::value) {
      one = (static_cast<uint64_t>(port) >> position) & 1;
    } else {
      one = (port[position / 32] >> (position % 32)) & 1;
    }
    value |= one << bit;
  }
  return value;
}

// One element at the input or output of a level
struct Bundle {
  std::vector<Path> list;
  std::array<hmd::Cx, kLevels> y;
  int entry = 0;
  uint32_t tag = 0;
  int id = 0;
};

// Survivor list as the 1200-bit bus holds it
std::vector<uint32_t> pack_list(const std::vector<Path>& list) {
  std::vector<uint32_t> words(kListBits / 32 + 1, 0);
  for (size_t row = 0; row < list.size(); ++row) {
    const int base = int(row) * kSurvivorBits;
    put_bits(words, base, kPedBits, static_cast<uint64_t>(list[row].ped));
    for (size_t level = 0; level < list[row].lev.size(); ++level) {
      const int lsb = base + kLevelLsb + int(level) * kPairBits;
      put_bits(words, lsb, 5, static_cast<uint64_t>(list[row].lev[level][0]));
      put_bits(words, lsb + 5, 5, static_cast<uint64_t>(list[row].lev[level][1]));
    }
  }
  return words;
}

struct Expected {
  uint64_t cycle;
  Bundle bundle;
  bool final_tap;
};

// A group of elements on one entry, with a stream for each level
struct Group {
  int entry = 0;
  hmd::KbestConst constants;
  std::array<std::deque<Bundle>, kLevels> stream;
  const char* source = "";
};

class KbestLevelBench {
 public:
  KbestLevelBench(int argc, char** argv) : bench_(argc, argv), top_(bench_.context()) {
    rng_.seed(bench_.uniform(0, ~uint64_t{0}));
  }

  PrimBench& bench() { return bench_; }

  void reset() {
    top_.rst_n = 0;
    top_.inject = 0;
    top_.s_valid = 0;
    for (int cycle = 0; cycle < 4; ++cycle) bench_.tick(top_);
    top_.rst_n = 1;
    for (int entry = 0; entry < 2; ++entry) flight_[entry] = 0;
  }

  // Run the groups one after another, the next on the other entry, with
  // every level's elements at least 4 cycles apart
  void run(const char* phase, std::vector<Group> groups, bool chained) {
    top_.inject = chained ? 0 : 0xFE;
    size_t current = 0;
    bool loaded = false;
    uint64_t start = 0;
    uint64_t next_report = bench_.cycle() + 20000;
    last_event_ = bench_.cycle();
    std::array<uint64_t, kLevels> next_send{};
    for (int level = 0; level < kLevels; ++level) next_send[level] = bench_.cycle();

    while (current < groups.size() || pending()) {
      top_.s_valid = 0;
      if (current < groups.size()) {
        Group& group = groups[current];
        if (!loaded && flight_[group.entry] == 0) {
          load(group);
          loaded = true;
          start = bench_.cycle() + 1 + bench_.uniform(0, 2);
        }
        if (loaded && bench_.cycle() >= start) {
          bool left = false;
          for (int level = 0; level < kLevels; ++level) {
            std::deque<Bundle>& stream = group.stream[level];
            if (!stream.empty() && bench_.cycle() >= next_send[level]) {
              send(level, stream.front(), group.constants, chained);
              stream.pop_front();
              next_send[level] = bench_.cycle() + kInterval + gap();
            }
            left = left || !stream.empty();
          }
          if (!left) {
            ++current;
            loaded = false;
          }
        }
      }
      top_.eval();
      compare();
      bench_.tick(top_);
      if (bench_.cycle() >= next_report) {
        bench_.progress(phase);
        next_report += 20000;
      }
      if (bench_.cycle() > last_event_ + kDrainCycles * 4) {
        bench_.check(false, "%s: no progress for %d cycles", phase, kDrainCycles * 4);
        break;
      }
    }
    for (int cycle = 0; cycle < 8; ++cycle) {
      top_.eval();
      compare();
      bench_.tick(top_);
    }
    bench_.progress(phase);
    std::printf("[kbest_level] %s: %d elements sent, %llu outputs checked, largest PED %lld\n", phase, sent_,
                static_cast<unsigned long long>(outputs_), static_cast<long long>(largest_ped_));
    std::fflush(stdout);
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  int gap() {
    if (bench_.chance(0.6)) return 0;
    return int(bench_.uniform(1, 12));
  }

  bool pending() const {
    for (const auto& queue : expected_) {
      if (!queue.empty()) return true;
    }
    return false;
  }

  // Write the constants of a group into its entry at every level
  void load(const Group& group) {
    const hmd::KbestConst& c = group.constants;
    for (int level = 0; level < kLevels; ++level) {
      const int base = (level * 2 + group.entry) * kRowBits;
      const bool used = level < c.layers;
      for (int above = 0; above < kLevels - 1; ++above) {
        const int lsb = base + kRsLsb + 2 * kRsBits * above;
        const bool real = used && above < level;
        put_bits(top_.c_rows, lsb, kRsBits,
                 static_cast<uint64_t>(real ? c.level[level].rs[above].re : bench_.signed_value(kRsBits)));
        put_bits(top_.c_rows, lsb + kRsBits, kRsBits,
                 static_cast<uint64_t>(real ? c.level[level].rs[above].im : bench_.signed_value(kRsBits)));
      }
      const hmd::KbestLevelConst junk = random_level_constants(level, 17);
      const hmd::KbestLevelConst& lc = used ? c.level[level] : junk;
      put_bits(top_.c_rows, base + kGiLsb, 17, lc.gi);
      put_bits(top_.c_rows, base + kKLsb, 5, static_cast<uint64_t>(lc.k));
      put_bits(top_.c_rows, base + kMdLsb, 16, lc.md);
      put_bits(top_.c_rows, base + kEdLsb, 6, static_cast<uint64_t>(lc.ed));
      put_bits(top_.c_rows, base + kMvLsb, 16, lc.mv);
      put_bits(top_.c_rows, base + kEvLsb, 6, static_cast<uint64_t>(lc.ev));
      put_bits(top_.c_rows, base + kModLsb, 2, static_cast<uint64_t>(lc.mod));
      put_bits(top_.c_rows, base + kLayerLsb, 4, static_cast<uint64_t>(lc.layer));
    }
    put_bits(top_.c_layers, group.entry * kCountBits, kCountBits, static_cast<uint64_t>(c.layers));
  }

 public:
  // Random constants of one level, with magnitudes spread so that the
  // estimates land inside and outside the constellation
  hmd::KbestLevelConst random_level_constants(int level, int gain_width) {
    hmd::KbestLevelConst lc{};
    // A fifth of the levels put every Rs near the rails, so that the target
    // saturates at the higher levels
    const int rs_width = int(bench_.uniform(4, kRsBits));
    const bool rails = bench_.chance(0.2);
    const int64_t rail = (int64_t{1} << (kRsBits - 1)) - 1;
    for (int above = 0; above < level; ++above) {
      if (rails) {
        lc.rs.push_back(hmd::Cx{bench_.chance(0.5) ? rail : -rail - 1, bench_.chance(0.5) ? rail : -rail});
      } else {
        lc.rs.push_back(hmd::Cx{bench_.signed_value(rs_width), bench_.signed_value(rs_width)});
      }
    }
    lc.gi = uint32_t(bench_.uniform(0, (uint64_t{1} << int(bench_.uniform(1, gain_width))) - 1));
    lc.k = bench_.chance(0.1) ? int(bench_.uniform(0, 31)) : int(bench_.uniform(10, 28));
    lc.mod = int(bench_.uniform(0, 3));
    lc.layer = int(bench_.uniform(0, 15));

    // Form md, ed, mv and ev from a pivot and a noise term as the build does,
    // so that the increments keep to the bounds of a legal group. A tenth of
    // the levels take the largest pivot, and a tenth no noise term.
    const uint64_t spacing = static_cast<uint64_t>(hmd::level_spacing(lc.mod));
    const uint64_t pivot = bench_.chance(0.1)
                               ? kPivotMax
                               : std::max(kPivotMin, bench_.uniform(0, (uint64_t{1} << bench_.uniform(21, 32)) - 1));
    const uint64_t noise = bench_.chance(0.1) ? 0 : bench_.uniform(0, (uint64_t{1} << bench_.uniform(1, 32)) - 1);
    lc.md = mantissa16(pivot * spacing * spacing, lc.ed);
    lc.mv = mantissa16(noise * spacing * spacing, lc.ev);
    return lc;
  }

  // 16-bit mantissa and exponent of a search constant
  static uint32_t mantissa16(uint64_t value, int& exponent) {
    exponent = std::max(0, hmd::bitlen(value) - 16);
    return uint32_t(std::min<int64_t>(0xFFFF, hmd::rnd(hmd::Wide(value), exponent)));
  }

  hmd::KbestConst random_constants(int layers) {
    hmd::KbestConst c{};
    c.layers = layers;
    for (int level = 0; level < layers; ++level) c.level.push_back(random_level_constants(level, 17));
    return c;
  }

  // Random odd level within a modulation's range
  int random_level(int mod) {
    const int count = 2 << mod;
    return 2 * int(bench_.uniform(0, count - 1)) - (count - 1);
  }

  // Random survivor PED, up to the bounds of a list that seven levels of a
  // legal group can give
  int64_t random_ped() {
    switch (bench_.uniform(0, 5)) {
      case 0:
        return kPedMax - int64_t(bench_.uniform(0, 1 << 20));
      case 1:
        return kPedMin + int64_t(bench_.uniform(0, 1 << 20));
      case 2:
        return kPedMin + int64_t(bench_.uniform(0, uint64_t(kPedMax - kPedMin)));
      default:
        return bench_.signed_value(int(bench_.uniform(8, 34)));
    }
  }

  hmd::Cx random_y() { return hmd::Cx{bench_.signed_value(16), bench_.signed_value(16)}; }

  // Random survivor list into level v, with levels of the positions above
  Bundle random_bundle(const hmd::KbestConst& c, int level) {
    Bundle bundle;
    for (int u = 0; u < kLevels; ++u) bundle.y[u] = random_y();
    if (level == 0) return bundle;
    const int most = level == 1 ? 4 : kKeep;
    const int count = bench_.chance(0.5) ? most : int(bench_.uniform(1, most));
    const int depth = std::min(level, c.layers);
    for (int row = 0; row < count; ++row) {
      Path path{random_ped(), {}};
      for (int u = 0; u < depth; ++u) {
        const int mod = bench_.chance(0.8) ? c.level[u].mod : 3;
        path.lev.push_back({random_level(mod), random_level(mod)});
      }
      bundle.list.push_back(path);
    }
    return bundle;
  }

 private:
  // Send a bundle into a level and queue what each tap must show
  void send(int level, Bundle bundle, const hmd::KbestConst& c, bool chained) {
    bundle.tag = uint32_t(bench_.uniform(0, (1 << kTagBits) - 1));
    bundle.id = sent_++;
    put_bits(top_.s_valid, level, 1, 1);
    put_bits(top_.s_count, level * kCountBits, kCountBits, bundle.list.size());
    const std::vector<uint32_t> words = pack_list(bundle.list);
    for (int bit = 0; bit < kListBits; bit += 32) {
      put_bits(top_.s_list, level * kListBits + bit, std::min(32, kListBits - bit), words[bit / 32]);
    }
    for (int u = 0; u < kLevels; ++u) {
      const int lsb = level * kYBits + 32 * u;
      put_bits(top_.s_y, lsb, 16, static_cast<uint64_t>(bundle.y[u].re));
      put_bits(top_.s_y, lsb + 16, 16, static_cast<uint64_t>(bundle.y[u].im));
    }
    put_bits(top_.s_entry, level, 1, static_cast<uint64_t>(bundle.entry));
    put_bits(top_.s_tag, level * kTagBits, kTagBits, bundle.tag);

    // Run the model through the levels the element passes
    const int last = chained ? kLevels - 1 : level;
    Bundle state = bundle;
    uint64_t cycle = bench_.cycle();
    for (int tap = level; tap <= last; ++tap) {
      if (tap < c.layers) {
        state.list = hmd::kbest_level(c, tap, state.y[tap], state.list);
      }
      cycle += uint64_t(kLatency[tap]);
      expected_[tap].push_back(Expected{cycle, state, tap == last});
    }
    ++flight_[bundle.entry];
    last_event_ = bench_.cycle();
  }

  // Check every tap that shows an element this cycle
  void compare() {
    for (int tap = 0; tap < kLevels; ++tap) {
      std::deque<Expected>& queue = expected_[tap];
      const bool valid = get_bits(top_.m_valid, tap, 1);
      if (!queue.empty() && queue.front().cycle < bench_.cycle()) {
        bench_.check(false, "tap %d: element %d missing at cycle %llu", tap, queue.front().bundle.id,
                     static_cast<unsigned long long>(queue.front().cycle));
        if (queue.front().final_tap) --flight_[queue.front().bundle.entry];
        queue.pop_front();
      }
      if (!valid) continue;
      bench_.check(!queue.empty() && queue.front().cycle == bench_.cycle(),
                   "tap %d: m_valid with no element due", tap);
      if (queue.empty() || queue.front().cycle != bench_.cycle()) continue;
      const Expected expected = queue.front();
      queue.pop_front();
      check_bundle(tap, expected.bundle);
      ++outputs_;
      last_event_ = bench_.cycle();
      if (expected.final_tap) --flight_[expected.bundle.entry];
    }
  }

  void check_bundle(int tap, const Bundle& want) {
    const int id = want.id;
    for (const Path& path : want.list) largest_ped_ = std::max(largest_ped_, path.ped);
    const int count = int(get_bits(top_.m_count, tap * kCountBits, kCountBits));
    bench_.check(count == int(want.list.size()), "tap %d element %d: count %d, expected %zu", tap, id, count,
                 want.list.size());
    const std::vector<uint32_t> words = pack_list(want.list);
    for (int row = 0; row < kKeep; ++row) {
      const int base = row * kSurvivorBits;
      bool same = true;
      for (int bit = 0; bit < kSurvivorBits; bit += 40) {
        same = same && get_bits(top_.m_list, tap * kListBits + base + bit, 40) == get_bits(words, base + bit, 40);
      }
      const int64_t ped = sign_extend(get_bits(top_.m_list, tap * kListBits + base, kPedBits), kPedBits);
      const int64_t want_ped = sign_extend(get_bits(words, base, kPedBits), kPedBits);
      bench_.check(same, "tap %d element %d row %d: PED %lld, expected %lld, levels %s", tap, id, row,
                   static_cast<long long>(ped), static_cast<long long>(want_ped),
                   describe_levels(tap, row, words).c_str());
    }
    bool y_same = true;
    for (int bit = 0; bit < kYBits; bit += 32) {
      y_same = y_same && get_bits(top_.m_y, tap * kYBits + bit, 32) ==
                             (static_cast<uint64_t>(want.y[bit / 32].re) & 0xFFFF) +
                                 ((static_cast<uint64_t>(want.y[bit / 32].im) & 0xFFFF) << 16);
    }
    bench_.check(y_same, "tap %d element %d: m_y differs", tap, id);
    bench_.check(int(get_bits(top_.m_entry, tap, 1)) == want.entry, "tap %d element %d: m_entry differs", tap, id);
    bench_.check(uint32_t(get_bits(top_.m_tag, tap * kTagBits, kTagBits)) == want.tag,
                 "tap %d element %d: m_tag differs", tap, id);
  }

  std::string describe_levels(int tap, int row, const std::vector<uint32_t>& words) {
    std::string text;
    const int base = row * kSurvivorBits + kLevelLsb;
    for (int level = 0; level < kLevels; ++level) {
      const int lsb = base + level * kPairBits;
      char item[64];
      std::snprintf(item, sizeof item, "(%lld,%lld/%lld,%lld)",
                    static_cast<long long>(sign_extend(get_bits(top_.m_list, tap * kListBits + lsb, 5), 5)),
                    static_cast<long long>(sign_extend(get_bits(top_.m_list, tap * kListBits + lsb + 5, 5), 5)),
                    static_cast<long long>(sign_extend(get_bits(words, lsb, 5), 5)),
                    static_cast<long long>(sign_extend(get_bits(words, lsb + 5, 5), 5)));
      text += item;
    }
    return text;
  }

  PrimBench bench_;
  Vtb_kbest_level_top top_;
  std::mt19937_64 rng_;
  std::array<std::deque<Expected>, kLevels> expected_;
  std::array<int, 2> flight_{};
  int sent_ = 0;
  uint64_t outputs_ = 0;
  uint64_t last_event_ = 0;

 public:
  int64_t largest_ped_ = 0;
};

int16_t clip16(double x) {
  const long value = std::lround(x);
  return int16_t(std::min<long>(32767, std::max<long>(-32768, value)));
}

// Random channel group with a gain per layer, so that the sorted order moves
struct RealGroup {
  hmd::GroupIn in;
  std::vector<int> mod;
  hmd::KbestOut build;
  hmd::KbestConst constants;
};

RealGroup real_group(KbestLevelBench& tb, int layers, const std::vector<int>& mod) {
  std::mt19937_64& rng = tb.rng();
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  std::uniform_real_distribution<double> gain(0.3, 1.4);
  const int ants_choice[3] = {16, 32, 64};
  const int ants = ants_choice[tb.bench().uniform(0, 2)];
  const double scale = tb.bench().chance(0.5) ? 1024.0 : 2048.0;
  RealGroup g;
  g.in = hmd::GroupIn{layers, ants == 64 ? ~0ull : ((1ull << ants) - 1),
                      uint32_t(tb.bench().chance(0.1) ? 0 : tb.bench().uniform(1000, 200000)), ants, {}};
  g.in.h.assign(ants, std::vector<hmd::Cx>(layers, hmd::Cx{0, 0}));
  std::vector<double> gains(layers);
  for (int l = 0; l < layers; ++l) gains[l] = gain(rng);
  for (int k = 0; k < ants; ++k) {
    for (int l = 0; l < layers; ++l) {
      g.in.h[k][l] = hmd::Cx{clip16(scale * gains[l] * normal(rng)), clip16(scale * gains[l] * normal(rng))};
    }
  }
  g.mod = mod;
  g.build = hmd::kbest_build(g.in, g.mod, uint32_t(tb.bench().uniform(1, 0xFFFF)));
  g.constants = hmd::kbest_constants(g.build);
  return g;
}

// Antenna samples y = H s + noise of random symbols
std::vector<hmd::Cx> real_samples(KbestLevelBench& tb, const RealGroup& g, double noise_std) {
  std::mt19937_64& rng = tb.rng();
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  std::vector<hmd::Cx> y(g.in.num_ant, hmd::Cx{0, 0});
  std::vector<Complex> symbol(g.in.layers);
  for (int l = 0; l < g.in.layers; ++l) {
    symbol[l] = Complex(tb.random_level(g.mod[l]) * kSpacing[g.mod[l]] / 4096.0,
                        tb.random_level(g.mod[l]) * kSpacing[g.mod[l]] / 4096.0);
  }
  for (int k = 0; k < g.in.num_ant; ++k) {
    Complex acc = 0.0;
    for (int l = 0; l < g.in.layers; ++l) {
      acc += Complex(double(g.in.h[k][l].re), double(g.in.h[k][l].im)) * symbol[l];
    }
    acc += Complex(noise_std * normal(rng), noise_std * normal(rng));
    y[k] = hmd::Cx{clip16(acc.real()), clip16(acc.imag())};
  }
  return y;
}

std::vector<int> random_mods(KbestLevelBench& tb, int layers) {
  std::vector<int> mod(layers);
  const bool mixed = tb.bench().chance(0.6);
  const int common = int(tb.bench().uniform(0, 3));
  for (int l = 0; l < layers; ++l) mod[l] = mixed ? int(tb.bench().uniform(0, 3)) : common;
  return mod;
}

int group_layers(int group) { return 1 + group % kLevels; }

// Real groups through the chain, checked at every level against the model
// and the search trace
std::vector<Group> real_groups(KbestLevelBench& tb, int count) {
  std::vector<Group> groups;
  for (int index = 0; index < count; ++index) {
    const int layers = group_layers(index);
    RealGroup g = real_group(tb, layers, random_mods(tb, layers));
    Group group;
    group.entry = index % 2;
    group.constants = g.constants;
    group.source = "real";
    const int elements = int(tb.bench().uniform(1, 40));
    const double noise = tb.bench().chance(0.2) ? 0.0 : double(tb.bench().uniform(1, 400));
    for (int element = 0; element < elements; ++element) {
      hmd::KbestTrace trace;
      const hmd::KbestReOut out = hmd::kbest_apply_re(g.build, g.constants, real_samples(tb, g, noise), &trace);
      Bundle bundle;
      bundle.entry = group.entry;
      for (int u = 0; u < kLevels; ++u) bundle.y[u] = u < layers ? out.yt[layers - 1 - u] : tb.random_y();

      // The level-by-level model must give the search's own lists
      std::vector<Path> list;
      bool same = int(trace.survivors.size()) == layers;
      for (int level = 0; level < layers && same; ++level) {
        list = hmd::kbest_level(g.constants, level, bundle.y[level], list);
        same = list.size() == trace.survivors[level].size();
        for (size_t row = 0; same && row < list.size(); ++row) {
          same = list[row].ped == trace.survivors[level][row].ped && list[row].lev == trace.survivors[level][row].lev;
        }
      }
      tb.bench().check(same, "model: kbest_level differs from the search trace");
      group.stream[0].push_back(bundle);
    }
    groups.push_back(group);
  }
  return groups;
}

// Random constants through the chain
std::vector<Group> random_groups(KbestLevelBench& tb, int count) {
  std::vector<Group> groups;
  for (int index = 0; index < count; ++index) {
    Group group;
    group.entry = index % 2;
    group.constants = tb.random_constants(group_layers(index + 3 * (index / kLevels)));
    group.source = "random";
    const int elements = int(tb.bench().uniform(1, 40));
    for (int element = 0; element < elements; ++element) {
      Bundle bundle = tb.random_bundle(group.constants, 0);
      bundle.entry = group.entry;
      group.stream[0].push_back(bundle);
    }
    groups.push_back(group);
  }
  return groups;
}

// Random survivor lists straight into every level
std::vector<Group> inject_groups(KbestLevelBench& tb, int count) {
  std::vector<Group> groups;
  for (int index = 0; index < count; ++index) {
    Group group;
    group.entry = index % 2;
    const int layers = group_layers(index + index / kLevels);
    if (tb.bench().chance(0.3)) {
      group.constants = real_group(tb, layers, random_mods(tb, layers)).constants;
    } else {
      group.constants = tb.random_constants(layers);
    }
    group.source = "inject";
    for (int level = 0; level < kLevels; ++level) {
      const int elements = int(tb.bench().uniform(1, 24));
      for (int element = 0; element < elements; ++element) {
        Bundle bundle = tb.random_bundle(group.constants, level);
        bundle.entry = group.entry;
        group.stream[level].push_back(bundle);
      }
    }
    groups.push_back(group);
  }
  return groups;
}

// Groups at the PED bound: QPSK at every level, the largest pivot, no noise
// term and a gain that clips every estimate, with Rs near the rails
std::vector<Group> bound_groups(KbestLevelBench& tb, int count) {
  std::vector<Group> groups;
  for (int index = 0; index < count; ++index) {
    Group group;
    group.entry = index % 2;
    group.constants = tb.random_constants(kLevels);
    for (int level = 0; level < kLevels; ++level) {
      hmd::KbestLevelConst& lc = group.constants.level[level];
      lc.mod = 0;
      lc.gi = 0x1FFFF;
      lc.k = int(tb.bench().uniform(0, 2));
      lc.md = KbestLevelBench::mantissa16(kPivotMax * 2896 * 2896, lc.ed);
      lc.mv = 0;
      lc.ev = 0;
    }
    group.source = "bound";
    const int elements = int(tb.bench().uniform(1, 40));
    for (int element = 0; element < elements; ++element) {
      Bundle bundle = tb.random_bundle(group.constants, 0);
      bundle.entry = group.entry;
      group.stream[0].push_back(bundle);
    }
    groups.push_back(group);
  }
  return groups;
}

}  // namespace

int main(int argc, char** argv) {
  KbestLevelBench tb(argc, argv);
  const char* match = tb.bench().context()->commandArgsPlusMatch("groups=");
  const int count = (match && *match) ? std::atoi(match + 8) : 96;

  tb.reset();
  tb.run("real groups through the chain", real_groups(tb, count), true);
  tb.run("random constants through the chain", random_groups(tb, count), true);
  tb.run("random lists into every level", inject_groups(tb, count), false);

  // The sum of a level never leaves 40 bits, so the level does not saturate
  tb.largest_ped_ = 0;
  tb.run("groups at the PED bound through the chain", bound_groups(tb, count / 4), true);
  tb.bench().check(tb.largest_ped_ <= kPedLast, "largest PED %lld above the bound %lld",
                   static_cast<long long>(tb.largest_ped_), static_cast<long long>(kPedLast));
  return tb.bench().finish(uint64_t(count) * 200);
}
