// AXI4-Stream checker testbench

#include <functional>

#include "../prim_common/prim_tb.h"
#include "Vdut.h"

namespace {

constexpr int kLegalCycles = 400;

struct Beat {
  bool valid = false;
  uint32_t data = 0;
  uint32_t user = 0;
  bool last = false;
  uint32_t keep = 0;
};

struct Violation {
  const char* name;
  std::function<void(Vdut&)> apply;
};

const Violation kViolations[] = {
    {"valid dropped", [](Vdut& top) { top.tvalid = 0; }},
    {"data changed", [](Vdut& top) { top.tdata ^= 1u; }},
    {"user changed", [](Vdut& top) { top.tuser ^= 0x80u; }},
    {"last changed", [](Vdut& top) { top.tlast = !top.tlast; }},
    {"keep changed", [](Vdut& top) { top.tkeep ^= 0x4u; }},
};

class Stream {
 public:
  Stream(PrimBench& bench, Vdut& top) : bench_(bench), top_(top) {}

  // Run one cycle of a legal source and sink, with an optional override
  void cycle(double ready, const std::function<void(Vdut&)>& override_signals = nullptr) {
    if (!beat_.valid && bench_.chance(0.6)) {
      beat_.valid = true;
      beat_.data = static_cast<uint32_t>(bench_.uniform(0, 0xffffffffu));
      beat_.user = static_cast<uint32_t>(bench_.uniform(0, 0xff));
      beat_.last = bench_.chance(0.3);
      beat_.keep = static_cast<uint32_t>(bench_.uniform(0, 0xf));
    }
    top_.tvalid = beat_.valid;
    top_.tdata = beat_.data;
    top_.tuser = beat_.user;
    top_.tlast = beat_.last;
    top_.tkeep = beat_.keep;
    top_.tready = bench_.chance(ready);
    if (override_signals) override_signals(top_);
    top_.eval();
    const bool accepted = top_.rst_n && beat_.valid && top_.tready;
    bench_.tick(top_);
    if (accepted || !top_.rst_n) beat_.valid = false;
  }

  // Drive random levels on every input while reset is held
  void reset(int cycles) {
    top_.rst_n = 0;
    for (int step = 0; step < cycles; ++step) {
      cycle(0.5, [this](Vdut& top) {
        top.tvalid = bench_.chance(0.5);
        top.tdata = static_cast<uint32_t>(bench_.uniform(0, 0xffffffffu));
      });
    }
    top_.rst_n = 1;
  }

  bool stalled() const { return beat_.valid; }

 private:
  PrimBench& bench_;
  Vdut& top_;
  Beat beat_;
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Vdut top(bench.context());
  Stream stream(bench, top);
  bench.count_assertion_failures();
  std::printf("Each round breaks every rule once, so the assertion failures below are expected.\n");

  top.clk = 0;
  top.eval();

  for (int round = 0; round < 20; ++round) {
    for (const Violation& violation : kViolations) {
      // Legal traffic, with reset noise, fires nothing
      uint64_t before = bench.assertion_failures();
      stream.reset(3);
      for (int step = 0; step < kLegalCycles; ++step) stream.cycle(0.5);
      bench.check(bench.assertion_failures() == before, "legal traffic before '%s' failed %llu",
                  violation.name,
                  static_cast<unsigned long long>(bench.assertion_failures() - before));

      // Stall a beat, then break the rule in the next cycle
      do {
        stream.cycle(0.0);
      } while (!stream.stalled());
      before = bench.assertion_failures();
      stream.cycle(0.0, violation.apply);
      stream.cycle(0.0);
      bench.check(bench.assertion_failures() > before, "'%s' was not reported", violation.name);
    }
    bench.progress("legal traffic and violations");
  }

  top.final();
  return bench.finish(200);
}
