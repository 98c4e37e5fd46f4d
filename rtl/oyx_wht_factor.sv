// Covariance factor and inverse

`include "oyx_assert.svh"

module oyx_wht_factor
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input job_ctx_t [NumSlots-1:0] ctx_i,

    // Covariance items in the staging ring
    input  logic                                 cov_valid_i,
    input  logic     [$clog2(WhtStageBeats)-1:0] cov_ptr_i,
    output logic                                 cov_take_o,
    output logic                                 cov_done_o,
    output logic                                 fread_valid_o,
    output logic     [$clog2(WhtStageBeats)-1:0] fread_ptr_o,
    input  rd_beat_t                             fread_data_i,

    // Reciprocal square roots
    output logic     rsq_req_valid_o,
    output rsq_req_t rsq_req_o,
    input  logic     rsq_req_ready_i,
    input  logic     rsq_rsp_valid_i,
    input  rsq_rsp_t rsq_rsp_i,

    // MAC array
    output logic     mac_req_valid_o,
    output mac_req_t mac_req_o,
    input  logic     mac_req_ready_i,
    input  logic     mac_rsp_valid_i,
    input  mac_rsp_t mac_rsp_i,

    // W store writes and the outcome of the slot
    output logic                     w_we_o,
    output logic      [MacLanes-1:0] w_wmask_o,
    output logic      [  WAddrW-1:0] w_waddr_o,
    output wword_t                   w_wdata_o,
    output logic                     done_valid_o,
    output wslot_t                   done_slot_o,
    output wfactor_t                 done_factor_o,
    output logic      [    DimW-1:0] done_m_o,
    output logic                     stat_valid_o,
    output wht_stat_t                stat_o,

    output logic idle_o
);

  localparam int unsigned PtrW = $clog2(WhtStageBeats);
  localparam int unsigned IdxW = DimW - 1;
  localparam int unsigned FloorW = 26;
  localparam int unsigned RowSumW = 28;
  localparam int unsigned LenW = 6;
  localparam int unsigned CountW = 4;
  localparam logic [4:0] ProductShift = 5'd21;
  localparam logic [4:0] RsqLatency = 5'd14;

  typedef enum logic [2:0] {
    OP_P,
    OP_PARTIAL,
    OP_PIVOT,
    OP_SQUARE,
    OP_L,
    OP_S,
    OP_T
  } op_e;

  // An operation on its way through the MAC array
  typedef struct packed {
    logic valid;
    logic dummy;
    logic crit;
    op_e kind;
    logic [IdxW-1:0] row;
    logic [IdxW-1:0] col;
    logic group;
    logic [MacLanes-1:0] lanes;
  } tag_t;

  typedef enum logic [3:0] {
    F_IDLE,
    F_META,
    F_SCAN,
    F_SCALE,
    F_FLOOR,
    F_PIVOT0,
    F_COLUMN,
    F_DRAIN,
    F_DIAG_ROW,
    F_DIAG_WAIT,
    F_DIAG_LOW,
    F_DIAG_HIGH,
    F_FINISH
  } fstate_e;

  typedef enum logic [1:0] {
    A_P1,
    A_PARTIAL,
    A_P,
    A_DONE
  } aphase_e;

  typedef enum logic [1:0] {
    G_LOW,
    G_HIGH,
    G_DONE
  } gphase_e;

  function automatic logic [PtrW-1:0] ring_add(logic [PtrW-1:0] ptr, logic [PtrW-1:0] step);
    logic [PtrW:0] sum;
    sum = (PtrW + 1)'(ptr) + (PtrW + 1)'(step);
    if (sum >= (PtrW + 1)'(WhtStageBeats)) begin
      sum = sum - (PtrW + 1)'(WhtStageBeats);
    end
    return sum[PtrW-1:0];
  endfunction

  function automatic logic [LenW-1:0] bit_length(logic [31:0] value);
    bit_length = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
  endfunction

  // Entry (m, n) of the covariance item
  function automatic logic [5:0] tri_index(logic [IdxW-1:0] m, logic [IdxW-1:0] n);
    return ((6'(m) * (6'(m) + 1'b1)) >> 1) + 6'(n);
  endfunction

  // PRB state
  fstate_e state_q;
  logic [PtrW-1:0] base_q;
  slot_t slot_q;
  wref_t w_q;
  logic killed_q;
  logic [DimW-1:0] m_q;
  logic [IdxW-1:0] last_row;
  logic [EW-1:0] e_q;
  logic [FloorW-1:0] fl_q;
  logic signed [31:0] dmax_q;
  wmode_e mode_q;
  logic floored_q;
  logic diag_rule_q;
  logic [RowSumW-1:0] wsum_q;
  logic [RowSumW-1:0] row_acc_q;

  assign last_row = IdxW'(m_q - 1'b1);

  // Start reads: meta beat, then the diagonal
  logic scan_read;
  logic [DimW-1:0] scan_issue_q;
  logic [IdxW-1:0] scan_got_q;
  logic [1:0] scan_pos_q;
  logic scan_rd_q;
  logic meta_rd_q;

  // Column of L in progress
  logic [IdxW-1:0] col_q;
  aphase_e a_phase_q;
  logic [IdxW-1:0] a_row_q;
  gphase_e rest_phase_q;
  logic crit_sent_q;
  logic crit_done_q;
  logic square_sent_q;
  logic partial_done_q;
  logic p1_done_q;
  logic [CountW-1:0] p_open_q;
  logic [CountW-1:0] rest_open_q;
  logic has_next;

  assign has_next = (col_q != last_row);

  // Row of W in progress, at most one behind the column
  logic [IdxW-1:0] wrow_q;
  gphase_e s_phase_q;
  gphase_e t_phase_q;
  logic [CountW-1:0] s_open_q;
  logic [CountW-1:0] t_open_q;
  logic [CountW-1:0] t_rsp_open_q;
  logic wdiag_done_q;
  logic w_all_done_q;
  logic sum_pending_q;

  // Pivots: current column, the previous one for the W row, and the next one
  logic [3:0] u_cur_q;
  logic [RsqW-1:0] y_cur_q;
  logic y_cur_valid_q;
  logic [3:0] u_prev_q;
  logic [RsqW-1:0] y_prev_q;
  logic [3:0] u_next_q;
  logic [RsqW-1:0] y_next_q;
  logic y_next_valid_q;
  logic pivot_done_q;
  logic indefinite_q;
  logic rsq_pending_q;
  logic rsq_open_q;
  logic rsq_for_next_q;
  logic [RsqW-1:0] rsq_x_q;
  logic rsq_rsp;

  assign rsq_rsp = rsq_rsp_valid_i && (rsq_rsp_i.client == 2'(RsqClientWht));

  logic w_on_col;
  logic [3:0] u_w;
  logic [RsqW-1:0] y_w;
  logic y_w_valid;

  assign w_on_col = (wrow_q == col_q);
  assign u_w = w_on_col ? u_cur_q : u_prev_q;
  assign y_w = w_on_col ? y_cur_q : y_prev_q;
  assign y_w_valid = w_on_col ? y_cur_valid_q : 1'b1;

  // Operation being issued
  logic op_busy_q;
  op_e op_kind_q;
  logic op_crit_q;
  logic [IdxW-1:0] op_row_q;
  logic [IdxW-1:0] op_col_q;
  logic op_group_q;
  logic [IdxW-1:0] op_step_q;
  logic [IdxW-1:0] op_step_first_q;
  logic [IdxW-1:0] op_step_last_q;
  logic [DimW-1:0] op_k_lo_q;
  logic [DimW-1:0] op_k_hi_q;
  logic [MacLanes-1:0] op_lanes_q;
  logic op_hi_q;
  logic op_issue;
  logic issue_last;
  logic op_paired;
  logic issue_free;

  assign mac_req_valid_o = op_busy_q;
  assign op_issue = mac_req_valid_o && mac_req_ready_i;
  assign op_paired = op_kind_q inside {OP_P, OP_PARTIAL, OP_SQUARE};
  assign issue_last = (op_hi_q || op_paired) && (op_step_q == op_step_last_q);
  assign issue_free = !op_busy_q || (op_issue && issue_last);

  // Operations in flight; the delay line matches the MAC latency
  tag_t push_tag;
  tag_t dl_q[1:MacLatency];
  tag_t r1_tag_q;
  tag_t r2_tag_q;
  logic inflight;
  logic exact_valid;
  logic pivot_valid;
  logic row_sum_valid;

  always_comb begin
    inflight = op_busy_q || r1_tag_q.valid || r2_tag_q.valid || pivot_valid || (t_open_q != '0);
    for (int s = 1; s <= MacLatency; s++) begin
      inflight = inflight || dl_q[s].valid;
    end
  end

  // Operation whose lane sums arrive now
  tag_t rsp_tag;
  logic l_write;

  assign rsp_tag = dl_q[MacLatency];
  assign l_write = rsp_tag.valid && (rsp_tag.kind == OP_L);

  // Readiness of the column's and the row's operations
  logic [IdxW:0] next_row;
  logic [IdxW:0] rest_low_row;
  logic [IdxW:0] rest_high_row;
  logic y_arriving;
  logic crit_ready;
  logic square_ready;
  logic rest_ready;
  logic w_open;
  logic s_ready;
  logic [4:0] s_len;
  logic [4:0] chain_slack;
  logic [4:0] rsq_age_q;
  logic t_ready;
  logic column_done;
  logic w_row_done;
  logic w_row_next;
  logic advance;

  assign next_row = (IdxW + 1)'(col_q) + 1'b1;
  assign rest_low_row = (IdxW + 1)'(col_q) + (IdxW + 1)'(2);
  assign rest_high_row = (rest_low_row > 4'd4) ? rest_low_row : 4'd4;
  assign y_arriving = rsq_rsp && rsq_open_q && !rsq_for_next_q;
  assign crit_ready = has_next && !crit_sent_q && (y_cur_valid_q || y_arriving) && p1_done_q;
  assign square_ready = has_next && (crit_done_q || (l_write && rsp_tag.crit)) && partial_done_q &&
      !square_sent_q;
  assign rest_ready = y_cur_valid_q && (a_phase_q == A_DONE) && (p_open_q == '0) &&
      (rest_phase_q != G_DONE);
  // Cycles until the column's y is back. A forward sum starts only if it ends by then, so that
  // it cannot hold off the product that continues the pivot chain.
  always_comb begin
    chain_slack = 5'd31;
    if (state_q == F_COLUMN && has_next && !crit_sent_q && !y_cur_valid_q) begin
      if (rsq_open_q) begin
        chain_slack = (rsq_age_q < RsqLatency) ? RsqLatency - rsq_age_q : '0;
      end else if (rsq_pending_q) begin
        chain_slack = RsqLatency + 1'b1;
      end
    end
  end

  assign w_open = !w_all_done_q && (wrow_q <= col_q) && !(pivot_done_q && indefinite_q);
  assign s_len = 5'({(s_phase_q == G_HIGH) ? wrow_q - 3'd4 : wrow_q, 1'b0});
  assign s_ready = w_open && (s_phase_q != G_DONE) && (s_len <= chain_slack);
  assign t_ready = w_open && y_w_valid && (s_phase_q == G_DONE) && (s_open_q == '0) &&
      (t_phase_q != G_DONE) && (chain_slack >= 5'd2);
  assign column_done = (a_phase_q == A_DONE) && (rest_phase_q == G_DONE) && (p_open_q == '0) &&
      (rest_open_q == '0) && (!has_next || (square_sent_q && pivot_done_q));
  assign w_row_done = (s_phase_q == G_DONE) && (t_phase_q == G_DONE) && (s_open_q == '0) &&
      (t_open_q == '0) && wdiag_done_q && !w_all_done_q && !sum_pending_q;

  // The next row may start once this row's T products are issued: from row 4 on, its forward
  // sums read row wrow_q only in their last step, after the T products have been written
  assign w_row_next = (s_phase_q == G_DONE) && (t_phase_q == G_DONE) && (s_open_q == '0) &&
      !(op_busy_q && op_kind_q == OP_T) && wdiag_done_q && !w_all_done_q && !sum_pending_q &&
      (wrow_q != last_row) && ((wrow_q >= 3'd3) || (t_rsp_open_q == '0));
  assign advance = (state_q == F_COLUMN) && has_next && column_done && !indefinite_q &&
      (wrow_q >= col_q);

  // Pick the next operation: the pivot chain first, then the column, then the W row
  logic dispatch;
  logic dispatch_dummy;
  op_e dispatch_kind;
  logic dispatch_crit;
  logic [IdxW-1:0] dispatch_row;
  logic [IdxW-1:0] dispatch_col;
  logic dispatch_group;
  logic [IdxW-1:0] dispatch_step;
  logic [IdxW-1:0] dispatch_step_last;
  logic [DimW-1:0] dispatch_k_lo;
  logic [DimW-1:0] dispatch_k_hi;
  logic [MacLanes-1:0] dispatch_lanes;

  always_comb begin
    dispatch = 1'b0;
    dispatch_dummy = 1'b0;
    dispatch_kind = OP_P;
    dispatch_crit = 1'b0;
    dispatch_row = '0;
    dispatch_col = col_q;
    dispatch_group = 1'b0;
    dispatch_step = '0;
    dispatch_step_last = '0;
    dispatch_k_lo = '0;
    dispatch_k_hi = DimW'(col_q);
    dispatch_lanes = '0;
    if (issue_free && !clear_i) begin
      unique case (state_q)
        F_PIVOT0, F_DIAG_ROW: begin
          dispatch = !op_busy_q && ((state_q == F_DIAG_ROW) || (!pivot_done_q && !inflight));
          dispatch_dummy = 1'b1;
          dispatch_kind = OP_PIVOT;
          dispatch_row = col_q;
        end
        F_COLUMN: begin
          if (crit_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_L;
            dispatch_crit = 1'b1;
            dispatch_group = next_row[2];
            dispatch_lanes = MacLanes'(1) << next_row[1:0];
          end else if (square_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_SQUARE;
            dispatch_row = next_row[IdxW-1:0];
            dispatch_step = IdxW'(col_q[2:1]);
            dispatch_step_last = IdxW'(col_q[2:1]);
            dispatch_k_lo = DimW'(col_q);
            dispatch_k_hi = DimW'(col_q) + 1'b1;
          end else if (a_phase_q != A_DONE) begin
            dispatch = (col_q != '0) || !op_busy_q;
            dispatch_dummy = (col_q == '0);
            dispatch_kind = (a_phase_q == A_PARTIAL) ? OP_PARTIAL : OP_P;
            dispatch_row = (a_phase_q == A_P) ? a_row_q : next_row[IdxW-1:0];
            dispatch_step_last = IdxW'((col_q - 1'b1) >> 1);
          end else if (rest_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_L;
            dispatch_group = (rest_phase_q == G_HIGH);
            for (int l = 0; l < MacLanes; l++) begin
              logic [IdxW:0] row;
              row = (IdxW + 1)'({dispatch_group, 2'(l)});
              dispatch_lanes[l] = (row >= rest_low_row) && (row < (IdxW + 1)'(m_q));
            end
          end else if (s_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_S;
            dispatch_row = wrow_q;
            dispatch_col = wrow_q;
            dispatch_group = (s_phase_q == G_HIGH);
            dispatch_step = (s_phase_q == G_HIGH) ? IdxW'(4) : '0;
            dispatch_step_last = wrow_q - 1'b1;
          end else if (t_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_T;
            dispatch_row = wrow_q;
            dispatch_col = wrow_q;
            dispatch_group = (t_phase_q == G_HIGH);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Issue walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_busy_q <= 1'b0;
    end else if (clear_i) begin
      op_busy_q <= 1'b0;
    end else begin
      if (op_issue) begin
        op_hi_q <= !op_hi_q && !op_paired;
        if (op_hi_q || op_paired) begin
          op_step_q <= op_step_q + 1'b1;
        end
        if (issue_last) begin
          op_busy_q <= 1'b0;
        end
      end
      if (dispatch && !dispatch_dummy) begin
        op_busy_q       <= 1'b1;
        op_kind_q       <= dispatch_kind;
        op_crit_q       <= dispatch_crit;
        op_row_q        <= dispatch_row;
        op_col_q        <= dispatch_col;
        op_group_q      <= dispatch_group;
        op_step_q       <= dispatch_step;
        op_step_first_q <= dispatch_step;
        op_step_last_q  <= dispatch_step_last;
        op_k_lo_q       <= dispatch_k_lo;
        op_k_hi_q       <= dispatch_k_hi;
        op_lanes_q      <= dispatch_lanes;
        op_hi_q         <= 1'b0;
      end
    end
  end

  // Tag of an operation once its last issue is granted, or at once without issues. A lone
  // pivot has nothing in flight beside it, so it enters where its entry is read.
  logic short_push;

  assign short_push = dispatch && dispatch_dummy && (state_q != F_COLUMN);

  always_comb begin
    push_tag = '0;
    if (dispatch && dispatch_dummy) begin
      push_tag.valid = 1'b1;
      push_tag.dummy = 1'b1;
      push_tag.kind  = dispatch_kind;
      push_tag.row   = dispatch_row;
      push_tag.col   = dispatch_col;
    end else if (op_issue && issue_last) begin
      push_tag.valid = 1'b1;
      push_tag.crit  = op_crit_q;
      push_tag.kind  = op_kind_q;
      push_tag.row   = op_row_q;
      push_tag.col   = op_col_q;
      push_tag.group = op_group_q;
      push_tag.lanes = op_lanes_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= MacLatency; s++) begin
        dl_q[s] <= '0;
      end
      r1_tag_q <= '0;
      r2_tag_q <= '0;
    end else if (clear_i) begin
      for (int s = 1; s <= MacLatency; s++) begin
        dl_q[s] <= '0;
      end
      r1_tag_q <= '0;
      r2_tag_q <= '0;
    end else begin
      dl_q[1] <= short_push ? '0 : push_tag;
      for (int s = 2; s <= MacLatency; s++) begin
        dl_q[s] <= dl_q[s-1];
      end
      if (short_push) begin
        dl_q[MacLatency-2] <= push_tag;
      end
      r1_tag_q <= (dl_q[MacLatency].kind inside {OP_P, OP_PARTIAL, OP_PIVOT, OP_SQUARE}) ?
          dl_q[MacLatency] : '0;
      r2_tag_q <= r1_tag_q;
    end
  end

  // L store and issue fields
  wx_t [MacLanes-1:0] lane_word;
  wx_t exact_word;
  logic s_write;
  logic t_write;
  logic p_write;
  logic lane_write;

  assign s_write = rsp_tag.valid && (rsp_tag.kind == OP_S);
  assign t_write = rsp_tag.valid && (rsp_tag.kind == OP_T);
  assign p_write = exact_valid && (r2_tag_q.kind == OP_P);
  assign lane_write = s_write || t_write;

  oyx_wht_factor_issue u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .product_i   (op_kind_q == OP_L),
      .forward_i   (op_kind_q == OP_S),
      .inverse_i   (op_kind_q == OP_T),
      .cross_i     (op_kind_q == OP_P),
      .row_i       (op_row_q),
      .col_i       (op_col_q),
      .group_i     (op_group_q),
      .step_i      (op_step_q),
      .hi_i        (op_hi_q),
      .paired_i    (op_paired),
      .first_i     (!op_hi_q && (op_step_q == op_step_first_q)),
      .last_i      (issue_last),
      .lanes_i     (op_lanes_q),
      .k_lo_i      (op_k_lo_q),
      .k_hi_i      (op_k_hi_q),
      .y_product_i (y_cur_q),
      .y_inverse_i (y_w),
      .widx_i      (w_q.idx),
      .req_o       (mac_req_o),
      .lane_we_i   (l_write),
      .lane_lanes_i(rsp_tag.lanes),
      .lane_group_i(rsp_tag.group),
      .lane_col_i  (rsp_tag.col),
      .lane_word_i (lane_word),
      .sum_we_i    (p_write),
      .sum_row_i   (r2_tag_q.row),
      .sum_col_i   (r2_tag_q.col),
      .sum_word_i  (exact_word)
  );

  // Covariance reads: the start's, then each sum's own entry three cycles after its issue
  tag_t read_tag;
  tag_t addend_tag;
  logic [5:0] read_entry;
  logic [5:0] addend_entry;
  logic addend_read;

  assign read_tag   = dl_q[MacLatency-2];
  assign addend_tag = dl_q[MacLatency-1];
  assign scan_read  = (state_q == F_SCAN) && (scan_issue_q < m_q);

  always_comb begin
    read_entry = '0;
    fread_valid_o = 1'b0;
    if (state_q == F_META) begin
      fread_valid_o = !meta_rd_q;
    end else if (scan_read) begin
      fread_valid_o = 1'b1;
      read_entry = tri_index(IdxW'(scan_issue_q), IdxW'(scan_issue_q));
    end else if (read_tag.valid && (read_tag.kind inside {OP_P, OP_PARTIAL, OP_PIVOT})) begin
      fread_valid_o = 1'b1;
      read_entry = (read_tag.kind == OP_P) ? tri_index(read_tag.row, read_tag.col) :
          tri_index(read_tag.row, read_tag.row);
    end
  end

  assign fread_ptr_o = ring_add(base_q, PtrW'(read_entry >> 2));
  assign addend_entry = (addend_tag.kind == OP_P) ? tri_index(
      addend_tag.row, addend_tag.col
  ) : tri_index(
      addend_tag.row, addend_tag.row
  );
  assign addend_read = addend_tag.valid && (addend_tag.kind inside {OP_P, OP_PARTIAL, OP_PIVOT,
                                                                   OP_SQUARE});

  // Sums, roundings and pivots
  logic pivot_indefinite;
  logic pivot_floored;
  logic [3:0] pivot_u;
  logic [RsqW-1:0] pivot_f;
  logic [RowSumW-1:0] row_sum;
  acc_t [MacLanes-1:0] sums;

  assign sums = rsp_tag.dummy ? '0 : mac_rsp_i.lane_sums;

  oyx_wht_factor_sums u_sums (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .addend_valid_i    (addend_read),
      .addend_partial_i  (addend_tag.kind == OP_SQUARE),
      .addend_complex_i  (addend_tag.kind == OP_P),
      .entry_re_i        (fread_data_i.data[64*addend_entry[1:0]+:32]),
      .entry_im_i        (fread_data_i.data[64*addend_entry[1:0]+32+:32]),
      .e_i               (e_q),
      .sums_valid_i      (rsp_tag.valid),
      .sums_exact_i      (rsp_tag.kind inside {OP_P, OP_PARTIAL, OP_PIVOT, OP_SQUARE}),
      .sums_i            (sums),
      .lane_shift_i      ((rsp_tag.kind == OP_S) ? 5'(5'd23 - 5'(u_w)) : ProductShift),
      .lane_invert_i     (rsp_tag.kind == OP_T),
      .lane_word_o       (lane_word),
      .exact_valid_o     (exact_valid),
      .exact_shift_i     (5'(5'd23 - 5'(u_cur_q))),
      .exact_word_o      (exact_word),
      .partial_load_i    (r2_tag_q.kind == OP_PARTIAL),
      .pivot_load_i      (r2_tag_q.kind inside {OP_PIVOT, OP_SQUARE}),
      .fl_i              (fl_q),
      .diag_rule_i       (diag_rule_q),
      .pivot_valid_o     (pivot_valid),
      .pivot_indefinite_o(pivot_indefinite),
      .pivot_floored_o   (pivot_floored),
      .pivot_u_o         (pivot_u),
      .pivot_f_o         (pivot_f),
      .row_valid_i       (t_write),
      .row_lanes_i       (w_wmask_o),
      .row_word_i        (w_wdata_o),
      .row_sum_valid_o   (row_sum_valid),
      .row_sum_o         (row_sum)
  );

  // Diagonal W word of a pivot
  logic [RsqW-1:0] diag_y;
  logic [3:0] diag_u;
  logic [RsqW:0] diag_kept;
  logic [RsqW:0] diag_rounded;
  logic signed [WxW-1:0] diag_word;
  logic diag_write;

  assign diag_y = (state_q == F_COLUMN) ? y_w : y_next_q;
  assign diag_u = (state_q == F_COLUMN) ? u_w : u_next_q;
  assign diag_kept = (RsqW + 1)'(diag_y) >> (4'd11 - diag_u);
  assign diag_rounded = (diag_kept + 1'b1) >> 1;
  assign diag_word = (diag_rounded > (RsqW + 1)'((1 << (WxW - 1)) - 1)) ?
      WxW'((1 << (WxW - 1)) - 1) : WxW'(diag_rounded);
  assign diag_write = ((state_q == F_COLUMN) && w_open && y_w_valid && !wdiag_done_q &&
                       !sum_pending_q &&
                       !lane_write) || (state_q == F_DIAG_LOW) || (state_q == F_DIAG_HIGH);

  // W store writes: S and T lanes as they arrive, a diagonal in a free cycle
  logic [IdxW-1:0] diag_row;
  logic diag_group;
  logic [IdxW-1:0] write_row;
  logic write_group;

  assign diag_row = (state_q == F_COLUMN) ? wrow_q : col_q;
  assign diag_group = (state_q == F_COLUMN) ? wrow_q[2] : (state_q == F_DIAG_HIGH);
  assign write_row = lane_write ? rsp_tag.row : diag_row;
  assign write_group = lane_write ? rsp_tag.group : diag_group;
  assign w_we_o = lane_write || diag_write;
  assign w_waddr_o = {w_q.idx, write_row, write_group};

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      logic [IdxW-1:0] column;
      column = {write_group, 2'(l)};
      w_wmask_o[l] = 1'b0;
      w_wdata_o[l] = '0;
      if (lane_write) begin
        w_wmask_o[l] = (column < write_row);
        w_wdata_o[l] = lane_word[l];
      end else if (diag_write) begin
        w_wmask_o[l] = (state_q == F_COLUMN) ? (column == write_row) : (column <= write_row);
        if (column == write_row) begin
          w_wdata_o[l].re = diag_word;
        end
      end
    end
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      meta_rd_q <= 1'b0;
      scan_rd_q <= 1'b0;
      pivot_done_q <= 1'b0;
      indefinite_q <= 1'b0;
      rsq_pending_q <= 1'b0;
      rsq_open_q <= 1'b0;
      rsq_for_next_q <= 1'b0;
      y_cur_valid_q <= 1'b0;
      y_next_valid_q <= 1'b0;
      a_phase_q <= A_DONE;
      rest_phase_q <= G_DONE;
      s_phase_q <= G_DONE;
      t_phase_q <= G_DONE;
      crit_sent_q <= 1'b0;
      crit_done_q <= 1'b0;
      square_sent_q <= 1'b0;
      partial_done_q <= 1'b0;
      p1_done_q <= 1'b0;
      p_open_q <= '0;
      rest_open_q <= '0;
      s_open_q <= '0;
      t_open_q <= '0;
      t_rsp_open_q <= '0;
      sum_pending_q <= 1'b0;
      wdiag_done_q <= 1'b0;
      w_all_done_q <= 1'b0;
      wrow_q <= '0;
      col_q <= '0;
      row_acc_q <= '0;
      wsum_q <= '0;
      mode_q <= MODE_ZERO;
      floored_q <= 1'b0;
      diag_rule_q <= 1'b0;
      killed_q <= 1'b0;
      w_q <= '0;
      m_q <= '0;
    end else if (clear_i) begin
      state_q <= F_IDLE;
      meta_rd_q <= 1'b0;
      scan_rd_q <= 1'b0;
      pivot_done_q <= 1'b0;
      indefinite_q <= 1'b0;
      rsq_pending_q <= 1'b0;
      rsq_open_q <= 1'b0;
      rsq_for_next_q <= 1'b0;
      y_cur_valid_q <= 1'b0;
      y_next_valid_q <= 1'b0;
      a_phase_q <= A_DONE;
      rest_phase_q <= G_DONE;
      s_phase_q <= G_DONE;
      t_phase_q <= G_DONE;
      crit_sent_q <= 1'b0;
      crit_done_q <= 1'b0;
      square_sent_q <= 1'b0;
      partial_done_q <= 1'b0;
      p1_done_q <= 1'b0;
      p_open_q <= '0;
      rest_open_q <= '0;
      s_open_q <= '0;
      t_open_q <= '0;
      t_rsp_open_q <= '0;
      sum_pending_q <= 1'b0;
      wdiag_done_q <= 1'b0;
      w_all_done_q <= 1'b0;
      wrow_q <= '0;
      col_q <= '0;
      row_acc_q <= '0;
      wsum_q <= '0;
      mode_q <= MODE_ZERO;
      floored_q <= 1'b0;
      diag_rule_q <= 1'b0;
      killed_q <= 1'b0;
      w_q <= '0;
      m_q <= '0;
    end else begin
      meta_rd_q <= (state_q == F_META) && !meta_rd_q;
      scan_rd_q <= scan_read;
      if (scan_read) begin
        scan_pos_q <= read_entry[1:0];
      end

      // Pivot out: request its RSQRT unless R is indefinite
      if (pivot_valid) begin
        pivot_done_q <= 1'b1;
        indefinite_q <= pivot_indefinite;
        u_next_q <= pivot_u;
        rsq_x_q <= pivot_f;
        if (!pivot_indefinite) begin
          rsq_pending_q  <= 1'b1;
          rsq_for_next_q <= 1'b1;
          if (pivot_floored && !diag_rule_q) begin
            floored_q <= 1'b1;
          end
        end
      end
      rsq_age_q <= rsq_age_q + 1'b1;
      if (rsq_req_valid_o && rsq_req_ready_i) begin
        rsq_pending_q <= 1'b0;
        rsq_open_q <= 1'b1;
        rsq_age_q <= '0;
      end
      if (rsq_rsp && rsq_open_q) begin
        rsq_open_q <= 1'b0;
        if (rsq_for_next_q) begin
          y_next_q <= rsq_rsp_i.y;
          y_next_valid_q <= 1'b1;
        end else begin
          y_cur_q <= rsq_rsp_i.y;
          y_cur_valid_q <= 1'b1;
        end
      end

      // Walk the operation lists as they are dispatched
      if (dispatch && state_q == F_COLUMN) begin
        unique case (dispatch_kind)
          OP_L: begin
            if (dispatch_crit) begin
              crit_sent_q <= 1'b1;
            end else begin
              rest_phase_q <= (rest_phase_q == G_LOW && rest_high_row < (IdxW + 1)'(m_q)) ?
                  G_HIGH : G_DONE;
            end
          end
          OP_SQUARE: square_sent_q <= 1'b1;
          OP_S: s_phase_q <= (s_phase_q == G_LOW && wrow_q > 3'd4) ? G_HIGH : G_DONE;
          OP_T: t_phase_q <= (t_phase_q == G_LOW && wrow_q > 3'd4) ? G_HIGH : G_DONE;
          default: begin
            unique case (a_phase_q)
              A_P1: a_phase_q <= A_PARTIAL;
              A_PARTIAL: begin
                a_phase_q <= (DimW'(col_q) + DimW'(2) <= DimW'(last_row)) ? A_P : A_DONE;
                a_row_q   <= col_q + 2'd2;
              end
              default: begin
                if (a_row_q == last_row) begin
                  a_phase_q <= A_DONE;
                end
                a_row_q <= a_row_q + 1'b1;
              end
            endcase
          end
        endcase
      end

      // Open operations
      p_open_q <= p_open_q + CountW'(dispatch && dispatch_kind == OP_P) - CountW'(p_write);
      rest_open_q <= rest_open_q + CountW'(dispatch && dispatch_kind == OP_L && !dispatch_crit) -
          CountW'(l_write && !rsp_tag.crit);
      s_open_q <= s_open_q + CountW'(dispatch && dispatch_kind == OP_S) - CountW'(s_write);
      t_open_q <= t_open_q + CountW'(dispatch && dispatch_kind == OP_T) - CountW'(row_sum_valid);
      t_rsp_open_q <= t_rsp_open_q + CountW'(dispatch && dispatch_kind == OP_T) - CountW'(t_write);
      if (p_write && r2_tag_q.row == next_row[IdxW-1:0]) begin
        p1_done_q <= 1'b1;
      end
      if (exact_valid && r2_tag_q.kind == OP_PARTIAL) begin
        partial_done_q <= 1'b1;
      end
      if (l_write && rsp_tag.crit) begin
        crit_done_q <= 1'b1;
      end

      // Row sums of W
      if (diag_write && state_q == F_COLUMN) begin
        wdiag_done_q <= 1'b1;
      end
      row_acc_q <= row_acc_q + (row_sum_valid ? row_sum : '0) +
          ((diag_write && state_q == F_COLUMN) ? RowSumW'(diag_word) : '0);

      // Next W row; a row's sum is final once its T magnitudes are in
      if (state_q == F_COLUMN && (w_row_done || w_row_next)) begin
        if (wrow_q == last_row) begin
          w_all_done_q <= 1'b1;
        end else begin
          wrow_q <= wrow_q + 1'b1;
          s_phase_q <= G_LOW;
          t_phase_q <= G_LOW;
          wdiag_done_q <= 1'b0;
        end
      end
      if ((state_q == F_COLUMN && (w_row_done || w_row_next) && t_open_q == '0) ||
          (sum_pending_q && t_open_q == '0)) begin
        wsum_q <= (row_acc_q > wsum_q) ? row_acc_q : wsum_q;
        row_acc_q <= '0;
        sum_pending_q <= 1'b0;
      end else if (state_q == F_COLUMN && w_row_next) begin
        sum_pending_q <= 1'b1;
      end

      unique case (state_q)
        F_IDLE: begin
          if (cov_valid_i) begin
            base_q  <= cov_ptr_i;
            state_q <= F_META;
          end
        end
        F_META: begin
          if (meta_rd_q) begin
            slot_q <= fread_data_i.slot;
            w_q <= fread_data_i.w;
            killed_q <= fread_data_i.killed;
            m_q <= ctx_i[fread_data_i.slot].m;
            mode_q <= MODE_ZERO;
            floored_q <= 1'b0;
            diag_rule_q <= 1'b0;
            wsum_q <= '0;
            row_acc_q <= '0;
            scan_issue_q <= '0;
            scan_got_q <= '0;
            y_cur_valid_q <= 1'b0;
            y_next_valid_q <= 1'b0;
            state_q <= (fread_data_i.killed || !fread_data_i.w.valid) ? F_FINISH : F_SCAN;
          end
        end
        F_SCAN: begin
          if (scan_read) begin
            scan_issue_q <= scan_issue_q + 1'b1;
          end
          if (scan_rd_q) begin
            logic signed [31:0] rd;
            rd = fread_data_i.data[64*scan_pos_q+:32];
            if (scan_got_q == '0 || rd > dmax_q) begin
              dmax_q <= rd;
            end
            scan_got_q <= scan_got_q + 1'b1;
            if (scan_got_q == last_row) begin
              state_q <= F_SCALE;
            end
          end
        end
        F_SCALE: begin
          e_q <= EW'((7'd46 - 7'(bit_length(dmax_q))) >> 1);
          state_q <= (dmax_q <= 0) ? F_FINISH : F_FLOOR;
        end
        F_FLOOR: begin
          if (2 * e_q >= 20) begin
            fl_q <= FloorW'(dmax_q) << (2 * e_q - 20);
          end else begin
            fl_q <= FloorW'(dmax_q >> (20 - 2 * e_q));
          end
          mode_q <= MODE_CHOLESKY;
          col_q <= '0;
          pivot_done_q <= 1'b0;
          state_q <= F_PIVOT0;
        end

        // First pivot, then the columns
        F_PIVOT0: begin
          if (pivot_done_q && !inflight) begin
            if (indefinite_q) begin
              state_q <= F_DRAIN;
            end else begin
              state_q <= F_COLUMN;
              col_q   <= '0;
              u_cur_q <= u_next_q;
              take_next_y();
              open_column(IdxW'(0));
              wrow_q <= '0;
              s_phase_q <= G_DONE;
              t_phase_q <= G_DONE;
              wdiag_done_q <= 1'b0;
              w_all_done_q <= 1'b0;
            end
          end
        end
        F_COLUMN: begin
          if (advance) begin
            col_q <= col_q + 1'b1;
            u_prev_q <= u_cur_q;
            y_prev_q <= y_cur_q;
            u_cur_q <= u_next_q;
            take_next_y();
            open_column(col_q + 1'b1);
          end else if (column_done && indefinite_q) begin
            state_q <= F_DRAIN;
          end else if (!has_next && w_all_done_q) begin
            state_q <= F_FINISH;
          end
        end
        F_DRAIN: begin
          if (!inflight) begin
            state_q <= F_DIAG_ROW;
            mode_q <= MODE_DIAGONAL;
            diag_rule_q <= 1'b1;
            floored_q <= 1'b0;
            wsum_q <= '0;
            col_q <= '0;
            pivot_done_q <= 1'b0;
            indefinite_q <= 1'b0;
          end
        end

        // Indefinite R: each row by its floored diagonal
        F_DIAG_ROW: begin
          pivot_done_q <= 1'b0;
          y_next_valid_q <= 1'b0;
          state_q <= F_DIAG_WAIT;
        end
        F_DIAG_WAIT: begin
          if (y_next_valid_q) begin
            state_q <= F_DIAG_LOW;
          end
        end
        F_DIAG_LOW: begin
          wsum_q <= (RowSumW'(diag_word) > wsum_q) ? RowSumW'(diag_word) : wsum_q;
          if (col_q[2]) begin
            state_q <= F_DIAG_HIGH;
          end else begin
            next_diag_row();
          end
        end
        F_DIAG_HIGH: begin
          next_diag_row();
        end
        F_FINISH: begin
          state_q <= F_IDLE;
        end
        default: begin
        end
      endcase
    end
  end

  // Column j starts once its pivot is known; its RSQRT may still be out
  task automatic open_column(logic [IdxW-1:0] col);
    logic next;
    logic [IdxW:0] low_rest;
    logic [IdxW:0] high_rest;
    next = (col != last_row);
    low_rest = (IdxW + 1)'(col) + (IdxW + 1)'(2);
    high_rest = (low_rest > 4'd4) ? low_rest : 4'd4;
    pivot_done_q <= 1'b0;
    indefinite_q <= 1'b0;
    a_phase_q <= next ? A_P1 : A_DONE;
    rest_phase_q <= (low_rest <= 4'd3 && low_rest < (IdxW + 1)'(m_q)) ? G_LOW :
        (high_rest < (IdxW + 1)'(m_q)) ? G_HIGH : G_DONE;
    crit_sent_q <= 1'b0;
    crit_done_q <= 1'b0;
    square_sent_q <= 1'b0;
    partial_done_q <= !next;
    p1_done_q <= !next;
  endtask

  // The column's y: already back, arriving now, or still out
  task automatic take_next_y();
    if (rsq_rsp && rsq_open_q) begin
      y_cur_q <= rsq_rsp_i.y;
      y_cur_valid_q <= 1'b1;
    end else begin
      y_cur_q <= y_next_q;
      y_cur_valid_q <= y_next_valid_q;
    end
    y_next_valid_q <= 1'b0;
    rsq_for_next_q <= 1'b0;
  endtask

  task automatic next_diag_row();
    if (col_q == last_row) begin
      state_q <= F_FINISH;
    end else begin
      col_q   <= col_q + 1'b1;
      state_q <= F_DIAG_ROW;
    end
  endtask

  // RSQRT requests, one at a time
  logic rsq_direct;

  assign rsq_direct = pivot_valid && !pivot_indefinite;
  assign rsq_req_valid_o = rsq_pending_q || rsq_direct;
  assign rsq_req_o.op = RSQ_OP_RSQRT;
  assign rsq_req_o.slot = slot_q;
  assign rsq_req_o.tag = '0;
  assign rsq_req_o.x = rsq_pending_q ? rsq_x_q : pivot_f;

  // Outcome
  logic [LenW-1:0] wa;

  assign wa = bit_length(32'(wsum_q));
  assign done_valid_o = (state_q == F_FINISH) && w_q.valid;
  assign done_slot_o = w_q.idx;
  assign done_factor_o.mode = mode_q;
  assign done_factor_o.e = (mode_q == MODE_ZERO) ? '0 : e_q;
  assign done_factor_o.wa = (mode_q == MODE_ZERO) ? '0 : WaW'(wa);
  assign done_m_o = m_q;
  assign stat_valid_o = (state_q == F_FINISH) && w_q.valid && !killed_q;
  assign stat_o.slot = slot_q;
  assign stat_o.floored = floored_q && (mode_q == MODE_CHOLESKY);
  assign stat_o.diag = (mode_q == MODE_DIAGONAL);
  assign cov_done_o = (state_q == F_FINISH);
  assign cov_take_o = (state_q == F_IDLE) && cov_valid_i;
  assign idle_o = (state_q == F_IDLE);

  logic own_rsp;
  logic unused;

  assign own_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFactor));
  assign unused = ^{rsq_rsp_i, mac_rsp_i.client, fread_data_i, ctx_i, r1_tag_q, r2_tag_q, read_tag,
                    addend_tag, addend_entry, next_row};

  // Handshakes
  `OYX_ASSERT(RsqRequestHeld,
              (rsq_req_valid_o && !rsq_req_ready_i && !clear_i) |=> (rsq_req_valid_o && $stable
              (rsq_req_o)))
  `OYX_ASSERT_NEVER(RsqAnswerUnasked, rsq_rsp && !rsq_open_q)
  `OYX_ASSERT_NEVER(RsqTwoOpen, rsq_req_valid_o && rsq_open_q)
  `OYX_ASSERT_NEVER(PivotWhileRsqOut, pivot_valid && (rsq_pending_q || rsq_open_q))
  `OYX_ASSERT(MacIssueHeld,
              (mac_req_valid_o && !mac_req_ready_i && !clear_i) |=> (mac_req_valid_o && $stable
              ({mac_req_o.first, mac_req_o.last, mac_req_o.hi, mac_req_o.waddr})))
  `OYX_ASSERT(SumsWhenDue, own_rsp == (rsp_tag.valid && !rsp_tag.dummy))
  `OYX_ASSERT_NEVER(CovTakenWhileBusy, cov_take_o && !idle_o)
  `OYX_ASSERT_NEVER(ReadWhileIdle, fread_valid_o && idle_o)

  // Own invariants
  `OYX_ASSERT(
      WriteOwnSlot,
      w_we_o |-> (!idle_o && w_q.valid && !killed_q && (w_waddr_o[WAddrW-1-:WSlotW] == w_q.idx)))
  `OYX_ASSERT(StatAtFinishOnly,
              stat_valid_o |-> (state_q == F_FINISH) && (mode_q != MODE_ZERO || !killed_q))
  `OYX_ASSERT(NoIssueUnfactored, mac_req_valid_o |-> (w_q.valid && !killed_q))
  `OYX_ASSERT(WRowBehindColumn,
              (state_q == F_COLUMN) |-> (w_all_done_q || DimW'(wrow_q) <= DimW'(col_q) + 1'b1))
  `OYX_ASSERT_NEVER(OpenCountWraps,
                    (p_open_q == '1) || (s_open_q == '1) || (t_open_q == '1) || (rest_open_q == '1))

endmodule
