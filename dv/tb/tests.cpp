// Top-level tests

#include "tests.h"

#include <algorithm>

#include "scenario.h"

namespace tb {

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

namespace {

constexpr uint64_t kJobTimeout = kScenarioJobTimeout;

void run_job(Env& env, const JobSpec& spec, const std::string& what) {
  run_job_list(env, {spec}, what);
}

void expect_irq(Env& env, int level, int cycles, const std::string& what) {
  for (int cycle = 0; cycle < cycles; ++cycle) {
    if (env.pins.irq != level) {
      env.log.error(fmt("%s: irq_o is %d, expected %d", what.c_str(), env.pins.irq, level));
      return;
    }
    env.tick();
  }
}

bool mapped(uint16_t word) {
  return word <= 0x028 || desc_word(word) >= 0 || word == kRegDescPush ||
         (word >= 0x0C0 && word <= 0x0E0);
}

void check_reset_values(Env& env, const std::string& when) {
  env.expect_reg(kRegId, kIdValue, when + ", ID");
  env.expect_reg(kRegVersion, kVersionValue, when + ", VERSION");
  env.expect_reg(kRegConfig, kConfigValue, when + ", CONFIG");
  expect_control_cleared(env, when);
  env.expect_reg(kRegPerfQrBusy, 0, when + ", PERF_QR_BUSY");
  env.expect_reg(kRegPerfEqBusy, 0, when + ", PERF_EQ_BUSY");
  for (int word = 0; word < 8; ++word) {
    env.expect_reg(static_cast<uint16_t>(kRegCmplBase + 4 * word), 0,
                   when + fmt(", CMPL%d of an empty queue", word));
  }
}

// A small valid job for register tests
JobSpec tiny_job(Env& env, bool irq) {
  JobSpec spec = job_shape(2, 2, 2, 1, static_cast<int>(env.rng.below(kNumPrb)), 1);
  spec.irq = irq;
  place(spec, env.next_window(), env.rng);
  return spec;
}

// An invalid job: PRB_COUNT of zero
JobSpec invalid_job(Env& env) {
  JobSpec spec = job_shape(2, 2, 2, 1, 0, 0);
  place(spec, env.next_window(), env.rng);
  return spec;
}

}  // namespace

// Register tests

TB_TEST(reg_id_version, 20000) {
  env.log.info("reading ID and VERSION");
  env.expect_reg(kRegId, kIdValue, "ID");
  env.expect_reg(kRegVersion, kVersionValue, "VERSION");
  env.log.info("checking that address bits 1:0 are ignored");
  for (uint16_t low = 1; low < 4; ++low) {
    env.expect_reg(low, kIdValue, fmt("ID at 0x%03x", low));
    env.expect_reg(static_cast<uint16_t>(kRegVersion + low), kVersionValue,
                   fmt("VERSION at 0x%03x", kRegVersion + low));
  }
  env.log.info("writing the read-only identifiers");
  env.write(kRegId, 0x12345678);
  env.write(kRegVersion, 0x9ABCDEF0);
  env.expect_reg(kRegId, kIdValue, "ID after a write");
  env.expect_reg(kRegVersion, kVersionValue, "VERSION after a write");
  env.log.info("reading CONFIG and writing it");
  env.expect_reg(kRegConfig, kConfigValue, "CONFIG");
  env.write(kRegConfig, 0x0F0F0F0F);
  env.expect_reg(kRegConfig, kConfigValue, "CONFIG after a write");
}

TB_TEST(reg_reset_values, 20000) {
  env.log.info("checking reset values");
  check_reset_values(env, "after reset");

  env.log.info("reading write-only locations");
  for (int word = 0; word < kDescWords; ++word) {
    env.expect_reg(desc_reg(word), 0, fmt("DESC%d read", word));
  }
  env.expect_reg(kRegDescPush, 0, "DESC_PUSH read");
  env.expect_reg(kRegCmplPop, 0, "CMPL_POP read");

  env.log.info("writing read-only registers");
  for (const uint16_t addr : {kRegConfig, kRegStatus, kRegEntries, kRegPerfCycles, kRegPerfQrBusy,
                              kRegPerfEqBusy}) {
    env.write(addr, env.rng.u32());
  }
  for (int word = 0; word < 8; ++word) {
    env.write(static_cast<uint16_t>(kRegCmplBase + 4 * word), env.rng.u32());
  }
  check_reset_values(env, "after writes to read-only registers");

  env.log.info("checking CTRL fields");
  env.write(kRegCtrl, 0xFFFFFFE1);
  env.expect_reg(kRegCtrl, kCtrlEnable, "CTRL with reserved bits written");
  env.write(kRegCtrl, kCtrlEnable | kCtrlAbort | kCtrlFlush | kCtrlPerfClear);
  env.expect_reg(kRegCtrl, kCtrlEnable, "CTRL command bits read as zero");
  env.write(kRegCtrl, 0);
  env.expect_reg(kRegCtrl, 0, "CTRL cleared");
  env.expect_reg(kRegStatus, 0, "STATUS after commands on an empty block");
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after commands on an empty block");

  env.log.info("checking IRQ_ENABLE");
  env.write(kRegIrqEnable, 0xFFFFFFFF);
  env.expect_reg(kRegIrqEnable, 0xF, "IRQ_ENABLE all set", 0xF);
  env.write(kRegIrqEnable, 0xA);
  env.expect_reg(kRegIrqEnable, 0xA, "IRQ_ENABLE 0xA", 0xF);
  env.write(kRegIrqEnable, 0);
  env.expect_reg(kRegIrqEnable, 0, "IRQ_ENABLE cleared", 0xF);
  if (env.pins.irq != 0) {
    env.log.error("irq_o high with IRQ_STATUS zero");
  }
}

TB_TEST(reg_unmapped, 60000) {
  env.write(kRegIrqEnable, 0x5);
  env.write(kRegCtrl, kCtrlEnable);
  env.log.info("reading and writing every unmapped word");
  int count = 0;
  for (uint16_t word = 0; word < 0x1000; word += 4) {
    if (mapped(word)) {
      continue;
    }
    const uint16_t addr = static_cast<uint16_t>(word | env.rng.below(4));
    bool slverr = false;
    env.read(addr, &slverr);
    if (!slverr) {
      env.log.error(fmt("read of unmapped 0x%03x got no PSLVERR", addr));
    }
    env.write(addr, env.rng.u32(), &slverr);
    if (!slverr) {
      env.log.error(fmt("write of unmapped 0x%03x got no PSLVERR", addr));
    }
    ++count;
  }
  env.log.info(fmt("%d unmapped words checked", count));
  env.expect_reg(kRegCtrl, kCtrlEnable, "CTRL after unmapped accesses");
  env.expect_reg(kRegIrqEnable, 0x5, "IRQ_ENABLE after unmapped accesses", 0xF);
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after unmapped accesses");
  env.expect_reg(kRegStatus, 0, "STATUS after unmapped accesses");
  env.expect_reg(kRegEntries, 0, "ENTRIES after unmapped accesses");
}

TB_TEST(reg_pop_empty, 400000) {
  env.log.info("popping an empty completion queue");
  bool slverr = false;
  env.write(kRegCmplPop, env.rng.u32(), &slverr);
  if (!slverr) {
    env.log.error("pop of an empty queue got no PSLVERR");
  }
  env.expect_reg(kRegStatus, 0, "STATUS after a refused pop");
  env.expect_reg(kRegEntries, 0, "ENTRIES after a refused pop");
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after a refused pop");

  env.log.info("running one job, then popping past its record");
  env.write(kRegCtrl, kCtrlEnable);
  env.submit(tiny_job(env, false));
  env.wait_level(1, kJobTimeout, "one job");
  env.expect_reg(kRegEntries, 1, "ENTRIES with one record");
  env.pop_record();
  env.expect_reg(kRegEntries, 0, "ENTRIES after the pop");
  env.write(kRegCmplPop, env.rng.u32(), &slverr);
  if (!slverr) {
    env.log.error("second pop got no PSLVERR");
  }
  env.expect_reg(kRegStatus, 0, "STATUS after the second pop");
}

TB_TEST(reg_overflow, 2000000) {
  env.log.info("filling the queue with 16 descriptors while disabled");
  std::vector<int> queued;
  for (int entry = 0; entry < kQueueEntries; ++entry) {
    JobSpec spec =
        job_shape(entry % 2 ? 1 : 2, 1, 2, 1, static_cast<int>(env.rng.below(kNumPrb)), 1);
    place(spec, env.next_window(), env.rng);
    const int job = env.add_job(spec);
    env.push(job);
    queued.push_back(job);
  }
  env.expect_reg(kRegEntries, 16, "ENTRIES with 16 queued");
  env.expect_reg(kRegStatus, 16u << 8, "STATUS with 16 queued");

  env.log.info("writing the window while full, then pushing");
  for (int word = 0; word < kDescWords; ++word) {
    env.write(desc_reg(word), env.rng.u32());
  }
  bool slverr = false;
  env.write(kRegDescPush, 0, &slverr);
  if (!slverr) {
    env.log.error("push with 16 entries got no PSLVERR");
  }
  env.expect_reg(kRegIrqStatus, kIrqOverflow, "IRQ_STATUS after a refused push");
  env.expect_reg(kRegEntries, 16, "ENTRIES after a refused push");
  env.write(kRegIrqStatus, kIrqOverflow);
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after clearing OVERFLOW");

  env.log.info("running the 16 jobs and keeping their records");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_level(kQueueEntries, kJobTimeout * 4, "16 jobs");
  env.expect_reg(kRegEntries, 16, "ENTRIES with 16 records");
  env.expect_reg(kRegStatus, 16u << 24, "STATUS with 16 records");
  env.write(kRegDescPush, 0, &slverr);
  if (!slverr) {
    env.log.error("push with 16 unpopped records got no PSLVERR");
  }
  env.expect_reg(kRegIrqStatus, kIrqOverflow, "IRQ_STATUS after the second refused push");

  env.log.info("popping one record and pushing a new descriptor");
  env.pop_record();
  env.submit(tiny_job(env, false));
  env.wait_all(kJobTimeout, "jobs after the overflow");
  env.expect_reg(kRegEntries, 0, "ENTRIES at the end");
}

TB_TEST(reg_window_keep, 2000000) {
  env.write(kRegCtrl, kCtrlEnable);
  env.log.info("pushing a descriptor, then pushing again with only the tag rewritten");
  JobSpec spec = tiny_job(env, false);
  const int first = env.add_job(spec);
  env.push(first);
  env.wait_all(kJobTimeout, "first job");
  JobSpec retagged = env.jobs[first].spec;
  retagged.tag = static_cast<uint16_t>(retagged.tag ^ 0x5A5A);
  const int second = env.add_job(retagged, false);
  env.write(kRegDescBase, env.jobs[second].words[0]);
  env.push(second, true, false);
  env.wait_all(kJobTimeout, "retagged job");

  env.log.info("filling the queue while disabled; window writes while full are ignored");
  env.write(kRegCtrl, 0);
  int last = -1;
  for (int entry = 0; entry < kQueueEntries; ++entry) {
    last = env.add_job(tiny_job(env, false));
    env.push(last);
  }
  for (int word = 0; word < kDescWords; ++word) {
    env.write(desc_reg(word), env.rng.u32());
  }
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_level(1, kJobTimeout, "first of 16 jobs");
  env.pop_record();
  env.log.info("pushing the window as it was when the queue became full");
  const int repeat = env.add_job(env.jobs[last].spec, false);
  env.push(repeat, true, false);
  env.wait_all(kJobTimeout * 4, "repeated job");
}

TB_TEST(reg_irq, 2000000) {
  env.write(kRegCtrl, kCtrlEnable);

  env.log.info("job with IRQ set, interrupt disabled");
  env.submit(tiny_job(env, true));
  env.wait_level(1, kJobTimeout, "IRQ job");
  env.expect_reg(kRegIrqStatus, kIrqDone, "IRQ_STATUS after an IRQ job");
  expect_irq(env, 0, 4, "DONE set and disabled");

  env.log.info("enabling DONE");
  env.write(kRegIrqEnable, kIrqDone);
  expect_irq(env, 0, 2, "access cycle and first cycle after enabling DONE");
  expect_irq(env, 1, 20, "DONE enabled");

  env.log.info("writing zero to IRQ_STATUS and popping the record");
  env.write(kRegIrqStatus, 0);
  env.pop_record();
  env.expect_reg(kRegIrqStatus, kIrqDone, "IRQ_STATUS after W0 and a pop");
  expect_irq(env, 1, 4, "DONE still set");

  env.log.info("clearing DONE");
  env.write(kRegIrqStatus, kIrqDone);
  expect_irq(env, 1, 2, "access cycle and first cycle after clearing DONE");
  expect_irq(env, 0, 4, "DONE cleared");
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after clearing DONE");

  env.log.info("job without IRQ");
  env.submit(tiny_job(env, false));
  env.wait_all(kJobTimeout, "job without IRQ");
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after an OK job without IRQ");
  expect_irq(env, 0, 4, "OK job without IRQ");

  env.log.info("invalid descriptor sets DONE and ERROR");
  env.submit(invalid_job(env));
  env.wait_level(1, kJobTimeout, "invalid job");
  env.expect_reg(kRegIrqStatus, kIrqDone | kIrqError, "IRQ_STATUS after an invalid job");
  env.run(2);
  expect_irq(env, 1, 4, "DONE and ERROR set, DONE enabled");
  env.write(kRegIrqEnable, kIrqError);
  env.run(2);
  expect_irq(env, 1, 4, "ERROR enabled");
  env.write(kRegIrqEnable, 0);
  env.run(2);
  expect_irq(env, 0, 4, "all disabled");
  env.write(kRegIrqStatus, kIrqError);
  env.expect_reg(kRegIrqStatus, kIrqDone, "IRQ_STATUS after clearing ERROR");
  env.write(kRegIrqEnable, kIrqError);
  env.run(2);
  expect_irq(env, 0, 4, "ERROR enabled and clear");
  env.write(kRegIrqStatus, 0xF);
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS cleared");
  env.pop_record();

  env.log.info("OVERFLOW through irq_o");
  env.write(kRegIrqEnable, kIrqOverflow);
  env.write(kRegCtrl, 0);
  for (int entry = 0; entry < kQueueEntries; ++entry) {
    env.submit(invalid_job(env));
  }
  bool slverr = false;
  env.write(kRegDescPush, 0, &slverr);
  if (!slverr) {
    env.log.error("push with 16 entries got no PSLVERR");
  }
  env.run(2);
  expect_irq(env, 1, 4, "OVERFLOW enabled");
  env.write(kRegIrqStatus, kIrqOverflow);
  env.run(2);
  expect_irq(env, 0, 4, "OVERFLOW cleared");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kJobTimeout, "16 invalid jobs");
}

TB_TEST(reg_reset_first_cycle, 400000) {
  env.axi.ready_grace = 1;
  env.log.info("changing state, then resetting with an access phase held open");
  env.write(kRegIrqEnable, 0xF);
  env.write(kRegCtrl, kCtrlEnable);
  env.submit(invalid_job(env));
  env.wait_level(1, kJobTimeout, "invalid job");
  env.set_reset(true);
  env.apb.hold_access(kRegId);
  env.run(6);
  env.apb.release();
  env.set_reset(false);
  while (env.in_reset()) {
    env.tick();
  }
  env.forget_pending();

  env.log.info("reading ID in the first cycle after reset");
  env.expect_reg(kRegId, kIdValue, "ID in the first cycle after reset");
  check_reset_values(env, "after a reset with state");

  env.log.info("writing in the first cycle after a second reset");
  env.set_reset(true);
  env.run(3);
  env.set_reset(false);
  while (env.in_reset()) {
    env.tick();
  }
  env.write(kRegIrqEnable, 0x3);
  env.expect_reg(kRegIrqEnable, 0x3, "IRQ_ENABLE written in the first cycle", 0xF);

  env.log.info("running a job after the resets");
  run_job(env, tiny_job(env, false), "job after reset");
}

TB_TEST(reg_reset_held_access, 400000) {
  env.write(kRegIrqEnable, 0x5);
  env.apb.wait_bound = [](bool, uint16_t) { return 1; };

  // Start each access in reset and hold it across the release
  for (const bool write : {true, false}) {
    env.log.info(fmt("holding a %s from reset into the first cycles after it",
                     write ? "write of IRQ_ENABLE" : "read of ID"));
    env.set_reset(true);
    env.run(3);
    env.apb.start(write, write ? kRegIrqEnable : kRegId, 0xF);
    env.run(2);
    env.set_reset(false);
    int guard = 0;
    while (env.apb.busy()) {
      env.tick();
      if (++guard > 64) {
        env.log.error("access held across reset never completed");
        throw TestAbort();
      }
    }
    env.forget_pending();
    if (!env.apb.slverr() || env.apb.rdata() != 0) {
      env.log.error(fmt("access held across reset ended with PSLVERR %d and PRDATA 0x%08x, "
                        "expected PSLVERR and 0",
                        env.apb.slverr() ? 1 : 0, env.apb.rdata()));
    }
    env.expect_reg(kRegIrqEnable, 0, "IRQ_ENABLE after the refused access");
  }
  env.apb.wait_bound = [](bool, uint16_t) { return 0; };

  env.log.info("running a job after the refused accesses");
  run_job(env, tiny_job(env, false), "job after reset");
}

namespace {

// Release a reset that an open access was held through, then check that the
// access ends in the second cycle after the internal reset with PSLVERR and
// zero read data
void expect_refused_after_reset(Env& env, const std::string& what) {
  env.run(3);
  env.set_reset(false);
  while (env.in_reset()) {
    env.tick();
    if (!env.apb.busy()) {
      env.log.error(fmt("%s completed in reset", what.c_str()));
      throw TestAbort();
    }
  }
  env.tick();
  if (!env.apb.busy()) {
    env.log.error(fmt("%s completed in the first cycle after reset, expected the second",
                      what.c_str()));
  } else {
    env.tick();
    if (env.apb.busy()) {
      env.log.error(fmt("%s still open in the second cycle after reset", what.c_str()));
      int guard = 0;
      while (env.apb.busy()) {
        env.tick();
        if (++guard > 64) {
          env.log.error(fmt("%s never completed", what.c_str()));
          throw TestAbort();
        }
      }
    }
  }
  env.forget_pending();
  if (!env.apb.slverr() || env.apb.rdata() != 0) {
    env.log.error(fmt("%s ended with PSLVERR %d and PRDATA 0x%08x, expected PSLVERR and 0",
                      what.c_str(), env.apb.slverr() ? 1 : 0, env.apb.rdata()));
  }
}

// Check that nothing was queued or posted by a refused access
void expect_empty_queues(Env& env, const std::string& when) {
  env.expect_reg(kRegStatus, 0, when + ", STATUS");
  env.expect_reg(kRegEntries, 0, when + ", ENTRIES");
  env.expect_reg(kRegIrqStatus, 0, when + ", IRQ_STATUS");
  env.expect_reg(kRegCmplBase, 0, when + ", CMPL0");
}

}  // namespace

TB_TEST(reg_reset_during_push_wait, 400000) {
  env.apb.wait_bound = [](bool, uint16_t) { return 64; };
  env.write(kRegIrqEnable, 0x5);

  // Push twice back to back, so the second push waits for the copy
  env.log.info("resetting while a push waits for the copy of the previous one");
  env.push(env.add_job(tiny_job(env, false)));
  env.apb.start(true, kRegDescPush, env.rng.u32());
  env.run(3);
  if (!env.apb.in_access() || env.apb.waited() < 2) {
    env.log.error(fmt("second push is not waiting for the copy (%d wait states so far)",
                      env.apb.waited()));
    throw TestAbort();
  }
  env.set_reset(true, true);
  expect_refused_after_reset(env, "push held across reset");
  expect_empty_queues(env, "after the refused push");

  // Enable and check that no descriptor starts or posts
  env.write(kRegCtrl, kCtrlEnable);
  env.run(200);
  expect_empty_queues(env, "200 cycles after enabling");
  env.write(kRegCtrl, 0);

  // Reads never wait, so assert rst_ni in the access phase of one instead
  env.log.info("resetting in the access phase of a read of ID");
  env.apb.start(false, kRegId, 0);
  env.tick();
  env.set_reset(true, true);
  expect_refused_after_reset(env, "read held across reset");
  expect_empty_queues(env, "after the refused read");
  env.apb.wait_bound = [](bool, uint16_t) { return 0; };

  env.log.info("running a job after the refused accesses");
  run_job(env, tiny_job(env, false), "job after reset");
}

TB_TEST(status_levels, 2000000) {
  env.strict_levels = true;
  env.log.info("valid and invalid descriptors; STATUS levels must add up to ENTRIES");
  std::vector<JobSpec> specs;
  for (int count = 0; count < 14; ++count) {
    if (count % 3 == 1) {
      specs.push_back(invalid_job(env));
    } else {
      JobSpec spec = job_shape(2, 2, 2, 2, static_cast<int>(env.rng.below(kNumPrb - 3)), 3);
      place(spec, env.next_window(), env.rng);
      specs.push_back(spec);
    }
  }
  run_job_list(env, specs, "status levels");
}

TB_TEST(reg_perf_counters, 600000) {
  env.log.info("running a job and reading the counters");
  JobSpec spec = job_shape(2, 2, 4, 12, 40, 6);
  run_job(env, spec, "perf job");
  const uint32_t cycles = env.read(kRegPerfCycles);
  const uint32_t qr = env.read(kRegPerfQrBusy);
  const uint32_t eq = env.read(kRegPerfEqBusy);
  const uint32_t job_cycles = env.jobs.back().record[5];
  env.log.info(fmt("PERF_CYCLES %u, PERF_QR_BUSY %u, PERF_EQ_BUSY %u, job CYCLES %u", cycles, qr,
                   eq, job_cycles));
  if (cycles == 0 || qr == 0 || eq == 0 || qr > cycles || eq > cycles) {
    env.log.error("performance counters out of range");
  }
  if (cycles != job_cycles) {
    env.log.error(fmt("PERF_CYCLES %u differs from the record's CYCLES %u", cycles, job_cycles));
  }
  env.run(50);
  env.expect_reg(kRegPerfCycles, cycles, "PERF_CYCLES while idle");
  env.expect_reg(kRegPerfQrBusy, qr, "PERF_QR_BUSY while idle");
  env.expect_reg(kRegPerfEqBusy, eq, "PERF_EQ_BUSY while idle");

  env.log.info("clearing the counters");
  env.write(kRegCtrl, kCtrlEnable | kCtrlPerfClear);
  env.expect_reg(kRegPerfCycles, 0, "PERF_CYCLES after PERF_CLEAR");
  env.expect_reg(kRegPerfQrBusy, 0, "PERF_QR_BUSY after PERF_CLEAR");
  env.expect_reg(kRegPerfEqBusy, 0, "PERF_EQ_BUSY after PERF_CLEAR");
  env.expect_reg(kRegCtrl, kCtrlEnable, "CTRL after PERF_CLEAR");
}

TB_TEST(reg_partial_strobe, 2000000) {
  const uint8_t strobes[] = {0x0, 0x1, 0x8, 0x3, 0xC, 0x7, 0xE, 0x5};
  const std::vector<uint16_t> read_only = {kRegId, kRegStatus, kRegEntries, kRegPerfCycles,
                                          static_cast<uint16_t>(kRegCmplBase + 8)};

  env.log.info("queueing one job while disabled and filling the window with another");
  env.write(kRegIrqEnable, kIrqOverflow);
  const int queued = env.add_job(tiny_job(env, false));
  env.push(queued);

  // A refused write gets no wait states, even while the push is copied
  bool slverr = false;
  env.write(desc_reg(kDescWords - 1), 0, &slverr, 0x7);
  if (!slverr || env.apb.waited() != 0) {
    env.log.error(fmt("DESC19 write with strobes 0x7 right after a push: PSLVERR %d, %d wait "
                      "states, expected PSLVERR and none",
                      slverr ? 1 : 0, env.apb.waited()));
  }
  JobSpec spec = job_shape(2, 2, 4, 2, static_cast<int>(env.rng.below(kNumPrb - 2)), 2);
  place(spec, env.next_window(), env.rng);
  const int held = env.add_job(spec);
  write_window(env, held);
  const uint32_t status = env.read(kRegStatus);
  const uint32_t entries = env.read(kRegEntries);

  // Refuse every partial write and check that nothing changed
  for (const uint8_t strb : strobes) {
    env.log.info(fmt("writing with strobes 0x%x", strb));
    auto refused = [&env, strb](uint16_t addr, uint32_t data, const char* what) {
      bool slverr = false;
      env.write(addr, data, &slverr, strb);
      if (!slverr) {
        env.log.error(fmt("%s at 0x%03x with strobes 0x%x got no PSLVERR", what, addr, strb));
      }
    };
    const int word = static_cast<int>(env.rng.below(kDescWords));
    refused(desc_reg(word), ~env.jobs[held].words[word], "window write");
    refused(kRegCtrl, kCtrlEnable | kCtrlFlush | kCtrlSoftReset | kCtrlPerfClear, "CTRL write");
    refused(kRegIrqEnable, 0xF, "IRQ_ENABLE write");
    refused(env.rng.pick(read_only), env.rng.u32(), "read-only write");
    refused(kRegDescPush, env.rng.u32(), "push");
    env.expect_reg(kRegCtrl, 0, fmt("CTRL after strobes 0x%x", strb));
    env.expect_reg(kRegStatus, status, fmt("STATUS after strobes 0x%x", strb));
    env.expect_reg(kRegEntries, entries, fmt("ENTRIES after strobes 0x%x", strb));
    env.expect_reg(kRegIrqEnable, kIrqOverflow, fmt("IRQ_ENABLE after strobes 0x%x", strb), 0xF);
    env.expect_reg(kRegIrqStatus, 0, fmt("IRQ_STATUS after strobes 0x%x", strb));
    env.expect_reg(kRegId, kIdValue, fmt("ID after strobes 0x%x", strb));
    env.expect_reg(kRegPerfCycles, 0, fmt("PERF_CYCLES after strobes 0x%x", strb));
    env.expect_reg(static_cast<uint16_t>(kRegCmplBase + 8), 0,
                   fmt("CMPL2 after strobes 0x%x", strb));
  }

  env.log.info("pushing the window; the job must be the one written with full strobes");
  env.push(held, true, false);
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_level(2, kJobTimeout, "two jobs");

  env.log.info("popping with partial strobes; both records must stay");
  for (const uint8_t strb : strobes) {
    bool slverr = false;
    env.write(kRegCmplPop, env.rng.u32(), &slverr, strb);
    if (!slverr) {
      env.log.error(fmt("pop with strobes 0x%x got no PSLVERR", strb));
    }
    env.expect_reg(kRegEntries, 2, fmt("ENTRIES after a pop with strobes 0x%x", strb));
  }
  env.wait_all(kJobTimeout, "two jobs");
}

TB_TEST(reg_push_back_to_back, 4000000) {
  env.write(kRegCtrl, kCtrlEnable);
  env.apb.max_waited = 0;
  enum class Order { kAscending, kDescending, kRandom, kOthersFirst, kTagOnly, kNone };
  const std::vector<std::pair<Order, const char*>> rounds = {
      {Order::kAscending, "DESC0 first"},
      {Order::kDescending, "DESC19 first"},
      {Order::kRandom, "random order"},
      {Order::kOthersFirst, "reads and IRQ_ENABLE first"},
      {Order::kTagOnly, "DESC0 alone"},
      {Order::kNone, "no window write"},
  };
  const std::vector<std::pair<int, int>> shapes = {{1, 1}, {2, 1}, {2, 2}, {4, 2}, {3, 3}};

  // Push the first job, then write and push the second with no idle cycle between transfers
  for (const auto& round : rounds) {
    JobSpec first = job_shape(2, 2, 2, 1, 0, 1);
    random_shape(first, env.rng, shapes);
    first.prb_start = static_cast<int>(env.rng.below(kNumPrb - 2));
    first.prb_count = 2;
    place(first, env.next_window(), env.rng);
    const int one = env.add_job(first);
    int two = -1;
    if (round.first == Order::kTagOnly || round.first == Order::kNone) {
      JobSpec again = env.jobs[one].spec;
      if (round.first == Order::kTagOnly) {
        again.tag = static_cast<uint16_t>(again.tag == 0x00FF ? 0x0100 : again.tag ^ 0x00FF);
      }
      two = env.add_job(again, false);
    } else {
      JobSpec second = first;
      second.tag = 0;
      random_shape(second, env.rng, shapes);
      place(second, env.next_window(), env.rng);
      two = env.add_job(second);
    }
    write_window(env, one);

    std::vector<int> words;
    for (int word = 0; word < kDescWords; ++word) {
      if (round.first != Order::kTagOnly || word == 0) {
        words.push_back(word);
      }
    }
    if (round.first == Order::kDescending) {
      std::reverse(words.begin(), words.end());
    } else if (round.first == Order::kRandom) {
      env.rng.shuffle(words);
    } else if (round.first == Order::kNone) {
      words.clear();
    }

    env.log.info(fmt("round %s: push, then %zu window writes and a push", round.second,
                     words.size()));
    std::string waits;
    const uint64_t start = env.cycle();
    env.write(kRegDescPush, env.rng.u32());
    env.accepted(one);
    const uint64_t push = env.cycle() - 1;

    // A transfer whose access phase starts in cycle A waits until the copy cycle of its word
    auto expect_waits = [&env, push](const char* what, uint64_t access, uint64_t copied) {
      const int want = copied > access ? static_cast<int>(copied - access) : 0;
      if (env.apb.waited() != want) {
        env.log.error(fmt("%s with its access phase %llu cycles after the push got %d wait "
                          "states, expected %d",
                          what, static_cast<unsigned long long>(access - push), env.apb.waited(),
                          want));
      }
    };
    if (round.first == Order::kOthersFirst) {
      env.read(kRegStatus);
      env.read(kRegCmplBase);
      env.write(kRegIrqEnable, 0);
      waits += " (reads and IRQ_ENABLE)";
    }
    for (const int word : words) {
      const uint64_t access = env.cycle() + 1;
      env.write(desc_reg(word), env.jobs[two].words[word]);
      expect_waits(fmt("DESC%d write", word).c_str(), access, push + 1 + word / 2);
      waits += fmt(" %d", env.apb.waited());
    }
    const uint64_t access = env.cycle() + 1;
    env.write(kRegDescPush, env.rng.u32());
    env.accepted(two);
    expect_waits("push", access, push + kDescWords / 2);
    waits += fmt(" %d", env.apb.waited());
    const uint64_t transfers = words.size() + (round.first == Order::kOthersFirst ? 5 : 2);
    env.log.info(fmt("round %s: %llu transfers in %llu cycles, wait states%s", round.second,
                     static_cast<unsigned long long>(transfers),
                     static_cast<unsigned long long>(env.cycle() - start), waits.c_str()));
    env.wait_all(kJobTimeout, fmt("round %s", round.second));
  }
  env.log.info(fmt("longest run of wait states: %d, bound %d", env.apb.max_waited,
                   kPushCopyWaits));
}

// Jobs at 2x2 and small shapes

TB_TEST(job_2x2_qpsk_start, 1000000) {
  JobSpec spec = job_shape(2, 2, 2, 14, 0, 6);
  spec.snr_db = 25;
  run_job(env, spec, "2x2 QPSK at the start");
}

TB_TEST(job_2x2_16qam_middle, 1000000) {
  JobSpec spec = job_shape(2, 2, 4, 12, 120, 8, 6);
  spec.snr_db = 22;
  run_job(env, spec, "2x2 16-QAM in the middle");
}

TB_TEST(job_2x2_64qam_end, 1000000) {
  JobSpec spec = job_shape(2, 2, 6, 1, 262, 11);
  spec.snr_db = 28;
  run_job(env, spec, "2x2 64-QAM at the end");
}

TB_TEST(job_2x2_256qam_two_occ, 1000000) {
  JobSpec spec = job_shape(2, 2, 8, 14, 200, 5, 3);
  spec.snr_db = 30;
  run_job(env, spec, "2x2 256-QAM with two occasions");
}

TB_TEST(job_2x2_odd_tasks, 2000000) {
  std::vector<JobSpec> specs;
  for (const int count : {1, 3, 7}) {
    JobSpec spec = job_shape(2, 2, 2 * static_cast<int>(env.rng.range(1, 4)),
                             env.rng.pick(std::vector<int>{1, 12, 14}),
                             static_cast<int>(env.rng.below(kNumPrb - count + 1)), count);
    spec.snr_db = static_cast<double>(env.rng.range(5, 30));
    specs.push_back(spec);
  }
  JobSpec last = job_shape(2, 1, 4, 12, kNumPrb - 5, 5);
  specs.push_back(last);
  run_job_list(env, specs, "odd task counts");
}

TB_TEST(job_short_record, 600000) {
  env.log.info("one-PRB job with S = 1; memory is checked when irq_o rises");
  JobSpec spec = job_shape(2, 2, 4, 1, static_cast<int>(env.rng.below(kNumPrb)), 1);
  spec.irq = true;
  place(spec, env.next_window(), env.rng);
  env.write(kRegIrqEnable, kIrqDone);
  env.write(kRegCtrl, kCtrlEnable);
  const int job = env.add_job(spec);
  bool seen = false;
  env.on_irq_rise = [&]() {
    seen = true;
    env.log.info("irq_o rose, checking every LLR and SINR byte");
    env.check_job_memory(job, "irq_o rose");
    if (env.axi.writes_outstanding() != 0) {
      env.log.error(fmt("irq_o rose with %d write bursts unanswered", env.axi.writes_outstanding()));
    }
  };
  env.push(job);
  env.wait_all(kJobTimeout, "short job");
  env.run(4);
  if (!seen) {
    env.log.error("irq_o never rose for the short job");
  }
  env.on_irq_rise = nullptr;
}

TB_TEST(job_sinr_layout, 2000000) {
  env.log.info("two jobs share one slot buffer, so blocks at their border share beats");
  JobSpec first = job_shape(2, 2, 2, 12, 100, 9, 4);
  place(first, env.next_window(), env.rng, LlrLayout::kPackedPrbMajor);
  first.sinr_prb_stride = 32;
  JobSpec second = first;
  second.prb_start = first.prb_start + first.prb_count;
  second.prb_count = 4;
  second.qm = 2;
  second.snr_db = 12;

  // Give the second job inputs of its own, so that every read names one job
  place(second, env.next_window(), env.rng);
  second.llr_base = first.llr_base;
  second.llr_sym_stride = first.llr_sym_stride;
  second.llr_prb_stride = first.llr_prb_stride;
  second.sinr_base = first.sinr_base;
  second.sinr_prb_stride = first.sinr_prb_stride;
  JobSpec third = job_shape(2, 1, 2, 5, 30, 3, 2);
  place(third, env.next_window(), env.rng, LlrLayout::kPackedSymbolMajor);
  third.sinr_prb_stride = 32;
  run_job_list(env, {first, second, third}, "shared slot buffer");
}

TB_TEST(job_2x2_random, 4000000) {
  std::vector<JobSpec> specs;
  for (int count = 0; count < 10; ++count) {
    JobSpec spec;
    random_shape(spec, env.rng, {{2, 2}, {2, 1}});
    spec.prb_count = static_cast<int>(env.rng.range(1, 12));
    spec.prb_start = random_start(env, spec.prb_count);
    specs.push_back(spec);
  }
  run_job_list(env, specs, "random 2x2 jobs");
}

TB_TEST(b2b_2x2_then_1x1, 2000000) {
  run_job_list(env, {job_shape(2, 2, 4, 12, 10, 4, 5), job_shape(1, 1, 2, 14, 11, 3)},
               "2x2 then 1x1");
}

TB_TEST(b2b_4x2_then_2x2, 2000000) {
  run_job_list(env, {job_shape(4, 2, 6, 12, 50, 5), job_shape(2, 2, 2, 14, 55, 4, 7)},
               "4x2 then 2x2");
}

TB_TEST(b2b_one_prb_layer_change, 2000000) {
  run_job_list(env,
               {job_shape(2, 2, 4, 1, 7, 1), job_shape(2, 1, 4, 1, 8, 1),
                job_shape(2, 2, 8, 2, 9, 1, 1), job_shape(1, 1, 2, 1, 272, 1)},
               "one-PRB jobs with layer changes");
}

TB_TEST(invalid_each_rule, 4000000) {
  struct Case {
    const char* rule;
    std::function<void(JobSpec&)> apply;
  };
  const std::vector<Case> cases = {
      {"M = 0", [](JobSpec& s) { s.m = 0; }},
      {"M = 9", [](JobSpec& s) { s.m = 9; }},
      {"M = 15", [](JobSpec& s) { s.m = 15; }},
      {"N = 0", [](JobSpec& s) { s.n = 0; }},
      {"N > M", [](JobSpec& s) { s.n = 3; }},
      {"N = 9 with M = 8", [](JobSpec& s) { s.m = 8; s.n = 9; }},
      {"QM = 0", [](JobSpec& s) { s.qm = 0; }},
      {"QM = 1", [](JobSpec& s) { s.qm = 1; }},
      {"QM = 3", [](JobSpec& s) { s.qm = 3; }},
      {"QM = 5", [](JobSpec& s) { s.qm = 5; }},
      {"QM = 10", [](JobSpec& s) { s.qm = 10; }},
      {"S = 0", [](JobSpec& s) { s.s = 0; }},
      {"S = 15", [](JobSpec& s) { s.s = 15; }},
      {"SPLIT set with one occasion", [](JobSpec& s) { s.split = 1; }},
      {"SPLIT = 0 with two occasions", [](JobSpec& s) { s.s = 4; s.two_occ = true; s.split = 0; }},
      {"SPLIT = S with two occasions", [](JobSpec& s) { s.s = 4; s.two_occ = true; s.split = 4; }},
      {"two occasions with S = 1", [](JobSpec& s) { s.s = 1; s.two_occ = true; s.split = 1; }},
      {"PRB_COUNT = 0", [](JobSpec& s) { s.prb_count = 0; }},
      {"PRB_COUNT = 274", [](JobSpec& s) { s.prb_start = 0; s.prb_count = 274; }},
      {"PRB range past 273", [](JobSpec& s) { s.prb_start = 200; s.prb_count = 74; }},
      {"PRB_START = 273", [](JobSpec& s) { s.prb_start = 273; s.prb_count = 1; }},
      {"PRB_START = 511", [](JobSpec& s) { s.prb_start = 511; s.prb_count = 1; }},
      {"H_BASE not a multiple of 32", [](JobSpec& s) { s.h_base += 16; }},
      {"H_PRB_STRIDE not a multiple of 32", [](JobSpec& s) { s.h_prb_stride += 4; }},
      {"H_OCC_STRIDE not a multiple of 32", [](JobSpec& s) { s.h_occ_stride += 8; }},
      {"NOISE_BASE not a multiple of 4", [](JobSpec& s) { s.noise_base += 2; }},
      {"NOISE_PRB_STRIDE not a multiple of 4", [](JobSpec& s) { s.noise_prb_stride += 1; }},
      {"IQ_BASE not a multiple of 32", [](JobSpec& s) { s.iq_base += 4; }},
      {"IQ_SYM_STRIDE not a multiple of 32", [](JobSpec& s) { s.iq_sym_stride += 16; }},
      {"IQ_PRB_STRIDE not a multiple of 32", [](JobSpec& s) { s.iq_prb_stride += 2; }},
      {"LLR_BASE odd", [](JobSpec& s) { s.llr_base += 1; }},
      {"LLR_SYM_STRIDE odd", [](JobSpec& s) { s.llr_sym_stride += 1; }},
      {"LLR_PRB_STRIDE odd", [](JobSpec& s) { s.llr_prb_stride += 1; }},
      {"SINR_BASE not a multiple of 32", [](JobSpec& s) { s.sinr_base += 16; }},
      {"SINR_PRB_STRIDE not a multiple of 32", [](JobSpec& s) { s.sinr_prb_stride += 2; }},
  };

  auto make_invalid = [&](const Case& rule) {
    JobSpec spec = job_shape(2, 2, 2, 2, 10, 2);
    place(spec, env.next_window(), env.rng);
    rule.apply(spec);
    const int job = env.add_job(spec, false);
    if (env.jobs[job].valid) {
      env.log.error(fmt("the model accepts a descriptor with %s", rule.rule));
    }
    env.jobs[job].expected_status = oyx::kStatusInvalidDescriptor;
    return job;
  };

  env.write(kRegCtrl, kCtrlEnable);
  env.log.info("invalid descriptors alone make no bus traffic");
  const uint64_t reads_before = env.axi.stats.read_bursts;
  const uint64_t writes_before = env.axi.stats.write_bursts;
  for (size_t first = 0; first < cases.size(); first += 12) {
    for (size_t index = first; index < std::min(cases.size(), first + 12); ++index) {
      env.push(make_invalid(cases[index]));
    }
    env.wait_all(kJobTimeout, "invalid descriptors");
  }
  if (env.axi.stats.read_bursts != reads_before || env.axi.stats.write_bursts != writes_before) {
    env.log.error(fmt("invalid descriptors made %llu reads and %llu writes",
                      static_cast<unsigned long long>(env.axi.stats.read_bursts - reads_before),
                      static_cast<unsigned long long>(env.axi.stats.write_bursts - writes_before)));
  }

  env.log.info("invalid descriptors between valid jobs complete in order");
  std::vector<int> order;
  for (size_t index = 0; index < cases.size(); index += 5) {
    JobSpec valid = job_shape(2, 2, 2 * static_cast<int>(env.rng.range(1, 4)), 3,
                              static_cast<int>(env.rng.below(kNumPrb - 2)), 2);
    place(valid, env.next_window(), env.rng);
    if (index == 0) {
      env.log.info("first valid job has every reserved bit set");
      valid.word_or[0] = 0xFFFE0000;
      valid.word_or[1] = 0xFF0C0000;
      valid.word_or[2] = 0xFE00FE00;
    }
    while (env.pending() >= kQueueEntries - 2) {
      env.poll();
    }
    env.push(env.add_job(valid));
    env.push(make_invalid(cases[index]));
  }
  env.wait_all(kJobTimeout * 8, "mixed valid and invalid descriptors");

  env.log.info("edge cases that are valid");
  run_job_list(env, {job_shape(1, 1, 2, 1, 0, kNumPrb), job_shape(2, 2, 2, 14, 272, 1, 13)},
               "valid edges");
}

// Channels that stress scaling and the noise floor

TB_TEST(corner_channels, 4000000) {
  struct Corner {
    Channel channel;
    bool zero_noise;
    double snr_db;
  };
  const std::vector<Corner> corners = {
      {Channel::kZeroColumn, false, 30},   {Channel::kEqualColumns, false, 40},
      {Channel::kEqualColumns, true, 30},  {Channel::kTinyColumn, false, 30},
      {Channel::kRayleigh, true, 20},      {Channel::kZeroH, true, 20},
      {Channel::kZeroH, false, 20},        {Channel::kCorrelated, false, 30},
  };
  std::vector<JobSpec> specs;
  for (const Corner& corner : corners) {
    for (const auto& dims : std::vector<std::pair<int, int>>{{2, 2}, {4, 4}}) {
      JobSpec spec =
          job_shape(dims.first, dims.second, 4, 2, static_cast<int>(env.rng.below(270)), 3);
      spec.channel = corner.channel;
      spec.zero_noise = corner.zero_noise;
      spec.snr_db = corner.snr_db;
      spec.level_shift = static_cast<int>(env.rng.below(8));
      specs.push_back(spec);
    }
  }
  run_job_list(env, specs, "corner channels");
}

// Larger shapes

TB_TEST(job_8x8_256qam, 4000000) {
  JobSpec spec = job_shape(8, 8, 8, 12, 60, 6, 6);
  spec.snr_db = 30;
  run_job(env, spec, "8x8 256-QAM");
}

TB_TEST(job_4x4_64qam, 4000000) {
  JobSpec spec = job_shape(4, 4, 6, 14, 150, 7);
  spec.snr_db = 25;
  run_job(env, spec, "4x4 64-QAM");
}

TB_TEST(job_3x3_16qam, 4000000) {
  JobSpec spec = job_shape(3, 3, 4, 12, 269, 4, 9);
  spec.snr_db = 20;
  spec.channel = Channel::kCorrelated;
  run_job(env, spec, "3x3 16-QAM");
}

TB_TEST(mix_shapes, 20000000) {
  const std::vector<std::pair<int, int>> shapes = {{2, 2}, {3, 3}, {4, 4}, {8, 8}, {5, 3},
                                                   {7, 7}, {1, 1}, {8, 1}, {6, 2}, {4, 3},
                                                   {8, 5}, {2, 1}};
  std::vector<JobSpec> specs;
  for (const auto& square : std::vector<std::pair<int, int>>{{2, 2}, {3, 3}, {4, 4}, {8, 8}}) {
    JobSpec spec;
    random_shape(spec, env.rng, {square});
    specs.push_back(spec);
  }
  for (int count = 0; count < 12; ++count) {
    JobSpec spec;
    random_shape(spec, env.rng, shapes);
    specs.push_back(spec);
  }
  for (JobSpec& spec : specs) {
    spec.prb_count = static_cast<int>(env.rng.range(1, 6));
    spec.prb_start = random_start(env, spec.prb_count);
    if (env.rng.chance(0.2)) {
      spec.channel = Channel::kCorrelated;
    }
  }
  env.rng.shuffle(specs);
  run_job_list(env, specs, "random shape mix");
}

// Slot job under the acceptance profile

TB_TEST(perf_slot, 1000000) {
  env.axi.profile = acceptance_profile();
  JobSpec spec = job_shape(8, 8, 8, 12, 0, kNumPrb, 6);
  spec.snr_db = 25;
  env.log.info("slot job: 273 PRBs, 8x8, 256-QAM, S = 12, two occasions");
  env.write(kRegCtrl, kCtrlEnable | kCtrlPerfClear);
  run_job(env, spec, "slot job");
  check_slot_perf(env, "slot job");
}

// AXI errors, abort, flush and soft reset

namespace {

enum class ErrorSite { kH, kNoise, kIq, kLlr, kSinr };

// A long job with an error response on one of its items, and a job of
// another shape in flight behind it that must stay bit-exact
void run_error_case(Env& env, ErrorSite site, uint8_t resp) {
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec victim = job_shape(2, 2, 4, 14, 30, 24, 7);
  place(victim, env.next_window(), env.rng);
  const uint32_t prb = static_cast<uint32_t>(victim.prb_start + 9 + env.rng.below(6));
  const uint32_t sym = static_cast<uint32_t>(env.rng.below(14));
  uint32_t addr = 0;
  bool read = true;
  switch (site) {
    case ErrorSite::kH:
      addr = victim.h_base + prb * victim.h_prb_stride + victim.h_occ_stride;
      break;
    case ErrorSite::kNoise:
      addr = victim.noise_base + prb * victim.noise_prb_stride;
      break;
    case ErrorSite::kIq:
      addr = victim.iq_base + sym * victim.iq_sym_stride + prb * victim.iq_prb_stride;
      break;
    case ErrorSite::kLlr:
      addr = victim.llr_base + sym * victim.llr_sym_stride + prb * victim.llr_prb_stride + 20;
      read = false;
      break;
    case ErrorSite::kSinr:
      addr = victim.sinr_base + prb * victim.sinr_prb_stride;
      read = false;
      break;
  }
  env.log.info(fmt("%s error on the %s at 0x%08x, PRB %u", resp == kRespSlverr ? "SLVERR" : "DECERR",
                   read ? "read" : "write", addr, prb));
  env.axi.add_error(ErrorRange{addr, addr, resp, read, !read});

  const int first = env.add_job(victim);
  env.expect_killed(first, read ? oyx::kStatusAxiReadError : oyx::kStatusAxiWriteError);
  JobSpec behind = job_shape(4, 2, 6, 12, 100, 5, 4);
  place(behind, env.next_window(), env.rng);
  const int second = env.add_job(behind);
  env.push(first);
  env.push(second);
  env.wait_all(kJobTimeout, "error case");
  env.axi.clear_errors();

  env.log.info("running a clean job after the error");
  run_job(env, job_shape(2, 2, 2, 12, 30, 6), "job after the error");
}

// Start a long job and wait for its first LLR writes
int start_long_job(Env& env) {
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec spec = job_shape(2, 2, 4, 14, 60, 40);
  place(spec, env.next_window(), env.rng);
  const int job = env.add_job(spec);
  env.push(job);
  const uint64_t deadline = env.cycle() + env.scaled(kJobTimeout);
  while (env.axi.stats.write_beats < 20 && env.cycle() < deadline) {
    env.tick();
  }
  if (env.axi.stats.write_beats < 20) {
    env.log.error("the long job never started writing");
    throw TestAbort();
  }
  return job;
}

}  // namespace

TB_TEST(err_read_h, 4000000) { run_error_case(env, ErrorSite::kH, kRespSlverr); }

TB_TEST(err_read_noise, 4000000) { run_error_case(env, ErrorSite::kNoise, kRespDecerr); }

TB_TEST(err_read_iq, 4000000) { run_error_case(env, ErrorSite::kIq, kRespSlverr); }

TB_TEST(err_write_llr, 4000000) { run_error_case(env, ErrorSite::kLlr, kRespDecerr); }

TB_TEST(err_write_sinr, 4000000) { run_error_case(env, ErrorSite::kSinr, kRespSlverr); }

TB_TEST(abort_mid_job, 4000000) {
  const int victim = start_long_job(env);
  env.log.info("disabling, queueing a second job and aborting");
  env.write(kRegCtrl, 0);
  JobSpec next = job_shape(2, 1, 8, 12, 3, 4, 6);
  place(next, env.next_window(), env.rng);
  const int queued = env.add_job(next);
  env.push(queued);
  env.expect_reg(kRegStatus, (1u << 8) | (1u << 16) | 1u, "STATUS before the abort", 0x1F1F01);
  env.write(kRegCtrl, kCtrlAbort);
  env.expect_killed(victim, oyx::kStatusAborted);
  env.wait_level(1, kJobTimeout, "aborted job");
  env.pop_record();
  env.expect_reg(kRegStatus, 1u << 8, "STATUS after the abort");

  env.log.info("enabling; the queued job must run normally");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kJobTimeout, "job after the abort");
}

TB_TEST(abort_enabled, 4000000) {
  const int victim = start_long_job(env);
  env.log.info("aborting with ENABLE kept set");
  env.write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  env.expect_killed(victim, oyx::kStatusAborted);
  env.wait_all(kJobTimeout, "aborted job");
  env.log.info("running a job after the abort");
  run_job(env, job_shape(3, 2, 4, 12, 7, 4, 3), "job after the abort");
}

TB_TEST(flush_queue, 2000000) {
  env.log.info("queueing five descriptors while disabled, then flushing");
  const uint64_t reads_before = env.axi.stats.read_bursts;
  for (int count = 0; count < 5; ++count) {
    const int job = env.add_job(count == 2 ? invalid_job(env) : tiny_job(env, true));
    env.jobs[job].expected_status = oyx::kStatusFlushed;
    env.push(job);
  }
  env.write(kRegCtrl, kCtrlFlush);
  env.wait_all(kJobTimeout, "flushed descriptors");
  if (env.axi.stats.read_bursts != reads_before || env.axi.stats.write_bursts != 0) {
    env.log.error("flushed descriptors made bus traffic");
  }
  env.expect_reg(kRegIrqStatus, kIrqDone | kIrqError, "IRQ_STATUS after the flush");
  env.expect_reg(kRegStatus, 0, "STATUS after the flush");
  env.log.info("running a job after the flush");
  run_job(env, tiny_job(env, false), "job after the flush");
}

namespace {

// Start a long job and wait until it writes LLRs
int start_writing_job(Env& env) {
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec spec = job_shape(2, 2, 4, 14, 60, 40);
  place(spec, env.next_window(), env.rng);
  const int job = env.add_job(spec);
  const uint64_t beats = env.axi.stats.write_beats + 20;
  env.push(job);
  const uint64_t deadline = env.cycle() + env.scaled(kJobTimeout);
  while (env.axi.stats.write_beats < beats && env.cycle() < deadline) {
    env.tick();
  }
  if (env.axi.stats.write_beats < beats) {
    env.log.error("the long job never started writing");
    throw TestAbort();
  }
  return job;
}

// Check that every queued descriptor posted FLUSHED with the tag alone, in
// push order, behind the record of the running job
void check_flushed(Env& env, int running, const std::vector<int>& queued) {
  uint64_t last = env.jobs[running].pop_cycle;
  for (const int index : queued) {
    const Job& job = env.jobs[index];
    if (!job.popped) {
      env.log.error(fmt("no record for %s", job.spec.describe().c_str()));
      continue;
    }
    const uint32_t word0 = job.spec.tag | (static_cast<uint32_t>(oyx::kStatusFlushed) << 16);
    if (job.record[0] != word0) {
      env.log.error(fmt("record of %s: word 0 is 0x%08x, expected 0x%08x",
                        job.spec.describe().c_str(), job.record[0], word0));
    }
    for (int word = 1; word < 8; ++word) {
      if (job.record[word] != 0) {
        env.log.error(fmt("record of %s: word %d is 0x%08x, expected 0",
                          job.spec.describe().c_str(), word, job.record[word]));
      }
    }
    if (job.pop_cycle <= last) {
      env.log.error(fmt("record of %s was popped out of push order", job.spec.describe().c_str()));
    }
    last = job.pop_cycle;
  }
}

}  // namespace

TB_TEST(flush_invalid_descriptor, 8000000) {
  for (const uint32_t command : {kCtrlFlush, kCtrlSoftReset}) {
    const bool soft = command == kCtrlSoftReset;
    const int running = start_writing_job(env);

    // Queue valid and invalid descriptors alternately with ENABLE clear
    env.log.info(fmt("queueing valid and invalid descriptors behind a running job, then %s",
                     soft ? "SOFT_RESET" : "FLUSH"));
    env.write(kRegCtrl, 0);
    std::vector<int> queued;
    for (int count = 0; count < 5; ++count) {
      const int job = env.add_job(count % 2 == 1 ? invalid_job(env) : tiny_job(env, true));
      env.jobs[job].expected_status = oyx::kStatusFlushed;
      env.push(job);
      queued.push_back(job);
    }
    env.expect_reg(kRegStatus, (5u << 8) | (1u << 16) | 1u, "STATUS before the command",
                   0x1F1F03);

    // Flush with ENABLE clear; the running job finishes or is killed ahead of them
    env.write(kRegCtrl, command);
    if (soft) {
      env.expect_killed(running, oyx::kStatusSoftReset);
    }
    env.wait_all(4 * kJobTimeout, soft ? "soft reset records" : "flush records");
    if (soft) {
      wait_soft_reset_done(env);
    }
    check_flushed(env, running, queued);
    env.expect_reg(kRegStatus, 0, "STATUS after the command");
    env.expect_reg(kRegEntries, 0, "ENTRIES after the command");
    env.write(kRegIrqStatus, 0xF);
  }

  env.log.info("running a job after the flush and the soft reset");
  run_job(env, tiny_job(env, false), "job after the flush and the soft reset");
}

TB_TEST(soft_reset_mid_job, 4000000) {
  env.write(kRegIrqEnable, kIrqSoftResetDone);
  const int victim = start_long_job(env);
  env.log.info("disabling, queueing a second job and requesting a soft reset");
  env.write(kRegCtrl, 0);
  JobSpec next = job_shape(2, 2, 2, 1, 5, 2);
  place(next, env.next_window(), env.rng);
  const int queued = env.add_job(next);
  env.push(queued);
  env.write(kRegCtrl, kCtrlSoftReset);
  env.expect_killed(victim, oyx::kStatusSoftReset);
  env.jobs[queued].expected_status = oyx::kStatusFlushed;
  const uint32_t status = env.read(kRegStatus);
  if (status & OYX_STATUS_SOFT_RESET_ACTIVE) {
    bool slverr = false;
    env.write(kRegDescPush, 0, &slverr);
    if (!slverr) {
      env.log.error("push during a soft reset got no PSLVERR");
    }
  } else {
    env.log.info("the soft reset finished before a push could be tried");
  }
  env.wait_all(kJobTimeout, "soft reset records");
  wait_soft_reset_done(env);
  env.expect_reg(kRegIrqStatus, kIrqSoftResetDone, "IRQ_STATUS after the soft reset",
                 kIrqSoftResetDone);
  env.run(2);
  expect_irq(env, 1, 4, "SOFT_RESET_DONE enabled");
  env.expect_reg(kRegIrqEnable, kIrqSoftResetDone, "IRQ_ENABLE kept", 0xF);
  if (env.read(kRegPerfCycles) == 0) {
    env.log.error("PERF_CYCLES was cleared by the soft reset");
  }
  env.write(kRegIrqStatus, 0xF);
  env.log.info("running a job after the soft reset");
  run_job(env, job_shape(2, 2, 4, 12, 60, 5, 6), "job after the soft reset");
}

// Reset in the middle of traffic, then a clean job

TB_TEST(reset_mid_job, 2000000) {
  env.write(kRegCtrl, kCtrlEnable);
  JobSpec spec = job_shape(2, 2, 4, 14, 20, 20);
  place(spec, env.next_window(), env.rng);
  env.submit(spec);
  env.log.info("waiting for write traffic, then resetting");
  const uint64_t deadline = env.cycle() + env.scaled(kJobTimeout);
  while (env.axi.stats.write_beats < 10 && env.cycle() < deadline) {
    env.tick();
  }
  if (env.axi.stats.write_beats < 10) {
    env.log.error("the job never started writing");
    return;
  }
  pulse_reset(env, 4);
  env.expect_reg(kRegStatus, 0, "STATUS in the first cycle after reset");
  check_reset_values(env, "after a reset in mid-job");
  env.log.info("running the next job");
  run_job(env, job_shape(2, 2, 4, 12, 20, 6, 6), "job after reset");
}

}  // namespace tb

// Tests that kill surviving mutants

namespace tb {
namespace {

// Every record takes the IRQ bit of its own queue entry, across the wrap of the entry index
TB_TEST(reg_irq_each_entry, 2000000) {
  env.write(kRegCtrl, kCtrlEnable);
  const int count = kQueueEntries + 3;
  for (int index = 0; index < count; ++index) {
    const bool irq = (index % 3) != 1;
    env.submit(tiny_job(env, irq));
    env.wait_all(kJobTimeout, fmt("job %d", index));
    env.expect_reg(kRegIrqStatus, irq ? kIrqDone : 0,
                   fmt("IRQ_STATUS after job %d with IRQ %d", index, irq ? 1 : 0));
    env.write(kRegIrqStatus, kIrqDone);
  }
}

}  // namespace
}  // namespace tb
