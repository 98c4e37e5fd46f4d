// Top-level tests of corner channels, errors in a slot job and random job mixes

#include <algorithm>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;

int tasks_of(const JobSpec& spec) { return spec.prb_count * (spec.two_occ ? 2 : 1); }

// Draw everything but the shape of a job of the random mix
void draw_mix_job(Env& env, JobSpec& spec) {
  spec.qm = random_qm(env);
  spec.s = static_cast<int>(env.rng.range(1, 14));
  spec.two_occ = spec.s > 1 && env.rng.chance(0.5);
  spec.split = spec.two_occ ? static_cast<int>(env.rng.range(1, spec.s - 1)) : 0;
  spec.prb_count = random_prb_count(env);
  spec.prb_start = random_start(env, spec.prb_count);
  spec.snr_db = static_cast<double>(env.rng.range(0, 30));
  spec.zero_noise = env.rng.chance(0.1);
  spec.level_shift = static_cast<int>(env.rng.below(6));
  const double channel = env.rng.uniform();
  spec.channel = channel < 0.7   ? Channel::kRayleigh
                 : channel < 0.9 ? Channel::kCorrelated
                                 : Channel::kEqualColumns;
}

}  // namespace

// Jobs whose only task is singular: all-zero H and zero noise

TB_TEST(corner_singular_task, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  const std::vector<std::pair<int, int>> shapes = {{1, 1}, {2, 2}, {3, 2}, {4, 4}, {8, 8}, {8, 1}};
  std::vector<int> singular;
  for (const auto& dims : shapes) {
    JobSpec spec = job_shape(dims.first, dims.second, random_qm(env),
                             static_cast<int>(env.rng.range(1, 14)), random_start(env, 1), 1);
    spec.channel = Channel::kZeroH;
    spec.zero_noise = true;
    singular.push_back(push_job(env, spec));

    // A normal job of the same shape follows each singular one
    JobSpec normal = spec;
    normal.channel = Channel::kRayleigh;
    normal.zero_noise = false;
    normal.snr_db = 25;
    normal.prb_count = 2;
    normal.prb_start = random_start(env, 2);
    push_job(env, normal);
  }
  for (const int job : singular) {
    if (env.jobs[job].expected.singular_count != 1) {
      env.log.error(fmt("the model finds %u singular tasks in %s, expected 1",
                        env.jobs[job].expected.singular_count,
                        env.jobs[job].spec.describe().c_str()));
    }
  }
  env.wait_all(kTimeout * shapes.size() * 2, "singular jobs");
  env.report_decode();
}

// Noise variance programmed as zero on random channels

TB_TEST(corner_zero_noise, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  const std::vector<std::pair<int, int>> shapes = {{1, 1}, {2, 2}, {3, 3}, {4, 4},
                                                   {8, 8}, {8, 2}, {5, 4}, {6, 1}};
  std::vector<int> jobs;
  for (const auto& dims : shapes) {
    const int s = static_cast<int>(env.rng.range(2, 14));
    const int split = env.rng.chance(0.5) ? static_cast<int>(env.rng.range(1, s - 1)) : 0;
    const int count = static_cast<int>(env.rng.range(1, 4));
    JobSpec spec = job_shape(dims.first, dims.second, random_qm(env), s,
                             random_start(env, count), count, split);
    spec.channel = env.rng.chance(0.5) ? Channel::kRayleigh : Channel::kCorrelated;
    spec.zero_noise = true;
    spec.snr_db = 30;
    spec.level_shift = static_cast<int>(env.rng.below(8));
    jobs.push_back(push_job(env, spec));
  }
  for (const int job : jobs) {
    const Job& entry = env.jobs[job];
    if (entry.expected.floored_count != tasks_of(entry.spec)) {
      env.log.error(fmt("the model floors %u of %d tasks of %s with zero noise",
                        entry.expected.floored_count, tasks_of(entry.spec),
                        entry.spec.describe().c_str()));
    }
  }
  env.wait_all(kTimeout * shapes.size(), "zero-noise jobs");
  env.report_decode();
}

// One-PRB jobs, each followed by a change of the layer count

TB_TEST(corner_one_prb_layers, 4000000) {
  const std::vector<std::pair<int, int>> shapes = {{8, 8}, {8, 3}, {8, 1}, {8, 6}, {4, 4},
                                                   {4, 1}, {3, 3}, {3, 2}, {2, 2}, {2, 1},
                                                   {1, 1}, {7, 5}, {8, 8}};
  std::vector<JobSpec> specs;
  for (const auto& dims : shapes) {
    const int s = env.rng.chance(0.5) ? 1 : static_cast<int>(env.rng.range(2, 14));
    const int split = s > 1 && env.rng.chance(0.5) ? static_cast<int>(env.rng.range(1, s - 1)) : 0;
    JobSpec spec =
        job_shape(dims.first, dims.second, random_qm(env), s, random_start(env, 1), 1, split);
    spec.snr_db = static_cast<double>(env.rng.range(10, 30));
    specs.push_back(spec);
  }
  run_job_list(env, specs, "one-PRB jobs with layer changes");
}

// AXI errors in a slot job with jobs behind it

namespace {

enum class SlotError { kHRead, kLlrWrite, kLastSinrWrite };

void slot_error_case(Env& env, SlotError site) {
  ReadsUntilError reads(env);
  env.write(kRegCtrl, kCtrlEnable);

  JobSpec victim = job_shape(8, 8, 8, 12, 0, kNumPrb, 6);
  victim.snr_db = 25;
  place(victim, env.next_window(), env.rng);
  const uint32_t middle = kNumPrb / 2;
  ErrorRange range{};
  switch (site) {
    case SlotError::kHRead: {
      const uint32_t addr = victim.h_base + middle * victim.h_prb_stride + victim.h_occ_stride + 64;
      range = ErrorRange{addr, addr, kRespSlverr, true, false};
      break;
    }
    case SlotError::kLlrWrite: {
      const uint32_t addr =
          victim.llr_base + 5 * victim.llr_sym_stride + middle * victim.llr_prb_stride + 100;
      range = ErrorRange{addr, addr, kRespDecerr, false, true};
      break;
    }
    case SlotError::kLastSinrWrite: {
      const uint32_t addr = victim.sinr_base + (kNumPrb - 1) * victim.sinr_prb_stride + 16;
      range = ErrorRange{addr, addr, kRespSlverr, false, true};
      break;
    }
  }
  env.axi.add_error(range);
  const int first = env.add_job(victim);
  env.expect_killed(first, range.reads ? oyx::kStatusAxiReadError : oyx::kStatusAxiWriteError);
  env.push(first);

  std::vector<int> behind;
  for (const JobSpec& spec : {job_shape(4, 2, 6, 12, 10, 5, 4), job_shape(2, 2, 4, 14, 200, 4),
                              job_shape(3, 3, 2, 5, 100, 3)}) {
    behind.push_back(push_job(env, spec));
  }
  const uint32_t status = reads.wait(behind);
  if (status_jobs_active(status) < 2) {
    env.log.error("no job was started behind the slot job when the error came");
  }
  if (site == SlotError::kLastSinrWrite && reads.behind_reads() == 0) {
    env.log.error("the job behind had no read in flight when the error came");
  }
  env.wait_all(kTimeout * 4, "slot job and the jobs behind");
  env.axi.clear_errors();
  run_job_list(env, {job_shape(8, 8, 6, 12, 130, 3, 6)}, "job after the error");
}

}  // namespace

TB_TEST(err_slot_8x8_read, 4000000) { slot_error_case(env, SlotError::kHRead); }

TB_TEST(err_slot_8x8_write, 4000000) { slot_error_case(env, SlotError::kLlrWrite); }

TB_TEST(err_slot_8x8_last_write, 4000000) { slot_error_case(env, SlotError::kLastSinrWrite); }

// Random back-to-back mix of shapes, ranges and noise

TB_TEST(mix_random_jobs, 20000000) {
  std::vector<JobSpec> specs;
  for (int count = 0; count < 20; ++count) {
    JobSpec spec;
    const int squares[4] = {2, 3, 4, 8};
    spec.m = count < 4 ? squares[count] : static_cast<int>(env.rng.range(1, 8));
    spec.n = count < 4 ? spec.m : static_cast<int>(env.rng.range(1, spec.m));
    draw_mix_job(env, spec);
    specs.push_back(spec);
  }
  env.rng.shuffle(specs);
  run_job_list(env, specs, "random job mix");
}

// Random mix with one AXI error, abort, soft reset or reset at a random point

namespace {

enum class Upset { kReadError, kWriteError, kAbort, kSoftReset, kReset };

const char* upset_name(Upset upset) {
  switch (upset) {
    case Upset::kReadError:
      return "read error";
    case Upset::kWriteError:
      return "write error";
    case Upset::kAbort:
      return "abort";
    case Upset::kSoftReset:
      return "soft reset";
    default:
      return "reset";
  }
}

// Put an error response on one random input item of a job
ErrorRange random_read_error(Env& env, const JobSpec& spec) {
  const uint32_t prb = static_cast<uint32_t>(spec.prb_start + env.rng.below(spec.prb_count));
  uint32_t addr = 0;
  switch (env.rng.below(3)) {
    case 0: {
      const uint32_t occ = static_cast<uint32_t>(env.rng.below(spec.two_occ ? 2 : 1));
      const uint32_t bytes = static_cast<uint32_t>(spec.m * spec.n * 4);
      addr = spec.h_base + prb * spec.h_prb_stride + occ * spec.h_occ_stride +
             32 * static_cast<uint32_t>(env.rng.below((bytes + 31) / 32));
      break;
    }
    case 1:
      addr = spec.noise_base + prb * spec.noise_prb_stride;
      if (spec.irc) {
        addr += 32 * static_cast<uint32_t>(env.rng.below((covariance_bytes(spec.m) + 31) / 32));
      }
      break;
    default: {
      const uint32_t sym = static_cast<uint32_t>(env.rng.below(spec.s));
      const uint32_t bytes = static_cast<uint32_t>(kRePerPrb * iq_pitch(spec.m) * 4);
      addr = spec.iq_base + sym * spec.iq_sym_stride + prb * spec.iq_prb_stride +
             32 * static_cast<uint32_t>(env.rng.below(bytes / 32));
      break;
    }
  }
  const uint8_t resp = env.rng.chance(0.5) ? kRespSlverr : kRespDecerr;
  return ErrorRange{addr, addr, resp, true, false};
}

// Put an error response on one random byte of an LLR block or SINR report of a job
ErrorRange random_write_error(Env& env, const JobSpec& spec) {
  const uint32_t prb = static_cast<uint32_t>(spec.prb_start + env.rng.below(spec.prb_count));
  uint32_t addr = 0;
  if (env.rng.chance(0.8)) {
    const uint32_t sym = static_cast<uint32_t>(env.rng.below(spec.s));
    addr = spec.llr_base + sym * spec.llr_sym_stride + prb * spec.llr_prb_stride +
           static_cast<uint32_t>(env.rng.below(llr_block_bytes(spec)));
  } else {
    const uint32_t occ = static_cast<uint32_t>(env.rng.below(spec.two_occ ? 2 : 1));
    addr = spec.sinr_base + prb * spec.sinr_prb_stride + 16 * occ +
           static_cast<uint32_t>(env.rng.below(2 * spec.n));
  }
  const uint8_t resp = env.rng.chance(0.5) ? kRespSlverr : kRespDecerr;
  return ErrorRange{addr, addr, resp, false, true};
}

// Jobs that ABORT or SOFT_RESET may or may not reach, in push order
struct KillWindow {
  std::vector<int> started;
  std::vector<int> queued;
  int posted_between = 0;
};

// Write ABORT or SOFT_RESET between two STATUS reads. A job started at the
// first read is killed unless it posts before the write, and with ENABLE kept
// a queued job is killed if it starts before the write, so those jobs accept
// both statuses and the order checks below bound them.
KillWindow kill_now(Env& env, bool soft_reset, bool keep_enable,
                    const std::vector<int>& order) {
  if (!keep_enable) {
    env.write(kRegCtrl, 0);
  }
  const uint32_t before = env.read(kRegStatus);
  const uint32_t command = soft_reset ? kCtrlSoftReset : kCtrlAbort;
  env.write(kRegCtrl, command | (keep_enable ? kCtrlEnable : 0));
  const uint32_t after = env.read(kRegStatus);

  const int posted = status_cmpl_level(before);
  const int active = status_jobs_active(before);
  const int kill_status = soft_reset ? oyx::kStatusSoftReset : oyx::kStatusAborted;
  const int queue_status = soft_reset ? oyx::kStatusFlushed : oyx::kStatusOk;
  KillWindow window;
  window.posted_between = status_cmpl_level(after) - posted;
  for (size_t position = static_cast<size_t>(posted); position < order.size(); ++position) {
    const int job = order[position];
    const bool started = static_cast<int>(position) < posted + active;
    const bool in_transit = !started && position == static_cast<size_t>(posted + active) &&
                            status_desc_level(before) + active + posted <
                                static_cast<int>(order.size());
    if (started) {
      env.expect_either(job, kill_status, oyx::kStatusOk);
      window.started.push_back(job);
    } else if (keep_enable || in_transit) {
      env.expect_either(job, queue_status, kill_status);
      window.queued.push_back(job);
    } else {
      env.expect_either(job, queue_status, -1);
    }
  }
  env.log.info(fmt("%s with ENABLE %s: STATUS 0x%08x before and 0x%08x after, %zu jobs started",
                   soft_reset ? "SOFT_RESET" : "ABORT", keep_enable ? "kept" : "cleared", before,
                   after, window.started.size()));
  return window;
}

// Jobs that escaped the kill come first among the started ones, and jobs that
// met it come first among the queued ones
void check_kill_window(Env& env, const KillWindow& window, bool soft_reset) {
  const int kill_status = soft_reset ? oyx::kStatusSoftReset : oyx::kStatusAborted;
  int escaped = 0;
  bool killed_seen = false;
  for (const int job : window.started) {
    const bool killed = env.jobs[job].expected_status == kill_status;
    if (!killed && killed_seen) {
      env.log.error(fmt("job %s escaped the kill behind a killed job",
                        env.jobs[job].spec.describe().c_str()));
    }
    killed_seen = killed_seen || killed;
    escaped += killed ? 0 : 1;
  }
  if (escaped > window.posted_between) {
    env.log.error(fmt("%d started jobs escaped the kill, but only %d records were posted "
                      "around it",
                      escaped, window.posted_between));
  }
  int caught = 0;
  bool spared_seen = false;
  for (const int job : window.queued) {
    const bool killed = env.jobs[job].expected_status == kill_status;
    if (killed && spared_seen) {
      env.log.error(fmt("queued job %s was killed behind a job that was not",
                        env.jobs[job].spec.describe().c_str()));
    }
    spared_seen = spared_seen || !killed;
    caught += killed ? 1 : 0;
  }
  if (caught + static_cast<int>(window.started.size()) - escaped > kMaxJobsActive) {
    env.log.error(fmt("%d queued jobs were killed with %zu started, more than %d can be active",
                      caught, window.started.size(), kMaxJobsActive));
  }
  env.log.info(fmt("kill: %d started jobs escaped it, %d queued jobs met it", escaped, caught));
}

// Turn a drawn job into an IRC job with a share of the mix
void draw_kind(Env& env, JobSpec& spec, double irc_share) {
  if (irc_share <= 0.0 || !env.rng.chance(irc_share)) {
    return;
  }
  random_irc(spec, env.rng);
  spec.zero_noise = false;
  if (spec.occasion1_gain_db > 0.0) {
    spec.level_shift = std::max(spec.level_shift, 1);
  }
}

// Draw the shape of a job of the recovery mix, M above 8 with a share of the mix
void draw_recovery_shape(Env& env, JobSpec& spec, double wide_share) {
  if (wide_share > 0.0 && env.rng.chance(wide_share)) {
    spec.m = static_cast<int>(env.rng.range(9, kBuildMaxM));
    spec.n = static_cast<int>(env.rng.range(1, 8));
    return;
  }
  spec.m = static_cast<int>(env.rng.range(1, 8));
  spec.n = static_cast<int>(env.rng.range(1, spec.m));
}

// Give a drawn job INTERP with a share of the mix
void draw_interp_kind(Env& env, JobSpec& spec, double interp_share) {
  if (interp_share > 0.0 && env.rng.chance(interp_share)) {
    draw_interp(env, spec);
  }
}

}  // namespace

void random_recovery(Env& env, double irc_share, double interp_share, double wide_share) {
  env.write(kRegCtrl, kCtrlEnable);

  // Draw and place the mix
  const int count = static_cast<int>(env.rng.range(6, 12));
  std::vector<JobSpec> specs;
  for (int index = 0; index < count; ++index) {
    JobSpec spec;
    draw_recovery_shape(env, spec, wide_share);
    draw_mix_job(env, spec);
    draw_kind(env, spec, spec.m > kBuildIrcMaxM ? 0.0 : irc_share);
    draw_interp_kind(env, spec, interp_share);
    place(spec, env.next_window(), env.rng);
    specs.push_back(spec);
  }

  // Choose the upset and its place
  const Upset upset = static_cast<Upset>(env.rng.below(5));
  const bool bus_error = upset == Upset::kReadError || upset == Upset::kWriteError;
  const int target = static_cast<int>(env.rng.below(count - 1));
  const bool keep_enable = env.rng.chance(0.5);
  ErrorRange error{};
  if (upset == Upset::kReadError) {
    error = random_read_error(env, specs[target]);
  } else if (upset == Upset::kWriteError) {
    error = random_write_error(env, specs[target]);
  }
  if (bus_error) {
    env.axi.add_error(error);
    env.log.info(fmt("%s %s at 0x%08x in job %d of %d (%s)",
                     error.resp == kRespSlverr ? "SLVERR" : "DECERR", upset_name(upset),
                     error.low, target, count, specs[target].describe().c_str()));
  }

  // Add every job, so that the kill point can be drawn over the whole mix
  std::vector<int> jobs;
  uint64_t bytes = 0;
  for (const JobSpec& spec : specs) {
    jobs.push_back(env.add_job(spec));
    bytes += env.jobs[jobs.back()].bytes.size();
  }
  if (bus_error) {
    env.expect_killed(jobs[target], upset == Upset::kReadError ? oyx::kStatusAxiReadError
                                                               : oyx::kStatusAxiWriteError);
  }
  const uint64_t trigger = env.rng.below(bytes / kBeatBytes + 1);
  if (!bus_error) {
    env.log.info(fmt("%s after %llu write beats of about %llu%s", upset_name(upset),
                     static_cast<unsigned long long>(trigger),
                     static_cast<unsigned long long>(bytes / kBeatBytes),
                     upset == Upset::kReset ? ""
                     : keep_enable          ? ", ENABLE kept"
                                            : ", ENABLE cleared"));
  }

  // Push back to back, keeping the queue topped up, and fire the kill on its beat
  bool fired = bus_error;
  KillWindow window;
  std::vector<int> pushed;
  size_t next = 0;
  while (next < jobs.size() || !fired) {
    if (!fired && !pushed.empty() &&
        (env.axi.stats.write_beats >= trigger || (next == jobs.size() && env.pending() == 0))) {
      fired = true;
      if (upset == Upset::kReset) {
        env.log.info(fmt("reset with %d descriptors due", env.pending()));
        pulse_reset(env, static_cast<int>(env.rng.range(1, 5)));
        env.write(kRegCtrl, kCtrlEnable);
        continue;
      }
      const bool soft_reset = upset == Upset::kSoftReset;
      std::vector<int> order;
      for (const int job : pushed) {
        if (!env.jobs[job].popped) {
          order.push_back(job);
        }
      }
      window = kill_now(env, soft_reset, keep_enable, order);
      if (soft_reset) {
        env.wait_all(kTimeout * count, "records of the soft reset");
        wait_soft_reset_done(env);
      }
      env.write(kRegCtrl, kCtrlEnable);
      continue;
    }
    if (next < jobs.size() && env.pending() < kQueueEntries - 1) {
      env.log.info(fmt("push %s", env.jobs[jobs[next]].spec.describe().c_str()));
      env.push(jobs[next]);
      pushed.push_back(jobs[next]);
      ++next;
    } else {
      env.poll();
    }
  }
  env.wait_all(kTimeout * count, "random mix with an upset");
  if (upset == Upset::kAbort || upset == Upset::kSoftReset) {
    check_kill_window(env, window, upset == Upset::kSoftReset);
  }
  env.axi.clear_errors();

  // A clean random job after the upset
  JobSpec last;
  draw_recovery_shape(env, last, wide_share);
  draw_mix_job(env, last);
  draw_kind(env, last, last.m > kBuildIrcMaxM ? 0.0 : irc_share);
  draw_interp_kind(env, last, interp_share);
  run_job_list(env, {last}, "job after the upset");
}

TB_TEST(mix_random_recovery, 20000000) { random_recovery(env, 0.0); }

TB_TEST(mix_random_recovery_irc, 20000000) { random_recovery(env, 0.6); }

// One short job of every shape, back to back

TB_TEST(shapes_all, 20000000) {
  std::vector<JobSpec> specs;
  for (int m = 1; m <= 8; ++m) {
    for (int n = 1; n <= m; ++n) {
      JobSpec spec = short_job(env, m, n);
      spec.snr_db = static_cast<double>(env.rng.range(5, 30));
      spec.level_shift = static_cast<int>(env.rng.below(4));
      specs.push_back(spec);
    }
  }
  env.log.info(fmt("%zu shapes, M from 1 to 8 and N from 1 to M", specs.size()));
  run_job_list(env, specs, "every shape");
}

}  // namespace tb
