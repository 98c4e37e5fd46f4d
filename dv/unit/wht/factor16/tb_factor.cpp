// Factor context pair testbench

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Voyx_wht_factor_tb.h"
#include "oyx_model.h"

namespace {

constexpr int kMaxM = 16;
constexpr int kNumSlots = 4;
constexpr int kWSlots = 6;
constexpr int kWordsPerSlot = kMaxM / 2 + 1;
constexpr int kStageBeats = 164;
constexpr uint64_t kHangCycles = 20000;

enum Kind { kPsd, kLowRank, kRankOne, kIndefinite, kNegativeDiag, kZero, kSmall, kWild, kKinds };

const char* kind_name(int kind) {
  static const char* names[] = {"psd", "low-rank", "rank-one", "indefinite",
                                "negative-diagonal", "zero", "small", "wild"};
  return names[kind];
}

struct Item {
  int m = 0;
  int slot = 0;
  int widx = 0;
  bool w_valid = true;
  bool killed = false;
  int kind = 0;
  oyx::Mat r;
  oyx::FactorOut expected;
  int ptr = 0;
  int beats = 0;
  uint64_t taken = 0;
};

int64_t clamp32(double value) {
  const double limit = 2147483647.0;
  return static_cast<int64_t>(std::max(-limit, std::min(limit, value)));
}

// Covariance of one PRB, R[i][j] for j <= i
oyx::Mat make_cov(std::mt19937_64& rng, int m, int kind) {
  std::normal_distribution<double> normal(0.0, 1.0);
  oyx::Mat r(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  if (kind == kZero) {
    return r;
  }
  // Full-range parts with a small diagonal, which saturate L and W and clamp scaled entries
  if (kind == kWild) {
    std::uniform_int_distribution<int64_t> part(-2147483648LL, 2147483647LL);
    std::uniform_int_distribution<int64_t> small(1, 64);
    for (int i = 0; i < m; ++i) {
      for (int j = 0; j < i; ++j) {
        r[i][j] = oyx::Cplx{part(rng), part(rng)};
      }
      r[i][i] = oyx::Cplx{(rng() % 4) ? small(rng) : part(rng) & 0x7fffffff, 0};
    }
    return r;
  }
  int rank = m + 2;
  if (kind == kLowRank) {
    rank = 1 + static_cast<int>(rng() % std::max(1, m / 2));
  } else if (kind == kRankOne) {
    rank = 1;
  }
  std::vector<std::vector<double>> are(m, std::vector<double>(rank));
  std::vector<std::vector<double>> aim(m, std::vector<double>(rank));
  for (int i = 0; i < m; ++i) {
    for (int k = 0; k < rank; ++k) {
      are[i][k] = normal(rng);
      aim[i][k] = normal(rng);
    }
  }
  const int level = static_cast<int>(rng() % 25);
  double scale = std::ldexp(1.0, 29 - level) / (2.0 * rank);
  if (kind == kSmall) {
    scale = std::ldexp(1.0, 1 + static_cast<int>(rng() % 6)) / (2.0 * rank);
  }
  for (int i = 0; i < m; ++i) {
    for (int j = 0; j <= i; ++j) {
      double re = 0.0;
      double im = 0.0;
      for (int k = 0; k < rank; ++k) {
        re += are[i][k] * are[j][k] + aim[i][k] * aim[j][k];
        im += aim[i][k] * are[j][k] - are[i][k] * aim[j][k];
      }
      if (kind == kIndefinite && i != j) {
        re *= 3.0;
        im *= 3.0;
      }
      r[i][j] = oyx::Cplx{clamp32(re * scale), i == j ? 0 : clamp32(im * scale)};
    }
  }
  if (kind == kNegativeDiag) {
    const int i = static_cast<int>(rng() % m);
    r[i][i].re = -std::abs(r[i][i].re) - 1;
  }
  return r;
}

// Factor issues of a PRB (P, L, square, S, T) on an idle array
int expected_issues(int m) {
  switch (m) {
    case 16:
      return 200;
    case 12:
      return 116;
    case 9:
      return 68;
    case 8:
      return 57;
    default:
      return 0;
  }
}

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Voyx_wht_factor_tb>(context_.get());
    top_->clk_i = 0;
    top_->clear_i = 0;
    top_->rst_ni = 0;
    for (int c = 0; c < 4; ++c) {
      tick();
    }
    top_->rst_ni = 1;
    tick();
  }

  void tick() {
    if (observing_) {
      observe();
    }
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  // Write an item's beats into the ring at the write pointer
  void place(Item& item) {
    const int entries = item.m * (item.m + 1) / 2;
    item.beats = (entries + 3) / 4;
    item.ptr = write_ptr_;
    for (int b = 0; b < item.beats; ++b) {
      top_->ring_we_i = 1;
      top_->ring_addr_i = (write_ptr_ + b) % kStageBeats;
      top_->ring_slot_i = item.slot;
      top_->ring_w_valid_i = item.w_valid;
      top_->ring_w_idx_i = item.widx;
      top_->ring_killed_i = item.killed;
      for (int w = 0; w < 8; ++w) {
        top_->ring_data_i[w] = 0;
      }
      for (int p = 0; p < 4; ++p) {
        const int e = 4 * b + p;
        if (e >= entries) {
          break;
        }
        int i = 0;
        while ((i + 1) * (i + 2) / 2 <= e) {
          ++i;
        }
        const int j = e - i * (i + 1) / 2;
        top_->ring_data_i[2 * p] = static_cast<uint32_t>(item.r[i][j].re);
        top_->ring_data_i[2 * p + 1] = static_cast<uint32_t>(item.r[i][j].im);
      }
      drive_noise();
      tick();
    }
    top_->ring_we_i = 0;
    write_ptr_ = (write_ptr_ + item.beats) % kStageBeats;
  }

  void drive_noise() {
    top_->fold_busy_i = (rng_() % 100) < static_cast<uint64_t>(fold_percent_);
    top_->rsq_busy_i = (rng_() % 100) < 20;
  }

  // Compare an item's outcome and W words with the model
  bool check(const Item& item) {
    const oyx::FactorOut& x = item.expected;
    bool ok = true;
    const int mode = top_->done_mode_o;
    const int e = top_->done_e_o;
    const int wa = top_->done_wa_o;
    const int m = top_->done_m_o;
    if (mode != x.mode || (x.mode != oyx::kWhtZero && (e != x.e || wa != x.wa)) ||
        m != item.m) {
      std::printf("factor16: FAIL %s %dx%d: mode %d e %d wa %d m %d, expected %d %d %d %d\n",
                  kind_name(item.kind), item.m, item.m, mode, e, wa, m, x.mode, x.e, x.wa,
                  item.m);
      ok = false;
    }
    if (x.mode == oyx::kWhtZero) {
      return ok;
    }
    int wrong = 0;
    for (int i = 0; i < item.m && wrong < 4; ++i) {
      for (int c = 0; c <= i && wrong < 4; ++c) {
        const int word = c <= item.m / 2 ? c : item.m - c;
        const int lane = c <= item.m / 2 ? i : i - c;
        top_->peek_addr_i = item.widx * kWordsPerSlot + word;
        top_->eval();
        const int bit = 48 * lane;
        auto field = [&](int at) {
          int64_t v = 0;
          for (int b = 0; b < 24; ++b) {
            const int k = at + b;
            v |= static_cast<int64_t>((top_->peek_data_o[k / 32] >> (k % 32)) & 1U) << b;
          }
          return (v ^ (1LL << 23)) - (1LL << 23);
        };
        const int64_t re = field(bit);
        const int64_t im = field(bit + 24);
        if (re != x.wx[i][c].re || im != x.wx[i][c].im) {
          std::printf("factor16: FAIL %s %dx%d Wx[%d][%d] = (%lld, %lld), expected (%lld, %lld)\n",
                      kind_name(item.kind), item.m, item.m, i, c, static_cast<long long>(re),
                      static_cast<long long>(im), static_cast<long long>(x.wx[i][c].re),
                      static_cast<long long>(x.wx[i][c].im));
          ok = false;
          ++wrong;
        }
      }
    }
    return ok;
  }

  // Check the outputs of this cycle
  void observe() {
    top_->eval();
    if (top_->w_write_o) {
      ++words_[top_->w_write_slot_o];
    }
    if (top_->factor_issue_o) {
      ++issues_;
      tree_issues_ += top_->tree_issue_o;
    }
    if (!top_->cov_done_o) {
      return;
    }
    if (placed_.empty()) {
      std::printf("factor16: FAIL an outcome without an item\n");
      ok_ = false;
      return;
    }
    Item* item = placed_.front();
    placed_.pop_front();
    if (item->w_valid != static_cast<bool>(top_->done_valid_o)) {
      std::printf("factor16: FAIL done_valid %d for an item with slot %d\n", top_->done_valid_o,
                  item->w_valid);
      ok_ = false;
    }
    if (top_->done_valid_o) {
      if (top_->done_slot_o != item->widx) {
        std::printf("factor16: FAIL W slot %d, expected %d\n", top_->done_slot_o, item->widx);
        ok_ = false;
      }
      if (!item->killed) {
        ok_ = check(*item) && ok_;
      }
      const bool stat = !item->killed;
      if (static_cast<bool>(top_->stat_valid_o) != stat) {
        std::printf("factor16: FAIL stat_valid %d, expected %d\n", top_->stat_valid_o, stat);
        ok_ = false;
      } else if (stat) {
        const bool floored = item->expected.floored && item->expected.mode == oyx::kWhtCholesky;
        const bool diag = item->expected.mode == oyx::kWhtDiagonal;
        if (top_->stat_floored_o != floored || top_->stat_diag_o != diag ||
            top_->stat_slot_o != item->slot) {
          std::printf("factor16: FAIL stat floored %d diag %d slot %d, expected %d %d %d\n",
                      top_->stat_floored_o, top_->stat_diag_o, top_->stat_slot_o, floored, diag,
                      item->slot);
          ok_ = false;
        }
      }
    }
    if (!item->killed && item->w_valid && item->expected.mode == oyx::kWhtCholesky) {
      int expected = 0;
      for (int i = 0; i < item->m; ++i) {
        expected += std::min(i, item->m / 2) + 1;
      }
      if (words_[item->widx] != expected) {
        std::printf("factor16: FAIL %d W word writes at M = %d, expected %d\n", words_[item->widx],
                    item->m, expected);
        ok_ = false;
      }
    }
    if (item->w_valid) {
      words_[item->widx] = 0;
    }
    if (!item->killed && item->w_valid) {
      ++checked_[item->kind];
      ++modes_[item->expected.mode];
      floored_ += (item->expected.mode == oyx::kWhtCholesky && item->expected.floored) ? 1 : 0;
      cycles_sum_ += cycle_ - item->taken;
      ++cycles_count_;
      if (item->expected.mode == oyx::kWhtCholesky && single_) {
        const int expected = expected_issues(item->m);
        std::printf("factor16: %d x %d %s factor: %llu cycles, %d issues (%d on the tree)\n",
                    item->m, item->m, kind_name(item->kind),
                    static_cast<unsigned long long>(cycle_ - item->taken), issues_, tree_issues_);
        if (expected != 0 && issues_ != expected) {
          std::printf("factor16: FAIL %d issues at M = %d, expected %d\n", issues_, item->m,
                      expected);
          ok_ = false;
        }
      }
    }
    issues_ = 0;
    tree_issues_ = 0;
    idle_since_ = cycle_;
  }

  // Clear the unit after a number of cycles and drop the items in flight
  void clear_after(int cycles) { clear_at_ = cycle_ + cycles; }

  // Run a batch of items, up to three placed and two in flight
  bool run(std::vector<Item>& items, int fold_percent) {
    fold_percent_ = fold_percent;
    std::deque<Item*> waiting;
    for (auto& item : items) {
      waiting.push_back(&item);
    }
    observing_ = true;
    idle_since_ = cycle_;
    while (ok_ && (!waiting.empty() || !placed_.empty())) {
      if (!waiting.empty() && placed_.size() < 3) {
        Item* item = waiting.front();
        waiting.pop_front();
        place(*item);
        top_->item_push_i = 1;
        top_->item_ptr_i = item->ptr;
        drive_noise();
        item->taken = cycle_;
        placed_.push_back(item);
        tick();
        top_->item_push_i = 0;
        continue;
      }
      drive_noise();
      if (clear_at_ != 0 && cycle_ >= clear_at_ && waiting.empty()) {
        // Every other time the whole unit is reset instead, for two cycles
        if (clears_ % 2 == 0) {
          top_->clear_i = 1;
          tick();
          top_->clear_i = 0;
        } else {
          top_->rst_ni = 0;
          tick();
          tick();
          top_->rst_ni = 1;
        }
        std::printf("factor16: %s with %zu items in flight\n",
                    clears_ % 2 == 0 ? "cleared" : "reset", placed_.size());
        placed_.clear();
        std::fill(std::begin(words_), std::end(words_), 0);
        clear_at_ = 0;
        ++clears_;
        continue;
      }
      tick();
      if (cycle_ - idle_since_ > kHangCycles) {
        std::printf("factor16: FAIL no factor finished in %llu cycles\n",
                    static_cast<unsigned long long>(kHangCycles));
        ok_ = false;
      }
    }
    observing_ = false;
    return ok_;
  }

  Item make_item(int m, int kind) {
    Item item;
    item.m = m;
    item.kind = kind;
    item.slot = static_cast<int>(rng_() % kNumSlots);
    item.widx = next_widx_;
    next_widx_ = (next_widx_ + 1) % kWSlots;
    item.w_valid = (rng_() % 16) != 0;
    item.killed = (rng_() % 16) == 0;
    item.r = make_cov(rng_, m, kind);
    item.expected = oyx::wht_factor(m, item.r);
    return item;
  }

  void set_m(const std::vector<Item>& items) {
    // Every item of a batch shares its slot's shape
    uint32_t shape = 0;
    for (const auto& item : items) {
      shape &= ~(0x1fU << (5 * item.slot));
      shape |= static_cast<uint32_t>(item.m) << (5 * item.slot);
    }
    top_->shape_m_i = shape;
  }

  std::mt19937_64& rng() { return rng_; }
  int clears() const { return clears_; }
  const int* modes() const { return modes_; }
  int floored() const { return floored_; }
  void single(bool value) { single_ = value; }
  const int* checked() const { return checked_; }
  double mean_cycles() const { return cycles_count_ ? double(cycles_sum_) / cycles_count_ : 0; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Voyx_wht_factor_tb> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int write_ptr_ = 0;
  int next_widx_ = 0;
  int fold_percent_ = 0;
  bool single_ = false;
  bool observing_ = false;
  uint64_t clear_at_ = 0;
  int clears_ = 0;
  bool ok_ = true;
  int issues_ = 0;
  int tree_issues_ = 0;
  uint64_t idle_since_ = 0;
  std::deque<Item*> placed_;
  int words_[kWSlots] = {};
  int modes_[3] = {};
  int floored_ = 0;
  int checked_[kKinds] = {};
  uint64_t cycles_sum_ = 0;
  uint64_t cycles_count_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int batches = 60;
  int only_m = 0;
  int only_kind = -1;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg.rfind("--seed=", 0) == 0) {
      seed = std::stoull(arg.substr(7));
    } else if (arg.rfind("--m=", 0) == 0) {
      only_m = std::stoi(arg.substr(4));
    } else if (arg.rfind("--kind=", 0) == 0) {
      only_kind = std::stoi(arg.substr(7));
    } else if (arg.rfind("--batches=", 0) == 0) {
      batches = std::stoi(arg.substr(10));
    }
  }
  Harness harness(seed);
  bool ok = true;

  // One 16 x 16 PRB at a time on an idle array, for its cycle and issue counts
  harness.single(true);
  for (int m : {16, 12, 9, 8}) {
    std::vector<Item> items;
    Item item = harness.make_item(m, kPsd);
    item.w_valid = true;
    item.killed = false;
    items.push_back(item);
    harness.set_m(items);
    ok = ok && harness.run(items, 0);
  }
  harness.single(false);
  std::printf("factor16: single PRBs done\n");
  if (!ok) {
    std::printf("factor16: FAIL (seed %llu)\n", static_cast<unsigned long long>(seed));
    return 1;
  }

  // Batches of four PRBs of one slot shape, with a busy fold and RSQRT neighbour
  for (int b = 0; b < batches && ok; ++b) {
    std::vector<Item> items;
    int m = (b % 3 == 0) ? 16 : 1 + static_cast<int>(harness.rng()() % 16);
    if (only_m > 0) {
      m = only_m;
    }
    for (int i = 0; i < 4; ++i) {
      int kind = static_cast<int>(harness.rng()() % kKinds);
      if (only_kind >= 0) {
        kind = only_kind;
      }
      items.push_back(harness.make_item(m, kind));
    }
    // One shape per batch, on the first item's slot
    for (auto& item : items) {
      item.slot = items[0].slot;
    }
    harness.set_m(items);
    if (b % 7 == 6) {
      harness.clear_after(static_cast<int>(harness.rng()() % 400));
    }
    ok = harness.run(items, (b % 2) ? 40 : 0);
    if (b % 10 == 9) {
      std::printf("factor16: %d batches done\n", b + 1);
    }
  }

  const int* checked = harness.checked();
  for (int k = 0; k < kKinds; ++k) {
    std::printf("factor16: checked %d %s PRBs\n", checked[k], kind_name(k));
  }
  std::printf("factor16: %d ZERO, %d CHOLESKY (%d floored) and %d DIAGONAL outcomes\n",
              harness.modes()[oyx::kWhtZero], harness.modes()[oyx::kWhtCholesky],
              harness.floored(), harness.modes()[oyx::kWhtDiagonal]);
  std::printf("factor16: %d clears and resets in flight\n", harness.clears());
  std::printf("factor16: mean cycles from item to outcome %.0f\n", harness.mean_cycles());
  std::printf("factor16: %s (seed %llu)\n", ok ? "PASS" : "FAIL",
              static_cast<unsigned long long>(seed));
  return ok ? 0 : 1;
}
