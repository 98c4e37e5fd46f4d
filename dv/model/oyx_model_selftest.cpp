// Model self-test

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <string>
#include <utility>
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
void test_qr_and_filter(const char* title, uint64_t seed, const std::vector<std::pair<int, int>>& shapes) {
  std::printf("%s\n", title);
  std::mt19937_64 rng(seed);
  double worst_q = 0;
  double worst_orth = 0;
  double worst_filter = 0;
  double worst_mse = 0;
  int negative_diag = 0;
  int tasks = 0;
  for (const auto& shape : shapes) {
    const int m = shape.first;
    const int n = shape.second;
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

// Complex Gaussian elimination with partial pivoting, solves A X = B
DMat solve(DMat a, DMat b) {
  const size_t n = a.size();
  const size_t cols = b[0].size();
  for (size_t i = 0; i < n; ++i) {
    size_t best = i;
    for (size_t r = i + 1; r < n; ++r) {
      if (std::abs(a[r][i]) > std::abs(a[best][i])) {
        best = r;
      }
    }
    std::swap(a[i], a[best]);
    std::swap(b[i], b[best]);
    for (size_t r = 0; r < n; ++r) {
      if (r == i) {
        continue;
      }
      const cd factor = a[r][i] / a[i][i];
      for (size_t c = i; c < n; ++c) {
        a[r][c] -= factor * a[i][c];
      }
      for (size_t c = 0; c < cols; ++c) {
        b[r][c] -= factor * b[i][c];
      }
    }
  }
  for (size_t i = 0; i < n; ++i) {
    for (size_t c = 0; c < cols; ++c) {
      b[i][c] /= a[i][i];
    }
  }
  return b;
}

DMat identity(size_t n) {
  DMat out(n, std::vector<cd>(n, 0.0));
  for (size_t i = 0; i < n; ++i) {
    out[i][i] = 1.0;
  }
  return out;
}

DMat adjoint(const DMat& a) {
  DMat out(a[0].size(), std::vector<cd>(a.size()));
  for (size_t r = 0; r < a.size(); ++r) {
    for (size_t c = 0; c < a[0].size(); ++c) {
      out[c][r] = std::conj(a[r][c]);
    }
  }
  return out;
}

DMat multiply(const DMat& a, const DMat& b) {
  DMat out(a.size(), std::vector<cd>(b[0].size(), 0.0));
  for (size_t r = 0; r < a.size(); ++r) {
    for (size_t k = 0; k < b.size(); ++k) {
      for (size_t c = 0; c < b[0].size(); ++c) {
        out[r][c] += a[r][k] * b[k][c];
      }
    }
  }
  return out;
}

// Full Hermitian matrix from the model's lower triangle
DMat hermitian(const oyx::Mat& r) {
  const size_t m = r.size();
  DMat out(m, std::vector<cd>(m));
  for (size_t i = 0; i < m; ++i) {
    for (size_t j = 0; j <= i; ++j) {
      out[i][j] = cd(static_cast<double>(r[i][j].re), i == j ? 0.0 : static_cast<double>(r[i][j].im));
      out[j][i] = std::conj(out[i][j]);
    }
  }
  return out;
}

// Double Cholesky factor of a positive definite matrix
DMat double_cholesky(const DMat& r) {
  const size_t m = r.size();
  DMat l(m, std::vector<cd>(m, 0.0));
  for (size_t i = 0; i < m; ++i) {
    for (size_t j = 0; j <= i; ++j) {
      cd sum = r[i][j];
      for (size_t k = 0; k < j; ++k) {
        sum -= l[i][k] * std::conj(l[j][k]);
      }
      l[i][j] = i == j ? cd(std::sqrt(sum.real()), 0.0) : sum / l[j][j];
    }
  }
  return l;
}

// Double inverse of a lower triangular matrix by forward substitution
DMat double_lower_inverse(const DMat& l) {
  const size_t m = l.size();
  DMat w(m, std::vector<cd>(m, 0.0));
  for (size_t i = 0; i < m; ++i) {
    w[i][i] = 1.0 / l[i][i];
    for (size_t j = 0; j < i; ++j) {
      cd sum = 0;
      for (size_t k = j; k < i; ++k) {
        sum += l[i][k] * w[k][j];
      }
      w[i][j] = -sum / l[i][i];
    }
  }
  return w;
}

// Unbiased IRC filter rows and the diagonal of the error covariance
void double_irc(const DMat& h, const DMat& r, DMat* filter, std::vector<double>* mse) {
  const size_t n = h[0].size();
  const DMat rinv_h = solve(r, h);
  DMat gram = multiply(adjoint(h), rinv_h);
  for (size_t i = 0; i < n; ++i) {
    gram[i][i] += 1.0;
  }
  const DMat g = solve(gram, adjoint(rinv_h));
  const DMat error = solve(gram, identity(n));
  const DMat gh = multiply(g, h);
  filter->assign(n, std::vector<cd>(h.size()));
  mse->assign(n, 0.0);
  for (size_t k = 0; k < n; ++k) {
    for (size_t c = 0; c < h.size(); ++c) {
      (*filter)[k][c] = g[k][c] / gh[k][k].real();
    }
    (*mse)[k] = error[k][k].real();
  }
}

oyx::Mat lower_triangle(const DMat& r) {
  const size_t m = r.size();
  oyx::Mat out(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  for (size_t i = 0; i < m; ++i) {
    for (size_t j = 0; j <= i; ++j) {
      out[i][j].re = std::lround(r[i][j].real());
      out[i][j].im = i == j ? 0 : std::lround(r[i][j].imag());
    }
  }
  return out;
}

// Interference plus noise: s2 (I + sum of INR g g^H), largest diagonal below 2^30
DMat random_covariance(std::mt19937_64& rng, int m, double s2, int interferers, double inr_db) {
  std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
  DMat r = identity(m);
  for (int j = 0; j < interferers; ++j) {
    std::vector<cd> g(m);
    for (auto& value : g) {
      value = cd(normal(rng), normal(rng));
    }
    const double inr = std::pow(10.0, (inr_db - 10.0 * j) / 10.0);
    for (int a = 0; a < m; ++a) {
      for (int b = 0; b < m; ++b) {
        r[a][b] += inr * g[a] * std::conj(g[b]);
      }
    }
  }
  for (auto& row : r) {
    for (auto& value : row) {
      value *= s2;
    }
  }
  return r;
}

double largest_diagonal(const DMat& r) {
  double top = 0;
  for (size_t i = 0; i < r.size(); ++i) {
    top = std::max(top, r[i][i].real());
  }
  return top;
}

// Model W in units of the IQ scale
DMat model_w(const oyx::FactorOut& factor) {
  return to_double(factor.wx, std::ldexp(1.0, factor.e - 34));
}

// Factor, whitening and fold against double precision on interference channels
void test_irc_float(const char* title, uint64_t seed, const std::vector<std::pair<int, int>>& shapes) {
  std::printf("%s\n", title);
  std::mt19937_64 rng(seed);
  double worst_w = 0;
  double worst_white = 0;
  double worst_filter = 0;
  double worst_mse = 0;
  double worst_symbol = 0;
  double sum_symbol = 0;
  int layers = 0;
  int not_cholesky = 0;
  int tasks = 0;
  for (const auto& shape : shapes) {
    const int m = shape.first;
    const int n = shape.second;
    for (int trial = 0; trial < 100; ++trial) {
      const double amplitude = 300.0 * std::pow(10.0, (trial % 5) * 0.4);
      const double snr_db = (trial % 7) * 5.0;
      double s2 = n * amplitude * amplitude * 2 * std::pow(10.0, -snr_db / 10.0);
      const int interferers = m == 1 ? 0 : 1 + trial % std::min(4, m - 1);
      DMat r = random_covariance(rng, m, s2, interferers, -10.0 + (trial % 9) * 5.0);
      const double top = largest_diagonal(r);
      double scale = 1.0;
      if (top > std::ldexp(1.0, 30)) {
        scale = std::ldexp(1.0, 30) / top;
      }
      for (auto& row : r) {
        for (auto& value : row) {
          value *= scale;
        }
      }
      const oyx::Mat lower = lower_triangle(r);
      const DMat rd = hermitian(lower);
      const oyx::FactorOut factor = oyx::wht_factor(m, lower);
      if (factor.mode != oyx::kWhtCholesky || factor.floored) {
        ++not_cholesky;
        continue;
      }

      // W against the inverse of a double Cholesky factor
      const DMat w_ref = double_lower_inverse(double_cholesky(rd));
      const DMat w = model_w(factor);
      double w_max = 0;
      double w_err = 0;
      for (int i = 0; i < m; ++i) {
        for (int j = 0; j <= i; ++j) {
          w_max = std::max(w_max, std::abs(w_ref[i][j]));
          w_err = std::max(w_err, std::abs(w[i][j] - w_ref[i][j]));
        }
      }
      worst_w = std::max(worst_w, w_err / w_max);
      const DMat white = multiply(multiply(w, rd), adjoint(w));
      for (int i = 0; i < m; ++i) {
        for (int j = 0; j < m; ++j) {
          worst_white = std::max(worst_white, std::abs(white[i][j] - (i == j ? 1.0 : 0.0)));
        }
      }

      // Both occasions of a PRB with channels of different norms
      for (int occ = 0; occ < 2; ++occ) {
        const oyx::Mat h = random_h(rng, m, n, amplitude * std::sqrt(scale) * (occ == 0 ? 1.0 : 0.1));
        const oyx::IrcTaskOut irc = oyx::run_irc_task(m, n, 8, factor, h);
        if (irc.task.singular) {
          continue;
        }
        ++tasks;

        // Reference at the noise the model used, scaled by its floor
        const double alpha =
            std::ldexp(static_cast<double>(irc.task.aug.noise_used), -20 - 2 * irc.whiten.k);
        DMat r_used = rd;
        for (auto& row : r_used) {
          for (auto& value : row) {
            value *= alpha;
          }
        }
        DMat filter;
        std::vector<double> mse;
        const DMat hd = to_double(h, 1.0);
        double_irc(hd, r_used, &filter, &mse);

        // Received covariance H H^H + R, which weighs the filter error at the symbol
        DMat received = multiply(hd, adjoint(hd));
        for (int a = 0; a < m; ++a) {
          for (int b = 0; b < m; ++b) {
            received[a][b] += rd[a][b];
          }
        }
        for (int k = 0; k < n; ++k) {
          const oyx::LayerOut& layer = irc.layers[k];
          worst_mse = std::max(worst_mse, std::fabs(layer.mse * std::ldexp(1.0, -24) - mse[k]));
          double row_max = 0;
          double row_err = 0;
          for (int c = 0; c < m; ++c) {
            const cd got = cd(static_cast<double>(layer.g[c].re), static_cast<double>(layer.g[c].im)) *
                           std::ldexp(1.0, layer.x - 8);
            row_max = std::max(row_max, std::abs(filter[k][c]));
            row_err = std::max(row_err, std::abs(got - filter[k][c]));
          }
          worst_filter = std::max(worst_filter, row_err / row_max);
          std::vector<cd> delta(m);
          for (int c = 0; c < m; ++c) {
            delta[c] = cd(static_cast<double>(layer.g[c].re), static_cast<double>(layer.g[c].im)) *
                           std::ldexp(1.0, layer.x - 8) -
                       filter[k][c];
          }
          double power = 0;
          for (int a = 0; a < m; ++a) {
            for (int b = 0; b < m; ++b) {
              power += (delta[a] * received[a][b] * std::conj(delta[b])).real();
            }
          }
          const double own = power * (1.0 - mse[k]) / mse[k];
          worst_symbol = std::max(worst_symbol, own);
          sum_symbol += own;
          ++layers;
        }
      }
    }
  }
  std::printf("  %d tasks, %d PRBs left out as floored or not Cholesky\n", tasks, not_cholesky);
  check(worst_w <= 2e-3, "W against double L^-1, relative to its largest entry", worst_w, 2e-3);
  check(worst_white <= 8e-3, "W R W^H against I, worst entry error", worst_white, 8e-3);
  check(worst_mse <= 4e-3, "IRC MSE against double, worst error", worst_mse, 4e-3);
  check(worst_filter <= 2e-2, "folded filter against double G_irc, relative", worst_filter, 2e-2);
  const double mean_db = 10.0 * std::log10(sum_symbol / layers);
  const double worst_db = 10.0 * std::log10(worst_symbol);
  check(mean_db <= -50.0, "filter error against the layer's own error, mean dB", mean_db, -50.0);
  check(worst_db <= -30.0, "filter error against the layer's own error, worst dB", worst_db, -30.0);
}

// Largest and smallest value of each probed quantity
struct Extremes : oyx::RangeProbe {
  std::map<std::string, std::pair<int64_t, int64_t>> seen;
  void note(const char* name, int64_t value) override {
    auto it = seen.find(name);
    if (it == seen.end()) {
      seen[name] = {value, value};
    } else {
      it->second.first = std::min(it->second.first, value);
      it->second.second = std::max(it->second.second, value);
    }
  }
  bool outside(const char* name, int width) const {
    auto it = seen.find(name);
    if (it == seen.end()) {
      return false;
    }
    const int64_t top = (static_cast<int64_t>(1) << (width - 1)) - 1;
    return it->second.second > top || it->second.first < -top - 1;
  }
};

oyx::Mat diagonal_r(const std::vector<int64_t>& diagonal) {
  const int m = static_cast<int>(diagonal.size());
  oyx::Mat r(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  for (int i = 0; i < m; ++i) {
    r[i][i].re = diagonal[i];
  }
  return r;
}

bool rows_equal(const std::vector<oyx::LayerOut>& a, const std::vector<oyx::LayerOut>& b) {
  for (size_t k = 0; k < a.size(); ++k) {
    if (a[k].x != b[k].x || a[k].weight != b[k].weight || a[k].report != b[k].report) {
      return false;
    }
    for (size_t c = 0; c < a[k].g.size(); ++c) {
      if (a[k].g[c].re != b[k].g[c].re || a[k].g[c].im != b[k].g[c].im) {
        return false;
      }
    }
  }
  return true;
}

// ZERO and DIAGONAL modes, and R = s2 I against the MMSE task
void test_irc_modes() {
  std::printf("IRC modes\n");
  std::mt19937_64 rng(11);

  // Zero or negative diagonal: H passes unwhitened with zero noise
  int zero_wrong = 0;
  const std::vector<std::vector<int64_t>> zero_diagonals = {
      {0}, {0, 0, 0}, {-5, 0, -1, -2147483647 - 1}, {-1, -1, -1, -1, -1, -1, -1, -1}};
  for (const auto& diagonal : zero_diagonals) {
    const int m = static_cast<int>(diagonal.size());
    oyx::Mat r = diagonal_r(diagonal);
    for (int i = 1; i < m; ++i) {
      r[i][0] = oyx::Cplx{123456, -654321};
    }
    const oyx::FactorOut factor = oyx::wht_factor(m, r);
    const oyx::Mat h = random_h(rng, m, m, 1000.0);
    const oyx::IrcTaskOut irc = oyx::run_irc_task(m, m, 4, factor, h);
    const oyx::TaskOut plain = oyx::run_task(m, m, 4, h, 0);
    const bool same_h = std::equal(h.begin(), h.end(), irc.whiten.h.begin(), [](const auto& a, const auto& b) {
      return std::equal(a.begin(), a.end(), b.begin(),
                        [](const oyx::Cplx& x, const oyx::Cplx& y) { return x.re == y.re && x.im == y.im; });
    });
    const bool ok = factor.mode == oyx::kWhtZero && !factor.floored && irc.whiten.noise == 0 &&
                    same_h && rows_equal(irc.layers, plain.layers);
    zero_wrong += ok ? 0 : 1;
  }
  check(zero_wrong == 0, "ZERO PRBs differing from the MMSE task at zero noise", zero_wrong, 0);

  // Indefinite R of the design review and a negative diagonal entry
  const int64_t unit = 1 << 20;
  oyx::Mat indefinite = diagonal_r({unit, unit, unit});
  indefinite[1][0].re = 2 * unit;
  indefinite[2][1].re = 2 * unit;
  const oyx::FactorOut diag = oyx::wht_factor(3, indefinite);
  bool diag_ok = diag.mode == oyx::kWhtDiagonal && !diag.floored;
  for (int i = 0; i < 3; ++i) {
    for (int j = 0; j < i; ++j) {
      diag_ok = diag_ok && diag.wx[i][j].re == 0 && diag.wx[i][j].im == 0;
    }
    const double expect = std::ldexp(1.0, 34) / std::sqrt(std::ldexp(1.0, 20 + 2 * diag.e));
    diag_ok = diag_ok && std::fabs(diag.wx[i][i].re - expect) <= 1.0 && diag.wx[i][i].im == 0;
  }
  check(diag_ok, "indefinite 3x3 R whitened by its diagonal", diag.mode, oyx::kWhtDiagonal);

  oyx::Mat negative = diagonal_r({1 << 24, -(1 << 24), 1 << 20});
  const oyx::FactorOut neg = oyx::wht_factor(3, negative);
  const int64_t floor_word = neg.wx[1][1].re;
  const double floor_expect = std::ldexp(1.0, 34) / std::sqrt(static_cast<double>(neg.fl));
  check(neg.mode == oyx::kWhtDiagonal && std::fabs(floor_word - floor_expect) <= 1.0,
        "negative diagonal entry whitened at the pivot floor", static_cast<double>(floor_word),
        floor_expect);

  // A pivot negative only by rounding is floored, not DIAGONAL
  oyx::Mat rank_one(2, std::vector<oyx::Cplx>(2, oyx::Cplx{0, 0}));
  rank_one[0][0].re = 1 << 30;
  rank_one[1][1].re = 1 << 30;
  rank_one[1][0].re = (1 << 30) + 1;
  const oyx::FactorOut barely = oyx::wht_factor(2, rank_one);
  check(barely.mode == oyx::kWhtCholesky && barely.floored, "pivot slightly below zero floored",
        barely.mode, oyx::kWhtCholesky);

  // R = s2 I against the MMSE task at s2, close but not bit-exact
  double worst_filter = 0;
  double worst_mse = 0;
  int reports_apart = 0;
  const int shapes[][2] = {{1, 1}, {2, 2}, {3, 3}, {4, 2}, {4, 4}, {8, 4}, {8, 8}};
  for (const auto& shape : shapes) {
    const int m = shape[0];
    const int n = shape[1];
    for (int trial = 0; trial < 100; ++trial) {
      const double amplitude = 300.0 * std::pow(10.0, (trial % 5) * 0.4);
      const double snr_db = (trial % 7) * 5.0;
      const uint32_t s2 = static_cast<uint32_t>(
          std::max(1.0, std::round(n * amplitude * amplitude * 2 * std::pow(10.0, -snr_db / 10.0))));
      const oyx::Mat h = random_h(rng, m, n, amplitude);
      const oyx::FactorOut factor =
          oyx::wht_factor(m, diagonal_r(std::vector<int64_t>(m, static_cast<int64_t>(s2))));
      const oyx::IrcTaskOut irc = oyx::run_irc_task(m, n, 8, factor, h);
      const oyx::TaskOut plain = oyx::run_task(m, n, 8, h, s2);
      for (int k = 0; k < n; ++k) {
        const oyx::LayerOut& a = irc.layers[k];
        const oyx::LayerOut& b = plain.layers[k];
        double row_max = 0;
        double row_err = 0;
        for (int c = 0; c < m; ++c) {
          const cd ga = cd(static_cast<double>(a.g[c].re), static_cast<double>(a.g[c].im)) *
                        std::ldexp(1.0, a.x - 8);
          const cd gb = cd(static_cast<double>(b.g[c].re), static_cast<double>(b.g[c].im)) *
                        std::ldexp(1.0, b.x - 8);
          row_max = std::max(row_max, std::abs(gb));
          row_err = std::max(row_err, std::abs(ga - gb));
        }
        worst_filter = std::max(worst_filter, row_err / row_max);
        worst_mse = std::max(worst_mse, std::fabs((static_cast<double>(a.mse) - b.mse) / b.mse));
        const double sinr_db = 10.0 * std::log10(std::max(b.report, 1u) / 16.0);
        const double apart = std::fabs(10.0 * std::log10(std::max(a.report, 1u) / 16.0) - sinr_db);
        const uint32_t steps = a.report > b.report ? a.report - b.report : b.report - a.report;
        reports_apart += (b.report >= 16 && apart > 0.05 && steps > 1) ? 1 : 0;
      }
    }
  }
  check(worst_filter <= 2e-3, "R = s2 I folded filter against MMSE, relative", worst_filter, 2e-3);
  check(worst_mse <= 2e-3, "R = s2 I MSE against MMSE, relative", worst_mse, 2e-3);
  check(reports_apart == 0, "R = s2 I reports above 0 dB over 1 LSB and 0.05 dB apart", reports_apart, 0);
}

// Every saturation and limit of the IRC arithmetic reached by a constructed input
void test_irc_limits() {
  std::printf("IRC limits\n");
  Extremes probe;
  oyx::set_range_probe(&probe);

  // Rank-one R at the top of the range saturates the first rounding of L
  oyx::Mat rank_one(2, std::vector<oyx::Cplx>(2, oyx::Cplx{(1 << 30) - 1, 0}));
  rank_one[0][1] = oyx::Cplx{0, 0};
  const oyx::FactorOut top = oyx::wht_factor(2, rank_one);
  const bool l_inner = probe.outside("irc_P", 24);
  check(l_inner && top.mode == oyx::kWhtCholesky && top.floored && top.l[1][0].re == (1 << 23) - 1,
        "rank-one R: rnd(P) saturated, pivot floored", static_cast<double>(top.l[1][0].re),
        (1 << 23) - 1);

  // Off-diagonal entry above sqrt(Rd[i] Rd[j]) saturates L itself
  probe.seen.clear();
  oyx::Mat strong = diagonal_r({1 << 29, 1 << 30});
  strong[1][0].re = 2147483647;
  const oyx::FactorOut over = oyx::wht_factor(2, strong);
  check(probe.outside("irc_L", 24) && over.mode == oyx::kWhtDiagonal,
        "indefinite R: L saturated, then DIAGONAL", over.mode, oyx::kWhtDiagonal);

  // Pivot 1 at the floor and a strong L[2][1] with pivot 2 at the floor give W past 24 bits
  const int64_t big = 1 << 30;
  oyx::Mat near = diagonal_r({big, big, big});
  near[1][0].re = big - 512;
  near[2][0].re = big / 2;
  near[2][1].re = big / 2 - 256 + (1 << 19);
  const oyx::FactorOut first = oyx::wht_factor(3, near);
  const double unit = std::ldexp(1.0, 2 * first.e);
  near[2][2].re = std::llround(
      (static_cast<double>(first.l[2][0].re) * first.l[2][0].re +
       static_cast<double>(first.l[2][0].im) * first.l[2][0].im +
       static_cast<double>(first.l[2][1].re) * first.l[2][1].re +
       static_cast<double>(first.l[2][1].im) * first.l[2][1].im) /
      unit);
  probe.seen.clear();
  const oyx::FactorOut chain = oyx::wht_factor(3, near);
  const bool w_saturated = chain.mode == oyx::kWhtCholesky && probe.outside("irc_S", 24);
  check(w_saturated && chain.floored, "two pivots at the floor: rnd(S) saturated in CHOLESKY",
        w_saturated, 1);
  check(probe.outside("irc_Wx", 24), "the same case saturates the W word", probe.outside("irc_Wx", 24), 1);

  // Task shift at its cap, and below zero with a zero noise word
  const oyx::FactorOut unit_r = oyx::wht_factor(2, diagonal_r({1, 1}));
  oyx::Mat tiny(2, std::vector<oyx::Cplx>(2, oyx::Cplx{1, 0}));
  oyx::Mat full(2, std::vector<oyx::Cplx>(2, oyx::Cplx{-32768, 32767}));
  const oyx::WhitenOut capped = oyx::wht_whiten(2, 2, oyx::wht_factor(2, diagonal_r({1 << 30, 1 << 30})), tiny);
  const oyx::WhitenOut below = oyx::wht_whiten(2, 2, unit_r, full);
  const oyx::WhitenOut empty = oyx::wht_whiten(2, 2, unit_r, oyx::Mat(2, std::vector<oyx::Cplx>(2, oyx::Cplx{0, 0})));
  check(capped.k == 15 && capped.noise == (1u << 30), "k_t capped at 15, noise word 4^15", capped.k, 15);
  check(below.k < 0 && below.noise == 0, "k_t below zero gives a zero noise word", below.k, -1);
  check(empty.k == 15, "all-zero H takes k_t = 15", empty.k, 15);

  // H~ at the edge of 16 bits: W word 4095 and H parts of 32767
  int64_t h_peak = 0;
  for (int64_t rd = (1 << 30) + (1 << 16); rd < 2147483647 && h_peak == 0; rd += 1 << 16) {
    const oyx::FactorOut edge = oyx::wht_factor(1, diagonal_r({rd}));
    if (edge.wx[0][0].re != 4095) {
      continue;
    }
    const oyx::WhitenOut white = oyx::wht_whiten(1, 1, edge, oyx::Mat(1, {oyx::Cplx{32767, -32767}}));
    h_peak = std::max<int64_t>({white.h[0][0].re, -white.h[0][0].re, white.h[0][0].im, -white.h[0][0].im});
  }
  check(h_peak >= 32700 && h_peak <= 32767, "H~ at the top of the 16-bit range, inside it",
        static_cast<double>(h_peak), 32767);

  // Folded mantissa rounding up to 2^15 is saturated
  bool mantissa_saturated = false;
  oyx::FactorOut single{};
  for (int64_t rd = 2; rd < 1000 && !mantissa_saturated; ++rd) {
    single = oyx::wht_factor(1, diagonal_r({rd}));
    for (int64_t value = 16384; value < 32768 && !mantissa_saturated; ++value) {
      const int64_t sf = value * single.wx[0][0].re;
      int sh = -15;
      for (int64_t rest = sf; rest != 0; rest >>= 1) {
        ++sh;
      }
      const int64_t rounded = sh > 0 ? (sf + (static_cast<int64_t>(1) << (sh - 1))) >> sh : sf;
      if (rounded == 32768) {
        const oyx::FoldOut fold = oyx::wht_fold(1, single, 0, {oyx::Cplx{value, 0}}, 0);
        mantissa_saturated = fold.g[0].re == 32767;
      }
    }
  }
  check(mantissa_saturated, "folded mantissa rounded to 2^15 saturated", mantissa_saturated, 1);

  // Folded exponent clamped at both ends of 8 bits
  const oyx::FactorOut weak = oyx::wht_factor(1, diagonal_r({1}));
  const oyx::FoldOut low = oyx::wht_fold(1, single, -15, {oyx::Cplx{1, 0}}, -120);
  const oyx::FoldOut high = oyx::wht_fold(1, weak, 15, {oyx::Cplx{32767, 32767}}, 120);
  check(low.x == -128 && high.x == 127, "folded exponent clamped to -128 and 127", low.x, -128);

  // Exponent e at both ends
  check(oyx::wht_factor(1, diagonal_r({1})).e == 22 && oyx::wht_factor(1, diagonal_r({2147483647})).e == 7,
        "PRB exponent e from 22 (Rd = 1) to 7 (Rd = 2^31 - 1)", 22, 22);
  oyx::set_range_probe(nullptr);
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
  uint32_t desc[oyx::kDescWords] = {};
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
    uint32_t bad[oyx::kDescWords];
    std::copy(desc, desc + oyx::kDescWords, bad);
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
  uint32_t one_occ[oyx::kDescWords];
  std::copy(desc, desc + oyx::kDescWords, one_occ);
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
  uint32_t desc[oyx::kDescWords] = {0x55AAu,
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

// IRC job through memory: covariance item, record word 6 and the alignment rule
void test_irc_job() {
  std::printf("IRC job\n");
  const int m = 4;
  const int n = 2;
  const int qm = 4;
  const int s = 2;
  const uint32_t prb_start = 20;
  const uint32_t cov_base = 0x200000u;
  const uint32_t cov_stride = 0x140u;
  uint32_t desc[oyx::kDescWords] = {0x0C0Cu,
                                    m | (n << 4) | (qm << 8) | (s << 12) | (1u << 16) | (1u << 17) | (1u << 20),
                                    prb_start | (4u << 16),
                                    0x100000u, 0x40u, 0x20u, cov_base, cov_stride, 0x300000u, 0x4000u, 0x200u,
                                    0x400000u, 0x2000u, 0x100u, 0x500000u, 0x40u};
  check(oyx::check_desc(desc), "IRC descriptor with aligned covariance accepted", 1, 1);

  // Covariances: interference plus noise, rank one, indefinite and zero
  std::mt19937_64 rng(13);
  std::vector<oyx::Mat> covs;
  covs.push_back(lower_triangle(random_covariance(rng, m, 5000.0, 2, 20.0)));
  oyx::Mat rank_one(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  for (int i = 0; i < m; ++i) {
    for (int j = 0; j <= i; ++j) {
      rank_one[i][j].re = 1 << 24;
    }
  }
  covs.push_back(rank_one);
  oyx::Mat indefinite = diagonal_r({1 << 20, 1 << 20, 1 << 20, 1 << 20});
  indefinite[1][0].re = 2 << 20;
  covs.push_back(indefinite);
  covs.push_back(diagonal_r({0, -3, 0, 0}));

  TestMem mem;
  for (uint32_t p = 0; p < 4; ++p) {
    const uint32_t item = cov_base + (prb_start + p) * cov_stride;
    for (int i = 0; i < m; ++i) {
      for (int j = 0; j <= i; ++j) {
        const uint32_t entry = item + static_cast<uint32_t>(i * (i + 1) / 2 + j) * 8;
        const uint32_t parts[2] = {static_cast<uint32_t>(covs[p][i][j].re),
                                   static_cast<uint32_t>(i == j ? 0x7FFF0001 : covs[p][i][j].im)};
        for (int part = 0; part < 2; ++part) {
          for (uint32_t byte = 0; byte < 4; ++byte) {
            mem.data[entry + 4 * part + byte] = static_cast<uint8_t>(parts[part] >> (8 * byte));
          }
        }
      }
    }
  }
  const oyx::Record rec = oyx::run_job(desc, mem);
  check(rec.status == oyx::kStatusOk && rec.irc_floored_count == 1 && rec.irc_diag_count == 1,
        "record word 6: one floored PRB, one DIAGONAL PRB", rec.irc_floored_count * 16 + rec.irc_diag_count,
        17);

  // LLRs rebuilt from the IRC task functions, diagonal imaginary parts ignored
  auto word = [&](uint32_t a) {
    uint32_t value = 0;
    for (uint32_t byte = 0; byte < 4; ++byte) {
      auto it = mem.data.find(a + byte);
      value |= static_cast<uint32_t>(it == mem.data.end() ? fill(a + byte) : it->second) << (8 * byte);
    }
    return value;
  };
  int wrong = 0;
  for (uint32_t p = 0; p < 4; ++p) {
    const uint32_t prb = prb_start + p;
    const oyx::FactorOut factor = oyx::wht_factor(m, covs[p]);
    std::vector<oyx::IrcTaskOut> tasks;
    for (uint32_t o = 0; o < 2; ++o) {
      oyx::Mat h(m, std::vector<oyx::Cplx>(n));
      for (int r = 0; r < m; ++r) {
        for (int c = 0; c < n; ++c) {
          const uint32_t w = word(0x100000u + prb * 0x40u + o * 0x20u + (r * n + c) * 4);
          h[r][c] = oyx::Cplx{static_cast<int16_t>(w & 0xFFFFu), static_cast<int16_t>(w >> 16)};
        }
      }
      tasks.push_back(oyx::run_irc_task(m, n, qm, factor, h));
    }
    for (int sym = 0; sym < s; ++sym) {
      const oyx::IrcTaskOut& task = tasks[sym < 1 ? 0 : 1];
      for (int re = 0; re < 12; ++re) {
        std::vector<oyx::Cplx> y(m);
        for (int r = 0; r < m; ++r) {
          const uint32_t w = word(0x300000u + sym * 0x4000u + prb * 0x200u + (re * 4 + r) * 4);
          y[r] = oyx::Cplx{static_cast<int16_t>(w & 0xFFFFu), static_cast<int16_t>(w >> 16)};
        }
        for (int k = 0; k < n; ++k) {
          int8_t llr[8];
          const oyx::LayerOut& layer = task.layers[k];
          oyx::demap(qm, oyx::equalize(m, layer, y), layer.wm, layer.we, llr, nullptr);
          for (int b = 0; b < qm; ++b) {
            const uint32_t a = 0x400000u + sym * 0x2000u + prb * 0x100u + re * n * qm + k * qm + b;
            wrong += static_cast<int8_t>(mem.data[a]) != llr[b] ? 1 : 0;
          }
        }
      }
    }
  }
  check(wrong == 0, "IRC job bytes differing from the task functions", wrong, 0);

  // Covariance item alignment, needed with IRC only
  int misaligned_accepted = 0;
  const uint32_t bad_values[][2] = {{6, cov_base + 4}, {6, cov_base + 16}, {7, cov_stride + 4}, {7, 0x124u}};
  for (const auto& bad : bad_values) {
    uint32_t irc[oyx::kDescWords];
    std::copy(desc, desc + oyx::kDescWords, irc);
    irc[bad[0]] = bad[1];
    TestMem untouched;
    const oyx::Record bad_rec = oyx::run_job(irc, untouched);
    misaligned_accepted += (bad_rec.status != oyx::kStatusInvalidDescriptor || untouched.reads != 0) ? 1 : 0;
    irc[1] &= ~(1u << 17);
    misaligned_accepted += oyx::check_desc(irc) ? 0 : 1;
  }
  check(misaligned_accepted == 0, "covariance alignment enforced with IRC only", misaligned_accepted, 0);

  // MMSE records keep word 6 at zero
  uint32_t mmse[oyx::kDescWords];
  std::copy(desc, desc + oyx::kDescWords, mmse);
  mmse[1] &= ~(1u << 17);
  TestMem plain;
  const oyx::Record mmse_rec = oyx::run_job(mmse, plain);
  check(mmse_rec.irc_floored_count == 0 && mmse_rec.irc_diag_count == 0, "MMSE job word 6 zero",
        mmse_rec.irc_floored_count + mmse_rec.irc_diag_count, 0);
}

// Build a layer as the filter store holds it
oyx::LayerOut stored_layer(const std::vector<oyx::Cplx>& g, int x, uint32_t weight, bool dead) {
  oyx::LayerOut layer{};
  layer.dead = dead;
  layer.g = g;
  layer.x = x;
  layer.weight = weight;
  layer.we = static_cast<int>(weight >> 15);
  layer.wm = layer.we != 0 ? (1u << 15) + (weight & 0x7FFFu) : 0u;
  return layer;
}

bool layer_equal(const oyx::LayerOut& a, const oyx::LayerOut& b) {
  if (a.dead != b.dead || a.x != b.x || a.wm != b.wm || a.we != b.we || a.weight != b.weight ||
      a.g.size() != b.g.size()) {
    return false;
  }
  for (size_t c = 0; c < a.g.size(); ++c) {
    if (a.g[c].re != b.g[c].re || a.g[c].im != b.g[c].im) {
      return false;
    }
  }
  return true;
}

double weight_value(const oyx::LayerOut& layer) {
  return layer.we == 0 ? 0.0 : std::ldexp(static_cast<double>(layer.wm), layer.we - 33);
}

// Bound one part of a mixed entry in units of 2^X. The mix rounds once, and the row whose
// exponent is raised rounds once more, weighted by its share.
double entry_bound(int z0, int z1, int a) {
  const double share = z0 < z1 ? (128 - a) / 128.0 : (z1 < z0 ? a / 128.0 : 0.0);
  return 0.5 + 0.5 * share;
}

// Check synthetic mixes against double and the exact cases
void test_interp_mix() {
  std::printf("filter interpolation, synthetic rows\n");
  std::mt19937_64 rng(21);
  std::uniform_int_distribution<int> part(-32768, 32767);
  double worst_entry = 0;
  double worst_weight = 0;
  int inexact_equal = 0;
  int out_of_range = 0;
  int ends_wrong = 0;
  int dead_wrong = 0;
  int zero_row_wrong = 0;
  int unnormalized = 0;
  int mixes = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int m = 1 + static_cast<int>(rng() % 8);
    const int a = 1 + static_cast<int>(rng() % 127);

    // Draw rows at full scale, small, or at the 16-bit extremes
    std::vector<oyx::Cplx> g[2];
    int x[2];
    uint32_t weight[2];
    for (int t = 0; t < 2; ++t) {
      const int style = static_cast<int>(rng() % 4);
      for (int c = 0; c < m; ++c) {
        int64_t re = part(rng);
        int64_t im = part(rng);
        if (style == 1) {
          re /= 1 << (rng() % 12);
          im /= 1 << (rng() % 12);
        } else if (style == 2) {
          re = (rng() & 1) != 0 ? 32767 : -32768;
          im = (rng() & 1) != 0 ? 32767 : -32768;
        }
        g[t].push_back(oyx::Cplx{re, im});
      }
      x[t] = -40 + static_cast<int>(rng() % 50);
      const int we = (rng() % 8) == 0 ? 0 : 1 + static_cast<int>(rng() % 31);
      weight[t] = we == 0 ? 0u : oyx::weight_field((1u << 15) + (rng() % (1u << 15)), we);
    }
    if ((trial % 3) == 0) {
      x[1] = x[0];
    }
    if ((trial % 5) == 0) {
      weight[1] = (weight[0] & ~0x7FFFu) | (weight[1] & 0x7FFFu);
    }
    const oyx::LayerOut first = stored_layer(g[0], x[0], weight[0], false);
    const oyx::LayerOut second = stored_layer(g[1], x[1], weight[1], false);
    const oyx::LayerOut mixed = oyx::mix_layer(m, first, second, a);
    ++mixes;

    // Copy at both ends
    ends_wrong += layer_equal(oyx::mix_layer(m, first, second, 0), first) ? 0 : 1;
    ends_wrong += layer_equal(oyx::mix_layer(m, first, second, 128), second) ? 0 : 1;

    // Compare entries with the double mix
    const double alpha = a / 128.0;
    const double bound = entry_bound(x[0], x[1], a);
    for (int c = 0; c < m; ++c) {
      const int64_t parts[2][2] = {{g[0][c].re, g[0][c].im}, {g[1][c].re, g[1][c].im}};
      const int64_t got[2] = {mixed.g[c].re, mixed.g[c].im};
      for (int p = 0; p < 2; ++p) {
        const double ref = (1.0 - alpha) * std::ldexp(static_cast<double>(parts[0][p]), x[0]) +
                           alpha * std::ldexp(static_cast<double>(parts[1][p]), x[1]);
        const double error = std::fabs(std::ldexp(static_cast<double>(got[p]), mixed.x) - ref);
        worst_entry = std::max(worst_entry, error / std::ldexp(bound, mixed.x));
        out_of_range += (got[p] < -32768 || got[p] > 32767) ? 1 : 0;
        if (x[0] == x[1]) {
          const double exact = std::floor((128.0 * parts[0][p] + a * (parts[1][p] - parts[0][p])) / 128.0 + 0.5);
          inexact_equal += static_cast<double>(got[p]) != exact ? 1 : 0;
        }
      }
    }

    // Compare the weight with the double mix
    const int top = std::max(first.we, second.we);
    const double w_ref = (1.0 - alpha) * weight_value(first) + alpha * weight_value(second);
    if (top != 0) {
      const double share = first.we < second.we ? 1.0 - alpha : (second.we < first.we ? alpha : 0.0);
      const double unit = std::ldexp(1.0, top - 33);
      double w_bound = 0.5 * share * unit + std::ldexp(w_ref + unit, -15);
      if (mixed.we == 0) {
        w_bound += std::ldexp(1.0, -17);
      }
      worst_weight = std::max(worst_weight, std::fabs(weight_value(mixed) - w_ref) / w_bound);
    }
    if (mixed.we != 0 && (mixed.wm < (1u << 15) || mixed.wm >= (1u << 16) || mixed.we > 31 ||
                          mixed.weight != oyx::weight_field(mixed.wm, mixed.we))) {
      ++unnormalized;
    }

    // Kill the layer in either task
    for (int t = 0; t < 2; ++t) {
      const oyx::LayerOut dead = stored_layer(std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}), 0, 0, true);
      const oyx::LayerOut out = t == 0 ? oyx::mix_layer(m, dead, second, a) : oyx::mix_layer(m, first, dead, a);
      bool zero = out.dead && out.x == 0 && out.weight == 0 && out.wm == 0 && out.we == 0;
      for (const auto& value : out.g) {
        zero = zero && value.re == 0 && value.im == 0;
      }
      dead_wrong += zero ? 0 : 1;
      const oyx::LayerOut copy = t == 0 ? oyx::mix_layer(m, dead, second, 128) : oyx::mix_layer(m, first, dead, 0);
      dead_wrong += layer_equal(copy, t == 0 ? second : first) ? 0 : 1;
    }

    // Give one task an all-zero row
    const oyx::LayerOut empty =
        stored_layer(std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}), x[0] + 7, weight[0], false);
    const oyx::LayerOut half = oyx::mix_layer(m, empty, second, a);
    bool second_zero = true;
    for (const auto& value : g[1]) {
      second_zero = second_zero && value.re == 0 && value.im == 0;
    }
    const int expect_x = second_zero ? std::max(x[0] + 7, x[1]) : x[1];
    bool zero_row_ok = half.x == expect_x && !half.dead;
    for (int c = 0; c < m; ++c) {
      zero_row_ok = zero_row_ok &&
                    half.g[c].re == static_cast<int64_t>(std::floor(a * g[1][c].re / 128.0 + 0.5)) &&
                    half.g[c].im == static_cast<int64_t>(std::floor(a * g[1][c].im / 128.0 + 0.5));
    }
    zero_row_wrong += zero_row_ok ? 0 : 1;
  }
  std::printf("  %d mixes\n", mixes);
  check(worst_entry <= 1.0, "mixed entry error over its bound, worst", worst_entry, 1.0);
  check(inexact_equal == 0, "entries with equal exponents not the rounded mix", inexact_equal, 0);
  check(out_of_range == 0, "mixed entries outside 16 bits", out_of_range, 0);
  check(worst_weight <= 1.0, "mixed weight error over its bound, worst", worst_weight, 1.0);
  check(unnormalized == 0, "mixed weights off the weight format", unnormalized, 0);
  check(ends_wrong == 0, "a = 0 and a = 128 not an exact copy", ends_wrong, 0);
  check(dead_wrong == 0, "layer dead in one task not zeroed inside, copied at the ends", dead_wrong, 0);
  check(zero_row_wrong == 0, "all-zero row not taking the other exponent", zero_row_wrong, 0);
}

// Check mixed symbols and filters of real tasks against double precision
void test_interp_float() {
  std::printf("filter interpolation on channels changing between occasions\n");
  std::mt19937_64 rng(23);
  const int shapes[][2] = {{1, 1}, {2, 1}, {2, 2}, {3, 3}, {4, 2}, {4, 4}, {8, 4}, {8, 8}};
  const int weights[] = {1, 14, 43, 64, 85, 114, 127};
  double worst_exact = 0;
  double worst_rounded = 0;
  double worst_filter = 0;
  double sum_error = 0;
  double sum_power = 0;
  int64_t symbols = 0;
  int64_t clipped = 0;
  int irc_pairs = 0;
  int pairs = 0;
  for (const auto& shape : shapes) {
    const int m = shape[0];
    const int n = shape[1];
    for (int trial = 0; trial < 60; ++trial) {
      const bool irc = (trial % 3) == 2;
      const double amplitude = 300.0 * std::pow(10.0, (trial % 5) * 0.4);
      const double snr_db = (trial % 7) * 5.0;
      const double s2_real = n * amplitude * amplitude * 2 * std::pow(10.0, -snr_db / 10.0);
      const uint32_t s2 = static_cast<uint32_t>(std::max(1.0, std::round(s2_real)));

      // Decorrelate occasion 1 partly from occasion 0 and give it its own gain
      const oyx::Mat h0 = random_h(rng, m, n, amplitude);
      const oyx::Mat fresh = random_h(rng, m, n, amplitude);
      const double rho = 0.3 + 0.1 * (trial % 7);
      const double gain = (trial % 4) == 0 ? 0.25 : 1.0;
      oyx::Mat h1 = h0;
      for (int r = 0; r < m; ++r) {
        for (int c = 0; c < n; ++c) {
          const double scale = std::sqrt(1.0 - rho * rho);
          h1[r][c].re = std::lround(gain * (rho * h0[r][c].re + scale * fresh[r][c].re));
          h1[r][c].im = std::lround(gain * (rho * h0[r][c].im + scale * fresh[r][c].im));
        }
      }

      // Form both tasks
      oyx::FactorOut factor{};
      if (irc) {
        const oyx::Mat lower = lower_triangle(random_covariance(rng, m, std::min(s2_real, 1e9), m > 1 ? 1 : 0, 10.0));
        factor = oyx::wht_factor(m, lower);
      }
      std::vector<oyx::LayerOut> tasks[2];
      uint64_t noise_used[2] = {0, 0};
      bool singular = false;
      const oyx::Mat* hs[2] = {&h0, &h1};
      for (int t = 0; t < 2; ++t) {
        if (irc) {
          const oyx::IrcTaskOut out = oyx::run_irc_task(m, n, 8, factor, *hs[t]);
          tasks[t] = out.layers;
          singular = singular || out.task.singular;
        } else {
          const oyx::TaskOut out = oyx::run_task(m, n, 8, *hs[t], s2);
          tasks[t] = out.layers;
          noise_used[t] = out.aug.noise_used;
          singular = singular || out.singular;
        }
      }
      if (singular) {
        continue;
      }
      ++pairs;
      irc_pairs += irc ? 1 : 0;

      // Form the unbiased double MMSE filter of each MMSE occasion
      DMat reference[2];
      if (!irc) {
        for (int t = 0; t < 2; ++t) {
          const DMat hd = to_double(*hs[t], 1.0);
          reference[t] = double_mmse(hd, std::ldexp(static_cast<double>(noise_used[t]), -20));
          for (int k = 0; k < n; ++k) {
            cd wh = 0;
            for (int r = 0; r < m; ++r) {
              wh += reference[t][k][r] * hd[r][k];
            }
            for (int r = 0; r < m; ++r) {
              reference[t][k][r] /= wh.real();
            }
          }
        }
      }

      // Draw samples of a symbol between the occasions
      std::normal_distribution<double> normal(0.0, 1.0);
      std::vector<std::vector<oyx::Cplx>> ys(12, std::vector<oyx::Cplx>(m));
      for (auto& y : ys) {
        for (int r = 0; r < m; ++r) {
          double re = normal(rng) * std::sqrt(s2_real / 2);
          double im = normal(rng) * std::sqrt(s2_real / 2);
          for (int c = 0; c < n; ++c) {
            const double sym_re = (rng() & 1) != 0 ? 0.7071 : -0.7071;
            const double sym_im = (rng() & 1) != 0 ? 0.7071 : -0.7071;
            re += 0.5 * ((h0[r][c].re + h1[r][c].re) * sym_re - (h0[r][c].im + h1[r][c].im) * sym_im);
            im += 0.5 * ((h0[r][c].re + h1[r][c].re) * sym_im + (h0[r][c].im + h1[r][c].im) * sym_re);
          }
          y[r].re = std::max(-32768L, std::min(32767L, std::lround(re)));
          y[r].im = std::max(-32768L, std::min(32767L, std::lround(im)));
        }
      }

      for (int a : weights) {
        const double alpha = a / 128.0;
        const std::vector<oyx::LayerOut> mixed = oyx::mix_layers(m, tasks[0], tasks[1], a);
        for (int k = 0; k < n; ++k) {
          const oyx::LayerOut& layer = mixed[k];
          const oyx::LayerOut* own[2] = {&tasks[0][k], &tasks[1][k]};
          if (layer.dead) {
            continue;
          }

          // Compare the mixed filter with the mix of the double filters
          if (!irc) {
            double row_max = 0;
            double row_err = 0;
            for (int r = 0; r < m; ++r) {
              const cd ref = (1.0 - alpha) * reference[0][k][r] + alpha * reference[1][k][r];
              const cd got = cd(static_cast<double>(layer.g[r].re), static_cast<double>(layer.g[r].im)) *
                             std::ldexp(1.0, layer.x - 8);
              row_max = std::max({row_max, std::abs(reference[0][k][r]), std::abs(reference[1][k][r])});
              row_err = std::max(row_err, std::abs(got - ref));
            }
            worst_filter = std::max(worst_filter, row_err / row_max);
          }

          // Compare the symbol with the double mix of the occasions' outputs
          const int z0 = own[0]->x;
          const int z1 = own[1]->x;
          const double bound_row = entry_bound(z0, z1, a);
          for (const auto& y : ys) {
            cd exact[2];
            double x_round[2][2];
            for (int t = 0; t < 2; ++t) {
              cd acc = 0;
              for (int r = 0; r < m; ++r) {
                acc += cd(static_cast<double>(own[t]->g[r].re), static_cast<double>(own[t]->g[r].im)) *
                       cd(static_cast<double>(y[r].re), static_cast<double>(y[r].im));
              }
              exact[t] = acc * std::ldexp(1.0, own[t]->x);
              const oyx::Cplx rounded = oyx::equalize(m, *own[t], y);
              x_round[t][0] = static_cast<double>(rounded.re);
              x_round[t][1] = static_cast<double>(rounded.im);
            }
            double spread = 0;
            for (int r = 0; r < m; ++r) {
              spread += std::fabs(static_cast<double>(y[r].re)) + std::fabs(static_cast<double>(y[r].im));
            }
            const double bound = std::ldexp(bound_row * spread, layer.x) + 0.5;
            const oyx::Cplx got = oyx::equalize(m, layer, y);
            const cd ref = (1.0 - alpha) * exact[0] + alpha * exact[1];
            const double ref_parts[2] = {ref.real(), ref.imag()};
            const double got_parts[2] = {static_cast<double>(got.re), static_cast<double>(got.im)};
            bool in_range = true;
            for (int p = 0; p < 2; ++p) {
              in_range = in_range && std::fabs(ref_parts[p]) + bound < 32767.0 &&
                         std::fabs(x_round[0][p]) < 32767.0 && std::fabs(x_round[1][p]) < 32767.0;
            }
            if (!in_range) {
              ++clipped;
              continue;
            }
            for (int p = 0; p < 2; ++p) {
              const double mixed_round = (1.0 - alpha) * x_round[0][p] + alpha * x_round[1][p];
              worst_exact = std::max(worst_exact, std::fabs(got_parts[p] - ref_parts[p]) / bound);
              worst_rounded = std::max(worst_rounded, std::fabs(got_parts[p] - mixed_round) / (bound + 0.5));
            }
            sum_error += std::norm(cd(got_parts[0], got_parts[1]) - ref);
            sum_power += std::norm(ref);
            ++symbols;
          }
        }
      }
    }
  }
  std::printf("  %d task pairs (%d IRC), %lld layer symbols, %lld left out near saturation\n", pairs,
              irc_pairs, static_cast<long long>(symbols), static_cast<long long>(clipped));
  check(worst_exact <= 1.0, "mixed x against double mix of unrounded outputs, over bound", worst_exact, 1.0);
  check(worst_rounded <= 1.0, "mixed x against double mix of both outputs, over bound", worst_rounded, 1.0);
  std::printf("  mixed x error against double mix: mean %.3f LSB^2, %.1f dB of the symbol power\n",
              sum_error / static_cast<double>(symbols), 10.0 * std::log10(sum_error / sum_power));
  const double filter_bound = 1e-3 + std::sqrt(2.0) * std::ldexp(1.0, -13);
  check(worst_filter <= filter_bound, "mixed filter against double MMSE mix, relative", worst_filter,
        filter_bound);
}

// Check zero-weight and dead layers in real tasks
void test_interp_layers() {
  std::printf("filter interpolation, dead and zero-weight layers\n");
  std::mt19937_64 rng(29);
  const int m = 4;
  const int n = 2;
  int weak_found = 0;
  int weak_wrong = 0;
  for (int trial = 0; trial < 50; ++trial) {
    // Put layer 1 about 40 dB below the noise in occasion 0 only
    oyx::Mat h0 = random_h(rng, m, n, 3000.0);
    const oyx::Mat h1 = random_h(rng, m, n, 3000.0);
    for (int r = 0; r < m; ++r) {
      h0[r][1] = oyx::Cplx{h0[r][1].re / 300, h0[r][1].im / 300};
    }
    const uint32_t s2 = 4000000;
    const oyx::TaskOut t0 = oyx::run_task(m, n, 8, h0, s2);
    const oyx::TaskOut t1 = oyx::run_task(m, n, 8, h1, s2);
    const oyx::LayerOut& weak = t0.layers[1];
    if (weak.dead || weak.weight != 0 || t1.layers[1].dead || t1.layers[1].weight == 0) {
      continue;
    }
    ++weak_found;
    for (int a = 1; a < 128; a += 9) {
      const oyx::LayerOut mixed = oyx::mix_layer(m, weak, t1.layers[1], a);
      bool nonzero_row = false;
      for (const auto& value : mixed.g) {
        nonzero_row = nonzero_row || value.re != 0 || value.im != 0;
      }
      weak_wrong += (mixed.dead || !nonzero_row || mixed.weight == 0) ? 1 : 0;
    }
  }
  check(weak_found > 0 && weak_wrong == 0, "live zero-weight layer mixed, not dead", weak_wrong, 0);
  std::printf("  %d pairs with a live zero-weight layer\n", weak_found);

  // Kill layer 0 of occasion 0 by a zero column, and a whole task by zero H and noise
  int dead_wrong = 0;
  for (int trial = 0; trial < 20; ++trial) {
    oyx::Mat h0 = random_h(rng, m, n, 3000.0);
    const oyx::Mat h1 = random_h(rng, m, n, 3000.0);
    for (int r = 0; r < m; ++r) {
      h0[r][0] = oyx::Cplx{0, 0};
    }
    const oyx::TaskOut t0 = oyx::run_task(m, n, 8, h0, 100);
    const oyx::TaskOut t1 = oyx::run_task(m, n, 8, h1, 100);
    const oyx::TaskOut empty = oyx::run_task(m, n, 8, oyx::Mat(m, std::vector<oyx::Cplx>(n, oyx::Cplx{0, 0})), 0);
    dead_wrong += (t0.layers[0].dead && !t0.layers[1].dead && empty.singular) ? 0 : 1;
    for (int a = 1; a < 128; a += 7) {
      const std::vector<oyx::LayerOut> mixed = oyx::mix_layers(m, t0.layers, t1.layers, a);
      dead_wrong += (mixed[0].dead && mixed[0].weight == 0 && mixed[0].x == 0 && !mixed[1].dead) ? 0 : 1;
      for (const auto& layer : oyx::mix_layers(m, empty.layers, t1.layers, a)) {
        dead_wrong += layer.dead && layer.weight == 0 ? 0 : 1;
      }
    }
    dead_wrong += rows_equal(oyx::mix_layers(m, t0.layers, t1.layers, 128), t1.layers) ? 0 : 1;
    dead_wrong += rows_equal(oyx::mix_layers(m, empty.layers, t1.layers, 128), t1.layers) ? 0 : 1;
  }
  check(dead_wrong == 0, "dead in one task zeroed for 0 < a < 128 only", dead_wrong, 0);
}

// Build a two-occasion descriptor of three PRBs
void interp_desc(uint32_t desc[oyx::kDescWords], int m, int n, int qm, int s, int split, bool irc,
                 const int* weights) {
  const uint32_t words[16] = {0x0A5Cu,
                              m | (n << 4) | (qm << 8) | (s << 12) | (1u << 16) | (irc ? 1u << 17 : 0u) |
                                  (static_cast<uint32_t>(split) << 20),
                              7u | (3u << 16),
                              0x100000u, 0x400u, 0x200u, 0x200000u, 0x200u, 0x300000u, 0x8000u,
                              0x400u, 0x400000u, 0x4000u, 0x400u, 0x500000u, 0x40u};
  std::copy(words, words + 16, desc);
  std::fill(desc + 16, desc + oyx::kDescWords, 0u);
  if (weights != nullptr) {
    desc[1] |= 1u << 18;
    for (int sym = 0; sym < oyx::kMaxSym; ++sym) {
      desc[16 + sym / 4] |= static_cast<uint32_t>(weights[sym] & 0xFF) << (8 * (sym % 4));
    }
  }
}

// Write noise words and covariance items that suit the fill pattern
void interp_noise(std::map<uint32_t, uint8_t>& data, bool irc) {
  for (uint32_t p = 0; p < 16; ++p) {
    const uint32_t item = 0x200000u + p * 0x200u;
    if (!irc) {
      const uint32_t s2 = 0x00300000u + p * 0x20000u;
      for (uint32_t byte = 0; byte < 4; ++byte) {
        data[item + byte] = static_cast<uint8_t>(s2 >> (8 * byte));
      }
      continue;
    }
    for (int i = 0; i < 8; ++i) {
      for (int j = 0; j <= i; ++j) {
        const uint32_t entry = item + static_cast<uint32_t>(i * (i + 1) / 2 + j) * 8;
        const int32_t re = i == j ? 0x01000000 + static_cast<int32_t>(p) * 0x10000 : 0x00200000 - (i + j) * 0x40000;
        const int32_t im = i == j ? 0 : 0x00100000 * (i - j);
        for (uint32_t byte = 0; byte < 4; ++byte) {
          data[entry + byte] = static_cast<uint8_t>(static_cast<uint32_t>(re) >> (8 * byte));
          data[entry + 4 + byte] = static_cast<uint8_t>(static_cast<uint32_t>(im) >> (8 * byte));
        }
      }
    }
  }
}

bool same_memory(const TestMem& a, const TestMem& b) { return a.data == b.data && a.writes == b.writes; }

bool same_record(const oyx::Record& a, const oyx::Record& b) {
  return a.tag == b.tag && a.status == b.status && a.fail_addr == b.fail_addr && a.re_count == b.re_count &&
         a.sat_count == b.sat_count && a.singular_count == b.singular_count &&
         a.floored_count == b.floored_count && a.irc_floored_count == b.irc_floored_count &&
         a.irc_diag_count == b.irc_diag_count;
}

// Check INTERP jobs against SPLIT jobs and against the task functions
void test_interp_jobs() {
  std::printf("INTERP jobs\n");
  const int shapes[][3] = {{2, 2, 4}, {3, 2, 6}, {4, 4, 8}, {8, 8, 8}, {1, 1, 2}, {5, 3, 4}};
  int split_differ = 0;
  int split_jobs = 0;
  for (const auto& shape : shapes) {
    for (int irc = 0; irc < 2; ++irc) {
      const int s = 12;
      for (int split : {1, 5, 11}) {
        int weights[oyx::kMaxSym];
        for (int sym = 0; sym < oyx::kMaxSym; ++sym) {
          weights[sym] = sym >= s ? 255 : (sym < split ? 0 : 128);
        }
        uint32_t plain[oyx::kDescWords];
        uint32_t mixed[oyx::kDescWords];
        interp_desc(plain, shape[0], shape[1], shape[2], s, split, irc != 0, nullptr);
        interp_desc(mixed, shape[0], shape[1], shape[2], s, split, irc != 0, weights);
        TestMem plain_mem;
        TestMem mixed_mem;
        interp_noise(plain_mem.data, irc != 0);
        interp_noise(mixed_mem.data, irc != 0);
        const oyx::Record plain_rec = oyx::run_job(plain, plain_mem);
        const oyx::Record mixed_rec = oyx::run_job(mixed, oyx::kDescWords, mixed_mem);
        split_differ += (plain_rec.status == oyx::kStatusOk && same_record(plain_rec, mixed_rec) &&
                         same_memory(plain_mem, mixed_mem))
                            ? 0
                            : 1;

        // Leave SPLIT at 0 and 15 under INTERP
        for (uint32_t field : {0u, 15u}) {
          mixed[1] = (mixed[1] & ~(0xFu << 20)) | (field << 20);
          TestMem again;
          interp_noise(again.data, irc != 0);
          split_differ += (same_record(plain_rec, oyx::run_job(mixed, oyx::kDescWords, again)) &&
                           same_memory(plain_mem, again))
                              ? 0
                              : 1;
        }
        ++split_jobs;
      }
    }
  }
  check(split_differ == 0, "INTERP at 0 below SPLIT and 128 from it, bytes differing", split_differ, 0);
  std::printf("  %d job pairs, MMSE and IRC\n", split_jobs);

  // Rebuild a job with the slot weights from the task functions
  const int slot[oyx::kMaxSym] = {0, 0, 14, 28, 43, 57, 71, 85, 100, 114, 128, 128, 0, 0};
  int wrong = 0;
  int dead_symbols = 0;
  for (int irc = 0; irc < 2; ++irc) {
    const int m = 4;
    const int n = 3;
    const int qm = 6;
    const int s = 12;
    uint32_t desc[oyx::kDescWords];
    uint32_t plain[oyx::kDescWords];
    interp_desc(desc, m, n, qm, s, 0, irc != 0, slot);
    interp_desc(plain, m, n, qm, s, 6, irc != 0, nullptr);
    TestMem mem;
    TestMem plain_mem;
    interp_noise(mem.data, irc != 0);
    interp_noise(plain_mem.data, irc != 0);

    // Kill layer 1 of PRB 8 in occasion 0 by a zero column
    for (int r = 0; r < m; ++r) {
      for (uint32_t byte = 0; byte < 4; ++byte) {
        mem.data[0x100000u + 8 * 0x400u + (r * n + 1) * 4 + byte] = 0;
      }
    }
    const TestMem input = mem;
    oyx::JobTrace trace;
    const oyx::Record rec = oyx::run_job(desc, oyx::kDescWords, mem, &trace);
    const oyx::Record plain_rec = oyx::run_job(plain, plain_mem);
    wrong += (rec.status == oyx::kStatusOk && rec.re_count == 3u * 12 * s &&
              rec.floored_count == plain_rec.floored_count && trace.dead.size() == 6 &&
              (trace.dead[2] & 2u) != 0 && (trace.dead[3] & 2u) == 0)
                 ? 0
                 : 1;
    wrong += (mem.writes == 3 * s * 12 * n * qm + 3 * 2 * 2 * n &&
              static_cast<int>(mem.written.size()) == mem.writes)
                 ? 0
                 : 1;

    auto word = [&](uint32_t a) {
      uint32_t value = 0;
      for (uint32_t byte = 0; byte < 4; ++byte) {
        auto it = input.data.find(a + byte);
        value |= static_cast<uint32_t>(it == input.data.end() ? fill(a + byte) : it->second) << (8 * byte);
      }
      return value;
    };
    auto sample = [&](uint32_t a) {
      const uint32_t w = word(a);
      return oyx::Cplx{static_cast<int16_t>(w & 0xFFFFu), static_cast<int16_t>(w >> 16)};
    };
    for (uint32_t p = 7; p < 10; ++p) {
      oyx::FactorOut factor{};
      if (irc != 0) {
        oyx::Mat r(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
        for (int i = 0; i < m; ++i) {
          for (int j = 0; j <= i; ++j) {
            const uint32_t entry = 0x200000u + p * 0x200u + static_cast<uint32_t>(i * (i + 1) / 2 + j) * 8;
            r[i][j] = oyx::Cplx{static_cast<int32_t>(word(entry)), static_cast<int32_t>(word(entry + 4))};
          }
        }
        factor = oyx::wht_factor(m, r);
      }
      std::vector<oyx::LayerOut> tasks[2];
      for (uint32_t o = 0; o < 2; ++o) {
        oyx::Mat h(m, std::vector<oyx::Cplx>(n));
        for (int r = 0; r < m; ++r) {
          for (int c = 0; c < n; ++c) {
            h[r][c] = sample(0x100000u + p * 0x400u + o * 0x200u + (r * n + c) * 4);
          }
        }
        tasks[o] = irc != 0 ? oyx::run_irc_task(m, n, qm, factor, h).layers
                            : oyx::run_task(m, n, qm, h, word(0x200000u + p * 0x200u)).layers;
        for (int k = 0; k < n; ++k) {
          const uint32_t a = 0x500000u + p * 0x40u + o * 16 + 2 * k;
          wrong += static_cast<uint32_t>(mem.data[a] | (mem.data[a + 1] << 8)) != tasks[o][k].report ? 1 : 0;
        }
      }
      for (int sym = 0; sym < s; ++sym) {
        const std::vector<oyx::LayerOut> layers = oyx::mix_layers(m, tasks[0], tasks[1], slot[sym]);
        for (int re = 0; re < 12; ++re) {
          std::vector<oyx::Cplx> y(m);
          for (int r = 0; r < m; ++r) {
            y[r] = sample(0x300000u + sym * 0x8000u + p * 0x400u + (re * 4 + r) * 4);
          }
          for (int k = 0; k < n; ++k) {
            int8_t llr[8];
            oyx::demap(qm, oyx::equalize(m, layers[k], y), layers[k].wm, layers[k].we, llr, nullptr);
            for (int b = 0; b < qm; ++b) {
              const uint32_t a = 0x400000u + sym * 0x4000u + p * 0x400u + re * n * qm + k * qm + b;
              wrong += static_cast<int8_t>(mem.data[a]) != llr[b] ? 1 : 0;
              if (p == 8 && k == 1 && slot[sym] > 0 && slot[sym] < 128) {
                dead_symbols += re == 0 && b == 0 ? 1 : 0;
                wrong += mem.data[a] != 0 ? 1 : 0;
              }
            }
          }
        }
      }
    }
  }
  check(wrong == 0, "slot-weight job bytes differing from the task functions", wrong, 0);
  check(dead_symbols == 2 * 8, "symbols zeroed for a layer dead in occasion 0", dead_symbols, 16);
}

// Check the INTERP rules and the weight words
void test_interp_desc() {
  std::printf("INTERP descriptor rules\n");
  int weights[oyx::kMaxSym];
  for (int sym = 0; sym < oyx::kMaxSym; ++sym) {
    weights[sym] = 9 * sym;
  }
  uint32_t base[oyx::kDescWords];
  interp_desc(base, 2, 2, 4, 10, 3, false, weights);
  int wrong = oyx::check_desc(base, oyx::kDescWords) ? 0 : 1;

  // Decode the example weight words
  const uint32_t example[4] = {0x1C0E0000u, 0x5547392Bu, 0x80807264u, 0u};
  const int expect[12] = {0, 0, 14, 28, 43, 57, 71, 85, 100, 114, 128, 128};
  std::copy(example, example + 4, base + 16);
  const oyx::Desc decoded = oyx::decode_desc(base, oyx::kDescWords);
  for (int sym = 0; sym < 12; ++sym) {
    wrong += decoded.weight[sym] != expect[sym] ? 1 : 0;
  }
  wrong += decoded.interp ? 0 : 1;
  check(wrong == 0, "INTERP descriptor and example weight words decoded", wrong, 0);

  // Refuse the invalid cases without touching memory
  int missed = 0;
  auto refused = [&](const uint32_t* desc) {
    TestMem untouched;
    const oyx::Record rec = oyx::run_job(desc, oyx::kDescWords, untouched);
    return !oyx::check_desc(desc, oyx::kDescWords) && rec.status == oyx::kStatusInvalidDescriptor &&
           rec.re_count == 0 && untouched.reads == 0 && untouched.writes == 0;
  };
  uint32_t bad[oyx::kDescWords];
  interp_desc(bad, 2, 2, 4, 10, 3, false, weights);
  bad[1] &= ~(1u << 16);
  missed += refused(bad) ? 0 : 1;
  bad[1] &= ~(0xFu << 20);
  missed += refused(bad) ? 0 : 1;
  for (int sym = 0; sym < 10; ++sym) {
    for (int value : {129, 200, 255}) {
      int high[oyx::kMaxSym];
      std::copy(weights, weights + oyx::kMaxSym, high);
      high[sym] = value;
      interp_desc(bad, 2, 2, 4, 10, 3, false, high);
      missed += refused(bad) ? 0 : 1;
    }
  }
  check(missed == 0, "INTERP rules not enforced", missed, 0);

  // Accept weights beyond S, any SPLIT, the reserved half of word 19 and weights without INTERP
  int rejected = 0;
  for (int sym = 10; sym < oyx::kMaxSym; ++sym) {
    int high[oyx::kMaxSym];
    std::copy(weights, weights + oyx::kMaxSym, high);
    high[sym] = 255;
    uint32_t desc[oyx::kDescWords];
    interp_desc(desc, 2, 2, 4, 10, 3, false, high);
    rejected += oyx::check_desc(desc, oyx::kDescWords) ? 0 : 1;
  }
  for (uint32_t split : {0u, 9u, 10u, 15u}) {
    uint32_t desc[oyx::kDescWords];
    interp_desc(desc, 2, 2, 4, 10, 3, false, weights);
    desc[1] = (desc[1] & ~(0xFu << 20)) | (split << 20);
    rejected += oyx::check_desc(desc, oyx::kDescWords) ? 0 : 1;
  }
  {
    int full[oyx::kMaxSym];
    std::fill(full, full + oyx::kMaxSym, 128);
    uint32_t desc[oyx::kDescWords];
    interp_desc(desc, 2, 2, 4, 14, 3, false, full);
    desc[19] |= 0xFFFF0000u;
    rejected += oyx::check_desc(desc, oyx::kDescWords) ? 0 : 1;
  }
  uint32_t plain[oyx::kDescWords];
  interp_desc(plain, 2, 2, 4, 10, 3, false, nullptr);
  std::fill(plain + 16, plain + oyx::kDescWords, 0xFFFFFFFFu);
  rejected += oyx::check_desc(plain, oyx::kDescWords) ? 0 : 1;
  check(rejected == 0, "valid INTERP-related descriptors refused", rejected, 0);

  // Run without INTERP, where words 16 to 19 change nothing, and through 16 words
  int differ = 0;
  for (int irc = 0; irc < 2; ++irc) {
    uint32_t zero[oyx::kDescWords];
    interp_desc(zero, 3, 2, 4, 4, 2, irc != 0, nullptr);
    std::copy(zero, zero + oyx::kDescWords, plain);
    std::fill(plain + 16, plain + oyx::kDescWords, 0xFFFFFFFFu);
    TestMem zero_mem;
    TestMem plain_mem;
    TestMem short_mem;
    interp_noise(zero_mem.data, irc != 0);
    interp_noise(plain_mem.data, irc != 0);
    interp_noise(short_mem.data, irc != 0);
    const oyx::Record zero_rec = oyx::run_job(zero, oyx::kDescWords, zero_mem);
    const oyx::Record plain_rec = oyx::run_job(plain, oyx::kDescWords, plain_mem);
    const oyx::Record short_rec = oyx::run_job(plain, oyx::kDescWordsBase, short_mem);
    differ += (same_record(zero_rec, plain_rec) && same_memory(zero_mem, plain_mem)) ? 0 : 1;
    differ += (same_record(zero_rec, short_rec) && same_memory(zero_mem, short_mem)) ? 0 : 1;

    // Run INTERP at weight 0 through 16 and 20 words
    int none[oyx::kMaxSym] = {};
    interp_desc(zero, 3, 2, 4, 4, 2, irc != 0, none);
    TestMem long_mem;
    TestMem cut_mem;
    interp_noise(long_mem.data, irc != 0);
    interp_noise(cut_mem.data, irc != 0);
    const oyx::Record long_rec = oyx::run_job(zero, oyx::kDescWords, long_mem);
    const oyx::Record cut_rec = oyx::run_job(zero, oyx::kDescWordsBase, cut_mem);
    differ += (same_record(long_rec, cut_rec) && same_memory(long_mem, cut_mem)) ? 0 : 1;
  }
  check(differ == 0, "jobs changed by unused weight words or by the word count", differ, 0);
}

// Equalizer sum at M = 16 with every part at the negative limit, which needs 37 bits
void test_wide_equalizer() {
  std::printf("16-antenna equalizer sum\n");
  oyx::LayerOut layer{};
  layer.g.assign(16, oyx::Cplx{-32768, -32768});
  const std::vector<oyx::Cplx> y(16, oyx::Cplx{-32768, -32768});
  int wrong = 0;
  const int exponents[] = {0, -20, -21, -22};
  const int64_t expected[] = {32767, 32767, 16384, 8192};
  for (int i = 0; i < 4; ++i) {
    layer.x = exponents[i];
    const oyx::Cplx x = oyx::equalize(16, layer, y);
    wrong += (x.re == 0 && x.im == expected[i]) ? 0 : 1;
  }
  check(wrong == 0, "full-scale sums of 16 antennas rounded wrong", wrong, 0);
}

// Descriptor of three PRBs from PRB 7 with room for 16 x 8 items; M = 16 goes in as 0
void wide_desc(uint32_t desc[oyx::kDescWords], int m, int n, int qm, int s, int split, bool irc) {
  const uint32_t field = static_cast<uint32_t>(m) & 0xFu;
  const uint32_t words[16] = {0x16A5u,
                              field | (n << 4) | (qm << 8) | (s << 12) |
                                  (split != 0 ? 1u << 16 : 0u) | (irc ? 1u << 17 : 0u) |
                                  (static_cast<uint32_t>(split) << 20),
                              7u | (3u << 16),
                              0x100000u, 0x400u, 0x200u, 0x200000u, 0x20u, 0x300000u, 0x8000u,
                              0x400u, 0x400000u, 0x4000u, 0x400u, 0x500000u, 0x40u};
  std::copy(words, words + 16, desc);
  std::fill(desc + 16, desc + oyx::kDescWords, 0u);
}

// Shape rules of both builds
void test_wide_desc() {
  std::printf("16-antenna build: descriptor rules\n");
  struct Case {
    int m;
    int n;
    bool irc;
    bool narrow;
    bool wide;
  };
  const Case cases[] = {
      {1, 1, false, true, true},    {8, 8, false, true, true},    {9, 1, false, false, true},
      {12, 6, false, false, true},  {15, 8, false, false, true},  {16, 8, false, false, true},
      {16, 1, false, false, true},  {16, 9, false, false, false}, {9, 9, false, false, false},
      {12, 13, false, false, false}, {3, 4, false, false, false}, {16, 0, false, false, false},
      {8, 8, true, true, true},     {9, 1, true, false, oyx::kIrcMaxM >= 9},
      {16, 8, true, false, oyx::kIrcMaxM >= 16},
  };
  const oyx::Config narrow{8};
  const oyx::Config wide{16};
  int missed = 0;
  for (const Case& item : cases) {
    uint32_t desc[oyx::kDescWords];
    wide_desc(desc, item.m, item.n, 4, 3, 1, item.irc);
    const bool got_narrow = oyx::check_desc(desc, oyx::kDescWords, narrow);
    const bool got_wide = oyx::check_desc(desc, oyx::kDescWords, wide);
    bool quiet = true;
    for (const oyx::Config& config : {narrow, wide}) {
      if (oyx::check_desc(desc, oyx::kDescWords, config)) {
        continue;
      }
      TestMem untouched;
      const oyx::Record rec = oyx::run_job(desc, oyx::kDescWords, untouched, nullptr, config);
      quiet = quiet && rec.status == oyx::kStatusInvalidDescriptor && rec.tag == 0x16A5u &&
              untouched.reads == 0 && untouched.writes == 0;
    }
    if (got_narrow != item.narrow || got_wide != item.wide || !quiet) {
      std::printf("  rule not kept: M %d N %d IRC %d, valid %d and %d on the 8- and 16-antenna builds\n",
                  item.m, item.n, item.irc ? 1 : 0, got_narrow ? 1 : 0, got_wide ? 1 : 0);
      ++missed;
    }
  }
  check(missed == 0, "shape rules not kept on either build", missed, 0);
  uint32_t desc[oyx::kDescWords];
  wide_desc(desc, 16, 8, 8, 2, 1, false);
  check(oyx::decode_desc(desc).m == 16 && (desc[1] & 0xFu) == 0, "M field 0 decodes as 16", 1, 1);
}

// IQ pitch of the memory layout: M rounded up to 1, 2, 4, 8 or 16
int layout_pitch(int m) {
  for (int pitch : {1, 2, 4, 8, 16}) {
    if (m <= pitch) {
      return pitch;
    }
  }
  return 0;
}

// 16-antenna jobs against the task functions at the addresses of the memory layout
void test_wide_layout() {
  std::printf("16-antenna build: memory layout\n");
  const oyx::Config wide{16};
  const int shapes[][4] = {{12, 6, 4, 2}, {16, 8, 8, 1}, {9, 3, 2, 0}, {16, 1, 6, 3}};
  int wrong = 0;
  int bad_writes = 0;
  for (const auto& shape : shapes) {
    const int m = shape[0];
    const int n = shape[1];
    const int qm = shape[2];
    const int split = shape[3];
    const int s = 4;
    const int occasions = split != 0 ? 2 : 1;
    const int pitch = layout_pitch(m);
    uint32_t desc[oyx::kDescWords];
    wide_desc(desc, m, n, qm, s, split, false);
    TestMem mem;
    for (uint32_t p = 7; p < 10; ++p) {
      const uint32_t s2 = 0x00200000u + p * 0x40000u;
      for (uint32_t byte = 0; byte < 4; ++byte) {
        mem.data[0x200000u + p * 0x20u + byte] = static_cast<uint8_t>(s2 >> (8 * byte));
      }
    }
    const TestMem input = mem;
    const oyx::Record rec = oyx::run_job(desc, oyx::kDescWords, mem, nullptr, wide);

    auto word = [&](uint32_t a) {
      uint32_t value = 0;
      for (uint32_t byte = 0; byte < 4; ++byte) {
        auto it = input.data.find(a + byte);
        value |= static_cast<uint32_t>(it == input.data.end() ? fill(a + byte) : it->second) << (8 * byte);
      }
      return value;
    };
    auto sample = [&](uint32_t a) {
      const uint32_t w = word(a);
      return oyx::Cplx{static_cast<int16_t>(w & 0xFFFFu), static_cast<int16_t>(w >> 16)};
    };
    for (uint32_t p = 7; p < 10; ++p) {
      std::vector<oyx::TaskOut> tasks;
      for (int o = 0; o < occasions; ++o) {
        oyx::Mat h(m, std::vector<oyx::Cplx>(n));
        for (int r = 0; r < m; ++r) {
          for (int c = 0; c < n; ++c) {
            h[r][c] = sample(0x100000u + p * 0x400u + o * 0x200u + (r * n + c) * 4);
          }
        }
        tasks.push_back(oyx::run_task(m, n, qm, h, word(0x200000u + p * 0x20u)));
        for (int k = 0; k < n; ++k) {
          const uint32_t a = 0x500000u + p * 0x40u + o * 16 + 2 * k;
          wrong += static_cast<uint32_t>(mem.data[a] | (mem.data[a + 1] << 8)) != tasks.back().layers[k].report;
        }
      }
      for (int sym = 0; sym < s; ++sym) {
        const oyx::TaskOut& task = tasks[occasions == 2 && sym >= split ? 1 : 0];
        for (int re = 0; re < 12; ++re) {
          std::vector<oyx::Cplx> y(m);
          for (int r = 0; r < m; ++r) {
            y[r] = sample(0x300000u + sym * 0x8000u + p * 0x400u + (re * pitch + r) * 4);
          }
          for (int k = 0; k < n; ++k) {
            int8_t llr[8];
            const oyx::LayerOut& layer = task.layers[k];
            oyx::demap(qm, oyx::equalize(m, layer, y), layer.wm, layer.we, llr, nullptr);
            for (int b = 0; b < qm; ++b) {
              const uint32_t a = 0x400000u + sym * 0x4000u + p * 0x400u + re * n * qm + k * qm + b;
              wrong += static_cast<int8_t>(mem.data[a]) != llr[b] ? 1 : 0;
            }
          }
        }
      }
    }
    const int expected_writes = 3 * s * 12 * n * qm + 3 * occasions * 2 * n;
    bad_writes += (rec.status == oyx::kStatusOk && rec.re_count == 3u * 12 * s && mem.writes == expected_writes &&
                   static_cast<int>(mem.written.size()) == mem.writes)
                      ? 0
                      : 1;
    std::printf("  %dx%d job, IQ pitch %d, %d bytes written\n", m, n, pitch, mem.writes);
  }
  check(wrong == 0, "16-antenna job bytes differing from the layout", wrong, 0);
  check(bad_writes == 0, "16-antenna jobs with a wrong record or write count", bad_writes, 0);
}

// Jobs with M up to 8 give the same memory and record on both builds
void test_cross_build() {
  std::printf("jobs with M up to 8 on both builds\n");
  const oyx::Config narrow{8};
  const oyx::Config wide{16};
  const int shapes[][3] = {{1, 1, 2}, {2, 2, 4}, {3, 2, 6}, {5, 3, 4}, {8, 4, 8}, {8, 8, 8}};
  const int slot[oyx::kMaxSym] = {0, 0, 14, 28, 43, 57, 71, 85, 100, 114, 128, 128, 0, 0};
  int differ = 0;
  int jobs = 0;
  for (const auto& shape : shapes) {
    for (int irc = 0; irc < 2; ++irc) {
      for (int interp = 0; interp < 2; ++interp) {
        uint32_t desc[oyx::kDescWords];
        interp_desc(desc, shape[0], shape[1], shape[2], 12, 6, irc != 0, interp != 0 ? slot : nullptr);
        TestMem first;
        TestMem second;
        interp_noise(first.data, irc != 0);
        interp_noise(second.data, irc != 0);
        const oyx::Record a = oyx::run_job(desc, oyx::kDescWords, first, nullptr, narrow);
        const oyx::Record b = oyx::run_job(desc, oyx::kDescWords, second, nullptr, wide);
        differ += (a.status == oyx::kStatusOk && same_record(a, b) && same_memory(first, second)) ? 0 : 1;
        ++jobs;
      }
    }
  }
  check(differ == 0, "jobs whose bytes or record differ between builds", differ, 0);
  std::printf("  %d jobs, MMSE and IRC, SPLIT and INTERP\n", jobs);
}

// INTERP at 16 antennas: weights of 0 and 128 give the SPLIT job
void test_wide_interp() {
  std::printf("16-antenna build: INTERP jobs\n");
  const oyx::Config wide{16};
  const int shapes[][3] = {{16, 8, 8}, {12, 6, 4}, {9, 2, 2}};
  int differ = 0;
  for (const auto& shape : shapes) {
    for (int split : {1, 7, 11}) {
      int weights[oyx::kMaxSym];
      for (int sym = 0; sym < oyx::kMaxSym; ++sym) {
        weights[sym] = sym < split ? 0 : 128;
      }
      uint32_t plain[oyx::kDescWords];
      uint32_t mixed[oyx::kDescWords];
      interp_desc(plain, shape[0] & 0xF, shape[1], shape[2], 12, split, false, nullptr);
      interp_desc(mixed, shape[0] & 0xF, shape[1], shape[2], 12, split, false, weights);
      TestMem plain_mem;
      TestMem mixed_mem;
      interp_noise(plain_mem.data, false);
      interp_noise(mixed_mem.data, false);
      const oyx::Record a = oyx::run_job(plain, oyx::kDescWords, plain_mem, nullptr, wide);
      const oyx::Record b = oyx::run_job(mixed, oyx::kDescWords, mixed_mem, nullptr, wide);
      differ += (a.status == oyx::kStatusOk && same_record(a, b) && same_memory(plain_mem, mixed_mem)) ? 0 : 1;
    }
  }
  check(differ == 0, "INTERP at 0 and 128 against SPLIT, 16-antenna jobs differing", differ, 0);
}

// IRC above 8 antennas follows the IrcMaxM setting on the 16-antenna build only
void test_wide_irc_desc() {
  std::printf("16-antenna build: IRC descriptor rules\n");
  const oyx::Config narrow{8};
  const oyx::Config wide{16};
  const oyx::Config wide_irc{16, 16};
  int missed = 0;
  for (const int m : {1, 8, 9, 12, 15, 16}) {
    uint32_t desc[oyx::kDescWords];
    wide_desc(desc, m, std::min(m, 8), 6, 3, 1, true);
    const bool expect_narrow = m <= 8;
    const bool expect_wide = m <= oyx::kIrcMaxM;
    const bool got_narrow = oyx::check_desc(desc, oyx::kDescWords, narrow);
    const bool got_wide = oyx::check_desc(desc, oyx::kDescWords, wide);
    const bool got_wide_irc = oyx::check_desc(desc, oyx::kDescWords, wide_irc);
    if (got_narrow != expect_narrow || got_wide != expect_wide || !got_wide_irc) {
      std::printf("  rule not kept: IRC M %d, valid %d, %d and %d with IrcMaxM 8, %d and 16\n", m,
                  got_narrow ? 1 : 0, got_wide ? 1 : 0, got_wide_irc ? 1 : 0, oyx::kIrcMaxM);
      ++missed;
    }
  }
  check(missed == 0, "IRC shape rules not kept", missed, 0);
  std::printf("  IrcMaxM of the model: %d\n", oyx::kIrcMaxM);
}

// IRC jobs of 9 to 16 antennas against the task functions at the addresses of the layout
void test_wide_irc_job() {
  std::printf("16-antenna build: IRC jobs\n");
  const oyx::Config wide_irc{16, 16};
  const int shapes[][4] = {{16, 8, 8, 1}, {12, 3, 4, 2}, {9, 1, 2, 0}, {16, 5, 6, 3}};
  const uint32_t cov_base = 0x200000u;
  const uint32_t cov_stride = 0x460u;
  std::mt19937_64 rng(23);
  int wrong = 0;
  int bad_records = 0;
  for (const auto& shape : shapes) {
    const int m = shape[0];
    const int n = shape[1];
    const int qm = shape[2];
    const int split = shape[3];
    const int s = 4;
    const int occasions = split != 0 ? 2 : 1;
    const int pitch = layout_pitch(m);
    uint32_t desc[oyx::kDescWords];
    wide_desc(desc, m, n, qm, s, split, true);
    desc[7] = cov_stride;

    // Interference plus noise, rank one, indefinite and zero on PRBs 7 to 10
    std::vector<oyx::Mat> covs;
    covs.push_back(lower_triangle(random_covariance(rng, m, 2.0e5, 3, 20.0)));
    oyx::Mat rank_one(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
    for (int i = 0; i < m; ++i) {
      for (int j = 0; j <= i; ++j) {
        rank_one[i][j].re = 1 << 24;
      }
    }
    covs.push_back(rank_one);
    oyx::Mat indefinite = diagonal_r(std::vector<int64_t>(m, 1 << 20));
    indefinite[m - 1][m - 2].re = 2 << 20;
    covs.push_back(indefinite);
    covs.push_back(diagonal_r(std::vector<int64_t>(m, 0)));
    desc[2] = 7u | (4u << 16);

    TestMem mem;
    for (uint32_t p = 0; p < 4; ++p) {
      const uint32_t item = cov_base + (7 + p) * cov_stride;
      for (int i = 0; i < m; ++i) {
        for (int j = 0; j <= i; ++j) {
          const uint32_t entry = item + static_cast<uint32_t>(i * (i + 1) / 2 + j) * 8;
          const uint32_t parts[2] = {static_cast<uint32_t>(covs[p][i][j].re),
                                     static_cast<uint32_t>(i == j ? 0x12345678 : covs[p][i][j].im)};
          for (int part = 0; part < 2; ++part) {
            for (uint32_t byte = 0; byte < 4; ++byte) {
              mem.data[entry + 4 * part + byte] = static_cast<uint8_t>(parts[part] >> (8 * byte));
            }
          }
        }
      }
    }
    const TestMem input = mem;
    TestMem refused = mem;
    const oyx::Record rec = oyx::run_job(desc, oyx::kDescWords, mem, nullptr, wide_irc);
    const oyx::Record default_rec = oyx::run_job(desc, oyx::kDescWords, refused, nullptr, oyx::Config{16});
    const bool default_ok = oyx::kIrcMaxM >= m ? default_rec.status == oyx::kStatusOk
                                               : default_rec.status == oyx::kStatusInvalidDescriptor &&
                                                     refused.reads == 0 && refused.writes == 0;

    auto word = [&](uint32_t a) {
      uint32_t value = 0;
      for (uint32_t byte = 0; byte < 4; ++byte) {
        auto it = input.data.find(a + byte);
        value |= static_cast<uint32_t>(it == input.data.end() ? fill(a + byte) : it->second) << (8 * byte);
      }
      return value;
    };
    auto sample = [&](uint32_t a) {
      const uint32_t w = word(a);
      return oyx::Cplx{static_cast<int16_t>(w & 0xFFFFu), static_cast<int16_t>(w >> 16)};
    };
    int floored = 0;
    int diagonal = 0;
    for (uint32_t p = 7; p < 11; ++p) {
      const oyx::FactorOut factor = oyx::wht_factor(m, covs[p - 7]);
      floored += factor.mode == oyx::kWhtCholesky && factor.floored ? 1 : 0;
      diagonal += factor.mode == oyx::kWhtDiagonal ? 1 : 0;
      std::vector<oyx::IrcTaskOut> tasks;
      for (int o = 0; o < occasions; ++o) {
        oyx::Mat h(m, std::vector<oyx::Cplx>(n));
        for (int r = 0; r < m; ++r) {
          for (int c = 0; c < n; ++c) {
            h[r][c] = sample(0x100000u + p * 0x400u + o * 0x200u + (r * n + c) * 4);
          }
        }
        tasks.push_back(oyx::run_irc_task(m, n, qm, factor, h));
        for (int k = 0; k < n; ++k) {
          const uint32_t a = 0x500000u + p * 0x40u + o * 16 + 2 * k;
          wrong += static_cast<uint32_t>(mem.data[a] | (mem.data[a + 1] << 8)) != tasks.back().layers[k].report;
        }
      }
      for (int sym = 0; sym < s; ++sym) {
        const oyx::IrcTaskOut& task = tasks[occasions == 2 && sym >= split ? 1 : 0];
        for (int re = 0; re < 12; ++re) {
          std::vector<oyx::Cplx> y(m);
          for (int r = 0; r < m; ++r) {
            y[r] = sample(0x300000u + sym * 0x8000u + p * 0x400u + (re * pitch + r) * 4);
          }
          for (int k = 0; k < n; ++k) {
            int8_t llr[8];
            const oyx::LayerOut& layer = task.layers[k];
            oyx::demap(qm, oyx::equalize(m, layer, y), layer.wm, layer.we, llr, nullptr);
            for (int b = 0; b < qm; ++b) {
              const uint32_t a = 0x400000u + sym * 0x4000u + p * 0x400u + re * n * qm + k * qm + b;
              wrong += static_cast<int8_t>(mem.data[a]) != llr[b] ? 1 : 0;
            }
          }
        }
      }
    }
    bad_records += (rec.status == oyx::kStatusOk && rec.re_count == 4u * 12 * s &&
                    rec.irc_floored_count == floored && rec.irc_diag_count == diagonal && diagonal >= 1 &&
                    default_ok)
                       ? 0
                       : 1;
    std::printf("  IRC %dx%d job: %d floored and %d diagonal PRBs, %d bytes written\n", m, n,
                rec.irc_floored_count, rec.irc_diag_count, mem.writes);
  }
  check(wrong == 0, "16-antenna IRC job bytes differing from the task functions", wrong, 0);
  check(bad_records == 0, "16-antenna IRC jobs with a wrong record", bad_records, 0);
}

}  // namespace

int main() {
  test_tables();
  test_newton();
  test_qr_and_filter("QR and filter on random channels", 1,
                     {{1, 1}, {2, 1}, {2, 2}, {3, 3}, {4, 2}, {4, 4}, {8, 4}, {8, 8}});
  test_demap();
  test_jobs();
  test_layout();
  test_irc_float("IRC factor and filter on interference channels", 7,
                 {{1, 1}, {2, 1}, {2, 2}, {3, 3}, {4, 2}, {4, 4}, {8, 4}, {8, 8}});
  test_irc_modes();
  test_irc_limits();
  test_irc_job();
  test_interp_mix();
  test_interp_float();
  test_interp_layers();
  test_interp_jobs();
  test_interp_desc();
  test_qr_and_filter("QR and filter on random channels, 9 to 16 antennas", 16,
                     {{9, 1}, {9, 8}, {10, 4}, {11, 2}, {12, 6}, {12, 8}, {13, 5}, {14, 3}, {15, 7},
                      {16, 1}, {16, 4}, {16, 8}});
  test_wide_equalizer();
  test_wide_desc();
  test_wide_layout();
  test_cross_build();
  test_wide_interp();
  test_irc_float("IRC factor and filter on interference channels, 9 to 16 antennas", 19,
                 {{9, 1}, {9, 8}, {11, 3}, {12, 6}, {13, 8}, {15, 2}, {16, 1}, {16, 4}, {16, 8}});
  test_wide_irc_desc();
  test_wide_irc_job();
  std::printf("selftest: %d checks, %d failed\n", g_checks, g_failures);
  return g_failures == 0 ? 0 : 1;
}
