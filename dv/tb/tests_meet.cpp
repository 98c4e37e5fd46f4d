// Top-level tests of requests that meet in one cycle

#include <algorithm>
#include <map>

#include "scenario.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kTimeout = kScenarioJobTimeout;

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

// ABORT, SOFT_RESET or FLUSH in the cycle a queued job starts

namespace {

// The first job is short and the next three are long, so the fifth starts when the first
// record is posted, far from any APB access. Each start is located by STATUS reads, one
// run per cycle, before the CTRL write is swept across it.
void command_meets_start(Env& env, uint32_t command) {
  const bool soft = (command & kCtrlSoftReset) != 0;
  const bool flush = command == kCtrlFlush;
  const int started_status =
      soft ? oyx::kStatusSoftReset : flush ? oyx::kStatusOk : oyx::kStatusAborted;
  const int queued_status = soft || flush ? oyx::kStatusFlushed : oyx::kStatusOk;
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
      // A flushed descriptor never started, so it must leave memory untouched
      for (size_t index = 0; index < want.size(); ++index) {
        if (want[index] == oyx::kStatusFlushed) {
          run.jobs[jobs[index]].expected_status = oyx::kStatusFlushed;
        } else if (want[index] != oyx::kStatusOk) {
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
  // killed unless its record was posted by the end of that cycle, and FLUSH leaves it
  // running. A job not yet started runs after ABORT and is flushed by the other two.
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
      want[job] = posted ? oyx::kStatusOk : begun ? started_status : queued_status;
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

TB_TEST(meet_abort_start, 20000000) { command_meets_start(env, kCtrlAbort); }

TB_TEST(meet_soft_reset_start, 20000000) { command_meets_start(env, kCtrlSoftReset); }

TB_TEST(meet_flush_start, 20000000) { command_meets_start(env, kCtrlFlush); }

// ENABLE cleared while a descriptor waits for a job slot or for the records ahead of it

namespace {

enum class Probe { kNone, kRead, kWrite };

struct DisableOutcome {
  uint64_t enable = 0;
  uint64_t post = 0;
  uint32_t status = 0;
};

// Push every job with ENABLE clear and set ENABLE. Then read STATUS, or clear ENABLE, with
// the access phase in cycle `at`. After a clear the started jobs drain, the number of
// descriptors taken must lie in `taken`, and the rest must stay queued until ENABLE is set.
std::function<void(Env&)> disable_scenario(const std::vector<JobSpec>& specs, Probe probe,
                                           uint64_t at, std::pair<int, int> taken,
                                           DisableOutcome& out) {
  return [&specs, &out, probe, at, taken](Env& run) {
    constexpr uint64_t kHold = 3000;
    const int count = static_cast<int>(specs.size());
    run.strict_levels = true;
    run.write(kRegIrqEnable, kIrqDone);
    std::vector<int> jobs;
    for (const JobSpec& spec : specs) {
      jobs.push_back(add_placed(run, spec));
    }
    for (const int job : jobs) {
      run.push(job);
    }
    IrqWatch watch(run);
    run.write(kRegCtrl, kCtrlEnable);
    out.enable = run.cycle() - 1;
    if (probe == Probe::kRead) {
      out.status = read_at(run, at, kRegStatus);
    } else if (probe == Probe::kWrite) {
      write_at(run, at, kRegCtrl, 0);
    }
    out.post = watch.wait(kTimeout, "first record");
    if (probe != Probe::kWrite) {
      run.wait_all(kTimeout * count, "jobs");
      return;
    }

    // Drain the started jobs, then give a waiting descriptor time to be taken
    const uint64_t deadline = run.cycle() + run.scaled(kTimeout * count);
    while (status_jobs_active(run.read(kRegStatus)) != 0) {
      run.poll();
      if (run.cycle() > deadline) {
        run.log.error(fmt("watchdog: started jobs did not drain (%s)", run.state().c_str()));
        throw TestAbort();
      }
    }
    run.run(kHold);
    uint32_t status = run.read(kRegStatus);
    const int queued = status_desc_level(status);
    const int started = count - queued;
    run.log.info(fmt("ENABLE cleared at cycle %llu: %d of %d descriptors taken, %d queued",
                     static_cast<unsigned long long>(at), started, count, queued));
    if (started < taken.first || started > taken.second || status_jobs_active(status) != 0) {
      run.log.error(fmt("ENABLE cleared at cycle %llu: %d descriptors taken and STATUS 0x%08x, "
                        "expected %d to %d taken and none active",
                        static_cast<unsigned long long>(at), started, status, taken.first,
                        taken.second));
    }

    // Hold ENABLE clear and expect no start and no read
    const uint64_t reads = run.axi.stats.read_bursts;
    const uint64_t end = run.cycle() + kHold;
    while (run.cycle() < end) {
      status = run.read(kRegStatus);
      if (status_desc_level(status) != queued || status_jobs_active(status) != 0) {
        run.log.error(fmt("STATUS 0x%08x with ENABLE clear, expected DESC_LEVEL to stay at %d "
                          "and no job active",
                          status, queued));
        break;
      }
    }
    if (run.axi.stats.read_bursts != reads) {
      run.log.error(fmt("%llu read bursts with ENABLE clear and no job active",
                        static_cast<unsigned long long>(run.axi.stats.read_bursts - reads)));
    }
    while (run.pending() > queued) {
      run.poll();
    }
    run.expect_reg(kRegStatus, static_cast<uint32_t>(queued) << 8, "STATUS before ENABLE");

    // Set ENABLE again and run the rest
    run.write(kRegCtrl, kCtrlEnable);
    run.wait_all(kTimeout * count, "descriptors left queued");
  };
}

JobSpec small_spec(Env& env) {
  const std::vector<std::pair<int, int>> shapes = {{1, 1}, {2, 1}, {2, 2}, {3, 2}};
  const auto& dims = env.rng.pick(shapes);
  return job_shape(dims.first, dims.second, 2 * static_cast<int>(env.rng.range(1, 4)),
                   static_cast<int>(env.rng.range(1, 2)),
                   static_cast<int>(env.rng.below(kNumPrb - 2)), 2);
}

// Four jobs fill the slots and the fifth waits for the first record, which is short
void disable_waits_for_slot(Env& env) {
  constexpr int kEarly = 64;
  constexpr int kBefore = 3;
  constexpr int kAfter = 8;
  constexpr int kSweep = 16;
  const int waiting = kMaxJobsActive;
  std::vector<JobSpec> specs;
  specs.push_back(job_shape(1, 1, 2, 1, static_cast<int>(env.rng.below(kNumPrb)), 1));
  specs[0].irq = true;
  for (int count = 1; count < kMaxJobsActive; ++count) {
    specs.push_back(job_shape(2, 2, 2 * static_cast<int>(env.rng.range(1, 4)), 4,
                              static_cast<int>(env.rng.below(kNumPrb - 3)), 3));
  }
  for (int count = 0; count < 4; ++count) {
    specs.push_back(small_spec(env));
  }
  const int count = static_cast<int>(specs.size());

  // Probe: ENABLE edge and the posting of the first record
  DisableOutcome probe;
  if (!replay(env, "probe with ENABLE kept set",
              disable_scenario(specs, Probe::kNone, 0, {0, 0}, probe))) {
    return;
  }
  const uint64_t enable = probe.enable;
  const uint64_t post = probe.post;
  env.log.info(fmt("ENABLE written at cycle %llu, first record posted at cycle %llu",
                   static_cast<unsigned long long>(enable), static_cast<unsigned long long>(post)));
  if (post <= enable + kEarly + kBefore) {
    env.log.error("the first job posts its record too early; the test needs a longer first job");
    return;
  }

  // Read STATUS once with every slot taken and in every cycle around the posting
  std::map<uint64_t, uint32_t> status_at;
  std::vector<uint64_t> cycles = {enable + kEarly};
  for (uint64_t at = post - kBefore; at <= post + kAfter; ++at) {
    cycles.push_back(at);
  }
  for (const uint64_t at : cycles) {
    DisableOutcome out;
    if (!replay(env, fmt("STATUS read at %s from the posting", edge_text(at, post).c_str()),
                disable_scenario(specs, Probe::kRead, at, {0, 0}, out))) {
      return;
    }
    status_at[at] = out.status;
    env.log.info(fmt("STATUS read at %s from the posting: DESC_LEVEL %d, JOBS_ACTIVE %d, "
                     "CMPL_LEVEL %d",
                     edge_text(at, post).c_str(), status_desc_level(out.status),
                     status_jobs_active(out.status), status_cmpl_level(out.status)));
  }
  const uint32_t full = status_at.at(enable + kEarly);
  if (status_desc_level(full) != count - kMaxJobsActive ||
      status_jobs_active(full) != kMaxJobsActive) {
    env.log.error(fmt("STATUS reads 0x%08x %d cycles after ENABLE, expected every slot taken",
                      full, kEarly));
    return;
  }

  // A read returns the state of its setup cycle, so the first read to show the start
  // has its access phase two cycles after it
  auto started = [&](uint64_t at) { return count - status_desc_level(status_at.at(at)); };
  uint64_t start = 0;
  for (uint64_t at = post - kBefore + 1; at <= post + kAfter && start == 0; ++at) {
    if (started(at - 1) <= waiting && started(at) > waiting) {
      start = at - 2;
    }
  }
  if (start == 0 || started(post + kAfter) != waiting + 1) {
    env.log.error(fmt("job %d did not start alone near the first posting", waiting));
    return;
  }
  env.log.info(fmt("job %d starts in %s from the posting", waiting,
                   edge_text(start, post).c_str()));

  // Read STATUS later on, to find how long job 5 waits for a slot
  uint64_t waits_until = post + kAfter;
  for (const uint64_t late : {start + kSweep, start + 4 * kSweep, start + 16 * kSweep}) {
    DisableOutcome out;
    if (!replay(env, fmt("STATUS read at %s from job %d starting", edge_text(late, start).c_str(),
                         waiting),
                disable_scenario(specs, Probe::kRead, late, {0, 0}, out))) {
      return;
    }
    if (status_desc_level(out.status) != count - waiting - 1 ||
        status_jobs_active(out.status) != kMaxJobsActive) {
      env.log.info(fmt("STATUS reads 0x%08x at %s from job %d starting", out.status,
                       edge_text(late, start).c_str(), waiting));
      break;
    }
    waits_until = late;
  }

  // Clear ENABLE while job 4 waits, in the cycle it starts, and in every cycle of the sweep
  // while job 5 waits. ENABLE falls at the end of the access phase, so only a write whose
  // access phase is the start cycle itself lets job 4 start, and job 5 never starts.
  std::vector<uint64_t> writes = {enable + kEarly, start - 1, start};
  for (uint64_t at = start + 1; at + 2 <= waits_until && at <= start + kSweep; ++at) {
    writes.push_back(at);
  }
  for (const uint64_t late : {start + 4 * kSweep, start + 16 * kSweep}) {
    if (late + 2 <= waits_until) {
      writes.push_back(late);
    }
  }
  for (const uint64_t at : writes) {
    const int expected = at < start ? waiting : waiting + 1;
    const std::pair<int, int> taken{expected, expected};
    DisableOutcome out;
    replay(env, fmt("ENABLE cleared at %s from job %d starting", edge_text(at, start).c_str(),
                    waiting),
           disable_scenario(specs, Probe::kWrite, at, taken, out));
  }
}

// A long job runs and an invalid descriptor waits for its record, with two jobs behind
void disable_waits_for_records(Env& env) {
  constexpr int kEarly = 64;
  std::vector<JobSpec> specs;
  specs.push_back(job_shape(2, 2, 4, 4, static_cast<int>(env.rng.below(kNumPrb - 3)), 3));
  specs[0].irq = true;
  specs.push_back(job_shape(2, 2, 2, 1, 0, 0));
  specs.push_back(small_spec(env));
  specs.push_back(small_spec(env));

  DisableOutcome probe;
  if (!replay(env, "probe of the invalid descriptor with ENABLE kept set",
              disable_scenario(specs, Probe::kNone, 0, {0, 0}, probe))) {
    return;
  }
  const uint64_t post = probe.post;
  env.log.info(fmt("the first record is posted at cycle %llu, %llu cycles after ENABLE",
                   static_cast<unsigned long long>(post),
                   static_cast<unsigned long long>(post - probe.enable)));
  DisableOutcome out;
  if (!replay(env, "STATUS read while the invalid descriptor waits",
              disable_scenario(specs, Probe::kRead, probe.enable + kEarly, {0, 0}, out))) {
    return;
  }
  if (status_desc_level(out.status) != 3 || status_jobs_active(out.status) != 1) {
    env.log.error(fmt("STATUS reads 0x%08x %d cycles after ENABLE, expected one job started and "
                      "three descriptors queued",
                      out.status, kEarly));
    return;
  }

  // The invalid descriptor and the two behind it stay queued. ENABLE is still 1 in the
  // posting cycle, so a write with its access phase there may let the invalid one through.
  for (const uint64_t at : {probe.enable + kEarly, post - 1, post}) {
    const std::pair<int, int> taken{1, at == post ? 2 : 1};
    replay(env, fmt("ENABLE cleared at %s from the first posting", edge_text(at, post).c_str()),
           disable_scenario(specs, Probe::kWrite, at, taken, out));
  }
}

}  // namespace

TB_TEST(meet_disable_waiting, 20000000) {
  env.log.info("a descriptor waiting for a free job slot");
  disable_waits_for_slot(env);
  env.log.info("an invalid descriptor waiting for the record ahead of it");
  disable_waits_for_records(env);
}

// DESC window write with 16 descriptors queued, in the cycle a FLUSHED or
// INVALID_DESCRIPTOR record is posted or a queued job starts

namespace {

enum class Head { kFlushed, kInvalid, kStart };

void window_meets_head(Env& env, Head head) {
  const uint32_t command = head == Head::kFlushed ? kCtrlFlush : kCtrlEnable;
  std::vector<JobSpec> specs;
  for (int entry = 0; entry < kQueueEntries; ++entry) {
    specs.push_back(job_shape(entry % 2 ? 1 : 2, 1, 2, 1,
                              static_cast<int>(env.rng.below(kNumPrb)), 1));
  }
  if (head == Head::kInvalid) {
    specs[0].prb_count = 0;
  }

  // One run: nothing, a STATUS read or a DESC0 write with the access phase in cycle `at`.
  // The window is pushed again once the queue has drained, and the record's tag shows
  // whether the write reached it.
  struct Outcome {
    uint64_t command = 0;
    uint64_t post = 0;
    uint32_t status = 0;
  };
  auto scenario = [&](Probe probe, uint64_t at, bool landed, Outcome& out) {
    return [&specs, &out, probe, at, landed, command, head](Env& run) {
      run.strict_levels = true;
      run.write(kRegIrqEnable, kIrqDone);
      std::vector<int> jobs;
      for (const JobSpec& spec : specs) {
        jobs.push_back(add_placed(run, spec));
      }
      for (const int job : jobs) {
        run.push(job);
        if (head == Head::kFlushed) {
          run.jobs[job].expected_status = oyx::kStatusFlushed;
        }
      }
      const JobSpec last = run.jobs[jobs.back()].spec;
      JobSpec retagged = last;
      retagged.tag = static_cast<uint16_t>(last.tag ^ 0x00FF);
      const int kept = run.add_job(last, false);
      const int written = run.add_job(retagged, false);

      IrqWatch watch(run);
      run.write(kRegCtrl, command);
      out.command = run.cycle() - 1;
      if (probe == Probe::kRead) {
        out.status = read_at(run, at, kRegStatus);
      } else if (probe == Probe::kWrite) {
        bool slverr = false;
        write_at(run, at, kRegDescBase, run.jobs[written].words[0], &slverr);
        if (slverr || run.apb.waited() != 0) {
          run.log.error(fmt("DESC0 write with 16 descriptors queued: PSLVERR %d, %d wait "
                            "states, expected neither",
                            slverr ? 1 : 0, run.apb.waited()));
        }
      }
      if (head != Head::kStart) {
        out.post = watch.wait(kTimeout, "first record");
      }
      run.wait_all(kTimeout * 4, "queued descriptors");
      if (probe != Probe::kWrite) {
        return;
      }

      // Push the window unchanged
      const int expected = landed ? written : kept;
      run.log.info(fmt("pushing the window, expecting tag 0x%04x (write %s); the other tag is "
                       "0x%04x",
                       run.jobs[expected].spec.tag, landed ? "taken" : "ignored",
                       run.jobs[landed ? kept : written].spec.tag));
      run.write(kRegCtrl, kCtrlEnable);
      run.push(expected, true, false);
      run.wait_all(kTimeout, "job pushed from the window");
    };
  };

  const char* name = head == Head::kFlushed  ? "first FLUSHED record"
                     : head == Head::kInvalid ? "first INVALID_DESCRIPTOR record"
                                              : "first start";
  Outcome probe;
  if (!replay(env, fmt("probe of the %s", name), scenario(Probe::kNone, 0, false, probe))) {
    return;
  }
  const uint64_t first = probe.command + 2;

  // Find the start from STATUS reads, one run per cycle
  uint64_t event = probe.post;
  if (head == Head::kStart) {
    uint64_t last_full = 0;
    for (uint64_t at = first; at < first + 16 && event == 0; ++at) {
      Outcome out;
      if (!replay(env, fmt("STATUS read at %s from the CTRL write",
                           edge_text(at, probe.command).c_str()),
                  scenario(Probe::kRead, at, false, out))) {
        return;
      }
      if (status_desc_level(out.status) == kQueueEntries) {
        last_full = at;
      } else if (last_full + 1 == at) {
        event = at - 2;
      }
    }
    if (event == 0) {
      env.log.info("the first job starts before a read can follow the CTRL write");
      event = probe.command + 1;
    }
  }
  env.log.info(fmt("CTRL written at cycle %llu, %s at cycle %llu",
                   static_cast<unsigned long long>(probe.command), name,
                   static_cast<unsigned long long>(event)));

  // Check DESC_LEVEL in the setup cycles of the event and the one after
  for (const uint64_t at : {event + 1, event + 2}) {
    Outcome out;
    if (at < first) {
      continue;
    }
    if (!replay(env, fmt("STATUS read at %s from the %s", edge_text(at, event).c_str(), name),
                scenario(Probe::kRead, at, false, out))) {
      return;
    }
    const int level = status_desc_level(out.status);
    const int cmpl = status_cmpl_level(out.status);
    const bool before = at == event + 1;
    env.log.info(fmt("STATUS read at %s from the %s: DESC_LEVEL %d, JOBS_ACTIVE %d, "
                     "CMPL_LEVEL %d",
                     edge_text(at, event).c_str(), name, level, status_jobs_active(out.status),
                     cmpl));
    const bool right = before ? level == kQueueEntries
                              : level == kQueueEntries - 1 &&
                                    cmpl == (head == Head::kStart ? 0 : 1);
    if (!right) {
      env.log.error(fmt("STATUS with its setup cycle at %s from the %s reads 0x%08x",
                        edge_text(at - 1, event).c_str(), name, out.status));
    }
  }

  // DESC_LEVEL is 16 up to the setup cycle of the event, so only a posted record lets the
  // write in that cycle through
  for (uint64_t at = event - 1; at <= event + 2; ++at) {
    if (at < first) {
      env.log.info(fmt("a write with its setup cycle at %s from the %s cannot follow the "
                       "CTRL write",
                       edge_text(at - 1, event).c_str(), name));
      continue;
    }
    const bool landed = at - 1 > event || (at - 1 == event && head != Head::kStart);
    Outcome out;
    replay(env, fmt("DESC0 written with its setup cycle at %s from the %s",
                    edge_text(at - 1, event).c_str(), name),
           scenario(Probe::kWrite, at, landed, out));
  }
}

}  // namespace

TB_TEST(meet_window_full_post, 8000000) {
  env.log.info("16 descriptors flushed while disabled");
  window_meets_head(env, Head::kFlushed);
  env.log.info("16 descriptors queued behind an invalid one, then ENABLE");
  window_meets_head(env, Head::kInvalid);
  env.log.info("16 valid descriptors queued, then ENABLE");
  window_meets_head(env, Head::kStart);
}

}  // namespace tb
