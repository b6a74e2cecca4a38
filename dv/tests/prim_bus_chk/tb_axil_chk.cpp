// AXI4-Lite checker testbench

#include <functional>

#include "../prim_common/prim_tb.h"
#include "Vdut.h"

namespace {

constexpr int kLegalCycles = 400;

enum Channel { kNone, kAw, kW, kB, kAr, kR };

struct Ready {
  double aw = 0.5;
  double w = 0.5;
  double b = 0.6;
  double ar = 0.5;
  double r = 0.6;
};

struct Violation {
  const char* name;
  Channel stall;
  std::function<void(Vdut&)> apply;
};

const Violation kViolations[] = {
    {"awvalid dropped", kAw, [](Vdut& top) { top.awvalid = 0; }},
    {"awaddr changed", kAw, [](Vdut& top) { top.awaddr ^= 0x4u; }},
    {"awprot changed", kAw, [](Vdut& top) { top.awprot ^= 0x1u; }},
    {"wvalid dropped", kW, [](Vdut& top) { top.wvalid = 0; }},
    {"wdata changed", kW, [](Vdut& top) { top.wdata ^= 0x100u; }},
    {"wstrb changed", kW, [](Vdut& top) { top.wstrb ^= 0x2u; }},
    {"bvalid dropped", kB, [](Vdut& top) { top.bvalid = 0; }},
    {"bresp changed", kB, [](Vdut& top) { top.bresp ^= 0x2u; }},
    {"bresp EXOKAY", kB, [](Vdut& top) { top.bresp = 1; }},
    {"arvalid dropped", kAr, [](Vdut& top) { top.arvalid = 0; }},
    {"araddr changed", kAr, [](Vdut& top) { top.araddr ^= 0x10u; }},
    {"rvalid dropped", kR, [](Vdut& top) { top.rvalid = 0; }},
    {"rdata changed", kR, [](Vdut& top) { top.rdata ^= 0x1u; }},
    {"rresp EXOKAY", kR, [](Vdut& top) { top.rresp = 1; }},
    {"bvalid unrequested", kNone, [](Vdut& top) { top.bvalid = 1; }},
    {"rvalid unrequested", kNone, [](Vdut& top) { top.rvalid = 1; }},
};

struct Request {
  bool valid = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t extra = 0;  // prot, strobe or response
};

// Legal master and slave on one link
class Link {
  struct State {
    Request aw;
    Request w;
    Request b;
    Request ar;
    Request r;
    int aw_open = 0;
    int w_open = 0;
    int writes_ready = 0;
    int reads_ready = 0;
  };

 public:
  Link(PrimBench& bench, Vdut& top) : bench_(bench), top_(top) {}

  void cycle(const Ready& ready, const std::function<void(Vdut&)>& override_signals = nullptr) {
    // Master offers
    offer(state_.aw, 0.3, 0xfff, 0x7);
    offer(state_.w, 0.3, 0xfff, 0xf);
    offer(state_.ar, 0.3, 0xfff, 0x7);

    // Slave answers accepted requests
    if (!state_.b.valid && state_.writes_ready > 0 && bench_.chance(0.5)) {
      state_.b.valid = true;
      state_.b.extra = response();
      --state_.writes_ready;
    }
    if (!state_.r.valid && state_.reads_ready > 0 && bench_.chance(0.5)) {
      state_.r.valid = true;
      state_.r.data = static_cast<uint32_t>(bench_.uniform(0, 0xffffffffu));
      state_.r.extra = response();
      --state_.reads_ready;
    }

    top_.awvalid = state_.aw.valid;
    top_.awaddr = state_.aw.address;
    top_.awprot = state_.aw.extra;
    top_.awready = bench_.chance(ready.aw);
    top_.wvalid = state_.w.valid;
    top_.wdata = state_.w.data;
    top_.wstrb = state_.w.extra;
    top_.wready = bench_.chance(ready.w);
    top_.bvalid = state_.b.valid;
    top_.bresp = state_.b.extra;
    top_.bready = bench_.chance(ready.b);
    top_.arvalid = state_.ar.valid;
    top_.araddr = state_.ar.address;
    top_.arprot = state_.ar.extra;
    top_.arready = bench_.chance(ready.ar);
    top_.rvalid = state_.r.valid;
    top_.rdata = state_.r.data;
    top_.rresp = state_.r.extra;
    top_.rready = bench_.chance(ready.r);
    if (override_signals) override_signals(top_);
    top_.eval();

    const bool aw_fire = state_.aw.valid && top_.awready;
    const bool w_fire = state_.w.valid && top_.wready;
    const bool b_fire = state_.b.valid && top_.bready;
    const bool ar_fire = state_.ar.valid && top_.arready;
    const bool r_fire = state_.r.valid && top_.rready;
    bench_.tick(top_);

    if (!top_.rst_n) {
      state_ = State{};
      return;
    }
    if (aw_fire) state_.aw.valid = false;
    if (w_fire) state_.w.valid = false;
    if (b_fire) state_.b.valid = false;
    if (ar_fire) state_.ar.valid = false;
    if (r_fire) state_.r.valid = false;
    state_.aw_open += aw_fire;
    state_.w_open += w_fire;
    state_.reads_ready += ar_fire;
    while (state_.aw_open > 0 && state_.w_open > 0) {
      --state_.aw_open;
      --state_.w_open;
      ++state_.writes_ready;
    }
  }

  bool pending(Channel channel) const {
    switch (channel) {
      case kAw:
        return state_.aw.valid;
      case kW:
        return state_.w.valid;
      case kB:
        return state_.b.valid;
      case kAr:
        return state_.ar.valid;
      case kR:
        return state_.r.valid;
      default:
        return true;
    }
  }

 private:
  void offer(Request& request, double probability, uint32_t address_mask, uint32_t extra_mask) {
    if (request.valid || !bench_.chance(probability)) return;
    request.valid = true;
    request.address = static_cast<uint32_t>(bench_.uniform(0, address_mask));
    request.data = static_cast<uint32_t>(bench_.uniform(0, 0xffffffffu));
    request.extra = static_cast<uint32_t>(bench_.uniform(0, extra_mask));
  }

  // OKAY, SLVERR or DECERR
  uint32_t response() {
    static const uint32_t kCodes[] = {0, 0, 2, 3};
    return kCodes[bench_.uniform(0, 3)];
  }

  PrimBench& bench_;
  Vdut& top_;
  State state_;
};

}  // namespace

int main(int argc, char** argv) {
  PrimBench bench(argc, argv);
  Vdut top(bench.context());
  Link link(bench, top);
  const Ready normal;
  bench.count_assertion_failures();
  std::printf("Each round breaks every rule once, so the assertion failures below are expected.\n");

  top.clk = 0;
  top.eval();

  for (int round = 0; round < 10; ++round) {
    for (const Violation& violation : kViolations) {
      // Reset, with random levels on the valids, then legal traffic
      uint64_t before = bench.assertion_failures();
      top.rst_n = 0;
      for (int step = 0; step < 3; ++step) {
        link.cycle(normal, [&bench](Vdut& dut) {
          dut.bvalid = bench.chance(0.5);
          dut.rvalid = bench.chance(0.5);
          dut.bresp = 1;
        });
      }
      top.rst_n = 1;
      if (violation.stall != kNone) {
        for (int step = 0; step < kLegalCycles; ++step) link.cycle(normal);
      }
      bench.check(bench.assertion_failures() == before, "legal traffic before '%s' failed %llu",
                  violation.name,
                  static_cast<unsigned long long>(bench.assertion_failures() - before));

      // Hold the channel's ready low until it has a transfer waiting
      Ready stalled = normal;
      if (violation.stall == kAw) stalled.aw = 0.0;
      if (violation.stall == kW) stalled.w = 0.0;
      if (violation.stall == kB) stalled.b = 0.0;
      if (violation.stall == kAr) stalled.ar = 0.0;
      if (violation.stall == kR) stalled.r = 0.0;
      int waited = 0;
      while (!link.pending(violation.stall) && waited++ < 1000) link.cycle(stalled);
      bench.check(link.pending(violation.stall), "no transfer to stall for '%s'", violation.name);

      // Break the rule for one cycle
      before = bench.assertion_failures();
      link.cycle(stalled, violation.apply);
      link.cycle(stalled);
      bench.check(bench.assertion_failures() > before, "'%s' was not reported", violation.name);
    }
    bench.progress("legal traffic and violations");
  }

  top.final();
  return bench.finish(400);
}
