// Complex multiplier testbench

#include "../prim_common/prim_tb.h"
#include "Vdut.h"

namespace {

constexpr int kProductWidth = TB_A_WIDTH + TB_B_WIDTH + 1;
constexpr uint64_t kMaskA = (uint64_t{1} << TB_A_WIDTH) - 1;
constexpr uint64_t kMaskB = (uint64_t{1} << TB_B_WIDTH) - 1;
constexpr int kPhaseCycles = 20000;

struct Stage {
  bool valid = false;
  int64_t re = 0;
  int64_t im = 0;
};

struct Phase {
  const char* name;
  double enable;
  double conjugate;
};

const Phase kPhases[] = {
    {"plain", 1.0, 0.0},    {"conjugate", 1.0, 1.0}, {"mixed", 1.0, 0.5},
    {"stalling", 0.6, 0.5}, {"sparse", 0.1, 0.5},
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Vdut top(bench.context());
  Stage first;
  Stage second;

  top.clk = 0;
  top.en = 0;
  top.eval();

  for (const Phase& phase : kPhases) {
    for (int step = 0; step < kPhaseCycles; ++step) {
      const int64_t a_re = bench.signed_value(TB_A_WIDTH);
      const int64_t a_im = bench.signed_value(TB_A_WIDTH);
      const int64_t b_re = bench.signed_value(TB_B_WIDTH);
      const int64_t b_im = bench.signed_value(TB_B_WIDTH);
      const bool conj = bench.chance(phase.conjugate);
      const bool enable = bench.chance(phase.enable);

      top.a_re = static_cast<uint64_t>(a_re) & kMaskA;
      top.a_im = static_cast<uint64_t>(a_im) & kMaskA;
      top.b_re = static_cast<uint64_t>(b_re) & kMaskB;
      top.b_im = static_cast<uint64_t>(b_im) & kMaskB;
      top.conj_a = conj;
      top.en = enable;
      top.eval();

      // Compare the output with the product two enabled edges back
      if (second.valid) {
        const int64_t p_re = sign_extend(top.p_re, kProductWidth);
        const int64_t p_im = sign_extend(top.p_im, kProductWidth);
        bench.check(p_re == second.re && p_im == second.im,
                    "product (%lld, %lld), expected (%lld, %lld)", static_cast<long long>(p_re),
                    static_cast<long long>(p_im), static_cast<long long>(second.re),
                    static_cast<long long>(second.im));
      }

      bench.tick(top);

      // Advance the model on an enabled edge
      if (enable) {
        const int64_t sign = conj ? -1 : 1;
        second = first;
        first.valid = true;
        first.re = a_re * b_re - sign * a_im * b_im;
        first.im = a_re * b_im + sign * a_im * b_re;
      }
    }
    bench.progress(phase.name);
  }

  top.final();
  return bench.finish(90000);
}
