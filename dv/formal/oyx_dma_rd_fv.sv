// DMA read counters proof harness

module oyx_dma_rd_fv
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  hn_cmd_valid_i,
    input rd_cmd_t               hn_cmd_i,
    input logic                  iq_cmd_valid_i,
    input rd_cmd_t               iq_cmd_i,
    input logic [CreditRetW-1:0] hn_credit_i,
    input logic [CreditRetW-1:0] iq_credit_i,
    input logic                  m_axi_arready_i,
    input logic [    AxiIdW-1:0] m_axi_rid_i,
    input beat_t                 m_axi_rdata_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rvalid_i
);

  localparam int unsigned CountW = 10;
  localparam int unsigned PendingW = 5;
  localparam logic [CountW-1:0] HnCap = CountW'(HnStageBeats);
  localparam logic [CountW-1:0] IqCap = CountW'(IqBufBeats);

  logic                          hn_cmd_ready;
  logic                          iq_cmd_ready;
  logic                          hn_beat_valid;
  rd_beat_t                      hn_beat;
  logic                          iq_beat_valid;
  rd_beat_t                      iq_beat;
  logic       [  NumSlots-1:0]   slot_busy;
  logic                          rd_err_valid;
  slot_t                         rd_err_slot;
  addr_t                         rd_err_addr;
  logic       [    AxiIdW-1:0]   m_axi_arid;
  addr_t                         m_axi_araddr;
  logic       [   AxiLenW-1:0]   m_axi_arlen;
  logic                          m_axi_arvalid;
  logic                          m_axi_rready;

  oyx_dma_rd dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .hn_cmd_valid_i (hn_cmd_valid_i),
      .hn_cmd_i       (hn_cmd_i),
      .hn_cmd_ready_o (hn_cmd_ready),
      .iq_cmd_valid_i (iq_cmd_valid_i),
      .iq_cmd_i       (iq_cmd_i),
      .iq_cmd_ready_o (iq_cmd_ready),
      .hn_beat_valid_o(hn_beat_valid),
      .hn_beat_o      (hn_beat),
      .hn_credit_i    (hn_credit_i),
      .iq_beat_valid_o(iq_beat_valid),
      .iq_beat_o      (iq_beat),
      .iq_credit_i    (iq_credit_i),
      .slot_busy_o    (slot_busy),
      .rd_err_valid_o (rd_err_valid),
      .rd_err_slot_o  (rd_err_slot),
      .rd_err_addr_o  (rd_err_addr),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Observe handshakes
  logic                ar_fire;
  logic                r_fire;
  logic                r_iq;
  logic                r_end;
  logic                idle;
  logic [RdOutW-1:0]   out_count;

  assign ar_fire = m_axi_arvalid && m_axi_arready_i;
  assign r_fire = m_axi_rvalid_i && m_axi_rready;
  assign r_iq = (m_axi_rid_i == ArIdIq);
  assign r_end = dut.r_burst_end;
  assign idle = (slot_busy == '0);
  assign out_count = dut.out_q;

  // Count bursts accepted on AR per ID, beats reserved and not yet delivered, and beats held by
  // the consumer
  logic [PendingW-1:0] hn_bus_q;
  logic [PendingW-1:0] iq_bus_q;
  logic [  CountW-1:0] hn_reserved_q;
  logic [  CountW-1:0] iq_reserved_q;
  logic [  CountW-1:0] hn_held_q;
  logic [  CountW-1:0] iq_held_q;
  logic [  CountW-1:0] hn_granted;
  logic [  CountW-1:0] iq_granted;

  assign hn_granted = dut.grant[StreamHn] ? CountW'(dut.burst_beats[StreamHn]) : '0;
  assign iq_granted = dut.grant[StreamIq] ? CountW'(dut.burst_beats[StreamIq]) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      hn_bus_q      <= '0;
      iq_bus_q      <= '0;
      hn_reserved_q <= '0;
      iq_reserved_q <= '0;
      hn_held_q     <= '0;
      iq_held_q     <= '0;
    end else begin
      hn_bus_q <= hn_bus_q + PendingW'(ar_fire && (m_axi_arid == ArIdHn)) -
          PendingW'(r_fire && r_end && !r_iq);
      iq_bus_q <= iq_bus_q + PendingW'(ar_fire && (m_axi_arid == ArIdIq)) -
          PendingW'(r_fire && r_end && r_iq);
      hn_reserved_q <= hn_reserved_q + hn_granted - CountW'(hn_beat_valid);
      iq_reserved_q <= iq_reserved_q + iq_granted - CountW'(iq_beat_valid);
      hn_held_q <= hn_held_q + CountW'(hn_beat_valid) - CountW'(hn_credit_i);
      iq_held_q <= iq_held_q + CountW'(iq_beat_valid) - CountW'(iq_credit_i);
    end
  end

  // Environment: commands with beats, a slave that answers only accepted bursts on known IDs,
  // a consumer that returns only beats it holds, and a clear only with no transfer outstanding
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (hn_cmd_valid_i && !hn_cmd_i.is_noise) assume (hn_cmd_i.beats != '0);
    if (iq_cmd_valid_i && !iq_cmd_i.is_noise) assume (iq_cmd_i.beats != '0);
    if (m_axi_rvalid_i) begin
      assume ((m_axi_rid_i == ArIdHn) || (m_axi_rid_i == ArIdIq));
      assume (r_iq ? (iq_bus_q != '0) : (hn_bus_q != '0));
    end
    assume (CountW'(hn_credit_i) <= hn_held_q);
    assume (CountW'(iq_credit_i) <= iq_held_q);
    if (clear_i) assume (idle);
  end

  // Outstanding bursts and credits
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(out_count) <= MaxReadsOutstanding);
      assert (32'(hn_bus_q) + 32'(iq_bus_q) <= MaxReadsOutstanding);
      assert (32'(out_count) == 32'(hn_bus_q) + 32'(iq_bus_q) + 32'(m_axi_arvalid));
      assert (!(r_fire && r_end && (out_count == '0)));
      if (idle) assert ((out_count == '0) && !m_axi_arvalid);
      assert (32'(out_count) == 32'(dut.track_level[StreamHn]) + 32'(dut.track_level[StreamIq]));
      assert (dut.credit_q[StreamHn] <= CreditW'(HnStageBeats));
      assert (dut.credit_q[StreamIq] <= CreditW'(IqBufBeats));
      assert (CountW'(dut.credit_q[StreamHn]) + hn_reserved_q + hn_held_q == HnCap);
      assert (CountW'(dut.credit_q[StreamIq]) + iq_reserved_q + iq_held_q == IqCap);
      if (hn_granted != '0) assert (CountW'(dut.credit_q[StreamHn]) >= hn_granted);
      if (iq_granted != '0) assert (CountW'(dut.credit_q[StreamIq]) >= iq_granted);
    end
  end

  // Reach eight bursts outstanding
  always_comb begin
    if (rst_ni && !first_q) begin
      cover (32'(hn_bus_q) + 32'(iq_bus_q) == MaxReadsOutstanding);
    end
  end

endmodule
