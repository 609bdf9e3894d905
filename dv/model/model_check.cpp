#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "zvj_gen.h"
#include "zvj_model.h"

using namespace zvj;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kUnitGeV = 1.0 / 65536.0;  // X and Y
constexpr double kMetLsbGeV = 0.125;

struct Grid {
  int n_eta;
  int n_phi;
};

const Grid kGrids[] = {{64, 72}, {16, 24}};

int g_checks = 0;
int g_failures = 0;

void check(bool condition, const std::string& what) {
  ++g_checks;
  if (condition) return;
  ++g_failures;
  if (g_failures <= 20) std::printf("FAIL %s\n", what.c_str());
}

std::string grid_name(const Grid& grid) {
  return std::to_string(grid.n_eta) + "x" + std::to_string(grid.n_phi);
}

int phi_distance(int a, int b, int n_phi) {
  const int d = std::abs(a - b) % n_phi;
  return std::min(d, n_phi - d);
}

EventIn empty_event(const Grid& grid) {
  EventIn in;
  in.init(grid.n_eta, grid.n_phi);
  return in;
}

bool met_within_target(uint32_t met, double exact_gev) {
  return std::fabs(met * kMetLsbGeV - exact_gev) <= 0.25 + 0.002 * exact_gev;
}

int angle_error(uint32_t angle, double radians) {
  double turns = radians / (2.0 * kPi);
  turns -= std::floor(turns);
  const int expected = int(std::lround(turns * 4096.0)) % 4096;
  const int d = std::abs(int(angle) - expected) % 4096;
  return std::min(d, 4096 - d);
}

// CONSTANTS

void check_phi_table(int n_phi) {
  const int m = n_phi / 6;
  const std::string grid = "N_PHI=" + std::to_string(n_phi);
  std::vector<int32_t> c(n_phi), s(n_phi);
  for (int p = 0; p < n_phi; ++p) {
    c[p] = cos_const(p, n_phi);
    s[p] = sin_const(p, n_phi);
  }

  // Range and accuracy
  for (int p = 0; p < n_phi; ++p) {
    const std::string at = grid + " p=" + std::to_string(p);
    check(c[p] >= -32768 && c[p] <= 32767, "C[p] fits 16 bits signed, " + at);
    check(s[p] >= -32768 && s[p] <= 32767, "S[p] fits 16 bits signed, " + at);
    const double angle = (p + 0.5) * 2.0 * kPi / n_phi;
    check(std::fabs(c[p] - 32768.0 * std::cos(angle)) <= 1.0, "C[p] within 1 LSB, " + at);
    check(std::fabs(s[p] - 32768.0 * std::sin(angle)) <= 1.0, "S[p] within 1 LSB, " + at);
    if (p < m) {
      check(std::fabs(c[p] - 32768.0 * std::cos(angle)) <= 0.5, "C[p] rounding, " + at);
    }
  }

  // Mirror images and half turn
  for (int p = 0; p < n_phi; ++p) {
    const std::string at = grid + " p=" + std::to_string(p);
    check(c[n_phi - 1 - p] == c[p], "C mirror about phi 0, " + at);
    check(s[n_phi - 1 - p] == -s[p], "S mirror about phi 0, " + at);
    check(c[(3 * m - 1 - p + n_phi) % n_phi] == -c[p], "C mirror about 90 degrees, " + at);
    check(s[(3 * m - 1 - p + n_phi) % n_phi] == s[p], "S mirror about 90 degrees, " + at);
    check(s[p] == c[(3 * m / 2 - 1 - p + n_phi) % n_phi], "S from C at the quarter turn, " + at);
  }

  // Lane sets that cancel exactly
  for (int p = 0; p < 3 * m; ++p) {
    const std::string at = grid + " p=" + std::to_string(p);
    check(c[p] + c[p + 3 * m] == 0, "C sums to zero at 180 degrees, " + at);
    check(s[p] + s[p + 3 * m] == 0, "S sums to zero at 180 degrees, " + at);
  }
  for (int p = 0; p < 2 * m; ++p) {
    const std::string at = grid + " p=" + std::to_string(p);
    check(c[p] + c[p + 2 * m] + c[p + 4 * m] == 0, "C sums to zero at 120 degrees, " + at);
    check(s[p] + s[p + 2 * m] + s[p + 4 * m] == 0, "S sums to zero at 120 degrees, " + at);
  }
}

void check_constants() {
  for (int n_phi = 12; n_phi <= 144; n_phi += 12) check_phi_table(n_phi);

  double gain = 1.0;
  for (int i = 0; i < kCordicIterations; ++i) gain *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  check(std::lround(32768.0 / gain) == kCordicGain, "CORDIC gain constant 19898");
  check(cordic_angle_const(0) == 8192, "A[0] is one eighth of a turn");
  for (int i = 1; i < kCordicIterations; ++i) {
    check(cordic_angle_const(i) < cordic_angle_const(i - 1) && cordic_angle_const(i) > 0,
          "A[i] decreasing, i=" + std::to_string(i));
  }

  check(recip(0) == 0, "RECIP[0] = 0");
  for (int n = 1; n <= 72; ++n) {
    const double exact = 262144.0 / n;
    check(std::fabs(double(recip(n)) - exact) <= 0.5, "RECIP[n] rounding, n=" + std::to_string(n));
  }

  for (uint32_t raw = 0; raw <= kRawMax; ++raw) {
    check(calibrate_value(raw, 0x400) == raw, "unity gain keeps raw " + std::to_string(raw));
    const uint32_t doubled = calibrate_value(raw, 0x800);
    check(doubled == std::min<uint32_t>(2 * raw, kRawMax), "gain 2.0, raw " + std::to_string(raw));
  }
  check(calibrate_value(kRawMax, 0x100) == kRawMax, "raw 511 stays saturated at gain 0.25");
  check(calibrate_value(510, 0x100) == 128, "gain 0.25 rounds 127.5 up");

  const uint32_t text[3] = {0x313233, 0x343536, 0x373839};
  check(crc16_ccitt(text, 3) == 0x29B1, "CRC-16/CCITT check value of \"123456789\"");
}

// TOP-K

template <class T>
bool same_list(const std::vector<T>& a, const std::vector<T>& b) {
  if (a.size() != b.size()) return false;
  for (size_t i = 0; i < a.size(); ++i) {
    if (a[i].et != b[i].et || a[i].eta != b[i].eta || a[i].phi != b[i].phi) return false;
  }
  return true;
}

void check_top_k(Random& random) {
  for (int trial = 0; trial < 2000; ++trial) {
    const uint32_t count = random.below(60);
    const uint32_t et_range = 1 + random.below(trial % 2 ? 4 : 70000);
    std::vector<Jet> jets;
    std::vector<Cluster> clusters;
    std::vector<int> taken(64 * 72, 0);
    for (uint32_t j = 0; j < count; ++j) {
      int eta, phi;
      do {
        eta = int(random.below(64));
        phi = int(random.below(72));
      } while (taken[phi * 64 + eta]);
      taken[phi * 64 + eta] = 1;
      Jet jet;
      jet.eta = eta;
      jet.phi = phi;
      jet.et = std::min<uint32_t>(random.below(et_range), kJetEtMax);
      jets.push_back(jet);
      Cluster cluster;
      cluster.eta = eta;
      cluster.phi = phi;
      cluster.et = jet.et & kClusterEtMax;
      clusters.push_back(cluster);
    }

    std::vector<Jet> jets_sorted = jets;
    std::sort(jets_sorted.begin(), jets_sorted.end(), [](const Jet& a, const Jet& b) {
      return a.et != b.et ? a.et > b.et : (a.eta != b.eta ? a.eta < b.eta : a.phi < b.phi);
    });
    if (jets_sorted.size() > size_t(kNumJets)) jets_sorted.resize(kNumJets);
    check(same_list(top_k(jets, kNumJets), jets_sorted),
          "top_k(12) of jets equals std::sort, trial " + std::to_string(trial));

    std::vector<Cluster> clusters_sorted = clusters;
    std::stable_sort(clusters_sorted.begin(), clusters_sorted.end(),
                     [](const Cluster& a, const Cluster& b) {
                       if (a.et != b.et) return a.et > b.et;
                       return a.eta * 1000 + a.phi < b.eta * 1000 + b.phi;
                     });
    if (clusters_sorted.size() > size_t(kNumEg)) clusters_sorted.resize(kNumEg);
    check(same_list(top_k(clusters, kNumEg), clusters_sorted),
          "top_k(8) of clusters equals std::sort, trial " + std::to_string(trial));
  }
}

// SPACING

template <class T>
void check_spacing(const std::vector<T>& objects, int reach, int n_phi, const std::string& what) {
  for (size_t a = 0; a < objects.size(); ++a) {
    for (size_t b = a + 1; b < objects.size(); ++b) {
      const bool close = std::abs(objects[a].eta - objects[b].eta) <= reach &&
                         phi_distance(objects[a].phi, objects[b].phi, n_phi) <= reach;
      if (close) {
        check(false, what + " spacing (" + std::to_string(objects[a].eta) + "," +
                         std::to_string(objects[a].phi) + ") (" + std::to_string(objects[b].eta) +
                         "," + std::to_string(objects[b].phi) + ")");
        return;
      }
    }
  }
  check(true, what);
}

struct MetStats {
  int events = 0;
  double worst_margin = 1e9;  // GeV left to the target
};

void randomise_settings(Random& random, EventIn& in) {
  in.thr.jet_seed = random.below(40);
  in.thr.eg_seed = random.below(20);
  in.thr.tau_seed = random.below(40);
  in.thr.pu_threshold = random.below(30);
  in.thr.met_threshold = random.below(20);
  in.thr.ht_threshold = random.below(200);
  for (int eta = 0; eta < in.n_eta; ++eta) {
    in.tab.gain_em[eta] = uint16_t(0x300 + random.below(0x200));
    in.tab.gain_had[eta] = uint16_t(0x300 + random.below(0x200));
  }
  for (int phi = 0; phi < in.n_phi; ++phi) {
    if (random.chance(0.1)) in.tab.tower_mask[phi] = uint64_t{1} << random.below(uint32_t(in.n_eta));
  }
  for (auto* lut : {&in.tab.eg_iso_lut, &in.tab.tau_iso_lut}) {
    for (auto& row : *lut) {
      for (uint16_t& limit : row) limit = uint16_t(random.below(400));
    }
  }
}

void check_generated(const Grid& grid, uint64_t seed, int events, bool full, MetStats& stats) {
  GenConfig config;
  config.full_occupancy = full;
  Generator generator(seed, config);
  const std::string tag = grid_name(grid) + (full ? " full" : " pileup");

  for (int event = 0; event < events; ++event) {
    EventIn in = empty_event(grid);
    generator.fill(in);
    in.evnum = uint32_t(event);
    if (event % 2) randomise_settings(generator.random(), in);
    const EventOut out = run_event(in);

    uint64_t et_total = 0;
    for (const Tower& tower : out.cal.tower) {
      if (tower.et >= in.thr.met_threshold) et_total += tower.et;
    }
    check(out.sums.et_total == et_total, tag + " total ET, event " + std::to_string(event));

    check_spacing(out.all_jets, 4, grid.n_phi, tag + " jets");
    check_spacing(out.all_eg, 1, grid.n_phi, tag + " e/gamma");
    check_spacing(out.all_tau, 1, grid.n_phi, tag + " tau");
    check(out.jets.size() == std::min<size_t>(out.all_jets.size(), kNumJets), tag + " jet count");

    const double exact = out.sums.met_double;
    const double error = std::fabs(out.sums.met * kMetLsbGeV - exact);
    const double margin = 0.25 + 0.002 * exact - error;
    stats.worst_margin = std::min(stats.worst_margin, margin);
    ++stats.events;
    check(met_within_target(out.sums.met, exact), tag + " MET target, event " + std::to_string(event));
    check(met_within_target(out.sums.mht, out.sums.mht_double),
          tag + " MHT target, event " + std::to_string(event));

    if (full) {
      bool all_nonzero = true;
      for (uint32_t word : in.word) all_nonzero = all_nonzero && (word & 0x1FF) && ((word >> 9) & 0x1FF);
      check(all_nonzero, tag + " every tower nonzero");
    }
  }

  Generator again(seed, config);
  Generator first(seed, config);
  EventIn a = empty_event(grid);
  EventIn b = empty_event(grid);
  first.fill(a);
  again.fill(b);
  check(a.word == b.word, tag + " generator repeats for a seed");
}

// PLATEAUS AND DIRECTED PATTERNS

void check_plateaus(const Grid& grid) {
  const std::string tag = grid_name(grid);
  for (int eta : {0, grid.n_eta / 2, grid.n_eta - 1}) {
    EventIn in = empty_event(grid);
    build_ring_plateau(in, eta, 12, 10);
    const EventOut out = run_event(in);
    const std::string at = tag + " ring plateau eta " + std::to_string(eta);
    check(out.all_jets.size() == 1 && out.all_jets[0].eta == eta && out.all_jets[0].phi == 0,
          at + ", one jet at phi 0");
    check(out.all_tau.size() == 1 && out.all_tau[0].phi == 0, at + ", one tau at phi 0");
    check(out.all_eg.size() == 1 && out.all_eg[0].phi == 0, at + ", one e/gamma at phi 0");
    check(out.cal.rho[eta] == 0, at + ", plateau above PU_THRESHOLD stays out of rho");
  }

  // Block of equal towers across the seam, seed at its first position
  {
    EventIn in = empty_event(grid);
    const int eta0 = 3;
    for (int eta = eta0; eta < eta0 + 3; ++eta) {
      for (int d = -2; d <= 2; ++d) set_tower(in, eta, (d + grid.n_phi) % grid.n_phi, 20, 0);
    }
    const EventOut out = run_event(in);
    check(out.all_jets.size() == 1 && out.all_jets[0].eta == eta0 && out.all_jets[0].phi == 0,
          tag + " seam block, one jet at its first position");
    check(out.all_jets.size() == 1 && out.all_jets[0].et == 15 * 20, tag + " seam block jet ET");
  }

  // Equal pair across the seam
  {
    EventIn in = empty_event(grid);
    build_seam_pair(in, 5, 30, 0);
    const EventOut out = run_event(in);
    check(out.all_jets.size() == 1 && out.all_jets[0].phi == 0, tag + " seam pair, jet at phi 0");
    check(out.all_eg.size() == 1 && out.all_eg[0].phi == 0, tag + " seam pair, e/gamma at phi 0");
    check(out.all_eg.size() == 1 && out.all_eg[0].et == 60, tag + " seam pair, e/gamma ET");
  }

  // Column of seeds five apart and one across the seam
  {
    EventIn in = empty_event(grid);
    const int eta = 7;
    build_seed_column(in, eta, 25, 5);
    std::vector<int> seeds;
    for (int phi = 0; phi < grid.n_phi; ++phi) {
      if (in.at(eta, phi)) seeds.push_back(phi);
    }
    std::vector<int> expected;
    for (int q : seeds) {
      bool blocked = false;
      for (int s : seeds) blocked = blocked || (s < q && phi_distance(s, q, grid.n_phi) <= 4);
      if (!blocked) expected.push_back(q);
    }
    const EventOut out = run_event(in);
    std::vector<int> found;
    for (const Jet& jet : out.all_jets) found.push_back(jet.phi);
    check(found == expected, tag + " seed column, jets");
    check(out.all_tau.size() == seeds.size(), tag + " seed column, every seed a tau");
    check(out.all_eg.size() == seeds.size(), tag + " seed column, every seed an e/gamma");
    check(out.jets.size() == std::min<size_t>(expected.size(), kNumJets), tag + " seed column list");
  }

  // Seeds at phi 4 and the last phi
  {
    EventIn in = empty_event(grid);
    build_seam_seeds(in, 9, 25, 5);
    const EventOut out = run_event(in);
    check(out.all_jets.size() == 2, tag + " seam seeds, two jets");
  }

  // Deposits at both eta edges
  {
    EventIn in = empty_event(grid);
    build_eta_edges(in, 11, 40, 20);
    const EventOut out = run_event(in);
    check(out.all_jets.size() == 2 && out.all_jets[0].eta == 0 &&
              out.all_jets[1].eta == grid.n_eta - 1,
          tag + " eta edges, two jets");
    for (const Jet& jet : out.all_jets) check(jet.et == 60, tag + " eta edges, jet ET");
    check(out.sums.et_total == 120, tag + " eta edges, total ET");
  }

  // Saturation through a low gain
  {
    EventIn in = empty_event(grid);
    std::fill(in.tab.gain_em.begin(), in.tab.gain_em.end(), uint16_t(0x200));
    build_saturated(in, 6, 6, true, false);
    const EventOut out = run_event(in);
    const Tower& tower = out.cal.at(6, 6);
    check(tower.em == kRawMax && tower.sat && out.cal.sat, tag + " raw 511 saturates");
    check(out.all_jets.size() == 1 && out.all_jets[0].sat && out.all_jets[0].et == kJetEtMax,
          tag + " saturated jet");
    check(out.all_eg.size() == 1 && out.all_eg[0].et == kClusterEtMax, tag + " saturated e/gamma");
    check(out.all_eg.size() == 1 && out.all_eg[0].isolation == 0,
          tag + " saturated core keeps its isolation");
    check(get_frame_bits(out.frame, 41, 1) == 1, tag + " SAT in the header beat");
  }

  // All saturated
  {
    EventIn in = empty_event(grid);
    build_all_saturated(in);
    const EventOut out = run_event(in);
    check(out.all_jets.size() == 1 && out.all_jets[0].eta == 0 && out.all_jets[0].phi == 0,
          tag + " all saturated, one jet at (0, 0)");
    check(out.sums.et_total == uint32_t(grid.n_eta * grid.n_phi * 1022),
          tag + " all saturated, total ET");
    check(out.sums.met == 0 && out.sums.met_x == 0 && out.sums.met_y == 0,
          tag + " all saturated, MET zero");
    check(out.all_tau.size() == 1 && out.all_tau[0].isolation == kIsoMax,
          tag + " all saturated, tau isolation saturates");
  }
}

// ISOLATION

void check_isolation(const Grid& grid) {
  const std::string tag = grid_name(grid);
  const int eta = 6;
  const int phi = 8;
  const int eta_bin = eta * 8 / grid.n_eta;
  for (uint16_t limit : {uint16_t(4), uint16_t(5), uint16_t(10)}) {
    EventIn in = empty_event(grid);
    set_tower(in, eta, phi, 20, 0, true, false);
    set_tower(in, eta + 2, phi, 3, 2);
    set_tower(in, eta + 4, phi, 0, 5);
    in.tab.eg_iso_lut[eta_bin][1] = limit;
    in.tab.tau_iso_lut[eta_bin][1] = limit;
    const EventOut out = run_event(in);
    const std::string at = tag + " isolation limit " + std::to_string(limit);
    check(out.all_eg.size() == 1 && out.all_eg[0].isolation == 5 && out.all_eg[0].et == 20,
          at + ", e/gamma sums");
    check(out.all_eg.size() == 1 && out.all_eg[0].iso == (limit >= 5) && out.all_eg[0].fg,
          at + ", e/gamma flags");
    check(out.all_tau.size() == 1 && out.all_tau[0].isolation == 10 && !out.all_tau[0].fg,
          at + ", tau isolation");
    check(out.all_tau.size() == 1 && out.all_tau[0].iso == (limit >= 10), at + ", tau flag");
  }

  EventIn in = empty_event(grid);
  set_tower(in, eta, phi, 20, 0);
  build_saturated(in, eta + 3, phi, false, true);
  build_saturated(in, eta, phi + 1, true, false);
  const EventOut out = run_event(in);
  const Cluster* core = nullptr;
  for (const Cluster& cluster : out.all_eg) {
    if (cluster.eta == eta && cluster.phi == phi + 1) core = &cluster;
  }
  check(core && core->et == kClusterEtMax && core->isolation == kIsoMax,
        tag + " saturated tower outside the core saturates isolation");
}

// TABLES PER COLUMN

void check_column_tables(const Grid& grid, Random& random) {
  const std::string tag = grid_name(grid);

  // Every column given the event's tables
  GenConfig config;
  Generator generator(random.bits(), config);
  EventIn in = empty_event(grid);
  generator.fill(in);
  randomise_settings(random, in);
  const EventOut same = run_event(in);
  EventIn copied = in;
  copied.column_tab.assign(size_t(grid.n_eta), in.tab);
  check(run_event(copied).frame == same.frame, tag + " column tables equal to the event tables");

  // Gain and mask of one column
  const int eta = 5;
  const int phi = 3;
  in = empty_event(grid);
  for (int p = 0; p < grid.n_phi; ++p) {
    for (int e = 0; e < grid.n_eta; ++e) set_tower(in, e, p, 6 + uint32_t(e % 3), 2);
  }
  const EventOut base = run_event(in);
  in.column_tab.assign(size_t(grid.n_eta), in.tab);
  in.column_tab[eta].gain_em[eta] = 0x800;
  in.column_tab[eta].gain_had[eta + 1] = 0x100;
  in.column_tab[eta].tower_mask[phi] = (uint64_t{1} << eta) | (uint64_t{1} << (eta + 2));
  const EventOut changed = run_event(in);
  bool only_column = true;
  for (int p = 0; p < grid.n_phi; ++p) {
    for (int e = 0; e < grid.n_eta; ++e) {
      const Tower& before = base.cal.at(e, p);
      const Tower& after = changed.cal.at(e, p);
      if (e != eta) {
        only_column = only_column && after.em == before.em && after.had == before.had && !after.dead;
      } else if (p == phi) {
        only_column = only_column && after.dead && after.et == 0;
      } else {
        only_column = only_column && after.em == 2 * before.em && after.had == before.had;
      }
    }
  }
  check(only_column, tag + " a column's gain and mask come from its own tables");

  // Isolation of clusters centred on one column, limits 4 and 10 around 5
  const int centre = 6;
  const int eta_bin = centre * 8 / grid.n_eta;
  in = empty_event(grid);
  set_tower(in, centre, 8, 20, 0);
  set_tower(in, centre + 2, 8, 3, 2);
  in.tab.eg_iso_lut[eta_bin][1] = 10;
  in.column_tab.assign(size_t(grid.n_eta), in.tab);
  in.column_tab[centre + 1].eg_iso_lut[eta_bin][1] = 4;
  const EventOut neighbour = run_event(in);
  check(neighbour.all_eg.size() == 1 && neighbour.all_eg[0].iso,
        tag + " isolation ignores the tables of another column in the eta bin");
  in.column_tab[centre].eg_iso_lut[eta_bin][1] = 4;
  const EventOut own = run_event(in);
  check(own.all_eg.size() == 1 && !own.all_eg[0].iso && own.all_eg[0].isolation == 5,
        tag + " isolation takes the tables of the centre column");
}

// LANE STATUS AND FRAME

void check_lanes_and_frame(const Grid& grid) {
  const std::string tag = grid_name(grid);
  GenConfig config;
  config.full_occupancy = true;
  Generator generator(99, config);
  EventIn in = empty_event(grid);
  generator.fill(in);
  in.bx = 0xABC;
  in.evnum = 0x123456;
  in.lane[0].state = LaneState::kDisabled;
  in.lane[2].state = LaneState::kHeaderError;
  in.lane[3].state = LaneState::kLostValid;
  in.lane[3].lost_column = 5;
  in.lane[grid.n_phi - 1].state = LaneState::kTrailerError;
  in.tab.tower_mask[4] = uint64_t{1} << 7;
  build_saturated(in, 2, 5, false, true);
  const EventOut out = run_event(in);

  bool zeroed = true;
  for (int eta = 0; eta < grid.n_eta; ++eta) {
    zeroed = zeroed && out.cal.at(eta, 0).dead && out.cal.at(eta, 2).dead;
    zeroed = zeroed && out.cal.at(eta, 3).dead == (eta >= 5);
    zeroed = zeroed && !out.cal.at(eta, grid.n_phi - 1).dead;
  }
  check(zeroed, tag + " lane states zero the right towers");
  check(out.cal.at(7, 4).dead && out.cal.at(7, 4).et == 0 && !out.cal.at(6, 4).dead,
        tag + " tower mask");

  const auto& frame = out.frame;
  check((frame[0] & 0xFFF) == 0xABC, tag + " BX ID in bits 11:0");
  check(((frame[0] >> 16) & 0xFFFFFF) == 0x123456, tag + " event number in bits 39:16");
  check(((frame[0] >> 40) & 0x1F) == 0x1B, tag + " flags LINK_ERROR, SAT, LOST_VALID, TRAILER");
  check(((frame[0] >> 48) & 0xF) == 0xC, tag + " header mask lanes 2 and 3");
  const int trl_bit = 120 + grid.n_phi - 1;
  check(((frame[trl_bit / 64] >> (trl_bit % 64)) & 1) == 1, tag + " trailer mask, last lane");
  check(frame[3] == 0, tag + " header beat bits 255:192 zero");

  const Jet& jet = out.jets.at(0);
  const uint64_t jet_bits = jet.et | (uint64_t(jet.eta) << 16) | (uint64_t(jet.phi) << 22) |
                            (uint64_t(jet.sat) << 29);
  check((frame[4] & 0x3FFFFFFF) == jet_bits, tag + " jet 0 at L bit 0");
  const Cluster& eg = out.eg.at(0);
  const uint64_t eg_bits = eg.et | (uint64_t(eg.eta) << 10) | (uint64_t(eg.phi) << 16) |
                           (uint64_t(eg.iso) << 23) | (uint64_t(eg.fg) << 24);
  check(((frame[9] >> 40) & 0x1FFFFFF) == eg_bits, tag + " e/gamma 0 at L bit 360");
  check((frame[15] >> 56) == 0 || out.tau.size() > 7, tag + " tau list tail");
  check((frame[16] & 0xFFFFFF) == out.sums.et_total, tag + " total ET in beat 4");
  const uint64_t met = (frame[16] >> 48) | ((frame[17] & 0x1FF) << 16);
  check(met == out.sums.met, tag + " MET magnitude at beat 4 bit 48");
  check(((frame[17] >> 9) & 0xFFF) == out.sums.met_phi, tag + " MET angle at beat 4 bit 73");
  check((frame[17] >> 58) == 0 && frame[18] == 0 && frame[19] == 0,
        tag + " beat 4 bits above 121 zero");
  check(get_frame_bits(frame, 256 + 760, 8) == 0, tag + " L bits 767:760 zero");
}

// LINK DECISIONS

std::vector<std::vector<LaneSlot>> lane_slots(const EventIn& in, uint16_t bx) {
  std::vector<std::vector<LaneSlot>> slots(in.n_phi);
  for (int phi = 0; phi < in.n_phi; ++phi) {
    for (uint32_t word : lane_frame(in, phi, bx)) slots[phi].push_back(LaneSlot{true, word});
  }
  return slots;
}

void check_link(const Grid& grid) {
  const std::string tag = grid_name(grid);
  GenConfig config;
  Generator generator(5, config);
  EventIn in = empty_event(grid);
  generator.fill(in);
  const uint16_t bx = 0x5A3;
  const int trailer = grid.n_eta + 1;

  auto slots = lane_slots(in, bx);
  std::vector<bool> enable(grid.n_phi, true);
  enable[1] = false;
  slots[1][0].valid = false;
  slots[2][0].data ^= 0x10000;
  slots[3][0].data ^= 0x004;
  slots[4][10].valid = false;
  slots[5][trailer].data ^= 0x0001;
  slots[6][trailer].valid = false;
  slots[7][3].data ^= 0x800000;
  slots[8][0].data ^= 0x00F000;
  std::vector<uint32_t> covered;
  for (int slot = 0; slot < trailer; ++slot) covered.push_back(slots[8][slot].data);
  slots[8][trailer].data = trailer_word(crc16_ccitt(covered.data(), covered.size()));

  const LinkResult link = decide_link(slots, enable, grid.n_eta);
  check(link.opens && link.bx == bx && !link.bx_split, tag + " link opens with the majority BX");
  const LaneState expected[9] = {LaneState::kLive,        LaneState::kDisabled,
                                 LaneState::kHeaderError, LaneState::kHeaderError,
                                 LaneState::kLostValid,   LaneState::kTrailerError,
                                 LaneState::kTrailerError, LaneState::kTrailerError,
                                 LaneState::kLive};
  for (int phi = 0; phi < 9; ++phi) {
    check(link.lane[phi].state == expected[phi], tag + " link state of lane " + std::to_string(phi));
  }
  check(link.lane[4].lost_column == 9, tag + " lost valid in slot 10 zeroes from eta 9");
  check(link.word[7 * grid.n_eta + 2] == (in.at(2, 7) ^ 0x800000),
        tag + " towers of a trailer-error lane are used as received");

  // BX split by a tie and by a bare majority
  const int half = grid.n_phi / 2;
  for (int split_lanes : {half, half - 1}) {
    auto split = lane_slots(in, 0x0F0);
    const auto other = lane_slots(in, 0x00F);
    for (int phi = 0; phi < split_lanes; ++phi) split[phi] = other[phi];
    const std::vector<bool> all(grid.n_phi, true);
    const LinkResult result = decide_link(split, all, grid.n_eta);
    const bool tie = split_lanes == half;
    check(result.bx_split == tie, tag + " BX_SPLIT with " + std::to_string(split_lanes) + " lanes");
    check(result.bx == (tie ? 0x000 : 0x0F0), tag + " majority BX on a split");
  }

  // Half the headers missing, no frame
  auto sparse = lane_slots(in, bx);
  for (int phi = 0; phi < half; ++phi) sparse[phi][0].valid = false;
  check(!decide_link(sparse, std::vector<bool>(grid.n_phi, true), grid.n_eta).opens,
        tag + " half the headers do not open a frame");
  check(!decide_link(sparse, std::vector<bool>(grid.n_phi, false), grid.n_eta).opens,
        tag + " no enabled lane, no frame");
}

// CORDIC EDGE ANGLES

void check_cordic_vector(int64_t x_sum, int64_t y_sum, const std::string& what) {
  uint32_t magnitude = 0;
  uint32_t angle = 0;
  cordic(x_sum, y_sum, magnitude, angle);
  const double exact = std::hypot(double(x_sum), double(y_sum)) * kUnitGeV;
  check(met_within_target(magnitude, exact), what + " magnitude");
  if (exact > 10.0) {
    check(angle_error(angle, std::atan2(double(y_sum), double(x_sum))) <= 2, what + " angle");
  }
}

void check_cordic() {
  uint32_t magnitude = 1;
  uint32_t angle = 0;
  cordic(0, 0, magnitude, angle);
  check(magnitude == 0, "zero vector has zero magnitude");

  const int64_t full_scale = int64_t(64 * 1022) * 32768 * 72 / 2;  // half ring saturated
  for (double gev : {0.1, 0.3, 1.0, 17.0, 250.0, 4000.0}) {
    const int64_t length = int64_t(gev / kUnitGeV);
    for (int octant = 0; octant < 8; ++octant) {
      const double phi = octant * kPi / 4.0;
      const int64_t x = int64_t(std::llround(double(length) * std::cos(phi)));
      const int64_t y = int64_t(std::llround(double(length) * std::sin(phi)));
      check_cordic_vector(x, y, "octant " + std::to_string(octant) + " at " + std::to_string(gev));
    }
    check_cordic_vector(length, 0, "+x axis");
    check_cordic_vector(-length, 0, "-x axis");
    check_cordic_vector(0, length, "+y axis");
    check_cordic_vector(0, -length, "-y axis");
    check_cordic_vector(-length, 1, "-x axis, y just above");
    check_cordic_vector(-length, -1, "-x axis, y just below");
  }
  for (int step = 0; step < 4096; step += 7) {
    const double phi = step * 2.0 * kPi / 4096.0;
    check_cordic_vector(int64_t(full_scale * std::cos(phi)), int64_t(full_scale * std::sin(phi)),
                        "full scale, angle step " + std::to_string(step));
  }
  check_cordic_vector(full_scale, full_scale, "full scale on both axes");
  check_cordic_vector(-full_scale, -full_scale, "full scale, third quadrant");

  // A single deposit gives MET pointing away from it
  for (const Grid& grid : kGrids) {
    for (int phi : {0, grid.n_phi / 4, grid.n_phi / 2, grid.n_phi - 1}) {
      EventIn in = empty_event(grid);
      set_tower(in, 3, phi, 100, 100);
      const EventOut out = run_event(in);
      const double expected = (phi + 0.5) * 2.0 * kPi / grid.n_phi + kPi;
      check(angle_error(out.sums.met_phi, expected) <= 2,
            grid_name(grid) + " MET opposite a deposit at phi " + std::to_string(phi));
      check(met_within_target(out.sums.met, 100.0), grid_name(grid) + " MET of a 100 GeV tower");
    }

    // Three saturated lanes 120 degrees apart
    for (int first = 0; first < grid.n_phi / 3; ++first) {
      EventIn three = empty_event(grid);
      for (int lane = 0; lane < 3; ++lane) {
        const int phi = first + lane * grid.n_phi / 3;
        for (int eta = 0; eta < grid.n_eta; ++eta) build_saturated(three, eta, phi, true, true);
      }
      const EventOut balanced = run_event(three);
      const std::string at = grid_name(grid) + " three lanes from phi " + std::to_string(first);
      check(balanced.sums.met_x == 0 && balanced.sums.met_y == 0, at + ", X and Y are zero");
      check(balanced.sums.met == 0, at + ", MET is zero");
      check(balanced.sums.met_double < 1e-6, at + ", double MET is zero");
      check(balanced.sums.et_total > 0, at + ", total ET is not zero");
    }

    // Half ring saturated, the largest MET the grid can make
    EventIn in = empty_event(grid);
    for (int phi = 0; phi < grid.n_phi / 2; ++phi) {
      for (int eta = 0; eta < grid.n_eta; ++eta) set_tower(in, eta, phi, kRawMax, kRawMax);
    }
    const EventOut out = run_event(in);
    check(met_within_target(out.sums.met, out.sums.met_double),
          grid_name(grid) + " half ring saturated, MET target");
  }
}

}  // namespace

int main(int argc, char** argv) {
  int events = 100;
  uint64_t seed = 1;
  for (int arg = 1; arg < argc; ++arg) {
    if (!std::strcmp(argv[arg], "--events") && arg + 1 < argc) {
      events = std::atoi(argv[++arg]);
    } else if (!std::strcmp(argv[arg], "--seed") && arg + 1 < argc) {
      seed = std::strtoull(argv[++arg], nullptr, 0);
    } else {
      std::fprintf(stderr, "usage: %s [--events N] [--seed S]\n", argv[0]);
      return 2;
    }
  }

  Random random(seed);
  check_constants();
  check_top_k(random);
  check_cordic();

  MetStats stats;
  for (const Grid& grid : kGrids) {
    check_plateaus(grid);
    check_lanes_and_frame(grid);
    check_link(grid);
    check_isolation(grid);
    check_column_tables(grid, random);
    check_generated(grid, seed, events, false, stats);
    check_generated(grid, seed + 1, events / 4 + 1, true, stats);
  }

  std::printf("model_check: %d checks, %d failures, %d events, worst MET margin %.4f GeV: %s\n",
              g_checks, g_failures, stats.events, stats.worst_margin,
              g_failures ? "FAIL" : "PASS");
  return g_failures ? 1 : 0;
}
