#include "zvj_model.h"

#include <algorithm>
#include <cassert>
#include <cmath>

namespace zvj {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kEtStepGeV = 0.5;

// FRAME LAYOUT, global bit = 256 * beat + bit
constexpr int kBeatBits = 256;
constexpr int kListBase = kBeatBits;
constexpr int kJetBits = 30;
constexpr int kClusterBits = 25;
constexpr int kEgBase = 360;
constexpr int kTauBase = 560;
constexpr int kSumsBase = 4 * kBeatBits;

int wrap_phi(int phi, int n_phi) { return ((phi % n_phi) + n_phi) % n_phi; }

int index_of(int eta, int phi, int n_eta) { return phi * n_eta + eta; }

bool lane_zeroed(const LaneStatus& status, int eta) {
  switch (status.state) {
    case LaneState::kDisabled:
    case LaneState::kHeaderError:
      return true;
    case LaneState::kLostValid:
      return eta >= status.lost_column;
    default:
      return false;
  }
}

// Tie-ordered local maximum over a (2r+1) x (2r+1) window with phi wrap.
template <class Value>
bool local_max(const CalEvent& cal, int eta, int phi, int radius, Value value) {
  const uint32_t centre = value(cal.at(eta, phi));
  for (int d_eta = -radius; d_eta <= radius; ++d_eta) {
    const int e = eta + d_eta;
    if (e < 0 || e >= cal.n_eta) continue;
    for (int d_phi = -radius; d_phi <= radius; ++d_phi) {
      if (d_eta == 0 && d_phi == 0) continue;
      const int p = wrap_phi(phi + d_phi, cal.n_phi);
      const uint32_t neighbour = value(cal.at(e, p));
      if (position_before(e, p, eta, phi)) {
        if (!(centre > neighbour)) return false;
      } else {
        if (!(centre >= neighbour)) return false;
      }
    }
  }
  return true;
}

struct WindowSum {
  uint32_t et = 0;
  uint32_t em = 0;
  uint32_t nsat = 0;
};

WindowSum window_sum(const CalEvent& cal, int eta, int phi, int radius) {
  WindowSum sum;
  for (int e = eta - radius; e <= eta + radius; ++e) {
    if (e < 0 || e >= cal.n_eta) continue;
    for (int d_phi = -radius; d_phi <= radius; ++d_phi) {
      const Tower& tower = cal.at(e, wrap_phi(phi + d_phi, cal.n_phi));
      sum.et += tower.et;
      sum.em += tower.em;
      sum.nsat += tower.sat ? 1 : 0;
    }
  }
  return sum;
}

// Judges a cluster whose ET, position and isolation are set
void judge_isolation(const std::array<std::array<uint16_t, 16>, 8>& lut, int n_eta, Cluster& cluster) {
  cluster.eta_bin = cluster.eta * 8 / n_eta;
  cluster.et_bin = static_cast<int>(std::min<uint32_t>(cluster.et >> 4, 15));
  cluster.limit = lut[cluster.eta_bin][cluster.et_bin];
  cluster.iso = cluster.isolation <= cluster.limit;
}

uint64_t pack_jet(const Jet& jet) {
  return (uint64_t{jet.et} & 0xFFFF) | (uint64_t(jet.eta & 0x3F) << 16) |
         (uint64_t(jet.phi & 0x7F) << 22) | (uint64_t(jet.sat ? 1 : 0) << 29);
}

uint64_t pack_cluster(const Cluster& cluster) {
  return (uint64_t{cluster.et} & 0x3FF) | (uint64_t(cluster.eta & 0x3F) << 10) |
         (uint64_t(cluster.phi & 0x7F) << 16) | (uint64_t(cluster.iso ? 1 : 0) << 23) |
         (uint64_t(cluster.fg ? 1 : 0) << 24);
}

// Register field widths, so out-of-range settings behave as written to the block
Thresholds register_fields(const Thresholds& thr) {
  Thresholds fields;
  fields.jet_seed = thr.jet_seed & 0x3FF;
  fields.eg_seed = thr.eg_seed & 0x1FF;
  fields.tau_seed = thr.tau_seed & 0x3FF;
  fields.pu_threshold = thr.pu_threshold & 0x3FF;
  fields.met_threshold = thr.met_threshold & 0x3FF;
  fields.ht_threshold = thr.ht_threshold & 0xFFFF;
  return fields;
}

void set_lane_bit(uint64_t mask[2], int lane) { mask[lane / 64] |= uint64_t{1} << (lane % 64); }

}  // namespace

// TABLES AND EVENT SETUP

void Tables::reset(int n_eta, int n_phi) {
  gain_em.assign(n_eta, 0x400);
  gain_had.assign(n_eta, 0x400);
  tower_mask.assign(n_phi, 0);
  for (auto& row : eg_iso_lut) row.fill(0xFFFF);
  for (auto& row : tau_iso_lut) row.fill(0xFFFF);
}

void EventIn::init(int eta_count, int phi_count) {
  n_eta = eta_count;
  n_phi = phi_count;
  word.assign(size_t(n_eta) * n_phi, 0);
  lane.assign(n_phi, LaneStatus{});
  tab.reset(n_eta, n_phi);
  column_tab.clear();
}

// LINK DECISIONS

LinkResult decide_link(const std::vector<std::vector<LaneSlot>>& slots,
                       const std::vector<bool>& lane_enable, int n_eta) {
  const int n_phi = int(slots.size());
  const int trailer_slot = n_eta + 1;
  LinkResult link;
  link.lane.assign(n_phi, LaneStatus{});
  link.word.assign(size_t(n_phi) * n_eta, 0);

  int enabled = 0;
  int headers = 0;
  std::vector<int> bit_count(12, 0);
  std::vector<bool> header_ok(n_phi, false);
  for (int phi = 0; phi < n_phi; ++phi) {
    if (!lane_enable[phi]) continue;
    ++enabled;
    const LaneSlot& header = slots[phi][0];
    header_ok[phi] = header.valid && ((header.data >> 16) & 0xFF) == 0xBC;
    if (!header_ok[phi]) continue;
    ++headers;
    for (int bit = 0; bit < 12; ++bit) bit_count[bit] += (header.data >> bit) & 1;
  }
  link.opens = enabled > 0 && 2 * headers > enabled;
  for (int bit = 0; bit < 12; ++bit) {
    if (2 * bit_count[bit] > headers) link.bx = uint16_t(link.bx | (1u << bit));
  }

  int matching = 0;
  for (int phi = 0; phi < n_phi; ++phi) {
    LaneStatus& status = link.lane[phi];
    const std::vector<LaneSlot>& lane = slots[phi];
    for (int eta = 0; eta < n_eta; ++eta) {
      link.word[index_of(eta, phi, n_eta)] = lane[eta + 1].data & 0xFFFFFF;
    }
    if (!lane_enable[phi]) {
      status.state = LaneState::kDisabled;
      continue;
    }
    if (!header_ok[phi] || (lane[0].data & 0xFFF) != link.bx) {
      status.state = LaneState::kHeaderError;
      continue;
    }
    ++matching;

    int lost = -1;
    for (int eta = 0; eta < n_eta && lost < 0; ++eta) {
      if (!lane[eta + 1].valid) lost = eta;
    }
    if (lost >= 0) {
      status.state = LaneState::kLostValid;
      status.lost_column = lost;
      continue;
    }

    uint16_t crc = 0xFFFF;
    for (int slot = 0; slot < trailer_slot; ++slot) {
      for (int bit = 23; bit >= 0; --bit) {
        const bool feedback = (((crc >> 15) ^ (lane[slot].data >> bit)) & 1) != 0;
        crc = uint16_t(crc << 1);
        if (feedback) crc ^= 0x1021;
      }
    }
    const LaneSlot& trailer = lane[trailer_slot];
    const bool trailer_ok = trailer.valid && ((trailer.data >> 16) & 0xFF) == 0x7C &&
                            (trailer.data & 0xFFFF) == crc;
    if (!trailer_ok) status.state = LaneState::kTrailerError;
  }
  link.bx_split = 2 * matching <= enabled;
  return link;
}

void apply_link(const LinkResult& link, EventIn& in) {
  in.bx = link.bx;
  in.bx_split = link.bx_split;
  in.lane = link.lane;
  in.word = link.word;
}

// CALIBRATION AND PILE-UP

uint32_t calibrate_value(uint32_t raw, uint32_t gain) {
  raw &= 0x1FF;
  gain &= 0xFFF;
  if (raw == kRawMax) return kRawMax;
  const uint32_t scaled = (raw * gain + 512) >> 10;
  return std::min(scaled, kRawMax);
}

uint32_t recip(int n) {
  if (n <= 0) return 0;
  return ((uint32_t{1} << 19) + uint32_t(n)) / (2 * uint32_t(n));
}

CalEvent calibrate(const EventIn& in) {
  CalEvent cal;
  cal.n_eta = in.n_eta;
  cal.n_phi = in.n_phi;
  cal.tower.assign(size_t(in.n_eta) * in.n_phi, Tower{});
  cal.rho.assign(in.n_eta, 0);

  for (int phi = 0; phi < in.n_phi; ++phi) {
    for (int eta = 0; eta < in.n_eta; ++eta) {
      Tower& tower = cal.tower[index_of(eta, phi, in.n_eta)];
      const Tables& tab = in.tables(eta);
      const bool masked = (tab.tower_mask[phi] >> eta) & 1;
      if (masked || lane_zeroed(in.lane[phi], eta)) {
        tower.dead = true;
        continue;
      }
      const uint32_t word = in.at(eta, phi);
      tower.em = uint16_t(calibrate_value(word & 0x1FF, tab.gain_em[eta]));
      tower.had = uint16_t(calibrate_value((word >> 9) & 0x1FF, tab.gain_had[eta]));
      tower.et = uint16_t(tower.em + tower.had);
      tower.fg = uint8_t((word >> 18) & 0xF);
      tower.sat = tower.em == kRawMax || tower.had == kRawMax;
      cal.sat = cal.sat || tower.sat;
    }
  }

  for (int eta = 0; eta < in.n_eta; ++eta) {
    uint64_t sum = 0;
    int count = 0;
    for (int phi = 0; phi < in.n_phi; ++phi) {
      const Tower& tower = cal.at(eta, phi);
      if (tower.dead || tower.et >= in.thr.pu_threshold) continue;
      sum += tower.et;
      ++count;
    }
    cal.rho[eta] = uint32_t((sum * recip(count) + (1u << 13)) >> 14);
  }
  return cal;
}

// TIE ORDER

bool position_before(int eta_a, int phi_a, int eta_b, int phi_b) {
  return eta_a < eta_b || (eta_a == eta_b && phi_a < phi_b);
}

bool jet_before(const Jet& a, const Jet& b) {
  if (a.et != b.et) return a.et > b.et;
  return position_before(a.eta, a.phi, b.eta, b.phi);
}

bool cluster_before(const Cluster& a, const Cluster& b) {
  if (a.et != b.et) return a.et > b.et;
  return position_before(a.eta, a.phi, b.eta, b.phi);
}

// JETS

bool jet_local_max(const CalEvent& cal, int eta, int phi) {
  return local_max(cal, eta, phi, 4, [](const Tower& tower) -> uint32_t { return tower.et; });
}

uint32_t jet_area(const CalEvent& cal, int eta) {
  uint32_t rho_sum = 0;
  for (int e = std::max(0, eta - 4); e <= std::min(cal.n_eta - 1, eta + 4); ++e) rho_sum += cal.rho[e];
  return (9 * rho_sum + 8) >> 4;
}

void find_jets(const CalEvent& cal, const Thresholds& thr, std::vector<Jet>& jets,
               std::vector<uint32_t>& sum9, std::vector<uint32_t>& nsat9) {
  assert(cal.n_phi >= 9);
  jets.clear();
  sum9.assign(cal.tower.size(), 0);
  nsat9.assign(cal.tower.size(), 0);

  for (int eta = 0; eta < cal.n_eta; ++eta) {
    const uint32_t subtract = jet_area(cal, eta);

    for (int phi = 0; phi < cal.n_phi; ++phi) {
      const WindowSum window = window_sum(cal, eta, phi, 4);
      const int index = index_of(eta, phi, cal.n_eta);
      sum9[index] = window.et;
      nsat9[index] = window.nsat;

      if (cal.at(eta, phi).et < thr.jet_seed) continue;
      if (!jet_local_max(cal, eta, phi)) continue;

      const uint32_t et = window.et > subtract ? window.et - subtract : 0;
      if (window.nsat == 0 && et == 0) continue;
      Jet jet;
      jet.eta = eta;
      jet.phi = phi;
      jet.sat = window.nsat > 0;
      jet.et = jet.sat ? kJetEtMax : std::min(et, kJetEtMax);
      jets.push_back(jet);
    }
  }
}

// E/GAMMA AND TAU

void find_eg(const CalEvent& cal, const Thresholds& thr, const EventIn& in,
             std::vector<Cluster>& clusters) {
  clusters.clear();
  const auto tower_em = [](const Tower& tower) -> uint32_t { return tower.em; };

  for (int eta = 0; eta < cal.n_eta; ++eta) {
    for (int phi = 0; phi < cal.n_phi; ++phi) {
      const Tower& seed = cal.at(eta, phi);
      if (seed.em < thr.eg_seed) continue;
      if (!local_max(cal, eta, phi, 1, tower_em)) continue;

      const WindowSum core = window_sum(cal, eta, phi, 1);
      const uint32_t et = core.nsat > 0 ? kClusterEtMax : std::min(core.em, kClusterEtMax);
      if (et == 0) continue;

      const WindowSum outer = window_sum(cal, eta, phi, 3);
      const uint32_t isolation =
          outer.nsat > core.nsat ? kIsoMax : std::min(outer.et - core.et, kIsoMax);

      Cluster cluster;
      cluster.eta = eta;
      cluster.phi = phi;
      cluster.et = et;
      cluster.isolation = isolation;
      judge_isolation(in.tables(eta).eg_iso_lut, cal.n_eta, cluster);
      cluster.fg = (seed.fg & 1) != 0;
      clusters.push_back(cluster);
    }
  }
}

void find_tau(const CalEvent& cal, const Thresholds& thr, const EventIn& in,
              const std::vector<uint32_t>& sum9, const std::vector<uint32_t>& nsat9,
              std::vector<Cluster>& clusters) {
  clusters.clear();
  const auto tower_et = [](const Tower& tower) -> uint32_t { return tower.et; };

  for (int eta = 0; eta < cal.n_eta; ++eta) {
    for (int phi = 0; phi < cal.n_phi; ++phi) {
      const Tower& seed = cal.at(eta, phi);
      if (seed.et < thr.tau_seed) continue;
      if (!local_max(cal, eta, phi, 1, tower_et)) continue;

      const WindowSum core = window_sum(cal, eta, phi, 1);
      const uint32_t et = core.nsat > 0 ? kClusterEtMax : std::min(core.et, kClusterEtMax);
      if (et == 0) continue;

      const int index = index_of(eta, phi, cal.n_eta);
      const uint32_t isolation =
          nsat9[index] > core.nsat ? kIsoMax : std::min(sum9[index] - core.et, kIsoMax);

      Cluster cluster;
      cluster.eta = eta;
      cluster.phi = phi;
      cluster.et = et;
      cluster.isolation = isolation;
      judge_isolation(in.tables(eta).tau_iso_lut, cal.n_eta, cluster);
      cluster.fg = (seed.fg & 2) != 0;
      clusters.push_back(cluster);
    }
  }
}

// CORDIC AND PHI CONSTANTS

int32_t cos_const(int phi, int n_phi) {
  assert(n_phi % 12 == 0 && phi >= 0 && phi < n_phi);
  const int m = n_phi / 6;

  // Only the first sixth is rounded. The rest comes from identities of the exact cosines, so
  // the table keeps the mirror, half-turn and third-of-a-turn symmetries of the phi grid.
  if (phi >= 3 * m) return -cos_const(phi - 3 * m, n_phi);
  if (phi >= 2 * m) return -cos_const(3 * m - 1 - phi, n_phi);
  if (phi >= m) return cos_const(phi - m, n_phi) - cos_const(2 * m - 1 - phi, n_phi);

  const double angle = (phi + 0.5) * 2.0 * kPi / n_phi;
  return int32_t(std::round(32768.0 * std::cos(angle)));
}

int32_t sin_const(int phi, int n_phi) {
  assert(n_phi % 12 == 0 && phi >= 0 && phi < n_phi);
  const int mirror = ((n_phi / 4 - 1 - phi) % n_phi + n_phi) % n_phi;
  return cos_const(mirror, n_phi);
}

int32_t cordic_angle_const(int i) {
  return int32_t(std::round(65536.0 * std::atan(std::ldexp(1.0, -i)) / (2.0 * kPi)));
}

// Right shifts of negative values are arithmetic in g++ (and in C++20).
void cordic(int64_t x_sum, int64_t y_sum, uint32_t& magnitude, uint32_t& angle) {
  const int64_t x0 = x_sum >> 8;
  const int64_t y0 = y_sum >> 8;
  int64_t x = x0;
  int64_t y = y0;
  int64_t z = 0;
  if (x0 < 0) {
    x = -x0;
    y = -y0;
    z = 32768;
  }

  for (int i = 0; i < kCordicIterations; ++i) {
    const int64_t x_shift = x >> i;
    const int64_t y_shift = y >> i;
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += cordic_angle_const(i);
    } else {
      x -= y_shift;
      y += x_shift;
      z -= cordic_angle_const(i);
    }
  }

  const int64_t scaled = (x * kCordicGain + (int64_t{1} << 19)) >> 20;
  magnitude = uint32_t(std::min<int64_t>(std::max<int64_t>(scaled, 0), kMagnitudeMax));
  angle = uint32_t(((z + 8) >> 4) & 0xFFF);
}

// ENERGY SUMS

Sums compute_sums(const CalEvent& cal, const Thresholds& thr, const std::vector<Jet>& all_jets) {
  Sums sums;
  std::vector<uint64_t> ring_et(cal.n_phi, 0);
  std::vector<uint64_t> ring_jet(cal.n_phi, 0);

  for (int phi = 0; phi < cal.n_phi; ++phi) {
    for (int eta = 0; eta < cal.n_eta; ++eta) {
      const Tower& tower = cal.at(eta, phi);
      if (tower.et >= thr.met_threshold) ring_et[phi] += tower.et;
    }
  }
  for (const Jet& jet : all_jets) {
    if (jet.et >= thr.ht_threshold) ring_jet[jet.phi] += jet.et;
  }

  uint64_t et_total = 0;
  uint64_t ht = 0;
  double met_x = 0.0, met_y = 0.0, mht_x = 0.0, mht_y = 0.0;
  for (int phi = 0; phi < cal.n_phi; ++phi) {
    const int64_t c = cos_const(phi, cal.n_phi);
    const int64_t s = sin_const(phi, cal.n_phi);
    et_total += ring_et[phi];
    ht += ring_jet[phi];
    sums.met_x -= int64_t(ring_et[phi]) * c;
    sums.met_y -= int64_t(ring_et[phi]) * s;
    sums.mht_x -= int64_t(ring_jet[phi]) * c;
    sums.mht_y -= int64_t(ring_jet[phi]) * s;

    const double angle = (phi + 0.5) * 2.0 * kPi / cal.n_phi;
    met_x -= kEtStepGeV * double(ring_et[phi]) * std::cos(angle);
    met_y -= kEtStepGeV * double(ring_et[phi]) * std::sin(angle);
    mht_x -= kEtStepGeV * double(ring_jet[phi]) * std::cos(angle);
    mht_y -= kEtStepGeV * double(ring_jet[phi]) * std::sin(angle);
  }

  sums.et_total = uint32_t(et_total & 0xFFFFFF);
  sums.ht = uint32_t(ht & 0xFFFFFF);
  cordic(sums.met_x, sums.met_y, sums.met, sums.met_phi);
  cordic(sums.mht_x, sums.mht_y, sums.mht, sums.mht_phi);
  sums.met_double = std::hypot(met_x, met_y);
  sums.mht_double = std::hypot(mht_x, mht_y);
  return sums;
}

// FRAME

void set_frame_bits(std::array<uint64_t, 20>& frame, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    const uint64_t mask = uint64_t{1} << (position % 64);
    if ((value >> bit) & 1) {
      frame[position / 64] |= mask;
    } else {
      frame[position / 64] &= ~mask;
    }
  }
}

uint64_t get_frame_bits(const std::array<uint64_t, 20>& frame, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    value |= ((frame[position / 64] >> (position % 64)) & 1) << bit;
  }
  return value;
}

void pack_frame(const EventIn& in, EventOut& out) {
  auto& frame = out.frame;
  frame.fill(0);

  // header beat
  set_frame_bits(frame, 0, 12, in.bx & 0xFFF);
  set_frame_bits(frame, 16, 24, in.evnum & 0xFFFFFF);
  set_frame_bits(frame, 40, 1, out.link_error);
  set_frame_bits(frame, 41, 1, out.cal.sat);
  set_frame_bits(frame, 42, 1, in.bx_split);
  set_frame_bits(frame, 43, 1, out.lost_valid);
  set_frame_bits(frame, 44, 1, out.trailer);
  set_frame_bits(frame, 48, 64, out.hdr_mask[0]);
  set_frame_bits(frame, 112, 8, out.hdr_mask[1]);
  set_frame_bits(frame, 120, 64, out.trl_mask[0]);
  set_frame_bits(frame, 184, 8, out.trl_mask[1]);

  // object lists
  for (size_t k = 0; k < out.jets.size() && k < size_t(kNumJets); ++k) {
    set_frame_bits(frame, kListBase + kJetBits * int(k), kJetBits, pack_jet(out.jets[k]));
  }
  for (size_t k = 0; k < out.eg.size() && k < size_t(kNumEg); ++k) {
    set_frame_bits(frame, kListBase + kEgBase + kClusterBits * int(k), kClusterBits,
                   pack_cluster(out.eg[k]));
  }
  for (size_t k = 0; k < out.tau.size() && k < size_t(kNumTau); ++k) {
    set_frame_bits(frame, kListBase + kTauBase + kClusterBits * int(k), kClusterBits,
                   pack_cluster(out.tau[k]));
  }

  // sums beat
  const Sums& sums = out.sums;
  set_frame_bits(frame, kSumsBase + 0, 24, sums.et_total);
  set_frame_bits(frame, kSumsBase + 24, 24, sums.ht);
  set_frame_bits(frame, kSumsBase + 48, 25, sums.met);
  set_frame_bits(frame, kSumsBase + 73, 12, sums.met_phi);
  set_frame_bits(frame, kSumsBase + 85, 25, sums.mht);
  set_frame_bits(frame, kSumsBase + 110, 12, sums.mht_phi);
}

// WHOLE EVENT

EventOut run_event(const EventIn& in) {
  assert(int(in.word.size()) == in.n_eta * in.n_phi);
  assert(int(in.lane.size()) == in.n_phi);
  assert(int(in.tab.gain_em.size()) == in.n_eta && int(in.tab.gain_had.size()) == in.n_eta);
  assert(int(in.tab.tower_mask.size()) == in.n_phi);
  assert(in.column_tab.empty() || int(in.column_tab.size()) == in.n_eta);
  EventOut out;

  for (int phi = 0; phi < in.n_phi; ++phi) {
    switch (in.lane[phi].state) {
      case LaneState::kHeaderError:
        set_lane_bit(out.hdr_mask, phi);
        break;
      case LaneState::kLostValid:
        set_lane_bit(out.hdr_mask, phi);
        out.lost_valid = true;
        break;
      case LaneState::kTrailerError:
        set_lane_bit(out.trl_mask, phi);
        out.trailer = true;
        break;
      default:
        break;
    }
  }
  out.link_error = in.bx_split || out.lost_valid || out.trailer;

  EventIn fields = in;
  fields.thr = register_fields(in.thr);
  out.cal = calibrate(fields);
  find_jets(out.cal, fields.thr, out.all_jets, out.sum9, out.nsat9);
  find_eg(out.cal, fields.thr, in, out.all_eg);
  find_tau(out.cal, fields.thr, in, out.sum9, out.nsat9, out.all_tau);

  out.jets = top_k(out.all_jets, kNumJets);
  out.eg = top_k(out.all_eg, kNumEg);
  out.tau = top_k(out.all_tau, kNumTau);

  out.sums = compute_sums(out.cal, fields.thr, out.all_jets);
  pack_frame(in, out);
  return out;
}

}  // namespace zvj
