// Top-level tests of corner channels, errors in a slot job and random job mixes

#include <map>
#include <memory>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;
constexpr uint32_t kWindowMask = 0xFF000000u;

int tasks_of(const JobSpec& spec) { return spec.prb_count * (spec.two_occ ? 2 : 1); }

// Place, add and push one job, keeping a free entry for the next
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

int random_qm(Env& env) { return 2 * static_cast<int>(env.rng.range(1, 4)); }

int random_start(Env& env, int count) {
  return static_cast<int>(env.rng.below(static_cast<uint64_t>(kNumPrb - count + 1)));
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
  auto reads = std::make_shared<std::map<uint32_t, int>>();
  auto error_cycle = std::make_shared<uint64_t>(0);
  env.axi.on_read_request = [reads, error_cycle](uint8_t, uint32_t addr, int, uint64_t) {
    if (*error_cycle == 0) {
      ++(*reads)[addr & kWindowMask];
    }
  };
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
  wait_for(env, [&env]() { return !env.axi.error_events.empty(); }, 250000, "the error response");
  *error_cycle = env.cycle();
  const uint32_t status = env.read(kRegStatus);
  int behind_reads = 0;
  for (const int job : behind) {
    behind_reads += (*reads)[env.jobs[job].spec.h_base & kWindowMask];
  }
  env.log.info(fmt("error response at cycle %llu, STATUS 0x%08x, %d read bursts of the jobs "
                   "behind issued",
                   static_cast<unsigned long long>(*error_cycle), status, behind_reads));
  if (status_jobs_active(status) < 2) {
    env.log.error("no job was started behind the slot job when the error came");
  }
  if (site == SlotError::kLastSinrWrite && behind_reads == 0) {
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
    spec.qm = random_qm(env);
    spec.s = static_cast<int>(env.rng.range(1, 14));
    spec.two_occ = spec.s > 1 && env.rng.chance(0.5);
    spec.split = spec.two_occ ? static_cast<int>(env.rng.range(1, spec.s - 1)) : 0;
    const double size = env.rng.uniform();
    spec.prb_count = static_cast<int>(size < 0.7   ? env.rng.range(1, 6)
                                      : size < 0.9 ? env.rng.range(7, 20)
                                                   : env.rng.range(21, 40));
    spec.prb_start = random_start(env, spec.prb_count);
    spec.snr_db = static_cast<double>(env.rng.range(0, 30));
    spec.zero_noise = env.rng.chance(0.1);
    spec.level_shift = static_cast<int>(env.rng.below(6));
    const double channel = env.rng.uniform();
    spec.channel = channel < 0.7   ? Channel::kRayleigh
                   : channel < 0.9 ? Channel::kCorrelated
                                   : Channel::kEqualColumns;
    specs.push_back(spec);
  }
  for (size_t index = specs.size() - 1; index > 0; --index) {
    std::swap(specs[index], specs[env.rng.below(index + 1)]);
  }
  run_job_list(env, specs, "random job mix");
}


// One short job of every shape, back to back

TB_TEST(shapes_all, 20000000) {
  std::vector<JobSpec> specs;
  for (int m = 1; m <= 8; ++m) {
    for (int n = 1; n <= m; ++n) {
      const int symbols = static_cast<int>(env.rng.range(1, 2));
      const int count = static_cast<int>(env.rng.range(1, 2));
      const int split = symbols == 2 && env.rng.chance(0.5) ? 1 : 0;
      JobSpec spec = job_shape(m, n, random_qm(env), symbols, random_start(env, count), count,
                               split);
      spec.snr_db = static_cast<double>(env.rng.range(5, 30));
      spec.level_shift = static_cast<int>(env.rng.below(4));
      specs.push_back(spec);
    }
  }
  env.log.info(fmt("%zu shapes, M from 1 to 8 and N from 1 to M", specs.size()));
  run_job_list(env, specs, "every shape");
}

}  // namespace tb
