#pragma once

#include <algorithm>
#include <memory>

#include "Vzvj_top.h"
#include "verilated.h"
#include "zvj_tb.h"

namespace zvj_tb {

struct ApbOp {
  uint64_t cycle = 0;  // earliest setup phase
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool check = true;  // compare read data with the register model
  bool planned = false;  // compare read data with a scenario's fault plan as well
};

// An event's frame is known once the last table write that its clusters
// can see has completed.
struct Expected {
  LinkEvent event;
  zvj::EventOut out;
  bool resolved = false;
};

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context);
  ~Bench();

  // SCHEDULE
  void reset_at(uint64_t start, uint64_t cycles);
  void apb_write(uint64_t cycle, uint32_t address, uint32_t data, uint32_t strb = 0xF);
  void apb_read(uint64_t cycle, uint32_t address, bool check = true);
  bool load_table(uint64_t cycle, uint32_t address, int words, const std::string& path);
  void l1a(uint64_t cycle, uint32_t bx) { l1a_.push_back({cycle, bx}); }
  void daq_ready_percent(int percent) { ready_percent_ = percent; }
  void require(const std::string& outcome) { required_.push_back(outcome); }
  void require_isolation_split(int kind) { split_required_[kind] = true; }  // 0 e/gamma, 1 tau
  void reach(const std::string& corner, uint64_t count) { corners_[corner] += count; }  // from a scenario

  // A table write aimed at the column or cluster centre column in slot cycle
  // user_slot, completing offset cycles after the cycle that makes it the
  // first user
  void aim_table_write(uint32_t address, uint64_t user_slot, int offset) {
    table_aims_.insert({user_slot, {address, user_slot, offset}});
  }
  void expect_table_write(uint64_t cycle) { table_write_cycles_.insert(cycle); }
  void expect_write(uint64_t cycle) { write_cycles_.insert(cycle); }  // any register, aimed by a scenario

  // Lane error counts that a scenario derives from its own fault plan. A
  // planned read is judged by these counts and by the register model. The
  // plan follows no reset or CNT_CLEAR, so its scenarios use neither.
  void plan_count(uint32_t address, uint64_t cause, int delay) { planned_counts_[address].add(cause, delay); }
  void read_planned(uint64_t cycle, uint32_t address);

  // RUN
  void run_to(uint64_t cycle);
  void settle();      // traffic played, frames out, APB queue empty
  void audit();       // read every counter and status register and compare
  int finish();       // closing report, returns the exit status

  Traffic& traffic() { return traffic_; }
  const CrossingClock& clock() const { return clock_; }
  uint64_t l1a_phase() const;  // cycle of a crossing on which the upstream sends L1As
  void set_crossing(uint64_t crossing);  // of the current cycle, before any frame
  uint64_t cycle() const { return cycle_; }
  bool last_beat_now() const;  // o_gt_last of the last frame sent is high in this cycle
  void fail(const std::string& text) { fail_interface(text); }
  bool record_open() const { return record_word_ > 0; }
  size_t records_waiting() const { return records_.size(); }
  uint64_t overflows() const { return outcomes_[kOverflow]; }
  int record_word_shown() const;  // word of the front record on the DAQ port in this cycle, -1 for none
  uint64_t reset_word_hits(int word, bool ready) const { return reset_words_[word][ready]; }
  std::optional<uint64_t> last_match_l1a() const { return last_match_l1a_; }  // latest L1A that found a slot to copy
  uint64_t reset_match_hits(int offset) const { return reset_matches_[offset]; }
  bool busy_shown() const { return dut_->o_busy != 0; }  // o_busy in this cycle
  void hold_daq(uint64_t until) { daq_hold_until_ = until; }  // TREADY low before that cycle
  void forbid_overflow() { overflow_forbidden_ = true; }
  void note_reaction_limit(uint32_t threshold) { ++reaction_limits_[threshold]; }
  const RegModel& registers() const { return regs_; }

 private:
  void tick();
  void drive_apb();
  void sample_apb(bool rst_n, std::optional<ApbOp>& completed);
  void monitor(bool rst_n);
  std::optional<uint32_t> upstream_l1a(uint64_t cycle);
  bool upstream_done() const;
  bool daq_ready();
  void accept_l1a(uint32_t bx);
  void decide_l1a();
  bool follow_busy(bool rst_n);
  void monitor_daq(bool rst_n, bool ready);
  void note_ring_edge(uint32_t bx, uint64_t now);
  void report_readout_edges();
  void report_every_event();
  void frame_done();
  void resolve(Expected& entry);
  void judge_aims(const Expected& entry);
  void report_table_aims();
  void check_accuracy(const Expected& entry);
  void tally(const Expected& entry);
  void tally_isolation(const Expected& entry);
  bool requires_outcome(const std::string& name) const {
    return std::find(required_.begin(), required_.end(), name) != required_.end();
  }
  bool corners_required() const;
  static bool corner_outcome(const std::string& name);
  void tally_corners(const Expected& entry);
  void report_corners();
  void report_isolation();
  void report_counter_reads();
  void report_flag_reads();
  void fail_interface(const std::string& text);
  void fail_register(const std::string& text);
  bool in_reset(uint64_t cycle) const;
  std::string reset_distance() const;

  const Options& options_;
  VerilatedContext* context_;
  std::unique_ptr<Vzvj_top> dut_;
  Traffic traffic_;
  CrossingClock clock_;
  RegModel regs_;
  LinkModel link_;
  KnownIssues known_;

  uint64_t cycle_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> resets_;
  bool was_reset_ = false;
  bool assertion_seen_ = false;

  // APB
  enum class ApbState { kIdle, kSetup, kAccess };
  std::deque<ApbOp> apb_queue_;
  ApbState apb_state_ = ApbState::kIdle;
  ApbOp apb_op_;
  int apb_wait_ = 0;
  uint64_t apb_sample_ = 0;              // first access cycle
  std::optional<ApbExpect> apb_expect_;  // read, taken in its sample cycle
  Rng apb_rng_{11};
  uint64_t apb_noise_ = 0;  // ignored bits of the current transfer
  bool apb_setup_reset_ = false;  // setup phase in a reset cycle
  bool apb_held_ = false;         // access phase in a reset cycle
  std::array<std::array<uint64_t, 3>, 2> apb_resets_{};  // by read or write: held from before, held from inside, after

  // FRAME CAPTURE
  std::deque<Expected> expected_;
  int beat_ = -1;
  Frame frame_{};

  // READOUT
  struct RingFrame {
    uint64_t sequence;  // frames written since reset
    uint32_t evnum;
    uint32_t bx;
    bool bx_split;
    uint64_t first_beat;
    uint64_t last_beat;
    uint64_t hidden_from;  // a newer frame with the same BX ID was written
    bool accepted;
    Frame frame;
    std::optional<uint64_t> crossing;
    bool overflowed = false;  // an L1A for it found the derandomizer full
  };
  struct PendingL1a {
    uint64_t cycle;
    uint64_t sequence;  // of the matching frame
    uint32_t count;     // L1As since reset, this one included
    bool own;           // the crossing model expects the same frame
    bool judged;        // by crossing as well as by BX ID
  };
  using Record = std::array<uint64_t, kRecordWords>;
  enum Outcome { kMatched, kUnmatched, kDuplicate, kTooOld, kOverflow, kOutcomes };

  // Where a written frame stands for an L1A in this cycle
  enum class Standing { kLive, kEarly, kExpired, kRewritten, kHidden };
  Standing standing(const RingFrame& entry, uint64_t now) const;

  // L1As for crossings that the node recorded, by what became of them
  enum Own {
    kOwnMatched,
    kOwnDuplicate,
    kOwnRefused,
    kOwnExpired,
    kOwnRewritten,
    kOwnOverflow,
    kOwnSplit,
    kOwnLost,
    kOwnEarly,
    kOwnRelabeled,
    kOwnHidden,
    kOwnOutcomes
  };
  struct Recorded {
    uint32_t bx;
    bool bx_split;
    uint64_t epoch;  // reset cycles before it
    bool written;
  };
  std::optional<uint64_t> target_crossing(uint32_t bx) const;
  const RingFrame* expect_by_crossing(uint64_t crossing, uint64_t writing, std::optional<Own>& own) const;
  void check_target(uint32_t bx, std::optional<uint64_t> target, const RingFrame* expected, const RingFrame* match);
  void note_wrap(const RingFrame& frame);
  bool relabeled(uint32_t bx) const;
  void note_hidden(uint32_t bx, uint64_t now);
  void report_crossings(uint64_t l1as);

  std::deque<std::pair<uint64_t, uint32_t>> l1a_;  // cycle, BX ID
  std::deque<RingFrame> ring_;
  uint64_t ring_written_ = 0;
  uint64_t frame_first_beat_ = 0;
  std::deque<PendingL1a> pending_;
  std::deque<Record> records_;
  std::deque<uint64_t> record_matches_;  // cycle of each record's match
  uint64_t record_end_ = 0;              // last word of the latest record accepted
  bool late_record_ = false;
  bool record_shown_ = false;  // first word of the front record on the port
  uint64_t record_start_worst_ = 0;
  uint32_t l1a_since_reset_ = 0;
  int record_word_ = 0;
  bool daq_stalled_ = false;
  uint64_t daq_held_data_ = 0;
  bool daq_held_last_ = false;
  int ready_percent_ = 100;
  Rng daq_rng_{7};

  // UPSTREAM AND SINK
  Rng upstream_rng_;
  Rng sink_rng_;
  std::map<uint64_t, Recorded> recorded_;  // by crossing, frames closed by the link
  uint64_t epoch_ = 0;
  std::deque<uint64_t> asked_;  // recent crossings with an L1A
  uint64_t last_l1a_ = 0;
  bool upstream_busy_ = false;
  int crossings_since_busy_ = 0;
  uint64_t burst_start_ = 0;
  uint64_t burst_end_ = 0;

  // RING BOUNDARIES
  // L1As in the cycle of a ring boundary (offset 0) or the cycle after it
  // (offset 1): the last beat for its own frame and for the frame 120 older,
  // the first beat for the frame 128 older
  enum RingEdge { kEdgeWritten, kEdgeRefused, kEdgeRewritten, kRingEdges };
  std::array<std::array<uint64_t, 2>, kRingEdges> ring_edges_{};
  std::array<std::array<uint64_t, 2>, kRingEdges> ring_edges_wrap_{};  // at the ring wrap
  std::array<std::array<uint64_t, 2>, 2> expiry_edges_{};  // last cycle of the ring age or the one after, frame beat on o_gt

  // SINK
  uint64_t records_done_ = 0;
  uint64_t sink_hold_key_ = UINT64_MAX;  // record and word that the sink last held
  uint64_t sink_hold_until_ = 0;
  bool first_held_ = false, last_held_ = false;
  uint64_t first_holds_ = 0, last_holds_ = 0;  // records with word 0 or the last word held
  uint64_t daq_hold_until_ = 0;

  // BUSY REACTION
  bool overflow_forbidden_ = false;
  std::array<uint64_t, 16> reaction_limits_{};  // rounds at the longest reaction, by BUSY_THRESHOLD

  // RESETS ON A RECORD, by word on the port and TREADY in the first reset cycle
  std::array<std::array<uint64_t, 2>, kRecordWords> reset_words_{};

  // RESETS AFTER A MATCHED L1A, by cycles from the L1A to the first reset cycle
  std::optional<uint64_t> last_match_l1a_;
  std::array<uint64_t, 16> reset_matches_{};

  // BUSY
  bool busy_expected_ = false;
  bool busy_judged_ = false;  // busy_expected_ comes from a cycle outside reset
  uint32_t busy_limit_ = 0;   // BUSY_THRESHOLD and free entries behind busy_expected_
  uint32_t busy_free_ = 0;
  std::array<std::array<uint64_t, 2>, 16> busy_edges_{};  // by threshold, high at it and low one above
  uint64_t busy_cycles_ = 0;
  bool busy_port_ = false;   // o_busy of the cycle before
  uint64_t busy_rises_ = 0;  // seen at the port
  uint64_t busy_port_cycles_ = 0;
  uint64_t live_cycles_ = 0;
  size_t peak_records_ = 0;
  uint64_t record_freed_ = UINT64_MAX;  // cycle the last record ended with the derandomizer full
  uint64_t freed_takes_ = 0;          // matches that took that entry in its cycle
  uint64_t rematches_ = 0;            // matches of a frame refused for overflow before
  uint64_t frames_left_ = 0;          // frames whose last beat left o_gt

  // FAULT PLAN COUNTS, by counter address
  std::map<uint32_t, TimedCount> planned_counts_;
  uint64_t planned_reads_ = 0;
  uint64_t planned_misses_ = 0;

  // RESULTS
  std::vector<std::string> required_;
  std::array<bool, 2> split_required_{};
  int passed_ = 0;
  int failed_ = 0;
  int interface_failures_ = 0;
  int register_failures_ = 0;
  int reported_ = 0;
  int first_latency_ = -1;
  std::map<int, int> latency_;
  std::map<Group, int> known_misses_;
  std::map<std::string, int> flags_;  // expected outcomes, to show what a run covered
  std::map<std::string, uint64_t> corners_;  // events at a jet, threshold or sum limit, by name
  std::array<uint64_t, kOutcomes> outcomes_{};
  std::array<uint64_t, kOwnOutcomes> own_{};
  int target_failures_ = 0;
  bool failure_counted() const {
    return failed_ || interface_failures_ || register_failures_ || accuracy_failures_ || target_failures_;
  }
  std::set<uint64_t> wrap_before_, wrap_after_;  // orbits with a matched L1A close to their start
  uint64_t own_l1as_ = 0;
  uint64_t unjudged_l1as_ = 0;
  uint64_t unjudged_matches_ = 0;
  uint64_t hidden_l1as_ = 0;   // an older slot with the BX ID was hidden
  uint64_t hidden_first_ = 0;  // in the first cycle of the hiding
  uint64_t hidden_last_ = 0;   // in the cycle before it
  uint64_t withheld_l1as_ = 0;
  uint64_t obedient_overflows_ = 0;

  // MAGNITUDE ACCURACY
  struct Accuracy {
    const char* name;
    int lsb;
    uint64_t events = 0;
    bool any = false;
    double margin = 0.0;  // GeV below the limit, worst case
    uint32_t evnum = 0;
    double seen = 0.0, exact = 0.0;
  };
  Accuracy met_{"MET", 1024 + 48};
  Accuracy mht_{"MHT", 1024 + 85};
  int accuracy_failures_ = 0;

  // ISOLATION, sent e/gamma and tau clusters
  struct IsolationCount {
    const char* name;
    uint64_t isolated = 0;
    uint64_t not_isolated = 0;
    uint64_t at_limit = 0;     // isolation equals the table entry
    uint64_t above_limit = 0;  // isolation is the table entry plus one
    uint64_t high_et = 0;      // unclamped ET of 256 or more, at or one above its entry
  };
  std::array<IsolationCount, 2> isolation_{{{"e/gamma"}, {"tau"}}};

  // Sent clusters by the isolation table entry the model judged them by
  struct EntryOutcomes {
    uint64_t isolated = 0;
    uint64_t not_isolated = 0;
    uint64_t at_limit = 0;
    uint64_t above_limit = 0;
  };
  std::array<std::array<EntryOutcomes, 128>, 2> entries_{};  // 16 * eta bin + ET bin
  std::array<std::array<EntryOutcomes, 8>, 2> clamped_{};    // ET 256 to 1022, by eta bin
  void report_isolation_entries();

  // CORNERS of links, calibration, pile-up and frame fields reached by sent objects
  void tally_limits(const Expected& entry);
  void report_limits();
  std::map<std::string, uint64_t> limits_;

  // TABLE WRITES AT A BOUNDARY
  struct TableAim {
    uint32_t address;
    uint64_t user_slot;
    int offset;  // -1, 0 or 1
  };
  struct BoundaryCount {
    uint64_t aimed = 0;
    uint64_t sharp = 0;  // the boundary user's result depends on whether it sees the write
  };
  std::multimap<uint64_t, TableAim> table_aims_;  // by user slot
  std::set<uint64_t> table_write_cycles_;
  std::set<uint64_t> write_cycles_;
  std::array<std::array<BoundaryCount, 3>, kTableKinds> boundaries_{};
  uint64_t aims_missed_ = 0;

  // RESETS IN FLIGHT
  // Offsets count from the latest header slot at the lane inputs to the
  // last beat of its frame. Past the header slot itself the frame must have
  // opened there.
  bool header_at_inputs(uint64_t cycle) const;
  void note_reset(uint64_t cycle, bool rst_n, bool opened);
  void report_reset_offsets();
  std::optional<uint64_t> latest_header_;
  std::optional<uint64_t> latest_open_;
  std::map<int, uint64_t> reset_offsets_;
  uint64_t offset_resets_ = 0;
  bool reopen_due_ = false;
  uint64_t reopened_ = 0;  // a frame opened in the first cycle after the reset
  uint64_t reopened_compared_ = 0;
  std::set<uint64_t> reopen_cycles_;
};

bool run_scenario(Bench& bench, const Options& options);

}  // namespace zvj_tb
