// Ingest unit testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../prim_common/prim_tb.h"
#include "Vhmd_ingest.h"
#include "Vhmd_ingest___024root.h"

#ifndef TB_NUM_ANT
#define TB_NUM_ANT 64
#endif

namespace {

constexpr int kNumAnt = TB_NUM_ANT;
constexpr int kNumBlocks = kNumAnt / 16;
constexpr int kNumCtx = 4;
constexpr int kQueueDepth = 8;
constexpr int kPorts = 3;
constexpr int kCe = 0;
constexpr int kRx = 1;
constexpr int kSym = 2;
constexpr int kUplink = 0;
constexpr int kDownlink = 1;
constexpr int kSymbols = 14;
constexpr int kGateLimit = 780;
constexpr int kKbTail = 14 + 186 + 3;
constexpr int kBufferBeats = 1344;
constexpr int kBuildForming = 0xffff;
constexpr int kShortBuild = 146;
constexpr int kApplyElement = 168;
constexpr size_t kInputBeats = 2;

enum Status { kOk = 0, kAbort = 1, kTag = 2, kIndex = 3, kShort = 4, kLong = 5 };

const char* const kPortName[kPorts] = {"CE", "RX", "SYM"};
const char* const kStatusName[6] = {"OK", "ABORT", "TAG", "INDEX", "SHORT", "LONG"};

using Data = std::array<uint32_t, 16>;

// Job description, as pushed
struct Spec {
  int tag = 0;
  int dir = kUplink;
  int layers = 1;
  uint64_t mask = 0;
  int gsize = 0;
  int groups = 1;
  bool kbest = false;
};

// The estimate gate: the work ahead, with the K-best search tail counted
// once as the larger of the tail ahead and a K-best group's own search, less
// the group's estimate beats, within the limit
bool gate_admits(const Spec& spec, int queued, int tail, int pending) {
  int blocks = 0;
  for (int block = 0; block < kNumBlocks; ++block) blocks += ((spec.mask >> (16 * block)) & 0xffff) != 0;
  const int beats = blocks * spec.layers;
  const bool kbest = spec.kbest && spec.dir == kUplink;
  const int own = kbest ? kKbTail : 0;
  const int counted_tail = std::max(tail, own);
  const int need = queued - tail + pending + std::max(0, counted_tail - beats);
  return need <= kGateLimit;
}

// A group in the weight build stand-in, with its build cycles left (R), its
// apply estimate (P) and its build estimate (B)
struct BuildGroup {
  int forming = 3;
  int left = 0;
  int apply = 0;
  int build = 0;
};

// With no head the CE port judges the next group as the strictest one, a
// K-best group of no estimate beats
Spec strictest_spec() {
  Spec spec;
  spec.dir = kUplink;
  spec.kbest = true;
  return spec;
}

int subcarriers(const Spec& spec) { return spec.gsize == 0 ? 12 : spec.gsize == 1 ? 24 : 48; }

std::vector<int> active_blocks(const Spec& spec) {
  std::vector<int> blocks;
  for (int block = 0; block < kNumBlocks; ++block) {
    if ((spec.mask >> (16 * block)) & 0xffff) blocks.push_back(block);
  }
  return blocks;
}

uint32_t lane_enable(const Spec& spec, int block) {
  return static_cast<uint32_t>((spec.mask >> (16 * block)) & 0xffff);
}

Data mask_lanes(const Data& data, uint32_t enable) {
  Data out{};
  for (int lane = 0; lane < 16; ++lane) out[lane] = ((enable >> lane) & 1) ? data[lane] : 0;
  return out;
}

bool uses_port(int dir, int port) {
  return port == kCe || (port == kRx ? dir == kUplink : dir == kDownlink);
}

// Where a beat sits in its group, by the beat-order rules
struct Position {
  int symbol = 0;
  int block = 0;
  int layer = 0;
  bool element_first = false;
  bool element_last = false;
  bool group_last = false;
};

int beats_per_group(const Spec& spec, int port) {
  const int blocks = static_cast<int>(active_blocks(spec).size());
  if (port == kCe) return blocks * spec.layers;
  if (port == kRx) return kSymbols * subcarriers(spec) * blocks;
  return kSymbols * subcarriers(spec);
}

Position position(const Spec& spec, int port, int beat) {
  const std::vector<int> blocks = active_blocks(spec);
  const int nb = static_cast<int>(blocks.size());
  Position pos;
  pos.group_last = beat == beats_per_group(spec, port) - 1;
  if (port == kCe) {
    pos.block = blocks[beat / spec.layers];
    pos.layer = beat % spec.layers;
  } else if (port == kRx) {
    pos.symbol = beat / (subcarriers(spec) * nb);
    pos.block = blocks[beat % nb];
    pos.element_first = beat % nb == 0;
    pos.element_last = beat % nb == nb - 1;
  } else {
    pos.symbol = beat / subcarriers(spec);
    pos.element_first = true;
    pos.element_last = true;
  }
  return pos;
}

uint32_t make_tuser(int tag, int group, int symbol) {
  return static_cast<uint32_t>((tag & 0xff) | ((group & 0x3ff) << 8) | ((symbol & 0xf) << 18));
}

int tuser_tag(uint32_t tuser) { return tuser & 0xff; }
int tuser_group(uint32_t tuser) { return (tuser >> 8) & 0x3ff; }
int tuser_symbol(uint32_t tuser) { return (tuser >> 18) & 0xf; }

struct Beat {
  Data data{};
  uint32_t tuser = 0;
  bool tlast = false;
  int job = -1;
  bool first = false;  // marked at its take as a beat that can start a group
};

// Expected beats at the two outputs
struct CeBeat {
  int job;
  Data data;
  int bank, ctx, tag, group, first, last, seq;
  int block, layer;
  bool group_last;
};

struct SampleBeat {
  Data data;
  int ctx, group, symbol, block;
  bool element_first, element_last, group_last, job_last;
};

struct PortProgress {
  bool ended = false;
  bool finished = false;
  bool started = false;
  int status = kOk;
  int group = 0;
  int beat = 0;
  int done_reports = 0;
  int expect_status = -1;
};

struct Job {
  int id = 0;
  Spec spec;
  bool pushed = false;
  bool queued = false;
  bool dead = false;
  bool admitted = false;
  bool freed = false;
  int ctx = -1;
  int bank = 0;
  bool has_bank = false;
  uint64_t admit_cycle = 0;
  uint64_t free_at = 0;
  bool kill_raised = false;
  bool kill_wanted = false;
  uint64_t kill_cycle = 0;
  bool checked = false;
  bool port_done[kPorts] = {false, false, false};
  PortProgress port[kPorts];
  int ce_groups_started = 0;
  int ce_groups_reported = 0;
  int ce_group_seq = 0;
  int ce_unmarked_starts = 0;
  std::vector<SampleBeat> samples;
  size_t samples_taken = 0;
  bool samples_skipped = false;
  bool expect_complete = false;
  bool uses(int port) const { return uses_port(spec.dir, port); }
  int writer() const { return spec.dir == kUplink ? kRx : kSym; }
};

struct Driver {
  std::deque<Beat> script;
  bool offering = false;
  Beat current;
  double rate = 1.0;
  bool paused = false;
};

// What one cycle looked like before its clock edge
struct Cycle {
  bool offered[kPorts];
  bool transfer[kPorts];
  Beat beat[kPorts];
  bool take[kPorts];
  bool ce_out_valid;
  bool kill[kNumCtx];
  int ctx_job[kNumCtx];
  bool head_valid[kPorts];
  int head_ctx[kPorts];
  bool win_close[kPorts];
  bool ce_fire;
  CeBeat ce;
  bool samp_fire;
  SampleBeat samp;
  int gate_queued;
  int gate_tail;
  int gate_pending;
  int gate_short;
  bool ce_others;
};

struct Reports {
  bool job_done[kPorts];
  int job_done_ctx[kPorts];
  bool err[kPorts];
  int err_ctx[kPorts];
  int err_status[kPorts];
  bool stray[kPorts];
  bool stray_valid[kPorts];
  int stray_ctx[kPorts];
  bool win_open[kPorts];
  int win_tag[kPorts];
  bool group_done;
  int group_ctx;
};

struct Window {
  bool open = false;
  int tag = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv) : bench_(argc, argv), top_(new Vhmd_ingest(bench_.context())) {
    const std::string path = argv[0];
    name_ = path.substr(path.find_last_of('/') + 1);
  }

  const char* name() const { return name_.c_str(); }

  PrimBench& base() { return bench_; }

  // Stimulus helpers
  Data random_data() {
    Data data;
    for (auto& word : data) word = static_cast<uint32_t>(bench_.uniform(0, 0xffffffffu));
    return data;
  }

  uint64_t random_mask(int min_blocks, int max_blocks, bool sparse) {
    for (;;) {
      uint64_t mask = 0;
      const int blocks = static_cast<int>(bench_.uniform(min_blocks, max_blocks));
      std::vector<int> order;
      for (int block = 0; block < kNumBlocks; ++block) order.push_back(block);
      for (int i = kNumBlocks - 1; i > 0; --i) {
        std::swap(order[i], order[bench_.uniform(0, i)]);
      }
      for (int i = 0; i < blocks; ++i) {
        const uint64_t bits = sparse ? bench_.uniform(1, 0xffff) : 0xffff;
        mask |= bits << (16 * order[i]);
      }
      if (__builtin_popcountll(mask) >= 8) return mask;
    }
  }

  int fresh_tag() {
    for (int tries = 0; tries < 512; ++tries) {
      const int tag = next_tag_;
      next_tag_ = (next_tag_ + 1) % 0xe0;
      if (!tag_in_use(tag)) return tag;
    }
    bench_.check(false, "no free tag");
    return 0;
  }

  bool tag_in_use(int tag) {
    for (const Job& job : jobs_) {
      if (job.pushed && !job.freed && job.spec.tag == tag) return true;
    }
    for (int port = 0; port < kPorts; ++port) {
      if (window_[port].open && window_[port].tag == tag) return true;
    }
    return false;
  }

  Spec random_spec(int dir, int max_gsize, int max_groups, bool sparse) {
    Spec spec;
    spec.tag = fresh_tag();
    spec.dir = dir;
    spec.mask = random_mask(1, kNumBlocks, sparse);
    const int enabled = __builtin_popcountll(spec.mask);
    spec.layers = static_cast<int>(bench_.uniform(1, std::min(16, enabled)));
    spec.gsize = static_cast<int>(bench_.uniform(0, max_gsize));
    spec.groups = static_cast<int>(bench_.uniform(1, max_groups));
    return spec;
  }

  int add_job(const Spec& spec) {
    Job job;
    job.id = static_cast<int>(jobs_.size());
    job.spec = spec;
    jobs_.push_back(job);
    return job.id;
  }

  Job& job(int id) { return jobs_[id]; }

  // Beats of a job on one port, every field right
  std::vector<Beat> beats(int id, int port) {
    const Job& job = jobs_[id];
    std::vector<Beat> out;
    const int count = beats_per_group(job.spec, port);
    for (int group = 0; group < job.spec.groups; ++group) {
      for (int beat = 0; beat < count; ++beat) {
        const Position pos = position(job.spec, port, beat);
        Beat b;
        b.data = random_data();
        b.job = id;
        // The CE port ignores SYMBOL and every input port ignores TUSER[23:22]
        const int symbol = port == kCe ? static_cast<int>(bench_.uniform(0, 15)) : pos.symbol;
        b.tuser = make_tuser(job.spec.tag, group, symbol) |
                  (static_cast<uint32_t>(bench_.uniform(0, 3)) << 22);
        b.tlast = pos.group_last;
        out.push_back(b);
      }
    }
    return out;
  }

  void send(int port, const std::vector<Beat>& list) {
    for (const Beat& b : list) driver_[port].script.push_back(b);
  }

  void send_job(int id) {
    const Job& job = jobs_[id];
    send(kCe, beats(id, kCe));
    send(job.writer(), beats(id, job.writer()));
  }

  void push(int id) { push_list_.push_back(id); }

  void abort(int id) { abort_list_.push_back(id); }

  void close_window(int port) { win_close_next_[port] = true; }

  // Run until everything is drained
  bool run(const char* name, uint64_t limit, const std::function<void()>& hook = nullptr) {
    const uint64_t start = bench_.cycle();
    while (!drained()) {
      if (hook) hook();
      step();
      if (bench_.cycle() - start > limit) {
        bench_.check(false, "%s: not drained after %llu cycles", name,
                     static_cast<unsigned long long>(limit));
        dump();
        return false;
      }
    }
    finish_phase(name);
    bench_.progress(name);
    return true;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int port = 0; port < kPorts; ++port) driver_[port].offering = false;
    for (int cycle = 0; cycle < cycles; ++cycle) {
      // Offer beats during reset, which must not be taken
      set_port(kCe, true, random_data(), 0, false);
      set_port(kRx, true, random_data(), 0, false);
      set_port(kSym, true, random_data(), 0, false);
      top_->m_ce_ready = 1;
      top_->m_samp_ready = 1;
      top_->eval();
      bench_.check(!top_->s_axis_ce_tready && !top_->s_axis_rx_tready && !top_->s_axis_sym_tready,
                   "TREADY high in reset");
      bench_.check(!top_->m_ce_valid && !top_->m_samp_valid, "valid high in reset");
      bench_.tick(*top_);
    }
    top_->rst_n = 1;
    for (int port = 0; port < kPorts; ++port) {
      window_[port] = Window();
      held_[port].clear();
      head_[port] = -1;
      next_first_[port] = true;
    }
    ce_mark_next_ = true;
    ce_resync_ = false;
    last_ = Cycle();
    gate_queued_ = 0;
    gate_tail_ = 0;
    gate_pending_ = 0;
    gate_short_ = 0;
    build_.clear();
    seen_tail_ = 0;
    first_after_reset_ = true;
    ce_seq_ = 0;
    ce_ended_job_ = -1;
    ce_head_before_ = -1;
    ce_known_ = false;
    ce_others_ = false;
  }

  // Knobs
  double ce_ready_rate = 1.0;
  double samp_ready_rate = 1.0;
  bool samp_hold = false;
  int queued_cycles = 0;
  int pending_cycles = 0;
  // The build's report of the work ahead of a group of one or two estimate
  // beats. A pending report that a phase sets gets a short one drawn for it
  // in the next step, unless the phase sets both with set_build.
  int short_cycles = 0;
  int tail_cycles = 0;  // K-best search tail within queued_cycles
  // Hold the predicted work where the phase puts it, as the top does while
  // apply waits for an earlier group's samples. Otherwise it drains a cycle
  // of work every cycle, whatever the CE port does.
  bool work_held = false;
  // Free a killed job's context while its beats may still be in the buffer
  bool free_killed_early = true;
  // Hold this job's context, as the rest of the chip may
  int hold_context_job = -1;
  bool admit_enable = true;

  Driver& driver(int port) { return driver_[port]; }

  // Run a fixed number of cycles, drained or not
  void run_cycles(uint64_t cycles) {
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) step();
  }

  // Let the gate see the work just set before any beat is offered
  void settle_work() { run_cycles(4); }

  // Set both build reports
  void set_build(int pending, int short_report) {
    pending_cycles = pending;
    short_cycles = short_report;
    modelled_pending_ = pending;
  }

  // Draw a group of the build as a lone group of 12, 24 or 48 subcarriers
  // at one cycle an element, with a build estimate that is often longer
  BuildGroup draw_build_group() {
    BuildGroup group;
    group.apply = kApplyElement << bench_.uniform(0, 2);
    group.build = static_cast<int>(bench_.uniform(kShortBuild, 600));
    return group;
  }

  // Run the weight build stand-in, or stop it and clear both reports
  // Every CE group that leaves the block enters the build while it holds
  // fewer than two groups. Each build follows the one ahead, and at its end
  // the group's apply estimate joins the queued apply work.
  void model_build(bool on) {
    build_model_ = on;
    build_.clear();
    set_build(0, 0);
  }

  int oldest_running() const {
    for (int id : admit_order_) {
      const Job& job = jobs_[id];
      if (!job.freed && !job.kill_raised) return id;
    }
    return -1;
  }
  bool jobs_idle() const {
    if (!push_list_.empty() || !queue_.empty()) return false;
    for (const Job& job : jobs_) {
      if (job.pushed && !job.freed) return false;
    }
    return true;
  }
  uint64_t cycle() const { return bench_.cycle(); }
  uint64_t transfers(int port) const { return transfers_[port]; }
  uint64_t accepted(int port) const { return accepted_[port]; }
  size_t held(int port) const { return held_[port].size(); }
  uint64_t samples_out() const { return samples_out_; }
  uint64_t ce_out() const { return ce_out_; }
  bool tready(int port) const {
    return port == kCe ? top_->s_axis_ce_tready : port == kRx ? top_->s_axis_rx_tready
                                                              : top_->s_axis_sym_tready;
  }
  bool window_open(int port) const { return window_[port].open; }
  int ce_head() const { return head_[kCe]; }
  int window_tag(int port) const { return window_[port].tag; }
  const Cycle& last_cycle() const { return last_; }
  bool last_sample_element_first() const { return last_samp_first_; }

  // Coverage
  void count(const std::string& name) { ++coverage_[name]; }

  uint64_t seen(const std::string& name) const {
    const auto item = coverage_.find(name);
    return item == coverage_.end() ? 0 : item->second;
  }

  void require(const std::string& name, uint64_t minimum) {
    const uint64_t seen = this->seen(name);
    bench_.check(seen >= minimum, "coverage: %s seen %llu times, expected at least %llu",
                 name.c_str(), static_cast<unsigned long long>(seen),
                 static_cast<unsigned long long>(minimum));
  }

  void report_coverage() {
    for (const auto& item : coverage_) {
      std::printf("[%s] coverage %-32s %llu\n", name(), item.first.c_str(),
                  static_cast<unsigned long long>(item.second));
    }
  }

  int finish() {
    top_->final();
    return bench_.finish(200000);
  }

 private:
  void set_port(int port, bool valid, const Data& data, uint32_t tuser, bool last) {
    switch (port) {
      case kCe:
        top_->s_axis_ce_tvalid = valid;
        for (int i = 0; i < 16; ++i) top_->s_axis_ce_tdata[i] = data[i];
        top_->s_axis_ce_tuser = tuser;
        top_->s_axis_ce_tlast = last;
        break;
      case kRx:
        top_->s_axis_rx_tvalid = valid;
        for (int i = 0; i < 16; ++i) top_->s_axis_rx_tdata[i] = data[i];
        top_->s_axis_rx_tuser = tuser;
        top_->s_axis_rx_tlast = last;
        break;
      default:
        top_->s_axis_sym_tvalid = valid;
        for (int i = 0; i < 16; ++i) top_->s_axis_sym_tdata[i] = data[i];
        top_->s_axis_sym_tuser = tuser;
        top_->s_axis_sym_tlast = last;
        break;
    }
  }

  // Sequencer stand-in outputs
  int ctx_job(int ctx) const { return ctx_job_[ctx]; }

  int port_head(int port) const {
    int best = -1;
    for (int id : admit_order_) {
      const Job& job = jobs_[id];
      if (!job.freed && job.uses(port) && !job.port_done[port]) {
        best = id;
        break;
      }
    }
    return best;
  }

  void write_desc(int bank, const Spec& spec) {
    std::array<uint32_t, 14> words{};
    auto put = [&](int lsb, int width, uint64_t value) {
      for (int bit = 0; bit < width; ++bit) {
        if ((value >> bit) & 1) words[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
      }
    };
    put(0, 8, spec.tag);
    put(8, 1, spec.dir);
    put(12, 2, spec.gsize);
    put(15, 5, spec.layers);
    put(20, 10, spec.groups);
    put(30, 64, spec.mask);
    put(94, 32, bench_.uniform(0, 0xffffffffu));
    put(126, 32, bench_.uniform(0, 0xffffffffu));
    put(446, 1, spec.kbest);
    for (int i = 0; i < 14; ++i) {
      if (bank == 0) {
        top_->bank0_desc[i] = words[i];
      } else {
        top_->bank1_desc[i] = words[i];
      }
    }
  }

  void drive_sequencer() {
    uint32_t ctx_valid = 0, ctx_tag = 0, ctx_dir = 0, kill = 0;
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      const int id = ctx_job_[ctx];
      if (id < 0) continue;
      const Job& job = jobs_[id];
      ctx_valid |= 1u << ctx;
      ctx_tag |= static_cast<uint32_t>(job.spec.tag) << (8 * ctx);
      ctx_dir |= static_cast<uint32_t>(job.spec.dir) << ctx;
      if (job.kill_raised) kill |= 1u << ctx;
    }
    top_->ctx_valid = ctx_valid;
    top_->ctx_tag = ctx_tag;
    top_->ctx_dir = ctx_dir;
    top_->kill = kill;

    uint32_t queue_valid = 0, queue_dir = 0;
    uint64_t queue_tag = 0;
    for (size_t slot = 0; slot < queue_.size(); ++slot) {
      const Job& job = jobs_[queue_[slot]];
      if (job.dead) continue;
      queue_valid |= 1u << slot;
      queue_dir |= static_cast<uint32_t>(job.spec.dir) << slot;
      queue_tag |= static_cast<uint64_t>(job.spec.tag) << (8 * slot);
    }
    top_->queue_valid = queue_valid;
    top_->queue_tag = queue_tag;
    top_->queue_dir = queue_dir;

    int heads[kPorts];
    for (int port = 0; port < kPorts; ++port) heads[port] = port_head(port);
    auto head = [&](int port, CData& valid, CData& ctx, CData& bank) {
      valid = heads[port] >= 0;
      ctx = heads[port] >= 0 ? jobs_[heads[port]].ctx : 0;
      bank = heads[port] >= 0 ? jobs_[heads[port]].bank : 0;
    };
    head(kCe, top_->ce_job_valid, top_->ce_job_ctx, top_->ce_job_bank);
    head(kRx, top_->rx_job_valid, top_->rx_job_ctx, top_->rx_job_bank);
    head(kSym, top_->sym_job_valid, top_->sym_job_ctx, top_->sym_job_bank);
  }

  void drive_ports() {
    for (int port = 0; port < kPorts; ++port) {
      Driver& d = driver_[port];
      const bool pushed = d.script.empty() || d.script.front().job < 0 ||
                          jobs_[d.script.front().job].pushed;
      if (!d.offering && !d.script.empty() && pushed && !d.paused && bench_.chance(d.rate)) {
        d.offering = true;
        d.current = d.script.front();
        d.script.pop_front();
      }
      set_port(port, d.offering, d.current.data, d.current.tuser, d.current.tlast);
    }
  }

  // One clock cycle
  void step() {
    ce_known_ = head_[kCe] >= 0 && head_[kCe] == ce_head_before_;
    ce_head_before_ = head_[kCe];
    drive_sequencer();
    const bool others_now = ce_others_live();
    drive_ports();
    top_->m_ce_ready = bench_.chance(ce_ready_rate);
    top_->m_samp_ready = !samp_hold && bench_.chance(samp_ready_rate);
    top_->queued_apply_cycles = queued_cycles;
    top_->queued_tail_cycles = tail_cycles;
    if (build_model_) {
      report_build();
    } else if (pending_cycles != modelled_pending_) {
      draw_short();
    }
    top_->build_pending_cycles = pending_cycles;
    top_->build_short_cycles = short_cycles;
    top_->gram_idle = 1;
    uint32_t close = 0;
    for (int port = 0; port < kPorts; ++port) {
      if (win_close_next_[port]) close |= 1u << port;
    }
    top_->win_close = close;
    top_->eval();

    if (first_after_reset_) {
      bench_.check(!top_->s_axis_ce_tready && !top_->s_axis_rx_tready && !top_->s_axis_sym_tready,
                   "TREADY high in the first cycle after reset");
      bench_.check(!top_->ce_group_done && !top_->m_ce_valid && !top_->m_samp_valid,
                   "group report or beat in the first cycle after reset");
      first_after_reset_ = false;
    } else {
      // TREADY is high only while the input buffer has room, and exactly then
      // on the RX and SYM ports
      for (int port = 0; port < kPorts; ++port) {
        const bool room = held_[port].size() < kInputBeats;
        bench_.check(!tready(port) || room, "%s: TREADY high with %zu beats in the input buffer",
                     kPortName[port], held_[port].size());
        bench_.check(tready(port) || !room || (port == kCe && (next_first_[port] || !inner_free())),
                     "%s: TREADY low with %zu beats in the input buffer before a beat that does "
                     "not start a group, with the strictest group admitted or no other job live",
                     kPortName[port], held_[port].size());
      }
      check_ce_hold();
    }

    // Sample the cycle
    Cycle c{};
    for (int port = 0; port < kPorts; ++port) {
      c.offered[port] = driver_[port].offering;
      c.transfer[port] = driver_[port].offering && tready(port);
      c.beat[port] = driver_[port].current;
      c.win_close[port] = win_close_next_[port];
      win_close_next_[port] = false;
    }
    // When a port accepts the beat at its front is the one choice the rules
    // leave to the block (the CE limits and the sample buffer hold it), so
    // the bench reads it. Every other outcome comes from the rules.
    c.take[kCe] = top_->rootp->hmd_ingest__DOT__u_ce_port__DOT__take;
    c.take[kRx] = top_->rootp->hmd_ingest__DOT__u_rx_port__DOT__take;
    c.take[kSym] = top_->rootp->hmd_ingest__DOT__u_sym_port__DOT__take;
    c.ce_out_valid = top_->rootp->hmd_ingest__DOT__u_ce_gate__DOT__out_valid_reg;

    // Keep the work that decides the next cycle's TREADY
    // The gate judges the work of this cycle against limits that it
    // registered from the tail of the cycle before, taken one lower (a tail
    // of 0 stays 0), and its decision shows in the next cycle. The limits
    // hold no tail in the first cycle after reset.
    c.gate_queued = gate_queued_;
    c.gate_tail = gate_tail_;
    c.gate_pending = gate_pending_;
    c.gate_short = gate_short_;
    gate_queued_ = queued_cycles;
    gate_tail_ = std::max(0, seen_tail_ - 1);
    gate_pending_ = pending_cycles;
    gate_short_ = short_cycles;
    seen_tail_ = tail_cycles;
    if (!work_held) drain_work();
    c.ce_others = ce_others_;

    // Check the CE beat taken against the decision of the cycle before
    if (c.transfer[kCe] && next_first_[kCe]) check_ce_first_taken(c);
    if (c.transfer[kCe] && next_first_[kCe] && c.take[kCe]) {
      count("CE first beat taken as the front is accepted");
    }
    if (c.transfer[kCe] && !next_first_[kCe]) check_ce_inner_taken(c);
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      c.ctx_job[ctx] = ctx_job_[ctx];
      c.kill[ctx] = (top_->kill >> ctx) & 1;
    }
    c.head_valid[kCe] = top_->ce_job_valid;
    c.head_ctx[kCe] = top_->ce_job_ctx;
    c.head_valid[kRx] = top_->rx_job_valid;
    c.head_ctx[kRx] = top_->rx_job_ctx;
    c.head_valid[kSym] = top_->sym_job_valid;
    c.head_ctx[kSym] = top_->sym_job_ctx;

    c.ce_fire = top_->m_ce_valid && top_->m_ce_ready;
    if (c.ce_fire) {
      for (int i = 0; i < 16; ++i) c.ce.data[i] = top_->m_ce_data[i];
      const uint32_t tok = top_->m_ce_tok;
      c.ce.bank = tok & 1;
      c.ce.ctx = (tok >> 1) & 3;
      c.ce.tag = (tok >> 3) & 0xff;
      c.ce.group = (tok >> 11) & 0x3ff;
      c.ce.first = (tok >> 21) & 1;
      c.ce.last = (tok >> 22) & 1;
      c.ce.seq = (tok >> 23) & 0xf;
      c.ce.block = top_->m_ce_block;
      c.ce.layer = top_->m_ce_layer;
      c.ce.group_last = top_->m_ce_last;
    }
    if (build_model_) advance_build(c);
    if (top_->m_ce_valid) {
      bench_.check(!c.kill[(top_->m_ce_tok >> 1) & 3], "CE beat offered for a killed context");
    }

    c.samp_fire = top_->m_samp_valid && top_->m_samp_ready;
    if (top_->m_samp_valid || c.samp_fire) {
      for (int i = 0; i < 16; ++i) c.samp.data[i] = top_->m_samp_data[i];
      c.samp.ctx = top_->m_samp_ctx;
      c.samp.group = top_->m_samp_group;
      c.samp.symbol = top_->m_samp_symbol;
      c.samp.block = top_->m_samp_block;
      c.samp.element_last = top_->m_samp_re_last;
      c.samp.group_last = top_->m_samp_group_last;
      c.samp.job_last = top_->m_samp_job_last;
    }

    bench_.tick(*top_);
    read_reports();

    for (int port = 0; port < kPorts; ++port) model_port(port, c);
    check_ce(c);
    check_samples(c);
    check_group_done();
    update_sequencer(c);

    // Beats taken in this cycle are judged from the next one
    for (int port = 0; port < kPorts; ++port) {
      if (c.transfer[port]) {
        Beat b = c.beat[port];
        b.first = next_first_[port];
        if (port != kCe) next_first_[port] = b.tlast;
        held_[port].push_back(b);
        driver_[port].offering = false;
        ++transfers_[port];
      }
      if (port == kCe) next_first_[port] = ce_mark_next_;
      if (held_[port].size() == kInputBeats) count(std::string(kPortName[port]) + " buffer full");
    }
    if (c.samp_fire) ++samples_out_;
    if (c.transfer[kSym] && c.offered[kSym]) count("SYM beat transferred");
    if (c.offered[kRx] && !c.transfer[kRx] && !window_[kRx].open && used_full()) {
      count("RX held by a full buffer");
    }
    if (c.ce_fire) ++ce_out_;
    ce_others_ = others_now;
    last_ = c;
  }

  bool first_held(int port) const {
    return std::any_of(held_[port].begin(), held_[port].end(), [](const Beat& b) { return b.first; });
  }

  // Apply and the weight build work off their queued cycles one a cycle
  void drain_work() {
    queued_cycles = std::max(0, queued_cycles - 1);
    pending_cycles = std::max(0, pending_cycles - 1);
    short_cycles = std::max(0, short_cycles - 1);
    modelled_pending_ = pending_cycles;
    tail_cycles = std::min(tail_cycles, queued_cycles);
  }

  // Draw a short report for a pending report that a phase has set
  // The youngest group is drawn, and the short report counts it at its
  // apply estimate where the pending one counts a longer build estimate.
  // Neither report can then be below that apply estimate.
  void draw_short() {
    modelled_pending_ = pending_cycles;
    short_cycles = pending_cycles;
    if (pending_cycles == 0 || pending_cycles == kBuildForming || bench_.chance(0.25)) return;
    const BuildGroup group = draw_build_group();
    const int excess = std::max(0, group.build - group.apply);
    short_cycles = std::max(pending_cycles - excess, std::min(pending_cycles, group.apply));
  }

  // Form both reports of the build stand-in
  void report_build() {
    int pending = 0;
    int short_report = 0;
    const bool forming = std::any_of(build_.begin(), build_.end(),
                                     [](const BuildGroup& group) { return group.forming > 0; });
    if (forming) {
      pending = kBuildForming;
      short_report = kBuildForming;
    } else if (!build_.empty()) {
      const BuildGroup& youngest = build_.back();
      const int ahead = build_.size() == 1 ? youngest.left
                                           : std::max(build_.front().left + build_.front().apply,
                                                      youngest.left);
      pending = ahead + std::max(youngest.apply, youngest.build);
      short_report = ahead + std::max(youngest.apply, kShortBuild);
    }
    set_build(pending, short_report);
  }

  // Advance the build stand-in by a cycle
  void advance_build(const Cycle& c) {
    for (BuildGroup& group : build_) {
      if (group.forming > 0) {
        --group.forming;
      } else if (group.left > 0) {
        --group.left;
      }
    }
    while (!build_.empty() && build_.front().forming == 0 && build_.front().left == 0) {
      queued_cycles += build_.front().apply;
      build_.pop_front();
    }

    // Take a group that leaves the block
    if (c.ce_fire && c.ce.group_last && build_.size() < 2) {
      BuildGroup group = draw_build_group();
      group.left = group.build + (build_.empty() ? 0 : build_.back().left);
      build_.push_back(group);
      count("build stand-in took a group");
    }
  }

  // The group the CE port judges its next first beat as, in a cycle whose
  // TREADY the gate decided in the cycle before: the head's next group while
  // the head goes on, otherwise the strictest. In the first cycle in which a
  // job is the head it is still the strictest.
  bool ce_head_known() const { return ce_known_; }

  Spec ce_judged_spec() const {
    return ce_head_known() ? jobs_[head_[kCe]].spec : strictest_spec();
  }

  // Whether the limits that decide this cycle's TREADY admit the strictest
  // group, which a beat that continues a group needs
  // A beat inside a group can start a group of one or two estimate beats at
  // most, so the strictest group is judged with the build's short report.
  bool strict_admits_before() const {
    return gate_admits(strictest_spec(), gate_queued_, gate_tail_, gate_short_);
  }

  // Whether a job other than the CE head can still send estimate beats, from
  // what the bench drives in this cycle: a queued job that is not dead, or an
  // admitted one that has neither finished nor ended on the port. With no
  // such job a beat with another tag is dropped and cannot start a group.
  bool ce_others_live() const {
    for (int id : queue_) {
      if (!jobs_[id].dead) return true;
    }
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      const int id = ctx_job_[ctx];
      if (id >= 0 && id != head_[kCe] && !jobs_[id].port[kCe].ended) return true;
    }
    return false;
  }

  // Whether the cycle before lets a beat that continues a group in: the
  // strictest group admitted, or no other job live
  bool inner_free() const { return strict_admits_before() || !ce_others_; }

  // A first beat taken on the CE port, by the input port rules
  void check_ce_first_taken(const Cycle& c) {
    bench_.check(!first_held(kCe), "CE: first beat of a group taken with another group's first "
                                   "beat in the input buffer");
    bench_.check(!ce_resync_ || held_[kCe].empty(),
                 "CE: beat taken after an early end with %zu beats in the input buffer",
                 held_[kCe].size());
    const Spec spec = ce_judged_spec();
    bench_.check(gate_admits(spec, c.gate_queued, c.gate_tail, c.gate_pending),
                 "CE: first beat of a group taken with the CE limits shut (queued %d, tail %d, "
                 "build %d, %s head)",
                 c.gate_queued, c.gate_tail, c.gate_pending,
                 ce_head_known() ? "with a" : head_[kCe] >= 0 ? "a new" : "no");
    count(std::string("CE first beat taken, ") + (head_[kCe] >= 0 ? "head" : "no head"));
  }

  // A beat that continues a group taken on the CE port
  void check_ce_inner_taken(const Cycle& c) {
    const bool strict = gate_admits(strictest_spec(), c.gate_queued, c.gate_tail, c.gate_short);
    bench_.check(strict || !ce_others_,
                 "CE: beat inside a group taken with the strictest group shut and another job "
                 "live (queued %d, tail %d, short build %d)",
                 c.gate_queued, c.gate_tail, c.gate_short);
    if (!strict && !ce_others_) count("CE beat inside a group taken alone, strictest group shut");
  }

  // TREADY on the CE port, as the estimate gate decides it
  // The port decides in the cycle before, from the work of that cycle and
  // the limits the gate registered, with the gate's register empty and no beat entering it, so
  // that the beat finds the gate open at the front. A beat that continues a
  // group can still start the next job's group, so while another job is live
  // it needs the limits to admit the strictest group. The bench holds the
  // port to taking the beat whenever that allows, so that no group waits
  // needlessly. After an early end every beat waits for an empty buffer.
  void check_ce_hold() {
    const bool room = held_[kCe].size() < kInputBeats;
    const bool held_first = ce_resync_ ? !held_[kCe].empty() : first_held(kCe);
    const bool admits = gate_admits(ce_judged_spec(), gate_queued_, gate_tail_, gate_pending_) &&
                        !last_.ce_out_valid && !last_.take[kCe];
    const bool strict = strict_admits_before();
    const bool expect = room && (next_first_[kCe] ? !held_first && admits : inner_free());
    bench_.check(tready(kCe) == expect,
                 "CE: TREADY %d, expected %d (%zu held, next beat %s a group, first beat held %d, "
                 "limits admit %d, strictest admitted %d, other job live %d, %s head, queued %d, "
                 "tail %d, build %d, short build %d)",
                 tready(kCe), expect, held_[kCe].size(), next_first_[kCe] ? "starts" : "continues",
                 held_first, admits, strict, ce_others_,
                 ce_head_known() ? "known" : head_[kCe] >= 0 ? "new" : "no", gate_queued_,
                 gate_tail_, gate_pending_, gate_short_);

    // Count the cycles in which only the short report lets a beat inside a
    // group in while another job is live
    if (!next_first_[kCe] && ce_others_ && driver_[kCe].offering && strict &&
        !gate_admits(strictest_spec(), gate_queued_, gate_tail_, gate_pending_)) {
      count("CE beat inside a group let in by the short build report");
      if (tready(kCe)) count("CE beat inside a group taken by the short build report");
    }
    if (room && !tready(kCe) && driver_[kCe].offering) {
      if (next_first_[kCe]) {
        count(held_first ? "CE first beat held behind a first beat"
                         : "CE first beat held by the gate");
      } else {
        count("CE beat inside a group held by the strictest group");
        const int head = head_[kCe];
        if (head >= 0 && tuser_tag(driver_[kCe].current.tuser) != jobs_[head].spec.tag) {
          count("CE beat of another tag held inside a group");
        }
      }
      if (ce_resync_) count("CE beat held after an early end");
    }

    // In the first cycle of a head the next group is judged as the strictest
    // even where the head's own group would be admitted
    if (head_[kCe] >= 0 && !ce_head_known() && room && next_first_[kCe] && !held_first &&
        !last_.ce_out_valid && !last_.take[kCe] &&
        gate_admits(jobs_[head_[kCe]].spec, gate_queued_, gate_tail_, gate_pending_) &&
        !gate_admits(strictest_spec(), gate_queued_, gate_tail_, gate_pending_)) {
      count("CE first head cycle judged as the strictest group");
      if (driver_[kCe].offering) count("CE beat held in the first head cycle");
    }

    // In the cycle a head ends by an abort or an error the next group is not
    // known, so the hold must judge it as the strictest group even where the
    // limits still admit the ended head's group
    const int ended = ce_ended_job_;
    ce_ended_job_ = -1;
    if (ended >= 0 && room && next_first_[kCe] && !held_first && !last_.ce_out_valid &&
        !last_.take[kCe] &&
        gate_admits(jobs_[ended].spec, gate_queued_, gate_tail_, gate_pending_) &&
        !gate_admits(strictest_spec(), gate_queued_, gate_tail_, gate_pending_)) {
      count("CE head end judged as the strictest group");
    }
  }

  void read_reports() {
    Reports& r = reports_;
    r.job_done[kCe] = top_->ce_job_done;
    r.job_done_ctx[kCe] = top_->ce_job_done_ctx;
    r.job_done[kRx] = top_->rx_job_done;
    r.job_done_ctx[kRx] = top_->rx_job_done_ctx;
    r.job_done[kSym] = top_->sym_job_done;
    r.job_done_ctx[kSym] = top_->sym_job_done_ctx;
    r.err[kCe] = top_->ce_err_valid;
    r.err_ctx[kCe] = top_->ce_err_ctx;
    r.err_status[kCe] = top_->ce_err_status;
    r.err[kRx] = top_->rx_err_valid;
    r.err_ctx[kRx] = top_->rx_err_ctx;
    r.err_status[kRx] = top_->rx_err_status;
    r.err[kSym] = top_->sym_err_valid;
    r.err_ctx[kSym] = top_->sym_err_ctx;
    r.err_status[kSym] = top_->sym_err_status;
    r.stray[kCe] = top_->ce_stray;
    r.stray_valid[kCe] = top_->ce_stray_ctx_valid;
    r.stray_ctx[kCe] = top_->ce_stray_ctx;
    r.stray[kRx] = top_->rx_stray;
    r.stray_valid[kRx] = top_->rx_stray_ctx_valid;
    r.stray_ctx[kRx] = top_->rx_stray_ctx;
    r.stray[kSym] = top_->sym_stray;
    r.stray_valid[kSym] = top_->sym_stray_ctx_valid;
    r.stray_ctx[kSym] = top_->sym_stray_ctx;
    for (int port = 0; port < kPorts; ++port) {
      r.win_open[port] = (top_->win_open >> port) & 1;
      r.win_tag[port] = (top_->win_tag >> (8 * port)) & 0xff;
    }
    r.group_done = top_->ce_group_done;
    r.group_ctx = top_->ce_group_ctx;
  }

  // Port rules, from the interface specification
  bool live(int port, int tag, const Cycle& c) const {
    for (int id : queue_) {
      const Job& job = jobs_[id];
      if (!job.dead && job.uses(port) && job.spec.tag == tag) return true;
    }
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      const int id = c.ctx_job[ctx];
      if (id < 0) continue;
      const Job& job = jobs_[id];
      if (job.uses(port) && !job.port[port].ended && job.spec.tag == tag) return true;
    }
    return false;
  }

  // The oldest admitted job that uses the port and has not ended on it
  int model_head(int port, uint64_t admitted_before) const {
    for (int id : admit_order_) {
      const Job& job = jobs_[id];
      if (job.freed || !job.uses(port) || job.port[port].ended) continue;
      if (job.admit_cycle >= admitted_before) return -1;
      return id;
    }
    return -1;
  }

  void end_job(int id, int port, int status) {
    Job& job = jobs_[id];
    PortProgress& p = job.port[port];
    p.ended = true;
    p.status = status;
    if (port == kCe && p.beat > 0) {
      count("CE group cut short");
      // A group cut short still takes a sequence number and a report
      ce_seq_ = (ce_seq_ + 1) % 16;
    }
  }

  // Judge the beat at the front of the input buffer, by the port rules
  void model_port(int port, const Cycle& c) {
    Window& win = window_[port];
    const Reports& r = reports_;
    const uint64_t now = bench_.cycle() - 1;
    const std::string name = kPortName[port];
    const int head = head_[port];
    const bool head_killed = head >= 0 && c.kill[jobs_[head].ctx];
    const bool close = c.win_close[port];
    std::deque<Beat>& held = held_[port];
    bool expect_err = false;
    int err_status = 0;
    bool expect_done = false;
    bool head_ends = false;
    bool live_close = false;
    bool dropped = false;
    bool leaves = false;
    bool taken = false;
    bool finished = false;
    bool taken_last = false;

    // A job that ended early behind the head, before the port reaches it
    bool behind_end = false;
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      const int id = c.ctx_job[ctx];
      if (id < 0 || id == head || !jobs_[id].uses(port)) continue;
      const PortProgress& q = jobs_[id].port[port];
      if ((q.ended && !jobs_[id].port_done[port]) || (c.kill[ctx] && !q.ended)) behind_end = true;
    }

    // With no head, the port loads the job the sequencer offers, from the
    // next cycle, unless it has ended or is killed in this cycle
    int load = -1;
    if (head < 0 && c.head_valid[port]) {
      const int id = c.ctx_job[c.head_ctx[port]];
      if (id >= 0 && !jobs_[id].port[port].ended && !jobs_[id].port_done[port] &&
          !c.kill[c.head_ctx[port]]) {
        load = id;
      }
    }

    // Check the stray report of a beat that a window drops. It counts for
    // the oldest job on the port that has not ended, while that job has
    // accepted no beat.
    auto check_stray = [&]() {
      const int stray_head = model_head(port, now);
      const bool waiting = stray_head >= 0 && !jobs_[stray_head].port[port].started;
      bench_.check(r.stray[port], "%s: dropped beat not reported as stray", name.c_str());
      bench_.check(r.stray_valid[port] == waiting, "%s: stray charged %d, expected %d", name.c_str(),
                   r.stray_valid[port], waiting);
      if (waiting) count(name + " stray of head");
      if (!waiting && stray_head < 0) count(name + " dropped, no head");
      if (waiting && r.stray_valid[port]) {
        bench_.check(r.stray_ctx[port] == jobs_[stray_head].ctx, "%s: stray charged to ctx %d",
                     name.c_str(), r.stray_ctx[port]);
      }
    };

    if (!held.empty()) {
      const Beat& b = held.front();
      const int tag = tuser_tag(b.tuser);
      if (win.open && (tag == win.tag || !live(port, tag, c))) {
        // Rule 1, dropped by the window
        dropped = true;
        leaves = true;
        count(name + " dropped");
        check_stray();
      } else {
        // A live beat closes the window and is judged by the rules below
        live_close = win.open;
        if (head < 0 || head_killed) {
          // Rule 2, and a beat whose head is killed in this cycle also waits
          count(name + (head < 0 ? " beat waits for a head" : " beat waits for a killed head"));
        } else {
          Job& job = jobs_[head];
          PortProgress& p = job.port[port];
          if (tag != job.spec.tag) {
            // Rule 3, then rule 1 at once against the window the head opens.
            // A live beat stays to be judged against the next head.
            count(name + " TAG" + (p.started ? " after first beat" : " before first beat"));
            err_status = kTag;
            expect_err = true;
            expect_done = true;
            head_ends = true;
            end_job(head, port, kTag);
            if (!live(port, tag, c)) {
              dropped = true;
              leaves = true;
              count(name + " dropped by the TAG end's window");
              check_stray();
            }
          } else {
            const Position pos = position(job.spec, port, p.beat);
            const bool index_bad = tuser_group(b.tuser) != p.group ||
                                   (port != kCe && tuser_symbol(b.tuser) != pos.symbol);
            if (index_bad || (b.tlast != pos.group_last)) {
              // Rules 4 and 5, dropped
              err_status = index_bad ? kIndex : b.tlast ? kShort : kLong;
              count(name + " " + kStatusName[err_status]);
              expect_err = true;
              expect_done = true;
              head_ends = true;
              leaves = true;
              end_job(head, port, err_status);
            } else if (c.take[port]) {
              // Rule 6
              taken = true;
              taken_last = b.tlast;
              leaves = true;
              accept(head, port, b, pos, c);
              if (p.finished) {
                expect_done = true;
                head_ends = true;
                finished = true;
              }
            } else {
              count(name + " accept held");
            }
          }
        }
      }
    }
    bench_.check(!c.take[port] || taken, "%s: beat accepted against the rules", name.c_str());
    if (!dropped) {
      bench_.check(!r.stray[port], "%s: stray reported without a dropped beat", name.c_str());
    }

    if (expect_err) {
      bench_.check(r.err[port] && r.err_status[port] == err_status &&
                       r.err_ctx[port] == jobs_[head].ctx,
                   "%s: expected %s on ctx %d, got valid %d status %d ctx %d", name.c_str(),
                   kStatusName[err_status], jobs_[head].ctx, r.err[port], r.err_status[port],
                   r.err_ctx[port]);
    } else {
      bench_.check(!r.err[port], "%s: unexpected error %d on ctx %d", name.c_str(),
                   r.err_status[port], r.err_ctx[port]);
    }

    if (expect_done) {
      bench_.check(r.job_done[port] && r.job_done_ctx[port] == jobs_[head].ctx,
                   "%s: job end of ctx %d not reported", name.c_str(), jobs_[head].ctx);
    }

    // Kills end jobs at once
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      if (!c.kill[ctx] || c.ctx_job[ctx] < 0) continue;
      Job& job = jobs_[c.ctx_job[ctx]];
      if (job.uses(port) && !job.port[port].ended) {
        count(name + (job.id == head ? " kill of head" : " kill behind head"));
        end_job(job.id, port, kAbort);
      }
      if (job.id == head) head_ends = true;
    }

    // Job-done reports
    // A job that ended early opens its window in the cycle it is reported,
    // which for a job killed before its turn is when the port reaches it.
    int window_job = -1;
    if (r.job_done[port]) {
      const int ctx = r.job_done_ctx[port];
      const int id = c.ctx_job[ctx];
      bench_.check(c.head_valid[port] && c.head_ctx[port] == ctx,
                   "%s: job done for ctx %d, which is not the head", name.c_str(), ctx);
      bench_.check(id >= 0, "%s: job done for free ctx %d", name.c_str(), ctx);
      if (id >= 0) {
        Job& job = jobs_[id];
        bench_.check(job.port[port].ended, "%s: job done for ctx %d before it ended",
                     name.c_str(), ctx);
        ++job.port[port].done_reports;
        job.port_done[port] = true;
        if (!job.port[port].finished) window_job = id;
      }
    }
    if (window_job >= 0) {
      win.open = true;
      win.tag = jobs_[window_job].spec.tag;
      count(name + " window opened");
    } else if (live_close && win.open) {
      win.open = false;
      count(name + " window closed by live beat");
    } else if (close && win.open) {
      win.open = false;
      count(name + " window closed by register");
    }
    bench_.check(r.win_open[port] == win.open && (!win.open || r.win_tag[port] == win.tag),
                 "%s: window %d tag %d, expected %d tag %d", name.c_str(), r.win_open[port],
                 r.win_tag[port], win.open, win.tag);

    // Count a beat that leaves ahead of a group's first beat taken behind it
    if (port == kCe && leaves && held.size() == kInputBeats && !held[0].first && held[1].first) {
      count("CE beat left ahead of a held first beat");
    }

    if (port == kCe) mark_ce(c, head, head_ends, finished, behind_end, taken, taken_last,
                             held.size() - (leaves ? 1 : 0));

    // Move the head and the buffer on
    if (head >= 0 && head_ends) {
      head_[port] = -1;
      if (port == kCe) ce_ended_job_ = head;
    } else if (load >= 0) {
      head_[port] = load;
    }
    if (leaves) held.pop_front();
  }

  // Marks on the CE port, by the input port rules
  // A beat is marked after a beat with TLAST, after the last beat of the
  // head's group by count, and after an early end, until the head accepts a
  // beat that leaves the buffer empty. The end of a job behind the head
  // counts once no head goes on.
  void mark_ce(const Cycle& c, int head, bool head_ends, bool finished, bool behind_end, bool taken,
               bool taken_last, size_t stay) {
    const bool head_on = head >= 0 && !head_ends;
    const bool head_early = head >= 0 && head_ends && !finished;
    const bool early = head_early || (behind_end && !head_on);
    const bool clear = ce_resync_ && taken && stay == 0 && !c.transfer[kCe];
    const bool resync = early || (ce_resync_ && !clear);
    bool count_end = false;
    if (head_on && c.transfer[kCe]) {
      const Job& job = jobs_[head];
      const int left = beats_per_group(job.spec, kCe) - job.port[kCe].beat;
      count_end = left == static_cast<int>(stay) + 1;
    }
    if (early && !ce_resync_) count(head_early ? "CE early end of head" : "CE early end behind head");
    if (clear && !resync) count("CE resynchronized");
    if (resync) {
      ce_mark_next_ = true;
    } else if (ce_resync_) {
      ce_mark_next_ = taken_last;
    } else if (c.transfer[kCe]) {
      ce_mark_next_ = c.beat[kCe].tlast || count_end;
      if (count_end && !c.beat[kCe].tlast) count("CE group end by count without TLAST");
    } else {
      ce_mark_next_ = next_first_[kCe];
    }
    ce_resync_ = resync;
  }

  void accept(int id, int port, const Beat& b, const Position& pos, const Cycle& c) {
    Job& job = jobs_[id];
    PortProgress& p = job.port[port];
    const bool group_first = p.beat == 0;
    const bool job_last = pos.group_last && p.group == job.spec.groups - 1;
    if (port == kCe) {
      if (group_first) {
        // A beat taken under the hold met the limits at its take, so only a
        // group whose first beat was taken unmarked is held to them here,
        // as the strictest group in the head's first cycle
        const Spec judged = ce_head_known() ? job.spec : strictest_spec();
        bench_.check(b.first || gate_admits(judged, c.gate_queued, c.gate_tail, c.gate_pending),
                     "CE: first beat of group %d accepted with the gate shut (queued %d, tail %d, "
                     "build %d, %s head)",
                     p.group, c.gate_queued, c.gate_tail, c.gate_pending,
                     ce_head_known() ? "known" : "new");
        count(b.first ? "CE first beat accepted after its take" : "CE first beat accepted unmarked");
        if (!b.first) ++job.ce_unmarked_starts;
        job.ce_group_seq = ce_seq_;
        ++job.ce_groups_started;
      }
      CeBeat e;
      e.job = id;
      e.data = mask_lanes(b.data, lane_enable(job.spec, pos.block));
      e.bank = job.bank;
      e.ctx = job.ctx;
      e.tag = job.spec.tag;
      e.group = p.group;
      e.first = p.group == 0;
      e.last = p.group == job.spec.groups - 1;
      e.seq = job.ce_group_seq;
      e.block = pos.block;
      e.layer = pos.layer;
      e.group_last = pos.group_last;
      ce_expect_.push_back(e);
      if (pos.group_last) ce_seq_ = (ce_seq_ + 1) % 16;
    } else {
      SampleBeat s;
      // Disabled antennas, and layers at or above L, reach apply as zero
      const uint32_t layer_lanes = job.spec.layers >= 16 ? 0xffffu : (1u << job.spec.layers) - 1;
      s.data = mask_lanes(b.data, port == kRx ? lane_enable(job.spec, pos.block) : layer_lanes);
      s.ctx = job.ctx;
      s.group = p.group;
      s.symbol = pos.symbol;
      s.block = pos.block;
      s.element_first = pos.element_first;
      s.element_last = pos.element_last;
      s.group_last = pos.group_last;
      s.job_last = job_last;
      job.samples.push_back(s);
    }
    p.started = true;
    ++accepted_[port];
    if (pos.group_last) {
      p.beat = 0;
      ++p.group;
    } else {
      ++p.beat;
    }
    if (job_last) {
      p.finished = true;
      p.ended = true;
    }
  }

  // Channel estimates at the Gram stage
  void check_ce(const Cycle& c) {
    if (!c.ce_fire) return;
    while (!ce_expect_.empty()) {
      const CeBeat e = ce_expect_.front();
      ce_expect_.pop_front();
      const bool match = e.data == c.ce.data && e.bank == c.ce.bank && e.ctx == c.ce.ctx &&
                         e.tag == c.ce.tag && e.group == c.ce.group && e.first == c.ce.first &&
                         e.last == c.ce.last && e.seq == c.ce.seq && e.block == c.ce.block &&
                         e.layer == c.ce.layer && e.group_last == c.ce.group_last;
      if (match) return;
      if (jobs_[e.job].kill_raised) {
        count("CE beat dropped after kill");
        continue;
      }
      bench_.check(false,
                   "CE beat mismatch: got ctx %d tag %d group %d block %d layer %d seq %d, "
                   "expected ctx %d tag %d group %d block %d layer %d seq %d%s",
                   c.ce.ctx, c.ce.tag, c.ce.group, c.ce.block, c.ce.layer, c.ce.seq, e.ctx, e.tag,
                   e.group, e.block, e.layer, e.seq, e.data == c.ce.data ? "" : " (data differs)");
      return;
    }
    bench_.check(false, "CE beat with nothing expected");
  }

  void check_group_done() {
    if (!reports_.group_done) return;
    const int id = ctx_job_[reports_.group_ctx];
    bench_.check(id >= 0, "group done for a free context %d", reports_.group_ctx);
    if (id < 0) return;
    Job& job = jobs_[id];
    ++job.ce_groups_reported;
    bench_.check(job.ce_groups_reported <= job.ce_groups_started,
                 "more group reports than groups for ctx %d", job.ctx);
  }

  // Samples at the apply stage, in job order
  void check_samples(const Cycle& c) {
    if (!c.samp_fire) return;
    const SampleBeat& got = c.samp;
    if (!samp_element_open_) {
      bench_.check(!c.kill[got.ctx], "sample element of killed ctx %d presented", got.ctx);
    }
    for (;;) {
      if (samp_job_ >= admit_order_.size()) {
        bench_.check(false, "sample beat with no job left");
        return;
      }
      Job& job = jobs_[admit_order_[samp_job_]];
      const bool boundary = job.samples_taken == 0 ||
                            job.samples[job.samples_taken - 1].element_last;
      if (job.samples_taken < job.samples.size()) {
        const SampleBeat& e = job.samples[job.samples_taken];
        const bool match = e.data == got.data && e.ctx == got.ctx && e.group == got.group &&
                           e.symbol == got.symbol && e.block == got.block &&
                           e.element_last == got.element_last && e.group_last == got.group_last &&
                           e.job_last == got.job_last;
        if (match) {
          // A killed job's element never starts once the kill is up
          bench_.check(!(job.kill_raised && e.element_first),
                       "element of job tag %d started after its kill (ctx %d, freed %d, kill "
                       "now %d, beat %zu of %zu)",
                       job.spec.tag, job.ctx, job.freed, c.kill[job.ctx], job.samples_taken,
                       job.samples.size());
          ++job.samples_taken;
          samp_element_open_ = !e.element_last;
          last_samp_first_ = e.element_first;
          if (e.job_last) ++samp_job_;
          return;
        }
      }
      const PortProgress& w = job.port[job.writer()];
      if (job.kill_raised && boundary && w.ended) {
        if (job.samples_taken < job.samples.size()) count("samples skipped after kill");
        job.samples_skipped = true;
        ++samp_job_;
        continue;
      }
      if (w.finished && job.samples_taken == job.samples.size()) {
        ++samp_job_;
        continue;
      }
      bench_.check(false,
                   "sample mismatch in job %d (tag %d): got ctx %d group %d symbol %d block %d "
                   "last %d/%d/%d, beat %zu of %zu",
                   job.id, job.spec.tag, got.ctx, got.group, got.symbol, got.block,
                   got.element_last, got.group_last, got.job_last, job.samples_taken,
                   job.samples.size());
      return;
    }
  }

  bool samples_settled(const Job& job) const {
    if (!job.uses(kRx) && !job.uses(kSym)) return true;
    if (job.samples_taken == job.samples.size() && job.port[job.writer()].finished) return true;
    if (job.kill_raised) {
      if (free_killed_early) return !(samp_element_open_ && current_sample_job() == job.id);
      return job.samples_skipped || job.samples_taken == job.samples.size();
    }
    return false;
  }

  // Beats accepted on the writing ports and not yet out of the buffer
  bool used_full() const {
    uint64_t stored = 0;
    for (const Job& job : jobs_) {
      if (job.admitted && !job.freed && !job.samples_skipped) {
        stored += job.samples.size() - job.samples_taken;
      }
    }
    return stored + 4 >= kBufferBeats;
  }

  int current_sample_job() const {
    return samp_job_ < admit_order_.size() ? admit_order_[samp_job_] : -1;
  }

  // Sequencer stand-in state
  void update_sequencer(const Cycle& c) {
    const uint64_t now = bench_.cycle();
    (void)c;

    // Errors raise the kill level
    for (int port = 0; port < kPorts; ++port) {
      if (reports_.err[port]) {
        const int id = ctx_job_[reports_.err_ctx[port]];
        if (id >= 0) jobs_[id].kill_wanted = true;
      }
    }

    // Push
    while (!push_list_.empty() && queue_.size() < kQueueDepth) {
      Job& job = jobs_[push_list_.front()];
      push_list_.pop_front();
      job.pushed = true;
      job.queued = true;
      queue_.push_back(job.id);
    }

    // Aborts
    for (int id : abort_list_) {
      Job& job = jobs_[id];
      if (job.queued) {
        job.dead = true;
      } else if (job.admitted && !job.freed) {
        job.kill_wanted = true;
      }
    }
    abort_list_.clear();

    // Raise at most one new kill a cycle, so that windows open one at a time
    bool raised = false;
    for (int ctx = 0; ctx < kNumCtx && !raised; ++ctx) {
      const int id = ctx_job_[ctx];
      if (id >= 0 && jobs_[id].kill_wanted && !jobs_[id].kill_raised) {
        jobs_[id].kill_raised = true;
        jobs_[id].kill_cycle = now;
        raised = true;
      }
    }

    // Free contexts and banks
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      const int id = ctx_job_[ctx];
      if (id < 0) continue;
      Job& job = jobs_[id];
      bool ports_done = true;
      for (int port = 0; port < kPorts; ++port) {
        if (job.uses(port) && !job.port_done[port]) ports_done = false;
      }
      if (ports_done && job.has_bank) {
        bank_job_[job.bank] = -1;
        job.has_bank = false;
      }
      // A kill level is seen for at least one cycle before the context goes
      const bool kill_seen = !job.kill_raised || now > job.kill_cycle + 1;
      const bool ready = ports_done && kill_seen &&
                         job.ce_groups_reported == job.ce_groups_started && samples_settled(job);
      if (!ready || id == hold_context_job) {
        job.free_at = 0;
        continue;
      }
      if (job.free_at == 0) job.free_at = now + bench_.uniform(0, 6);
      if (now >= job.free_at) {
        job.freed = true;
        ctx_job_[ctx] = -1;
        ctx_freed_cycle_[ctx] = now;
      }
    }

    // Admit the queue head
    if (admit_enable && !queue_.empty()) {
      Job& job = jobs_[queue_.front()];
      int ctx = -1;
      for (int i = kNumCtx - 1; i >= 0; --i) {
        if (ctx_job_[i] < 0 && ctx_freed_cycle_[i] < now) ctx = i;
      }
      int bank = -1;
      for (int i = 1; i >= 0; --i) {
        if (bank_job_[i] < 0) bank = i;
      }
      const bool ok = ctx >= 0 && (job.dead ? !raised : bank >= 0);
      if (ok) {
        queue_.pop_front();
        job.queued = false;
        job.admitted = true;
        job.ctx = ctx;
        job.admit_cycle = now;
        ctx_job_[ctx] = job.id;
        admit_order_.push_back(job.id);
        if (job.dead) {
          count("dead job admitted");
          job.kill_raised = true;
          job.kill_cycle = now;
          job.bank = 0;
        } else {
          job.bank = bank;
          job.has_bank = true;
          bank_job_[bank] = job.id;
          write_desc(bank, job.spec);
        }
      }
    }
  }

  bool drained() const {
    if (!push_list_.empty() || !queue_.empty()) return false;
    for (int port = 0; port < kPorts; ++port) {
      if (driver_[port].offering || !driver_[port].script.empty() || !held_[port].empty()) {
        return false;
      }
    }
    for (const Job& job : jobs_) {
      if (job.pushed && !job.freed) return false;
    }
    return true;
  }

  void finish_phase(const char* name) {
    for (Job& job : jobs_) {
      if (job.checked || !job.pushed) continue;
      job.checked = true;
      for (int port = 0; port < kPorts; ++port) {
        if (!job.uses(port)) continue;
        const PortProgress& p = job.port[port];
        bench_.check(p.done_reports == 1, "%s: job tag %d has %d done reports on %s", name,
                     job.spec.tag, p.done_reports, kPortName[port]);
        if (p.expect_status >= 0) {
          bench_.check(p.status == p.expect_status && p.ended,
                       "%s: job tag %d ended %s on %s, expected %s", name, job.spec.tag,
                       kStatusName[p.status], kPortName[port], kStatusName[p.expect_status]);
        }
      }
      if (job.expect_complete) {
        bench_.check(!job.kill_raised && job.port[kCe].finished &&
                         job.port[job.writer()].finished &&
                         job.samples_taken == job.samples.size(),
                     "%s: job tag %d did not complete (kill %d, CE %s, %s %s, samples %zu/%zu)",
                     name, job.spec.tag, job.kill_raised, kStatusName[job.port[kCe].status],
                     kPortName[job.writer()], kStatusName[job.port[job.writer()].status],
                     job.samples_taken, job.samples.size());
      }
      bench_.check(job.ce_groups_reported == job.ce_groups_started,
                   "%s: job tag %d has %d of %d group reports", name, job.spec.tag,
                   job.ce_groups_reported, job.ce_groups_started);
      if (!job.kill_raised) {
        bench_.check(job.samples_taken == job.samples.size(),
                     "%s: job tag %d delivered %zu of %zu samples", name, job.spec.tag,
                     job.samples_taken, job.samples.size());
      }
    }
    for (const CeBeat& e : ce_expect_) {
      bench_.check(jobs_[e.job].kill_raised, "%s: CE beat of job tag %d never sent", name, e.tag);
    }
    ce_expect_.clear();
  }

  void dump() {
    std::printf("state at cycle %llu\n", static_cast<unsigned long long>(bench_.cycle()));
    for (int port = 0; port < kPorts; ++port) {
      std::printf("  %s: script %zu offering %d tready %d window %d/%d\n", kPortName[port],
                  driver_[port].script.size(), driver_[port].offering, tready(port),
                  window_[port].open, window_[port].tag);
    }
    for (int ctx = 0; ctx < kNumCtx; ++ctx) {
      const int id = ctx_job_[ctx];
      if (id < 0) continue;
      const Job& job = jobs_[id];
      std::printf(
          "  ctx %d: job %d tag %d dir %d kill %d done %d%d%d ended %d%d%d groups %d/%d "
          "samples %zu/%zu\n",
          ctx, id, job.spec.tag, job.spec.dir, job.kill_raised, job.port_done[0],
          job.port_done[1], job.port_done[2], job.port[0].ended, job.port[1].ended,
          job.port[2].ended, job.ce_groups_reported, job.ce_groups_started, job.samples_taken,
          job.samples.size());
    }
    std::printf("  queue %zu, sample job %d\n", queue_.size(), current_sample_job());
  }

  PrimBench bench_;
  std::unique_ptr<Vhmd_ingest> top_;
  std::vector<Job> jobs_;
  std::deque<int> queue_;
  std::deque<int> push_list_;
  std::vector<int> abort_list_;
  std::vector<int> admit_order_;
  int ctx_job_[kNumCtx] = {-1, -1, -1, -1};
  uint64_t ctx_freed_cycle_[kNumCtx] = {0, 0, 0, 0};
  int bank_job_[2] = {-1, -1};
  Driver driver_[kPorts];
  Window window_[kPorts];
  bool win_close_next_[kPorts] = {false, false, false};
  Reports reports_{};
  Cycle last_{};
  std::deque<CeBeat> ce_expect_;
  int ce_seq_ = 0;
  int ce_ended_job_ = -1;
  int ce_head_before_ = -1;
  bool ce_known_ = false;
  bool ce_others_ = false;
  size_t samp_job_ = 0;
  bool samp_element_open_ = false;
  bool last_samp_first_ = false;
  int gate_queued_ = 0;
  int gate_tail_ = 0;
  int gate_pending_ = 0;
  int gate_short_ = 0;
  int seen_tail_ = 0;
  int modelled_pending_ = 0;
  bool build_model_ = false;
  std::deque<BuildGroup> build_;
  bool first_after_reset_ = false;
  int next_tag_ = 1;
  uint64_t transfers_[kPorts] = {0, 0, 0};
  uint64_t accepted_[kPorts] = {0, 0, 0};
  std::deque<Beat> held_[kPorts];
  bool next_first_[kPorts] = {true, true, true};
  bool ce_mark_next_ = true;
  bool ce_resync_ = false;
  int head_[kPorts] = {-1, -1, -1};
  uint64_t samples_out_ = 0;
  uint64_t ce_out_ = 0;
  std::map<std::string, uint64_t> coverage_;
  std::string name_;
};

}  // namespace

namespace {

constexpr int kJunkTag = 0xf0;

// Beat list edits
void set_tag(std::vector<Beat>& list, size_t index, int tag) {
  list[index].tuser = (list[index].tuser & ~0xffu) | static_cast<uint32_t>(tag);
}

void set_group(std::vector<Beat>& list, size_t index, int group) {
  list[index].tuser = (list[index].tuser & ~(0x3ffu << 8)) | (static_cast<uint32_t>(group) << 8);
}

void set_symbol(std::vector<Beat>& list, size_t index, int symbol) {
  list[index].tuser = (list[index].tuser & ~(0xfu << 18)) | (static_cast<uint32_t>(symbol) << 18);
}

void set_rates(Bench& tb, double in, double out) {
  for (int port = 0; port < kPorts; ++port) tb.driver(port).rate = in;
  tb.ce_ready_rate = out;
  tb.samp_ready_rate = out;
}

Spec shaped(Bench& tb, int dir, int min_layers, int min_blocks, int gsize, int groups) {
  Spec spec;
  spec.tag = tb.fresh_tag();
  spec.dir = dir;
  spec.mask = tb.random_mask(std::min(min_blocks, kNumBlocks), kNumBlocks, false);
  spec.layers = min_layers + static_cast<int>(tb.base().uniform(0, 16 - min_layers));
  spec.gsize = gsize;
  spec.groups = groups;
  return spec;
}

int normal_job(Bench& tb, const Spec& spec) {
  const int id = tb.add_job(spec);
  tb.push(id);
  tb.send_job(id);
  tb.job(id).expect_complete = true;
  return id;
}

// Normal uplink jobs of every shape
void phase_normal(Bench& tb) {
  set_rates(tb, 0.8, 0.8);
  for (int i = 0; i < 8; ++i) normal_job(tb, tb.random_spec(kUplink, 1, 3, false));
  tb.run("normal", 400000);
}

// Sparse antenna masks
void phase_masking(Bench& tb) {
  set_rates(tb, 0.9, 0.7);
  for (int i = 0; i < 6; ++i) normal_job(tb, tb.random_spec(kUplink, 0, 2, true));
  tb.run("masking", 400000);
}

// Every error on one port, each followed by a job that must complete
void phase_errors(Bench& tb, int port, int dir) {
  static const char* const kKind[7] = {"TAG first", "TAG later", "INDEX group", "INDEX other",
                                       "SHORT",     "LONG",      "none"};
  set_rates(tb, 0.8, 0.8);
  for (int kind = 0; kind < 7; ++kind) {
    const Spec spec = shaped(tb, dir, 2, 2, 0, 2);
    const int id = tb.add_job(spec);
    tb.push(id);
    std::vector<Beat> list = tb.beats(id, port);
    const size_t per_group = static_cast<size_t>(beats_per_group(spec, port));
    int status = kOk;
    switch (kind) {
      case 0:
        // Every beat carries a tag that no job has
        for (size_t i = 0; i < list.size(); ++i) set_tag(list, i, kJunkTag);
        status = kTag;
        break;
      case 1:
        set_tag(list, per_group + 1, kJunkTag);
        status = kTag;
        break;
      case 2:
        set_group(list, per_group, 5);
        status = kIndex;
        break;
      case 3:
        if (port == kCe) {
          set_group(list, 3, 1);
        } else {
          set_symbol(list, per_group / 2, 13);
        }
        status = kIndex;
        break;
      case 4:
        list[2].tlast = true;
        status = kShort;
        break;
      case 5:
        list[per_group - 1].tlast = false;
        status = kLong;
        break;
      default:
        break;
    }
    const int other = port == kCe ? tb.job(id).writer() : kCe;
    tb.send(port, list);
    tb.send(other, tb.beats(id, other));
    tb.job(id).port[port].expect_status = status;
    if (status == kOk) tb.job(id).expect_complete = true;
    normal_job(tb, shaped(tb, dir, 1, 1, 0, 1));
    const std::string name = std::string(kPortName[port]) + (dir == kUplink ? "" : " downlink") +
                             " error " + kKind[kind];
    tb.run(name.c_str(), 200000);
  }
}

// Wrong-tag first beats end the waiting job, and they start the next one
void phase_review_first_beats(Bench& tb, int dir) {
  set_rates(tb, 0.8, 0.8);
  const int first = tb.add_job(shaped(tb, dir, 1, 1, 0, 1));
  const int second = tb.add_job(shaped(tb, dir, 1, 1, 0, 1));
  const int writer = tb.job(first).writer();
  tb.push(first);
  tb.push(second);
  tb.send(kCe, tb.beats(first, kCe));
  tb.send(kCe, tb.beats(second, kCe));
  tb.send(writer, tb.beats(second, writer));
  tb.job(first).port[writer].expect_status = kTag;
  tb.job(second).expect_complete = true;
  tb.run(dir == kUplink ? "review first beats" : "review first beats, downlink", 200000);
}

// A corrupted tag mid-group ends the last uplink job, a downlink job follows
void phase_review_downlink_after(Bench& tb) {
  set_rates(tb, 0.8, 0.8);
  const int uplink = tb.add_job(shaped(tb, kUplink, 1, 2, 1, 2));
  const int downlink = tb.add_job(shaped(tb, kDownlink, 1, 1, 0, 2));
  tb.push(uplink);
  tb.push(downlink);
  tb.send(kCe, tb.beats(uplink, kCe));
  std::vector<Beat> rx = tb.beats(uplink, kRx);
  set_tag(rx, rx.size() / 3, kJunkTag);
  tb.send(kRx, rx);
  tb.send_job(downlink);
  tb.job(uplink).port[kRx].expect_status = kTag;
  tb.job(downlink).expect_complete = true;
  uint64_t dropped = 0;
  uint64_t held = 0;
  bool open_before = false;
  const uint64_t start = tb.transfers(kRx);
  tb.run("review downlink after", 200000, [&]() {
    // With the window open and no uplink head left, the rest of the job goes
    // at once. The beat that found the error leaves in the cycle it is
    // judged, so every beat offered while the window is open is taken.
    const Cycle& last = tb.last_cycle();
    if (open_before && last.offered[kRx]) {
      if (last.transfer[kRx]) {
        ++dropped;
      } else {
        ++held;
      }
    }
    open_before = tb.window_open(kRx);
  });
  tb.base().check(held == 0 && dropped > 0, "RX window held %llu beats, took %llu",
                  static_cast<unsigned long long>(held), static_cast<unsigned long long>(dropped));
  tb.base().check(tb.transfers(kRx) - start == rx.size(), "RX took %llu of %zu beats",
                  static_cast<unsigned long long>(tb.transfers(kRx) - start), rx.size());
}

// Window close, live-tag close and a window with no head
void phase_windows(Bench& tb, int dir) {
  set_rates(tb, 0.8, 0.8);
  const int first = tb.add_job(shaped(tb, dir, 1, 2, 0, 1));
  const int second = tb.add_job(shaped(tb, dir, 1, 1, 0, 1));
  const int port = tb.job(first).writer();
  const std::string prefix = std::string(kPortName[port]) + " ";

  // A closed window lets the next leftover beat end the waiting job
  tb.push(first);
  tb.push(second);
  tb.send(kCe, tb.beats(first, kCe));
  tb.send(kCe, tb.beats(second, kCe));
  std::vector<Beat> list = tb.beats(first, port);
  list[3].tlast = true;
  std::vector<Beat> head(list.begin(), list.begin() + 4);
  std::vector<Beat> rest(list.begin() + 4, list.end());
  tb.send(port, head);
  bool closed = false;
  bool rest_sent = false;
  tb.job(first).port[port].expect_status = kShort;
  tb.job(second).port[port].expect_status = kTag;
  tb.run((prefix + "window close").c_str(), 200000, [&]() {
    if (!closed && tb.window_open(port) && tb.driver(port).script.empty() &&
        !tb.driver(port).offering) {
      tb.close_window(port);
      closed = true;
    } else if (closed && !rest_sent && !tb.window_open(port)) {
      tb.send(port, rest);
      tb.send(port, tb.beats(second, port));
      rest_sent = true;
    }
  });
  tb.base().check(closed && rest_sent, "%s window close not exercised", kPortName[port]);

  // With no head at all, a window drops its job's beats with TREADY high
  const int last = tb.add_job(shaped(tb, dir, 1, 1, 0, 2));
  tb.push(last);
  tb.send(kCe, tb.beats(last, kCe));
  std::vector<Beat> tail = tb.beats(last, port);
  tail[5].tlast = true;
  tb.send(port, tail);
  tb.job(last).port[port].expect_status = kShort;
  uint64_t held = 0;
  tb.run((prefix + "window without head").c_str(), 200000, [&]() {
    if (tb.window_open(port) && tb.driver(port).offering && !tb.tready(port)) ++held;
  });
  tb.base().check(held == 0, "%s held %llu beats with its window open", kPortName[port],
                  static_cast<unsigned long long>(held));
  tb.close_window(port);
  tb.close_window(kCe);
  tb.run((prefix + "window cleanup").c_str(), 1000);
}

// An RX tag error while a downlink job waits on SYM behind the uplink job
// in the sample buffer. The uplink job closes in the buffer when it ends on
// RX, so the downlink symbols flow without waiting for anything else.
void phase_review_sym_waits(Bench& tb, bool error_carries_downlink_tag) {
  set_rates(tb, 1.0, 1.0);
  const int uplink = tb.add_job(shaped(tb, kUplink, 1, 2, 1, 2));
  const int downlink = tb.add_job(shaped(tb, kDownlink, 1, 1, 0, 2));
  tb.push(uplink);
  tb.push(downlink);
  tb.send(kCe, tb.beats(uplink, kCe));
  tb.send(kCe, tb.beats(downlink, kCe));
  tb.send(kSym, tb.beats(downlink, kSym));
  std::vector<Beat> rx = tb.beats(uplink, kRx);
  const size_t cut = rx.size() / 3 + 1;
  std::vector<Beat> head(rx.begin(), rx.begin() + cut);
  std::vector<Beat> rest(rx.begin() + cut, rx.end());
  set_tag(rest, 0, error_carries_downlink_tag ? tb.job(downlink).spec.tag : kJunkTag);
  tb.send(kRx, head);
  tb.job(uplink).port[kRx].expect_status = kTag;
  tb.job(uplink).port[kCe].expect_status = kOk;
  tb.job(downlink).expect_complete = true;

  int stage = 0;
  uint64_t sym_held = 0;
  uint64_t sym_before = 0;
  uint64_t ce_after_uplink = 0;
  uint64_t ended_at = 0;
  uint64_t first_sym_at = 0;
  const uint64_t sym_total = static_cast<uint64_t>(beats_per_group(tb.job(downlink).spec, kSym)) *
                             tb.job(downlink).spec.groups;
  // The uplink job keeps its context until the downlink symbols are in, so
  // that nothing but its end on RX can let them through
  tb.hold_context_job = uplink;
  const uint64_t ce_uplink = static_cast<uint64_t>(beats_per_group(tb.job(uplink).spec, kCe)) *
                             tb.job(uplink).spec.groups;
  const uint64_t ce_start = tb.accepted(kCe);
  const uint64_t sym_start = tb.accepted(kSym);
  const uint64_t sym_taken_start = tb.transfers(kSym);
  const uint64_t rx_start = tb.transfers(kRx);
  const char* name = error_carries_downlink_tag ? "review SYM waits, downlink tag on RX"
                                                : "review SYM waits, junk tag on RX";
  tb.run(name, 200000, [&]() {
    const bool rx_idle = tb.driver(kRx).script.empty() && !tb.driver(kRx).offering;
    if (stage == 0) {
      // The CE port has moved to the downlink job and its symbols wait
      if (tb.accepted(kCe) - ce_start > ce_uplink) ce_after_uplink = 1;
      if (tb.driver(kSym).offering && !tb.tready(kSym)) ++sym_held;
      if (rx_idle && ce_after_uplink && sym_held > 300) {
        sym_before = tb.accepted(kSym) - sym_start;
        tb.send(kRx, rest);
        stage = 1;
      }
    } else {
      if (!ended_at && tb.job(uplink).port[kRx].ended) ended_at = tb.cycle();
      if (!first_sym_at && tb.accepted(kSym) > sym_start) first_sym_at = tb.cycle();
      if (tb.accepted(kSym) - sym_start == sym_total) tb.hold_context_job = -1;
    }
  });
  tb.hold_context_job = -1;
  tb.base().check(stage == 1, "%s: the RX error was never sent", name);
  tb.base().check(ended_at && first_sym_at && first_sym_at <= ended_at + 16,
                  "%s: uplink ended on RX at cycle %llu, first SYM beat at %llu", name,
                  static_cast<unsigned long long>(ended_at),
                  static_cast<unsigned long long>(first_sym_at));
  tb.base().check(sym_before == 0, "%s: %llu SYM beats accepted before the uplink job ended",
                  name, static_cast<unsigned long long>(sym_before));
  tb.base().check(tb.accepted(kSym) - sym_start == sym_total &&
                      tb.transfers(kSym) - sym_taken_start == sym_total,
                  "%s: SYM took %llu beats and accepted %llu", name,
                  static_cast<unsigned long long>(tb.transfers(kSym) - sym_taken_start),
                  static_cast<unsigned long long>(tb.accepted(kSym) - sym_start));
  tb.base().check(tb.transfers(kRx) - rx_start == rx.size(), "%s: RX took %llu of %zu beats",
                  name, static_cast<unsigned long long>(tb.transfers(kRx) - rx_start), rx.size());
  tb.close_window(kRx);
  tb.run("review SYM waits cleanup", 1000);
}

// The K-best search tail at the gate: an exact group behind a tail, and
// K-best groups with and without a tail ahead, each held one cycle of work
// above the limit and admitted at the limit. The draining tail falls by one
// a cycle, as it does once the last K-best group has left apply, with the
// rest of the work held.
void phase_gate_tail(Bench& tb) {
  set_rates(tb, 1.0, 1.0);
  struct Case {
    const char* name;
    bool kbest;
    int tail;
    bool drains;
  };
  const Case cases[] = {
      {"exact group behind a K-best tail", false, kKbTail, false},
      {"K-best group behind exact work", true, 0, false},
      {"K-best group behind a draining tail", true, kKbTail, true},
  };
  for (const Case& one : cases) {
    Spec spec = shaped(tb, kUplink, 1, 1, 0, 1);
    spec.layers = std::min(spec.layers, 8);
    spec.kbest = one.kbest;
    const int beats = beats_per_group(spec, kCe);
    const int counted = std::max(0, std::max(one.tail, one.kbest ? kKbTail : 0) - beats);
    const int pending = 40;
    tb.tail_cycles = one.tail;
    tb.pending_cycles = pending;
    tb.queued_cycles = kGateLimit + 1 - pending - counted + one.tail;
    tb.work_held = true;
    tb.settle_work();
    normal_job(tb, spec);
    const uint64_t start = tb.accepted(kCe);
    uint64_t blocked = 0;
    uint64_t waited = 0;
    int stage = 0;
    const uint64_t hold = one.drains ? 100 : 200;
    tb.run(one.name, 20000, [&]() {
      const uint64_t taken = tb.accepted(kCe) - start;
      // Drain the tail while the group waits
      if (one.drains && stage < 2 && tb.tail_cycles > 0) {
        --tb.tail_cycles;
        --tb.queued_cycles;
      }

      // Count the cycles in which the group's first beat is held off
      if (stage == 0) {
        if (tb.held(kCe) > 0 || (tb.driver(kCe).offering && !tb.tready(kCe))) ++blocked;
        if (blocked > hold) {
          tb.base().check(taken == 0, "%s: first beat taken one cycle over the limit", one.name);
          tb.queued_cycles -= 1;
          stage = 1;
        }
      } else if (stage == 1) {
        // Let the work drain for the rest of the group
        ++waited;
        if (taken > 0) {
          tb.work_held = false;
          stage = 2;
        }
      }
    });
    tb.base().check(stage == 2 && waited < 50, "%s: first beat not taken at the limit (stage %d, %llu cycles)",
                    one.name, stage, static_cast<unsigned long long>(waited));
    tb.work_held = false;
    tb.queued_cycles = 0;
    tb.tail_cycles = 0;
    tb.pending_cycles = 0;
  }
}

// The first beat of a group waits while the apply work ahead is too long,
// and the beats after it while the strictest group would not be admitted
void phase_gate(Bench& tb) {
  set_rates(tb, 1.0, 1.0);
  tb.work_held = true;
  tb.queued_cycles = 700;
  tb.pending_cycles = 81;
  tb.settle_work();
  const int id = normal_job(tb, shaped(tb, kUplink, 4, 2, 0, 3));
  const uint64_t per_group = static_cast<uint64_t>(beats_per_group(tb.job(id).spec, kCe));

  // Keep a job behind the head live, so that the strictest group holds the
  // beats inside the head's group
  normal_job(tb, shaped(tb, kUplink, 1, 1, 0, 1));
  const uint64_t start = tb.accepted(kCe);
  uint64_t blocked = 0;
  uint64_t opened_at = 0;
  uint64_t resumed_at = 0;
  int stage = 0;
  tb.run("CE gate", 200000, [&]() {
    // The first beat waits outside the input buffer
    const uint64_t taken = tb.accepted(kCe) - start;
    switch (stage) {
      case 0:
        // 781 cycles ahead: the first beat must wait
        if (tb.driver(kCe).offering && !tb.tready(kCe)) ++blocked;
        if (blocked > 200) {
          tb.base().check(taken == 0 && tb.held(kCe) == 0,
                          "CE beat taken with the gate shut (%llu, %zu held)",
                          static_cast<unsigned long long>(taken), tb.held(kCe));
          tb.pending_cycles = 80;
          stage = 1;
        }
        break;
      case 1:
        // Exactly 780 admits the group's first beat
        if (taken >= 1) {
          blocked = 0;
          stage = 2;
        }
        break;
      case 2:
        // The strictest group needs 203 cycles less, so the next beat waits
        if (tb.driver(kCe).offering && !tb.tready(kCe)) ++blocked;
        if (blocked > 200) {
          tb.base().check(taken == 1 && tb.held(kCe) == 0,
                          "CE beats inside the group taken with the strictest group shut (%llu, "
                          "%zu held)",
                          static_cast<unsigned long long>(taken), tb.held(kCe));
          tb.work_held = false;
          stage = 3;
        }
        break;
      case 3:
        // The work drains and the group goes on once the strictest fits
        if (!opened_at &&
            gate_admits(strictest_spec(), tb.queued_cycles, tb.tail_cycles, tb.short_cycles)) {
          opened_at = tb.cycle();
        }
        if (!resumed_at && taken >= 2) resumed_at = tb.cycle();
        if (taken >= per_group) {
          // Shut the gate for the second group
          tb.work_held = true;
          tb.queued_cycles = 2000;
          blocked = 0;
          stage = 4;
        }
        break;
      case 4:
        if (tb.driver(kCe).offering && !tb.tready(kCe)) ++blocked;
        if (blocked > 200) {
          tb.base().check(taken == per_group, "second group started with the gate shut");
          tb.queued_cycles = 0;
          tb.pending_cycles = 0;
          stage = 5;
        }
        break;
      default:
        break;
    }
  });
  tb.base().check(stage == 5, "gate phase stopped at stage %d", stage);
  tb.base().check(opened_at && resumed_at >= opened_at && resumed_at <= opened_at + 4,
                  "the group went on at cycle %llu, with the strictest group admitted from %llu",
                  static_cast<unsigned long long>(resumed_at),
                  static_cast<unsigned long long>(opened_at));
  tb.work_held = false;
  tb.queued_cycles = 0;
  tb.pending_cycles = 0;
}

// Long groups wrap the sample buffer
void phase_wrap(Bench& tb) {
  set_rates(tb, 1.0, 0.35);
  for (int i = 0; i < 3; ++i) normal_job(tb, shaped(tb, kUplink, 1, kNumBlocks, 2, 2));
  uint64_t stalled = 0;
  tb.run("buffer wrap", 1000000, [&]() {
    if (tb.driver(kRx).offering && !tb.tready(kRx) && !tb.window_open(kRx)) ++stalled;
    tb.samp_ready_rate = (tb.cycle() / 3000) % 2 ? 1.0 : 0.35;
  });
  tb.base().check(stalled > 100, "RX never stalled on a full buffer (%llu)",
                  static_cast<unsigned long long>(stalled));
}

// A kill while the apply stage is inside an element
void phase_kill_element(Bench& tb) {
  set_rates(tb, 1.0, 1.0);
  const int victim = tb.add_job(shaped(tb, kUplink, 1, std::min(3, kNumBlocks), 0, 2));
  tb.push(victim);
  tb.send_job(victim);
  const int after = normal_job(tb, shaped(tb, kUplink, 1, 1, 0, 1));
  (void)after;
  int stage = 0;
  uint64_t release = 0;
  uint64_t out_at_kill = 0;
  tb.run("kill inside element", 200000, [&]() {
    const Job& job = tb.job(victim);
    const size_t nb = active_blocks(job.spec).size();
    if (stage == 0 && nb > 1 && job.samples_taken > 40 && tb.last_cycle().samp_fire &&
        tb.last_sample_element_first()) {
      tb.samp_hold = true;
      tb.abort(victim);
      out_at_kill = job.samples_taken;
      release = tb.cycle() + 40;
      stage = 1;
    } else if (stage == 1 && tb.cycle() >= release) {
      tb.samp_hold = false;
      stage = 2;
    }
  });
  const Job& job = tb.job(victim);
  const size_t nb = active_blocks(job.spec).size();
  tb.base().check(stage == 2, "kill inside an element not exercised");
  tb.base().check(job.samples_taken == out_at_kill + nb - 1,
                  "killed job delivered %zu beats after its kill, expected %zu",
                  job.samples_taken - out_at_kill, nb - 1);
}

// Jobs aborted while queued and while running, and a tag reused once its
// windows are closed
void phase_aborts(Bench& tb, int dir) {
  set_rates(tb, 0.7, 0.7);
  tb.free_killed_early = false;
  tb.admit_enable = false;
  const int dead = tb.add_job(shaped(tb, dir, 1, 1, 0, 1));
  normal_job(tb, shaped(tb, dir, 1, 2, 1, 2));
  tb.push(dead);
  tb.send_job(dead);
  bool dead_marked = false;
  const int running = tb.add_job(shaped(tb, dir, 2, 2, 0, 3));
  const int writer = tb.job(running).writer();
  tb.push(running);
  tb.send_job(running);
  normal_job(tb, shaped(tb, dir, 1, 1, 0, 1));
  bool aborted = false;
  tb.run(dir == kUplink ? "aborts" : "aborts, downlink", 400000, [&]() {
    if (!dead_marked && tb.job(dead).queued) {
      tb.abort(dead);
      dead_marked = true;
    } else if (dead_marked && !tb.admit_enable && tb.job(dead).dead) {
      tb.admit_enable = true;
    }
    if (!aborted && tb.job(running).port[writer].group == 1) {
      tb.abort(running);
      aborted = true;
    }
  });
  tb.base().check(tb.job(dead).dead && tb.job(dead).port[kCe].status == kAbort &&
                      tb.job(dead).port[writer].status == kAbort,
                  "queued abort did not end the job");
  tb.base().check(aborted, "running abort not exercised");

  // Reuse the running job's tag after closing its windows
  const int tag = tb.job(running).spec.tag;
  for (int port = 0; port < kPorts; ++port) tb.close_window(port);
  tb.run("close windows", 1000);
  tb.base().check(!tb.tag_in_use(tag), "tag %d still held after its windows closed", tag);
  Spec spec = shaped(tb, dir, 1, 1, 0, 1);
  spec.tag = tag;
  normal_job(tb, spec);
  tb.run("tag reuse", 100000);
  tb.free_killed_early = true;
}

// Uplink and downlink jobs share the sample buffer in job order
void phase_mixed(Bench& tb) {
  set_rates(tb, 0.8, 0.8);
  for (int i = 0; i < 10; ++i) {
    const int dir = tb.base().chance(0.5) ? kUplink : kDownlink;
    normal_job(tb, tb.random_spec(dir, 1, 2, true));
  }
  tb.run("uplink and downlink", 600000);
}

// Random traffic with random errors and aborts
void phase_random(Bench& tb, int jobs) {
  std::vector<int> ids;
  for (int i = 0; i < jobs; ++i) {
    set_rates(tb, 0.5 + 0.5 * tb.base().chance(0.5), 0.5 + 0.5 * tb.base().chance(0.5));
    const int dir = tb.base().chance(0.7) ? kUplink : kDownlink;
    const Spec spec = tb.random_spec(dir, 1, 2, tb.base().chance(0.5));
    const int id = tb.add_job(spec);
    tb.push(id);
    ids.push_back(id);
    for (int port : {kCe, tb.job(id).writer()}) {
      std::vector<Beat> list = tb.beats(id, port);
      if (tb.base().chance(0.15)) {
        const size_t at = tb.base().uniform(0, list.size() - 1);
        switch (tb.base().uniform(0, 3)) {
          case 0:
            set_tag(list, at, kJunkTag + static_cast<int>(tb.base().uniform(0, 7)));
            break;
          case 1:
            set_group(list, at, (tuser_group(list[at].tuser) + 1) % 4);
            break;
          case 2:
            list[at].tlast = !list[at].tlast;
            break;
          default:
            list.resize(at);
            break;
        }
      }
      tb.send(port, list);
    }
    if (tb.base().chance(0.1)) tb.abort(id);
  }
  size_t next_abort = 0;
  uint64_t stuck = 0;
  uint64_t last_moved = 0;
  int sweepers = 0;
  int recoveries = 0;
  tb.model_build(true);
  tb.run("random", 4000000, [&]() {
    if (tb.base().chance(0.0005) && next_abort < ids.size()) {
      tb.abort(ids[next_abort]);
      next_abort += tb.base().uniform(1, 5);
    }
    if (tb.base().chance(0.0002)) tb.close_window(static_cast<int>(tb.base().uniform(0, 2)));

    // Leftovers of an ended job wait for a head once their window has gone,
    // and a cut-short job waits for beats that never come. With no job left,
    // closing jobs take the leftovers or end the waiting job with TAG. With
    // jobs left, software aborts the oldest one, as a host would.
    const uint64_t moved = tb.transfers(kCe) + tb.transfers(kRx) + tb.transfers(kSym) +
                           tb.samples_out() + tb.ce_out();
    stuck = moved == last_moved ? stuck + 1 : 0;
    last_moved = moved;
    if (stuck > 3000) {
      if (tb.jobs_idle()) {
        for (int dir : {kUplink, kDownlink}) {
          const int id = tb.add_job(tb.random_spec(dir, 0, 1, false));
          tb.push(id);
          tb.send_job(id);
          ++sweepers;
        }
      } else {
        const int id = tb.oldest_running();
        if (id >= 0) tb.abort(id);
        ++recoveries;
      }
      stuck = 0;
    }
  });
  tb.model_build(false);
  tb.queued_cycles = 0;
  std::printf("[%s] random: %d closing jobs added, %d stuck jobs aborted, %llu groups built, "
              "%llu beats inside a group taken by the short build report\n",
              tb.name(), sweepers, recoveries,
              static_cast<unsigned long long>(tb.seen("build stand-in took a group")),
              static_cast<unsigned long long>(
                  tb.seen("CE beat inside a group taken by the short build report")));
}

// Beats held in the input buffers when reset comes are discarded
void phase_reset_held(Bench& tb) {
  set_rates(tb, 1.0, 1.0);
  for (int port = 0; port < kPorts; ++port) tb.close_window(port);
  tb.run_cycles(4);

  // With no job, junk beats fill every buffer and wait for a head
  for (int port = 0; port < kPorts; ++port) {
    std::vector<Beat> junk(kInputBeats + 1);
    for (Beat& b : junk) {
      b.data = tb.random_data();
      b.tuser = make_tuser(kJunkTag, 0, 0);
    }
    tb.send(port, junk);
  }
  tb.run_cycles(20);
  for (int port = 0; port < kPorts; ++port) {
    tb.base().check(tb.held(port) == kInputBeats && !tb.tready(port),
                    "%s: %zu beats held before reset, TREADY %d", kPortName[port], tb.held(port),
                    tb.tready(port));
  }

  // After reset, jobs see none of them
  tb.reset(3);
  normal_job(tb, shaped(tb, kUplink, 1, 1, 0, 1));
  normal_job(tb, shaped(tb, kDownlink, 1, 1, 0, 1));
  tb.run("reset with held beats", 100000);
}

// Full rate on both sides of the buffer and on the CE port
void phase_throughput(Bench& tb) {
  set_rates(tb, 1.0, 1.0);
  const int id = normal_job(tb, shaped(tb, kUplink, 16, kNumBlocks, 2, 2));
  const Spec& spec = tb.job(id).spec;
  uint64_t first_rx = 0, last_rx = 0, first_out = 0, last_out = 0;
  uint64_t first_ce = 0, last_ce = 0;
  tb.run("throughput", 100000, [&]() {
    const Cycle& c = tb.last_cycle();
    const uint64_t now = tb.cycle();
    if (c.transfer[kRx]) {
      if (!first_rx) first_rx = now;
      last_rx = now;
    }
    if (c.samp_fire) {
      if (!first_out) first_out = now;
      last_out = now;
    }
    if (c.transfer[kCe]) {
      if (!first_ce) first_ce = now;
      last_ce = now;
    }
  });
  const uint64_t rx_beats = static_cast<uint64_t>(beats_per_group(spec, kRx)) * spec.groups;
  const uint64_t ce_beats = static_cast<uint64_t>(beats_per_group(spec, kCe)) * spec.groups;
  tb.base().check(last_rx - first_rx + 1 <= rx_beats + 4, "RX took %llu cycles for %llu beats",
                  static_cast<unsigned long long>(last_rx - first_rx + 1),
                  static_cast<unsigned long long>(rx_beats));
  tb.base().check(last_out - first_out + 1 <= rx_beats + 4,
                  "samples took %llu cycles for %llu beats",
                  static_cast<unsigned long long>(last_out - first_out + 1),
                  static_cast<unsigned long long>(rx_beats));
  tb.base().check(last_ce - first_ce + 1 <= ce_beats + 8, "CE took %llu cycles for %llu beats",
                  static_cast<unsigned long long>(last_ce - first_ce + 1),
                  static_cast<unsigned long long>(ce_beats));
  std::printf("[%s] throughput: RX %llu beats in %llu cycles, samples out in %llu, "
              "CE %llu in %llu\n",
              tb.name(), static_cast<unsigned long long>(rx_beats),
              static_cast<unsigned long long>(last_rx - first_rx + 1),
              static_cast<unsigned long long>(last_out - first_out + 1),
              static_cast<unsigned long long>(ce_beats),
              static_cast<unsigned long long>(last_ce - first_ce + 1));
}

// Kill a two-beat group's head in the cycle its last beat reaches the front,
// with the next job's one-beat groups offered behind it. The last beat waits
// for a cycle, the next group's first beat is taken behind it, and the last
// beat then leaves by the kill's window. The port still holds that first
// beat, so it must keep TREADY low before the group after it.
void phase_kill_last_estimate(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  const char* const item = "CE beat left ahead of a held first beat";
  for (int round = 0; round < rounds; ++round) {
    Spec spec = shaped(tb, kUplink, 1, 2, 0, 1);
    spec.layers = 1;
    spec.mask = tb.random_mask(2, 2, false);
    const int victim = tb.add_job(spec);
    tb.push(victim);
    const std::vector<Beat> victim_ce = tb.beats(victim, kCe);
    tb.send(kCe, {victim_ce[0]});
    tb.send(kRx, tb.beats(victim, kRx));
    tb.job(victim).port[kCe].expect_status = kAbort;

    Spec next = shaped(tb, kUplink, 1, 1, 0, 3);
    next.layers = 1;
    next.mask = tb.random_mask(1, 1, false);
    const int follower = tb.add_job(next);
    tb.push(follower);
    tb.send(kRx, tb.beats(follower, kRx));
    const std::vector<Beat> follower_ce = tb.beats(follower, kCe);
    tb.job(follower).expect_complete = true;

    // Send the last beat once the first has left the gate register, and
    // abort so that the kill is up in the cycle after the beat is taken
    const uint64_t before = tb.seen(item);
    int quiet = 0;
    bool sent = false;
    tb.run("kill as the last estimate beat reaches the front", 200000, [&]() {
      const PortProgress& p = tb.job(victim).port[kCe];
      const Cycle& last = tb.last_cycle();
      if (sent) return;
      const bool idle = p.started && p.beat == 1 && !p.ended && tb.held(kCe) == 0 &&
                        !last.ce_out_valid && !last.take[kCe];
      quiet = idle ? quiet + 1 : 0;
      if (quiet >= 2) {
        tb.send(kCe, {victim_ce[1]});
        tb.send(kCe, follower_ce);
        tb.abort(victim);
        sent = true;
      }
    });
    tb.base().check(sent && tb.seen(item) > before,
                    "round %d: the last estimate beat did not leave ahead of a held first beat "
                    "(sent %d)",
                    round, sent);
  }
  std::printf("[%s] kill as the last estimate beat reaches the front: %d rounds, %llu beats left "
              "ahead of a held first beat\n",
              tb.name(), rounds, static_cast<unsigned long long>(tb.seen(item)));
}

// End a CE head by an abort or an error while the limits admit the head's
// group but not the strictest one. The next group is not known in the cycle
// of the end, so the port must hold TREADY in the cycle after it. The work
// goes up only between the head's groups, because the beats inside a group
// need the strictest group admitted.
void phase_gate_end(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  static const char* const kKind[3] = {"abort of an exact head", "SHORT of an exact head",
                                       "abort of a K-best head"};
  const char* const item = "CE head end judged as the strictest group";
  for (int round = 0; round < rounds; ++round) {
    const int kind = round % 3;
    Spec spec = shaped(tb, kUplink, 2, 1, 0, 2);
    spec.layers = std::min(spec.layers, 8);
    spec.kbest = kind == 2;
    const int beats = beats_per_group(spec, kCe);

    // Pick work ahead that the head's group fits and the strictest does not
    const int low = kGateLimit - kKbTail + 1;
    const int high = spec.kbest ? kGateLimit - kKbTail + beats : kGateLimit;
    const int work = static_cast<int>(tb.base().uniform(low, high));
    const int pending = static_cast<int>(tb.base().uniform(0, work / 4));
    tb.queued_cycles = 0;
    tb.pending_cycles = 0;
    tb.tail_cycles = 0;
    tb.work_held = true;

    const int id = tb.add_job(spec);
    tb.push(id);
    std::vector<Beat> list = tb.beats(id, kCe);
    const size_t per_group = static_cast<size_t>(beats);
    std::vector<Beat> later;
    if (kind == 1) {
      list[per_group].tlast = true;
      later.push_back(list[per_group]);
      tb.job(id).port[kCe].expect_status = kShort;
    } else {
      tb.job(id).port[kCe].expect_status = kAbort;
    }
    list.resize(per_group);
    tb.send(kCe, list);
    tb.send(kRx, tb.beats(id, kRx));

    // Raise the work between groups once the port is idle, then abort or
    // send the SHORT beat, and send a job that must complete behind the
    // ended head
    const uint64_t before = tb.seen(item);
    int quiet = 0;
    bool raised = false;
    bool ended = false;
    bool followed = false;
    const std::string name = std::string("CE end under the limits, ") + kKind[kind];
    tb.run(name.c_str(), 200000, [&]() {
      const PortProgress& p = tb.job(id).port[kCe];
      const Cycle& last = tb.last_cycle();
      if (!raised) {
        const bool idle = p.group == 1 && p.beat == 0 && !p.ended && tb.held(kCe) == 0 &&
                          !last.ce_out_valid && !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 3) {
          tb.pending_cycles = pending;
          tb.queued_cycles = work - pending;
          raised = true;
          quiet = 0;
        }
      } else if (!ended) {
        if (++quiet >= 3) {
          if (kind == 1) {
            tb.send(kCe, later);
          } else {
            tb.abort(id);
          }
          ended = true;
        }
      } else if (!followed && p.ended) {
        tb.work_held = false;
        normal_job(tb, shaped(tb, kUplink, 1, 1, 0, 1));
        followed = true;
      }
    });
    tb.base().check(ended && followed && tb.seen(item) > before,
                    "%s: the head did not end with only its own group admitted (work %d)",
                    name.c_str(), work);
  }
  tb.work_held = false;
  tb.queued_cycles = 0;
  tb.pending_cycles = 0;
  tb.tail_cycles = 0;
  std::printf("[%s] CE end under the limits: %d rounds, %llu ends judged as the strictest group\n",
              tb.name(), rounds, static_cast<unsigned long long>(tb.seen(item)));
}

// Jobs of one-beat groups that follow a job ended early on the CE port
Spec one_beat_spec(Bench& tb, int groups) {
  Spec spec = shaped(tb, kUplink, 1, 1, 0, groups);
  spec.layers = 1;
  spec.mask = tb.random_mask(1, 1, false);
  return spec;
}

// A job of one group of at least four estimate beats
Spec long_group_spec(Bench& tb) {
  Spec spec = shaped(tb, kUplink, 4, 1, 0, 1);
  spec.layers = std::min(spec.layers, 8);
  return spec;
}

// A job of one group of one layer over two antenna blocks, whose last beat
// is found by count from the block above the first
Spec one_layer_two_block_spec(Bench& tb) {
  Spec spec = shaped(tb, kUplink, 1, 2, 0, 1);
  spec.layers = 1;
  spec.mask = tb.random_mask(2, 2, false);
  return spec;
}

// Count the follower's CE beats taken while the limits are shut
// A cycle counts while the phase keeps the limits shut and the work that
// decides the cycle's TREADY admits none of the follower's groups.
struct ShutWatch {
  int job = -1;
  bool shut = false;
  uint64_t taken_shut = 0;
  uint64_t held_shut = 0;

  void sample(Bench& tb) {
    const Cycle& last = tb.last_cycle();
    if (!shut || !last.offered[kCe] || last.beat[kCe].job != job) return;
    if (gate_admits(tb.job(job).spec, last.gate_queued, last.gate_tail, last.gate_pending)) return;
    if (last.transfer[kCe]) {
      ++taken_shut;
    } else {
      ++held_shut;
    }
  }
};

// Abort a CE head in the middle of a group and offer the next job's one-beat
// groups from the cycle after the kill, with the limits shut. The last beat
// taken has no TLAST, so only the early end marks the next beat, which must
// wait outside the buffer until the limits open.
void phase_abort_then_hold(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int victim = tb.add_job(long_group_spec(tb));
    tb.push(victim);
    const std::vector<Beat> victim_ce = tb.beats(victim, kCe);
    const size_t sent = static_cast<size_t>(tb.base().uniform(1, victim_ce.size() - 2));
    tb.send(kCe, std::vector<Beat>(victim_ce.begin(), victim_ce.begin() + sent));
    tb.send(kRx, tb.beats(victim, kRx));
    tb.job(victim).port[kCe].expect_status = kAbort;
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(follower);
    tb.send(kRx, tb.beats(follower, kRx));
    tb.job(follower).expect_complete = true;

    ShutWatch watch;
    watch.job = follower;
    int stage = 0;
    int quiet = 0;
    uint64_t opened_at = 0;
    uint64_t first_at = 0;
    tb.work_held = true;
    tb.run("abort in a group, next group offered after the kill", 200000, [&]() {
      const PortProgress& p = tb.job(victim).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (stage == 0) {
        // Shut the limits and abort once the sent beats are in
        const bool idle = p.beat == static_cast<int>(sent) && tb.held(kCe) == 0 &&
                          !last.ce_out_valid && !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 2) {
          tb.queued_cycles = 2000;
          tb.abort(victim);
          stage = 1;
        }
      } else if (stage == 1 && tb.job(victim).kill_raised) {
        // The kill reaches the port in the next cycle
        stage = 2;
      } else if (stage == 2) {
        tb.send(kCe, tb.beats(follower, kCe));
        watch.shut = true;
        opened_at = tb.cycle() + 60;
        stage = 3;
      } else if (stage == 3 && tb.cycle() >= opened_at) {
        tb.queued_cycles = 0;
        watch.shut = false;
        stage = 4;
      } else if (stage == 4 && !first_at && tb.job(follower).port[kCe].started) {
        first_at = tb.cycle();
      }
    });
    tb.base().check(stage == 4 && watch.taken_shut == 0 && watch.held_shut > 50,
                    "round %d: the next job's first estimate beat was taken %llu times and held "
                    "%llu cycles while the limits were shut after the kill (stage %d)",
                    round, static_cast<unsigned long long>(watch.taken_shut),
                    static_cast<unsigned long long>(watch.held_shut), stage);
    tb.base().check(first_at && first_at <= opened_at + 12 &&
                        tb.job(follower).ce_unmarked_starts == 0,
                    "round %d: the next job's first group started %lld cycles after the limits "
                    "opened, %d groups unmarked",
                    round, first_at ? static_cast<long long>(first_at - opened_at) : -1LL,
                    tb.job(follower).ce_unmarked_starts);
  }
  tb.work_held = false;
  std::printf("[%s] abort in a group, next group offered after the kill: %d rounds\n", tb.name(),
              rounds);
}

// A CE head whose last estimate beat has TLAST clear, with the next job's
// one-beat groups behind it at full rate. The head's count marks the next
// beat, which must wait outside the buffer while the limits are shut. The
// limits shut once the head's last beat is taken, because the beats before
// it need the strictest group admitted.
void phase_long_then_hold(Bench& tb, int rounds, bool two_blocks) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int victim = tb.add_job(two_blocks ? one_layer_two_block_spec(tb) : long_group_spec(tb));
    tb.push(victim);
    std::vector<Beat> victim_ce = tb.beats(victim, kCe);
    victim_ce.back().tlast = false;
    tb.send(kCe, victim_ce);
    tb.send(kRx, tb.beats(victim, kRx));
    tb.job(victim).port[kCe].expect_status = kLong;
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(follower);
    tb.send(kCe, tb.beats(follower, kCe));
    tb.send(kRx, tb.beats(follower, kRx));
    tb.job(follower).expect_complete = true;

    ShutWatch watch;
    watch.job = follower;
    int stage = 0;
    size_t victim_taken = 0;
    uint64_t opened_at = 0;
    uint64_t first_at = 0;
    tb.work_held = true;
    tb.run("LONG end, next group at full rate", 200000, [&]() {
      const PortProgress& p = tb.job(victim).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (last.transfer[kCe] && last.beat[kCe].job == victim) ++victim_taken;
      if (stage == 0 && victim_taken == victim_ce.size()) {
        tb.queued_cycles = 2000;
        watch.shut = true;
        stage = 1;
      } else if (stage == 1 && p.ended) {
        opened_at = tb.cycle() + 60;
        stage = 2;
      } else if (stage == 2 && tb.cycle() >= opened_at) {
        tb.queued_cycles = 0;
        watch.shut = false;
        stage = 3;
      } else if (stage == 3 && !first_at && tb.job(follower).port[kCe].started) {
        first_at = tb.cycle();
      }
    });
    tb.base().check(stage == 3 && watch.taken_shut == 0 && watch.held_shut > 50,
                    "round %d: the next job's first estimate beat was taken %llu times and held "
                    "%llu cycles while the limits were shut after a LONG beat (stage %d)",
                    round, static_cast<unsigned long long>(watch.taken_shut),
                    static_cast<unsigned long long>(watch.held_shut), stage);
    tb.base().check(first_at && first_at <= opened_at + 12 &&
                        tb.job(follower).ce_unmarked_starts == 0,
                    "round %d: the next job's first group started %lld cycles after the limits "
                    "opened, %d groups unmarked",
                    round, first_at ? static_cast<long long>(first_at - opened_at) : -1LL,
                    tb.job(follower).ce_unmarked_starts);
  }
  tb.work_held = false;
  std::printf("[%s] LONG end, next group at full rate: %d rounds%s\n", tb.name(), rounds,
              two_blocks ? " of one layer over two blocks" : "");
}

// Abort a CE head in the cycle after the next job's first one-beat group is
// taken, shut the limits in the cycle of the take, while the strictest
// group is still admitted, and offer the later groups after the kill. The
// first beat was taken before the end, so it waits at the front for the next
// head and for the limits, and the group behind it must not be taken while
// it waits.
void phase_group_behind_unmarked(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int victim = tb.add_job(long_group_spec(tb));
    tb.push(victim);
    const std::vector<Beat> victim_ce = tb.beats(victim, kCe);
    tb.send(kCe, {victim_ce[0]});
    tb.send(kRx, tb.beats(victim, kRx));
    tb.job(victim).port[kCe].expect_status = kAbort;
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(follower);
    tb.send(kRx, tb.beats(follower, kRx));
    const std::vector<Beat> follower_ce = tb.beats(follower, kCe);
    tb.job(follower).expect_complete = true;

    int stage = 0;
    int quiet = 0;
    int groups_before = 0;
    uint64_t behind = 0;
    uint64_t held_behind = 0;
    uint64_t open_at = 0;
    bool accepted_shut = false;
    tb.work_held = true;
    tb.run("abort after the next group's beat is taken", 200000, [&]() {
      const PortProgress& p = tb.job(victim).port[kCe];
      const PortProgress& f = tb.job(follower).port[kCe];
      const Cycle& last = tb.last_cycle();
      if (stage == 0) {
        const bool idle = p.started && tb.held(kCe) == 0 && !last.ce_out_valid && !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 2) {
          tb.send(kCe, {follower_ce[0]});
          tb.abort(victim);
          tb.queued_cycles = 2000;
          stage = 1;
        }
      } else {
        if (stage == 1 && tb.job(victim).kill_raised) {
          stage = 2;
        } else if (stage == 2) {
          tb.send(kCe, std::vector<Beat>(follower_ce.begin() + 1, follower_ce.end()));
          open_at = tb.cycle() + 60;
          stage = 3;
        } else if (stage == 3 && tb.cycle() >= open_at) {
          tb.queued_cycles = 0;
          stage = 4;
        }
        if (stage < 4 && f.group > 0) accepted_shut = true;
        // A later group's beat is taken only after group 0 has left
        if (last.transfer[kCe] && last.beat[kCe].job == follower &&
            tuser_group(last.beat[kCe].tuser) > 0 && groups_before == 0) {
          ++behind;
        }
        if (last.offered[kCe] && !last.transfer[kCe] && groups_before == 0 &&
            tuser_group(last.beat[kCe].tuser) > 0) {
          ++held_behind;
        }
      }
      groups_before = f.group;
    });
    tb.base().check(stage == 4 && behind == 0 && held_behind > 50 && !accepted_shut,
                    "round %d: %llu later group beats taken while group 0 waited, %llu cycles "
                    "held, group 0 accepted with the limits shut %d",
                    round, static_cast<unsigned long long>(behind),
                    static_cast<unsigned long long>(held_behind), accepted_shut);
    tb.base().check(tb.job(follower).ce_unmarked_starts == 1,
                    "round %d: %d groups of the next job started unmarked, expected group 0 alone",
                    round, tb.job(follower).ce_unmarked_starts);
  }
  tb.work_held = false;
  std::printf("[%s] abort after the next group's beat is taken: %d rounds\n", tb.name(), rounds);
}

// A job aborted while queued leaves its first estimate beat, which waits for
// the limits behind the running job. The next job's first beat follows a beat
// without TLAST, so only the end of the job behind the head marks it, once
// the running job has finished.
void phase_dead_leftover_then_hold(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int running = tb.add_job(long_group_spec(tb));
    const int dead = tb.add_job(long_group_spec(tb));
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(running);
    tb.push(dead);
    tb.push(follower);
    tb.abort(dead);
    tb.send_job(running);
    tb.send(kCe, {tb.beats(dead, kCe)[0]});
    tb.send(kCe, tb.beats(follower, kCe));
    tb.send(kRx, tb.beats(follower, kRx));
    tb.job(running).expect_complete = true;
    tb.job(dead).port[kCe].expect_status = kAbort;
    tb.job(follower).expect_complete = true;

    ShutWatch watch;
    watch.job = follower;
    int stage = 0;
    int running_taken = 0;
    int leftover_stage = -1;
    const int running_beats = beats_per_group(tb.job(running).spec, kCe);
    uint64_t open_at = 0;
    uint64_t first_at = 0;
    tb.work_held = true;
    tb.run("dead job's leftover, next group after it", 200000, [&]() {
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (last.transfer[kCe] && last.beat[kCe].job == running) ++running_taken;
      if (last.transfer[kCe] && last.beat[kCe].job == dead) leftover_stage = stage;
      if (stage == 0 && running_taken == running_beats) {
        // Shut the limits once the running job's beats are all in
        tb.queued_cycles = 2000;
        stage = 1;
      } else if (stage == 1 && tb.job(running).port[kCe].finished) {
        open_at = tb.cycle() + 40;
        stage = 2;
      } else if (stage == 2 && tb.cycle() >= open_at) {
        tb.queued_cycles = 0;
        stage = 3;
      } else if (stage == 3) {
        // Open the limits for one cycle, which takes the leftover, and shut
        // them again before the beat behind it is judged
        tb.queued_cycles = 2000;
        watch.shut = true;
        open_at = tb.cycle() + 60;
        stage = 4;
      } else if (stage == 4 && tb.cycle() >= open_at) {
        tb.queued_cycles = 0;
        watch.shut = false;
        stage = 5;
      } else if (stage == 5 && !first_at && tb.job(follower).port[kCe].started) {
        first_at = tb.cycle();
      }
    });
    tb.base().check(stage == 5 && leftover_stage == 4 && watch.taken_shut == 0 &&
                        watch.held_shut > 50,
                    "round %d: the next job's first estimate beat was taken %llu times and held "
                    "%llu cycles while the limits were shut behind a dead job's beat (stage %d, "
                    "leftover taken in stage %d)",
                    round, static_cast<unsigned long long>(watch.taken_shut),
                    static_cast<unsigned long long>(watch.held_shut), stage, leftover_stage);
    tb.base().check(first_at && first_at <= open_at + 12 && tb.job(follower).ce_unmarked_starts == 0,
                    "round %d: the next job's first group started %lld cycles after the limits "
                    "opened, %d groups unmarked",
                    round, first_at ? static_cast<long long>(first_at - open_at) : -1LL,
                    tb.job(follower).ce_unmarked_starts);
    tb.close_window(kCe);
    tb.close_window(kRx);
    tb.run("dead job's leftover cleanup", 1000);
  }
  tb.work_held = false;
  std::printf("[%s] dead job's leftover, next group after it: %d rounds\n", tb.name(), rounds);
}

// A job aborted while queued leaves its first estimate beat, sent right
// behind the running job's last beat with the limits open. The beat can be
// taken in the cycle in which the running job finishes, and that cycle starts
// the resynchronization, so the beat behind it must be marked and held.
void phase_dead_leftover_at_finish(Bench& tb, int rounds) {
  set_rates(tb, 0.5, 1.0);
  int met = 0;
  for (int round = 0; round < rounds; ++round) {
    const int running = tb.add_job(long_group_spec(tb));
    const int dead = tb.add_job(long_group_spec(tb));
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(running);
    tb.push(dead);
    tb.push(follower);
    tb.abort(dead);
    tb.send_job(running);
    tb.send(kCe, {tb.beats(dead, kCe)[0]});
    tb.send(kCe, tb.beats(follower, kCe));
    tb.send(kRx, tb.beats(follower, kRx));
    tb.job(running).expect_complete = true;
    tb.job(dead).port[kCe].expect_status = kAbort;
    tb.job(follower).expect_complete = true;

    uint64_t finished_at = 0;
    uint64_t leftover_at = 0;
    tb.run("dead job's leftover at the finish", 200000, [&]() {
      const Cycle& last = tb.last_cycle();
      if (!finished_at && tb.job(running).port[kCe].finished) finished_at = tb.cycle();
      if (!leftover_at && last.transfer[kCe] && last.beat[kCe].job == dead) leftover_at = tb.cycle();
    });
    if (finished_at && finished_at == leftover_at) ++met;
    tb.base().check(tb.job(follower).ce_unmarked_starts == 0,
                    "round %d: %d groups of the job behind a dead job's leftover started unmarked",
                    round, tb.job(follower).ce_unmarked_starts);
    tb.close_window(kCe);
    tb.close_window(kRx);
    tb.run("dead job's leftover at the finish cleanup", 1000);
  }
  tb.base().check(met > 0, "no dead job's leftover was taken in the cycle its running job finished");
  std::printf("[%s] dead job's leftover at the finish: %d rounds, %d taken in the finishing cycle\n",
              tb.name(), rounds, met);
}

// Work ahead that admits a group of the given job but not the strictest one
int work_between(Bench& tb, const Spec& spec) {
  const bool kbest = spec.kbest && spec.dir == kUplink;
  const int beats = beats_per_group(spec, kCe);
  const int high = kbest ? kGateLimit - kKbTail + std::min(beats, kKbTail) : kGateLimit;
  return static_cast<int>(tb.base().uniform(kGateLimit - kKbTail + 1, high));
}

// Watch the first CE beat of a job, offered in the cycle before
struct FirstBeatWatch {
  int job = -1;
  uint64_t offered = 0;
  uint64_t held_shut = 0;
  uint64_t taken_shut = 0;
  uint64_t taken_at = 0;

  // A cycle counts as shut while the limits that decide its TREADY admit no
  // group of no beats
  void sample(Bench& tb) {
    const Cycle& last = tb.last_cycle();
    if (taken_at || !last.offered[kCe] || last.beat[kCe].job != job) return;
    const bool strict = gate_admits(strictest_spec(), last.gate_queued, last.gate_tail,
                                    last.gate_pending);
    ++offered;
    if (last.transfer[kCe]) {
      taken_at = tb.cycle() - 1;
      if (!strict) ++taken_shut;
    } else if (!strict) {
      ++held_shut;
    }
  }
};

// A head whose group is in progress, with only its first beats sent, and the
// next job's one-beat groups offered behind them while the work ahead admits
// the next job's group but not the strictest one. The next job's first beat
// carries another tag, so if it were taken it would end the head with TAG
// and start the next job's group from the front of the buffer. The port must
// hold it by TREADY until the work has drained to admit the strictest group.
void phase_tag_inside_group(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int victim = tb.add_job(long_group_spec(tb));
    tb.push(victim);
    const std::vector<Beat> victim_ce = tb.beats(victim, kCe);
    const size_t sent = static_cast<size_t>(tb.base().uniform(1, victim_ce.size() - 2));
    tb.send(kCe, std::vector<Beat>(victim_ce.begin(), victim_ce.begin() + sent));
    tb.send(kRx, tb.beats(victim, kRx));
    tb.job(victim).port[kCe].expect_status = kTag;
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(follower);
    tb.send(kRx, tb.beats(follower, kRx));
    tb.job(follower).expect_complete = true;
    const int work = work_between(tb, tb.job(follower).spec);

    FirstBeatWatch watch;
    watch.job = follower;
    int stage = 0;
    int quiet = 0;
    uint64_t release_at = 0;
    tb.work_held = true;
    tb.run("beat of another tag inside a group, strictest group shut", 200000, [&]() {
      const PortProgress& p = tb.job(victim).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (stage == 0) {
        // Raise the work once the sent beats are in
        const bool idle = p.beat == static_cast<int>(sent) && tb.held(kCe) == 0 &&
                          !last.ce_out_valid && !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 2) {
          tb.queued_cycles = work;
          quiet = 0;
          stage = 1;
        }
      } else if (stage == 1 && ++quiet >= 4) {
        tb.send(kCe, tb.beats(follower, kCe));
        release_at = tb.cycle() + 60;
        stage = 2;
      } else if (stage == 2 && tb.cycle() >= release_at) {
        tb.work_held = false;
        stage = 3;
      }
    });
    tb.base().check(stage == 3 && watch.taken_at && watch.taken_shut == 0 &&
                        watch.held_shut > 50,
                    "round %d: a beat of another tag inside the head's group was taken %llu times "
                    "and held %llu cycles with the strictest group shut (work %d, stage %d)",
                    round, static_cast<unsigned long long>(watch.taken_shut),
                    static_cast<unsigned long long>(watch.held_shut), work, stage);
    tb.base().check(tb.job(follower).ce_unmarked_starts == 1,
                    "round %d: %d groups of the next job started from a beat taken inside the "
                    "head's group, expected its first group alone",
                    round, tb.job(follower).ce_unmarked_starts);
  }
  tb.work_held = false;
  tb.queued_cycles = 0;
  std::printf("[%s] beat of another tag inside a group: %d rounds\n", tb.name(), rounds);
}

// The same head with the next job's first beat offered inside its group, and
// the head aborted while that beat is offered. Until the abort reaches the
// port the beat continues the head's group and waits for the strictest
// group. From the end on it can start a group, so it waits for the next
// job's own group to be admitted, which the work ahead allows.
void phase_abort_after_offer(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int victim = tb.add_job(long_group_spec(tb));
    tb.push(victim);
    const std::vector<Beat> victim_ce = tb.beats(victim, kCe);
    const size_t sent = static_cast<size_t>(tb.base().uniform(1, victim_ce.size() - 2));
    tb.send(kCe, std::vector<Beat>(victim_ce.begin(), victim_ce.begin() + sent));
    tb.send(kRx, tb.beats(victim, kRx));
    tb.job(victim).port[kCe].expect_status = kAbort;
    const int follower = tb.add_job(one_beat_spec(tb, 3));
    tb.push(follower);
    tb.send(kRx, tb.beats(follower, kRx));
    tb.job(follower).expect_complete = true;
    const int work = work_between(tb, tb.job(follower).spec);

    FirstBeatWatch watch;
    watch.job = follower;
    int stage = 0;
    int quiet = 0;
    uint64_t ended_at = 0;
    uint64_t head_at = 0;
    uint64_t held_before_end = 0;
    tb.work_held = true;
    tb.run("abort after the next job's beat is offered, strictest group shut", 200000, [&]() {
      const PortProgress& p = tb.job(victim).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (!ended_at && p.ended) ended_at = tb.cycle();
      if (!head_at && tb.ce_head() == follower) head_at = tb.cycle();
      if (stage == 0) {
        const bool idle = p.beat == static_cast<int>(sent) && tb.held(kCe) == 0 &&
                          !last.ce_out_valid && !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 2) {
          tb.queued_cycles = work;
          quiet = 0;
          stage = 1;
        }
      } else if (stage == 1 && ++quiet >= 4) {
        tb.send(kCe, tb.beats(follower, kCe));
        stage = 2;
      } else if (stage == 2 && watch.offered >= 4) {
        // Abort while the beat is offered
        held_before_end = watch.held_shut;
        tb.abort(victim);
        stage = 3;
      } else if (stage == 3 && watch.taken_at) {
        tb.work_held = false;
        stage = 4;
      }
    });
    tb.base().check(stage == 4 && held_before_end >= 4 && ended_at && watch.taken_at > ended_at,
                    "round %d: the next job's first beat was held %llu cycles before the abort, "
                    "and taken at cycle %llu with the head ended at %llu (work %d, stage %d)",
                    round, static_cast<unsigned long long>(held_before_end),
                    static_cast<unsigned long long>(watch.taken_at),
                    static_cast<unsigned long long>(ended_at), work, stage);
    tb.base().check(head_at && watch.taken_at == head_at + 1 &&
                        tb.job(follower).ce_unmarked_starts == 0,
                    "round %d: the next job's first beat was taken at cycle %llu, with the job "
                    "the head from %llu, %d groups unmarked",
                    round, static_cast<unsigned long long>(watch.taken_at),
                    static_cast<unsigned long long>(head_at),
                    tb.job(follower).ce_unmarked_starts);
  }
  tb.work_held = false;
  tb.queued_cycles = 0;
  std::printf("[%s] abort after the next job's beat is offered: %d rounds\n", tb.name(), rounds);
}

// Watch a job's CE beats inside a group, offered in the cycle before
struct InnerWatch {
  int job = -1;
  bool on = false;
  uint64_t taken_shut = 0;
  uint64_t held_shut = 0;
  uint64_t taken_alone = 0;

  // A cycle counts while the limits that decide its TREADY shut the
  // strictest group
  void sample(Bench& tb) {
    const Cycle& last = tb.last_cycle();
    if (!on || !last.offered[kCe] || last.beat[kCe].job != job) return;
    if (gate_admits(strictest_spec(), last.gate_queued, last.gate_tail, last.gate_short)) return;
    if (last.transfer[kCe]) {
      ++taken_shut;
      if (!last.ce_others) ++taken_alone;
    } else {
      ++held_shut;
    }
  }
};

// A head in the middle of its group with the strictest group shut and no
// other job that can send estimate beats. A beat with another tag would be
// dropped and start no group, so the rest of the group must flow at full
// rate. The same holds with a job behind that was aborted, which has ended
// on the port. A job that waits in the queue can still send beats, so with
// one pushed behind the head the rest must be held until the work drains.
void phase_alone_inside_group(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  static const char* const kKind[3] = {"alone", "job queued behind", "job behind aborted"};
  for (int round = 0; round < rounds; ++round) {
    const int kind = round % 3;
    const int head = tb.add_job(long_group_spec(tb));
    tb.push(head);
    const std::vector<Beat> head_ce = tb.beats(head, kCe);
    const size_t sent = static_cast<size_t>(tb.base().uniform(1, head_ce.size() - 2));
    const std::vector<Beat> rest(head_ce.begin() + sent, head_ce.end());
    tb.send(kCe, std::vector<Beat>(head_ce.begin(), head_ce.begin() + sent));
    tb.send(kRx, tb.beats(head, kRx));
    tb.job(head).expect_complete = true;

    // Shut every group on even rounds, only the strictest on odd ones
    const int work = round % 2 == 0 ? 2000 : work_between(tb, tb.job(head).spec);

    int behind = -1;
    if (kind != 0) behind = tb.add_job(long_group_spec(tb));
    if (kind == 2) {
      tb.push(behind);
      tb.job(behind).port[kCe].expect_status = kAbort;
      tb.job(behind).port[kRx].expect_status = kAbort;
    }

    InnerWatch watch;
    watch.job = head;
    int stage = 0;
    int quiet = 0;
    size_t head_taken = 0;
    uint64_t release_at = 0;
    tb.work_held = true;
    const std::string name = std::string("beats inside a group, strictest group shut, ") +
                             kKind[kind];
    tb.run(name.c_str(), 200000, [&]() {
      const PortProgress& p = tb.job(head).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (last.transfer[kCe] && last.beat[kCe].job == head) ++head_taken;
      if (stage == 0) {
        // Shut the limits once the sent beats are in
        const bool idle = p.beat == static_cast<int>(sent) && tb.held(kCe) == 0 &&
                          !last.ce_out_valid && !last.take[kCe] &&
                          (kind != 2 || tb.job(behind).admitted);
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 2) {
          tb.queued_cycles = work;
          if (kind == 1) {
            tb.admit_enable = false;
            tb.push(behind);
          } else if (kind == 2) {
            tb.abort(behind);
          }
          quiet = 0;
          stage = 1;
        }
      } else if (stage == 1) {
        // Offer the rest once the gate has seen the work and the job behind
        // is queued or has ended
        const bool behind_settled = kind == 0 || (kind == 1 ? tb.job(behind).pushed
                                                            : tb.job(behind).port[kCe].ended);
        if (behind_settled && ++quiet >= 4) {
          tb.send(kCe, rest);
          watch.on = true;
          release_at = tb.cycle() + 60;
          stage = 2;
        }
      } else if (stage == 2) {
        // Release the work after a while in any case, so that a hold ends
        const bool done = tb.cycle() >= release_at || (kind != 1 && head_taken == head_ce.size());
        if (done) {
          watch.on = false;
          tb.admit_enable = true;
          tb.queued_cycles = 0;
          tb.work_held = false;
          if (kind == 1) {
            tb.send_job(behind);
            tb.job(behind).expect_complete = true;
          }
          stage = 3;
        }
      }
    });
    if (kind == 1) {
      tb.base().check(stage == 3 && watch.taken_shut == 0 && watch.held_shut > 50,
                      "round %d: the head's beats inside its group were taken %llu times and "
                      "held %llu cycles with the strictest group shut and a job queued behind "
                      "(work %d, stage %d)",
                      round, static_cast<unsigned long long>(watch.taken_shut),
                      static_cast<unsigned long long>(watch.held_shut), work, stage);
    } else {
      tb.base().check(stage == 3 && watch.held_shut == 0 && watch.taken_shut == rest.size() &&
                          watch.taken_alone == rest.size(),
                      "round %d (%s): %zu beats inside the head's group, %llu taken and %llu "
                      "cycles held with the strictest group shut, %llu taken with no other job "
                      "live (work %d, stage %d)",
                      round, kKind[kind], rest.size(),
                      static_cast<unsigned long long>(watch.taken_shut),
                      static_cast<unsigned long long>(watch.held_shut),
                      static_cast<unsigned long long>(watch.taken_alone), work, stage);
    }
    if (kind == 2) {
      tb.close_window(kCe);
      tb.close_window(kRx);
      tb.run("beats inside a group, aborted job cleanup", 1000);
    }
  }
  tb.admit_enable = true;
  tb.work_held = false;
  tb.queued_cycles = 0;
  std::printf("[%s] beats inside a group, strictest group shut: %d rounds\n", tb.name(), rounds);
}

// Watch a job's CE beats inside a group in the cycles in which only the
// build's short report admits the strictest group and another job is live,
// offered in the cycle before
struct ShortWatch {
  int job = -1;
  bool on = false;
  uint64_t taken = 0;
  uint64_t held = 0;

  void sample(Bench& tb) {
    const Cycle& last = tb.last_cycle();
    if (!on || !last.offered[kCe] || last.beat[kCe].job != job || !last.ce_others) return;
    const Spec strict = strictest_spec();
    if (!gate_admits(strict, last.gate_queued, last.gate_tail, last.gate_short) ||
        gate_admits(strict, last.gate_queued, last.gate_tail, last.gate_pending)) {
      return;
    }
    if (last.transfer[kCe]) {
      ++taken;
    } else {
      ++held;
    }
  }
};

// A head in the middle of its group with a job queued behind it, while the
// build holds a lone group whose build estimate is longer than its apply.
// On even rounds the work ahead admits the strictest group with the build's
// short report but not with its pending report, so the rest of the head's
// group must flow at full rate. On odd rounds the short report shuts the
// strictest group too, and the rest is held until the work is released.
void phase_short_build(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  const char* const item = "CE beat inside a group taken by the short build report";
  const uint64_t before = tb.seen(item);
  const int room = kGateLimit - kKbTail;
  for (int round = 0; round < rounds; ++round) {
    const bool open = round % 2 == 0;
    const int head = tb.add_job(long_group_spec(tb));
    tb.push(head);
    const std::vector<Beat> head_ce = tb.beats(head, kCe);
    const size_t sent = static_cast<size_t>(tb.base().uniform(1, head_ce.size() - 2));
    const std::vector<Beat> rest(head_ce.begin() + sent, head_ce.end());
    tb.send(kCe, std::vector<Beat>(head_ce.begin(), head_ce.begin() + sent));
    tb.send(kRx, tb.beats(head, kRx));
    tb.job(head).expect_complete = true;
    const int behind = tb.add_job(long_group_spec(tb));

    // Draw the build's group and the work ahead of it
    const int apply = kApplyElement << tb.base().uniform(0, 1);
    const int build = static_cast<int>(tb.base().uniform(apply + 50, 600));
    const int left = static_cast<int>(tb.base().uniform(0, 100));
    const int pending = left + build;
    const int short_report = left + apply;
    const int work = open ? static_cast<int>(tb.base().uniform(std::max(0, room + 1 - pending),
                                                                room - short_report))
                          : static_cast<int>(tb.base().uniform(room + 1 - short_report,
                                                                room + 100 - short_report));

    ShortWatch watch;
    watch.job = head;
    InnerWatch inner;
    inner.job = head;
    int stage = 0;
    int quiet = 0;
    size_t head_taken = 0;
    uint64_t release_at = 0;
    tb.work_held = true;
    const std::string name = std::string("beats inside a group under the short build report, ") +
                             (open ? "strictest group admitted" : "strictest group shut");
    tb.run(name.c_str(), 200000, [&]() {
      const PortProgress& p = tb.job(head).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      inner.sample(tb);
      if (last.transfer[kCe] && last.beat[kCe].job == head) ++head_taken;
      if (stage == 0) {
        // Set the work and queue the job behind once the sent beats are in
        const bool idle = p.beat == static_cast<int>(sent) && tb.held(kCe) == 0 &&
                          !last.ce_out_valid && !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 2) {
          tb.queued_cycles = work;
          tb.set_build(pending, short_report);
          tb.admit_enable = false;
          tb.push(behind);
          quiet = 0;
          stage = 1;
        }
      } else if (stage == 1) {
        // Offer the rest once the gate has seen the work and the job is queued
        if (tb.job(behind).pushed && ++quiet >= 4) {
          tb.send(kCe, rest);
          watch.on = true;
          inner.on = true;
          release_at = tb.cycle() + 60;
          stage = 2;
        }
      } else if (stage == 2) {
        // Release the work after a while in any case, so that a hold ends
        if (tb.cycle() >= release_at || head_taken == head_ce.size()) {
          watch.on = false;
          inner.on = false;
          tb.admit_enable = true;
          tb.queued_cycles = 0;
          tb.set_build(0, 0);
          tb.work_held = false;
          tb.send_job(behind);
          tb.job(behind).expect_complete = true;
          stage = 3;
        }
      }
    });
    if (open) {
      tb.base().check(stage == 3 && watch.held == 0 && watch.taken == rest.size(),
                      "round %d: %zu beats inside the head's group, %llu taken and %llu cycles "
                      "held with the strictest group admitted by the short build report alone "
                      "(work %d, build %d, short build %d)",
                      round, rest.size(), static_cast<unsigned long long>(watch.taken),
                      static_cast<unsigned long long>(watch.held), work, pending, short_report);
    } else {
      tb.base().check(stage == 3 && inner.taken_shut == 0 && inner.held_shut > 50,
                      "round %d: the head's beats inside its group were taken %llu times and "
                      "held %llu cycles with the strictest group shut by the short build report "
                      "(work %d, build %d, short build %d)",
                      round, static_cast<unsigned long long>(inner.taken_shut),
                      static_cast<unsigned long long>(inner.held_shut), work, pending,
                      short_report);
    }
  }
  tb.work_held = false;
  std::printf("[%s] beats inside a group under the short build report: %d rounds, %llu beats "
              "taken by the short report alone\n",
              tb.name(), rounds, static_cast<unsigned long long>(tb.seen(item) - before));
}

// Watch the first CE beat of a job's second group, offered in the cycle before
struct GroupOfferWatch {
  int job = -1;
  uint64_t held = 0;
  uint64_t offered_at = 0;
  uint64_t taken_at = 0;

  void sample(Bench& tb) {
    const Cycle& last = tb.last_cycle();
    if (taken_at || !last.offered[kCe] || last.beat[kCe].job != job ||
        tuser_group(last.beat[kCe].tuser) != 1) {
      return;
    }
    if (!offered_at) offered_at = tb.cycle() - 1;
    if (last.transfer[kCe]) {
      taken_at = tb.cycle() - 1;
    } else {
      ++held;
    }
  }
};

// A build report of all ones for a few cycles, while an estimate forms, with
// no other work ahead. The next group's first beat is offered from the cycle
// after the report starts. The report is work far above every limit, so it
// shuts the gate in its own cycles and the beat waits exactly as many cycles
// as the report lasts.
void phase_build_forming(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    const int id = tb.add_job(one_beat_spec(tb, 2));
    tb.push(id);
    const std::vector<Beat> list = tb.beats(id, kCe);
    tb.send(kCe, {list[0]});
    tb.send(kRx, tb.beats(id, kRx));
    tb.job(id).expect_complete = true;
    const int forming = 1 + round % 4;

    GroupOfferWatch watch;
    watch.job = id;
    int stage = 0;
    int quiet = 0;
    int left = 0;
    tb.work_held = true;
    tb.queued_cycles = 0;
    tb.pending_cycles = 0;
    tb.run("build report of a forming estimate", 200000, [&]() {
      const PortProgress& p = tb.job(id).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (stage == 0) {
        // Start the report once the first group has left
        const bool idle = p.group == 1 && tb.held(kCe) == 0 && !last.ce_out_valid &&
                          !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 3) {
          tb.pending_cycles = kBuildForming;
          left = forming;
          stage = 1;
        }
      } else if (stage == 1) {
        if (left == forming) tb.send(kCe, {list[1]});
        if (--left == 0) {
          tb.pending_cycles = 0;
          stage = 2;
        }
      } else if (stage == 2 && watch.taken_at) {
        tb.work_held = false;
        stage = 3;
      }
    });
    tb.base().check(stage == 3 && watch.held == static_cast<uint64_t>(forming) &&
                        watch.taken_at == watch.offered_at + forming,
                    "round %d: a first beat offered after a build report of %d cycles was held "
                    "%llu cycles and taken %lld cycles after its offer",
                    round, forming, static_cast<unsigned long long>(watch.held),
                    watch.taken_at ? static_cast<long long>(watch.taken_at - watch.offered_at) : -1LL);
  }
  tb.work_held = false;
  tb.pending_cycles = 0;
  std::printf("[%s] build report of a forming estimate: %d rounds\n", tb.name(), rounds);
}

// A K-best tail that rises with its work, as a K-best group enters the
// queue, with an exact group's first beat offered from the next cycle. The
// work is exactly at the limit for the exact group. The gate counts the new
// tail a cycle late, so the beat waits exactly one cycle.
void phase_tail_rises(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    Spec spec = one_beat_spec(tb, 2);
    spec.kbest = false;
    const int id = tb.add_job(spec);
    tb.push(id);
    const std::vector<Beat> list = tb.beats(id, kCe);
    tb.send(kCe, {list[0]});
    tb.send(kRx, tb.beats(id, kRx));
    tb.job(id).expect_complete = true;
    const int beats = beats_per_group(spec, kCe);
    const int pending = 20 + round * 30;

    GroupOfferWatch watch;
    watch.job = id;
    int stage = 0;
    int quiet = 0;
    tb.work_held = true;
    tb.queued_cycles = 0;
    tb.tail_cycles = 0;
    tb.pending_cycles = 0;
    tb.run("K-best tail rising", 200000, [&]() {
      const PortProgress& p = tb.job(id).port[kCe];
      const Cycle& last = tb.last_cycle();
      watch.sample(tb);
      if (stage == 0) {
        // Raise the tail once the first group has left
        const bool idle = p.group == 1 && tb.held(kCe) == 0 && !last.ce_out_valid &&
                          !last.take[kCe];
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 3) {
          tb.pending_cycles = pending;
          tb.tail_cycles = kKbTail;
          tb.queued_cycles = kGateLimit - pending + beats;
          stage = 1;
        }
      } else if (stage == 1) {
        tb.send(kCe, {list[1]});
        stage = 2;
      } else if (stage == 2 && watch.taken_at) {
        tb.work_held = false;
        stage = 3;
      }
    });
    tb.base().check(gate_admits(spec, kGateLimit - pending + beats, kKbTail, pending),
                    "round %d: the work set is not within the limit", round);
    tb.base().check(stage == 3 && watch.held == 1 && watch.taken_at == watch.offered_at + 1,
                    "round %d: a first beat offered after a rising tail was held %llu cycles and "
                    "taken %lld cycles after its offer",
                    round, static_cast<unsigned long long>(watch.held),
                    watch.taken_at ? static_cast<long long>(watch.taken_at - watch.offered_at) : -1LL);
  }
  tb.work_held = false;
  tb.queued_cycles = 0;
  tb.tail_cycles = 0;
  tb.pending_cycles = 0;
  std::printf("[%s] K-best tail rising: %d rounds\n", tb.name(), rounds);
}

// A job's first estimate beat offered before the job is admitted, with work
// ahead that admits the job's group but not the strictest. In the first
// cycle in which the job is the head the port still judges the strictest
// group, so the beat is taken in the cycle after it.
void phase_new_head_strictest(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  for (int round = 0; round < rounds; ++round) {
    Spec spec = shaped(tb, kUplink, 1, 1, 0, 2);
    spec.layers = std::min(spec.layers, 8);
    spec.kbest = round % 2 == 1;
    const int work = work_between(tb, spec);
    tb.work_held = true;
    tb.queued_cycles = work;
    tb.settle_work();
    tb.admit_enable = false;
    const int id = normal_job(tb, spec);

    FirstBeatWatch watch;
    watch.job = id;
    uint64_t head_at = 0;
    tb.run("first cycle of a new head judged as the strictest group", 200000, [&]() {
      watch.sample(tb);
      if (!tb.admit_enable && (watch.held_shut >= 4 || watch.taken_at)) tb.admit_enable = true;
      if (!head_at && tb.ce_head() == id) head_at = tb.cycle();
      if (watch.taken_at) tb.work_held = false;
    });
    tb.base().check(head_at && watch.taken_at == head_at + 1 && watch.held_shut >= 4,
                    "round %d: a %s job's first beat was taken at cycle %llu, with the job the "
                    "head from %llu (work %d)",
                    round, spec.kbest ? "K-best" : "exact",
                    static_cast<unsigned long long>(watch.taken_at),
                    static_cast<unsigned long long>(head_at), work);
  }
  tb.admit_enable = true;
  tb.work_held = false;
  tb.queued_cycles = 0;
  std::printf("[%s] first cycle of a new head judged as the strictest group: %d rounds\n",
              tb.name(), rounds);
}

// A group's last estimate beat offered into an empty port with the gate
// register empty, and the next group's beats right behind it. The next
// group's first beat is taken in the cycle in which the last beat is
// accepted, so the count of the new group has to start from that beat, and
// the beat after it, which continues the group, is taken in the next cycle.
void phase_start_behind_last(Bench& tb, int rounds) {
  set_rates(tb, 1.0, 1.0);
  const char* const item = "CE first beat taken as the front is accepted";
  const uint64_t before = tb.seen(item);
  for (int round = 0; round < rounds; ++round) {
    Spec spec = shaped(tb, kUplink, 2, 1, 0, 2);
    spec.layers = std::min(spec.layers, 8);
    const int id = tb.add_job(spec);
    tb.push(id);
    tb.send(kRx, tb.beats(id, kRx));
    tb.job(id).expect_complete = true;
    const std::vector<Beat> list = tb.beats(id, kCe);
    const size_t per_group = static_cast<size_t>(beats_per_group(spec, kCe));
    tb.send(kCe, std::vector<Beat>(list.begin(), list.begin() + per_group - 1));

    int quiet = 0;
    bool sent = false;
    uint64_t second_group_taken = 0;
    uint64_t first_at = 0;
    uint64_t second_at = 0;
    tb.run("next group's first beat taken as the last beat is accepted", 200000, [&]() {
      const PortProgress& p = tb.job(id).port[kCe];
      const Cycle& last = tb.last_cycle();
      const bool second_group =
          last.transfer[kCe] && last.beat[kCe].job == id && tuser_group(last.beat[kCe].tuser) == 1;
      if (second_group) {
        ++second_group_taken;
        if (second_group_taken == 1) first_at = tb.cycle() - 1;
        if (second_group_taken == 2) second_at = tb.cycle() - 1;
      }
      if (sent) return;
      const bool idle = p.beat == static_cast<int>(per_group) - 1 && tb.held(kCe) == 0 &&
                        !last.ce_out_valid && !last.take[kCe];
      quiet = idle ? quiet + 1 : 0;
      if (quiet >= 2) {
        tb.send(kCe, std::vector<Beat>(list.begin() + per_group - 1, list.end()));
        sent = true;
      }
    });
    tb.base().check(sent && first_at && second_at == first_at + 1,
                    "round %d: the next group's first two beats were taken at cycles %llu and %llu",
                    round, static_cast<unsigned long long>(first_at),
                    static_cast<unsigned long long>(second_at));
  }
  tb.base().check(tb.seen(item) >= before + static_cast<uint64_t>(rounds),
                  "the next group's first beat was taken as the last beat was accepted %llu times "
                  "in %d rounds",
                  static_cast<unsigned long long>(tb.seen(item) - before), rounds);
  std::printf("[%s] next group's first beat taken as the last beat is accepted: %d rounds\n",
              tb.name(), rounds);
}

}  // namespace

int main(int argc, char** argv) {
  Bench tb(argc, argv);
  tb.reset(8);
  phase_throughput(tb);
  phase_normal(tb);
  phase_masking(tb);
  phase_errors(tb, kCe, kUplink);
  phase_errors(tb, kRx, kUplink);
  phase_errors(tb, kCe, kDownlink);
  phase_errors(tb, kSym, kDownlink);
  phase_review_first_beats(tb, kUplink);
  phase_review_first_beats(tb, kDownlink);
  phase_review_downlink_after(tb);
  phase_review_sym_waits(tb, false);
  phase_review_sym_waits(tb, true);
  phase_windows(tb, kUplink);
  phase_windows(tb, kDownlink);
  phase_gate(tb);
  phase_gate_tail(tb);
  phase_kill_element(tb);
  phase_aborts(tb, kUplink);
  phase_aborts(tb, kDownlink);
  phase_wrap(tb);
  phase_mixed(tb);
  phase_reset_held(tb);
  tb.reset(4);
  phase_random(tb, 60);
  phase_kill_last_estimate(tb, 6);
  phase_gate_end(tb, 9);
  phase_abort_then_hold(tb, 4);
  phase_long_then_hold(tb, 4, false);
  phase_long_then_hold(tb, 4, true);
  phase_group_behind_unmarked(tb, 4);
  phase_dead_leftover_then_hold(tb, 4);
  phase_dead_leftover_at_finish(tb, 32);
  phase_tag_inside_group(tb, 4);
  phase_abort_after_offer(tb, 4);
  phase_alone_inside_group(tb, 6);
  phase_short_build(tb, 8);
  phase_build_forming(tb, 8);
  phase_tail_rises(tb, 4);
  phase_new_head_strictest(tb, 6);
  phase_start_behind_last(tb, 4);

  // Every rule must have been exercised
  tb.report_coverage();
  for (const char* port : {"CE", "RX", "SYM"}) {
    const std::string name(port);
    for (const char* event : {" TAG before first beat", " TAG after first beat", " INDEX",
                              " SHORT", " LONG", " dropped", " stray of head",
                              " window opened", " window closed by live beat", " kill of head",
                              " kill behind head", " dropped by the TAG end's window"}) {
      tb.require(name + event, 1);
    }
  }
  tb.require("RX dropped, no head", 10);
  tb.require("RX window closed by register", 1);
  tb.require("SYM dropped, no head", 10);
  tb.require("SYM window closed by register", 1);
  tb.require("SYM beat transferred", 1000);
  tb.require("dead job admitted", 1);
  tb.require("samples skipped after kill", 1);
  tb.require("CE beat dropped after kill", 1);
  tb.require("CE group cut short", 1);
  tb.require("RX held by a full buffer", 100);
  for (const char* event : {"CE first beat held by the gate", "CE first beat held behind a first beat",
                            "CE first beat taken, head", "CE first beat taken, no head"}) {
    tb.require(event, 10);
  }
  tb.require("CE first beat accepted unmarked", 4);
  tb.require("CE group end by count without TLAST", 4);
  tb.require("CE early end behind head", 4);
  tb.require("CE beat held after an early end", 100);
  tb.require("CE resynchronized", 20);
  tb.require("CE beat left ahead of a held first beat", 6);
  tb.require("CE head end judged as the strictest group", 9);
  tb.require("CE beat inside a group held by the strictest group", 200);
  tb.require("CE beat of another tag held inside a group", 8);
  tb.require("CE beat inside a group taken alone, strictest group shut", 4);
  tb.require("CE first head cycle judged as the strictest group", 10);
  tb.require("CE beat inside a group taken by the short build report", 100);
  tb.require("CE beat held in the first head cycle", 10);
  for (const char* port : {"CE", "RX", "SYM"}) {
    const std::string name(port);
    for (const char* event : {" beat waits for a head", " beat waits for a killed head",
                              " accept held", " buffer full"}) {
      tb.require(name + event, 1);
    }
  }
  tb.base().check(tb.samples_out() > 10 * kBufferBeats, "only %llu sample beats out",
                  static_cast<unsigned long long>(tb.samples_out()));
  return tb.finish();
}
