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
  localparam int unsigned LEntries = MaxM * (MaxM - 1) / 2;
  localparam int unsigned LIdxW = $clog2(LEntries);
  localparam int unsigned ExactW = 56;
  localparam int unsigned ChunkW = ExactW / 2;
  localparam int unsigned ScaledW = 32 + 2 * 22;
  localparam int unsigned PivotW = 46;
  localparam int unsigned FloorW = 26;
  localparam int unsigned RowSumW = 28;
  localparam int unsigned LenW = 6;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned CountW = 4;
  localparam logic [ShiftW-1:0] ProductShift = ShiftW'(21);

  // Largest scaled entry kept exactly; anything beyond saturates every result it reaches
  localparam logic signed [ScaledW-1:0] ScaledMax = (ScaledW'(1) <<< 53) - 1;
  localparam logic signed [ScaledW-1:0] ScaledMin = -(ScaledW'(1) <<< 53);

  typedef logic signed [ExactW-1:0] exact_t;

  typedef enum logic [2:0] {
    OP_P,
    OP_DBASE,
    OP_DPIVOT,
    OP_SQ,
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

  typedef struct packed {
    exact_t im;
    exact_t re;
  } exact_cplx_t;

  typedef enum logic [3:0] {
    F_IDLE,
    F_META,
    F_SCAN,
    F_SCALE,
    F_FLOOR,
    F_PIVOT0,
    F_COLUMN,
    F_DIAG_ROW,
    F_DIAG_WAIT,
    F_DIAG_LOW,
    F_DIAG_HIGH,
    F_FINISH
  } fstate_e;

  typedef enum logic [1:0] {
    A_P1,
    A_DBASE,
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

  function automatic logic [LenW-1:0] bit_length(logic [ExactW-1:0] value);
    bit_length = '0;
    for (int b = 0; b < ExactW; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
  endfunction

  // Entry (m, n) of the covariance item
  function automatic logic [5:0] tri_index(logic [IdxW-1:0] m, logic [IdxW-1:0] n);
    return ((6'(m) * (6'(m) + 1'b1)) >> 1) + 6'(n);
  endfunction

  // Entry (i, k) of the L store, k < i
  function automatic logic [LIdxW-1:0] l_index(logic [IdxW-1:0] i, logic [IdxW-1:0] k);
    if (k >= i) begin
      return '0;
    end
    return LIdxW'(((6'(i) * (6'(i) - 1'b1)) >> 1) + 6'(k));
  endfunction

  // Half of a 25-bit operand for the 16-bit sample side
  function automatic logic signed [15:0] half(logic signed [CoefW-1:0] value, logic hi);
    logic signed [CoefW-HalfShift-1:0] top;
    top = value[CoefW-1:HalfShift];
    return hi ? 16'(top) : 16'({4'd0, value[HalfShift-1:0]});
  endfunction

  function automatic cplx16_t half_cplx(wx_t value, logic hi);
    cplx16_t result;
    result.re = half(CoefW'(value.re), hi);
    result.im = half(CoefW'(value.im), hi);
    return result;
  endfunction

  function automatic coef_t conj_coef(wx_t value);
    coef_t result;
    result.re = CoefW'(value.re);
    result.im = -CoefW'(value.im);
    return result;
  endfunction

  // sat_24(rnd(value, shift + 1)): drop shift bits, then round the last one away
  function automatic logic signed [WxW-1:0] round_sat(logic signed [AccW-1:0] value,
                                                      logic [ShiftW-1:0] shift);
    logic signed [AccW-1:0] kept;
    logic signed [WxW+2:0] rounded;
    kept = value >>> shift;
    if (kept > AccW'((1 << WxW) - 2)) begin
      return WxW'((1 << (WxW - 1)) - 1);
    end
    if (kept < -AccW'((1 << WxW) + 1)) begin
      return WxW'(1 << (WxW - 1));
    end
    rounded = ((WxW + 3)'(kept) + 1'b1) >>> 1;
    return rounded[WxW-1:0];
  endfunction

  // Entry times 2^(2e), clamped where the clamp cannot change a saturated result
  function automatic exact_t scale_entry(logic signed [31:0] value, logic [EW-1:0] e);
    logic signed [ScaledW-1:0] wide;
    wide = ScaledW'(value) <<< (2 * e);
    if (wide > ScaledMax) begin
      wide = ScaledMax;
    end
    if (wide < ScaledMin) begin
      wide = ScaledMin;
    end
    return ExactW'(wide);
  endfunction

  function automatic logic [RowSumW-1:0] magnitude(logic signed [WxW-1:0] value);
    return value[WxW-1] ? RowSumW'(-(WxW + 1)'(value)) : RowSumW'(value);
  endfunction

  // Carry-save step
  function automatic exact_cplx_t csa_sum(exact_t a, exact_t b, exact_t c);
    exact_cplx_t result;
    result.re = a ^ b ^ c;
    result.im = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Control state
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
  logic [LenW-1:0] wa_q;

  assign last_row = IdxW'(m_q - 1'b1);

  // Covariance reads of the start: meta beat, then the diagonal
  logic scan_read;
  logic [IdxW-1:0] scan_idx;
  logic [DimW-1:0] scan_issue_q;
  logic [5:0] scan_entry_q;
  logic [IdxW-1:0] scan_got_q;
  logic scan_rd_q;
  logic meta_rd_q;

  // Column in progress and its operation lists
  logic [IdxW-1:0] col_q;
  aphase_e a_phase_q;
  logic [IdxW-1:0] a_row_q;
  gphase_e s_phase_q;
  gphase_e lrest_phase_q;
  gphase_e t_phase_q;
  logic lcrit_sent_q;
  logic lcrit_done_q;
  logic sq_sent_q;
  logic a1_done_q;
  logic [CountW-1:0] p_open_q;
  logic [CountW-1:0] s_open_q;
  logic diag_done_q;
  logic has_next;

  assign has_next = (col_q != last_row);

  // Pivot of the current column and of the next one
  logic [3:0] u_cur_q;
  logic [RsqW-1:0] y_cur_q;
  logic y_cur_valid_q;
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

  // Operation being issued
  logic op_busy_q;
  op_e op_kind_q;
  logic op_crit_q;
  logic [IdxW-1:0] op_row_q;
  logic [IdxW-1:0] op_col_q;
  logic op_group_q;
  logic [IdxW-1:0] op_step_q;
  logic [IdxW-1:0] op_step_last_q;
  logic [DimW-1:0] op_k_lo_q;
  logic [DimW-1:0] op_k_hi_q;
  logic [MacLanes-1:0] op_lanes_q;
  logic op_hi_q;
  logic op_issue;

  // L store, row by row below the diagonal
  wx_t l_q[LEntries];

  // Dispatch of the next operation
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

  // Operations in flight: the delay line matches the MAC latency
  tag_t push_tag;
  tag_t dl_q[1:MacLatency];
  tag_t r1_tag_q;
  tag_t r2_tag_q;
  logic pv1_valid_q;
  logic tw_valid_q;
  logic tsum_valid_q;
  logic inflight;
  logic lane_write;

  always_comb begin
    inflight = op_busy_q || r1_tag_q.valid || r2_tag_q.valid || pv1_valid_q || tw_valid_q ||
        tsum_valid_q;
    for (int s = 1; s <= MacLatency; s++) begin
      inflight = inflight || dl_q[s].valid;
    end
  end

  // Pick the next operation: the pivot chain first, then the column's sums, then W
  logic column_drained;
  logic lcrit_ready;
  logic sq_ready;
  logic lrest_ready;
  logic t_ready;
  logic [IdxW:0] next_row;
  logic [IdxW:0] rest_low_row;
  logic [IdxW:0] rest_high_row;

  assign next_row = (IdxW + 1)'(col_q) + 1'b1;
  assign rest_low_row = (IdxW + 1)'(col_q) + (IdxW + 1)'(2);
  assign rest_high_row = (rest_low_row > 4'd4) ? rest_low_row : 4'd4;
  assign lcrit_ready = has_next && !lcrit_sent_q && y_cur_valid_q && a1_done_q;
  assign sq_ready = has_next && lcrit_done_q && !sq_sent_q;
  assign lrest_ready = y_cur_valid_q && (a_phase_q == A_DONE) && (p_open_q == '0) &&
      (lrest_phase_q != G_DONE);
  assign t_ready = y_cur_valid_q && (s_phase_q == G_DONE) && (s_open_q == '0) &&
      (t_phase_q != G_DONE);
  assign column_drained = (a_phase_q == A_DONE) && (s_phase_q == G_DONE) &&
      (lrest_phase_q == G_DONE) && (t_phase_q == G_DONE) && (!has_next || sq_sent_q) &&
      !inflight && diag_done_q && (!has_next || pivot_done_q);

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
    if (!op_busy_q && !clear_i) begin
      unique case (state_q)
        F_PIVOT0, F_DIAG_ROW: begin
          if (state_q == F_DIAG_ROW || !pivot_done_q) begin
            dispatch = (state_q == F_DIAG_ROW) || !inflight;
          end
          dispatch_dummy = 1'b1;
          dispatch_kind = OP_DPIVOT;
          dispatch_row = col_q;
        end
        F_COLUMN: begin
          if (lcrit_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_L;
            dispatch_crit = 1'b1;
            dispatch_group = next_row[2];
            dispatch_lanes = MacLanes'(1) << next_row[1:0];
          end else if (sq_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_SQ;
            dispatch_row = next_row[IdxW-1:0];
            dispatch_step = IdxW'(col_q[2]);
            dispatch_step_last = IdxW'(col_q[2]);
            dispatch_k_lo = DimW'(col_q);
            dispatch_k_hi = DimW'(col_q) + 1'b1;
          end else if (a_phase_q != A_DONE) begin
            dispatch = 1'b1;
            dispatch_dummy = (col_q == '0);
            dispatch_kind = (a_phase_q == A_DBASE) ? OP_DBASE : OP_P;
            dispatch_row = (a_phase_q == A_P) ? a_row_q : next_row[IdxW-1:0];
            dispatch_step_last = IdxW'((col_q - 1'b1) >> 2);
          end else if (s_phase_q != G_DONE) begin
            dispatch = 1'b1;
            dispatch_kind = OP_S;
            dispatch_row = col_q;
            dispatch_group = (s_phase_q == G_HIGH);
            dispatch_step = (s_phase_q == G_HIGH) ? IdxW'(4) : '0;
            dispatch_step_last = col_q - 1'b1;
          end else if (lrest_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_L;
            dispatch_group = (lrest_phase_q == G_HIGH);
            for (int l = 0; l < MacLanes; l++) begin
              logic [IdxW:0] row;
              row = (IdxW + 1)'({dispatch_group, 2'(l)});
              dispatch_lanes[l] = (row >= rest_low_row) && (row < (IdxW + 1)'(m_q));
            end
          end else if (t_ready) begin
            dispatch = 1'b1;
            dispatch_kind = OP_T;
            dispatch_row = col_q;
            dispatch_group = (t_phase_q == G_HIGH);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Issue walker
  logic issue_last;

  assign mac_req_valid_o = op_busy_q;
  assign op_issue = mac_req_valid_o && mac_req_ready_i;
  assign issue_last = op_hi_q && (op_step_q == op_step_last_q);

  always_comb begin
    wx_t row_entry;
    mac_req_o = '0;
    mac_req_o.first = !op_hi_q && (op_step_q == ((op_kind_q == OP_S && op_group_q) ?
        IdxW'(4) : (op_kind_q == OP_SQ) ? op_step_last_q : '0));
    mac_req_o.last = issue_last;
    mac_req_o.hi = op_hi_q;
    mac_req_o.coef_src = COEF_IMM;
    mac_req_o.waddr = {w_q.idx, op_step_q, op_group_q};
    row_entry = l_q[l_index(op_col_q, op_step_q)];
    unique case (op_kind_q)
      OP_L: begin
        mac_req_o.lanes = op_lanes_q;
        for (int l = 0; l < MacLanes; l++) begin
          mac_req_o.sample[l] = half_cplx(l_q[l_index({op_group_q, 2'(l)}, op_col_q)], op_hi_q);
          mac_req_o.coef_imm[l].re = CoefW'({1'b0, y_cur_q});
        end
      end
      OP_S: begin
        mac_req_o.coef_src = COEF_LANES;
        for (int l = 0; l < MacLanes; l++) begin
          mac_req_o.lanes[l] = ({1'b0, op_group_q, 2'(l)} <= DimW'(op_step_q));
          mac_req_o.sample[l] = half_cplx(row_entry, op_hi_q);
        end
      end
      OP_T: begin
        mac_req_o.coef_src = COEF_LANES;
        mac_req_o.waddr = {w_q.idx, op_col_q, op_group_q};
        for (int l = 0; l < MacLanes; l++) begin
          mac_req_o.lanes[l] = ({1'b0, op_group_q, 2'(l)} < DimW'(op_col_q));
          mac_req_o.sample[l].re = half(CoefW'({1'b0, y_cur_q}), op_hi_q);
        end
      end
      default: begin
        // Sums over k, lane l taking k = 4 step + l
        for (int l = 0; l < MacLanes; l++) begin
          logic [DimW-1:0] k;
          wx_t a;
          wx_t b;
          k = {1'b0, op_step_q[0], 2'(l)};
          a = l_q[l_index(op_row_q, IdxW'(k))];
          b = (op_kind_q == OP_P) ? l_q[l_index(op_col_q, IdxW'(k))] : a;
          mac_req_o.lanes[l] = (k >= op_k_lo_q) && (k < op_k_hi_q);
          mac_req_o.sample[l] = half_cplx(a, op_hi_q);
          mac_req_o.coef_imm[l] = conj_coef(b);
        end
      end
    endcase
  end

  // Tag of an operation once its last issue is granted, or at once without issues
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
      op_busy_q <= 1'b0;
      for (int s = 1; s <= MacLatency; s++) begin
        dl_q[s] <= '0;
      end
    end else if (clear_i) begin
      op_busy_q <= 1'b0;
      for (int s = 1; s <= MacLatency; s++) begin
        dl_q[s] <= '0;
      end
    end else begin
      dl_q[1] <= push_tag;
      for (int s = 2; s <= MacLatency; s++) begin
        dl_q[s] <= dl_q[s-1];
      end
      if (op_issue) begin
        op_hi_q <= !op_hi_q;
        if (op_hi_q) begin
          op_step_q <= op_step_q + 1'b1;
        end
        if (issue_last) begin
          op_busy_q <= 1'b0;
        end
      end
      if (dispatch && !dispatch_dummy) begin
        op_busy_q      <= 1'b1;
        op_kind_q      <= dispatch_kind;
        op_crit_q      <= dispatch_crit;
        op_row_q       <= dispatch_row;
        op_col_q       <= dispatch_col;
        op_group_q     <= dispatch_group;
        op_step_q      <= dispatch_step;
        op_step_last_q <= dispatch_step_last;
        op_k_lo_q      <= dispatch_k_lo;
        op_k_hi_q      <= dispatch_k_hi;
        op_lanes_q     <= dispatch_lanes;
        op_hi_q        <= 1'b0;
      end
    end
  end

  // Covariance reads: the start's reads, then each sum's own entry three cycles after its issue
  tag_t read_tag;
  logic [5:0] read_entry;
  logic [5:0] scaled_entry;
  logic [1:0] scaled_pos;
  logic signed [31:0] entry_re;
  logic signed [31:0] entry_im;

  assign read_tag = dl_q[MacLatency-2];
  assign scan_read = (state_q == F_SCAN) && (scan_issue_q < m_q);
  assign scan_idx = IdxW'(scan_issue_q);

  always_comb begin
    read_entry = '0;
    fread_valid_o = 1'b0;
    if (state_q == F_META) begin
      fread_valid_o = !meta_rd_q;
    end else if (scan_read) begin
      fread_valid_o = 1'b1;
      read_entry = tri_index(scan_idx, scan_idx);
    end else if (read_tag.valid &&
                 (read_tag.kind == OP_P || read_tag.kind == OP_DBASE || read_tag.kind == OP_DPIVOT)) begin
      fread_valid_o = 1'b1;
      read_entry = (read_tag.kind == OP_P) ? tri_index(read_tag.row, read_tag.col) :
          tri_index(read_tag.row, read_tag.row);
    end
  end

  assign fread_ptr_o = ring_add(base_q, PtrW'(read_entry >> 2));

  // Scaled entry of the sum arriving next cycle
  tag_t scale_tag;
  exact_cplx_t addend_q;

  assign scale_tag = dl_q[MacLatency-1];
  assign scaled_entry = (scale_tag.kind == OP_P) ? tri_index(scale_tag.row, scale_tag.col) :
      tri_index(scale_tag.row, scale_tag.row);
  assign scaled_pos = scaled_entry[1:0];
  assign entry_re = fread_data_i.data[64*scaled_pos+:32];
  assign entry_im = fread_data_i.data[64*scaled_pos+32+:32];

  exact_t dbase_q;

  always_ff @(posedge clk_i) begin
    if (scan_read) begin
      scan_entry_q <= tri_index(scan_idx, scan_idx);
    end
    if (scale_tag.valid) begin
      addend_q.re <= (scale_tag.kind == OP_SQ) ? dbase_q : scale_entry(entry_re, e_q);
      addend_q.im <= (scale_tag.kind == OP_P) ? scale_entry(entry_im, e_q) : '0;
    end
  end

  // Lane sums of the operation due now
  tag_t rsp_tag;
  logic own_rsp;
  acc_t [MacLanes-1:0] sums;

  assign rsp_tag = dl_q[MacLatency];
  assign own_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFactor));

  always_comb begin
    sums = mac_rsp_i.lane_sums;
    if (rsp_tag.dummy) begin
      sums = '0;
    end
  end

  // Sums over k: addend minus the four lanes in carry-save form, then the low half
  exact_cplx_t cs_re;
  exact_cplx_t cs_im;
  logic [ChunkW:0] low_re;
  logic [ChunkW:0] low_im;
  logic is_sum;

  assign is_sum = rsp_tag.valid && (rsp_tag.kind inside {OP_P, OP_DBASE, OP_DPIVOT, OP_SQ});

  function automatic exact_cplx_t reduce(exact_t addend, exact_t l0, exact_t l1, exact_t l2,
                                         exact_t l3);
    exact_cplx_t first;
    exact_cplx_t second;
    exact_cplx_t third;
    exact_cplx_t fourth;
    first  = csa_sum(addend, ~l0, ~l1);
    second = csa_sum(~l2, ~l3, ExactW'(4));
    third  = csa_sum(first.re, first.im, second.re);
    fourth = csa_sum(third.re, third.im, second.im);
    return fourth;
  endfunction

  assign cs_re = reduce(addend_q.re, ExactW'(sums[0].re), ExactW'(sums[1].re), ExactW'(sums[2].re),
                        ExactW'(sums[3].re));
  assign cs_im = reduce(addend_q.im, ExactW'(sums[0].im), ExactW'(sums[1].im), ExactW'(sums[2].im),
                        ExactW'(sums[3].im));
  assign low_re = (ChunkW + 1)'(cs_re.re[ChunkW-1:0]) + (ChunkW + 1)'(cs_re.im[ChunkW-1:0]);
  assign low_im = (ChunkW + 1)'(cs_im.re[ChunkW-1:0]) + (ChunkW + 1)'(cs_im.im[ChunkW-1:0]);

  logic [ChunkW:0] r1_low_re_q;
  logic [ChunkW:0] r1_low_im_q;
  logic [ChunkW-1:0] r1_high_re_q[2];
  logic [ChunkW-1:0] r1_high_im_q[2];
  exact_cplx_t exact_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_tag_q <= '0;
      r2_tag_q <= '0;
    end else if (clear_i) begin
      r1_tag_q <= '0;
      r2_tag_q <= '0;
    end else begin
      r1_tag_q <= is_sum ? rsp_tag : '0;
      r2_tag_q <= r1_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_sum) begin
      r1_low_re_q <= low_re;
      r1_low_im_q <= low_im;
      r1_high_re_q[0] <= cs_re.re[ExactW-1:ChunkW];
      r1_high_re_q[1] <= cs_re.im[ExactW-1:ChunkW];
      r1_high_im_q[0] <= cs_im.re[ExactW-1:ChunkW];
      r1_high_im_q[1] <= cs_im.im[ExactW-1:ChunkW];
    end
    if (r1_tag_q.valid) begin
      exact_q.re <= {r1_high_re_q[0] + r1_high_re_q[1] + ChunkW'(r1_low_re_q[ChunkW]),
                     r1_low_re_q[ChunkW-1:0]};
      exact_q.im <= {r1_high_im_q[0] + r1_high_im_q[1] + ChunkW'(r1_low_im_q[ChunkW]),
                     r1_low_im_q[ChunkW-1:0]};
    end
  end

  // Results of the exact sums
  logic [ShiftW-1:0] sum_shift;
  wx_t p_word;
  logic p_write;
  logic dbase_write;
  logic pivot_in;

  assign sum_shift = ShiftW'(5'd23 - 5'(u_cur_q));
  assign p_word.re = round_sat(AccW'(exact_q.re), sum_shift);
  assign p_word.im = round_sat(AccW'(exact_q.im), sum_shift);
  assign p_write = r2_tag_q.valid && (r2_tag_q.kind == OP_P);
  assign dbase_write = r2_tag_q.valid && (r2_tag_q.kind == OP_DBASE);
  assign pivot_in = r2_tag_q.valid && (r2_tag_q.kind == OP_DPIVOT || r2_tag_q.kind == OP_SQ);

  always_ff @(posedge clk_i) begin
    if (dbase_write) begin
      dbase_q <= exact_q.re;
    end
  end

  // Lane results of the L, S and T products
  wx_t lane_word[MacLanes];
  logic [ShiftW-1:0] lane_shift;
  logic lane_invert;
  logic l_write;
  logic s_write;
  logic t_write;

  assign lane_shift = (rsp_tag.kind == OP_S) ? sum_shift : ProductShift;
  assign lane_invert = (rsp_tag.kind == OP_T);
  assign l_write = rsp_tag.valid && (rsp_tag.kind == OP_L);
  assign s_write = rsp_tag.valid && (rsp_tag.kind == OP_S);
  assign t_write = rsp_tag.valid && (rsp_tag.kind == OP_T);
  assign lane_write = s_write || t_write;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      logic signed [AccW-1:0] re;
      logic signed [AccW-1:0] im;
      re = lane_invert ? ~sums[l].re : sums[l].re;
      im = lane_invert ? ~sums[l].im : sums[l].im;
      lane_word[l].re = round_sat(re, lane_shift);
      lane_word[l].im = round_sat(im, lane_shift);
    end
  end

  // L store writes: product lanes by row, exact sums by entry
  for (genvar i = 1; i < MaxM; i++) begin : gen_l_row
    for (genvar k = 0; k < i; k++) begin : gen_l_col
      localparam int unsigned Entry = i * (i - 1) / 2 + k;
      localparam int unsigned Lane = i % MacLanes;
      logic from_lane;
      logic from_sum;
      assign from_lane = l_write && rsp_tag.lanes[Lane] && (rsp_tag.group == 1'(i / MacLanes)) &&
          (rsp_tag.col == IdxW'(k));
      assign from_sum = p_write && (r2_tag_q.row == IdxW'(i)) && (r2_tag_q.col == IdxW'(k));
      always_ff @(posedge clk_i) begin
        if (from_lane) begin
          l_q[Entry] <= lane_word[Lane];
        end else if (from_sum) begin
          l_q[Entry] <= p_word;
        end
      end
    end
  end

  // Diagonal W word of a pivot
  logic [IdxW:0] diag_shift;
  logic [RsqW:0] diag_kept;
  logic [RsqW:0] diag_rounded;
  logic signed [WxW-1:0] diag_word;
  logic [RsqW-1:0] diag_y;
  logic [3:0] diag_u;

  assign diag_y = (state_q == F_COLUMN) ? y_cur_q : y_next_q;
  assign diag_u = (state_q == F_COLUMN) ? u_cur_q : u_next_q;
  assign diag_shift = (IdxW + 1)'(4'd11 - diag_u);
  assign diag_kept = (RsqW + 1)'(diag_y) >> diag_shift;
  assign diag_rounded = (diag_kept + 1'b1) >> 1;
  assign diag_word = (diag_rounded > (RsqW + 1)'((1 << (WxW - 1)) - 1)) ?
      WxW'((1 << (WxW - 1)) - 1) : WxW'(diag_rounded);

  // W store writes: S and T lanes as they arrive, the diagonal in a free cycle
  logic diag_write;

  assign diag_write = ((state_q == F_COLUMN) && y_cur_valid_q && !diag_done_q && !lane_write) ||
      (state_q == F_DIAG_LOW) || (state_q == F_DIAG_HIGH);

  always_comb begin
    logic [IdxW-1:0] row;
    logic group;
    w_we_o = 1'b0;
    w_wmask_o = '0;
    w_wdata_o = '0;
    row = rsp_tag.row;
    group = rsp_tag.group;
    if (lane_write) begin
      w_we_o = 1'b1;
      for (int l = 0; l < MacLanes; l++) begin
        w_wmask_o[l] = ({1'b0, rsp_tag.group, 2'(l)} < DimW'(rsp_tag.row));
        w_wdata_o[l] = lane_word[l];
      end
    end else if (diag_write) begin
      w_we_o = 1'b1;
      row = col_q;
      group = (state_q == F_COLUMN) ? col_q[2] : (state_q == F_DIAG_HIGH);
      for (int l = 0; l < MacLanes; l++) begin
        logic [IdxW-1:0] column;
        column = {group, 2'(l)};
        if (state_q == F_COLUMN) begin
          w_wmask_o[l] = (column == col_q);
        end else begin
          w_wmask_o[l] = (column <= col_q);
        end
        if (column == col_q) begin
          w_wdata_o[l].re = diag_word;
        end
      end
    end
    w_waddr_o = {w_q.idx, row, group};
  end

  // Row sums of W: T lanes, then their magnitudes, then the row
  wword_t tw_q;
  logic [MacLanes-1:0] tw_lanes_q;
  logic [RowSumW-1:0] tsum_q;
  logic [RowSumW-1:0] tsum;

  always_comb begin
    tsum = '0;
    for (int l = 0; l < MacLanes; l++) begin
      if (tw_lanes_q[l]) begin
        tsum = tsum + magnitude(tw_q[l].re) + magnitude(tw_q[l].im);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_valid_q   <= 1'b0;
      tsum_valid_q <= 1'b0;
    end else if (clear_i) begin
      tw_valid_q   <= 1'b0;
      tsum_valid_q <= 1'b0;
    end else begin
      tw_valid_q   <= t_write;
      tsum_valid_q <= tw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t_write) begin
      tw_q <= w_wdata_o;
      tw_lanes_q <= w_wmask_o;
    end
    if (tw_valid_q) begin
      tsum_q <= tsum;
    end
  end

  // Pivot: floor the exact D, then find its shift and the RSQRT input
  logic [PivotW-1:0] pv1_d_q;
  logic pv1_floored_q;
  logic pv1_indefinite_q;
  logic signed [ExactW-1:0] fl_exact;
  logic [LenW-1:0] pivot_len;
  logic [3:0] pivot_u;
  logic [RsqW-1:0] pivot_f;

  assign fl_exact = ExactW'(fl_q);
  assign pivot_len = bit_length(ExactW'(pv1_d_q));
  assign pivot_u = 4'((7'd48 - 7'(pivot_len)) >> 1);
  assign pivot_f = RsqW'(pv1_d_q >> (5'd24 - {pivot_u, 1'b0}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pv1_valid_q <= 1'b0;
    end else begin
      pv1_valid_q <= pivot_in && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pivot_in) begin
      pv1_indefinite_q <= !diag_rule_q && (exact_q.re < -fl_exact);
      pv1_floored_q <= (exact_q.re < fl_exact);
      pv1_d_q <= (exact_q.re < fl_exact) ? PivotW'(fl_q) : PivotW'(exact_q.re);
    end
  end

  // Main control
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
      diag_done_q <= 1'b0;
      a_phase_q <= A_DONE;
      s_phase_q <= G_DONE;
      lrest_phase_q <= G_DONE;
      t_phase_q <= G_DONE;
      lcrit_sent_q <= 1'b0;
      lcrit_done_q <= 1'b0;
      sq_sent_q <= 1'b0;
      a1_done_q <= 1'b0;
      p_open_q <= '0;
      s_open_q <= '0;
      row_acc_q <= '0;
      wsum_q <= '0;
      col_q <= '0;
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
      diag_done_q <= 1'b0;
      a_phase_q <= A_DONE;
      s_phase_q <= G_DONE;
      lrest_phase_q <= G_DONE;
      t_phase_q <= G_DONE;
      lcrit_sent_q <= 1'b0;
      lcrit_done_q <= 1'b0;
      sq_sent_q <= 1'b0;
      a1_done_q <= 1'b0;
      p_open_q <= '0;
      s_open_q <= '0;
      row_acc_q <= '0;
      wsum_q <= '0;
      col_q <= '0;
      mode_q <= MODE_ZERO;
      floored_q <= 1'b0;
      diag_rule_q <= 1'b0;
      killed_q <= 1'b0;
      w_q <= '0;
      m_q <= '0;
    end else begin
      meta_rd_q <= (state_q == F_META) && !meta_rd_q;
      scan_rd_q <= scan_read;

      // Pivot pipeline: shift, RSQRT input and request
      if (pv1_valid_q) begin
        pivot_done_q <= 1'b1;
        indefinite_q <= pv1_indefinite_q;
        u_next_q <= pivot_u;
        rsq_x_q <= pivot_f;
        if (!pv1_indefinite_q) begin
          rsq_pending_q <= 1'b1;
          rsq_for_next_q <= 1'b1;
          if (pv1_floored_q && !diag_rule_q) begin
            floored_q <= 1'b1;
          end
        end
      end
      if (rsq_req_valid_o && rsq_req_ready_i) begin
        rsq_pending_q <= 1'b0;
        rsq_open_q <= 1'b1;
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

      // Dispatch bookkeeping of the column
      if (dispatch && state_q == F_COLUMN) begin
        if (dispatch_kind == OP_L && dispatch_crit) begin
          lcrit_sent_q <= 1'b1;
        end else if (dispatch_kind == OP_SQ) begin
          sq_sent_q <= 1'b1;
        end else if (dispatch_kind == OP_P || dispatch_kind == OP_DBASE) begin
          unique case (a_phase_q)
            A_P1: a_phase_q <= A_DBASE;
            A_DBASE: begin
              a_phase_q <= (DimW'(col_q) + DimW'(2) <= DimW'(last_row)) ? A_P : A_DONE;
              a_row_q <= col_q + 2'd2;
            end
            default: begin
              if (a_row_q == last_row) begin
                a_phase_q <= A_DONE;
              end
              a_row_q <= a_row_q + 1'b1;
            end
          endcase
        end else if (dispatch_kind == OP_S) begin
          s_phase_q <= (s_phase_q == G_LOW && col_q > 3'd4) ? G_HIGH : G_DONE;
        end else if (dispatch_kind == OP_L) begin
          lrest_phase_q <= (lrest_phase_q == G_LOW && rest_high_row < (IdxW + 1)'(m_q)) ?
              G_HIGH : G_DONE;
        end else if (dispatch_kind == OP_T) begin
          t_phase_q <= (t_phase_q == G_LOW && col_q > 3'd4) ? G_HIGH : G_DONE;
        end
      end

      // Open sums of the column
      p_open_q <= p_open_q + CountW'(dispatch && dispatch_kind == OP_P) - CountW'(p_write);
      s_open_q <= s_open_q + CountW'(dispatch && dispatch_kind == OP_S) - CountW'(s_write);
      if (dbase_write) begin
        a1_done_q <= 1'b1;
      end
      if (l_write && rsp_tag.crit) begin
        lcrit_done_q <= 1'b1;
      end

      // Row sums of W
      if (diag_write && state_q == F_COLUMN) begin
        diag_done_q <= 1'b1;
      end
      row_acc_q <= row_acc_q + (tsum_valid_q ? tsum_q : '0) +
          ((diag_write && state_q == F_COLUMN) ? RowSumW'(diag_word) : '0);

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
            if (fread_data_i.killed || !fread_data_i.w.valid) begin
              state_q <= F_FINISH;
            end else begin
              state_q <= F_SCAN;
            end
          end
        end
        F_SCAN: begin
          if (scan_read) begin
            scan_issue_q <= scan_issue_q + 1'b1;
          end
          if (scan_rd_q) begin
            logic signed [31:0] rd;
            rd = fread_data_i.data[64*scan_entry_q[1:0]+:32];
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
          if (dmax_q <= 0) begin
            state_q <= F_FINISH;
          end else begin
            e_q <= EW'((7'd46 - 7'(bit_length(ExactW'(dmax_q)))) >> 1);
            state_q <= F_FLOOR;
          end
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
              start_diagonal();
            end else begin
              start_column('0);
            end
          end
        end
        F_COLUMN: begin
          if (column_drained) begin
            wsum_q <= (row_acc_q > wsum_q) ? row_acc_q : wsum_q;
            row_acc_q <= '0;
            if (!has_next) begin
              state_q <= F_FINISH;
            end else if (indefinite_q) begin
              start_diagonal();
            end else begin
              start_column(col_q + 1'b1);
            end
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
          wsum_q  <= (RowSumW'(diag_word) > wsum_q) ? RowSumW'(diag_word) : wsum_q;
          state_q <= col_q[2] ? F_DIAG_HIGH : F_DIAG_ROW;
          if (!col_q[2]) begin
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

  // Open column j: its pivot is known and its RSQRT is out or back
  task automatic start_column(logic [IdxW-1:0] col);
    logic next;
    logic [IdxW:0] low_rest;
    logic [IdxW:0] high_rest;
    next = (col != last_row);
    low_rest = (IdxW + 1)'(col) + (IdxW + 1)'(2);
    high_rest = (low_rest > 4'd4) ? low_rest : 4'd4;
    state_q <= F_COLUMN;
    col_q <= col;
    u_cur_q <= u_next_q;
    if (rsq_rsp && rsq_open_q) begin
      y_cur_q <= rsq_rsp_i.y;
      y_cur_valid_q <= 1'b1;
    end else begin
      y_cur_q <= y_next_q;
      y_cur_valid_q <= y_next_valid_q;
    end
    y_next_valid_q <= 1'b0;
    rsq_for_next_q <= 1'b0;
    pivot_done_q <= 1'b0;
    indefinite_q <= 1'b0;
    diag_done_q <= 1'b0;
    a_phase_q <= next ? A_P1 : A_DONE;
    s_phase_q <= (col != '0) ? G_LOW : G_DONE;
    t_phase_q <= (col != '0) ? G_LOW : G_DONE;
    lrest_phase_q <= (low_rest <= 4'd3 && low_rest < (IdxW + 1)'(m_q)) ? G_LOW :
        (high_rest < (IdxW + 1)'(m_q)) ? G_HIGH : G_DONE;
    lcrit_sent_q <= 1'b0;
    lcrit_done_q <= 1'b0;
    sq_sent_q <= 1'b0;
    a1_done_q <= !next;
  endtask

  task automatic start_diagonal();
    state_q <= F_DIAG_ROW;
    mode_q <= MODE_DIAGONAL;
    diag_rule_q <= 1'b1;
    floored_q <= 1'b0;
    wsum_q <= '0;
    col_q <= '0;
    pivot_done_q <= 1'b0;
    indefinite_q <= 1'b0;
    a_phase_q <= A_DONE;
    s_phase_q <= G_DONE;
    lrest_phase_q <= G_DONE;
    t_phase_q <= G_DONE;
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
  assign rsq_req_valid_o = rsq_pending_q;
  assign rsq_req_o.op = RSQ_OP_RSQRT;
  assign rsq_req_o.slot = slot_q;
  assign rsq_req_o.tag = '0;
  assign rsq_req_o.x = rsq_x_q;

  // Outcome
  assign wa_q = bit_length(ExactW'(wsum_q));
  assign done_valid_o = (state_q == F_FINISH) && w_q.valid;
  assign done_slot_o = w_q.idx;
  assign done_factor_o.mode = mode_q;
  assign done_factor_o.e = (mode_q == MODE_ZERO) ? '0 : e_q;
  assign done_factor_o.wa = (mode_q == MODE_ZERO) ? '0 : WaW'(wa_q);
  assign done_m_o = m_q;
  assign stat_valid_o = (state_q == F_FINISH) && w_q.valid && !killed_q;
  assign stat_o.slot = slot_q;
  assign stat_o.floored = floored_q && (mode_q == MODE_CHOLESKY);
  assign stat_o.diag = (mode_q == MODE_DIAGONAL);
  assign cov_done_o = (state_q == F_FINISH);
  assign cov_take_o = (state_q == F_IDLE) && cov_valid_i;
  assign idle_o = (state_q == F_IDLE);

  logic unused;
  assign unused = ^{rsq_rsp_i, mac_rsp_i, fread_data_i, ctx_i, lane_word[0]};

  // Handshakes
  `OYX_ASSERT_STABLE(RsqRequestHeld, rsq_req_valid_o, rsq_req_ready_i, rsq_req_o)
  `OYX_ASSERT(RsqInputInRange, rsq_req_valid_o |-> (rsq_req_o.x >= RsqW'(1 << 22)))
  `OYX_ASSERT_NEVER(RsqAnswerUnasked, rsq_rsp && !rsq_open_q)
  `OYX_ASSERT_NEVER(RsqTwoOpen, rsq_req_valid_o && rsq_open_q)
  `OYX_ASSERT_NEVER(PivotWhileRsqOut, pv1_valid_q && (rsq_pending_q || rsq_open_q))
  `OYX_ASSERT_STABLE(MacIssueHeld, mac_req_valid_o, mac_req_ready_i,
                     {mac_req_o.first, mac_req_o.last, mac_req_o.hi, mac_req_o.lanes, mac_req_o.waddr})
  `OYX_ASSERT(SumsWhenDue, own_rsp == (rsp_tag.valid && !rsp_tag.dummy))
  `OYX_ASSERT_NEVER(CovTakenWhileBusy, cov_take_o && !idle_o)

  // Own invariants
  `OYX_ASSERT(WriteOwnSlot, w_we_o |-> (!idle_o && w_q.valid && !killed_q &&
                                         w_waddr_o[WAddrW-1-:WSlotW] == w_q.idx))
  `OYX_ASSERT(StatOnceAtFinish, stat_valid_o |-> (state_q == F_FINISH))
  `OYX_ASSERT(StatOnlyFactored, stat_valid_o |-> (w_q.valid && !killed_q))
  `OYX_ASSERT_NEVER(ReadWhileIdle, fread_valid_o && idle_o)
  `OYX_ASSERT_NEVER(TwoWritesOfL, p_write && l_write && (r2_tag_q.col == rsp_tag.col) &&
                    rsp_tag.lanes[r2_tag_q.row[1:0]] && (rsp_tag.group == r2_tag_q.row[2]))
  `OYX_ASSERT_NEVER(OpenCountWraps, (p_open_q == '1) || (s_open_q == '1))

endmodule
