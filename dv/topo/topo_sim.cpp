#include <cstdlib>
#include <cstring>
#include <iostream>

#include "topo_bench.h"

using namespace topo_tb;

namespace {

void usage(std::ostream& out) {
  out << R"(usage: zvj_topo_sim [options] [+verilator+...]

Frames are played into zvj_topo, one every --rate cycles, with APB traffic
and resets as the scenario plans them. The same inputs step the reference
model in every cycle. The run passes when every check below holds and at
least one decision passed.

Checked in every run:
  exactly one decision per opened frame, exactly 32 cycles after its first
  beat, none without an opened frame and none in reset, in frame order, with
  BX ID, event number and flags of the frame's header as driven, o_dec_error
  as the frame rules give it and no algorithm bit on a malformed frame; the
  frame rules of the bench (opened, refused, stray) against the model's
  view of every cycle and the model's slots against the frame; APB o_pready
  exactly in the first access cycle of a write and the third of a read, never
  outside an access phase or in reset, o_pslverr only with it, ID and
  VERSION as specified; no assertion of the design fails.
Checked with --compare only:
  every cycle's outputs against the model: o_dec_valid, and with it BX ID,
  event number, flags, o_dec_error and o_dec_algo, and o_pready, o_pslverr
  and the read data of every completed read. The first mismatching decision
  and the first mismatching APB response are printed.

Options:
  --events N             opened frames to send (100)
  --seed S               seed of frames, settings and APB traffic (1)
  --scenario NAME        stimulus, random by default (an unknown name lists all)
  --source zvj|objects   event source of the random scenarios: zvj's generator
                         and model at the given pile-up, or frames built from
                         objects (objects)
  --pileup MU            interactions per crossing of the zvj source (140)
  --rate N               cycles between first beats (11); below 11 the later
                         frames are refused
  --gaps P               probability of 1 to 40 extra idle cycles after a frame
  --settings FILE        register writes after reset, before the first frame,
                         in lines "NAME = VALUE" and one "commit" line:
                           LEG_A[0] = 0x3F000014     a whole word by its name
                           ALGO0.LEG_A.LIST = jet    a field, lists by name
                           ALGO0.LEG_A.ET_MIN = 30 GeV
                           ALGO0.MASS_MIN = 80 GeV   mass codes from GeV
                           commit
                         Fields of one word are merged. The words go out in
                         address order at the commit line or at the end of
                         the file. The random, full_rate and zvj scenarios
                         then keep these settings; the others program their own.
  --compare              compare every cycle with the model, as above
  --latency-histogram    print the number of decisions per latency
  --known-issues FILE    lines "field topo_header|topo_error|topo_algo|
                         topo_registers" make misses of that group counted,
                         not failed
  --stop-at-failure      end the run with status 1 at the first failure
  --require CORNER       fail unless the run reached the corner, or every
                         corner of the group of that name; the groups and
                         their counts are printed at the end of the run

Corner groups: all_slots, zvj, phi_wrap, dphi_36, deta_max, saturated,
equal_positions, sparse, windows, legs, frame_errors, index_range, refused,
stray, commit_offsets, commit_cases, staging, clear_races, sticky_races,
read_edges, reset_offsets, reset_access, register_map, fires.
)";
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
        std::cerr << "zvj_topo_sim: " << arg << " needs a value\n";
        std::exit(2);
      }
      return argv[++index];
    };
    if (arg == "--events") {
      options.events = std::atoi(value().c_str());
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (arg == "--compare") {
      options.compare = true;
    } else if (arg == "--settings") {
      options.settings = value();
    } else if (arg == "--rate") {
      options.rate = std::atoi(value().c_str());
      if (options.rate < 1) return false;
    } else if (arg == "--gaps") {
      options.gaps = std::atof(value().c_str());
    } else if (arg == "--source") {
      options.source = value();
      if (options.source != "zvj" && options.source != "objects") {
        std::cerr << "zvj_topo_sim: --source takes zvj or objects\n";
        return false;
      }
    } else if (arg == "--scenario") {
      options.scenario = value();
    } else if (arg == "--pileup") {
      options.pileup = std::atof(value().c_str());
    } else if (arg == "--latency-histogram") {
      options.latency_histogram = true;
    } else if (arg == "--known-issues") {
      options.known_issues = value();
    } else if (arg == "--stop-at-failure") {
      options.stop_at_failure = true;
    } else if (arg == "--require") {
      options.required.push_back(value());
    } else {
      std::cerr << "zvj_topo_sim: unknown option " << arg << "\n";
      return false;
    }
  }
  return true;
}

}  // namespace

namespace topo_tb {

bool apply_settings(Bench& bench, const Options& options) {
  if (options.settings.empty()) return true;
  std::vector<SettingWrite> writes;
  std::string error;
  if (!read_settings(options.settings, bench.params(), writes, error)) {
    std::cerr << "zvj_topo_sim: " << error << "\n";
    return false;
  }
  for (const SettingWrite& item : writes) bench.write(bench.cycle(), item.address, item.data);
  bench.settings_given = true;
  bench.drain();
  return true;
}

}  // namespace topo_tb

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
  bench.run_to(kResetCycles);
  if (!apply_settings(bench, options)) return 2;
  if (!run_scenario(bench, options)) return 2;
  return bench.finish();
}
