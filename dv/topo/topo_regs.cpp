#include <cmath>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>

#include "topo_bench.h"

namespace topo_tb {

namespace {

struct Field {
  const char* name;
  uint32_t offset;  // in the algorithm's block
  int lsb;
  int width;
};

// LEG fields sit in LEG_A or LEG_B, the ET minimum in the ET word after it.
const std::vector<Field> kLegFields = {
    {"LIST", 0, 0, 2}, {"RANK", 0, 4, 4}, {"ISO", 0, 8, 1}, {"ETA_MIN", 0, 16, 6}, {"ETA_MAX", 0, 24, 6}, {"ET_MIN", 4, 0, 16},
};

const std::vector<Field> kAlgoFields = {
    {"ENABLE", topo::reg::kAlgoCtrl, 0, 1}, {"DETA_MIN", topo::reg::kDelta, 0, 6},
    {"DETA_MAX", topo::reg::kDelta, 8, 6},  {"DPHI_MIN", topo::reg::kDelta, 16, 6},
    {"DPHI_MAX", topo::reg::kDelta, 24, 6}, {"DR2_MIN", topo::reg::kDr2, 0, 13},
    {"DR2_MAX", topo::reg::kDr2, 16, 13},   {"MASS_MIN", topo::reg::kMass, 0, 16},
    {"MASS_MAX", topo::reg::kMass, 16, 16},
};

const std::vector<std::pair<const char*, uint32_t>> kAlgoWords = {
    {"ALGO_CTRL", topo::reg::kAlgoCtrl}, {"LEG_A", topo::reg::kLegA}, {"LEG_A_ET", topo::reg::kLegAEt},
    {"LEG_B", topo::reg::kLegB},         {"LEG_B_ET", topo::reg::kLegBEt}, {"DELTA", topo::reg::kDelta},
    {"DR2", topo::reg::kDr2},            {"MASS", topo::reg::kMass},
};

const std::vector<std::pair<const char*, uint32_t>> kWords = {
    {"ID", topo::reg::kId},         {"VERSION", topo::reg::kVersion}, {"CONTROL", topo::reg::kControl},
    {"COMMIT", topo::reg::kCommit}, {"STATUS", topo::reg::kStatus},   {"STICKY", topo::reg::kSticky},
    {"FRAMES", topo::reg::kFrames}, {"MALFORMED", topo::reg::kMalformed}, {"REFUSED", topo::reg::kRefused},
    {"STRAY", topo::reg::kStray},
};

uint32_t algo_base(int index) { return topo::reg::kAlgo + 0x20u * uint32_t(index); }

std::string trim(const std::string& text) {
  const size_t begin = text.find_first_not_of(" \t\r");
  if (begin == std::string::npos) return "";
  const size_t end = text.find_last_not_of(" \t\r");
  return text.substr(begin, end - begin + 1);
}

std::string upper(std::string text) {
  for (char& letter : text) letter = char(std::toupper(static_cast<unsigned char>(letter)));
  return text;
}

bool number(const std::string& text, uint64_t& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  value = std::strtoull(text.c_str(), &end, 0);
  return *end == '\0';
}

// "ALGO3" gives 3
bool algo_index(const topo::Params& params, const std::string& text, int& index) {
  uint64_t value = 0;
  if (text.rfind("ALGO", 0) != 0 || !number(text.substr(4), value) || value >= uint64_t(params.n_algo)) return false;
  index = int(value);
  return true;
}

}  // namespace

// REGISTER MAP

std::string register_name(const topo::Params& params, uint32_t address) {
  address &= ~3u;
  for (const auto& word : kWords)
    if (word.second == address) return word.first;
  if (address >= topo::reg::kFired && address < topo::reg::kFired + 4u * uint32_t(params.n_algo))
    return "FIRED[" + std::to_string((address - topo::reg::kFired) / 4) + "]";
  if (address >= topo::reg::kAlgo && address < algo_base(params.n_algo)) {
    const int index = int((address - topo::reg::kAlgo) / 0x20);
    for (const auto& word : kAlgoWords)
      if (algo_base(index) + word.second == address) return std::string(word.first) + "[" + std::to_string(index) + "]";
  }
  std::ostringstream text;
  text << "unmapped 0x" << std::hex << address;
  return text.str();
}

bool register_address(const topo::Params& params, const std::string& name, uint32_t& address) {
  for (uint32_t candidate : mapped_registers(params)) {
    if (register_name(params, candidate) == name) {
      address = candidate;
      return true;
    }
  }
  return false;
}

std::vector<uint32_t> mapped_registers(const topo::Params& params) {
  std::vector<uint32_t> addresses;
  for (const auto& word : kWords) addresses.push_back(word.second);
  for (int index = 0; index < params.n_algo; ++index) addresses.push_back(topo::reg::kFired + 4u * uint32_t(index));
  for (int index = 0; index < params.n_algo; ++index)
    for (const auto& word : kAlgoWords) addresses.push_back(algo_base(index) + word.second);
  return addresses;
}

bool algo_register(const topo::Params& params, uint32_t address) {
  address &= 0xFFC;
  return address >= topo::reg::kAlgo && address < algo_base(params.n_algo);
}

bool counter_register(const topo::Params& params, uint32_t address) {
  address &= 0xFFC;
  return (address >= topo::reg::kFrames && address <= topo::reg::kStray) ||
         (address >= topo::reg::kFired && address < topo::reg::kFired + 4u * uint32_t(params.n_algo));
}

// ENCODING, from the register table

namespace {

uint32_t leg_word(const topo::Leg& leg) {
  return uint32_t(leg.list & 3) | uint32_t(leg.rank & 0xF) << 4 | uint32_t(leg.iso) << 8 |
         uint32_t(leg.eta_min & 0x3F) << 16 | uint32_t(leg.eta_max & 0x3F) << 24;
}

}  // namespace

std::vector<std::pair<uint32_t, uint32_t>> encode_algo(int index, const topo::Algo& algo) {
  const uint32_t base = algo_base(index);
  return {
      {base + topo::reg::kAlgoCtrl, uint32_t(algo.enable)},
      {base + topo::reg::kLegA, leg_word(algo.leg_a)},
      {base + topo::reg::kLegAEt, algo.leg_a.et_min & 0xFFFF},
      {base + topo::reg::kLegB, leg_word(algo.leg_b)},
      {base + topo::reg::kLegBEt, algo.leg_b.et_min & 0xFFFF},
      {base + topo::reg::kDelta, uint32_t(algo.deta_min & 0x3F) | uint32_t(algo.deta_max & 0x3F) << 8 |
                                     uint32_t(algo.dphi_min & 0x3F) << 16 | uint32_t(algo.dphi_max & 0x3F) << 24},
      {base + topo::reg::kDr2, uint32_t(algo.dr2_min & 0x1FFF) | uint32_t(algo.dr2_max & 0x1FFF) << 16},
      {base + topo::reg::kMass, (algo.mass_min & 0xFFFF) | (algo.mass_max & 0xFFFF) << 16},
  };
}

uint32_t mass_bound(double gev) {
  if (gev <= 0) return 0;
  const double value = gev * gev * std::ldexp(1.0, 19);
  const int exponent = int(std::floor(std::log2(value)));
  if (exponent > 63) return 0xFFFF;
  const uint32_t fraction = uint32_t(std::floor((value / std::ldexp(1.0, exponent) - 1.0) * 1024.0));
  return uint32_t(exponent) << 10 | std::min<uint32_t>(fraction, 0x3FF);
}

// SETTINGS FILE

bool read_settings(const std::string& path, const topo::Params& params, std::vector<SettingWrite>& writes,
                   std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot read " + path;
    return false;
  }
  std::map<uint32_t, uint32_t> words;
  std::set<uint32_t> touched;
  bool committed = false;
  const auto flush = [&] {
    for (uint32_t address : touched) writes.push_back({address, words[address], false});
    touched.clear();
  };

  std::string line;
  int number_of_line = 0;
  while (std::getline(file, line)) {
    ++number_of_line;
    const std::string where = path + ":" + std::to_string(number_of_line) + ": ";
    line = trim(line.substr(0, line.find('#')));
    if (line.empty()) continue;
    if (upper(line) == "COMMIT") {
      if (committed) {
        error = where + "one commit per file";
        return false;
      }
      flush();
      writes.push_back({topo::reg::kCommit, 1, true});
      committed = true;
      continue;
    }

    const size_t equals = line.find('=');
    if (equals == std::string::npos) {
      error = where + "expected NAME = VALUE or commit";
      return false;
    }
    const std::string name = upper(trim(line.substr(0, equals)));
    std::string text = trim(line.substr(equals + 1));
    bool gev = false;
    if (text.size() > 3 && upper(text.substr(text.size() - 3)) == "GEV") {
      gev = true;
      text = trim(text.substr(0, text.size() - 3));
    }
    static const std::map<std::string, uint64_t> kLists = {{"JET", 0}, {"EG", 1}, {"TAU", 2}, {"NONE", 3}};
    uint64_t value = 0;
    double gev_value = 0.0;
    if (gev) {
      char* end = nullptr;
      gev_value = std::strtod(text.c_str(), &end);
      if (*end != '\0' || gev_value < 0) {
        error = where + "bad value " + text;
        return false;
      }
    } else if (kLists.count(upper(text))) {
      value = kLists.at(upper(text));
    } else if (!number(text, value) || value > 0xFFFFFFFFull) {
      error = where + "bad value " + text;
      return false;
    }

    // A whole word by its name
    uint32_t address = 0;
    if (register_address(params, name, address)) {
      if (gev) {
        error = where + "GeV needs a field";
        return false;
      }
      if (address == topo::reg::kCommit) {
        error = where + "use a commit line";
        return false;
      }
      words[address] = uint32_t(value);
      touched.insert(address);
      continue;
    }

    // A field, ALGO<a>.FIELD or ALGO<a>.LEG_A.FIELD
    std::vector<std::string> parts;
    std::stringstream split(name);
    for (std::string part; std::getline(split, part, '.');) parts.push_back(part);
    int index = 0;
    const Field* field = nullptr;
    uint32_t offset = 0;
    if (parts.size() >= 2 && algo_index(params, parts[0], index)) {
      if (parts.size() == 2) {
        for (const Field& candidate : kAlgoFields)
          if (parts[1] == candidate.name) field = &candidate;
        if (field) offset = field->offset;
      } else if (parts.size() == 3 && (parts[1] == "LEG_A" || parts[1] == "LEG_B")) {
        for (const Field& candidate : kLegFields)
          if (parts[2] == candidate.name) field = &candidate;
        if (field) offset = (parts[1] == "LEG_A" ? topo::reg::kLegA : topo::reg::kLegB) + field->offset;
      }
    }
    if (!field) {
      error = where + "unknown register or field " + name;
      return false;
    }
    const std::string short_name = field->name;
    if (gev) {
      if (short_name == "ET_MIN")
        value = uint64_t(std::floor(gev_value * 2.0));
      else if (short_name == "MASS_MIN" || short_name == "MASS_MAX")
        value = mass_bound(gev_value);
      else {
        error = where + "GeV applies to ET_MIN and the mass bounds";
        return false;
      }
    }
    if (value >> field->width) {
      error = where + "value too wide for " + name;
      return false;
    }
    address = algo_base(index) + offset;
    const uint32_t mask = ((1u << field->width) - 1) << field->lsb;
    words[address] = (words[address] & ~mask) | (uint32_t(value) << field->lsb);
    touched.insert(address);
  }
  flush();
  return true;
}

// KNOWN ISSUES

bool KnownIssues::load(const std::string& path) {
  static const std::map<std::string, Group> kNames = {
      {"topo_header", Group::kHeader},
      {"topo_error", Group::kError},
      {"topo_algo", Group::kAlgo},
      {"topo_registers", Group::kRegisters},
  };
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream words(line);
    std::string kind, name;
    if (!(words >> kind >> name) || kind != "field" || name.rfind("topo_", 0) != 0) continue;
    const auto group = kNames.find(name);
    if (group == kNames.end()) {
      std::cerr << "zvj_topo_sim: unknown field group '" << name << "' in " << path << "\n";
      return false;
    }
    groups.insert(group->second);
  }
  return true;
}

}  // namespace topo_tb
