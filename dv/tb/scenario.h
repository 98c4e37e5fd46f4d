// Helpers for tests that place requests on chosen cycles

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "env.h"

namespace tb {

constexpr uint64_t kScenarioJobTimeout = 400000;

// Descriptor field values of one job; the layout comes from place()
JobSpec job_shape(int m, int n, int qm, int s, int prb_start, int prb_count, int split = 0);

// Place, push and check jobs back to back, keeping the queue topped up
void run_job_list(Env& env, std::vector<JobSpec> specs, const std::string& what);

// Give a job its layout in a window of its own and add it to the scoreboard
int add_placed(Env& env, JobSpec spec);

// Write the descriptor window of a job without pushing it
void write_window(Env& env, int job);

// Idle, then make an APB write take effect at the clock edge of cycle `edge`
void write_at(Env& env, uint64_t edge, uint16_t addr, uint32_t data, bool* slverr = nullptr);

// Idle, then read so that the access phase is in cycle `edge`
uint32_t read_at(Env& env, uint64_t edge, uint16_t addr, bool* slverr = nullptr);

// Tick until a condition holds, or fail the test after `timeout` cycles
void wait_for(Env& env, const std::function<bool()>& done, uint64_t timeout,
              const std::string& what);

// Poll STATUS until a condition on it holds
uint32_t wait_status(Env& env, const std::function<bool(uint32_t)>& done, uint64_t timeout,
                     const std::string& what);

// Poll STATUS until SOFT_RESET_ACTIVE is clear
void wait_soft_reset_done(Env& env);

// Edge at which IRQ_STATUS was first set, from the first rise of irq_o. An
// event in cycle E sets IRQ_STATUS at the edge of E, and irq_o follows one
// cycle later, so the rise shows in the pins two cycles after E.
class IrqWatch {
 public:
  explicit IrqWatch(Env& env);
  ~IrqWatch();
  bool seen() const { return seen_; }
  uint64_t edge() const { return edge_; }
  uint64_t wait(uint64_t timeout, const std::string& what);

 private:
  Env& env_;
  bool seen_ = false;
  uint64_t edge_ = 0;
};

// Run a body on a fresh block with the options of the test. Runs with the same
// seed repeat cycle for cycle up to the first request that differs, because
// the APB host then draws the same random numbers in every cycle. Errors of
// the run are reported on the main environment; returns true if it passed.
bool replay(Env& main, const std::string& label, const std::function<void(Env&)>& body);

}  // namespace tb
