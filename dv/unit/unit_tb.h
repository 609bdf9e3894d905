#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "verilated.h"

#ifndef ZVJ_N_ETA
#define ZVJ_N_ETA 64
#endif
#ifndef ZVJ_N_PHI
#define ZVJ_N_PHI 72
#endif

namespace unit {

// GRID AND LATENCY, as in zvj_pkg
constexpr int N_ETA = ZVJ_N_ETA;
constexpr int N_PHI = ZVJ_N_PHI;
constexpr int N_SLOT = N_ETA + 2;
constexpr int N_JET = 12;
constexpr int N_JET_LANES = (N_PHI + 4) / 5;
constexpr int N_EG = 8;
constexpr int N_TAU = 8;
constexpr int N_CLU_LANES = N_PHI / 2;
constexpr int RHO_LAT = 6;
constexpr int WIN_LAT = 12;
constexpr int CLU_LAT = WIN_LAT + 1;
constexpr int SORT_LAT = 19;  // list ready, cycles after the last column
constexpr int SORT_STABLE = 5;  // further cycles the list holds
constexpr int FRAME_LAST = 38 + 5 - 1;

constexpr int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

constexpr int EV_LIFE = N_ETA + 1 + FRAME_LAST + 1;
constexpr int EV_ALIVE = (EV_LIFE + N_SLOT - 1) / N_SLOT;
constexpr int TAG_W = EV_ALIVE <= 2 ? 1 : clog2(EV_ALIVE);
constexpr int EV_DEPTH = 1 << TAG_W;

// FIELD WIDTHS
constexpr int ETA_W = 6;
constexpr int PHI_W = 7;
constexpr int TET_W = 10;
constexpr int RHO_W = 14;
constexpr int SUM9_W = 17;
constexpr int NSAT9_W = 7;
constexpr int JET_ET_W = 16;
constexpr int CLU_ET_W = 10;
constexpr int COL_INFO_W = 3 + ETA_W + TAG_W;
constexpr int TOWER_W = 1 + 1 + 4 + TET_W + 9 + 9;
constexpr int THRESHOLDS_W = 16 + 10 + 10 + 10 + 9 + 10;
constexpr int JET_W = 1 + PHI_W + ETA_W + JET_ET_W;
constexpr int CLU_W = 1 + 1 + PHI_W + ETA_W + CLU_ET_W;
constexpr uint32_t CLU_ET_MAX = (1u << CLU_ET_W) - 1;

// Storage of a Verilator port of the given width.
constexpr size_t port_bytes(int width) {
  return width <= 8    ? 1
         : width <= 16 ? 2
         : width <= 32 ? 4
         : width <= 64 ? 8
                       : 4 * ((width + 31) / 32);
}

// SIGNAL ACCESS
// Verilator keeps ports up to 64 bits in plain integers and wider ones in
// VlWide word arrays, so every accessor comes in both forms.
template <class T, std::enable_if_t<std::is_integral<T>::value, int> = 0>
inline void put_bits(T& signal, int lsb, int width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = static_cast<T>(word);
}

template <std::size_t N>
inline void put_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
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
inline uint64_t get_bits(const T& signal, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (static_cast<uint64_t>(signal) >> lsb) & mask;
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Verilator expects the unused top bits of a port word to be zero.
template <class T>
inline void fill_random(T& signal, int width, std::mt19937_64& rng) {
  for (int lsb = 0; lsb < width; lsb += 64)
    put_bits(signal, lsb, std::min(64, width - lsb), rng());
}

template <std::size_t N>
inline void clear(VlWide<N>& signal) {
  for (std::size_t i = 0; i < N; ++i) signal[i] = 0;
}

template <class T, std::enable_if_t<std::is_integral<T>::value, int> = 0>
inline void clear(T& signal) {
  signal = 0;
}

// COLUMN INFO
struct ColInfo {
  bool valid = false;
  bool first = false;
  bool last = false;
  int eta = 0;
  int tag = 0;
};

inline uint64_t pack_info(const ColInfo& info) {
  uint64_t word = info.tag & ((1 << TAG_W) - 1);
  word |= static_cast<uint64_t>(info.eta & ((1 << ETA_W) - 1)) << TAG_W;
  word |= static_cast<uint64_t>(info.last) << (TAG_W + ETA_W);
  word |= static_cast<uint64_t>(info.first) << (TAG_W + ETA_W + 1);
  word |= static_cast<uint64_t>(info.valid) << (TAG_W + ETA_W + 2);
  return word;
}

inline ColInfo unpack_info(uint64_t word) {
  ColInfo info;
  info.tag = static_cast<int>(word & ((1 << TAG_W) - 1));
  info.eta = static_cast<int>((word >> TAG_W) & ((1 << ETA_W) - 1));
  info.last = (word >> (TAG_W + ETA_W)) & 1;
  info.first = (word >> (TAG_W + ETA_W + 1)) & 1;
  info.valid = (word >> (TAG_W + ETA_W + 2)) & 1;
  return info;
}

inline std::string info_text(const ColInfo& info) {
  char text[96];
  std::snprintf(text, sizeof text, "valid=%d first=%d last=%d eta=%d tag=%d", info.valid,
                info.first, info.last, info.eta, info.tag);
  return text;
}

// THRESHOLD SNAPSHOT
// One entry of i_snap, packed as thresholds_t, from the testbench's or the
// model's thresholds.
template <typename Dut, typename Values>
inline void put_snapshot(Dut& dut, int tag, const Values& thresholds) {
  uint64_t low = thresholds.jet_seed & 0x3FF;
  low |= static_cast<uint64_t>(thresholds.eg_seed & 0x1FF) << 10;
  low |= static_cast<uint64_t>(thresholds.tau_seed & 0x3FF) << 19;
  low |= static_cast<uint64_t>(thresholds.pu_threshold & 0x3FF) << 29;
  low |= static_cast<uint64_t>(thresholds.met_threshold & 0x3FF) << 39;
  put_bits(dut.i_snap, tag * THRESHOLDS_W, 49, low);
  put_bits(dut.i_snap, tag * THRESHOLDS_W + 49, 16, thresholds.ht_threshold);
}

// JET OBJECT
struct JetWord {
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  bool sat = false;
  bool operator==(const JetWord& other) const {
    return et == other.et && eta == other.eta && phi == other.phi && sat == other.sat;
  }
  bool operator!=(const JetWord& other) const { return !(*this == other); }
};

inline uint64_t pack_jet(const JetWord& jet) {
  uint64_t word = jet.et & 0xFFFF;
  word |= static_cast<uint64_t>(jet.eta & ((1 << ETA_W) - 1)) << JET_ET_W;
  word |= static_cast<uint64_t>(jet.phi & ((1 << PHI_W) - 1)) << (JET_ET_W + ETA_W);
  word |= static_cast<uint64_t>(jet.sat) << (JET_ET_W + ETA_W + PHI_W);
  return word;
}

inline JetWord unpack_jet(uint64_t word) {
  JetWord jet;
  jet.et = static_cast<uint32_t>(word & 0xFFFF);
  jet.eta = static_cast<int>((word >> JET_ET_W) & ((1 << ETA_W) - 1));
  jet.phi = static_cast<int>((word >> (JET_ET_W + ETA_W)) & ((1 << PHI_W) - 1));
  jet.sat = (word >> (JET_ET_W + ETA_W + PHI_W)) & 1;
  return jet;
}

inline std::string jet_text(const JetWord& jet) {
  char text[96];
  std::snprintf(text, sizeof text, "(et=0x%04x eta=%d phi=%d sat=%d)", jet.et, jet.eta, jet.phi,
                jet.sat);
  return text;
}

// Sort order of the lists: larger ET first, then lower eta, then lower phi.
inline bool jet_ahead(const JetWord& a, const JetWord& b) {
  if (a.et != b.et) return a.et > b.et;
  if (a.eta != b.eta) return a.eta < b.eta;
  return a.phi < b.phi;
}

// CLUSTER OBJECT, e/gamma and tau
struct ClusterWord {
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  bool iso = false;
  bool fg = false;
  bool operator==(const ClusterWord& other) const {
    return et == other.et && eta == other.eta && phi == other.phi && iso == other.iso &&
           fg == other.fg;
  }
  bool operator!=(const ClusterWord& other) const { return !(*this == other); }
};

inline uint64_t pack_cluster(const ClusterWord& cluster) {
  uint64_t word = cluster.et & CLU_ET_MAX;
  word |= static_cast<uint64_t>(cluster.eta & ((1 << ETA_W) - 1)) << CLU_ET_W;
  word |= static_cast<uint64_t>(cluster.phi & ((1 << PHI_W) - 1)) << (CLU_ET_W + ETA_W);
  word |= static_cast<uint64_t>(cluster.iso) << (CLU_ET_W + ETA_W + PHI_W);
  word |= static_cast<uint64_t>(cluster.fg) << (CLU_ET_W + ETA_W + PHI_W + 1);
  return word;
}

inline ClusterWord unpack_cluster(uint64_t word) {
  ClusterWord cluster;
  cluster.et = static_cast<uint32_t>(word & CLU_ET_MAX);
  cluster.eta = static_cast<int>((word >> CLU_ET_W) & ((1 << ETA_W) - 1));
  cluster.phi = static_cast<int>((word >> (CLU_ET_W + ETA_W)) & ((1 << PHI_W) - 1));
  cluster.iso = (word >> (CLU_ET_W + ETA_W + PHI_W)) & 1;
  cluster.fg = (word >> (CLU_ET_W + ETA_W + PHI_W + 1)) & 1;
  return cluster;
}

inline std::string cluster_text(const ClusterWord& cluster) {
  char text[96];
  std::snprintf(text, sizeof text, "(et=0x%03x eta=%d phi=%d iso=%d fg=%d)", cluster.et,
                cluster.eta, cluster.phi, cluster.iso, cluster.fg);
  return text;
}

inline bool cluster_ahead(const ClusterWord& a, const ClusterWord& b) {
  if (a.et != b.et) return a.et > b.et;
  if (a.eta != b.eta) return a.eta < b.eta;
  return a.phi < b.phi;
}

// RUN OPTIONS
struct Options {
  uint64_t seed = 1;
  int events = 200;
  std::string test = "random";
  int max_messages = 20;
};

inline Options parse_options(VerilatedContext& context) {
  Options options;
  std::string arg = context.commandArgsPlusMatch("seed=");
  if (!arg.empty()) options.seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  arg = context.commandArgsPlusMatch("events=");
  if (!arg.empty()) options.events = std::atoi(arg.c_str() + 8);
  arg = context.commandArgsPlusMatch("test=");
  if (!arg.empty()) options.test = arg.substr(6);
  arg = context.commandArgsPlusMatch("max_messages=");
  if (!arg.empty()) options.max_messages = std::atoi(arg.c_str() + 14);
  return options;
}

// RESULT BOOKKEEPING
class Score {
 public:
  Score(const char* name, const Options& options) : name_(name), options_(options) {}

  // Returns true when the message should be printed.
  bool fail(int event, const std::string& label, const std::string& text) {
    if (event >= 0) {
      if (event >= static_cast<int>(failed_.size())) failed_.resize(event + 1, false);
      if (failed_[event]) return false;  // first mismatch of an event only
      failed_[event] = true;
    } else {
      ++stray_;
    }
    if (messages_ >= options_.max_messages) return false;
    ++messages_;
    std::printf("%s: FAIL test=%s seed=%llu event=%d %s: %s\n", name_, options_.test.c_str(),
                static_cast<unsigned long long>(options_.seed), event, label.c_str(),
                text.c_str());
    return true;
  }

  int finish(int events_checked, bool assertion_error) {
    int failed = 0;
    for (int event = 0; event < events_checked && event < static_cast<int>(failed_.size());
         ++event)
      failed += failed_[event] ? 1 : 0;
    const int passed = events_checked - failed;
    if (stray_ > 0) std::printf("%s: %d mismatches outside events\n", name_, stray_);
    if (assertion_error) std::printf("%s: simulation stopped on an assertion\n", name_);
    std::printf("%s: %d events passed, %d failed\n", name_, passed, failed);
    return (failed > 0 || stray_ > 0 || assertion_error || events_checked == 0) ? 1 : 0;
  }

 private:
  const char* name_;
  const Options& options_;
  std::vector<bool> failed_;
  int stray_ = 0;
  int messages_ = 0;
};

}  // namespace unit
