// Scoreboard around the transaction model

#ifndef TB_SCOREBOARD_H
#define TB_SCOREBOARD_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "axil_master.h"
#include "hmd_model.h"

namespace tb {

// Kinds in the order the model takes the transfers of one cycle
enum class EventKind {
  kReset = 0,
  kWrite = 1,
  kReady = 2,
  kInput = 3,
  kOutput = 4,
  kRead = 5,
  kIrq = 6,
  kSettle = 7,
};

struct Event {
  uint64_t cycle = 0;
  EventKind kind = EventKind::kSettle;
  int port = 0;
  hmd::Beat beat;
  OpPtr op;
  bool level = false;
};

// Transfers are queued in cycle order and handed to the model. A PUSH write
// holds the queue until its reason has been read back, because the model must
// hear the push before anything that came after it.
class Scoreboard {
 public:
  explicit Scoreboard(const hmd::ModelConfig& config);

  void add(const Event& event) { cycle_events_.push_back(event); }
  void end_cycle(uint64_t cycle);
  void resolve_push(const OpPtr& op, int reason);
  void drop_unresolved();
  void response_arrived(const OpPtr& op, uint64_t cycle) { check_bresp(op, cycle); }

  hmd::Model& model() { return model_; }
  bool blocked() const;
  size_t queued() const { return queue_.size(); }

  // Errors raised by the model, printed as they come
  int model_errors() const { return model_.error_count(); }
  int harness_errors() const { return harness_errors_; }
  void harness_error(uint64_t cycle, const std::string& text);
  int errors() const { return model_errors() + harness_errors_; }

  uint64_t inputs_taken() const { return inputs_taken_; }
  uint64_t outputs_checked() const { return outputs_checked_; }
  uint64_t reads_checked() const { return reads_checked_; }

 private:
  void flush();
  void process(const Event& event);
  void report_new_errors();
  void check_bresp(const OpPtr& op, uint64_t cycle);

  hmd::Model model_;
  std::vector<Event> cycle_events_;
  std::deque<Event> queue_;
  int reported_ = 0;
  int harness_errors_ = 0;
  uint64_t inputs_taken_ = 0;
  uint64_t outputs_checked_ = 0;
  uint64_t reads_checked_ = 0;
};

constexpr int kErrorsPrinted = 12;

}  // namespace tb

#endif
