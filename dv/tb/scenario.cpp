// Helpers for tests that place requests on chosen cycles

#include "scenario.h"

#include <algorithm>
#include <cmath>
#include <exception>
#include <memory>

namespace tb {

void check_build(Env& env) {
  const uint32_t config = env.read(kRegConfig);
  env.log.info(fmt("CONFIG 0x%08x, harness built for M up to %d", config, kBuildMaxM));
  if (config != kConfigValue) {
    env.log.error(fmt("CONFIG reads 0x%08x, but the harness was built for 0x%08x; build the "
                      "design and the harness with the same RX16 setting",
                      config, kConfigValue));
    throw TestAbort();
  }
}

JobSpec job_shape(int m, int n, int qm, int s, int prb_start, int prb_count, int split) {
  JobSpec spec;
  spec.m = m;
  spec.n = n;
  spec.qm = qm;
  spec.s = s;
  spec.two_occ = split > 0;
  spec.split = split;
  spec.prb_start = prb_start;
  spec.prb_count = prb_count;
  return spec;
}

int random_qm(Env& env) { return 2 * static_cast<int>(env.rng.range(1, 4)); }

int random_start(Env& env, int count) {
  return static_cast<int>(env.rng.below(static_cast<uint64_t>(kNumPrb - count + 1)));
}

int random_prb_count(Env& env) {
  const double size = env.rng.uniform();
  return static_cast<int>(size < 0.7   ? env.rng.range(1, 6)
                          : size < 0.9 ? env.rng.range(7, 20)
                                       : env.rng.range(21, 40));
}

JobSpec short_job(Env& env, int m, int n) {
  const int symbols = static_cast<int>(env.rng.range(1, 2));
  const int count = static_cast<int>(env.rng.range(1, 2));
  const int split = symbols == 2 && env.rng.chance(0.5) ? 1 : 0;
  return job_shape(m, n, random_qm(env), symbols, random_start(env, count), count, split);
}

int push_job(Env& env, JobSpec spec) {
  if (spec.h_base == 0) {
    place(spec, env.next_window(), env.rng);
  }
  wait_queue_room(env, 1);
  const int job = env.add_job(spec);
  push_added(env, {job});
  return job;
}

void run_job_list(Env& env, std::vector<JobSpec> specs, const std::string& what) {
  env.write(kRegCtrl, kCtrlEnable);
  for (const JobSpec& spec : specs) {
    push_job(env, spec);
  }
  env.wait_all(kScenarioJobTimeout * specs.size(), what);
  env.report_decode();
}

void check_slot_perf(Env& env, const std::string& what, bool busy_limit) {
  const uint32_t job_cycles = env.jobs.back().record[5];
  const uint32_t perf_cycles = env.read(kRegPerfCycles);
  const uint32_t qr = env.read(kRegPerfQrBusy);
  const uint32_t eq = env.read(kRegPerfEqBusy);
  const double qr_share = job_cycles ? 100.0 * qr / job_cycles : 0.0;
  const double eq_share = job_cycles ? 100.0 * eq / job_cycles : 0.0;
  env.log.info(fmt("perf: job cycles %u (limit 184000), PERF_CYCLES %u", job_cycles, perf_cycles));
  env.log.info(fmt("perf: PERF_QR_BUSY %u (%.1f%%), PERF_EQ_BUSY %u (%.1f%%), %s", qr,
                   qr_share, eq, eq_share, busy_limit ? "limit 85%" : "reported only"));
  if (job_cycles == 0 || job_cycles > 184000) {
    env.log.error(fmt("%s took %u cycles, limit 184000", what.c_str(), job_cycles));
  }
  if (busy_limit && (qr_share < 85.0 || eq_share < 85.0)) {
    env.log.error(fmt("busy below 85%%: QR %.1f%%, EQ %.1f%%", qr_share, eq_share));
  }
}

int add_placed(Env& env, JobSpec spec) {
  place(spec, env.next_window(), env.rng);
  return env.add_job(spec);
}

void write_window(Env& env, int job) {
  for (int word = 0; word < kDescWords; ++word) {
    env.write(desc_reg(word), env.jobs[job].words[word]);
  }
}

namespace {

// An access started in cycle C has its setup phase in C and its access phase in C + 1
void idle_until(Env& env, uint64_t edge, uint16_t addr) {
  if (env.cycle() + 1 > edge) {
    env.log.error(fmt("access to 0x%03x was due at cycle %llu, too late at cycle %llu", addr,
                      static_cast<unsigned long long>(edge),
                      static_cast<unsigned long long>(env.cycle())));
    throw TestAbort();
  }
  while (env.cycle() + 1 < edge) {
    env.tick();
  }
}

}  // namespace

void write_at(Env& env, uint64_t edge, uint16_t addr, uint32_t data, bool* slverr) {
  idle_until(env, edge, addr);
  env.write(addr, data, slverr);
}

uint32_t read_at(Env& env, uint64_t edge, uint16_t addr, bool* slverr) {
  idle_until(env, edge, addr);
  return env.read(addr, slverr);
}

void wait_for(Env& env, const std::function<bool()>& done, uint64_t timeout,
              const std::string& what) {
  timeout = env.scaled(timeout);
  const uint64_t deadline = env.cycle() + timeout;
  while (!done()) {
    if (env.cycle() > deadline) {
      env.log.error(fmt("watchdog: %s did not happen within %llu cycles (%s)", what.c_str(),
                        static_cast<unsigned long long>(timeout), env.state().c_str()));
      throw TestAbort();
    }
    env.tick();
  }
}

uint32_t wait_status(Env& env, const std::function<bool(uint32_t)>& done, uint64_t timeout,
                     const std::string& what) {
  timeout = env.scaled(timeout);
  const uint64_t deadline = env.cycle() + timeout;
  for (;;) {
    const uint32_t status = env.read(kRegStatus);
    if (done(status)) {
      return status;
    }
    if (env.cycle() > deadline) {
      env.log.error(fmt("watchdog: %s not seen within %llu cycles, STATUS 0x%08x", what.c_str(),
                        static_cast<unsigned long long>(timeout), status));
      throw TestAbort();
    }
  }
}

void wait_soft_reset_done(Env& env) {
  wait_status(
      env, [](uint32_t status) { return (status & OYX_STATUS_SOFT_RESET_ACTIVE) == 0; },
      kScenarioJobTimeout, "end of the soft reset");
}

void expect_control_cleared(Env& env, const std::string& when) {
  env.expect_reg(kRegCtrl, 0, when + ", CTRL");
  env.expect_reg(kRegStatus, 0, when + ", STATUS");
  env.expect_reg(kRegIrqStatus, 0, when + ", IRQ_STATUS");
  env.expect_reg(kRegIrqEnable, 0, when + ", IRQ_ENABLE");
  env.expect_reg(kRegEntries, 0, when + ", ENTRIES");
  env.expect_reg(kRegPerfCycles, 0, when + ", PERF_CYCLES");
}

void pulse_reset(Env& env, int cycles) {
  env.set_reset(true);
  env.run(static_cast<uint64_t>(cycles));
  env.set_reset(false);
  while (env.in_reset()) {
    env.tick();
  }
  env.forget_pending();
}

std::vector<int> push_pair_until_read(Env& env, int first, int second, uint8_t id, uint32_t mark,
                                      const std::string& item) {
  auto reached = std::make_shared<bool>(false);
  env.axi.on_read_request = [reached, id, mark](uint8_t stream, uint32_t addr, int len, uint64_t) {
    if (stream == id && burst_covers(addr, len, mark)) {
      *reached = true;
    }
  };
  env.push(first);
  env.push(second);
  wait_for(env, [reached]() { return *reached; }, kScenarioJobTimeout,
           fmt("read of the %s", item.c_str()));
  env.axi.on_read_request = nullptr;

  const uint32_t status = env.read(kRegStatus);
  env.log.info(fmt("%s requested, STATUS 0x%08x, %llu write beats so far", item.c_str(), status,
                   static_cast<unsigned long long>(env.axi.stats.write_beats)));
  if (status_jobs_active(status) != 2) {
    env.log.error("both jobs should be started when the kill comes");
  }
  return {first, second};
}

void abort_started(Env& env, const std::vector<int>& started, const std::vector<int>& queued,
                   const std::string& what) {
  env.write(kRegCtrl, kCtrlAbort);
  for (const int job : started) {
    env.expect_killed(job, oyx::kStatusAborted);
  }
  env.wait_level(static_cast<int>(started.size()), kScenarioJobTimeout, what);
  for (size_t record = 0; record < started.size(); ++record) {
    env.pop_record();
  }
  env.log.info("enabling; the queued jobs must run bit-exact");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kScenarioJobTimeout * queued.size(), "jobs after the abort");
}

void soft_reset_started(Env& env, const std::vector<int>& started,
                        const std::vector<int>& queued) {
  env.write(kRegCtrl, kCtrlSoftReset);
  for (const int job : started) {
    env.expect_killed(job, oyx::kStatusSoftReset);
  }
  for (const int job : queued) {
    env.jobs[job].expected_status = oyx::kStatusFlushed;
  }
  env.wait_all(kScenarioJobTimeout, "soft reset records");
  wait_soft_reset_done(env);

  env.log.info("running the flushed jobs again after the soft reset");
  std::vector<JobSpec> again;
  for (const int job : queued) {
    JobSpec spec = env.jobs[job].spec;
    spec.tag = 0;
    again.push_back(spec);
  }
  run_job_list(env, again, "jobs after the soft reset");
}

ReadsUntilError::ReadsUntilError(Env& env) : env_(env) {
  env_.axi.on_read_request = [this](uint8_t, uint32_t addr, int, uint64_t) {
    if (error_cycle_ == 0) {
      ++reads_[addr & kWindowMask];
    }
  };
}

ReadsUntilError::~ReadsUntilError() { env_.axi.on_read_request = nullptr; }

uint32_t ReadsUntilError::wait(const std::vector<int>& behind) {
  wait_for(env_, [this]() { return !env_.axi.error_events.empty(); }, 250000,
           "the error response");
  error_cycle_ = env_.cycle();
  const uint32_t status = env_.read(kRegStatus);
  behind_reads_ = 0;
  for (const int job : behind) {
    behind_reads_ += reads_[env_.jobs[job].spec.h_base & kWindowMask];
  }
  env_.log.info(fmt("error response at cycle %llu, STATUS 0x%08x, %d read bursts of the jobs "
                    "behind issued",
                    static_cast<unsigned long long>(error_cycle_), status, behind_reads_));
  return status;
}

IrqWatch::IrqWatch(Env& env) : env_(env) {
  env_.on_irq_rise = [this]() {
    if (!seen_) {
      seen_ = true;
      // The callback runs after the edge of the cycle in which the rise showed
      edge_ = env_.cycle() - 3;
    }
  };
}

IrqWatch::~IrqWatch() { env_.on_irq_rise = nullptr; }

uint64_t IrqWatch::wait(uint64_t timeout, const std::string& what) {
  wait_for(env_, [this]() { return seen_; }, timeout, what);
  return edge_;
}

void enable_acceptance(Env& env) {
  env.axi.profile = acceptance_profile();
  env.write(kRegCtrl, kCtrlEnable);
}

void draw_levels(Env& env, JobSpec& spec, int snr_low, int snr_high, int shifts) {
  spec.snr_db = static_cast<double>(env.rng.range(snr_low, snr_high));
  spec.level_shift = static_cast<int>(env.rng.below(shifts));
}

int random_split(Env& env, int s) {
  return s > 1 && env.rng.chance(0.5) ? static_cast<int>(env.rng.range(1, s - 1)) : 0;
}

void linear_weights(JobSpec& spec, int symbols, int dmrs0, int dmrs1) {
  constexpr long kFullWeight = 128;
  int sym = 0;
  for (int t = 0; t < kMaxSymbols && sym < symbols; ++t) {
    if (t == dmrs0 || t == dmrs1) {
      continue;
    }
    const long share =
        std::lround(static_cast<double>(kFullWeight) * (t - dmrs0) / (dmrs1 - dmrs0));
    spec.weight[sym++] = static_cast<int>(std::clamp(share, 0L, kFullWeight));
  }
  for (; sym < symbols; ++sym) {
    spec.weight[sym] = static_cast<int>(kFullWeight);
  }
}

uint32_t move_outputs(Env& env, JobSpec& spec, uint32_t window) {
  const uint32_t offset = env.next_window() - window;
  spec.llr_base += offset;
  spec.sinr_base += offset;
  return offset;
}

void wait_queue_room(Env& env, int entries) {
  while (env.pending() >= kQueueEntries - entries) {
    env.poll();
  }
}

int add_with_truth(Env& env, const JobSpec& spec, const JobTruth& truth) {
  const int job = env.add_job(spec, false);
  env.jobs[job].truth = truth;
  return job;
}

void push_added(Env& env, const std::vector<int>& jobs) {
  for (const int job : jobs) {
    env.log.info(fmt("push %s", env.jobs[job].spec.describe().c_str()));
  }
  for (const int job : jobs) {
    env.push(job);
  }
}

std::vector<int> queue_disabled(Env& env, const std::vector<JobSpec>& specs) {
  env.write(kRegCtrl, 0);
  std::vector<int> queued;
  for (const JobSpec& spec : specs) {
    queued.push_back(add_placed(env, spec));
  }
  for (const int job : queued) {
    env.push(job);
  }
  return queued;
}

bool burst_covers(uint32_t addr, int len, uint32_t mark) {
  return mark - addr < static_cast<uint32_t>(len + 1) * kBeatBytes;
}

uint32_t random_beat(Env& env, uint32_t item, int beats) {
  return item + kBeatBytes * static_cast<uint32_t>(env.rng.below(beats));
}

const char* resp_name(uint8_t resp) { return resp == kRespSlverr ? "SLVERR" : "DECERR"; }

int push_read_error(Env& env, const JobSpec& spec, uint32_t addr, uint8_t resp) {
  env.axi.add_error(ErrorRange{addr, addr, resp, true, false});
  const int job = env.add_job(spec);
  env.expect_killed(job, oyx::kStatusAxiReadError);
  env.push(job);
  return job;
}

void push_behind_read_error(Env& env, ReadsUntilError& reads, const std::vector<JobSpec>& specs,
                            const std::string& what) {
  std::vector<int> behind;
  for (const JobSpec& spec : specs) {
    behind.push_back(push_job(env, spec));
  }
  const uint32_t status = reads.wait(behind);
  if (status_jobs_active(status) < static_cast<int>(specs.size()) + 1) {
    env.log.error("the jobs behind were not all started when the error came");
  }
  env.wait_all(kScenarioJobTimeout * 4, what);
  env.axi.clear_errors();
}

oyx::Cplx read_sample(const Memory& memory, uint32_t addr) {
  const uint32_t word = memory.read32(addr);
  return oyx::Cplx{static_cast<int16_t>(word & 0xFFFF), static_cast<int16_t>(word >> 16)};
}

oyx::Mat read_h_matrix(const Memory& memory, const JobSpec& spec, int prb, int occ) {
  const uint32_t addr = h_item_addr(spec, prb, occ);
  oyx::Mat h(spec.m, std::vector<oyx::Cplx>(spec.n));
  for (int row = 0; row < spec.m; ++row) {
    for (int col = 0; col < spec.n; ++col) {
      h[row][col] = read_sample(memory, addr + static_cast<uint32_t>(row * spec.n + col) * 4);
    }
  }
  return h;
}

void write_h_matrix(Memory& memory, const JobSpec& spec, int prb, int occ, const oyx::Mat& h) {
  auto part = [](int64_t value) {
    return static_cast<uint16_t>(std::clamp<int64_t>(value, INT16_MIN, INT16_MAX));
  };
  const uint32_t addr = h_item_addr(spec, prb, occ);
  for (int row = 0; row < spec.m; ++row) {
    for (int col = 0; col < spec.n; ++col) {
      memory.write32(addr + static_cast<uint32_t>(row * spec.n + col) * 4,
                     part(h[row][col].re) | (static_cast<uint32_t>(part(h[row][col].im)) << 16));
    }
  }
}

void zero_h_column(Memory& memory, const JobSpec& spec, int prb, int occ, int col) {
  oyx::Mat h = read_h_matrix(memory, spec, prb, occ);
  for (auto& row : h) {
    row[col] = oyx::Cplx{0, 0};
  }
  write_h_matrix(memory, spec, prb, occ, h);
}

void zero_task(Memory& memory, const JobSpec& spec, int prb, int occ) {
  write_h_matrix(memory, spec, prb, occ,
                 oyx::Mat(spec.m, std::vector<oyx::Cplx>(spec.n, oyx::Cplx{0, 0})));
  memory.write32(noise_item_addr(spec, prb), 0);
}

oyx::Mat read_covariance(const Memory& memory, const JobSpec& spec, int prb) {
  const uint32_t addr = noise_item_addr(spec, prb);
  oyx::Mat r(spec.m, std::vector<oyx::Cplx>(spec.m, oyx::Cplx{0, 0}));
  for (int row = 0; row < spec.m; ++row) {
    for (int col = 0; col <= row; ++col) {
      const uint32_t at = addr + covariance_offset(row, col);
      r[row][col] = oyx::Cplx{static_cast<int32_t>(memory.read32(at)),
                              static_cast<int32_t>(memory.read32(at + 4))};
    }
  }
  return r;
}

void share_h_and_iq(JobSpec& spec, const JobSpec& source) {
  spec.h_base = source.h_base;
  spec.h_prb_stride = source.h_prb_stride;
  spec.h_occ_stride = source.h_occ_stride;
  spec.iq_base = source.iq_base;
  spec.iq_sym_stride = source.iq_sym_stride;
  spec.iq_prb_stride = source.iq_prb_stride;
}

void reset_then_run(Env& env, const std::vector<JobSpec>& specs) {
  pulse_reset(env, 4);
  env.expect_reg(kRegStatus, 0, "STATUS in the first cycle after reset");
  run_job_list(env, specs, "jobs after reset");
}

int compare_moved(Env& env, const Job& base, const Job& copy, uint32_t offset,
                  const std::string& copy_name) {
  const std::string name = base.spec.describe();
  const char* other = copy_name.c_str();

  // Compare the model's bytes, moved by the offset
  bool model_same = base.bytes.size() == copy.bytes.size() &&
                    base.expected_status == copy.expected_status;
  for (size_t index = 0; model_same && index < base.bytes.size(); ++index) {
    model_same = base.bytes[index].first + offset == copy.bytes[index].first &&
                 base.bytes[index].second == copy.bytes[index].second;
  }
  if (!model_same) {
    env.log.error(fmt("%s: the model writes other bytes or another status for %s", name.c_str(),
                      other));
  }

  // Compare the memory image and the records
  int differ = 0;
  for (const auto& entry : base.bytes) {
    const uint8_t left = env.memory.read8(entry.first);
    const uint8_t right = env.memory.read8(entry.first + offset);
    if (left != right) {
      if (differ < 5) {
        env.log.error(fmt("%s: byte 0x%08x is 0x%02x, %s wrote 0x%02x at 0x%08x", name.c_str(),
                          entry.first, left, other, right, entry.first + offset));
      }
      ++differ;
    }
  }
  if ((base.record[0] >> 16) != (copy.record[0] >> 16)) {
    env.log.error(fmt("%s: status %u, %u for %s", name.c_str(), base.record[0] >> 16,
                      copy.record[0] >> 16, other));
  }
  for (const int word : {1, 2, 3, 4, 6, 7}) {
    if (base.record[word] != copy.record[word]) {
      env.log.error(fmt("%s: record word %d is 0x%08x, 0x%08x for %s", name.c_str(), word,
                        base.record[word], copy.record[word], other));
    }
  }
  return differ;
}

bool replay(Env& main, const std::string& label, const std::function<void(Env&)>& body) {
  main.log.info(fmt("run: %s", label.c_str()));

  // Give every run a trace file of its own
  static int runs = 0;
  EnvOptions options = main.options();
  if (!options.dut.trace_file.empty()) {
    options.dut.trace_file += fmt(".%d", ++runs);
  }
  Env run(options);
  run.apb.steady_draws = true;
  try {
    run.reset();
    body(run);
    run.finish();
  } catch (const TestAbort&) {
    // The reason is already in the log of the run
  } catch (const std::exception& error) {
    run.log.error(fmt("exception: %s", error.what()));
  }
  if (run.log.errors() > 0) {
    main.log.error(fmt("%s: %s", label.c_str(), run.log.first().c_str()));
    return false;
  }
  main.log.info(fmt("run passed: %s", label.c_str()));
  return true;
}

}  // namespace tb
