#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vzvj_cordic.h"
#include "unit_tb.h"
#include "verilated.h"

#ifndef ZVJ_HAVE_MODEL
#error "cordic_tb takes its expected values from dv/model/zvj_model.cpp"
#endif
#include "zvj_model.h"

#ifndef ZVJ_CORDIC_IN_W
#define ZVJ_CORDIC_IN_W 42
#endif

using namespace unit;

namespace {

// UNIT CONSTANTS
constexpr int IN_W = ZVJ_CORDIC_IN_W;
constexpr int MAG_W = 25;
constexpr int ANGLE_W = 12;
constexpr int LATENCY = 16;
constexpr int ITERATIONS = 13;
constexpr int64_t GAIN = 19898;
constexpr int64_t IN_MAX = (int64_t{1} << (IN_W - 1)) - 1;
constexpr int64_t IN_MIN = -(int64_t{1} << (IN_W - 1));
constexpr int64_t X0_MAX = IN_MAX >> 8;  // largest CORDIC input after the shift
constexpr uint32_t MAG_MAX = (1u << MAG_W) - 1;
constexpr double MAG_STEP_GEV = 0.125;
constexpr double IN_STEP_GEV = 1.0 / 65536.0;
constexpr double TWO_PI = 6.28318530717958647692;
constexpr double ANGLE_STEP = TWO_PI / (1 << ANGLE_W);  // radians per output LSB
constexpr int64_t SATURATION_KNEE = int64_t{1} << 38;  // |X| where the magnitude reaches 2^25

// Integer truncation in the input shift and in the 13 iterations can tilt
// the final vector by up to about 14 * sqrt(2) LSB of x0. The angle check
// adds 20 / |v0| radians, which only matters for small vectors.
constexpr double QUANTISATION_LSB = 20.0;

static_assert(IN_W > 9 && IN_W <= 56, "IN_W range of this testbench");
static_assert(sizeof(Vzvj_cordic::i_x) == port_bytes(IN_W), "IN_W of the build");
static_assert(sizeof(Vzvj_cordic::o_magnitude) == port_bytes(MAG_W), "magnitude width");
static_assert(sizeof(Vzvj_cordic::o_angle) == port_bytes(ANGLE_W), "angle width");

struct Result {
  uint32_t magnitude = 0;
  uint32_t angle = 0;
  bool operator==(const Result& other) const {
    return magnitude == other.magnitude && angle == other.angle;
  }
  bool operator!=(const Result& other) const { return !(*this == other); }
};

struct Vector {
  int64_t x = 0;
  int64_t y = 0;
  std::string group;
  bool from_sums = false;
  Result sums_result;  // MET or MHT fields of zvj::compute_sums
  Result expect;
};

// SPEC CORDIC, kept apart from the model as a cross-check
int64_t angle_constant(int i) {
  return std::llround(65536.0 * std::atan(std::ldexp(1.0, -i)) / TWO_PI);
}

Result spec_cordic(int64_t x_in, int64_t y_in) {
  const int64_t x0 = x_in >> 8;
  const int64_t y0 = y_in >> 8;
  const bool flip = x0 < 0;
  int64_t x = flip ? -x0 : x0;
  int64_t y = flip ? -y0 : y0;
  int64_t z = flip ? 32768 : 0;

  for (int i = 0; i < ITERATIONS; ++i) {
    const int64_t x_step = x >> i;
    const int64_t y_step = y >> i;
    if (y >= 0) {
      x += y_step;
      y -= x_step;
      z += angle_constant(i);
    } else {
      x -= y_step;
      y += x_step;
      z -= angle_constant(i);
    }
  }

  Result result;
  result.magnitude = static_cast<uint32_t>(
      std::min<int64_t>((x * GAIN + (int64_t{1} << 19)) >> 20, MAG_MAX));
  result.angle = static_cast<uint32_t>(((z + 8) >> 4) & ((1 << ANGLE_W) - 1));
  return result;
}

Result model_cordic(int64_t x, int64_t y) {
  Result result;
  zvj::cordic(x, y, result.magnitude, result.angle);
  return result;
}

// ANGLE BOUND
double constant_rounding_turns() {
  double total = 0.0;
  for (int i = 0; i < ITERATIONS; ++i)
    total += std::fabs(angle_constant(i) - 65536.0 * std::atan(std::ldexp(1.0, -i)) / TWO_PI);
  return total / 65536.0;
}

// Radians. One output LSB, the residual rotation left after 13 iterations,
// the rounding of the A[i] constants, and the integer truncation term.
double angle_bound(int64_t x, int64_t y) {
  static const double fixed = ANGLE_STEP + std::atan(std::ldexp(1.0, -(ITERATIONS - 1))) +
                              constant_rounding_turns() * TWO_PI;
  const double length = std::hypot(static_cast<double>(x), static_cast<double>(y)) / 256.0;
  return fixed + QUANTISATION_LSB / length;
}

// INPUT GENERATORS
int64_t clamp_input(int64_t value) { return std::min(std::max(value, IN_MIN), IN_MAX); }

int64_t sign_extend(uint64_t bits) {
  const int shift = 64 - IN_W;
  return static_cast<int64_t>(bits << shift) >> shift;
}

int64_t uniform_input(std::mt19937_64& rng) { return sign_extend(rng()); }

int64_t scaled_input(std::mt19937_64& rng) {
  const int bits = static_cast<int>(rng() % IN_W);
  const uint64_t span = uint64_t{1} << bits;
  return static_cast<int64_t>(rng() % (2 * span)) - static_cast<int64_t>(span);
}

int64_t in_range(std::mt19937_64& rng, int64_t low, int64_t high) {
  return low + static_cast<int64_t>(rng() % static_cast<uint64_t>(high - low + 1));
}

Vector make_vector(int64_t x, int64_t y, const std::string& group) {
  Vector vector;
  vector.x = clamp_input(x);
  vector.y = clamp_input(y);
  vector.group = group;
  return vector;
}

// SUMS EVENTS
enum class SumsPattern { kRandom, kCancel, kFullGrid, kOneLane, kOneTowerShort };

zvj::CalEvent empty_event() {
  zvj::CalEvent cal;
  cal.n_eta = N_ETA;
  cal.n_phi = N_PHI;
  cal.tower.assign(N_ETA * N_PHI, zvj::Tower{});
  cal.rho.assign(N_ETA, 0);
  return cal;
}

void set_et(zvj::CalEvent& cal, int eta, int phi, uint32_t et) {
  cal.tower[phi * N_ETA + eta].et = static_cast<uint16_t>(et);
}

void push_sums(std::vector<Vector>& out, const zvj::CalEvent& cal,
               const std::vector<zvj::Jet>& jets, const zvj::Thresholds& thresholds,
               const std::string& group) {
  const zvj::Sums sums = zvj::compute_sums(cal, thresholds, jets);
  const int64_t pairs[2][2] = {{sums.met_x, sums.met_y}, {sums.mht_x, sums.mht_y}};
  const Result results[2] = {{sums.met, sums.met_phi}, {sums.mht, sums.mht_phi}};
  for (int kind = 0; kind < 2; ++kind) {
    Vector vector;
    vector.x = pairs[kind][0];
    vector.y = pairs[kind][1];
    vector.group = group + (kind == 0 ? "_met" : "_mht");
    vector.from_sums = true;
    vector.sums_result = results[kind];
    out.push_back(vector);
  }
}

// The jet count stays within what zvj_sums sizes its MHT vector for.
constexpr int MAX_JETS = N_ETA * N_JET_LANES;
constexpr uint32_t TOWER_ET_MAX = 1022;
constexpr uint32_t JET_ET_MAX = 0xFFFF;

void sums_event(std::vector<Vector>& out, std::mt19937_64& rng, SumsPattern pattern) {
  zvj::CalEvent cal = empty_event();
  std::vector<zvj::Jet> jets;
  zvj::Thresholds thresholds;
  thresholds.met_threshold = static_cast<uint32_t>(rng() % 4);
  thresholds.ht_threshold = static_cast<uint32_t>(rng() % 48);
  const int half = N_PHI / 2;
  std::string group;

  switch (pattern) {
    case SumsPattern::kRandom: {
      group = "sums_random";
      const uint64_t occupancy = 1 + rng() % 100;
      for (int phi = 0; phi < N_PHI; ++phi)
        for (int eta = 0; eta < N_ETA; ++eta)
          if (rng() % 100 < occupancy) set_et(cal, eta, phi, rng() % (TOWER_ET_MAX + 1));
      const int count = static_cast<int>(rng() % (MAX_JETS + 1));
      for (int j = 0; j < count; ++j) {
        zvj::Jet jet;
        jet.phi = static_cast<int>(rng() % N_PHI);
        jet.et = rng() % 8 == 0 ? JET_ET_MAX : static_cast<uint32_t>(rng() % (JET_ET_MAX + 1));
        jets.push_back(jet);
      }
      break;
    }

    // Opposite lanes carry almost the same ET, so large sums nearly cancel.
    case SumsPattern::kCancel: {
      group = "sums_cancel";
      for (int phi = 0; phi < half; ++phi)
        for (int eta = 0; eta < N_ETA; ++eta) {
          const uint32_t et = static_cast<uint32_t>(rng() % (TOWER_ET_MAX + 1));
          set_et(cal, eta, phi, et);
          set_et(cal, eta, phi + half, et);
        }
      const int nudges = 1 + static_cast<int>(rng() % 3);
      for (int n = 0; n < nudges; ++n) {
        const int eta = static_cast<int>(rng() % N_ETA);
        const int phi = static_cast<int>(rng() % N_PHI);
        const uint32_t et = cal.at(eta, phi).et;
        set_et(cal, eta, phi, et == 0 ? 1 : et - 1);
      }
      for (int j = 0; j + 1 < MAX_JETS; j += 2) {
        zvj::Jet jet;
        jet.phi = static_cast<int>(rng() % half);
        jet.et = JET_ET_MAX - static_cast<uint32_t>(rng() % 4);
        jets.push_back(jet);
        jet.phi += half;
        jets.push_back(jet);
      }
      jets.back().et -= 1 + static_cast<uint32_t>(rng() % 2);
      thresholds.met_threshold = 0;
      thresholds.ht_threshold = 0;
      break;
    }

    case SumsPattern::kFullGrid: {
      group = "sums_full_grid";
      for (int phi = 0; phi < N_PHI; ++phi)
        for (int eta = 0; eta < N_ETA; ++eta) set_et(cal, eta, phi, TOWER_ET_MAX);
      for (int j = 0; j < MAX_JETS; ++j) {
        zvj::Jet jet;
        jet.phi = j % N_PHI;
        jet.et = JET_ET_MAX;
        jets.push_back(jet);
      }
      break;
    }

    case SumsPattern::kOneLane: {
      group = "sums_one_lane";
      const int phi = static_cast<int>(rng() % N_PHI);
      const int towers = 1 + static_cast<int>(rng() % N_ETA);
      for (int eta = 0; eta < towers; ++eta)
        set_et(cal, eta, phi, 1 + rng() % TOWER_ET_MAX);
      zvj::Jet jet;
      jet.phi = phi;
      jet.et = JET_ET_MAX;
      jets.push_back(jet);
      break;
    }

    case SumsPattern::kOneTowerShort: {
      group = "sums_one_short";
      for (int phi = 0; phi < N_PHI; ++phi)
        for (int eta = 0; eta < N_ETA; ++eta) set_et(cal, eta, phi, TOWER_ET_MAX);
      set_et(cal, static_cast<int>(rng() % N_ETA), static_cast<int>(rng() % N_PHI),
             TOWER_ET_MAX - 1);
      break;
    }
  }

  push_sums(out, cal, jets, thresholds, group);
}

// DIRECTED VECTORS
std::vector<Vector> directed_vectors(std::mt19937_64& rng) {
  std::vector<Vector> list;
  auto add = [&list](int64_t x, int64_t y, const char* group) {
    list.push_back(make_vector(x, y, group));
  };

  // Zero and sub-LSB vectors
  add(0, 0, "zero");
  add(255, 255, "sub_lsb");
  add(255, 0, "sub_lsb");
  add(0, 255, "sub_lsb");
  add(-1, 0, "sub_lsb");
  add(0, -1, "sub_lsb");
  add(-1, -1, "sub_lsb");
  add(-256, 0, "sub_lsb");
  add(0, -256, "sub_lsb");

  // Single LSB of x0 and y0, and of the raw inputs
  for (int dx = -1; dx <= 1; ++dx)
    for (int dy = -1; dy <= 1; ++dy) {
      add(dx * 256, dy * 256, "single_lsb");
      add(dx, dy, "single_lsb");
      add(dx * 256 + 255, dy * 256 + 255, "single_lsb");
    }

  // Axes in both directions
  const int64_t lengths[] = {1, 2, 3, 7, 100, 4095, int64_t{1} << 20, int64_t{1} << 28,
                             X0_MAX - 1, X0_MAX};
  for (int64_t m : lengths) {
    const int64_t raw = m * 256;
    add(raw, 0, "axis");
    add(-raw, 0, "axis");
    add(0, raw, "axis");
    add(0, -raw, "axis");
    add(raw + 255, 255, "axis");
    add(-raw - 1, -1, "axis");
  }

  // Quadrant boundaries and both neighbours, in x0 steps and in raw steps
  for (int64_t m : lengths) {
    const int64_t raw = m * 256;
    for (int64_t side : {-256, -1, 0, 255, 256}) {
      add(raw, side, "boundary");
      add(-raw, side, "boundary");
      add(side, raw, "boundary");
      add(side, -raw, "boundary");
    }
  }

  // Diagonals and their neighbours
  for (int64_t m : lengths) {
    const int64_t raw = m * 256;
    for (int64_t step : {-256, 0, 256}) {
      add(raw, raw + step, "diagonal");
      add(-raw, raw + step, "diagonal");
      add(-raw, -raw + step, "diagonal");
      add(raw, -raw + step, "diagonal");
    }
  }

  // Full scale of IN_W
  const int64_t extremes[] = {IN_MAX, IN_MIN, IN_MAX - 255, IN_MIN + 255, IN_MIN + 256,
                              IN_MAX / 2, IN_MIN / 2, 0, -1, 256};
  for (int64_t x : extremes)
    for (int64_t y : extremes) add(x, y, "full_scale");

  // Magnitude clamp at 2^25 - 1
  const double diagonal_knee = static_cast<double>(SATURATION_KNEE) / std::sqrt(2.0);
  for (int64_t offset : {-(int64_t{1} << 20), -(int64_t{1} << 14), -(int64_t{1} << 13),
                         int64_t{-256}, int64_t{0}, int64_t{256}, int64_t{1} << 13,
                         int64_t{1} << 20}) {
    add(SATURATION_KNEE + offset, 0, "saturation");
    add(0, -SATURATION_KNEE - offset, "saturation");
    add(-SATURATION_KNEE - offset, 0, "saturation");
    const int64_t d = std::llround(diagonal_knee) + offset;
    add(d, d, "saturation");
    add(-d, d, "saturation");
  }

  // Near-cancelling sums
  for (SumsPattern pattern : {SumsPattern::kFullGrid, SumsPattern::kOneTowerShort,
                              SumsPattern::kCancel, SumsPattern::kOneTowerShort,
                              SumsPattern::kCancel, SumsPattern::kOneLane})
    sums_event(list, rng, pattern);

  return list;
}

// RANDOM BURSTS
enum class Kind {
  kUniform,
  kScaled,
  kPolar,
  kBoundary,
  kTiny,
  kFullScale,
  kSums,
  kCancel,
  kCount
};

void random_vectors(std::vector<Vector>& out, std::mt19937_64& rng, Kind kind, int count) {
  for (int n = 0; n < count; ++n) {
    switch (kind) {
      case Kind::kUniform:
        out.push_back(make_vector(uniform_input(rng), uniform_input(rng), "uniform"));
        break;

      case Kind::kScaled:
        out.push_back(make_vector(scaled_input(rng), scaled_input(rng), "scaled"));
        break;

      case Kind::kPolar: {
        const double length = std::ldexp(1.0, -1) *
                              std::exp2(std::uniform_real_distribution<double>(0, IN_W - 1)(rng));
        const double angle = std::uniform_real_distribution<double>(0, TWO_PI)(rng);
        out.push_back(make_vector(std::llround(length * std::cos(angle)),
                                  std::llround(length * std::sin(angle)), "polar"));
        break;
      }

      case Kind::kBoundary: {
        const int octant = static_cast<int>(rng() % 8);
        const int64_t m = std::abs(scaled_input(rng)) / 2;
        const int64_t along = octant % 2 == 0 ? m : m * 7071 / 10000;
        const int dx[8] = {1, 1, 0, -1, -1, -1, 0, 1};
        const int dy[8] = {0, 1, 1, 1, 0, -1, -1, -1};
        const int64_t jitter_x = in_range(rng, -600, 600);
        const int64_t jitter_y = in_range(rng, -600, 600);
        out.push_back(make_vector(dx[octant] * along + jitter_x, dy[octant] * along + jitter_y,
                                  "boundary"));
        break;
      }

      case Kind::kTiny:
        out.push_back(make_vector(in_range(rng, -2048, 2048), in_range(rng, -2048, 2048), "tiny"));
        break;

      case Kind::kFullScale: {
        auto edge = [&rng]() {
          const int64_t slack = in_range(rng, 0, 1024);
          switch (rng() % 3) {
            case 0: return IN_MAX - slack;
            case 1: return IN_MIN + slack;
            default: return uniform_input(rng);
          }
        };
        const int64_t x = edge();
        const int64_t y = edge();
        out.push_back(make_vector(x, y, "full_scale"));
        break;
      }

      case Kind::kSums:
        sums_event(out, rng, rng() % 4 == 0 ? SumsPattern::kOneLane : SumsPattern::kRandom);
        ++n;
        break;

      case Kind::kCancel:
        sums_event(out, rng, rng() % 4 == 0 ? SumsPattern::kOneTowerShort : SumsPattern::kCancel);
        ++n;
        break;

      case Kind::kCount:
        break;
    }
  }
}

// SCHEDULE
struct Slot {
  int vector = -1;
  bool reset = false;
};

enum class Spacing { kBackToBack, kShortGaps, kLongGaps };

void schedule_vectors(std::vector<Slot>& schedule, int first, int count, Spacing spacing,
                      std::mt19937_64& rng) {
  for (int n = 0; n < count; ++n) {
    int gap = 0;
    if (spacing == Spacing::kShortGaps) gap = static_cast<int>(rng() % 4);
    if (spacing == Spacing::kLongGaps) gap = rng() % 3 == 0 ? 0 : static_cast<int>(rng() % 30);
    schedule.resize(schedule.size() + gap);
    Slot slot;
    slot.vector = first + n;
    schedule.push_back(slot);
  }
}

void schedule_reset(std::vector<Slot>& schedule, int cycles) {
  Slot slot;
  slot.reset = true;
  schedule.insert(schedule.end(), cycles, slot);
}

// DUT ACCESS
void drive(Vzvj_cordic& dut, bool reset, bool valid, int64_t x, int64_t y) {
  dut.i_rst_n = !reset;
  dut.i_valid = valid;
  clear(dut.i_x);
  clear(dut.i_y);
  put_bits(dut.i_x, 0, IN_W, static_cast<uint64_t>(x));
  put_bits(dut.i_y, 0, IN_W, static_cast<uint64_t>(y));
}

std::string vector_text(const Vector& vector) {
  char text[160];
  std::snprintf(text, sizeof text, "%s X=%lld Y=%lld", vector.group.c_str(),
                static_cast<long long>(vector.x), static_cast<long long>(vector.y));
  return text;
}

std::string result_text(const Result& result) {
  char text[64];
  std::snprintf(text, sizeof text, "mag=%u angle=%u", result.magnitude, result.angle);
  return text;
}

// RESULT BOOKKEEPING
class Tally {
 public:
  explicit Tally(const Options& options) : options_(options) {}

  void fail(int index, const std::string& text) {
    if (index >= 0) {
      if (failed_.size() <= static_cast<size_t>(index)) failed_.resize(index + 1, false);
      failed_[index] = true;
    } else {
      ++other_;
    }
    if (messages_ >= options_.max_messages) return;
    ++messages_;
    std::printf("cordic_tb: FAIL test=%s seed=%llu vector=%d %s\n", options_.test.c_str(),
                static_cast<unsigned long long>(options_.seed), index, text.c_str());
  }

  bool failed(int index) const {
    return index < static_cast<int>(failed_.size()) && failed_[index];
  }
  int other() const { return other_; }

 private:
  const Options& options_;
  std::vector<bool> failed_;
  int other_ = 0;
  int messages_ = 0;
};

struct Worst {
  double error = -1.0;
  double bound = 0.0;
  int index = -1;
};

struct Checker {
  const std::vector<Vector>& vectors;
  Tally& tally;
  Worst magnitude;  // largest error in GeV
  Worst magnitude_share;  // largest error against its bound
  Worst angle;
  int saturated = 0;
  int flipped = 0;

  void check(int index, const Result& seen) {
    const Vector& vector = vectors[index];
    const Result& expect = vector.expect;
    if (seen != expect)
      tally.fail(index, vector_text(vector) + ": model " + result_text(expect) + ", rtl " +
                            result_text(seen));

    // Magnitude against double precision, clamp included
    const double exact =
        std::hypot(static_cast<double>(vector.x), static_cast<double>(vector.y)) * IN_STEP_GEV;
    const double target = std::min(exact, MAG_MAX * MAG_STEP_GEV);
    const double error = std::fabs(seen.magnitude * MAG_STEP_GEV - target);
    const double bound = 0.25 + 0.002 * target;
    if (error > magnitude.error) magnitude = Worst{error, bound, index};
    if (error / bound > magnitude_share.error / std::max(magnitude_share.bound, 1e-30))
      magnitude_share = Worst{error, bound, index};
    if (error > bound) {
      char text[128];
      std::snprintf(text, sizeof text, ": magnitude %.4f GeV, exact %.4f GeV, bound %.4f GeV",
                    seen.magnitude * MAG_STEP_GEV, target, bound);
      tally.fail(index, vector_text(vector) + text);
    }

    if (vector.x == 0 && vector.y == 0 && seen.magnitude != 0)
      tally.fail(index, vector_text(vector) + ": zero vector, " + result_text(seen));

    saturated += seen.magnitude == MAG_MAX ? 1 : 0;
    flipped += (vector.x >> 8) < 0 ? 1 : 0;

    // Angle against atan2, counterclockwise, 4096 per turn
    if (vector.x == 0 && vector.y == 0) return;
    double exact_angle = std::atan2(static_cast<double>(vector.y), static_cast<double>(vector.x));
    if (exact_angle < 0) exact_angle += TWO_PI;
    double difference = std::fabs(seen.angle * ANGLE_STEP - exact_angle);
    difference = std::min(difference, TWO_PI - difference);
    const double limit = angle_bound(vector.x, vector.y);
    if (difference / limit > angle.error / std::max(angle.bound, 1e-30))
      angle = Worst{difference, limit, index};
    if (difference > limit) {
      char text[128];
      std::snprintf(text, sizeof text, ": angle off by %.3f LSB, bound %.3f LSB",
                    difference / ANGLE_STEP, limit / ANGLE_STEP);
      tally.fail(index, vector_text(vector) + text);
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const Options options = parse_options(*context);
  auto dut = std::make_unique<Vzvj_cordic>(context.get(), "cordic");
  std::mt19937_64 rng(options.seed);
  Tally tally(options);

  // VECTORS AND SCHEDULE
  std::vector<Vector> vectors;
  std::vector<Slot> schedule;
  schedule_reset(schedule, 5);

  if (options.test == "directed") {
    vectors = directed_vectors(rng);
    const int count = static_cast<int>(vectors.size());
    schedule_vectors(schedule, 0, count, Spacing::kBackToBack, rng);
    schedule.resize(schedule.size() + LATENCY + 3);
    const std::vector<Vector> again(vectors);
    vectors.insert(vectors.end(), again.begin(), again.end());
    schedule_vectors(schedule, count, count, Spacing::kShortGaps, rng);

    // Reset right behind a full pipeline, then a short reset inside a burst
    int first = static_cast<int>(vectors.size());
    random_vectors(vectors, rng, Kind::kUniform, 40);
    schedule_vectors(schedule, first, 40, Spacing::kBackToBack, rng);
    schedule_reset(schedule, 3);
    first = static_cast<int>(vectors.size());
    random_vectors(vectors, rng, Kind::kScaled, 60);
    schedule_vectors(schedule, first, 30, Spacing::kBackToBack, rng);
    schedule_reset(schedule, 1);
    schedule_vectors(schedule, first + 30, 30, Spacing::kBackToBack, rng);
  } else if (options.test != "random") {
    std::printf("cordic_tb: unknown test %s\n", options.test.c_str());
    return 2;
  }

  // Each burst is one kind with its own spacing. A few bursts end in a reset
  // while their vectors are still in the pipeline.
  const int bursts = options.test == "random" ? options.events : 0;
  for (int burst = 0; burst < bursts; ++burst) {
    const int first = static_cast<int>(vectors.size());
    const Kind kind = static_cast<Kind>(rng() % static_cast<int>(Kind::kCount));
    random_vectors(vectors, rng, kind, 8 + static_cast<int>(rng() % 120));
    const int count = static_cast<int>(vectors.size()) - first;
    const Spacing spacing = static_cast<Spacing>(rng() % 3);
    schedule.resize(schedule.size() + rng() % 8);
    schedule_vectors(schedule, first, count, spacing, rng);
    if (rng() % 25 == 0) {
      schedule.resize(schedule.size() + rng() % (LATENCY + 2));
      schedule_reset(schedule, 1 + static_cast<int>(rng() % 4));
    }
  }
  schedule.resize(schedule.size() + LATENCY + 4);

  // EXPECTED VALUES
  int reference_errors = 0;
  for (size_t i = 0; i < vectors.size(); ++i) {
    Vector& vector = vectors[i];
    if (vector.x < IN_MIN || vector.x > IN_MAX || vector.y < IN_MIN || vector.y > IN_MAX) {
      tally.fail(static_cast<int>(i), vector_text(vector) + ": input outside IN_W");
      ++reference_errors;
    }
    vector.expect = model_cordic(vector.x, vector.y);
    const Result spec = spec_cordic(vector.x, vector.y);
    if (spec != vector.expect) {
      tally.fail(static_cast<int>(i), vector_text(vector) + ": zvj::cordic " +
                                          result_text(vector.expect) + ", spec " +
                                          result_text(spec));
      ++reference_errors;
    }
    if (vector.from_sums && vector.sums_result != vector.expect) {
      tally.fail(static_cast<int>(i), vector_text(vector) + ": zvj::compute_sums " +
                                          result_text(vector.sums_result) + ", zvj::cordic " +
                                          result_text(vector.expect));
      ++reference_errors;
    }
  }

  // A vector taken in cycle c leaves in cycle c + LATENCY unless a reset is
  // sampled in between.
  const int end_cycle = static_cast<int>(schedule.size());
  std::vector<int> due(end_cycle + LATENCY + 1, -1);
  std::vector<int> resets_before(end_cycle + 1, 0);
  for (int c = 0; c < end_cycle; ++c) resets_before[c + 1] = resets_before[c] + schedule[c].reset;
  int dropped = 0;
  for (int c = 0; c < end_cycle; ++c) {
    const int index = schedule[c].vector;
    if (index < 0) continue;
    const int last = std::min(c + LATENCY, end_cycle);
    if (resets_before[last] - resets_before[c] > 0) {
      ++dropped;
      continue;
    }
    due[c + LATENCY] = index;
  }

  // MAIN LOOP
  Checker checker{vectors, tally, {}, {}, {}, 0, 0};
  std::vector<bool> checked(vectors.size(), false);
  int first_issue = -1;
  int first_output = -1;
  int cycle = 0;
  for (; cycle < end_cycle && !context->gotFinish(); ++cycle) {
    const Slot& slot = schedule[cycle];
    dut->i_clk = 0;
    if (slot.vector >= 0) {
      const Vector& vector = vectors[slot.vector];
      drive(*dut, false, true, vector.x, vector.y);
      if (first_issue < 0) first_issue = cycle;
    } else {
      drive(*dut, slot.reset, slot.reset && rng() % 2, uniform_input(rng), uniform_input(rng));
    }
    dut->eval();

    // Outputs before the first clock edge are not defined yet.
    if (cycle > 0) {
      const bool valid = dut->o_valid;
      const int index = due[cycle];
      if (valid && first_output < 0 && first_issue >= 0) first_output = cycle;
      if (valid && index < 0) {
        char text[64];
        std::snprintf(text, sizeof text, "o_valid high in cycle %d with nothing due", cycle);
        tally.fail(-1, text);
      } else if (!valid && index >= 0) {
        char text[64];
        std::snprintf(text, sizeof text, ": o_valid low in cycle %d", cycle);
        tally.fail(index, vector_text(vectors[index]) + text);
        checked[index] = true;
      } else if (valid) {
        Result seen;
        seen.magnitude = static_cast<uint32_t>(get_bits(dut->o_magnitude, 0, MAG_W));
        seen.angle = static_cast<uint32_t>(get_bits(dut->o_angle, 0, ANGLE_W));
        checker.check(index, seen);
        checked[index] = true;
      }
    }

    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  }
  const bool stopped = context->gotError();
  dut->final();

  // SUMMARY
  std::map<std::string, int> groups;
  int passed = 0;
  int failed = 0;
  for (size_t i = 0; i < vectors.size(); ++i) {
    if (!checked[i]) continue;
    ++groups[vectors[i].group];
    if (tally.failed(static_cast<int>(i)))
      ++failed;
    else
      ++passed;
  }
  int missing = 0;
  for (int index : due)
    if (index >= 0 && !checked[index]) ++missing;

  std::string coverage;
  for (const auto& group : groups)
    coverage += " " + group.first + "=" + std::to_string(group.second);
  std::printf("cordic_tb: IN_W=%d groups:%s\n", IN_W, coverage.c_str());
  std::printf("cordic_tb: %d dropped by reset, %d with x0 < 0, %d at the magnitude clamp\n",
              dropped, checker.flipped, checker.saturated);
  if (first_output >= 0)
    std::printf("cordic_tb: first o_valid %d cycles after the first i_valid\n",
                first_output - first_issue);
  if (checker.magnitude.index >= 0) {
    const Worst& worst = checker.magnitude;
    std::printf("cordic_tb: worst magnitude error %.4f GeV (bound %.4f GeV) at %s\n", worst.error,
                worst.bound, vector_text(vectors[worst.index]).c_str());
  }
  if (checker.magnitude_share.index >= 0) {
    const Worst& worst = checker.magnitude_share;
    std::printf("cordic_tb: closest magnitude error %.4f GeV (%.0f %% of bound %.4f GeV) at %s\n",
                worst.error, 100.0 * worst.error / worst.bound, worst.bound,
                vector_text(vectors[worst.index]).c_str());
  }
  if (checker.angle.index >= 0) {
    const Worst& worst = checker.angle;
    std::printf("cordic_tb: worst angle error %.3f LSB (%.0f %% of bound %.3f LSB) at %s\n",
                worst.error / ANGLE_STEP, 100.0 * worst.error / worst.bound,
                worst.bound / ANGLE_STEP, vector_text(vectors[worst.index]).c_str());
  }
  if (reference_errors > 0)
    std::printf("cordic_tb: %d vectors where the references disagree\n", reference_errors);
  if (tally.other() > 0) std::printf("cordic_tb: %d stray o_valid cycles\n", tally.other());
  if (missing > 0) std::printf("cordic_tb: %d vectors not reached\n", missing);
  if (stopped) std::printf("cordic_tb: simulation stopped on an assertion\n");
  std::printf("cordic_tb: %d vectors passed, %d failed\n", passed, failed + missing);

  const bool bad = failed > 0 || missing > 0 || reference_errors > 0 || tally.other() > 0 ||
                   stopped || passed == 0;
  return bad ? 1 : 0;
}
