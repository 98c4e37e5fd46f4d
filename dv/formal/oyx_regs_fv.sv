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
    input logic  [         3:0] pstrb_i,
    input logic                 desc_ready_i,
    input logic                 cmpl_valid_i,
    input cmpl_t                cmpl_i,
    input logic                 job_idle_i,
    input logic  [   JobsW-1:0] jobs_active_i,
    input logic                 qr_busy_i,
    input logic                 eq_busy_i
);

  localparam int unsigned CountW = 6;
  localparam int unsigned RowsPerEntry = DescWords / 2;
  localparam logic [3:0] LastRow = 4'(RowsPerEntry - 1);
  localparam logic [3:0] MaxWaits = 4'(RowsPerEntry - 2);
  localparam logic [ApbAddrW-1:0] WordMask = ~ApbAddrW'(3);

  // Encodings private to oyx_regs and oyx_regs_desc, which a hierarchical name cannot reach
  localparam logic [3:0] AccNone = 4'd0;
  localparam logic [3:0] AccWindow = 4'd4;
  localparam logic [3:0] AccPush = 4'd5;
  localparam logic [3:0] AccPop = 4'd6;
  localparam logic [3:0] AccRefused = 4'd7;
  localparam logic [1:0] StageEmpty = 2'd0;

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
      .apb_pstrb_i  (pstrb_i),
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
  logic waiting;
  logic full_strobe;
  logic take;
  logic push_write;
  logic pop_write;
  logic low_window;
  logic high_window;
  logic window_write;
  logic [DescWordW-1:0] window_word;
  logic push_ok;
  logic pop_ok;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign waiting = access && !pready;
  assign full_strobe = pstrb_i == 4'b1111;
  assign take = desc_valid && desc_ready_i;
  assign push_write = pwrite_i && full_strobe && ((paddr_i & WordMask) == RegDescPush);
  assign pop_write = pwrite_i && full_strobe && ((paddr_i & WordMask) == RegCmplPop);
  assign low_window = paddr_i[ApbAddrW-1:6] == RegDescBase[ApbAddrW-1:6];
  assign high_window = paddr_i[ApbAddrW-1:4] == RegDescHighBase[ApbAddrW-1:4];
  assign window_write = pwrite_i && full_strobe && (low_window || high_window);
  assign window_word = low_window ? DescWordW'(paddr_i[5:2]) : DescWordW'(16 + paddr_i[3:2]);
  assign push_ok = access && pready && push_write && !pslverr;
  assign pop_ok = access && pready && pop_write && !pslverr;

  // Count entries by where they are: queued, with the job side, posted
  logic [  CountW-1:0] queued_q;
  logic [  CountW-1:0] with_job_q;
  logic [  CountW-1:0] posted_q;
  logic [  CountW-1:0] total;
  logic [         3:0] wait_count_q;
  logic                prev_setup_q;
  logic                prev_wait_q;
  logic [ApbAddrW-1:0] prev_addr_q;
  logic [ApbDataW-1:0] prev_wdata_q;
  logic                prev_write_q;
  logic [         3:0] prev_strobe_q;

  assign total = queued_q + with_job_q + posted_q;

  always_ff @(posedge clk_i) begin
    prev_setup_q  <= rst_ni && setup;
    prev_wait_q   <= rst_ni && waiting;
    prev_addr_q   <= paddr_i;
    prev_wdata_q  <= pwdata_i;
    prev_write_q  <= pwrite_i;
    prev_strobe_q <= pstrb_i;
    if (!rst_ni) begin
      queued_q     <= '0;
      with_job_q   <= '0;
      posted_q     <= '0;
      wait_count_q <= '0;
    end else begin
      queued_q     <= queued_q + CountW'(push_ok) - CountW'(take);
      with_job_q   <= with_job_q + CountW'(take) - CountW'(cmpl_valid_i);
      posted_q     <= posted_q + CountW'(cmpl_valid_i) - CountW'(pop_ok);
      wait_count_q <= waiting ? wait_count_q + 1'b1 : '0;
    end
  end

  // Environment: APB4 with the block's wait states, and a job side that posts one record per
  // descriptor and reports idle only with none outstanding
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (penable_i) assume (psel_i && (prev_setup_q || prev_wait_q));
    if (prev_setup_q || prev_wait_q) begin
      assume (access);
      assume (paddr_i == prev_addr_q);
      assume (pwdata_i == prev_wdata_q);
      assume (pwrite_i == prev_write_q);
      assume (pstrb_i == prev_strobe_q);
    end
    if (cmpl_valid_i) assume (with_job_q != '0);
    if (job_idle_i) assume (with_job_q == '0);
    assume (32'(jobs_active_i) <= NumSlots);
  end

  // Copy the queue state
  logic [LevelW-1:0] cmpl_level;
  logic [LevelW-1:0] desc_level;
  logic [       3:0] access_kind;
  logic              copy_busy;
  logic [       3:0] copy_row;
  logic [       3:0] window_row;
  logic              copy_kind;
  logic              push_kind;

  assign cmpl_level = dut.u_cmpl.level_q;
  assign desc_level = dut.u_desc.level_q;
  assign access_kind = dut.access_kind_q;
  assign copy_busy = dut.u_desc.copy_busy_q;
  assign copy_row = 4'(dut.u_desc.copy_row_q);
  assign window_row = 4'(dut.wait_row);
  assign copy_kind = (access_kind == AccWindow) || (access_kind == AccPush);
  assign push_kind = (access_kind == AccPush) || (access_kind == AccRefused);

  // Queue pointers and the decision taken in the setup phase
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(cmpl_level) <= QueueDepth);
      assert (32'(desc_level) <= QueueDepth);
      assert (dut.u_desc.tail_q == QueueW'(dut.u_desc.head_q + desc_level));
      if (dut.u_desc.stage_q != StageEmpty) assert (desc_level != '0);
      assert (dut.access_pending_q == (prev_setup_q || prev_wait_q));
      if (!dut.access_pending_q) assert (access_kind == AccNone);
      if (dut.access_pending_q && pwrite_i && !full_strobe) begin
        assert ((access_kind == AccNone) && dut.pslverr_q);
      end
      if (dut.access_pending_q && push_write) begin
        assert (push_kind && ((access_kind == AccPush) != dut.pslverr_q));
      end
      if (dut.access_pending_q && pop_write) begin
        assert ((access_kind == AccPop) != dut.pslverr_q);
        if (dut.pslverr_q) assert (cmpl_level == '0);
      end
      if (push_kind) assert (push_write);
      if (access_kind == AccWindow) assert (window_write && (dut.window_word_q == window_word));
      if (copy_kind) assert (!dut.pslverr_q);
      if (access_kind == AccPop) assert (pop_write);
      if (access_kind == AccPush) begin
        assert ((dut.entries_q != LevelW'(QueueDepth)) && !dut.soft_reset_active_q);
      end
      if (access_kind == AccRefused) begin
        assert ((dut.entries_q == LevelW'(QueueDepth)) || dut.soft_reset_active_q);
      end
      if (access_kind == AccPop) assert (cmpl_level != '0);
      if (access_kind == AccWindow) assert (desc_level != LevelW'(QueueDepth));
      if (dut.clear_q) assert (dut.soft_reset_active_q);
    end
  end

  // Wait states: only a window write or a push waits, behind the copy, and for at most 8 cycles
  always_comb begin
    if (rst_ni && !first_q) begin
      if (waiting) begin
        assert (copy_kind);
        assert (copy_busy && (window_row > copy_row));
        assert (copy_row >= wait_count_q + 4'd1);
      end
      if (access && pready && copy_kind && copy_busy) assert (window_row <= copy_row);
      assert (wait_count_q <= MaxWaits);
      assert (copy_row <= LastRow);
      if (!copy_busy) assert (copy_row == '0);
      assert (4'(dut.u_desc.fetch_row_q) <= LastRow);
      if (dut.u_desc.push_i) assert (!copy_busy || (copy_row == LastRow));
      if (dut.u_desc.win_wr_i && copy_busy) begin
        assert (4'(dut.u_desc.win_word_i[DescWordW-1:1]) <= copy_row);
      end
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
      if (push_ok) assert ((32'(total) < QueueDepth) && !dut.soft_reset_active_q);
      if (access && pready && push_write && (32'(total) < QueueDepth) &&
          !dut.soft_reset_active_q) begin
        assert (!pslverr);
      end
      if (access && pready && pwrite_i && !full_strobe) assert (pslverr);
      if (pop_ok) assert (posted_q != '0);
      if (access && pready && pop_write && (posted_q != '0)) assert (!pslverr);
      if (desc_valid) assert (queued_q != '0);
      if (cmpl_valid_i) assert (dut.cmpl_in_ready);
      if (clear) assert ((queued_q == '0) && (with_job_q == '0));
    end
  end

  // Reach entries in all three places, a refused push, a soft reset that completes, a write of
  // the last window word, and a push that waits for the whole copy of the previous one. A full
  // reservation takes 16 pushes, at least 10 cycles apart, which is beyond the cover depth.
  always_comb begin
    if (rst_ni && !first_q) begin
      cover ((posted_q != '0) && (with_job_q != '0) && (queued_q != '0));
      cover (access && pready && push_write && pslverr);
      cover (clear);
      cover (push_ok && (wait_count_q == MaxWaits));
      cover (dut.u_desc.win_wr_i && (dut.u_desc.win_word_i == DescWordW'(DescWords - 1)));
    end
  end

endmodule
