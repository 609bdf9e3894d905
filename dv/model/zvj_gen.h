#pragma once

#include <cstddef>
#include <cstdint>
#include <random>
#include <vector>

#include "zvj_model.h"

namespace zvj {

// Fixed-output draws on top of mt19937_64, so a seed gives the same events
// with every standard library.
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t bits() { return engine_(); }
  double uniform();                // [0, 1)
  double uniform(double low, double high);
  uint32_t below(uint32_t count);  // [0, count)
  bool chance(double probability) { return uniform() < probability; }
  uint32_t poisson(double mean);

 private:
  std::mt19937_64 engine_;
};

struct GenConfig {
  double pileup = 140.0;                  // interactions per crossing
  double counts_per_interaction = 1.0 / 64;  // mean 0.5 GeV counts per tower and interaction
  double em_fraction_pileup = 0.4;
  int max_jets = 6;
  int max_eg = 2;
  int max_tau = 2;
  bool full_occupancy = false;  // every tower nonzero, up to saturation
  bool spare_bits = true;       // random quality and reserved bits
};

class Generator {
 public:
  Generator(uint64_t seed, const GenConfig& config) : random_(seed), config_(config) {}
  void fill(EventIn& in);  // tower words only, in must be initialised
  Random& random() { return random_; }
  const GenConfig& config() const { return config_; }

 private:
  struct Deposit {
    std::vector<uint32_t> em, had;
    std::vector<uint8_t> fg;  // bit 0 EM, bit 1 hadronic
  };
  void add_pileup(const EventIn& in, Deposit& deposit);
  void add_jet(const EventIn& in, Deposit& deposit);
  void add_eg(const EventIn& in, Deposit& deposit);
  void add_tau(const EventIn& in, Deposit& deposit);
  void add_full_occupancy(const EventIn& in, Deposit& deposit);

  Random random_;
  GenConfig config_;
};

// TOWER WORDS
uint32_t tower_word(uint32_t em, uint32_t had, bool fg_em = false, bool fg_had = false,
                    uint32_t quality = 0);
void set_tower(EventIn& in, int eta, int phi, uint32_t em, uint32_t had, bool fg_em = false,
               bool fg_had = false);

// DIRECTED PATTERNS, added on top of the towers already in the event
void build_ring_plateau(EventIn& in, int eta, uint32_t em, uint32_t had);  // every phi
void build_seam_pair(EventIn& in, int eta, uint32_t em, uint32_t had);  // phi N_PHI-1 and 0
void build_eta_edges(EventIn& in, int phi, uint32_t em, uint32_t had);  // eta 0 and N_ETA-1
void build_saturated(EventIn& in, int eta, int phi, bool em, bool had);  // raw 511
void build_seed_column(EventIn& in, int eta, uint32_t em, uint32_t had);  // phi 1, 6, ..., N_PHI-1
void build_seam_seeds(EventIn& in, int eta, uint32_t em, uint32_t had);  // phi 4 and N_PHI-1
void build_all_saturated(EventIn& in);

// LANE FRAMES
uint16_t crc16_ccitt(const uint32_t* words, size_t count);  // 24-bit words, MSB first
uint32_t header_word(uint16_t bx);
uint32_t trailer_word(uint16_t crc);
std::vector<uint32_t> lane_frame(const EventIn& in, int phi, uint16_t bx);  // N_ETA + 2 words

}  // namespace zvj
