// Job slot proof harness

module oyx_job_fv
  import oyx_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       clear_i,
    input logic                       desc_valid_i,
    input desc_entry_t                desc_i,
    input logic                       abort_i,
    input logic                       soft_reset_i,
    input logic                       hn_cmd_ready_i,
    input logic                       iq_cmd_ready_i,
    input logic                       pair_ready_i,
    input logic                       qr_bank_ready_i,
    input logic                       qr_bank_done_i,
    input logic                       eq_pair_ready_i,
    input logic                       eq_bank_release_i,
    input logic                       eoj_valid_i,
    input eoj_t                       eoj_i,
    input logic        [NumSlots-1:0] dma_slot_idle_i,
    input logic                       dma_idle_i,
    input logic                       rd_err_valid_i,
    input slot_t                      rd_err_slot_i,
    input addr_t                      rd_err_addr_i,
    input logic                       wr_err_valid_i,
    input slot_t                      wr_err_slot_i,
    input addr_t                      wr_err_addr_i,
    input logic                       wslot_free_valid_i,
    input wslot_t                     wslot_free_i,
    input logic                       stat_valid_i,
    input wht_stat_t                  stat_i,
    input logic                       wht_idle_i
);

  localparam int unsigned CountW = 4;
  localparam int unsigned PtrW = $clog2(NumSlots);
  localparam int unsigned SlotLevelW = $clog2(NumSlots + 1);
  localparam int unsigned NumLists = 3;
  localparam int unsigned ListOrder = 0;
  localparam int unsigned ListHn = 1;
  localparam int unsigned ListIq = 2;

  // Encodings private to the command generators
  localparam logic [2:0] HnIdle = 3'd0;
  localparam logic [2:0] HnCmd = 3'd3;
  localparam logic [2:0] HnPair = 3'd4;
  localparam logic [1:0] IqIdle = 2'd0;
  localparam logic [1:0] IqCmd = 2'd2;

  logic                           desc_ready;
  logic                           cmpl_valid;
  cmpl_t                          cmpl;
  logic                           idle;
  logic            [   JobsW-1:0] jobs_active;
  job_shape_t      [NumSlots-1:0] shape;
  interp_weights_t [NumSlots-1:0] weights;
  job_write_t      [NumSlots-1:0] write_ctx;
  logic            [NumSlots-1:0] kill;
  logic                           hn_cmd_valid;
  rd_cmd_t                        hn_cmd;
  logic                           iq_cmd_valid;
  rd_cmd_t                        iq_cmd;
  logic                           pair_valid;
  pair_cmd_t                      pair;
  logic                           qr_bank_valid;
  logic                           qr_bank;
  logic                           eq_pair_valid;
  eq_pair_t                       eq_pair;
  bank_state_e     [NumBanks-1:0] bank_state;

  oyx_job dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .desc_valid_i      (desc_valid_i),
      .desc_i            (desc_i),
      .desc_ready_o      (desc_ready),
      .cmpl_valid_o      (cmpl_valid),
      .cmpl_o            (cmpl),
      .abort_i           (abort_i),
      .soft_reset_i      (soft_reset_i),
      .idle_o            (idle),
      .jobs_active_o     (jobs_active),
      .shape_o           (shape),
      .weights_o         (weights),
      .write_ctx_o       (write_ctx),
      .kill_o            (kill),
      .hn_cmd_valid_o    (hn_cmd_valid),
      .hn_cmd_o          (hn_cmd),
      .hn_cmd_ready_i    (hn_cmd_ready_i),
      .iq_cmd_valid_o    (iq_cmd_valid),
      .iq_cmd_o          (iq_cmd),
      .iq_cmd_ready_i    (iq_cmd_ready_i),
      .iq_cmd_issued_i   (iq_cmd_valid && iq_cmd_ready_i),
      .pair_valid_o      (pair_valid),
      .pair_o            (pair),
      .pair_ready_i      (pair_ready_i),
      .qr_bank_valid_o   (qr_bank_valid),
      .qr_bank_o         (qr_bank),
      .qr_bank_ready_i   (qr_bank_ready_i),
      .qr_bank_done_i    (qr_bank_done_i),
      .eq_pair_valid_o   (eq_pair_valid),
      .eq_pair_o         (eq_pair),
      .eq_pair_ready_i   (eq_pair_ready_i),
      .eq_bank_release_i (eq_bank_release_i),
      .bank_state_o      (bank_state),
      .eoj_valid_i       (eoj_valid_i),
      .eoj_i             (eoj_i),
      .dma_slot_idle_i   (dma_slot_idle_i),
      .dma_idle_i        (dma_idle_i),
      .rd_err_valid_i    (rd_err_valid_i),
      .rd_err_slot_i     (rd_err_slot_i),
      .rd_err_addr_i     (rd_err_addr_i),
      .wr_err_valid_i    (wr_err_valid_i),
      .wr_err_slot_i     (wr_err_slot_i),
      .wr_err_addr_i     (wr_err_addr_i),
      .wslot_free_valid_i(wslot_free_valid_i),
      .wslot_free_i      (wslot_free_i),
      .stat_valid_i      (stat_valid_i),
      .stat_i            (stat_i),
      .wht_idle_i        (wht_idle_i)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Observe starts, posts and records
  logic  start;
  slot_t start_slot;
  logic  post;
  slot_t post_slot;
  logic  take;

  assign start = dut.start_job;
  assign start_slot = dut.free_slot;
  assign post = dut.post;
  assign post_slot = dut.order_head.slot;
  assign take = desc_valid_i && desc_ready;

  // Follow each slot from its start to its record: end of job seen, generators finished
  logic [NumSlots-1:0] started_q;
  logic [NumSlots-1:0] eoj_q;
  logic [NumSlots-1:0] hn_done_q;
  logic [NumSlots-1:0] iq_done_q;
  logic [  CountW-1:0] owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      started_q <= '0;
      owed_q    <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (start && (start_slot == slot_t'(s))) begin
          started_q[s] <= 1'b1;
          eoj_q[s]     <= 1'b0;
          hn_done_q[s] <= 1'b0;
          iq_done_q[s] <= 1'b0;
        end else begin
          if (post && (post_slot == slot_t'(s))) started_q[s] <= 1'b0;
          if (eoj_valid_i && (eoj_i.slot == slot_t'(s))) eoj_q[s] <= 1'b1;
          if (dut.hn_done && (dut.hn_done_slot == slot_t'(s))) hn_done_q[s] <= 1'b1;
          if (dut.iq_done && (dut.iq_done_slot == slot_t'(s))) iq_done_q[s] <= 1'b1;
        end
      end
      owed_q <= owed_q + CountW'(take) - CountW'(cmpl_valid);
    end
  end

  // Environment: one end-of-job marker per started job, bus errors and factor outcomes only for
  // started jobs, W slots released only while in use, and a clear only when the block is idle
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (eoj_valid_i) assume (started_q[eoj_i.slot] && !eoj_q[eoj_i.slot]);
    if (stat_valid_i) assume (started_q[stat_i.slot] && !eoj_q[stat_i.slot]);
    if (wslot_free_valid_i) assume (!dut.u_hn.u_wslot.free_q[wslot_free_i]);
    if (wslot_free_valid_i) assume (32'(wslot_free_i) < NumWSlots);
    if (rd_err_valid_i) assume (started_q[rd_err_slot_i]);
    if (wr_err_valid_i) assume (started_q[wr_err_slot_i]);
    if (clear_i) assume (idle && !desc_valid_i);
  end

  // Copy the start lists and the completion order
  logic  [NumLists-1:0][      PtrW-1:0] rd_ptr;
  logic  [NumLists-1:0][      PtrW-1:0] wr_ptr;
  logic  [NumLists-1:0][SlotLevelW-1:0] level;
  slot_t [NumLists-1:0][  NumSlots-1:0] list_slot;
  logic  [NumLists-1:0][  NumSlots-1:0] live;

  assign rd_ptr[ListOrder] = dut.u_order.rd_ptr_q;
  assign wr_ptr[ListOrder] = dut.u_order.wr_ptr_q;
  assign level[ListOrder]  = dut.u_order.level_q;
  assign rd_ptr[ListHn]    = dut.u_hn_jobs.rd_ptr_q;
  assign wr_ptr[ListHn]    = dut.u_hn_jobs.wr_ptr_q;
  assign level[ListHn]     = dut.u_hn_jobs.level_q;
  assign rd_ptr[ListIq]    = dut.u_iq_jobs.rd_ptr_q;
  assign wr_ptr[ListIq]    = dut.u_iq_jobs.wr_ptr_q;
  assign level[ListIq]     = dut.u_iq_jobs.level_q;

  for (genvar i = 0; i < NumSlots; i++) begin : g_copy
    assign list_slot[ListOrder][i] = dut.u_order.mem_q[i].slot;
    assign list_slot[ListHn][i] = dut.u_hn_jobs.mem_q[i];
    assign list_slot[ListIq][i] = dut.u_iq_jobs.mem_q[i];
    for (genvar l = 0; l < NumLists; l++) begin : g_live
      assign live[l][i] = SlotLevelW'(PtrW'(i - 32'(rd_ptr[l]))) < level[l];
    end
  end

  // Count where each slot appears: completion order, waiting for a generator, in a generator
  logic [NumSlots-1:0][2:0] in_order;
  logic [NumSlots-1:0][2:0] with_hn;
  logic [NumSlots-1:0][2:0] with_iq;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      in_order[s] = '0;
      with_hn[s]  = 3'(dut.u_hn.state_q != HnIdle) & 3'(dut.u_hn.slot_q == slot_t'(s));
      with_iq[s]  = 3'(dut.u_iq.state_q != IqIdle) & 3'(dut.u_iq.slot_q == slot_t'(s));
      for (int i = 0; i < NumSlots; i++) begin
        in_order[s] += 3'(live[ListOrder][i] && (list_slot[ListOrder][i] == slot_t'(s)));
        with_hn[s] += 3'(live[ListHn][i] && (list_slot[ListHn][i] == slot_t'(s)));
        with_iq[s] += 3'(live[ListIq][i] && (list_slot[ListIq][i] == slot_t'(s)));
      end
    end
  end

  // Slot bookkeeping agrees with the observed history
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int l = 0; l < NumLists; l++) begin
        assert (32'(level[l]) <= NumSlots);
        assert (wr_ptr[l] == PtrW'(rd_ptr[l] + level[l]));
      end
      assert (dut.u_hn.state_q <= HnPair);
      assert (dut.u_iq.state_q <= IqCmd);
      assert (dut.busy_q == started_q);
      for (int s = 0; s < NumSlots; s++) begin
        assert (in_order[s] == 3'(started_q[s]));
        assert (with_hn[s] == 3'(dut.hn_open_q[s]));
        assert (with_iq[s] == 3'(dut.iq_open_q[s]));
        if (started_q[s]) begin
          assert (dut.eoj_seen_q[s] == eoj_q[s]);
          assert (dut.hn_open_q[s] == !hn_done_q[s]);
          assert (dut.iq_open_q[s] == !iq_done_q[s]);
        end else begin
          assert (!dut.hn_open_q[s] && !dut.iq_open_q[s]);
        end
      end
      assert (32'(owed_q) == 32'(level[ListOrder]) + 32'(dut.cmpl_valid_q));
    end
  end

  // A slot is started only when free, its record is posted only when nothing of it is left, and
  // no command or pair names a slot whose record has been posted
  always_comb begin
    if (rst_ni && !first_q) begin
      if (start) assert (!started_q[start_slot]);
      if (post) begin
        assert (started_q[post_slot]);
        assert (eoj_q[post_slot] && hn_done_q[post_slot] && iq_done_q[post_slot]);
        assert (dma_slot_idle_i[post_slot]);
      end
      if (hn_cmd_valid) assert (started_q[hn_cmd.slot] && !hn_done_q[hn_cmd.slot]);
      if (pair_valid) assert (started_q[pair.slot] && !hn_done_q[pair.slot]);
      if (iq_cmd_valid) assert (started_q[iq_cmd.slot] && !iq_done_q[iq_cmd.slot]);
      if (dut.u_hn.state_q >= HnCmd) begin
        assert (!(dut.u_hn.w_q[0].valid && dut.u_hn.pair_killed_q));
      end

      // Pairs ahead of the QR engine are those waiting for a bank plus the one being issued,
      // so the count never wraps
      assert (32'(dut.u_hn.ahead_q) == 32'(dut.u_banks.ungranted_q) +
              32'(dut.u_hn.state_q inside {HnCmd, HnPair}));
      if (dut.qr_grant) assert (dut.u_hn.ahead_q != '0);
      assert ((kill & ~started_q) == '0);
      assert (32'(jobs_active) <= NumSlots);
      assert (32'(owed_q) <= NumSlots + 1);
    end
  end

  // Reach a slot reused after its record, and an IRC job at its lead ahead of the QR engine,
  // three pairs or four past 8 antennas
  localparam int unsigned IrcLead = (IrcMaxM > 8) ? 4 : 3;

  logic [NumSlots-1:0] reused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reused_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (post && (post_slot == slot_t'(s))) reused_q[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      cover (start && reused_q[start_slot] && (jobs_active == JobsW'(NumSlots - 1)));
      cover (dut.u_hn.irc_q && (32'(dut.u_hn.ahead_q) == IrcLead));
    end
  end

endmodule
