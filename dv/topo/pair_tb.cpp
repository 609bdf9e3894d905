#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vzvj_topo_pair.h"
#include "topo_model.h"
#include "verilated.h"

namespace {

// PAIR_T LAYOUT, deta in the low bits
constexpr int kPairLatency = 8;
constexpr int kDetaBits = 6;
constexpr int kDphiBits = 6;
constexpr int kDr2Bits = 13;
constexpr int kMassBits = 16;

struct Operands {
  uint32_t et_a = 0, et_b = 0;
  int eta_a = 0, eta_b = 0;
  int phi_a = 0, phi_b = 0;
};

topo::PairQuantities unpack_pair(uint64_t word) {
  topo::PairQuantities pair;
  pair.deta = int(word & ((1u << kDetaBits) - 1));
  word >>= kDetaBits;
  pair.dphi = int(word & ((1u << kDphiBits) - 1));
  word >>= kDphiBits;
  pair.dr2 = int(word & ((1u << kDr2Bits) - 1));
  word >>= kDr2Bits;
  pair.mass = uint32_t(word & ((1u << kMassBits) - 1));
  return pair;
}

topo::PairQuantities expected(const Operands& ops) {
  topo::Object a, b;
  a.present = ops.et_a != 0;
  a.et = ops.et_a;
  a.eta = ops.eta_a;
  a.phi = ops.phi_a;
  b.present = ops.et_b != 0;
  b.et = ops.et_b;
  b.eta = ops.eta_b;
  b.phi = ops.phi_b;
  return topo::pair_quantities(a, b);
}

bool same(const topo::PairQuantities& x, const topo::PairQuantities& y) {
  return x.deta == y.deta && x.dphi == y.dphi && x.dr2 == y.dr2 && x.mass == y.mass;
}

void print_pair(const char* label, const topo::PairQuantities& pair) {
  std::printf("  %-8s DETA %d, DPHI %d, DR2 %d, MASS 0x%04X\n", label, pair.deta, pair.dphi, pair.dr2, pair.mass);
}

// STIMULUS
class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : random_(seed) {}

  // Every vector is followed by its swap.
  void add(const Operands& ops) {
    list_.push_back(ops);
    Operands swapped = ops;
    std::swap(swapped.et_a, swapped.et_b);
    std::swap(swapped.eta_a, swapped.eta_b);
    std::swap(swapped.phi_a, swapped.phi_b);
    list_.push_back(swapped);
  }

  uint32_t any_et() { return std::uniform_int_distribution<uint32_t>(1, 0xFFFF)(random_); }
  int any_eta() { return std::uniform_int_distribution<int>(0, 63)(random_); }
  int any_phi() { return std::uniform_int_distribution<int>(0, 71)(random_); }

  // Operands at a given index difference, placed at random on the grid.
  Operands at(uint32_t et_a, uint32_t et_b, int deta, int dphi) {
    Operands ops;
    ops.et_a = et_a;
    ops.et_b = et_b;
    ops.eta_a = std::uniform_int_distribution<int>(0, 63 - deta)(random_);
    ops.eta_b = ops.eta_a + deta;
    ops.phi_a = any_phi();
    ops.phi_b = (ops.phi_a + (coin() ? dphi : 72 - dphi)) % 72;
    if (coin()) {
      std::swap(ops.eta_a, ops.eta_b);
      std::swap(ops.phi_a, ops.phi_b);
    }
    return ops;
  }

  bool coin() { return random_() & 1; }

  void build(int random_pairs) {
    for (int eta_a = 0; eta_a < 64; ++eta_a)
      for (int eta_b = 0; eta_b < 64; ++eta_b) {
        Operands ops;
        ops.et_a = any_et();
        ops.et_b = any_et();
        ops.eta_a = eta_a;
        ops.eta_b = eta_b;
        ops.phi_a = any_phi();
        ops.phi_b = any_phi();
        add(ops);
      }

    for (int phi_a = 0; phi_a < 72; ++phi_a)
      for (int phi_b = 0; phi_b < 72; ++phi_b) {
        Operands ops;
        ops.et_a = any_et();
        ops.et_b = any_et();
        ops.eta_a = any_eta();
        ops.eta_b = any_eta();
        ops.phi_a = phi_a;
        ops.phi_b = phi_b;
        add(ops);
      }

    std::vector<uint32_t> extremes = {0, 1, 2, 4, 5, 0x3FE, 0x3FF, 0x400, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF};
    for (int i = 0; i < 4; ++i) extremes.push_back(any_et());
    for (const uint32_t et_a : extremes)
      for (const uint32_t et_b : extremes)
        for (int deta = 0; deta < 64; ++deta)
          for (int dphi = 0; dphi <= 36; ++dphi) add(at(et_a, et_b, deta, dphi));

    for (int i = 0; i < random_pairs; ++i) {
      Operands ops;
      ops.et_a = coin() ? any_et() : any_et() & 0x3FF;
      ops.et_b = coin() ? any_et() : any_et() & 0x3FF;
      ops.eta_a = any_eta();
      ops.eta_b = any_eta();
      ops.phi_a = any_phi();
      ops.phi_b = any_phi();
      list_.push_back(ops);
    }
  }

  const std::vector<Operands>& list() const { return list_; }

 private:
  std::mt19937_64 random_;
  std::vector<Operands> list_;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int random_pairs = 1000000;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--random") && i + 1 < argc) {
      random_pairs = std::atoi(argv[++i]);
    } else if (argv[i][0] != '+') {
      std::fprintf(stderr, "usage: %s [--seed N] [--random PAIRS]\n", argv[0]);
      return 2;
    }
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto dut = std::make_unique<Vzvj_topo_pair>(context.get());

  Stimulus stimulus(seed);
  stimulus.build(random_pairs);
  const std::vector<Operands>& list = stimulus.list();

  // RUN
  // Operands enter in cycle c and the result is checked in cycle c + 8, so
  // every cycle carries a new pair.
  std::deque<Operands> flight;
  long passed = 0, failures = 0;
  const size_t cycles = list.size() + kPairLatency;
  for (size_t cycle = 0; cycle < cycles; ++cycle) {
    const Operands ops = cycle < list.size() ? list[cycle] : Operands{};
    dut->i_et_a = ops.et_a;
    dut->i_eta_a = uint8_t(ops.eta_a);
    dut->i_phi_a = uint8_t(ops.phi_a);
    dut->i_et_b = ops.et_b;
    dut->i_eta_b = uint8_t(ops.eta_b);
    dut->i_phi_b = uint8_t(ops.phi_b);
    dut->i_clk = 0;
    dut->eval();
    flight.push_back(ops);

    if (cycle >= kPairLatency) {
      const Operands& sent = flight.front();
      const topo::PairQuantities want = expected(sent);
      const topo::PairQuantities seen = unpack_pair(uint64_t(dut->o_pair));
      if (same(want, seen)) {
        ++passed;
      } else {
        if (failures == 0) {
          std::printf("first mismatch, operands of cycle %zu:\n", cycle - kPairLatency);
          std::printf("  A        ET 0x%04X, eta %d, phi %d\n", sent.et_a, sent.eta_a, sent.phi_a);
          std::printf("  B        ET 0x%04X, eta %d, phi %d\n", sent.et_b, sent.eta_b, sent.phi_b);
          print_pair("expected", want);
          print_pair("seen", seen);
          for (int shift = -2; shift <= 2; ++shift) {
            const long index = long(cycle) - kPairLatency + shift;
            if (shift == 0 || index < 0 || index >= long(list.size())) continue;
            if (same(expected(list[size_t(index)]), seen))
              std::printf("  seen matches the operands of cycle %ld, a latency of %d\n", index, kPairLatency - shift);
          }
        }
        ++failures;
      }
      flight.pop_front();
    }

    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  }
  dut->final();

  if (failures) {
    std::printf("topo pair tb: %ld failures, %ld pairs passed (seed %llu)\n", failures, passed,
                (unsigned long long)seed);
    return 1;
  }
  if (passed != long(list.size())) {
    std::printf("topo pair tb: %ld of %zu pairs checked\n", passed, list.size());
    return 1;
  }
  std::printf("topo pair tb: %ld pairs passed (seed %llu)\n", passed, (unsigned long long)seed);
  return 0;
}
