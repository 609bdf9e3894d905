#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <tuple>

#include "zvj_tb.h"

namespace zvj_tb {

namespace {

uint32_t lane_bits(int word) {
  const int low = 32 * word;
  if (kNPhi <= low) return 0;
  if (kNPhi >= low + 32) return 0xFFFFFFFF;
  return (1u << (kNPhi - low)) - 1;
}

uint32_t tower_mask_bits(int half) {
  const int low = 32 * half;
  if (kNEta <= low) return 0;
  if (kNEta >= low + 32) return 0xFFFFFFFF;
  return (1u << (kNEta - low)) - 1;
}

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if ((strb >> byte) & 1) mask |= 0xFFu << (8 * byte);
  return mask;
}

struct Field {
  uint32_t* value;
  uint32_t mask;
};

constexpr uint64_t kTableHistory = 1024;  // cycles

}  // namespace

// COUNTER TIMING

const char* family_name(CountFamily family) {
  static const char* const kNames[kCountFamilies] = {
      "L1A_RECEIVED", "L1A_MATCHED",  "L1A_UNMATCHED", "L1A_DUPLICATE", "L1A_TOO_OLD",   "L1A_OVERFLOW",
      "RECORDS_SENT", "BUSY_CYCLES", "EVENT_COUNT",   "HDR_ERR_COUNT", "TRL_ERR_COUNT"};
  return kNames[static_cast<int>(family)];
}

void TimedCount::add(uint64_t cause, int delay) {
  const Increment increment{cause + static_cast<uint64_t>(delay), cause, delay};
  const auto after = std::upper_bound(increments_.begin(), increments_.end(), increment.from,
                                      [](uint64_t from, const Increment& other) { return from < other.from; });
  increments_.insert(after, increment);
}

void TimedCount::clear(std::optional<uint64_t> edge) {
  if (!edge) {
    reset();
    return;
  }
  cleared_ = edge;

  // Increments the clear dropped are forgotten
  const int64_t kept = kept_from();
  const auto gone = std::find_if(increments_.begin(), increments_.end(), [&](const Increment& increment) {
    return static_cast<int64_t>(increment.from) >= kept;
  });
  increments_.erase(increments_.begin(), gone);
}

int64_t TimedCount::kept_from() const { return cleared_ ? static_cast<int64_t>(*cleared_) + 2 : INT64_MIN; }

uint64_t TimedCount::between(int64_t low, int64_t high) const {
  const auto below = [](const Increment& increment, int64_t bound) {
    return static_cast<int64_t>(increment.from) < bound;
  };
  const auto above = [](int64_t bound, const Increment& increment) {
    return bound < static_cast<int64_t>(increment.from);
  };
  const auto first = std::lower_bound(increments_.begin(), increments_.end(), low, below);
  const auto last = std::upper_bound(increments_.begin(), increments_.end(), high, above);
  return last > first ? static_cast<uint64_t>(last - first) : 0;
}

uint64_t TimedCount::seen(std::optional<uint64_t> sample) const {
  return between(kept_from(), sample ? static_cast<int64_t>(*sample) : INT64_MAX);
}

uint64_t TimedCount::updates(uint64_t sample, int first, int last, std::optional<int> delay) const {
  // An increment seen from cycle v is made at the end of cycle v - 1
  const int64_t low = std::max(static_cast<int64_t>(sample) + first + 1, kept_from());
  const int64_t high = static_cast<int64_t>(sample) + last + 1;
  if (!delay) return between(low, high);
  return static_cast<uint64_t>(std::count_if(increments_.begin(), increments_.end(), [&](const Increment& increment) {
    const int64_t from = static_cast<int64_t>(increment.from);
    return increment.delay == *delay && from >= low && from <= high;
  }));
}

std::optional<TimedCount::Increment> TimedCount::nearest(uint64_t sample) const {
  std::optional<Increment> best;
  uint64_t distance = UINT64_MAX;
  for (const Increment& increment : increments_) {
    if (static_cast<int64_t>(increment.from) < kept_from()) continue;
    const uint64_t apart = increment.from > sample ? increment.from - sample : sample - increment.from;
    if (apart < distance) {
      distance = apart;
      best = increment;
    }
  }
  return best;
}

// STICKY AND STATUS TIMING

const char* flag_cause_name(FlagCause cause) {
  static const char* const kNames[kFlagCauses] = {"STICKY.BX_SPLIT", "STICKY.LINK_ERROR from lost valid",
                                                  "STICKY.LINK_ERROR from a trailer error",
                                                  "STICKY.DERAND_OVERFLOW"};
  return kNames[static_cast<int>(cause)];
}

void TimedFlags::set(uint64_t from, FlagCause cause) {
  Change& change = changes_[from];
  change.set |= kFlagBits[static_cast<int>(cause)];
  change.causes |= 1u << static_cast<int>(cause);
}

void TimedFlags::clear(uint64_t from, uint32_t bits) { changes_[from].clear |= bits; }

// A set and a clear seen from the same cycle leave the bit set
uint32_t TimedFlags::value(uint64_t sample) const {
  uint32_t bits = base_;
  for (const auto& change : changes_) {
    if (change.first > sample) break;
    bits = (bits & ~change.second.clear) | change.second.set;
  }
  return bits;
}

void TimedFlags::forget(uint64_t before) {
  while (!changes_.empty() && changes_.begin()->first < before) {
    const Change& change = changes_.begin()->second;
    base_ = (base_ & ~change.clear) | change.set;
    changes_.erase(changes_.begin());
  }
}

// REGISTER FILE

RegModel::RegModel() { reset(); }

void RegModel::reset() {
  ctrl_ = 1;
  sticky_ = 0;
  flags_.reset();
  sticky_clears_.clear();
  jet_seed_ = 10;
  eg_seed_ = 4;
  tau_seed_ = 8;
  pu_threshold_ = 8;
  met_threshold_ = 1;
  ht_threshold_ = 40;
  busy_threshold_ = 3;
  for (int word = 0; word < 3; ++word) lane_enable_[word] = lane_bits(word);
  gain_.assign(kNEta, 0x04000400);
  tower_mask_.assign(2 * kNPhi, 0);
  eg_iso_.fill(0xFFFF);
  tau_iso_.fill(0xFFFF);
  table_writes_.clear();
  event_count_.reset();
  for (TimedCount& count : readout_) count.reset();
  hdr_err_.assign(kNPhi, TimedCount());
  trl_err_.assign(kNPhi, TimedCount());
}

void RegModel::clear_counters() {
  const std::optional<uint64_t> edge = timed_ ? std::optional<uint64_t>(now_) : std::nullopt;

  // Increments made at the clear edge itself are lost
  if (edge) {
    for (uint32_t address = reg::kEventCount; address <= reg::kTrlErrCount + 4 * (kNPhi - 1); address += 4) {
      const TimedCount* count = count_at(address);
      if (!count) continue;
      families_[static_cast<int>(family_at(address))].cleared_at_update += count->updates(now_, 0, 0);
    }
  }

  event_count_.clear(edge);
  for (TimedCount& count : readout_) count.clear(edge);
  for (TimedCount& count : hdr_err_) count.clear(edge);
  for (TimedCount& count : trl_err_) count.clear(edge);
}

void RegModel::count_event(const LinkEvent& event) {
  for (int lane = 0; lane < kNPhi; ++lane) {
    const zvj::LaneStatus& status = event.in.lane[lane];
    if (status.state == zvj::LaneState::kHeaderError) count_header_error(lane, event.open_cycle);
    if (status.state == zvj::LaneState::kLostValid)
      count_lost_valid(lane, event.open_cycle + 1 + static_cast<uint64_t>(status.lost_column));
    if (status.state == zvj::LaneState::kTrailerError) count_trailer_error(lane, event.trailer_cycle);
  }
  flag_event(event);
}

// Every frame cause is seen from the frame's trailer slot
void RegModel::flag_event(const LinkEvent& event) {
  bool lost = false;
  bool trailer = false;
  for (const zvj::LaneStatus& status : event.in.lane) {
    lost |= status.state == zvj::LaneState::kLostValid;
    trailer |= status.state == zvj::LaneState::kTrailerError;
  }
  if (event.in.bx_split) flag(FlagCause::kSplit, event.trailer_cycle);
  if (lost) flag(FlagCause::kLostValid, event.trailer_cycle);
  if (trailer) flag(FlagCause::kTrailer, event.trailer_cycle);
}

void RegModel::flag(FlagCause cause, uint64_t cycle) {
  if (timed_)
    flags_.set(cycle + static_cast<uint64_t>(flag_delay(cause)), cause);
  else
    sticky_ |= kFlagBits[static_cast<int>(cause)];
}

// STICKY AND STATUS READS

bool RegModel::status_bit(uint64_t sample, int bit) const {
  const int delay = bit ? kBusyDelay : kFrameOpenDelay;
  if (sample < status_first_ + static_cast<uint64_t>(delay)) return false;

  // A reset between the cause and the read clears the bit
  for (uint64_t cycle = sample - static_cast<uint64_t>(delay); cycle < sample; ++cycle) {
    if (cycle - status_first_ >= status_.size()) return false;
    if (status_[cycle - status_first_].reset) return false;
  }
  const StatusCycle& cause = status_[sample - static_cast<uint64_t>(delay) - status_first_];
  return bit ? cause.busy : cause.open;
}

uint32_t RegModel::status(uint64_t sample) const {
  return (status_bit(sample, 0) ? 1u : 0u) | (status_bit(sample, 1) ? 2u : 0u);
}

std::string RegModel::judge_sticky(uint64_t sample, uint32_t seen) {
  const uint32_t expected = flags_.value(sample);
  ++sticky_reads_.reads;
  if (expected != seen) {
    char text[96];
    std::snprintf(text, sizeof text, ": expected 0x%08x, seen 0x%08x (sample cycle %llu", expected, seen,
                  static_cast<unsigned long long>(sample));
    std::string error = text;
    for (const auto& change : flags_.changes()) {
      const int64_t apart = static_cast<int64_t>(change.first) - static_cast<int64_t>(sample);
      if (apart < -4 || apart > 4) continue;
      std::snprintf(text, sizeof text, ", set 0x%x clear 0x%x seen from cycle %llu", change.second.set,
                    change.second.clear, static_cast<unsigned long long>(change.first));
      error += text;
    }
    ++sticky_reads_.mismatches;
    sticky_clears_.clear();
    return error + ")";
  }

  // Sets that raise a bit, by where they fall against this read
  for (const auto& change : flags_.changes()) {
    const int64_t apart = static_cast<int64_t>(change.first) - static_cast<int64_t>(sample);
    if (apart < 0 || apart > 3 || !change.second.set) continue;
    const uint32_t before = flags_.value(change.first - 1);
    for (int index = 0; index < kFlagCauses; ++index) {
      if (!((change.second.causes >> index) & 1) || !(kFlagBits[index] & ~before)) continue;
      FlagReport& report = sticky_reports_[index];
      ++(apart == 0 ? report.at_setup : apart == 1 ? report.at_sample : report.in_wait);
    }
  }

  // W1C writes that met a set, now read back
  while (!sticky_clears_.empty() && sticky_clears_.front().first <= sample) {
    const uint64_t from = sticky_clears_.front().first;
    const uint32_t bits = sticky_clears_.front().second;
    sticky_clears_.pop_front();
    for (const auto& change : flags_.changes()) {
      const int64_t apart = static_cast<int64_t>(change.first) - static_cast<int64_t>(from);
      if (apart < -1 || apart > 1) continue;
      for (int index = 0; index < kFlagCauses; ++index) {
        if (!((change.second.causes >> index) & 1) || !(kFlagBits[index] & bits)) continue;
        FlagReport& report = sticky_reports_[index];
        ++(apart == 0 ? report.clear_same : apart > 0 ? report.clear_before : report.clear_after);
      }
    }
  }
  return std::string();
}

std::string RegModel::judge_status(uint64_t sample, uint32_t seen) {
  const uint32_t expected = status(sample);
  ++status_reads_.reads;
  if (expected != seen) {
    char text[160];
    std::snprintf(text, sizeof text, ": expected 0x%08x, seen 0x%08x (sample cycle %llu, ", expected, seen,
                  static_cast<unsigned long long>(sample));
    std::string error = text;
    for (int offset = -3; offset <= 3; ++offset)
      error += std::to_string(status(static_cast<uint64_t>(static_cast<int64_t>(sample) + offset)));
    ++status_reads_.mismatches;
    return error + " expected from 3 cycles before to 3 after)";
  }

  for (int bit = 0; bit < 2; ++bit) {
    for (uint64_t at = sample; at <= sample + 3; ++at) {
      const bool now = status_bit(at, bit);
      if (now == status_bit(at - 1, bit)) continue;
      FlagReport& report = status_reports_[2 * bit + (now ? 0 : 1)];
      ++(at == sample ? report.at_setup : at == sample + 1 ? report.at_sample : report.in_wait);
    }
  }
  return std::string();
}

std::vector<std::string> RegModel::note_cycle(uint64_t cycle, const StatusCycle& status) {
  if (status_.empty()) status_first_ = cycle;
  while (status_first_ + status_.size() < cycle) status_.push_back(StatusCycle());
  status_.push_back(status);

  // Reads are judged three cycles after their sample cycle
  std::vector<std::string> errors;
  while (!flag_reads_.empty() && flag_reads_.front().sample + 3 <= cycle) {
    const FlagRead read = flag_reads_.front();
    flag_reads_.pop_front();
    const std::string error =
        read.address == reg::kSticky ? judge_sticky(read.sample, read.seen) : judge_status(read.sample, read.seen);
    if (!error.empty()) errors.push_back(register_name(read.address) + error);
  }

  // Keep what the reads still in flight need
  while (!table_writes_.empty() && table_writes_.front().cycle + kTableHistory < cycle) table_writes_.pop_front();
  constexpr uint64_t kKept = 64;
  if (cycle > kKept) {
    flags_.forget(cycle - kKept);
    while (status_first_ + kKept < cycle) {
      status_.pop_front();
      ++status_first_;
    }
  }
  return errors;
}

// COUNTER READS

const TimedCount* RegModel::count_at(uint32_t address) const {
  if (address == reg::kEventCount) return &event_count_;
  if (address >= reg::kL1aReceived && address <= reg::kL1aLast) return &readout_[(address - reg::kL1aReceived) / 4];
  if (address >= reg::kHdrErrCount && address < reg::kHdrErrCount + 4 * kNPhi)
    return &hdr_err_[(address - reg::kHdrErrCount) / 4];
  if (address >= reg::kTrlErrCount && address < reg::kTrlErrCount + 4 * kNPhi)
    return &trl_err_[(address - reg::kTrlErrCount) / 4];
  return nullptr;
}

CountFamily RegModel::family_at(uint32_t address) const {
  if (address == reg::kEventCount) return CountFamily::kEventCount;
  if (address >= reg::kHdrErrCount && address < reg::kTrlErrCount) return CountFamily::kHeaderErrors;
  if (address >= reg::kTrlErrCount) return CountFamily::kTrailerErrors;
  return static_cast<CountFamily>((address - reg::kL1aReceived) / 4);
}

uint32_t RegModel::counter_value(CountFamily family, const TimedCount& count, std::optional<uint64_t> sample) const {
  return counter_word(family, count.seen(sample));
}

uint32_t RegModel::readout(Readout counter) const {
  return counter_value(static_cast<CountFamily>(counter), readout_[counter], std::nullopt);
}

uint32_t RegModel::event_count() const {
  return counter_value(CountFamily::kEventCount, event_count_, std::nullopt);
}

uint32_t RegModel::hdr_err(int lane) const {
  return counter_value(CountFamily::kHeaderErrors, hdr_err_[lane], std::nullopt);
}

uint32_t RegModel::trl_err(int lane) const {
  return counter_value(CountFamily::kTrailerErrors, trl_err_[lane], std::nullopt);
}

// A failed read names the increment nearest its sample cycle, which shows
// how far off the design was.
std::string RegModel::judge_count(uint32_t address, uint64_t sample, uint32_t seen) {
  const TimedCount* count = count_at(address);
  const CountFamily family = family_at(address);
  FamilyReport& report = families_[static_cast<int>(family)];
  ++report.reads;

  const uint32_t expected = counter_value(family, *count, sample);
  if (expected != seen) {
    ++report.mismatches;
    char text[96];
    std::snprintf(text, sizeof text, ": expected 0x%08x, seen 0x%08x (sample cycle %llu", expected, seen,
                  static_cast<unsigned long long>(sample));
    std::string error = text;
    if (const std::optional<TimedCount::Increment> near = count->nearest(sample)) {
      std::snprintf(text, sizeof text, ", nearest increment caused in cycle %llu and seen from cycle %llu",
                    static_cast<unsigned long long>(near->cause), static_cast<unsigned long long>(near->from));
      error += text;
    }
    return error + ")";
  }

  report.at_setup += count->updates(sample, -1, -1) > 0;
  report.at_sample += count->updates(sample, 0, 0) > 0;
  report.in_wait += count->updates(sample, 1, 2) > 0;
  if (family == CountFamily::kHeaderErrors) {
    report.lost_valid_at_setup += count->updates(sample, -1, -1, kLostValidDelay) > 0;
    report.lost_valid_at_sample += count->updates(sample, 0, 0, kLostValidDelay) > 0;
  }
  return std::string();
}

std::optional<uint32_t> RegModel::read_value(uint32_t address, bool& mapped, bool& read_only) const {
  mapped = true;
  read_only = true;
  switch (address) {
    case reg::kId:
      return reg::kIdValue;
    case reg::kVersion:
      return reg::kVersionValue;
    case reg::kStatus:
      return timed_ ? status(now_) : untimed_busy_ ? 2 : 0;
    default:
      break;
  }
  if (const TimedCount* count = count_at(address)) {
    return counter_value(family_at(address), *count, std::nullopt);
  }

  read_only = false;
  switch (address) {
    case reg::kCtrl:
      return ctrl_ & 1;
    case reg::kSticky:
      return sticky();
    case reg::kJetSeed:
      return jet_seed_;
    case reg::kEgSeed:
      return eg_seed_;
    case reg::kTauSeed:
      return tau_seed_;
    case reg::kPuThreshold:
      return pu_threshold_;
    case reg::kMetThreshold:
      return met_threshold_;
    case reg::kHtThreshold:
      return ht_threshold_;
    case reg::kBusyThreshold:
      return busy_threshold_;
    default:
      break;
  }
  if (address >= reg::kLaneEnable && address < reg::kLaneEnable + 12)
    return lane_enable_[(address - reg::kLaneEnable) / 4];
  if (address >= reg::kGain && address < reg::kGain + 4 * kNEta) return gain_[(address - reg::kGain) / 4];
  if (address >= reg::kTowerMask && address < reg::kTowerMask + 8 * kNPhi)
    return tower_mask_[(address - reg::kTowerMask) / 4];
  if (address >= reg::kEgIsoLut && address < reg::kEgIsoLut + 512) return eg_iso_[(address - reg::kEgIsoLut) / 4];
  if (address >= reg::kTauIsoLut && address < reg::kTauIsoLut + 512)
    return tau_iso_[(address - reg::kTauIsoLut) / 4];

  mapped = false;
  return 0;
}

ApbExpect RegModel::expect(bool write, uint32_t address) const {
  ApbExpect result;
  bool mapped = false;
  bool read_only = false;
  const std::optional<uint32_t> value = read_value(address, mapped, read_only);
  result.slverr = !mapped || (write && read_only);
  if (!write) result.rdata = *result.slverr ? 0 : value;
  return result;
}

void RegModel::write(uint32_t address, uint32_t data, uint32_t strb) {
  bool mapped = false;
  bool read_only = false;
  const std::optional<uint32_t> old = read_value(address, mapped, read_only);
  if (!mapped || read_only) return;
  const uint32_t bytes = strobe_mask(strb);
  const uint32_t merged = (*old & ~bytes) | (data & bytes);

  if (address == reg::kCtrl) {
    ctrl_ = merged & 1;
    if (data & bytes & 2) clear_counters();
    return;
  }
  if (address == reg::kSticky) {
    const uint32_t bits = data & bytes & 7;
    if (timed_) {
      flags_.clear(now_ + 1, bits);
      sticky_clears_.push_back({now_ + 1, bits});
    } else {
      sticky_ &= ~bits;
    }
    return;
  }

  Field field{nullptr, 0};
  switch (address) {
    case reg::kJetSeed:
      field = {&jet_seed_, 0x3FF};
      break;
    case reg::kEgSeed:
      field = {&eg_seed_, 0x1FF};
      break;
    case reg::kTauSeed:
      field = {&tau_seed_, 0x3FF};
      break;
    case reg::kPuThreshold:
      field = {&pu_threshold_, 0x3FF};
      break;
    case reg::kMetThreshold:
      field = {&met_threshold_, 0x3FF};
      break;
    case reg::kHtThreshold:
      field = {&ht_threshold_, 0xFFFF};
      break;
    case reg::kBusyThreshold:
      field = {&busy_threshold_, 0xF};
      break;
    default:
      break;
  }
  if (address >= reg::kLaneEnable && address < reg::kLaneEnable + 12) {
    const int word = (address - reg::kLaneEnable) / 4;
    field = {&lane_enable_[word], lane_bits(word)};
  } else if (address >= reg::kGain && address < reg::kTowerMask) {
    field = {&gain_[(address - reg::kGain) / 4], 0x0FFF0FFF};
  } else if (address >= reg::kTowerMask && address < reg::kHdrErrCount) {
    const uint32_t index = (address - reg::kTowerMask) / 4;
    field = {&tower_mask_[index], tower_mask_bits(index & 1)};
  } else if (address >= reg::kEgIsoLut && address < reg::kTauIsoLut) {
    field = {&eg_iso_[(address - reg::kEgIsoLut) / 4], 0xFFFF};
  } else if (address >= reg::kTauIsoLut) {
    field = {&tau_iso_[(address - reg::kTauIsoLut) / 4], 0xFFFF};
  }
  if (!field.value) return;
  *field.value = merged & field.mask;
  if (timed_ && table_kind(address)) table_writes_.push_back({now_, address, *old, *field.value});
}

zvj::Thresholds RegModel::thresholds() const {
  zvj::Thresholds thr;
  thr.jet_seed = jet_seed_;
  thr.eg_seed = eg_seed_;
  thr.tau_seed = tau_seed_;
  thr.pu_threshold = pu_threshold_;
  thr.met_threshold = met_threshold_;
  thr.ht_threshold = ht_threshold_;
  return thr;
}

zvj::Tables RegModel::tables() const {
  zvj::Tables tab;
  tab.reset(kNEta, kNPhi);
  for (int eta = 0; eta < kNEta; ++eta) {
    tab.gain_em[eta] = static_cast<uint16_t>(gain_[eta] & 0xFFF);
    tab.gain_had[eta] = static_cast<uint16_t>((gain_[eta] >> 16) & 0xFFF);
  }
  for (int lane = 0; lane < kNPhi; ++lane)
    tab.tower_mask[lane] = tower_mask_[2 * lane] | (uint64_t{tower_mask_[2 * lane + 1]} << 32);
  for (int index = 0; index < 128; ++index) {
    tab.eg_iso_lut[index / 16][index % 16] = static_cast<uint16_t>(eg_iso_[index]);
    tab.tau_iso_lut[index / 16][index % 16] = static_cast<uint16_t>(tau_iso_[index]);
  }
  return tab;
}

zvj::Tables RegModel::tables_at(uint64_t last) const {
  zvj::Tables tab = tables();
  for (auto write = table_writes_.rbegin(); write != table_writes_.rend() && write->cycle > last; ++write)
    put_table_word(tab, write->address, write->before);
  return tab;
}

bool RegModel::tables_written(uint64_t first, uint64_t last) const {
  return std::any_of(table_writes_.begin(), table_writes_.end(),
                     [&](const TableWrite& write) { return write.cycle >= first && write.cycle <= last; });
}

const RegModel::TableWrite* RegModel::table_write(uint32_t address, uint64_t cycle) const {
  for (const TableWrite& write : table_writes_)
    if (write.address == address && write.cycle == cycle) return &write;
  return nullptr;
}

// TABLES

std::optional<TableKind> table_kind(uint32_t address) {
  if (address >= reg::kGain && address < reg::kGain + 4 * kNEta) return TableKind::kGain;
  if (address >= reg::kTowerMask && address < reg::kTowerMask + 8 * kNPhi) return TableKind::kTowerMask;
  if (address >= reg::kEgIsoLut && address < reg::kEgIsoLut + 512) return TableKind::kEgIso;
  if (address >= reg::kTauIsoLut && address < reg::kTauIsoLut + 512) return TableKind::kTauIso;
  return std::nullopt;
}

const char* table_name(TableKind kind) {
  static const char* const kNames[kTableKinds] = {"GAIN", "TOWER_MASK", "EG_ISO_LUT", "TAU_ISO_LUT"};
  return kNames[static_cast<int>(kind)];
}

void put_table_word(zvj::Tables& tab, uint32_t address, uint32_t value) {
  const std::optional<TableKind> kind = table_kind(address);
  if (!kind) return;
  switch (*kind) {
    case TableKind::kGain: {
      const uint32_t eta = (address - reg::kGain) / 4;
      tab.gain_em[eta] = static_cast<uint16_t>(value & 0xFFF);
      tab.gain_had[eta] = static_cast<uint16_t>((value >> 16) & 0xFFF);
      break;
    }
    case TableKind::kTowerMask: {
      const uint32_t word = (address - reg::kTowerMask) / 4;
      const int shift = 32 * static_cast<int>(word % 2);
      uint64_t& mask = tab.tower_mask[word / 2];
      mask = (mask & ~(uint64_t{0xFFFFFFFF} << shift)) | (uint64_t{value} << shift);
      break;
    }
    case TableKind::kEgIso: {
      const uint32_t index = (address - reg::kEgIsoLut) / 4;
      tab.eg_iso_lut[index / 16][index % 16] = static_cast<uint16_t>(value);
      break;
    }
    case TableKind::kTauIso: {
      const uint32_t index = (address - reg::kTauIsoLut) / 4;
      tab.tau_iso_lut[index / 16][index % 16] = static_cast<uint16_t>(value);
      break;
    }
  }
}

// REGISTER NAMES

bool register_address(const std::string& name, uint32_t& address, int& table_words) {
  static const std::map<std::string, uint32_t> kSingle = {
      {"ID", reg::kId},
      {"CTRL", reg::kCtrl},
      {"STATUS", reg::kStatus},
      {"STICKY", reg::kSticky},
      {"JET_SEED", reg::kJetSeed},
      {"EG_SEED", reg::kEgSeed},
      {"TAU_SEED", reg::kTauSeed},
      {"PU_THRESHOLD", reg::kPuThreshold},
      {"MET_THRESHOLD", reg::kMetThreshold},
      {"HT_THRESHOLD", reg::kHtThreshold},
      {"BUSY_THRESHOLD", reg::kBusyThreshold},
      {"EVENT_COUNT", reg::kEventCount},
      {"LANE_ENABLE0", reg::kLaneEnable},
      {"LANE_ENABLE1", reg::kLaneEnable + 4},
      {"LANE_ENABLE2", reg::kLaneEnable + 8},
      {"VERSION", reg::kVersion},
      {"L1A_RECEIVED", 0x040},
      {"L1A_MATCHED", 0x044},
      {"L1A_UNMATCHED", 0x048},
      {"L1A_DUPLICATE", 0x04C},
      {"L1A_TOO_OLD", 0x050},
      {"L1A_OVERFLOW", 0x054},
      {"RECORDS_SENT", 0x058},
      {"BUSY_CYCLES", 0x05C},
  };
  static const std::map<std::string, std::pair<uint32_t, int>> kTables = {
      {"GAIN", {reg::kGain, kNEta}},
      {"TOWER_MASK", {reg::kTowerMask, 2 * kNPhi}},
      {"HDR_ERR_COUNT", {reg::kHdrErrCount, kNPhi}},
      {"TRL_ERR_COUNT", {reg::kTrlErrCount, kNPhi}},
      {"EG_ISO_LUT", {reg::kEgIsoLut, 128}},
      {"TAU_ISO_LUT", {reg::kTauIsoLut, 128}},
  };

  const auto single = kSingle.find(name);
  if (single != kSingle.end()) {
    address = single->second;
    table_words = 1;
    return true;
  }

  // NAME or NAME[index], index in words from the table base
  const size_t bracket = name.find('[');
  const auto table = kTables.find(name.substr(0, bracket));
  if (table == kTables.end()) return false;
  address = table->second.first;
  table_words = table->second.second;
  if (bracket != std::string::npos) {
    const int index = std::atoi(name.c_str() + bracket + 1);
    if (index < 0 || index >= table_words) return false;
    address += 4 * index;
    table_words = 1;
  }
  return true;
}

std::string register_name(uint32_t address) {
  static const std::vector<std::pair<uint32_t, std::string>> kNames = {
      {0x000, "ID"},
      {0x004, "CTRL"},
      {0x008, "STATUS"},
      {0x00C, "STICKY"},
      {0x010, "JET_SEED"},
      {0x014, "EG_SEED"},
      {0x018, "TAU_SEED"},
      {0x01C, "PU_THRESHOLD"},
      {0x020, "MET_THRESHOLD"},
      {0x024, "HT_THRESHOLD"},
      {0x028, "BUSY_THRESHOLD"},
      {0x02C, "EVENT_COUNT"},
      {0x030, "LANE_ENABLE0"},
      {0x034, "LANE_ENABLE1"},
      {0x038, "LANE_ENABLE2"},
      {0x03C, "VERSION"},
      {0x040, "L1A_RECEIVED"},
      {0x044, "L1A_MATCHED"},
      {0x048, "L1A_UNMATCHED"},
      {0x04C, "L1A_DUPLICATE"},
      {0x050, "L1A_TOO_OLD"},
      {0x054, "L1A_OVERFLOW"},
      {0x058, "RECORDS_SENT"},
      {0x05C, "BUSY_CYCLES"},
  };
  static const std::vector<std::tuple<uint32_t, uint32_t, std::string>> kTables = {
      {reg::kGain, kNEta, "GAIN"},
      {reg::kTowerMask, 2 * kNPhi, "TOWER_MASK"},
      {reg::kHdrErrCount, kNPhi, "HDR_ERR_COUNT"},
      {reg::kTrlErrCount, kNPhi, "TRL_ERR_COUNT"},
      {reg::kEgIsoLut, 128, "EG_ISO_LUT"},
      {reg::kTauIsoLut, 128, "TAU_ISO_LUT"},
  };
  char text[48];
  for (const auto& name : kNames)
    if (name.first == address) return name.second;
  for (const auto& table : kTables) {
    const uint32_t base = std::get<0>(table);
    if (address >= base && address < base + 4 * std::get<1>(table)) {
      std::snprintf(text, sizeof text, "%s[%u]", std::get<2>(table).c_str(), (address - base) / 4);
      return text;
    }
  }
  std::snprintf(text, sizeof text, "0x%03x", address);
  return text;
}

// KNOWN ISSUES

bool KnownIssues::load(const std::string& path) {
  static const std::map<std::string, Group> kNames = {
      {"header", Group::kHeader}, {"jet", Group::kJet},   {"eg", Group::kEg},
      {"tau", Group::kTau},       {"sums", Group::kSums}, {"unused", Group::kUnused},
  };
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream words(line);
    std::string kind, name;
    if (!(words >> kind >> name) || kind != "field") continue;
    const auto group = kNames.find(name);
    if (group == kNames.end()) {
      std::cerr << "zvj_sim: unknown field group '" << name << "' in " << path << "\n";
      return false;
    }
    fields.insert(group->second);
  }
  return true;
}

}  // namespace zvj_tb
