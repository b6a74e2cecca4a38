// Register-level host driver

#ifndef TB_HOST_H
#define TB_HOST_H

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

// One pushed job and what the host has seen of it
struct JobRun {
  int serial = 0;
  JobSpec spec;
  uint64_t push_cycle = 0;

  // NumPy hard decisions to hold the LLR signs to, per group
  std::vector<const GroupData*> refs;
  bool expect_saturated = false;
  float margin_tolerance = 0.5f;

  // Input seen so far
  int ce_groups = 0;
  int ce_beats = 0;
  uint64_t ce_done_cycle = 0;

  // Output seen so far
  int out_group = 0;
  int out_element = 0;
  int out_beat = 0;
  uint64_t data_beats = 0;
  uint64_t saturated_beats = 0;
  uint32_t groups_out = 0;
  uint32_t ns_groups = 0;
  bool ns_in_group = false;
  bool eoj = false;
  int status = -1;
  uint64_t eoj_cycle = 0;

  // Completion record as read
  bool record = false;
  uint32_t record_cycles = 0;
  uint32_t record_saturated = 0;
  uint32_t record_groups = 0;
  uint32_t record_errors = 0;
  uint64_t llr_count = 0;
  uint64_t llr_saturated = 0;
  uint64_t sign_checked = 0;
  uint64_t sign_errors = 0;

  // Downlink output seen so far
  uint64_t first_out_cycle = 0;
  uint64_t last_out_cycle = 0;
  uint64_t tx_clamped = 0;              // sample parts at -32768 or 32767
  uint64_t tx_errors = 0;
  bool capture = false;                 // keep the TX data beats in captured
  std::vector<hmd::Beat> captured;
};

// Beats of a job, group by group
struct JobBeats {
  std::vector<std::vector<hmd::Beat>> ce;
  std::vector<std::vector<hmd::Beat>> rx;
  std::vector<std::vector<hmd::Beat>> sym;
};

// How a job's beats are offered. In serial order one host thread writes each
// group's samples and puts the group's estimates after ce_after of them.
struct SendPlan {
  bool serial = false;
  int ce_after = 0;
};

class Host : public Observer {
 public:
  explicit Host(Bench* bench);

  // Register access; each call waits for its response
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, int* resp = nullptr);
  void enable(bool on);
  void enable_irqs(uint32_t causes);
  void stage(const JobSpec& spec, bool every_register = false);
  int push(const JobSpec& spec);
  void abort(int tag);
  void close_windows(uint32_t ports);

  // Jobs
  JobRun* submit(const JobSpec& spec);
  JobBeats make_beats(const JobRun& job, const std::vector<GroupData>& groups);
  void send(const JobBeats& beats, const SendPlan& plan = SendPlan());
  JobRun* run_job(const JobSpec& spec, const std::vector<GroupData>& groups,
                  const SendPlan& plan = SendPlan());
  std::vector<GroupData> make_groups(const JobSpec& spec, const ChannelSettings& channel);
  int free_tag();
  int last_reason() const { return last_reason_; }
  JobRun* live(int tag);
  const std::vector<std::unique_ptr<JobRun>>& jobs() const { return jobs_; }
  bool all_done() const;

  // Completion records, checked against the end-of-job beats seen
  void service();
  int records_checked() const { return records_checked_; }
  int records_lost() const { return records_lost_; }

  // Reads the records left at the end of a test; every job must have one
  void finish_records();
  void expect_lost_records(bool on) { lost_allowed_ = on; }
  void hold_records(bool on) { hold_records_ = on; }
  void forget_ended() {
    records_lost_ += int(ended_.size());
    ended_.clear();
  }
  size_t ended_unread() const { return ended_.size(); }
  size_t live_count() const { return live_.size(); }

  // Waits until fewer than jobs are live, reading records on the way
  bool wait_room(size_t jobs, uint64_t limit);

  // Waits for every pushed job's end-of-job beat, reading records on the way
  bool wait_done(uint64_t limit);

  // wait_done, then settles the model and checks that nothing is owed
  bool drain(uint64_t limit);

  // Reads a status register at random, for the model to check
  void poke();

  // Sign checks against NumPy, summed over every job
  uint64_t sign_checked() const;
  uint64_t sign_errors() const;

  void on_input(int port, const hmd::Beat& beat, uint64_t cycle) override;
  void on_output(int port, const hmd::Beat& beat, uint64_t cycle) override;
  void on_reset() override;

 private:
  bool wait_op(const OpPtr& op);
  void drop_lost();
  void check_signs(JobRun* job, const hmd::Beat& beat, int group);
  void check_tx(JobRun* job, const hmd::Beat& beat);

  Bench* bench_;
  std::vector<std::unique_ptr<JobRun>> jobs_;
  std::map<int, JobRun*> live_;
  std::deque<JobRun*> ended_;          // end-of-job beats seen, records not yet read
  std::map<uint32_t, uint32_t> shadow_;
  int next_tag_ = 1;
  int last_reason_ = 0;
  int records_checked_ = 0;
  int records_lost_ = 0;
  bool lost_allowed_ = false;
  bool hold_records_ = false;
  int serial_ = 0;
};

}  // namespace tb

#endif
