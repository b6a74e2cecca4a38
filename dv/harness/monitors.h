// Throughput, latency and job-boundary monitors

#ifndef TB_MONITORS_H
#define TB_MONITORS_H

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

namespace tb {

class Monitors {
 public:
  // First and last estimate beats of a group taken by the CE port
  void estimates_start(int serial, int group, uint64_t cycle);
  void estimates_done(int serial, int group, uint64_t cycle);

  // Data beat on the LLR port; element_end marks the last beat of an element
  void output_beat(int serial, const std::string& job, int group, bool element_end, uint64_t cycle);

  // Forget what was measured so far, to time a new phase
  void restart();

  struct Latency {
    int serial = 0;
    int group = 0;
    uint64_t cycles = 0;
    uint64_t first_estimate = 0;
    uint64_t estimates = 0;     // cycle of the last estimate beat
  };
  const std::vector<Latency>& latencies() const { return latencies_; }
  uint64_t latency_max() const;
  double latency_mean() const;

  uint64_t elements() const { return elements_; }
  uint64_t first_beat() const { return first_beat_; }
  uint64_t last_beat() const { return last_beat_; }
  double cycles_per_element() const;

  struct Boundary {
    std::string from;
    std::string to;
    uint64_t gap = 0;
  };
  const std::vector<Boundary>& boundaries() const { return boundaries_; }

  void print_latency(const char* title, bool groups = false) const;
  void print_throughput(const char* title) const;
  void print_boundaries(const char* title) const;

 private:
  std::map<std::pair<int, int>, uint64_t> estimates_;
  std::map<std::pair<int, int>, uint64_t> starts_;
  std::vector<Latency> latencies_;
  std::map<std::pair<int, int>, bool> seen_;
  uint64_t elements_ = 0;
  uint64_t first_beat_ = 0;
  uint64_t last_beat_ = 0;
  bool any_ = false;
  int last_serial_ = -1;
  std::string last_job_;
  std::vector<Boundary> boundaries_;
};

}  // namespace tb

#endif
