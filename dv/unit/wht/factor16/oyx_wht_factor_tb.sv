// Factor context pair testbench top

module oyx_wht_factor_tb
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Staging ring, written by the harness
    input logic                               ring_we_i,
    input logic   [$clog2(WhtStageBeats)-1:0] ring_addr_i,
    input slot_t                              ring_slot_i,
    input logic                               ring_w_valid_i,
    input wslot_t                             ring_w_idx_i,
    input logic                               ring_killed_i,
    input beat_t                              ring_data_i,

    // Covariance items offered to the factor, in ring order
    input  logic                             item_push_i,
    input  logic [$clog2(WhtStageBeats)-1:0] item_ptr_i,
    output logic [                      2:0] item_level_o,

    input logic [NumSlots-1:0][DimW-1:0] shape_m_i,

    // Other clients of the MAC array and of the RSQRT unit
    input logic fold_busy_i,
    input logic rsq_busy_i,

    // Outcome
    output logic                 done_valid_o,
    output wslot_t               done_slot_o,
    output logic   [        1:0] done_mode_o,
    output logic   [     EW-1:0] done_e_o,
    output logic   [    WaW-1:0] done_wa_o,
    output logic   [IrcDimW-1:0] done_m_o,
    output logic                 stat_valid_o,
    output slot_t                stat_slot_o,
    output logic                 stat_floored_o,
    output logic                 stat_diag_o,
    output logic                 cov_done_o,
    output logic                 idle_o,
    output logic                 factor_issue_o,
    output logic                 w_write_o,
    output wslot_t               w_write_slot_o,
    output logic                 tree_issue_o,

    // W store as written
    input  logic   [WAddrW-1:0] peek_addr_i,
    output wword_t              peek_data_o
);

  localparam int unsigned PtrW = $clog2(WhtStageBeats);

  // Ring with a registered read
  rd_beat_t ring_q[WhtStageBeats];
  rd_beat_t fread_data_q;
  logic fread_valid;
  logic [PtrW-1:0] fread_ptr;

  always_ff @(posedge clk_i) begin
    if (ring_we_i) begin
      ring_q[ring_addr_i].slot <= ring_slot_i;
      ring_q[ring_addr_i].is_noise <= 1'b0;
      ring_q[ring_addr_i].is_cov <= 1'b1;
      ring_q[ring_addr_i].w.valid <= ring_w_valid_i;
      ring_q[ring_addr_i].w.idx <= ring_w_idx_i;
      ring_q[ring_addr_i].last <= 1'b0;
      ring_q[ring_addr_i].killed <= ring_killed_i;
      ring_q[ring_addr_i].data <= ring_data_i;
    end
    if (fread_valid) begin
      fread_data_q <= ring_q[fread_ptr];
    end
  end

  // Items waiting for a context
  logic [3:0][PtrW-1:0] item_q;
  logic [2:0] level_q;
  logic cov_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (clear_i) begin
      level_q <= '0;
    end else begin
      if (cov_take) begin
        for (int i = 0; i < 3; i++) begin
          item_q[i] <= item_q[i+1];
        end
      end
      if (item_push_i) begin
        item_q[level_q-3'(cov_take)] <= item_ptr_i;
      end
      level_q <= level_q + 3'(item_push_i) - 3'(cov_take);
    end
  end

  assign item_level_o = level_q;

  job_shape_t [NumSlots-1:0] shape;

  always_comb begin
    shape = '0;
    for (int s = 0; s < NumSlots; s++) begin
      shape[s].m   = shape_m_i[s];
      shape[s].irc = 1'b1;
    end
  end

  // Factor
  logic rsq_valid;
  rsq_req_t rsq_req;
  logic [RsqClients-1:0] rsq_ready;
  logic rsq_rsp_valid;
  rsq_rsp_t rsq_rsp;
  logic [MacClients-1:0] mac_valid;
  mac_req_t [MacClients-1:0] mac_req;
  logic [MacClients-1:0] mac_ready;
  logic mac_rsp_valid;
  mac_rsp_t [MacClients-1:0] mac_rsp;
  logic tree_valid;
  tree_rsp_t [MacClients-1:0] tree_rsp;
  logic w_re;
  logic [WAddrW-1:0] w_raddr;
  wword_t w_rdata;
  logic w_we;
  logic [MacLanes-1:0] w_wmask;
  logic [WAddrW-1:0] w_waddr;
  wword_t w_wdata;
  wfactor_t done_factor;
  wht_stat_t stat;

  oyx_wht_factor_pair u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .shape_i        (shape),
      .cov_valid_i    (level_q != '0),
      .cov_ptr_i      (item_q[0]),
      .cov_take_o     (cov_take),
      .cov_done_o     (cov_done_o),
      .fread_valid_o  (fread_valid),
      .fread_ptr_o    (fread_ptr),
      .fread_data_i   (fread_data_q),
      .rsq_req_valid_o(rsq_valid),
      .rsq_req_o      (rsq_req),
      .rsq_req_ready_i(rsq_ready[RsqClientWht]),
      .rsq_rsp_valid_i(rsq_rsp_valid),
      .rsq_rsp_i      (rsq_rsp),
      .mac_req_valid_o(mac_valid[ClientFactor]),
      .mac_req_o      (mac_req[ClientFactor]),
      .mac_req_ready_i(mac_ready[ClientFactor]),
      .mac_rsp_valid_i(mac_rsp_valid),
      .mac_rsp_i      (mac_rsp[ClientFactor]),
      .tree_valid_i   (tree_valid),
      .tree_rsp_i     (tree_rsp[ClientFactor]),
      .w_we_o         (w_we),
      .w_wmask_o      (w_wmask),
      .w_waddr_o      (w_waddr),
      .w_wdata_o      (w_wdata),
      .done_valid_o   (done_valid_o),
      .done_slot_o    (done_slot_o),
      .done_factor_o  (done_factor),
      .done_m_o       (done_m_o),
      .stat_valid_o   (stat_valid_o),
      .stat_o         (stat),
      .idle_o         (idle_o)
  );

  assign done_mode_o = done_factor.mode;
  assign done_e_o = done_factor.e;
  assign done_wa_o = done_factor.wa;
  assign stat_slot_o = stat.slot;
  assign stat_floored_o = stat.floored;
  assign stat_diag_o = stat.diag;

  // The fold takes the array when asked, with an empty issue
  always_comb begin
    mac_valid[ClientFold] = fold_busy_i;
    mac_req[ClientFold] = '0;
    mac_req[ClientFold].first = 1'b1;
    mac_req[ClientFold].last = 1'b1;
    mac_valid[ClientWhiten] = 1'b0;
    mac_req[ClientWhiten] = '0;
  end

  oyx_wht_mac u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .req_valid_i (mac_valid),
      .req_i       (mac_req),
      .req_ready_o (mac_ready),
      .w_re_o      (w_re),
      .w_raddr_o   (w_raddr),
      .w_rdata_i   (w_rdata),
      .rsp_valid_o (mac_rsp_valid),
      .rsp_o       (mac_rsp),
      .tree_valid_o(tree_valid),
      .tree_o      (tree_rsp)
  );

  assign factor_issue_o = mac_valid[ClientFactor] && mac_ready[ClientFactor];
  assign w_write_o = w_we;
  assign w_write_slot_o = wslot_t'(w_waddr / WAddrW'(WWordsPerSlot));
  assign w_write_o = w_we;
  assign w_write_slot_o = wslot_t'(w_waddr / WAddrW'(WWordsPerSlot));
  assign tree_issue_o = factor_issue_o && mac_req[ClientFactor].tree;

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

  // Copy of the W store for the harness
  wword_t shadow_q[WDepth];

  always_ff @(posedge clk_i) begin
    if (w_we) begin
      for (int l = 0; l < MacLanes; l++) begin
        if (w_wmask[l]) begin
          shadow_q[w_waddr][l] <= w_wdata[l];
        end
      end
    end
  end

  assign peek_data_o = shadow_q[peek_addr_i];

  // RSQRT shared with a busy neighbour
  logic [RsqClients-1:0] rsq_valid_all;
  rsq_req_t [RsqClients-1:0] rsq_req_all;

  always_comb begin
    rsq_valid_all = '0;
    rsq_req_all = '0;
    rsq_valid_all[RsqClientWht] = rsq_valid;
    rsq_req_all[RsqClientWht] = rsq_req;
    rsq_valid_all[RsqClientQrd] = rsq_busy_i;
    rsq_req_all[RsqClientQrd].x = RsqW'(1 << 23);
  end

  oyx_rsqrt u_rsqrt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .req_valid_i(rsq_valid_all),
      .req_i      (rsq_req_all),
      .req_ready_o(rsq_ready),
      .rsp_valid_o(rsq_rsp_valid),
      .rsp_o      (rsq_rsp)
  );

endmodule
