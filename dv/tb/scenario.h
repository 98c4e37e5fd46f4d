// Helpers for tests that place requests on chosen cycles

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "env.h"

namespace tb {

constexpr uint64_t kScenarioJobTimeout = 400000;

// Address bits of the 16 MB window that place() gives each job
constexpr uint32_t kWindowMask = 0xFF000000u;

// Read CONFIG and stop the test unless it gives the build the harness was made for
void check_build(Env& env);

// Descriptor field values of one job; the layout comes from place()
JobSpec job_shape(int m, int n, int qm, int s, int prb_start, int prb_count, int split = 0);

// Draw a modulation order of 2, 4, 6 or 8 bits
int random_qm(Env& env);

// Draw the first PRB of a range of `count` PRBs
int random_start(Env& env, int count);

// Draw a PRB count of 1 to 6 on 70% of jobs, 7 to 20 on 20% and 21 to 40 on 10%
int random_prb_count(Env& env);

// Draw a job of one or two symbols and one or two PRBs, half of the two-symbol
// jobs with two occasions
JobSpec short_job(Env& env, int m, int n);

// Place, add and push one job, keeping a free queue entry for the next
int push_job(Env& env, JobSpec spec);

// Place, push and check jobs back to back, keeping the queue topped up
void run_job_list(Env& env, std::vector<JobSpec> specs, const std::string& what);

// Check the cycle count and busy shares of the last job against the slot job
// limits; with busy_limit clear the busy shares are only reported
void check_slot_perf(Env& env, const std::string& what, bool busy_limit = true);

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

// Read CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, ENTRIES and PERF_CYCLES and expect zero
void expect_control_cleared(Env& env, const std::string& when);

// Assert rst_ni for some cycles and return in the first cycle after the internal reset ends
void pulse_reset(Env& env, int cycles);

// Push two jobs and return once a read request on stream `id` covers `mark`, with
// both jobs started; `item` names the item at the mark
std::vector<int> push_pair_until_read(Env& env, int first, int second, uint8_t id, uint32_t mark,
                                      const std::string& item);

// Abort the started jobs with the queued ones held back, then enable and run those
void abort_started(Env& env, const std::vector<int>& started, const std::vector<int>& queued,
                   const std::string& what);

// Soft reset with jobs started and queued, then push the flushed jobs again
void soft_reset_started(Env& env, const std::vector<int>& started,
                        const std::vector<int>& queued);

// Count the read bursts of each job window until the first error response
class ReadsUntilError {
 public:
  explicit ReadsUntilError(Env& env);
  ~ReadsUntilError();

  // Wait for the error response, log it with the read bursts of the jobs behind
  // the failing one, and return STATUS read right after it
  uint32_t wait(const std::vector<int>& behind);
  int behind_reads() const { return behind_reads_; }

 private:
  Env& env_;
  std::map<uint32_t, int> reads_;
  uint64_t error_cycle_ = 0;
  int behind_reads_ = 0;
};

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

// Select the acceptance bus profile and enable the block
void enable_acceptance(Env& env);

// Draw the SNR of a job from snr_low to snr_high dB and its level shift below `shifts`
void draw_levels(Env& env, JobSpec& spec, int snr_low, int snr_high, int shifts);

// Draw SPLIT from 1 to S - 1 on half the jobs of two symbols or more, and 0 on the others
int random_split(Env& env, int s);

// Linear INTERP weights for DMRS at slot symbols dmrs0 and dmrs1, data on every
// other symbol, written for the first `symbols` data symbols
void linear_weights(JobSpec& spec, int symbols, int dmrs0, int dmrs1);

// Move the LLR and SINR bytes of a placed job from `window` to a window of their
// own, and return the distance
uint32_t move_outputs(Env& env, JobSpec& spec, uint32_t window);

// Poll until the queue has room for `entries` more jobs
void wait_queue_room(Env& env, int entries);

// Add a job whose inputs are already in memory, with the truth they were drawn from
int add_with_truth(Env& env, const JobSpec& spec, const JobTruth& truth);

// Log and push jobs that are already added, all logs ahead of the pushes
void push_added(Env& env, const std::vector<int>& jobs);

// Disable the block, then place, add and push jobs that wait in the queue
std::vector<int> queue_disabled(Env& env, const std::vector<JobSpec>& specs);

// True if a read burst from `addr` of len + 1 beats covers `mark`
bool burst_covers(uint32_t addr, int len, uint32_t mark);

// Address of a random beat of an item of `beats` beats
uint32_t random_beat(Env& env, uint32_t item, int beats);

const char* resp_name(uint8_t resp);

// Add and push a job with an error response on the read of `addr`, which must kill it
int push_read_error(Env& env, const JobSpec& spec, uint32_t addr, uint8_t resp);

// Push jobs behind one that a read error kills, check that they all started
// before the error response, and wait for every record
void push_behind_read_error(Env& env, ReadsUntilError& reads, const std::vector<JobSpec>& specs,
                            const std::string& what);

// H item of a placed job in memory; writing saturates every part to 16 bits
oyx::Mat read_h_matrix(const Memory& memory, const JobSpec& spec, int prb, int occ);
void write_h_matrix(Memory& memory, const JobSpec& spec, int prb, int occ, const oyx::Mat& h);

// Zero one column of an H item
void zero_h_column(Memory& memory, const JobSpec& spec, int prb, int occ, int col);

// Make the task of one occasion singular with an all-zero H item and zero noise.
// The noise item serves both occasions, so the other task also sees zero noise.
void zero_task(Memory& memory, const JobSpec& spec, int prb, int occ);

// Sample word of H or IQ: real part in bits 15:0, imaginary part in bits 31:16
oyx::Cplx read_sample(const Memory& memory, uint32_t addr);

// Lower triangle of the covariance item of an IRC job
oyx::Mat read_covariance(const Memory& memory, const JobSpec& spec, int prb);

// Make a job read the H and IQ items of another, keeping its own noise and outputs
void share_h_and_iq(JobSpec& spec, const JobSpec& source);

// Pulse rst_ni, expect STATUS clear in the first cycle after, then run jobs bit-exact
void reset_then_run(Env& env, const std::vector<JobSpec>& specs);

// Compare a copy of a job, whose outputs lie `offset` higher, with the job: model
// bytes and status, memory and record. Returns the number of memory bytes that differ.
int compare_moved(Env& env, const Job& base, const Job& copy, uint32_t offset,
                  const std::string& copy_name);

// Run a body on a fresh block with the options of the test. Runs with the same
// seed repeat cycle for cycle up to the first request that differs, because
// the APB host then draws the same random numbers in every cycle. Errors of
// the run are reported on the main environment; returns true if it passed.
bool replay(Env& main, const std::string& label, const std::function<void(Env&)>& body);

}  // namespace tb
