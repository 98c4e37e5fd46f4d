// Model self-test

#include <cmath>
#include <complex>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <vector>

#include "oyx_model.h"

namespace {

using cd = std::complex<double>;
using DMat = std::vector<std::vector<cd>>;

int g_checks = 0;
int g_failures = 0;

void check(bool ok, const char* what, double figure, double bound) {
  ++g_checks;
  if (!ok) {
    ++g_failures;
  }
  std::printf("  %-52s %12.4g  bound %10.4g  %s\n", what, figure, bound, ok ? "pass" : "FAIL");
}

// Seed tables against their formula
void test_tables() {
  std::printf("seed tables\n");
  int bad = 0;
  for (int i = 32; i < 128; ++i) {
    const double expect = std::round(4194304.0 / std::sqrt((i + 0.5) / 128.0));
    bad += oyx::rsqrt_seed(i) != static_cast<uint32_t>(expect) ? 1 : 0;
  }
  for (int i = 64; i < 128; ++i) {
    const double expect = std::round(4194304.0 / ((i + 0.5) / 128.0));
    bad += oyx::recip_seed(i) != static_cast<uint32_t>(expect) ? 1 : 0;
  }
  check(bad == 0, "table entries differing from the formula", bad, 0);
}

// Exhaustive reciprocal square root and reciprocal against double
void test_newton() {
  std::printf("rsqrt and recip, every input\n");
  double worst = 0;
  for (uint32_t f = 1u << 22; f < (1u << 24); ++f) {
    const double exact = 4194304.0 / std::sqrt(f / 16777216.0);
    worst = std::max(worst, std::fabs(oyx::rsqrt(f) - exact));
  }
  check(worst <= 2.0, "RSQRT worst error, LSB of 2^-22", worst, 2.0);

  worst = 0;
  for (uint32_t x = 1u << 23; x < (1u << 24); ++x) {
    const double exact = 4194304.0 / (x / 16777216.0);
    worst = std::max(worst, std::fabs(oyx::recip(x) - exact));
  }
  check(worst <= 2.0, "RECIP worst error, LSB of 2^-22", worst, 2.0);
}

oyx::Mat random_h(std::mt19937_64& rng, int m, int n, double amplitude) {
  std::normal_distribution<double> normal(0.0, amplitude);
  oyx::Mat h(m, std::vector<oyx::Cplx>(n));
  for (auto& row : h) {
    for (auto& value : row) {
      value.re = std::max(-32768L, std::min(32767L, std::lround(normal(rng))));
      value.im = std::max(-32768L, std::min(32767L, std::lround(normal(rng))));
    }
  }
  return h;
}

DMat to_double(const oyx::Mat& a, double scale) {
  DMat out(a.size(), std::vector<cd>(a[0].size()));
  for (size_t r = 0; r < a.size(); ++r) {
    for (size_t c = 0; c < a[0].size(); ++c) {
      out[r][c] = cd(a[r][c].re * scale, a[r][c].im * scale);
    }
  }
  return out;
}

// Double QR with a positive real diagonal of R
DMat double_qr(DMat a) {
  const size_t n = a[0].size();
  for (size_t i = 0; i < n; ++i) {
    double nrm = 0;
    for (auto& row : a) {
      nrm += std::norm(row[i]);
    }
    nrm = std::sqrt(nrm);
    for (auto& row : a) {
      row[i] /= nrm;
    }
    for (size_t j = i + 1; j < n; ++j) {
      cd p = 0;
      for (auto& row : a) {
        p += std::conj(row[i]) * row[j];
      }
      for (auto& row : a) {
        row[j] -= p * row[i];
      }
    }
  }
  return a;
}

// Solve (H^H H + s I) W = H^H for the MMSE filter
DMat double_mmse(const DMat& h, double s) {
  const size_t m = h.size();
  const size_t n = h[0].size();
  DMat gram(n, std::vector<cd>(n + m));
  for (size_t i = 0; i < n; ++i) {
    for (size_t j = 0; j < n; ++j) {
      cd sum = 0;
      for (size_t r = 0; r < m; ++r) {
        sum += std::conj(h[r][i]) * h[r][j];
      }
      gram[i][j] = sum + (i == j ? s : 0.0);
    }
    for (size_t r = 0; r < m; ++r) {
      gram[i][n + r] = std::conj(h[r][i]);
    }
  }
  for (size_t i = 0; i < n; ++i) {
    const cd pivot = gram[i][i];
    for (auto& value : gram[i]) {
      value /= pivot;
    }
    for (size_t k = 0; k < n; ++k) {
      if (k != i) {
        const cd factor = gram[k][i];
        for (size_t c = 0; c < n + m; ++c) {
          gram[k][c] -= factor * gram[i][c];
        }
      }
    }
  }
  DMat w(n, std::vector<cd>(m));
  for (size_t i = 0; i < n; ++i) {
    for (size_t r = 0; r < m; ++r) {
      w[i][r] = gram[i][n + r];
    }
  }
  return w;
}

// QR of augmented matrices against double, and the filter against a double MMSE
void test_qr_and_filter() {
  std::printf("QR and filter on random channels\n");
  std::mt19937_64 rng(1);
  const int shapes[][2] = {{1, 1}, {2, 1}, {2, 2}, {3, 3}, {4, 2}, {4, 4}, {8, 4}, {8, 8}};
  double worst_q = 0;
  double worst_orth = 0;
  double worst_filter = 0;
  double worst_mse = 0;
  int negative_diag = 0;
  int tasks = 0;
  for (const auto& shape : shapes) {
    const int m = shape[0];
    const int n = shape[1];
    for (int trial = 0; trial < 200; ++trial) {
      const double amplitude = 300.0 * std::pow(10.0, (trial % 5) * 0.4);
      const oyx::Mat h = random_h(rng, m, n, amplitude);
      const double snr_db = (trial % 7) * 5.0;
      const double s2_real = n * amplitude * amplitude * 2 * std::pow(10.0, -snr_db / 10.0);
      const uint32_t s2 = static_cast<uint32_t>(std::max(1.0, std::round(s2_real)));
      const oyx::TaskOut task = oyx::run_task(m, n, 8, h, s2);
      if (task.singular) {
        continue;
      }
      ++tasks;

      // Q against a double QR of the same A
      const DMat a = to_double(task.aug.a, std::ldexp(1.0, -22));
      const DMat q_ref = double_qr(a);
      const DMat q = to_double(task.qr.q, std::ldexp(1.0, -22));
      for (int r = 0; r < m + n; ++r) {
        for (int c = 0; c < n; ++c) {
          worst_q = std::max(worst_q, std::abs(q[r][c] - q_ref[r][c]));
        }
      }

      // Orthonormal columns
      for (int i = 0; i < n; ++i) {
        for (int j = 0; j < n; ++j) {
          cd dot = 0;
          for (int r = 0; r < m + n; ++r) {
            dot += std::conj(q[r][i]) * q[r][j];
          }
          worst_orth = std::max(worst_orth, std::abs(dot - (i == j ? 1.0 : 0.0)));
        }
        negative_diag += task.qr.nrm[i] < 256 ? 1 : 0;
      }

      // Filter against the unbiased double MMSE at the noise used
      const DMat hd = to_double(h, 1.0);
      const double sigma2 = std::ldexp(static_cast<double>(task.aug.noise_used), -20);
      const DMat w = double_mmse(hd, sigma2);
      for (int k = 0; k < n; ++k) {
        cd wh = 0;
        for (int r = 0; r < m; ++r) {
          wh += w[k][r] * hd[r][k];
        }
        const double mse_ref = 1.0 - wh.real();
        const oyx::LayerOut& layer = task.layers[k];
        worst_mse = std::max(worst_mse, std::fabs(layer.mse * std::ldexp(1.0, -24) - mse_ref));
        double row_max = 0;
        double row_err = 0;
        for (int r = 0; r < m; ++r) {
          const cd ref = w[k][r] / wh.real();
          const cd got = cd(static_cast<double>(layer.g[r].re), static_cast<double>(layer.g[r].im)) *
                         std::ldexp(1.0, layer.x - 8);
          row_max = std::max(row_max, std::abs(ref));
          row_err = std::max(row_err, std::abs(got - ref));
        }
        worst_filter = std::max(worst_filter, row_err / row_max);
      }
    }
  }
  std::printf("  %d tasks\n", tasks);
  const double q_bound = std::ldexp(1.0, -15);
  check(worst_q <= q_bound, "Q against double QR, worst entry error", worst_q, q_bound);
  check(worst_orth <= q_bound, "Q^H Q against I, worst entry error", worst_orth, q_bound);
  check(negative_diag == 0, "pivots with R diagonal not positive", negative_diag, 0);
  check(worst_mse <= 1e-5, "MSE against double, worst error", worst_mse, 1e-5);
  check(worst_filter <= 1e-3, "filter row against double MMSE, relative", worst_filter, 1e-3);
}

// Known demapper values and bit order
void test_demap() {
  std::printf("demapper\n");
  const int64_t amplitude[4] = {181, 81, 40, 20};
  int wrong = 0;
  for (int index = 0; index < 4; ++index) {
    const int qm = 2 * (index + 1);
    const int per_dim = qm / 2;

    // Every constellation point decides its own bits
    for (int code = 0; code < (1 << qm); ++code) {
      int li = 0;
      int lq = 0;
      {
        int value_i = 1;
        int value_q = 1;
        for (int j = per_dim - 1; j >= 1; --j) {
          const int ci = (code >> (2 * j)) & 1;
          const int cq = (code >> (2 * j + 1)) & 1;
          value_i = (1 << (per_dim - j)) - (1 - 2 * ci) * value_i;
          value_q = (1 << (per_dim - j)) - (1 - 2 * cq) * value_q;
        }
        li = (1 - 2 * (code & 1)) * value_i;
        lq = (1 - 2 * ((code >> 1) & 1)) * value_q;
      }
      const oyx::Cplx x{li * amplitude[index], lq * amplitude[index]};
      int8_t llr[8];
      int sat = 0;
      oyx::demap(qm, x, 1u << 15, 22, llr, &sat);
      for (int b = 0; b < qm; ++b) {
        const bool bit = ((code >> b) & 1) != 0;
        if ((bit && llr[b] >= 0) || (!bit && llr[b] <= 0)) {
          ++wrong;
        }
      }
    }
  }
  check(wrong == 0, "constellation bits decided wrongly", wrong, 0);

  // QPSK at x = +A with SINR 1: 4 (d1 - d0) A^2 = 4 * 2 in natural units
  int8_t llr[2];
  int sat = 0;
  oyx::demap(2, oyx::Cplx{181, -181}, 1u << 15, 19, llr, &sat);
  const bool ok = llr[0] == 8 && llr[1] == -8 && sat == 0;
  check(ok, "QPSK LLR at SINR 1, expect +8 and -8", llr[0], 8);

  sat = 0;
  oyx::demap(2, oyx::Cplx{32767, 32767}, (1u << 16) - 1, 31, llr, &sat);
  check(sat == 2 && llr[0] == 127, "saturated LLRs counted", sat, 2);

  // Stored weight field
  const uint32_t top = oyx::weight_field((1u << 16) - 1, 31);
  check(oyx::weight_field(0, 0) == 0 && top == (31u << 15 | 0x7FFFu), "weight field encoding",
        static_cast<int>(top), static_cast<int>(31u << 15 | 0x7FFFu));
}

// Memory for job tests, unwritten bytes hold a hash of their address
uint8_t fill(uint32_t a) { return static_cast<uint8_t>((a * 2654435761u) >> 24); }

struct TestMem : oyx::MemIf {
  std::map<uint32_t, uint8_t> data;
  std::set<uint32_t> written;
  int reads = 0;
  int writes = 0;
  uint8_t read8(uint32_t a) override {
    ++reads;
    auto it = data.find(a);
    return it == data.end() ? fill(a) : it->second;
  }
  void write8(uint32_t a, uint8_t v) override {
    ++writes;
    written.insert(a);
    data[a] = v;
  }
};

void test_jobs() {
  std::printf("descriptors and jobs\n");
  uint32_t desc[16] = {};
  desc[0] = 0x1234u;
  desc[1] = 2u | (2u << 4) | (4u << 8) | (3u << 12) | (1u << 16) | (1u << 20);
  desc[2] = 5u | (2u << 16);
  desc[3] = 0x10000u;
  desc[4] = 0x40u;
  desc[5] = 0x20u;
  desc[6] = 0x20000u;
  desc[7] = 4u;
  desc[8] = 0x30000u;
  desc[9] = 0x1000u;
  desc[10] = 0x100u;
  desc[11] = 0x40000u;
  desc[12] = 0x1000u;
  desc[13] = 96u;
  desc[14] = 0x50000u;
  desc[15] = 32u;
  check(oyx::check_desc(desc), "valid 2x2 descriptor accepted", 1, 1);

  TestMem mem;
  const oyx::Record rec = oyx::run_job(desc, mem);
  const int expect_llr = 2 * 3 * 12 * 2 * 4;
  const int expect_sinr = 2 * 2 * 2 * 2;
  check(rec.status == oyx::kStatusOk && rec.tag == 0x1234u, "valid job status OK with its tag",
        rec.status, 0);
  check(rec.re_count == 72u, "RE count", rec.re_count, 72);
  check(mem.writes == expect_llr + expect_sinr && static_cast<int>(mem.written.size()) == mem.writes,
        "bytes written once each", mem.writes, expect_llr + expect_sinr);

  // Every rule of the descriptor table
  struct Breaker {
    const char* name;
    int word;
    uint32_t mask;
    uint32_t value;
  };
  const Breaker breakers[] = {
      {"M = 0", 1, 0xFu, 0u},
      {"M = 9", 1, 0xFu, 9u},
      {"N = 0", 1, 0xF0u, 0u},
      {"N > M", 1, 0xF0u, 3u << 4},
      {"QM = 3", 1, 0xF00u, 3u << 8},
      {"QM = 10", 1, 0xF00u, 10u << 8},
      {"S = 0", 1, 0xF000u, 0u},
      {"S = 15", 1, 0xF000u, 15u << 12},
      {"SPLIT = 0 with two occasions", 1, 0xF00000u, 0u},
      {"SPLIT = S with two occasions", 1, 0xF00000u, 3u << 20},
      {"PRB_COUNT = 0", 2, 0x1FF0000u, 0u},
      {"PRB_START + PRB_COUNT = 274", 2, 0x1FFu, 272u},
      {"H_BASE unaligned", 3, 0xFFu, 0x10u},
      {"H_PRB_STRIDE unaligned", 4, 0xFFu, 0x44u},
      {"H_OCC_STRIDE unaligned", 5, 0xFFu, 0x24u},
      {"NOISE_BASE unaligned", 6, 0x3u, 2u},
      {"NOISE_PRB_STRIDE unaligned", 7, 0x3u, 1u},
      {"IQ_BASE unaligned", 8, 0xFFu, 0x8u},
      {"IQ_SYM_STRIDE unaligned", 9, 0xFFFFu, 0x1004u},
      {"IQ_PRB_STRIDE unaligned", 10, 0xFFFFu, 0x110u},
      {"LLR_BASE odd", 11, 0x1u, 1u},
      {"LLR_SYM_STRIDE odd", 12, 0x1u, 1u},
      {"LLR_PRB_STRIDE odd", 13, 0x1u, 1u},
      {"SINR_BASE unaligned", 14, 0xFFu, 0x10u},
      {"SINR_PRB_STRIDE unaligned", 15, 0xFFu, 0x30u},
  };
  int missed = 0;
  for (const Breaker& breaker : breakers) {
    uint32_t bad[16];
    std::copy(desc, desc + 16, bad);
    bad[breaker.word] = (bad[breaker.word] & ~breaker.mask) | breaker.value;
    TestMem untouched;
    const oyx::Record bad_rec = oyx::run_job(bad, untouched);
    const bool ok = !oyx::check_desc(bad) && bad_rec.status == oyx::kStatusInvalidDescriptor &&
                    bad_rec.tag == 0x1234u && bad_rec.re_count == 0 && untouched.reads == 0 &&
                    untouched.writes == 0;
    if (!ok) {
      std::printf("  rule not enforced: %s\n", breaker.name);
      ++missed;
    }
  }
  check(missed == 0, "descriptor rules not enforced", missed, 0);

  // One occasion needs SPLIT = 0
  uint32_t one_occ[16];
  std::copy(desc, desc + 16, one_occ);
  one_occ[1] &= ~((1u << 16) | (0xFu << 20));
  const bool accepted = oyx::check_desc(one_occ);
  one_occ[1] |= 1u << 20;
  check(accepted && !oyx::check_desc(one_occ), "SPLIT must be 0 with one occasion", 1, 1);

  // All-zero H with zero noise, and zero noise alone
  TestMem zero_mem;
  for (uint32_t a = 0; a < 0x200; ++a) {
    zero_mem.data[0x10000u + a] = 0;
  }
  for (uint32_t a = 0; a < 0x100; ++a) {
    zero_mem.data[0x20000u + a] = 0;
  }
  const oyx::Record zero_rec = oyx::run_job(desc, zero_mem);
  check(zero_rec.singular_count == 4 && zero_rec.floored_count == 0, "all-zero H tasks singular",
        zero_rec.singular_count, 4);
}

// Job outputs at the addresses of the memory layout, rebuilt from the task functions
void test_layout() {
  std::printf("memory layout\n");
  const int m = 3;
  const int n = 2;
  const int qm = 6;
  const int s = 3;
  const int split = 2;
  const uint32_t prb_start = 10;
  uint32_t desc[16] = {0x55AAu,
                       m | (n << 4) | (qm << 8) | (s << 12) | (1u << 16) | (split << 20),
                       prb_start | (2u << 16),
                       0x100000u, 0x60u, 0x20u, 0x200000u, 0x8u, 0x300000u, 0x4000u, 0x200u,
                       0x400000u, 0x2000u, 0x100u, 0x500000u, 0x40u};
  TestMem mem;
  const oyx::Record rec = oyx::run_job(desc, mem);

  int wrong = 0;
  auto word = [](uint32_t a) {
    return static_cast<uint32_t>(fill(a)) | (static_cast<uint32_t>(fill(a + 1)) << 8) |
           (static_cast<uint32_t>(fill(a + 2)) << 16) | (static_cast<uint32_t>(fill(a + 3)) << 24);
  };
  auto sample = [&](uint32_t a) {
    const uint32_t w = word(a);
    return oyx::Cplx{static_cast<int16_t>(w & 0xFFFFu), static_cast<int16_t>(w >> 16)};
  };
  for (uint32_t p = prb_start; p < prb_start + 2; ++p) {
    const uint32_t s2 = word(0x200000u + p * 0x8u);
    std::vector<oyx::TaskOut> tasks;
    for (uint32_t o = 0; o < 2; ++o) {
      oyx::Mat h(m, std::vector<oyx::Cplx>(n));
      for (int r = 0; r < m; ++r) {
        for (int c = 0; c < n; ++c) {
          h[r][c] = sample(0x100000u + p * 0x60u + o * 0x20u + (r * n + c) * 4);
        }
      }
      tasks.push_back(oyx::run_task(m, n, qm, h, s2));
      for (int k = 0; k < n; ++k) {
        const uint32_t a = 0x500000u + p * 0x40u + o * 16 + 2 * k;
        const uint32_t report = mem.data[a] | (mem.data[a + 1] << 8);
        wrong += report != tasks.back().layers[k].report ? 1 : 0;
      }
    }
    for (int sym = 0; sym < s; ++sym) {
      const oyx::TaskOut& task = tasks[sym < split ? 0 : 1];
      for (int re = 0; re < 12; ++re) {
        std::vector<oyx::Cplx> y(m);
        for (int r = 0; r < m; ++r) {
          y[r] = sample(0x300000u + sym * 0x4000u + p * 0x200u + (re * 4 + r) * 4);
        }
        for (int k = 0; k < n; ++k) {
          int8_t llr[8];
          const oyx::LayerOut& layer = task.layers[k];
          oyx::demap(qm, oyx::equalize(m, layer, y), layer.wm, layer.we, llr, nullptr);
          for (int b = 0; b < qm; ++b) {
            const uint32_t a = 0x400000u + sym * 0x2000u + p * 0x100u + re * n * qm + k * qm + b;
            wrong += static_cast<int8_t>(mem.data[a]) != llr[b] ? 1 : 0;
          }
        }
      }
    }
  }
  check(wrong == 0, "3x2 two-occasion job bytes differing from the layout", wrong, 0);
  const int expected_writes = 2 * 3 * 12 * n * qm + 2 * 2 * 2 * n;
  check(mem.writes == expected_writes && rec.re_count == 72u, "3x2 job bytes written", mem.writes,
        expected_writes);
}

}  // namespace

int main() {
  test_tables();
  test_newton();
  test_qr_and_filter();
  test_demap();
  test_jobs();
  test_layout();
  std::printf("selftest: %d checks, %d failed\n", g_checks, g_failures);
  return g_failures == 0 ? 0 : 1;
}
