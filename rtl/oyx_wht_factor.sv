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
  localparam int unsigned WideW = 80;
  localparam int unsigned BitLenW = 7;
  localparam int signed SatMax = 2 ** (WxW - 1) - 1;
  localparam int signed SatMin = -(2 ** (WxW - 1));

  typedef logic signed [WideW-1:0] wide_t;

  function automatic logic [PtrW-1:0] ring_add(logic [PtrW-1:0] ptr, logic [PtrW-1:0] step);
    logic [PtrW:0] sum;
    sum = (PtrW + 1)'(ptr) + (PtrW + 1)'(step);
    if (sum >= (PtrW + 1)'(WhtStageBeats)) begin
      sum = sum - (PtrW + 1)'(WhtStageBeats);
    end
    return sum[PtrW-1:0];
  endfunction

  function automatic logic [BitLenW-1:0] bit_length(wide_t value);
    bit_length = '0;
    for (int b = 0; b < WideW; b++) begin
      if (value[b]) begin
        bit_length = BitLenW'(b + 1);
      end
    end
  endfunction

  function automatic logic signed [WxW-1:0] sat24(wide_t value);
    if (value > wide_t'(SatMax)) begin
      return WxW'(SatMax);
    end
    if (value < wide_t'(SatMin)) begin
      return WxW'(SatMin);
    end
    return value[WxW-1:0];
  endfunction

  function automatic wide_t rnd(wide_t value, int unsigned shift);
    return (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic [WxW-1:0] wx_abs(logic signed [WxW-1:0] value);
    return value[WxW-1] ? WxW'(-value) : WxW'(value);
  endfunction

  function automatic coef_t to_coef(wx_t value, logic conj);
    coef_t result;
    result.re = CoefW'(value.re);
    result.im = conj ? -CoefW'(value.im) : CoefW'(value.im);
    return result;
  endfunction

  function automatic cplx16_t half(wx_t value, logic hi);
    cplx16_t result;
    result.re = hi ? half_hi(value.re[WxW-1:HalfShift]) : half_lo(value.re[HalfShift-1:0]);
    result.im = hi ? half_hi(value.im[WxW-1:HalfShift]) : half_lo(value.im[HalfShift-1:0]);
    return result;
  endfunction

  // Entry (m, n) of the covariance item: beat and 64-bit entry within it
  function automatic logic [5:0] tri_index(logic [DimW-2:0] m, logic [DimW-2:0] n);
    return ((6'(m) * (6'(m) + 1'b1)) >> 1) + 6'(n);
  endfunction

  typedef enum logic [4:0] {
    F_IDLE,
    F_META,
    F_DMAX_READ,
    F_DMAX_WAIT,
    F_SCALE,
    F_DSUM,
    F_DREAD,
    F_PIVOT,
    F_RSQ,
    F_RSQ_WAIT,
    F_DIAG,
    F_PSUM,
    F_PREAD,
    F_LMUL,
    F_SSUM,
    F_SMUL,
    F_NEXT,
    F_FINISH
  } fstate_e;

  typedef enum logic [1:0] {
    OP_DSUM,
    OP_PSUM,
    OP_SSUM,
    OP_YMUL
  } op_e;

  fstate_e state_q;
  logic [PtrW-1:0] base_q;
  rd_beat_t meta_q;
  logic [DimW-1:0] m_q;
  logic [EW-1:0] e_q;
  logic [26:0] fl_q;
  logic signed [31:0] dmax_q;
  wmode_e mode_q;
  logic floored_q;
  logic diag_rule_q;
  logic [DimW-2:0] j_q;
  logic [DimW-2:0] row_q;
  logic group_q;
  logic [3:0] u_q;
  logic [RsqW-1:0] y_q;
  wide_t d_q;
  logic [WaW+24-1:0] wsum_q;
  wx_t L_q[MaxM][MaxM];
  wx_t [MacLanes-1:0] t_q;
  acc_t [MacLanes-1:0] psum_q;
  logic [31:0] group_sum;
  logic [1:0] lane_q;
  logic [31:0] row_acc_q;
  wx_t diag_q;
  logic rsq_sent_q;

  // Issue walker of one operation
  op_e op_q;
  logic op_busy_q;
  logic op_wait_q;
  logic [DimW-2:0] k_q;
  logic hi_q;
  logic [DimW-2:0] k_end_q;
  logic [MacLanes-1:0] op_lanes_q;
  logic op_rsp;
  logic op_issue;

  assign op_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFactor));
  assign op_issue = mac_req_valid_o && mac_req_ready_i;
  assign mac_req_valid_o = op_busy_q && !op_wait_q;

  always_comb begin
    mac_req_o = '0;
    mac_req_o.hi = hi_q;
    mac_req_o.last = hi_q && ((op_q == OP_YMUL) || (k_q == k_end_q));
    mac_req_o.coef_src = COEF_IMM;
    unique case (op_q)
      OP_DSUM: begin
        mac_req_o.first = !hi_q && (k_q == '0);
        mac_req_o.lanes = 4'b0001;
        mac_req_o.sample[0] = half(L_q[j_q][k_q], hi_q);
        mac_req_o.coef_imm[0] = to_coef(L_q[j_q][k_q], 1'b1);
      end
      OP_PSUM: begin
        mac_req_o.first = !hi_q && (k_q == '0);
        mac_req_o.lanes = op_lanes_q;
        for (int l = 0; l < MacLanes; l++) begin
          mac_req_o.sample[l]   = half(L_q[3'(row_q+3'(l))][k_q], hi_q);
          mac_req_o.coef_imm[l] = to_coef(L_q[j_q][k_q], 1'b1);
        end
      end
      OP_SSUM: begin
        mac_req_o.first = !hi_q && (k_q == (DimW - 1)'({group_q, 2'b00}));
        mac_req_o.coef_src = COEF_LANES;
        mac_req_o.waddr = {meta_q.w.idx, k_q, group_q};
        for (int l = 0; l < MacLanes; l++) begin
          mac_req_o.lanes[l]  = op_lanes_q[l] && (DimW'({group_q, 2'(l)}) <= DimW'(k_q));
          mac_req_o.sample[l] = half(L_q[j_q][k_q], hi_q);
        end
      end
      default: begin
        mac_req_o.first = !hi_q;
        mac_req_o.lanes = op_lanes_q;
        for (int l = 0; l < MacLanes; l++) begin
          mac_req_o.sample[l] = half(t_q[l], hi_q);
          mac_req_o.coef_imm[l].re = CoefW'({1'b0, y_q});
          mac_req_o.coef_imm[l].im = '0;
        end
      end
    endcase
  end

  // Covariance entry reads
  logic [5:0] entry;
  logic [DimW-2:0] read_m;
  logic [DimW-2:0] read_n;
  logic read_q;
  logic [1:0] entry_q;
  logic signed [31:0] entry_re;
  logic signed [31:0] entry_im;

  always_comb begin
    read_m = j_q;
    read_n = j_q;
    unique case (state_q)
      F_DMAX_READ: begin
        read_m = row_q;
        read_n = row_q;
      end
      F_PREAD: begin
        read_m = 3'(row_q + 3'(lane_q));
        read_n = j_q;
      end
      default: begin
        read_m = j_q;
        read_n = j_q;
      end
    endcase
    entry = tri_index(read_m, read_n);
  end

  assign fread_ptr_o = ring_add(base_q, PtrW'(entry >> 2));
  assign entry_re = fread_data_i.data[64*entry_q+:32];
  assign entry_im = fread_data_i.data[64*entry_q+32+:32];

  // Pivot arithmetic
  logic [BitLenW-1:0] d_len;
  logic [3:0] u;
  logic [RsqW-1:0] f_in;
  wide_t rd_scaled;
  wide_t im_scaled;
  wide_t fl_wide;

  assign fl_wide = wide_t'({1'b0, fl_q});
  assign rd_scaled = wide_t'(entry_re) <<< (2 * e_q);
  assign im_scaled = wide_t'(entry_im) <<< (2 * e_q);
  assign d_len = bit_length(d_q);
  assign u = 4'((7'd48 - d_len) >> 1);
  assign f_in = RsqW'(d_q >>> (24 - 2 * u_q));

  // Lane sums of the factor's operations
  wide_t sum_re[MacLanes];
  wide_t sum_im[MacLanes];

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      sum_re[l] = wide_t'(mac_rsp_i.lane_sums[l].re);
      sum_im[l] = wide_t'(mac_rsp_i.lane_sums[l].im);
    end
  end

  // Rows below the pivot in groups of four lanes
  logic [MacLanes-1:0] row_lanes;
  logic [MacLanes-1:0] col_lanes;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      row_lanes[l] = (DimW'(row_q) + DimW'(l) < m_q);
      col_lanes[l] = (DimW'({group_q, 2'(l)}) < DimW'(j_q));
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= F_IDLE;
      op_busy_q  <= 1'b0;
      op_wait_q  <= 1'b0;
      read_q     <= 1'b0;
      rsq_sent_q <= 1'b0;
    end else if (clear_i) begin
      state_q    <= F_IDLE;
      op_busy_q  <= 1'b0;
      op_wait_q  <= 1'b0;
      read_q     <= 1'b0;
      rsq_sent_q <= 1'b0;
    end else begin
      read_q <= fread_valid_o;
      if (fread_valid_o) begin
        entry_q <= entry[1:0];
      end

      // Walk the issues of an operation, then wait for its sums
      if (op_issue) begin
        if (hi_q) begin
          hi_q <= 1'b0;
          if (mac_req_o.last) begin
            op_wait_q <= 1'b1;
          end else begin
            k_q <= k_q + 1'b1;
          end
        end else begin
          hi_q <= 1'b1;
        end
      end
      if (op_rsp) begin
        op_busy_q <= 1'b0;
        op_wait_q <= 1'b0;
      end

      unique case (state_q)
        F_IDLE: begin
          if (cov_valid_i) begin
            base_q  <= cov_ptr_i;
            state_q <= F_META;
            j_q     <= '0;
            row_q   <= '0;
          end
        end
        F_META: begin
          if (read_q) begin
            meta_q <= fread_data_i;
            m_q <= ctx_i[fread_data_i.slot].m;
            floored_q <= 1'b0;
            diag_rule_q <= 1'b0;
            wsum_q <= '0;
            row_q <= '0;
            if (fread_data_i.killed || !fread_data_i.w.valid) begin
              mode_q  <= MODE_ZERO;
              state_q <= F_FINISH;
            end else begin
              state_q <= F_DMAX_READ;
            end
          end
        end
        F_DMAX_READ: begin
          state_q <= F_DMAX_WAIT;
        end
        F_DMAX_WAIT: begin
          if (read_q) begin
            if (row_q == '0 || entry_re > dmax_q) begin
              dmax_q <= entry_re;
            end
            if (DimW'(row_q) == m_q - 1'b1) begin
              state_q <= F_SCALE;
            end else begin
              row_q   <= row_q + 1'b1;
              state_q <= F_DMAX_READ;
            end
          end
        end
        F_SCALE: begin
          logic [5:0] len;
          logic [EW-1:0] e;
          len = 6'(bit_length(wide_t'(dmax_q)));
          e   = EW'((6'd46 - len) >> 1);
          if (dmax_q <= 0) begin
            mode_q  <= MODE_ZERO;
            state_q <= F_FINISH;
          end else begin
            e_q <= e;
            if (2 * e >= 20) begin
              fl_q <= 27'(dmax_q) << (2 * e - 20);
            end else begin
              fl_q <= 27'(dmax_q) >> (20 - 2 * e);
            end
            mode_q <= MODE_CHOLESKY;
            j_q <= '0;
            state_q <= F_DSUM;
          end
        end

        // Pivot j: sum of the row's squares, then its diagonal entry
        F_DSUM: begin
          if (diag_rule_q || j_q == '0) begin
            d_q <= '0;
            state_q <= F_DREAD;
          end else if (!op_busy_q) begin
            op_q <= OP_DSUM;
            op_busy_q <= 1'b1;
            k_q <= '0;
            k_end_q <= j_q - 1'b1;
            hi_q <= 1'b0;
          end else if (op_rsp) begin
            d_q <= sum_re[0];
            state_q <= F_DREAD;
          end
        end
        F_DREAD: begin
          if (read_q) begin
            d_q <= rd_scaled - d_q;
            state_q <= F_PIVOT;
          end
        end
        F_PIVOT: begin
          if (diag_rule_q) begin
            if (d_q < fl_wide) begin
              d_q <= fl_wide;
            end
            state_q <= F_RSQ;
          end else if (d_q < -fl_wide) begin
            diag_rule_q <= 1'b1;
            mode_q <= MODE_DIAGONAL;
            floored_q <= 1'b0;
            wsum_q <= '0;
            j_q <= '0;
            state_q <= F_DSUM;
          end else begin
            if (d_q < fl_wide) begin
              d_q <= fl_wide;
              floored_q <= 1'b1;
            end
            state_q <= F_RSQ;
          end
        end
        F_RSQ: begin
          u_q <= u;
          state_q <= F_RSQ_WAIT;
          rsq_sent_q <= 1'b0;
        end
        F_RSQ_WAIT: begin
          if (rsq_req_valid_o && rsq_req_ready_i) begin
            rsq_sent_q <= 1'b1;
          end
          if (rsq_rsp_valid_i && (rsq_rsp_i.client == 2'(RsqClientWht))) begin
            y_q <= rsq_rsp_i.y;
            state_q <= F_DIAG;
          end
        end
        F_DIAG: begin
          row_acc_q <= '0;
          diag_q.re <= sat24(rnd(wide_t'({1'b0, y_q}), 32'(12 - u_q)));
          diag_q.im <= '0;
          row_q <= j_q + 1'b1;
          group_q <= (diag_rule_q || j_q[1:0] != '0) ? 1'b0 : j_q[2];
          if (diag_rule_q || DimW'(j_q) == m_q - 1'b1) begin
            state_q <= (j_q == '0 || diag_rule_q) ? F_NEXT : F_SSUM;
          end else begin
            state_q <= F_PSUM;
          end
        end

        // Column j of L, four rows at a time
        F_PSUM: begin
          lane_q <= '0;
          if (j_q == '0) begin
            psum_q  <= '0;
            state_q <= F_PREAD;
          end else if (!op_busy_q) begin
            op_q <= OP_PSUM;
            op_busy_q <= 1'b1;
            op_lanes_q <= row_lanes;
            k_q <= '0;
            k_end_q <= j_q - 1'b1;
            hi_q <= 1'b0;
          end else if (op_rsp) begin
            psum_q  <= mac_rsp_i.lane_sums;
            state_q <= F_PREAD;
          end
        end
        F_PREAD: begin
          if (!row_lanes[lane_q]) begin
            t_q[lane_q] <= '0;
          end else if (read_q) begin
            t_q[lane_q].re <= sat24(rnd(rd_scaled - wide_t'(psum_q[lane_q].re), 32'(24 - u_q)));
            t_q[lane_q].im <= sat24(rnd(im_scaled - wide_t'(psum_q[lane_q].im), 32'(24 - u_q)));
          end
          if (!row_lanes[lane_q] || read_q) begin
            lane_q <= lane_q + 1'b1;
            if (lane_q == 2'd3) begin
              state_q <= F_LMUL;
            end
          end
        end
        F_LMUL: begin
          if (!op_busy_q) begin
            op_q <= OP_YMUL;
            op_busy_q <= 1'b1;
            op_lanes_q <= row_lanes;
            k_q <= '0;
            k_end_q <= '0;
            hi_q <= 1'b0;
          end else if (op_rsp) begin
            for (int l = 0; l < MacLanes; l++) begin
              if (row_lanes[l]) begin
                L_q[3'(row_q+3'(l))][j_q].re <= sat24(rnd(sum_re[l], 22));
                L_q[3'(row_q+3'(l))][j_q].im <= sat24(rnd(sum_im[l], 22));
              end
            end
            if (DimW'(row_q) + DimW'(MacLanes) < m_q) begin
              row_q   <= row_q + 3'(MacLanes);
              state_q <= F_PSUM;
            end else begin
              group_q <= 1'b0;
              state_q <= (j_q == '0) ? F_NEXT : F_SSUM;
            end
          end
        end

        // Row j of W by forward substitution, four columns at a time
        F_SSUM: begin
          if (!op_busy_q) begin
            op_q <= OP_SSUM;
            op_busy_q <= 1'b1;
            op_lanes_q <= col_lanes;
            k_q <= {group_q, 2'b00};
            k_end_q <= j_q - 1'b1;
            hi_q <= 1'b0;
          end else if (op_rsp) begin
            for (int l = 0; l < MacLanes; l++) begin
              t_q[l].re <= sat24(rnd(sum_re[l], 32'(24 - u_q)));
              t_q[l].im <= sat24(rnd(sum_im[l], 32'(24 - u_q)));
            end
            state_q <= F_SMUL;
          end
        end
        F_SMUL: begin
          if (!op_busy_q) begin
            op_q <= OP_YMUL;
            op_busy_q <= 1'b1;
            op_lanes_q <= col_lanes;
            k_q <= '0;
            k_end_q <= '0;
            hi_q <= 1'b0;
          end else if (op_rsp) begin
            row_acc_q <= row_acc_q + group_sum;
            if (DimW'({group_q, 2'b00}) + DimW'(MacLanes) < DimW'(j_q)) begin
              group_q <= 1'b1;
              state_q <= F_SSUM;
            end else begin
              group_q <= j_q[2];
              state_q <= F_NEXT;
            end
          end
        end
        F_NEXT: begin
          if (diag_rule_q || j_q[1:0] == '0) begin
            group_q <= 1'b1;
          end
          if (!(diag_rule_q || j_q[1:0] == '0) || group_q == j_q[2]) begin
            if (32'(row_acc_q) + 32'(diag_q.re) > 32'(wsum_q)) begin
              wsum_q <= (WaW + 24)'(row_acc_q) + (WaW + 24)'(diag_q.re);
            end
            row_acc_q <= '0;
            if (DimW'(j_q) == m_q - 1'b1) begin
              state_q <= F_FINISH;
            end else begin
              j_q <= j_q + 1'b1;
              state_q <= F_DSUM;
            end
          end
        end
        F_FINISH: begin
          state_q <= F_IDLE;
        end
        default: begin
        end
      endcase
    end
  end

  // Row sums of W for wa

  always_comb begin
    group_sum = '0;
    for (int l = 0; l < MacLanes; l++) begin
      if (col_lanes[l]) begin
        group_sum = group_sum + 32'(wx_abs(sat24(-rnd(sum_re[l], 22)))) +
            32'(wx_abs(sat24(-rnd(sum_im[l], 22))));
      end
    end
  end

  // W store writes: a row group after its products, or the diagonal group alone
  always_comb begin
    w_we_o = 1'b0;
    w_wmask_o = '1;
    w_waddr_o = {meta_q.w.idx, j_q, group_q};
    w_wdata_o = '0;
    for (int l = 0; l < MacLanes; l++) begin
      logic [DimW-1:0] col;
      col = DimW'({group_q, 2'(l)});
      if (col == DimW'(j_q)) begin
        w_wdata_o[l] = diag_q;
      end else if ((state_q == F_SMUL) && col_lanes[l]) begin
        w_wdata_o[l].re = sat24(-rnd(sum_re[l], 22));
        w_wdata_o[l].im = sat24(-rnd(sum_im[l], 22));
      end
    end
    if (state_q == F_SMUL && op_busy_q && op_rsp) begin
      w_we_o = 1'b1;
    end
    if (state_q == F_NEXT && (diag_rule_q || j_q[1:0] == '0)) begin
      w_we_o = 1'b1;
    end
  end

  logic [BitLenW-1:0] wa_len;
  assign wa_len = bit_length(wide_t'(wsum_q));

  assign done_valid_o = (state_q == F_FINISH) && meta_q.w.valid;
  assign done_slot_o = meta_q.w.idx;
  assign done_factor_o.mode = mode_q;
  assign done_factor_o.e = (mode_q == MODE_ZERO) ? '0 : e_q;
  assign done_factor_o.wa = (mode_q == MODE_ZERO) ? '0 : WaW'(wa_len);
  assign done_m_o = m_q;
  assign stat_valid_o = (state_q == F_FINISH) && meta_q.w.valid && !meta_q.killed;
  assign stat_o.slot = meta_q.slot;
  assign stat_o.floored = floored_q && (mode_q == MODE_CHOLESKY);
  assign stat_o.diag = (mode_q == MODE_DIAGONAL);
  assign cov_done_o = (state_q == F_FINISH);

  assign idle_o = (state_q == F_IDLE);
  assign fread_valid_o = (state_q == F_META && !read_q) || (state_q == F_DMAX_READ) ||
      (state_q == F_DREAD && !read_q) || (state_q == F_PREAD && !read_q && row_lanes[lane_q]);
  assign cov_take_o = (state_q == F_IDLE) && cov_valid_i;
  assign rsq_req_valid_o = (state_q == F_RSQ_WAIT) && !rsq_sent_q;
  assign rsq_req_o.op = RSQ_OP_RSQRT;
  assign rsq_req_o.slot = meta_q.slot;
  assign rsq_req_o.tag = '0;
  assign rsq_req_o.x = f_in;

  logic unused;
  assign unused = ^{rsq_rsp_i, meta_q, mac_rsp_i, wa_len};

  `OYX_ASSERT(RsqInputInRange, rsq_req_valid_o |-> (f_in >= RsqW'(1 << 22)))
  `OYX_ASSERT_NEVER(SumsWithoutOperation, op_rsp && !op_busy_q)

endmodule
