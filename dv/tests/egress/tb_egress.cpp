// Egress unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "../prim_common/prim_tb.h"
#include "Vhmd_egress.h"

namespace {

constexpr int kNumCtx = 4;
constexpr int kDepth = 256;
constexpr int kKbDepth = 64;
constexpr int kSearchMax = 160;
constexpr int kKbInterval = 4;
constexpr int kLlr = 0;
constexpr int kTx = 1;
constexpr int kStatusOk = 0;
constexpr int kStatusAbort = 1;

const char* const kPortName[2] = {"LLR", "TX"};

enum Kind { kExact = 0, kKbest = 1, kDownlink = 2 };

using Data = std::array<uint32_t, 16>;

// One beat from the demapper or the search
struct InBeat {
  Data data{};
  int bytes = 64;
  int group = 0;
  int symbol = 0;
  bool ns = false;
  bool elem_first = false;
  bool elem_last = false;
  bool group_last = false;
  bool job_last = false;
  int sat = 0;
};

struct Element {
  std::vector<InBeat> beats;
};

// One beat expected on an output port
struct OutBeat {
  int job = -1;
  bool eoj = false;
  Data data{};
  uint64_t keep = 0;
  uint32_t user = 0;
  bool last = false;
};

// A beat on its way into one of the two stores
struct Pending {
  uint64_t due = 0;
  uint64_t seq = 0;
  int job = -1;
  InBeat beat;
};

struct Job {
  int id = 0;
  Kind kind = kExact;
  int tag = 0;
  int ctx = -1;
  std::vector<Element> elements;
  size_t issued = 0;
  bool admitted = false;
  bool issue_done = false;
  bool killed = false;
  bool formed = false;
  bool sent = false;
  bool freed = false;
  uint64_t sent_cycle = 0;
  uint64_t expect_sat = 0;
  uint64_t expect_ns = 0;
  uint64_t expect_groups = 0;
  uint64_t seen_sat = 0;
  uint64_t seen_ns = 0;
  uint64_t seen_groups = 0;
  int formed_count = 0;
  std::deque<OutBeat> expect;

  bool tx() const { return kind == kDownlink; }
  int port() const { return tx() ? kTx : kLlr; }
};

class Bench {
 public:
  Bench(int argc, char** argv) : bench_(argc, argv), top_(new Vhmd_egress(bench_.context())) {}

  PrimBench& base() { return bench_; }

  // Knobs
  double issue_rate = 1.0;
  double ready_rate[2] = {1.0, 1.0};
  bool stall[2] = {false, false};
  double kill_rate = 0.0;
  int demap_min = 0;
  int demap_max = 20;
  int search_min = 20;
  int search_max = kSearchMax;
  int max_groups = 3;
  int min_elements = 1;
  int max_elements = 12;
  bool short_llr = false;

  // Make a job with random elements
  int add_job(Kind kind) {
    Job job;
    job.id = static_cast<int>(jobs_.size());
    job.kind = kind;
    job.tag = static_cast<int>(bench_.uniform(0, 255));
    const int groups = static_cast<int>(bench_.uniform(1, max_groups));
    const int blocks = static_cast<int>(bench_.uniform(1, 4));
    const int llr_bytes = static_cast<int>(bench_.uniform(1, (short_llr || kind == kKbest) ? 64 : 128));
    for (int group = 0; group < groups; ++group) {
      const int elements = static_cast<int>(bench_.uniform(min_elements, max_elements));
      const bool ns = bench_.chance(0.3);
      for (int element = 0; element < elements; ++element) {
        Element e;
        const int symbol = element % 14;
        const int beats = job.tx() ? blocks : (llr_bytes > 64 ? 2 : 1);
        for (int beat = 0; beat < beats; ++beat) {
          InBeat b;
          for (auto& word : b.data) word = static_cast<uint32_t>(bench_.uniform(0, 0xffffffffu));
          b.group = group;
          b.symbol = symbol;
          b.ns = ns;
          b.elem_first = beat == 0;
          b.elem_last = beat == beats - 1;
          const bool last_element = element == elements - 1;
          // TX flags the group and job ends on every beat of the last
          // element, the demapper only on its last beat
          const bool flagged = job.tx() ? true : b.elem_last;
          b.group_last = flagged && last_element;
          b.job_last = flagged && last_element && group == groups - 1;
          if (job.tx()) {
            b.bytes = 64;
            b.sat = static_cast<int>(bench_.uniform(0, 32));
          } else {
            b.bytes = beats == 2 ? (beat == 0 ? 64 : llr_bytes - 64) : llr_bytes;
            b.sat = b.elem_last ? static_cast<int>(bench_.uniform(0, 64)) : 0;
          }
          e.beats.push_back(b);
        }
        job.elements.push_back(e);
      }
    }
    jobs_.push_back(job);
    return job.id;
  }

  // An uplink job of either mode, or a downlink job
  int add_random_job() {
    const int pick = static_cast<int>(bench_.uniform(0, 2));
    return add_job(static_cast<Kind>(pick));
  }

  void reset() {
    top_->rst_n = 0;
    clear_inputs();
    for (int cycle = 0; cycle < 6; ++cycle) {
      top_->m_axis_llr_tready = 1;
      top_->m_axis_tx_tready = 1;
      top_->eval();
      bench_.check(!top_->m_axis_llr_tvalid && !top_->m_axis_tx_tvalid, "valid high in reset");
      bench_.tick(*top_);
    }
    top_->rst_n = 1;
  }

  // Run until every job has sent its end-of-job beat and left its context
  bool run(const char* name, uint64_t limit) {
    const uint64_t start = bench_.cycle();
    while (!drained()) {
      step();
      if (bench_.cycle() - start > limit) {
        bench_.check(false, "%s: not drained after %llu cycles", name,
                     static_cast<unsigned long long>(limit));
        dump();
        return false;
      }
    }
    for (Job& job : jobs_) {
      if (job.id < checked_) continue;
      bench_.check(job.sent && job.formed_count == 1, "%s: job %d formed %d times", name, job.id,
                   job.formed_count);
      bench_.check(job.expect.empty(), "%s: job %d has %zu beats still expected", name, job.id,
                   job.expect.size());
      bench_.check(job.seen_sat == job.expect_sat && job.seen_ns == job.expect_ns &&
                       job.seen_groups == job.expect_groups,
                   "%s: job %d statistics sat %llu ns %llu groups %llu, expected %llu %llu %llu",
                   name, job.id, static_cast<unsigned long long>(job.seen_sat),
                   static_cast<unsigned long long>(job.seen_ns),
                   static_cast<unsigned long long>(job.seen_groups),
                   static_cast<unsigned long long>(job.expect_sat),
                   static_cast<unsigned long long>(job.expect_ns),
                   static_cast<unsigned long long>(job.expect_groups));
    }
    checked_ = static_cast<int>(jobs_.size());
    bench_.check(credits_ == kDepth, "%s: %d credits back of %d", name, credits_, kDepth);
    bench_.check(kb_credits_ == kKbDepth, "%s: %d K-best credits back of %d", name, kb_credits_,
                 kKbDepth);
    bench_.check(beats_written_ == beats_out_, "%s: %llu beats written, %llu sent", name,
                 static_cast<unsigned long long>(beats_written_),
                 static_cast<unsigned long long>(beats_out_));
    bench_.progress(name);
    return true;
  }

  void run_cycles(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  bool sent(int id) const { return jobs_[id].sent; }

  int kills() const { return kills_; }

  uint64_t beats_out(int port) const { return port_beats_[port]; }
  uint64_t eoj_out(int port) const { return port_eoj_[port]; }
  uint64_t kb_beats() const { return kb_written_; }

  // Beats written into one store while an element issued before them was
  // still on its way into the other
  uint64_t exact_overtakes() const { return exact_overtakes_; }
  uint64_t kb_overtakes() const { return kb_overtakes_; }

  // Most elements between their issue and their report
  int most_in_flight() const { return most_in_flight_; }
  void clear_most_in_flight() { most_in_flight_ = 0; }

  int finish() {
    top_->final();
    std::printf("[egress] LLR %llu data and %llu end-of-job beats (%llu K-best), TX %llu and %llu\n",
                static_cast<unsigned long long>(port_beats_[kLlr]),
                static_cast<unsigned long long>(port_eoj_[kLlr]),
                static_cast<unsigned long long>(kb_written_),
                static_cast<unsigned long long>(port_beats_[kTx]),
                static_cast<unsigned long long>(port_eoj_[kTx]));
    return bench_.finish(10000);
  }

 private:
  void clear_inputs() {
    top_->s_beat_valid = 0;
    top_->s_kb_valid = 0;
    top_->s_xa_valid = 0;
    top_->s_xa_elem_last = 0;
    top_->s_xa_kbest = 0;
    top_->kill = 0;
    top_->out_busy_ctx = 0;
    top_->llr_head_valid = 0;
    top_->tx_head_valid = 0;
    top_->llr_head_ctx = 0;
    top_->tx_head_ctx = 0;
    top_->ctx_tag = 0;
    top_->ctx_status = 0;
  }

  bool drained() const {
    for (const Job& job : jobs_) {
      if (!job.freed) return false;
    }
    return true;
  }

  // Admit jobs in order into free contexts
  void admit() {
    for (Job& job : jobs_) {
      if (job.admitted) continue;
      int ctx = -1;
      for (int c = kNumCtx - 1; c >= 0; --c) {
        if (ctx_job_[c] < 0) ctx = c;
      }
      if (ctx < 0) return;
      job.admitted = true;
      job.ctx = ctx;
      ctx_job_[ctx] = job.id;
      order_[job.port()].push_back(job.id);
      port_jobs_[job.port()].push_back(job.id);
      issue_order_.push_back(job.id);
    }
  }

  void finish_issue(Job& job) {
    if (job.issue_done) return;
    job.issue_done = true;
    OutBeat o;
    o.job = job.id;
    o.eoj = true;
    o.last = true;
    job.expect.push_back(o);
  }

  // Apply stand-in: whole elements in job order, each with its store's
  // credits, K-best elements at least four cycles apart. A TX element sends
  // one result per block, and only the last one pushes the order record.
  void issue() {
    top_->s_xa_valid = 0;
    top_->s_xa_elem_last = 0;
    top_->s_xa_kbest = bench_.chance(0.5);
    if (xa_left_ > 0) {
      --xa_left_;
      top_->s_xa_valid = 1;
      top_->s_xa_elem_last = xa_left_ == 0;
      top_->s_xa_kbest = 0;
      if (xa_left_ == 0) schedule(jobs_[xa_job_], xa_element_);
      return;
    }
    while (!issue_order_.empty()) {
      Job& job = jobs_[issue_order_.front()];
      if (job.issued == job.elements.size() || job.killed) {
        finish_issue(job);
        issue_order_.pop_front();
        continue;
      }
      break;
    }
    if (issue_order_.empty() || !bench_.chance(issue_rate)) return;
    Job& job = jobs_[issue_order_.front()];
    const Element& e = job.elements[job.issued];
    const int beats = static_cast<int>(e.beats.size());
    if (job.kind == kKbest) {
      if (kb_credits_ == 0 || bench_.cycle() < last_kb_issue_ + kKbInterval) return;
      --kb_credits_;
      last_kb_issue_ = bench_.cycle();
    } else {
      if (credits_ < beats) return;
      credits_ -= beats;
    }
    ++in_flight_[job.ctx];
    ++issued_total_;
    most_in_flight_ = std::max(most_in_flight_, static_cast<int>(issued_total_ - done_total_));
    elements_expected_.push_back({job.ctx, (job.id & 1) != 0});
    expect_element(job, e);
    const int results = job.tx() ? beats : 1;
    xa_job_ = job.id;
    xa_element_ = static_cast<int>(job.issued);
    xa_seq_ = issued_total_;
    ++job.issued;
    xa_left_ = results - 1;
    top_->s_xa_valid = 1;
    top_->s_xa_elem_last = results == 1;
    top_->s_xa_kbest = job.kind == kKbest;
    if (results == 1) schedule(job, xa_element_);
  }

  // Expected output beats, statistics and element report, in issue order
  void expect_element(Job& job, const Element& e) {
    for (const InBeat& b : e.beats) {
      OutBeat o;
      o.job = job.id;
      o.data = b.data;
      o.keep =
          job.tx() ? ~uint64_t{0} : (b.bytes >= 64 ? ~uint64_t{0} : (uint64_t{1} << b.bytes) - 1);
      o.user = static_cast<uint32_t>(job.tag) | (static_cast<uint32_t>(b.group) << 8) |
               (static_cast<uint32_t>(b.symbol) << 18) | (b.ns ? 1u << 23 : 0u);
      o.last = b.elem_last && b.group_last;
      job.expect.push_back(o);
      if (job.tx() || b.elem_last) job.expect_sat += static_cast<uint64_t>(b.sat);
      if (b.elem_last && b.group_last) {
        ++job.expect_groups;
        if (b.ns) ++job.expect_ns;
      }
    }
  }

  // Demapper and search stand-ins: each keeps its own order, the demapper
  // after a short delay and the search after up to 160 cycles
  void schedule(const Job& job, int element) {
    const Element& e = job.elements[element];
    const uint64_t now = bench_.cycle();
    const uint64_t seq = xa_seq_;
    if (job.kind == kKbest) {
      const uint64_t due = std::max(kb_last_due_ + 1,
                                    now + bench_.uniform(search_min, search_max));
      kb_last_due_ = due;
      kb_pending_.push_back({due, seq, job.id, e.beats[0]});
      return;
    }
    uint64_t due = std::max(exact_last_due_ + 1, now + bench_.uniform(demap_min, demap_max));
    for (const InBeat& b : e.beats) {
      exact_pending_.push_back({due, seq, job.id, b});
      exact_last_due_ = due;
      due += bench_.chance(0.8) ? 1 : 2;
    }
  }

  void write_stores() {
    top_->s_beat_valid = 0;
    top_->s_kb_valid = 0;
    const uint64_t now = bench_.cycle();
    if (!exact_pending_.empty() && exact_pending_.front().due <= now) {
      const Pending p = exact_pending_.front();
      exact_pending_.pop_front();
      const Job& job = jobs_[p.job];
      const InBeat& b = p.beat;
      top_->s_beat_valid = 1;
      top_->s_beat_tx = job.tx();
      for (int i = 0; i < 16; ++i) top_->s_beat_data[i] = b.data[i];
      top_->s_beat_bytes = static_cast<uint32_t>(b.bytes);
      top_->s_beat_ctx = static_cast<uint32_t>(job.ctx);
      top_->s_beat_entry = job.id & 1;
      top_->s_beat_tag = static_cast<uint32_t>(job.tag);
      top_->s_beat_group = static_cast<uint32_t>(b.group);
      top_->s_beat_symbol = static_cast<uint32_t>(b.symbol);
      top_->s_beat_ns = b.ns;
      top_->s_beat_elem_last = b.elem_last;
      top_->s_beat_group_last = b.group_last;
      top_->s_beat_job_last = b.job_last;
      top_->s_beat_sat = static_cast<uint32_t>(b.sat);
      ++beats_written_;
      if (!kb_pending_.empty() && kb_pending_.front().seq < p.seq) ++exact_overtakes_;
    }
    if (!kb_pending_.empty() && kb_pending_.front().due <= now) {
      const Pending p = kb_pending_.front();
      kb_pending_.pop_front();
      const Job& job = jobs_[p.job];
      const InBeat& b = p.beat;
      top_->s_kb_valid = 1;
      for (int i = 0; i < 16; ++i) top_->s_kb_data[i] = b.data[i];
      top_->s_kb_bytes = static_cast<uint32_t>(b.bytes);
      top_->s_kb_ctx = static_cast<uint32_t>(job.ctx);
      top_->s_kb_entry = job.id & 1;
      top_->s_kb_tag = static_cast<uint32_t>(job.tag);
      top_->s_kb_group = static_cast<uint32_t>(b.group);
      top_->s_kb_symbol = static_cast<uint32_t>(b.symbol);
      top_->s_kb_ns = b.ns;
      top_->s_kb_group_last = b.group_last;
      top_->s_kb_job_last = b.job_last;
      top_->s_kb_sat = static_cast<uint32_t>(b.sat);
      ++beats_written_;
      ++kb_written_;
      if (!exact_pending_.empty() && exact_pending_.front().seq < p.seq) ++kb_overtakes_;
    }
  }

  void drive_sequencer() {
    uint32_t tags = 0;
    uint32_t status = 0;
    uint32_t kill = 0;
    uint32_t busy = 0;
    for (int c = 0; c < kNumCtx; ++c) {
      const int id = ctx_job_[c];
      if (id < 0) continue;
      const Job& job = jobs_[id];
      tags |= static_cast<uint32_t>(job.tag) << (8 * c);
      status |= static_cast<uint32_t>(job.killed ? kStatusAbort : kStatusOk) << (4 * c);
      if (job.killed) kill |= 1u << c;
      if (in_flight_[c] > 0) busy |= 1u << c;
    }
    top_->ctx_tag = tags;
    top_->ctx_status = status;
    top_->kill = kill;
    top_->out_busy_ctx = busy;
    top_->llr_head_valid = !order_[kLlr].empty();
    top_->llr_head_ctx = order_[kLlr].empty() ? 0 : jobs_[order_[kLlr].front()].ctx;
    top_->tx_head_valid = !order_[kTx].empty();
    top_->tx_head_ctx = order_[kTx].empty() ? 0 : jobs_[order_[kTx].front()].ctx;
  }

  // Kill a job whose end-of-job beat has not been formed yet
  void maybe_kill() {
    if (kill_rate <= 0.0 || !bench_.chance(kill_rate)) return;
    std::vector<int> candidates;
    for (int c = 0; c < kNumCtx; ++c) {
      const int id = ctx_job_[c];
      if (id >= 0 && !jobs_[id].killed && !jobs_[id].formed) candidates.push_back(id);
    }
    if (candidates.empty()) return;
    Job& job = jobs_[candidates[bench_.uniform(0, candidates.size() - 1)]];
    if (xa_left_ > 0 && xa_job_ == job.id) return;
    job.killed = true;
    ++kills_;
    // apply skips a killed job it has not started, so its end-of-job beat
    // may leave at once
    if (job.issued == 0) finish_issue(job);
  }

  void check_port(int port, bool valid, bool ready, const Data& data, uint64_t keep,
                  uint32_t user, bool last) {
    if (!valid || !ready) return;
    Job* front = port_jobs_[port].empty() ? nullptr : &jobs_[port_jobs_[port].front()];
    if (!front || front->expect.empty()) {
      bench_.check(false, "%s: beat with nothing expected (user 0x%08x)", kPortName[port], user);
      return;
    }
    const OutBeat e = front->expect.front();
    front->expect.pop_front();
    Job& job = *front;
    if (e.eoj) port_jobs_[port].pop_front();
    if (e.eoj) {
      const uint32_t want = static_cast<uint32_t>(job.tag) | (1u << 22) |
                            (static_cast<uint32_t>(job.killed ? kStatusAbort : kStatusOk) << 24);
      bool zero = keep == 0;
      for (uint32_t word : data) zero = zero && word == 0;
      bench_.check(zero && user == want && last,
                   "%s: end-of-job beat of job %d: user 0x%08x last %d, expected 0x%08x",
                   kPortName[port], job.id, user, last, want);
      ++port_eoj_[port];
    } else {
      bench_.check(data == e.data && keep == e.keep && user == e.user && last == e.last,
                   "%s: beat of job %d: user 0x%08x keep %016llx last %d, expected 0x%08x "
                   "%016llx %d%s",
                   kPortName[port], job.id, user, static_cast<unsigned long long>(keep), last,
                   e.user, static_cast<unsigned long long>(e.keep), e.last,
                   data == e.data ? "" : " (data differs)");
      ++port_beats_[port];
      ++beats_out_;
    }
  }

  void step() {
    admit();
    maybe_kill();
    drive_sequencer();
    issue();
    write_stores();
    const bool ready[2] = {!stall[kLlr] && bench_.chance(ready_rate[kLlr]),
                           !stall[kTx] && bench_.chance(ready_rate[kTx])};
    top_->m_axis_llr_tready = ready[kLlr];
    top_->m_axis_tx_tready = ready[kTx];
    top_->eval();

    // Sample the outputs of this cycle
    Data llr_data;
    Data tx_data;
    for (int i = 0; i < 16; ++i) {
      llr_data[i] = top_->m_axis_llr_tdata[i];
      tx_data[i] = top_->m_axis_tx_tdata[i];
    }
    check_port(kLlr, top_->m_axis_llr_tvalid, ready[kLlr], llr_data, top_->m_axis_llr_tkeep,
               top_->m_axis_llr_tuser, top_->m_axis_llr_tlast);
    check_port(kTx, top_->m_axis_tx_tvalid, ready[kTx], tx_data, top_->m_axis_tx_tkeep,
               top_->m_axis_tx_tuser, top_->m_axis_tx_tlast);
    if (top_->m_axis_llr_tvalid && top_->m_axis_tx_tvalid &&
        ((top_->m_axis_llr_tuser >> 22) & 1) && ((top_->m_axis_tx_tuser >> 22) & 1)) {
      bench_.check(false, "end-of-job beats offered on both ports");
    }

    const bool formed = top_->eoj_formed;
    const int formed_ctx = top_->eoj_formed_ctx;
    const bool sent = top_->eoj_sent;
    const int sent_ctx = top_->eoj_ctx;
    const bool credit = top_->out_credit;
    const bool kb_credit = top_->kb_credit;
    const bool elem_done = top_->out_elem_done;
    const int elem_ctx = top_->out_elem_ctx;
    const bool elem_entry = top_->out_elem_entry;
    const bool sat_valid = top_->sat_valid;
    const int sat_ctx = top_->sat_ctx;
    const int sat_count = top_->sat_count;
    const bool ns_group = top_->ns_group;
    const int ns_ctx = top_->ns_ctx;
    const bool group_out = top_->group_out;
    const int group_ctx = top_->group_out_ctx;
    bench_.tick(*top_);

    // Credits and element reports
    if (credit) ++credits_;
    if (kb_credit) ++kb_credits_;
    bench_.check(credits_ <= kDepth, "more credits returned than taken");
    bench_.check(kb_credits_ <= kKbDepth, "more K-best credits returned than taken");
    if (elem_done) {
      ++done_total_;
      if (elements_expected_.empty()) {
        bench_.check(false, "element report with no element issued");
      } else {
        const auto e = elements_expected_.front();
        elements_expected_.pop_front();
        bench_.check(e.first == elem_ctx && e.second == elem_entry,
                     "element report ctx %d entry %d, expected ctx %d entry %d", elem_ctx,
                     elem_entry, e.first, e.second);
      }
      --in_flight_[elem_ctx];
      bench_.check(in_flight_[elem_ctx] >= 0, "element report for ctx %d with none in flight",
                   elem_ctx);
    }

    // Statistics
    if (sat_valid && ctx_job_[sat_ctx] >= 0) jobs_[ctx_job_[sat_ctx]].seen_sat += sat_count;
    if (sat_valid) bench_.check(ctx_job_[sat_ctx] >= 0, "saturations for free ctx %d", sat_ctx);
    if (ns_group && ctx_job_[ns_ctx] >= 0) ++jobs_[ctx_job_[ns_ctx]].seen_ns;
    if (group_out && ctx_job_[group_ctx] >= 0) ++jobs_[ctx_job_[group_ctx]].seen_groups;

    // End-of-job beats
    if (formed) {
      const int id = ctx_job_[formed_ctx];
      bench_.check(id >= 0 && !jobs_[id].sent, "end-of-job beat formed for ctx %d", formed_ctx);
      if (id >= 0) {
        jobs_[id].formed = true;
        ++jobs_[id].formed_count;
      }
    }
    if (sent) {
      const int id = ctx_job_[sent_ctx];
      bench_.check(id >= 0 && jobs_[id].formed && !jobs_[id].sent,
                   "end-of-job beat sent for ctx %d", sent_ctx);
      if (id >= 0) {
        Job& job = jobs_[id];
        const int port = job.port();
        bench_.check(!order_[port].empty() && order_[port].front() == id,
                     "job %d ended out of order on %s", id, kPortName[port]);
        if (!order_[port].empty() && order_[port].front() == id) order_[port].pop_front();
        job.sent = true;
        job.sent_cycle = bench_.cycle();
      }
    }

    // Free contexts once the job has left every stage, a cycle after its
    // end-of-job beat at the earliest, as the sequencer does
    for (int c = 0; c < kNumCtx; ++c) {
      const int id = ctx_job_[c];
      if (id < 0) continue;
      Job& job = jobs_[id];
      if (job.sent && bench_.cycle() > job.sent_cycle + 1 && job.issue_done && in_flight_[c] == 0) {
        job.freed = true;
        ctx_job_[c] = -1;
      }
    }
  }

  void dump() {
    std::printf("state at cycle %llu: credits %d and %d, jobs on LLR %zu TX %zu, issue queue %zu, "
                "pending %zu and %zu\n",
                static_cast<unsigned long long>(bench_.cycle()), credits_, kb_credits_,
                port_jobs_[kLlr].size(), port_jobs_[kTx].size(), issue_order_.size(),
                exact_pending_.size(), kb_pending_.size());
    for (int c = 0; c < kNumCtx; ++c) {
      const int id = ctx_job_[c];
      if (id < 0) continue;
      const Job& job = jobs_[id];
      std::printf("  ctx %d: job %d kind %d issued %zu/%zu killed %d formed %d sent %d in flight %d\n",
                  c, id, job.kind, job.issued, job.elements.size(), job.killed, job.formed,
                  job.sent, in_flight_[c]);
    }
  }

  PrimBench bench_;
  std::unique_ptr<Vhmd_egress> top_;
  std::vector<Job> jobs_;
  std::deque<int> order_[2];
  std::deque<int> issue_order_;
  std::deque<int> port_jobs_[2];
  std::deque<std::pair<int, bool>> elements_expected_;
  std::deque<Pending> exact_pending_;
  std::deque<Pending> kb_pending_;
  int ctx_job_[kNumCtx] = {-1, -1, -1, -1};
  int in_flight_[kNumCtx] = {0, 0, 0, 0};
  int credits_ = kDepth;
  int kb_credits_ = kKbDepth;
  int checked_ = 0;
  int kills_ = 0;
  int xa_left_ = 0;
  int xa_job_ = -1;
  int xa_element_ = 0;
  uint64_t xa_seq_ = 0;
  int most_in_flight_ = 0;
  uint64_t last_kb_issue_ = 0;
  uint64_t exact_last_due_ = 0;
  uint64_t kb_last_due_ = 0;
  uint64_t issued_total_ = 0;
  uint64_t done_total_ = 0;
  uint64_t beats_written_ = 0;
  uint64_t beats_out_ = 0;
  uint64_t kb_written_ = 0;
  uint64_t exact_overtakes_ = 0;
  uint64_t kb_overtakes_ = 0;
  uint64_t port_beats_[2] = {0, 0};
  uint64_t port_eoj_[2] = {0, 0};
};

// Jobs of both directions and both uplink modes with both consumers mostly
// ready
void phase_mixed(Bench& tb) {
  tb.ready_rate[kLlr] = 0.9;
  tb.ready_rate[kTx] = 0.9;
  tb.issue_rate = 0.9;
  for (int i = 0; i < 40; ++i) tb.add_random_job();
  tb.run("mixed directions and modes", 200000);
}

// Light random backpressure on each port in turn and on both
void phase_backpressure(Bench& tb) {
  const double rates[3][2] = {{0.2, 1.0}, {1.0, 0.2}, {0.3, 0.3}};
  for (const auto& rate : rates) {
    tb.ready_rate[kLlr] = rate[0];
    tb.ready_rate[kTx] = rate[1];
    tb.issue_rate = 1.0;
    for (int i = 0; i < 30; ++i) tb.add_random_job();
    tb.run("backpressure", 400000);
  }
}

// The search returns its beats long after the exact and TX beats of later
// elements, or the demapper returns its beats after the search has returned
// those of later K-best elements
void phase_overtake(Bench& tb, bool search_late) {
  tb.ready_rate[kLlr] = 1.0;
  tb.ready_rate[kTx] = 1.0;
  tb.issue_rate = 1.0;
  if (search_late) {
    tb.search_min = 150;
    tb.search_max = kSearchMax;
    tb.demap_min = 0;
    tb.demap_max = 3;
  } else {
    tb.search_min = 1;
    tb.search_max = 4;
    tb.demap_min = 30;
    tb.demap_max = 60;
  }
  const uint64_t exact_before = tb.exact_overtakes();
  const uint64_t kb_before = tb.kb_overtakes();
  for (int i = 0; i < 24; ++i) {
    tb.add_job(i % 2 == 0 ? kKbest : (i % 4 == 1 ? kExact : kDownlink));
  }
  tb.run(search_late ? "K-best beats after later exact beats" : "exact beats after later K-best beats",
         400000);
  const uint64_t exact = tb.exact_overtakes() - exact_before;
  const uint64_t kb = tb.kb_overtakes() - kb_before;
  std::printf("[egress] %llu exact beats ahead of earlier K-best elements, %llu K-best beats ahead "
              "of earlier exact elements\n",
              static_cast<unsigned long long>(exact), static_cast<unsigned long long>(kb));
  tb.base().check(search_late ? exact > 100 : kb > 20, "the stores were not overtaken");
  tb.search_min = 20;
  tb.search_max = kSearchMax;
  tb.demap_min = 0;
  tb.demap_max = 20;
}

// A stalled LLR consumer lets apply fill both stores, so the order record
// holds an element for every credit
void phase_full_record(Bench& tb) {
  tb.ready_rate[kLlr] = 1.0;
  tb.ready_rate[kTx] = 1.0;
  tb.issue_rate = 1.0;
  tb.short_llr = true;
  tb.max_groups = 1;
  tb.min_elements = kKbDepth;
  tb.max_elements = kKbDepth;
  tb.add_job(kKbest);
  tb.min_elements = 2 * kDepth;
  tb.max_elements = 2 * kDepth;
  tb.add_job(kExact);
  tb.min_elements = 1;
  tb.max_elements = 60;
  for (int i = 0; i < 6; ++i) tb.add_job(i % 2 == 0 ? kExact : kKbest);
  tb.clear_most_in_flight();
  tb.stall[kLlr] = true;
  tb.run_cycles(3000);
  tb.stall[kLlr] = false;
  tb.run("order record full", 200000);
  std::printf("[egress] %d elements in flight at most\n", tb.most_in_flight());
  tb.base().check(tb.most_in_flight() >= kDepth + kKbDepth - 2,
                  "only %d elements in flight, the record was not filled", tb.most_in_flight());
  tb.short_llr = false;
  tb.max_groups = 3;
  tb.max_elements = 12;
}

// A consumer that stops for a long time delays the other port's later jobs
// and corrupts nothing
void phase_stall(Bench& tb, int port) {
  tb.ready_rate[kLlr] = 1.0;
  tb.ready_rate[kTx] = 1.0;
  tb.issue_rate = 1.0;
  const int other = 1 - port;
  const Kind other_kind = other == kTx ? kDownlink : kKbest;
  const Kind port_kind = port == kTx ? kDownlink : kKbest;
  const int before = tb.add_job(other_kind);
  tb.add_job(other == kTx ? kDownlink : kExact);
  const int stalled = tb.add_job(port_kind);
  tb.add_job(port == kTx ? kDownlink : kExact);
  const int after = tb.add_job(other_kind);
  tb.add_job(other == kTx ? kDownlink : kExact);
  tb.stall[port] = true;
  tb.run_cycles(4000);
  tb.base().check(tb.sent(before) && tb.sent(before + 1),
                  "%s jobs ahead of the stalled %s job did not finish", kPortName[other],
                  kPortName[port]);
  tb.base().check(!tb.sent(stalled) && !tb.sent(after), "a job ended behind the stalled %s job",
                  kPortName[port]);
  tb.stall[port] = false;
  tb.run(port == kLlr ? "LLR stalled, then released" : "TX stalled, then released", 200000);
}

// Kills at random points, including while K-best elements are in the search
void phase_kills(Bench& tb) {
  tb.ready_rate[kLlr] = 0.7;
  tb.ready_rate[kTx] = 0.7;
  tb.issue_rate = 0.8;
  tb.kill_rate = 0.01;
  for (int i = 0; i < 80; ++i) tb.add_random_job();
  const int before = tb.kills();
  tb.run("kills", 600000);
  tb.kill_rate = 0.0;
  tb.base().check(tb.kills() - before >= 10, "only %d kills", tb.kills() - before);
  std::printf("[egress] %d jobs killed\n", tb.kills() - before);
}

}  // namespace

int main(int argc, char** argv) {
  Bench tb(argc, argv);
  tb.reset();
  phase_mixed(tb);
  phase_backpressure(tb);
  phase_overtake(tb, true);
  phase_overtake(tb, false);
  phase_full_record(tb);
  phase_stall(tb, kLlr);
  phase_stall(tb, kTx);
  phase_kills(tb);
  tb.base().check(tb.eoj_out(kTx) > 50 && tb.eoj_out(kLlr) > 50 && tb.kb_beats() > 1000,
                  "too few end-of-job or K-best beats: LLR %llu, TX %llu, K-best %llu",
                  static_cast<unsigned long long>(tb.eoj_out(kLlr)),
                  static_cast<unsigned long long>(tb.eoj_out(kTx)),
                  static_cast<unsigned long long>(tb.kb_beats()));
  return tb.finish();
}
