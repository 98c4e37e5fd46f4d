# Filter bank ownership of oyx_job_banks: a bank is granted to the QR side only when FREE, given
# to the equalizer only when FULL, never written by two pairs at once, moves only along its cycle,
# and every pair reaches the equalizer with the bank that the QR side was granted for it.
# Run from the repository root, for example sby -f -d build/formal/<name> dv/formal/<name>.sby.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS oyx_pkg.sv oyx_fifo.sv oyx_job_banks.sv job_banks_fv.sv --top job_banks_fv
prep -top job_banks_fv
async2sync
dffunmap

[files]
rtl/oyx_assert.svh
rtl/oyx_pkg.sv
rtl/oyx_fifo.sv
rtl/oyx_job_banks.sv

[file job_banks_fv.sv]
module job_banks_fv
  import oyx_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      clear_i,
  input logic      pair_push_i,
  input pair_cmd_t pair_i,
  input logic      qr_bank_ready_i,
  input logic      qr_bank_done_i,
  input logic      eq_pair_ready_i,
  input logic      eq_bank_release_i
);

  localparam int unsigned CountW = 4;
  localparam logic [CountW-1:0] CountMax = '1;

  // The pair store is data-independent, so only the watched pair carries a nonzero value
  localparam pair_cmd_t Marker = pair_cmd_t'(1);

  logic pair_space;
  logic qr_bank_valid;
  logic qr_bank;
  logic eq_pair_valid;
  eq_pair_t eq_pair;
  bank_state_e [NumBanks-1:0] bank_state;
  logic qr_grant;
  logic idle;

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
    .qr_bank_done_i   (qr_bank_done_i),
    .eq_pair_valid_o  (eq_pair_valid),
    .eq_pair_o        (eq_pair),
    .eq_pair_ready_i  (eq_pair_ready_i),
    .eq_bank_release_i(eq_bank_release_i),
    .bank_state_o     (bank_state),
    .qr_grant_o       (qr_grant),
    .idle_o           (idle)
  );

  logic grant;
  logic eq_fire;
  logic any_writing;
  logic any_reading;
  logic any_free;
  logic any_full;

  assign grant = qr_bank_valid && qr_bank_ready_i;
  assign eq_fire = eq_pair_valid && eq_pair_ready_i;
  assign any_writing = (bank_state[0] == BANK_QR_WRITING) || (bank_state[1] == BANK_QR_WRITING);
  assign any_reading = (bank_state[0] == BANK_EQ_READING) || (bank_state[1] == BANK_EQ_READING);
  assign any_free = (bank_state[0] == BANK_FREE) || (bank_state[1] == BANK_FREE);
  assign any_full = (bank_state[0] == BANK_FULL) || (bank_state[1] == BANK_FULL);

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Watch one pair, chosen freely, from its push to the equalizer
  logic [CountW-1:0] watch_q;
  logic [CountW-1:0] pushes_q;
  logic [CountW-1:0] grants_q;
  logic [CountW-1:0] eq_takes_q;
  logic watched_bank_q;
  bank_state_e [NumBanks-1:0] prev_state_q;
  logic prev_clear_q;
  logic prev_valid_q;
  logic oldest_reading_q;
  logic prev_release_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
    prev_state_q <= bank_state;
    prev_clear_q <= clear_i;
    prev_valid_q <= rst_ni;
    prev_release_q <= eq_bank_release_i;
    if (eq_fire && !any_reading) begin
      oldest_reading_q <= eq_pair.bank;
    end else if (eq_bank_release_i) begin
      oldest_reading_q <= !oldest_reading_q;
    end
    if (!rst_ni || clear_i) begin
      pushes_q <= '0;
      grants_q <= '0;
      eq_takes_q <= '0;
    end else begin
      if (pair_push_i && (pushes_q != CountMax)) pushes_q <= pushes_q + 1'b1;
      if (grant && (grants_q != CountMax)) grants_q <= grants_q + 1'b1;
      if (eq_fire && (eq_takes_q != CountMax)) eq_takes_q <= eq_takes_q + 1'b1;
      if (grant && (grants_q == watch_q)) watched_bank_q <= qr_bank;
    end
  end

  // Environment: pushes only with space, done and release only for a bank in the right state
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (pair_push_i) assume (pair_space && !clear_i);
    assume (pair_i == (((pushes_q == watch_q) && (watch_q != CountMax)) ? Marker : '0));
    if (qr_bank_done_i) assume (any_writing && !clear_i);
    if (eq_bank_release_i) assume (any_reading && !clear_i);
  end

  function automatic logic legal_step(bank_state_e from, bank_state_e to);
    return (to == from) || (to == bank_state_e'(2'(from) + 2'd1));
  endfunction

  // Ownership and order
  always_comb begin
    if (rst_ni && !first_q) begin
      if (grant) assert (bank_state[qr_bank] == BANK_FREE);
      if (eq_fire) assert (bank_state[eq_pair.bank] == BANK_FULL);
      assert (!((bank_state[0] == BANK_QR_WRITING) && (bank_state[1] == BANK_QR_WRITING)));
      if (prev_valid_q && !prev_clear_q) begin
        assert (legal_step(prev_state_q[0], bank_state[0]));
        assert (legal_step(prev_state_q[1], bank_state[1]));
      end
      if (eq_fire && (eq_takes_q != CountMax)) begin
        assert ((eq_pair.pair == Marker) == (eq_takes_q == watch_q));
      end
      if (eq_fire && (eq_takes_q == watch_q) && (watch_q != CountMax)) begin
        assert (eq_pair.bank == watched_bank_q);
      end
      if (prev_valid_q && !prev_clear_q && prev_release_q) begin
        assert (bank_state[!oldest_reading_q] == BANK_FREE);
      end
      if (any_full) assert (eq_pair_valid);
      if (any_free && !any_writing && (grants_q < pushes_q) && (pushes_q != CountMax)) begin
        assert (qr_bank_valid);
      end
      if (grants_q != CountMax) assert (grants_q <= pushes_q);
      if (eq_takes_q != CountMax) assert (eq_takes_q <= grants_q);
    end
  end

  // Reach both banks in use by the equalizer
  always_comb begin
    if (rst_ni && !first_q) begin
      cover ((bank_state[0] == BANK_EQ_READING) && (bank_state[1] == BANK_EQ_READING));
      cover ((bank_state[0] == BANK_FULL) && (bank_state[1] == BANK_QR_WRITING) && eq_fire);
    end
  end

endmodule
