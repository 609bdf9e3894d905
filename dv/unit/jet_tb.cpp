#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzvj_jet.h"
#include "jet_ref.h"
#include "unit_tb.h"
#include "verilated.h"

#ifdef ZVJ_HAVE_MODEL
#include "zvj_model.h"
#endif

using namespace unit;

namespace {

static_assert(sizeof(Vzvj_jet::i_col_info) == port_bytes(COL_INFO_W), "col_info_t width");
static_assert(sizeof(Vzvj_jet::i_col_tower) == port_bytes(N_PHI * TOWER_W), "tower_t width");
static_assert(sizeof(Vzvj_jet::i_snap) == port_bytes(EV_DEPTH * THRESHOLDS_W), "snapshot width");
static_assert(sizeof(Vzvj_jet::o_cand) == port_bytes(N_JET_LANES * JET_W), "jet_t width");
static_assert(sizeof(Vzvj_jet::o_sum9_et) == port_bytes(N_PHI * SUM9_W), "sum9 width");
static_assert(sizeof(Vzvj_jet::o_sum9_nsat) == port_bytes(N_PHI * NSAT9_W), "nsat9 width");

struct Thresholds {
  uint32_t ht_threshold = 40;
  uint32_t met_threshold = 1;
  uint32_t pu_threshold = 8;
  uint32_t tau_seed = 8;
  uint32_t eg_seed = 4;
  uint32_t jet_seed = 10;
};

enum class RhoMode { kPileUp, kRandom, kGiven };

struct Event {
  std::string label;
  int number = 0;
  int tag = 0;
  int gap = 2;  // invalid beats ahead of the first column
  int first_cycle = 0;
  Thresholds thresholds;
  RhoMode rho_mode = RhoMode::kPileUp;
  CalGrid grid;
  JetResult expect;
  std::vector<std::vector<int>> lane_jet;  // [eta][lane], index into expect.jets
};

struct Beat {
  int event = -1;
  int eta = 0;
};

// TOWER PATTERNS
CalTower tower_of_et(uint32_t et, uint32_t fg = 0) {
  const uint32_t em = std::min<uint32_t>(et / 2 + et % 2, 510);
  return make_tower(em, std::min<uint32_t>(et - em, 510), fg);
}

void fill_rho(Event& event, std::mt19937_64& rng) {
  for (int eta = 0; eta < N_ETA; ++eta) {
    if (event.rho_mode == RhoMode::kPileUp)
      event.grid.rho[eta] = pile_up_rho(event.grid, eta, event.thresholds.pu_threshold);
    else if (event.rho_mode == RhoMode::kRandom)
      event.grid.rho[eta] = static_cast<uint32_t>(rng() % 600);
  }
}

Thresholds random_thresholds(std::mt19937_64& rng) {
  Thresholds thresholds;
  thresholds.ht_threshold = rng() & 0xFFFF;
  thresholds.met_threshold = rng() & 0x3FF;
  thresholds.pu_threshold = rng() % 64;
  thresholds.tau_seed = rng() & 0x3FF;
  thresholds.eg_seed = rng() & 0x1FF;
  const int pick = static_cast<int>(rng() % 10);
  thresholds.jet_seed = pick == 0 ? rng() % 3 : pick == 1 ? rng() & 0x3FF : 5 + rng() % 60;
  return thresholds;
}

Event random_event(std::mt19937_64& rng) {
  Event event;
  event.label = "random";
  event.thresholds = random_thresholds(rng);
  add_noise(event.grid, rng, static_cast<int>(rng() % 8), (rng() % 4 == 0) ? 0.02 : 0.0);
  const int blobs = static_cast<int>(rng() % 12);
  for (int i = 0; i < blobs; ++i) {
    const uint32_t peak = (rng() % 6 == 0) ? 1100 : 10 + static_cast<uint32_t>(rng() % 700);
    add_blob(event.grid, rng, static_cast<int>(rng() % N_ETA), static_cast<int>(rng() % N_PHI),
             peak);
  }
  event.rho_mode = (rng() % 5 == 0) ? RhoMode::kRandom : RhoMode::kPileUp;
  return event;
}

Event quiet_event(const std::string& label, uint32_t jet_seed) {
  Event event;
  event.label = label;
  event.thresholds.jet_seed = jet_seed;
  event.rho_mode = RhoMode::kGiven;
  return event;
}

// Smallest summed rho that makes the subtraction exactly the target.
uint32_t rho_for_subtraction(uint32_t target) {
  uint32_t pile_up = 0;
  while (((9 * pile_up + 8) >> 4) < target) ++pile_up;
  return pile_up;
}

// DIRECTED CASES
std::vector<Event> directed_events(std::mt19937_64& rng) {
  std::vector<Event> events;
  const int mid = N_ETA / 2;

  // plateau rings
  for (int eta : {0, mid, N_ETA - 1}) {
    Event event = quiet_event("plateau_ring", 20);
    for (int phi = 0; phi < N_PHI; ++phi) event.grid.at(eta, phi) = tower_of_et(60);
    events.push_back(event);
  }
  {
    Event event = quiet_event("plateau_ring_noise", 20);
    add_noise(event.grid, rng, 3, 0.0);
    for (int phi = 0; phi < N_PHI; ++phi) event.grid.at(mid, phi) = tower_of_et(200);
    event.rho_mode = RhoMode::kPileUp;
    event.thresholds.pu_threshold = 20;
    events.push_back(event);
  }

  // saturation
  {
    Event event = quiet_event("saturated_column", 10);
    add_noise(event.grid, rng, 4, 0.0);
    for (int phi = 0; phi < N_PHI; ++phi)
      event.grid.at(mid - 1, phi) = make_tower(511, static_cast<uint32_t>(rng() % 512), 0xF);
    event.rho_mode = RhoMode::kPileUp;
    events.push_back(event);
  }
  {
    Event event = quiet_event("saturated_event", 10);
    for (auto& tower : event.grid.tower) tower = make_tower(511, 511, 0xF);
    events.push_back(event);
  }
  {
    Event event = quiet_event("saturated_event_mixed", 10);
    for (auto& tower : event.grid.tower)
      tower = make_tower(511, static_cast<uint32_t>(rng() % 512), 0);
    event.rho_mode = RhoMode::kRandom;
    events.push_back(event);
  }

  // ties across the phi seam
  {
    Event event = quiet_event("seam_tie", 10);
    event.grid.at(3, N_PHI - 1) = tower_of_et(80);
    event.grid.at(3, 0) = tower_of_et(80);
    event.grid.at(mid, N_PHI - 1) = tower_of_et(80);
    event.grid.at(mid + 1, 0) = tower_of_et(80);
    event.grid.at(N_ETA - 2, N_PHI - 1) = tower_of_et(80);
    event.grid.at(N_ETA - 3, 0) = tower_of_et(80);
    events.push_back(event);
  }

  // deposits at both eta edges, sent back to back
  for (int i = 0; i < 4; ++i) {
    Event event = quiet_event("eta_edges", 15);
    if (i % 2) add_noise(event.grid, rng, 2, 0.0);
    for (int eta : {0, 1, N_ETA - 2, N_ETA - 1}) {
      const int phi = static_cast<int>(rng() % N_PHI);
      event.grid.at(eta, phi) = tower_of_et(100 + static_cast<uint32_t>(rng() % 400));
      event.grid.at(eta, (phi + 2) % N_PHI) = tower_of_et(30);
    }
    if (i == 3) event.grid.at(N_ETA - 1, 5) = make_tower(511, 0, 0);
    event.rho_mode = RhoMode::kRandom;
    events.push_back(event);
  }

  // fourteen seeds in one column
  for (uint32_t last_et : {90u, 90u, 95u}) {
    Event event = quiet_event("seeds_every_5", 10);
    const int eta = last_et == 95 ? N_ETA - 1 : mid;
    for (int phi = 1; phi < N_PHI; phi += 5) event.grid.at(eta, phi) = tower_of_et(90);
    event.grid.at(eta, N_PHI - 1) = tower_of_et(last_et);
    events.push_back(event);
  }
  {
    Event event = quiet_event("seeds_every_5_all_rows", 10);
    for (int eta = 0; eta < N_ETA; eta += 5)
      for (int phi = 0; phi + 4 < N_PHI; phi += 5)
        event.grid.at(eta, phi + eta % 5) = tower_of_et(40 + static_cast<uint32_t>(rng() % 5));
    events.push_back(event);
  }
  {
    Event event = quiet_event("seeds_4_and_last", 10);
    event.grid.at(mid, 4) = tower_of_et(70);
    event.grid.at(mid, N_PHI - 1) = tower_of_et(70);
    event.grid.at(2, 4) = tower_of_et(50);
    event.grid.at(2, N_PHI - 1) = tower_of_et(51);
    events.push_back(event);
  }

  // pile-up subtraction around zero
  for (int excess : {0, 1, -1, -300}) {
    Event event = quiet_event("pile_up_to_zero", 10);
    const uint32_t peak = 300;
    event.grid.at(mid, 7 % N_PHI) = tower_of_et(peak);
    event.grid.rho[mid] = rho_for_subtraction(peak - excess);
    events.push_back(event);
  }
  {
    Event event = quiet_event("pile_up_to_zero_spread", 10);
    event.grid.at(1, 3) = tower_of_et(500);
    const uint32_t pile_up = rho_for_subtraction(500);
    event.grid.rho[0] = pile_up / 3;
    event.grid.rho[2] = pile_up / 3;
    event.grid.rho[5] = pile_up - 2 * (pile_up / 3);
    events.push_back(event);
  }
  {
    Event event = quiet_event("pile_up_saturated_seed", 10);
    event.grid.at(mid, 9) = make_tower(511, 0, 0);
    event.grid.rho[mid] = 16383;
    events.push_back(event);
  }

  // unsaturated sum above the ET field
  {
    Event event = quiet_event("et_clamp", 10);
    for (int de = -4; de <= 4; ++de)
      for (int dp = -4; dp <= 4; ++dp) {
        const bool before = de < 0 || (de == 0 && dp < 0);
        event.grid.at(mid + de, (N_PHI / 2 + dp) % N_PHI) =
            before ? make_tower(510, 509, 0) : make_tower(510, 510, 0);
      }
    events.push_back(event);
  }

  // seed thresholds at the edges
  {
    Event event = quiet_event("seed_zero", 0);
    event.grid.at(mid, 3) = tower_of_et(1);
    events.push_back(event);
  }
  {
    Event event = quiet_event("seed_max", 1023);
    for (auto& tower : event.grid.tower) tower = make_tower(511, 511, 0);
    events.push_back(event);
  }
  for (uint32_t seed : {77u, 78u}) {
    Event event = quiet_event("seed_equal", seed);
    event.grid.at(mid, 11 % N_PHI) = tower_of_et(77);
    events.push_back(event);
  }
  {
    Event event = quiet_event("empty", 0);
    events.push_back(event);
  }

  // dead lanes
  {
    Event event = random_event(rng);
    event.label = "dead_lanes";
    for (int phi = 0; phi < N_PHI; phi += 7)
      for (int eta = 0; eta < N_ETA; ++eta) event.grid.at(eta, phi) = dead_tower();
    events.push_back(event);
  }
  return events;
}

// EXPECTED RESULTS
void build_expect(Event& event, Score& score) {
  event.expect = find_jets_ref(event.grid, event.thresholds.jet_seed);

#ifdef ZVJ_HAVE_MODEL
  zvj::CalEvent cal;
  cal.n_eta = N_ETA;
  cal.n_phi = N_PHI;
  cal.tower.resize(N_ETA * N_PHI);
  for (size_t i = 0; i < cal.tower.size(); ++i) {
    const CalTower& tower = event.grid.tower[i];
    cal.tower[i].em = static_cast<uint16_t>(tower.em);
    cal.tower[i].had = static_cast<uint16_t>(tower.had);
    cal.tower[i].et = static_cast<uint16_t>(tower.et);
    cal.tower[i].fg = static_cast<uint8_t>(tower.fg);
    cal.tower[i].sat = tower.sat;
    cal.tower[i].dead = tower.dead;
    cal.sat = cal.sat || tower.sat;
  }
  cal.rho = event.grid.rho;
  zvj::Thresholds thresholds;
  thresholds.jet_seed = event.thresholds.jet_seed;
  thresholds.eg_seed = event.thresholds.eg_seed;
  thresholds.tau_seed = event.thresholds.tau_seed;
  thresholds.pu_threshold = event.thresholds.pu_threshold;
  thresholds.met_threshold = event.thresholds.met_threshold;
  thresholds.ht_threshold = event.thresholds.ht_threshold;
  std::vector<zvj::Jet> model_jets;
  std::vector<uint32_t> model_sum9;
  std::vector<uint32_t> model_nsat9;
  zvj::find_jets(cal, thresholds, model_jets, model_sum9, model_nsat9);

  // The model is the reference. The local rules only flag a disagreement.
  JetResult model;
  for (const zvj::Jet& jet : model_jets) {
    JetWord word;
    word.et = jet.et;
    word.eta = jet.eta;
    word.phi = jet.phi;
    word.sat = jet.sat;
    model.jets.push_back(word);
  }
  model.sum9 = model_sum9;
  model.nsat9 = model_nsat9;
  auto by_position = [](const JetWord& a, const JetWord& b) {
    return comes_before(a.eta, a.phi, b.eta, b.phi);
  };
  std::vector<JetWord> local = event.expect.jets;
  std::vector<JetWord> other = model.jets;
  std::sort(local.begin(), local.end(), by_position);
  std::sort(other.begin(), other.end(), by_position);
  if (local != other || event.expect.sum9 != model.sum9 || event.expect.nsat9 != model.nsat9)
    score.fail(event.number, "reference",
               "zvj::find_jets and the local jet rules disagree (" +
                   std::to_string(other.size()) + " and " + std::to_string(local.size()) +
                   " jets)");
  event.expect = model;
#else
  (void)score;
#endif

  event.lane_jet.assign(N_ETA, std::vector<int>(N_JET_LANES, -1));
  for (size_t i = 0; i < event.expect.jets.size(); ++i) {
    const JetWord& jet = event.expect.jets[i];
    int& slot = event.lane_jet[jet.eta][jet.phi / 5];
    if (slot >= 0) {
      std::printf("jet_tb: two jets on lane %d at eta %d in event %d, which the jet rules forbid\n",
                  jet.phi / 5, jet.eta, event.number);
      std::exit(2);
    }
    slot = static_cast<int>(i);
  }
}

// DRIVERS
void drive_towers(Vzvj_jet& dut, const Event* event, int eta, std::mt19937_64& rng) {
  if (!event) {
    fill_random(dut.i_col_tower, N_PHI * TOWER_W, rng);
    return;
  }
  for (int phi = 0; phi < N_PHI; ++phi) {
    const CalTower& tower = event->grid.at(eta, phi);
    uint64_t word = tower.em;
    word |= static_cast<uint64_t>(tower.had) << 9;
    word |= static_cast<uint64_t>(tower.et) << 18;
    word |= static_cast<uint64_t>(tower.fg) << 28;
    word |= static_cast<uint64_t>(tower.sat) << 32;
    word |= static_cast<uint64_t>(tower.dead) << 33;
    put_bits(dut.i_col_tower, phi * TOWER_W, TOWER_W, word);
  }
}

ColInfo beat_info(const Beat& beat, const std::vector<Event>& events, std::mt19937_64& rng) {
  ColInfo info;
  if (beat.event < 0) {
    info.eta = static_cast<int>(rng() % N_ETA);
    info.tag = static_cast<int>(rng() % EV_DEPTH);
    return info;
  }
  info.valid = true;
  info.first = beat.eta == 0;
  info.last = beat.eta == N_ETA - 1;
  info.eta = beat.eta;
  info.tag = events[beat.event].tag;
  return info;
}

// OUTPUT CHECK
void check_beat(Vzvj_jet& dut, const Beat& beat, const std::vector<Event>& events,
                Score& score) {
  const ColInfo seen = unpack_info(get_bits(dut.o_cand_info, 0, COL_INFO_W));
  const uint64_t lanes_valid = get_bits(dut.o_cand_valid, 0, N_JET_LANES);

  if (beat.event < 0) {
    if (seen.valid || lanes_valid)
    {
      char text[64];
      std::snprintf(text, sizeof text, " cand_valid=0x%llx",
                    static_cast<unsigned long long>(lanes_valid));
      score.fail(-1, "idle beat", "expected no valid output, seen " + info_text(seen) + text);
    }
    return;
  }

  const Event& event = events[beat.event];
  ColInfo want;
  want.valid = true;
  want.first = beat.eta == 0;
  want.last = beat.eta == N_ETA - 1;
  want.eta = beat.eta;
  want.tag = event.tag;
  const std::string where = "[" + event.label + "] eta " + std::to_string(beat.eta);
  if (seen.valid != want.valid || seen.first != want.first || seen.last != want.last ||
      seen.eta != want.eta || seen.tag != want.tag) {
    score.fail(event.number, where + " o_cand_info",
               "expected " + info_text(want) + ", seen " + info_text(seen));
    return;
  }

  for (int lane = 0; lane < N_JET_LANES; ++lane) {
    const int index = event.lane_jet[beat.eta][lane];
    const bool valid = (lanes_valid >> lane) & 1;
    const JetWord got = unpack_jet(get_bits(dut.o_cand, lane * JET_W, JET_W));
    const std::string name = where + " lane " + std::to_string(lane);
    if (index < 0) {
      if (valid) score.fail(event.number, name, "expected no jet, seen " + jet_text(got));
      continue;
    }
    const JetWord& jet = event.expect.jets[index];
    if (!valid)
      score.fail(event.number, name, "expected " + jet_text(jet) + ", seen no jet");
    else if (got != jet)
      score.fail(event.number, name, "expected " + jet_text(jet) + ", seen " + jet_text(got));
  }

  for (int phi = 0; phi < N_PHI; ++phi) {
    const uint32_t sum = static_cast<uint32_t>(get_bits(dut.o_sum9_et, phi * SUM9_W, SUM9_W));
    const uint32_t count =
        static_cast<uint32_t>(get_bits(dut.o_sum9_nsat, phi * NSAT9_W, NSAT9_W));
    const uint32_t want_sum = event.expect.sum9[phi * N_ETA + beat.eta];
    const uint32_t want_count = event.expect.nsat9[phi * N_ETA + beat.eta];
    if (sum != want_sum || count != want_count) {
      score.fail(event.number, where + " phi " + std::to_string(phi) + " sum9/nsat9",
                 "expected " + std::to_string(want_sum) + "/" + std::to_string(want_count) +
                     ", seen " + std::to_string(sum) + "/" + std::to_string(count));
      break;
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const Options options = parse_options(*context);
  auto dut = std::make_unique<Vzvj_jet>(context.get(), "jet");
  Score score("jet_tb", options);
  std::mt19937_64 rng(options.seed);

  // EVENT LIST
  std::vector<Event> events;
  if (options.test == "directed") {
    events = directed_events(rng);
  } else if (options.test != "random") {
    std::printf("jet_tb: unknown test %s\n", options.test.c_str());
    return 2;
  }
  while (static_cast<int>(events.size()) < options.events) events.push_back(random_event(rng));

  std::vector<Beat> stream;
  for (size_t i = 0; i < events.size(); ++i) {
    Event& event = events[i];
    event.number = static_cast<int>(i);
    event.tag = static_cast<int>(i % EV_DEPTH);
    if (i == 0) {
      event.gap = 1 + static_cast<int>(rng() % 3);
    } else {
      const bool back_to_back = event.label == "eta_edges" || rng() % 10 < 6;
      event.gap = back_to_back ? 2 : 3 + static_cast<int>(rng() % 40);
    }
    fill_rho(event, rng);
    build_expect(event, score);
    stream.resize(stream.size() + event.gap);
    event.first_cycle = static_cast<int>(stream.size());
    for (int eta = 0; eta < N_ETA; ++eta) stream.push_back(Beat{static_cast<int>(i), eta});
  }
  const int end_cycle = static_cast<int>(stream.size()) + WIN_LAT + 4;
  auto beat_at = [&](int n) {
    return (n >= 0 && n < static_cast<int>(stream.size())) ? stream[n] : Beat{};
  };

  // A snapshot entry is written seven cycles ahead of the first column, as
  // link_rx does when the frame opens.
  std::vector<std::vector<int>> snapshot_writes(end_cycle + 1);
  for (const Event& event : events)
    snapshot_writes[std::max(0, event.first_cycle - 7)].push_back(event.number);

  // RESET
  fill_random(dut->i_snap, EV_DEPTH * THRESHOLDS_W, rng);
  dut->i_rst_n = 0;
  for (int i = 0; i < 5; ++i) {
    dut->i_clk = 0;
    put_bits(dut->i_col_info, 0, COL_INFO_W, pack_info(beat_info(Beat{}, events, rng)));
    drive_towers(*dut, nullptr, 0, rng);
    put_bits(dut->i_rho_info, 0, COL_INFO_W, pack_info(beat_info(Beat{}, events, rng)));
    put_bits(dut->i_rho, 0, RHO_W, rng());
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

    const Beat column = beat_at(cycle);
    const Event* column_event = column.event >= 0 ? &events[column.event] : nullptr;
    put_bits(dut->i_col_info, 0, COL_INFO_W, pack_info(beat_info(column, events, rng)));
    drive_towers(*dut, column_event, column.eta, rng);

    const Beat rho_beat = beat_at(cycle - RHO_LAT);
    put_bits(dut->i_rho_info, 0, COL_INFO_W, pack_info(beat_info(rho_beat, events, rng)));
    put_bits(dut->i_rho, 0, RHO_W,
             rho_beat.event >= 0 ? events[rho_beat.event].grid.rho[rho_beat.eta] : rng());
    dut->eval();

    check_beat(*dut, beat_at(cycle - WIN_LAT), events, score);

    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  }

  // COVERAGE SUMMARY
  size_t jets = 0;
  size_t saturated = 0;
  size_t clamped = 0;
  int busiest_column = 0;
  for (const Event& event : events) {
    jets += event.expect.jets.size();
    for (const JetWord& jet : event.expect.jets) {
      saturated += jet.sat ? 1 : 0;
      clamped += (!jet.sat && jet.et == 0xFFFF) ? 1 : 0;
    }
    for (const auto& lanes : event.lane_jet)
      busiest_column = std::max<int>(
          busiest_column, static_cast<int>(std::count_if(lanes.begin(), lanes.end(),
                                                         [](int index) { return index >= 0; })));
  }
  std::printf("jet_tb: %zu jets expected, %zu saturated, %zu clamped, up to %d in one column\n",
              jets, saturated, clamped, busiest_column);

  // An assertion stops the run early. Only events whose outputs were all
  // seen are counted.
  int checked = 0;
  for (const Event& event : events)
    checked += (event.first_cycle + N_ETA - 1 + WIN_LAT < cycle) ? 1 : 0;
  const bool stopped = context->gotError();
  dut->final();
  return score.finish(checked, stopped);
}
