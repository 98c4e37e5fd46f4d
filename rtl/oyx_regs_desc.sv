// Descriptor queue

`include "oyx_assert.svh"

module oyx_regs_desc
  import oyx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        win_wr_i,
    input  logic        [DescWordW-1:0] win_word_i,
    input  logic        [         31:0] win_data_i,
    input  logic                        push_i,
    input  logic                        flush_i,
    input  logic                        enable_i,
    output logic        [   LevelW-1:0] level_o,
    output logic        [          3:0] safe_row_o,
    output logic                        desc_valid_o,
    output desc_entry_t                 desc_o,
    input  logic                        desc_ready_i
);

  localparam int unsigned RowW = 64;
  localparam int unsigned RowsPerEntry = DescWords * 32 / RowW;
  localparam int unsigned RowIndexW = $clog2(RowsPerEntry);
  localparam logic [RowIndexW-1:0] LastRow = RowIndexW'(RowsPerEntry - 1);

  // Rows 0 to 7 of every entry fill one 128 x 64 register file, and rows 8 and 9 sit in a
  // 32 x 64 array of their own, because a 160-row array would take two 128 x 64 macros.
  localparam int unsigned LowRows = 8;
  localparam int unsigned HighRows = RowsPerEntry - LowRows;
  localparam int unsigned LowRowW = $clog2(LowRows);
  localparam int unsigned HighRowW = $clog2(HighRows);
  localparam logic [RowIndexW-1:0] FirstHighRow = RowIndexW'(LowRows);

  typedef enum logic [1:0] {
    STAGE_EMPTY,
    STAGE_READ,
    STAGE_LAST,
    STAGE_FULL
  } stage_e;

  // Window, which keeps every word until it is written again
  logic [RowsPerEntry-1:0][RowW-1:0] window_q;

  // Queue pointers
  logic [QueueW-1:0] head_q;
  logic [QueueW-1:0] tail_q;
  logic [LevelW-1:0] level_q;
  logic [QueueDepth-1:0] flushed_q, flushed_d;

  // Copy of the window into the tail entry
  logic copy_busy_q, copy_busy_d;
  logic [RowIndexW-1:0] copy_row_q;
  logic [QueueW-1:0] copy_entry_q;

  // Staging register
  stage_e stage_q, stage_d;
  logic [RowIndexW-1:0] fetch_row_q;
  logic [RowsPerEntry-1:0][RowW-1:0] stage_rows_q;
  logic stage_flushed_q, stage_flushed_d;

  logic fetch;
  logic ram_read;
  logic pop;
  logic [RowIndexW-1:0] read_row_q;
  logic copy_high;
  logic fetch_high;
  logic [RowW-1:0] low_rdata;
  logic [RowW-1:0] high_rdata;
  logic [RowW-1:0] ram_rdata;

  // Copy one row per cycle, starting in the cycle after the push
  assign copy_busy_d = push_i || (copy_busy_q && (copy_row_q != LastRow));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q  <= 1'b0;
      copy_row_q   <= '0;
      copy_entry_q <= '0;
    end else begin
      copy_busy_q <= copy_busy_d;
      if (push_i) begin
        copy_row_q   <= '0;
        copy_entry_q <= tail_q;
      end else if (copy_busy_q) begin
        copy_row_q <= (copy_row_q == LastRow) ? '0 : copy_row_q + 1'b1;
      end
    end
  end

  // Let a transfer write window row k at the end of the next cycle only if the copy has taken
  // row k by then. The copy reads the row before the write changes it, so the same edge is safe.
  assign safe_row_o = copy_busy_q ? 4'(copy_row_q) + 4'd1 : 4'(RowsPerEntry);

  always_ff @(posedge clk_i) begin
    if (win_wr_i) begin
      window_q[win_word_i[DescWordW-1:1]][win_word_i[0]*32+:32] <= win_data_i;
    end
  end

  // Fetch the head once its rows are copied. A fetch of the entry still being copied may trail
  // the copy by one row, because both advance one row per cycle.
  assign fetch = (stage_q == STAGE_EMPTY) && (level_q != '0)
      && (!copy_busy_q || (level_q != LevelW'(1)) || (copy_row_q != '0));
  assign ram_read = fetch || (stage_q == STAGE_READ);

  // Split rows between the two arrays
  assign copy_high = copy_row_q >= FirstHighRow;
  assign fetch_high = fetch_row_q >= FirstHighRow;

  oyx_ram_1r1w #(
      .Depth(QueueDepth * LowRows),
      .Width(RowW)
  ) u_ram_low (
      .clk_i  (clk_i),
      .we_i   (copy_busy_q && !copy_high),
      .waddr_i({copy_entry_q, LowRowW'(copy_row_q)}),
      .wdata_i(window_q[copy_row_q]),
      .re_i   (ram_read && !fetch_high),
      .raddr_i({head_q, LowRowW'(fetch_row_q)}),
      .rdata_o(low_rdata)
  );

  oyx_ram_1r1w #(
      .Depth  (QueueDepth * HighRows),
      .Width  (RowW),
      .Shallow(1'b1)
  ) u_ram_high (
      .clk_i  (clk_i),
      .we_i   (copy_busy_q && copy_high),
      .waddr_i({copy_entry_q, HighRowW'(copy_row_q - FirstHighRow)}),
      .wdata_i(window_q[copy_row_q]),
      .re_i   (ram_read && fetch_high),
      .raddr_i({head_q, HighRowW'(fetch_row_q - FirstHighRow)}),
      .rdata_o(high_rdata)
  );

  assign ram_rdata = (read_row_q >= FirstHighRow) ? high_rdata : low_rdata;

  // Offer the staged head. Clearing ENABLE withdraws an offer that is still waiting, so that no
  // descriptor leaves the queue while ENABLE is clear.
  assign desc_valid_o = (stage_q == STAGE_FULL) && (enable_i || stage_flushed_q);
  assign desc_o.words = stage_rows_q;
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

  // Stage the head entry, reading rows 0 to 9 and capturing each one a cycle later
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
        if (fetch_row_q == LastRow) begin
          stage_d = STAGE_LAST;
        end
      end
      STAGE_LAST: begin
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
      fetch_row_q <= '0;
      read_row_q <= '0;
      stage_flushed_q <= 1'b0;
    end else begin
      head_q <= head_q + QueueW'(pop);
      tail_q <= tail_q + QueueW'(push_i);
      level_q <= level_q + LevelW'(push_i) - LevelW'(pop);
      flushed_q <= flushed_d;
      stage_q <= stage_d;
      if (ram_read) begin
        fetch_row_q <= (fetch_row_q == LastRow) ? '0 : fetch_row_q + 1'b1;
        read_row_q  <= fetch_row_q;
      end
      stage_flushed_q <= stage_flushed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((stage_q == STAGE_READ) || (stage_q == STAGE_LAST)) begin
      stage_rows_q[read_row_q] <= ram_rdata;
    end
  end

  // Queue invariants
  `OYX_ASSERT(level_in_range_a, level_q <= LevelW'(QueueDepth))
  `OYX_ASSERT_NEVER(push_when_full_a, push_i && (level_q == LevelW'(QueueDepth)))
  `OYX_ASSERT_NEVER(window_write_when_full_a, win_wr_i && (level_q == LevelW'(QueueDepth)))
  `OYX_ASSERT_NEVER(pop_when_empty_a, desc_valid_o && (level_q == '0))
  `OYX_ASSERT(pointers_match_level_a, QueueW'(tail_q - head_q) == level_q[QueueW-1:0])
  `OYX_ASSERT(stage_needs_entry_a, (stage_q == STAGE_EMPTY) || (level_q != '0))
  `OYX_ASSERT(fetch_row_idle_a, (stage_q == STAGE_READ) || (fetch_row_q == '0))
  `OYX_ASSERT(fetch_row_in_range_a, fetch_row_q <= LastRow)
  `OYX_ASSERT(capture_follows_read_a,
              (stage_q == STAGE_READ) |-> (RowIndexW'(read_row_q + 1'b1) == fetch_row_q))
  `OYX_ASSERT(capture_last_row_a, (stage_q == STAGE_LAST) |-> (read_row_q == LastRow))
  `OYX_ASSERT(desc_stable_a, desc_valid_o && !desc_ready_i |=> $stable(desc_o.words))
  `OYX_ASSERT(desc_offer_kept_a, desc_valid_o && !desc_ready_i |=> desc_valid_o || !enable_i)

  // Copy invariants
  `OYX_ASSERT(copy_row_in_range_a, copy_row_q <= LastRow)
  `OYX_ASSERT(copy_row_idle_a, copy_busy_q || (copy_row_q == '0))
  `OYX_ASSERT_NEVER(push_during_copy_a, push_i && copy_busy_q && (copy_row_q != LastRow))
  `OYX_ASSERT_NEVER(window_row_overtakes_copy_a,
                    win_wr_i && copy_busy_q && (win_word_i[DescWordW-1:1] > copy_row_q))
  `OYX_ASSERT(copy_entry_is_newest_a,
              copy_busy_q |-> (level_q != '0) && (copy_entry_q == QueueW'(tail_q - 1'b1)))
  `OYX_ASSERT_NEVER(
      read_ahead_of_copy_a,
      ram_read && copy_busy_q && (head_q == copy_entry_q) && (fetch_row_q >= copy_row_q))

endmodule
