#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "topo_model.h"

namespace {

using namespace topo;

constexpr double kPi = 3.14159265358979323846;
constexpr double kMassTolerance = 0.01;

int failures = 0;

void fail(const char* check, const std::string& detail) {
  if (failures < 20) std::printf("FAIL %s: %s\n", check, detail.c_str());
  ++failures;
}

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

double exact_m2(uint32_t et_a, uint32_t et_b, int deta, int dphi) {
  const double d = std::cosh(0.087 * deta) - std::cos(2.0 * kPi * dphi / 72.0);
  return 2.0 * (0.5 * et_a) * (0.5 * et_b) * d;
}

// TABLES
void check_tables() {
  const int64_t one = int64_t(1) << 18;
  if (cosh_entry(0) != one) fail("tables", format("COSH[0] = %lld", (long long)cosh_entry(0)));
  if (cos_entry(0) != one) fail("tables", format("COS[0] = %lld", (long long)cos_entry(0)));
  if (cos_entry(18) != 0) fail("tables", format("COS[18] = %lld", (long long)cos_entry(18)));
  if (cos_entry(36) != -one) fail("tables", format("COS[36] = %lld", (long long)cos_entry(36)));

  for (int k = 1; k < 64; ++k)
    if (cosh_entry(k) <= cosh_entry(k - 1)) fail("tables", format("COSH not increasing at %d", k));
  for (int k = 1; k <= 36; ++k)
    if (cos_entry(k) >= cos_entry(k - 1)) fail("tables", format("COS not decreasing at %d", k));
  for (int k = 0; k < 64; ++k)
    if (cosh_entry(k) < 0 || cosh_entry(k) >= (int64_t(1) << 25)) fail("tables", format("COSH[%d] over 25 bits", k));
  for (int k = 0; k <= 36; ++k)
    if (cos_entry(k) < -(int64_t(1) << 19) || cos_entry(k) >= (int64_t(1) << 19))
      fail("tables", format("COS[%d] over 20 bits signed", k));

  // cos(2 pi k / 72) = -cos(2 pi (36 - k) / 72), so the table is odd about 18
  for (int k = 0; k <= 36; ++k)
    if (cos_entry(k) != -cos_entry(36 - k)) fail("tables", format("COS[%d] != -COS[%d]", k, 36 - k));

  for (int deta = 0; deta < 64; ++deta)
    for (int dphi = 0; dphi <= 36; ++dphi) {
      const int64_t d = cosh_entry(deta) - cos_entry(dphi);
      const bool zero_expected = deta == 0 && dphi == 0;
      if (d < 0 || d >= (int64_t(1) << 25) || (d == 0) != zero_expected)
        fail("tables", format("D(%d, %d) = %lld", deta, dphi, (long long)d));
    }
}

// MASS CODE AGAINST DOUBLE PRECISION
std::vector<uint32_t> mass_ets(std::mt19937_64& random) {
  std::vector<uint32_t> ets = {4, 5, 6, 7, 8, 9, 11, 15, 16, 17, 31, 32, 33, 63, 64, 65, 100, 127, 128, 129,
                               255, 256, 257, 511, 512, 513, 1000, 1022, 1023, 1024, 2047, 2048, 2049, 4095,
                               4096, 8191, 8192, 16383, 16384, 32767, 32768, 32769, 50000, 65533, 65534, 65535};
  std::uniform_int_distribution<uint32_t> any(4, 65535);
  for (int i = 0; i < 24; ++i) ets.push_back(any(random));
  std::sort(ets.begin(), ets.end());
  ets.erase(std::unique(ets.begin(), ets.end()), ets.end());
  return ets;
}

void check_mass(std::mt19937_64& random) {
  const std::vector<uint32_t> ets = mass_ets(random);
  double worst = 0.0;
  uint32_t worst_a = 0, worst_b = 0, worst_code = 0;
  int worst_deta = 0, worst_dphi = 0;
  long cases = 0;

  for (const uint32_t et_a : ets)
    for (const uint32_t et_b : ets)
      for (int deta = 0; deta < 64; ++deta)
        for (int dphi = 0; dphi <= 36; ++dphi) {
          if (deta == 0 && dphi == 0) continue;
          const uint32_t code = mass_code(et_a, et_b, deta, dphi);
          const double m2 = exact_m2(et_a, et_b, deta, dphi);
          const double error = std::fabs(mass_code_gev2(code) - m2) / m2;
          ++cases;
          if (error > worst) {
            worst = error;
            worst_a = et_a;
            worst_b = et_b;
            worst_deta = deta;
            worst_dphi = dphi;
            worst_code = code;
          }
        }

  std::printf("mass: %ld cases, %zu ET codes from 4 to 65535, worst relative error %.4f %% at ET %u x %u, "
              "DETA %d, DPHI %d, code 0x%04X (%.6g GeV^2, double %.6g GeV^2)\n",
              cases, ets.size(), 100.0 * worst, worst_a, worst_b, worst_deta, worst_dphi, worst_code,
              mass_code_gev2(worst_code), exact_m2(worst_a, worst_b, worst_deta, worst_dphi));
  if (!(worst <= kMassTolerance)) fail("mass", format("worst relative error %.4f %% above 1 %%", 100.0 * worst));

  // Bound over every ET pair. The code loses at most 2^-15 in each mantissa
  // and 2^-10 in the fraction, and the tables add their own rounding.
  double table_worst = 0.0;
  int table_deta = 0, table_dphi = 0;
  for (int deta = 0; deta < 64; ++deta)
    for (int dphi = 0; dphi <= 36; ++dphi) {
      if (deta == 0 && dphi == 0) continue;
      const double exact = std::cosh(0.087 * deta) - std::cos(2.0 * kPi * dphi / 72.0);
      const double table = double(cosh_entry(deta) - cos_entry(dphi)) / double(1 << 18);
      const double error = std::fabs(table - exact) / exact;
      if (error > table_worst) {
        table_worst = error;
        table_deta = deta;
        table_dphi = dphi;
      }
    }
  const double truncation = 1.0 - (1.0 - std::ldexp(1.0, -15)) * (1.0 - std::ldexp(1.0, -15)) * (1.0 - std::ldexp(1.0, -10));
  const double bound = (1.0 + table_worst) / (1.0 - truncation) - 1.0;
  std::printf("mass: table rounding at most %.4f %% (DETA %d, DPHI %d), bound over every ET pair %.4f %%\n",
              100.0 * table_worst, table_deta, table_dphi, 100.0 * bound);
  if (!(bound <= kMassTolerance)) fail("mass", format("bound %.4f %% above 1 %%", 100.0 * bound));
}

// The code only truncates, so its value lies just below the product of the
// integer ETs and the table difference.
void check_mass_truncation(std::mt19937_64& random) {
  std::uniform_int_distribution<uint32_t> any_et(1, 65535);
  std::uniform_int_distribution<int> any_deta(0, 63), any_dphi(0, 36);
  for (int i = 0; i < 2000000; ++i) {
    const uint32_t et_a = any_et(random), et_b = any_et(random);
    const int deta = any_deta(random), dphi = any_dphi(random);
    const uint32_t code = mass_code(et_a, et_b, deta, dphi);
    const double d = double(cosh_entry(deta) - cos_entry(dphi));
    const double exact = double(et_a) * double(et_b) * d / double(1 << 19);
    if (d == 0) {
      if (code != 0) fail("mass truncation", format("D zero, code 0x%04X", code));
      continue;
    }
    const double value = mass_code_gev2(code);
    const double below = (exact - value) / exact;
    if (below < 0 || below > 0.00104) {
      fail("mass truncation",
           format("ET %u x %u, DETA %d, DPHI %d: code 0x%04X stands for %.9g, exact %.9g", et_a, et_b, deta,
                  dphi, code, value, exact));
      return;
    }
    if ((code >> 10) < 9) fail("mass truncation", format("code 0x%04X has e below 9", code));
  }
  if (mass_code(0, 100, 3, 3) != 0 || mass_code(100, 0, 3, 3) != 0 || mass_code(100, 100, 0, 0) != 0)
    fail("mass truncation", "zero product or difference gives a code");
}

// Window bound of the software rule, which must never exceed m^2.
uint32_t bound_code(double mass) {
  const double v = mass * mass * std::ldexp(1.0, 19);
  const int e = int(std::floor(std::log2(v)));
  const uint32_t f = uint32_t(std::floor((v / std::ldexp(1.0, e) - 1.0) * 1024.0));
  return uint32_t(e) << 10 | f;
}

void check_mass_order(std::mt19937_64& random) {
  for (uint32_t code = 1u << 10; code < 0xFFFF; ++code)
    if (!(mass_code_gev2(code + 1) > mass_code_gev2(code)))
      fail("mass order", format("code 0x%04X does not stand for more than 0x%04X", code + 1, code));

  // sweep of the ET product at every difference
  for (int deta = 0; deta < 64; ++deta)
    for (int dphi = 0; dphi <= 36; ++dphi) {
      if (deta == 0 && dphi == 0) continue;
      uint32_t previous = 0;
      for (uint32_t et = 1; et <= 65535; et += 1 + et / 64) {
        const uint32_t code = mass_code(et, et, deta, dphi);
        if (code < previous) fail("mass order", format("ET %u, DETA %d, DPHI %d: code falls", et, deta, dphi));
        previous = code;
      }
    }

  // sweep of the angle at fixed ETs, in order of the table difference
  std::vector<std::pair<int64_t, std::pair<int, int>>> angles;
  for (int deta = 0; deta < 64; ++deta)
    for (int dphi = 0; dphi <= 36; ++dphi) angles.push_back({cosh_entry(deta) - cos_entry(dphi), {deta, dphi}});
  std::sort(angles.begin(), angles.end());
  std::uniform_int_distribution<uint32_t> any_et(1, 65535);
  for (int round = 0; round < 200; ++round) {
    const uint32_t et_a = any_et(random), et_b = any_et(random);
    uint32_t previous = 0;
    for (const auto& angle : angles) {
      const uint32_t code = mass_code(et_a, et_b, angle.second.first, angle.second.second);
      if (code < previous)
        fail("mass order", format("ET %u x %u: code falls at DETA %d, DPHI %d", et_a, et_b, angle.second.first,
                                  angle.second.second));
      previous = code;
    }
  }

  // codes ordered as the double-precision masses, apart from ties inside the rounding
  std::uniform_int_distribution<int> any_deta(0, 63), any_dphi(1, 36);
  for (int i = 0; i < 200000; ++i) {
    const uint32_t a1 = any_et(random) | 4, b1 = any_et(random) | 4, a2 = any_et(random) | 4, b2 = any_et(random) | 4;
    const int e1 = any_deta(random), p1 = any_dphi(random), e2 = any_deta(random), p2 = any_dphi(random);
    const double m1 = exact_m2(a1, b1, e1, p1), m2 = exact_m2(a2, b2, e2, p2);
    const uint32_t c1 = mass_code(a1, b1, e1, p1), c2 = mass_code(a2, b2, e2, p2);
    if (m1 > 1.01 * m2 && c1 <= c2)
      fail("mass order", format("%.6g GeV^2 codes 0x%04X, %.6g GeV^2 codes 0x%04X", m1, c1, m2, c2));
  }

  // software window bounds
  for (double mass = 1.0; mass < 8000.0; mass *= 1.013) {
    const uint32_t code = bound_code(mass);
    const double value = mass_code_gev2(code);
    if (value > mass * mass || value < mass * mass * (1.0 - 1.0 / 1024.0))
      fail("mass bound", format("%.4g GeV: code 0x%04X stands for %.6g GeV^2", mass, code, value));
  }
}

// FRAME PACKING
struct Entry {
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  bool iso = false;
  bool fg = false;
  bool sat = false;  // jet bit 29
};

struct Frame {
  BeatData header{};
  std::array<Entry, 12> jets;
  std::array<Entry, 8> egs;
  std::array<Entry, 8> taus;
};

void put(std::array<uint64_t, 12>& list, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint64_t mask = uint64_t(1) << (bit % 64);
    if ((value >> i) & 1)
      list[size_t(bit / 64)] |= mask;
    else
      list[size_t(bit / 64)] &= ~mask;
  }
}

uint64_t jet_bits(const Entry& entry) {
  return (entry.et & 0xFFFF) | uint64_t(entry.eta & 0x3F) << 16 | uint64_t(entry.phi & 0x7F) << 22 |
         uint64_t(entry.sat) << 29;
}

uint64_t cluster_bits(const Entry& entry) {
  return (entry.et & 0x3FF) | uint64_t(entry.eta & 0x3F) << 10 | uint64_t(entry.phi & 0x7F) << 16 |
         uint64_t(entry.iso) << 23 | uint64_t(entry.fg) << 24;
}

std::array<BeatData, 3> pack(const Frame& frame) {
  std::array<uint64_t, 12> list{};
  for (int k = 0; k < 12; ++k) put(list, 30 * k, 30, jet_bits(frame.jets[size_t(k)]));
  for (int k = 0; k < 8; ++k) put(list, 360 + 25 * k, 25, cluster_bits(frame.egs[size_t(k)]));
  for (int k = 0; k < 8; ++k) put(list, 560 + 25 * k, 25, cluster_bits(frame.taus[size_t(k)]));
  std::array<BeatData, 3> beats{};
  for (int b = 0; b < 3; ++b)
    for (int w = 0; w < 4; ++w) beats[size_t(b)][size_t(w)] = list[size_t(4 * b + w)];
  return beats;
}

Frame random_frame(std::mt19937_64& random, int n_eta, double fill) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<int> eta(0, n_eta - 1), phi(0, 71);
  auto entry = [&](uint32_t et_max) {
    Entry e;
    if (unit(random) >= fill) return e;
    const double r = unit(random);
    e.et = r < 0.1 ? et_max : uint32_t(1 + unit(random) * unit(random) * (et_max - 1));
    e.eta = eta(random);
    e.phi = phi(random);
    e.iso = unit(random) < 0.5;
    e.fg = unit(random) < 0.5;
    e.sat = e.et == et_max;
    return e;
  };
  Frame frame;
  for (auto& jet : frame.jets) {
    jet = entry(0xFFFF);
    jet.iso = jet.fg = false;
  }
  for (auto& eg : frame.egs) eg = entry(0x3FF);
  for (auto& tau : frame.taus) tau = entry(0x3FF);
  frame.header[0] = random();
  frame.header[1] = random();
  return frame;
}

bool same_object(const Object& object, const Entry& entry, int list, int rank, bool cluster) {
  if (object.list != list || object.rank != rank || object.present != (entry.et != 0)) return false;
  if (!object.present) return true;
  return object.et == entry.et && object.eta == entry.eta && object.phi == entry.phi &&
         object.iso == (cluster && entry.iso) && object.fg == (cluster && entry.fg) &&
         object.sat == (cluster ? entry.et == 0x3FF : entry.sat);
}

void check_unpack(std::mt19937_64& random) {
  const Params full;
  Params reduced;
  reduced.n_jets = 4;
  reduced.n_egs = 2;
  reduced.n_taus = 2;
  reduced.n_algo = 4;
  reduced.n_eta = 32;

  for (const Params& params : {full, reduced})
    for (int round = 0; round < 3000; ++round) {
      const Frame frame = random_frame(random, params.n_eta, 0.7);
      const auto beats = pack(frame);
      const std::vector<Object> objects = unpack(params, beats[0], beats[1], beats[2]);
      if (int(objects.size()) != params.slots()) {
        fail("unpack", format("%zu slots for %d", objects.size(), params.slots()));
        return;
      }
      int slot = 0;
      for (int k = 0; k < params.n_jets; ++k, ++slot)
        if (!same_object(objects[size_t(slot)], frame.jets[size_t(k)], kJet, k, false))
          fail("unpack", format("round %d, jet %d", round, k));
      for (int k = 0; k < params.n_egs; ++k, ++slot)
        if (!same_object(objects[size_t(slot)], frame.egs[size_t(k)], kEg, k, true))
          fail("unpack", format("round %d, e/gamma %d", round, k));
      for (int k = 0; k < params.n_taus; ++k, ++slot)
        if (!same_object(objects[size_t(slot)], frame.taus[size_t(k)], kTau, k, true))
          fail("unpack", format("round %d, tau %d", round, k));
      if (index_out_of_range(params, objects)) fail("unpack", format("round %d: index error on a legal frame", round));

      const Header header = header_of(frame.header);
      const uint64_t word = frame.header[0];
      if (header.bx != (word & 0xFFF) || header.evnum != ((word >> 16) & 0xFFFFFF) ||
          header.flags != ((word >> 40) & 0x1F))
        fail("header", format("round %d", round));
    }

  // index range, only for present objects
  Frame frame;
  frame.taus[1] = {5, 40, 3, false, false, false};
  auto beats = pack(frame);
  if (!index_out_of_range(reduced, unpack(reduced, beats[0], beats[1], beats[2])))
    fail("index", "tau 1 at eta 40 accepted at N_ETA 32");
  if (index_out_of_range(full, unpack(full, beats[0], beats[1], beats[2])))
    fail("index", "tau 1 at eta 40 refused at N_ETA 64");
  frame.taus[1].phi = 72;
  beats = pack(frame);
  if (!index_out_of_range(full, unpack(full, beats[0], beats[1], beats[2]))) fail("index", "phi 72 accepted");
  frame.taus[1].et = 0;
  beats = pack(frame);
  if (index_out_of_range(reduced, unpack(reduced, beats[0], beats[1], beats[2])))
    fail("index", "absent entry with phi 72 counted");
  frame.jets[5] = {9, 63, 127, false, false, false};
  beats = pack(frame);
  if (index_out_of_range(reduced, unpack(reduced, beats[0], beats[1], beats[2])))
    fail("index", "jet 5 read at N_JETS 4");
  if (!index_out_of_range(full, unpack(full, beats[0], beats[1], beats[2]))) fail("index", "jet 5 at phi 127 accepted");
}

// JUDGING
Leg random_leg(std::mt19937_64& random) {
  std::uniform_int_distribution<int> list(0, 3), rank(0, 13), eta(0, 63), bit(0, 1);
  std::uniform_int_distribution<uint32_t> et(0, 600);
  Leg leg;
  leg.list = list(random) == 3 && bit(random) ? 3 : list(random) % 3;
  leg.rank = rank(random);
  leg.iso = bit(random) && bit(random);
  leg.eta_min = bit(random) ? 0 : eta(random) / 2;
  leg.eta_max = bit(random) ? 63 : 32 + eta(random) / 2;
  leg.et_min = bit(random) ? 0 : et(random);
  return leg;
}

Algo random_algo(std::mt19937_64& random) {
  std::uniform_int_distribution<int> small(0, 20), dphi(0, 36), bit(0, 1);
  std::uniform_int_distribution<uint32_t> mass(9 << 10, 40 << 10);
  Algo algo;
  algo.enable = bit(random) || bit(random);
  algo.leg_a = random_leg(random);
  algo.leg_b = random_leg(random);
  algo.deta_min = bit(random) ? 0 : small(random) / 4;
  algo.deta_max = bit(random) ? 63 : small(random) + 5;
  algo.dphi_min = bit(random) ? 0 : dphi(random) / 4;
  algo.dphi_max = bit(random) ? 36 : dphi(random);
  algo.dr2_min = bit(random) ? 0 : small(random) * 4;
  algo.dr2_max = bit(random) ? 8191 : small(random) * 60;
  const uint32_t m1 = mass(random), m2 = mass(random);
  algo.mass_min = bit(random) ? 0 : std::min(m1, m2);
  algo.mass_max = bit(random) ? 0xFFFF : std::max(m1, m2);
  return algo;
}

Algo swapped(Algo algo) {
  std::swap(algo.leg_a, algo.leg_b);
  return algo;
}

void check_judge(std::mt19937_64& random) {
  const Params params;
  int fired_bits = 0;
  for (int round = 0; round < 4000; ++round) {
    const Frame frame = random_frame(random, params.n_eta, 0.6);
    const auto beats = pack(frame);
    const std::vector<Object> objects = unpack(params, beats[0], beats[1], beats[2]);
    std::vector<Algo> set, mirror;
    for (int a = 0; a < params.n_algo; ++a) {
      set.push_back(random_algo(random));
      mirror.push_back(swapped(set.back()));
    }
    const uint32_t fired = judge(params, objects, set);
    if (fired != judge(params, objects, mirror))
      fail("judge", format("round %d: legs swapped change 0x%02X", round, fired));
    std::vector<Object> reversed(objects.rbegin(), objects.rend());
    if (fired != judge(params, reversed, set)) fail("judge", format("round %d: slot order changes 0x%02X", round, fired));
    for (int a = 0; a < params.n_algo; ++a)
      if (((fired >> a) & 1) && !set[size_t(a)].enable) fail("judge", format("round %d: disabled algorithm %d fired", round, a));
    fired_bits += __builtin_popcount(fired);
  }
  if (fired_bits < 100) fail("judge", format("random settings fired only %d times", fired_bits));

  // directed pair: jet 0 and e/gamma 0
  Frame frame;
  frame.jets[0] = {200, 10, 70, false, false, false};
  frame.egs[0] = {30, 12, 2, true, false, false};
  const auto beats = pack(frame);
  const std::vector<Object> objects = unpack(params, beats[0], beats[1], beats[2]);
  const PairQuantities pair = pair_quantities(objects[0], objects[12]);
  if (pair.deta != 2 || pair.dphi != 4 || pair.dr2 != 20) fail("judge", "pair of jet 0 and e/gamma 0");
  if (pair.mass != mass_code(200, 30, 2, 4)) fail("judge", "pair mass");

  Algo algo;
  algo.enable = true;
  algo.leg_a = {kJet, 1, false, 0, 63, 200};
  algo.leg_b = {kEg, 1, true, 12, 12, 30};
  algo.deta_min = algo.deta_max = 2;
  algo.dphi_min = algo.dphi_max = 4;
  algo.dr2_min = algo.dr2_max = 20;
  algo.mass_min = algo.mass_max = pair.mass;
  struct Case {
    const char* name;
    void (*change)(Algo&);
    bool fires;
  };
  const Case cases[] = {
      {"exact windows", [](Algo&) {}, true},
      {"legs swapped", [](Algo& a) { std::swap(a.leg_a, a.leg_b); }, true},
      {"disabled", [](Algo& a) { a.enable = false; }, false},
      {"rank limit 0", [](Algo& a) { a.leg_a.rank = 0; }, false},
      {"LIST 3", [](Algo& a) { a.leg_b.list = kNone; }, false},
      {"ET minimum above", [](Algo& a) { a.leg_a.et_min = 201; }, false},
      {"eta window above", [](Algo& a) { a.leg_b.eta_min = 13; a.leg_b.eta_max = 20; }, false},
      {"jet leg asks isolation", [](Algo& a) { a.leg_a.iso = true; }, false},
      {"both legs e/gamma", [](Algo& a) { a.leg_a = a.leg_b; }, false},
      {"DETA below", [](Algo& a) { a.deta_min = 3; a.deta_max = 9; }, false},
      {"DPHI above", [](Algo& a) { a.dphi_max = 3; a.dphi_min = 0; }, false},
      {"DR2 above", [](Algo& a) { a.dr2_max = 19; a.dr2_min = 0; }, false},
      {"MASS below", [](Algo& a) { a.mass_min += 1; a.mass_max = 0xFFFF; }, false},
      {"MASS above", [](Algo& a) { a.mass_max -= 1; a.mass_min = 0; }, false},
  };
  for (const Case& c : cases) {
    Algo changed = algo;
    c.change(changed);
    const uint32_t fired = judge(params, objects, {Algo{}, Algo{}, changed});
    if (fired != (c.fires ? 4u : 0u)) fail("judge", format("%s: bits 0x%02X", c.name, fired));
  }

  // one object never pairs with itself
  Frame single;
  single.jets[0] = {500, 10, 10, false, false, false};
  const auto single_beats = pack(single);
  Algo any;
  any.enable = true;
  any.leg_a = any.leg_b = {kJet, 15, false, 0, 63, 0};
  any.deta_max = 63;
  any.dphi_max = 63;
  any.dr2_max = 8191;
  any.mass_max = 0xFFFF;
  if (judge(params, unpack(params, single_beats[0], single_beats[1], single_beats[2]), {any}) != 0)
    fail("judge", "a single object fired");
}

// BLOCK
struct Bench {
  Block block;
  Outputs out;
  int64_t cycle = 0;
  explicit Bench(const Params& params) : block(params) {}
  Outputs step(const Inputs& in) {
    out = block.step(in);
    ++cycle;
    return out;
  }
};

Inputs idle() { return Inputs{}; }

Inputs beat(const BeatData& data, bool first, bool last) {
  Inputs in;
  in.gt_valid = true;
  in.gt_first = first;
  in.gt_last = last;
  in.gt_data = data;
  return in;
}

// Frame that fires algorithm 0 of fire_set().
std::array<BeatData, 5> firing_frame(uint32_t bx) {
  Frame frame;
  frame.jets[0] = {100, 5, 10, false, false, false};
  frame.jets[1] = {80, 7, 20, false, false, false};
  const auto lists = pack(frame);
  std::array<BeatData, 5> beats{};
  beats[0][0] = bx | uint64_t(0xABCDEF) << 16 | uint64_t(0x12) << 40;
  for (int b = 0; b < 3; ++b) beats[size_t(b + 1)] = lists[size_t(b)];
  return beats;
}

Algo fire_algo() {
  Algo algo;
  algo.enable = true;
  algo.leg_a = algo.leg_b = {kJet, 12, false, 0, 63, 0};
  algo.deta_max = 63;
  algo.dphi_max = 36;
  algo.dr2_max = 8191;
  algo.mass_max = 0xFFFF;
  return algo;
}

// APB helpers hold the bench at the cycle of completion.
Outputs apb(Bench& bench, bool write, uint32_t address, uint32_t data = 0, uint32_t strobes = 0xF) {
  Inputs in;
  in.psel = true;
  in.pwrite = write;
  in.paddr = address;
  in.pwdata = data;
  in.pstrb = strobes;
  bench.step(in);
  in.penable = true;
  for (int i = 0; i < 5; ++i)
    if (bench.step(in).pready) return bench.out;
  fail("apb", format("no PREADY for address 0x%03X", address));
  return bench.out;
}

void check_block() {
  Params params;
  params.n_algo = 4;
  params.n_jets = 4;
  params.n_egs = 2;
  params.n_taus = 2;
  params.n_eta = 32;

  // decision latency, header, FIRED delay
  {
    Bench bench(params);
    Inputs reset;
    reset.rst_n = false;
    bench.step(reset);
    for (const auto& w : algo_writes(0, fire_algo())) apb(bench, true, w.first, w.second);
    if (apb(bench, true, reg::kCommit, 1).pslverr) fail("block", "COMMIT refused with PENDING low");
    if (apb(bench, false, reg::kStatus).prdata != 1) fail("block", "PENDING low after COMMIT");
    if (!apb(bench, true, reg::kAlgo + reg::kMass, 5).pslverr) fail("block", "staging write taken while PENDING");

    const auto frame = firing_frame(0x7A5);
    const int64_t first = bench.cycle;
    for (int b = 0; b < 5; ++b) bench.step(beat(frame[size_t(b)], b == 0, b == 4));
    int64_t decided = -1;
    for (int i = 0; i < 40; ++i) {
      if (bench.step(idle()).dec_valid) {
        if (decided >= 0) fail("block", "two decisions for one frame");
        decided = bench.cycle - 1;
        if (bench.out.dec_bx != 0x7A5 || bench.out.dec_event != 0xABCDEF || bench.out.dec_flags != 0x12 ||
            bench.out.dec_error || bench.out.dec_algo != 1)
          fail("block", "decision fields");
        if (bench.block.counter(reg::kFired) != 1) fail("block", "FIRED[0] not seen in the cycle after the decision");
      }
    }
    if (decided != first + 32) fail("block", format("decision %lld cycles after the first beat", (long long)(decided - first)));
    if (apb(bench, false, reg::kStatus).prdata != 0) fail("block", "PENDING still high after the frame");
    if (apb(bench, false, reg::kFrames).prdata != 1) fail("block", "FRAMES");
    if (apb(bench, false, reg::kAlgo + reg::kMass).prdata != 0xFFFF0000) fail("block", "refused write changed MASS");
    if (!apb(bench, false, reg::kFired + 4 * 4).pslverr) fail("block", "FIRED[4] mapped at N_ALGO 4");
  }

  // counter delays: FRAMES seen from sample cycle F + 2, MALFORMED and STICKY from F + 6
  struct Delay {
    uint32_t address;
    int delay;
    uint32_t value;
  };
  for (const Delay& delay : {Delay{reg::kFrames, 2, 1}, Delay{reg::kMalformed, 6, 1}, Delay{reg::kSticky, 6, 1}})
    for (int sample = 1; sample <= 9; ++sample) {
      Bench bench(params);
      const auto frame = firing_frame(1);
      uint32_t seen = 0xDEAD;
      for (int c = 0; c <= sample + 2; ++c) {
        Inputs in = c <= 4 ? beat(frame[size_t(c)], c == 0, false) : idle();  // last missing
        if (c >= sample) {
          in.psel = in.penable = true;
          in.paddr = delay.address;
        }
        const Outputs out = bench.step(in);
        if (out.pready) seen = out.prdata;
      }
      const uint32_t expected = sample >= delay.delay ? delay.value : 0;
      if (seen != expected)
        fail("block", format("register 0x%03X read 0x%X with sample cycle F + %d", delay.address, seen, sample));
    }

  // CLEAR drops an increment of its own cycle, keeps one of the next
  for (int offset = -1; offset <= 1; ++offset) {
    Bench bench(params);
    const int64_t first = 10;
    const int64_t clear_cycle = first + 1 + offset;  // FRAMES made at the end of F + 1
    const auto frame = firing_frame(1);
    for (int64_t c = 0; c < first + 20; ++c) {
      Inputs in = c >= first && c < first + 5 ? beat(frame[size_t(c - first)], c == first, c == first + 4) : idle();
      if (c == clear_cycle - 1) {
        in.psel = true;
        in.pwrite = true;
        in.paddr = reg::kControl;
        in.pwdata = 1;
        in.pstrb = 1;
      } else if (c == clear_cycle) {
        in.psel = in.penable = in.pwrite = true;
        in.paddr = reg::kControl;
        in.pwdata = 1;
        in.pstrb = 1;
      }
      bench.step(in);
    }
    const uint32_t frames = bench.block.counter(reg::kFrames);
    if (frames != (offset >= 0 ? 0u : 1u))
      fail("block", format("CLEAR at F + %d leaves FRAMES %u", int(1 + offset), frames));
  }

  // commit window: a commit completing in the cycle of an opening first beat applies to it
  for (int offset = -1; offset <= 1; ++offset) {
    Bench bench(params);
    for (const auto& w : algo_writes(0, fire_algo())) apb(bench, true, w.first, w.second);
    const int64_t first = bench.cycle + 4;
    const int64_t commit_cycle = first + offset;
    const auto frame = firing_frame(1);
    const auto second = firing_frame(2);
    std::vector<uint32_t> decisions;
    std::vector<bool> pending;
    for (int64_t c = bench.cycle; c < first + 60; ++c) {
      Inputs in = idle();
      if (c >= first && c < first + 5) in = beat(frame[size_t(c - first)], c == first, c == first + 4);
      if (c >= first + 11 && c < first + 16) in = beat(second[size_t(c - first - 11)], c == first + 11, c == first + 15);
      if (c == commit_cycle - 1 || c == commit_cycle) {
        in.psel = true;
        in.penable = c == commit_cycle;
        in.pwrite = true;
        in.paddr = reg::kCommit;
        in.pwdata = 1;
        in.pstrb = 1;
      }
      if (bench.step(in).dec_valid) decisions.push_back(bench.out.dec_algo);
      pending.push_back(bench.block.pending());
    }
    const int64_t taken = offset <= 0 ? first : first + 11;
    for (size_t i = 0; i < pending.size(); ++i) {
      const int64_t held = first - 4 + int64_t(i) + 1;
      if (pending[i] != (held >= commit_cycle + 1 && held <= taken + 1))
        fail("block", format("commit at F %+d: PENDING %d in F %+lld", offset, int(pending[i]), (long long)(held - first)));
    }
    const uint32_t expect_first = offset <= 0 ? 1u : 0u;
    if (decisions.size() != 2 || decisions[0] != expect_first || decisions[1] != 1)
      fail("block", format("commit at F %+d: decisions wrong", offset));
  }

  // refused and stray beats, spacing and reset
  {
    Bench bench(params);
    const auto frame = firing_frame(3);
    int opened = 0, refused = 0, stray = 0, decisions = 0;
    auto run = [&](const Inputs& in) {
      if (bench.step(in).dec_valid) ++decisions;
      opened += bench.block.events().opened;
      refused += bench.block.events().refused;
      stray += bench.block.events().stray;
    };
    for (int b = 0; b < 5; ++b) run(beat(frame[size_t(b)], b == 0, b == 4));  // opens at 0
    for (int c = 5; c < 10; ++c) run(beat(frame[0], c == 7, false));        // 5, 6 stray, 7 refused, 8, 9 in it
    run(beat(frame[0], false, false));                                       // 10 in the refused frame
    for (int b = 0; b < 5; ++b) run(beat(frame[size_t(b)], b == 0, b == 4));  // opens at 11
    run(beat(frame[0], false, false));                                       // 16 stray
    if (opened != 2 || refused != 1 || stray != 3)
      fail("block", format("opened %d, refused %d, stray %d", opened, refused, stray));
    Inputs reset;
    reset.rst_n = false;
    run(reset);
    for (int c = 0; c < 40; ++c) run(idle());
    if (decisions != 0) fail("block", format("%d decisions after reset cut the frames", decisions));
    if (bench.block.counter(reg::kFrames) != 0 || bench.block.counter(reg::kSticky) != 0)
      fail("block", "counts made after reset");
    run(beat(frame[1], false, false));
    run(beat(frame[0], true, false));
    if (stray != 4 || opened != 3) fail("block", "beats after reset");
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else {
      std::fprintf(stderr, "usage: %s [--seed N]\n", argv[0]);
      return 2;
    }
  }
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::mt19937_64 random(seed);

  check_tables();
  check_mass(random);
  check_mass_truncation(random);
  check_mass_order(random);
  check_unpack(random);
  check_judge(random);
  check_block();

  if (failures) {
    std::printf("topo model check: %d failures (seed %llu)\n", failures, (unsigned long long)seed);
    return 1;
  }
  std::printf("topo model check passed (seed %llu)\n", (unsigned long long)seed);
  return 0;
}
