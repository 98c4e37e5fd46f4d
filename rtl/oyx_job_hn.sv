// Task pairs and H and noise reads

`include "oyx_assert.svh"

module oyx_job_hn
  import oyx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Started jobs in order
    input  logic                    job_valid_i,
    input  slot_t                   job_slot_i,
    output logic                    job_ready_o,
    input  job_ctx_t [NumSlots-1:0] ctx_i,
    input  logic     [NumSlots-1:0] kill_i,

    // Progress of the IQ side
    input logic [NumSlots-1:0][PrbW-1:0] iq_pos_i,

    // W slots of IRC PRBs
    input logic   wslot_free_valid_i,
    input wslot_t wslot_free_i,

    // H, noise and covariance read commands
    output logic    hn_cmd_valid_o,
    output rd_cmd_t hn_cmd_o,
    input  logic    hn_cmd_ready_i,

    // Pairs to aug
    output logic      pair_valid_o,
    output pair_cmd_t pair_o,
    input  logic      pair_ready_i,
    input  logic      pair_space_i,
    input  logic      qr_grant_i,

    // Position and end of a job on this side
    output logic  [PrbW-1:0] next_prb_o,
    output logic             done_o,
    output slot_t            done_slot_o,
    output logic             idle_o,
    output logic             wslot_idle_o
);

  // An IRC pair goes one pair further ahead, because its covariance read, factor and
  // whitening take longer than the two pairs of an MMSE job cover. Past 8 antennas the
  // factor of a PRB outlasts a pair, and IRC goes two pairs further.
  localparam int unsigned MaxAhead = 2;
  localparam int unsigned MaxAheadIrc = (IrcMaxM > 8) ? 4 : 3;
  localparam int unsigned AheadW = $clog2(MaxAheadIrc + 1);
  localparam int unsigned ProductW = 2 * DimW;

  typedef enum logic [2:0] {
    HN_IDLE,
    HN_PREROLL,
    HN_START,
    HN_CMD,
    HN_PAIR
  } hn_state_e;

  hn_state_e state_q, state_d;
  slot_t slot_q;
  logic two_occ_q;
  logic irc_q;
  logic [PrbW-1:0] prb_q;
  logic [PrbW-1:0] remaining_q;
  logic [CmdBeatsW-1:0] h_beats_q;
  logic [CmdBeatsW-1:0] cov_beats_q;
  wref_t [1:0] w_q;
  logic [1:0] cmd_index_q;
  logic two_tasks_q;
  logic last_pair_q;
  logic pair_killed_q;
  logic cmd_killed_q;
  logic [1:0] pair_span_q;
  logic [AheadW-1:0] ahead_q;
  addr_t h_prb_q;
  addr_t h_cur_q;
  addr_t n_cur_q;

  job_ctx_t ctx;
  job_ctx_t load_ctx;
  logic load;
  logic offset_busy;
  logic h_offset_busy;
  logic n_offset_busy;
  addr_t h_offset;
  addr_t n_offset;
  logic start_pair;
  logic end_killed;
  logic cmd_fire;
  logic pair_fire;
  logic [ProductW-1:0] h_words;
  logic [ProductW-1:0] cov_words;
  logic h_cmd;
  logic second_prb;
  logic [1:0] next_index;
  logic w_need;
  logic w_need_two;
  logic w_enough;
  logic w_one_free;
  logic w_two_free;
  wslot_t w_first;
  wslot_t w_second;
  logic iq_short;
  logic two_tasks;
  logic [1:0] pair_span;
  wref_t [1:0] w_next;

  assign ctx = ctx_i[slot_q];
  assign load_ctx = ctx_i[job_slot_i];
  assign load = (state_q == HN_IDLE) && job_valid_i;
  assign job_ready_o = load;

  // Locate the first PRB
  oyx_job_offset u_h_offset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .start_i (load),
      .base_i  (load_ctx.h_base),
      .stride_i(load_ctx.h_prb_stride),
      .index_i (load_ctx.prb_start),
      .busy_o  (h_offset_busy),
      .addr_o  (h_offset)
  );

  oyx_job_offset u_n_offset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .start_i (load),
      .base_i  (load_ctx.noise_base),
      .stride_i(load_ctx.noise_prb_stride),
      .index_i (load_ctx.prb_start),
      .busy_o  (n_offset_busy),
      .addr_o  (n_offset)
  );

  assign offset_busy = h_offset_busy || n_offset_busy;

  // Size an H read in beats of eight samples, a covariance read in beats of four entries
  assign h_words = load_ctx.m * load_ctx.n + ProductW'(7);
  assign cov_words = ProductW'(load_ctx.m) * (ProductW'(load_ctx.m) + ProductW'(1)) + ProductW'(7);

  // Steps of a pair: H, noise, H, noise for MMSE; covariance, H, covariance, H for IRC with one
  // occasion; covariance, H, H for IRC with two occasions, which skips step 2
  assign h_cmd = cmd_index_q[0] ^ !irc_q;
  assign second_prb = cmd_index_q[1] && !two_occ_q;
  assign next_index = (irc_q && two_occ_q && (cmd_index_q == 2'd1)) ? 2'd3 : cmd_index_q + 1'b1;

  // Form the command of the current step
  assign hn_cmd_valid_o = state_q == HN_CMD;
  assign hn_cmd_o.slot = slot_q;
  assign hn_cmd_o.addr = h_cmd ? h_cur_q : n_cur_q;
  assign hn_cmd_o.beats = h_cmd ? h_beats_q : (irc_q ? cov_beats_q : CmdBeatsW'(1));
  assign hn_cmd_o.is_noise = !h_cmd && !irc_q;
  assign hn_cmd_o.is_cov = !h_cmd && irc_q;
  assign hn_cmd_o.w = second_prb ? w_q[1] : w_q[0];
  assign hn_cmd_o.killed = cmd_killed_q;

  // Form the pair
  assign pair_valid_o = (state_q == HN_PAIR) && pair_space_i;
  assign pair_o.slot = slot_q;
  assign pair_o.prb = prb_q;
  assign pair_o.two_tasks = two_tasks_q;
  assign pair_o.eoj = last_pair_q;
  assign pair_o.killed = pair_killed_q;
  assign pair_o.w = w_q;

  // Size the next pair. A killed pair stops at the last PRB whose IQ was requested, because
  // its second PRB would take the H and IQ reads one PRB past the bound of a kill.
  assign iq_short = kill_i[slot_q] && ((prb_q + PrbW'(1)) >= iq_pos_i[slot_q]);
  assign two_tasks = two_occ_q || ((remaining_q > PrbW'(1)) && !iq_short);
  assign pair_span = (!two_occ_q && two_tasks) ? 2'd2 : 2'd1;

  // A killed job keeps sending pairs with data while the IQ side has reads committed beyond them,
  // so that the equalizer consumes every IQ block, then ends on one pair without data
  assign end_killed = kill_i[slot_q] && (prb_q >= iq_pos_i[slot_q]);

  // Take a W slot for each PRB of an IRC pair that starts alive, waiting while too few are free
  assign w_need = irc_q && !kill_i[slot_q];
  assign w_need_two = !two_occ_q && two_tasks;
  assign w_enough = w_need_two ? w_two_free : w_one_free;

  assign start_pair = (state_q == HN_START)
      && (ahead_q < (irc_q ? AheadW'(MaxAheadIrc) : AheadW'(MaxAhead)))
      && (!w_need || w_enough);

  oyx_job_wslot u_wslot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .take_i      (start_pair && w_need),
      .take_two_i  (w_need_two),
      .one_free_o  (w_one_free),
      .two_free_o  (w_two_free),
      .first_o     (w_first),
      .second_o    (w_second),
      .free_valid_i(wslot_free_valid_i),
      .free_i      (wslot_free_i),
      .idle_o      (wslot_idle_o)
  );

  // Zero the slot of a reference that takes no W slot, so that it does not follow the allocator
  assign w_next[0].valid = w_need;
  assign w_next[0].idx = w_need ? w_first : '0;
  assign w_next[1].valid = w_need && (two_occ_q || two_tasks);
  assign w_next[1].idx = !w_next[1].valid ? '0 : (two_occ_q ? w_first : w_second);

  assign cmd_fire = hn_cmd_valid_o && hn_cmd_ready_i;
  assign pair_fire = pair_valid_o && pair_ready_i;

  // Step through the pair
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HN_IDLE: begin
        if (load) begin
          state_d = HN_PREROLL;
        end
      end
      HN_PREROLL: begin
        if (!offset_busy) begin
          state_d = HN_START;
        end
      end
      HN_START: begin
        if (start_pair) begin
          state_d = end_killed ? HN_PAIR : HN_CMD;
        end
      end
      HN_CMD: begin
        if (cmd_fire && (cmd_index_q == 2'd3 || (cmd_index_q == 2'd1 && !two_tasks_q))) begin
          state_d = HN_PAIR;
        end
      end
      HN_PAIR: begin
        if (pair_fire) begin
          state_d = last_pair_q ? HN_IDLE : HN_START;
        end
      end
      default: begin
        state_d = HN_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HN_IDLE;
      ahead_q <= '0;
      slot_q <= '0;
      remaining_q <= '0;
      cmd_index_q <= '0;
      last_pair_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= HN_IDLE;
      ahead_q <= '0;
      slot_q <= '0;
      remaining_q <= '0;
      cmd_index_q <= '0;
      last_pair_q <= 1'b0;
    end else begin
      state_q <= state_d;
      ahead_q <= ahead_q + AheadW'(start_pair) - AheadW'(qr_grant_i);
      if (load) begin
        slot_q <= job_slot_i;
        remaining_q <= load_ctx.prb_count;
      end
      if (start_pair) begin
        cmd_index_q <= '0;
        last_pair_q <= end_killed || (remaining_q <= PrbW'(pair_span));
      end
      if (cmd_fire) begin
        cmd_index_q <= next_index;
      end
      if (pair_fire) begin
        remaining_q <= remaining_q - PrbW'(pair_span_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      two_occ_q <= load_ctx.two_occ;
      irc_q <= load_ctx.irc;
      prb_q <= load_ctx.prb_start;
      h_beats_q <= CmdBeatsW'(h_words[ProductW-1:3]);
      cov_beats_q <= CmdBeatsW'(cov_words[ProductW-1:3]);
    end

    if ((state_q == HN_PREROLL) && !offset_busy) begin
      h_prb_q <= h_offset;
      h_cur_q <= h_offset;
      n_cur_q <= n_offset;
    end

    if (start_pair) begin
      two_tasks_q   <= two_tasks && !end_killed;
      pair_span_q   <= end_killed ? 2'd0 : pair_span;
      pair_killed_q <= end_killed;
      cmd_killed_q  <= kill_i[slot_q];
      w_q           <= w_next;
    end

    // Step addresses by strides. Both occasions of an MMSE PRB read the same noise word, and a
    // covariance is read once per PRB.
    if (cmd_fire) begin
      if (h_cmd && !cmd_index_q[1]) begin
        h_cur_q <= h_cur_q + (two_occ_q ? ctx.h_occ_stride : ctx.h_prb_stride);
      end else if (h_cmd && two_occ_q) begin
        h_prb_q <= h_prb_q + ctx.h_prb_stride;
        h_cur_q <= h_prb_q + ctx.h_prb_stride;
      end else if (h_cmd) begin
        h_cur_q <= h_cur_q + ctx.h_prb_stride;
      end else if (irc_q || !two_occ_q || cmd_index_q[1]) begin
        n_cur_q <= n_cur_q + ctx.noise_prb_stride;
      end
    end

    if (pair_fire) begin
      prb_q <= prb_q + PrbW'(pair_span_q);
    end
  end

  // Fields used elsewhere
  logic unused;
  assign unused = ^{ctx, load_ctx, h_words[2:0], cov_words[2:0]};

  assign next_prb_o = prb_q + PrbW'(pair_span_q);
  assign done_o = pair_fire && last_pair_q;
  assign done_slot_o = slot_q;
  assign idle_o = (state_q == HN_IDLE) && (ahead_q == '0);

  `OYX_ASSERT(state_legal_a, state_q inside {HN_IDLE, HN_PREROLL, HN_START, HN_CMD, HN_PAIR})
  `OYX_ASSERT_NEVER(ahead_wraps_a, start_pair && !qr_grant_i && (ahead_q == AheadW'(MaxAheadIrc)))
  `OYX_ASSERT_NEVER(grant_without_pair_a, qr_grant_i && (ahead_q == '0))
  `OYX_ASSERT_STABLE(hn_cmd_stable_a, hn_cmd_valid_o, hn_cmd_ready_i, hn_cmd_o)
  `OYX_ASSERT_STABLE(pair_stable_a, pair_valid_o, pair_ready_i, pair_o)
  `OYX_ASSERT_NEVER(
      mmse_w_slot_a,
      (hn_cmd_valid_o && hn_cmd_o.w.valid && !irc_q) || (pair_valid_o && (pair_o.w[0].valid || pair_o.w[1].valid) && !irc_q))
  `OYX_ASSERT_NEVER(irc_noise_cmd_a, hn_cmd_valid_o && irc_q && hn_cmd_o.is_noise)
  `OYX_ASSERT_NEVER(killed_pair_w_slot_a, pair_valid_o && pair_o.killed && pair_o.w[0].valid)

endmodule
