#include "topo_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <map>
#include <memory>
#include <stdexcept>

namespace topo {

namespace {

constexpr double kPi = 3.14159265358979323846;

// TABLES AND MASS CODE
constexpr int kCoshEntries = 64;
constexpr int kCosEntries = kNPhi / 2 + 1;
constexpr int kTableFrac = 18;
constexpr int kMantissaBits = 16;
constexpr int kMassFrac = 10;

// FRAME LAYOUT, bit of the list field L
constexpr int kFrameJets = 12;
constexpr int kFrameEgs = 8;
constexpr int kFrameTaus = 8;
constexpr int kJetBits = 30;
constexpr int kClusterBits = 25;
constexpr int kEgBase = 360;
constexpr int kTauBase = 560;
constexpr uint32_t kClusterSat = 0x3FF;

// REGISTERS
constexpr uint32_t kAddressMask = 0xFFC;
constexpr uint32_t kAlgoStride = 0x20;
constexpr int kAlgoWords = 8;
constexpr uint32_t kAlgoWordMask[kAlgoWords] = {0x00000001, 0x3F3F01F3, 0x0000FFFF, 0x3F3F01F3,
                                                0x0000FFFF, 0x3F3F3F3F, 0x1FFF1FFF, 0xFFFFFFFF};
constexpr uint32_t kStickyMalformed = 1u << 0;
constexpr uint32_t kStickyRefused = 1u << 1;
constexpr uint32_t kStickyStray = 1u << 2;
constexpr uint32_t kStickyIndex = 1u << 3;
constexpr uint32_t kStickyMask = 0xF;
constexpr uint32_t kCounterMax = 0xFFFFFFFFu;

// counter slots
constexpr int kFramesCount = 0;
constexpr int kMalformedCount = 1;
constexpr int kRefusedCount = 2;
constexpr int kStrayCount = 3;
constexpr int kFiredCount = 4;  // + a
constexpr int kCounters = kFiredCount + 8;

// delays d of the update table
constexpr int kFramesDelay = 2;
constexpr int kRefusedDelay = 2;
constexpr int kStrayDelay = 2;
constexpr int kMalformedDelay = 6;
constexpr int kFiredDelay = 1;

// APB
constexpr int kReadAccessCycles = 3;

int floor_log2(uint64_t value) {
  int bits = -1;
  while (value) {
    value >>= 1;
    ++bits;
  }
  return bits;
}

uint64_t mantissa(uint64_t value, int exponent) {
  const int top = kMantissaBits - 1;
  return exponent >= top ? value >> (exponent - top) : value << (top - exponent);
}

struct Tables {
  std::array<int64_t, kCoshEntries> cosh{};
  std::array<int64_t, kCosEntries> cos{};
  Tables() {
    const double scale = std::ldexp(1.0, kTableFrac);
    for (int k = 0; k < kCoshEntries; ++k) cosh[k] = int64_t(std::floor(std::cosh(0.087 * k) * scale + 0.5));
    for (int k = 0; k < kCosEntries; ++k)
      cos[k] = int64_t(std::floor(std::cos(2.0 * kPi * k / 72.0) * scale + 0.5));
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

// List field L of beats 1 to 3, L[64w+63:64w] in word w.
using ListField = std::array<uint64_t, 12>;

uint32_t bits_of(const ListField& list, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= uint32_t((list[bit / 64] >> (bit % 64)) & 1) << i;
  }
  return value;
}

Object jet_object(const ListField& list, int k) {
  const uint32_t word = bits_of(list, kJetBits * k, kJetBits);
  Object object;
  object.list = kJet;
  object.rank = k;
  object.et = word & 0xFFFF;
  object.present = object.et != 0;
  if (!object.present) return object;
  object.eta = int((word >> 16) & 0x3F);
  object.phi = int((word >> 22) & 0x7F);
  object.sat = (word >> 29) & 1;
  return object;
}

Object cluster_object(const ListField& list, int base, int list_code, int k) {
  const uint32_t word = bits_of(list, base + kClusterBits * k, kClusterBits);
  Object object;
  object.list = list_code;
  object.rank = k;
  object.et = word & 0x3FF;
  object.present = object.et != 0;
  if (!object.present) return object;
  object.eta = int((word >> 10) & 0x3F);
  object.phi = int((word >> 16) & 0x7F);
  object.iso = (word >> 23) & 1;
  object.fg = (word >> 24) & 1;
  object.sat = object.et == kClusterSat;
  return object;
}

uint32_t bits(uint32_t word, int lsb, int width) { return (word >> lsb) & ((1u << width) - 1); }

Leg leg_of(uint32_t word, uint32_t et_word) {
  Leg leg;
  leg.list = int(bits(word, 0, 2));
  leg.rank = int(bits(word, 4, 4));
  leg.iso = bits(word, 8, 1);
  leg.eta_min = int(bits(word, 16, 6));
  leg.eta_max = int(bits(word, 24, 6));
  leg.et_min = bits(et_word, 0, 16);
  return leg;
}

uint32_t leg_word(const Leg& leg) {
  return (uint32_t(leg.list) & 0x3) | (uint32_t(leg.rank) & 0xF) << 4 | uint32_t(leg.iso) << 8 |
         (uint32_t(leg.eta_min) & 0x3F) << 16 | (uint32_t(leg.eta_max) & 0x3F) << 24;
}

using AlgoWords = std::array<uint32_t, kAlgoWords>;

Algo algo_of(const AlgoWords& words) {
  Algo algo;
  algo.enable = words[0] & 1;
  algo.leg_a = leg_of(words[1], words[2]);
  algo.leg_b = leg_of(words[3], words[4]);
  algo.deta_min = int(bits(words[5], 0, 6));
  algo.deta_max = int(bits(words[5], 8, 6));
  algo.dphi_min = int(bits(words[5], 16, 6));
  algo.dphi_max = int(bits(words[5], 24, 6));
  algo.dr2_min = int(bits(words[6], 0, 13));
  algo.dr2_max = int(bits(words[6], 16, 13));
  algo.mass_min = bits(words[7], 0, 16);
  algo.mass_max = words[7] >> 16;
  return algo;
}

AlgoWords words_of(const Algo& algo) {
  AlgoWords words{};
  words[0] = algo.enable ? 1 : 0;
  words[1] = leg_word(algo.leg_a);
  words[2] = algo.leg_a.et_min & 0xFFFF;
  words[3] = leg_word(algo.leg_b);
  words[4] = algo.leg_b.et_min & 0xFFFF;
  words[5] = (uint32_t(algo.deta_min) & 0x3F) | (uint32_t(algo.deta_max) & 0x3F) << 8 |
             (uint32_t(algo.dphi_min) & 0x3F) << 16 | (uint32_t(algo.dphi_max) & 0x3F) << 24;
  words[6] = (uint32_t(algo.dr2_min) & 0x1FFF) | (uint32_t(algo.dr2_max) & 0x1FFF) << 16;
  words[7] = (algo.mass_min & 0xFFFF) | (algo.mass_max & 0xFFFF) << 16;
  return words;
}

uint32_t strobe_mask(uint32_t strobes) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane)
    if ((strobes >> lane) & 1) mask |= 0xFFu << (8 * lane);
  return mask;
}

bool meets_windows(const Algo& algo, const PairQuantities& pair) {
  return algo.deta_min <= pair.deta && pair.deta <= algo.deta_max && algo.dphi_min <= pair.dphi &&
         pair.dphi <= algo.dphi_max && algo.dr2_min <= pair.dr2 && pair.dr2 <= algo.dr2_max &&
         algo.mass_min <= pair.mass && pair.mass <= algo.mass_max;
}

void check_params(const Params& params) {
  const bool legal = params.n_jets >= 1 && params.n_jets <= kFrameJets && params.n_egs >= 1 &&
                     params.n_egs <= kFrameEgs && params.n_taus >= 1 && params.n_taus <= kFrameTaus &&
                     params.n_algo >= 1 && params.n_algo <= 8 && params.n_eta >= 1 && params.n_eta <= 64;
  if (!legal) throw std::invalid_argument("topo::Params out of the legal range");
}

}  // namespace

// PAIR ARITHMETIC
int64_t cosh_entry(int k) {
  if (k < 0 || k >= kCoshEntries) throw std::out_of_range("cosh_entry");
  return tables().cosh[k];
}

int64_t cos_entry(int k) {
  if (k < 0 || k >= kCosEntries) throw std::out_of_range("cos_entry");
  return tables().cos[k];
}

uint32_t mass_code(uint32_t et_a, uint32_t et_b, int deta, int dphi) {
  const uint64_t product = uint64_t(et_a & 0xFFFF) * (et_b & 0xFFFF);
  const int64_t difference = cosh_entry(deta) - cos_entry(dphi);
  if (difference < 0) throw std::logic_error("mass_code: negative table difference");
  if (product == 0 || difference == 0) return 0;

  const int p = floor_log2(product);
  const int q = floor_log2(uint64_t(difference));
  const uint64_t result = mantissa(product, p) * mantissa(uint64_t(difference), q);
  const int r = int((result >> 31) & 1);
  const uint32_t fraction = uint32_t(r ? (result >> 21) & 0x3FF : (result >> 20) & 0x3FF);
  return uint32_t(p + q + r) << kMassFrac | fraction;
}

double mass_code_gev2(uint32_t code) {
  if (code == 0) return 0.0;
  const int exponent = int(code >> kMassFrac);
  const double fraction = double(code & 0x3FF) / 1024.0;
  return std::ldexp(1.0 + fraction, exponent - 19);
}

PairQuantities pair_quantities(const Object& a, const Object& b) {
  PairQuantities pair;
  pair.deta = std::abs(a.eta - b.eta);
  const int d = std::abs(a.phi - b.phi);
  pair.dphi = std::min(d, kNPhi - d);
  pair.dr2 = pair.deta * pair.deta + pair.dphi * pair.dphi;
  pair.mass = mass_code(a.et, b.et, pair.deta, pair.dphi);
  return pair;
}

// EVENT LEVEL
std::vector<Object> unpack(const Params& params, const BeatData& beat1, const BeatData& beat2,
                           const BeatData& beat3) {
  ListField list{};
  for (int w = 0; w < 4; ++w) {
    list[w] = beat1[w];
    list[4 + w] = beat2[w];
    list[8 + w] = beat3[w];
  }

  std::vector<Object> objects;
  objects.reserve(size_t(params.slots()));
  for (int k = 0; k < params.n_jets; ++k) objects.push_back(jet_object(list, k));
  for (int k = 0; k < params.n_egs; ++k) objects.push_back(cluster_object(list, kEgBase, kEg, k));
  for (int k = 0; k < params.n_taus; ++k) objects.push_back(cluster_object(list, kTauBase, kTau, k));
  return objects;
}

bool index_out_of_range(const Params& params, const std::vector<Object>& objects) {
  for (const Object& object : objects)
    if (object.present && (object.eta >= params.n_eta || object.phi >= kNPhi)) return true;
  return false;
}

bool qualifies(const Leg& leg, const Object& object) {
  if (!object.present || leg.list == kNone || object.list != leg.list) return false;
  if (object.rank >= leg.rank) return false;
  if (object.et < leg.et_min) return false;
  if (object.eta < leg.eta_min || object.eta > leg.eta_max) return false;
  return !leg.iso || object.iso;
}

uint32_t judge(const Params& params, const std::vector<Object>& objects, const std::vector<Algo>& set) {
  const int n_algo = std::min<int>(params.n_algo, int(set.size()));
  uint32_t fired = 0;
  for (size_t i = 0; i < objects.size(); ++i) {
    if (!objects[i].present) continue;
    for (size_t j = i + 1; j < objects.size(); ++j) {
      if (!objects[j].present) continue;
      const PairQuantities pair = pair_quantities(objects[i], objects[j]);
      for (int a = 0; a < n_algo; ++a) {
        const Algo& algo = set[size_t(a)];
        if (!algo.enable || ((fired >> a) & 1)) continue;
        const bool legs = (qualifies(algo.leg_a, objects[i]) && qualifies(algo.leg_b, objects[j])) ||
                          (qualifies(algo.leg_a, objects[j]) && qualifies(algo.leg_b, objects[i]));
        if (legs && meets_windows(algo, pair)) fired |= 1u << a;
      }
    }
  }
  return fired;
}

Header header_of(const BeatData& beat0) {
  Header header;
  header.bx = uint32_t(beat0[0] & 0xFFF);
  header.evnum = uint32_t((beat0[0] >> 16) & 0xFFFFFF);
  header.flags = uint32_t((beat0[0] >> 40) & 0x1F);
  return header;
}

std::vector<std::pair<uint32_t, uint32_t>> algo_writes(int index, const Algo& algo) {
  const AlgoWords words = words_of(algo);
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (int w = 0; w < kAlgoWords; ++w)
    writes.emplace_back(reg::kAlgo + kAlgoStride * uint32_t(index) + 4 * uint32_t(w), words[size_t(w)]);
  return writes;
}

// CYCLE LEVEL
namespace {

// Counter increments and STICKY sets made at the end of one cycle.
struct Update {
  std::array<uint32_t, kCounters> increments{};
  uint32_t sticky_set = 0;
};

struct Decision {
  int64_t cycle = 0;
  Header header;
  bool error = false;
  uint32_t algo = 0;
};

struct OpenFrame {
  int64_t first = 0;
  std::array<BeatData, 5> beats{};
  bool malformed = false;
  std::vector<Algo> set;
};

struct WriteEffect {
  bool clear = false;
  uint32_t sticky_clear = 0;
  bool commit = false;
};

}  // namespace

struct Block::State {
  int64_t cycle = 0;

  // settings
  std::vector<AlgoWords> staged_words;
  std::vector<Algo> staged;
  std::vector<Algo> active;
  std::vector<Algo> commit_set;
  bool commit_waiting = false;  // accepted, no frame has taken it yet
  bool pending = false;         // STATUS.PENDING as held in the cycle
  int64_t pending_clear = -1;   // PENDING drops at the end of this cycle

  // counters and sticky bits
  std::array<uint32_t, kCounters> counters{};
  uint32_t sticky = 0;
  std::map<int64_t, Update> updates;

  // APB read in progress
  int read_access = 0;
  uint32_t read_data = 0;
  bool read_error = false;

  // frames
  bool opened_since_reset = false;
  int64_t last_open = 0;
  int64_t refused_end = -1;  // last cycle of the refused frame
  std::unique_ptr<OpenFrame> frame;
  std::deque<Decision> decisions;

  void reset(const Params& params) {
    staged_words.assign(size_t(params.n_algo), AlgoWords{});
    staged.assign(size_t(params.n_algo), Algo{});
    active = staged;
    commit_set = staged;
    commit_waiting = false;
    pending = false;
    pending_clear = -1;
    counters.fill(0);
    sticky = 0;
    updates.clear();
    read_access = 0;
    read_data = 0;
    read_error = false;
    opened_since_reset = false;
    last_open = 0;
    refused_end = -1;
    frame.reset();
    decisions.clear();
  }

  Update& at_end_of(int64_t when) { return updates[when]; }

  // Register word held now, and whether the address is mapped.
  uint32_t read_word(const Params& params, uint32_t address, bool& mapped) const {
    const uint32_t offset = address & kAddressMask;
    mapped = true;
    switch (offset) {
      case reg::kId:
        return reg::kIdValue;
      case reg::kVersion:
        return reg::kVersionValue;
      case reg::kControl:
      case reg::kCommit:
        return 0;
      case reg::kStatus:
        return pending ? 1 : 0;
      case reg::kSticky:
        return sticky;
      case reg::kFrames:
        return counters[kFramesCount];
      case reg::kMalformed:
        return counters[kMalformedCount];
      case reg::kRefused:
        return counters[kRefusedCount];
      case reg::kStray:
        return counters[kStrayCount];
      default:
        break;
    }
    if (offset >= reg::kFired && offset < reg::kFired + 4 * uint32_t(params.n_algo))
      return counters[size_t(kFiredCount + (offset - reg::kFired) / 4)];
    if (offset >= reg::kAlgo && offset < reg::kAlgo + kAlgoStride * uint32_t(params.n_algo)) {
      const uint32_t index = (offset - reg::kAlgo) / kAlgoStride;
      const uint32_t word = (offset - reg::kAlgo) % kAlgoStride / 4;
      return staged_words[index][word];
    }
    mapped = false;
    return 0;
  }

  // A write completing now. Returns PSLVERR.
  bool write_word(const Params& params, uint32_t address, uint32_t data, uint32_t strobes, WriteEffect& effect) {
    const uint32_t offset = address & kAddressMask;
    const uint32_t lanes = strobe_mask(strobes);
    switch (offset) {
      case reg::kControl:
        effect.clear = (strobes & 1) && (data & 1);
        return false;
      case reg::kCommit:
        if (pending) return true;
        effect.commit = (strobes & 1) && (data & 1);
        return false;
      case reg::kSticky:
        effect.sticky_clear = data & lanes & kStickyMask;
        return false;
      default:
        break;
    }
    if (offset >= reg::kAlgo && offset < reg::kAlgo + kAlgoStride * uint32_t(params.n_algo)) {
      if (pending) return true;
      const uint32_t index = (offset - reg::kAlgo) / kAlgoStride;
      const uint32_t word = (offset - reg::kAlgo) % kAlgoStride / 4;
      const uint32_t keep = kAlgoWordMask[word] & lanes;
      uint32_t& held = staged_words[index][word];
      held = (held & ~keep) | (data & keep);
      staged[index] = algo_of(staged_words[index]);
      return false;
    }
    return true;  // read-only or unmapped
  }
};

Block::Block(const Params& params) : params_(params), state_(std::make_shared<State>()) {
  check_params(params_);
  state_->reset(params_);
}

Outputs Block::step(const Inputs& in) {
  State& s = *state_;
  events_ = CycleEvents{};
  Outputs out;
  const int64_t t = s.cycle++;

  if (!in.rst_n) {
    s.reset(params_);
    return out;
  }

  // DECISION OUT
  if (!s.decisions.empty() && s.decisions.front().cycle == t) {
    const Decision& decision = s.decisions.front();
    out.dec_valid = true;
    out.dec_bx = decision.header.bx;
    out.dec_event = decision.header.evnum;
    out.dec_flags = decision.header.flags;
    out.dec_error = decision.error;
    out.dec_algo = decision.algo;
    for (int a = 0; a < params_.n_algo; ++a)
      if ((decision.algo >> a) & 1) ++s.at_end_of(t + kFiredDelay - 1).increments[size_t(kFiredCount + a)];
    s.decisions.pop_front();
  }

  // APB
  WriteEffect write;
  const bool access = in.psel && in.penable;
  if (!access) {
    s.read_access = 0;
  } else if (s.read_access > 0) {
    if (++s.read_access == kReadAccessCycles) {
      out.pready = true;
      out.prdata = s.read_data;
      out.pslverr = s.read_error;
      s.read_access = 0;
    }
  } else if (in.pwrite) {
    out.pready = true;
    out.pslverr = s.write_word(params_, in.paddr, in.pwdata, in.pstrb, write);
    if (write.commit) {
      s.commit_set = s.staged;
      s.commit_waiting = true;
    }
  } else {
    bool mapped = false;
    s.read_data = s.read_word(params_, in.paddr, mapped);
    s.read_error = !mapped;
    s.read_access = 1;
  }

  // FRAME ACCEPTANCE
  OpenFrame* frame = s.frame && t - s.frame->first <= 4 ? s.frame.get() : nullptr;
  if (in.gt_valid && in.gt_first) {
    if (!s.opened_since_reset || t - s.last_open >= kSpacing) {
      s.opened_since_reset = true;
      s.last_open = t;
      s.refused_end = std::min(s.refused_end, t - 1);
      s.frame = std::make_unique<OpenFrame>();
      frame = s.frame.get();
      frame->first = t;
      frame->malformed = in.gt_last;
      if (s.commit_waiting) {
        s.active = s.commit_set;
        s.commit_waiting = false;
        s.pending_clear = t + 1;
        events_.commit_taken = true;
      }
      frame->set = s.active;
      events_.opened = true;
      ++s.at_end_of(t + kFramesDelay - 1).increments[kFramesCount];
    } else {
      events_.refused = true;
      if (frame) frame->malformed = true;
      s.refused_end = t + 4;
      Update& update = s.at_end_of(t + kRefusedDelay - 1);
      ++update.increments[kRefusedCount];
      update.sticky_set |= kStickyRefused;
    }
  } else if (in.gt_valid && !frame && t > s.refused_end) {
    events_.stray = true;
    Update& update = s.at_end_of(t + kStrayDelay - 1);
    ++update.increments[kStrayCount];
    update.sticky_set |= kStickyStray;
  }

  // FRAME BEATS
  if (frame) {
    const int64_t beat = t - frame->first;
    frame->beats[size_t(beat)] = in.gt_data;
    if (beat > 0) {
      if (!in.gt_valid) frame->malformed = true;
      if (in.gt_valid && in.gt_last != (beat == 4)) frame->malformed = true;
    }
    if (beat == 4) {
      const std::vector<Object> objects = unpack(params_, frame->beats[1], frame->beats[2], frame->beats[3]);
      const bool index_error = index_out_of_range(params_, objects);
      const bool malformed = frame->malformed || index_error;
      events_.malformed = malformed;
      events_.index_error = index_error;
      if (malformed || index_error) {
        Update& update = s.at_end_of(frame->first + kMalformedDelay - 1);
        if (malformed) {
          ++update.increments[kMalformedCount];
          update.sticky_set |= kStickyMalformed;
        }
        if (index_error) update.sticky_set |= kStickyIndex;
      }
      Decision decision;
      decision.cycle = frame->first + kDecisionLatency;
      decision.header = header_of(frame->beats[0]);
      decision.error = malformed;
      decision.algo = malformed ? 0 : judge(params_, objects, frame->set);
      s.decisions.push_back(decision);
      s.frame.reset();
    }
  }

  // END OF CYCLE
  uint32_t sticky_set = 0;
  const auto due = s.updates.find(t);
  if (due != s.updates.end()) {
    for (int c = 0; c < kCounters; ++c) {
      const uint64_t sum = uint64_t(s.counters[size_t(c)]) + due->second.increments[size_t(c)];
      s.counters[size_t(c)] = uint32_t(std::min<uint64_t>(sum, kCounterMax));
    }
    sticky_set = due->second.sticky_set;
    s.updates.erase(due);
  }
  if (write.clear) s.counters.fill(0);
  s.sticky = (s.sticky & ~write.sticky_clear) | sticky_set;
  if (write.commit) s.pending = true;
  if (s.pending_clear == t) {
    s.pending = false;
    s.pending_clear = -1;
  }
  return out;
}

uint32_t Block::counter(uint32_t address) const {
  bool mapped = false;
  return state_->read_word(params_, address, mapped);
}

const std::vector<Algo>& Block::active() const { return state_->active; }

const std::vector<Algo>& Block::staged() const { return state_->staged; }

bool Block::pending() const { return state_->pending; }

}  // namespace topo
