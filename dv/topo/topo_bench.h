#pragma once

#include <deque>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "Vzvj_topo.h"
#include "topo_gen.h"
#include "verilated.h"

#ifndef TOPO_N_JETS
#define TOPO_N_JETS 12
#endif
#ifndef TOPO_N_EGS
#define TOPO_N_EGS 8
#endif
#ifndef TOPO_N_TAUS
#define TOPO_N_TAUS 8
#endif
#ifndef TOPO_N_ALGO
#define TOPO_N_ALGO 8
#endif
#ifndef TOPO_N_ETA
#define TOPO_N_ETA 64
#endif

namespace topo_tb {

constexpr int kResetCycles = 4;
constexpr int kLateLimit = 10;  // cycles past its due cycle before a decision counts as missing
constexpr int kMaxReports = 10;

topo::Params build_params();

// SIMULATION OPTIONS
struct Options {
  int events = 100;
  uint64_t seed = 1;
  bool compare = false;
  std::string settings;
  int rate = topo::kSpacing;  // cycles between first beats
  double gaps = 0.0;          // probability of extra idle cycles after a frame
  std::string source = "objects";
  std::string scenario = "random";
  double pileup = 140.0;
  bool latency_histogram = false;
  std::string known_issues;
  bool stop_at_failure = false;
  std::vector<std::string> required;
};

// REGISTERS
// Names follow the register table, with the algorithm index in brackets
// (LEG_A[2]). Fields are ALGO2.LEG_A.ET_MIN or ALGO2.DR2_MAX.
std::string register_name(const topo::Params& params, uint32_t address);
bool register_address(const topo::Params& params, const std::string& name, uint32_t& address);
std::vector<uint32_t> mapped_registers(const topo::Params& params);
bool algo_register(const topo::Params& params, uint32_t address);  // mapped staging register
bool counter_register(const topo::Params& params, uint32_t address);
std::vector<std::pair<uint32_t, uint32_t>> encode_algo(int index, const topo::Algo& algo);
uint32_t mass_bound(double gev);  // the code software sets for a mass in GeV

struct SettingWrite {
  uint32_t address = 0;
  uint32_t data = 0;
  bool commit = false;  // a COMMIT write
};
bool read_settings(const std::string& path, const topo::Params& params, std::vector<SettingWrite>& writes,
                   std::string& error);

// STIMULUS
struct Beat {
  bool valid = false;
  bool first = false;
  bool last = false;
  topo::BeatData data{};
};

struct FrameFault {
  uint32_t valid_low = 0;     // bit k for beat k, 1 to 4
  uint32_t first_inside = 0;  // bit k for beat k, 1 to 4
  uint32_t last_early = 0;    // bit k for beat k, 0 to 3
  bool last_missing = false;
  int beats = 5;  // beats driven, fewer for a frame cut short
};

struct ApbOp {
  uint64_t cycle = 0;  // setup phase, the earliest one
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool aimed = false;  // a failure unless the setup phase is in that cycle
};

struct ApbDone {
  ApbOp op;
  uint64_t setup = 0;
  uint64_t sample = 0;  // first access cycle outside reset
  uint64_t done = 0;
  bool slverr = false;
  uint32_t rdata = 0;
  bool expected_slverr = false;  // from the model
  uint32_t expected_rdata = 0;
  bool cut = false;  // a reset fell in its access phase
};

// FRAME RULES
// Opened, refused and stray beats and the malformed kinds, from the inputs
// alone, for the invariants that run without the model.
inline uint32_t valid_low_bit(int beat) { return 1u << (beat - 1); }    // beats 1 to 4
inline uint32_t first_inside_bit(int beat) { return 1u << (3 + beat); }  // beats 1 to 4
inline uint32_t last_early_bit(int beat) { return 1u << (8 + beat); }    // beats 0 to 3
constexpr uint32_t kLastMissing = 1u << 12;
constexpr uint32_t kIndexError = 1u << 13;

struct OpenedFrame {
  uint64_t first = 0;
  Frame beats{};
  uint32_t kinds = 0;  // error bits above
  std::vector<topo::Algo> active;
  bool malformed() const { return kinds != 0; }
};

struct RefusedFrame {
  uint64_t first = 0;
  int spacing = 0;  // cycles after the first beat of the last opened frame
  int beats = 1;    // beats in its span, first beat included
  bool cut = false;
};

struct CycleRules {
  bool opened = false;
  bool refused = false;
  bool stray = false;
};

class FrameRules {
 public:
  explicit FrameRules(const topo::Params& params) : params_(params) {}
  void reset();
  CycleRules step(uint64_t cycle, const topo::Inputs& in, const std::vector<topo::Algo>& active);
  std::deque<OpenedFrame>& finished() { return finished_; }  // complete opened frames
  std::deque<RefusedFrame>& refused_done() { return refused_done_; }
  std::optional<uint64_t> last_open() const { return last_open_; }

 private:
  void finish_refused(bool cut);
  void finish_open();

  topo::Params params_;
  std::optional<uint64_t> last_open_;
  std::optional<OpenedFrame> open_;
  std::optional<RefusedFrame> refused_;
  std::deque<OpenedFrame> finished_;
  std::deque<RefusedFrame> refused_done_;
};

bool index_error(const topo::Params& params, const FrameContent& content);

// KNOWN ISSUES
// Lines "field topo_header", "field topo_error", "field topo_algo" and
// "field topo_registers" make the misses of that group counted, not failed.
// Other field lines belong to other harnesses and are skipped.
enum class Group { kHeader, kError, kAlgo, kRegisters };
struct KnownIssues {
  std::set<Group> groups;
  bool load(const std::string& path);
};

// BENCH
class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context);
  ~Bench();

  const topo::Params& params() const { return params_; }
  const Options& options() const { return options_; }
  uint64_t cycle() const { return cycle_; }

  // SCHEDULE
  void reset_at(uint64_t start, uint64_t cycles);
  void beat(uint64_t cycle, const Beat& beat);
  void frame(uint64_t first, const Frame& frame, const FrameFault& fault = {});
  void apb(const ApbOp& op) { apb_queue_.push_back(op); }
  void write(uint64_t cycle, uint32_t address, uint32_t data, uint32_t strb = 0xF, bool aimed = false);
  void read(uint64_t cycle, uint32_t address, bool aimed = false);
  uint64_t stream_end() const { return stream_.empty() ? 0 : stream_.rbegin()->first + 1; }
  bool apb_idle() const { return apb_queue_.empty() && apb_phase_ == ApbPhase::kIdle; }

  // RUN
  void run_to(uint64_t cycle);
  void drain() {
    while (!apb_idle()) tick();
  }
  void settle();  // stream played, decisions out, APB queue empty
  int finish();

  // MODEL VIEW
  const topo::Block& model() const { return *model_; }
  const std::vector<ApbDone>& apb_log() const { return apb_log_; }

  // CORNERS
  void reach(const std::string& corner, uint64_t count = 1);
  void aim(const std::string& group) { aimed_.insert(group); }
  void define(const std::string& group, const std::vector<std::string>& corners);
  void fail(const std::string& text) { fail_interface(text); }

  bool settings_given = false;  // the scenario keeps the settings of --settings

 private:
  enum class ApbPhase { kIdle, kSetup, kAccess };

  void tick();
  void drive_apb(topo::Inputs& in);
  void sample_apb(bool rst_n, const topo::Outputs& expected, const topo::Inputs& in);
  void monitor(bool rst_n, const topo::Outputs& expected);
  void check_rules(const CycleRules& rules, const topo::CycleEvents& events);
  void judge_decision(const topo::Outputs& seen, const topo::Outputs& expected);
  void note_frame(const OpenedFrame& frame);
  void note_refused(const RefusedFrame& frame);
  void tally_pairs(const std::vector<topo::Object>& slots);
  void tally_legs(const std::vector<topo::Object>& slots, const std::vector<topo::Algo>& set);
  void tally_windows(const std::vector<topo::Object>& slots, const std::vector<topo::Algo>& set);
  void tally_log();
  void define_corners();
  void report_corners();
  void fail_interface(const std::string& text);
  void fail_register(const std::string& text, bool known = false);
  bool failure_counted() const {
    return failed_ || interface_failures_ || register_failures_ || rule_failures_ || require_failures_;
  }
  std::string frame_name(uint64_t first) const;

  const Options& options_;
  topo::Params params_;
  VerilatedContext* context_;
  std::unique_ptr<Vzvj_topo> dut_;
  std::unique_ptr<topo::Block> model_;
  FrameRules rules_;
  KnownIssues known_;
  std::mt19937_64 noise_;

  uint64_t cycle_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> resets_;  // first cycle, cycle after the last
  bool was_reset_ = false;
  bool assertion_seen_ = false;
  std::map<uint64_t, Beat> stream_;

  // APB
  std::deque<ApbOp> apb_queue_;
  ApbPhase apb_phase_ = ApbPhase::kIdle;
  ApbDone apb_current_;
  int apb_run_ = 0;       // access cycles outside reset since the last reset cycle
  int apb_waited_ = 0;    // access cycles in all
  uint64_t apb_noise_ = 0;  // ignored address bits, PPROT and read PWDATA of the transfer
  std::vector<ApbDone> apb_log_;

  // DECISIONS
  struct Expected {
    uint64_t first = 0;
    FrameContent content;
    uint32_t kinds = 0;
  };
  std::deque<Expected> expected_;
  std::map<int, uint64_t> latency_;
  int passed_ = 0;
  int failed_ = 0;
  int interface_failures_ = 0;
  int register_failures_ = 0;
  int rule_failures_ = 0;
  int require_failures_ = 0;
  int reported_ = 0;
  bool first_mismatch_shown_ = false;
  bool first_register_shown_ = false;
  uint64_t silent_misses_ = 0;
  std::map<Group, uint64_t> known_misses_;

  // STATISTICS
  uint64_t opened_ = 0, malformed_ = 0, refused_ = 0, stray_ = 0, decisions_ = 0;
  std::vector<uint64_t> fired_;

  // CAUSES, by cycle, for the race tallies
  std::vector<uint64_t> opened_cycles_, refused_cycles_, stray_cycles_, malformed_cycles_, index_cycles_;
  std::vector<std::vector<uint64_t>> fired_cycles_;
  std::vector<uint64_t> first_beats_;    // every first beat, in reset as well
  std::vector<uint64_t> commit_cycles_;  // first beats of frames that took a commit
  std::optional<std::vector<topo::Object>> previous_slots_;  // of the last well-formed frame
  std::optional<uint64_t> previous_first_;
  bool previous_full_ = false;
  std::vector<topo::Algo> active_seen_;
  std::vector<topo::Algo> set_before_commit_;

  // CORNERS
  std::map<std::string, uint64_t> corners_;
  std::map<std::string, std::vector<std::string>> groups_;
  std::set<std::string> aimed_;
  std::set<std::string> unknown_corners_;
};

bool run_scenario(Bench& bench, const Options& options);
bool apply_settings(Bench& bench, const Options& options);

}  // namespace topo_tb
