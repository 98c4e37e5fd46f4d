// Whitening unit testbench

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Voyx_wht_tb.h"
#include "oyx_model.h"

#ifndef OYX_TB_MAX_M
#define OYX_TB_MAX_M 8
#endif

#ifndef OYX_TB_IRC_MAX_M
#define OYX_TB_IRC_MAX_M 8
#endif

namespace {

// Build sizes: MMSE shapes up to kMaxM, IRC shapes up to kIrcMaxM
constexpr int kMaxM = OYX_TB_MAX_M;
constexpr int kIrcMaxM = OYX_TB_IRC_MAX_M;
constexpr int kMaxN = 8;
constexpr int kDimW = kMaxM > 8 ? 5 : 4;
constexpr int kNumSlots = 4;
constexpr int kWSlots = kIrcMaxM > 8 ? 6 : 8;
constexpr int kStageBeats = kIrcMaxM > 8 ? 164 : 36;
constexpr int kAugBeats = 4 * (kMaxM * kMaxN / 8 + 1);
constexpr int kAugReturnMax = 2;
constexpr int kRsqLatency = 14;
constexpr int kClientWht = 3;
constexpr uint64_t kHangCycles = 200000;

// MAC array clients in grant order
constexpr int kClients = 3;
const char* const kClientNames[kClients] = {"fold", "factor", "whitening"};

using Words = std::array<uint32_t, 8>;

struct Beat {
  int slot = 0;
  bool noise = false;
  bool cov = false;
  bool w_valid = false;
  int w_idx = 0;
  bool last = false;
  bool killed = false;
  Words data{};
};

// An expected aug beat compares its first `words` data words only
struct ExpBeat {
  Beat beat;
  int words = 8;
  int pair = 0;
  std::string what;
};

struct Row {
  int bank = 0;
  int task_idx = 0;
  int layer = 0;
  std::array<oyx::Cplx, kMaxM> g{};
  int exp = 0;
  uint32_t weight = 0;
  uint32_t report = 0;
  bool singular = false;
  bool floored = false;
  bool w_valid = false;
  int w_idx = 0;
  int occ = 0;
  bool w_last = false;
  bool killed = false;
};

// An expected fbuf row compares its first `entries` row entries only
struct ExpRow {
  Row row;
  int entries = kMaxM;
};

enum class CovKind { kInterference, kScaledIdentity, kZero, kRankOne, kIndefinite, kNegative, kRandom, kNearSingular };

struct Job {
  bool active = false;
  int m = 1;
  int n = 1;
  int qm = 2;
  bool two_occ = false;
  bool irc = false;
  int prb_next = 0;
  int prb_end = 0;
  int kill_prb = 1 << 30;
  int pairs_open = 0;
  int floored = 0;
  int diag = 0;
  int factored = 0;
  int nonzero = 0;
  int seen_floored = 0;
  int seen_diag = 0;
  int seen_pulses = 0;
};

struct Pair {
  int slot = 0;
  int aug_last = 0;
  int rows_total = 0;
  std::vector<Row> rows;
  uint64_t ready_at = 0;
  bool released = false;
  int cost = 0;
  int m = 1;
};

int16_t part(uint32_t word, int half) { return static_cast<int16_t>(half == 0 ? word & 0xFFFFu : word >> 16); }

uint32_t pack(const oyx::Cplx& value) {
  return (static_cast<uint32_t>(value.re) & 0xFFFFu) | (static_cast<uint32_t>(value.im) << 16);
}

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext* context)
      : rng_(seed), seed_(seed), top_(std::make_unique<Voyx_wht_tb>(context)) {}

  ~Bench() { top_->final(); }

  bool run() {
    reset();
    phase("MMSE pass-through", 24, 0.0, 0.0, 0.3, 0.5);
    if (kMaxM > 8) {
      fixed_m_ = kMaxM;
      fixed_n_ = kMaxN;
      phase("MMSE pass-through at 16 x 8", 24, 0.0, 0.0, 0.3, 0.5);
      fixed_m_ = 0;
    }
    issue_phase();
    phase("IRC shapes", 40, 1.0, 0.0, 0.3, 0.5);
    phase("random mix with kills", 60, 0.6, 0.15, 0.5, 0.3);
    phase("slow RSQRT grants and aug credits", 24, 0.8, 0.05, 0.05, 0.05);
    if (!failed_) {
      clear_phase();
      phase("after the clear", 30, 0.6, 0.1, 0.5, 0.5);
    }
    std::printf("wht: seed %u %s, %llu aug beats and %llu filter rows checked, %llu cycles\n", seed_,
                failed_ ? "FAILED" : "passed", static_cast<unsigned long long>(beats_checked_),
                static_cast<unsigned long long>(rows_checked_), static_cast<unsigned long long>(cycle_));
    return !failed_;
  }

 private:
  std::mt19937 rng_;
  uint32_t seed_;
  std::unique_ptr<Voyx_wht_tb> top_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t beats_checked_ = 0;
  uint64_t rows_checked_ = 0;
  bool failed_ = false;
  int errors_ = 0;

  // Traffic settings of the phase
  double irc_share_ = 0.0;
  double kill_share_ = 0.0;
  double grant_rate_ = 0.5;
  double aug_rate_ = 0.5;
  double dma_rate_ = 0.7;

  // Shape of every job of a phase, when set
  int fixed_m_ = 0;
  int fixed_n_ = 0;
  bool fixed_two_occ_ = false;
  bool interference_only_ = false;

  // MAC grants of each client, and the PRBs factored by Cholesky
  uint64_t grants_[kClients] = {};
  int cholesky_prbs_ = 0;

  // Jobs and W slots
  Job jobs_[kNumSlots];
  int next_job_slot_ = 0;
  int current_job_ = -1;
  bool wslot_busy_[kWSlots] = {};
  bool wslot_last_written_[kWSlots] = {};
  int pairs_issued_ = 0;

  // DMA side
  std::deque<Beat> dma_queue_;
  int dma_outstanding_ = 0;

  // Aug side
  std::deque<ExpBeat> aug_expect_;
  int aug_received_ = 0;
  int aug_total_ = 0;
  int aug_returned_ = 0;
  int aug_pending_ = 0;
  bool force_dma_ = false;
  std::string item_;

  // RSQRT
  std::map<uint64_t, std::array<uint32_t, 3>> rsq_due_;

  // Filter rows and banks
  std::deque<Pair> pairs_;
  std::map<int, ExpRow> row_expect_;
  int filt_pairs_started_ = 0;
  int bank_done_seen_ = 0;
  uint64_t next_row_at_ = 0;
  uint64_t next_pair_at_ = 0;
  bool done_pending_ = false;
  uint64_t rows_in_ = 0;
  uint64_t rows_out_ = 0;
  std::deque<uint64_t> done_rows_;

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  double real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng_); }
  bool chance(double p) { return real(0.0, 1.0) < p; }

  void fail(const std::string& what) {
    if (errors_ < 20) {
      std::printf("wht: FAIL at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    }
    ++errors_;
    failed_ = true;
  }

  void idle_inputs() {
    top_->clear_i = 0;
    top_->dma_valid_i = 0;
    top_->aug_credit_i = 0;
    top_->rsq_req_ready_i = 0;
    top_->rsq_rsp_valid_i = 0;
    top_->filt_valid_i = 0;
    top_->filt_bank_done_i = 0;
  }

  void reset() {
    idle_inputs();
    top_->rst_ni = 0;
    for (int i = 0; i < 8; ++i) {
      top_->clk_i = 0;
      top_->eval();
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    top_->eval();
    forget_traffic();
  }

  void forget_traffic() {
    for (Job& job : jobs_) {
      job = Job{};
    }
    for (int w = 0; w < kWSlots; ++w) {
      wslot_busy_[w] = false;
      wslot_last_written_[w] = false;
    }
    current_job_ = -1;
    dma_queue_.clear();
    dma_outstanding_ = 0;
    aug_expect_.clear();
    aug_received_ = 0;
    aug_total_ = 0;
    aug_returned_ = 0;
    aug_pending_ = 0;
    rsq_due_.clear();
    pairs_.clear();
    row_expect_.clear();
    pending_keys_.clear();
    filt_pairs_started_ = 0;
    bank_done_seen_ = 0;
    done_pending_ = false;
    rows_in_ = 0;
    rows_out_ = 0;
    done_rows_.clear();
    push_shapes();
  }

  void push_shapes() {
    uint32_t m = 0;
    uint32_t n = 0;
    uint32_t qm = 0;
    uint32_t two = 0;
    uint32_t irc = 0;
    for (int s = 0; s < kNumSlots; ++s) {
      const Job& job = jobs_[s];
      m |= static_cast<uint32_t>(job.m) << (kDimW * s);
      n |= static_cast<uint32_t>(job.n) << (kDimW * s);
      qm |= static_cast<uint32_t>(job.qm) << (kDimW * s);
      two |= (job.two_occ ? 1u : 0u) << s;
      irc |= (job.irc ? 1u : 0u) << s;
    }
    top_->shape_m_i = m;
    top_->shape_n_i = n;
    top_->shape_qm_i = qm;
    top_->shape_two_occ_i = two;
    top_->shape_irc_i = irc;
  }

  // Channels and covariances
  oyx::Mat random_h(int m, int n) {
    const double amps[] = {20.0, 300.0, 3000.0, 12000.0};
    const double amp = amps[uniform(0, 3)];
    std::normal_distribution<double> normal(0.0, amp);
    oyx::Mat h(m, std::vector<oyx::Cplx>(n));
    for (auto& row : h) {
      for (auto& value : row) {
        value.re = static_cast<int64_t>(std::clamp(std::round(normal(rng_)), -32768.0, 32767.0));
        value.im = static_cast<int64_t>(std::clamp(std::round(normal(rng_)), -32768.0, 32767.0));
      }
    }
    if (chance(0.03)) {
      for (auto& row : h) {
        std::fill(row.begin(), row.end(), oyx::Cplx{0, 0});
      }
    }
    return h;
  }

  oyx::Mat random_cov(int m, CovKind kind) {
    oyx::Mat r(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
    const double s2 = std::pow(10.0, real(0.0, 7.0));
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    std::vector<std::vector<std::complex<double>>> full(m, std::vector<std::complex<double>>(m, 0.0));
    switch (kind) {
      case CovKind::kInterference:
      case CovKind::kRankOne:
      case CovKind::kNearSingular: {
        const int streams = kind == CovKind::kInterference ? uniform(1, 4) : 1;
        for (int i = 0; i < m; ++i) {
          full[i][i] = kind == CovKind::kInterference ? 1.0 : 0.0;
        }
        for (int j = 0; j < streams; ++j) {
          std::vector<std::complex<double>> g(m);
          for (auto& value : g) {
            value = {normal(rng_), normal(rng_)};
          }
          const double inr = std::pow(10.0, real(-10.0, 30.0) / 10.0);
          for (int a = 0; a < m; ++a) {
            for (int b = 0; b < m; ++b) {
              full[a][b] += inr * g[a] * std::conj(g[b]);
            }
          }
        }
        double top = 0;
        for (int i = 0; i < m; ++i) {
          top = std::max(top, full[i][i].real());
        }
        const double scale = std::min(s2, std::ldexp(1.0, 30) / top);
        for (int i = 0; i < m; ++i) {
          for (int j = 0; j <= i; ++j) {
            r[i][j].re = std::llround(full[i][j].real() * scale);
            r[i][j].im = std::llround(full[i][j].imag() * scale);
          }
        }
        if (kind == CovKind::kNearSingular && m > 1) {
          r[m - 1][0].re += std::llround(scale * 1e-4);
        }
        break;
      }
      case CovKind::kScaledIdentity:
        for (int i = 0; i < m; ++i) {
          r[i][i].re = std::llround(s2);
        }
        break;
      case CovKind::kZero:
        if (chance(0.5)) {
          for (int i = 0; i < m; ++i) {
            r[i][i].re = -uniform(0, 1000);
            for (int j = 0; j < i; ++j) {
              r[i][j] = oyx::Cplx{uniform(-100000, 100000), uniform(-100000, 100000)};
            }
          }
        }
        break;
      case CovKind::kIndefinite:
        for (int i = 0; i < m; ++i) {
          r[i][i].re = 1 << 20;
          if (i > 0) {
            r[i][i - 1].re = 2 << 20;
          }
        }
        break;
      case CovKind::kNegative:
        for (int i = 0; i < m; ++i) {
          r[i][i].re = std::llround(s2 * real(0.5, 2.0));
        }
        r[uniform(0, m - 1)][0].re = 0;
        r[uniform(0, m - 1)][uniform(0, 0)].re = -std::llround(s2);
        r[m - 1][m - 1].re = -std::llround(s2 * real(0.0, 2.0));
        break;
      case CovKind::kRandom:
        for (int i = 0; i < m; ++i) {
          for (int j = 0; j <= i; ++j) {
            r[i][j].re = static_cast<int32_t>(rng_());
            r[i][j].im = static_cast<int32_t>(rng_());
          }
        }
        break;
    }
    return r;
  }

  CovKind random_kind() {
    const int pick = uniform(0, 19);
    if (pick < 9) return CovKind::kInterference;
    if (pick < 11) return CovKind::kScaledIdentity;
    if (pick < 12) return CovKind::kZero;
    if (pick < 14) return CovKind::kRankOne;
    if (pick < 15) return CovKind::kIndefinite;
    if (pick < 16) return CovKind::kNegative;
    if (pick < 17) return CovKind::kRandom;
    return CovKind::kNearSingular;
  }

  // Beats of one item; padding words hold random data
  std::vector<Beat> h_beats(int slot, const oyx::Mat& h, int m, int n, bool w_valid, int w_idx, bool killed) {
    const int beats = (m * n + 7) / 8;
    std::vector<Beat> out(beats);
    for (int b = 0; b < beats; ++b) {
      Beat& beat = out[b];
      beat.slot = slot;
      beat.w_valid = w_valid;
      beat.w_idx = w_idx;
      beat.killed = killed;
      beat.last = b == beats - 1;
      for (int w = 0; w < 8; ++w) {
        const int e = 8 * b + w;
        beat.data[w] = e < m * n ? pack(h[e / n][e % n]) : static_cast<uint32_t>(rng_());
      }
    }
    return out;
  }

  std::vector<Beat> cov_beats(int slot, const oyx::Mat& r, int m, bool w_valid, int w_idx, bool killed) {
    const int beats = (m * (m + 1) + 7) / 8;
    std::vector<Beat> out(beats);
    for (int b = 0; b < beats; ++b) {
      Beat& beat = out[b];
      beat.slot = slot;
      beat.cov = true;
      beat.w_valid = w_valid;
      beat.w_idx = w_idx;
      beat.killed = killed;
      beat.last = b == beats - 1;
      for (int w = 0; w < 8; ++w) {
        beat.data[w] = static_cast<uint32_t>(rng_());
      }
    }
    for (int i = 0; i < m; ++i) {
      for (int j = 0; j <= i; ++j) {
        const int e = i * (i + 1) / 2 + j;
        out[e / 4].data[2 * (e % 4)] = static_cast<uint32_t>(r[i][j].re);
        if (i != j) {
          out[e / 4].data[2 * (e % 4) + 1] = static_cast<uint32_t>(r[i][j].im);
        }
      }
    }
    return out;
  }

  Beat noise_beat(int slot, uint32_t word, bool w_valid, int w_idx, bool killed) {
    Beat beat;
    beat.slot = slot;
    beat.noise = true;
    beat.last = true;
    beat.w_valid = w_valid;
    beat.w_idx = w_idx;
    beat.killed = killed;
    beat.data[0] = word;
    return beat;
  }

  void send(const std::vector<Beat>& beats) {
    for (const Beat& beat : beats) {
      dma_queue_.push_back(beat);
    }
  }

  void expect(const Beat& beat, int words) {
    aug_expect_.push_back(ExpBeat{beat, words, pairs_issued_, item_});
    ++aug_total_;
  }

  // Filter rows of one task, from the model or random
  std::vector<Row> task_rows(int m, int n, int qm, const oyx::Mat& h, uint32_t s2, bool killed) {
    std::vector<Row> rows(n);
    const bool random_rows = killed || chance(0.15);
    oyx::TaskOut task;
    if (!random_rows) {
      task = oyx::run_task(m, n, qm, h, s2);
    }
    for (int k = 0; k < n; ++k) {
      Row& row = rows[k];
      row.layer = k;
      row.killed = killed;
      if (random_rows) {
        const int bits = uniform(1, 16);
        for (int c = 0; c < m; ++c) {
          row.g[c] = oyx::Cplx{uniform(-(1 << (bits - 1)), (1 << (bits - 1)) - 1),
                               uniform(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)};
        }
        row.exp = uniform(-40, 10);
        row.weight = static_cast<uint32_t>(rng_()) & 0xFFFFFu;
        row.report = static_cast<uint32_t>(rng_()) & 0xFFFFu;
        row.singular = chance(0.1);
        row.floored = chance(0.3);
      } else {
        const oyx::LayerOut& layer = task.layers[k];
        for (int c = 0; c < m; ++c) {
          row.g[c] = layer.g[c];
        }
        row.exp = layer.x;
        row.weight = layer.weight;
        row.report = layer.report;
        row.singular = task.singular;
        row.floored = task.aug.floored;
      }
    }
    return rows;
  }

  // Issue the next pair of the current job, or start a job
  bool issue_pair() {
    if (current_job_ < 0) {
      const int slot = next_job_slot_;
      if (jobs_[slot].active) {
        return false;
      }
      Job& job = jobs_[slot];
      job = Job{};
      job.active = true;
      job.m = uniform(1, kMaxM);
      job.n = uniform(1, std::min(job.m, kMaxN));
      job.qm = 2 * uniform(1, 4);
      job.two_occ = fixed_two_occ_ || chance(0.5);
      job.irc = chance(irc_share_);

      // Draw an IRC shape again past kIrcMaxM, which only the 16-antenna build reaches
      if (job.irc && job.m > kIrcMaxM) {
        job.m = uniform(1, kIrcMaxM);
        job.n = uniform(1, job.m);
      }
      if (fixed_m_ != 0) {
        job.m = fixed_m_;
        job.n = fixed_n_;
      }
      job.prb_next = uniform(0, 200);
      job.prb_end = job.prb_next + uniform(1, 6);
      if (chance(kill_share_)) {
        job.kill_prb = uniform(job.prb_next, job.prb_end);
      }
      push_shapes();
      current_job_ = slot;
      next_job_slot_ = (slot + 1) % kNumSlots;
    }
    Job& job = jobs_[current_job_];
    const int slot = current_job_;
    const int prbs = job.two_occ ? 1 : std::min(2, job.prb_end - job.prb_next);
    const bool killed = job.prb_next >= job.kill_prb;

    // W slots for a live IRC pair
    std::vector<int> wslots(prbs, -1);
    if (job.irc && !killed) {
      std::vector<int> free;
      for (int w = 0; w < kWSlots; ++w) {
        if (!wslot_busy_[w]) {
          free.push_back(w);
        }
      }
      if (static_cast<int>(free.size()) < prbs) {
        return false;
      }
      std::shuffle(free.begin(), free.end(), rng_);
      for (int p = 0; p < prbs; ++p) {
        wslots[p] = free[p];
        wslot_busy_[free[p]] = true;
        wslot_last_written_[free[p]] = false;
      }
    }

    Pair pair;
    pair.slot = slot;
    pair.m = job.m;
    const int m = job.m;
    const int n = job.n;
    std::vector<std::vector<Row>> task_row_sets;
    std::vector<std::vector<ExpRow>> task_expect;
    for (int p = 0; p < prbs; ++p) {
      const bool w_valid = wslots[p] >= 0;
      const int w_idx = w_valid ? wslots[p] : 0;
      oyx::FactorOut factor{};
      oyx::Mat cov;
      if (job.irc) {
        cov = random_cov(m, interference_only_ ? CovKind::kInterference : random_kind());

        // Draw again until the covariance factors by Cholesky, when the phase asks for it
        for (int tries = 0; interference_only_ && tries < 50 && oyx::wht_factor(m, cov).mode != oyx::kWhtCholesky;
             ++tries) {
          cov = random_cov(m, CovKind::kInterference);
        }
        const oyx::Mat& r = cov;
        send(cov_beats(slot, r, m, w_valid, w_idx, killed));
        if (!killed) {
          factor = oyx::wht_factor(m, r);
          ++job.factored;
          job.nonzero += factor.mode != oyx::kWhtZero ? 1 : 0;
          job.floored += (factor.mode == oyx::kWhtCholesky && factor.floored) ? 1 : 0;
          job.diag += factor.mode == oyx::kWhtDiagonal ? 1 : 0;
          cholesky_prbs_ += factor.mode == oyx::kWhtCholesky ? 1 : 0;
        }
      }
      const uint32_t s2 = chance(0.1) ? 0u : static_cast<uint32_t>(std::pow(10.0, real(0.0, 9.0)));
      const int occasions = job.two_occ ? 2 : 1;
      for (int occ = 0; occ < occasions; ++occ) {
        const oyx::Mat h = random_h(m, n);
        const std::vector<Beat> hb = h_beats(slot, h, m, n, w_valid, w_idx, killed);
        send(hb);
        std::vector<Row> rows;
        std::vector<ExpRow> expected;
        item_ = job.irc ? "IRC killed" : "MMSE";
        if (!job.irc) {
          send({noise_beat(slot, s2, false, 0, killed)});
          for (const Beat& beat : hb) {
            expect(beat, 8);
          }
          expect(noise_beat(slot, s2, false, 0, killed), 8);
          rows = task_rows(m, n, job.qm, h, s2, killed);
          for (const Row& row : rows) {
            expected.push_back(ExpRow{row, kMaxM});
          }
        } else if (killed) {
          for (size_t b = 0; b < hb.size(); ++b) {
            expect(hb[b], std::min(8, m * n - 8 * static_cast<int>(b)));
          }
          expect(noise_beat(slot, 0, false, 0, true), 0);
          rows = task_rows(m, n, job.qm, h, 0, true);
          for (const Row& row : rows) {
            expected.push_back(ExpRow{row, kMaxM});
          }
        } else {
          const oyx::WhitenOut white = oyx::wht_whiten(m, n, factor, h);
          char text[120];
          std::snprintf(text, sizeof text, "IRC %dx%d occ %d mode %d floored %d e %d wa %d k %d", m, n, occ,
                        factor.mode, factor.floored, factor.e, factor.wa, white.k);
          item_ = text;
          item_ += "\nwht:   R lower triangle";
          for (int i = 0; i < m; ++i) {
            for (int j = 0; j <= i; ++j) {
              item_ += " " + std::to_string(cov[i][j].re) + (i == j ? "" : "," + std::to_string(cov[i][j].im));
            }
            item_ += ";";
          }
          item_ += "\nwht:   H";
          for (int i = 0; i < m; ++i) {
            for (int j = 0; j < n; ++j) {
              item_ += " " + std::to_string(h[i][j].re) + "," + std::to_string(h[i][j].im);
            }
            item_ += ";";
          }
          const std::vector<Beat> wb = h_beats(slot, white.h, m, n, true, w_idx, false);
          for (size_t b = 0; b < wb.size(); ++b) {
            expect(wb[b], std::min(8, m * n - 8 * static_cast<int>(b)));
          }
          expect(noise_beat(slot, white.noise, true, w_idx, false), 8);
          rows = task_rows(m, n, job.qm, white.h, white.noise, false);
          for (const Row& row : rows) {
            ExpRow want{row, m};
            const std::vector<oyx::Cplx> g(row.g.begin(), row.g.begin() + m);
            const oyx::FoldOut fold = oyx::wht_fold(m, factor, white.k, g, row.exp);
            for (int c = 0; c < m; ++c) {
              want.row.g[c] = fold.g[c];
            }
            want.row.exp = fold.x;
            expected.push_back(want);
          }
        }

        // Row fields of the task
        const int task_idx = job.two_occ ? occ : p;
        for (size_t k = 0; k < rows.size(); ++k) {
          for (Row* row : {&rows[k], &expected[k].row}) {
            row->task_idx = task_idx;
            row->occ = occ;
            row->w_valid = w_valid;
            row->w_idx = w_valid ? w_idx : 0;
            row->w_last = w_valid && occ == occasions - 1 && static_cast<int>(k) == n - 1;
            row->killed = killed;
          }
        }
        task_row_sets.push_back(rows);
        task_expect.push_back(expected);
      }
      ++job.prb_next;
    }

    // Merge the tasks' rows, keeping layer order, the slot's last row last
    std::vector<size_t> next(task_row_sets.size(), 0);
    std::vector<std::pair<int, int>> order;
    size_t total = 0;
    for (const auto& set : task_row_sets) {
      total += set.size();
    }
    const bool hold_last = job.two_occ && task_row_sets.size() == 2;
    while (order.size() < total - (hold_last ? 1 : 0)) {
      const int t = uniform(0, static_cast<int>(task_row_sets.size()) - 1);
      const size_t limit = task_row_sets[t].size() - (hold_last && t == 1 ? 1 : 0);
      if (next[t] < limit) {
        order.push_back({t, static_cast<int>(next[t]++)});
      }
    }
    if (hold_last) {
      order.push_back({1, static_cast<int>(task_row_sets[1].size()) - 1});
    }
    const int key_base = pairs_issued_ * 16;
    for (size_t i = 0; i < order.size(); ++i) {
      Row row = task_row_sets[order[i].first][order[i].second];
      row.bank = pairs_issued_ % 2;
      ExpRow want = task_expect[order[i].first][order[i].second];
      want.row.bank = row.bank;
      const int key = key_base + static_cast<int>(i);
      pair.rows.push_back(row);
      pending_keys_.push_back(key);
      row_expect_[key] = want;
    }
    pair.rows_total = static_cast<int>(pair.rows.size());
    pair.cost = pair.rows_total * std::max(m, m * (m + 1) / 2);
    pair.aug_last = aug_total_;
    pairs_.push_back(pair);
    ++job.pairs_open;
    ++pairs_issued_;
    if (job.prb_next >= job.prb_end) {
      current_job_ = -1;
    }
    return true;
  }

  std::deque<int> pending_keys_;

  bool row_equal(const Row& a, const Row& b, int entries) {
    for (int c = 0; c < entries; ++c) {
      if (a.g[c].re != b.g[c].re || a.g[c].im != b.g[c].im) {
        return false;
      }
    }
    return a.bank == b.bank && a.task_idx == b.task_idx && a.layer == b.layer && a.exp == b.exp &&
           a.weight == b.weight && a.report == b.report && a.singular == b.singular &&
           a.floored == b.floored && a.w_valid == b.w_valid && (!a.w_valid || a.w_idx == b.w_idx) &&
           a.occ == b.occ && a.w_last == b.w_last && a.killed == b.killed;
  }

  std::string row_text(const Row& row, int entries) {
    char buf[160];
    std::snprintf(buf, sizeof buf, "bank %d task %d layer %d exp %d w %d/%d occ %d last %d killed %d g",
                  row.bank, row.task_idx, row.layer, row.exp, row.w_valid, row.w_idx, row.occ, row.w_last,
                  row.killed);
    std::string text = buf;
    for (int c = 0; c < entries; ++c) {
      std::snprintf(buf, sizeof buf, " (%lld,%lld)", static_cast<long long>(row.g[c].re),
                    static_cast<long long>(row.g[c].im));
      text += buf;
    }
    return text;
  }

  // Drive the inputs of one cycle
  void drive() {
    idle_inputs();

    // DMA beat against the staging credits
    if (!dma_queue_.empty() && dma_outstanding_ < kStageBeats && (force_dma_ || chance(dma_rate_))) {
      force_dma_ = false;
      const Beat& beat = dma_queue_.front();
      top_->dma_valid_i = 1;
      top_->dma_slot_i = beat.slot;
      top_->dma_is_noise_i = beat.noise;
      top_->dma_is_cov_i = beat.cov;
      top_->dma_w_valid_i = beat.w_valid;
      top_->dma_w_idx_i = beat.w_idx;
      top_->dma_last_i = beat.last;
      top_->dma_killed_i = beat.killed;
      for (int w = 0; w < 8; ++w) {
        top_->dma_data_i[w] = beat.data[w];
      }
      dma_queue_.pop_front();
      ++dma_outstanding_;
    }

    // Aug frees staged beats, seen by the unit at the clock edge
    aug_pending_ = 0;
    if (aug_received_ > aug_returned_ && chance(aug_rate_)) {
      aug_pending_ = std::min(aug_received_ - aug_returned_, uniform(1, kAugReturnMax));
      top_->aug_credit_i = aug_pending_;
    }

    // RSQRT grants and responses, with other clients' responses in free cycles
    top_->rsq_req_ready_i = chance(grant_rate_) ? 1 : 0;
    auto due = rsq_due_.find(cycle_);
    if (due != rsq_due_.end()) {
      top_->rsq_rsp_valid_i = 1;
      top_->rsq_rsp_client_i = kClientWht;
      top_->rsq_rsp_slot_i = due->second[0];
      top_->rsq_rsp_tag_i = due->second[1];
      top_->rsq_rsp_y_i = due->second[2];
      rsq_due_.erase(due);
    } else if (chance(0.2)) {
      top_->rsq_rsp_valid_i = 1;
      top_->rsq_rsp_client_i = uniform(0, 2);
      top_->rsq_rsp_slot_i = uniform(0, 3);
      top_->rsq_rsp_tag_i = uniform(0, 63);
      top_->rsq_rsp_y_i = static_cast<uint32_t>(rng_()) & 0xFFFFFFu;
    }

    // Filter rows at the pace of filt, bank done one cycle after the last row
    if (done_pending_) {
      top_->filt_bank_done_i = 1;
      done_pending_ = false;
      done_rows_.push_back(rows_in_);
    } else if (!pairs_.empty()) {
      Pair& pair = pairs_.front();
      if (!pair.released && aug_received_ >= pair.aug_last && bank_done_seen_ >= filt_pairs_started_ - 1) {
        pair.released = true;
        pair.ready_at = std::max(cycle_ + uniform(20, 200), next_pair_at_);
      }
      if (pair.released && cycle_ >= pair.ready_at && cycle_ >= next_row_at_) {
        if (pair.rows.size() == static_cast<size_t>(pair.rows_total)) {
          ++filt_pairs_started_;
          next_pair_at_ = cycle_ + pair.cost;
        }
        const Row& row = pair.rows.front();
        top_->filt_valid_i = 1;
        top_->filt_bank_i = row.bank;
        top_->filt_task_idx_i = row.task_idx;
        top_->filt_layer_i = row.layer;
        for (int w = 0; w < kMaxM; ++w) {
          top_->filt_row_i[w] = pack(row.g[w]);
        }
        top_->filt_exp_i = static_cast<uint32_t>(row.exp) & 0xFFu;
        top_->filt_weight_i = row.weight;
        top_->filt_report_i = row.report;
        top_->filt_singular_i = row.singular;
        top_->filt_floored_i = row.floored;
        top_->filt_w_valid_i = row.w_valid;
        top_->filt_w_idx_i = row.w_idx;
        top_->filt_occ_i = row.occ;
        top_->filt_w_last_i = row.w_last;
        top_->filt_killed_i = row.killed;
        ++rows_in_;
        next_row_at_ = cycle_ + std::max(1, pair.m) + (chance(0.3) ? uniform(1, 6) : 0);
        pair.rows.erase(pair.rows.begin());
        if (pair.rows.empty()) {
          done_pending_ = true;
          pairs_.pop_front();
        }
      }
    }
  }

  // Check the outputs of one cycle before its clock edge
  void sample() {
    // Staging credits
    const int credit = top_->dma_credit_o;
    dma_outstanding_ -= credit;
    if (dma_outstanding_ < 0) {
      fail("DMA credits returned beyond the beats received");
      dma_outstanding_ = 0;
    }

    // Beats to aug
    if (top_->aug_valid_o) {
      Beat got;
      got.slot = top_->aug_slot_o;
      got.noise = top_->aug_is_noise_o;
      got.cov = top_->aug_is_cov_o;
      got.w_valid = top_->aug_w_valid_o;
      got.w_idx = top_->aug_w_idx_o;
      got.last = top_->aug_last_o;
      got.killed = top_->aug_killed_o;
      for (int w = 0; w < 8; ++w) {
        got.data[w] = top_->aug_data_o[w];
      }
      if (aug_received_ - aug_returned_ + 1 > kAugBeats) {
        fail("aug beat sent without a credit");
      }
      if (aug_expect_.empty()) {
        fail("aug beat not expected");
      } else {
        const ExpBeat want = aug_expect_.front();
        aug_expect_.pop_front();
        bool same = got.slot == want.beat.slot && got.noise == want.beat.noise && !got.cov &&
                    got.w_valid == want.beat.w_valid && (!got.w_valid || got.w_idx == want.beat.w_idx) &&
                    got.last == want.beat.last && got.killed == want.beat.killed;
        for (int w = 0; w < want.words; ++w) {
          same = same && got.data[w] == want.beat.data[w];
        }
        if (!same) {
          char buf[200];
          std::snprintf(buf, sizeof buf,
                        "aug beat %d of pair %d: slot %d noise %d w %d/%d last %d killed %d, expected %d %d %d/%d %d %d",
                        aug_received_, want.pair, got.slot, got.noise, got.w_valid, got.w_idx, got.last,
                        got.killed, want.beat.slot, want.beat.noise, want.beat.w_valid, want.beat.w_idx,
                        want.beat.last, want.beat.killed);
          fail(buf);
          std::printf("wht:   %s\n", want.what.c_str());
          for (int w = 0; w < want.words; ++w) {
            if (got.data[w] != want.beat.data[w]) {
              std::printf("wht:   word %d (%d,%d), model (%d,%d)\n", w, part(got.data[w], 0),
                          part(got.data[w], 1), part(want.beat.data[w], 0), part(want.beat.data[w], 1));
            }
          }
        }
        ++beats_checked_;
      }
      ++aug_received_;
      last_progress_ = cycle_;
    }

    // RSQRT requests, answered 14 cycles after the grant
    if (top_->rsq_req_valid_o && top_->rsq_req_ready_i) {
      const uint32_t x = top_->rsq_req_x_o;
      uint32_t y = 0;
      if (top_->rsq_req_op_o == 0) {
        if (x < (1u << 22) || x >= (1u << 24)) {
          fail("RSQRT input outside [2^22, 2^24)");
        } else {
          y = oyx::rsqrt(x);
        }
      } else if (x < (1u << 23) || x >= (1u << 24)) {
        fail("RECIP input outside [2^23, 2^24)");
      } else {
        y = oyx::recip(x);
      }
      rsq_due_[cycle_ + kRsqLatency] = {top_->rsq_req_slot_o, top_->rsq_req_tag_o, y};
    }

    // Filter store writes
    if (top_->fbuf_valid_o) {
      Row got;
      got.bank = top_->fbuf_bank_o;
      got.task_idx = top_->fbuf_task_idx_o;
      got.layer = top_->fbuf_layer_o;
      for (int c = 0; c < kMaxM; ++c) {
        got.g[c] = oyx::Cplx{part(top_->fbuf_row_o[c], 0), part(top_->fbuf_row_o[c], 1)};
      }
      got.exp = static_cast<int8_t>(top_->fbuf_exp_o);
      got.weight = top_->fbuf_weight_o;
      got.report = top_->fbuf_report_o;
      got.singular = top_->fbuf_singular_o;
      got.floored = top_->fbuf_floored_o;
      got.w_valid = top_->fbuf_w_valid_o;
      got.w_idx = top_->fbuf_w_idx_o;
      got.occ = top_->fbuf_occ_o;
      got.w_last = top_->fbuf_w_last_o;
      got.killed = top_->fbuf_killed_o;
      ++rows_out_;
      int match = -1;
      for (int key : pending_keys_) {
        const Row& want = row_expect_[key].row;
        if (want.bank == got.bank && want.task_idx == got.task_idx && want.layer == got.layer) {
          match = key;
          break;
        }
      }
      if (match < 0) {
        fail("filter store write not expected: " + row_text(got, kMaxM));
      } else {
        const ExpRow want = row_expect_[match];
        if (!row_equal(got, want.row, want.entries)) {
          fail("filter store write differs");
          std::printf("wht:   got   %s\n", row_text(got, want.entries).c_str());
          std::printf("wht:   model %s\n", row_text(want.row, want.entries).c_str());
        }
        if (got.w_last && got.w_valid) {
          wslot_last_written_[got.w_idx] = true;
        }
        row_expect_.erase(match);
        pending_keys_.erase(std::find(pending_keys_.begin(), pending_keys_.end(), match));
        ++rows_checked_;
      }
      last_progress_ = cycle_;
    }

    // Bank done only after every row received before filt's done
    if (top_->bank_done_o) {
      if (done_rows_.empty()) {
        fail("bank_done_o without a bank done from filt");
      } else {
        if (rows_out_ < done_rows_.front()) {
          fail("bank_done_o before the last folded write of its pair");
        }
        done_rows_.pop_front();
      }
      ++bank_done_seen_;
    }

    // W slots freed once, after their last row
    if (top_->wslot_free_valid_o) {
      const int w = top_->wslot_free_o;
      if (!wslot_busy_[w]) {
        fail("W slot " + std::to_string(w) + " freed while not in use");
      } else if (!wslot_last_written_[w]) {
        fail("W slot " + std::to_string(w) + " freed before its last row was written");
      }
      wslot_busy_[w] = false;
      wslot_last_written_[w] = false;
    }

    // Factor outcomes
    if (top_->stat_valid_o) {
      Job& job = jobs_[top_->stat_slot_o];
      if (!job.active || !job.irc) {
        fail("stat pulse for a slot without an IRC job");
      }
      if (top_->stat_floored_o && top_->stat_diag_o) {
        fail("stat pulse both floored and diagonal");
      }
      job.seen_floored += top_->stat_floored_o;
      job.seen_diag += top_->stat_diag_o;
      ++job.seen_pulses;
    }
  }

  void step() {
    drive();
    top_->eval();
    sample();
    for (int c = 0; c < kClients; ++c) {
      grants_[c] += (top_->mac_grant_o >> c) & 1u;
    }
    aug_returned_ += aug_pending_;
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    ++cycle_;
  }

  bool drained() {
    return dma_queue_.empty() && aug_expect_.empty() && pairs_.empty() && row_expect_.empty() && !done_pending_ &&
           done_rows_.empty();
  }

  void check_jobs() {
    for (int s = 0; s < kNumSlots; ++s) {
      Job& job = jobs_[s];
      if (!job.active) {
        continue;
      }
      if (job.irc) {
        const bool counts = job.seen_floored == job.floored && job.seen_diag == job.diag &&
                            job.seen_pulses >= job.nonzero && job.seen_pulses <= job.factored;
        if (!counts) {
          char buf[200];
          std::snprintf(buf, sizeof buf,
                        "job slot %d: %d stat pulses (%d floored, %d diagonal), model %d to %d (%d, %d)", s,
                        job.seen_pulses, job.seen_floored, job.seen_diag, job.nonzero, job.factored, job.floored,
                        job.diag);
          fail(buf);
        }
      } else if (job.seen_pulses != 0) {
        fail("stat pulses for an MMSE job");
      }
      if (s != current_job_) {
        job.active = false;
      }
    }
  }

  void phase(const char* name, int pairs, double irc, double kill, double grant, double aug) {
    irc_share_ = irc;
    kill_share_ = kill;
    grant_rate_ = grant;
    aug_rate_ = aug;
    dma_rate_ = real(0.3, 1.0);
    if (failed_) {
      return;
    }
    const int target = pairs_issued_ + pairs;
    std::printf("wht: %s, %d pairs\n", name, pairs);
    last_progress_ = cycle_;
    while (!failed_) {
      // Reuse a job slot only once its job has drained
      if (pairs_issued_ < target && pairs_.size() < 6) {
        if (current_job_ < 0 && jobs_[next_job_slot_].active) {
          if (drained()) {
            check_jobs();
          }
        } else {
          issue_pair();
        }
      } else if (pairs_issued_ >= target && drained()) {
        if (current_job_ >= 0) {
          jobs_[current_job_].prb_end = jobs_[current_job_].prb_next;
          current_job_ = -1;
        }
        break;
      }
      step();
      if (cycle_ - last_progress_ > kHangCycles) {
        fail("no progress for 200000 cycles");
        break;
      }
    }
    if (failed_) {
      std::printf("wht: %s FAILED at cycle %llu\n", name, static_cast<unsigned long long>(cycle_));
      return;
    }
    for (int i = 0; i < 50; ++i) {
      step();
    }
    check_jobs();
    bool free = true;
    for (int w = 0; w < kWSlots; ++w) {
      free = free && !wslot_busy_[w];
    }
    if (!free) {
      fail("W slots still in use after the phase drained");
    }
    if (!top_->idle_o) {
      fail("idle_o low after the phase drained");
    }
    std::printf("wht: %s %s at cycle %llu, %llu beats, %llu rows\n", name, failed_ ? "FAILED" : "done",
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(beats_checked_),
                static_cast<unsigned long long>(rows_checked_));
  }

  // Issues of each client per row, task and PRB, from two-occasion IRC jobs of the
  // largest shape whose covariances factor by Cholesky. The 16-lane unit must take the
  // counts of its specification at 16 x 8.
  void issue_phase() {
    const int m = kIrcMaxM;
    const int n = kMaxN;
    const int prbs = 12;
    uint64_t before[kClients];
    for (int c = 0; c < kClients; ++c) {
      before[c] = grants_[c];
    }
    const uint64_t rows_before = rows_checked_;
    const int cholesky_before = cholesky_prbs_;
    fixed_m_ = m;
    fixed_n_ = n;
    fixed_two_occ_ = true;
    interference_only_ = true;
    char name[80];
    std::snprintf(name, sizeof name, "IRC issue counts at %d x %d", m, n);
    phase(name, prbs, 1.0, 0.0, 0.5, 0.5);
    fixed_m_ = 0;
    fixed_n_ = 0;
    fixed_two_occ_ = false;
    interference_only_ = false;
    if (failed_) {
      return;
    }

    // Every PRB of the phase is factored by Cholesky, because its covariance is an
    // identity plus interference
    if (cholesky_prbs_ - cholesky_before != prbs) {
      fail("issue phase: " + std::to_string(cholesky_prbs_ - cholesky_before) + " PRBs factored by Cholesky, expected " +
           std::to_string(prbs));
      return;
    }
    const uint64_t rows = rows_checked_ - rows_before;
    const double per[kClients] = {
        static_cast<double>(grants_[0] - before[0]) / static_cast<double>(rows),
        static_cast<double>(grants_[1] - before[1]) / prbs,
        static_cast<double>(grants_[2] - before[2]) / (2.0 * prbs),
    };
    std::printf("wht: issues at %d x %d: %s %.2f per row, %s %.2f per PRB, %s %.2f per task\n", m, n,
                kClientNames[0], per[0], kClientNames[1], per[1], kClientNames[2], per[2]);
    std::printf("wht: issues per PRB at %d x %d: %s %.1f (%d rows), %s %.1f, %s %.1f (2 tasks), total %.1f\n", m,
                n, kClientNames[0], per[0] * 2 * n, 2 * n, kClientNames[1], per[1], kClientNames[2], per[2] * 2,
                per[0] * 2 * n + per[1] + per[2] * 2);
    if (kIrcMaxM == 16) {
      const double want[kClients] = {9.0, 200.0, 72.0};
      for (int c = 0; c < kClients; ++c) {
        if (per[c] != want[c]) {
          char buf[120];
          std::snprintf(buf, sizeof buf, "%s takes %.2f issues, the specification %.0f", kClientNames[c], per[c],
                        want[c]);
          fail(buf);
        }
      }
    }
  }

  // Clear in mid-traffic, then a first access in the next cycle
  void clear_phase() {
    std::printf("wht: soft clear in mid-traffic\n");
    irc_share_ = 0.7;
    kill_share_ = 0.0;
    grant_rate_ = 0.5;
    aug_rate_ = 0.5;
    const int target = pairs_issued_ + 10;
    const uint64_t stop = cycle_ + uniform(100, 1500);
    while (cycle_ < stop) {
      if (pairs_issued_ < target && pairs_.size() < 6 && !(current_job_ < 0 && jobs_[next_job_slot_].active)) {
        issue_pair();
      }
      step();
    }
    idle_inputs();
    top_->clear_i = 1;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    ++cycle_;
    top_->clear_i = 0;
    forget_traffic();
    std::printf("wht: cleared at cycle %llu\n", static_cast<unsigned long long>(cycle_));

    // First beat in the cycle after the clear
    irc_share_ = 1.0;
    issue_pair();
    force_dma_ = true;
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::vector<uint32_t> seeds;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) {
      seeds.push_back(static_cast<uint32_t>(std::stoul(arg.substr(7))));
    }
  }
  if (seeds.empty()) {
    seeds.push_back(1);
  }
  int failures = 0;
  for (uint32_t seed : seeds) {
    std::printf("wht: seed %u\n", seed);
    Bench bench(seed, context.get());
    if (!bench.run()) {
      ++failures;
    }
  }
  std::printf("wht: %zu seeds, %d failed\n", seeds.size(), failures);
  return failures == 0 ? 0 : 1;
}
