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

  localparam int unsigned StageW = $clog2(WhtStageBeats);
  localparam int unsigned StageCountW = $clog2(WhtStageBeats + 1);
  localparam int unsigned AugCreditW = $clog2(HnStageBeats + 1);
  localparam int unsigned RowDepth = 2 * MaxN;
  localparam int unsigned RowPtrW = $clog2(RowDepth);
  localparam int unsigned RowCountW = $clog2(RowDepth + 1);
  localparam int unsigned DoneDepth = 2;
  localparam int unsigned WriteCountW = RowPtrW + 2;

  // Staging ring
  logic     [     StageW-1:0] stage_wr_ptr_q;
  logic     [     StageW-1:0] stage_rd_ptr_q;
  logic     [StageCountW-1:0] stage_count_q;
  logic     [ AugCreditW-1:0] aug_credit_q;
  logic                       stage_rd;
  logic                       stage_rd_q;
  rd_beat_t                   stage_rdata;
  logic     [            5:0] dma_credit_q;
  logic                       out_valid_q;
  rd_beat_t                   out_q;

  function automatic logic [StageW-1:0] stage_next(logic [StageW-1:0] ptr);
    return (32'(ptr) == WhtStageBeats - 1) ? '0 : ptr + 1'b1;
  endfunction

  oyx_ram_1r1w #(
      .Depth(WhtStageBeats),
      .Width($bits(rd_beat_t))
  ) u_stage (
      .clk_i  (clk_i),
      .we_i   (dma_beat_valid_i),
      .waddr_i(stage_wr_ptr_q),
      .wdata_i(dma_beat_i),
      .re_i   (stage_rd),
      .raddr_i(stage_rd_ptr_q),
      .rdata_o(stage_rdata)
  );

  // Forward staged beats against aug credits
  assign stage_rd = (stage_count_q != '0) && (aug_credit_q != '0) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_wr_ptr_q <= '0;
      stage_rd_ptr_q <= '0;
      stage_count_q  <= '0;
      aug_credit_q   <= AugCreditW'(HnStageBeats);
      stage_rd_q     <= 1'b0;
      dma_credit_q   <= '0;
      out_valid_q    <= 1'b0;
    end else if (clear_i) begin
      stage_wr_ptr_q <= '0;
      stage_rd_ptr_q <= '0;
      stage_count_q  <= '0;
      aug_credit_q   <= AugCreditW'(HnStageBeats);
      stage_rd_q     <= 1'b0;
      dma_credit_q   <= '0;
      out_valid_q    <= 1'b0;
    end else begin
      if (dma_beat_valid_i) begin
        stage_wr_ptr_q <= stage_next(stage_wr_ptr_q);
      end
      if (stage_rd) begin
        stage_rd_ptr_q <= stage_next(stage_rd_ptr_q);
      end
      stage_count_q <= stage_count_q + StageCountW'(dma_beat_valid_i) - StageCountW'(stage_rd);
      aug_credit_q <= aug_credit_q + AugCreditW'(aug_credit_i) - AugCreditW'(stage_rd);
      stage_rd_q <= stage_rd;
      dma_credit_q <= 6'(stage_rd);
      out_valid_q <= stage_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_rd_q) begin
      out_q <= stage_rdata;
    end
  end

  assign dma_credit_o     = dma_credit_q;
  assign aug_beat_valid_o = out_valid_q;
  assign aug_beat_o       = out_q;

  // Row FIFO
  logic     [  RowPtrW-1:0] row_wr_ptr_q;
  logic     [  RowPtrW-1:0] row_rd_ptr_q;
  logic     [RowCountW-1:0] row_count_q;
  logic                     row_rd;
  logic                     row_rd_q;
  fbuf_wr_t                 row_rdata;
  logic                     wr_valid_q;
  fbuf_wr_t                 wr_q;

  oyx_ram_1r1w #(
      .Depth  (RowDepth),
      .Width  ($bits(fbuf_wr_t)),
      .Shallow(1'b1)
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (filt_wr_valid_i),
      .waddr_i(row_wr_ptr_q),
      .wdata_i(filt_wr_i),
      .re_i   (row_rd),
      .raddr_i(row_rd_ptr_q),
      .rdata_o(row_rdata)
  );

  assign row_rd = (row_count_q != '0) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_ptr_q <= '0;
      row_rd_ptr_q <= '0;
      row_count_q  <= '0;
      row_rd_q     <= 1'b0;
      wr_valid_q   <= 1'b0;
    end else if (clear_i) begin
      row_wr_ptr_q <= '0;
      row_rd_ptr_q <= '0;
      row_count_q  <= '0;
      row_rd_q     <= 1'b0;
      wr_valid_q   <= 1'b0;
    end else begin
      row_wr_ptr_q <= row_wr_ptr_q + RowPtrW'(filt_wr_valid_i);
      row_rd_ptr_q <= row_rd_ptr_q + RowPtrW'(row_rd);
      row_count_q  <= row_count_q + RowCountW'(filt_wr_valid_i) - RowCountW'(row_rd);
      row_rd_q     <= row_rd;
      wr_valid_q   <= row_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_rd_q) begin
      wr_q <= row_rdata;
    end
  end

  assign fbuf_wr_valid_o = wr_valid_q;
  assign fbuf_wr_o       = wr_q;

  // Hold each bank done until the rows received before it are written
  logic [WriteCountW-1:0]                  rows_in_q;
  logic [WriteCountW-1:0]                  rows_out_q;
  logic [  DoneDepth-1:0]                  done_valid_q;
  logic [  DoneDepth-1:0][WriteCountW-1:0] done_mark_q;
  logic                                    done_release;
  logic                                    bank_done_q;

  assign done_release = done_valid_q[0] && (rows_out_q == done_mark_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_in_q    <= '0;
      rows_out_q   <= '0;
      done_valid_q <= '0;
      done_mark_q  <= '0;
      bank_done_q  <= 1'b0;
    end else if (clear_i) begin
      rows_in_q    <= '0;
      rows_out_q   <= '0;
      done_valid_q <= '0;
      done_mark_q  <= '0;
      bank_done_q  <= 1'b0;
    end else begin
      rows_in_q   <= rows_in_q + WriteCountW'(filt_wr_valid_i);
      rows_out_q  <= rows_out_q + WriteCountW'(fbuf_wr_valid_o);
      bank_done_q <= done_release;
      if (done_release) begin
        done_valid_q <= {1'b0, done_valid_q[DoneDepth-1:1]};
        done_mark_q  <= {WriteCountW'(0), done_mark_q[DoneDepth-1:1]};
      end
      if (filt_bank_done_i) begin
        if (done_release ? !done_valid_q[1] : !done_valid_q[0]) begin
          done_valid_q[0] <= 1'b1;
          done_mark_q[0]  <= rows_in_q;
        end else begin
          done_valid_q[1] <= 1'b1;
          done_mark_q[1]  <= rows_in_q;
        end
      end
    end
  end

  assign bank_done_o = bank_done_q;

  // W slots and statistics
  assign rsq_req_valid_o = 1'b0;
  assign rsq_req_o = '0;
  assign wslot_free_valid_o = 1'b0;
  assign wslot_free_o = '0;
  assign stat_valid_o = 1'b0;
  assign stat_o = '0;

  assign idle_o = (stage_count_q == '0) && !stage_rd_q && !out_valid_q && (row_count_q == '0) &&
      !row_rd_q && !wr_valid_q && (done_valid_q == '0) && !bank_done_q;

  logic unused;
  assign unused = ^{ctx_i, rsq_req_ready_i, rsq_rsp_valid_i, rsq_rsp_i};

  // Checks
  `OYX_ASSERT(StageWithinCredits, 32'(stage_count_q) <= WhtStageBeats)
  `OYX_ASSERT_NEVER(StageOverflow,
                    dma_beat_valid_i && (32'(stage_count_q) == WhtStageBeats) && !stage_rd)
  `OYX_ASSERT(AugCreditsWithinCap, 32'(aug_credit_q) <= HnStageBeats)
  `OYX_ASSERT_NEVER(AugCreditsOverflow,
                    32'(aug_credit_q) + 32'(aug_credit_i) > HnStageBeats + 32'(stage_rd))
  `OYX_ASSERT_NEVER(BeatWithoutAugCredit, stage_rd && (aug_credit_q == '0))
  `OYX_ASSERT_NEVER(RowFifoOverflow, filt_wr_valid_i && (32'(row_count_q) == RowDepth))
  `OYX_ASSERT_NEVER(DoneQueueOverflow, filt_bank_done_i && (done_valid_q == '1) && !done_release)

endmodule
