#pragma once

#include <memory>

#include "Vzvj_top.h"
#include "verilated.h"
#include "zvj_tb.h"

namespace zvj_tb {

struct ApbOp {
  uint64_t cycle = 0;  // earliest setup phase
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool check = true;  // compare read data with the register model
};

struct Expected {
  LinkEvent event;
  zvj::EventOut out;
};

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context);
  ~Bench();

  // SCHEDULE
  void reset_at(uint64_t start, uint64_t cycles);
  void apb_write(uint64_t cycle, uint32_t address, uint32_t data, uint32_t strb = 0xF);
  void apb_read(uint64_t cycle, uint32_t address, bool check = true);
  bool load_table(uint64_t cycle, uint32_t address, int words, const std::string& path);
  void l1a(uint64_t cycle, uint32_t bx) { l1a_.push_back({cycle, bx}); }
  void daq_ready_percent(int percent) { ready_percent_ = percent; }

  // RUN
  void run_to(uint64_t cycle);
  void settle();      // traffic played, frames out, APB queue empty
  void audit();       // read every counter and status register and compare
  int finish();       // closing report, returns the exit status

  Traffic& traffic() { return traffic_; }
  uint64_t cycle() const { return cycle_; }

 private:
  void tick();
  void drive_apb();
  void sample_apb(bool rst_n, std::optional<ApbOp>& completed);
  void monitor(bool rst_n);
  void accept_l1a(uint32_t bx);
  void monitor_daq(bool rst_n, bool ready);
  void frame_done();
  void tally(const Expected& entry);
  void fail_interface(const std::string& text);
  void fail_register(const std::string& text);
  bool in_reset(uint64_t cycle) const;
  std::string reset_distance() const;

  const Options& options_;
  VerilatedContext* context_;
  std::unique_ptr<Vzvj_top> dut_;
  Traffic traffic_;
  RegModel regs_;
  LinkModel link_;
  KnownIssues known_;

  uint64_t cycle_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> resets_;
  bool was_reset_ = false;
  bool assertion_seen_ = false;

  // APB
  enum class ApbState { kIdle, kSetup, kAccess };
  std::deque<ApbOp> apb_queue_;
  ApbState apb_state_ = ApbState::kIdle;
  ApbOp apb_op_;
  int apb_wait_ = 0;

  // FRAME CAPTURE
  std::deque<Expected> expected_;
  int beat_ = -1;
  Frame frame_{};

  // READOUT
  struct RingEntry {
    uint32_t evnum;
    uint32_t bx;
    bool bx_split;
    uint64_t written;
    bool accepted;
    Frame frame;
  };
  std::deque<std::pair<uint64_t, uint32_t>> l1a_;  // cycle, BX ID
  std::deque<RingEntry> ring_;
  std::deque<std::array<uint64_t, 21>> records_;
  int record_word_ = 0;
  bool daq_stalled_ = false;
  uint64_t daq_held_data_ = 0;
  bool daq_held_last_ = false;
  int ready_percent_ = 100;
  uint32_t busy_state_ = 0;
  int busy_still_ = 0;
  Rng daq_rng_{7};

  // RESULTS
  int passed_ = 0;
  int failed_ = 0;
  int interface_failures_ = 0;
  int register_failures_ = 0;
  int reported_ = 0;
  int first_latency_ = -1;
  std::map<int, int> latency_;
  std::map<Group, int> known_misses_;
  std::map<std::string, int> flags_;  // expected outcomes, to show what a run covered
};

bool run_scenario(Bench& bench, const Options& options);

}  // namespace zvj_tb
