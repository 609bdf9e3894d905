// Reference model of the zvj_topo correlator.
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <utility>
#include <vector>

namespace topo {

// SIZES
struct Params {
  int n_jets = 12;
  int n_egs = 8;
  int n_taus = 8;
  int n_algo = 8;
  int n_eta = 64;
  int slots() const { return n_jets + n_egs + n_taus; }
};

constexpr int kNPhi = 72;
constexpr int kSpacing = 11;
constexpr int kDecisionLatency = 32;

enum List { kJet = 0, kEg = 1, kTau = 2, kNone = 3 };

// FRAME BEAT, bit b of the 256-bit beat in word b / 64
using BeatData = std::array<uint64_t, 4>;

struct Object {
  bool present = false;
  int list = kNone;
  int rank = 0;
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  bool iso = false;
  bool fg = false;
  bool sat = false;
};

struct Leg {
  int list = 0;
  int rank = 0;
  bool iso = false;
  int eta_min = 0;
  int eta_max = 0;
  uint32_t et_min = 0;
};

struct Algo {
  bool enable = false;
  Leg leg_a;
  Leg leg_b;
  int deta_min = 0, deta_max = 0;
  int dphi_min = 0, dphi_max = 0;
  int dr2_min = 0, dr2_max = 0;
  uint32_t mass_min = 0, mass_max = 0;
};

struct PairQuantities {
  int deta = 0;
  int dphi = 0;
  int dr2 = 0;
  uint32_t mass = 0;
};

struct Header {
  uint32_t bx = 0;
  uint32_t evnum = 0;
  uint32_t flags = 0;
};

// PAIR ARITHMETIC
int64_t cosh_entry(int k);
int64_t cos_entry(int k);
uint32_t mass_code(uint32_t et_a, uint32_t et_b, int deta, int dphi);
double mass_code_gev2(uint32_t code);  // squared mass that a code stands for
PairQuantities pair_quantities(const Object& a, const Object& b);

// EVENT LEVEL
// Objects of beats 1 to 3 (list field L), one per slot.
std::vector<Object> unpack(const Params& params, const BeatData& beat1, const BeatData& beat2,
                           const BeatData& beat3);
bool index_out_of_range(const Params& params, const std::vector<Object>& objects);
bool qualifies(const Leg& leg, const Object& object);
uint32_t judge(const Params& params, const std::vector<Object>& objects, const std::vector<Algo>& set);
Header header_of(const BeatData& beat0);

// CYCLE LEVEL
struct Inputs {
  bool rst_n = true;
  bool gt_valid = false;
  bool gt_first = false;
  bool gt_last = false;
  BeatData gt_data{};
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

struct Outputs {
  bool dec_valid = false;
  uint32_t dec_bx = 0;
  uint32_t dec_event = 0;
  uint32_t dec_flags = 0;
  bool dec_error = false;
  uint32_t dec_algo = 0;
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
};

// What the model saw in one cycle, for statistics and corner tallies.
struct CycleEvents {
  bool opened = false;
  bool refused = false;
  bool stray = false;
  bool malformed = false;  // in the cycle of beat F + 4, with index_error
  bool index_error = false;
  bool commit_taken = false;
};

// The block, one step per clock cycle: the inputs of a cycle in, the
// outputs of that same cycle out.
class Block {
 public:
  explicit Block(const Params& params);
  Outputs step(const Inputs& in);
  const CycleEvents& events() const { return events_; }
  uint32_t counter(uint32_t address) const;  // register word as a read would see it now
  const std::vector<Algo>& active() const;
  const std::vector<Algo>& staged() const;
  bool pending() const;

 private:
  struct State;
  Params params_;
  CycleEvents events_;
  std::shared_ptr<State> state_;
};

// REGISTER MAP
namespace reg {
constexpr uint32_t kId = 0x000, kVersion = 0x004, kControl = 0x008, kCommit = 0x00C;
constexpr uint32_t kStatus = 0x010, kSticky = 0x014;
constexpr uint32_t kFrames = 0x020, kMalformed = 0x024, kRefused = 0x028, kStray = 0x02C;
constexpr uint32_t kFired = 0x040;  // + 4a
constexpr uint32_t kAlgo = 0x100;   // + 0x20a
constexpr uint32_t kAlgoCtrl = 0x00, kLegA = 0x04, kLegAEt = 0x08, kLegB = 0x0C, kLegBEt = 0x10;
constexpr uint32_t kDelta = 0x14, kDr2 = 0x18, kMass = 0x1C;
constexpr uint32_t kIdValue = 0x5A565401, kVersionValue = 0x00000100;
}  // namespace reg

// The register words that write an algorithm's settings, in address order.
std::vector<std::pair<uint32_t, uint32_t>> algo_writes(int index, const Algo& algo);

}  // namespace topo
