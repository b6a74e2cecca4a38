// AXI4-Stream sources and sinks

#include "axis_bfm.h"

namespace tb {

void StreamSource::drive(StreamSignals* pins) {
  if (!valid_ && !queue_.empty() && !chance(*rng_, gap_)) valid_ = true;
  pins->tvalid = valid_;
  if (valid_) pins->beat = queue_.front();
}

bool StreamSource::sample(const StreamSignals& pins, hmd::Beat* taken) {
  if (!valid_ || !pins.tready) return false;
  *taken = queue_.front();
  queue_.pop_front();
  valid_ = false;
  taken_++;
  return true;
}

bool StreamSource::holds(int tag) const {
  for (const hmd::Beat& beat : queue_) {
    if (int(beat.user & 0xFF) == tag) return true;
  }
  return false;
}

void StreamSource::clear() {
  queue_.clear();
  valid_ = false;
}

void StreamSink::drive(StreamSignals* pins) {
  ready_now_ = ready_ >= 1.0 || chance(*rng_, ready_);
  pins->tready = ready_now_;
}

bool StreamSink::sample(const StreamSignals& pins, hmd::Beat* taken, std::vector<std::string>* violations) {
  if (waiting_) {
    if (!pins.tvalid) {
      violations->push_back(std::string(name_) + " TVALID dropped before TREADY");
    } else if (!(pins.beat == waiting_beat_)) {
      violations->push_back(std::string(name_) + " beat changed while TVALID waited for TREADY");
    }
  }
  waiting_ = pins.tvalid && !ready_now_;
  if (waiting_) waiting_beat_ = pins.beat;
  if (!pins.tvalid || !ready_now_) return false;
  *taken = pins.beat;
  taken_++;
  return true;
}

void StreamSink::clear() {
  waiting_ = false;
}

void SerialHost::clear() {
  queue_.clear();
  busy_ = false;
}

void SerialHost::feed(StreamSource* sources[]) {
  if (busy_ || queue_.empty()) return;
  busy_port_ = queue_.front().first;
  sources[busy_port_]->push(queue_.front().second);
  queue_.pop_front();
  busy_ = true;
}

void SerialHost::taken(int port) {
  if (busy_ && port == busy_port_) busy_ = false;
}

}  // namespace tb
