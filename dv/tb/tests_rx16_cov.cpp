// Directed coverage tests of the 16-antenna build

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;
constexpr int kLargestM = 16;
constexpr uint32_t kIqReBytes = 64;

void require_rx16(Env& env) {
  check_build(env);
  if (kBuildMaxM < kLargestM) {
    env.log.error("this test needs the 16-antenna build (RX16=1)");
    throw TestAbort();
  }
}

// Lay the IQ items of a job one to a 4 KB page, each crossing the page end
// just before RE `re`, so that no RE is split
void cut_iq_before_re(JobSpec& spec, int re) {
  const uint32_t crossing = static_cast<uint32_t>(re) * kIqReBytes;
  spec.iq_sym_stride = kPageBytes;
  spec.iq_prb_stride = kPageBytes * kMaxSymbols;
  spec.iq_base = (spec.iq_base & ~(kPageBytes - 1)) + kPageBytes - crossing;
}

}  // namespace

// Full queue of 16x8 and 1x1 jobs, window writes and a push while full, OVERFLOW
// through irq_o, and IQ items cut at 4 KB between two REs

TB_TEST(rx16_queue_full, 8000000) {
  require_rx16(env);
  env.write(kRegIrqEnable, kIrqOverflow);

  // Queue 16x8 and 1x1 jobs in turn while disabled
  env.log.info("queueing 8 one-PRB 16x8 jobs, each followed by a 1x1 job, while disabled");
  int last = -1;
  for (int entry = 0; entry < kQueueEntries; ++entry) {
    JobSpec spec;
    if (entry % 2 == 0) {
      const int s = entry % 4 == 0 ? 12 : 2;
      spec = job_shape(16, 8, random_qm(env), s, entry / 2, 1, entry % 4 == 0 ? 6 : 1);
      spec.snr_db = 25;
      place(spec, env.next_window(), env.rng);
      const int re = 1 + (entry / 2) % 11;
      cut_iq_before_re(spec, re);
      env.log.info(fmt("16x8 job with its IQ items cut at 4 KB before RE %d", re));
    } else {
      spec = job_shape(1, 1, random_qm(env), 1, random_start(env, 1), 1);
      spec.snr_db = 25;
      place(spec, env.next_window(), env.rng);
    }
    last = env.add_job(spec);
    env.push(last);
  }
  env.expect_reg(kRegEntries, 16, "ENTRIES with 16 queued");
  env.expect_reg(kRegStatus, 16u << 8, "STATUS with 16 queued");

  // Write every window word and push while full
  env.log.info("writing every window word while full, then pushing");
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
  env.run(2);
  if (env.pins.irq != 1) {
    env.log.error("irq_o is low with OVERFLOW set and enabled");
  }

  // Clear OVERFLOW and check that irq_o falls
  env.log.info("clearing OVERFLOW");
  env.write(kRegIrqStatus, kIrqOverflow);
  env.expect_reg(kRegIrqStatus, 0, "IRQ_STATUS after clearing OVERFLOW");
  env.run(2);
  if (env.pins.irq != 0) {
    env.log.error("irq_o is high after OVERFLOW was cleared");
  }
  env.write(kRegIrqEnable, 0);

  // Run the queued jobs, then push the window as it was when the queue became full
  env.log.info("running the 16 jobs");
  env.write(kRegCtrl, kCtrlEnable);
  env.wait_all(kTimeout * kQueueEntries, "16 queued jobs");
  env.log.info("pushing the window unchanged since the queue became full");
  const int repeat = env.add_job(env.jobs[last].spec, false);
  env.push(repeat, true, false);
  env.wait_all(kTimeout, "repeated job");
}

// INTERP jobs with linear weights at every M from 9 to 16, so that the last
// lane cycle of a filter row uses each of 1 to 4 mixing lanes

TB_TEST(rx16_interp_lanes, 20000000) {
  require_rx16(env);
  env.write(kRegCtrl, kCtrlEnable);
  std::vector<JobSpec> specs;
  for (int m = 9; m <= kLargestM; ++m) {
    const int n = static_cast<int>(env.rng.range(1, 8));
    const int s = static_cast<int>(env.rng.range(3, 12));
    const int count = static_cast<int>(env.rng.range(1, 2));
    JobSpec spec = job_shape(m, n, random_qm(env), s, random_start(env, count), count);
    spec.two_occ = true;
    spec.interp = true;
    spec.split = static_cast<int>(env.rng.below(16));
    linear_weights(spec, s, 0, s + 1);
    spec.snr_db = static_cast<double>(env.rng.range(10, 30));
    env.log.info(fmt("INTERP %dx%d, %d symbols, last lane cycle of a row on %d lanes", m, n, s,
                     (m - 1) % 4 + 1));
    specs.push_back(spec);
  }
  run_job_list(env, specs, "INTERP jobs at M from 9 to 16");
}

}  // namespace tb
