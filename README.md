# Oyonnax-MIMO

Release 1.2, which adds filter interpolation between DMRS occasions. The
VERSION register reads 0x00010002, and the figures and layouts that are still
missing are listed under Known issues.

Oyonnax-MIMO is a linear MMSE uplink MIMO detector for up to 8 receive
antennas and 8 layers, written in SystemVerilog. For every PRB and DMRS
occasion it decomposes the channel stacked on sigma times the identity by
modified Gram-Schmidt, forms the square-root MMSE filter with its unbiasing
gain, and turns the data REs into 8-bit max-log LLRs for QPSK to 256-QAM.
In an interference-rejection combining (IRC) job it first whitens each PRB
with the Cholesky factor of its noise and interference covariance. With two
DMRS occasions, an interpolated job gives every data symbol its own mix of
the two occasions' filters. A bit-exact C++ model ships with it.

```
            +----------+ descriptors +---------+  pairs  +---------+  rows  +----------+
 APB4 <---->| oyx_regs |------------>| oyx_job |-------->| oyx_aug |------->| oyx_qrd  |
 irq  <-----|  queues  |<------------|  slots  |         +---------+        |  8 lanes |
            +----------+   records   |  banks  |              |  ^          +----------+
                                     +---------+              v  |  rsqrt      |    ^
                                      |  commands        +-----------+        v    |
 AXI4 <----+-------------------+      v                  | oyx_rsqrt |<--+----------+
 256-bit   |      oyx_dma      |<-----+                  +-----------+   | oyx_filt |
           |  reads, writes,   |-- H, noise, R --> oyx_wht --> oyx_aug   +----------+
           |  4 KB splitting   |-- IQ ------+                                 |
           +-------------------+            v                                 v
                     ^               +--------+   +-----------+      +----------+
                     +---------------|oyx_pack|<--| oyx_demap |<-----|  oyx_eq  |<-- oyx_fbuf
                        LLR, SINR    +--------+   +-----------+      | 16 MACs  |   (2 banks)
                                                                     +----------+
 oyx_wht also folds the whitening into the filter rows between oyx_filt and oyx_fbuf.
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
- Per-layer SINR reports, and LLRs scaled by a per-layer weight with a 16-bit
  mantissa and its own exponent, saturated to 8 bits.
- APB4 register and descriptor port, 256-bit AXI4 master with 8 reads and 8
  writes outstanding, one level interrupt, performance counters. Register
  reads return the state of the setup cycle. Writes with partial strobes are
  refused with PSLVERR. A window write or push waits at most 8 cycles while
  the previous push is copied into the queue.
- Interference-rejection combining, selected per job by descriptor bit IRC:
  a per-PRB M x M covariance is factored with floored pivots (by its
  diagonal when it is indefinite), the channel of every task is whitened
  with a per-task shift, the unchanged MMSE arithmetic runs on it, and the
  whitening is folded into the filter rows. MMSE jobs are bit-exact with
  release 1.0, and MMSE and IRC jobs mix back to back without draining.
- Filter interpolation between the two DMRS occasions, selected per job by
  descriptor bit INTERP, with a per-symbol weight of 0 to 128/128 in
  descriptor words 16 to 19. An interpolation stage in the equalizer mixes
  the two occasions' rows, exponents and LLR weights of each symbol into one
  of two symbol filters while the MAC array reads the other. Weights of 0 and
  128 copy one occasion exactly, and jobs without INTERP are bit-exact with
  release 1.1.
- AXI errors, abort, flush and soft reset end each job with a completion
  record and leave the next job unaffected.
- Pipelined for 384 MHz on ASAP7. The whole block meets the clock in
  synthesis, and every unit laid out so far meets it after routing. The
  equalizer and the demapper run without internal stalls, and the equalizer
  and the QR lanes form each complex product with three real multipliers.

The ports, registers, memory layouts and records are specified in
[doc/interface.rst](doc/interface.rst), the units and the exact arithmetic in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and synthesis and
layout in [doc/physical_design.rst](doc/physical_design.rst). The register
header for software is [sw/oyx_regs.h](sw/oyx_regs.h).

## Repository

| Folder | Contents |
|---|---|
| rtl/ | The design, one module per file, file lists oyx.f (synthesis) and oyx_sim.f (with the macro models) |
| rtl/macros/ | Simulation models of the ASAP7 register file macros |
| dv/model/ | Bit-exact C++ model |
| dv/py/ | NumPy, SciPy and py3gpp references, accuracy and range studies |
| dv/tb/ | Verilator harness and top-level tests |
| dv/unit/ | Unit testbenches of the DMA, of the QR engine with filter formation, and of the whitening unit |
| dv/formal/ | SymbiYosys proofs |
| dv/mutants/ | Table of deliberate one-line test faults |
| dv/gl/ | Gate-level checks of the synthesized netlist |
| doc/ | Specification, microarchitecture, physical design, design review, test plan |
| syn/ | Synthesis and layout configuration for the OpenROAD flow on ASAP7 |
| sw/ | Register header |

## Building and testing

You need Verilator 5, slang, Yosys with read_slang, Verible, SymbiYosys with
yices and bitwuzla, eqy, a C++17 compiler and Python 3 with NumPy, SciPy and
py3gpp. The gate-level checks also need Icarus Verilog, and synthesis and
layout need the OpenROAD flow scripts in $FLOW_HOME. The continuous
integration script installs what Debian and PyPI provide, stops on any other
missing tool, and runs the checks of every change:

```
bash .ci/run
```

It runs `make lint elab model accuracy corners test coverage formal mutants`
and ends with one line that counts the passed and failed tests and stages.
The targets are:

| Target | What it does |
|---|---|
| lint | Verilator -Wall and slang on the whole design (slang also with SYNTHESIS defined), and the format check |
| elab | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| format | Verible format check of every RTL file |
| model | Self-test of the bit-exact model against double precision |
| accuracy | The model against floating point over 2,000 channels |
| corners | Rank-deficient, zero and weak-layer channels against floating point |
| ranges | Range of every internal quantity against its format |
| test | Unit testbenches and every top-level test of dv/tb/tests.txt, then the reduced layout sizes: dv/unit/qrd at two lanes, and the jobs with N up to 2 of dv/tb/tests_reduced.txt on a top level with two QR lanes, one equalizer layer per cycle and one demapper layer, with doubled watchdogs |
| coverage | The top-level tests on a coverage build: lines, branches and the test plan's cover points |
| formal | SymbiYosys proofs of the descriptor queue, bank ownership, job slots, W slots and AXI counters |
| mutants | The mutant table, each fault applied to a copy and run against its test |
| synth, pnr | Synthesis and layout with the OpenROAD flow (outside CI) |
| pnr-table | Table of the laid-out units and parts from their reports, failing on one without a report or with a failed check |
| gl-test, gl-reset | The synthesized netlist of make synth runs job_2x2_qpsk_start in Verilator, and leaves reset from unknown state with every control output known in Icarus (outside CI) |

The top-level tests run with random AXI latency up to 200 cycles, random
ready gaps, random initial state and assertions on, and compare every byte of
memory and every completion record with the model.

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Slot job, 273 PRBs, 8 x 8, 256-QAM, 12 symbols, 2 occasions | at most 184,000 cycles | 161,265 cycles | make test (perf_slot) |
| QR engine busy in the slot job | at least 85% | 99.1% | make test (perf_slot) |
| Equalizer busy in the slot job | at least 85% | 97.5% | make test (perf_slot) |
| QR pair at 8 x 8 | at most 640 cycles | 561 cycles | make test (unit/qrd) |
| IRC slot job, same shape | at most 184,000 cycles | 161,736 cycles | make test (perf_slot_irc) |
| QR engine and equalizer busy in the IRC slot job | at least 85% each | 98.8% and 97.2% | make test (perf_slot_irc) |
| Interpolated slot job, same shape, weights of DMRS at slot symbols 2 and 11 | at most 184,000 cycles | 161,219 cycles | make test (perf_slot_interp) |
| QR engine and equalizer busy in the interpolated slot job | at least 85% each | 99.1% and 97.5% | make test (perf_slot_interp) |
| Mean equalized symbol error against NumPy MMSE, 2,000 channels | at most -40 dB | -55.8 dB | make accuracy |
| LLR sign agreement, bits with float LLR above 1 | at least 99.9% | 100.0000% of 664,781 bits | make accuracy |
| Reported SINR against NumPy, 0 to 30 dB | within 0.5 dB | 0.136 dB worst over 7,990 layers | make accuracy |
| LLRs output as zero whose float LLR is at least 1 unit | none | 3 of 889,509 (known issue) | make accuracy |
| IRC equalized symbol error against NumPy IRC, 2,000 PRBs with interference | at most -40 dB | -52.9 dB | make accuracy |
| IRC LLR sign agreement, bits with float LLR above 1 | at least 99.9% | 100.0000% of 702,574 bits | make accuracy |
| IRC reported SINR against NumPy, 0 to 30 dB | within 0.5 dB | 0.136 dB worst over 8,092 layers | make accuracy |
| Interpolated equalized symbol error against NumPy with the same mix, 2,000 PRBs changing within the slot | at most -40 dB | -55.4 dB | make accuracy |
| Interpolated LLR sign agreement, bits with float LLR above 1 | at least 99.9% | 99.9995% of 555,781 bits | make accuracy |
| Interpolation against the nearest occasion, error against the sent symbols at 20 to 30 dB SNR | lower at every nonzero Doppler, equal at 0 Hz with exact H | lower at 100 to 500 Hz (by 0.8 to 1.6 dB), and none of 190 PRBs differs at 0 Hz with exact H | make accuracy |
| RTL lines and branches hit by the top-level tests | at least 90% | 99.5% and 99.2%, with the exclusions of dv/coverage_exclusions.txt | make coverage |
| Cover points of the test plan | all | 143 of 143 reachable points hit, 16 listed as unreachable with reasons in dv/coverage_exclusions.txt | make coverage |
| SymbiYosys proofs and covers | all pass | 16 of 16: 10 unbounded proofs (k-induction), 6 covers at depth 24 to 48 | make formal |
| Mutants of dv/mutants/table.md (deliberate test faults) | killed, at most 2 waived | 43 rows: 39 killed, 2 proved equivalent by eqy, 2 waived. Rows 46 to 51 and the 13 rows moved by interpolation were run on the current RTL, the other 24 before it | make mutants |
| Whole block synthesized, worst setup slack at WC before placement | no negative slack | +12 ps, TNS 0 | make synth |
| oyx_wht standard-cell area against the block's | at most 10% | 16.1% (12,327 um2, SYNTH_UNIT=oyx_wht make synth, of 76,489 um2, known issue) | make synth |
| Area that filter interpolation adds, cells and macros | at most 4% of the block | about 3,370 of 87,078 um2 (3.9%), from the block before and after and the oyx_wht figures (doc/physical_design.rst) | make synth |
| Units routed with no DRC and no negative setup or hold slack at WC and BC | all 12 | 9 of 12 pass, 7 of them on the release 1.0 RTL. oyx_qrd, oyx_eq and oyx_wht are not routed (known issue) | make pnr |
| Netlist leaves reset from unknown state with every control output known | pass | pass, 203 cycles, on the release 1.1 netlist | make gl-reset |
| Netlist runs job_2x2_qpsk_start | pass | pass, 2,293 cycles, on the release 1.1 netlist | make gl-test |

make accuracy runs 2,000 channels on a fixed seed and 500 more with a 20 dB
layer power spread. The symbol error is taken over the 2,000, and the LLR and
SINR figures over all 2,500.

## Synthesis and layout

make synth synthesizes the whole block flat at the product size and times it
at the slow corner before placement. make pnr lays the block out unit by
unit from syn/config.mk and syn/constraint.sdc, and checks every net routed,
no router violation and no negative setup or hold slack at the slow and fast
corners. It lays out oyx_qrd with two lanes and oyx_eq with one layer per
cycle, and every other unit at its product size. oyx_qrd, oyx_eq and oyx_wht
are still above the 40,000 cells that make pnr accepts, so they are laid out
in parts cut from the product RTL. The constraints, the figures of every
unit and part and the RTL each was run on are given in
[doc/physical_design.rst](doc/physical_design.rst).

make pnr does not pass. Nine units are routed and pass: seven on the release
1.0 RTL, oyx_aug on the release 1.1 RTL, whose oyx_aug files are current,
and oyx_fbuf on the current RTL. oyx_qrd, oyx_eq and oyx_wht are laid out in parts, and of those only
oyx_qrd_rest has been routed, and it fails on two spacing violations at its
ports:

| Unit | Laid out by make pnr as | Status |
|---|---|---|
| oyx_regs, oyx_job, oyx_dma, oyx_rsqrt, oyx_filt, oyx_demap, oyx_pack | the unit at product size | routed with no DRC and no negative slack at WC and BC, on the release 1.0 RTL, and not laid out again since |
| oyx_fbuf | the unit at product size | routed with no DRC and no negative slack at WC and BC, on the current RTL |
| oyx_aug | the unit at product size | routed with no DRC and no negative slack at WC and BC |
| oyx_qrd | two lanes, in parts oyx_qrd_rest and oyx_qrd_lane (lane 0) | oyx_qrd_rest routed on the release 1.1 RTL with every net routed and no negative slack, but two DRC violations; oyx_qrd_lane not laid out; lane 1 is in no part |
| oyx_eq | one layer per cycle, in parts oyx_eq_rest, oyx_eq_mac_rest, oyx_eq_mul_lo and oyx_eq_mul_hi | not laid out, and oyx_eq_rest now holds the interpolation stage |
| oyx_wht | product size, in parts oyx_wht_rest, oyx_wht_stage, oyx_wht_factor_rest, oyx_wht_factor_seq, oyx_wht_mac_rest, oyx_wht_mul_lo and oyx_wht_mul_hi | not laid out |

## Known issues

Each line names a failing test, a missed target or a missing feature, and its
reason.

- oyx_wht's standard-cell area is 12,327 um2 (`SYNTH_UNIT=oyx_wht make
  synth`), 16.1% of the block's 76,489 um2 (make synth), against a target of at most 10%. It was
  13,352 um2 before the MAC products were built from Booth rows, the
  accumulators were cut to the bits their clients read, the MAC combine
  stage, the whitening issue buffer and the fold's current-row register were
  removed, the magnitudes lost their negations and the rounding shifters
  were cut to the range of their shifts. Most of what remains is the
  four-lane MAC array (twelve real multipliers, an accumulator set per
  client and the pipeline registers), the factor's L store of 1,344 flops
  with four read ports, the factor's wide sums and roundings, and the fold
  and staging registers. A narrower array does not fit the slot: two lanes
  need 608 MAC cycles per 8 x 8 PRB before the factor, against the 585 that
  the equalizer spends on it. The L store stays in flops, because a column
  of L products writes up to four entries in one cycle and a sum over k
  reads four entries of two rows in one issue, so register files with one
  write and one read port would need a bank per row and a copy per read
  port, with more macro area than the flops they replace. Meeting 10% needs
  another factor schedule or narrower whitening arithmetic, which this
  release does not have.
- oyx_wht has not been laid out. At 102,177 cells it is over the
  40,000-cell limit of make pnr, so it is split into seven parts, each
  below 25,000 cells and meeting the clock at WC before placement, but none
  of them has been laid out.
- An exactly rank-one covariance (one interferer and no noise) can be
  whitened by its diagonal from M = 3 instead of by its floored Cholesky
  factor, because the rounding residue below a floored pivot is scaled up
  by the inverse square root of the floor (doc/microarchitecture.rst,
  section Arithmetic). The PRB is counted in IRC_DIAG_COUNT, and its
  results are defined and bit-exact with the model.
- A covariance with one negative diagonal entry (4 x 2 in make corners) is
  whitened by its diagonal, with the negative entry raised to the floor, so
  that antenna is weighted about 30 dB above the others and their rows of
  the whitened channel keep only 3 or 4 bits. Its equalized symbol error is
  -32.6 dB against floating point run on the same rule, and make corners
  fails if it gets 0.5 dB worse.
- The mutant table has 6 rows in oyx_wht and none left in the IRC lines of
  oyx_job, whose drawn row went when its line was rewritten. Row 44 (oyx_wht
  factor) survives as equivalent in every reachable state, which the eqy run
  of make mutants cannot prove for a module with free inputs, so it is
  waived with its reason, the second waiver beside row 11.
- make pnr does not pass, because the parts of oyx_qrd, oyx_eq and oyx_wht
  are not routed (Synthesis and layout above). oyx_qrd at two
  lanes and oyx_eq at one layer per cycle are still over the 40,000-cell
  limit of make pnr, because routing takes about 10 GB for 30,000 cells
  here, so they are split into six parts, and lane 1 of oyx_qrd is in no
  part. Each part meets the clock at WC before placement. oyx_qrd_rest, the
  only part laid out, was routed with its ports one track apart on one
  layer and fails on two metal spacing violations between clk_i and its
  neighbours (setup +159 ps and hold +56.5 ps at WC, no other failed check).
  The parts now place their ports on two layers a direction at the default
  spacing, and have not been laid out again. The same route at two router
  thread counts, to compare peak memory, has not been run.
- Seven routed units were laid out on the release 1.0 RTL. Each of them has
  changed since, by IRC, by interpolation or by the move of its port fields
  into shared structs, and none has been laid out again.
- make accuracy (d): 3 of 889,509 LLRs whose floating-point LLR is at least
  1 unit are output as zero (256-QAM, 20 to 30 dB SINR, 3 of 44,037 there),
  because the 8 fraction bits of the equalized symbol give about 3 LLR units
  per LSB there. It is listed in dv/known_issues.txt, and make accuracy fails
  above 3.
- Dependent columns at small noise are limited by the 24-bit QR words: two
  equal columns give an equalized symbol error of -9.1 dB and a column below
  the smallest scaling shift at zero noise gives -14.5 dB on its layer (make
  corners, which fails if either gets 0.5 dB worse). MSE, SINR and gain stay
  right, so the LLRs of these layers are correctly scaled.
- make test runs the reduced layout sizes (oyx_top QrdLanes 2,
  EqLayersPerCycle 1 and DemapLayers 1) only on the 8 tests of
  dv/tb/tests_reduced.txt, whose jobs have N up to 2 because two QR lanes
  take no more, and on dv/unit/qrd at two lanes. The slot job is not run on
  them. With one equalizer or demapper layer it took about 318,000 cycles in
  hand runs, over the 184,000 of the product, so these sizes serve layout
  only.
- The formal cover of a full 16-entry queue reservation is beyond the cover
  depth since pushes are copied over 10 cycles. Simulation reaches it
  (reg_overflow, limits_flush_soft_reset).
- The 16 cover points listed as unreachable rest on bounds worked out from
  the specified arithmetic (one by an exhaustive check of RECIP), not on a
  proof. make coverage fails if one of them is ever hit.
- Every top-level test gives each bus burst to the one job in flight whose
  items hold it, and fails a read outside the job's own items, a write
  outside its own LLR and SINR bytes, and a byte written twice by one job,
  killed or not. Two jobs pushed from an unchanged window read the same
  items, so their read bursts are counted as shared and are left out of the
  rule for killed jobs (reg_window_keep, reg_push_back_to_back).
  The model stand-in of the harness runs one job at a time and cannot run
  the meet and kill tests.
- ABORT and SOFT_RESET inside a W burst are tested on one job shape, 2x2
  256-QAM with 5- and 7-beat bursts, after beats 1 to 5
  (kill_in_write_burst_abort and kill_in_write_burst_soft_reset, four seeds
  each).
- Coverage is measured on the top-level tests only, not on the unit
  testbenches or the reduced runs, so the one-layer settings of oyx_eq and
  oyx_demap count among the 1.1% of branches that are not hit.
