// Cover points of the 16-antenna build

// Lane cycles that carry one row in a two-row pass
module oyx_cover_rx16_qrd
  import oyx_qr_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_ctl_t ctl1
    /* verilator lint_on UNUSEDSIGNAL */
);

  rx16_qrd_p1_one_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl1.op == LANE_P1 && !ctl1.odd);
  rx16_qrd_p2_one_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl1.op == LANE_P2 && !ctl1.odd);
  rx16_qrd_stream_one_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl1.op == LANE_STREAM && !ctl1.odd);

endmodule

// IQ bursts of two-beat REs cut at a 4 KB boundary
module oyx_cover_rx16_dma
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 grant,
    input logic                 split,
    input logic [CmdBeatsW-1:0] beats,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  PageBeatW:0] page_left
    /* verilator lint_on UNUSEDSIGNAL */
);

  // An IQ command is one symbol of a PRB, so 24 beats means two beats per RE
  localparam int unsigned WideItemBeats = 2 * RePerPrb;

  logic wide_cut;

  assign wide_cut = grant && split && 32'(beats) == WideItemBeats;

  rx16_iq_split_inside_re :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wide_cut && page_left[0]);
  rx16_iq_split_between_res :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wide_cut && !page_left[0]);

endmodule

// Lanes used by the last lane cycle of a mixed filter row
module oyx_cover_rx16_interp
  import oyx_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            fetch_go,
    input logic            fill_mix,
    input logic [DimW-1:0] fetch_m,
    input logic            lane_go,
    input logic            slice_last
);

  localparam int unsigned LaneW = $clog2(InterpLanes);

  // Keep M and the mode of the layer pair held for the lanes
  logic mix_q;
  logic [DimW-1:0] m_q;
  logic [LaneW:0] lanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_q <= 1'b0;
      m_q   <= '0;
    end else if (fetch_go) begin
      mix_q <= fill_mix;
      m_q   <= fetch_m;
    end
  end

  assign lanes = (LaneW + 1)'(LaneW'(m_q - 1'b1)) + 1'b1;

  rx16_interp_lanes_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lane_go && slice_last && mix_q && lanes == (LaneW + 1)'(1));
  rx16_interp_lanes_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lane_go && slice_last && mix_q && lanes == (LaneW + 1)'(2));
  rx16_interp_lanes_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lane_go && slice_last && mix_q && lanes == (LaneW + 1)'(3));
  rx16_interp_lanes_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lane_go && slice_last && mix_q && lanes == (LaneW + 1)'(4));

endmodule

// Consecutive QR pairs of two jobs, the first 16 x 8 and the second 1 x 1
module oyx_cover_rx16_shape
  import oyx_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_n,
    input logic                      pair_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input pair_cmd_t                 pair,
    input job_shape_t [NumSlots-1:0] shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      pair_ready
);

  logic take;
  job_shape_t taken;
  logic last_valid_q;
  slot_t last_slot_q;
  logic last_wide_q;

  assign take  = pair_valid && pair_ready && !pair.killed;
  assign taken = shape[pair.slot];

  // Remember the slot and shape of the last pair taken
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= '0;
      last_wide_q  <= 1'b0;
    end else if (take) begin
      last_valid_q <= 1'b1;
      last_slot_q  <= pair.slot;
      last_wide_q  <= 32'(taken.m) == MaxM && 32'(taken.n) == MaxN;
    end
  end

  rx16_shape_16x8_to_1x1 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  take && last_valid_q && last_wide_q && pair.slot != last_slot_q &&
                  taken.m == DimW'(1) && taken.n == DimW'(1));

endmodule

// The watched signals exist only at MaxM = 16, so these are bound in that build alone
`ifdef OYX_RX16

bind oyx_qrd_seq oyx_cover_rx16_qrd u_cover_rx16_qrd (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ctl1  (ctl1_o)
);

bind oyx_dma_rd oyx_cover_rx16_dma u_cover_rx16_dma (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .grant    (grant[oyx_dma_pkg::StreamIq]),
    .split    (split[oyx_dma_pkg::StreamIq]),
    .beats    (head[oyx_dma_pkg::StreamIq].beats),
    .page_left(page_left[oyx_dma_pkg::StreamIq])
);

bind oyx_eq_interp oyx_cover_rx16_interp u_cover_rx16_interp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fetch_go  (fetch_go),
    .fill_mix  (fill_mix),
    .fetch_m   (shape_i[st_pair_q.pair.slot].m),
    .lane_go   (lane_go),
    .slice_last(slice_last)
);

bind oyx_top oyx_cover_rx16_shape u_cover_rx16_shape (
    .clk_i     (clk_i),
    .rst_n     (rst_n),
    .pair_valid(pair_valid),
    .pair      (pair),
    .shape     (shape),
    .pair_ready(pair_ready)
);

`endif
