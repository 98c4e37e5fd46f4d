// Top-level tests of requests that meet in one cycle

#include <algorithm>
#include <map>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;
constexpr uint32_t kWindowMask = 0xFF000000u;

int record_status(const Job& job) { return static_cast<int>((job.record[0] >> 16) & 0xF); }

std::string edge_text(uint64_t at, uint64_t event) {
  const long long offset = static_cast<long long>(at) - static_cast<long long>(event);
  return fmt("cycle %llu (%+lld)", static_cast<unsigned long long>(at), offset);
}

// Push a job with IRQ set, so that the edge of its posting shows on irq_o
int start_irq_job(Env& env, JobSpec spec) {
  env.write(kRegIrqEnable, kIrqDone);
  env.write(kRegCtrl, kCtrlEnable);
  spec.irq = true;
  const int job = add_placed(env, spec);
  env.push(job);
  return job;
}

// Bus handshakes of one job, in the order of their cycles
struct Handshake {
  uint32_t addr;
  int len;
  uint64_t cycle;
};

struct Traffic {
  std::vector<Handshake> reads;
  std::vector<Handshake> writes;
};

void watch_traffic(Env& env, uint32_t window, Traffic& traffic) {
  env.axi.on_read_beat = [&traffic, window](uint8_t, uint32_t addr, uint8_t, uint64_t cycle) {
    if ((addr & kWindowMask) == window) {
      traffic.reads.push_back(Handshake{addr, 0, cycle});
    }
  };
  env.axi.on_write_response = [&traffic, window](uint32_t addr, int len, uint8_t, uint64_t cycle) {
    if ((addr & kWindowMask) == window) {
      traffic.writes.push_back(Handshake{addr, len, cycle});
    }
  };
}

uint32_t first_beat(const Handshake& burst) { return burst.addr / kBeatBytes; }

// A read beat whose address is read only once by the job
bool unique_read(const Traffic& traffic, const Handshake& beat) {
  return std::count_if(traffic.reads.begin(), traffic.reads.end(), [&](const Handshake& other) {
           return other.addr / kBeatBytes == beat.addr / kBeatBytes;
         }) == 1;
}

// A write burst that shares no beat with a burst of the job answered before it, so that
// an error on its beats is the first write error of the job
bool lone_write(const Traffic& traffic, const Handshake& burst) {
  for (const Handshake& other : traffic.writes) {
    if (other.cycle >= burst.cycle) {
      continue;
    }
    const uint32_t low = std::max(first_beat(burst), first_beat(other));
    const uint32_t high = std::min(first_beat(burst) + burst.len, first_beat(other) + other.len);
    if (low <= high) {
      return false;
    }
  }
  return true;
}

// Index of the first item, from the middle outwards, that passes a check
template <typename Check>
int from_middle(size_t count, Check check) {
  const long middle = static_cast<long>(count / 2);
  for (long step = 0; step < 2 * static_cast<long>(count); ++step) {
    const long index = middle + (step % 2 ? (step + 1) / 2 : -(step / 2));
    if (index >= 0 && index < static_cast<long>(count) && check(static_cast<size_t>(index))) {
      return static_cast<int>(index);
    }
  }
  return -1;
}

ErrorRange read_error_at(const Handshake& beat, uint8_t resp) {
  const uint32_t low = beat.addr & ~static_cast<uint32_t>(kBeatBytes - 1);
  return ErrorRange{low, low + kBeatBytes - 1, resp, true, false};
}

ErrorRange write_error_at(const Handshake& burst, uint8_t resp) {
  const uint32_t low = burst.addr & ~static_cast<uint32_t>(kBeatBytes - 1);
  const uint32_t high = low + static_cast<uint32_t>(burst.len + 1) * kBeatBytes - 1;
  return ErrorRange{low, high, resp, false, true};
}

// First error event of a job window, or nullptr
const ErrorEvent* first_error(const Env& env, uint32_t window, bool read) {
  for (const ErrorEvent& event : env.axi.error_events) {
    if (event.read == read && (event.addr & kWindowMask) == window) {
      return &event;
    }
  }
  return nullptr;
}

}  // namespace

// ABORT in the cycle a job posts its record

TB_TEST(meet_abort_post, 4000000) {
  const JobSpec spec = job_shape(2, 2, 4, 2, static_cast<int>(env.rng.below(kNumPrb - 3)), 3);
  struct Outcome {
    uint64_t post = 0;
    int status = -1;
  };
  auto scenario = [&](int64_t abort_at, Outcome& out) {
    return [&spec, &out, abort_at](Env& run) {
      IrqWatch watch(run);
      const int job = start_irq_job(run, spec);
      if (abort_at >= 0) {
        write_at(run, static_cast<uint64_t>(abort_at), kRegCtrl, kCtrlEnable | kCtrlAbort);
      }
      out.post = watch.wait(kTimeout, "record of the job");
      if (abort_at >= 0 && out.post > static_cast<uint64_t>(abort_at)) {
        run.expect_killed(job, oyx::kStatusAborted);
      }
      run.wait_all(kTimeout, "job");
      out.status = record_status(run.jobs[job]);
      run_job_list(run, {job_shape(2, 1, 2, 2, 17, 2)}, "job after the abort");
    };
  };

  Outcome probe;
  if (!replay(env, "probe without ABORT", scenario(-1, probe))) {
    return;
  }
  const uint64_t post = probe.post;
  env.log.info(fmt("the record is posted at the edge of cycle %llu",
                   static_cast<unsigned long long>(post)));
  for (const int offset : {-1, 0, 1}) {
    const uint64_t at = post + offset;
    Outcome out;
    replay(env, fmt("ABORT at %s", edge_text(at, post).c_str()), scenario(at, out));
    const int want = offset < 0 ? oyx::kStatusAborted : oyx::kStatusOk;
    if (out.status != want || (offset >= 0 && out.post != post)) {
      env.log.error(fmt("ABORT at %s from the posting: record posted at cycle %llu with status "
                        "%d, expected status %d",
                        edge_text(at, post).c_str(), static_cast<unsigned long long>(out.post),
                        out.status, want));
    }
  }
}

// ABORT or SOFT_RESET in the cycle in which an AXI error of the same job counts

namespace {

void kill_meets_error(Env& env, uint32_t command, bool write_error,
                      const std::vector<int>& offsets = {-1, 0, 1}) {
  const int kill_status =
      (command & kCtrlSoftReset) ? oyx::kStatusSoftReset : oyx::kStatusAborted;
  const int error_status = write_error ? oyx::kStatusAxiWriteError : oyx::kStatusAxiReadError;
  const JobSpec spec = job_shape(2, 2, 4, 14, static_cast<int>(env.rng.below(kNumPrb - 8)), 8, 7);
  const JobSpec after = job_shape(3, 2, 2, 5, static_cast<int>(env.rng.below(kNumPrb - 3)), 3);
  const uint8_t resp = env.rng.chance(0.5) ? kRespSlverr : kRespDecerr;

  // Clean probe: the handshakes of the job and their cycles
  Traffic traffic;
  uint32_t window = 0;
  const bool probed = replay(env, "probe without errors", [&](Env& run) {
    window = run.window(0);
    watch_traffic(run, window, traffic);
    run.write(kRegCtrl, kCtrlEnable);
    run.push(add_placed(run, spec));
    run.wait_all(kTimeout, "clean job");
  });
  if (!probed) {
    return;
  }
  Handshake target{};
  ErrorRange range{};
  if (write_error) {
    const int index = from_middle(traffic.writes.size(), [&](size_t i) {
      return lone_write(traffic, traffic.writes[i]);
    });
    if (index < 0) {
      env.log.error("every write burst of the job shares a beat with an earlier one");
      return;
    }
    target = traffic.writes[index];
    range = write_error_at(target, resp);
  } else {
    const int index = from_middle(traffic.reads.size(), [&](size_t i) {
      return unique_read(traffic, traffic.reads[i]);
    });
    if (index < 0) {
      env.log.error("no read beat of the job is read only once");
      return;
    }
    target = traffic.reads[index];
    range = read_error_at(target, resp);
  }
  // The error counts in the cycle after its handshake, and the write in its access phase
  const uint64_t handshake = target.cycle;
  const uint64_t counted = handshake + 1;
  env.log.info(fmt("%s error on 0x%08x, accepted in cycle %llu, counts in cycle %llu",
                   write_error ? "write" : "read", target.addr,
                   static_cast<unsigned long long>(handshake),
                   static_cast<unsigned long long>(counted)));

  for (const int offset : offsets) {
    const uint64_t at = counted + offset;
    const int want = offset < 0 ? kill_status : error_status;
    replay(env, fmt("CTRL 0x%02x at %s from the error", command, edge_text(at, counted).c_str()),
           [&](Env& run) {
             run.axi.add_error(range);
             run.write(kRegCtrl, kCtrlEnable);
             const int job = add_placed(run, spec);
             run.push(job);
             write_at(run, at, kRegCtrl, kCtrlEnable | command);
             run.expect_killed(job, want);
             run.wait_all(kTimeout, "killed job");
             const ErrorEvent* event = first_error(run, run.window(0), !write_error);
             if (event == nullptr || event->cycle != handshake) {
               run.log.error(fmt("the run did not repeat the probe: error response at cycle %lld, "
                                 "expected %llu",
                                 event ? static_cast<long long>(event->cycle) : -1LL,
                                 static_cast<unsigned long long>(handshake)));
             }
             if (command & kCtrlSoftReset) {
               wait_soft_reset_done(run);
             }
             run.axi.clear_errors();
             run_job_list(run, {after}, "job after the kill");
           });
  }
}

}  // namespace

TB_TEST(meet_abort_read_error, 4000000) { kill_meets_error(env, kCtrlAbort, false); }

TB_TEST(meet_abort_write_error, 4000000) { kill_meets_error(env, kCtrlAbort, true); }

TB_TEST(meet_soft_reset_read_error, 4000000) { kill_meets_error(env, kCtrlSoftReset, false); }

TB_TEST(meet_soft_reset_write_error, 4000000) { kill_meets_error(env, kCtrlSoftReset, true); }

// ABORT and SOFT_RESET in one write rank SOFT_RESET first; the cycle in which the error
// counts is covered by the tests above
TB_TEST(meet_abort_soft_reset, 4000000) {
  kill_meets_error(env, kCtrlAbort | kCtrlSoftReset, false, {-1, 1});
}

// A read error and a write error of one job in the same cycle

TB_TEST(meet_read_write_error, 4000000) {
  for (int attempt = 0; attempt < 3; ++attempt) {
    const JobSpec spec =
        job_shape(2, 2, 2 + 2 * attempt, 14, static_cast<int>(env.rng.below(kNumPrb - 10)), 10);
    Traffic traffic;
    const bool probed = replay(env, fmt("probe %d without errors", attempt), [&](Env& run) {
      watch_traffic(run, run.window(0), traffic);
      run.write(kRegCtrl, kCtrlEnable);
      run.push(add_placed(run, spec));
      run.wait_all(kTimeout, "clean job");
    });
    if (!probed) {
      return;
    }

    // A cycle with a lone read beat and a lone write response of the job
    std::map<uint64_t, int> read_at;
    for (size_t i = 0; i < traffic.reads.size(); ++i) {
      if (unique_read(traffic, traffic.reads[i])) {
        read_at[traffic.reads[i].cycle] = static_cast<int>(i);
      }
    }
    const int index = from_middle(traffic.writes.size(), [&](size_t i) {
      return read_at.count(traffic.writes[i].cycle) != 0 && lone_write(traffic, traffic.writes[i]);
    });
    if (index < 0) {
      env.log.info("no cycle with both handshakes, trying another job");
      continue;
    }
    const Handshake burst = traffic.writes[index];
    const Handshake beat = traffic.reads[read_at[burst.cycle]];
    env.log.info(fmt("read beat 0x%08x and write burst 0x%08x both answer at cycle %llu",
                     beat.addr, burst.addr, static_cast<unsigned long long>(burst.cycle)));
    replay(env, "read and write error in one cycle", [&](Env& run) {
      run.axi.add_error(read_error_at(beat, kRespSlverr));
      run.axi.add_error(write_error_at(burst, kRespDecerr));
      run.write(kRegCtrl, kCtrlEnable);
      const int job = add_placed(run, spec);
      run.expect_killed(job, oyx::kStatusAxiReadError);
      run.push(job);
      run.wait_all(kTimeout, "job with two errors");
      const ErrorEvent* read = first_error(run, run.window(0), true);
      const ErrorEvent* write = first_error(run, run.window(0), false);
      if (read == nullptr || write == nullptr || read->cycle != burst.cycle ||
          write->cycle != burst.cycle) {
        run.log.error("the run did not repeat the probe: the two errors are not in one cycle");
      }
      run.axi.clear_errors();
      run_job_list(run, {job_shape(4, 4, 4, 3, 40, 2)}, "job after the errors");
    });
    return;
  }
  env.log.error("the harness found no cycle with a read beat and a write response of one job");
}

// PERF_CLEAR while the counters count

TB_TEST(meet_perf_clear, 4000000) {
  const JobSpec spec = job_shape(4, 4, 4, 2, static_cast<int>(env.rng.below(kNumPrb - 8)), 8);
  struct Outcome {
    uint64_t push = 0;
    uint64_t post = 0;
    uint32_t status = 0;
    uint32_t counters[3] = {};
  };
  // A run either clears the counters or reads STATUS with its access phase in cycle `at`
  auto scenario = [&](int64_t at, bool read_status, Outcome& out) {
    return [&spec, &out, at, read_status](Env& run) {
      IrqWatch watch(run);
      const int job = start_irq_job(run, spec);
      out.push = run.jobs[job].push_cycle;
      if (at >= 0 && read_status) {
        out.status = read_at(run, static_cast<uint64_t>(at), kRegStatus);
      } else if (at >= 0) {
        write_at(run, static_cast<uint64_t>(at), kRegCtrl, kCtrlEnable | kCtrlPerfClear);
      }
      out.post = watch.wait(kTimeout, "record of the job");
      run.wait_all(kTimeout, "job");
      run.run(20);
      out.counters[0] = run.read(kRegPerfCycles);
      out.counters[1] = run.read(kRegPerfQrBusy);
      out.counters[2] = run.read(kRegPerfEqBusy);
      run.log.info(fmt("PERF_CYCLES %u, PERF_QR_BUSY %u, PERF_EQ_BUSY %u", out.counters[0],
                       out.counters[1], out.counters[2]));
    };
  };

  Outcome probe;
  if (!replay(env, "probe without PERF_CLEAR", scenario(-1, false, probe))) {
    return;
  }
  const uint64_t post = probe.post;
  const uint64_t early = probe.push + (post - probe.push) / 4;
  env.log.info(fmt("BUSY ends with the posting at cycle %llu; PERF_CYCLES without a clear is %u",
                   static_cast<unsigned long long>(post), probe.counters[0]));

  // STATUS around the posting. A read returns the state of its setup cycle, so the record
  // shows in CMPL_LEVEL from the read whose access phase is two cycles after the posting.
  for (const int offset : {-1, 0, 1, 2, 3}) {
    const uint64_t at = post + offset;
    Outcome out;
    replay(env, fmt("STATUS read at %s from the posting", edge_text(at, post).c_str()),
           scenario(static_cast<int64_t>(at), true, out));
    env.log.info(fmt("STATUS with its access phase at %s from the posting reads 0x%08x",
                     edge_text(at, post).c_str(), out.status));
    const int jobs = status_jobs_active(out.status);
    const int want_jobs = offset <= 1 ? 1 : 0;
    if (jobs != want_jobs || status_cmpl_level(out.status) != 1 - want_jobs ||
        (out.status & OYX_STATUS_BUSY) != static_cast<uint32_t>(want_jobs)) {
      env.log.error(fmt("STATUS at %s from the posting reads 0x%08x, expected the job in %s",
                        edge_text(at, post).c_str(), out.status,
                        want_jobs ? "JOBS_ACTIVE with BUSY set" : "CMPL_LEVEL with BUSY clear"));
    }
  }

  // Clear with the access phase in cycle `at`. The count of that cycle is lost, so PERF_CYCLES
  // counts the busy cycles from at + 1 up to and including the posting cycle.
  std::vector<Outcome> outcomes;
  const std::vector<uint64_t> edges = {early, early + 1, post - 1, post, post + 1};
  for (const uint64_t at : edges) {
    Outcome out;
    replay(env, fmt("PERF_CLEAR at %s from the posting", edge_text(at, post).c_str()),
           scenario(static_cast<int64_t>(at), false, out));
    const uint32_t want = at < post ? static_cast<uint32_t>(post - at) : 0;
    if (out.post != post) {
      env.log.error(fmt("the run did not repeat the probe: posting at %llu, probe %llu",
                        static_cast<unsigned long long>(out.post),
                        static_cast<unsigned long long>(post)));
    }
    if (out.counters[0] != want) {
      env.log.error(fmt("PERF_CLEAR at %s from the posting: PERF_CYCLES reads %u, expected %u",
                        edge_text(at, post).c_str(), out.counters[0], want));
    }
    if (at + 1 >= post && (out.counters[1] != 0 || out.counters[2] != 0)) {
      env.log.error(fmt("PERF_CLEAR at %s from the posting: PERF_QR_BUSY %u and PERF_EQ_BUSY %u "
                        "with an idle datapath, expected 0",
                        edge_text(at, post).c_str(), out.counters[1], out.counters[2]));
    }
    if (out.counters[1] > probe.counters[1] || out.counters[2] > probe.counters[2]) {
      env.log.error(fmt("PERF_CLEAR at %s from the posting: busy counters %u and %u exceed the "
                        "run without a clear (%u and %u)",
                        edge_text(at, post).c_str(), out.counters[1], out.counters[2],
                        probe.counters[1], probe.counters[2]));
    }
    outcomes.push_back(out);
  }
  for (int counter = 1; counter < 3; ++counter) {
    const uint32_t first = outcomes[0].counters[counter];
    const uint32_t second = outcomes[1].counters[counter];
    if (second > first || first > second + 1) {
      env.log.error(fmt("PERF_CLEAR one cycle apart in mid-job: busy counter %d reads %u and %u",
                        counter, first, second));
    }
  }
}

// Write 1 to an IRQ_STATUS bit in the cycle an event sets it

TB_TEST(meet_irq_w1c, 4000000) {
  const JobSpec spec = job_shape(2, 1, 8, 3, static_cast<int>(env.rng.below(kNumPrb - 3)), 3);

  // DONE, set by the posting of a record
  struct Outcome {
    uint64_t edge = 0;
    uint32_t irq_status = 0;
    uint8_t irq = 0;
  };
  auto done_case = [&](int64_t clear_at, Outcome& out) {
    return [&spec, &out, clear_at](Env& run) {
      IrqWatch watch(run);
      start_irq_job(run, spec);
      if (clear_at >= 0) {
        write_at(run, static_cast<uint64_t>(clear_at), kRegIrqStatus, kIrqDone);
      }
      out.edge = watch.wait(kTimeout, "record of the job");
      run.wait_all(kTimeout, "job");
      out.irq_status = run.read(kRegIrqStatus);
      out.irq = run.pins.irq;
    };
  };
  Outcome probe;
  if (!replay(env, "probe of DONE without a clear", done_case(-1, probe))) {
    return;
  }
  for (const int offset : {-1, 0, 1}) {
    const uint64_t at = probe.edge + offset;
    Outcome out;
    replay(env, fmt("DONE cleared at %s from the posting", edge_text(at, probe.edge).c_str()),
           done_case(static_cast<int64_t>(at), out));
    const uint32_t want = offset <= 0 ? kIrqDone : 0;
    if (out.edge != probe.edge || (out.irq_status & kIrqDone) != want ||
        out.irq != (want ? 1 : 0)) {
      env.log.error(fmt("W1C of DONE at %s from the posting: IRQ_STATUS 0x%x, irq_o %u, posting "
                        "at %llu; expected DONE %s",
                        edge_text(at, probe.edge).c_str(), out.irq_status, out.irq,
                        static_cast<unsigned long long>(out.edge), want ? "set" : "clear"));
    }
  }

  // SOFT_RESET_DONE, set by the end of a soft reset
  const JobSpec long_spec =
      job_shape(2, 2, 4, 14, static_cast<int>(env.rng.below(kNumPrb - 20)), 20);
  auto soft_case = [&](int64_t clear_at, Outcome& out) {
    return [&long_spec, &out, clear_at](Env& run) {
      run.write(kRegIrqEnable, kIrqSoftResetDone);
      run.write(kRegCtrl, kCtrlEnable);
      const int job = add_placed(run, long_spec);
      run.push(job);
      wait_for(run, [&run]() { return run.axi.stats.write_beats >= 4; }, kTimeout,
               "first writes of the job");
      IrqWatch watch(run);
      run.write(kRegCtrl, kCtrlEnable | kCtrlSoftReset);
      run.expect_killed(job, oyx::kStatusSoftReset);
      if (clear_at >= 0) {
        write_at(run, static_cast<uint64_t>(clear_at), kRegIrqStatus, kIrqSoftResetDone);
      }
      out.edge = watch.wait(kTimeout, "end of the soft reset");
      run.wait_all(kTimeout, "killed job");
      out.irq_status = run.read(kRegIrqStatus);
      out.irq = run.pins.irq;
    };
  };
  Outcome soft_probe;
  if (!replay(env, "probe of SOFT_RESET_DONE without a clear", soft_case(-1, soft_probe))) {
    return;
  }
  for (const int offset : {-1, 0, 1}) {
    const uint64_t at = soft_probe.edge + offset;
    Outcome out;
    replay(env,
           fmt("SOFT_RESET_DONE cleared at %s from the end",
               edge_text(at, soft_probe.edge).c_str()),
           soft_case(static_cast<int64_t>(at), out));
    const uint32_t want = offset <= 0 ? kIrqSoftResetDone : 0;
    if (out.edge != soft_probe.edge || (out.irq_status & kIrqSoftResetDone) != want ||
        out.irq != (want ? 1 : 0)) {
      env.log.error(fmt("W1C of SOFT_RESET_DONE at %s from the end of the soft reset: IRQ_STATUS "
                        "0x%x, irq_o %u, end at %llu; expected SOFT_RESET_DONE %s",
                        edge_text(at, soft_probe.edge).c_str(), out.irq_status, out.irq,
                        static_cast<unsigned long long>(out.edge), want ? "set" : "clear"));
    }
  }
}

// CMPL_POP in the cycle a record is posted

TB_TEST(meet_pop_post, 4000000) {
  const JobSpec first = job_shape(1, 1, 2, 1, static_cast<int>(env.rng.below(kNumPrb)), 1);
  const JobSpec second = job_shape(4, 2, 4, 12, static_cast<int>(env.rng.below(kNumPrb - 5)), 5);

  // An empty completion queue: the pop fails and the new record stays
  struct Outcome {
    uint64_t edge = 0;
    bool slverr = false;
  };
  auto empty_case = [&](int64_t pop_at, Outcome& out) {
    return [&second, &out, pop_at](Env& run) {
      IrqWatch watch(run);
      start_irq_job(run, second);
      if (pop_at >= 0) {
        write_at(run, static_cast<uint64_t>(pop_at), kRegCmplPop, 0, &out.slverr);
      }
      out.edge = watch.wait(kTimeout, "record of the job");
      const int level = status_cmpl_level(run.read(kRegStatus));
      if (level != 1) {
        run.log.error(fmt("CMPL_LEVEL is %d after the pop, expected the new record", level));
      }
      run.wait_all(kTimeout, "job");
    };
  };
  Outcome probe;
  if (!replay(env, "probe with an empty queue and no pop", empty_case(-1, probe))) {
    return;
  }
  for (const int offset : {-1, 0}) {
    const uint64_t at = probe.edge + offset;
    Outcome out;
    replay(env,
           fmt("pop of an empty queue at %s from the posting", edge_text(at, probe.edge).c_str()),
           empty_case(static_cast<int64_t>(at), out));
    if (!out.slverr || out.edge != probe.edge) {
      env.log.error(fmt("pop of an empty queue at %s from the posting: PSLVERR %d, posting at "
                        "%llu; expected PSLVERR",
                        edge_text(at, probe.edge).c_str(), out.slverr ? 1 : 0,
                        static_cast<unsigned long long>(out.edge)));
    }
  }

  // CMPL0 and IRQ_STATUS read around the posting return the state of their setup cycle
  for (const int offset : {0, 1, 2}) {
    const uint64_t at = probe.edge + offset;
    const bool seen = offset >= 2;
    for (const uint16_t addr : {kRegCmplBase, kRegIrqStatus}) {
      uint32_t value = 0;
      uint32_t want = 0;
      replay(env, fmt("read of 0x%03x at %s from the posting", addr,
                      edge_text(at, probe.edge).c_str()),
             [&](Env& run) {
               IrqWatch watch(run);
               const int job = start_irq_job(run, second);
               want = addr == kRegIrqStatus ? kIrqDone : run.jobs[job].spec.tag;
               value = read_at(run, at, addr);
               watch.wait(kTimeout, "record of the job");
               run.wait_all(kTimeout, "job");
             });
      if (value != (seen ? want : 0u)) {
        env.log.error(fmt("read of 0x%03x at %s from the posting returns 0x%08x, expected "
                          "0x%08x",
                          addr, edge_text(at, probe.edge).c_str(), value, seen ? want : 0u));
      }
    }
  }

  // One record present: the pop removes it and the new record stays
  auto full_case = [&](int64_t pop_at, Outcome& out) {
    return [&first, &second, &out, pop_at](Env& run) {
      run.write(kRegCtrl, kCtrlEnable);
      run.push(add_placed(run, first));
      run.wait_level(1, kTimeout, "first job");
      uint32_t words[8];
      for (int word = 0; word < 8; ++word) {
        words[word] = run.read(static_cast<uint16_t>(kRegCmplBase + 4 * word));
      }
      IrqWatch watch(run);
      start_irq_job(run, second);
      if (pop_at >= 0) {
        write_at(run, static_cast<uint64_t>(pop_at), kRegCmplPop, 0, &out.slverr);
        run.popped(words);
      }
      out.edge = watch.wait(kTimeout, "record of the second job");
      if (pop_at < 0) {
        run.pop_record();
      }
      run.wait_all(kTimeout, "second job");
    };
  };
  Outcome full_probe;
  if (!replay(env, "probe with one record and no pop", full_case(-1, full_probe))) {
    return;
  }
  for (const int offset : {-1, 0, 1}) {
    const uint64_t at = full_probe.edge + offset;
    Outcome out;
    replay(env,
           fmt("pop of one record at %s from the posting",
               edge_text(at, full_probe.edge).c_str()),
           full_case(static_cast<int64_t>(at), out));
    if (out.slverr || out.edge != full_probe.edge) {
      env.log.error(fmt("pop of one record at %s from the posting: PSLVERR %d, posting at %llu",
                        edge_text(at, full_probe.edge).c_str(), out.slverr ? 1 : 0,
                        static_cast<unsigned long long>(out.edge)));
    }
  }
}

// DESC_PUSH in the cycle a queued job starts

TB_TEST(meet_push_start, 8000000) {
  constexpr int kQueued = kQueueEntries - 1;
  constexpr int kSweep = 16;
  std::vector<JobSpec> specs;
  const std::vector<std::pair<int, int>> shapes = {{1, 1}, {2, 1}, {2, 2}, {3, 2}};
  for (int count = 0; count < kQueued + 2; ++count) {
    const auto& dims = env.rng.pick(shapes);
    specs.push_back(job_shape(dims.first, dims.second, 2 * static_cast<int>(env.rng.range(1, 4)),
                              static_cast<int>(env.rng.range(1, 2)),
                              static_cast<int>(env.rng.below(kNumPrb - 2)), 2));
  }

  // Fill the queue to one below the limit while disabled, then enable
  auto prepare = [&specs](Env& run, std::vector<int>& jobs) {
    run.strict_levels = true;
    for (const JobSpec& spec : specs) {
      jobs.push_back(add_placed(run, spec));
    }
    for (int count = 0; count < kQueued; ++count) {
      run.push(jobs[count]);
    }
    write_window(run, jobs[kQueued]);
  };

  // Probe: the cycles in which DESC_LEVEL drops after ENABLE
  uint64_t enable_edge = 0;
  std::vector<uint64_t> starts;
  const bool probed = replay(env, "probe of the start cycles", [&](Env& run) {
    std::vector<int> jobs;
    prepare(run, jobs);
    run.write(kRegCtrl, kCtrlEnable);
    enable_edge = run.cycle() - 1;
    int level = kQueued;
    while (run.cycle() < enable_edge + kSweep + 4) {
      const int now = status_desc_level(run.read(kRegStatus));
      for (; level > now; --level) {
        starts.push_back(run.cycle());
      }
    }
    run.push(jobs[kQueued], true, false);
    run.wait_all(kTimeout * 4, "queued jobs");
  });
  if (!probed) {
    return;
  }
  if (starts.empty()) {
    env.log.error(fmt("no queued job started within %d cycles of ENABLE", kSweep));
    return;
  }
  for (const uint64_t seen : starts) {
    env.log.info(fmt("DESC_LEVEL dropped by the read ending at cycle %llu (ENABLE at %llu)",
                     static_cast<unsigned long long>(seen),
                     static_cast<unsigned long long>(enable_edge)));
  }

  // Push in every cycle that an access after the ENABLE write can reach; each push is
  // judged on ENTRIES before its cycle
  for (int offset = 2; offset <= kSweep; ++offset) {
    replay(env, fmt("push %d cycles after ENABLE", offset), [&](Env& run) {
      std::vector<int> jobs;
      prepare(run, jobs);
      run.write(kRegCtrl, kCtrlEnable);
      bool refused = false;
      write_at(run, enable_edge + offset, kRegDescPush, 0, &refused);
      if (refused) {
        run.log.error("push with 15 entries in use was refused");
      } else {
        run.accepted(jobs[kQueued]);
      }
      run.expect_reg(kRegEntries, kQueueEntries, "ENTRIES after the push");
      run.push(jobs[kQueued + 1], false);
      run.expect_reg(kRegIrqStatus, kIrqOverflow, "OVERFLOW after the refused push", kIrqOverflow);
      run.wait_all(kTimeout * 4, "queued jobs");
      run.push(jobs[kQueued + 1]);
      run.wait_all(kTimeout, "job after the full queue");
    });
  }
}

// ABORT or SOFT_RESET in the cycle a queued job starts

namespace {

// The first job is short and the next three are long, so the fifth starts when the first
// record is posted, far from any APB access. Each start is located by STATUS reads, one
// run per cycle, before the CTRL write is swept across it.
void kill_meets_start(Env& env, uint32_t command) {
  const bool soft = (command & kCtrlSoftReset) != 0;
  const int kill_status = soft ? oyx::kStatusSoftReset : oyx::kStatusAborted;
  const int queued_status = soft ? oyx::kStatusFlushed : oyx::kStatusOk;
  constexpr int kJobs = kMaxJobsActive + 1;
  constexpr int kEarly = 64;
  constexpr int kBefore = 3;
  constexpr int kAfter = 8;

  // Jobs and the one that follows the kill
  std::vector<JobSpec> specs;
  specs.push_back(job_shape(1, 1, 2, 1, static_cast<int>(env.rng.below(kNumPrb)), 1));
  specs[0].irq = true;
  for (int count = 1; count < kMaxJobsActive; ++count) {
    specs.push_back(job_shape(2, 2, 2 * static_cast<int>(env.rng.range(1, 4)), 4,
                              static_cast<int>(env.rng.below(kNumPrb - 3)), 3));
  }
  const std::vector<std::pair<int, int>> shapes = {{1, 1}, {2, 1}, {2, 2}, {3, 2}};
  const auto& dims = env.rng.pick(shapes);
  specs.push_back(job_shape(dims.first, dims.second, 2 * static_cast<int>(env.rng.range(1, 4)),
                            static_cast<int>(env.rng.range(1, 2)),
                            static_cast<int>(env.rng.below(kNumPrb - 2)), 2));
  const JobSpec after = job_shape(3, 2, 4, 2, static_cast<int>(env.rng.below(kNumPrb - 2)), 2);

  // One run: nothing, a STATUS read or the CTRL write with its access phase in cycle `at`
  enum class Action { kNone, kRead, kWrite };
  struct Outcome {
    uint64_t enable = 0;
    uint64_t post = 0;
    uint32_t status = 0;
  };
  auto scenario = [&](Action action, uint64_t at, const std::vector<int>& want, Outcome& out) {
    return [&specs, &after, want, &out, action, at, command, soft](Env& run) {
      run.strict_levels = true;
      run.write(kRegIrqEnable, kIrqDone);
      std::vector<int> jobs;
      for (const JobSpec& spec : specs) {
        jobs.push_back(add_placed(run, spec));
      }
      for (const int job : jobs) {
        run.push(job);
      }
      for (size_t index = 0; index < want.size(); ++index) {
        if (want[index] != oyx::kStatusOk) {
          run.expect_killed(jobs[index], want[index]);
        }
      }
      IrqWatch watch(run);
      run.write(kRegCtrl, kCtrlEnable);
      out.enable = run.cycle() - 1;
      if (action == Action::kRead) {
        out.status = read_at(run, at, kRegStatus);
      } else if (action == Action::kWrite) {
        write_at(run, at, kRegCtrl, kCtrlEnable | command);
      }
      out.post = watch.wait(kTimeout, "record of the first job");
      run.wait_all(kTimeout * kJobs, "jobs");
      if (soft) {
        wait_soft_reset_done(run);
      }
      run_job_list(run, {after}, "job after the CTRL write");
    };
  };

  // Probe: ENABLE edge and the posting of the first record
  Outcome probe;
  if (!replay(env, "probe without a CTRL write", scenario(Action::kNone, 0, {}, probe))) {
    return;
  }
  const uint64_t enable = probe.enable;
  const uint64_t post = probe.post;
  env.log.info(fmt("ENABLE written at cycle %llu, first record posted at cycle %llu",
                   static_cast<unsigned long long>(enable), static_cast<unsigned long long>(post)));

  // Read STATUS in every cycle of both windows
  std::map<uint64_t, uint32_t> status_at;
  std::vector<uint64_t> cycles;
  for (uint64_t at = enable + 2; at <= enable + kEarly; ++at) {
    cycles.push_back(at);
  }
  for (uint64_t at = post - kBefore; at <= post + kAfter; ++at) {
    if (at > enable + kEarly) {
      cycles.push_back(at);
    }
  }
  for (const uint64_t at : cycles) {
    Outcome out;
    if (!replay(env, fmt("STATUS read at %s from ENABLE", edge_text(at, enable).c_str()),
                scenario(Action::kRead, at, {}, out))) {
      return;
    }
    status_at[at] = out.status;
    const bool early = at <= enable + kEarly;
    env.log.info(fmt("STATUS read at %s from %s: DESC_LEVEL %d, JOBS_ACTIVE %d, CMPL_LEVEL %d",
                     edge_text(at, early ? enable : post).c_str(),
                     early ? "ENABLE" : "the posting", status_desc_level(out.status),
                     status_jobs_active(out.status), status_cmpl_level(out.status)));
  }

  // A read returns the state of its setup cycle, so a change that the read with its access
  // phase in cycle C is the first to show took effect at the end of cycle C - 2
  auto started = [&](uint64_t at) { return kJobs - status_desc_level(status_at.at(at)); };
  std::vector<uint64_t> starts(kJobs, 0);
  std::vector<bool> located(kJobs, false);
  for (const uint64_t at : cycles) {
    if (status_at.count(at - 1) == 0) {
      continue;
    }
    for (int job = started(at - 1); job < started(at); ++job) {
      starts[job] = at - 2;
      located[job] = true;
    }
  }
  const int before_first_access = started(enable + 2);
  for (int job = 0; job < kJobs; ++job) {
    if (located[job]) {
      env.log.info(fmt("job %d starts in %s from ENABLE", job,
                       edge_text(starts[job], enable).c_str()));
    } else if (job < before_first_access) {
      env.log.info(fmt("job %d starts before any access after ENABLE can reach it", job));
    } else {
      env.log.error(fmt("job %d starts outside the cycles read", job));
      return;
    }
  }
  if (status_cmpl_level(status_at.at(post + 1)) != 0 ||
      status_cmpl_level(status_at.at(post + 2)) != 1) {
    env.log.error(fmt("CMPL_LEVEL reads %d and %d one and two cycles after the posting, "
                      "expected 0 and 1",
                      status_cmpl_level(status_at.at(post + 1)),
                      status_cmpl_level(status_at.at(post + 2))));
  }
  if (status_cmpl_level(status_at.at(post + kAfter)) != 1) {
    env.log.error("a long job posted its record inside the sweep; the test needs longer jobs");
    return;
  }
  if (!located[kJobs - 1]) {
    env.log.error("the fifth job did not start near the first posting");
    return;
  }

  // The write in every cycle from one before to one after a start. A started job is
  // killed unless its record was posted by the end of that cycle; a job not yet started
  // is left queued, so it runs after ABORT and is flushed by SOFT_RESET.
  std::vector<uint64_t> writes;
  for (int job = 0; job < kJobs; ++job) {
    for (int offset = -1; located[job] && offset <= 1; ++offset) {
      const uint64_t at = starts[job] + offset;
      if (at >= enable + 2 && std::find(writes.begin(), writes.end(), at) == writes.end()) {
        writes.push_back(at);
      }
    }
  }
  std::sort(writes.begin(), writes.end());
  for (const uint64_t at : writes) {
    std::vector<int> want(kJobs);
    std::string text;
    for (int job = 0; job < kJobs; ++job) {
      const bool begun = job < before_first_access || (located[job] && starts[job] <= at);
      const bool posted = job == 0 && post <= at;
      want[job] = posted ? oyx::kStatusOk : begun ? kill_status : queued_status;
      text += fmt(" %d", want[job]);
    }
    env.log.info(fmt("CTRL 0x%02x at %s from ENABLE: expected statuses%s", command,
                     edge_text(at, enable).c_str(), text.c_str()));
    Outcome out;
    replay(env, fmt("CTRL 0x%02x at %s from ENABLE", command, edge_text(at, enable).c_str()),
           scenario(Action::kWrite, at, want, out));
  }
}

}  // namespace

TB_TEST(meet_abort_start, 20000000) { kill_meets_start(env, kCtrlAbort); }

TB_TEST(meet_soft_reset_start, 20000000) { kill_meets_start(env, kCtrlSoftReset); }

}  // namespace tb
