// Random job sequences with errors

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kSequenceTimeout = 400000;
constexpr uint64_t kQuietCycles = 10000;
constexpr int kDefaultSequences = 12;
constexpr int kFirstForeignTag = 200;
constexpr int kQueueDepth = 8;

// What goes wrong with one job. The data port is RX for an uplink job and
// SYM for a downlink job.
enum class Fault {
  kNone,
  kAbortQueued,
  kAbortBuild,
  kAbortApply,
  kAbortLate,
  kTagFirstCe,
  kTagMidCe,
  kTagFirstData,
  kTagMidData,
  kGroupCe,
  kGroupData,
  kSymbolData,
  kShortCe,
  kShortData,
  kLongCe,
  kLongData,
  kCount,
};

const char* fault_name(Fault fault, bool downlink = false) {
  static const char* const kNames[] = {
      "clean",         "abort queued",  "abort in build",   "abort in apply",   "abort after input",
      "CE tag first",  "CE tag mid",    "RX tag first",     "RX tag mid",       "CE group index",
      "RX group index", "RX symbol index", "CE short",      "RX short",         "CE long",
      "RX long",       "sweeping job"};
  static const char* const kSymNames[] = {"SYM tag first", "SYM tag mid", "SYM group index", "SYM symbol index",
                                          "SYM short", "SYM long"};
  if (downlink) {
    switch (fault) {
      case Fault::kTagFirstData:
        return kSymNames[0];
      case Fault::kTagMidData:
        return kSymNames[1];
      case Fault::kGroupData:
        return kSymNames[2];
      case Fault::kSymbolData:
        return kSymNames[3];
      case Fault::kShortData:
        return kSymNames[4];
      case Fault::kLongData:
        return kSymNames[5];
      default:
        break;
    }
  }
  return kNames[int(fault)];
}

int fault_status(Fault fault) {
  switch (fault) {
    case Fault::kNone:
      return hmd::kStOk;
    case Fault::kAbortQueued:
    case Fault::kAbortBuild:
    case Fault::kAbortApply:
    case Fault::kAbortLate:
      return hmd::kStAbort;
    case Fault::kTagFirstCe:
    case Fault::kTagMidCe:
    case Fault::kTagFirstData:
    case Fault::kTagMidData:
      return hmd::kStTag;
    case Fault::kGroupCe:
    case Fault::kGroupData:
    case Fault::kSymbolData:
      return hmd::kStIndex;
    case Fault::kShortCe:
    case Fault::kShortData:
      return hmd::kStShort;
    default:
      return hmd::kStLong;
  }
}

// Pushes that the block must refuse
enum class Refusal {
  kDownlink,
  kDownlinkJacobi,
  kJacobi,
  kRangeGroups,
  kRangeGsize,
  kRangeLayers,
  kRangeScale,
  kFewAntennas,
  kLayers,
  kTagUsed,
  kCount,
  // Drawn only when the build has the K-best mode
  kKbestMode,
  kKbestDownlink,
  kKbestLayers,
  kKbestOutsel,
  kKbestEnd,
};

const char* refusal_name(Refusal refusal) {
  static const char* const kNames[] = {"downlink",    "downlink Jacobi", "uplink Jacobi", "0 groups",
                                       "GSIZE 3",     "17 layers",       "LLR scale 0",   "7 antennas",
                                       "L above antennas", "tag in use",      "",
                                       "K-best with MODE 1", "K-best downlink", "K-best above 8 layers",
                                       "K-best symbols"};
  return kNames[int(refusal)];
}

// One step of a sequence
struct Item {
  enum Kind { kJob, kRefused, kWindowClose, kBurst } kind = kJob;
  JobSpec spec;
  Fault fault = Fault::kNone;
  int fault_group = 0;
  int fault_beat = 0;
  int delay = 0;          // abort delay, or cycles to wait before the step
  Refusal refusal = Refusal::kDownlink;
  uint32_t ports = 0;     // WIN_CLOSE bits
  int burst_jobs = 0;
  bool send_dead = true;  // a dead job's beats are still sent
  double snr = 20.0;
};

// Live state of a job of the sequence
struct MixJob {
  Item item;
  JobRun* run = nullptr;
  uint64_t ce_total = 0;
  uint64_t data_total = 0;
  bool abort_armed = false;
  bool abort_sent = false;
  uint64_t abort_at = 0;
};

// Counts taken input beats per tag, then passes every transfer on
class Tally : public Observer {
 public:
  Tally(Host* host, bool verbose) : host_(host), verbose_(verbose) {}

  void on_input(int port, const hmd::Beat& beat, uint64_t cycle) override {
    const int tag = int(beat.user & 0xFF);
    if (verbose_ && tag != last_tag_[port]) {
      static const char* const kPorts[] = {"CE", "RX", "SYM"};
      std::printf("  cycle %llu: %s takes tag %d from group %u symbol %u on\n", (unsigned long long)cycle,
                  kPorts[port], tag, (beat.user >> hmd::kUserGroupLsb) & 0x3FF,
                  (beat.user >> hmd::kUserSymbolLsb) & 0xF);
    }
    last_tag_[port] = tag;
    taken_[port][tag]++;
    host_->on_input(port, beat, cycle);
  }
  // A job can end before the read-back of its push registers it with the
  // host, so its beats wait here until then
  void on_output(int port, const hmd::Beat& beat, uint64_t cycle) override {
    const int tag = int(beat.user & 0xFF);
    if (tag == pushing_ && host_->live(tag) == nullptr) {
      deferred_.push_back(Deferred{port, beat, cycle});
      return;
    }
    host_->on_output(port, beat, cycle);
  }
  void on_reset() override {
    for (auto& port : taken_) port.clear();
    deferred_.clear();
    pushing_ = -1;
    host_->on_reset();
  }
  void pushing(int tag) { pushing_ = tag; }
  void pushed() {
    pushing_ = -1;
    for (const Deferred& entry : deferred_) host_->on_output(entry.port, entry.beat, entry.cycle);
    deferred_.clear();
  }
  uint64_t taken(int port, int tag) const {
    auto found = taken_[port].find(tag);
    return found == taken_[port].end() ? 0 : found->second;
  }

 private:
  struct Deferred {
    int port;
    hmd::Beat beat;
    uint64_t cycle;
  };

  Host* host_;
  bool verbose_;
  int pushing_ = -1;
  std::vector<Deferred> deferred_;
  int last_tag_[hmd::kInPorts] = {-1, -1, -1};
  std::map<int, uint64_t> taken_[hmd::kInPorts];
};

std::vector<int> numbers(const std::string& list) {
  std::vector<int> values;
  for (size_t at = 0; at < list.size();) {
    values.push_back(std::atoi(list.c_str() + at));
    const size_t comma = list.find(',', at);
    at = comma == std::string::npos ? list.size() : comma + 1;
  }
  return values;
}

uint64_t sequence_seed(uint64_t seed, int sequence) {
  uint64_t value = seed * 0x9E3779B97F4A7C15ull + uint64_t(sequence) * 0xBF58476D1CE4E5B9ull + 1;
  value ^= value >> 31;
  return value;
}

// Layer powers with a random spread of up to 24 dB, one layer at each end.
// Powers of layers at or above L are ignored and may be zero.
void draw_powers(Rng& rng, JobSpec* spec) {
  const double spread = std::min(251.0, std::pow(10.0, uniform(rng, 0.0, 24.0) / 10.0));
  const double top = uniform(rng, 2048.0, 65535.0);
  const double bottom = std::max(1.0, std::ceil(top / spread));
  for (int layer = 0; layer < 16; ++layer) {
    uint32_t value = uint32_t(std::lround(uniform(rng, bottom, top)));
    if (layer >= spec->layers && chance(rng, 0.3)) value = 0;
    spec->set_power(layer, value);
  }
  const int high = uniform_int(rng, 0, spec->layers - 1);
  const int low = uniform_int(rng, 0, spec->layers - 1);
  spec->set_power(high, uint32_t(top));
  spec->set_power(low, uint32_t(bottom));
}

// Jobs of every kind: uplink exact, uplink Jacobi and downlink. A Jacobi
// sequence draws more of its uplink jobs in Jacobi mode.
JobSpec draw_spec(Rng& rng, bool small, bool jacobi = false) {
  JobSpec spec;
  const int antennas = small ? uniform_int(rng, 8, 16) : uniform_int(rng, 8, kNumAnt);
  spec.mask = random_mask(rng, antennas);
  spec.layers = uniform_int(rng, 1, std::min(kNumLayers, antennas));
  spec.gsize = small ? 0 : uniform_int(rng, 0, 2);
  spec.groups = small ? 1 : (spec.gsize == 2 ? uniform_int(rng, 1, 2) : uniform_int(rng, 1, 4));
  spec.mod = chance(rng, 0.3) ? uint32_t(0x55555555u) * uint32_t(uniform_int(rng, 0, 3)) : uint32_t(rng());
  spec.symbols_out = chance(rng, 0.3);
  spec.llr_scale = uint32_t(uniform_int(rng, 64, 4096));
  spec.reg = chance(rng, 0.1) ? 0 : reg_for(uniform(rng, 5.0, 35.0));

  spec.downlink = chance(rng, 0.35);
  if (spec.downlink) {
    draw_powers(rng, &spec);
    return spec;
  }
  if (chance(rng, jacobi ? 0.7 : 0.3)) {
    static const uint32_t kWeights[] = {32768, 16384, 1};
    spec.jacobi = true;
    spec.iterations = uniform_int(rng, 1, 4);
    const int pick = uniform_int(rng, 0, 3);
    spec.jacobi_weight = pick < 3 ? kWeights[pick] : uint32_t(uniform_int(rng, 1, 32768));
  }
  return spec;
}

// Picks a fault the job's shape allows
void draw_fault(Rng& rng, Item* item) {
  const JobSpec& spec = item->spec;
  item->fault = chance(rng, 0.45) ? Fault::kNone : Fault(uniform_int(rng, 1, int(Fault::kCount) - 1));
  if (item->fault == Fault::kAbortBuild && spec.groups < 2) item->fault = Fault::kAbortApply;
  if (item->fault == Fault::kShortCe && spec.ce_beats() < 2) item->fault = Fault::kLongCe;
  const int data_beats = spec.downlink ? spec.sym_beats() : spec.rx_beats();
  item->fault_group = uniform_int(rng, 0, spec.groups - 1);
  switch (item->fault) {
    case Fault::kAbortBuild:
      item->fault_group = uniform_int(rng, 1, spec.groups - 1);
      item->delay = uniform_int(rng, 40, 420);
      break;
    case Fault::kAbortApply:
      item->fault_beat = uniform_int(rng, 0, spec.groups * spec.elements() * spec.beats_per_element() - 1);
      break;
    case Fault::kAbortLate:
      item->delay = uniform_int(rng, 0, 300);
      break;
    case Fault::kTagMidCe:
    case Fault::kGroupCe:
      item->fault_beat = uniform_int(rng, 0, spec.ce_beats() - 1);
      break;
    case Fault::kShortCe:
      item->fault_beat = uniform_int(rng, 0, spec.ce_beats() - 2);
      break;
    case Fault::kTagMidData:
    case Fault::kGroupData:
    case Fault::kSymbolData:
      item->fault_beat = uniform_int(rng, 0, data_beats - 1);
      break;
    case Fault::kShortData:
      item->fault_beat = uniform_int(rng, 0, data_beats - 2);
      break;
    default:
      break;
  }
  item->send_dead = chance(rng, 0.5);
}

std::string describe(const Item& item) {
  switch (item.kind) {
    case Item::kRefused:
      return format("refused push of tag %d (%s)", item.spec.tag, refusal_name(item.refusal));
    case Item::kWindowClose:
      return format("WIN_CLOSE 0x%x after %d cycles", item.ports, item.delay);
    case Item::kBurst:
      return format("queue filled with %d one-group jobs while disabled, then a QUEUE_FULL push", item.burst_jobs);
    default:
      break;
  }
  std::string text = item.spec.describe() + " [" + fault_name(item.fault, item.spec.downlink);
  switch (item.fault) {
    case Fault::kNone:
      break;
    case Fault::kAbortQueued:
      text += item.send_dead ? ", beats sent" : ", no beats";
      break;
    case Fault::kAbortBuild:
      text += format(" %d cycles after group %d's estimates", item.delay, item.fault_group);
      break;
    case Fault::kAbortApply:
      text += format(" at output beat %d", item.fault_beat);
      break;
    case Fault::kAbortLate:
      text += format(" %d cycles after the last input beat", item.delay);
      break;
    case Fault::kTagFirstCe:
    case Fault::kTagFirstData:
    case Fault::kLongCe:
    case Fault::kLongData:
      text += format(", group %d", item.fault_group);
      break;
    default:
      text += format(", group %d beat %d", item.fault_group, item.fault_beat);
      break;
  }
  return text + "]";
}

// An uplink job of the sequence in K-best mode, LLR output and at most 8 layers
void make_kbest(JobSpec* spec) {
  spec->downlink = false;
  spec->jacobi = false;
  spec->kbest = true;
  spec->symbols_out = false;
  spec->layers = std::min(spec->layers, 8);
}

// K-best jobs and refusals join the sequence only on a build with the mode,
// so that the sequences of a build without it are drawn as before
std::vector<Item> draw_sequence(Rng& rng, bool jacobi, bool kbest) {
  std::vector<Item> items;
  std::set<int> tags;
  auto draw_tag = [&]() {
    int tag = uniform_int(rng, 0, kFirstForeignTag - 1);
    while (!tags.insert(tag).second) tag = (tag + 1) % kFirstForeignTag;
    return tag;
  };
  const int jobs = uniform_int(rng, 3, 7);
  for (int index = 0; index < jobs; ++index) {
    Item item;
    item.spec = draw_spec(rng, false, jacobi);
    item.spec.tag = draw_tag();
    item.snr = uniform(rng, 5.0, 35.0);
    if (kbest && chance(rng, 0.35)) make_kbest(&item.spec);
    draw_fault(rng, &item);
    item.delay = item.fault == Fault::kAbortBuild || item.fault == Fault::kAbortLate ? item.delay
                                                                                      : uniform_int(rng, 0, 400);
    items.push_back(item);

    // Refused pushes, window closes and a full queue between the jobs
    if (chance(rng, 0.35)) {
      Item refused;
      refused.kind = Item::kRefused;
      refused.refusal = Refusal(uniform_int(rng, 0, int(Refusal::kCount) - 1));
      if (kbest && chance(rng, 0.3)) {
        refused.refusal = Refusal(uniform_int(rng, int(Refusal::kKbestMode), int(Refusal::kKbestEnd) - 1));
      }
      refused.spec = draw_spec(rng, true);
      refused.spec.tag = draw_tag();
      items.push_back(refused);
    }
    if (chance(rng, 0.12)) {
      Item close;
      close.kind = Item::kWindowClose;
      close.ports = uint32_t(uniform_int(rng, 1, 7));
      close.delay = uniform_int(rng, 0, 2000);
      items.push_back(close);
    }
  }
  if (chance(rng, 0.15)) {
    Item burst;
    burst.kind = Item::kBurst;
    burst.burst_jobs = 8;
    items.insert(items.begin() + uniform_int(rng, 0, int(items.size())), burst);
  }
  return items;
}

// Descriptor of a push that must be refused, and the reason it must give
// Once the downlink or Jacobi mode is built (CONFIG bits 25 and 26), their
// pushes here are made invalid in another way
int make_refused(Rng& rng, Refusal refusal, uint32_t config, JobSpec* spec) {
  for (uint32_t& power : spec->power) power = 0x40004000;
  const bool downlink_built = (config >> 25) & 1;
  const bool jacobi_built = (config >> 26) & 1;
  switch (refusal) {
    case Refusal::kDownlink:
      spec->downlink = true;
      spec->jacobi = false;
      if (!downlink_built) return hmd::kRsnNotBuilt;
      spec->layers = 2;
      spec->power[0] = 0x0001FFFF;
      return hmd::kRsnPower;
    case Refusal::kDownlinkJacobi:
      spec->downlink = true;
      spec->jacobi = true;
      return hmd::kRsnDlJacobi;
    case Refusal::kJacobi:
      spec->jacobi = true;
      spec->iterations = uniform_int(rng, 1, 4);
      if (!jacobi_built) return hmd::kRsnNotBuilt;
      spec->jacobi_weight = 0;
      return hmd::kRsnRange;
    case Refusal::kRangeGroups:
      spec->groups = 0;
      return hmd::kRsnRange;
    case Refusal::kRangeGsize:
      spec->gsize = 3;
      return hmd::kRsnRange;
    case Refusal::kRangeLayers:
      spec->layers = kNumLayers + 1;
      return hmd::kRsnRange;
    case Refusal::kRangeScale:
      spec->llr_scale = 0;
      return hmd::kRsnRange;
    case Refusal::kFewAntennas:
      spec->mask = random_mask(rng, 7);
      spec->layers = 1;
      return hmd::kRsnFewAnt;
    case Refusal::kLayers:
      // A build of fewer than nine layers refuses nine layers on range
      if (kNumLayers < 9) {
        spec->layers = kNumLayers + 1;
        return hmd::kRsnRange;
      }
      spec->mask = random_mask(rng, 8);
      spec->layers = 9;
      return hmd::kRsnLayers;
    case Refusal::kKbestMode:
      make_kbest(spec);
      spec->jacobi = true;
      return hmd::kRsnRange;
    case Refusal::kKbestDownlink:
      make_kbest(spec);
      spec->downlink = true;
      return 10;
    case Refusal::kKbestLayers:
      make_kbest(spec);
      spec->mask = random_mask(rng, std::max(9, std::min(16, kNumAnt)));
      spec->layers = 9;
      return kNumLayers < 9 ? hmd::kRsnRange : 11;
    case Refusal::kKbestOutsel:
      make_kbest(spec);
      spec->symbols_out = true;
      return 12;
    default:
      return hmd::kRsnTagUsed;
  }
}

uint32_t with_tag(uint32_t user, int tag) {
  return (user & ~0xFFu) | uint32_t(tag & 0xFF);
}

// Applies the job's fault to its beats
void corrupt(Rng& rng, const Item& item, int foreign, JobBeats* beats) {
  const size_t group = size_t(item.fault_group);
  const size_t beat_index = size_t(item.fault_beat);
  std::vector<hmd::Beat>& ce = beats->ce[group];
  std::vector<hmd::Beat>& data = item.spec.downlink ? beats->sym[group] : beats->rx[group];
  switch (item.fault) {
    case Fault::kTagFirstCe:
      ce[0].user = with_tag(ce[0].user, foreign);
      break;
    case Fault::kTagMidCe:
      ce[beat_index].user = with_tag(ce[beat_index].user, foreign);
      break;
    case Fault::kTagFirstData:
      data[0].user = with_tag(data[0].user, foreign);
      break;
    case Fault::kTagMidData:
      data[beat_index].user = with_tag(data[beat_index].user, foreign);
      break;
    case Fault::kGroupCe:
    case Fault::kGroupData: {
      hmd::Beat& beat = item.fault == Fault::kGroupCe ? ce[beat_index] : data[beat_index];
      int wrong = uniform_int(rng, 0, 1022);
      if (wrong >= int(group)) wrong++;
      beat.user = (beat.user & ~(0x3FFu << hmd::kUserGroupLsb)) | (uint32_t(wrong) << hmd::kUserGroupLsb);
      break;
    }
    case Fault::kSymbolData: {
      hmd::Beat& beat = data[beat_index];
      const int symbol = int((beat.user >> hmd::kUserSymbolLsb) & 0xF);
      int wrong = uniform_int(rng, 0, 14);
      if (wrong >= symbol) wrong++;
      beat.user = (beat.user & ~(0xFu << hmd::kUserSymbolLsb)) | (uint32_t(wrong) << hmd::kUserSymbolLsb);
      break;
    }
    case Fault::kShortCe:
      ce[beat_index].last = true;
      break;
    case Fault::kShortData:
      data[beat_index].last = true;
      break;
    case Fault::kLongCe:
      ce.back().last = false;
      break;
    case Fault::kLongData:
      data.back().last = false;
      break;
    default:
      break;
  }
}

class Sequence {
 public:
  Sequence(Bench& bench, Host& host, Tally& tally, int index, const std::vector<Item>& items, bool jacobi)
      : bench_(bench), host_(host), tally_(tally), index_(index), jacobi_(jacobi) {
    for (const Item& item : items) used_tags_.insert(item.spec.tag);
  }

  bool run(const std::vector<Item>& items, std::map<std::string, int>* coverage);

 private:
  int fresh_tag();
  int foreign_tag();
  void step();
  bool wait(uint64_t cycles);
  bool wait_for(const std::function<bool()>& done, uint64_t limit, const char* what);
  MixJob* push_job(const Item& item, bool send);
  void send(MixJob* job);
  void refused(const Item& item);
  void expect_refusal(const JobSpec& spec, int expected, const std::string& what);
  void burst(Rng& rng);
  void close_windows(uint32_t ports);
  void check_triggers();
  bool finish();
  void progress(const std::string& text);
  void service();

  Bench& bench_;
  Host& host_;
  Tally& tally_;
  int index_;
  bool jacobi_;
  std::vector<std::unique_ptr<MixJob>> jobs_;
  std::set<int> used_tags_;
  uint32_t config_ = 0;
  bool closed_windows_ = false;
  int refusals_ = 0;
};

void Sequence::progress(const std::string& text) {
  std::printf("  cycle %llu: %s\n", (unsigned long long)bench_.cycle(), text.c_str());
}

int Sequence::fresh_tag() {
  for (int tries = 0; tries < 1000; ++tries) {
    const int tag = uniform_int(bench_.rng(), 0, kFirstForeignTag - 1);
    if (used_tags_.insert(tag).second) return tag;
  }
  bench_.error("no fresh tag left in the sequence");
  return 0;
}

int Sequence::foreign_tag() {
  return uniform_int(bench_.rng(), kFirstForeignTag, 255);
}

// One cycle, with the aborts that fall due
void Sequence::step() {
  check_triggers();
  if (host_.ended_unread() >= 4) service();
  bench_.step();
}

void Sequence::service() {
  if (bench_.options().verbose) {
    for (const hmd::Completion& record : bench_.model().completions()) {
      progress(format("model's record of tag %d: status %d, port errors %u..%u, stray beats %u..%u", record.tag,
                      record.status, record.port_errors_min, record.port_errors_max, record.stray_min,
                      record.stray_max));
    }
  }
  host_.service();
}

bool Sequence::wait(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !bench_.stopped(); ++i) step();
  return !bench_.stopped();
}

bool Sequence::wait_for(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = bench_.cycle();
  while (!done()) {
    if (bench_.stopped()) return false;
    if (bench_.cycle() - start > limit) {
      bench_.error(format("sequence %d: timed out after %llu cycles waiting for %s", index_,
                          (unsigned long long)limit, what));
      return false;
    }
    step();
  }
  return true;
}

void Sequence::check_triggers() {
  for (auto& owned : jobs_) {
    MixJob& job = *owned;
    if (job.run == nullptr || job.abort_sent) continue;
    const Fault fault = job.item.fault;
    const int tag = job.item.spec.tag;
    if (!job.abort_armed) {
      bool due = false;
      if (fault == Fault::kAbortBuild) due = job.run->ce_groups > job.item.fault_group;
      if (fault == Fault::kAbortApply) due = job.run->data_beats >= uint64_t(job.item.fault_beat) || job.run->eoj;
      if (fault == Fault::kAbortLate) {
        const int port = job.item.spec.downlink ? kSym : kRx;
        due = tally_.taken(kCe, tag) >= job.ce_total && tally_.taken(port, tag) >= job.data_total;
      }
      if (!due) continue;
      job.abort_armed = true;
      job.abort_at = bench_.cycle() + uint64_t(fault == Fault::kAbortApply ? 0 : job.item.delay);
    }
    if (bench_.cycle() < job.abort_at) continue;
    job.abort_sent = true;
    if (bench_.options().verbose) progress(format("ABORT %d", tag));
    host_.abort(tag);
  }
}

void Sequence::send(MixJob* job) {
  std::vector<GroupData> data;
  ChannelSettings channel;
  channel.snr_db = job->item.snr;
  for (int group = 0; group < job->item.spec.groups; ++group) {
    data.push_back(job->item.spec.downlink ? make_dl_group(job->item.spec, channel, bench_.rng())
                                           : make_group(job->item.spec, channel, bench_.rng()));
  }
  JobBeats beats = host_.make_beats(*job->run, data);
  corrupt(bench_.rng(), job->item, foreign_tag(), &beats);
  for (const auto& group : beats.ce) job->ce_total += group.size();
  for (const auto& group : beats.rx) job->data_total += group.size();
  for (const auto& group : beats.sym) job->data_total += group.size();
  host_.send(beats);
}

MixJob* Sequence::push_job(const Item& item, bool send_beats) {
  std::unique_ptr<MixJob> job(new MixJob());
  job->item = item;
  if (job->item.spec.tag < 0) job->item.spec.tag = fresh_tag();
  tally_.pushing(job->item.spec.tag);
  job->run = host_.submit(job->item.spec);
  tally_.pushed();
  if (job->run == nullptr) {
    bench_.error(format("sequence %d: push of %s refused with reason %d", index_, job->item.spec.describe().c_str(),
                        host_.last_reason()));
    return nullptr;
  }
  if (send_beats) send(job.get());
  jobs_.push_back(std::move(job));
  return jobs_.back().get();
}

// A push that is accepted after all is aborted, so that the sequence can end
void Sequence::expect_refusal(const JobSpec& spec, int expected, const std::string& what) {
  tally_.pushing(spec.tag);
  JobRun* accepted = host_.submit(spec);
  tally_.pushed();
  if (accepted == nullptr && host_.last_reason() == expected) return;
  bench_.error(format("sequence %d: push of %s (%s) gave reason %d, expected %d", index_, spec.describe().c_str(),
                      what.c_str(), host_.last_reason(), expected));
  if (accepted != nullptr) host_.abort(spec.tag);
}

void Sequence::refused(const Item& item) {
  wait_for([&] { return host_.live_count() < kQueueDepth - 1; }, kSequenceTimeout, "room in the queue");
  JobSpec spec = item.spec;
  int expected = make_refused(bench_.rng(), item.refusal, config_, &spec);
  if (item.refusal == Refusal::kTagUsed) {
    // A job pushed with no beats yet cannot end, so its tag stays in use
    Item holder;
    holder.spec = draw_spec(bench_.rng(), true, jacobi_);
    holder.spec.tag = -1;
    MixJob* job = push_job(holder, false);
    if (job == nullptr) return;
    spec.tag = job->item.spec.tag;
    expect_refusal(spec, expected, refusal_name(item.refusal));
    send(job);
  } else {
    expect_refusal(spec, expected, refusal_name(item.refusal));
  }
  refusals_++;
  host_.read(hmd::kRegError);
  host_.write(hmd::kRegError, 0x100);
  host_.write(hmd::kRegIrqStatus, hmd::kIrqRefused);
}

// Closes windows once their ports have taken every beat with the window's
// tag, because no such beat may follow the WIN_CLOSE write
void Sequence::close_windows(uint32_t ports) {
  uint32_t windows = host_.read(hmd::kRegWinStatus);
  for (int pass = 0; pass < 4; ++pass) {
    for (int port = 0; port < hmd::kInPorts; ++port) {
      if (!((ports >> port) & 1) || !((windows >> (24 + port)) & 1)) continue;
      const int tag = int((windows >> (8 * port)) & 0xFF);
      if (!wait_for([&] { return !bench_.source(port).holds(tag); }, kSequenceTimeout, "leftover beats to drain")) {
        return;
      }
    }
    const uint32_t again = host_.read(hmd::kRegWinStatus);
    if (again == windows) break;
    windows = again;
  }
  if (bench_.options().verbose) progress(format("WIN_CLOSE 0x%x", ports));
  host_.close_windows(ports);
}

// Fills the queue while admission is off, pushes once more, and aborts some
// of the queued jobs before admission resumes
void Sequence::burst(Rng& rng) {
  host_.enable(false);
  wait(16);
  const int level = int(host_.read(hmd::kRegQueueLevel) & 0xF);
  std::vector<MixJob*> queued;
  for (int i = level; i < kQueueDepth; ++i) {
    Item item;
    item.spec = draw_spec(rng, true, jacobi_);
    item.spec.tag = -1;
    item.fault = chance(rng, 0.3) ? Fault::kAbortQueued : Fault::kNone;
    item.send_dead = chance(rng, 0.5);
    MixJob* job = push_job(item, false);
    if (job == nullptr) break;
    queued.push_back(job);
  }
  JobSpec extra = draw_spec(rng, true, jacobi_);
  extra.tag = fresh_tag();
  expect_refusal(extra, hmd::kRsnQueueFull, "full queue");
  host_.write(hmd::kRegError, 0x100);
  host_.write(hmd::kRegIrqStatus, hmd::kIrqRefused);
  for (MixJob* job : queued) {
    if (job->item.fault != Fault::kAbortQueued) continue;
    host_.abort(job->item.spec.tag);
    job->abort_sent = true;
  }
  host_.read(hmd::kRegQueueLevel);
  host_.enable(true);
  for (MixJob* job : queued) {
    if (job->item.fault != Fault::kAbortQueued || job->item.send_dead) send(job);
  }
}

bool Sequence::run(const std::vector<Item>& items, std::map<std::string, int>* coverage) {
  Rng& rng = bench_.rng();
  config_ = host_.read(hmd::kRegConfig);
  for (const Item& item : items) {
    if (bench_.stopped()) return false;
    if (item.kind == Item::kJob) {
      (*coverage)[std::string("job: ") + fault_name(item.fault, item.spec.downlink)]++;
      (*coverage)[item.spec.downlink  ? "jobs: downlink"
                  : item.spec.jacobi ? "jobs: uplink Jacobi"
                  : item.spec.kbest  ? "jobs: uplink K-best"
                                     : "jobs: uplink exact"]++;
    }
    switch (item.kind) {
      case Item::kRefused:
        (*coverage)[std::string("refused: ") + refusal_name(item.refusal)]++;
        refused(item);
        continue;
      case Item::kWindowClose:
        (*coverage)["WIN_CLOSE"]++;
        wait(uint64_t(item.delay));
        close_windows(item.ports);
        closed_windows_ = true;
        continue;
      case Item::kBurst:
        (*coverage)["full queue"]++;
        burst(rng);
        continue;
      default:
        break;
    }

    // Keep at most six jobs live and the sample backlog bounded
    wait_for([&] { return host_.live_count() < 6; }, kSequenceTimeout, "room for another job");
    // Leftover beats of an ended job wait for the next job, so with no job
    // live the backlog cannot shrink
    wait_for(
        [&] {
          return (bench_.source(kRx).pending() < 4000 && bench_.source(kSym).pending() < 2000) ||
                 host_.live_count() == 0;
        },
        kSequenceTimeout, "the sample backlog to shrink");
    if (item.fault == Fault::kAbortQueued) {
      host_.enable(false);
      MixJob* job = push_job(item, false);
      if (job != nullptr) {
        host_.abort(job->item.spec.tag);
        job->abort_sent = true;
        if (item.send_dead) send(job);
      }
      wait(uint64_t(uniform_int(rng, 0, 60)));
      host_.enable(true);
    } else {
      push_job(item, true);
      wait(uint64_t(item.fault == Fault::kAbortBuild || item.fault == Fault::kAbortLate ? 0 : item.delay));
    }
    if (chance(rng, 0.3)) host_.poke();
  }
  return finish();
}

// Waits for every job to end, sweeps leftover beats and checks the outcome
bool Sequence::finish() {
  // A wrong tag on a job's first beat that an open window drops leaves the
  // job a beat short, so abort whatever still waits once every beat has been
  // taken and the outputs have gone quiet
  const uint64_t start = bench_.cycle();
  while (!host_.all_done() && !bench_.stopped() && bench_.cycle() - start < kSequenceTimeout) {
    if (bench_.sources_empty() && bench_.cycle() - bench_.last_output() > kQuietCycles) {
      for (const auto& owned : jobs_) {
        MixJob& job = *owned;
        if (job.run == nullptr || job.run->eoj || job.abort_sent) continue;
        progress(format("ABORT %d, which waits for a beat that a window dropped", job.item.spec.tag));
        host_.abort(job.item.spec.tag);
        job.abort_sent = true;
      }
      break;
    }
    step();
  }
  if (!wait_for([&] { return host_.all_done(); }, kSequenceTimeout, "every end-of-job beat")) return false;

  // Beats of an ended job whose window was closed wait in the input buffer,
  // and the rest with TREADY low, until another job takes the port, which
  // then ends on them
  for (int sweep = 0; sweep < 4 && closed_windows_ && !bench_.sources_empty(); ++sweep) {
    for (int i = 0; i < 3000 && !bench_.sources_empty() && !bench_.stopped(); ++i) step();
    if (bench_.sources_empty() || bench_.stopped()) break;
    Item sweeper;
    sweeper.spec = draw_spec(bench_.rng(), true, jacobi_);
    if (sweeper.spec.downlink != (bench_.source(kSym).pending() > 0 && bench_.source(kRx).pending() == 0)) {
      sweeper.spec.downlink = !sweeper.spec.downlink;
      sweeper.spec.jacobi = false;
      draw_powers(bench_.rng(), &sweeper.spec);
    }
    sweeper.spec.tag = -1;
    sweeper.fault = Fault::kCount;
    push_job(sweeper, true);
    wait_for([&] { return host_.all_done(); }, kSequenceTimeout, "the sweeping job's end");
  }
  wait_for([&] { return bench_.sources_empty(); }, 20000, "leftover input beats to be taken");
  if (!bench_.sources_empty()) {
    bench_.error(format("sequence %d: input beats left that no port takes", index_));
    return false;
  }

  // A window left open refuses its tag until it is closed
  host_.wait_done(kSequenceTimeout);
  wait(64);
  const uint32_t windows = host_.read(hmd::kRegWinStatus);
  for (int port = 0; port < hmd::kInPorts; ++port) {
    if (!((windows >> (24 + port)) & 1)) continue;
    JobSpec spec = draw_spec(bench_.rng(), true, jacobi_);
    spec.tag = int((windows >> (8 * port)) & 0xFF);
    expect_refusal(spec, hmd::kRsnTagWindow, "tag of an open window");
    host_.write(hmd::kRegError, 0x100);
    host_.close_windows(1u << port);
    wait(8);
    refusals_++;
  }
  host_.drain(kSequenceTimeout);

  // Jobs with no fault end complete, unless a window close let an earlier
  // job's leftovers reach them
  int clean = 0;
  for (const auto& owned : jobs_) {
    const MixJob& job = *owned;
    if (job.run == nullptr) continue;
    const int status = job.run->status;
    if (job.item.fault == Fault::kNone && !closed_windows_) {
      const JobSpec& spec = job.item.spec;
      const uint64_t beats = uint64_t(spec.groups) * spec.elements() * spec.beats_per_element();
      if (status != hmd::kStOk || job.run->data_beats != beats) {
        bench_.error(format("sequence %d: %s ended with status %d after %llu of %llu data beats", index_,
                            spec.describe().c_str(), status, (unsigned long long)job.run->data_beats,
                            (unsigned long long)beats));
      }
      clean++;
    }
    if (job.item.fault == Fault::kAbortQueued && status != hmd::kStAbort) {
      bench_.error(format("sequence %d: aborted queued job %s ended with status %d", index_,
                          job.item.spec.describe().c_str(), status));
    }
    if (job.item.fault == Fault::kAbortQueued && job.run->data_beats != 0) {
      bench_.error(format("sequence %d: dead job %s produced data beats", index_, job.item.spec.describe().c_str()));
    }
  }
  return !bench_.stopped();
}

// Each sequence starts from reset with its own seed, so that one can be rerun
// alone with +sequence=
std::string run_mix(Bench& bench, Host& host, bool jacobi) {
  const Options& options = bench.options();
  const int count = options.sequences > 0 ? options.sequences : kDefaultSequences;
  std::vector<int> chosen = numbers(options.sequence);
  if (chosen.empty()) {
    const std::vector<int> skip = numbers(options.skip);
    for (int index = 0; index < count; ++index) {
      if (std::find(skip.begin(), skip.end(), index) == skip.end()) {
        chosen.push_back(index);
      } else {
        std::printf("[%s] sequence %d skipped, it runs in a known failing test of its own\n", options.test.c_str(),
                    index);
      }
    }
  }
  Tally tally(&host, options.verbose);
  bench.set_observer(&tally);
  const bool kbest = bench.kbest_built();
  std::map<std::string, int> coverage;
  std::map<std::string, int> outcomes;
  std::string failed;
  int passed = 0;
  int run = 0;

  for (int index : chosen) {
    if (bench.stopped()) break;
    Rng& rng = bench.rng();
    rng.seed(sequence_seed(options.seed, index));
    const std::vector<Item> items = draw_sequence(rng, jacobi, kbest);
    bench.sink(kLlr).set_ready(uniform(rng, 0.4, 1.0));
    bench.sink(kTx).set_ready(uniform(rng, 0.4, 1.0));
    for (int port = 0; port < hmd::kInPorts; ++port) bench.source(port).set_gap(uniform(rng, 0.0, 0.3));
    std::printf("[%s] sequence %d (+seed=%llu +sequence=%d), LLR ready %.0f%%, TX ready %.0f%%:\n",
                options.test.c_str(), index, (unsigned long long)options.seed, index,
                bench.sink(kLlr).ready() * 100.0, bench.sink(kTx).ready() * 100.0);
    for (const Item& item : items) std::printf("    %s\n", describe(item).c_str());
    std::fflush(stdout);

    const int errors_before = bench.errors();
    bench.reset(uniform_int(rng, 1, 6));
    host.read(hmd::kRegId);
    host.enable_irqs(hmd::kIrqDone | hmd::kIrqRefused | hmd::kIrqJobError | hmd::kIrqLost);
    host.enable(true);
    Sequence sequence(bench, host, tally, index, items, jacobi);
    const uint64_t start = bench.cycle();
    const bool ok = sequence.run(items, &coverage) && bench.errors() == errors_before;
    run++;
    passed += ok ? 1 : 0;
    for (const auto& job : host.jobs()) {
      if (job->push_cycle >= start && job->eoj) outcomes[format("status %d", job->status)]++;
    }
    std::printf("[%s] sequence %d %s in %llu cycles\n", options.test.c_str(), index, ok ? "passed" : "FAILED",
                (unsigned long long)(bench.cycle() - start));
    if (!ok) {
      failed += format(" %d", index);
      std::printf("[%s] rerun alone with +test=%s +seed=%llu +sequence=%d\n", options.test.c_str(),
                  options.test.c_str(), (unsigned long long)options.seed, index);
    }
    std::fflush(stdout);
  }

  std::printf("[%s] steps by kind\n", options.test.c_str());
  for (const auto& entry : coverage) std::printf("  %-32s %6d\n", entry.first.c_str(), entry.second);
  std::printf("[%s] end-of-job status of the jobs\n", options.test.c_str());
  for (const auto& entry : outcomes) std::printf("  %-32s %6d\n", entry.first.c_str(), entry.second);
  if (run == 0) bench.error("no sequence ran");
  if (run < int(chosen.size())) std::printf("[%s] %zu sequences not run after the stop\n", options.test.c_str(),
                                            chosen.size() - size_t(run));
  for (const char* kind : {"jobs: uplink exact", "jobs: uplink Jacobi", "jobs: downlink"}) {
    if (run >= 4 && coverage.count(kind) == 0) bench.error(format("no job of the kind '%s' was drawn", kind));
  }
  if (kbest && run >= 4 && coverage.count("jobs: uplink K-best") == 0) {
    bench.error("no K-best job was drawn on a build with the mode");
  }
  return format("%d of %d sequences passed%s%s", passed, run, failed.empty() ? "" : ", failed:", failed.c_str());
}

}  // namespace

std::string test_mix(Bench& bench, Host& host) {
  return run_mix(bench, host, false);
}

// The same sequences with half of the jobs in Jacobi mode, on seeds of their own
std::string test_mix_jacobi(Bench& bench, Host& host) {
  return run_mix(bench, host, true);
}

}  // namespace tb
