#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "zvj_model.h"

#ifndef ZVJ_N_ETA
#define ZVJ_N_ETA 64
#endif
#ifndef ZVJ_N_PHI
#define ZVJ_N_PHI 72
#endif

namespace zvj_tb {

// GRID AND FRAME
constexpr int kNEta = ZVJ_N_ETA;
constexpr int kNPhi = ZVJ_N_PHI;
constexpr int kSlots = kNEta + 2;
constexpr int kTrailerSlot = kNEta + 1;
constexpr uint32_t kHeaderMarker = 0xBC;
constexpr uint32_t kTrailerMarker = 0x7C;
constexpr int kFrameBeats = 5;
constexpr int kSpecLatency = 42;  // trailer slot to last beat
constexpr int kLatencyLimit = 48;
constexpr uint32_t kDerandomizerEntries = 12;
constexpr uint64_t kRingSlots = 128;
constexpr uint64_t kRingRefused = 8;  // oldest slots refused to an L1A
constexpr int kRecordWords = 21;

// CROSSINGS
constexpr uint64_t kCrossingCycles = 11;
constexpr uint64_t kOrbitCrossings = 3564;
constexpr uint64_t kRingAge = 8448;  // cycles from a frame to its slot expiry

// Crossings per frame of this node, six at 64 x 72 where a frame fills them
constexpr uint64_t kFrameCrossings = (kSlots + kCrossingCycles - 1) / kCrossingCycles;
static_assert(kOrbitCrossings % kFrameCrossings == 0, "the node's phase must hold across orbits");

inline uint32_t bx_id(uint64_t crossing) { return static_cast<uint32_t>(crossing % kOrbitCrossings); }

// Bunch crossings as the upstream trigger counts them. Cycle 0 starts
// crossing first, and the node takes every kFrameCrossings-th crossing from
// its phase on.
struct CrossingClock {
  uint64_t first = 0;
  uint64_t phase = 0;

  uint64_t crossing(uint64_t cycle) const { return first + cycle / kCrossingCycles; }
  uint64_t start(uint64_t crossing) const { return (crossing - first) * kCrossingCycles; }

  // The node's latest crossing at or before the given one, or its first
  uint64_t own_before(uint64_t crossing) const {
    const uint64_t back = (crossing + kFrameCrossings - phase) % kFrameCrossings;
    return crossing >= back ? crossing - back : phase;
  }
  uint64_t own_after(uint64_t crossing) const {
    const uint64_t before = own_before(crossing);
    return before >= crossing ? before : before + kFrameCrossings;
  }
};

using Rng = std::mt19937_64;

inline uint32_t uniform(Rng& rng, uint32_t n) { return n ? static_cast<uint32_t>(rng() % n) : 0; }
inline uint32_t uniform(Rng& rng, uint32_t lo, uint32_t hi) { return lo + uniform(rng, hi - lo + 1); }

// LANE WORDS
uint16_t crc16_word(uint16_t crc, uint32_t word);
uint32_t header_word(uint32_t bx, uint32_t reserved = 0);

// Raw tower words of one event, index phi * kNEta + eta, as in zvj::EventIn.
using Towers = std::vector<uint32_t>;

struct LaneFault {
  bool silent = false;        // valid low for the whole frame
  int delay = 0;              // cycles late
  int drop_from = -1;         // first slot with valid low
  int drop_count = 0;         // slots with valid low, 0 for the rest of the frame
  int drop_again = -1;        // one more slot with valid low
  bool keep_words = false;    // frame words stay on the data in slots with valid low
  bool bad_header_marker = false;
  bool bad_trailer_marker = false;
  uint8_t header_marker_flip = 0;   // XOR on the header marker
  uint8_t trailer_marker_flip = 0;  // XOR on the trailer marker
  uint16_t crc_flip = 0;
  uint16_t bx_flip = 0;        // XOR on the frame BX ID
  std::optional<uint32_t> bx;  // header BX ID in place of the frame BX ID
};

struct FramePlan {
  Towers towers;
  uint64_t crossing = 0;
  uint32_t bx = 0;  // BX ID of the crossing, before any lane fault
  std::map<int, LaneFault> faults;  // by lane
  bool random_reserved = false;     // fill ignored bits of header and tower words
};

// Cycle-by-cycle lane inputs. Idle cycles drive valid low and random data
// whose top byte is never the header marker.
class Traffic {
 public:
  explicit Traffic(uint64_t seed) : rng_(seed) {}
  uint64_t length() const { return base_ + valid_.size() / kNPhi; }
  uint64_t placed_end() const { return placed_end_; }  // cycle after the last frame placed
  std::optional<uint64_t> crossing(uint64_t start) const;  // of the frame placed with slot 0 there
  void extend(uint64_t cycles);
  void release(uint64_t cycle);  // forget the cycles before this one
  void set(uint64_t cycle, int lane, bool valid, uint32_t data);
  bool valid(uint64_t cycle, int lane) const;
  uint32_t data(uint64_t cycle, int lane) const;

  // Places a frame with slot 0 at start and returns the cycle after slot 65.
  uint64_t place(const FramePlan& plan, uint64_t start);

  // Drives idle words with valid high and a marker other than 0xBC.
  void garbage(uint64_t start, uint64_t cycles, int lane);

 private:
  Rng rng_;
  uint64_t base_ = 0;
  uint64_t placed_end_ = 0;
  std::vector<uint8_t> valid_;
  std::vector<uint32_t> data_;
  std::map<uint64_t, uint64_t> crossings_;  // slot 0 cycle, crossing
};

// REGISTER MAP
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kSticky = 0x00C;
constexpr uint32_t kJetSeed = 0x010;
constexpr uint32_t kEgSeed = 0x014;
constexpr uint32_t kTauSeed = 0x018;
constexpr uint32_t kPuThreshold = 0x01C;
constexpr uint32_t kMetThreshold = 0x020;
constexpr uint32_t kHtThreshold = 0x024;
constexpr uint32_t kBusyThreshold = 0x028;
constexpr uint32_t kEventCount = 0x02C;
constexpr uint32_t kLaneEnable = 0x030;
constexpr uint32_t kVersion = 0x03C;
constexpr uint32_t kL1aReceived = 0x040;
constexpr uint32_t kL1aUnmatched = 0x048;
constexpr uint32_t kL1aLast = 0x05C;  // BUSY_CYCLES
constexpr uint32_t kGain = 0x100;
constexpr uint32_t kTowerMask = 0x400;
constexpr uint32_t kHdrErrCount = 0x800;
constexpr uint32_t kTrlErrCount = 0xA00;
constexpr uint32_t kEgIsoLut = 0xC00;
constexpr uint32_t kTauIsoLut = 0xE00;
constexpr uint32_t kIdValue = 0x5A564A01;
constexpr uint32_t kVersionValue = 0x00000100;
constexpr uint32_t kVersionMinorMask = 0x000000FF;
constexpr uint32_t kVersionMajorMask = 0x0000FF00;
constexpr uint32_t kVersionMajor = 1;  // release 1.0
constexpr uint32_t kVersionMinor = 0;
}  // namespace reg

bool register_address(const std::string& name, uint32_t& address, int& table_words);
std::string register_name(uint32_t address);

// TABLE TIMING
// A table write completing in cycle w is seen by the column whose slot is in
// cycle w - lag and every later one, for isolation tables by the clusters
// whose centre column is in that slot and later ones.
enum class TableKind { kGain, kTowerMask, kEgIso, kTauIso };
constexpr int kTableKinds = 4;
constexpr int kCalibTableLag = 2;  // GAIN, TOWER_MASK
constexpr int kIsoTableLag = 14;   // EG_ISO_LUT, TAU_ISO_LUT

std::optional<TableKind> table_kind(uint32_t address);  // none outside the four tables of the grid
const char* table_name(TableKind kind);
inline int table_lag(TableKind kind) {
  return kind == TableKind::kGain || kind == TableKind::kTowerMask ? kCalibTableLag : kIsoTableLag;
}
void put_table_word(zvj::Tables& tab, uint32_t address, uint32_t value);  // value as the register holds it

// Expected outcome of one APB transfer. Unknown parts are not checked.
struct ApbExpect {
  std::optional<uint32_t> rdata;
  std::optional<bool> slverr;
};

struct LinkEvent;

// COUNTER TIMING
// Every increment has the cycle of its cause, and reads see it from the
// specified delay after that cycle: a read sees an increment when the delay
// has passed by its sample cycle, and a CNT_CLEAR completing in cycle w
// drops every increment seen before cycle w + 2.
enum class CountFamily {
  kReceived,
  kMatched,
  kUnmatched,
  kDuplicate,
  kTooOld,
  kOverflow,
  kRecordsSent,
  kBusyCycles,
  kEventCount,
  kHeaderErrors,
  kTrailerErrors
};
constexpr int kCountFamilies = 11;
const char* family_name(CountFamily family);

// Cycles from a cause to the first sample cycle that sees it, in family order
constexpr std::array<int, kCountFamilies> kCountDelay = {4, 4, 4, 4, 4, 4, 2, 2, 5, 6, 5};
constexpr int kLostValidDelay = 5;  // HDR_ERR_COUNT after the tower slot that lost valid

inline int count_delay(CountFamily family) { return kCountDelay[static_cast<int>(family)]; }

// Register word of a counter that has seen raw increments
inline uint32_t counter_word(CountFamily family, uint64_t raw) {
  switch (family) {
    case CountFamily::kEventCount:
      return static_cast<uint32_t>(raw);
    case CountFamily::kHeaderErrors:
    case CountFamily::kTrailerErrors:
      return static_cast<uint32_t>(std::min<uint64_t>(raw, 0xFFFF));
    default:
      return static_cast<uint32_t>(std::min<uint64_t>(raw, 0xFFFFFFFF));
  }
}

class TimedCount {
 public:
  struct Increment {
    uint64_t from;  // first sample cycle that sees it
    uint64_t cause;
    int delay;
  };

  void add(uint64_t cause, int delay);
  void clear(std::optional<uint64_t> edge);  // none outside a timed run: drop all
  void reset() {
    increments_.clear();
    cleared_.reset();
  }

  // Increments seen by a read sampled in the given cycle, or by any later read
  uint64_t seen(std::optional<uint64_t> sample) const;

  // Increments whose update falls in cycles first to last, relative to the
  // sample cycle, and that no clear dropped, only those of one delay if given
  uint64_t updates(uint64_t sample, int first, int last, std::optional<int> delay = std::nullopt) const;

  // The increment seen from the cycle nearest the sample cycle, for reports
  std::optional<Increment> nearest(uint64_t sample) const;

 private:
  uint64_t between(int64_t low, int64_t high) const;  // increments seen from [low, high]
  int64_t kept_from() const;                           // first cycle whose increments survive the last clear

  std::vector<Increment> increments_;  // in order of the cycle they are seen from
  std::optional<uint64_t> cleared_;    // cycle of the last CNT_CLEAR
};

// STICKY AND STATUS TIMING
// A STICKY bit is seen from a fixed delay after the cycle of its cause,
// which is the trailer slot for the three frame faults and the L1A cycle for
// an overflow. A W1C write completing in cycle w clears from cycle w + 1
// unless a set is seen from that cycle too. STATUS shows the frame state
// (open from slot 0 to slot 65) and o_busy of a fixed number of cycles before
// the sample cycle.
enum class FlagCause { kSplit, kLostValid, kTrailer, kOverflow };
constexpr int kFlagCauses = 4;
const char* flag_cause_name(FlagCause cause);

// Cycles from a cause to the first sample cycle that sees its bits, in cause order
constexpr std::array<int, kFlagCauses> kFlagDelay = {5, 5, 5, 4};
constexpr std::array<uint32_t, kFlagCauses> kFlagBits = {3, 1, 1, 4};  // BX_SPLIT sets LINK_ERROR as well
constexpr int kFrameOpenDelay = 4;  // FRAME_OPEN after a cycle of the frame
constexpr int kBusyDelay = 0;       // STATUS.BUSY after o_busy

inline int flag_delay(FlagCause cause) { return kFlagDelay[static_cast<int>(cause)]; }

class TimedFlags {
 public:
  struct Change {
    uint32_t set = 0;
    uint32_t clear = 0;
    uint32_t causes = 0;  // one bit per FlagCause
  };

  void reset() {
    base_ = 0;
    changes_.clear();
  }
  void set(uint64_t from, FlagCause cause);
  void clear(uint64_t from, uint32_t bits);
  uint32_t value(uint64_t sample) const;  // seen by a read sampled in that cycle
  void forget(uint64_t before);           // fold the changes seen before that cycle
  const std::map<uint64_t, Change>& changes() const { return changes_; }

 private:
  uint32_t base_ = 0;
  std::map<uint64_t, Change> changes_;  // by first sample cycle that sees them
};

// Cycle-by-cycle frame state and o_busy, with the reset cycles
struct StatusCycle {
  bool reset = true;
  bool open = false;
  bool busy = false;
};

// Reads of STICKY for one cause, or of one STATUS edge, and where they met
// a change of the bits. W1C writes count for STICKY when they clear a bit in
// the cycle before, the cycle of, or the cycle after its set.
struct FlagReport {
  uint64_t at_setup = 0;
  uint64_t at_sample = 0;
  uint64_t in_wait = 0;
  uint64_t clear_before = 0;
  uint64_t clear_same = 0;
  uint64_t clear_after = 0;
};
constexpr int kStatusEdges = 4;  // FRAME_OPEN rise and fall, BUSY rise and fall

struct FlagReads {
  uint64_t reads = 0;
  uint64_t mismatches = 0;
};

// Reads of one counter family and where they met its updates. A read whose
// sample cycle is s meets an update made at the end of cycle s - 1 (seen), s
// (not seen) or s + 1 and s + 2, its wait states (not seen).
struct FamilyReport {
  uint64_t reads = 0;
  uint64_t at_setup = 0;
  uint64_t at_sample = 0;
  uint64_t in_wait = 0;
  uint64_t cleared_at_update = 0;  // increments made in the cycle of a CNT_CLEAR
  uint64_t mismatches = 0;
  uint64_t lost_valid_at_setup = 0;  // HDR_ERR_COUNT only
  uint64_t lost_valid_at_sample = 0;
};

// Register file as the specification defines it, updated at the edges where
// transfers complete. Counters follow the link and readout models with the
// cycles of their causes once the bench calls set_cycle.
class RegModel {
 public:
  RegModel();
  void reset();
  void set_cycle(uint64_t cycle) {
    now_ = cycle;
    timed_ = true;
  }
  ApbExpect expect(bool write, uint32_t address) const;
  void write(uint32_t address, uint32_t data, uint32_t strb);
  void count_event(const LinkEvent& event);  // lane counters and STICKY of a closed event
  void count_open() { event_count_.add(now_, count_delay(CountFamily::kEventCount)); }
  void count_header_error(int lane, uint64_t cause) {
    hdr_err_[lane].add(cause, count_delay(CountFamily::kHeaderErrors));
  }
  void count_lost_valid(int lane, uint64_t cause) { hdr_err_[lane].add(cause, kLostValidDelay); }
  void count_trailer_error(int lane, uint64_t cause) {
    trl_err_[lane].add(cause, count_delay(CountFamily::kTrailerErrors));
  }
  void flag_event(const LinkEvent& event);  // STICKY causes of a closed event
  void flag(FlagCause cause, uint64_t cycle);

  bool enable() const { return ctrl_ & 1; }
  bool lane_enabled(int lane) const { return (lane_enable_[lane / 32] >> (lane % 32)) & 1; }
  zvj::Thresholds thresholds() const;
  zvj::Tables tables() const;  // with every write made so far

  // Table writes of a timed run, kept while an event in flight can need
  // them, so that each column and cluster takes the tables of its own cycle
  struct TableWrite {
    uint64_t cycle;  // completion
    uint32_t address;
    uint32_t before, after;
  };
  zvj::Tables tables_at(uint64_t last) const;  // with the writes completing up to cycle last
  bool tables_written(uint64_t first, uint64_t last) const;
  const TableWrite* table_write(uint32_t address, uint64_t cycle) const;

  // Readout counters, L1A_RECEIVED to BUSY_CYCLES in address order
  enum Readout { kReceived, kMatched, kUnmatched, kDuplicate, kTooOld, kOverflow, kRecordsSent, kBusyCycles };
  void count_readout(Readout counter, std::optional<uint64_t> cause = std::nullopt) {
    readout_[counter].add(cause.value_or(now_), count_delay(static_cast<CountFamily>(counter)));
  }
  uint32_t readout(Readout counter) const;

  uint32_t event_count() const;
  uint32_t busy_threshold() const { return busy_threshold_; }
  uint32_t sticky() const { return timed_ ? flags_.value(now_) : sticky_; }
  void set_overflow() { flag(FlagCause::kOverflow, now_); }
  void set_busy(bool busy) { untimed_busy_ = busy; }  // STATUS.BUSY outside a timed run

  // STICKY and STATUS reads are judged once the cycles after their sample
  // cycle are known. note_cycle takes the frame state and o_busy of a cycle
  // at its end and returns the reads found wrong.
  bool flag_register(uint32_t address) const {
    return timed_ && (address == reg::kSticky || address == reg::kStatus);
  }
  void judge_flags(uint32_t address, uint64_t sample, uint32_t seen) { flag_reads_.push_back({address, sample, seen}); }
  std::vector<std::string> note_cycle(uint64_t cycle, const StatusCycle& status);
  size_t flag_reads_waiting() const { return flag_reads_.size(); }
  uint32_t status(uint64_t sample) const;
  const FlagReads& sticky_reads() const { return sticky_reads_; }
  const FlagReads& status_reads() const { return status_reads_; }
  const std::array<FlagReport, kFlagCauses>& sticky_reports() const { return sticky_reports_; }
  const std::array<FlagReport, kStatusEdges>& status_reports() const { return status_reports_; }
  uint32_t hdr_err(int lane) const;
  uint32_t trl_err(int lane) const;

  // Counter reads, judged with their sample cycle. judge_count returns an
  // empty string when the value agrees.
  bool counter(uint32_t address) const { return count_at(address) != nullptr; }
  std::string judge_count(uint32_t address, uint64_t sample, uint32_t seen);
  const std::array<FamilyReport, kCountFamilies>& families() const { return families_; }

 private:
  std::optional<uint32_t> read_value(uint32_t address, bool& mapped, bool& read_only) const;
  void clear_counters();
  const TimedCount* count_at(uint32_t address) const;
  CountFamily family_at(uint32_t address) const;
  uint32_t counter_value(CountFamily family, const TimedCount& count, std::optional<uint64_t> sample) const;
  std::string judge_sticky(uint64_t sample, uint32_t seen);
  std::string judge_status(uint64_t sample, uint32_t seen);
  bool status_bit(uint64_t sample, int bit) const;

  uint64_t now_ = 0;
  bool timed_ = false;
  uint32_t ctrl_ = 0, sticky_ = 0, busy_threshold_ = 0;
  bool untimed_busy_ = false;
  TimedFlags flags_;
  struct FlagRead {
    uint32_t address;
    uint64_t sample;
    uint32_t seen;
  };
  std::deque<FlagRead> flag_reads_;
  std::deque<std::pair<uint64_t, uint32_t>> sticky_clears_;  // W1C writes not yet met by a read
  std::deque<StatusCycle> status_;                           // by cycle, from status_first_
  uint64_t status_first_ = 0;
  FlagReads sticky_reads_, status_reads_;
  std::array<FlagReport, kFlagCauses> sticky_reports_{};
  std::array<FlagReport, kStatusEdges> status_reports_{};
  uint32_t jet_seed_ = 0, eg_seed_ = 0, tau_seed_ = 0, pu_threshold_ = 0;
  uint32_t met_threshold_ = 0, ht_threshold_ = 0;
  TimedCount event_count_;
  std::array<TimedCount, 8> readout_;
  std::array<uint32_t, 3> lane_enable_{};
  std::vector<uint32_t> gain_, tower_mask_;
  std::vector<TimedCount> hdr_err_, trl_err_;
  std::array<uint32_t, 128> eg_iso_{}, tau_iso_{};
  std::deque<TableWrite> table_writes_;
  std::array<FamilyReport, kCountFamilies> families_{};
};

// LINK MODEL
// Applies the frame rules to the words seen at the lane inputs and hands each
// closed frame to the reference model.
struct LinkEvent {
  zvj::EventIn in;
  uint64_t open_cycle = 0;
  uint64_t trailer_cycle = 0;
  std::optional<uint64_t> crossing;  // none when no frame was placed at the open cycle
};

// Lane fault combinations seen at the inputs of closed frames, and header
// words at the inputs that must not open a frame
enum class LinkCorner {
  kHeaderWithoutValid,    // header word with the reference BX ID, valid low
  kBadMarkerMatchingBx,   // wrong marker, reference BX ID
  kTrailerWithoutValid,   // good trailer word on a live lane, valid low
  kTowerWithoutValid,     // lost valid while the frame words stay on the data
  kHeaderThenLost,        // header error, then valid low in a tower slot
  kLostTwice,             // valid low, high again, low again in tower slots
  kLostThenTrailer,       // lost valid and a failing trailer
  kNeighbours,            // adjacent lanes failing in different ways
  kEdgeLanes,             // the first and the last lane failing
  kConsecutive,           // a lane failing in two events in a row, in different ways
  kNoOpenWithoutValid,    // majority of header words only counting those with valid low
  kNoOpenWrongMarker,     // majority of valid words only counting those with a marker one bit off
  kVoteWithoutValid,      // reference BX ID that the header words with valid low would turn
  kVoteWrongMarker,       // reference BX ID that the valid words with a marker one bit off would turn
  kHeaderMarkerBits,      // header markers with each single bit wrong
  kTrailerMarkerBits,     // trailer markers with each single bit wrong, on live lanes
  kSplitAtHalf,           // exactly half the enabled lanes match the reference
  kOneAboveHalf,          // one lane more than half matches
};
constexpr int kLinkCorners = 18;
const char* link_corner_name(LinkCorner corner);

class LinkModel {
 public:
  void reset() { open_ = false; evnum_ = 0; previous_.clear(); }
  bool open() const { return open_; }

  // One cycle, before the edge that ends it. Returns true when a frame closes.
  bool step(uint64_t cycle, bool rst_n, const Traffic& traffic, RegModel& regs, LinkEvent& closed);
  const std::array<uint64_t, kLinkCorners>& corners() const { return corners_; }

 private:
  void note_corners(const Traffic& traffic, uint64_t trailer);

  bool open_ = false;
  int slot_ = 0;
  uint32_t evnum_ = 0;
  LinkEvent event_;
  std::vector<uint16_t> crc_;
  std::vector<uint16_t> data_crc_;                    // over the data words, valid or not
  std::vector<uint8_t> header_valid_;                 // [lane]
  std::vector<std::vector<uint8_t>> tower_valid_;     // [lane][eta]
  std::vector<zvj::LaneStatus> previous_;             // lanes of the event before
  uint32_t previous_evnum_ = 0;
  std::array<uint64_t, kLinkCorners> corners_{};
  uint32_t header_marker_bits_ = 0, trailer_marker_bits_ = 0;  // single wrong bits seen
};

// FRAME CHECKS
enum class Group { kHeader, kJet, kEg, kTau, kSums, kUnused };
constexpr int kGroups = 6;
const char* group_name(Group group);

struct KnownIssues {
  std::set<Group> fields;
  bool load(const std::string& path);
};

using Frame = std::array<uint64_t, 20>;

// Returns the groups that differ and a description of the first differing
// object outside the known groups (or inside them when all are known).
std::set<Group> compare_frames(const Frame& expected, const Frame& seen, const KnownIssues& known,
                               std::string& first);

// SIMULATION OPTIONS
struct Options {
  int events = 100;
  double pileup = 140.0;  // interactions per crossing
  uint64_t seed = 1;
  bool compare = false;
  bool full_occupancy = false;
  bool latency_histogram = false;
  bool stop_at_failure = false;
  std::string scenario = "random";
  std::string known_issues;
  std::vector<std::pair<std::string, std::string>> regs;
  bool apb_noise = false;      // random PPROT, PADDR[1:0] and read PWDATA
  uint64_t reset_cycles = 8;   // first reset, from power-up

  // Upstream trigger and DAQ sink
  double l1a_rate = 0.0;       // per crossing
  double l1a_own_rate = -1.0;  // per crossing of this node, negative to use l1a_rate
  double l1a_repeat = 0.0;     // per crossing, repeat of a recent L1A
  int l1a_latency = 300;       // crossings
  int busy_reaction = 2;       // crossings
  double daq_stall = -1.0;     // per cycle, negative to use the scenario's value
  uint64_t daq_stall_burst = 0;
  std::string daq_pattern;     // toggle or ends, in place of random stalls
  std::vector<std::string> required;  // outcomes the run must reach
};

}  // namespace zvj_tb
