#include "topo_gen.h"

#include <algorithm>

namespace topo_tb {

// BIT FIELDS

uint64_t get_bits(const topo::BeatData& beat, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int at = lsb + bit;
    value |= ((beat[at / 64] >> (at % 64)) & 1) << bit;
  }
  return value;
}

void set_bits(topo::BeatData& beat, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int at = lsb + bit;
    const uint64_t mask = uint64_t{1} << (at % 64);
    beat[at / 64] = ((value >> bit) & 1) ? beat[at / 64] | mask : beat[at / 64] & ~mask;
  }
}

namespace {

// The list field L spans beats 1 to 3, and no entry crosses a beat.
uint64_t get_list(const Frame& frame, int lsb, int width) {
  return get_bits(frame[1 + lsb / 256], lsb % 256, width);
}

void set_list(Frame& frame, int lsb, int width, uint64_t value) {
  set_bits(frame[1 + lsb / 256], lsb % 256, width, value);
}

int entry_lsb(int list, int rank) {
  if (list == topo::kJet) return 30 * rank;
  return (list == topo::kEg ? kEgBase : kTauBase) + 25 * rank;
}

}  // namespace

// FRAME CONTENT

Entry& FrameContent::entry(int list, int rank) {
  if (list == topo::kJet) return jets[rank];
  return list == topo::kEg ? egs[rank] : taus[rank];
}

const Entry& FrameContent::entry(int list, int rank) const {
  if (list == topo::kJet) return jets[rank];
  return list == topo::kEg ? egs[rank] : taus[rank];
}

Frame pack(const FrameContent& content) {
  Frame frame{};
  set_bits(frame[0], 0, 12, content.bx & 0xFFF);
  set_bits(frame[0], 16, 24, content.evnum & 0xFFFFFF);
  set_bits(frame[0], 40, 5, content.flags & 0x1F);
  set_bits(frame[0], 48, 64, content.masks[0]);
  set_bits(frame[0], 112, 64, content.masks[1]);
  set_bits(frame[0], 176, 16, content.masks[2]);

  for (int rank = 0; rank < kFrameJets; ++rank) {
    const Entry& jet = content.jets[rank];
    const uint64_t word = (jet.et & 0xFFFF) | uint64_t(jet.eta & 0x3F) << 16 | uint64_t(jet.phi & 0x7F) << 22 |
                          uint64_t(jet.sat) << 29;
    set_list(frame, entry_lsb(topo::kJet, rank), 30, word);
  }
  for (int list : {topo::kEg, topo::kTau}) {
    for (int rank = 0; rank < kFrameEgs; ++rank) {
      const Entry& cluster = content.entry(list, rank);
      const uint64_t word = (cluster.et & 0x3FF) | uint64_t(cluster.eta & 0x3F) << 10 |
                            uint64_t(cluster.phi & 0x7F) << 16 | uint64_t(cluster.iso) << 23 |
                            uint64_t(cluster.fg) << 24;
      set_list(frame, entry_lsb(list, rank), 25, word);
    }
  }

  set_bits(frame[4], 0, 64, content.sums[0]);
  set_bits(frame[4], 64, 58, content.sums[1]);
  return frame;
}

FrameContent parse(const Frame& frame) {
  FrameContent content;
  content.bx = uint32_t(get_bits(frame[0], 0, 12));
  content.evnum = uint32_t(get_bits(frame[0], 16, 24));
  content.flags = uint32_t(get_bits(frame[0], 40, 5));
  content.masks = {get_bits(frame[0], 48, 64), get_bits(frame[0], 112, 64), get_bits(frame[0], 176, 16)};
  for (int rank = 0; rank < kFrameJets; ++rank) {
    const uint64_t word = get_list(frame, entry_lsb(topo::kJet, rank), 30);
    Entry& jet = content.jets[rank];
    jet.et = uint32_t(word & 0xFFFF);
    jet.eta = int((word >> 16) & 0x3F);
    jet.phi = int((word >> 22) & 0x7F);
    jet.sat = (word >> 29) & 1;
  }
  for (int list : {topo::kEg, topo::kTau}) {
    for (int rank = 0; rank < kFrameEgs; ++rank) {
      const uint64_t word = get_list(frame, entry_lsb(list, rank), 25);
      Entry& cluster = content.entry(list, rank);
      cluster.et = uint32_t(word & 0x3FF);
      cluster.eta = int((word >> 10) & 0x3F);
      cluster.phi = int((word >> 16) & 0x7F);
      cluster.iso = (word >> 23) & 1;
      cluster.fg = (word >> 24) & 1;
    }
  }
  content.sums = {get_bits(frame[4], 0, 64), get_bits(frame[4], 64, 58)};
  return content;
}

// READ SLOTS

int list_size(const topo::Params& params, int list) {
  if (list == topo::kJet) return params.n_jets;
  return list == topo::kEg ? params.n_egs : params.n_taus;
}

int slot_list(const topo::Params& params, int slot) {
  if (slot < params.n_jets) return topo::kJet;
  return slot < params.n_jets + params.n_egs ? topo::kEg : topo::kTau;
}

std::vector<topo::Object> slots_of(const topo::Params& params, const FrameContent& content) {
  std::vector<topo::Object> slots;
  for (int list : {topo::kJet, topo::kEg, topo::kTau}) {
    for (int rank = 0; rank < list_size(params, list); ++rank) {
      const Entry& entry = content.entry(list, rank);
      topo::Object object;
      object.present = entry.present();
      object.list = list;
      object.rank = rank;
      object.et = entry.et;
      object.eta = entry.eta;
      object.phi = entry.phi;
      object.iso = list != topo::kJet && entry.iso;
      object.fg = list != topo::kJet && entry.fg;
      object.sat = list == topo::kJet ? entry.sat : entry.et == kClusterEtMax;
      slots.push_back(object);
    }
  }
  return slots;
}

// OBJECT SOURCE

Entry ObjectSource::random_entry(int list, uint32_t et_low, uint32_t et_high) {
  const uint32_t top = list == topo::kJet ? kJetEtMax : kClusterEtMax;
  Entry entry;
  if (et_high == 0) {
    const uint32_t draw = below(100);
    if (draw < 70)
      et_high = 200;
    else if (draw < 95)
      et_high = 2000;
    else
      et_high = top;
  }
  et_high = std::min(et_high, top);
  et_low = std::max<uint32_t>(1, std::min(et_low, et_high));
  entry.et = between(et_low, et_high);
  entry.eta = random_eta();
  entry.phi = random_phi();
  if (list == topo::kJet) {
    entry.sat = entry.et == kJetEtMax;
  } else {
    entry.iso = chance(0.5);
    entry.fg = chance(0.3);
  }
  return entry;
}

void ObjectSource::sort_list(FrameContent& content, int list) {
  const int count = FrameContent::entries(list);
  std::vector<Entry> entries;
  for (int rank = 0; rank < count; ++rank) entries.push_back(content.entry(list, rank));
  std::stable_sort(entries.begin(), entries.end(), [](const Entry& a, const Entry& b) { return a.et > b.et; });
  for (int rank = 0; rank < count; ++rank) content.entry(list, rank) = entries[rank];
}

void ObjectSource::fill_list(FrameContent& content, int list, int count, bool sorted) {
  const int entries = FrameContent::entries(list);
  for (int rank = 0; rank < entries; ++rank)
    content.entry(list, rank) = rank < count ? random_entry(list) : Entry{};
  if (sorted) sort_list(content, list);
}

void ObjectSource::noise(FrameContent& content) {
  content.flags = below(32);
  content.masks = {rng_(), rng_(), rng_() & 0xFFFF};
  content.sums = {rng_(), rng_() & ((uint64_t{1} << 58) - 1)};
  for (int list : {topo::kJet, topo::kEg, topo::kTau}) {
    for (int rank = 0; rank < FrameContent::entries(list); ++rank) {
      Entry& entry = content.entry(list, rank);
      if (entry.present()) continue;
      entry.eta = int(below(64));
      entry.phi = int(below(128));
      entry.iso = chance(0.5);
      entry.fg = chance(0.5);
      entry.sat = chance(0.5);
    }
  }
}

FrameContent ObjectSource::random_frame() {
  FrameContent content;
  for (int list : {topo::kJet, topo::kEg, topo::kTau}) {
    const int entries = FrameContent::entries(list);
    const uint32_t draw = below(10);
    const int count = draw == 0 ? 0 : draw < 3 ? entries : int(below(uint32_t(entries) + 1));
    fill_list(content, list, count, !chance(0.15));
  }
  noise(content);
  return content;
}

FrameContent ObjectSource::full_frame() {
  FrameContent content;
  for (int list : {topo::kJet, topo::kEg, topo::kTau}) fill_list(content, list, FrameContent::entries(list));
  noise(content);
  return content;
}

// ZVJ SOURCE

ZvjSource::ZvjSource(const topo::Params& params, uint64_t seed, double pileup)
    : n_eta_(params.n_eta), generator_(seed, [&] {
        zvj::GenConfig config;
        config.pileup = pileup;
        return config;
      }()) {}

Frame ZvjSource::next(uint32_t bx, uint32_t evnum) {
  zvj::EventIn in;
  in.init(n_eta_, topo::kNPhi);
  in.bx = uint16_t(bx & 0xFFF);
  in.evnum = evnum & 0xFFFFFF;
  in.thr = thresholds_;

  // Limits near the median isolation of the generator at 140 pile-up, so
  // both outcomes occur
  for (auto& row : in.tab.eg_iso_lut) row.fill(90);
  for (auto& row : in.tab.tau_iso_lut) row.fill(153);
  generator_.fill(in);

  const zvj::EventOut out = zvj::run_event(in);
  Frame frame{};
  for (int beat = 0; beat < 5; ++beat)
    for (int word = 0; word < 4; ++word) frame[beat][word] = out.frame[4 * beat + word];
  return frame;
}

}  // namespace topo_tb
