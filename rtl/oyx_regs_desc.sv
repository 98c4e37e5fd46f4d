// Descriptor queue

`include "oyx_assert.svh"

module oyx_regs_desc
  import oyx_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     win_wr_i,
    input  logic        [       3:0] win_word_i,
    input  logic        [      31:0] win_data_i,
    input  logic                     push_i,
    input  logic                     flush_i,
    input  logic                     enable_i,
    output logic        [LevelW-1:0] level_o,
    output logic                     desc_valid_o,
    output desc_entry_t              desc_o,
    input  logic                     desc_ready_i
);

  localparam int unsigned EntryW = DescWords * 32;

  typedef enum logic [1:0] {
    STAGE_EMPTY,
    STAGE_READ,
    STAGE_FULL
  } stage_e;

  // Window, which keeps every word until it is written again
  desc_raw_t window_q;

  // Queue pointers
  logic [QueueW-1:0] head_q;
  logic [QueueW-1:0] tail_q;
  logic [LevelW-1:0] level_q;
  logic [QueueDepth-1:0] flushed_q, flushed_d;

  // Staging register
  stage_e stage_q, stage_d;
  desc_raw_t stage_words_q;
  logic stage_flushed_q, stage_flushed_d;
  logic offer_hold_q;

  logic fetch;
  logic pop;
  logic [EntryW-1:0] ram_rdata;

  // Write the window into the tail entry on a push, read the head into the staging register
  assign fetch = (stage_q == STAGE_EMPTY) && (level_q != '0);

  oyx_ram_1r1w #(
      .Depth (QueueDepth),
      .Width (EntryW),
      .Slices(1)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(tail_q),
      .wdata_i(window_q),
      .re_i   (fetch),
      .raddr_i(head_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (win_wr_i) begin
      window_q[win_word_i] <= win_data_i;
    end
  end

  // Offer the staged head. An offer stays up when ENABLE is cleared, because valid may not drop
  // before ready.
  assign desc_valid_o = (stage_q == STAGE_FULL) && (enable_i || stage_flushed_q || offer_hold_q);
  assign desc_o.words = stage_words_q;
  assign desc_o.flushed = stage_flushed_q;
  assign pop = desc_valid_o && desc_ready_i;
  assign level_o = level_q;

  // Mark flushed entries
  always_comb begin
    flushed_d = flushed_q;
    if (flush_i) begin
      flushed_d = '1;
    end
    if (push_i) begin
      flushed_d[tail_q] = 1'b0;
    end
  end

  // Stage the head entry
  always_comb begin
    stage_d = stage_q;
    stage_flushed_d = stage_flushed_q;

    unique case (stage_q)
      STAGE_EMPTY: begin
        if (fetch) begin
          stage_d = STAGE_READ;
          stage_flushed_d = flushed_q[head_q];
        end
      end
      STAGE_READ: begin
        stage_d = STAGE_FULL;
      end
      STAGE_FULL: begin
        if (pop) begin
          stage_d = STAGE_EMPTY;
        end
      end
      default: begin
        stage_d = STAGE_EMPTY;
      end
    endcase

    if (flush_i) begin
      stage_flushed_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      level_q <= '0;
      flushed_q <= '0;
      stage_q <= STAGE_EMPTY;
      stage_flushed_q <= 1'b0;
      offer_hold_q <= 1'b0;
    end else begin
      head_q <= head_q + QueueW'(pop);
      tail_q <= tail_q + QueueW'(push_i);
      level_q <= level_q + LevelW'(push_i) - LevelW'(pop);
      flushed_q <= flushed_d;
      stage_q <= stage_d;
      stage_flushed_q <= stage_flushed_d;
      offer_hold_q <= desc_valid_o && !desc_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q == STAGE_READ) begin
      stage_words_q <= ram_rdata;
    end
  end

  // Queue invariants
  `OYX_ASSERT(level_in_range_a, level_q <= LevelW'(QueueDepth))
  `OYX_ASSERT_NEVER(push_when_full_a, push_i && (level_q == LevelW'(QueueDepth)))
  `OYX_ASSERT_NEVER(window_write_when_full_a, win_wr_i && (level_q == LevelW'(QueueDepth)))
  `OYX_ASSERT_NEVER(pop_when_empty_a, desc_valid_o && (level_q == '0))
  `OYX_ASSERT(pointers_match_level_a, QueueW'(tail_q - head_q) == level_q[QueueW-1:0])
  `OYX_ASSERT_STABLE(desc_stable_a, desc_valid_o, desc_ready_i, desc_o.words)

endmodule
