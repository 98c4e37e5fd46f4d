// Kills around a PRB boundary of the IQ reads

#include <algorithm>
#include <memory>
#include <set>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

enum class Cause { kAbort, kSoftReset, kReadError };

const char* cause_name(Cause cause) {
  switch (cause) {
    case Cause::kSoftReset:
      return "SOFT_RESET";
    case Cause::kReadError:
      return "H read SLVERR";
    default:
      return "ABORT";
  }
}

// A job whose PRB at `index` has its IQ items cut by a 4 KB boundary, so that
// its IQ read takes one more AR burst per symbol than the PRBs on either side
struct BoundaryCase {
  int m;
  int n;
  int qm;
  int s;
  int split;
  int prb_count;
  int index;
};

// Cycles swept before the ARVALID and after the handshake of each boundary
// burst, and the longest gap between two bursts that is swept whole
constexpr uint64_t kLead = 3;
constexpr uint64_t kLag = 3;
constexpr uint64_t kJoin = 12;

// Extra latency of H bursts, and latency of noise bursts, in the read error
// runs, so that an H burst is outstanding nearly all the time
constexpr int kSlowH = 300;
constexpr int kQuickNoise = 1;

// Longest hold of the ARID 0 beats before a read error
constexpr uint64_t kHoldLead = 40;

// An AR burst of the job, with the cycle of its last R beat for ARID 0
struct Burst {
  uint64_t valid;
  uint64_t accepted;
  uint8_t id;
  int prb;
  uint32_t addr;
  int len;
  bool h_item;
  uint64_t last_beat;
};

struct Trace {
  int job = -1;
  uint32_t window = 0;
  std::vector<Burst> bursts;
  size_t hn_beats = 0;
};

struct Probe {
  JobSpec placed;
  std::vector<Burst> bursts;
};

// One run: the probe when kill_at is below zero, else a kill counting in
// cycle kill_at. A read error goes on the next beat of the H burst at
// error_addr, which must be the oldest of ARID 0 in the cycle before. Where
// none is, ARID 0 sends no beat from hold_from on, a cycle in which one was.
struct Plan {
  Cause cause = Cause::kAbort;
  int64_t kill_at = -1;
  uint64_t hold_from = 0;
  uint32_t error_addr = 0;
};

struct Tally {
  int runs = 0;
  int failed = 0;
  int past_one_prb = 0;
  int past_seen_h = 0;
  int held = 0;
  int held_outside = 0;
};

// Lay the IQ items out PRB-major in symbol planes of whole 4 KB pages, and
// put a 4 KB boundary after half the beats of every item of PRB `prb`
void cut_iq_items(JobSpec& spec, int prb) {
  const uint32_t item = (static_cast<uint32_t>(kRePerPrb * iq_pitch(spec.m) * 4) + 31) / 32 * 32;
  const uint32_t before = item / kBeatBytes / 2 * kBeatBytes;
  const uint32_t prb_offset = static_cast<uint32_t>(prb) * item % kPageBytes;
  spec.iq_prb_stride = item;
  spec.iq_sym_stride = (kNumPrb * item + kPageBytes - 1) / kPageBytes * kPageBytes;
  spec.iq_base = (spec.iq_base & ~(kPageBytes - 1)) +
                 (2 * kPageBytes - before - prb_offset) % kPageBytes;
}

bool in_h_item(const JobSpec& spec, uint32_t addr) {
  const uint32_t bytes = static_cast<uint32_t>(spec.m * spec.n * 4);
  for (int prb = spec.prb_start; prb < spec.prb_start + spec.prb_count; ++prb) {
    for (int occ = 0; occ < (spec.two_occ ? 2 : 1); ++occ) {
      if (addr - h_item_addr(spec, prb, occ) < bytes) {
        return true;
      }
    }
  }
  return false;
}

JobSpec boundary_job(Env& env, const BoundaryCase& item, int qm, int prb_start, int prb_count) {
  JobSpec spec = job_shape(item.m, item.n, qm, item.s, prb_start, prb_count, item.split);
  spec.snr_db = static_cast<double>(env.rng.range(10, 30));
  return spec;
}

// Record every AR burst of the job with its ARVALID cycle, and the beats of
// its H and noise bursts, which return in order
void trace_reads(Env& run, const std::shared_ptr<Trace>& trace) {
  run.axi.on_read_request = [&run, trace](uint8_t id, uint32_t addr, int len, uint64_t cycle) {
    if ((addr & kWindowMask) != trace->window) {
      return;
    }
    const Job& job = run.jobs[trace->job];
    if (job.reads.empty() || job.reads.back().addr != addr) {
      run.log.error(fmt("AR burst 0x%08x was not given to the job of its window", addr));
      return;
    }
    const JobRead& read = job.reads.back();
    trace->bursts.push_back(Burst{read.cycle, cycle, id, read.prb, addr, len,
                                  id == kArIdHn && in_h_item(job.spec, addr), UINT64_MAX});
  };
  run.axi.on_read_beat = [trace](uint8_t id, uint32_t addr, uint8_t, uint64_t cycle) {
    if (id != kArIdHn || (addr & kWindowMask) != trace->window) {
      return;
    }
    size_t seen = 0;
    for (Burst& burst : trace->bursts) {
      if (burst.id != kArIdHn) {
        continue;
      }
      const size_t beats = static_cast<size_t>(burst.len + 1);
      if (trace->hn_beats < seen + beats) {
        if (trace->hn_beats == seen + beats - 1) {
          burst.last_beat = cycle;
        }
        break;
      }
      seen += beats;
    }
    ++trace->hn_beats;
  };
}

// The IQ bursts of the cut PRB and of the PRB on either side, in issue order
std::vector<Burst> boundary_bursts(const std::vector<Burst>& bursts, int cut_prb) {
  std::vector<Burst> chosen;
  for (const Burst& burst : bursts) {
    if (burst.id == kArIdIq && burst.prb >= cut_prb - 1 && burst.prb <= cut_prb + 1) {
      chosen.push_back(burst);
    }
  }
  return chosen;
}

// The last burst of the PRB before the cut one, every burst of the cut PRB
// and the first burst of the PRB after it
std::vector<Burst> edge_bursts(const std::vector<Burst>& bursts, int cut_prb) {
  const std::vector<Burst> around = boundary_bursts(bursts, cut_prb);
  std::vector<Burst> edges;
  for (size_t index = 0; index < around.size(); ++index) {
    const int prb = around[index].prb;
    const bool last_before =
        prb == cut_prb - 1 && (index + 1 == around.size() || around[index + 1].prb != prb);
    const bool first_after = prb == cut_prb + 1 && (index == 0 || around[index - 1].prb != prb);
    if (last_before || prb == cut_prb || first_after) {
      edges.push_back(around[index]);
    }
  }
  return edges;
}

// Cycles from kLead before each edge burst's ARVALID to kLag after its
// handshake, joined across gaps of up to kJoin cycles
std::vector<uint64_t> window_cycles(const std::vector<Burst>& bursts, int cut_prb) {
  std::set<uint64_t> cycles;
  uint64_t previous = 0;
  for (const Burst& burst : edge_bursts(bursts, cut_prb)) {
    uint64_t from = burst.valid - kLead;
    if (previous != 0 && from > previous && from - previous <= kJoin) {
      from = previous;
    }
    for (uint64_t cycle = from; cycle <= burst.accepted + kLag; ++cycle) {
      cycles.insert(cycle);
    }
    previous = burst.accepted + kLag;
  }
  return std::vector<uint64_t>(cycles.begin(), cycles.end());
}

// Lengthen the H bursts and shorten the noise bursts of the job
void slow_h_reads(Env& run, const std::shared_ptr<Trace>& trace) {
  run.axi.read_latency = [&run, trace](uint8_t id, uint32_t addr, int drawn) {
    if (id != kArIdHn || (addr & kWindowMask) != trace->window) {
      return drawn;
    }
    return in_h_item(run.jobs[trace->job].spec, addr) ? drawn + kSlowH : kQuickNoise;
  };
}

// Send no beat of ARID 0 from a cycle on
void hold_reads(Env& run, uint64_t from) {
  run.axi.hold_read = [&run, from](uint8_t id) { return id == kArIdHn && run.cycle() >= from; };
}

// IQ reads after the kill stay within one PRB of the last IQ address before
// it, or within the PRBs whose H had been requested, and every IQ item with a
// beat read before the kill is read in full
void check_killed_reads(Env& run, const JobSpec& spec, const std::vector<Burst>& bursts,
                        uint64_t at, Cause cause, Tally* tally) {
  const int last_prb = spec.prb_start + spec.prb_count - 1;
  int last_iq = -1;
  int h_before = -1;
  for (const Burst& burst : bursts) {
    if (burst.valid <= at) {
      int& reached = burst.id == kArIdIq ? last_iq : h_before;
      reached = std::max(reached, burst.prb);
    }
  }

  // H and noise reads of the pair after the last one before the kill may have
  // been requested before it, though their addresses came later
  const int pair_prbs = spec.two_occ ? 1 : 2;
  const int h_pair = (std::max(h_before, spec.prb_start) - spec.prb_start) / pair_prbs;
  const int h_pair_end = spec.prb_start + (h_pair + 2) * pair_prbs - 1;
  int h_after = -1;
  for (const Burst& burst : bursts) {
    if (burst.valid > at && burst.id == kArIdHn && burst.prb <= h_pair_end) {
      h_after = std::max(h_after, burst.prb);
    }
  }
  const int one_past = last_iq < 0 ? spec.prb_start : last_iq + 1;
  const int bound = std::min(last_prb, std::max({one_past, h_before, h_after}));

  int after = 0;
  int iq_after = -1;
  for (const Burst& burst : bursts) {
    if (burst.valid <= at || burst.id != kArIdIq) {
      continue;
    }
    ++after;
    iq_after = std::max(iq_after, burst.prb);
    if (burst.prb > bound) {
      run.log.error(fmt("IQ burst 0x%08x of PRB %d issued in cycle %llu, after the kill in cycle "
                        "%llu, is past PRB %d: the last IQ address before the kill was of PRB %d, "
                        "and H had reached PRB %d before it and PRB %d after it",
                        burst.addr, burst.prb, static_cast<unsigned long long>(burst.valid),
                        static_cast<unsigned long long>(at), bound, last_iq, h_before, h_after));
    }
  }
  if (iq_after > one_past) {
    ++tally->past_one_prb;
  }
  if (iq_after > std::max(one_past, h_before)) {
    ++tally->past_seen_h;
  }

  // Find IQ items left part read
  std::set<uint32_t> read;
  std::set<uint32_t> read_before;
  for (const Burst& burst : bursts) {
    for (int beat = 0; burst.id == kArIdIq && beat <= burst.len; ++beat) {
      const uint32_t index = burst.addr / kBeatBytes + static_cast<uint32_t>(beat);
      read.insert(index);
      if (burst.valid <= at) {
        read_before.insert(index);
      }
    }
  }
  const uint32_t item_bytes = static_cast<uint32_t>(kRePerPrb * iq_pitch(spec.m) * 4);
  for (int prb = spec.prb_start; prb <= last_prb; ++prb) {
    for (int sym = 0; sym < spec.s; ++sym) {
      const uint32_t addr = iq_item_addr(spec, prb, sym);
      bool started = false;
      int missing = 0;
      for (uint32_t beat = addr / kBeatBytes; beat <= (addr + item_bytes - 1) / kBeatBytes;
           ++beat) {
        started = started || read_before.count(beat) != 0;
        missing += read.count(beat) == 0 ? 1 : 0;
      }
      if (started && missing > 0) {
        run.log.error(fmt("IQ item of PRB %d symbol %d was partly read before the kill in cycle "
                          "%llu, and %d of its beats were never read",
                          prb, sym, static_cast<unsigned long long>(at), missing));
      }
    }
  }
  run.log.info(fmt("%s in cycle %llu: IQ had reached PRB %d and H PRB %d, %d IQ bursts after it "
                   "up to PRB %d (bound %d)",
                   cause_name(cause), static_cast<unsigned long long>(at), last_iq, h_before,
                   after, iq_after, bound));
}

std::function<void(Env&)> boundary_scenario(const BoundaryCase& item, const Plan& plan,
                                            Probe* out, Tally* tally) {
  return [item, plan, out, tally](Env& run) {
    run.axi.profile.arready_gap = 0.5;

    // Push the job alone, with the IQ items of one PRB cut at 4 KB
    run.write(kRegCtrl, kCtrlEnable);
    const int start = random_start(run, item.prb_count);
    JobSpec spec = boundary_job(run, item, item.qm, start, item.prb_count);
    place(spec, run.next_window(), run.rng);
    cut_iq_items(spec, start + item.index);
    const int job = run.add_job(spec);
    auto trace = std::make_shared<Trace>();
    trace->job = job;
    trace->window = spec.h_base & kWindowMask;
    trace_reads(run, trace);
    if (plan.cause == Cause::kReadError) {
      slow_h_reads(run, trace);
    }
    if (plan.hold_from != 0) {
      hold_reads(run, plan.hold_from);
    }
    run.push(job);

    if (plan.kill_at < 0) {
      run.wait_all(kScenarioJobTimeout, "job of the probe");
      out->placed = run.jobs[job].spec;
      out->bursts = trace->bursts;
      return;
    }

    // Kill the job with its cause counting in cycle kill_at
    const uint64_t at = static_cast<uint64_t>(plan.kill_at);
    if (plan.cause == Cause::kReadError) {
      run.expect_killed(job, oyx::kStatusAxiReadError);
      run.axi.force_read_beat(kArIdHn, at - 1, kRespSlverr);
      while (run.cycle() <= at) {
        run.tick();
      }
      run.axi.hold_read = nullptr;
      const bool placed = run.axi.read_forced() && run.axi.error_events.size() == 1 &&
                          run.axi.error_events[0].addr == plan.error_addr &&
                          run.axi.error_events[0].cycle == at - 1;
      if (!placed) {
        run.log.error(fmt("the SLVERR beat of H burst 0x%08x was not sent in cycle %llu",
                          plan.error_addr, static_cast<unsigned long long>(at - 1)));
        throw TestAbort();
      }
    } else {
      const bool soft = plan.cause == Cause::kSoftReset;
      run.expect_killed(job, soft ? oyx::kStatusSoftReset : oyx::kStatusAborted);
      write_at(run, at, kRegCtrl, kCtrlEnable | (soft ? kCtrlSoftReset : kCtrlAbort));
    }

    // Run the next job, at once behind an abort or error and after the soft reset
    if (plan.cause == Cause::kSoftReset) {
      run.wait_all(kScenarioJobTimeout, "record of the soft reset");
      wait_soft_reset_done(run);
    }
    const int qm = item.qm == 8 ? 2 : item.qm + 2;
    const int next_start = (start + item.prb_count + 7) % (kNumPrb - 2);
    run_job_list(run, {boundary_job(run, item, qm, next_start, 2)}, "job after the kill");
    run.axi.on_read_request = nullptr;
    run.axi.on_read_beat = nullptr;
    run.axi.read_latency = nullptr;

    check_killed_reads(run, run.jobs[job].spec, trace->bursts, at, plan.cause, tally);

    // A hold can move the IQ reads, so note whether the kill still fell in the window
    if (plan.hold_from != 0) {
      ++tally->held;
      const std::vector<uint64_t> moved =
          window_cycles(trace->bursts, run.jobs[job].spec.prb_start + item.index);
      if (std::find(moved.begin(), moved.end(), at) == moved.end()) {
        ++tally->held_outside;
        run.log.info(fmt("with ARID 0 held from cycle %llu the kill fell outside the window of "
                         "this run",
                         static_cast<unsigned long long>(plan.hold_from)));
      }
    }
  };
}

std::string describe_window(const std::vector<uint64_t>& window) {
  std::string text;
  size_t index = 0;
  while (index < window.size()) {
    size_t stop = index;
    while (stop + 1 < window.size() && window[stop + 1] == window[stop] + 1) {
      ++stop;
    }
    text += fmt("%s%llu to %llu", text.empty() ? "" : ", ",
                static_cast<unsigned long long>(window[index]),
                static_cast<unsigned long long>(window[stop]));
    index = stop + 1;
  }
  return text;
}

// The kill cycles of a probe, or none if the cut PRB did not take the most IQ
// bursts or no edge burst waited for ARREADY
std::vector<uint64_t> boundary_window(Env& env, const Probe& probe, int cut_prb) {
  const std::vector<Burst> bursts = boundary_bursts(probe.bursts, cut_prb);
  int counts[3] = {0, 0, 0};
  std::string timeline;
  for (const Burst& burst : bursts) {
    ++counts[burst.prb - cut_prb + 1];
    timeline += fmt(" PRB %d 0x%08x len %d at %llu+%llu,", burst.prb, burst.addr, burst.len,
                    static_cast<unsigned long long>(burst.valid),
                    static_cast<unsigned long long>(burst.accepted - burst.valid));
  }
  env.log.info(fmt("IQ bursts of PRBs %d to %d (ARVALID + ARREADY wait):%s", cut_prb - 1,
                   cut_prb + 1, timeline.c_str()));
  if (counts[1] <= counts[0] || counts[1] <= counts[2]) {
    env.log.error(fmt("PRBs %d, %d and %d took %d, %d and %d IQ bursts, the cut PRB should take "
                      "the most",
                      cut_prb - 1, cut_prb, cut_prb + 1, counts[0], counts[1], counts[2]));
    return {};
  }
  const std::vector<Burst> edges = edge_bursts(probe.bursts, cut_prb);
  const bool stalled = std::any_of(edges.begin(), edges.end(), [](const Burst& burst) {
    return burst.accepted > burst.valid;
  });
  if (!stalled) {
    env.log.error("no boundary burst waited for ARREADY");
    return {};
  }
  return window_cycles(probe.bursts, cut_prb);
}

// The burst at the head of ARID 0 in a cycle: the oldest accepted before it
// whose last beat was not sent before it
const Burst* hn_head(const std::vector<Burst>& bursts, uint64_t cycle) {
  for (const Burst& burst : bursts) {
    if (burst.id != kArIdHn) {
      continue;
    }
    if (burst.accepted >= cycle) {
      return nullptr;
    }
    if (burst.last_beat >= cycle) {
      return &burst;
    }
  }
  return nullptr;
}

// Plan a read error counting in cycle `at`: on the H burst at the head of
// ARID 0 in the cycle before, or else on the one that was at its head in the
// last cycle not long before, with ARID 0 held from then
bool plan_error(const Probe& probe, uint64_t at, Plan* plan) {
  plan->hold_from = 0;
  for (uint64_t cycle = at - 1; cycle + kHoldLead >= at && cycle > 0; --cycle) {
    const Burst* head = hn_head(probe.bursts, cycle);
    if (head != nullptr && head->h_item) {
      plan->error_addr = head->addr;
      plan->hold_from = cycle == at - 1 ? 0 : cycle;
      return true;
    }
  }
  return false;
}

void sweep_boundary(Env& env, Cause cause, const std::vector<BoundaryCase>& cases) {
  Tally tally;
  for (const BoundaryCase& item : cases) {
    const std::string what = fmt("%dx%d qm %d S %d%s, %d PRBs, IQ cut at PRB index %d", item.m,
                                 item.n, item.qm, item.s, item.split > 0 ? " two occasions" : "",
                                 item.prb_count, item.index);

    // Find the boundary bursts in a probe run, which every kill run repeats up to its kill
    Probe probe;
    Tally unused;
    if (!replay(env, fmt("probe of %s", what.c_str()),
                boundary_scenario(item, Plan{cause}, &probe, &unused))) {
      ++tally.failed;
      continue;
    }
    const int cut_prb = probe.placed.prb_start + item.index;
    env.log.info(fmt("%s: %s", what.c_str(), probe.placed.describe().c_str()));
    const std::vector<uint64_t> window = boundary_window(env, probe, cut_prb);
    if (window.empty()) {
      ++tally.failed;
      continue;
    }
    env.log.info(fmt("%s: %s on cycles %s (%zu runs)", what.c_str(), cause_name(cause),
                     describe_window(window).c_str(), window.size()));

    for (const uint64_t at : window) {
      Plan plan{cause, static_cast<int64_t>(at)};
      std::string label = fmt("%s in cycle %llu, %s", cause_name(cause),
                              static_cast<unsigned long long>(at), what.c_str());
      if (cause == Cause::kReadError) {
        if (!plan_error(probe, at, &plan)) {
          env.log.error(fmt("%s: no H burst was outstanding in the %llu cycles before", label.c_str(),
                            static_cast<unsigned long long>(kHoldLead)));
          ++tally.failed;
          continue;
        }
        label += fmt(" on H burst 0x%08x", plan.error_addr);
        if (plan.hold_from != 0) {
          label += fmt(", ARID 0 held from cycle %llu",
                       static_cast<unsigned long long>(plan.hold_from));
        }
      }
      ++tally.runs;
      if (!replay(env, label, boundary_scenario(item, plan, nullptr, &tally))) {
        ++tally.failed;
      }
    }
  }
  env.log.info(fmt("%s at the IQ PRB boundaries: %d runs, %d failed, %d with IQ reads more than "
                   "one PRB past the last IQ address, %d of them past the H addresses issued "
                   "before the kill",
                   cause_name(cause), tally.runs, tally.failed, tally.past_one_prb,
                   tally.past_seen_h));
  if (cause == Cause::kReadError) {
    env.log.info(fmt("%d runs held ARID 0 to keep an H burst at its head, and in %d of them the "
                     "IQ reads moved so that the kill fell outside the window of the run",
                     tally.held, tally.held_outside));
  }
}

// 8x4 with the cut early, while IQ runs ahead of the equalizer, 8x8 with the
// cut where IQ waits for buffer credits, 2x2 with two symbols and two
// occasions, and 1x1 with two-beat items cut one beat each side
const std::vector<BoundaryCase>& boundary_cases() {
  static const std::vector<BoundaryCase> cases = {
      {8, 4, 6, 1, 0, 12, 3},
      {8, 8, 8, 1, 0, 16, 12},
      {2, 2, 4, 2, 1, 10, 4},
      {1, 1, 2, 1, 0, 12, 6},
  };
  return cases;
}

// 16x8 jobs of two-beat REs: one symbol with the cut early and with the cut
// where IQ waits for buffer credits, and two symbols with two occasions
const std::vector<BoundaryCase>& wide_boundary_cases() {
  static const std::vector<BoundaryCase> cases = {
      {16, 8, 8, 1, 0, 16, 3},
      {16, 8, 6, 1, 0, 16, 13},
      {16, 8, 4, 2, 1, 10, 4},
  };
  return cases;
}

void sweep_wide_boundary(Env& env, Cause cause) {
  check_build(env);
  if (kBuildMaxM < 16) {
    env.log.error("this test needs the 16-antenna build (RX16=1)");
    throw TestAbort();
  }
  sweep_boundary(env, cause, wide_boundary_cases());
}

}  // namespace

TB_TEST(kill_iq_boundary_abort, 2000000) {
  sweep_boundary(env, Cause::kAbort, boundary_cases());
}

TB_TEST(kill_iq_boundary_soft_reset, 2000000) {
  sweep_boundary(env, Cause::kSoftReset, boundary_cases());
}

TB_TEST(kill_iq_boundary_read_error, 2000000) {
  sweep_boundary(env, Cause::kReadError, boundary_cases());
}

TB_TEST(kill_iq_boundary_rx16_abort, 2000000) { sweep_wide_boundary(env, Cause::kAbort); }

TB_TEST(kill_iq_boundary_rx16_soft_reset, 2000000) {
  sweep_wide_boundary(env, Cause::kSoftReset);
}

TB_TEST(kill_iq_boundary_rx16_read_error, 2000000) {
  sweep_wide_boundary(env, Cause::kReadError);
}

}  // namespace tb
