// Behavioural stand-in for the block, built from the model

#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <map>
#include <set>

#include "log.h"
#include "oyx_model.h"
#include "oyx_regs.h"
#include "pins.h"
#include "stimulus.h"

namespace tb {

namespace {

constexpr int kMaxBurstBeats = 16;
constexpr int kQueueEntriesForModel = 16;
constexpr int kCopyCycles = kDescWords / 2;
constexpr uint32_t kBeatMask = ~static_cast<uint32_t>(kBeatBytes - 1);

// Window word at an APB offset, or -1; words 16 to 19 sit above DESC_PUSH
int window_word(uint16_t addr) {
  const int offset = addr & 0xFFC;
  if (offset >= 0x040 && offset <= 0x07C) {
    return (offset - 0x040) / 4;
  }
  if (offset >= 0x090 && offset <= 0x09C) {
    return 16 + (offset - 0x090) / 4;
  }
  return -1;
}

struct Burst {
  uint8_t id = 0;
  uint32_t addr = 0;
  int beats = 0;
  std::vector<std::array<uint8_t, kBeatBytes>> data;
  std::vector<uint32_t> strb;
  int received = 0;
};

struct WriteBeat {
  std::array<uint8_t, kBeatBytes> data{};
  uint32_t strb = 0;
};

// Group ascending beat addresses into INCR bursts
std::vector<Burst> make_bursts(const std::vector<uint32_t>& beats, uint8_t id, bool split_4k) {
  std::vector<Burst> bursts;
  for (const uint32_t addr : beats) {
    const bool extend = !bursts.empty() && bursts.back().addr +
                                                   static_cast<uint32_t>(bursts.back().beats) *
                                                       kBeatBytes ==
                                               addr &&
                        bursts.back().beats < kMaxBurstBeats &&
                        (!split_4k || addr % kPageBytes != 0);
    if (extend) {
      ++bursts.back().beats;
    } else {
      Burst burst;
      burst.id = id;
      burst.addr = addr;
      burst.beats = 1;
      bursts.push_back(burst);
    }
  }
  return bursts;
}

// Model memory backed by the beats the stand-in fetched over the bus
class FetchedMemory : public oyx::MemIf {
 public:
  FetchedMemory(const std::map<uint32_t, std::array<uint8_t, kBeatBytes>>& fetched,
                std::map<uint32_t, WriteBeat>& writes, bool& miss)
      : fetched_(fetched), writes_(writes), miss_(miss) {}

  uint8_t read8(uint32_t a) override {
    const auto it = fetched_.find(a & kBeatMask);
    if (it == fetched_.end()) {
      miss_ = true;
      return 0;
    }
    return it->second[a % kBeatBytes];
  }

  void write8(uint32_t a, uint8_t v) override {
    WriteBeat& beat = writes_[a & kBeatMask];
    beat.data[a % kBeatBytes] = v;
    beat.strb |= 1u << (a % kBeatBytes);
  }

 private:
  const std::map<uint32_t, std::array<uint8_t, kBeatBytes>>& fetched_;
  std::map<uint32_t, WriteBeat>& writes_;
  bool& miss_;
};

class ModelDut : public Dut {
 public:
  explicit ModelDut(const DutOptions& options) : fault_(options.fault) {
    read_limit_ = fault_ == "read_limit" ? 9 : 8;
    reset_all();
  }

  void drive(Pins& p) override;
  void clock(Pins& p) override;
  bool failed(std::string* why) override {
    if (error_.empty()) {
      return false;
    }
    *why = error_;
    return true;
  }
  void enable_assertions(bool) override {}
  const char* kind() const override { return "model"; }

 private:
  enum class Phase { kIdle, kRead, kWrite, kPost };

  bool in_reset() const { return !sync2_; }
  int entries() const {
    return static_cast<int>(queue_.size() + flushed_.size() + records_.size()) +
           (phase_ != Phase::kIdle ? 1 : 0);
  }
  void reset_all();
  uint32_t reg_read(uint16_t addr) const;
  bool apb_error(uint16_t addr, bool write, uint8_t strb) const;
  bool apb_wait(uint16_t addr, bool write, uint8_t strb) const;
  void apb_write(uint16_t addr, uint32_t data);
  void flush_queue();
  void post(uint8_t status, const oyx::Record& record);
  void start_job();
  void compute();
  void step_job();

  std::string fault_;
  std::string error_;
  int read_limit_ = 8;
  uint64_t now_ = 0;

  // Reset synchronizer
  bool sync1_ = false;
  bool sync2_ = false;
  // The pending APB access was selected in reset
  bool stale_access_ = false;
  // Clock edges since the internal reset ended, up to 2
  int cycles_active_ = 0;

  // Registers and queues
  bool enable_ = false;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  bool irq_q_ = false;
  uint32_t perf_cycles_ = 0;
  uint32_t perf_qr_ = 0;
  uint32_t perf_eq_ = 0;
  bool perf_clear_ = false;
  uint32_t prdata_q_ = 0;
  int copy_age_ = kCopyCycles;
  uint32_t window_[kDescWords] = {};
  std::deque<std::array<uint32_t, kDescWords>> queue_;
  std::deque<std::array<uint32_t, 8>> records_;
  std::deque<std::array<uint32_t, kDescWords>> flushed_;

  // Job in flight
  Phase phase_ = Phase::kIdle;
  std::array<uint32_t, kDescWords> desc_{};
  uint64_t start_cycle_ = 0;
  bool read_error_ = false;
  bool write_error_ = false;
  uint32_t fail_addr_ = 0;
  oyx::Record record_{};

  // Read side
  std::deque<Burst> ar_todo_;
  std::deque<Burst> rd_issued_[2];
  int rd_out_ = 0;
  std::map<uint32_t, std::array<uint8_t, kBeatBytes>> fetched_;
  bool ar_valid_ = false;
  bool ar_waited_ = false;

  // Write side
  std::deque<Burst> aw_todo_;
  std::deque<Burst> w_todo_;
  int w_beat_ = 0;
  int wr_out_ = 0;
  std::deque<uint32_t> b_addrs_;
  int bursts_sent_ = 0;

  // Abort and soft reset
  uint8_t kill_status_ = 0;
  bool soft_reset_ = false;
  bool aw_valid_ = false;
  bool w_valid_ = false;
};

void ModelDut::reset_all() {
  sync1_ = false;
  sync2_ = false;
  cycles_active_ = 0;
  enable_ = false;
  irq_status_ = 0;
  irq_enable_ = 0;
  irq_q_ = false;
  perf_cycles_ = 0;
  perf_qr_ = 0;
  perf_eq_ = 0;
  prdata_q_ = 0;
  copy_age_ = kCopyCycles;
  queue_.clear();
  flushed_.clear();
  records_.clear();
  phase_ = Phase::kIdle;
  ar_todo_.clear();
  rd_issued_[0].clear();
  rd_issued_[1].clear();
  rd_out_ = 0;
  fetched_.clear();
  aw_todo_.clear();
  w_todo_.clear();
  w_beat_ = 0;
  wr_out_ = 0;
  b_addrs_.clear();
  kill_status_ = 0;
  soft_reset_ = false;
  ar_valid_ = false;
  ar_waited_ = false;
  aw_valid_ = false;
  w_valid_ = false;
}

uint32_t ModelDut::reg_read(uint16_t addr) const {
  const uint16_t word = addr & 0xFFC;
  const uint32_t jobs = phase_ != Phase::kIdle ? 1 : 0;
  switch (word) {
    case 0x000:
      return 0x4F59584D;
    case 0x004:
      return OYX_VERSION_VALUE;
    case 0x01C:
      return (static_cast<uint32_t>(kBuildMaxM) << OYX_CONFIG_MAX_M_SHIFT) |
             (8u << OYX_CONFIG_MAX_N_SHIFT);
    case 0x008:
      return enable_ ? 1 : 0;
    case 0x00C:
      return jobs | (soft_reset_ ? 2u : 0u) | (static_cast<uint32_t>(queue_.size()) << 8) |
             (jobs << 16) |
             (static_cast<uint32_t>(records_.size()) << 24);
    case 0x010:
      return irq_status_;
    case 0x014:
      return irq_enable_;
    case 0x018:
      return static_cast<uint32_t>(entries());
    case 0x020:
      return perf_cycles_;
    case 0x024:
      return perf_qr_;
    case 0x028:
      return perf_eq_;
    default:
      break;
  }
  if (word >= 0x0C0 && word <= 0x0DC && !records_.empty()) {
    return records_.front()[(word - 0x0C0) / 4];
  }
  return 0;
}

bool ModelDut::apb_error(uint16_t addr, bool write, uint8_t strb) const {
  const uint16_t word = addr & 0xFFC;
  const bool mapped = word <= 0x028 || (word >= 0x040 && word <= 0x080) ||
                      window_word(addr) >= 0 || (word >= 0x0C0 && word <= 0x0E0);
  if (!mapped || (write && (strb & 0xF) != 0xF)) {
    return true;
  }
  if (write && word == 0x080) {
    return entries() >= kQueueEntriesForModel || soft_reset_;
  }
  if (write && word == 0x0E0) {
    return records_.empty();
  }
  return false;
}

// A window write waits for the copy of its word and a push for the whole copy. The copy
// takes two words in each of the 10 cycles after the push.
bool ModelDut::apb_wait(uint16_t addr, bool write, uint8_t strb) const {
  const uint16_t word = addr & 0xFFC;
  if (!write || apb_error(addr, write, strb)) {
    return false;
  }
  const int desc = window_word(addr);
  if (desc >= 0) {
    return queue_.size() < kQueueEntriesForModel && copy_age_ < desc / 2;
  }
  return word == 0x080 && copy_age_ < kCopyCycles - 1;
}

void ModelDut::flush_queue() {
  while (!queue_.empty()) {
    flushed_.push_back(queue_.front());
    queue_.pop_front();
  }
}

void ModelDut::apb_write(uint16_t addr, uint32_t data) {
  const uint16_t word = addr & 0xFFC;
  if (word == 0x008) {
    enable_ = (data & 1) != 0;
    if ((data & 0x2) && phase_ != Phase::kIdle && kill_status_ == 0) {
      kill_status_ = oyx::kStatusAborted;
    }
    if (data & 0x4) {
      flush_queue();
    }
    if (data & 0x8) {
      if (phase_ != Phase::kIdle && kill_status_ == 0) {
        kill_status_ = oyx::kStatusSoftReset;
      }
      flush_queue();
      soft_reset_ = true;
    }
    if (data & 0x10) {
      perf_clear_ = true;
    }
  } else if (word == 0x010) {
    irq_status_ &= ~data;
  } else if (word == 0x014) {
    irq_enable_ = data & 0xF;
  } else if (window_word(addr) >= 0) {
    if (queue_.size() < kQueueEntriesForModel) {
      window_[window_word(addr)] = data;
    }
  } else if (word == 0x080) {
    std::array<uint32_t, kDescWords> entry;
    std::copy(window_, window_ + kDescWords, entry.begin());
    queue_.push_back(entry);
    copy_age_ = 0;
  } else if (word == 0x0E0) {
    records_.pop_front();
  }
}

void ModelDut::post(uint8_t status, const oyx::Record& record) {
  std::array<uint32_t, 8> words{};
  words[0] = record.tag | (static_cast<uint32_t>(status) << 16);
  if (status == oyx::kStatusOk || status == oyx::kStatusAxiReadError ||
      status == oyx::kStatusAxiWriteError) {
    words[1] = record.fail_addr;
  }
  if (status == oyx::kStatusOk) {
    words[2] = record.re_count;
    words[3] = record.sat_count + (fault_ == "bad_record" ? 1 : 0);
    words[4] = record.singular_count | (static_cast<uint32_t>(record.floored_count) << 16);
    words[5] = static_cast<uint32_t>(now_ - start_cycle_);
    words[6] = record.irc_floored_count | (static_cast<uint32_t>(record.irc_diag_count) << 16);
  }
  records_.push_back(words);
  const bool irq_requested = ((desc_[0] >> 16) & 1) != 0 && status == oyx::kStatusOk;
  if (irq_requested || status != oyx::kStatusOk) {
    irq_status_ |= 0x1;
  }
  if (status != oyx::kStatusOk) {
    irq_status_ |= 0x2;
  }
}

void ModelDut::start_job() {
  std::copy(queue_.front().begin(), queue_.front().end(), desc_.begin());
  queue_.pop_front();
  start_cycle_ = now_;
  kill_status_ = 0;
  read_error_ = false;
  write_error_ = false;
  fail_addr_ = 0;
  fetched_.clear();

  // Start from an empty record, so a job killed before it runs posts its own tag
  record_ = oyx::Record{};
  record_.tag = static_cast<uint16_t>(desc_[0] & 0xFFFF);
  if (!oyx::check_desc(desc_.data(), kDescWords, build_config())) {
    oyx::Record record{};
    record.tag = static_cast<uint16_t>(desc_[0] & 0xFFFF);
    phase_ = Phase::kPost;
    record_ = record;
    record_.status = oyx::kStatusInvalidDescriptor;
    return;
  }

  // Fetch every input beat, H and noise on ARID 0 and IQ on ARID 1
  const JobSpec spec = decode_words(desc_.data());
  std::set<uint32_t> beats[2];
  input_beats(spec, [&](uint8_t id, uint32_t addr, int) { beats[id].insert(addr & kBeatMask); });
  if (fault_ == "extra_read") {
    beats[0].insert((spec.h_base & kBeatMask) - 64 * kBeatBytes);
  }
  const bool split_4k = fault_ != "cross_4k";
  for (uint8_t id = 0; id < 2; ++id) {
    const std::vector<uint32_t> sorted(beats[id].begin(), beats[id].end());
    for (Burst& burst : make_bursts(sorted, id, split_4k)) {
      ar_todo_.push_back(burst);
    }
  }
  phase_ = Phase::kRead;
}

void ModelDut::compute() {
  bool miss = false;
  std::map<uint32_t, WriteBeat> writes;
  FetchedMemory view(fetched_, writes, miss);
  record_ = oyx::run_job(desc_.data(), kDescWords, view, nullptr, build_config());
  if (miss) {
    error_ = "model stand-in read a byte that it never fetched";
    return;
  }
  if (read_error_) {
    record_.status = oyx::kStatusAxiReadError;
    record_.fail_addr = fail_addr_;
    phase_ = Phase::kPost;
    return;
  }
  if (fault_ == "wrong_llr" && !writes.empty()) {
    WriteBeat& beat = writes.rbegin()->second;
    for (int byte = 0; byte < kBeatBytes; ++byte) {
      if ((beat.strb >> byte) & 1u) {
        beat.data[byte] ^= 1;
        break;
      }
    }
  }
  if (fault_ == "stray_write" && !writes.empty()) {
    WriteBeat& beat = writes[(writes.begin()->first - kPageBytes) & kBeatMask];
    beat.strb |= 1;
  }

  std::vector<uint32_t> addrs;
  for (const auto& entry : writes) {
    addrs.push_back(entry.first);
  }
  std::vector<Burst> bursts = make_bursts(addrs, 0, fault_ != "cross_4k");
  if (fault_ == "skip_write" && !bursts.empty()) {
    bursts.pop_back();
  }
  for (Burst& burst : bursts) {
    for (int beat = 0; beat < burst.beats; ++beat) {
      const WriteBeat& data = writes[burst.addr + static_cast<uint32_t>(beat) * kBeatBytes];
      burst.data.push_back(data.data);
      burst.strb.push_back(data.strb);
    }
    aw_todo_.push_back(burst);
  }
  if (fault_ == "double_write" && !aw_todo_.empty()) {
    const Burst again = aw_todo_.front();
    aw_todo_.push_back(again);
  }
  bursts_sent_ = 0;
  phase_ = Phase::kWrite;
}

void ModelDut::step_job() {
  // A killed job issues no new read and posts once its bursts have drained.
  // Keep an AR that is waiting for ARREADY until its handshake, because AXI
  // forbids withdrawing it. The stand-in forms every write block at once, and
  // a formed block of a killed job is written in full, so no burst is dropped.
  if (kill_status_ != 0 && phase_ != Phase::kIdle) {
    ar_todo_.resize(ar_waited_ && !ar_todo_.empty() ? 1 : 0);
    if (ar_todo_.empty() && rd_out_ == 0 && aw_todo_.empty() && w_todo_.empty() &&
        wr_out_ == 0) {
      record_.status = kill_status_;
      record_.fail_addr = 0;
      kill_status_ = 0;
      phase_ = Phase::kPost;
    } else {
      return;
    }
  }
  // A read error stops the reads of the job as a kill does. The stand-in forms
  // no block before its reads are done, so the job then posts without writing.
  if (read_error_ && phase_ == Phase::kRead) {
    ar_todo_.resize(ar_waited_ && !ar_todo_.empty() ? 1 : 0);
    if (ar_todo_.empty() && rd_out_ == 0) {
      record_.status = oyx::kStatusAxiReadError;
      record_.fail_addr = fail_addr_;
      phase_ = Phase::kPost;
    }
    return;
  }

  // Flushed descriptors complete behind the started job
  if (phase_ == Phase::kIdle && !flushed_.empty()) {
    while (!flushed_.empty()) {
      oyx::Record record{};
      record.tag = static_cast<uint16_t>(flushed_.front()[0] & 0xFFFF);
      flushed_.pop_front();
      post(oyx::kStatusFlushed, record);
    }
    return;
  }
  if (soft_reset_ && phase_ == Phase::kIdle && queue_.empty()) {
    soft_reset_ = false;
    irq_status_ |= 0x8;
    return;
  }
  switch (phase_) {
    case Phase::kIdle:
      if (enable_ && !queue_.empty() && !soft_reset_) {
        start_job();
      }
      break;
    case Phase::kRead:
      if (ar_todo_.empty() && rd_out_ == 0) {
        compute();
      }
      break;
    case Phase::kWrite:
      if (aw_todo_.empty() && w_todo_.empty() && (wr_out_ == 0 || fault_ == "early_record")) {
        if (write_error_) {
          record_.status = oyx::kStatusAxiWriteError;
          record_.fail_addr = fail_addr_;
        }
        phase_ = Phase::kPost;
      }
      break;
    case Phase::kPost:
      if (fault_ != "hang") {
        post(record_.status, record_);
        phase_ = Phase::kIdle;
      }
      break;
  }
}

void ModelDut::drive(Pins& p) {
  if (!p.rst_n) {
    reset_all();
  }
  const bool active = !in_reset();
  const bool access = active && p.psel && p.penable;
  const bool stale = access && stale_access_;
  const bool wait = access && (stale ? cycles_active_ == 0 : apb_wait(p.paddr, p.pwrite, p.pstrb));
  p.pready = active && !wait ? 1 : 0;
  p.prdata = access && !stale && !p.pwrite ? prdata_q_ : 0;
  p.pslverr = access && !wait && (stale || apb_error(p.paddr, p.pwrite, p.pstrb)) ? 1 : 0;

  // Read address
  ar_valid_ = active && phase_ == Phase::kRead && !ar_todo_.empty() && rd_out_ < read_limit_;
  p.arvalid = ar_valid_ ? 1 : 0;
  if (ar_valid_) {
    const Burst& burst = ar_todo_.front();
    p.arid = burst.id;
    p.araddr = burst.addr ^ (fault_ == "unstable" && ar_waited_ ? kBeatBytes : 0);
    p.arlen = static_cast<uint8_t>(burst.beats - 1);
  }
  p.arsize = 5;
  p.arburst = 1;
  p.arlock = 0;
  p.arcache = 3;
  p.arprot = 0;
  p.arqos = 0;

  // Write address and data
  aw_valid_ = active && !aw_todo_.empty() && wr_out_ < 8;
  p.awvalid = aw_valid_ ? 1 : 0;
  if (aw_valid_) {
    p.awid = 0;
    p.awaddr = aw_todo_.front().addr;
    p.awlen = static_cast<uint8_t>(aw_todo_.front().beats - 1);
  }
  p.awsize = 5;
  p.awburst = 1;
  p.awlock = 0;
  p.awcache = 3;
  p.awprot = 0;
  p.awqos = 0;
  w_valid_ = active && !w_todo_.empty();
  p.wvalid = w_valid_ ? 1 : 0;
  if (w_valid_) {
    const Burst& burst = w_todo_.front();
    std::memcpy(p.wdata, burst.data[w_beat_].data(), kBeatBytes);
    p.wstrb = burst.strb[w_beat_];
    const bool last = w_beat_ == burst.beats - 1;
    p.wlast = last && !(fault_ == "wlast" && bursts_sent_ == 0) ? 1 : 0;
  }
  p.rready = active ? 1 : 0;
  p.bready = active ? 1 : 0;
  p.irq = irq_q_ ? 1 : 0;
}

void ModelDut::clock(Pins& p) {
  ++now_;
  if (!p.rst_n) {
    reset_all();
    stale_access_ = p.psel ? true : stale_access_;
    return;
  }
  const bool was_in_reset = in_reset();
  sync2_ = sync1_;
  sync1_ = true;
  if (was_in_reset) {
    stale_access_ = p.psel ? true : stale_access_;
    return;
  }

  const bool irq_next = (irq_status_ & irq_enable_) != 0;
  perf_clear_ = false;

  // Read data of the setup cycle
  if (p.psel && !p.penable) {
    prdata_q_ = reg_read(p.paddr);
  }

  // Register access; one selected in reset completes in the second cycle with no effect
  const bool stale = stale_access_ && p.psel && p.penable;
  const bool stale_done = stale && cycles_active_ > 0;
  stale_access_ = stale_access_ && !stale_done && !(p.psel && !p.penable);
  cycles_active_ = std::min(cycles_active_ + 1, 2);
  const bool access = !stale && p.psel && p.penable && !apb_wait(p.paddr, p.pwrite, p.pstrb);
  const bool full_write = p.pwrite && (p.pstrb & 0xF) == 0xF;
  copy_age_ = std::min(copy_age_ + 1, kCopyCycles);
  if (access && !apb_error(p.paddr, p.pwrite, p.pstrb) && p.pwrite) {
    apb_write(p.paddr, p.pwdata);
  } else if (access && full_write && (p.paddr & 0xFFC) == 0x080) {
    irq_status_ |= 0x4;
  }

  // Read channels
  if (ar_valid_ && p.arready) {
    rd_issued_[ar_todo_.front().id & 1].push_back(ar_todo_.front());
    ar_todo_.pop_front();
    ++rd_out_;
    ar_waited_ = false;
  } else {
    ar_waited_ = ar_valid_;
  }
  if (p.rvalid) {
    std::deque<Burst>& issued = rd_issued_[p.rid & 1];
    if (issued.empty()) {
      error_ = fmt("R beat with ID %u and no burst outstanding", p.rid);
      return;
    }
    Burst& burst = issued.front();
    const uint32_t addr = burst.addr + static_cast<uint32_t>(burst.received) * kBeatBytes;
    std::memcpy(fetched_[addr].data(), p.rdata, kBeatBytes);
    if (p.rresp != 0 && !read_error_) {
      read_error_ = true;
      fail_addr_ = burst.addr;
    }
    ++burst.received;
    if ((burst.received == burst.beats) != (p.rlast != 0)) {
      error_ = fmt("RLAST %u on beat %d of %d", p.rlast, burst.received, burst.beats);
    }
    if (burst.received == burst.beats) {
      issued.pop_front();
      --rd_out_;
    }
  }

  // Write channels
  if (aw_valid_ && p.awready) {
    w_todo_.push_back(aw_todo_.front());
    b_addrs_.push_back(aw_todo_.front().addr);
    aw_todo_.pop_front();
    ++wr_out_;
  }
  if (w_valid_ && p.wready) {
    ++w_beat_;
    if (w_beat_ == w_todo_.front().beats) {
      w_todo_.pop_front();
      w_beat_ = 0;
      ++bursts_sent_;
    }
  }
  if (p.bvalid) {
    --wr_out_;
    if (p.bresp != 0 && !write_error_) {
      write_error_ = true;
      fail_addr_ = b_addrs_.empty() ? 0 : b_addrs_.front();
    }
    if (!b_addrs_.empty()) {
      b_addrs_.pop_front();
    }
  }

  // Count the cycle that ends here, before the job steps
  const Phase counted = phase_;
  step_job();
  if (!perf_clear_) {
    perf_cycles_ += counted != Phase::kIdle ? 1 : 0;
    perf_qr_ += counted == Phase::kRead ? 1 : 0;
    perf_eq_ += counted == Phase::kWrite ? 1 : 0;
  } else {
    perf_cycles_ = 0;
    perf_qr_ = 0;
    perf_eq_ = 0;
  }
  irq_q_ = irq_next;
}

}  // namespace

std::unique_ptr<Dut> make_dut(const DutOptions& options) {
  return std::make_unique<ModelDut>(options);
}

}  // namespace tb
