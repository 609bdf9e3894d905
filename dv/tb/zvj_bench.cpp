#include "zvj_bench.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <numeric>
#include <set>
#include <iostream>
#include <sstream>
#include <type_traits>

namespace zvj_tb {

namespace {

// PORT ACCESS, for plain and wide Verilator signals

template <class T>
std::enable_if_t<std::is_integral<T>::value> put(T& signal, int lsb, int width, uint32_t value) {
  const T mask = static_cast<T>(((uint64_t{1} << width) - 1) << lsb);
  signal = static_cast<T>((signal & ~mask) | ((static_cast<T>(value) << lsb) & mask));
}

template <std::size_t N>
void put(VlWide<N>& signal, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1)
      signal[index / 32] |= mask;
    else
      signal[index / 32] &= ~mask;
  }
}

template <std::size_t N>
uint64_t word64(const VlWide<N>& signal, int word) {
  return signal[2 * word] | (uint64_t{signal[2 * word + 1]} << 32);
}

constexpr int kMaxReports = 5;
constexpr int kApbReadWait = 2;  // wait states of every read
constexpr int kApbWriteWait = 0;
constexpr int kDrainCycles = kLatencyLimit + 16;
constexpr uint64_t kMatchCycles = 2;
constexpr uint64_t kRecordStart = 24;  // cycles from match or previous record to the first word
constexpr size_t kRecentL1as = 16;
constexpr uint64_t kRaceMinimum = 20;  // reads per race class with races required
constexpr uint64_t kBoundaryMinimum = 4;  // table writes per kind and offset with table_boundaries required
constexpr double kEtStep = 0.125;  // GeV per MET and MHT step
constexpr double kAccuracyFloor = 0.25;
constexpr double kAccuracyShare = 0.002;

double unit_draw(Rng& rng) { return static_cast<double>(rng() >> 11) * 0x1.0p-53; }

// Crossing phase of generated L1As, four cycles after the last frame beat of
// a frame that starts a crossing, so ring boundaries never share its cycle.
constexpr uint64_t kL1aPhase = (kTrailerSlot + kSpecLatency + 4) % kCrossingCycles;

// Required outcomes that their own reports judge
const std::set<std::string> kReportedApart = {
    "isolation",     "isolation_split",  "isolation_share", "isolation_entries", "races",
    "bit_races",     "table_boundaries", "reset_offsets",   "link_corners",      "calib_corners",
    "frame_extremes", "seed_ties",       "isolation_edges", "ring_edges",        "busy_thresholds",
    "reset_words",   "held_ends",        "expiry_live",     "apb_resets",        "busy_reaction",
    "reset_matches", "every_event"};

}  // namespace

Bench::Bench(const Options& options, VerilatedContext* context)
    : options_(options),
      context_(context),
      dut_(new Vzvj_top(context)),
      traffic_(options.seed ^ 0x5A5A),
      upstream_rng_(options.seed * 31 + 11),
      sink_rng_(options.seed * 17 + 3),
      required_(options.required) {
  clock_.phase = options.seed % kFrameCrossings;
  if (options.daq_stall_burst) burst_start_ = uniform(sink_rng_, static_cast<uint32_t>(options.daq_stall_burst));
  if (!options.known_issues.empty() && !known_.load(options.known_issues)) {
    std::cerr << "zvj_sim: cannot read " << options.known_issues << "\n";
    std::exit(2);
  }
  dut_->i_clk = 0;
  dut_->i_rst_n = 0;
  dut_->eval();
}

Bench::~Bench() { dut_->final(); }

// SCHEDULE

void Bench::reset_at(uint64_t start, uint64_t cycles) { resets_.push_back({start, cycles}); }

void Bench::apb_write(uint64_t cycle, uint32_t address, uint32_t data, uint32_t strb) {
  ApbOp op;
  op.cycle = cycle;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strb = strb;
  apb_queue_.push_back(op);
}

void Bench::apb_read(uint64_t cycle, uint32_t address, bool check) {
  ApbOp op;
  op.cycle = cycle;
  op.address = address;
  op.check = check;
  apb_queue_.push_back(op);
}

void Bench::read_planned(uint64_t cycle, uint32_t address) {
  apb_read(cycle, address);
  apb_queue_.back().planned = true;
}

// Hexadecimal words separated by white space, '#' to the end of a line is a
// comment. Word i goes to the register at address + 4i.
bool Bench::load_table(uint64_t cycle, uint32_t address, int words, const std::string& path) {
  std::ifstream file(path);
  if (!file) return false;
  std::vector<uint32_t> values;
  std::string line;
  for (int number = 1; std::getline(file, line); ++number) {
    std::istringstream tokens(line.substr(0, line.find('#')));
    std::string text;
    while (tokens >> text) {
      const bool hex = text.size() <= 8 && text.find_first_not_of("0123456789abcdefABCDEF") == std::string::npos;
      if (!hex) {
        std::cerr << "zvj_sim: " << path << ":" << number << ": '" << text << "' is not a 32-bit hexadecimal word\n";
        return false;
      }
      values.push_back(static_cast<uint32_t>(std::stoul(text, nullptr, 16)));
    }
  }
  if (values.size() < static_cast<size_t>(words)) {
    std::cerr << "zvj_sim: " << path << " has " << values.size() << " words, the table has " << words << "\n";
    return false;
  }
  if (values.size() > static_cast<size_t>(words))
    std::cout << "zvj_sim: " << path << " has more than the " << words << " words of this grid, rest ignored\n";
  for (int index = 0; index < words; ++index) apb_write(cycle, address + 4 * index, values[index]);
  return true;
}

std::string Bench::reset_distance() const {
  const std::pair<uint64_t, uint64_t>* latest = nullptr;
  for (const auto& reset : resets_)
    if (reset.first + reset.second <= cycle_ && (!latest || reset.first > latest->first)) latest = &reset;
  if (!latest) return std::string();
  return ", " + std::to_string(cycle_ - latest->first - latest->second) + " cycles after a reset of " +
         std::to_string(latest->second) + " cycles";
}

bool Bench::in_reset(uint64_t cycle) const {
  for (const auto& reset : resets_)
    if (cycle >= reset.first && cycle < reset.first + reset.second) return true;
  return false;
}

uint64_t Bench::l1a_phase() const { return kL1aPhase; }

void Bench::set_crossing(uint64_t crossing) {
  if (traffic_.placed_end() > 0 || crossing < cycle_ / kCrossingCycles) {
    fail_interface("crossing count moved after the first frame");
    return;
  }
  clock_.first = crossing - cycle_ / kCrossingCycles;
}

// RUN

void Bench::run_to(uint64_t cycle) {
  while (cycle_ < cycle) tick();
}

void Bench::settle() {
  const uint64_t limit = traffic_.length() + 100000;
  while (cycle_ < limit) {
    const bool played = cycle_ >= traffic_.length() && !link_.open() && !in_reset(cycle_);
    const bool drained =
        expected_.empty() && beat_ < 0 && records_.empty() && pending_.empty() && l1a_.empty() && upstream_done();
    const bool quiet = apb_queue_.empty() && apb_state_ == ApbState::kIdle;
    if (played && drained && quiet) break;
    tick();
  }
  // Run a little longer to catch late frames as unexpected.
  run_to(cycle_ + kDrainCycles);
}

void Bench::audit() {
  const uint64_t now = cycle_;
  const std::vector<uint32_t> singles = {reg::kId,          reg::kCtrl,         reg::kStatus,      reg::kSticky,
                                         reg::kJetSeed,     reg::kEgSeed,       reg::kTauSeed,     reg::kPuThreshold,
                                         reg::kMetThreshold, reg::kHtThreshold, reg::kBusyThreshold, reg::kEventCount,
                                         reg::kLaneEnable,  reg::kLaneEnable + 4, reg::kLaneEnable + 8, reg::kVersion};
  for (uint32_t address : singles) apb_read(now, address);
  for (uint32_t address = reg::kL1aReceived; address <= reg::kL1aLast; address += 4) apb_read(now, address);
  apb_read(now, reg::kL1aLast + 4);
  for (int lane = 0; lane < kNPhi; ++lane) {
    apb_read(now, reg::kHdrErrCount + 4 * lane);
    apb_read(now, reg::kTrlErrCount + 4 * lane);
  }
  settle();
}

void Bench::tick() {
  const uint64_t cycle = cycle_;
  traffic_.extend(cycle + 1);
  const bool rst_n = !in_reset(cycle);
  regs_.set_cycle(cycle);

  // Inputs of this cycle
  dut_->i_rst_n = rst_n;
  for (int lane = 0; lane < kNPhi; ++lane) {
    put(dut_->i_lane_valid, lane, 1, traffic_.valid(cycle, lane));
    put(dut_->i_lane_data, 24 * lane, 24, traffic_.data(cycle, lane));
  }
  std::optional<uint32_t> l1a_bx;
  if (!l1a_.empty() && l1a_.front().first == cycle)
    l1a_bx = l1a_.front().second;
  else
    l1a_bx = upstream_l1a(cycle);
  if (l1a_bx) last_l1a_ = cycle;
  dut_->i_l1a_valid = l1a_bx.has_value();
  dut_->i_l1a_bx = l1a_bx.value_or(0);
  const bool ready = daq_ready();
  dut_->i_daq_tready = ready;
  drive_apb();
  dut_->i_clk = 0;
  dut_->eval();

  // A reset cuts the record word on the port at its first edge
  if (!rst_n && !was_reset_) {
    const int word = record_word_shown();
    if (word >= 0) ++reset_words_[word][ready];
    if (last_match_l1a_ && cycle - *last_match_l1a_ < reset_matches_.size()) ++reset_matches_[cycle - *last_match_l1a_];
  }

  // Outputs of this cycle, then the models up to the closing edge
  monitor(rst_n);
  monitor_daq(rst_n, ready);
  if (rst_n && l1a_bx) accept_l1a(*l1a_bx);
  if (rst_n) decide_l1a();
  while (!l1a_.empty() && l1a_.front().first <= cycle) l1a_.pop_front();
  const bool busy = follow_busy(rst_n);
  std::optional<ApbOp> completed;
  sample_apb(rst_n, completed);
  LinkEvent closed;
  const bool was_open = link_.open();
  const bool closing = link_.step(cycle, rst_n, traffic_, regs_, closed);
  note_reset(cycle, rst_n, !was_open && link_.open());
  if (closing) {
    Expected entry;
    entry.event = closed;
    if (closed.crossing) recorded_[*closed.crossing] = {closed.in.bx, closed.in.bx_split, epoch_, false};
    expected_.push_back(std::move(entry));
  }
  if (completed && completed->write) regs_.write(completed->address, completed->data, completed->strb);
  if (table_write_cycles_.erase(cycle) && !(completed && completed->write && table_kind(completed->address)))
    fail_interface("no table write completes in this cycle");
  if (write_cycles_.erase(cycle) && !(completed && completed->write))
    fail_interface("no aimed register write completes in this cycle");
  StatusCycle status;
  status.reset = !rst_n;
  status.open = rst_n && (link_.open() || closing);
  status.busy = busy;
  for (const std::string& error : regs_.note_cycle(cycle, status)) fail_register("read " + error);
  // Events wait one cycle longer than their last cluster needs, for the
  // writes aimed one cycle after it.
  const uint64_t last_lag = static_cast<uint64_t>(std::max(kCalibTableLag, kIsoTableLag));
  for (Expected& entry : expected_)
    if (!entry.resolved && (!rst_n || cycle >= entry.event.trailer_cycle + last_lag)) resolve(entry);
  if (!rst_n) {
    regs_.reset();
    ++epoch_;
    expected_.clear();
    beat_ = -1;
    ring_.clear();
    ring_written_ = 0;

    // An L1A whose match would complete in the reset is dropped with it
    for (const PendingL1a& l1a : pending_) own_[kOwnLost] += l1a.own;
    pending_.clear();
    records_.clear();
    record_matches_.clear();
    record_end_ = 0;
    late_record_ = false;
    record_shown_ = false;
    l1a_since_reset_ = 0;
    record_word_ = 0;
    daq_stalled_ = false;
    first_held_ = false;
    last_held_ = false;
  }

  // Missing frames
  while (!expected_.empty() && beat_ < 0 && cycle > expected_.front().event.trailer_cycle + kLatencyLimit) {
    ++failed_;
    if (reported_++ < kMaxReports)
      std::cout << "zvj_sim: event " << expected_.front().event.in.evnum << " (trailer at cycle "
                << expected_.front().event.trailer_cycle << ") has no frame\n";
    expected_.pop_front();
  }

  context_->timeInc(1);
  dut_->i_clk = 1;
  dut_->eval();
  context_->timeInc(1);
  if (context_->gotError() && !assertion_seen_) {
    assertion_seen_ = true;
    fail_interface("assertion failed in the design" + reset_distance());
  }
  was_reset_ = !rst_n;
  ++cycle_;
  if (options_.stop_at_failure && failure_counted()) {
    std::cout << "zvj_sim: stopped at the first failure, cycle " << cycle_ << "\n";
    std::exit(1);
  }
  if (cycle_ % 4096 == 0) {
    traffic_.release(cycle_ - 1);
    const uint64_t crossing = clock_.crossing(cycle_);
    const uint64_t keep = static_cast<uint64_t>(options_.l1a_latency) + kOrbitCrossings;
    while (!recorded_.empty() && recorded_.begin()->first + keep < crossing) recorded_.erase(recorded_.begin());
  }
}

// APB MASTER

void Bench::drive_apb() {
  if (apb_state_ == ApbState::kSetup) {
    apb_state_ = ApbState::kAccess;
    apb_wait_ = 0;
  } else if (apb_state_ == ApbState::kIdle && !apb_queue_.empty() && apb_queue_.front().cycle <= cycle_) {
    apb_op_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_state_ = ApbState::kSetup;
    apb_noise_ = apb_rng_();
    apb_setup_reset_ = in_reset(cycle_);
    apb_held_ = false;
  }
  const bool busy = apb_state_ != ApbState::kIdle;
  dut_->i_psel = busy;
  dut_->i_penable = apb_state_ == ApbState::kAccess;
  dut_->i_pwrite = busy && apb_op_.write;
  dut_->i_paddr = busy ? apb_op_.address : 0;
  dut_->i_pwdata = busy && apb_op_.write ? apb_op_.data : 0;
  dut_->i_pstrb = busy && apb_op_.write ? apb_op_.strb : 0;
  dut_->i_pprot = 0;

  // Bits the register block must ignore, held for the whole transfer
  if (options_.apb_noise) {
    dut_->i_pprot = apb_noise_ & 7;
    if (busy) dut_->i_paddr = apb_op_.address | ((apb_noise_ >> 3) & 3);
    if (busy && !apb_op_.write) dut_->i_pwdata = static_cast<uint32_t>(apb_noise_ >> 32);
  }
}

void Bench::sample_apb(bool rst_n, std::optional<ApbOp>& completed) {
  // PSLVERR is high only in the cycle that completes a transfer
  const bool completing = rst_n && apb_state_ == ApbState::kAccess && dut_->o_pready;
  if (rst_n && dut_->o_pslverr && !completing) {
    static const char* const kStates[] = {"idle", "setup", "access"};
    fail_interface(std::string("o_pslverr high outside a completing cycle, APB ") + kStates[static_cast<int>(apb_state_)] +
                   (apb_state_ == ApbState::kIdle ? std::string()
                                                  : std::string(apb_op_.write ? " write " : " read ") +
                                                        register_name(apb_op_.address)) +
                   reset_distance());
  }
  if (apb_state_ != ApbState::kAccess) {
    if (rst_n && dut_->o_pready) fail_interface("o_pready outside an access phase");
    return;
  }
  const std::string where = std::string(apb_op_.write ? "write " : "read ") + register_name(apb_op_.address);

  // A transfer held across a reset counts its wait states from the first
  // cycle after it.
  if (!rst_n) {
    apb_wait_ = 0;
    apb_expect_.reset();
    apb_held_ = true;
    return;
  }

  // A read returns the registers of its first access cycle, and the model
  // shows that cycle one cycle later. Counters are judged with the cycle
  // itself.
  if (apb_wait_ == 0) apb_sample_ = cycle_;
  if (!apb_op_.write && apb_wait_ == 1) apb_expect_ = regs_.expect(false, apb_op_.address);

  const int wait = apb_op_.write ? kApbWriteWait : kApbReadWait;
  if (!dut_->o_pready) {
    if (++apb_wait_ > wait) {
      fail_interface(where + ": no PREADY within " + std::to_string(wait) + " wait states");
      apb_state_ = ApbState::kIdle;
      apb_expect_.reset();
    }
    return;
  }
  if (apb_wait_ != wait)
    fail_interface(where + " completes after " + std::to_string(apb_wait_) + " wait states, not " +
                   std::to_string(wait));

  const ApbExpect expect = apb_expect_ ? *apb_expect_ : regs_.expect(apb_op_.write, apb_op_.address);
  const bool slverr = dut_->o_pslverr;
  const uint32_t rdata = dut_->o_prdata;
  char text[96];
  if (expect.slverr && *expect.slverr != slverr) {
    std::snprintf(text, sizeof text, ": PSLVERR expected %d, seen %d", *expect.slverr, slverr);
    fail_register(where + text);
  } else if (!apb_op_.write && apb_op_.check && !slverr && regs_.flag_register(apb_op_.address)) {
    regs_.judge_flags(apb_op_.address, apb_sample_, rdata);
  } else if (!apb_op_.write && apb_op_.check && !slverr && regs_.counter(apb_op_.address)) {
    const std::string error = regs_.judge_count(apb_op_.address, apb_sample_, rdata);
    if (!error.empty()) fail_register(where + error);
  } else if (!apb_op_.write && apb_op_.check && expect.rdata && *expect.rdata != rdata) {
    std::snprintf(text, sizeof text, ": expected 0x%08x, seen 0x%08x", *expect.rdata, rdata);
    fail_register(where + text);
  }
  if (!apb_op_.write && apb_op_.planned && !slverr) {
    const CountFamily family =
        apb_op_.address >= reg::kTrlErrCount ? CountFamily::kTrailerErrors : CountFamily::kHeaderErrors;
    const uint32_t planned = counter_word(family, planned_counts_[apb_op_.address].seen(apb_sample_));
    ++planned_reads_;
    if (rdata != planned) {
      ++planned_misses_;
      std::snprintf(text, sizeof text, ": fault plan gives %u, seen %u (sample cycle %llu)", planned, rdata,
                    static_cast<unsigned long long>(apb_sample_));
      fail_register(where + text);
    }
  }
  if (apb_held_ || apb_setup_reset_) ++apb_resets_[apb_op_.write][apb_held_ ? apb_setup_reset_ : 2];
  completed = apb_op_;
  apb_state_ = ApbState::kIdle;
  apb_expect_.reset();
}

// OUTPUT MONITOR

void Bench::fail_register(const std::string& text) {
  if (register_failures_++ < 4 * kMaxReports) std::cout << "zvj_sim: cycle " << cycle_ << ": APB " << text << "\n";
}

void Bench::fail_interface(const std::string& text) {
  if (interface_failures_++ < kMaxReports)
    std::cout << "zvj_sim: cycle " << cycle_ << ": " << text << "\n";
}

void Bench::monitor(bool rst_n) {
  if (!rst_n) {
    if (dut_->o_pready) fail_interface("o_pready during reset");
    if (dut_->o_pslverr) fail_interface("o_pslverr during reset");
    // Registered outputs may still show the cycle before the reset edge.
    if (was_reset_) {
      if (dut_->o_gt_valid) fail_interface("o_gt_valid during reset");
      if (dut_->o_daq_tvalid) fail_interface("o_daq_tvalid during reset");
      if (dut_->o_busy) fail_interface("o_busy during reset");
    }
    return;
  }

  const bool valid = dut_->o_gt_valid;
  const bool first = dut_->o_gt_first;
  const bool last = dut_->o_gt_last;
  if (!valid) {
    if (first || last) fail_interface("o_gt_first or o_gt_last without o_gt_valid");
    if (beat_ >= 0) fail_interface("o_gt_valid drops inside a frame");
    beat_ = -1;
    return;
  }
  if (first) {
    if (beat_ >= 0) fail_interface("o_gt_first inside a frame");
    beat_ = 0;
    frame_first_beat_ = cycle_;
  } else if (beat_ < 0) {
    fail_interface("o_gt_valid without o_gt_first");
    return;
  }
  for (int word = 0; word < 4; ++word) frame_[4 * beat_ + word] = word64(dut_->o_gt_data, word);
  if (beat_ == kFrameBeats - 1) {
    if (!last) fail_interface("o_gt_last missing on beat 4");
    frame_done();
    beat_ = -1;
    return;
  }
  if (last) {
    fail_interface("o_gt_last before beat 4");
    beat_ = -1;
    return;
  }
  ++beat_;
}

void Bench::frame_done() {
  if (expected_.empty()) {
    ++failed_;
    fail_interface("frame with no event (event number " +
                   std::to_string(static_cast<unsigned>((frame_[0] >> 16) & 0xFFFFFF)) + ")");
    return;
  }
  Expected entry = std::move(expected_.front());
  expected_.pop_front();
  if (!entry.resolved) resolve(entry);
  for (RingFrame& older : ring_)
    if (older.bx == entry.event.in.bx) older.hidden_from = std::min(older.hidden_from, cycle_ + 1);
  ++frames_left_;
  ring_.push_back({ring_written_++, entry.event.in.evnum, entry.event.in.bx, entry.event.in.bx_split,
                   frame_first_beat_, cycle_, UINT64_MAX, false, entry.out.frame, entry.event.crossing});
  if (entry.event.crossing) {
    const auto recorded = recorded_.find(*entry.event.crossing);
    if (recorded != recorded_.end()) recorded->second.written = true;
  }
  if (ring_.size() > kRingSlots + 2) ring_.pop_front();
  check_accuracy(entry);
  if (reopen_cycles_.erase(entry.event.open_cycle) && options_.compare) ++reopened_compared_;
  const int latency = static_cast<int>(cycle_ - entry.event.trailer_cycle);
  ++latency_[latency];
  if (first_latency_ < 0) first_latency_ = latency;
  const int reference = first_latency_;
  bool good = latency == kSpecLatency && latency == reference;
  std::string first;

  if (options_.compare) {
    const std::set<Group> groups = compare_frames(entry.out.frame, frame_, known_, first);
    for (Group group : groups) {
      if (known_.fields.count(group))
        ++known_misses_[group];
      else
        good = false;
    }
  }
  if (good) {
    ++passed_;
    return;
  }
  ++failed_;
  if (reported_++ >= kMaxReports) return;
  std::cout << "zvj_sim: event " << entry.event.in.evnum << " (bx 0x" << std::hex << entry.event.in.bx << std::dec
            << ", trailer at cycle " << entry.event.trailer_cycle << ")";
  if (latency != kSpecLatency || latency != reference) std::cout << " latency " << latency;
  if (!first.empty()) std::cout << ", " << first;
  std::cout << "\n";
}

// TABLES SEEN BY AN EVENT

// Each column takes GAIN and TOWER_MASK as they are kCalibTableLag cycles
// after its slot, and the isolation tables as they are kIsoTableLag cycles
// after it. Without a table write in between, one set serves every column.
void Bench::resolve(Expected& entry) {
  zvj::EventIn& in = entry.event.in;
  const uint64_t first = entry.event.open_cycle + 1;
  const uint64_t last = first + kNEta - 1;
  const auto aimed = table_aims_.lower_bound(first);
  const bool per_column = (aimed != table_aims_.end() && aimed->first <= last) ||
                          regs_.tables_written(first + kCalibTableLag + 1, last + kIsoTableLag);

  in.tab = regs_.tables_at(first + kCalibTableLag);
  in.column_tab.clear();
  for (int eta = 0; per_column && eta < kNEta; ++eta) {
    zvj::Tables column = regs_.tables_at(first + eta + kCalibTableLag);
    const zvj::Tables cluster = regs_.tables_at(first + eta + kIsoTableLag);
    column.eg_iso_lut = cluster.eg_iso_lut;
    column.tau_iso_lut = cluster.tau_iso_lut;
    in.column_tab.push_back(std::move(column));
  }
  entry.out = zvj::run_event(in);
  entry.resolved = true;
  tally(entry);
  judge_aims(entry);
}

// An aimed write counts when the frame of its event changes with the
// boundary user's view of it, the value before the write against the value
// after it.
void Bench::judge_aims(const Expected& entry) {
  const uint64_t first = entry.event.open_cycle + 1;
  const uint64_t last = first + kNEta - 1;
  while (!table_aims_.empty() && table_aims_.begin()->first <= last) {
    const TableAim aim = table_aims_.begin()->second;
    table_aims_.erase(table_aims_.begin());
    const TableKind kind = *table_kind(aim.address);
    const uint64_t cycle = aim.user_slot + static_cast<uint64_t>(table_lag(kind) + aim.offset);
    const RegModel::TableWrite* write = regs_.table_write(aim.address, cycle);
    if (aim.user_slot < first || !write) {
      if (aims_missed_++ < kMaxReports)
        std::cout << "zvj_sim: write of " << register_name(aim.address) << " aimed at cycle " << cycle
                  << (write ? " has no column in slot cycle " + std::to_string(aim.user_slot)
                            : " did not complete then")
                  << "\n";
      continue;
    }
    BoundaryCount& count = boundaries_[static_cast<int>(kind)][aim.offset + 1];
    ++count.aimed;
    zvj::EventIn other = entry.event.in;
    put_table_word(other.column_tab[aim.user_slot - first], aim.address, aim.offset <= 0 ? write->before : write->after);
    if (zvj::run_event(other).frame != entry.out.frame) ++count.sharp;
  }
}

// RESETS IN FLIGHT

bool Bench::header_at_inputs(uint64_t cycle) const {
  int headers = 0;
  for (int lane = 0; lane < kNPhi; ++lane)
    headers += traffic_.valid(cycle, lane) && (traffic_.data(cycle, lane) >> 16) == kHeaderMarker;
  return 2 * headers > kNPhi;
}

void Bench::note_reset(uint64_t cycle, bool rst_n, bool opened) {
  const uint64_t span = kTrailerSlot + kSpecLatency;
  if (header_at_inputs(cycle)) latest_header_ = cycle;
  if (!rst_n) {
    const bool in_flight = latest_header_ && cycle - *latest_header_ <= span &&
                           (cycle == *latest_header_ || latest_open_ == latest_header_);
    if (!was_reset_ && in_flight) {
      ++reset_offsets_[static_cast<int>(cycle - *latest_header_)];
      ++offset_resets_;
      reopen_due_ = true;
    }
    latest_open_.reset();
    return;
  }
  if (reopen_due_ && opened) {
    ++reopened_;
    reopen_cycles_.insert(cycle);
  }
  reopen_due_ = false;
  if (opened) latest_open_ = cycle;
}

void Bench::report_reset_offsets() {
  const bool required = requires_outcome("reset_offsets");
  if (!required && !offset_resets_) return;

  const int span = kTrailerSlot + kSpecLatency;
  int hit = 0;
  int first_missed = -1;
  uint64_t fewest = UINT64_MAX;
  for (int offset = 0; offset <= span; ++offset) {
    const auto found = reset_offsets_.find(offset);
    const uint64_t count = found == reset_offsets_.end() ? 0 : found->second;
    hit += count > 0;
    fewest = std::min(fewest, count);
    if (!count && first_missed < 0) first_missed = offset;
  }
  std::printf("zvj_sim: resets in flight: %llu resets 0 to %d cycles after a header slot, %d of %d offsets hit, "
              "fewest %llu per offset\n",
              static_cast<unsigned long long>(offset_resets_), span, hit, span + 1,
              static_cast<unsigned long long>(fewest));
  std::printf("zvj_sim: resets in flight: %llu followed by a frame opening in the first cycle after them, %llu of "
              "those frames compared\n",
              static_cast<unsigned long long>(reopened_), static_cast<unsigned long long>(reopened_compared_));
  if (!required) return;
  if (first_missed >= 0)
    fail_interface("no reset " + std::to_string(first_missed) + " cycles after a header slot");
  if (reopened_ < offset_resets_)
    fail_interface(std::to_string(offset_resets_ - reopened_) + " resets in flight not followed by a frame opening");
  if (reopened_compared_ < offset_resets_)
    fail_interface(std::to_string(offset_resets_ - reopened_compared_) +
                   " frames opened after a reset in flight were not compared");
}

bool Bench::last_beat_now() const {
  const bool played = cycle_ >= traffic_.placed_end() && !link_.open();
  return played && expected_.size() == 1 && beat_ == kFrameBeats - 1 && dut_->o_gt_valid && dut_->o_gt_last;
}

// UPSTREAM TRIGGER

// One L1A per crossing at most, on the crossing's phase cycle. After o_busy
// rises the upstream may still send L1As in the next busy_reaction crossings,
// then sends none until it sees o_busy low.
std::optional<uint32_t> Bench::upstream_l1a(uint64_t cycle) {
  const bool generating = options_.l1a_rate > 0 || options_.l1a_own_rate > 0 || options_.l1a_repeat > 0;
  if (!generating || cycle % kCrossingCycles != kL1aPhase) return std::nullopt;
  if (upstream_busy_) ++crossings_since_busy_;

  const uint64_t crossing = clock_.crossing(cycle);
  const uint64_t latency = static_cast<uint64_t>(options_.l1a_latency);
  if (crossing < latency || upstream_done()) return std::nullopt;
  uint64_t target = crossing - latency;
  const double own_rate = options_.l1a_own_rate < 0 ? options_.l1a_rate : options_.l1a_own_rate;
  if (!asked_.empty() && unit_draw(upstream_rng_) < options_.l1a_repeat) {
    target = asked_[uniform(upstream_rng_, static_cast<uint32_t>(asked_.size()))];
  } else {
    const double rate = recorded_.count(target) ? own_rate : options_.l1a_rate;
    if (unit_draw(upstream_rng_) >= rate) return std::nullopt;
  }

  // Scheduled L1As keep their cycles
  if (cycle < last_l1a_ + kCrossingCycles || (!l1a_.empty() && l1a_.front().first < cycle + kCrossingCycles))
    return std::nullopt;
  if (upstream_busy_ && crossings_since_busy_ > options_.busy_reaction) {
    ++withheld_l1as_;
    return std::nullopt;
  }

  asked_.push_back(target);
  if (asked_.size() > kRecentL1as) asked_.pop_front();
  return bx_id(target);
}

bool Bench::upstream_done() const {
  const bool generating = options_.l1a_rate > 0 || options_.l1a_own_rate > 0 || options_.l1a_repeat > 0;
  if (!generating) return true;
  const uint64_t last = clock_.crossing(traffic_.placed_end()) + 1;
  return clock_.crossing(cycle_) > last + static_cast<uint64_t>(options_.l1a_latency);
}

bool Bench::daq_ready() {
  if (cycle_ < daq_hold_until_) return false;
  if (options_.daq_stall_burst) {
    if (cycle_ == burst_start_) {
      burst_end_ = cycle_ + options_.daq_stall_burst;
      const uint32_t burst = static_cast<uint32_t>(options_.daq_stall_burst);
      burst_start_ = burst_end_ + uniform(sink_rng_, burst, 3 * burst);
    }
    if (cycle_ < burst_end_) return false;
  }
  if (options_.daq_pattern == "toggle") return cycle_ % 2 != 0;
  if (options_.daq_pattern == "ends") {
    // TREADY low for a few cycles or a long stretch when the first or last
    // word of a record comes up, high otherwise
    const int word = record_word_shown();
    const uint64_t key = records_done_ * kRecordWords + static_cast<uint64_t>(word);
    if ((word == 0 || word == kRecordWords - 1) && key != sink_hold_key_) {
      sink_hold_key_ = key;
      const uint32_t hold = uniform(sink_rng_, 2) ? uniform(sink_rng_, 1, 3) : uniform(sink_rng_, 4, 200);
      sink_hold_until_ = cycle_ + hold;
    }
    return cycle_ >= sink_hold_until_;
  }
  if (options_.daq_stall >= 0) return unit_draw(sink_rng_) >= options_.daq_stall;
  return uniform(daq_rng_, 100) < static_cast<uint32_t>(ready_percent_);
}

// READOUT MODEL

Bench::Standing Bench::standing(const RingFrame& entry, uint64_t now) const {
  const bool frame_leaving = beat_ >= 0 && frame_first_beat_ < now;
  if (entry.sequence + kRingSlots < ring_written_ || (entry.sequence + kRingSlots == ring_written_ && frame_leaving))
    return Standing::kRewritten;
  if (now <= entry.last_beat) return Standing::kEarly;
  if (now > entry.last_beat + kRingAge) return Standing::kExpired;
  if (now >= entry.hidden_from) return Standing::kHidden;
  return Standing::kLive;
}

// The crossing an L1A asks for is the latest one with its BX ID, because
// the trigger latency is shorter than an orbit.
std::optional<uint64_t> Bench::target_crossing(uint32_t bx) const {
  const uint64_t now = clock_.crossing(cycle_);
  const uint64_t back = (now + kOrbitCrossings - bx) % kOrbitCrossings;
  if (bx >= kOrbitCrossings || back > now) return std::nullopt;
  return now - back;
}

// The frame that an L1A for this crossing must find, judged from the
// crossings the node recorded, or none with the reason in own.
const Bench::RingFrame* Bench::expect_by_crossing(uint64_t crossing, uint64_t writing,
                                                  std::optional<Own>& own) const {
  own.reset();
  const auto recorded = recorded_.find(crossing);
  if (recorded == recorded_.end()) return nullptr;
  const Recorded& event = recorded->second;
  if (event.epoch != epoch_) {
    own = kOwnLost;
    return nullptr;
  }
  if (event.bx_split) {
    own = kOwnSplit;
    return nullptr;
  }
  if (event.bx != bx_id(crossing)) {
    own = kOwnRelabeled;
    return nullptr;
  }

  const RingFrame* frame = nullptr;
  for (const RingFrame& entry : ring_)
    if (entry.crossing == crossing) frame = &entry;
  if (!frame) {
    own = event.written ? kOwnRewritten : kOwnEarly;
    return nullptr;
  }
  switch (standing(*frame, cycle_)) {
    case Standing::kEarly:
      own = kOwnEarly;
      return nullptr;
    case Standing::kExpired:
      own = kOwnExpired;
      return nullptr;
    case Standing::kRewritten:
      own = kOwnRewritten;
      return nullptr;
    case Standing::kHidden:
      own = kOwnHidden;
      return nullptr;
    case Standing::kLive:
      break;
  }
  if (frame->sequence + kRingSlots - kRingRefused < writing)
    own = kOwnRefused;
  else if (frame->accepted)
    own = kOwnDuplicate;
  return frame;
}

// The slot matched by BX ID must be the frame of the crossing asked for.
void Bench::check_target(uint32_t bx, std::optional<uint64_t> target, const RingFrame* expected,
                         const RingFrame* match) {
  if (expected == match || target_failures_++ >= kMaxReports) return;
  const auto name = [](const RingFrame* frame) {
    if (!frame) return std::string("no slot");
    std::string text = "event " + std::to_string(frame->evnum);
    if (frame->crossing) text += " of crossing " + std::to_string(*frame->crossing);
    return text;
  };
  char text[32];
  std::snprintf(text, sizeof text, "L1A for BX 0x%03x", bx);
  std::cout << "zvj_sim: cycle " << cycle_ << ": " << text;
  if (target) std::cout << " (crossing " << *target << ")";
  std::cout << " matches " << name(match) << ", expected " << name(expected) << "\n";
}

// Orbits with matched L1As for crossings less than a ring age before and
// after their start
void Bench::note_wrap(const RingFrame& frame) {
  if (!frame.crossing) return;
  const uint64_t reach = kRingAge / kCrossingCycles;
  const uint64_t orbit = *frame.crossing / kOrbitCrossings;
  const uint64_t position = *frame.crossing % kOrbitCrossings;
  if (position < reach) wrap_after_.insert(orbit);
  if (position >= kOrbitCrossings - reach) wrap_before_.insert(orbit + 1);
}

// A frame sent with the BX ID of another crossing, a test of slots with
// the same BX ID. Back-to-back frames at 16 x 24 run ahead of the crossing
// count, and a frame placed for a crossing that has not yet come shares its
// BX ID with the crossing an orbit earlier, so it counts as relabeled too.
bool Bench::relabeled(uint32_t bx) const {
  const uint64_t now = clock_.crossing(cycle_);
  for (const RingFrame& entry : ring_)
    if (entry.bx == bx && (!entry.crossing || bx_id(*entry.crossing) != entry.bx || *entry.crossing > now))
      return true;
  return false;
}

// Older slots hidden by a newer frame with the same BX ID, counted to show
// that a run met the rule, also in the cycle before and the first cycle of
// the hiding
void Bench::note_hidden(uint32_t bx, uint64_t now) {
  bool hidden = false, first = false, last = false;
  for (const RingFrame& entry : ring_) {
    if (entry.bx != bx) continue;
    const Standing standing_now = standing(entry, now);
    hidden |= standing_now == Standing::kHidden;
    first |= standing_now == Standing::kHidden && now == entry.hidden_from;
    last |= standing_now == Standing::kLive && now + 1 == entry.hidden_from;
  }
  hidden_l1as_ += hidden;
  hidden_first_ += first;
  hidden_last_ += last;
}

// The ring is judged in the L1A cycle and the derandomizer two cycles later,
// when the match completes. Every L1A is judged twice, by BX ID as the
// design does and by the crossing it asks for, and both must find the same
// frame. When a frame in the ring carries the BX ID from another crossing,
// the crossing asked for is unknown, and the L1A is judged by BX ID alone.
void Bench::accept_l1a(uint32_t bx) {
  const uint64_t now = cycle_;
  regs_.count_readout(RegModel::kReceived);
  ++l1a_since_reset_;

  // Next slot to be written, or the one being written
  uint64_t writing = ring_written_;
  if (!ring_.empty() && ring_.back().last_beat >= now) --writing;

  const RingFrame* match = nullptr;
  for (auto entry = ring_.rbegin(); entry != ring_.rend(); ++entry) {
    if (entry->bx == bx && !entry->bx_split && standing(*entry, now) == Standing::kLive) {
      match = &*entry;
      break;
    }
  }

  note_hidden(bx, now);
  note_ring_edge(bx, now);

  // By crossing
  const bool judged = !relabeled(bx);
  std::optional<uint64_t> target;
  std::optional<Own> own;
  const RingFrame* expected = nullptr;
  if (judged) {
    target = target_crossing(bx);
    expected = target ? expect_by_crossing(*target, writing, own) : nullptr;
    if (target && recorded_.count(*target)) ++own_l1as_;
    if (own) ++own_[*own];
    check_target(bx, target, expected, match);
  } else {
    ++unjudged_l1as_;
  }

  if (!match) {
    ++outcomes_[kUnmatched];
    regs_.count_readout(RegModel::kUnmatched);
  } else if (match->sequence + kRingSlots - kRingRefused < writing) {
    ++outcomes_[kTooOld];
    regs_.count_readout(RegModel::kTooOld);
  } else if (match->accepted) {
    ++outcomes_[kDuplicate];
    regs_.count_readout(RegModel::kDuplicate);
  } else {
    pending_.push_back({now, match->sequence, l1a_since_reset_, judged && expected == match && !own, judged});
    last_match_l1a_ = now;
  }
}

void Bench::decide_l1a() {
  while (!pending_.empty() && pending_.front().cycle + kMatchCycles <= cycle_) {
    const PendingL1a l1a = pending_.front();
    pending_.pop_front();
    RingFrame* frame = nullptr;
    for (RingFrame& entry : ring_)
      if (entry.sequence == l1a.sequence) frame = &entry;
    if (!frame) {
      fail_interface("bench lost the ring frame of a matched L1A");
      continue;
    }
    if (records_.size() >= kDerandomizerEntries) {
      ++outcomes_[kOverflow];
      regs_.count_readout(RegModel::kOverflow, l1a.cycle);
      regs_.flag(FlagCause::kOverflow, l1a.cycle);
      if (l1a.own) ++own_[kOwnOverflow];
      frame->overflowed = true;
      const bool generated = options_.l1a_rate > 0 || options_.l1a_own_rate > 0 || options_.l1a_repeat > 0;
      if (generated && static_cast<uint32_t>(options_.busy_reaction) <= regs_.busy_threshold() &&
          obedient_overflows_++ == 0)
        fail_interface("derandomizer overflow although the upstream obeys o_busy");
      if (overflow_forbidden_ && obedient_overflows_++ == 0)
        fail_interface("derandomizer overflow for the L1A of cycle " + std::to_string(l1a.cycle) +
                       " although the upstream stopped within the reaction that BUSY_THRESHOLD " +
                       std::to_string(regs_.busy_threshold()) + " allows");
      continue;
    }
    if (record_freed_ == cycle_ && records_.size() == kDerandomizerEntries - 1) ++freed_takes_;
    frame->accepted = true;
    rematches_ += frame->overflowed;
    ++outcomes_[kMatched];
    if (!l1a.judged) ++unjudged_matches_;
    regs_.count_readout(RegModel::kMatched, l1a.cycle);
    if (l1a.own) ++own_[kOwnMatched];
    note_wrap(*frame);

    Record record{};
    record[0] = frame->evnum | (uint64_t{frame->bx} << 24) | (uint64_t{l1a.count & 0xFFF} << 36) |
                (((frame->frame[0] >> 40) & 0xFF) << 48) | (uint64_t{0x5A} << 56);
    for (int word = 0; word < 20; ++word) record[word + 1] = frame->frame[word];
    records_.push_back(record);
    record_matches_.push_back(cycle_);
    peak_records_ = std::max(peak_records_, records_.size());
  }
}

// o_busy follows the free count of the cycle before. Returns o_busy of
// this cycle.
bool Bench::follow_busy(bool rst_n) {
  if (rst_n) {
    upstream_busy_ = dut_->o_busy ? true : false;
    if (!upstream_busy_) crossings_since_busy_ = 0;
  }
  const bool busy_now = rst_n && busy_expected_;
  if (rst_n && busy_judged_ && (dut_->o_busy != 0) == busy_expected_) {
    if (busy_expected_ && busy_free_ == std::min(busy_limit_, kDerandomizerEntries)) ++busy_edges_[busy_limit_][0];
    if (!busy_expected_ && busy_free_ == busy_limit_ + 1) ++busy_edges_[busy_limit_][1];
  }
  if (busy_now) {
    ++busy_cycles_;
    regs_.count_readout(RegModel::kBusyCycles);
  }
  if (rst_n) ++live_cycles_;

  const bool port = rst_n && dut_->o_busy;
  busy_rises_ += port && !busy_port_;
  busy_port_cycles_ += port;
  busy_port_ = port;

  const uint32_t free = kDerandomizerEntries - static_cast<uint32_t>(records_.size());
  busy_expected_ = rst_n && free <= regs_.busy_threshold();
  busy_judged_ = rst_n;
  busy_limit_ = regs_.busy_threshold();
  busy_free_ = free;
  return busy_now;
}

void Bench::monitor_daq(bool rst_n, bool ready) {
  if (!rst_n) return;
  const bool valid = dut_->o_daq_tvalid;
  const uint64_t data = dut_->o_daq_tdata;
  const bool last = dut_->o_daq_tlast;
  if ((dut_->o_busy != 0) != busy_expected_)
    fail_interface(std::string("o_busy ") + (busy_expected_ ? "low" : "high") + " with " +
                   std::to_string(records_.size()) + " records waiting");

  if (daq_stalled_ && (!valid || data != daq_held_data_ || last != daq_held_last_))
    fail_interface("DAQ word changes while TREADY is low");
  if (!valid && record_word_ > 0 && !daq_stalled_) fail_interface("o_daq_tvalid drops inside a record");
  daq_stalled_ = valid && !ready;
  if (daq_stalled_ && record_word_ == 0) first_held_ = true;
  if (daq_stalled_ && record_word_ == kRecordWords - 1) last_held_ = true;
  daq_held_data_ = data;
  daq_held_last_ = last;

  // First word of a record, whatever TREADY does
  const uint64_t record_due = records_.empty() ? 0 : std::max(record_matches_.front(), record_end_);
  if (!records_.empty() && record_word_ == 0 && valid && !record_shown_) {
    record_shown_ = true;
    record_start_worst_ = std::max(record_start_worst_, cycle_ - record_due);
  }
  if (!records_.empty() && record_word_ == 0 && !valid && !late_record_ && cycle_ > record_due + kRecordStart) {
    late_record_ = true;
    fail_interface("first DAQ word of event " + std::to_string(records_.front()[0] & 0xFFFFFF) + " not within " +
                   std::to_string(kRecordStart) + " cycles of its match (cycle " +
                   std::to_string(record_matches_.front()) + ") and the end of the record before (cycle " +
                   std::to_string(record_end_) + ")");
  }
  // TVALID with nothing to send, also while TREADY is low
  if (valid && records_.empty()) {
    fail_interface(std::string("DAQ word with no accepted L1A") + (ready ? "" : ", TREADY low"));
    return;
  }
  if (!valid || !ready) return;

  const Record& record = records_.front();
  if (data != record[record_word_] || last != (record_word_ == kRecordWords - 1)) {
    char text[160];
    std::snprintf(text, sizeof text, "DAQ record of event %llu word %d: expected 0x%016llx%s, seen 0x%016llx%s",
                  static_cast<unsigned long long>(record[0] & 0xFFFFFF), record_word_,
                  static_cast<unsigned long long>(record[record_word_]), record_word_ == kRecordWords - 1 ? " last" : "",
                  static_cast<unsigned long long>(data), last ? " last" : "");
    fail_interface(text);
  }
  if (++record_word_ == kRecordWords) {
    if (records_.size() == kDerandomizerEntries) record_freed_ = cycle_;
    ++records_done_;
    first_holds_ += first_held_;
    last_holds_ += last_held_;
    first_held_ = false;
    last_held_ = false;
    records_.pop_front();
    record_matches_.pop_front();
    record_end_ = cycle_;
    late_record_ = false;
    record_shown_ = false;
    record_word_ = 0;
    regs_.count_readout(RegModel::kRecordsSent);
  }
}

int Bench::record_word_shown() const {
  return dut_->o_daq_tvalid && !records_.empty() && record_word_ < kRecordWords ? record_word_ : -1;
}

// The frame asked for is the newest one written with the BX ID. A boundary
// counts at the ring wrap when its frame goes to slot 0 or the refused
// window after it holds slot 0, taking slot numbers as frames written since
// reset modulo the ring size.
void Bench::note_ring_edge(uint32_t bx, uint64_t now) {
  const RingFrame* target = nullptr;
  for (auto entry = ring_.rbegin(); entry != ring_.rend() && !target; ++entry)
    if (entry->bx == bx) target = &*entry;
  if (!target) return;

  if (now >= target->last_beat + kRingAge && now <= target->last_beat + kRingAge + 1) {
    const bool beat = beat_ >= 0 || (!ring_.empty() && ring_.back().last_beat == now);
    ++expiry_edges_[now - target->last_beat - kRingAge][beat];
  }

  RingEdge edge;
  uint64_t boundary;  // frame whose beat makes the boundary
  uint64_t offset;
  if (!ring_.empty() && now >= ring_.back().last_beat && now <= ring_.back().last_beat + 1) {
    boundary = ring_.back().sequence;
    offset = now - ring_.back().last_beat;
    if (target->sequence == boundary)
      edge = kEdgeWritten;
    else if (target->sequence + kRingSlots - kRingRefused == boundary)
      edge = kEdgeRefused;
    else
      return;
  } else if (beat_ >= 0 && now <= frame_first_beat_ + 1) {
    boundary = ring_written_;
    offset = now - frame_first_beat_;
    if (target->sequence + kRingSlots != boundary) return;
    edge = kEdgeRewritten;
  } else {
    return;
  }
  ++ring_edges_[edge][offset];
  const uint64_t slot = boundary % kRingSlots;
  if (slot == 0 || slot + kRingRefused >= kRingSlots) ++ring_edges_wrap_[edge][offset];
}

// Ring boundaries met by L1As, the ring age, APB transfers across a reset,
// resets on every record word, o_busy at both sides of every threshold, and
// held first and last record words
void Bench::report_readout_edges() {
  static const char* const kEdges[kRingEdges] = {"its own frame at the last beat", "the frame 120 older at the last beat",
                                                "the frame 128 older at the first beat"};
  uint64_t edges = 0;
  for (const auto& counts : ring_edges_) edges += counts[0] + counts[1];
  std::string missing;
  for (int edge = 0; edge < kRingEdges && (edges || requires_outcome("ring_edges")); ++edge) {
    const auto& counts = ring_edges_[edge];
    const auto& wrap = ring_edges_wrap_[edge];
    std::printf("zvj_sim: ring boundaries: L1As for %s in its cycle %llu (%llu at the wrap), in the cycle after %llu "
                "(%llu at the wrap)\n",
                kEdges[edge], static_cast<unsigned long long>(counts[0]), static_cast<unsigned long long>(wrap[0]),
                static_cast<unsigned long long>(counts[1]), static_cast<unsigned long long>(wrap[1]));
    for (int offset = 0; offset < 2; ++offset)
      if (counts[offset] < 4 || !wrap[offset])
        missing += std::string(missing.empty() ? "" : ", ") + kEdges[edge] + (offset ? " (cycle after)" : " (its cycle)");
  }
  if (requires_outcome("ring_edges") && !missing.empty())
    fail_interface("fewer than 4 L1As or none at the ring wrap for " + missing);

  const auto& expiry = expiry_edges_;
  if (expiry[0][0] + expiry[0][1] + expiry[1][0] + expiry[1][1] || requires_outcome("expiry_live"))
    std::printf("zvj_sim: ring age: L1As in its last cycle %llu (%llu with a frame beat on o_gt), in the cycle after "
                "%llu (%llu with a frame beat)\n",
                static_cast<unsigned long long>(expiry[0][0] + expiry[0][1]),
                static_cast<unsigned long long>(expiry[0][1]),
                static_cast<unsigned long long>(expiry[1][0] + expiry[1][1]),
                static_cast<unsigned long long>(expiry[1][1]));
  if (requires_outcome("expiry_live"))
    for (int offset = 0; offset < 2; ++offset)
      if (expiry[offset][0] + expiry[offset][1] < 20 || expiry[offset][1] < 3)
        fail_interface(std::string("fewer than 20 L1As, or 3 with a frame beat, in ") +
                       (offset ? "the cycle after the ring age" : "the last cycle of the ring age"));

  if (requires_outcome("busy_thresholds")) {
    std::string levels;
    std::string line;
    for (uint32_t threshold = 0; threshold < busy_edges_.size(); ++threshold) {
      const auto& counts = busy_edges_[threshold];
      line += " " + std::to_string(threshold) + ":" + std::to_string(counts[0]) + "/" + std::to_string(counts[1]);
      if (!counts[0] || (threshold < kDerandomizerEntries && !counts[1]))
        levels += std::string(levels.empty() ? "" : ", ") + std::to_string(threshold);
    }
    std::printf("zvj_sim: o_busy by BUSY_THRESHOLD, cycles high with the free entries at it and low one above it:%s\n",
                line.c_str());
    if (!levels.empty()) fail_interface("o_busy did not meet both sides of BUSY_THRESHOLD " + levels);
  }

  const auto& held = apb_resets_;
  if (requires_outcome("apb_resets") || held[0][0] + held[0][1] + held[0][2] + held[1][0] + held[1][1] + held[1][2]) {
    std::printf("zvj_sim: APB across a reset, reads and writes: set up before it and held %llu and %llu, set up in it "
                "and held %llu and %llu, set up in its last cycle %llu and %llu\n",
                static_cast<unsigned long long>(held[0][0]), static_cast<unsigned long long>(held[1][0]),
                static_cast<unsigned long long>(held[0][1]), static_cast<unsigned long long>(held[1][1]),
                static_cast<unsigned long long>(held[0][2]), static_cast<unsigned long long>(held[1][2]));
    bool few = false;
    for (const auto& kind : held)
      for (uint64_t count : kind) few |= count < 5;
    if (requires_outcome("apb_resets") && few)
      fail_interface("fewer than 5 APB reads or writes of a kind across a reset");
  }

  if (requires_outcome("busy_reaction")) {
    std::string line;
    bool few = false;
    for (uint32_t threshold = 0; threshold < 4; ++threshold) {
      line += " " + std::to_string(threshold) + ":" + std::to_string(reaction_limits_[threshold]);
      few |= reaction_limits_[threshold] < 3;
    }
    std::printf("zvj_sim: rounds that filled the derandomizer at the end of the busy reaction, by BUSY_THRESHOLD:%s\n",
                line.c_str());
    if (few) fail_interface("fewer than 3 rounds filled the derandomizer at the end of the busy reaction for a BUSY_THRESHOLD of 0 to 3");
  }

  if (requires_outcome("reset_matches")) {
    std::string line;
    std::string offsets;
    for (size_t offset = 1; offset < reset_matches_.size(); ++offset) {
      line += " " + std::to_string(reset_matches_[offset]);
      if (!reset_matches_[offset]) offsets += std::string(offsets.empty() ? "" : ", ") + std::to_string(offset);
    }
    std::printf("zvj_sim: resets 1 to 15 cycles after an L1A that found a slot:%s\n", line.c_str());
    if (!offsets.empty()) fail_interface("no reset " + offsets + " cycles after an L1A that found a slot");
  }

  if (requires_outcome("reset_words")) {
    std::string words;
    uint64_t fewest = UINT64_MAX;
    for (int word = 0; word < kRecordWords; ++word) {
      fewest = std::min({fewest, reset_words_[word][0], reset_words_[word][1]});
      if (!reset_words_[word][0] || !reset_words_[word][1])
        words += std::string(words.empty() ? "" : ", ") + std::to_string(word);
    }
    std::printf("zvj_sim: resets with a record on the DAQ port: every word met at least %llu times with TREADY low and "
                "high\n",
                static_cast<unsigned long long>(fewest));
    if (!words.empty()) fail_interface("no reset with TREADY low and high on record words " + words);
  }

  if (first_holds_ || last_holds_ || requires_outcome("held_ends"))
    std::printf("zvj_sim: records with word 0 held by TREADY %llu, with the last word held %llu, of %llu\n",
                static_cast<unsigned long long>(first_holds_), static_cast<unsigned long long>(last_holds_),
                static_cast<unsigned long long>(records_done_));
  if (requires_outcome("held_ends") && (first_holds_ < 20 || last_holds_ < 20))
    fail_interface("fewer than 20 records with word 0 and the last word held by TREADY");
}

// MAGNITUDE ACCURACY

void Bench::check_accuracy(const Expected& entry) {
  const auto check = [&](Accuracy& accuracy, double exact) {
    const double seen = kEtStep * static_cast<double>(zvj::get_frame_bits(frame_, accuracy.lsb, 25));
    const double margin = kAccuracyFloor + kAccuracyShare * exact - std::fabs(seen - exact);
    ++accuracy.events;
    if (!accuracy.any || margin < accuracy.margin) {
      accuracy = {accuracy.name, accuracy.lsb, accuracy.events, true, margin, entry.event.in.evnum, seen, exact};
    }
    if (margin >= 0) return;
    if (accuracy_failures_++ < kMaxReports)
      std::printf("zvj_sim: event %u: %s %.3f GeV, exact %.3f GeV, %.3f GeV beyond the limit\n",
                  entry.event.in.evnum, accuracy.name, seen, exact, -margin);
  };
  check(met_, entry.out.sums.met_double);
  check(mht_, entry.out.sums.mht_double);
}

// REPORT

void Bench::tally(const Expected& entry) {
  ++flags_["events"];
  flags_["BX_SPLIT"] += entry.event.in.bx_split;
  flags_["LINK_ERROR"] += entry.out.link_error;
  flags_["LOST_VALID"] += entry.out.lost_valid;
  flags_["TRAILER"] += entry.out.trailer;
  flags_["SAT"] += entry.out.cal.sat;
  for (const zvj::LaneStatus& lane : entry.event.in.lane) {
    flags_["header errors"] += lane.state == zvj::LaneState::kHeaderError || lane.state == zvj::LaneState::kLostValid;
    flags_["trailer errors"] += lane.state == zvj::LaneState::kTrailerError;
  }
  flags_["jets"] += static_cast<int>(entry.out.jets.size());
  const zvj::Sums& sums = entry.out.sums;
  flags_["with objects"] += !entry.out.jets.empty() && !entry.out.eg.empty() && !entry.out.tau.empty() &&
                            sums.et_total && sums.ht && sums.met && sums.mht;
  tally_isolation(entry);
  if (corners_required()) tally_corners(entry);
  tally_limits(entry);
}

void Bench::tally_isolation(const Expected& entry) {
  const std::vector<zvj::Cluster>* lists[2] = {&entry.out.eg, &entry.out.tau};
  for (int kind = 0; kind < 2; ++kind) {
    IsolationCount& count = isolation_[kind];
    for (const zvj::Cluster& cluster : *lists[kind]) {
      const uint32_t limit = cluster.limit;
      ++(cluster.iso ? count.isolated : count.not_isolated);
      count.at_limit += cluster.isolation == limit;
      count.above_limit += cluster.isolation == limit + 1;

      // ET bin 15 is reached by clamping here, not by ET >> 4
      if (cluster.et >= 256 && cluster.et < zvj::kClusterEtMax)
        count.high_et += cluster.isolation == limit || cluster.isolation == limit + 1;

      const auto note = [&cluster](EntryOutcomes& outcomes) {
        ++(cluster.iso ? outcomes.isolated : outcomes.not_isolated);
        outcomes.at_limit += cluster.isolation == cluster.limit;
        outcomes.above_limit += cluster.isolation == cluster.limit + 1;
      };
      note(entries_[kind][16 * cluster.eta_bin + cluster.et_bin]);
      if (cluster.et >= 256 && cluster.et < zvj::kClusterEtMax) note(clamped_[kind][cluster.eta_bin]);
    }
  }
}

// A run that requires isolation_entries needs both outcomes in every entry
// of both tables, and in every eta bin among clusters that reach ET bin 15
// by the clamp. The entry is the one the model judged the cluster by.
void Bench::report_isolation_entries() {
  if (!requires_outcome("isolation_entries")) return;
  const char* names[2] = {"e/gamma", "tau"};
  for (int kind = 0; kind < 2; ++kind) {
    const auto both = [](const EntryOutcomes& outcomes) { return outcomes.isolated && outcomes.not_isolated; };
    const auto boundary = [](const EntryOutcomes& outcomes) { return outcomes.at_limit && outcomes.above_limit; };
    int complete = 0;
    int sharp = 0;
    uint64_t fewest = UINT64_MAX;
    std::string missing;
    int missed = 0;
    for (int entry = 0; entry < 128; ++entry) {
      const EntryOutcomes& outcomes = entries_[kind][entry];
      complete += both(outcomes);
      sharp += boundary(outcomes);
      fewest = std::min({fewest, outcomes.isolated, outcomes.not_isolated});
      if (both(outcomes) || missed++ >= 4) continue;
      missing += std::string(missing.empty() ? "" : ", ") + "eta bin " + std::to_string(entry / 16) + " ET bin " +
                 std::to_string(entry % 16) + " (" + std::to_string(outcomes.isolated) + " isolated, " +
                 std::to_string(outcomes.not_isolated) + " not)";
    }
    int clamped = 0;
    int clamped_sharp = 0;
    std::string clamped_missing;
    for (int eta_bin = 0; eta_bin < 8; ++eta_bin) {
      const EntryOutcomes& outcomes = clamped_[kind][eta_bin];
      clamped += both(outcomes);
      clamped_sharp += boundary(outcomes);
      if (!both(outcomes)) clamped_missing += std::string(clamped_missing.empty() ? "" : ", ") + std::to_string(eta_bin);
    }
    std::printf("zvj_sim: isolation entries %s: %d of 128 with both outcomes, at least %llu of each, %d with clusters "
                "at and one above the entry\n",
                names[kind], complete, static_cast<unsigned long long>(fewest), sharp);
    std::printf("zvj_sim: isolation entries %s: %d of 8 eta bins with both outcomes at ET 256 to 1022, %d with "
                "clusters at and one above the entry\n",
                names[kind], clamped, clamped_sharp);
    if (missed)
      fail_interface(std::to_string(missed) + " " + names[kind] + " table entries without both outcomes: " + missing +
                     (missed > 4 ? ", ..." : ""));
    if (!clamped_missing.empty())
      fail_interface(std::string("no ") + names[kind] + " clusters of both outcomes at ET 256 to 1022 in eta bins " +
                     clamped_missing);
  }
}

// A run that asks for isolation must see both outcomes of every kind and
// clusters on both sides of a table entry, also above the ET of the last bin.
// A split asks for both outcomes only, a share for each outcome in at least
// kIsolationShare percent of the clusters of every kind.
namespace {

const std::vector<std::string> kCalibCorners = {
    "gain rounding tie",
    "gain to exactly 511",
    "gain clamped at 511",
    "gain 0 on raw 511",
    "largest EM gain unclamped",
    "largest hadronic gain unclamped",
    "largest EM gain on raw 510",
    "largest hadronic gain on raw 510",
    "masked tower with raw 511",
    "raw 511 on masked towers only",
    "ring with every tower below PU_THRESHOLD",
    "ring with live towers and none below PU_THRESHOLD",
    "ring with one tower below PU_THRESHOLD",
    "tower ET equal to PU_THRESHOLD",
    "ring with dead towers and towers below PU_THRESHOLD",
    "PU_THRESHOLD 0 under a jet",
    "PU_THRESHOLD 1023 under a jet",
    "rho of 8192 or more under a jet"};

const std::vector<std::string> kFrameCorners = {
    "jet ET clamped without saturation",
    "saturated jet in the last list place",
    "e/gamma ET clamped without saturation",
    "tau ET clamped without saturation",
    "tau isolation clamped without saturation, deciding",
    "jet at the last eta and phi",
    "e/gamma at the last eta and phi",
    "tau at the last eta and phi",
    "full lists",
    "every header flag",
    "header mask of every lane",
    "trailer mask of every lane",
    "reference BX ID 0xFFF",
    "isolated fine-grain e/gamma in the last list place",
    "isolated fine-grain tau in the last list place"};

const std::vector<std::string> kTieCorners = {
    "e/gamma seed tied in EM across the phi seam on an eta edge",
    "tau seed tied in ET across the phi seam on an eta edge",
    "e/gamma seed tied in EM with a neighbour of other ET",
    "tau seed tied in ET with a neighbour of other EM",
    "e/gamma seed tied in EM with a later neighbour in eta",
    "tau seed tied in ET with a later neighbour in eta",
    "e/gamma cluster on an eta edge with isolation energy",
    "tau cluster on an eta edge with isolation energy"};

const std::vector<std::string> kEdgeCorners = {
    "e/gamma at an ET bin edge, decided otherwise by the next ET bin",
    "tau at an ET bin edge, decided otherwise by the next ET bin",
    "e/gamma at an eta bin edge, decided otherwise by the next eta bin",
    "tau at an eta bin edge, decided otherwise by the next eta bin"};

}  // namespace

// Pile-up corners count only for rings under a sent unsaturated jet, whose
// ET shows the ring's rho. Calibration corners count on live towers, whose
// ET reaches the total ET.
void Bench::tally_limits(const Expected& entry) {
  const zvj::EventIn& in = entry.event.in;
  const zvj::EventOut& out = entry.out;
  const zvj::CalEvent& cal = out.cal;
  const zvj::Thresholds& thr = in.thr;
  const auto note = [this](const char* name) { ++limits_[name]; };

  // CALIBRATION
  bool masked_511 = false;
  for (int eta = 0; eta < kNEta; ++eta) {
    const zvj::Tables& tab = in.tables(eta);
    for (int phi = 0; phi < kNPhi; ++phi) {
      const uint32_t word = in.at(eta, phi);
      const zvj::Tower& tower = cal.at(eta, phi);
      const bool raw_511 = (word & 0x1FF) == zvj::kRawMax || ((word >> 9) & 0x1FF) == zvj::kRawMax;
      if (tower.dead) {
        if (raw_511 && ((tab.tower_mask[phi] >> eta) & 1)) {
          note("masked tower with raw 511");
          masked_511 = true;
        }
        continue;
      }
      for (int part = 0; part < 2; ++part) {
        const uint32_t raw = (word >> (9 * part)) & 0x1FF;
        const uint32_t gain = (part ? tab.gain_had[eta] : tab.gain_em[eta]) & 0xFFF;
        if (raw == zvj::kRawMax) {
          if (gain == 0) note("gain 0 on raw 511");
          continue;
        }
        const uint32_t scaled = (raw * gain + 512) >> 10;
        if (raw && (raw * gain) % 1024 == 512) note("gain rounding tie");
        if (scaled == zvj::kRawMax) note("gain to exactly 511");
        if (scaled > zvj::kRawMax) note("gain clamped at 511");
        if (gain == 0xFFF && raw && scaled < zvj::kRawMax)
          note(part ? "largest hadronic gain unclamped" : "largest EM gain unclamped");
        if (gain == 0xFFF && raw == zvj::kRawMax - 1)
          note(part ? "largest hadronic gain on raw 510" : "largest EM gain on raw 510");
      }
    }
  }
  if (masked_511 && !cal.sat) note("raw 511 on masked towers only");

  // PILE-UP, rings under sent jets
  std::set<int> rings;
  for (const zvj::Jet& jet : out.jets) {
    if (jet.sat || jet.et == 0) continue;
    for (int eta = std::max(0, jet.eta - 4); eta <= std::min(kNEta - 1, jet.eta + 4); ++eta) rings.insert(eta);
  }
  if (!rings.empty() && thr.pu_threshold == 0) note("PU_THRESHOLD 0 under a jet");
  if (!rings.empty() && thr.pu_threshold == 0x3FF) note("PU_THRESHOLD 1023 under a jet");
  for (int eta : rings) {
    int below = 0, live = 0, dead = 0, at = 0;
    uint32_t sum = 0;
    for (int phi = 0; phi < kNPhi; ++phi) {
      const zvj::Tower& tower = cal.at(eta, phi);
      if (tower.dead) {
        ++dead;
        continue;
      }
      ++live;
      at += thr.pu_threshold > 0 && tower.et == thr.pu_threshold;
      if (tower.et < thr.pu_threshold) {
        ++below;
        sum += tower.et;
      }
    }
    if (below == kNPhi && sum > 0) note("ring with every tower below PU_THRESHOLD");
    if (below == 0 && live > 0 && thr.pu_threshold > 0) note("ring with live towers and none below PU_THRESHOLD");
    if (below == 1 && sum > 0) note("ring with one tower below PU_THRESHOLD");
    if (at > 0 && below > 0) note("tower ET equal to PU_THRESHOLD");
    if (dead > 0 && below > 0 && sum > 0) note("ring with dead towers and towers below PU_THRESHOLD");
    if (cal.rho[eta] >= 8192) note("rho of 8192 or more under a jet");
  }

  // FRAME FIELDS
  for (const zvj::Jet& jet : out.jets) {
    const size_t index = static_cast<size_t>(jet.phi * kNEta + jet.eta);
    const uint32_t subtract = zvj::jet_area(cal, jet.eta);
    if (!jet.sat && out.sum9[index] > subtract && out.sum9[index] - subtract > zvj::kJetEtMax)
      note("jet ET clamped without saturation");
    if (jet.eta == kNEta - 1 && jet.phi == kNPhi - 1) note("jet at the last eta and phi");
  }
  if (out.jets.size() == static_cast<size_t>(zvj::kNumJets) && out.jets.back().sat)
    note("saturated jet in the last list place");

  for (int kind = 0; kind < 2; ++kind) {
    const std::vector<zvj::Cluster>& list = kind ? out.tau : out.eg;
    for (const zvj::Cluster& cluster : list) {
      uint32_t core_em = 0, core_et = 0, core_sat = 0;
      for (int eta = cluster.eta - 1; eta <= cluster.eta + 1; ++eta) {
        if (eta < 0 || eta >= kNEta) continue;
        for (int d_phi = -1; d_phi <= 1; ++d_phi) {
          const zvj::Tower& tower = cal.at(eta, (cluster.phi + d_phi + kNPhi) % kNPhi);
          core_em += tower.em;
          core_et += tower.et;
          core_sat += tower.sat;
        }
      }
      if (core_sat == 0 && (kind ? core_et : core_em) > zvj::kClusterEtMax)
        note(kind ? "tau ET clamped without saturation" : "e/gamma ET clamped without saturation");
      if (cluster.eta == kNEta - 1 && cluster.phi == kNPhi - 1)
        note(kind ? "tau at the last eta and phi" : "e/gamma at the last eta and phi");

      // Ties with a core neighbour, which the seed rule breaks by position
      const zvj::Tower& seed = cal.at(cluster.eta, cluster.phi);
      const bool edge = cluster.eta == 0 || cluster.eta == kNEta - 1;
      for (int eta = cluster.eta - 1; eta <= cluster.eta + 1; ++eta) {
        if (eta < 0 || eta >= kNEta) continue;
        for (int d_phi = -1; d_phi <= 1; ++d_phi) {
          const int phi = (cluster.phi + d_phi + kNPhi) % kNPhi;
          if (eta == cluster.eta && d_phi == 0) continue;
          const zvj::Tower& other = cal.at(eta, phi);
          const bool tied = kind ? other.et == seed.et : other.em == seed.em;
          if (!tied) continue;
          const bool seam = (cluster.phi == 0 && phi == kNPhi - 1) || (cluster.phi == kNPhi - 1 && phi == 0);
          if (seam && edge)
            note(kind ? "tau seed tied in ET across the phi seam on an eta edge"
                      : "e/gamma seed tied in EM across the phi seam on an eta edge");
          if (kind ? other.em != seed.em : other.et != seed.et)
            note(kind ? "tau seed tied in ET with a neighbour of other EM"
                      : "e/gamma seed tied in EM with a neighbour of other ET");
          if (eta > cluster.eta)
            note(kind ? "tau seed tied in ET with a later neighbour in eta"
                      : "e/gamma seed tied in EM with a later neighbour in eta");
        }
      }
      // Isolation table index at its bin edges, where the neighbouring
      // entry would give the other outcome
      const auto& lut = kind ? in.tables(cluster.eta).tau_iso_lut : in.tables(cluster.eta).eg_iso_lut;
      const auto flips = [&](int eta_bin, int et_bin) {
        return eta_bin >= 0 && eta_bin < 8 && et_bin >= 0 && et_bin < 16 &&
               (cluster.isolation <= lut[eta_bin][et_bin]) != cluster.iso;
      };
      const int step = cluster.et % 16 == 0 ? -1 : cluster.et % 16 == 15 ? 1 : 0;
      if (cluster.et < 256 && step && flips(cluster.eta_bin, cluster.et_bin + step))
        note(kind ? "tau at an ET bin edge, decided otherwise by the next ET bin"
                  : "e/gamma at an ET bin edge, decided otherwise by the next ET bin");
      const int first = (cluster.eta_bin * kNEta + 7) / 8;
      const int last = ((cluster.eta_bin + 1) * kNEta + 7) / 8 - 1;
      const int eta_step = cluster.eta == first ? -1 : cluster.eta == last ? 1 : 0;
      if (eta_step && flips(cluster.eta_bin + eta_step, cluster.et_bin))
        note(kind ? "tau at an eta bin edge, decided otherwise by the next eta bin"
                  : "e/gamma at an eta bin edge, decided otherwise by the next eta bin");

      if (edge && cluster.isolation > 0 && cluster.isolation < zvj::kIsoMax)
        note(kind ? "tau cluster on an eta edge with isolation energy" : "e/gamma cluster on an eta edge with isolation energy");
      if (kind) {
        const size_t index = static_cast<size_t>(cluster.phi * kNEta + cluster.eta);
        const uint32_t ring = out.sum9[index] - core_et;
        if (out.nsat9[index] == core_sat && ring > zvj::kIsoMax && cluster.limit < zvj::kIsoMax &&
            cluster.limit >= (ring & zvj::kIsoMax))
          note("tau isolation clamped without saturation, deciding");
      }
    }
    if (list.size() == static_cast<size_t>(kind ? zvj::kNumTau : zvj::kNumEg) && list.back().iso && list.back().fg)
      note(kind ? "isolated fine-grain tau in the last list place" : "isolated fine-grain e/gamma in the last list place");
  }
  if (out.jets.size() == static_cast<size_t>(zvj::kNumJets) && out.eg.size() == static_cast<size_t>(zvj::kNumEg) &&
      out.tau.size() == static_cast<size_t>(zvj::kNumTau))
    note("full lists");
  if (out.link_error && cal.sat && in.bx_split && out.lost_valid && out.trailer) note("every header flag");
  bool every_header = true, every_trailer = true;
  for (int lane = 0; lane < kNPhi; ++lane) {
    every_header &= ((out.hdr_mask[lane / 64] >> (lane % 64)) & 1) != 0;
    every_trailer &= ((out.trl_mask[lane / 64] >> (lane % 64)) & 1) != 0;
  }
  if (every_header) note("header mask of every lane");
  if (every_trailer) note("trailer mask of every lane");
  if (in.bx == 0xFFF) note("reference BX ID 0xFFF");
}

// Corners are printed when reached, and a required family fails the run
// unless each of its corners was reached at least once
void Bench::report_limits() {
  const bool link = requires_outcome("link_corners");
  const bool calib = requires_outcome("calib_corners");
  const bool frame = requires_outcome("frame_extremes");
  const bool ties = requires_outcome("seed_ties");
  const bool edges = requires_outcome("isolation_edges");

  const std::array<uint64_t, kLinkCorners>& link_counts = link_.corners();
  for (int corner = 0; corner < kLinkCorners; ++corner) {
    const char* name = link_corner_name(static_cast<LinkCorner>(corner));
    if (link_counts[corner] || link)
      std::printf("zvj_sim: link corner: %s: %llu\n", name, static_cast<unsigned long long>(link_counts[corner]));
    if (link && link_counts[corner] == 0) fail_interface(std::string("the run never reached the link corner: ") + name);
  }
  for (const auto* family : {&kCalibCorners, &kFrameCorners, &kTieCorners, &kEdgeCorners}) {
    const bool required = family == &kCalibCorners   ? calib
                          : family == &kFrameCorners ? frame
                          : family == &kTieCorners   ? ties
                                                     : edges;
    const char* title = family == &kCalibCorners   ? "calibration"
                        : family == &kFrameCorners ? "frame"
                        : family == &kTieCorners   ? "seed tie"
                                                   : "isolation edge";
    for (const std::string& name : *family) {
      const auto found = limits_.find(name);
      const uint64_t count = found == limits_.end() ? 0 : found->second;
      if (count || required)
        std::printf("zvj_sim: %s corner: %s: %llu\n", title, name.c_str(), static_cast<unsigned long long>(count));
      if (required && count == 0) fail_interface("the run never reached the corner: " + name);
    }
  }
}

void Bench::report_isolation() {
  static constexpr uint64_t kIsolationShare = 30;
  const bool required = requires_outcome("isolation");
  const bool split = requires_outcome("isolation_split");
  const bool share = requires_outcome("isolation_share");
  for (int kind = 0; kind < 2; ++kind) {
    const IsolationCount& count = isolation_[kind];
    const bool both = required || split || share || split_required_[kind];
    if (!both && count.isolated + count.not_isolated == 0) continue;
    std::printf(
        "zvj_sim: isolation %s: %llu isolated, %llu not isolated, %llu at the table entry, %llu one above it, "
        "%llu of ET 256 or more beside it\n",
        count.name, static_cast<unsigned long long>(count.isolated),
        static_cast<unsigned long long>(count.not_isolated), static_cast<unsigned long long>(count.at_limit),
        static_cast<unsigned long long>(count.above_limit), static_cast<unsigned long long>(count.high_et));
    if (!both) continue;
    if (count.isolated == 0) fail_interface(std::string("no isolated ") + count.name + " cluster");
    if (count.not_isolated == 0) fail_interface(std::string("no non-isolated ") + count.name + " cluster");
    if (share) {
      const uint64_t total = count.isolated + count.not_isolated;
      std::printf("zvj_sim: isolation %s: %.1f %% isolated, at least %llu %% of each outcome required\n", count.name,
                  total ? 100.0 * static_cast<double>(count.isolated) / static_cast<double>(total) : 0.0,
                  static_cast<unsigned long long>(kIsolationShare));
      if (100 * count.isolated < kIsolationShare * total || 100 * count.not_isolated < kIsolationShare * total)
        fail_interface(std::string("isolated ") + count.name + " clusters outside " +
                       std::to_string(kIsolationShare) + " to " + std::to_string(100 - kIsolationShare) + " %");
    }
    if (!required) continue;
    if (count.at_limit == 0) fail_interface(std::string("no ") + count.name + " cluster at its table entry");
    if (count.above_limit == 0) fail_interface(std::string("no ") + count.name + " cluster one above its table entry");
    if (count.high_et == 0)
      fail_interface(std::string("no ") + count.name + " cluster of ET 256 or more beside its table entry");
  }
}

// Aimed table writes by table and by offset from the first cycle seen by
// their column or cluster. A run that requires table_boundaries needs
// kBoundaryMinimum writes in every class whose boundary user's result
// depends on the write.
void Bench::report_table_aims() {
  const bool required = requires_outcome("table_boundaries");
  uint64_t aimed = 0;
  for (const auto& kind : boundaries_)
    for (const BoundaryCount& count : kind) aimed += count.aimed;
  if (!required && !aimed && !aims_missed_ && table_aims_.empty()) return;

  std::string missing;
  for (int index = 0; index < kTableKinds; ++index) {
    const auto& counts = boundaries_[index];
    const char* name = table_name(static_cast<TableKind>(index));
    std::printf("zvj_sim: %s writes completing one cycle before, in and one cycle after the first cycle seen by their "
                "%s: %llu, %llu and %llu, of them changing its result %llu, %llu and %llu\n",
                name, index < 2 ? "column" : "cluster", static_cast<unsigned long long>(counts[0].aimed),
                static_cast<unsigned long long>(counts[1].aimed), static_cast<unsigned long long>(counts[2].aimed),
                static_cast<unsigned long long>(counts[0].sharp), static_cast<unsigned long long>(counts[1].sharp),
                static_cast<unsigned long long>(counts[2].sharp));
    for (const BoundaryCount& count : counts)
      if (required && count.sharp < kBoundaryMinimum) {
        missing += std::string(missing.empty() ? "" : ", ") + name;
        break;
      }
  }
  if (!missing.empty())
    fail_interface("fewer than " + std::to_string(kBoundaryMinimum) +
                   " table writes at a boundary change their result in a class of " + missing);
  if (aims_missed_) fail_interface(std::to_string(aims_missed_) + " aimed table writes missed their cycle");
  if (!table_aims_.empty()) fail_interface(std::to_string(table_aims_.size()) + " aimed table writes met no event");
}

// Counter reads that met an update of their counter. A run that requires
// races must read every counter, meet updates at the end of the setup
// cycle, of the sample cycle and in the wait states of every counter, meet a
// header error from lost valid at the end of the setup and of the sample
// cycle, each kRaceMinimum times, and lose an increment to a clear in the
// same cycle.
void Bench::report_counter_reads() {
  const bool required = requires_outcome("races");
  const auto few = [](uint64_t count) { return count < kRaceMinimum; };
  uint64_t cleared = 0;
  std::string missing;
  for (int index = 0; index < kCountFamilies; ++index) {
    const CountFamily family = static_cast<CountFamily>(index);
    const FamilyReport& report = regs_.families()[index];
    const char* name = family_name(family);
    const bool met = report.at_setup + report.at_sample + report.in_wait + report.mismatches > 0;
    cleared += report.cleared_at_update;
    const bool lost_valid = family == CountFamily::kHeaderErrors;
    if (required && (few(report.at_setup) || few(report.at_sample) || few(report.in_wait)))
      missing += std::string(missing.empty() ? "" : ", ") + name;
    if (required && lost_valid && (few(report.lost_valid_at_setup) || few(report.lost_valid_at_sample)))
      missing += std::string(missing.empty() ? "" : ", ") + name + " from lost valid";
    if (!required && !met) continue;
    std::printf("zvj_sim: %s: %llu reads, %llu wrong, update seen %d cycles after its cause", name,
                static_cast<unsigned long long>(report.reads), static_cast<unsigned long long>(report.mismatches),
                count_delay(family));
    if (lost_valid)
      std::printf(" (%d after a lost valid, met at the end of the setup cycle %llu and of the sample cycle %llu)",
                  kLostValidDelay, static_cast<unsigned long long>(report.lost_valid_at_setup),
                  static_cast<unsigned long long>(report.lost_valid_at_sample));
    std::printf(", updates at the end of the setup cycle %llu, of the sample cycle %llu, in the wait states %llu, "
                "lost to a clear in their cycle %llu\n",
                static_cast<unsigned long long>(report.at_setup), static_cast<unsigned long long>(report.at_sample),
                static_cast<unsigned long long>(report.in_wait),
                static_cast<unsigned long long>(report.cleared_at_update));
  }
  if (!required) return;
  if (!missing.empty())
    fail_interface("counter reads raced the updates fewer than " + std::to_string(kRaceMinimum) +
                   " times in a class for " + missing);
  if (!cleared) fail_interface("no counter increment met a clear in its cycle");
}

// STICKY and STATUS reads that met a change of their bits. A run that
// requires bit_races must meet every STICKY cause and both edges of every
// STATUS bit at the end of the setup cycle, of the sample cycle and in the
// wait states, and meet every STICKY cause with a W1C write in the cycle
// before its set, in the same cycle and in the cycle after.
void Bench::report_flag_reads() {
  const bool required = requires_outcome("bit_races");
  static const char* const kEdges[kStatusEdges] = {"STATUS.FRAME_OPEN rise", "STATUS.FRAME_OPEN fall",
                                                   "STATUS.BUSY rise", "STATUS.BUSY fall"};
  const FlagReads& sticky = regs_.sticky_reads();
  const FlagReads& status = regs_.status_reads();
  if (required || sticky.reads || status.reads)
    std::printf("zvj_sim: STICKY: %llu reads, %llu wrong; STATUS: %llu reads, %llu wrong\n",
                static_cast<unsigned long long>(sticky.reads), static_cast<unsigned long long>(sticky.mismatches),
                static_cast<unsigned long long>(status.reads), static_cast<unsigned long long>(status.mismatches));

  std::string missing;
  const auto note = [&](const char* name, bool met) {
    if (required && !met) missing += std::string(missing.empty() ? "" : ", ") + name;
  };
  for (int index = 0; index < kFlagCauses; ++index) {
    const FlagCause cause = static_cast<FlagCause>(index);
    const FlagReport& report = regs_.sticky_reports()[index];
    const char* name = flag_cause_name(cause);
    note(name, report.at_setup && report.at_sample && report.in_wait && report.clear_before && report.clear_same &&
                   report.clear_after);
    if (!required && !sticky.reads) continue;
    std::printf("zvj_sim: %s, set seen %d cycles after its cause: at the end of the setup cycle %llu, of the sample "
                "cycle %llu, in the wait states %llu, W1C one cycle before the set %llu, in its cycle %llu, one "
                "cycle after %llu\n",
                name, flag_delay(cause), static_cast<unsigned long long>(report.at_setup),
                static_cast<unsigned long long>(report.at_sample), static_cast<unsigned long long>(report.in_wait),
                static_cast<unsigned long long>(report.clear_before),
                static_cast<unsigned long long>(report.clear_same),
                static_cast<unsigned long long>(report.clear_after));
  }
  for (int edge = 0; edge < kStatusEdges; ++edge) {
    const FlagReport& report = regs_.status_reports()[edge];
    note(kEdges[edge], report.at_setup && report.at_sample && report.in_wait);
    if (!required && !status.reads) continue;
    std::printf("zvj_sim: %s, seen %d cycles after its cause: at the end of the setup cycle %llu, of the sample "
                "cycle %llu, in the wait states %llu\n",
                kEdges[edge], edge < 2 ? kFrameOpenDelay : kBusyDelay,
                static_cast<unsigned long long>(report.at_setup), static_cast<unsigned long long>(report.at_sample),
                static_cast<unsigned long long>(report.in_wait));
  }
  if (!missing.empty()) fail_interface("STICKY and STATUS reads did not race " + missing);
  if (regs_.flag_reads_waiting())
    fail_interface(std::to_string(regs_.flag_reads_waiting()) + " STICKY and STATUS reads were never judged");
}

// The matches must be exactly the L1As for recorded crossings that none of
// the readout rules refuses.
void Bench::report_crossings(uint64_t l1as) {
  if (!l1as) return;
  uint64_t refused = 0;
  for (int own = kOwnDuplicate; own < kOwnOutcomes; ++own) refused += own_[own];
  const uint64_t expected = own_l1as_ >= refused ? own_l1as_ - refused : 0;
  const auto count = [&](Own own) { return static_cast<unsigned long long>(own_[own]); };
  std::printf("zvj_sim: readout by crossing: %llu L1As for events of this node, less %llu duplicate, %llu too old "
              "(%llu refused, %llu expired, %llu rewritten), %llu overflow",
              static_cast<unsigned long long>(own_l1as_), count(kOwnDuplicate),
              count(kOwnRefused) + count(kOwnExpired) + count(kOwnRewritten), count(kOwnRefused), count(kOwnExpired),
              count(kOwnRewritten), count(kOwnOverflow));
  const std::pair<Own, const char*> others[] = {{kOwnSplit, "BX_SPLIT"},
                                                {kOwnLost, "lost in a reset"},
                                                {kOwnEarly, "before the frame was written"},
                                                {kOwnRelabeled, "recorded under another BX ID"},
                                                {kOwnHidden, "hidden by a later frame"}};
  for (const auto& other : others)
    if (own_[other.first]) std::printf(", %llu %s", count(other.first), other.second);
  std::printf(", give %llu matches\n", static_cast<unsigned long long>(expected));
  if (unjudged_l1as_)
    std::printf("zvj_sim: readout: %llu L1As for BX IDs that a frame carried from another crossing, judged by BX ID "
                "alone, %llu of them matched\n",
                static_cast<unsigned long long>(unjudged_l1as_), static_cast<unsigned long long>(unjudged_matches_));

  if (target_failures_)
    std::cout << "zvj_sim: " << target_failures_ << " L1As found another frame than the one of their crossing\n";
  const uint64_t matches = outcomes_[kMatched] - unjudged_matches_;
  if (expected != matches || own_l1as_ < refused) {
    ++target_failures_;
    std::printf("zvj_sim: readout: %llu matches, but the crossings give %llu\n",
                static_cast<unsigned long long>(matches), static_cast<unsigned long long>(expected));
  }
}

// Every frame that left must have exactly one record, so every L1A is
// matched and none is refused or withheld.
void Bench::report_every_event() {
  if (!requires_outcome("every_event")) return;
  const uint64_t refused = outcomes_[kUnmatched] + outcomes_[kDuplicate] + outcomes_[kTooOld] + outcomes_[kOverflow];
  std::printf("zvj_sim: readout: %llu frames left o_gt, %llu L1As matched, %llu refused, %llu withheld, %llu records "
              "sent\n",
              static_cast<unsigned long long>(frames_left_), static_cast<unsigned long long>(outcomes_[kMatched]),
              static_cast<unsigned long long>(refused), static_cast<unsigned long long>(withheld_l1as_),
              static_cast<unsigned long long>(records_done_));
  if (frames_left_ == 0 || outcomes_[kMatched] != frames_left_ || records_done_ != frames_left_ || refused ||
      withheld_l1as_)
    fail_interface("not every frame gave exactly one record");
}

int Bench::finish() {
  if (!latency_.empty()) {
    if (latency_.size() == 1) {
      const int latency = latency_.begin()->first;
      std::cout << "zvj_sim: latency " << latency << " cycles from trailer to last beat";
      if (latency != kSpecLatency) std::cout << " (specified " << kSpecLatency << ")";
      std::cout << "\n";
    } else {
      std::cout << "zvj_sim: latency varies from " << latency_.begin()->first << " to " << latency_.rbegin()->first
                << " cycles\n";
    }
  }
  std::cout << "zvj_sim: expected";
  for (const char* name : {"events", "jets", "SAT", "LINK_ERROR", "BX_SPLIT", "LOST_VALID", "TRAILER", "header errors",
                           "trailer errors"})
    std::cout << " " << name << " " << flags_[name] << (std::string(name) == "trailer errors" ? "\n" : ",");
  std::cout << "zvj_sim: expected " << flags_["with objects"]
            << " events with jets, e/gamma and tau clusters and nonzero ET, HT, MET and MHT\n";
  const uint64_t l1as = std::accumulate(outcomes_.begin(), outcomes_.end(), uint64_t{0});
  if (options_.l1a_rate > 0 || options_.l1a_own_rate > 0 || options_.l1a_repeat > 0)
    std::printf("zvj_sim: upstream: at most one L1A per crossing, trigger latency %d crossings; after o_busy rises "
                "L1As go on for %d crossings, then stop until o_busy falls (no overflow when BUSY_THRESHOLD >= %d)\n",
                options_.l1a_latency, options_.busy_reaction, options_.busy_reaction);
  if (l1as) {
    std::printf("zvj_sim: readout: %llu L1As (%llu for events of this node, %llu withheld for o_busy), matched %llu, "
                "unmatched %llu, duplicate %llu, too old %llu, overflow %llu\n",
                static_cast<unsigned long long>(l1as), static_cast<unsigned long long>(own_l1as_),
                static_cast<unsigned long long>(withheld_l1as_), static_cast<unsigned long long>(outcomes_[kMatched]),
                static_cast<unsigned long long>(outcomes_[kUnmatched]),
                static_cast<unsigned long long>(outcomes_[kDuplicate]),
                static_cast<unsigned long long>(outcomes_[kTooOld]),
                static_cast<unsigned long long>(outcomes_[kOverflow]));
    std::printf("zvj_sim: readout: %llu records, o_busy high %.2f %% of %llu cycles, derandomizer peak %zu of %u\n",
                static_cast<unsigned long long>(outcomes_[kMatched] - records_.size()),
                live_cycles_ ? 100.0 * static_cast<double>(busy_cycles_) / static_cast<double>(live_cycles_) : 0.0,
                static_cast<unsigned long long>(live_cycles_), peak_records_, kDerandomizerEntries);
    std::printf("zvj_sim: readout: o_busy rose %llu times and was high in %llu cycles at the port\n",
                static_cast<unsigned long long>(busy_rises_), static_cast<unsigned long long>(busy_port_cycles_));
    std::printf("zvj_sim: readout: first record words at most %llu cycles after the match or the record before "
                "(limit %llu)\n",
                static_cast<unsigned long long>(record_start_worst_), static_cast<unsigned long long>(kRecordStart));
  }
  report_crossings(l1as);

  uint64_t wraps = 0;
  for (uint64_t orbit : wrap_before_) wraps += wrap_after_.count(orbit);
  if (wraps)
    std::printf("zvj_sim: readout: matched L1As on both sides of %llu orbit starts\n",
                static_cast<unsigned long long>(wraps));
  if (freed_takes_)
    std::printf("zvj_sim: readout: %llu matches took the entry of a record that ended in their cycle, with the "
                "derandomizer full before it\n",
                static_cast<unsigned long long>(freed_takes_));
  if (rematches_)
    std::printf("zvj_sim: readout: %llu matches of frames refused for overflow before\n",
                static_cast<unsigned long long>(rematches_));
  if (hidden_l1as_ || hidden_last_)
    std::printf("zvj_sim: readout: %llu L1As met an older slot hidden by a newer frame with their BX ID, %llu in the "
                "first cycle of the hiding, %llu in the cycle before it\n",
                static_cast<unsigned long long>(hidden_l1as_), static_cast<unsigned long long>(hidden_first_),
                static_cast<unsigned long long>(hidden_last_));
  const std::map<std::string, uint64_t> reached = {
      {"matched", outcomes_[kMatched]}, {"unmatched", outcomes_[kUnmatched]}, {"duplicate", outcomes_[kDuplicate]},
      {"too_old", outcomes_[kTooOld]},  {"overflow", outcomes_[kOverflow]},   {"busy", busy_cycles_},
      {"wrap", wraps},                  {"hidden", std::min({hidden_l1as_, hidden_first_, hidden_last_})},
      {"freed_entry", freed_takes_},    {"rematched", rematches_}};
  report_isolation();
  report_isolation_entries();
  report_counter_reads();
  report_flag_reads();
  report_table_aims();
  report_reset_offsets();
  report_corners();
  report_limits();
  report_readout_edges();
  report_every_event();
  if (planned_reads_)
    std::printf("zvj_sim: %llu lane error counter reads against the fault plan, %llu differ\n",
                static_cast<unsigned long long>(planned_reads_), static_cast<unsigned long long>(planned_misses_));
  if (!table_write_cycles_.empty())
    fail_interface(std::to_string(table_write_cycles_.size()) + " expected table writes lie beyond the run");
  if (!write_cycles_.empty())
    fail_interface(std::to_string(write_cycles_.size()) + " aimed register writes lie beyond the run");
  for (const std::string& name : required_) {
    if (kReportedApart.count(name) || corner_outcome(name)) continue;
    const auto found = reached.find(name);
    if (found == reached.end())
      fail_interface("unknown outcome '" + name + "' in --require");
    else if (found->second == 0)
      fail_interface("the run never reached " + name);
  }
  if (!records_.empty() || !pending_.empty())
    fail_interface(std::to_string(records_.size() + pending_.size()) + " matched L1As have no record at the end");
  for (const Accuracy* accuracy : {&met_, &mht_}) {
    if (!accuracy->any) {
      std::printf("zvj_sim: %s accuracy: no events\n", accuracy->name);
      continue;
    }
    std::printf("zvj_sim: %s accuracy: worst at event %u, %.3f GeV against %.3f GeV, margin %.3f GeV, over %llu events\n",
                accuracy->name, accuracy->evnum, accuracy->seen, accuracy->exact, accuracy->margin,
                static_cast<unsigned long long>(accuracy->events));
  }
  if (accuracy_failures_) std::cout << "zvj_sim: " << accuracy_failures_ << " accuracy failures\n";
  if (options_.latency_histogram)
    for (const auto& bin : latency_) std::cout << "zvj_sim: latency " << bin.first << ": " << bin.second << " events\n";
  for (Group group : known_.fields) {
    if (known_misses_.count(group))
      std::cout << "zvj_sim: known misses in " << group_name(group) << ": " << known_misses_[group] << " events\n";
    else if (options_.compare && passed_)
      std::cout << "zvj_sim: no misses in " << group_name(group) << ", listed as a known issue\n";
  }
  if (interface_failures_) std::cout << "zvj_sim: " << interface_failures_ << " interface failures\n";
  if (register_failures_) std::cout << "zvj_sim: " << register_failures_ << " register failures\n";

  if (!options_.compare)
    std::cout << "zvj_sim: frames checked for latency, framing and MET accuracy, not compared with the model "
                 "(--compare)\n";
  std::cout << "zvj_sim: " << passed_ << " events passed, " << failed_ << " failed\n";
  return failure_counted() || passed_ == 0 ? 1 : 0;
}

}  // namespace zvj_tb
