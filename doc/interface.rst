Oyonnax-MIMO interface specification
=====================================

Oyonnax-MIMO is a linear MMSE uplink MIMO detector. You program it through an
APB4 port with descriptors, one per job. The block reads channel estimates,
noise variances and received samples over its AXI4 master, writes 8-bit
max-log LLRs and per-layer SINR reports back to memory, and posts one
completion record per descriptor. This document specifies everything that
can be observed at the ports. The arithmetic that produces the LLR and SINR
values is specified in the microarchitecture document, section Arithmetic.

Builds
------

The block has two builds from the same RTL, with the same ports and
registers. The 8-antenna build is the default and serves 8T8R radios. The
16-antenna build serves 16T16R radios.

.. list-table::
   :header-rows: 1

   * - 
     - 8-antenna build
     - 16-antenna build
   * - Selected by
     - default
     - define OYX_RX16, or RX16=1 on make and .ci/run
   * - Receive antennas M
     - 1 to 8
     - 1 to 16
   * - Layers N
     - 1 to M
     - 1 to min(M, 8)
   * - CONFIG
     - 0x00000808
     - 0x00000810

Only oyx_pkg reads OYX_RX16. The file lists, the make targets and .ci/run
take the build as the setting RX16=1. Layers stay at most 8 in
both builds, so the LLR layout, the SINR report and the completion record
are the same. Both builds report the same VERSION. MMSE, IRC and INTERP jobs
take every shape of the build, so the 16-antenna build runs IRC up to 16 x 8.

A job with M at most 8 gives the same results on both builds when it runs
alone on each, and is either not killed or killed by an AXI error response on
an injected address range. Results then compare as follows:

- TAG and STATUS of the record are the same.
- For an OK job, every LLR and SINR byte and the record words RE_COUNT,
  SAT_COUNT, SINGULAR_COUNT, FLOORED_COUNT, IRC_FLOORED_COUNT and
  IRC_DIAG_COUNT are the same. CYCLES is a timing figure and can differ.
- FAIL_ADDR is the same when one burst of the job hits the error range. When
  several do, the timing of the build decides which of them fails first.

Ports
-----

One clock runs the whole block, including both bus ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - Clock, 384 MHz nominal
   * - rst_ni
     - in
     - 1
     - Asynchronous active-low reset, released synchronously inside
   * - apb_psel_i, apb_penable_i, apb_pwrite_i
     - in
     - 1
     - APB4 control
   * - apb_paddr_i
     - in
     - 12
     - Byte address, bits 1:0 ignored
   * - apb_pwdata_i, apb_prdata_o
     - in, out
     - 32
     - Write and read data
   * - apb_pstrb_i
     - in
     - 4
     - Write strobes, all four must be set on a write, ignored on a read
   * - apb_pprot_i
     - in
     - 3
     - Ignored
   * - apb_pready_o, apb_pslverr_o
     - out
     - 1
     - Ready and error
   * - m_axi_aw*, m_axi_w*, m_axi_b*
     - 
     - 
     - AXI4 write channels, ID 4 bits, address 32 bits, data 256 bits
   * - m_axi_ar*, m_axi_r*
     - 
     - 
     - AXI4 read channels
   * - irq_o
     - out
     - 1
     - Level interrupt

The AXI master port carries awid, awaddr, awlen, awsize, awburst, awlock,
awcache, awprot, awqos, awvalid and awready, then wdata, wstrb, wlast, wvalid
and wready, bid, bresp, bvalid and bready, the read address channel with the
same fields as the write address channel, and rid, rdata, rresp, rlast,
rvalid and rready. All names are prefixed with m_axi\_ and suffixed with _o
or _i.

oyx_top has three parameters, EqLayersPerCycle, DemapLayers and QrdLanes.
The released block keeps EqLayersPerCycle and DemapLayers at their default
of 2 and QrdLanes at its default of 8. Smaller values serve only a layout at
reduced size (microarchitecture document, sections QR engine and Reduced
equalizer for layout), and a build with QrdLanes below 8 takes only jobs with
N up to QrdLanes. CONFIG does not change with these parameters.

Reset
~~~~~

rst_ni resets every control flop of the block. The release of rst_ni is
synchronized to clk_i with two flops, so the block leaves reset on the
second rising edge after rst_ni rises. While the internal reset is active,
apb_pready_o is low, and every AXI valid and ready output is low, so no port
accepts a transfer. An APB or AXI transfer that starts in the first cycle
after the internal reset ends completes normally. An APB access phase whose
setup cycle fell in reset, or that was under way when rst_ni was asserted (a
push waiting for the copy, for example), completes in the second cycle after
the internal reset ends, with PSLVERR, zero read data and no effect. The
descriptor queue and the completion queue are empty after reset, and no
record survives a reset.
The system must reset the AXI interconnect port together with the block,
because bursts in flight are abandoned.

The soft reset (CTRL.SOFT_RESET) is described under Errors, abort and soft
reset. It does not touch the registers or the completion queue.

APB protocol
~~~~~~~~~~~~

Once the block is out of reset, apb_pready_o is high in every access phase
except while a descriptor window write or a push waits for the copy of the
previous push, as described under Descriptors. Reads, pops and writes to
other registers never get wait states.

apb_prdata_o is a register that is loaded at the clock edge ending the setup
cycle, from the address decoded in that cycle. A read therefore returns every
field as it stood in its setup cycle. This holds for every register, status
bit, counter and level, and for the record words CMPL0 to CMPL7. For example,
a counter cleared by a write whose access phase is the cycle before the
read's setup cycle already reads zero, while a count in the setup cycle
itself is not seen by the read.

A push and a pop act on the state at the start of the access phase, so a
record posted in the setup cycle of a pop can be popped by it. A write takes
effect at the end of its access phase, and that cycle is the cycle of the
write in the rules below.

apb_pslverr_o is high in the access phase of a refused push, a pop from an
empty completion queue, a write whose apb_pstrb_i is not 4'b1111 and an
access to an address outside the register map. A write with partial strobes
is refused at every address, including the descriptor window, CTRL,
DESC_PUSH, CMPL_POP, IRQ_STATUS and the read-only registers, and it does not
set IRQ_STATUS.OVERFLOW. A transfer with PSLVERR changes no state other than
the overflow bit of a refused push. A write with all four strobes to a
read-only register is ignored and completes without PSLVERR. Reads of
write-only locations return zero and have no other effect.

AXI protocol
~~~~~~~~~~~~

The master issues INCR bursts of 32-byte beats (awsize and arsize 5) with
awcache and arcache 4'b0011, awprot and arprot 0, awlock and arlock 0 and
awqos and arqos 0. Every burst starts at a multiple of 32 bytes, and no
burst crosses a 4 KB boundary. At most 8 read bursts and 8 write bursts are
outstanding, where a burst counts from its first cycle on the address channel
to its last R beat or its B response. Read bursts for H and noise use ARID 0,
read bursts for IQ use ARID 1, and every write uses AWID 0. The R beats of
the two IDs can arrive interleaved in any order. rready_o and bready_o are
driven by flops that leave reset low, go high in the second cycle after the
internal reset ends, before any request can have been issued, and stay high.
AWID and the size, burst type, cache, protection, lock and QoS outputs are
constants, and every other AXI output, ARID included, is driven from a flop.
W beats follow their AW in order, and a write burst is issued only when all
of its data is ready, so W never stalls in the middle of a burst on the
block's side.

Register map
------------

All registers are 32 bits wide. Offsets are byte offsets on the APB port.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4F59584D
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010003
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - CTRL
     - RW, W1
     - 0
     - Enable and commands
   * - 0x00C
     - STATUS
     - RO
     - 0
     - Activity and queue levels
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables
   * - 0x018
     - ENTRIES
     - RO
     - 0
     - Descriptor entries in use
   * - 0x01C
     - CONFIG
     - RO
     - build
     - Largest M and N of the build
   * - 0x020
     - PERF_CYCLES
     - RO
     - 0
     - Cycles with a job in flight
   * - 0x024
     - PERF_QR_BUSY
     - RO
     - 0
     - Cycles with the QR engine busy
   * - 0x028
     - PERF_EQ_BUSY
     - RO
     - 0
     - Cycles with the equalizer busy
   * - 0x040 to 0x07C
     - DESC0 to DESC15
     - WO
     - 
     - Descriptor window
   * - 0x080
     - DESC_PUSH
     - WO
     - 
     - Push the descriptor in the window
   * - 0x090 to 0x09C
     - DESC16 to DESC19
     - WO
     - 
     - Descriptor window, interpolation weights
   * - 0x0C0 to 0x0DC
     - CMPL0 to CMPL7
     - RO
     - 0
     - Oldest completion record
   * - 0x0E0
     - CMPL_POP
     - WO
     - 
     - Remove the oldest completion record

Every other offset is unmapped and answers with PSLVERR. Bits that this
document does not assign to a field read as zero and ignore writes.

CTRL
~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Field
     - Access
     - Description
   * - 0
     - ENABLE
     - RW
     - Jobs are started from the queue only while ENABLE is 1
   * - 1
     - ABORT
     - W1
     - Kill every started job that is not complete
   * - 2
     - FLUSH
     - W1
     - Complete every queued, unstarted descriptor with FLUSHED
   * - 3
     - SOFT_RESET
     - W1
     - Kill started jobs, flush the queue, then clear the datapath
   * - 4
     - PERF_CLEAR
     - W1
     - Clear the three performance counters

Bits 1 to 4 read as zero. Writing 0 to them has no effect. Every write to
CTRL also writes ENABLE from bit 0, so keep bit 0 set in a command write if
the queue is to keep running.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - BUSY
     - At least one started job has not posted its record
   * - 1
     - SOFT_RESET_ACTIVE
     - A soft reset has been requested and the clear has not finished
   * - 12:8
     - DESC_LEVEL
     - Descriptors pushed and not yet started (0 to 16)
   * - 18:16
     - JOBS_ACTIVE
     - Started jobs without a posted record (0 to 4)
   * - 28:24
     - CMPL_LEVEL
     - Records posted and not yet popped (0 to 16)

ENTRIES holds, in bits 4:0, the number of descriptors pushed whose record has
not been popped. In every cycle it equals the sum of DESC_LEVEL, JOBS_ACTIVE
and CMPL_LEVEL. A descriptor counts in JOBS_ACTIVE, or in DESC_LEVEL if it
never started, up to and including the cycle in which its record is posted,
and in CMPL_LEVEL from the next cycle. An invalid or flushed descriptor stays
in the queue, and counts in DESC_LEVEL, until every earlier record has been
posted, so descriptors behind it start only after that.

CONFIG
~~~~~~

CONFIG is a constant of the build, so you can tell the builds apart before
you push a descriptor.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 4:0
     - MAX_M
     - 8 in the 8-antenna build, 16 in the 16-antenna build
   * - 12:8
     - MAX_N
     - 8 in both builds

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - DONE
     - a record is posted whose descriptor has IRQ set, or whose status is not OK
   * - 1
     - ERROR
     - a record is posted whose status is not OK
   * - 2
     - OVERFLOW
     - a push is refused
   * - 3
     - SOFT_RESET_DONE
     - the clear of a soft reset has finished

A cause bit stays set until software writes 1 to it. If a cause is set by an
event in the same cycle as a write of 1 clears it, the bit stays set. irq_o
is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. irq_o is driven
from a flop, so it follows IRQ_STATUS and IRQ_ENABLE one cycle later.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The three counters are 32 bits and wrap. PERF_CYCLES counts every cycle in
which STATUS.BUSY is set. PERF_QR_BUSY counts every cycle in which the QR
engine holds at least one matrix of an accepted task pair, from the first
row read to the last filter write. PERF_EQ_BUSY counts every cycle in which
the equalizer issues multiply-accumulate work for an RE. CTRL.PERF_CLEAR
sets all three to zero. A counter event in the same cycle as PERF_CLEAR is
lost.

Descriptors
-----------

A descriptor is 20 words. You write it into DESC0 to DESC19 in any order and
then write any value to DESC_PUSH, which copies the whole window into the
queue. The window keeps its contents after a push, so for a descriptor that
differs from the previous one in a few words you only write those words.

The copy takes the 10 cycles that follow the access phase of the push and takes
two words per cycle, DESC0 and DESC1 in the first cycle and DESC18 and DESC19
in the tenth. A write to DESCn completes no earlier than the cycle that
copies DESCn, and the next push completes no earlier than the tenth cycle.
Until then apb_pready_o is held low in the access phase of that transfer. A
write that completes in the cycle that copies its word does not change the
descriptor being pushed. A push issued right after the previous one gets 8
wait states, which is the most that any transfer gets. If you write DESC0 to
DESC19 in order after a push, no write waits. A transfer refused with PSLVERR
and a window write ignored because the queue is full never wait.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Rule
   * - 0
     - 15:0
     - TAG
     - Copied to the record
   * - 0
     - 16
     - IRQ
     - Set IRQ_STATUS.DONE when this job completes
   * - 1
     - 3:0
     - M, receive antennas
     - 1 to 8. In the 16-antenna build also 9 to 15, and 0 for 16
   * - 1
     - 7:4
     - N, layers
     - 1 to M, and at most 8
   * - 1
     - 11:8
     - QM, bits per symbol
     - 2, 4, 6 or 8
   * - 1
     - 15:12
     - S, data symbols
     - 1 to 14
   * - 1
     - 16
     - TWO_OCC
     - 0 for one DMRS occasion, 1 for two
   * - 1
     - 17
     - IRC
     - 0 for MMSE, 1 for interference-rejection combining
   * - 1
     - 18
     - INTERP
     - 1 to interpolate the filter of each data symbol between the two
       occasions, allowed only with TWO_OCC
   * - 1
     - 23:20
     - SPLIT
     - 0 with one occasion, 1 to S-1 with two, ignored with INTERP
   * - 2
     - 8:0
     - PRB_START
     - PRB_START + PRB_COUNT at most 273
   * - 2
     - 24:16
     - PRB_COUNT
     - 1 to 273
   * - 3
     - 31:0
     - H_BASE
     - multiple of 32
   * - 4
     - 31:0
     - H_PRB_STRIDE
     - multiple of 32
   * - 5
     - 31:0
     - H_OCC_STRIDE
     - multiple of 32
   * - 6
     - 31:0
     - NOISE_BASE
     - multiple of 4, and of 32 with IRC
   * - 7
     - 31:0
     - NOISE_PRB_STRIDE
     - multiple of 4, and of 32 with IRC
   * - 8
     - 31:0
     - IQ_BASE
     - multiple of 32
   * - 9
     - 31:0
     - IQ_SYM_STRIDE
     - multiple of 32
   * - 10
     - 31:0
     - IQ_PRB_STRIDE
     - multiple of 32
   * - 11
     - 31:0
     - LLR_BASE
     - multiple of 2
   * - 12
     - 31:0
     - LLR_SYM_STRIDE
     - multiple of 2
   * - 13
     - 31:0
     - LLR_PRB_STRIDE
     - multiple of 2
   * - 14
     - 31:0
     - SINR_BASE
     - multiple of 32
   * - 15
     - 31:0
     - SINR_PRB_STRIDE
     - multiple of 32
   * - 16 to 19
     - 8 (s mod 4) + 7 to 8 (s mod 4)
     - WEIGHT[s], in word 16 + s / 4, for s from 0 to 13
     - 0 to 128 for s below S with INTERP, ignored otherwise

Bits not listed are reserved and ignored, bits 31:16 of word 19 among them.
A descriptor that breaks any rule in the table is invalid. Every alignment
rule is checked, including H_OCC_STRIDE with one occasion. An invalid descriptor touches no memory and
completes, in order, with status INVALID_DESCRIPTOR. Address arithmetic wraps
modulo 2^32.

The job covers PRBs PRB_START to PRB_START + PRB_COUNT - 1. Data symbol s
(0 to S-1) uses the filter of occasion 0 when s is below SPLIT, and of
occasion 1 otherwise. With one occasion every symbol uses occasion 0.

With INTERP set, data symbol s uses a mix of the filters of both occasions of
its PRB, in which occasion 1 has the share WEIGHT[s] / 128. A weight of 0
gives exactly the filter of occasion 0 and a weight of 128 exactly that of
occasion 1, so a job whose weights are 0 below some index and 128 from it on
writes the same memory as the job with that SPLIT. The microarchitecture
document, section Arithmetic, gives the mix bit for bit. SINR reports,
record counts and task flags stay per occasion. Words 16 to 19 are copied and
kept like every other word when INTERP is clear.

You derive the weights from the positions of the DMRS and data symbols in the
slot. With the two occasions at symbols t0 and t1 and data symbol s at t, a
linear interpolation takes WEIGHT[s] = round(128 (t - t0) / (t1 - t0)),
limited to 0 to 128, so symbols outside the two occasions keep the filter of
the nearer one. Any DMRS pattern with two occasions works the same way,
double-symbol DMRS included. For example, with DMRS at slot symbols 2 and 11
and the 12 data symbols at 0, 1, 3 to 10, 12 and 13, the weights are 0, 0,
14, 28, 43, 57, 71, 85, 100, 114, 128 and 128, and words 16 to 19 are
0x1C0E0000, 0x5547392B, 0x80807264 and 0.

Jobs
----

Up to 16 descriptors can be pushed, started or waiting to be popped as
records at once. Each pushed descriptor holds an entry from its push until
its record is popped. A push while ENTRIES is 16, or while
STATUS.SOFT_RESET_ACTIVE is set, is refused with PSLVERR, sets
IRQ_STATUS.OVERFLOW and writes nothing.

While CTRL.ENABLE is set, the block starts queued descriptors in push order.
Up to four jobs are started at once, and a job of one shape can be in flight
behind a job of another shape without draining. A descriptor leaves the
queue only in a cycle in which ENABLE is 1, unless it has been flushed. A
CTRL write that clears ENABLE takes effect at the end of its access phase, so
a descriptor that waits for a free job slot, or for the records ahead of it,
stays queued from then on until ENABLE is set again.
Completion records are posted strictly in push order, whatever the order in
which the jobs finish. A record is posted only when every LLR and SINR byte
of the job has been written, every write of the job has been answered and
every read burst of the job has returned its last beat.

Memory layout
-------------

Complex samples are 32 bits, with I in bits 15:0 and Q in bits 31:16, both
signed two's complement. H and y share one scale, so that y = H x + n for
constellation points x of unit mean energy. The noise variance is an
unsigned 32-bit integer in units of that scale squared. PRB indices in
addresses are absolute, so a job that starts at PRB 100 writes into a
slot-wide buffer.

.. list-table::
   :header-rows: 1

   * - Stream
     - Address of one item
     - Layout inside the item
   * - H, PRB p, occasion o
     - H_BASE + p H_PRB_STRIDE + o H_OCC_STRIDE
     - element (m, n) at (m N + n) 4
   * - noise, PRB p
     - NOISE_BASE + p NOISE_PRB_STRIDE
     - one unsigned 32-bit word
   * - covariance, PRB p (IRC)
     - NOISE_BASE + p NOISE_PRB_STRIDE
     - entry (m, n), n <= m, at (m (m + 1) / 2 + n) 8, real then imaginary part
   * - IQ, PRB p, symbol s
     - IQ_BASE + s IQ_SYM_STRIDE + p IQ_PRB_STRIDE
     - RE c, antenna m at (c P + m) 4
   * - LLR, PRB p, symbol s
     - LLR_BASE + s LLR_SYM_STRIDE + p LLR_PRB_STRIDE
     - RE c, layer k, bit b at c N QM + k QM + b
   * - SINR report, PRB p, occasion o
     - SINR_BASE + p SINR_PRB_STRIDE + o 16
     - layer k at 2k, unsigned 16 bits, little endian

In an IRC job the noise item is the M x M noise and interference covariance
R of the PRB, used by both occasions. Only its lower triangle is stored, row
by row, each entry as a signed 32-bit real part followed by a signed 32-bit
imaginary part, in units of the IQ scale squared like the noise variance. The
imaginary part of a diagonal entry is ignored. At 8 x 8 the item is 288
bytes, and it is read in whole beats (9 at 8 x 8). R need not be positive
definite. A covariance whose diagonal entries are all zero or negative is
taken as zero noise (W is the identity and the noise variance 0). A pivot of
the Cholesky factor below 2^-20 of the largest diagonal entry is raised to
that floor, and a PRB whose pivot is below minus the floor is whitened by
its diagonal alone. The microarchitecture document, section Arithmetic,
gives every step bit for bit.

In the 16-antenna build the covariance item keeps the same layout. At M = 16
it holds 136 entries, 1,088 bytes, read as 34 beats, and at M from 9 to 15
it holds M (M + 1) / 2 entries in ceil(M (M + 1) / 8) beats. The alignment rules do not change. NOISE_BASE
and NOISE_PRB_STRIDE are multiples of 32 in an IRC job, so every item
starts on a beat, and its reads are cut at 4 KB boundaries like any other
burst.

The IQ pitch P is M rounded up to 1, 2, 4, 8 or 16, and pad samples are read
but ignored. At P = 16 an RE is 64 bytes, two beats, and the item of a PRB
and symbol is 768 bytes (24 beats). No read burst crosses a 4 KB boundary, so
an IQ item that crosses one is read by two bursts, the second starting at the
boundary. The item address is only a multiple of 32, so the boundary can fall
between the two beats of an RE, which are then read by different bursts.

Each LLR is one signed byte. Within an LLR block, the byte order is
RE-major, then layer, then bit, with bit b numbered as in TS 38.211 section
5.1 (b(0) first). Two neighbouring LLR blocks can share a 32-byte beat. They
are written by separate bursts with disjoint byte strobes, so their order is
free. The write strobes select only the bytes of LLR blocks and SINR reports,
and no other byte of memory is written.

The H, noise and IQ items that a job reads are fixed by the descriptor. Reads
are made in whole 32-byte beats, so the block also reads the rest of the last
beat of an H or IQ item (an IQ item of M = 1 is 48 bytes and is read as 64)
and the whole beat that holds a noise word. An H item is M N 4 bytes, so at
16 x 8 it is 512 bytes (16 beats). The order of the reads and the
grouping of writes into bursts are free, and a testbench checks memory
contents, not bursts. A killed job may leave any value in the LLR and SINR
bytes of its own job and writes nothing elsewhere.

Completion records
------------------

A record is 8 words and is read through CMPL0 to CMPL7, which show the
oldest record. CMPL_POP removes it. The window reads as zero when the
completion queue is empty.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - TAG from the descriptor
   * - 0
     - 19:16
     - STATUS
   * - 1
     - 31:0
     - FAIL_ADDR, araddr or awaddr of the burst whose error killed the job,
       else 0
   * - 2
     - 31:0
     - RE_COUNT, data REs equalized (PRB_COUNT x 12 x S for an OK job)
   * - 3
     - 31:0
     - SAT_COUNT, LLRs whose value before saturation was outside -127 to 127
   * - 4
     - 15:0
     - SINGULAR_COUNT, tasks found singular
   * - 4
     - 31:16
     - FLOORED_COUNT, tasks whose noise variance was raised to the floor
   * - 5
     - 31:0
     - CYCLES, the number of cycles in which the job counted in JOBS_ACTIVE
   * - 6
     - 15:0
     - IRC_FLOORED_COUNT, PRBs of an IRC job whose covariance factor raised a
       pivot to the floor
   * - 6
     - 31:16
     - IRC_DIAG_COUNT, PRBs of an IRC job whitened by the diagonal of an
       indefinite covariance
   * - 7
     - 
     - reserved, zero

A task is one PRB and occasion of a job. SAT_COUNT, SINGULAR_COUNT and
FLOORED_COUNT follow the definitions of the microarchitecture document,
section Arithmetic. An INVALID_DESCRIPTOR or FLUSHED record carries the tag
and zero in every other field. For a job killed by an AXI error, ABORT or
SOFT_RESET, words 2 to 5 are undefined, and word 6 is zero for an MMSE job
and undefined for an IRC job.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - The job completed
   * - 1
     - INVALID_DESCRIPTOR
     - A rule of the descriptor table failed
   * - 2
     - AXI_READ_ERROR
     - A read burst of the job returned SLVERR or DECERR
   * - 3
     - AXI_WRITE_ERROR
     - A write burst of the job returned SLVERR or DECERR
   * - 4
     - ABORTED
     - Killed by CTRL.ABORT
   * - 5
     - FLUSHED
     - Removed from the queue unstarted by FLUSH or SOFT_RESET
   * - 6
     - SOFT_RESET
     - Killed by CTRL.SOFT_RESET

A job's status is set by the first cause that kills it and never changes.
An AXI error counts in the cycle after the R beat or B response that carries
it is accepted, and ABORT and SOFT_RESET count in the cycle of their write.
Causes that meet in one cycle are ranked: read error, write error,
SOFT_RESET, ABORT. A read error and a write error of one job in the same
cycle report the read and its address.

Errors, abort and soft reset
----------------------------

A killed job is drained: everything already in flight finishes, and the job
completes in order with its status. Other jobs in flight are not affected by
an AXI error of one job.

A killed job can still read and write memory, but only its own items. The
reads already requested for the job are all made in full. A read counts as
requested once its command has been accepted inside the block, which can be
before its address appears on the bus. Seen at the AXI port, the H and noise
reads of a killed job that start after the kill go at most one task pair
beyond the pair of its last H or noise address issued before the kill, and
its IQ reads at most one PRB beyond the PRB of its last IQ address. To keep the H and IQ
streams of the job aligned, each stream can go on up to the PRB that the other
had reached, so the block can also request the H and noise items of PRBs whose
IQ it had requested, and the IQ items of PRBs whose H it had requested. Every
LLR block and SINR report of the job that has been formed is written in full,
with the strobes of its own bytes, at its address in the job's LLR and SINR
layout. This includes blocks whose bursts had not been issued when the job was
killed, so no write of a killed job is dropped or cut. No read or write of a
killed job reaches an address outside the job's own H, noise, IQ, LLR and SINR
items.

At P = 16 the IQ bound counts whole items as before. An IQ item whose read
was requested before the kill is read in full, both bursts of it where it
crosses a 4 KB boundary, and no IQ read goes past the last beat of an item,
the second beat of RE 11. An SLVERR or DECERR on either beat of an RE kills
the job like any read error, and FAIL_ADDR is the start address of the burst
that carried the first failing beat. Both bursts of an item use ARID 1 and
return in order, so a failing beat past the boundary gives FAIL_ADDR at the
boundary unless a beat before it has already failed.

CTRL.ABORT kills every started job whose record has not been posted by the
end of the cycle of the write, including a job that has started but has no
work in flight yet. Queued descriptors then start normally. CTRL.FLUSH
completes every queued, unstarted descriptor with FLUSHED, an invalid one
included, in push order behind the started jobs, whether ENABLE is set or
not.

CTRL.SOFT_RESET kills every started job with status SOFT_RESET, flushes the
queue as FLUSH does, and sets STATUS.SOFT_RESET_ACTIVE. While it is set,
pushes are refused. When every record due has been posted and no bus
transfer is outstanding, the block clears all job and datapath state in one
cycle, clears SOFT_RESET_ACTIVE and sets IRQ_STATUS.SOFT_RESET_DONE. The
registers, the counters and the completion queue keep their contents.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - DESC_PUSH and the start of a queued job
     - Both take effect, and the push is judged on ENTRIES before the cycle
   * - CMPL_POP and a record being posted
     - The pop removes the oldest record present before the cycle. With an
       empty queue it fails with PSLVERR and the new record stays
   * - Write 1 to an IRQ_STATUS bit and an event setting it
     - The bit stays set
   * - ABORT and a job posting its record
     - The job posted in that cycle keeps its status
   * - ABORT or SOFT_RESET and the start of a queued job
     - The job starts and is killed, with status ABORTED or SOFT_RESET
   * - FLUSH and the start of a queued job
     - The job starts and runs normally
   * - FLUSH or SOFT_RESET in the cycle before an INVALID_DESCRIPTOR record
       is posted
     - The record keeps its status
   * - ABORT or SOFT_RESET and an AXI error of one job
     - The AXI error status is reported
   * - PERF_CLEAR and a counter increment
     - The counter reads zero afterwards
   * - Two LLR blocks sharing a beat
     - Written by separate bursts with disjoint strobes, in either order
   * - DESC window write with DESC_LEVEL at 16 in its setup cycle
     - The write is ignored, without PSLVERR or wait state, unless a FLUSHED
       or INVALID_DESCRIPTOR record is posted in that cycle
   * - A read and a write of jobs in flight to the same bytes
     - Not ordered, so the read can return the old or the new bytes
   * - DESC window write or DESC_PUSH while the previous push is copied
     - The transfer waits until the copy has taken the word it writes, or
       the whole window for a push
