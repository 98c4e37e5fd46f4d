// Paired-row whitening testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Voyx_wht_stage_pair_tb.h"
#include "oyx_model.h"
#include "verilated.h"

namespace {

constexpr int kMaxM = 16;
constexpr int kMaxN = 8;
constexpr int kSlots = 4;
constexpr int kWSlots = 6;
constexpr int kWWords = kMaxM / 2 + 1;
constexpr int kStageBeats = 164;
constexpr int kAugBeats = 68;
constexpr int kLanes = 16;
constexpr int kWhitenIssues16x8 = 72;

struct Beat {
  int slot = 0;
  bool is_noise = false;
  bool is_cov = false;
  bool w_valid = false;
  int w_idx = 0;
  bool last = false;
  bool killed = false;
  std::array<uint32_t, 8> data{};

  bool operator==(const Beat& o) const {
    return slot == o.slot && is_noise == o.is_noise && is_cov == o.is_cov && w_valid == o.w_valid &&
           w_idx == o.w_idx && last == o.last && killed == o.killed && data == o.data;
  }
};

// PRB whose covariance the factor stand-in takes, and the W it writes
struct CovItem {
  int w_idx = 0;
  bool write = false;
  int m = 1;
  oyx::FactorOut factor;
};

struct Write {
  int addr;
  int lane;
  int64_t re;
  int64_t im;
};

int bitlen64(uint64_t value) {
  int n = 0;
  while (value != 0) {
    n++;
    value >>= 1;
  }
  return n;
}

uint32_t pack(const oyx::Cplx& value) {
  return (static_cast<uint32_t>(value.re) & 0xFFFFu) | (static_cast<uint32_t>(value.im) << 16);
}

class Bench {
 public:
  Bench(uint32_t seed, VerilatedContext* context)
      : rng_(seed), seed_(seed), top_(std::make_unique<Voyx_wht_stage_pair_tb>(context)) {}

  ~Bench() { top_->final(); }

  bool run() {
    reset();
    phase("16 x 8 tasks", 12, 16, 8, 1.0, 0.0);
    phase("IRC shapes", 40, 0, 0, 1.0, 0.15);
    phase("IRC and MMSE mixed", 40, 0, 0, 0.6, 0.15);
    fread_rate_ = 0.6;
    phase("IRC under stalls and factor reads", 30, 0, 0, 1.0, 0.1, 0.4);
    fread_rate_ = 0.15;
    clear_phase();
    phase("IRC after a clear", 20, 0, 0, 0.8, 0.1);
    std::printf("wht_stage: seed %u: %d whitened tasks (%d of %d parts nonzero), %d plain tasks, %llu issues, "
                "%llu cycles\n",
                seed_, whitened_, nonzero_, 2 * parts_, plain_, static_cast<unsigned long long>(top_->issues_o),
                static_cast<unsigned long long>(cycle_));
    return failures_ == 0;
  }

 private:
  template <typename... Args>
  void fail(const char* format, Args... args) {
    if (failures_ < 10) {
      std::printf("wht_stage: seed %u cycle %llu: ", seed_, static_cast<unsigned long long>(cycle_));
      std::printf(format, args...);
      std::printf("\n");
    }
    failures_++;
  }

  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->clear_i = 0;
    top_->dma_valid_i = 0;
    top_->aug_credit_i = 0;
    top_->cov_take_i = 0;
    top_->cov_done_i = 0;
    top_->fread_valid_i = 0;
    top_->w_we_i = 0;
    top_->wf_we_i = 0;
    top_->mac_ready_en_i = 0;
    top_->shape_m_i = 0;
    top_->shape_n_i = 0;
    top_->shape_irc_i = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    tick();
  }

  // Set the inputs of the cycle, then clock it and read the outputs
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  // Shapes for one phase; fixed_m and fixed_n pin every slot to one shape
  void shapes(int fixed_m, int fixed_n, double irc_share) {
    for (int s = 0; s < kSlots; s++) {
      m_[s] = fixed_m != 0 ? fixed_m : (chance(0.3) ? kMaxM : range(1, kMaxM));
      n_[s] = fixed_n != 0 ? fixed_n : range(1, std::min(m_[s], kMaxN));
      irc_[s] = chance(irc_share);
    }
    irc_[0] = irc_share > 0.0;
    // Packed arrays narrower than 64 bits are one integer
    uint32_t m_word = 0;
    uint32_t n_word = 0;
    uint32_t irc_word = 0;
    for (int s = 0; s < kSlots; s++) {
      m_word |= static_cast<uint32_t>(m_[s]) << (5 * s);
      n_word |= static_cast<uint32_t>(n_[s]) << (5 * s);
      irc_word |= static_cast<uint32_t>(irc_[s]) << s;
    }
    top_->shape_m_i = m_word;
    top_->shape_n_i = n_word;
    top_->shape_irc_i = irc_word;
  }

  oyx::Mat random_h(int m, int n) {
    oyx::Mat h(m, std::vector<oyx::Cplx>(n));
    const int bits = chance(0.05) ? 0 : range(1, 16);
    for (auto& row : h) {
      for (auto& x : row) {
        if (bits == 0) {
          x = {0, 0};
          continue;
        }
        const int64_t top = int64_t{1} << (bits - 1);
        x.re = std::max<int64_t>(-32768, std::min<int64_t>(32767, range(static_cast<int>(-top), static_cast<int>(top))));
        x.im = std::max<int64_t>(-32768, std::min<int64_t>(32767, range(static_cast<int>(-top), static_cast<int>(top))));
      }
    }
    return h;
  }

  // Random lower-triangular W of 24-bit parts, its e and wa
  oyx::FactorOut random_factor(int m) {
    oyx::FactorOut factor{};
    factor.mode = oyx::kWhtCholesky;
    factor.e = range(7, 22);
    factor.wx.assign(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
    uint64_t wsum = 0;
    for (int i = 0; i < m; i++) {
      const int bits = chance(0.2) ? range(1, 23) : range(19, 23);
      const int top = (1 << (bits - 1)) - 1;
      uint64_t sum = 0;
      for (int j = 0; j <= i; j++) {
        oyx::Cplx& w = factor.wx[i][j];
        w.re = chance(0.02) ? -(int64_t{1} << 23) : range(-top - 1, top);
        w.im = j == i ? 0 : range(-top - 1, top);
        sum += static_cast<uint64_t>(std::llabs(w.re)) + static_cast<uint64_t>(std::llabs(w.im));
      }
      wsum = std::max(wsum, sum);
    }
    factor.wa = bitlen64(wsum);
    return factor;
  }

  void queue_item(int slot, bool is_cov, bool is_noise, int beats, bool w_valid, int w_idx, bool killed,
                  const std::vector<uint32_t>& words, std::deque<Beat>* expect) {
    for (int b = 0; b < beats; b++) {
      Beat beat;
      beat.slot = slot;
      beat.is_cov = is_cov;
      beat.is_noise = is_noise;
      beat.w_valid = w_valid;
      beat.w_idx = w_idx;
      beat.last = b == beats - 1;
      beat.killed = killed;
      for (int l = 0; l < 8; l++) {
        const size_t index = static_cast<size_t>(8 * b + l);
        beat.data[l] = index < words.size() ? words[index] : static_cast<uint32_t>(rng_());
      }
      send_.push_back(beat);
      if (expect != nullptr) expect->push_back(beat);
    }
  }

  // Queue one MMSE task or one IRC PRB with its expected output
  void queue_prb(int slot) {
    const int m = m_[slot];
    const int n = n_[slot];
    const int h_beats = (m * n + 7) / 8;
    if (!irc_[slot]) {
      const oyx::Mat h = random_h(m, n);
      std::vector<uint32_t> words;
      for (const auto& row : h) {
        for (const auto& x : row) words.push_back(pack(x));
      }
      queue_item(slot, false, false, h_beats, false, 0, false, words, &expect_);
      queue_item(slot, false, true, 1, false, 0, chance(0.1), {static_cast<uint32_t>(rng_())}, &expect_);
      owner_.resize(expect_.size(), -1);
      return;
    }

    // Choose the PRB's kind and W slot
    int w_idx = -1;
    for (int w = 0; w < kWSlots; w++) {
      if (!w_busy_[w]) {
        w_idx = w;
        break;
      }
    }
    const bool killed = chance(kill_share_);
    const bool slotless = killed && chance(0.5);
    if (slotless) w_idx = 0;
    oyx::FactorOut factor = random_factor(m);
    if (chance(0.1)) factor.mode = oyx::kWhtZero;
    const bool whiten = !killed && factor.mode != oyx::kWhtZero;

    CovItem item;
    item.w_idx = w_idx;
    item.write = !slotless && !killed;
    item.m = m;
    item.factor = factor;
    covs_.push_back(item);
    const int cov_beats = (m * (m + 1) + 7) / 8;
    queue_item(slot, true, false, cov_beats, !slotless, w_idx, killed, {}, nullptr);
    if (!slotless) w_busy_[w_idx] = true;

    const int tasks = chance(0.7) ? 2 : 1;
    for (int t = 0; t < tasks; t++) {
      const oyx::Mat h = random_h(m, n);
      std::vector<uint32_t> words;
      for (const auto& row : h) {
        for (const auto& x : row) words.push_back(pack(x));
      }
      if (!whiten) {
        queue_item(slot, false, false, h_beats, !slotless, w_idx, killed, words, &expect_);
        Beat noise;
        noise.slot = slot;
        noise.is_noise = true;
        noise.w_valid = !slotless;
        noise.w_idx = w_idx;
        noise.last = true;
        noise.killed = killed || slotless;
        expect_.push_back(noise);
        plain_++;
      } else {
        queue_item(slot, false, false, h_beats, true, w_idx, false, words, nullptr);
        const oyx::WhitenOut out = oyx::wht_whiten(m, n, factor, h);
        kt_refs_.push_back(2 * w_idx + t);
        std::vector<uint32_t> result;
        for (const auto& row : out.h) {
          for (const auto& x : row) {
            result.push_back(pack(x));
            parts_++;
            nonzero_ += (x.re != 0) + (x.im != 0);
          }
        }
        for (int b = 0; b < h_beats; b++) {
          Beat beat;
          beat.slot = slot;
          beat.w_valid = true;
          beat.w_idx = w_idx;
          beat.last = b == h_beats - 1;
          for (int l = 0; l < 8; l++) {
            const size_t index = static_cast<size_t>(8 * b + l);
            beat.data[l] = index < result.size() ? result[index] : 0u;
          }
          expect_.push_back(beat);
        }
        Beat noise;
        noise.slot = slot;
        noise.is_noise = true;
        noise.w_valid = true;
        noise.w_idx = w_idx;
        noise.last = true;
        noise.data[0] = out.noise;
        expect_.push_back(noise);
        kts_.push_back(out.k);
        whitened_++;
      }
    }
    // The last expected beat of the PRB frees its W slot
    owner_.resize(expect_.size(), -1);
    if (!slotless) owner_.back() = w_idx;
  }

  void write_factor(const CovItem& item) {
    const int m = item.m;
    for (int k = 0; k < m; k++) {
      for (int c = 0; c <= k; c++) {
        const int word = 2 * c <= m ? c : m - c;
        const int lane = 2 * c <= m ? k : k - c;
        writes_.push_back({item.w_idx * kWWords + word, lane, item.factor.wx[k][c].re, item.factor.wx[k][c].im});
      }
    }
  }

  // Drive one cycle of DMA beats, credits, the factor stand-in and the array stand-in
  void step(double send_rate, double stall) {
    // DMA beats against the ring credits
    top_->dma_valid_i = 0;
    if (!send_.empty() && dma_credits_ > 0 && chance(send_rate)) {
      const Beat& beat = send_.front();
      top_->dma_valid_i = 1;
      top_->dma_slot_i = static_cast<uint8_t>(beat.slot);
      top_->dma_is_noise_i = beat.is_noise;
      top_->dma_is_cov_i = beat.is_cov;
      top_->dma_w_valid_i = beat.w_valid;
      top_->dma_w_idx_i = static_cast<uint8_t>(beat.w_idx);
      top_->dma_last_i = beat.last;
      top_->dma_killed_i = beat.killed;
      for (int l = 0; l < 8; l++) top_->dma_data_i[l] = beat.data[l];
      send_.pop_front();
      dma_credits_--;
    }

    // Aug credits returned some cycles after each beat
    int give = 0;
    while (!aug_return_.empty() && aug_return_.front() <= cycle_ && give < 3) {
      aug_return_.pop_front();
      give++;
    }
    top_->aug_credit_i = static_cast<uint8_t>(give);

    // Factor stand-in: take items in order, at most two in flight, finish in order
    top_->cov_take_i = 0;
    if (top_->cov_valid_o && taken_.size() < 2 && chance(0.3)) {
      top_->cov_take_i = 1;
      taken_.push_back(cycle_ + static_cast<uint64_t>(range(5, 300)));
      if (covs_taken_ >= covs_.size()) fail("covariance item offered beyond those sent");
    }
    top_->cov_done_i = 0;
    top_->w_we_i = 0;
    top_->wf_we_i = 0;
    if (!taken_.empty() && taken_.front() <= cycle_) {
      const CovItem& item = covs_[covs_done_];
      if (!writing_ && item.write) {
        write_factor(item);
        writing_ = true;
      }
      if (!writes_.empty()) {
        const Write& w = writes_.front();
        top_->w_we_i = 1;
        top_->w_addr_i = static_cast<uint8_t>(w.addr);
        top_->w_lane_i = static_cast<uint8_t>(w.lane);
        top_->w_re_i = static_cast<uint32_t>(w.re) & 0xFFFFFFu;
        top_->w_im_i = static_cast<uint32_t>(w.im) & 0xFFFFFFu;
        writes_.pop_front();
      } else {
        if (item.write) {
          top_->wf_we_i = 1;
          top_->wf_slot_i = static_cast<uint8_t>(item.w_idx);
          top_->wf_mode_i = static_cast<uint8_t>(item.factor.mode);
          top_->wf_e_i = static_cast<uint8_t>(item.factor.e);
          top_->wf_wa_i = static_cast<uint8_t>(item.factor.wa);
        }
        top_->cov_done_i = 1;
        taken_.pop_front();
        covs_done_++;
        writing_ = false;
      }
    }
    top_->fread_valid_i = chance(fread_rate_);
    top_->fread_ptr_i = static_cast<uint8_t>(range(0, kStageBeats - 1));
    top_->mac_ready_en_i = !chance(stall);

    const bool take = top_->cov_take_i;
    tick();
    if (take) covs_taken_++;

    // Outputs of the cycle just clocked
    dma_credits_ += top_->dma_credit_o;
    if (dma_credits_ > kStageBeats) fail("%d ring credits returned, above %d", dma_credits_, kStageBeats);
    if (top_->kt_valid_o) shift_cycle_ = cycle_;
    if (top_->kt_valid_o) {
      if (kts_.empty()) {
        fail("task shift without a whitened task");
      } else {
        const int kt = static_cast<int8_t>(static_cast<uint8_t>(top_->kt_o << 1)) >> 1;
        if (kt != kts_.front()) fail("task shift %d, model %d", kt, kts_.front());
        const int ref = 2 * static_cast<int>(top_->kt_slot_o) + static_cast<int>(top_->kt_occ_o);
        if (ref != kt_refs_.front()) {
          fail("task shift for W slot %d occasion %d, expected slot %d occasion %d", ref / 2, ref % 2,
               kt_refs_.front() / 2, kt_refs_.front() % 2);
        }
        kts_.pop_front();
        kt_refs_.pop_front();
      }
    }
    if (top_->aug_valid_o) {
      Beat got;
      got.slot = top_->aug_slot_o;
      got.is_noise = top_->aug_is_noise_o;
      got.is_cov = top_->aug_is_cov_o;
      got.w_valid = top_->aug_w_valid_o;
      got.w_idx = top_->aug_w_idx_o;
      got.last = top_->aug_last_o;
      got.killed = top_->aug_killed_o;
      for (int l = 0; l < 8; l++) got.data[l] = top_->aug_data_o[l];
      aug_return_.push_back(cycle_ + static_cast<uint64_t>(range(1, 40)));
      if (expect_.empty()) {
        fail("beat to aug beyond those expected");
      } else {
        const Beat want = expect_.front();
        if (!(got == want)) {
          fail("beat to aug differs: slot %d/%d noise %d/%d w %d.%d/%d.%d last %d/%d killed %d/%d data[0] %08x/%08x "
               "data[7] %08x/%08x",
               got.slot, want.slot, got.is_noise, want.is_noise, got.w_valid, got.w_idx, want.w_valid, want.w_idx,
               got.last, want.last, got.killed, want.killed, got.data[0], want.data[0], got.data[7], want.data[7]);
        }
        if (got.is_noise && shift_cycle_ != 0) {
          const uint64_t span = cycle_ - shift_cycle_;
          span_sum_ += span;
          span_max_ = std::max(span_max_, span);
          spans_++;
          shift_cycle_ = 0;
        }
        expect_.pop_front();
        const int owner = owner_.front();
        owner_.pop_front();
        if (owner >= 0) w_busy_[owner] = false;
        checked_++;
      }
    }
  }

  // Clear in the middle of traffic; the DMA and aug restore their credits with it
  void clear_phase() {
    std::printf("wht_stage: seed %u phase clear in mid-traffic\n", seed_);
    std::fflush(stdout);
    kill_share_ = 0.1;
    shapes(0, 0, 0.8);
    const int until = range(50, 1500);
    for (int c = 0; c < until; c++) {
      if (send_.empty()) {
        const int slot = range(0, kSlots - 1);
        bool free_slot = false;
        for (bool busy : w_busy_) free_slot = free_slot || !busy;
        if (!irc_[slot] || free_slot) queue_prb(slot);
      }
      step(0.8, 0.05);
    }
    top_->dma_valid_i = 0;
    top_->cov_take_i = 0;
    top_->cov_done_i = 0;
    top_->w_we_i = 0;
    top_->wf_we_i = 0;
    top_->aug_credit_i = 0;
    top_->clear_i = 1;
    tick();
    top_->clear_i = 0;
    std::printf("wht_stage: seed %u: cleared at cycle %llu with %zu beats to send and %zu expected\n", seed_,
                static_cast<unsigned long long>(cycle_), send_.size(), expect_.size());
    send_.clear();
    expect_.clear();
    owner_.clear();
    kts_.clear();
    kt_refs_.clear();
    aug_return_.clear();
    covs_.clear();
    taken_.clear();
    writes_.clear();
    writing_ = false;
    covs_taken_ = 0;
    covs_done_ = 0;
    w_busy_.fill(false);
    dma_credits_ = kStageBeats;
    if (!top_->idle_o) fail("not idle after the clear");
  }

  void phase(const char* name, int prbs, int fixed_m, int fixed_n, double irc_share, double kill_share,
             double stall = 0.05) {
    std::printf("wht_stage: seed %u phase %s\n", seed_, name);
    std::fflush(stdout);
    kill_share_ = kill_share;
    shapes(fixed_m, fixed_n, irc_share);
    const uint64_t start = cycle_;
    const uint64_t issues = top_->issues_o;
    const int whitened = whitened_;
    int queued = 0;
    uint64_t idle_since = cycle_;
    while (queued < prbs || !send_.empty() || !expect_.empty()) {
      if (send_.empty() && queued < prbs) {
        const int slot = range(0, kSlots - 1);
        bool free_slot = false;
        for (bool busy : w_busy_) free_slot = free_slot || !busy;
        if (!irc_[slot] || free_slot) {
          queue_prb(slot);
          queued++;
        }
      }
      const size_t before = expect_.size();
      step(0.8, stall);
      if (expect_.size() != before || send_.empty()) idle_since = cycle_;
      if (cycle_ - idle_since > 20000 || failures_ > 10) {
        fail("phase %s stalled with %zu beats to send and %zu expected", name, send_.size(), expect_.size());
        return;
      }
    }
    for (int i = 0; i < 50 && !top_->idle_o; i++) step(0.0, 0.0);
    if (!top_->idle_o) fail("not idle after phase %s", name);
    const uint64_t used = top_->issues_o - issues;
    if (spans_ != 0) {
      std::printf("wht_stage: seed %u phase %s: task shift to noise beat %.1f cycles on average, %llu at most\n",
                  seed_, name, static_cast<double>(span_sum_) / spans_, static_cast<unsigned long long>(span_max_));
    }
    spans_ = 0;
    span_sum_ = 0;
    span_max_ = 0;
    std::printf("wht_stage: seed %u phase %s: %d whitened tasks, %llu issues, %llu cycles, %d beats checked\n", seed_,
                name, whitened_ - whitened, static_cast<unsigned long long>(used),
                static_cast<unsigned long long>(cycle_ - start), checked_);
    if (fixed_m == 16 && fixed_n == 8 && used != static_cast<uint64_t>(kWhitenIssues16x8 * (whitened_ - whitened))) {
      fail("%llu issues for %d tasks at 16 x 8, not 72 each", static_cast<unsigned long long>(used),
           whitened_ - whitened);
    }
  }

  std::mt19937_64 rng_;
  uint32_t seed_;
  std::unique_ptr<Voyx_wht_stage_pair_tb> top_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int checked_ = 0;
  int whitened_ = 0;
  int plain_ = 0;
  int parts_ = 0;
  int nonzero_ = 0;
  double kill_share_ = 0.0;
  double fread_rate_ = 0.15;
  std::array<int, kSlots> m_{};
  std::array<int, kSlots> n_{};
  std::array<bool, kSlots> irc_{};
  std::array<bool, kWSlots> w_busy_{};
  std::deque<Beat> send_;
  std::deque<Beat> expect_;
  std::deque<int> owner_;
  std::deque<int> kts_;
  std::deque<int> kt_refs_;
  std::deque<uint64_t> aug_return_;
  std::vector<CovItem> covs_;
  size_t covs_taken_ = 0;
  size_t covs_done_ = 0;
  std::deque<uint64_t> taken_;
  std::deque<Write> writes_;
  bool writing_ = false;
  uint64_t shift_cycle_ = 0;
  uint64_t span_sum_ = 0;
  uint64_t span_max_ = 0;
  uint64_t spans_ = 0;
  int dma_credits_ = kStageBeats;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::vector<uint32_t> seeds;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seeds.push_back(static_cast<uint32_t>(std::atoi(argv[i] + 7)));
  }
  if (seeds.empty()) seeds.push_back(1);
  int failed = 0;
  for (uint32_t seed : seeds) {
    Bench bench(seed, context.get());
    const bool ok = bench.run();
    std::printf("wht_stage: seed %u: %s\n", seed, ok ? "PASS" : "FAIL");
    failed += ok ? 0 : 1;
  }
  return failed == 0 ? 0 : 1;
}
