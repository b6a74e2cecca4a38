// Primitive testbench support

#ifndef PRIM_TB_H
#define PRIM_TB_H

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

class PrimBench {
 public:
  PrimBench(int argc, char** argv) {
    const std::string path = argv[0];
    name_ = path.substr(path.find_last_of('/') + 1);
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(true);
    const char* match = context_->commandArgsPlusMatch("seed=");
    seed_ = (match && *match) ? std::strtoull(match + 6, nullptr, 10) : 1;
    rng_.seed(seed_);
    std::printf("[%s] seed %llu\n", name_.c_str(), static_cast<unsigned long long>(seed_));
  }

  VerilatedContext* context() { return context_.get(); }

  // Random stimulus
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

  uint64_t uniform(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng_);
  }

  // Draw a signed value of the given width, with the extremes and zero
  // weighted up because they are where width errors show.
  int64_t signed_value(int width) {
    const int64_t low = -(int64_t{1} << (width - 1));
    const int64_t high = (int64_t{1} << (width - 1)) - 1;
    switch (uniform(0, 7)) {
      case 0:
        return low;
      case 1:
        return high;
      case 2:
        return 0;
      default:
        return std::uniform_int_distribution<int64_t>(low, high)(rng_);
    }
  }

  // Checks
  void check(bool ok, const char* format, ...) {
    ++checks_;
    if (ok) return;
    if (++errors_ <= kMaxReported) {
      std::va_list args;
      va_start(args, format);
      std::printf("[%s] ERROR cycle %llu: ", name_.c_str(),
                  static_cast<unsigned long long>(cycle_));
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
  }

  uint64_t errors() const { return errors_; }

  // Let failed assertions be counted instead of ending the run, for
  // testbenches that drive a checker with deliberate violations
  void count_assertion_failures() { context_->errorLimit(1 << 30); }

  uint64_t assertion_failures() const { return context_->errorCount(); }

  // Time
  uint64_t cycle() const { return cycle_; }

  // Take one rising and one falling clock edge
  template <typename Top>
  void tick(Top& top) {
    top.clk = 1;
    top.eval();
    context_->timeInc(1);
    top.clk = 0;
    top.eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void progress(const char* phase) {
    std::printf("[%s] cycle %llu, %s, %llu checks, %llu errors\n", name_.c_str(),
                static_cast<unsigned long long>(cycle_), phase,
                static_cast<unsigned long long>(checks_), static_cast<unsigned long long>(errors_));
    std::fflush(stdout);
  }

  int finish(uint64_t minimum_checks) {
    if (checks_ < minimum_checks) {
      std::printf("[%s] ERROR only %llu checks made, expected at least %llu\n", name_.c_str(),
                  static_cast<unsigned long long>(checks_),
                  static_cast<unsigned long long>(minimum_checks));
      ++errors_;
    }
    std::printf("[%s] %s: %llu checks, %llu errors\n", name_.c_str(), errors_ ? "FAIL" : "PASS",
                static_cast<unsigned long long>(checks_), static_cast<unsigned long long>(errors_));
    return errors_ ? 1 : 0;
  }

 private:
  static constexpr uint64_t kMaxReported = 20;
  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::mt19937_64 rng_;
  uint64_t seed_ = 1;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t errors_ = 0;
};

// Sign-extend the low width bits of a port value
inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  const uint64_t mask = (width == 64) ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  value &= mask;
  return static_cast<int64_t>((value ^ sign) - sign);
}

// Pack fields of equal width into a port of any size
template <typename Port>
void pack_fields(Port& port, const std::vector<int64_t>& fields, int width) {
  std::vector<uint32_t> words((fields.size() * width + 31) / 32 + 2, 0);
  for (size_t index = 0; index < fields.size(); ++index) {
    const uint64_t value = static_cast<uint64_t>(fields[index]);
    for (int bit = 0; bit < width; ++bit) {
      if ((value >> bit) & 1) {
        const size_t position = index * width + bit;
        words[position / 32] |= uint32_t{1} << (position % 32);
      }
    }
  }
  if constexpr (std::is_integral<Port>::value) {
    port = static_cast<Port>(words[0] | (static_cast<uint64_t>(words[1]) << 32));
  } else {
    for (size_t word = 0; word < Port::Words; ++word) port[word] = words[word];
  }
}

#endif
