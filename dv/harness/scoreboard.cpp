// Scoreboard around the transaction model

#include "scoreboard.h"

#include <algorithm>
#include <cstdio>

namespace tb {

Scoreboard::Scoreboard(const hmd::ModelConfig& config) : model_(config) {}

void Scoreboard::end_cycle(uint64_t cycle) {
  std::stable_sort(cycle_events_.begin(), cycle_events_.end(), [](const Event& a, const Event& b) {
    if (a.kind != b.kind) return int(a.kind) < int(b.kind);
    return (a.kind == EventKind::kInput || a.kind == EventKind::kReady) && a.port < b.port;
  });
  queue_.insert(queue_.end(), cycle_events_.begin(), cycle_events_.end());
  cycle_events_.clear();
  flush();
  if (queue_.empty()) model_.refresh(cycle);
}

bool Scoreboard::blocked() const {
  return !queue_.empty() && queue_.front().kind == EventKind::kWrite && queue_.front().op->push &&
         queue_.front().op->push_reason < 0;
}

void Scoreboard::resolve_push(const OpPtr& op, int reason) {
  op->push_reason = reason;
  flush();
}

// A reset cut the read-back of a push short. The block forgets the push, so
// the model need not hear it.
void Scoreboard::drop_unresolved() {
  queue_.erase(std::remove_if(queue_.begin(), queue_.end(),
                              [](const Event& event) {
                                return event.kind == EventKind::kWrite && event.op->push &&
                                       event.op->push_reason < 0;
                              }),
               queue_.end());
  flush();
}

void Scoreboard::flush() {
  while (!queue_.empty() && !blocked()) {
    Event event = queue_.front();
    queue_.pop_front();
    process(event);
  }
}

void Scoreboard::process(const Event& event) {
  switch (event.kind) {
    case EventKind::kReset:
      model_.reset(event.cycle);
      break;
    case EventKind::kWrite: {
      const AxilOp& op = *event.op;
      event.op->expected_resp =
          model_.write(event.cycle, op.addr, op.data, op.strb, op.push ? op.push_reason : -1);
      check_bresp(event.op, event.cycle);
      break;
    }
    case EventKind::kReady:
      model_.ready(event.cycle, event.port);
      break;
    case EventKind::kInput: {
      model_.input(event.cycle, event.port, event.beat);
      inputs_taken_++;
      break;
    }
    case EventKind::kOutput:
      model_.output(event.cycle, event.port, event.beat);
      outputs_checked_++;
      break;
    case EventKind::kRead:
      model_.read(event.cycle, event.op->addr, event.op->rdata, event.op->resp);
      reads_checked_++;
      break;
    case EventKind::kIrq:
      if (!model_.irq_allowed(event.cycle, event.level)) {
        harness_error(event.cycle, std::string("irq is ") + (event.level ? "high" : "low") +
                                       ", which the interrupt state does not allow");
      }
      break;
    case EventKind::kSettle:
      model_.settle(event.cycle);
      break;
  }
  report_new_errors();
}

void Scoreboard::check_bresp(const OpPtr& op, uint64_t cycle) {
  if (op->resp_checked || op->resp < 0 || op->expected_resp < 0) return;
  op->resp_checked = true;
  if (op->resp != op->expected_resp) {
    char text[96];
    std::snprintf(text, sizeof(text), "write of 0x%03x answered BRESP %d, expected %d", op->addr, op->resp,
                  op->expected_resp);
    harness_error(cycle, text);
  }
}

void Scoreboard::harness_error(uint64_t cycle, const std::string& text) {
  harness_errors_++;
  if (errors() <= kErrorsPrinted) {
    std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, text.c_str());
  }
}

void Scoreboard::report_new_errors() {
  const std::vector<std::string>& list = model_.errors();
  while (reported_ < int(list.size())) {
    if (errors() <= kErrorsPrinted) std::printf("ERROR model: %s\n", list[reported_].c_str());
    reported_++;
  }
}

}  // namespace tb
