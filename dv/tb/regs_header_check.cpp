// The harness builds take every dv/tb/*.cpp and this program has its own
// main, so it compiles to nothing unless the check rule names the header.
#ifdef ZVJ_REGS_HEADER

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "zvj_tb.h"
#include ZVJ_REGS_HEADER

namespace {

using zvj_tb::RegModel;

int checks = 0;
int failures = 0;
std::set<std::string> missing;

[[maybe_unused]] void header_missing(const char* name) {
  if (missing.insert(name).second) {
    std::printf("regs_header_check: %s is missing from the header\n", name);
    ++failures;
  }
}

}  // namespace

// ABSENT HEADER NAMES
// A name the header lacks evaluates to zero and is reported once, so one
// run lists every difference instead of stopping at a compile error.
#define HEADER_MISSING(name) (header_missing(#name), 0u)

#ifndef ZVJ_N_ETA
#define ZVJ_N_ETA HEADER_MISSING(ZVJ_N_ETA)
#endif
#ifndef ZVJ_N_PHI
#define ZVJ_N_PHI HEADER_MISSING(ZVJ_N_PHI)
#endif
#ifndef ZVJ_ID
#define ZVJ_ID HEADER_MISSING(ZVJ_ID)
#endif
#ifndef ZVJ_ID_VALUE
#define ZVJ_ID_VALUE HEADER_MISSING(ZVJ_ID_VALUE)
#endif
#ifndef ZVJ_CTRL
#define ZVJ_CTRL HEADER_MISSING(ZVJ_CTRL)
#endif
#ifndef ZVJ_CTRL_RESET
#define ZVJ_CTRL_RESET HEADER_MISSING(ZVJ_CTRL_RESET)
#endif
#ifndef ZVJ_CTRL_ENABLE_SHIFT
#define ZVJ_CTRL_ENABLE_SHIFT HEADER_MISSING(ZVJ_CTRL_ENABLE_SHIFT)
#endif
#ifndef ZVJ_CTRL_ENABLE_MASK
#define ZVJ_CTRL_ENABLE_MASK HEADER_MISSING(ZVJ_CTRL_ENABLE_MASK)
#endif
#ifndef ZVJ_CTRL_CNT_CLEAR_SHIFT
#define ZVJ_CTRL_CNT_CLEAR_SHIFT HEADER_MISSING(ZVJ_CTRL_CNT_CLEAR_SHIFT)
#endif
#ifndef ZVJ_CTRL_CNT_CLEAR_MASK
#define ZVJ_CTRL_CNT_CLEAR_MASK HEADER_MISSING(ZVJ_CTRL_CNT_CLEAR_MASK)
#endif
#ifndef ZVJ_STATUS
#define ZVJ_STATUS HEADER_MISSING(ZVJ_STATUS)
#endif
#ifndef ZVJ_STATUS_RESET
#define ZVJ_STATUS_RESET HEADER_MISSING(ZVJ_STATUS_RESET)
#endif
#ifndef ZVJ_STATUS_FRAME_OPEN_SHIFT
#define ZVJ_STATUS_FRAME_OPEN_SHIFT HEADER_MISSING(ZVJ_STATUS_FRAME_OPEN_SHIFT)
#endif
#ifndef ZVJ_STATUS_FRAME_OPEN_MASK
#define ZVJ_STATUS_FRAME_OPEN_MASK HEADER_MISSING(ZVJ_STATUS_FRAME_OPEN_MASK)
#endif
#ifndef ZVJ_STATUS_BUSY_SHIFT
#define ZVJ_STATUS_BUSY_SHIFT HEADER_MISSING(ZVJ_STATUS_BUSY_SHIFT)
#endif
#ifndef ZVJ_STATUS_BUSY_MASK
#define ZVJ_STATUS_BUSY_MASK HEADER_MISSING(ZVJ_STATUS_BUSY_MASK)
#endif
#ifndef ZVJ_STICKY
#define ZVJ_STICKY HEADER_MISSING(ZVJ_STICKY)
#endif
#ifndef ZVJ_STICKY_RESET
#define ZVJ_STICKY_RESET HEADER_MISSING(ZVJ_STICKY_RESET)
#endif
#ifndef ZVJ_STICKY_LINK_ERROR_SHIFT
#define ZVJ_STICKY_LINK_ERROR_SHIFT HEADER_MISSING(ZVJ_STICKY_LINK_ERROR_SHIFT)
#endif
#ifndef ZVJ_STICKY_LINK_ERROR_MASK
#define ZVJ_STICKY_LINK_ERROR_MASK HEADER_MISSING(ZVJ_STICKY_LINK_ERROR_MASK)
#endif
#ifndef ZVJ_STICKY_BX_SPLIT_SHIFT
#define ZVJ_STICKY_BX_SPLIT_SHIFT HEADER_MISSING(ZVJ_STICKY_BX_SPLIT_SHIFT)
#endif
#ifndef ZVJ_STICKY_BX_SPLIT_MASK
#define ZVJ_STICKY_BX_SPLIT_MASK HEADER_MISSING(ZVJ_STICKY_BX_SPLIT_MASK)
#endif
#ifndef ZVJ_STICKY_DERAND_OVERFLOW_SHIFT
#define ZVJ_STICKY_DERAND_OVERFLOW_SHIFT HEADER_MISSING(ZVJ_STICKY_DERAND_OVERFLOW_SHIFT)
#endif
#ifndef ZVJ_STICKY_DERAND_OVERFLOW_MASK
#define ZVJ_STICKY_DERAND_OVERFLOW_MASK HEADER_MISSING(ZVJ_STICKY_DERAND_OVERFLOW_MASK)
#endif
#ifndef ZVJ_JET_SEED
#define ZVJ_JET_SEED HEADER_MISSING(ZVJ_JET_SEED)
#endif
#ifndef ZVJ_JET_SEED_MASK
#define ZVJ_JET_SEED_MASK HEADER_MISSING(ZVJ_JET_SEED_MASK)
#endif
#ifndef ZVJ_JET_SEED_RESET
#define ZVJ_JET_SEED_RESET HEADER_MISSING(ZVJ_JET_SEED_RESET)
#endif
#ifndef ZVJ_EG_SEED
#define ZVJ_EG_SEED HEADER_MISSING(ZVJ_EG_SEED)
#endif
#ifndef ZVJ_EG_SEED_MASK
#define ZVJ_EG_SEED_MASK HEADER_MISSING(ZVJ_EG_SEED_MASK)
#endif
#ifndef ZVJ_EG_SEED_RESET
#define ZVJ_EG_SEED_RESET HEADER_MISSING(ZVJ_EG_SEED_RESET)
#endif
#ifndef ZVJ_TAU_SEED
#define ZVJ_TAU_SEED HEADER_MISSING(ZVJ_TAU_SEED)
#endif
#ifndef ZVJ_TAU_SEED_MASK
#define ZVJ_TAU_SEED_MASK HEADER_MISSING(ZVJ_TAU_SEED_MASK)
#endif
#ifndef ZVJ_TAU_SEED_RESET
#define ZVJ_TAU_SEED_RESET HEADER_MISSING(ZVJ_TAU_SEED_RESET)
#endif
#ifndef ZVJ_PU_THRESHOLD
#define ZVJ_PU_THRESHOLD HEADER_MISSING(ZVJ_PU_THRESHOLD)
#endif
#ifndef ZVJ_PU_THRESHOLD_MASK
#define ZVJ_PU_THRESHOLD_MASK HEADER_MISSING(ZVJ_PU_THRESHOLD_MASK)
#endif
#ifndef ZVJ_PU_THRESHOLD_RESET
#define ZVJ_PU_THRESHOLD_RESET HEADER_MISSING(ZVJ_PU_THRESHOLD_RESET)
#endif
#ifndef ZVJ_MET_THRESHOLD
#define ZVJ_MET_THRESHOLD HEADER_MISSING(ZVJ_MET_THRESHOLD)
#endif
#ifndef ZVJ_MET_THRESHOLD_MASK
#define ZVJ_MET_THRESHOLD_MASK HEADER_MISSING(ZVJ_MET_THRESHOLD_MASK)
#endif
#ifndef ZVJ_MET_THRESHOLD_RESET
#define ZVJ_MET_THRESHOLD_RESET HEADER_MISSING(ZVJ_MET_THRESHOLD_RESET)
#endif
#ifndef ZVJ_HT_THRESHOLD
#define ZVJ_HT_THRESHOLD HEADER_MISSING(ZVJ_HT_THRESHOLD)
#endif
#ifndef ZVJ_HT_THRESHOLD_MASK
#define ZVJ_HT_THRESHOLD_MASK HEADER_MISSING(ZVJ_HT_THRESHOLD_MASK)
#endif
#ifndef ZVJ_HT_THRESHOLD_RESET
#define ZVJ_HT_THRESHOLD_RESET HEADER_MISSING(ZVJ_HT_THRESHOLD_RESET)
#endif
#ifndef ZVJ_BUSY_THRESHOLD
#define ZVJ_BUSY_THRESHOLD HEADER_MISSING(ZVJ_BUSY_THRESHOLD)
#endif
#ifndef ZVJ_BUSY_THRESHOLD_MASK
#define ZVJ_BUSY_THRESHOLD_MASK HEADER_MISSING(ZVJ_BUSY_THRESHOLD_MASK)
#endif
#ifndef ZVJ_BUSY_THRESHOLD_RESET
#define ZVJ_BUSY_THRESHOLD_RESET HEADER_MISSING(ZVJ_BUSY_THRESHOLD_RESET)
#endif
#ifndef ZVJ_EVENT_COUNT
#define ZVJ_EVENT_COUNT HEADER_MISSING(ZVJ_EVENT_COUNT)
#endif
#ifndef ZVJ_LANE_ENABLE_BASE
#define ZVJ_LANE_ENABLE_BASE HEADER_MISSING(ZVJ_LANE_ENABLE_BASE)
#endif
#ifndef ZVJ_LANE_ENABLE_STRIDE
#define ZVJ_LANE_ENABLE_STRIDE HEADER_MISSING(ZVJ_LANE_ENABLE_STRIDE)
#endif
#ifndef ZVJ_LANE_ENABLE_WORDS
#define ZVJ_LANE_ENABLE_WORDS HEADER_MISSING(ZVJ_LANE_ENABLE_WORDS)
#endif
#ifndef ZVJ_LANE_ENABLE
#define ZVJ_LANE_ENABLE(n) HEADER_MISSING(ZVJ_LANE_ENABLE)
#endif
#ifndef ZVJ_LANE_ENABLE_MASK
#define ZVJ_LANE_ENABLE_MASK(n) HEADER_MISSING(ZVJ_LANE_ENABLE_MASK)
#endif
#ifndef ZVJ_LANE_ENABLE_RESET
#define ZVJ_LANE_ENABLE_RESET(n) HEADER_MISSING(ZVJ_LANE_ENABLE_RESET)
#endif
#ifndef ZVJ_VERSION
#define ZVJ_VERSION HEADER_MISSING(ZVJ_VERSION)
#endif
#ifndef ZVJ_VERSION_RESET
#define ZVJ_VERSION_RESET HEADER_MISSING(ZVJ_VERSION_RESET)
#endif
#ifndef ZVJ_VERSION_MINOR_SHIFT
#define ZVJ_VERSION_MINOR_SHIFT HEADER_MISSING(ZVJ_VERSION_MINOR_SHIFT)
#endif
#ifndef ZVJ_VERSION_MINOR_MASK
#define ZVJ_VERSION_MINOR_MASK HEADER_MISSING(ZVJ_VERSION_MINOR_MASK)
#endif
#ifndef ZVJ_VERSION_MAJOR_SHIFT
#define ZVJ_VERSION_MAJOR_SHIFT HEADER_MISSING(ZVJ_VERSION_MAJOR_SHIFT)
#endif
#ifndef ZVJ_VERSION_MAJOR_MASK
#define ZVJ_VERSION_MAJOR_MASK HEADER_MISSING(ZVJ_VERSION_MAJOR_MASK)
#endif
#ifndef ZVJ_L1A_RECEIVED
#define ZVJ_L1A_RECEIVED HEADER_MISSING(ZVJ_L1A_RECEIVED)
#endif
#ifndef ZVJ_L1A_MATCHED
#define ZVJ_L1A_MATCHED HEADER_MISSING(ZVJ_L1A_MATCHED)
#endif
#ifndef ZVJ_L1A_UNMATCHED
#define ZVJ_L1A_UNMATCHED HEADER_MISSING(ZVJ_L1A_UNMATCHED)
#endif
#ifndef ZVJ_L1A_DUPLICATE
#define ZVJ_L1A_DUPLICATE HEADER_MISSING(ZVJ_L1A_DUPLICATE)
#endif
#ifndef ZVJ_L1A_TOO_OLD
#define ZVJ_L1A_TOO_OLD HEADER_MISSING(ZVJ_L1A_TOO_OLD)
#endif
#ifndef ZVJ_L1A_OVERFLOW
#define ZVJ_L1A_OVERFLOW HEADER_MISSING(ZVJ_L1A_OVERFLOW)
#endif
#ifndef ZVJ_RECORDS_SENT
#define ZVJ_RECORDS_SENT HEADER_MISSING(ZVJ_RECORDS_SENT)
#endif
#ifndef ZVJ_BUSY_CYCLES
#define ZVJ_BUSY_CYCLES HEADER_MISSING(ZVJ_BUSY_CYCLES)
#endif
#ifndef ZVJ_READOUT_COUNT_BASE
#define ZVJ_READOUT_COUNT_BASE HEADER_MISSING(ZVJ_READOUT_COUNT_BASE)
#endif
#ifndef ZVJ_READOUT_COUNT_STRIDE
#define ZVJ_READOUT_COUNT_STRIDE HEADER_MISSING(ZVJ_READOUT_COUNT_STRIDE)
#endif
#ifndef ZVJ_READOUT_COUNT_WORDS
#define ZVJ_READOUT_COUNT_WORDS HEADER_MISSING(ZVJ_READOUT_COUNT_WORDS)
#endif
#ifndef ZVJ_GAIN_BASE
#define ZVJ_GAIN_BASE HEADER_MISSING(ZVJ_GAIN_BASE)
#endif
#ifndef ZVJ_GAIN_STRIDE
#define ZVJ_GAIN_STRIDE HEADER_MISSING(ZVJ_GAIN_STRIDE)
#endif
#ifndef ZVJ_GAIN
#define ZVJ_GAIN(e) HEADER_MISSING(ZVJ_GAIN)
#endif
#ifndef ZVJ_GAIN_EM_SHIFT
#define ZVJ_GAIN_EM_SHIFT HEADER_MISSING(ZVJ_GAIN_EM_SHIFT)
#endif
#ifndef ZVJ_GAIN_EM_MASK
#define ZVJ_GAIN_EM_MASK HEADER_MISSING(ZVJ_GAIN_EM_MASK)
#endif
#ifndef ZVJ_GAIN_HAD_SHIFT
#define ZVJ_GAIN_HAD_SHIFT HEADER_MISSING(ZVJ_GAIN_HAD_SHIFT)
#endif
#ifndef ZVJ_GAIN_HAD_MASK
#define ZVJ_GAIN_HAD_MASK HEADER_MISSING(ZVJ_GAIN_HAD_MASK)
#endif
#ifndef ZVJ_GAIN_ONE
#define ZVJ_GAIN_ONE HEADER_MISSING(ZVJ_GAIN_ONE)
#endif
#ifndef ZVJ_GAIN_RESET
#define ZVJ_GAIN_RESET HEADER_MISSING(ZVJ_GAIN_RESET)
#endif
#ifndef ZVJ_TOWER_MASK_BASE
#define ZVJ_TOWER_MASK_BASE HEADER_MISSING(ZVJ_TOWER_MASK_BASE)
#endif
#ifndef ZVJ_TOWER_MASK_STRIDE
#define ZVJ_TOWER_MASK_STRIDE HEADER_MISSING(ZVJ_TOWER_MASK_STRIDE)
#endif
#ifndef ZVJ_TOWER_MASK
#define ZVJ_TOWER_MASK(l, h) HEADER_MISSING(ZVJ_TOWER_MASK)
#endif
#ifndef ZVJ_TOWER_MASK_MASK
#define ZVJ_TOWER_MASK_MASK(h) HEADER_MISSING(ZVJ_TOWER_MASK_MASK)
#endif
#ifndef ZVJ_TOWER_MASK_RESET
#define ZVJ_TOWER_MASK_RESET HEADER_MISSING(ZVJ_TOWER_MASK_RESET)
#endif
#ifndef ZVJ_HDR_ERR_COUNT_BASE
#define ZVJ_HDR_ERR_COUNT_BASE HEADER_MISSING(ZVJ_HDR_ERR_COUNT_BASE)
#endif
#ifndef ZVJ_HDR_ERR_COUNT_STRIDE
#define ZVJ_HDR_ERR_COUNT_STRIDE HEADER_MISSING(ZVJ_HDR_ERR_COUNT_STRIDE)
#endif
#ifndef ZVJ_HDR_ERR_COUNT
#define ZVJ_HDR_ERR_COUNT(l) HEADER_MISSING(ZVJ_HDR_ERR_COUNT)
#endif
#ifndef ZVJ_TRL_ERR_COUNT_BASE
#define ZVJ_TRL_ERR_COUNT_BASE HEADER_MISSING(ZVJ_TRL_ERR_COUNT_BASE)
#endif
#ifndef ZVJ_TRL_ERR_COUNT_STRIDE
#define ZVJ_TRL_ERR_COUNT_STRIDE HEADER_MISSING(ZVJ_TRL_ERR_COUNT_STRIDE)
#endif
#ifndef ZVJ_TRL_ERR_COUNT
#define ZVJ_TRL_ERR_COUNT(l) HEADER_MISSING(ZVJ_TRL_ERR_COUNT)
#endif
#ifndef ZVJ_ERR_COUNT_MASK
#define ZVJ_ERR_COUNT_MASK HEADER_MISSING(ZVJ_ERR_COUNT_MASK)
#endif
#ifndef ZVJ_ISO_ETA_BINS
#define ZVJ_ISO_ETA_BINS HEADER_MISSING(ZVJ_ISO_ETA_BINS)
#endif
#ifndef ZVJ_ISO_ET_BINS
#define ZVJ_ISO_ET_BINS HEADER_MISSING(ZVJ_ISO_ET_BINS)
#endif
#ifndef ZVJ_EG_ISO_LUT_BASE
#define ZVJ_EG_ISO_LUT_BASE HEADER_MISSING(ZVJ_EG_ISO_LUT_BASE)
#endif
#ifndef ZVJ_TAU_ISO_LUT_BASE
#define ZVJ_TAU_ISO_LUT_BASE HEADER_MISSING(ZVJ_TAU_ISO_LUT_BASE)
#endif
#ifndef ZVJ_ISO_LUT_STRIDE
#define ZVJ_ISO_LUT_STRIDE HEADER_MISSING(ZVJ_ISO_LUT_STRIDE)
#endif
#ifndef ZVJ_EG_ISO_LUT
#define ZVJ_EG_ISO_LUT(r, b) HEADER_MISSING(ZVJ_EG_ISO_LUT)
#endif
#ifndef ZVJ_TAU_ISO_LUT
#define ZVJ_TAU_ISO_LUT(r, b) HEADER_MISSING(ZVJ_TAU_ISO_LUT)
#endif
#ifndef ZVJ_ISO_LUT_MASK
#define ZVJ_ISO_LUT_MASK HEADER_MISSING(ZVJ_ISO_LUT_MASK)
#endif
#ifndef ZVJ_ISO_LUT_RESET
#define ZVJ_ISO_LUT_RESET HEADER_MISSING(ZVJ_ISO_LUT_RESET)
#endif

namespace {

using zvj_tb::kNEta;
using zvj_tb::kNPhi;

// REPORTING

void expect(const std::string& name, const std::string& what, uint64_t header, uint64_t spec) {
  ++checks;
  if (header == spec) return;
  std::printf("regs_header_check: %s: %s is 0x%llX in the header, 0x%llX in the register map\n", name.c_str(),
              what.c_str(), static_cast<unsigned long long>(header), static_cast<unsigned long long>(spec));
  ++failures;
}

void expect_true(const std::string& name, const std::string& what, bool holds) {
  ++checks;
  if (holds) return;
  std::printf("regs_header_check: %s: %s\n", name.c_str(), what.c_str());
  ++failures;
}

std::string indexed(const std::string& name, uint32_t index) { return name + "[" + std::to_string(index) + "]"; }

// REGISTER MAP OF THE HARNESS

bool harness_address(const std::string& name, uint32_t& address) {
  int words = 0;
  return zvj_tb::register_address(name, address, words);
}

uint32_t spec_address(const std::string& name) {
  uint32_t address = 0;
  if (!harness_address(name, address)) {
    std::printf("regs_header_check: %s is not in the harness register table\n", name.c_str());
    ++failures;
  }
  return address;
}

int spec_words(const std::string& name) {
  uint32_t address = 0;
  int words = 0;
  zvj_tb::register_address(name, address, words);
  return words;
}

// An upper TOWER_MASK word at the reduced grid has no error response in the
// harness, and counts as mapped.
bool mapped(const RegModel& model, uint32_t address) {
  const zvj_tb::ApbExpect response = model.expect(false, address);
  return !response.slverr.value_or(false);
}

bool read_only(const RegModel& model, uint32_t address) {
  return model.expect(true, address).slverr.value_or(false);
}

uint32_t read(const RegModel& model, uint32_t address) { return model.expect(false, address).rdata.value_or(0); }

uint32_t reset_value(uint32_t address) { return read(RegModel(), address); }

// Bits that read back as one after writing ones with every strobe
uint32_t writable_bits(uint32_t address) {
  RegModel model;
  model.write(address, 0xFFFFFFFF, 0xF);
  return read(model, address);
}

zvj_tb::LinkEvent link_event(int lane, zvj::LaneState state, bool bx_split) {
  zvj_tb::LinkEvent event;
  event.in.init(kNEta, kNPhi);
  if (lane >= 0) event.in.lane[lane].state = state;
  event.in.bx_split = bx_split;
  return event;
}

// HEADER TEXT
// Access types live only in the comments of the header, so they are read
// from its text.
std::map<std::string, std::string> header_comments() {
  std::map<std::string, std::string> comments;
  std::ifstream file(ZVJ_REGS_HEADER);
  if (!file) {
    std::printf("regs_header_check: cannot read %s\n", ZVJ_REGS_HEADER);
    ++failures;
    return comments;
  }
  std::string line;
  while (std::getline(file, line)) {
    const std::string define = "#define ";
    if (line.compare(0, define.size(), define) != 0) continue;
    const size_t end = line.find_first_of(" (", define.size());
    const std::string name = line.substr(define.size(), end - define.size());
    const size_t comment = line.find("/*");
    comments[name] = comment == std::string::npos ? "" : line.substr(comment);
  }
  return comments;
}

bool says(const std::map<std::string, std::string>& comments, const std::string& name, const std::string& text) {
  const auto found = comments.find(name);
  return found != comments.end() && found->second.find(text) != std::string::npos;
}

// FIELDS

struct Field {
  const char* name;
  uint32_t shift;
  uint32_t mask;
};

void check_field(const std::string& name, const Field& field) {
  const uint32_t run = field.shift < 32 ? field.mask >> field.shift : 0;
  const bool one_run = field.shift < 32 && field.mask != 0 && (run & 1) && (run & (run + 1)) == 0 &&
                       (run << field.shift) == field.mask;
  char text[96];
  std::snprintf(text, sizeof text, "mask 0x%X is not one run of ones from shift %u", field.mask, field.shift);
  expect_true(name + "." + field.name, text, one_run);
}

// CHECKS

struct Single {
  const char* name;
  uint32_t address;
};

std::vector<Single> header_singles() {
  std::vector<Single> list = {
      {"ID", ZVJ_ID},
      {"CTRL", ZVJ_CTRL},
      {"STATUS", ZVJ_STATUS},
      {"STICKY", ZVJ_STICKY},
      {"JET_SEED", ZVJ_JET_SEED},
      {"EG_SEED", ZVJ_EG_SEED},
      {"TAU_SEED", ZVJ_TAU_SEED},
      {"PU_THRESHOLD", ZVJ_PU_THRESHOLD},
      {"MET_THRESHOLD", ZVJ_MET_THRESHOLD},
      {"HT_THRESHOLD", ZVJ_HT_THRESHOLD},
      {"BUSY_THRESHOLD", ZVJ_BUSY_THRESHOLD},
      {"EVENT_COUNT", ZVJ_EVENT_COUNT},
      {"VERSION", ZVJ_VERSION},
      {"L1A_RECEIVED", ZVJ_L1A_RECEIVED},
      {"L1A_MATCHED", ZVJ_L1A_MATCHED},
      {"L1A_UNMATCHED", ZVJ_L1A_UNMATCHED},
      {"L1A_DUPLICATE", ZVJ_L1A_DUPLICATE},
      {"L1A_TOO_OLD", ZVJ_L1A_TOO_OLD},
      {"L1A_OVERFLOW", ZVJ_L1A_OVERFLOW},
      {"RECORDS_SENT", ZVJ_RECORDS_SENT},
      {"BUSY_CYCLES", ZVJ_BUSY_CYCLES},
  };
  return list;
}

// Every word the header names against every word the harness maps, so a
// register left out of either shows up by name.
void check_address_map() {
  std::map<uint32_t, std::vector<std::string>> header;
  for (const Single& single : header_singles()) header[single.address].push_back(single.name);
  for (uint32_t n = 0; n < ZVJ_LANE_ENABLE_WORDS; ++n)
    header[ZVJ_LANE_ENABLE(n)].push_back("LANE_ENABLE" + std::to_string(n));
  for (int e = 0; e < kNEta; ++e) header[ZVJ_GAIN(e)].push_back(indexed("GAIN", e));
  for (int l = 0; l < kNPhi; ++l)
    for (int h = 0; h < 2; ++h) header[ZVJ_TOWER_MASK(l, h)].push_back(indexed("TOWER_MASK", 2 * l + h));
  for (int l = 0; l < kNPhi; ++l) {
    header[ZVJ_HDR_ERR_COUNT(l)].push_back(indexed("HDR_ERR_COUNT", l));
    header[ZVJ_TRL_ERR_COUNT(l)].push_back(indexed("TRL_ERR_COUNT", l));
  }
  for (uint32_t r = 0; r < ZVJ_ISO_ETA_BINS; ++r)
    for (uint32_t b = 0; b < ZVJ_ISO_ET_BINS; ++b) {
      header[ZVJ_EG_ISO_LUT(r, b)].push_back(indexed("EG_ISO_LUT", 16 * r + b));
      header[ZVJ_TAU_ISO_LUT(r, b)].push_back(indexed("TAU_ISO_LUT", 16 * r + b));
    }

  const RegModel model;
  for (const auto& entry : header) {
    const std::string& name = entry.second.front();
    expect_true(name, "shares its address with " + entry.second.back(), entry.second.size() == 1);
    expect_true(name, "address is not word aligned", (entry.first & 3) == 0);
    expect_true(name, "address is outside the 12-bit map", entry.first < 0x1000);
    if (entry.first >= 0x1000) continue;
    const bool known = mapped(model, entry.first);
    expect_true(name, "header address is unmapped in the register map", known);
    if (known)
      expect_true(name,
                  "header address is " + zvj_tb::register_name(entry.first) + " in the register map",
                  zvj_tb::register_name(entry.first) == name);
  }
  for (uint32_t address = 0; address < 0x1000; address += 4)
    if (mapped(model, address))
      expect_true(zvj_tb::register_name(address), "missing from the header", header.count(address) == 1);
}

void check_singles(const std::map<std::string, std::string>& comments) {
  for (const Single& single : header_singles()) {
    expect(single.name, "offset", single.address, spec_address(single.name));
    const uint32_t address = spec_address(single.name);

    // Only STICKY clears on one, and the header says so in a comment
    RegModel model;
    model.set_overflow();
    const uint32_t before = read(model, address);
    model.write(address, 0xFFFFFFFF, 0xF);
    const bool write_one_clears = !read_only(model, address) && before != 0 && read(model, address) == 0;
    expect_true(single.name,
                write_one_clears ? "write-1-to-clear in the register map, not marked in the header"
                                 : "marked write-1-to-clear in the header, not in the register map",
                says(comments, std::string("ZVJ_") + single.name, "write 1 to clear") == write_one_clears);
  }
  expect("ID", "value", ZVJ_ID_VALUE, reset_value(spec_address("ID")));
  RegModel counting;
  counting.count_open();
  expect("EVENT_COUNT", "value after one frame", read(counting, ZVJ_EVENT_COUNT), 1);
}

void check_ctrl(const std::map<std::string, std::string>& comments) {
  const Field enable{"ENABLE", ZVJ_CTRL_ENABLE_SHIFT, ZVJ_CTRL_ENABLE_MASK};
  const Field clear{"CNT_CLEAR", ZVJ_CTRL_CNT_CLEAR_SHIFT, ZVJ_CTRL_CNT_CLEAR_MASK};
  check_field("CTRL", enable);
  check_field("CTRL", clear);
  expect("CTRL", "reset", ZVJ_CTRL_RESET, reset_value(spec_address("CTRL")));

  RegModel model;
  model.write(ZVJ_CTRL, 0, 0xF);
  model.write(ZVJ_CTRL, enable.mask, 0xF);
  expect_true("CTRL.ENABLE", "writing its mask does not set ENABLE", model.enable());
  model.write(ZVJ_CTRL, ~enable.mask, 0xF);
  expect_true("CTRL.ENABLE", "writing every other bit does not clear ENABLE", !model.enable());

  // CNT_CLEAR reads zero and is the only bit that clears the counters
  model = RegModel();
  model.count_open();
  model.write(ZVJ_CTRL, ~clear.mask, 0xF);
  expect_true("CTRL.CNT_CLEAR", "writing every other bit clears the counters", model.event_count() == 1);
  model.write(ZVJ_CTRL, clear.mask, 0xF);
  expect_true("CTRL.CNT_CLEAR", "writing its mask does not clear the counters", model.event_count() == 0);
  expect("CTRL.CNT_CLEAR", "read back", read(model, ZVJ_CTRL) & clear.mask, 0);
  expect_true("CTRL.CNT_CLEAR", "reads 0 in the register map, not marked in the header",
              says(comments, "ZVJ_CTRL_CNT_CLEAR_MASK", "reads 0"));
}

// The harness never drives FRAME_OPEN, so its position is taken from the
// register map here.
constexpr uint32_t kStatusFrameOpen = 1u << 0;

void check_status() {
  const Field open{"FRAME_OPEN", ZVJ_STATUS_FRAME_OPEN_SHIFT, ZVJ_STATUS_FRAME_OPEN_MASK};
  const Field busy{"BUSY", ZVJ_STATUS_BUSY_SHIFT, ZVJ_STATUS_BUSY_MASK};
  check_field("STATUS", open);
  check_field("STATUS", busy);
  expect("STATUS", "reset", ZVJ_STATUS_RESET, reset_value(spec_address("STATUS")));
  expect("STATUS.FRAME_OPEN", "mask", open.mask, kStatusFrameOpen);

  RegModel model;
  model.set_busy(true);
  expect("STATUS.BUSY", "mask", busy.mask, read(model, spec_address("STATUS")));
}

void check_sticky() {
  const Field link{"LINK_ERROR", ZVJ_STICKY_LINK_ERROR_SHIFT, ZVJ_STICKY_LINK_ERROR_MASK};
  const Field split{"BX_SPLIT", ZVJ_STICKY_BX_SPLIT_SHIFT, ZVJ_STICKY_BX_SPLIT_MASK};
  const Field overflow{"DERAND_OVERFLOW", ZVJ_STICKY_DERAND_OVERFLOW_SHIFT, ZVJ_STICKY_DERAND_OVERFLOW_MASK};
  for (const Field& field : {link, split, overflow}) check_field("STICKY", field);
  expect("STICKY", "reset", ZVJ_STICKY_RESET, reset_value(spec_address("STICKY")));

  // A trailer error raises LINK_ERROR alone, a BX split raises both
  RegModel model;
  model.count_event(link_event(0, zvj::LaneState::kTrailerError, false));
  const uint32_t link_bits = model.sticky();
  expect("STICKY.LINK_ERROR", "mask", link.mask, link_bits);
  model = RegModel();
  model.count_event(link_event(-1, zvj::LaneState::kLive, true));
  expect("STICKY.BX_SPLIT", "mask", split.mask, model.sticky() & ~link_bits);
  model = RegModel();
  model.set_overflow();
  expect("STICKY.DERAND_OVERFLOW", "mask", overflow.mask, model.sticky());

  // Writing a field mask clears that field and no other
  for (const Field& field : {link, split, overflow}) {
    model = RegModel();
    model.count_event(link_event(-1, zvj::LaneState::kLive, true));
    model.set_overflow();
    const uint32_t all = model.sticky();
    model.write(ZVJ_STICKY, field.mask, 0xF);
    expect(std::string("STICKY.") + field.name, "bits left after writing its mask", model.sticky(), all & ~field.mask);
  }
}

void check_thresholds() {
  struct Threshold {
    const char* name;
    uint32_t address, mask, reset;
    std::function<uint32_t(const RegModel&)> value;
  };
  const std::vector<Threshold> list = {
      {"JET_SEED", ZVJ_JET_SEED, ZVJ_JET_SEED_MASK, ZVJ_JET_SEED_RESET,
       [](const RegModel& model) { return model.thresholds().jet_seed; }},
      {"EG_SEED", ZVJ_EG_SEED, ZVJ_EG_SEED_MASK, ZVJ_EG_SEED_RESET,
       [](const RegModel& model) { return model.thresholds().eg_seed; }},
      {"TAU_SEED", ZVJ_TAU_SEED, ZVJ_TAU_SEED_MASK, ZVJ_TAU_SEED_RESET,
       [](const RegModel& model) { return model.thresholds().tau_seed; }},
      {"PU_THRESHOLD", ZVJ_PU_THRESHOLD, ZVJ_PU_THRESHOLD_MASK, ZVJ_PU_THRESHOLD_RESET,
       [](const RegModel& model) { return model.thresholds().pu_threshold; }},
      {"MET_THRESHOLD", ZVJ_MET_THRESHOLD, ZVJ_MET_THRESHOLD_MASK, ZVJ_MET_THRESHOLD_RESET,
       [](const RegModel& model) { return model.thresholds().met_threshold; }},
      {"HT_THRESHOLD", ZVJ_HT_THRESHOLD, ZVJ_HT_THRESHOLD_MASK, ZVJ_HT_THRESHOLD_RESET,
       [](const RegModel& model) { return model.thresholds().ht_threshold; }},
      {"BUSY_THRESHOLD", ZVJ_BUSY_THRESHOLD, ZVJ_BUSY_THRESHOLD_MASK, ZVJ_BUSY_THRESHOLD_RESET,
       [](const RegModel& model) { return model.busy_threshold(); }},
  };
  for (const Threshold& threshold : list) {
    const uint32_t address = spec_address(threshold.name);
    expect(threshold.name, "mask", threshold.mask, writable_bits(address));
    expect(threshold.name, "reset", threshold.reset, reset_value(address));

    // The value written at the header offset is the one the design uses
    RegModel model;
    model.write(threshold.address, 0xFFFFFFFF, 0xF);
    expect(threshold.name, "mask at the header offset", threshold.mask, threshold.value(model));
  }
}

void check_lane_enable() {
  expect("LANE_ENABLE", "base", ZVJ_LANE_ENABLE_BASE, spec_address("LANE_ENABLE0"));
  expect("LANE_ENABLE", "stride", ZVJ_LANE_ENABLE_STRIDE, spec_address("LANE_ENABLE1") - spec_address("LANE_ENABLE0"));
  uint32_t words = 0;
  uint32_t address = 0;
  while (harness_address("LANE_ENABLE" + std::to_string(words), address)) ++words;
  expect("LANE_ENABLE", "words", ZVJ_LANE_ENABLE_WORDS, words);

  for (uint32_t n = 0; n < words; ++n) {
    const std::string name = "LANE_ENABLE" + std::to_string(n);
    expect(name, "offset", ZVJ_LANE_ENABLE(n), spec_address(name));
    expect(name, "mask", ZVJ_LANE_ENABLE_MASK(n), writable_bits(spec_address(name)));
    expect(name, "reset", ZVJ_LANE_ENABLE_RESET(n), reset_value(spec_address(name)));
    for (uint32_t bit = 0; bit < 32 && 32 * n + bit < static_cast<uint32_t>(kNPhi); ++bit) {
      RegModel model;
      for (uint32_t k = 0; k < words; ++k) model.write(spec_address("LANE_ENABLE" + std::to_string(k)), 0, 0xF);
      model.write(ZVJ_LANE_ENABLE(n), 1u << bit, 0xF);
      const int lane = static_cast<int>(32 * n + bit);
      bool alone = model.lane_enabled(lane);
      for (int other = 0; other < kNPhi; ++other)
        if (other != lane && model.lane_enabled(other)) alone = false;
      expect_true(indexed(name, bit), "does not enable lane " + std::to_string(lane) + " alone", alone);
    }
  }
}

// The model holds VERSION as one word, so its fields and release are
// compared with the constants of the register map.
void check_version() {
  const uint32_t address = spec_address("VERSION");
  const Field minor_field{"MINOR", ZVJ_VERSION_MINOR_SHIFT, ZVJ_VERSION_MINOR_MASK};
  const Field major_field{"MAJOR", ZVJ_VERSION_MAJOR_SHIFT, ZVJ_VERSION_MAJOR_MASK};
  check_field("VERSION", minor_field);
  check_field("VERSION", major_field);
  expect("VERSION.MINOR", "mask", minor_field.mask, zvj_tb::reg::kVersionMinorMask);
  expect("VERSION.MAJOR", "mask", major_field.mask, zvj_tb::reg::kVersionMajorMask);

  expect("VERSION", "reset", ZVJ_VERSION_RESET, reset_value(address));
  expect("VERSION", "reset bits outside MINOR and MAJOR",
         ZVJ_VERSION_RESET & ~(minor_field.mask | major_field.mask), 0);
  if (minor_field.shift < 32 && major_field.shift < 32) {
    expect("VERSION.MINOR", "release", (ZVJ_VERSION_RESET & minor_field.mask) >> minor_field.shift,
           zvj_tb::reg::kVersionMinor);
    expect("VERSION.MAJOR", "release", (ZVJ_VERSION_RESET & major_field.mask) >> major_field.shift,
           zvj_tb::reg::kVersionMajor);
  }

  // Read only, so a write of ones is refused and leaves the value
  expect_true("VERSION", "writable in the register map", read_only(RegModel(), address));
  expect("VERSION", "value after writing ones", ZVJ_VERSION_RESET, writable_bits(address));
}

void check_readout_counters() {
  const std::vector<Single> list = {
      {"L1A_RECEIVED", ZVJ_L1A_RECEIVED},   {"L1A_MATCHED", ZVJ_L1A_MATCHED},   {"L1A_UNMATCHED", ZVJ_L1A_UNMATCHED},
      {"L1A_DUPLICATE", ZVJ_L1A_DUPLICATE}, {"L1A_TOO_OLD", ZVJ_L1A_TOO_OLD},   {"L1A_OVERFLOW", ZVJ_L1A_OVERFLOW},
      {"RECORDS_SENT", ZVJ_RECORDS_SENT},   {"BUSY_CYCLES", ZVJ_BUSY_CYCLES},
  };
  expect("READOUT_COUNT", "base", ZVJ_READOUT_COUNT_BASE, spec_address("L1A_RECEIVED"));
  expect("READOUT_COUNT", "stride", ZVJ_READOUT_COUNT_STRIDE,
         spec_address("L1A_MATCHED") - spec_address("L1A_RECEIVED"));
  expect("READOUT_COUNT", "words", ZVJ_READOUT_COUNT_WORDS, list.size());

  // Counter k of the harness must read back at the k-th header name
  for (size_t k = 0; k < list.size(); ++k) {
    RegModel model;
    model.count_readout(static_cast<RegModel::Readout>(k));
    expect(list[k].name, "value read at the header offset", read(model, list[k].address), 1);
    expect(list[k].name, "offset from the base", list[k].address,
           ZVJ_READOUT_COUNT_BASE + ZVJ_READOUT_COUNT_STRIDE * static_cast<uint32_t>(k));
  }
}

void check_gain() {
  expect("GAIN", "base", ZVJ_GAIN_BASE, spec_address("GAIN"));
  expect("GAIN", "stride", ZVJ_GAIN_STRIDE, spec_address("GAIN[1]") - spec_address("GAIN[0]"));
  const Field em{"EM", ZVJ_GAIN_EM_SHIFT, ZVJ_GAIN_EM_MASK};
  const Field had{"HAD", ZVJ_GAIN_HAD_SHIFT, ZVJ_GAIN_HAD_MASK};
  check_field("GAIN", em);
  check_field("GAIN", had);
  expect("GAIN", "field masks", em.mask | had.mask, writable_bits(spec_address("GAIN")));
  expect("GAIN", "fields overlap", em.mask & had.mask, 0);

  for (int e = 0; e < kNEta; ++e) {
    const std::string name = indexed("GAIN", e);
    expect(name, "offset", ZVJ_GAIN(e), spec_address(name));
    expect(name, "reset", ZVJ_GAIN_RESET, reset_value(spec_address(name)));

    // Distinct values per ring and per part
    const uint32_t em_value = (0x135u + 7u * e) & (em.mask >> em.shift);
    const uint32_t had_value = (0x9A2u + 5u * e) & (had.mask >> had.shift);
    RegModel model;
    model.write(ZVJ_GAIN(e), (em_value << em.shift) | (had_value << had.shift), 0xF);
    const zvj::Tables tables = model.tables();
    expect(name + ".EM", "gain at the header field", em_value, tables.gain_em[e]);
    expect(name + ".HAD", "gain at the header field", had_value, tables.gain_had[e]);
  }

  // Unit gain calibrates a raw value to itself
  for (uint32_t raw : {1u, 100u, 255u, 510u})
    expect("GAIN", "unit gain applied to " + std::to_string(raw), zvj::calibrate_value(raw, ZVJ_GAIN_ONE), raw);
  RegModel model;
  const zvj::Tables tables = model.tables();
  expect("GAIN.EM", "unit gain against the reset value", ZVJ_GAIN_ONE, tables.gain_em[0]);
  expect("GAIN.HAD", "unit gain against the reset value", ZVJ_GAIN_ONE, tables.gain_had[0]);
}

void check_tower_mask() {
  expect("TOWER_MASK", "base", ZVJ_TOWER_MASK_BASE, spec_address("TOWER_MASK"));
  expect("TOWER_MASK", "stride", ZVJ_TOWER_MASK_STRIDE, spec_address("TOWER_MASK[2]") - spec_address("TOWER_MASK[0]"));
  for (int l = 0; l < kNPhi; ++l)
    for (int h = 0; h < 2; ++h) {
      const std::string name = indexed("TOWER_MASK", 2 * l + h);
      expect(name, "offset", ZVJ_TOWER_MASK(l, h), spec_address(name));
      expect(name, "mask", ZVJ_TOWER_MASK_MASK(h), writable_bits(spec_address(name)));
      expect(name, "reset", ZVJ_TOWER_MASK_RESET, reset_value(spec_address(name)));
    }

  // Bit i of word (l, h) masks eta 32h + i of lane l, checked on a few lanes
  for (int l : {0, 1, kNPhi / 2, kNPhi - 1})
    for (int h = 0; h < 2; ++h)
      for (int bit = 0; bit < 32 && 32 * h + bit < kNEta; ++bit) {
        RegModel model;
        model.write(ZVJ_TOWER_MASK(l, h), 1u << bit, 0xF);
        const zvj::Tables tables = model.tables();
        bool alone = tables.tower_mask[l] == uint64_t{1} << (32 * h + bit);
        for (int other = 0; other < kNPhi; ++other)
          if (other != l && tables.tower_mask[other] != 0) alone = false;
        expect_true(indexed(indexed("TOWER_MASK", 2 * l + h), bit),
                    "does not mask eta " + std::to_string(32 * h + bit) + " of lane " + std::to_string(l) + " alone",
                    alone);
      }
}

void check_error_counters() {
  struct Counter {
    const char* name;
    uint32_t base, stride;
    std::function<uint32_t(int)> address;
    zvj::LaneState state;
  };
  const std::vector<Counter> list = {
      {"HDR_ERR_COUNT", ZVJ_HDR_ERR_COUNT_BASE, ZVJ_HDR_ERR_COUNT_STRIDE,
       [](int l) { return static_cast<uint32_t>(ZVJ_HDR_ERR_COUNT(l)); }, zvj::LaneState::kHeaderError},
      {"TRL_ERR_COUNT", ZVJ_TRL_ERR_COUNT_BASE, ZVJ_TRL_ERR_COUNT_STRIDE,
       [](int l) { return static_cast<uint32_t>(ZVJ_TRL_ERR_COUNT(l)); }, zvj::LaneState::kTrailerError},
  };
  for (const Counter& counter : list) {
    const std::string name = counter.name;
    expect(name, "base", counter.base, spec_address(name));
    expect(name, "stride", counter.stride, spec_address(name + "[1]") - spec_address(name + "[0]"));
    for (int l = 0; l < kNPhi; ++l) {
      expect(indexed(name, l), "offset", counter.address(l), spec_address(indexed(name, l)));
      RegModel model;
      model.count_event(link_event(l, counter.state, false));
      expect(indexed(name, l), "value read at the header offset", read(model, counter.address(l)), 1);
    }

    // Saturation shows the counter width
    RegModel model;
    const zvj_tb::LinkEvent event = link_event(0, counter.state, false);
    for (int k = 0; k < 0x10010; ++k) model.count_event(event);
    expect(name, "mask", ZVJ_ERR_COUNT_MASK, read(model, counter.address(0)));
  }
}

void check_isolation() {
  const zvj::Tables shape;
  expect("ISO_LUT", "eta bins", ZVJ_ISO_ETA_BINS, shape.eg_iso_lut.size());
  expect("ISO_LUT", "ET bins", ZVJ_ISO_ET_BINS, shape.eg_iso_lut[0].size());
  expect("EG_ISO_LUT", "words", ZVJ_ISO_ETA_BINS * ZVJ_ISO_ET_BINS, spec_words("EG_ISO_LUT"));
  expect("TAU_ISO_LUT", "words", ZVJ_ISO_ETA_BINS * ZVJ_ISO_ET_BINS, spec_words("TAU_ISO_LUT"));
  expect("EG_ISO_LUT", "base", ZVJ_EG_ISO_LUT_BASE, spec_address("EG_ISO_LUT"));
  expect("TAU_ISO_LUT", "base", ZVJ_TAU_ISO_LUT_BASE, spec_address("TAU_ISO_LUT"));
  expect("ISO_LUT", "stride", ZVJ_ISO_LUT_STRIDE, spec_address("EG_ISO_LUT[1]") - spec_address("EG_ISO_LUT[0]"));
  expect("EG_ISO_LUT", "mask", ZVJ_ISO_LUT_MASK, writable_bits(spec_address("EG_ISO_LUT")));
  expect("TAU_ISO_LUT", "mask", ZVJ_ISO_LUT_MASK, writable_bits(spec_address("TAU_ISO_LUT")));

  // Entry (r, b) at the header address lands in row r, column b
  for (uint32_t r = 0; r < ZVJ_ISO_ETA_BINS && r < shape.eg_iso_lut.size(); ++r)
    for (uint32_t b = 0; b < ZVJ_ISO_ET_BINS && b < shape.eg_iso_lut[r].size(); ++b) {
      const std::string cell = "[" + std::to_string(r) + "][" + std::to_string(b) + "]";
      expect("EG_ISO_LUT" + cell, "reset", ZVJ_ISO_LUT_RESET, reset_value(ZVJ_EG_ISO_LUT(r, b)));
      expect("TAU_ISO_LUT" + cell, "reset", ZVJ_ISO_LUT_RESET, reset_value(ZVJ_TAU_ISO_LUT(r, b)));
      const uint32_t value = 0x1000 + 16 * r + b;
      RegModel model;
      model.write(ZVJ_EG_ISO_LUT(r, b), value, 0xF);
      model.write(ZVJ_TAU_ISO_LUT(r, b), value + 0x100, 0xF);
      const zvj::Tables tables = model.tables();
      expect("EG_ISO_LUT" + cell, "entry at the header address", tables.eg_iso_lut[r][b], value);
      expect("TAU_ISO_LUT" + cell, "entry at the header address", tables.tau_iso_lut[r][b], value + 0x100);
    }
}

}  // namespace

int main() {
  expect("ZVJ_N_ETA", "grid", ZVJ_N_ETA, kNEta);
  expect("ZVJ_N_PHI", "grid", ZVJ_N_PHI, kNPhi);

  const std::map<std::string, std::string> comments = header_comments();
  check_address_map();
  check_singles(comments);
  check_ctrl(comments);
  check_status();
  check_sticky();
  check_thresholds();
  check_lane_enable();
  check_version();
  check_readout_counters();
  check_gain();
  check_tower_mask();
  check_error_counters();
  check_isolation();

  if (failures) {
    std::printf("regs_header_check: %d differences in %d checks, grid %d x %d\n", failures, checks, kNEta, kNPhi);
    return 1;
  }
  std::printf("regs_header_check: %d checks passed, grid %d x %d\n", checks, kNEta, kNPhi);
  return 0;
}

#endif
