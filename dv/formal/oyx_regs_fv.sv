// Descriptor queue proof harness

module oyx_regs_fv
  import oyx_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic  [ApbAddrW-1:0] paddr_i,
    input logic  [ApbDataW-1:0] pwdata_i,
    input logic                 desc_ready_i,
    input logic                 cmpl_valid_i,
    input cmpl_t                cmpl_i,
    input logic                 job_idle_i,
    input logic  [   JobsW-1:0] jobs_active_i,
    input logic                 qr_busy_i,
    input logic                 eq_busy_i
);

  localparam int unsigned CountW = 6;
  localparam logic [ApbAddrW-1:0] WordMask = ~ApbAddrW'(3);
  localparam int unsigned CmplPtrW = $clog2(QueueDepth);

  // Encodings private to oyx_regs and oyx_regs_desc, which a hierarchical name cannot reach
  localparam logic [3:0] AccNone = 4'd0;
  localparam logic [3:0] AccWindow = 4'd4;
  localparam logic [3:0] AccPush = 4'd5;
  localparam logic [3:0] AccPop = 4'd6;
  localparam logic [3:0] AccRefused = 4'd7;
  localparam logic [1:0] StageEmpty = 2'd0;
  localparam logic [1:0] StageFull = 2'd2;

  logic        [ApbDataW-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       desc_valid;
  desc_entry_t                desc;
  logic                       abort;
  logic                       soft_reset;
  logic                       clear;
  logic                       irq;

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

  // Observe transfers at the ports
  logic setup;
  logic access;
  logic take;
  logic push_access;
  logic pop_access;
  logic push_ok;
  logic pop_ok;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign take = desc_valid && desc_ready_i;
  assign push_access = access && pwrite_i && ((paddr_i & WordMask) == RegDescPush);
  assign pop_access = access && pwrite_i && ((paddr_i & WordMask) == RegCmplPop);
  assign push_ok = push_access && !pslverr;
  assign pop_ok = pop_access && !pslverr;

  // Count entries by where they are: queued, with the job side, posted
  logic [  CountW-1:0] queued_q;
  logic [  CountW-1:0] with_job_q;
  logic [  CountW-1:0] posted_q;
  logic [  CountW-1:0] total;
  logic                prev_setup_q;
  logic [ApbAddrW-1:0] prev_addr_q;
  logic [ApbDataW-1:0] prev_wdata_q;
  logic                prev_write_q;

  assign total = queued_q + with_job_q + posted_q;

  always_ff @(posedge clk_i) begin
    prev_setup_q <= rst_ni && setup;
    prev_addr_q  <= paddr_i;
    prev_wdata_q <= pwdata_i;
    prev_write_q <= pwrite_i;
    if (!rst_ni) begin
      queued_q   <= '0;
      with_job_q <= '0;
      posted_q   <= '0;
    end else begin
      queued_q   <= queued_q + CountW'(push_ok) - CountW'(take);
      with_job_q <= with_job_q + CountW'(take) - CountW'(cmpl_valid_i);
      posted_q   <= posted_q + CountW'(cmpl_valid_i) - CountW'(pop_ok);
    end
  end

  // Environment: APB4 without wait states, and a job side that posts one record per descriptor
  // and reports idle only with none outstanding
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (penable_i) assume (psel_i && prev_setup_q);
    if (prev_setup_q) begin
      assume (access);
      assume (paddr_i == prev_addr_q);
      assume (pwdata_i == prev_wdata_q);
      assume (pwrite_i == prev_write_q);
    end
    if (cmpl_valid_i) assume (with_job_q != '0);
    if (job_idle_i) assume (with_job_q == '0);
    assume (32'(jobs_active_i) <= NumSlots);
  end

  // Copy the queue state
  logic [CmplPtrW-1:0] cmpl_rd_ptr;
  logic [CmplPtrW-1:0] cmpl_wr_ptr;
  logic [  LevelW-1:0] cmpl_level;
  logic [  LevelW-1:0] desc_level;

  assign cmpl_rd_ptr = dut.u_cmpl.rd_ptr_q;
  assign cmpl_wr_ptr = dut.u_cmpl.wr_ptr_q;
  assign cmpl_level  = dut.u_cmpl.level_q;
  assign desc_level  = dut.u_desc.level_q;

  // Queue pointers and the decision taken in the setup phase
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(cmpl_level) <= QueueDepth);
      assert (cmpl_wr_ptr == CmplPtrW'(cmpl_rd_ptr + cmpl_level));
      assert (32'(desc_level) <= QueueDepth);
      assert (dut.u_desc.tail_q == QueueW'(dut.u_desc.head_q + desc_level));
      assert (dut.u_desc.stage_q <= StageFull);
      if (dut.u_desc.stage_q != StageEmpty) assert (desc_level != '0);
      assert (dut.access_pending_q == prev_setup_q);
      if (!dut.access_pending_q) assert (dut.access_kind_q == AccNone);
      if (dut.access_pending_q && prev_write_q && ((prev_addr_q & WordMask) == RegDescPush)) begin
        assert ((dut.access_kind_q == AccPush) != dut.pslverr_q);
        if (dut.pslverr_q) assert (dut.access_kind_q == AccRefused);
      end
      if (dut.access_pending_q && prev_write_q && ((prev_addr_q & WordMask) == RegCmplPop)) begin
        assert ((dut.access_kind_q == AccPop) != dut.pslverr_q);
        if (dut.pslverr_q) assert (dut.access_kind_q == AccNone);
      end
      if ((dut.access_kind_q == AccPush) || (dut.access_kind_q == AccRefused)) begin
        assert (prev_write_q && ((prev_addr_q & WordMask) == RegDescPush));
      end
      if (dut.access_kind_q == AccPop) begin
        assert (prev_write_q && ((prev_addr_q & WordMask) == RegCmplPop));
      end
      if (dut.access_kind_q == AccPush) begin
        assert ((dut.entries_q != LevelW'(QueueDepth)) && !dut.soft_reset_active_q);
      end
      if (dut.access_kind_q == AccPop) assert (cmpl_level != '0);
      if (dut.access_kind_q == AccWindow) assert (desc_level != LevelW'(QueueDepth));
      if (dut.clear_q) assert (dut.soft_reset_active_q);
    end
  end

  // Reservation, conservation and order of events
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(dut.entries_q) <= QueueDepth);
      assert ((32'(queued_q) <= QueueDepth) && (32'(with_job_q) <= QueueDepth) &&
              (32'(posted_q) <= QueueDepth));
      assert (CountW'(dut.entries_q) == total);
      assert (CountW'(desc_level) == queued_q);
      assert (CountW'(cmpl_level) == posted_q);
      if (access) assert (pready);
      if (push_ok) assert ((32'(total) < QueueDepth) && !dut.soft_reset_active_q);
      if (push_access && (32'(total) < QueueDepth) && !dut.soft_reset_active_q) assert (!pslverr);
      if (pop_ok) assert (posted_q != '0);
      if (pop_access && (posted_q != '0)) assert (!pslverr);
      if (desc_valid) assert (queued_q != '0);
      if (cmpl_valid_i) assert (dut.cmpl_in_ready);
      if (clear) assert ((queued_q == '0) && (with_job_q == '0));
    end
  end

  // Reach a full reservation with records waiting, and a soft reset that completes
  always_comb begin
    if (rst_ni && !first_q) begin
      cover ((32'(total) == QueueDepth) && (posted_q != '0) && (queued_q != '0));
      cover (clear);
    end
  end

endmodule
