#include <algorithm>
#include <cmath>
#include <cstdio>

#include "zvj_bench.h"

namespace zvj_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;

// Outcomes of each corner group, each needed at least once when the group is required
const std::map<std::string, std::vector<std::string>> kCornerGroups = {
    {"jet_limits",
     {"seed_at", "seed_below", "area_negative", "area_zero", "area_one", "clamp_below", "clamp_at", "clamp_above",
      "rho_empty", "rho_full", "wide_area_dropped", "wide_area_jet", "saturated_no_area", "clamp_meets_saturated",
      "ht_at", "ht_below", "met_at", "met_below", "pu_at", "pu_below", "write_before", "write_at"}},
    {"jet_ties",
     {"cut_tie", "cut_tie_saturated", "full_column", "seam_same_column", "seam_first_at_last_phi",
      "seam_first_at_first_phi", "seam_eta_edge"}},
    {"met_axes",
     {"met_0", "met_45", "met_90", "met_135", "met_180", "met_225", "met_270", "met_315", "met_zero", "mht_0",
      "mht_45", "mht_90", "mht_135", "mht_180", "mht_225", "mht_270", "mht_315", "mht_zero", "met_largest",
      "mht_above_met"}},
};

// The CORDIC input on an axis or a diagonal, by its angle in degrees
const char* axis_name(int64_t x, int64_t y) {
  if (x == 0 && y == 0) return "zero";
  if (y == 0) return x > 0 ? "0" : "180";
  if (x == 0) return y > 0 ? "90" : "270";
  if (x == y) return x > 0 ? "45" : "225";
  if (x == -y) return y > 0 ? "135" : "315";
  return nullptr;
}

}  // namespace

bool Bench::corners_required() const {
  for (const std::string& name : required_)
    if (kCornerGroups.count(name)) return true;
  return false;
}

bool Bench::corner_outcome(const std::string& name) {
  return kCornerGroups.count(name) > 0;
}

// Jets, thresholds and sums of one event at the limits the specification
// draws, as the model computed them for the frame it expects
void Bench::tally_corners(const Expected& entry) {
  const zvj::EventIn& in = entry.event.in;
  const zvj::EventOut& out = entry.out;
  const zvj::CalEvent& cal = out.cal;
  const zvj::Thresholds& thr = in.thr;
  const auto note = [this](const char* name, bool hit) {
    if (hit) ++corners_[name];
  };

  // Columns whose live towers all lie at or above PU_THRESHOLD, or all below it
  bool rho_empty = false, rho_full = false;
  for (int eta = 0; eta < kNEta; ++eta) {
    int live = 0, below = 0;
    for (int phi = 0; phi < kNPhi; ++phi) {
      const zvj::Tower& tower = cal.at(eta, phi);
      live += !tower.dead;
      below += !tower.dead && tower.et < thr.pu_threshold;
    }
    rho_empty |= live > 0 && below == 0 && thr.pu_threshold > 0;
    rho_full |= below == kNPhi;
  }
  note("rho_empty", rho_empty);
  note("rho_full", rho_full);

  // Seeds and the area subtraction
  bool seed_at = false, seed_below = false, negative = false, zero = false, one = false;
  bool clamp_below = false, clamp_at = false, clamp_above = false, wide_dropped = false, wide_jet = false;
  for (int eta = 0; eta < kNEta; ++eta) {
    const int64_t area = zvj::jet_area(cal, eta);
    for (int phi = 0; phi < kNPhi; ++phi) {
      const uint32_t et = cal.at(eta, phi).et;
      if (et + 1 < thr.jet_seed || !zvj::jet_local_max(cal, eta, phi)) continue;
      const size_t index = static_cast<size_t>(phi * kNEta + eta);
      const bool saturated = out.nsat9[index] > 0;
      const int64_t raw = static_cast<int64_t>(out.sum9[index]) - area;
      if (et + 1 == thr.jet_seed) {
        seed_below |= saturated || raw > 0;
        continue;
      }
      seed_at |= et == thr.jet_seed && (saturated || raw > 0);
      if (saturated) {
        if (raw <= 0) ++corners_["saturated_no_area"];
        continue;
      }
      negative |= raw < 0;
      zero |= raw == 0;
      one |= raw == 1;
      clamp_below |= raw == zvj::kJetEtMax - 1;
      clamp_at |= raw == zvj::kJetEtMax;
      clamp_above |= raw > zvj::kJetEtMax;
      if (area > zvj::kJetEtMax) (raw > 0 ? wide_jet : wide_dropped) = true;
    }
  }
  note("seed_at", seed_at);
  note("seed_below", seed_below);
  note("area_negative", negative);
  note("area_zero", zero);
  note("area_one", one);
  note("clamp_below", clamp_below);
  note("clamp_at", clamp_at);
  note("clamp_above", clamp_above);
  note("wide_area_dropped", wide_dropped);
  note("wide_area_jet", wide_jet);

  bool clamped = false, saturated = false;
  for (const zvj::Jet& jet : out.all_jets) {
    clamped |= jet.et == zvj::kJetEtMax && !jet.sat;
    saturated |= jet.sat;
  }
  note("clamp_meets_saturated", clamped && saturated);

  // Thresholds of the sums and of the pile-up estimate
  bool ht_at = false, ht_below = false;
  for (const zvj::Jet& jet : out.all_jets) {
    ht_at |= jet.et == thr.ht_threshold;
    ht_below |= jet.et + 1 == thr.ht_threshold;
  }
  note("ht_at", ht_at);
  note("ht_below", ht_below);
  bool met_at = false, met_below = false, pu_at = false, pu_below = false;
  for (const zvj::Tower& tower : cal.tower) {
    const uint32_t et = tower.et;
    if (tower.dead || et == 0) continue;
    met_at |= et == thr.met_threshold;
    met_below |= et + 1 == thr.met_threshold;
    pu_at |= et == thr.pu_threshold;
    pu_below |= et + 1 == thr.pu_threshold;
  }
  note("met_at", met_at);
  note("met_below", met_below);
  note("pu_at", pu_at);
  note("pu_below", pu_below);

  // Sorted list cut inside a run of equal ET, so position order picks the last jets sent
  std::vector<zvj::Jet> sorted = out.all_jets;
  std::sort(sorted.begin(), sorted.end(), zvj::jet_before);
  if (sorted.size() > static_cast<size_t>(zvj::kNumJets) && sorted[zvj::kNumJets - 1].et == sorted[zvj::kNumJets].et)
    ++corners_[sorted[zvj::kNumJets].sat ? "cut_tie_saturated" : "cut_tie"];
  std::vector<int> per_column(kNEta, 0);
  for (const zvj::Jet& jet : out.all_jets) ++per_column[jet.eta];
  note("full_column", *std::max_element(per_column.begin(), per_column.end()) == kNPhi / 5);

  // Jets with a tower of equal ET in their window across the phi seam
  for (const zvj::Jet& jet : out.all_jets) {
    const uint32_t et = cal.at(jet.eta, jet.phi).et;
    for (int eta = std::max(0, jet.eta - 4); eta <= std::min(kNEta - 1, jet.eta + 4); ++eta) {
      for (int offset = -4; offset <= 4; ++offset) {
        const int straight = jet.phi + offset;
        if (straight >= 0 && straight < kNPhi) continue;
        const int phi = (straight + kNPhi) % kNPhi;
        if (cal.at(eta, phi).et != et) continue;
        if (eta == jet.eta)
          ++corners_["seam_same_column"];
        else
          ++corners_[jet.phi > phi ? "seam_first_at_last_phi" : "seam_first_at_first_phi"];
        if (eta == 0 || eta == kNEta - 1 || jet.eta == 0 || jet.eta == kNEta - 1) ++corners_["seam_eta_edge"];
      }
    }
  }

  // CORDIC inputs on the axes and diagonals
  const zvj::Sums& sums = out.sums;
  if (const char* name = axis_name(sums.met_x >> 8, sums.met_y >> 8)) ++corners_[std::string("met_") + name];
  if (const char* name = axis_name(sums.mht_x >> 8, sums.mht_y >> 8)) ++corners_[std::string("mht_") + name];

  // A saturated half ring gives the largest MET, N_ETA * 1022 steps of 0.5 GeV on each lane
  const double largest = 0.5 * kNEta * 1022 / std::sin(kPi / kNPhi);
  note("met_largest", sums.met_double > largest * (1 - 1e-9));
  note("mht_above_met", sums.mht_double > 2 * largest);
}

void Bench::report_corners() {
  for (const auto& group : kCornerGroups) {
    const bool required = requires_outcome(group.first);
    if (!required) continue;
    std::string counts, missing;
    for (const std::string& name : group.second) {
      const uint64_t count = corners_.count(name) ? corners_.at(name) : 0;
      counts += (counts.empty() ? "" : ", ") + name + " " + std::to_string(count);
      if (!count) missing += (missing.empty() ? "" : ", ") + name;
    }
    std::printf("zvj_sim: %s: %s\n", group.first.c_str(), counts.c_str());
    if (!missing.empty()) fail_interface("the run never reached " + missing + " of " + group.first);
  }
}

}  // namespace zvj_tb
