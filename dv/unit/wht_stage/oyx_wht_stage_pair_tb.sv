// Paired-row whitening testbench top

`include "oyx_assert.svh"

module oyx_wht_stage_pair_tb
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
#(
    // Run the issues through oyx_wht_mac and a W store macro instead of the stand-in
    parameter bit RealArray = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    // Shape and mode of each job slot
    input  logic [NumSlots-1:0][DimW-1:0] shape_m_i,
    input  logic [NumSlots-1:0][DimW-1:0] shape_n_i,
    input  logic [NumSlots-1:0]           shape_irc_i,
    // DMA beats
    input  logic                          dma_valid_i,
    input  logic [   SlotW-1:0]           dma_slot_i,
    input  logic                          dma_is_noise_i,
    input  logic                          dma_is_cov_i,
    input  logic                          dma_w_valid_i,
    input  logic [  WSlotW-1:0]           dma_w_idx_i,
    input  logic                          dma_last_i,
    input  logic                          dma_killed_i,
    input  logic [AxiDataW-1:0]           dma_data_i,
    output logic [         5:0]           dma_credit_o,
    // Beats to aug
    output logic                          aug_valid_o,
    output logic [   SlotW-1:0]           aug_slot_o,
    output logic                          aug_is_noise_o,
    output logic                          aug_is_cov_o,
    output logic                          aug_w_valid_o,
    output logic [  WSlotW-1:0]           aug_w_idx_o,
    output logic                          aug_last_o,
    output logic                          aug_killed_o,
    output logic [AxiDataW-1:0]           aug_data_o,
    input  logic [         5:0]           aug_credit_i,
    // Factor stand-in
    output logic                          cov_valid_o,
    input  logic                          cov_take_i,
    input  logic                          cov_done_i,
    input  logic                          fread_valid_i,
    input  logic [         7:0]           fread_ptr_i,
    // W store and factor outcome writes
    input  logic                          w_we_i,
    input  logic [  WAddrW-1:0]           w_addr_i,
    input  logic [   LaneW-1:0]           w_lane_i,
    input  logic [     WxW-1:0]           w_re_i,
    input  logic [     WxW-1:0]           w_im_i,
    input  logic                          wf_we_i,
    input  logic [  WSlotW-1:0]           wf_slot_i,
    input  logic [         1:0]           wf_mode_i,
    input  logic [      EW-1:0]           wf_e_i,
    input  logic [     WaW-1:0]           wf_wa_i,
    // Array stand-in
    input  logic                          mac_ready_en_i,
    output logic [        31:0]           issues_o,
    output logic                          kt_valid_o,
    output logic [  WSlotW-1:0]           kt_slot_o,
    output logic                          kt_occ_o,
    output logic [      KW-1:0]           kt_o,
    output logic                          idle_o
);

  localparam int unsigned PtrW = $clog2(WhtStageBeats);

  job_shape_t [NumSlots-1:0] shape;

  always_comb begin
    shape = '0;
    for (int s = 0; s < NumSlots; s++) begin
      shape[s].m   = shape_m_i[s];
      shape[s].n   = shape_n_i[s];
      shape[s].irc = shape_irc_i[s];
    end
  end

  rd_beat_t dma_beat;
  rd_beat_t aug_beat;

  always_comb begin
    dma_beat = '0;
    dma_beat.slot = dma_slot_i;
    dma_beat.is_noise = dma_is_noise_i;
    dma_beat.is_cov = dma_is_cov_i;
    dma_beat.w.valid = dma_w_valid_i;
    dma_beat.w.idx = dma_w_idx_i;
    dma_beat.last = dma_last_i;
    dma_beat.killed = dma_killed_i;
    dma_beat.data = dma_data_i;
  end

  assign aug_slot_o = aug_beat.slot;
  assign aug_is_noise_o = aug_beat.is_noise;
  assign aug_is_cov_o = aug_beat.is_cov;
  assign aug_w_valid_o = aug_beat.w.valid;
  assign aug_w_idx_o = aug_beat.w.idx;
  assign aug_last_o = aug_beat.last;
  assign aug_killed_o = aug_beat.killed;
  assign aug_data_o = aug_beat.data;

  // Factor outcome of each W slot
  wfactor_t [NumWSlots-1:0] wfactor_q;

  always_ff @(posedge clk_i) begin
    if (wf_we_i) begin
      wfactor_q[wf_slot_i].mode <= wmode_e'(wf_mode_i);
      wfactor_q[wf_slot_i].e <= wf_e_i;
      wfactor_q[wf_slot_i].wa <= wf_wa_i;
    end
  end

  // W store
  wword_t wstore_q[WDepth];

  always_ff @(posedge clk_i) begin
    if (w_we_i) begin
      wstore_q[w_addr_i][w_lane_i].re <= w_re_i;
      wstore_q[w_addr_i][w_lane_i].im <= w_im_i;
    end
  end

  logic                mac_req_valid;
  mac_req_t            mac_req;
  logic                mac_req_ready;
  logic                mac_rsp_valid;
  mac_rsp_t            mac_rsp;
  logic     [PtrW-1:0] cov_ptr;
  rd_beat_t            fread_data;
  wslot_t              kt_slot;
  logic                kt_occ;

  oyx_wht_stage_pair u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .shape_i         (shape),
      .dma_beat_valid_i(dma_valid_i),
      .dma_beat_i      (dma_beat),
      .dma_credit_o    (dma_credit_o),
      .aug_beat_valid_o(aug_valid_o),
      .aug_beat_o      (aug_beat),
      .aug_credit_i    (aug_credit_i),
      .cov_valid_o     (cov_valid_o),
      .cov_ptr_o       (cov_ptr),
      .cov_take_i      (cov_take_i),
      .cov_done_i      (cov_done_i),
      .fread_valid_i   (fread_valid_i),
      .fread_ptr_i     (PtrW'(fread_ptr_i % WhtStageBeats)),
      .fread_data_o    (fread_data),
      .wfactor_i       (wfactor_q),
      .kt_valid_o      (kt_valid_o),
      .kt_slot_o       (kt_slot_o),
      .kt_occ_o        (kt_occ_o),
      .kt_o            (kt_o),
      .mac_req_valid_o (mac_req_valid),
      .mac_req_o       (mac_req),
      .mac_req_ready_i (mac_req_ready),
      .mac_rsp_valid_i (mac_rsp_valid),
      .mac_rsp_i       (mac_rsp),
      .idle_o          (idle_o)
  );

  // Array stand-in: exact per-lane sums of the whitening client, MacLatency cycles after
  // the grant of the last issue, with grants withheld at random
  localparam int unsigned Delay = MacLatency;

  logic [31:0] issues_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issues_q <= '0;
    end else if (mac_req_valid && mac_req_ready) begin
      issues_q <= issues_q + 1;
    end
  end

  assign issues_o = issues_q;

  if (!RealArray) begin : gen_stand_in
    logic signed [63:0] acc_re[MacLanes];
    logic signed [63:0] acc_im[MacLanes];
    logic [Delay-1:0] pipe_valid_q;
    mac_rsp_t pipe_q[Delay];

    assign mac_req_ready = mac_req_valid && mac_ready_en_i && !clear_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_valid_q <= '0;
      end else begin
        pipe_valid_q <= {pipe_valid_q[Delay-2:0], 1'b0};
        if (mac_req_ready && mac_req.last) begin
          pipe_valid_q[0] <= 1'b1;
        end
        if (clear_i) begin
          pipe_valid_q <= '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int d = 1; d < Delay; d++) begin
        pipe_q[d] <= pipe_q[d-1];
      end
      if (mac_req_ready) begin
        for (int l = 0; l < MacLanes; l++) begin
          logic signed [63:0] c_re;
          logic signed [63:0] c_im;
          logic signed [63:0] x_re;
          logic signed [63:0] x_im;
          logic signed [63:0] s_re;
          logic signed [63:0] s_im;
          wx_t c;
          c = wstore_q[mac_req.waddr][(l < MacLanes / 2) ? mac_req.coef_lane : mac_req.coef_lane2];
          c_re = mac_req.lanes[l] ? 64'(c.re) : 64'sd0;
          c_im = mac_req.lanes[l] ? 64'(c.im) : 64'sd0;
          x_re = 64'(mac_req.sample[l].re);
          x_im = 64'(mac_req.sample[l].im);
          s_re = (mac_req.first ? 64'sd0 : acc_re[l]) + c_re * x_re - c_im * x_im;
          s_im = (mac_req.first ? 64'sd0 : acc_im[l]) + c_re * x_im + c_im * x_re;
          acc_re[l] <= s_re;
          acc_im[l] <= s_im;
          pipe_q[0].lane_sums[l].re <= AccW'(s_re);
          pipe_q[0].lane_sums[l].im <= AccW'(s_im);
        end
        pipe_q[0].client <= $bits(pipe_q[0].client)'(ClientWhiten);
      end
    end

    assign mac_rsp_valid = pipe_valid_q[Delay-1];
    assign mac_rsp = pipe_q[Delay-1];

  end else begin : gen_array
    // The fold and factor ports issue empty operations at random, so the whitening
    // waits behind them as it does in the unit
    logic     [MacClients-1:0] req_valid;
    mac_req_t [MacClients-1:0] req;
    logic     [MacClients-1:0] req_ready;
    mac_rsp_t [MacClients-1:0] rsp;
    logic                      w_re;
    logic     [    WAddrW-1:0] w_raddr;
    wword_t                    w_rdata;
    logic                      tree_valid;
    tree_rsp_t [MacClients-1:0] tree;
    logic                      other_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        other_q <= 1'b0;
      end else begin
        other_q <= !mac_ready_en_i;
      end
    end

    always_comb begin
      req_valid = '0;
      req = '0;
      req_valid[ClientFactor] = !mac_ready_en_i;
      req[ClientFactor].coef_src = COEF_IMM;
      req[ClientFactor].first = 1'b1;
      req[ClientFactor].last = other_q;
      req_valid[ClientWhiten] = mac_req_valid;
      req[ClientWhiten] = mac_req;
    end

    assign mac_req_ready = req_ready[ClientWhiten];

    oyx_wht_mac u_mac (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .req_valid_i (req_valid),
        .req_i       (req),
        .req_ready_o (req_ready),
        .w_re_o      (w_re),
        .w_raddr_o   (w_raddr),
        .w_rdata_i   (w_rdata),
        .rsp_valid_o (mac_rsp_valid),
        .rsp_o       (rsp),
        .tree_valid_o(tree_valid),
        .tree_o      (tree)
    );

    always_ff @(posedge clk_i) begin
      if (w_re) begin
        w_rdata <= wstore_q[w_raddr];
      end
    end

    assign mac_rsp = rsp[ClientWhiten];

    logic unused_array;
    assign unused_array = ^{tree_valid, tree};
  end

  `OYX_ASSERT_NEVER(PairCoefficientSource, mac_req_valid && (mac_req.coef_src != COEF_PAIR))
  `OYX_ASSERT_NEVER(PerLaneIssue, mac_req_valid && mac_req.tree)
  `OYX_ASSERT_NEVER(WordBeyondStore, mac_req_valid && (32'(mac_req.waddr) >= WDepth))

  logic unused;
  assign unused = ^{cov_ptr, fread_data};

endmodule
