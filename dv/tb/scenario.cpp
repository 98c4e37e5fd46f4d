// Helpers for tests that place requests on chosen cycles

#include "scenario.h"

#include <exception>
#include <memory>

namespace tb {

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
  while (env.pending() >= kQueueEntries - 1) {
    env.poll();
  }
  const int job = env.add_job(spec);
  env.log.info(fmt("push %s", env.jobs[job].spec.describe().c_str()));
  env.push(job);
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

void check_slot_perf(Env& env, const std::string& what) {
  const uint32_t job_cycles = env.jobs.back().record[5];
  const uint32_t perf_cycles = env.read(kRegPerfCycles);
  const uint32_t qr = env.read(kRegPerfQrBusy);
  const uint32_t eq = env.read(kRegPerfEqBusy);
  const double qr_share = job_cycles ? 100.0 * qr / job_cycles : 0.0;
  const double eq_share = job_cycles ? 100.0 * eq / job_cycles : 0.0;
  env.log.info(fmt("perf: job cycles %u (limit 184000), PERF_CYCLES %u", job_cycles, perf_cycles));
  env.log.info(fmt("perf: PERF_QR_BUSY %u (%.1f%%), PERF_EQ_BUSY %u (%.1f%%), limit 85%%", qr,
                   qr_share, eq, eq_share));
  if (job_cycles == 0 || job_cycles > 184000) {
    env.log.error(fmt("%s took %u cycles, limit 184000", what.c_str(), job_cycles));
  }
  if (qr_share < 85.0 || eq_share < 85.0) {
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
    if (stream == id && mark - addr < static_cast<uint32_t>(len + 1) * kBeatBytes) {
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
