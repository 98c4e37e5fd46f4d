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
  if (m < 1 || m > oyx::kMaxAnt || n < 1 || n > m || tasks < 1 || tasks > 2) {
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
  const oyx::Record rec = oyx::run_job(desc, flat);
  std::fill(record, record + 8, 0u);
  record[0] = rec.tag | (static_cast<uint32_t>(rec.status) << 16);
  record[1] = rec.fail_addr;
  record[2] = rec.re_count;
  record[3] = rec.sat_count;
  record[4] = rec.singular_count | (static_cast<uint32_t>(rec.floored_count) << 16);
  record[6] = rec.irc_floored_count | (static_cast<uint32_t>(rec.irc_diag_count) << 16);
  return static_cast<int>(flat.outside);
}

int oyx_c_check_desc(const uint32_t* desc) { return oyx::check_desc(desc) ? 1 : 0; }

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
