# Descriptor queue and entry reservation of oyx_regs: ENTRIES never exceeds 16, every accepted
# push is offered to the job side exactly once and yields exactly one record, a posted record is
# never dropped, and the soft reset clears only after every record due has been posted. The
# descriptor RAM is replaced by one with free read data, because no property depends on its words.
# Run from the repository root, for example sby -f -d build/formal/<name> dv/formal/<name>.sby.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 80

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS oyx_pkg.sv oyx_fifo.sv ram_free.sv oyx_regs_desc.sv oyx_regs.sv regs_queue_fv.sv --top regs_queue_fv
prep -top regs_queue_fv
async2sync
dffunmap
setundef -undriven -anyseq

[files]
rtl/oyx_assert.svh
rtl/oyx_pkg.sv
rtl/oyx_fifo.sv
rtl/oyx_regs_desc.sv
rtl/oyx_regs.sv

[file ram_free.sv]
module oyx_ram_1r1w #(
  parameter int unsigned Depth  = 64,
  parameter int unsigned Width  = 64,
  parameter int unsigned Slices = 1
) (
  input  logic                     clk_i,
  input  logic [Slices-1:0]        we_i,
  input  logic [$clog2(Depth)-1:0] waddr_i,
  input  logic [Width-1:0]         wdata_i,
  input  logic                     re_i,
  input  logic [$clog2(Depth)-1:0] raddr_i,
  output logic [Width-1:0]         rdata_o
);
endmodule

[file regs_queue_fv.sv]
module regs_queue_fv
  import oyx_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic [ApbAddrW-1:0] paddr_i,
  input logic [ApbDataW-1:0] pwdata_i,
  input logic                desc_ready_i,
  input logic                cmpl_valid_i,
  input cmpl_t               cmpl_i,
  input logic                job_idle_i,
  input logic [2:0]          jobs_active_i,
  input logic                qr_busy_i,
  input logic                eq_busy_i
);

  localparam int unsigned CountW = 6;
  localparam logic [ApbAddrW-1:0] WordMask = 12'hFFC;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic desc_valid;
  desc_entry_t desc;
  logic abort;
  logic soft_reset;
  logic clear;
  logic irq;

  oyx_regs dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .apb_psel_i   (psel_i),
    .apb_penable_i(penable_i),
    .apb_pwrite_i (pwrite_i),
    .apb_paddr_i  (paddr_i),
    .apb_pwdata_i (pwdata_i),
    .apb_pstrb_i  (4'hF),
    .apb_pprot_i  (3'b000),
    .apb_prdata_o (prdata),
    .apb_pready_o (pready),
    .apb_pslverr_o(pslverr),
    .desc_valid_o (desc_valid),
    .desc_o       (desc),
    .desc_ready_i (desc_ready_i),
    .cmpl_valid_i (cmpl_valid_i),
    .cmpl_i       (cmpl_i),
    .abort_o      (abort),
    .soft_reset_o (soft_reset),
    .clear_o      (clear),
    .job_idle_i   (job_idle_i),
    .jobs_active_i(jobs_active_i),
    .qr_busy_i    (qr_busy_i),
    .eq_busy_i    (eq_busy_i),
    .irq_o        (irq)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Observed transfers
  logic setup;
  logic access;
  logic take;
  logic push_ok;
  logic pop_ok;
  logic pop_refused;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign take = desc_valid && desc_ready_i;
  assign push_ok = access && pwrite_i && ((paddr_i & WordMask) == RegDescPush) && !pslverr;
  assign pop_ok = access && pwrite_i && ((paddr_i & WordMask) == RegCmplPop) && !pslverr;
  assign pop_refused = access && pwrite_i && ((paddr_i & WordMask) == RegCmplPop) && pslverr;

  // Entries by where they are: queued, with the job side, posted
  logic [CountW-1:0] queued_q;
  logic [CountW-1:0] with_job_q;
  logic [CountW-1:0] posted_q;
  logic [CountW-1:0] total;
  logic prev_setup_q;
  logic [ApbAddrW-1:0] prev_addr_q;
  logic [ApbDataW-1:0] prev_wdata_q;
  logic prev_write_q;

  assign total = queued_q + with_job_q + posted_q;

  always_ff @(posedge clk_i) begin
    prev_setup_q <= rst_ni && setup;
    prev_addr_q <= paddr_i;
    prev_wdata_q <= pwdata_i;
    prev_write_q <= pwrite_i;
    if (!rst_ni) begin
      queued_q <= '0;
      with_job_q <= '0;
      posted_q <= '0;
    end else begin
      queued_q <= queued_q + CountW'(push_ok) - CountW'(take);
      with_job_q <= with_job_q + CountW'(take) - CountW'(cmpl_valid_i);
      posted_q <= posted_q + CountW'(cmpl_valid_i) - CountW'(pop_ok);
    end
  end

  // Environment: APB4 without wait states, a job side that posts one record per descriptor
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (rst_ni);
    if (penable_i) assume (psel_i && prev_setup_q);
    if (prev_setup_q) begin
      assume (access);
      assume (paddr_i == prev_addr_q);
      assume (pwdata_i == prev_wdata_q);
      assume (pwrite_i == prev_write_q);
    end
    if (cmpl_valid_i) assume (with_job_q != '0);
    if (job_idle_i) assume (with_job_q == '0);
    assume (jobs_active_i <= 3'(NumSlots));
  end

  // Reservation, conservation and order of events
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (dut.entries_q <= 5'(QueueDepth));
      assert (CountW'(dut.entries_q) == total);
      assert (CountW'(dut.desc_level) == queued_q);
      assert (CountW'(dut.cmpl_level) == posted_q);
      if (desc_valid) assert (queued_q != '0);
      if (push_ok) assert (total < CountW'(QueueDepth));
      if (pop_refused) assert (posted_q == '0);
      if (pop_ok) assert (posted_q != '0);
      if (clear) assert ((queued_q == '0) && (with_job_q == '0));
      if (access) assert (pready);
    end
  end

  // Reach a full reservation with records waiting, and a soft reset that completes
  always_comb begin
    if (rst_ni && !first_q) begin
      cover ((total == CountW'(QueueDepth)) && (posted_q != '0) && (queued_q != '0));
      cover (clear);
    end
  end

endmodule
