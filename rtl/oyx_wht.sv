// Covariance whitening for IRC jobs

`include "oyx_assert.svh"

module oyx_wht
  import oyx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Job shapes
    input job_shape_t [NumSlots-1:0] shape_i,

    // H, noise and covariance beats from the DMA, space reserved by credits
    input  logic           dma_beat_valid_i,
    input  rd_beat_t       dma_beat_i,
    output logic     [5:0] dma_credit_o,

    // H and noise beats to aug, sent against aug's credits
    output logic           aug_beat_valid_o,
    output rd_beat_t       aug_beat_o,
    input  logic     [5:0] aug_credit_i,

    // Reciprocal square roots
    output logic     rsq_req_valid_o,
    output rsq_req_t rsq_req_o,
    input  logic     rsq_req_ready_i,
    input  logic     rsq_rsp_valid_i,
    input  rsq_rsp_t rsq_rsp_i,

    // Filter rows from filt, folded on their way to the filter store
    input  logic     filt_wr_valid_i,
    input  fbuf_wr_t filt_wr_i,
    input  logic     filt_bank_done_i,
    output logic     fbuf_wr_valid_o,
    output fbuf_wr_t fbuf_wr_o,
    output logic     bank_done_o,

    // W slots freed after the last fold of their PRB
    output logic   wslot_free_valid_o,
    output wslot_t wslot_free_o,

    // Factor outcome of every IRC PRB
    output logic      stat_valid_o,
    output wht_stat_t stat_o,

    output logic idle_o
);

  import oyx_wht_pkg::*;

  localparam int unsigned PtrW = $clog2(WhtStageBeats);

  // MAC array and its clients
  logic      [      MacClients-1:0]                      mac_req_valid;
  mac_req_t  [      MacClients-1:0]                      mac_req;
  logic      [      MacClients-1:0]                      mac_req_ready;
  logic                                                  mac_rsp_valid;
  mac_rsp_t  [      MacClients-1:0]                      mac_rsp;
  logic                                                  tree_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The whitening takes no tree sums, and the 4-lane clients none at all
  tree_rsp_t [      MacClients-1:0]                      tree_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // W store
  logic                                                  w_re;
  logic      [          WAddrW-1:0]                      w_raddr;
  wword_t                                                w_rdata;
  logic                                                  w_we;
  logic      [        MacLanes-1:0]                      w_wmask;
  logic      [          WAddrW-1:0]                      w_waddr;
  wword_t                                                w_wdata;

  // Outcome of each W slot
  wfactor_t  [       NumWSlots-1:0]                      wfactor_q;
  logic      [       NumWSlots-1:0][        1:0][KW-1:0] wshift_q;
  logic      [       NumWSlots-1:0][IrcDimW-1:0]         wm_q;
  logic      [       NumWSlots-1:0]                      wready_q;

  // Factor and staging
  logic                                                  cov_valid;
  logic      [            PtrW-1:0]                      cov_ptr;
  logic                                                  cov_take;
  logic                                                  cov_done;
  logic                                                  fread_valid;
  logic      [            PtrW-1:0]                      fread_ptr;
  rd_beat_t                                              fread_data;
  logic                                                  kt_valid;
  wslot_t                                                kt_slot;
  logic                                                  kt_occ;
  logic      [              KW-1:0]                      kt;
  logic                                                  done_valid;
  wslot_t                                                done_slot;
  wfactor_t                                              done_factor;
  logic      [         IrcDimW-1:0]                      done_m;
  logic                                                  stage_idle;
  logic                                                  factor_idle;
  logic                                                  fold_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fold level is watched by the cover points
  logic      [$clog2(2*MaxN+1)-1:0]                      fold_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Staging and factor of the 16-lane unit, or of the 4-lane unit
  if (WideUnit) begin : gen_pairs
    oyx_wht_stage_pair u_stage (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_i         (clear_i),
        .shape_i         (shape_i),
        .dma_beat_valid_i(dma_beat_valid_i),
        .dma_beat_i      (dma_beat_i),
        .dma_credit_o    (dma_credit_o),
        .aug_beat_valid_o(aug_beat_valid_o),
        .aug_beat_o      (aug_beat_o),
        .aug_credit_i    (aug_credit_i),
        .cov_valid_o     (cov_valid),
        .cov_ptr_o       (cov_ptr),
        .cov_take_i      (cov_take),
        .cov_done_i      (cov_done),
        .fread_valid_i   (fread_valid),
        .fread_ptr_i     (fread_ptr),
        .fread_data_o    (fread_data),
        .wfactor_i       (wfactor_q),
        .kt_valid_o      (kt_valid),
        .kt_slot_o       (kt_slot),
        .kt_occ_o        (kt_occ),
        .kt_o            (kt),
        .mac_req_valid_o (mac_req_valid[ClientWhiten]),
        .mac_req_o       (mac_req[ClientWhiten]),
        .mac_req_ready_i (mac_req_ready[ClientWhiten]),
        .mac_rsp_valid_i (mac_rsp_valid),
        .mac_rsp_i       (mac_rsp[ClientWhiten]),
        .idle_o          (stage_idle)
    );

    oyx_wht_factor_pair u_factor (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .shape_i        (shape_i),
        .cov_valid_i    (cov_valid),
        .cov_ptr_i      (cov_ptr),
        .cov_take_o     (cov_take),
        .cov_done_o     (cov_done),
        .fread_valid_o  (fread_valid),
        .fread_ptr_o    (fread_ptr),
        .fread_data_i   (fread_data),
        .rsq_req_valid_o(rsq_req_valid_o),
        .rsq_req_o      (rsq_req_o),
        .rsq_req_ready_i(rsq_req_ready_i),
        .rsq_rsp_valid_i(rsq_rsp_valid_i),
        .rsq_rsp_i      (rsq_rsp_i),
        .mac_req_valid_o(mac_req_valid[ClientFactor]),
        .mac_req_o      (mac_req[ClientFactor]),
        .mac_req_ready_i(mac_req_ready[ClientFactor]),
        .mac_rsp_valid_i(mac_rsp_valid),
        .mac_rsp_i      (mac_rsp[ClientFactor]),
        .tree_valid_i   (tree_valid),
        .tree_rsp_i     (tree_rsp[ClientFactor]),
        .w_we_o         (w_we),
        .w_wmask_o      (w_wmask),
        .w_waddr_o      (w_waddr),
        .w_wdata_o      (w_wdata),
        .done_valid_o   (done_valid),
        .done_slot_o    (done_slot),
        .done_factor_o  (done_factor),
        .done_m_o       (done_m),
        .stat_valid_o   (stat_valid_o),
        .stat_o         (stat_o),
        .idle_o         (factor_idle)
    );
  end else begin : gen_groups
    oyx_wht_stage u_stage (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_i         (clear_i),
        .shape_i         (shape_i),
        .dma_beat_valid_i(dma_beat_valid_i),
        .dma_beat_i      (dma_beat_i),
        .dma_credit_o    (dma_credit_o),
        .aug_beat_valid_o(aug_beat_valid_o),
        .aug_beat_o      (aug_beat_o),
        .aug_credit_i    (aug_credit_i),
        .cov_valid_o     (cov_valid),
        .cov_ptr_o       (cov_ptr),
        .cov_take_i      (cov_take),
        .cov_done_i      (cov_done),
        .fread_valid_i   (fread_valid),
        .fread_ptr_i     (fread_ptr),
        .fread_data_o    (fread_data),
        .wfactor_i       (wfactor_q),
        .kt_valid_o      (kt_valid),
        .kt_slot_o       (kt_slot),
        .kt_occ_o        (kt_occ),
        .kt_o            (kt),
        .mac_req_valid_o (mac_req_valid[ClientWhiten]),
        .mac_req_o       (mac_req[ClientWhiten]),
        .mac_req_ready_i (mac_req_ready[ClientWhiten]),
        .mac_rsp_valid_i (mac_rsp_valid),
        .mac_rsp_i       (mac_rsp[ClientWhiten]),
        .idle_o          (stage_idle)
    );

    oyx_wht_factor u_factor (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .shape_i        (shape_i),
        .cov_valid_i    (cov_valid),
        .cov_ptr_i      (cov_ptr),
        .cov_take_o     (cov_take),
        .cov_done_o     (cov_done),
        .fread_valid_o  (fread_valid),
        .fread_ptr_o    (fread_ptr),
        .fread_data_i   (fread_data),
        .rsq_req_valid_o(rsq_req_valid_o),
        .rsq_req_o      (rsq_req_o),
        .rsq_req_ready_i(rsq_req_ready_i),
        .rsq_rsp_valid_i(rsq_rsp_valid_i),
        .rsq_rsp_i      (rsq_rsp_i),
        .mac_req_valid_o(mac_req_valid[ClientFactor]),
        .mac_req_o      (mac_req[ClientFactor]),
        .mac_req_ready_i(mac_req_ready[ClientFactor]),
        .mac_rsp_valid_i(mac_rsp_valid),
        .mac_rsp_i      (mac_rsp[ClientFactor]),
        .w_we_o         (w_we),
        .w_wmask_o      (w_wmask),
        .w_waddr_o      (w_waddr),
        .w_wdata_o      (w_wdata),
        .done_valid_o   (done_valid),
        .done_slot_o    (done_slot),
        .done_factor_o  (done_factor),
        .done_m_o       (done_m),
        .stat_valid_o   (stat_valid_o),
        .stat_o         (stat_o),
        .idle_o         (factor_idle)
    );
  end

  oyx_wht_fold u_fold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .wfactor_i         (wfactor_q),
      .wshift_i          (wshift_q),
      .wm_i              (wm_q),
      .wready_i          (wready_q),
      .filt_wr_valid_i   (filt_wr_valid_i),
      .filt_wr_i         (filt_wr_i),
      .filt_bank_done_i  (filt_bank_done_i),
      .fbuf_wr_valid_o   (fbuf_wr_valid_o),
      .fbuf_wr_o         (fbuf_wr_o),
      .bank_done_o       (bank_done_o),
      .wslot_free_valid_o(wslot_free_valid_o),
      .wslot_free_o      (wslot_free_o),
      .mac_req_valid_o   (mac_req_valid[ClientFold]),
      .mac_req_o         (mac_req[ClientFold]),
      .mac_req_ready_i   (mac_req_ready[ClientFold]),
      .mac_rsp_valid_i   (mac_rsp_valid),
      .mac_rsp_i         (mac_rsp[ClientFold]),
      .tree_valid_i      (tree_valid),
      .tree_i            (tree_rsp[ClientFold]),
      .level_o           (fold_level),
      .idle_o            (fold_idle)
  );

  oyx_wht_mac u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .req_valid_i (mac_req_valid),
      .req_i       (mac_req),
      .req_ready_o (mac_req_ready),
      .w_re_o      (w_re),
      .w_raddr_o   (w_raddr),
      .w_rdata_i   (w_rdata),
      .rsp_valid_o (mac_rsp_valid),
      .rsp_o       (mac_rsp),
      .tree_valid_o(tree_valid),
      .tree_o      (tree_rsp)
  );

  oyx_ram_1r1w #(
      .Depth (WDepth),
      .Width ($bits(wword_t)),
      .Slices(MacLanes)
  ) u_wstore (
      .clk_i  (clk_i),
      .we_i   (w_we ? w_wmask : '0),
      .waddr_i(w_waddr),
      .wdata_i(w_wdata),
      .re_i   (w_re),
      .raddr_i(w_raddr),
      .rdata_o(w_rdata)
  );

  // Record the outcome of each slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wready_q  <= '0;
      wfactor_q <= '0;
      wshift_q  <= '0;
      wm_q      <= '0;
    end else if (clear_i) begin
      wready_q  <= '0;
      wfactor_q <= '0;
      wshift_q  <= '0;
      wm_q      <= '0;
    end else begin
      if (wslot_free_valid_o) begin
        wready_q[wslot_free_o] <= 1'b0;
      end
      if (done_valid) begin
        wready_q[done_slot]  <= 1'b1;
        wfactor_q[done_slot] <= done_factor;
        wm_q[done_slot]      <= done_m;
      end
      if (kt_valid) begin
        wshift_q[kt_slot][kt_occ] <= kt;
      end
    end
  end

  assign idle_o = stage_idle && factor_idle && fold_idle;

  // Slot checks
  logic   w_read_valid;
  wslot_t w_read_slot;

  assign w_read_valid = (mac_req_valid[ClientFold] && mac_req_ready[ClientFold]) ||
      (mac_req_valid[ClientWhiten] && mac_req_ready[ClientWhiten]);
  assign w_read_slot = WideUnit ? wword_slot(w_raddr) : w_raddr[WAddrW-1-:WSlotW];

  `OYX_ASSERT_NEVER(SlotFreedWhileFree, wslot_free_valid_o && !wready_q[wslot_free_o])
  `OYX_ASSERT_NEVER(SlotFactoredWhileHeld, done_valid && wready_q[done_slot])
  `OYX_ASSERT_NEVER(SlotFreedWhileFactored,
                    wslot_free_valid_o && done_valid && (wslot_free_o == done_slot))
  `OYX_ASSERT(SlotReadAfterFactor, w_read_valid |-> wready_q[w_read_slot])
  `OYX_ASSERT(ShiftForFactoredSlot, kt_valid |-> wready_q[kt_slot])
  `OYX_ASSERT(StatWithFactor, stat_valid_o |-> done_valid)

  // W store and tree checks of the 16-lane unit
  if (WideUnit) begin : gen_wide_checks
    wslot_t w_write_slot;

    assign w_write_slot = wword_slot(w_waddr);

    `OYX_ASSERT_NEVER(WriteToFactoredSlot, w_we && wready_q[w_write_slot])
    `OYX_ASSERT_NEVER(WriteWithoutLanes, w_we && (w_wmask == '0))
    `OYX_ASSERT_NEVER(ReadOfWordInWrite, w_re && w_we && (w_raddr == w_waddr))
    `OYX_ASSERT_NEVER(WordPastStore,
                      (w_we && (32'(w_waddr) >= WDepth)) || (w_re && (32'(w_raddr) >= WDepth)))
    `OYX_ASSERT_NEVER(TreeSumsForWhitening,
                      tree_valid && (tree_rsp[ClientFold].client == 2'(ClientWhiten)))
  end

endmodule
