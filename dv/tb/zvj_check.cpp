#include <cstdarg>
#include <cstdio>

#include "zvj_tb.h"

namespace zvj_tb {

namespace {

// BIT POSITIONS, over the 1280 bits of a frame
constexpr int kListBase = 256;
constexpr int kEgBase = kListBase + 360;
constexpr int kTauBase = kListBase + 560;
constexpr int kListEnd = kListBase + 760;
constexpr int kSumsBase = 1024;
constexpr int kSumsEnd = kSumsBase + 122;
constexpr int kJetBits = 30;
constexpr int kClusterBits = 25;

uint64_t bits(const Frame& frame, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    value |= ((frame[index / 64] >> (index % 64)) & 1) << bit;
  }
  return value;
}

bool differs(const Frame& expected, const Frame& seen, int lsb, int width) {
  return bits(expected, lsb, width) != bits(seen, lsb, width);
}

bool header_bit_used(int bit) {
  return bit < 12 || (bit >= 16 && bit < 45) || (bit >= 48 && bit < 192);
}

Group group_of(int bit) {
  if (bit < kListBase) return header_bit_used(bit) ? Group::kHeader : Group::kUnused;
  if (bit < kEgBase) return Group::kJet;
  if (bit < kTauBase) return Group::kEg;
  if (bit < kListEnd) return Group::kTau;
  if (bit < kSumsBase) return Group::kUnused;
  if (bit < kSumsEnd) return Group::kSums;
  return Group::kUnused;
}

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

std::string header_fields(const Frame& frame) {
  return format("bx=0x%03llx evnum=%llu flags=0x%02llx hdr_mask=0x%02llx%016llx trl_mask=0x%02llx%016llx",
                static_cast<unsigned long long>(bits(frame, 0, 12)),
                static_cast<unsigned long long>(bits(frame, 16, 24)),
                static_cast<unsigned long long>(bits(frame, 40, 5)),
                static_cast<unsigned long long>(bits(frame, 112, 8)),
                static_cast<unsigned long long>(bits(frame, 48, 64)),
                static_cast<unsigned long long>(bits(frame, 184, 8)),
                static_cast<unsigned long long>(bits(frame, 120, 64)));
}

std::string jet_fields(const Frame& frame, int lsb) {
  return format("et=%llu eta=%llu phi=%llu sat=%llu", static_cast<unsigned long long>(bits(frame, lsb, 16)),
                static_cast<unsigned long long>(bits(frame, lsb + 16, 6)),
                static_cast<unsigned long long>(bits(frame, lsb + 22, 7)),
                static_cast<unsigned long long>(bits(frame, lsb + 29, 1)));
}

std::string cluster_fields(const Frame& frame, int lsb) {
  return format("et=%llu eta=%llu phi=%llu iso=%llu fg=%llu",
                static_cast<unsigned long long>(bits(frame, lsb, 10)),
                static_cast<unsigned long long>(bits(frame, lsb + 10, 6)),
                static_cast<unsigned long long>(bits(frame, lsb + 16, 7)),
                static_cast<unsigned long long>(bits(frame, lsb + 23, 1)),
                static_cast<unsigned long long>(bits(frame, lsb + 24, 1)));
}

std::string sums_fields(const Frame& frame) {
  return format("et=%llu ht=%llu met=%llu met_phi=%llu mht=%llu mht_phi=%llu",
                static_cast<unsigned long long>(bits(frame, kSumsBase, 24)),
                static_cast<unsigned long long>(bits(frame, kSumsBase + 24, 24)),
                static_cast<unsigned long long>(bits(frame, kSumsBase + 48, 25)),
                static_cast<unsigned long long>(bits(frame, kSumsBase + 73, 12)),
                static_cast<unsigned long long>(bits(frame, kSumsBase + 85, 25)),
                static_cast<unsigned long long>(bits(frame, kSumsBase + 110, 12)));
}

struct Difference {
  Group group;
  std::string text;
};

// Differing objects in frame order, each with both sets of fields.
std::vector<Difference> objects(const Frame& expected, const Frame& seen) {
  std::vector<Difference> found;
  const auto both = [&](const std::string& name, const std::string& want, const std::string& got) {
    return name + ": expected " + want + ", seen " + got;
  };

  if (differs(expected, seen, 0, 12) || differs(expected, seen, 16, 29) || differs(expected, seen, 48, 144))
    found.push_back({Group::kHeader, both("header", header_fields(expected), header_fields(seen))});
  for (int k = 0; k < zvj::kNumJets; ++k) {
    const int lsb = kListBase + kJetBits * k;
    if (differs(expected, seen, lsb, kJetBits))
      found.push_back({Group::kJet, both(format("jet %d", k), jet_fields(expected, lsb), jet_fields(seen, lsb))});
  }
  for (int k = 0; k < zvj::kNumEg; ++k) {
    const int lsb = kEgBase + kClusterBits * k;
    if (differs(expected, seen, lsb, kClusterBits))
      found.push_back(
          {Group::kEg, both(format("e/gamma %d", k), cluster_fields(expected, lsb), cluster_fields(seen, lsb))});
  }
  for (int k = 0; k < zvj::kNumTau; ++k) {
    const int lsb = kTauBase + kClusterBits * k;
    if (differs(expected, seen, lsb, kClusterBits))
      found.push_back(
          {Group::kTau, both(format("tau %d", k), cluster_fields(expected, lsb), cluster_fields(seen, lsb))});
  }
  if (differs(expected, seen, kSumsBase, kSumsEnd - kSumsBase))
    found.push_back({Group::kSums, both("sums", sums_fields(expected), sums_fields(seen))});
  for (int word = 0; word < 20; ++word) {
    uint64_t unused = 0;
    for (int bit = 0; bit < 64; ++bit)
      if (group_of(64 * word + bit) == Group::kUnused) unused |= uint64_t{1} << bit;
    if ((seen[word] ^ expected[word]) & unused)
      found.push_back({Group::kUnused, format("unused bits of beat %d word %d: seen 0x%016llx", word / 4, word % 4,
                                              static_cast<unsigned long long>(seen[word] & unused))});
  }
  return found;
}

}  // namespace

const char* group_name(Group group) {
  static const char* const kNames[kGroups] = {"header", "jet", "eg", "tau", "sums", "unused"};
  return kNames[static_cast<int>(group)];
}

std::set<Group> compare_frames(const Frame& expected, const Frame& seen, const KnownIssues& known,
                               std::string& first) {
  std::set<Group> groups;
  first.clear();
  const std::vector<Difference> found = objects(expected, seen);
  for (const Difference& difference : found) {
    groups.insert(difference.group);
    if (first.empty() && !known.fields.count(difference.group)) first = difference.text;
  }
  if (first.empty() && !found.empty()) first = found.front().text;
  return groups;
}

}  // namespace zvj_tb
