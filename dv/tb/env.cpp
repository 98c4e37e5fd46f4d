// Top-level test environment and scoreboard

#include "env.h"

#include <algorithm>

namespace tb {

namespace {

// Model view of memory: inputs come from the shared image, outputs are collected
class ModelMemory : public oyx::MemIf {
 public:
  ModelMemory(const Memory& memory, std::vector<std::pair<uint32_t, uint8_t>>& out)
      : memory_(memory), out_(out) {}
  uint8_t read8(uint32_t a) override { return memory_.read8(a); }
  void write8(uint32_t a, uint8_t v) override { out_.emplace_back(a, v); }

 private:
  const Memory& memory_;
  std::vector<std::pair<uint32_t, uint8_t>>& out_;
};

}  // namespace

Env::Env(const EnvOptions& options)
    : rng(options.seed),
      bus_rng(options.seed ^ 0x5A5A5A5A5A5A5A5Aull),
      axi(memory, bus_rng, log),
      apb(bus_rng, log),
      options_(options),
      written_([](uint32_t) { return static_cast<uint8_t>(0); }) {
  dut_ = make_dut(options.dut);
  apb.wait_bound = [](bool write, uint16_t addr) {
    const bool window = desc_word(addr) >= 0;
    return write && (window || (addr & 0xFFC) == kRegDescPush) ? kPushCopyWaits : 0;
  };
  strict_levels = options.strict_levels;
  next_tag_ = static_cast<uint16_t>(rng.below(0x10000));
  axi.on_commit = [this](uint32_t addr, uint8_t) {
    uint8_t& count = written_.at(addr);
    if (count < 255) {
      ++count;
    }
  };
  axi.claim_read = [this](uint8_t id, uint32_t addr, int len, uint64_t valid_cycle,
                          uint64_t cycle) { return claim_read(id, addr, len, valid_cycle, cycle); };
  axi.on_read_error = [this](int owner, uint64_t cycle) {
    if (owner >= 0 && jobs[owner].error_cycle == UINT64_MAX) {
      jobs[owner].error_cycle = cycle;
    }
  };
  axi.on_burst_done = [this](const WrittenBurst& burst) { burst_done(burst); };
}

void Env::tick() {
  pins.rst_n = rst_n_ ? 1 : 0;
  apb.drive(pins);
  axi.drive(pins, cycle_);
  dut_->drive(pins);

  const bool resetting = in_reset();
  if (cycle_ < options_.print_pins) {
    log.info(fmt("pins: rst_n %u in_reset %d psel %u penable %u pready %u pslverr %u arvalid %u "
                 "rready %u awvalid %u wvalid %u bready %u irq %u",
                 pins.rst_n, resetting ? 1 : 0, pins.psel, pins.penable, pins.pready, pins.pslverr,
                 pins.arvalid, pins.rready, pins.awvalid, pins.wvalid, pins.bready, pins.irq));
  }
  apb.sample(pins, resetting);
  axi.sample(pins, cycle_, resetting);
  if (resetting && pins.irq) {
    log.error("irq_o high in reset");
  }
  const bool irq_rose = pins.irq && !irq_last_;
  irq_last_ = pins.irq;

  dut_->clock(pins);
  if (rst_n_ && edges_since_release_ < 2) {
    ++edges_since_release_;
  }
  ++cycle_;
  log.set_cycle(cycle_);

  std::string why;
  if (dut_->failed(&why)) {
    log.error(why);
    throw TestAbort();
  }
  if (irq_rose && on_irq_rise) {
    on_irq_rise();
  }
  if (cycle_ >= options_.cycle_limit) {
    log.error(fmt("watchdog: test ran past its limit of %llu cycles",
                  static_cast<unsigned long long>(options_.cycle_limit)));
    throw TestAbort();
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    tick();
  }
}

void Env::set_reset(bool asserted, bool keep_access) {
  rst_n_ = !asserted;
  if (asserted) {
    edges_since_release_ = 0;
    axi.reset();
    if (!keep_access) {
      apb.abandon();
    }
  }
}

void Env::reset(int cycles) {
  // Power up: flops start random and an edge-driven simulation only resets
  // them at a clock edge, so the first edges run unchecked with assertions off
  if (!powered_) {
    powered_ = true;
    dut_->enable_assertions(false);
    pins.rst_n = 1;
    dut_->drive(pins);
    pins.rst_n = 0;
    for (int edge = 0; edge < 2; ++edge) {
      apb.drive(pins);
      axi.drive(pins, cycle_);
      dut_->drive(pins);
      dut_->clock(pins);
      ++cycle_;
    }
    log.set_cycle(cycle_);
    dut_->enable_assertions(true);
  }
  set_reset(true);
  run(static_cast<uint64_t>(cycles));
  set_reset(false);
  while (in_reset()) {
    tick();
  }
  forget_pending();
}

uint32_t Env::read(uint16_t addr, bool* slverr) {
  apb.start(false, addr, 0);
  int guard = 0;
  while (apb.busy()) {
    tick();
    if (++guard > 64) {
      log.error(fmt("APB read 0x%03x never completed", addr));
      throw TestAbort();
    }
  }
  if (slverr != nullptr) {
    *slverr = apb.slverr();
  } else if (apb.slverr()) {
    log.error(fmt("unexpected PSLVERR on read 0x%03x", addr));
  }
  return apb.rdata();
}

void Env::write(uint16_t addr, uint32_t data, bool* slverr, uint8_t strb) {
  apb.start(true, addr, data, strb);
  int guard = 0;
  while (apb.busy()) {
    tick();
    if (++guard > 64) {
      log.error(fmt("APB write 0x%03x never completed", addr));
      throw TestAbort();
    }
  }
  if (slverr != nullptr) {
    *slverr = apb.slverr();
  } else if (apb.slverr()) {
    log.error(fmt("unexpected PSLVERR on write 0x%03x data 0x%08x strobes 0x%x", addr, data,
                  strb));
  }

  // Keep the access cycle of every ABORT and SOFT_RESET for the read check of killed jobs
  if ((addr & 0xFFC) == kRegCtrl && strb == 0xF && !apb.slverr() &&
      (data & (kCtrlAbort | kCtrlSoftReset)) != 0) {
    kill_writes_.emplace_back(cycle_ - 1, data);
  }
}

void Env::expect_reg(uint16_t addr, uint32_t expected, const std::string& what, uint32_t mask) {
  const uint32_t value = read(addr);
  if ((value & mask) != (expected & mask)) {
    log.error(fmt("%s: register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)", what.c_str(),
                  addr, value, expected, mask));
  }
}

int Env::add_job(JobSpec spec, bool write_inputs) {
  if (spec.tag == 0) {
    spec.tag = ++next_tag_;
    if (spec.tag == 0) {
      spec.tag = ++next_tag_;
    }
  }
  Job job;
  job.spec = spec;
  encode(spec, job.words);
  job.valid = oyx::check_desc(job.words, kDescWords, build_config());
  if (job.valid && write_inputs) {
    job.truth = estimate(memory, spec, rng);
  }
  ModelMemory view(memory, job.bytes);
  job.expected = oyx::run_job(job.words, kDescWords, view, nullptr, build_config());
  job.expected_status = job.expected.status;

  // Keep the last value of every byte, sorted by address
  std::stable_sort(job.bytes.begin(), job.bytes.end(),
                   [](const auto& a, const auto& b) { return a.first < b.first; });
  std::vector<std::pair<uint32_t, uint8_t>> unique;
  unique.reserve(job.bytes.size());
  for (const auto& entry : job.bytes) {
    if (!unique.empty() && unique.back().first == entry.first) {
      unique.back().second = entry.second;
    } else {
      unique.push_back(entry);
    }
  }
  job.bytes.swap(unique);

  // Index the job's input beats and output bytes
  auto items = std::make_unique<Items>();
  if (job.valid) {
    input_beats(spec, [&items](uint8_t id, uint32_t addr, int prb) {
      auto entry = items->beats[id & 1].emplace(addr / kBeatBytes, prb);
      if (prb < entry.first->second) {
        entry.first->second = prb;
      }
    });
    for (const auto& entry : job.bytes) {
      items->bytes.at(entry.first) = 1;
    }
  }
  items_.push_back(std::move(items));
  jobs.push_back(std::move(job));
  return static_cast<int>(jobs.size()) - 1;
}

bool Env::push(int index, bool expect_accept, bool write_window) {
  Job& job = jobs[index];

  // Write the window in a random order
  int order[kDescWords];
  for (int word = 0; word < kDescWords; ++word) {
    order[word] = word;
  }
  for (int word = kDescWords - 1; word > 0; --word) {
    std::swap(order[word], order[rng.below(word + 1)]);
  }
  for (int word = 0; write_window && word < kDescWords; ++word) {
    write(desc_reg(order[word]), job.words[order[word]]);
  }
  bool refused = false;
  write(kRegDescPush, rng.u32(), &refused);
  if (refused == expect_accept) {
    log.error(fmt("push of job %s was %s", job.spec.describe().c_str(),
                  refused ? "refused" : "accepted, expected a refusal"));
  }
  if (!refused) {
    job.pushed = true;
    job.push_cycle = cycle_;
    order_.push_back(index);
  }
  return !refused;
}

void Env::accepted(int index) {
  Job& job = jobs[index];
  job.pushed = true;
  job.push_cycle = cycle_;
  order_.push_back(index);
}

void Env::popped(const uint32_t words[8]) {
  if (order_.empty()) {
    log.error("a record was popped with no record due");
    throw TestAbort();
  }
  Job& job = jobs[order_.front()];
  std::copy(words, words + 8, job.record);
  job.popped = true;
  job.pop_cycle = cycle_;
  job.done_cycle = std::min(job.done_cycle, cycle_);
  compare_record(job, words);
  order_.pop_front();
  if (visible_ > 0) {
    --visible_;
  }
  log.info(fmt("record tag %u status %u cycles %u (%s), popped by the test", words[0] & 0xFFFF,
               (words[0] >> 16) & 0xF, words[5], job.spec.describe().c_str()));
}

int Env::check_job_memory(int index, const std::string& when) {
  const Job& job = jobs[index];
  int mismatches = 0;
  for (const auto& entry : job.bytes) {
    const uint8_t value = memory.read8(entry.first);
    if (value != entry.second) {
      if (mismatches < 5) {
        log.error(fmt("%s: job tag %u byte 0x%08x (%s) is 0x%02x, expected 0x%02x", when.c_str(),
                      job.spec.tag, entry.first, locate(entry.first).c_str(), value,
                      entry.second));
      }
      ++mismatches;
    }
  }
  if (mismatches > 5) {
    log.error(fmt("%s: job tag %u has %d wrong or missing bytes of %zu", when.c_str(),
                  job.spec.tag, mismatches, job.bytes.size()));
  }
  return mismatches;
}

void Env::expect_either(int index, int status, int alternative) {
  Job& job = jobs[index];
  const bool killed = status != oyx::kStatusOk && status != oyx::kStatusFlushed;
  job.expected_status = status;
  job.undefined_output = killed;
  job.fail_addr_from_bus = false;
  job.alternative_status = alternative;
}

void Env::compare_record(Job& job, const uint32_t words[8]) {
  const oyx::Record& expected = job.expected;
  const uint32_t tag = words[0] & 0xFFFF;
  const int status = static_cast<int>((words[0] >> 16) & 0xF);
  const std::string name = fmt("record of job %s", job.spec.describe().c_str());

  // Settle a job with two accepted statuses on the one its record shows
  if (job.alternative_status >= 0) {
    const int index = static_cast<int>(&job - jobs.data());
    if (status == job.alternative_status) {
      expect_either(index, job.alternative_status, job.expected_status);
    }
    job.alternative_status = -1;
    if (job.expected_status == oyx::kStatusOk) {
      check_job_memory(index, "record popped");
    }
  }
  if (tag != job.spec.tag || status != job.expected_status || (words[0] >> 20) != 0) {
    log.error(fmt("%s: word 0 is 0x%08x, expected tag 0x%04x status %d", name.c_str(), words[0],
                  job.spec.tag, job.expected_status));
  }
  if (words[7] != 0) {
    log.error(fmt("%s: reserved word 7 is 0x%08x", name.c_str(), words[7]));
  }

  // Word 6 holds the IRC counts of an OK job, is zero without a job, and undefined for a killed one
  const bool no_job = job.expected_status == oyx::kStatusInvalidDescriptor ||
                      job.expected_status == oyx::kStatusFlushed;
  const uint32_t word6 = expected.irc_floored_count |
                         (static_cast<uint32_t>(expected.irc_diag_count) << 16);
  if ((job.expected_status == oyx::kStatusOk && words[6] != word6) || (no_job && words[6] != 0)) {
    log.error(fmt("%s: word 6 (IRC_FLOORED_COUNT and IRC_DIAG_COUNT) is 0x%08x, expected 0x%08x",
                  name.c_str(), words[6], no_job ? 0u : word6));
  }
  if (job.expected_status == oyx::kStatusOk) {
    const uint32_t want[5] = {0, 0, expected.re_count, expected.sat_count,
                              expected.singular_count |
                                  (static_cast<uint32_t>(expected.floored_count) << 16)};
    const char* fields[5] = {"", "FAIL_ADDR", "RE_COUNT", "SAT_COUNT",
                             "SINGULAR_COUNT and FLOORED_COUNT"};
    for (int word = 1; word < 5; ++word) {
      if (words[word] != want[word]) {
        log.error(fmt("%s: word %d (%s) is 0x%08x, expected 0x%08x", name.c_str(), word,
                      fields[word], words[word], want[word]));
      }
    }
    const uint64_t span = cycle_ - job.push_cycle;
    if (words[5] == 0 || words[5] > span) {
      log.error(fmt("%s: CYCLES %u outside 1 to %llu", name.c_str(), words[5],
                    static_cast<unsigned long long>(span)));
    }
  } else if (job.fail_addr_from_bus) {
    const bool read = job.expected_status == oyx::kStatusAxiReadError;
    const uint32_t window = job.spec.h_base & ~0xFFFFFFu;
    bool found = false;
    for (const ErrorEvent& event : axi.error_events) {
      if (event.read == read && (event.addr & ~0xFFFFFFu) == window) {
        found = true;
        if (words[1] != event.addr) {
          log.error(fmt("%s: FAIL_ADDR is 0x%08x, the first failing %s burst was at 0x%08x",
                        name.c_str(), words[1], read ? "read" : "write", event.addr));
        }
        break;
      }
    }
    if (!found) {
      log.error(fmt("%s: status %d but no %s burst of the job failed", name.c_str(), status,
                    read ? "read" : "write"));
    }
  } else if (job.expected_status != oyx::kStatusInvalidDescriptor) {
    if (words[1] != 0) {
      log.error(fmt("%s: FAIL_ADDR is 0x%08x, expected 0 without an AXI error", name.c_str(),
                    words[1]));
    }
  } else {
    for (int word = 1; word < 5; ++word) {
      if (words[word] != 0) {
        log.error(fmt("%s: word %d is 0x%08x, an invalid descriptor's record must be zero",
                      name.c_str(), word, words[word]));
      }
    }
  }
}

int Env::observe() {
  const uint32_t status = read(kRegStatus);
  const int level = status_cmpl_level(status);

  // Check that every pushed descriptor is queued, started or posted
  const int jobs_active = status_jobs_active(status);
  const int sum = status_desc_level(status) + jobs_active + level;
  const int due = static_cast<int>(order_.size());
  if ((status_busy(status) != 0) != (jobs_active > 0) || jobs_active > kMaxJobsActive ||
      sum > due || (strict_levels && sum != due)) {
    const uint32_t entries = read(kRegEntries);
    log.error(fmt("STATUS 0x%08x (ENTRIES %u) is inconsistent with %d descriptors pushed and "
                  "not popped",
                  status, entries, due));
  }
  if (level > static_cast<int>(order_.size())) {
    log.error(fmt("STATUS.CMPL_LEVEL is %d with only %zu records due", level, order_.size()));
    throw TestAbort();
  }

  // Records are posted in push order, so the first `level` jobs are complete
  for (; visible_ < level; ++visible_) {
    const int index = order_[visible_];
    jobs[index].done_cycle = std::min(jobs[index].done_cycle, cycle_);
    if (jobs[index].expected_status == oyx::kStatusOk && !jobs[index].undefined_output &&
        jobs[index].alternative_status < 0) {
      check_job_memory(index, "record visible");
    }
  }
  return level;
}

void Env::pop_record() {
  if (order_.empty()) {
    log.error("pop_record with no record due");
    throw TestAbort();
  }
  uint32_t words[8];
  for (int word = 0; word < 8; ++word) {
    words[word] = read(static_cast<uint16_t>(kRegCmplBase + 4 * word));
  }
  Job& job = jobs[order_.front()];
  std::copy(words, words + 8, job.record);
  job.popped = true;
  job.pop_cycle = cycle_;
  job.done_cycle = std::min(job.done_cycle, cycle_);
  compare_record(job, words);
  write(kRegCmplPop, rng.u32());
  order_.pop_front();
  if (visible_ > 0) {
    --visible_;
  }
  log.info(fmt("record tag %u status %u cycles %u (%s)", words[0] & 0xFFFF,
               (words[0] >> 16) & 0xF, words[5], job.spec.describe().c_str()));
}

bool Env::poll() {
  if (observe() == 0) {
    return false;
  }
  pop_record();
  return true;
}

void Env::wait_level(int level, uint64_t timeout, const std::string& what) {
  timeout = scaled(timeout);
  const uint64_t deadline = cycle_ + timeout;
  while (observe() < level) {
    if (cycle_ > deadline) {
      log.error(fmt("watchdog: %s waited %llu cycles for %d visible records (%s)", what.c_str(),
                    static_cast<unsigned long long>(timeout), level, state().c_str()));
      throw TestAbort();
    }
  }
}

std::string Env::state() {
  const uint32_t status = read(kRegStatus);
  return fmt("STATUS 0x%08x, %d reads and %d writes outstanding", status,
             axi.reads_outstanding(), axi.writes_outstanding());
}

void Env::forget_pending() {
  for (const int index : order_) {
    jobs[index].undefined_output = true;
    jobs[index].dropped = true;
    jobs[index].done_cycle = std::min(jobs[index].done_cycle, cycle_);
  }
  order_.clear();
  visible_ = 0;
}

void Env::wait_all(uint64_t timeout, const std::string& what) {
  timeout = scaled(timeout);
  const uint64_t deadline = cycle_ + timeout;
  while (!order_.empty()) {
    poll();
    if (cycle_ - last_progress_ >= 20000) {
      last_progress_ = cycle_;
      log.info(fmt("%s: %zu records due, %llu read and %llu write beats so far", what.c_str(),
                   order_.size(), static_cast<unsigned long long>(axi.stats.read_beats),
                   static_cast<unsigned long long>(axi.stats.write_beats)));
    }
    if (cycle_ > deadline) {
      log.error(fmt("watchdog: %s still waits for %zu records after %llu cycles (%s)",
                    what.c_str(), order_.size(), static_cast<unsigned long long>(timeout),
                    state().c_str()));
      throw TestAbort();
    }
  }
}

std::string Env::locate(uint32_t addr) const {
  for (const Job& job : jobs) {
    if (!job.valid) {
      continue;
    }
    const JobSpec& spec = job.spec;
    const uint32_t block = static_cast<uint32_t>(llr_block_bytes(spec));
    for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
      const uint32_t p = static_cast<uint32_t>(prb);
      for (int sym = 0; sym < spec.s; ++sym) {
        const uint32_t base =
            spec.llr_base + static_cast<uint32_t>(sym) * spec.llr_sym_stride + p * spec.llr_prb_stride;
        if (addr - base < block) {
          const uint32_t offset = addr - base;
          const uint32_t group = static_cast<uint32_t>(spec.n * spec.qm);
          return fmt("tag %u LLR prb %d sym %d re %u layer %u bit %u", spec.tag, prb, sym,
                     offset / group, offset % group / spec.qm, offset % spec.qm);
        }
      }
      for (int occ = 0; occ < (spec.two_occ ? 2 : 1); ++occ) {
        const uint32_t base = spec.sinr_base + p * spec.sinr_prb_stride + 16u * occ;
        if (addr - base < 2u * spec.n) {
          return fmt("tag %u SINR prb %d occ %d layer %u", spec.tag, prb, occ, (addr - base) / 2);
        }
      }
    }
  }
  return "outside every job";
}

void Env::finish() {
  // Let the bus settle, then nothing may be outstanding
  run(8);
  if (!axi.idle()) {
    log.error(fmt("bus not idle at the end: %d reads and %d writes outstanding",
                  axi.reads_outstanding(), axi.writes_outstanding()));
  }
  if (!order_.empty()) {
    log.error(fmt("%zu records were never seen", order_.size()));
  }

  // Expected write count and final value of every byte
  PageMap<uint8_t> expected_count([](uint32_t) { return static_cast<uint8_t>(0); });
  PageMap<uint16_t> expected_value([](uint32_t) { return static_cast<uint16_t>(0); });
  PageMap<uint8_t> undefined([](uint32_t) { return static_cast<uint8_t>(0); });
  for (const Job& job : jobs) {
    if (!job.pushed) {
      continue;
    }
    if (job.undefined_output) {
      for (const auto& entry : job.bytes) {
        undefined.at(entry.first) = 1;
      }
      continue;
    }
    if (job.expected_status != oyx::kStatusOk) {
      continue;
    }
    for (const auto& entry : job.bytes) {
      uint8_t& count = expected_count.at(entry.first);
      if (count < 255) {
        ++count;
      }
      expected_value.at(entry.first) = static_cast<uint16_t>(0x100 | entry.second);
    }
  }

  // Every byte the block wrote, as often as expected
  int stray = 0;
  written_.for_each_page([&](uint32_t page_addr, const PageMap<uint8_t>::Page& page) {
    for (uint32_t offset = 0; offset < kPageBytes; ++offset) {
      const uint32_t addr = page_addr + offset;
      const uint8_t count = page[offset];
      const uint8_t want = expected_count.get(addr);
      if (count != 0 && count != want && !(count > want && undefined.get(addr))) {
        if (stray < 10) {
          log.error(fmt("byte 0x%08x (%s) written %u times, expected %u", addr,
                        locate(addr).c_str(), count, want));
        }
        ++stray;
      }
    }
  });

  // Every expected byte written with its final value
  int wrong = 0;
  uint64_t checked = 0;
  expected_value.for_each_page([&](uint32_t page_addr, const PageMap<uint16_t>::Page& page) {
    for (uint32_t offset = 0; offset < kPageBytes; ++offset) {
      if (page[offset] == 0) {
        continue;
      }
      const uint32_t addr = page_addr + offset;
      ++checked;
      const uint8_t value = memory.read8(addr);
      const uint8_t count = written_.get(addr);
      if (undefined.get(addr)) {
        continue;
      }
      if (count == 0 || value != (page[offset] & 0xFF)) {
        if (wrong < 10) {
          log.error(fmt("byte 0x%08x (%s) is 0x%02x, expected 0x%02x%s", addr,
                        locate(addr).c_str(), value, page[offset] & 0xFF,
                        count == 0 ? ", never written" : ""));
        }
        ++wrong;
      }
    }
  });
  if (stray > 10 || wrong > 10) {
    log.error(fmt("%d bytes written a wrong number of times, %d bytes wrong", stray, wrong));
  }
  log.info(fmt("memory check: %llu expected bytes, %llu bytes committed by the block",
               static_cast<unsigned long long>(checked),
               static_cast<unsigned long long>(axi.stats.committed_bytes)));
  check_job_traffic();
}

bool Env::in_flight(int index, uint64_t cycle) const {
  const Job& job = jobs[index];
  return job.valid && job.pushed && !job.dropped && job.done_cycle >= cycle;
}

int Env::claim_read(uint8_t id, uint32_t addr, int len, uint64_t valid_cycle, uint64_t cycle) {
  ++read_bursts_checked_;
  const uint32_t first = addr / kBeatBytes;
  const char* stream = id == kArIdIq ? "IQ" : "H and noise";

  // Jobs in flight whose items on this ARID hold every beat of the burst
  auto holds = [&](int index, int* prb) {
    const auto& beats = items_[index]->beats[id & 1];
    *prb = -1;
    for (int beat = 0; beat <= len; ++beat) {
      const auto it = beats.find(first + static_cast<uint32_t>(beat));
      if (it == beats.end()) {
        return false;
      }
      *prb = std::max(*prb, it->second);
    }
    return true;
  };
  std::vector<std::pair<int, int>> owners;
  for (const int index : order_) {
    int prb = -1;
    if (in_flight(index, cycle) && holds(index, &prb)) {
      owners.emplace_back(index, prb);
    }
  }

  if (owners.empty()) {
    std::string where = "outside the items of every job";
    for (size_t index = 0; index < jobs.size(); ++index) {
      int prb = -1;
      if (jobs[index].valid && holds(static_cast<int>(index), &prb)) {
        where = fmt("inside the items of job tag %u, which is not in flight", jobs[index].spec.tag);
        break;
      }
    }
    log.error(fmt("AR ID %u burst at 0x%08x len %u is not inside the %s items of one job in "
                  "flight: %s",
                  id, addr, len, stream, where.c_str()));
    return -1;
  }
  if (owners.size() > 1) {
    ++shared_read_bursts_;
    for (const auto& owner : owners) {
      ++jobs[owner.first].shared_reads;
    }
    return -1;
  }
  jobs[owners[0].first].reads.push_back(JobRead{valid_cycle, id, owners[0].second, addr});
  return owners[0].first;
}

void Env::burst_done(const WrittenBurst& burst) {
  ++write_bursts_checked_;
  if (burst.bytes.empty()) {
    ++empty_write_bursts_;
    return;
  }

  // Jobs in flight that own every strobed byte of the burst, in push order
  std::vector<int> owners;
  for (const int index : order_) {
    if (!in_flight(index, burst.cycle)) {
      continue;
    }
    const PageMap<uint8_t>& bytes = items_[index]->bytes;
    const bool all = std::all_of(burst.bytes.begin(), burst.bytes.end(),
                                 [&bytes](uint32_t addr) { return (bytes.get(addr) & 1) != 0; });
    if (all) {
      owners.push_back(index);
    }
  }
  if (owners.empty()) {
    uint32_t stray = burst.bytes.front();
    for (const uint32_t addr : burst.bytes) {
      const bool owned = std::any_of(order_.begin(), order_.end(), [&](int index) {
        return in_flight(index, burst.cycle) && (items_[index]->bytes.get(addr) & 1) != 0;
      });
      if (!owned) {
        stray = addr;
        break;
      }
    }
    log.error(fmt("write burst at 0x%08x len %u is not inside the LLR and SINR bytes of one job "
                  "in flight: byte 0x%08x (%s)",
                  burst.addr, burst.len, stray, locate(stray).c_str()));
    return;
  }

  // Give the burst to the first owner that has written none of its bytes
  int owner = -1;
  for (const int index : owners) {
    const PageMap<uint8_t>& bytes = items_[index]->bytes;
    if (std::none_of(burst.bytes.begin(), burst.bytes.end(),
                     [&bytes](uint32_t addr) { return (bytes.get(addr) & 2) != 0; })) {
      owner = index;
      break;
    }
  }
  if (owner < 0) {
    owner = owners.front();
    for (const uint32_t addr : burst.bytes) {
      if (items_[owner]->bytes.get(addr) & 2) {
        log.error(fmt("write burst at 0x%08x len %u writes byte 0x%08x (%s) of job tag %u a "
                      "second time",
                      burst.addr, burst.len, addr, locate(addr).c_str(), jobs[owner].spec.tag));
        break;
      }
    }
  }
  PageMap<uint8_t>& bytes = items_[owner]->bytes;
  for (const uint32_t addr : burst.bytes) {
    bytes.at(addr) |= 2;
  }
  Job& job = jobs[owner];
  ++job.write_bursts;
  if (burst.resp != kRespOkay && job.error_cycle == UINT64_MAX) {
    job.error_cycle = burst.cycle;
  }
}

uint64_t Env::kill_cycle(int index) const {
  const Job& job = jobs[index];
  const int status = job.expected_status;
  if (status == oyx::kStatusAxiReadError || status == oyx::kStatusAxiWriteError) {
    // An AXI error counts in the cycle after its beat or response
    return job.error_cycle == UINT64_MAX ? UINT64_MAX : job.error_cycle + 1;
  }

  // The first ABORT or SOFT_RESET after the push that found the job started. A
  // job with no read before any of them is taken as killed by the first.
  const bool soft = status == oyx::kStatusSoftReset;
  uint64_t first = UINT64_MAX;
  for (const auto& write : kill_writes_) {
    const bool kind = soft ? (write.second & kCtrlSoftReset) != 0
                           : (write.second & (kCtrlAbort | kCtrlSoftReset)) == kCtrlAbort;
    if (!kind || write.first < job.push_cycle || write.first > job.done_cycle) {
      continue;
    }
    first = std::min(first, write.first);
    const bool started = std::any_of(job.reads.begin(), job.reads.end(),
                                     [&write](const JobRead& read) { return read.cycle <= write.first; });
    if (started) {
      return write.first;
    }
  }
  return first;
}

void Env::check_job_traffic() {
  int killed = 0;
  for (size_t position = 0; position < jobs.size(); ++position) {
    const int index = static_cast<int>(position);
    const Job& job = jobs[position];
    if (!job.pushed || job.dropped || !job.popped) {
      continue;
    }
    const int status = job.expected_status;
    const bool no_traffic =
        status == oyx::kStatusFlushed || status == oyx::kStatusInvalidDescriptor;
    if (no_traffic && (!job.reads.empty() || job.write_bursts > 0)) {
      log.error(fmt("job tag %u completed with status %d, but made %zu read and %d write bursts",
                    job.spec.tag, status, job.reads.size(), job.write_bursts));
    }
    const bool kill = status == oyx::kStatusAxiReadError || status == oyx::kStatusAxiWriteError ||
                      status == oyx::kStatusAborted || status == oyx::kStatusSoftReset;
    if (!kill) {
      continue;
    }
    ++killed;
    const uint64_t at = kill_cycle(index);
    if (at == UINT64_MAX) {
      log.error(fmt("job tag %u completed with status %d, but no cause for it was seen on the "
                    "bus or in a CTRL write",
                    job.spec.tag, status));
      continue;
    }

    // PRB that each stream had requested by the kill, counting an ARVALID of that cycle
    int reached[2] = {-1, -1};
    for (const JobRead& read : job.reads) {
      if (read.cycle <= at) {
        reached[read.id & 1] = std::max(reached[read.id & 1], read.prb);
      }
    }

    // The block commits to the next task pair of H and noise commands and the
    // next PRB of IQ commands before they reach the AR channel, so each stream
    // counts as having requested one such group past its last ARVALID
    const JobSpec& spec = job.spec;
    const int last_prb = spec.prb_start + spec.prb_count - 1;
    const int pair_prbs = spec.two_occ ? 1 : 2;
    const int h_pair = reached[0] < 0 ? 0 : (reached[0] - spec.prb_start) / pair_prbs + 1;
    const int h_bound = spec.prb_start + (h_pair + 1) * pair_prbs - 1;
    const int iq_bound = reached[1] < 0 ? spec.prb_start : reached[1] + 1;
    const int bound = std::min(last_prb, std::max(h_bound, iq_bound));

    int after = 0;
    int last = -1;
    int beyond = 0;
    for (const JobRead& read : job.reads) {
      if (read.cycle <= at) {
        continue;
      }
      ++after;
      last = std::max(last, read.prb);
      if (read.prb > bound) {
        if (beyond < 5) {
          log.error(fmt("killed job tag %u (status %d at cycle %llu) requested the %s item of PRB "
                        "%d at 0x%08x in cycle %llu, past PRB %d (H and noise had reached PRB %d "
                        "and IQ PRB %d)",
                        spec.tag, status, static_cast<unsigned long long>(at),
                        read.id == kArIdIq ? "IQ" : "H or noise", read.prb, read.addr,
                        static_cast<unsigned long long>(read.cycle), bound, reached[0],
                        reached[1]));
        }
        ++beyond;
      }
    }
    if (beyond > 5) {
      log.error(fmt("killed job tag %u requested %d bursts past PRB %d", spec.tag, beyond, bound));
    }

    log.info(fmt("read check: killed job tag %u, status %d at cycle %llu, H and noise had reached "
                 "PRB %d and IQ PRB %d, %d read bursts after the kill up to PRB %d (bound %d), %d "
                 "write bursts in all",
                 spec.tag, status, static_cast<unsigned long long>(at), reached[0], reached[1],
                 after, last, bound, job.write_bursts));
  }

  log.info(fmt("read check: %llu read and %llu write bursts given to their jobs, %llu read bursts "
               "shared by jobs with the same items, %llu write bursts without strobes, %d killed "
               "jobs checked",
               static_cast<unsigned long long>(read_bursts_checked_),
               static_cast<unsigned long long>(write_bursts_checked_),
               static_cast<unsigned long long>(shared_read_bursts_),
               static_cast<unsigned long long>(empty_write_bursts_), killed));
}

void Env::report_decode() {
  for (const Job& job : jobs) {
    if (!job.pushed || job.expected_status != oyx::kStatusOk || job.truth.bits.empty() ||
        job.undefined_output) {
      continue;
    }
    const DecodeSummary summary = decode(memory, job.spec, job.truth);
    log.info(fmt("decoder: %s snr %.0f dB: %llu LLRs, %.3f%% sign errors, %llu zero, mean SINR "
                 "report %.1f dB, %d dead layers",
                 job.spec.describe().c_str(), job.spec.snr_db,
                 static_cast<unsigned long long>(summary.bits),
                 summary.bits ? 100.0 * summary.sign_errors / summary.bits : 0.0,
                 static_cast<unsigned long long>(summary.zeros), summary.mean_report_db,
                 summary.dead_reports));
  }
}

}  // namespace tb
