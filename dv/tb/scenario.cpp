// Helpers for tests that place requests on chosen cycles

#include "scenario.h"

#include <exception>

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

void run_job_list(Env& env, std::vector<JobSpec> specs, const std::string& what) {
  env.write(kRegCtrl, kCtrlEnable);
  for (JobSpec& spec : specs) {
    if (spec.h_base == 0) {
      place(spec, env.next_window(), env.rng);
    }
    while (env.pending() >= kQueueEntries - 1) {
      env.poll();
    }
    const int job = env.add_job(spec);
    env.log.info(fmt("push %s", env.jobs[job].spec.describe().c_str()));
    env.push(job);
  }
  env.wait_all(kScenarioJobTimeout * specs.size(), what);
  env.report_decode();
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
