// Saturation and clamp tests

#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kSatJobTimeout = 400000;
constexpr int64_t kSinr8Limit = (1 << 24) - 1;
constexpr int64_t kWeightExponentClamp = 32;

using HFunc = std::function<oyx::Cplx(int prb, int occ, int row, int col)>;
using NoiseFunc = std::function<uint32_t(int prb)>;
using IqFunc = std::function<oyx::Cplx(int prb, int sym, int re, int row)>;

// A job whose H, noise and IQ the test writes itself
struct DirectedJob {
  JobSpec spec;
  HFunc h;
  NoiseFunc noise;
  IqFunc iq;
};

// Smallest and largest value of every quantity the model notes
class RangeWatch : public oyx::RangeProbe {
 public:
  void note(const char* name, int64_t value) override {
    auto found = ranges_.find(name);
    if (found == ranges_.end()) {
      ranges_[name] = {value, value};
    } else {
      found->second.first = std::min(found->second.first, value);
      found->second.second = std::max(found->second.second, value);
    }
  }

  bool seen(const std::string& name) const { return ranges_.count(name) != 0; }
  int64_t lowest(const std::string& name) const { return ranges_.at(name).first; }
  int64_t highest(const std::string& name) const { return ranges_.at(name).second; }

 private:
  std::map<std::string, std::pair<int64_t, int64_t>> ranges_;
};

// Hand the model a probe for one scope, so no probe outlives its test
class ProbeScope {
 public:
  explicit ProbeScope(oyx::RangeProbe* probe) { oyx::set_range_probe(probe); }
  ~ProbeScope() { oyx::set_range_probe(nullptr); }
  ProbeScope(const ProbeScope&) = delete;
  ProbeScope& operator=(const ProbeScope&) = delete;
};

uint32_t pack(const oyx::Cplx& value) {
  return static_cast<uint16_t>(value.re) |
         (static_cast<uint32_t>(static_cast<uint16_t>(value.im)) << 16);
}

void write_inputs(Env& env, const DirectedJob& job) {
  const JobSpec& spec = job.spec;
  const int occasions = spec.two_occ ? 2 : 1;
  const int pitch = iq_pitch(spec.m);
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    for (int occ = 0; occ < occasions; ++occ) {
      const uint32_t h_addr = h_item_addr(spec, prb, occ);
      for (int row = 0; row < spec.m; ++row) {
        for (int col = 0; col < spec.n; ++col) {
          env.memory.write32(h_addr + static_cast<uint32_t>(row * spec.n + col) * 4,
                             pack(job.h(prb, occ, row, col)));
        }
      }
    }
    env.memory.write32(noise_item_addr(spec, prb), job.noise(prb));
    for (int sym = 0; sym < spec.s; ++sym) {
      const uint32_t iq_addr = iq_item_addr(spec, prb, sym);
      for (int re = 0; re < kRePerPrb; ++re) {
        for (int row = 0; row < pitch; ++row) {
          const uint32_t addr = iq_addr + static_cast<uint32_t>(re * pitch + row) * 4;
          env.memory.write32(addr, row < spec.m ? pack(job.iq(prb, sym, re, row)) : env.rng.u32());
        }
      }
    }
  }
}

// Place, write, push and check the jobs back to back
void run_directed(Env& env, std::vector<DirectedJob> jobs, RangeWatch& watch,
                  const std::string& what) {
  env.write(kRegCtrl, kCtrlEnable);
  for (DirectedJob& job : jobs) {
    place(job.spec, env.next_window(), env.rng);
    write_inputs(env, job);
    while (env.pending() >= kQueueEntries - 1) {
      env.poll();
    }
    int index = 0;
    {
      ProbeScope scope(&watch);
      index = env.add_job(job.spec, false);
    }
    env.log.info(fmt("push %s", env.jobs[index].spec.describe().c_str()));
    env.push(index);
  }
  env.wait_all(kSatJobTimeout * jobs.size(), what);
}

// Fail the test when the model did not reach a limit that the stimulus aims at
void expect_reached(Env& env, const RangeWatch& watch, const std::string& name, bool highest,
                    int64_t limit) {
  if (!watch.seen(name)) {
    env.log.error(fmt("the model noted no %s", name.c_str()));
    return;
  }
  const int64_t value = highest ? watch.highest(name) : watch.lowest(name);
  const bool reached = highest ? value >= limit : value <= limit;
  if (!reached) {
    env.log.error(fmt("%s %s is %lld, the stimulus aims at %lld", highest ? "largest" : "smallest",
                      name.c_str(), static_cast<long long>(value), static_cast<long long>(limit)));
    return;
  }
  env.log.info(fmt("model reaches %s %s %lld", highest ? "largest" : "smallest", name.c_str(),
                   static_cast<long long>(value)));
}

JobSpec small_job(int m, int n, int qm, int s, int prb_start, int prb_count) {
  JobSpec spec;
  spec.m = m;
  spec.n = n;
  spec.qm = qm;
  spec.s = s;
  spec.prb_start = prb_start;
  spec.prb_count = prb_count;
  return spec;
}

oyx::Cplx random_sample(Env& env, int amplitude) {
  return oyx::Cplx{env.rng.range(-amplitude, amplitude), env.rng.range(-amplitude, amplitude)};
}

// Noise variance for which the zero column of a 2x2 task gives a live or a dead layer
uint32_t zero_column_noise(Env& env, const oyx::Mat& h, bool dead) {
  for (uint32_t s2 = 1; s2 < 100000; ++s2) {
    const oyx::TaskOut task = oyx::run_task(2, 2, 2, h, s2);
    const oyx::LayerOut& layer = task.layers[1];
    const bool zero_row = std::all_of(layer.g.begin(), layer.g.end(), [](const oyx::Cplx& g) {
      return g.re == 0 && g.im == 0;
    });
    if (task.singular) {
      continue;
    }
    if (dead ? layer.dead : (!layer.dead && zero_row)) {
      env.log.info(fmt("zero column: noise %u gives a %s layer", s2, dead ? "dead" : "zero-row"));
      return s2;
    }
  }
  env.log.error(
      fmt("no noise value gives a %s layer for the zero column", dead ? "dead" : "zero-row"));
  throw TestAbort();
}

}  // namespace

// Scaling, pivot shifts, noise floor, dead and all-zero layers
TB_TEST(sat_scaling_limits, 4000000) {
  RangeWatch watch;
  std::vector<DirectedJob> jobs;

  // Pick the noise of the zero-column PRBs from the model
  const oyx::Mat zero_column = {{oyx::Cplx{300, -200}, oyx::Cplx{0, 0}},
                                {oyx::Cplx{50, 70}, oyx::Cplx{0, 0}}};
  const uint32_t live_noise = zero_column_noise(env, zero_column, false);
  const uint32_t dead_noise = zero_column_noise(env, zero_column, true);

  // One 2x2 PRB per case:
  //   0: zero column under the largest noise (v = -2, pivot shift -1)
  //   1: a single unit entry and zero noise (v = 23, column shift 31)
  //   2: zero H and zero noise (zero variance, singular pivot)
  //   3 and 4: zero column with a live all-zero row, then a dead layer
  //   5: random H with noise above the floor
  DirectedJob cases;
  cases.spec = small_job(2, 2, 4, 2, 40, 6);
  const int first = cases.spec.prb_start;
  const oyx::Cplx random_h[2][2] = {{random_sample(env, 3000), random_sample(env, 3000)},
                                    {random_sample(env, 3000), random_sample(env, 3000)}};
  cases.h = [first, zero_column, random_h](int prb, int, int row, int col) -> oyx::Cplx {
    switch (prb - first) {
      case 0:
        return (row == 0 && col == 0) ? oyx::Cplx{5, 0} : oyx::Cplx{0, 0};
      case 1:
        return (row == 0 && col == 0) ? oyx::Cplx{1, 0} : oyx::Cplx{0, 0};
      case 2:
        return oyx::Cplx{0, 0};
      case 3:
      case 4:
        return zero_column[row][col];
      default:
        return random_h[row][col];
    }
  };
  cases.noise = [first, live_noise, dead_noise](int prb) -> uint32_t {
    const uint32_t noise[6] = {0xFFFFFFFFu, 0, 0, live_noise, dead_noise, 1u << 30};
    return noise[prb - first];
  };
  cases.iq = [&env](int, int, int, int) { return random_sample(env, 4000); };
  jobs.push_back(cases);

  // Full-scale column on 8 rows and zero noise (column shift 4, SINR clamp)
  DirectedJob full_scale;
  full_scale.spec = small_job(8, 1, 8, 1, 200, 1);
  full_scale.h = [](int, int, int, int) { return oyx::Cplx{-32768, -32768}; };
  full_scale.noise = [](int) { return 0u; };
  full_scale.iq = [&env](int, int, int, int) { return random_sample(env, 30000); };
  jobs.push_back(full_scale);

  env.log.info("running the scaling and pivot limit jobs");
  run_directed(env, jobs, watch, "scaling limits");

  expect_reached(env, watch, "v", false, -2);
  expect_reached(env, watch, "v", true, 23);
  expect_reached(env, watch, "b_n", false, 4);
  expect_reached(env, watch, "b_n", true, 31);
  expect_reached(env, watch, "s", false, -1);
  expect_reached(env, watch, "sinr8", true, kSinr8Limit);
  expect_reached(env, watch, "we0", true, kWeightExponentClamp);

  // Check every RECIP input of the SINR step that can round below 256. Smaller
  // inputs give larger reciprocals, so this shows the low SINR clamp never engages.
  env.log.info("checking rnd(RECIP(X), 14) for every X in [2^23, 2^24)");
  uint32_t lowest = 0xFFFFFFFFu;
  for (uint32_t x = 1u << 23; x < (1u << 24); ++x) {
    lowest = std::min(lowest, (oyx::recip(x) + (1u << 13)) >> 14);
  }
  if (lowest < 256) {
    env.log.error(fmt("rnd(RECIP(X), 14) reaches %u, so the low SINR clamp can engage", lowest));
  } else {
    env.log.info(fmt("smallest rnd(RECIP(X), 14) is %u", lowest));
  }
}

// Filter mantissa above the 16-bit range
TB_TEST(sat_filter_gain, 2000000) {
  // A 1x1 channel of 8192 + j h_im at zero noise puts the row mantissa just
  // below 2^23 and the gain mantissa just below 2^24, so G rounds to 32768
  struct GainWatch : oyx::RangeProbe {
    int64_t gm = 0;
    int64_t largest = 0;
    void note(const char* name, int64_t value) override {
      const std::string key = name;
      if (key == "gm") {
        gm = value;
      } else if (key == "S") {
        largest = std::max(largest, value < 0 ? -value : value);
      }
    }
  };

  // Find the imaginary parts whose G rounds past 32767 in the model
  std::vector<int> found;
  for (int im = 1; im < 400 && found.size() < 3; ++im) {
    GainWatch gain;
    {
      ProbeScope scope(&gain);
      const oyx::Mat h = {{oyx::Cplx{8192, im}}};
      oyx::run_task(1, 1, 2, h, 0);
    }
    int length = 0;
    for (int64_t v = gain.largest; v != 0; v >>= 1) {
      ++length;
    }
    const int shift = length - 23;
    const __int128 row = shift > 0 ? (gain.largest + (int64_t{1} << (shift - 1))) >> shift
                                   : static_cast<__int128>(gain.largest) << -shift;
    const __int128 product = (row * gain.gm + (int64_t{1} << 31)) >> 32;
    if (product > 32767) {
      env.log.info(fmt("model: H = 8192 + j%d gives a filter mantissa of %lld before saturation",
                       im, static_cast<long long>(product)));
      found.push_back(im);
    }
  }
  if (found.empty()) {
    env.log.error("no 1x1 channel of the search saturates the filter mantissa in the model");
    return;
  }

  // One PRB per channel found, with ordinary samples
  DirectedJob job;
  job.spec = small_job(1, 1, 2, 3, 100, static_cast<int>(found.size()));
  const int first = job.spec.prb_start;
  job.h = [first, found](int prb, int, int, int) {
    return oyx::Cplx{8192, found[static_cast<size_t>(prb - first)]};
  };
  job.noise = [](int) { return 0u; };
  job.iq = [&env](int, int, int, int) { return random_sample(env, 9000); };

  RangeWatch watch;
  env.log.info("running the filter mantissa job");
  run_directed(env, {job}, watch, "filter mantissa");
  expect_reached(env, watch, "G", true, 32767);
}

// Equalized symbols at both 16-bit limits and LLRs clipped both ways
TB_TEST(sat_symbols, 4000000) {
  std::vector<DirectedJob> jobs;

  // Samples at the corners of the IQ range, far beyond a weak channel
  const oyx::Cplx corners[4] = {{32767, 32767}, {-32768, -32768}, {32767, -32768}, {-32768, 32767}};
  auto corner_or_random = [&env, corners](int re, int amplitude) {
    return re < 4 ? corners[re] : random_sample(env, amplitude);
  };

  // 1x1 256-QAM at high SINR
  DirectedJob single;
  single.spec = small_job(1, 1, 8, 2, 7, 2);
  single.h = [](int, int, int, int) { return oyx::Cplx{200, 0}; };
  single.noise = [](int) { return 1u; };
  single.iq = [corner_or_random](int, int, int re, int) { return corner_or_random(re, 32767); };
  jobs.push_back(single);

  // 2x2 QPSK, both layers weak against the samples
  DirectedJob pair;
  pair.spec = small_job(2, 2, 2, 1, 50, 1);
  pair.h = [](int, int, int row, int col) {
    return row == col ? oyx::Cplx{300, 40} : oyx::Cplx{-20, 10};
  };
  pair.noise = [](int) { return 10u; };
  pair.iq = [corner_or_random](int, int, int re, int) { return corner_or_random(re, 32767); };
  jobs.push_back(pair);

  // 8x8 64-QAM, weak random channel and full-scale random samples
  DirectedJob wide;
  wide.spec = small_job(8, 8, 6, 1, 272, 1);
  const int seed_row = static_cast<int>(env.rng.below(8));
  wide.h = [&env, seed_row](int, int, int row, int col) {
    const oyx::Cplx sample = random_sample(env, 400);
    return row == (col + seed_row) % 8 ? oyx::Cplx{sample.re + 1500, sample.im} : sample;
  };
  wide.noise = [](int) { return 100u; };
  wide.iq = [&env](int, int, int, int) { return random_sample(env, 32767); };
  jobs.push_back(wide);

  RangeWatch watch;
  env.log.info("running the symbol and LLR limit jobs");
  run_directed(env, jobs, watch, "symbol limits");

  expect_reached(env, watch, "x", true, 32767);
  expect_reached(env, watch, "x", false, -32768);
  expect_reached(env, watch, "llr", true, 128);
  expect_reached(env, watch, "llr", false, -128);
}

}  // namespace tb
