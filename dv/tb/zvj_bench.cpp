#include "zvj_bench.h"

#include <cstdio>
#include <fstream>
#include <iostream>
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
constexpr int kApbTimeout = 16;
constexpr int kDrainCycles = kLatencyLimit + 16;
constexpr size_t kRingSlots = 128;
constexpr uint64_t kRingAge = 8448;

}  // namespace

Bench::Bench(const Options& options, VerilatedContext* context)
    : options_(options), context_(context), dut_(new Vzvj_top(context)), traffic_(options.seed ^ 0x5A5A) {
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

bool Bench::load_table(uint64_t cycle, uint32_t address, int words, const std::string& path) {
  std::ifstream file(path);
  if (!file) return false;
  std::string text;
  int index = 0;
  while (file >> text) {
    if (index >= words) {
      std::cout << "zvj_sim: " << path << " has more than the " << words << " words of this grid, rest ignored\n";
      break;
    }
    apb_write(cycle, address + 4 * index, static_cast<uint32_t>(std::stoul(text, nullptr, 16)));
    ++index;
  }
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

// RUN

void Bench::run_to(uint64_t cycle) {
  while (cycle_ < cycle) tick();
}

void Bench::settle() {
  const uint64_t limit = traffic_.length() + 100000;
  while (cycle_ < limit) {
    const bool played = cycle_ >= traffic_.length() && !link_.open() && !in_reset(cycle_);
    const bool drained = expected_.empty() && beat_ < 0 && records_.empty() && l1a_.empty();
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
                                         reg::kLaneEnable,  reg::kLaneEnable + 4, reg::kLaneEnable + 8};
  for (uint32_t address : singles) apb_read(now, address);
  for (uint32_t address = reg::kL1aReceived; address <= reg::kL1aLast; address += 4) apb_read(now, address);
  apb_read(now, reg::kL1aReceived - 4);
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

  // Inputs of this cycle
  dut_->i_rst_n = rst_n;
  for (int lane = 0; lane < kNPhi; ++lane) {
    put(dut_->i_lane_valid, lane, 1, traffic_.valid(cycle, lane));
    put(dut_->i_lane_data, 24 * lane, 24, traffic_.data(cycle, lane));
  }
  const bool l1a = !l1a_.empty() && l1a_.front().first == cycle;
  dut_->i_l1a_valid = l1a;
  dut_->i_l1a_bx = l1a ? l1a_.front().second : 0;
  const bool ready = uniform(daq_rng_, 100) < static_cast<uint32_t>(ready_percent_);
  dut_->i_daq_tready = ready;
  drive_apb();
  dut_->i_clk = 0;
  dut_->eval();

  // Outputs of this cycle, then the models up to the closing edge
  monitor(rst_n);
  monitor_daq(rst_n, ready);
  if (l1a) {
    if (rst_n) accept_l1a(l1a_.front().second);
    l1a_.pop_front();
  }
  while (!l1a_.empty() && l1a_.front().first < cycle) l1a_.pop_front();
  std::optional<ApbOp> completed;
  sample_apb(rst_n, completed);
  LinkEvent closed;
  if (link_.step(cycle, rst_n, traffic_, regs_, closed)) {
    Expected entry;
    entry.event = closed;
    entry.out = zvj::run_event(closed.in);
    tally(entry);
    expected_.push_back(std::move(entry));
  }
  if (completed && completed->write) regs_.write(completed->address, completed->data, completed->strb);
  if (!rst_n) {
    regs_.reset();
    expected_.clear();
    beat_ = -1;
    ring_.clear();
    records_.clear();
    record_word_ = 0;
    daq_stalled_ = false;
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
  if (cycle_ % 4096 == 0) traffic_.release(cycle_ - 1);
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
  }
  const bool busy = apb_state_ != ApbState::kIdle;
  dut_->i_psel = busy;
  dut_->i_penable = apb_state_ == ApbState::kAccess;
  dut_->i_pwrite = busy && apb_op_.write;
  dut_->i_paddr = busy ? apb_op_.address : 0;
  dut_->i_pwdata = busy && apb_op_.write ? apb_op_.data : 0;
  dut_->i_pstrb = busy && apb_op_.write ? apb_op_.strb : 0;
  dut_->i_pprot = 0;
}

void Bench::sample_apb(bool rst_n, std::optional<ApbOp>& completed) {
  if (apb_state_ != ApbState::kAccess) return;
  if (!dut_->o_pready || !rst_n) {
    if (rst_n && apb_wait_ == 0) fail_interface("APB wait state on " + register_name(apb_op_.address));
    if (rst_n && ++apb_wait_ > kApbTimeout) {
      fail_interface("APB transfer to " + register_name(apb_op_.address) + " never completes");
      apb_state_ = ApbState::kIdle;
    }
    return;
  }

  const ApbExpect expect = regs_.expect(apb_op_.write, apb_op_.address);
  const bool slverr = dut_->o_pslverr;
  const uint32_t rdata = dut_->o_prdata;
  const std::string where = std::string(apb_op_.write ? "write " : "read ") + register_name(apb_op_.address);
  char text[96];
  if (expect.slverr && *expect.slverr != slverr) {
    std::snprintf(text, sizeof text, ": PSLVERR expected %d, seen %d", *expect.slverr, slverr);
    fail_register(where + text);
  } else if (!apb_op_.write && apb_op_.check && expect.rdata && *expect.rdata != rdata) {
    std::snprintf(text, sizeof text, ": expected 0x%08x, seen 0x%08x", *expect.rdata, rdata);
    fail_register(where + text);
  }
  completed = apb_op_;
  apb_state_ = ApbState::kIdle;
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
  const Expected entry = std::move(expected_.front());
  expected_.pop_front();
  ring_.push_back({entry.event.in.evnum, entry.event.in.bx, entry.event.in.bx_split, cycle_, false, entry.out.frame});
  if (ring_.size() > kRingSlots) ring_.pop_front();
  const int latency = static_cast<int>(cycle_ - entry.event.trailer_cycle);
  ++latency_[latency];
  if (first_latency_ < 0) first_latency_ = latency;
  const int reference = first_latency_;
  bool good = latency <= kLatencyLimit && latency == reference;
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
  if (latency > kLatencyLimit || latency != reference) std::cout << " latency " << latency;
  if (!first.empty()) std::cout << ", " << first;
  std::cout << "\n";
}

// READOUT

// Matching follows the ring as the frames left. Tests keep every L1A away
// from the eight oldest slots, and that outcome is not modelled.
void Bench::accept_l1a(uint32_t bx) {
  regs_.count_readout(RegModel::kReceived);
  RingEntry* match = nullptr;
  for (RingEntry& entry : ring_)
    if (entry.bx == bx && !entry.bx_split && cycle_ - entry.written < kRingAge) match = &entry;
  if (!match) {
    regs_.count_readout(RegModel::kUnmatched);
    return;
  }
  if (match->accepted) {
    regs_.count_readout(RegModel::kDuplicate);
    return;
  }
  match->accepted = true;
  regs_.count_readout(RegModel::kMatched);

  std::array<uint64_t, 21> record{};
  record[0] = match->evnum | (uint64_t{match->bx} << 24) |
              (uint64_t{regs_.readout(RegModel::kReceived) & 0xFFF} << 36) | (((match->frame[0] >> 40) & 0xFF) << 48) |
              (uint64_t{0x5A} << 56);
  for (int word = 0; word < 20; ++word) record[word + 1] = match->frame[word];
  records_.push_back(record);
}

void Bench::monitor_daq(bool rst_n, bool ready) {
  if (!rst_n) return;
  const bool valid = dut_->o_daq_tvalid;
  const uint64_t data = dut_->o_daq_tdata;
  const bool last = dut_->o_daq_tlast;
  // o_busy is judged only after the derandomizer and BUSY_THRESHOLD have been
  // still for a few cycles, because its delay is not specified.
  const bool busy = kDerandomizerEntries - records_.size() <= regs_.busy_threshold();
  if (busy) regs_.count_readout(RegModel::kBusyCycles);
  const uint32_t state = static_cast<uint32_t>(records_.size()) << 8 | regs_.busy_threshold();
  busy_still_ = state == busy_state_ ? busy_still_ + 1 : 0;
  busy_state_ = state;
  if (records_.empty() && busy_still_ >= 4 && dut_->o_busy != busy) fail_interface(busy ? "o_busy low" : "o_busy high");

  if (daq_stalled_ && (!valid || data != daq_held_data_ || last != daq_held_last_))
    fail_interface("DAQ word changes while TREADY is low");
  daq_stalled_ = valid && !ready;
  daq_held_data_ = data;
  daq_held_last_ = last;
  if (!valid || !ready) return;

  if (records_.empty()) {
    fail_interface("DAQ word with no accepted L1A");
    return;
  }
  const std::array<uint64_t, 21>& record = records_.front();
  if (data != record[record_word_] || last != (record_word_ == 20)) {
    char text[128];
    std::snprintf(text, sizeof text, "DAQ record of event %llu word %d: expected 0x%016llx%s, seen 0x%016llx%s",
                  static_cast<unsigned long long>(record[0] & 0xFFFFFF), record_word_,
                  static_cast<unsigned long long>(record[record_word_]), record_word_ == 20 ? " last" : "",
                  static_cast<unsigned long long>(data), last ? " last" : "");
    fail_interface(text);
  }
  if (++record_word_ == 21) {
    records_.pop_front();
    record_word_ = 0;
    regs_.count_readout(RegModel::kRecordsSent);
  }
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
  if (regs_.readout(RegModel::kReceived))
    std::cout << "zvj_sim: L1As " << regs_.readout(RegModel::kReceived) << ", matched "
              << regs_.readout(RegModel::kMatched) << ", unmatched " << regs_.readout(RegModel::kUnmatched)
              << ", duplicate " << regs_.readout(RegModel::kDuplicate) << ", records sent "
              << regs_.readout(RegModel::kRecordsSent) << "\n";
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

  std::cout << "zvj_sim: " << passed_ << " events passed, " << failed_ << " failed\n";
  return (failed_ || interface_failures_ || register_failures_ || passed_ == 0) ? 1 : 0;
}

}  // namespace zvj_tb
