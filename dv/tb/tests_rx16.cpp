// Top-level tests of the 16-antenna build

#include <algorithm>
#include <fstream>
#include <map>
#include <sstream>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;
constexpr int kLargestM = 16;
constexpr int kIqReBytes = 64;

bool on_stand_in(const Env& env) { return std::string(env.dut_kind()) == "model"; }

// Check CONFIG, and stop a test that needs M above 8 on the 8-antenna build
void require_rx16(Env& env) {
  check_build(env);
  if (kBuildMaxM < kLargestM) {
    env.log.error("this test needs the 16-antenna build (RX16=1)");
    throw TestAbort();
  }
}

// Every shape of the build, M-major
std::vector<std::pair<int, int>> every_shape(int max_m) {
  std::vector<std::pair<int, int>> shapes;
  for (int m = 1; m <= max_m; ++m) {
    for (int n = 1; n <= std::min(m, 8); ++n) {
      shapes.emplace_back(m, n);
    }
  }
  return shapes;
}

// Settings that the shape tests rotate through: modulation, symbols,
// occasions, INTERP and the end of the carrier that the PRB range touches
struct ShapeSetting {
  int qm;
  int s;
  bool two_occ;
  bool interp;
  bool at_end;
};

const ShapeSetting kShapeSettings[8] = {
    {2, 1, false, false, false}, {4, 12, true, false, true},  {6, 14, true, true, false},
    {8, 12, false, false, true}, {2, 14, true, false, true},  {4, 1, false, false, false},
    {6, 12, true, true, true},   {8, 14, false, false, false},
};

JobSpec shape_job(Env& env, int m, int n, const ShapeSetting& setting) {
  const int count = static_cast<int>(env.rng.range(1, 3));
  const int start = setting.at_end ? kNumPrb - count : 0;
  JobSpec spec = job_shape(m, n, setting.qm, setting.s, start, count);
  if (setting.two_occ) {
    spec.two_occ = true;
    spec.split = static_cast<int>(env.rng.range(1, setting.s - 1));
  }
  if (setting.interp) {
    draw_interp(env, spec);
  }
  spec.snr_db = static_cast<double>(env.rng.range(15, 30));
  spec.level_shift = static_cast<int>(env.rng.below(4));
  spec.channel = env.rng.chance(0.3) ? Channel::kCorrelated : Channel::kRayleigh;
  return spec;
}

// Every N at each M of a range, each shape with one of the rotating settings
void run_wide_shapes(Env& env, int m_low, int m_high) {
  require_rx16(env);
  std::vector<JobSpec> specs;
  for (int m = m_low; m <= m_high; ++m) {
    for (int n = 1; n <= 8; ++n) {
      specs.push_back(shape_job(env, m, n, kShapeSettings[(m + n) % 8]));
    }
  }
  env.log.info(fmt("%zu jobs, M from %d to %d and N from 1 to 8", specs.size(), m_low, m_high));
  run_job_list(env, specs, fmt("shapes at M %d to %d", m_low, m_high));
}

}  // namespace

// Build setting and CONFIG

TB_TEST(rx16_config, 20000) {
  env.log.info(fmt("reading CONFIG on the %d-antenna build", kBuildMaxM));
  const uint32_t expected = kBuildMaxM == kLargestM ? 0x00000810u : 0x00000808u;
  if (kConfigValue != expected) {
    env.log.error(fmt("the harness expects CONFIG 0x%08x, the build gives 0x%08x", kConfigValue,
                      expected));
  }
  env.expect_reg(kRegConfig, expected, "CONFIG");
  const uint32_t config = env.read(kRegConfig);
  env.log.info(fmt("CONFIG 0x%08x: MAX_M %u, MAX_N %u", config,
                   OYX_FIELD_GET(OYX_CONFIG_MAX_M, config), OYX_FIELD_GET(OYX_CONFIG_MAX_N, config)));
  env.write(kRegConfig, ~expected);
  env.expect_reg(kRegConfig, expected, "CONFIG after a write");
  env.expect_reg(kRegVersion, kVersionValue, "VERSION");
}

// Shapes with M from 9 to 16

TB_TEST(rx16_shapes_m9_12, 20000000) { run_wide_shapes(env, 9, 12); }

TB_TEST(rx16_shapes_m13_16, 20000000) { run_wide_shapes(env, 13, 16); }

// Back-to-back mix of every shape of the build

TB_TEST(rx16_mix_every_shape, 60000000) {
  require_rx16(env);
  std::vector<JobSpec> specs;
  for (const auto& shape : every_shape(kBuildMaxM)) {
    const int s = static_cast<int>(env.rng.range(1, 14));
    const int count = static_cast<int>(env.rng.range(1, 3));
    JobSpec spec = job_shape(shape.first, shape.second, random_qm(env), s,
                             random_start(env, count), count, random_split(env, s));
    if (s > 1 && env.rng.chance(0.4)) {
      draw_interp(env, spec);
    }
    spec.snr_db = static_cast<double>(env.rng.range(0, 30));
    spec.level_shift = static_cast<int>(env.rng.below(6));
    spec.zero_noise = env.rng.chance(0.05);
    spec.channel = env.rng.chance(0.2) ? Channel::kCorrelated : Channel::kRayleigh;
    specs.push_back(spec);
  }
  env.rng.shuffle(specs);
  const int interp = static_cast<int>(
      std::count_if(specs.begin(), specs.end(), [](const JobSpec& spec) { return spec.interp; }));
  env.log.info(fmt("%zu shapes from 1x1 to 16x8 in random order, %d with INTERP", specs.size(),
                   interp));
  run_job_list(env, specs, "every shape");
}

// One-PRB 16x8 jobs, each followed by a small square job

TB_TEST(rx16_b2b_one_prb_16x8, 8000000) {
  require_rx16(env);
  std::vector<JobSpec> specs;
  for (const int square : {1, 2, 3, 4, 8}) {
    for (const int s : {1, 12}) {
      JobSpec wide = job_shape(16, 8, random_qm(env), s, random_start(env, 1), 1,
                               s > 1 ? 6 : 0);
      if (s > 1 && env.rng.chance(0.5)) {
        draw_interp(env, wide);
      }
      wide.snr_db = 25;
      JobSpec small = job_shape(square, square, random_qm(env), s, random_start(env, 1), 1,
                                s > 1 ? static_cast<int>(env.rng.range(1, s - 1)) : 0);
      small.snr_db = 25;
      specs.push_back(wide);
      specs.push_back(small);
    }
  }
  env.log.info("one-PRB 16x8 jobs followed by 1x1, 2x2, 3x3, 4x4 and 8x8, S = 1 and 12");
  run_job_list(env, specs, "one-PRB 16x8 jobs and small squares");
}

// Descriptor checks of both builds

namespace {

struct DescCase {
  const char* rule;
  int m;
  int n;
  bool irc;
};

// Validity by the descriptor table of the interface specification
bool spec_valid(const DescCase& desc) {
  const int m = desc.m == 0 ? kLargestM : desc.m;
  if (desc.m < 0 || m > kBuildMaxM) {
    return false;
  }
  if (desc.n < 1 || desc.n > std::min(m, 8)) {
    return false;
  }
  return !(desc.irc && m > kBuildIrcMaxM);
}

}  // namespace

TB_TEST(rx16_descriptors, 8000000) {
  check_build(env);
  const std::vector<DescCase> cases = {
      {"M = 0 (16 antennas)", 0, 8, false},
      {"M = 0 with one layer", 0, 1, false},
      {"M = 9", 9, 2, false},
      {"M = 15", 15, 7, false},
      {"N = 9 with M = 16", 16, 9, false},
      {"N = 9 with M = 12", 12, 9, false},
      {"N = 9 with M = 8", 8, 9, false},
      {"N = 15 with M = 16", 16, 15, false},
      {"N = 0 with M = 16", 16, 0, false},
      {"N = 3 above M = 2", 2, 3, false},
      {"N = 8 above M = 7", 7, 8, false},
      {"N = 2 above M = 1", 1, 2, false},
      {"IRC with M = 9", 9, 4, true},
      {"IRC with M = 16", 16, 8, true},
      {"IRC with M = 12", 12, 1, true},
      {"IRC with M = 8", 8, 8, true},
  };

  env.write(kRegCtrl, kCtrlEnable);
  int disagree = 0;
  for (const DescCase& desc : cases) {
    JobSpec spec = job_shape(desc.m == 0 ? kLargestM : desc.m, std::clamp(desc.n, 1, 8),
                             random_qm(env), 12, random_start(env, 2), 2, 5);
    spec.snr_db = 25;
    if (desc.irc) {
      random_irc(spec, env.rng);
    }
    const bool valid = spec_valid(desc);

    // Lay the job out for at most 8 layers, so that the window holds it
    place(spec, env.next_window(), env.rng);
    spec.n = desc.n;
    const int job = env.add_job(spec, valid);
    if (env.jobs[job].words[1] % 16 != static_cast<uint32_t>(desc.m % 16)) {
      env.log.error(fmt("%s: descriptor word 1 is 0x%08x", desc.rule, env.jobs[job].words[1]));
    }
    if (env.jobs[job].valid != valid) {
      ++disagree;
      env.log.error(fmt("%s on the %d-antenna build: the specification makes it %s, the model "
                        "%s it",
                        desc.rule, kBuildMaxM, valid ? "valid" : "invalid",
                        env.jobs[job].valid ? "accepts" : "refuses"));
    }
    env.jobs[job].expected_status = valid ? oyx::kStatusOk : oyx::kStatusInvalidDescriptor;
    env.log.info(fmt("%s: %s, expected %s", desc.rule, env.jobs[job].spec.describe().c_str(),
                     valid ? "OK" : "INVALID_DESCRIPTOR"));
    wait_queue_room(env, 2);
    env.push(job);

    // Push a clean job right behind each case
    const int m = env.rng.chance(0.5) ? kBuildMaxM : static_cast<int>(env.rng.range(1, 8));
    JobSpec next = job_shape(m, static_cast<int>(env.rng.range(1, std::min(m, 8))),
                             random_qm(env), 2, random_start(env, 1), 1, 1);
    next.snr_db = 25;
    push_job(env, next);
  }
  env.wait_all(kTimeout * cases.size(), "descriptor cases");
  if (disagree > 0) {
    env.log.error(fmt("%d descriptor cases where the model and the specification disagree",
                      disagree));
  }
}

// AXI errors, abort, soft reset and reset on a 16x8 job

namespace {

// A 16x8 slot job, with the middle PRB at which the errors are placed
JobSpec wide_victim(Env& env) {
  JobSpec spec = job_shape(16, 8, 8, 12, 0, kNumPrb, 6);
  spec.snr_db = 25;
  place(spec, env.next_window(), env.rng);
  return spec;
}

constexpr int kVictimMiddle = 135;

// About a quarter of the LLR beats of the slot job
constexpr uint64_t kKillWriteBeats = 20000;

enum class WideSite { kIqFirstBeat, kIqSecondBeat, kH, kLlr };

const char* site_name(WideSite site) {
  switch (site) {
    case WideSite::kIqFirstBeat:
      return "first beat of an IQ RE";
    case WideSite::kIqSecondBeat:
      return "second beat of an IQ RE";
    case WideSite::kH:
      return "H read";
    default:
      return "LLR write";
  }
}

// Error on one beat of a 16x8 job in mid-slot, a job of another shape behind it,
// then a clean 16x8 job
void wide_error(Env& env, WideSite site, uint8_t resp) {
  require_rx16(env);
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec victim = wide_victim(env);
  const uint32_t prb = kVictimMiddle + static_cast<uint32_t>(env.rng.below(4));
  const uint32_t sym = static_cast<uint32_t>(env.rng.below(12));
  const uint32_t re = static_cast<uint32_t>(env.rng.below(kRePerPrb));
  uint32_t addr = 0;
  bool read = true;
  switch (site) {
    case WideSite::kIqFirstBeat:
      addr = iq_item_addr(victim, static_cast<int>(prb), static_cast<int>(sym)) + re * kIqReBytes;
      break;
    case WideSite::kIqSecondBeat:
      addr = iq_item_addr(victim, static_cast<int>(prb), static_cast<int>(sym)) +
             re * kIqReBytes + kBeatBytes;
      break;
    case WideSite::kH:
      addr = random_beat(env, h_item_addr(victim, static_cast<int>(prb), 1), 16);
      break;
    case WideSite::kLlr:
      addr = victim.llr_base + sym * victim.llr_sym_stride + prb * victim.llr_prb_stride +
             static_cast<uint32_t>(env.rng.below(llr_block_bytes(victim)));
      read = false;
      break;
  }
  env.log.info(fmt("%s on the %s at 0x%08x, PRB %u symbol %u RE %u", resp_name(resp),
                   site_name(site), addr, prb, sym, re));
  env.axi.add_error(ErrorRange{addr, addr, resp, read, !read});
  const int first = env.add_job(victim);
  env.expect_killed(first, read ? oyx::kStatusAxiReadError : oyx::kStatusAxiWriteError);
  env.push(first);
  push_job(env, job_shape(12, 6, 6, 12, 100, 4, 5));
  env.wait_all(kTimeout * 4, "16x8 job with an error and the job behind");
  env.axi.clear_errors();

  // Check that FAIL_ADDR of a read starts a burst that holds the failing beat
  const uint32_t fail_addr = env.jobs[first].record[1];
  if (read && (fail_addr > addr || addr - fail_addr >= 256 * kBeatBytes || fail_addr % 32 != 0)) {
    env.log.error(fmt("FAIL_ADDR 0x%08x cannot start a burst that holds 0x%08x", fail_addr, addr));
  }
  env.log.info(fmt("FAIL_ADDR 0x%08x", fail_addr));
  run_job_list(env, {job_shape(16, 8, 6, 12, 130, 3, 6)}, "16x8 job after the error");
}

// Start a 16x8 slot job and wait for a quarter of its LLR writes, with a job queued behind
std::pair<int, int> start_wide_job(Env& env) {
  env.write(kRegCtrl, kCtrlEnable);
  const int victim = env.add_job(wide_victim(env));
  env.push(victim);
  wait_for(env, [&env]() { return env.axi.stats.write_beats >= kKillWriteBeats; }, kTimeout,
           "LLR writes of the 16x8 job");
  env.write(kRegCtrl, 0);
  JobSpec next = job_shape(16, 4, 4, 12, 200, 3, 6);
  next.snr_db = 25;
  const int queued = add_placed(env, next);
  env.push(queued);
  return {victim, queued};
}

}  // namespace

TB_TEST(rx16_err_iq_first_beat_slverr, 8000000) {
  wide_error(env, WideSite::kIqFirstBeat, kRespSlverr);
}

TB_TEST(rx16_err_iq_first_beat_decerr, 8000000) {
  wide_error(env, WideSite::kIqFirstBeat, kRespDecerr);
}

TB_TEST(rx16_err_iq_second_beat_slverr, 8000000) {
  wide_error(env, WideSite::kIqSecondBeat, kRespSlverr);
}

TB_TEST(rx16_err_iq_second_beat_decerr, 8000000) {
  wide_error(env, WideSite::kIqSecondBeat, kRespDecerr);
}

TB_TEST(rx16_err_h_slverr, 8000000) { wide_error(env, WideSite::kH, kRespSlverr); }

TB_TEST(rx16_err_h_decerr, 8000000) { wide_error(env, WideSite::kH, kRespDecerr); }

TB_TEST(rx16_err_llr_slverr, 8000000) { wide_error(env, WideSite::kLlr, kRespSlverr); }

TB_TEST(rx16_err_llr_decerr, 8000000) { wide_error(env, WideSite::kLlr, kRespDecerr); }

TB_TEST(rx16_abort_mid_slot, 8000000) {
  require_rx16(env);
  const auto [victim, queued] = start_wide_job(env);
  env.log.info("aborting the 16x8 job with a 16x4 job queued");
  env.write(kRegCtrl, kCtrlAbort);
  env.expect_killed(victim, oyx::kStatusAborted);
  env.wait_level(1, kTimeout, "aborted 16x8 job");
  env.pop_record();
  env.log.info("enabling; the queued job must run bit-exact");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kTimeout, "job after the abort");
  run_job_list(env, {job_shape(16, 8, 8, 1, 272, 1)}, "16x8 job after the abort");
}

TB_TEST(rx16_soft_reset_mid_slot, 8000000) {
  require_rx16(env);
  const auto [victim, queued] = start_wide_job(env);
  env.log.info("soft reset of the 16x8 job with a 16x4 job queued");
  soft_reset_started(env, {victim}, {queued});
}

TB_TEST(rx16_reset_mid_slot, 8000000) {
  require_rx16(env);
  env.write(kRegCtrl, kCtrlEnable);
  env.submit(wide_victim(env));
  wait_for(env, [&env]() { return env.axi.stats.write_beats >= kKillWriteBeats; }, kTimeout,
           "LLR writes of the 16x8 job");
  env.log.info("pulsing rst_ni in the middle of the 16x8 job");
  pulse_reset(env, 4);
  env.expect_reg(kRegStatus, 0, "STATUS in the first cycle after reset");
  env.expect_reg(kRegConfig, kConfigValue, "CONFIG after reset");
  run_job_list(env, {job_shape(16, 8, 4, 12, 20, 3, 6), job_shape(9, 3, 2, 14, 0, 2)},
               "jobs after reset");
}

// Random mix with 16-antenna jobs and one AXI error, abort, soft reset or reset

TB_TEST(rx16_mix_random_recovery, 20000000) {
  require_rx16(env);
  random_recovery(env, 0.3, 0.3, 0.6);
}

// IQ items whose 4 KB boundary falls between the two beats of an RE

namespace {

// Lay the IQ items of a job one to a 4 KB page, each crossing the page end
// after the first beat of RE `re`
void split_iq_items(JobSpec& spec, int re) {
  const uint32_t page = static_cast<uint32_t>(kPageBytes);
  const uint32_t crossing = static_cast<uint32_t>(re * kIqReBytes + kBeatBytes);
  spec.iq_sym_stride = page;
  spec.iq_prb_stride = page * kMaxSymbols;
  spec.iq_base = (spec.iq_base & ~(page - 1)) + page - crossing;
}

}  // namespace

TB_TEST(rx16_iq_4k_split, 8000000) {
  require_rx16(env);
  env.write(kRegCtrl, kCtrlEnable);
  int boundary_bursts = 0;
  env.axi.on_read_request = [&boundary_bursts](uint8_t id, uint32_t addr, int, uint64_t) {
    if (id == kArIdIq && addr % kPageBytes == 0) {
      ++boundary_bursts;
    }
  };

  env.log.info("clean 16x8 jobs, the 4 KB boundary after the first beat of RE 0, 5 and 11");
  std::vector<JobSpec> clean;
  for (const int re : {0, 5, 11}) {
    JobSpec spec = job_shape(16, 8, random_qm(env), 14, re, 2, 7);
    spec.snr_db = 25;
    place(spec, env.next_window(), env.rng);
    split_iq_items(spec, re);
    clean.push_back(spec);
  }
  run_job_list(env, clean, "16x8 jobs with split REs");
  if (boundary_bursts == 0) {
    env.log.error("no IQ read burst started at a 4 KB boundary");
  }
  env.log.info(fmt("%d IQ bursts started at a 4 KB boundary", boundary_bursts));

  env.log.info("DECERR on the beat just past the boundary, then SLVERR on the beat before it");
  for (const bool past : {true, false}) {
    JobSpec victim = job_shape(16, 8, 8, 12, 3, 3, 6);
    victim.snr_db = 25;
    place(victim, env.next_window(), env.rng);
    const int re = 7;
    split_iq_items(victim, re);
    const uint32_t boundary = iq_item_addr(victim, 4, 5) + re * kIqReBytes + kBeatBytes;
    const uint32_t addr = past ? boundary : boundary - kBeatBytes;
    const int job =
        push_read_error(env, victim, addr, past ? kRespDecerr : kRespSlverr);
    env.wait_all(kTimeout, "job with a split RE error");
    env.axi.clear_errors();
    const uint32_t fail_addr = env.jobs[job].record[1];
    if (past && fail_addr != boundary) {
      env.log.error(fmt("FAIL_ADDR is 0x%08x, expected the boundary 0x%08x", fail_addr, boundary));
    }
    if (!past && (fail_addr >= boundary || boundary - fail_addr > kPageBytes)) {
      env.log.error(fmt("FAIL_ADDR is 0x%08x, expected a burst below the boundary 0x%08x",
                        fail_addr, boundary));
    }
    env.log.info(fmt("FAIL_ADDR 0x%08x for the error at 0x%08x", fail_addr, addr));
    JobSpec after = job_shape(16, 8, 4, 12, 5, 2, 6);
    place(after, env.next_window(), env.rng);
    split_iq_items(after, 11);
    run_job_list(env, {after}, "job after the split RE error");
  }
  env.axi.on_read_request = nullptr;
}

// Rank-deficient and small channels at 16 x N

TB_TEST(rx16_corners, 20000000) {
  require_rx16(env);
  struct Corner {
    const char* name;
    Channel channel;
    bool zero_noise;
    double snr_db;
  };
  const std::vector<Corner> corners = {
      {"zero column", Channel::kZeroColumn, false, 40},
      {"two equal columns", Channel::kEqualColumns, false, 40},
      {"two equal columns, zero noise", Channel::kEqualColumns, true, 40},
      {"zero noise", Channel::kRayleigh, true, 30},
      {"zero noise, correlated", Channel::kCorrelated, true, 30},
      {"tiny column", Channel::kTinyColumn, false, 30},
      {"all-zero H, zero noise", Channel::kZeroH, true, 20},
  };
  env.write(kRegCtrl, kCtrlEnable);
  std::vector<std::pair<int, bool>> zero_noise;
  for (const Corner& corner : corners) {
    for (const int n : {8, 4, 2, 1}) {
      const int s = n % 4 == 0 ? 12 : 2;
      JobSpec spec = job_shape(16, n, random_qm(env), s, random_start(env, 2), 2,
                               env.rng.chance(0.5) ? 1 : 0);
      spec.channel = corner.channel;
      spec.zero_noise = corner.zero_noise;
      spec.snr_db = corner.snr_db;
      spec.level_shift = static_cast<int>(env.rng.below(8));
      env.log.info(fmt("%s at 16x%d", corner.name, n));
      const int job = push_job(env, spec);
      if (corner.zero_noise) {
        zero_noise.emplace_back(job, corner.channel == Channel::kZeroH);
      }
    }
  }

  // Check that zero noise is floored in every task and an all-zero H stays singular
  for (const auto& [job, zero_h] : zero_noise) {
    const Job& entry = env.jobs[job];
    const int tasks = entry.spec.prb_count * (entry.spec.two_occ ? 2 : 1);
    const int counted = zero_h ? entry.expected.singular_count : entry.expected.floored_count;
    if (counted != tasks) {
      env.log.error(fmt("the model floors %u and finds %u singular of %d zero-noise tasks of %s",
                        entry.expected.floored_count, entry.expected.singular_count, tasks,
                        entry.spec.describe().c_str()));
    }
  }
  env.wait_all(kTimeout * corners.size() * 4, "16xN corner jobs");
  env.report_decode();
}

// The same corners at both ends of the carrier, with S = 1, 12 and 14

TB_TEST(rx16_corners_edges, 20000000) {
  require_rx16(env);
  struct Corner {
    const char* name;
    Channel channel;
    bool zero_noise;
  };
  struct Placement {
    int s;
    int split;
    bool at_end;
    bool interp;
  };
  const std::vector<Corner> corners = {
      {"zero column", Channel::kZeroColumn, false},
      {"two equal columns at small noise", Channel::kEqualColumns, false},
      {"zero noise", Channel::kRayleigh, true},
      {"tiny column", Channel::kTinyColumn, false},
  };
  const std::vector<Placement> placements = {
      {1, 0, false, false}, {14, 7, true, false}, {12, 6, true, true}, {12, 0, false, false}};
  std::vector<JobSpec> specs;
  for (const Corner& corner : corners) {
    for (const int n : {8, 2}) {
      env.log.info(fmt("%s at 16x%d", corner.name, n));
      for (const Placement& placement : placements) {
        const int count = static_cast<int>(env.rng.range(1, 2));
        JobSpec spec = job_shape(16, n, random_qm(env), placement.s,
                                 placement.at_end ? kNumPrb - count : 0, count, placement.split);
        if (placement.interp) {
          spec.split = 0;
          spec.two_occ = true;
          draw_interp(env, spec);
        }
        spec.channel = corner.channel;
        spec.zero_noise = corner.zero_noise;
        spec.snr_db = 40;
        spec.level_shift = static_cast<int>(env.rng.below(8));
        specs.push_back(spec);
      }
    }
  }
  env.log.info(fmt("%zu corner jobs at 16x8 and 16x2 on PRB 0 and PRB 272, S = 1, 12 and 14",
                   specs.size()));
  run_job_list(env, specs, "16xN corners at the carrier ends");
  env.report_decode();
}

// Full-scale H and samples, where the column powers and equalizer sums reach their bounds

namespace {

int16_t full_scale(Env& env) { return env.rng.chance(0.5) ? INT16_MIN : INT16_MAX; }

int push_full_scale(Env& env, JobSpec spec, uint32_t noise) {
  place(spec, env.next_window(), env.rng);
  wait_queue_room(env, 1);
  const JobTruth truth = estimate(env.memory, spec, env.rng);

  // Overwrite every H entry, sample and noise word of the job
  const int pitch = iq_pitch(spec.m);
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    for (int occ = 0; occ < (spec.two_occ ? 2 : 1); ++occ) {
      oyx::Mat h(spec.m, std::vector<oyx::Cplx>(spec.n));
      for (auto& row : h) {
        for (auto& entry : row) {
          entry = oyx::Cplx{full_scale(env), full_scale(env)};
        }
      }
      write_h_matrix(env.memory, spec, prb, occ, h);
    }
    env.memory.write32(noise_item_addr(spec, prb), noise);
    for (int sym = 0; sym < spec.s; ++sym) {
      for (int re = 0; re < kRePerPrb; ++re) {
        for (int row = 0; row < spec.m; ++row) {
          const uint32_t sample = static_cast<uint16_t>(full_scale(env)) |
                                  static_cast<uint32_t>(static_cast<uint16_t>(full_scale(env)))
                                      << 16;
          env.memory.write32(iq_item_addr(spec, prb, sym) +
                                 static_cast<uint32_t>(re * pitch + row) * 4,
                             sample);
        }
      }
    }
  }
  const int job = add_with_truth(env, spec, truth);
  push_added(env, {job});
  return job;
}

}  // namespace

TB_TEST(rx16_full_scale, 8000000) {
  require_rx16(env);
  env.write(kRegCtrl, kCtrlEnable);
  for (const int n : {8, 1}) {
    for (const uint32_t noise : {0u, 0xFFFFFFFFu, 1u << 20}) {
      env.log.info(fmt("full-scale H and samples at 16x%d, noise 0x%08x", n, noise));
      push_full_scale(env, job_shape(16, n, random_qm(env), 12, random_start(env, 2), 2, 6),
                      noise);
    }
  }
  push_full_scale(env, job_shape(9, 4, 8, 14, 0, 1), 0x00010000u);
  env.wait_all(kTimeout * 8, "full-scale jobs");
}

// INTERP with step weights against SPLIT at M above 8

TB_TEST(rx16_interp_equals_split, 20000000) {
  require_rx16(env);
  env.write(kRegCtrl, kCtrlEnable);
  struct Pair {
    int split_job;
    int interp_job;
    uint32_t offset;
  };
  const std::vector<std::pair<int, int>> shapes = {{16, 8}, {16, 1}, {12, 5}, {9, 3},
                                                   {15, 8}, {10, 2}, {13, 7}, {16, 4}};
  std::vector<Pair> pairs;
  for (const auto& shape : shapes) {
    const int s = static_cast<int>(env.rng.range(2, 14));
    const int count = static_cast<int>(env.rng.range(1, 4));
    JobSpec split = job_shape(shape.first, shape.second, random_qm(env), s,
                              random_start(env, count), count,
                              static_cast<int>(env.rng.range(1, s - 1)));
    draw_levels(env, split, 0, 30, 4);
    const uint32_t window = env.next_window();
    place(split, window, env.rng);

    // Give the copy weights of 0 below SPLIT and 128 from it on
    JobSpec mixed = split;
    mixed.interp = true;
    mixed.split = static_cast<int>(env.rng.below(16));
    for (int sym = 0; sym < kMaxSymbols; ++sym) {
      mixed.weight[sym] = sym >= s ? static_cast<int>(env.rng.below(256))
                          : sym < split.split ? 0
                                              : oyx::kWeightOne;
    }
    const uint32_t offset = move_outputs(env, mixed, window);
    wait_queue_room(env, 2);
    const int first = env.add_job(split);
    const int second = env.add_job(mixed, false);
    push_added(env, {first, second});
    pairs.push_back(Pair{first, second, offset});
  }
  env.wait_all(kTimeout * pairs.size() * 2, "SPLIT and INTERP pairs");

  env.log.info("comparing each INTERP job with its SPLIT job");
  for (const Pair& pair : pairs) {
    const Job& split = env.jobs[pair.split_job];
    const int differ = compare_moved(env, split, env.jobs[pair.interp_job], pair.offset,
                                     "the INTERP job with step weights");
    env.log.info(fmt("%s: %zu bytes, %d differ from the INTERP job", split.spec.describe().c_str(),
                     split.bytes.size(), differ));
  }
}

// Slot jobs under the acceptance profile

namespace {

// Run one slot job; the busy limit of 85% applies only to the 16x8 jobs
void run_slot_job(Env& env, const JobSpec& spec, const std::string& what, bool busy_limit) {
  require_rx16(env);
  env.axi.profile = acceptance_profile();
  env.log.info(fmt("%s: %s", what.c_str(), spec.describe().c_str()));
  env.write(kRegCtrl, kCtrlEnable | kCtrlPerfClear);
  run_job_list(env, {spec}, what);
  if (on_stand_in(env)) {
    // The stand-in has no QR engine or equalizer timing, so only the results count here
    env.log.info(fmt("model stand-in: results checked only; the limits of 184000 cycles and 85%% "
                     "busy apply to the RTL (record CYCLES %u)",
                     env.jobs.back().record[5]));
    return;
  }
  check_slot_perf(env, what, busy_limit);
}

JobSpec slot_job(int m) {
  JobSpec spec = job_shape(m, 8, 8, 12, 0, kNumPrb, 6);
  spec.snr_db = 25;
  return spec;
}

// INTERP with DMRS at slot symbols 2 and 11
JobSpec interp_slot_job(int m) {
  JobSpec spec = slot_job(m);
  spec.interp = true;
  linear_weights(spec, spec.s, 2, 11);
  return spec;
}

}  // namespace

TB_TEST(perf_slot_rx16, 2000000) { run_slot_job(env, slot_job(16), "16x8 slot job", true); }

TB_TEST(perf_slot_rx16_interp, 2000000) {
  run_slot_job(env, interp_slot_job(16), "16x8 INTERP slot job", true);
}

// The slot jobs of the 8-antenna build, run on the 16-antenna build

TB_TEST(perf_slot_8x8_rx16, 2000000) {
  run_slot_job(env, slot_job(8), "8x8 slot job on the 16-antenna build", false);
}

TB_TEST(perf_slot_interp_8x8_rx16, 2000000) {
  run_slot_job(env, interp_slot_job(8), "8x8 INTERP slot job on the 16-antenna build", false);
}

TB_TEST(perf_slot_irc_8x8_rx16, 2000000) {
  JobSpec spec = slot_job(8);
  spec.irc = true;
  spec.covariance = Covariance::kEstimated;
  run_slot_job(env, spec, "8x8 IRC slot job on the 16-antenna build", false);
}

// Jobs with M of at most 8 on both builds

namespace {

struct CrossJob {
  JobSpec spec;
  ErrorRange error{};
  bool has_error = false;
};

// An error response on one beat or byte of a placed job
ErrorRange cross_error(const JobSpec& spec, int kind) {
  const int prb = spec.prb_start + spec.prb_count / 2;
  switch (kind) {
    case 0: {
      const uint32_t addr = h_item_addr(spec, prb, spec.two_occ ? 1 : 0);
      return ErrorRange{addr, addr, kRespSlverr, true, false};
    }
    case 1: {
      const uint32_t addr = iq_item_addr(spec, prb, spec.s - 1) + kBeatBytes;
      return ErrorRange{addr, addr, kRespDecerr, true, false};
    }
    case 2: {
      const uint32_t addr = noise_item_addr(spec, prb) + kBeatBytes;
      return ErrorRange{addr, addr, kRespSlverr, true, false};
    }
    case 3: {
      const uint32_t addr = spec.llr_base + static_cast<uint32_t>(spec.s / 2) * spec.llr_sym_stride +
                            static_cast<uint32_t>(prb) * spec.llr_prb_stride +
                            static_cast<uint32_t>(llr_block_bytes(spec) / 2);
      return ErrorRange{addr, addr, kRespSlverr, false, true};
    }
    default: {
      const uint32_t addr = spec.sinr_base + static_cast<uint32_t>(prb) * spec.sinr_prb_stride;
      return ErrorRange{addr, addr, kRespDecerr, false, true};
    }
  }
}

// The fixed job set: every shape up to 8x8, IRC, INTERP, corners and AXI errors
std::vector<CrossJob> cross_jobs(Env& env) {
  std::vector<CrossJob> jobs;
  const int symbols[] = {1, 5, 12, 14};
  int index = 0;
  for (const auto& shape : every_shape(8)) {
    const int s = symbols[index % 4];
    const int count = 1 + index % 3;
    const int start = index % 5 == 0 ? kNumPrb - count : random_start(env, count);
    CrossJob job;
    job.spec = job_shape(shape.first, shape.second, 2 + 2 * (index % 4), s, start, count,
                         s > 1 && index % 2 == 1 ? s / 2 : 0);
    draw_levels(env, job.spec, 0, 30, 6);
    jobs.push_back(job);
    ++index;
  }
  for (const auto& shape : std::vector<std::pair<int, int>>{{1, 1}, {2, 2}, {3, 3}, {4, 2},
                                                            {8, 4}, {8, 8}}) {
    CrossJob job;
    job.spec = job_shape(shape.first, shape.second, random_qm(env), 12, random_start(env, 2), 2, 6);
    random_irc(job.spec, env.rng);
    draw_levels(env, job.spec, 5, 30, 4);
    jobs.push_back(job);
  }
  for (const auto& shape : std::vector<std::pair<int, int>>{{2, 2}, {5, 3}, {8, 1}, {8, 8}}) {
    CrossJob job;
    job.spec = job_shape(shape.first, shape.second, random_qm(env), 12, random_start(env, 2), 2);
    draw_interp(env, job.spec);
    draw_levels(env, job.spec, 5, 30, 4);
    if (shape.first == 8 && shape.second == 8) {
      random_irc(job.spec, env.rng);
    }
    jobs.push_back(job);
  }
  for (const Channel channel : {Channel::kZeroColumn, Channel::kEqualColumns, Channel::kZeroH}) {
    CrossJob job;
    job.spec = job_shape(8, 4, 4, 2, random_start(env, 2), 2, 1);
    job.spec.channel = channel;
    job.spec.zero_noise = channel != Channel::kZeroColumn;
    jobs.push_back(job);
  }

  // Add jobs with an error on H, IQ, covariance, LLR and SINR. The written
  // errors sit on a beat inside one LLR block and on a SINR report of a
  // one-occasion job, so that a single burst meets them and FAIL_ADDR compares.
  const std::vector<std::pair<int, int>> error_shapes = {{8, 8}, {4, 4}, {8, 8}, {8, 8}, {8, 2}};
  for (int kind = 0; kind < 5; ++kind) {
    CrossJob job;
    job.spec = job_shape(error_shapes[kind].first, error_shapes[kind].second, random_qm(env), 12,
                         random_start(env, 6), 6, kind == 4 ? 0 : 6);
    if (kind == 2) {
      random_irc(job.spec, env.rng);
    }
    job.has_error = true;
    jobs.push_back(job);
  }
  return jobs;
}

// Results of one job, as written to the file and read back
struct CrossResult {
  std::vector<uint32_t> desc;
  uint32_t tag = 0;
  uint32_t status = 0;
  uint32_t fail_addr = 0;
  int error_bursts = 0;
  std::vector<uint32_t> words;
  std::map<uint32_t, uint8_t> bytes;
};

bool save_results(const std::string& path, const std::vector<CrossResult>& results) {
  std::ofstream out(path);
  if (!out) {
    return false;
  }
  for (size_t job = 0; job < results.size(); ++job) {
    const CrossResult& result = results[job];
    out << "job " << job << " desc";
    for (const uint32_t word : result.desc) {
      out << ' ' << fmt("%08x", word);
    }
    out << "\nrecord " << fmt("%04x %u %08x %d", result.tag, result.status, result.fail_addr,
                              result.error_bursts);
    for (const uint32_t word : result.words) {
      out << ' ' << fmt("%08x", word);
    }
    out << "\nbytes " << result.bytes.size() << '\n';

    // Write runs of consecutive addresses, up to 64 bytes a line
    auto it = result.bytes.begin();
    while (it != result.bytes.end()) {
      const uint32_t start = it->first;
      std::string hex;
      uint32_t next = start;
      while (it != result.bytes.end() && it->first == next && hex.size() < 128) {
        hex += fmt("%02x", it->second);
        ++next;
        ++it;
      }
      out << fmt("%08x ", start) << hex << '\n';
    }
  }
  return static_cast<bool>(out);
}

bool load_results(const std::string& path, std::vector<CrossResult>* results) {
  std::ifstream in(path);
  if (!in) {
    return false;
  }
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    if (key == "job") {
      results->emplace_back();
      std::string skip;
      fields >> skip >> skip;
      std::string word;
      while (fields >> word) {
        results->back().desc.push_back(static_cast<uint32_t>(std::stoul(word, nullptr, 16)));
      }
    } else if (key == "record" && !results->empty()) {
      CrossResult& result = results->back();
      std::string tag;
      std::string fail;
      fields >> tag >> result.status >> fail >> result.error_bursts;
      result.tag = static_cast<uint32_t>(std::stoul(tag, nullptr, 16));
      result.fail_addr = static_cast<uint32_t>(std::stoul(fail, nullptr, 16));
      std::string word;
      while (fields >> word) {
        result.words.push_back(static_cast<uint32_t>(std::stoul(word, nullptr, 16)));
      }
    } else if (key.size() == 8 && !results->empty()) {
      uint32_t addr = static_cast<uint32_t>(std::stoul(key, nullptr, 16));
      std::string hex;
      fields >> hex;
      for (size_t at = 0; at + 1 < hex.size(); at += 2) {
        results->back().bytes[addr++] =
            static_cast<uint8_t>(std::stoul(hex.substr(at, 2), nullptr, 16));
      }
    }
  }
  return true;
}

// Compare two runs by the cross-build rule of the interface specification
void compare_results(Env& env, const std::vector<CrossResult>& here,
                     const std::vector<CrossResult>& there) {
  if (here.size() != there.size()) {
    env.log.error(fmt("the file holds %zu jobs, this run has %zu", there.size(), here.size()));
    return;
  }
  const char* const word_names[] = {"RE_COUNT", "SAT_COUNT", "SINGULAR_COUNT and FLOORED_COUNT",
                                    "IRC_FLOORED_COUNT and IRC_DIAG_COUNT"};
  int same_jobs = 0;
  int fail_addr_compared = 0;
  for (size_t job = 0; job < here.size(); ++job) {
    const CrossResult& a = here[job];
    const CrossResult& b = there[job];
    if (a.desc != b.desc) {
      env.log.error(fmt("job %zu: the two runs pushed different descriptors", job));
      continue;
    }
    bool same = true;
    if (a.tag != b.tag || a.status != b.status) {
      env.log.error(fmt("job %zu: tag %04x status %u here, tag %04x status %u in the file", job,
                        a.tag, a.status, b.tag, b.status));
      same = false;
    }
    if (a.status == oyx::kStatusOk && b.status == oyx::kStatusOk) {
      for (size_t word = 0; word < a.words.size() && word < b.words.size(); ++word) {
        if (a.words[word] != b.words[word]) {
          env.log.error(fmt("job %zu: %s is 0x%08x here, 0x%08x in the file", job,
                            word_names[word], a.words[word], b.words[word]));
          same = false;
        }
      }
      int differ = 0;
      if (a.bytes.size() != b.bytes.size()) {
        env.log.error(fmt("job %zu: %zu LLR and SINR bytes here, %zu in the file", job,
                          a.bytes.size(), b.bytes.size()));
        same = false;
      }
      for (const auto& entry : a.bytes) {
        const auto other = b.bytes.find(entry.first);
        if (other == b.bytes.end() || other->second != entry.second) {
          if (differ < 5) {
            env.log.error(fmt("job %zu: byte 0x%08x is 0x%02x here, %s in the file", job,
                              entry.first, entry.second,
                              other == b.bytes.end() ? "missing"
                                                     : fmt("0x%02x", other->second).c_str()));
          }
          ++differ;
        }
      }
      same = same && differ == 0;
    } else if (a.error_bursts == 1 && b.error_bursts == 1) {
      ++fail_addr_compared;
      if (a.fail_addr != b.fail_addr) {
        env.log.error(fmt("job %zu: FAIL_ADDR 0x%08x here, 0x%08x in the file, with one burst "
                          "on the error range in each run",
                          job, a.fail_addr, b.fail_addr));
        same = false;
      }
    } else {
      env.log.info(fmt("job %zu: %d and %d bursts met the error range, so FAIL_ADDR (0x%08x and "
                       "0x%08x) is not compared",
                       job, a.error_bursts, b.error_bursts, a.fail_addr, b.fail_addr));
    }
    same_jobs += same ? 1 : 0;
  }
  env.log.info(fmt("cross-build: %d of %zu jobs match, FAIL_ADDR compared on %d", same_jobs,
                   here.size(), fail_addr_compared));
}

}  // namespace

TB_TEST(cross_build, 40000000) {
  check_build(env);
  const std::string& save = env.options().save_file;
  const std::string& against = env.options().against_file;
  if (save.empty() && against.empty()) {
    env.log.info("no +save or +against file: the jobs are checked against the model only");
  }

  // Draw and add every job before the first push, so that both builds see the
  // same inputs whatever the timing of their records
  std::vector<CrossJob> list = cross_jobs(env);
  std::vector<int> added;
  for (size_t index = 0; index < list.size(); ++index) {
    CrossJob& job = list[index];
    place(job.spec, env.next_window(), env.rng);
    added.push_back(env.add_job(job.spec));
  }
  int error_kind = 0;
  for (size_t index = 0; index < list.size(); ++index) {
    if (list[index].has_error) {
      list[index].error = cross_error(list[index].spec, error_kind++);
    }
  }
  env.log.info(fmt("%zu jobs with M of at most 8, %d of them with an AXI error, each run alone",
                   list.size(), error_kind));

  env.write(kRegCtrl, kCtrlEnable);
  std::vector<CrossResult> results;
  for (size_t index = 0; index < list.size(); ++index) {
    const CrossJob& job = list[index];
    const int id = added[index];
    const size_t events_before = env.axi.error_events.size();
    if (job.has_error) {
      env.axi.add_error(job.error);
      env.expect_killed(id, job.error.reads ? oyx::kStatusAxiReadError
                                            : oyx::kStatusAxiWriteError);
    }
    env.log.info(fmt("job %zu: %s%s", index, env.jobs[id].spec.describe().c_str(),
                     job.has_error ? fmt(", error at 0x%08x", job.error.low).c_str() : ""));
    env.push(id);
    env.wait_all(kTimeout, fmt("cross-build job %zu", index));
    env.axi.clear_errors();

    CrossResult result;
    const Job& done = env.jobs[id];
    result.desc.assign(done.words, done.words + kDescWords);
    result.tag = done.record[0] & 0xFFFF;
    result.status = (done.record[0] >> 16) & 0xF;
    result.fail_addr = done.record[1];
    result.error_bursts = static_cast<int>(env.axi.error_events.size() - events_before);
    if (result.status == oyx::kStatusOk) {
      result.words = {done.record[2], done.record[3], done.record[4], done.record[6]};
      for (const auto& entry : done.bytes) {
        result.bytes[entry.first] = env.memory.read8(entry.first);
      }
    }
    results.push_back(result);
  }

  if (!save.empty()) {
    if (!save_results(save, results)) {
      env.log.error(fmt("cannot write the results to %s", save.c_str()));
    }
    env.log.info(fmt("results of %zu jobs written to %s", results.size(), save.c_str()));
  }
  if (!against.empty()) {
    std::vector<CrossResult> there;
    if (!load_results(against, &there)) {
      env.log.error(fmt("cannot read the results of the other build from %s", against.c_str()));
      return;
    }
    env.log.info(fmt("comparing with %s", against.c_str()));
    compare_results(env, results, there);
  }
}

}  // namespace tb
