// IQ reads

`include "oyx_assert.svh"

module oyx_job_iq
  import oyx_pkg::*;
  import oyx_dma_pkg::CmdQueueDepth;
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

    // Progress of the pair side
    input logic [NumSlots-1:0][PrbW-1:0] pair_pos_i,
    input logic [NumSlots-1:0]           pair_done_i,

    // IQ read commands
    output logic    iq_cmd_valid_o,
    output rd_cmd_t iq_cmd_o,
    input  logic    iq_cmd_ready_i,
    input  logic    iq_cmd_issued_i,

    // Position and end of a job on this side
    output logic             prb_start_o,
    output logic  [PrbW-1:0] prb_o,
    output logic             done_o,
    output slot_t            slot_o,
    output logic             idle_o
);

  localparam int unsigned QueuedW = $clog2(CmdQueueDepth + 2);

  typedef enum logic [1:0] {
    IQ_IDLE,
    IQ_PREROLL,
    IQ_CMD
  } iq_state_e;

  iq_state_e state_q, state_d;
  slot_t slot_q;
  logic [PrbW-1:0] prb_q;
  logic [PrbW-1:0] remaining_q;
  logic [SymW-1:0] sym_q;
  logic [SymW-1:0] last_sym_q;
  logic [CmdBeatsW-1:0] beats_q;
  logic hold_q;
  logic killed_q;
  addr_t row_q;
  addr_t cur_q;
  logic issued_q;
  logic [QueuedW-1:0] queued_q;

  job_ctx_t ctx;
  job_ctx_t load_ctx;
  logic load;
  logic offset_busy;
  addr_t offset;
  logic boundary;
  logic killed;
  logic blocked;
  logic wait_issue;
  logic finish_killed;
  logic cmd_fire;
  logic last_sym;
  logic last_prb;
  logic [CmdBeatsW-1:0] load_beats;

  assign ctx = ctx_i[slot_q];
  assign load_ctx = ctx_i[job_slot_i];
  assign load = (state_q == IQ_IDLE) && job_valid_i;
  assign job_ready_o = load;

  // Locate the first PRB
  oyx_job_offset u_offset (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .start_i (load),
      .base_i  (load_ctx.iq_base),
      .stride_i(load_ctx.iq_prb_stride),
      .index_i (load_ctx.prb_start),
      .busy_o  (offset_busy),
      .addr_o  (offset)
  );

  // Size a symbol of RePerPrb REs at a pitch of M rounded up to a power of two
  always_comb begin
    if ((MaxM > SamplesPerBeat) && (load_ctx.m > DimW'(SamplesPerBeat))) begin
      load_beats = CmdBeatsW'(iq_block_beats(2 * SamplesPerBeat));
    end else if (load_ctx.m > DimW'(4)) begin
      load_beats = CmdBeatsW'(iq_block_beats(SamplesPerBeat));
    end else if (load_ctx.m > DimW'(2)) begin
      load_beats = CmdBeatsW'(iq_block_beats(4));
    end else if (load_ctx.m == DimW'(2)) begin
      load_beats = CmdBeatsW'(iq_block_beats(2));
    end else begin
      load_beats = CmdBeatsW'(iq_block_beats(1));
    end
  end

  // A killed job finishes its PRB, then follows the pair side and stops where the pair side ended
  assign boundary = (state_q == IQ_CMD) && !hold_q;
  assign killed = killed_q || (boundary && kill_i[slot_q]);
  assign blocked = killed && (sym_q == '0) && (prb_q >= pair_pos_i[slot_q]);
  assign finish_killed = boundary && blocked && pair_done_i[slot_q];

  // Hold the first command of a PRB until every accepted command has reached the AR channel.
  // The offer commits the PRB, and a kill may take only one PRB past the last IQ address.
  assign wait_issue = (sym_q == '0) && (queued_q != '0);

  assign iq_cmd_valid_o = (state_q == IQ_CMD) && !blocked && !wait_issue;
  assign iq_cmd_o.slot = slot_q;
  assign iq_cmd_o.addr = cur_q;
  assign iq_cmd_o.beats = beats_q;
  assign iq_cmd_o.is_noise = 1'b0;
  assign iq_cmd_o.is_cov = 1'b0;
  assign iq_cmd_o.w = '0;
  assign iq_cmd_o.killed = killed;

  assign cmd_fire = iq_cmd_valid_o && iq_cmd_ready_i;
  assign last_sym = sym_q == last_sym_q;
  assign last_prb = remaining_q == PrbW'(1);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      IQ_IDLE: begin
        if (load) begin
          state_d = IQ_PREROLL;
        end
      end
      IQ_PREROLL: begin
        if (!offset_busy) begin
          state_d = IQ_CMD;
        end
      end
      IQ_CMD: begin
        if (finish_killed || (cmd_fire && last_sym && last_prb)) begin
          state_d = IQ_IDLE;
        end
      end
      default: begin
        state_d = IQ_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IQ_IDLE;
      hold_q <= 1'b0;
      killed_q <= 1'b0;
      slot_q <= '0;
      sym_q <= '0;
      remaining_q <= '0;
      issued_q <= 1'b0;
      queued_q <= '0;
    end else if (clear_i) begin
      state_q <= IQ_IDLE;
      hold_q <= 1'b0;
      killed_q <= 1'b0;
      slot_q <= '0;
      sym_q <= '0;
      remaining_q <= '0;
      issued_q <= 1'b0;
      queued_q <= '0;
    end else begin
      state_q  <= state_d;
      hold_q   <= iq_cmd_valid_o && !iq_cmd_ready_i;

      // Count accepted commands until the cycle after their AR request
      issued_q <= iq_cmd_issued_i;
      queued_q <= queued_q + QueuedW'(cmd_fire) - QueuedW'(issued_q);
      if (load) begin
        slot_q   <= job_slot_i;
        killed_q <= 1'b0;
      end else if (state_q == IQ_CMD) begin
        killed_q <= killed;
      end

      // Step symbols, then PRBs
      if (load) begin
        remaining_q <= load_ctx.prb_count;
      end
      if ((state_q == IQ_PREROLL) && !offset_busy) begin
        sym_q <= '0;
      end
      if (cmd_fire) begin
        if (last_sym) begin
          sym_q <= '0;
          remaining_q <= remaining_q - 1'b1;
        end else begin
          sym_q <= sym_q + 1'b1;
        end
      end
    end
  end

  // Step addresses with the symbols
  always_ff @(posedge clk_i) begin
    if (load) begin
      prb_q <= load_ctx.prb_start;
      last_sym_q <= load_ctx.s - 1'b1;
      beats_q <= load_beats;
    end

    if ((state_q == IQ_PREROLL) && !offset_busy) begin
      row_q <= offset;
      cur_q <= offset;
    end

    if (cmd_fire) begin
      if (last_sym) begin
        prb_q <= prb_q + 1'b1;
        row_q <= row_q + ctx.iq_prb_stride;
        cur_q <= row_q + ctx.iq_prb_stride;
      end else begin
        cur_q <= cur_q + ctx.iq_sym_stride;
      end
    end
  end

  // Fields used elsewhere
  logic unused;
  assign unused = ^{ctx, load_ctx};

  // A PRB is committed once its first command is offered, because the offer is never withdrawn
  assign prb_start_o = iq_cmd_valid_o && (sym_q == '0);
  assign prb_o = prb_q;
  assign done_o = (state_q == IQ_CMD) && (state_d == IQ_IDLE);
  assign slot_o = slot_q;
  assign idle_o = state_q == IQ_IDLE;

  `OYX_ASSERT(state_legal_a, state_q inside {IQ_IDLE, IQ_PREROLL, IQ_CMD})
  `OYX_ASSERT_STABLE(iq_cmd_stable_a, iq_cmd_valid_o, iq_cmd_ready_i, iq_cmd_o)
  `OYX_ASSERT(iq_cmd_item_a, iq_cmd_valid_o |-> (32'(iq_cmd_o.beats) <= IqBlockBeats))
  `OYX_ASSERT_NEVER(issued_unqueued_a, issued_q && (queued_q == '0))
  `OYX_ASSERT_NEVER(queued_overflow_a,
                    cmd_fire && !issued_q && (queued_q == QueuedW'(CmdQueueDepth + 1)))

`ifndef SYNTHESIS
  // Killed-job IQ bound
  localparam int unsigned TrackDepth = 1 << QueuedW;

  slot_t [TrackDepth-1:0]           track_slot_q;
  logic  [TrackDepth-1:0][PrbW-1:0] track_prb_q;
  logic  [   QueuedW-1:0]           track_head_q;
  logic  [   QueuedW-1:0]           track_tail_q;
  logic  [  NumSlots-1:0][  PrbW:0] bound_q;
  slot_t                            sent_slot;
  logic  [      PrbW-1:0]           sent_prb;
  logic  [  NumSlots-1:0]           kill_last_q;
  logic  [  NumSlots-1:0][PrbW-1:0] pair_last_q;
  logic  [  NumSlots-1:0]           reach_held_q;
  logic  [  NumSlots-1:0][PrbW-1:0] reach_q;
  logic  [  NumSlots-1:0][PrbW-1:0] reach;

  // Follow each accepted command to the cycle in which its last AR burst is valid
  assign sent_slot = track_slot_q[track_head_q];
  assign sent_prb  = track_prb_q[track_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_head_q <= '0;
      track_tail_q <= '0;
      bound_q      <= '0;
    end else if (clear_i) begin
      track_head_q <= '0;
      track_tail_q <= '0;
      bound_q      <= '0;
    end else begin
      if (cmd_fire) begin
        track_tail_q <= track_tail_q + 1'b1;
      end
      if (issued_q) begin
        track_head_q <= track_head_q + 1'b1;
      end

      // Allow the first PRB until an IQ address of the job is on the bus
      if (state_q == IQ_PREROLL) begin
        bound_q[slot_q] <= {1'b0, prb_q};
      end

      // Move the bound one PRB past each address issued before the kill
      if (issued_q && !kill_i[sent_slot]) begin
        bound_q[sent_slot] <= {1'b0, sent_prb} + 1'b1;
      end
    end
  end

  // Freeze the pair side's reach at its first step made while kill_i is high. That step hands
  // over the pair whose H reads began before the kill, if one was in progress. A pair started
  // later stops at the IQ side's position, so counting its step would let the IQ reads widen
  // their own bound.
  for (genvar s = 0; s < NumSlots; s++) begin : gen_reach
    assign reach[s] = reach_held_q[s] ? reach_q[s] : pair_pos_i[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kill_last_q[s]  <= 1'b0;
        pair_last_q[s]  <= '0;
        reach_held_q[s] <= 1'b0;
        reach_q[s]      <= '0;
      end else begin
        kill_last_q[s] <= kill_i[s];
        pair_last_q[s] <= pair_pos_i[s];
        if (!kill_i[s]) begin
          reach_held_q[s] <= 1'b0;
        end else if (kill_last_q[s] && (pair_pos_i[s] != pair_last_q[s]) && !reach_held_q[s]) begin
          reach_held_q[s] <= 1'b1;
          reach_q[s]      <= pair_pos_i[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      track_slot_q[track_tail_q] <= slot_q;
      track_prb_q[track_tail_q]  <= prb_q;
    end
  end

  // A command counts as issued in the first cycle of its last AR burst, and as issued after
  // the kill if kill_i is high then, which it is from the cycle after the kill cause. The pair
  // side may lead, and the job may then also read the IQ of every PRB whose H it had requested.
  `OYX_ASSERT(
      killed_iq_bound_a,
      !(issued_q && kill_i[sent_slot]) || ({1'b0, sent_prb} <= bound_q[sent_slot]) || (sent_prb < reach[sent_slot]))
  `OYX_ASSERT(track_matches_queued_a, QueuedW'(track_tail_q - track_head_q) == queued_q)
`endif

endmodule
