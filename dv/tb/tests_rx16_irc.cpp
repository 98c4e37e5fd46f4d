// Top-level IRC tests of the 16-antenna build

#include <algorithm>
#include <cmath>
#include <map>
#include <memory>
#include <set>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;
constexpr int kLargestM = 16;
constexpr int kCovBeats16 = 34;
constexpr int kHBeats16x8 = 16;
constexpr int kVictimMiddle = 135;

bool on_stand_in(const Env& env) { return std::string(env.dut_kind()) == "model"; }

// Check CONFIG and that the model setting runs IRC at 16 antennas
void require_irc16(Env& env) {
  check_build(env);
  if (kBuildMaxM < kLargestM) {
    env.log.error("this test needs the 16-antenna build (RX16=1)");
    throw TestAbort();
  }
  JobSpec probe = job_shape(kLargestM, 8, 8, 2, 0, 1, 1);
  probe.irc = true;
  uint32_t words[kDescWords];
  encode(probe, words);
  if (!oyx::check_desc(words, kDescWords, build_config())) {
    env.log.error(fmt("the model setting refuses IRC above 8 antennas (IrcMaxM %d)", kBuildIrcMaxM));
    throw TestAbort();
  }
}

JobSpec irc_shape(int m, int n, int qm, int s, int prb_start, int prb_count, int split = 0) {
  JobSpec spec = job_shape(m, n, qm, s, prb_start, prb_count, split);
  spec.irc = true;
  return spec;
}

// Give an IRC job 1 to 8 interfering streams and a covariance of the given kind
void draw_interference(Env& env, JobSpec& spec, Covariance covariance) {
  spec.irc = true;
  spec.covariance = covariance;
  spec.interferers = static_cast<int>(env.rng.range(1, 8));
  spec.diagonal_imag_junk = env.rng.chance(0.3);
}

// The 16x8 IRC slot job, placed
JobSpec irc_victim(Env& env, int prb_count = kNumPrb) {
  JobSpec spec = irc_shape(16, 8, 8, 12, 0, prb_count, 6);
  spec.snr_db = 25;
  spec.covariance = Covariance::kEstimated;
  place(spec, env.next_window(), env.rng);
  return spec;
}

// Settings that the shape tests rotate through
struct IrcSetting {
  int qm;
  int s;
  bool two_occ;
  bool interp;
  Covariance covariance;
};

const IrcSetting kIrcSettings[8] = {
    {2, 1, false, false, Covariance::kExact},    {4, 12, true, false, Covariance::kEstimated},
    {6, 14, true, true, Covariance::kExact},     {8, 12, false, false, Covariance::kEstimated},
    {2, 14, true, true, Covariance::kEstimated}, {4, 3, false, false, Covariance::kExact},
    {6, 12, true, false, Covariance::kExact},    {8, 14, true, true, Covariance::kEstimated},
};

JobSpec irc_shape_job(Env& env, int m, int n, const IrcSetting& setting) {
  const int count = static_cast<int>(env.rng.range(1, 3));
  JobSpec spec = irc_shape(m, n, setting.qm, setting.s, random_start(env, count), count);
  if (setting.two_occ) {
    spec.two_occ = true;
    spec.split = static_cast<int>(env.rng.range(1, setting.s - 1));
  }
  if (setting.interp) {
    draw_interp(env, spec);
  }
  draw_interference(env, spec, setting.covariance);
  spec.snr_db = static_cast<double>(setting.qm == 8 ? env.rng.range(20, 30)
                                                    : env.rng.range(0, 30));
  spec.level_shift = static_cast<int>(env.rng.below(3));
  spec.channel = env.rng.chance(0.3) ? Channel::kCorrelated : Channel::kRayleigh;
  static const double gains[] = {0.0, -24.0, -12.0, 3.0};
  spec.occasion1_gain_db = spec.two_occ ? gains[env.rng.below(4)] : 0.0;
  if (spec.occasion1_gain_db > 0.0) {
    spec.level_shift = std::max(spec.level_shift, 1);
  }
  return spec;
}

// Every N at each M of a range, each shape once in each of two rotating settings
void run_irc_shapes(Env& env, int m_low, int m_high) {
  require_irc16(env);
  std::vector<JobSpec> specs;
  for (int m = m_low; m <= m_high; ++m) {
    for (int n = 1; n <= 8; ++n) {
      specs.push_back(irc_shape_job(env, m, n, kIrcSettings[(m + n) % 8]));
      specs.push_back(irc_shape_job(env, m, n, kIrcSettings[(m + n + 4) % 8]));
    }
  }
  env.log.info(fmt("%zu IRC jobs, M from %d to %d and N from 1 to 8", specs.size(), m_low, m_high));
  run_job_list(env, specs, fmt("IRC shapes at M %d to %d", m_low, m_high));
}

}  // namespace

// IRC shapes with M from 9 to 16

TB_TEST(rx16_irc_shapes_m9_12, 40000000) { run_irc_shapes(env, 9, 12); }

TB_TEST(rx16_irc_shapes_m13_16, 40000000) { run_irc_shapes(env, 13, 16); }

// IRC slot job at 16x8 under the acceptance profile

TB_TEST(perf_slot_rx16_irc, 2000000) {
  require_irc16(env);
  env.axi.profile = acceptance_profile();
  JobSpec spec = irc_shape(16, 8, 8, 12, 0, kNumPrb, 6);
  spec.snr_db = 25;
  spec.covariance = Covariance::kEstimated;
  env.log.info("IRC slot job: 273 PRBs, 16x8, 256-QAM, S = 12, two occasions");
  env.write(kRegCtrl, kCtrlEnable | kCtrlPerfClear);
  run_job_list(env, {spec}, "16x8 IRC slot job");
  if (on_stand_in(env)) {
    // The stand-in has no QR engine or equalizer timing, so only the results count here
    env.log.info(fmt("model stand-in: results checked only; the limits of 184000 cycles and 85%% "
                     "busy apply to the RTL (record CYCLES %u)",
                     env.jobs.back().record[5]));
    return;
  }
  check_slot_perf(env, "16x8 IRC slot job");
}

// 16x8 IRC job with every read at the largest latency, then a one-PRB job of another shape

TB_TEST(rx16_irc_max_latency, 8000000) {
  require_irc16(env);
  env.axi.profile.read_latency_min = env.axi.profile.read_latency_max;
  env.log.info(fmt("every read answered after %d cycles", env.axi.profile.read_latency_max));
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec wide = irc_shape(16, 8, 8, 12, 0, 24, 6);
  wide.snr_db = 25;
  draw_interference(env, wide, Covariance::kEstimated);
  JobSpec one = irc_shape(9, 3, 4, 12, 200, 1, 5);
  draw_interference(env, one, Covariance::kExact);
  JobSpec mmse = job_shape(4, 2, 6, 14, 40, 1);
  JobSpec again = irc_shape(16, 1, 2, 2, 100, 1, 1);
  draw_interference(env, again, Covariance::kExact);
  run_job_list(env, {wide, one, mmse, again, wide},
               "16x8 IRC job, one-PRB jobs of other shapes behind it, and the 16x8 job again");
}

// Random back-to-back mix of MMSE, IRC and INTERP jobs of every shape

namespace {

// Every shape from 1x1 to 16x8 once, half of them IRC and some with INTERP, in random order
std::vector<JobSpec> every_shape_specs(Env& env) {
  std::vector<JobSpec> specs;
  for (int m = 1; m <= kLargestM; ++m) {
    for (int n = 1; n <= std::min(m, 8); ++n) {
      const int s = static_cast<int>(env.rng.range(1, 14));
      const int count = static_cast<int>(env.rng.range(1, 3));
      JobSpec spec = job_shape(m, n, random_qm(env), s, random_start(env, count), count,
                               random_split(env, s));
      if (s > 1 && env.rng.chance(0.3)) {
        draw_interp(env, spec);
      }
      spec.snr_db = static_cast<double>(env.rng.range(0, 30));
      spec.level_shift = static_cast<int>(env.rng.below(4));
      spec.channel = env.rng.chance(0.2) ? Channel::kCorrelated : Channel::kRayleigh;
      if (env.rng.chance(0.5)) {
        random_irc(spec, env.rng);
        if (spec.occasion1_gain_db > 0.0) {
          spec.level_shift = std::max(spec.level_shift, 1);
        }
      } else {
        spec.zero_noise = env.rng.chance(0.05);
      }
      specs.push_back(spec);
    }
  }
  env.rng.shuffle(specs);
  const int irc = static_cast<int>(
      std::count_if(specs.begin(), specs.end(), [](const JobSpec& spec) { return spec.irc; }));
  const int interp = static_cast<int>(
      std::count_if(specs.begin(), specs.end(), [](const JobSpec& spec) { return spec.interp; }));
  env.log.info(fmt("%zu shapes from 1x1 to 16x8 in random order, %d IRC, %d with INTERP",
                   specs.size(), irc, interp));
  return specs;
}

}  // namespace

TB_TEST(rx16_irc_mix_every_shape, 80000000) {
  require_irc16(env);
  run_job_list(env, every_shape_specs(env), "MMSE, IRC and INTERP at every shape");
}

// Corner covariances at 16 antennas, each job followed by an ordinary IRC job of its shape

namespace {

void run_wide_corner(Env& env, Covariance covariance, const std::vector<std::pair<int, int>>& shapes,
                     const std::string& what) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  for (const auto& dims : shapes) {
    const int s = static_cast<int>(env.rng.range(2, 14));
    const int count = static_cast<int>(env.rng.range(1, 4));
    JobSpec spec = irc_shape(dims.first, dims.second, random_qm(env), s, random_start(env, count),
                             count, static_cast<int>(env.rng.range(1, s - 1)));
    spec.covariance = covariance;
    draw_levels(env, spec, 10, 30, 4);
    spec.diagonal_imag_junk = env.rng.chance(0.5);
    if (env.rng.chance(0.3)) {
      draw_interp(env, spec);
    }
    const int corner = push_job(env, spec);

    JobSpec normal = spec;
    normal.covariance = Covariance::kExact;
    normal.diagonal_imag_junk = false;
    normal.prb_count = 2;
    normal.prb_start = random_start(env, 2);
    push_job(env, normal);
    const Job& job = env.jobs[corner];
    env.log.info(fmt("%s: model record word 6 gives %d floored and %d diagonal PRBs of %d",
                     job.spec.describe().c_str(), job.expected.irc_floored_count,
                     job.expected.irc_diag_count, job.spec.prb_count));
  }
  env.wait_all(kTimeout * shapes.size() * 2, what);
  env.report_decode();
}

}  // namespace

TB_TEST(rx16_irc_corner_zero, 8000000) {
  run_wide_corner(env, Covariance::kZero, {{16, 8}, {16, 1}, {9, 4}, {13, 7}}, "zero covariance");
  run_wide_corner(env, Covariance::kNonPositiveDiagonal, {{16, 8}, {12, 3}},
                  "no positive diagonal entry");
}

TB_TEST(rx16_irc_corner_rank_one, 8000000) {
  run_wide_corner(env, Covariance::kRankOne, {{16, 8}, {16, 4}, {9, 2}, {14, 8}},
                  "rank-one covariance");
}

TB_TEST(rx16_irc_corner_indefinite, 8000000) {
  env.log.info("R = 2^20 [[1,2,0],[2,1,2],[0,2,1]] in the first three antennas, I on the others");
  run_wide_corner(env, Covariance::kIndefinite, {{16, 8}, {16, 3}, {10, 5}}, "indefinite covariance");
}

TB_TEST(rx16_irc_corner_negative_diagonal, 8000000) {
  run_wide_corner(env, Covariance::kNegativeDiagonal, {{16, 8}, {16, 2}, {11, 6}},
                  "one negative diagonal entry");
}

TB_TEST(rx16_irc_record_counts, 8000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  std::vector<JobSpec> specs;
  for (const auto& dims : std::vector<std::pair<int, int>>{{16, 8}, {12, 4}, {9, 1}}) {
    const int count = static_cast<int>(env.rng.range(10, 16));
    JobSpec spec = irc_shape(dims.first, dims.second, random_qm(env), 2, random_start(env, count),
                             count, 1);
    spec.covariance = Covariance::kMixed;
    spec.snr_db = 20;
    specs.push_back(spec);
  }
  run_job_list(env, specs, "16-antenna IRC jobs with mixed covariances");
}

// R = s2 I against the MMSE job with noise s2 on the same channel and samples

namespace {

// Equalized symbols of every RE of a job through the model
std::vector<oyx::Cplx> model_symbols(Env& env, int index) {
  const JobSpec& spec = env.jobs[index].spec;
  std::vector<oyx::Cplx> symbols;
  const int occasions = spec.two_occ ? 2 : 1;
  const int pitch = iq_pitch(spec.m);
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    std::vector<std::vector<oyx::LayerOut>> filters;
    std::vector<oyx::Mat> channels;
    for (int occ = 0; occ < occasions; ++occ) {
      channels.push_back(read_h_matrix(env.memory, spec, prb, occ));
    }
    if (spec.irc) {
      const oyx::FactorOut factor =
          oyx::wht_factor(spec.m, read_covariance(env.memory, spec, prb));
      for (const oyx::Mat& h : channels) {
        filters.push_back(oyx::run_irc_task(spec.m, spec.n, spec.qm, factor, h).layers);
      }
    } else {
      const uint32_t s2 = env.memory.read32(noise_item_addr(spec, prb));
      for (const oyx::Mat& h : channels) {
        filters.push_back(oyx::run_task(spec.m, spec.n, spec.qm, h, s2).layers);
      }
    }
    for (int sym = 0; sym < spec.s; ++sym) {
      const auto& layers = filters[(spec.two_occ && sym >= spec.split) ? 1 : 0];
      const uint32_t iq_addr = iq_item_addr(spec, prb, sym);
      for (int re = 0; re < kRePerPrb; ++re) {
        std::vector<oyx::Cplx> y(spec.m);
        for (int row = 0; row < spec.m; ++row) {
          y[row] = read_sample(env.memory, iq_addr + static_cast<uint32_t>(re * pitch + row) * 4);
        }
        for (int layer = 0; layer < spec.n; ++layer) {
          symbols.push_back(oyx::equalize(spec.m, layers[layer], y));
        }
      }
    }
  }
  return symbols;
}

}  // namespace

TB_TEST(rx16_irc_identity_vs_mmse, 8000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const std::vector<std::pair<int, int>> shapes = {{16, 8}, {16, 1}, {12, 6}, {9, 3}};
  for (const auto& dims : shapes) {
    const int count = static_cast<int>(env.rng.range(2, 4));
    const int s = static_cast<int>(env.rng.range(2, 14));
    JobSpec mmse = job_shape(dims.first, dims.second, random_qm(env), s, random_start(env, count),
                             count, static_cast<int>(env.rng.range(1, s - 1)));
    mmse.snr_db = static_cast<double>(env.rng.range(5, 30));
    const int first = add_placed(env, mmse);
    const JobSpec placed = env.jobs[first].spec;

    // The IRC job reads the same H and samples and has its own covariance and outputs
    JobSpec irc = placed;
    irc.tag = 0;
    irc.irc = true;
    place(irc, env.next_window(), env.rng);
    share_h_and_iq(irc, placed);
    write_identity_covariance(env.memory, irc, placed);
    const int second = add_with_truth(env, irc, env.jobs[first].truth);

    const std::vector<oyx::Cplx> reference = model_symbols(env, first);
    const std::vector<oyx::Cplx> whitened = model_symbols(env, second);
    double error = 0.0;
    double energy = 0.0;
    for (size_t index = 0; index < reference.size() && index < whitened.size(); ++index) {
      const double re = static_cast<double>(reference[index].re);
      const double im = static_cast<double>(reference[index].im);
      const double dre = static_cast<double>(whitened[index].re) - re;
      const double dim = static_cast<double>(whitened[index].im) - im;
      error += dre * dre + dim * dim;
      energy += re * re + im * im;
    }
    const double error_db = energy > 0.0 ? 10.0 * std::log10(std::max(error, 1e-30) / energy)
                                         : 0.0;
    env.log.info(fmt("%s: IRC with R = s2 I against MMSE, %zu symbols, error %.1f dB",
                     placed.describe().c_str(), reference.size(), error_db));
    if (reference.size() != whitened.size() || reference.empty() || error_db > -40.0) {
      env.log.error(fmt("%s: equalized symbols of R = s2 I differ from MMSE by %.1f dB, limit "
                        "-40 dB",
                        placed.describe().c_str(), error_db));
    }
    const Job& job = env.jobs[second];
    if (job.expected.irc_diag_count != 0 || job.expected.irc_floored_count != 0) {
      env.log.error(fmt("the model counts %d floored and %d diagonal PRBs for R = s2 I",
                        job.expected.irc_floored_count, job.expected.irc_diag_count));
    }

    // Run both on the block, each bit-exact
    wait_queue_room(env, 2);
    env.push(first);
    env.push(second);
  }
  env.wait_all(kTimeout * shapes.size() * 2, "MMSE and R = s2 I jobs");
  env.report_decode();
}

// AXI errors on the covariance and H reads of a 16x8 IRC slot job

namespace {

enum class IrcSite { kCovFirst, kCovMiddle, kCovLast, kH };

const char* irc_site_name(IrcSite site) {
  switch (site) {
    case IrcSite::kCovFirst:
      return "first covariance beat";
    case IrcSite::kCovMiddle:
      return "middle covariance beat";
    case IrcSite::kCovLast:
      return "last covariance beat";
    default:
      return "H read";
  }
}

void irc_wide_error(Env& env, IrcSite site, uint8_t resp) {
  require_irc16(env);
  ReadsUntilError reads(env);
  env.write(kRegCtrl, kCtrlEnable);

  JobSpec victim = irc_victim(env);
  const int prb = kVictimMiddle + static_cast<int>(env.rng.below(4));
  const uint32_t cov = noise_item_addr(victim, prb);
  uint32_t addr = 0;
  switch (site) {
    case IrcSite::kCovFirst:
      addr = cov;
      break;
    case IrcSite::kCovMiddle:
      addr = cov + kBeatBytes * (kCovBeats16 / 2);
      break;
    case IrcSite::kCovLast:
      addr = cov + kBeatBytes * (kCovBeats16 - 1);
      break;
    case IrcSite::kH:
      addr = random_beat(env, h_item_addr(victim, prb, static_cast<int>(env.rng.below(2))),
                         kHBeats16x8);
      break;
  }
  if (covariance_bytes(16) != kCovBeats16 * kBeatBytes) {
    env.log.error(fmt("a 16-antenna covariance item is %d bytes, not %d beats",
                      covariance_bytes(16), kCovBeats16));
  }
  env.log.info(fmt("%s on the %s at 0x%08x, PRB %d", resp_name(resp), irc_site_name(site), addr,
                   prb));
  push_read_error(env, victim, addr, resp);

  // The stand-in starts a job only when the one ahead has ended, so the check that the
  // jobs behind were started before the error response applies to the RTL alone
  JobSpec behind = irc_shape(12, 6, 6, 12, 10, 4, 5);
  draw_interference(env, behind, Covariance::kEstimated);
  const std::vector<JobSpec> specs = {behind, job_shape(16, 4, 4, 14, 200, 3)};
  if (on_stand_in(env)) {
    for (const JobSpec& spec : specs) {
      push_job(env, spec);
    }
    env.wait_all(kTimeout * 3, "16x8 IRC slot job and the jobs behind");
  } else {
    push_behind_read_error(env, reads, specs, "16x8 IRC slot job and the jobs behind");
  }

  JobSpec after = irc_shape(16, 8, 6, 12, 130, 3, 6);
  draw_interference(env, after, Covariance::kExact);
  run_job_list(env, {after, job_shape(16, 8, 6, 12, 130, 3, 6)}, "jobs after the error");
}

}  // namespace

TB_TEST(rx16_irc_err_cov_first_slverr, 8000000) {
  irc_wide_error(env, IrcSite::kCovFirst, kRespSlverr);
}

TB_TEST(rx16_irc_err_cov_first_decerr, 8000000) {
  irc_wide_error(env, IrcSite::kCovFirst, kRespDecerr);
}

TB_TEST(rx16_irc_err_cov_middle_slverr, 8000000) {
  irc_wide_error(env, IrcSite::kCovMiddle, kRespSlverr);
}

TB_TEST(rx16_irc_err_cov_middle_decerr, 8000000) {
  irc_wide_error(env, IrcSite::kCovMiddle, kRespDecerr);
}

TB_TEST(rx16_irc_err_cov_last_slverr, 8000000) {
  irc_wide_error(env, IrcSite::kCovLast, kRespSlverr);
}

TB_TEST(rx16_irc_err_cov_last_decerr, 8000000) {
  irc_wide_error(env, IrcSite::kCovLast, kRespDecerr);
}

TB_TEST(rx16_irc_err_h_slverr, 8000000) { irc_wide_error(env, IrcSite::kH, kRespSlverr); }

TB_TEST(rx16_irc_err_h_decerr, 8000000) { irc_wide_error(env, IrcSite::kH, kRespDecerr); }

// ABORT, SOFT_RESET and rst_ni in the middle of a 16x8 IRC job

namespace {

// Push a long 16x8 IRC job and return once the last covariance beat of PRB `prb` has
// arrived while the LLRs of an earlier PRB are not all requested, so that the factors of
// two PRBs are due
int start_two_factors(Env& env, int prb) {
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec victim = irc_victim(env, 80);
  victim.occasion1_gain_db = -12.0;
  const int first = env.add_job(victim);
  const JobSpec& placed = env.jobs[first].spec;

  // Track covariance items received whole and the PRBs whose last LLR block was requested
  struct Seen {
    std::set<int> covariance;
    int last_llr_prb = -1;
  };
  auto seen = std::make_shared<Seen>();
  const uint32_t last_beat_offset = kBeatBytes * (kCovBeats16 - 1);
  env.axi.on_read_beat = [seen, placed, last_beat_offset](uint8_t id, uint32_t addr, uint8_t,
                                                          uint64_t) {
    if (id != kArIdHn || addr < placed.noise_base) {
      return;
    }
    const uint32_t offset = addr - placed.noise_base;
    const uint32_t item = offset / placed.noise_prb_stride;
    if (offset % placed.noise_prb_stride == last_beat_offset && item < kNumPrb) {
      seen->covariance.insert(static_cast<int>(item));
    }
  };
  const uint32_t last_symbol = placed.llr_base + static_cast<uint32_t>(placed.s - 1) *
                                                     placed.llr_sym_stride;
  env.axi.on_write_request = [seen, placed, last_symbol](uint32_t addr, int, uint64_t) {
    if (addr >= last_symbol && addr < last_symbol + kNumPrb * placed.llr_prb_stride) {
      seen->last_llr_prb =
          std::max(seen->last_llr_prb, static_cast<int>((addr - last_symbol) / placed.llr_prb_stride));
    }
  };
  env.push(first);
  wait_for(env, [seen, prb]() { return seen->covariance.count(prb) != 0; }, kTimeout,
           fmt("last covariance beat of PRB %d", prb));
  env.axi.on_read_beat = nullptr;
  env.axi.on_write_request = nullptr;

  int due = 0;
  for (const int item : seen->covariance) {
    due += item > seen->last_llr_prb ? 1 : 0;
  }
  const uint32_t status = env.read(kRegStatus);
  env.log.info(fmt("covariance of PRB %d in, last LLRs requested up to PRB %d, %d covariance items "
                   "in with no last LLRs, STATUS 0x%08x",
                   prb, seen->last_llr_prb, due, status));
  if (due < 2) {
    env.log.error("fewer than two covariance items are in without their LLRs, so the kill cannot "
                  "meet two factors");
  }
  if (status_jobs_active(status) != 1) {
    env.log.error("the 16x8 IRC job should be running when the kill comes");
  }
  return first;
}

std::vector<int> queue_after(Env& env) {
  JobSpec wide = irc_shape(16, 8, 8, 12, 38, 4, 6);
  draw_interference(env, wide, Covariance::kExact);
  return queue_disabled(env, {wide, job_shape(16, 2, 6, 12, 40, 3, 5)});
}

}  // namespace

TB_TEST(rx16_irc_abort_two_factors, 8000000) {
  require_irc16(env);
  const int started = start_two_factors(env, 40);
  env.log.info("disabling, queueing a 16x8 IRC and a 16x2 MMSE job, aborting");
  abort_started(env, {started}, queue_after(env), "aborted IRC job");
  JobSpec after = irc_shape(16, 8, 4, 4, 0, 6, 2);
  draw_interference(env, after, Covariance::kEstimated);
  run_job_list(env, {after}, "16x8 IRC job after the abort");
}

TB_TEST(rx16_irc_soft_reset_two_factors, 8000000) {
  require_irc16(env);
  const int started = start_two_factors(env, 24);
  env.log.info("disabling, queueing a 16x8 IRC and a 16x2 MMSE job, soft reset");
  soft_reset_started(env, {started}, queue_after(env));
}

TB_TEST(rx16_irc_reset_mid_slot, 8000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  env.submit(irc_victim(env));
  wait_for(env, [&env]() { return env.axi.stats.write_beats >= 20000; }, kTimeout,
           "LLR writes of the 16x8 IRC job");
  env.log.info("pulsing rst_ni in the middle of the 16x8 IRC job");
  pulse_reset(env, 4);
  env.expect_reg(kRegStatus, 0, "STATUS in the first cycle after reset");
  JobSpec after = irc_shape(16, 8, 8, 12, 20, 3, 6);
  draw_interference(env, after, Covariance::kEstimated);
  run_job_list(env, {after, job_shape(16, 8, 4, 12, 20, 3, 6)}, "jobs after reset");
}

// Random recovery mix with IRC jobs of up to 16 antennas

TB_TEST(rx16_irc_mix_random_recovery, 40000000) {
  require_irc16(env);
  random_recovery(env, 0.6, 0.2, 0.5);
}

// The same with every job at M above 8 and IRC

TB_TEST(rx16_irc_mix_random_recovery_wide, 40000000) {
  require_irc16(env);
  random_recovery(env, 1.0, 0.3, 1.0);
}


// 16x8 IRC jobs, each followed without draining by a one-PRB job of another kind

namespace {

struct OtherKind {
  int m;
  int n;
  int s;
  int split;
  bool irc;
  bool interp;
};

const OtherKind kOtherKinds[] = {
    {16, 8, 14, 0, false, false}, {16, 8, 12, 6, false, false}, {16, 8, 12, 0, false, true},
    {16, 8, 12, 0, true, true},   {16, 8, 1, 0, true, false},   {16, 1, 14, 7, true, false},
    {9, 1, 3, 0, true, false},    {12, 5, 12, 0, true, true},   {15, 8, 14, 3, true, false},
    {13, 3, 2, 1, false, false},  {8, 8, 12, 6, true, false},   {4, 2, 12, 0, true, true},
    {1, 1, 1, 0, true, false},    {8, 8, 14, 0, false, false},  {2, 2, 12, 0, false, true},
    {1, 1, 14, 13, false, false},
};

std::vector<JobSpec> wide_then_each_kind(Env& env) {
  std::vector<JobSpec> specs;
  for (const OtherKind& kind : kOtherKinds) {
    JobSpec wide = irc_shape(16, 8, random_qm(env), 12, random_start(env, 4), 4, 6);
    wide.snr_db = 25;
    draw_interference(env, wide,
                      env.rng.chance(0.5) ? Covariance::kEstimated : Covariance::kExact);
    specs.push_back(wide);

    JobSpec one = job_shape(kind.m, kind.n, random_qm(env), kind.s, random_start(env, 1), 1,
                            kind.split);
    if (kind.interp) {
      draw_interp(env, one);
    }
    if (kind.irc) {
      draw_interference(env, one,
                        env.rng.chance(0.5) ? Covariance::kEstimated : Covariance::kExact);
    }
    draw_levels(env, one, 10, 30, 3);
    specs.push_back(one);
  }
  return specs;
}

}  // namespace

TB_TEST(rx16_irc_b2b_each_kind, 8000000) {
  require_irc16(env);
  const std::vector<JobSpec> specs = wide_then_each_kind(env);
  env.log.info(fmt("%zu 16x8 IRC jobs, each followed by a one-PRB job of another kind",
                   specs.size() / 2));
  run_job_list(env, specs, "16x8 IRC jobs and one-PRB jobs behind them");
}

// The same under the longest read latency and heavy write backpressure

TB_TEST(rx16_irc_b2b_each_kind_slow_bus, 16000000) {
  require_irc16(env);
  env.axi.profile.read_latency_min = env.axi.profile.read_latency_max;
  env.axi.profile.write_latency_min = env.axi.profile.write_latency_max;
  env.axi.profile.wready_gap = 0.6;
  env.axi.profile.awready_gap = 0.5;
  env.log.info(fmt("reads answered after %d cycles, writes after %d, WREADY low 60%% and AWREADY "
                   "low 50%% of cycles",
                   env.axi.profile.read_latency_max, env.axi.profile.write_latency_max));
  const std::vector<JobSpec> specs = wide_then_each_kind(env);
  run_job_list(env, specs, "16x8 IRC jobs and one-PRB jobs behind them on a slow bus");
}

// ABORT, SOFT_RESET or rst_ni on chosen cycles after a covariance item of a 16x8 IRC job is in

namespace {

// Offsets of the kill from the last beat of the covariance item; a factor takes about
// 800 cycles in the slot job, so the first offsets meet the factors of this PRB and the
// one before it
const int kKillOffsets[] = {1, 30, 120, 300, 600, 900};

// Push a 16x8 IRC job and return once the last covariance beat of its PRB `index` has
// arrived, with the cycle of that beat and of the one before. From the fifth PRB on, two
// jobs are queued behind it with ENABLE cleared first; before that the APB writes of the
// queueing would pass the kill point.
struct FactorMark {
  int victim;
  std::vector<int> queued;
  std::vector<JobSpec> after;
  uint64_t arrival;
  uint64_t previous;
};

FactorMark start_and_mark(Env& env, int index) {
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec spec = irc_shape(16, 8, 8, 12, 0, 40, 6);
  spec.prb_start = random_start(env, spec.prb_count);
  spec.snr_db = 25;
  draw_interference(env, spec, Covariance::kEstimated);
  const int victim = add_placed(env, spec);
  const JobSpec placed = env.jobs[victim].spec;

  auto arrivals = std::make_shared<std::map<int, uint64_t>>();
  const uint32_t last_beat = kBeatBytes * (kCovBeats16 - 1);
  env.axi.on_read_beat = [arrivals, placed, last_beat](uint8_t id, uint32_t addr, uint8_t,
                                                       uint64_t cycle) {
    if (id != kArIdHn || addr < placed.noise_base) {
      return;
    }
    const uint32_t offset = addr - placed.noise_base;
    if (offset % placed.noise_prb_stride == last_beat) {
      (*arrivals)[static_cast<int>(offset / placed.noise_prb_stride) - placed.prb_start] = cycle;
    }
  };
  env.push(victim);
  wait_status(env, [](uint32_t status) { return status_jobs_active(status) == 1; }, kTimeout,
              "start of the 16x8 IRC job");

  JobSpec wide = irc_shape(16, 8, 6, 12, random_start(env, 3), 3, 5);
  draw_interference(env, wide, Covariance::kExact);
  JobSpec narrow = irc_shape(8, 4, 4, 12, random_start(env, 2), 2);
  draw_interp(env, narrow);
  draw_interference(env, narrow, Covariance::kEstimated);
  std::vector<int> queued;
  std::vector<JobSpec> after;
  if (index >= 4) {
    queued = queue_disabled(env, {wide, narrow});
  } else {
    after = {wide, narrow};
  }

  wait_for(env, [arrivals, index]() { return arrivals->count(index) != 0; }, kTimeout,
           fmt("last covariance beat of PRB %d of the job", index));
  env.axi.on_read_beat = nullptr;
  const uint64_t previous = index > 0 && arrivals->count(index - 1) ? arrivals->at(index - 1) : 0;
  return FactorMark{victim, queued, after, arrivals->at(index), previous};
}

enum class Kill { kAbort, kSoftReset, kReset };

const char* kill_name(Kill kill) {
  switch (kill) {
    case Kill::kAbort:
      return "ABORT";
    case Kill::kSoftReset:
      return "SOFT_RESET";
    default:
      return "rst_ni";
  }
}

void kill_after_factor(Env& env, Kill kill, int index, int offset) {
  const FactorMark mark = start_and_mark(env, index);
  const uint64_t edge = std::max(mark.arrival + static_cast<uint64_t>(offset), env.cycle() + 2);
  env.log.info(fmt("covariance of PRB %d of the job in at cycle %llu, %llu cycles after the one "
                   "before; %s at cycle %llu",
                   index, static_cast<unsigned long long>(mark.arrival),
                   static_cast<unsigned long long>(mark.arrival - mark.previous), kill_name(kill),
                   static_cast<unsigned long long>(edge)));

  // Collect the jobs to run after the kill, flushed or lost ones pushed again
  std::vector<JobSpec> again;
  for (const int job : mark.queued) {
    JobSpec spec = env.jobs[job].spec;
    spec.tag = 0;
    again.push_back(spec);
  }
  again.insert(again.end(), mark.after.begin(), mark.after.end());

  if (kill == Kill::kReset) {
    while (env.cycle() + 1 < edge) {
      env.tick();
    }
    pulse_reset(env, static_cast<int>(env.rng.range(1, 4)));
    env.expect_reg(kRegStatus, 0, "STATUS in the first cycle after reset");
    run_job_list(env, again, "jobs after reset");
    return;
  }

  const bool soft_reset = kill == Kill::kSoftReset;
  write_at(env, edge, kRegCtrl, soft_reset ? kCtrlSoftReset : kCtrlAbort);
  env.expect_killed(mark.victim, soft_reset ? oyx::kStatusSoftReset : oyx::kStatusAborted);
  if (soft_reset) {
    for (const int job : mark.queued) {
      env.jobs[job].expected_status = oyx::kStatusFlushed;
    }
    env.wait_all(kTimeout, "records of the soft reset");
    wait_soft_reset_done(env);
    run_job_list(env, again, "jobs after the soft reset");
    return;
  }
  env.wait_level(1, kTimeout, "record of the aborted job");
  env.pop_record();
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kTimeout * 2, "queued jobs after the abort");
  if (!mark.after.empty()) {
    run_job_list(env, mark.after, "jobs after the abort");
  }
}

void kill_sweep(Env& env, Kill kill) {
  require_irc16(env);
  if (on_stand_in(env)) {
    env.log.info("the kills are placed by the block's read timing; the model stand-in runs the "
                 "first point only");
  }
  for (const int index : {1, 20}) {
    for (const int offset : kKillOffsets) {
      kill_after_factor(env, kill, index, offset);
      if (on_stand_in(env)) {
        return;
      }
    }
  }
  JobSpec last = irc_shape(16, 8, 8, 14, random_start(env, 4), 4, 7);
  draw_interference(env, last, Covariance::kEstimated);
  run_job_list(env, {last}, "16x8 IRC job after the kills");
}

}  // namespace

TB_TEST(rx16_irc_abort_factor_sweep, 16000000) { kill_sweep(env, Kill::kAbort); }

TB_TEST(rx16_irc_soft_reset_factor_sweep, 16000000) { kill_sweep(env, Kill::kSoftReset); }

TB_TEST(rx16_irc_reset_factor_sweep, 16000000) { kill_sweep(env, Kill::kReset); }

// Kills of each kind at random PRBs and offsets

TB_TEST(rx16_irc_kill_random_points, 16000000) {
  require_irc16(env);
  const Kill kinds[] = {Kill::kAbort, Kill::kSoftReset, Kill::kReset};
  const int points = on_stand_in(env) ? 1 : 8;
  for (int point = 0; point < points; ++point) {
    const Kill kill = kinds[env.rng.below(3)];
    const int index = static_cast<int>(env.rng.below(30));
    const int offset = static_cast<int>(env.rng.range(1, 1500));
    kill_after_factor(env, kill, index, offset);
  }
  JobSpec last = irc_shape(16, 8, 8, 14, random_start(env, 4), 4, 7);
  draw_interference(env, last, Covariance::kEstimated);
  run_job_list(env, {last}, "16x8 IRC job after the kills");
}

// Read errors on beats of covariance items that a 4 KB boundary cuts, and on the items of
// the first, second and last PRB of a 16x8 IRC job

namespace {

struct CovError {
  int prb_index;
  int beat;
  bool cut_at_beat;
};

void cov_error_case(Env& env, const CovError& error, uint8_t resp) {
  JobSpec spec = irc_shape(16, 8, random_qm(env), 12, random_start(env, 6), 6, 6);
  spec.snr_db = 25;
  draw_interference(env, spec, Covariance::kEstimated);
  place(spec, env.next_window(), env.rng);
  const int prb = spec.prb_start + error.prb_index;
  if (error.cut_at_beat) {
    // Move the covariance items so that a 4 KB boundary falls before the chosen beat
    const uint32_t window = spec.noise_base & ~(kPageBytes - 1);
    const uint32_t start = static_cast<uint32_t>(prb) * spec.noise_prb_stride +
                           kBeatBytes * static_cast<uint32_t>(error.beat);
    spec.noise_base = window + ((kPageBytes - start % kPageBytes) % kPageBytes);
  }
  const uint32_t addr = noise_item_addr(spec, prb) + kBeatBytes * static_cast<uint32_t>(error.beat);
  env.log.info(fmt("%s on covariance beat %d of PRB %d of the job at 0x%08x%s", resp_name(resp),
                   error.beat, error.prb_index, addr,
                   error.cut_at_beat ? ", the first beat past a 4 KB boundary" : ""));
  push_read_error(env, spec, addr, resp);

  JobSpec behind = irc_shape(16, 4, 4, 2, random_start(env, 2), 2, 1);
  draw_interference(env, behind, Covariance::kExact);
  push_job(env, behind);
  env.wait_all(kTimeout * 2, "16x8 IRC job with a covariance read error and the job behind");
  env.axi.clear_errors();
}

}  // namespace

TB_TEST(rx16_irc_err_cov_sweep, 16000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const CovError cases[] = {
      {0, 0, false},  {0, 33, false}, {1, 17, false}, {1, 0, false},  {5, 33, false},
      {5, 16, false}, {2, 1, true},   {2, 17, true},  {3, 33, true},  {0, 5, true},
  };
  for (const CovError& error : cases) {
    cov_error_case(env, error, env.rng.chance(0.5) ? kRespSlverr : kRespDecerr);
  }
  JobSpec last = irc_shape(16, 8, 8, 12, random_start(env, 3), 3, 6);
  draw_interference(env, last, Covariance::kEstimated);
  run_job_list(env, {last}, "16x8 IRC job after the covariance errors");
}


// Long one-occasion 16x8 IRC jobs, which take two W slots a pair, on a slow bus

TB_TEST(rx16_irc_one_occasion_long, 16000000) {
  require_irc16(env);
  env.axi.profile.read_latency_min = env.axi.profile.read_latency_max;
  env.axi.profile.wready_gap = 0.5;
  env.axi.profile.awready_gap = 0.4;
  std::vector<JobSpec> specs;
  for (const auto& dims : std::vector<std::pair<int, int>>{{16, 8}, {16, 3}, {13, 8}, {16, 8}}) {
    const int count = static_cast<int>(env.rng.range(1, 4)) * 2 + 37;
    JobSpec spec = irc_shape(dims.first, dims.second, random_qm(env),
                             static_cast<int>(env.rng.range(10, 14)), random_start(env, count),
                             count);
    draw_interference(env, spec, env.rng.chance(0.5) ? Covariance::kEstimated
                                                      : Covariance::kMixed);
    draw_levels(env, spec, 15, 30, 3);
    specs.push_back(spec);
    JobSpec one = irc_shape(16, static_cast<int>(env.rng.range(1, 8)), random_qm(env), 14,
                            random_start(env, 1), 1);
    draw_interference(env, one, Covariance::kExact);
    specs.push_back(one);
  }
  env.log.info("one-occasion IRC jobs of 39 to 45 PRBs at M 13 and 16, each with a one-PRB "
               "job behind, reads after 200 cycles");
  run_job_list(env, specs, "long one-occasion IRC jobs");
}

// IRC jobs of one or two symbols, where the factor chain and not the equalizer sets the pace

TB_TEST(rx16_irc_factor_bound, 16000000) {
  require_irc16(env);
  std::vector<JobSpec> specs;
  JobSpec single = irc_shape(16, 8, random_qm(env), 1, random_start(env, 40), 40);
  draw_interference(env, single, Covariance::kEstimated);
  specs.push_back(single);
  JobSpec both = irc_shape(16, 8, random_qm(env), 2, random_start(env, 30), 30, 1);
  draw_interference(env, both, Covariance::kExact);
  specs.push_back(both);
  JobSpec mixed = irc_shape(16, 8, random_qm(env), 2, random_start(env, 30), 30);
  draw_interp(env, mixed);
  draw_interference(env, mixed, Covariance::kMixed);
  specs.push_back(mixed);
  for (int index = 0; index < 24; ++index) {
    const int m = index < 16 ? 16 : static_cast<int>(env.rng.range(9, 15));
    const int n = static_cast<int>(env.rng.range(1, 8));
    const bool two_occ = index % 3 == 0;
    JobSpec one = irc_shape(m, n, random_qm(env), two_occ ? 2 : 1, random_start(env, 1), 1,
                            two_occ ? 1 : 0);
    draw_interference(env, one, env.rng.chance(0.5) ? Covariance::kEstimated
                                                    : Covariance::kExact);
    specs.push_back(one);
  }
  env.log.info("16x8 IRC jobs of 30 to 40 PRBs with S of 1 and 2, then 24 one-PRB IRC jobs "
               "with M above 8");
  run_job_list(env, specs, "IRC jobs paced by the factor");
}

// One-occasion IRC slot job at 16x8 under the acceptance profile, results only

TB_TEST(rx16_irc_slot_one_occasion, 4000000) {
  require_irc16(env);
  env.axi.profile = acceptance_profile();
  JobSpec spec = irc_shape(16, 8, 8, 12, 0, kNumPrb);
  spec.snr_db = 25;
  spec.covariance = Covariance::kEstimated;
  env.log.info("IRC slot job: 273 PRBs, 16x8, 256-QAM, S = 12, one occasion");
  run_job_list(env, {spec}, "16x8 one-occasion IRC slot job");
  env.log.info(fmt("record CYCLES %u", env.jobs.back().record[5]));
}


// 16x8 IRC jobs whose items of one stream wrap past the top of the address space

namespace {

enum class WrapStream { kCovariance, kH, kIq, kLlr, kSinr };

const char* wrap_name(WrapStream stream) {
  switch (stream) {
    case WrapStream::kCovariance:
      return "covariance";
    case WrapStream::kH:
      return "H";
    case WrapStream::kIq:
      return "IQ";
    case WrapStream::kLlr:
      return "LLR";
    default:
      return "SINR";
  }
}

// Base that puts byte `offset` of the item of PRB `prb` at address 0
uint32_t base_at_wrap(uint32_t prb_stride, int prb, uint32_t offset) {
  return 0u - (static_cast<uint32_t>(prb) * prb_stride + offset);
}

}  // namespace

TB_TEST(rx16_irc_address_wrap, 8000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const WrapStream streams[] = {WrapStream::kCovariance, WrapStream::kH, WrapStream::kIq,
                                WrapStream::kLlr, WrapStream::kSinr};
  for (const WrapStream stream : streams) {
    JobSpec spec = irc_shape(16, 8, random_qm(env), 12, random_start(env, 8), 8, 6);
    draw_interference(env, spec, Covariance::kEstimated);
    draw_levels(env, spec, 15, 30, 3);
    place(spec, env.next_window(), env.rng);

    // Cut the item of the fourth PRB at address 0, on a beat or byte the stream allows
    const int prb = spec.prb_start + 3;
    switch (stream) {
      case WrapStream::kCovariance:
        spec.noise_base = base_at_wrap(spec.noise_prb_stride, prb,
                                       kBeatBytes * static_cast<uint32_t>(env.rng.range(1, 33)));
        break;
      case WrapStream::kH:
        spec.h_base = base_at_wrap(spec.h_prb_stride, prb,
                                   kBeatBytes * static_cast<uint32_t>(env.rng.range(1, 15)));
        break;
      case WrapStream::kIq:
        spec.iq_base = base_at_wrap(spec.iq_prb_stride, prb,
                                    kBeatBytes * static_cast<uint32_t>(env.rng.range(1, 23)));
        break;
      case WrapStream::kLlr:
        spec.llr_base = base_at_wrap(spec.llr_prb_stride, prb,
                                     2 * static_cast<uint32_t>(env.rng.range(1, 100)));
        break;
      default:
        spec.sinr_base = base_at_wrap(spec.sinr_prb_stride, prb, 0);
        break;
    }
    env.log.info(fmt("%s items of %s wrap past 0xffffffff at PRB %d", wrap_name(stream),
                     spec.describe().c_str(), prb));

    // Jobs run one at a time, because each of them uses the memory around address 0
    run_job_list(env, {spec}, fmt("16x8 IRC job with %s items across the wrap", wrap_name(stream)));
  }
}


// ABORT and SOFT_RESET on every cycle around the arrival of the second covariance item of a
// 16x8 IRC job, and on cycles spread over the factor of the first, each in a fresh run
// that repeats a probe run up to the kill

namespace {

struct CycleKill {
  bool soft_reset = false;
  uint64_t at = 0;
  uint64_t second = 0;

  // Queue the next job with ENABLE cleared and set ENABLE with the ABORT, so that the
  // next job starts while the aborted one drains
  bool restart = false;
};

std::function<void(Env&)> factor_edge_scenario(const CycleKill& kill,
                                               std::shared_ptr<std::vector<uint64_t>> arrivals) {
  return [kill, arrivals](Env& env) mutable {
    env.write(kRegCtrl, kCtrlEnable);
    JobSpec spec = irc_shape(16, 8, random_qm(env), 2, random_start(env, 6), 6, 1);
    draw_interference(env, spec, Covariance::kEstimated);
    const int victim = add_placed(env, spec);
    const JobSpec placed = env.jobs[victim].spec;
    JobSpec after = irc_shape(16, 8, random_qm(env), 4, random_start(env, 2), 2, 2);
    draw_interference(env, after, Covariance::kExact);

    if (!arrivals) {
      arrivals = std::make_shared<std::vector<uint64_t>>();
    }
    {
      const uint32_t last_beat = kBeatBytes * (kCovBeats16 - 1);
      env.axi.on_read_beat = [arrivals, placed, last_beat](uint8_t id, uint32_t addr, uint8_t,
                                                           uint64_t cycle) {
        if (id == kArIdHn && addr >= placed.noise_base &&
            (addr - placed.noise_base) % placed.noise_prb_stride == last_beat) {
          arrivals->push_back(cycle);
        }
      };
    }
    env.push(victim);
    int queued = -1;
    if (kill.restart) {
      wait_status(env, [](uint32_t status) { return status_jobs_active(status) == 1; }, kTimeout,
                  "start of the 16x8 IRC job");
      queued = queue_disabled(env, {after}).front();
    }
    if (kill.at != 0) {
      const uint32_t command = kill.soft_reset ? kCtrlSoftReset
                               : kill.restart  ? kCtrlAbort | kCtrlEnable
                                               : kCtrlAbort;
      write_at(env, kill.at, kRegCtrl, command);

      // The run must repeat the probe up to the kill
      if (kill.at > kill.second + 1 && (arrivals->size() < 2 || (*arrivals)[1] != kill.second)) {
        env.log.error(fmt("the second covariance item came in at cycle %lld, not %llu as in the "
                          "probe",
                          arrivals->size() < 2 ? -1LL : static_cast<long long>((*arrivals)[1]),
                          static_cast<unsigned long long>(kill.second)));
      }
      env.expect_killed(victim, kill.soft_reset ? oyx::kStatusSoftReset : oyx::kStatusAborted);
      env.wait_all(kTimeout, "record of the killed 16x8 IRC job");
      if (kill.soft_reset) {
        wait_soft_reset_done(env);
      }
    } else if (kill.restart) {
      env.wait_level(1, kTimeout, "record of the probe job");
      env.write(kRegCtrl, kCtrlEnable);
      env.wait_all(kTimeout, "probe jobs");
    } else {
      env.wait_all(kTimeout, "probe job");
    }
    env.axi.on_read_beat = nullptr;
    if (queued < 0) {
      run_job_list(env, {after}, "16x8 IRC job after the kill");
    }
  };
}

void factor_edge_sweep(Env& env, bool soft_reset, bool restart = false) {
  require_irc16(env);
  if (on_stand_in(env)) {
    env.log.info("the kills are placed by the block's read timing, so the model stand-in runs "
                 "the probe only");
  }
  auto arrivals = std::make_shared<std::vector<uint64_t>>();
  CycleKill probe;
  probe.restart = restart;
  if (!replay(env, "probe", factor_edge_scenario(probe, arrivals))) {
    return;
  }
  if (arrivals->size() < 2) {
    env.log.error(fmt("the probe saw %zu covariance items", arrivals->size()));
    return;
  }
  const uint64_t second = (*arrivals)[1];
  env.log.info(fmt("covariance items of PRBs 0 and 1 in at cycles %llu and %llu",
                   static_cast<unsigned long long>((*arrivals)[0]),
                   static_cast<unsigned long long>(second)));
  if (on_stand_in(env)) {
    return;
  }
  std::vector<uint64_t> cycles;
  for (uint64_t at = second - 6; at <= second + 24; ++at) {
    cycles.push_back(at);
  }
  for (uint64_t at = second + 40; at <= second + 1200; at += 40) {
    cycles.push_back(at);
  }
  int failed = 0;
  for (const uint64_t at : cycles) {
    const std::string label = fmt("%s in cycle %llu, %lld after the second covariance item",
                                  soft_reset ? "SOFT_RESET" : "ABORT",
                                  static_cast<unsigned long long>(at),
                                  static_cast<long long>(at) - static_cast<long long>(second));
    const CycleKill kill{soft_reset, at, second, restart};
    failed += replay(env, label, factor_edge_scenario(kill, nullptr)) ? 0 : 1;
  }
  env.log.info(fmt("%zu kill runs, %d failed", cycles.size(), failed));
}

}  // namespace

TB_TEST(rx16_irc_abort_factor_cycles, 40000000) { factor_edge_sweep(env, false); }

TB_TEST(rx16_irc_soft_reset_factor_cycles, 40000000) { factor_edge_sweep(env, true); }

TB_TEST(rx16_irc_abort_restart_factor_cycles, 40000000) { factor_edge_sweep(env, false, true); }


// IRC jobs at 16 antennas while the bus stops each channel in turn for hundreds of cycles:
// the H and covariance reads, the IQ reads, the read addresses and the write data

namespace {

void stop_channels(Env& env) {
  constexpr uint64_t kPeriod = 4000;
  const Env* clock = &env;
  env.axi.hold_read = [clock](uint8_t id) {
    const uint64_t phase = clock->cycle() % kPeriod;
    return id == kArIdHn ? phase < 1200 : (phase >= 2000 && phase < 2800);
  };
  env.axi.hold_arready = [](uint64_t cycle) {
    const uint64_t phase = cycle % kPeriod;
    return phase >= 3500 && phase < 3700;
  };
  env.axi.hold_wready_at = [](uint64_t cycle) {
    const uint64_t phase = cycle % kPeriod;
    return (phase >= 1000 && phase < 1800) || (phase >= 3000 && phase < 3300);
  };
  env.log.info("every 4000 cycles: ARID 0 beats held for 1200 cycles, ARID 1 beats for 800, "
               "WREADY for 800 and 300, ARREADY for 200");
}

void free_channels(Env& env) {
  env.axi.hold_read = nullptr;
  env.axi.hold_arready = nullptr;
  env.axi.hold_wready_at = nullptr;
}

}  // namespace

TB_TEST(rx16_irc_bus_stalls, 16000000) {
  require_irc16(env);
  stop_channels(env);

  std::vector<JobSpec> specs;
  JobSpec wide = irc_shape(16, 8, random_qm(env), 12, random_start(env, 20), 20, 6);
  draw_interference(env, wide, Covariance::kEstimated);
  specs.push_back(wide);
  JobSpec single = irc_shape(16, 8, random_qm(env), 14, random_start(env, 12), 12);
  draw_interference(env, single, Covariance::kMixed);
  specs.push_back(single);
  JobSpec interp = irc_shape(12, 6, random_qm(env), 12, random_start(env, 6), 6);
  draw_interp(env, interp);
  draw_interference(env, interp, Covariance::kExact);
  specs.push_back(interp);
  specs.push_back(job_shape(16, 8, random_qm(env), 12, random_start(env, 4), 4, 5));
  JobSpec narrow = irc_shape(9, 1, random_qm(env), 3, random_start(env, 1), 1);
  draw_interference(env, narrow, Covariance::kEstimated);
  specs.push_back(narrow);
  JobSpec factor_bound = irc_shape(16, 4, random_qm(env), 1, random_start(env, 16), 16);
  draw_interference(env, factor_bound, Covariance::kEstimated);
  specs.push_back(factor_bound);
  specs.push_back(wide);
  for (JobSpec& spec : specs) {
    draw_levels(env, spec, 15, 30, 3);
  }
  run_job_list(env, specs, "IRC jobs with the bus channels stopped in turn");
  free_channels(env);
}

// Every shape back to back with the bus channels stopped in turn

TB_TEST(rx16_irc_mix_every_shape_stalls, 80000000) {
  require_irc16(env);
  stop_channels(env);
  run_job_list(env, every_shape_specs(env), "every shape with the bus channels stopped in turn");
  free_channels(env);
}

// The recovery mix of wide IRC jobs with the bus channels stopped in turn

TB_TEST(rx16_irc_mix_random_recovery_stalls, 40000000) {
  require_irc16(env);
  stop_channels(env);
  random_recovery(env, 1.0, 0.3, 1.0);
  free_channels(env);
}


// Invalid IRC descriptors at M above 8 between 16x8 IRC jobs in flight

TB_TEST(rx16_irc_invalid_descriptors, 8000000) {
  require_irc16(env);
  struct Case {
    const char* rule;
    int m;
    int n;
    void (*apply)(JobSpec&);
  };
  const std::vector<Case> cases = {
      {"NOISE_BASE a multiple of 4 only", 16, 8, [](JobSpec& s) { s.noise_base += 4; }},
      {"NOISE_BASE a multiple of 16 only", 13, 5, [](JobSpec& s) { s.noise_base += 16; }},
      {"NOISE_PRB_STRIDE a multiple of 4 only", 16, 1, [](JobSpec& s) { s.noise_prb_stride += 4; }},
      {"NOISE_PRB_STRIDE a multiple of 16 only", 9, 8,
       [](JobSpec& s) { s.noise_prb_stride += 16; }},
      {"N = 9", 16, 8, [](JobSpec& s) { s.n = 9; }},
      {"N above M", 9, 8, [](JobSpec& s) { s.m = 7; }},
      {"INTERP with one occasion", 16, 4,
       [](JobSpec& s) {
         s.interp = true;
         s.two_occ = false;
         s.split = 0;
       }},
      {"PRB_START + PRB_COUNT above 273", 16, 8, [](JobSpec& s) { s.prb_start = 272; }},
  };
  env.write(kRegCtrl, kCtrlEnable);
  for (const Case& rule : cases) {
    JobSpec ahead = irc_shape(16, 8, random_qm(env), 12, random_start(env, 3), 3, 6);
    draw_interference(env, ahead, Covariance::kEstimated);
    push_job(env, ahead);

    JobSpec bad = irc_shape(rule.m, rule.n, random_qm(env), 4, random_start(env, 2), 2, 2);
    bad.interferers = 1;
    place(bad, env.next_window(), env.rng);
    rule.apply(bad);
    wait_queue_room(env, 1);
    const int job = env.add_job(bad, false);
    if (env.jobs[job].valid) {
      env.log.error(fmt("the model accepts an IRC descriptor with %s", rule.rule));
    }
    env.jobs[job].expected_status = oyx::kStatusInvalidDescriptor;
    env.log.info(fmt("invalid IRC descriptor between 16x8 IRC jobs: %s, %s", rule.rule,
                     env.jobs[job].spec.describe().c_str()));
    env.push(job);

    JobSpec behind = irc_shape(16, static_cast<int>(env.rng.range(1, 8)), random_qm(env), 2,
                               random_start(env, 2), 2, 1);
    draw_interference(env, behind, Covariance::kExact);
    push_job(env, behind);
  }
  env.wait_all(kTimeout * cases.size() * 3, "IRC jobs around invalid descriptors");
}


// Covariances at the edges of the 32-bit entry range at M above 8, a different kind on each
// PRB, some with full-scale random H

namespace {

enum class WideCov {
  kRankOneFull,
  kGramFull,
  kGarbage,
  kGarbagePositiveDiagonal,
  kAlternatingDiagonal,
  kDiagonalExtremes,
  kCount
};

int32_t signed_word(Env& env) { return static_cast<int32_t>(env.rng.u32()); }

// Lower triangle of R for one PRB
oyx::Mat wide_covariance(Env& env, int m, WideCov kind) {
  constexpr double kFull = 2147483647.0;
  oyx::Mat r(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  switch (kind) {
    case WideCov::kRankOneFull:
    case WideCov::kGramFull: {
      // R = X X^H with X of rank 1 or 24 columns, scaled so that the largest entry is full scale
      const int columns = kind == WideCov::kRankOneFull ? 1 : 24;
      std::vector<std::vector<std::pair<double, double>>> x(m);
      for (int row = 0; row < m; ++row) {
        for (int col = 0; col < columns; ++col) {
          x[row].push_back({env.rng.uniform() * 2.0 - 1.0, env.rng.uniform() * 2.0 - 1.0});
        }
      }
      std::vector<std::vector<std::pair<double, double>>> full(
          m, std::vector<std::pair<double, double>>(m));
      double largest = 0.0;
      for (int row = 0; row < m; ++row) {
        for (int col = 0; col <= row; ++col) {
          double re = 0.0;
          double im = 0.0;
          for (int k = 0; k < columns; ++k) {
            re += x[row][k].first * x[col][k].first + x[row][k].second * x[col][k].second;
            im += x[row][k].second * x[col][k].first - x[row][k].first * x[col][k].second;
          }
          full[row][col] = {re, im};
          largest = std::max({largest, std::abs(re), std::abs(im)});
        }
      }
      for (int row = 0; row < m; ++row) {
        for (int col = 0; col <= row; ++col) {
          r[row][col] = oyx::Cplx{std::llround(full[row][col].first / largest * kFull),
                                  std::llround(full[row][col].second / largest * kFull)};
        }
      }
      break;
    }
    case WideCov::kGarbage:
    case WideCov::kGarbagePositiveDiagonal:
      for (int row = 0; row < m; ++row) {
        for (int col = 0; col <= row; ++col) {
          r[row][col] = oyx::Cplx{signed_word(env), signed_word(env)};
        }
        if (kind == WideCov::kGarbagePositiveDiagonal) {
          r[row][row].re = static_cast<int64_t>(env.rng.range(1u << 30, 0x7FFFFFFFu));
        }
      }
      break;
    case WideCov::kAlternatingDiagonal:
      for (int row = 0; row < m; ++row) {
        r[row][row] = oyx::Cplx{row % 2 == 0 ? 0x7FFFFFFF : 1, 0};
        if (row > 0) {
          r[row][row - 1] = oyx::Cplx{row % 2 == 0 ? 1 : -1, 0};
        }
      }
      break;
    default:
      for (int row = 0; row < m; ++row) {
        const int64_t values[] = {0x7FFFFFFF, 1, -1, 0, -0x7FFFFFFF - 1, 1 << 20};
        r[row][row] = oyx::Cplx{values[env.rng.below(6)], signed_word(env)};
      }
      break;
  }
  return r;
}

void write_wide_covariance(Memory& memory, const JobSpec& spec, int prb, const oyx::Mat& r) {
  const uint32_t addr = noise_item_addr(spec, prb);
  for (int row = 0; row < spec.m; ++row) {
    for (int col = 0; col <= row; ++col) {
      memory.write32(addr + covariance_offset(row, col), static_cast<uint32_t>(r[row][col].re));
      memory.write32(addr + covariance_offset(row, col) + 4,
                     static_cast<uint32_t>(r[row][col].im));
    }
  }
}

}  // namespace

TB_TEST(rx16_irc_covariance_extremes, 8000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const std::vector<std::pair<int, int>> shapes = {{16, 8}, {16, 1}, {15, 4}, {9, 8}, {16, 5}};
  const int kinds = static_cast<int>(WideCov::kCount);
  int floored = 0;
  int diagonal = 0;
  for (const auto& dims : shapes) {
    for (const bool wild_h : {false, true}) {
      JobSpec spec = irc_shape(dims.first, dims.second, random_qm(env), 4,
                               random_start(env, kinds), kinds, 2);
      spec.snr_db = 20;
      place(spec, env.next_window(), env.rng);
      const JobTruth truth = estimate(env.memory, spec, env.rng);
      for (int index = 0; index < kinds; ++index) {
        const int prb = spec.prb_start + index;
        write_wide_covariance(env.memory, spec, prb,
                              wide_covariance(env, spec.m, static_cast<WideCov>(index)));
        if (!wild_h) {
          continue;
        }

        // Full-scale random H on both occasions
        for (int occ = 0; occ < 2; ++occ) {
          const uint32_t addr = h_item_addr(spec, prb, occ);
          for (int entry = 0; entry < spec.m * spec.n; ++entry) {
            env.memory.write32(addr + 4 * static_cast<uint32_t>(entry), env.rng.u32());
          }
        }
      }
      wait_queue_room(env, 2);
      const int job = add_with_truth(env, spec, truth);
      floored += env.jobs[job].expected.irc_floored_count;
      diagonal += env.jobs[job].expected.irc_diag_count;
      env.log.info(fmt("push %s with %s H, one covariance kind a PRB: model counts %d floored "
                       "and %d diagonal PRBs",
                       env.jobs[job].spec.describe().c_str(),
                       wild_h ? "full-scale random" : "estimated",
                       env.jobs[job].expected.irc_floored_count,
                       env.jobs[job].expected.irc_diag_count));
      env.push(job);

      JobSpec normal = irc_shape(spec.m, spec.n, random_qm(env), 2, random_start(env, 2), 2, 1);
      draw_interference(env, normal, Covariance::kExact);
      push_job(env, normal);
    }
  }
  env.log.info(fmt("model: %d floored and %d diagonal PRBs in all", floored, diagonal));
  env.wait_all(kTimeout * shapes.size() * 4, "IRC jobs with extreme covariances");
}


// Random mix at M above 8 whose IRC PRBs each draw a covariance kind, from estimated to
// full-range garbage, so that the factor changes mode from PRB to PRB and job to job

TB_TEST(rx16_irc_mix_covariance_kinds, 16000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  env.axi.profile.read_latency_min = static_cast<int>(env.rng.range(1, 150));
  env.axi.profile.wready_gap = env.rng.uniform() * 0.5;
  env.log.info(fmt("read latency %d to %d, WREADY gap %.2f", env.axi.profile.read_latency_min,
                   env.axi.profile.read_latency_max, env.axi.profile.wready_gap));
  const int kinds = static_cast<int>(WideCov::kCount);
  for (int index = 0; index < 24; ++index) {
    const int m = static_cast<int>(env.rng.range(9, 16));
    const int n = static_cast<int>(env.rng.range(1, 8));
    const int s = static_cast<int>(env.rng.range(1, 14));
    const int count = static_cast<int>(env.rng.range(1, 6));
    JobSpec spec = job_shape(m, n, random_qm(env), s, random_start(env, count), count,
                             random_split(env, s));
    if (s > 1 && env.rng.chance(0.3)) {
      draw_interp(env, spec);
    }
    draw_levels(env, spec, 0, 30, 3);
    if (index % 4 == 3) {
      push_job(env, spec);
      continue;
    }
    draw_interference(env, spec, Covariance::kEstimated);
    place(spec, env.next_window(), env.rng);
    const JobTruth truth = estimate(env.memory, spec, env.rng);
    for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
      const int kind = static_cast<int>(env.rng.below(kinds + 2));
      if (kind < kinds) {
        write_wide_covariance(env.memory, spec, prb,
                              wide_covariance(env, spec.m, static_cast<WideCov>(kind)));
      }
    }
    wait_queue_room(env, 1);
    const int job = add_with_truth(env, spec, truth);
    env.log.info(fmt("push %s: model counts %d floored and %d diagonal PRBs",
                     env.jobs[job].spec.describe().c_str(),
                     env.jobs[job].expected.irc_floored_count,
                     env.jobs[job].expected.irc_diag_count));
    env.push(job);
  }
  env.wait_all(kTimeout * 24, "IRC mix of covariance kinds");
}


// 16x8 IRC jobs with zero input strides, so that every PRB reads the same items, and with
// PRB or symbol strides that step down through memory

namespace {

// Negate a stride and move the base so that the items of the job's PRBs keep their footprint
void step_down(uint32_t* base, uint32_t* stride, int last) {
  *base += static_cast<uint32_t>(last) * *stride;
  *stride = 0u - *stride;
}

}  // namespace

TB_TEST(rx16_irc_strides, 8000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  for (int layout = 0; layout < 3; ++layout) {
    JobSpec spec = irc_shape(16, 8, random_qm(env), 6, random_start(env, 5), 5, 3);
    draw_interference(env, spec, Covariance::kEstimated);
    draw_levels(env, spec, 15, 30, 3);
    place(spec, env.next_window(), env.rng);
    const int last_prb = spec.prb_start + spec.prb_count - 1;
    const char* what = "";
    switch (layout) {
      case 0:
        what = "H, covariance and IQ PRB strides of zero";
        spec.h_prb_stride = 0;
        spec.noise_prb_stride = 0;
        spec.iq_prb_stride = 0;
        break;
      case 1:
        what = "every PRB stride stepping down";
        step_down(&spec.h_base, &spec.h_prb_stride, last_prb);
        step_down(&spec.noise_base, &spec.noise_prb_stride, last_prb);
        step_down(&spec.iq_base, &spec.iq_prb_stride, last_prb);
        step_down(&spec.llr_base, &spec.llr_prb_stride, last_prb);
        step_down(&spec.sinr_base, &spec.sinr_prb_stride, last_prb);
        break;
      default:
        what = "IQ and LLR symbol strides and the H occasion stride stepping down";
        step_down(&spec.iq_base, &spec.iq_sym_stride, spec.s - 1);
        step_down(&spec.llr_base, &spec.llr_sym_stride, spec.s - 1);
        step_down(&spec.h_base, &spec.h_occ_stride, 1);
        break;
    }
    env.log.info(fmt("%s: %s", what, spec.describe().c_str()));
    push_job(env, spec);
  }
  env.wait_all(kTimeout * 3, "16x8 IRC jobs with zero and negative strides");
}


// ABORT or SOFT_RESET in the cycles around the one in which a covariance read error of a
// 16x8 IRC job counts: the kill wins only before it, and the read error from that cycle on

namespace {

void kill_meets_cov_error(Env& env, uint32_t command) {
  require_irc16(env);
  const int kill_status = command == kCtrlSoftReset ? oyx::kStatusSoftReset
                                                    : oyx::kStatusAborted;
  JobSpec spec = irc_shape(16, 8, 6, 4, random_start(env, 6), 6, 2);
  spec.covariance = Covariance::kEstimated;
  spec.interferers = 2;
  JobSpec after = irc_shape(16, 4, 4, 2, random_start(env, 2), 2, 1);
  after.covariance = Covariance::kExact;
  after.interferers = 1;
  const int beat = static_cast<int>(env.rng.below(kCovBeats16));
  const int index = static_cast<int>(env.rng.range(1, 4));
  const uint8_t resp = env.rng.chance(0.5) ? kRespSlverr : kRespDecerr;

  // Probe: the cycle in which the chosen covariance beat is accepted
  uint32_t addr = 0;
  uint64_t handshake = 0;
  const bool probed = replay(env, "probe without errors", [&](Env& run) {
    run.write(kRegCtrl, kCtrlEnable);
    const int job = add_placed(run, spec);
    addr = noise_item_addr(run.jobs[job].spec, run.jobs[job].spec.prb_start + index) +
           kBeatBytes * static_cast<uint32_t>(beat);
    run.axi.on_read_beat = [&](uint8_t id, uint32_t beat_addr, uint8_t, uint64_t cycle) {
      if (id == kArIdHn && beat_addr == addr && handshake == 0) {
        handshake = cycle;
      }
    };
    run.push(job);
    run.wait_all(kTimeout, "clean 16x8 IRC job");
    run.axi.on_read_beat = nullptr;
  });
  if (!probed || handshake == 0) {
    env.log.error("the probe did not read the chosen covariance beat");
    return;
  }
  const uint64_t counted = handshake + 1;
  env.log.info(fmt("%s on covariance beat %d of PRB index %d at 0x%08x, accepted in cycle %llu",
                   resp_name(resp), beat, index, addr,
                   static_cast<unsigned long long>(handshake)));
  if (on_stand_in(env)) {
    env.log.info("the model stand-in does not count errors and commands on the cycles of the "
                 "block, so it runs the probe only");
    return;
  }

  for (const int offset : {-2, -1, 0, 1, 2}) {
    const uint64_t at = counted + static_cast<uint64_t>(static_cast<int64_t>(offset));
    const int want = offset < 0 ? kill_status : oyx::kStatusAxiReadError;
    replay(env,
           fmt("CTRL 0x%02x %d cycles from the cycle in which the error counts", command, offset),
           [&](Env& run) {
             run.axi.add_error(ErrorRange{addr, addr, resp, true, false});
             run.write(kRegCtrl, kCtrlEnable);
             const int job = add_placed(run, spec);
             run.push(job);
             write_at(run, at, kRegCtrl, kCtrlEnable | command);
             run.expect_killed(job, want);
             run.wait_all(kTimeout, "killed 16x8 IRC job");
             if (run.axi.error_events.empty() || run.axi.error_events.front().cycle != handshake) {
               run.log.error(fmt("the run did not repeat the probe: error response at cycle %lld, "
                                 "expected %llu",
                                 run.axi.error_events.empty()
                                     ? -1LL
                                     : static_cast<long long>(run.axi.error_events.front().cycle),
                                 static_cast<unsigned long long>(handshake)));
             }
             if (command == kCtrlSoftReset) {
               wait_soft_reset_done(run);
             }
             run.axi.clear_errors();
             run_job_list(run, {after}, "16x4 IRC job after the kill");
           });
  }
}

}  // namespace

TB_TEST(rx16_irc_meet_abort_cov_error, 8000000) { kill_meets_cov_error(env, kCtrlAbort); }

TB_TEST(rx16_irc_meet_soft_reset_cov_error, 8000000) {
  kill_meets_cov_error(env, kCtrlSoftReset);
}


// Covariances whose off-diagonal entries of one late row are at full scale over a small
// diagonal, so that every L word of that row saturates and the row's pivot sum passes 2^50

namespace {

constexpr int32_t kWildDiagonal = 1000000;
constexpr int32_t kWildMax = 0x7FFFFFFF;
constexpr int64_t kL24Max = (int64_t{1} << 23) - 1;
constexpr int64_t kL24Min = -(int64_t{1} << 23);

struct WildRow {
  int m;
  int n;
  int row;
  int32_t value;
};

// Largest sum over k of abs(L[i][k])^2 of any row of any factor the model forms. Only the
// wild row has nonzero L words, so the sum of their squares is that row's pivot sum.
class RowSumProbe : public oyx::RangeProbe {
 public:
  void note(const char* name, int64_t value) override {
    const std::string quantity = name;
    if (quantity == "irc_e") {
      sum_ = 0;
    } else if (quantity == "irc_L") {
      const int64_t word = std::clamp(value, kL24Min, kL24Max);
      sum_ += word * word;
      largest_ = std::max(largest_, sum_);
    }
  }

  int64_t largest() const { return largest_; }

 private:
  int64_t sum_ = 0;
  int64_t largest_ = 0;
};

class RowSumScope {
 public:
  explicit RowSumScope(RowSumProbe* probe) { oyx::set_range_probe(probe); }
  ~RowSumScope() { oyx::set_range_probe(nullptr); }
  RowSumScope(const RowSumScope&) = delete;
  RowSumScope& operator=(const RowSumScope&) = delete;
};

uint32_t random_12_bit_sample(Env& env) {
  const uint32_t re = static_cast<uint16_t>(static_cast<int16_t>(env.rng.range(-2048, 2047)));
  const uint32_t im = static_cast<uint16_t>(static_cast<int16_t>(env.rng.range(-2048, 2047)));
  return re | (im << 16);
}

// Write H and IQ of random 12-bit parts on every PRB of a placed job
void write_random_h_and_iq(Env& env, const JobSpec& spec) {
  const int occasions = spec.two_occ ? 2 : 1;
  const int pitch = iq_pitch(spec.m);
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    for (int occ = 0; occ < occasions; ++occ) {
      const uint32_t addr = h_item_addr(spec, prb, occ);
      for (int entry = 0; entry < spec.m * spec.n; ++entry) {
        env.memory.write32(addr + 4 * static_cast<uint32_t>(entry), random_12_bit_sample(env));
      }
    }
    for (int sym = 0; sym < spec.s; ++sym) {
      const uint32_t addr = iq_item_addr(spec, prb, sym);
      for (int sample = 0; sample < kRePerPrb * pitch; ++sample) {
        env.memory.write32(addr + 4 * static_cast<uint32_t>(sample), random_12_bit_sample(env));
      }
    }
  }
}

// Write the whole covariance item of one PRB: the diagonal at 1,000,000, the entries left
// of the diagonal in `row` at `value` in both parts, and zero elsewhere
void write_wild_covariance(Memory& memory, const JobSpec& spec, int prb, int row, int32_t value) {
  const uint32_t addr = noise_item_addr(spec, prb);
  for (int i = 0; i < spec.m; ++i) {
    for (int j = 0; j <= i; ++j) {
      const int32_t re = i == j ? kWildDiagonal : i == row ? value : 0;
      const int32_t im = i != j && i == row ? value : 0;
      memory.write32(addr + covariance_offset(i, j), static_cast<uint32_t>(re));
      memory.write32(addr + covariance_offset(i, j) + 4, static_cast<uint32_t>(im));
    }
  }
}

std::string wild_value_name(int32_t value) {
  switch (value) {
    case kWildMax:
      return "2^31 - 1";
    case -kWildMax:
      return "-(2^31 - 1)";
    case 1 << 20:
      return "2^20";
    default:
      return fmt("%d", value);
  }
}

// Add a placed job whose PRBs `first_wild` to `last_wild` carry the wild row and the others
// a random diagonal covariance, and check on the model that the wild row's sum passes 2^50
int add_wild_job(Env& env, const JobSpec& spec, const WildRow& wild, int first_wild,
                 int last_wild) {
  write_random_h_and_iq(env, spec);
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    if (prb >= first_wild && prb <= last_wild) {
      write_wild_covariance(env.memory, spec, prb, wild.row, wild.value);
    } else {
      const uint32_t addr = noise_item_addr(spec, prb);
      for (int i = 0; i < spec.m; ++i) {
        for (int j = 0; j <= i; ++j) {
          const uint32_t diagonal = static_cast<uint32_t>(env.rng.range(1 << 16, 1 << 24));
          env.memory.write32(addr + covariance_offset(i, j), i == j ? diagonal : 0);
          env.memory.write32(addr + covariance_offset(i, j) + 4, 0);
        }
      }
    }
  }

  RowSumProbe probe;
  int job = 0;
  {
    RowSumScope scope(&probe);
    job = add_with_truth(env, spec, JobTruth{});
  }
  const double bits = probe.largest() > 0 ? std::log2(static_cast<double>(probe.largest())) : 0.0;
  env.log.info(fmt("%s: row %d at %s over a diagonal of 1,000,000 in PRBs %d to %d, model "
                   "row sum 2^%.2f, %d diagonal PRBs",
                   env.jobs[job].spec.describe().c_str(), wild.row,
                   wild_value_name(wild.value).c_str(), first_wild, last_wild, bits,
                   env.jobs[job].expected.irc_diag_count));
  if (probe.largest() < (int64_t{1} << 50)) {
    env.log.error(fmt("the wild row %d of M = %d reaches only 2^%.2f in the model, not 2^50",
                      wild.row, wild.m, bits));
  }
  return job;
}

JobSpec wild_shape(Env& env, const WildRow& wild, int qm, int s, int prb_count) {
  JobSpec spec = irc_shape(wild.m, wild.n, qm, s, random_start(env, prb_count), prb_count);
  place(spec, env.next_window(), env.rng);
  return spec;
}

}  // namespace

// The 16x2 job whose row 15 of 2^31 - 1 took the factor sum past 2^50

TB_TEST(rx16_irc_row_sum_16x2, 2000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const WildRow wild{16, 2, 15, kWildMax};
  const JobSpec spec = wild_shape(env, wild, 2, 1, 1);
  const int job = add_wild_job(env, spec, wild, spec.prb_start, spec.prb_start);
  env.push(job);
  env.wait_all(kTimeout, "16x2 IRC job with a full-scale row 15");
}

// Wild rows at M of 12, 13, 15 and 16 with both signs and at 2^20, back to back

TB_TEST(rx16_irc_row_sum_sweep, 4000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const WildRow cases[] = {
      {12, 4, 11, kWildMax},  {13, 8, 12, kWildMax},  {15, 3, 14, kWildMax},
      {16, 8, 12, kWildMax},  {16, 5, 14, kWildMax},  {16, 2, 15, -kWildMax},
      {16, 1, 15, 1 << 20},   {12, 6, 11, -kWildMax}, {13, 2, 12, -kWildMax},
      {16, 8, 15, 1 << 20},
  };
  for (const WildRow& wild : cases) {
    const int s = static_cast<int>(env.rng.range(1, 2));
    const int count = static_cast<int>(env.rng.range(1, 2));
    const JobSpec spec = wild_shape(env, wild, random_qm(env), s, count);
    wait_queue_room(env, 1);
    env.push(add_wild_job(env, spec, wild, spec.prb_start, spec.prb_start + count - 1));
  }
  JobSpec after = irc_shape(16, 8, random_qm(env), 2, random_start(env, 2), 2, 1);
  draw_interference(env, after, Covariance::kEstimated);
  push_job(env, after);
  env.wait_all(kTimeout * 11, "IRC jobs with full-scale late rows");
}

// SLVERR on a beat of row 12 of the one covariance item of a 13-antenna job whose row 12 is
// at full scale, then an ordinary 13-antenna IRC job that must be bit-exact

TB_TEST(rx16_irc_row_sum_cov_slverr, 4000000) {
  require_irc16(env);
  env.write(kRegCtrl, kCtrlEnable);
  const WildRow wild{13, 4, 12, kWildMax};

  // Beats 19 to 22 of the 23 hold entries of row 12 (bytes 624 to 727)
  struct Site {
    int prb_index;
    int beat;
  };
  const Site sites[] = {{0, 19}, {0, 22}, {2, 20}, {1, 21}};
  for (const Site& site : sites) {
    const JobSpec spec = wild_shape(env, wild, random_qm(env), 2, 4);
    const int prb = spec.prb_start + site.prb_index;
    const uint32_t addr =
        noise_item_addr(spec, prb) + kBeatBytes * static_cast<uint32_t>(site.beat);
    env.axi.add_error(ErrorRange{addr, addr, kRespSlverr, true, false});
    const int job = add_wild_job(env, spec, wild, prb, prb);
    env.expect_killed(job, oyx::kStatusAxiReadError);
    env.log.info(fmt("SLVERR on covariance beat %d of PRB %d at 0x%08x", site.beat, prb, addr));
    env.push(job);

    JobSpec next = irc_shape(13, 4, random_qm(env), 2, random_start(env, 2), 2, 1);
    draw_interference(env, next, Covariance::kEstimated);
    push_job(env, next);
    env.wait_all(kTimeout * 2, "13x4 IRC job killed by SLVERR and the job after it");
    env.axi.clear_errors();
  }
}

}  // namespace tb
