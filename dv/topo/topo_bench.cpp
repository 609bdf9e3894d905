#include "topo_bench.h"

#include <algorithm>
#include <cstdio>
#include <iostream>
#include <sstream>

namespace topo_tb {

namespace {

const char* kPrefix = "zvj_topo_sim: ";

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

const char* list_name(int list) {
  switch (list) {
    case topo::kJet:
      return "jet";
    case topo::kEg:
      return "eg";
    case topo::kTau:
      return "tau";
    default:
      return "none";
  }
}

bool qualifies_leg(const topo::Leg& leg, const topo::Object& object) {
  return object.present && leg.list != topo::kNone && object.list == leg.list && object.rank < leg.rank &&
         object.et >= leg.et_min && object.eta >= leg.eta_min && object.eta <= leg.eta_max &&
         (!leg.iso || object.iso);
}

// The four window checks of a pair, DETA, DPHI, DR2 and MASS
std::array<bool, 4> window_checks(const topo::Algo& algo, const topo::PairQuantities& q) {
  return {algo.deta_min <= q.deta && q.deta <= algo.deta_max, algo.dphi_min <= q.dphi && q.dphi <= algo.dphi_max,
          algo.dr2_min <= q.dr2 && q.dr2 <= algo.dr2_max, algo.mass_min <= q.mass && q.mass <= algo.mass_max};
}

int dphi_of(int a, int b) {
  const int d = std::abs(a - b);
  return std::min(d, topo::kNPhi - d);
}

// Causes by cycle, for the races of counters and STICKY bits
struct Family {
  std::string name;
  const std::vector<uint64_t>* causes;
  int delay;
};

bool has_update(const std::vector<uint64_t>& causes, int delay, uint64_t cycle) {
  // An increment with cause c is made at the end of cycle c + delay - 1.
  if (cycle + 1 < uint64_t(delay)) return false;
  return std::binary_search(causes.begin(), causes.end(), cycle + 1 - uint64_t(delay));
}

}  // namespace

topo::Params build_params() {
  topo::Params params;
  params.n_jets = TOPO_N_JETS;
  params.n_egs = TOPO_N_EGS;
  params.n_taus = TOPO_N_TAUS;
  params.n_algo = TOPO_N_ALGO;
  params.n_eta = TOPO_N_ETA;
  return params;
}

// FRAME RULES

bool index_error(const topo::Params& params, const FrameContent& content) {
  for (const topo::Object& object : slots_of(params, content))
    if (object.present && (object.eta >= params.n_eta || object.phi >= topo::kNPhi)) return true;
  return false;
}

void FrameRules::reset() {
  last_open_.reset();
  open_.reset();
  refused_.reset();
}

void FrameRules::finish_refused(bool cut) {
  refused_->cut = cut;
  refused_done_.push_back(*refused_);
  refused_.reset();
}

void FrameRules::finish_open() {
  if (index_error(params_, parse(open_->beats))) open_->kinds |= kIndexError;
  finished_.push_back(std::move(*open_));
  open_.reset();
}

CycleRules FrameRules::step(uint64_t cycle, const topo::Inputs& in, const std::vector<topo::Algo>& active) {
  CycleRules result;
  if (!in.rst_n) {
    reset();
    return result;
  }
  const bool valid = in.gt_valid;
  const bool first = valid && in.gt_first;
  const bool last = valid && in.gt_last;

  // Later beats of the opened frame
  bool in_open = false;
  if (open_ && cycle > open_->first && cycle <= open_->first + 4) {
    in_open = true;
    const int beat = int(cycle - open_->first);
    open_->beats[beat] = in.gt_data;
    if (!valid) {
      open_->kinds |= valid_low_bit(beat);
    } else {
      if (first) open_->kinds |= first_inside_bit(beat);
      if (beat <= 3 && last) open_->kinds |= last_early_bit(beat);
      if (beat == 4 && !last) open_->kinds |= kLastMissing;
    }
  }
  const bool in_refused = refused_ && cycle > refused_->first && cycle <= refused_->first + 4;

  if (first) {
    if (!last_open_ || cycle - *last_open_ >= uint64_t(topo::kSpacing)) {
      if (refused_) finish_refused(in_refused);
      OpenedFrame frame;
      frame.first = cycle;
      frame.beats[0] = in.gt_data;
      frame.active = active;
      if (last) frame.kinds |= last_early_bit(0);
      open_ = std::move(frame);
      last_open_ = cycle;
      result.opened = true;
    } else {
      if (refused_) finish_refused(in_refused);
      refused_ = RefusedFrame{cycle, int(cycle - *last_open_), 1, false};
      result.refused = true;
    }
  } else if (valid) {
    if (in_refused) ++refused_->beats;
    if (!in_open && !in_refused) result.stray = true;
  }

  if (open_ && cycle == open_->first + 4) finish_open();
  if (refused_ && cycle == refused_->first + 4) finish_refused(false);
  return result;
}

// BENCH

Bench::Bench(const Options& options, VerilatedContext* context)
    : options_(options),
      params_(build_params()),
      context_(context),
      dut_(new Vzvj_topo(context)),
      model_(new topo::Block(params_)),
      rules_(params_),
      noise_(options.seed * 0x2545F4914F6CDD1Dull + 3),
      fired_(size_t(params_.n_algo), 0),
      fired_cycles_(size_t(params_.n_algo)) {
  if (!options_.known_issues.empty() && !known_.load(options_.known_issues))
    fail_interface("cannot read the known issues in " + options_.known_issues);
  define_corners();
  reset_at(0, kResetCycles);
  active_seen_ = model_->active();
}

Bench::~Bench() { dut_->final(); }

void Bench::reset_at(uint64_t start, uint64_t cycles) { resets_.push_back({start, start + cycles}); }

void Bench::beat(uint64_t cycle, const Beat& beat) {
  if (cycle < cycle_) fail_interface("beat planned for cycle " + std::to_string(cycle) + ", already past");
  stream_[cycle] = beat;
}

void Bench::frame(uint64_t first, const Frame& frame, const FrameFault& fault) {
  if (first < cycle_) fail_interface("frame planned for cycle " + std::to_string(first) + ", already past");
  for (int index = 0; index < 5; ++index) {
    Beat beat;
    beat.data = frame[index];
    beat.valid = index < fault.beats && !((fault.valid_low >> index) & 1);
    beat.first = index == 0 || ((fault.first_inside >> index) & 1);
    beat.last = (index == 4 && !fault.last_missing) || ((fault.last_early >> index) & 1);
    if (!beat.valid) {
      beat.first = noise_() & 1;
      beat.last = noise_() & 1;
    }
    stream_[first + uint64_t(index)] = beat;
  }
}

void Bench::write(uint64_t cycle, uint32_t address, uint32_t data, uint32_t strb, bool aimed) {
  ApbOp op;
  op.cycle = cycle;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strb = strb;
  op.aimed = aimed;
  apb_queue_.push_back(op);
}

void Bench::read(uint64_t cycle, uint32_t address, bool aimed) {
  ApbOp op;
  op.cycle = cycle;
  op.address = address;
  op.aimed = aimed;
  apb_queue_.push_back(op);
}

void Bench::run_to(uint64_t cycle) {
  while (cycle_ < cycle) tick();
}

void Bench::settle() {
  const uint64_t end = std::max(stream_end(), cycle_) + topo::kDecisionLatency + kLateLimit + 2;
  while (cycle_ < end || !apb_idle()) {
    if (cycle_ > end + 100000) {
      fail_interface("the APB queue never emptied");
      break;
    }
    tick();
  }
}

// ONE CYCLE

void Bench::tick() {
  const uint64_t cycle = cycle_;
  bool rst_n = true;
  for (const auto& reset : resets_)
    if (cycle >= reset.first && cycle < reset.second) rst_n = false;

  // Inputs of this cycle. Idle cycles carry random first, last and data,
  // which valid low makes meaningless.
  topo::Inputs in;
  in.rst_n = rst_n;
  const auto found = stream_.find(cycle);
  if (found != stream_.end()) {
    in.gt_valid = found->second.valid;
    in.gt_first = found->second.first;
    in.gt_last = found->second.last;
    in.gt_data = found->second.data;
    stream_.erase(found);
  } else {
    in.gt_first = noise_() & 1;
    in.gt_last = noise_() & 1;
    for (uint64_t& word : in.gt_data) word = noise_();
  }
  drive_apb(in);

  dut_->i_rst_n = rst_n;
  dut_->i_gt_valid = in.gt_valid;
  dut_->i_gt_first = in.gt_first;
  dut_->i_gt_last = in.gt_last;
  for (int word = 0; word < 8; ++word) dut_->i_gt_data[word] = uint32_t(in.gt_data[word / 2] >> (32 * (word % 2)));
  dut_->i_psel = in.psel;
  dut_->i_penable = in.penable;
  dut_->i_pwrite = in.pwrite;
  dut_->i_paddr = in.paddr;
  dut_->i_pwdata = in.pwdata;
  dut_->i_pstrb = in.pstrb;
  dut_->i_pprot = apb_phase_ == ApbPhase::kIdle ? noise_() & 7 : (apb_noise_ >> 4) & 7;
  dut_->i_clk = 0;
  dut_->eval();

  // Model and frame rules on the same inputs
  const topo::Outputs expected = model_->step(in);
  const topo::CycleEvents events = model_->events();
  const CycleRules rules = rules_.step(cycle, in, model_->active());
  check_rules(rules, events);
  if (in.gt_valid && in.gt_first) first_beats_.push_back(cycle);
  if (rules.opened) {
    ++opened_;
    opened_cycles_.push_back(cycle);
  }
  if (rules.refused) {
    ++refused_;
    refused_cycles_.push_back(cycle);
  }
  if (rules.stray) {
    reach("stray");
    ++stray_;
    stray_cycles_.push_back(cycle);
  }
  if (events.commit_taken) {
    commit_cycles_.push_back(cycle);
    set_before_commit_ = active_seen_;
    active_seen_ = model_->active();
  }
  while (!rules_.finished().empty()) {
    note_frame(rules_.finished().front());
    rules_.finished().pop_front();
  }
  while (!rules_.refused_done().empty()) {
    note_refused(rules_.refused_done().front());
    rules_.refused_done().pop_front();
  }

  monitor(rst_n, expected);
  sample_apb(rst_n, expected, in);

  context_->timeInc(1);
  dut_->i_clk = 1;
  dut_->eval();
  context_->timeInc(1);
  if (context_->gotError() && !assertion_seen_) {
    assertion_seen_ = true;
    std::string where;
    for (const auto& reset : resets_)
      if (reset.first <= cycle)
      {
        where = ", " + std::to_string(cycle - reset.first) + " cycles after the start of the reset in cycles " +
                std::to_string(reset.first) + " to " + std::to_string(reset.second - 1);
        const auto after = std::upper_bound(first_beats_.begin(), first_beats_.end(), reset.first);
        if (after != first_beats_.begin())
          where += ", " + std::to_string(reset.first - *std::prev(after)) + " cycles after a first beat";
      }
    fail_interface("assertion failed in the design at cycle " + std::to_string(cycle) + where);
  }
  was_reset_ = !rst_n;
  ++cycle_;
  if (options_.stop_at_failure && failure_counted()) {
    std::cout << kPrefix << "stopped at the first failure, cycle " << cycle << "\n";
    std::cout << kPrefix << passed_ << " events passed, " << failed_ << " failed\n";
    std::exit(1);
  }
}

// Frame rules of the bench against the model's view of the same cycle
void Bench::check_rules(const CycleRules& rules, const topo::CycleEvents& events) {
  const std::pair<const char*, std::pair<bool, bool>> checks[] = {
      {"opened", {rules.opened, events.opened}},
      {"refused", {rules.refused, events.refused}},
      {"stray", {rules.stray, events.stray}},
  };
  for (const auto& check : checks) {
    if (check.second.first == check.second.second) continue;
    ++rule_failures_;
    if (reported_++ < kMaxReports)
      std::cout << kPrefix << "cycle " << cycle_ << ": the frame rules give " << check.first << " "
                << check.second.first << ", the model " << check.second.second << "\n";
  }
}

std::string Bench::frame_name(uint64_t first) const {
  for (const Expected& entry : expected_) {
    if (entry.first != first) continue;
    std::ostringstream text;
    text << "BX " << entry.content.bx << " event " << entry.content.evnum << " (first beat at cycle " << first << ")";
    return text.str();
  }
  return "first beat at cycle " + std::to_string(first);
}

// APB MASTER

void Bench::drive_apb(topo::Inputs& in) {
  if (apb_phase_ == ApbPhase::kIdle && !apb_queue_.empty() && apb_queue_.front().cycle <= cycle_) {
    apb_current_ = ApbDone{};
    apb_current_.op = apb_queue_.front();
    apb_queue_.pop_front();
    apb_current_.setup = cycle_;
    apb_run_ = 0;
    apb_waited_ = 0;
    apb_phase_ = ApbPhase::kSetup;
    apb_noise_ = noise_();
    if (apb_current_.op.aimed && apb_current_.op.cycle != cycle_)
      fail_interface("aimed " + std::string(apb_current_.op.write ? "write of " : "read of ") +
                     register_name(params_, apb_current_.op.address) + " set up at cycle " +
                     std::to_string(cycle_) + ", aimed at " + std::to_string(apb_current_.op.cycle));
  }
  if (apb_phase_ == ApbPhase::kIdle) {
    in.psel = false;
    in.penable = false;
    in.pwrite = noise_() & 1;
    in.paddr = uint32_t(noise_() & 0xFFF);
    in.pwdata = uint32_t(noise_());
    in.pstrb = uint32_t(noise_() & 0xF);
    return;
  }
  // The ignored bits stay as drawn for the whole transfer, as APB keeps
  // every signal of a transfer stable.
  const ApbOp& op = apb_current_.op;
  in.psel = true;
  in.penable = apb_phase_ == ApbPhase::kAccess;
  in.pwrite = op.write;
  in.paddr = (op.address & 0xFFC) | uint32_t(apb_noise_ & 3);
  in.pwdata = op.write ? op.data : uint32_t(apb_noise_ >> 8);
  in.pstrb = op.write ? op.strb : 0;
}

void Bench::sample_apb(bool rst_n, const topo::Outputs& expected, const topo::Inputs& in) {
  const bool pready = dut_->o_pready;
  const bool pslverr = dut_->o_pslverr;
  const uint32_t prdata = dut_->o_prdata;
  const std::string what = apb_phase_ == ApbPhase::kIdle
                               ? std::string("no transfer")
                               : std::string(apb_current_.op.write ? "write of " : "read of ") +
                                     register_name(params_, apb_current_.op.address);

  // Against the model
  if (options_.compare) {
    std::string field;
    uint64_t want = 0, seen = 0;
    if (pready != expected.pready) {
      field = "o_pready", want = expected.pready, seen = pready;
    } else if (pslverr != expected.pslverr) {
      field = "o_pslverr", want = expected.pslverr, seen = pslverr;
    } else if (pready && in.psel && in.penable && !in.pwrite && prdata != expected.prdata) {
      field = "o_prdata", want = expected.prdata, seen = prdata;
    }
    if (!field.empty())
      fail_register("cycle " + std::to_string(cycle_) + ", " + what + ": " + field + " expected " + hex(want) +
                        " seen " + hex(seen),
                    known_.groups.count(Group::kRegisters) > 0);
  }

  // Protocol, from the specification alone
  if (!rst_n) {
    if (pready || pslverr) fail_register("o_pready or o_pslverr high in reset at cycle " + std::to_string(cycle_));
    if (apb_phase_ == ApbPhase::kAccess) {
      apb_run_ = 0;
      apb_current_.cut = true;
    }
    if (apb_phase_ == ApbPhase::kSetup) apb_phase_ = ApbPhase::kAccess;
    return;
  }
  if (apb_phase_ != ApbPhase::kAccess) {
    if (pready || pslverr)
      fail_register("o_pready or o_pslverr outside an access phase at cycle " + std::to_string(cycle_));
    if (apb_phase_ == ApbPhase::kSetup) apb_phase_ = ApbPhase::kAccess;
    return;
  }
  ++apb_run_;
  ++apb_waited_;
  if (apb_run_ == 1) apb_current_.sample = cycle_;
  const int due = apb_current_.op.write ? 1 : 3;
  if (pready != (apb_run_ == due))
    fail_register("cycle " + std::to_string(cycle_) + ", " + what + ": o_pready " + std::to_string(pready) +
                  " in access cycle " + std::to_string(apb_run_) + ", due in access cycle " + std::to_string(due));
  if (pslverr && !pready) fail_register("o_pslverr without o_pready at cycle " + std::to_string(cycle_));
  if (pready && !apb_current_.op.write) {
    const uint32_t address = apb_current_.op.address & 0xFFC;
    const std::pair<uint32_t, uint32_t> constants[] = {{topo::reg::kId, topo::reg::kIdValue},
                                                       {topo::reg::kVersion, topo::reg::kVersionValue}};
    for (const auto& constant : constants)
      if (address == constant.first && (prdata != constant.second || pslverr))
        fail_register("cycle " + std::to_string(cycle_) + ": " + register_name(params_, address) + " reads " +
                      hex(prdata) + (pslverr ? " with o_pslverr" : "") + ", specified " + hex(constant.second));
  }
  if (pready) {
    apb_current_.done = cycle_;
    apb_current_.slverr = pslverr;
    apb_current_.rdata = prdata;
    apb_current_.expected_slverr = expected.pslverr;
    apb_current_.expected_rdata = expected.prdata;
    apb_log_.push_back(apb_current_);
    apb_phase_ = ApbPhase::kIdle;
  } else if (apb_waited_ > 16) {
    fail_register(what + " set up at cycle " + std::to_string(apb_current_.setup) + " never completed");
    apb_phase_ = ApbPhase::kIdle;
  }
}

// DECISIONS

void Bench::monitor(bool rst_n, const topo::Outputs& expected) {
  if (!rst_n) {
    expected_.clear();
    if (dut_->o_dec_valid) {
      ++failed_;
      fail_interface("o_dec_valid high in reset at cycle " + std::to_string(cycle_));
    }
    return;
  }

  topo::Outputs seen;
  seen.dec_valid = dut_->o_dec_valid;
  seen.dec_bx = dut_->o_dec_bx;
  seen.dec_event = dut_->o_dec_event;
  seen.dec_flags = dut_->o_dec_flags;
  seen.dec_error = dut_->o_dec_error;
  seen.dec_algo = dut_->o_dec_algo & ((1u << params_.n_algo) - 1);

  if (expected.dec_valid) {
    for (int algo = 0; algo < params_.n_algo; ++algo) {
      if (expected.dec_error) continue;
      const bool fired = (expected.dec_algo >> algo) & 1;
      if (fired) fired_cycles_[size_t(algo)].push_back(cycle_);
      reach((fired ? "fired_" : "quiet_") + std::to_string(algo));
    }
  }
  if (seen.dec_valid || (options_.compare && expected.dec_valid)) judge_decision(seen, expected);

  // Missing decisions
  while (!expected_.empty() &&
         expected_.front().first + topo::kDecisionLatency + kLateLimit < cycle_) {
    ++failed_;
    if (reported_++ < kMaxReports)
      std::cout << kPrefix << "frame " << frame_name(expected_.front().first) << " has no decision\n";
    expected_.pop_front();
  }
}

void Bench::judge_decision(const topo::Outputs& seen, const topo::Outputs& expected) {
  struct Miss {
    const char* field;
    uint64_t want, seen;
    Group group;
    bool invariant;
  };
  std::vector<Miss> misses;
  std::string name = "no opened frame";
  bool matched = false;

  if (seen.dec_valid) {
    ++decisions_;
    for (int algo = 0; algo < params_.n_algo; ++algo)
      if ((seen.dec_algo >> algo) & 1) ++fired_[size_t(algo)];
    if (expected_.empty()) {
      misses.push_back({"o_dec_valid without an opened frame", 0, 1, Group::kHeader, true});
    } else {
      const Expected& frame = expected_.front();
      name = frame_name(frame.first);
      matched = true;
      const uint64_t latency = cycle_ - frame.first;
      ++latency_[int(latency)];
      if (latency != uint64_t(topo::kDecisionLatency))
        misses.push_back({"latency", uint64_t(topo::kDecisionLatency), latency, Group::kHeader, true});
      if (seen.dec_bx != frame.content.bx) misses.push_back({"o_dec_bx", frame.content.bx, seen.dec_bx, Group::kHeader, true});
      if (seen.dec_event != frame.content.evnum)
        misses.push_back({"o_dec_event", frame.content.evnum, seen.dec_event, Group::kHeader, true});
      if (seen.dec_flags != frame.content.flags)
        misses.push_back({"o_dec_flags", frame.content.flags, seen.dec_flags, Group::kHeader, true});
      const bool malformed = frame.kinds != 0;
      if (seen.dec_error != malformed)
        misses.push_back({"o_dec_error by the frame rules", malformed, seen.dec_error, Group::kError, true});
      if (seen.dec_error && seen.dec_algo)
        misses.push_back({"o_dec_algo of a malformed frame", 0, seen.dec_algo, Group::kAlgo, true});
    }
  }

  if (options_.compare) {
    if (seen.dec_valid != expected.dec_valid) {
      misses.push_back({"o_dec_valid", expected.dec_valid, seen.dec_valid, Group::kHeader, false});
    } else {
      if (seen.dec_bx != expected.dec_bx) misses.push_back({"o_dec_bx", expected.dec_bx, seen.dec_bx, Group::kHeader, false});
      if (seen.dec_event != expected.dec_event)
        misses.push_back({"o_dec_event", expected.dec_event, seen.dec_event, Group::kHeader, false});
      if (seen.dec_flags != expected.dec_flags)
        misses.push_back({"o_dec_flags", expected.dec_flags, seen.dec_flags, Group::kHeader, false});
      if (seen.dec_error != expected.dec_error)
        misses.push_back({"o_dec_error", expected.dec_error, seen.dec_error, Group::kError, false});
      if (seen.dec_algo != expected.dec_algo)
        misses.push_back({"o_dec_algo", expected.dec_algo, seen.dec_algo, Group::kAlgo, false});
    }
  }

  const auto shown = [](const Miss& miss, uint64_t value) {
    return std::string(miss.field) == "latency" ? std::to_string(value) : hex(value);
  };
  bool failing = false;
  for (const Miss& miss : misses) {
    if (known_.groups.count(miss.group)) {
      ++known_misses_[miss.group];
      continue;
    }
    failing = true;
    if (!first_mismatch_shown_) {
      first_mismatch_shown_ = true;
      std::cout << kPrefix << "first mismatching decision at cycle " << cycle_ << ", frame " << name << ": "
                << miss.field << " expected " << shown(miss, miss.want) << " seen " << shown(miss, miss.seen)
                << (miss.invariant ? "" : " (model)") << "\n";
    } else if (reported_++ < kMaxReports) {
      std::cout << kPrefix << "mismatch at cycle " << cycle_ << ", frame " << name << ": " << miss.field
                << " expected " << shown(miss, miss.want) << " seen " << shown(miss, miss.seen)
                << (miss.invariant ? "" : " (model)") << "\n";
    }
  }
  if (matched) expected_.pop_front();

  // A decision the model expects and the RTL does not give is counted once,
  // as missing, when its frame is judged above or below.
  if (!seen.dec_valid) {
    if (failing) ++silent_misses_;
    return;
  }
  if (failing)
    ++failed_;
  else
    ++passed_;
}

// FRAME TALLIES

void Bench::note_refused(const RefusedFrame& frame) {
  const bool complete = frame.beats == 5 && !frame.cut;
  if (frame.spacing >= 1 && frame.spacing <= 10)
    reach("refused_" + std::to_string(frame.spacing) + (complete ? "_complete" : "_short"));
  if (frame.cut && !refused_cycles_.empty()) {
    // Cut by a refused first beat inside it
    if (std::binary_search(refused_cycles_.begin(), refused_cycles_.end(), frame.first) &&
        refused_cycles_.back() > frame.first && refused_cycles_.back() <= frame.first + 4)
      reach("refused_in_refused");
  }
}

void Bench::note_frame(const OpenedFrame& frame) {
  const FrameContent content = parse(frame.beats);
  Expected entry;
  entry.first = frame.first;
  entry.content = content;
  entry.kinds = frame.kinds;
  expected_.push_back(entry);

  if (frame.malformed()) {
    ++malformed_;
    malformed_cycles_.push_back(frame.first);
  }
  if (frame.kinds & kIndexError) index_cycles_.push_back(frame.first);

  // Error kinds
  for (int beat = 1; beat <= 4; ++beat) {
    if (frame.kinds & valid_low_bit(beat)) reach("valid_low_" + std::to_string(beat));
    if (frame.kinds & first_inside_bit(beat)) reach("first_inside_" + std::to_string(beat));
  }
  for (int beat = 0; beat <= 3; ++beat)
    if (frame.kinds & last_early_bit(beat)) reach("last_early_" + std::to_string(beat));
  if (frame.kinds & kLastMissing) reach("last_missing");
  if (frame.kinds == kIndexError) reach("index_only");

  // Slots against the model's unpack
  const std::vector<topo::Object> slots = slots_of(params_, content);
  const std::vector<topo::Object> unpacked = topo::unpack(params_, frame.beats[1], frame.beats[2], frame.beats[3]);
  bool same = unpacked.size() == slots.size();
  for (size_t slot = 0; same && slot < slots.size(); ++slot) {
    const topo::Object& a = slots[slot];
    const topo::Object& b = unpacked[slot];
    same = a.present == b.present &&
           (!a.present || (a.list == b.list && a.rank == b.rank && a.et == b.et && a.eta == b.eta &&
                           a.phi == b.phi && a.iso == b.iso));
  }
  if (!same) {
    ++rule_failures_;
    if (reported_++ < kMaxReports)
      std::cout << kPrefix << "frame " << frame_name(frame.first) << ": the model's slots differ from the frame\n";
  }

  // Index corners
  bool index_bad = false;
  for (const topo::Object& object : slots) {
    if (!object.present) continue;
    if (object.eta >= params_.n_eta) reach(std::string("eta_range_") + list_name(object.list)), index_bad = true;
    if (object.phi >= topo::kNPhi) reach(std::string("phi_range_") + list_name(object.list)), index_bad = true;
  }
  if (!index_bad) {
    bool absent_bad = false, unread_bad = false;
    for (const topo::Object& object : slots)
      if (!object.present && (object.eta >= params_.n_eta || object.phi >= topo::kNPhi)) absent_bad = true;
    for (int list : {topo::kJet, topo::kEg, topo::kTau}) {
      for (int rank = list_size(params_, list); rank < FrameContent::entries(list); ++rank) {
        const Entry& item = content.entry(list, rank);
        if (item.present() && (item.eta >= params_.n_eta || item.phi >= topo::kNPhi)) unread_bad = true;
      }
    }
    if (absent_bad) reach("absent_out_of_range");
    if (unread_bad) reach("unread_out_of_range");
  }

  // Full frames
  int entries = 0;
  for (int list : {topo::kJet, topo::kEg, topo::kTau})
    for (int rank = 0; rank < FrameContent::entries(list); ++rank) entries += content.entry(list, rank).present();
  if (entries == kFrameEntries) {
    reach("all_slots");
    if (previous_first_ && frame.first - *previous_first_ == uint64_t(topo::kSpacing) && previous_full_)
      reach("all_slots_full_rate");
  }

  if (!frame.malformed()) {
    tally_pairs(slots);
    tally_legs(slots, frame.active);
    tally_windows(slots, frame.active);
  }

  // A commit whose new set decides this frame, or the one before, otherwise
  if (!commit_cycles_.empty() && commit_cycles_.back() == frame.first) {
    if (!frame.malformed() &&
        topo::judge(params_, slots, set_before_commit_) != topo::judge(params_, slots, frame.active))
      reach("commit_sharp");
    if (previous_slots_ && previous_first_ && frame.first - *previous_first_ <= 2 * uint64_t(topo::kSpacing) &&
        topo::judge(params_, *previous_slots_, set_before_commit_) !=
            topo::judge(params_, *previous_slots_, frame.active))
      reach("commit_sharp_before");
  }
  previous_first_ = frame.first;
  previous_full_ = entries == kFrameEntries;
  if (frame.malformed())
    previous_slots_.reset();
  else
    previous_slots_ = slots;
}

void Bench::tally_pairs(const std::vector<topo::Object>& slots) {
  int count = 0;
  std::array<int, 3> per_list{};
  for (const topo::Object& object : slots) {
    if (!object.present) continue;
    ++count;
    ++per_list[size_t(object.list)];
  }
  if (count == 0) reach("empty_frame");
  if (count == 1) reach("single_object");
  for (int list : {topo::kJet, topo::kEg, topo::kTau})
    if (count > 0 && per_list[size_t(list)] == 0) reach(std::string("empty_") + list_name(list));

  for (size_t i = 0; i < slots.size(); ++i) {
    const topo::Object& a = slots[i];
    if (!a.present) continue;
    for (size_t j = i + 1; j < slots.size(); ++j) {
      const topo::Object& b = slots[j];
      if (!b.present) continue;
      if ((a.phi == 0 && b.phi == topo::kNPhi - 1) || (b.phi == 0 && a.phi == topo::kNPhi - 1)) reach("phi_wrap");
      if (dphi_of(a.phi, b.phi) == topo::kNPhi / 2) reach("dphi_36");
      if (std::abs(a.eta - b.eta) == params_.n_eta - 1) reach("deta_max");
      const bool a_jet = a.list == topo::kJet, b_jet = b.list == topo::kJet;
      const bool a_sat = a.et == (a_jet ? kJetEtMax : kClusterEtMax);
      const bool b_sat = b.et == (b_jet ? kJetEtMax : kClusterEtMax);
      if (a_sat && b_sat) reach(a_jet && b_jet ? "saturated_jets" : a_jet || b_jet ? "saturated_mixed" : "saturated_clusters");
      if (a.eta == b.eta && a.phi == b.phi) reach(a.list == b.list ? "equal_same" : "equal_cross");
    }
  }
}

void Bench::tally_legs(const std::vector<topo::Object>& slots, const std::vector<topo::Algo>& set) {
  bool any = false;
  for (const topo::Object& object : slots) any |= object.present;
  if (!any) return;
  for (int index = 0; index < params_.n_algo && index < int(set.size()); ++index) {
    const topo::Algo& algo = set[size_t(index)];
    if (!algo.enable) continue;
    for (const topo::Leg* leg : {&algo.leg_a, &algo.leg_b}) {
      if (leg->list == topo::kNone) reach("list_none");
      for (const topo::Object& o : slots) {
        if (!o.present || o.list != leg->list) continue;
        const bool rank_ok = o.rank < leg->rank;
        const bool et_ok = o.et >= leg->et_min;
        const bool eta_ok = o.eta >= leg->eta_min && o.eta <= leg->eta_max;
        const bool iso_ok = !leg->iso || o.iso;
        if (rank_ok && eta_ok && iso_ok) {
          if (o.et == leg->et_min) reach("leg_et_at");
          if (o.et + 1 == leg->et_min) reach("leg_et_below");
        }
        if (rank_ok && et_ok && iso_ok) {
          if (o.eta == leg->eta_min) reach("leg_eta_min_at");
          if (o.eta + 1 == leg->eta_min) reach("leg_eta_min_below");
          if (o.eta == leg->eta_max) reach("leg_eta_max_at");
          if (o.eta == leg->eta_max + 1) reach("leg_eta_max_above");
        }
        if (et_ok && eta_ok && iso_ok) {
          if (leg->rank == 0) reach("rank_zero");
          if (leg->rank > 0 && o.rank == leg->rank - 1) reach("rank_last");
          if (o.rank == leg->rank) reach("rank_out");
        }
        if (rank_ok && et_ok && eta_ok && leg->iso)
          reach(o.list == topo::kJet ? "iso_jet" : o.iso ? "iso_pass" : "iso_fail");
      }
    }

    // Legs of one list with two ET minima
    if (algo.leg_a.list != algo.leg_b.list || algo.leg_a.et_min == algo.leg_b.et_min) continue;
    const topo::Leg& high = algo.leg_a.et_min > algo.leg_b.et_min ? algo.leg_a : algo.leg_b;
    const topo::Leg& low = algo.leg_a.et_min > algo.leg_b.et_min ? algo.leg_b : algo.leg_a;
    for (size_t i = 0; i < slots.size(); ++i) {
      for (size_t j = i + 1; j < slots.size(); ++j) {
        const topo::Object& a = slots[i];
        const topo::Object& b = slots[j];
        if (!qualifies_leg(low, a) || !qualifies_leg(low, b)) continue;
        const auto checks = window_checks(algo, topo::pair_quantities(a, b));
        if (!(checks[0] && checks[1] && checks[2] && checks[3])) continue;
        const int highs = int(qualifies_leg(high, a)) + int(qualifies_leg(high, b));
        if (highs == 1) reach("asymmetric_fire");
        if (highs == 0) reach("asymmetric_quiet");
      }
    }
  }
}

// A pair decides an algorithm alone when its legs qualify, the other three
// windows hold and no other pair meets all four. Its quantity is then
// tallied at, inside or outside the bounds of the fourth.
void Bench::tally_windows(const std::vector<topo::Object>& slots, const std::vector<topo::Algo>& set) {
  static const char* kNames[4] = {"deta", "dphi", "dr2", "mass"};
  for (int index = 0; index < params_.n_algo && index < int(set.size()); ++index) {
    const topo::Algo& algo = set[size_t(index)];
    if (!algo.enable) continue;
    struct Candidate {
      std::array<int64_t, 4> values;
      std::array<bool, 4> checks;
    };
    std::vector<Candidate> candidates;
    int meeting = 0;
    for (size_t i = 0; i < slots.size(); ++i) {
      for (size_t j = i + 1; j < slots.size(); ++j) {
        const topo::Object& a = slots[i];
        const topo::Object& b = slots[j];
        if (!a.present || !b.present) continue;
        if (!((qualifies_leg(algo.leg_a, a) && qualifies_leg(algo.leg_b, b)) ||
              (qualifies_leg(algo.leg_a, b) && qualifies_leg(algo.leg_b, a))))
          continue;
        const topo::PairQuantities q = topo::pair_quantities(a, b);
        Candidate candidate{{q.deta, q.dphi, q.dr2, int64_t(q.mass)}, window_checks(algo, q)};
        meeting += candidate.checks[0] && candidate.checks[1] && candidate.checks[2] && candidate.checks[3];
        candidates.push_back(candidate);
      }
    }
    const std::array<int64_t, 4> minima = {algo.deta_min, algo.dphi_min, algo.dr2_min, int64_t(algo.mass_min)};
    const std::array<int64_t, 4> maxima = {algo.deta_max, algo.dphi_max, algo.dr2_max, int64_t(algo.mass_max)};
    for (const Candidate& candidate : candidates) {
      const bool meets = candidate.checks[0] && candidate.checks[1] && candidate.checks[2] && candidate.checks[3];
      if (meeting - int(meets) > 0) continue;
      for (int quantity = 0; quantity < 4; ++quantity) {
        bool others = true;
        for (int other = 0; other < 4; ++other)
          if (other != quantity) others &= candidate.checks[size_t(other)];
        if (!others) continue;
        const int64_t value = candidate.values[size_t(quantity)];
        const std::string name = kNames[quantity];
        if (value == minima[size_t(quantity)]) reach(name + "_min_at");
        if (value == minima[size_t(quantity)] + 1) reach(name + "_min_inside");
        if (value + 1 == minima[size_t(quantity)]) reach(name + "_min_outside");
        if (value == maxima[size_t(quantity)]) reach(name + "_max_at");
        if (value + 1 == maxima[size_t(quantity)]) reach(name + "_max_inside");
        if (value == maxima[size_t(quantity)] + 1) reach(name + "_max_outside");
      }
    }
  }
}

// TALLIES OF THE RUN, from the APB log, the causes and the resets

void Bench::tally_log() {
  const std::vector<Family> counters = {
      {"frames", &opened_cycles_, 2},     {"refused", &refused_cycles_, 2}, {"stray", &stray_cycles_, 2},
      {"malformed", &malformed_cycles_, 6},
  };
  const std::vector<Family> bits = {
      {"malformed", &malformed_cycles_, 6}, {"refused", &refused_cycles_, 2}, {"stray", &stray_cycles_, 2},
      {"index", &index_cycles_, 6},
  };
  std::vector<Family> fired;
  for (int algo = 0; algo < params_.n_algo; ++algo) fired.push_back({"fired", &fired_cycles_[size_t(algo)], 1});

  // Counter families a read of this address sees
  const auto families_of = [&](uint32_t address) {
    std::vector<Family> families;
    if (address == topo::reg::kFrames) families.push_back(counters[0]);
    if (address == topo::reg::kRefused) families.push_back(counters[1]);
    if (address == topo::reg::kStray) families.push_back(counters[2]);
    if (address == topo::reg::kMalformed) families.push_back(counters[3]);
    if (address >= topo::reg::kFired && address < topo::reg::kFired + 4u * uint32_t(params_.n_algo))
      families.push_back(fired[(address - topo::reg::kFired) / 4]);
    if (address == topo::reg::kSticky)
      for (const Family& bit : bits) families.push_back({"sticky_" + bit.name, bit.causes, bit.delay});
    return families;
  };

  for (size_t index = 0; index < apb_log_.size(); ++index) {
    const ApbDone& done = apb_log_[index];
    const uint32_t address = done.op.address & 0xFFC;
    const std::string name = register_name(params_, address);
    const bool mapped = name.rfind("unmapped", 0) != 0;
    if (!done.op.write) {
      reach(mapped ? "read_" + name : "read_unmapped");
      if (address == topo::reg::kStatus) {
        for (uint64_t taken : commit_cycles_) {
          if (done.sample == taken + 1) reach("pending_last_high");
          if (done.sample == taken + 2) reach("pending_first_low");
        }
      }
      for (const Family& family : families_of(address)) {
        if (has_update(*family.causes, family.delay, done.sample - 1)) reach("read_seen_" + family.name);
        if (has_update(*family.causes, family.delay, done.sample)) reach("read_unseen_" + family.name);
      }
      continue;
    }

    const uint64_t w = done.done;
    if (!mapped) reach("write_unmapped");
    if (mapped && done.expected_slverr && !algo_register(params_, address) && address != topo::reg::kCommit)
      reach("write_read_only");
    if (done.op.strb != 0xF && !done.expected_slverr) reach("write_strobes");

    if (address == topo::reg::kCommit && (done.op.data & 1) && (done.op.strb & 1) && !done.expected_slverr) {
      for (uint64_t first : opened_cycles_) {
        const int64_t offset = int64_t(w) - int64_t(first);
        if (offset >= -3 && offset <= 3) reach("commit_" + std::string(offset > 0 ? "+" : "") + std::to_string(offset));
      }
      const auto taker = std::lower_bound(commit_cycles_.begin(), commit_cycles_.end(), w);
      const uint64_t until = taker == commit_cycles_.end() ? cycle_ : *taker;
      for (uint64_t refused : refused_cycles_)
        if (refused >= w && refused < until) reach("commit_refused_frame");
      if (until - w > 2 * uint64_t(topo::kSpacing)) reach("commit_waits");
      if (index > 0 && apb_log_[index - 1].op.write && algo_register(params_, apb_log_[index - 1].op.address) &&
          apb_log_[index - 1].done + 2 == w && !apb_log_[index - 1].expected_slverr)
        reach("staging_before_commit");
    }
    if (algo_register(params_, address)) {
      if (done.expected_slverr) reach("staging_locked");
      for (uint64_t taken : commit_cycles_) {
        const int64_t offset = int64_t(w) - int64_t(taken);
        if (offset >= -3 && offset <= 3) reach("staging_" + std::string(offset > 0 ? "+" : "") + std::to_string(offset));
      }
    }
    if (address == topo::reg::kControl && (done.op.data & 1) && (done.op.strb & 1)) {
      std::vector<Family> all = counters;
      all.insert(all.end(), fired.begin(), fired.end());
      for (const Family& family : all) {
        if (has_update(*family.causes, family.delay, w)) reach("clear_same_" + family.name);
        if (w > 0 && has_update(*family.causes, family.delay, w - 1)) reach("clear_before_" + family.name);
        if (has_update(*family.causes, family.delay, w + 1)) reach("clear_after_" + family.name);
      }
    }
    if (address == topo::reg::kSticky && (done.op.strb & 1)) {
      for (size_t bit = 0; bit < bits.size(); ++bit) {
        if (!((done.op.data >> bit) & 1)) continue;
        const Family& family = bits[bit];
        if (has_update(*family.causes, family.delay, w)) reach("sticky_same_" + family.name);
        if (w > 0 && has_update(*family.causes, family.delay, w - 1)) reach("sticky_before_" + family.name);
        if (has_update(*family.causes, family.delay, w + 1)) reach("sticky_after_" + family.name);
      }
    }
  }

  // Resets after the one at power-up
  for (size_t index = 1; index < resets_.size(); ++index) {
    const uint64_t start = resets_[index].first, end = resets_[index].second;
    if (start >= cycle_) continue;
    const auto after = std::upper_bound(first_beats_.begin(), first_beats_.end(), start);
    if (after != first_beats_.begin()) {
      const uint64_t offset = start - *std::prev(after);
      if (offset <= 40) reach("reset_" + std::to_string(offset));
    }
    if (std::binary_search(opened_cycles_.begin(), opened_cycles_.end(), end)) reach("reset_first_beat");
    const auto stray = std::lower_bound(stray_cycles_.begin(), stray_cycles_.end(), end);
    if (stray != stray_cycles_.end() && *stray < end + 2) reach("reset_stray");
    for (const ApbDone& done : apb_log_) {
      if (done.op.write && done.done == end) reach("reset_write");
      if (!done.op.write && done.sample == end) reach("reset_read");
      if (!done.op.write && done.cut && done.sample == end) reach("reset_cut_read");
    }
  }
}

// CORNERS

void Bench::reach(const std::string& corner, uint64_t count) {
  if (!corners_.count(corner)) {
    unknown_corners_.insert(corner);
    return;
  }
  corners_[corner] += count;
}

void Bench::define(const std::string& group, const std::vector<std::string>& corners) {
  groups_[group] = corners;
  for (const std::string& corner : corners) corners_.insert({corner, 0});
}

void Bench::define_corners() {
  // Offsets around a first beat carry their sign (commit_-1, commit_+1)
  const auto numbered = [](const std::string& stem, int low, int high, const std::string& tail = "") {
    std::vector<std::string> names;
    for (int index = low; index <= high; ++index)
      names.push_back(stem + (index > 0 && low < 0 ? "+" : "") + std::to_string(index) + tail);
    return names;
  };
  const auto join = [](std::vector<std::string> a, const std::vector<std::string>& b) {
    a.insert(a.end(), b.begin(), b.end());
    return a;
  };

  define("all_slots", {"all_slots", "all_slots_full_rate"});
  define("zvj", {"zvj_frames", "zvj_all_lists", "zvj_iso_split"});
  define("phi_wrap", {"phi_wrap"});
  define("dphi_36", {"dphi_36"});
  define("deta_max", {"deta_max"});
  define("saturated", {"saturated_jets", "saturated_mixed", "saturated_clusters"});
  define("equal_positions", {"equal_same", "equal_cross"});
  define("sparse", {"empty_frame", "single_object", "empty_jet", "empty_eg", "empty_tau"});
  std::vector<std::string> windows;
  for (const char* quantity : {"deta", "dphi", "dr2", "mass"})
    for (const char* bound : {"_min", "_max"})
      for (const char* place : {"_at", "_inside", "_outside"}) windows.push_back(std::string(quantity) + bound + place);
  define("windows", windows);
  define("legs", {"leg_et_at", "leg_et_below", "leg_eta_min_at", "leg_eta_min_below", "leg_eta_max_at",
                  "leg_eta_max_above", "rank_last", "rank_out", "rank_zero", "list_none", "iso_jet", "iso_pass",
                  "iso_fail", "asymmetric_fire", "asymmetric_quiet"});
  define("frame_errors", join(join(numbered("valid_low_", 1, 4), numbered("first_inside_", 1, 4)),
                              join(numbered("last_early_", 0, 3), {"last_missing"})));
  std::vector<std::string> index = {"phi_range_jet", "phi_range_eg", "phi_range_tau", "index_only",
                                    "absent_out_of_range", "unread_out_of_range"};
  // Eta indices of 64 and more do not fit the 6-bit field
  if (params_.n_eta < 64) index = join(index, {"eta_range_jet", "eta_range_eg", "eta_range_tau"});
  else
    for (const char* name : {"eta_range_jet", "eta_range_eg", "eta_range_tau"}) corners_.insert({name, 0});
  if (params_.n_jets == kFrameJets && params_.n_egs == kFrameEgs && params_.n_taus == kFrameTaus) {
    index.erase(std::find(index.begin(), index.end(), "unread_out_of_range"));
    corners_.insert({"unread_out_of_range", 0});
  }
  define("index_range", index);
  define("refused", join(join(numbered("refused_", 1, 10, "_complete"), numbered("refused_", 1, 10, "_short")),
                         {"refused_in_refused"}));
  define("stray", {"stray"});
  define("commit_offsets", join(numbered("commit_", -3, 3), {"commit_sharp", "commit_sharp_before"}));
  define("commit_cases", {"commit_refused_frame", "commit_waits"});
  define("staging", join(numbered("staging_", -3, 3), {"staging_locked", "staging_before_commit",
                                                       "pending_last_high", "pending_first_low"}));
  std::vector<std::string> clears, stickies, edges;
  for (const char* family : {"frames", "refused", "stray", "malformed", "fired"}) {
    clears.push_back(std::string("clear_same_") + family);
    corners_.insert({std::string("clear_before_") + family, 0});
    corners_.insert({std::string("clear_after_") + family, 0});
    edges.push_back(std::string("read_seen_") + family);
    edges.push_back(std::string("read_unseen_") + family);
  }
  for (const char* bit : {"malformed", "refused", "stray", "index"}) {
    stickies.push_back(std::string("sticky_same_") + bit);
    corners_.insert({std::string("sticky_before_") + bit, 0});
    corners_.insert({std::string("sticky_after_") + bit, 0});
    edges.push_back(std::string("read_seen_sticky_") + bit);
    edges.push_back(std::string("read_unseen_sticky_") + bit);
  }
  define("clear_races", clears);
  define("sticky_races", stickies);
  define("read_edges", edges);
  define("reset_offsets", numbered("reset_", 0, 40));
  define("reset_access", {"reset_first_beat", "reset_write", "reset_read", "reset_cut_read", "reset_stray"});
  std::vector<std::string> reads;
  for (uint32_t address : mapped_registers(params_)) reads.push_back("read_" + register_name(params_, address));
  define("register_map", join(reads, {"read_unmapped", "write_unmapped", "write_read_only", "write_strobes"}));
  std::vector<std::string> fires;
  for (int algo = 0; algo < params_.n_algo; ++algo) {
    fires.push_back("fired_" + std::to_string(algo));
    fires.push_back("quiet_" + std::to_string(algo));
  }
  define("fires", fires);
}

void Bench::report_corners() {
  std::set<std::string> shown = aimed_;
  for (const std::string& name : options_.required) shown.insert(name);
  for (const auto& group : groups_) {
    int reached = 0;
    std::vector<std::string> missing;
    for (const std::string& corner : group.second) {
      if (corners_[corner])
        ++reached;
      else
        missing.push_back(corner);
    }
    if (!shown.count(group.first) && reached == 0) continue;
    std::cout << kPrefix << "corners " << group.first << ": " << reached << " of " << group.second.size()
              << " reached";
    if (!missing.empty() && shown.count(group.first)) {
      std::cout << ", missing";
      for (const std::string& corner : missing) std::cout << " " << corner;
    }
    std::cout << "\n";
    if (!shown.count(group.first)) continue;
    std::cout << kPrefix << " ";
    int column = 0;
    for (const std::string& corner : group.second) {
      std::cout << " " << corner << " " << corners_[corner];
      if (++column % 6 == 0 && column < int(group.second.size())) std::cout << "\n" << kPrefix << " ";
    }
    std::cout << "\n";
  }
  for (const std::string& name : unknown_corners_)
    std::cout << kPrefix << "tally of an undeclared corner " << name << "\n";
}

// FAILURES

void Bench::fail_interface(const std::string& text) {
  ++interface_failures_;
  if (reported_++ < kMaxReports) std::cout << kPrefix << text << "\n";
}

void Bench::fail_register(const std::string& text, bool known) {
  if (known) {
    ++known_misses_[Group::kRegisters];
    return;
  }
  ++register_failures_;
  if (!first_register_shown_) {
    first_register_shown_ = true;
    std::cout << kPrefix << "first register mismatch: " << text << "\n";
  } else if (reported_++ < kMaxReports) {
    std::cout << kPrefix << text << "\n";
  }
}

// CLOSING REPORT

int Bench::finish() {
  while (!expected_.empty()) {
    ++failed_;
    if (reported_++ < kMaxReports)
      std::cout << kPrefix << "frame " << frame_name(expected_.front().first) << " has no decision\n";
    expected_.pop_front();
  }
  tally_log();

  // Latency, from the RTL outputs
  if (latency_.size() == 1) {
    const int latency = latency_.begin()->first;
    std::cout << kPrefix << "latency " << latency << " cycles from first beat to decision for every frame";
    if (latency != topo::kDecisionLatency) std::cout << " (specified " << topo::kDecisionLatency << ")";
    std::cout << "\n";
  } else if (!latency_.empty()) {
    std::cout << kPrefix << "latency varies from " << latency_.begin()->first << " to " << latency_.rbegin()->first
              << " cycles\n";
  }
  if (options_.latency_histogram)
    for (const auto& bin : latency_) std::cout << kPrefix << "latency " << bin.first << ": " << bin.second << " frames\n";

  std::cout << kPrefix << "frames opened " << opened_ << ", malformed " << malformed_ << ", refused " << refused_
            << ", stray " << stray_ << ", decisions " << decisions_ << ", fired";
  for (int algo = 0; algo < params_.n_algo; ++algo) std::cout << " " << fired_[size_t(algo)];
  std::cout << ", commits taken " << commit_cycles_.size() << ", APB transfers " << apb_log_.size() << "\n";

  report_corners();
  for (const std::string& name : options_.required) {
    const auto group = groups_.find(name);
    if (group != groups_.end()) {
      for (const std::string& corner : group->second)
        if (!corners_[corner]) {
          ++require_failures_;
          std::cout << kPrefix << "the run never reached " << corner << " (" << name << ")\n";
        }
    } else if (corners_.count(name)) {
      if (!corners_[name]) {
        ++require_failures_;
        std::cout << kPrefix << "the run never reached " << name << "\n";
      }
    } else {
      ++require_failures_;
      std::cout << kPrefix << "unknown corner '" << name << "' in --require\n";
    }
  }

  for (const auto& miss : known_misses_) {
    static const char* kNames[] = {"topo_header", "topo_error", "topo_algo", "topo_registers"};
    std::cout << kPrefix << "known misses in " << kNames[int(miss.first)] << ": " << miss.second << "\n";
  }
  if (silent_misses_)
    std::cout << kPrefix << silent_misses_ << " cycles with a decision of the model and none of the RTL\n";
  if (rule_failures_) std::cout << kPrefix << rule_failures_ << " frame rule failures\n";
  if (interface_failures_) std::cout << kPrefix << interface_failures_ << " interface failures\n";
  if (register_failures_) std::cout << kPrefix << register_failures_ << " register failures\n";
  if (require_failures_) std::cout << kPrefix << require_failures_ << " corner failures\n";
  if (!options_.compare)
    std::cout << kPrefix << "decisions checked for latency, order, header and frame rules, not compared with the "
                            "model (--compare)\n";
  std::cout << kPrefix << passed_ << " events passed, " << failed_ << " failed\n";
  return failure_counted() || passed_ == 0 ? 1 : 0;
}

}  // namespace topo_tb
