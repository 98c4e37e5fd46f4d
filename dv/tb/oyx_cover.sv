// Test plan cover points

`define OYX_COVER(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_n) (expr));

// Cover points read only some fields of the structs they are given, and
// the covergroups leave internal variables unused in Verilator
/* verilator lint_off UNUSEDSIGNAL */
module oyx_cover
  import oyx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,
    input logic soft_clear,

    // APB pins
    input logic                apb_psel_i,
    input logic                apb_penable_i,
    input logic                apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [ApbDataW-1:0] apb_pwdata_i,
    input logic                apb_pready_o,
    input logic                apb_pslverr_o,
    input logic                irq_o,

    // AXI pins
    input logic              m_axi_awvalid_o,
    input logic              m_axi_awready_i,
    input logic              m_axi_wvalid_o,
    input logic              m_axi_wready_i,
    input logic              m_axi_bvalid_i,
    input logic              m_axi_bready_o,
    input logic [       1:0] m_axi_bresp_i,
    input logic              m_axi_arvalid_o,
    input logic              m_axi_arready_i,
    input logic              m_axi_rvalid_i,
    input logic              m_axi_rready_o,
    input logic              m_axi_rlast_i,
    input logic [AxiIdW-1:0] m_axi_rid_i,
    input logic [       1:0] m_axi_rresp_i,

    // Registers and jobs
    input logic                       desc_valid,
    input desc_entry_t                desc_entry,
    input logic                       desc_ready,
    input logic                       cmpl_valid,
    input cmpl_t                      cmpl,
    input logic                       ctrl_abort,
    input logic                       ctrl_soft_reset,
    input logic        [         2:0] jobs_active,
    input job_shape_t  [NumSlots-1:0] shape,
    input logic        [NumSlots-1:0] kill,

    // Datapath handshakes
    input logic                         pair_valid,
    input pair_cmd_t                    pair,
    input logic                         pair_ready,
    input logic                         row_valid,
    input aug_row_t                     row,
    input logic                         row_ready,
    input logic                         qr_bank_valid,
    input logic                         qr_bank,
    input logic                         qr_bank_ready,
    input bank_state_e [  NumBanks-1:0] bank_state,
    input logic        [RsqClients-1:0] rsq_req_valid,
    input logic                         fbuf_wr_valid,
    input fbuf_wr_t                     fbuf_wr,
    input logic                         item_valid,
    input eq_item_t                     item,
    input logic                         item_ready,
    input logic                         llr_valid,
    input llr_item_t                    llr,
    input logic                         llr_ready,
    input logic                         wr_valid,
    input wr_beat_t                     wr,
    input logic                         wr_ready,
    input logic                         rd_err_valid,
    input logic                         wr_err_valid,
    input slot_t                        rd_err_slot
);

  localparam int unsigned EndsKept = 16;
  localparam int unsigned BeatAddrW = AxiAddrW - BeatBytesW;

  // APB access phases by kind
  logic apb_access;
  logic apb_write;
  logic push_done;
  logic push_refused;
  logic pop_done;
  logic pop_refused;
  logic ctrl_write;

  assign apb_access = apb_psel_i && apb_penable_i && apb_pready_o;
  assign apb_write = apb_access && apb_pwrite_i;
  assign push_done = apb_write && (apb_paddr_i == RegDescPush) && !apb_pslverr_o;
  assign push_refused = apb_write && (apb_paddr_i == RegDescPush) && apb_pslverr_o;
  assign pop_done = apb_write && (apb_paddr_i == RegCmplPop) && !apb_pslverr_o;
  assign pop_refused = apb_write && (apb_paddr_i == RegCmplPop) && apb_pslverr_o;
  assign ctrl_write = apb_write && (apb_paddr_i == RegCtrl);

  // Handshakes
  logic pair_take;
  logic desc_take;
  logic wr_take;
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic b_take;
  job_shape_t pair_job;
  job_shape_t item_job;

  assign pair_take = pair_valid && pair_ready;
  assign desc_take = desc_valid && desc_ready;
  assign wr_take = wr_valid && wr_ready;
  assign ar_take = m_axi_arvalid_o && m_axi_arready_i;
  assign r_take = m_axi_rvalid_i && m_axi_rready_o;
  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;
  assign pair_job = shape[pair.slot];
  assign item_job = shape[item.header.slot];

  // Count entries, queued descriptors and outstanding bursts
  logic [LevelW-1:0] entries_q;
  logic [LevelW-1:0] queued_q;
  logic [3:0] reads_q;
  logic [3:0] writes_q;
  logic [1:0] read_open_q;
  logic [PrbW-1:0] last_count_q;
  logic [3:0] last_n_q;
  logic [EndsKept-1:0][BeatAddrW-1:0] block_end_q;
  logic [EndsKept-1:0] block_end_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
      queued_q <= '0;
      reads_q <= '0;
      writes_q <= '0;
      read_open_q <= '0;
      last_count_q <= '0;
      last_n_q <= '0;
      block_end_q <= '0;
      block_end_valid_q <= '0;
    end else begin
      entries_q <= entries_q + LevelW'(push_done) - LevelW'(pop_done);
      queued_q  <= queued_q + LevelW'(push_done) - LevelW'(desc_take);
      reads_q   <= reads_q + 4'(ar_take) - 4'(r_take && m_axi_rlast_i);
      writes_q  <= writes_q + 4'(aw_take) - 4'(b_take);
      if (r_take) begin
        read_open_q[m_axi_rid_i[0]] <= !m_axi_rlast_i;
      end
      if (desc_take && !desc_entry.flushed) begin
        last_count_q <= desc_entry.words[2][24:16];
        last_n_q <= desc_entry.words[1][7:4];
      end
      if (wr_take && wr.last) begin
        block_end_q <= {block_end_q[EndsKept-2:0], wr.addr[AxiAddrW-1:BeatBytesW]};
        block_end_valid_q <= {block_end_valid_q[EndsKept-2:0], 1'b1};
      end
    end
  end

  logic shares_beat;

  always_comb begin
    shares_beat = 1'b0;
    for (int i = 0; i < EndsKept; i++) begin
      if (block_end_valid_q[i] && block_end_q[i] == wr.addr[AxiAddrW-1:BeatBytesW]) begin
        shares_beat = 1'b1;
      end
    end
  end

  // Compound conditions
  logic window_write;
  logic banks_overlap;
  logic shape_change;
  logic layer_change;

  assign window_write = apb_write && apb_paddr_i[ApbAddrW-1:6] == RegDescBase[ApbAddrW-1:6];
  assign banks_overlap =
      (bank_state[0] == BANK_EQ_READING && bank_state[1] == BANK_QR_WRITING) ||
      (bank_state[1] == BANK_EQ_READING && bank_state[0] == BANK_QR_WRITING);
  assign shape_change = pair_take && !pair.killed && item_valid && item.header.slot != pair.slot &&
      (item_job.m != pair_job.m || item_job.n != pair_job.n);
  assign layer_change = desc_take && !desc_entry.flushed && last_count_q == PrbW'(1) &&
      desc_entry.words[1][7:4] != last_n_q;

  // Shapes and modulation orders taken by the QR side. M and N are kept to four
  // bits so that the bins read the same in both builds, and M above 8 falls in none.
  logic [7:0] pair_shape;

  assign pair_shape = {pair_job.m[3:0], pair_job.n[3:0]};

  covergroup pair_cg @(posedge clk_i iff (rst_n && pair_take && !pair.killed));
    shape: coverpoint pair_shape {
      bins m1_n1 = {8'h11};
      bins m2_n1 = {8'h21};
      bins m2_n2 = {8'h22};
      bins m3_n1 = {8'h31};
      bins m3_n2 = {8'h32};
      bins m3_n3 = {8'h33};
      bins m4_n1 = {8'h41};
      bins m4_n2 = {8'h42};
      bins m4_n3 = {8'h43};
      bins m4_n4 = {8'h44};
      bins m5_n1 = {8'h51};
      bins m5_n2 = {8'h52};
      bins m5_n3 = {8'h53};
      bins m5_n4 = {8'h54};
      bins m5_n5 = {8'h55};
      bins m6_n1 = {8'h61};
      bins m6_n2 = {8'h62};
      bins m6_n3 = {8'h63};
      bins m6_n4 = {8'h64};
      bins m6_n5 = {8'h65};
      bins m6_n6 = {8'h66};
      bins m7_n1 = {8'h71};
      bins m7_n2 = {8'h72};
      bins m7_n3 = {8'h73};
      bins m7_n4 = {8'h74};
      bins m7_n5 = {8'h75};
      bins m7_n6 = {8'h76};
      bins m7_n7 = {8'h77};
      bins m8_n1 = {8'h81};
      bins m8_n2 = {8'h82};
      bins m8_n3 = {8'h83};
      bins m8_n4 = {8'h84};
      bins m8_n5 = {8'h85};
      bins m8_n6 = {8'h86};
      bins m8_n7 = {8'h87};
      bins m8_n8 = {8'h88};
    }
    qm: coverpoint pair_job.qm {
      bins qpsk = {4'd2}; bins qam16 = {4'd4}; bins qam64 = {4'd6}; bins qam256 = {4'd8};
    }
  endgroup

  pair_cg pair_cover = new();

  // Tasks, pairs and banks
  `OYX_COVER(two_occasions, pair_take && !pair.killed && pair_job.two_occ)
  `OYX_COVER(single_task_pair, pair_take && !pair.two_tasks)
  `OYX_COVER(bank0_granted, qr_bank_valid && qr_bank_ready && !qr_bank)
  `OYX_COVER(bank1_granted, qr_bank_valid && qr_bank_ready && qr_bank)
  `OYX_COVER(ping_pong_overlap, banks_overlap)
  `OYX_COVER(shape_change_in_flight, shape_change)
  `OYX_COVER(one_prb_then_layer_change, layer_change)
  `OYX_COVER(full_slot_job, desc_take && desc_entry.words[2][24:16] == PrbW'(NumPrb))
  `OYX_COVER(four_jobs_active, jobs_active >= 3'd4)

  // Numerics
  `OYX_COVER(singular_task, fbuf_wr_valid && fbuf_wr.singular)
  `OYX_COVER(floored_task, fbuf_wr_valid && fbuf_wr.floored)
  `OYX_COVER(llr_saturated, llr_valid && llr_ready && llr.sat_count != '0)

  // Noise floor and noise shift v on the augmented rows, once per task
  localparam logic signed [ExpW-1:0] SigmaExpLowest = -ExpW'(38);
  localparam logic signed [ExpW-1:0] SigmaExpHighest = -ExpW'(13);

  logic row_task;
  logic row_live;

  assign row_task = row_valid && row_ready && row.last && !row.hdr.killed;
  assign row_live = row_task && !row.hdr.singular;

  `OYX_COVER(aug_zero_variance, row_task && row.hdr.singular)
  `OYX_COVER(aug_noise_floor_applied, row_live && row.hdr.floored)
  `OYX_COVER(aug_noise_above_floor, row_live && !row.hdr.floored)
  `OYX_COVER(aug_noise_shift_lowest, row_live && row.hdr.inv_sigma_exp == SigmaExpLowest)
  `OYX_COVER(aug_noise_shift_highest, row_live && row.hdr.inv_sigma_exp == SigmaExpHighest)

  // Weight and report limits and the row exponent range on the filter writes
  localparam logic signed [ExpW-1:0] ExpShiftFloor = ExpW'(15);
  localparam logic signed [ExpW-1:0] ExpShiftCeiling = -ExpW'(37);

  logic fbuf_live;

  assign fbuf_live = fbuf_wr_valid && !fbuf_wr.singular;

  `OYX_COVER(filt_weight_limit, fbuf_live && fbuf_wr.info.weight == '1)
  `OYX_COVER(filt_report_limit, fbuf_live && fbuf_wr.info.report == '1)
  `OYX_COVER(eq_shift_floor, fbuf_live && fbuf_wr.info.exp > ExpShiftFloor)
  `OYX_COVER(eq_shift_ceiling, fbuf_live && fbuf_wr.info.exp < ExpShiftCeiling)

  // Symbols and LLRs at their limits
  localparam logic signed [XW-1:0] XMax = {1'b0, {(XW - 1) {1'b1}}};
  localparam logic signed [XW-1:0] XMin = {1'b1, {(XW - 1) {1'b0}}};
  localparam logic signed [LlrW-1:0] LlrMax = LlrW'(127);
  localparam logic signed [LlrW-1:0] LlrMin = -LlrW'(127);

  logic symbol_high;
  logic symbol_low;
  logic llr_high;
  logic llr_low;
  job_shape_t llr_job;

  assign llr_job = shape[llr.header.slot];

  always_comb begin
    symbol_high = 1'b0;
    symbol_low  = 1'b0;
    for (int l = 0; l < 2; l++) begin
      if (item_valid && item_ready && item.header.kind == ITEM_SYMBOL && (l == 0 || item.header.two_layers)) begin
        symbol_high |= (item.x[l].re == XMax) || (item.x[l].im == XMax);
        symbol_low |= (item.x[l].re == XMin) || (item.x[l].im == XMin);
      end
    end
  end

  always_comb begin
    llr_high = 1'b0;
    llr_low  = 1'b0;
    for (int l = 0; l < 2; l++) begin
      for (int b = 0; b < MaxQm; b++) begin
        if (llr_valid && llr_ready && llr.header.kind == ITEM_SYMBOL && (l == 0 || llr.header.two_layers) &&
            b < int'(llr_job.qm)) begin
          llr_high |= $signed(llr.llr[l][b]) == LlrMax;
          llr_low |= $signed(llr.llr[l][b]) == LlrMin;
        end
      end
    end
  end

  `OYX_COVER(eq_symbol_sat_high, symbol_high)
  `OYX_COVER(eq_symbol_sat_low, symbol_low)
  `OYX_COVER(llr_clip_high, llr_high)
  `OYX_COVER(llr_clip_low, llr_low)

  // Bus traffic
  `OYX_COVER(write_split_4k, wr_take && !wr.last && (&wr.addr[11:BeatBytesW]))
  `OYX_COVER(blocks_share_beat, wr_take && wr.first && shares_beat)
  `OYX_COVER(reads_8_outstanding, reads_q == 4'd8)
  `OYX_COVER(writes_8_outstanding, writes_q == 4'd8)
  `OYX_COVER(read_interleave, r_take && read_open_q[!m_axi_rid_i[0]])
  `OYX_COVER(aw_stalled, m_axi_awvalid_o && !m_axi_awready_i)
  `OYX_COVER(w_stalled, m_axi_wvalid_o && !m_axi_wready_i)
  `OYX_COVER(write_buffer_full, wr_valid && !wr_ready)
  `OYX_COVER(demap_stalled, item_valid && !item_ready)

  // Errors, abort, flush and soft reset
  `OYX_COVER(read_slverr, r_take && m_axi_rresp_i == AxiRespSlverr)
  `OYX_COVER(read_decerr, r_take && m_axi_rresp_i == AxiRespDecerr)
  `OYX_COVER(write_slverr, b_take && m_axi_bresp_i == AxiRespSlverr)
  `OYX_COVER(write_decerr, b_take && m_axi_bresp_i == AxiRespDecerr)
  `OYX_COVER(error_mid_job, (rd_err_valid || wr_err_valid) && jobs_active >= 3'd2)
  `OYX_COVER(error_after_kill, rd_err_valid && kill[rd_err_slot])
  `OYX_COVER(killed_pair, pair_take && pair.killed)
  `OYX_COVER(kill_with_writes_outstanding, kill != '0 && writes_q != '0)
  `OYX_COVER(abort_with_jobs, ctrl_abort && jobs_active != '0)
  `OYX_COVER(soft_reset_with_traffic, ctrl_soft_reset && (reads_q != '0 || writes_q != '0))
  `OYX_COVER(soft_reset_clear, soft_clear)

  covergroup record_cg @(posedge clk_i iff (rst_n && cmpl_valid));
    status: coverpoint cmpl.status {
      bins ok = {STATUS_OK};
      bins invalid_descriptor = {STATUS_INVALID_DESCRIPTOR};
      bins axi_read_error = {STATUS_AXI_READ_ERROR};
      bins axi_write_error = {STATUS_AXI_WRITE_ERROR};
      bins aborted = {STATUS_ABORTED};
      bins flushed = {STATUS_FLUSHED};
      bins soft_reset = {STATUS_SOFT_RESET};
    }
  endgroup

  record_cg record_cover = new();

  // Registers and queues
  `OYX_COVER(queue_16_entries, entries_q == LevelW'(QueueDepth))
  `OYX_COVER(push_refused_full, push_refused && entries_q == LevelW'(QueueDepth))
  `OYX_COVER(push_refused_soft_reset, push_refused && entries_q != LevelW'(QueueDepth))
  `OYX_COVER(pop_empty, pop_refused)
  `OYX_COVER(unmapped_access,
             apb_access && apb_pslverr_o && apb_paddr_i != RegDescPush && apb_paddr_i != RegCmplPop)
  `OYX_COVER(irq_raised, $rose(irq_o))

  // Requests that meet
  `OYX_COVER(meet_push_start, push_done && desc_take)
  `OYX_COVER(meet_pop_post, pop_done && cmpl_valid)
  `OYX_COVER(meet_pop_empty_post, pop_refused && cmpl_valid)
  `OYX_COVER(meet_irq_clear_set,
             apb_write && apb_paddr_i == RegIrqStatus && cmpl_valid && apb_pwdata_i[IrqDoneBit])
  `OYX_COVER(meet_abort_post, ctrl_abort && cmpl_valid)
  `OYX_COVER(meet_abort_start, ctrl_abort && desc_take && !desc_entry.flushed)
  `OYX_COVER(meet_soft_reset_start, ctrl_soft_reset && desc_take && !desc_entry.flushed)
  `OYX_COVER(meet_abort_error, ctrl_abort && (rd_err_valid || wr_err_valid))
  `OYX_COVER(meet_soft_reset_error, ctrl_soft_reset && (rd_err_valid || wr_err_valid))
  `OYX_COVER(meet_abort_soft_reset, ctrl_abort && ctrl_soft_reset)
  `OYX_COVER(meet_read_write_error, rd_err_valid && wr_err_valid)
  `OYX_COVER(meet_perf_clear_count,
             ctrl_write && apb_pwdata_i[CtrlPerfClearBit] && jobs_active != '0)
  `OYX_COVER(meet_window_write_full, window_write && queued_q == LevelW'(QueueDepth))
  `OYX_COVER(meet_rsqrt_clients, $countones(rsq_req_valid) > 1)

  // Resets; these are sampled across the reset, so they are not disabled by it
  reset_mid_job :
  cover property (@(posedge clk_i) jobs_active != '0 ##1 !rst_ni);
  reset_with_traffic :
  cover property (@(posedge clk_i) (reads_q != '0 || writes_q != '0) ##1 !rst_ni);
  apb_first_cycle_after_reset :
  cover property (@(posedge clk_i) !rst_n ##1 (rst_n && apb_psel_i && !apb_penable_i));
  apb_first_cycle_after_soft_reset :
  cover property (@(posedge clk_i) soft_clear ##1 (apb_psel_i && !apb_penable_i));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`undef OYX_COVER

bind oyx_top oyx_cover u_cover (.*);
