# Oyonnax-MIMO

Oyonnax-MIMO is a linear MMSE uplink MIMO detector for up to 8 receive
antennas and 8 layers, written in SystemVerilog. For every PRB and DMRS
occasion it decomposes the channel stacked on sigma times the identity by
modified Gram-Schmidt, forms the square-root MMSE filter with its unbiasing
gain, and turns the data REs into 8-bit max-log LLRs for QPSK to 256-QAM.
A bit-exact C++ model ships with it.

```
            +----------+ descriptors +---------+  pairs  +---------+  rows  +----------+
 APB4 <---->| oyx_regs |------------>| oyx_job |-------->| oyx_aug |------->| oyx_qrd  |
 irq  <-----|  queues  |<------------|  slots  |         +---------+        |  8 lanes |
            +----------+   records   |  banks  |              |  ^          +----------+
                                     +---------+              v  |  rsqrt      |    ^
                                      |  commands        +-----------+        v    |
 AXI4 <----+-------------------+      v                  | oyx_rsqrt |<--+----------+
 256-bit   |      oyx_dma      |<-----+                  +-----------+   | oyx_filt |
           |  reads, writes,   |-- H, noise --> oyx_aug                  +----------+
           |  4 KB splitting   |-- IQ ------+                                 |
           +-------------------+            v                                 v
                     ^               +--------+   +-----------+      +----------+
                     +---------------|oyx_pack|<--| oyx_demap |<-----|  oyx_eq  |<-- oyx_fbuf
                        LLR, SINR    +--------+   +-----------+      | 16 MACs  |   (2 banks)
                                                                     +----------+
```

## Features

- Every shape from 1 x 1 to 8 x 8 (M antennas, N layers, N at most M),
  changed from job to job without draining the pipeline, with up to four
  jobs in flight and a 16-entry descriptor queue.
- QPSK, 16-, 64- and 256-QAM with the bit order of TS 38.211 section 5.1,
  one or two DMRS occasions, 1 to 14 data symbols, any PRB range of a
  273-PRB carrier.
- Dynamic column scaling by even shifts, a noise floor 60 dB below the
  strongest column, 24-bit QR words, per-row filter exponents, and a rule that
  zeroes layers and tasks that are singular.
- Per-layer SINR reports and SINR-scaled LLRs, saturated to 8 bits.
- APB4 register and descriptor port, 256-bit AXI4 master with 8 reads and 8
  writes outstanding, one level interrupt, performance counters.
- AXI errors, abort, flush and soft reset end each job with a completion
  record and leave the next job unaffected.

The ports, registers, memory layouts and records are specified in
[doc/interface.rst](doc/interface.rst), and the units and the exact
arithmetic in [doc/microarchitecture.rst](doc/microarchitecture.rst). The
register header for software is [sw/oyx_regs.h](sw/oyx_regs.h).

## Repository

| Folder | Contents |
|---|---|
| rtl/ | The design, one module per file, file lists oyx.f (synthesis) and oyx_sim.f (with the macro models) |
| rtl/macros/ | Simulation models of the ASAP7 register file macros |
| dv/model/ | Bit-exact C++ model |
| dv/py/ | NumPy, SciPy and py3gpp references, accuracy and range studies |
| dv/tb/ | Verilator harness and top-level tests |
| dv/unit/ | Unit testbenches of the DMA and of the QR engine with filter formation |
| dv/formal/ | SymbiYosys proofs |
| dv/mutants/ | Table of deliberate one-line test faults |
| doc/ | Specification, microarchitecture, design review, test plan |
| syn/ | Synthesis and layout configuration for the OpenROAD flow on ASAP7 |
| sw/ | Register header |

## Building and testing

You need Verilator 5, slang, Yosys with read_slang, Verible, a C++17 compiler
and Python 3 with NumPy, SciPy and py3gpp. The continuous integration script
installs the Python packages and runs everything:

```
bash .ci/run
```

It runs `make lint elab model accuracy corners test coverage formal mutants`
and ends with one line that counts the passed and failed tests and stages.
The targets are:

| Target | What it does |
|---|---|
| lint | Verilator -Wall and slang on the whole design, with and without SYNTHESIS, and the format check |
| elab | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| format | Verible format check of every RTL file |
| model | Self-test of the bit-exact model against double precision |
| accuracy | The model against floating point over 2,000 channels |
| corners | Rank-deficient, zero and weak-layer channels against floating point |
| ranges | Range of every internal quantity against its format |
| test | Unit testbenches and every top-level test of dv/tb/tests.txt |
| coverage | The top-level tests on a coverage build: lines, branches and the test plan's cover points |
| formal | SymbiYosys proofs of the descriptor queue, bank ownership, job slots and AXI counters |
| mutants | The mutant table, each fault applied to a copy and run against its test |
| synth, pnr | Synthesis and layout with the OpenROAD flow (outside CI) |

The top-level tests run with random AXI latency up to 200 cycles, random
ready gaps, random initial state and assertions on, and compare every byte of
memory and every completion record with the model.

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Slot job, 273 PRBs, 8 x 8, 256-QAM, 12 symbols, 2 occasions | at most 184,000 cycles | 161,079 cycles | make test (perf_slot) |
| QR engine busy in the slot job | at least 85% | 99.2% | make test (perf_slot) |
| Equalizer busy in the slot job | at least 85% | 97.6% | make test (perf_slot) |
| QR pair at 8 x 8 | at most 640 cycles | 561 cycles | make test (unit/qrd) |
| Mean equalized symbol error against NumPy MMSE | at most -40 dB | -55.8 dB | make accuracy |
| LLR sign agreement, bits with float LLR above 1 | at least 99.9% | 99.998% | make accuracy |
| Reported SINR against NumPy, 0 to 30 dB | within 0.5 dB | 0.14 dB worst | make accuracy |
| RTL lines and branches hit by the top-level tests | at least 90% | 100% and 100%, with the exclusions of dv/coverage_exclusions.txt | make coverage |
| Cover points of the test plan | all | 104 of 104 | make coverage |
| SymbiYosys proofs and covers | all pass | 14 of 14 (7 unbounded proofs, 2 bounded at depth 10 and 12, 5 covers) | make formal |
| Mutants of dv/mutants/table.md (deliberate test faults) | killed, at most 2 waived | 28 killed, 1 proved equivalent, 1 waived | make mutants |

## Known issues

Each line names a failing test, a missed target or a missing feature, and its
reason.

- Two equal columns at small noise: the filter of the two layers is -9.1 dB
  from floating point at the floored noise (make corners), because the
  residual of the second column is only a few LSBs of the 24-bit word. MSE
  and SINR are right, so the LLRs are scaled correctly.
- A column whose norm is below the smallest scaling shift, at zero noise:
  -14.5 dB on that layer (make corners), for the same reason.
- The LLR weight has 8 fraction bits, so 256-QAM layers below about -10 dB
  SINR get zero LLRs where floating point gives magnitudes up to 1.5 nats.
- Register reads return most fields as they stood in the setup cycle of the
  read, one cycle earlier than the specified start of the access phase
  (CMPL_LEVEL and SOFT_RESET_ACTIVE already follow the rule). The tests
  meet_perf_clear, meet_abort_start and meet_soft_reset_start fail on this
  one-cycle disagreement. They are listed in dv/known_issues.txt, run in
  every CI run and do not fail it.
- The DMA does not use the kill signal yet, so a drained job still reads
  its remaining H, noise and IQ items (never outside its own items) instead
  of supplying them without data.
- The demapper stalls its whole pipeline with one enable, which fans out to
  about 3,400 flops and needs buffering in layout.
- The descriptor queue is a 16 x 512 register file with a 512-flop window,
  four times the bits of the 256 x 32 queue of the plan, so that the window
  keeps its contents after a push.
- The read credit bound and the write buffer level of the DMA are proved
  only to depth 10 and 12 (make formal), too shallow to fill a buffer, so
  they are smoke checks. The other proofs are unbounded.
- make synth and make pnr are configured in syn/, but no synthesis or layout
  figure of the whole block has been reported yet.
