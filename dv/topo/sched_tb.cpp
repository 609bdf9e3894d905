#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vzvj_topo_sched.h"
#include "verilated.h"

#if !defined(SCHED_N_JETS) || !defined(SCHED_N_EGS) || !defined(SCHED_N_TAUS) || \
    !defined(SCHED_N_ALGO)
#error "SCHED_N_JETS, SCHED_N_EGS, SCHED_N_TAUS and SCHED_N_ALGO must be defined"
#endif

namespace {

// SIZES
constexpr int N_ALGO = SCHED_N_ALGO;
constexpr int S = SCHED_N_JETS + SCHED_N_EGS + SCHED_N_TAUS;
constexpr int P = S * (S - 1) / 2;
constexpr int CYCLES = 11;  // schedule cycles of one event, the frame spacing
constexpr int E = (P + CYCLES - 1) / CYCLES;

// Operands of schedule cycle 0 are at the engine inputs two cycles after the
// load strobe: one cycle to load the event copies, one for the operand
// registers.
constexpr int FIRST_OFFSET = 2;

// FIELDS
constexpr int ET_W = 16;
constexpr int ETA_W = 6;
constexpr int PHI_W = 7;
constexpr int OBJECT_W = 39;  // object_t
constexpr int PHI_LSB = 3;
constexpr int ETA_LSB = PHI_LSB + PHI_W;
constexpr int ET_LSB = ETA_LSB + ETA_W;
constexpr int PRESENT_LSB = 38;
constexpr int SLOT_CODE = 64;  // ET = event tag * SLOT_CODE + slot + 1
constexpr int TAGS = 511;  // event ETs stay below bit 15, which garbage has set

constexpr size_t port_bytes(int width) {
  return width <= 8 ? 1 : width <= 16 ? 2 : width <= 32 ? 4 : width <= 64 ? 8 : 4 * ((width + 31) / 32);
}

static_assert(sizeof(Vzvj_topo_sched::i_objects) == port_bytes(S * OBJECT_W), "object_t width");
static_assert(sizeof(Vzvj_topo_sched::i_leg_a) == port_bytes(S * N_ALGO), "leg flags width");
static_assert(sizeof(Vzvj_topo_sched::o_et_a) == port_bytes(E * ET_W), "engine count");
static_assert(sizeof(Vzvj_topo_sched::o_phi_b) == port_bytes(E * PHI_W), "engine count");
static_assert(sizeof(Vzvj_topo_sched::o_match) == port_bytes(E * N_ALGO), "match width");
static_assert(S < SLOT_CODE && (TAGS + 1) * SLOT_CODE <= (1 << (ET_W - 1)), "ET code range");

// SIGNAL ACCESS
template <class T, std::enable_if_t<std::is_integral<T>::value, int> = 0>
void put_bits(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = static_cast<T>(word);
}

template <std::size_t N>
void put_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t one = 1u << (bit % 32);
    if ((value >> i) & 1)
      signal[bit / 32] |= one;
    else
      signal[bit / 32] &= ~one;
  }
}

template <class T, std::enable_if_t<std::is_integral<T>::value, int> = 0>
uint64_t get_bits(const T& signal, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// EVENTS
struct Slot {
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  uint32_t leg_a = 0;
  uint32_t leg_b = 0;
};

struct Event {
  int number = 0;
  int tag = 0;
  int load_cycle = 0;
  std::vector<Slot> slots;
  std::vector<std::vector<int>> seen;  // [first][second], first < second
  int pairs = 0;
};

Event make_event(int number, std::mt19937_64& rng) {
  Event event;
  event.number = number;
  event.tag = 1 + number % TAGS;
  event.slots.resize(S);
  const uint32_t flags_mask = (1u << N_ALGO) - 1;
  for (int slot = 0; slot < S; ++slot) {
    Slot& item = event.slots[slot];
    item.et = static_cast<uint32_t>(event.tag * SLOT_CODE + slot + 1);
    item.eta = static_cast<int>(rng() % 64);
    item.phi = static_cast<int>(rng() % 72);
    item.leg_a = static_cast<uint32_t>(rng()) & flags_mask;
    item.leg_b = static_cast<uint32_t>(rng()) & flags_mask;
  }
  event.seen.assign(S, std::vector<int>(S, 0));
  return event;
}

// Garbage is driven outside the load cycle, so a design that reads its
// inputs late picks up values no slot of the event can have.
void drive(Vzvj_topo_sched& dut, const Event* event, std::mt19937_64& rng) {
  dut.i_load = event != nullptr;
  for (int slot = 0; slot < S; ++slot) {
    const int lsb = slot * OBJECT_W;
    if (event) {
      const Slot& item = event->slots[slot];
      put_bits(dut.i_objects, lsb, PHI_LSB, rng());
      put_bits(dut.i_objects, lsb + PHI_LSB, PHI_W, item.phi);
      put_bits(dut.i_objects, lsb + ETA_LSB, ETA_W, item.eta);
      put_bits(dut.i_objects, lsb + ET_LSB, ET_W, item.et);
      put_bits(dut.i_objects, lsb + ET_LSB + ET_W, PRESENT_LSB - ET_LSB - ET_W, rng());
      put_bits(dut.i_objects, lsb + PRESENT_LSB, 1, 1);
      put_bits(dut.i_leg_a, slot * N_ALGO, N_ALGO, item.leg_a);
      put_bits(dut.i_leg_b, slot * N_ALGO, N_ALGO, item.leg_b);
    } else {
      put_bits(dut.i_objects, lsb, OBJECT_W, rng() | (uint64_t{1} << (ET_LSB + ET_W - 1)));
      put_bits(dut.i_leg_a, slot * N_ALGO, N_ALGO, rng());
      put_bits(dut.i_leg_b, slot * N_ALGO, N_ALGO, rng());
    }
  }
}

// SCORE
struct Score {
  int failures = 0;
  void fail(int cycle, const char* format, int a = 0, int b = 0, int c = 0, int d = 0) {
    if (failures < 20) {
      std::printf("sched_tb: cycle %d: ", cycle);
      std::printf(format, a, b, c, d);
      std::printf("\n");
    }
    ++failures;
  }
};

// One engine in one cycle of an event. The slot is decoded from the ET.
void check_engine(const Vzvj_topo_sched& dut, Event& event, int engine, int cycle, int phase,
                  Score& score) {
  const uint32_t et_a = get_bits(dut.o_et_a, engine * ET_W, ET_W);
  const uint32_t et_b = get_bits(dut.o_et_b, engine * ET_W, ET_W);
  const uint32_t match = get_bits(dut.o_match, engine * N_ALGO, N_ALGO);
  if (et_a == 0 && et_b == 0) {
    if (match != 0) score.fail(cycle, "idle engine %d phase %d has match %x", engine, phase, match);
    return;
  }
  auto decode = [&](uint32_t et, const char* side) {
    const int tag = static_cast<int>((et - 1) / SLOT_CODE);
    const int slot = static_cast<int>((et - 1) % SLOT_CODE);
    if (et == 0 || tag != event.tag || slot >= S) {
      score.fail(cycle, "engine %d phase %d side %c ET %d is no slot of the event", engine, phase,
                 side[0], static_cast<int>(et));
      return -1;
    }
    return slot;
  };
  const int slot_a = decode(et_a, "a");
  const int slot_b = decode(et_b, "b");
  if (slot_a < 0 || slot_b < 0) return;
  if (slot_a == slot_b) {
    score.fail(cycle, "engine %d phase %d gets slot %d twice", engine, phase, slot_a);
    return;
  }

  const Slot& a = event.slots[slot_a];
  const Slot& b = event.slots[slot_b];
  const int eta_a = static_cast<int>(get_bits(dut.o_eta_a, engine * ETA_W, ETA_W));
  const int phi_a = static_cast<int>(get_bits(dut.o_phi_a, engine * PHI_W, PHI_W));
  const int eta_b = static_cast<int>(get_bits(dut.o_eta_b, engine * ETA_W, ETA_W));
  const int phi_b = static_cast<int>(get_bits(dut.o_phi_b, engine * PHI_W, PHI_W));
  if (eta_a != a.eta || phi_a != a.phi)
    score.fail(cycle, "engine %d side a: indices of another record than slot %d", engine, slot_a);
  if (eta_b != b.eta || phi_b != b.phi)
    score.fail(cycle, "engine %d side b: indices of another record than slot %d", engine, slot_b);
  const uint32_t expected = (a.leg_a & b.leg_b) | (b.leg_a & a.leg_b);
  if (match != expected)
    score.fail(cycle, "engine %d slots %d-%d match %x", engine, slot_a, slot_b,
               static_cast<int>(match));

  const int first = slot_a < slot_b ? slot_a : slot_b;
  const int second = slot_a < slot_b ? slot_b : slot_a;
  ++event.seen[first][second];
  ++event.pairs;
}

void close_event(Event& event, int cycle, Score& score) {
  for (int first = 0; first < S; ++first)
    for (int second = first + 1; second < S; ++second)
      if (event.seen[first][second] != 1)
        score.fail(cycle, "event %d pair %d-%d seen %d times", event.number, first, second,
                   event.seen[first][second]);
  if (event.pairs != P)
    score.fail(cycle, "event %d: %d pairs instead of %d", event.number, event.pairs, P);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto dut = std::make_unique<Vzvj_topo_sched>(context.get(), "sched");

  int seed = 1;
  int count = 40;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::atoi(arg + 6);
  }
  if (const char* arg = context->commandArgsPlusMatch("events=")) {
    if (*arg) count = std::atoi(arg + 8);
  }
  std::mt19937_64 rng(static_cast<uint64_t>(seed));
  Score score;

  // EVENT LIST
  // Mostly back to back at the frame spacing, with longer gaps now and then.
  std::vector<Event> events;
  int load_cycle = 3;
  for (int number = 0; number < count; ++number) {
    Event event = make_event(number, rng);
    event.load_cycle = load_cycle;
    events.push_back(event);
    const int pick = static_cast<int>(rng() % 8);
    load_cycle += pick < 6 ? CYCLES : CYCLES + 1 + static_cast<int>(rng() % 20);
  }
  const int end_cycle = events.empty() ? 0 : events.back().load_cycle + FIRST_OFFSET + CYCLES + 4;

  std::vector<const Event*> load_at(end_cycle + 1, nullptr);
  std::vector<int> event_at(end_cycle + 1, -1);
  for (size_t index = 0; index < events.size(); ++index) {
    const Event& event = events[index];
    load_at[event.load_cycle] = &event;
    for (int phase = 0; phase < CYCLES; ++phase)
      event_at[event.load_cycle + FIRST_OFFSET + phase] = static_cast<int>(index);
  }

  // RESET
  dut->i_rst_n = 0;
  for (int i = 0; i < 4; ++i) {
    dut->i_clk = 0;
    drive(*dut, nullptr, rng);
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
  }
  dut->i_rst_n = 1;

  // MAIN LOOP
  int closed = 0;
  int cycle = 0;
  for (; cycle <= end_cycle && !context->gotFinish(); ++cycle) {
    dut->i_clk = 0;
    drive(*dut, load_at[cycle], rng);
    dut->eval();

    const int index = event_at[cycle];
    if (index < 0) {
      if (dut->o_first || dut->o_last) score.fail(cycle, "first or last marker outside an event");
      for (int engine = 0; engine < E; ++engine)
        if (get_bits(dut->o_match, engine * N_ALGO, N_ALGO) != 0)
          score.fail(cycle, "engine %d has a match outside an event", engine);
    } else {
      Event& event = events[index];
      const int phase = cycle - event.load_cycle - FIRST_OFFSET;
      if (dut->o_first != (phase == 0) || dut->o_last != (phase == CYCLES - 1))
        score.fail(cycle, "event %d phase %d: first %d last %d", event.number, phase,
                   dut->o_first, dut->o_last);
      for (int engine = 0; engine < E; ++engine)
        check_engine(*dut, event, engine, cycle, phase, score);
      if (phase == CYCLES - 1) {
        close_event(event, cycle, score);
        ++closed;
      }
    }

    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
  }

  const bool stopped = context->gotError();
  dut->final();
  std::printf("sched_tb: %d slots, %d pairs, %d engines, %d events of %d closed\n", S, P, E,
              closed, count);
  if (stopped || score.failures > 0 || closed == 0 || closed != count) {
    std::printf("FAIL: %d mismatches%s\n", score.failures, stopped ? ", assertion stop" : "");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
