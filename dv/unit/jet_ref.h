#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <random>
#include <vector>

#include "unit_tb.h"

namespace unit {

struct CalTower {
  uint32_t em = 0;
  uint32_t had = 0;
  uint32_t et = 0;
  uint32_t fg = 0;
  bool sat = false;
  bool dead = false;
};

inline CalTower make_tower(uint32_t em, uint32_t had, uint32_t fg) {
  CalTower tower;
  tower.em = std::min<uint32_t>(em, 511);
  tower.had = std::min<uint32_t>(had, 511);
  tower.et = tower.em + tower.had;
  tower.fg = fg & 0xF;
  tower.sat = tower.em == 511 || tower.had == 511;
  return tower;
}

inline CalTower dead_tower() {
  CalTower tower;
  tower.dead = true;
  return tower;
}

// One event of calibrated towers, index phi * N_ETA + eta.
struct CalGrid {
  std::vector<CalTower> tower = std::vector<CalTower>(N_ETA * N_PHI);
  std::vector<uint32_t> rho = std::vector<uint32_t>(N_ETA, 0);
  CalTower& at(int eta, int phi) { return tower[phi * N_ETA + eta]; }
  const CalTower& at(int eta, int phi) const { return tower[phi * N_ETA + eta]; }
};

// TOWER PATTERNS
inline void add_noise(CalGrid& grid, std::mt19937_64& rng, int level, double dead_rate) {
  std::geometric_distribution<int> noise(1.0 / (1.0 + level));
  std::uniform_real_distribution<double> unit_draw(0.0, 1.0);
  for (int phi = 0; phi < N_PHI; ++phi)
    for (int eta = 0; eta < N_ETA; ++eta) {
      if (unit_draw(rng) < dead_rate) {
        grid.at(eta, phi) = dead_tower();
        continue;
      }
      grid.at(eta, phi) = make_tower(noise(rng), noise(rng), static_cast<uint32_t>(rng()));
    }
}

inline void add_blob(CalGrid& grid, std::mt19937_64& rng, int eta, int phi, uint32_t peak) {
  std::uniform_int_distribution<int> spread(1, 4);
  const int width = spread(rng);
  for (int de = -width; de <= width; ++de)
    for (int dp = -width; dp <= width; ++dp) {
      const int column = eta + de;
      if (column < 0 || column >= N_ETA) continue;
      const int lane = (phi + dp + N_PHI) % N_PHI;
      CalTower& tower = grid.at(column, lane);
      if (tower.dead) continue;
      const uint32_t distance = static_cast<uint32_t>(std::max(std::abs(de), std::abs(dp)));
      const uint32_t share = peak >> (2 * distance);
      const uint32_t em_share = share * static_cast<uint32_t>(rng() % 4) / 4;
      tower = make_tower(tower.em + em_share, tower.had + share - em_share, tower.fg);
    }
}

// PILE-UP ESTIMATE
inline uint32_t pile_up_rho(const CalGrid& grid, int eta, uint32_t pu_threshold) {
  uint64_t sum = 0;
  uint64_t count = 0;
  for (int phi = 0; phi < N_PHI; ++phi) {
    const CalTower& tower = grid.at(eta, phi);
    if (tower.dead || tower.et >= pu_threshold) continue;
    sum += tower.et;
    ++count;
  }
  const uint64_t recip = count == 0 ? 0 : ((1ull << 19) + count) / (2 * count);
  return static_cast<uint32_t>((sum * recip + (1ull << 13)) >> 14);
}

// JET RULES
struct JetResult {
  std::vector<JetWord> jets;
  std::vector<uint32_t> sum9 = std::vector<uint32_t>(N_ETA * N_PHI, 0);
  std::vector<uint32_t> nsat9 = std::vector<uint32_t>(N_ETA * N_PHI, 0);
};

inline bool comes_before(int eta_a, int phi_a, int eta_b, int phi_b) {
  return eta_a < eta_b || (eta_a == eta_b && phi_a < phi_b);
}

inline JetResult find_jets_ref(const CalGrid& grid, uint32_t jet_seed) {
  JetResult result;
  for (int eta = 0; eta < N_ETA; ++eta) {
    uint64_t pile_up = 0;
    for (int column = eta - 4; column <= eta + 4; ++column)
      if (column >= 0 && column < N_ETA) pile_up += grid.rho[column];
    const uint64_t subtract = (9 * pile_up + 8) >> 4;

    for (int phi = 0; phi < N_PHI; ++phi) {
      const uint32_t centre = grid.at(eta, phi).et;
      bool seed = centre >= jet_seed;
      uint64_t sum = 0;
      uint32_t saturated = 0;

      for (int column = eta - 4; column <= eta + 4; ++column) {
        if (column < 0 || column >= N_ETA) continue;
        for (int offset = -4; offset <= 4; ++offset) {
          const int neighbour = (phi + offset + N_PHI) % N_PHI;
          const CalTower& tower = grid.at(column, neighbour);
          sum += tower.et;
          saturated += tower.sat ? 1 : 0;
          if (column == eta && offset == 0) continue;
          if (comes_before(column, neighbour, eta, phi)) {
            if (!(centre > tower.et)) seed = false;
          } else if (!(centre >= tower.et)) {
            seed = false;
          }
        }
      }

      result.sum9[phi * N_ETA + eta] = static_cast<uint32_t>(sum);
      result.nsat9[phi * N_ETA + eta] = saturated;
      const uint64_t et = sum > subtract ? sum - subtract : 0;
      if (!seed || (saturated == 0 && et == 0)) continue;
      JetWord jet;
      jet.eta = eta;
      jet.phi = phi;
      jet.sat = saturated > 0;
      jet.et = jet.sat ? 0xFFFF : static_cast<uint32_t>(std::min<uint64_t>(et, 0xFFFF));
      result.jets.push_back(jet);
    }
  }
  return result;
}

}  // namespace unit
