// Whitening unit testbench top

module oyx_wht_tb
  import oyx_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    // Shape and mode of each job slot
    input  logic [ NumSlots-1:0][DimW-1:0] shape_m_i,
    input  logic [ NumSlots-1:0][DimW-1:0] shape_n_i,
    input  logic [ NumSlots-1:0][DimW-1:0] shape_qm_i,
    input  logic [ NumSlots-1:0]           shape_two_occ_i,
    input  logic [ NumSlots-1:0]           shape_irc_i,
    // DMA beats
    input  logic                           dma_valid_i,
    input  logic [    SlotW-1:0]           dma_slot_i,
    input  logic                           dma_is_noise_i,
    input  logic                           dma_is_cov_i,
    input  logic                           dma_w_valid_i,
    input  logic [   WSlotW-1:0]           dma_w_idx_i,
    input  logic                           dma_last_i,
    input  logic                           dma_killed_i,
    input  logic [ AxiDataW-1:0]           dma_data_i,
    output logic [          5:0]           dma_credit_o,
    // Beats to aug
    output logic                           aug_valid_o,
    output logic [    SlotW-1:0]           aug_slot_o,
    output logic                           aug_is_noise_o,
    output logic                           aug_is_cov_o,
    output logic                           aug_w_valid_o,
    output logic [   WSlotW-1:0]           aug_w_idx_o,
    output logic                           aug_last_o,
    output logic                           aug_killed_o,
    output logic [ AxiDataW-1:0]           aug_data_o,
    input  logic [          5:0]           aug_credit_i,
    // Reciprocal square roots
    output logic                           rsq_req_valid_o,
    output logic                           rsq_req_op_o,
    output logic [    SlotW-1:0]           rsq_req_slot_o,
    output logic [  RsqTagW-1:0]           rsq_req_tag_o,
    output logic [     RsqW-1:0]           rsq_req_x_o,
    input  logic                           rsq_req_ready_i,
    input  logic                           rsq_rsp_valid_i,
    input  logic [          1:0]           rsq_rsp_client_i,
    input  logic [    SlotW-1:0]           rsq_rsp_slot_i,
    input  logic [  RsqTagW-1:0]           rsq_rsp_tag_i,
    input  logic [     RsqW-1:0]           rsq_rsp_y_i,
    // Filter rows from filt
    input  logic                           filt_valid_i,
    input  logic                           filt_bank_i,
    input  logic                           filt_task_idx_i,
    input  logic [     DimW-2:0]           filt_layer_i,
    input  logic [MaxM*2*GW-1:0]           filt_row_i,
    input  logic [     ExpW-1:0]           filt_exp_i,
    input  logic [  WeightW-1:0]           filt_weight_i,
    input  logic [  ReportW-1:0]           filt_report_i,
    input  logic                           filt_singular_i,
    input  logic                           filt_floored_i,
    input  logic                           filt_w_valid_i,
    input  logic [   WSlotW-1:0]           filt_w_idx_i,
    input  logic                           filt_occ_i,
    input  logic                           filt_w_last_i,
    input  logic                           filt_killed_i,
    input  logic                           filt_bank_done_i,
    // Filter rows to the filter store
    output logic                           fbuf_valid_o,
    output logic                           fbuf_bank_o,
    output logic                           fbuf_task_idx_o,
    output logic [     DimW-2:0]           fbuf_layer_o,
    output logic [MaxM*2*GW-1:0]           fbuf_row_o,
    output logic [     ExpW-1:0]           fbuf_exp_o,
    output logic [  WeightW-1:0]           fbuf_weight_o,
    output logic [  ReportW-1:0]           fbuf_report_o,
    output logic                           fbuf_singular_o,
    output logic                           fbuf_floored_o,
    output logic                           fbuf_w_valid_o,
    output logic [   WSlotW-1:0]           fbuf_w_idx_o,
    output logic                           fbuf_occ_o,
    output logic                           fbuf_w_last_o,
    output logic                           fbuf_killed_o,
    output logic                           bank_done_o,
    // W slots and statistics
    output logic                           wslot_free_valid_o,
    output logic [   WSlotW-1:0]           wslot_free_o,
    output logic                           stat_valid_o,
    output logic [    SlotW-1:0]           stat_slot_o,
    output logic                           stat_floored_o,
    output logic                           stat_diag_o,
    output logic                           idle_o,
    // MAC grants of the fold, factor and whitening
    output logic [          2:0]           mac_grant_o
);

  job_shape_t [NumSlots-1:0] shape;
  rd_beat_t dma_beat;
  rd_beat_t aug_beat;
  rsq_req_t rsq_req;
  rsq_rsp_t rsq_rsp;
  fbuf_wr_t filt_wr;
  fbuf_wr_t fbuf_wr;
  wht_stat_t stat;

  // Shapes
  always_comb begin
    shape = '0;
    for (int s = 0; s < NumSlots; s++) begin
      shape[s].m       = shape_m_i[s];
      shape[s].n       = shape_n_i[s];
      shape[s].qm      = shape_qm_i[s];
      shape[s].s       = SymW'(1);
      shape[s].two_occ = shape_two_occ_i[s];
      shape[s].irc     = shape_irc_i[s];
    end
  end

  // Inputs
  always_comb begin
    dma_beat            = '0;
    dma_beat.slot       = dma_slot_i;
    dma_beat.is_noise   = dma_is_noise_i;
    dma_beat.is_cov     = dma_is_cov_i;
    dma_beat.w.valid    = dma_w_valid_i;
    dma_beat.w.idx      = dma_w_idx_i;
    dma_beat.last       = dma_last_i;
    dma_beat.killed     = dma_killed_i;
    dma_beat.data       = dma_data_i;

    rsq_rsp             = '0;
    rsq_rsp.client      = rsq_rsp_client_i;
    rsq_rsp.slot        = rsq_rsp_slot_i;
    rsq_rsp.tag         = rsq_rsp_tag_i;
    rsq_rsp.y           = rsq_rsp_y_i;

    filt_wr             = '0;
    filt_wr.bank        = filt_bank_i;
    filt_wr.task_idx    = filt_task_idx_i;
    filt_wr.layer       = filt_layer_i;
    filt_wr.row         = filt_row_i;
    filt_wr.info.exp    = filt_exp_i;
    filt_wr.info.weight = filt_weight_i;
    filt_wr.info.report = filt_report_i;
    filt_wr.singular    = filt_singular_i;
    filt_wr.floored     = filt_floored_i;
    filt_wr.w.valid     = filt_w_valid_i;
    filt_wr.w.idx       = filt_w_idx_i;
    filt_wr.occ         = filt_occ_i;
    filt_wr.w_last      = filt_w_last_i;
    filt_wr.killed      = filt_killed_i;
  end

  // Outputs
  assign aug_slot_o      = aug_beat.slot;
  assign aug_is_noise_o  = aug_beat.is_noise;
  assign aug_is_cov_o    = aug_beat.is_cov;
  assign aug_w_valid_o   = aug_beat.w.valid;
  assign aug_w_idx_o     = aug_beat.w.idx;
  assign aug_last_o      = aug_beat.last;
  assign aug_killed_o    = aug_beat.killed;
  assign aug_data_o      = aug_beat.data;

  assign rsq_req_op_o    = rsq_req.op;
  assign rsq_req_slot_o  = rsq_req.slot;
  assign rsq_req_tag_o   = rsq_req.tag;
  assign rsq_req_x_o     = rsq_req.x;

  assign fbuf_bank_o     = fbuf_wr.bank;
  assign fbuf_task_idx_o = fbuf_wr.task_idx;
  assign fbuf_layer_o    = fbuf_wr.layer;
  assign fbuf_row_o      = fbuf_wr.row;
  assign fbuf_exp_o      = fbuf_wr.info.exp;
  assign fbuf_weight_o   = fbuf_wr.info.weight;
  assign fbuf_report_o   = fbuf_wr.info.report;
  assign fbuf_singular_o = fbuf_wr.singular;
  assign fbuf_floored_o  = fbuf_wr.floored;
  assign fbuf_w_valid_o  = fbuf_wr.w.valid;
  assign fbuf_w_idx_o    = fbuf_wr.w.idx;
  assign fbuf_occ_o      = fbuf_wr.occ;
  assign fbuf_w_last_o   = fbuf_wr.w_last;
  assign fbuf_killed_o   = fbuf_wr.killed;

  assign stat_slot_o     = stat.slot;
  assign stat_floored_o  = stat.floored;
  assign stat_diag_o     = stat.diag;

  assign mac_grant_o = u_wht.mac_req_valid & u_wht.mac_req_ready;

  oyx_wht u_wht (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .shape_i           (shape),
      .dma_beat_valid_i  (dma_valid_i),
      .dma_beat_i        (dma_beat),
      .dma_credit_o      (dma_credit_o),
      .aug_beat_valid_o  (aug_valid_o),
      .aug_beat_o        (aug_beat),
      .aug_credit_i      (aug_credit_i),
      .rsq_req_valid_o   (rsq_req_valid_o),
      .rsq_req_o         (rsq_req),
      .rsq_req_ready_i   (rsq_req_ready_i),
      .rsq_rsp_valid_i   (rsq_rsp_valid_i),
      .rsq_rsp_i         (rsq_rsp),
      .filt_wr_valid_i   (filt_valid_i),
      .filt_wr_i         (filt_wr),
      .filt_bank_done_i  (filt_bank_done_i),
      .fbuf_wr_valid_o   (fbuf_valid_o),
      .fbuf_wr_o         (fbuf_wr),
      .bank_done_o       (bank_done_o),
      .wslot_free_valid_o(wslot_free_valid_o),
      .wslot_free_o      (wslot_free_o),
      .stat_valid_o      (stat_valid_o),
      .stat_o            (stat),
      .idle_o            (idle_o)
  );

endmodule
