// Adder tree testbench

#include <deque>

#include "../prim_common/prim_tb.h"
#include "Vdut.h"

namespace {

constexpr int log2_ceiling(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

constexpr int kLatency = log2_ceiling(TB_N);
constexpr int kSumWidth = TB_WIDTH + kLatency;
constexpr int kPhaseCycles = 20000;

struct Phase {
  const char* name;
  double enable;
  int pattern;
};

// Patterns: 0 random with extremes, 1 all minimum, 2 all maximum
const Phase kPhases[] = {
    {"random", 1.0, 0},   {"minimum", 1.0, 1}, {"maximum", 1.0, 2},
    {"stalling", 0.6, 0}, {"sparse", 0.1, 0},
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Vdut top(bench.context());
  std::deque<int64_t> history;
  const int64_t low = -(int64_t{1} << (TB_WIDTH - 1));
  const int64_t high = (int64_t{1} << (TB_WIDTH - 1)) - 1;

  std::printf("%d terms of %d bits, latency %d\n", TB_N, TB_WIDTH, kLatency);
  top.clk = 0;
  top.en = 0;
  top.eval();

  for (const Phase& phase : kPhases) {
    for (int step = 0; step < kPhaseCycles; ++step) {
      std::vector<int64_t> terms(TB_N);
      int64_t sum = 0;
      for (int64_t& term : terms) {
        term = phase.pattern == 1 ? low : phase.pattern == 2 ? high : bench.signed_value(TB_WIDTH);
        sum += term;
      }
      const bool enable = bench.chance(phase.enable);

      pack_fields(top.terms, terms, TB_WIDTH);
      top.en = enable;
      top.eval();

      // Compare with the sum that entered kLatency enabled edges back
      const int64_t actual = sign_extend(top.sum, kSumWidth);
      if (kLatency == 0) {
        bench.check(actual == sum, "sum %lld, expected %lld", static_cast<long long>(actual),
                    static_cast<long long>(sum));
      } else if (static_cast<int>(history.size()) == kLatency) {
        bench.check(actual == history.front(), "sum %lld, expected %lld",
                    static_cast<long long>(actual), static_cast<long long>(history.front()));
      }

      bench.tick(top);

      if (enable) {
        history.push_back(sum);
        if (static_cast<int>(history.size()) > kLatency) history.pop_front();
      }
    }
    bench.progress(phase.name);
  }

  top.final();
  return bench.finish(90000);
}
