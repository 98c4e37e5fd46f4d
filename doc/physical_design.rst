Oyonnax-MIMO physical design
============================

The block is implemented on the ASAP7 PDK with the OpenROAD flow scripts, on
one clock of 2,604 ps (384 MHz) that also times the APB and AXI ports. One
flow configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``)
serve the whole block and every unit or part that is laid out alone.
``make synth`` synthesizes the whole block flat at the product size and
times it at the slow corner (WC) before placement. ``make pnr`` lays the
block out unit by unit, because routing takes about 5 GB for 15,000 cells
and 10 to 12 GB for 30,000 to 40,000 cells here, and a machine has 24 GB.
The QR engine and the equalizer are laid out at reduced sizes, and a unit
that stays above the 40,000 cells that ``make pnr`` accepts is laid out in
parts. The top level that joins the units is not laid out.

Running the flow
----------------

Both scripts need the OpenROAD flow scripts in ``$FLOW_HOME`` and work in
``build/syn`` and ``build/pnr``. Each step writes its log there and prints
its peak memory and run time. Add ``RX16=1`` to any of the commands below to
run the 16-antenna build instead. The flow then reads the RTL with
``OYX_RX16`` defined and works in ``build/syn_rx16`` and ``build/pnr_rx16``,
so the results of both builds are kept side by side. ``make gl-test`` and
``make gl-reset`` read the netlist of the 8-antenna build only.
``RX16=1 make pnr`` lays out the units and parts of the 16-antenna build
(see Parts of the 16-antenna build). A unit whose netlist is the same on
both builds is not laid out again, and its row in the table of that build
is read from ``build/pnr``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - What it does
   * - ``make synth``
     - Synthesizes the whole block at the product size, then counts cells,
       area and macros and times the data paths at WC
   * - ``SYNTH_UNIT=oyx_eq make synth``
     - The same for one unit alone, with the port budgets of the SDC on its
       own ports
   * - ``RX16=1 make synth``
     - The same for the whole 16-antenna build
   * - ``make pnr``
     - Synthesizes, places, routes and checks every unit and part of
       ``syn/pnr.sh`` one after the other, then prints the table of results
   * - ``PNR_UNITS="oyx_eq_rest oyx_demap" make pnr``
     - The same for the listed units or parts only
   * - ``PNR_CORES=6 make pnr``
     - Runs the flow steps with 6 threads instead of 2
   * - ``make pnr-table``
     - Prints the table of results from the reports in ``build/pnr``, and
       fails on a unit or part without a report or with a failed check.
       Each row gives the commit it was laid out on, or ``current`` when
       the RTL, ``syn/config.mk`` and ``syn/cut.tcl`` are those checked out
   * - ``make gl-test``, ``make gl-reset``
     - Simulates the netlist of ``make synth`` (see Netlist checks)

``make pnr`` checks the cell count after synthesis and does not lay out a
unit above 40,000 cells (``PNR_MAX_CELLS``). After routing, each unit must
have every net routed, no router violation and no negative setup or hold
slack at WC and at the fast corner (BC). Hold is repaired to a margin of
20 ps, because detailed routing moves the slack of the shortest paths by a
few picoseconds after the last repair.

Router threads and memory
~~~~~~~~~~~~~~~~~~~~~~~~~

Detailed routing takes most of the time and memory of a layout, and its
memory grows with the router threads. To compare, the clock tree result of
oyx_wht_factor_seq (12,962 cells at synthesis) was copied and its route step run twice
from it, side by side, with 2 and with 6 threads. The machine has 8 cores
and 24 GB and ran four other layouts at the same time, so the run times
below say little about threads, and only the memory is compared. The table
gives the memory that the detailed router reported at the same points of
its first pass.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Point in the first pass
     - 2 threads
     - 6 threads
   * - 20% done
     - 2,788 MB
     - 3,596 MB
   * - 30%
     - 3,145 MB
     - 3,824 MB
   * - 40%
     - 3,329 MB
     - 4,091 MB
   * - 50%
     - 3,446 MB
     - 4,146 MB
   * - Whole route step, peak
     - 4.5 GB in 144 min
     - killed at 4.4 GB

The run with 6 threads was killed by the kernel when the machine ran out of
memory, at 50% of the first pass, so it has no complete figure. At the same
points it used 0.7 to 0.8 GB more than the run with 2 threads. With 2
threads, every unit and part routed here peaked between 4.5 and 6.7 GB for
13,000 to 22,600 cells, so two parts of about 20,000 cells fit side by side
in 24 GB with room for a third. ``make pnr`` therefore uses 2 threads
(``PNR_CORES=2``). Five or six routes of 2 threads side by side needed swap
space on this machine, up to 15 GB of it, and then took 60 to 140 minutes
each.

Constraints
-----------

Every input and output gets a maximum delay of 20% of the period, so a path
from or to a port keeps 80% of the cycle. The ports of the block (APB, AXI,
interrupt and reset) also get a minimum delay of 5%, so hold is checked
against an early arrival. The reset input is timed like any other, because
its release is synchronized inside the block. Inputs are driven by a BUFx2
cell and outputs carry a load of 3.9 fF.

When a unit or part is laid out alone, its clock tree reaches the registers
about 200 ps after the clock port at WC and 70 to 100 ps after it at BC.
A fixed minimum delay cannot fit both ends of a path between two units at
both corners, so the ports between units are timed from the clock arrival at
a reference flop of the unit instead of from the clock edge. The reference
is the first flop by instance name. An input from another unit may change
20 ps after the clock reaches the reference flop, and an output that another
unit reads must not change before then, so the flow adds hold buffers to an
output that would change earlier. A flop output through its output buffer
takes about 55 ps at BC, so most outputs meet this without a buffer. The
maximum delays of these ports are taken from the reference flop in the same
way. ``syn/constraint.sdc`` lists, for oyx_regs and oyx_dma, the ports that
are ports of the block, and these keep the budgets above.

Both ends of a path between two units are then checked against the same
instant, so the hold checks of the two layouts together cover the path. This
holds only if the clock tree of the top level, which is not laid out, brings
the clock to the reference flops of all units at the same time. The setup
budgets do not compose in this way, because each side of such a path may
use 80% of the cycle (known issues in the README).

Before placement only data paths are timed, because the resets are not
buffered until the layout builds their tree. ``syn/synth_report.tcl``
buffers the ports and the nets of high fanout and applies no wire load, so
its slack estimates the logic alone.

Synthesis
---------

The whole block synthesized flat by ``make synth`` on commit c0f0018, the
release 1.2 RTL with the 16-antenna work, has 597,691 standard cells on
76,576 um2 and 69 register file macros on 10,589 um2, 87,165 um2 in all. Its
worst setup slack at WC before placement is +34 ps, from a pair sum of the
equalizer MAC array (``u_eq.u_mac.pair_re_q``) into its accumulator
(``acc_re_q``), and no endpoint fails. Synthesis took 30 minutes with a peak
of 2.6 GB, on a machine shared with three layouts and another synthesis.

The 16-antenna work changes the 8-antenna build only through generate
branches and widths derived from MaxM, and its area may grow by at most 0.5%
over release 1.2. The release 1.2 run of ``make synth`` (commit 37b5a84) had
598,128 standard cells on 76,622 um2 and the same 69 macros, 87,211 um2 in
all, with +183 ps on the same accumulator. The current 8-antenna build is
therefore 0.06% smaller in standard-cell area and 0.05% smaller with the
macros. The accumulator's RTL is the same at MaxM = 8. The worst slack of
the block has been anywhere from +12 to +183 ps in the runs below, so a
change of this size is within what technology mapping has given before.

The run before release 1.2, on the RTL with filter interpolation and the
reworked oyx_wht, had 597,050 standard cells on 76,489 um2 and 69 register
file macros on 10,589 um2, 87,078 um2 in all, and a worst setup slack of
+12 ps with no failing endpoint. Synthesis took 82 minutes with a peak of 2.6 GB, on a machine shared with
other jobs. The run before it, on the IRC RTL of release 1.1 before the last
two changes of oyx_wht, had 587,256 standard cells on 75,574 um2 and 55
macros on 9,159 um2, 84,732 um2 in all, with +18 ps. Between the two,
oyx_wht alone went from 13,352 to 12,327 um2 (``SYNTH_UNIT=oyx_wht make
synth``), so interpolation and the read-bound fix of oyx_job add about 1,430
um2 of macros (the twelve symbol filter macros and two for the descriptor
queue) and about 1,940 um2 of standard cells, about 3,370 um2 or 3.9% of the
block. The split rests on the unit figure of oyx_wht, because no flat
synthesis of the block with only one of the two changes was run. On the
release 1.0 RTL, before IRC and the three-multiplier QR lanes, the same run
gave 504,447 cells on 64,999 um2 and +82 ps.

Each unit synthesized alone at the product size (``SYNTH_UNIT=<unit> make
synth``) gives the figures below: standard cells and their area, macros,
and the worst setup slack at WC before placement. Every unit meets the
clock with the port budgets applied to its own ports.

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 40 20

   * - Unit
     - Cells
     - Cell area
     - Macros
     - Worst setup slack at WC
   * - oyx_regs
     - 25,208
     - 3,558 um2
     - 1 fakeregfile_128x64 and 2 fakeregfile_32x46 (485 um2)
     - +1,455 ps
   * - oyx_job
     - 19,210
     - 2,733 um2
     - none
     - +679 ps
   * - oyx_dma
     - 15,251
     - 2,096 um2
     - 4 fakeregfile_64x64 (936 um2)
     - +1,403 ps
   * - oyx_aug
     - 39,496
     - 4,811 um2
     - 4 fakeregfile_64x64 (936 um2)
     - +573 ps
   * - oyx_rsqrt
     - 20,949
     - 2,693 um2
     - none
     - +816 ps
   * - oyx_qrd
     - 175,979
     - 22,236 um2
     - 6 fakeregfile_64x64 (1,404 um2)
     - +220 ps
   * - oyx_filt
     - 29,529
     - 4,017 um2
     - 2 fakeregfile_64x64 (468 um2)
     - +910 ps
   * - oyx_fbuf
     - 4,791
     - 818 um2
     - 12 fakeregfile_32x46 (1,226 um2)
     - +1,689 ps
   * - oyx_eq
     - 127,174
     - 16,474 um2
     - 4 fakeregfile_128x64 and 12 fakeregfile_32x46 (2,349 um2)
     - +522 ps
   * - oyx_demap
     - 38,300
     - 4,544 um2
     - none
     - +445 ps
   * - oyx_pack
     - 13,493
     - 1,754 um2
     - none
     - +1,018 ps
   * - oyx_wht
     - 103,575
     - 12,458 um2
     - 3 fakeregfile_128x64 and 19 fakeregfile_32x46 (2,783 um2)
     - +501 ps

The current RTL differs from release 1.2 in one place that was not
synthesized again: oyx_job_hn gives slot 0 to a W reference without a slot,
which adds two 3-bit multiplexers to oyx_job.

Not every unit was synthesized on the current RTL. oyx_wht was synthesized
on commit c0f0018, and at release 1.2 it had 102,177 cells on 12,327 um2 and
+417 ps. oyx_qrd was synthesized
after its lanes moved to three real multipliers per complex product, and its
worst path is the lane accumulator. With four multipliers, the previous RTL
of its files gave 202,901 cells on 25,506 um2 and +219 ps. oyx_eq was
synthesized with the filter interpolation stage, whose worst path runs from
the filter store output through the first stage of a mixing lane. oyx_dma,
oyx_demap and oyx_pack were synthesized before their AXI channels, slot
counters and item fields were moved into shared structs and a shared
module, and were not synthesized again. The figures of oyx_job, oyx_dma,
oyx_aug, oyx_qrd and oyx_filt are from before IRC carried the W slot through
them. oyx_regs was synthesized with the 20-word descriptor queue. The
interpolation stage adds about 2,800 um2 to oyx_eq (3.3% of the release 1.1
block), and the stage synthesized alone (``SYNTH_UNIT=oyx_eq_interp make
synth``) comes to 3,156 um2 with its macros.

The 16-antenna build
~~~~~~~~~~~~~~~~~~~~

The 16-antenna build synthesized flat by ``RX16=1 make synth`` on commit
c0f0018 has 848,610 standard cells on 109,434 um2 and 110 register file
macros on 16,735 um2, 126,169 um2 in all, 45% more than the 8-antenna build.
Its worst setup slack at WC before placement is +43 ps, from the first-row
flag of the QR lane control (``u_qrd.u_seq.ctl6_o.first``, bit 8) through
the three-input add into the accumulator of a QR lane (``accum_q``), and no
endpoint fails. Synthesis took 48 minutes with a peak of 3.8 GB, on a
machine shared with three layouts and other syntheses. oyx_wht is in the
state of that commit, in which IRC with M above 8 is not built, so its
figures will change with the unit's 16-antenna work.

With the 16-lane whitening unit built by default, ``RX16=1 make synth`` on
commit 0d03245 gives 1,299,566 standard cells on 166,277 um2 and 117
register file macros on 20,284 um2, 186,561 um2 in all. The whitening unit
accounts for most of the growth. Its worst setup slack at WC is -526 ps,
with 2,243 failing endpoints and -352,551 ps in total, every failing path
starting at a lane's copy of the accumulator select in the MAC array
(``u_wht.u_mac.base_client``). Commit abfcb90 replaced that accumulate stage
(microarchitecture document, MAC array), and the unit alone then misses by
47 ps (``RX16=1 SYNTH_UNIT=oyx_wht make synth``, three endpoints in the
second stage of the adder tree). The whole block has not been synthesized
again since, because the run took 137 minutes with a peak of 5.0 GB here,
beside two layouts and the tests.

Each unit that the 16-antenna work changed, synthesized alone at the product
size of that build (``RX16=1 SYNTH_UNIT=<unit> make synth``, commit
c0f0018), gives the figures below. Every unit meets the clock with the port
budgets applied to its own ports.

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 40 20

   * - Unit
     - Cells
     - Cell area
     - Macros
     - Worst setup slack at WC
   * - oyx_regs
     - 25,212
     - 3,574 um2
     - 1 fakeregfile_128x64 and 2 fakeregfile_32x46 (485 um2)
     - +1,446 ps
   * - oyx_job
     - 23,125
     - 3,268 um2
     - none
     - +908 ps
   * - oyx_dma
     - 16,188
     - 2,217 um2
     - 4 fakeregfile_64x64 (936 um2)
     - +1,040 ps
   * - oyx_aug
     - 39,900
     - 4,883 um2
     - 4 fakeregfile_128x64 (1,124 um2)
     - +545 ps
   * - oyx_qrd
     - 307,064
     - 39,416 um2
     - 12 fakeregfile_64x64 (2,809 um2)
     - +122 ps
   * - oyx_filt
     - 44,459
     - 6,024 um2
     - 4 fakeregfile_64x64 (936 um2)
     - +774 ps
   * - oyx_fbuf
     - 5,246
     - 868 um2
     - 23 fakeregfile_32x46 (2,349 um2)
     - +1,642 ps
   * - oyx_eq
     - 232,473
     - 30,106 um2
     - 8 fakeregfile_128x64 and 24 fakeregfile_32x46 (4,699 um2)
     - +424 ps
   * - oyx_wht
     - 102,313
     - 12,407 um2
     - 3 fakeregfile_128x64 and 25 fakeregfile_32x46 (3,396 um2)
     - +427 ps

The worst paths of the two largest units are the QR lane accumulator above
(+122 ps alone, against +43 ps in the flat block) and, in oyx_eq, the filter
store read port through the first stage of a mixing lane of the
interpolation stage (``fbuf_rd_data_i`` to ``u_interp`` lane ``diff_q``).
Of the macros, the QR matrix store doubles to even and odd row arrays, the
filter store needs 23 register files to read 1,024 bits a cycle, and the IQ
buffer of oyx_eq holds 256 beats in an even and an odd array, so that both
beats of an RE are read in one cycle.

Area of the whitening unit
~~~~~~~~~~~~~~~~~~~~~~~~~~

The standard-cell area of oyx_wht has a target of at most 10% of the
block's. On commit c0f0018 it is 12,458 um2, 16.3% of the block's 76,576
um2, so the target is missed (12,327 um2 and 16.1% at release 1.2). The unit
was 13,352 um2 before the following changes, each of which is in the current
RTL:

* The MAC products are built from Booth rows.
* The accumulators are cut to the bits that their clients read.
* The MAC combine stage, the whitening issue buffer and the fold's
  current-row register are removed.
* The magnitudes no longer form negations, and the rounding shifters are cut
  to the range of their shifts.

Most of what remains is the four-lane MAC array (twelve real multipliers, an
accumulator set per client and the pipeline registers), the L store of the
factor, the wide sums and roundings of the factor, and the fold and staging
registers. The L store is 1,344 flops with four read ports.

A narrower MAC array does not fit the slot. Two lanes need 608 MAC cycles per
8 x 8 PRB before the factor, against the 585 cycles that the equalizer spends
on the PRB (microarchitecture document, section Whitening unit). The
L store stays in flops, because a column of L products writes up to four
entries in one cycle and a sum over k reads four entries of two rows in one
issue. Register files with one write and one read port would then need a bank
per row and a copy per read port, which takes more macro area than the flops
they replace. Meeting 10% needs another factor schedule or narrower whitening
arithmetic, and this release has neither.

Memories
--------

``make elab`` lists 69 macros, 22 of them in oyx_wht (its staging ring, W
store and row FIFO, whose use of their bits has not been counted). The RAMs
of the other units, apart from the symbol filters of oyx_eq, use 108,544 of
the 127,104 bits placed in their 35 macros. The H and noise staging of
oyx_aug needs 36 of its 64 rows, because no smaller register file is in the
platform. The filter row entries of
oyx_filt use 112 of 128 bits a row, and the filter banks need 8,192 of the
17,664 bits of their twelve 32 x 46 macros, the smallest set that reads 512
bits a cycle. The symbol filters of oyx_eq use 4,416 of the 17,664 bits of
their twelve 32 x 46 macros, 8 of the 32 rows, because no shallower register
file is in the platform. The descriptor queue, the QR matrix store, the IQ
buffer and the write buffer use every bit.

Netlist checks
--------------

The netlist of ``make synth`` on commit c0f0018 runs job_2x2_qpsk_start to
a pass in 2,247 cycles (``make gl-test``), and leaves reset from unknown
state with every control output known (``make gl-reset``, Icarus, 203
cycles), as the release 1.2 netlist (commit 37b5a84) did. The release 1.1
netlist took 2,293 cycles for the same test. ``make gl-test`` has Yosys
replace every cell by the gates of its PDK model before Verilator reads the
netlist, because Verilator inlines cell instances in a time that grows much
faster than their number. On the netlist of c0f0018 the flattening took 3
minutes, Verilator 9 minutes, the C++ at -O0 with 2 jobs 4 minutes and the
test 4 seconds, 16 minutes in all with a peak of 10.1 GB, and ``make
gl-reset`` 2 minutes with a peak of 6.2 GB. Neither check has been run on a
netlist of the 16-antenna build, because the gate-level harness is built for
the 8-antenna build only.

Reduced sizes and parts
-----------------------

``make pnr`` sets ``OYX_LAYOUT=1``, and ``syn/config.mk`` then lays out
oyx_qrd with two lanes (N up to 2) and oyx_eq with one layer per cycle,
because their product sizes are far beyond what routes in the memory of one
machine. Every other unit, oyx_demap and oyx_wht among them, is laid out at
its product size. ``make synth`` keeps the product size unless you give
``VERILOG_TOP_PARAMS``.

oyx_qrd at two lanes (58,351 cells with the earlier four-multiplier lanes),
oyx_eq at one layer per cycle (66,296 cells) and oyx_wht (102,177 standard
cells in ``SYNTH_UNIT=oyx_wht make synth``) are still above the 40,000-cell limit, so they are
laid out in parts. You select a part like a unit
(``PNR_UNITS=oyx_eq_mul_lo make pnr``), ``syn/config.mk`` gives its
parameters, and ``syn/cut.tcl`` cuts it out of its unit after elaboration,
so every part comes from the product RTL. A part named after a module is
that module alone. A part ending in _rest is its unit with the listed
submodules removed (``OYX_CUT``), and their pins become ports of the part. A
multiply-accumulate array can instead be cut at registers
(``OYX_CUT_REGS``). Each cut register then drives an output of the part, its
loads read an input, and each part keeps only the logic that drives its own
outputs (``OYX_KEEP``).

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Parts
     - Cells at synthesis
   * - oyx_qrd, two lanes
     - oyx_qrd_rest (sequencer, store, pivot chain), oyx_qrd_lane (lane 0)
     - 14,607 and 18,742
   * - oyx_eq, one layer per cycle
     - oyx_eq_rest (control, IQ buffer, output FIFO), oyx_eq_mac_rest
       (sample selection, operand sums, adder tree, scaling), oyx_eq_mul_lo
       and oyx_eq_mul_hi (the 24 multipliers with their product registers,
       half of the antennas each)
     - 12,592, 13,220, 22,517 and 22,517

Lane 1 of oyx_qrd at two lanes, the same module with Index 1, is in no part.
The MAC array oyx_eq_mac is cut at its operand registers (coef_terms_q,
sample_terms_q) and product registers (k1_q, k2_q, k3_q). Cells are counted
by the synthesis step of ``PNR_UNITS=<part> make pnr``, and include the
macros. ``syn/synth_report.tcl`` run on that synthesis finds every part
meeting the clock at WC before placement, with a worst setup slack of
+472 ps in each half of the multipliers. These parts were synthesized on
commit 9c0d88d, which is the release 1.0 RTL with the three-multiplier QR
lanes, before IRC. oyx_eq_rest now also holds the filter interpolation stage,
which its cell count above does not include.

Parts of the whitening unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

oyx_wht is laid out at its product size in the seven parts below. Each stays
below 25,000 cells, so that two parts can be routed side by side on one
machine. The staging ring and the operation sequencer of the factor are
their own modules alone. The factor is cut at its sequencer, which holds the
L store, so oyx_wht_factor_rest keeps the factor control, the covariance
reads and the exact sums with their roundings. The MAC array is cut like
that of oyx_eq, at its operand registers (a_q, b_q, ab_q, c_q, dmc_q, cpd_q)
and at its three real products per lane (k1_q, k2_q, k3_q), and each half of
the multipliers forms the products of two lanes.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 10 18

   * - Part
     - Contents
     - Cells at synthesis
     - Ports
     - Macros
   * - oyx_wht_rest
     - oyx_wht without the staging, factor and MAC array: the fold with its
       row FIFO, the W store and the outcome of each W slot
     - 18,932
     - 7,265
     - 3 fakeregfile_128x64, 7 fakeregfile_32x46
   * - oyx_wht_stage
     - Staging ring and head unit
     - 15,104
     - 1,839
     - 12 fakeregfile_32x46
   * - oyx_wht_factor_rest
     - Factor control, covariance reads, exact sums and pivots
     - 17,776
     - 2,181
     - none
   * - oyx_wht_factor_seq
     - Operation sequencer of the factor with the L store
     - 12,962
     - 706
     - none
   * - oyx_wht_mac_rest
     - Grant, coefficient select, operand sums and accumulators
     - 19,605
     - 3,606
     - none
   * - oyx_wht_mul_lo
     - Multipliers and products of lanes 2 and 3, the low bits of the
       product registers
     - 14,476
     - 758
     - none
   * - oyx_wht_mul_hi
     - Multipliers and products of lanes 0 and 1
     - 14,293
     - 758
     - none

Cells are counted by the synthesis step of ``PNR_UNITS=<part> make pnr`` on
the current RTL, macros included, and ports are the port bits of that
netlist. On the release 1.1 RTL, ``syn/synth_report.tcl`` found every part
meeting the clock at WC before placement, the closest being
oyx_wht_factor_rest at +176 ps, on a path that runs through the part without
a register, from an output of the sequencer to the W store write data. The
slack after layout is in the table of layout results.

oyx_wht_rest does not route. Until the units took only the job-context
fields they read, the job contexts (2,344 bits) entered the part and left it
again for the staging and for the factor, which gave it 14,021 ports. Its
first layout stopped at pin placement, and its second, at 9% utilization,
ended global routing with 39,017 overflows near the edge that held the
context ports. The staging and the factor now take the 23-bit shape of each
slot, so the part has 7,265 ports, nearly all of them the MAC requests and
sums between the cut modules, which are wires in a layout of the whole unit.
That is about as many as the edge of a die at 40% utilization holds two
tracks apart, so ``syn/config.mk`` gives this part 25%. Two layouts of this
cut were run:

* At 25%, ports two tracks apart, the part was placed on a die of 127 um a
  side and its clock tree built, but global routing ended with 31,082
  overflows, nearly all on M5, M6 and M7, where the ports are. 2,583 of the
  2,658 congested regions lie within 40 um of the bottom edge and between
  80 and 127 um from the left, where the pin placer had put most ports next
  to their cells.
* At 8%, with ``PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks``
  to spread the ports over the whole edge, placement passed, but the
  legalization after the hold repair of the clock tree step could not place
  one hold buffer (DPL-0036), and the run stopped there. A spacing of four
  tracks on a die at 10% had not fitted the ports (7,180 places).

A part that routes needs another cut, with the MAC array and its requests
in the same part as the fold, so that the 7,000 MAC nets become wires.

Parts of the 16-antenna build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``RX16=1 make pnr`` lays out oyx_qrd at two lanes and oyx_eq at one layer
per cycle, as in the 8-antenna build, and oyx_qrd keeps its two parts. The
cut of oyx_eq does not carry over. Each half of its multipliers would have
twice the cells of a quarter below, about 48,000, and the sample and symbol
filter reads would put 512 and 1,024 bits on the edges of oyx_eq_rest and
oyx_eq_mac_rest. oyx_filt, with
its second cross-lane tree, has 44,463 cells and is cut as well.

oyx_eq and oyx_filt are flattened and cut at nets (``OYX_CUT_NETS``), each
named by its instance and net (``u_mac/coef_terms_q``). A net is cut like a
register, and each part keeps the logic of its own outputs (``OYX_KEEP``).
The pin of an instance first gets a buffer, so that only the loads on the
instance side of the pin read the new input. The interpolation stage keeps
the coefficient registers of the MAC array, and the IQ buffer keeps the
sample select and the sample registers, so the 1,024-bit symbol filter read
and the 512-bit sample read stay inside one part each. Each quarter of the
multipliers forms the products of four antennas and their two pair sums
(``pair_re_q``, ``pair_im_q``), which leaves 544 bits for the adder tree
instead of 1,584 product bits. In oyx_filt, the two trees take the
1,671-bit lane beat, which no other logic of the unit reads.

.. list-table::
   :header-rows: 1
   :widths: 17 35 10 8 14 16

   * - Part
     - Contents
     - Cells at synthesis
     - Ports
     - Macros
     - Ports the die edge holds at 40%
   * - oyx_qrd_rest
     - Sequencer, store and pivot chain (two lanes)
     - 16,690
     - 3,663
     - 4 fakeregfile_64x64
     - 6,570 (56%)
   * - oyx_qrd_lane
     - Lane 0, two rows per lane cycle
     - 34,567
     - 655
     - none
     - 7,980 (8%)
   * - oyx_filt_rest
     - oyx_filt without its trees: layer slots, error, SINR and gain,
       filter rows and bank writes
     - 37,856
     - 945
     - 4 fakeregfile_64x64
     - 9,080 (10%)
   * - oyx_filt_trees
     - The two cross-lane trees
     - 6,190
     - 1,907
     - none
     - 4,130 (46%)
   * - oyx_eq_ctl
     - Issue control, output FIFO, adder tree, scaling and rounding
     - 13,935
     - 2,477
     - none
     - 5,470 (45%)
   * - oyx_eq_coef
     - Interpolation stage with its symbol filters, coefficient registers
       and their operand sums
     - 30,215
     - 3,991
     - 24 fakeregfile_32x46
     - 9,250 (43%)
   * - oyx_eq_sample
     - IQ buffer, sample select, sample registers and their operand sums
     - 6,308
     - 1,089
     - 8 fakeregfile_128x64
     - 6,850 (16%)
   * - oyx_eq_mul_0 to oyx_eq_mul_3
     - 12 multipliers, their product registers and two pair sums, four
       antennas each
     - 23,356 to 24,200
     - 1,722 each
     - none
     - 6,480 to 6,560 (26 to 27%)

Cells are counted by the synthesis step of ``RX16=1 PNR_UNITS=<part> make
pnr`` on the RTL of commit 65b95d9, macros included, and ports are the port
bits of that netlist. The parts of oyx_eq hold 145,981 cells in all, and
those of oyx_filt 44,046. ``syn/synth_report.tcl`` run on the synthesis of
each part of oyx_eq and oyx_filt finds every one meeting the clock at WC
before placement. The closest are oyx_filt_rest at +353 ps, from an odd-row
tree sum at its edge into the search for the largest entry
(``gen_largest_two.odd_re_q``), and oyx_eq_mul_1 at +382 ps, through a
multiplier into its product register.

The ports of a part must fit the edge of its die. The pin placer puts them
two tracks apart on M4 and M6 along the left and right edges and on M5 and
M7 along the top and bottom, on tracks of 48 and 64 nm, so a die of side s
um holds about 73 s ports. At 40% utilization, s is the square root of the
synthesized area over 0.4, plus 4 um of core margin. In the 8-antenna build,
oyx_wht_mac_rest routes with about 59% of its edge taken, the most of any
layout, and oyx_wht_rest, at about its whole edge, does not route. Every new
part uses less than half of its edge. oyx_qrd_rest uses 56%, most of it the
1,671-bit lane beat to oyx_filt, which holds the products of all eight lanes
whatever the lane count.

oyx_filt_rest and oyx_qrd_lane are the largest parts. The routes of
oyx_eq_rest, oyx_demap and oyx_aug in the table below (33,102 to 40,216
cells after layout) peaked at 9.9 to 11.8 GB with 2 router threads, so
expect 10 to 12 GB for each of the two, and do not route either beside
another layout of that size on a 24 GB machine.

oyx_filt_rest is 5% under the cell limit. If it grows past it, oyx_filt_row
(23,847 cells alone) can be cut out as a third part, which puts the
1,120-bit layer slot state on two part edges.

The netlists of the synthesis step of ``make pnr`` and ``RX16=1 make pnr``
on commit 65b95d9 were compared line by line with the source-location
attributes removed. oyx_rsqrt has the same netlist on both builds (20,951
cells, 178 ports), so it keeps the layout of the 8-antenna build, and the
table of ``RX16=1 make pnr-table`` reads its row from ``build/pnr``. oyx_demap
and oyx_pack differ, because the job shape that they read has 5-bit m, n
and qm fields in the 16-antenna build instead of 4-bit ones. They are laid
out again, at the sizes below.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Build
     - Cells at synthesis
     - Ports
   * - oyx_demap
     - 8-antenna
     - 37,534
     - 458
   * - oyx_demap
     - 16-antenna
     - 38,006
     - 470
   * - oyx_pack
     - 8-antenna
     - 13,279
     - 1,392
   * - oyx_pack
     - 16-antenna
     - 13,110
     - 1,404

The layouts of the 16-antenna build done so far are given under Layout
results of the 16-antenna build. ``RX16=1 make pnr-table`` lists every unit
and part of that build and fails until each has a passing report.

Parts of the 16-antenna whitening unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whitening unit of the 16-antenna build has a MAC array of 16 lanes, two
factor contexts with an L store of 120 entries each, a staging ring of 164
beats with a task buffer, and a fold that keeps two sets of column sums
(microarchitecture document, subsection Whitening at MaxM = 16). With
``OYX_RX16=1``, ``syn/config.mk`` drops the parts of the 8-antenna unit and
defines the ten parts below. A name that exists in both builds is kept,
because each build has its own work folder.

.. list-table::
   :header-rows: 1
   :widths: 22 38 12 10 18

   * - Part
     - Contents
     - Cells at synthesis
     - Ports
     - Ports over edge places at 40%
   * - oyx_wht_mul_0 to oyx_wht_mul_7
     - Multipliers and products of lanes 2k and 2k + 1 in oyx_wht_mul_k
     - 20,823 to 21,329
     - 602
     - 10%
   * - oyx_wht_mac_rest
     - Grant, coefficient select, operand sums, accumulators and adder tree
     - 103,340
     - 16,473
     - 119%
   * - oyx_wht_rest
     - oyx_wht without its MAC array
     - 317,257
     - 13,554
     - 54%

The MAC array is cut as in the 8-antenna build, at its operand registers
(a_q, b_q, ab_q, c_q, dmc_q, cpd_q) and its three real products per lane
(k1_q, k2_q, k3_q, 50 bits a lane). Each product part keeps the bits of its
two lanes and reads only their operand bits, because ``OYX_SPLIT_INPUTS``
has ``syn/cut.tcl`` split the operand inputs into single bits and drop those
without a load. The cut also drops the keep attribute from logic that no
kept output needs, because the per-lane copies of the accumulate controls
carry it and would otherwise stay in every part. Neither step changes a part
of the 8-antenna build. The six parts of that build that are cut at
registers give the same netlist after the cut as before.

The edge places are counted as in the subsection above. One place every
96 nm on M4 and M5 and every 128 nm on M6 and M7 gives 18.2 places per
micron of edge, so a square die has 72.9 (sqrt(A / U) + 4) places, where A
is the cell and macro area at synthesis in um2 and U the utilization. A
part fits when its ports take at most half of them. The 8-antenna
oyx_wht_rest, which did not route, had 78% of its places taken. A product
part of about 2,470 um2 has 6,020 places at 40%.

Only the product parts meet both limits. oyx_wht_rest and oyx_wht_mac_rest
are far above 40,000 cells, so ``make pnr`` stops them at its cell check.
The whole unit has 570,724 cells, nearly as many as the whole 8-antenna block
(597,691 in ``make synth``). The modules of the unit, each synthesized alone
in the same way, show where the cells and the ports are:

.. list-table::
   :header-rows: 1
   :widths: 30 14 18 12 12 14

   * - Module
     - Cells
     - Area
     - Ports
     - Edge places at 40%
     - Ports over places
   * - oyx_wht
     - 570,724
     - 77,239 um2 with 35 macros
     - 1,883
     - 32,333
     - 6%
   * - oyx_wht_mac
     - 259,243
     - 32,185 um2
     - 11,673
     - 20,975
     - 56%
   * - oyx_wht_factor_ctx, each of two
     - 67,142
     - 9,115 um2
     - 11,032
     - 11,299
     - 98%
   * - oyx_wht_factor_operands
     - 46,224
     - 4,852 um2
     - 8,953
     - 8,322
     - 108%
   * - oyx_wht_factor_exact
     - 5,844
     - 732 um2
     - 631
     - 3,410
     - 19%
   * - oyx_wht_stage_pair
     - 65,832
     - 10,629 um2 with 10 fakeregfile_128x64
     - 4,436
     - 12,178
     - 36%
   * - oyx_wht_fold
     - 42,196
     - 6,204 um2 with 13 fakeregfile_32x46
     - 4,994
     - 9,373
     - 53%

Every module but the exact sums is above 40,000 cells, and the factor has
the widest edges. Each factor context hands its whole L store (5,760 bits)
and two W words (1,536 bits) to the operand select, which reads the stores
of both contexts and has 46,224 cells of its own. A part that holds the
select must therefore take both L stores on its edge, about 11,500 ports,
or hold them too, and the select with both stores is above 40,000 cells.
Cutting the select into lane slices would need a copy of both stores in
every slice. The MAC array has the same problem on a smaller scale. Its
operands and products cross the cut on 2,400 bits each, and the logic
between them and the clients has 103,340 cells and 16,473 ports. A layout
of this unit in parts therefore needs RTL changes that narrow these
crossings, and until then the 16-antenna oyx_wht is not laid out.

Cells are counted by the synthesis step of ``RX16=1 PNR_UNITS=<part> make
pnr``, here run alone as ``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/pnr_rx16 OYX_LAYOUT=1
OYX_RX16=1 OYX_UNIT=<part> synth``, and ports are the port bits of that
netlist. A module is synthesized alone when you give its name as the part.
The figures were taken on commit d730638 with ``VERILOG_DEFINES="-D
OYX_RX16 -D OYX_IRC16"``, which selected this unit before ``OYX_RX16`` did
alone. On commit b5d9652, with ``OYX_RX16`` alone, oyx_wht_mul_0,
oyx_wht_factor_exact and oyx_wht_fold give the same netlists, compared line
by line with the source-location attributes removed. The synthesis of the
whole unit took 31 minutes with a peak of 2.0 GB, and that of oyx_wht_mac 18
minutes.

Layout results
--------------

The table lists every unit and part that ``make pnr`` lays out, in its
order. Each was run by ``PNR_UNITS=<unit> make pnr``, and the figures are
those of ``syn/pnr_report.tcl``. Cells and area include the macros, the
clock tree and the buffers added by the flow, and utilization is that area
over the core area. Ports are the port bits of the laid-out netlist. The RTL
column gives the commit that was laid out, and whether the netlist of the
synthesis step of ``make pnr`` on that commit is the same as on the current
RTL.

Rows on commits a9c9b18 and d52f7e6 are laid out under the constraints of
section Constraints. The RTL of d52f7e6 is the current RTL, and that of
a9c9b18 differs from it by one comment, so these rows are layouts of the
current netlist. Rows marked "earlier constraints" were laid out before the
ports between units were timed from a reference flop. An input from another
unit then had a minimum delay of 230.2 ps after the clock edge, which also
applied to the AXI inputs of oyx_dma, and no output was checked for hold.
Their hold figures therefore say nothing about a path between units, and
these rows must be laid out again. For these rows the netlists were
compared line for line with the source-location attributes removed, on
commit f9e124f. Of the RTL changes after f9e124f, only the VERSION value
and the reworked accumulate stage of oyx_wht_mac reach the 8-antenna build.

.. list-table::
   :header-rows: 1
   :widths: 17 9 8 7 9 8 14 13 15

   * - Unit or part
     - RTL
     - Cells
     - Ports
     - Area
     - Utilization
     - Setup WC / BC
     - Hold WC / BC
     - Result
   * - oyx_regs
     - a9c9b18, same netlist
     - 25,491
     - 958
     - 4,199 um2
     - 41.6%
     - +1,075 / +1,619 ps
     - +32.6 / +21.7 ps
     - routed, no DRC, pass
   * - oyx_job
     - a9c9b18, same netlist
     - 23,560
     - 2,424
     - 3,398 um2
     - 42.2%
     - +780 / +1,206 ps
     - +33.8 / +23.2 ps
     - routed, no DRC, pass
   * - oyx_dma
     - a9c9b18, same netlist
     - 19,470
     - 1,737
     - 3,436 um2
     - 44.5%
     - +992 / +1,440 ps
     - +31.6 / +14.6 ps
     - routed, no DRC, pass
   * - oyx_aug
     - d52f7e6, same netlist
     - 39,680
     - 909
     - 5,875 um2
     - 40.8%
     - +262 / +1,295 ps
     - +29.5 / +13.5 ps
     - routed, no DRC, pass
   * - oyx_rsqrt
     - a9c9b18, same netlist
     - 20,488
     - 180
     - 2,695 um2
     - 40.2%
     - +943 / +1,454 ps
     - +42.8 / +24.6 ps
     - routed, no DRC, pass
   * - oyx_qrd_rest
     - a9c9b18, same netlist
     - 15,525
     - 2,308
     - 2,378 um2
     - 41.7%
     - +360 / +1,207 ps
     - +34.3 / +11.0 ps
     - routed, no DRC, pass
   * - oyx_qrd_lane
     - a9c9b18, same netlist
     - 17,901
     - 403
     - 2,356 um2
     - 40.5%
     - +436 / +1,314 ps
     - +33.7 / +24.5 ps
     - routed, no DRC, pass
   * - oyx_filt
     - d52f7e6, same netlist
     - 30,994
     - 1,294
     - 4,703 um2
     - 41.4%
     - +796 / +1,708 ps
     - +23.4 / +3.4 ps
     - routed, no DRC, pass
   * - oyx_fbuf
     - a9c9b18, same netlist
     - 7,935
     - 2,323
     - 2,328 um2
     - 45.0%
     - +1,028 / +1,593 ps
     - +53.8 / +13.9 ps
     - routed, no DRC, pass
   * - oyx_eq_rest
     - d52f7e6, same netlist
     - 30,959
     - 3,828
     - 6,286 um2
     - 43.1%
     - +683 / +1,322 ps
     - +48.3 / +18.0 ps
     - routed, no DRC, pass
   * - oyx_eq_mac_rest
     - d52f7e6, same netlist
     - 16,943
     - 2,406
     - 2,371 um2
     - 45.9%
     - +981 / +1,574 ps
     - +20.1 / +18.8 ps
     - routed, no DRC, pass
   * - oyx_eq_mul_lo
     - a9c9b18, same netlist
     - 22,636
     - 1,192
     - 2,739 um2
     - 40.5%
     - +393 / +1,309 ps
     - +63.2 / +37.8 ps
     - routed, no DRC, pass
   * - oyx_eq_mul_hi
     - a9c9b18, same netlist
     - 22,629
     - 1,192
     - 2,740 um2
     - 40.6%
     - +428 / +1,317 ps
     - +50.9 / +30.1 ps
     - routed, no DRC, pass
   * - oyx_demap
     - d04f3dd, same netlist, earlier constraints
     - 36,041
     - 458
     - 4,409 um2
     - 39.7%
     - +310 / +1,302 ps
     - +68.2 / +32.5 ps
     - routed, no DRC, pass
   * - oyx_pack
     - a9c9b18, same netlist
     - 13,606
     - 1,394
     - 1,794 um2
     - 41.6%
     - +752 / +1,450 ps
     - +42.3 / +26.5 ps
     - routed, no DRC, pass
   * - oyx_wht_rest
     - d04f3dd, earlier constraints
     - 18,932 at synthesis
     - 7,265
     - 3,939 um2 after CTS
     - 26%
     - +663 ps at WC after CTS
     - not routed
     - global routing fails, 31,082 overflows
   * - oyx_wht_stage
     - d52f7e6, same netlist
     - 17,267
     - 1,847
     - 3,041 um2
     - 42.4%
     - +474 / +1,053 ps
     - +19.5 / +18.2 ps
     - routed, no DRC, pass
   * - oyx_wht_factor_rest
     - f9e124f, same netlist, earlier constraints
     - 17,845
     - 2,195
     - 2,034 um2
     - 40.9%
     - +41.4 / +839 ps
     - +64.6 / +41.6 ps
     - routed, no DRC, pass
   * - oyx_wht_factor_seq
     - d52f7e6, same netlist
     - 12,759
     - 714
     - 1,664 um2
     - 41.2%
     - +429 / +1,282 ps
     - +30.8 / +21.4 ps
     - routed, no DRC, pass
   * - oyx_wht_mac_rest
     - d52f7e6, same netlist
     - 22,451
     - 3,626
     - 2,822 um2
     - 44.1%
     - +869 / +1,314 ps
     - +26.2 / +23.6 ps
     - routed, no DRC, pass
   * - oyx_wht_mul_lo
     - d52f7e6, same netlist
     - 13,369
     - 760
     - 1,594 um2
     - 39.5%
     - +461 / +1,323 ps
     - +79.7 / +35.4 ps
     - routed, no DRC, pass
   * - oyx_wht_mul_hi
     - d52f7e6, same netlist
     - 13,558
     - 760
     - 1,613 um2
     - 39.3%
     - +429 / +1,322 ps
     - +86.0 / +42.2 ps
     - routed, no DRC, pass

``make pnr`` does not pass. 19 of the 22 rows are routed and pass under the
current constraints. oyx_demap and oyx_wht_factor_rest have not been laid
out again: the layouts on commit d52f7e6 ran three, at times four, at a
time, as many as 24 GB holds, and did not reach oyx_demap, and the route of
oyx_wht_factor_rest was stopped once when memory ran short and again at the
end of the round. Their rows under the earlier constraints are of the
current netlist.

* oyx_wht_rest does not route after two layouts of its new cut (see Parts
  of the whitening unit).
* Lane 1 of oyx_qrd at two lanes is in no part.

oyx_eq_rest, whose first layout ended global routing with 374 overflows at
5,629 ports, has 3,827 ports with the job shape and the weights in place of
the job contexts, and routes at the usual 40% utilization.

Every part, and every unit that takes the job contexts, places its ports on
M4 and M6 and on M5 and M7 at the flow's spacing of two tracks, because one
layer in each direction does not hold them. oyx_pack, with 2,968 ports, was
stopped at pin placement with 2,852 places on M4 and M5 alone. The first
layout of oyx_qrd_rest put its ports one track apart on one layer and left
two metal spacing violations next to clk_i. On two layers it routes without
a violation. oyx_aug and oyx_fbuf were laid out with their ports on M4 and
M5, which held them.

Under the current constraints the flow added 2,271 hold buffers to
oyx_dma, 2,021 after the clock tree and 250 after global routing. 1,076 of
them delay the LLR write data from oyx_pack into the register files of the
write buffer, whose hold time is 50 ps, 673 delay the AXI read data, whose
block ports keep the minimum delay of 5% of the period, and 513 are on paths
inside the unit. oyx_dma grew from 17,718 to 19,470 cells, oyx_fbuf from
7,550 to 7,935 and oyx_qrd_rest from 15,176 to 15,525. oyx_regs, oyx_job,
oyx_rsqrt, oyx_qrd_lane, oyx_eq_mul_lo, oyx_eq_mul_hi and oyx_pack changed
by fewer than 100 cells. Of the layouts on commit d52f7e6, the flow added
1,500 hold buffers to oyx_eq_mac_rest, 1,108 to oyx_eq_rest, 860 to
oyx_wht_stage, 421 to oyx_aug,
230 to oyx_filt and fewer than 10 to each of oyx_wht_factor_seq,
oyx_wht_mac_rest, oyx_wht_mul_lo and oyx_wht_mul_hi. Against their layouts under the earlier
constraints, on the same netlist, oyx_eq_mac_rest has 1,230 cells more,
oyx_aug 536 fewer and oyx_wht_factor_seq 3 more. oyx_filt, oyx_eq_rest, oyx_wht_stage,
oyx_wht_mac_rest and the multiplier parts of oyx_wht also changed netlist
since (oyx_wht_stage has
365 cells more, oyx_eq_rest 2,143 fewer). The earlier layouts are not at
hand, so where the cells went was not compared. oyx_filt has the thinnest hold slack of the block at BC,
+3.4 ps, on a path from the row sums of its tree into a register file
macro.

The route steps below ran with 2 router threads (``PNR_CORES=2``) on an
8-core, 24 GB machine that also ran other layouts, builds and tests, so
their times are longer than on a machine of their own. The rows of
oyx_regs, oyx_filt, oyx_job, oyx_eq_rest and oyx_demap come from a round in
which seven layouts, a synthesis of the block and the tests ran side by
side with up to 27 GB of swap in use. The rows of oyx_pack, oyx_qrd_rest,
oyx_wht_factor_rest and oyx_wht_stage come from a later round of five
layouts beside two syntheses and the tests, with up to 11 GB of swap in
use, in which the layouts ran at a raised priority. oyx_qrd_lane,
oyx_eq_mac_rest, oyx_fbuf, oyx_eq_mul_lo, oyx_wht_factor_seq and
oyx_wht_factor_rest (the second layout, on commit f9e124f) routed at the
end of that round, when fewer jobs ran. The route of oyx_aug in that round was stopped for 23 minutes
while memory ran short. The rows on commit a9c9b18 come from
one round of three or four layouts at a time beside the tests, without
swap. The rows on commit d52f7e6 come from one round of three, at times
four, layouts at a time, without other jobs and without swap; oyx_aug ran
with 3 router threads. Earlier layouts with more threads are given for
comparison.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Unit or part
     - Route step
     - Peak memory
     - Router threads
   * - oyx_dma
     - 100 min
     - 5.5 GB
     - 2
   * - oyx_qrd_rest
     - 95 min
     - 5.6 GB
     - 2
   * - oyx_wht_stage
     - 107 min
     - 6.5 GB
     - 2
   * - oyx_wht_factor_rest
     - 28 min
     - 5.6 GB
     - 2
   * - oyx_wht_factor_seq
     - 46 min
     - 6.4 GB
     - 2
   * - oyx_wht_mul_lo
     - 92 min
     - 4.6 GB
     - 2
   * - oyx_wht_mul_hi
     - 74 min
     - 4.5 GB
     - 2
   * - oyx_regs
     - 86 min
     - 7.7 GB
     - 3
   * - oyx_filt
     - 83 min
     - 8.6 GB
     - 3
   * - oyx_job
     - 124 min
     - 6.9 GB
     - 2
   * - oyx_eq_rest
     - 103 min
     - 10.2 GB
     - 2
   * - oyx_demap
     - 131 min
     - 9.9 GB
     - 2
   * - oyx_aug (earlier)
     - 131 min
     - 12.2 GB
     - 3
   * - oyx_demap (earlier)
     - 108 min
     - 11.6 GB
     - 4
   * - oyx_pack
     - 99 min
     - 5.2 GB
     - 2
   * - oyx_qrd_lane
     - 42 min
     - 5.3 GB
     - 2
   * - oyx_eq_mac_rest
     - 47 min
     - 5.2 GB
     - 2
   * - oyx_fbuf
     - 41 min
     - 3.2 GB
     - 2
   * - oyx_aug
     - 139 min
     - 11.8 GB
     - 2
   * - oyx_eq_mul_lo
     - 24 min
     - 6.8 GB
     - 2
   * - oyx_regs (a9c9b18)
     - 56 min
     - 9.0 GB
     - 2
   * - oyx_job (a9c9b18)
     - 46 min
     - 8.0 GB
     - 2
   * - oyx_dma (a9c9b18)
     - 38 min
     - 6.7 GB
     - 2
   * - oyx_rsqrt (a9c9b18)
     - 29 min
     - 6.4 GB
     - 2
   * - oyx_qrd_rest (a9c9b18)
     - 27 min
     - 5.3 GB
     - 2
   * - oyx_qrd_lane (a9c9b18)
     - 26 min
     - 5.9 GB
     - 2
   * - oyx_fbuf (a9c9b18)
     - 21 min
     - 3.8 GB
     - 2
   * - oyx_eq_mul_lo (a9c9b18)
     - 20 min
     - 6.8 GB
     - 2
   * - oyx_eq_mul_hi (a9c9b18)
     - 28 min
     - 6.7 GB
     - 2
   * - oyx_pack (a9c9b18)
     - 40 min
     - 5.2 GB
     - 2
   * - oyx_aug (d52f7e6)
     - 52 min
     - 12.5 GB
     - 3
   * - oyx_filt (d52f7e6)
     - 49 min
     - 9.7 GB
     - 2
   * - oyx_eq_rest (d52f7e6)
     - 56 min
     - 10.8 GB
     - 2
   * - oyx_wht_stage (d52f7e6)
     - 39 min
     - 6.1 GB
     - 2
   * - oyx_wht_factor_seq (d52f7e6)
     - 38 min
     - 5.2 GB
     - 2
   * - oyx_wht_mul_lo (d52f7e6)
     - 19 min
     - 5.0 GB
     - 2
   * - oyx_wht_mul_hi (d52f7e6)
     - 21 min
     - 6.1 GB
     - 2
   * - oyx_eq_mac_rest (d52f7e6)
     - 22 min
     - 5.6 GB
     - 2
   * - oyx_wht_mac_rest (d52f7e6)
     - 41 min
     - 7.2 GB
     - 2

Layout results of the 16-antenna build
--------------------------------------

``RX16=1 make pnr`` lays out the 29 units and parts of the 16-antenna build
in its own work folder, ``build/pnr_rx16``, from the same configuration and
SDC as the 8-antenna build. oyx_rsqrt has the same netlist in both builds
and keeps its 8-antenna layout. oyx_demap and oyx_pack differ, because the
job shape fields are one bit wider. The table gives the units and parts
that have been routed, each with every net routed, no router violation and
no negative setup or hold slack at WC and BC. Each RTL commit was compared
with commit f344ab2 as for the 8-antenna table, and every row has the same
netlist. The route of oyx_aug ran with 3 router threads, the others with 2,
two layouts at a time beside the tests and a synthesis of the block.
Every row of this table was laid out under the earlier constraints of the
section Layout results, and none has been laid out again. oyx_rsqrt keeps
the row of the 8-antenna table.

.. list-table::
   :header-rows: 1
   :widths: 17 11 8 7 9 8 14 13 13

   * - Unit or part
     - RTL
     - Cells
     - Ports
     - Area
     - Utilization
     - Setup WC / BC
     - Hold WC / BC
     - Route
   * - oyx_aug
     - 65b95d9, same netlist
     - 40,512
     - 922
     - 6,149 um2
     - 41.1%
     - +259.9 / +1,370.0 ps
     - +62.6 / +14.3 ps
     - 86 min, 13.1 GB, 3 threads
   * - oyx_qrd_lane
     - 65b95d9, same netlist
     - 34,181
     - 657
     - 4,484 um2
     - 40.5%
     - +556.9 / +1,403.5 ps
     - +53.0 / +24.5 ps
     - 50 min, 9.4 GB, 2 threads
   * - oyx_qrd_rest
     - 6dca277, same netlist
     - 17,726
     - 3,665
     - 3,066 um2
     - 25.7%
     - +158.9 / +1,149.0 ps
     - +64.8 / +24.5 ps
     - 30 min, 7.7 GB, 2 threads
   * - oyx_fbuf
     - 7db7ce9, same netlist
     - 11,021
     - 3,092
     - 3,707 um2
     - 34.7%
     - +356.9 / +1,323.3 ps
     - +45.4 / +21.3 ps
     - 36 min, 6.8 GB, 2 threads
   * - oyx_filt_trees
     - 4a3c211, same netlist
     - 8,188
     - 1,909
     - 1,282 um2
     - 46.5%
     - +1,675.8 / +1,910.6 ps
     - +57.8 / +27.2 ps
     - 9 min, 3.3 GB, 2 threads
   * - oyx_eq_sample
     - 4a3c211, same netlist
     - 7,926
     - 1,091
     - 3,436 um2
     - 42.1%
     - +993.5 / +1,301.7 ps
     - +48.7 / +16.5 ps
     - 17 min, 4.6 GB, 2 threads
   * - oyx_eq_mul_0
     - 4a3c211, same netlist
     - 23,756
     - 1,724
     - 2,941 um2
     - 40.3%
     - +540.5 / +1,389.4 ps
     - +152.9 / +71.9 ps
     - 20 min, 7.1 GB, 2 threads
   * - oyx_eq_mul_1
     - 4a3c211, same netlist
     - 24,041
     - 1,724
     - 2,966 um2
     - 40.3%
     - +479.7 / +1,369.2 ps
     - +154.7 / +73.8 ps
     - 19 min, 7.4 GB, 2 threads
   * - oyx_eq_mul_2
     - 4a3c211, same netlist
     - 23,193
     - 1,724
     - 2,883 um2
     - 40.2%
     - +490.9 / +1,370.0 ps
     - +151.6 / +72.2 ps
     - 18 min, 6.9 GB, 2 threads

The first layout of oyx_qrd_rest ended global routing with 1,904 overflows
at 40% utilization, 1,656 of them on M6, one of its port layers. Its 3,663
ports took 56% of the places that the edge of that die holds, mostly for
the 1,671-bit beat to oyx_filt. ``syn/config.mk`` now lays it out at 25%,
where it routes. oyx_fbuf ended global routing with 276 overflows at 40%
with its ports on M4 and M5 only, and routes at 30% with its ports on two
layers each way.

oyx_wht_rest (317,257 cells) and oyx_wht_mac_rest (103,340 cells) are above
the cell limit of ``make pnr``, so the whitening unit cannot be laid out
from the current RTL (see Parts of the 16-antenna whitening unit). The
other units and parts of the build have not been laid out yet.
