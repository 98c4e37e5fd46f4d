# Oyonnax-MIMO

Oyonnax-MIMO is a linear MMSE uplink MIMO detector in SystemVerilog for up to
8 receive antennas (16 in a second build) and 8 layers, designed for ASAP7 at
384 MHz. For every PRB
and DMRS occasion it decomposes the channel stacked on sigma times the
identity by modified Gram-Schmidt, forms the square-root MMSE filter with its
unbiasing gain, and turns the data REs into 8-bit max-log LLRs. A bit-exact
C++ model ships with it.

This is release 1.3 (VERSION 0x00010003). An interference-rejection combining
(IRC) job first whitens each PRB by the Cholesky factor of its noise and
interference covariance. An interpolated job gives every data symbol its own
mix of the two occasions' filters. Release 1.3 adds IRC jobs up to 16 x 8 to
the 16-antenna build.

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
           |  4 KB splitting   |-- IQ -------------------------+              |
           +-------------------+                               v              v
                     ^       +--------+   +-----------+   +----------+   +----------+
                     +-------|oyx_pack|<--| oyx_demap |<--|  oyx_eq  |<--| oyx_fbuf |
                   LLR, SINR +--------+   +-----------+   | 16 MACs  |   | 2 banks  |
                                                          +----------+   +----------+
 oyx_wht also folds the whitening into the filter rows between oyx_filt and oyx_fbuf.
```

## Features

- Every shape from 1 x 1 to 8 x 8 (N at most M), changed without draining,
  with up to four jobs in flight.
- A 16-antenna build (define OYX_RX16, `RX16=1` on make) for MMSE, IRC and
  INTERP jobs of every shape up to 16 x 8, with the QR engine at two rows
  per lane cycle, 32 MACs and a 16-lane whitening unit with two factors in
  flight. The read-only CONFIG register gives the largest M and N of the
  build. Its whitening unit misses the clock by 47 ps before placement
  (known issues).
- QPSK to 256-QAM, one or two DMRS occasions, 1 to 14 data symbols, any PRB
  range of a 273-PRB carrier.
- Dynamic column scaling, per-layer SINR reports and LLR weights.
- IRC and filter interpolation, each selected per job by a descriptor bit.
- APB4 port with a 16-entry descriptor queue, 256-bit AXI4 master with 8
  reads and 8 writes outstanding, one level interrupt.
- AXI errors, abort, flush and soft reset end a job with a completion record
  and leave the next job unaffected.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | Design, file lists oyx.f and oyx_sim.f, macro models in rtl/macros/ |
| dv/ | Bit-exact model (model/), floating-point references (py/), harness and tests (tb/, unit/), proofs (formal/), mutant table, gate-level checks (gl/), test inputs (tests/cases/) |
| doc/ | Interface specification, microarchitecture, physical design guide, design review, test plan |
| syn/ | OpenROAD flow configuration, constraints and scripts |
| sw/ | Register header oyx_regs.h |

## Building and testing

You need Verilator 5, slang, Yosys with read_slang, Verible, SymbiYosys with
yices and bitwuzla, eqy, a C++17 compiler and Python 3 with NumPy, SciPy and
py3gpp. The gate-level checks need Icarus Verilog, and synthesis and layout
the OpenROAD flow scripts in $FLOW_HOME. The CI script installs what Debian
and PyPI provide, stops on any other missing tool, and runs the targets
from lint to mutants:

```
bash .ci/run
```

It runs the tests with `make --no-print-directory test`.

| Target | What it does |
|---|---|
| lint | Verilator -Wall, slang and the format check, on both builds |
| elab | Yosys fails on a latch, loop, undriven or multiply driven net (RX16=1 for the 16-antenna build) |
| format | Verible format check of the RTL |
| model | Model self-test against double precision |
| accuracy | Model against floating point, 2,000 channels |
| corners | Corner channels against floating point |
| test | Unit and top-level tests, reduced layout sizes, the 16-antenna build with IRC up to 16 x 8 |
| coverage | Line, branch and cover-point coverage of the top-level tests |
| coverage RX16=1 | The same for the 16-antenna build, per changed unit (make coverage-rx16 in the CI script) |
| formal | SymbiYosys proofs on the 8- and 16-antenna builds |
| mutants | Mutant table, each row run against its test |
| ranges | Internal ranges against their formats |
| synth | Synthesis of the block, or of one unit with SYNTH_UNIT |
| pnr, pnr-table | Layout unit by unit, and its table of results |
| gl-test, gl-reset | Netlist of make synth in one test and from unknown reset state |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Slot job (273 PRBs, 8 x 8, 256-QAM, 12 symbols, 2 occasions) | at most 184,000 cycles | 161,265 cycles | test (perf_slot) |
| QR engine busy, slot job | at least 85% | 99.1% | test (perf_slot) |
| Equalizer busy, slot job | at least 85% | 97.5% | test (perf_slot) |
| QR pair at 8 x 8 | at most 640 cycles | 561 cycles | test (unit/qrd) |
| 16-antenna build: slot job at 16 x 8 | at most 184,000 cycles | 161,173 cycles | test (tb_rx16/perf_slot_rx16) |
| 16-antenna build: QR engine busy, same job | at least 85% | 99.0% | test (tb_rx16/perf_slot_rx16) |
| 16-antenna build: equalizer busy, same job | at least 85% | 97.6% | test (tb_rx16/perf_slot_rx16) |
| 16-antenna build: INTERP slot job at 16 x 8, DMRS at symbols 2 and 11 | at most 184,000 cycles | 161,106 cycles | test (tb_rx16/perf_slot_rx16_interp) |
| 16-antenna build: QR engine busy, same job | at least 85% | 99.1% | test (tb_rx16/perf_slot_rx16_interp) |
| 16-antenna build: equalizer busy, same job | at least 85% | 97.6% | test (tb_rx16/perf_slot_rx16_interp) |
| 16-antenna build: slot job at 8 x 8 | at most 184,000 cycles, busy reported | 160,681 cycles, QR engine 99.1%, equalizer 97.9% | test (tb_rx16/perf_slot_8x8_rx16) |
| 16-antenna build: INTERP slot job at 8 x 8 | at most 184,000 cycles, busy reported | 160,548 cycles, QR engine 99.2%, equalizer 97.9% | test (tb_rx16/perf_slot_interp_8x8_rx16) |
| 16-antenna build: IRC slot job at 8 x 8 | at most 184,000 cycles, busy reported | 160,832 cycles, QR engine 99.0%, equalizer 97.8% | test (tb_rx16/perf_slot_irc_8x8_rx16) |
| 16-antenna build: IRC slot job at 16 x 8 | at most 184,000 cycles | 161,786 cycles | test (tb_rx16/perf_slot_rx16_irc) |
| 16-antenna build: QR engine busy, same job | at least 85% | 98.7% | test (tb_rx16/perf_slot_rx16_irc) |
| 16-antenna build: equalizer busy, same job | at least 85% | 97.2% | test (tb_rx16/perf_slot_rx16_irc) |
| 16-antenna build: whitening MAC issues per 16 x 8 PRB (fold per row, whitening per task, factor) | 9, 72 and 200, 488 per PRB | 9, 72 and 200, 488 per PRB | test (unit/wht.RX16=1) |
| 16-antenna build: IQ reads of a killed 16 x 8 job past the interface bound | none | none in 385 kills around a PRB cut at 4 KB | test (tb_rx16/kill_iq_boundary_rx16_*) |
| 16-antenna build: QR pair at 16 x 8 | at most 640 cycles | 496 cycles | test (unit/qrd.RX16=1) |
| 16-antenna build: symbol error, 2,000 channels of 9 to 16 antennas | at most -40 dB | -55.9 dB | accuracy RX16=1 |
| 16-antenna build: LLR sign agreement, float LLR above 1 | at least 99.9% | 100.0000% of 1,230,544 bits | accuracy RX16=1 |
| 16-antenna build: SINR against NumPy, 0 to 30 dB | within 0.5 dB | 0.136 dB worst, 11,261 layers | accuracy RX16=1 |
| 16-antenna build: zero LLRs whose float LLR is at least 1 | none | 8 of 1,436,441 (known issue) | accuracy RX16=1 |
| 16-antenna build: interpolated symbol error, 2,000 PRBs of 9 to 16 antennas | at most -40 dB | -55.9 dB | accuracy RX16=1 |
| 16-antenna build: interpolated LLR sign agreement | at least 99.9% | 99.9966% of 979,071 bits | accuracy RX16=1 |
| 16-antenna build: error at 20 to 30 dB SNR, interpolation against nearest occasion, 100 to 500 Hz | lower | lower by 2.0 to 4.2 dB | accuracy RX16=1 |
| 16-antenna build: the same at 0 Hz with exact H | equal | none of 190 PRBs differs | accuracy RX16=1 |
| 16-antenna build: internal ranges, shapes 9 x 1 to 16 x 8 | within their formats | all within | ranges RX16=1 |
| IRC slot job, same shape | at most 184,000 cycles | 161,736 cycles | test (perf_slot_irc) |
| QR engine busy, IRC slot job | at least 85% | 98.8% | test (perf_slot_irc) |
| Equalizer busy, IRC slot job | at least 85% | 97.2% | test (perf_slot_irc) |
| Interpolated slot job, same shape, DMRS at symbols 2 and 11 | at most 184,000 cycles | 161,219 cycles | test (perf_slot_interp) |
| QR engine busy, interpolated slot job | at least 85% | 99.1% | test (perf_slot_interp) |
| Equalizer busy, interpolated slot job | at least 85% | 97.5% | test (perf_slot_interp) |
| Symbol error against NumPy MMSE, 2,000 channels | at most -40 dB | -55.8 dB | accuracy |
| LLR sign agreement, float LLR above 1 | at least 99.9% | 100.0000% of 664,781 bits | accuracy |
| SINR against NumPy, 0 to 30 dB | within 0.5 dB | 0.136 dB worst, 7,990 layers | accuracy |
| Zero LLRs whose float LLR is at least 1 | none | 3 of 889,509 (known issue) | accuracy |
| IRC symbol error, 2,000 PRBs with interference | at most -40 dB | -52.9 dB | accuracy |
| IRC LLR sign agreement | at least 99.9% | 100.0000% of 702,574 bits | accuracy |
| IRC SINR, 0 to 30 dB | within 0.5 dB | 0.136 dB worst, 8,092 layers | accuracy |
| Interpolated symbol error, 2,000 PRBs changing within the slot | at most -40 dB | -55.4 dB | accuracy |
| Interpolated LLR sign agreement | at least 99.9% | 99.9995% of 555,781 bits | accuracy |
| Error at 20 to 30 dB SNR, interpolation against nearest occasion, 100 to 500 Hz | lower | lower by 0.8 to 1.6 dB | accuracy |
| The same at 0 Hz with exact H | equal | none of 190 PRBs differs | accuracy |
| RTL lines hit | at least 90% | 99.4% | coverage |
| RTL branches hit | at least 90% | 98.7% | coverage |
| Cover points | all | 143 of 143 reachable, 16 unreachable | coverage |
| 16-antenna build: lines hit, each changed unit and each part of the 16-antenna oyx_wht | at least 90% | 98.2% to 100% (oyx_job lowest) | coverage RX16=1 |
| 16-antenna build: branches hit, each changed unit and each part of the 16-antenna oyx_wht | at least 90% | 90.0% to 100% (oyx_eq_mac lowest) | coverage RX16=1 |
| 16-antenna build: its own cover points | all | 32 of 35, 3 unreachable (test plan) | coverage RX16=1 |
| Proofs and covers, 8- and 16-antenna builds | all pass | 32 of 32 | formal |
| Mutants | killed, at most 2 waived | 69 rows, 61 killed, 6 equivalent, 2 waived | mutants |
| Worst setup slack at WC before placement | no negative slack | +34 ps, TNS 0, commit c0f0018 | synth |
| Standard-cell area | least area | 76,576 um2 (597,691 cells), commit c0f0018 | synth |
| Area with the 69 register file macros | least area | 87,165 um2, commit c0f0018 | synth |
| Area growth over release 1.2 (87,211 um2, commit 37b5a84) | at most 0.5% | -0.05% (standard cells -0.06%) | synth |
| 16-antenna build: worst setup slack at WC before placement | no negative slack | -526 ps over 2,243 endpoints, commit 0d03245, the MAC array design before abfcb90 (known issue) | synth RX16=1 |
| 16-antenna build: standard-cell area | least area | 166,277 um2 (1,299,566 cells), commit 0d03245 | synth RX16=1 |
| 16-antenna build: area with the 117 register file macros | least area | 186,561 um2, commit 0d03245 | synth RX16=1 |
| oyx_wht share of standard-cell area | at most 10% | 16.3%, 12,458 um2, commit c0f0018 (known issue) | synth, SYNTH_UNIT=oyx_wht |
| 16-antenna build: whitening unit, worst setup slack at WC before placement | no negative slack | -47 ps over 3 endpoints, commit abfcb90 (known issue) | synth RX16=1 SYNTH_UNIT=oyx_wht |
| 16-antenna build: whitening MAC array alone, same | no negative slack | +110 ps, commit abfcb90 | synth RX16=1 SYNTH_UNIT=oyx_wht_mac |
| Area added by interpolation | at most 4% | about 3,370 um2 (3.9%) | synth |
| Units and parts routed, no DRC, no negative slack at WC and BC | all 22 | 19 of 22 under the current constraints, 2 under earlier constraints only, 1 fails (known issue) | pnr |
| 16-antenna build: units and parts routed, same checks | all 29 | 9 on the current netlist under earlier constraints only, oyx_rsqrt on its 8-antenna layout, 2 above the cell limit, 17 not laid out yet (known issue) | pnr RX16=1 |
| Netlist leaves reset with control outputs known | pass | pass, 203 cycles, netlist of commit c0f0018 | gl-reset |
| Netlist runs job_2x2_qpsk_start | pass | pass, 2,247 cycles, netlist of commit c0f0018 | gl-test |

## Layout

make pnr passes on neither build.

The 8-antenna build (`make pnr`) lays out oyx_regs, oyx_job, oyx_dma,
oyx_aug, oyx_rsqrt, oyx_filt, oyx_fbuf, oyx_demap and oyx_pack whole,
oyx_qrd at two lanes as oyx_qrd_rest and oyx_qrd_lane (lane 0), oyx_eq at
one layer per cycle as oyx_eq_rest, oyx_eq_mac_rest, oyx_eq_mul_lo and
oyx_eq_mul_hi, and oyx_wht as oyx_wht_rest, oyx_wht_stage,
oyx_wht_factor_rest, oyx_wht_factor_seq, oyx_wht_mac_rest, oyx_wht_mul_lo
and oyx_wht_mul_hi. Under the current constraints, which time the ports
between units from a reference flop of each unit (physical design guide,
section Constraints), 19 of them route and pass. oyx_demap and
oyx_wht_factor_rest route and pass only under the earlier constraints, and
oyx_wht_rest does not route (known issues). Lane 1 of oyx_qrd at two lanes
is in no part.

The 16-antenna build (`RX16=1 make pnr`) has its own partition of 29 units
and parts: oyx_eq in multiplier quarters and in parts that keep the
interpolation stage and the IQ buffer with the MAC registers they feed,
oyx_filt in two parts, and oyx_wht in ten. oyx_rsqrt keeps its 8-antenna
layout, because its netlist is the same. Nine of the others are routed
and pass on the current netlist: oyx_aug, oyx_qrd_lane, oyx_qrd_rest,
oyx_fbuf, oyx_filt_trees, oyx_eq_sample, oyx_eq_mul_0, oyx_eq_mul_1 and
oyx_eq_mul_2.
oyx_qrd_rest and oyx_fbuf route at 25% and 30% utilization, after first
layouts at 40% ended global routing with overflows. All of these were laid
out under the earlier constraints. The whitening unit
cannot be laid out from the current RTL,
because two of its parts are above the cell limit, and the rest of the
build has not been laid out yet.

The Layout results sections of the physical design guide give the result,
port count and commit of each unit and part of both builds.

## Known issues

- The whitening unit of 16 antennas misses the clock before placement,
  after three designs of its MAC array. On commit abfcb90 (the current
  whitening RTL, synthesized while it was selected by a second define),
  `RX16=1 SYNTH_UNIT=oyx_wht make synth` gives 579,980 standard cells
  (71,994 um2, and 35 register file macros of 6,946 um2) and -47 ps of
  worst setup slack at the slow corner over 3 endpoints, TNS -92 ps. All
  three paths run from the group sums of the MAC array's first tree stage
  (group_q) through the second tree stage to its registered sums. The array
  synthesized alone (`RX16=1 SYNTH_UNIT=oyx_wht_mac make synth`) meets the
  clock with +110 ps (269,210 cells, 33,742 um2). The unit has not been laid
  out, so its slack after placement is not known.
- The whitening unit of 16 antennas is large: 71,994 um2 of standard cells
  at synthesis (above), against 12,458 um2 for the 8-antenna unit. Its two
  factor contexts keep their L stores in flops (5,760 bits each) and hand
  them whole to one operand select of 46,224 cells, and the 16-lane array
  has three 24-bit Booth products and three client accumulators a lane.
- make corners RX16=1 misses the MSE bound on one IRC corner
  (negative_diagonal_16x8). A 16 x 8 PRB whose covariance has one negative
  diagonal entry is whitened by its diagonal with that entry raised to the
  floor. The antenna is then weighted about 30 dB above the others, and
  their rows of H~ keep only a few bits. Against floating point run on the
  same rule, the equalized-symbol error of the eight layers is -19.9 to
  -31.3 dB, and the MSE of seven layers misses the bound of 0.001. The 4 x 2
  case of the same kind gives -32.6 dB. make corners RX16=1 checks the case
  against its known figure of -19.9 dB and fails if it gets 0.5 dB worse.
- 8 of 1,436,441 LLRs of the 16-antenna accuracy set with a float LLR of at
  least 1 are output as zero, for the reason of the 8-antenna item below.
  All are 256-QAM at 23.9 to 28.4 dB float SINR with a float LLR of 1.0 to
  1.8 units. There an LSB of x moves the LLR by 1.2 to 3.3 units, the
  model's x lies 0.37 to 0.51 LSB from the float x, and the float LLR at the
  model's x is 0.23 to 0.50 units (make accuracy RX16=1).
  The IRC and INTERP sets of that build give 52 and 116 such LLRs, which
  make accuracy RX16=1 prints without a target.
- The factor of the whitening unit of 16 antennas (two contexts with their
  L stores in flops) has 26,038 um2 of standard cells at synthesis, about
  twice the whole 8-antenna oyx_wht, and a 16 x 16 factor takes 542 cycles
  on an idle array against the 450 that the microarchitecture document
  estimates. The slot job still meets its cycle limit.
- The worst setup path of the 8-antenna block before placement has a thin
  margin, +34 ps (oyx_eq_mac accumulator, make synth on commit c0f0018).
  The 16-antenna block without the 16-lane whitening unit had +43 ps there
  (make synth RX16=1 on c0f0018). With that unit, make synth RX16=1 on
  commit 0d03245 gives -526 ps over 2,243 endpoints, all in the accumulate
  select of the MAC array's earlier design, which commit abfcb90 replaced
  (the unit alone then misses by 47 ps, above). The whole 16-antenna block
  has not been synthesized on the current RTL, because the run takes more
  than two hours here. The 16-antenna build has no gate-level checks
  (dv/gl takes no build setting).
- The read-error IQ-boundary kills hold an H burst outstanding, which can
  move the IQ reads, so some of their kills land outside the boundary window
  (22 of 86 on the 16-antenna build and 6 of 270 on the 8-antenna build
  over the seeds tried). These are counted and printed, not failed.
- The lines that the 16-antenna build added to oyx_dma, oyx_aug and
  oyx_regs are declarations, widths and assertions, which the mutant draw
  skips, so they have no mutant rows, and oyx_eq_mac is at exactly 90% of
  its branches on the 16-antenna build.
- oyx_wht's standard-cell area is 16.3% of the block's, against at most 10%,
  and this release has no factor schedule or whitening arithmetic that meets
  it (physical design guide, section Area of the whitening unit).
- oyx_wht_rest, one of the seven layout parts of oyx_wht, does not route,
  after two layouts of the cut with the narrow context ports (7,265 ports,
  nearly all the MAC traffic between the cut modules). At 25% utilization
  global routing ended with 31,082 overflows on the port layers near one
  corner, its best figure. At 8%, with ports spread three tracks apart, one
  hold buffer of the clock tree step could not be legalized (DPL-0036). It
  needs a cut that keeps the MAC array with the fold (physical design guide,
  section Parts of the whitening unit).
- make pnr does not pass on the 8-antenna build. Since the ports between
  units are timed from a reference flop of each unit, so that the hold
  checks of two layouts cover the path between them, 19 of its 22 units and
  parts have been laid out again and pass, on the current netlist (commits
  a9c9b18 and d52f7e6). oyx_demap and oyx_wht_factor_rest have not been laid
  out again: the two rounds of layouts under the current constraints, three
  or four at a time in 24 GB, did not complete them. Their last layouts, on
  the current netlist under the earlier constraints (an input from another
  unit had a minimum delay of 230.2 ps, and no output was checked for hold),
  routed and passed with hold slacks of +68.2 / +32.5 ps and +64.6 / +41.6
  ps at WC / BC. oyx_wht_rest fails (above), and lane 1 of oyx_qrd at two
  lanes is in no part.
- make pnr does not pass on the 16-antenna build (RX16=1). Of its 29 units
  and parts, 9 are routed and pass on the current netlist, under the
  earlier constraints only, and oyx_rsqrt keeps its 8-antenna layout
  (Layout section above). oyx_wht_rest (317,257 cells) and oyx_wht_mac_rest
  (103,340 cells) are above the 40,000-cell limit. The whitening unit
  needs RTL that narrows what crosses between its factor contexts, operand
  select and MAC array before it can be cut into parts that fit (physical
  design guide, Parts of the 16-antenna whitening unit). The other units
  and parts have not been laid out yet.
- The setup budgets of the ports between units do not compose. A unit laid
  out alone may take 80% of the cycle from an input, and also to an output,
  so a path from a register of one unit through logic on both sides of a
  unit boundary is not bounded by one period. Only the hold budget is
  shared between the two ends (physical design guide, Constraints).
- The 8-antenna synthesis, gl-test and gl-reset figures are of commit
  c0f0018. The changes after it (the IQ buffer of oyx_eq in a module of its
  own, the zeroed odd QR operand of the 16-antenna build, the MAC array
  restructured for 16 lanes and the VERSION value) have not been through
  make synth of the whole 8-antenna block. At 8 lanes make synth
  SYNTH_UNIT=oyx_wht_mac now maps the array to 45,514 cells (5,587 um2)
  against 46,094 (5,645 um2) before, with the same generic cells.
- The killed-job IQ assertion in oyx_job_iq moves its bound when the last
  burst of an IQ command is issued, so for a command cut at 4 KB it is one
  PRB stricter than the interface specification. The current RTL never
  uses that PRB. The exact bound needs the cycle of the first burst, which
  oyx_dma does not pass to oyx_job.
- oyx_aug takes 166 cycles for a 16 x 8 pair in a unit run by hand, more
  than the 162 that the microarchitecture document gives. The QR pair takes
  about 500, so the slot does not change.
- The cross-build rule compares FAIL_ADDR of a write error only because both
  builds share the write side of oyx_dma. The interface leaves the grouping
  of writes into bursts free, and the model stand-in groups them otherwise.
- An exactly rank-one covariance can be whitened by its diagonal from M = 3, because
  of rounding below a floored pivot (microarchitecture document, section
  Interference-rejection combining).
- A covariance with one negative diagonal entry is whitened by its floored
  diagonal, which gives a symbol error of -32.6 dB at 4 x 2 (make corners).
- 3 of 889,509 LLRs with a float LLR of at least 1 are output as zero,
  because the equalized symbol has 8 fraction bits.
- Dependent columns at small noise are limited by the 24-bit QR words, to
  -9.1 dB for two equal columns and -14.5 dB for a column below the smallest
  scaling shift (make corners).
- make test runs the reduced layout sizes only on dv/unit/qrd and the 8
  tests of dv/tb/tests_reduced.txt (N up to 2). They serve layout only,
  because the slot job took about 318,000 cycles on them in hand runs.
- Mutant rows 11 and 44 survive under waivers. Row 11 changes throughput
  only, and row 44 is equivalent in every reachable state, which eqy cannot
  prove on its module alone (test plan, section Mutants).
- The formal cover of a full 16-entry queue is beyond its depth, because a
  push is copied over 10 cycles, so only simulation reaches it.
- The 16 unreachable cover points rest on arithmetic bounds, not on a proof.
- The per-job bus check leaves out shared reads of two jobs pushed from one
  window. The model stand-in runs one job at a time and cannot run the meet
  tests or the kill tests that start several jobs.
- Coverage counts the top-level tests only, so the one-layer settings of
  oyx_eq and oyx_demap are among the branches not hit.
