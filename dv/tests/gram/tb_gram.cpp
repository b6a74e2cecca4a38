// Gram unit testbench

#include <algorithm>
#include <cmath>
#include <deque>
#include <stdexcept>

#include "../prim_common/prim_tb.h"
#include "Vhmd_gram.h"
#include "hmd_arith.h"

#ifndef TB_NUM_ANT
#define TB_NUM_ANT 64
#endif
#ifndef TB_NUM_LAYERS
#define TB_NUM_LAYERS 16
#endif

namespace {

constexpr int kNumAnt = TB_NUM_ANT;
constexpr int kNumLayers = TB_NUM_LAYERS;
constexpr int kBlocks = kNumAnt / 16;
constexpr int kLanes = 16;
constexpr int kSlots = kNumLayers / 2;
constexpr int kPortSlots = 8;
constexpr int kContexts = 4;
constexpr int kArrayLatency = 8;
constexpr int kCholW = 18;
constexpr int kWorkW = 24;
constexpr int kSumW = 48;
constexpr int kWatchdog = 20000;

// Field positions from hmd_defs.vh
constexpr int kTokBank = 0;
constexpr int kTokCtx = 1;
constexpr int kTokTag = 3;
constexpr int kTokGroup = 11;
constexpr int kTokFirst = 21;
constexpr int kTokLast = 22;
constexpr int kTokSeq = 23;
constexpr int kDescTag = 0;
constexpr int kDescDir = 8;
constexpr int kDescLayers = 15;
constexpr int kDescGroups = 20;
constexpr int kDescMask = 30;
constexpr int kDescReg = 126;

// Read and write fields of wide ports
template <typename Port>
uint64_t get_bits(const Port& port, int lsb, int width) {
  uint64_t value = 0;
  for (int done = 0; done < width;) {
    const int position = lsb + done;
    const int offset = position % 32;
    const int count = std::min(32 - offset, width - done);
    const uint64_t chunk = (static_cast<uint64_t>(port[position / 32]) >> offset) &
                           ((count == 32) ? 0xFFFFFFFFull : ((1ull << count) - 1));
    value |= chunk << done;
    done += count;
  }
  return value;
}

template <typename Port>
void set_bits(Port& port, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    const int position = lsb + done;
    const int offset = position % 32;
    const int count = std::min(32 - offset, width - done);
    const uint32_t mask = (count == 32) ? 0xFFFFFFFFu : (((1u << count) - 1) << offset);
    const uint32_t bits = static_cast<uint32_t>((value >> done) << offset) & mask;
    port[position / 32] = (port[position / 32] & ~mask) | bits;
    done += count;
  }
}

template <typename Port>
void clear_port(Port& port) {
  for (size_t word = 0; word < Port::Words; ++word) port[word] = 0;
}

int64_t clamp16(double value) {
  return static_cast<int64_t>(std::max(-32768.0, std::min(32767.0, std::round(value))));
}

// Describe the stimulus
enum class Shape { kRealistic, kFullScale, kTiny, kZero };

struct Knobs {
  double gap = 0.0;        // chance of an idle cycle before a beat
  double op_rate = 0.0;    // chance of an array op from the Cholesky side
  int take_delay = 0;      // cycles from gh_valid to gh_take, at most
  double read_rate = 0.5;  // chance of a buffer read per cycle
  int release_delay = 4;   // cycles after the last read before the release, at most
};

struct Job {
  const char* phase;
  int ctx;
  int bank;
  int tag;
  int layers;
  uint64_t mask;
  uint32_t reg;
  bool downlink;
  Shape shape;
  Knobs knobs;
  int groups;
  int kill_group = -1;     // group of the job during which kill is raised
  int kill_after = -1;     // accepted beats of that group before the kill
  int kill_delay = 0;      // further cycles before the kill
  bool kill_armed = false;
  uint64_t kill_trigger = 0;
  bool kill_waiting = false;
  bool timed = false;
  bool killed = false;
  bool kill_lowered = false;
  uint64_t kill_cycle = 0;
};

struct Group {
  int job;
  int index;
  uint32_t tok;
  std::vector<std::vector<hmd::Cx>> h;  // h[ant][layer], masked
  std::vector<int> blocks;
  std::vector<hmd::Cx> a_expect;        // A at the packed index, zero beyond the layers
  int f_expect = 0;
  int accepted = 0;
  uint64_t first_present = 0;
  uint64_t last_accept = 0;
  int stalls = 0;
  bool presenting = false;
  bool taken = false;
};

struct HeldSlot {
  int slot;
  int group;
  std::vector<std::pair<int, int>> reads;  // block, layer
  int release_wait;
};

struct PendingRead {
  int group;
  int block;
  int layer;
};

struct PendingOp {
  uint64_t due;
  uint8_t tag;
  hmd::Cx sum[kPortSlots];
};

int packed_index(int row, int column) {
  return row * kNumLayers - row * (row - 1) / 2 + (column - row);
}

class GramBench {
 public:
  GramBench(int argc, char** argv) : bench_(argc, argv), top_(bench_.context()) {}

  void build_jobs();
  void reset();
  void run();
  int report();

 private:
  // Stimulus
  void add_job(const char* phase, int layers, uint64_t mask, uint32_t reg, bool downlink,
               Shape shape, const Knobs& knobs, int groups);
  uint64_t random_mask(int active_blocks);
  void make_group(int job_index, int index);
  uint32_t beat_lane(const Group& group, int block, int layer, int lane) const;
  void program_bank(const Job& job);

  // Cycle steps
  void start_cycle();
  void pick_group();
  void raise_kills();
  void drive_beat();
  void drive_op();
  void drive_reads();
  void observe();
  void end_cycle();

  PrimBench bench_;
  Vhmd_gram top_;
  std::vector<Job> jobs_;
  std::vector<Group> groups_;
  size_t next_group_ = 0;
  int current_ = -1;
  int beat_ = 0;
  int holder_ = -1;
  bool holder_seen_ready_ = false;
  int take_wait_ = 0;
  bool taking_ = false;
  int kill_waiting_pending_ = -1;
  uint8_t kill_ = 0;
  int expect_drop_ctx_ = -1;
  std::deque<HeldSlot> held_;
  bool read_pending_ = false;
  PendingRead read_{};
  std::deque<PendingOp> ops_;
  uint8_t next_op_tag_ = 0;
  Knobs knobs_{};
  uint64_t progress_cycle_ = 0;
  int handed_ = 0;
  int dropped_ = 0;
  uint64_t op_count_ = 0;
  uint64_t read_count_ = 0;
  int seq_ = 0;
};

// Add jobs and their groups
void GramBench::add_job(const char* phase, int layers, uint64_t mask, uint32_t reg, bool downlink,
                        Shape shape, const Knobs& knobs, int groups) {
  Job job{};
  job.phase = phase;
  job.ctx = static_cast<int>(jobs_.size()) % kContexts;
  job.bank = static_cast<int>(jobs_.size()) % 2;
  job.tag = static_cast<int>(jobs_.size() * 7 + 1) & 0xFF;
  job.layers = layers;
  job.mask = mask;
  job.reg = reg;
  job.downlink = downlink;
  job.shape = shape;
  job.knobs = knobs;
  job.groups = groups;
  jobs_.push_back(job);
}

uint64_t GramBench::random_mask(int active_blocks) {
  std::vector<int> order(kBlocks);
  for (int block = 0; block < kBlocks; ++block) order[block] = block;
  for (int index = kBlocks - 1; index > 0; --index) {
    std::swap(order[index], order[bench_.uniform(0, index)]);
  }
  uint64_t mask = 0;
  for (int chosen = 0; chosen < active_blocks; ++chosen) {
    uint64_t lanes = 0;
    switch (bench_.uniform(0, 3)) {
      case 0:
        lanes = 0xFFFF;
        break;
      case 1:
        lanes = uint64_t{1} << bench_.uniform(0, 15);
        break;
      default:
        while (lanes == 0) lanes = bench_.uniform(0, 0xFFFF);
        break;
    }
    mask |= lanes << (16 * order[chosen]);
  }
  return mask;
}

void GramBench::build_jobs() {
  const uint64_t full_mask = (kNumAnt == 64) ? ~uint64_t{0} : ((uint64_t{1} << kNumAnt) - 1);
  const int half = std::max(1, kNumLayers / 2);

  Knobs quiet{};
  quiet.read_rate = 1.0;
  quiet.release_delay = 1;
  Knobs busy{};
  busy.gap = 0.2;
  busy.op_rate = 0.2;
  busy.take_delay = 30;
  busy.release_delay = 40;
  Knobs heavy = busy;
  heavy.op_rate = 0.6;
  heavy.gap = 0.05;
  Knobs pressure = busy;
  pressure.release_delay = 400;
  pressure.read_rate = 0.1;
  Knobs gappy = busy;
  gappy.gap = 0.6;

  // Measure the tail and the beat rate
  add_job("timing", kNumLayers, full_mask, 1u << 20, false, Shape::kRealistic, quiet, 2);
  jobs_.back().timed = true;
  add_job("timing", half, full_mask, 1u << 20, false, Shape::kRealistic, quiet, 1);
  jobs_.back().timed = true;
  add_job("timing", 1, full_mask, 12345, false, Shape::kRealistic, quiet, 1);
  jobs_.back().timed = true;

  // Run realistic channels with chol ops and gaps
  for (int job = 0; job < 4; ++job) {
    add_job("realistic", kNumLayers, full_mask, static_cast<uint32_t>(bench_.uniform(0, 1u << 24)),
            false, Shape::kRealistic, busy, static_cast<int>(bench_.uniform(1, 3)));
  }

  // Drive full-scale estimates, once with the largest regularization
  add_job("full scale", kNumLayers, full_mask, static_cast<uint32_t>(bench_.uniform(0, 1u << 30)),
          false, Shape::kFullScale, busy, 2);
  add_job("full scale", kNumLayers, full_mask, 0xFFFFFFFFu, false, Shape::kFullScale, busy, 1);
  add_job("full scale", half, full_mask, 0, false, Shape::kFullScale, gappy, 1);

  // Run single layers
  add_job("one layer", 1, full_mask, 0, false, Shape::kRealistic, busy, 2);
  add_job("one layer", 1, random_mask(1), 77, false, Shape::kFullScale, busy, 1);

  // Mask 1 to 4 blocks at any layer count
  for (int job = 0; job < 10; ++job) {
    const int active = static_cast<int>(bench_.uniform(1, kBlocks));
    add_job("masks", static_cast<int>(bench_.uniform(1, kNumLayers)), random_mask(active),
            static_cast<uint32_t>(bench_.uniform(0, 1u << 26)), false, Shape::kRealistic,
            (job % 2) ? busy : gappy, static_cast<int>(bench_.uniform(1, 2)));
  }

  // Reach negative exponents with tiny and zero channels
  add_job("tiny", kNumLayers, full_mask, 0, false, Shape::kTiny, busy, 2);
  add_job("tiny", half, random_mask(1), 3, false, Shape::kTiny, busy, 1);
  add_job("zero", kNumLayers, full_mask, 0, false, Shape::kZero, busy, 1);
  add_job("zero", 1, full_mask, 0, false, Shape::kZero, busy, 1);

  // Conjugate for the downlink
  add_job("downlink", kNumLayers, full_mask, 1u << 18, true, Shape::kRealistic, busy, 2);
  add_job("downlink", kNumLayers, full_mask, 5, true, Shape::kFullScale, busy, 1);
  add_job("downlink", static_cast<int>(bench_.uniform(1, kNumLayers)),
          random_mask(static_cast<int>(bench_.uniform(1, kBlocks))), 1000, true, Shape::kRealistic,
          heavy, 1);

  // Send groups back to back
  for (int job = 0; job < 6; ++job) {
    add_job("back to back", static_cast<int>(bench_.uniform(1, kNumLayers)), full_mask,
            static_cast<uint32_t>(bench_.uniform(0, 1u << 20)), false, Shape::kRealistic, quiet,
            static_cast<int>(bench_.uniform(1, 3)));
  }

  // Kill before the first beat, part-way through the beats, while the array
  // works on a block, and after the last beat while the sums are rounded
  for (int job = 0; job < 6; ++job) {
    const int layers = static_cast<int>(bench_.uniform(std::min(2, kNumLayers), kNumLayers));
    const uint64_t mask = random_mask(static_cast<int>(bench_.uniform(1, kBlocks)));
    add_job("kill", layers, mask, 100, false, Shape::kRealistic, (job % 2) ? busy : heavy, 3);
    Job& killed = jobs_.back();
    int beats = 0;
    for (int block = 0; block < kBlocks; ++block) {
      if ((mask >> (16 * block)) & 0xFFFF) beats += layers;
    }
    killed.kill_group = static_cast<int>(bench_.uniform(0, 2));
    switch (job) {
      case 0:
        killed.kill_after = 0;
        break;
      case 1:
        killed.kill_after = static_cast<int>(bench_.uniform(1, beats - 1));
        break;
      case 2:
      case 3:
        killed.kill_after = layers;
        killed.kill_delay = static_cast<int>(bench_.uniform(1, 12));
        break;
      default:
        killed.kill_after = beats;
        killed.kill_delay = static_cast<int>(bench_.uniform(1, 25));
        break;
    }
    add_job("after kill", kNumLayers, full_mask, 9, false, Shape::kRealistic, busy, 1);
  }
  add_job("kill waiting", kNumLayers, full_mask, 100, false, Shape::kRealistic, busy, 2);
  jobs_.back().kill_group = 1;
  jobs_.back().kill_waiting = true;
  add_job("after kill", half, full_mask, 9, false, Shape::kRealistic, busy, 1);

  // Load the array and hold both slots
  for (int job = 0; job < 4; ++job) {
    add_job("chol ops", static_cast<int>(bench_.uniform(1, kNumLayers)), full_mask,
            static_cast<uint32_t>(bench_.uniform(0, 1u << 24)), job == 3, Shape::kRealistic,
            heavy, 2);
  }
  for (int job = 0; job < 3; ++job) {
    add_job("slot pressure", kNumLayers, full_mask, 1u << 16, false, Shape::kRealistic, pressure,
            2);
  }

  for (size_t job = 0; job < jobs_.size(); ++job) {
    for (int index = 0; index < jobs_[job].groups; ++index) {
      make_group(static_cast<int>(job), index);
    }
  }
  std::printf("[gram] %d antennas, %d layers, %zu jobs, %zu groups\n", kNumAnt, kNumLayers,
              jobs_.size(), groups_.size());
}

void GramBench::make_group(int job_index, int index) {
  const Job& job = jobs_[job_index];
  Group group{};
  group.job = job_index;
  group.index = index;
  group.tok = (static_cast<uint32_t>(job.bank) << kTokBank) |
              (static_cast<uint32_t>(job.ctx) << kTokCtx) |
              (static_cast<uint32_t>(job.tag) << kTokTag) |
              (static_cast<uint32_t>(index) << kTokGroup) |
              (static_cast<uint32_t>(index == 0) << kTokFirst) |
              (static_cast<uint32_t>(index == job.groups - 1) << kTokLast) |
              (static_cast<uint32_t>(seq_++ & 0xF) << kTokSeq);

  std::normal_distribution<double> normal(0.0, 2048.0 / std::sqrt(2.0));
  std::mt19937_64 rng(bench_.uniform(0, ~uint64_t{0}));
  group.h.assign(kNumAnt, std::vector<hmd::Cx>(job.layers, hmd::Cx{0, 0}));
  for (int ant = 0; ant < kNumAnt; ++ant) {
    if (!((job.mask >> ant) & 1)) continue;
    for (int layer = 0; layer < job.layers; ++layer) {
      hmd::Cx& value = group.h[ant][layer];
      switch (job.shape) {
        case Shape::kRealistic:
          value = {clamp16(normal(rng)), clamp16(normal(rng))};
          break;
        case Shape::kFullScale: {
          const int64_t choices[4] = {-32768, 32767, -32767, 32766};
          value = {choices[rng() % 4], choices[rng() % 4]};
          if (rng() % 8 == 0) value.re = static_cast<int64_t>(rng() % 65536) - 32768;
          break;
        }
        case Shape::kTiny:
          value = {static_cast<int64_t>(rng() % 5) - 2, static_cast<int64_t>(rng() % 5) - 2};
          break;
        case Shape::kZero:
          break;
      }
    }
  }
  for (int block = 0; block < kBlocks; ++block) {
    if ((job.mask >> (16 * block)) & 0xFFFF) group.blocks.push_back(block);
  }

  // Take A and f from the reference model. The downlink sums are the
  // conjugates, which the model gives for the conjugated channel.
  hmd::GroupIn in{};
  in.layers = job.layers;
  in.mask = job.mask;
  in.reg = job.reg;
  in.num_ant = kNumAnt;
  in.h = group.h;
  if (job.downlink) {
    for (auto& row : in.h) {
      for (auto& value : row) value.im = -value.im;
    }
  }
  const hmd::WeightOut out = hmd::weight_build(in);
  group.f_expect = out.f;
  group.a_expect.assign(kNumLayers * (kNumLayers + 1) / 2, hmd::Cx{0, 0});
  for (int row = 0; row < job.layers; ++row) {
    for (int column = row; column < job.layers; ++column) {
      group.a_expect[packed_index(row, column)] = out.A[row][column];
    }
  }
  groups_.push_back(group);
}

uint32_t GramBench::beat_lane(const Group& group, int block, int layer, int lane) const {
  const hmd::Cx& value = group.h[block * kLanes + lane][layer];
  return (static_cast<uint32_t>(value.im & 0xFFFF) << 16) |
         static_cast<uint32_t>(value.re & 0xFFFF);
}

void GramBench::program_bank(const Job& job) {
  auto& desc = job.bank ? top_.bank1_desc : top_.bank0_desc;
  clear_port(desc);
  set_bits(desc, kDescTag, 8, static_cast<uint64_t>(job.tag));
  set_bits(desc, kDescDir, 1, job.downlink ? 1 : 0);
  set_bits(desc, kDescLayers, 5, static_cast<uint64_t>(job.layers));
  set_bits(desc, kDescGroups, 10, static_cast<uint64_t>(job.groups));
  set_bits(desc, kDescMask, 64, job.mask);
  set_bits(desc, kDescReg, 32, job.reg);
}

// Reset the unit
void GramBench::reset() {
  top_.rst_n = 0;
  top_.kill = 0;
  top_.s_ce_valid = 0;
  top_.arr_op_valid = 0;
  top_.ceb_rd_en = 0;
  top_.ceb_release = 0;
  top_.gh_take = 0;
  for (int cycle = 0; cycle < 5; ++cycle) bench_.tick(top_);
  top_.rst_n = 1;
  bench_.tick(top_);
}

// Set the kill levels and offer a beat
void GramBench::start_cycle() {
  pick_group();
  raise_kills();
  top_.kill = kill_;
  drive_beat();
  drive_op();
  drive_reads();
}

void GramBench::pick_group() {
  if (current_ >= 0 || next_group_ >= groups_.size()) return;
  const Group& next = groups_[next_group_];
  const Job& job = jobs_[next.job];

  // Reuse a context only after its kill level has dropped
  if (!job.killed && ((kill_ >> job.ctx) & 1)) return;
  current_ = static_cast<int>(next_group_++);
  beat_ = 0;
  knobs_ = job.knobs;
  if (next.index == 0) program_bank(job);
}

void GramBench::raise_kills() {
  // Kill while the finished group waits
  if (kill_waiting_pending_ >= 0) {
    Job& job = jobs_[groups_[kill_waiting_pending_].job];
    job.killed = true;
    job.kill_cycle = bench_.cycle();
    kill_ |= static_cast<uint8_t>(1u << job.ctx);
    kill_waiting_pending_ = -1;
  }

  // Kill a given number of cycles after a given number of accepted beats
  for (size_t index = 0; index < groups_.size() && index < next_group_; ++index) {
    const Group& group = groups_[index];
    Job& job = jobs_[group.job];
    if (job.killed || job.kill_waiting || job.kill_group != group.index) continue;
    if (!job.kill_armed && group.accepted >= job.kill_after) {
      job.kill_armed = true;
      job.kill_trigger = bench_.cycle() + static_cast<uint64_t>(job.kill_delay);
    }
    if (job.kill_armed && bench_.cycle() >= job.kill_trigger) {
      job.killed = true;
      job.kill_cycle = bench_.cycle();
      kill_ |= static_cast<uint8_t>(1u << job.ctx);
    }
  }

  // Lower a kill once every beat of the job has been offered
  for (size_t index = 0; index < jobs_.size(); ++index) {
    Job& job = jobs_[index];
    if (!job.killed || job.kill_lowered) continue;
    bool offered = true;
    for (size_t group = 0; group < groups_.size(); ++group) {
      if (groups_[group].job == static_cast<int>(index) &&
          (group >= next_group_ || static_cast<int>(group) == current_)) {
        offered = false;
      }
    }
    if (offered && bench_.cycle() > job.kill_cycle + 8 &&
        (holder_ < 0 || groups_[holder_].job != static_cast<int>(index))) {
      kill_ &= static_cast<uint8_t>(~(1u << job.ctx));
      job.kill_lowered = true;
    }
  }
}

void GramBench::drive_beat() {
  if (current_ < 0) {
    top_.s_ce_valid = 0;
    return;
  }

  Group& group = groups_[current_];
  if (!group.presenting) {
    if (bench_.chance(knobs_.gap)) {
      top_.s_ce_valid = 0;
      return;
    }
    group.presenting = true;
    if (beat_ == 0) group.first_present = bench_.cycle();
  }

  const int layers = jobs_[group.job].layers;
  const int block = group.blocks[beat_ / layers];
  const int layer = beat_ % layers;
  for (int lane = 0; lane < kLanes; ++lane) {
    top_.s_ce_data[lane] = beat_lane(group, block, layer, lane);
  }
  top_.s_ce_valid = 1;
  top_.s_ce_tok = group.tok;
  top_.s_ce_block = static_cast<uint8_t>(block);
  top_.s_ce_layer = static_cast<uint8_t>(layer);
  top_.s_ce_last = (beat_ == static_cast<int>(group.blocks.size()) * layers - 1) ? 1 : 0;
}

// Issue Cholesky-side array ops with an exact expected sum
void GramBench::drive_op() {
  top_.arr_op_valid = 0;
  if (!bench_.chance(knobs_.op_rate)) return;

  PendingOp op{};
  op.due = bench_.cycle() + kArrayLatency;
  op.tag = next_op_tag_++;
  const bool conj = bench_.chance(0.5);
  clear_port(top_.arr_op_a);
  clear_port(top_.arr_op_b);
  for (int slot = 0; slot < kSlots; ++slot) {
    hmd::Cx sum{0, 0};
    for (int term = 0; term < kLanes; ++term) {
      if (bench_.chance(0.1)) continue;
      const int64_t a_re = bench_.signed_value(kCholW);
      const int64_t a_im = bench_.signed_value(kCholW);
      const int64_t b_re = bench_.signed_value(kWorkW);
      const int64_t b_im = bench_.signed_value(kWorkW);
      const int index = slot * kLanes + term;
      set_bits(top_.arr_op_a, index * 2 * kCholW, kCholW, static_cast<uint64_t>(a_re));
      set_bits(top_.arr_op_a, index * 2 * kCholW + kCholW, kCholW, static_cast<uint64_t>(a_im));
      set_bits(top_.arr_op_b, index * 2 * kWorkW, kWorkW, static_cast<uint64_t>(b_re));
      set_bits(top_.arr_op_b, index * 2 * kWorkW + kWorkW, kWorkW, static_cast<uint64_t>(b_im));
      const int64_t a_im_used = conj ? -a_im : a_im;
      sum.re += a_re * b_re - a_im_used * b_im;
      sum.im += a_re * b_im + a_im_used * b_re;
    }
    op.sum[slot] = sum;
  }
  top_.arr_op_valid = 1;
  top_.arr_op_conj_a = conj ? 1 : 0;
  top_.arr_op_tag = op.tag;
  ops_.push_back(op);
  ++op_count_;
}

// Read back and release the slots handed over
void GramBench::drive_reads() {
  top_.ceb_rd_en = 0;
  top_.ceb_release = 0;
  if (held_.empty()) return;

  const size_t pick = bench_.uniform(0, held_.size() - 1);
  HeldSlot& held = held_[pick];
  if (!held.reads.empty()) {
    if (!bench_.chance(knobs_.read_rate)) return;
    const std::pair<int, int> next = held.reads.back();
    held.reads.pop_back();
    top_.ceb_rd_en = 1;
    top_.ceb_rd_slot = static_cast<uint8_t>(held.slot);
    top_.ceb_rd_block = static_cast<uint8_t>(next.first);
    top_.ceb_rd_layer = static_cast<uint8_t>(next.second);
    read_ = {held.group, next.first, next.second};
    read_pending_ = true;
    return;
  }
  if (held.release_wait > 0) {
    --held.release_wait;
    return;
  }
  top_.ceb_release = 1;
  top_.ceb_rd_slot = static_cast<uint8_t>(held.slot);
  progress_cycle_ = bench_.cycle();
  held_.erase(held_.begin() + static_cast<long>(pick));
}

// Check the outputs of this cycle
void GramBench::observe() {
  top_.gh_take = 0;
  top_.eval();

  // Compare array results
  if (!ops_.empty() && ops_.front().due == bench_.cycle()) {
    const PendingOp& op = ops_.front();
    bench_.check(top_.arr_res_valid == 1, "array result missing for tag %u", op.tag);
    bench_.check(top_.arr_res_tag == op.tag, "array tag %u, expected %u", top_.arr_res_tag, op.tag);
    for (int slot = 0; slot < kPortSlots; ++slot) {
      const int64_t re = sign_extend(get_bits(top_.arr_res_sum, slot * 2 * kSumW, kSumW), kSumW);
      const int64_t im =
          sign_extend(get_bits(top_.arr_res_sum, slot * 2 * kSumW + kSumW, kSumW), kSumW);
      const hmd::Cx want = (slot < kSlots) ? op.sum[slot] : hmd::Cx{0, 0};
      bench_.check(re == want.re && im == want.im,
                   "array tag %u slot %d sum (%lld, %lld), expected (%lld, %lld)", op.tag, slot,
                   static_cast<long long>(re), static_cast<long long>(im),
                   static_cast<long long>(want.re), static_cast<long long>(want.im));
    }
    ops_.pop_front();
  } else {
    bench_.check(top_.arr_res_valid == 0, "array result with no op 8 cycles before");
  }

  // Compare ownership outputs
  const uint8_t busy_expect =
      (holder_ >= 0) ? static_cast<uint8_t>(1u << jobs_[groups_[holder_].job].ctx) : 0;
  bench_.check(top_.gram_busy_ctx == busy_expect, "gram_busy_ctx %x, expected %x",
               top_.gram_busy_ctx, busy_expect);
  if (expect_drop_ctx_ >= 0) {
    bench_.check(top_.gram_group_drop == 1 && top_.gram_drop_ctx == expect_drop_ctx_,
                 "drop of ctx %d missing", expect_drop_ctx_);
    expect_drop_ctx_ = -1;
    ++dropped_;
  } else {
    bench_.check(top_.gram_group_drop == 0, "unexpected drop of ctx %d", top_.gram_drop_ctx);
  }

  // Take and compare the hand-over
  taking_ = false;
  if (top_.gh_valid) {
    const bool ok = holder_ >= 0;
    bench_.check(ok, "gh_valid with no group in the accumulators");
    if (ok) {
      Group& group = groups_[holder_];
      const Job& job = jobs_[group.job];
      if (!holder_seen_ready_) {
        holder_seen_ready_ = true;
        take_wait_ = static_cast<int>(bench_.uniform(0, knobs_.take_delay));
        if (job.timed) {
          std::printf("[gram] %s group: %d layers, %zu blocks, %d CE stalls, "
                      "gram tail %llu cycles\n",
                      job.phase, job.layers, group.blocks.size(), group.stalls,
                      static_cast<unsigned long long>(bench_.cycle() - group.last_accept));
          if (job.layers <= std::max(1, kNumLayers / 2)) {
            bench_.check(group.stalls == 0, "%d CE stalls at %d layers", group.stalls, job.layers);
          } else {
            bench_.check(group.stalls < static_cast<int>(group.blocks.size()),
                         "%d CE stalls at %d layers", group.stalls, job.layers);
          }
        }
      }
      if (job.kill_waiting && job.kill_group == group.index && !job.killed) {
        kill_waiting_pending_ = holder_;
      } else if ((kill_ >> job.ctx) & 1) {
        // Leave a killed group, as hmd_chol does
      } else if (take_wait_ > 0) {
        --take_wait_;
      } else {
        top_.gh_take = 1;
        taking_ = true;
        top_.eval();
        bench_.check(top_.gh_tok == group.tok, "gh_tok %x, expected %x", top_.gh_tok, group.tok);
        const int f = static_cast<int>(sign_extend(top_.gh_f, 5));
        bench_.check(f == group.f_expect, "job %d group %d f %d, expected %d", group.job,
                     group.index, f, group.f_expect);
        int mismatches = 0;
        for (size_t index = 0; index < group.a_expect.size(); ++index) {
          const int lsb = static_cast<int>(index) * 2 * kCholW;
          const int64_t re = sign_extend(get_bits(top_.gh_a, lsb, kCholW), kCholW);
          const int64_t im = sign_extend(get_bits(top_.gh_a, lsb + kCholW, kCholW), kCholW);
          const hmd::Cx& want = group.a_expect[index];
          if (re != want.re || im != want.im) {
            if (++mismatches <= 3) {
              bench_.check(false, "job %d group %d A word %zu (%lld, %lld), expected (%lld, %lld)",
                           group.job, group.index, index, static_cast<long long>(re),
                           static_cast<long long>(im), static_cast<long long>(want.re),
                           static_cast<long long>(want.im));
            }
          } else {
            bench_.check(true, "");
          }
        }
        if (mismatches > 3) {
          bench_.check(false, "job %d group %d: %d A words differ", group.job, group.index,
                       mismatches);
        }
      }
    }
  }
}

void GramBench::end_cycle() {
  const bool beat_valid = top_.s_ce_valid;
  const bool beat_ready = top_.s_ce_ready;
  const bool killed_now = (kill_ >> (current_ >= 0 ? jobs_[groups_[current_].job].ctx : 0)) & 1;
  const bool was_read = read_pending_ && top_.ceb_rd_en;
  const PendingRead read = read_;

  // Expect the group in the accumulators to be dropped
  if (holder_ >= 0 && ((kill_ >> jobs_[groups_[holder_].job].ctx) & 1)) {
    expect_drop_ctx_ = jobs_[groups_[holder_].job].ctx;
    holder_ = -1;
  }

  bench_.tick(top_);

  // Count the accepted beat
  if (current_ >= 0 && beat_valid) {
    Group& group = groups_[current_];
    const int layers = jobs_[group.job].layers;
    const int beats = static_cast<int>(group.blocks.size()) * layers;
    if (beat_ready) {
      if (!killed_now) {
        if (beat_ == 0) {
          bench_.check(holder_ < 0, "first beat of a group accepted while another is held");
          holder_ = current_;
          holder_seen_ready_ = false;
        } else {
          bench_.check(holder_ == current_, "beat accepted for a group not in the accumulators");
        }
      }
      group.accepted += 1;
      group.last_accept = bench_.cycle() - 1;
      group.presenting = false;
      ++beat_;
      progress_cycle_ = bench_.cycle();
      if (beat_ == beats) current_ = -1;
    } else if (beat_ > 0) {
      ++group.stalls;
    }
  }

  // Hold the slot handed over
  if (taking_) {
    Group& group = groups_[holder_];
    group.taken = true;
    HeldSlot held{};
    held.slot = top_.gh_ce_slot;
    held.group = holder_;
    for (int block : group.blocks) {
      for (int layer = 0; layer < jobs_[group.job].layers; ++layer) {
        held.reads.emplace_back(block, layer);
      }
    }
    for (int index = static_cast<int>(held.reads.size()) - 1; index > 0; --index) {
      std::swap(held.reads[index], held.reads[bench_.uniform(0, index)]);
    }
    held.release_wait = static_cast<int>(bench_.uniform(0, knobs_.release_delay));
    held_.push_back(held);
    holder_ = -1;
    ++handed_;
    progress_cycle_ = bench_.cycle();
  }

  // Compare read data, one cycle after the read
  if (was_read) {
    const Group& group = groups_[read.group];
    int errors = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (top_.ceb_rd_data[lane] != beat_lane(group, read.block, read.layer, lane)) ++errors;
    }
    bench_.check(errors == 0, "buffer read of job %d group %d block %d layer %d: %d lanes differ",
                 group.job, group.index, read.block, read.layer, errors);
    ++read_count_;
    read_pending_ = false;
    progress_cycle_ = bench_.cycle();
  }
}

void GramBench::run() {
  const char* phase = "";
  progress_cycle_ = bench_.cycle();
  while (true) {
    start_cycle();
    observe();
    end_cycle();

    if (current_ >= 0 && jobs_[groups_[current_].job].phase != phase) {
      phase = jobs_[groups_[current_].job].phase;
      bench_.progress(phase);
    }
    if (next_group_ == groups_.size() && current_ < 0 && holder_ < 0 && held_.empty() &&
        ops_.empty() && !read_pending_ && expect_drop_ctx_ < 0) {
      break;
    }
    if (bench_.cycle() > progress_cycle_ + kWatchdog) {
      bench_.check(false, "no progress for %d cycles (group %d, holder %d)", kWatchdog, current_,
                   holder_);
      return;
    }
  }

  // Idle, where every output must stay quiet
  knobs_ = Knobs{};
  for (int cycle = 0; cycle < 32; ++cycle) {
    start_cycle();
    observe();
    end_cycle();
  }
  bench_.check(top_.s_ce_ready == 1, "s_ce_ready low with the accumulators and slots free");
}

int GramBench::report() {
  int expected = 0;
  int kills = 0;
  for (const Job& job : jobs_) {
    if (job.kill_group >= 0) {
      ++kills;
      bench_.check(job.killed, "job %d (%s) was never killed", static_cast<int>(&job - &jobs_[0]),
                   job.phase);
    }
  }
  for (const Group& group : groups_) {
    const Job& job = jobs_[group.job];
    if (!job.killed) {
      ++expected;
      bench_.check(group.taken, "job %d group %d was never handed over", group.job, group.index);
    } else if (group.taken) {
      ++expected;
    }
  }
  bench_.check(handed_ == expected, "%d groups handed over, expected %d", handed_, expected);
  bench_.check(dropped_ >= kills - 1, "only %d of %d kills dropped a group", dropped_, kills);
  std::printf("[gram] %d groups handed over, %d kills, %d groups dropped, %llu array ops, "
              "%llu buffer reads\n",
              handed_, kills, dropped_, static_cast<unsigned long long>(op_count_),
              static_cast<unsigned long long>(read_count_));
  bench_.progress("done");
  return bench_.finish(10000);
}

}  // namespace

int main(int argc, char** argv) {
  GramBench bench(argc, argv);
  bench.build_jobs();
  bench.reset();
  bench.run();
  return bench.report();
}
