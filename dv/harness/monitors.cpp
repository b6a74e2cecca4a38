// Throughput, latency and job-boundary monitors

#include "monitors.h"

#include <algorithm>
#include <cstdio>

namespace tb {

void Monitors::estimates_start(int serial, int group, uint64_t cycle) {
  starts_[{serial, group}] = cycle;
}

void Monitors::estimates_done(int serial, int group, uint64_t cycle) {
  estimates_[{serial, group}] = cycle;
}

void Monitors::output_beat(int serial, const std::string& job, int group, bool element_end, uint64_t cycle) {
  // Latency from the group's last estimate to its first output beat
  const std::pair<int, int> key{serial, group};
  if (!seen_[key]) {
    seen_[key] = true;
    auto found = estimates_.find(key);
    if (found != estimates_.end()) {
      latencies_.push_back(Latency{serial, group, cycle - found->second, starts_[key], found->second});
      estimates_.erase(found);
      starts_.erase(key);
    }
  }

  // Gap on the port where one job's output follows another's
  if (any_ && serial != last_serial_) {
    boundaries_.push_back(Boundary{last_job_, job, cycle - last_beat_ - 1});
  }

  // Elements over the window
  if (!any_) first_beat_ = cycle;
  any_ = true;
  last_beat_ = cycle;
  last_serial_ = serial;
  last_job_ = job;
  if (element_end) elements_++;
}

void Monitors::restart() {
  estimates_.clear();
  starts_.clear();
  latencies_.clear();
  seen_.clear();
  elements_ = 0;
  any_ = false;
  last_serial_ = -1;
  boundaries_.clear();
}

uint64_t Monitors::latency_max() const {
  uint64_t worst = 0;
  for (const Latency& entry : latencies_) worst = std::max(worst, entry.cycles);
  return worst;
}

double Monitors::latency_mean() const {
  if (latencies_.empty()) return 0.0;
  double sum = 0.0;
  for (const Latency& entry : latencies_) sum += double(entry.cycles);
  return sum / double(latencies_.size());
}

double Monitors::cycles_per_element() const {
  if (elements_ == 0) return 0.0;
  return double(last_beat_ - first_beat_ + 1) / double(elements_);
}

void Monitors::print_latency(const char* title, bool groups) const {
  std::printf("%s: %zu groups, latency mean %.1f, max %llu cycles\n", title, latencies_.size(), latency_mean(),
              (unsigned long long)latency_max());
  if (!groups) return;
  std::printf("  %6s %6s %15s %14s %14s %8s\n", "job", "group", "first estimate", "last estimate",
              "first output", "latency");
  for (const Latency& entry : latencies_) {
    std::printf("  %6d %6d %15llu %14llu %14llu %8llu\n", entry.serial, entry.group,
                (unsigned long long)entry.first_estimate, (unsigned long long)entry.estimates,
                (unsigned long long)(entry.estimates + entry.cycles), (unsigned long long)entry.cycles);
  }
}

void Monitors::print_throughput(const char* title) const {
  const double cycles = cycles_per_element();
  std::printf("%s: %llu elements in %llu cycles, %.3f cycles per element (%.1f M elements/s at 575 MHz)\n", title,
              (unsigned long long)elements_, (unsigned long long)(elements_ ? last_beat_ - first_beat_ + 1 : 0),
              cycles, cycles > 0.0 ? 575.0 / cycles : 0.0);
}

void Monitors::print_boundaries(const char* title) const {
  std::printf("%s\n", title);
  std::printf("  %-44s %-44s %10s\n", "outgoing job", "incoming job", "gap");
  for (const Boundary& entry : boundaries_) {
    std::printf("  %-44s %-44s %10llu\n", entry.from.c_str(), entry.to.c_str(), (unsigned long long)entry.gap);
  }
}

}  // namespace tb
