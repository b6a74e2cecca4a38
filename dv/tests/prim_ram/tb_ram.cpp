// RAM wrapper testbench

#include <vector>

#include "../prim_common/prim_tb.h"
#include "Vdut.h"

namespace {

constexpr uint64_t kDataMask = (TB_WIDTH == 64) ? ~uint64_t{0} : (uint64_t{1} << TB_WIDTH) - 1;
constexpr int kPhaseCycles = 20000;

struct Phase {
  const char* name;
  double write;
  double read;
  double collide;
};

// The first phase writes every word in order, so that later reads are known
const Phase kPhases[] = {
    {"fill", 1.0, 0.0, 0.0},        {"random", 0.5, 0.5, 0.0},      {"colliding", 0.8, 0.8, 0.7},
    {"read mostly", 0.1, 0.9, 0.1}, {"idle mostly", 0.1, 0.1, 0.5},
};

struct Expected {
  bool known = false;
  uint64_t value = 0;
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Vdut top(bench.context());
  std::vector<uint64_t> memory(TB_DEPTH, 0);
  std::vector<bool> written(TB_DEPTH, false);
  Expected expected;

  top.clk = 0;
  top.eval();

  for (const Phase& phase : kPhases) {
    for (int step = 0; step < kPhaseCycles; ++step) {
      const bool fill = phase.read == 0.0;
      const bool write = bench.chance(phase.write);
      const bool read = bench.chance(phase.read);
      const uint32_t write_address =
          fill ? step % TB_DEPTH : static_cast<uint32_t>(bench.uniform(0, TB_DEPTH - 1));
      const uint32_t read_address = bench.chance(phase.collide)
                                        ? write_address
                                        : static_cast<uint32_t>(bench.uniform(0, TB_DEPTH - 1));
      const uint64_t data = bench.uniform(0, kDataMask);

#ifdef TB_SINGLE_PORT
      // One access a cycle, a write taking the port when both are drawn
      const bool do_write = write;
      const bool do_read = read && !write;
      top.en = do_write || do_read;
      top.we = do_write;
      top.addr = do_write ? write_address : read_address;
#else
      const bool do_write = write;
      const bool do_read = read;
      top.we = do_write;
      top.waddr = write_address;
      top.re = do_read;
      top.raddr = read_address;
#endif
      top.wdata = data;
      top.eval();

      if (expected.known) {
        bench.check((top.rdata & kDataMask) == expected.value, "rdata %llx, expected %llx",
                    static_cast<unsigned long long>(top.rdata),
                    static_cast<unsigned long long>(expected.value));
      }

      const uint64_t rdata_before = top.rdata & kDataMask;
      bench.tick(top);

      // A read returns the word as it was before a write in the same cycle.
      // After a cycle without a read rdata is undefined, and the simulation
      // model changes it so that no design can rely on a held word.
      if (do_read) {
        expected.known = written[read_address];
        expected.value = memory[read_address];
      } else {
        expected.known = false;
        bench.check((top.rdata & kDataMask) != rdata_before, "rdata %llx held without a read",
                    static_cast<unsigned long long>(rdata_before));
      }
      if (do_write) {
        memory[write_address] = data;
        written[write_address] = true;
      }
    }
    bench.progress(phase.name);
  }

  top.final();
  return bench.finish(50000);
}
