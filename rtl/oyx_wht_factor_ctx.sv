// Factor context of the 16-lane unit

`include "oyx_assert.svh"

module oyx_wht_factor_ctx
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
#(
    parameter bit Index = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input job_shape_t [NumSlots-1:0] shape_i,

    // Covariance item
    input  logic                             start_i,
    input  logic [$clog2(WhtStageBeats)-1:0] start_ptr_i,
    output logic                             idle_o,
    output logic [$clog2(WhtStageBeats)-1:0] base_o,

    // Meta beat and diagonal reads
    output logic           scan_valid_o,
    output logic     [7:0] scan_entry_o,
    input  logic           scan_ready_i,
    input  logic           scan_data_valid_i,
    input  rd_beat_t       fread_data_i,

    // Exact sums
    output logic                      ex_valid_o,
    output logic                      ex_cross_o,
    output logic                      ex_pivot_o,
    output logic                      ex_use_partial_o,
    output logic                      ex_diag_o,
    output logic        [IrcDimW-2:0] ex_row_o,
    output logic        [IrcDimW-2:0] ex_col_o,
    output logic        [        3:0] ex_u_o,
    output logic        [     EW-1:0] e_o,
    output logic        [       25:0] fl_o,
    output acc_t                      ex_value_o,
    output logic signed [   AccW-1:0] partial_o,
    input  logic                      ex_ready_i,
    input  logic                      res_valid_i,
    input  logic                      res_ctx_i,
    input  logic                      res_cross_i,
    input  logic        [IrcDimW-2:0] res_row_i,
    input  wx_t                       res_word_i,
    input  logic signed [   AccW-1:0] res_exact_i,
    input  logic                      piv_valid_i,
    input  logic                      piv_ctx_i,
    input  logic        [IrcDimW-2:0] piv_row_i,
    input  logic                      piv_indefinite_i,
    input  logic                      piv_floored_i,
    input  logic        [        3:0] piv_u_i,
    input  logic        [   RsqW-1:0] piv_f_i,

    // Reciprocal square roots, tagged by row
    output logic                   rsq_valid_o,
    output logic     [IrcDimW-2:0] rsq_row_o,
    output logic     [   RsqW-1:0] rsq_x_o,
    input  logic                   rsq_ready_i,
    input  logic                   rsq_rsp_valid_i,
    input  rsq_rsp_t               rsq_rsp_i,

    // Issue and operands, taken into the pair's request register
    output logic                             op_valid_o,
    output logic                             op_chain_o,
    output logic                             op_lock_o,
    output logic [                      5:0] op_kinds_o,
    output logic [                      2:0] op_code_o,
    output logic                             op_tree_o,
    output logic                             op_last_o,
    output logic [              IrcDimW-2:0] op_col_o,
    output logic [              IrcDimW-2:0] op_step_o,
    output logic [                 RsqW-1:0] op_y_o,
    output wx_t  [             MacLanes-1:0] pword_o,
    output wx_t  [             MacLanes-1:0] sword_o,
    output wx_t  [IrcMaxM*(IrcMaxM-1)/2-1:0] lstore_o,
    input  logic                             op_take_i,
    input  logic                             op_held_i,

    // Grant of a taken issue by the MAC array, and the sums
    input  logic                    grant_i,
    input  logic      [        2:0] grant_code_i,
    input  logic                    grant_tree_i,
    input  logic                    grant_last_i,
    input  logic      [IrcDimW-2:0] grant_col_i,
    input  logic      [IrcDimW-2:0] grant_step_i,
    output logic                    stop_o,
    input  logic                    mac_rsp_valid_i,
    input  mac_rsp_t                mac_rsp_i,
    input  logic                    tree_valid_i,
    input  tree_rsp_t               tree_rsp_i,

    // W store writes
    output logic                  w_valid_o,
    output logic   [MacLanes-1:0] w_wmask_o,
    output logic   [  WAddrW-1:0] w_waddr_o,
    output wword_t                w_wdata_o,
    input  logic                  w_ready_i,

    // Outcome, held until taken
    output logic                   done_o,
    input  logic                   done_ack_i,
    output slot_t                  slot_o,
    output wref_t                  w_o,
    output logic                   killed_o,
    output wfactor_t               factor_o,
    output logic     [IrcDimW-1:0] m_o,
    output logic                   floored_o
);

  localparam int unsigned IdxW = IrcDimW - 1;
  localparam int unsigned FloorW = 26;
  localparam int unsigned RowSumW = 29;
  localparam int unsigned LenW = 6;
  localparam int unsigned KeptW = AccW - HalfShift;
  localparam logic signed [WxW-1:0] WxMax = WxW'((1 << (WxW - 1)) - 1);
  localparam logic signed [WxW-1:0] WxMin = WxW'(1 << (WxW - 1));
  // Roundings drop 12 bits and then 9 more for rnd(x, 22), or 11 - u for rnd(x, 24 - u)
  localparam logic [3:0] ProductShift = 4'd9;

  typedef enum logic [3:0] {
    C_IDLE,
    C_META,
    C_SCAN,
    C_SCALE,
    C_FLOOR,
    C_RUN,
    C_ABORT,
    C_DIAG,
    C_FINISH
  } cstate_e;

  typedef enum logic [2:0] {
    OP_PL,
    OP_PT,
    OP_L,
    OP_SQ,
    OP_S,
    OP_T
  } op_e;

  typedef struct packed {
    logic valid;
    op_e kind;
    logic [IdxW-1:0] col;
    logic [IdxW-1:0] step;
  } tag_t;

  function automatic logic [LenW-1:0] bit_length(logic [31:0] value);
    bit_length = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
  endfunction

  function automatic logic [7:0] tri_index(logic [IdxW-1:0] m, logic [IdxW-1:0] n);
    return ((8'(m) * (8'(m) + 1'b1)) >> 1) + 8'(n);
  endfunction

  // sat_24(rnd(value, 13 + extra)) of a sum with its 12 low bits dropped
  function automatic logic signed [WxW-1:0] round_sat(logic signed [KeptW-1:0] value,
                                                      logic [3:0] extra);
    logic signed [KeptW-1:0] kept;
    logic signed [WxW+1:0] rounded;
    logic [KeptW-WxW-1:0] top;
    kept = value >>> extra;
    top = kept[KeptW-1:WxW];
    rounded = $signed({kept[WxW], kept[WxW:0]}) + 1'b1;
    rounded = rounded >>> 1;
    if (top != {(KeptW - WxW) {kept[WxW]}}) begin
      return kept[KeptW-1] ? WxMin : WxMax;
    end
    if (rounded[WxW-1]) begin
      return (rounded[WxW+1]) ? WxW'(rounded) : WxMax;
    end
    return WxW'(rounded);
  endfunction

  function automatic wx_t round_word(logic signed [KeptW-1:0] re, logic signed [KeptW-1:0] im,
                                     logic [3:0] extra, logic invert);
    wx_t result;
    result.re = round_sat(invert ? ~re : re, extra);
    result.im = round_sat(invert ? ~im : im, extra);
    return result;
  endfunction

  // Wx[i][i] = sat_24(rnd(y, 12 - u))
  function automatic logic signed [WxW-1:0] diag_word(logic [RsqW-1:0] y, logic [3:0] u);
    logic [RsqW:0] kept;
    logic [RsqW:0] rounded;
    kept = (RsqW + 1)'(y) >> (4'd11 - u);
    rounded = (kept + 1'b1) >> 1;
    return (rounded > (RsqW + 1)'(WxMax)) ? WxMax : WxW'(rounded);
  endfunction

  function automatic logic [WxW-1:0] magnitude(logic signed [WxW-1:0] value);
    return value[WxW-1] ? WxW'(-value) : WxW'(value);
  endfunction

  // PRB state
  cstate_e state_q;
  logic [$clog2(WhtStageBeats)-1:0] base_q;
  slot_t slot_q;
  wref_t w_q;
  logic killed_q;
  logic [IrcDimW-1:0] m_q;
  logic [IdxW-1:0] last_row;
  logic [EW-1:0] e_q;
  logic [FloorW-1:0] fl_q;
  logic signed [31:0] dmax_q;
  wmode_e mode_q;
  logic floored_q;
  logic diag_rule_q;
  logic [RowSumW-1:0] wsum_q;
  logic [RowSumW-1:0] row_acc_q;
  logic running;
  logic stop;

  assign last_row = IdxW'(m_q - 1'b1);
  assign running = (state_q == C_RUN) || (state_q == C_DIAG);
  assign stop = (state_q == C_ABORT);
  assign stop_o = stop;

  // Start reads
  logic meta_sent_q;
  logic [IrcDimW-1:0] scan_issue_q;
  logic [IdxW-1:0] scan_got_q;
  logic [1:0] scan_pos_q;

  // Pivot registers
  logic [IrcMaxM-1:0][3:0] u_q;
  logic [IrcMaxM-1:0][RsqW-1:0] f_q;
  logic [IrcMaxM-1:0][RsqW-1:0] y_q;
  logic [IrcMaxM-1:0] u_valid_q;
  logic [IrcMaxM-1:0] y_valid_q;
  logic [IrcMaxM-1:0] rsq_pend_q;
  logic [IdxW:0] rsq_open_q;
  logic rsq_own;

  // Column c: sums waiting for the exact path, P' and the partial pivot of row c + 1
  logic [IdxW-1:0] col_q;
  logic [IrcMaxM-1:0] sum_valid_q;
  acc_t [IrcMaxM-1:0] sum_q;
  logic [IdxW-1:0] sum_row0_q;
  logic square_valid_q;
  logic signed [AccW-1:0] square_q;
  logic [IdxW-1:0] square_row_q;
  wx_t [IrcMaxM-1:0] pword_q;
  logic [IrcMaxM-1:0] pword_valid_q;
  logic signed [AccW-1:0] partial_q;
  logic partial_valid_q;
  logic p_sent_q;
  logic l_sent_q;
  logic l_done_q;
  logic sq_sent_q;
  logic [IrcDimW-1:0] l_cols_q;
  logic piv0_sent_q;
  logic [IdxW:0] ex_open_q;

  // W rows: S and T of row srow, words of row wrow
  logic [IdxW-1:0] srow_q;
  logic srows_done_q;
  logic [IdxW:0] s_word_q;
  logic [IdxW:0] s_back_q;
  logic t_sent_q;
  // S' of row srow and the words of row wrow share one store: S of row i + 1 for word p
  // overwrites entries p and M - p only after row i has written word p
  wx_t [IrcMaxM-1:0] row_q;
  logic w_active_q;
  logic [IdxW-1:0] wrow_q;
  logic [IdxW-1:0] w_word_q;
  logic rows_done_q;
  logic [IdxW:0] diag_issue_q;

  // Column masks
  logic [IrcMaxM-1:0] col_rows;
  logic p_ready;
  logic col_ops;
  logic l_we;

  always_comb begin
    for (int r = 0; r < IrcMaxM; r++) begin
      col_rows[r] = (IdxW'(r) > col_q) && (r < 32'(m_q));
    end
  end

  assign col_ops = (col_q < last_row);
  assign p_ready = ((pword_valid_q & col_rows) == col_rows) && partial_valid_q;

  // Sizes of the operations
  logic per_lane;
  logic [IdxW-1:0] p_steps;
  logic [IrcDimW-1:0] p_items;
  logic [IdxW:0] s_words;
  logic [IdxW-1:0] w_last_word;

  assign per_lane = ((IrcDimW + 1)'(col_q) * 3 <= (IrcDimW + 1)'(m_q));
  assign p_items  = m_q - IrcDimW'(col_q);
  always_comb begin
    if (per_lane) begin
      p_steps = col_q - 1'b1;
    end else if ((IrcDimW + 1)'(col_q) * 2 <= (IrcDimW + 1)'(MacLanes)) begin
      p_steps = IdxW'((p_items + 1'b1) >> 1) - 1'b1;
    end else begin
      p_steps = IdxW'(p_items - 1'b1);
    end
  end
  assign s_words = ((IdxW + 1)'(srow_q) <= (IdxW + 1)'(m_q >> 1)) ? (IdxW + 1)'(srow_q) :
      (IdxW + 1)'(m_q >> 1) + 1'b1;
  assign w_last_word = (wrow_q < IdxW'(m_q >> 1)) ? wrow_q : IdxW'(m_q >> 1);

  // Issue register, one operation walked step by step
  logic op_busy_q;
  op_e op_kind_q;
  logic [IdxW-1:0] op_col_q;
  logic [IdxW-1:0] op_step_q;
  logic [IdxW-1:0] op_last_q;
  logic op_grant;
  logic op_last;
  logic issue_free;

  assign op_grant = op_valid_o && op_take_i;
  assign op_last = (op_step_q == op_last_q);
  assign issue_free = !op_busy_q || (op_grant && op_last);
  assign op_valid_o = op_busy_q && !stop;
  assign op_chain_o = op_kind_q inside {OP_PL, OP_PT, OP_L, OP_SQ};
  assign op_lock_o = op_busy_q && (op_kind_q == OP_PL) && (op_step_q != '0);
  assign op_kinds_o = {
    op_kind_q == OP_T,
    op_kind_q == OP_S,
    op_kind_q == OP_SQ,
    op_kind_q == OP_L,
    op_kind_q == OP_PT,
    op_kind_q == OP_PL
  };
  assign op_code_o = op_kind_q;
  assign op_tree_o = op_kind_q inside {OP_PT, OP_S};
  assign op_last_o = op_last;
  assign op_col_o = op_col_q;
  assign op_step_o = op_step_q;
  assign op_y_o = y_q[op_col_q];
  assign pword_o = pword_q;
  assign sword_o = row_q;

  // Readiness
  logic dispatch_l;
  logic dispatch_sq;
  logic dispatch_p;
  logic dispatch_t;
  logic dispatch_s;
  logic row_zero;

  // A y or an L column that arrives now is taken by the issue, which reads it a cycle later
  assign dispatch_l = issue_free && (state_q == C_RUN) && col_ops && !l_sent_q && p_ready &&
      (y_valid_q[col_q] || (rsq_own && (rsq_rsp_i.tag[IdxW:1] == col_q)));
  assign dispatch_sq = issue_free && (state_q == C_RUN) && col_ops && (l_done_q || l_we) &&
      !sq_sent_q && !dispatch_l;
  assign dispatch_p = issue_free && (state_q == C_RUN) && col_ops && (col_q != '0) &&
      !p_sent_q && !dispatch_l && !dispatch_sq;
  assign dispatch_t = issue_free && (state_q == C_RUN) && !srows_done_q && (srow_q != '0) &&
      (s_word_q == s_words) && (s_back_q == s_words) && y_valid_q[srow_q] && !t_sent_q &&
      !w_active_q && !dispatch_l && !dispatch_sq && !dispatch_p;
  assign dispatch_s = issue_free && (state_q == C_RUN) && !srows_done_q && (srow_q != '0) &&
      (l_cols_q >= IrcDimW'(srow_q)) && u_valid_q[srow_q] && (s_word_q < s_words) &&
      (!w_active_q || ((IdxW + 1)'(w_word_q) > s_word_q)) && !dispatch_l && !dispatch_sq &&
      !dispatch_p && !dispatch_t;
  assign row_zero = running && !srows_done_q && (srow_q == '0 || diag_rule_q) &&
      y_valid_q[srow_q] && !w_active_q && !stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_busy_q <= 1'b0;
      op_kind_q <= OP_PL;
      op_col_q  <= '0;
      op_step_q <= '0;
      op_last_q <= '0;
    end else if (clear_i || stop) begin
      op_busy_q <= 1'b0;
    end else begin
      if (op_grant) begin
        op_step_q <= op_step_q + 1'b1;
        if (op_last) begin
          op_busy_q <= 1'b0;
        end
      end
      if (dispatch_l || dispatch_sq || dispatch_p || dispatch_t || dispatch_s) begin
        op_busy_q <= 1'b1;
        op_col_q <= (dispatch_t || dispatch_s) ? srow_q : col_q;
        op_step_q <= dispatch_s ? s_word_q[IdxW-1:0] : '0;
        op_last_q <= dispatch_s ? s_word_q[IdxW-1:0] : dispatch_p ? p_steps : '0;
        op_kind_q <= dispatch_l ? OP_L : dispatch_sq ? OP_SQ : dispatch_t ? OP_T :
            dispatch_s ? OP_S : per_lane ? OP_PL : OP_PT;
      end
    end
  end

  function automatic logic [IrcMaxM-1:0] col_rows_of(logic [IdxW-1:0] col);
    for (int r = 0; r < IrcMaxM; r++) begin
      col_rows_of[r] = (IdxW'(r) > col) && (r < 32'(m_q));
    end
  endfunction

  // Operands
  wx_t [MacLanes-1:0] l_word;
  tag_t lane_tag;
  tag_t tree_tag;

  // L store, written a column at a time by the product lanes
  localparam int unsigned LEntries = IrcMaxM * (IrcMaxM - 1) / 2;

  wx_t [LEntries-1:0] l_q;

  for (genvar i = 1; i < IrcMaxM; i++) begin : gen_row
    for (genvar k = 0; k < i; k++) begin : gen_col
      always_ff @(posedge clk_i) begin
        if (l_we && (i > 32'(lane_tag.col)) && (i < 32'(m_q)) && (lane_tag.col == IdxW'(k))) begin
          l_q[i*(i-1)/2+k] <= l_word[i];
        end
      end
    end
  end

  assign lstore_o = l_q;

  // Operations in flight: lane sums after MacLatency, tree sums after TreeLatency
  tag_t lane_line_q[ 1:MacLatency];
  tag_t tree_line_q[1:TreeLatency];
  tag_t push;
  logic push_tree;

  assign push.valid = 1'b1;
  assign push.kind  = op_e'(grant_code_i);
  assign push.col   = grant_col_i;
  assign push.step  = grant_step_i;
  assign push_tree  = grant_tree_i;

  // Every tree issue has sums of its own, a per-lane operation only its last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= MacLatency; s++) begin
        lane_line_q[s] <= '0;
      end
      for (int s = 1; s <= TreeLatency; s++) begin
        tree_line_q[s] <= '0;
      end
    end else if (clear_i) begin
      for (int s = 1; s <= MacLatency; s++) begin
        lane_line_q[s] <= '0;
      end
      for (int s = 1; s <= TreeLatency; s++) begin
        tree_line_q[s] <= '0;
      end
    end else begin
      lane_line_q[1] <= (grant_i && grant_last_i && !push_tree) ? push : '0;
      tree_line_q[1] <= (grant_i && push_tree) ? push : '0;
      for (int s = 2; s <= MacLatency; s++) begin
        lane_line_q[s] <= lane_line_q[s-1];
      end
      for (int s = 2; s <= TreeLatency; s++) begin
        tree_line_q[s] <= tree_line_q[s-1];
      end
    end
  end

  logic in_flight;

  always_comb begin
    in_flight = op_busy_q || op_held_i || (ex_open_q != '0) || (rsq_open_q != '0);
    for (int s = 1; s <= MacLatency; s++) begin
      in_flight = in_flight || lane_line_q[s].valid;
    end
    for (int s = 1; s <= TreeLatency; s++) begin
      in_flight = in_flight || tree_line_q[s].valid;
    end
  end

  assign lane_tag = lane_line_q[MacLatency];
  assign tree_tag = tree_line_q[TreeLatency];

  // Lane sums rounded: L products by rnd(x, 22), T negated by rnd(~x, 22)
  logic lane_sums;
  logic tree_sums;
  wx_t [MacLanes-1:0] lane_word;

  assign lane_sums = lane_tag.valid && !stop;
  assign tree_sums = tree_tag.valid && !stop;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      lane_word[l] = round_word(
        mac_rsp_i.lane_sums[l].re[AccW-1:HalfShift],
        mac_rsp_i.lane_sums[l].im[AccW-1:HalfShift],
        ProductShift,
        lane_tag.kind == OP_T
      );
    end
  end

  assign l_word = lane_word;
  assign l_we   = lane_sums && (lane_tag.kind == OP_L);

  // Tree sums of S rounded by the row's pivot shift
  logic [IdxW:0] tree_mirror;
  logic tree_low;
  wx_t s_high;
  wx_t s_low;

  assign tree_mirror = (IdxW + 1)'(m_q) - (IdxW + 1)'(tree_tag.step);
  assign tree_low = (tree_tag.step != '0) && (tree_mirror > (IdxW + 1)'(tree_tag.step)) &&
      (tree_mirror < (IdxW + 1)'(tree_tag.col));
  assign s_high = round_word(
      tree_rsp_i.hi.re[AccW-1:HalfShift],
      tree_rsp_i.hi.im[AccW-1:HalfShift],
      4'd11 - u_q[tree_tag.col],
      1'b0
  );
  assign s_low = round_word(
      tree_rsp_i.lo.re[AccW-1:HalfShift],
      tree_rsp_i.lo.im[AccW-1:HalfShift],
      4'd11 - u_q[tree_tag.col],
      1'b0
  );

  // Tree P items: 2q and 2q + 1, or q alone past eight columns
  logic tree_two;
  logic [IdxW:0] item_lo;
  logic [IdxW:0] item_hi;
  logic [IdxW:0] slot_lo;
  logic [IdxW:0] slot_hi;
  logic item_hi_valid;

  assign tree_two = ({tree_tag.col, 1'b0} <= (IdxW + 1)'(MacLanes));
  assign item_lo = tree_two ? {tree_tag.step, 1'b0} : (IdxW + 1)'(tree_tag.step);
  assign item_hi = item_lo + 1'b1;
  assign slot_lo = (item_lo == '0) ? '0 : (IdxW + 1)'(tree_tag.col) + item_lo;
  assign slot_hi = (IdxW + 1)'(tree_tag.col) + item_hi;
  assign item_hi_valid = tree_two && (IrcDimW'(item_hi) < m_q - IrcDimW'(tree_tag.col));

  // Exact sum requests: the first pivot, the sums of the column, or a diagonal pivot
  logic [IdxW-1:0] sum_pick;
  logic sum_any;

  always_comb begin
    sum_pick = '0;
    sum_any  = 1'b0;
    for (int r = IrcMaxM - 1; r >= 0; r--) begin
      if (sum_valid_q[r]) begin
        sum_pick = IdxW'(r);
        sum_any  = 1'b1;
      end
    end
  end

  logic ex_first_pivot;
  logic ex_diag_pivot;
  logic ex_square;
  logic ex_sum;
  logic square_now;

  assign ex_first_pivot = (state_q == C_RUN) && !piv0_sent_q;
  assign ex_diag_pivot = (state_q == C_DIAG) && (diag_issue_q < (IdxW + 1)'(m_q));
  // The square goes to the exact path as it arrives, or waits behind the other context
  assign square_now = lane_sums && (lane_tag.kind == OP_SQ);
  assign ex_square = (state_q == C_RUN) && (square_valid_q || square_now);
  assign ex_sum = (state_q == C_RUN) && sum_any && !ex_square && u_valid_q[col_q];
  assign ex_valid_o = ex_first_pivot || ex_diag_pivot || ex_square || ex_sum;

  always_comb begin
    ex_cross_o = 1'b0;
    ex_pivot_o = 1'b0;
    ex_use_partial_o = 1'b0;
    ex_diag_o = diag_rule_q;
    ex_row_o = sum_pick;
    ex_col_o = col_q;
    ex_u_o = u_q[col_q];
    ex_value_o = sum_q[sum_pick];
    if (ex_first_pivot || ex_diag_pivot) begin
      ex_pivot_o = 1'b1;
      ex_row_o   = ex_first_pivot ? '0 : diag_issue_q[IdxW-1:0];
      ex_col_o   = ex_row_o;
      ex_value_o = '0;
    end else if (ex_square) begin
      ex_pivot_o = 1'b1;
      ex_use_partial_o = 1'b1;
      ex_row_o = square_valid_q ? square_row_q : lane_tag.col + 1'b1;
      ex_col_o = ex_row_o;
      ex_value_o = '0;
      ex_value_o.re = square_valid_q ? square_q : mac_rsp_i.lane_sums[0].re;
    end else if (sum_pick == '0) begin
      ex_row_o = sum_row0_q;
      ex_col_o = sum_row0_q;
    end else begin
      ex_cross_o = 1'b1;
    end
  end

  assign e_o = e_q;
  assign fl_o = fl_q;
  assign partial_o = partial_q;

  // Start reads
  assign scan_valid_o = ((state_q == C_META) && !meta_sent_q) ||
      ((state_q == C_SCAN) && (scan_issue_q < m_q));
  assign scan_entry_o = (state_q == C_META) ? '0 : tri_index(
      IdxW'(scan_issue_q), IdxW'(scan_issue_q)
  );

  // RSQRT requests: the lowest pending row
  logic [IdxW-1:0] rsq_pick;

  always_comb begin
    rsq_pick = '0;
    for (int r = IrcMaxM - 1; r >= 0; r--) begin
      if (rsq_pend_q[r]) begin
        rsq_pick = IdxW'(r);
      end
    end
  end

  // A pivot asks in the cycle it arrives when no older row is waiting
  logic piv_now;
  logic rsq_direct;

  assign piv_now = piv_valid_i && (piv_ctx_i == Index) && !piv_indefinite_i && running;
  assign rsq_direct = (rsq_pend_q == '0) && piv_now;
  assign rsq_valid_o = ((rsq_pend_q != '0) && running) || rsq_direct;
  assign rsq_row_o = rsq_direct ? piv_row_i : rsq_pick;
  assign rsq_x_o = rsq_direct ? piv_f_i : f_q[rsq_pick];
  assign rsq_own = rsq_rsp_valid_i && (rsq_rsp_i.client == 2'(RsqClientWht)) &&
      (rsq_rsp_i.tag[0] == Index);

  // W rows, one masked word per column pair
  logic [IdxW:0] w_mirror;
  logic w_low;
  logic [IdxW-1:0] w_low_lane;
  logic w_grant;
  logic w_row_last;
  logic [WxW:0] w_mag;

  assign w_mirror = (IdxW + 1)'(m_q) - (IdxW + 1)'(w_word_q);
  assign w_low = (w_word_q != '0) && (w_mirror > (IdxW + 1)'(w_word_q)) &&
      (w_mirror <= (IdxW + 1)'(wrow_q));
  assign w_low_lane = IdxW'((IdxW + 1)'(wrow_q) - w_mirror);
  assign w_valid_o = w_active_q && !stop;
  assign w_grant = w_valid_o && w_ready_i;
  assign w_row_last = (w_word_q == w_last_word);
  assign w_waddr_o = wword_addr(w_q.idx, WWordW'(w_word_q));

  always_comb begin
    w_wmask_o = '0;
    w_wdata_o = '0;
    w_wmask_o[wrow_q] = 1'b1;
    w_wdata_o[wrow_q] = row_q[w_word_q];
    w_mag = (WxW + 1)'(magnitude(row_q[w_word_q].re)) + (WxW + 1)'(magnitude(row_q[w_word_q].im));
    if (w_low) begin
      w_wmask_o[w_low_lane] = 1'b1;
      w_wdata_o[w_low_lane] = row_q[w_mirror[IdxW-1:0]];
    end
  end

  logic [WxW:0] w_mag_low;
  logic [RowSumW-1:0] row_total;

  assign w_mag_low = w_low ? (WxW + 1)'(magnitude(
      row_q[w_mirror[IdxW-1:0]].re
  )) + (WxW + 1)'(magnitude(
      row_q[w_mirror[IdxW-1:0]].im
  )) : '0;
  assign row_total = row_acc_q + RowSumW'(w_mag) + RowSumW'(w_mag_low);

  // Loads of the column and row stores
  logic col0_load;
  logic row_load;
  logic signed [31:0] scan_entry;

  assign col0_load  = (state_q == C_RUN) && col_ops && (col_q == '0) && !p_sent_q && u_valid_q[0];
  assign row_load   = (lane_sums && (lane_tag.kind == OP_T)) || row_zero;
  assign scan_entry = fread_data_i.data[64*scan_pos_q+:32];

  // Operands and results, kept without reset beside their valid bits
  always_ff @(posedge clk_i) begin
    if ((state_q == C_IDLE) && start_i) begin
      base_q <= start_ptr_i;
    end
    if ((state_q == C_META) && scan_data_valid_i) begin
      slot_q <= fread_data_i.slot;
    end
    if (scan_valid_o && scan_ready_i) begin
      scan_pos_q <= scan_entry_o[1:0];
    end
    if ((state_q == C_SCAN) && scan_data_valid_i && ((scan_got_q == '0) || (scan_entry > dmax_q)))
    begin
      dmax_q <= scan_entry;
    end
    if (state_q == C_SCALE) begin
      e_q <= EW'((7'd46 - 7'(bit_length(dmax_q))) >> 1);
    end
    if (state_q == C_FLOOR) begin
      if (2 * e_q >= 20) begin
        fl_q <= FloorW'(dmax_q) << (2 * e_q - 20);
      end else begin
        fl_q <= FloorW'(dmax_q >> (20 - 2 * e_q));
      end
    end
    if (rsq_own) begin
      y_q[rsq_rsp_i.tag[IdxW:1]] <= rsq_rsp_i.y;
    end
    if (piv_valid_i && (piv_ctx_i == Index)) begin
      u_q[piv_row_i] <= piv_u_i;
      f_q[piv_row_i] <= piv_f_i;
    end
    if (res_valid_i && (res_ctx_i == Index)) begin
      if (res_cross_i) begin
        pword_q[res_row_i] <= res_word_i;
      end else begin
        partial_q <= res_exact_i;
      end
    end

    // Column sums: zero for column 0, from the lanes or from the tree
    if (col0_load) begin
      sum_q <= '0;
      sum_row0_q <= IdxW'(1);
    end
    if (lane_sums && (lane_tag.kind == OP_PL)) begin
      for (int r = 0; r < IrcMaxM; r++) begin
        if (col_rows_of(lane_tag.col) [r] || r == 0) begin
          sum_q[r] <= mac_rsp_i.lane_sums[r];
        end
      end
      sum_row0_q <= lane_tag.col + 1'b1;
    end
    if (tree_sums && (tree_tag.kind == OP_PT)) begin
      sum_q[slot_lo[IdxW-1:0]] <= tree_rsp_i.lo;
      if (item_hi_valid) begin
        sum_q[slot_hi[IdxW-1:0]] <= tree_rsp_i.hi;
      end
      if (item_lo == '0) begin
        sum_row0_q <= tree_tag.col + 1'b1;
      end
    end
    if (lane_sums && (lane_tag.kind == OP_SQ)) begin
      square_q <= mac_rsp_i.lane_sums[0].re;
      square_row_q <= lane_tag.col + 1'b1;
    end

    // S of the row, then the row as written
    if (tree_sums && (tree_tag.kind == OP_S)) begin
      row_q[tree_tag.step] <= s_high;
      if (tree_low) begin
        row_q[tree_mirror[IdxW-1:0]] <= s_low;
      end
    end
    if (row_load) begin
      for (int j = 0; j < IrcMaxM; j++) begin
        if (row_zero || IdxW'(j) >= srow_q) begin
          row_q[j] <= '0;
        end else begin
          row_q[j] <= lane_word[j];
        end
      end
      row_q[srow_q].re <= diag_word(y_q[srow_q], u_q[srow_q]);
    end
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      meta_sent_q <= 1'b0;
      u_valid_q <= '0;
      y_valid_q <= '0;
      rsq_pend_q <= '0;
      rsq_open_q <= '0;
      sum_valid_q <= '0;
      square_valid_q <= 1'b0;
      pword_valid_q <= '0;
      partial_valid_q <= 1'b0;
      ex_open_q <= '0;
      w_active_q <= 1'b0;
      rows_done_q <= 1'b0;
      srows_done_q <= 1'b0;
      mode_q <= MODE_ZERO;
      floored_q <= 1'b0;
      diag_rule_q <= 1'b0;
      killed_q <= 1'b0;
      w_q <= '0;
      m_q <= '0;
      wsum_q <= '0;
      start_run();
    end else if (clear_i) begin
      state_q <= C_IDLE;
      meta_sent_q <= 1'b0;
      u_valid_q <= '0;
      y_valid_q <= '0;
      rsq_pend_q <= '0;
      rsq_open_q <= '0;
      sum_valid_q <= '0;
      square_valid_q <= 1'b0;
      pword_valid_q <= '0;
      partial_valid_q <= 1'b0;
      ex_open_q <= '0;
      w_active_q <= 1'b0;
      rows_done_q <= 1'b0;
      srows_done_q <= 1'b0;
      mode_q <= MODE_ZERO;
      floored_q <= 1'b0;
      diag_rule_q <= 1'b0;
      killed_q <= 1'b0;
      w_q <= '0;
      m_q <= '0;
      wsum_q <= '0;
      start_run();
    end else begin
      // Exact path and RSQRT round trips
      ex_open_q <= ex_open_q + (IdxW + 1)'(ex_valid_o && ex_ready_i) -
          (IdxW + 1)'(res_valid_i && (res_ctx_i == Index)) -
          (IdxW + 1)'(piv_valid_i && (piv_ctx_i == Index));
      rsq_open_q <= rsq_open_q + (IdxW + 1)'(rsq_valid_o && rsq_ready_i) - (IdxW + 1)'(rsq_own);
      if (rsq_valid_o && rsq_ready_i && !rsq_direct) begin
        rsq_pend_q[rsq_pick] <= 1'b0;
      end
      if (rsq_own) begin
        y_valid_q[rsq_rsp_i.tag[IdxW:1]] <= 1'b1;
      end

      // Exact results
      if (ex_valid_o && ex_ready_i) begin
        if (ex_first_pivot) begin
          piv0_sent_q <= 1'b1;
        end else if (ex_diag_pivot) begin
          diag_issue_q <= diag_issue_q + 1'b1;
        end else if (ex_square) begin
          square_valid_q <= 1'b0;
        end else begin
          sum_valid_q[sum_pick] <= 1'b0;
        end
      end
      if (res_valid_i && (res_ctx_i == Index) && !stop) begin
        if (res_cross_i) begin
          pword_valid_q[res_row_i] <= 1'b1;
        end else begin
          partial_valid_q <= 1'b1;
        end
      end
      if (piv_valid_i && (piv_ctx_i == Index) && !stop) begin
        if (piv_indefinite_i) begin
          state_q <= C_ABORT;
        end else begin
          u_valid_q[piv_row_i] <= 1'b1;
          if (!(rsq_direct && rsq_ready_i)) begin
            rsq_pend_q[piv_row_i] <= 1'b1;
          end
          if (piv_floored_i && !diag_rule_q) begin
            floored_q <= 1'b1;
          end
        end
      end

      // Column sums: zero for column 0, from the lanes or from the tree
      if (col0_load) begin
        p_sent_q <= 1'b1;
        sum_valid_q <= col_rows | IrcMaxM'(1);
      end
      if (dispatch_p) begin
        p_sent_q <= 1'b1;
      end
      if (lane_sums && (lane_tag.kind == OP_PL)) begin
        sum_valid_q <= sum_valid_q | col_rows_of(lane_tag.col) | IrcMaxM'(1);
      end
      if (tree_sums && (tree_tag.kind == OP_PT)) begin
        sum_valid_q[slot_lo[IdxW-1:0]] <= 1'b1;
        if (item_hi_valid) begin
          sum_valid_q[slot_hi[IdxW-1:0]] <= 1'b1;
        end
      end

      // L column, then the square that closes the next pivot
      if (dispatch_l) begin
        l_sent_q <= 1'b1;
      end
      if (l_we) begin
        l_done_q <= 1'b1;
        l_cols_q <= l_cols_q + 1'b1;
      end
      if (dispatch_sq) begin
        sq_sent_q <= 1'b1;
      end
      if (square_now && !(ex_valid_o && ex_ready_i)) begin
        square_valid_q <= 1'b1;
      end
      if ((state_q == C_RUN) && col_ops && sq_sent_q && l_done_q) begin
        col_q <= col_q + 1'b1;
        p_sent_q <= 1'b0;
        l_sent_q <= 1'b0;
        l_done_q <= 1'b0;
        sq_sent_q <= 1'b0;
        pword_valid_q <= '0;
        partial_valid_q <= 1'b0;
      end

      // S and T of row srow
      if (dispatch_s) begin
        s_word_q <= s_word_q + 1'b1;
      end
      if (tree_sums && (tree_tag.kind == OP_S)) begin
        s_back_q <= s_back_q + 1'b1;
      end
      if (dispatch_t) begin
        t_sent_q <= 1'b1;
      end
      if (row_load) begin
        w_active_q <= 1'b1;
        wrow_q <= srow_q;
        w_word_q <= '0;
        if (srow_q == last_row) begin
          srows_done_q <= 1'b1;
        end else begin
          srow_q <= srow_q + 1'b1;
        end
        s_word_q <= '0;
        s_back_q <= '0;
        t_sent_q <= 1'b0;
      end

      // Row writes and the largest row sum
      if (w_grant) begin
        w_word_q  <= w_word_q + 1'b1;
        row_acc_q <= row_total;
        if (w_row_last) begin
          w_active_q <= 1'b0;
          row_acc_q <= '0;
          wsum_q <= (row_total > wsum_q) ? row_total : wsum_q;
          if (wrow_q == last_row) begin
            rows_done_q <= 1'b1;
          end
        end
      end

      unique case (state_q)
        C_IDLE: begin
          if (start_i) begin
            meta_sent_q <= 1'b0;
            state_q <= C_META;
          end
        end
        C_META: begin
          if (scan_valid_o && scan_ready_i) begin
            meta_sent_q <= 1'b1;
          end
          if (scan_data_valid_i) begin
            w_q <= fread_data_i.w;
            killed_q <= fread_data_i.killed;
            m_q <= IrcDimW'(shape_i[fread_data_i.slot].m);
            mode_q <= MODE_ZERO;
            floored_q <= 1'b0;
            diag_rule_q <= 1'b0;
            wsum_q <= '0;
            row_acc_q <= '0;
            scan_issue_q <= '0;
            scan_got_q <= '0;
            state_q <= (fread_data_i.killed || !fread_data_i.w.valid) ? C_FINISH : C_SCAN;
          end
        end
        C_SCAN: begin
          if (scan_valid_o && scan_ready_i) begin
            scan_issue_q <= scan_issue_q + 1'b1;
          end
          if (scan_data_valid_i) begin
            scan_got_q <= scan_got_q + 1'b1;
            if (scan_got_q == last_row) begin
              state_q <= C_SCALE;
            end
          end
        end
        C_SCALE: begin
          state_q <= (dmax_q <= 0) ? C_FINISH : C_FLOOR;
        end
        C_FLOOR: begin
          mode_q <= MODE_CHOLESKY;
          start_run();
          state_q <= C_RUN;
        end
        C_RUN: begin
          if (rows_done_q && !in_flight) begin
            state_q <= C_FINISH;
          end
        end
        C_ABORT: begin
          if (!in_flight) begin
            start_run();
            mode_q <= MODE_DIAGONAL;
            diag_rule_q <= 1'b1;
            floored_q <= 1'b0;
            wsum_q <= '0;
            state_q <= C_DIAG;
          end
        end
        C_DIAG: begin
          if (rows_done_q && !in_flight) begin
            state_q <= C_FINISH;
          end
        end
        C_FINISH: begin
          if (done_ack_i) begin
            state_q <= C_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  task automatic start_run();
    col_q <= '0;
    l_cols_q <= '0;
    p_sent_q <= 1'b0;
    l_sent_q <= 1'b0;
    l_done_q <= 1'b0;
    sq_sent_q <= 1'b0;
    piv0_sent_q <= 1'b0;
    diag_issue_q <= '0;
    sum_valid_q <= '0;
    square_valid_q <= 1'b0;
    pword_valid_q <= '0;
    partial_valid_q <= 1'b0;
    u_valid_q <= '0;
    y_valid_q <= '0;
    rsq_pend_q <= '0;
    srow_q <= '0;
    srows_done_q <= 1'b0;
    s_word_q <= '0;
    s_back_q <= '0;
    t_sent_q <= 1'b0;
    w_active_q <= 1'b0;
    wrow_q <= '0;
    w_word_q <= '0;
    rows_done_q <= 1'b0;
    row_acc_q <= '0;
    scan_issue_q <= '0;
    scan_got_q <= '0;
  endtask

  // Outcome
  logic [LenW-1:0] wa;

  assign wa = bit_length(32'(wsum_q));
  assign idle_o = (state_q == C_IDLE);
  assign base_o = base_q;
  assign done_o = (state_q == C_FINISH);
  assign slot_o = slot_q;
  assign w_o = w_q;
  assign killed_o = killed_q;
  assign factor_o.mode = mode_q;
  assign factor_o.e = (mode_q == MODE_ZERO) ? '0 : e_q;
  assign factor_o.wa = (mode_q == MODE_ZERO) ? '0 : WaW'(wa);
  assign m_o = m_q;
  assign floored_o = floored_q && (mode_q == MODE_CHOLESKY);

  logic own_lane_rsp;
  logic own_tree_rsp;
  logic unused;

  assign own_lane_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFactor));
  assign own_tree_rsp = tree_valid_i && (tree_rsp_i.client == 2'(ClientFactor));
  assign unused = ^{rsq_rsp_i, mac_rsp_i.client, tree_rsp_i.client, fread_data_i, res_exact_i,
                   lane_tag.step, slot_lo[IdxW], slot_hi[IdxW], l_word[0]};

  // Handshakes
  `OYX_ASSERT(IssueHeld, (op_valid_o && !op_take_i && !clear_i) |=> (stop || (op_valid_o && $stable
                         ({op_kind_q, op_col_q, op_step_q}))))
  `OYX_ASSERT(LaneSumsOnTag, lane_tag.valid |-> own_lane_rsp)
  `OYX_ASSERT(TreeSumsOnTag, tree_tag.valid |-> own_tree_rsp)
  `OYX_ASSERT_NEVER(RsqAnswerUnasked, rsq_own && (rsq_open_q == '0))
  `OYX_ASSERT_NEVER(RsqPendWhileOpen, (state_q == C_RUN) && rsq_valid_o && (rsq_open_q != '0))
  `OYX_ASSERT_NEVER(ExactWhileIdle, ex_valid_o && !running)
  `OYX_ASSERT_NEVER(ExactCountWraps, ex_open_q == '1)
  `OYX_ASSERT_NEVER(ScanWhileBusy, scan_valid_o && (state_q inside {C_RUN, C_DIAG, C_ABORT}))

  // Own stores
  `OYX_ASSERT(WriteOwnSlot, w_valid_o |-> (w_q.valid && !killed_q && running))
  `OYX_ASSERT_NEVER(SumOverwritten,
                    lane_sums && (lane_tag.kind == OP_PL) && ((sum_valid_q & col_rows) != '0))
  `OYX_ASSERT_NEVER(PartialOverwritten,
                    res_valid_i && (res_ctx_i == Index) && !res_cross_i && partial_valid_q && !stop)
  `OYX_ASSERT_NEVER(SquareOverwritten, lane_sums && (lane_tag.kind == OP_SQ) && square_valid_q)
  `OYX_ASSERT(WordHeld, (w_valid_o && !w_ready_i && !clear_i) |=> (stop || (w_valid_o && $stable
                        ({w_waddr_o, w_wmask_o}))))
  `OYX_ASSERT(SumsBeforeTheirRow,
              (tree_sums && (tree_tag.kind == OP_S)) |-> (tree_tag.col == srow_q) && !t_sent_q)
  `OYX_ASSERT(SAfterItsWord,
              (tree_sums && (tree_tag.kind == OP_S) && w_active_q) |-> (w_word_q > tree_tag.step))
  `OYX_ASSERT_NEVER(RowOverwritten, lane_sums && (lane_tag.kind == OP_T) && w_active_q)
  `OYX_ASSERT_NEVER(PivotTwice,
                    piv_valid_i && (piv_ctx_i == Index) && !stop && u_valid_q[piv_row_i])
  `OYX_ASSERT(MBeyondIrcMaxM, (state_q == C_SCAN) |-> ((m_q != '0) && (32'(m_q) <= IrcMaxM)))

endmodule
