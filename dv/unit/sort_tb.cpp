#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzvj_sort.h"
#include "unit_tb.h"
#include "verilated.h"

#ifdef ZVJ_HAVE_MODEL
#include "zvj_model.h"
#endif

using namespace unit;

namespace {

static_assert(sizeof(Vzvj_sort::i_jet_info) == port_bytes(COL_INFO_W), "col_info_t width");
static_assert(sizeof(Vzvj_sort::i_jet_valid) == port_bytes(N_JET_LANES), "lane count");
static_assert(sizeof(Vzvj_sort::i_jet) == port_bytes(N_JET_LANES * JET_W), "jet_t width");
static_assert(sizeof(Vzvj_sort::o_jet_list) == port_bytes(N_JET * JET_W), "list width");
static_assert(sizeof(Vzvj_sort::i_clu_info) == port_bytes(COL_INFO_W), "col_info_t width");
static_assert(sizeof(Vzvj_sort::i_eg_valid) == port_bytes(N_CLU_LANES), "cluster lane count");
static_assert(sizeof(Vzvj_sort::i_eg) == port_bytes(N_CLU_LANES * CLU_W), "cluster_t width");
static_assert(sizeof(Vzvj_sort::i_tau) == port_bytes(N_CLU_LANES * CLU_W), "cluster_t width");
static_assert(sizeof(Vzvj_sort::o_eg_list) == port_bytes(N_EG * CLU_W), "e/gamma list width");
static_assert(sizeof(Vzvj_sort::o_tau_list) == port_bytes(N_TAU * CLU_W), "tau list width");

// Seeds of one column are at least five apart around the ring.
constexpr int MAX_PER_COLUMN = N_PHI / 5;

// The cluster stream trails the jet stream by one cycle, so the lists of
// both kinds are due in the same cycle.
constexpr int CLU_DELAY = CLU_LAT - WIN_LAT;

enum class Pattern {
  kRandom,
  kEmpty,
  kSparse,
  kFull,
  kEqual,
  kRising,
  kFalling,
  kFirstColumn,
  kLastColumn,
  kSaturated,
  kFewTiers
};

const char* pattern_name(Pattern pattern) {
  switch (pattern) {
    case Pattern::kRandom: return "random";
    case Pattern::kEmpty: return "empty";
    case Pattern::kSparse: return "sparse";
    case Pattern::kFull: return "full";
    case Pattern::kEqual: return "equal_et";
    case Pattern::kRising: return "rising_et";
    case Pattern::kFalling: return "falling_et";
    case Pattern::kFirstColumn: return "first_column";
    case Pattern::kLastColumn: return "last_column";
    case Pattern::kSaturated: return "saturated";
    case Pattern::kFewTiers: return "few_tiers";
  }
  return "?";
}

enum class ClusterPattern {
  kRandom,
  kEmpty,
  kSparse,
  kExactList,
  kFull,
  kEqual,
  kTieAtCut,
  kSaturated,
  kOneColumn,
  kRising,
  kFalling
};

const char* pattern_name(ClusterPattern pattern) {
  switch (pattern) {
    case ClusterPattern::kRandom: return "random";
    case ClusterPattern::kEmpty: return "empty";
    case ClusterPattern::kSparse: return "sparse";
    case ClusterPattern::kExactList: return "exact_list";
    case ClusterPattern::kFull: return "full";
    case ClusterPattern::kEqual: return "equal_et";
    case ClusterPattern::kTieAtCut: return "tie_at_cut";
    case ClusterPattern::kSaturated: return "saturated";
    case ClusterPattern::kOneColumn: return "one_column";
    case ClusterPattern::kRising: return "rising_et";
    case ClusterPattern::kFalling: return "falling_et";
  }
  return "?";
}

using ClusterColumns = std::vector<std::vector<ClusterWord>>;  // [eta], one per lane at most

struct Event {
  Pattern pattern = Pattern::kRandom;
  ClusterPattern eg_pattern = ClusterPattern::kRandom;
  ClusterPattern tau_pattern = ClusterPattern::kRandom;
  int number = 0;
  int tag = 0;
  int gap = 2;
  int first_cycle = 0;
  std::vector<std::vector<JetWord>> column;  // [eta], one jet per lane at most
  ClusterColumns eg_column;
  ClusterColumns tau_column;
  std::vector<JetWord> expect;  // N_JET entries, zero when unfilled
  std::vector<ClusterWord> expect_eg;
  std::vector<ClusterWord> expect_tau;
};

struct Beat {
  int event = -1;
  int eta = 0;
};

// PLACEMENT
// Positions are drawn until the column is full, keeping every pair at least
// five apart around the ring as the jet rules guarantee.
std::vector<int> place_column(std::mt19937_64& rng, int count, bool packed) {
  std::vector<int> phis;
  if (count <= 0) return phis;
  if (packed) {
    const int rotation = static_cast<int>(rng() % N_PHI);
    for (int k = 0; k < MAX_PER_COLUMN; ++k) phis.push_back((rotation + 5 * k) % N_PHI);
    std::shuffle(phis.begin(), phis.end(), rng);
    phis.resize(std::min<size_t>(phis.size(), count));
    return phis;
  }
  for (int tries = 0; tries < 200 && static_cast<int>(phis.size()) < count; ++tries) {
    const int phi = static_cast<int>(rng() % N_PHI);
    bool clear = true;
    for (int other : phis) {
      const int distance = std::abs(phi - other);
      if (std::min(distance, N_PHI - distance) < 5) clear = false;
    }
    if (clear) phis.push_back(phi);
  }
  return phis;
}

uint32_t draw_et(std::mt19937_64& rng, Pattern pattern, int eta) {
  switch (pattern) {
    case Pattern::kEqual: return 500;
    case Pattern::kRising: return 100 + static_cast<uint32_t>(eta) * 10 + rng() % 3;
    case Pattern::kFalling: return 2000 - static_cast<uint32_t>(eta) * 10 - rng() % 3;
    case Pattern::kFewTiers: {
      static const uint32_t tiers[] = {1, 40, 41, 0xFFFE, 0xFFFF};
      return tiers[rng() % 5];
    }
    case Pattern::kSaturated: return (rng() % 3) ? 0xFFFF : 0xFF00 + rng() % 0x100;
    default: break;
  }
  return (rng() % 4 == 0) ? 1 + rng() % 64 : 1 + rng() % 0xFFFF;
}

// CLUSTERS
// Seeds of one kind in one column are at least two apart around the ring,
// so lane p/2 never holds two of them.
bool phi_apart(const std::vector<ClusterWord>& column, int phi) {
  for (const ClusterWord& other : column) {
    const int distance = std::abs(phi - other.phi);
    if (std::min(distance, N_PHI - distance) < 2) return false;
  }
  return true;
}

// Adds one cluster at a free position of the column, when one is found.
bool add_cluster(std::mt19937_64& rng, std::vector<ClusterWord>& column, int eta) {
  for (int tries = 0; tries < 50; ++tries) {
    const int lane = static_cast<int>(rng() % N_CLU_LANES);
    const int phi = 2 * lane + static_cast<int>(rng() % 2);
    if (!phi_apart(column, phi)) continue;
    ClusterWord cluster;
    cluster.eta = eta;
    cluster.phi = phi;
    cluster.iso = rng() % 2;
    cluster.fg = rng() % 2;
    column.push_back(cluster);
    return true;
  }
  return false;
}

// Every lane of the column, all at even or all at odd phi.
void fill_column(std::mt19937_64& rng, std::vector<ClusterWord>& column, int eta) {
  const int parity = static_cast<int>(rng() % 2);
  for (int lane = 0; lane < N_CLU_LANES; ++lane) {
    ClusterWord cluster;
    cluster.eta = eta;
    cluster.phi = 2 * lane + parity;
    cluster.iso = rng() % 2;
    cluster.fg = rng() % 2;
    column.push_back(cluster);
  }
}

uint32_t draw_cluster_et(std::mt19937_64& rng, ClusterPattern pattern, int eta) {
  switch (pattern) {
    case ClusterPattern::kEqual: return 300;
    case ClusterPattern::kRising:
      return 16 + static_cast<uint32_t>(eta * (900 / N_ETA)) + rng() % 3;
    case ClusterPattern::kFalling:
      return 1000 - static_cast<uint32_t>(eta * (900 / N_ETA)) - rng() % 3;
    case ClusterPattern::kSaturated:
      return (rng() % 3) ? CLU_ET_MAX : CLU_ET_MAX - 1 - rng() % 0x40;
    default: break;
  }
  return (rng() % 3 == 0) ? 1 + rng() % 8 : 1 + rng() % CLU_ET_MAX;
}

std::vector<ClusterWord> flatten(const ClusterColumns& columns) {
  std::vector<ClusterWord> all;
  for (const auto& column : columns) all.insert(all.end(), column.begin(), column.end());
  return all;
}

ClusterColumns make_clusters(std::mt19937_64& rng, ClusterPattern pattern) {
  ClusterColumns columns(N_ETA);

  // Positions
  int total = 0;
  switch (pattern) {
    case ClusterPattern::kEmpty: break;
    case ClusterPattern::kSparse: total = 1 + static_cast<int>(rng() % (N_EG - 1)); break;
    case ClusterPattern::kExactList: total = N_EG; break;
    case ClusterPattern::kTieAtCut: total = N_EG + 1 + static_cast<int>(rng() % 8); break;
    case ClusterPattern::kOneColumn: {
      const int choice = static_cast<int>(rng() % 3);
      const int eta = choice == 0 ? 0 : choice == 1 ? N_ETA - 1 : static_cast<int>(rng() % N_ETA);
      fill_column(rng, columns[eta], eta);
      break;
    }
    case ClusterPattern::kFull:
    case ClusterPattern::kEqual:
    case ClusterPattern::kSaturated:
      for (int eta = 0; eta < N_ETA; ++eta) fill_column(rng, columns[eta], eta);
      break;
    default:
      for (int eta = 0; eta < N_ETA; ++eta) {
        if (rng() % 6 == 0) {
          fill_column(rng, columns[eta], eta);
          continue;
        }
        const int count = (rng() % 4 == 0) ? static_cast<int>(rng() % (N_CLU_LANES + 1))
                                           : static_cast<int>(rng() % 3);
        for (int k = 0; k < count; ++k) add_cluster(rng, columns[eta], eta);
      }
      break;
  }
  for (int placed = 0, tries = 0; placed < total && tries < 1000; ++tries) {
    const int eta = static_cast<int>(rng() % N_ETA);
    placed += add_cluster(rng, columns[eta], eta) ? 1 : 0;
  }

  // Energies
  for (auto& column : columns)
    for (ClusterWord& cluster : column) cluster.et = draw_cluster_et(rng, pattern, cluster.eta);

  // At most N_EG - 1 clusters lie above a shared ET, so the last list entry
  // and the first one left out always tie.
  if (pattern == ClusterPattern::kTieAtCut) {
    static const uint32_t bases[] = {1, 2, 0x155, 0x3FE, CLU_ET_MAX};
    const uint32_t base = bases[rng() % 5];
    int above = base == CLU_ET_MAX ? 0 : static_cast<int>(rng() % N_EG);
    for (auto& column : columns)
      for (ClusterWord& cluster : column) cluster.et = base;
    std::vector<ClusterWord*> order;
    for (auto& column : columns)
      for (ClusterWord& cluster : column) order.push_back(&cluster);
    std::shuffle(order.begin(), order.end(), rng);
    for (ClusterWord* cluster : order) {
      if (above-- <= 0) break;
      cluster->et = base + 1 + static_cast<uint32_t>(rng() % (CLU_ET_MAX - base));
    }
  }
  return columns;
}

std::vector<ClusterWord> top_clusters(const ClusterColumns& columns, int size) {
  std::vector<ClusterWord> all = flatten(columns);
  std::sort(all.begin(), all.end(), cluster_ahead);
  all.resize(size);
  return all;
}

Event make_event(std::mt19937_64& rng, Pattern pattern, ClusterPattern eg_pattern,
                 ClusterPattern tau_pattern) {
  Event event;
  event.pattern = pattern;
  event.eg_pattern = eg_pattern;
  event.tau_pattern = tau_pattern;
  event.column.resize(N_ETA);
  int sparse_left = 1 + static_cast<int>(rng() % (N_JET - 1));

  for (int eta = 0; eta < N_ETA; ++eta) {
    int count = 0;
    bool packed = false;
    switch (pattern) {
      case Pattern::kEmpty: break;
      case Pattern::kSparse:
        count = (sparse_left > 0 && rng() % 4 == 0) ? 1 + static_cast<int>(rng() % 2) : 0;
        count = std::min(count, sparse_left);
        sparse_left -= count;
        break;
      case Pattern::kFull:
      case Pattern::kEqual:
      case Pattern::kFewTiers:
      case Pattern::kSaturated:
        count = MAX_PER_COLUMN;
        packed = true;
        break;
      case Pattern::kFirstColumn:
        count = eta == 0 ? MAX_PER_COLUMN : 0;
        packed = true;
        break;
      case Pattern::kLastColumn:
        count = eta == N_ETA - 1 ? MAX_PER_COLUMN : 0;
        packed = true;
        break;
      default:
        count = static_cast<int>(rng() % (MAX_PER_COLUMN + 1));
        packed = rng() % 2;
        break;
    }
    for (int phi : place_column(rng, count, packed)) {
      JetWord jet;
      jet.eta = eta;
      jet.phi = phi;
      jet.et = draw_et(rng, pattern, eta);
      jet.sat = jet.et == 0xFFFF && (pattern == Pattern::kSaturated || rng() % 2);
      event.column[eta].push_back(jet);
    }
  }

  // Expected list from a plain sort over every candidate of the event.
  std::vector<JetWord> all;
  for (const auto& column : event.column) all.insert(all.end(), column.begin(), column.end());
  std::sort(all.begin(), all.end(), jet_ahead);
  all.resize(N_JET);
  event.expect = all;

  event.eg_column = make_clusters(rng, eg_pattern);
  event.tau_column = make_clusters(rng, tau_pattern);
  event.expect_eg = top_clusters(event.eg_column, N_EG);
  event.expect_tau = top_clusters(event.tau_column, N_TAU);
  return event;
}

// The model fills its list by insertion, the way a sorter would. It is
// compared against the plain sort so that the two references agree.
bool model_agrees(const ClusterColumns& columns, const std::vector<ClusterWord>& expect) {
#ifdef ZVJ_HAVE_MODEL
  std::vector<zvj::Cluster> candidates;
  for (const ClusterWord& cluster : flatten(columns)) {
    zvj::Cluster object;
    object.et = cluster.et;
    object.eta = cluster.eta;
    object.phi = cluster.phi;
    object.iso = cluster.iso;
    object.fg = cluster.fg;
    candidates.push_back(object);
  }
  const std::vector<zvj::Cluster> list = zvj::top_k(candidates, expect.size());
  for (size_t k = 0; k < expect.size(); ++k) {
    ClusterWord cluster;
    if (k < list.size()) {
      cluster.et = list[k].et;
      cluster.eta = list[k].eta;
      cluster.phi = list[k].phi;
      cluster.iso = list[k].iso;
      cluster.fg = list[k].fg;
    }
    if (cluster != expect[k]) return false;
  }
#else
  (void)columns;
  (void)expect;
#endif
  return true;
}

bool model_agrees(const Event& event) {
  if (!model_agrees(event.eg_column, event.expect_eg)) return false;
  if (!model_agrees(event.tau_column, event.expect_tau)) return false;
#ifdef ZVJ_HAVE_MODEL
  std::vector<zvj::Jet> candidates;
  for (const auto& column : event.column)
    for (const JetWord& jet : column) {
      zvj::Jet object;
      object.et = jet.et;
      object.eta = jet.eta;
      object.phi = jet.phi;
      object.sat = jet.sat;
      candidates.push_back(object);
    }
  const std::vector<zvj::Jet> list = zvj::top_k(candidates, N_JET);
  for (int k = 0; k < N_JET; ++k) {
    JetWord jet;
    if (k < static_cast<int>(list.size())) {
      jet.et = list[k].et;
      jet.eta = list[k].eta;
      jet.phi = list[k].phi;
      jet.sat = list[k].sat;
    }
    if (jet != event.expect[k]) return false;
  }
#else
  (void)event;
#endif
  return true;
}

// DRIVERS
// Data of lanes without a candidate, and every field of an invalid beat
// other than valid, are random.
ColInfo beat_info(const Beat& beat, const std::vector<Event>& events, std::mt19937_64& rng) {
  ColInfo info;
  info.eta = static_cast<int>(rng() % N_ETA);
  info.tag = static_cast<int>(rng() % EV_DEPTH);
  if (beat.event >= 0) {
    info.valid = true;
    info.first = beat.eta == 0;
    info.last = beat.eta == N_ETA - 1;
    info.eta = beat.eta;
    info.tag = events[beat.event].tag;
  }
  return info;
}

void drive_jets(Vzvj_sort& dut, const Beat& beat, const ColInfo& info,
                const std::vector<Event>& events, std::mt19937_64& rng) {
  uint64_t valid = 0;
  fill_random(dut.i_jet, N_JET_LANES * JET_W, rng);
  if (beat.event >= 0)
    for (const JetWord& jet : events[beat.event].column[beat.eta]) {
      const int lane = jet.phi / 5;
      valid |= 1ull << lane;
      put_bits(dut.i_jet, lane * JET_W, JET_W, pack_jet(jet));
    }
  put_bits(dut.i_jet_info, 0, COL_INFO_W, pack_info(info));
  put_bits(dut.i_jet_valid, 0, N_JET_LANES, valid);
}

template <class Valid, class Lanes>
void drive_cluster_lanes(Valid& valid_port, Lanes& lane_port,
                         const std::vector<ClusterWord>* column, std::mt19937_64& rng) {
  fill_random(lane_port, N_CLU_LANES * CLU_W, rng);
  uint64_t valid = 0;
  if (column)
    for (const ClusterWord& cluster : *column) {
      const int lane = cluster.phi / 2;
      valid |= 1ull << lane;
      put_bits(lane_port, lane * CLU_W, CLU_W, pack_cluster(cluster));
    }
  put_bits(valid_port, 0, N_CLU_LANES, valid);
}

void drive_clusters(Vzvj_sort& dut, const Beat& beat, const ColInfo& info,
                    const std::vector<Event>& events, std::mt19937_64& rng) {
  const Event* event = beat.event >= 0 ? &events[beat.event] : nullptr;
  drive_cluster_lanes(dut.i_eg_valid, dut.i_eg, event ? &event->eg_column[beat.eta] : nullptr,
                      rng);
  drive_cluster_lanes(dut.i_tau_valid, dut.i_tau,
                      event ? &event->tau_column[beat.eta] : nullptr, rng);
  put_bits(dut.i_clu_info, 0, COL_INFO_W, pack_info(info));
}

// OUTPUT CHECK
std::string check_label(const char* list, const char* pattern, int offset, int entry) {
  return std::string("[") + pattern + "] " + list + " t_last+" + std::to_string(offset) +
         " entry " + std::to_string(entry);
}

void check_lists(Vzvj_sort& dut, const Event& event, int offset, Score& score) {
  for (int k = 0; k < N_JET; ++k) {
    const JetWord seen = unpack_jet(get_bits(dut.o_jet_list, k * JET_W, JET_W));
    const JetWord& want = event.expect[k];
    if (seen == want) continue;
    score.fail(event.number, check_label("jet", pattern_name(event.pattern), offset, k),
               "expected " + jet_text(want) + ", seen " + jet_text(seen));
    return;
  }

  for (int k = 0; k < N_EG; ++k) {
    const ClusterWord seen = unpack_cluster(get_bits(dut.o_eg_list, k * CLU_W, CLU_W));
    const ClusterWord& want = event.expect_eg[k];
    if (seen == want) continue;
    score.fail(event.number, check_label("eg", pattern_name(event.eg_pattern), offset, k),
               "expected " + cluster_text(want) + ", seen " + cluster_text(seen));
    return;
  }

  for (int k = 0; k < N_TAU; ++k) {
    const ClusterWord seen = unpack_cluster(get_bits(dut.o_tau_list, k * CLU_W, CLU_W));
    const ClusterWord& want = event.expect_tau[k];
    if (seen == want) continue;
    score.fail(event.number, check_label("tau", pattern_name(event.tau_pattern), offset, k),
               "expected " + cluster_text(want) + ", seen " + cluster_text(seen));
    return;
  }
}

// COVERAGE
struct ClusterCoverage {
  int overfull = 0;
  int tie_at_cut = 0;
  int crowded_column = 0;
  int empty = 0;
  int saturated = 0;

  void add(const ClusterColumns& columns, int size) {
    std::vector<ClusterWord> all = flatten(columns);
    empty += all.empty() ? 1 : 0;
    for (const auto& column : columns)
      if (static_cast<int>(column.size()) > size) {
        ++crowded_column;
        break;
      }
    std::sort(all.begin(), all.end(), cluster_ahead);
    for (int k = 0; k < size && k < static_cast<int>(all.size()); ++k)
      if (all[k].et == CLU_ET_MAX) {
        ++saturated;
        break;
      }
    if (static_cast<int>(all.size()) <= size) return;
    ++overfull;
    tie_at_cut += all[size - 1].et == all[size].et ? 1 : 0;
  }

  void print(const char* list, int size) const {
    std::printf(
        "sort_tb: %s %d events above %d candidates, %d with a tie at the cut, %d with a column "
        "above %d, %d with a saturated entry, %d empty\n",
        list, overfull, size, tie_at_cut, crowded_column, size, saturated, empty);
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const Options options = parse_options(*context);
  auto dut = std::make_unique<Vzvj_sort>(context.get(), "sort");
  Score score("sort_tb", options);
  std::mt19937_64 rng(options.seed);

  // EVENT LIST
  using C = ClusterPattern;
  struct Case {
    Pattern jet;
    ClusterPattern eg;
    ClusterPattern tau;
  };
  std::vector<Event> events;
  if (options.test == "directed") {
    static const Case cases[] = {
        {Pattern::kEmpty, C::kEmpty, C::kEmpty},
        {Pattern::kFull, C::kFull, C::kFull},
        {Pattern::kSparse, C::kSparse, C::kExactList},
        {Pattern::kEqual, C::kEqual, C::kTieAtCut},
        {Pattern::kRising, C::kRising, C::kFalling},
        {Pattern::kFalling, C::kFalling, C::kRising},
        {Pattern::kFirstColumn, C::kOneColumn, C::kSparse},
        {Pattern::kLastColumn, C::kTieAtCut, C::kOneColumn},
        {Pattern::kEmpty, C::kSaturated, C::kEmpty},
        {Pattern::kSaturated, C::kSaturated, C::kSaturated},
        {Pattern::kFewTiers, C::kTieAtCut, C::kTieAtCut},
        {Pattern::kLastColumn, C::kExactList, C::kOneColumn},
        {Pattern::kFirstColumn, C::kEmpty, C::kFull},
        {Pattern::kRandom, C::kOneColumn, C::kTieAtCut},
        {Pattern::kEmpty, C::kSparse, C::kSparse},
        {Pattern::kFull, C::kEqual, C::kEqual}};
    for (const Case& item : cases) events.push_back(make_event(rng, item.jet, item.eg, item.tau));
  } else if (options.test != "random") {
    std::printf("sort_tb: unknown test %s\n", options.test.c_str());
    return 2;
  }
  while (static_cast<int>(events.size()) < options.events) {
    const int pick = static_cast<int>(rng() % 16);
    const Pattern pattern = pick < 6 ? Pattern::kRandom : static_cast<Pattern>(pick - 5);
    const int eg_pick = static_cast<int>(rng() % 16);
    const int tau_pick = static_cast<int>(rng() % 16);
    const C eg = eg_pick < 6 ? C::kRandom : static_cast<C>(eg_pick - 5);
    const C tau = tau_pick < 6 ? C::kRandom : static_cast<C>(tau_pick - 5);
    events.push_back(make_event(rng, pattern, eg, tau));
  }

  std::vector<Beat> stream;
  for (size_t i = 0; i < events.size(); ++i) {
    Event& event = events[i];
    event.number = static_cast<int>(i);
    event.tag = static_cast<int>(i % EV_DEPTH);
    if (!model_agrees(event))
      score.fail(event.number, "reference", "zvj::top_k and std::sort disagree");
    event.gap = i == 0 ? 1 + static_cast<int>(rng() % 3)
                       : (rng() % 10 < 6 ? 2 : 3 + static_cast<int>(rng() % 40));
    stream.resize(stream.size() + event.gap);
    event.first_cycle = static_cast<int>(stream.size());
    for (int eta = 0; eta < N_ETA; ++eta) stream.push_back(Beat{static_cast<int>(i), eta});
  }
  const int end_cycle = static_cast<int>(stream.size()) + SORT_LAT + SORT_STABLE + 2;

  // Every list must be right SORT_LAT cycles after the last jet column and
  // hold for SORT_STABLE more cycles while frame_tx reads it.
  std::vector<std::vector<std::pair<int, int>>> checks(end_cycle + 1);
  for (const Event& event : events) {
    const int last = event.first_cycle + N_ETA - 1;
    for (int offset = SORT_LAT; offset <= SORT_LAT + SORT_STABLE; ++offset)
      checks[last + offset].push_back({event.number, offset});
  }

  // The cluster info is the jet info of CLU_DELAY cycles before, invalid
  // beats included, as the top level delays it.
  std::vector<ColInfo> info_delay;
  for (int i = 0; i < CLU_DELAY; ++i) info_delay.push_back(beat_info(Beat{}, events, rng));
  auto stream_at = [&](int cycle) {
    return cycle >= 0 && cycle < static_cast<int>(stream.size()) ? stream[cycle] : Beat{};
  };
  auto drive = [&](int cycle) {
    const Beat beat = stream_at(cycle);
    const ColInfo info = beat_info(beat, events, rng);
    info_delay.push_back(info);
    drive_jets(*dut, beat, info, events, rng);
    drive_clusters(*dut, stream_at(cycle - CLU_DELAY), info_delay.front(), events, rng);
    info_delay.erase(info_delay.begin());
  };

  // RESET
  dut->i_rst_n = 0;
  for (int i = 0; i < 5; ++i) {
    dut->i_clk = 0;
    drive(-1 - CLU_DELAY);
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  }
  dut->i_rst_n = 1;

  // MAIN LOOP
  int cycle = 0;
  for (; cycle < end_cycle && !context->gotFinish(); ++cycle) {
    dut->i_clk = 0;
    drive(cycle);
    dut->eval();

    for (const auto& check : checks[cycle])
      check_lists(*dut, events[check.first], check.second, score);

    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  }

  // COVERAGE SUMMARY
  int overfull = 0;
  int tie_at_cut = 0;
  ClusterCoverage eg_coverage;
  ClusterCoverage tau_coverage;
  for (const Event& event : events) {
    eg_coverage.add(event.eg_column, N_EG);
    tau_coverage.add(event.tau_column, N_TAU);
    std::vector<JetWord> all;
    for (const auto& column : event.column) all.insert(all.end(), column.begin(), column.end());
    if (all.size() <= static_cast<size_t>(N_JET)) continue;
    ++overfull;
    std::sort(all.begin(), all.end(), jet_ahead);
    tie_at_cut += all[N_JET - 1].et == all[N_JET].et ? 1 : 0;
  }
  std::printf("sort_tb: jet %d events above %d candidates, %d with a tie at the cut\n", overfull,
              N_JET, tie_at_cut);
  eg_coverage.print("eg", N_EG);
  tau_coverage.print("tau", N_TAU);

  // An assertion stops the run early. Only events whose outputs were all
  // seen are counted.
  int checked = 0;
  const int last_check = N_ETA - 1 + SORT_LAT + SORT_STABLE;
  for (const Event& event : events) checked += (event.first_cycle + last_check < cycle) ? 1 : 0;
  const bool stopped = context->gotError();
  dut->final();
  return score.finish(checked, stopped);
}
