Test plan
=========

Oyonnax-MIMO is verified at the top level by a Verilator testbench that
drives the APB port, models the shared memory behind the AXI port and checks
every byte that the block writes against the bit-exact C++ model. The QR
engine and the DMA also have testbenches of their own, the model is checked
against NumPy and SciPy in floating point, and the ownership and queue rules
are proved with SymbiYosys. This plan lists every feature and case that the
requirements name, the test that covers it and the cover point that shows
that the case was reached.

Top-level tests are named as in ``dv/tb/tests.txt``, which also gives the seed
of each run. They run under ``make test`` and again under ``make coverage``,
and a test named below without a make target is one of them. Every run
starts from random initial state with assertions on, and memory latency,
ready gaps and write backpressure are random unless a test fixes them.

Running the plan
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - What it runs
   * - ``make lint``
     - Verilator -Wall and slang on ``rtl/oyx_sim.f`` (slang also with
       SYNTHESIS defined), and the Verible format check
   * - ``make elab``
     - Yosys reads the whole design and fails on a latch, a combinational
       loop, a conflicting driver or an undriven wire. ``make elab RX16=1``
       does the same for the 16-antenna build, and CI runs both
   * - ``make test``
     - The unit testbenches in ``dv/unit/dma``, ``dv/unit/qrd``,
       ``dv/unit/wht``, ``dv/unit/wht_stage`` and ``dv/unit/wht/factor16``,
       those of the DMA, the QR unit and the whitening unit again with
       ``RX16=1``, every top-level test of ``dv/tb/tests.txt``, the reduced
       layout sizes described under Reduced layout sizes, and the tests of
       the 16-antenna build described under The 16-antenna build
   * - ``make coverage``
     - Every top-level test on a coverage build, then the line, branch and
       cover-point report described below
   * - ``make coverage RX16=1``
     - The same for the tests of the 16-antenna build, described under
       Coverage of the 16-antenna build. The CI script runs it as
       ``make coverage-rx16``.
   * - ``make model``
     - The model self-test against a double-precision QR and MMSE
   * - ``make accuracy``, ``make corners``
     - The model against floating point on random and corner channels
   * - ``make ranges``
     - The range of every internal quantity of the model against its format,
       at shapes from 1x1 to 8x8
   * - ``make formal``
     - Every SymbiYosys proof and cover task of ``dv/formal`` on both
       builds, listed below
   * - ``make mutants``
     - Every row of ``dv/mutants/table.md``, each on its own copy of the
       repository, as described under Mutants
   * - ``make -C dv/tb selftest``
     - The top-level tests of the groups regs, top, corner, wide and recovery
       on the model in place of the RTL, then the 13 faults of
       ``dv/tb/selftest.txt`` planted in that stand-in, each of which the
       checks must report. It runs outside CI.
   * - ``make -C dv/tb test-model RX16=1 TESTS_FILE=tests_rx16.txt GROUPS="rx16 rx16_recovery rx16_perf"``
     - The tests of the 16-antenna build on the model stand-in, described
       under The 16-antenna build. It runs outside CI. ``make test`` runs
       the same list on the 16-antenna RTL.
   * - ``make -C dv/tb cross-model``, ``make -C dv/tb cross``
     - The cross-build comparison of jobs with M of at most 8, on the model
       stand-in or on the RTL of both builds. ``make test`` runs the one on
       the RTL.
   * - ``make gl-test``, ``make gl-reset``
     - The netlist of ``make synth`` running ``job_2x2_qpsk_start`` in
       Verilator, and the same netlist leaving reset from unknown state with
       every control output known, in Icarus. Both run outside CI.

Coverage
--------

``make coverage`` builds the testbench a second time, in ``build/tb_cov``,
with Verilator line and user coverage and with the cover points of
``dv/tb/oyx_cover.sv`` and the ``dv/tb/oyx_cover_*.sv`` files, which are bound
into the design. It runs the tests of ``dv/tb/tests.txt`` four at a time (set
``JOBS`` on the make line or ``COV_JOBS`` in the environment to change that,
which also sets the compile jobs of the build), merges the counts with
``verilator_coverage``,
and prints the figures for each RTL file and in total, then every cover point
with the tests that hit it. The missed points and the annotated sources are
left in ``build/cov``.

Two figures are reported:

* Lines are Verilator line points: one for each statement block, each arm of
  an if, else if or else, and each case item.
* Branches are Verilator branch points: both outcomes of every if and of
  every conditional operator.

Continuous assignments carry no points, and neither does a generate branch
that no instance elaborates. The flop arrays of the RAM wrappers are such a
branch, because every RAM of the block maps to macros. The instances and
parameter sets of one module are merged, so a point counts as hit when any
instance hits it.
Tests that pass are counted, and so are the tests listed in
``dv/known_issues.txt``. Those fail for the reason listed there, not on the
behaviour that their cover points record, and the target reports each of them
by name.

The target fails when either figure is below 90%, when a cover point is not
hit, when a test fails, or when an exclusion matches nothing.
``dv/coverage_exclusions.txt`` lists the exclusions, each with its reason.
They cover the simulation models of the RAM macros, the functions that run
only at elaboration, and the arms that end in a return statement, which
Verilator 5.052 never counts. The excluded points are listed in
``build/cov/missed.txt``, so you can see what the figures leave out. The
saturation arms among them are measured by the cover points of the next
section instead.

The plan has 159 cover points: 112 cover properties and 47 covergroup bins
(36 shapes and 4 modulation orders in ``pair_cg``, 7 statuses in
``record_cg``). The same exclusion file lists, as ``cover NAME -- reason``,
the 16 of them that no legal input can reach, each with the reasoning from
the arithmetic. These are reported but not required, so the target needs the
other 143 to be hit. It fails if an unreachable point is hit, because its
reason would then be wrong. The 16 reasons rest on bounds worked out from the
specified arithmetic, and none on a proof. One of them
(``filt_sinr_clamp_low``) rests on ``sat_scaling_limits``, which checks every
RECIP input from 2^23 to 2^24 on the model.

Coverage is measured on the top-level tests only. The unit testbenches and
the runs at the reduced layout sizes are not counted, so the one-layer
settings of oyx_eq and oyx_demap are among the 19 branch points that are not
hit.

The last run of ``make coverage``, with ``JOBS=2`` on a machine busy with
other runs, ran the 188 lines of ``dv/tb/tests.txt``, all of which passed,
and measured the results below. It took about 18 minutes from an empty build
folder, of which ``kill_reads_sweep`` alone took 7 minutes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Target
     - Measured by ``make coverage``
   * - Lines
     - at least 90%
     - 1083 of 1089 (99.4%)
   * - Branches
     - at least 90%
     - 1460 of 1479 (98.7%)
   * - Cover points
     - every reachable point
     - 143 of 143, and none of the 16 unreachable points hit

Coverage of the 16-antenna build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage RX16=1`` measures the 16-antenna build the same way. It
verilates the design with ``OYX_RX16`` defined into ``build/tb_cov_rx16``,
runs every line of the lists that ``RX16_TESTS`` names in the Makefile
(``dv/tb/tests_rx16.txt`` and ``dv/tb/tests_rx16_irc.txt``), and leaves its
results in ``build/cov_rx16``. The CI script runs it as
``make coverage-rx16``. The cover points of ``dv/tb/oyx_cover_rx16.sv`` and
``dv/tb/oyx_cover_wht16.sv`` watch signals that exist only at MaxM = 16, so
those files bind them in this build alone and the 8-antenna run never sees
them. The other cover files are bound in both builds, but the points that
they bind to the 4-lane factor (``wht_factor_*`` and ``wht_wx_diag_sat``)
are not elaborated here. This run therefore has 189 cover points: the
154 shared points that this build elaborates and the 35 ``rx16_``
points below.

The target is set per unit, for the units that the 16-antenna build changes,
and again for each part of the 16-lane whitening unit. The same exclusion
file applies, and a point that it lists as unreachable is checked only in the
build that has it. The run fails when the lines or the branches of one of
these units or parts are below 90%, when an ``rx16_`` cover point is not hit,
when an unreachable point is hit, when a test fails, or when an exclusion
matches nothing. The totals over every file and the cover points that both
builds share are printed but not required in this run, because the
16-antenna lists leave out the register, meet and recovery tests of
``dv/tb/tests.txt`` that reach many of them. The 8-antenna run requires
them.

.. list-table::
   :header-rows: 1
   :widths: 24 34 42

   * - Cover point
     - Hit when
     - Tests that hit it
   * - ``rx16_qrd_p1_one_row``, ``rx16_qrd_p2_one_row``
     - A pass 1 or pass 2 lane cycle of ``oyx_qrd_seq`` carries one row,
       which happens in the last lane cycle of a pass over an odd number of
       rows (M + i + 1)
     - Every test that runs a job, for example ``rx16_shapes_m9_12``
   * - ``rx16_qrd_stream_one_row``
     - A filter stream cycle carries row M - 1 alone, at odd M
     - ``rx16_interp_lanes``, ``rx16_shapes_m9_12`` and others
   * - ``rx16_iq_split_inside_re``
     - ``oyx_dma_rd`` cuts an IQ command of 24 beats (two beats per RE) at
       4 KB after an odd number of beats, between the two beats of one RE
     - ``rx16_iq_4k_split``, and random layouts in most tests
   * - ``rx16_iq_split_between_res``
     - The same cut after an even number of beats, between two REs
     - ``rx16_queue_full``, and random layouts in most tests
   * - ``rx16_interp_lanes_1`` to ``rx16_interp_lanes_4``
     - The last lane cycle of a row of a mixed symbol filter uses 1, 2, 3 or
       4 of the four mixing lanes of ``oyx_eq_interp``, that is
       (M - 1) mod 4 + 1
     - ``rx16_interp_lanes``, ``rx16_mix_every_shape``
   * - ``rx16_shape_16x8_to_1x1``
     - The QR side takes a pair of a 1x1 job right after a pair of a 16x8
       job
     - ``rx16_b2b_one_prb_16x8``, ``rx16_queue_full``

Two directed tests in ``dv/tb/tests_rx16_cov.cpp`` hold these points and the
register branches that the other tests of the list miss:

* ``rx16_queue_full`` queues 16 jobs while the block is disabled, one-PRB
  16x8 jobs and 1x1 jobs in turn. Each IQ item of a 16x8 job crosses a 4 KB
  boundary just before one of REs 1 to 8. With OVERFLOW enabled in
  IRQ_ENABLE, the test writes every word of the window and then DESC_PUSH.
  The push must get PSLVERR, ENTRIES must stay 16 and OVERFLOW must drive
  irq_o until it is cleared. The jobs must then be bit-exact, and a push of
  the window that was left unchanged must repeat the last job, which shows
  that the writes to the full window were ignored.
* ``rx16_interp_lanes`` runs one INTERP job at each M from 9 to 16, with N,
  S and the PRB range drawn from the seed and weights that rise linearly
  over the symbols, so that every symbol filter is mixed.

Whitening unit at 16 antennas
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The 16-lane whitening unit (``oyx_wht`` with ``oyx_wht_stage_pair``,
``oyx_wht_factor_pair`` and its contexts, the exact path and the operand
select, the 16-lane ``oyx_wht_mac`` and the fold) has the ``rx16_wht_``
points of ``dv/tb/oyx_cover_wht16.sv``. They cover the occupancy limits, the
conflicts of the MAC array's fixed-priority grant (fold, factor, whitening)
and every clamp, floor and shift limit of the IRC arithmetic. A clamp is read
where its word is kept, with the decision of the RTL's rounding, because the
rounding functions end in return arms that line coverage does not count.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Hit when
     - Tests that hit it
   * - ``rx16_wht_two_factors``
     - Both factor contexts hold a covariance item
     - ``perf_slot_rx16_irc`` and most IRC tests
   * - ``rx16_wht_two_factors_mac``, ``rx16_wht_two_factors_rsqrt``
     - Both contexts offer a MAC issue, or both ask RSQRT, in one cycle
     - ``perf_slot_rx16_irc`` and most IRC tests
   * - ``rx16_wht_w_store_full``
     - All six W slots of ``oyx_job_wslot`` are held
     - ``rx16_irc_mix_every_shape``, ``rx16_irc_mix_random_recovery`` and
       others
   * - ``rx16_wht_ring_full``
     - The staging ring holds 164 beats
     - ``rx16_irc_shapes_m13_16``, ``rx16_irc_mix_random_recovery``
   * - ``rx16_wht_credit_wait``
     - The DMA holds an H, noise or covariance burst for staging credits
     - ``perf_slot_rx16_irc`` and most IRC tests
   * - ``rx16_wht_fold_vs_factor``, ``rx16_wht_fold_vs_whiten``,
       ``rx16_wht_factor_vs_whiten``, ``rx16_wht_all_clients``
     - The named clients of ``oyx_wht_mac`` ask in the same cycle
     - ``perf_slot_rx16_irc`` and most IRC tests
   * - ``rx16_wht_entry_clamp``
     - A covariance entry times 2^(2e) passes the 54 bits of the exact path
       and is clamped
     - ``rx16_wht_limits``
   * - ``rx16_wht_p_sat``
     - sat_24 of a P word clamps
     - ``rx16_wht_limits``, ``sat_irc_factor``
   * - ``rx16_wht_l_sat``
     - sat_24 of an L word clamps
     - ``rx16_wht_limits``, ``sat_irc_factor``, ``rx16_irc_corner_indefinite``
       and others
   * - ``rx16_wht_s_sat``, ``rx16_wht_wx_sat``
     - sat_24 of an S word, or of a Wx word below the diagonal, clamps
     - ``rx16_irc_corner_rank_one``, ``rx16_wht_limits`` and others
   * - ``rx16_wht_pivot_floored``
     - A pivot of the Cholesky rule is raised to the floor
     - ``rx16_irc_corner_rank_one`` and others
   * - ``rx16_wht_pivot_indefinite``
     - A pivot lies below minus the floor, so the PRB takes the diagonal rule
     - ``rx16_irc_corner_indefinite`` and others
   * - ``rx16_wht_diag_floored``
     - A diagonal entry of the diagonal rule is raised to the floor
     - ``rx16_irc_corner_negative_diagonal`` and others
   * - ``rx16_wht_kt_cap``
     - k_t of a task with a nonzero H is capped at 15
     - ``rx16_wht_limits``, ``rx16_irc_mix_random_recovery`` and others
   * - ``rx16_wht_kt_negative``
     - k_t is below 0, so the noise word is 0
     - ``rx16_wht_limits``, ``sat_irc_factor``
   * - ``rx16_wht_round_left_shift``
     - The whitening shift 34 - e - k_t is 0 or below, so H~ is shifted left
     - ``rx16_wht_limits``
   * - ``rx16_wht_fold_mant_sat``
     - A folded entry rounds to 2^15 and is clamped
     - ``sat_irc_fold``
   * - ``rx16_wht_wx_diag_sat``, ``rx16_wht_fold_exp_sat_high``,
       ``rx16_wht_fold_exp_sat_low``
     - The diagonal W word or the folded exponent X' clamps
     - Unreachable, with the reasons in ``dv/coverage_exclusions.txt``. The
       diagonal word is at most about 2^22 at every M, and the bounds of the
       subsection Whitening at MaxM = 16 of the microarchitecture keep X'
       in [-110, 66].

Three tests of ``dv/tb/tests_rx16.txt`` reach the points and lines that the
other tests miss:

* ``rx16_wht_limits`` runs one 16x8 IRC job per covariance case, each over
  one to three PRBs, and a 16x8 IRC job behind them. The cases are an
  off-diagonal entry of 2^30 over a unit diagonal (entry clamp, P and L,
  then the diagonal rule with a zero diagonal entry), two rank-one blocks
  behind a weak pivot (S and Wx), a unit covariance under a full-scale H
  (k_t below 0) and under an H of a few LSBs (left shift), and 2^30 I under
  an H of 10 bits (k_t capped). The test checks on the model that the cases
  reach the diagonal rule, a floored Cholesky pivot and the three shift
  limits, and every job must be bit-exact.
* ``rx16_wht_killed_covariance`` aborts an 8x4 IRC job of one symbol once
  its IQ reads have run three PRBs past its covariance reads. The killed job
  then sends pairs with data, and their covariance items reach a factor
  context marked killed and without a W slot. A 16x8 IRC job behind it must
  be bit-exact. The kill is placed by the RTL's read timing, so the model
  stand-in cannot run it.
* ``sat_irc_factor`` and ``sat_irc_fold`` of ``dv/tb/tests.txt`` run the
  factor and fold clamps at M of 1 to 4 through the 16-lane unit.

The table below gives each part of the unit before these points and tests
were added (the first run of ``make coverage RX16=1`` with the 16-lane unit
built by default) and after them. That first run failed only because the
exclusion of ``wht_wx_diag_sat`` matched no point in a build without the
4-lane factor.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - File
     - Lines before
     - Branches before
     - Lines after
     - Branches after
   * - ``oyx_wht.sv``
     - 4 of 4 (100%)
     - 7 of 8 (87.5%)
     - 4 of 4 (100%)
     - 7 of 8 (87.5%)
   * - ``oyx_wht_stage_pair.sv``
     - 79 of 80 (98.8%)
     - 128 of 128 (100%)
     - 79 of 80 (98.8%)
     - 128 of 128 (100%)
   * - ``oyx_wht_factor_pair.sv``
     - 18 of 18 (100%)
     - 36 of 36 (100%)
     - 18 of 18 (100%)
     - 36 of 36 (100%)
   * - ``oyx_wht_factor_ctx.sv``
     - 66 of 67 (98.5%)
     - 189 of 190 (99.5%)
     - 66 of 67 (98.5%)
     - 190 of 190 (100%)
   * - ``oyx_wht_factor_exact.sv``
     - 12 of 12 (100%)
     - 27 of 27 (100%)
     - 12 of 12 (100%)
     - 27 of 27 (100%)
   * - ``oyx_wht_factor_operands.sv``
     - 34 of 34 (100%)
     - 40 of 40 (100%)
     - 34 of 34 (100%)
     - 40 of 40 (100%)
   * - ``oyx_wht_fold.sv``
     - 41 of 41 (100%)
     - 49 of 49 (100%)
     - 41 of 41 (100%)
     - 49 of 49 (100%)
   * - ``oyx_wht_mac.sv``
     - 37 of 37 (100%)
     - 35 of 36 (97.2%)
     - 37 of 37 (100%)
     - 35 of 36 (97.2%)
   * - ``oyx_wht_mul.sv``
     - 5 of 7 (71.4%)
     - 2 of 2 (100%)
     - 5 of 5 (100%)
     - 2 of 2 (100%)
   * - unit oyx_wht
     - 296 of 300 (98.7%)
     - 513 of 516 (99.4%)
     - 296 of 298 (99.3%)
     - 514 of 516 (99.6%)

The points left unhit in the unit cannot be reached in this build:

* ``oyx_wht.sv`` selects the slot of a W store address with
  ``WideUnit ? wword_slot(w_raddr) : ...``, and ``oyx_wht_mac.sv`` decodes
  COEF_PAIR under ``if (WideUnit)``. Verilator counts both arms of these
  conditions on a parameter, and the 4-lane arm is constant here. This
  leaves ``oyx_wht.sv`` alone at 7 of 8 branches (87.5%), so the script holds
  the unit as a whole and the seven submodules to the target, and not that
  file.
* The default items of the state cases of ``oyx_wht_factor_ctx`` and
  ``oyx_wht_stage_pair``, whose enums use 9 of 16 codes. Control state is
  reset, and every assignment takes a listed state.
* The two lines of ``row_offsets`` in ``oyx_wht_mul.sv``, which runs only at
  elaboration. The exclusion file lists them, as it lists the elaboration
  functions of ``oyx_demap``.

Results
^^^^^^^

The last run of ``make coverage RX16=1`` ran the 78 lines of the two
lists and measured the figures below. Every test passed, every ``rx16_``
cover point except the three unreachable ones was hit, and none of those
three was.

.. list-table::
   :header-rows: 1
   :widths: 22 36 21 21

   * - Unit
     - Files
     - Lines
     - Branches
   * - oyx_regs
     - ``oyx_regs.sv``
     - 32 of 32 (100%)
     - 44 of 44 (100%)
   * - oyx_job
     - ``oyx_job.sv``, ``oyx_job_*.sv``
     - 107 of 109 (98.2%)
     - 178 of 178 (100%)
   * - oyx_dma
     - ``oyx_dma.sv``, ``oyx_dma_*.sv``
     - 78 of 78 (100%)
     - 142 of 142 (100%)
   * - oyx_aug
     - ``oyx_aug*.sv``
     - 94 of 94 (100%)
     - 128 of 128 (100%)
   * - oyx_qrd
     - ``oyx_qrd*.sv``
     - 83 of 83 (100%)
     - 144 of 144 (100%)
   * - oyx_filt
     - ``oyx_filt*.sv``
     - 57 of 57 (100%)
     - 105 of 106 (99.1%)
   * - oyx_fbuf
     - ``oyx_fbuf.sv``
     - 3 of 3 (100%)
     - 10 of 10 (100%)
   * - oyx_eq
     - ``oyx_eq.sv``, ``oyx_eq_iqbuf.sv``
     - 40 of 40 (100%)
     - 67 of 72 (93.1%)
   * - oyx_eq_interp
     - ``oyx_eq_interp*.sv``
     - 40 of 40 (100%)
     - 85 of 85 (100%)
   * - oyx_eq_mac
     - ``oyx_eq_mac.sv``
     - 34 of 34 (100%)
     - 9 of 10 (90.0%)
   * - oyx_wht
     - ``oyx_wht*.sv``
     - 296 of 298 (99.3%)
     - 514 of 516 (99.6%)

Every unit meets the target, and so does each part of the whitening unit,
with the figures given under Whitening unit at 16 antennas. The points that
the run leaves unhit in the other units are of two kinds:

* Branches on a parameter of another setting, which are constant in this
  build: the one-layer equalizer of the reduced layout size (five branches
  of oyx_eq and one of oyx_eq_mac) and the one-row filter stage of the
  8-antenna build (one branch of oyx_filt_row).
* Cases that the meet, kill and recovery tests of ``dv/tb/tests.txt`` reach
  and the 16-antenna lists do not: a job started in the cycle of ABORT or
  SOFT_RESET (two lines of oyx_job).

The run above took ``JOBS=2`` on a machine of 8 cores shared with other
runs. It reused a coverage build of the same sources, and its 78 runs and
the report took 6 minutes 5 seconds. A build from an empty folder took
6 minutes 6 seconds on the same machine.

Use cases
---------

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Case
     - Tests
     - Cover points
   * - 1. Full slot in time: 273 PRBs, 8x8, 256-QAM, two occasions, at most
       184,000 cycles, QR and equalizer busy at least 85%
     - ``perf_slot``, under the acceptance profile: read and write latency
       random from 1 to 200 cycles, no read ready gaps, and random AW and W
       ready gaps
     - ``full_slot_job``, ``ping_pong_overlap``, ``reads_8_outstanding``,
       ``writes_8_outstanding``
   * - 2. Equalized symbols within -40 dB of double-precision MMSE, LLR signs
       on 99.9% of bits
     - ``make accuracy``, on 2,000 Rayleigh and correlated channels of seed
       2024 at 0 to 30 dB, plus 500 with a 20 dB layer power spread. The
       symbol error is taken over the 2,000, and the LLR and SINR figures
       over all 2,500. It also counts the LLRs output as zero whose float
       LLR is 1 unit or more, and fails on more than the 3 listed in
       ``dv/known_issues.txt``. The
       constellations and bit order come from py3gpp nrSymbolModulate, and
       py3gpp nrSymbolDemodulate checks the signs of the float demapper for
       QPSK and 16QAM. Every top-level job is bit-exact against the model.
     - None, the check is on the model
   * - 3. Shape change at run time, M of 1 to 8, N of 1 to M, any PRB range
       and noise, bit-exact
     - ``mix_shapes``, ``mix_random_jobs``, ``b2b_2x2_then_1x1``,
       ``b2b_4x2_then_2x2``, ``job_3x3_16qam``, ``job_4x4_64qam``,
       ``job_8x8_256qam``, ``shapes_all``, the ``job_2x2_*`` tests
     - ``pair_cg.shape.mM_nN`` for all 36 shapes, ``pair_cg.qm.*``,
       ``shape_change_in_flight``, ``four_jobs_active``, ``two_occasions``
   * - 4\. Per-layer SINR within 0.5 dB, unbiasing gain
     - ``make accuracy``, over every layer whose float SINR is 0 to 30 dB.
       ``job_sinr_layout`` and every job test check the SINR reports and the
       LLRs of the unbiased symbols bit for bit.
     - None, the check is on the model
   * - 5. Recovery from SLVERR, DECERR, abort, an invalid descriptor and
       reset, with a bit-exact job after each
     - ``err_read_h``, ``err_read_noise``, ``err_read_iq``,
       ``err_write_llr``, ``err_write_sinr``, ``abort_mid_job``,
       ``abort_enabled``, ``abort_before_issue``, ``invalid_each_rule``,
       ``reset_mid_job``, ``soft_reset_mid_job``,
       ``kill_queued_writes_abort``, ``kill_queued_writes_read_error``,
       ``kill_in_write_burst_abort``, ``kill_in_write_burst_soft_reset``,
       ``kill_write_burst_sweep``, ``kill_write_burst_sweep_two_jobs``,
       ``kill_iq_boundary_abort``, ``kill_iq_boundary_soft_reset``,
       ``kill_iq_boundary_read_error``, ``mix_random_recovery``
     - ``read_slverr``, ``read_decerr``, ``write_slverr``,
       ``write_decerr``, ``record_cg.status.*``, ``killed_pair``,
       ``abort_with_jobs``, ``kill_with_writes_outstanding``,
       ``error_after_kill``, ``reset_mid_job``

``kill_in_write_burst_abort`` and ``kill_in_write_burst_soft_reset`` write
ABORT or SOFT_RESET while a W burst of a 30-PRB 2x2 256-QAM job is partly
sent: its AW has been accepted, the number of W beats drawn from the seed
(1 to 5) has been accepted, and WLAST has not. WREADY is low on half the
cycles at random and is held low over the CTRL write, so the kill lands
after exactly that beat. The burst must then send its other beats with WLAST
on beat AWLEN + 1 and get its response, the job must write nothing outside
its own LLR and SINR bytes and each of its blocks in full or not at all, its
record must show ABORTED or SOFT_RESET, and the next job must be bit-exact
(the job queued behind the abort, or a new job after the soft reset). The
seeds in ``dv/tb/tests.txt`` place the kill after beats 1, 2, 4 and 5 of a
7-beat burst for ABORT, and after beats 1, 2 and 3 of a 7-beat burst and
beat 1 of a 5-beat burst for SOFT_RESET.

``kill_write_burst_sweep`` places the kill after every W beat of a burst, on
21 jobs of 8 to 12 PRBs with 6 or 8 data symbols: MMSE, IRC and INTERP jobs
at 1x1, 2x2, 3x3, 4x2, 4x4, 8x4 and 8x8, with each modulation order used on
every kind. MMSE and INTERP jobs have two occasions and IRC jobs one. A probe
run of each job alone records its write bursts in AW order. The test then
takes the longest burst nearest the first eighth of the job's bursts and, in
a fresh run for each offset, holds WREADY low once that burst has sent 0 to
AWLEN of its W beats (0 means that its AW has been accepted and no W beat
has). ABORT or SOFT_RESET is written 0 to 3 cycles later and WREADY is
released 0 to 3 cycles after the write, both drawn from the seed. The
shortest burst of the job, which on the current RTL is a one-beat SINR
report or a piece of an LLR block cut at 4 KB, is stopped the same way
before its only beat. The offsets are counted in W beats, not in cycles, and
only these two bursts of each job are stopped.

After each kill, every write burst of the run must get exactly AWLEN + 1 W
beats, in AW order, and its response, and the AXI slave fails any beat with
WLAST elsewhere than on beat AWLEN + 1. The stopped burst must send its
remaining beats after the kill. The killed job's record must carry its tag,
ABORTED or SOFT_RESET, a zero FAIL_ADDR and a zero word 7, each of its LLR
blocks and SINR reports must be written in full or not at all, and its
reads must stay within the bound of the per-job bus check. A job of the same
kind and shape at the next modulation order must then be bit-exact. After
ABORT it is pushed at once, so it runs while the killed job drains, and
after SOFT_RESET it is pushed when SOFT_RESET_ACTIVE has cleared.

``kill_write_burst_sweep_two_jobs`` does the same on six jobs of 6 to 10
PRBs (2x2 and 8x8 MMSE, 4x2 and 8x4 IRC, 4x4 and 1x1 INTERP), each with a
second job of the same kind and shape, at another modulation order, pushed
right behind it. The stopped bursts are taken from the first job, STATUS
must show both jobs started just before the kill, and both must be killed,
with the record and block checks above applied to each.

On the current RTL all 376 kill runs of ``kill_write_burst_sweep`` (seed 9401)
and all 122 of ``kill_write_burst_sweep_two_jobs`` (seed 9402) pass. The
killed job leaves some of its blocks unwritten in 252 of the 376 runs, and
220 of the 244 jobs killed in the two-job runs do, so most kills came before
the later PRBs were in flight. In ``make -C dv/tb test GROUPS=reset``, on a
machine busy with other runs, the two tests took 66 and 29 seconds. Run
alone they took about 25 and 11 seconds of processor time.

The ``kill_iq_boundary_*`` tests kill a job on every cycle around the IQ reads
of one PRB boundary. Each runs four jobs alone: 8x4 with S = 1 and 12 PRBs,
8x8 with S = 1 and 16 PRBs, 2x2 with S = 2, two occasions and 10 PRBs, and 1x1
with S = 1 and 12 PRBs. The IQ items lie PRB-major in symbol planes of whole
4 KB pages, and every item of the fourth, thirteenth, fifth or seventh PRB of
the job starts half its beats before a 4 KB boundary. Because no burst crosses
4 KB, that PRB takes one AR burst more per symbol than the PRBs on either
side. ARREADY is low on half the cycles at random. A probe run records the AR
bursts. The edge bursts are the last IQ burst of the PRB before the cut one,
every IQ burst of the cut PRB and the first IQ burst of the PRB after it.
Every edge burst must wait for ARREADY, whatever the seed, so while the probe
shows one accepted in its first ARVALID cycle, the probe is run again with
ARREADY held low for 2 cycles from that cycle, up to 16 probes per job. The
kill cycles run from 3 cycles before the ARVALID to 3 cycles after the
handshake of each edge burst, joined across gaps of up to 12 cycles. In the
8x8 job the second burst of the cut PRB waits about 500 cycles for IQ buffer
credits, and that gap is not swept. Each kill is a fresh run that repeats the
last probe, with its ARREADY holds, up to the kill.

The read error is a SLVERR on the next R beat of the H burst at the head of
ARID 0 in the cycle before the kill, sent in that cycle whatever its latency.
In the read error runs H bursts take 300 cycles more than drawn and noise
bursts one cycle, so that an H burst is nearly always outstanding. When a
noise burst or no burst is at the head, ARID 0 sends no beat from the last
cycle in which an H burst of the job was, however long before, so that this
H burst is still outstanding when the error is sent. The hold can move the IQ
reads, so the test counts the runs in which the kill then falls outside the
window of the run.

After each kill the record must carry ABORTED, SOFT_RESET, or AXI_READ_ERROR
with the address of the failing H burst, and the next job (same shape, 2
PRBs, next modulation) must be bit-exact. It is pushed at once after ABORT
and the error, and after SOFT_RESET_ACTIVE has cleared for the soft reset.
Every IQ burst of the killed job whose ARVALID rises after the kill cycle must
be for a PRB at most one past that of the last IQ address before the kill, or
for a PRB whose H or noise address was issued before the kill or lies in the
task pair after the last one issued. Every IQ item with a beat read before
the kill must be read in full. The per-job bus check applies as well.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Kill runs
     - Result
     - Wall time
   * - ``kill_iq_boundary_abort``
     - 9501
     - 113
     - all pass
     - 6.5 s (3.1 s of processor time)
   * - ``kill_iq_boundary_soft_reset``
     - 9501
     - 113
     - all pass
     - 6.8 s (3.6 s)
   * - ``kill_iq_boundary_read_error``
     - 9501
     - 129, of which 20 hold ARID 0 and 6 of those fall outside the window
     - all pass
     - 7.9 s (4.1 s)

The wall times were measured on a machine busy with other runs. The three
tests also pass on seeds 1651 to 1663. In 3 ABORT,
3 SOFT_RESET and 4 read error runs the IQ reads went two PRBs past the last
IQ address before the kill, each time to a PRB whose H had been issued before
it.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Covered by
   * - The two halves of Q stay orthonormal within the stated bound
     - ``make model`` fails if any entry of Q^H Q differs from the identity
       by more than 2^-15, over 200 channels of each of 8 shapes from 1x1 to
       8x8. The RTL matches the model bit for bit on every filter row in
       ``dv/unit/qrd`` and on every output byte in every job test.
   * - R stays upper triangular with a real, positive diagonal
     - ``make model``, and the ``DiagonalPositive`` assertion of
       ``oyx_qrd_chain`` in every test. R is not stored beyond its diagonal,
       so the triangular part holds by construction.
   * - Every RE writes exactly one LLR group, to its own address, once
     - The memory check at the end of every top-level test counts the writes
       of every byte. Each byte of a job that completes OK must be written
       exactly once, with the model's value, and a byte outside every job's
       LLR and SINR bytes must never be written. The bytes of a killed job
       are not compared. The per-job bus check below also fails a job,
       killed or not, that writes one of its bytes twice. The
       ``kill_queued_writes_*``, ``kill_in_write_burst_*`` and
       ``kill_write_burst_sweep*`` tests, which
       kill a job with write blocks queued or a burst half sent, also check
       that each of its LLR blocks and SINR reports is written in full or
       not at all.
   * - The equalizer never reads a filter bank that the QR side is writing
     - The ``WriteOnlyQrBank`` and ``ReadOnlyHeldBank`` assertions of
       ``oyx_fbuf`` and ``StageReadsHeldBank`` of ``oyx_eq`` in every test,
       and ``dv/formal/job_banks.sby``

IQ stream checker
-----------------

The testbench binds ``dv/tb/oyx_check_iq.sv`` to oyx_eq in the RTL builds of
``make test`` and ``make coverage``, so its assertions run in every top-level
test. The IQ read data of oyx_dma
has no ready. oyx_eq takes a beat in the one cycle in which
``iq_beat_valid_i`` is high, and the read data register that both streams
share can hold an H beat in the next cycle, so no hold time applies. The
checker instead counts the beats taken and the credits returned on
``iq_credit_o``, and asserts that every beat arrives with a free place in the
IQ buffer (``IqBeatHasPlace``) and that no credit returns a beat that has not
been taken (``IqCreditTaken``). A soft reset clears the count.

Per-job bus check
-----------------

Every top-level test gives each job its own address window, so the items of
two jobs never share a beat, and the testbench gives every bus burst to the
one job that it belongs to:

* An AR burst belongs to the job in flight (pushed, and its record not yet
  seen) whose H and noise items (ARID 0) or IQ items (ARID 1) hold every beat
  of the burst. A burst that no such job holds fails the test, so a job
  reads only its own items and never after its record is posted.
* A write burst belongs, when its response is accepted, to the job in
  flight whose LLR and SINR bytes hold every strobed byte. A burst that no
  such job holds fails the test, and so does a byte that its job has
  written before, also for a killed job.
* A FLUSHED or INVALID_DESCRIPTOR job must make no burst at all.
* A killed job may go on reading after the cycle in which its cause counts
  (the access phase of the CTRL write, or the cycle after the error
  response), but only the items of PRBs up to the furthest that either
  stream had requested, as the interface specification states, and at most
  one task pair of H and noise items and one PRB of IQ items beyond the last
  address each stream had issued on the AR channel in or before that
  cycle.

The IQ part of this rule is also asserted in the RTL, so it runs in every
top-level test. ``killed_iq_bound_a`` of oyx_job_iq follows each IQ command to
the cycle in which its last AR burst becomes valid. It fails when a command of
a killed job gets there with a PRB more than one past the PRB of the last
command that got there before the kill, unless the pair side had requested
the H of that PRB by the kill or in the pair it had in progress. A command
that gets there in the first cycle in which oyx_job_iq sees the kill counts as
issued after it. The ``IqIssuedThenValid`` assertion of oyx_dma_rd checks the
timing of ``iq_cmd_issued_o`` that this relies on, also in ``dv/unit/dma``.

Jobs pushed twice from an unchanged window (``reg_window_keep``,
``reg_push_back_to_back``) read the same items, so a read burst of theirs can
belong to either job. Such a burst is counted as shared and left out of the
killed-job rule, and a write burst goes to the first of them that has not yet
written its bytes. The end of every test logs the bursts given to jobs, the
shared ones and, for every killed job, the PRBs that its streams had reached
at the kill and the reads that followed it. The model stand-in plants a
double write (``double_write`` in ``dv/tb/selftest.txt``) that the check
must report. The stand-in runs one job at a time, so it cannot run the meet
tests or the kill tests that start several jobs.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Case
     - Tests
     - Cover points
   * - Rank-deficient H, a zero column or two equal columns, small noise
     - ``corner_channels``, ``make corners``, which fails if the worst
       layer's symbol error of two equal columns at small noise rises above
       -8.6 dB (known -9.1 dB)
     - ``floored_task``
   * - Noise variance programmed as zero
     - ``corner_zero_noise``, ``corner_channels``
     - ``zero_noise``, ``floored_task``
   * - A column norm below the smallest scaling shift
     - ``corner_channels`` (a column of entries from -1 to 1),
       ``sat_scaling_limits`` (a single unit entry at zero noise),
       ``make corners``, which fails if that layer's symbol error at zero
       noise rises above -14.0 dB (known -14.5 dB)
     - ``aug_column_shift_highest``, ``floored_task``
   * - All-zero H with zero noise, which leaves the task singular
     - ``corner_singular_task``, ``corner_channels``,
       ``sat_scaling_limits``, ``make corners``
     - ``singular_task``, ``aug_zero_variance``
   * - A one-PRB job followed by a layer-count change
     - ``b2b_one_prb_layer_change``, ``corner_one_prb_layers``
     - ``one_prb_then_layer_change``
   * - An AXI error in mid-slot
     - ``err_slot_8x8_read``, ``err_slot_8x8_write``,
       ``err_slot_8x8_last_write``
     - ``error_mid_job``

Interference-rejection combining
--------------------------------

An IRC job (descriptor word 1 bit 17) is checked like an MMSE job: every LLR
and SINR byte against the model, every byte outside the job's outputs never
written, and the whole record, including word 6 (IRC_FLOORED_COUNT and
IRC_DIAG_COUNT), which must be zero for an MMSE job and for an
INVALID_DESCRIPTOR or FLUSHED record. The AXI model accepts reads of an IRC
job only inside the whole beats of its covariance items, its H items and its
IQ items.

The stimulus draws 1 to 4 interferers per PRB, each with its own Rayleigh or
correlated M x 1 channel and its own modulation, at -10 to 30 dB over the
noise, with the wanted layers at 0 to 30 dB SNR. The noise level is chosen so
that the received power matches an MMSE job of the same level. The
covariance item is either exact (the sum of the interferer covariances plus
s2 I) or the sample covariance of 24 residual samples, rounded to integers,
and the received samples are H x plus every interferer's channel times its
own symbol plus noise. Channel and interferers are fixed over a PRB, and the
second occasion's channel can be scaled against the first (-24 to +3 dB).
Some jobs write random values into the ignored imaginary parts of the
diagonal. The corner kinds replace the covariance of a PRB: zero, rank one
(one interferer at 25 to 30 dB, integer channel and no noise, so R is
exactly rank one), the indefinite 2^20 [[1,2,0],[2,1,2],[0,2,1]] (on the
first three antennas, 2^20 on any further diagonal entry), one diagonal
entry negated, every diagonal entry negated or zero, and s2 I.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``irc_shape_1x1``, ``irc_shape_2x2``, ``irc_shape_3x3``,
       ``irc_shape_4x2``, ``irc_shape_4x4``, ``irc_shape_8x4``,
       ``irc_shape_8x8``
     - Four jobs of the shape: one occasion with QPSK and 64-QAM, two
       occasions with 16-QAM (second occasion 24 dB weaker) and 256-QAM (3 dB
       stronger), exact and estimated covariances, bit-exact
   * - ``mix_irc_random``
     - 24 back-to-back MMSE and IRC jobs of random shapes, including 2x2,
       3x3, 4x4 and 8x8 of both kinds, without draining, bit-exact
   * - ``shapes_all_irc``
     - Every shape from 1x1 to 8x8 as an IRC job, with one-PRB MMSE jobs of
       random shapes in between
   * - ``b2b_irc_one_prb_layer_change``
     - One-PRB IRC jobs followed by MMSE jobs with another layer count, and
       the reverse
   * - ``irc_record_counts``
     - Jobs whose PRBs draw every covariance kind. The model must count every
       indefinite and negative-diagonal PRB (M of 2 or more) in
       IRC_DIAG_COUNT and every rank-one PRB in IRC_FLOORED_COUNT or, from
       M = 3, in IRC_DIAG_COUNT, and the block's word 6 must match the
       model's. A rank-one R can go to the diagonal rule because the rounding
       residual behind a floored pivot is scaled up by its large inverse root
       and can take a later pivot below minus the floor
   * - ``perf_slot_irc``
     - The IRC slot job (273 PRBs, 8x8, 256-QAM, 12 symbols, two occasions,
       estimated covariances) under the acceptance profile: at most 184,000
       cycles (record word 5), and PERF_QR_BUSY and PERF_EQ_BUSY each at
       least 85% of them, measured as in ``perf_slot``
   * - ``corner_irc_zero``, ``corner_irc_rank_one``,
       ``corner_irc_indefinite``, ``corner_irc_negative_diagonal``
     - For each shape, a job with the corner covariance over 1 to 3 PRBs and
       one over 4 PRBs with two occasions, then an ordinary IRC job of the
       shape. The model's word 6 is checked against the kind (ZERO and
       non-positive diagonals count in neither field)
   * - ``corner_irc_identity_vs_mmse``
     - An MMSE job with noise s2 and an IRC job with R = s2 I on the same H
       and samples. The equalized symbols of the two, formed by the model,
       must agree within -40 dB of their energy, and both jobs run bit-exact
   * - ``corner_irc_one_antenna``, ``corner_irc_square``
     - M = 1 with every covariance kind, and N = M from 1 to 8 with
       interferers at 20 to 30 dB
   * - ``sat_irc_factor``, ``sat_irc_fold``
     - Constructed covariances (and, for the fold, a channel) that clamp
       each sat_24 of the factor and the sat_16 of the fold, each followed
       by an ordinary IRC job of its shape, bit-exact. See Saturations and
       clamps
   * - ``invalid_irc_descriptor``
     - NOISE_BASE and NOISE_PRB_STRIDE multiples of 4 but not of 32 give
       INVALID_DESCRIPTOR with no bus traffic, while the same descriptor
       without the IRC bit is valid in the model. Valid IRC and MMSE jobs
       follow each one, bit-exact
   * - ``err_irc_slot_cov_slverr``, ``err_irc_slot_cov_decerr``,
       ``err_irc_slot_h_slverr``, ``err_irc_slot_h_decerr``
     - An error response on a covariance or H read near PRB 136 of an IRC
       slot job, with an IRC job and an MMSE job started behind it. The slot
       job ends with AXI_READ_ERROR and the failing address, the jobs behind
       and an IRC and an MMSE job after it are bit-exact
   * - ``abort_irc_mid_job``, ``soft_reset_irc_mid_job``,
       ``reset_irc_mid_job``
     - ABORT at PRB 40, SOFT_RESET at PRB 24 and rst_ni at PRB 16 of an 8x8
       two-occasion IRC job with a second IRC job started behind it. An IRC
       and an MMSE job queued behind the kill (or run after it) are
       bit-exact
   * - ``abort_irc_cov_window``
     - ABORT placed on each cycle from 12 cycles before the covariance
       request of PRB 40 of an 8x8 IRC job to 3 cycles after the request of
       its first H item, each in a replay of one probe run, with a second IRC
       job started behind it. Both end ABORTED, and an IRC and an MMSE job
       after them are bit-exact
   * - ``mix_random_recovery_irc``
     - ``mix_random_recovery`` with about 60% of its jobs IRC, whose read
       errors can fall on any beat of a covariance item

The cover points of oyx_wht in ``dv/tb/oyx_cover_wht.sv`` record the factor
outcomes (``wht_floored_prb``, ``wht_diagonal_prb``, ``wht_zero_prb``), a W
store with every one of its eight slots held by a PRB, so that the next IRC
pair waits in oyx_job (``wht_w_store_full``, bound to the W slot allocator), a
row FIFO of the fold at 16 rows, the row being issued included
(``wht_row_fifo_full``, unreachable), and each pair of MAC array clients
asking in the same cycle (``wht_fold_vs_factor``, ``wht_fold_vs_whiten``,
``wht_factor_vs_whiten``). Its saturation points are listed under Saturations
and clamps.

The design review rows of the IRC plan are covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Tests
   * - IRC1
     - ``abort_irc_mid_job``, ``abort_irc_cov_window``,
       ``soft_reset_irc_mid_job``, ``reset_irc_mid_job``, the four
       ``err_irc_slot_*`` tests and
       ``mix_random_recovery_irc``
   * - IRC2
     - ``corner_irc_indefinite``, ``corner_irc_negative_diagonal``,
       ``corner_irc_rank_one``, ``corner_irc_zero`` and
       ``corner_irc_identity_vs_mmse``, with ``make corners`` and
       ``make ranges`` on the model
   * - IRC3
     - The ``irc_shape_*`` tests (second occasion 24 dB weaker or 3 dB
       stronger than the first), ``mix_irc_random`` and ``shapes_all_irc``,
       with ``make accuracy`` on the model
   * - IRC4
     - ``perf_slot_irc``

The tests that need several jobs started at once (the ``err_irc_slot_*``
tests and the three kill tests) fail on the model stand-in of
``make -C dv/tb selftest``, which starts one job at a time, so the IRC groups
are not part of the self-test.

Filter interpolation
--------------------

An INTERP job (descriptor word 1 bit 18, weights in words 16 to 19) is checked
like any other job: every LLR and SINR byte and the whole record against the
model. The estimator gives each data symbol of an INTERP job the channel
mixed from the two occasions' channels with the symbol's weight, so the
decoder summary stays meaningful. Weights of the symbols at and above S are
random bytes, SPLIT takes any value from 0 to 15, and some jobs set the
reserved bits 31:16 of word 19, because all of them are ignored. Every test
of this section runs under the acceptance profile of the slot job.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``interp_shapes_small``, ``interp_shapes_wide``
     - 1x1, 2x2, 3x3, 4x2, 4x4, 8x4 and 8x8, each with every modulation and
       S = 1, 12 and 14, over 1 to 3 PRBs. The weights of a job are drawn
       from 0, 1, 64, 127 and 128 per symbol, one of these for every
       symbol, uniform from 0 to 128, a step from 0 to 128, or the weights of
       DMRS at slot symbols 2 and 11. The first test also checks the encoding
       of the example weights of the interface specification
   * - ``interp_shapes_irc``
     - The same jobs as IRC jobs at the seven shapes
   * - ``interp_equals_split``
     - 16 pairs of a SPLIT job and an INTERP job whose weights are 0 below
       that SPLIT and 128 from it on, at every shape above and at random
       shapes, about a third IRC. Both read the same inputs, the INTERP job
       writes to another window. The model must give both jobs the same
       bytes, and the block must write the same memory image and the same
       record words 1 to 4, 6 and 7 for both
   * - ``interp_mix``
     - Every shape from 1x1 to 8x8 once, back to back without draining, in
       random order: one or two occasions, INTERP on about 60% of the
       two-occasion jobs, about 35% IRC, 1 to 40 PRBs. About 15% of the
       jobs have a zero column or two equal columns drawn apart for each
       occasion, so layers are dead in one task only
   * - ``perf_slot_interp``
     - The INTERP slot job (273 PRBs, 8x8, 256-QAM, 12 symbols, weights 0,
       0, 14, 28, 43, 57, 71, 85, 100, 114, 128 and 128): at most 184,000
       cycles, and PERF_QR_BUSY and PERF_EQ_BUSY each at least 85% of them,
       measured as in ``perf_slot``
   * - ``reg_interp_window``
     - The 20-word window written in random order over junk and in
       descending order, then pushes that rewrite only the tag and words 16
       to 19, nothing, or only word 1 (INTERP cleared, then set again with
       weights written while it was clear), each job bit-exact. Then 16
       INTERP jobs fill the queue while ENABLE is clear, all 20 words are
       written, and the window pushed after the first pop must still be the
       last job's
   * - ``reg_interp_push_wait``
     - A push right after a push (exactly 8 wait states), then writes of
       words 16 to 19, the tag and the output bases in three orders, each
       with the wait states of its word's copy cycle. The second push must
       copy the old weights, and the third job the new ones

Interpolation corners, bank handoff and recovery
------------------------------------------------

These tests run under the acceptance profile of the slot job and check every
job bit for bit against the model, like the tests above. The corner tests
write the inputs of a job, then rewrite H or the noise of chosen tasks and
run the model on the result. Before the job is pushed, the model's task
arithmetic confirms that each PRB reaches its corner, and the test fails if
no PRB of a job does. A job of the same shape without INTERP follows every
corner job.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``interp_dead_one_task``
     - A zero column in occasion 0, in occasion 1, or a different one in
       each, so that a layer is dead in one task of its PRB only, at 8x4,
       4x4, 2x2, 8x8, 3x2 and 8x1
   * - ``interp_zero_weight_layer``
     - 256-QAM, one column of one occasion scaled to 30 to 40 dB below the
       noise until the layer is live with a zero LLR weight, while the same
       layer of the other task has a nonzero weight
   * - ``interp_exponent_gap``
     - One task near full scale and the other either a nearly singular
       matrix at zero noise or the first scaled by 2^-10 in amplitude. At
       8x2 and 4x2 the row exponents of a layer must lie at least 20 apart,
       so the smaller row is shifted out entirely. A small H limits the gap
       to about 19 at 2x2, and the 2^-10 scaling alone (8x1 and 8x8) gives
       about 10
   * - ``interp_singular_task``
     - All-zero H in one occasion and zero noise, alternating between the
       occasions, S of 1 to 14. SINGULAR_COUNT must count the singular tasks
   * - ``interp_irc``
     - IRC jobs with INTERP at seven shapes, with occasion 1 at 2^-10 of
       occasion 0 in amplitude or 8 dB above it
   * - ``interp_split_ignored``
     - Nine INTERP jobs (1x1, 2x2, 3x2, 4x4, 8x4, 8x8 and 8x1, and IRC jobs
       at 4x2 and 8x8), each pushed once for every SPLIT value of 0, 1, S-1
       and 15. The copies read the same inputs and write to windows of their
       own. In the MMSE jobs the PRBs take in turn a zero column in occasion
       0, an all-zero H in occasion 1 at zero noise (occasion 1 singular,
       occasion 0 floored), occasion 1 at 2^-5 in amplitude, and the drawn
       channel, so the two tasks of a PRB differ in dead layers, flags or row
       exponents. In the IRC jobs occasion 1 is 12 dB above occasion 0 or 30
       dB below it. The model must give every copy the same bytes, and the
       block must write the same memory image and the same status and record
       words 1 to 4, 6 and 7 for every copy
   * - ``interp_b2b_one_prb_s1``, ``interp_b2b_one_prb_s12``
     - One-PRB 8x8 INTERP jobs with S = 1 or 12, each followed back to back
       by a job of another shape with INTERP or without, then one-PRB INTERP
       jobs changing shape each time (review case INT1)
   * - ``interp_killed_pair_s1``, ``interp_killed_pair_s12``
     - A 3-PRB 8x8 INTERP job, a one-PRB 8x8 INTERP job whose pair waits for
       a bank, and a 4x2 INTERP job. A probe run finds the cycles of the
       one-PRB job's first H request and first write. 12 runs write ABORT
       at points spread from that request to 40 cycles past that write, and
       16 more every 10 cycles over the 150 cycles before it. Each killed job must complete ABORTED or, if it posted first,
       OK, and the two jobs after the abort must be bit-exact
   * - ``interp_killed_pair_read_error``
     - Four rounds of a 3-PRB 8x8 INTERP job, then a one-PRB 8x8 INTERP job
       with S = 1 or 12 and an error response on one of its H or IQ reads,
       then an INTERP and a SPLIT job that must be bit-exact
   * - ``invalid_interp_descriptor``
     - INTERP with TWO_OCC clear, a weight of 129 or 255 below S, and
       WEIGHT[13] of 129 at S = 14, each invalid without bus traffic. Weights
       above 128 from S on, SPLIT of 0 or 15, S = 1 with two occasions,
       reserved bits of word 19 and weights above 128 with INTERP clear, each
       valid and bit-exact. Every case is followed by an INTERP job, then the
       invalid cases are pushed between valid jobs
   * - ``err_interp_iq_slverr``, ``err_interp_iq_decerr``
     - An error response on one IQ read in the middle of the INTERP slot job,
       with an INTERP and a SPLIT job started behind it, then two jobs after
       the error
   * - ``abort_interp_mid_job``, ``soft_reset_interp_mid_job``,
       ``reset_interp_mid_job``
     - The kill at the IQ request of PRB 40, 24 or 16 of an 80-PRB 8x8 INTERP
       job, with an INTERP job started behind it and an INTERP and a SPLIT
       job queued, as for IRC
   * - ``mix_random_recovery_interp``
     - The random recovery mix with INTERP on 60% of the jobs and IRC on 30%
   * - ``kill_reads_interp_mix``
     - The same mix on eight seeds whose killed job has one or two data
       symbols, so that whole PRBs of IQ commands can wait in the DMA when
       the kill comes. In two of them the job has one occasion, and its last
       killed pair has one task because the next PRB's IQ was not requested
   * - ``kill_reads_mix``
     - The recovery mix without INTERP on three seeds whose killed job has one
       or two data symbols, like those of ``kill_reads_interp_mix``
   * - ``kill_reads_sweep``
     - MMSE and IRC jobs with one occasion and INTERP jobs with two, of 5
       to 9 PRBs and S = 1 (1x1, 2x1 and 4x1) or S = 2 (8x2 and 2x2), so that
       each PRB is one or two IQ commands. A probe run finds each job's first read and last IQ
       read, and one run for every cycle between them writes ABORT on that
       cycle, then one run for every tenth cycle writes SOFT_RESET. The reads
       of every killed job must stay within the bound of the interface
       specification, and the job after it must be bit-exact

Like the IRC kill tests, the error and kill tests of this section and
``interp_killed_pair_*`` need several jobs started at once, so they fail on
the model stand-in. ``kill_reads_sweep`` and ``kill_write_burst_sweep`` run
one job at a time and pass on the stand-in, which keeps an AR that waits for
ARREADY until its handshake when its job is killed, and writes every block
that it has formed. They are not in the groups of the self-test, so you run
them on the stand-in with ``make -C dv/tb run-model``, for example
``TEST=kill_reads_sweep ARGS=+seed=9301``. Both passed there with the seeds
of ``dv/tb/tests.txt``. ``kill_write_burst_sweep_two_jobs`` needs two jobs
started at once and fails on the stand-in.

Interpolation rate
------------------

These tests run with memory that answers within 1 to 4 cycles and never
stalls a beat, so the IQ of a symbol is in the equalizer before the MAC array
needs it. Every job is checked bit for bit against the model, and assertion
MacFedInTime of oyx_eq fails on any MAC bubble that the interpolation stage
could have avoided (see the interpolation stage in the microarchitecture
document). A copy of the RTL whose stage marks each symbol filter full one
cycle late fails all three tests. In ``interp_rate_8x2`` it also fails in the
middle of a pair.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``interp_rate_8x2``
     - Four 8x2 INTERP jobs back to back, of 24, 16, 1 and 8 PRBs and 12 or
       14 symbols. The fill of a symbol filter takes exactly the 12 cycles
       that the MAC array spends on a symbol
   * - ``interp_rate_8x1``
     - 8x1 INTERP jobs of 24 and 16 PRBs, then four one-PRB jobs, each of
       which starts on a late bank. Then an 8x4 and a 6x6 INTERP job, each
       behind a one-occasion job (8x1 or 8x2, 14 symbols) whose pairs of two
       PRBs leave the QR engine time to fill the next bank early. The first
       fill of the larger shape outlasts the last symbol before it, so the
       MAC array waits up to the limit counted from the buffer's release
   * - ``interp_rate_8x8_late_bank``
     - 8x8 INTERP jobs of 1, 2 and 12 symbols behind and between 8x1 jobs.
       With one or two symbols the QR engine is far slower than the MAC
       array, so the bank of every pair becomes FULL late and the MAC array
       waits up to the limit counted from the offer

Filter interpolation against floating point
-------------------------------------------

``make accuracy`` checks INTERP on 2,000 PRBs of a channel set that changes
within the slot (seed 2047). Each entry of H is a sum of 16 sinusoids with
equally spaced arrival angles and random phases, so that it follows the Jakes
spectrum, with a maximum Doppler of 0, 100, 200, 300, 400 or 500 Hz at 30 kHz
subcarrier spacing (14 symbols in 0.5 ms). H is Rayleigh with the Kronecker
correlations of the MMSE set, at 0 to 30 dB SNR. The DMRS occasions are at
slot symbols 2 and 11, and the 12 data symbols carry 2 REs each with the
weights of the interface specification's example. The job sees H at the two
occasions either exact or estimated, with the noise of 6 REs per layer as a
type 1 DMRS gives. About a quarter of the PRBs carry one or two interferers
at -10 to 20 dB over the noise and run as IRC PRBs with an exact covariance or
one from 24 samples.

The floating-point reference forms the unbiased MMSE or IRC filter and the
SINR of each occasion in double precision and mixes both with WEIGHT[s]/128
for every data symbol. It zeroes a layer that the model flags as dead in either
task where 0 < WEIGHT[s] < 128, and in the chosen task where WEIGHT[s] is 0 or
128. The LLRs come from a max-log demapper scaled by the mixed SINR.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Check
     - Target
     - Run
   * - Mean equalized symbol error against the float mix
     - at most -40 dB of Es
     - ``make accuracy`` (a)
   * - LLR sign agreement, bits with float LLR above 1
     - at least 99.9%
     - ``make accuracy`` (b)
   * - Error against the sent symbols at 20 to 30 dB SNR, INTERP and the
       nearest occasion (SPLIT 6), for each Doppler value
     - INTERP lower at every nonzero value, equal bit for bit at 0 Hz with
       exact H
     - ``make accuracy`` (e)
   * - Layer-symbols zeroed by the dead-layer rule, and those the model and
       the reference zero differently
     - printed, and 0 different
     - ``make accuracy``, ``make corners``
   * - Weights of 0 and 128 against the SPLIT job, from the per-task model
     - bit-exact
     - ``make accuracy``
   * - The same PRBs as INTERP jobs of 20 descriptor words, against the PRB
       results (LLRs, SINR reports, dead flags, record)
     - bit-exact
     - ``make accuracy``
   * - The mix written again from the Arithmetic section, against the model's
       mixed rows, exponents and weights
     - bit-exact
     - ``make ranges``
   * - Every intermediate value of the mix, and the equalizer and demapper
       values on mixed rows, against its format, at received rms 4096 and 16
     - inside the format
     - ``make ranges`` on 1,000 PRBs of the set
   * - One occasion singular (4x4 and 2x2), and a live layer near -36 dB SINR
       at weight 0 in an 8x8 256-QAM PRB
     - dead flags, dead-layer rule and LLR signs as the float mix
     - ``make corners``

The random set never reaches the dead-layer rule, because a layer of a task
that is not singular is dead only when its MSE rounds to 1, far below the
SINR of any layer of the set, so the corner PRBs cover it. The design review rows INT2 and INT3 are covered by these runs
on the model, together with the bit-exact top-level INTERP tests.

Saturations and clamps
----------------------

Every saturation and clamp of the arithmetic in the microarchitecture
specification has a cover point, in both directions where there are two. The
points on the augmented rows, the filter writes, the equalizer items and the
demapper items are taken at the unit interfaces in ``dv/tb/oyx_cover.sv``. A
limit that shows only inside a unit is taken from that unit's own signals by
``oyx_cover_scale.sv`` (oyx_aug_scale), ``oyx_cover_pivot.sv``
(oyx_qrd_chain), ``oyx_cover_lane.sv`` (oyx_qrd_lane), ``oyx_cover_filt.sv``
(oyx_filt), ``oyx_cover_row.sv`` (oyx_filt_row) and ``oyx_cover_wht.sv``
(oyx_wht, oyx_wht_factor and oyx_wht_fold). Points marked unreachable
are listed with their reasons in ``dv/coverage_exclusions.txt``.

The ``sat_*`` tests write H, noise and IQ directly and check that the model
reaches each limit that the stimulus aims at, so they fail if a change of the
arithmetic moves a limit out of their reach.

.. list-table::
   :header-rows: 1
   :widths: 36 24 40

   * - Limit
     - Tests
     - Cover points
   * - Noise floor V = max(s2 2^20, Pmax), applied and not applied
     - ``sat_scaling_limits``, ``corner_zero_noise``, ``corner_channels``,
       ``mix_random_jobs``, and every job test for noise above the floor
     - ``aug_noise_floor_applied``, ``aug_noise_above_floor``
   * - V = 0, and a pivot norm below 2^8 (pivot shift held at 17)
     - ``sat_scaling_limits``, ``corner_singular_task``, ``corner_channels``,
       and every test with a killed pair for the pivot
     - ``aug_zero_variance``, ``qrd_pivot_singular``
   * - Noise shift v at -2 (s2 of 2^30 or more) and at 23 (V below 4)
     - ``sat_scaling_limits``
     - ``aug_noise_shift_lowest``, ``aug_noise_shift_highest``
   * - Column shift b_n at 4 (full-scale column on 8 rows) and at 31 (zero
       column with V of 1)
     - ``sat_scaling_limits``
     - ``aug_column_shift_lowest``, ``aug_column_shift_highest``
   * - Pivot shift s at -1 (norm of 2^44 or more), norm length clamp at 2^46
     - ``sat_scaling_limits``
     - ``qrd_pivot_shift_lowest``, ``qrd_pivot_norm_above_top`` (unreachable)
   * - sat_24 of the normalized pivot column and of the updated columns
     - None
     - ``qrd_normalize_sat_high``, ``qrd_normalize_sat_low``,
       ``qrd_update_sat_high``, ``qrd_update_sat_low`` (all unreachable)
   * - Dead layer (mse of 2^24 or more), all-zero row (mx = 0), max(mse, 1)
     - ``sat_scaling_limits``, ``corner_channels``
     - ``filt_dead_layer``, ``filt_zero_row``, ``filt_mse_floor``
       (unreachable)
   * - sinr8 clamped to 2^24 - 1 and to 0
     - ``sat_scaling_limits``, ``corner_zero_noise``, ``corner_channels``,
       ``mix_random_jobs``
     - ``filt_sinr_clamp_high``, ``filt_sinr_clamp_low`` (unreachable)
   * - Report at 65535 and weight at its upper limit (we 31, wm 2^16 - 1)
     - ``sat_scaling_limits``, the ``corner_*`` tests, ``mix_random_jobs``,
       ``job_8x8_256qam``
     - ``filt_report_limit``, ``filt_weight_limit``
   * - sat_16 of the filter mantissas
     - ``sat_filter_gain``
     - ``filt_gain_sat_high``, ``filt_gain_sat_low`` (unreachable)
   * - sat_8 of the row exponent
     - None
     - ``filt_exp_sat_high``, ``filt_exp_sat_low`` (both unreachable)
   * - Row exponent beyond the equalizer shift range (X above 15 or below -37)
     - None
     - ``eq_shift_floor``, ``eq_shift_ceiling`` (both unreachable)
   * - sat_16 of the equalized symbol
     - ``sat_symbols``, ``sat_scaling_limits``, ``corner_channels``
     - ``eq_symbol_sat_high``, ``eq_symbol_sat_low``
   * - LLR clamped to 127 and -127
     - ``sat_symbols`` and every job test
     - ``llr_clip_high``, ``llr_clip_low``, ``llr_saturated``
   * - IRC factor: inner sat_24 of rnd(P) and outer sat_24 of L
     - ``sat_irc_factor``, and for L also ``corner_irc_indefinite``,
       ``corner_irc_negative_diagonal`` and ``irc_record_counts``
     - ``wht_factor_p_sat``, ``wht_factor_l_sat``
   * - IRC factor: inner sat_24 of rnd(S) and outer sat_24 of Wx
     - ``sat_irc_factor``, ``corner_irc_rank_one``, ``irc_record_counts``
     - ``wht_factor_s_sat``, ``wht_factor_wx_sat``, ``wht_wx_sat`` (any
       written off-diagonal W part at a limit)
   * - IRC factor: sat_24 of the diagonal Wx word
     - None
     - ``wht_wx_diag_sat`` (unreachable)
   * - IRC fold: sat_16 of the folded row and sat_8 of its exponent
     - ``sat_irc_fold``
     - ``wht_fold_mant_sat``, ``wht_fold_exp_sat_high``,
       ``wht_fold_exp_sat_low`` (both unreachable)

The four sat_24 points of the factor are read where each rounding is
used: P when its word enters the L store, L on its lane write, and S and
-T on the W store write of their lanes. A PSD covariance keeps
abs(L[i][j]) below 2^23, so P and L clamp only for an indefinite R, which
``sat_irc_factor`` builds from an off-diagonal entry 2^-2 of the largest
diagonal entry above a first pivot at the floor. S and Wx clamp when a
weak first pivot precedes a second pivot at the floor, as in the rank-one R
2^20 [[2^-20, 2^-10], [2^-10, 1]]. ``sat_irc_factor`` checks in the model,
from the formulas of the specification, that its cases reach all four.
``sat_irc_fold`` draws 1x1 covariances and channels in the model until the
fold rounds a part up to 2^15, then runs that PRB.

The filter mantissa saturates only when the largest part of a row rounds to
within about 128 of 2^23 and the gain mantissa lies within about 256 of 2^24.
``sat_filter_gain`` finds such channels in the model (a 1x1 channel of
8192 + j h_im at zero noise) before it runs them. The low side cannot
saturate, because rnd(S[m], sh) is at least -2^23.

Filter interpolation stage
--------------------------

``oyx_cover_interp.sv`` binds the cover points of the interpolation stage to
oyx_eq. The weight classes are taken at the first read of each symbol of an
INTERP job. The alignment and dead-row points are taken in the first lane
stage of a mixed row.

.. list-table::
   :header-rows: 1
   :widths: 36 24 40

   * - Case
     - Tests that reach it
     - Cover points
   * - Weight 0, weight 128 and a weight between
     - ``interp_mix``, ``perf_slot_interp``
     - ``interp_weight_zero``, ``interp_weight_one``, ``interp_weight_mix``
   * - Alignment shift of 16 or more on a mixed row
     - ``interp_exponent_gap``
     - ``interp_align_wide``
   * - A layer dead in one task only, with a weight between
     - ``interp_dead_one_task``
     - ``interp_dead_one_task``
   * - An item with MAC work and its IQ beat waits for its symbol filter
     - ``interp_mix``, ``perf_slot_interp``
     - ``interp_late_fill``
   * - One symbol filter written while the other is full
     - ``interp_mix``, ``perf_slot_interp``
     - ``interp_both_buffers``

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Case
     - Tests
     - Cover points
   * - No port accepts a transfer while the block is in reset, and irq_o
       stays low
     - Every test during its first reset, and the tests below during theirs.
       ``reg_reset_first_cycle`` holds an APB access phase open through a
       reset.
     -
   * - rst_ni in mid-traffic
     - ``reset_mid_job``, ``reset_mid_write_burst``,
       ``reset_mid_read_burst``
     - ``reset_mid_job``, ``reset_with_traffic``
   * - An access in the first cycle after rst_ni
     - ``reg_reset_first_cycle``, ``reset_mid_job``,
       ``reset_mid_write_burst``, ``reset_mid_read_burst``
     - ``apb_first_cycle_after_reset``
   * - An APB access whose setup cycle falls in reset and whose access phase
       is held past it (PSLVERR, no effect)
     - ``reg_reset_held_access``
     -
   * - rst_ni asserted in the access phase of a push that waits for the copy,
       and of a read, held past the reset (PSLVERR and zero read data in the
       second cycle after the internal reset, nothing queued)
     - ``reg_reset_during_push_wait``
     -
   * - Soft reset in mid-traffic
     - ``soft_reset_mid_job``, ``soft_reset_four_jobs``,
       ``kill_in_write_burst_soft_reset``, ``kill_write_burst_sweep``,
       ``kill_write_burst_sweep_two_jobs``
     - ``soft_reset_with_traffic``, ``soft_reset_clear``
   * - An access in the first cycle after a soft reset
     - ``soft_reset_first_cycle``
     - ``apb_first_cycle_after_soft_reset``
   * - A push while the soft reset is active
     - ``soft_reset_refuse_push``
     - ``push_refused_soft_reset``

Requests that meet
------------------

Each case of the table in the interface specification, section Requests that
meet, has a test that first finds the cycle of one event in a probe run and
then replays the run with the other request placed around that cycle.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Requests in one cycle
     - Tests
     - Cover points
   * - DESC_PUSH and the start of a queued job
     - ``meet_push_start``
     - ``meet_push_start``
   * - CMPL_POP and a record being posted
     - ``meet_pop_post``
     - ``meet_pop_post``, ``meet_pop_empty_post``
   * - Write 1 to IRQ_STATUS and an event setting it
     - ``meet_irq_w1c``
     - ``meet_irq_clear_set``
   * - ABORT and a job posting its record
     - ``meet_abort_post``
     - ``meet_abort_post``
   * - ABORT or SOFT_RESET and an AXI error
     - ``meet_abort_read_error``, ``meet_abort_write_error``,
       ``meet_soft_reset_read_error``, ``meet_soft_reset_write_error``
     - ``meet_abort_error``, ``meet_soft_reset_error``
   * - ABORT and SOFT_RESET in one write
     - ``meet_abort_soft_reset``
     - ``meet_abort_soft_reset``
   * - A read error and a write error of one job
     - ``meet_read_write_error``
     - ``meet_read_write_error``
   * - PERF_CLEAR and a counter increment
     - ``meet_perf_clear``
     - ``meet_perf_clear_count``
   * - Two LLR blocks sharing a beat
     - Most job tests
     - ``blocks_share_beat``
   * - A DESC window write while the queue holds 16 descriptors
     - ``reg_window_keep``, ``reg_overflow``
     - ``meet_window_write_full``
   * - A DESC window write or DESC_PUSH while the previous push is copied
     - ``reg_push_back_to_back``, ``reg_partial_strobe``
     -
   * - ABORT or SOFT_RESET in the cycle a job starts
     - ``meet_abort_start``, ``meet_soft_reset_start``
     - ``meet_abort_start``, ``meet_soft_reset_start``
   * - FLUSH in the cycle a job starts
     - ``meet_flush_start``
     -
   * - ENABLE cleared while a descriptor waits for a job slot or for the
       records ahead of it
     - ``meet_disable_waiting``
     -
   * - A DESC window write with 16 descriptors queued, in the cycle a
       FLUSHED or INVALID_DESCRIPTOR record is posted
     - ``meet_window_full_post``
     -
   * - Several clients requesting the reciprocal unit
     - Many job tests, among them ``mix_shapes``, ``mix_random_jobs`` and
       ``perf_slot``
     - ``meet_rsqrt_clients``

Registers, queues and the bus
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Feature
     - Tests
     - Cover points
   * - Reset values, ID, VERSION and CONFIG
     - ``reg_reset_values``, ``reg_id_version``
     -
   * - Writes with partial strobes refused at the window, CTRL, IRQ_ENABLE,
       DESC_PUSH, CMPL_POP and read-only registers
     - ``reg_partial_strobe``
     -
   * - Window writes and pushes back to back with a push, each with exactly
       the wait states of the copy cycle of its word, and reads and other
       writes without wait states
     - ``reg_push_back_to_back``
     -
   * - Unmapped addresses and a pop of an empty queue
     - ``reg_unmapped``, ``reg_pop_empty``
     - ``unmapped_access``, ``pop_empty``
   * - 16 entries in use and a refused push
     - ``reg_overflow``, ``limits_flush_soft_reset``
     - ``queue_16_entries``, ``push_refused_full``
   * - Interrupt causes and enables
     - ``reg_irq``, ``reg_irq_each_entry``, ``job_short_record``
     - ``irq_raised``
   * - STATUS levels and performance counters
     - ``status_levels``, ``flush_status_levels``,
       ``reg_perf_counters``
     -
   * - FLUSH
     - ``flush_queue``, ``limits_flush_soft_reset``
     - ``record_cg.status.flushed``
   * - FLUSH and SOFT_RESET behind a running job, with invalid descriptors
       queued between valid ones (FLUSHED records with the tag alone, in push
       order)
     - ``flush_invalid_descriptor``
     -
   * - ENABLE cleared while a descriptor waits for a job slot
     - ``enable_clear_before_post``
     -
   * - Every descriptor rule
     - ``invalid_each_rule``
     - ``record_cg.status.invalid_descriptor``
   * - Task pairs, a single-task pair and both filter banks
     - ``job_2x2_odd_tasks`` and every multi-PRB job
     - ``single_task_pair``, ``bank0_granted``, ``bank1_granted``
   * - A write block split at a 4 KB boundary
     - Most job tests
     - ``write_split_4k``
   * - LLRs saturated to 8 bits
     - Most job tests
     - ``llr_saturated``
   * - 8 reads and 8 writes outstanding, read data of the two IDs
       interleaved
     - Most job tests
     - ``reads_8_outstanding``, ``writes_8_outstanding``,
       ``read_interleave``
   * - Backpressure on AW, W, the write buffer and the demapper
     - Most job tests
     - ``aw_stalled``, ``w_stalled``, ``write_buffer_full``,
       ``demap_stalled``

The unit testbench of the DMA drives commands and write blocks that start,
end or cross a 4 KB boundary, runs out of credits, injects read and write
errors, and clears and resets the unit in mid-traffic. It also fails if the
read rate for 12-beat IQ reads stays below 0.28 beats per cycle, or the write
rate for 24-beat LLR blocks below 0.50, under the acceptance latency. The
unit testbench of the QR engine checks every filter row and per-layer value
against the model at every shape, with two-task and single-task pairs,
stalls on both sides, and a clear or reset with pairs in flight. It then runs
32 back-to-back 8x8 pairs and fails above 640 cycles per pair or below 85%
busy. The coverage of the unit testbenches is not measured.

With ``RX16=1`` the DMA testbench is built for the 16-antenna build. Its
random traffic then includes IQ items of 24 beats and H and covariance
commands of up to 34 beats, and three directed checks follow the error
phase. The first reads 24-beat IQ items whose 4 KB boundary falls after
every beat, 12 of them between the two beats of an RE, and marks a third of
them killed, which must still be read in full. The second fails one beat of
an item split inside RE 5, for each of its 24 beats in turn, and expects
one error that names the item start for beats 0 to 10 and the boundary from
beat 11 on. A failing beat in each burst must give two errors, the item
start first. The third holds every credit, fills the IQ buffer to its cap
of 256 beats, and fails if one more beat is issued before a credit
returns. The read rate for 24-beat IQ reads must reach 0.55 beats per
cycle. ``make test`` runs this build too. Its H, noise and covariance
stream has the 164 credits of the staging ring of the 16-lane whitening
unit, and the hold check fills them all.

The unit testbench in ``dv/unit/wht_stage`` runs ``oyx_wht_stage_pair`` with
``OYX_RX16`` defined, once with an array stand-in and once through
``oyx_wht_mac``. It sends covariance items and one or two H items per
PRB at M from 1 to 16 and N up to 8, mixed with MMSE tasks, killed and
slotless PRBs and ZERO factors, while a factor stand-in takes and finishes
the covariance items in order, at most two at a time, writes their W words
and reads the ring at random. Every beat to aug, noise word and task shift
is compared with the model's whitening of random W, and a 16 x 8 task must
take 72 issues. One phase clears the unit in mid-traffic and the next checks
the tasks that follow.

The unit testbench in ``dv/unit/wht`` runs the whole of oyx_wht. ``make test``
runs it on the 8-antenna build and with ``RX16=1``, where ``OYX_RX16`` is
defined and MMSE and IRC jobs take M up to 16. Every beat to aug, noise word,
folded row, W slot release, bank done and factor outcome is compared with
the model. A phase of twelve two-occasion IRC PRBs of the largest IRC shape
with N = 8, whose covariances factor by Cholesky, counts the MAC grants of
each client and prints the issues per row, task and PRB. On the 16-lane
unit it fails unless the fold takes 9 issues per row, the whitening 72 per
task and the factor 200 per PRB, and ``make -C dv/unit/wht test RX16=1``
measures exactly these on seeds 1 to 4.

The unit testbench in ``dv/unit/wht/factor16`` runs ``oyx_wht_factor_pair``
with ``oyx_wht_mac`` and ``oyx_rsqrt`` at MaxM = 16. It takes one
positive-definite PRB at a time at M = 16, 12, 9 and 8 on an idle array and
checks its issue count, then batches of four PRBs of one shape with up to
two factors in flight, a busy fold and covariances of eight kinds (positive
definite, low rank, rank one, indefinite, one negative diagonal entry, zero,
small and full-range parts). Every outcome, W word, W slot release and
floored or diagonal flag is compared with the model, and some batches are
cleared or reset with factors in flight.

The 16-antenna build
--------------------

The testbench takes the build as the make setting ``RX16=1``, like the RTL.
With it, ``dv/tb/Makefile`` verilates the design with ``OYX_RX16`` defined
and compiles the harness and the model stand-in with a largest M of 16, in
``build/tb_rx16`` instead of ``build/tb``. The harness hands the build to
the model (``oyx::Config``, ``max_m``) for every expected record and for the
descriptor check, and the tests draw shapes up to it. A job can then have M
from 1 to 16. M = 16 is written as 0 in the descriptor, an RE at M above 8 is
64 bytes (two beats) at a pitch of 16, and an H item is up to 512 bytes.

On the 16-antenna build every test first reads CONFIG and stops unless it
reads 0x00000810, so a harness and a design built with different settings
fail at once. The 8-antenna build skips this read to keep the cycle timing
of its tests, and ``reg_id_version`` and ``reg_reset_values`` check its
CONFIG of 0x00000808.

The tests are listed in ``dv/tb/tests_rx16.txt``. You run them on the model
stand-in with ``make -C dv/tb test-model RX16=1 TESTS_FILE=tests_rx16.txt
GROUPS="rx16 rx16_recovery rx16_perf"`` and on the RTL with ``make -C dv/tb
test RX16=1 TESTS_FILE=tests_rx16.txt``. The group ``rx16_kill`` places its
kills by the read timing of the RTL, so the stand-in fails it. A test that
needs M above 8 fails on the 8-antenna build. ``rx16_config``, ``rx16_descriptors`` and ``cross_build``
run on both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``rx16_config``
     - CONFIG reads 0x00000810 on the 16-antenna build and 0x00000808 on
       the 8-antenna build, and ignores a write
   * - ``rx16_shapes_m9_12``, ``rx16_shapes_m13_16``
     - Every N from 1 to 8 at each M of the range. Across the eight N of one
       M, each job takes one of eight settings, so every M sees every
       modulation, S = 1, 12 and 14, one and two occasions, INTERP on and
       off, and a PRB range of 1 to 3 PRBs at the first and at the last PRB of
       the carrier
   * - ``rx16_mix_every_shape``
     - All 100 shapes from 1x1 to 16x8 once, back to back without draining,
       in random order, S of 1 to 14, 1 to 3 PRBs, and INTERP on about 40%
       of the jobs of two symbols or more
   * - ``rx16_b2b_one_prb_16x8``
     - A one-PRB 16x8 job followed by a one-PRB 1x1, 2x2, 3x3, 4x4 and
       8x8 job, each with S = 1 and S = 12, back to back
   * - ``rx16_descriptors``
     - M = 0 and M of 9 and 15, valid on the 16-antenna build and invalid on
       the 8-antenna build. N = 9 at M of 8, 12 and 16, N = 15 and N = 0 at
       M = 16, N above M, and IRC with M of 9, 12 and 16, invalid on both
       builds. An
       IRC job at 8x8 is valid on both. Each case is judged by the
       descriptor table of the interface specification, the model must
       agree, and a bit-exact job follows it
   * - ``rx16_corners``
     - A zero column and two equal columns at 40 dB, two equal columns
       and Rayleigh and correlated channels with noise programmed as zero,
       a column of samples from -1 to 1 (below the smallest scaling shift),
       and an all-zero H with zero noise, each at 16x8, 16x4, 16x2 and 16x1.
       The model must floor the noise of every zero-noise task and find every
       all-zero task singular
   * - ``rx16_corners_edges``
     - A zero column, two equal columns at 40 dB, noise programmed as zero
       and a column of samples from -1 to 1, each at 16x8 and 16x2 on PRB 0
       with S = 1 and S = 12 and on PRB 272 with S = 14 (two occasions) and
       S = 12 (INTERP), back to back
   * - ``rx16_full_scale``
     - H and samples of -32768 and 32767 at 16x8, 16x1 and 9x4, with noise
       of 0, 2^20 and 2^32 - 1, so that the column powers and the equalizer
       sums reach their bounds at M = 16
   * - ``rx16_interp_equals_split``
     - Eight pairs at M from 9 to 16 of a SPLIT job and an INTERP job whose
       weights are 0 below that SPLIT and 128 from it on, checked as in
       ``interp_equals_split``
   * - ``rx16_err_iq_first_beat_slverr``, ``rx16_err_iq_first_beat_decerr``,
       ``rx16_err_iq_second_beat_slverr``, ``rx16_err_iq_second_beat_decerr``
     - SLVERR or DECERR on the first or second beat of one IQ RE in the
       middle of a 16x8 slot job (PRB 135 to 138), a 12x6 job pushed
       behind it and a 16x8 job after it, both bit-exact. FAIL_ADDR must be
       the start of the burst that carried the failing beat
   * - ``rx16_err_h_slverr``, ``rx16_err_h_decerr``,
       ``rx16_err_llr_slverr``, ``rx16_err_llr_decerr``
     - The same on a beat of an H item of occasion 1 and on a byte of an
       LLR block in the middle of the slot job
   * - ``rx16_abort_mid_slot``, ``rx16_soft_reset_mid_slot``,
       ``rx16_reset_mid_slot``
     - ABORT, SOFT_RESET or rst_ni once a quarter of the slot job's LLR
       beats are written, with a 16x4 job queued behind ABORT and
       SOFT_RESET. The queued job and the jobs after the kill are
       bit-exact. STATUS is read in the first cycle after rst_ni, then
       CONFIG
   * - ``rx16_mix_random_recovery``
     - ``mix_random_recovery`` with about 60% of its jobs drawn with M from
       9 to 16 and N from 1 to 8, and the others up to 8x8, IRC on about 30%
       of those and INTERP on about 30% of all. Ten seeds give every upset
       (read error, write error, ABORT, SOFT_RESET and rst_ni) at least once,
       each followed by a bit-exact job
   * - ``kill_iq_boundary_rx16_abort``, ``kill_iq_boundary_rx16_soft_reset``,
       ``kill_iq_boundary_rx16_read_error``
     - The sweeps of the ``kill_iq_boundary`` tests on 16x8 jobs of
       two-beat REs, with ARREADY stalls: S = 1 with the cut PRB early and
       where the IQ reads wait for buffer credits, and S = 2 with two
       occasions. Each kill is followed by a bit-exact job, and the IQ read
       bound and the reading of started items in full are checked. The
       three tests also pass on seeds 1651, 1652 and 1654 to 1665
   * - ``rx16_iq_4k_split``
     - 16x8 jobs whose IQ items each cross a 4 KB boundary between the two
       beats of RE 0, 5 or 11, bit-exact, with some IQ burst starting at the
       boundary. Then, on jobs split at RE 7, DECERR on the beat just past
       the boundary (FAIL_ADDR must be the boundary) and SLVERR on the beat
       just before it, each followed by a bit-exact job
   * - ``perf_slot_rx16``
     - The 16x8 slot job (273 PRBs, 256-QAM, 12 symbols, two occasions)
       under the acceptance profile: at most 184,000 cycles and
       PERF_QR_BUSY and PERF_EQ_BUSY each at least 85%, measured as in
       ``perf_slot``. The stand-in has no timing of its own, so on the
       stand-in the test checks the results only and says so in its log
   * - ``perf_slot_rx16_interp``
     - The same slot job with INTERP, DMRS at slot symbols 2 and 11, and the
       same limits
   * - ``perf_slot_8x8_rx16``, ``perf_slot_interp_8x8_rx16``,
       ``perf_slot_irc_8x8_rx16``
     - The slot jobs of ``perf_slot``, ``perf_slot_interp`` and
       ``perf_slot_irc`` at 8x8 on the 16-antenna build: at most 184,000
       cycles, with the busy figures reported only
   * - ``cross_build``
     - The cross-build comparison below, run on one build

The cross-build comparison runs a fixed set of 54 jobs with M of at most 8,
each alone: every shape from 1x1 to 8x8, six IRC jobs, four INTERP jobs
(one of them IRC), three corner jobs, and five jobs killed by SLVERR or
DECERR on an H, IQ or covariance read or on an LLR or SINR write. Each job
is also checked against the model. Every job is drawn and written to memory
before the first push, so both builds see the same inputs. With
``+save=file`` the test writes each job's descriptor, record and LLR and
SINR bytes to the file. With ``+against=file`` it compares them by the rule
of the interface specification, section Builds: tag and status always, the
bytes and the record words other than CYCLES for an OK job, and FAIL_ADDR
when exactly one burst met the error range in each run. ``make -C dv/tb
cross-model`` runs it on the 8-antenna stand-in and then on the 16-antenna
stand-in against the first file, and ``make -C dv/tb cross`` does the same on
the RTL of both builds.

The FAIL_ADDR part of the rule expects both builds to group the job's writes
into the same bursts. The microarchitecture document keeps the write side of
oyx_dma the same in both builds, which gives that. The stand-in groups writes
otherwise, so a file of the RTL and a file of the stand-in differ in
FAIL_ADDR of a write error even when one burst met the error in each run.

The stand-in stops the reads of a job at its first read error, as it does at
a kill, so that a read error in the middle of a slot job keeps to the read
bound of the per-job bus check.

Floating point
~~~~~~~~~~~~~~

``make accuracy RX16=1``, ``make ranges RX16=1`` and ``make corners RX16=1``
run the channel sets of the 16-antenna build: the MMSE set and the Doppler
set of INTERP with M from 9 to 16, the 16-antenna corner tasks, the IRC set
and IRC corners of up to 8 antennas, and the IRC set and IRC corners of 9 to
16 antennas. The last two run the model's task functions rather than whole
jobs. Every figure meets its target or is a listed known issue.

The 16-antenna IRC set has 2,000 PRBs on seed 2167, ten of every sixteen at
16 x 8, 16 x 4 or 12 x 6, with 1 to 8 interfering streams at -10 to 30 dB
over the noise, SNR 0 to 30 dB, and R exact or estimated from 24 samples.
Its IRC corners (seed 4067) are a zero R, an R without a positive diagonal
entry, a rank-one R, the indefinite R of the design review in three of 16
antennas, one negative diagonal entry, R = s2 I against the MMSE task at s2,
and eight strong interferers. The rank-one R at 16 x 4 takes the diagonal
rule, because the rounding residue below its floored pivots makes a later
pivot indefinite, and its float reference takes the same rule.

Each zero LLR of figure (d) is printed with the float LLR step per LSB of x,
the model's x error and the float LLR at the model's x. A run accepts the
count listed in ``dv/known_issues.txt`` (``accuracy``, and ``accuracy_rx16``
with RX16=1) only when every zero lies within one LSB of x of the float x
and has a float LLR below 1 unit at the model's x, so that the 8 fraction
bits of x explain it.

IRC above 8 antennas
~~~~~~~~~~~~~~~~~~~~

``dv/tb/tests_rx16_irc.txt`` lists the top-level IRC tests of 9 to 16
antennas, each bit-exact against the model. ``make test`` runs them on the
RTL of the 16-antenna build in ``build/tb_rx16``, the same build as the
tests of ``dv/tb/tests_rx16.txt``. You can run them alone on the RTL or on
the model stand-in::

   make -C dv/tb test RX16=1 TESTS_FILE=tests_rx16_irc.txt
   make -C dv/tb test-model RX16=1 TESTS_FILE=tests_rx16_irc.txt

Each test first checks that the model setting of the build takes IRC above
8 antennas, and fails at once otherwise, so the list fails on the 8-antenna
build. The largest M of an IRC job in the model (kIrcMaxM in
``dv/model/oyx_model.h``) is 16, and the largest M of the build bounds it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Case
   * - ``perf_slot_rx16_irc``
     - 273 PRBs, 16 x 8, 256-QAM, 12 symbols, two occasions, estimated R,
       under the acceptance profile: at most 184,000 cycles and both busy
       figures at least 85% on the RTL, results only on the stand-in
   * - ``rx16_irc_shapes_m9_12``, ``rx16_irc_shapes_m13_16``
     - every N from 1 to 8 at each M, twice, rotating through every
       modulation, one and two occasions, INTERP and exact or estimated R
   * - ``rx16_irc_max_latency``
     - every read at 200 cycles: a 24-PRB 16 x 8 IRC job, one-PRB jobs of
       other shapes behind it, then the 16 x 8 job again
   * - ``rx16_irc_mix_every_shape``
     - every shape from 1 x 1 to 16 x 8 in random order, back to back, half
       of them IRC and about a quarter with INTERP
   * - ``rx16_irc_corner_*``, ``rx16_irc_record_counts``
     - zero R, no positive diagonal entry, rank-one R, indefinite R and a
       negative diagonal entry, each followed by an ordinary IRC job, and
       PRBs of every kind in one job
   * - ``rx16_irc_identity_vs_mmse``
     - R = s2 I against the MMSE job at s2 on the same H and samples, within
       -40 dB through the model, then both bit-exact on the block
   * - ``rx16_irc_row_sum_16x2``
     - a one-PRB 16 x 2 QPSK job of one symbol, with H and IQ of random
       12-bit parts and an R of 1,000,000 on the diagonal, 2^31 - 1 in both
       parts of entries (15, 0) to (15, 14) and zero elsewhere. Every L word
       of row 15 saturates, so its pivot sum passes 2^50, and the job must
       be OK and bit-exact
   * - ``rx16_irc_row_sum_sweep``
     - the same kind of R back to back with the full-scale row at 11 of
       M = 12, 12 of M = 13, 14 of M = 15 and 12, 14 and 15 of M = 16, at
       2^31 - 1, -(2^31 - 1) and 2^20, then an ordinary 16 x 8 IRC job
   * - ``rx16_irc_err_cov_{first,middle,last}_{slverr,decerr}``,
       ``rx16_irc_err_h_{slverr,decerr}``
     - an error on beat 0, 17 or 33 of the 34 covariance beats, or on an H
       beat, of a 16 x 8 slot job in mid-slot, with jobs behind it and a
       bit-exact job after
   * - ``rx16_irc_row_sum_cov_slverr``
     - SLVERR on one of beats 19 to 22, which hold row 12, of a 13 x 4
       covariance item whose row 12 is at 2^31 - 1, at four beats and PRBs.
       Each job must end with AXI_READ_ERROR and the FAIL_ADDR of its burst,
       and the ordinary 13 x 4 IRC job after it must be bit-exact
   * - ``rx16_irc_abort_two_factors``, ``rx16_irc_soft_reset_two_factors``
     - the kill comes once the covariance of a PRB is in while the LLRs of
       at least one earlier PRB are not all requested, so that two factors
       are due
   * - ``rx16_irc_reset_mid_slot``, ``rx16_irc_mix_random_recovery``
     - rst_ni in mid-slot, and the recovery mix with half its jobs above 8
       antennas

The stand-in starts a job only when the one ahead has ended, so the checks
that jobs behind a read error have started apply to the RTL alone.

The three ``rx16_irc_row_sum_`` tests check on the model that the sum of
abs(L)^2 over the full-scale row reaches at least 2^50, and fail otherwise.
The bound of the microarchitecture document, section Whitening at
MaxM = 16, is 2^51.

``make accuracy RX16=1`` and ``make corners RX16=1`` measure the 16-antenna
IRC set and its corners against floating point:

.. list-table::
   :header-rows: 1
   :widths: 34 18 32 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - IRC symbol error, 2,000 PRBs of 9 to 16 antennas with interference
     - at most -40 dB
     - -52.4 dB over 3,014 tasks
     - ``accuracy RX16=1``
   * - IRC LLR sign agreement, bits with a float LLR above 1
     - at least 99.9%
     - 100.0000% of 1,431,299 bits
     - ``accuracy RX16=1``
   * - IRC reported SINR against the float IRC error covariance, 0 to 30 dB
     - within 0.5 dB
     - 0.140 dB worst, 12,708 layers
     - ``accuracy RX16=1``
   * - IRC LLRs output as zero whose float LLR is at least 1
     - no target, printed
     - 52
     - ``accuracy RX16=1``
   * - IRC corners of 16 antennas: mode, record counts, W, word formats
       and MSE within 0.001
     - every PRB
     - 8 of 9 PRBs. negative_diagonal_16x8 misses the MSE bound on seven
       layers and is checked against its known symbol error of -19.9 dB
       instead (known issue)
     - ``corners RX16=1``

``make ranges RX16=1`` runs the 16-antenna IRC set at a received rms of 4096
and of 16 and its corners, and measures the smallest pivot of each CHOLESKY
PRB against its largest diagonal entry. No quantity leaves its format. The
factor words of floored and DIAGONAL PRBs saturate, as the Arithmetic
section allows. The figures against the bounds of the microarchitecture
document, section Whitening at MaxM = 16, are:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rms 4096
     - Rms 16
     - Bound at M = 16
   * - PRB exponent e
     - 9 to 16
     - 17 to 22
     - 7 to 22
   * - pivot shift u_i
     - 1 to 8
     - 1 to 11
     - 1 to 11
   * - Wx parts
     - within 490,637
     - within 9,466,988, saturated in one floored or DIAGONAL PRB
     - 24-bit saturation
   * - wsum, wa
     - at most 3,716,465, at most 22
     - at most 8,897,463, at most 24
     - at most 2^28, at most 29
   * - task shift k_t
     - 3 to 14
     - -2 to 15
     - 4 - e to 15
   * - fold shift sh
     - 10 to 19
     - 10 to 22
     - -14 to 29
   * - X' before sat_8
     - -22 to -12
     - -14 to -6
     - 8 bits
   * - smallest pivot against the largest diagonal entry
     - -43.0 dB at M = 16, -36.4 dB at M = 9
     - 
     - floor at -60.2 dB

On the 8-antenna IRC set, which make ranges also runs, the smallest pivot
is -38.7 dB, so the floor keeps 17 dB of margin at 16 antennas against
21.5 dB at 8 antennas. At a received rms of
16, R holds small integers, and 1,680 of the 2,000 PRBs of the 16-antenna
set take the diagonal rule, against 815 of the 2,000 PRBs of 1 to 8
antennas in the 8-antenna set.

Results
~~~~~~~

``make test`` runs every test of ``dv/tb/tests_rx16.txt`` and then of
``dv/tb/tests_rx16_irc.txt`` on one RTL build of the 16-antenna build
(``build/tb_rx16``), followed by ``make -C dv/tb cross`` on the RTL of both
builds. In the last run of these lists every one of the 46 runs of
``tests_rx16.txt`` and the 28 of ``tests_rx16_irc.txt`` passed, and the
cross-build comparison matched on 54 of 54 jobs, whose IRC jobs ran on the
16-lane whitening unit in the 16-antenna build. ``perf_slot_rx16`` took
161,173 cycles with the QR engine busy 99.0% and the equalizer busy 97.6%,
and ``perf_slot_rx16_irc`` 161,786 cycles with 98.7% and 97.2%. The runs,
one after another on a machine of 8 cores at a load average of about 18,
took 248 seconds for ``tests_rx16.txt``, of which the three kill sweeps
took 34 to 40 seconds each and the five slot jobs 9 to 10 seconds each,
and 53 seconds for ``tests_rx16_irc.txt``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``tests_rx16.txt`` on the 16-antenna stand-in, groups ``rx16``,
       ``rx16_recovery`` and ``rx16_perf``
     - 41 of 41 pass
   * - The 23 tests of that list with 12 other seeds each
     - 276 of 276 pass
   * - ``make -C dv/tb cross-model``
     - 54 of 54 jobs match, FAIL_ADDR compared on 5
   * - ``tests_rx16.txt`` on the 8-antenna stand-in
     - ``rx16_config``, ``rx16_descriptors`` and ``cross_build`` pass, and
       the other 38 stop at once because they need the 16-antenna build
   * - ``rx16_config``, ``rx16_descriptors`` and ``cross_build`` on the
       8-antenna RTL
     - pass
   * - ``dv/tb/tests.txt`` on the 8-antenna RTL
     - 180 of 180 pass
   * - ``make -C dv/tb selftest`` on the 8-antenna stand-in
     - 55 of 55 pass, 13 of 13 faults caught
   * - ``tests_rx16_irc.txt`` on the 16-antenna RTL
     - 28 of 28 pass
   * - ``tests_rx16_irc.txt`` on the 16-antenna stand-in
     - 28 of 28 pass

Reduced layout sizes
--------------------

``make pnr`` lays out oyx_qrd with two lanes and oyx_eq with one layer per
cycle, and oyx_demap can be laid out with one layer. ``make test`` runs
these settings after the product tests: ``dv/unit/qrd`` with ``LANES=2``,
and the tests of
``dv/tb/tests_reduced.txt`` on a top level built in ``build/tb_reduced``
with ``PARAMS="QrdLanes=2 EqLayersPerCycle=1 DemapLayers=1"``. A two-lane
QR engine takes N up to 2, so the list holds only jobs with N of 1 or 2: 2x2
and 4x2 jobs with one and two occasions, odd task counts, one-PRB jobs with
layer changes, an IQ read error and an abort and a soft reset inside a W
burst. Their jobs take up to twice the cycles of the product, so they run
with ``+cycle_scale=2``, which doubles the cycle watchdog of each test and
every wait inside it. The slot job and every job with N above 2 are not run
on the reduced sizes.

Formal proofs
-------------

``make formal`` runs the 16 tasks below with SymbiYosys in ``dv/formal`` on
both builds, 32 tasks in all. For the 16-antenna build every ``read_slang``
line of the sby file also gets ``-DOYX_RX16``. The target fails if a task
fails, takes more than 240 seconds, or was read without the define of its
build. Four tasks run at once, which you can change with ``JOBS``, and
``make formal RX16=0`` or ``make formal RX16=1`` runs one build alone.

Every proof task is unbounded, by k-induction at k = 1, and its harness
states the invariants that the induction step needs. Every cover task is
bounded and must reach the listed states within its depth. The harnesses
keep the same small sizes on both builds (the credits, buffer, pair store
and slot counts given below). The 16-antenna build widens the shape fields,
beat counts and credit counters, changes the shape checks of
``oyx_job_check`` and the IQ item sizes of ``oyx_job_iq``, and has six W
slots and an IRC lead of four pairs in place of eight and three.

The last run of ``make formal RX16=1``, on the 16-antenna build with six W
slots and an IRC lead of four pairs, passed its 16 tasks, 10 unbounded
proofs and 6 covers, in 2 minutes 19 seconds with ``JOBS=2`` on a machine
busy with other runs (load about 18 on 8 cores), and no task took more than
43 seconds. The last run of both builds, made while the 16-antenna build
still had eight W slots and a lead of three, passed all 32 tasks in 1
minute 46 seconds at a load of about 17, and no task took more than 19
seconds. An earlier run on a busier machine (load about 22) took 7 minutes
22 seconds, and there, one task at a time, the 8-antenna build alone took 3
minutes 20 seconds and the 16-antenna build alone 5 minutes 29 seconds. The
proved properties are also written as assertions in ``oyx_regs``,
``oyx_regs_desc``, ``oyx_job_banks``, ``oyx_job``, ``oyx_job_hn``,
``oyx_job_wslot``, ``oyx_dma_rd`` and ``oyx_dma_wr``, so every simulation
with assertions on checks them at full size.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - File and task
     - Kind
     - What it shows
   * - ``regs_queue.sby`` prove
     - k-induction, k = 1
     - Entry reservation and conservation across queued, started and
       posted entries, push and pop decisions, the window word of each
       address, and window and push wait states behind the ten-cycle copy,
       at most 8 cycles
   * - ``regs_queue.sby`` cover
     - cover, depth 48
     - Entries in all three places, a refused push, a completed soft reset,
       a write of DESC19 and a push that waits for the whole copy. A full
       16-entry reservation is beyond this depth, because each push is copied
       over 10 cycles, and simulation reaches it instead (``reg_overflow``,
       ``limits_flush_soft_reset``)
   * - ``job_banks.sby`` prove
     - k-induction, k = 1
     - Bank ownership, legal bank moves and the order of pairs handed from
       the QR side to the equalizer, none lost or duplicated. The bank done
       passes through an abstract oyx_wht that holds up to three filter rows
       and passes done on only after it has written every row before it.
       The pairs are pushed whenever the pair store has space, so the proof
       holds for any number of pairs ahead. The interpolation stage is
       abstracted as reads of a bank that the equalizer holds or of the bank
       on offer, and every such read finds the bank FULL or EQ_READING and
       never held by the QR side. The equalizer is free in this harness, so
       the proof does not show when oyx_eq releases a bank. A read after the
       release is caught in simulation by ``ReadOnlyHeldBank`` of
       ``oyx_fbuf``, because a released bank is FREE or QR_WRITING
   * - ``job_banks.sby`` cover
     - cover, depth 24
     - Both banks held by the equalizer, a handoff in the cycle a bank
       fills, and a stage read of the offered bank while the equalizer reads
       the other
   * - ``job_slots.sby`` prove
     - k-induction, k = 1
     - A slot is started only when free, its record is posted only when
       nothing of it is left, and no command or pair names a posted slot.
       The pairs that the command generator counts ahead of the QR engine
       equal those waiting for a bank plus the one being issued, so the
       count never wraps for MMSE or IRC jobs (up to three ahead in the
       8-antenna build, and up to four with six W slots in the 16-antenna
       build)
   * - ``job_slots.sby`` cover
     - cover, depth 40
     - A slot reused after its record, and an IRC job at its lead ahead of
       the QR engine, three pairs in the 8-antenna build and four in the
       16-antenna build
   * - ``job_wslot.sby`` prove
     - k-induction, k = 1
     - A W slot is taken only when free and with no fold of an earlier PRB
       outstanding, the lowest free slots are taken, and the free mask
       agrees with the slots in use, against an abstract fold that
       releases each slot once after the last fold of its PRB
   * - ``job_wslot.sby`` cover
     - cover, depth 24
     - Every W slot in use (eight in the 8-antenna build, six in the
       16-antenna build), and a slot reused after its release
   * - ``dma_rd.sby`` outstanding, idle, credits
     - k-induction, k = 1
     - Outstanding read bursts agree between issue, bus and tracker (at
       most 8), idle slots have nothing queued or in flight, and credits
       add up to the buffer sizes (3 H and 5 IQ credits in the harness)
   * - ``dma_rd.sby`` cover
     - cover, depth 24
     - Eight bursts outstanding, and both buffers filled and drained
   * - ``dma_wr.sby`` outstanding, idle, buffer
     - k-induction, k = 1
     - Outstanding write bursts agree (at most 8), W never leads its AW,
       idle slots have nothing open or in flight, and the buffer level
       matches its bursts (4-beat buffer in the harness)
   * - ``dma_wr.sby`` cover
     - cover, depth 24
     - Eight bursts outstanding, and a full buffer that drains to empty

Mutants
-------

``make mutants`` applies each of the 69 rows of ``dv/mutants/table.md`` to
its own copy of the repository under ``build/mutants`` and runs the test
that the row names, which must fail. Of the rows, 36 are in control logic
and 33 in the datapath. 16 of them lie in oyx_wht, rows 46 to 51 lie in the
interpolation stage, the descriptor window and its checks, rows 52 to
57 lie in the lines of oyx_job that interference-rejection combining added,
rows 58 to 67 lie in the lines that the 16-antenna build added, and rows 69
to 78 lie in those of the 16-lane whitening unit. Row 68 left the table
when the accumulate stage of the 16-lane array was reworked and its line
was removed, and row 78 was drawn over the new stage (the table header
gives the command).
Rows 46 to 49 were drawn with the ``--files`` and ``--since`` options of
``scripts/mutants.py draw`` from ``oyx_eq_interp``, ``oyx_eq_interp_lane``
and the lines of ``oyx_regs``, ``oyx_regs_desc`` and ``oyx_job_check`` that
interpolation changed, and rows 50 and 51 from those lines of
``oyx_regs_desc`` and ``oyx_job_check`` alone, which the first draw missed.
Rows 52 to 57 were drawn with the ``--files`` and ``--commits`` options from
the oyx_job files, keeping only the lines that git blame gives to the two
commits that added the IRC bit, the covariance commands, the W slots and the
covariance alignment check. The table header gives the command.

Rows 58 to 67 were drawn with the ``--files``, ``--commits`` and ``--build``
options, in five draws of two rows over the QR engine, the filter formation,
the equalizer and filter store, the interpolation stage and the descriptor
checks, from the lines that git blame gives to the 18 commits that added
the 16-antenna build. The lines that those commits added to oyx_dma, oyx_aug
and oyx_regs are declarations, widths, assertions and one register read, so
no row lies there. The test cell of a row can carry the build setting
``RX16=1``. The copy is then built with ``make -C dv/tb build RX16=1`` or the
unit testbench with ``RX16=1``, a top-level test is taken from
``dv/tb/tests_rx16.txt``, and an equivalence proof reads the RTL with
OYX_RX16 defined. Rows 59 and 63 lie in the branches that only MaxM = 8
elaborates, so they run on the 8-antenna build, row 63 with
``cross_build``.

Rows 68 to 77 were drawn the same way, in five draws of two rows over the
MAC array, the fold, the paired-row staging, the factor contexts and their
pair, and the factor operands and exact path, from the lines that git blame
gives to the 21 commits of the 16-lane whitening unit. A file given to
``--files`` can carry line ranges (``rtl/oyx_wht_mac.sv:1-266,334-457``), and
the draws over the MAC array and the fold use them to leave out the generate
branches of the 4-lane unit, which MaxM = 16 does not elaborate. The lines
that those commits added to oyx_job_hn are two localparams, and they added
none to oyx_job_wslot or oyx_dma, whose larger sizes come from the package,
so no row lies there. The rows run with ``RX16=1`` on the cheapest test that
reaches their line: ``unit/wht_stage`` (the staging and the MAC array),
``unit/wht/factor16`` (the factor and the MAC array) or, for the fold, the
top-level test ``rx16_irc_shapes_m9_12``, which the script finds in
``dv/tb/tests_rx16_irc.txt``. The script keeps the harness objects of these
unit testbenches from the unmutated build, as it does for ``unit/dma`` and
``unit/qrd``, and it can also run ``unit/wht``.

The tests named are ``unit/qrd``, ``unit/dma``, ``unit/qrd`` with
``RX16=1`` and the top-level tests ``mix_shapes``, ``job_4x4_64qam``,
``job_sinr_layout``, ``status_levels``, ``reg_perf_counters``,
``reg_irq_each_entry``, ``reg_interp_window``, ``interp_equals_split``,
``interp_mix``, ``invalid_interp_descriptor``, ``job_2x2_qpsk_start``,
``mix_irc_random``, ``irc_shape_4x4``, ``interp_shapes_small``,
``cross_build`` and, with ``RX16=1``, ``rx16_mix_every_shape``,
``rx16_irc_shapes_m9_12``, ``unit/wht_stage`` and ``unit/wht/factor16``.
``irc_shape_4x4`` and ``interp_shapes_small`` run with a cycle limit of ten
times their normal length so that a mutant that hangs is stopped by the
watchdog.

A row whose waiver begins with "equivalent" passes only when the mutated
module is proved equal to the original, with every other module boxed. The
script first reads both with yosys, removes unused logic and compares the
netlists, which passes row 70. For the other proofs, whose netlists differ,
eqy proves the two equal (rows 21, 49, 58 and 61). Neither boxes the FIFO
wrapper ``oyx_fifo``, which is read whole on both sides, because slang cannot
read a module with a type parameter as a black box. A waiver that begins "equivalent in" and names a module
moves the proof into that module. The mutated module and the modules under it are
then flattened into it, the other modules are boxed, and only ports and
register outputs are matched, because the nets inside the mutated module
differ by design. Row 54 (the W slot search of oyx_job) is proved this way in
oyx_job_hn. Its mutant changes the search only when no slot is free, and
oyx_job_hn loads a W reference that takes no slot with slot 0. The same proof
fails on an oyx_job_hn that loads the search result into such a reference
instead.

Any other waiver accepts a survivor, and the target fails if more than 2
rows carry one. Rows 11 and 44 carry one. Row 44 (the factor of oyx_wht) is
equivalent in every reachable state, but the eqy run of ``make mutants``
cannot prove it for a module with free inputs.

Row 60 (the odd entry array of ``oyx_filt_row``) leaves every output
unchanged. Its fault also writes the odd entry of the last pair of a layer
with odd M, an entry that the row assembly leaves at zero when it reads it.
The assertion EntryPairWritten of ``oyx_filt_row`` forbids that write, so
``dv/unit/qrd`` with ``RX16=1`` kills the row when the assertion fires. eqy
could not prove the fault equivalent: on ``oyx_filt_row`` alone it found the
partition of the odd write enable not equivalent, and with ``oyx_filt_row``
flattened into ``oyx_filt`` it ran past the 900-second limit.

Row 70 (a clamp flag of the rounding in ``oyx_wht_fold``) changes a signal
that only the cover point ``wht_fold_mant_sat`` reads. It survived
``unit/wht`` with ``RX16=1`` and the 28 tests of
``dv/tb/tests_rx16_irc.txt`` (``make -C dv/tb test RX16=1
TESTS_FILE=tests_rx16_irc.txt`` on the mutated copy). yosys removes the
changed logic as unused, so the fold reads to the same netlist with and
without the fault, and the row passes in 2 seconds. eqy proves the row as
well, but took 757 to 848 seconds in three runs on a shared machine, close to
the 900-second limit of a proof, because it proves each of the 2,657
partitions of the 16-lane fold on its own.

Before rows 58 to 67 were drawn, ``make mutants`` in ``.ci/run`` on a clean
clone ran all 49 rows in 910 seconds: 44 were killed, rows 21, 49 and 54
were proved equivalent, and rows 11 and 44 survived under their waivers, so
the target passed.

``scripts/mutants.py run --parallel 2 --jobs 1`` then ran all 59 rows in
1,193 seconds on a shared machine: 51 were killed, rows 21, 49, 54, 58 and
61 were proved equivalent, rows 11 and 44 survived under their waivers and
row 60 survived, so the target failed. With the assertion above added
afterwards, ``scripts/mutants.py run 60`` kills row 60 in 15 seconds. Of the
1,978 seconds that the rows
took together, rows 58 to 67 took 535, 245 of them in the proofs of rows 58
and 61. The 16-antenna harnesses add two builds and 71 seconds of unmutated
test runs ahead of the rows.

``scripts/mutants.py run 68 69 70 71 72 73 74 75 76 77 --parallel 2 --jobs
1`` ran rows 68 to 77 in 263 seconds on a shared machine: nine were killed
and row 70 passed on the netlist comparison. Building the harnesses of
``unit/wht_stage``, ``unit/wht/factor16`` and the 16-antenna top level and
running their tests without a fault took 105 seconds ahead of the rows, which
took the times below. ``scripts/mutants.py run --parallel 2 --jobs 1`` then
ran all 69 rows in 1,327 seconds on a shared machine: 61 were killed, rows
21, 49, 54, 58, 61 and 70 were proved equivalent, and rows 11 and 44
survived under their waivers, so the target passed. ``make mutants`` in
``.ci/run`` then found the line of row 68 gone after the rework of the
accumulate stage. Row 78 replaced it and was killed by ``unit/wht_stage
RX16=1`` in 30 seconds (``scripts/mutants.py run 78``).

.. list-table::
   :header-rows: 1
   :widths: 10 35 40 15

   * - Row
     - Module
     - Test
     - Seconds
   * - 69
     - ``oyx_wht_mac``
     - ``unit/wht_stage RX16=1``
     - 32
   * - 70
     - ``oyx_wht_fold``
     - same netlist
     - 2
   * - 71
     - ``oyx_wht_fold``
     - ``tb/rx16_irc_shapes_m9_12 RX16=1``
     - 58
   * - 72
     - ``oyx_wht_stage_pair``
     - ``unit/wht_stage RX16=1``
     - 32
   * - 73
     - ``oyx_wht_stage_pair``
     - ``unit/wht_stage RX16=1``
     - 32
   * - 74
     - ``oyx_wht_factor_ctx``
     - ``unit/wht/factor16 RX16=1``
     - 23
   * - 75
     - ``oyx_wht_factor_ctx``
     - ``unit/wht/factor16 RX16=1``
     - 27
   * - 76
     - ``oyx_wht_factor_operands``
     - ``unit/wht/factor16 RX16=1``
     - 26
   * - 77
     - ``oyx_wht_factor_operands``
     - ``unit/wht/factor16 RX16=1``
     - 25
   * - 78
     - ``oyx_wht_mac``
     - ``unit/wht_stage RX16=1``
     - 30

Not covered
-----------

The saturation arms of ``oyx_qrd_lane``, ``oyx_eq_mac`` and ``oyx_filt_row``
end in a return statement, so line and branch coverage do not count them.
The cover points of the section Saturations and clamps take their place. The
intermediate clamp of ``oyx_eq_mac`` (the scaled sum held to 18 bits before
the final rounding) has no cover point of its own, because it engages only
together with ``eq_symbol_sat_high`` or ``eq_symbol_sat_low``.

ABORT and SOFT_RESET inside a W burst are placed by W beat, on one or two
bursts of each job of ``kill_write_burst_sweep`` and
``kill_write_burst_sweep_two_jobs``. No test places them on every cycle of a
WREADY stall, or with three or four jobs started.

No test compares the output of a job with that of an earlier release. MMSE
jobs and jobs without INTERP are checked against the current model only.

The budget of 170 cycles per pair for filter formation alone is not
measured. Only the whole pair (in ``dv/unit/qrd``) and the slot (in
``perf_slot``) are.

The killed-job read rule of the per-job bus check counts one group of
commands past the last ARVALID of each stream as requested, because the
interface specification does not say when a request is made. A block that
commits to more than that group would fail the check, and one that reads
further than the specification allows but within that group would pass.
