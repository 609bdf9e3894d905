#include <cstdlib>
#include <cstring>
#include <iostream>

#include "zvj_bench.h"

using namespace zvj_tb;

namespace {

void usage(std::ostream& out) {
  out << R"(usage: zvj_sim [options] [+verilator+...]

Events are generated, played into the RTL on all lanes and run through the
reference model. The run passes when every check below holds and at least one
event passed.

Checked in every run:
  every event gives exactly one frame, with well-formed o_gt_valid, first and
  last beats, a latency from trailer to last beat of exactly 42 cycles; MET
  and MHT within 0.25 GeV + 0.2 % of double precision; every DAQ record
  equal to the model's frame, in L1A order, held under backpressure, its
  first word within 24 cycles of its match and of the record before, and the
  L1A outcomes and o_busy as specified; APB responses, PREADY only where a
  transfer completes, counters and status read at the end of the run, every
  counter read against its value in the read's sample cycle; no assertion of
  the design fails.
Checked with --compare only:
  every frame bit for bit against the model: header (BX ID, event number,
  flags, lane masks), the sorted jet, e/gamma and tau lists, the sums and
  zero unused bits. The first mismatching object is printed.

Events:
  --events N               events to send (100)
  --pileup MU              interactions per crossing (140)
  --occupancy full         every tower nonzero, up to saturation
  --seed S                 seed of the generator, the L1As and the DAQ stalls (1)
  --scenario NAME          stimulus, random by default (an unknown name lists all)
  --apb-noise              drive random PPROT, PADDR[1:0] and read PWDATA,
                           which the register block ignores
  --reset-cycles N         length of the reset from power-up (8)
Checks and reports:
  --compare                compare every frame with the model, as above
  --latency-histogram      print the number of events per latency
  --stop-at-failure        end the run with status 1 at the first failure
  --known-issues FILE      field groups whose misses are counted, not failed
  --require OUTCOME        fail unless the run reaches it: an L1A outcome
                           (matched, unmatched, duplicate, too_old, overflow),
                           busy, hidden (L1As for an older slot hidden by a
                           newer frame with its BX ID, also in the cycle
                           before and the first cycle of the hiding),
                           freed_entry (a match taking the derandomizer
                           entry of a record that ends in its cycle, with
                           every entry taken before it), rematched (a
                           frame matched after an earlier L1A for it was
                           refused for overflow), races
                           (reads of every counter meeting its updates at the
                           end of the setup and sample cycles and in the wait
                           states, a header error from lost valid at the end
                           of the setup and sample cycles, 20 times each, and
                           a clear meeting an increment), bit_races (STICKY reads
                           meeting the sets of every cause and STATUS reads
                           meeting both edges of every bit at the end of the
                           setup and sample cycles and in the wait states,
                           and W1C writes completing in the cycle before, in
                           and after the set of every STICKY cause),
                           isolation_split (isolated and non-isolated
                           clusters of both kinds), isolation_share (each
                           outcome in at least 30 % of the clusters of each
                           kind), isolation (isolation_split, and
                           clusters at and one above their table entry, also
                           at ET 256 or more), isolation_entries (both
                           outcomes in every entry of both isolation tables,
                           and in every eta bin at ET 256 to 1022, by the
                           entry the model judged each cluster by),
                           ring_edges (L1As in the cycle of a ring
                           boundary and the cycle after it, 4 of each and
                           one at the ring wrap: a frame's last beat for
                           that frame and the frame 120 older, its first
                           beat for the frame 128 older), busy_thresholds
                           (o_busy high with the free entries at every
                           BUSY_THRESHOLD and low one above it),
                           reset_words (a reset with every record word on
                           the DAQ port, TREADY low and high), held_ends
                           (20 records each with word 0 and the last word
                           held by TREADY), expiry_live (20 L1As in
                           the last cycle of their frame's ring age and 20
                           in the cycle after, 3 of each with a frame beat
                           on o_gt), apb_resets (5 APB reads and 5
                           writes set up before a reset and held across
                           it, set up inside it, and set up in its last
                           cycle), busy_reaction (for BUSY_THRESHOLD 0 to 3,
                           3 rounds each that fill the derandomizer, with one
                           overflow in the late scenario), reset_matches (a reset 1 to 15
                           cycles after an L1A that found a slot, every
                           offset), every_event (every frame that left o_gt
                           gave exactly one record, no L1A refused or
                           withheld),
                           link_corners, calib_corners, frame_extremes,
                           seed_ties, isolation_edges (every corner that
                           the scenario of that name aims at, listed in
                           the verification notes), table_boundaries
                           (for every table, 4 writes completing one cycle
                           before, in and one cycle after the first cycle
                           seen by their column or cluster, each changing
                           its result),
                           reset_offsets (a reset at every cycle from the
                           header slot of a frame to its last beat, each
                           followed by a frame opening in the first cycle
                           after it and compared), jet_limits (seeds at
                           and one below JET_SEED, area subtraction leaving
                           less than 0, 0, 1 and 0xFFFE to above 0xFFFF,
                           jets, towers and writes at HT_THRESHOLD,
                           MET_THRESHOLD, PU_THRESHOLD and the header slot),
                           jet_ties (equal ET at the jet list's cut and
                           across the phi seam) or met_axes (MET and MHT on
                           the axes, the diagonals and zero)
Registers, written after reset and before the first event:
  --reg NAME=VALUE         a register, a table word NAME[i], or every word of
                           a table (JET_SEED=10, EG_ISO_LUT[17]=0x40)
  --reg TABLE=FILE         a whole table from a file (EG_ISO_LUT=luts/iso.hex),
                           loaded with CTRL.ENABLE clear. Tables: GAIN,
                           TOWER_MASK, EG_ISO_LUT, TAU_ISO_LUT
  The random scenario sets each isolation table not given with --reg so that
  its clusters split into isolated and not isolated. A run of 20 events or
  more then fails unless both outcomes occur for that kind.
Upstream trigger and DAQ:
  --l1a-rate 1/N           L1A probability per crossing
  --l1a-own-rate 1/N       the same for crossings of this node's events
  --l1a-repeat 1/N         probability of repeating a recent L1A
  --l1a-latency CROSSINGS  trigger latency (300)
  --busy-reaction CROSSINGS  L1As still sent after o_busy rises (2)
  --daq-stall P            probability that TREADY is low in a cycle
  --daq-stall-burst CYCLES TREADY low for bursts of this length
  --daq-pattern toggle     TREADY high in every other cycle
  --daq-pattern ends       TREADY low for 1 to 3 or 4 to 200 cycles when the
                           first or the last word of a record comes up, high
                           otherwise
)";
}

// A probability as 1/N or as a plain number
double probability(const std::string& text) {
  if (text.rfind("1/", 0) == 0) {
    const double denominator = std::atof(text.c_str() + 2);
    return denominator > 0 ? 1.0 / denominator : 0.0;
  }
  return std::atof(text.c_str());
}

bool parse(int argc, char** argv, Options& options) {
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg[0] == '+') continue;
    if (arg == "--help" || arg == "-h") {
      usage(std::cout);
      std::exit(0);
    }
    const auto value = [&]() -> std::string {
      if (index + 1 >= argc) {
        std::cerr << "zvj_sim: " << arg << " needs a value\n";
        std::exit(2);
      }
      return argv[++index];
    };
    if (arg == "--events") {
      options.events = std::atoi(value().c_str());
    } else if (arg == "--pileup") {
      options.pileup = std::atof(value().c_str());
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--compare") {
      options.compare = true;
    } else if (arg == "--occupancy") {
      const std::string kind = value();
      if (kind != "full") {
        std::cerr << "zvj_sim: --occupancy takes only full\n";
        return false;
      }
      options.full_occupancy = true;
    } else if (arg == "--apb-noise") {
      options.apb_noise = true;
    } else if (arg == "--reset-cycles") {
      options.reset_cycles = std::strtoull(value().c_str(), nullptr, 0);
      if (options.reset_cycles == 0) return false;
    } else if (arg == "--latency-histogram") {
      options.latency_histogram = true;
    } else if (arg == "--stop-at-failure") {
      options.stop_at_failure = true;
    } else if (arg == "--reg") {
      const std::string text = value();
      const size_t equals = text.find('=');
      if (equals == std::string::npos) return false;
      options.regs.push_back({text.substr(0, equals), text.substr(equals + 1)});
    } else if (arg == "--scenario") {
      options.scenario = value();
    } else if (arg == "--known-issues") {
      options.known_issues = value();
    } else if (arg == "--l1a-rate") {
      options.l1a_rate = probability(value());
    } else if (arg == "--l1a-own-rate") {
      options.l1a_own_rate = probability(value());
    } else if (arg == "--l1a-repeat") {
      options.l1a_repeat = probability(value());
    } else if (arg == "--l1a-latency") {
      options.l1a_latency = std::atoi(value().c_str());
      if (options.l1a_latency < 0 || options.l1a_latency >= static_cast<int>(kOrbitCrossings)) return false;
    } else if (arg == "--busy-reaction") {
      options.busy_reaction = std::atoi(value().c_str());
      if (options.busy_reaction < 0) return false;
    } else if (arg == "--daq-stall") {
      options.daq_stall = probability(value());
    } else if (arg == "--require") {
      options.required.push_back(value());
    } else if (arg == "--daq-stall-burst") {
      options.daq_stall_burst = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--daq-pattern") {
      options.daq_pattern = value();
      if (options.daq_pattern != "toggle" && options.daq_pattern != "ends") {
        std::cerr << "zvj_sim: --daq-pattern takes toggle or ends\n";
        return false;
      }
    } else {
      std::cerr << "zvj_sim: unknown option " << arg << "\n";
      return false;
    }
  }
  return true;
}

bool is_number(const std::string& text) {
  char* end = nullptr;
  std::strtoul(text.c_str(), &end, 0);
  return !text.empty() && *end == '\0';
}

// Register writes from the command line. Tables are loaded with CTRL.ENABLE
// clear, and CTRL is restored unless the command line sets it.
bool apply_registers(Bench& bench, const Options& options) {
  bool tables = false;
  bool ctrl = false;
  for (const auto& item : options.regs) {
    tables |= !is_number(item.second);
    ctrl |= item.first == "CTRL";
  }
  if (tables) bench.apb_write(bench.cycle(), reg::kCtrl, 0);

  for (const auto& item : options.regs) {
    uint32_t address = 0;
    int words = 0;
    if (!register_address(item.first, address, words)) {
      std::cerr << "zvj_sim: unknown register " << item.first << "\n";
      return false;
    }
    if (is_number(item.second)) {
      const uint32_t data = static_cast<uint32_t>(std::strtoul(item.second.c_str(), nullptr, 0));
      for (int word = 0; word < words; ++word) bench.apb_write(bench.cycle(), address + 4 * word, data);
    } else if (!bench.load_table(bench.cycle(), address, words, item.second)) {
      std::cerr << "zvj_sim: cannot read " << item.second << "\n";
      return false;
    }
  }

  if (tables && !ctrl) bench.apb_write(bench.cycle(), reg::kCtrl, 1);
  bench.settle();
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    usage(std::cerr);
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Bench bench(options, context.get());
  bench.reset_at(0, options.reset_cycles);
  bench.run_to(options.reset_cycles);
  if (!apply_registers(bench, options)) return 2;

  if (!run_scenario(bench, options)) return 2;
  bench.settle();
  bench.audit();
  return bench.finish();
}
