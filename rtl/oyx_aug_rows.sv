// Staging reader

`include "oyx_assert.svh"

module oyx_aug_rows
  import oyx_pkg::*;
  import oyx_aug_pkg::*;
#(
    parameter int unsigned BeatSlots = 4,
    parameter bit          NoiseItem = 1'b0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    // Beats to fetch, one task at a time
    input  logic                      fetch_valid_i,
    input  ring_ptr_t                 fetch_base_i,
    input  logic       [  FetchW-1:0] fetch_beats_i,
    output logic                      fetch_ready_o,
    // Staging RAM read port, data in the cycle after the grant
    output logic                      mem_req_o,
    output ring_ptr_t                 mem_addr_o,
    output logic                      mem_last_o,
    input  logic                      mem_gnt_i,
    input  logic       [AxiDataW-1:0] mem_data_i,
    input  logic                      mem_killed_i,
    // Rows of one task at a time
    input  logic                      task_valid_i,
    input  logic       [    DimW-1:0] task_m_i,
    input  logic       [    DimW-1:0] task_n_i,
    input  logic                      task_nodata_i,
    output logic                      task_ready_o,
    output logic                      row_valid_o,
    output stage_row_t                row_o,
    input  logic                      row_ready_i
);

  localparam int unsigned CountW = $clog2(BeatSlots + 1);
  localparam int unsigned OffsetW = $clog2(BeatElems);
  localparam int unsigned SpanW = OffsetW + 2;
  localparam int unsigned HeadW = $clog2(BeatSlots);

  typedef struct packed {
    logic killed;
    logic [AxiDataW-1:0] data;
  } entry_t;

  function automatic logic [HeadW-1:0] slot_add(logic [HeadW-1:0] slot, logic [1:0] step);
    logic [HeadW:0] sum;
    sum = (HeadW + 1)'(slot) + (HeadW + 1)'(step);
    if (sum >= (HeadW + 1)'(BeatSlots)) begin
      sum = sum - (HeadW + 1)'(BeatSlots);
    end
    slot_add = sum[HeadW-1:0];
  endfunction

  // Fetch side
  logic                   fetch_active_d;
  logic                   fetch_active_q;
  ring_ptr_t              fetch_ptr_d;
  ring_ptr_t              fetch_ptr_q;
  logic      [FetchW-1:0] fetch_left_d;
  logic      [FetchW-1:0] fetch_left_q;
  logic                   granted_q;
  logic                   fetch_load;
  logic                   fetch_room;

  // Beat queue
  entry_t                 queue_q        [BeatSlots];
  logic      [ HeadW-1:0] head_q;
  logic      [ HeadW-1:0] tail_q;
  logic      [CountW-1:0] count_q;
  logic      [       1:0] pop;
  entry_t                 oldest;
  entry_t                 next;

  // Row side
  typedef enum logic [1:0] {
    ROWS_IDLE,
    ROWS_H,
    ROWS_NOISE
  } rows_state_e;

  rows_state_e                   state_d;
  rows_state_e                   state_q;
  logic        [       DimW-1:0] rows_m_q;
  logic        [       DimW-1:0] rows_n_q;
  logic                          nodata_q;
  logic        [       DimW-2:0] idx_d;
  logic        [       DimW-2:0] idx_q;
  logic        [    OffsetW-1:0] offset_d;
  logic        [    OffsetW-1:0] offset_q;
  logic                          killed_d;
  logic                          killed_q;
  logic        [      SpanW-1:0] span;
  logic                          need_two;
  logic                          have_beats;
  logic                          last_row;
  logic                          row_fire;
  cplx16_t     [2*BeatElems-2:0] window;
  cplx16_t     [  BeatElems-1:0] aligned;

  // Load a task and step through its beats
  assign fetch_room = (32'(count_q) + 32'(granted_q)) < BeatSlots;
  assign mem_req_o = fetch_active_q && (fetch_left_q != '0) && fetch_room;
  assign mem_addr_o = fetch_ptr_q;
  assign mem_last_o = (fetch_left_q == FetchW'(1));
  assign fetch_ready_o = !fetch_active_q || (mem_gnt_i && mem_last_o);
  assign fetch_load = fetch_valid_i && fetch_ready_o;

  always_comb begin
    fetch_active_d = fetch_active_q;
    fetch_ptr_d = fetch_ptr_q;
    fetch_left_d = fetch_left_q;

    if (mem_gnt_i) begin
      fetch_ptr_d  = (fetch_ptr_q == ring_ptr_t'(RingDepth - 1)) ? '0 : fetch_ptr_q + 1'b1;
      fetch_left_d = fetch_left_q - 1'b1;
      if (mem_last_o) begin
        fetch_active_d = 1'b0;
      end
    end

    if (fetch_load) begin
      fetch_active_d = (fetch_beats_i != '0);
      fetch_ptr_d = fetch_base_i;
      fetch_left_d = fetch_beats_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_ptr_q <= '0;
      fetch_left_q <= '0;
      granted_q <= 1'b0;
    end else if (clear_i) begin
      fetch_active_q <= 1'b0;
      fetch_ptr_q <= '0;
      fetch_left_q <= '0;
      granted_q <= 1'b0;
    end else begin
      fetch_active_q <= fetch_active_d;
      fetch_ptr_q <= fetch_ptr_d;
      fetch_left_q <= fetch_left_d;
      granted_q <= mem_gnt_i;
    end
  end

  // Append returned beats and drop consumed ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= slot_add(head_q, pop);
      tail_q  <= slot_add(tail_q, {1'b0, granted_q});
      count_q <= count_q - CountW'(pop) + CountW'(granted_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted_q) begin
      queue_q[tail_q].killed <= mem_killed_i;
      queue_q[tail_q].data   <= mem_data_i;
    end
  end

  assign oldest = queue_q[head_q];
  assign next   = queue_q[slot_add(head_q, 2'd1)];

  // Cut one row out of the two oldest beats, shifting by 4, 2 and 1 elements
  always_comb begin
    cplx16_t [BeatElems+2:0] by4;
    cplx16_t [  BeatElems:0] by2;
    by4 = offset_q[2] ? window[4+:BeatElems+3] : window[0+:BeatElems+3];
    by2 = offset_q[1] ? by4[2+:BeatElems+1] : by4[0+:BeatElems+1];
    aligned = offset_q[0] ? by2[1+:BeatElems] : by2[0+:BeatElems];
  end

  assign window = {next.data[AxiDataW-33:0], oldest.data};
  assign span = SpanW'(offset_q) + SpanW'(rows_n_q);
  assign need_two = span > SpanW'(BeatElems);
  assign have_beats = nodata_q || ((count_q != '0) && (!need_two || (count_q > CountW'(1))));
  assign last_row = (DimW'(idx_q) == rows_m_q - 1'b1);

  always_comb begin
    row_o = '0;
    row_o.idx = idx_q;
    row_o.n = rows_n_q;
    row_o.last = (state_q == ROWS_H) && last_row;
    row_o.noise = (state_q == ROWS_NOISE);
    row_o.killed = killed_q || (!nodata_q && oldest.killed);
    if (!nodata_q) begin
      if (state_q == ROWS_NOISE) begin
        row_o.lanes[0] = window[0];
      end else begin
        for (int j = 0; j < MaxN; j++) begin
          if (j < 32'(rows_n_q)) begin
            row_o.lanes[j] = aligned[j];
          end
        end
      end
    end
  end

  assign row_valid_o = (state_q == ROWS_H && have_beats) ||
      (state_q == ROWS_NOISE && (nodata_q || count_q != '0));
  assign row_fire = row_valid_o && row_ready_i;
  assign task_ready_o = (state_q == ROWS_IDLE);

  always_comb begin
    state_d = state_q;
    idx_d = idx_q;
    offset_d = offset_q;
    killed_d = killed_q;
    pop = 2'd0;

    unique case (state_q)
      ROWS_IDLE: begin
        if (task_valid_i) begin
          state_d = ROWS_H;
          idx_d = '0;
          offset_d = '0;
          killed_d = 1'b0;
        end
      end
      ROWS_H: begin
        if (row_fire) begin
          idx_d = idx_q + 1'b1;
          offset_d = OffsetW'(span);
          killed_d = row_o.killed || (!nodata_q && need_two && next.killed);
          if (!nodata_q) begin
            pop = (span >= SpanW'(BeatElems)) ? 2'd1 : 2'd0;
          end
          if (last_row) begin
            offset_d = '0;
            state_d  = NoiseItem ? ROWS_NOISE : ROWS_IDLE;
            if (!nodata_q) begin
              pop = need_two ? 2'd2 : 2'd1;
            end
          end
        end
      end
      ROWS_NOISE: begin
        if (row_fire) begin
          state_d = ROWS_IDLE;
          pop = nodata_q ? 2'd0 : 2'd1;
        end
      end
      default: begin
        state_d = ROWS_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ROWS_IDLE;
      idx_q <= '0;
      offset_q <= '0;
      killed_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= ROWS_IDLE;
      idx_q <= '0;
      offset_q <= '0;
      killed_q <= 1'b0;
    end else begin
      state_q <= state_d;
      idx_q <= idx_d;
      offset_q <= offset_d;
      killed_q <= killed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (task_valid_i && task_ready_o) begin
      rows_m_q <= task_m_i;
      rows_n_q <= task_n_i;
      nodata_q <= task_nodata_i;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic row_stalled;
  logic shape_ok;

  assign row_stalled = row_valid_o && !row_ready_i && !clear_i;
  assign shape_ok = (rows_m_q != '0) && (rows_n_q != '0) && (32'(rows_m_q) <= MaxM) &&
      (32'(rows_n_q) <= MaxN);

  `OYX_ASSERT(QueueInRange, 32'(count_q) + 32'(granted_q) <= BeatSlots)
  `OYX_ASSERT_NEVER(PopUnderflow, 32'(pop) > 32'(count_q))
  `OYX_ASSERT_NEVER(GrantWithoutRequest, mem_gnt_i && !mem_req_o)
  `OYX_ASSERT(TaskShape, (state_q != ROWS_IDLE) |-> shape_ok)
  `OYX_ASSERT(RowHeld, row_stalled |=> row_valid_o && $stable(row_o))
`endif

endmodule
