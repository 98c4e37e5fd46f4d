// Top-level test environment and scoreboard

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "apb_host.h"
#include "axi_slave.h"
#include "log.h"
#include "memory.h"
#include "oyx_model.h"
#include "oyx_regs.h"
#include "pins.h"
#include "rng.h"
#include "stimulus.h"

namespace tb {

// Register map from the software header
constexpr uint16_t kRegId = OYX_REG_ID;
constexpr uint16_t kRegVersion = OYX_REG_VERSION;
constexpr uint16_t kRegCtrl = OYX_REG_CTRL;
constexpr uint16_t kRegStatus = OYX_REG_STATUS;
constexpr uint16_t kRegIrqStatus = OYX_REG_IRQ_STATUS;
constexpr uint16_t kRegIrqEnable = OYX_REG_IRQ_ENABLE;
constexpr uint16_t kRegEntries = OYX_REG_ENTRIES;
constexpr uint16_t kRegConfig = OYX_REG_CONFIG;
constexpr uint16_t kRegPerfCycles = OYX_REG_PERF_CYCLES;
constexpr uint16_t kRegPerfQrBusy = OYX_REG_PERF_QR_BUSY;
constexpr uint16_t kRegPerfEqBusy = OYX_REG_PERF_EQ_BUSY;
constexpr uint16_t kRegDescBase = OYX_REG_DESC_BASE;
constexpr uint16_t kRegDescPush = OYX_REG_DESC_PUSH;
constexpr uint16_t kRegCmplBase = OYX_REG_CMPL_BASE;
constexpr uint16_t kRegCmplPop = OYX_REG_CMPL_POP;

static_assert(kDescWords == oyx::kDescWords, "descriptor length differs from the model's");

// Words 16 to 19 of the window sit above DESC_PUSH
constexpr uint16_t kRegDescHighBase = OYX_REG_DESC_HIGH_BASE;
constexpr int kDescLowWords = 16;
static_assert(kDescWords == OYX_DESC_WORDS, "descriptor length differs from the register header's");

inline uint16_t desc_reg(int word) {
  return static_cast<uint16_t>(OYX_REG_DESC(static_cast<uint32_t>(word)));
}

// Window word at an APB offset, or -1
inline int desc_word(uint16_t addr) {
  const int offset = addr & 0xFFC;
  if (offset >= kRegDescBase && offset < kRegDescBase + 4 * kDescLowWords) {
    return (offset - kRegDescBase) / 4;
  }
  if (offset >= kRegDescHighBase && offset < kRegDescHighBase + 4 * (kDescWords - kDescLowWords)) {
    return kDescLowWords + (offset - kRegDescHighBase) / 4;
  }
  return -1;
}

constexpr uint32_t kIdValue = OYX_ID_VALUE;
constexpr uint32_t kVersionValue = OYX_VERSION_VALUE;

// CONFIG of the build under test
constexpr uint32_t kMaxM = static_cast<uint32_t>(kBuildMaxM);
constexpr uint32_t kMaxN = 8;
constexpr uint32_t kConfigValue =
    (kMaxM << OYX_CONFIG_MAX_M_SHIFT) | (kMaxN << OYX_CONFIG_MAX_N_SHIFT);

constexpr uint32_t kCtrlEnable = OYX_CTRL_ENABLE;
constexpr uint32_t kCtrlAbort = OYX_CTRL_ABORT;
constexpr uint32_t kCtrlFlush = OYX_CTRL_FLUSH;
constexpr uint32_t kCtrlSoftReset = OYX_CTRL_SOFT_RESET;
constexpr uint32_t kCtrlPerfClear = OYX_CTRL_PERF_CLEAR;

constexpr uint32_t kIrqDone = OYX_IRQ_DONE;
constexpr uint32_t kIrqError = OYX_IRQ_ERROR;
constexpr uint32_t kIrqOverflow = OYX_IRQ_OVERFLOW;
constexpr uint32_t kIrqSoftResetDone = OYX_IRQ_SOFT_RESET_DONE;

constexpr int kQueueEntries = OYX_QUEUE_DEPTH;

// Most wait states of a window write or push while a push copies the window
constexpr int kPushCopyWaits = 8;
constexpr int kMaxJobsActive = OYX_MAX_JOBS_ACTIVE;

inline int status_busy(uint32_t status) { return status & OYX_STATUS_BUSY; }
inline int status_desc_level(uint32_t status) {
  return static_cast<int>(OYX_FIELD_GET(OYX_STATUS_DESC_LEVEL, status));
}
inline int status_jobs_active(uint32_t status) {
  return static_cast<int>(OYX_FIELD_GET(OYX_STATUS_JOBS_ACTIVE, status));
}
inline int status_cmpl_level(uint32_t status) {
  return static_cast<int>(OYX_FIELD_GET(OYX_STATUS_CMPL_LEVEL, status));
}

// Thrown to end a test early, after the reason has been logged
struct TestAbort {};

struct EnvOptions {
  uint64_t seed = 1;
  std::string test_name;
  DutOptions dut;
  uint64_t cycle_limit = 2000000;
  // Factor on the cycle watchdog and on every wait of a test, for slower builds
  uint64_t cycle_scale = 1;
  uint64_t print_pins = 0;
  bool strict_levels = false;
  // Result files of the cross-build test: one to write, one to compare with
  std::string save_file;
  std::string against_file;
};

// An AR burst of a job: the cycle in which its ARVALID rose, its ARID, and
// the PRB of its item (the highest, if it covers items of several PRBs)
struct JobRead {
  uint64_t cycle;
  uint8_t id;
  int prb;
  uint32_t addr;
};

// One descriptor and what the scoreboard expects of it
struct Job {
  JobSpec spec;
  uint32_t words[kDescWords] = {};
  bool valid = false;
  oyx::Record expected{};
  int expected_status = 0;
  std::vector<std::pair<uint32_t, uint8_t>> bytes;
  JobTruth truth;
  bool pushed = false;
  uint64_t push_cycle = 0;
  bool popped = false;
  bool undefined_output = false;
  // FAIL_ADDR of an AXI error is taken from the first error response in the job's window
  bool fail_addr_from_bus = false;
  // A second status the record may carry, when a kill and the job's own start
  // or post can fall on either side of one another; -1 for none
  int alternative_status = -1;
  uint32_t record[8] = {};
  uint64_t pop_cycle = 0;

  // Bus traffic that the scoreboard gave to the job. A burst inside the items
  // of several jobs in flight (jobs pushed from one window) counts as shared.
  std::vector<JobRead> reads;
  int shared_reads = 0;
  int write_bursts = 0;
  // Cycle of the first error response of the job's bursts
  uint64_t error_cycle = UINT64_MAX;
  // Cycle in which the record was first seen, or the job was lost to a reset
  uint64_t done_cycle = UINT64_MAX;
  bool dropped = false;
};

class Env {
 public:
  explicit Env(const EnvOptions& options);

  Log log;
  Rng rng;
  Rng bus_rng;
  Memory memory;
  AxiSlave axi;
  ApbHost apb;
  Pins pins;
  std::vector<Job> jobs;

  uint64_t cycle() const { return cycle_; }
  uint64_t scaled(uint64_t cycles) const { return cycles * options_.cycle_scale; }
  const EnvOptions& options() const { return options_; }
  const char* dut_kind() const { return dut_->kind(); }

  // Clock and reset
  void tick();
  void run(uint64_t cycles);
  // keep_access leaves an APB access open across the assertion of rst_ni
  void set_reset(bool asserted, bool keep_access = false);
  bool in_reset() const { return !rst_n_ || edges_since_release_ < 2; }
  void reset(int cycles = 5);

  // Require DESC_LEVEL + JOBS_ACTIVE + CMPL_LEVEL to equal the descriptors due in
  // every read; other tests only check that the sum never exceeds them
  bool strict_levels = false;

  // Called once on every rising edge of irq_o
  std::function<void()> on_irq_rise;

  // Register access; an unexpected PSLVERR is an error unless slverr is given
  uint32_t read(uint16_t addr, bool* slverr = nullptr);
  void write(uint16_t addr, uint32_t data, bool* slverr = nullptr, uint8_t strb = 0xF);
  void expect_reg(uint16_t addr, uint32_t expected, const std::string& what,
                  uint32_t mask = 0xFFFFFFFF);

  // Jobs: add writes the inputs and runs the model; push hands the descriptor over
  int add_job(JobSpec spec, bool write_inputs = true);
  bool push(int job, bool expect_accept = true, bool write_window = true);
  int submit(const JobSpec& spec) {
    const int job = add_job(spec);
    push(job);
    return job;
  }
  uint32_t window(int slot) const { return 0x10000000u + static_cast<uint32_t>(slot) * 0x1000000u; }
  uint32_t next_window() { return window(windows_used_++); }

  // Account for a DESC_PUSH or CMPL_POP that the test wrote itself; popped()
  // compares the record that the test read before the pop
  void accepted(int job);
  void popped(const uint32_t words[8]);

  // Read STATUS and check the memory of every job whose record became visible
  int observe();
  // Read, compare and pop the oldest record
  void pop_record();
  // observe(), then pop a record if one is there
  bool poll();
  // Observe until at least level records are visible, popping none
  void wait_level(int level, uint64_t timeout, const std::string& what);
  // Drop every job still due, after a reset has lost them
  void forget_pending();
  // STATUS and bus state for a watchdog message
  std::string state();
  void wait_all(uint64_t timeout, const std::string& what);
  int pending() const { return static_cast<int>(order_.size()); }

  // Accept either of two statuses in the job's record; the memory check waits for the record
  void expect_either(int job, int status, int alternative);

  // Expect a job to be killed with a status; its LLR and SINR bytes become undefined
  void expect_killed(int job, int status) {
    jobs[job].expected_status = status;
    jobs[job].undefined_output = true;
    jobs[job].fail_addr_from_bus =
        status == oyx::kStatusAxiReadError || status == oyx::kStatusAxiWriteError;
  }

  // Number of times the block has written a byte, up to 255
  int write_count(uint32_t addr) const { return written_.get(addr); }

  // Check bytes of one job against memory now; returns the number of mismatches
  int check_job_memory(int job, const std::string& when);

  // Final memory, bus and status checks
  void finish();

  // Decoder summary of every OK job
  void report_decode();

 private:
  void compare_record(Job& job, const uint32_t words[8]);
  std::string locate(uint32_t addr) const;

  // Per-job read and write check
  int claim_read(uint8_t id, uint32_t addr, int len, uint64_t valid_cycle, uint64_t cycle);
  void burst_done(const WrittenBurst& burst);
  bool in_flight(int index, uint64_t cycle) const;
  uint64_t kill_cycle(int index) const;
  void check_job_traffic();

  // Input beats (beat index to lowest PRB, per ARID) and output bytes of one
  // job; a byte holds bit 0 if the job owns it and bit 1 once the job wrote it
  struct Items {
    std::unordered_map<uint32_t, int> beats[2];
    PageMap<uint8_t> bytes{[](uint32_t) { return static_cast<uint8_t>(0); }};
  };
  std::vector<std::unique_ptr<Items>> items_;

  // ABORT and SOFT_RESET writes to CTRL: access cycle and data
  std::vector<std::pair<uint64_t, uint32_t>> kill_writes_;
  uint64_t read_bursts_checked_ = 0;
  uint64_t write_bursts_checked_ = 0;
  uint64_t shared_read_bursts_ = 0;
  uint64_t empty_write_bursts_ = 0;

  EnvOptions options_;
  std::unique_ptr<Dut> dut_;
  uint64_t cycle_ = 0;
  bool powered_ = false;
  bool rst_n_ = false;
  int edges_since_release_ = 0;
  uint8_t irq_last_ = 0;
  int windows_used_ = 0;
  uint16_t next_tag_ = 0;
  std::deque<int> order_;
  int visible_ = 0;
  uint64_t last_progress_ = 0;
  PageMap<uint8_t> written_;
};

}  // namespace tb
