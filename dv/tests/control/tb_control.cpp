// Control unit testbench

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhmd_control_tb.h"

#ifndef NUM_ANT
#define NUM_ANT 64
#endif
#ifndef NUM_LAYERS
#define NUM_LAYERS 16
#endif
#ifndef JACOBI_BUILT
#define JACOBI_BUILT 0
#endif
#ifndef KBEST_BUILT
#define KBEST_BUILT 0
#endif

namespace {

// Register map
constexpr uint32_t kId = 0x000;
constexpr uint32_t kConfig = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kError = 0x018;
constexpr uint32_t kPush = 0x020;
constexpr uint32_t kQueueLevel = 0x024;
constexpr uint32_t kAbort = 0x028;
constexpr uint32_t kWinStatus = 0x02C;
constexpr uint32_t kWinClose = 0x030;
constexpr uint32_t kCmpLevel = 0x040;
constexpr uint32_t kCmpHead = 0x044;
constexpr uint32_t kCmpCycles = 0x048;
constexpr uint32_t kCmpSat = 0x04C;
constexpr uint32_t kCmpGroups = 0x050;
constexpr uint32_t kCmpErrors = 0x054;
constexpr uint32_t kCmpPop = 0x058;
constexpr uint32_t kStaging = 0x100;
constexpr uint32_t kStagingWords = 16;
constexpr uint32_t kDControl = kStaging;
constexpr uint32_t kDMaskLo = kStaging + 0x08;
constexpr uint32_t kDPower0 = kStaging + 0x20;
constexpr uint32_t kIdValue = 0x484D0101;

enum Status { kOk = 0, kAbortStatus = 1, kTagStatus = 2, kIndexStatus = 3, kShortStatus = 4, kLongStatus = 5 };
enum Reason {
  kAccepted = 0,
  kQueueFull = 1,
  kRange = 2,
  kDlJacobi = 3,
  kNotBuilt = 4,
  kFewAnt = 5,
  kLayers = 6,
  kPower = 7,
  kTagUsed = 8,
  kTagWindow = 9,
  kKbDl = 10,
  kKbLayers = 11,
  kKbOutsel = 12
};
enum Port { kCe = 0, kRx = 1, kSym = 2 };
enum IrqBit { kDoneBit = 0, kRefusedBit = 1, kJobErrorBit = 2, kLostBit = 3 };

constexpr int kPorts = 3;
constexpr int kContexts = 4;
constexpr int kQueueDepth = 8;
constexpr int kCmpDepth = 8;
constexpr uint64_t kNever = ~uint64_t{0};

// The statistics unit hands the record over two cycles after the end-of-job
// beat, so it shows in the registers in the third.
constexpr uint64_t kRecordEarly = 3;
constexpr uint64_t kRecordLate = 3;

const char* kPortName[kPorts] = {"CE", "RX", "SYM"};

// Descriptor as written into the staging registers
struct Desc {
  std::array<uint32_t, kStagingWords> word{};

  uint8_t tag() const { return word[0] & 0xFF; }
  bool downlink() const { return (word[0] >> 8) & 1; }
  bool jacobi() const { return (word[0] >> 9) & 1; }
  int gsize() const { return (word[0] >> 12) & 3; }
  bool outsel() const { return (word[0] >> 14) & 1; }
  bool kbest() const { return (word[0] >> 15) & 1; }
  int layers() const { return (word[0] >> 16) & 31; }
  int groups() const { return word[1] & 0x3FF; }
  uint64_t mask() const { return uint64_t{word[2]} | (uint64_t{word[3]} << 32); }
  uint32_t weight() const { return word[6] & 0xFFFF; }
  uint32_t llr_scale() const { return word[7] & 0xFFFF; }
  uint32_t power(int layer) const { return (word[8 + layer / 2] >> (16 * (layer & 1))) & 0xFFFF; }

  void set_tag(uint8_t tag) { word[0] = (word[0] & ~0xFFu) | tag; }

  // The descriptor as the banks hold it, 32 bits a word
  std::array<uint32_t, 14> packed() const {
    std::array<uint32_t, 14> out{};
    for (int bit = 0; bit < 447; ++bit) {
      if (packed_bit(bit)) out[bit / 32] |= 1u << (bit % 32);
    }
    return out;
  }

  // Bit of the packed descriptor that the banks hold
  bool packed_bit(int bit) const {
    if (bit < 15) return (word[0] >> bit) & 1;
    if (bit < 20) return (word[0] >> (bit - 15 + 16)) & 1;
    if (bit < 30) return (word[1] >> (bit - 20)) & 1;
    if (bit < 62) return (word[2] >> (bit - 30)) & 1;
    if (bit < 94) return (word[3] >> (bit - 62)) & 1;
    if (bit < 126) return (word[4] >> (bit - 94)) & 1;
    if (bit < 158) return (word[5] >> (bit - 126)) & 1;
    if (bit < 174) return (word[6] >> (bit - 158)) & 1;
    if (bit < 190) return (word[7] >> (bit - 174)) & 1;
    if (bit == 446) return kbest();
    const int power_bit = bit - 190;
    return (word[8 + power_bit / 32] >> (power_bit % 32)) & 1;
  }
};

// Bits of each staging register that hold a field
uint32_t staging_bits(int index) {
  switch (index) {
    case 0:
      return 0x1FFFFF;
    case 1:
      return 0x3FF;
    case 6:
    case 7:
      return 0xFFFF;
    default:
      return 0xFFFFFFFF;
  }
}

// Addresses of the register map
bool listed_address(uint32_t addr) {
  static const uint32_t kListed[] = {kId,        kConfig,     kCtrl,      kStatus,    kIrqStatus,
                                     kIrqEnable, kError,      kPush,      kQueueLevel, kAbort,
                                     kWinStatus, kWinClose,   kCmpLevel,  kCmpHead,   kCmpCycles,
                                     kCmpSat,    kCmpGroups,  kCmpErrors, kCmpPop};
  const uint32_t word_addr = addr & 0xFFC;
  for (uint32_t a : kListed) {
    if (a == word_addr) return true;
  }
  return word_addr >= kStaging && word_addr < kStaging + 4 * kStagingWords;
}

uint32_t merge_bytes(uint32_t old_value, uint32_t new_value, uint8_t strobe) {
  uint32_t result = old_value;
  for (int b = 0; b < 4; ++b) {
    if ((strobe >> b) & 1) {
      result = (result & ~(0xFFu << (8 * b))) | (new_value & (0xFFu << (8 * b)));
    }
  }
  return result;
}

// Refusal reason of a descriptor, written from the rules of the interface
// chapter, with the state-dependent conditions passed in
int reference_reason(const Desc& d, bool queue_full, bool tag_used, bool tag_window) {
  if (queue_full) return kQueueFull;
  const int layers = d.layers();
  bool range = d.gsize() == 3 || d.groups() == 0 || layers == 0 || layers > NUM_LAYERS ||
               (NUM_ANT < 64 && (d.mask() >> NUM_ANT) != 0) || d.llr_scale() == 0 ||
               (d.kbest() && d.jacobi()) || (d.jacobi() && (d.weight() == 0 || d.weight() > 32768));
  if (d.downlink()) {
    for (int l = 0; l < std::min(layers, 16); ++l) range = range || d.power(l) == 0;
  }
  if (range) return kRange;
  if (d.downlink() && d.jacobi()) return kDlJacobi;
  if (!d.downlink() && d.jacobi() && !JACOBI_BUILT) return kNotBuilt;
  if (d.kbest() && !KBEST_BUILT) return kNotBuilt;
  const int antennas = __builtin_popcountll(d.mask());
  if (antennas < 8) return kFewAnt;
  if (layers > antennas) return kLayers;
  if (d.downlink()) {
    uint32_t high = 0;
    uint32_t low = 0xFFFF;
    for (int l = 0; l < layers; ++l) {
      high = std::max(high, d.power(l));
      low = std::min(low, d.power(l));
    }
    if (uint64_t{high} > 251 * uint64_t{low}) return kPower;
  }
  if (tag_used) return kTagUsed;
  if (tag_window) return kTagWindow;
  if (d.kbest() && d.downlink()) return kKbDl;
  if (d.kbest() && layers > 8) return kKbLayers;
  if (d.kbest() && d.outsel()) return kKbOutsel;
  return kAccepted;
}

// A sticky bit whose set events are known to within a window of cycles.
// Times are the first cycle in which an effect is visible.
class StickyBit {
 public:
  void set(uint64_t early, uint64_t late) { sets_.push_back({early, late}); }
  void clear(uint64_t visible) { clears_.push_back(visible); }
  void reset() {
    sets_.clear();
    clears_.clear();
  }

  // Returns 0 or 1 when the value at cycle t is determined, -1 otherwise
  int at(uint64_t t) const {
    bool surely_set = false;
    bool maybe_set = false;
    for (const auto& s : sets_) {
      if (s.early > t) continue;
      bool cleared_after_surely = false;
      bool cleared_after_maybe = false;
      bool clear_in_window = false;
      for (uint64_t c : clears_) {
        if (c > t) continue;
        if (c > s.late) cleared_after_surely = true;
        if (c > s.early) cleared_after_maybe = true;
        if (c > s.early && c <= s.late) clear_in_window = true;
      }
      if (!cleared_after_surely) maybe_set = true;
      if (s.late <= t && !cleared_after_maybe && !clear_in_window) surely_set = true;
    }
    if (surely_set) return 1;
    if (!maybe_set) return 0;
    return -1;
  }

 private:
  struct Window {
    uint64_t early;
    uint64_t late;
  };
  std::vector<Window> sets_;
  std::vector<uint64_t> clears_;
};

// What the stand-ins do with a job
struct Script {
  int error_port = -1;
  int error_group = 0;
  int error_status = 0;
  bool second_error = false;
  int strays[kPorts] = {0, 0, 0};
  int stray_storm = 0;
  int build_drain = 0;
  int build_time = 0;
  uint64_t error_cycle = 0;
  bool slow_ports = false;
};

struct Record {
  uint8_t tag = 0;
  int status = 0;
  bool dir = false;
  uint32_t cycles = 0;
  uint32_t sat = 0;
  uint32_t ns = 0;
  uint32_t groups = 0;
  uint32_t errors = 0;
  uint32_t stray = 0;
  uint64_t sent = 0;
  bool lost = false;
  bool popped = false;
  int job = -1;
};

struct Job {
  int id = 0;
  Desc desc;
  std::array<uint32_t, 14> packed{};
  Script script;
  bool dead = false;
  uint64_t dead_cycle = kNever;
  int ctx = -1;
  uint64_t admit_cycle = kNever;
  bool ended = false;
  uint64_t end_cycle = kNever;
  int status = kOk;
  int end_port = -1;
  bool port_done[kPorts] = {false, false, false};
  uint64_t done_cycle[kPorts] = {kNever, kNever, kNever};
  int port_groups[kPorts] = {0, 0, 0};
  int built = 0;
  int out_groups = 0;
  uint64_t sat = 0;
  uint32_t ns = 0;
  uint32_t errors = 0;
  uint32_t strays = 0;
  bool formed = false;
  uint64_t formed_cycle = kNever;
  int formed_status = -1;
  bool sent = false;
  uint64_t sent_cycle = kNever;
  bool freed = false;
  uint64_t freed_cycle = kNever;
  uint64_t release_ready = kNever;
  bool error_fired = false;
  uint64_t error_fire_cycle = kNever;

  bool downlink() const { return desc.downlink(); }
  int groups() const { return desc.groups(); }
  bool uses(int port) const {
    if (port == kCe) return true;
    return port == kRx ? !downlink() : downlink();
  }
};

struct WriteOp {
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  int aw_delay = 0;
  int w_delay = 0;
  bool aw_done = false;
  bool w_done = false;
  bool b_seen = false;
  bool done = false;
  int resp = -1;
  int expected_reason = -1;
  Script script;
  std::map<uint64_t, int> stash;
};

struct ReadOp {
  uint32_t addr = 0;
  int ar_delay = 0;
  bool ar_done = false;
  bool r_seen = false;
  bool done = false;
  uint32_t data = 0;
  int resp = -1;
  bool check = true;
  std::map<uint64_t, std::pair<uint32_t, uint32_t>> stash;
};

struct PortAgent {
  int job = -1;
  bool started = false;
  int group = 0;
  int wait = 0;
  int strays_left = 0;
  int kill_wait = -1;
};

struct BuildGroup {
  int job;
  int group;
  int remaining;
  bool dropping;
};

struct ApplyState {
  int job = -1;
  int group = -1;
  int remaining = 0;
  bool killed = false;
};

struct OutputAgent {
  int job = -1;
  int send_wait = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(true);
    const char* match = context_->commandArgsPlusMatch("seed=");
    seed_ = (match && *match) ? std::strtoull(match + 6, nullptr, 10) : 1;
    rng_.seed(seed_);
    top_ = std::make_unique<Vhmd_control_tb>(context_.get());
    std::printf("[control] seed %llu, %d antennas, %d layers, Jacobi %s, K-best %s\n",
                static_cast<unsigned long long>(seed_), NUM_ANT, NUM_LAYERS,
                JACOBI_BUILT ? "built" : "not built", KBEST_BUILT ? "built" : "not built");
  }

  ~Bench() { top_->final(); }

  // Checks
  void check(bool ok, const char* format, ...) {
    ++checks_;
    if (ok) return;
    if (++errors_ <= 30) {
      std::va_list args;
      va_start(args, format);
      std::printf("[control] ERROR cycle %llu: ", static_cast<unsigned long long>(cycle_));
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
    if (errors_ > 200) {
      std::printf("[control] too many errors, stopping\n");
      std::exit(1);
    }
  }

  uint64_t errors() const { return errors_; }
  uint64_t checks() const { return checks_; }
  uint64_t cycle() const { return cycle_; }

  // Random stimulus
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  uint32_t word() { return static_cast<uint32_t>(rng_()); }

  // Simulation control
  void reset(int cycles) {
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; ++i) raw_cycle();
    clear_model();
    top_->rst_n = 1;
  }

  // Step the clock once with the inputs as they stand
  void raw_cycle() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    context_->timeInc(1);
  }

  void tick();
  void clear_inputs();

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  bool run_until(const std::function<bool()>& done, int limit, const char* what) {
    for (int i = 0; i < limit; ++i) {
      if (done()) return true;
      tick();
    }
    check(done(), "timed out waiting for %s", what);
    return done();
  }

  // Bus transfers
  int write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, const Script* script = nullptr) {
    WriteOp op;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.aw_delay = gap();
    op.w_delay = gap();
    if (script) op.script = *script;
    writes_.push_back(op);
    const uint64_t serial = ++write_serial_;
    write_serials_.push_back(serial);
    run_until(
        [&] {
          for (size_t i = 0; i < write_serials_.size(); ++i) {
            if (write_serials_[i] == serial) return false;
          }
          return true;
        },
        2000, "a write response");
    const int resp = last_write_resp_[serial];
    last_write_resp_.erase(serial);
    return resp;
  }

  uint32_t read(uint32_t addr, int* resp = nullptr, bool check_value = true) {
    ReadOp op;
    op.addr = addr;
    op.ar_delay = gap();
    op.check = check_value;
    reads_.push_back(op);
    const uint64_t serial = ++read_serial_;
    read_serials_.push_back(serial);
    run_until(
        [&] {
          for (size_t i = 0; i < read_serials_.size(); ++i) {
            if (read_serials_[i] == serial) return false;
          }
          return true;
        },
        2000, "a read response");
    const auto result = last_read_[serial];
    last_read_.erase(serial);
    if (resp) *resp = result.second;
    return result.first;
  }

  // Write the staging registers that differ and push
  int push(const Desc& d, const Script& script, bool rewrite_all = false) {
    std::vector<int> order;
    for (uint32_t i = 0; i < kStagingWords; ++i) {
      const uint32_t value = d.word[i] & staging_bits(i);
      if (rewrite_all || value != staging_[i]) order.push_back(i);
    }
    std::shuffle(order.begin(), order.end(), rng_);
    for (int i : order) write(kStaging + 4 * i, d.word[i]);
    const uint64_t before = pushes_;
    write(kPush, word(), static_cast<uint8_t>(uniform(1, 15)), &script);
    check(pushes_ == before + 1, "push not decided");
    const int reason = last_reason_;
    read(kPush);
    return reason;
  }

  // Write only the staging registers, for a push issued later
  void stage(const Desc& d) {
    for (uint32_t i = 0; i < kStagingWords; ++i) {
      if ((d.word[i] & staging_bits(i)) != staging_[i]) write(kStaging + 4 * i, d.word[i]);
    }
  }

  int push_staged(const Script& script) {
    const uint64_t before = pushes_;
    write(kPush, 1, 0xF, &script);
    check(pushes_ == before + 1, "push not decided");
    const int reason = last_reason_;
    read(kPush);
    return reason;
  }

  // Expected reason of the most recent push
  int last_reason() const { return last_reason_; }
  int last_job() const { return last_job_; }

  Job& job(int id) { return jobs_[id]; }
  int job_count() const { return static_cast<int>(jobs_.size()); }

  // Jobs whose completion has been accounted for
  bool all_retired() const { return active_.empty() && queue_.empty(); }

  // Read and check every completion record that is certainly stored
  void drain_records() {
    for (;;) {
      run_until([&] { return stored_count(cycle_, false) == stored_count(cycle_, true); }, 100,
                "completion records to settle");
      const uint32_t level = read(kCmpLevel);
      if (level == 0 || stored_count(cycle_, false) == 0) break;
      read_record();
    }
  }

  // Read the head record and pop it
  void read_record() {
    read(kCmpHead);
    read(kCmpCycles);
    read(kCmpSat);
    read(kCmpGroups);
    read(kCmpErrors);
    write(kCmpPop, word(), static_cast<uint8_t>(uniform(1, 15)));
  }

  int records_unread() const {
    int count = 0;
    for (size_t i = open_record_; i < records_.size(); ++i) {
      count += (!records_[i].lost && !records_[i].popped) ? 1 : 0;
    }
    return count;
  }

  const std::vector<Record>& records() const { return records_; }

  // Window state driven by the ingest stand-in
  void open_window(int port, uint8_t tag) {
    win_open_next_[port] = true;
    win_tag_next_[port] = tag;
  }

  bool window_open(int port) const { return win_open_[port]; }

  // Tuning of the stand-ins
  double window_close_chance = 0.01;
  bool eoj_backpressure = true;
  int eoj_spacing = 0;
  bool stand_ins = true;
  bool sat_flood = false;
  int apply_min = 3;
  int apply_max = 20;
  bool hold_eoj = false;
  uint64_t eoj_release = 0;
  uint32_t force_out_mask = 0;
  uint64_t force_out_until = 0;

  // Transfers with no gaps, so that a test knows the cycle they act in
  bool no_gaps = false;

  uint64_t last_abort_action() const { return last_abort_action_; }
  uint64_t last_push_action() const { return last_push_action_; }
  uint64_t last_write_action() const { return last_write_action_; }

  uint64_t admissions() const { return admissions_; }

  // Build and apply hold a job's tokens
  bool build_holds(int ctx) const { return bld_busy_ & (1u << ctx); }

  Vhmd_control_tb* top() { return top_.get(); }

  std::mt19937_64& rng() { return rng_; }

  uint64_t seed() const { return seed_; }

  // Expected value of a register read at cycle t, with the bits that are
  // determined
  std::pair<uint32_t, uint32_t> expect_read(uint32_t addr, uint64_t t);

  int stored_count(uint64_t t, bool upper) const {
    int count = 0;
    for (size_t i = open_record_; i < records_.size(); ++i) {
      const Record& r = records_[i];
      if (r.lost || r.popped) continue;
      const uint64_t visible = upper ? r.sent + kRecordEarly : r.sent + kRecordLate;
      if (visible <= t) ++count;
    }
    return count;
  }

  // Model state that a directed test may inspect
  bool enable() const { return enable_; }
  size_t queue_level() const { return queue_.size(); }

 private:
  int gap() {
    if (no_gaps || chance(0.5)) return 0;
    return uniform(0, 4);
  }

  void clear_model();
  void drive_axi();
  void axi_handshakes();
  void axi_responses();
  void apply_write(WriteOp& op, uint64_t action);
  void stash_expectations();
  void check_state();
  void stand_in_ports();
  void stand_in_build();
  void stand_in_apply();
  void stand_in_output();
  void observe_admission();
  void apply_port_errors();
  int expected_head(int port, uint64_t t) const;
  bool visible(bool flag, uint64_t when, uint64_t t) const { return flag && when < t; }
  bool killed(const Job& j, uint64_t t) const { return j.ended && j.end_cycle < t; }
  int status_at(const Job& j, uint64_t t) const { return killed(j, t) ? j.status : kOk; }
  int job_of_ctx(int ctx) const { return ctx_job_[ctx]; }
  void add_record(Job& j);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhmd_control_tb> top_;
  std::mt19937_64 rng_;
  uint64_t seed_ = 1;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  uint64_t checks_ = 0;

  // Bus agent
  std::deque<WriteOp> writes_;
  std::deque<uint64_t> write_serials_;
  std::map<uint64_t, int> last_write_resp_;
  uint64_t write_serial_ = 0;
  std::deque<ReadOp> reads_;
  std::deque<uint64_t> read_serials_;
  std::map<uint64_t, std::pair<uint32_t, int>> last_read_;
  uint64_t read_serial_ = 0;

  // Register model
  bool enable_ = false;
  uint64_t enable_visible_ = 0;
  uint32_t irq_enable_ = 0;
  StickyBit irq_[4];
  StickyBit error_lost_;
  bool error_refused_ = false;
  int error_reason_ = 0;
  int push_reason_ = 0;
  bool push_seen_ = false;
  uint64_t pushes_ = 0;
  int last_reason_ = -1;
  int last_job_ = -1;
  uint64_t last_abort_action_ = 0;
  uint64_t last_push_action_ = 0;
  uint64_t last_write_action_ = 0;
  std::array<uint32_t, kStagingWords> staging_{};
  std::map<uint64_t, uint32_t> expected_win_close_;

  // Job model
  std::vector<Job> jobs_;
  std::vector<int> active_;
  size_t open_record_ = 0;
  std::deque<int> queue_;
  int ctx_job_[kContexts] = {-1, -1, -1, -1};
  std::vector<Record> records_;
  uint64_t admissions_ = 0;
  int admission_waiting_ = 0;

  // Stand-in state
  PortAgent port_[kPorts];
  std::vector<BuildGroup> build_;
  std::deque<int> apply_order_;
  ApplyState apply_;
  OutputAgent output_[2];
  bool win_open_[kPorts] = {false, false, false};
  uint8_t win_tag_[kPorts] = {0, 0, 0};
  bool win_open_next_[kPorts] = {false, false, false};
  uint8_t win_tag_next_[kPorts] = {0, 0, 0};
  uint32_t bld_busy_ = 0;
  uint32_t out_busy_ = 0;
  uint32_t bld_busy_prev_ = 0;
  uint32_t out_busy_prev_ = 0;
  uint64_t last_eoj_ = 0;
  struct PortEvent {
    int job;
    int port;
    int status;
  };
  std::vector<PortEvent> port_errors_;
};

void Bench::clear_inputs() {
  auto* t = top_.get();
  t->s_axil_awvalid = 0;
  t->s_axil_wvalid = 0;
  t->s_axil_arvalid = 0;
  t->s_axil_bready = 0;
  t->s_axil_rready = 0;
  t->s_axil_awprot = 0;
  t->s_axil_arprot = 0;
  t->win_open = 0;
  t->win_tag = 0;
  t->ce_job_done = 0;
  t->rx_job_done = 0;
  t->sym_job_done = 0;
  t->ce_err_valid = 0;
  t->rx_err_valid = 0;
  t->sym_err_valid = 0;
  t->ce_stray = 0;
  t->rx_stray = 0;
  t->sym_stray = 0;
  t->ce_stray_ctx_valid = 0;
  t->rx_stray_ctx_valid = 0;
  t->sym_stray_ctx_valid = 0;
  t->bld_busy_ctx = 0;
  t->out_busy_ctx = 0;
  t->eoj_formed = 0;
  t->eoj_sent = 0;
  t->sat_valid = 0;
  t->ns_group = 0;
  t->group_out = 0;
}

// Forget every job, as the block does in reset
void Bench::clear_model() {
  writes_.clear();
  write_serials_.clear();
  reads_.clear();
  read_serials_.clear();
  enable_ = false;
  irq_enable_ = 0;
  for (auto& bit : irq_) bit.reset();
  error_lost_.reset();
  error_refused_ = false;
  error_reason_ = 0;
  push_reason_ = 0;
  push_seen_ = false;
  staging_.fill(0);
  expected_win_close_.clear();
  for (int id : active_) {
    jobs_[id].freed = true;
    jobs_[id].freed_cycle = cycle_;
  }
  active_.clear();
  queue_.clear();
  for (int& c : ctx_job_) c = -1;
  for (auto& r : records_) {
    if (!r.popped) r.lost = true;
  }
  open_record_ = records_.size();
  for (auto& p : port_) p = PortAgent();
  build_.clear();
  apply_order_.clear();
  apply_ = ApplyState();
  output_[0] = OutputAgent();
  output_[1] = OutputAgent();
  for (int p = 0; p < kPorts; ++p) {
    win_open_[p] = false;
    win_open_next_[p] = false;
  }
  bld_busy_ = 0;
  out_busy_ = 0;
  bld_busy_prev_ = 0;
  out_busy_prev_ = 0;
  port_errors_.clear();
  admission_waiting_ = 0;
}

// Oldest admitted job that uses the port and has not finished on it
int Bench::expected_head(int port, uint64_t t) const {
  for (int id : active_) {
    const Job& j = jobs_[id];
    if (j.freed || !visible(true, j.admit_cycle, t) || !j.uses(port)) continue;
    if (visible(j.port_done[port], j.done_cycle[port], t)) continue;
    return j.id;
  }
  return -1;
}

void Bench::drive_axi() {
  auto* t = top_.get();
  t->s_axil_awvalid = 0;
  t->s_axil_wvalid = 0;
  t->s_axil_arvalid = 0;

  // Address and data of the first write not yet handed over
  for (auto& op : writes_) {
    if (op.aw_done && op.w_done) continue;
    if (!op.aw_done) {
      if (op.aw_delay > 0) {
        --op.aw_delay;
      } else {
        t->s_axil_awvalid = 1;
        t->s_axil_awaddr = op.addr;
        t->s_axil_awprot = uniform(0, 7);
      }
    }
    if (!op.w_done) {
      if (op.w_delay > 0) {
        --op.w_delay;
      } else {
        t->s_axil_wvalid = 1;
        t->s_axil_wdata = op.data;
        t->s_axil_wstrb = op.strb;
      }
    }
    break;
  }

  for (auto& op : reads_) {
    if (op.ar_done) continue;
    if (op.ar_delay > 0) {
      --op.ar_delay;
    } else {
      t->s_axil_arvalid = 1;
      t->s_axil_araddr = op.addr;
      t->s_axil_arprot = uniform(0, 7);
    }
    break;
  }

  t->s_axil_bready = chance(0.7);
  t->s_axil_rready = chance(0.7);
}

void Bench::axi_handshakes() {
  auto* t = top_.get();
  for (auto& op : writes_) {
    if (op.aw_done && op.w_done) continue;
    if (t->s_axil_awvalid && t->s_axil_awready) op.aw_done = true;
    if (t->s_axil_wvalid && t->s_axil_wready) op.w_done = true;
    break;
  }
  for (auto& op : reads_) {
    if (op.ar_done) continue;
    if (t->s_axil_arvalid && t->s_axil_arready) op.ar_done = true;
    break;
  }

  // Response handshakes retire the oldest transfer
  if (t->s_axil_bvalid && t->s_axil_bready && !writes_.empty()) {
    WriteOp& op = writes_.front();
    check(op.b_seen, "write response without a visible response cycle");
    last_write_resp_[write_serials_.front()] = op.resp;
    writes_.pop_front();
    write_serials_.pop_front();
  }
  if (t->s_axil_rvalid && t->s_axil_rready && !reads_.empty()) {
    ReadOp& op = reads_.front();
    last_read_[read_serials_.front()] = {op.data, op.resp};
    reads_.pop_front();
    read_serials_.pop_front();
  }
}

// First cycle of a response: the transfer acted in the cycle before
void Bench::axi_responses() {
  auto* t = top_.get();
  if (t->s_axil_bvalid && !writes_.empty()) {
    WriteOp& op = writes_.front();
    if (!op.b_seen) {
      check(op.aw_done && op.w_done, "write response before the write was handed over");
      op.b_seen = true;
      op.resp = t->s_axil_bresp;
      apply_write(op, cycle_ - 1);
    } else {
      check(t->s_axil_bresp == static_cast<uint32_t>(op.resp), "BRESP changed while held");
    }
  }
  if (t->s_axil_rvalid && !reads_.empty()) {
    ReadOp& op = reads_.front();
    if (!op.r_seen) {
      check(op.ar_done, "read data before the read address");
      op.r_seen = true;
      op.data = t->s_axil_rdata;
      op.resp = t->s_axil_rresp;
      const auto found = op.stash.find(cycle_ - 1);
      check(found != op.stash.end(), "read of 0x%03x answered with no sampling cycle", op.addr);
      const int expected_resp = listed_address(op.addr) ? 0 : 2;
      check(op.resp == expected_resp, "read 0x%03x answered %d, expected %d", op.addr, op.resp, expected_resp);
      if (found != op.stash.end()) {
        const uint32_t expected = found->second.first;
        const uint32_t care = found->second.second;
        if (op.check) {
          check((op.data & care) == (expected & care), "read 0x%03x gave 0x%08x, expected 0x%08x (mask 0x%08x)",
                op.addr, op.data, expected, care);
        }
      }
    } else {
      check(t->s_axil_rdata == op.data && t->s_axil_rresp == static_cast<uint32_t>(op.resp),
            "read data changed while held");
    }
  }
}

// Update the model with the effect of a write that acted in cycle `action`
void Bench::apply_write(WriteOp& op, uint64_t action) {
  const uint64_t visible_at = action + 1;
  const uint32_t addr = op.addr & 0xFFC;
  last_write_action_ = action;
  const bool any = op.strb != 0;
  const bool listed_addr = listed_address(op.addr);
  const int expected_resp = listed_addr ? 0 : 2;
  check(op.resp == expected_resp, "write 0x%03x answered %d, expected %d", op.addr, op.resp, expected_resp);
  if (!listed_addr) return;

  if (addr == kCtrl && (op.strb & 1)) {
    enable_ = op.data & 1;
    enable_visible_ = visible_at;
  } else if (addr == kIrqEnable && (op.strb & 1)) {
    irq_enable_ = op.data & 0xF;
  } else if (addr == kIrqStatus && (op.strb & 1)) {
    for (int b = 0; b < 4; ++b) {
      if ((op.data >> b) & 1) irq_[b].clear(visible_at);
    }
  } else if (addr == kError && (op.strb & 2)) {
    if ((op.data >> 8) & 1) {
      error_refused_ = false;
      error_reason_ = 0;
    }
    if ((op.data >> 9) & 1) error_lost_.clear(visible_at);
  } else if (addr >= kStaging && addr < kStaging + 4 * kStagingWords) {
    const int index = (addr - kStaging) / 4;
    staging_[index] = merge_bytes(staging_[index], op.data, op.strb) & staging_bits(index);
  } else if (addr == kWinClose && any) {
    // The close pulse leaves a cycle later, through a second stage
    expected_win_close_[visible_at + 1] = op.data & 7;
  } else if (addr == kCmpPop && any) {
    for (size_t i = open_record_; i < records_.size(); ++i) {
      Record& r = records_[i];
      if (r.lost || r.popped) continue;
      check(r.sent + kRecordLate <= action, "pop of a record that may not be stored yet");
      r.popped = true;
      break;
    }
    while (open_record_ < records_.size() && (records_[open_record_].lost || records_[open_record_].popped)) {
      ++open_record_;
    }
  } else if (addr == kAbort && any) {
    const auto found = op.stash.find(action);
    check(found != op.stash.end(), "abort acted in a cycle with no expectation");
    if (found == op.stash.end()) return;
    const int target = found->second;
    last_abort_action_ = action;
    if (target >= 0) {
      Job& j = jobs_[target];
      if (j.admit_cycle == kNever || j.admit_cycle > action) {
        j.dead = true;
        j.dead_cycle = action;
      } else if (j.admit_cycle == action) {
        // Admitted in the abort cycle: ends with ABORT and does no work
        j.ended = true;
        j.end_cycle = action;
        j.status = kAbortStatus;
      } else if (!(j.ended && j.end_cycle < action) && !(j.formed && j.formed_cycle <= action)) {
        j.ended = true;
        j.end_cycle = action;
        j.status = kAbortStatus;
      }
    }
  } else if (addr == kPush && any) {
    const auto found = op.stash.find(action);
    check(found != op.stash.end(), "push decided in a cycle with no expectation");
    if (found == op.stash.end()) return;
    const int reason = found->second;
    last_push_action_ = action;
    ++pushes_;
    last_reason_ = reason;
    push_reason_ = reason;
    push_seen_ = true;
    if (reason != kAccepted) {
      error_refused_ = true;
      error_reason_ = reason;
      irq_[kRefusedBit].set(visible_at, visible_at);
      last_job_ = -1;
    } else {
      Job j;
      j.id = static_cast<int>(jobs_.size());
      for (uint32_t i = 0; i < kStagingWords; ++i) j.desc.word[i] = staging_[i];
      j.packed = j.desc.packed();
      j.script = op.script;
      jobs_.push_back(j);
      queue_.push_back(j.id);
      last_job_ = j.id;
    }
  }
}

// Expectations for the transfers that may act in this cycle, taken from the
// state at the start of the cycle
void Bench::stash_expectations() {
  const uint64_t t = cycle_;
  for (auto& op : writes_) {
    if (!(op.aw_done && op.w_done) || op.b_seen) continue;
    const uint32_t addr = op.addr & 0xFFC;
    if (addr == kPush && op.strb) {
      Desc d;
      for (uint32_t i = 0; i < kStagingWords; ++i) d.word[i] = staging_[i];
      const uint8_t tag = d.tag();
      bool used = false;
      for (int id : queue_) used = used || jobs_[id].desc.tag() == tag;
      for (int c = 0; c < kContexts; ++c) {
        if (ctx_job_[c] >= 0 && jobs_[ctx_job_[c]].desc.tag() == tag) used = true;
      }
      bool windowed = false;
      for (int p = 0; p < kPorts; ++p) windowed = windowed || (win_open_[p] && win_tag_[p] == tag);
      op.stash[t] = reference_reason(d, queue_.size() >= kQueueDepth, used, windowed);
    } else if (addr == kAbort && op.strb) {
      const uint8_t tag = op.data & 0xFF;
      int target = -1;
      for (int id : queue_) {
        if (jobs_[id].desc.tag() == tag && !jobs_[id].dead) target = id;
      }
      for (int c = 0; c < kContexts; ++c) {
        const int id = ctx_job_[c];
        if (id >= 0 && jobs_[id].desc.tag() == tag) target = id;
      }
      op.stash[t] = target;
    }
    break;
  }
  for (auto& op : reads_) {
    if (!op.ar_done || op.r_seen) continue;
    op.stash[t] = expect_read(op.addr, t);
    break;
  }
}

std::pair<uint32_t, uint32_t> Bench::expect_read(uint32_t addr_in, uint64_t t) {
  const uint32_t addr = addr_in & 0xFFC;
  auto* top = top_.get();
  auto sticky = [&](const StickyBit& bit, int position, uint32_t& value, uint32_t& care) {
    const int v = bit.at(t);
    if (v < 0) {
      care &= ~(1u << position);
    } else if (v) {
      value |= 1u << position;
    }
  };
  const Record* head = nullptr;
  bool head_known = true;
  for (size_t i = open_record_; i < records_.size(); ++i) {
    const Record& r = records_[i];
    if (r.lost || r.popped) continue;
    if (r.sent + kRecordLate <= t) {
      head = &r;
    } else if (r.sent + kRecordEarly <= t) {
      head_known = false;
    }
    break;
  }
  uint32_t value = 0;
  uint32_t care = 0xFFFFFFFF;
  switch (addr) {
    case kId:
      value = kIdValue;
      break;
    case kConfig:
      // Uplink exact and downlink are built, Jacobi and K-best only where lifted
      value = NUM_ANT | (NUM_LAYERS << 8) | (8u << 16) | (1u << 24) | (1u << 25) |
              (JACOBI_BUILT << 26) | (KBEST_BUILT << 27);
      break;
    case kCtrl:
      value = enable_ ? 1 : 0;
      break;
    case kStatus: {
      uint32_t ctx_bits = 0;
      for (int c = 0; c < kContexts; ++c) ctx_bits |= (ctx_job_[c] >= 0 ? 1u : 0u) << c;
      const uint32_t level = static_cast<uint32_t>(queue_.size());
      value = ((level != 0 || ctx_bits != 0) ? 1u : 0u) | (level << 4) | ((top->bank_busy & 3u) << 8) |
              (ctx_bits << 12);
      break;
    }
    case kIrqStatus:
      for (int b = 0; b < 4; ++b) sticky(irq_[b], b, value, care);
      break;
    case kIrqEnable:
      value = irq_enable_;
      break;
    case kError:
      value = static_cast<uint32_t>(error_reason_) | ((error_refused_ ? 1u : 0u) << 8);
      sticky(error_lost_, 9, value, care);
      break;
    case kPush:
      value = static_cast<uint32_t>(push_reason_) | ((push_seen_ ? 1u : 0u) << 8);
      break;
    case kQueueLevel:
      value = static_cast<uint32_t>(queue_.size());
      break;
    case kWinStatus:
      for (int p = 0; p < kPorts; ++p) {
        if (win_open_[p]) value |= (uint32_t{win_tag_[p]} << (8 * p)) | (1u << (24 + p));
      }
      break;
    case kCmpLevel: {
      const int low = stored_count(t, false);
      const int high = stored_count(t, true);
      value = static_cast<uint32_t>(low);
      if (low != high) care = 0xFFFFFFF0;
      break;
    }
    case kCmpHead:
    case kCmpCycles:
    case kCmpSat:
    case kCmpGroups:
    case kCmpErrors:
      if (!head_known) {
        care = 0;
      } else if (head) {
        if (addr == kCmpHead) {
          value = head->tag | (static_cast<uint32_t>(head->status) << 8) | ((head->dir ? 1u : 0u) << 12) |
                  (1u << 31);
        } else if (addr == kCmpCycles) {
          value = head->cycles;
        } else if (addr == kCmpSat) {
          value = head->sat;
        } else if (addr == kCmpGroups) {
          value = std::min<uint32_t>(head->ns, 0xFFFF) | (std::min<uint32_t>(head->groups, 0xFFFF) << 16);
        } else {
          value = std::min<uint32_t>(head->errors, 0xFFFF) | (std::min<uint32_t>(head->stray, 0xFFFF) << 16);
        }
      }
      break;
    case kAbort:
    case kWinClose:
    case kCmpPop:
      value = 0;
      break;
    default:
      if (addr >= kStaging && addr < kStaging + 4 * kStagingWords) {
        value = staging_[(addr - kStaging) / 4];
      } else {
        // Unlisted addresses read zero
        return {0, 0xFFFFFFFF};
      }
  }
  return {value, care};
}

// Compare what the sequencer shows with the model
void Bench::check_state() {
  auto* top = top_.get();
  const uint64_t t = cycle_;

  // Contexts freed in the last cycle
  for (int c = 0; c < kContexts; ++c) {
    const int id = ctx_job_[c];
    if (id < 0) continue;
    Job& j = jobs_[id];
    if (!((top->ctx_valid >> c) & 1) && j.admit_cycle < t) {
      // Freed at t-1: the end-of-job beat and every port must have been
      // registered, and build and apply idle in that cycle
      bool ports = true;
      for (int p = 0; p < kPorts; ++p) {
        if (j.uses(p)) ports = ports && j.port_done[p] && j.done_cycle[p] + 2 <= t;
      }
      check(j.sent && j.sent_cycle + 2 <= t, "context %d freed before its end-of-job beat", c);
      check(ports, "context %d freed before every port finished", c);
      check(!((bld_busy_prev_ >> c) & 1), "context %d freed while the weight build held it", c);
      check(!((out_busy_prev_ >> c) & 1), "context %d freed while apply held it", c);
      j.freed = true;
      j.freed_cycle = t;
      ctx_job_[c] = -1;
      active_.erase(std::find(active_.begin(), active_.end(), id));
    }
  }

  // Contexts held by the model
  for (int c = 0; c < kContexts; ++c) {
    const int id = ctx_job_[c];
    const bool valid = (top->ctx_valid >> c) & 1;
    if (id < 0) {
      check(!valid, "context %d valid with no job", c);
      check(!((top->kill >> c) & 1), "kill %d high on a free context", c);
      continue;
    }
    const Job& j = jobs_[id];
    check(valid, "context %d of job %d not valid", c, id);
    check(((top->ctx_tag >> (8 * c)) & 0xFF) == j.desc.tag(), "context %d tag", c);
    check(((top->ctx_dir >> c) & 1) == (j.downlink() ? 1u : 0u), "context %d direction", c);
    const uint32_t status = (top->ctx_status >> (4 * c)) & 0xF;
    check(status == static_cast<uint32_t>(status_at(j, t)), "context %d status %u, expected %d", c, status,
          status_at(j, t));
    check(((top->kill >> c) & 1) == (killed(j, t) ? 1u : 0u), "kill %d is %u, expected %d", c,
          (top->kill >> c) & 1, killed(j, t) ? 1 : 0);

    // A context that could be freed must be freed soon
    bool ready = j.sent && !((bld_busy_prev_ >> c) & 1) && !((out_busy_prev_ >> c) & 1);
    uint64_t since = j.sent_cycle;
    for (int p = 0; p < kPorts; ++p) {
      if (j.uses(p)) {
        ready = ready && j.port_done[p];
        since = std::max(since, j.done_cycle[p]);
      }
    }
    check(!(ready && since + 8 < t && t > 0), "context %d not freed although idle", c);
  }

  // Live queue entries shown to ingest
  std::vector<std::pair<int, int>> expected;
  for (int id : queue_) {
    if (!jobs_[id].dead) expected.push_back({jobs_[id].desc.tag(), jobs_[id].downlink() ? 1 : 0});
  }
  std::vector<std::pair<int, int>> shown;
  for (int e = 0; e < kQueueDepth; ++e) {
    if ((top->queue_valid >> e) & 1) {
      shown.push_back({static_cast<int>((top->queue_tag >> (8 * e)) & 0xFF), static_cast<int>((top->queue_dir >> e) & 1)});
    }
  }
  std::sort(expected.begin(), expected.end());
  std::sort(shown.begin(), shown.end());
  check(expected == shown, "live queue tags differ (%zu shown, %zu expected)", shown.size(), expected.size());

  // Port heads follow queue order and show the job's bank
  const uint32_t head_valid[kPorts] = {top->ce_job_valid, top->rx_job_valid, top->sym_job_valid};
  const uint32_t head_ctx[kPorts] = {top->ce_job_ctx, top->rx_job_ctx, top->sym_job_ctx};
  const uint32_t head_bank[kPorts] = {top->ce_job_bank, top->rx_job_bank, top->sym_job_bank};
  for (int p = 0; p < kPorts; ++p) {
    const int id = expected_head(p, t);
    check((head_valid[p] != 0) == (id >= 0), "%s head valid %u, expected job %d", kPortName[p], head_valid[p], id);
    if (id < 0 || !head_valid[p]) continue;
    const Job& j = jobs_[id];
    check(static_cast<int>(head_ctx[p]) == j.ctx, "%s head context %u, expected %d", kPortName[p], head_ctx[p], j.ctx);
    if (j.dead) continue;
    const auto& bank = head_bank[p] ? top->bank1_desc : top->bank0_desc;
    bool same = true;
    for (int w = 0; w < 14; ++w) same = same && bank[w] == j.packed[w];
    check(same, "%s head bank %u does not hold the descriptor of job %d", kPortName[p], head_bank[p], id);
  }

  // Output heads in queue order per direction
  const uint32_t out_valid[2] = {top->llr_head_valid, top->tx_head_valid};
  const uint32_t out_ctx[2] = {top->llr_head_ctx, top->tx_head_ctx};
  for (int d = 0; d < 2; ++d) {
    int id = -1;
    for (int active_id : active_) {
      const Job& j = jobs_[active_id];
      if (j.freed || !visible(true, j.admit_cycle, t) || j.downlink() != (d == 1)) continue;
      if (visible(j.sent, j.sent_cycle, t)) continue;
      id = j.id;
      break;
    }
    check((out_valid[d] != 0) == (id >= 0), "%s head valid %u, expected job %d", d ? "TX" : "LLR", out_valid[d], id);
    if (id >= 0 && out_valid[d]) {
      check(static_cast<int>(out_ctx[d]) == jobs_[id].ctx, "%s head context", d ? "TX" : "LLR");
    }
  }

  // Banks in use cover every job that still needs one, and no more than
  // those and the ones just released
  int needed = 0;
  int allowed = 0;
  for (int c = 0; c < kContexts; ++c) {
    const int id = ctx_job_[c];
    if (id < 0) continue;
    Job& j = jobs_[id];
    if (j.dead || j.admit_cycle >= t) continue;
    bool ports = true;
    for (int p = 0; p < kPorts; ++p) {
      if (j.uses(p)) ports = ports && visible(j.port_done[p], j.done_cycle[p], t);
    }
    const bool idle = ports && !((bld_busy_prev_ >> c) & 1);
    if (!idle) j.release_ready = kNever;
    if (idle && j.release_ready == kNever) j.release_ready = t;
    if (!ports || ((bld_busy_prev_ >> c) & 1)) ++needed;
    if (j.release_ready == kNever || j.release_ready + 3 > t) ++allowed;
  }
  const int busy = __builtin_popcount(top->bank_busy & 3u);
  check(busy >= needed, "%d banks in use, %d jobs need one", busy, needed);
  check(busy <= allowed, "%d banks in use, at most %d may be held", busy, allowed);

  // Window close pulses
  const auto found = expected_win_close_.find(t);
  const uint32_t expected_close = found == expected_win_close_.end() ? 0 : found->second;
  check(top->win_close == expected_close, "WIN_CLOSE pulse 0x%x, expected 0x%x", top->win_close, expected_close);
  if (found != expected_win_close_.end()) expected_win_close_.erase(found);

  // Interrupt level
  int level = 0;
  bool open = false;
  for (int b = 0; b < 4; ++b) {
    if (!((irq_enable_ >> b) & 1)) continue;
    const int v = irq_[b].at(t);
    if (v == 1) level = 1;
    if (v < 0) open = true;
  }
  if (level == 1 || !open) check(top->irq == static_cast<uint32_t>(level), "irq %u, expected %d", top->irq, level);
}

// Ingest stand-in: works through each port's head and reports done, errors
// and stray beats
void Bench::stand_in_ports() {
  auto* top = top_.get();
  const uint64_t t = cycle_;
  uint8_t done[kPorts] = {0, 0, 0};
  uint8_t err[kPorts] = {0, 0, 0};
  uint8_t err_ctx[kPorts] = {0, 0, 0};
  uint8_t err_status[kPorts] = {0, 0, 0};
  uint8_t stray[kPorts] = {0, 0, 0};
  uint8_t stray_ctx[kPorts] = {0, 0, 0};
  uint8_t stray_valid[kPorts] = {0, 0, 0};
  const uint32_t head_valid[kPorts] = {top->ce_job_valid, top->rx_job_valid, top->sym_job_valid};
  const uint32_t head_ctx[kPorts] = {top->ce_job_ctx, top->rx_job_ctx, top->sym_job_ctx};
  int first_error_job = -1;

  // RX and SYM first, so that a second error on CE in the same cycle can
  // follow them
  const int order[kPorts] = {kRx, kSym, kCe};
  for (int p : order) {
    PortAgent& a = port_[p];
    if (!head_valid[p] || ctx_job_[head_ctx[p]] < 0) {
      a = PortAgent();
      if (chance(0.02)) {
        stray[p] = 1;
        stray_ctx[p] = uniform(0, 3);
      }
      continue;
    }
    Job& j = jobs_[ctx_job_[head_ctx[p]]];
    if (a.job != j.id) {
      a = PortAgent();
      a.job = j.id;
      a.wait = j.script.slow_ports ? uniform(300, 400) : uniform(0, 6);
      a.strays_left = j.script.strays[p];
    }
    if (j.port_done[p]) continue;
    if ((top->kill >> j.ctx) & 1) {
      if (a.kill_wait < 0) a.kill_wait = uniform(0, 3);
      if (a.kill_wait-- == 0) {
        done[p] = 1;
        j.port_done[p] = true;
        j.done_cycle[p] = t;
        open_window(p, j.desc.tag());
      }
      continue;
    }
    if (j.script.stray_storm > 0 && !a.started) {
      stray[p] = 1;
      stray_ctx[p] = j.ctx;
      stray_valid[p] = 1;
      ++j.strays;
      if (p == kCe && --j.script.stray_storm == 0) a.strays_left = 0;
      continue;
    }
    if (!a.started && a.strays_left > 0 && chance(0.5)) {
      stray[p] = 1;
      stray_ctx[p] = j.ctx;
      stray_valid[p] = 1;
      ++j.strays;
      --a.strays_left;
      continue;
    }
    const bool scripted = j.script.error_port == p && !j.error_fired &&
                          (j.script.error_cycle ? t == j.script.error_cycle : a.group == j.script.error_group);
    const bool second = j.script.second_error && p == kCe && first_error_job == j.id;
    if (scripted || second) {
      if (scripted) {
        j.error_fired = true;
        j.error_fire_cycle = t;
      }
      err[p] = 1;
      err_ctx[p] = j.ctx;
      err_status[p] = scripted ? j.script.error_status : kIndexStatus;
      done[p] = 1;
      j.port_done[p] = true;
      j.done_cycle[p] = t;
      ++j.errors;
      port_errors_.push_back({j.id, p, err_status[p]});
      open_window(p, j.desc.tag());
      if (scripted) first_error_job = j.id;
      continue;
    }
    if (a.wait > 0) {
      --a.wait;
      continue;
    }
    a.started = true;
    ++a.group;
    j.port_groups[p] = a.group;
    if (p == kCe) {
      const int time = j.script.build_time > 0 ? j.script.build_time : uniform(4, 30);
      build_.push_back({j.id, a.group - 1, time, false});
    }
    a.wait = j.script.slow_ports ? uniform(300, 400) : uniform(1, 12);
    if (a.group == j.groups()) {
      done[p] = 1;
      j.port_done[p] = true;
      j.done_cycle[p] = t;
    }
  }

  top->ce_job_done = done[kCe];
  top->rx_job_done = done[kRx];
  top->sym_job_done = done[kSym];
  top->ce_err_valid = err[kCe];
  top->ce_err_ctx = err_ctx[kCe];
  top->ce_err_status = err_status[kCe];
  top->rx_err_valid = err[kRx];
  top->rx_err_ctx = err_ctx[kRx];
  top->rx_err_status = err_status[kRx];
  top->sym_err_valid = err[kSym];
  top->sym_err_ctx = err_ctx[kSym];
  top->sym_err_status = err_status[kSym];
  top->ce_stray = stray[kCe];
  top->ce_stray_ctx = stray_ctx[kCe];
  top->ce_stray_ctx_valid = stray_valid[kCe];
  top->rx_stray = stray[kRx];
  top->rx_stray_ctx = stray_ctx[kRx];
  top->rx_stray_ctx_valid = stray_valid[kRx];
  top->sym_stray = stray[kSym];
  top->sym_stray_ctx = stray_ctx[kSym];
  top->sym_stray_ctx_valid = stray_valid[kSym];

  // Window close by a write, or by a beat with a live tag
  for (int p = 0; p < kPorts; ++p) {
    if ((top->win_close >> p) & 1) win_open_next_[p] = false;
    if (win_open_[p] && chance(window_close_chance)) win_open_next_[p] = false;
  }
}

// Weight build stand-in, one group at a time in CE order. A killed job's
// groups are dropped after their own drain time.
void Bench::stand_in_build() {
  auto* top = top_.get();
  const uint64_t t = cycle_;
  bld_busy_ = 0;
  for (const auto& g : build_) bld_busy_ |= 1u << jobs_[g.job].ctx;
  top->bld_busy_ctx = bld_busy_;

  bool front = true;
  for (auto it = build_.begin(); it != build_.end();) {
    Job& j = jobs_[it->job];
    if (killed(j, t) && !it->dropping) {
      it->dropping = true;
      it->remaining = j.script.build_drain > 0 ? j.script.build_drain : uniform(0, 12);
    }
    if (it->dropping) {
      if (--it->remaining <= 0) {
        it = build_.erase(it);
        continue;
      }
    } else if (front) {
      front = false;
      if (--it->remaining <= 0) {
        ++j.built;
        it = build_.erase(it);
        continue;
      }
    }
    ++it;
  }
}

// Apply and demap stand-in: groups in queue order once built and sampled
void Bench::stand_in_apply() {
  auto* top = top_.get();
  const uint64_t t = cycle_;
  top->sat_valid = 0;
  top->ns_group = 0;
  top->group_out = 0;

  while (!apply_order_.empty() && apply_.job < 0) {
    Job& j = jobs_[apply_order_.front()];
    if (killed(j, t) || j.out_groups == j.groups()) {
      apply_order_.pop_front();
      continue;
    }
    const int g = j.out_groups;
    const int samples = j.port_groups[j.downlink() ? kSym : kRx];
    if (j.built > g && samples > g) {
      apply_.job = j.id;
      apply_.group = g;
      apply_.remaining = uniform(apply_min, apply_max);
      apply_.killed = false;
    }
    break;
  }

  out_busy_ = 0;
  if (apply_.job >= 0) {
    Job& j = jobs_[apply_.job];
    out_busy_ = 1u << j.ctx;
    if (killed(j, t) && !apply_.killed) {
      apply_.killed = true;
      apply_.remaining = std::min(apply_.remaining, uniform(0, 6));
    }
    if (sat_flood || chance(0.3)) {
      const int count = sat_flood ? 255 : uniform(1, 255);
      top->sat_valid = 1;
      top->sat_ctx = j.ctx;
      top->sat_count = count;
      j.sat += count;
    }
    if (!sat_flood && --apply_.remaining <= 0) {
      // A killed group stops at an element boundary and is not counted
      if (!apply_.killed) {
        top->group_out = 1;
        top->group_out_ctx = j.ctx;
        ++j.out_groups;
        if (chance(0.25)) {
          top->ns_group = 1;
          top->ns_ctx = j.ctx;
          ++j.ns;
        }
      }
      apply_ = ApplyState();
    }
  }
  const uint32_t forced = cycle_ < force_out_until ? force_out_mask : 0;
  top->out_busy_ctx = out_busy_ | forced;
}

// Egress stand-in: forms and sends one end-of-job beat per job in order
void Bench::stand_in_output() {
  auto* top = top_.get();
  const uint64_t t = cycle_;
  top->eoj_formed = 0;
  top->eoj_sent = 0;
  bool formed_used = false;
  bool sent_used = false;
  const uint32_t head_valid[2] = {top->llr_head_valid, top->tx_head_valid};
  const uint32_t head_ctx[2] = {top->llr_head_ctx, top->tx_head_ctx};
  const int first = uniform(0, 1);
  for (int k = 0; k < 2; ++k) {
    const int d = (first + k) & 1;
    OutputAgent& a = output_[d];
    if (!head_valid[d] || ctx_job_[head_ctx[d]] < 0) {
      a = OutputAgent();
      continue;
    }
    Job& j = jobs_[ctx_job_[head_ctx[d]]];
    if (a.job != j.id) {
      a = OutputAgent();
      a.job = j.id;
    }
    if (j.sent) continue;
    const bool in_apply = apply_.job == j.id;
    const bool kill_now = (top->kill >> j.ctx) & 1;
    if (!j.formed && !formed_used) {
      const bool complete = !kill_now && j.out_groups == j.groups() && !in_apply;
      const bool ended = kill_now && !((top->out_busy_ctx >> j.ctx) & 1) && !in_apply;
      if (complete || ended) {
        formed_used = true;
        top->eoj_formed = 1;
        top->eoj_formed_ctx = j.ctx;
        j.formed = true;
        j.formed_cycle = t;
        j.formed_status = (top->ctx_status >> (4 * j.ctx)) & 0xF;
        check(j.formed_status == status_at(j, t), "job %d formed with status %d, expected %d", j.id,
              j.formed_status, status_at(j, t));
        a.send_wait = chance(0.3) ? 0 : uniform(1, 5);
      }
    }
    if (j.formed && !sent_used) {
      if (a.send_wait > 0) {
        --a.send_wait;
        continue;
      }
      if (hold_eoj || t < eoj_release) continue;
      if (eoj_backpressure && records_unread() >= 6) continue;
      if (eoj_spacing > 0 && t < last_eoj_ + eoj_spacing) continue;
      sent_used = true;
      top->eoj_sent = 1;
      top->eoj_ctx = j.ctx;
      j.sent = true;
      j.sent_cycle = t;
      last_eoj_ = t;
      add_record(j);
    }
  }
}

void Bench::add_record(Job& j) {
  const uint64_t t = j.sent_cycle;
  Record r;
  r.job = j.id;
  r.tag = j.desc.tag();
  r.status = j.formed_status;
  r.dir = j.downlink();
  r.cycles = static_cast<uint32_t>(t - j.admit_cycle);
  r.sat = static_cast<uint32_t>(std::min<uint64_t>(j.sat, 0xFFFFFFFFull));
  r.ns = std::min<uint32_t>(j.ns, 0xFFFF);
  r.groups = std::min<uint32_t>(j.out_groups, 0xFFFF);
  r.errors = std::min<uint32_t>(j.errors, 0xFFFF);
  r.stray = std::min<uint32_t>(j.strays, 0xFFFF);
  r.sent = t;

  // Decide whether the record fits, which the tests keep unambiguous
  const int high = stored_count(t + kRecordLate, true);
  const int low = stored_count(t, false);
  if (low >= kCmpDepth) {
    r.lost = true;
  } else {
    check(high < kCmpDepth || low == high, "completion FIFO occupancy is ambiguous at an end-of-job beat");
    r.lost = high >= kCmpDepth;
  }
  if (r.lost) {
    irq_[kLostBit].set(t + kRecordEarly, t + kRecordLate);
    error_lost_.set(t + kRecordEarly, t + kRecordLate);
  } else {
    irq_[kDoneBit].set(t + kRecordEarly, t + kRecordLate);
  }
  if (r.status != kOk) irq_[kJobErrorBit].set(t + kRecordEarly, t + kRecordLate);
  records_.push_back(r);
}

// Admission seen in this cycle
void Bench::observe_admission() {
  auto* top = top_.get();
  const uint64_t t = cycle_;
  bool possible = enable_ && enable_visible_ <= t && !queue_.empty();
  if (possible) {
    const Job& head = jobs_[queue_.front()];
    const bool ctx_free = (top->ctx_valid & 0xF) != 0xF;
    const bool bank_free = (top->bank_busy & 3) != 3;
    possible = ctx_free && (head.dead || bank_free);
  }
  if (!top->admit_valid) {
    admission_waiting_ = possible ? admission_waiting_ + 1 : 0;
    check(admission_waiting_ <= 3, "queue head not admitted although it could be");
    return;
  }
  admission_waiting_ = 0;
  check(enable_ && enable_visible_ <= t, "admission while CTRL.ENABLE is clear");
  check(!queue_.empty(), "admission with an empty queue");
  if (queue_.empty()) return;
  const int ctx = top->admit_ctx;
  check(!((top->ctx_valid >> ctx) & 1), "admission into busy context %d", ctx);
  check(ctx_job_[ctx] < 0, "admission into context %d the model holds", ctx);
  Job& j = jobs_[queue_.front()];
  queue_.pop_front();
  check(j.dead || (top->bank_busy & 3) != 3, "live job admitted with no free bank");
  j.ctx = ctx;
  j.admit_cycle = t;
  ctx_job_[ctx] = j.id;
  active_.push_back(j.id);
  ++admissions_;
  if (j.dead) {
    j.ended = true;
    j.end_cycle = t;
    j.status = kAbortStatus;
  }
  apply_order_.push_back(j.id);
}

// Port errors of this cycle: the first event wins, and a lower port wins
// within a cycle
void Bench::apply_port_errors() {
  const uint64_t t = cycle_;
  std::sort(port_errors_.begin(), port_errors_.end(),
            [](const PortEvent& a, const PortEvent& b) { return a.port < b.port; });
  for (const auto& e : port_errors_) {
    Job& j = jobs_[e.job];
    if (j.ended || (j.formed && j.formed_cycle <= t)) continue;
    j.ended = true;
    j.end_cycle = t;
    j.status = e.status;
    j.end_port = e.port;
  }
  port_errors_.clear();
}

void Bench::tick() {
  auto* top = top_.get();
  top->clk = 0;
  drive_axi();
  top->eval();

  axi_responses();
  if (stand_ins) check_state();

  uint32_t open_bits = 0;
  uint32_t tag_bits = 0;
  for (int p = 0; p < kPorts; ++p) {
    open_bits |= (win_open_[p] ? 1u : 0u) << p;
    tag_bits |= uint32_t{win_tag_[p]} << (8 * p);
  }
  top->win_open = open_bits;
  top->win_tag = tag_bits;

  if (stand_ins) {
    stand_in_ports();
    stand_in_build();
    stand_in_apply();
    stand_in_output();
  }
  stash_expectations();
  top->eval();

  axi_handshakes();
  observe_admission();
  apply_port_errors();

  bld_busy_prev_ = top->bld_busy_ctx;
  out_busy_prev_ = top->out_busy_ctx;
  top->clk = 1;
  top->eval();
  ++cycle_;
  context_->timeInc(1);

  // Windows move to their next state, and a test may open one between cycles
  for (int p = 0; p < kPorts; ++p) {
    win_open_[p] = win_open_next_[p];
    win_tag_[p] = win_tag_next_[p];
  }
}

// Descriptors

Desc base_desc(Bench& b, uint8_t tag, bool downlink = false) {
  Desc d;
  const int max_layers = NUM_LAYERS;
  uint64_t mask = 0;
  const int antennas = b.uniform(8, NUM_ANT);
  std::vector<int> lanes(NUM_ANT);
  for (int i = 0; i < NUM_ANT; ++i) lanes[i] = i;
  std::shuffle(lanes.begin(), lanes.end(), b.rng());
  for (int i = 0; i < antennas; ++i) mask |= uint64_t{1} << lanes[i];
  const int layers = b.uniform(1, std::min(max_layers, antennas));
  d.word[0] = tag | ((downlink ? 1u : 0u) << 8) | (static_cast<uint32_t>(b.uniform(0, 3)) << 10) |
              (static_cast<uint32_t>(b.uniform(0, 2)) << 12) | (static_cast<uint32_t>(b.uniform(0, 1)) << 14) |
              (static_cast<uint32_t>(layers) << 16);
  d.word[1] = b.uniform(1, 3);
  d.word[2] = static_cast<uint32_t>(mask);
  d.word[3] = static_cast<uint32_t>(mask >> 32);
  d.word[4] = b.word();
  d.word[5] = b.word();
  d.word[6] = b.uniform(0, 0xFFFF);
  d.word[7] = b.uniform(1, 0xFFFF);
  const uint32_t low = b.uniform(1, 200);
  for (int i = 0; i < 8; ++i) {
    const uint32_t p0 = b.uniform(low, low * 251 > 0xFFFF ? 0xFFFF : low * 251);
    const uint32_t p1 = b.uniform(low, low * 251 > 0xFFFF ? 0xFFFF : low * 251);
    d.word[8 + i] = p0 | (p1 << 16);
  }
  return d;
}

void set_layers(Desc& d, int layers) {
  d.word[0] = (d.word[0] & ~(31u << 16)) | (static_cast<uint32_t>(layers) << 16);
}

// Break one rule, chosen at random
Desc broken_desc(Bench& b, uint8_t tag) {
  const bool downlink = b.chance(0.5);
  Desc d = base_desc(b, tag, downlink);
  switch (b.uniform(0, 15)) {
    case 0:
      d.word[0] |= 3u << 12;
      break;
    case 1:
      d.word[1] = 0;
      break;
    case 2:
      d.word[0] &= ~(31u << 16);
      break;
    case 3:
      d.word[0] = (d.word[0] & ~(31u << 16)) | (static_cast<uint32_t>(b.uniform(NUM_LAYERS + 1 > 31 ? 31 : NUM_LAYERS + 1, 31)) << 16);
      break;
    case 4:
      if (NUM_ANT < 64) {
        const int lane = b.uniform(NUM_ANT, 63);
        if (lane < 32) {
          d.word[2] |= 1u << lane;
        } else {
          d.word[3] |= 1u << (lane - 32);
        }
      }
      break;
    case 5:
      d.word[7] = 0;
      break;
    case 6:
      d.word[0] |= 1u << 9;
      if (b.chance(0.5)) d.word[6] = b.chance(0.5) ? 0 : b.uniform(32769, 0xFFFF);
      if (b.chance(0.3)) d.word[6] = 32768;
      break;
    case 7: {
      const int antennas = b.uniform(0, 7);
      uint64_t mask = 0;
      for (int i = 0; i < antennas; ++i) mask |= uint64_t{1} << b.uniform(0, NUM_ANT - 1);
      d.word[2] = static_cast<uint32_t>(mask);
      d.word[3] = static_cast<uint32_t>(mask >> 32);
      break;
    }
    case 8: {
      const int antennas = b.uniform(8, std::min(NUM_ANT, 15));
      uint64_t mask = 0;
      for (int i = 0; i < antennas; ++i) mask |= uint64_t{1} << i;
      d.word[2] = static_cast<uint32_t>(mask);
      d.word[3] = static_cast<uint32_t>(mask >> 32);
      d.word[0] = (d.word[0] & ~(31u << 16)) | (static_cast<uint32_t>(std::min(NUM_LAYERS, antennas + b.uniform(1, 8))) << 16);
      break;
    }
    case 9: {
      d.word[0] |= 1u << 8;
      const int layer = b.uniform(0, std::max(0, d.layers() - 1));
      d.word[8 + layer / 2] &= ~(0xFFFFu << (16 * (layer & 1)));
      break;
    }
    case 10: {
      d.word[0] |= 1u << 8;
      if (d.layers() < 2) d.word[0] = (d.word[0] & ~(31u << 16)) | (2u << 16);
      const uint32_t low = b.uniform(1, 100);
      const uint32_t high = b.chance(0.5) ? low * 251 + b.uniform(1, 50) : low * 251;
      d.word[8] = low | (high << 16);
      break;
    }
    case 12:
      d.word[0] |= (1u << 15) | (1u << 9);
      break;
    case 13:
      d.word[0] |= (1u << 15) | (1u << 8);
      break;
    case 14:
      d.word[0] = (d.word[0] & ~(1u << 8)) | (1u << 15);
      set_layers(d, b.uniform(9, 31));
      break;
    case 15:
      d.word[0] = (d.word[0] & ~(1u << 8)) | (1u << 15) | (1u << 14);
      break;
    default:
      d.word[0] |= b.uniform(1, 3) << 8;
      break;
  }
  return d;
}

Script quiet_script() { return Script(); }

Script random_script(Bench& b, const Desc& d) {
  Script s;
  for (int p = 0; p < kPorts; ++p) s.strays[p] = b.chance(0.3) ? b.uniform(1, 4) : 0;
  if (b.chance(0.2)) {
    s.error_port = b.chance(0.5) ? kCe : (d.downlink() ? kSym : kRx);
    s.error_group = b.uniform(0, std::max(0, d.groups() - 1));
    s.error_status = b.uniform(kTagStatus, kLongStatus);
    s.second_error = s.error_port != kCe && b.chance(0.3);
  }
  if (b.chance(0.15)) s.build_drain = b.uniform(30, 250);
  return s;
}

// Directed tests

void test_reset_and_first_access(Bench& b) {
  std::printf("[control] reset: readies low in reset, access in the first cycle after\n");
  auto* top = b.top();
  b.clear_inputs();
  top->rst_n = 0;
  top->s_axil_awvalid = 1;
  top->s_axil_awaddr = kDControl;
  top->s_axil_wvalid = 1;
  top->s_axil_wdata = 0x12345;
  top->s_axil_wstrb = 0xF;
  top->s_axil_arvalid = 1;
  top->s_axil_araddr = kId;
  top->s_axil_bready = 1;
  top->s_axil_rready = 1;
  for (int i = 0; i < 6; ++i) {
    top->clk = 0;
    top->eval();
    b.check(!top->s_axil_awready && !top->s_axil_wready && !top->s_axil_arready,
            "a ready is high in reset");
    b.check(!top->s_axil_bvalid && !top->s_axil_rvalid && !top->irq, "a valid or irq is high in reset");
    // Internal registers are cleared by the first clock edge of reset
    if (i > 0) {
      b.check(!top->ce_job_valid && !top->rx_job_valid && !top->sym_job_valid && !top->llr_head_valid &&
                  !top->tx_head_valid && !top->ctx_valid && !top->kill && !top->queue_valid && !top->win_close,
              "a head, context or window pulse is valid in reset");
    }
    b.raw_cycle();
  }
  top->rst_n = 1;
  top->clk = 0;
  top->eval();
  b.check(top->s_axil_awready && top->s_axil_wready && top->s_axil_arready,
          "AWREADY, WREADY and ARREADY not high in the first cycle after reset");
  b.raw_cycle();
  top->s_axil_awvalid = 0;
  top->s_axil_wvalid = 0;
  top->s_axil_arvalid = 0;
  bool b_seen = false;
  bool r_seen = false;
  for (int i = 0; i < 10 && !(b_seen && r_seen); ++i) {
    top->clk = 0;
    top->eval();
    if (top->s_axil_bvalid) {
      b_seen = true;
      b.check(top->s_axil_bresp == 0, "first write answered %u", top->s_axil_bresp);
    }
    if (top->s_axil_rvalid) {
      r_seen = true;
      b.check(top->s_axil_rdata == kIdValue && top->s_axil_rresp == 0, "first read gave 0x%08x",
              top->s_axil_rdata);
    }
    b.raw_cycle();
  }
  b.check(b_seen && r_seen, "no response to the accesses of the first cycle");
  top->s_axil_bready = 0;
  top->s_axil_rready = 0;
  b.reset(3);
  // After this reset the write above is gone
  b.read(kDControl);
}

void test_register_map(Bench& b) {
  std::printf("[control] register map: reset values, access types, strobes, SLVERR\n");
  b.reset(4);
  const uint32_t listed[] = {kId,       kConfig,    kCtrl,      kStatus,    kIrqStatus, kIrqEnable, kError,
                             kPush,     kQueueLevel, kAbort,    kWinStatus, kWinClose,  kCmpLevel,  kCmpHead,
                             kCmpCycles, kCmpSat,   kCmpGroups, kCmpErrors, kCmpPop};
  auto is_listed = [&](uint32_t addr) {
    const uint32_t word_addr = addr & 0xFFC;
    for (uint32_t a : listed) {
      if (a == word_addr) return true;
    }
    return word_addr >= kStaging && word_addr < kStaging + 4 * kStagingWords;
  };

  // Every word address answers as listed
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    int resp = -1;
    const uint32_t value = b.read(addr, &resp);
    if (is_listed(addr)) {
      b.check(resp == 0, "read of listed 0x%03x answered %d", addr, resp);
    } else {
      b.check(resp == 2 && value == 0, "read of unlisted 0x%03x gave 0x%08x resp %d", addr, value, resp);
    }
  }

  // Writes to unlisted addresses change nothing
  for (int i = 0; i < 40; ++i) {
    uint32_t addr;
    do {
      addr = static_cast<uint32_t>(b.uniform(0, 0x3FF)) * 4;
    } while (is_listed(addr));
    b.check(b.write(addr, b.word(), static_cast<uint8_t>(b.uniform(0, 15))) == 2, "write to 0x%03x not SLVERR",
            addr);
  }

  // Read-only registers ignore writes
  const uint32_t read_only[] = {kId, kConfig, kStatus, kQueueLevel, kWinStatus, kCmpLevel, kCmpHead,
                                kCmpCycles, kCmpSat, kCmpGroups, kCmpErrors};
  for (uint32_t addr : read_only) {
    b.check(b.write(addr, b.word()) == 0, "write to read-only 0x%03x not OKAY", addr);
    b.read(addr);
  }

  // Read-write registers with random strobes
  for (int i = 0; i < 300; ++i) {
    const int choice = b.uniform(0, kStagingWords + 1);
    uint32_t addr;
    if (choice == static_cast<int>(kStagingWords)) {
      addr = kIrqEnable;
    } else if (choice == static_cast<int>(kStagingWords) + 1) {
      addr = kCtrl;
    } else {
      addr = kStaging + 4 * choice;
    }
    if (addr == kCtrl) {
      b.write(addr, b.word() & ~1u, static_cast<uint8_t>(b.uniform(0, 15)));
    } else {
      b.write(addr, b.word(), static_cast<uint8_t>(b.uniform(0, 15)));
    }
    b.read(addr);
    if (b.chance(0.2)) b.read(kStaging + 4 * b.uniform(0, kStagingWords - 1));
  }

  // PUSH with no strobe does nothing, and the other write-only registers read zero
  b.write(kPush, 0, 0);
  b.read(kPush);
  b.read(kQueueLevel);
  b.read(kAbort);
  b.read(kWinClose);
  b.read(kCmpPop);
  b.write(kAbort, 0x55, 0);
  b.write(kCmpPop, 1, 0);
  b.write(kWinClose, 7, 0);
  b.run(4);
  b.write(kWinClose, 5, 2);
  b.run(4);
  b.read(kError);
  b.read(kIrqStatus);
}

// A descriptor that passes every rule
Desc good_desc(Bench& b, uint8_t tag, bool downlink = false) {
  Desc d = base_desc(b, tag, downlink);
  d.word[0] &= ~(1u << 9);
  return d;
}

void set_power(Desc& d, int layer, uint32_t power) {
  const int shift = 16 * (layer & 1);
  d.word[8 + layer / 2] = (d.word[8 + layer / 2] & ~(0xFFFFu << shift)) | (power << shift);
}

// An uplink K-best job of 1 to 8 layers with LLR output
Desc kbest_desc(Bench& b, uint8_t tag) {
  Desc d = good_desc(b, tag);
  d.word[0] = (d.word[0] & ~(1u << 14)) | (1u << 15);
  if (d.layers() > 8) set_layers(d, b.uniform(1, 8));
  return d;
}

// Set the first n antennas of the mask
void set_antennas(Desc& d, int antennas) {
  const uint64_t mask = antennas >= 64 ? ~uint64_t{0} : (uint64_t{1} << antennas) - 1;
  d.word[2] = static_cast<uint32_t>(mask);
  d.word[3] = static_cast<uint32_t>(mask >> 32);
}

void expect_reason(Bench& b, const Desc& d, int reason, const char* what) {
  const int got = b.push(d, quiet_script());
  b.check(got == reason, "%s: the rule model gives reason %d, expected %d", what, got, reason);
  b.read(kPush);
  b.read(kError);
  b.read(kIrqStatus);
  b.read(kQueueLevel);
}

void test_refusals(Bench& b) {
  std::printf("[control] push refusals in priority order\n");
  b.reset(4);
  b.write(kIrqEnable, 0xF);

  // One case per reason, checked against the rule table as written
  Desc d = good_desc(b, 1);
  d.word[0] |= 3u << 12;
  expect_reason(b, d, kRange, "GSIZE 3");
  d = good_desc(b, 1);
  d.word[1] = 0;
  expect_reason(b, d, kRange, "no groups");
  d = good_desc(b, 1);
  d.word[0] &= ~(31u << 16);
  expect_reason(b, d, kRange, "no layers");
  if (NUM_LAYERS < 31) {
    d = good_desc(b, 1);
    d.word[0] = (d.word[0] & ~(31u << 16)) | ((NUM_LAYERS + 1u) << 16);
    expect_reason(b, d, kRange, "too many layers");
  }
  if (NUM_ANT < 64) {
    d = good_desc(b, 1);
    d.word[3] |= 0x80000000u;
    expect_reason(b, d, kRange, "mask bit beyond NUM_ANT");
  }
  d = good_desc(b, 1);
  d.word[7] = 0;
  expect_reason(b, d, kRange, "LLR scale 0");
  d = good_desc(b, 1);
  d.word[0] |= 1u << 9;
  d.word[6] = 0;
  expect_reason(b, d, kRange, "Jacobi weight 0");
  d.word[6] = 32769;
  expect_reason(b, d, kRange, "Jacobi weight above 32768");
  d.word[6] = 32768;
  expect_reason(b, d, JACOBI_BUILT ? kAccepted : kNotBuilt, "Jacobi weight 32768");
  d = good_desc(b, 2, true);
  set_power(d, 0, 0);
  expect_reason(b, d, kRange, "downlink layer power 0");
  d = good_desc(b, 2, true);
  set_layers(d, 3);
  set_power(d, 2, 0);
  expect_reason(b, d, kRange, "downlink power 0 on layer L-1");
  set_power(d, 2, d.power(0));
  set_power(d, 3, 0);
  set_power(d, 9, 0);
  expect_reason(b, d, kAccepted, "downlink power 0 only at or above L");
  d = good_desc(b, 0x13);
  for (int l = 0; l < 16; ++l) set_power(d, l, 0);
  expect_reason(b, d, kAccepted, "uplink ignores layer powers");
  d = good_desc(b, 3, true);
  d.word[0] |= 1u << 9;
  d.word[6] = 100;
  expect_reason(b, d, kDlJacobi, "downlink Jacobi");
  d.word[6] = 0;
  expect_reason(b, d, kRange, "downlink Jacobi weight 0");
  d = good_desc(b, 4, true);
  expect_reason(b, d, kAccepted, "downlink");
  d = good_desc(b, 5);
  d.word[0] |= 1u << 9;
  d.word[6] = 1;
  expect_reason(b, d, JACOBI_BUILT ? kAccepted : kNotBuilt, "Jacobi");
  d = good_desc(b, 6);
  d.word[2] = 0x7F;
  d.word[3] = 0;
  expect_reason(b, d, kFewAnt, "seven antennas");
  d.word[0] = (d.word[0] & ~(31u << 16)) | (9u << 16);
  d.word[2] = 0xFF;
  expect_reason(b, d, NUM_LAYERS >= 9 ? kLayers : kRange, "nine layers on eight antennas");
  d.word[0] = (d.word[0] & ~(31u << 16)) | (8u << 16);
  expect_reason(b, d, kAccepted, "eight layers on eight antennas");

  // The 24 dB spread among the layers below L, on an empty queue
  b.reset(4);
  b.write(kIrqEnable, 0xF);
  d = good_desc(b, 7, true);
  set_layers(d, 2);
  set_power(d, 0, 100);
  set_power(d, 1, 25101);
  expect_reason(b, d, kPower, "power spread above 251");
  set_power(d, 0, 25101);
  set_power(d, 1, 100);
  expect_reason(b, d, kPower, "power spread above 251, smallest second");
  set_power(d, 0, 100);
  set_power(d, 1, 25100);
  d.set_tag(8);
  expect_reason(b, d, kAccepted, "power spread of exactly 251");
  // Layers at or above L do not count
  d.set_tag(9);
  set_power(d, 2, 1);
  set_power(d, 3, 0);
  expect_reason(b, d, kAccepted, "spread only above L");
  d = good_desc(b, 0x14, true);
  d.word[2] = 0xFFFFFFFFu;
  d.word[3] = NUM_ANT > 32 ? 0xFFFFFFFFu : 0u;
  set_layers(d, NUM_LAYERS);
  for (int l = 0; l < NUM_LAYERS; ++l) set_power(d, l, 251);
  set_power(d, NUM_LAYERS - 1, 1);
  expect_reason(b, d, kAccepted, "powers 251 and 1 on the last layer");
  set_power(d, 0, 252);
  d.set_tag(0x15);
  expect_reason(b, d, kPower, "powers 252 and 1");
  for (int l = 1; l < NUM_LAYERS; ++l) set_power(d, l, 261);
  set_power(d, 0, 0xFFFF);
  expect_reason(b, d, kPower, "powers 65535 and 261");
  for (int l = 1; l < NUM_LAYERS; ++l) set_power(d, l, 262);
  expect_reason(b, d, kAccepted, "powers 65535 and 262");

  // Priorities between reasons
  d = good_desc(b, 10, true);
  d.word[0] |= 3u << 12;
  d.word[0] |= 1u << 9;
  expect_reason(b, d, kRange, "RANGE before DL_JACOBI");
  d = good_desc(b, 10, true);
  d.word[0] |= 1u << 9;
  set_power(d, 0, 0);
  expect_reason(b, d, kRange, "power RANGE before DL_JACOBI");
  d = good_desc(b, 11, true);
  d.word[2] = 0x3;
  d.word[3] = 0;
  expect_reason(b, d, kFewAnt, "downlink FEW_ANT");
  d.word[0] |= 1u << 9;
  d.word[6] = 1;
  expect_reason(b, d, kDlJacobi, "DL_JACOBI before FEW_ANT");
  d = good_desc(b, 11);
  d.word[2] = 0x3;
  d.word[3] = 0;
  d.word[0] |= 1u << 9;
  d.word[6] = 1;
  expect_reason(b, d, JACOBI_BUILT ? kFewAnt : kNotBuilt, "NOT_BUILT before FEW_ANT");
  d = good_desc(b, 11, true);
  set_layers(d, std::min(NUM_LAYERS, 9));
  d.word[2] = 0xFF;
  d.word[3] = 0;
  set_power(d, 0, 1);
  set_power(d, 1, 0xFFFF);
  expect_reason(b, d, NUM_LAYERS >= 9 ? kLayers : kPower, "LAYERS before POWER");
  d = good_desc(b, 8, true);
  set_layers(d, 2);
  set_power(d, 0, 1);
  set_power(d, 1, 0xFFFF);
  expect_reason(b, d, kPower, "POWER before TAG_USED");
  d = good_desc(b, 12);
  d.word[2] = 0x3;
  d.word[3] = 0;
  d.word[0] = (d.word[0] & ~(31u << 16)) | (5u << 16);
  expect_reason(b, d, kFewAnt, "FEW_ANT before LAYERS");

  // TAG_USED against a queued job, and TAG_WINDOW
  Desc used = good_desc(b, 8);
  expect_reason(b, used, kTagUsed, "tag of a queued job");
  b.window_close_chance = 0.0;
  b.open_window(kRx, 0x66);
  b.run(2);
  b.read(kWinStatus);
  Desc windowed = good_desc(b, 0x66);
  expect_reason(b, windowed, kTagWindow, "tag of an open window");
  windowed.word[0] |= 3u << 12;
  expect_reason(b, windowed, kRange, "RANGE before TAG_WINDOW");
  b.window_close_chance = 0.01;

  // Fill the queue and check QUEUE_FULL wins over everything
  int tag = 0x20;
  while (b.queue_level() < 8) {
    Desc fill = good_desc(b, static_cast<uint8_t>(tag++));
    b.push(fill, quiet_script());
  }
  b.read(kQueueLevel);
  d = good_desc(b, 0x66);
  d.word[0] |= 3u << 12;
  expect_reason(b, d, kQueueFull, "QUEUE_FULL first");

  // Clearing ERROR with and without its byte strobe
  b.write(kError, 0x300, 0x1);
  b.read(kError);
  b.write(kError, 0x100, 0x2);
  b.read(kError);
  b.read(kIrqStatus);
  b.write(kIrqStatus, 0x2, 0x1);
  b.read(kIrqStatus);
  b.check(b.top()->irq == 0, "irq high after clearing REFUSED");

  // K-best mode, each reason and its neighbours in the table
  b.reset(4);
  b.write(kIrqEnable, 0xF);
  const int kb_refused = KBEST_BUILT ? kAccepted : kNotBuilt;
  d = kbest_desc(b, 0x30);
  expect_reason(b, d, kb_refused, "K-best");
  d = kbest_desc(b, 0x31);
  d.word[0] |= 1u << 9;
  d.word[6] = 100;
  expect_reason(b, d, kRange, "K-best with MODE 1");
  d.word[0] |= 1u << 8;
  expect_reason(b, d, kRange, "K-best with MODE 1 on the downlink, RANGE before DL_JACOBI");
  d = kbest_desc(b, 0x32);
  d.word[0] |= 1u << 8;
  expect_reason(b, d, KBEST_BUILT ? kKbDl : kNotBuilt, "K-best downlink");
  d = kbest_desc(b, 0x33);
  d.word[0] |= 1u << 14;
  expect_reason(b, d, KBEST_BUILT ? kKbOutsel : kNotBuilt, "K-best with equalized symbols");
  d.word[0] |= 1u << 8;
  expect_reason(b, d, KBEST_BUILT ? kKbDl : kNotBuilt, "KB_DL before KB_OUTSEL");
  d = kbest_desc(b, 0x34);
  set_antennas(d, std::min(NUM_ANT, 16));
  set_layers(d, 9);
  expect_reason(b, d, NUM_LAYERS < 9 ? kRange : KBEST_BUILT ? kKbLayers : kNotBuilt, "K-best with 9 layers");
  d.word[0] |= 1u << 14;
  expect_reason(b, d, NUM_LAYERS < 9 ? kRange : KBEST_BUILT ? kKbLayers : kNotBuilt, "KB_LAYERS before KB_OUTSEL");
  d.word[0] |= 1u << 8;
  expect_reason(b, d, NUM_LAYERS < 9 ? kRange : KBEST_BUILT ? kKbDl : kNotBuilt, "KB_DL before KB_LAYERS");
  d = kbest_desc(b, 0x35);
  set_antennas(d, std::min(NUM_ANT, 16));
  set_layers(d, 8);
  expect_reason(b, d, kb_refused, "K-best with 8 layers");
  set_antennas(d, 8);
  set_layers(d, std::min(NUM_LAYERS, 9));
  d.set_tag(0x36);
  expect_reason(b, d, NUM_LAYERS < 9 ? kb_refused : KBEST_BUILT ? kLayers : kNotBuilt,
                "LAYERS before KB_LAYERS");
  d = kbest_desc(b, 0x37);
  set_antennas(d, 5);
  set_layers(d, 2);
  expect_reason(b, d, KBEST_BUILT ? kFewAnt : kNotBuilt, "NOT_BUILT before FEW_ANT");
  d = kbest_desc(b, 0x30);
  d.word[0] |= (1u << 8) | (1u << 14);
  expect_reason(b, d, KBEST_BUILT ? kTagUsed : kNotBuilt, "TAG_USED before KB_DL");
  b.window_close_chance = 0.0;
  b.open_window(kCe, 0x67);
  b.run(2);
  b.read(kWinStatus);
  d = kbest_desc(b, 0x67);
  d.word[0] |= 1u << 14;
  expect_reason(b, d, KBEST_BUILT ? kTagWindow : kNotBuilt, "TAG_WINDOW before KB_OUTSEL");
  b.window_close_chance = 0.01;
}

// Random descriptors against the rule table
void test_random_refusals(Bench& b, int count) {
  std::printf("[control] %d random descriptors against the rules\n", count);
  b.reset(4);
  for (int i = 0; i < count; ++i) {
    if (b.queue_level() >= 6) b.reset(3);
    Desc d = b.chance(0.7) ? broken_desc(b, static_cast<uint8_t>(b.uniform(0, 255)))
                           : good_desc(b, static_cast<uint8_t>(b.uniform(0, 255)));
    b.push(d, quiet_script(), b.chance(0.1));
    if (b.chance(0.2)) b.read(kPush);
    if (b.chance(0.1)) b.read(kError);
  }
}

// Jobs run through the stand-ins in queue order
void test_queue_order(Bench& b) {
  std::printf("[control] queue order, live tags, completion records\n");
  b.reset(4);
  b.write(kIrqEnable, 0xF);
  for (int i = 0; i < 6; ++i) {
    Desc d = good_desc(b, static_cast<uint8_t>(0x40 + i), i % 3 == 2);
    if (KBEST_BUILT && i % 3 == 1) d = kbest_desc(b, static_cast<uint8_t>(0x40 + i));
    Script s = quiet_script();
    s.strays[kCe] = i % 2;
    b.push(d, s);
  }
  b.read(kQueueLevel);
  b.read(kStatus);
  b.run(20);
  b.check(b.admissions() == 0, "admission while disabled");
  const size_t base = b.records().size();
  b.write(kCtrl, 1);
  b.run_until([&] { return b.records().size() == base + 6; }, 20000, "six end-of-job beats");
  b.run(10);
  b.read(kStatus);
  b.read(kIrqStatus);
  b.drain_records();
  // Each direction keeps queue order, and the record carries the direction
  int next_tag[2] = {0x40, 0x42};
  for (size_t i = base; i < b.records().size(); ++i) {
    const Record& r = b.records()[i];
    const int dir = r.dir ? 1 : 0;
    b.check(r.tag == next_tag[dir], "record %zu: tag 0x%x, expected 0x%x", i, r.tag, next_tag[dir]);
    b.check(dir == ((r.tag - 0x40) % 3 == 2 ? 1 : 0), "record %zu: direction %d", i, dir);
    next_tag[dir] += dir ? 3 : ((next_tag[dir] - 0x40) % 3 == 1 ? 2 : 1);
  }
}

// Bank release ahead of the end-of-job beat (next job's bank loaded while
// the current one is still being applied)
void test_bank_release(Bench& b) {
  std::printf("[control] bank released before the end-of-job beat\n");
  b.reset(4);
  b.apply_min = 200;
  b.apply_max = 220;
  for (int i = 0; i < 3; ++i) {
    Desc d = good_desc(b, static_cast<uint8_t>(0x70 + i));
    d.word[1] = 1;
    b.push(d, quiet_script());
  }
  const size_t base = b.records().size();
  b.write(kCtrl, 1);
  const int first = b.job_count() - 3;
  b.run_until([&] { return b.job(first + 2).admit_cycle != kNever; }, 5000, "the third job's admission");
  b.check(!b.job(first).sent, "third job admitted only after the first job's end-of-job beat");
  b.apply_min = 3;
  b.apply_max = 20;
  b.run_until([&] { return b.records().size() == base + 3; }, 5000, "three records");
  b.run(10);
  b.drain_records();
}

void test_aborts(Bench& b) {
  std::printf("[control] aborts: queued, admitted, retired, unknown\n");
  b.reset(4);
  b.write(kIrqEnable, 0xF);

  // Queued: dead, counted in the level, not live
  for (int i = 0; i < 3; ++i) b.push(good_desc(b, static_cast<uint8_t>(0x80 + i)), quiet_script());
  const int first = b.job_count() - 3;
  b.write(kAbort, 0x81);
  b.read(kQueueLevel);
  b.check(b.job(first + 1).dead, "queued job not marked dead");
  b.write(kAbort, 0x81);
  const size_t base = b.records().size();
  b.write(kCtrl, 1);
  b.run_until([&] { return b.records().size() == base + 3; }, 20000, "three records");
  b.run(10);
  b.check(b.records()[base + 1].status == kAbortStatus, "dead job status %d", b.records()[base + 1].status);
  b.read(kIrqStatus);
  b.drain_records();

  // Admitted: killed mid-job, and the kill stays up through a long build drain
  Desc d = good_desc(b, 0x90);
  d.word[1] = 3;
  Script s = quiet_script();
  s.build_drain = 300;
  s.build_time = 120;
  b.push(d, s);
  const int id = b.last_job();
  b.run_until([&] { return b.job(id).ctx >= 0 && b.build_holds(b.job(id).ctx); }, 5000, "the first CE group");
  b.write(kAbort, 0x90);
  b.run_until([&] { return b.job(id).sent; }, 5000, "the end-of-job beat of the killed job");
  const int ctx = b.job(id).ctx;
  int held = 0;
  while (b.build_holds(ctx)) {
    b.check((b.top()->kill >> ctx) & 1, "kill dropped while the weight build holds the job");
    b.check((b.top()->ctx_valid >> ctx) & 1, "context freed while the weight build holds the job");
    b.tick();
    ++held;
  }
  b.check(held > 0, "the weight build did not outlast the end-of-job beat");
  b.run(6);
  b.check(!((b.top()->kill >> ctx) & 1), "kill still high after the context is free");
  b.check(b.job(id).formed_status == kAbortStatus, "killed job status %d", b.job(id).formed_status);

  // Retired and unknown tags are ignored
  const size_t records = b.records().size();
  b.write(kIrqStatus, 0xF);
  b.write(kAbort, 0x90);
  b.write(kAbort, 0xEE);
  b.run(50);
  b.check(b.records().size() == records, "an abort of a retired or unknown tag made a record");
  b.read(kIrqStatus);
  b.drain_records();

  // Abort after the job's output is complete but before the end-of-job beat
  d = good_desc(b, 0x91);
  d.word[1] = 1;
  b.push(d, quiet_script());
  const int late = b.last_job();
  b.run_until([&] { return b.job(late).formed; }, 5000, "the end-of-job beat to be formed");
  b.write(kAbort, 0x91);
  b.run_until([&] { return b.job(late).freed; }, 5000, "the late-aborted job to retire");
  b.check(b.job(late).formed_status == kOk, "abort after the end-of-job beat changed the status");
  b.run(10);
  b.drain_records();
}

// Wrong-tag first RX beats, kill held for the weight build, discard windows
void test_kill_and_windows(Bench& b) {
  std::printf("[control] wrong-tag first RX beats end the job with TAG\n");
  b.reset(4);
  b.write(kIrqEnable, 0xF);
  Desc d = good_desc(b, 0xA0);
  d.word[1] = 2;
  Script s = quiet_script();
  s.error_port = kRx;
  s.error_group = 0;
  s.error_status = kTagStatus;
  b.push(d, s);
  const int wrong = b.last_job();
  b.push(good_desc(b, 0xA1), quiet_script());
  const int next = b.last_job();
  b.hold_eoj = true;
  b.write(kCtrl, 1);
  b.run_until([&] { return b.job(wrong).ended; }, 5000, "the TAG error");
  b.run(2);
  const int ctx = b.job(wrong).ctx;
  b.check((b.top()->kill >> ctx) & 1, "no kill after the TAG error");
  b.check(((b.top()->ctx_status >> (4 * ctx)) & 0xF) == kTagStatus, "context status is not TAG");
  b.hold_eoj = false;
  b.run_until([&] { return b.job(next).freed; }, 10000, "the next job");
  b.run(10);
  b.check(b.job(wrong).formed_status == kTagStatus, "wrong-tag job status %d", b.job(wrong).formed_status);
  b.check(b.job(next).formed_status == kOk, "the job after the wrong-tag job ended with %d",
          b.job(next).formed_status);
  b.read(kIrqStatus);
  b.drain_records();

  std::printf("[control] kill held until the weight build returns its tokens\n");
  d = good_desc(b, 0xB0);
  d.word[1] = 3;
  s = quiet_script();
  s.error_port = kCe;
  s.error_group = 1;
  s.error_status = kShortStatus;
  s.build_drain = 400;
  s.build_time = 200;
  b.push(d, s);
  const int held_job = b.last_job();
  for (int i = 0; i < 4; ++i) b.push(good_desc(b, static_cast<uint8_t>(0xB1 + i)), quiet_script());
  b.run_until([&] { return b.job(held_job).sent; }, 5000, "the killed job's end-of-job beat");
  const int held_ctx = b.job(held_job).ctx;
  while (b.build_holds(held_ctx)) {
    b.check((b.top()->kill >> held_ctx) & 1, "kill dropped before the weight build let go");
    b.check(b.top()->admit_valid == 0 || b.top()->admit_ctx != held_ctx, "context reused while held");
    b.tick();
  }
  b.run_until([&] { return b.all_retired(); }, 20000, "every job to retire");
  b.run(10);
  b.drain_records();

  std::printf("[control] TAG_WINDOW refusal and WIN_CLOSE\n");
  b.window_close_chance = 0.0;
  d = good_desc(b, 0xC0);
  s = quiet_script();
  s.error_port = kRx;
  s.error_group = 0;
  s.error_status = kShortStatus;
  b.push(d, s);
  const int short_job = b.last_job();
  b.run_until([&] { return b.job(short_job).ended; }, 5000, "the SHORT error");
  b.run(2);
  b.read(kWinStatus);
  d = good_desc(b, 0xC0);
  const int while_live = b.push(d, quiet_script());
  b.check(while_live == kTagUsed || while_live == kTagWindow, "reuse of a live tag gave %d", while_live);
  b.run_until([&] { return b.job(short_job).freed; }, 5000, "the SHORT job to retire");
  b.check(b.window_open(kRx), "RX window not open after the SHORT error");
  const int after = b.push(d, quiet_script());
  b.check(after == kTagWindow, "push with an open window gave %d", after);
  b.write(kWinClose, 0x7);
  b.run(3);
  b.check(!b.window_open(kRx) && !b.window_open(kCe), "WIN_CLOSE did not close the windows");
  b.read(kWinStatus);
  const int reopened = b.push(d, quiet_script());
  b.check(reopened == kAccepted, "push after WIN_CLOSE gave %d", reopened);
  b.window_close_chance = 0.01;
  b.run_until([&] { return b.all_retired(); }, 20000, "every job to retire");
  b.run(10);
  b.drain_records();
}

void test_cmp_overflow(Bench& b) {
  std::printf("[control] completion FIFO overflow\n");
  b.reset(4);
  b.write(kIrqEnable, 0xF);
  b.eoj_backpressure = false;
  b.eoj_spacing = 12;
  const size_t base = b.records().size();
  b.write(kCtrl, 1);
  for (int i = 0; i < 11; ++i) {
    Desc d = good_desc(b, static_cast<uint8_t>(0xD0 + i));
    d.word[1] = 1;
    b.push(d, quiet_script());
    if (b.queue_level() >= 6) b.run_until([&] { return b.queue_level() < 4; }, 5000, "queue space");
  }
  b.run_until([&] { return b.records().size() == base + 11; }, 20000, "eleven end-of-job beats");
  b.run(20);
  b.read(kCmpLevel);
  b.read(kError);
  b.read(kIrqStatus);
  b.check(b.top()->irq == 1, "irq low with LOST pending");
  int lost = 0;
  for (size_t i = base; i < b.records().size(); ++i) lost += b.records()[i].lost ? 1 : 0;
  b.check(lost == 3, "%d records lost, expected 3", lost);
  b.drain_records();
  b.write(kError, 0x200, 0x2);
  b.read(kError);
  b.write(kIrqStatus, 0xF);
  b.read(kIrqStatus);
  b.eoj_backpressure = true;
  b.eoj_spacing = 0;
}

void test_stats_saturation(Bench& b) {
  std::printf("[control] statistics saturate at full scale\n");
  b.reset(4);
  b.write(kCtrl, 1);
  Desc d = good_desc(b, 0xE0);
  d.word[1] = 1;
  Script s = quiet_script();
  s.stray_storm = 66000;
  b.push(d, s);
  const int id = b.last_job();
  b.run_until([&] { return b.job(id).sent; }, 200000, "the stray-storm job");
  b.run(10);
  b.drain_records();
  b.check(b.records().back().stray == 0xFFFF, "stray count did not saturate");

  // Saturated LLRs need 2^32 / 255 cycles of flooding
  d = good_desc(b, 0xE1);
  d.word[1] = 1;
  b.push(d, quiet_script());
  const int flood = b.last_job();
  b.run_until([&] { return b.job(flood).built >= 1 && b.job(flood).port_groups[kRx] >= 1; }, 5000,
              "the flood job's first group");
  b.sat_flood = true;
  const uint64_t needed = (uint64_t{1} << 32) / 255 + 10;
  for (uint64_t i = 0; i < needed; ++i) {
    b.tick();
    if ((i & 0x3FFFFF) == 0 && i) std::printf("[control]   %llu flood cycles\n", static_cast<unsigned long long>(i));
  }
  b.sat_flood = false;
  b.run_until([&] { return b.job(flood).sent; }, 5000, "the flood job's end-of-job beat");
  b.run(10);
  b.drain_records();
  b.check(b.records().back().sat == 0xFFFFFFFFu, "saturated LLR count did not saturate");
}

// Hold every context after its end-of-job beat, so that a test can choose the
// cycle one is freed in
std::vector<int> fill_contexts(Bench& b, int count, uint8_t first_tag) {
  b.force_out_mask = 0xF;
  b.force_out_until = kNever;
  std::vector<int> ids;
  for (int i = 0; i < count; ++i) {
    Desc d = good_desc(b, static_cast<uint8_t>(first_tag + i));
    d.word[1] = 1;
    b.push(d, quiet_script());
    ids.push_back(b.last_job());
  }
  b.run_until(
      [&] {
        for (int id : ids) {
          if (!b.job(id).sent) return false;
        }
        return true;
      },
      5000, "the held jobs' end-of-job beats");
  return ids;
}

uint64_t first_free(Bench& b, const std::vector<int>& ids) {
  uint64_t first = kNever;
  for (int id : ids) first = std::min(first, b.job(id).freed_cycle);
  return first;
}

void finish(Bench& b) {
  b.force_out_until = 0;
  b.hold_eoj = false;
  b.run_until(
      [&] {
        if (b.records_unread() >= 4) b.drain_records();
        return b.all_retired();
      },
      20000, "every job to retire");
  b.run(6);
  b.drain_records();
}

// Requests that meet in one cycle, swept over offsets so that one trial of
// each sweep hits the cycle exactly
void test_races(Bench& b) {
  std::printf("[control] races: abort and port error in one cycle\n");
  int hits = 0;
  for (int k = 0; k < 4; ++k) {
    b.reset(3);
    b.write(kCtrl, 1);
    Desc d = good_desc(b, static_cast<uint8_t>(0x30 + k));
    d.word[1] = 3;
    Script s = quiet_script();
    s.slow_ports = true;
    s.error_port = kRx;
    s.error_status = kIndexStatus;
    s.error_cycle = kNever;
    b.push(d, s);
    const int id = b.last_job();
    b.run_until([&] { return b.job(id).admit_cycle != kNever; }, 1000, "admission");
    b.run(4);
    b.no_gaps = true;
    b.job(id).script.error_cycle = b.cycle() + k;
    b.write(kAbort, d.tag());
    b.no_gaps = false;
    b.run(4);
    if (b.job(id).error_fire_cycle == b.last_abort_action()) {
      ++hits;
      b.check(b.job(id).status == kAbortStatus, "abort lost to a port error of the same cycle");
    }
    finish(b);
  }
  b.check(hits > 0, "no trial put the abort and the port error in one cycle");

  std::printf("[control] races: abort in the admission cycle\n");
  hits = 0;
  for (int k = 0; k < 4; ++k) {
    b.reset(3);
    b.write(kCtrl, 1);
    const std::vector<int> held = fill_contexts(b, 4, 0x10);
    Desc d = good_desc(b, 0x50);
    b.push(d, quiet_script());
    const int id = b.last_job();
    b.no_gaps = true;
    b.force_out_until = b.cycle() + k;
    b.write(kAbort, 0x50);
    b.no_gaps = false;
    if (first_free(b, held) == b.last_abort_action()) {
      ++hits;
      b.run(4);
      b.check(b.job(id).ended && b.job(id).status == kAbortStatus, "job admitted with its abort did not end");
    }
    finish(b);
    b.check(b.job(id).formed_status == kAbortStatus, "aborted job ended with %d", b.job(id).formed_status);
  }
  b.check(hits > 0, "no trial put the abort in the admission cycle");

  std::printf("[control] races: push in the cycle a full queue pops\n");
  hits = 0;
  for (int k = 0; k < 12; ++k) {
    b.reset(3);
    b.write(kCtrl, 1);
    const std::vector<int> held = fill_contexts(b, 4, 0x10);
    for (int i = 0; i < 8; ++i) {
      Desc q = good_desc(b, static_cast<uint8_t>(0x60 + i));
      q.word[1] = 1;
      b.push(q, quiet_script());
    }
    b.stage(good_desc(b, 0x70));
    b.no_gaps = true;
    b.force_out_until = b.cycle() + k;
    const int reason = b.push_staged(quiet_script());
    b.no_gaps = false;
    if (first_free(b, held) == b.last_push_action()) {
      ++hits;
      b.check(reason == kQueueFull, "push in the popping cycle of a full queue gave %d", reason);
    }
    finish(b);
  }
  b.check(hits > 0, "no trial pushed in the cycle a full queue popped");

  std::printf("[control] races: push of a tag whose context is freed in the same cycle\n");
  hits = 0;
  for (int k = 0; k < 12; ++k) {
    b.reset(3);
    b.write(kCtrl, 1);
    const std::vector<int> held = fill_contexts(b, 1, 0x22);
    b.stage(good_desc(b, 0x22));
    b.no_gaps = true;
    b.force_out_until = b.cycle() + k;
    const int reason = b.push_staged(quiet_script());
    b.no_gaps = false;
    if (first_free(b, held) == b.last_push_action() + 1) {
      ++hits;
      b.check(reason == kTagUsed, "push in the freeing cycle gave %d", reason);
    }
    finish(b);
  }
  b.check(hits > 0, "no trial pushed in the cycle the context was freed");

  std::printf("[control] races: interrupt clear in the cycle a record is written\n");
  hits = 0;
  for (int k = 0; k < 6; ++k) {
    b.reset(3);
    b.write(kIrqEnable, 1);
    b.write(kCtrl, 1);
    b.hold_eoj = true;
    Desc d = good_desc(b, 0x24);
    d.word[1] = 1;
    b.push(d, quiet_script());
    const int id = b.last_job();
    b.run_until([&] { return b.job(id).formed; }, 5000, "the end-of-job beat to form");
    b.run(8);
    b.eoj_release = b.cycle() + k;
    b.hold_eoj = false;
    b.run(2);
    b.no_gaps = true;
    b.write(kIrqStatus, 1);
    b.no_gaps = false;
    b.run(4);
    b.read(kIrqStatus);
    if (b.job(id).sent_cycle + 2 == b.last_write_action()) {
      ++hits;
      b.check(b.top()->irq == 1, "a clear in the cycle DONE is raised won");
    }
    b.eoj_release = 0;
    finish(b);
  }
  b.check(hits > 0, "no trial cleared DONE in the cycle it was raised");

  std::printf("[control] late aborts, TAG_USED before TAG_WINDOW, two port errors\n");
  b.reset(3);
  b.write(kCtrl, 1);
  b.hold_eoj = true;
  Desc d = good_desc(b, 0x26);
  d.word[1] = 1;
  b.push(d, quiet_script());
  int id = b.last_job();
  b.run_until([&] { return b.job(id).formed; }, 5000, "the end-of-job beat to form");
  b.write(kAbort, 0x26);
  b.run(5);
  b.check(b.job(id).status == kOk, "abort after the end-of-job beat formed changed the job");
  finish(b);

  b.window_close_chance = 0.0;
  b.force_out_mask = 0xF;
  b.force_out_until = kNever;
  d = good_desc(b, 0x27);
  d.word[1] = 2;
  Script s = quiet_script();
  s.error_port = kRx;
  s.error_group = 0;
  s.error_status = kLongStatus;
  s.slow_ports = true;
  b.push(d, s);
  id = b.last_job();
  b.run_until([&] { return b.job(id).ended; }, 5000, "the LONG error");
  b.run_until([&] { return b.window_open(kCe) && b.window_open(kRx); }, 100, "the windows");
  b.write(kAbort, 0x27);
  b.run(5);
  b.check(b.job(id).status == kLongStatus, "abort after a port error changed the status");
  const int both = b.push(good_desc(b, 0x27), quiet_script());
  b.check(both == kTagUsed, "tag both in use and windowed gave %d", both);
  b.write(kWinClose, 7);
  b.window_close_chance = 0.01;
  finish(b);

  d = good_desc(b, 0x28);
  d.word[1] = 2;
  s = quiet_script();
  s.error_port = kRx;
  s.error_group = 0;
  s.error_status = kShortStatus;
  s.second_error = true;
  s.slow_ports = true;
  b.push(d, s);
  id = b.last_job();
  finish(b);
  b.check(b.job(id).errors == 2 && b.job(id).formed_status == kIndexStatus,
          "two port errors in one cycle: %u errors, status %d", b.job(id).errors, b.job(id).formed_status);
}

// Random traffic with every kind of register access
void test_random(Bench& b, int steps, bool reset_midway) {
  std::printf("[control] random traffic, %d steps%s\n", steps, reset_midway ? ", with a reset" : "");
  b.reset(4);
  b.write(kIrqEnable, static_cast<uint32_t>(b.uniform(0, 15)));
  b.write(kCtrl, 1);
  std::vector<uint8_t> recent;
  const int reset_step = reset_midway ? b.uniform(steps / 3, 2 * steps / 3) : -1;
  for (int step = 0; step < steps; ++step) {
    if (step == reset_step) {
      std::printf("[control]   reset at cycle %llu\n", static_cast<unsigned long long>(b.cycle()));
      b.reset(b.uniform(1, 5));
      b.write(kDControl, 0x1234);
      b.read(kQueueLevel);
      b.read(kStatus);
      b.read(kCmpLevel);
      b.read(kDControl);
      b.read(kIrqStatus);
      b.read(kError);
      b.read(kCtrl);
      b.write(kCtrl, 1);
    }
    const int action = b.uniform(0, 99);
    if (action < 30) {
      uint8_t tag = static_cast<uint8_t>(b.uniform(0, 31));
      if (!recent.empty() && b.chance(0.3)) tag = recent[b.uniform(0, static_cast<int>(recent.size()) - 1)];
      const bool downlink = b.chance(0.4);
      Desc d = b.chance(0.85) ? good_desc(b, tag, downlink) : broken_desc(b, tag);
      if (KBEST_BUILT && !downlink && b.chance(0.3)) d = kbest_desc(b, tag);
      b.push(d, random_script(b, d));
      recent.push_back(tag);
      if (recent.size() > 16) recent.erase(recent.begin());
    } else if (action < 40) {
      uint8_t tag = static_cast<uint8_t>(b.uniform(0, 255));
      if (!recent.empty() && b.chance(0.8)) tag = recent[b.uniform(0, static_cast<int>(recent.size()) - 1)];
      b.write(kAbort, tag, static_cast<uint8_t>(b.uniform(0, 15)));
    } else if (action < 45) {
      b.write(kCtrl, b.chance(0.8) ? 1 : 0, static_cast<uint8_t>(b.uniform(0, 15)));
    } else if (action < 50) {
      b.write(kIrqStatus, b.word(), static_cast<uint8_t>(b.uniform(0, 15)));
    } else if (action < 53) {
      b.write(kIrqEnable, b.word(), static_cast<uint8_t>(b.uniform(0, 15)));
    } else if (action < 56) {
      b.write(kError, b.word(), static_cast<uint8_t>(b.uniform(0, 15)));
    } else if (action < 60) {
      b.write(kWinClose, b.word(), static_cast<uint8_t>(b.uniform(0, 15)));
    } else if (action < 75) {
      b.drain_records();
    } else if (action < 90) {
      const uint32_t addrs[] = {kCtrl,     kStatus,     kIrqStatus, kIrqEnable, kError,   kPush,
                                kQueueLevel, kWinStatus, kCmpLevel, kDControl,  kDMaskLo, kDPower0};
      b.read(addrs[b.uniform(0, 11)]);
    } else {
      b.run(b.uniform(1, 60));
    }
  }
  b.write(kCtrl, 1);
  b.run_until(
      [&] {
        if (b.records_unread() >= 4) b.drain_records();
        return b.all_retired();
      },
      200000, "every job to retire");
  b.run(10);
  b.drain_records();
  b.check(b.records_unread() == 0, "records left unread");
}

}  // namespace

int main(int argc, char** argv) {
  // Line buffering keeps the progress lines in order with the simulator's own
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Bench bench(argc, argv);
  test_reset_and_first_access(bench);
  test_register_map(bench);
  test_refusals(bench);
  test_random_refusals(bench, 400);
  test_queue_order(bench);
  test_bank_release(bench);
  test_aborts(bench);
  test_kill_and_windows(bench);
  test_cmp_overflow(bench);
  test_races(bench);
  test_random(bench, 1500, false);
  test_random(bench, 1500, true);
  test_stats_saturation(bench);
  std::printf("[control] %llu checks, %llu errors, %llu cycles\n", static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.errors()), static_cast<unsigned long long>(bench.cycle()));
  return bench.errors() == 0 ? 0 : 1;
}
