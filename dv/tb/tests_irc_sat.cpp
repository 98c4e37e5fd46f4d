// Top-level tests of the IRC factor and fold clamps

#include <algorithm>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int64_t kWxMax = (int64_t{1} << 23) - 1;
constexpr int64_t kWxMin = -(int64_t{1} << 23);

struct Entry {
  int row;
  int col;
  int32_t re;
  int32_t im;
};

struct SatCase {
  const char* what;
  int m;
  std::vector<Entry> entries;
};

// rnd(value, bits) of the specification: add half an LSB, then shift right
int64_t rnd(int64_t value, int bits) { return (value + (int64_t{1} << (bits - 1))) >> bits; }

bool beyond_24(int64_t value) { return value > kWxMax || value < kWxMin; }

bool at_limit(const oyx::Cplx& value) {
  return value.re == kWxMax || value.re == kWxMin || value.im == kWxMax || value.im == kWxMin;
}

// Replace the covariance of every PRB of a placed job, zero but for the listed entries
void write_covariance(Memory& memory, const JobSpec& spec, const std::vector<Entry>& entries) {
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    const uint32_t addr = noise_item_addr(spec, prb);
    for (int row = 0; row < spec.m; ++row) {
      for (int col = 0; col <= row; ++col) {
        memory.write32(addr + covariance_offset(row, col), 0);
        memory.write32(addr + covariance_offset(row, col) + 4, 0);
      }
    }
    for (const Entry& entry : entries) {
      memory.write32(addr + covariance_offset(entry.row, entry.col),
                     static_cast<uint32_t>(entry.re));
      memory.write32(addr + covariance_offset(entry.row, entry.col) + 4,
                     static_cast<uint32_t>(entry.im));
    }
  }
}

oyx::Mat covariance_matrix(int m, const std::vector<Entry>& entries) {
  oyx::Mat r(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  for (const Entry& entry : entries) {
    r[entry.row][entry.col] = oyx::Cplx{entry.re, entry.im};
  }
  return r;
}

// Report the factor limits that the model reaches on row 1, from the formulas of the
// specification on the model's e, u, L and Wx
struct Reached {
  bool p = false;
  bool l = false;
  bool s = false;
  bool wx = false;
};

Reached reached_limits(int m, const std::vector<Entry>& entries, Env& env, const char* what) {
  const oyx::Mat r = covariance_matrix(m, entries);
  const oyx::FactorOut factor = oyx::wht_factor(m, r);
  Reached reached;

  // P and L of entry (1, 0): P = R[1][0] 2^(2e), L = rnd(sat_24(rnd(P, 24 - u_0)) y_0, 22)
  const int64_t scale = int64_t{1} << (2 * factor.e);
  const int64_t p_re = r[1][0].re * scale;
  const int64_t p_im = r[1][0].im * scale;
  const int shift = 24 - factor.u[0];
  reached.p = beyond_24(rnd(p_re, shift)) || beyond_24(rnd(p_im, shift));
  const int64_t y = static_cast<int64_t>(factor.y[0]);
  reached.l = beyond_24(rnd(std::clamp(rnd(p_re, shift), kWxMin, kWxMax) * y, 22)) ||
              beyond_24(rnd(std::clamp(rnd(p_im, shift), kWxMin, kWxMax) * y, 22));

  // S and -T of Wx[1][0] in a Cholesky PRB: S = L[1][0] Wx[0][0]
  if (factor.mode == oyx::kWhtCholesky) {
    const int64_t s_re = factor.l[1][0].re * factor.wx[0][0].re;
    const int64_t s_im = factor.l[1][0].im * factor.wx[0][0].re;
    const int s_shift = 24 - factor.u[1];
    reached.s = beyond_24(rnd(s_re, s_shift)) || beyond_24(rnd(s_im, s_shift));
    reached.wx = at_limit(factor.wx[1][0]);
  }
  env.log.info(fmt("%s: model mode %d, e %d, u0 %d, u1 %d, limits reached: P %d, L %d, S %d, "
                   "Wx %d",
                   what, static_cast<int>(factor.mode), factor.e, factor.u[0], factor.u[1],
                   reached.p, reached.l, reached.s, reached.wx));
  return reached;
}

// Fold clamp of one layer: rnd(Sf[m], sh) of the largest part reaches 2^15
bool fold_clamps(int m, const oyx::FactorOut& factor, const std::vector<oyx::Cplx>& g) {
  std::vector<int64_t> parts;
  int64_t largest = 0;
  for (int col = 0; col < m; ++col) {
    int64_t re = 0;
    int64_t im = 0;
    for (int j = col; j < m; ++j) {
      re += g[j].re * factor.wx[j][col].re - g[j].im * factor.wx[j][col].im;
      im += g[j].re * factor.wx[j][col].im + g[j].im * factor.wx[j][col].re;
    }
    parts.push_back(re);
    parts.push_back(im);
    largest = std::max({largest, std::abs(re), std::abs(im)});
  }
  int length = 0;
  while (length < 63 && (largest >> length) != 0) {
    ++length;
  }
  const int sh = length - 15;
  if (sh <= 0) {
    return false;
  }
  for (const int64_t part : parts) {
    if (rnd(part, sh) > 32767) {
      return true;
    }
  }
  return false;
}

void write_sample(Memory& memory, uint32_t addr, const oyx::Cplx& value) {
  memory.write32(addr, (static_cast<uint32_t>(value.im) << 16) |
                           (static_cast<uint32_t>(value.re) & 0xFFFF));
}

}  // namespace

// Covariances built to drive each sat_24 of the factor: an off-diagonal entry far above
// a floored first pivot (P and L, then the diagonal rule), and a rank-one R whose second
// pivot floors behind a weak first one (S and Wx)
TB_TEST(sat_irc_factor, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  const std::vector<SatCase> cases = {
      {"P and L above a floored pivot, 2x2", 2, {{0, 0, 0, 0}, {1, 0, 1 << 28, 0}, {1, 1, 1 << 30, 0}}},
      {"P and L above a floored pivot, 4x4", 4,
       {{0, 0, 1, 0}, {1, 0, 0, -(1 << 29)}, {1, 1, 1 << 30, 0}, {2, 2, 1 << 20, 0},
        {3, 3, 1 << 20, 0}}},
      {"S and Wx behind a weak first pivot, 2x2", 2,
       {{0, 0, 1, 0}, {1, 0, 1024, 0}, {1, 1, 1 << 20, 0}}},
      {"S and Wx behind a weak first pivot, 3x3", 3,
       {{0, 0, 4, 0}, {1, 0, 0, 2048}, {1, 1, 1 << 20, 0}, {2, 0, -2048, 0}, {2, 1, 0, 1 << 20},
        {2, 2, 1 << 20, 0}}},
  };

  // Check in the model that every limit is reached by some case
  Reached any;
  for (const SatCase& item : cases) {
    const Reached reached = reached_limits(item.m, item.entries, env, item.what);
    any.p = any.p || reached.p;
    any.l = any.l || reached.l;
    any.s = any.s || reached.s;
    any.wx = any.wx || reached.wx;
  }
  if (!any.p || !any.l || !any.s || !any.wx) {
    env.log.error(fmt("the cases reach P %d, L %d, S %d and Wx %d in the model, expected all",
                      any.p, any.l, any.s, any.wx));
  }

  // Run each case as a job over two PRBs, then an ordinary IRC job of its shape
  for (const SatCase& item : cases) {
    const int s = static_cast<int>(env.rng.range(2, 14));
    JobSpec spec = job_shape(item.m, item.m, 4, s, static_cast<int>(env.rng.below(kNumPrb - 1)), 2,
                             static_cast<int>(env.rng.range(1, s - 1)));
    spec.irc = true;
    spec.snr_db = 20.0;
    place(spec, env.next_window(), env.rng);
    const JobTruth truth = estimate(env.memory, spec, env.rng);
    write_covariance(env.memory, spec, item.entries);
    while (env.pending() >= kQueueEntries - 2) {
      env.poll();
    }
    const int job = env.add_job(spec, false);
    env.jobs[job].truth = truth;
    env.log.info(fmt("push %s (%s)", env.jobs[job].spec.describe().c_str(), item.what));
    env.push(job);

    JobSpec normal = job_shape(item.m, item.m, 4, 2, static_cast<int>(env.rng.below(kNumPrb)), 1);
    normal.irc = true;
    normal.covariance = Covariance::kExact;
    place(normal, env.next_window(), env.rng);
    const int next = env.add_job(normal);
    env.log.info(fmt("push %s", env.jobs[next].spec.describe().c_str()));
    env.push(next);
  }
  env.wait_all(kScenarioJobTimeout * cases.size() * 2, "IRC factor saturation jobs");
}

// A 1x1 PRB whose folded filter row clamps at 2^15 - 1, found by a search in the model
TB_TEST(sat_irc_fold, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  constexpr int kTries = 4000000;
  oyx::Mat r(1, std::vector<oyx::Cplx>(1));
  oyx::Mat h(1, std::vector<oyx::Cplx>(1));
  bool found = false;
  int tries = 0;

  // Draw R and H until the fold of the model clamps
  while (!found && tries < kTries) {
    ++tries;
    r[0][0] = oyx::Cplx{static_cast<int64_t>(env.rng.range(1, 1u << 30)), 0};
    h[0][0] = oyx::Cplx{static_cast<int64_t>(env.rng.range(0, 32767)) - 16384,
                        static_cast<int64_t>(env.rng.range(0, 32767)) - 16384};
    const oyx::FactorOut factor = oyx::wht_factor(1, r);
    const oyx::IrcTaskOut task = oyx::run_irc_task(1, 1, 4, factor, h);
    found = !task.task.layers[0].dead && fold_clamps(1, factor, task.task.layers[0].g);
  }
  if (!found) {
    env.log.error(fmt("no 1x1 fold clamp in %d model draws", tries));
    return;
  }
  env.log.info(fmt("fold clamp after %d draws: R %lld, H %lld%+lldj", tries,
                   static_cast<long long>(r[0][0].re), static_cast<long long>(h[0][0].re),
                   static_cast<long long>(h[0][0].im)));

  // Run it over two PRBs with both occasions, then an ordinary 1x1 IRC job
  JobSpec spec = job_shape(1, 1, 4, 4, static_cast<int>(env.rng.below(kNumPrb - 1)), 2, 2);
  spec.irc = true;
  place(spec, env.next_window(), env.rng);
  const JobTruth truth = estimate(env.memory, spec, env.rng);
  write_covariance(env.memory, spec, {{0, 0, static_cast<int32_t>(r[0][0].re), 0}});
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    for (int occ = 0; occ < 2; ++occ) {
      write_sample(env.memory, h_item_addr(spec, prb, occ), h[0][0]);
    }
  }
  const int job = env.add_job(spec, false);
  env.jobs[job].truth = truth;
  env.log.info(fmt("push %s", env.jobs[job].spec.describe().c_str()));
  env.push(job);
  JobSpec normal = job_shape(1, 1, 4, 2, static_cast<int>(env.rng.below(kNumPrb)), 1);
  normal.irc = true;
  place(normal, env.next_window(), env.rng);
  const int next = env.add_job(normal);
  env.log.info(fmt("push %s", env.jobs[next].spec.describe().c_str()));
  env.push(next);
  env.wait_all(kScenarioJobTimeout * 4, "1x1 IRC fold clamp jobs");
}

}  // namespace tb
