// Covariance whitening for IRC jobs

`include "oyx_assert.svh"

module oyx_wht
  import oyx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Job contexts
    input job_ctx_t [NumSlots-1:0] ctx_i,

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

endmodule
