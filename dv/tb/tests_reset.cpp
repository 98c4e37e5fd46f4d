// Top-level tests of resets, soft resets, full queues and early aborts

#include <algorithm>
#include <cstdint>
#include <map>
#include <memory>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;

uint32_t status_word(int desc_level, int jobs_active, int cmpl_level) {
  return static_cast<uint32_t>(desc_level) << 8 | static_cast<uint32_t>(jobs_active) << 16 |
         static_cast<uint32_t>(cmpl_level) << 24 | (jobs_active > 0 ? OYX_STATUS_BUSY : 0u);
}

// A one-PRB job that finishes quickly
JobSpec short_spec(Env& env) {
  return job_shape(2, 1 + static_cast<int>(env.rng.below(2)), 2, 1,
                   static_cast<int>(env.rng.below(kNumPrb)), 1);
}

// A job that keeps the block busy for many thousand cycles
JobSpec long_spec(Env& env) {
  return job_shape(2, 2, 4, 14, static_cast<int>(env.rng.below(kNumPrb - 30)), 30, 7);
}

void wait_writes(Env& env, uint64_t beats) {
  wait_for(env, [&env, beats]() { return env.axi.stats.write_beats >= beats; }, kTimeout,
           fmt("%llu write beats", static_cast<unsigned long long>(beats)));
}

// Registers that a reset returns to their reset values
void expect_reset_values(Env& env, const std::string& when) {
  expect_control_cleared(env, when);
  env.expect_reg(kRegCmplBase, 0, when + ", CMPL0");
}

}  // namespace

// A push while SOFT_RESET_ACTIVE is set is refused

TB_TEST(soft_reset_refuse_push, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  std::vector<int> started;
  for (int count = 0; count < 2; ++count) {
    started.push_back(add_placed(env, long_spec(env)));
    env.push(started.back());
  }
  wait_status(
      env, [](uint32_t status) { return status_jobs_active(status) == 2; }, kTimeout,
      "two started jobs");
  wait_writes(env, 4);

  env.log.info("disabling and queueing three descriptors");
  env.write(kRegCtrl, 0);
  std::vector<int> queued;
  for (int count = 0; count < 3; ++count) {
    queued.push_back(add_placed(env, short_spec(env)));
    env.push(queued.back());
  }
  env.expect_reg(kRegStatus, status_word(3, 2, 0), "STATUS before the soft reset");

  env.log.info("soft reset, then pushes while it is active");
  env.write(kRegCtrl, kCtrlSoftReset);
  for (const int job : started) {
    env.expect_killed(job, oyx::kStatusSoftReset);
  }
  for (const int job : queued) {
    env.jobs[job].expected_status = oyx::kStatusFlushed;
  }
  const int refused = add_placed(env, short_spec(env));
  for (int attempt = 0; attempt < 3; ++attempt) {
    env.push(refused, false);
  }
  const uint32_t during = env.read(kRegStatus);
  if ((during & OYX_STATUS_SOFT_RESET_ACTIVE) == 0) {
    env.log.error(fmt("SOFT_RESET_ACTIVE cleared before the pushes were checked (STATUS 0x%08x)",
                      during));
  }
  const int due =
      status_desc_level(during) + status_jobs_active(during) + status_cmpl_level(during);
  if (due != 5) {
    env.log.error(fmt("STATUS 0x%08x during the soft reset accounts for %d descriptors, expected 5",
                      during, due));
  }
  env.expect_reg(kRegEntries, 5, "ENTRIES after refused pushes");
  env.expect_reg(kRegIrqStatus, kIrqOverflow, "OVERFLOW after refused pushes", kIrqOverflow);

  env.log.info("every accepted descriptor completes once");
  env.wait_all(kTimeout, "records of the soft reset");
  wait_soft_reset_done(env);
  env.run(200);
  env.expect_reg(kRegStatus, 0, "STATUS after the soft reset");
  env.expect_reg(kRegEntries, 0, "ENTRIES after the soft reset");
  env.expect_reg(kRegIrqStatus, kIrqDone | kIrqError | kIrqOverflow | kIrqSoftResetDone,
                 "IRQ_STATUS after the soft reset");
  env.expect_reg(kRegCtrl, 0, "CTRL after the soft reset");

  env.log.info("the refused descriptor runs after the soft reset");
  env.write(kRegCtrl, kCtrlEnable);
  env.push(refused);
  env.wait_all(kTimeout, "job after the soft reset");
  run_job_list(env, {job_shape(3, 3, 6, 12, 100, 3, 4)}, "second job after the soft reset");
}

// A push in the first cycles after the end of a soft reset

TB_TEST(soft_reset_first_cycle, 4000000) {
  const JobSpec victim = long_spec(env);
  const JobSpec next = job_shape(2, 2, 4, 5, static_cast<int>(env.rng.below(kNumPrb - 2)), 2);
  struct Outcome {
    uint64_t edge = 0;
    uint64_t window_done = 0;
    bool refused = false;
    uint32_t status = 0;
  };
  // access_at < 0 runs the probe; read_status reads STATUS instead of pushing
  auto scenario = [&](int64_t access_at, bool read_status, Outcome& out) {
    return [&victim, &next, &out, access_at, read_status](Env& run) {
      run.write(kRegIrqEnable, kIrqSoftResetDone);
      run.write(kRegCtrl, kCtrlEnable);
      const int first = add_placed(run, victim);
      run.push(first);
      wait_writes(run, 4);
      IrqWatch watch(run);
      run.write(kRegCtrl, kCtrlEnable | kCtrlSoftReset);
      run.expect_killed(first, oyx::kStatusSoftReset);
      const int second = add_placed(run, next);
      write_window(run, second);
      out.window_done = run.cycle();
      if (access_at >= 0 && read_status) {
        out.status = read_at(run, static_cast<uint64_t>(access_at), kRegStatus);
      } else if (access_at >= 0) {
        write_at(run, static_cast<uint64_t>(access_at), kRegDescPush, 0, &out.refused);
        if (!out.refused) {
          run.accepted(second);
        }
      }
      out.edge = watch.wait(kTimeout, "end of the soft reset");
      run.wait_all(kTimeout, "records");
      if (access_at < 0 || read_status || out.refused) {
        wait_soft_reset_done(run);
        run.push(second);
        run.wait_all(kTimeout, "job after the soft reset");
      }
    };
  };

  Outcome probe;
  if (!replay(env, "probe without an access", scenario(-1, false, probe))) {
    return;
  }
  const uint64_t end = probe.edge;
  env.log.info(fmt("the soft reset ends at the edge of cycle %llu; the window is written by %llu",
                   static_cast<unsigned long long>(end),
                   static_cast<unsigned long long>(probe.window_done)));
  if (probe.window_done + 2 > end) {
    env.log.error("the soft reset ends before the window is written; the test needs a longer job");
    return;
  }

  // The push of cycle `end` still sees SOFT_RESET_ACTIVE
  for (const int offset : {-1, 0, 1, 2}) {
    Outcome out;
    const uint64_t at = end + offset;
    replay(env, fmt("push with its access phase %+d cycles from the end", offset),
           scenario(static_cast<int64_t>(at), false, out));
    const bool want_refused = offset <= 0;
    if (out.refused != want_refused || out.edge != end) {
      env.log.error(fmt("push %+d cycles from the end of the soft reset: %s, end at %llu; "
                        "expected %s",
                        offset, out.refused ? "refused" : "accepted",
                        static_cast<unsigned long long>(out.edge),
                        want_refused ? "refused" : "accepted"));
    }
  }

  // A read whose setup phase is the first cycle after the end
  Outcome out;
  replay(env, "STATUS read starting in the first cycle after the end",
         scenario(static_cast<int64_t>(end + 2), true, out));
  if (out.status != status_word(0, 0, 1)) {
    env.log.error(fmt("STATUS in the first cycle after the soft reset reads 0x%08x, expected "
                      "0x%08x",
                      out.status, status_word(0, 0, 1)));
  }
}

// SOFT_RESET with four jobs started, seven queued and five records unpopped

TB_TEST(soft_reset_four_jobs, 8000000) {
  env.write(kRegIrqEnable, kIrqSoftResetDone);
  env.write(kRegCtrl, kCtrlEnable);
  env.log.info("five records left unpopped");
  for (int count = 0; count < 5; ++count) {
    env.push(add_placed(env, short_spec(env)));
  }
  env.wait_level(5, kTimeout, "five short jobs");

  env.log.info("four long jobs started and seven queued");
  std::vector<int> started;
  for (int count = 0; count < 4; ++count) {
    JobSpec spec = long_spec(env);
    spec.m = 1 + static_cast<int>(env.rng.below(4));
    spec.n = 1 + static_cast<int>(env.rng.below(spec.m));
    started.push_back(add_placed(env, spec));
    env.push(started.back());
  }
  std::vector<int> queued;
  for (int count = 0; count < 7; ++count) {
    queued.push_back(add_placed(env, short_spec(env)));
    env.push(queued.back());
  }
  wait_status(
      env, [](uint32_t status) { return status == status_word(7, 4, 5); }, kTimeout,
      "four started, seven queued and five records");
  wait_writes(env, 8);
  const int extra = add_placed(env, short_spec(env));
  env.push(extra, false);

  env.log.info("soft reset");
  env.write(kRegCtrl, kCtrlEnable | kCtrlSoftReset);
  for (const int job : started) {
    env.expect_killed(job, oyx::kStatusSoftReset);
  }
  for (const int job : queued) {
    env.jobs[job].expected_status = oyx::kStatusFlushed;
  }
  const uint32_t during = env.read(kRegStatus);
  if ((during & OYX_STATUS_SOFT_RESET_ACTIVE) == 0) {
    env.log.error(fmt("SOFT_RESET_ACTIVE is not set after the soft reset (STATUS 0x%08x)", during));
  }
  env.push(extra, false);
  wait_soft_reset_done(env);
  env.expect_reg(kRegStatus, status_word(0, 0, 16), "STATUS after the soft reset");
  env.expect_reg(kRegEntries, 16, "ENTRIES after the soft reset");
  env.expect_reg(kRegIrqStatus, kIrqSoftResetDone, "SOFT_RESET_DONE", kIrqSoftResetDone);

  env.log.info("sixteen records in push order");
  env.wait_all(kTimeout, "sixteen records");
  env.push(extra);
  env.wait_all(kTimeout, "job after the soft reset");
  run_job_list(env, {job_shape(8, 8, 8, 2, 5, 2, 1), job_shape(4, 3, 4, 12, 200, 3)},
               "jobs after the soft reset");
}

// rst_ni in the middle of a write burst, with no read in flight

TB_TEST(reset_mid_write_burst, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  env.submit([&]() {
    JobSpec spec = job_shape(4, 4, 6, 14, static_cast<int>(env.rng.below(kNumPrb - 6)), 6);
    place(spec, env.next_window(), env.rng, LlrLayout::kPackedPrbMajor);
    return spec;
  }());
  env.log.info("waiting for a write burst in progress with no read outstanding");
  wait_for(
      env,
      [&env]() {
        return env.pins.wvalid && env.pins.wready && !env.pins.wlast &&
               env.axi.reads_outstanding() == 0 && env.axi.stats.read_bursts > 0;
      },
      kTimeout, "a write burst with no read in flight");
  env.log.info(fmt("reset in a write burst, %d write bursts outstanding",
                   env.axi.writes_outstanding()));
  pulse_reset(env, 3);

  env.log.info("writing the window in the first cycle after reset");
  const int next = add_placed(env, job_shape(4, 4, 6, 14, 30, 3));
  env.push(next);
  env.expect_reg(kRegEntries, 1, "ENTRIES after the first push");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kTimeout, "job after reset");
  run_job_list(env, {job_shape(2, 2, 2, 12, 7, 4, 6)}, "second job after reset");
}

// rst_ni in the middle of a read burst, before any write

TB_TEST(reset_mid_read_burst, 4000000) {
  env.write(kRegIrqEnable, 0xF);
  env.write(kRegCtrl, kCtrlEnable);
  env.submit([&]() {
    JobSpec spec = job_shape(8, 8, 4, 12, static_cast<int>(env.rng.below(kNumPrb - 4)), 4, 6);
    place(spec, env.next_window(), env.rng);
    return spec;
  }());
  env.log.info("waiting for a read burst in progress with no write issued");
  wait_for(
      env,
      [&env]() {
        return env.pins.rvalid && env.pins.rready && !env.pins.rlast &&
               env.axi.stats.write_bursts == 0 && env.axi.writes_outstanding() == 0;
      },
      kTimeout, "a read burst before any write");
  env.log.info(fmt("reset in a read burst, %d read bursts outstanding",
                   env.axi.reads_outstanding()));
  pulse_reset(env, 2);

  env.log.info("reading STATUS in the first cycle after reset");
  env.expect_reg(kRegStatus, 0, "STATUS in the first cycle after reset");
  expect_reset_values(env, "after a reset in a read burst");
  run_job_list(env, {job_shape(8, 8, 4, 12, 60, 3, 6), job_shape(3, 1, 8, 2, 60, 2)},
               "jobs after reset");
}

// Flushed descriptors stay in DESC_LEVEL until the killed job ahead of them has posted

namespace {

// Poll STATUS until every record is posted, without popping. While the killed job
// drains, exactly the flushed descriptors are queued and only the killed job is active.
void expect_flush_drain(Env& env, int flushed, uint32_t flags) {
  const uint32_t draining = status_word(flushed, 1, 0) | flags;
  bool reported = false;
  wait_status(
      env,
      [&](uint32_t status) {
        const int jobs = status_jobs_active(status);
        const int cmpl = status_cmpl_level(status);
        const int due = status_desc_level(status) + cmpl;
        const bool wrong = jobs > 1 || (jobs == 1 && status != draining) ||
                           (jobs == 0 && (cmpl == 0 || due > flushed + 1));
        if (wrong && !reported) {
          reported = true;
          env.log.error(fmt("STATUS reads 0x%08x while %d flushed descriptors wait for the killed "
                            "job, expected 0x%08x until it posts, then no active job",
                            status, flushed, draining));
        }
        return cmpl == flushed + 1;
      },
      kTimeout, "records of the killed job and the flushed descriptors");
}

}  // namespace

TB_TEST(flush_status_levels, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  const int first = add_placed(env, long_spec(env));
  env.push(first);
  wait_status(
      env, [](uint32_t status) { return status_jobs_active(status) == 1; }, kTimeout,
      "started job");
  env.write(kRegCtrl, 0);
  std::vector<int> queued;
  for (int count = 0; count < 3; ++count) {
    queued.push_back(add_placed(env, short_spec(env)));
    env.push(queued.back());
  }
  env.expect_reg(kRegStatus, status_word(3, 1, 0), "STATUS before the flush");
  env.write(kRegCtrl, kCtrlFlush);
  for (const int job : queued) {
    env.jobs[job].expected_status = oyx::kStatusFlushed;
  }
  env.expect_reg(kRegStatus, status_word(3, 1, 0), "STATUS after the flush");
  env.run(100);
  env.expect_reg(kRegStatus, status_word(3, 1, 0), "STATUS 100 cycles after the flush");
  env.expect_reg(kRegEntries, 4, "ENTRIES after the flush");
  env.write(kRegCtrl, kCtrlAbort);
  env.expect_killed(first, oyx::kStatusAborted);
  expect_flush_drain(env, 3, 0);
  env.wait_all(kTimeout, "aborted and flushed");

  env.log.info("the same through a soft reset");
  env.write(kRegCtrl, kCtrlEnable);
  const int second = add_placed(env, long_spec(env));
  env.push(second);
  wait_status(
      env, [](uint32_t status) { return status_jobs_active(status) == 1; }, kTimeout,
      "started job");
  env.write(kRegCtrl, 0);
  queued.clear();
  for (int count = 0; count < 2; ++count) {
    queued.push_back(add_placed(env, short_spec(env)));
    env.push(queued.back());
  }
  env.write(kRegCtrl, kCtrlSoftReset);
  env.expect_killed(second, oyx::kStatusSoftReset);
  for (const int job : queued) {
    env.jobs[job].expected_status = oyx::kStatusFlushed;
  }
  env.expect_reg(kRegStatus, status_word(2, 1, 0) | OYX_STATUS_SOFT_RESET_ACTIVE,
                 "STATUS after the soft reset");
  expect_flush_drain(env, 2, OYX_STATUS_SOFT_RESET_ACTIVE);
  env.wait_all(kTimeout, "soft reset records");
  wait_soft_reset_done(env);
  run_job_list(env, {job_shape(2, 2, 6, 12, 3, 4)}, "job after the flushes");
}

// Full queue and unpopped records, then a refused push, FLUSH and SOFT_RESET

TB_TEST(limits_flush_soft_reset, 8000000) {
  env.write(kRegCtrl, kCtrlEnable);
  env.log.info("five records left unpopped and two long jobs started");
  for (int count = 0; count < 5; ++count) {
    env.push(add_placed(env, short_spec(env)));
  }
  env.wait_level(5, kTimeout, "five short jobs");
  std::vector<int> started;
  for (int count = 0; count < 2; ++count) {
    started.push_back(add_placed(env, long_spec(env)));
    env.push(started.back());
  }
  wait_status(
      env, [](uint32_t status) { return status == status_word(0, 2, 5); }, kTimeout,
      "two started jobs");
  wait_writes(env, 4);

  env.log.info("disabled, nine descriptors queued, one of them invalid");
  env.write(kRegCtrl, 0);
  std::vector<int> queued;
  for (int count = 0; count < 9; ++count) {
    JobSpec spec = short_spec(env);
    if (count == 4) {
      spec.prb_count = 0;
    }
    queued.push_back(add_placed(env, spec));
    env.push(queued.back());
  }
  env.expect_reg(kRegEntries, 16, "ENTRIES with every entry in use");
  env.expect_reg(kRegStatus, status_word(9, 2, 5), "STATUS with every entry in use");
  const int extra = add_placed(env, job_shape(4, 2, 6, 12, 77, 3));
  env.push(extra, false);
  env.expect_reg(kRegIrqStatus, kIrqOverflow, "OVERFLOW after a push to a full queue",
                 kIrqOverflow);
  env.write(kRegIrqStatus, kIrqOverflow);

  env.log.info("flush: the queued descriptors wait behind the started jobs");
  env.write(kRegCtrl, kCtrlFlush);
  for (const int job : queued) {
    env.jobs[job].expected_status = oyx::kStatusFlushed;
  }
  const uint32_t flushed = env.read(kRegStatus);
  if (status_desc_level(flushed) + status_jobs_active(flushed) != 11 ||
      status_cmpl_level(flushed) != 5) {
    env.log.error(fmt("STATUS after the flush reads 0x%08x, expected eleven descriptors due and "
                      "five records",
                      flushed));
  }
  env.expect_reg(kRegEntries, 16, "ENTRIES after the flush");
  env.push(extra, false);

  env.log.info("soft reset");
  env.write(kRegCtrl, kCtrlSoftReset);
  for (const int job : started) {
    env.expect_killed(job, oyx::kStatusSoftReset);
  }
  wait_soft_reset_done(env);
  env.expect_reg(kRegStatus, status_word(0, 0, 16), "STATUS after the soft reset");
  env.expect_reg(kRegEntries, 16, "ENTRIES after the soft reset");
  env.push(extra, false);
  env.expect_reg(kRegIrqStatus, kIrqOverflow, "OVERFLOW after a push with sixteen records",
                 kIrqOverflow);

  env.log.info("one pop frees one entry");
  env.pop_record();
  env.push(extra);
  env.expect_reg(kRegEntries, 16, "ENTRIES after the pop and push");
  env.push(add_placed(env, short_spec(env)), false);
  for (int count = 0; count < 15; ++count) {
    env.pop_record();
  }
  env.expect_reg(kRegStatus, status_word(1, 0, 0), "STATUS with the last descriptor queued");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kTimeout, "job after the limits");
}

// ABORT reaches a started job that has issued nothing

TB_TEST(abort_before_issue, 8000000) {
  // Kept alive by the observer, which stays installed until the end of the test
  auto reads = std::make_shared<std::map<uint32_t, int>>();
  env.axi.on_read_request = [reads](uint8_t, uint32_t addr, int, uint64_t) {
    ++(*reads)[addr & kWindowMask];
  };
  env.write(kRegCtrl, kCtrlEnable);
  const int first = add_placed(env, job_shape(8, 8, 8, 14, 40, 30, 7));
  const int second = add_placed(env, job_shape(2, 2, 2, 2, 41, 2));
  const uint32_t second_window = env.jobs[second].spec.h_base & kWindowMask;
  env.push(first);
  env.push(second);
  wait_status(
      env, [](uint32_t status) { return status_jobs_active(status) == 2; }, kTimeout,
      "both jobs started");
  wait_writes(env, 4);
  if ((*reads)[second_window] != 0) {
    env.log.error(fmt("the second job issued %d reads before the abort; the first job is too short",
                      (*reads)[second_window]));
  }

  env.log.info("aborting both jobs");
  env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  env.expect_killed(first, oyx::kStatusAborted);
  env.expect_killed(second, oyx::kStatusAborted);
  env.wait_all(kTimeout, "aborted jobs");

  // A killed job may still read its own items, which the read check confines to them
  env.log.info(fmt("the second job made %d read bursts after it was aborted",
                   (*reads)[second_window]));
  run_job_list(env, {job_shape(8, 8, 8, 3, 40, 2, 1), job_shape(2, 2, 2, 2, 41, 2)},
               "jobs after the abort");
}

// A job killed with reads and LLR blocks still queued writes only its own bytes

namespace {

enum class KillCause { kAbort, kReadError };

// Cycles from the start of a CTRL write to the end of its access phase, with margin
constexpr uint64_t kAbortWriteCycles = 4;

struct KillTraffic {
  bool killed = false;
  uint64_t kill_cycle = 0;
  int writes_at_kill = 0;
  int reads_before = 0;
  int reads_after = 0;
  int bursts_before = 0;
  int bursts_after = 0;
  uint64_t bytes_after = 0;
};

// Check that every LLR block and SINR report of a killed job is written in full or not at all
void check_killed_blocks(Env& env, const JobSpec& placed) {
  int whole = 0;
  int untouched = 0;
  int cut = 0;
  auto check_item = [&env, &whole, &untouched, &cut](uint32_t base, uint32_t bytes,
                                                     const std::string& what) {
    uint32_t written = 0;
    for (uint32_t offset = 0; offset < bytes; ++offset) {
      written += env.write_count(base + offset) > 0 ? 1 : 0;
    }
    if (written == 0) {
      ++untouched;
    } else if (written == bytes) {
      ++whole;
    } else {
      if (cut < 5) {
        env.log.error(fmt("%s of the killed job at 0x%08x has %u of its %u bytes written",
                          what.c_str(), base, written, bytes));
      }
      ++cut;
    }
  };
  const uint32_t block = static_cast<uint32_t>(llr_block_bytes(placed));
  for (int prb = placed.prb_start; prb < placed.prb_start + placed.prb_count; ++prb) {
    const uint32_t p = static_cast<uint32_t>(prb);
    for (int sym = 0; sym < placed.s; ++sym) {
      const uint32_t base = placed.llr_base + static_cast<uint32_t>(sym) * placed.llr_sym_stride +
                            p * placed.llr_prb_stride;
      check_item(base, block, fmt("LLR block of PRB %d symbol %d", prb, sym));
    }
    for (int occ = 0; occ < (placed.two_occ ? 2 : 1); ++occ) {
      const uint32_t base = placed.sinr_base + p * placed.sinr_prb_stride + 16u * occ;
      check_item(base, 2u * placed.n, fmt("SINR report of PRB %d occasion %d", prb, occ));
    }
  }
  env.log.info(fmt("killed job: %d LLR blocks and SINR reports written in full, %d untouched, "
                   "%d cut",
                   whole, untouched, cut));
}

void kill_with_queued_writes(Env& env, KillCause cause) {
  const bool abort = cause == KillCause::kAbort;

  // Slow memory and write backpressure, so that write blocks queue up behind 8 bursts
  env.axi.profile.read_latency_min = 100;
  env.axi.profile.read_latency_max = 200;
  env.axi.profile.write_latency_min = 200;
  env.axi.profile.write_latency_max = 300;
  env.axi.profile.awready_gap = 0.6;
  env.axi.profile.wready_gap = 0.6;

  // Killed job with gaps between its LLR blocks, and the job behind it
  JobSpec spec = job_shape(4, 4, 6, 14, static_cast<int>(env.rng.below(kNumPrb - 24)), 24, 7);
  place(spec, env.next_window(), env.rng, LlrLayout::kGaps);
  const int killed = env.add_job(spec);
  const JobSpec placed = env.jobs[killed].spec;
  const uint32_t window = placed.h_base & kWindowMask;
  const int next = add_placed(env, job_shape(2, 2, 4, 12, 100, 6, 5));
  int input_count = 0;
  input_beats(placed, [&input_count](uint8_t, uint32_t, int) { ++input_count; });

  // Count the killed job's traffic on both sides of the kill
  auto traffic = std::make_shared<KillTraffic>();
  env.axi.on_read_request = [traffic, window](uint8_t, uint32_t addr, int len, uint64_t) {
    if ((addr & kWindowMask) == window) {
      (traffic->killed ? traffic->reads_after : traffic->reads_before) += len + 1;
    }
  };
  env.axi.on_write_request = [traffic, window](uint32_t addr, int, uint64_t) {
    if ((addr & kWindowMask) == window) {
      ++(traffic->killed ? traffic->bursts_after : traffic->bursts_before);
    }
  };
  const auto commit = env.axi.on_commit;
  env.axi.on_commit = [traffic, window, commit](uint32_t addr, uint8_t value) {
    commit(addr, value);
    if (traffic->killed && (addr & kWindowMask) == window) {
      ++traffic->bytes_after;
    }
  };

  // The read error hits an IQ beat two thirds into the job
  uint32_t error_addr = 0;
  if (!abort) {
    const uint32_t prb = static_cast<uint32_t>(placed.prb_start + 2 * placed.prb_count / 3);
    error_addr = placed.iq_base + 6 * placed.iq_sym_stride + prb * placed.iq_prb_stride;
    env.axi.add_error(ErrorRange{error_addr, error_addr + kBeatBytes - 1, kRespSlverr, true, false});
    env.axi.on_read_beat = [traffic, &env, error_addr](uint8_t, uint32_t addr, uint8_t resp,
                                                       uint64_t cycle) {
      if (resp != kRespOkay && addr == error_addr && !traffic->killed) {
        traffic->killed = true;
        traffic->kill_cycle = cycle + 1;
        traffic->writes_at_kill = env.axi.writes_outstanding();
      }
    };
    env.log.info(fmt("read error on the IQ beat at 0x%08x", error_addr));
  }

  env.write(kRegCtrl, kCtrlEnable);
  env.log.info(fmt("pushing %s, %d input beats", placed.describe().c_str(), input_count));
  env.push(killed);
  if (!abort) {
    env.push(next);
  }

  // Abort once 8 bursts are outstanding and reads are still to come. No
  // response may be due before the CTRL write ends, or the count drops under it.
  if (abort) {
    wait_for(
        env,
        [&env, traffic]() {
          return traffic->bursts_before >= 12 && env.axi.writes_outstanding() == 8 &&
                 env.axi.reads_outstanding() > 0 &&
                 env.axi.response_wait(env.cycle()) > kAbortWriteCycles;
        },
        kTimeout, "8 write bursts outstanding in mid-job");
    env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
    traffic->killed = true;
    traffic->kill_cycle = env.cycle() - 1;
    traffic->writes_at_kill = env.axi.writes_outstanding();
    env.push(next);
  }
  env.expect_killed(killed, abort ? oyx::kStatusAborted : oyx::kStatusAxiReadError);
  env.wait_all(kTimeout, "killed job and the job behind it");

  env.log.info(fmt("kill at cycle %llu with %d write bursts outstanding; before it %d read beats "
                   "and %d write bursts, after it %d read beats, %d write bursts and %llu bytes "
                   "committed in the killed job's window",
                   static_cast<unsigned long long>(traffic->kill_cycle), traffic->writes_at_kill,
                   traffic->reads_before, traffic->bursts_before, traffic->reads_after,
                   traffic->bursts_after, static_cast<unsigned long long>(traffic->bytes_after)));
  if (!traffic->killed) {
    env.log.error("the job was never killed");
  } else if (traffic->reads_before >= input_count) {
    env.log.error("every read of the job was issued before the kill; the job is too short");
  }
  if (abort && traffic->writes_at_kill < 8) {
    env.log.error("fewer than 8 write bursts were outstanding at the kill");
  }

  check_killed_blocks(env, placed);

  // The final memory check fails on any byte written outside a job's own LLR and SINR bytes
  env.axi.clear_errors();
  run_job_list(env, {job_shape(3, 2, 8, 2, 7, 3)}, "job after the kill");
}

}  // namespace

TB_TEST(kill_queued_writes_abort, 8000000) { kill_with_queued_writes(env, KillCause::kAbort); }

TB_TEST(kill_queued_writes_read_error, 8000000) {
  kill_with_queued_writes(env, KillCause::kReadError);
}

// ABORT or SOFT_RESET while a W burst of the job is partly sent

namespace {

struct OpenBurst {
  uint32_t addr = 0;
  int len = 0;
  int sent_at_kill = 0;
  int beats = 0;
  int last_index = -1;
  bool answered = false;
};

void kill_in_write_burst(Env& env, bool soft_reset) {
  // Stretch every burst with WREADY gaps
  env.axi.profile.wready_gap = 0.5;
  env.axi.profile.write_latency_max = 120;

  // A 2x2 256-QAM job writes 192-byte LLR blocks, each a burst of 6 or 7 beats
  JobSpec spec = job_shape(2, 2, 8, 14, static_cast<int>(env.rng.below(kNumPrb - 30)), 30, 7);
  spec.snr_db = 25;
  place(spec, env.next_window(), env.rng, LlrLayout::kGaps);
  const int victim = env.add_job(spec);
  const JobSpec placed = env.jobs[victim].spec;
  const int queued = add_placed(env, job_shape(2, 1, 6, 12, 40, 3, 5));
  const int target = 1 + static_cast<int>(env.rng.below(5));
  const uint64_t bursts = 3 + env.rng.below(120);

  // Count the victim's write bursts and follow the beats of the one open at the kill
  auto open = std::make_shared<OpenBurst>();
  auto started = std::make_shared<uint64_t>(0);
  env.axi.on_write_request = [started](uint32_t, int, uint64_t) { ++*started; };
  env.axi.on_write_beat = [open](uint32_t addr, int beat, int len, uint64_t) {
    if (open->len > 0 && addr == open->addr && len == open->len) {
      ++open->beats;
      open->last_index = beat;
    }
  };
  env.axi.on_write_response = [open](uint32_t addr, int len, uint8_t, uint64_t) {
    if (open->len > 0 && addr == open->addr && len == open->len) {
      open->answered = true;
    }
  };

  env.log.info(fmt("pushing %s, then the %s lands after W beat %d of a burst past burst %llu",
                   placed.describe().c_str(), soft_reset ? "SOFT_RESET" : "ABORT", target,
                   static_cast<unsigned long long>(bursts)));
  env.write(kRegCtrl, kCtrlEnable);
  env.push(victim);
  wait_status(
      env, [](uint32_t status) { return status_jobs_active(status) == 1; }, kTimeout,
      "started job");
  env.write(kRegCtrl, 0);
  env.push(queued);

  // Hold WREADY low once the burst has sent `target` beats, over the whole CTRL write
  wait_for(
      env,
      [&env, open, started, target, bursts]() {
        uint32_t addr = 0;
        int sent = 0;
        int len = 0;
        if (*started < bursts || !env.axi.open_write_burst(&addr, &sent, &len) ||
            sent != target) {
          return false;
        }
        open->addr = addr;
        open->len = len;
        open->sent_at_kill = sent;
        open->beats = sent;
        return true;
      },
      kTimeout, fmt("a write burst with %d W beats sent", target));
  env.axi.hold_wready = true;
  env.write(kRegCtrl, soft_reset ? kCtrlSoftReset : kCtrlAbort);
  const uint64_t kill = env.cycle() - 1;
  env.run(env.rng.below(4));
  env.axi.hold_wready = false;
  env.log.info(fmt("%s in cycle %llu with burst 0x%08x at %d of its %d W beats and %d read and "
                   "%d write bursts outstanding",
                   soft_reset ? "SOFT_RESET" : "ABORT", static_cast<unsigned long long>(kill),
                   open->addr, open->sent_at_kill, open->len + 1, env.axi.reads_outstanding(),
                   env.axi.writes_outstanding()));
  env.expect_killed(victim, soft_reset ? oyx::kStatusSoftReset : oyx::kStatusAborted);
  if (soft_reset) {
    env.jobs[queued].expected_status = oyx::kStatusFlushed;
    env.wait_all(kTimeout, "records of the soft reset");
  } else {
    env.wait_level(1, kTimeout, "record of the killed job");
    env.pop_record();
  }

  // The open burst sends every beat, WLAST on the last, and gets its response
  if (!open->answered || open->beats != open->len + 1 || open->last_index != open->len) {
    env.log.error(fmt("burst 0x%08x open at the kill ended with %d of its %d W beats%s",
                      open->addr, open->beats, open->len + 1,
                      open->answered ? "" : " and no response"));
  } else {
    env.log.info(fmt("burst 0x%08x sent its last %d W beats after the kill, WLAST on beat %d",
                     open->addr, open->len + 1 - open->sent_at_kill, open->len + 1));
  }
  check_killed_blocks(env, placed);

  // The next job runs bit-exact
  if (soft_reset) {
    wait_soft_reset_done(env);
    env.write(kRegCtrl, kCtrlEnable);
    run_job_list(env, {job_shape(2, 2, 4, 12, 90, 4, 6)}, "job after the soft reset");
  } else {
    env.log.info("enabling; the queued job must run normally");
    env.write(kRegCtrl, kCtrlEnable);
    env.wait_all(kTimeout, "job queued behind the abort");
  }
}

}  // namespace

TB_TEST(kill_in_write_burst_abort, 4000000) { kill_in_write_burst(env, false); }

TB_TEST(kill_in_write_burst_soft_reset, 4000000) { kill_in_write_burst(env, true); }

// ABORT and SOFT_RESET after every W beat of a write burst, on shapes from 1x1
// to 8x8 and on MMSE, IRC and INTERP jobs

namespace {

enum class BurstJobKind { kMmse, kIrc, kInterp };

struct BurstSweepCase {
  BurstJobKind kind;
  int m;
  int n;
  int qm;
  int s;
  int prb_count;
  int prb_start;
  // A second job of the same shape, started behind the first before the kill
  bool pair = false;
};

const char* burst_kind_name(BurstJobKind kind) {
  switch (kind) {
    case BurstJobKind::kIrc:
      return "IRC";
    case BurstJobKind::kInterp:
      return "INTERP";
    default:
      return "MMSE";
  }
}

// A write burst as the bus saw it
struct BusBurst {
  uint32_t addr = 0;
  int len = 0;
  int beats = 0;
  bool answered = false;
};

// Every write burst of one run in AW order, with the W beats and the response
// that reached each. WREADY is held low from the W beat numbered hold_after
// (counted over the run) on, or from the start when it is 0.
struct WriteTrace {
  std::vector<BusBurst> bursts;
  size_t filling = 0;
  size_t answering = 0;
  uint64_t beats = 0;
  int64_t hold_after = -1;
  std::vector<std::string> faults;
};

void trace_writes(Env& run, const std::shared_ptr<WriteTrace>& trace) {
  Env* env = &run;
  run.axi.on_write_request = [trace](uint32_t addr, int len, uint64_t) {
    BusBurst burst;
    burst.addr = addr;
    burst.len = len;
    trace->bursts.push_back(burst);
  };
  run.axi.on_write_beat = [trace, env](uint32_t addr, int beat, int len, uint64_t) {
    ++trace->beats;
    if (trace->filling >= trace->bursts.size()) {
      trace->faults.push_back(fmt("W beat %d of 0x%08x with no burst open", beat, addr));
      return;
    }
    BusBurst& burst = trace->bursts[trace->filling];
    if (burst.addr != addr || burst.len != len || burst.beats != beat) {
      trace->faults.push_back(fmt("W beat %d of 0x%08x len %d went to burst 0x%08x len %d at "
                                  "beat %d",
                                  beat, addr, len, burst.addr, burst.len, burst.beats));
    }
    if (++burst.beats == burst.len + 1) {
      ++trace->filling;
    }
    if (trace->hold_after >= 0 && trace->beats == static_cast<uint64_t>(trace->hold_after)) {
      env->axi.hold_wready = true;
    }
  };
  run.axi.on_write_response = [trace](uint32_t addr, int len, uint8_t, uint64_t) {
    if (trace->answering >= trace->bursts.size()) {
      trace->faults.push_back(fmt("B response for 0x%08x with no burst outstanding", addr));
      return;
    }
    BusBurst& burst = trace->bursts[trace->answering++];
    if (burst.addr != addr || burst.len != len || burst.beats != burst.len + 1) {
      trace->faults.push_back(fmt("B response for 0x%08x len %d given to burst 0x%08x len %d "
                                  "with %d of its %d W beats",
                                  addr, len, burst.addr, burst.len, burst.beats, burst.len + 1));
    }
    burst.answered = true;
  };
}

// Every burst got AWLEN + 1 beats and its response, and no beat went astray.
// The AXI slave itself fails a beat whose WLAST is not on beat AWLEN + 1.
void check_writes(Env& run, const WriteTrace& trace) {
  for (const std::string& fault : trace.faults) {
    run.log.error(fault);
  }
  uint64_t due = 0;
  for (const BusBurst& burst : trace.bursts) {
    due += static_cast<uint64_t>(burst.len + 1);
    if (burst.beats != burst.len + 1 || !burst.answered) {
      run.log.error(fmt("write burst 0x%08x ended with %d of its %d W beats%s", burst.addr,
                        burst.beats, burst.len + 1, burst.answered ? "" : " and no response"));
    }
  }
  if (trace.beats != due) {
    run.log.error(fmt("%llu W beats for %zu bursts of %llu beats",
                      static_cast<unsigned long long>(trace.beats), trace.bursts.size(),
                      static_cast<unsigned long long>(due)));
  }
}

JobSpec burst_sweep_job(Env& env, const BurstSweepCase& item, int qm, int prb_start,
                        int prb_count) {
  const int split = item.kind == BurstJobKind::kMmse && item.s > 1 ? item.s / 2 : 0;
  JobSpec spec = job_shape(item.m, item.n, qm, item.s, prb_start, prb_count, split);
  if (item.kind == BurstJobKind::kIrc) {
    random_irc(spec, env.rng);
  } else if (item.kind == BurstJobKind::kInterp) {
    draw_interp(env, spec);
  }
  spec.snr_db = static_cast<double>(env.rng.range(10, 30));
  return spec;
}

// The burst that a kill run stops: its index in AW order and the W beats sent at the kill
struct BurstKill {
  size_t index = 0;
  int sent = 0;
  uint32_t command = 0;
};

struct BurstProbe {
  std::vector<BusBurst> bursts;
  JobSpec placed;
};

// A command of zero runs the probe, in which the job completes
std::function<void(Env&)> burst_sweep_scenario(const BurstSweepCase& item, const BurstKill& kill,
                                               const BurstProbe* probe, BurstProbe* out) {
  return [item, kill, probe, out](Env& run) {
    run.axi.profile.wready_gap = 0.4;
    run.axi.profile.write_latency_max = 120;
    auto trace = std::make_shared<WriteTrace>();
    trace_writes(run, trace);

    // Hold WREADY once the W beats before the kill point have gone
    if (kill.command != 0) {
      uint64_t before = 0;
      for (size_t index = 0; index < kill.index; ++index) {
        before += static_cast<uint64_t>(probe->bursts[index].len + 1);
      }
      trace->hold_after = static_cast<int64_t>(before) + kill.sent;
      run.axi.hold_wready = trace->hold_after == 0;
    }

    // Push the job alone, with draws of its own for each case
    run.write(kRegCtrl, kCtrlEnable);
    const int start = item.prb_start;
    for (int draw = 0; draw < start; ++draw) {
      run.rng.u32();
    }
    const int victim = add_placed(run, burst_sweep_job(run, item, item.qm, start, item.prb_count));
    const JobSpec placed = run.jobs[victim].spec;
    run.push(victim);
    const int behind =
        item.pair ? add_placed(run, burst_sweep_job(run, item, 10 - item.qm, start, item.prb_count))
                  : -1;
    if (behind >= 0) {
      run.push(behind);
    }
    if (kill.command == 0) {
      run.wait_all(kTimeout * 2, "jobs of the probe");
      check_writes(run, *trace);
      out->bursts = trace->bursts;
      out->placed = placed;
      run.axi.on_write_request = nullptr;
      run.axi.on_write_beat = nullptr;
      run.axi.on_write_response = nullptr;
      return;
    }

    // Wait for the AW of the burst with WREADY low after its chosen beat
    wait_for(
        run,
        [&run, trace, kill]() {
          return run.axi.hold_wready && trace->bursts.size() > kill.index;
        },
        kTimeout, fmt("AW of write burst %zu with %d W beats sent", kill.index, kill.sent));
    const BusBurst& expected = probe->bursts[kill.index];
    BusBurst& open = trace->bursts[kill.index];
    if (open.addr != expected.addr || open.len != expected.len || open.beats != kill.sent) {
      run.log.error(fmt("burst %zu is 0x%08x len %d with %d beats sent, the probe had 0x%08x "
                        "len %d",
                        kill.index, open.addr, open.len, open.beats, expected.addr,
                        expected.len));
      throw TestAbort();
    }

    // Kill with WREADY held over the CTRL write, then let the burst go on
    const bool soft = (kill.command & kCtrlSoftReset) != 0;
    run.run(run.rng.below(4));
    const int started = status_jobs_active(run.read(kRegStatus));
    if (started != (behind >= 0 ? 2 : 1)) {
      run.log.error(fmt("%d jobs started just before the kill, expected %d", started,
                        behind >= 0 ? 2 : 1));
    }
    run.write(kRegCtrl, kCtrlEnable | kill.command);
    const uint64_t at = run.cycle() - 1;
    run.run(run.rng.below(4));
    const int sent = trace->bursts[kill.index].beats;
    run.axi.hold_wready = false;
    run.log.info(fmt("%s in cycle %llu with burst 0x%08x at %d of its %d W beats, %d write "
                     "bursts outstanding",
                     soft ? "SOFT_RESET" : "ABORT", static_cast<unsigned long long>(at),
                     expected.addr, sent, expected.len + 1, run.axi.writes_outstanding()));
    if (sent != kill.sent) {
      run.log.error(fmt("burst 0x%08x sent %d W beats with WREADY low, %d before", expected.addr,
                        sent, kill.sent));
    }
    run.expect_killed(victim, soft ? oyx::kStatusSoftReset : oyx::kStatusAborted);
    if (behind >= 0) {
      run.expect_killed(behind, soft ? oyx::kStatusSoftReset : oyx::kStatusAborted);
    }

    // The next job of the same kind and shape, at another modulation, must be bit-exact.
    // After ABORT it is pushed at once and runs while the killed job drains.
    const int qm = item.qm == 8 ? 2 : item.qm + 2;
    const int next_start = (start + item.prb_count + 3) % (kNumPrb - 2);
    const JobSpec next = burst_sweep_job(run, item, qm, next_start, 2);
    if (soft) {
      run.wait_all(kTimeout * 2, "records of the soft reset");
      wait_soft_reset_done(run);
    }
    run_job_list(run, {next}, "job after the kill");

    // The open burst sent every beat and got its response
    const BusBurst& closed = trace->bursts[kill.index];
    if (closed.beats != closed.len + 1 || !closed.answered) {
      run.log.error(fmt("burst 0x%08x open at the kill ended with %d of its %d W beats%s",
                        closed.addr, closed.beats, closed.len + 1,
                        closed.answered ? "" : " and no response"));
    }
    check_writes(run, *trace);
    check_killed_blocks(run, placed);
    if (behind >= 0) {
      check_killed_blocks(run, run.jobs[behind].spec);
    }
    run.log.info(fmt("record of the killed job: 0x%08x 0x%08x, word 6 0x%08x, word 7 0x%08x",
                     run.jobs[victim].record[0], run.jobs[victim].record[1],
                     run.jobs[victim].record[6], run.jobs[victim].record[7]));
  };
}

// Index of the burst to stop: the longest or the shortest burst of the first
// job nearest the first eighth of the bursts, so that later PRBs are not yet
// in flight. Grouping writes into bursts is free, so the lengths come from the probe.
size_t pick_burst(const std::vector<BusBurst>& bursts, uint32_t window, bool longest) {
  auto own = [window](const BusBurst& burst) { return (burst.addr & kWindowMask) == window; };
  int len = longest ? -1 : INT32_MAX;
  for (const BusBurst& burst : bursts) {
    if (own(burst)) {
      len = longest ? std::max(len, burst.len) : std::min(len, burst.len);
    }
  }
  const size_t mark = bursts.size() / 8;
  size_t best = bursts.size();
  size_t best_distance = SIZE_MAX;
  for (size_t index = 0; index < bursts.size(); ++index) {
    const size_t distance = index > mark ? index - mark : mark - index;
    if (own(bursts[index]) && bursts[index].len == len && distance < best_distance) {
      best = index;
      best_distance = distance;
    }
  }
  return best;
}

// Probe each case, then kill it after each W beat of its longest burst and
// before the beat of its shortest
void sweep_write_bursts(Env& env, const std::vector<BurstSweepCase>& cases) {
  int failed = 0;
  int runs = 0;
  for (const BurstSweepCase& item : cases) {
    const std::string what = fmt("%s %dx%d qm %d S %d, %d PRBs%s", burst_kind_name(item.kind),
                                 item.m, item.n, item.qm, item.s, item.prb_count,
                                 item.pair ? ", two jobs" : "");

    // Find the job's write bursts in a probe run, which every kill run repeats up to its kill
    BurstProbe probe;
    if (!replay(env, fmt("probe of %s", what.c_str()),
                burst_sweep_scenario(item, BurstKill{}, nullptr, &probe))) {
      ++failed;
      continue;
    }
    const uint32_t window = probe.placed.h_base & kWindowMask;
    const size_t longest = pick_burst(probe.bursts, window, true);
    const size_t shortest = pick_burst(probe.bursts, window, false);
    if (longest >= probe.bursts.size()) {
      env.log.error(fmt("the probe of %s made no write burst", what.c_str()));
      ++failed;
      continue;
    }
    env.log.info(fmt("%s: %zu write bursts, burst %zu at 0x%08x of %d beats, burst %zu at "
                     "0x%08x of %d beats",
                     probe.placed.describe().c_str(), probe.bursts.size(), longest,
                     probe.bursts[longest].addr, probe.bursts[longest].len + 1, shortest,
                     probe.bursts[shortest].addr, probe.bursts[shortest].len + 1));

    // Stop the longest burst after each of its beats but the last, and the
    // shortest before its first beat
    std::vector<BurstKill> kills;
    for (const uint32_t command : {kCtrlAbort, kCtrlSoftReset}) {
      for (int sent = 0; sent <= probe.bursts[longest].len; ++sent) {
        kills.push_back(BurstKill{longest, sent, command});
      }
      if (probe.bursts[shortest].len < probe.bursts[longest].len) {
        kills.push_back(BurstKill{shortest, 0, command});
      }
    }
    for (const BurstKill& kill : kills) {
      const std::string label =
          fmt("%s after %d of the %d W beats of burst %zu of %s",
              (kill.command & kCtrlSoftReset) != 0 ? "SOFT_RESET" : "ABORT", kill.sent,
              probe.bursts[kill.index].len + 1, kill.index, what.c_str());
      ++runs;
      if (!replay(env, label, burst_sweep_scenario(item, kill, &probe, nullptr))) {
        ++failed;
      }
    }
  }
  env.log.info(fmt("write burst kill sweep: %d runs, %d failed", runs, failed));
}

}  // namespace

TB_TEST(kill_write_burst_sweep, 2000000) {
  // Shapes of the existing tests, each modulation on every kind
  const std::vector<BurstSweepCase> cases = {
      {BurstJobKind::kMmse, 1, 1, 2, 8, 12, 3},      {BurstJobKind::kMmse, 2, 2, 4, 6, 10, 40},
      {BurstJobKind::kMmse, 3, 3, 6, 6, 10, 77},     {BurstJobKind::kMmse, 4, 2, 8, 6, 10, 120},
      {BurstJobKind::kMmse, 4, 4, 6, 6, 10, 150},    {BurstJobKind::kMmse, 8, 4, 4, 6, 8, 201},
      {BurstJobKind::kMmse, 8, 8, 8, 6, 8, 258},     {BurstJobKind::kIrc, 1, 1, 4, 8, 12, 10},
      {BurstJobKind::kIrc, 2, 2, 8, 6, 10, 61},      {BurstJobKind::kIrc, 3, 3, 2, 6, 10, 99},
      {BurstJobKind::kIrc, 4, 2, 6, 6, 10, 133},     {BurstJobKind::kIrc, 4, 4, 4, 6, 10, 170},
      {BurstJobKind::kIrc, 8, 4, 8, 6, 8, 215},      {BurstJobKind::kIrc, 8, 8, 6, 6, 8, 0},
      {BurstJobKind::kInterp, 1, 1, 8, 8, 12, 250},  {BurstJobKind::kInterp, 2, 2, 2, 6, 10, 25},
      {BurstJobKind::kInterp, 3, 3, 4, 6, 10, 88},   {BurstJobKind::kInterp, 4, 2, 4, 6, 10, 140},
      {BurstJobKind::kInterp, 4, 4, 8, 6, 10, 190},  {BurstJobKind::kInterp, 8, 4, 6, 6, 8, 230},
      {BurstJobKind::kInterp, 8, 8, 2, 6, 8, 111},
  };
  sweep_write_bursts(env, cases);
}

// The same with a second job started behind the killed one
TB_TEST(kill_write_burst_sweep_two_jobs, 2000000) {
  const std::vector<BurstSweepCase> cases = {
      {BurstJobKind::kMmse, 2, 2, 4, 6, 8, 40, true},
      {BurstJobKind::kMmse, 8, 8, 8, 6, 6, 200, true},
      {BurstJobKind::kIrc, 4, 2, 6, 6, 8, 133, true},
      {BurstJobKind::kIrc, 8, 4, 2, 6, 6, 20, true},
      {BurstJobKind::kInterp, 4, 4, 8, 6, 8, 190, true},
      {BurstJobKind::kInterp, 1, 1, 6, 8, 10, 250, true},
  };
  sweep_write_bursts(env, cases);
}

}  // namespace tb

// ENABLE cleared shortly before a job slot frees holds the queued descriptor

namespace tb {

TB_TEST(enable_clear_before_post, 8000000) {
  // Four jobs that fill every slot, the first of them short, and one queued behind
  std::vector<JobSpec> specs;
  specs.push_back(job_shape(2, 2, 4, 14, static_cast<int>(env.rng.below(kNumPrb - 4)), 4));
  specs.front().irq = true;
  for (int count = 0; count < 4; ++count) {
    specs.push_back(long_spec(env));
  }

  struct Outcome {
    uint64_t post = 0;
    uint32_t status = 0;
  };
  // clear_at < 0 runs the probe, which keeps ENABLE set
  auto scenario = [&specs](int64_t clear_at, Outcome& out) {
    return [&specs, clear_at, &out](Env& run) {
      run.write(kRegIrqEnable, kIrqDone);
      run.write(kRegCtrl, kCtrlEnable);
      for (const JobSpec& spec : specs) {
        run.push(add_placed(run, spec));
      }
      wait_status(
          run, [](uint32_t status) { return status_jobs_active(status) == kMaxJobsActive; },
          kTimeout, "four started jobs");
      IrqWatch watch(run);
      if (clear_at >= 0) {
        write_at(run, static_cast<uint64_t>(clear_at), kRegCtrl, 0);
      }
      out.post = watch.wait(kTimeout, "record of the first job");
      if (clear_at >= 0) {
        out.status = wait_status(
            run, [](uint32_t status) { return status_cmpl_level(status) >= kMaxJobsActive; },
            kTimeout * 4, "records of the four started jobs");
        run.write(kRegCtrl, kCtrlEnable);
      }
      run.wait_all(kTimeout * 4, "every job");
    };
  };

  Outcome probe;
  if (!replay(env, "probe with ENABLE kept set", scenario(-1, probe))) {
    return;
  }
  env.log.info(fmt("the first record is posted at the edge of cycle %llu",
                   static_cast<unsigned long long>(probe.post)));

  // The queued descriptor must not start once ENABLE is clear
  for (const int lead : {1, 2, 3, 4, 5, 8, 16, 200}) {
    Outcome out;
    const uint64_t at = probe.post - static_cast<uint64_t>(lead);
    replay(env, fmt("ENABLE cleared %d cycles before the first record", lead),
           scenario(static_cast<int64_t>(at), out));
    if (out.post != probe.post || out.status != status_word(1, 0, kMaxJobsActive)) {
      env.log.error(fmt("ENABLE cleared %d cycles before the first record: record at %llu, "
                        "STATUS 0x%08x once the started jobs posted, expected 0x%08x",
                        lead, static_cast<unsigned long long>(out.post), out.status,
                        status_word(1, 0, kMaxJobsActive)));
    }
  }
}

}  // namespace tb
