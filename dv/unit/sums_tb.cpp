#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <iterator>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzvj_sums.h"
#include "jet_ref.h"
#include "unit_tb.h"
#include "verilated.h"

#ifndef ZVJ_HAVE_MODEL
#error "sums_tb takes its expected values from dv/model/zvj_model.cpp"
#endif
#include "zvj_model.h"

using namespace unit;

namespace {

// EVENT TIMING, as in zvj_sums
constexpr int RX_LAT = 4;
constexpr int CAL_LAT = 3;
constexpr int CAL_LAST = RX_LAT - 1 + CAL_LAT;
constexpr int JET_LAST = CAL_LAST + WIN_LAT;
constexpr int MHT_CAPTURE = JET_LAST + 1 + 5 + 16;

// Cycles after the last column at i_col_info. o_sums is loaded in cycle
// MHT_CAPTURE and must then hold until the next event's load, which covers
// the frame_tx read at FRAME_LAST.
constexpr int SUMS_VALID = MHT_CAPTURE - CAL_LAST + 1;
constexpr int SUMS_READ = FRAME_LAST - CAL_LAST;
static_assert(SUMS_READ >= SUMS_VALID, "sums read before they are loaded");

// link_rx writes the snapshot entry when the frame opens, ahead of the first column.
constexpr int SNAP_AHEAD = 7;

constexpr int SUMS_W = 24 + 24 + 25 + 12 + 25 + 12;
constexpr int MAX_PER_COLUMN = N_PHI / 5;
constexpr uint32_t TOWER_ET_MAX = 1022;
constexpr uint32_t JET_ET_MAX = 0xFFFF;
constexpr double TWO_PI = 6.28318530717958647692;

static_assert(sizeof(Vzvj_sums::i_col_info) == port_bytes(COL_INFO_W), "col_info_t width");
static_assert(sizeof(Vzvj_sums::i_col_tower) == port_bytes(N_PHI * TOWER_W), "tower_t width");
static_assert(sizeof(Vzvj_sums::i_jet_info) == port_bytes(COL_INFO_W), "col_info_t width");
static_assert(sizeof(Vzvj_sums::i_jet_valid) == port_bytes(N_JET_LANES), "lane count");
static_assert(sizeof(Vzvj_sums::i_jet) == port_bytes(N_JET_LANES * JET_W), "jet_t width");
static_assert(sizeof(Vzvj_sums::i_snap) == port_bytes(EV_DEPTH * THRESHOLDS_W), "snapshot width");
static_assert(sizeof(Vzvj_sums::o_sums) == port_bytes(SUMS_W), "sums_t width");

// SUMS WORD
struct SumsWord {
  uint32_t field[6] = {0, 0, 0, 0, 0, 0};
};

bool same_sums(const SumsWord& a, const SumsWord& b) {
  return std::equal(std::begin(a.field), std::end(a.field), std::begin(b.field));
}

constexpr const char* FIELD_NAME[6] = {"et_total", "ht", "met", "met_phi", "mht", "mht_phi"};
constexpr int FIELD_LSB[6] = {0, 24, 48, 73, 85, 110};
constexpr int FIELD_W[6] = {24, 24, 25, 12, 25, 12};

SumsWord from_model(const zvj::Sums& sums) {
  SumsWord word;
  word.field[0] = sums.et_total;
  word.field[1] = sums.ht;
  word.field[2] = sums.met;
  word.field[3] = sums.met_phi;
  word.field[4] = sums.mht;
  word.field[5] = sums.mht_phi;
  return word;
}

template <class T>
SumsWord read_sums(const T& port) {
  SumsWord word;
  for (int i = 0; i < 6; ++i)
    word.field[i] = static_cast<uint32_t>(get_bits(port, FIELD_LSB[i], FIELD_W[i]));
  return word;
}

// EVENTS
struct Event {
  std::string label;
  int number = 0;
  int tag = 0;
  int gap = 2;             // invalid beats ahead of the first column
  bool held_gap = false;   // those beats keep the data of the beat before
  int first_cycle = 0;
  zvj::Thresholds thresholds;
  CalGrid grid;
  std::vector<std::vector<JetWord>> jets = std::vector<std::vector<JetWord>>(N_ETA);  // [eta]
  SumsWord expect;
  int last_cycle() const { return first_cycle + N_ETA - 1; }
};

struct Beat {
  int event = -1;
  int eta = 0;
};

Event plain_event(const std::string& label, std::mt19937_64& rng) {
  Event event;
  event.label = label;
  event.thresholds.jet_seed = rng() & 0x3FF;
  event.thresholds.eg_seed = rng() & 0x1FF;
  event.thresholds.tau_seed = rng() & 0x3FF;
  event.thresholds.pu_threshold = rng() & 0x3FF;
  return event;
}

// TOWER PATTERNS
CalTower tower_of_et(uint32_t et, std::mt19937_64& rng) {
  const uint32_t em = std::min<uint32_t>(static_cast<uint32_t>(rng() % (et + 1)), 510);
  const uint32_t had = std::min<uint32_t>(et - em, 510);
  return make_tower(et - had, had, static_cast<uint32_t>(rng()));
}

CalTower saturated_tower(std::mt19937_64& rng) {
  return make_tower(511, 511, static_cast<uint32_t>(rng()));
}

// Lanes whose phi centre lies in the half plane around quarter * 90 degrees.
bool facing(int phi, int quarter) {
  const double angle = (phi + 0.5) * TWO_PI / N_PHI - quarter * TWO_PI / 4;
  return std::cos(angle) > 1e-9;
}

// JET PLACEMENT
// No two jets lie within four towers of each other in both eta and phi.
bool jet_fits(const Event& event, int eta, int phi) {
  for (int column = std::max(0, eta - 4); column <= std::min(N_ETA - 1, eta + 4); ++column)
    for (const JetWord& other : event.jets[column]) {
      const int distance = std::abs(phi - other.phi);
      if (std::min(distance, N_PHI - distance) <= 4) return false;
    }
  return true;
}

bool add_jet(Event& event, int eta, int phi, uint32_t et, bool sat) {
  if (!jet_fits(event, eta, phi)) return false;
  JetWord jet;
  jet.eta = eta;
  jet.phi = phi;
  jet.sat = sat;
  jet.et = sat ? JET_ET_MAX : std::max<uint32_t>(1, std::min(et, JET_ET_MAX));
  event.jets[eta].push_back(jet);
  return true;
}

// Jets every five columns and every five lanes, the densest the rules allow.
void jet_lattice(Event& event, int phi_offset, const std::function<bool(int)>& keep,
                 const std::function<uint32_t()>& et, bool sat) {
  for (int eta = 0; eta < N_ETA; eta += 5)
    for (int k = 0; k < MAX_PER_COLUMN; ++k) {
      const int phi = (phi_offset + 5 * k) % N_PHI;
      if (keep(phi)) add_jet(event, eta, phi, et(), sat);
    }
}

void scatter_jets(Event& event, std::mt19937_64& rng, int count,
                  const std::function<uint32_t()>& et) {
  for (int tries = 0; count > 0 && tries < 40 * count + 200; ++tries) {
    const int eta = static_cast<int>(rng() % N_ETA);
    const int phi = static_cast<int>(rng() % N_PHI);
    const uint32_t value = et();
    if (add_jet(event, eta, phi, value, value == JET_ET_MAX && rng() % 2)) --count;
  }
}

zvj::CalEvent model_towers(const CalGrid& grid) {
  zvj::CalEvent cal;
  cal.n_eta = N_ETA;
  cal.n_phi = N_PHI;
  cal.tower.resize(N_ETA * N_PHI);
  for (size_t i = 0; i < cal.tower.size(); ++i) {
    const CalTower& tower = grid.tower[i];
    cal.tower[i].em = static_cast<uint16_t>(tower.em);
    cal.tower[i].had = static_cast<uint16_t>(tower.had);
    cal.tower[i].et = static_cast<uint16_t>(tower.et);
    cal.tower[i].fg = static_cast<uint8_t>(tower.fg);
    cal.tower[i].sat = tower.sat;
    cal.tower[i].dead = tower.dead;
    cal.sat = cal.sat || tower.sat;
  }
  cal.rho = grid.rho;
  return cal;
}

// The jets that zvj_jet would send for these towers.
void jets_from_towers(Event& event) {
  for (int eta = 0; eta < N_ETA; ++eta)
    event.grid.rho[eta] = pile_up_rho(event.grid, eta, event.thresholds.pu_threshold);
  std::vector<zvj::Jet> jets;
  std::vector<uint32_t> sum9;
  std::vector<uint32_t> nsat9;
  zvj::find_jets(model_towers(event.grid), event.thresholds, jets, sum9, nsat9);
  for (const zvj::Jet& jet : jets) {
    JetWord word;
    word.et = jet.et;
    word.eta = jet.eta;
    word.phi = jet.phi;
    word.sat = jet.sat;
    event.jets[jet.eta].push_back(word);
  }
}

// THRESHOLDS
uint32_t draw_met_threshold(std::mt19937_64& rng) {
  switch (rng() % 8) {
    case 0: return 0;
    case 1: return 1;
    case 2: return 1023;
    case 3: return static_cast<uint32_t>(rng() & 0x3FF);
    default: return static_cast<uint32_t>(rng() % 24);
  }
}

uint32_t draw_ht_threshold(std::mt19937_64& rng) {
  switch (rng() % 8) {
    case 0: return 0;
    case 1: return JET_ET_MAX;
    case 2: return static_cast<uint32_t>(rng() & 0xFFFF);
    default: return static_cast<uint32_t>(rng() % 120);
  }
}

uint32_t draw_jet_et(std::mt19937_64& rng, uint32_t ht_threshold) {
  switch (rng() % 6) {
    case 0: return JET_ET_MAX;
    case 1: {
      const int64_t near = int64_t{ht_threshold} + static_cast<int64_t>(rng() % 3) - 1;
      return static_cast<uint32_t>(std::min<int64_t>(std::max<int64_t>(near, 1), JET_ET_MAX));
    }
    case 2: return 1 + static_cast<uint32_t>(rng() % JET_ET_MAX);
    default: return 1 + static_cast<uint32_t>(rng() % 400);
  }
}

// RANDOM EVENTS
Event random_event(std::mt19937_64& rng) {
  Event event = plain_event("random", rng);
  event.thresholds.met_threshold = draw_met_threshold(rng);
  event.thresholds.ht_threshold = draw_ht_threshold(rng);
  event.thresholds.pu_threshold = rng() % 64;
  event.thresholds.jet_seed = 5 + rng() % 60;

  add_noise(event.grid, rng, static_cast<int>(rng() % 8), rng() % 4 == 0 ? 0.03 : 0.0);
  const int blobs = static_cast<int>(rng() % 12);
  for (int i = 0; i < blobs; ++i) {
    const uint32_t peak = rng() % 5 == 0 ? 1100 : 10 + static_cast<uint32_t>(rng() % 700);
    add_blob(event.grid, rng, static_cast<int>(rng() % N_ETA), static_cast<int>(rng() % N_PHI),
             peak);
  }

  const int kind = static_cast<int>(rng() % 10);
  const uint32_t ht_threshold = event.thresholds.ht_threshold;
  auto et = [&rng, ht_threshold]() { return draw_jet_et(rng, ht_threshold); };
  if (kind < 5) {
    event.label = "random_found";
    jets_from_towers(event);
  } else if (kind < 8) {
    event.label = "random_scatter";
    scatter_jets(event, rng, static_cast<int>(rng() % (N_ETA * MAX_PER_COLUMN / 4 + 2)), et);
  } else if (kind < 9) {
    event.label = "random_lattice";
    jet_lattice(event, static_cast<int>(rng() % 5), [](int) { return true; }, et, false);
  } else {
    event.label = "random_no_jets";
  }
  return event;
}

// DIRECTED CASES
std::vector<Event> directed_events(std::mt19937_64& rng) {
  std::vector<Event> events;
  auto all_lanes = [](int) { return true; };
  auto jet_max = []() { return JET_ET_MAX; };

  // empty
  events.push_back(plain_event("empty", rng));
  {
    Event event = plain_event("empty_zero_thresholds", rng);
    event.thresholds.met_threshold = 0;
    event.thresholds.ht_threshold = 0;
    events.push_back(event);
  }

  // every tower and jet at its largest value
  {
    Event event = plain_event("saturated_all", rng);
    event.thresholds.met_threshold = 0;
    event.thresholds.ht_threshold = 0;
    for (CalTower& tower : event.grid.tower) tower = saturated_tower(rng);
    jet_lattice(event, 0, all_lanes, jet_max, true);
    events.push_back(event);
  }
  {
    Event event = plain_event("saturated_all_top_thresholds", rng);
    event.thresholds.met_threshold = TOWER_ET_MAX;
    event.thresholds.ht_threshold = JET_ET_MAX;
    for (CalTower& tower : event.grid.tower) tower = saturated_tower(rng);
    jet_lattice(event, 2, all_lanes, jet_max, true);
    events.push_back(event);
  }

  // widest MET and MHT, one half of the ring full and the other empty
  for (int quarter = 0; quarter < 4; ++quarter) {
    Event event = plain_event("saturated_half_" + std::to_string(quarter * 90), rng);
    event.thresholds.met_threshold = 1;
    event.thresholds.ht_threshold = 0;
    for (int phi = 0; phi < N_PHI; ++phi)
      if (facing(phi, quarter))
        for (int eta = 0; eta < N_ETA; ++eta) event.grid.at(eta, phi) = saturated_tower(rng);
    for (int offset = 0; offset < 5; ++offset)
      jet_lattice(event, offset, [quarter](int phi) { return facing(phi, quarter); }, jet_max,
                  offset == 0);
    events.push_back(event);
  }

  // thresholds met exactly and missed by one
  {
    Event event = plain_event("met_threshold_edge", rng);
    const uint32_t threshold = 2 + static_cast<uint32_t>(rng() % (TOWER_ET_MAX - 2));
    event.thresholds.met_threshold = threshold;
    for (int phi = 0; phi < N_PHI; ++phi)
      for (int eta = 0; eta < N_ETA; ++eta)
        if (rng() % 3 == 0)
          event.grid.at(eta, phi) = tower_of_et(threshold - 1 + rng() % 2, rng);
    events.push_back(event);
  }
  {
    Event event = plain_event("met_threshold_top", rng);
    event.thresholds.met_threshold = TOWER_ET_MAX;
    for (int phi = 0; phi < N_PHI; ++phi)
      for (int eta = 0; eta < N_ETA; ++eta)
        event.grid.at(eta, phi) =
            rng() % 2 ? saturated_tower(rng) : make_tower(511, 510, static_cast<uint32_t>(rng()));
    events.push_back(event);
  }
  {
    Event event = plain_event("ht_threshold_edge", rng);
    const uint32_t threshold = 2 + static_cast<uint32_t>(rng() % (JET_ET_MAX - 2));
    event.thresholds.ht_threshold = threshold;
    scatter_jets(event, rng, N_ETA * MAX_PER_COLUMN,
                 [&rng, threshold]() { return threshold - 1 + static_cast<uint32_t>(rng() % 2); });
    events.push_back(event);
  }
  {
    Event event = plain_event("ht_threshold_top", rng);
    event.thresholds.ht_threshold = JET_ET_MAX;
    for (int offset = 0; offset < 5; ++offset)
      jet_lattice(event, offset, all_lanes,
                  [&rng]() { return JET_ET_MAX - static_cast<uint32_t>(rng() % 2); }, false);
    events.push_back(event);
  }
  {
    Event event = plain_event("ht_threshold_zero", rng);
    event.thresholds.ht_threshold = 0;
    scatter_jets(event, rng, 20, []() { return 1u; });
    events.push_back(event);
  }

  // one lane of towers and jets
  for (int phi : {0, N_PHI / 4, N_PHI / 2 - 1, N_PHI - 1}) {
    Event event = plain_event("one_lane", rng);
    event.thresholds.met_threshold = rng() % 4;
    event.thresholds.ht_threshold = rng() % 64;
    for (int eta = 0; eta < N_ETA; ++eta)
      event.grid.at(eta, phi) = tower_of_et(1 + static_cast<uint32_t>(rng() % TOWER_ET_MAX), rng);
    for (int eta = 0; eta < N_ETA; eta += 5)
      add_jet(event, eta, phi, draw_jet_et(rng, event.thresholds.ht_threshold), false);
    events.push_back(event);
  }

  // patterns whose exact MET is zero
  {
    Event event = plain_event("opposite_lanes", rng);
    event.thresholds.met_threshold = 0;
    event.thresholds.ht_threshold = 0;
    for (int phi = 0; phi < N_PHI / 2; ++phi)
      for (int eta = 0; eta < N_ETA; ++eta) {
        const CalTower tower = tower_of_et(static_cast<uint32_t>(rng() % (TOWER_ET_MAX + 1)), rng);
        event.grid.at(eta, phi) = tower;
        event.grid.at(eta, phi + N_PHI / 2) = tower;
      }
    for (int eta = 0; eta < N_ETA; eta += 5) {
      const int phi = static_cast<int>(rng() % (N_PHI / 2));
      const uint32_t et = draw_jet_et(rng, 0);
      add_jet(event, eta, phi, et, false);
      add_jet(event, eta, phi + N_PHI / 2, et, false);
    }
    events.push_back(event);
  }
  {
    Event event = plain_event("thirds", rng);
    event.thresholds.met_threshold = 1;
    const int third = N_PHI / 3;
    for (int phi = 0; phi < third; ++phi)
      for (int eta = 0; eta < N_ETA; ++eta) {
        const CalTower tower = tower_of_et(static_cast<uint32_t>(rng() % (TOWER_ET_MAX + 1)), rng);
        for (int k = 0; k < 3; ++k) event.grid.at(eta, phi + k * third) = tower;
      }
    events.push_back(event);
  }

  // deposits and jets in the first and last columns only
  {
    Event event = plain_event("edge_columns", rng);
    event.thresholds.met_threshold = 1;
    event.thresholds.ht_threshold = 10;
    for (int eta : {0, N_ETA - 1})
      for (int phi = 0; phi < N_PHI; ++phi)
        event.grid.at(eta, phi) = tower_of_et(static_cast<uint32_t>(rng() % 300), rng);
    for (int eta : {0, N_ETA - 1})
      for (int k = 0; k < MAX_PER_COLUMN; ++k)
        add_jet(event, eta, 5 * k + eta % 5, 10 + static_cast<uint32_t>(rng() % 5000), false);
    events.push_back(event);
  }

  // one small tower and one jet, short vectors
  for (int i = 0; i < 4; ++i) {
    Event event = plain_event("one_tower", rng);
    event.thresholds.met_threshold = 1;
    event.thresholds.ht_threshold = 1 + i;
    event.grid.at(static_cast<int>(rng() % N_ETA), static_cast<int>(rng() % N_PHI)) =
        tower_of_et(1 + i, rng);
    add_jet(event, static_cast<int>(rng() % N_ETA), static_cast<int>(rng() % N_PHI), 1 + i,
            false);
    events.push_back(event);
  }

  // dead lanes, jets found in the towers
  {
    Event event = random_event(rng);
    event.label = "dead_lanes";
    for (auto& column : event.jets) column.clear();
    for (int phi = 0; phi < N_PHI; phi += 7)
      for (int eta = 0; eta < N_ETA; ++eta) event.grid.at(eta, phi) = dead_tower();
    jets_from_towers(event);
    events.push_back(event);
  }
  for (int i = 0; i < 2; ++i) {
    Event event = random_event(rng);
    event.label = "found_jets";
    for (auto& column : event.jets) column.clear();
    event.thresholds.ht_threshold = rng() % 50;
    jets_from_towers(event);
    events.push_back(event);
  }
  return events;
}

// EXPECTED RESULT
void build_expect(Event& event) {
  std::vector<zvj::Jet> jets;
  for (int eta = 0; eta < N_ETA; ++eta) {
    int lanes = 0;
    for (const JetWord& word : event.jets[eta]) {
      const int lane = word.phi / 5;
      if ((lanes >> lane) & 1) {
        std::printf("sums_tb: two jets on lane %d at eta %d in event %d, which the jet rules "
                    "forbid\n",
                    lane, eta, event.number);
        std::exit(2);
      }
      lanes |= 1 << lane;
      zvj::Jet jet;
      jet.et = word.et;
      jet.eta = word.eta;
      jet.phi = word.phi;
      jet.sat = word.sat;
      jets.push_back(jet);
    }
  }
  event.expect = from_model(zvj::compute_sums(model_towers(event.grid), event.thresholds, jets));
}

// DRIVERS
// Data fields of an invalid beat are don't-care. They are random, except in a
// held gap, where they keep the values of the beat before as link_rx does.
void put_towers(Vzvj_sums& dut, const Event& event, int eta) {
  for (int phi = 0; phi < N_PHI; ++phi) {
    const CalTower& tower = event.grid.at(eta, phi);
    uint64_t word = tower.em;
    word |= static_cast<uint64_t>(tower.had) << 9;
    word |= static_cast<uint64_t>(tower.et) << 18;
    word |= static_cast<uint64_t>(tower.fg) << 28;
    word |= static_cast<uint64_t>(tower.sat) << 32;
    word |= static_cast<uint64_t>(tower.dead) << 33;
    put_bits(dut.i_col_tower, phi * TOWER_W, TOWER_W, word);
  }
}

ColInfo idle_info(uint64_t previous, bool held, std::mt19937_64& rng) {
  ColInfo info;
  if (held) {
    info = unpack_info(previous);
  } else {
    info.eta = static_cast<int>(rng() & ((1 << ETA_W) - 1));
    info.tag = static_cast<int>(rng() % EV_DEPTH);
  }
  info.valid = false;
  info.first = false;
  info.last = false;
  return info;
}

ColInfo event_info(const Event& event, int eta) {
  ColInfo info;
  info.valid = true;
  info.first = eta == 0;
  info.last = eta == N_ETA - 1;
  info.eta = eta;
  info.tag = event.tag;
  return info;
}

void drive_columns(Vzvj_sums& dut, const Beat& beat, bool held, const std::vector<Event>& events,
                   std::mt19937_64& rng) {
  const uint64_t previous = get_bits(dut.i_col_info, 0, COL_INFO_W);
  if (beat.event >= 0) {
    put_bits(dut.i_col_info, 0, COL_INFO_W, pack_info(event_info(events[beat.event], beat.eta)));
    put_towers(dut, events[beat.event], beat.eta);
    return;
  }
  put_bits(dut.i_col_info, 0, COL_INFO_W, pack_info(idle_info(previous, held, rng)));
  if (!held) fill_random(dut.i_col_tower, N_PHI * TOWER_W, rng);
}

// Lanes without a jet carry random words on every beat.
void drive_jets(Vzvj_sums& dut, const Beat& beat, bool held, const std::vector<Event>& events,
                std::mt19937_64& rng) {
  const uint64_t previous = get_bits(dut.i_jet_info, 0, COL_INFO_W);
  if (beat.event >= 0) {
    const Event& event = events[beat.event];
    uint64_t valid = 0;
    fill_random(dut.i_jet, N_JET_LANES * JET_W, rng);
    for (const JetWord& jet : event.jets[beat.eta]) {
      valid |= 1ull << (jet.phi / 5);
      put_bits(dut.i_jet, (jet.phi / 5) * JET_W, JET_W, pack_jet(jet));
    }
    put_bits(dut.i_jet_info, 0, COL_INFO_W, pack_info(event_info(event, beat.eta)));
    put_bits(dut.i_jet_valid, 0, N_JET_LANES, valid);
    return;
  }
  put_bits(dut.i_jet_info, 0, COL_INFO_W, pack_info(idle_info(previous, held, rng)));
  put_bits(dut.i_jet_valid, 0, N_JET_LANES, 0);
  if (!held) fill_random(dut.i_jet, N_JET_LANES * JET_W, rng);
}

// OUTPUT CHECK
void check_sums(Vzvj_sums& dut, const Event& event, int offset, Score& score) {
  const SumsWord seen = read_sums(dut.o_sums);
  for (int i = 0; i < 6; ++i) {
    if (seen.field[i] == event.expect.field[i]) continue;
    score.fail(event.number,
               "[" + event.label + "] " + FIELD_NAME[i] + " t_last+" + std::to_string(offset),
               "expected " + std::to_string(event.expect.field[i]) + ", seen " +
                   std::to_string(seen.field[i]));
    return;
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const Options options = parse_options(*context);
  auto dut = std::make_unique<Vzvj_sums>(context.get(), "sums");
  Score score("sums_tb", options);
  std::mt19937_64 rng(options.seed);

  // EVENT LIST
  std::vector<Event> events;
  if (options.test == "directed") {
    events = directed_events(rng);
  } else if (options.test != "random") {
    std::printf("sums_tb: unknown test %s\n", options.test.c_str());
    return 2;
  }
  while (static_cast<int>(events.size()) < options.events) events.push_back(random_event(rng));

  // A random event goes between two with equal sums, so that a load the
  // design misses shows as the sums of the event before.
  std::vector<Event> spaced;
  for (Event& event : events) {
    build_expect(event);
    if (!spaced.empty() && same_sums(spaced.back().expect, event.expect)) {
      Event spacer;
      do {
        spacer = random_event(rng);
        build_expect(spacer);
      } while (same_sums(spacer.expect, event.expect) || same_sums(spacer.expect, spaced.back().expect));
      spaced.push_back(spacer);
    }
    spaced.push_back(event);
  }
  events.swap(spaced);
  if (events.empty()) {
    std::printf("sums_tb: no events to run\n");
    return 2;
  }

  // STREAM
  std::vector<Beat> stream;
  std::vector<bool> held;
  for (size_t i = 0; i < events.size(); ++i) {
    Event& event = events[i];
    event.number = static_cast<int>(i);
    event.tag = static_cast<int>(i % EV_DEPTH);
    const int pick = static_cast<int>(rng() % 10);
    // Most gaps are the two beats of back-to-back frames. One in fifty is a
    // pause of up to 3,000 beats, over which o_sums must hold.
    if (i == 0)
      event.gap = 1 + static_cast<int>(rng() % 3);
    else if (rng() % 50 == 0)
      event.gap = 200 + static_cast<int>(rng() % 2800);
    else
      event.gap = pick < 6 ? 2 : pick < 9 ? 3 + static_cast<int>(rng() % 40)
                                          : 43 + static_cast<int>(rng() % 80);
    event.held_gap = rng() % 5 == 0;
    stream.resize(stream.size() + event.gap);
    held.resize(stream.size(), event.held_gap);
    event.first_cycle = static_cast<int>(stream.size());
    for (int eta = 0; eta < N_ETA; ++eta) stream.push_back(Beat{static_cast<int>(i), eta});
    held.resize(stream.size(), false);
  }
  // The last result must hold for a while after its load as well.
  const int end_cycle = events.back().last_cycle() + SUMS_VALID + 300;
  auto beat_at = [&](int cycle) {
    return cycle >= 0 && cycle < static_cast<int>(stream.size()) ? stream[cycle] : Beat{};
  };
  auto held_at = [&](int cycle) {
    return cycle >= 0 && cycle < static_cast<int>(held.size()) && held[cycle];
  };

  // Each event owns o_sums from its first valid cycle to the next event's load.
  std::vector<int> owner(end_cycle, -1);
  for (size_t i = 0; i < events.size(); ++i) {
    const int until = i + 1 < events.size() ? events[i + 1].last_cycle() + SUMS_VALID : end_cycle;
    for (int cycle = events[i].last_cycle() + SUMS_VALID; cycle < until; ++cycle)
      owner[cycle] = static_cast<int>(i);
  }

  // The entry of a tag is rewritten only after its previous event has loaded o_sums.
  std::vector<std::vector<int>> snapshot_writes(end_cycle);
  for (const Event& event : events) {
    const int cycle = std::max(0, event.first_cycle - SNAP_AHEAD);
    if (event.number >= EV_DEPTH) {
      const Event& before = events[event.number - EV_DEPTH];
      if (cycle < before.last_cycle() + SUMS_VALID) {
        std::printf("sums_tb: snapshot of tag %d rewritten while event %d is in flight\n",
                    event.tag, before.number);
        return 2;
      }
    }
    snapshot_writes[cycle].push_back(event.number);
  }

  // RESET
  fill_random(dut->i_snap, EV_DEPTH * THRESHOLDS_W, rng);
  dut->i_rst_n = 0;
  for (int i = 0; i < 5; ++i) {
    dut->i_clk = 0;
    drive_columns(*dut, Beat{}, false, events, rng);
    drive_jets(*dut, Beat{}, false, events, rng);
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  }
  dut->i_rst_n = 1;

  // MAIN LOOP
  int cycle = 0;
  for (; cycle < end_cycle && !context->gotFinish(); ++cycle) {
    dut->i_clk = 0;
    for (int number : snapshot_writes[cycle])
      put_snapshot(*dut, events[number].tag, events[number].thresholds);
    drive_columns(*dut, beat_at(cycle), held_at(cycle), events, rng);
    drive_jets(*dut, beat_at(cycle - WIN_LAT), held_at(cycle - WIN_LAT), events, rng);
    dut->eval();

    if (owner[cycle] >= 0) {
      const Event& event = events[owner[cycle]];
      check_sums(*dut, event, cycle - event.last_cycle(), score);
    }

    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  }

  // COVERAGE SUMMARY
  int saturated = 0;
  int with_jets = 0;
  int random_gaps = 0;
  int tight_gaps = 0;
  SumsWord widest;
  for (const Event& event : events) {
    saturated += std::any_of(event.grid.tower.begin(), event.grid.tower.end(),
                             [](const CalTower& tower) { return tower.sat; })
                     ? 1
                     : 0;
    with_jets += std::any_of(event.jets.begin(), event.jets.end(),
                             [](const std::vector<JetWord>& column) { return !column.empty(); })
                     ? 1
                     : 0;
    if (event.number > 0) {
      random_gaps += event.held_gap ? 0 : 1;
      tight_gaps += event.gap == 2 ? 1 : 0;
    }
    for (int i = 0; i < 6; ++i) widest.field[i] = std::max(widest.field[i], event.expect.field[i]);
  }
  std::printf(
      "sums_tb: %d with saturated towers, %d with jets, %d gaps of random data, %d gaps of two "
      "beats\n",
      saturated, with_jets, random_gaps, tight_gaps);
  std::printf("sums_tb: largest et_total %u, ht %u, met %u, mht %u\n", widest.field[0],
              widest.field[1], widest.field[2], widest.field[4]);

  // An assertion stops the run early. Only events whose whole window was
  // seen are counted.
  int checked = 0;
  for (size_t i = 0; i < events.size(); ++i) {
    const int until = i + 1 < events.size() ? events[i + 1].last_cycle() + SUMS_VALID : end_cycle;
    checked += until <= cycle ? 1 : 0;
  }
  const bool stopped = context->gotError();
  dut->final();
  const bool short_run = checked < static_cast<int>(events.size());
  if (short_run) std::printf("sums_tb: %d events checked of %zu\n", checked, events.size());
  const bool no_random_gap = events.size() >= 10 && random_gaps == 0;
  if (no_random_gap) std::printf("sums_tb: no gap of random data, which the run must have\n");
  const int status = score.finish(checked, stopped);
  return status != 0 || short_run || no_random_gap ? 1 : 0;
}
