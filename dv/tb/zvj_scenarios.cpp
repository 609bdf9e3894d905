#include <algorithm>
#include <deque>
#include <functional>
#include <iostream>
#include <iterator>
#include <numeric>

#include "zvj_bench.h"
#include "zvj_gen.h"

namespace zvj_tb {

namespace {

class Scenario {
 public:
  Scenario(Bench& bench, const Options& options)
      : bench_(bench),
        options_(options),
        rng_(options.seed * 0x9E3779B97F4A7C15ull + 1),
        read_rng_(options.seed + 41),
        generator_(options.seed, config(options.pileup, options.full_occupancy)),
        quiet_(options.seed + 7, config(options.pileup / 8, false)),
        full_(options.seed + 13, config(options.pileup, true)),
        cursor_(bench.cycle()) {}

  // EVENT CONTENT

  zvj::EventIn blank() {
    zvj::EventIn in;
    in.init(kNEta, kNPhi);
    return in;
  }

  zvj::EventIn random_event() {
    zvj::EventIn in = blank();
    generator_.fill(in);
    return in;
  }

  zvj::EventIn quiet_event() {
    zvj::EventIn in = blank();
    quiet_.fill(in);
    return in;
  }

  FramePlan plan(const zvj::EventIn& in) {
    FramePlan result;
    result.towers = in.word;
    result.random_reserved = true;
    return result;
  }

  // A frame takes the node's crossing whose window of kFrameCrossings holds
  // its slot 0, so idle cycles delay it inside the window until a whole
  // window has passed. Frames shorter than the window (16 x 24) can follow
  // each other faster than that, and then take the node's next crossing.
  void stamp(FramePlan& frame, uint64_t start) {
    const CrossingClock& clock = bench_.clock();
    frame.crossing = std::max(clock.own_before(clock.crossing(start)), next_crossing_);
    frame.bx = bx_id(frame.crossing);
    next_crossing_ = frame.crossing + kFrameCrossings;
    bx_ = frame.bx;
  }

  // Places a frame gap cycles after the previous one and returns its slot 0.
  uint64_t send(FramePlan frame, uint64_t gap = 0) {
    const uint64_t start = cursor_ + gap;
    stamp(frame, start);
    cursor_ = bench_.traffic().place(frame, start);
    return start;
  }

  uint64_t send_at(const FramePlan& frame, uint64_t start) {
    cursor_ = start;
    return send(frame);
  }

  void settle() {
    bench_.settle();
    cursor_ = std::max(cursor_, bench_.cycle());
  }

  int random_lane() { return static_cast<int>(uniform(rng_, kNPhi)); }
  int random_eta() { return static_cast<int>(uniform(rng_, kNEta)); }
  uint32_t random_gap() {
    const uint32_t kind = uniform(rng_, 10);
    if (kind < 6) return 0;
    if (kind < 9) return uniform(rng_, 1, 20);
    return 100;
  }

  void rectangle(zvj::EventIn& in, int eta, int phi, int eta_size, int phi_size, uint32_t em, uint32_t had) {
    for (int e = eta; e < eta + eta_size && e < kNEta; ++e)
      for (int p = phi; p < phi + phi_size; ++p) zvj::set_tower(in, e, (p + kNPhi) % kNPhi, em, had);
  }

  // SCENARIOS

  void random_run() {
    split_isolation();
    for (int event = 0; event < options_.events; ++event) send(plan(random_event()), random_gap());
  }

  // RANDOM ISOLATION TABLES

  bool table_given(const std::string& name) const {
    for (const auto& item : options_.regs)
      if (item.first.compare(0, name.size(), name) == 0) return true;
    return false;
  }

  // Each cell of a table gets the median isolation of the sent clusters that
  // fall in it, over sample events drawn from a generator of their own, so
  // the run sends the same events as with the reset tables. A cell with few
  // clusters takes the median of its kind. The limit stays below 0xFFFF,
  // which would isolate every cluster. A run of a few events at 16 x 24 can
  // miss one outcome by chance, so the split is checked from 20 events on.
  void split_isolation() {
    static constexpr int kSampleEvents = 32;
    static constexpr size_t kCellSamples = 5;
    static constexpr int kSplitEvents = 20;
    const uint32_t tables[2] = {reg::kEgIsoLut, reg::kTauIsoLut};
    const bool given[2] = {table_given("EG_ISO_LUT"), table_given("TAU_ISO_LUT")};
    if (given[0] && given[1]) return;

    zvj::Generator sample(options_.seed + 29, config(options_.pileup, options_.full_occupancy));
    std::array<std::array<std::vector<uint32_t>, 128>, 2> cells;
    std::array<std::vector<uint32_t>, 2> all;
    for (int event = 0; event < kSampleEvents; ++event) {
      zvj::EventIn in = blank();
      sample.fill(in);
      in.thr = bench_.registers().thresholds();
      in.tab = bench_.registers().tables();
      const zvj::EventOut out = zvj::run_event(in);
      for (int kind = 0; kind < 2; ++kind) {
        for (const zvj::Cluster& cluster : kind ? out.tau : out.eg) {
          const uint32_t eta_bin = static_cast<uint32_t>(cluster.eta * 8 / kNEta);
          const uint32_t cell = 16 * eta_bin + std::min<uint32_t>(cluster.et >> 4, 15);
          cells[kind][cell].push_back(cluster.isolation);
          all[kind].push_back(cluster.isolation);
        }
      }
    }

    const auto median = [](std::vector<uint32_t> values) {
      std::sort(values.begin(), values.end());
      return std::min<uint32_t>(values[values.size() / 2], zvj::kIsoMax - 1);
    };
    const bool enable = bench_.registers().enable();
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
    for (int kind = 0; kind < 2; ++kind) {
      if (given[kind] || all[kind].empty()) continue;
      bool isolated = false, not_isolated = false;
      for (uint32_t cell = 0; cell < 128; ++cell) {
        const std::vector<uint32_t>& values = cells[kind][cell].size() < kCellSamples ? all[kind] : cells[kind][cell];
        const uint32_t limit = median(values);
        bench_.apb_write(bench_.cycle(), tables[kind] + 4 * cell, limit);
        for (uint32_t isolation : cells[kind][cell]) (isolation <= limit ? isolated : not_isolated) = true;
      }

      // Samples whose isolation is saturated throughout (a gain that
      // saturates every tower) cannot split, so the split is only required
      // when the samples split under the written table.
      if (options_.events >= kSplitEvents && isolated && not_isolated)
        bench_.require_isolation_split(kind);
      else if (options_.events >= kSplitEvents)
        std::cout << "zvj_sim: " << (kind ? "tau" : "e/gamma")
                  << " sample clusters do not split under their table, split not required\n";
    }
    bench_.apb_write(bench_.cycle(), reg::kCtrl, enable ? 1 : 0);
    settle();
    std::cout << "zvj_sim: isolation tables from the medians of " << all[0].size() << " e/gamma and " << all[1].size()
              << " tau clusters in " << kSampleEvents << " sample events";
    if (given[0] || given[1]) std::cout << ", " << (given[0] ? "e/gamma" : "tau") << " table as given";
    std::cout << "\n";
  }

  void plateau() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = event % 2 ? quiet_event() : blank();
      const uint32_t em = uniform(rng_, 3, 60);
      const uint32_t had = uniform(rng_, 0, 40);
      const int eta = random_eta();
      const int phi = random_lane();
      switch (event % 6) {
        case 0:
          zvj::build_ring_plateau(in, eta, em, had);
          break;
        case 1:
          rectangle(in, eta, phi, uniform(rng_, 1, 3), uniform(rng_, 2, 5), em, had);
          break;
        case 2:
          for (int p = 0; p < kNPhi; ++p) zvj::build_saturated(in, eta, p, true, event % 4 == 2);
          break;
        case 3:
          rectangle(in, eta, kNPhi - 2, 2, 4, em, had);
          break;
        case 4:
          zvj::set_tower(in, eta, phi, em, had);
          zvj::set_tower(in, std::min(eta + 4, kNEta - 1), (phi + 4) % kNPhi, em, had);
          zvj::set_tower(in, eta, (phi + 5) % kNPhi, em, had);
          break;
        default:
          zvj::build_ring_plateau(in, eta, em, had);
          zvj::build_ring_plateau(in, std::min(eta + 1, kNEta - 1), em, had);
          break;
      }
      send(plan(in), random_gap());
    }
  }

  void seam() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = event % 3 ? quiet_event() : blank();
      const uint32_t em = uniform(rng_, 5, 80);
      const uint32_t had = uniform(rng_, 0, 60);
      const int eta = random_eta();
      switch (event % 5) {
        case 0:
          zvj::build_seam_pair(in, eta, em, had);
          break;
        case 1:
          zvj::build_seam_seeds(in, eta, em, had);
          break;
        case 2:
          zvj::build_seed_column(in, eta, em, had);
          break;
        case 3:
          rectangle(in, eta, kNPhi - 1, 1, 3, em / 2, had / 2);
          zvj::set_tower(in, eta, 0, em, had);
          rectangle(in, std::min(eta + 2, kNEta - 1), kNPhi - 2, 2, 2, em, had);
          break;
        default:
          zvj::set_tower(in, eta, 1, em, had);
          zvj::set_tower(in, eta, kNPhi - 1, em, had);
          zvj::set_tower(in, std::min(eta + 1, kNEta - 1), 0, em, had);
          break;
      }
      send(plan(in), random_gap());
    }
  }

  void eta_edge() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = event % 2 ? quiet_event() : blank();
      const uint32_t em = uniform(rng_, 5, 100);
      const uint32_t had = uniform(rng_, 0, 80);
      const int phi = random_lane();
      zvj::build_eta_edges(in, phi, em, had);
      const int inner = static_cast<int>(uniform(rng_, 1, 4));
      zvj::set_tower(in, inner, (phi + 9) % kNPhi, em + 1, had);
      zvj::set_tower(in, kNEta - 1 - inner, (phi + 18) % kNPhi, em + 1, had);
      if (event % 4 == 3) zvj::build_saturated(in, event % 8 == 3 ? 0 : kNEta - 1, random_lane(), true, false);
      send(plan(in), random_gap());
    }
  }

  void saturated() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = random_event();
      if (event % 8 == 7) {
        zvj::build_all_saturated(in);
      } else {
        const int count = static_cast<int>(uniform(rng_, 1, 6));
        for (int k = 0; k < count; ++k) {
          const uint32_t which = uniform(rng_, 3);
          zvj::build_saturated(in, random_eta(), random_lane(), which != 1, which != 0);
        }
      }
      send(plan(in), random_gap());
    }
  }

  void crc_error() {
    const int middle = options_.events / 2;
    const int lane = random_lane();
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      if (event == middle) frame.faults[lane].crc_flip = static_cast<uint16_t>(1u << uniform(rng_, 16));
      if (event == middle + 2) frame.faults[(lane + 1) % kNPhi].bad_trailer_marker = true;
      if (event == middle + 4) {
        frame.faults[(lane + 2) % kNPhi].drop_from = kTrailerSlot;
        frame.faults[(lane + 2) % kNPhi].drop_count = 1;
      }
      send(frame, random_gap());
    }
  }

  // LANE ERROR COUNTS PER EVENT

  // Header and trailer errors of a frame by the lane checks of the
  // interface specification, for the faults of dead_lane, slipped_lane and
  // lost_valid, from slot 0 at start
  void plan_lane_errors(const FramePlan& frame, uint64_t start) {
    const int header_delay = count_delay(CountFamily::kHeaderErrors);
    const int trailer_delay = count_delay(CountFamily::kTrailerErrors);
    for (const auto& item : frame.faults) {
      const uint32_t lane = static_cast<uint32_t>(item.first);
      const LaneFault& fault = item.second;
      if (fault.silent || fault.delay)
        bench_.plan_count(reg::kHdrErrCount + 4 * lane, start, header_delay);
      else if (fault.drop_from >= 1 && fault.drop_from <= kNEta)
        bench_.plan_count(reg::kHdrErrCount + 4 * lane, start + static_cast<uint64_t>(fault.drop_from), kLostValidDelay);
      else if (fault.drop_from == kTrailerSlot)
        bench_.plan_count(reg::kTrlErrCount + 4 * lane, start + kTrailerSlot, trailer_delay);
    }
  }

  // Both error counters of a faulty and a healthy lane, read from the cycle
  // that first sees the trailer error of the frame at start. Four reads fit
  // in the 18 cycles of a 16 x 24 frame, so the reads keep pace with
  // back-to-back frames.
  void read_lane_errors(uint64_t start, int faulty, int healthy) {
    const uint64_t first = start + kTrailerSlot + static_cast<uint64_t>(count_delay(CountFamily::kTrailerErrors)) - 1;
    for (int lane : {faulty, healthy}) {
      bench_.read_planned(first, reg::kTrlErrCount + 4 * static_cast<uint32_t>(lane));
      bench_.read_planned(first, reg::kHdrErrCount + 4 * static_cast<uint32_t>(lane));
    }
  }

  // Drawn apart from rng_, so the stimulus stays as it was without the reads
  int healthy_lane(const FramePlan& frame) {
    int lane = static_cast<int>(uniform(read_rng_, kNPhi));
    while (frame.faults.count(lane)) lane = (lane + 1) % kNPhi;
    return lane;
  }

  void dead_lane() {
    const int lane = random_lane();
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      frame.faults[lane].silent = true;
      const uint64_t start = send(frame, random_gap());
      plan_lane_errors(frame, start);
      read_lane_errors(start, lane, healthy_lane(frame));
    }
  }

  void slipped_lane() {
    const int lane = random_lane();
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      frame.faults[lane].delay = 1;
      const uint64_t start = send(frame, event % 4 == 3 ? random_gap() : 0);
      plan_lane_errors(frame, start);
      read_lane_errors(start, lane, healthy_lane(frame));
    }
  }

  // The faulty lane read takes the three faults in turn, and after a
  // fault-free event the lane read last, whose counts must hold.
  void lost_valid() {
    int faulty = static_cast<int>(uniform(read_rng_, kNPhi));
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      if (event % 2) {
        int lanes[3];
        lanes[0] = random_lane();
        LaneFault& rest = frame.faults[lanes[0]];
        rest.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
        lanes[1] = random_lane();
        LaneFault& glitch = frame.faults[lanes[1]];
        glitch.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
        glitch.drop_count = 1;
        lanes[2] = random_lane();
        frame.faults[lanes[2]].drop_from = event % 4 == 1 ? 1 : kNEta;
        faulty = lanes[event / 2 % 3];
      }
      const uint64_t start = send(frame, random_gap());
      plan_lane_errors(frame, start);
      read_lane_errors(start, faulty, healthy_lane(frame));
    }
  }

  void bx_mismatch() {
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      if (event % 2) {
        const int count = static_cast<int>(uniform(rng_, 1, 5));
        for (int k = 0; k < count; ++k) frame.faults[random_lane()].bx_flip = uniform(rng_, 1, 0xFFF);
        if (event % 6 == 5) frame.faults[random_lane()].bad_header_marker = true;
      }
      send(frame, random_gap());
    }
  }

  void bx_split() {
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      switch (event % 5) {
        case 1:
          for (int lane = 0; lane < kNPhi; ++lane) frame.faults[lane].bx = lane < kNPhi / 2 ? 6 : 12;
          break;
        case 2:
          for (int lane = 0; lane < kNPhi; ++lane) frame.faults[lane].bx = lane % 2 ? 12 : 6;
          break;
        case 3:
          for (int lane = 0; lane < kNPhi; ++lane) frame.faults[lane].bx = (lane % 3) * 0x111 + 5;
          break;
        case 4:
          // Exactly half the lanes carry a header and no frame may open.
          if (event % 10 == 4)
            for (int lane = 0; lane < kNPhi; lane += 2) frame.faults[lane].silent = true;
          break;
        default:
          break;
      }
      send(frame, random_gap());
    }
  }

  void random_fault(LaneFault& fault) {
    switch (uniform(rng_, 8)) {
      case 0:
        fault.silent = true;
        break;
      case 1:
        fault.delay = uniform(rng_, 2) ? 1 : -1;
        break;
      case 2:
        fault.drop_from = static_cast<int>(uniform(rng_, 0, kTrailerSlot));
        break;
      case 3:
        fault.drop_from = static_cast<int>(uniform(rng_, 0, kTrailerSlot));
        fault.drop_count = static_cast<int>(uniform(rng_, 1, 3));
        break;
      case 4:
        fault.bad_header_marker = true;
        break;
      case 5:
        fault.bad_trailer_marker = true;
        break;
      case 6:
        fault.crc_flip = static_cast<uint16_t>(uniform(rng_, 1, 0xFFFF));
        break;
      default:
        fault.bx_flip = static_cast<uint16_t>(1u << uniform(rng_, 12));
        break;
    }
  }

  void link_chaos() {
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      const uint32_t count = uniform(rng_, 2) ? uniform(rng_, 1, 4) : 0;
      for (uint32_t k = 0; k < count; ++k) random_fault(frame.faults[random_lane()]);
      send(frame, std::max<uint64_t>(random_gap(), 1));
    }
  }

  // LANE FAULT COMBINATIONS

  void header_fault(LaneFault& fault) {
    switch (uniform(rng_, 3)) {
      case 0:
        fault.header_marker_flip = static_cast<uint8_t>(1u << uniform(rng_, 8));
        break;
      case 1:
        fault.bx_flip = static_cast<uint16_t>(1u << uniform(rng_, 12));
        break;
      default:
        fault.silent = true;
        break;
    }
  }

  void lost_fault(LaneFault& fault) {
    fault.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
    fault.drop_count = uniform(rng_, 2) ? 0 : static_cast<int>(uniform(rng_, 1, 3));
  }

  void trailer_fault(LaneFault& fault) {
    switch (uniform(rng_, 3)) {
      case 0:
        fault.crc_flip = static_cast<uint16_t>(uniform(rng_, 1, 0xFFFF));
        break;
      case 1:
        fault.trailer_marker_flip = static_cast<uint8_t>(1u << uniform(rng_, 8));
        break;
      default:
        fault.drop_from = kTrailerSlot;
        fault.drop_count = 1;
        break;
    }
  }

  void fault_of_kind(int kind, LaneFault& fault) {
    if (kind == 0) header_fault(fault);
    else if (kind == 1) lost_fault(fault);
    else trailer_fault(fault);
  }

  // Distinct lanes, none of them in the list already
  std::vector<int> other_lanes(int count, std::vector<int> taken = {}) {
    std::vector<int> lanes;
    while (static_cast<int>(lanes.size()) < count) {
      const int lane = random_lane();
      if (std::find(taken.begin(), taken.end(), lane) != taken.end()) continue;
      taken.push_back(lane);
      lanes.push_back(lane);
    }
    return lanes;
  }

  // Events in turn with: frame words kept on the data where valid is low (in
  // the header, a tower or the trailer slot), two faults on one lane, three
  // neighbouring lanes failing in different ways, the first and last lane
  // failing, one lane failing in two events in a row, headers that need the
  // lanes with valid low or a wrong marker to open a frame or to move the
  // BX ID vote, and exactly half or one more than half of the lanes matching
  // the reference BX ID.
  void link_corners() {
    const int repeat_lane = random_lane();
    int repeat_kind = 0;
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      switch (event % 9) {
        case 0: {
          const std::vector<int> lanes = other_lanes(4);
          for (int k = 0; k < 2; ++k) {
            frame.faults[lanes[k]].silent = true;
            frame.faults[lanes[k]].keep_words = true;
          }
          LaneFault& tower = frame.faults[lanes[2]];
          tower.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
          tower.drop_count = static_cast<int>(uniform(rng_, 1, 3));
          tower.keep_words = true;
          LaneFault& trailer = frame.faults[lanes[3]];
          trailer.drop_from = kTrailerSlot;
          trailer.drop_count = 1;
          trailer.keep_words = true;
          break;
        }
        case 1: {
          const std::vector<int> lanes = other_lanes(4);
          LaneFault& header_lost = frame.faults[lanes[0]];
          if (uniform(rng_, 2))
            header_lost.header_marker_flip = static_cast<uint8_t>(1u << uniform(rng_, 8));
          else
            header_lost.bx_flip = static_cast<uint16_t>(1u << uniform(rng_, 12));
          header_lost.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
          header_lost.drop_count = 1;
          LaneFault& header_trailer = frame.faults[lanes[1]];
          header_trailer.bx_flip = static_cast<uint16_t>(uniform(rng_, 1, 0xFFF));
          trailer_fault(header_trailer);
          LaneFault& twice = frame.faults[lanes[2]];
          twice.drop_from = static_cast<int>(uniform(rng_, 1, kNEta - 2));
          twice.drop_count = 1;
          twice.drop_again = static_cast<int>(uniform(rng_, twice.drop_from + 2, kNEta));
          LaneFault& lost_trailer = frame.faults[lanes[3]];
          lost_trailer.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
          lost_trailer.drop_count = 1;
          trailer_fault(lost_trailer);
          break;
        }
        case 2: {
          const int first = uniform(rng_, 3) ? random_lane() : kNPhi - 1 - static_cast<int>(uniform(rng_, 2));
          std::array<int, 3> kinds = {0, 1, 2};
          std::shuffle(kinds.begin(), kinds.end(), rng_);
          for (int k = 0; k < 3; ++k) fault_of_kind(kinds[k], frame.faults[(first + k) % kNPhi]);
          break;
        }
        case 3: {
          const int kind = static_cast<int>(uniform(rng_, 3));
          fault_of_kind(kind, frame.faults[0]);
          fault_of_kind(uniform(rng_, 2) ? kind : (kind + 1) % 3, frame.faults[kNPhi - 1]);
          break;
        }
        case 4:
        case 5:
          fault_of_kind(repeat_kind, frame.faults[repeat_lane]);
          repeat_kind = (repeat_kind + 1 + static_cast<int>(uniform(rng_, 2))) % 3;
          break;
        case 6: {
          // Exactly half the lanes show a valid header, the rest carry it
          // with valid low or with a wrong marker, so no frame may open
          const bool marker = (event / 9) % 2;
          for (int lane = 0; lane < kNPhi; ++lane) {
            if ((lane + event) % 2) continue;
            if (marker) {
              frame.faults[lane].header_marker_flip = static_cast<uint8_t>(1u << uniform(rng_, 8));
            } else {
              frame.faults[lane].silent = true;
              frame.faults[lane].keep_words = true;
            }
          }
          break;
        }
        case 8: {
          // Half the lanes, or one lane less, with a BX ID bit flipped, so
          // exactly half or one more than half match the reference
          std::vector<int> lanes(kNPhi);
          std::iota(lanes.begin(), lanes.end(), 0);
          std::shuffle(lanes.begin(), lanes.end(), rng_);
          const uint16_t flip = static_cast<uint16_t>(1u << uniform(rng_, 12));
          const int flipped = kNPhi / 2 - (event / 9) % 2;
          for (int index = 0; index < flipped; ++index) frame.faults[lanes[index]].bx_flip = flip;
          break;
        }
        default: {
          // Seven valid lanes with the frame BX ID and six with one bit
          // flipped win the vote only if the eleven lanes with valid low or
          // a wrong marker and the flipped BX ID stay out of it
          const bool marker = (event / 9) % 2;
          const uint16_t flip = static_cast<uint16_t>(1u << uniform(rng_, 12));
          std::vector<int> lanes(kNPhi);
          std::iota(lanes.begin(), lanes.end(), 0);
          std::shuffle(lanes.begin(), lanes.end(), rng_);
          const int valid = kNPhi / 2 + 1;
          const int majority = valid / 2 + 1;
          for (int index = majority; index < kNPhi; ++index) {
            LaneFault& fault = frame.faults[lanes[index]];
            fault.bx_flip = flip;
            if (index < valid) continue;
            if (marker) {
              fault.header_marker_flip = static_cast<uint8_t>(1u << uniform(rng_, 8));
            } else {
              fault.silent = true;
              fault.keep_words = true;
            }
          }
          break;
        }
      }
      send(frame, event % 9 == 4 ? 0 : random_gap());
    }
  }

  // CALIBRATION AND PILE-UP CORNERS

  // Raw values that meet the rounding and clamp rules of one gain: the
  // first rounding tie (r * g ending in exactly half an LSB), the first raw
  // value reaching 511, the one below it, and the ends of the range
  static std::vector<uint32_t> gain_raw_values(uint32_t gain) {
    std::vector<uint32_t> values = {0, 1, 2, 127, 128, 255, 509, 510, 511};
    for (uint32_t raw = 1; raw < zvj::kRawMax; ++raw) {
      if ((raw * gain) % 1024 == 512) {
        values.push_back(raw);
        break;
      }
    }
    for (uint32_t raw = 1; raw < zvj::kRawMax; ++raw) {
      if ((raw * gain + 512) >> 10 >= zvj::kRawMax) {
        values.push_back(raw);
        values.push_back(raw - 1);
        break;
      }
    }
    return values;
  }

  // Gains at the ends of the field, around 1.0 and at the steps where the
  // rounding tie moves, one per ring in a shuffled order
  void load_corner_gains() {
    std::vector<uint32_t> gains = {0x000, 0x001, 0x200, 0x3FF, 0x400, 0x401, 0x555, 0x600,
                                   0x7FF, 0x800, 0x801, 0xAAA, 0xC00, 0xFFE, 0xFFF};
    while (static_cast<int>(gains.size()) < kNEta) gains.push_back(uniform(rng_, 0, 0xFFF));
    std::vector<uint32_t> em = gains, had = gains;
    std::shuffle(em.begin(), em.end(), rng_);
    std::shuffle(had.begin(), had.end(), rng_);

    settle();
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
    for (int eta = 0; eta < kNEta; ++eta) {
      const uint32_t unused = static_cast<uint32_t>(rng_()) & 0xF000F000;
      bench_.apb_write(bench_.cycle(), reg::kGain + 4 * eta, em[eta] | (had[eta] << 16) | unused);
    }
    // One ring keeps every tower, so that a whole ring can fall below
    // PU_THRESHOLD at 72 phi as well
    const int open_ring = random_eta();
    for (int word = 0; word < 2 * kNPhi; ++word) {
      uint32_t mask = 0;
      for (int bit = 0; bit < 32; ++bit)
        if (uniform(rng_, 6) == 0 && 32 * (word % 2) + bit != open_ring) mask |= 1u << bit;
      if (32 * (word % 2) < kNEta) bench_.apb_write(bench_.cycle(), reg::kTowerMask + 4 * word, mask);
    }
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 1);
    settle();
  }

  // Every tower of every ring takes one of the raw values of its ring's gain
  zvj::EventIn gain_event(const zvj::Tables& tables) {
    zvj::EventIn in = blank();
    for (int eta = 0; eta < kNEta; ++eta) {
      const std::vector<uint32_t> em = gain_raw_values(tables.gain_em[eta]);
      const std::vector<uint32_t> had = gain_raw_values(tables.gain_had[eta]);
      for (int phi = 0; phi < kNPhi; ++phi) {
        const uint32_t em_raw = uniform(rng_, 3) ? em[uniform(rng_, static_cast<uint32_t>(em.size()))] : 0;
        const uint32_t had_raw = uniform(rng_, 3) ? had[uniform(rng_, static_cast<uint32_t>(had.size()))] : 0;
        zvj::set_tower(in, eta, phi, em_raw, had_raw, uniform(rng_, 8) == 0, uniform(rng_, 8) == 0);
      }
    }
    return in;
  }

  // Rings of low towers under jets, each ring with every tower below the
  // pile-up threshold, none below it, one below it or towers at it, as far
  // as the threshold lies within the ring levels (at most 40). Raw 511 goes
  // on masked towers only, so the event must not be saturated unless a gain
  // saturates a live tower.
  zvj::EventIn pileup_event(const zvj::Tables& tables, uint32_t threshold) {
    static constexpr uint32_t kRingLevel = 40;
    zvj::EventIn in = blank();
    const auto raw_for = [](uint32_t target, uint32_t gain) -> uint32_t {
      return gain ? std::min<uint32_t>(zvj::kRawMax - 1, (target * 1024 + gain / 2) / gain) : 0;
    };
    const bool low = threshold <= kRingLevel;
    for (int eta = 0; eta < kNEta; ++eta) {
      const uint32_t kind = low ? uniform(rng_, 4) : 0;
      const int single = random_lane();
      for (int phi = 0; phi < kNPhi; ++phi) {
        uint32_t target = 0;
        switch (kind) {
          case 0:  // every tower below
            target = uniform(rng_, 0, std::max<uint32_t>(std::min(threshold, kRingLevel), 1) - 1);
            break;
          case 1:  // none below
            target = uniform(rng_, threshold, threshold + 10);
            break;
          case 2:  // one below
            target = phi == single ? uniform(rng_, 0, threshold ? threshold - 1 : 0) : threshold + uniform(rng_, 0, 10);
            break;
          default:  // at the threshold or next to it
            target = threshold + uniform(rng_, 0, 2) - std::min<uint32_t>(threshold, 1);
            break;
        }
        zvj::set_tower(in, eta, phi, std::min<uint32_t>(raw_for(target, tables.gain_em[eta]), 120), 0);
      }
    }

    // Jet seeds five apart in eta and six in phi, well above the rings
    const int phi_start = random_lane();
    for (int eta = 1; eta < kNEta; eta += 5)
      for (int phi = 0; phi < kNPhi; phi += 6)
        if (uniform(rng_, 3))
          zvj::set_tower(in, eta, (phi_start + phi + eta) % kNPhi, 120, 120 - uniform(rng_, 0, 20));

    // One ring in two events is filled with towers of 900 to 1010, for a
    // rho near its largest value when the whole ring lies below the
    // threshold. Nine towers in phi stand out, so the largest is the seed of
    // a jet whose ET exceeds the subtraction.
    if (uniform(rng_, 2)) {
      const int eta = random_eta();
      const int peak = random_lane();
      for (int phi = 0; phi < kNPhi; ++phi) {
        const int distance = std::min((phi - peak + kNPhi) % kNPhi, (peak - phi + kNPhi) % kNPhi);
        const uint32_t level = distance == 0 ? 505 : distance <= 4 ? uniform(rng_, 490, 500) : uniform(rng_, 450, 480);
        zvj::set_tower(in, eta, phi, raw_for(level, tables.gain_em[eta]), raw_for(level, tables.gain_had[eta]));
      }
    }

    // Raw 511 on masked towers
    for (int phi = 0; phi < kNPhi; ++phi)
      for (int eta = 0; eta < kNEta; ++eta)
        if (((tables.tower_mask[phi] >> eta) & 1) && uniform(rng_, 3) == 0)
          zvj::set_tower(in, eta, phi, uniform(rng_, 2) ? zvj::kRawMax : 100, uniform(rng_, 2) ? zvj::kRawMax : 0);
    return in;
  }

  // Gains and masks reloaded every eight events. Even events hold the raw
  // values of each ring's gain, odd events test the pile-up estimate with a
  // new PU_THRESHOLD (0, 1, the largest value or random), written inside the
  // frame before them so that it applies from their header on.
  void calib_corners() {
    const uint32_t picks[] = {0, 1, 0x3FF, 0, 0x3FF};
    uint32_t threshold = bench_.registers().thresholds().pu_threshold;
    for (int event = 0; event < options_.events; ++event) {
      if (event % 8 == 0) load_corner_gains();
      const zvj::Tables tables = bench_.registers().tables();
      const zvj::EventIn in = event % 2 ? pileup_event(tables, threshold) : gain_event(tables);
      const uint64_t start = send(plan(in), random_gap());

      uint32_t next = 8;
      if (event % 2 == 0) {
        const uint32_t pick = uniform(rng_, 8);
        next = pick < 5 ? picks[pick] : uniform(rng_, 2, pick == 5 ? 20 : 400);
      }
      bench_.apb_write(start + 2, reg::kPuThreshold, next);
      threshold = next;
    }
  }

  // FRAME FIELDS AT THEIR LARGEST VALUES

  // A 9 x 9 block of large unsaturated towers, so the jet sum, both cluster
  // ET and the tau isolation pass their field limits without saturation. A
  // saturated ring tower in some blocks takes the saturation paths instead.
  void place_block(zvj::EventIn& in, int eta, int phi, bool saturated_ring) {
    for (int d_eta = -4; d_eta <= 4; ++d_eta)
      for (int d_phi = -4; d_phi <= 4; ++d_phi)
        put_tower(in, eta + d_eta, phi + d_phi, uniform(rng_, 490, 505), uniform(rng_, 490, 505));
    zvj::set_tower(in, eta, (phi + kNPhi) % kNPhi, 510, 510, true, true);
    if (saturated_ring) {
      const int d_eta = uniform(rng_, 2) ? 4 : -4;
      build_saturated(in, eta + d_eta, phi + static_cast<int>(uniform(rng_, 0, 8)) - 4, uniform(rng_, 2));
    }
  }

  void build_saturated(zvj::EventIn& in, int eta, int phi, bool em) {
    if (inside(eta)) zvj::build_saturated(in, eta, (phi % kNPhi + kNPhi) % kNPhi, em, !em);
  }

  // Seeds on a grid five apart in eta and six in phi, more than every list
  // holds, most with fine-grain bits set. Saturated seeds fill the jet list
  // with saturated jets, ordered by position alone.
  void place_seed_grid(zvj::EventIn& in, bool saturated) {
    const int phi_start = random_lane();
    for (int eta = 0; eta < kNEta; eta += 5) {
      for (int phi = 0; phi + 6 <= kNPhi; phi += 6) {
        const int at = (phi_start + phi) % kNPhi;
        const bool fg_em = uniform(rng_, 4) != 0;
        const bool fg_had = uniform(rng_, 4) != 0;
        if (saturated)
          zvj::set_tower(in, eta, at, zvj::kRawMax, uniform(rng_, 0, 100), fg_em, fg_had);
        else
          zvj::set_tower(in, eta, at, uniform(rng_, 40, 300), uniform(rng_, 40, 200), fg_em, fg_had);
      }
    }
  }

  // Events in turn with: a block of large towers, objects of every kind at
  // the last eta and phi index, full lists of unsaturated and of saturated
  // objects, every header flag at once, every lane in the header mask or
  // in the trailer mask, and the reference BX ID 0xFFF. The isolation
  // limits sit one below the clamped isolation, so an isolation that wraps
  // instead of clamping changes the isolated bit.
  void frame_extremes() {
    settle();
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
    for (int index = 0; index < 128; ++index) {
      bench_.apb_write(bench_.cycle(), reg::kEgIsoLut + 4 * index, zvj::kIsoMax - 1);
      bench_.apb_write(bench_.cycle(), reg::kTauIsoLut + 4 * index, zvj::kIsoMax - 1);
    }
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 1);
    settle();

    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = event % 3 ? blank() : quiet_event();
      FramePlan frame;
      switch (event % 9) {
        case 0:
        case 1:
          place_block(in, static_cast<int>(uniform(rng_, 4, kNEta - 5)), random_lane(), event % 9 == 1);
          frame = plan(in);
          break;
        case 2:
          zvj::set_tower(in, kNEta - 1, kNPhi - 1, uniform(rng_, 200, 400), uniform(rng_, 50, 100), true, true);
          zvj::set_tower(in, kNEta - 2, kNPhi - 2, uniform(rng_, 1, 3), uniform(rng_, 1, 3));
          frame = plan(in);
          break;
        case 3:
        case 4:
          place_seed_grid(in, event % 9 == 4);
          frame = plan(in);
          break;
        case 5: {
          // Half the lanes match the reference BX ID, which the tie in the
          // flipped bit leaves at the frame BX ID, and of those some lose
          // valid and some fail their trailer
          zvj::build_saturated(in, random_eta(), random_lane(), true, true);
          frame = plan(in);
          std::vector<int> lanes(kNPhi);
          std::iota(lanes.begin(), lanes.end(), 0);
          std::shuffle(lanes.begin(), lanes.end(), rng_);
          const uint32_t bx = uniform(rng_, 0, 0x7FF);
          for (int index = 0; index < kNPhi; ++index) frame.faults[lanes[index]].bx = index < kNPhi / 2 ? bx | 0x800 : bx;
          for (int index = kNPhi / 2; index < kNPhi / 2 + 3; ++index) lost_fault(frame.faults[lanes[index]]);
          for (int index = kNPhi / 2 + 3; index < kNPhi / 2 + 6; ++index) trailer_fault(frame.faults[lanes[index]]);
          break;
        }
        case 6:
          frame = plan(in);
          for (int lane = 0; lane < kNPhi; ++lane) {
            frame.faults[lane].drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
            frame.faults[lane].drop_count = static_cast<int>(uniform(rng_, 0, 2));
          }
          break;
        case 7:
          frame = plan(in);
          for (int lane = 0; lane < kNPhi; ++lane) trailer_fault(frame.faults[lane]);
          break;
        default:
          place_block(in, static_cast<int>(uniform(rng_, 4, kNEta - 5)), random_lane(), false);
          frame = plan(in);
          for (int lane = 0; lane < kNPhi; ++lane) frame.faults[lane].bx = 0xFFF;
          break;
      }
      send(frame, random_gap());
    }
  }

  // SEED TIES AT THE EDGES

  // A pair of seed towers, tied in EM, in ET or in both, across the phi seam
  // (straight or diagonal) or side by side in eta, mostly on the first or
  // last two eta columns, with ring towers below both seeds inside the 9 x 9
  // window
  void place_tie(zvj::EventIn& in, int eta, int phi) {
    const uint32_t em = uniform(rng_, 20, 200);
    const uint32_t had = uniform(rng_, 10, 150);
    const uint32_t step = uniform(rng_, 1, 5);
    uint32_t em_other = em, had_other = had;
    switch (uniform(rng_, 3)) {
      case 0:  // EM tied, ET not
        had_other = uniform(rng_, 2) ? had + step : had - step;
        break;
      case 1:  // ET tied, EM not
        em_other = em + step;
        had_other = had - step;
        break;
      default:
        break;
    }
    int eta_other = eta;
    int phi_other = phi + 1;
    switch (uniform(rng_, 3)) {
      case 0:
        break;
      case 1:
        eta_other = eta + (inside(eta + 1) ? 1 : -1);
        break;
      default:
        eta_other = eta + (inside(eta + 1) ? 1 : -1);
        phi_other = phi;
        break;
    }
    for (int ring = 0; ring < 12; ++ring) {
      const int d_eta = static_cast<int>(uniform(rng_, 0, 8)) - 4;
      const int d_phi = static_cast<int>(uniform(rng_, 0, 8)) - 4;
      put_tower(in, eta + d_eta, phi + d_phi, uniform(rng_, 0, 3), uniform(rng_, 0, 4));
    }
    put_tower(in, eta, phi, em, had);
    put_tower(in, eta_other, phi_other, em_other, had_other);
  }

  // Two ties per event, one near each eta edge (or anywhere in one event
  // in four), the first across the phi seam
  void seed_ties() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = event % 3 ? blank() : quiet_event();
      const int half = kNPhi / 2;
      for (int tie = 0; tie < 2; ++tie) {
        int eta = static_cast<int>(uniform(rng_, 0, 1));
        if (tie) eta = kNEta - 1 - eta;
        if (event % 4 == 3) eta = random_eta();
        const int phi = tie ? static_cast<int>(uniform(rng_, 2, half - 3)) + half / 2 : kNPhi - 1;
        place_tie(in, eta, phi);
      }
      send(plan(in), random_gap());
    }
  }

  // One LANE_ENABLE word per event, written with ENABLE set. Two writes in
  // three complete from two cycles before to two cycles after the header
  // slot, the rest at a random slot. The lanes turned off are mostly faulty
  // ones, and one value in eight is random, which can leave too few lanes
  // for a frame to open.
  void lane_enable_live() {
    const uint32_t words = (kNPhi + 31) / 32;
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      std::vector<int> faulty;
      const uint32_t count = uniform(rng_, 0, 4);
      for (uint32_t k = 0; k < count; ++k) {
        faulty.push_back(random_lane());
        random_fault(frame.faults[faulty.back()]);
      }
      const uint64_t start = send(frame, random_gap());

      const uint32_t word = uniform(rng_, words);
      uint32_t value = 0xFFFFFFFF;
      for (int lane : faulty)
        if (lane / 32 == static_cast<int>(word) && uniform(rng_, 3)) value &= ~(1u << (lane % 32));
      if (uniform(rng_, 4) == 0) value &= ~(1u << uniform(rng_, 32));
      if (uniform(rng_, 8) == 0) value = static_cast<uint32_t>(rng_());
      const uint64_t complete = uniform(rng_, 3) ? start + uniform(rng_, 0, 4) - 2 : start + uniform(rng_, 1, kSlots);
      bench_.apb_write(complete - 1, reg::kLaneEnable + 4 * word, value);
    }
  }

  // Empty events with one dead lane and one lane failing its CRC, played in
  // chunks so the traffic store stays small. 65,540 events take the per-lane
  // counters past saturation.
  void counter_saturation() {
    const int dead = random_lane();
    const int broken = (dead + 1) % kNPhi;
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(blank());
      frame.faults[dead].silent = true;
      frame.faults[broken].crc_flip = 0x0100;
      send(frame, event % 64 == 63 ? random_gap() : 0);
      if (event % 1024 == 1023) bench_.run_to(cursor_);
    }
  }

  // The counters of counter_saturation taken past saturation, then a
  // CNT_CLEAR completing in the cycle that makes the increments of one more
  // faulty frame, which it must drop, and a few faulty frames counted again
  // from zero.
  void counter_clear() {
    const int dead = random_lane();
    const int broken = (dead + 1) % kNPhi;
    const auto faulty = [&] {
      FramePlan frame = plan(blank());
      frame.faults[dead].silent = true;
      frame.faults[broken].crc_flip = 0x0100;
      return frame;
    };
    for (int event = 0; event < options_.events; ++event) {
      send(faulty(), event % 64 == 63 ? random_gap() : 0);
      if (event % 1024 == 1023) bench_.run_to(cursor_);
    }
    settle();
    bench_.audit();
    cursor_ = std::max(cursor_, bench_.cycle());

    // The trailer error increment is made at the end of the clear cycle
    const uint64_t start = send(faulty(), 8);
    const uint64_t update = start + kTrailerSlot + static_cast<uint64_t>(count_delay(CountFamily::kTrailerErrors)) - 1;
    bench_.apb_write(update - 1, reg::kCtrl, 3);
    bench_.apb_read(update + 1, reg::kHdrErrCount + 4 * static_cast<uint32_t>(dead));
    bench_.apb_read(update + 1, reg::kTrlErrCount + 4 * static_cast<uint32_t>(broken));
    settle();
    bench_.audit();
    cursor_ = std::max(cursor_, bench_.cycle());

    for (int event = 0; event < 3; ++event) send(faulty(), random_gap());
    settle();
    bench_.audit();
    cursor_ = std::max(cursor_, bench_.cycle());
  }

  // L1As well after their frames left, on events past the first eight and
  // less than 100 frames old, at least 40 cycles apart. Some repeat a BX ID
  // and some ask for one that was never sent (BX IDs stop at 3563).
  void l1a_readout() {
    std::vector<std::pair<uint64_t, uint32_t>> sent;  // trailer cycle, BX ID
    for (int event = 0; event < options_.events; ++event) {
      const uint64_t start = send(plan(random_event()), random_gap());
      sent.push_back({start + kTrailerSlot, bx_});
    }
    bench_.daq_ready_percent(75);
    uint64_t next = 0;
    std::vector<uint32_t> asked;
    for (size_t event = 8; event < sent.size(); ++event) {
      if (uniform(rng_, 3) == 0) continue;
      uint64_t cycle = std::max(next, sent[event].first + kFrameBeats + 42 + uniform(rng_, 100, 400));
      uint32_t bx = sent[event].second;
      const uint32_t kind = uniform(rng_, 10);
      if (kind == 0 && !asked.empty()) bx = asked[uniform(rng_, static_cast<uint32_t>(asked.size()))];
      if (kind == 1) bx = uniform(rng_, 3564, 4095);
      bench_.l1a(cycle, bx);
      asked.push_back(bx);
      next = cycle + 40;
    }
  }

  // READOUT

  // Frames start exactly on the node's next crossing
  static uint64_t crossing_start(uint64_t cycle) {
    return (cycle + kCrossingCycles - 1) / kCrossingCycles * kCrossingCycles;
  }

  uint64_t send_on_crossing(zvj::EventIn in, uint64_t earliest) { return send_on_crossing(plan(in), earliest); }

  // The frame can carry the BX ID of another crossing
  uint64_t send_on_crossing(FramePlan frame, uint64_t earliest, std::optional<uint32_t> bx = std::nullopt) {
    const CrossingClock& clock = bench_.clock();
    const uint64_t crossing = std::max(clock.own_after(clock.crossing(crossing_start(earliest))), next_crossing_);
    const uint64_t start = clock.start(crossing);
    stamp(frame, start);
    if (bx) frame.bx = bx_ = *bx;
    cursor_ = bench_.traffic().place(frame, start);
    return start;
  }

  // One crossing of the node in 4 * kFrameCrossings is left empty, a quarter
  // of a crossing per frame at either grid. The too-old tests rely on frames
  // this dense.
  uint64_t crossing_gap() { return uniform(rng_, 4 * kFrameCrossings) == 0 ? kCrossingCycles : 0; }

  void crossing_events(int count) {
    for (int event = 0; event < count; ++event) {
      send_on_crossing(random_event(), cursor_ + crossing_gap());
      if (event % 1024 == 1023) bench_.run_to(cursor_ - 4096);
    }
  }

  // Readout counters are read-only, cleared by CNT_CLEAR, and DERAND_OVERFLOW
  // is cleared by writing 1.
  void readout_registers() {
    settle();
    bench_.audit();
    const uint64_t now = bench_.cycle();
    bench_.apb_read(now, reg::kSticky);
    bench_.apb_write(now, reg::kSticky, 0x4);
    bench_.apb_read(now, reg::kSticky);
    for (uint32_t address = reg::kL1aReceived; address <= reg::kL1aLast; address += 4) {
      bench_.apb_write(now, address, 0xFFFFFFFF);
      bench_.apb_read(now, address);
    }
    bench_.apb_write(now, reg::kCtrl, 3);
    bench_.audit();
    cursor_ = std::max(cursor_, bench_.cycle());
  }

  // Random events on crossings for the upstream trigger model, then a second
  // batch after a counter clear. Record headers keep counting L1As since reset.
  void readout() {
    const int first = std::max(options_.events * 7 / 8, 1);
    crossing_events(first);
    readout_registers();
    crossing_events(options_.events - first);
  }

  // Random events on every crossing of the node, none skipped, so frames are
  // back to back at 64 x 72 and four cycles apart at 16 x 24.
  void back_to_back() {
    for (int event = 0; event < options_.events; ++event) send_on_crossing(random_event(), cursor_);
  }

  // Frames on crossings across the end of an orbit, the wrap in the middle
  // of the run. The last frame of the orbit and the first of the next get
  // an L1A each after the trigger latency, in the upstream's L1A cycle of
  // the crossing, and the rest come from the upstream model.
  void orbit_wrap() {
    bench_.require("wrap");
    // A long run starts its count early in the orbit and wraps more than once
    const uint64_t elapsed = bench_.cycle() / kCrossingCycles;
    const uint64_t before =
        std::min<uint64_t>({options_.events / 2 * kFrameCrossings, kOrbitCrossings - 100, kOrbitCrossings - elapsed});
    bench_.set_crossing(kOrbitCrossings - before);

    std::vector<uint64_t> sent;
    for (int event = 0; event < options_.events; ++event) {
      send_on_crossing(random_event(), cursor_ + crossing_gap());
      sent.push_back(next_crossing_ - kFrameCrossings);
    }
    const auto after = std::lower_bound(sent.begin(), sent.end(), kOrbitCrossings);
    if (after == sent.begin() || after == sent.end()) return;
    const uint64_t latency = static_cast<uint64_t>(options_.l1a_latency);
    for (uint64_t crossing : {*(after - 1), *after})
      bench_.l1a(bench_.clock().start(crossing + latency) + 1, bx_id(crossing));
  }

  // L1As at least one crossing apart, the earlier of two kept. Returns how
  // many were sent and the cycle of the last.
  std::pair<size_t, uint64_t> send_spaced_l1as(std::vector<std::pair<uint64_t, uint32_t>> asks) {
    std::sort(asks.begin(), asks.end());
    uint64_t last = 0;
    size_t kept = 0;
    for (const auto& ask : asks) {
      if (kept && ask.first < last + kCrossingCycles) continue;
      bench_.l1a(ask.first, ask.second);
      last = ask.first;
      ++kept;
    }
    return {kept, last};
  }

  // Frames, then a pause longer than the ring age. L1As for the frames before
  // the pause fall 12 or 40 cycles before or after the age limit.
  void expiry() {
    const int count = std::max(options_.events / 2, 20);
    std::vector<std::pair<uint64_t, uint32_t>> sent;  // last beat, BX ID
    for (int event = 0; event < count; ++event) {
      const uint64_t start = send_on_crossing(random_event(), cursor_);
      sent.push_back({start + kTrailerSlot + kSpecLatency, bx_});
    }

    std::vector<std::pair<uint64_t, uint32_t>> asks;
    const int64_t offsets[] = {-40, 12, -12, 40};
    for (size_t event = sent.size() - 20; event < sent.size(); ++event) {
      const uint64_t cycle = sent[event].first + kRingAge + static_cast<uint64_t>(offsets[event % 4]);
      asks.push_back({cycle, sent[event].second});
    }
    const uint64_t last = send_spaced_l1as(asks).second;

    // Frames again, and L1As for the old BX IDs once more
    cursor_ = last + 100;
    for (int event = count; event < options_.events; ++event) send_on_crossing(random_event(), cursor_);
    for (size_t event = sent.size() - 20; event < sent.size(); event += 3)
      bench_.l1a(crossing_start(cursor_ + 400) + 11 * event, sent[event].second);
  }

  // L1As at both edges of a slot's life: in the cycle of the last beat and
  // the one after it, and in the last cycle of the expiry window and the one
  // after it. L1As closer than a crossing to the one before are dropped.
  void expiry_edges() {
    const int count = std::max(options_.events, 24);
    std::vector<std::pair<uint64_t, uint32_t>> asks;
    for (int event = 0; event < count; ++event) {
      const uint64_t start = send_on_crossing(random_event(), cursor_);
      const uint64_t last_beat = start + kTrailerSlot + kSpecLatency;
      asks.push_back({last_beat + (event % 2), bx_});
      if (event + 20 >= count) asks.push_back({last_beat + kRingAge + ((event / 2) % 2), bx_});
    }
    cursor_ = send_spaced_l1as(asks).second + 100;
  }

  // Frames, then a pause of more than 2^17 cycles with L1As for them at
  // ages just past 2^14 to 2^17 cycles, where slot ages kept modulo a power
  // of two would make the slots live again. More frames follow, each asked
  // for after it has left.
  void expiry_long() {
    const int count = 24;
    std::vector<std::pair<uint64_t, uint32_t>> sent;  // last beat, BX ID
    for (int event = 0; event < count; ++event) {
      const uint64_t start = send_on_crossing(random_event(), cursor_);
      sent.push_back({start + kTrailerSlot + kSpecLatency, bx_});
    }

    std::vector<std::pair<uint64_t, uint32_t>> asks;
    const uint64_t offsets[] = {0, 1, 2, 11, 300, 2000, 5000, 8000, 8447, 8448};
    for (int power = 14; power <= 17; ++power)
      for (size_t index = 0; index < std::size(offsets); ++index) {
        const auto& frame = sent[(static_cast<size_t>(power) * 7 + index * 5) % sent.size()];
        asks.push_back({frame.first + (uint64_t{1} << power) + offsets[index], frame.second});
      }
    cursor_ = send_spaced_l1as(asks).second + 100;

    asks.clear();
    for (int event = count; event < std::max(options_.events, count + 8); ++event) {
      const uint64_t start = send_on_crossing(random_event(), cursor_);
      asks.push_back({start + kTrailerSlot + kSpecLatency + 1 + uniform(rng_, 200), bx_});
    }
    cursor_ = send_spaced_l1as(asks).second + 100;
  }

  // Gaps of 48 to 100 cycles between frames, so slots expire while the ring
  // is still written. Each frame is asked for in the last cycle of its ring age or
  // the cycle after it, and one in four earlier as well, so that the later
  // L1A is a duplicate or finds the slot expired. Every other frame is placed
  // so that one of its beats on o_gt meets the next such L1A still ahead.
  void expiry_live() {
    const uint64_t first_beat = kTrailerSlot + kSpecLatency - (kFrameBeats - 1);  // from slot 0
    const uint64_t shortest = 48;
    const uint64_t longest = 100;
    std::vector<std::pair<uint64_t, uint32_t>> asks;
    std::deque<uint64_t> ahead;  // L1As at the ring age, not yet met by a beat
    for (int event = 0; event < options_.events; ++event) {
      uint64_t gap = uniform(rng_, shortest, longest);
      while (!ahead.empty() && ahead.front() < cursor_ + shortest + first_beat + kFrameBeats - 1) ahead.pop_front();
      if (!ahead.empty() && uniform(rng_, 2)) {
        const uint64_t start = ahead.front() - first_beat - uniform(rng_, 0, kFrameBeats - 1);
        if (start >= cursor_ + shortest && start <= cursor_ + longest) {
          gap = start - cursor_;
          ahead.pop_front();
        }
      }
      const uint64_t start = send(plan(random_event()), gap);
      const uint64_t last_beat = start + kTrailerSlot + kSpecLatency;
      asks.push_back({last_beat + kRingAge + uniform(rng_, 2), bx_});
      ahead.push_back(asks.back().first);
      if (uniform(rng_, 4) == 0) asks.push_back({last_beat + uniform(rng_, 1, 4000), bx_});
    }
    cursor_ = send_spaced_l1as(asks).second + 100;
  }

  // Frames back to back, so ring writes fill 5 cycles of every frame
  // length, and bursts of one to four L1As 11 cycles apart, the fastest the
  // interface allows, with 11 to 311 cycles between bursts. Each L1A asks for
  // the oldest frame not yet asked for that has left and is less than 100
  // frames old, so matches and their copies meet the ring writes at every
  // phase, and records queue behind each other.
  void copy_phases() {
    std::vector<std::pair<uint64_t, uint32_t>> sent;  // last beat, BX ID
    for (int frame = 0; frame < options_.events; ++frame) {
      const uint64_t start = send(plan(random_event()));
      sent.push_back({start + kTrailerSlot + kSpecLatency, bx_});
    }

    std::vector<std::pair<uint64_t, uint32_t>> asks;
    size_t oldest = 0;
    size_t written = 0;
    uint64_t cycle = sent.front().first + 1;
    while (cycle < sent.back().first) {
      const uint32_t burst = uniform(rng_, 1, 4);
      for (uint32_t index = 0; index < burst; ++index, cycle += kCrossingCycles) {
        while (written < sent.size() && sent[written].first < cycle) ++written;
        oldest = std::max(oldest, written > 100 ? written - 100 : 0);
        if (oldest < written) asks.push_back({cycle, sent[oldest++].second});
      }
      cycle += uniform(rng_, 0, 300);
    }
    cursor_ = send_spaced_l1as(asks).second + 100;
  }

  // One L1A per frame, in the cycle of a ring boundary or the cycle after
  // it: the frame's last beat for the frame itself and for the frame 120
  // older, which then enters the refused window, and its first beat for the
  // frame 128 older, whose slot it rewrites. The six kinds go in turn, with
  // a turn of their own for frames at the ring wrap.
  // An L1A in the cycle before the refused window takes a frame is skipped
  // when that frame was accepted, so that it must be matched. One frame in
  // eight has a BX split, half its lanes one BX ID off, and still takes its
  // slot and moves the refused window.
  void ring_edges() {
    const int count = std::max(options_.events, static_cast<int>(3 * kRingSlots));
    const int refused_age = static_cast<int>(kRingSlots - kRingRefused);
    const int ring = static_cast<int>(kRingSlots);
    std::vector<uint32_t> sent;
    std::vector<bool> accepted;
    std::array<int, 2> turn{};
    std::vector<std::pair<uint64_t, uint32_t>> asks;
    for (int frame = 0; frame < count; ++frame) {
      FramePlan next = plan(random_event());
      if (uniform(rng_, 8) == 0)
        for (int lane = kNPhi / 2; lane < kNPhi; ++lane) next.faults[lane].bx_flip = 1;
      const uint64_t start = send_on_crossing(next, cursor_);
      sent.push_back(bx_);
      accepted.push_back(false);
      const uint64_t last_beat = start + kTrailerSlot + kSpecLatency;
      const uint64_t first_beat = last_beat - (kFrameBeats - 1);
      const int slot = frame % ring;
      const bool wrap = slot == 0 || slot >= refused_age;

      for (int tries = 0; tries < 6; ++tries) {
        const int kind = turn[wrap]++ % 6;
        const int offset = kind % 2;
        const int target = frame - (kind < 2 ? 0 : kind < 4 ? refused_age : ring);
        const bool match = (kind < 2 && offset == 1) || kind == 2;
        if (target < 0 || (kind == 2 && accepted[target])) continue;
        accepted[target] = accepted[target] || match;
        asks.push_back({(kind < 4 ? last_beat : first_beat) + offset, sent[target]});
        break;
      }
    }
    cursor_ = send_spaced_l1as(asks).second + 100;

    // Outcome counters read right after each L1A
    std::sort(asks.begin(), asks.end());
    for (const auto& ask : asks)
      for (uint32_t address : {reg::kL1aReceived + 4, reg::kL1aUnmatched, reg::kL1aReceived + 16})
        bench_.apb_read(ask.first + 2, address);
  }

  // BUSY_THRESHOLD takes every value from 0 to 15 in shuffled rounds, one
  // every 200 to 500 cycles, while the upstream sends L1As against a stalling
  // DAQ sink. STATUS and BUSY_CYCLES are read after each write. A value of
  // 12 or more is followed now and then by a one-cycle reset, with the
  // value written again in the first cycle after it.
  void busy_sweep() {
    std::vector<uint32_t> order;
    uint64_t next_write = cursor_ + 400;
    for (int event = 0; event < options_.events; ++event) {
      send_on_crossing(random_event(), cursor_ + crossing_gap());
      while (next_write < cursor_) {
        if (order.empty()) {
          for (uint32_t threshold = 0; threshold < 16; ++threshold) order.push_back(threshold);
          std::shuffle(order.begin(), order.end(), rng_);
        }
        bench_.apb_write(next_write, reg::kBusyThreshold, order.back());
        bench_.apb_read(next_write, reg::kStatus);
        bench_.apb_read(next_write, reg::kL1aLast);
        if (order.back() >= kDerandomizerEntries && uniform(rng_, 3) == 0) {
          bench_.reset_at(next_write + 60, 1);
          bench_.apb_write(next_write + 60, reg::kBusyThreshold, order.back());
          bench_.apb_read(next_write + 60, reg::kStatus);
        }
        order.pop_back();
        next_write += uniform(rng_, 200, 500);
      }
      if (event % 1024 == 1023) bench_.run_to(cursor_ - 4096);
    }
  }

  // One- and two-cycle resets with frames on the node's crossings and L1As
  // from the upstream model. Every other reset is aimed at a word of a
  // record on the DAQ port, and the others at 1 to 15 cycles after an L1A
  // that found a slot, cutting its match or its copy. Each aim takes the
  // word or offset met least often so far. Each reset is followed by at
  // least 300 cycles of traffic, so the ring and the derandomizer fill again.
  void reset_words() {
    for (int index = 0; index < options_.events; ++index) {
      if (index % 2) {
        uint64_t offset = 1;
        for (uint64_t other = 2; other < 16; ++other)
          if (bench_.reset_match_hits(static_cast<int>(other)) < bench_.reset_match_hits(static_cast<int>(offset)))
            offset = other;
        const uint64_t limit = bench_.cycle() + 20000;
        while (bench_.last_match_l1a() != bench_.cycle() - 1 && bench_.cycle() < limit) step_with_traffic();
        bench_.reset_at(bench_.cycle() - 1 + offset, 1);
      } else {
        int target = 0;
        const auto fewest = [&](int word) {
          return std::min(bench_.reset_word_hits(word, false), bench_.reset_word_hits(word, true));
        };
        for (int word = 1; word < kRecordWords; ++word)
          if (fewest(word) < fewest(target)) target = word;
        const uint64_t limit = bench_.cycle() + 20000;
        while (bench_.record_word_shown() != target && bench_.cycle() < limit) step_with_traffic();
        bench_.reset_at(bench_.cycle(), uniform(rng_, 4) ? 1 : 2);
      }
      const uint64_t resume = bench_.cycle() + 300 + uniform(rng_, 200);
      while (bench_.cycle() < resume) step_with_traffic();
    }
  }

  // One cycle, with frames on the node's crossings placed 400 cycles ahead
  void step_with_traffic() {
    while (cursor_ < bench_.cycle() + 400) send_on_crossing(random_event(), cursor_ + crossing_gap());
    bench_.run_to(bench_.cycle() + 1);
  }

  // An upstream that sends an L1A every 11 cycles, each for a frame that has
  // left and is not yet accepted, while TREADY is held low, and sends none
  // from R cycles after the first cycle of o_busy high on. R is 11 T + 8 for
  // a BUSY_THRESHOLD T of 0 to 3, the longest reaction for which the
  // interface specification promises no overflow, so the last L1A of a round
  // is the last one that reaction allows. The late upstream reacts one cycle
  // later, which lets one more L1A through, and that L1A must overflow.
  void busy_reaction(bool late) {
    if (!late) bench_.forbid_overflow();
    struct Sent {
      uint64_t last_beat;
      uint32_t bx;
    };
    std::deque<Sent> unasked;
    uint64_t placed = 0;
    const auto lead = [&] {
      while (cursor_ < bench_.cycle() + 400) {
        const uint64_t start = send_on_crossing(random_event(), cursor_);
        unasked.push_back({start + kTrailerSlot + kSpecLatency, bx_});
        ++placed;
      }
    };
    const auto step = [&] {
      lead();
      bench_.run_to(bench_.cycle() + 1);
    };

    // A backlog of frames, kept well clear of the refused window
    const size_t backlog = 100;
    while (placed < backlog + 20) step();

    for (int round = 0; round < options_.events; ++round) {
      const uint32_t threshold = static_cast<uint32_t>(round % 4);
      const uint64_t reaction = 11 * threshold + 8 + (late ? 1 : 0);
      while (bench_.records_waiting() || bench_.busy_shown()) step();
      bench_.apb_write(bench_.cycle(), reg::kBusyThreshold, threshold);
      for (int wait = 0; wait < 10; ++wait) step();

      bench_.hold_daq(UINT64_MAX);
      const uint64_t overflows = bench_.overflows();
      std::optional<uint64_t> seen;
      uint64_t next = bench_.cycle();
      for (;;) {
        lead();
        const uint64_t now = bench_.cycle();
        if (!seen && bench_.busy_shown()) seen = now;
        if (now == next) {
          if (seen && now >= *seen + reaction) break;
          while (!unasked.empty() && unasked.front().last_beat + backlog * kFrameCrossings * kCrossingCycles < now)
            unasked.pop_front();
          if (unasked.empty() || unasked.front().last_beat >= now) break;
          bench_.l1a(now, unasked.front().bx);
          unasked.pop_front();
          next = now + kCrossingCycles;
        }
        bench_.run_to(now + 1);
      }
      for (int wait = 0; wait < 30; ++wait) step();

      // The round reached the limit when the model's derandomizer is full
      // and only the late L1A overflowed
      if (seen && bench_.records_waiting() == kDerandomizerEntries &&
          bench_.overflows() == overflows + (late ? 1 : 0))
        bench_.note_reaction_limit(threshold);
      bench_.hold_daq(0);
    }
  }

  // APB transfers that meet a reset of one to four cycles: set up before it
  // with the access phase held across it (a write one cycle before, a read
  // one to three), set up inside it and held, or set up in its last cycle.
  // Writes take random data, and every transfer is followed by a read of
  // its word. Frames and L1As run throughout.
  void apb_reset() {
    const std::vector<uint32_t> words = {reg::kJetSeed,     reg::kBusyThreshold, reg::kSticky,     reg::kGain + 4,
                                         reg::kL1aReceived, reg::kL1aLast + 4,   reg::kEventCount, reg::kStatus};
    for (int index = 0; index < options_.events; ++index) {
      const uint64_t begin = bench_.cycle() + 200 + uniform(rng_, 66);
      const uint64_t length = uniform(rng_, 1, 4);
      const bool write = uniform(rng_, 2);
      uint64_t setup = begin + length - 1;
      const uint32_t place = uniform(rng_, 3);
      if (place == 0) setup = begin - (write ? 1 : uniform(rng_, 1, 3));
      if (place == 1 && length > 1) setup = begin + uniform(rng_, 0, static_cast<uint32_t>(length) - 2);

      const uint32_t address = words[uniform(rng_, static_cast<uint32_t>(words.size()))];
      bench_.reset_at(begin, length);
      if (write)
        bench_.apb_write(setup, address, static_cast<uint32_t>(rng_()));
      else
        bench_.apb_read(setup, address);
      bench_.apb_read(begin + length + 5, address);
      while (bench_.cycle() < begin + length + 20) {
        while (cursor_ < bench_.cycle() + 400) send_on_crossing(random_event(), cursor_ + crossing_gap());
        bench_.run_to(bench_.cycle() + 1);
      }
    }
  }

  // Reset while a record is on the DAQ port. In the first cycle after it an
  // L1A arrives for an event from before the reset and an APB write completes.
  void readout_reset() {
    const int half = std::max(options_.events / 2, 40);
    crossing_events(half);
    bench_.run_to(cursor_ - 66 * 20);
    uint64_t limit = bench_.cycle() + 20000;
    while (!(bench_.record_open() && bench_.records_waiting() > 1) && bench_.cycle() < limit)
      bench_.run_to(bench_.cycle() + 1);

    const uint64_t begin = bench_.cycle() + 1;
    const uint64_t length = 5;
    bench_.reset_at(begin, length);
    bench_.apb_write(begin + length - 1, reg::kBusyThreshold, 5);
    bench_.l1a(begin + length, bx_id(bench_.clock().crossing(begin) - 100));
    bench_.apb_read(begin + length + 20, reg::kL1aReceived);
    bench_.apb_read(begin + length + 20, reg::kL1aUnmatched);
    bench_.apb_read(begin + length + 20, reg::kBusyThreshold);
    cursor_ = std::max(cursor_, begin + length + 200);
    crossing_events(options_.events - half);
  }

  // COUNTER READS AGAINST UPDATES

  // An update made at the end of cycle u is met by a read set up in cycle u
  // (at the end of the setup cycle), u - 1 (of the sample cycle) or u - 2 and
  // u - 3 (in the wait states).
  struct RaceTarget {
    uint64_t update;
    uint32_t address;
    int key;  // family, or kLostValidKey
  };
  static constexpr int kLostValidKey = kCountFamilies;
  static constexpr int kRaceKeys = kCountFamilies + 1;
  static constexpr int kRaceClasses = 3;
  static constexpr uint64_t kApbReadCycles = 4;
  static constexpr uint64_t kApbWriteCycles = 2;

  struct RaceSent {
    uint64_t last_beat;
    uint32_t bx;
    bool asked;  // by an L1A of the scenario
  };

  // The class planned least often for the key that the APB can still reach,
  // ties broken at random. Lost valid is counted only at the end of the
  // setup and sample cycles.
  std::optional<uint64_t> race_setup(uint64_t update, uint64_t free, int key) {
    std::array<uint64_t, kRaceClasses>& planned = race_planned_[key];
    const int classes = key == kLostValidKey ? 2 : kRaceClasses;
    int best = -1;
    uint32_t ties = 0;
    for (int race = 0; race < classes; ++race) {
      if (update < free + static_cast<uint64_t>(race)) continue;
      if (best < 0 || planned[race] < planned[best]) {
        best = race;
        ties = 1;
      } else if (planned[race] == planned[best] && uniform(rng_, ++ties) == 0) {
        best = race;
      }
    }
    if (best < 0) return std::nullopt;
    ++planned[best];
    uint64_t back = static_cast<uint64_t>(best);
    if (best == 2 && update >= free + 3 && uniform(rng_, 2)) back = 3;
    return update - back;
  }

  // Counters read back to back while they count. Frames come on the node's
  // crossings with header faults or lost valid on two lanes and trailer
  // faults on two others, the upstream sends L1As, and CNT_CLEAR is written
  // now and then. Reads are aimed at updates whose cycle the stimulus knows,
  // each at the race class planned least often for its counter: the frame,
  // header, lost-valid and trailer increments, and L1As that the scenario
  // sends itself in the upstream's L1A cycle. Other reads of the L1A counters
  // are aimed at the update of whatever L1A the upstream sends, and the rest
  // take the gaps.
  void counter_race() {
    std::vector<int> lanes;
    while (lanes.size() < 4) {
      const int lane = random_lane();
      if (std::find(lanes.begin(), lanes.end(), lane) == lanes.end()) lanes.push_back(lane);
    }

    // FRAMES AND THEIR UPDATES
    std::vector<RaceSent> sent;
    std::vector<RaceTarget> targets;
    const auto last_cycle = [](uint64_t cause, int delay) { return cause + static_cast<uint64_t>(delay) - 1; };
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      std::array<bool, 2> header_fault{}, trailer_fault{};
      std::array<int, 2> lost_slot{};
      for (int k = 0; k < 2; ++k) {
        if (uniform(rng_, 2 + k)) continue;
        header_fault[k] = true;
        LaneFault& fault = frame.faults[lanes[k]];
        switch (uniform(rng_, 4)) {
          case 0:
            fault.bad_header_marker = true;
            break;
          case 1:
            fault.bx_flip = static_cast<uint16_t>(1u << uniform(rng_, 12));
            break;
          case 2:
            fault.silent = true;
            break;
          default:
            fault.drop_from = static_cast<int>(uniform(rng_, 1, kNEta));
            fault.drop_count = 1;
            lost_slot[k] = fault.drop_from;
            break;
        }
      }
      for (int k = 0; k < 2; ++k) {
        if (uniform(rng_, 2 + k)) continue;
        trailer_fault[k] = true;
        LaneFault& fault = frame.faults[lanes[2 + k]];
        switch (uniform(rng_, 3)) {
          case 0:
            fault.crc_flip = static_cast<uint16_t>(uniform(rng_, 1, 0xFFFF));
            break;
          case 1:
            fault.bad_trailer_marker = true;
            break;
          default:
            fault.drop_from = kTrailerSlot;
            fault.drop_count = 1;
            break;
        }
      }
      const uint64_t start = send_on_crossing(frame, cursor_ + crossing_gap());
      sent.push_back({start + kTrailerSlot + kSpecLatency, bx_, false});

      const int family_event = static_cast<int>(CountFamily::kEventCount);
      targets.push_back({last_cycle(start, count_delay(CountFamily::kEventCount)), reg::kEventCount, family_event});
      for (int k = 0; k < 2; ++k) {
        const uint32_t lane = static_cast<uint32_t>(lanes[k]);
        if (lost_slot[k])
          targets.push_back({last_cycle(start + static_cast<uint64_t>(lost_slot[k]), kLostValidDelay),
                             reg::kHdrErrCount + 4 * lane, kLostValidKey});
        else if (header_fault[k])
          targets.push_back({last_cycle(start, count_delay(CountFamily::kHeaderErrors)), reg::kHdrErrCount + 4 * lane,
                             static_cast<int>(CountFamily::kHeaderErrors)});
      }
      for (int k = 0; k < 2; ++k)
        if (trailer_fault[k])
          targets.push_back({last_cycle(start + kTrailerSlot, count_delay(CountFamily::kTrailerErrors)),
                             reg::kTrlErrCount + 4 * static_cast<uint32_t>(lanes[2 + k]),
                             static_cast<int>(CountFamily::kTrailerErrors)});
    }
    std::stable_sort(targets.begin(), targets.end(),
                     [](const RaceTarget& a, const RaceTarget& b) { return a.update < b.update; });

    // COUNTERS
    // L1A counters for the upstream's L1As, and all counters for the gaps,
    // RECORDS_SENT and BUSY_CYCLES twice
    std::vector<uint32_t> l1a_counters;
    for (uint32_t index = 0; index < 6; ++index) l1a_counters.push_back(reg::kL1aReceived + 4 * index);
    std::vector<uint32_t> any_counter = l1a_counters;
    for (int copy = 0; copy < 2; ++copy) any_counter.insert(any_counter.end(), {reg::kL1aLast - 4, reg::kL1aLast});
    any_counter.push_back(reg::kEventCount);
    for (int k = 0; k < 4; ++k)
      any_counter.push_back((k < 2 ? reg::kHdrErrCount : reg::kTrlErrCount) + 4 * static_cast<uint32_t>(lanes[k]));

    // READS
    // Reads run until the upstream has sent its last L1A. The L1A of each
    // crossing is decided with the bench run up to its cycle.
    const uint64_t end = cursor_ + (static_cast<uint64_t>(options_.l1a_latency) + 4) * kCrossingCycles;
    const uint64_t phase = bench_.l1a_phase();
    uint64_t cycle = bench_.cycle() + 1;
    uint64_t window = cycle + (phase + kCrossingCycles - cycle % kCrossingCycles) % kCrossingCycles;
    size_t next = 0;
    while (cycle < end) {
      while (next < targets.size() && targets[next].update < cycle) ++next;
      const uint64_t l1a_update = last_cycle(window, count_delay(CountFamily::kReceived));
      const uint64_t frame_update = next < targets.size() ? targets[next].update : UINT64_MAX;
      const uint64_t update = std::min(l1a_update, frame_update);

      // Gaps, RECORDS_SENT more often while records leave
      if (cycle + kApbReadCycles + 3 <= update) {
        const size_t records = bench_.records_waiting();
        if (uniform(rng_, 32) == 0) {
          bench_.apb_write(cycle, reg::kCtrl, 3);
          cycle += kApbWriteCycles;
        } else if (records && records < kDerandomizerEntries && uniform(rng_, 4)) {
          bench_.apb_read(cycle, reg::kL1aLast - 4);
          cycle += kApbReadCycles;
        } else {
          bench_.apb_read(cycle, any_counter[uniform(rng_, static_cast<uint32_t>(any_counter.size()))]);
          cycle += kApbReadCycles;
        }
        continue;
      }

      if (frame_update < l1a_update) {
        const RaceTarget target = targets[next++];
        const bool often = target.key == static_cast<int>(CountFamily::kEventCount) ||
                           target.key == static_cast<int>(CountFamily::kTrailerErrors);
        if (often && uniform(rng_, 2)) continue;
        const std::optional<uint64_t> setup = race_setup(target.update, cycle, target.key);
        if (!setup) continue;
        bench_.apb_read(*setup, target.address);
        cycle = *setup + kApbReadCycles;
        continue;
      }

      bench_.run_to(window);
      cycle = std::max(cycle, window);
      const uint64_t l1a = window;
      window += kCrossingCycles;
      if (l1a_update < cycle) continue;

      // Room for a frame update close behind, now and then
      if (frame_update <= l1a_update + 3 && uniform(rng_, 2)) continue;
      const std::optional<std::pair<CountFamily, uint32_t>> ask = race_l1a(sent, l1a);
      if (ask) {
        bench_.l1a(l1a, ask->second);
        const CountFamily family = uniform(rng_, 4) ? ask->first : CountFamily::kReceived;
        const uint32_t address = reg::kL1aReceived + 4 * static_cast<uint32_t>(family);
        const uint64_t setup = *race_setup(l1a_update, cycle, static_cast<int>(family));
        bench_.apb_read(setup, address);
        cycle = setup + kApbReadCycles;
      } else if (uniform(rng_, 2)) {
        const uint64_t reach = std::min<uint64_t>(4, l1a_update - cycle + 1);
        const uint64_t setup = l1a_update - uniform(rng_, static_cast<uint32_t>(reach));
        bench_.apb_read(setup, l1a_counters[uniform(rng_, static_cast<uint32_t>(l1a_counters.size()))]);
        cycle = setup + kApbReadCycles;
      }
    }
  }

  // An L1A that the scenario sends in this cycle, with the outcome that the
  // readout rules give it. The bench has run up to the cycle, and no other
  // L1A can arrive before the match completes two cycles later, when records
  // can only have left. So with the derandomizer model full, an L1A for a
  // recent frame not yet asked for overflows unless a record leaves in
  // between, and below full it is matched. Asked again later it is a
  // duplicate. A frame 122 slots back lies in the refused window, so its L1A
  // is too old while the slot has not expired, which at 64 x 72 needs the
  // frames since then sent back to back. The upstream asks only for frames a
  // trigger latency back, older than the recent ones.
  std::optional<std::pair<CountFamily, uint32_t>> race_l1a(std::vector<RaceSent>& sent, uint64_t cycle) {
    static constexpr size_t kTooOldBack = 122;
    static constexpr uint32_t kRecentFrames = 64;
    static constexpr uint32_t kDuplicateBack = 100;
    static constexpr uint32_t kUnmatchedBack = 200;
    const size_t written = static_cast<size_t>(
        std::lower_bound(sent.begin(), sent.end(), cycle,
                         [](const RaceSent& frame, uint64_t now) { return frame.last_beat < now; }) -
        sent.begin());
    const bool full = bench_.records_waiting() >= kDerandomizerEntries;
    const auto ask = [&](CountFamily family, size_t frame) {
      sent[frame].asked = true;
      return std::make_pair(family, sent[frame].bx);
    };

    if (written > kDuplicateBack) {
      const size_t recent = written - 1 - uniform(rng_, kRecentFrames);
      if (full && !sent[recent].asked && uniform(rng_, 2) == 0) return ask(CountFamily::kOverflow, recent);
      if (!full && !sent[recent].asked && uniform(rng_, 16) == 0) {
        race_accepted_.insert(std::upper_bound(race_accepted_.begin(), race_accepted_.end(), recent), recent);
        return ask(CountFamily::kMatched, recent);
      }
      const auto first = std::lower_bound(race_accepted_.begin(), race_accepted_.end(), written - kDuplicateBack);
      const uint32_t count = static_cast<uint32_t>(race_accepted_.end() - first);
      if (count && uniform(rng_, 16) == 0) return ask(CountFamily::kDuplicate, first[uniform(rng_, count)]);
    }
    if (written >= kTooOldBack && uniform(rng_, 12) == 0) {
      const size_t frame = written - kTooOldBack;
      if (cycle + kCrossingCycles <= sent[frame].last_beat + kRingAge) return ask(CountFamily::kTooOld, frame);
    }

    // A crossing of another node, whose BX ID no frame carries
    const CrossingClock& clock = bench_.clock();
    const uint64_t now = clock.crossing(cycle);
    if (now > kUnmatchedBack && uniform(rng_, 16) == 0) {
      uint64_t other = now - uniform(rng_, 1, kUnmatchedBack);
      if (clock.own_before(other) == other) --other;
      return std::make_pair(CountFamily::kUnmatched, bx_id(other));
    }
    return std::nullopt;
  }

  // STICKY AND STATUS READS AGAINST CHANGES

  // Frames on the node's crossings, three in four with a BX split, a lane
  // that loses valid for one tower slot or a trailer error, and an idle
  // crossing now and then, so FRAME_OPEN falls and rises at both grids. The
  // upstream sends L1As against a stalling DAQ sink, so the derandomizer
  // overflows, and with BUSY_THRESHOLD at 11 o_busy is high while any record
  // waits. APB transfers are aimed at the first cycle that sees a change: a
  // STICKY read after a W1C of every bit, a W1C write (now and then of some
  // bits only) and a read after it, or a STATUS read. A read samples in that
  // cycle or one to three cycles before it, now and then one cycle earlier
  // or later, and a W1C completes in the cycle before the set, in its cycle
  // or in the cycle after. DERAND_OVERFLOW and a rise of o_busy are aimed at
  // through the L1A phase, the other changes through the frames. STATUS
  // reads fill the time up to each aim, so they meet the o_busy falls, which
  // no aim can foresee. A reset in the middle of a frame halfway through
  // cuts the wait states of a STICKY read and is followed by reads of both
  // registers.
  void bit_race() {
    struct Aim {
      uint64_t at;
      bool sticky;
    };
    std::vector<Aim> aims;
    std::vector<uint64_t> starts;
    bench_.apb_write(bench_.cycle(), reg::kBusyThreshold, 11);
    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      const uint32_t fault = uniform(rng_, 4);
      int lost_slot = 0;
      if (fault == 0) {
        const uint16_t bit = static_cast<uint16_t>(1u << uniform(rng_, 12));
        for (int lane = 0; lane < kNPhi / 2; ++lane) frame.faults[lane].bx_flip = bit;
      } else if (fault == 1) {
        lost_slot = static_cast<int>(uniform(rng_, 1, kNEta));
        LaneFault& lost = frame.faults[random_lane()];
        lost.drop_from = lost_slot;
        lost.drop_count = 1;
      } else if (fault == 2) {
        frame.faults[random_lane()].crc_flip = static_cast<uint16_t>(uniform(rng_, 1, 0xFFFF));
      }
      const uint64_t start = send_on_crossing(frame, cursor_ + crossing_gap());
      starts.push_back(start);
      const uint64_t trailer = start + kTrailerSlot;
      if (fault == 0) aims.push_back({trailer + flag_delay(FlagCause::kSplit), true});
      if (fault == 1) aims.push_back({trailer + flag_delay(FlagCause::kLostValid), true});
      if (fault == 2) aims.push_back({trailer + flag_delay(FlagCause::kTrailer), true});
    }

    // FRAME_OPEN edges where frames do not follow each other
    for (size_t index = 0; index < starts.size(); ++index) {
      if (index == 0 || starts[index - 1] + kSlots < starts[index])
        aims.push_back({starts[index] + kFrameOpenDelay, false});
      if (index + 1 == starts.size() || starts[index] + kSlots < starts[index + 1])
        aims.push_back({starts[index] + kSlots + kFrameOpenDelay, false});
    }
    std::sort(aims.begin(), aims.end(), [](const Aim& a, const Aim& b) { return a.at < b.at; });

    // Transfers run until the upstream has sent its last L1A
    const uint64_t latency = static_cast<uint64_t>(options_.l1a_latency);
    const uint64_t end = cursor_ + (latency + 4) * kCrossingCycles;
    const CrossingClock& clock = bench_.clock();
    const uint64_t phase = bench_.l1a_phase();
    constexpr uint64_t kLead = 8;  // cycles from the first free setup cycle to an aim
    uint64_t cycle = bench_.cycle() + 2;
    size_t next = 0;
    const uint64_t reset = starts[starts.size() / 2] + kSlots / 2;
    constexpr uint64_t kResetCycles = 3;
    bool reset_done = false;
    const auto reset_now = [&] {
      for (; cycle + 4 <= reset - 2; cycle += 4) bench_.apb_read(cycle, reg::kStatus);
      const uint64_t after = reset + kResetCycles;
      bench_.reset_at(reset, kResetCycles);
      bench_.apb_read(reset - 2, reg::kSticky);  // sampled again after the reset
      bench_.apb_write(after + 3, reg::kBusyThreshold, 11);
      bench_.apb_read(after + 4, reg::kStatus);
      bench_.apb_read(after + 8, reg::kSticky);
      cycle = after + 12;
      reset_done = true;
    };
    while (cycle < end) {
      if (!reset_done && cycle + 2 * kLead >= reset) {
        reset_now();
        continue;
      }
      while (next < aims.size() && aims[next].at < cycle + kLead) ++next;
      Aim aim{0, false};
      const uint32_t kind = uniform(rng_, 5);
      if (next < aims.size() && kind < 2) {
        aim = aims[next++];
      } else {
        aim.sticky = kind < 4;
        const uint64_t delay = aim.sticky ? static_cast<uint64_t>(flag_delay(FlagCause::kOverflow)) : 3 + kBusyDelay;
        const uint64_t offset = (phase + delay) % kCrossingCycles;
        aim.at = cycle + kLead + (offset + kCrossingCycles - (cycle + kLead) % kCrossingCycles) % kCrossingCycles;

        // Only an L1A for a crossing of the node can overflow
        for (uint64_t step = 0; aim.sticky && step < kFrameCrossings; ++step) {
          const uint64_t crossing = clock.crossing(aim.at - delay);
          if (crossing >= latency && clock.own_before(crossing - latency) == crossing - latency) break;
          aim.at += kCrossingCycles;
        }
      }

      // Sample cycle of the read
      uint64_t before = uniform(rng_, 4);
      if (uniform(rng_, 4) == 0) before = uniform(rng_, 2) ? 4 : 0;
      uint64_t sample = aim.at - before;
      if (before == 0 && uniform(rng_, 2)) sample = aim.at + 1;
      const uint32_t form = aim.sticky ? 1 + uniform(rng_, 2) : 0;
      const uint64_t write = aim.at - 2 + uniform(rng_, 3);  // completes before, in or after the set cycle
      const uint64_t first = form == 0 ? sample - 1 : form == 1 ? sample - 4 : write - 1;
      if (!reset_done && first + kLead >= reset) {
        reset_now();
        continue;
      }

      // STATUS reads back to back up to the aim, so o_busy falls meet reads too
      for (; cycle + 4 <= first; cycle += 4) bench_.apb_read(cycle, reg::kStatus);

      if (form == 0) {
        bench_.apb_read(sample - 1, reg::kStatus);
        cycle = sample + 3;
      } else if (form == 1) {
        bench_.apb_write(sample - 4, reg::kSticky, 7);
        bench_.apb_read(sample - 1, reg::kSticky);
        cycle = sample + 3;
      } else {
        // Now and then some bits only, or byte 0 not written
        const uint32_t bits = uniform(rng_, 4) ? 7 : uniform(rng_, 1, 7);
        const uint32_t strobes = uniform(rng_, 16) ? 0xF : 0xE;
        bench_.apb_write(write - 1, reg::kSticky, bits, strobes);
        bench_.apb_read(write + 1, reg::kSticky);
        cycle = write + 5;
      }
    }
  }

  // HIDDEN SLOTS

  // Frames on every crossing of the node, so the oldest slots have not
  // expired yet at 64 x 72, and about one in five after the first 16
  // carries the BX ID of an earlier frame, 1 to 8, 9 to 119 or 120 to 128
  // frames back, so it hides that frame's slot once its last beat has left.
  // One in five of those has BX_SPLIT, with the shared BX ID as reference. An
  // L1A for the shared BX ID falls well before, one cycle before, in the
  // cycle of, one or two cycles after, or well after the newer frame's last
  // beat. The older frame is sometimes accepted before that, and the newer
  // one is sometimes asked for again later. Other frames get an L1A now and
  // then.
  void hidden_slot() {
    struct Sent {
      uint64_t last_beat;
      uint32_t bx;
    };
    std::vector<Sent> sent;
    std::vector<std::pair<uint64_t, uint32_t>> asks;
    const int64_t offsets[] = {-200, -1, 0, 0, 1, 1, 2, 150};
    const uint64_t frame_to_last_beat = kTrailerSlot + kSpecLatency;

    for (int event = 0; event < options_.events; ++event) {
      FramePlan frame = plan(random_event());
      const uint64_t earliest = cursor_;
      const size_t count = sent.size();
      if (count < 16 || uniform(rng_, 5)) {
        const uint64_t start = send_on_crossing(frame, earliest);
        sent.push_back({start + frame_to_last_beat, bx_});
        if (uniform(rng_, 4) == 0) asks.push_back({sent.back().last_beat + uniform(rng_, 1, 300), bx_});
        continue;
      }

      const uint32_t range = uniform(rng_, 20);
      uint32_t back = range < 10 ? uniform(rng_, 1, 8) : range < 14 ? uniform(rng_, 9, 119) : uniform(rng_, 120, 128);
      back = std::min<uint32_t>(back, static_cast<uint32_t>(count));
      const Sent older = sent[count - back];
      const uint32_t bx = older.bx;

      // Half the lanes carry one more BX ID bit, which the bitwise majority drops
      if (uniform(rng_, 5) == 0) {
        uint32_t bit = 1;
        while (bx & bit) bit <<= 1;
        for (int lane = kNPhi / 2; lane < kNPhi; ++lane) frame.faults[lane].bx = bx | bit;
      }
      const uint64_t start = send_on_crossing(frame, earliest, bx);
      const uint64_t last_beat = start + frame_to_last_beat;
      sent.push_back({last_beat, bx});

      if (uniform(rng_, 3) == 0 && older.last_beat + 1 + kCrossingCycles < last_beat - 1)
        asks.push_back({older.last_beat + 1 + uniform(rng_, kCrossingCycles), bx});
      const int64_t offset = offsets[uniform(rng_, 8)];
      asks.push_back({static_cast<uint64_t>(static_cast<int64_t>(last_beat) + offset), bx});
      if (uniform(rng_, 3) == 0) asks.push_back({last_beat + 40 + uniform(rng_, 40), bx});
    }

    const size_t kept = send_spaced_l1as(asks).first;
    std::cout << "zvj_sim: " << kept << " of " << asks.size() << " planned L1As sent, the rest within a crossing of "
              << "an earlier one\n";
  }

  // MAGNITUDE ACCURACY

  void met() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = blank();
      switch (event % 6) {
        case 0:
          in = random_event();
          break;
        case 1:
          full_.fill(in);
          break;
        case 2: {
          in = random_event();
          const int count = static_cast<int>(uniform(rng_, 1, 12));
          for (int k = 0; k < count; ++k) zvj::build_saturated(in, random_eta(), random_lane(), true, uniform(rng_, 2));
          break;
        }
        case 3:
          if (event % 12 == 3)
            zvj::build_all_saturated(in);
          else
            for (int phi = random_lane(), k = 0; k < 3; ++k, phi = (phi + 1) % kNPhi)
              for (int eta = 0; eta < kNEta; ++eta) zvj::build_saturated(in, eta, phi, true, true);
          break;
        case 4: {
          const int lanes = static_cast<int>(uniform(rng_, 1, 4));
          for (int k = 0; k < lanes; ++k) {
            const int phi = random_lane();
            for (int eta = 0; eta < kNEta; ++eta)
              zvj::set_tower(in, eta, phi, uniform(rng_, 0, 511), uniform(rng_, 0, 511));
          }
          break;
        }
        default: {
          in = quiet_event();
          const int count = static_cast<int>(uniform(rng_, 1, 40));
          for (int k = 0; k < count; ++k)
            zvj::set_tower(in, random_eta(), random_lane(), uniform(rng_, 0, 511), uniform(rng_, 0, 511));
          break;
        }
      }
      send(plan(in), random_gap());
    }
  }

  // Three full lanes 120 degrees apart. The rounded phi constants leave a
  // residual of about 1 GeV where the exact MET is zero.
  void met_symmetric() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = blank();
      const int phi = random_lane();
      const uint32_t level = event % 2 ? 511 : uniform(rng_, 300, 510);
      for (int k = 0; k < 3; ++k)
        for (int eta = 0; eta < kNEta; ++eta) zvj::set_tower(in, eta, (phi + k * kNPhi / 3) % kNPhi, level, level);
      send(plan(in), random_gap());
    }
  }

  // JETS AND SUMS AT THEIR LIMITS

  static constexpr uint32_t kTowerEtMax = 1020;  // largest unsaturated tower ET

  zvj::EventOut model_frame(const zvj::EventIn& in, const zvj::Thresholds& thr) {
    zvj::EventIn copy = in;
    copy.thr = thr;
    return zvj::run_event(copy);
  }

  // The tower ET is split between EM and hadronic below their saturation
  void put_et(zvj::EventIn& in, int eta, int phi, uint32_t et) {
    const uint32_t em = std::min<uint32_t>(et / 2, zvj::kRawMax - 1);
    zvj::set_tower(in, eta, phi, em, et - em);
  }

  // Area-subtracted ET of the jet at (eta, phi) before the clamp
  static int64_t jet_raw(const zvj::EventIn& in, const zvj::Thresholds& thr, int eta, int phi) {
    zvj::EventIn copy = in;
    copy.thr = thr;
    const zvj::CalEvent cal = zvj::calibrate(copy);
    int64_t sum = 0;
    for (int e = std::max(0, eta - 4); e <= std::min(kNEta - 1, eta + 4); ++e)
      for (int d = -4; d <= 4; ++d) sum += cal.at(e, (phi + d + kNPhi) % kNPhi).et;
    return sum - zvj::jet_area(cal, eta);
  }

  // A lone seed whose area subtraction leaves -1, 0 or 1. The towers of the
  // window's columns outside its phi range are raised one step at a time
  // below PU_THRESHOLD, which lowers the result by 0 or 1 per step.
  void area_edge_event(zvj::EventIn& in, zvj::Thresholds& thr, int64_t target) {
    thr.pu_threshold = uniform(rng_, 20, 80);
    const int eta = random_eta();
    const int phi = random_lane();
    const uint32_t seed = uniform(rng_, std::max<uint32_t>(thr.pu_threshold, 30), 300);
    put_et(in, eta, phi, seed);
    thr.jet_seed = seed;
    put_et(in, (eta + kNEta / 2) % kNEta, (phi + kNPhi / 2) % kNPhi, thr.pu_threshold);

    std::vector<std::pair<int, int>> slots;
    for (int e = std::max(0, eta - 4); e <= std::min(kNEta - 1, eta + 4); ++e)
      for (int p = 0; p < kNPhi; ++p)
        if (phi_distance(p, phi) > 4 && !(in.at(e, p) & 0x3FFFF)) slots.push_back({e, p});
    std::shuffle(slots.begin(), slots.end(), rng_);
    std::vector<uint32_t> level(slots.size(), 0);
    for (size_t step = 0; jet_raw(in, thr, eta, phi) > target; ++step) {
      const size_t index = step % slots.size();
      if (step >= slots.size() * (thr.pu_threshold - 1)) break;
      if (level[index] + 1 >= thr.pu_threshold) continue;
      put_et(in, slots[index].first, slots[index].second, ++level[index]);
    }
  }

  // A 9 x 9 block of unsaturated towers around the seed, with a sum minus
  // the area subtraction near 0xFFFF on a quiet background
  void clamp_event(zvj::EventIn& in, zvj::Thresholds& thr, int64_t target) {
    in = quiet_event();
    thr.pu_threshold = uniform(rng_, 1, 200);
    thr.jet_seed = uniform(rng_, 2) ? kTowerEtMax : uniform(rng_, 0, kTowerEtMax);
    const int eta = static_cast<int>(uniform(rng_, 4, kNEta - 5));
    const int phi = random_lane();
    for (int e = eta - 4; e <= eta + 4; ++e)
      for (int d = -4; d <= 4; ++d) put_et(in, e, (phi + d + kNPhi) % kNPhi, 600);
    put_et(in, eta, phi, kTowerEtMax);

    // A saturated jet elsewhere ties with the clamped one in ET
    if (uniform(rng_, 2)) zvj::build_saturated(in, random_eta(), (phi + kNPhi / 2) % kNPhi, true, false);

    // The block lies above PU_THRESHOLD, so its values leave the subtraction alone
    const int64_t area = 600 * 80 + kTowerEtMax - jet_raw(in, thr, eta, phi);
    const int64_t rest = std::max<int64_t>(target + area - kTowerEtMax, 0);
    const int64_t base = std::min<int64_t>(rest / 80, kTowerEtMax - 1);
    int64_t extra = rest - 80 * base;
    for (int e = eta - 4; e <= eta + 4; ++e)
      for (int d = -4; d <= 4; ++d) {
        if (e == eta && d == 0) continue;
        const int64_t value = std::min<int64_t>(base + (extra > 0 ? 1 : 0), kTowerEtMax - 1);
        extra -= value - base;
        put_et(in, e, (phi + d + kNPhi) % kNPhi, static_cast<uint32_t>(value));
      }
  }

  // PU_THRESHOLD above every tower, so rho follows towers near their ceiling
  // and the subtraction of a full window exceeds 16 bits. The towers of the
  // seed's columns outside its window are raised until the result is the
  // target, first all of them a step at a time, then one tower at a time.
  void high_rho_event(zvj::EventIn& in, zvj::Thresholds& thr, int64_t target) {
    thr.pu_threshold = uniform(rng_, 1021, 0x3FF);
    thr.jet_seed = uniform(rng_, 0, kTowerEtMax);
    const int eta = random_eta();
    const int phi = random_lane();
    const uint32_t window = uniform(rng_, 800, 1000);
    std::vector<std::pair<int, int>> slots;
    for (int e = 0; e < kNEta; ++e)
      for (int p = 0; p < kNPhi; ++p) {
        const bool inside = std::abs(e - eta) <= 4 && phi_distance(p, phi) <= 4;
        put_et(in, e, p, inside ? window - uniform(rng_, 0, 20) : window - 100);
        if (!inside && std::abs(e - eta) <= 4) slots.push_back({e, p});
      }
    put_et(in, eta, phi, kTowerEtMax);
    std::shuffle(slots.begin(), slots.end(), rng_);

    // Half the windows hold a saturated EM tower below the seed, which makes
    // a jet of the seed whatever the subtraction leaves
    if (uniform(rng_, 2)) {
      const int e = std::clamp(eta + static_cast<int>(uniform(rng_, 0, 2)) - 1, 0, kNEta - 1);
      zvj::set_tower(in, e, (phi + 1 + static_cast<int>(uniform(rng_, 0, 2))) % kNPhi, zvj::kRawMax, 0);
    }

    const auto raise = [&](const std::pair<int, int>& slot) {
      const uint32_t word = in.at(slot.first, slot.second);
      const uint32_t et = (word & 0x1FF) + ((word >> 9) & 0x1FF);
      if (et >= kTowerEtMax - 1) return false;
      put_et(in, slot.first, slot.second, et + 1);
      return true;
    };
    for (bool raised = true; raised && jet_raw(in, thr, eta, phi) > target + 64;) {
      raised = false;
      for (const auto& slot : slots) raised |= raise(slot);
    }
    for (size_t step = 0, idle = 0; idle < slots.size() && jet_raw(in, thr, eta, phi) > target; ++step)
      idle = raise(slots[step % slots.size()]) ? 0 : idle + 1;
  }

  // A live tower ET of the event in the given range, zero when there is none
  uint32_t pick_tower_et(const zvj::CalEvent& cal, uint32_t low, uint32_t high) {
    std::vector<uint32_t> values;
    for (const zvj::Tower& tower : cal.tower)
      if (!tower.dead && tower.et >= low && tower.et <= high) values.push_back(tower.et);
    return values.empty() ? 0 : values[uniform(rng_, static_cast<uint32_t>(values.size()))];
  }

  // Contents and settings of one event. JET_SEED, PU_THRESHOLD, MET_THRESHOLD
  // and HT_THRESHOLD are put at a value of the event or one above it, except
  // where the kind of event sets them itself.
  std::pair<zvj::EventIn, zvj::Thresholds> limit_event(int event, const zvj::Tables& tables,
                                                       const zvj::Thresholds& fixed) {
    zvj::EventIn in = blank();
    zvj::Thresholds thr = fixed;
    const int round = event / 5;
    switch (event % 5) {
      case 2:
        area_edge_event(in, thr, round % 3 - 1);
        break;
      case 4:
        high_rho_event(in, thr, round % 4 < 3 ? round % 4 - 1 : uniform(rng_, 2, 3000));
        break;
      case 3: {
        const int64_t targets[] = {0xFFFE, 0xFFFF, 0x10000, static_cast<int64_t>(uniform(rng_, 0x10001, 0x14000))};
        clamp_event(in, thr, targets[round % 4]);
        break;
      }
      default: {
        // Every tower of a full-occupancy event is live and nonzero, so a
        // PU_THRESHOLD at the lowest of them leaves no tower for rho.
        const bool full = event % 5 == 1;
        if (full)
          full_.fill(in);
        else
          in = random_event();
        in.tab = tables;
        const zvj::CalEvent cal = zvj::calibrate(in);
        if (full) {
          uint32_t lowest = 2 * zvj::kRawMax;
          for (const zvj::Tower& tower : cal.tower) lowest = std::min<uint32_t>(lowest, tower.et);
          thr.pu_threshold = lowest + uniform(rng_, 0, 1);
        } else {
          const uint32_t pileup = pick_tower_et(cal, 1, 40);
          thr.pu_threshold = pileup ? pileup + uniform(rng_, 0, 1) : uniform(rng_, 1, 40);
        }
        zvj::Thresholds open = thr;
        open.jet_seed = 0;
        const zvj::EventOut out = model_frame(in, open);
        if (!out.all_jets.empty()) {
          const zvj::Jet& jet = out.all_jets[uniform(rng_, static_cast<uint32_t>(out.all_jets.size()))];
          thr.jet_seed = out.cal.at(jet.eta, jet.phi).et + uniform(rng_, 0, 1);
        }
        break;
      }
    }
    in.tab = tables;

    const zvj::CalEvent cal = zvj::calibrate(in);
    const uint32_t tower = pick_tower_et(cal, 1, 1022);
    thr.met_threshold = std::min<uint32_t>(tower + uniform(rng_, 0, 1), 0x3FF);
    const zvj::EventOut out = model_frame(in, thr);
    if (!out.all_jets.empty()) {
      const zvj::Jet& jet = out.all_jets[uniform(rng_, static_cast<uint32_t>(out.all_jets.size()))];
      thr.ht_threshold = std::min<uint32_t>(jet.et + uniform(rng_, 0, 1), 0xFFFF);
    }
    return {in, thr};
  }

  // Four threshold registers per event. Header slots alternate between two
  // aims: the event's last write completes in the cycle before its header
  // slot, or the next event's first write completes in the header slot
  // itself, where it must not reach the event. Each aim takes a register
  // whose change there alters the frame when one does.
  void jet_limits() {
    static constexpr uint32_t kAddress[4] = {reg::kJetSeed, reg::kPuThreshold, reg::kMetThreshold, reg::kHtThreshold};
    const auto field = [](const zvj::Thresholds& thr, int index) {
      const uint32_t values[4] = {thr.jet_seed, thr.pu_threshold, thr.met_threshold, thr.ht_threshold};
      return values[index];
    };
    const auto with = [&](zvj::Thresholds thr, int index, const zvj::Thresholds& from) {
      uint32_t* fields[4] = {&thr.jet_seed, &thr.pu_threshold, &thr.met_threshold, &thr.ht_threshold};
      *fields[index] = field(from, index);
      return thr;
    };

    const zvj::Tables tables = bench_.registers().tables();
    const zvj::Thresholds initial = bench_.registers().thresholds();
    std::vector<std::pair<zvj::EventIn, zvj::Thresholds>> events;
    for (int event = 0; event < options_.events; ++event) events.push_back(limit_event(event, tables, initial));

    // A register whose change alters the frame, tried in random order
    const auto sharp_register = [&](size_t event, const zvj::Thresholds& other, int skip) -> std::pair<int, bool> {
      const zvj::Thresholds& thr = events[event].second;
      const Frame frame = model_frame(events[event].first, thr).frame;
      std::array<int, 4> order = {0, 1, 2, 3};
      std::shuffle(order.begin(), order.end(), rng_);
      for (int index : order)
        if (index != skip && field(other, index) != field(thr, index) &&
            model_frame(events[event].first, with(thr, index, other)).frame != frame)
          return {index, true};
      return {order[0] != skip ? order[0] : order[1], false};
    };

    uint64_t before_sharp = 0, at_sharp = 0;
    uint64_t next = bench_.cycle() + 2;  // earliest completion of the next write
    int first = -1;                      // register the header slot before has written
    for (size_t event = 0; event < events.size(); ++event) {
      const zvj::Thresholds& thr = events[event].second;
      const bool before_aim = event % 2 == 0 && event > 0;
      const bool at_aim = event % 2 == 1 && event + 1 < events.size();
      const uint64_t writes = first >= 0 ? 3 : 4;
      const uint64_t start = send_at(plan(events[event].first), std::max(cursor_ + random_gap(), next + 2 * writes));

      int last = -1;
      if (before_aim) {
        const auto [index, sharp] = sharp_register(event, events[event - 1].second, first);
        last = index;
        before_sharp += sharp;
      }
      for (int index = 0; index < 4; ++index) {
        if (index == first || index == last) continue;
        bench_.apb_write(next - 1, kAddress[index], field(thr, index));
        next += 2;
      }
      if (last >= 0) {
        bench_.apb_write(start - 2, kAddress[last], field(thr, last));
        bench_.expect_write(start - 1);
      }
      next = start + 1;
      first = -1;
      if (at_aim) {
        const auto [index, sharp] = sharp_register(event, events[event + 1].second, -1);
        first = index;
        at_sharp += sharp;
        bench_.apb_write(start - 1, kAddress[index], field(events[event + 1].second, index));
        bench_.expect_write(start);
        next = start + 2;
      }
    }
    bench_.reach("write_before", before_sharp);
    bench_.reach("write_at", at_sharp);
    std::cout << "zvj_sim: threshold writes changing the frame: " << before_sharp
              << " completing in the cycle before a header slot, " << at_sharp << " in the header slot\n";
  }

  // TIES IN THE JET LIST AND ACROSS THE PHI SEAM

  // Phi positions of one column at least five apart around the ring, from a
  // random start, as many as fit
  std::vector<int> spread_phi() {
    const int count = kNPhi / 5;
    std::vector<int> gaps(count, 5);
    for (int extra = kNPhi - 5 * count; extra > 0; --extra) ++gaps[uniform(rng_, static_cast<uint32_t>(count))];
    std::vector<int> phis;
    int phi = random_lane();
    for (int gap : gaps) {
      phis.push_back(phi);
      phi = (phi + gap) % kNPhi;
    }
    return phis;
  }

  // More lone seeds than the list holds, in columns five apart and filled
  // around the ring, with ET of one value, two adjacent values, or saturated
  void crowded_jets(zvj::EventIn& in, int event) {
    std::vector<std::pair<int, int>> seeds;
    for (int eta = static_cast<int>(uniform(rng_, 0, (kNEta - 1) % 5)); eta < kNEta; eta += 5)
      for (int phi : spread_phi()) seeds.push_back({eta, phi});
    std::shuffle(seeds.begin(), seeds.end(), rng_);
    const size_t keep = uniform(rng_, zvj::kNumJets + 1, static_cast<uint32_t>(seeds.size()));
    seeds.resize(std::max<size_t>(keep, std::min<size_t>(seeds.size(), zvj::kNumJets + 1)));

    const uint32_t value = uniform(rng_, 20, 600);
    const size_t higher = uniform(rng_, 0, zvj::kNumJets - 1);
    for (size_t k = 0; k < seeds.size(); ++k) {
      const auto [eta, phi] = seeds[k];
      switch (event % 3) {
        case 0:
          put_et(in, eta, phi, value);
          break;
        case 1:
          put_et(in, eta, phi, k < higher ? value + 1 : value);
          break;
        default:
          zvj::build_saturated(in, eta, phi, true, uniform(rng_, 2) == 1);
          break;
      }
    }
  }

  // Towers of equal ET on both sides of the phi seam, within a 9 x 9 window
  // of each other, near the first and the last eta column in one event
  void seam_pair(zvj::EventIn& in, bool low) {
    const uint32_t value = uniform(rng_, 20, 600);
    const int first = static_cast<int>(uniform(rng_, 0, 3));
    const int distance = static_cast<int>(uniform(rng_, first + 1, 4));
    const int last = (first - distance + kNPhi) % kNPhi;
    const int eta = low ? static_cast<int>(uniform(rng_, 0, 1)) : kNEta - 1 - static_cast<int>(uniform(rng_, 0, 1));
    const int step = static_cast<int>(uniform(rng_, 0, 4));
    const int other = low ? eta + step : eta - step;
    const bool swap = uniform(rng_, 2) == 1;
    put_et(in, eta, swap ? last : first, value);
    put_et(in, other, swap ? first : last, value);
    if (uniform(rng_, 4) == 0) put_et(in, eta, (first + kNPhi / 2) % kNPhi, value);
  }

  void jet_ties() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = blank();
      if (event % 2) {
        seam_pair(in, true);
        seam_pair(in, false);
      } else {
        crowded_jets(in, event / 2);
      }
      send(plan(in), random_gap());
    }
  }

  // MET AND MHT ON THE AXES AND DIAGONALS

  // Lane that mirrors lane p about the axis or diagonal of the given kind,
  // so that the pair sums to a vector along one of the octant boundaries
  static int mirror_lane(int phi, int kind) {
    const int bases[4] = {kNPhi - 1, kNPhi / 2 - 1, kNPhi / 4 - 1, 3 * kNPhi / 4 - 1};
    return ((bases[kind] - phi) % kNPhi + kNPhi) % kNPhi;
  }

  // Lone towers and their mirror images, at least five towers from every
  // other deposit so each makes a jet of its own ET. Low towers below
  // JET_SEED are mirrored as well in every other event. The CORDIC input
  // is the sum shifted down by 8 bits, rounding towards minus infinity, so
  // X = -Y stays on its diagonal only for lane sums that are multiples of
  // 256. That mirror takes such towers and no low ones.
  void mirrored_event(zvj::EventIn& in, int kind, bool low) {
    std::vector<std::pair<int, int>> placed;
    const auto apart = [&](int eta, int phi) {
      for (const auto& [e, p] : placed)
        if (std::abs(e - eta) <= 4 && phi_distance(p, phi) <= 4) return false;
      return true;
    };
    const int pairs = static_cast<int>(uniform(rng_, 1, 3));
    for (int pair = 0, tries = 0; pair < pairs && tries < 200; ++tries) {
      const int phi = random_lane();
      const int mirror = mirror_lane(phi, kind);
      const int eta = random_eta();
      const int other = low ? eta : random_eta();
      if (!apart(eta, phi)) continue;
      placed.push_back({eta, phi});
      if (!apart(other, mirror)) {
        placed.pop_back();
        continue;
      }
      placed.push_back({other, mirror});
      const uint32_t value = kind == 3 ? 256 * uniform(rng_, 1, 3) : uniform(rng_, 40, 1000);
      put_et(in, eta, phi, value);
      put_et(in, other, mirror, value);
      ++pair;
    }
    if (!low || kind == 3) return;
    for (int phi = 0; phi < kNPhi; ++phi) {
      const int mirror = mirror_lane(phi, kind);
      if (mirror < phi) continue;
      for (int eta = 0; eta < kNEta; ++eta) {
        if (in.at(eta, phi) || in.at(eta, mirror) || uniform(rng_, 3)) continue;
        const uint32_t value = uniform(rng_, 1, 9);
        put_et(in, eta, phi, value);
        put_et(in, eta, mirror, value);
      }
    }
  }

  // In turn the four mirror kinds, an event whose sums cancel exactly (empty,
  // opposite lanes or lanes a third of a turn apart), a saturated half ring
  // along an axis, the largest MET the grid can make, and saturated jets in
  // every fifth column on two or three lanes five apart (five lanes at 72
  // phi), an MHT several times larger
  void met_axes() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = blank();
      const int kind = event % 7;
      if (kind == 6) {
        const int phi = random_lane();
        const int lanes = kNPhi >= 72 ? 5 : static_cast<int>(uniform(rng_, 2, 3));
        for (int eta = 0; eta < kNEta; eta += 5)
          for (int lane = 0; lane < lanes; ++lane) zvj::build_saturated(in, eta, (phi + 5 * lane) % kNPhi, true, true);
        send(plan(in), random_gap());
        continue;
      }
      if (kind < 4) {
        mirrored_event(in, kind, event / 7 % 2 == 1);
      } else if (kind == 4) {
        const int spokes = event / 7 % 3 == 0 ? 0 : event / 7 % 3 == 1 ? 2 : 3;
        const int phi = random_lane();
        const uint32_t value = uniform(rng_, 40, 1000);
        for (int spoke = 0; spoke < spokes; ++spoke) {
          const int lane = (phi + spoke * kNPhi / spokes) % kNPhi;
          for (int eta = 0; eta < kNEta; eta += 5) put_et(in, eta, lane, value);
        }
      } else {
        const int first = (event / 7 % 4) * kNPhi / 4;
        for (int lane = first; lane < first + kNPhi / 2; ++lane)
          for (int eta = 0; eta < kNEta; ++eta) zvj::build_saturated(in, eta, lane % kNPhi, true, true);
      }
      send(plan(in), random_gap());
    }
  }

  // ISOLATION

  // Seeds sit above every ring tower, so ring energy never forms a cluster of
  // its own unless it is saturated.
  static constexpr uint32_t kIsoEgSeed = 12;
  static constexpr uint32_t kIsoTauSeed = 24;
  static constexpr uint32_t kRingEmMax = kIsoEgSeed - 1;
  static constexpr uint32_t kRingEtMax = kIsoTauSeed - 1;
  static constexpr uint32_t kCoreRawMax = zvj::kRawMax - 1;
  static constexpr int kIsoSpacing = 9;  // 9 x 9 windows of two candidates never meet
  static constexpr int kHotBin = 16;     // unsaturated core of ET 256 or more

  enum class Saturation { kNone, kCentre, kNeighbour, kRing };

  struct Candidate {
    int eta;
    int phi;
  };

  using Offset = std::pair<int, int>;  // eta, phi

  // Every ring offset of one radius, walked in a shuffled order so that a run
  // covers all of them.
  struct RingOffsets {
    std::vector<Offset> list;
    size_t next = 0;
    std::set<Offset> placed;  // inside the grid at least once
  };

  RingOffsets ring_offsets(int radius) {
    RingOffsets offsets;
    for (int d_eta = -radius; d_eta <= radius; ++d_eta)
      for (int d_phi = -radius; d_phi <= radius; ++d_phi)
        if (std::abs(d_eta) > 1 || std::abs(d_phi) > 1) offsets.list.push_back({d_eta, d_phi});
    for (size_t index = offsets.list.size() - 1; index > 0; --index)
      std::swap(offsets.list[index], offsets.list[uniform(rng_, static_cast<uint32_t>(index + 1))]);
    return offsets;
  }

  static int sign(int value) { return (value > 0) - (value < 0); }

  static int phi_distance(int a, int b) {
    const int forward = ((a - b) % kNPhi + kNPhi) % kNPhi;
    return std::min(forward, kNPhi - forward);
  }

  static bool inside(int eta) { return eta >= 0 && eta < kNEta; }

  static void put_tower(zvj::EventIn& in, int eta, int phi, uint32_t em, uint32_t had) {
    if (inside(eta)) zvj::set_tower(in, eta, (phi % kNPhi + kNPhi) % kNPhi, em, had);
  }

  bool isolation_position(const std::vector<Candidate>& placed, Candidate& candidate) {
    for (int attempt = 0; attempt < 40; ++attempt) {
      candidate = {random_eta(), random_lane()};
      const uint32_t where = uniform(rng_, 4);
      if (where == 0) {
        const int depth = static_cast<int>(uniform(rng_, 0, 2));
        candidate.eta = uniform(rng_, 2) ? depth : kNEta - 1 - depth;
      } else if (where == 1) {
        candidate.phi = (kNPhi - 3 + static_cast<int>(uniform(rng_, 0, 5))) % kNPhi;
      }
      bool clear = true;
      for (const Candidate& other : placed)
        if (std::abs(candidate.eta - other.eta) < kIsoSpacing && phi_distance(candidate.phi, other.phi) < kIsoSpacing)
          clear = false;
      if (clear) return true;
    }
    return false;
  }

  // A free ET bin in the candidate's eta bin, shared by both kinds because
  // most candidates make an e/gamma and a tau cluster.
  int isolation_bin(std::array<uint32_t, 8>& used, int eta, bool tau) {
    uint32_t& cells = used[eta * 8 / kNEta];
    std::vector<int> free;
    for (int bin = tau ? 1 : 0; bin < 16; ++bin)
      if (!((cells >> bin) & 1)) free.push_back(bin);
    const int bin = free.empty() ? static_cast<int>(uniform(rng_, tau ? 1 : 0, 15))
                                 : free[uniform(rng_, static_cast<uint32_t>(free.size()))];
    cells |= 1u << bin;
    return bin;
  }

  // Two or three towers of 100 to 500 in the 3 x 3, none saturated. The
  // centre leads every neighbour by 8 in ET, so it stays the seed of its
  // kind after the EM and hadronic split.
  void place_hot_core(zvj::EventIn& in, const Candidate& at, bool tau) {
    std::vector<Offset> around;
    for (int d_eta = -1; d_eta <= 1; ++d_eta)
      for (int d_phi = -1; d_phi <= 1; ++d_phi)
        if ((d_eta || d_phi) && inside(at.eta + d_eta)) around.push_back({d_eta, d_phi});
    const uint32_t centre = uniform(rng_, 200, 500);
    const uint32_t neighbours = uniform(rng_, 1, 2);
    for (uint32_t k = 0; k <= neighbours; ++k) {
      Offset offset{0, 0};
      uint32_t et = centre;
      if (k > 0) {
        const uint32_t pick = uniform(rng_, static_cast<uint32_t>(around.size()));
        offset = around[pick];
        around.erase(around.begin() + pick);
        et = uniform(rng_, 100, centre - 8);
      }
      const uint32_t em = tau ? uniform(rng_, 0, et / 4) : et - uniform(rng_, 0, 3);
      put_tower(in, at.eta + offset.first, at.phi + offset.second, em, et - em);
    }
  }

  // Narrow EM deposit (e/gamma) or hadronic deposit (tau) with an optional
  // core neighbour, and ring energy in one quadrant only.
  void place_candidate(zvj::EventIn& in, const Candidate& at, bool tau, int bin, Saturation saturation) {
    if (bin == kHotBin)
      place_hot_core(in, at, tau);
    else
      place_core(in, at, tau, bin, saturation);
    place_ring(in, at, tau, saturation);
  }

  void place_core(zvj::EventIn& in, const Candidate& at, bool tau, int bin, Saturation saturation) {
    const uint32_t seed = tau ? kIsoTauSeed : kIsoEgSeed;
    const uint32_t total = uniform(rng_, std::max<uint32_t>(16 * bin, seed), bin == 15 ? 600 : 16 * bin + 15);
    const uint32_t least = total > kCoreRawMax ? total - kCoreRawMax : 0;
    const uint32_t most = std::min((total - 1) / 2, total - seed);
    const uint32_t neighbour = least == 0 && uniform(rng_, 2) ? 0 : uniform(rng_, least, std::max(least, most));
    const uint32_t centre = total - neighbour;
    uint32_t centre_em = centre;
    uint32_t centre_had = uniform(rng_, 0, 3);
    uint32_t neighbour_em = neighbour;
    uint32_t neighbour_had = 0;
    if (tau) {
      centre_em = uniform(rng_, 0, centre / 4);
      centre_had = centre - centre_em;
      neighbour_em = neighbour * centre_em / centre;
      neighbour_had = neighbour - neighbour_em;
    }

    Offset beside;
    do {
      beside = {static_cast<int>(uniform(rng_, 3)) - 1, static_cast<int>(uniform(rng_, 3)) - 1};
    } while ((beside.first == 0 && beside.second == 0) || !inside(at.eta + beside.first));

    if (saturation == Saturation::kCentre && tau) {
      centre_had = zvj::kRawMax;
    } else if (saturation == Saturation::kCentre) {
      centre_em = zvj::kRawMax;
    } else if (saturation == Saturation::kNeighbour) {
      // The neighbour saturates in the other part. A tau centre must then
      // stay ahead of the neighbour's 511 of ET to remain the seed.
      if (tau) {
        centre_em = 100;
        centre_had = 450;
        neighbour_em = zvj::kRawMax;
        neighbour_had = 0;
      } else {
        neighbour_had = zvj::kRawMax;
      }
    }
    put_tower(in, at.eta, at.phi, centre_em, centre_had);
    if (neighbour_em || neighbour_had)
      put_tower(in, at.eta + beside.first, at.phi + beside.second, neighbour_em, neighbour_had);
  }

  void place_ring(zvj::EventIn& in, const Candidate& at, bool tau, Saturation saturation) {
    RingOffsets& offsets = tau ? tau_ring_ : eg_ring_;
    // An offset that falls off the grid is tried again on the next candidate
    const Offset first = offsets.list[offsets.next % offsets.list.size()];
    if (inside(at.eta + first.first)) ++offsets.next;
    std::vector<Offset> ring = {first};
    std::vector<Offset> quadrant;
    for (const Offset& offset : offsets.list)
      if (offset != first && sign(offset.first) == sign(first.first) && sign(offset.second) == sign(first.second))
        quadrant.push_back(offset);
    for (uint32_t extra = uniform(rng_, 0, 3); extra > 0 && !quadrant.empty(); --extra) {
      const uint32_t pick = uniform(rng_, static_cast<uint32_t>(quadrant.size()));
      ring.push_back(quadrant[pick]);
      quadrant.erase(quadrant.begin() + pick);
    }

    std::vector<Offset> placed;
    for (const Offset& offset : ring) {
      if (!inside(at.eta + offset.first)) continue;
      const uint32_t et = uniform(rng_, 1, kRingEtMax);
      const uint32_t em = uniform(rng_, 0, std::min(et, kRingEmMax));
      put_tower(in, at.eta + offset.first, at.phi + offset.second, em, et - em);
      placed.push_back(offset);
      offsets.placed.insert(offset);
    }
    if (saturation == Saturation::kRing && !placed.empty()) {
      const Offset hot = placed[uniform(rng_, static_cast<uint32_t>(placed.size()))];
      const uint32_t part = uniform(rng_, 3);
      zvj::build_saturated(in, at.eta + hot.first, (at.phi + hot.second + kNPhi) % kNPhi, part != 1, part != 0);
    }
  }

  zvj::EventIn isolation_event(int event) {
    zvj::EventIn in = blank();

    // Low background below every seed
    if (event % 2)
      for (int eta = 0; eta < kNEta; ++eta)
        for (int phi = 0; phi < kNPhi; ++phi)
          if (uniform(rng_, 8) == 0) zvj::set_tower(in, eta, phi, uniform(rng_, 0, 2), uniform(rng_, 0, 2));

    const int wanted = kNEta >= 32 ? static_cast<int>(uniform(rng_, 5, 8)) : static_cast<int>(uniform(rng_, 2, 4));
    std::vector<Candidate> placed;
    std::array<uint32_t, 8> used{};
    for (int index = 0; index < wanted; ++index) {
      Candidate candidate{};
      if (!isolation_position(placed, candidate)) break;
      placed.push_back(candidate);
      const bool tau = (event + index) % 2;

      // Every fourth event has no saturated tower
      Saturation saturation = Saturation::kNone;
      switch (event % 4 == 3 ? 8 : uniform(rng_, 8)) {
        case 0:
          saturation = Saturation::kCentre;
          break;
        case 1:
          saturation = Saturation::kNeighbour;
          break;
        case 2:
        case 3:
          saturation = Saturation::kRing;
          break;
        default:
          break;
      }

      // A saturated core puts the cluster in ET bin 15 whatever its energy.
      // Every third event leads with a hot core, which must not saturate.
      const bool hot = index == 0 && event % 3 == 1;
      if (hot && saturation != Saturation::kRing) saturation = Saturation::kNone;
      int bin = 0;
      if (hot) {
        used[candidate.eta * 8 / kNEta] |= 1u << 15;
        bin = kHotBin;
      } else if (saturation == Saturation::kCentre || saturation == Saturation::kNeighbour) {
        used[candidate.eta * 8 / kNEta] |= 1u << 15;
        bin = static_cast<int>(uniform(rng_, 2, 14));
      } else {
        bin = isolation_bin(used, candidate.eta, tau);
      }
      place_candidate(in, candidate, tau, bin, saturation);
    }
    return in;
  }

  // One table entry per cell, one below, at or one above the isolation of the
  // leading sent cluster of that cell. A saturated isolation has no entry
  // above it and is mostly given the one below.
  void place_limits(const std::vector<zvj::Cluster>& clusters, uint32_t table) {
    std::set<uint32_t> cells;
    for (const zvj::Cluster& cluster : clusters) {
      const uint32_t eta_bin = static_cast<uint32_t>(cluster.eta * 8 / kNEta);
      const uint32_t cell = 16 * eta_bin + std::min<uint32_t>(cluster.et >> 4, 15);
      if (!cells.insert(cell).second) continue;
      uint32_t limit = cluster.isolation;
      switch (cluster.isolation == zvj::kIsoMax ? uniform(rng_, 3) % 2 : uniform(rng_, 3)) {
        case 0:
          limit -= cluster.isolation > 0 ? 1 : 0;
          break;
        case 2:
          ++limit;
          break;
        default:
          break;
      }
      bench_.apb_write(bench_.cycle(), table + 4 * cell, limit);
    }
  }

  // One event at a time. The clusters of each event are found by the model
  // with the registers it will see, then the tables are written around them
  // with ENABLE clear.
  void isolation() {
    bench_.require("isolation");
    eg_ring_ = ring_offsets(3);
    tau_ring_ = ring_offsets(4);
    bench_.apb_write(bench_.cycle(), reg::kEgSeed, kIsoEgSeed);
    bench_.apb_write(bench_.cycle(), reg::kTauSeed, kIsoTauSeed);
    for (int event = 0; event < options_.events; ++event) {
      settle();
      zvj::EventIn in = isolation_event(event);
      in.thr = bench_.registers().thresholds();
      in.tab = bench_.registers().tables();
      const zvj::EventOut out = zvj::run_event(in);

      bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
      place_limits(out.eg, reg::kEgIsoLut);
      place_limits(out.tau, reg::kTauIsoLut);
      bench_.apb_write(bench_.cycle(), reg::kCtrl, 1);
      settle();
      send(plan(in));
    }
    std::cout << "zvj_sim: ring offsets with energy: e/gamma " << eg_ring_.placed.size() << " of "
              << eg_ring_.list.size() << ", tau " << tau_ring_.placed.size() << " of " << tau_ring_.list.size() << "\n";
  }

  // ISOLATION TABLE ENTRIES

  // A deposit makes one e/gamma and one tau cluster on the same centre and in
  // the same ET bin, each aimed at one outcome of its entry. Ring towers stay
  // below both seeds, so they never form a cluster of their own.
  static constexpr uint32_t kEntryEgSeed = 4;
  static constexpr uint32_t kEntryTauSeed = 8;
  static constexpr uint32_t kEntryRingEmMax = kEntryEgSeed - 1;
  static constexpr uint32_t kEntryRingEtMax = kEntryTauSeed - 1;
  static constexpr uint32_t kEntryOffsetMax = 8;  // isolation beyond the entry, in a quarter of the clusters
  static constexpr uint32_t kEntryHadMax = 400;   // core hadronic ET, all of it in the centre
  static constexpr int kEntryBandWidth = 9;       // 9 x 9 windows of two deposits never meet

  struct EntryDeposit {
    int eta_bin;
    int et_bin;
    bool clamped;                  // ET 256 to 1022, which reaches ET bin 15 by the clamp
    std::array<bool, 2> isolated;  // e/gamma, tau
  };

  // Every entry twice, with opposite outcomes for each kind, and two
  // clamped deposits per eta bin
  std::vector<EntryDeposit> entry_round() {
    std::vector<EntryDeposit> round;
    for (int eta_bin = 0; eta_bin < 8; ++eta_bin) {
      for (int et_bin = 0; et_bin < 16; ++et_bin) {
        const std::array<bool, 2> outcome = {uniform(rng_, 2) == 1, uniform(rng_, 2) == 1};
        round.push_back({eta_bin, et_bin, false, outcome});
        round.push_back({eta_bin, et_bin, false, {!outcome[0], !outcome[1]}});
      }
      const std::array<bool, 2> outcome = {uniform(rng_, 2) == 1, uniform(rng_, 2) == 1};
      round.push_back({eta_bin, 15, true, outcome});
      round.push_back({eta_bin, 15, true, {!outcome[0], !outcome[1]}});
    }
    for (size_t index = round.size() - 1; index > 0; --index)
      std::swap(round[index], round[uniform(rng_, static_cast<uint32_t>(index + 1))]);
    return round;
  }

  // Ring offsets of Chebyshev distance first to last that fall inside the grid
  static std::vector<Offset> ring_inside(int eta, int first, int last) {
    std::vector<Offset> ring;
    for (int d_eta = -last; d_eta <= last; ++d_eta)
      for (int d_phi = -last; d_phi <= last; ++d_phi)
        if (std::max(std::abs(d_eta), std::abs(d_phi)) >= first && inside(eta + d_eta)) ring.push_back({d_eta, d_phi});
    return ring;
  }

  // Spreads an ET total over the ring towers, at most kEntryRingEtMax each
  void fill_ring(zvj::EventIn& in, int eta, int phi, const std::vector<Offset>& ring, uint32_t total) {
    std::vector<uint32_t> et(ring.size(), 0);
    while (total > 0) {
      const uint32_t pick = uniform(rng_, static_cast<uint32_t>(ring.size()));
      if (et[pick] == kEntryRingEtMax) continue;
      const uint32_t add = uniform(rng_, 1, std::min(kEntryRingEtMax - et[pick], total));
      et[pick] += add;
      total -= add;
    }
    for (size_t index = 0; index < ring.size(); ++index) {
      if (!et[index]) continue;
      const uint32_t em = uniform(rng_, 0, std::min(et[index], kEntryRingEmMax));
      put_tower(in, eta + ring[index].first, phi + ring[index].second, em, et[index] - em);
    }
  }

  // EM in the centre and up to eight core neighbours, each neighbour below
  // the centre, and the hadronic part in the centre only, so the centre
  // leads the core in EM and in ET.
  void place_entry_core(zvj::EventIn& in, int eta, int phi, uint32_t em_total, uint32_t had) {
    std::vector<Offset> around;
    for (int d_eta = -1; d_eta <= 1; ++d_eta)
      for (int d_phi = -1; d_phi <= 1; ++d_phi)
        if ((d_eta || d_phi) && inside(eta + d_eta)) around.push_back({d_eta, d_phi});
    for (size_t index = around.size() - 1; index > 0; --index)
      std::swap(around[index], around[uniform(rng_, static_cast<uint32_t>(index + 1))]);

    // More neighbours are taken until the centre can stay below saturation
    const uint32_t seed_floor = std::max(kEntryEgSeed, kEntryTauSeed > had ? kEntryTauSeed - had : 0u);
    const uint32_t most = std::min(em_total, zvj::kRawMax - 1);
    const auto least = [&](uint32_t neighbours) {
      return std::max(seed_floor, (em_total + neighbours) / (neighbours + 1) + (neighbours ? 1 : 0));
    };
    uint32_t count = uniform(rng_, 0, static_cast<uint32_t>(around.size()));
    while (count < around.size() && least(count) > most) ++count;
    const uint32_t centre = uniform(rng_, least(count), std::max(least(count), most));
    put_tower(in, eta, phi, centre, had);

    std::vector<uint32_t> share(count, 0);
    for (uint32_t rest = em_total - std::min(centre, em_total); rest > 0;) {
      const uint32_t pick = uniform(rng_, count);
      if (share[pick] == centre - 1) continue;
      const uint32_t add = uniform(rng_, 1, std::min(centre - 1 - share[pick], rest));
      share[pick] += add;
      rest -= add;
    }
    for (uint32_t index = 0; index < count; ++index)
      if (share[index]) put_tower(in, eta + around[index].first, phi + around[index].second, share[index], 0);
  }

  static uint32_t entry_target(uint32_t limit, bool isolated, uint32_t offset) {
    return isolated ? limit - std::min(limit, offset) : limit + 1 + offset;
  }

  // Places the deposit in a column of its eta bin whose rings can hold both
  // isolation targets. Returns false when none can.
  bool place_entry_deposit(zvj::EventIn& in, const EntryDeposit& deposit, int phi, const zvj::Tables& tables) {
    const uint32_t eg_limit = tables.eg_iso_lut[deposit.eta_bin][deposit.et_bin];
    const uint32_t tau_limit = tables.tau_iso_lut[deposit.eta_bin][deposit.et_bin];
    std::array<uint32_t, 2> offset{};
    for (uint32_t& value : offset) value = uniform(rng_, 4) == 0 ? uniform(rng_, 1, kEntryOffsetMax) : 0;

    std::vector<int> columns;
    for (int eta = 0; eta < kNEta; ++eta)
      if (eta * 8 / kNEta == deposit.eta_bin) columns.push_back(eta);
    for (size_t index = columns.size() - 1; index > 0; --index)
      std::swap(columns[index], columns[uniform(rng_, static_cast<uint32_t>(index + 1))]);

    // The tau ring holds the e/gamma ring, so the tau target cannot lie below
    // the e/gamma target. Offsets are dropped before the deposit is.
    for (int attempt = 0; attempt < 2; ++attempt, offset = {}) {
      const uint32_t eg_target = entry_target(eg_limit, deposit.isolated[0], offset[0]);
      const uint32_t tau_target = entry_target(tau_limit, deposit.isolated[1], offset[1]);
      if (tau_target < eg_target) continue;
      for (int eta : columns) {
        const std::vector<Offset> eg_ring = ring_inside(eta, 2, 3);
        const std::vector<Offset> outer_ring = ring_inside(eta, 4, 4);
        if (eg_target > kEntryRingEtMax * eg_ring.size() ||
            tau_target - eg_target > kEntryRingEtMax * outer_ring.size())
          continue;

        uint32_t low = 16 * static_cast<uint32_t>(deposit.et_bin);
        uint32_t high = low + 15;
        if (deposit.clamped) {
          low = 256;
          high = zvj::kClusterEtMax - 1;
        }
        uint32_t tau_et = uniform(rng_, std::max(low, kEntryTauSeed), high);
        uint32_t eg_et =
            uniform(rng_, std::max({low, kEntryEgSeed, tau_et > kEntryHadMax ? tau_et - kEntryHadMax : 0u}), tau_et);
        if (entry_edges_ && !deposit.clamped) {
          // Both clusters on the first or last ET of their bin
          tau_et = uniform(rng_, 2) || low < kEntryTauSeed ? high : low;
          eg_et = uniform(rng_, 2) && low >= kEntryEgSeed ? low : tau_et;
        }
        place_entry_core(in, eta, phi, eg_et, tau_et - eg_et);
        fill_ring(in, eta, phi, eg_ring, eg_target);
        fill_ring(in, eta, phi, outer_ring, tau_target - eg_target);
        return true;
      }
    }
    return false;
  }

  // Deposits in phi bands one 9 x 9 window wide or wider, no more than the
  // eight clusters of each kind that a frame sends. The bands start at a
  // random phi, so windows also cross the phi seam.
  void isolation_entries() {
    bench_.apb_write(bench_.cycle(), reg::kEgSeed, kEntryEgSeed);
    bench_.apb_write(bench_.cycle(), reg::kTauSeed, kEntryTauSeed);
    settle();
    const zvj::Tables tables = bench_.registers().tables();

    const int bands = std::min(std::min(zvj::kNumEg, zvj::kNumTau), kNPhi / kEntryBandWidth);
    const int spacing = kNPhi / bands;
    std::vector<EntryDeposit> queue;
    uint64_t placed = 0;
    uint64_t refused = 0;
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = blank();
      const int start = static_cast<int>(uniform(rng_, static_cast<uint32_t>(spacing)));
      for (int band = 0; band < bands; ++band) {
        if (queue.empty()) queue = entry_round();
        const EntryDeposit deposit = queue.back();
        queue.pop_back();
        if (place_entry_deposit(in, deposit, (start + band * spacing) % kNPhi, tables))
          ++placed;
        else
          ++refused;
      }
      send(plan(in), random_gap());
    }
    std::cout << "zvj_sim: isolation entries: " << placed << " deposits in " << bands << " phi bands of " << spacing
              << ", " << refused << " with no room for their isolation\n";
  }

  // As isolation_entries, with every cluster below ET 256 on the first or
  // last ET of its bin
  void isolation_edges() {
    entry_edges_ = true;
    isolation_entries();
  }

  void gaps() {
    for (int event = 0; event < options_.events; ++event) {
      const uint64_t gap = random_gap();
      if (gap > 2) {
        for (int k = 0; k < 4; ++k) bench_.traffic().garbage(cursor_ + 1, gap - 2, random_lane());
        const uint64_t cycle = cursor_ + 1 + uniform(rng_, static_cast<uint32_t>(gap - 2));
        for (int lane = 0; lane < kNPhi / 2; ++lane)
          bench_.traffic().set(cycle, (lane * 2 + event % 2) % kNPhi, true, header_word(bx_));
      }
      // Every ninth frame starts in the trailer slot of the one before. It
      // must not open there, so it is lost and the earlier trailers fail.
      if (event % 9 == 8)
        send_at(plan(random_event()), cursor_ - 1);
      else
        send(plan(random_event()), gap);
    }
  }

  void thresholds() {
    for (int event = 0; event < options_.events; ++event) {
      const uint64_t start = send(plan(random_event()), event % 5 == 4 ? random_gap() : 0);
      const uint64_t write = start + uniform(rng_, 1, kSlots);
      bench_.apb_write(write, reg::kJetSeed, uniform(rng_, 0, 60));
      bench_.apb_write(write, reg::kEgSeed, uniform(rng_, 0, 40));
      bench_.apb_write(write, reg::kTauSeed, uniform(rng_, 0, 60));
      bench_.apb_write(write, reg::kPuThreshold, uniform(rng_, 0, 40));
      bench_.apb_write(write, reg::kMetThreshold, uniform(rng_, 0, 20));
      bench_.apb_write(write, reg::kHtThreshold, uniform(rng_, 0, 300), event % 3 ? 0xF : 0x1);

      // Now and then ENABLE is cleared for a few cycles. The next frame is
      // dropped when this covers its header.
      if (event % 7 == 6) {
        const uint64_t clear = start + kSlots - uniform(rng_, 0, 3);
        bench_.apb_write(clear, reg::kCtrl, 0);
        bench_.apb_write(clear + uniform(rng_, 0, 2), reg::kCtrl, 1);
      }
    }
  }

  void reset() {
    const int third = std::max(options_.events / 3, 2);

    // Reset while one frame leaves and the next is in flight
    uint64_t start = 0;
    for (int event = 0; event < third; ++event) start = send(plan(random_event()));
    uint64_t begin = start + 39;
    bench_.reset_at(begin, 4);
    bench_.apb_write(begin + 3, reg::kJetSeed, uniform(rng_, 5, 40));
    send_at(plan(random_event()), begin + 4);
    for (int event = 1; event < third; ++event) send(plan(random_event()), random_gap());

    // Long reset in an idle gap, read in the first cycle after it. An L1A in
    // the reset is ignored, and one after it finds the ring empty.
    begin = cursor_ + 20;
    bench_.reset_at(begin, 30);
    bench_.apb_read(begin + 29, reg::kJetSeed);
    bench_.l1a(begin + 10, bx_);
    bench_.l1a(begin + 40, bx_);
    send_at(plan(random_event()), begin + 30);
    for (int event = 1; event < third; ++event) send(plan(random_event()), random_gap());

    settle();
    bench_.audit();
    cursor_ = bench_.cycle();

    // One-cycle reset early in a frame
    start = send(plan(random_event()));
    bench_.reset_at(start + 5, 1);
    send_at(plan(random_event()), start + 6);
    for (int event = 1; event < third; ++event) send(plan(random_event()), random_gap());
  }

  // Short resets at every cycle from the header slot of a frame to its last
  // beat, stepping the offset by a stride prime to the span, so each offset is
  // met once in the first span resets. Frames follow the one opened right after
  // a reset until its last beat has passed, so the next reset never cuts it.
  void reset_sweep() {
    const int span = kTrailerSlot + kSpecLatency + 1;
    const int resets = std::max(options_.events, span);
    int stride = static_cast<int>(uniform(rng_, 1, span - 1));
    while (std::gcd(stride, span) != 1) ++stride;
    int offset = static_cast<int>(uniform(rng_, span));

    send(plan(rich_event()));
    for (int index = 0; index < resets; ++index) {
      const uint64_t start = send(plan(rich_event()), short_gap());
      const uint32_t draw = uniform(rng_, 10);
      const uint64_t cycles = draw < 7 ? 1 : draw < 9 ? 2 : 3;
      bench_.reset_at(start + offset, cycles);
      const uint64_t reopen = send_at(plan(rich_event()), start + offset + cycles);
      while (cursor_ <= reopen + span) send(plan(rich_event()), short_gap());
      if (uniform(rng_, 2)) send(plan(rich_event()), short_gap());

      if (index + 1 < span)
        offset = (offset + stride) % span;
      else
        offset = static_cast<int>(uniform(rng_, span));
    }
  }

  uint32_t short_gap() { return uniform(rng_, 4) ? 0 : uniform(rng_, 1, 5); }

  // Events with jets, e/gamma and tau clusters and nonzero sums under the
  // reset thresholds and tables, drawn again when the model finds one missing
  zvj::EventIn rich_event() {
    zvj::EventIn in = random_event();
    for (int draw = 0; draw < 16; ++draw) {
      const zvj::EventOut out = zvj::run_event(in);
      const zvj::Sums& sums = out.sums;
      if (!out.jets.empty() && !out.eg.empty() && !out.tau.empty() && sums.et_total && sums.ht && sums.met && sums.mht)
        break;
      in = random_event();
    }
    return in;
  }

  void write_random_tables(uint64_t cycle) {
    for (int eta = 0; eta < kNEta; ++eta)
      bench_.apb_write(cycle, reg::kGain + 4 * eta, uniform(rng_, 0x200, 0x800) | (uniform(rng_, 0x200, 0x800) << 16));
    for (int word = 0; word < 2 * kNPhi; ++word) {
      uint32_t mask = 0;
      for (int k = 0; k < 2; ++k) mask |= 1u << uniform(rng_, 32);
      if (32 * (word % 2) < kNEta) bench_.apb_write(cycle, reg::kTowerMask + 4 * word, mask);
    }
    for (int index = 0; index < 128; ++index) {
      bench_.apb_write(cycle, reg::kEgIsoLut + 4 * index, uniform(rng_, 0, 200));
      bench_.apb_write(cycle, reg::kTauIsoLut + 4 * index, uniform(rng_, 0, 400));
    }
  }

  void load_random_tables() {
    settle();
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
    write_random_tables(0);
    bench_.apb_write(0, reg::kCtrl, 1);
    settle();
  }

  void tables() {
    const int rounds = 3;
    for (int round = 0; round < rounds; ++round) {
      load_random_tables();
      for (int event = 0; event < options_.events / rounds; ++event) send(plan(random_event()), random_gap());
    }
  }

  // ENABLE is cleared during the last frame of each batch, and the first
  // table write completes in the cycle after that frame's last beat.
  void tables_early() {
    const int rounds = 3;
    const int batch = std::max(options_.events / (rounds + 1), 1);
    for (int round = 0; round <= rounds; ++round) {
      uint64_t start = 0;
      for (int event = 0; event < batch; ++event) start = send(plan(random_event()), random_gap());
      if (round == rounds) break;
      bench_.apb_write(start + 1, reg::kCtrl, 0);

      const uint64_t limit = start + kTrailerSlot + kLatencyLimit + 1;
      while (!bench_.last_beat_now() && bench_.cycle() < limit) bench_.run_to(bench_.cycle() + 1);
      if (!bench_.last_beat_now())
        bench_.fail("no last beat of the frame with slot 0 in cycle " + std::to_string(start) + " by cycle " +
                    std::to_string(limit));
      const uint64_t now = bench_.cycle();
      bench_.expect_table_write(now + 1);
      write_random_tables(now);
      bench_.apb_write(now, reg::kCtrl, 1);
      settle();
    }
  }

  // TABLE WRITES WHILE FRAMES FLOW

  struct LiveWrite {
    uint32_t address;
    uint32_t value;
    int eta;  // of the column, or of the cluster's centre
  };

  // A gain far from the old one, for EM and hadronic alike
  uint32_t far_gain(uint32_t old) {
    uint32_t value = 0;
    for (int shift : {0, 16}) {
      const uint32_t gain = (old >> shift) & 0xFFF;
      value |= (gain >= 0x600 ? uniform(rng_, 0x100, 0x300) : uniform(rng_, 0x900, 0xC00)) << shift;
    }
    return value;
  }

  // A calibration write whose column changes the event's frame, found by
  // running the model with the old and the new word
  std::optional<LiveWrite> calibration_write(const zvj::EventIn& in, TableKind kind, const RegModel& planned,
                                             const Frame& frame) {
    for (int attempt = 0; attempt < 16; ++attempt) {
      LiveWrite write{0, 0, random_eta()};
      if (kind == TableKind::kGain) {
        write.address = reg::kGain + 4 * static_cast<uint32_t>(write.eta);
        write.value = far_gain(*planned.expect(false, write.address).rdata);
      } else {
        const int lane = random_lane();
        if (!(in.at(write.eta, lane) & 0x3FFFF)) continue;
        write.address = reg::kTowerMask + 8 * static_cast<uint32_t>(lane) + 4 * static_cast<uint32_t>(write.eta / 32);
        write.value = *planned.expect(false, write.address).rdata ^ (1u << (write.eta % 32));
      }
      zvj::EventIn changed = in;
      put_table_word(changed.tab, write.address, write.value);
      if (zvj::run_event(changed).frame != frame) return write;
    }
    return std::nullopt;
  }

  // An isolation limit moved to the other side of a sent cluster's isolation
  std::optional<LiveWrite> isolation_write(const zvj::EventOut& out, TableKind kind, const RegModel& planned) {
    const bool tau = kind == TableKind::kTauIso;
    std::vector<zvj::Cluster> clusters;
    for (const zvj::Cluster& cluster : tau ? out.tau : out.eg)
      if (cluster.isolation > 0) clusters.push_back(cluster);
    if (clusters.empty()) return std::nullopt;
    const zvj::Cluster& cluster = clusters[uniform(rng_, static_cast<uint32_t>(clusters.size()))];
    const uint32_t cell = static_cast<uint32_t>(16 * (cluster.eta * 8 / kNEta)) + std::min<uint32_t>(cluster.et >> 4, 15);
    LiveWrite write{(tau ? reg::kTauIsoLut : reg::kEgIsoLut) + 4 * cell, 0, cluster.eta};
    const uint32_t limit = *planned.expect(false, write.address).rdata;
    write.value = cluster.isolation <= limit ? cluster.isolation - 1 : cluster.isolation;
    return write;
  }

  // One table write per event with ENABLE set, the tables and the offsets
  // from the boundary taken in turn. A write completes one cycle before, in
  // or one cycle after the cycle that makes the chosen column or cluster its
  // first user. Each event sees every write planned for the events before it
  // from its first column on, so it is planned with those tables. Writes
  // whose APB transfers would overlap take another column or cluster.
  void tables_live() {
    RegModel planned = bench_.registers();
    std::set<uint64_t> setups;
    std::vector<std::pair<uint64_t, LiveWrite>> writes;
    int skipped = 0;
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = random_event();
      in.thr = planned.thresholds();
      in.tab = planned.tables();
      const zvj::EventOut out = zvj::run_event(in);
      const uint64_t start = send(plan(in), random_gap());
      const TableKind kind = static_cast<TableKind>(event % kTableKinds);
      const int offset = (event / kTableKinds) % 3 - 1;

      std::optional<LiveWrite> write;
      uint64_t setup = 0;
      for (int attempt = 0; attempt < 8 && !write; ++attempt) {
        write = table_lag(kind) == kCalibTableLag ? calibration_write(in, kind, planned, out.frame)
                                                  : isolation_write(out, kind, planned);
        if (!write) break;
        setup = start + 1 + static_cast<uint64_t>(write->eta + table_lag(kind) + offset) - 1;
        if (setups.count(setup - 1) || setups.count(setup) || setups.count(setup + 1)) write.reset();
      }
      if (!write) {
        ++skipped;
        continue;
      }
      setups.insert(setup);
      writes.push_back({setup, *write});
      planned.write(write->address, write->value, 0xF);
      bench_.aim_table_write(write->address, start + 1 + static_cast<uint64_t>(write->eta), offset);
    }

    std::sort(writes.begin(), writes.end(),
              [](const std::pair<uint64_t, LiveWrite>& a, const std::pair<uint64_t, LiveWrite>& b) {
                return a.first < b.first;
              });
    for (const auto& write : writes) bench_.apb_write(write.first, write.second.address, write.second.value);
    std::cout << "zvj_sim: " << writes.size() << " table writes while frames flow, " << skipped
              << " events without one\n";
  }

  void lane_enable() {
    // A few lanes disabled while they misbehave
    std::vector<int> off = {0, kNPhi - 1, random_lane()};
    uint32_t words[3] = {0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF};
    for (int lane : off) words[lane / 32] &= ~(1u << (lane % 32));
    for (int word = 0; word < 3; ++word) bench_.apb_write(bench_.cycle(), reg::kLaneEnable + 4 * word, words[word]);
    settle();
    const int part = std::max(options_.events / 3, 1);
    for (int event = 0; event < part; ++event) {
      FramePlan frame = plan(random_event());
      frame.faults[off[0]].silent = true;
      frame.faults[off[1]].bx_flip = 1;
      frame.faults[off[2]].crc_flip = 0x8000;
      send(frame, random_gap());
    }

    // Three lanes enabled, two of them show the header
    settle();
    const int first = random_lane();
    const int second = (first + 7) % kNPhi;
    const int third = (first + 13) % kNPhi;
    for (int word = 0; word < 3; ++word) {
      uint32_t value = 0;
      for (int lane : {first, second, third})
        if (lane / 32 == word) value |= 1u << (lane % 32);
      bench_.apb_write(bench_.cycle(), reg::kLaneEnable + 4 * word, value);
    }
    settle();
    for (int event = 0; event < part; ++event) {
      FramePlan frame = plan(random_event());
      for (int lane = 0; lane < kNPhi; ++lane)
        if (lane != first && lane != second && lane != third && lane % 2) frame.faults[lane].silent = true;
      frame.faults[event % 2 ? third : second].silent = true;
      send(frame, random_gap());
    }

    // No lane enabled, no frame opens
    settle();
    for (int word = 0; word < 3; ++word) bench_.apb_write(bench_.cycle(), reg::kLaneEnable + 4 * word, 0);
    settle();
    for (int event = 0; event < 3; ++event) send(plan(random_event()), random_gap());
    settle();
    for (int word = 0; word < 3; ++word)
      bench_.apb_write(bench_.cycle(), reg::kLaneEnable + 4 * word, 0xFFFFFFFF);
    settle();
    for (int event = 0; event < part; ++event) send(plan(random_event()), random_gap());
  }

  void latency() {
    for (int event = 0; event < options_.events; ++event) {
      zvj::EventIn in = blank();
      switch (event % 3) {
        case 0:
          break;
        case 1:
          in = random_event();
          break;
        default:
          zvj::build_all_saturated(in);
          break;
      }
      send(plan(in), random_gap());
    }
  }

  void registers() {
    const uint64_t now = bench_.cycle();

    // Reset values of every named register and a few table words
    for (uint32_t address = 0; address <= reg::kL1aLast; address += 4) bench_.apb_read(now, address);
    for (uint32_t address : {reg::kGain, reg::kGain + 4 * (kNEta - 1), reg::kTowerMask, reg::kEgIsoLut + 0x1FC,
                             reg::kTauIsoLut, reg::kHdrErrCount + 4 * (kNPhi - 1)})
      bench_.apb_read(now, address);

    // Unmapped addresses and read-only registers
    std::vector<uint32_t> unmapped = {0x060, 0x0FC, 0x3FC, 0x7FC, 0x9FC, 0xBFC};
    unmapped.push_back(reg::kGain + 4 * kNEta);
    unmapped.push_back(reg::kTowerMask + 8 * kNPhi);
    unmapped.push_back(reg::kHdrErrCount + 4 * kNPhi);
    unmapped.push_back(reg::kTrlErrCount + 4 * kNPhi);
    for (uint32_t address : unmapped) {
      bench_.apb_write(now, address, 0xFFFFFFFF);
      bench_.apb_read(now, address);
    }
    for (uint32_t address : {reg::kId, reg::kVersion, reg::kStatus, reg::kEventCount, reg::kL1aReceived,
                             reg::kHdrErrCount, reg::kTrlErrCount + 4}) {
      bench_.apb_write(now, address, 0x12345678);
      bench_.apb_read(now, address);
    }
    for (uint32_t strb = 0; strb < 16; ++strb) {
      bench_.apb_write(now, reg::kVersion, ~reg::kVersionValue, strb);
      bench_.apb_read(now, reg::kVersion);
    }

    // Read back of writable registers with random strobes
    std::vector<uint32_t> writable = {reg::kJetSeed,      reg::kEgSeed,      reg::kTauSeed,
                                      reg::kPuThreshold,  reg::kMetThreshold, reg::kHtThreshold,
                                      reg::kLaneEnable,   reg::kLaneEnable + 4, reg::kLaneEnable + 8};
    for (int k = 0; k < 16; ++k) {
      writable.push_back(reg::kGain + 4 * uniform(rng_, kNEta));
      writable.push_back(reg::kTowerMask + 8 * uniform(rng_, kNPhi));
      writable.push_back(reg::kEgIsoLut + 4 * uniform(rng_, 128));
      writable.push_back(reg::kTauIsoLut + 4 * uniform(rng_, 128));
    }
    for (uint32_t address : writable) {
      bench_.apb_write(now, address, static_cast<uint32_t>(rng_()), uniform(rng_, 16));
      bench_.apb_read(now, address);
    }

    // BUSY_THRESHOLD must stay below the 12 derandomizer entries to keep o_busy
    // and BUSY_CYCLES at zero.
    bench_.apb_write(now, reg::kBusyThreshold, 0xFFFFFFFB);
    bench_.apb_read(now, reg::kBusyThreshold);
    settle();

    // Back to working values before traffic
    for (uint32_t address : writable) bench_.apb_write(bench_.cycle(), address, 0);
    const std::vector<std::pair<uint32_t, uint32_t>> working = {
        {reg::kJetSeed, 10}, {reg::kEgSeed, 4},  {reg::kTauSeed, 8},       {reg::kPuThreshold, 8},
        {reg::kMetThreshold, 1}, {reg::kHtThreshold, 40}, {reg::kBusyThreshold, 3}};
    for (const auto& value : working) bench_.apb_write(bench_.cycle(), value.first, value.second);
    for (int word = 0; word < 3; ++word)
      bench_.apb_write(bench_.cycle(), reg::kLaneEnable + 4 * word, 0xFFFFFFFF);
    for (int eta = 0; eta < kNEta; ++eta) bench_.apb_write(bench_.cycle(), reg::kGain + 4 * eta, 0x04000400);
    for (int index = 0; index < 128; ++index) {
      bench_.apb_write(bench_.cycle(), reg::kEgIsoLut + 4 * index, 0xFFFF);
      bench_.apb_write(bench_.cycle(), reg::kTauIsoLut + 4 * index, 0xFFFF);
    }
    settle();

    // Sticky bits and counter clear around link errors
    for (int event = 0; event < 4; ++event) {
      FramePlan frame = plan(random_event());
      if (event == 1)
        for (int lane = 0; lane < kNPhi; ++lane) frame.faults[lane].bx = lane < kNPhi / 2 ? 6 : 12;
      if (event == 2) frame.faults[random_lane()].crc_flip = 1;
      send(frame, random_gap());
    }
    settle();
    bench_.apb_read(bench_.cycle(), reg::kSticky);
    bench_.apb_write(bench_.cycle(), reg::kSticky, 1);
    bench_.apb_read(bench_.cycle(), reg::kSticky);
    bench_.apb_write(bench_.cycle(), reg::kSticky, 2, 0xE);
    bench_.apb_read(bench_.cycle(), reg::kSticky);
    bench_.apb_write(bench_.cycle(), reg::kSticky, 2);
    bench_.apb_read(bench_.cycle(), reg::kSticky);
    bench_.audit();

    // CTRL with byte 0 unwritten, so neither ENABLE nor CNT_CLEAR changes
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0xFFFFFF02, 0xE);
    bench_.apb_read(bench_.cycle(), reg::kCtrl);
    bench_.audit();
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0x00000103, 0x2);
    bench_.apb_read(bench_.cycle(), reg::kCtrl);
    bench_.audit();
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0x00000101, 0x1);
    bench_.apb_read(bench_.cycle(), reg::kCtrl);

    bench_.apb_write(bench_.cycle(), reg::kCtrl, 3);
    bench_.audit();
    cursor_ = std::max(cursor_, bench_.cycle());
    for (int event = 0; event < 4; ++event) send(plan(random_event()), random_gap());

    // Every table word written away from its reset value wherever it holds
    // bits, read back, then read again after a reset in the middle of a frame
    settle();
    std::vector<uint32_t> words;
    for (int eta = 0; eta < kNEta; ++eta) words.push_back(reg::kGain + 4 * eta);
    for (int word = 0; word < 2 * kNPhi; ++word) words.push_back(reg::kTowerMask + 4 * word);
    for (int index = 0; index < 128; ++index) words.push_back(reg::kEgIsoLut + 4 * index);
    for (int index = 0; index < 128; ++index) words.push_back(reg::kTauIsoLut + 4 * index);
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 0);
    for (uint32_t address : words) {
      uint32_t value = static_cast<uint32_t>(rng_());
      if (*table_kind(address) == TableKind::kGain && (value & 0x0FFF0FFF) == 0x04000400) value ^= 1;
      if (*table_kind(address) == TableKind::kTowerMask && !(value & 1)) value |= 1;
      if (*table_kind(address) >= TableKind::kEgIso && (value & 0xFFFF) == 0xFFFF) value ^= 1;
      bench_.apb_write(0, address, value);
    }
    bench_.apb_write(0, reg::kCtrl, 1);
    for (uint32_t address : words) bench_.apb_read(0, address);
    settle();

    uint64_t start = 0;
    for (int event = 0; event < 6; ++event) start = send(plan(random_event()));
    const uint64_t reset = start + kSlots / 2;
    constexpr uint64_t kResetCycles = 4;
    bench_.reset_at(reset, kResetCycles);

    // VERSION set up in the last reset cycle, so its access phase is the
    // first cycle after the reset, then written and read again
    bench_.apb_read(reset + kResetCycles - 1, reg::kVersion);
    bench_.apb_write(reset + kResetCycles, reg::kVersion, static_cast<uint32_t>(rng_()));
    bench_.apb_read(reset + kResetCycles, reg::kVersion);
    for (uint32_t address : words) bench_.apb_read(reset + kResetCycles, address);
    cursor_ = reset + kResetCycles;
    for (int event = 0; event < 2; ++event) send(plan(random_event()), random_gap());
  }

  // Two passes over the whole 4 KB address space: a write of random data and
  // strobes (none, some or all) to every word in random order, then a read of
  // every word. A write that lands on another word shows in the reads.
  void register_map() {
    std::vector<uint32_t> addresses;
    for (uint32_t address = 0; address < 0x1000; address += 4) addresses.push_back(address);
    for (int pass = 0; pass < 2; ++pass) {
      std::shuffle(addresses.begin(), addresses.end(), rng_);
      for (uint32_t address : addresses) {
        const uint32_t kind = uniform(rng_, 4);
        const uint32_t strb = kind == 0 ? 0 : kind == 1 ? 0xF : uniform(rng_, 1, 15);
        bench_.apb_write(bench_.cycle(), address, static_cast<uint32_t>(rng_()), strb);
      }
      settle();
      std::shuffle(addresses.begin(), addresses.end(), rng_);
      for (uint32_t address : addresses) bench_.apb_read(bench_.cycle(), address);
      settle();
      bench_.audit();
    }

    write_working_values();

    // Every word read again while the events run, with writes that must
    // change nothing: no strobes to a writable word, any strobes elsewhere
    std::shuffle(addresses.begin(), addresses.end(), rng_);
    for (uint32_t address : addresses) {
      if (uniform(rng_, 2)) {
        const bool writable = !bench_.registers().expect(true, address).slverr.value_or(true);
        bench_.apb_write(bench_.cycle(), address, static_cast<uint32_t>(rng_()), writable ? 0 : uniform(rng_, 16));
      }
      bench_.apb_read(bench_.cycle(), address);
    }
    for (int event = 0; event < options_.events; ++event) send(plan(random_event()), random_gap());
    settle();
    bench_.audit();
  }

  // Every word of the address space written with each of the 16 byte
  // strobe patterns in random order, each write followed at once by a read
  // of the word, with no idle cycle between transfers. Working values and
  // events follow.
  void apb_strobes() {
    std::vector<uint32_t> addresses;
    for (uint32_t address = 0; address < 0x1000; address += 4) addresses.push_back(address);
    std::shuffle(addresses.begin(), addresses.end(), rng_);
    std::vector<uint32_t> strobes(16);
    std::iota(strobes.begin(), strobes.end(), 0u);
    for (uint32_t address : addresses) {
      std::shuffle(strobes.begin(), strobes.end(), rng_);
      for (uint32_t strb : strobes) {
        bench_.apb_write(bench_.cycle(), address, static_cast<uint32_t>(rng_()), strb);
        bench_.apb_read(bench_.cycle(), address);
      }
      bench_.run_to(bench_.cycle() + 16 * 6);
    }
    settle();
    bench_.audit();
    write_working_values();
    for (int event = 0; event < options_.events; ++event) send(plan(random_event()), random_gap());
  }

  void write_working_values() {
    const std::vector<std::pair<uint32_t, uint32_t>> working = {
        {reg::kCtrl, 0},          {reg::kSticky, 7},        {reg::kJetSeed, 10},     {reg::kEgSeed, 4},
        {reg::kTauSeed, 8},       {reg::kPuThreshold, 8},   {reg::kMetThreshold, 1}, {reg::kHtThreshold, 40},
        {reg::kBusyThreshold, 3}, {reg::kLaneEnable, ~0u}, {reg::kLaneEnable + 4, ~0u}, {reg::kLaneEnable + 8, ~0u}};
    for (const auto& value : working) bench_.apb_write(bench_.cycle(), value.first, value.second);
    for (int eta = 0; eta < kNEta; ++eta) bench_.apb_write(bench_.cycle(), reg::kGain + 4 * eta, 0x04000400);
    for (int word = 0; word < 2 * kNPhi; ++word) bench_.apb_write(bench_.cycle(), reg::kTowerMask + 4 * word, 0);
    for (int index = 0; index < 128; ++index) {
      bench_.apb_write(bench_.cycle(), reg::kEgIsoLut + 4 * index, 0xFFFF);
      bench_.apb_write(bench_.cycle(), reg::kTauIsoLut + 4 * index, 0xFFFF);
    }
    bench_.apb_write(bench_.cycle(), reg::kCtrl, 1);
    settle();
  }

 private:
  static zvj::GenConfig config(double pileup, bool full) {
    zvj::GenConfig result;
    result.pileup = pileup;
    result.full_occupancy = full;
    return result;
  }

  Bench& bench_;
  const Options& options_;
  Rng rng_;
  Rng read_rng_;  // lanes read by the lane scenarios
  zvj::Generator generator_;
  zvj::Generator quiet_;
  zvj::Generator full_;
  uint64_t cursor_;
  uint64_t next_crossing_ = 0;  // earliest crossing for the next frame
  uint32_t bx_ = 0;             // of the last frame sent
  std::array<std::array<uint64_t, kRaceClasses>, kRaceKeys> race_planned_{};  // reads aimed per race class
  std::vector<size_t> race_accepted_;  // frames matched by L1As of counter_race, in order
  bool entry_edges_ = false;           // isolation_entries clusters at the ET bin edges
  RingOffsets eg_ring_;
  RingOffsets tau_ring_;
};

}  // namespace

bool run_scenario(Bench& bench, const Options& options) {
  Scenario scenario(bench, options);
  const std::map<std::string, std::function<void()>> kScenarios = {
      {"random", [&] { scenario.random_run(); }},
      {"plateau", [&] { scenario.plateau(); }},
      {"seam", [&] { scenario.seam(); }},
      {"eta_edge", [&] { scenario.eta_edge(); }},
      {"saturated", [&] { scenario.saturated(); }},
      {"crc_error", [&] { scenario.crc_error(); }},
      {"dead_lane", [&] { scenario.dead_lane(); }},
      {"slipped_lane", [&] { scenario.slipped_lane(); }},
      {"lost_valid", [&] { scenario.lost_valid(); }},
      {"bx_mismatch", [&] { scenario.bx_mismatch(); }},
      {"bx_split", [&] { scenario.bx_split(); }},
      {"link_chaos", [&] { scenario.link_chaos(); }},
      {"link_corners", [&] { scenario.link_corners(); }},
      {"calib_corners", [&] { scenario.calib_corners(); }},
      {"frame_extremes", [&] { scenario.frame_extremes(); }},
      {"seed_ties", [&] { scenario.seed_ties(); }},
      {"counter_saturation", [&] { scenario.counter_saturation(); }},
      {"counter_clear", [&] { scenario.counter_clear(); }},
      {"l1a_readout", [&] { scenario.l1a_readout(); }},
      {"gaps", [&] { scenario.gaps(); }},
      {"thresholds", [&] { scenario.thresholds(); }},
      {"reset", [&] { scenario.reset(); }},
      {"reset_sweep", [&] { scenario.reset_sweep(); }},
      {"tables", [&] { scenario.tables(); }},
      {"tables_early", [&] { scenario.tables_early(); }},
      {"tables_live", [&] { scenario.tables_live(); }},
      {"lane_enable", [&] { scenario.lane_enable(); }},
      {"lane_enable_live", [&] { scenario.lane_enable_live(); }},
      {"latency", [&] { scenario.latency(); }},
      {"registers", [&] { scenario.registers(); }},
      {"register_map", [&] { scenario.register_map(); }},
      {"readout", [&] { scenario.readout(); }},
      {"back_to_back", [&] { scenario.back_to_back(); }},
      {"expiry", [&] { scenario.expiry(); }},
      {"expiry_edges", [&] { scenario.expiry_edges(); }},
      {"ring_edges", [&] { scenario.ring_edges(); }},
      {"copy_phases", [&] { scenario.copy_phases(); }},
      {"expiry_long", [&] { scenario.expiry_long(); }},
      {"expiry_live", [&] { scenario.expiry_live(); }},
      {"busy_sweep", [&] { scenario.busy_sweep(); }},
      {"reset_words", [&] { scenario.reset_words(); }},
      {"apb_reset", [&] { scenario.apb_reset(); }},
      {"apb_strobes", [&] { scenario.apb_strobes(); }},
      {"busy_reaction", [&] { scenario.busy_reaction(false); }},
      {"busy_reaction_late", [&] { scenario.busy_reaction(true); }},
      {"orbit_wrap", [&] { scenario.orbit_wrap(); }},
      {"readout_reset", [&] { scenario.readout_reset(); }},
      {"counter_race", [&] { scenario.counter_race(); }},
      {"hidden_slot", [&] { scenario.hidden_slot(); }},
      {"bit_race", [&] { scenario.bit_race(); }},
      {"met", [&] { scenario.met(); }},
      {"met_symmetric", [&] { scenario.met_symmetric(); }},
      {"jet_limits", [&] { scenario.jet_limits(); }},
      {"jet_ties", [&] { scenario.jet_ties(); }},
      {"met_axes", [&] { scenario.met_axes(); }},
      {"isolation", [&] { scenario.isolation(); }},
      {"isolation_entries", [&] { scenario.isolation_entries(); }},
      {"isolation_edges", [&] { scenario.isolation_edges(); }},
  };
  const auto found = kScenarios.find(options.scenario);
  if (found == kScenarios.end()) {
    std::cerr << "zvj_sim: unknown scenario '" << options.scenario << "', known:";
    for (const auto& scenario : kScenarios) std::cerr << " " << scenario.first;
    std::cerr << "\n";
    return false;
  }
  found->second();
  return true;
}

}  // namespace zvj_tb
