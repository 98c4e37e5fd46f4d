// Filter bank ownership

`include "oyx_assert.svh"

module oyx_job_banks
  import oyx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Pairs sent to aug
    input  logic      pair_push_i,
    input  pair_cmd_t pair_i,
    output logic      pair_space_o,

    // QR side
    output logic qr_bank_valid_o,
    output logic qr_bank_o,
    input  logic qr_bank_ready_i,
    input  logic qr_bank_done_i,

    // Equalizer side
    output logic     eq_pair_valid_o,
    output eq_pair_t eq_pair_o,
    input  logic     eq_pair_ready_i,
    input  logic     eq_bank_release_i,

    output bank_state_e [NumBanks-1:0] bank_state_o,
    output logic                       qr_grant_o,
    output logic                       idle_o
);

  localparam int unsigned PairDepth = 4;
  localparam int unsigned PairLevelW = $clog2(PairDepth + 1);

  bank_state_e [NumBanks-1:0] state_q, state_d;
  logic grant_bank_q;
  logic done_bank_q;
  logic eq_bank_q;
  logic release_bank_q;
  logic [PairLevelW-1:0] ungranted_q;

  logic grant;
  logic eq_fire;
  logic qr_writing;
  logic all_free;
  logic fifo_valid;
  pair_cmd_t fifo_pair;
  logic [PairLevelW-1:0] fifo_level;

  // Pairs in order for the equalizer
  oyx_fifo #(
      .T    (pair_cmd_t),
      .Depth(PairDepth)
  ) u_pairs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (pair_push_i),
      .in_ready_o (pair_space_o),
      .in_data_i  (pair_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(eq_fire),
      .out_data_o (fifo_pair),
      .level_o    (fifo_level)
  );

  always_comb begin
    qr_writing = 1'b0;
    all_free   = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      qr_writing |= state_q[b] == BANK_QR_WRITING;
      all_free &= state_q[b] == BANK_FREE;
    end
  end

  // Grant banks in turn, one writer at a time, one bank per pair
  assign qr_bank_valid_o = (state_q[grant_bank_q] == BANK_FREE) && !qr_writing
      && (ungranted_q != '0);
  assign qr_bank_o = grant_bank_q;
  assign grant = qr_bank_valid_o && qr_bank_ready_i;

  // Offer the oldest full bank with its pair
  assign eq_pair_valid_o = (state_q[eq_bank_q] == BANK_FULL) && fifo_valid;
  assign eq_pair_o.bank = eq_bank_q;
  assign eq_pair_o.pair = fifo_pair;
  assign eq_fire = eq_pair_valid_o && eq_pair_ready_i;

  always_comb begin
    state_d = state_q;
    if (grant) begin
      state_d[grant_bank_q] = BANK_QR_WRITING;
    end
    if (qr_bank_done_i) begin
      state_d[done_bank_q] = BANK_FULL;
    end
    if (eq_fire) begin
      state_d[eq_bank_q] = BANK_EQ_READING;
    end
    if (eq_bank_release_i) begin
      state_d[release_bank_q] = BANK_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumBanks{BANK_FREE}};
      grant_bank_q <= 1'b0;
      done_bank_q <= 1'b0;
      eq_bank_q <= 1'b0;
      release_bank_q <= 1'b0;
      ungranted_q <= '0;
    end else if (clear_i) begin
      state_q <= {NumBanks{BANK_FREE}};
      grant_bank_q <= 1'b0;
      done_bank_q <= 1'b0;
      eq_bank_q <= 1'b0;
      release_bank_q <= 1'b0;
      ungranted_q <= '0;
    end else begin
      state_q <= state_d;
      grant_bank_q <= grant_bank_q ^ grant;
      done_bank_q <= done_bank_q ^ qr_bank_done_i;
      eq_bank_q <= eq_bank_q ^ eq_fire;
      release_bank_q <= release_bank_q ^ eq_bank_release_i;
      ungranted_q <= ungranted_q + PairLevelW'(pair_push_i) - PairLevelW'(grant);
    end
  end

  assign bank_state_o = state_q;
  assign qr_grant_o = grant;
  assign idle_o = all_free && (fifo_level == '0) && (ungranted_q == '0);

  // Ownership
  `OYX_ASSERT_NEVER(grant_not_free_a, grant && (state_q[qr_bank_o] != BANK_FREE))
  `OYX_ASSERT_NEVER(eq_not_full_a, eq_fire && (state_q[eq_pair_o.bank] != BANK_FULL))
  `OYX_ASSERT_NEVER(done_not_writing_a, qr_bank_done_i && (state_q[done_bank_q] != BANK_QR_WRITING))
  `OYX_ASSERT_NEVER(release_not_reading_a,
                    eq_bank_release_i && (state_q[release_bank_q] != BANK_EQ_READING))
  `OYX_ASSERT_NEVER(two_writers_a,
                    (state_q[0] == BANK_QR_WRITING) && (state_q[1] == BANK_QR_WRITING))
  `OYX_ASSERT_NEVER(push_when_full_a, pair_push_i && !pair_space_o)
  `OYX_ASSERT(ungranted_within_fifo_a, ungranted_q <= fifo_level)
  `OYX_ASSERT(full_bank_offered_a,
              ((state_q[0] != BANK_FULL) && (state_q[1] != BANK_FULL)) || eq_pair_valid_o)

  // Every bank moves only to the next state of its cycle
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_assert
    `OYX_ASSERT(transition_legal_a,
                (state_d[b] == state_q[b]) || (state_d[b] == bank_state_e'(2'(state_q[b]) + 2'd1)))
  end

  `OYX_ASSERT_STABLE(qr_bank_stable_a, qr_bank_valid_o, qr_bank_ready_i, qr_bank_o)
  `OYX_ASSERT_STABLE(eq_pair_stable_a, eq_pair_valid_o, eq_pair_ready_i, eq_pair_o)

`ifndef SYNTHESIS
  localparam int unsigned PtrW = $clog2(PairDepth);

  // Count the banks held by each side
  logic       eq_reading;
  logic [1:0] readers;
  logic [1:0] holders;

  always_comb begin
    readers = '0;
    holders = '0;
    for (int b = 0; b < NumBanks; b++) begin
      readers += 2'(state_q[b] == BANK_EQ_READING);
      holders += 2'(state_q[b] inside {BANK_QR_WRITING, BANK_FULL});
    end
  end

  assign eq_reading = readers != '0;

  // Shadow the pairs in push order with the bank granted to each
  pair_cmd_t [ PairDepth-1:0] shadow_pair_q;
  logic      [ PairDepth-1:0] shadow_bank_q;
  logic      [      PtrW-1:0] shadow_rd_q;
  logic      [      PtrW-1:0] shadow_wr_q;
  logic      [      PtrW-1:0] shadow_grant_q;
  logic      [PairLevelW-1:0] shadow_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_rd_q      <= '0;
      shadow_wr_q      <= '0;
      shadow_grant_q   <= '0;
      shadow_granted_q <= '0;
    end else if (clear_i) begin
      shadow_rd_q      <= '0;
      shadow_wr_q      <= '0;
      shadow_grant_q   <= '0;
      shadow_granted_q <= '0;
    end else begin
      shadow_rd_q      <= shadow_rd_q + PtrW'(eq_fire);
      shadow_wr_q      <= shadow_wr_q + PtrW'(pair_push_i);
      shadow_grant_q   <= shadow_grant_q + PtrW'(grant);
      shadow_granted_q <= shadow_granted_q + PairLevelW'(grant) - PairLevelW'(eq_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_push_i) begin
      shadow_pair_q[shadow_wr_q] <= pair_i;
    end
    if (grant) begin
      shadow_bank_q[shadow_grant_q] <= qr_bank_o;
    end
  end

  // Pair store and bank pointers against the bank states
  `OYX_ASSERT(pair_pointers_a, u_pairs.wr_ptr_q == PtrW'(u_pairs.rd_ptr_q + u_pairs.level_q))
  `OYX_ASSERT_NEVER(grant_with_writer_a, grant && qr_writing)
  `OYX_ASSERT(done_bank_writing_a, !qr_writing || (state_q[done_bank_q] == BANK_QR_WRITING))
  `OYX_ASSERT(release_bank_reading_a, !eq_reading || (state_q[release_bank_q] == BANK_EQ_READING))
  `OYX_ASSERT(grant_after_done_a, grant_bank_q == (done_bank_q ^ qr_writing))
  `OYX_ASSERT(eq_after_release_a, eq_bank_q == (release_bank_q ^ readers[0]))
  `OYX_ASSERT(grant_after_eq_a, grant_bank_q == (eq_bank_q ^ fifo_level[0] ^ ungranted_q[0]))
  `OYX_ASSERT(granted_pairs_hold_banks_a, 32'(fifo_level) - 32'(ungranted_q) == 32'(holders))

  // The equalizer gets every pair once, in push order, with the bank granted to it
  `OYX_ASSERT(granted_in_store_a, 32'(shadow_granted_q) + 32'(ungranted_q) == 32'(fifo_level))
  `OYX_ASSERT_NEVER(eq_before_grant_a, eq_fire && (shadow_granted_q == '0))
  `OYX_ASSERT_NEVER(eq_pair_order_a, eq_fire && (eq_pair_o.pair != shadow_pair_q[shadow_rd_q]))
  `OYX_ASSERT_NEVER(eq_bank_order_a, eq_fire && (eq_pair_o.bank != shadow_bank_q[shadow_rd_q]))
`endif

endmodule
