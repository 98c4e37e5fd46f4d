// Fold of the whitening into the filter rows

`include "oyx_assert.svh"

module oyx_wht_fold
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Factor outcome, task shifts and shape of every W slot
    input wfactor_t [NumWSlots-1:0]                   wfactor_i,
    input logic     [NumWSlots-1:0][     1:0][KW-1:0] wshift_i,
    input logic     [NumWSlots-1:0][DimW-1:0]         wm_i,
    input logic     [NumWSlots-1:0]                   wready_i,

    // Filter rows from filt
    input  logic     filt_wr_valid_i,
    input  fbuf_wr_t filt_wr_i,
    input  logic     filt_bank_done_i,
    output logic     fbuf_wr_valid_o,
    output fbuf_wr_t fbuf_wr_o,
    output logic     bank_done_o,

    // W slot freed after its last row
    output logic   wslot_free_valid_o,
    output wslot_t wslot_free_o,

    // MAC array
    output logic     mac_req_valid_o,
    output mac_req_t mac_req_o,
    input  logic     mac_req_ready_i,
    input  logic     mac_rsp_valid_i,
    input  mac_rsp_t mac_rsp_i,

    output logic [$clog2(2*MaxN+1)-1:0] level_o,
    output logic                        idle_o
);

  localparam int unsigned RowDepth = 2 * MaxN;
  localparam int unsigned RowPtrW = $clog2(RowDepth);
  localparam int unsigned RowCountW = $clog2(RowDepth + 1);
  localparam int unsigned DoneDepth = 2;
  localparam int unsigned CountW = RowPtrW + 2;
  localparam int unsigned LenW = 7;
  localparam int unsigned SfW = 46;
  localparam int unsigned MantW = 15;
  localparam int signed ExpBias = 34;
  localparam int signed ExpMax = 127;
  localparam int signed ExpMin = -128;
  localparam int signed GMax = 32767;
  localparam int signed GMin = -32768;

  function automatic logic [LenW-1:0] bit_length(logic [SfW-1:0] value);
    bit_length = '0;
    for (int b = 0; b < SfW; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
  endfunction

  function automatic logic [SfW-1:0] magnitude(logic signed [SfW-1:0] value);
    return value[SfW-1] ? SfW'(-value) : SfW'(value);
  endfunction

  // Round by sh bits (sh may be negative) and saturate to 16 bits
  function automatic logic signed [15:0] round_sat(logic signed [SfW-1:0] value,
                                                   logic signed [LenW:0] sh);
    logic signed [SfW+1:0] wide;
    if (sh > 0) begin
      wide = ((SfW + 2)'(value) + ((SfW + 2)'(1) <<< (sh - 1))) >>> sh;
    end else begin
      wide = (SfW + 2)'(value) <<< (-sh);
    end
    if (wide > (SfW + 2)'(GMax)) begin
      return 16'(GMax);
    end
    if (wide < (SfW + 2)'(GMin)) begin
      return 16'(GMin);
    end
    return wide[15:0];
  endfunction

  // Row FIFO in a register file
  logic     [  RowPtrW-1:0] wr_ptr_q;
  logic     [  RowPtrW-1:0] rd_ptr_q;
  logic     [RowCountW-1:0] count_q;
  logic                     pop;
  logic                     pop_q;
  fbuf_wr_t                 head;

  oyx_ram_1r1w #(
      .Depth  (RowDepth),
      .Width  ($bits(fbuf_wr_t)),
      .Shallow(1'b1)
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (filt_wr_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(filt_wr_i),
      .re_i   (pop),
      .raddr_i(rd_ptr_q),
      .rdata_o(head)
  );

  // Current row at the issue side
  typedef enum logic [1:0] {
    CUR_EMPTY,
    CUR_LOAD,
    CUR_ISSUE,
    CUR_PASS
  } cur_state_e;

  cur_state_e            cur_state_q;
  fbuf_wr_t              cur_q;
  logic       [DimW-1:0] cur_m_q;
  logic                  cur_group_q;
  logic       [DimW-2:0] cur_j_q;
  logic                  cur_first_q;
  logic                  accept;
  logic       [DimW-1:0] head_m;

  // Output side: rows waiting for their sums, then normalized one entry per cycle
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_SUMS,
    OUT_NORM,
    OUT_WRITE
  } out_state_e;

  out_state_e             out_state_q;
  fbuf_wr_t               out_q;
  logic        [DimW-1:0] out_m_q;
  logic                   out_groups_q;
  logic                   out_group_q;
  logic        [DimW-2:0] out_index_q;
  logic signed [  KW-1:0] out_k_q;
  logic        [  EW-1:0] out_e_q;
  logic signed [ SfW-1:0] sf_re_q      [MaxM];
  logic signed [ SfW-1:0] sf_im_q      [MaxM];
  logic        [ SfW-1:0] mx_q;
  logic signed [  LenW:0] sh;
  logic                   handoff;
  logic                   wr_valid_q;
  fbuf_wr_t               wr_q;

  assign head_m = wm_i[head.w.idx];
  assign accept = (out_state_q == OUT_IDLE) || (out_state_q == OUT_WRITE);
  assign pop = (count_q != '0) && (cur_state_q == CUR_EMPTY) && !clear_i;

  // Issue steps: for each group of four columns, rows j from the group's first column on
  logic last_j;
  logic last_group;
  logic issue;

  assign last_j = (DimW'(cur_j_q) == cur_m_q - 1'b1);
  assign last_group = !cur_group_q ? (cur_m_q <= DimW'(MacLanes)) : 1'b1;
  assign issue = mac_req_valid_o && mac_req_ready_i;
  assign handoff = (issue && cur_first_q) || ((cur_state_q == CUR_PASS) && accept);

  always_comb begin
    mac_req_o = '0;
    mac_req_o.first = (DimW'(cur_j_q) == DimW'({cur_group_q, 2'b00}));
    mac_req_o.last = last_j;
    mac_req_o.coef_src = COEF_LANES;
    mac_req_o.waddr = {cur_q.w.idx, cur_j_q, cur_group_q};
    for (int l = 0; l < MacLanes; l++) begin
      logic [DimW-1:0] col;
      col = DimW'({cur_group_q, 2'(l)});
      mac_req_o.lanes[l] = (col < cur_m_q) && (col <= DimW'(cur_j_q));
      mac_req_o.sample[l] = cur_q.row[cur_j_q];
    end
  end

  // The output side takes the row with its first issue, and the sums follow at least
  // five cycles later
  assign mac_req_valid_o = (cur_state_q == CUR_ISSUE) && (!cur_first_q || accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_state_q <= CUR_EMPTY;
      cur_group_q <= 1'b0;
      cur_j_q     <= '0;
      cur_m_q     <= '0;
      cur_first_q <= 1'b0;
    end else if (clear_i) begin
      cur_state_q <= CUR_EMPTY;
      cur_group_q <= 1'b0;
      cur_j_q     <= '0;
      cur_m_q     <= '0;
      cur_first_q <= 1'b0;
    end else begin
      if (issue) begin
        cur_first_q <= 1'b0;
      end
      unique case (cur_state_q)
        CUR_EMPTY: begin
          if (pop) begin
            cur_state_q <= CUR_LOAD;
          end
        end
        CUR_LOAD: begin
          cur_m_q <= head_m;
          cur_group_q <= 1'b0;
          cur_j_q <= '0;
          cur_first_q <= 1'b1;
          if (head.w.valid && !head.killed && (wfactor_i[head.w.idx].mode != MODE_ZERO)) begin
            cur_state_q <= CUR_ISSUE;
          end else begin
            cur_state_q <= CUR_PASS;
          end
        end
        CUR_ISSUE: begin
          if (issue) begin
            if (last_j) begin
              if (last_group) begin
                cur_state_q <= CUR_EMPTY;
              end else begin
                cur_group_q <= 1'b1;
                cur_j_q <= (DimW - 1)'(MacLanes);
              end
            end else begin
              cur_j_q <= cur_j_q + 1'b1;
            end
          end
        end
        CUR_PASS: begin
          if (handoff) begin
            cur_state_q <= CUR_EMPTY;
          end
        end
        default: cur_state_q <= CUR_EMPTY;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_state_q == CUR_LOAD) begin
      cur_q <= head;
    end
  end

  // FIFO pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      pop_q    <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      pop_q    <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + RowPtrW'(filt_wr_valid_i);
      rd_ptr_q <= rd_ptr_q + RowPtrW'(pop);
      count_q  <= count_q + RowCountW'(filt_wr_valid_i) - RowCountW'(pop);
      pop_q    <= pop;
    end
  end

  assign level_o = count_q;

  // Collect the sums, then round each entry by the row shift
  logic [SfW-1:0] group_mx;
  logic [SfW-1:0] norm_re;
  logic [SfW-1:0] norm_im;

  always_comb begin
    group_mx = mx_q;
    for (int l = 0; l < MacLanes; l++) begin
      logic [SfW-1:0] re_mag;
      logic [SfW-1:0] im_mag;
      re_mag = magnitude(SfW'(mac_rsp_i.lane_sums[l].re));
      im_mag = magnitude(SfW'(mac_rsp_i.lane_sums[l].im));
      if (re_mag > group_mx) begin
        group_mx = re_mag;
      end
      if (im_mag > group_mx) begin
        group_mx = im_mag;
      end
    end
  end

  assign sh = (LenW + 1)'(bit_length(mx_q)) - (LenW + 1)'(MantW);
  assign norm_re = sf_re_q[out_index_q];
  assign norm_im = sf_im_q[out_index_q];

  logic signed [ExpW+3:0] exp_sum;
  logic signed [ExpW-1:0] exp_folded;

  assign exp_sum = (ExpW + 4)'(out_q.info.exp) + (ExpW + 4)'(sh) + (ExpW + 4)'(out_k_q) +
      (ExpW + 4)'({1'b0, out_e_q}) - (ExpW + 4)'(ExpBias);

  always_comb begin
    if (exp_sum > (ExpW + 4)'(ExpMax)) begin
      exp_folded = ExpW'(ExpMax);
    end else if (exp_sum < (ExpW + 4)'(ExpMin)) begin
      exp_folded = ExpW'(ExpMin);
    end else begin
      exp_folded = ExpW'(exp_sum);
    end
  end

  logic fold_rsp;
  assign fold_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFold));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q <= OUT_IDLE;
      out_group_q <= 1'b0;
      out_index_q <= '0;
      wr_valid_q  <= 1'b0;
    end else if (clear_i) begin
      out_state_q <= OUT_IDLE;
      out_group_q <= 1'b0;
      out_index_q <= '0;
      wr_valid_q  <= 1'b0;
    end else begin
      wr_valid_q <= 1'b0;
      unique case (out_state_q)
        OUT_IDLE: begin
          if (handoff) begin
            out_state_q <= (cur_state_q == CUR_PASS) ? OUT_WRITE : OUT_SUMS;
            out_group_q <= 1'b0;
          end
        end
        OUT_SUMS: begin
          if (fold_rsp) begin
            out_group_q <= 1'b1;
            if (out_group_q || !out_groups_q) begin
              out_state_q <= OUT_NORM;
              out_index_q <= '0;
            end
          end
        end
        OUT_NORM: begin
          out_index_q <= out_index_q + 1'b1;
          if (DimW'(out_index_q) == out_m_q - 1'b1) begin
            out_state_q <= OUT_WRITE;
          end
        end
        OUT_WRITE: begin
          wr_valid_q  <= 1'b1;
          out_state_q <= handoff ? ((cur_state_q == CUR_PASS) ? OUT_WRITE : OUT_SUMS) : OUT_IDLE;
          out_group_q <= 1'b0;
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  // Hand a pass-through row on only from OUT_IDLE, so a write never collides
  always_ff @(posedge clk_i) begin
    if (handoff) begin
      out_q        <= cur_q;
      out_m_q      <= cur_m_q;
      out_groups_q <= (cur_m_q > DimW'(MacLanes));
      out_k_q      <= wshift_i[cur_q.w.idx][cur_q.occ];
      out_e_q      <= wfactor_i[cur_q.w.idx].e;
      mx_q         <= '0;
    end
    if (out_state_q == OUT_SUMS && fold_rsp) begin
      mx_q <= group_mx;
      for (int l = 0; l < MacLanes; l++) begin
        sf_re_q[{out_group_q, 2'(l)}] <= SfW'(mac_rsp_i.lane_sums[l].re);
        sf_im_q[{out_group_q, 2'(l)}] <= SfW'(mac_rsp_i.lane_sums[l].im);
      end
    end
    if (out_state_q == OUT_NORM) begin
      out_q.row[out_index_q].re <= (mx_q == '0) ? '0 : round_sat(norm_re, sh);
      out_q.row[out_index_q].im <= (mx_q == '0) ? '0 : round_sat(norm_im, sh);
      if (DimW'(out_index_q) == out_m_q - 1'b1) begin
        out_q.info.exp <= (mx_q == '0) ? '0 : exp_folded;
      end
    end
    if (out_state_q == OUT_WRITE) begin
      wr_q <= out_q;
    end
  end

  assign fbuf_wr_valid_o = wr_valid_q;
  assign fbuf_wr_o = wr_q;
  assign wslot_free_valid_o = wr_valid_q && wr_q.w.valid && wr_q.w_last;
  assign wslot_free_o = wr_q.w.idx;

  // Hold each bank done until the rows received before it are written
  logic [   CountW-1:0]             rows_in_q;
  logic [   CountW-1:0]             rows_out_q;
  logic [DoneDepth-1:0]             done_valid_q;
  logic [DoneDepth-1:0][CountW-1:0] done_mark_q;
  logic                             done_release;
  logic                             bank_done_q;

  assign done_release = done_valid_q[0] && (rows_out_q == done_mark_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_in_q    <= '0;
      rows_out_q   <= '0;
      done_valid_q <= '0;
      done_mark_q  <= '0;
      bank_done_q  <= 1'b0;
    end else if (clear_i) begin
      rows_in_q    <= '0;
      rows_out_q   <= '0;
      done_valid_q <= '0;
      done_mark_q  <= '0;
      bank_done_q  <= 1'b0;
    end else begin
      rows_in_q   <= rows_in_q + CountW'(filt_wr_valid_i);
      rows_out_q  <= rows_out_q + CountW'(wr_valid_q);
      bank_done_q <= done_release;
      if (done_release) begin
        done_valid_q <= {1'b0, done_valid_q[DoneDepth-1:1]};
        done_mark_q  <= {CountW'(0), done_mark_q[DoneDepth-1:1]};
      end
      if (filt_bank_done_i) begin
        if (done_release ? !done_valid_q[1] : !done_valid_q[0]) begin
          done_valid_q[0] <= 1'b1;
          done_mark_q[0]  <= rows_in_q;
        end else begin
          done_valid_q[1] <= 1'b1;
          done_mark_q[1]  <= rows_in_q;
        end
      end
    end
  end

  assign bank_done_o = bank_done_q;
  assign idle_o = (count_q == '0) && (cur_state_q == CUR_EMPTY) && (out_state_q == OUT_IDLE) &&
      !wr_valid_q && (done_valid_q == '0) && !bank_done_q;

  logic unused;
  assign unused = ^{pop_q, mac_rsp_i, wready_i};

  // Checks
  `OYX_ASSERT_NEVER(RowFifoOverflow, filt_wr_valid_i && !pop && (32'(count_q) == RowDepth))
  `OYX_ASSERT_NEVER(DoneQueueOverflow, filt_bank_done_i && (done_valid_q == '1) && !done_release)
  `OYX_ASSERT_NEVER(DoneBeforeLastWrite, bank_done_q && (32'(rows_out_q) != 32'($past
                    (done_mark_q[0]))))
  `OYX_ASSERT(FoldAfterFactor,
              (cur_state_q == CUR_LOAD && head.w.valid && !head.killed) |-> wready_i[head.w.idx])
  `OYX_ASSERT_NEVER(SumsWithoutRow, fold_rsp && (out_state_q != OUT_SUMS))
endmodule
