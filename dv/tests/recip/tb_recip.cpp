// Reciprocal unit testbench

#include <cmath>
#include <deque>

#include "../prim_common/prim_tb.h"
#include "Vhmd_recip.h"
#include "hmd_arith.h"

namespace {

constexpr int kClients = 2;
constexpr int kChol = 0;
constexpr int kDemap = 1;
constexpr int kRandomValues = 240000;
constexpr int kSparseValues = 20000;
constexpr int kMsePoints = 1000000;
constexpr double kRecipLimitDb = -78.0;
constexpr double kIsqrtLimitDb = -82.0;
constexpr int kMseExp = 15;
constexpr int kDrainCycles = 64;
constexpr uint64_t kNotEntered = ~uint64_t{0};

const char* const kClientName[kClients] = {"chol", "demap"};

struct Request {
  uint32_t value;
  bool measure;
};

struct Pending {
  uint32_t value;
  uint8_t tag;
  bool measure;
  uint64_t cycle;
};

struct Mse {
  long double recip = 0;
  long double isqrt = 0;
  uint64_t count = 0;
};

double to_db(long double sum, uint64_t count) {
  return 10.0 * std::log10(static_cast<double>(sum / count));
}

class RecipBench {
 public:
  RecipBench(int argc, char** argv) : bench_(argc, argv), top_(bench_.context()) {}

  PrimBench& bench() { return bench_; }

  void reset() {
    top_.rst_n = 0;
    top_.chol_req_valid = 0;
    top_.demap_req_valid = 0;
    for (int cycle = 0; cycle < 4; ++cycle) bench_.tick(top_);
    top_.rst_n = 1;
  }

  // Send every request of both queues with the given request rates, then
  // let the pipeline drain.
  void run(const char* phase, std::deque<Request> chol, std::deque<Request> demap,
           double chol_rate, double demap_rate) {
    std::deque<Request>* queue[kClients] = {&chol, &demap};
    const double rate[kClients] = {chol_rate, demap_rate};
    const uint64_t requests = chol.size() + demap.size();
    uint64_t sent = 0;
    uint64_t next_report = 100000;

    while (!chol.empty() || !demap.empty() || holding_ || waiting_) {
      // Present requests
      bool valid[kClients] = {false, false};
      for (int client = 0; client < kClients; ++client) {
        if (client == kDemap && holding_) {
          valid[client] = true;
        } else if (!queue[client]->empty() && bench_.chance(rate[client])) {
          present(client, queue[client]->front());
          queue[client]->pop_front();
          valid[client] = true;
        }
      }
      top_.chol_req_valid = valid[kChol];
      top_.demap_req_valid = valid[kDemap];
      top_.eval();

      // Arbitration
      // A demap request taken beside a Cholesky request waits in the unit and
      // goes in at the next cycle without one, with its ready low meanwhile.
      bench_.check(top_.chol_req_ready == 1, "chol_req_ready low");
      bench_.check(top_.demap_req_ready == !waiting_, "demap_req_ready %d with a request %s",
                   top_.demap_req_ready, waiting_ ? "waiting" : "not waiting");
      if (valid[kChol] && (valid[kDemap] || waiting_)) ++contention_;
      if (valid[kChol]) {
        accept(kChol, true);
        ++sent;
      }
      if (waiting_ && !valid[kChol]) {
        expected_[kDemap].back().cycle = bench_.cycle();
        waiting_ = false;
      }
      if (valid[kDemap] && top_.demap_req_ready) {
        accept(kDemap, !valid[kChol]);
        waiting_ = valid[kChol];
        holding_ = false;
        ++sent;
      } else {
        holding_ = valid[kDemap];
      }

      step();
      if (sent >= next_report) {
        bench_.progress(phase);
        next_report += 100000;
      }
    }

    top_.chol_req_valid = 0;
    top_.demap_req_valid = 0;
    for (int cycle = 0; cycle < kDrainCycles; ++cycle) step();
    for (int client = 0; client < kClients; ++client) {
      bench_.check(expected_[client].empty(), "%s: %zu responses missing after %s",
                   kClientName[client], expected_[client].size(), phase);
      expected_[client].clear();
    }
    std::printf("[recip] %s: %llu requests\n", phase, static_cast<unsigned long long>(requests));
    bench_.progress(phase);
  }

  // Reset with requests in flight. None of them may come out afterwards.
  void reset_in_flight() {
    for (int cycle = 0; cycle < 6; ++cycle) {
      top_.chol_req_valid = 1;
      top_.chol_req_value = static_cast<uint32_t>(bench_.uniform(1, 0xFFFFFFFFu));
      top_.chol_req_tag = static_cast<uint8_t>(bench_.uniform(0, 255));
      top_.demap_req_valid = 1;
      step();
    }
    top_.chol_req_valid = 0;
    top_.demap_req_valid = 0;
    top_.rst_n = 0;
    for (int cycle = 0; cycle < 2; ++cycle) bench_.tick(top_);
    top_.rst_n = 1;
    expected_[kChol].clear();
    expected_[kDemap].clear();
    waiting_ = false;
    for (int cycle = 0; cycle < kDrainCycles; ++cycle) step();
    bench_.progress("reset in flight");
  }

  uint64_t contention() const { return contention_; }
  int latency() const { return latency_; }
  const Mse& mse() const { return mse_; }

 private:
  void present(int client, const Request& request) {
    const uint8_t tag = static_cast<uint8_t>(bench_.uniform(0, 255));
    if (client == kChol) {
      top_.chol_req_value = request.value;
      top_.chol_req_tag = tag;
    } else {
      top_.demap_req_value = request.value;
      top_.demap_req_tag = tag;
    }
    measure_[client] = request.measure;
  }

  // Expect a response for a request taken this cycle. The latency is counted
  // from the cycle the request goes into the pipeline, which for a waiting
  // demap request is filled in later.
  void accept(int client, bool enters) {
    const uint32_t value = client == kChol ? top_.chol_req_value : top_.demap_req_value;
    const uint8_t tag = client == kChol ? top_.chol_req_tag : top_.demap_req_tag;
    expected_[client].push_back({value, tag, measure_[client], enters ? bench_.cycle() : kNotEntered});
  }

  // Clock once and check the responses
  void step() {
    top_.eval();
    bench_.tick(top_);
    const bool valid[kClients] = {top_.chol_rsp_valid != 0, top_.demap_rsp_valid != 0};
    bench_.check(!(valid[kChol] && valid[kDemap]), "both response valids high");
    for (int client = 0; client < kClients; ++client) {
      if (!valid[client]) continue;
      if (expected_[client].empty()) {
        bench_.check(false, "%s: response without a request", kClientName[client]);
        continue;
      }
      const Pending request = expected_[client].front();
      expected_[client].pop_front();
      compare(client, request);
    }
  }

  void compare(int client, const Pending& request) {
    const hmd::RecipOut want = hmd::recip(request.value);
    bench_.check(request.cycle != kNotEntered, "%s: response for a request still waiting",
                 kClientName[client]);
    const int latency = static_cast<int>(bench_.cycle() - request.cycle);
    if (latency_ == 0) latency_ = latency;
    bench_.check(latency == latency_, "%s: latency %d, earlier %d", kClientName[client], latency,
                 latency_);
    bench_.check(top_.rsp_tag == request.tag, "%s: tag 0x%02x, expected 0x%02x",
                 kClientName[client], top_.rsp_tag, request.tag);
    const bool match = top_.rsp_exp == static_cast<uint32_t>(want.k) && top_.rsp_recip == want.mr &&
                       top_.rsp_isqrt == want.ms && (top_.rsp_zero != 0) == want.zero;
    bench_.check(match, "%s: v=%u gives k=%u mr=%u ms=%u zero=%u, expected k=%d mr=%u ms=%u zero=%d",
                 kClientName[client], request.value, top_.rsp_exp, top_.rsp_recip, top_.rsp_isqrt,
                 top_.rsp_zero, want.k, want.mr, want.ms, want.zero);

    // Error of the mantissas in the normalized domain
    if (request.measure) {
      bench_.check(top_.rsp_exp == kMseExp, "v=%u measured at k=%u", request.value, top_.rsp_exp);
      const long double x = std::ldexp(static_cast<long double>(request.value), -2 * kMseExp);
      const long double recip = std::ldexp(static_cast<long double>(top_.rsp_recip), -22);
      const long double isqrt = std::ldexp(static_cast<long double>(top_.rsp_isqrt), -22);
      const long double recip_error = recip - 1.0L / x;
      const long double isqrt_error = isqrt - 1.0L / std::sqrt(x);
      mse_.recip += recip_error * recip_error;
      mse_.isqrt += isqrt_error * isqrt_error;
      ++mse_.count;
    }
  }

  PrimBench bench_;
  Vhmd_recip top_;
  std::deque<Pending> expected_[kClients];
  bool measure_[kClients] = {false, false};
  bool holding_ = false;
  bool waiting_ = false;
  uint64_t contention_ = 0;
  int latency_ = 0;
  Mse mse_;
};

// Inputs at the normalization and segment boundaries
std::vector<uint32_t> directed_values() {
  std::vector<uint64_t> values = {0, 1, 2, 3, 4, 5, 0xFFFFFFFFull, 0xFFFFFFFEull, 0x80000000ull,
                                  0x7FFFFFFFull, 0xAAAAAAAAull, 0x55555555ull};

  // Powers of two and their neighbours
  for (int bit = 0; bit < 32; ++bit) {
    const uint64_t power = uint64_t{1} << bit;
    values.insert(values.end(), {power - 1, power, power + 1});
  }

  // Breakpoints b[0] to b[18] at every exponent, with the inputs on either
  // side of each one and the largest input that truncates onto it
  std::vector<uint64_t> bound = {uint64_t{1} << 21};
  for (int i = 1; i < 18; ++i) {
    bound.push_back((uint64_t{1} << 13) * static_cast<uint64_t>(std::llround(256.0 * std::pow(4.0, i / 18.0))));
  }
  bound.push_back(uint64_t{1} << 23);
  for (int k = 0; k <= 16; ++k) {
    for (const uint64_t point : bound) {
      for (const int64_t delta : {-2, -1, 0, 1, 2}) {
        const uint64_t xi = point + delta;
        const uint64_t scaled = xi << (2 * k);
        const uint64_t floor_value = scaled >> 22;
        values.insert(values.end(), {floor_value - 1, floor_value, floor_value + 1});
        if (2 * k > 22) values.push_back(floor_value + (uint64_t{1} << (2 * k - 22)) - 1);
      }
    }
  }

  std::vector<uint32_t> result;
  for (const uint64_t value : values) {
    if (value <= 0xFFFFFFFFull) result.push_back(static_cast<uint32_t>(value));
  }
  return result;
}

// Log-uniform over [1, 2^32)
uint32_t log_uniform(PrimBench& bench) {
  const long double exponent = std::ldexp(static_cast<long double>(bench.uniform(0, (uint64_t{1} << 53) - 1)), -53) * 32.0L;
  const long double value = std::floor(std::pow(2.0L, exponent));
  return value >= 4294967295.0L ? 0xFFFFFFFFu : static_cast<uint32_t>(value);
}

// Split the inputs between the two clients at random
void deal(PrimBench& bench, const std::vector<Request>& requests, std::deque<Request>& chol,
          std::deque<Request>& demap) {
  for (const Request& request : requests) {
    (bench.chance(0.5) ? chol : demap).push_back(request);
  }
}

}  // namespace

int main(int argc, char** argv) {
  RecipBench test(argc, argv);
  PrimBench& bench = test.bench();
  test.reset();

  // Directed inputs
  {
    std::vector<Request> requests;
    for (const uint32_t value : directed_values()) requests.push_back({value, false});
    std::deque<Request> chol, demap;
    deal(bench, requests, chol, demap);
    test.run("directed", chol, demap, 0.5, 0.6);
  }

  // Random inputs, both clients busy
  {
    std::vector<Request> requests;
    for (int index = 0; index < kRandomValues; ++index) {
      const uint32_t value = bench.chance(0.9) ? log_uniform(bench) : static_cast<uint32_t>(bench.uniform(0, 0xFFFFFFFFu));
      requests.push_back({value, false});
    }
    std::deque<Request> chol, demap;
    deal(bench, requests, chol, demap);
    test.run("random", chol, demap, 0.7, 0.8);
  }

  // Random inputs, sparse requests
  {
    std::vector<Request> requests;
    for (int index = 0; index < kSparseValues; ++index) requests.push_back({log_uniform(bench), false});
    std::deque<Request> chol, demap;
    deal(bench, requests, chol, demap);
    test.run("sparse", chol, demap, 0.1, 0.15);
  }

  test.reset_in_flight();

  // Accuracy over x in (0.5, 2], sent as v = x * 4^15
  {
    std::vector<Request> requests;
    const uint64_t low = uint64_t{1} << (2 * kMseExp - 1);
    const uint64_t high = uint64_t{1} << (2 * kMseExp + 1);
    for (int index = 0; index < kMsePoints; ++index) {
      requests.push_back({static_cast<uint32_t>(bench.uniform(low + 1, high)), true});
    }
    std::deque<Request> chol, demap;
    deal(bench, requests, chol, demap);
    test.run("accuracy", chol, demap, 0.5, 0.95);
  }

  // Accuracy limits
  const Mse& mse = test.mse();
  const double recip_db = to_db(mse.recip, mse.count);
  const double isqrt_db = to_db(mse.isqrt, mse.count);
  std::printf("[recip] latency %d cycles, %llu cycles with both clients requesting\n", test.latency(),
              static_cast<unsigned long long>(test.contention()));
  std::printf("[recip] reciprocal MSE %.2f dB (limit %.0f dB) over %llu points\n", recip_db, kRecipLimitDb,
              static_cast<unsigned long long>(mse.count));
  std::printf("[recip] inverse square root MSE %.2f dB (limit %.0f dB)\n", isqrt_db, kIsqrtLimitDb);
  bench.check(mse.count == kMsePoints, "%llu accuracy points measured", static_cast<unsigned long long>(mse.count));
  bench.check(recip_db <= kRecipLimitDb, "reciprocal MSE %.2f dB above the limit", recip_db);
  bench.check(isqrt_db <= kIsqrtLimitDb, "inverse square root MSE %.2f dB above the limit", isqrt_db);
  bench.check(test.contention() > 1000, "only %llu cycles with both clients requesting",
              static_cast<unsigned long long>(test.contention()));

  return bench.finish(1000000);
}
