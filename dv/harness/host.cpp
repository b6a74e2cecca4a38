// Register-level host driver

#include "host.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

constexpr uint64_t kRegisterTimeout = 2000;

uint32_t user_tag(uint32_t user) { return user & 0xFF; }
uint32_t user_group(uint32_t user) { return (user >> hmd::kUserGroupLsb) & 0x3FF; }
bool user_eoj(uint32_t user) { return (user >> hmd::kUserEojBit) & 1; }
bool user_ns(uint32_t user) { return (user >> hmd::kUserNsBit) & 1; }
int user_status(uint32_t user) { return int((user >> hmd::kUserStatusLsb) & 0xF); }

int8_t llr_byte(const hmd::Beat& beat, int index) {
  return int8_t((beat.data[index / 4] >> (8 * (index % 4))) & 0xFF);
}

}  // namespace

Host::Host(Bench* bench) : bench_(bench) {
  bench_->set_observer(this);
  on_reset();
}

// Register access
bool Host::wait_op(const OpPtr& op) {
  const int resets = bench_->resets();
  return bench_->wait_until([&] { return op->done || bench_->resets() != resets; }, kRegisterTimeout,
                            "a register response") &&
         op->done;
}

int Host::write(uint32_t addr, uint32_t data, uint32_t strb) {
  OpPtr op = bench_->axil().write(addr, data, strb);
  if (!wait_op(op)) return -1;
  return op->resp;
}

uint32_t Host::read(uint32_t addr, int* resp) {
  OpPtr op = bench_->axil().read(addr);
  const bool done = wait_op(op);
  if (resp != nullptr) *resp = done ? op->resp : -1;
  if (bench_->options().verbose && addr == hmd::kRegStatus) {
    std::printf("  cycle %llu: STATUS 0x%08x\n", (unsigned long long)op->accept_cycle, op->rdata);
  }
  return op->rdata;
}

void Host::enable(bool on) {
  write(hmd::kRegCtrl, on ? 1 : 0);
}

void Host::enable_irqs(uint32_t causes) {
  write(hmd::kRegIrqEnable, causes);
}

void Host::stage(const JobSpec& spec, bool every_register) {
  std::vector<std::pair<uint32_t, uint32_t>> values = {
      {hmd::kRegDControl, spec.control_word()},
      {hmd::kRegDGroups, uint32_t(spec.groups) & 0x3FF},
      {hmd::kRegDMaskLo, uint32_t(spec.mask)},
      {hmd::kRegDMaskHi, uint32_t(spec.mask >> 32)},
      {hmd::kRegDMod, spec.mod},
      {hmd::kRegDReg, spec.reg},
      {hmd::kRegDJacobi, spec.jacobi_weight & 0xFFFF},
      {hmd::kRegDLlrScale, spec.llr_scale & 0xFFFF},
  };
  for (int i = 0; i < 8; ++i) values.emplace_back(hmd::kRegDPower0 + 4 * uint32_t(i), spec.power[i]);

  // Write what changed, in a random order
  std::shuffle(values.begin(), values.end(), bench_->rng());
  for (const auto& entry : values) {
    auto known = shadow_.find(entry.first);
    if (!every_register && known != shadow_.end() && known->second == entry.second) continue;
    write(entry.first, entry.second);
    shadow_[entry.first] = entry.second;
  }
}

int Host::push(const JobSpec& spec) {
  stage(spec);
  OpPtr op = bench_->axil().write(hmd::kRegPush, 1, uint32_t(uniform_int(bench_->rng(), 1, 15)));
  op->push = true;
  if (!wait_op(op)) return -1;
  int resp = 0;
  const uint32_t value = read(hmd::kRegPush, &resp);
  if (resp < 0) return -1;
  last_reason_ = int(value & 0xF);
  bench_->scoreboard().resolve_push(op, last_reason_);
  return last_reason_;
}

void Host::abort(int tag) {
  write(hmd::kRegAbort, uint32_t(tag & 0xFF));
}

void Host::close_windows(uint32_t ports) {
  write(hmd::kRegWinClose, ports);
}

// Jobs
int Host::free_tag() {
  for (int tries = 0; tries < 256; ++tries) {
    const int tag = next_tag_;
    next_tag_ = (next_tag_ + 1) & 0xFF;
    if (live_.count(tag) == 0) return tag;
  }
  bench_->error("no free tag");
  return 0;
}

JobRun* Host::live(int tag) {
  auto found = live_.find(tag);
  return found == live_.end() ? nullptr : found->second;
}

JobRun* Host::submit(const JobSpec& spec) {
  const int reason = push(spec);
  if (reason != hmd::kRsnNone) return nullptr;
  std::unique_ptr<JobRun> job(new JobRun());
  job->serial = serial_++;
  job->spec = spec;
  job->push_cycle = bench_->cycle();
  job->refs.assign(spec.groups, nullptr);
  JobRun* run = job.get();
  jobs_.push_back(std::move(job));
  live_[spec.tag] = run;
  return run;
}

JobBeats Host::make_beats(const JobRun& job, const std::vector<GroupData>& groups) {
  JobBeats beats;
  for (int group = 0; group < job.spec.groups && group < int(groups.size()); ++group) {
    beats.ce.push_back(ce_beats(job.spec, group, groups[group], bench_->rng()));
    if (job.spec.downlink) {
      beats.sym.push_back(sym_beats(job.spec, group, groups[group], bench_->rng()));
    } else {
      beats.rx.push_back(rx_beats(job.spec, group, groups[group], bench_->rng()));
    }
  }
  return beats;
}

void Host::send(const JobBeats& beats, const SendPlan& plan) {
  // Samples go to RX and layer symbols to SYM
  const bool downlink = beats.rx.empty() && !beats.sym.empty();
  const int port = downlink ? kSym : kRx;
  const std::vector<std::vector<hmd::Beat>>& data = downlink ? beats.sym : beats.rx;
  for (size_t group = 0; group < beats.ce.size(); ++group) {
    const std::vector<hmd::Beat>& ce = beats.ce[group];
    const std::vector<hmd::Beat> none;
    const std::vector<hmd::Beat>& rx = group < data.size() ? data[group] : none;
    if (!plan.serial) {
      bench_->source(kCe).push(ce);
      bench_->source(port).push(rx);
      continue;
    }
    const size_t split = std::min(rx.size(), size_t(std::max(0, plan.ce_after)));
    for (size_t i = 0; i < split; ++i) bench_->serial().push(port, rx[i]);
    for (const hmd::Beat& beat : ce) bench_->serial().push(kCe, beat);
    for (size_t i = split; i < rx.size(); ++i) bench_->serial().push(port, rx[i]);
  }
}

std::vector<GroupData> Host::make_groups(const JobSpec& spec, const ChannelSettings& channel) {
  std::vector<GroupData> groups;
  for (int group = 0; group < spec.groups; ++group) {
    groups.push_back(spec.downlink ? make_dl_group(spec, channel, bench_->rng())
                                   : make_group(spec, channel, bench_->rng()));
  }
  return groups;
}

JobRun* Host::run_job(const JobSpec& spec, const std::vector<GroupData>& groups, const SendPlan& plan) {
  JobRun* job = submit(spec);
  if (job == nullptr) {
    bench_->error("push of " + spec.describe() + " refused with reason " + std::to_string(last_reason_));
    return nullptr;
  }
  send(make_beats(*job, groups), plan);
  return job;
}

bool Host::all_done() const {
  return live_.empty();
}

// Completion records
void Host::service() {
  const uint32_t causes = read(hmd::kRegIrqStatus) & (hmd::kIrqDone | hmd::kIrqJobError);
  if (causes != 0) write(hmd::kRegIrqStatus, causes);
  const int level = int(read(hmd::kRegCmpLevel) & 0xF);
  for (int i = 0; i < level && !bench_->stopped(); ++i) {
    const uint32_t head = read(hmd::kRegCmpHead);
    const uint32_t cycles = read(hmd::kRegCmpCycles);
    const uint32_t saturated = read(hmd::kRegCmpSat);
    const uint32_t groups = read(hmd::kRegCmpGroups);
    const uint32_t errors = read(hmd::kRegCmpErrors);
    write(hmd::kRegCmpPop, 1);
    records_checked_++;

    // The record must be the oldest end-of-job beat not yet matched
    if (!(head >> 31)) {
      bench_->error("CMP_HEAD not valid with CMP_LEVEL " + std::to_string(level));
      continue;
    }
    if (ended_.empty()) {
      bench_->error("completion record of tag " + std::to_string(head & 0xFF) + " with no end-of-job beat seen");
      continue;
    }
    const int tag = int(head & 0xFF);
    const int status = int((head >> 8) & 0xF);
    auto matches = [&](const JobRun* run) {
      return tag == run->spec.tag && status == run->status && ((head >> 12) & 1) == uint32_t(run->spec.downlink);
    };

    // A lost record leaves its end-of-job beat unmatched, and only then may a
    // record skip ahead
    drop_lost();
    if (lost_allowed_) {
      auto found = std::find_if(ended_.begin(), ended_.end(), matches);
      if (found != ended_.end()) {
        records_lost_ += int(found - ended_.begin());
        ended_.erase(ended_.begin(), found);
      }
    }
    if (ended_.empty()) {
      bench_->error("completion record of tag " + std::to_string(tag) + " with no end-of-job beat left to match");
      continue;
    }
    JobRun* job = ended_.front();
    ended_.pop_front();
    if (!matches(job)) {
      char text[160];
      std::snprintf(text, sizeof(text),
                    "completion record tag %d status %d, but the oldest end-of-job beat was tag %d status %d", tag,
                    status, job->spec.tag, job->status);
      bench_->error(text);
      continue;
    }
    job->record = true;
    job->record_cycles = cycles;
    job->record_saturated = saturated;
    job->record_groups = groups;
    job->record_errors = errors;
    if ((groups >> 16) != job->groups_out || (groups & 0xFFFF) != job->ns_groups) {
      char text[160];
      std::snprintf(text, sizeof(text),
                    "tag %d: CMP_GROUPS reports %u groups, %u near-singular; the LLR port carried %u and %u", tag,
                    groups >> 16, groups & 0xFFFF, job->groups_out, job->ns_groups);
      bench_->error(text);
    }
    if (job->spec.downlink && saturated > job->tx_clamped) {
      bench_->error("tag " + std::to_string(tag) + ": CMP_SAT " + std::to_string(saturated) +
                    " exceeds the TX sample parts at full scale (" + std::to_string(job->tx_clamped) + ")");
    }
    if (!job->spec.downlink && !job->spec.symbols_out && saturated > job->llr_saturated) {
      bench_->error("tag " + std::to_string(tag) + ": CMP_SAT " + std::to_string(saturated) +
                    " exceeds the LLRs seen at +-127 (" + std::to_string(job->llr_saturated) + ")");
    }
  }
}

// Drops the end-of-job beats, oldest first, whose records the model saw lost
// to a full FIFO
void Host::drop_lost() {
  const std::vector<hmd::Completion>& lost = bench_->model().lost_records();
  while (!ended_.empty()) {
    const JobRun* job = ended_.front();
    const bool gone = std::any_of(lost.begin(), lost.end(), [&](const hmd::Completion& record) {
      return record.tag == job->spec.tag && record.written == job->eoj_cycle;
    });
    if (!gone) return;
    ended_.pop_front();
    records_lost_++;
  }
}

void Host::finish_records() {
  if (bench_->stopped()) return;
  if (!live_.empty()) {
    std::string tags;
    for (const auto& entry : live_) tags += " " + std::to_string(entry.first);
    bench_->error("the test ended with no end-of-job beat from tags" + tags);
  }
  bench_->run(16);
  service();
  drop_lost();
  if (!ended_.empty()) bench_->error(std::to_string(ended_.size()) + " end-of-job beats without a record");
  std::printf("[%s] %d completion records read and checked, %d lost\n", bench_->options().test.c_str(),
              records_checked_, records_lost_);
}

bool Host::wait_room(size_t jobs, uint64_t limit) {
  const uint64_t start = bench_->cycle();
  while (live_.size() >= jobs) {
    if (bench_->stopped()) return false;
    if (bench_->cycle() - start > limit) {
      bench_->error("timed out waiting for a job to end");
      return false;
    }
    if (ended_.size() >= 4 && !hold_records_) service();
    bench_->step();
  }
  if (ended_.size() >= 4 && !hold_records_) service();
  return true;
}

bool Host::wait_done(uint64_t limit) {
  const uint64_t start = bench_->cycle();
  while (!all_done()) {
    if (bench_->stopped()) return false;
    if (bench_->cycle() - start > limit) {
      std::string tags;
      for (const auto& entry : live_) tags += " " + std::to_string(entry.first);
      bench_->error("timed out waiting for end-of-job beats of tags" + tags);
      return false;
    }
    if (ended_.size() >= 4 && !hold_records_) service();
    bench_->step();
  }
  return true;
}

bool Host::drain(uint64_t limit) {
  if (!wait_done(limit)) return false;

  // Leftover beats of jobs that ended early go into discard windows
  if (!bench_->wait_until([&] { return bench_->sources_empty(); }, limit, "leftover input beats to be taken")) {
    return false;
  }
  bench_->run(64);
  service();
  bench_->run(200);
  bench_->settle();
  bench_->run(4);
  for (const std::string& owed : bench_->model().outstanding()) bench_->error("model: " + owed);
  read(hmd::kRegStatus);
  read(hmd::kRegQueueLevel);
  read(hmd::kRegCmpLevel);
  read(hmd::kRegWinStatus);
  drop_lost();
  if (!ended_.empty()) bench_->error(std::to_string(ended_.size()) + " end-of-job beats without a record");
  return !bench_->stopped();
}

void Host::poke() {
  static const uint32_t kRegisters[] = {hmd::kRegStatus, hmd::kRegQueueLevel, hmd::kRegWinStatus,
                                        hmd::kRegCmpLevel, hmd::kRegIrqStatus, hmd::kRegError,
                                        hmd::kRegId,       hmd::kRegConfig};
  read(kRegisters[uniform_int(bench_->rng(), 0, int(sizeof(kRegisters) / sizeof(kRegisters[0])) - 1)]);
}

uint64_t Host::sign_checked() const {
  uint64_t total = 0;
  for (const auto& job : jobs_) total += job->sign_checked;
  return total;
}

uint64_t Host::sign_errors() const {
  uint64_t total = 0;
  for (const auto& job : jobs_) total += job->sign_errors;
  return total;
}

// Observer
void Host::on_input(int port, const hmd::Beat& beat, uint64_t cycle) {
  if (port != kCe) return;
  JobRun* job = live(int(user_tag(beat.user)));
  if (job == nullptr) return;
  const int group = int(user_group(beat.user));
  if (job->ce_beats == 0) bench_->monitors().estimates_start(job->serial, group, cycle);
  job->ce_beats++;
  if (!beat.last) return;
  job->ce_beats = 0;
  job->ce_groups++;
  job->ce_done_cycle = cycle;
  bench_->monitors().estimates_done(job->serial, group, cycle);
}

void Host::on_output(int port, const hmd::Beat& beat, uint64_t cycle) {
  JobRun* job = live(int(user_tag(beat.user)));
  if (job == nullptr) {
    bench_->error("output beat of tag " + std::to_string(user_tag(beat.user)) + " with no such job live");
    return;
  }
  if (port != (job->spec.downlink ? kTx : kLlr)) {
    bench_->error("output beat of tag " + std::to_string(job->spec.tag) + " on the wrong port");
    return;
  }

  // End-of-job beat
  if (user_eoj(beat.user)) {
    job->eoj = true;
    job->status = user_status(beat.user);
    job->eoj_cycle = cycle;
    live_.erase(job->spec.tag);
    ended_.push_back(job);
    if (bench_->options().verbose) {
      std::printf("  cycle %llu: end of %s, status %d, %llu data beats\n", (unsigned long long)cycle,
                  job->spec.describe().c_str(), job->status, (unsigned long long)job->data_beats);
    }
    return;
  }

  // Data beat
  const int group = int(user_group(beat.user));
  const int per_element = job->spec.beats_per_element();
  const bool element_end = job->out_beat + 1 == per_element;
  if (job->data_beats == 0) job->first_out_cycle = cycle;
  job->last_out_cycle = cycle;
  if (job->spec.downlink) {
    check_tx(job, beat);
  } else if (!job->spec.symbols_out) {
    const int first = job->out_beat * 64;
    const int used = std::min(64, job->spec.llr_count() - first);
    for (int i = 0; i < used; ++i) {
      const int value = llr_byte(beat, i);
      job->llr_count++;
      job->llr_saturated += (value == 127 || value == -127) ? 1 : 0;
    }
    if (group < int(job->refs.size()) && job->refs[group] != nullptr) check_signs(job, beat, group);
  }
  bench_->monitors().output_beat(job->serial, job->spec.describe(), group, element_end, cycle);

  job->data_beats++;
  job->ns_in_group = user_ns(beat.user);
  job->out_beat = element_end ? 0 : job->out_beat + 1;
  if (element_end) {
    job->out_element++;
    if (job->out_element == job->spec.elements()) {
      job->out_element = 0;
      job->out_group++;
      job->groups_out++;
      job->ns_groups += job->ns_in_group ? 1 : 0;
    }
  }
}

void Host::check_signs(JobRun* job, const hmd::Beat& beat, int group) {
  const GroupData& ref = *job->refs[group];
  const int element = job->out_element;
  if (element >= int(ref.ref_bits.size())) return;
  const int first = job->out_beat * 64;
  const int used = std::min(64, job->spec.llr_count() - first);
  for (int i = 0; i < used; ++i) {
    const int number = first + i;
    if (ref.ref_margin[element][number] < job->margin_tolerance) continue;
    const int value = llr_byte(beat, i);
    const bool one = ref.ref_bits[element][number] != 0;
    bool ok = one ? value < 0 : value > 0;
    if (job->expect_saturated) ok = ok && (value == 127 || value == -127);
    job->sign_checked++;
    if (ok) continue;
    job->sign_errors++;
    if (job->sign_errors <= 4) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "tag %d group %d element %d LLR %d is %d, NumPy decides bit %d with margin %.2f%s", job->spec.tag,
                    group, element, number, value, int(one), double(ref.ref_margin[element][number]),
                    job->expect_saturated ? " and the LLR must saturate" : "");
      bench_->error(text);
    }
  }
}

// Spot checks of a TX beat that hold without the model
void Host::check_tx(JobRun* job, const hmd::Beat& beat) {
  const std::vector<int> blocks = job->spec.blocks();
  const int block = blocks[size_t(job->out_beat) % blocks.size()];
  for (int lane = 0; lane < kLanes; ++lane) {
    const uint32_t word = beat.data[lane];
    const int ant = 16 * block + lane;
    if (!((job->spec.mask >> ant) & 1) && word != 0 && job->tx_errors++ < 4) {
      bench_->error("tag " + std::to_string(job->spec.tag) + ": TX lane of disabled antenna " +
                    std::to_string(ant) + " is not zero");
    }
    for (int half = 0; half < 2; ++half) {
      const uint32_t part = (word >> (16 * half)) & 0xFFFF;
      job->tx_clamped += (part == 0x7FFF || part == 0x8000) ? 1 : 0;
    }
  }
  if (beat.keep != ~uint64_t(0) && job->tx_errors++ < 4) {
    bench_->error("tag " + std::to_string(job->spec.tag) + ": TX beat with TKEEP not all ones");
  }
  if (job->capture) job->captured.push_back(beat);
}

void Host::on_reset() {
  live_.clear();
  ended_.clear();
  shadow_.clear();
  for (uint32_t addr = hmd::kRegDControl; addr < hmd::kRegDPower0 + 32; addr += 4) shadow_[addr] = 0;
}

}  // namespace tb
