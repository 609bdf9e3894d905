#include <cstdlib>
#include <cstring>
#include <iostream>

#include "zvj_bench.h"

using namespace zvj_tb;

namespace {

constexpr uint64_t kResetCycles = 8;

void usage() {
  std::cerr << "usage: zvj_sim [--events N] [--pileup MU] [--seed S] [--compare] [--occupancy full]\n"
               "               [--latency-histogram] [--reg NAME=VALUE] [--reg TABLE=file.hex]\n"
               "               [--scenario NAME] [--known-issues FILE] [+verilator+...]\n"
               "               [--l1a-rate 1/N] [--l1a-own-rate 1/N] [--l1a-repeat 1/N] [--l1a-latency CROSSINGS]\n"
               "               [--busy-reaction CROSSINGS] [--daq-stall P] [--daq-stall-burst CYCLES]\n"
               "               [--require matched|unmatched|duplicate|too_old|overflow|busy|isolation]\n";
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
      if (kind != "full") return false;
      options.full_occupancy = true;
    } else if (arg == "--latency-histogram") {
      options.latency_histogram = true;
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
    usage();
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Bench bench(options, context.get());
  bench.reset_at(0, kResetCycles);
  bench.run_to(kResetCycles);
  if (!apply_registers(bench, options)) return 2;

  if (!run_scenario(bench, options)) return 2;
  bench.settle();
  bench.audit();
  return bench.finish();
}
