// The model header uses std::shared_ptr and std::pair without including
// their headers, so both are included ahead of it.
#include <memory>
#include <utility>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "topo_model.h"
#include "zvj_topo_regs.h"

namespace {

int checks = 0;
int failures = 0;

// REPORTING

void expect(const std::string& name, const std::string& what, uint64_t header, uint64_t reference) {
  ++checks;
  if (header == reference) return;
  std::printf("topo_regs_header_check: %s: %s is 0x%llX in the header, 0x%llX expected\n", name.c_str(), what.c_str(),
              static_cast<unsigned long long>(header), static_cast<unsigned long long>(reference));
  ++failures;
}

void expect_true(const std::string& name, const std::string& what, bool holds) {
  ++checks;
  if (holds) return;
  std::printf("topo_regs_header_check: %s: %s\n", name.c_str(), what.c_str());
  ++failures;
}

std::string indexed(const char* name, int index) { return std::string(name) + "[" + std::to_string(index) + "]"; }

uint32_t field_mask(int lsb, int width) { return static_cast<uint32_t>(((uint64_t{1} << width) - 1) << lsb); }

// REGISTER TABLE OF THE SPECIFICATION

struct Register {
  const char* name;
  uint32_t header;
  uint32_t model;
  uint32_t spec;
};

void check_fixed_registers() {
  namespace reg = topo::reg;
  const std::vector<Register> table = {
      {"ID", ZVJ_TOPO_ID, reg::kId, 0x000},
      {"VERSION", ZVJ_TOPO_VERSION, reg::kVersion, 0x004},
      {"CONTROL", ZVJ_TOPO_CONTROL, reg::kControl, 0x008},
      {"COMMIT", ZVJ_TOPO_COMMIT, reg::kCommit, 0x00C},
      {"STATUS", ZVJ_TOPO_STATUS, reg::kStatus, 0x010},
      {"STICKY", ZVJ_TOPO_STICKY, reg::kSticky, 0x014},
      {"FRAMES", ZVJ_TOPO_FRAMES, reg::kFrames, 0x020},
      {"MALFORMED", ZVJ_TOPO_MALFORMED, reg::kMalformed, 0x024},
      {"REFUSED", ZVJ_TOPO_REFUSED, reg::kRefused, 0x028},
      {"STRAY", ZVJ_TOPO_STRAY, reg::kStray, 0x02C},
      {"FIRED", ZVJ_TOPO_FIRED_BASE, reg::kFired, 0x040},
      {"ALGO", ZVJ_TOPO_ALGO_BASE, reg::kAlgo, 0x100},
  };
  for (const Register& entry : table) {
    expect(entry.name, "address against the model", entry.header, entry.model);
    expect(entry.name, "address against the register map", entry.header, entry.spec);
  }

  expect("ID", "value against the model", ZVJ_TOPO_ID_VALUE, reg::kIdValue);
  expect("ID", "value against the register map", ZVJ_TOPO_ID_VALUE, 0x5A565401u);
  expect("VERSION", "value against the model", ZVJ_TOPO_VERSION_VALUE, reg::kVersionValue);
  expect("VERSION", "value against the register map", ZVJ_TOPO_VERSION_VALUE, 0x00000100u);
}

void check_algorithm_registers() {
  namespace reg = topo::reg;
  expect("N_ALGO", "default against the model", ZVJ_TOPO_N_ALGO, topo::Params().n_algo);
  expect("N_ALGO", "largest legal value", ZVJ_TOPO_N_ALGO_MAX, 8);
  expect("FIRED", "stride", ZVJ_TOPO_FIRED_STRIDE, 4);
  expect("ALGO", "stride", ZVJ_TOPO_ALGO_STRIDE, 0x20);

  struct Word {
    const char* name;
    uint32_t header_offset;
    uint32_t model_offset;
    uint32_t spec_offset;
    uint32_t (*address)(int);
  };
  const std::vector<Word> words = {
      {"ALGO_CTRL", ZVJ_TOPO_ALGO_CTRL_OFFSET, reg::kAlgoCtrl, 0x00,
       [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_ALGO_CTRL(a)); }},
      {"LEG_A", ZVJ_TOPO_LEG_A_OFFSET, reg::kLegA, 0x04, [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_LEG_A(a)); }},
      {"LEG_A_ET", ZVJ_TOPO_LEG_A_ET_OFFSET, reg::kLegAEt, 0x08,
       [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_LEG_A_ET(a)); }},
      {"LEG_B", ZVJ_TOPO_LEG_B_OFFSET, reg::kLegB, 0x0C, [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_LEG_B(a)); }},
      {"LEG_B_ET", ZVJ_TOPO_LEG_B_ET_OFFSET, reg::kLegBEt, 0x10,
       [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_LEG_B_ET(a)); }},
      {"DELTA", ZVJ_TOPO_DELTA_OFFSET, reg::kDelta, 0x14, [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_DELTA(a)); }},
      {"DR2", ZVJ_TOPO_DR2_OFFSET, reg::kDr2, 0x18, [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_DR2(a)); }},
      {"MASS", ZVJ_TOPO_MASS_OFFSET, reg::kMass, 0x1C, [](int a) { return static_cast<uint32_t>(ZVJ_TOPO_MASS(a)); }},
  };
  for (const Word& word : words) {
    expect(word.name, "offset against the model", word.header_offset, word.model_offset);
    expect(word.name, "offset against the register map", word.header_offset, word.spec_offset);
  }

  // Every algorithm slot of the map, also those a reduced build leaves unmapped
  for (int a = 0; a < ZVJ_TOPO_N_ALGO_MAX; ++a) {
    const uint32_t index = static_cast<uint32_t>(a);
    expect(indexed("FIRED", a), "address against the model", ZVJ_TOPO_FIRED(a), reg::kFired + 4 * index);
    expect(indexed("FIRED", a), "address against the register map", ZVJ_TOPO_FIRED(a), 0x040 + 4 * index);
    expect(indexed("ALGO", a), "base against the register map", ZVJ_TOPO_ALGO(a), 0x100 + 0x20 * index);
    for (const Word& word : words) {
      const std::string name = indexed(word.name, a);
      expect(name, "address against the model", word.address(a), reg::kAlgo + 0x20 * index + word.model_offset);
      expect(name, "address against the register map", word.address(a), 0x100 + 0x20 * index + word.spec_offset);
    }
  }

  // The fixed registers and the FIRED words stay below the first algorithm
  expect_true("FIRED", "runs into the algorithm registers",
              ZVJ_TOPO_FIRED(ZVJ_TOPO_N_ALGO_MAX - 1) + 4 <= ZVJ_TOPO_ALGO_BASE);
}

// FIELD TABLE OF THE SPECIFICATION

struct Field {
  const char* name;
  uint32_t shift;
  uint32_t mask;
  int lsb;
  int width;
};

void check_fields(const char* register_name, const std::vector<Field>& fields) {
  uint32_t used = 0;
  for (const Field& field : fields) {
    const std::string name = std::string(register_name) + "." + field.name;
    expect(name, "shift", field.shift, static_cast<uint32_t>(field.lsb));
    expect(name, "mask", field.mask, field_mask(field.lsb, field.width));
    expect_true(name, "mask does not start at the shift",
                field.shift < 32 && field.mask != 0 && (field.mask >> field.shift & 1u) != 0 &&
                    (field.mask & ((1u << field.shift) - 1u)) == 0);
    expect_true(name, "overlaps another field of the register", (used & field.mask) == 0);
    used |= field.mask;
  }
}

void check_all_fields() {
  check_fields("VERSION", {
                              {"MINOR", ZVJ_TOPO_VERSION_MINOR_SHIFT, ZVJ_TOPO_VERSION_MINOR_MASK, 0, 8},
                              {"MAJOR", ZVJ_TOPO_VERSION_MAJOR_SHIFT, ZVJ_TOPO_VERSION_MAJOR_MASK, 8, 8},
                          });
  check_fields("CONTROL", {{"CLEAR", ZVJ_TOPO_CONTROL_CLEAR_SHIFT, ZVJ_TOPO_CONTROL_CLEAR_MASK, 0, 1}});
  check_fields("COMMIT", {{"COMMIT", ZVJ_TOPO_COMMIT_COMMIT_SHIFT, ZVJ_TOPO_COMMIT_COMMIT_MASK, 0, 1}});
  check_fields("STATUS", {{"PENDING", ZVJ_TOPO_STATUS_PENDING_SHIFT, ZVJ_TOPO_STATUS_PENDING_MASK, 0, 1}});
  check_fields("STICKY", {
                             {"MALFORMED", ZVJ_TOPO_STICKY_MALFORMED_SHIFT, ZVJ_TOPO_STICKY_MALFORMED_MASK, 0, 1},
                             {"REFUSED", ZVJ_TOPO_STICKY_REFUSED_SHIFT, ZVJ_TOPO_STICKY_REFUSED_MASK, 1, 1},
                             {"STRAY", ZVJ_TOPO_STICKY_STRAY_SHIFT, ZVJ_TOPO_STICKY_STRAY_MASK, 2, 1},
                             {"INDEX", ZVJ_TOPO_STICKY_INDEX_SHIFT, ZVJ_TOPO_STICKY_INDEX_MASK, 3, 1},
                         });
  check_fields("ALGO_CTRL", {{"ENABLE", ZVJ_TOPO_ALGO_CTRL_ENABLE_SHIFT, ZVJ_TOPO_ALGO_CTRL_ENABLE_MASK, 0, 1}});
  check_fields("LEG", {
                          {"LIST", ZVJ_TOPO_LEG_LIST_SHIFT, ZVJ_TOPO_LEG_LIST_MASK, 0, 2},
                          {"RANK", ZVJ_TOPO_LEG_RANK_SHIFT, ZVJ_TOPO_LEG_RANK_MASK, 4, 4},
                          {"ISO", ZVJ_TOPO_LEG_ISO_SHIFT, ZVJ_TOPO_LEG_ISO_MASK, 8, 1},
                          {"ETA_MIN", ZVJ_TOPO_LEG_ETA_MIN_SHIFT, ZVJ_TOPO_LEG_ETA_MIN_MASK, 16, 6},
                          {"ETA_MAX", ZVJ_TOPO_LEG_ETA_MAX_SHIFT, ZVJ_TOPO_LEG_ETA_MAX_MASK, 24, 6},
                      });
  check_fields("LEG_ET", {{"ET_MIN", ZVJ_TOPO_LEG_ET_MIN_SHIFT, ZVJ_TOPO_LEG_ET_MIN_MASK, 0, 16}});
  check_fields("DELTA", {
                            {"DETA_MIN", ZVJ_TOPO_DELTA_DETA_MIN_SHIFT, ZVJ_TOPO_DELTA_DETA_MIN_MASK, 0, 6},
                            {"DETA_MAX", ZVJ_TOPO_DELTA_DETA_MAX_SHIFT, ZVJ_TOPO_DELTA_DETA_MAX_MASK, 8, 6},
                            {"DPHI_MIN", ZVJ_TOPO_DELTA_DPHI_MIN_SHIFT, ZVJ_TOPO_DELTA_DPHI_MIN_MASK, 16, 6},
                            {"DPHI_MAX", ZVJ_TOPO_DELTA_DPHI_MAX_SHIFT, ZVJ_TOPO_DELTA_DPHI_MAX_MASK, 24, 6},
                        });
  check_fields("DR2", {
                          {"DR2_MIN", ZVJ_TOPO_DR2_MIN_SHIFT, ZVJ_TOPO_DR2_MIN_MASK, 0, 13},
                          {"DR2_MAX", ZVJ_TOPO_DR2_MAX_SHIFT, ZVJ_TOPO_DR2_MAX_MASK, 16, 13},
                      });
  check_fields("MASS", {
                           {"MASS_MIN", ZVJ_TOPO_MASS_MIN_SHIFT, ZVJ_TOPO_MASS_MIN_MASK, 0, 16},
                           {"MASS_MAX", ZVJ_TOPO_MASS_MAX_SHIFT, ZVJ_TOPO_MASS_MAX_MASK, 16, 16},
                       });

  // VERSION reads MAJOR 1, MINOR 0
  expect("VERSION.MINOR", "value", (ZVJ_TOPO_VERSION_VALUE & ZVJ_TOPO_VERSION_MINOR_MASK) >> ZVJ_TOPO_VERSION_MINOR_SHIFT,
         0);
  expect("VERSION.MAJOR", "value", (ZVJ_TOPO_VERSION_VALUE & ZVJ_TOPO_VERSION_MAJOR_MASK) >> ZVJ_TOPO_VERSION_MAJOR_SHIFT,
         1);
}

void check_lists() {
  expect("LIST_JET", "code against the model", ZVJ_TOPO_LIST_JET, topo::kJet);
  expect("LIST_EG", "code against the model", ZVJ_TOPO_LIST_EG, topo::kEg);
  expect("LIST_TAU", "code against the model", ZVJ_TOPO_LIST_TAU, topo::kTau);
  expect("LIST_NONE", "code against the model", ZVJ_TOPO_LIST_NONE, topo::kNone);
  expect("LIST_JET", "code against the register map", ZVJ_TOPO_LIST_JET, 0);
  expect("LIST_EG", "code against the register map", ZVJ_TOPO_LIST_EG, 1);
  expect("LIST_TAU", "code against the register map", ZVJ_TOPO_LIST_TAU, 2);
  expect("LIST_NONE", "code against the register map", ZVJ_TOPO_LIST_NONE, 3);
  expect_true("LIST", "codes do not fit the LIST field",
              ((ZVJ_TOPO_LIST_NONE << ZVJ_TOPO_LEG_LIST_SHIFT) & ~ZVJ_TOPO_LEG_LIST_MASK) == 0);
}

// MASS CODE

// A mass of k * 2^-s GeV has V = k^2 * 2^(19 - 2s) exactly, so e and f come
// from the bits of k^2 in integer arithmetic. Returns -1 where e does not fit
// the 6-bit exponent.
int exact_mass_code(uint64_t k, int s) {
  const uint64_t square = k * k;
  int top = 63;
  while ((square >> top & 1u) == 0) --top;
  const int exponent = top + 19 - 2 * s;
  if (exponent < 0 || exponent > 63) return -1;
  const uint64_t fraction = top >= 10 ? square >> (top - 10) : square << (10 - top);
  return (exponent << 10) | static_cast<int>(fraction & 0x3FF);
}

// The formula evaluated in long double, with floor(log2 V) confirmed against
// powers of two so that a rounded logarithm cannot move e.
int float_mass_code(double mass) {
  const long double v = static_cast<long double>(mass) * mass * 524288.0L;
  long double exponent = std::floor(std::log2(v));
  if (std::exp2(exponent) > v) exponent -= 1;
  if (std::exp2(exponent + 1) <= v) exponent += 1;
  if (exponent < 0 || exponent > 63) return -1;
  const long double fraction = std::floor((v / std::exp2(exponent) - 1) * 1024);
  return (static_cast<int>(exponent) << 10) | static_cast<int>(fraction);
}

// Squared mass that a code stands for, in GeV^2
double code_gev2(uint32_t code) {
  return std::ldexp(1.0 + static_cast<double>(code & 0x3FF) / 1024.0, static_cast<int>(code >> 10) - 19);
}

void check_mass_code() {
  int compared = 0;

  // Masses with an exact V, on and next to the powers of two
  for (int s : {0, 3, 7, 10, 16, 24}) {
    std::vector<uint64_t> ks;
    for (int j = 0; j < 26; ++j)
      for (int d : {-1, 0, 1}) {
        const int64_t k = (int64_t{1} << j) + d;
        if (k >= 1) ks.push_back(static_cast<uint64_t>(k));
      }
    uint64_t lcg = 0x9E3779B97F4A7C15u ^ static_cast<uint64_t>(s);
    for (int n = 0; n < 40; ++n) {
      lcg = lcg * 6364136223846793005u + 1442695040888963407u;
      ks.push_back(1 + (lcg >> 40));
    }
    for (uint64_t k : ks) {
      const int expected = exact_mass_code(k, s);
      if (expected < 0) continue;
      const double mass = std::ldexp(static_cast<double>(k), -s);
      const std::string name = "mass " + std::to_string(k) + " * 2^-" + std::to_string(s) + " GeV";
      expect(name, "code", zvj_topo_mass_code(mass), static_cast<uint32_t>(expected));
      ++compared;
    }
  }

  // Decimal masses from 50 MeV to 3 TeV, and a few of physics
  std::vector<double> masses = {0.1396, 0.4977, 0.9383, 3.0969, 9.4603, 80.379, 91.1876, 125.25, 172.76, 1000.0};
  for (double mass = 0.05; mass < 3000.0; mass *= 1.05) masses.push_back(mass);
  std::vector<std::pair<double, uint32_t>> sweep;
  for (double mass : masses) {
    const int expected = float_mass_code(mass);
    const uint32_t code = zvj_topo_mass_code(mass);
    const std::string name = "mass " + std::to_string(mass) + " GeV";
    if (expected >= 0) {
      expect(name, "code", code, static_cast<uint32_t>(expected));
      ++compared;
    }

    // The code stands for the largest value on its grid at or below m^2
    const double square = mass * mass;
    expect_true(name, "code stands for more than m^2", code_gev2(code) <= square);
    expect_true(name, "next code does not stand for more than m^2", code_gev2(code + 1) > square);
    sweep.emplace_back(mass, code);
  }

  // Codes grow with the mass
  std::sort(sweep.begin(), sweep.end());
  for (size_t n = 1; n < sweep.size(); ++n)
    expect_true("mass " + std::to_string(sweep[n].first) + " GeV", "code below that of a smaller mass",
                sweep[n].second >= sweep[n - 1].second);

  expect_true("mass code", "fewer than a few hundred masses compared", compared >= 300);
}

}  // namespace

int main() {
  check_fixed_registers();
  check_algorithm_registers();
  check_all_fields();
  check_lists();
  check_mass_code();

  if (failures) {
    std::printf("topo_regs_header_check: %d differences in %d checks\n", failures, checks);
    return 1;
  }
  std::printf("topo_regs_header_check: %d checks passed\n", checks);
  return 0;
}
