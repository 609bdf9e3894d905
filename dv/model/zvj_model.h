// Transaction-level reference model of the zvj trigger processor.
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace zvj {

// LIST SIZES AND LIMITS
constexpr int kNumJets = 12;
constexpr int kNumEg = 8;
constexpr int kNumTau = 8;
constexpr uint32_t kRawMax = 511;
constexpr uint32_t kJetEtMax = 0xFFFF;
constexpr uint32_t kClusterEtMax = 0x3FF;
constexpr uint32_t kIsoMax = 0xFFFF;
constexpr int kCordicIterations = 13;
constexpr int64_t kCordicGain = 19898;  // round(32768 / K) for 13 iterations
constexpr uint32_t kMagnitudeMax = (1u << 25) - 1;

// LANE STATUS
enum class LaneState { kLive, kDisabled, kHeaderError, kLostValid, kTrailerError };

struct LaneStatus {
  LaneState state = LaneState::kLive;
  int lost_column = 0;  // kLostValid: first zeroed column (slot - 1)
};

struct Thresholds {
  uint32_t jet_seed = 10;
  uint32_t eg_seed = 4;
  uint32_t tau_seed = 8;
  uint32_t pu_threshold = 8;
  uint32_t met_threshold = 1;
  uint32_t ht_threshold = 40;
};

struct Tables {
  std::vector<uint16_t> gain_em;     // [eta], 10 fractional bits
  std::vector<uint16_t> gain_had;    // [eta]
  std::vector<uint64_t> tower_mask;  // [phi], bit eta
  std::array<std::array<uint16_t, 16>, 8> eg_iso_lut{};  // [eta bin][ET bin]
  std::array<std::array<uint16_t, 16>, 8> tau_iso_lut{};
  void reset(int n_eta, int n_phi);  // register reset values
};

struct EventIn {
  int n_eta = 64;
  int n_phi = 72;
  std::vector<uint32_t> word;    // raw 24-bit tower words, index phi * n_eta + eta
  std::vector<LaneStatus> lane;  // [phi]
  uint16_t bx = 0;               // reference BX ID
  uint32_t evnum = 0;
  bool bx_split = false;
  Thresholds thr;
  Tables tab;
  std::vector<Tables> column_tab;  // [eta], when the tables change during the event
  void init(int eta_count, int phi_count);  // zero towers, live lanes, reset tables
  uint32_t& at(int eta, int phi) { return word[phi * n_eta + eta]; }
  uint32_t at(int eta, int phi) const { return word[phi * n_eta + eta]; }

  // Tables seen by the calibration of column eta and by the isolation of the
  // clusters centred on it
  const Tables& tables(int eta) const { return column_tab.empty() ? tab : column_tab[eta]; }
};

struct Tower {
  uint16_t em = 0, had = 0, et = 0;
  uint8_t fg = 0;  // word bits 21:18, bit 0 EM fine grain, bit 1 hadronic fine grain
  bool sat = false, dead = false;
};

struct CalEvent {
  int n_eta = 64, n_phi = 72;
  std::vector<Tower> tower;   // phi * n_eta + eta
  std::vector<uint32_t> rho;  // [eta], 4 fractional bits
  bool sat = false;
  const Tower& at(int eta, int phi) const { return tower[phi * n_eta + eta]; }
};

struct Jet {
  uint32_t et = 0;  // 16-bit field
  int eta = 0, phi = 0;
  bool sat = false;
};

struct Cluster {
  uint32_t et = 0;  // 10-bit field
  int eta = 0, phi = 0;
  bool iso = false, fg = false;
  uint32_t isolation = 0;  // value compared with the table, 16 bits
  int eta_bin = 0, et_bin = 0;  // isolation table entry it was judged by
  uint32_t limit = 0;           // that entry's value
};

struct Sums {
  uint32_t et_total = 0, ht = 0;
  uint32_t met = 0, met_phi = 0;
  uint32_t mht = 0, mht_phi = 0;
  double met_double = 0.0;  // GeV, exact cosines, same towers
  double mht_double = 0.0;  // GeV, exact cosines, same jets
  int64_t met_x = 0, met_y = 0;  // X and Y, 2^-16 GeV
  int64_t mht_x = 0, mht_y = 0;
};

struct EventOut {
  CalEvent cal;
  std::vector<Jet> all_jets;  // every jet candidate of the event
  std::vector<uint32_t> sum9, nsat9;  // [phi * n_eta + eta]
  std::vector<Cluster> all_eg, all_tau;
  std::vector<Jet> jets;  // top 12, sorted
  std::vector<Cluster> eg, tau;  // top 8, sorted
  Sums sums;
  uint64_t hdr_mask[2] = {0, 0};  // 72-bit lane masks, bits 0..63 and 64..71
  uint64_t trl_mask[2] = {0, 0};
  bool link_error = false, lost_valid = false, trailer = false;
  std::array<uint64_t, 20> frame{};  // beat b bits [64w+63:64w] at frame[4b+w]
};

// LINK DECISIONS, from the words seen in the slots of one frame
struct LaneSlot {
  bool valid = false;
  uint32_t data = 0;  // 24-bit lane word
};

struct LinkResult {
  bool opens = false;  // more than half of the enabled lanes show a valid header
  uint16_t bx = 0;     // reference BX ID, bitwise majority
  bool bx_split = false;
  std::vector<LaneStatus> lane;  // [phi]
  std::vector<uint32_t> word;    // tower words, phi * n_eta + eta
};

// slots[phi][slot] for slot 0 to n_eta + 1, lane_enable[phi]
LinkResult decide_link(const std::vector<std::vector<LaneSlot>>& slots,
                       const std::vector<bool>& lane_enable, int n_eta);
void apply_link(const LinkResult& link, EventIn& in);  // copies bx, bx_split, lanes, words

// STEPS, each usable alone by the unit testbenches
CalEvent calibrate(const EventIn& in);
uint32_t calibrate_value(uint32_t raw, uint32_t gain);
uint32_t recip(int n);  // RECIP[n]
void find_jets(const CalEvent& cal, const Thresholds& thr, std::vector<Jet>& jets,
               std::vector<uint32_t>& sum9, std::vector<uint32_t>& nsat9);
bool jet_local_max(const CalEvent& cal, int eta, int phi);  // tower ET over 9 x 9, tie order
uint32_t jet_area(const CalEvent& cal, int eta);            // sub of centre column eta
void find_eg(const CalEvent& cal, const Thresholds& thr, const EventIn& in,
             std::vector<Cluster>& clusters);
void find_tau(const CalEvent& cal, const Thresholds& thr, const EventIn& in,
              const std::vector<uint32_t>& sum9, const std::vector<uint32_t>& nsat9,
              std::vector<Cluster>& clusters);
Sums compute_sums(const CalEvent& cal, const Thresholds& thr, const std::vector<Jet>& all_jets);
void pack_frame(const EventIn& in, EventOut& out);

// CORDIC AND PHI CONSTANTS
int32_t cos_const(int phi, int n_phi);  // C[p]
int32_t sin_const(int phi, int n_phi);  // S[p]
int32_t cordic_angle_const(int i);      // A[i]
void cordic(int64_t x_sum, int64_t y_sum, uint32_t& magnitude, uint32_t& angle);

// TIE ORDER
bool position_before(int eta_a, int phi_a, int eta_b, int phi_b);
bool jet_before(const Jet& a, const Jet& b);  // a sorts ahead of b
bool cluster_before(const Cluster& a, const Cluster& b);
inline bool object_before(const Jet& a, const Jet& b) { return jet_before(a, b); }
inline bool object_before(const Cluster& a, const Cluster& b) { return cluster_before(a, b); }

// Insertion into a k-entry list, the way the sorter fills its registers.
template <class T>
std::vector<T> top_k(std::vector<T> objects, size_t k) {
  std::vector<T> list;
  list.reserve(k + 1);
  for (const T& object : objects) {
    size_t slot = list.size();
    while (slot > 0 && object_before(object, list[slot - 1])) --slot;
    if (slot >= k) continue;
    list.insert(list.begin() + static_cast<std::ptrdiff_t>(slot), object);
    if (list.size() > k) list.pop_back();
  }
  return list;
}

// FRAME FIELDS
void set_frame_bits(std::array<uint64_t, 20>& frame, int lsb, int width, uint64_t value);
uint64_t get_frame_bits(const std::array<uint64_t, 20>& frame, int lsb, int width);

// WHOLE EVENT
EventOut run_event(const EventIn& in);

}  // namespace zvj
