// Filter bank ownership proof harness

module oyx_job_banks_fv
  import oyx_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input logic      pair_push_i,
    input pair_cmd_t pair_i,
    input logic      pick_i,
    input logic      qr_bank_ready_i,
    input logic      filt_row_i,
    input logic      filt_done_i,
    input logic      wht_row_i,
    input logic      wht_done_i,
    input logic      eq_pair_ready_i,
    input logic      eq_bank_release_i,
    input logic      stage_read_i,
    input logic      stage_offered_i,
    input logic      stage_newest_i
);

  localparam int unsigned PairDepth = 4;
  localparam int unsigned PtrW = $clog2(PairDepth);
  localparam int unsigned PairLevelW = $clog2(PairDepth + 1);
  localparam int unsigned RowsHeld = 3;
  localparam int unsigned RowsW = 2;

  // The pair store does not look at its data, so only the watched pair carries a nonzero value
  localparam pair_cmd_t Marker = pair_cmd_t'(1);

  logic                       pair_space;
  logic                       qr_bank_valid;
  logic                       qr_bank;
  logic                       eq_pair_valid;
  eq_pair_t                   eq_pair;
  bank_state_e [NumBanks-1:0] bank_state;
  logic                       qr_grant;
  logic                       idle;
  logic                       qr_bank_done;

  oyx_job_banks dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .pair_push_i      (pair_push_i),
      .pair_i           (pair_i),
      .pair_space_o     (pair_space),
      .qr_bank_valid_o  (qr_bank_valid),
      .qr_bank_o        (qr_bank),
      .qr_bank_ready_i  (qr_bank_ready_i),
      .qr_bank_done_i   (qr_bank_done),
      .eq_pair_valid_o  (eq_pair_valid),
      .eq_pair_o        (eq_pair),
      .eq_pair_ready_i  (eq_pair_ready_i),
      .eq_bank_release_i(eq_bank_release_i),
      .bank_state_o     (bank_state),
      .qr_grant_o       (qr_grant),
      .idle_o           (idle)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Observe handshakes
  logic grant;
  logic eq_fire;
  logic restart;

  assign grant   = qr_bank_valid && qr_bank_ready_i;
  assign eq_fire = eq_pair_valid && eq_pair_ready_i;
  assign restart = !rst_ni || clear_i;

  // Abstract filt and oyx_wht. Filt writes rows to the bank it holds and then signals done. The
  // whitening unit holds a few rows and writes each to the filter store at any later time, and it
  // passes done on only after every row received before it has been written.
  logic             filt_holds_q;
  logic             done_held_q;
  logic [RowsW-1:0] rows_q;
  logic             filt_row;
  logic             filt_done;
  logic             wht_row;

  assign filt_row = filt_row_i && filt_holds_q && (32'(rows_q) < RowsHeld) && !clear_i;
  assign filt_done = filt_done_i && filt_holds_q && !filt_row && !clear_i;
  assign wht_row = wht_row_i && (rows_q != '0) && !clear_i;
  assign qr_bank_done = wht_done_i && done_held_q && (rows_q == '0) && !clear_i;

  // Follow the bank the QR side holds and the banks the equalizer holds, oldest first
  logic       qr_holds_q;
  logic       qr_held_q;
  logic [1:0] eq_count_q;
  logic       eq_oldest_q;
  logic       eq_newest_q;

  always_ff @(posedge clk_i) begin
    if (restart) begin
      filt_holds_q <= 1'b0;
      done_held_q  <= 1'b0;
      rows_q       <= '0;
    end else begin
      if (grant) filt_holds_q <= 1'b1;
      else if (filt_done) filt_holds_q <= 1'b0;
      if (filt_done) done_held_q <= 1'b1;
      else if (qr_bank_done) done_held_q <= 1'b0;
      rows_q <= rows_q + RowsW'(filt_row) - RowsW'(wht_row);
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart) begin
      qr_holds_q <= 1'b0;
      eq_count_q <= '0;
    end else begin
      if (grant) begin
        qr_holds_q <= 1'b1;
        qr_held_q  <= qr_bank;
      end else if (qr_bank_done) begin
        qr_holds_q <= 1'b0;
      end
      eq_count_q <= eq_count_q + 2'(eq_fire) - 2'(eq_bank_release_i);
      if (eq_fire) eq_newest_q <= eq_pair.bank;
      if (eq_fire && ((eq_count_q == '0) || ((eq_count_q == 2'd1) && eq_bank_release_i))) begin
        eq_oldest_q <= eq_pair.bank;
      end else if (eq_bank_release_i) begin
        eq_oldest_q <= eq_newest_q;
      end
    end
  end

  // Abstract the interpolation stage of the equalizer. It reads the bank of a
  // pair that the equalizer holds, or the bank of the pair on offer before
  // the equalizer takes it.
  logic stage_read;
  logic stage_bank;

  assign stage_read = stage_read_i && !clear_i &&
      (stage_offered_i ? eq_pair_valid : (eq_count_q != '0));
  assign stage_bank = stage_offered_i ? eq_pair.bank :
      ((stage_newest_i && (eq_count_q == 2'd2)) ? eq_newest_q : eq_oldest_q);

  // Watch one pair, chosen freely at its push, until the equalizer takes it
  typedef enum logic [1:0] {
    WATCH_NONE,
    WATCH_QUEUED,
    WATCH_GRANTED,
    WATCH_DONE
  } watch_e;

  watch_e                  watch_q;
  logic   [PairLevelW-1:0] ahead_grant_q;
  logic   [PairLevelW-1:0] ahead_eq_q;
  logic                    watch_bank_q;
  logic                    pick;
  logic   [PairLevelW-1:0] ungranted;
  logic   [PairLevelW-1:0] pair_level;

  assign pick = pair_push_i && pick_i && (watch_q == WATCH_NONE);
  assign ungranted = dut.ungranted_q;
  assign pair_level = dut.u_pairs.level_q;

  always_ff @(posedge clk_i) begin
    if (restart) begin
      watch_q <= WATCH_NONE;
    end else begin
      unique case (watch_q)
        WATCH_NONE: begin
          if (pick) begin
            watch_q       <= WATCH_QUEUED;
            ahead_grant_q <= ungranted - PairLevelW'(grant);
            ahead_eq_q    <= pair_level - PairLevelW'(eq_fire);
          end
        end
        WATCH_QUEUED, WATCH_GRANTED: begin
          if (grant && (watch_q == WATCH_QUEUED)) begin
            if (ahead_grant_q == '0) begin
              watch_q      <= WATCH_GRANTED;
              watch_bank_q <= qr_bank;
            end else begin
              ahead_grant_q <= ahead_grant_q - 1'b1;
            end
          end
          if (eq_fire) begin
            if (ahead_eq_q == '0) watch_q <= WATCH_DONE;
            else ahead_eq_q <= ahead_eq_q - 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Environment: pushes only with space, releases only from the equalizer holding a bank, and
  // the marker only on the watched pair
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (pair_push_i) assume (pair_space && !clear_i);
    assume (pair_i == (pick ? Marker : '0));
    if (eq_bank_release_i) assume ((eq_count_q != '0) && !clear_i);
  end

  // Copy the pair store
  pair_cmd_t [PairDepth-1:0] pair_mem;
  logic      [PairDepth-1:0] pair_live;
  logic      [     PtrW-1:0] pair_rd_ptr;

  assign pair_rd_ptr = dut.u_pairs.rd_ptr_q;

  for (genvar i = 0; i < PairDepth; i++) begin : g_pair
    assign pair_mem[i]  = dut.u_pairs.mem_q[i];
    assign pair_live[i] = PairLevelW'(PtrW'(i - 32'(pair_rd_ptr))) < pair_level;
  end

  function automatic logic legal_step(bank_state_e from, bank_state_e to);
    return (to == from) || (to == bank_state_e'(2'(from) + 2'd1));
  endfunction

  // Bank states agree with the holders, and pair store invariants
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(pair_level) <= PairDepth);
      assert (dut.u_pairs.wr_ptr_q == PtrW'(pair_rd_ptr + pair_level));
      assert (dut.ungranted_q <= pair_level);
      assert (eq_count_q <= 2'd2);
      for (int b = 0; b < NumBanks; b++) begin
        assert ((bank_state[b] == BANK_QR_WRITING) == (qr_holds_q && (qr_held_q == 1'(b))));
        assert ((bank_state[b] == BANK_EQ_READING) ==
                (((eq_count_q != '0) && (eq_oldest_q == 1'(b))) ||
                 ((eq_count_q == 2'd2) && (eq_newest_q == 1'(b)))));
      end
      if (eq_count_q == 2'd2) assert (eq_oldest_q != eq_newest_q);
      if (qr_holds_q) assert (dut.done_bank_q == qr_held_q);
      if (eq_count_q != '0) assert (dut.release_bank_q == eq_oldest_q);
      assert (dut.grant_bank_q == (dut.done_bank_q ^ qr_holds_q));
      assert (dut.eq_bank_q == (dut.release_bank_q ^ eq_count_q[0]));
      assert (dut.grant_bank_q == (dut.eq_bank_q ^ 1'(pair_level - dut.ungranted_q)));
      assert ((32'(pair_level) - 32'(dut.ungranted_q)) ==
              32'(bank_state[0] == BANK_QR_WRITING) + 32'(bank_state[1] == BANK_QR_WRITING) +
              32'(bank_state[0] == BANK_FULL) + 32'(bank_state[1] == BANK_FULL));
    end
  end

  // Watched pair: it sits in the store behind the counted pairs and is unique there
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int i = 0; i < PairDepth; i++) begin
        if (pair_live[i]) begin
          assert ((pair_mem[i] == Marker) ==
                  (((watch_q == WATCH_QUEUED) || (watch_q == WATCH_GRANTED)) &&
                   (PtrW'(i - 32'(pair_rd_ptr)) == PtrW'(ahead_eq_q))));
        end
      end
      if ((watch_q == WATCH_QUEUED) || (watch_q == WATCH_GRANTED)) begin
        assert (ahead_eq_q < pair_level);
      end
      if (watch_q == WATCH_QUEUED) begin
        assert (ahead_grant_q < dut.ungranted_q);
        assert (32'(pair_level) - 32'(ahead_eq_q) == 32'(dut.ungranted_q) - 32'(ahead_grant_q));
        assert ((dut.grant_bank_q ^ ahead_grant_q[0]) == (dut.eq_bank_q ^ ahead_eq_q[0]));
      end
      if (watch_q == WATCH_GRANTED) begin
        assert (ahead_eq_q < pair_level - dut.ungranted_q);
        assert (watch_bank_q == (dut.eq_bank_q ^ ahead_eq_q[0]));
      end
    end
  end

  // Ownership and order. Every row that leaves the whitening unit goes to the bank in
  // QR_WRITING, so the equalizer never reads a bank with a row still on its way.
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (qr_holds_q == (filt_holds_q || done_held_q));
      assert (!(filt_holds_q && done_held_q));
      assert (32'(rows_q) <= RowsHeld);
      if (rows_q != '0) assert (qr_holds_q);
      if (wht_row) assert (bank_state[qr_held_q] == BANK_QR_WRITING);
      if (qr_bank_done) assert (bank_state[qr_held_q] == BANK_QR_WRITING);
      if (grant) begin
        assert (bank_state[qr_bank] == BANK_FREE);
        assert (!qr_holds_q);
      end
      if (eq_fire) assert (bank_state[eq_pair.bank] == BANK_FULL);
      if (stage_read) begin
        assert ((bank_state[stage_bank] == BANK_FULL) ||
                (bank_state[stage_bank] == BANK_EQ_READING));
        assert (!(qr_holds_q && (qr_held_q == stage_bank)));
      end
      assert (!((bank_state[0] == BANK_QR_WRITING) && (bank_state[1] == BANK_QR_WRITING)));
      if (qr_holds_q && (eq_count_q != '0)) begin
        assert (qr_held_q != eq_oldest_q);
        if (eq_count_q == 2'd2) assert (qr_held_q != eq_newest_q);
      end
      if (eq_fire) begin
        assert ((eq_pair.pair == Marker) ==
                (((watch_q == WATCH_QUEUED) || (watch_q == WATCH_GRANTED)) && (ahead_eq_q == '0)));
      end
      if (eq_fire && (eq_pair.pair == Marker)) begin
        assert (watch_q == WATCH_GRANTED);
        assert (eq_pair.bank == watch_bank_q);
      end
      if ((bank_state[0] == BANK_FULL) || (bank_state[1] == BANK_FULL)) assert (eq_pair_valid);
    end
  end

  // Legal moves of every bank
  bank_state_e [NumBanks-1:0] prev_state_q;
  logic                       prev_restart_q;

  always_ff @(posedge clk_i) begin
    prev_state_q   <= bank_state;
    prev_restart_q <= restart;
  end

  always_comb begin
    if (rst_ni && !first_q && !prev_restart_q) begin
      for (int b = 0; b < NumBanks; b++) begin
        assert (legal_step(prev_state_q[b], bank_state[b]));
      end
    end
  end

  // Reach both banks with the equalizer, and a handoff in the cycle a bank fills
  always_comb begin
    if (rst_ni && !first_q) begin
      cover ((bank_state[0] == BANK_EQ_READING) && (bank_state[1] == BANK_EQ_READING));
      cover ((bank_state[0] == BANK_FULL) && (bank_state[1] == BANK_QR_WRITING) && eq_fire);
      cover (eq_fire && (eq_pair.pair == Marker));
      cover (wht_row && done_held_q && (bank_state[!qr_held_q] == BANK_EQ_READING));
      cover (stage_read && stage_offered_i && (bank_state[!stage_bank] == BANK_EQ_READING));
    end
  end

endmodule
