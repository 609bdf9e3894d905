#include <algorithm>
#include <functional>
#include <iostream>
#include <map>

#include "topo_bench.h"

namespace topo_tb {

namespace {

constexpr uint32_t kOrbitBx = 3564;
constexpr int kLists[3] = {topo::kJet, topo::kEg, topo::kTau};

class Scenario {
 public:
  Scenario(Bench& bench, const Options& options)
      : bench_(bench),
        options_(options),
        params_(bench.params()),
        objects_(bench.params(), options.seed),
        rng_(options.seed * 0x9E3779B97F4A7C15ull + 17) {
    bx_ = uint32_t(rng_() % kOrbitBx);
    // Half of the seeds start close to the event number wrap
    evnum_ = (rng_() & 1) ? uint32_t(rng_() & 0xFFFFFF) : 0xFFFFFFu - uint32_t(options.events / 2);
    cursor_ = bench.cycle() + 4;
    apb_cursor_ = bench.cycle();
    if (options.source == "zvj") zvj_ = std::make_unique<ZvjSource>(params_, options.seed + 101, options.pileup);
  }

  // SCENARIOS
  void random_run();
  void full_rate();
  void zvj_run();
  void geometry(const std::string& kind);
  void windows();
  void legs();
  void frame_errors();
  void index_range();
  void refused();
  void commit_race();
  void counter_race();
  void reset_run();
  void registers();

  void close() { bench_.settle(); }

 private:
  // DRAWS
  uint32_t pick(uint32_t count) { return count > 1 ? uint32_t(rng_() % count) : 0; }
  uint32_t range(uint32_t low, uint32_t high) { return low + pick(high - low + 1); }
  bool chance(double probability) { return double(rng_() >> 11) * 0x1.0p-53 < probability; }
  int random_list() { return kLists[pick(3)]; }
  int read_rank(int list) { return int(pick(uint32_t(list_size(params_, list)))); }
  uint32_t et_top(int list) const { return list == topo::kJet ? kJetEtMax : kClusterEtMax; }

  // FRAMES
  void stamp(FrameContent& content) {
    content.bx = chance(0.1) ? uint32_t(rng_() & 0xFFF) : bx_;
    content.evnum = evnum_;
    bx_ = (bx_ + 1) % kOrbitBx;
    evnum_ = (evnum_ + 1) & 0xFFFFFF;
  }

  FrameContent source_frame() {
    if (!zvj_) return objects_.random_frame();
    FrameContent content = parse(zvj_->next(bx_, evnum_));
    note_zvj(content);
    return content;
  }

  void note_zvj(const FrameContent& content) {
    bench_.reach("zvj_frames");
    std::array<int, 3> counts{};
    for (const topo::Object& object : slots_of(params_, content)) {
      if (!object.present) continue;
      ++counts[size_t(object.list)];
      if (object.list != topo::kJet) (object.iso ? zvj_isolated_ : zvj_plain_) = true;
    }
    if (counts[0] && counts[1] && counts[2]) bench_.reach("zvj_all_lists");
    if (zvj_isolated_ && zvj_plain_ && !zvj_split_) {
      zvj_split_ = true;
      bench_.reach("zvj_iso_split");
    }
  }

  void place_at(uint64_t first, FrameContent content, const FrameFault& fault = {}) {
    stamp(content);
    bench_.frame(first, pack(content), fault);
  }

  // An opened frame at the cursor, which then moves on by the rate and the gaps
  uint64_t place(const FrameContent& content, const FrameFault& fault = {}) {
    const uint64_t first = cursor_;
    place_at(first, content, fault);
    opened_.push_back(first);
    ++frames_;
    cursor_ = first + uint64_t(std::max(1, options_.rate));
    if (options_.gaps > 0 && chance(options_.gaps)) cursor_ += range(1, 40);
    return first;
  }

  bool done() const { return frames_ >= options_.events; }

  // Frames from next_frame_ up to the given cycle
  void frames_until(uint64_t cycle) {
    while (!done() && cursor_ <= cycle) next_frame_();
  }

  // The first opened frame placed at or after a cycle
  std::optional<uint64_t> opened_from(uint64_t cycle) const {
    const auto found = std::lower_bound(opened_.begin(), opened_.end(), cycle);
    if (found == opened_.end()) return std::nullopt;
    return *found;
  }

  FrameFault random_fault() {
    FrameFault fault;
    switch (pick(4)) {
      case 0:
        fault.valid_low = 1u << range(1, 4);
        break;
      case 1:
        fault.last_early = 1u << range(0, 3);
        break;
      case 2:
        fault.last_missing = true;
        break;
      default:
        fault.valid_low = 1u << range(1, 4);
        fault.last_missing = chance(0.5);
        break;
    }
    return fault;
  }

  void put(FrameContent& content, int list, int rank, uint32_t et, int eta, int phi) {
    Entry& entry = content.entry(list, rank);
    entry.et = et;
    entry.eta = eta;
    entry.phi = phi;
    entry.sat = list == topo::kJet && et == kJetEtMax;
  }

  // Two different read slots, of the given lists
  std::pair<int, int> two_ranks(int list_a, int list_b) {
    const int rank_a = read_rank(list_a);
    int rank_b = read_rank(list_b);
    if (list_a == list_b && list_size(params_, list_a) > 1)
      while (rank_b == rank_a) rank_b = read_rank(list_b);
    return {rank_a, rank_b};
  }

  // APB, one transfer after the other from the APB cursor
  uint64_t apb_now() const { return std::max(apb_cursor_, bench_.cycle()); }

  void write(uint32_t address, uint32_t data, uint32_t strb = 0xF) {
    const uint64_t at = apb_now();
    bench_.write(at, address, data, strb);
    apb_cursor_ = at + 2;
  }

  void read(uint32_t address) {
    const uint64_t at = apb_now();
    bench_.read(at, address);
    apb_cursor_ = at + 4;
  }

  // Aimed transfers: a write completing in a cycle, a read sampled in one
  bool write_done_at(uint64_t done, uint32_t address, uint32_t data, uint32_t strb = 0xF) {
    if (done < apb_now() + 1) return false;
    bench_.write(done - 1, address, data, strb, true);
    apb_cursor_ = done + 1;
    return true;
  }

  bool read_sampled_at(uint64_t sample, uint32_t address) {
    if (sample < apb_now() + 1) return false;
    bench_.read(sample - 1, address, true);
    apb_cursor_ = sample + 3;
    return true;
  }

  uint32_t random_read_address() {
    const std::vector<uint32_t> mapped = mapped_registers(params_);
    if (chance(0.9)) return mapped[pick(uint32_t(mapped.size()))];
    return unmapped_address();
  }

  uint32_t unmapped_address() {
    while (true) {
      uint32_t address = uint32_t(rng_() & 0xFFC);
      // FIRED and algorithm words of the indices past N_ALGO
      if (chance(0.3))
        address = chance(0.5) ? topo::reg::kFired + 4u * range(uint32_t(params_.n_algo), 15)
                              : topo::reg::kAlgo + 0x20u * range(uint32_t(params_.n_algo), 8) + 4u * pick(8);
      if (register_name(params_, address).rfind("unmapped", 0) == 0) return address;
    }
  }

  void fill_reads(uint64_t until) {
    while (apb_now() + 4 <= until) read(random_read_address());
  }

  void program(const std::vector<topo::Algo>& set) {
    for (int index = 0; index < int(set.size()); ++index)
      for (const auto& word : encode_algo(index, set[size_t(index)])) write(word.first, word.second);
  }

  // A commit now, and staging writes held until the frame that takes it has
  // cleared PENDING. Frames must be placed past the commit.
  void commit_and_wait(uint64_t ahead = 200) {
    const uint64_t done = apb_now() + 1;
    write(topo::reg::kCommit, 1);
    frames_until(done + ahead);
    const auto taker = opened_from(done);
    if (taker) apb_cursor_ = std::max(apb_cursor_, *taker + 1);
    else
      locked_ = true;  // no frame is left to take it
  }

  void sync() { bench_.run_to(std::min(cursor_, apb_now())); }

  // ALGORITHM SETS
  topo::Algo open_algo(int list_a, int list_b) const {
    topo::Algo algo;
    algo.enable = true;
    for (topo::Leg* leg : {&algo.leg_a, &algo.leg_b}) {
      leg->rank = 15;
      leg->eta_min = 0;
      leg->eta_max = 63;
    }
    algo.leg_a.list = list_a;
    algo.leg_b.list = list_b;
    algo.deta_max = 63;
    algo.dphi_max = 63;
    algo.dr2_max = 0x1FFF;
    algo.mass_max = 0xFFFF;
    return algo;
  }

  topo::Leg random_leg() {
    topo::Leg leg;
    leg.list = chance(0.05) ? topo::kNone : random_list();
    const uint32_t size = uint32_t(list_size(params_, leg.list == topo::kNone ? topo::kJet : leg.list));
    leg.rank = chance(0.05) ? 0 : chance(0.3) ? 15 : int(range(1, size));
    leg.iso = chance(0.15);
    leg.eta_min = chance(0.6) ? 0 : int(pick(uint32_t(params_.n_eta / 2)));
    leg.eta_max = chance(0.6) ? 63 : int(range(uint32_t(leg.eta_min), uint32_t(params_.n_eta - 1)));
    leg.et_min = chance(0.4) ? 0 : range(1, chance(0.8) ? 60 : 400);
    return leg;
  }

  topo::Algo random_algo() {
    topo::Algo algo = open_algo(0, 0);
    algo.enable = chance(0.9);
    algo.leg_a = random_leg();
    algo.leg_b = chance(0.3) ? algo.leg_a : random_leg();
    if (chance(0.5)) {
      algo.deta_min = int(pick(8));
      algo.deta_max = int(range(uint32_t(algo.deta_min), 63));
    }
    if (chance(0.5)) {
      algo.dphi_min = int(pick(20));
      algo.dphi_max = int(range(uint32_t(algo.dphi_min), 40));
    }
    if (chance(0.4)) {
      algo.dr2_min = int(pick(100));
      algo.dr2_max = int(range(uint32_t(algo.dr2_min), 3000));
    }
    if (chance(0.5)) {
      algo.mass_min = mass_bound(double(pick(60)));
      algo.mass_max = chance(0.5) ? 0xFFFF : mass_bound(double(range(60, 3000)));
    }
    return algo;
  }

  std::vector<topo::Algo> random_set() {
    std::vector<topo::Algo> set;
    for (int index = 0; index < params_.n_algo; ++index) set.push_back(random_algo());
    return set;
  }

  // Random APB traffic between frames
  void random_apb(bool staging) {
    const uint32_t draw = pick(100);
    if (staging && !locked_ && draw < 2) {
      program(random_set());
      commit_and_wait();
    } else if (draw < 4) {
      write(topo::reg::kControl, 1);
    } else if (draw < 6) {
      write(topo::reg::kSticky, pick(16));
    } else {
      read(random_read_address());
    }
  }

  void stream_with_traffic(bool staging) {
    while (!done()) {
      frames_until(apb_now() + 200);
      sync();
      random_apb(staging);
    }
  }

  Bench& bench_;
  const Options& options_;
  topo::Params params_;
  ObjectSource objects_;
  std::unique_ptr<ZvjSource> zvj_;
  std::mt19937_64 rng_;
  uint32_t bx_ = 0, evnum_ = 0;
  uint64_t cursor_ = 0;      // first beat of the next frame
  uint64_t apb_cursor_ = 0;  // setup phase of the next transfer
  int frames_ = 0;
  bool locked_ = false;
  std::vector<uint64_t> opened_;
  std::function<void()> next_frame_;
  bool zvj_isolated_ = false, zvj_plain_ = false, zvj_split_ = false;
};

// RANDOM TRAFFIC

void Scenario::random_run() {
  bench_.aim("fires");
  next_frame_ = [&] { place(source_frame(), chance(0.05) ? random_fault() : FrameFault{}); };
  if (!bench_.settings_given) {
    program(random_set());
    commit_and_wait();
  }
  stream_with_traffic(!bench_.settings_given);
}

void Scenario::full_rate() {
  bench_.aim("all_slots");
  bench_.aim("fires");
  next_frame_ = [&] { place(objects_.full_frame()); };
  if (!bench_.settings_given) {
    program(random_set());
    commit_and_wait();
  }
  stream_with_traffic(!bench_.settings_given);
}

void Scenario::zvj_run() {
  bench_.aim("zvj");
  bench_.aim("fires");
  if (!zvj_) zvj_ = std::make_unique<ZvjSource>(params_, options_.seed + 101, options_.pileup);
  next_frame_ = [&] { place(source_frame()); };
  if (!bench_.settings_given) {
    // Pairs that zvj events make: two jets with a dijet mass, e/gamma
    // pairs near each other, back-to-back taus, a jet with an e/gamma
    std::vector<topo::Algo> set = random_set();
    set[0] = open_algo(topo::kJet, topo::kJet);
    set[0].leg_a.et_min = 60;
    set[0].leg_b.et_min = 40;
    set[0].mass_min = mass_bound(60.0);
    if (set.size() > 1) {
      set[1] = open_algo(topo::kEg, topo::kEg);
      set[1].dr2_max = 25;
    }
    if (set.size() > 2) {
      set[2] = open_algo(topo::kTau, topo::kTau);
      set[2].dphi_min = 24;
    }
    if (set.size() > 3) {
      set[3] = open_algo(topo::kJet, topo::kEg);
      set[3].dr2_min = 9;
      set[3].leg_a.et_min = 40;
    }
    program(set);
    commit_and_wait();
  }
  stream_with_traffic(!bench_.settings_given);
}

// PAIR GEOMETRY
// Each frame carries a special pair for the legs of one algorithm, whose
// windows put the special value at a bound, inside or just outside.

void Scenario::geometry(const std::string& kind) {
  bench_.aim(kind);
  bench_.aim("fires");
  static const std::pair<int, int> kPairs[8] = {
      {topo::kJet, topo::kJet}, {topo::kJet, topo::kEg}, {topo::kEg, topo::kTau}, {topo::kTau, topo::kTau},
      {topo::kEg, topo::kEg},   {topo::kJet, topo::kTau}, {topo::kTau, topo::kEg}, {topo::kEg, topo::kJet},
  };
  const int n_eta = params_.n_eta;
  int round = 0;

  const auto build_set = [&] {
    std::vector<topo::Algo> set;
    for (int index = 0; index < params_.n_algo; ++index) {
      const auto lists = kPairs[(index + round) % 8];
      topo::Algo algo = open_algo(lists.first, lists.second);
      const bool even = (index + round) % 2 == 0;
      if (kind == "phi_wrap") {
        algo.dphi_min = even ? 0 : 1;
        algo.dphi_max = even ? 1 : int(range(1, 2));
        if (chance(0.3)) algo.dphi_min = 2;
      } else if (kind == "dphi_36") {
        if (even)
          algo.dphi_min = int(range(35, 36));
        else
          algo.dphi_max = int(range(35, 36));
      } else if (kind == "deta_max") {
        if (even)
          algo.deta_min = n_eta - 1 - int(pick(2));
        else
          algo.deta_max = n_eta - 1 - int(pick(2));
        if (chance(0.3)) algo.mass_min = 0xF000 + pick(0x1000);
      } else if (kind == "saturated") {
        if (even) {
          algo.leg_a.et_min = et_top(lists.first) - pick(2);
          algo.leg_b.et_min = et_top(lists.second) - pick(2);
        } else {
          algo.mass_min = 0xC000 + pick(0x4000);
        }
      } else if (kind == "equal_positions") {
        if (even)
          algo.dr2_max = int(pick(2));
        else
          algo.mass_max = pick(2);
      } else if (kind == "sparse") {
        if (!even) algo = random_algo();
      }
      set.push_back(algo);
    }
    return set;
  };

  int variant = 0;
  next_frame_ = [&] {
    FrameContent content = objects_.random_frame();
    const auto lists = kPairs[(frames_ + round) % 8];
    const auto ranks = two_ranks(lists.first, lists.second);
    const auto special = [&](uint32_t et_a, uint32_t et_b, int eta_a, int eta_b, int phi_a, int phi_b) {
      put(content, lists.first, ranks.first, et_a, eta_a, phi_a);
      put(content, lists.second, ranks.second, et_b, eta_b, phi_b);
    };
    const uint32_t et_a = range(2, std::min<uint32_t>(600, et_top(lists.first)));
    const uint32_t et_b = range(2, std::min<uint32_t>(600, et_top(lists.second)));
    const int eta = int(pick(uint32_t(n_eta)));
    if (kind == "phi_wrap") {
      const bool swap = chance(0.5);
      special(et_a, et_b, eta, int(pick(uint32_t(n_eta))), swap ? 0 : 71, swap ? 71 : 0);
    } else if (kind == "dphi_36") {
      const int phi = int(pick(72));
      special(et_a, et_b, eta, int(pick(uint32_t(n_eta))), phi, (phi + 36 + (chance(0.2) ? 1 : 0)) % 72);
    } else if (kind == "deta_max") {
      const bool swap = chance(0.5);
      special(chance(0.3) ? et_top(lists.first) : et_a, chance(0.3) ? et_top(lists.second) : et_b,
              swap ? n_eta - 1 : 0, swap ? 0 : n_eta - 1, int(pick(72)), chance(0.3) ? int(pick(72)) : 36);
    } else if (kind == "saturated") {
      // Saturated entries across the lists, one special pair at the
      // largest DETA and DPHI in a third of the frames
      for (int list : kLists)
        for (int rank = 0; rank < FrameContent::entries(list); ++rank)
          if (chance(0.4)) put(content, list, rank, et_top(list), int(pick(uint32_t(n_eta))), int(pick(72)));
      const bool far = chance(0.33);
      const int phi = int(pick(72));
      special(et_top(lists.first), et_top(lists.second), far ? 0 : eta, far ? n_eta - 1 : int(pick(uint32_t(n_eta))),
              phi, far ? (phi + 36) % 72 : int(pick(72)));
      content.flags |= 2;
    } else if (kind == "equal_positions") {
      const int phi = int(pick(72));
      special(et_a, et_b, eta, eta, phi, phi);
      if (chance(0.3)) {
        const int other = chance(0.5) ? lists.first : random_list();
        const int rank = read_rank(other);
        if (!(other == lists.first && rank == ranks.first) && !(other == lists.second && rank == ranks.second))
          put(content, other, rank, range(1, 300), eta, phi);
      }
    } else if (kind == "sparse") {
      FrameContent sparse;
      switch (variant++ % 5) {
        case 0:
          break;
        case 1: {
          const int list = random_list();
          put(sparse, list, read_rank(list), range(1, 400), eta, int(pick(72)));
          break;
        }
        case 2:
          put(sparse, lists.first, 0, range(1, 400), eta, int(pick(72)));
          if (chance(0.5)) put(sparse, lists.first, 1 % FrameContent::entries(lists.first), range(1, 400), eta, 5);
          break;
        default: {
          const int empty = random_list();
          for (int list : kLists)
            if (list != empty) objects_.fill_list(sparse, list, int(range(1, uint32_t(FrameContent::entries(list)))));
          break;
        }
      }
      objects_.noise(sparse);
      content = sparse;
    }
    place(content);
  };

  while (!done()) {
    program(build_set());
    commit_and_wait(2 * topo::kSpacing);
    frames_until(apb_now() + 4 * topo::kSpacing);
    sync();
    round += 1;
  }
}

// WINDOW BOUNDS
// Frames with exactly one qualifying pair, and every algorithm with one
// bound at, one step inside or one step outside a quantity of that pair.

void Scenario::windows() {
  bench_.aim("windows");
  int combo = 0;
  while (!done()) {
    FrameContent content;
    const int list_a = random_list(), list_b = random_list();
    const auto ranks = two_ranks(list_a, list_b);
    if (list_a == list_b && ranks.first == ranks.second) continue;
    const uint32_t et_a = range(4, std::min<uint32_t>(800, et_top(list_a)));
    const uint32_t et_b = range(4, std::min<uint32_t>(800, et_top(list_b)));
    const int span = std::max(1, params_.n_eta - 2);
    const int deta = int(range(1, uint32_t(span)));
    const int eta_a = int(pick(uint32_t(params_.n_eta - deta)));
    const int phi_a = int(pick(72));
    const int dphi = int(range(1, 35));
    put(content, list_a, ranks.first, et_a, eta_a, phi_a);
    put(content, list_b, ranks.second, et_b, eta_a + deta, (phi_a + (chance(0.5) ? dphi : 72 - dphi)) % 72);

    // Objects below the legs' ET minimum
    const uint32_t et_min = std::min(et_a, et_b);
    for (int list : kLists)
      for (int rank = 0; rank < FrameContent::entries(list); ++rank)
        if (!content.entry(list, rank).present() && chance(0.4))
          put(content, list, rank, range(1, et_min - 1), int(pick(uint32_t(params_.n_eta))), int(pick(72)));
    objects_.noise(content);

    const std::vector<topo::Object> slots = slots_of(params_, content);
    const int slot_a = [&] {
      int slot = 0;
      for (int list : kLists) {
        if (list == list_a) return slot + ranks.first;
        slot += list_size(params_, list);
      }
      return slot;
    }();
    const int slot_b = [&] {
      int slot = 0;
      for (int list : kLists) {
        if (list == list_b) return slot + ranks.second;
        slot += list_size(params_, list);
      }
      return slot;
    }();
    const topo::PairQuantities q = topo::pair_quantities(slots[size_t(slot_a)], slots[size_t(slot_b)]);
    const std::array<int64_t, 4> values = {q.deta, q.dphi, q.dr2, int64_t(q.mass)};

    std::vector<topo::Algo> set;
    for (int index = 0; index < params_.n_algo; ++index, ++combo) {
      topo::Algo algo = open_algo(list_a, list_b);
      algo.leg_a.et_min = algo.leg_b.et_min = et_min;
      const int quantity = (combo / 6) % 4;
      const bool minimum = (combo / 3) % 2 == 0;
      const int place = combo % 3;  // inside, at, outside
      const int64_t step = minimum ? (place == 0 ? -1 : place == 1 ? 0 : 1) : (place == 0 ? 1 : place == 1 ? 0 : -1);
      const int64_t bound = values[size_t(quantity)] + step;
      int* bounds[3][2] = {{&algo.deta_min, &algo.deta_max}, {&algo.dphi_min, &algo.dphi_max},
                           {&algo.dr2_min, &algo.dr2_max}};
      if (quantity < 3)
        *bounds[quantity][minimum ? 0 : 1] = int(bound);
      else
        (minimum ? algo.mass_min : algo.mass_max) = uint32_t(bound);
      set.push_back(algo);
    }

    program(set);
    const uint64_t commit = apb_now() + 1;
    const uint64_t first = std::max(cursor_, commit + pick(4));
    write_done_at(commit, topo::reg::kCommit, 1);
    cursor_ = first;
    place(content);
    apb_cursor_ = std::max(apb_cursor_, first + 1);
    sync();
  }
}

// LEGS
// Rounds of one kind of leg condition: asymmetric ET minima, rank limits,
// eta windows, isolation and ET minima at the objects' ET.

void Scenario::legs() {
  bench_.aim("legs");
  int round = 0;
  while (!done()) {
    const int role = round % 5;
    std::vector<topo::Algo> set;
    for (int index = 0; index < params_.n_algo; ++index) {
      topo::Algo algo = open_algo(random_list(), random_list());
      switch (role) {
        case 0: {
          static const std::pair<uint32_t, uint32_t> kMinima[3] = {{60, 40}, {40, 60}, {40, 40}};
          algo.leg_a.list = algo.leg_b.list = topo::kJet;
          algo.leg_a.et_min = kMinima[(index + round) % 3].first;
          algo.leg_b.et_min = kMinima[(index + round) % 3].second;
          break;
        }
        case 1:
          for (topo::Leg* leg : {&algo.leg_a, &algo.leg_b})
            leg->rank = chance(0.15) ? 0 : int(range(1, uint32_t(list_size(params_, leg->list))));
          break;
        case 2:
          algo.leg_a.eta_min = int(range(1, uint32_t(std::max(1, params_.n_eta / 2))));
          algo.leg_a.eta_max = int(range(uint32_t(algo.leg_a.eta_min), uint32_t(std::max(algo.leg_a.eta_min, params_.n_eta - 2))));
          break;
        case 3:
          algo.leg_a.iso = true;
          algo.leg_a.list = kLists[(index + round) % 3];
          algo.leg_b.iso = chance(0.3);
          break;
        default:
          algo.leg_a.et_min = range(2, 300);
          algo.leg_b.et_min = chance(0.5) ? 0 : range(2, 300);
          if (index == 1) algo.leg_b.list = topo::kNone;
          break;
      }
      set.push_back(algo);
    }
    program(set);
    const uint64_t commit = apb_now() + 1;
    write_done_at(commit, topo::reg::kCommit, 1);
    cursor_ = std::max(cursor_, commit + pick(4));

    for (int frame = 0; frame < 3 && !done(); ++frame) {
      const topo::Algo& target = set[size_t(frame % params_.n_algo)];
      FrameContent content = objects_.random_frame();
      switch (role) {
        case 0: {
          static const uint32_t kEts[] = {39, 40, 41, 59, 60, 61};
          for (int rank = 0; rank < kFrameJets; ++rank)
            put(content, topo::kJet, rank, chance(0.6) ? kEts[pick(6)] : range(30, 70), int(pick(uint32_t(params_.n_eta))),
                int(pick(72)));
          if (chance(0.5))
            for (int rank = 2; rank < kFrameJets; ++rank) content.jets[size_t(rank)].et = range(1, 38);
          break;
        }
        case 1:
          for (int list : kLists) objects_.fill_list(content, list, FrameContent::entries(list));
          break;
        case 2: {
          const topo::Leg& leg = target.leg_a;
          const int edges[4] = {leg.eta_min - 1, leg.eta_min, leg.eta_max, leg.eta_max + 1};
          for (int rank = 0; rank < FrameContent::entries(leg.list); ++rank)
            put(content, leg.list, rank, range(1, 300), std::clamp(edges[pick(4)], 0, params_.n_eta - 1),
                int(pick(72)));
          break;
        }
        case 3:
          for (int list : {topo::kEg, topo::kTau}) objects_.fill_list(content, list, FrameContent::entries(list), false);
          break;
        default: {
          const topo::Leg& leg = target.leg_a;
          if (leg.list == topo::kNone) break;
          for (int rank = 0; rank < FrameContent::entries(leg.list); ++rank) {
            const uint32_t et = std::clamp<uint32_t>(leg.et_min + range(0, 2) - 1, 1, et_top(leg.list));
            put(content, leg.list, rank, et, int(pick(uint32_t(params_.n_eta))), int(pick(72)));
          }
          break;
        }
      }
      for (int list : kLists)
        for (int rank = 0; rank < FrameContent::entries(list); ++rank)
          if (list != topo::kJet && content.entry(list, rank).present()) content.entry(list, rank).iso = chance(0.5);
      objects_.noise(content);
      place(content);
    }
    apb_cursor_ = std::max(apb_cursor_, opened_.back() + 1);
    fill_reads(opened_.back() + 8);
    sync();
    ++round;
  }
}

// FRAME ERRORS

void Scenario::frame_errors() {
  bench_.aim("frame_errors");
  int kind = 0;
  next_frame_ = [&] {
    FrameFault fault;
    const int which = kind++ % 15;
    if (which < 4) {
      fault.valid_low = 1u << (which + 1);
    } else if (which < 8) {
      fault.first_inside = 1u << (which - 3);
    } else if (which < 12) {
      fault.last_early = 1u << (which - 8);
    } else if (which == 12) {
      fault.last_missing = true;
    } else if (which == 14) {
      fault = random_fault();
      fault.first_inside |= chance(0.3) ? 1u << range(1, 4) : 0;
    }
    const uint64_t first = place(objects_.random_frame(), fault);

    // A first beat inside makes a refused frame, which runs on past the
    // opened one in half of the cases
    for (int beat = 1; beat <= 4; ++beat) {
      if (!((fault.first_inside >> beat) & 1) || !chance(0.5)) continue;
      for (int extra = 5; extra <= beat + 4; ++extra) {
        Beat tail;
        tail.valid = true;
        tail.last = extra == beat + 4;
        for (uint64_t& word : tail.data) word = rng_();
        bench_.beat(first + uint64_t(extra), tail);
      }
      cursor_ = std::max(cursor_, first + uint64_t(beat) + 5);
    }
  };
  std::vector<topo::Algo> set = random_set();
  for (int index = 0; index < params_.n_algo; index += 2) set[size_t(index)] = open_algo(kLists[index % 3], topo::kJet);
  program(set);
  commit_and_wait();
  stream_with_traffic(false);
}

// INDEX RANGE

void Scenario::index_range() {
  bench_.aim("index_range");
  int kind = 0;
  next_frame_ = [&] {
    FrameContent content = objects_.random_frame();
    for (int list : kLists) objects_.fill_list(content, list, int(range(2, uint32_t(FrameContent::entries(list)))));
    objects_.noise(content);
    const int which = kind++ % 10;
    const int list = kLists[which % 3];
    const int rank = read_rank(list);
    Entry& entry = content.entry(list, rank);
    if (!entry.present()) entry.et = range(1, 100);
    if (which < 3) {
      if (params_.n_eta < 64) entry.eta = int(range(uint32_t(params_.n_eta), kEtaFieldMax));
      else
        entry.phi = int(range(72, kPhiFieldMax));
    } else if (which < 6) {
      entry.phi = int(range(72, kPhiFieldMax));
    } else if (which == 6) {
      entry = Entry{};
      entry.eta = kEtaFieldMax;
      entry.phi = int(range(72, kPhiFieldMax));
    } else if (which == 7) {
      // An entry that the build does not read
      const int unread = kLists[pick(3)];
      if (list_size(params_, unread) < FrameContent::entries(unread)) {
        Entry& far = content.entry(unread, int(range(uint32_t(list_size(params_, unread)),
                                                      uint32_t(FrameContent::entries(unread) - 1))));
        far.et = range(1, 100);
        far.phi = int(range(72, kPhiFieldMax));
        far.eta = kEtaFieldMax;
      }
    } else if (which == 8) {
      entry.eta = chance(0.5) ? params_.n_eta - 1 : 0;
      entry.phi = chance(0.5) ? 71 : 0;
    } else {
      entry.phi = int(range(72, kPhiFieldMax));
      if (params_.n_eta < 64) entry.eta = int(range(uint32_t(params_.n_eta), kEtaFieldMax));
    }
    place(content, chance(0.1) ? random_fault() : FrameFault{});
  };
  std::vector<topo::Algo> set;
  for (int index = 0; index < params_.n_algo; ++index)
    set.push_back(index % 2 ? random_algo() : open_algo(kLists[index % 3], kLists[(index + 1) % 3]));
  program(set);
  commit_and_wait();
  stream_with_traffic(false);
}

// REFUSED FRAMES AND STRAY BEATS

void Scenario::refused() {
  bench_.aim("refused");
  bench_.aim("stray");
  next_frame_ = [&] { place(objects_.random_frame()); };
  program(random_set());
  commit_and_wait(2 * topo::kSpacing);
  int round = 0;
  while (!done()) {
    const int spacing = 1 + round % 10;
    const bool complete = (round / 10) % 2 == 0;
    const uint64_t first = place(objects_.random_frame());
    const uint64_t refused_first = first + uint64_t(spacing);
    FrameFault fault;
    if (!complete) fault.beats = int(range(1, 4));
    place_at(refused_first, objects_.random_frame(), fault);
    uint64_t next = complete ? std::max(first + topo::kSpacing, refused_first + 5 + pick(3))
                             : first + topo::kSpacing + pick(3);

    // A refused first beat inside the refused frame
    if (round % 7 == 3 && refused_first + 3 < first + topo::kSpacing) {
      const uint64_t again = refused_first + range(1, 3);
      FrameFault short_fault;
      short_fault.beats = int(range(1, 5));
      place_at(again, objects_.random_frame(), short_fault);
      next = std::max(next, again + 5);
    }

    // Stray beats after the refused frame
    if (round % 3 == 1) {
      const uint64_t stray = std::max(next, refused_first + 5);
      for (uint64_t cycle = stray; cycle < stray + range(1, 3); ++cycle) {
        Beat beat;
        beat.valid = true;
        beat.last = chance(0.5);
        for (uint64_t& word : beat.data) word = rng_();
        bench_.beat(cycle, beat);
        next = std::max(next, cycle + 1 + pick(3));
      }
    }
    cursor_ = next;
    if (chance(0.3)) read(random_read_address());
    sync();
    ++round;
  }
}

// COMMITS AROUND A FIRST BEAT
// Frames run at the full rate. Each round stages a set whose enable bit is
// written right before the commit, aims the commit at F - 3 to F + 3 of a
// frame F, then probes with a staging write or a STATUS read aimed around
// the frame that takes the commit.

void Scenario::commit_race() {
  bench_.aim("commit_offsets");
  bench_.aim("commit_cases");
  bench_.aim("staging");
  next_frame_ = [&] { place(objects_.full_frame()); };
  int round = 0;
  while (!done()) {
    // Sets alternate between firing on most frames and on few
    std::vector<topo::Algo> set = random_set();
    if (round % 2 == 0)
      for (int index = 0; index < params_.n_algo; ++index) set[size_t(index)] = open_algo(kLists[index % 3], kLists[(index + round) % 3]);
    else
      for (topo::Algo& algo : set) algo.enable = algo.enable && chance(0.5);
    set[0].enable = round % 2 == 0;
    std::vector<std::pair<uint32_t, uint32_t>> words;
    for (int index = 0; index < params_.n_algo; ++index)
      for (const auto& word : encode_algo(index, set[size_t(index)])) words.push_back(word);
    const std::pair<uint32_t, uint32_t> enable = words.front();
    words.erase(words.begin());
    for (const auto& word : words) write(word.first, word.second);

    int offset = round % 7 - 3;
    frames_until(apb_now() + 60);
    auto frame = opened_from(apb_now() + 6);
    if (!frame) break;

    // Now and then the commit comes after the last frame placed, which a
    // pause in the frames follows, so PENDING waits
    if (round % 8 == 5 && opened_.back() >= apb_now() + 6) {
      frame = opened_.back();
      offset = 3;
      cursor_ += 4 * topo::kSpacing;
    }
    const uint64_t commit = uint64_t(int64_t(*frame) + offset);
    write_done_at(commit - 2, enable.first, enable.second);
    write_done_at(commit, topo::reg::kCommit, 1);
    frames_until(commit + 60);
    const auto found = opened_from(commit);
    if (!found) break;
    const uint64_t taker = *found;

    // A refused first beat while the commit waits, placed where it
    // disturbs no opened frame
    if (round % 5 == 2 && taker > commit + 1) {
      const uint64_t previous = *std::prev(std::lower_bound(opened_.begin(), opened_.end(), taker));
      const uint64_t refused = std::max(commit, previous + 5);
      if (refused < taker && refused < previous + topo::kSpacing) {
        FrameFault fault;
        fault.beats = 1;
        place_at(refused, objects_.random_frame(), fault);
      }
    }

    const int probe = round % 9;
    if (probe < 7) {
      const uint64_t at = uint64_t(int64_t(taker) + probe - 3);
      const uint32_t address = words[pick(uint32_t(words.size()))].first;
      if (!write_done_at(at, address, uint32_t(rng_())))
        write_done_at(taker + 2 + pick(2), address, uint32_t(rng_()));
    } else {
      read_sampled_at(taker + uint64_t(probe - 6), topo::reg::kStatus);
    }
    apb_cursor_ = std::max(apb_cursor_, taker + 1);
    if (chance(0.5)) read(topo::reg::kStatus);
    sync();
    ++round;
  }
}

// COUNTER AND STICKY RACES
// Every frame carries a refused first beat and a stray beat in its gap, so
// each counter has a cause in every round. Transfers are aimed at the cycle
// of an increment, the one before and the one after.

void Scenario::counter_race() {
  bench_.aim("clear_races");
  bench_.aim("sticky_races");
  bench_.aim("read_edges");
  const int kPeriod = 16;
  next_frame_ = [&] { place(objects_.full_frame()); };
  std::vector<topo::Algo> set;
  for (int index = 0; index < params_.n_algo; ++index) set.push_back(open_algo(topo::kJet, topo::kJet));
  program(set);
  commit_and_wait(2 * topo::kSpacing);

  struct Target {
    std::string family;
    int kind;  // 0 clear, 1 STICKY write, 2 read
    int step;  // -1, 0, 1 from the cycle of the update, reads 0 (unseen) or 1 (seen)
  };
  std::vector<Target> targets;
  for (const char* family : {"frames", "refused", "stray", "malformed", "fired"})
    for (int step : {-1, 0, 1}) targets.push_back({family, 0, step});
  for (const char* family : {"malformed", "refused", "stray", "index"})
    for (int step : {-1, 0, 1}) targets.push_back({family, 1, step});
  for (const char* family : {"frames", "refused", "stray", "malformed", "fired", "sticky_malformed",
                             "sticky_refused", "sticky_stray", "sticky_index"})
    for (int step : {0, 1}) targets.push_back({family, 2, step});

  size_t next_target = 0;
  int round = 0;
  cursor_ = std::max(cursor_, apb_now() + 8);
  while (!done()) {
    const Target& target = targets[next_target % targets.size()];
    const std::string family = target.family.rfind("sticky_", 0) == 0 ? target.family.substr(7) : target.family;

    FrameContent content = objects_.full_frame();
    FrameFault fault;
    if (family == "malformed") fault.valid_low = 1u << range(1, 4);
    if (family == "index") content.jets[0].phi = int(range(72, kPhiFieldMax));
    if ((family == "frames" || family == "refused" || family == "stray") && round % 4 == 3) fault = random_fault();
    const uint64_t first = place(content, fault);
    cursor_ = first + uint64_t(kPeriod);

    // Refused first beat in F + 6, stray beat in F + 12
    FrameFault one;
    one.beats = 1;
    place_at(first + 6, objects_.random_frame(), one);
    Beat stray;
    stray.valid = true;
    for (uint64_t& word : stray.data) word = rng_();
    bench_.beat(first + 12, stray);

    // Cycle whose end makes the increment
    uint64_t update = first + 1;
    if (family == "refused") update = first + 7;
    if (family == "stray") update = first + 13;
    if (family == "malformed" || family == "index") update = first + 5;
    if (family == "fired") update = first + uint64_t(topo::kDecisionLatency);

    bool aimed = false;
    if (target.kind == 0) {
      aimed = write_done_at(uint64_t(int64_t(update) + target.step), topo::reg::kControl, 1);
    } else if (target.kind == 1) {
      static const std::map<std::string, uint32_t> kBits = {{"malformed", 1}, {"refused", 2}, {"stray", 4}, {"index", 8}};
      aimed = write_done_at(uint64_t(int64_t(update) + target.step), topo::reg::kSticky,
                            kBits.at(family) | (chance(0.3) ? pick(16) : 0));
    } else {
      uint32_t address = topo::reg::kSticky;
      if (target.family == "frames") address = topo::reg::kFrames;
      if (target.family == "refused") address = topo::reg::kRefused;
      if (target.family == "stray") address = topo::reg::kStray;
      if (target.family == "malformed") address = topo::reg::kMalformed;
      if (target.family == "fired") address = topo::reg::kFired + 4u * pick(uint32_t(params_.n_algo));
      aimed = read_sampled_at(update + uint64_t(target.step), address);
    }
    if (aimed) ++next_target;

    // Reads of every counter now and then
    if (round % 5 == 0) {
      for (uint32_t address : {topo::reg::kFrames, topo::reg::kMalformed, topo::reg::kRefused, topo::reg::kStray,
                               topo::reg::kSticky})
        read(address);
      read(topo::reg::kFired + 4u * pick(uint32_t(params_.n_algo)));
    }
    sync();
    ++round;
  }
}

// RESETS
// A reset 0 to 40 cycles after the latest first beat, so it meets frames
// being received and decisions in the pipeline. In the first cycle after
// it a frame opens and an APB write completes, a read is sampled, or a read
// cut by the reset is sampled again.

void Scenario::reset_run() {
  bench_.aim("reset_offsets");
  bench_.aim("reset_access");
  int round = 0;
  while (!done()) {
    program(random_set());
    const uint64_t commit = apb_now() + 1;
    write(topo::reg::kCommit, 1);
    cursor_ = std::max(cursor_, commit);
    uint64_t latest = 0;
    for (int frame = 0; frame < 3; ++frame) latest = place(objects_.random_frame(), chance(0.1) ? random_fault() : FrameFault{});
    apb_cursor_ = std::max(apb_cursor_, latest - 2 * topo::kSpacing + 1);
    // Every offset with resets of 1, 2 and 3 cycles, then random ones
    const uint64_t offset = round < 123 ? uint64_t(round % 41) : pick(41);
    const uint64_t length = round < 123 ? uint64_t(1 + round / 41) : range(1, 3);
    const uint64_t start = latest + offset;
    const uint64_t end = start + length;
    bench_.reset_at(start, length);

    const int variant = round % 3;
    if (variant == 2) {
      fill_reads(start - 2);
      if (read_sampled_at(start - 1, random_read_address())) apb_cursor_ = end + 3;
    } else {
      fill_reads(start);
    }
    if (variant == 0) {
      const uint32_t draw = pick(4);
      uint32_t address = topo::reg::kAlgo + 4u * pick(8);
      if (draw == 1) address = topo::reg::kControl;
      if (draw == 2) address = topo::reg::kSticky;
      if (draw == 3) address = topo::reg::kCommit;
      write_done_at(end, address, uint32_t(rng_()));
    } else if (variant == 1) {
      read_sampled_at(end, random_read_address());
    }

    // A frame opening in the first cycle after the reset. In every fourth
    // round it opens two cycles later, so that the beats of a frame cut by
    // the reset in those cycles are stray.
    cursor_ = round % 4 == 3 ? end + 2 : end;
    place(objects_.random_frame());
    cursor_ = std::max(cursor_, end + topo::kSpacing);
    apb_cursor_ = std::max(apb_cursor_, end + 4);
    sync();
    ++round;
  }
}

// REGISTER TRAFFIC

void Scenario::registers() {
  bench_.aim("register_map");
  next_frame_ = [&] { place(objects_.random_frame(), chance(0.1) ? random_fault() : FrameFault{}); };
  std::vector<uint32_t> mapped = mapped_registers(params_);
  std::shuffle(mapped.begin(), mapped.end(), rng_);
  program(random_set());
  commit_and_wait();
  size_t next = 0;
  const std::vector<uint32_t> read_only = {topo::reg::kId,     topo::reg::kVersion,   topo::reg::kStatus,
                                           topo::reg::kFrames, topo::reg::kMalformed, topo::reg::kRefused,
                                           topo::reg::kStray,  topo::reg::kFired};
  while (!done()) {
    frames_until(apb_now() + 200);
    sync();
    if (next < mapped.size()) {
      read(mapped[next++]);
      continue;
    }
    const uint32_t draw = pick(100);
    if (draw < 45) {
      read(random_read_address());
    } else if (draw < 55) {
      read(unmapped_address());
    } else if (draw < 75) {
      const uint32_t address = topo::reg::kAlgo + 0x20u * pick(uint32_t(params_.n_algo)) + 4u * pick(8);
      write(address, uint32_t(rng_()), chance(0.5) ? 0xF : pick(16));
    } else if (draw < 80) {
      write(topo::reg::kCommit, chance(0.8) ? 1 : uint32_t(rng_()), chance(0.8) ? 0xF : pick(16));
    } else if (draw < 85) {
      write(topo::reg::kControl, chance(0.7) ? 1 : uint32_t(rng_()), chance(0.8) ? 0xF : pick(16));
    } else if (draw < 90) {
      write(topo::reg::kSticky, pick(16), chance(0.8) ? 0xF : pick(16));
    } else if (draw < 95) {
      write(read_only[pick(uint32_t(read_only.size()))], uint32_t(rng_()), pick(16));
    } else {
      write(unmapped_address(), uint32_t(rng_()), pick(16));
    }
  }
}

}  // namespace

bool run_scenario(Bench& bench, const Options& options) {
  Scenario scenario(bench, options);
  const std::map<std::string, std::function<void()>> kScenarios = {
      {"random", [&] { scenario.random_run(); }},
      {"full_rate", [&] { scenario.full_rate(); }},
      {"zvj", [&] { scenario.zvj_run(); }},
      {"phi_wrap", [&] { scenario.geometry("phi_wrap"); }},
      {"dphi_36", [&] { scenario.geometry("dphi_36"); }},
      {"deta_max", [&] { scenario.geometry("deta_max"); }},
      {"saturated", [&] { scenario.geometry("saturated"); }},
      {"equal_positions", [&] { scenario.geometry("equal_positions"); }},
      {"sparse", [&] { scenario.geometry("sparse"); }},
      {"windows", [&] { scenario.windows(); }},
      {"legs", [&] { scenario.legs(); }},
      {"frame_errors", [&] { scenario.frame_errors(); }},
      {"index_range", [&] { scenario.index_range(); }},
      {"refused", [&] { scenario.refused(); }},
      {"commit_race", [&] { scenario.commit_race(); }},
      {"counter_race", [&] { scenario.counter_race(); }},
      {"reset", [&] { scenario.reset_run(); }},
      {"registers", [&] { scenario.registers(); }},
  };
  const auto found = kScenarios.find(options.scenario);
  if (found == kScenarios.end()) {
    std::cerr << "zvj_topo_sim: unknown scenario '" << options.scenario << "', known:";
    for (const auto& entry : kScenarios) std::cerr << " " << entry.first;
    std::cerr << "\n";
    return false;
  }
  found->second();
  scenario.close();
  return true;
}

}  // namespace topo_tb
