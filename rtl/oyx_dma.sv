// DMA

`include "oyx_assert.svh"

module oyx_dma
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Stream commands
    input  logic    hn_cmd_valid_i,
    input  rd_cmd_t hn_cmd_i,
    output logic    hn_cmd_ready_o,
    input  logic    iq_cmd_valid_i,
    input  rd_cmd_t iq_cmd_i,
    output logic    iq_cmd_ready_o,
    output logic    iq_cmd_issued_o,

    // Read data and returned credits
    output logic                      hn_beat_valid_o,
    output rd_beat_t                  hn_beat_o,
    input  logic     [CreditRetW-1:0] hn_credit_i,
    output logic                      iq_beat_valid_o,
    output rd_beat_t                  iq_beat_o,
    input  logic     [CreditRetW-1:0] iq_credit_i,

    // Write beats
    input  logic     wr_valid_i,
    input  wr_beat_t wr_i,
    output logic     wr_ready_o,

    // Status and errors
    output logic  [NumSlots-1:0] slot_idle_o,
    output logic                 idle_o,
    output logic                 rd_err_valid_o,
    output slot_t                rd_err_slot_o,
    output addr_t                rd_err_addr_o,
    output logic                 wr_err_valid_o,
    output slot_t                wr_err_slot_o,
    output addr_t                wr_err_addr_o,

    // AXI master
    output axi_rd_req_t axi_rd_req_o,
    input  axi_rd_rsp_t axi_rd_rsp_i,
    output axi_wr_req_t axi_wr_req_o,
    input  axi_wr_rsp_t axi_wr_rsp_i
);

  logic [NumSlots-1:0] rd_busy;
  logic [NumSlots-1:0] wr_busy;

  oyx_dma_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .hn_cmd_valid_i (hn_cmd_valid_i),
      .hn_cmd_i       (hn_cmd_i),
      .hn_cmd_ready_o (hn_cmd_ready_o),
      .iq_cmd_valid_i (iq_cmd_valid_i),
      .iq_cmd_i       (iq_cmd_i),
      .iq_cmd_ready_o (iq_cmd_ready_o),
      .iq_cmd_issued_o(iq_cmd_issued_o),
      .hn_beat_valid_o(hn_beat_valid_o),
      .hn_beat_o      (hn_beat_o),
      .hn_credit_i    (hn_credit_i),
      .iq_beat_valid_o(iq_beat_valid_o),
      .iq_beat_o      (iq_beat_o),
      .iq_credit_i    (iq_credit_i),
      .slot_busy_o    (rd_busy),
      .rd_err_valid_o (rd_err_valid_o),
      .rd_err_slot_o  (rd_err_slot_o),
      .rd_err_addr_o  (rd_err_addr_o),
      .axi_req_o      (axi_rd_req_o),
      .axi_rsp_i      (axi_rd_rsp_i)
  );

  oyx_dma_wr u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .wr_valid_i    (wr_valid_i),
      .wr_i          (wr_i),
      .wr_ready_o    (wr_ready_o),
      .slot_busy_o   (wr_busy),
      .wr_err_valid_o(wr_err_valid_o),
      .wr_err_slot_o (wr_err_slot_o),
      .wr_err_addr_o (wr_err_addr_o),
      .axi_req_o     (axi_wr_req_o),
      .axi_rsp_i     (axi_wr_rsp_i)
  );

  assign slot_idle_o = ~(rd_busy | wr_busy);
  assign idle_o = &slot_idle_o;

`ifndef SYNTHESIS
  // An accepted command or beat keeps its slot busy from the next cycle. The
  // acceptance is registered here because some simulators share the $past state
  // of an implication between the iterations of a generate loop.
  logic [NumSlots-1:0] taken;
  logic [NumSlots-1:0] taken_q;

  always_comb begin
    taken = '0;
    if (hn_cmd_valid_i && hn_cmd_ready_o) begin
      taken[hn_cmd_i.slot] = 1'b1;
    end
    if (iq_cmd_valid_i && iq_cmd_ready_o) begin
      taken[iq_cmd_i.slot] = 1'b1;
    end
    if (wr_valid_i && wr_ready_o) begin
      taken[wr_i.slot] = 1'b1;
    end
    if (clear_i) begin
      taken = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken;
    end
  end

  `OYX_ASSERT(TakenMakesBusy, (taken_q & slot_idle_o) == '0)
`endif

  `OYX_ASSERT(
      IdleMeansQuiet,
      idle_o |-> (!axi_rd_req_o.ar_valid && !axi_wr_req_o.aw_valid && !axi_wr_req_o.w_valid))
  `OYX_ASSERT_NEVER(BeatsCollide, hn_beat_valid_o && iq_beat_valid_o)

endmodule
