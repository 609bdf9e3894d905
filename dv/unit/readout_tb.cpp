#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzvj_readout.h"
#include "unit_tb.h"
#include "verilated.h"

using namespace unit;

namespace {

static_assert(sizeof(Vzvj_readout::i_frame_data) == port_bytes(256), "frame beat width");
static_assert(sizeof(Vzvj_readout::o_daq_tdata) == port_bytes(64), "record word width");

// READOUT SIZES, the zvj_readout parameters of this build
#ifndef READOUT_SLOTS
#define READOUT_SLOTS 128
#endif
#ifndef READOUT_EVENTS
#define READOUT_EVENTS 12
#endif
#ifndef READOUT_EXPIRY
#define READOUT_EXPIRY 8448
#endif
#ifndef READOUT_REFUSED
#define READOUT_REFUSED 8
#endif

// READOUT RULES
constexpr int RING_DEPTH = READOUT_SLOTS;
constexpr int OLDEST_REFUSED = READOUT_REFUSED;
constexpr int NEWEST_TOO_OLD = RING_DEPTH - OLDEST_REFUSED + 1;  // frames back from the next write
constexpr int64_t AGE_LIMIT = READOUT_EXPIRY;
constexpr int DERAND_DEPTH = READOUT_EVENTS;
constexpr int FRAME_BEATS = 5;
constexpr int FRAME_WORDS = 4 * FRAME_BEATS;
constexpr int RECORD_WORDS = 1 + FRAME_WORDS;
constexpr int L1A_SPACING = 11;
constexpr int FLAG_BX_SPLIT = 2;  // of header bits 47:40
constexpr uint64_t RECORD_MARKER = 0x5A;
constexpr int COUNT_LOW_MASK = 0xFFF;

// ORBIT
constexpr int ORBIT_BX = 3564;
constexpr int BX_STEP = 6;
constexpr int CYCLES_PER_BX = 11;
constexpr int BX_UNUSED_FIRST = ORBIT_BX;  // 12-bit IDs never sent in a frame

// TESTBENCH TIMING
constexpr int BUSY_REACTION = 16;  // upstream sends no L1A this many cycles after o_busy rises
constexpr int L1A_PULSE_WINDOW = 10;  // count pulses of an L1A, cycles after it
constexpr int L1A_PULSE_DELAY = 3;  // every count pulse of an L1A, one cycle before the counters take it
constexpr int SENT_PULSE_DELAY = 1;  // RECORDS_SENT pulse, cycles after the last word
constexpr int TAKE_DELAY = 2;  // cycles from an L1A to its derandomizer decision
constexpr int64_t RING_TURNOVER = int64_t{RING_DEPTH} * N_SLOT;
// BUSY_THRESHOLD for most of the run, below the derandomizer depth so o_busy can fall
constexpr int BASE_THRESHOLD = DERAND_DEPTH > 3 ? 3 : DERAND_DEPTH - 1;

static_assert(L1A_PULSE_WINDOW < L1A_SPACING, "pulse windows of two L1As must not overlap");

// COUNT PULSES
enum Count {
  kReceived = 0,
  kMatched = 1,
  kUnmatched = 2,
  kDuplicate = 3,
  kTooOld = 4,
  kOverflow = 5,
  kSent = 6,
  kBusyCycle = 7,
  kDerandPulse = 8,  // o_derand_overflow, kept beside the count bits
  kPulseKinds = 9
};

const char* count_name(int kind) {
  switch (kind) {
    case kReceived: return "RECEIVED";
    case kMatched: return "MATCHED";
    case kUnmatched: return "UNMATCHED";
    case kDuplicate: return "DUPLICATE";
    case kTooOld: return "TOO_OLD";
    case kOverflow: return "OVERFLOW";
    case kSent: return "SENT";
    case kBusyCycle: return "BUSY";
    case kDerandPulse: return "DERAND_OVERFLOW";
  }
  return "?";
}

struct Frame {
  int64_t first_cycle = 0;  // beat 0 at the inputs
  int bx = 0;
  uint32_t number = 0;
  uint8_t flags = 0;
  bool accepted = false;
  std::array<uint64_t, FRAME_WORDS> word{};
  int64_t last_cycle() const { return first_cycle + FRAME_BEATS - 1; }
  bool split() const { return (flags >> FLAG_BX_SPLIT) & 1; }
};

// kMatched here only says the frame can be matched. Whether the derandomizer
// has room is decided TAKE_DELAY cycles later.
struct Prediction {
  int outcome = kUnmatched;
  int frame = -1;
  bool ambiguous = false;
};

struct L1a {
  int64_t cycle = 0;
  int bx = 0;
  int outcome = kUnmatched;
  int frame = -1;
  bool found_full = false;  // derandomizer full in the L1A cycle
};

struct Record {
  int l1a = -1;
  std::array<uint64_t, RECORD_WORDS> word{};
};

// Count pulses owed by one L1A.
struct Window {
  int l1a = -1;
  int64_t end = 0;
  std::array<int, kPulseKinds> seen{};
};

// L1A TARGET MIX, relative weights
struct Traffic {
  bool on = false;
  double rate = 0.05;  // chance of an L1A in a cycle where one is allowed
  bool honor_busy = true;
  int recent = 50;
  int oldest = 6;
  int duplicate = 8;
  int edge = 12;
  int split = 6;
  int other = 12;
};

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

class Bench {
 public:
  Bench(VerilatedContext* context, const Options& options)
      : context_(context),
        options_(options),
        dut_(std::make_unique<Vzvj_readout>(context, "readout")),
        score_("readout_tb", options),
        rng_(options.seed) {}

  // SCENARIO CONTROLS
  bool frames_on = true;
  int frame_gap_max = 0;  // extra idle cycles drawn between frames
  int repeat_percent = 0;
  int split_percent = 0;
  std::deque<std::pair<int, bool>> forced;  // bx (or -1 to keep the orbit) and split of next frames
  int threshold = BASE_THRESHOLD;
  double ready_probability = 1.0;
  int64_t stall_until = 0;
  bool hold_last_word = false;  // sink waits before a last word until release_cycle
  int64_t release_cycle = 0;
  Traffic traffic;

  int64_t cycle() const { return cycle_; }
  bool stopped() const { return context_->gotFinish() || context_->gotError(); }
  int frame_count() const { return static_cast<int>(frames_.size()); }
  // After an assertion stop the directed list still asks for frames that never came.
  const Frame& frame(int index) const {
    static const Frame none;
    if (index >= 0 && index < static_cast<int>(frames_.size())) return frames_[index];
    if (!stopped()) {
      std::printf("readout_tb: frame %d asked for before it came\n", index);
      std::exit(2);
    }
    return none;
  }
  int64_t next_frame_cycle() const { return next_frame_cycle_; }
  int l1a_count() const { return static_cast<int>(l1as_.size()); }
  int words_accepted() const { return words_; }
  int records_pending() const { return static_cast<int>(records_.size()); }
  bool frame_idle() const { return frame_beat_ < 0; }
  int64_t last_l1a() const { return last_l1a_; }
  std::mt19937_64& rng() { return rng_; }
  Score& score() { return score_; }

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }
  int below(int limit) { return limit <= 1 ? 0 : static_cast<int>(rng_() % limit); }

  // Frames whose last beat was at the inputs before cycle c.
  int complete_frames(int64_t c) const {
    int count = frame_count();
    if (count > 0 && frames_.back().last_cycle() >= c) --count;
    return count;
  }

  Prediction predict(int bx, int64_t c) const;
  void step();
  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles && !stopped(); ++i) step();
  }
  void run_to(int64_t target) {
    while (cycle_ < target && !stopped()) step();
  }
  void wait_frame_start(int index) {
    while (frame_count() <= index && !stopped()) step();
  }
  void reset_sequence(int length, bool l1a_inside, bool l1a_after);
  int l1a_at(int64_t at, int bx, int intended);
  int fresh_frame() const;
  int plain_frame(int from) const {
    int k = from;
    while (k > 0 && (frames_[k].accepted || frames_[k].split())) --k;
    return k;
  }
  int pick_target();
  void drain();
  int finish();

 private:
  void begin_frame();
  void drive();
  void observe();
  void process_word(bool tlast, uint64_t tdata);
  void process_l1a(int bx);
  void take_entries();
  void process_pulses(int pulses, bool derand);
  void close_window(const Window& window);
  bool upstream_allows() const;
  std::string where(int64_t c) const {
    char text[48];
    std::snprintf(text, sizeof text, "cycle %lld", static_cast<long long>(c));
    return text;
  }

  VerilatedContext* context_;
  const Options& options_;
  std::unique_ptr<Vzvj_readout> dut_;
  Score score_;
  std::mt19937_64 rng_;
  int64_t cycle_ = 0;

  // FRAME SOURCE
  std::vector<Frame> frames_;  // since the last reset
  int frame_beat_ = -1;
  int64_t next_frame_cycle_ = 0;
  int orbit_bx_ = 0;
  int64_t orbit_cycle_ = 0;
  uint32_t event_number_ = 0;
  std::vector<int> accepted_frames_;
  std::vector<int> split_frames_;

  // L1A SOURCE
  int pending_bx_ = -1;
  int64_t last_l1a_ = -1000;
  int64_t busy_rise_ = -1;
  int busy_reaction_ = BUSY_REACTION;
  bool busy_seen_ = false;

  // RESET
  bool in_reset_ = false;
  int reset_cycles_ = 0;
  int resets_ = 0;

  // MODEL
  std::vector<L1a> l1as_;  // every L1A outside reset, in order
  uint32_t received_ = 0;
  int occupancy_ = 0;
  int peak_occupancy_ = 0;
  std::deque<Record> undecided_;  // matchable L1As waiting for the derandomizer decision
  std::deque<Record> records_;
  int words_ = 0;
  int64_t last_free_ = -1;  // cycle of the latest last word accepted

  // CHECK STATE
  std::deque<Window> windows_;
  std::deque<int64_t> sent_due_;
  bool hold_valid_ = false;
  uint64_t hold_data_ = 0;
  bool hold_last_ = false;
  bool busy_check_ = false;
  bool busy_before_ = false;  // o_busy of the cycle before
  bool busy_expect_ = false;
  bool busy_wrong_before_ = false;
  int threshold_before_ = -1;

  // STATISTICS
  std::array<int, kPulseKinds> outcomes_{};
  int records_sent_ = 0;
  std::array<int, TAKE_DELAY + 1> late_frees_{};  // matched after finding it full, by free cycle
  int64_t live_cycles_ = 0;
  int64_t busy_cycles_ = 0;
};

// MATCH MODEL
Prediction Bench::predict(int bx, int64_t c) const {
  Prediction result;
  const int complete = complete_frames(c);
  int found = -1;
  for (int k = complete - 1; k >= 0 && k >= complete - RING_DEPTH; --k) {
    if (frames_[k].bx == bx) {
      found = k;
      break;
    }
  }
  if (found < 0) return result;
  result.frame = found;

  const Frame& target = frames_[found];
  const bool writing = complete < frame_count();
  const bool gone = writing && found == complete - RING_DEPTH && frames_[complete].first_cycle < c;
  const bool expired = c > target.last_cycle() + AGE_LIMIT;
  const bool valid = !gone && !expired && !target.split();

  // A frame with the same BX ID that is still arriving may or may not have
  // invalidated the older slot yet, so such L1As are not generated.
  result.ambiguous = valid && writing && frames_[complete].bx == bx;

  if (!valid)
    result.outcome = kUnmatched;
  else if (found <= complete - NEWEST_TOO_OLD)
    result.outcome = kTooOld;
  else if (target.accepted)
    result.outcome = kDuplicate;
  else
    result.outcome = kMatched;
  return result;
}

// FRAME SOURCE
void Bench::begin_frame() {
  if (frame_beat_ >= 0 || !frames_on || in_reset_ || cycle_ < next_frame_cycle_) return;

  Frame frame;
  frame.first_cycle = cycle_;
  if (frames_.empty()) {
    orbit_bx_ = below(ORBIT_BX);
  } else {
    const int64_t idle = cycle_ - orbit_cycle_ - N_SLOT;
    const int64_t crossings = BX_STEP + std::max<int64_t>(idle, 0) / CYCLES_PER_BX;
    orbit_bx_ = static_cast<int>((orbit_bx_ + crossings) % ORBIT_BX);
  }
  orbit_cycle_ = cycle_;
  frame.bx = orbit_bx_;
  frame.flags = static_cast<uint8_t>(rng_() & ~(1u << FLAG_BX_SPLIT));
  bool split = chance(split_percent / 100.0);
  if (!forced.empty()) {
    if (forced.front().first >= 0) frame.bx = forced.front().first;
    split = forced.front().second;
    forced.pop_front();
  } else if (!frames_.empty() && chance(repeat_percent / 100.0)) {
    const int back = 1 + below(std::min(frame_count(), 40));
    frame.bx = frames_[frame_count() - back].bx;
  }
  if (split) frame.flags |= 1u << FLAG_BX_SPLIT;
  frame.number = event_number_++ & 0xFFFFFF;

  for (auto& word : frame.word) word = rng_();
  uint64_t& header = frame.word[0];
  header &= ~0xFFFULL;
  header |= static_cast<uint64_t>(frame.bx);
  header &= ~(0xFFFFFFULL << 16);
  header |= static_cast<uint64_t>(frame.number) << 16;
  header &= ~(0xFFULL << 40);
  header |= static_cast<uint64_t>(frame.flags) << 40;

  if (frame.split()) split_frames_.push_back(frame_count());
  frames_.push_back(frame);
  frame_beat_ = 0;
  next_frame_cycle_ = cycle_ + N_SLOT + (frame_gap_max > 0 ? below(frame_gap_max + 1) : 0);
}

// L1A TARGETS
int Bench::fresh_frame() const {
  const int complete = complete_frames(cycle_);
  for (int k = complete - 1; k > complete - NEWEST_TOO_OLD && k >= 0; --k) {
    const Prediction p = predict(frames_[k].bx, cycle_);
    if (p.frame == k && !p.ambiguous && p.outcome == kMatched) return k;
  }
  return -1;
}

int Bench::pick_target() {
  const int64_t c = cycle_;
  const int complete = complete_frames(c);
  const int total = traffic.recent + traffic.oldest + traffic.duplicate + traffic.edge +
                    traffic.split + traffic.other;
  int pick = below(std::max(total, 1));
  int frame = -1;
  int bx = -1;

  if ((pick -= traffic.recent) < 0) {
    const int span = std::min(complete, NEWEST_TOO_OLD - 1);
    if (span > 0) {
      frame = complete - 1 - (chance(0.6) ? below(std::min(span, 12)) : below(span));
      while (frame > complete - span && frames_[frame].accepted && chance(0.8)) --frame;
    }
  } else if ((pick -= traffic.oldest) < 0) {
    const int k = complete - RING_DEPTH + below(OLDEST_REFUSED + 1);
    if (k >= 0 && k < complete) frame = k;
  } else if ((pick -= traffic.duplicate) < 0) {
    const int count = static_cast<int>(accepted_frames_.size());
    if (count > 0) frame = accepted_frames_[count - 1 - below(std::min(count, 8))];
  } else if ((pick -= traffic.edge) < 0) {
    std::vector<int> edges;
    if (!frames_.empty()) {
      const int64_t last = frames_.back().last_cycle();
      if (last == c || last == c - 1) edges.push_back(frame_count() - 1);
    }
    for (int k = complete - 1; k >= 0 && k >= complete - RING_DEPTH; --k) {
      const int64_t expiry = frames_[k].last_cycle() + AGE_LIMIT;
      if (expiry == c || expiry == c - 1) edges.push_back(k);
      if (expiry < c - 1) break;
    }
    if (complete - NEWEST_TOO_OLD >= 0) edges.push_back(complete - NEWEST_TOO_OLD);
    if (complete - NEWEST_TOO_OLD + 1 >= 0) edges.push_back(complete - NEWEST_TOO_OLD + 1);
    if (complete < frame_count() && complete - RING_DEPTH >= 0 &&
        frames_[complete].first_cycle >= c - 1)
      edges.push_back(complete - RING_DEPTH);
    if (!edges.empty()) frame = edges[below(static_cast<int>(edges.size()))];
  } else if ((pick -= traffic.split) < 0) {
    const int count = static_cast<int>(split_frames_.size());
    if (count > 0) frame = split_frames_[count - 1 - below(std::min(count, 16))];
  } else {
    bx = chance(0.5) ? BX_UNUSED_FIRST + below(4096 - BX_UNUSED_FIRST) : below(ORBIT_BX);
  }

  if (frame >= 0) bx = frames_[frame].bx;
  if (bx < 0) return -1;
  if (predict(bx, c).ambiguous) return -1;
  return bx;
}

bool Bench::upstream_allows() const {
  if (!traffic.honor_busy || !busy_seen_) return true;
  return cycle_ < busy_rise_ + busy_reaction_;
}

// CYCLE
void Bench::step() {
  // A directed list goes on calling after an assertion has stopped the model.
  if (stopped()) return;
  begin_frame();
  if (traffic.on && !in_reset_ && pending_bx_ < 0 && cycle_ >= last_l1a_ + L1A_SPACING &&
      upstream_allows() && chance(traffic.rate))
    pending_bx_ = pick_target();

  drive();
  dut_->i_clk = 0;
  dut_->eval();
  observe();
  dut_->i_clk = 1;
  dut_->eval();
  context_->timeInc(1);

  pending_bx_ = -1;
  if (frame_beat_ >= 0 && ++frame_beat_ == FRAME_BEATS) frame_beat_ = -1;
  ++cycle_;
}

void Bench::drive() {
  dut_->i_rst_n = in_reset_ ? 0 : 1;
  dut_->i_busy_threshold = static_cast<uint8_t>(threshold & 0xF);

  // FRAME BEAT
  if (frame_beat_ >= 0) {
    const Frame& frame = frames_.back();
    for (int w = 0; w < 4; ++w)
      put_bits(dut_->i_frame_data, 64 * w, 64, frame.word[4 * frame_beat_ + w]);
    dut_->i_frame_valid = 1;
    dut_->i_frame_first = frame_beat_ == 0;
    dut_->i_frame_last = frame_beat_ == FRAME_BEATS - 1;
  } else {
    fill_random(dut_->i_frame_data, 256, rng_);
    dut_->i_frame_valid = 0;
    dut_->i_frame_first = 0;
    dut_->i_frame_last = 0;
  }

  // L1A
  if (pending_bx_ >= 0) {
    if (cycle_ < last_l1a_ + L1A_SPACING) {
      std::printf("readout_tb: scenario error, L1A %lld cycles after the previous one\n",
                  static_cast<long long>(cycle_ - last_l1a_));
      std::exit(2);
    }
    dut_->i_l1a_valid = 1;
    dut_->i_l1a_bx = static_cast<uint16_t>(pending_bx_);
    last_l1a_ = cycle_;
  } else {
    dut_->i_l1a_valid = 0;
    dut_->i_l1a_bx = static_cast<uint16_t>(below(4096));
  }

  // DAQ SINK
  bool ready = cycle_ >= stall_until && chance(ready_probability);
  if (hold_last_word && words_ == RECORD_WORDS - 1 && cycle_ < release_cycle) ready = false;
  dut_->i_daq_tready = in_reset_ ? 0 : ready;
}

void Bench::observe() {
  const int64_t c = cycle_;
  const bool tvalid = dut_->o_daq_tvalid;
  const bool tlast = dut_->o_daq_tlast;
  const uint64_t tdata = dut_->o_daq_tdata;
  const bool ready = dut_->i_daq_tready;
  const bool busy = dut_->o_busy;
  const int pulses = dut_->o_count_inc;
  const bool derand = dut_->o_derand_overflow;

  // RESET
  // Outputs in the first reset cycle still show the state before the edge.
  if (in_reset_) {
    if (reset_cycles_ > 0 && (tvalid || pulses != 0 || derand))
      score_.fail(-1, "reset",
                  where(c) + ": outputs active in reset, tvalid " + std::to_string(tvalid) +
                      " count_inc " + std::to_string(pulses) + " derand_overflow " +
                      std::to_string(derand));
    ++reset_cycles_;
    hold_valid_ = false;
    busy_check_ = false;
    busy_before_ = false;
    busy_seen_ = false;
    threshold_before_ = -1;
    return;
  }
  ++live_cycles_;
  busy_cycles_ += busy ? 1 : 0;

  // STREAM RULES
  const int current = records_.empty() ? -1 : records_.front().l1a;
  if (hold_valid_ && (!tvalid || tdata != hold_data_ || tlast != hold_last_))
    score_.fail(current, "stream",
                where(c) + ": word changed while stalled, expected " + hex(hold_data_) + " last " +
                    std::to_string(hold_last_) + ", seen valid " + std::to_string(tvalid) + " " +
                    hex(tdata) + " last " + std::to_string(tlast));
  if (words_ > 0 && !tvalid)
    score_.fail(current, "stream",
                where(c) + ": tvalid low inside a record after word " + std::to_string(words_ - 1));
  hold_valid_ = tvalid && !ready;
  hold_data_ = tdata;
  hold_last_ = tlast;

  // WORD, DECISIONS, then L1A
  // A last word accepted in this cycle frees its entry before the decisions
  // due in this cycle are taken.
  if (tvalid && ready) process_word(tlast, tdata);
  take_entries();
  if (dut_->i_l1a_valid) process_l1a(dut_->i_l1a_bx);
  process_pulses(pulses, derand);

  // BUSY
  // A busy cycle is counted from the cycle after it, so BUSY_CYCLES
  // includes it two cycles later.
  if (((pulses >> kBusyCycle) & 1) != (busy_before_ ? 1 : 0))
    score_.fail(-1, "busy", where(c) + ": BUSY_CYCLES pulse " +
                                std::to_string((pulses >> kBusyCycle) & 1) + " with o_busy " +
                                std::to_string(busy_before_) + " in the cycle before");
  busy_before_ = busy;
  // A run of wrong cycles is reported once, against the latest L1A.
  const bool busy_wrong = busy_check_ && busy != busy_expect_;
  if (busy_wrong && !busy_wrong_before_)
    score_.fail(l1a_count() - 1, "busy",
                where(c) + ": expected o_busy " + std::to_string(busy_expect_) + ", seen " +
                    std::to_string(busy) + " (threshold " + std::to_string(threshold) +
                    ", last L1A in cycle " + std::to_string(last_l1a_) + ")");
  busy_wrong_before_ = busy_wrong;
  busy_expect_ = DERAND_DEPTH - occupancy_ <= threshold;
  busy_check_ = threshold == threshold_before_;
  threshold_before_ = threshold;

  // UPSTREAM VIEW OF BUSY
  if (busy && !busy_seen_) {
    busy_rise_ = c;
    busy_reaction_ = 1 + below(BUSY_REACTION);
  }
  busy_seen_ = busy;
}

void Bench::process_word(bool tlast, uint64_t tdata) {
  const int64_t c = cycle_;
  if (records_.empty()) {
    score_.fail(-1, "stream", where(c) + ": word " + hex(tdata) + " with no record owed");
    return;
  }
  const Record& record = records_.front();
  const uint64_t expect = record.word[words_];
  const bool expect_last = words_ == RECORD_WORDS - 1;
  if (tdata != expect || tlast != expect_last) {
    const L1a& l1a = l1as_[record.l1a];
    score_.fail(record.l1a, "record",
                where(c) + ": L1A bx " + std::to_string(l1a.bx) + " of cycle " +
                    std::to_string(l1a.cycle) + ", word " + std::to_string(words_) +
                    " expected " + hex(expect) + " last " + std::to_string(expect_last) +
                    ", seen " + hex(tdata) + " last " + std::to_string(tlast));
  }
  if (++words_ == RECORD_WORDS) {
    records_.pop_front();
    words_ = 0;
    --occupancy_;
    last_free_ = c;
    ++records_sent_;
    sent_due_.push_back(c);
  }
}

void Bench::process_l1a(int bx) {
  const int64_t c = cycle_;
  const Prediction p = predict(bx, c);
  ++received_;

  L1a l1a;
  l1a.cycle = c;
  l1a.bx = bx;
  l1a.outcome = p.outcome;
  l1a.frame = p.frame;
  l1a.found_full = occupancy_ >= DERAND_DEPTH;
  const int index = l1a_count();
  l1as_.push_back(l1a);
  if (p.ambiguous)
    score_.fail(index, "scenario", where(c) + ": L1A bx " + std::to_string(bx) +
                                       " while a frame with the same BX ID arrives");

  if (p.outcome == kMatched) {
    const Frame& frame = frames_[p.frame];
    Record record;
    record.l1a = index;
    record.word[0] = (frame.number & 0xFFFFFFULL) | static_cast<uint64_t>(frame.bx) << 24 |
                     static_cast<uint64_t>(received_ & COUNT_LOW_MASK) << 36 |
                     static_cast<uint64_t>(frame.flags) << 48 | RECORD_MARKER << 56;
    std::copy(frame.word.begin(), frame.word.end(), record.word.begin() + 1);
    undecided_.push_back(record);
  } else {
    ++outcomes_[p.outcome];
  }

  Window window;
  window.l1a = index;
  window.end = c + L1A_PULSE_WINDOW;
  windows_.push_back(window);
}

// DERANDOMIZER ENTRY
void Bench::take_entries() {
  const int64_t c = cycle_;
  while (!undecided_.empty() && l1as_[undecided_.front().l1a].cycle + TAKE_DELAY <= c) {
    const Record& record = undecided_.front();
    L1a& l1a = l1as_[record.l1a];
    if (occupancy_ >= DERAND_DEPTH) {
      l1a.outcome = kOverflow;
    } else {
      frames_[l1a.frame].accepted = true;
      accepted_frames_.push_back(l1a.frame);
      records_.push_back(record);
      if (l1a.found_full) ++late_frees_[last_free_ - l1a.cycle];
      ++occupancy_;
      peak_occupancy_ = std::max(peak_occupancy_, occupancy_);
    }
    ++outcomes_[l1a.outcome];
    undecided_.pop_front();
  }
}

// COUNT PULSES
void Bench::process_pulses(int pulses, bool derand) {
  const int64_t c = cycle_;
  for (int kind = kReceived; kind <= kOverflow; ++kind) {
    if (!((pulses >> kind) & 1)) continue;
    if (windows_.empty()) {
      score_.fail(l1a_count() - 1, "count",
                  where(c) + ": " + count_name(kind) + " pulse with no L1A before it");
      continue;
    }
    const Window& window = windows_.front();
    const int64_t due = l1as_[window.l1a].cycle + L1A_PULSE_DELAY;
    if (c != due)
      score_.fail(window.l1a, "count",
                  where(c) + ": " + count_name(kind) + " pulse, due in cycle " + std::to_string(due));
    ++windows_.front().seen[kind];
  }
  if (derand) {
    if (windows_.empty())
      score_.fail(l1a_count() - 1, "count", where(c) + ": o_derand_overflow with no L1A before it");
    else
      ++windows_.front().seen[kDerandPulse];
  }
  while (!windows_.empty() && windows_.front().end <= c) {
    close_window(windows_.front());
    windows_.pop_front();
  }

  if ((pulses >> kSent) & 1) {
    if (sent_due_.empty() || sent_due_.front() + SENT_PULSE_DELAY != c)
      score_.fail(-1, "count", where(c) + ": RECORDS_SENT pulse with no record finished " +
                                   std::to_string(SENT_PULSE_DELAY) + " cycle before");
    else
      sent_due_.pop_front();
  }
  while (!sent_due_.empty() && sent_due_.front() + SENT_PULSE_DELAY < c) {
    score_.fail(-1, "count",
                where(c) + ": no RECORDS_SENT pulse for the record ending in cycle " +
                    std::to_string(sent_due_.front()));
    sent_due_.pop_front();
  }
}

void Bench::close_window(const Window& window) {
  const L1a& l1a = l1as_[window.l1a];
  const int derand_expected = l1a.outcome == kOverflow ? 1 : 0;
  bool good = window.seen[kReceived] == 1 && window.seen[kDerandPulse] == derand_expected;
  for (int kind = kMatched; kind <= kOverflow; ++kind)
    good = good && window.seen[kind] == (kind == l1a.outcome ? 1 : 0);
  if (good) return;
  std::string seen;
  for (int kind = 0; kind < kPulseKinds; ++kind)
    for (int i = 0; i < window.seen[kind]; ++i) seen += std::string(" ") + count_name(kind);
  score_.fail(window.l1a, "outcome",
              where(l1a.cycle) + ": L1A bx " + std::to_string(l1a.bx) + " (frame " +
                  std::to_string(l1a.frame) + "), expected RECEIVED " + count_name(l1a.outcome) +
                  (l1a.outcome == kOverflow ? " DERAND_OVERFLOW" : "") + ", seen" +
                  (seen.empty() ? std::string(" none") : seen));
}

// DIRECTED HELPERS
int Bench::l1a_at(int64_t at, int bx, int intended) {
  run_to(at);
  if (stopped()) return -1;
  const int index = l1a_count();
  pending_bx_ = bx;
  step();
  if (l1a_count() <= index) return -1;
  run_to(l1as_[index].cycle + TAKE_DELAY + 1);
  const L1a& l1a = l1as_[index];
  if (l1a.outcome != intended)
    score_.fail(index, "scenario",
                where(l1a.cycle) + ": meant " + count_name(intended) + ", model gives " +
                    count_name(l1a.outcome));
  return l1a.frame;
}

void Bench::reset_sequence(int length, bool l1a_inside, bool l1a_after) {
  const bool frames_were_on = frames_on;
  const bool traffic_was_on = traffic.on;
  frames_on = false;
  traffic.on = false;
  while ((frame_beat_ >= 0 || cycle_ < last_l1a_ + L1A_PULSE_WINDOW + 2) && !stopped()) step();

  // Checks still open can no longer complete, so they are dropped.
  in_reset_ = true;
  reset_cycles_ = 0;
  ++resets_;
  windows_.clear();
  sent_due_.clear();
  frames_.clear();
  accepted_frames_.clear();
  split_frames_.clear();
  undecided_.clear();
  records_.clear();
  words_ = 0;
  occupancy_ = 0;
  received_ = 0;
  event_number_ = 0;

  for (int i = 0; i < length && !stopped(); ++i) {
    if (l1a_inside && i == 2) pending_bx_ = below(4096);
    step();
  }
  in_reset_ = false;
  if (l1a_after) {
    pending_bx_ = below(4096);
    step();
  }
  frames_on = frames_were_on;
  traffic.on = traffic_was_on;
  next_frame_cycle_ = cycle_ + below(2 * N_SLOT);
}

void Bench::drain() {
  traffic.on = false;
  hold_last_word = false;
  stall_until = 0;
  ready_probability = 1.0;
  const int64_t limit = cycle_ + (int64_t{DERAND_DEPTH} + 2) * RECORD_WORDS * 4 + 200;
  while ((!records_.empty() || !windows_.empty() || !sent_due_.empty()) && cycle_ < limit &&
         !stopped())
    step();
  run(3 * RECORD_WORDS);
  for (const Record& record : records_) {
    const L1a& l1a = l1as_[record.l1a];
    score_.fail(record.l1a, "record",
                where(l1a.cycle) + ": L1A bx " + std::to_string(l1a.bx) + " never read out");
  }
}

int Bench::finish() {
  std::printf("readout_tb: %d records, %d L1As (%d matched, %d unmatched, %d duplicate, "
              "%d too old, %d overflow)\n",
              records_sent_, l1a_count(), outcomes_[kMatched], outcomes_[kUnmatched],
              outcomes_[kDuplicate], outcomes_[kTooOld], outcomes_[kOverflow]);
  std::printf("readout_tb: busy %.1f%% of %lld cycles, derandomizer peak %d of %d, %d resets\n",
              live_cycles_ > 0 ? 100.0 * busy_cycles_ / live_cycles_ : 0.0,
              static_cast<long long>(live_cycles_), peak_occupancy_, DERAND_DEPTH, resets_);
  std::printf("readout_tb: matched on an entry freed after the L1A:");
  for (int delay = 1; delay <= TAKE_DELAY; ++delay)
    std::printf(" %d at +%d", late_frees_[delay], delay);
  std::printf("\n");
  const bool assertion = context_->gotError();
  dut_->final();
  return score_.finish(l1a_count(), assertion);
}

// DIRECTED TEST
void directed(Bench& bench) {
  const int64_t turnover = RING_TURNOVER;
  bench.threshold = BASE_THRESHOLD;
  bench.reset_sequence(8, false, false);

  // ENTRY INTO THE RING
  bench.wait_frame_start(3);
  const Frame third = bench.frame(3);
  bench.l1a_at(third.last_cycle(), third.bx, kUnmatched);
  bench.wait_frame_start(4);
  const Frame fourth = bench.frame(4);
  bench.l1a_at(fourth.last_cycle() + 1, fourth.bx, kMatched);
  bench.l1a_at(bench.cycle() + L1A_SPACING, fourth.bx, kDuplicate);
  bench.l1a_at(bench.cycle() + L1A_SPACING, BX_UNUSED_FIRST + 7, kUnmatched);
  bench.l1a_at(bench.cycle() + L1A_SPACING, bench.frame(1).bx, kMatched);

  // BX_SPLIT AND REPEATED BX IDS
  bench.forced.push_back({-1, true});
  int split = bench.frame_count();
  bench.wait_frame_start(split);
  bench.l1a_at(bench.frame(split).last_cycle() + 1, bench.frame(split).bx, kUnmatched);

  int older = bench.plain_frame(bench.frame_count() - 3);
  bench.wait_frame_start(bench.frame_count());
  const int repeat_bx = bench.frame(older).bx;
  bench.forced.push_back({repeat_bx, false});
  const int repeat = bench.frame_count();
  bench.l1a_at(bench.next_frame_cycle() - L1A_SPACING - 1, repeat_bx, kMatched);
  bench.wait_frame_start(repeat);
  bench.l1a_at(bench.frame(repeat).last_cycle() + 1, repeat_bx, kMatched);

  older = bench.plain_frame(bench.frame_count() - 2);
  bench.forced.push_back({bench.frame(older).bx, true});
  split = bench.frame_count();
  bench.wait_frame_start(split);
  bench.l1a_at(bench.frame(split).last_cycle() + 1, bench.frame(older).bx, kUnmatched);

  // EIGHT OLDEST SLOTS
  // Frames touched above have left the ring by now.
  bench.wait_frame_start(RING_DEPTH + 40);
  bench.run(L1A_SPACING);
  int complete = bench.complete_frames(bench.cycle());
  bench.l1a_at(bench.cycle(), bench.frame(complete - NEWEST_TOO_OLD).bx, kTooOld);
  bench.run(L1A_SPACING);
  complete = bench.complete_frames(bench.cycle());
  const int youngest = complete - NEWEST_TOO_OLD + 1;
  bench.l1a_at(bench.cycle(), bench.frame(youngest).bx, kMatched);
  bench.wait_frame_start(bench.frame_count());
  bench.run(N_SLOT);
  bench.l1a_at(bench.cycle() + L1A_SPACING, bench.frame(youngest).bx, kTooOld);

  // SLOT REWRITE
  bench.wait_frame_start(bench.frame_count());
  int next = bench.frame_count();
  bench.l1a_at(bench.next_frame_cycle(), bench.frame(next - RING_DEPTH).bx, kTooOld);
  next = bench.frame_count();
  bench.wait_frame_start(next);
  bench.l1a_at(bench.frame(next).first_cycle + 1, bench.frame(next - RING_DEPTH).bx, kUnmatched);

  // AGE LIMIT
  bench.frames_on = false;
  bench.run(N_SLOT);
  const int last = bench.frame_count() - 1;
  bench.l1a_at(bench.frame(last - 2).last_cycle() + AGE_LIMIT, bench.frame(last - 2).bx, kMatched);
  bench.l1a_at(bench.frame(last - 1).last_cycle() + AGE_LIMIT + 1, bench.frame(last - 1).bx,
               kUnmatched);
  bench.l1a_at(bench.frame(last).last_cycle() + AGE_LIMIT, bench.frame(last).bx, kMatched);
  bench.frames_on = true;
  bench.wait_frame_start(bench.frame_count() + 10);

  // DERANDOMIZER FULL
  // The sink holds the head record before its last word and lets it go a
  // few cycles after an L1A. The freed entry is only usable by that L1A when
  // the release is no later than its decision cycle.
  bench.hold_last_word = true;
  bench.release_cycle = INT64_MAX;
  for (int i = 0; i < DERAND_DEPTH + 2; ++i) {
    const int target = bench.fresh_frame();
    if (target < 0) break;
    bench.l1a_at(bench.cycle() + L1A_SPACING, bench.frame(target).bx,
                 i < DERAND_DEPTH ? kMatched : kOverflow);
  }
  for (int delay = 0; delay <= TAKE_DELAY + 1 && !bench.stopped(); ++delay) {
    bench.run(4 * L1A_SPACING);
    if (bench.words_accepted() != RECORD_WORDS - 1 || bench.records_pending() != DERAND_DEPTH)
      bench.score().fail(-1, "scenario", "derandomizer not full with the head record held");
    const int target = bench.fresh_frame();
    if (target < 0) break;
    const int64_t at = bench.cycle() + L1A_SPACING;
    const bool in_time = delay <= TAKE_DELAY;
    bench.release_cycle = at + delay;
    bench.l1a_at(at, bench.frame(target).bx, in_time ? kMatched : kOverflow);
    bench.run_to(bench.release_cycle + 1);
    bench.release_cycle = INT64_MAX;

    // Take the entry the refused L1A could not use
    if (!in_time) {
      const int refill = bench.fresh_frame();
      if (refill >= 0) bench.l1a_at(bench.cycle() + L1A_SPACING, bench.frame(refill).bx, kMatched);
    }
  }
  bench.hold_last_word = false;

  // STALL LONGER THAN THE RING TURNOVER
  bench.stall_until = bench.cycle() + turnover + 300;
  bench.traffic = Traffic{};
  bench.traffic.on = true;
  bench.traffic.rate = 0.05;
  bench.traffic.honor_busy = false;
  bench.run_to(bench.stall_until + 4 * DERAND_DEPTH * RECORD_WORDS);

  // BUSY THRESHOLDS, upstream honouring o_busy
  bench.traffic.honor_busy = true;
  bench.traffic.rate = 1.0;
  bench.traffic.oldest = 0;
  bench.traffic.duplicate = 0;
  bench.traffic.split = 0;
  bench.traffic.other = 2;
  for (int level : {0, 2, 5, 11, 12, 15}) {
    bench.threshold = level;
    bench.ready_probability = 0.12;
    bench.run(1500);
    bench.ready_probability = 1.0;
    bench.run(300);
  }
  bench.threshold = BASE_THRESHOLD;

  // RESET INSIDE A RECORD
  bench.ready_probability = 0.3;
  bench.traffic.rate = 0.2;
  bench.run(200);
  while (bench.words_accepted() == 0 && !bench.stopped()) bench.step();
  bench.reset_sequence(16, true, true);
  bench.traffic.on = false;
  bench.ready_probability = 1.0;
  bench.wait_frame_start(2);
  bench.run(N_SLOT);
  bench.l1a_at(bench.cycle() + L1A_SPACING, bench.frame(1).bx, kMatched);

  // L1A COUNT WRAP
  bench.traffic = Traffic{};
  bench.traffic.on = true;
  bench.traffic.rate = 1.0;
  bench.traffic.honor_busy = true;
  bench.traffic.recent = 10;
  bench.traffic.other = 30;
  const int wrap = bench.l1a_count() + COUNT_LOW_MASK + 150;
  while (bench.l1a_count() < wrap && !bench.stopped()) bench.step();
  bench.drain();
}

// RANDOM TEST
void random_test(Bench& bench, int events) {
  bench.threshold = BASE_THRESHOLD;
  bench.reset_sequence(8, false, false);
  bench.traffic.on = true;
  while (bench.l1a_count() < events && !bench.stopped()) {
    const int pick = bench.below(100);
    const int start_count = bench.l1a_count();
    bench.traffic = Traffic{};
    bench.traffic.on = true;
    bench.traffic.honor_busy = bench.chance(0.6);
    bench.frame_gap_max = bench.chance(0.5) ? 0 : 1 + bench.below(3 * N_SLOT);
    bench.repeat_percent = bench.chance(0.3) ? 5 : 0;
    bench.split_percent = bench.chance(0.3) ? 8 : 0;
    bench.stall_until = 0;
    const int levels[] = {0, 1, 2, 3, 3, 4, 5, 8, 11, 12, 15};
    bench.threshold = levels[bench.below(11)];

    if (pick < 47) {
      // Mixed traffic
      const double rates[] = {0.02, 0.05, 0.1, 0.3};
      const double ready[] = {1.0, 0.8, 0.5, 0.2, 0.05};
      bench.traffic.rate = rates[bench.below(4)];
      bench.ready_probability = ready[bench.below(5)];
      const int64_t end = bench.cycle() + 1000 + bench.below(4000);
      while (bench.cycle() < end && bench.l1a_count() < events && !bench.stopped()) bench.step();
    } else if (pick < 55) {
      // Derandomizer kept full, busy ignored
      bench.traffic.honor_busy = false;
      bench.traffic.rate = 1.0;
      bench.traffic.recent = 80;
      bench.ready_probability = 0.2 + 0.1 * bench.below(4);
      bench.run(600 + bench.below(1200));
    } else if (pick < 65) {
      // Sink stalled past the ring turnover
      bench.ready_probability = 0.7;
      bench.traffic.rate = 0.03;
      bench.stall_until = bench.cycle() + RING_TURNOVER + 50 + bench.below(500);
      bench.run_to(bench.stall_until + 200);
    } else if (pick < 75) {
      // Frames paused past the age limit
      bench.ready_probability = 0.9;
      bench.traffic.rate = 0.15;
      bench.traffic.edge = 40;
      bench.traffic.other = 4;
      bench.frames_on = false;
      bench.run(AGE_LIMIT + 100 + bench.below(3 * N_SLOT));
      bench.frames_on = true;
      bench.run(2 * N_SLOT);
    } else if (pick < 85) {
      // L1A bursts at the highest rate
      bench.traffic.rate = 1.0;
      bench.ready_probability = bench.chance(0.5) ? 0.3 : 0.6;
      bench.run(300 + bench.below(1200));
    } else if (pick < 93) {
      // Reset, in a record when one is under way
      bench.traffic.rate = 0.2;
      bench.ready_probability = 0.4;
      bench.run(400);
      for (int i = 0; i < 200 && bench.words_accepted() == 0; ++i) bench.step();
      bench.reset_sequence(13 + bench.below(20), bench.chance(0.7), bench.chance(0.7));
    } else {
      // Edges of the ring window
      bench.traffic.rate = 0.5;
      bench.traffic.edge = 60;
      bench.traffic.oldest = 20;
      bench.ready_probability = 0.9;
      bench.run(2000 + bench.below(2000));
    }
    if (bench.l1a_count() == start_count) bench.run(10);
  }
  bench.frames_on = true;
  bench.drain();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const Options options = parse_options(*context);
  if (options.test != "directed" && options.test != "random") {
    std::printf("readout_tb: unknown test %s\n", options.test.c_str());
    return 2;
  }

  Bench bench(context.get(), options);
  if (options.test == "directed")
    directed(bench);
  else
    random_test(bench, options.events);
  return bench.finish();
}
