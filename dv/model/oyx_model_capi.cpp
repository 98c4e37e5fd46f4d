// C entry points of the model for Python

#include <algorithm>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "oyx_model.h"

extern "C" {
uint32_t oyx_c_rsqrt(uint32_t f);
uint32_t oyx_c_recip(uint32_t x);
int oyx_c_task(int m, int n, int qm, const int16_t* h, uint32_t s2, int num_re, const int16_t* y,
               int16_t* x_out, int8_t* llr_out, uint32_t* report_out, uint32_t* weight_out,
               uint32_t* mse_out, int32_t* exponent_out, int32_t* g_out, int32_t* flags_out);
int oyx_c_irc_prb(int m, int n, int qm, int tasks, const int32_t* r, const int16_t* h,
                  int num_re, const int16_t* y, int16_t* h_white_out, uint32_t* noise_out,
                  int32_t* k_out, int32_t* prb_out, int32_t* wx_out, int32_t* g_out,
                  int32_t* exponent_out, uint32_t* report_out, uint32_t* weight_out,
                  uint32_t* mse_out, int16_t* x_out, int8_t* llr_out, int32_t* flags_out);
int oyx_c_run_job(const uint32_t* desc, uint8_t* mem, uint32_t base, uint32_t size,
                  uint32_t* record);
int oyx_c_check_desc(const uint32_t* desc);
int oyx_c_run_job_words(const uint32_t* desc, int words, uint8_t* mem, uint32_t base,
                        uint32_t size, uint32_t* record, uint8_t* dead_out, int dead_capacity);
int oyx_c_check_desc_words(const uint32_t* desc, int words);
int oyx_c_run_job_build(const uint32_t* desc, int words, int max_m, uint8_t* mem, uint32_t base,
                        uint32_t size, uint32_t* record, uint8_t* dead_out, int dead_capacity);
int oyx_c_check_desc_build(const uint32_t* desc, int words, int max_m);
int oyx_c_mix(int m, int a, const int32_t* g0, const int32_t* layer0, const int32_t* g1,
              const int32_t* layer1, int32_t* g_out, int32_t* layer_out);
int oyx_c_interp_prb(int m, int n, int qm, int irc, const int32_t* r, uint32_t s2,
                     const int16_t* h, int symbols, const int32_t* weights, int num_re,
                     const int16_t* y, int32_t* task_out, int32_t* task_g_out,
                     int32_t* symbol_out, int32_t* symbol_g_out, int16_t* x_out, int8_t* llr_out,
                     int32_t* flags_out);
void oyx_c_range_start();
void oyx_c_range_stop();
int oyx_c_range_count();
const char* oyx_c_range_name(int index);
void oyx_c_range_get(int index, int64_t* min, int64_t* max, uint64_t* min_nonzero,
                     uint64_t* count);
}

namespace {

struct Range {
  int64_t min = 0;
  int64_t max = 0;
  uint64_t min_nonzero = 0;
  uint64_t count = 0;
};

struct RangeTable : oyx::RangeProbe {
  std::map<std::string, Range> entries;
  std::vector<std::string> names;
  void note(const char* name, int64_t value) override {
    Range& range = entries[name];
    const uint64_t magnitude = value < 0 ? static_cast<uint64_t>(-value) : static_cast<uint64_t>(value);
    if (range.count == 0) {
      range.min = value;
      range.max = value;
    }
    range.min = std::min(range.min, value);
    range.max = std::max(range.max, value);
    if (magnitude != 0 && (range.min_nonzero == 0 || magnitude < range.min_nonzero)) {
      range.min_nonzero = magnitude;
    }
    ++range.count;
  }
};

RangeTable g_ranges;

// Flat memory window, reads outside it return zero and are counted
struct FlatMem : oyx::MemIf {
  uint8_t* data;
  uint32_t base;
  uint32_t size;
  uint32_t outside = 0;
  FlatMem(uint8_t* data_in, uint32_t base_in, uint32_t size_in)
      : data(data_in), base(base_in), size(size_in) {}
  uint8_t read8(uint32_t a) override {
    const uint32_t offset = a - base;
    if (offset >= size) {
      ++outside;
      return 0;
    }
    return data[offset];
  }
  void write8(uint32_t a, uint8_t v) override {
    const uint32_t offset = a - base;
    if (offset >= size) {
      ++outside;
      return;
    }
    data[offset] = v;
  }
};

void fill_record(const oyx::Record& rec, uint32_t* record) {
  std::fill(record, record + 8, 0u);
  record[0] = rec.tag | (static_cast<uint32_t>(rec.status) << 16);
  record[1] = rec.fail_addr;
  record[2] = rec.re_count;
  record[3] = rec.sat_count;
  record[4] = rec.singular_count | (static_cast<uint32_t>(rec.floored_count) << 16);
  record[6] = rec.irc_floored_count | (static_cast<uint32_t>(rec.irc_diag_count) << 16);
}

// Rebuild a stored layer from its row and the words dead, weight field and exponent
oyx::LayerOut stored_layer(int m, const int32_t* g, const int32_t* layer) {
  oyx::LayerOut out{};
  out.dead = layer[0] != 0;
  out.weight = static_cast<uint32_t>(layer[1]);
  out.we = static_cast<int>(out.weight >> 15);
  out.wm = out.we != 0 ? (1u << 15) + (out.weight & 0x7FFFu) : 0u;
  out.x = layer[2];
  out.g.resize(m);
  for (int row = 0; row < m; ++row) {
    out.g[row] = oyx::Cplx{g[2 * row], g[2 * row + 1]};
  }
  return out;
}

void put_row(int m, const oyx::LayerOut& layer, int32_t* g) {
  for (int row = 0; row < m; ++row) {
    g[2 * row] = static_cast<int32_t>(layer.g[row].re);
    g[2 * row + 1] = static_cast<int32_t>(layer.g[row].im);
  }
}

}  // namespace

extern "C" {

uint32_t oyx_c_rsqrt(uint32_t f) { return oyx::rsqrt(f); }

uint32_t oyx_c_recip(uint32_t x) { return oyx::recip(x); }

// One task applied to num_re REs; complex values are interleaved re, im
int oyx_c_task(int m, int n, int qm, const int16_t* h, uint32_t s2, int num_re, const int16_t* y,
               int16_t* x_out, int8_t* llr_out, uint32_t* report_out, uint32_t* weight_out,
               uint32_t* mse_out, int32_t* exponent_out, int32_t* g_out, int32_t* flags_out) {
  oyx::Mat hm(m, std::vector<oyx::Cplx>(n));
  for (int row = 0; row < m; ++row) {
    for (int col = 0; col < n; ++col) {
      hm[row][col].re = h[2 * (row * n + col)];
      hm[row][col].im = h[2 * (row * n + col) + 1];
    }
  }
  const oyx::TaskOut task = oyx::run_task(m, n, qm, hm, s2);

  // Per-layer values
  for (int k = 0; k < n; ++k) {
    const oyx::LayerOut& layer = task.layers[k];
    report_out[k] = layer.report;
    weight_out[k] = layer.weight;
    mse_out[k] = layer.dead ? (1u << 24) : layer.mse;
    exponent_out[k] = layer.x;
    for (int row = 0; row < m; ++row) {
      g_out[2 * (k * m + row)] = static_cast<int32_t>(layer.g[row].re);
      g_out[2 * (k * m + row) + 1] = static_cast<int32_t>(layer.g[row].im);
    }
  }

  // REs
  int sat_count = 0;
  std::vector<oyx::Cplx> ym(m);
  for (int re = 0; re < num_re; ++re) {
    for (int row = 0; row < m; ++row) {
      ym[row].re = y[2 * (re * m + row)];
      ym[row].im = y[2 * (re * m + row) + 1];
    }
    for (int k = 0; k < n; ++k) {
      const oyx::Cplx x = oyx::equalize(m, task.layers[k], ym);
      x_out[2 * (re * n + k)] = static_cast<int16_t>(x.re);
      x_out[2 * (re * n + k) + 1] = static_cast<int16_t>(x.im);
      oyx::demap(qm, x, task.layers[k].wm, task.layers[k].we, llr_out + (re * n + k) * qm,
                 &sat_count);
    }
  }

  flags_out[0] = task.singular ? 1 : 0;
  flags_out[1] = task.aug.floored ? 1 : 0;
  flags_out[2] = sat_count;
  flags_out[3] = task.aug.v;
  return 0;
}

// One IRC PRB of one or two tasks; per-task arrays are task-major
int oyx_c_irc_prb(int m, int n, int qm, int tasks, const int32_t* r, const int16_t* h,
                  int num_re, const int16_t* y, int16_t* h_white_out, uint32_t* noise_out,
                  int32_t* k_out, int32_t* prb_out, int32_t* wx_out, int32_t* g_out,
                  int32_t* exponent_out, uint32_t* report_out, uint32_t* weight_out,
                  uint32_t* mse_out, int16_t* x_out, int8_t* llr_out, int32_t* flags_out) {
  if (m < 1 || m > oyx::kMaxAnt || n < 1 || n > std::min(m, oyx::kMaxLayers) || tasks < 1 ||
      tasks > 2) {
    return -1;
  }

  // Covariance lower triangle
  oyx::Mat rm(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
  for (int i = 0; i < m; ++i) {
    for (int j = 0; j <= i; ++j) {
      const int entry = i * (i + 1) / 2 + j;
      rm[i][j].re = r[2 * entry];
      rm[i][j].im = r[2 * entry + 1];
    }
  }
  const oyx::FactorOut factor = oyx::wht_factor(m, rm);
  prb_out[0] = factor.mode;
  prb_out[1] = factor.e;
  prb_out[2] = factor.floored ? 1 : 0;
  prb_out[3] = factor.wa;
  for (int i = 0; i < m; ++i) {
    for (int j = 0; j < m; ++j) {
      wx_out[2 * (i * m + j)] = static_cast<int32_t>(factor.wx[i][j].re);
      wx_out[2 * (i * m + j) + 1] = static_cast<int32_t>(factor.wx[i][j].im);
    }
  }

  for (int t = 0; t < tasks; ++t) {
    oyx::Mat hm(m, std::vector<oyx::Cplx>(n));
    for (int row = 0; row < m; ++row) {
      for (int col = 0; col < n; ++col) {
        const int index = (t * m + row) * n + col;
        hm[row][col].re = h[2 * index];
        hm[row][col].im = h[2 * index + 1];
      }
    }
    const oyx::IrcTaskOut irc = oyx::run_irc_task(m, n, qm, factor, hm);

    // Whitened channel and noise word
    for (int row = 0; row < m; ++row) {
      for (int col = 0; col < n; ++col) {
        const int index = (t * m + row) * n + col;
        h_white_out[2 * index] = static_cast<int16_t>(irc.whiten.h[row][col].re);
        h_white_out[2 * index + 1] = static_cast<int16_t>(irc.whiten.h[row][col].im);
      }
    }
    noise_out[t] = irc.whiten.noise;
    k_out[t] = irc.whiten.k;

    // Folded rows and per-layer values
    for (int k = 0; k < n; ++k) {
      const oyx::LayerOut& layer = irc.layers[k];
      report_out[t * n + k] = layer.report;
      weight_out[t * n + k] = layer.weight;
      mse_out[t * n + k] = layer.dead ? (1u << 24) : layer.mse;
      exponent_out[t * n + k] = layer.x;
      for (int row = 0; row < m; ++row) {
        const int index = (t * n + k) * m + row;
        g_out[2 * index] = static_cast<int32_t>(layer.g[row].re);
        g_out[2 * index + 1] = static_cast<int32_t>(layer.g[row].im);
      }
    }

    // REs
    int sat_count = 0;
    std::vector<oyx::Cplx> ym(m);
    for (int re = 0; re < num_re; ++re) {
      for (int row = 0; row < m; ++row) {
        const int index = (t * num_re + re) * m + row;
        ym[row].re = y[2 * index];
        ym[row].im = y[2 * index + 1];
      }
      for (int k = 0; k < n; ++k) {
        const oyx::LayerOut& layer = irc.layers[k];
        const oyx::Cplx x = oyx::equalize(m, layer, ym);
        const int index = (t * num_re + re) * n + k;
        x_out[2 * index] = static_cast<int16_t>(x.re);
        x_out[2 * index + 1] = static_cast<int16_t>(x.im);
        oyx::demap(qm, x, layer.wm, layer.we, llr_out + index * qm, &sat_count);
      }
    }

    flags_out[4 * t] = irc.task.singular ? 1 : 0;
    flags_out[4 * t + 1] = irc.task.aug.floored ? 1 : 0;
    flags_out[4 * t + 2] = sat_count;
    flags_out[4 * t + 3] = irc.task.aug.v;
  }
  return 0;
}

// Whole job on a flat memory window; record in the eight-word layout
int oyx_c_run_job(const uint32_t* desc, uint8_t* mem, uint32_t base, uint32_t size,
                  uint32_t* record) {
  FlatMem flat(mem, base, size);
  fill_record(oyx::run_job(desc, flat), record);
  return static_cast<int>(flat.outside);
}

int oyx_c_check_desc(const uint32_t* desc) { return oyx::check_desc(desc) ? 1 : 0; }

// Whole job of 16 to 20 descriptor words, with the dead-layer mask of each task if asked
int oyx_c_run_job_words(const uint32_t* desc, int words, uint8_t* mem, uint32_t base,
                        uint32_t size, uint32_t* record, uint8_t* dead_out, int dead_capacity) {
  return oyx_c_run_job_build(desc, words, 8, mem, base, size, record, dead_out, dead_capacity);
}

// The same on the build whose largest M is max_m, 8 or 16
int oyx_c_run_job_build(const uint32_t* desc, int words, int max_m, uint8_t* mem, uint32_t base,
                        uint32_t size, uint32_t* record, uint8_t* dead_out, int dead_capacity) {
  if (words < oyx::kDescWordsBase || words > oyx::kDescWords ||
      (max_m != 8 && max_m != oyx::kMaxAnt)) {
    return -1;
  }
  FlatMem flat(mem, base, size);
  oyx::JobTrace trace;
  fill_record(oyx::run_job(desc, words, flat, &trace, oyx::Config{max_m}), record);
  if (dead_out != nullptr) {
    const int count = std::min(dead_capacity, static_cast<int>(trace.dead.size()));
    std::copy(trace.dead.begin(), trace.dead.begin() + count, dead_out);
  }
  return static_cast<int>(flat.outside);
}

int oyx_c_check_desc_words(const uint32_t* desc, int words) {
  return oyx_c_check_desc_build(desc, words, 8);
}

int oyx_c_check_desc_build(const uint32_t* desc, int words, int max_m) {
  if (words < oyx::kDescWordsBase || words > oyx::kDescWords ||
      (max_m != 8 && max_m != oyx::kMaxAnt)) {
    return -1;
  }
  return oyx::check_desc(desc, words, oyx::Config{max_m}) ? 1 : 0;
}

// Mix one layer given as its row and the words dead, weight field and exponent
int oyx_c_mix(int m, int a, const int32_t* g0, const int32_t* layer0, const int32_t* g1,
              const int32_t* layer1, int32_t* g_out, int32_t* layer_out) {
  if (m < 1 || m > oyx::kMaxAnt || a < 0 || a > oyx::kWeightOne) {
    return -1;
  }
  const oyx::LayerOut mixed =
      oyx::mix_layer(m, stored_layer(m, g0, layer0), stored_layer(m, g1, layer1), a);
  put_row(m, mixed, g_out);
  layer_out[0] = mixed.dead ? 1 : 0;
  layer_out[1] = static_cast<int32_t>(mixed.weight);
  layer_out[2] = mixed.x;
  return 0;
}

// Run one PRB of an INTERP job, MMSE or IRC, from both occasions' H to every symbol's LLRs
int oyx_c_interp_prb(int m, int n, int qm, int irc, const int32_t* r, uint32_t s2,
                     const int16_t* h, int symbols, const int32_t* weights, int num_re,
                     const int16_t* y, int32_t* task_out, int32_t* task_g_out,
                     int32_t* symbol_out, int32_t* symbol_g_out, int16_t* x_out, int8_t* llr_out,
                     int32_t* flags_out) {
  if (m < 1 || m > oyx::kMaxAnt || n < 1 || n > std::min(m, oyx::kMaxLayers) || symbols < 1 ||
      symbols > oyx::kMaxSym || num_re < 0 || (qm != 2 && qm != 4 && qm != 6 && qm != 8)) {
    return -1;
  }
  for (int sym = 0; sym < symbols; ++sym) {
    if (weights[sym] < 0 || weights[sym] > oyx::kWeightOne) {
      return -1;
    }
  }

  // Factor the covariance of an IRC PRB
  oyx::FactorOut factor{};
  if (irc != 0) {
    oyx::Mat rm(m, std::vector<oyx::Cplx>(m, oyx::Cplx{0, 0}));
    for (int i = 0; i < m; ++i) {
      for (int j = 0; j <= i; ++j) {
        const int entry = i * (i + 1) / 2 + j;
        rm[i][j] = oyx::Cplx{r[2 * entry], r[2 * entry + 1]};
      }
    }
    factor = oyx::wht_factor(m, rm);
  }
  std::fill(flags_out, flags_out + 10, 0);
  flags_out[9] = irc != 0 ? static_cast<int32_t>(factor.mode) : -1;

  // Form both occasions
  std::vector<std::vector<oyx::LayerOut>> tasks;
  for (int t = 0; t < 2; ++t) {
    oyx::Mat hm(m, std::vector<oyx::Cplx>(n));
    for (int row = 0; row < m; ++row) {
      for (int col = 0; col < n; ++col) {
        const int index = (t * m + row) * n + col;
        hm[row][col] = oyx::Cplx{h[2 * index], h[2 * index + 1]};
      }
    }
    oyx::TaskOut task;
    int shift = 0;
    if (irc != 0) {
      oyx::IrcTaskOut folded = oyx::run_irc_task(m, n, qm, factor, hm);
      task = std::move(folded.task);
      task.layers = std::move(folded.layers);
      shift = folded.whiten.k;
    } else {
      task = oyx::run_task(m, n, qm, hm, s2);
    }
    for (int k = 0; k < n; ++k) {
      const oyx::LayerOut& layer = task.layers[k];
      int32_t* out = task_out + (t * n + k) * 5;
      out[0] = layer.dead ? 1 : 0;
      out[1] = static_cast<int32_t>(layer.report);
      out[2] = static_cast<int32_t>(layer.weight);
      out[3] = static_cast<int32_t>(layer.dead ? (1u << 24) : layer.mse);
      out[4] = layer.x;
      put_row(m, layer, task_g_out + (t * n + k) * m * 2);
    }
    flags_out[4 * t] = task.singular ? 1 : 0;
    flags_out[4 * t + 1] = task.aug.floored ? 1 : 0;
    flags_out[4 * t + 2] = task.aug.v;
    flags_out[4 * t + 3] = shift;
    tasks.push_back(std::move(task.layers));
  }

  // Mix and equalize every symbol
  int sat_count = 0;
  std::vector<oyx::Cplx> ym(m);
  for (int sym = 0; sym < symbols; ++sym) {
    const std::vector<oyx::LayerOut> layers = oyx::mix_layers(m, tasks[0], tasks[1], weights[sym]);
    for (int k = 0; k < n; ++k) {
      int32_t* out = symbol_out + (sym * n + k) * 3;
      out[0] = layers[k].dead ? 1 : 0;
      out[1] = static_cast<int32_t>(layers[k].weight);
      out[2] = layers[k].x;
      put_row(m, layers[k], symbol_g_out + (sym * n + k) * m * 2);
    }
    for (int re = 0; re < num_re; ++re) {
      for (int row = 0; row < m; ++row) {
        const int index = (sym * num_re + re) * m + row;
        ym[row] = oyx::Cplx{y[2 * index], y[2 * index + 1]};
      }
      for (int k = 0; k < n; ++k) {
        const oyx::Cplx x = oyx::equalize(m, layers[k], ym);
        const int index = (sym * num_re + re) * n + k;
        x_out[2 * index] = static_cast<int16_t>(x.re);
        x_out[2 * index + 1] = static_cast<int16_t>(x.im);
        oyx::demap(qm, x, layers[k].wm, layers[k].we, llr_out + index * qm, &sat_count);
      }
    }
  }
  flags_out[8] = sat_count;
  return 0;
}

// Range study
void oyx_c_range_start() {
  g_ranges.entries.clear();
  oyx::set_range_probe(&g_ranges);
}

void oyx_c_range_stop() { oyx::set_range_probe(nullptr); }

int oyx_c_range_count() {
  g_ranges.names.clear();
  for (const auto& entry : g_ranges.entries) {
    g_ranges.names.push_back(entry.first);
  }
  return static_cast<int>(g_ranges.names.size());
}

const char* oyx_c_range_name(int index) { return g_ranges.names.at(index).c_str(); }

void oyx_c_range_get(int index, int64_t* min, int64_t* max, uint64_t* min_nonzero,
                     uint64_t* count) {
  const Range& range = g_ranges.entries.at(g_ranges.names.at(index));
  *min = range.min;
  *max = range.max;
  *min_nonzero = range.min_nonzero;
  *count = range.count;
}
}
