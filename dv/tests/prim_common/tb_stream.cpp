// Stream buffer testbench

#include <deque>

#include "Vdut.h"
#include "prim_tb.h"

namespace {

constexpr uint64_t kDataMask = (TB_WIDTH == 64) ? ~uint64_t{0} : (uint64_t{1} << TB_WIDTH) - 1;
constexpr int kPhaseCycles = 2000;

struct Phase {
  const char* name;
  double push;
  double pop;
};

// Fill, drain, balance and stream without gaps
const Phase kPhases[] = {
    {"balanced", 0.5, 0.5}, {"filling", 0.9, 0.2}, {"draining", 0.2, 0.9}, {"streaming", 1.0, 1.0},
    {"bursty", 0.7, 0.6},   {"full", 1.0, 0.1},    {"sparse", 0.1, 1.0},   {"streaming", 1.0, 1.0},
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Vdut top(bench.context());
  std::deque<uint64_t> model;
  bool reset_edge_seen = false;
  bool first_after_reset = false;
  uint64_t pending_data = 0;
  bool pending = false;
  uint64_t reset_left = 8;

  top.clk = 0;
  top.rst_n = 0;
  top.s_valid = 0;
  top.m_ready = 0;

  for (int round = 0; round < 3; ++round) {
    for (const Phase& phase : kPhases) {
      uint64_t pushes = 0;
      for (int step = 0; step < kPhaseCycles; ++step) {
        // Drive reset for the first cycles and now and then in mid-traffic
        if (reset_left == 0 && bench.chance(0.0005)) reset_left = bench.uniform(1, 3);
        top.rst_n = reset_left == 0;
        if (reset_left > 0) --reset_left;

        // Keep an offered beat until it is taken, as a stream source must
        if (!pending && (first_after_reset || bench.chance(phase.push))) {
          pending = true;
          pending_data = bench.uniform(0, kDataMask);
        }
        top.s_valid = pending;
        top.s_data = pending_data;
        top.m_ready = bench.chance(phase.pop) || first_after_reset;
        top.eval();

        // Refuse beats while held in reset
        if (!top.rst_n && first_after_reset) {
          bench.check(!top.s_ready, "s_ready high during reset");
        }

        // Compare against the queue model
        if (top.rst_n && reset_edge_seen) {
          const bool ready_expected = model.size() < TB_DEPTH && !first_after_reset;
#ifdef TB_HAS_LEVEL
          bench.check(top.level == model.size(), "level %u, model %zu", top.level, model.size());
#endif
          bench.check(top.m_valid == !model.empty(), "m_valid %u with %zu entries", top.m_valid,
                      model.size());
          bench.check(top.s_ready == ready_expected, "s_ready %u, expected %u", top.s_ready,
                      ready_expected);
          if (top.m_valid && !model.empty()) {
            bench.check((top.m_data & kDataMask) == model.front(), "m_data %llx, expected %llx",
                        static_cast<unsigned long long>(top.m_data),
                        static_cast<unsigned long long>(model.front()));
          }
        }

        const bool push = top.rst_n && top.s_valid && top.s_ready;
        const bool pop = top.rst_n && top.m_valid && top.m_ready;

        bench.tick(top);

        // Update the model with the edge just taken
        if (!top.rst_n) {
          model.clear();
          pending = false;
          reset_edge_seen = true;
          first_after_reset = true;
          continue;
        }
        first_after_reset = false;
        if (!reset_edge_seen) continue;
        if (pop && !model.empty()) model.pop_front();
        if (push) {
          model.push_back(pending_data);
          pending = false;
          ++pushes;
        }
      }

      // Streaming must move one beat a cycle
      if (phase.push == 1.0 && phase.pop == 1.0) {
        bench.check(pushes + 16 >= kPhaseCycles, "%llu pushes in %d streaming cycles",
                    static_cast<unsigned long long>(pushes), kPhaseCycles);
      }
      bench.progress(phase.name);
    }
  }

  top.final();
  return bench.finish(100000);
}
