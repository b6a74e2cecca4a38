// AXI4-Stream sources and sinks

#ifndef TB_AXIS_BFM_H
#define TB_AXIS_BFM_H

#include <cstdint>
#include <deque>
#include <string>
#include <utility>
#include <vector>

#include "stimulus.h"

namespace tb {

// Values on one stream port for one cycle
struct StreamSignals {
  bool tvalid = false;
  bool tready = false;
  hmd::Beat beat;
};

// Input port driver. A beat once offered is held until it is taken, and the
// gap probability applies only between beats.
class StreamSource {
 public:
  StreamSource(Rng* rng, const char* name) : rng_(rng), name_(name) {}

  void set_gap(double probability) { gap_ = probability; }
  double gap() const { return gap_; }

  void push(const hmd::Beat& beat) { queue_.push_back(beat); }
  void push(const std::vector<hmd::Beat>& beats) { queue_.insert(queue_.end(), beats.begin(), beats.end()); }

  void drive(StreamSignals* pins);
  bool sample(const StreamSignals& pins, hmd::Beat* taken);

  void clear();
  size_t pending() const { return queue_.size(); }
  bool holds(int tag) const;
  bool offering() const { return valid_; }
  const char* name() const { return name_; }
  uint64_t taken() const { return taken_; }

 private:
  Rng* rng_;
  const char* name_;
  std::deque<hmd::Beat> queue_;
  double gap_ = 0.0;
  bool valid_ = false;
  uint64_t taken_ = 0;
};

// Output port receiver with random TREADY and a check of the hold rule
class StreamSink {
 public:
  StreamSink(Rng* rng, const char* name) : rng_(rng), name_(name) {}

  void set_ready(double probability) { ready_ = probability; }
  double ready() const { return ready_; }

  void drive(StreamSignals* pins);
  bool sample(const StreamSignals& pins, hmd::Beat* taken, std::vector<std::string>* violations);

  void clear();
  const char* name() const { return name_; }
  uint64_t taken() const { return taken_; }

 private:
  Rng* rng_;
  const char* name_;
  double ready_ = 1.0;
  bool ready_now_ = false;
  bool waiting_ = false;
  hmd::Beat waiting_beat_;
  uint64_t taken_ = 0;
};

// One host thread that writes estimates and samples in a fixed order. The
// next beat is offered only after the previous one was taken.
class SerialHost {
 public:
  void push(int port, const hmd::Beat& beat) { queue_.emplace_back(port, beat); }
  bool empty() const { return queue_.empty() && !busy_; }
  size_t pending() const { return queue_.size() + (busy_ ? 1 : 0); }
  void clear();

  // Hands the next beat to its port's source once the last one was taken
  void feed(StreamSource* sources[]);
  void taken(int port);

 private:
  std::deque<std::pair<int, hmd::Beat>> queue_;
  bool busy_ = false;
  int busy_port_ = -1;
};

}  // namespace tb

#endif
