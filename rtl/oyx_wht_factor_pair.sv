// Covariance factor with two contexts

`include "oyx_assert.svh"

module oyx_wht_factor_pair
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input job_shape_t [NumSlots-1:0] shape_i,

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

    // MAC array, per-lane and tree sums
    output logic      mac_req_valid_o,
    output mac_req_t  mac_req_o,
    input  logic      mac_req_ready_i,
    input  logic      mac_rsp_valid_i,
    input  mac_rsp_t  mac_rsp_i,
    input  logic      tree_valid_i,
    input  tree_rsp_t tree_rsp_i,

    // W store writes and the outcome of the slot
    output logic                     w_we_o,
    output logic      [MacLanes-1:0] w_wmask_o,
    output logic      [  WAddrW-1:0] w_waddr_o,
    output wword_t                   w_wdata_o,
    output logic                     done_valid_o,
    output wslot_t                   done_slot_o,
    output wfactor_t                 done_factor_o,
    output logic      [ IrcDimW-1:0] done_m_o,
    output logic                     stat_valid_o,
    output wht_stat_t                stat_o,

    output logic idle_o
);

  localparam int unsigned PtrW = $clog2(WhtStageBeats);
  localparam int unsigned IdxW = IrcDimW - 1;
  localparam int unsigned Contexts = 2;

  function automatic logic [PtrW-1:0] ring_add(logic [PtrW-1:0] ptr, logic [PtrW-1:0] step);
    logic [PtrW:0] sum;
    sum = (PtrW + 1)'(ptr) + (PtrW + 1)'(step);
    if (sum >= (PtrW + 1)'(WhtStageBeats)) begin
      sum = sum - (PtrW + 1)'(WhtStageBeats);
    end
    return sum[PtrW-1:0];
  endfunction

  function automatic logic [7:0] tri_index(logic [IdxW-1:0] m, logic [IdxW-1:0] n);
    return ((8'(m) * (8'(m) + 1'b1)) >> 1) + 8'(n);
  endfunction

  // Context signals
  logic [Contexts-1:0] start;
  logic [Contexts-1:0] ctx_idle;
  logic [Contexts-1:0][PtrW-1:0] base;
  logic [Contexts-1:0] scan_valid;
  logic [Contexts-1:0][7:0] scan_entry;
  logic [Contexts-1:0] scan_ready;
  logic [Contexts-1:0] scan_data_valid;
  logic [Contexts-1:0] ex_valid;
  logic [Contexts-1:0] ex_cross;
  logic [Contexts-1:0] ex_pivot;
  logic [Contexts-1:0] ex_use_partial;
  logic [Contexts-1:0] ex_diag;
  logic [Contexts-1:0][IdxW-1:0] ex_row;
  logic [Contexts-1:0][IdxW-1:0] ex_col;
  logic [Contexts-1:0][3:0] ex_u;
  logic [Contexts-1:0][EW-1:0] ctx_e;
  logic [Contexts-1:0][25:0] ctx_fl;
  acc_t [Contexts-1:0] ex_value;
  logic [Contexts-1:0][AccW-1:0] ctx_partial;
  logic [Contexts-1:0] ex_ready;
  logic [Contexts-1:0] rsq_valid;
  logic [Contexts-1:0][IdxW-1:0] rsq_row;
  logic [Contexts-1:0][RsqW-1:0] rsq_x;
  logic [Contexts-1:0] rsq_ready;
  logic [Contexts-1:0] op_valid;
  logic [Contexts-1:0] op_chain;
  logic [Contexts-1:0] op_lock;
  logic [Contexts-1:0][5:0] op_kinds;
  logic [Contexts-1:0][2:0] op_code;
  logic [Contexts-1:0] op_tree;
  logic [Contexts-1:0] op_last;
  logic [Contexts-1:0][IdxW-1:0] op_col;
  logic [Contexts-1:0][IdxW-1:0] op_step;
  logic [Contexts-1:0][RsqW-1:0] op_y;
  wword_t [Contexts-1:0] ctx_pword;
  wword_t [Contexts-1:0] ctx_sword;
  wx_t [Contexts-1:0][IrcMaxM*(IrcMaxM-1)/2-1:0] ctx_lstore;
  logic [Contexts-1:0] op_take;
  logic [Contexts-1:0] op_held;
  logic [Contexts-1:0] granted;
  logic [Contexts-1:0] ctx_stop;

  // Issue in the request register
  logic req_valid_q;
  logic req_ctx_q;
  logic [2:0] req_code_q;
  logic req_tree_q;
  logic req_last_q;
  logic [IdxW-1:0] req_col_q;
  logic [IdxW-1:0] req_step_q;
  logic [Contexts-1:0] w_valid;
  logic [Contexts-1:0][MacLanes-1:0] w_wmask;
  logic [Contexts-1:0][WAddrW-1:0] w_waddr;
  wword_t [Contexts-1:0] w_wdata;
  logic [Contexts-1:0] w_ready;
  logic [Contexts-1:0] done;
  logic [Contexts-1:0] done_ack;
  slot_t [Contexts-1:0] ctx_slot;
  wref_t [Contexts-1:0] ctx_w;
  logic [Contexts-1:0] ctx_killed;
  wfactor_t [Contexts-1:0] ctx_factor;
  logic [Contexts-1:0][IrcDimW-1:0] ctx_m;
  logic [Contexts-1:0] ctx_floored;

  // Exact path results
  logic res_valid;
  logic res_ctx;
  logic res_cross;
  logic [IdxW-1:0] res_row;
  wx_t res_word;
  logic signed [AccW-1:0] res_exact;
  logic piv_valid;
  logic piv_ctx;
  logic [IdxW-1:0] piv_row;
  logic piv_indefinite;
  logic piv_floored;
  logic [3:0] piv_u;
  logic [RsqW-1:0] piv_f;

  // Age: the older context goes first and finishes first
  logic older_q;
  logic newer;

  assign newer = !older_q;

  for (genvar x = 0; x < Contexts; x++) begin : gen_ctx
    oyx_wht_factor_ctx #(
        .Index(1'(x))
    ) u_ctx (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (clear_i),
        .shape_i          (shape_i),
        .start_i          (start[x]),
        .start_ptr_i      (cov_ptr_i),
        .idle_o           (ctx_idle[x]),
        .base_o           (base[x]),
        .scan_valid_o     (scan_valid[x]),
        .scan_entry_o     (scan_entry[x]),
        .scan_ready_i     (scan_ready[x]),
        .scan_data_valid_i(scan_data_valid[x]),
        .fread_data_i     (fread_data_i),
        .ex_valid_o       (ex_valid[x]),
        .ex_cross_o       (ex_cross[x]),
        .ex_pivot_o       (ex_pivot[x]),
        .ex_use_partial_o (ex_use_partial[x]),
        .ex_diag_o        (ex_diag[x]),
        .ex_row_o         (ex_row[x]),
        .ex_col_o         (ex_col[x]),
        .ex_u_o           (ex_u[x]),
        .e_o              (ctx_e[x]),
        .fl_o             (ctx_fl[x]),
        .ex_value_o       (ex_value[x]),
        .partial_o        (ctx_partial[x]),
        .ex_ready_i       (ex_ready[x]),
        .res_valid_i      (res_valid),
        .res_ctx_i        (res_ctx),
        .res_cross_i      (res_cross),
        .res_row_i        (res_row),
        .res_word_i       (res_word),
        .res_exact_i      (res_exact),
        .piv_valid_i      (piv_valid),
        .piv_ctx_i        (piv_ctx),
        .piv_row_i        (piv_row),
        .piv_indefinite_i (piv_indefinite),
        .piv_floored_i    (piv_floored),
        .piv_u_i          (piv_u),
        .piv_f_i          (piv_f),
        .rsq_valid_o      (rsq_valid[x]),
        .rsq_row_o        (rsq_row[x]),
        .rsq_x_o          (rsq_x[x]),
        .rsq_ready_i      (rsq_ready[x]),
        .rsq_rsp_valid_i  (rsq_rsp_valid_i),
        .rsq_rsp_i        (rsq_rsp_i),
        .op_valid_o       (op_valid[x]),
        .op_chain_o       (op_chain[x]),
        .op_lock_o        (op_lock[x]),
        .op_kinds_o       (op_kinds[x]),
        .op_code_o        (op_code[x]),
        .op_tree_o        (op_tree[x]),
        .op_last_o        (op_last[x]),
        .op_col_o         (op_col[x]),
        .op_step_o        (op_step[x]),
        .op_y_o           (op_y[x]),
        .pword_o          (ctx_pword[x]),
        .sword_o          (ctx_sword[x]),
        .lstore_o         (ctx_lstore[x]),
        .op_take_i        (op_take[x]),
        .op_held_i        (op_held[x]),
        .grant_i          (granted[x]),
        .grant_code_i     (req_code_q),
        .grant_tree_i     (req_tree_q),
        .grant_last_i     (req_last_q),
        .grant_col_i      (req_col_q),
        .grant_step_i     (req_step_q),
        .stop_o           (ctx_stop[x]),
        .mac_rsp_valid_i  (mac_rsp_valid_i),
        .mac_rsp_i        (mac_rsp_i),
        .tree_valid_i     (tree_valid_i),
        .tree_rsp_i       (tree_rsp_i),
        .w_valid_o        (w_valid[x]),
        .w_wmask_o        (w_wmask[x]),
        .w_waddr_o        (w_waddr[x]),
        .w_wdata_o        (w_wdata[x]),
        .w_ready_i        (w_ready[x]),
        .done_o           (done[x]),
        .done_ack_i       (done_ack[x]),
        .slot_o           (ctx_slot[x]),
        .w_o              (ctx_w[x]),
        .killed_o         (ctx_killed[x]),
        .factor_o         (ctx_factor[x]),
        .m_o              (ctx_m[x]),
        .floored_o        (ctx_floored[x])
    );
  end

  // Take the next item into an idle context, the first one when both are
  logic take_ctx;

  assign take_ctx = !ctx_idle[0];
  assign cov_take_o = cov_valid_i && (ctx_idle != '0) && !clear_i;
  assign start = cov_take_o ? (Contexts'(1) << take_ctx) : '0;

  // Pick by age: the older context unless only the newer asks
  function automatic logic pick(logic [Contexts-1:0] valid, logic older);
    return valid[older] ? older : !older;
  endfunction

  // Exact path: sums of the older context first
  logic ex_sel;
  logic ex_go;
  logic [7:0] ex_entry;
  logic ex_reads;
  logic scan_sel;
  logic scan_go;
  logic [1:0] scan_owner_q;

  assign ex_sel = pick(ex_valid, older_q);
  assign ex_go = (ex_valid != '0) && !clear_i;
  assign ex_ready = ex_go ? (Contexts'(1) << ex_sel) : '0;

  oyx_wht_factor_exact u_exact (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .req_valid_i      (ex_go),
      .req_ctx_i        (ex_sel),
      .req_cross_i      (ex_cross[ex_sel]),
      .req_pivot_i      (ex_pivot[ex_sel]),
      .req_use_partial_i(ex_use_partial[ex_sel]),
      .req_diag_i       (ex_diag[ex_sel]),
      .req_row_i        (ex_row[ex_sel]),
      .req_pos_i        (ex_entry[1:0]),
      .req_u_i          (ex_u[ex_sel]),
      .req_e_i          (ctx_e[ex_sel]),
      .req_fl_i         (ctx_fl[ex_sel]),
      .req_value_i      (ex_value[ex_sel]),
      .req_partial_i    (ctx_partial[ex_sel]),
      .fread_data_i     (fread_data_i),
      .res_valid_o      (res_valid),
      .res_ctx_o        (res_ctx),
      .res_cross_o      (res_cross),
      .res_row_o        (res_row),
      .res_word_o       (res_word),
      .res_exact_o      (res_exact),
      .piv_valid_o      (piv_valid),
      .piv_ctx_o        (piv_ctx),
      .piv_row_o        (piv_row),
      .piv_indefinite_o (piv_indefinite),
      .piv_floored_o    (piv_floored),
      .piv_u_o          (piv_u),
      .piv_f_o          (piv_f)
  );

  // Ring reads: the exact path's entry, else a start read
  assign ex_entry = tri_index(ex_row[ex_sel], ex_col[ex_sel]);
  assign ex_reads = ex_go && !ex_use_partial[ex_sel];
  assign scan_sel = pick(scan_valid, older_q);
  assign scan_go = !ex_go && (scan_valid != '0) && !clear_i;
  assign scan_ready = scan_go ? (Contexts'(1) << scan_sel) : '0;
  assign fread_valid_o = ex_reads || scan_go;
  assign fread_ptr_o = ex_go ? ring_add(
      base[ex_sel], PtrW'(ex_entry >> 2)
  ) : ring_add(
      base[scan_sel], PtrW'(scan_entry[scan_sel] >> 2)
  );
  assign scan_data_valid = scan_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_owner_q <= '0;
    end else begin
      scan_owner_q <= clear_i ? '0 : scan_ready;
    end
  end

  // MAC issues: the pivot chains first, then the older context's other work. An operation
  // that accumulates over several issues keeps the port, because the lanes are shared.
  logic mac_sel;

  always_comb begin
    if (op_lock[0] || op_lock[1]) begin
      mac_sel = op_lock[1];
    end else if ((op_valid & op_chain) != '0) begin
      mac_sel = pick(op_valid & op_chain, older_q);
    end else begin
      mac_sel = pick(op_valid, older_q);
    end
  end

  // Form the chosen issue from its context's L store into the request register, a cycle
  // ahead of the MAC array, so that the store and lane selects end at a flop
  mac_req_t req_d;
  mac_req_t req_q;
  logic req_drop;
  logic req_load;

  oyx_wht_factor_operands u_operands (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cross_lanes_i(op_kinds[mac_sel][0]),
      .cross_tree_i (op_kinds[mac_sel][1]),
      .product_i    (op_kinds[mac_sel][2]),
      .square_i     (op_kinds[mac_sel][3]),
      .forward_i    (op_kinds[mac_sel][4]),
      .inverse_i    (op_kinds[mac_sel][5]),
      .m_i          (ctx_m[mac_sel]),
      .col_i        (op_col[mac_sel]),
      .step_i       (op_step[mac_sel]),
      .y_i          (op_y[mac_sel]),
      .p_word_i     (ctx_pword[mac_sel]),
      .s_word_i     (ctx_sword[mac_sel]),
      .widx_i       (ctx_w[mac_sel].idx),
      .l_store_i    (ctx_lstore[mac_sel]),
      .req_o        (req_d)
  );

  // A context that stops for the diagonal rule loses its waiting issue
  assign req_drop = req_valid_q && ctx_stop[req_ctx_q];
  assign mac_req_valid_o = req_valid_q && !req_drop && !clear_i;
  assign mac_req_o = req_q;
  assign req_load = (!req_valid_q || req_drop || mac_req_ready_i) && (op_valid != '0) && !clear_i;
  assign op_take = req_load ? (Contexts'(1) << mac_sel) : '0;
  assign granted = (mac_req_valid_o && mac_req_ready_i) ? (Contexts'(1) << req_ctx_q) : '0;
  assign op_held = req_valid_q ? (Contexts'(1) << req_ctx_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_drop || (mac_req_valid_o && mac_req_ready_i)) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= req_d;
      req_ctx_q <= mac_sel;
      req_code_q <= op_code[mac_sel];
      req_tree_q <= op_tree[mac_sel];
      req_last_q <= op_last[mac_sel];
      req_col_q <= op_col[mac_sel];
      req_step_q <= op_step[mac_sel];
    end
  end

  // RSQRT, tagged by row and context; a waiting request keeps the port
  logic rsq_sel;
  logic rsq_hold_q;
  logic rsq_held_q;

  assign rsq_sel = rsq_hold_q ? rsq_held_q : pick(rsq_valid, older_q);
  assign rsq_req_valid_o = (rsq_valid != '0) && !clear_i;
  assign rsq_req_o.op = RSQ_OP_RSQRT;
  assign rsq_req_o.slot = ctx_slot[rsq_sel];
  assign rsq_req_o.tag = RsqTagW'({rsq_row[rsq_sel], rsq_sel});
  assign rsq_req_o.x = rsq_x[rsq_sel];
  assign rsq_ready = (rsq_req_valid_o && rsq_req_ready_i) ? (Contexts'(1) << rsq_sel) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsq_hold_q <= 1'b0;
      rsq_held_q <= 1'b0;
    end else begin
      rsq_hold_q <= rsq_req_valid_o && !rsq_req_ready_i && !clear_i;
      rsq_held_q <= rsq_sel;
    end
  end

  // W store writes
  logic w_sel;

  assign w_sel = pick(w_valid, older_q);
  assign w_we_o = (w_valid != '0) && !clear_i;
  assign w_wmask_o = w_wmask[w_sel];
  assign w_waddr_o = w_waddr[w_sel];
  assign w_wdata_o = w_wdata[w_sel];
  assign w_ready = w_we_o ? (Contexts'(1) << w_sel) : '0;

  // Outcome in the order the items were taken
  logic finish;

  assign finish = done[older_q] && !clear_i;
  assign done_ack = finish ? (Contexts'(1) << older_q) : '0;
  assign cov_done_o = finish;
  assign done_valid_o = finish && ctx_w[older_q].valid;
  assign done_slot_o = ctx_w[older_q].idx;
  assign done_factor_o = ctx_factor[older_q];
  assign done_m_o = ctx_m[older_q];
  assign stat_valid_o = done_valid_o && !ctx_killed[older_q];
  assign stat_o.slot = ctx_slot[older_q];
  assign stat_o.floored = ctx_floored[older_q];
  assign stat_o.diag = (ctx_factor[older_q].mode == MODE_DIAGONAL);
  assign idle_o = (ctx_idle == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= 1'b0;
    end else if (clear_i) begin
      older_q <= 1'b0;
    end else if (finish) begin
      older_q <= newer;
    end else if (cov_take_o && ctx_idle[older_q]) begin
      older_q <= take_ctx;
    end
  end

  logic own_lane_rsp;
  logic own_tree_rsp;

  assign own_lane_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFactor));
  assign own_tree_rsp = tree_valid_i && (tree_rsp_i.client == 2'(ClientFactor));

  // Handshakes
  `OYX_ASSERT(
      RsqRequestHeld,
      (rsq_req_valid_o && !rsq_req_ready_i && !clear_i) |=> (clear_i || (rsq_req_valid_o && $stable
      (rsq_req_o))))
  `OYX_ASSERT_NEVER(
      RsqAnswerForeign,
      rsq_rsp_valid_i && (rsq_rsp_i.client == 2'(RsqClientWht)) && ctx_idle[rsq_rsp_i.tag[0]])
  `OYX_ASSERT_NEVER(CovTakenWhileFull, cov_take_o && (ctx_idle == '0))
  `OYX_ASSERT_NEVER(ReadWhileIdle, fread_valid_o && idle_o)
  `OYX_ASSERT_NEVER(SumsWhileIdle, (own_lane_rsp || own_tree_rsp) && idle_o)
  `OYX_ASSERT_ONEHOT0(OneExact, ex_ready)
  `OYX_ASSERT_NEVER(TwoLocks, op_lock == '1)
  `OYX_ASSERT(LockedIssues, ((op_lock & op_valid) != '0) |-> op_valid[mac_sel])
  `OYX_ASSERT(
      RequestHeld,
      (mac_req_valid_o && !mac_req_ready_i && !clear_i) |=> (clear_i || req_drop || (mac_req_valid_o && $stable
      (mac_req_o))))
  `OYX_ASSERT_ONEHOT0(OneTake, op_take)

  // Own invariants
  `OYX_ASSERT(WriteOwnSlot, w_we_o |-> (w_waddr_o >= wword_addr(ctx_w[w_sel].idx, '0
                            )) && (w_waddr_o < wword_addr(ctx_w[w_sel].idx, '0
                            ) + WAddrW'(WWordsPerSlot)))
  `OYX_ASSERT(StatWithOutcome, stat_valid_o |-> (done_valid_o && cov_done_o))
  `OYX_ASSERT(OlderIsBusy, (ctx_idle != '1) |-> !ctx_idle[older_q])

endmodule
