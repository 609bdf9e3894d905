#include "zvj_gen.h"

#include <algorithm>
#include <cmath>

namespace zvj {

namespace {

constexpr double kCountsPerGeV = 2.0;
constexpr double kPoissonChunk = 30.0;
constexpr int kJetReach = 4;

uint32_t clamp_raw(uint32_t value) { return std::min(value, kRawMax); }

int wrap(int phi, int n_phi) { return ((phi % n_phi) + n_phi) % n_phi; }

}  // namespace

// RANDOM DRAWS

double Random::uniform() { return double(bits() >> 11) * 0x1.0p-53; }

double Random::uniform(double low, double high) { return low + (high - low) * uniform(); }

uint32_t Random::below(uint32_t count) {
  if (count <= 1) return 0;
  const uint64_t limit = UINT64_MAX - UINT64_MAX % count;
  uint64_t draw = bits();
  while (draw >= limit) draw = bits();
  return uint32_t(draw % count);
}

// Knuth's product method, in chunks so exp(-mean) never underflows.
uint32_t Random::poisson(double mean) {
  uint32_t total = 0;
  while (mean > 0.0) {
    const double chunk = std::min(mean, kPoissonChunk);
    mean -= chunk;
    const double limit = std::exp(-chunk);
    double product = uniform();
    while (product > limit) {
      ++total;
      product *= uniform();
    }
  }
  return total;
}

// EVENT GENERATOR

void Generator::fill(EventIn& in) {
  const size_t size = size_t(in.n_eta) * size_t(in.n_phi);
  Deposit deposit;
  deposit.em.assign(size, 0);
  deposit.had.assign(size, 0);
  deposit.fg.assign(size, 0);

  if (config_.full_occupancy) {
    add_full_occupancy(in, deposit);
  } else {
    add_pileup(in, deposit);
    const uint32_t jets = random_.below(uint32_t(config_.max_jets) + 1);
    for (uint32_t j = 0; j < jets; ++j) add_jet(in, deposit);
    const uint32_t eg = random_.below(uint32_t(config_.max_eg) + 1);
    for (uint32_t j = 0; j < eg; ++j) add_eg(in, deposit);
    const uint32_t tau = random_.below(uint32_t(config_.max_tau) + 1);
    for (uint32_t j = 0; j < tau; ++j) add_tau(in, deposit);
  }

  in.word.assign(size, 0);
  for (size_t index = 0; index < size; ++index) {
    uint32_t spare = 0;
    if (config_.spare_bits) spare = uint32_t(random_.below(16)) << 20;
    in.word[index] = spare | tower_word(clamp_raw(deposit.em[index]),
                                        clamp_raw(deposit.had[index]), deposit.fg[index] & 1,
                                        (deposit.fg[index] >> 1) & 1);
  }
}

// Pile-up grows towards both eta edges, so rho differs from ring to ring.
void Generator::add_pileup(const EventIn& in, Deposit& deposit) {
  const double base = config_.pileup * config_.counts_per_interaction;
  for (int eta = 0; eta < in.n_eta; ++eta) {
    const double offset = std::fabs((eta + 0.5) * 2.0 / in.n_eta - 1.0);
    const double mean = base * (0.6 + 0.8 * offset);
    const double mean_em = mean * config_.em_fraction_pileup;
    const double mean_had = mean - mean_em;
    for (int phi = 0; phi < in.n_phi; ++phi) {
      const size_t index = size_t(phi) * size_t(in.n_eta) + size_t(eta);
      deposit.em[index] += random_.poisson(mean_em);
      deposit.had[index] += random_.poisson(mean_had);
      if (random_.chance(0.01)) deposit.fg[index] |= uint8_t(1u << random_.below(2));
    }
  }
}

// Falling spectrum from 10 GeV with a Gaussian profile over up to 9 x 9 towers.
void Generator::add_jet(const EventIn& in, Deposit& deposit) {
  const double centre_eta = random_.uniform(0.0, double(in.n_eta));
  const double centre_phi = random_.uniform(0.0, double(in.n_phi));
  const double energy = std::min(2000.0, 10.0 * std::pow(1.0 - random_.uniform(), -0.6));
  const double sigma = random_.uniform(0.7, 1.6);
  const double em_fraction = random_.uniform(0.1, 0.5);
  const int tower_eta = int(centre_eta);
  const int tower_phi = int(centre_phi);

  std::vector<double> weight;
  double weight_sum = 0.0;
  for (int d_eta = -kJetReach; d_eta <= kJetReach; ++d_eta) {
    for (int d_phi = -kJetReach; d_phi <= kJetReach; ++d_phi) {
      const int eta = tower_eta + d_eta;
      double value = 0.0;
      if (eta >= 0 && eta < in.n_eta) {
        const double distance_eta = eta + 0.5 - centre_eta;
        const double distance_phi = tower_phi + d_phi + 0.5 - centre_phi;
        const double radius2 = distance_eta * distance_eta + distance_phi * distance_phi;
        value = std::exp(-radius2 / (2.0 * sigma * sigma));
      }
      weight.push_back(value);
      weight_sum += value;
    }
  }

  const double counts = energy * kCountsPerGeV;
  size_t cell = 0;
  for (int d_eta = -kJetReach; d_eta <= kJetReach; ++d_eta) {
    for (int d_phi = -kJetReach; d_phi <= kJetReach; ++d_phi, ++cell) {
      if (weight[cell] == 0.0) continue;
      const double share = counts * weight[cell] / weight_sum;
      const uint32_t total = uint32_t(share + random_.uniform());
      const uint32_t em = uint32_t(total * em_fraction + random_.uniform());
      const int eta = tower_eta + d_eta;
      const int phi = wrap(tower_phi + d_phi, in.n_phi);
      const size_t index = size_t(phi) * size_t(in.n_eta) + size_t(eta);
      deposit.em[index] += std::min(em, total);
      deposit.had[index] += total - std::min(em, total);
    }
  }
}

// Mostly EM in one tower, with some leakage into one neighbour.
void Generator::add_eg(const EventIn& in, Deposit& deposit) {
  const int eta = int(random_.below(uint32_t(in.n_eta)));
  const int phi = int(random_.below(uint32_t(in.n_phi)));
  const double counts = random_.uniform(3.0, 60.0) * kCountsPerGeV;
  const double leak = random_.chance(0.5) ? random_.uniform(0.0, 0.3) : 0.0;
  const double had_fraction = random_.uniform(0.0, 0.05);

  const size_t index = size_t(phi) * size_t(in.n_eta) + size_t(eta);
  const uint32_t main_counts = uint32_t(counts * (1.0 - leak));
  deposit.em[index] += uint32_t(main_counts * (1.0 - had_fraction));
  deposit.had[index] += uint32_t(main_counts * had_fraction);
  if (random_.chance(0.3)) deposit.fg[index] |= 1;

  int neighbour_eta = eta;
  int neighbour_phi = phi;
  switch (random_.below(4)) {
    case 0: neighbour_eta = eta - 1; break;
    case 1: neighbour_eta = eta + 1; break;
    case 2: neighbour_phi = wrap(phi - 1, in.n_phi); break;
    default: neighbour_phi = wrap(phi + 1, in.n_phi); break;
  }
  if (neighbour_eta < 0 || neighbour_eta >= in.n_eta) return;
  const size_t neighbour = size_t(neighbour_phi) * size_t(in.n_eta) + size_t(neighbour_eta);
  deposit.em[neighbour] += uint32_t(counts * leak);
}

// Hadronic core in one to three towers along phi.
void Generator::add_tau(const EventIn& in, Deposit& deposit) {
  const int eta = int(random_.below(uint32_t(in.n_eta)));
  const int phi = int(random_.below(uint32_t(in.n_phi)));
  const double counts = random_.uniform(10.0, 80.0) * kCountsPerGeV;
  const double had_fraction = random_.uniform(0.6, 0.95);
  const int width = 1 + int(random_.below(3));

  for (int step = 0; step < width; ++step) {
    const double share = step == 0 ? (width == 1 ? 1.0 : 0.7) : 0.3 / (width - 1);
    const uint32_t total = uint32_t(counts * share);
    const uint32_t had = uint32_t(total * had_fraction);
    const size_t index =
        size_t(wrap(phi + step, in.n_phi)) * size_t(in.n_eta) + size_t(eta);
    deposit.had[index] += had;
    deposit.em[index] += total - had;
    if (step == 0 && random_.chance(0.3)) deposit.fg[index] |= 2;
  }
}

void Generator::add_full_occupancy(const EventIn& in, Deposit& deposit) {
  const size_t size = size_t(in.n_eta) * size_t(in.n_phi);
  for (size_t index = 0; index < size; ++index) {
    deposit.em[index] = 1 + random_.below(kRawMax);
    deposit.had[index] = 1 + random_.below(kRawMax);
    deposit.fg[index] = uint8_t(random_.below(4));
  }
}

// TOWER WORDS

uint32_t tower_word(uint32_t em, uint32_t had, bool fg_em, bool fg_had, uint32_t quality) {
  return (clamp_raw(em) & 0x1FF) | ((clamp_raw(had) & 0x1FF) << 9) | (uint32_t(fg_em) << 18) |
         (uint32_t(fg_had) << 19) | ((quality & 0x3) << 20);
}

void set_tower(EventIn& in, int eta, int phi, uint32_t em, uint32_t had, bool fg_em,
               bool fg_had) {
  in.at(eta, phi) = tower_word(em, had, fg_em, fg_had);
}

// DIRECTED PATTERNS

void build_ring_plateau(EventIn& in, int eta, uint32_t em, uint32_t had) {
  for (int phi = 0; phi < in.n_phi; ++phi) set_tower(in, eta, phi, em, had);
}

void build_seam_pair(EventIn& in, int eta, uint32_t em, uint32_t had) {
  set_tower(in, eta, in.n_phi - 1, em, had);
  set_tower(in, eta, 0, em, had);
}

void build_eta_edges(EventIn& in, int phi, uint32_t em, uint32_t had) {
  set_tower(in, 0, phi, em, had);
  set_tower(in, in.n_eta - 1, phi, em, had);
}

void build_saturated(EventIn& in, int eta, int phi, bool em, bool had) {
  uint32_t& word = in.at(eta, phi);
  if (em) word = (word & ~0x1FFu) | kRawMax;
  if (had) word = (word & ~(0x1FFu << 9)) | (kRawMax << 9);
}

// Seeds five apart, plus one at the last phi two towers across the seam from phi 1.
void build_seed_column(EventIn& in, int eta, uint32_t em, uint32_t had) {
  for (int phi = 1; phi < in.n_phi; phi += 5) set_tower(in, eta, phi, em, had);
  set_tower(in, eta, in.n_phi - 1, em, had);
}

void build_seam_seeds(EventIn& in, int eta, uint32_t em, uint32_t had) {
  set_tower(in, eta, 4, em, had);
  set_tower(in, eta, in.n_phi - 1, em, had);
}

void build_all_saturated(EventIn& in) {
  for (uint32_t& word : in.word) word = tower_word(kRawMax, kRawMax);
}

// LANE FRAMES

uint16_t crc16_ccitt(const uint32_t* words, size_t count) {
  uint16_t crc = 0xFFFF;
  for (size_t index = 0; index < count; ++index) {
    for (int bit = 23; bit >= 0; --bit) {
      const bool feedback = (((crc >> 15) ^ (words[index] >> bit)) & 1) != 0;
      crc = uint16_t(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

uint32_t header_word(uint16_t bx) { return (0xBCu << 16) | (bx & 0xFFFu); }

uint32_t trailer_word(uint16_t crc) { return (0x7Cu << 16) | crc; }

std::vector<uint32_t> lane_frame(const EventIn& in, int phi, uint16_t bx) {
  std::vector<uint32_t> words;
  words.reserve(size_t(in.n_eta) + 2);
  words.push_back(header_word(bx));
  for (int eta = 0; eta < in.n_eta; ++eta) words.push_back(in.at(eta, phi) & 0xFFFFFF);
  words.push_back(trailer_word(crc16_ccitt(words.data(), words.size())));
  return words;
}

}  // namespace zvj
