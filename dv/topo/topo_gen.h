#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <vector>

#include "topo_model.h"
#include "zvj_gen.h"

namespace topo_tb {

// FRAME LAYOUT
constexpr int kFrameJets = 12;
constexpr int kFrameEgs = 8;
constexpr int kFrameTaus = 8;
constexpr int kFrameEntries = kFrameJets + kFrameEgs + kFrameTaus;
constexpr int kEgBase = 360;  // bits of the list field L
constexpr int kTauBase = 560;
constexpr uint32_t kJetEtMax = 0xFFFF;
constexpr uint32_t kClusterEtMax = 0x3FF;
constexpr int kEtaFieldMax = 63;
constexpr int kPhiFieldMax = 127;

using Frame = std::array<topo::BeatData, 5>;

// One list entry as the frame carries it
struct Entry {
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  bool iso = false;  // clusters
  bool fg = false;   // clusters
  bool sat = false;  // jets
  bool present() const { return et != 0; }
};

struct FrameContent {
  uint32_t bx = 0;
  uint32_t evnum = 0;
  uint32_t flags = 0;
  std::array<uint64_t, 3> masks{};  // header bits 48 to 191
  std::array<Entry, kFrameJets> jets{};
  std::array<Entry, kFrameEgs> egs{};
  std::array<Entry, kFrameTaus> taus{};
  std::array<uint64_t, 2> sums{};  // beat 4 bits 0 to 121

  Entry& entry(int list, int rank);
  const Entry& entry(int list, int rank) const;
  static int entries(int list) { return list == topo::kJet ? kFrameJets : kFrameEgs; }
};

uint64_t get_bits(const topo::BeatData& beat, int lsb, int width);
void set_bits(topo::BeatData& beat, int lsb, int width, uint64_t value);

Frame pack(const FrameContent& content);
FrameContent parse(const Frame& frame);

// Read slots of the build, in slot order, with the rules of the
// specification. Written apart from the model's unpack to check it.
std::vector<topo::Object> slots_of(const topo::Params& params, const FrameContent& content);
int slot_list(const topo::Params& params, int slot);
int list_size(const topo::Params& params, int list);

// OBJECT SOURCE
class ObjectSource {
 public:
  ObjectSource(const topo::Params& params, uint64_t seed) : params_(params), rng_(seed) {}

  std::mt19937_64& rng() { return rng_; }
  uint32_t below(uint32_t count) { return count > 1 ? uint32_t(rng_() % count) : 0; }
  uint32_t between(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool chance(double probability) { return double(rng_() >> 11) * 0x1.0p-53 < probability; }

  // Fields in range for the build, ET in the given range of 0.5 GeV counts
  Entry random_entry(int list, uint32_t et_low = 1, uint32_t et_high = 0);
  int random_eta() { return int(below(uint32_t(params_.n_eta))); }
  int random_phi() { return int(below(topo::kNPhi)); }

  // Whole frames
  FrameContent random_frame();  // mixed occupancy, mostly sorted lists
  FrameContent full_frame();    // every entry of every list present
  void fill_list(FrameContent& content, int list, int count, bool sorted = true);
  void sort_list(FrameContent& content, int list);
  void noise(FrameContent& content);  // masks, sums and fields of absent entries

 private:
  topo::Params params_;
  std::mt19937_64 rng_;
};

// ZVJ SOURCE
// Tower events of zvj's generator through zvj's model, so the lists carry
// the objects that zvj sends at the given pile-up.
class ZvjSource {
 public:
  ZvjSource(const topo::Params& params, uint64_t seed, double pileup);
  Frame next(uint32_t bx, uint32_t evnum);

 private:
  int n_eta_;
  zvj::Generator generator_;
  zvj::Thresholds thresholds_;
};

}  // namespace topo_tb
