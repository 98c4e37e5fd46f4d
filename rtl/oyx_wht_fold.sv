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
    input wfactor_t [NumWSlots-1:0]                      wfactor_i,
    input logic     [NumWSlots-1:0][        1:0][KW-1:0] wshift_i,
    input logic     [NumWSlots-1:0][IrcDimW-1:0]         wm_i,
    input logic     [NumWSlots-1:0]                      wready_i,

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
    output logic      mac_req_valid_o,
    output mac_req_t  mac_req_o,
    input  logic      mac_req_ready_i,
    input  logic      mac_rsp_valid_i,
    input  mac_rsp_t  mac_rsp_i,
    input  logic      tree_valid_i,
    input  tree_rsp_t tree_i,

    output logic [$clog2(2*MaxN+1)-1:0] level_o,
    output logic                        idle_o
);

  localparam int unsigned RowDepth = 2 * MaxN;
  localparam int unsigned EntryW = $clog2(MaxM);
  localparam int unsigned LayerW = $clog2(MaxN);
  localparam int unsigned RowPtrW = $clog2(RowDepth);
  localparam int unsigned RowCountW = $clog2(RowDepth + 1);
  localparam int unsigned HdrDepth = 4;
  localparam int unsigned CountW = RowPtrW + 2;
  localparam int unsigned SfW = 46;
  localparam int unsigned LenW = 6;
  // A right shift is sh - 1 with sh at most SfW - 15, so it fits five bits
  localparam int unsigned RShiftW = 5;
  localparam int unsigned BaseW = 11;
  localparam int unsigned ExpSumW = 12;
  localparam int signed ExpBias = 34;
  localparam int signed ExpMax = 127;
  localparam int signed ExpMin = -128;
  localparam int signed MantBits = 15;

  typedef logic signed [SfW-1:0] sf_t;

  // Row in flight between its first issue and its write
  typedef struct packed {
    logic bank;
    logic task_idx;
    logic [LayerW-1:0] layer;
    weight_t weight;
    logic [ReportW-1:0] report;
    logic dead;
    logic singular;
    logic floored;
    wref_t w;
    logic occ;
    logic w_last;
    logic killed;
    logic [IrcDimW-1:0] m;
    logic signed [BaseW-1:0] exp_base;
  } hdr_t;

  function automatic logic [LenW-1:0] bit_length(logic [SfW-1:0] value);
    bit_length = '0;
    for (int b = 0; b < SfW; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
  endfunction

  // A word with the bit length of the magnitude, found without a negation: the ones'
  // complement of a negative part, one bit longer when the part is minus a power of two
  function automatic logic [SfW-1:0] length_word(sf_t value);
    logic [SfW-1:0] ones;
    ones = value[SfW-1] ? ~value : value;
    if (value[SfW-1] && (((ones >> 1) & ~ones) == '0)) begin
      return {ones[SfW-2:0], 1'b1};
    end
    return ones;
  endfunction

  // Round one part by the row shift. A right shift takes all but the last bit,
  // then adds the rounding bit, because the shifted value fits 17 bits.
  function automatic logic signed [15:0] round_part(sf_t value, logic right,
                                                    logic [RShiftW-1:0] rshift, logic [3:0] lshift);
    logic signed [16:0] top;
    logic signed [17:0] rounded;
    if (!right) begin
      return value[15:0] <<< lshift;
    end
    top = 17'(value >>> rshift);
    rounded = (18'(top) + 18'sd1) >>> 1;
    if (rounded > 18'sd32767) begin
      return 16'sd32767;
    end
    return rounded[15:0];
  endfunction

  // Row FIFO in a register file. The current row keeps its entry and is read again in
  // every cycle, so that it needs no register of its own.
  logic     [  RowPtrW-1:0] wr_ptr_q;
  logic     [  RowPtrW-1:0] rd_ptr_q;
  logic     [RowCountW-1:0] count_q;
  logic                     pop;
  logic                     pop_q;
  logic                     row_re;
  logic     [  RowPtrW-1:0] row_raddr;
  logic                     live_done;
  logic                     live_valid;
  fbuf_wr_t                 head;

  assign row_re = pop || (live_valid && !live_done);
  assign row_raddr = rd_ptr_q + RowPtrW'(live_done);

  oyx_ram_1r1w #(
      .Depth  (RowDepth),
      .Width  ($bits(fbuf_wr_t)),
      .Shallow(1'b1)
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (filt_wr_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(filt_wr_i),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(head)
  );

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
      rd_ptr_q <= rd_ptr_q + RowPtrW'(live_done);
      count_q  <= count_q + RowCountW'(filt_wr_valid_i) - RowCountW'(live_done);
      pop_q    <= pop;
    end
  end

  assign level_o = count_q;

  // Row state of the issue scheme, seen by the bank done and the idle
  logic rows_idle;
  logic level_unused;
  logic row_write;

  /* verilator lint_off UNUSEDSIGNAL */
  // Clamps of the rounding, read by the cover points only
  logic mant_sat;
  logic exp_sat_high;
  logic exp_sat_low;
  /* verilator lint_on UNUSEDSIGNAL */

  if (!WideUnit) begin : gen_groups
    localparam int unsigned GapW = 3;
    localparam int unsigned PerRound = 2;

    // Issue of the group end, delayed to the cycle of its sums
    typedef struct packed {
      logic valid;
      logic group;
      logic row_end;
    } tag_t;

    // Current row and its issue state
    logic                   cur_valid_q;
    logic                   cur_fold_q;
    logic     [IrcDimW-1:0] cur_m_q;
    logic     [IrcDimW-2:0] cur_j_q;
    logic                   cur_group_q;
    logic                   cur_started_q;

    fbuf_wr_t               live;
    logic                   live_fold;
    logic     [IrcDimW-1:0] live_m;
    logic     [IrcDimW-2:0] live_j;
    logic                   live_group;
    logic                   live_started;
    logic                   head_fold;

    assign head_fold = head.w.valid && !head.killed && (wfactor_i[head.w.idx].mode != MODE_ZERO);

    assign live = head;

    always_comb begin
      if (pop_q) begin
        live_fold    = head_fold;
        live_m       = wm_i[head.w.idx];
        live_j       = '0;
        live_group   = 1'b0;
        live_started = 1'b0;
      end else begin
        live_fold    = cur_fold_q;
        live_m       = cur_m_q;
        live_j       = cur_j_q;
        live_group   = cur_group_q;
        live_started = cur_started_q;
      end
    end

    assign live_valid = pop_q || cur_valid_q;

    // Issue steps: group 0 takes rows j from 0, group 1 rows j from 4
    logic last_j;
    logic last_issue;
    logic issue;
    logic start_ok;
    logic hdr_ready;
    logic hdr_push;
    logic pass_go;
    logic rows_in_flight;

    assign last_j = (IrcDimW'(live_j) == live_m - 1'b1);
    assign last_issue = last_j && (live_group || (live_m <= IrcDimW'(MacLanes)));

    always_comb begin
      mac_req_o = '0;
      mac_req_o.first = (IrcDimW'(live_j) == IrcDimW'({live_group, 2'b00}));
      mac_req_o.last = last_j;
      mac_req_o.coef_src = COEF_LANES;
      mac_req_o.waddr = {live.w.idx, live_j, live_group};
      for (int l = 0; l < MacLanes; l++) begin
        logic [IrcDimW-1:0] col;
        col = IrcDimW'({live_group, 2'(l)});
        mac_req_o.lanes[l] = (col < live_m) && (col <= IrcDimW'(live_j));
        mac_req_o.sample[l] = live.row[EntryW'(live_j)];
      end
    end

    // A new row starts only when its sums cannot overtake the rounding of the row before
    logic [GapW-1:0] since_q;
    logic [GapW-1:0] need_group0_q;
    logic [GapW-1:0] need_row_q;
    logic [IrcDimW-1:0] live_iss0;
    logic [IrcDimW:0] live_iss;
    logic [IrcDimW-1:0] live_rounds;
    logic [IrcDimW-1:0] live_rounds0;

    assign live_iss0 = live_m;
    assign live_iss = (live_m > IrcDimW'(MacLanes)) ? (IrcDimW + 1)'(2 * live_m - IrcDimW'(MacLanes)) :
        (IrcDimW + 1)'(live_m);
    assign live_rounds = (live_m + 1'b1) >> 1;
    assign live_rounds0 = (live_m > IrcDimW'(MacLanes)) ? IrcDimW'(MacLanes / PerRound) : live_rounds;

    assign start_ok = (32'(since_q) + 32'(live_iss0) >= 32'(need_group0_q)) &&
        (32'(since_q) + 32'(live_iss) >= 32'(need_row_q));

    assign mac_req_valid_o = live_valid && live_fold && !clear_i &&
        (live_started || (start_ok && hdr_ready));
    assign issue = mac_req_valid_o && mac_req_ready_i;
    assign hdr_push = issue && !live_started;

    // Rows that are not folded wait until the rows ahead of them are written
    assign pass_go = live_valid && !live_fold && !rows_in_flight && !clear_i;
    assign live_done = (issue && last_issue) || pass_go;
    assign pop = (live_valid ? (count_q > RowCountW'(1)) : (count_q != '0)) &&
        (!live_valid || live_done) && !clear_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_valid_q   <= 1'b0;
        cur_fold_q    <= 1'b0;
        cur_m_q       <= '0;
        cur_j_q       <= '0;
        cur_group_q   <= 1'b0;
        cur_started_q <= 1'b0;
        since_q       <= '1;
        need_group0_q <= '0;
        need_row_q    <= '0;
      end else if (clear_i) begin
        cur_valid_q   <= 1'b0;
        cur_fold_q    <= 1'b0;
        cur_m_q       <= '0;
        cur_j_q       <= '0;
        cur_group_q   <= 1'b0;
        cur_started_q <= 1'b0;
        since_q       <= '1;
        need_group0_q <= '0;
        need_row_q    <= '0;
      end else begin
        cur_valid_q   <= live_valid && !live_done;
        cur_fold_q    <= live_fold;
        cur_m_q       <= live_m;
        cur_j_q       <= live_j;
        cur_group_q   <= live_group;
        cur_started_q <= live_started || issue;
        if (issue) begin
          if (!last_j) begin
            cur_j_q <= live_j + 1'b1;
          end else begin
            cur_group_q <= 1'b1;
            cur_j_q <= (IrcDimW - 1)'(MacLanes);
          end
        end
        if (since_q != '1) begin
          since_q <= since_q + 1'b1;
        end

        // Rounding reads group 0 after the last sums and one cycle for the shift,
        // and the whole row before the next row's shift
        if (issue && last_issue) begin
          since_q       <= GapW'(1);
          need_group0_q <= GapW'(2 + 32'(live_rounds0));
          need_row_q    <= GapW'(2 + 32'(live_rounds));
        end
      end
    end

    // Header of a folded row, with its exponent terms summed
    hdr_t                                 hdr_in;
    hdr_t                                 hdr;
    logic                                 hdr_valid;
    logic                                 hdr_pop;
    logic        [$clog2(HdrDepth+1)-1:0] hdr_level;
    logic signed [                KW-1:0] live_k;

    assign live_k = wshift_i[live.w.idx][live.occ];

    always_comb begin
      hdr_in = '0;
      hdr_in.bank = live.bank;
      hdr_in.task_idx = live.task_idx;
      hdr_in.layer = LayerW'(live.layer);
      hdr_in.weight = live.info.weight;
      hdr_in.report = live.info.report;
      hdr_in.dead = live.info.dead;
      hdr_in.singular = live.singular;
      hdr_in.floored = live.floored;
      hdr_in.w = live.w;
      hdr_in.occ = live.occ;
      hdr_in.w_last = live.w_last;
      hdr_in.killed = live.killed;
      hdr_in.m = live_m;
      hdr_in.exp_base = BaseW'(live.info.exp) + BaseW'(live_k) +
          BaseW'({1'b0, wfactor_i[live.w.idx].e}) - BaseW'(ExpBias);
    end

    oyx_fifo #(
        .T    (hdr_t),
        .Depth(HdrDepth)
    ) u_hdr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (hdr_push),
        .in_ready_o (hdr_ready),
        .in_data_i  (hdr_in),
        .out_valid_o(hdr_valid),
        .out_ready_i(hdr_pop),
        .out_data_o (hdr),
        .level_o    (hdr_level)
    );

    // Track each group end to its sums
    tag_t [MacLatency-1:0] tag_q;
    tag_t                  tag_in;

    assign tag_in.valid   = issue && last_j;
    assign tag_in.group   = issue && live_group;
    assign tag_in.row_end = issue && last_issue;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q <= '0;
      end else if (clear_i) begin
        tag_q <= '0;
      end else begin
        tag_q <= {tag_q[MacLatency-2:0], tag_in};
      end
    end

    // Capture the sums of each group and the OR of their length words
    tag_t           rsp_tag;
    logic           fold_rsp;
    sf_t            sf_re_q       [IrcMaxM];
    sf_t            sf_im_q       [IrcMaxM];
    logic [SfW-1:0] or_q;
    logic [SfW-1:0] group_or;
    logic           shift_valid_q;

    assign rsp_tag  = tag_q[MacLatency-1];
    assign fold_rsp = mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFold));

    always_comb begin
      group_or = '0;
      for (int l = 0; l < MacLanes; l++) begin
        group_or = group_or | length_word(SfW'(mac_rsp_i.lane_sums[l].re)) |
            length_word(SfW'(mac_rsp_i.lane_sums[l].im));
      end
    end

    always_ff @(posedge clk_i) begin
      if (rsp_tag.valid) begin
        or_q <= rsp_tag.group ? (or_q | group_or) : group_or;
        for (int l = 0; l < MacLanes; l++) begin
          sf_re_q[{rsp_tag.group, 2'(l)}] <= SfW'(mac_rsp_i.lane_sums[l].re);
          sf_im_q[{rsp_tag.group, 2'(l)}] <= SfW'(mac_rsp_i.lane_sums[l].im);
        end
      end
    end

    // Row shift from the largest magnitude
    logic                      zero_q;
    logic                      right_q;
    logic        [RShiftW-1:0] rshift_q;
    logic        [        3:0] lshift_q;
    logic signed [     LenW:0] sh_q;
    logic        [   LenW-1:0] or_len;
    logic signed [     LenW:0] sh;

    assign or_len = bit_length(or_q);
    assign sh = (LenW + 1)'(or_len) - (LenW + 1)'(MantBits);

    always_ff @(posedge clk_i) begin
      if (shift_valid_q) begin
        zero_q   <= (or_q == '0);
        right_q  <= (sh > 0);
        rshift_q <= RShiftW'(sh - 1'b1);
        lshift_q <= 4'(-sh);
        sh_q     <= sh;
      end
    end

    // Round two entries a cycle into the write register
    logic                         round_valid_q;
    logic        [   IrcDimW-2:0] round_idx_q;
    logic                         round_last;
    logic signed [   ExpSumW-1:0] exp_sum;
    logic signed [      ExpW-1:0] exp_folded;
    logic                         wr_valid_q;
    fbuf_wr_t                     wr_q;

    // Entries that round up to 2^15 and are clamped
    logic        [2*PerRound-1:0] part_sat;

    always_comb begin
      for (int p = 0; p < PerRound; p++) begin
        logic [IrcDimW-1:0] idx;
        idx = IrcDimW'(round_idx_q) + IrcDimW'(p);
        part_sat[2*p] = round_valid_q && right_q && (idx < hdr.m) &&
            (17'(sf_re_q[idx[IrcDimW-2:0]] >>> rshift_q) == 17'h0ffff);
        part_sat[2*p+1] = round_valid_q && right_q && (idx < hdr.m) &&
            (17'(sf_im_q[idx[IrcDimW-2:0]] >>> rshift_q) == 17'h0ffff);
      end
    end

    assign round_last = (IrcDimW'(round_idx_q) + IrcDimW'(PerRound) >= hdr.m);
    assign hdr_pop = round_valid_q && round_last;
    assign exp_sum = ExpSumW'(hdr.exp_base) + ExpSumW'(sh_q);

    always_comb begin
      if (exp_sum > ExpSumW'(ExpMax)) begin
        exp_folded = ExpW'(ExpMax);
      end else if (exp_sum < ExpSumW'(ExpMin)) begin
        exp_folded = ExpW'(ExpMin);
      end else begin
        exp_folded = ExpW'(exp_sum);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shift_valid_q <= 1'b0;
        round_valid_q <= 1'b0;
        round_idx_q   <= '0;
        wr_valid_q    <= 1'b0;
      end else if (clear_i) begin
        shift_valid_q <= 1'b0;
        round_valid_q <= 1'b0;
        round_idx_q   <= '0;
        wr_valid_q    <= 1'b0;
      end else begin
        shift_valid_q <= rsp_tag.valid && rsp_tag.row_end;
        wr_valid_q    <= pass_go || hdr_pop;
        if (shift_valid_q) begin
          round_valid_q <= 1'b1;
          round_idx_q   <= '0;
        end else if (round_valid_q) begin
          round_idx_q <= round_idx_q + (IrcDimW - 1)'(PerRound);
          if (round_last) begin
            round_valid_q <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (pass_go) begin
        wr_q <= live;
      end else if (round_valid_q) begin
        if (round_idx_q == '0) begin
          wr_q.row <= '0;
        end
        for (int p = 0; p < PerRound; p++) begin
          logic [IrcDimW-1:0] idx;
          idx = IrcDimW'(round_idx_q) + IrcDimW'(p);
          if (idx < hdr.m) begin
            wr_q.row[EntryW'(idx[IrcDimW-2:0])].re <= round_part(
                sf_re_q[idx[IrcDimW-2:0]], right_q, rshift_q, lshift_q
            );
            wr_q.row[EntryW'(idx[IrcDimW-2:0])].im <= round_part(
                sf_im_q[idx[IrcDimW-2:0]], right_q, rshift_q, lshift_q
            );
          end
        end
        if (round_last) begin
          wr_q.bank <= hdr.bank;
          wr_q.task_idx <= hdr.task_idx;
          wr_q.layer <= (DimW - 1)'(hdr.layer);
          wr_q.info.exp <= zero_q ? '0 : exp_folded;
          wr_q.info.weight <= hdr.weight;
          wr_q.info.report <= hdr.report;
          wr_q.info.dead <= hdr.dead;
          wr_q.singular <= hdr.singular;
          wr_q.floored <= hdr.floored;
          wr_q.w <= hdr.w;
          wr_q.occ <= hdr.occ;
          wr_q.w_last <= hdr.w_last;
          wr_q.killed <= hdr.killed;
        end
      end
    end

    assign rows_in_flight = hdr_valid || (tag_q != '0) || shift_valid_q;
    assign rows_idle = !live_valid && !rows_in_flight && !round_valid_q && !wr_valid_q;
    assign row_write = wr_valid_q;
    assign level_unused = ^hdr_level;
    assign mant_sat = |part_sat;
    assign exp_sat_high = round_valid_q && round_last && !zero_q && (exp_sum > ExpSumW'(ExpMax));
    assign exp_sat_low = round_valid_q && round_last && !zero_q && (exp_sum < ExpSumW'(ExpMin));

    assign fbuf_wr_valid_o = wr_valid_q;
    assign fbuf_wr_o = wr_q;
    assign wslot_free_valid_o = wr_valid_q && wr_q.w.valid && wr_q.w_last;
    assign wslot_free_o = wr_q.w.idx;

    // Group sums not yet read by the rounding
    logic [1:0] unread_q;
    logic [1:0] read_done;

    always_comb begin
      for (int g = 0; g < 2; g++) begin
        read_done[g] = round_valid_q &&
            ((32'(round_idx_q) + PerRound >= 32'(MacLanes) * (g + 1)) || round_last);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unread_q <= '0;
      end else if (clear_i) begin
        unread_q <= '0;
      end else begin
        for (int g = 0; g < 2; g++) begin
          if (rsp_tag.valid && (32'(rsp_tag.group) == g)) begin
            unread_q[g] <= 1'b1;
          end else if (read_done[g]) begin
            unread_q[g] <= 1'b0;
          end
        end
      end
    end

    `OYX_ASSERT_NEVER(HeaderOverflow, hdr_push && !hdr_ready)
    `OYX_ASSERT(FoldAfterFactor, (pop_q && head.w.valid) |-> wready_i[head.w.idx])
    `OYX_ASSERT(FoldedRowHasShape, (issue && !live_started) |-> (live_m != '0))
    `OYX_ASSERT(SumsOnTag, fold_rsp == rsp_tag.valid)
    `OYX_ASSERT_NEVER(SumsOverwritten,
                      rsp_tag.valid && unread_q[rsp_tag.group] && !read_done[rsp_tag.group])
    `OYX_ASSERT_NEVER(RoundWithoutRow, round_valid_q && !hdr_valid)
    `OYX_ASSERT_NEVER(WriteCollision, pass_go && round_valid_q)
    `OYX_ASSERT(SlotFreedOnLastRow, wslot_free_valid_o |-> (fbuf_wr_valid_o && fbuf_wr_o.w_last))
    `OYX_ASSERT(PassedRowWhole, pass_go |=> (fbuf_wr_valid_o && (fbuf_wr_o == $past(live))))
    `OYX_ASSERT(FoldedShapeWithinIrcMaxM, (issue && !live_started) |-> (32'(live_m) <= IrcMaxM))
  end else begin : gen_pairs
    localparam int unsigned WordW = WWordW;
    localparam int unsigned SplitW = LaneW + 1;
    localparam int unsigned Sets = 2;

    // Issue of a W word, delayed to the cycle of its sums
    typedef struct packed {
      logic valid;
      logic set;
      logic [WordW-1:0] word;
      logic row_end;
    } tag_t;

    // Current row and its issue state
    logic                   cur_valid_q;
    logic                   cur_fold_q;
    logic     [IrcDimW-1:0] cur_m_q;
    logic     [  WordW-1:0] cur_p_q;
    logic                   cur_started_q;

    fbuf_wr_t               live;
    logic                   live_fold;
    logic     [IrcDimW-1:0] live_m;
    logic     [  WordW-1:0] live_p;
    logic                   live_started;
    logic                   head_fold;

    assign head_fold = head.w.valid && !head.killed && (wfactor_i[head.w.idx].mode != MODE_ZERO);

    assign live = head;

    always_comb begin
      if (pop_q) begin
        live_fold    = head_fold;
        live_m       = wm_i[head.w.idx];
        live_p       = '0;
        live_started = 1'b0;
      end else begin
        live_fold    = cur_fold_q;
        live_m       = cur_m_q;
        live_p       = cur_p_q;
        live_started = cur_started_q;
      end
    end

    assign live_valid = pop_q || cur_valid_q;

    // Issue p reads W word p: column p in the lanes from p up and column M - p below p,
    // so the tree split at p returns Sf[p] and Sf[M - p]
    logic            last_issue;
    logic            issue;
    logic            start_ok;
    logic            hdr_ready;
    logic            hdr_push;
    logic            pass_go;
    logic            rows_in_flight;
    logic            set_q;
    logic [Sets-1:0] held_q;
    logic            round_start;
    logic            round_set_next_q;

    assign last_issue = (IrcDimW'(live_p) == (live_m >> 1));

    always_comb begin
      mac_req_o = '0;
      mac_req_o.first = 1'b1;
      mac_req_o.last = 1'b1;
      mac_req_o.tree = 1'b1;
      mac_req_o.split = SplitW'(live_p);
      mac_req_o.coef_src = COEF_LANES;
      mac_req_o.waddr = wword_addr(live.w.idx, live_p);
      for (int l = 0; l < MacLanes; l++) begin
        logic [IrcDimW:0] j;
        if (l >= 32'(live_p)) begin
          j = (IrcDimW + 1)'(l);
          mac_req_o.lanes[l] = (j < (IrcDimW + 1)'(live_m));
        end else begin
          j = (IrcDimW + 1)'(l) + (IrcDimW + 1)'(live_m) - (IrcDimW + 1)'(live_p);
          mac_req_o.lanes[l] = ((IrcDimW + 1)'(live_p) << 1) != (IrcDimW + 1)'(live_m);
        end
        mac_req_o.sample[l].re = MacSampleW'(live.row[EntryW'(j)].re);
        mac_req_o.sample[l].im = MacSampleW'(live.row[EntryW'(j)].im);
      end
    end

    // A row takes the next set of sums once the rounding of the row before in that
    // set has started, because the rounding reads the sums in issue order
    assign start_ok = !held_q[set_q];

    assign mac_req_valid_o = live_valid && live_fold && !clear_i &&
        (live_started || (start_ok && hdr_ready));
    assign issue = mac_req_valid_o && mac_req_ready_i;
    assign hdr_push = issue && !live_started;

    // Rows that are not folded wait until the rows ahead of them are written
    assign pass_go = live_valid && !live_fold && !rows_in_flight && !clear_i;
    assign live_done = (issue && last_issue) || pass_go;
    assign pop = (live_valid ? (count_q > RowCountW'(1)) : (count_q != '0)) &&
        (!live_valid || live_done) && !clear_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_valid_q   <= 1'b0;
        cur_fold_q    <= 1'b0;
        cur_m_q       <= '0;
        cur_p_q       <= '0;
        cur_started_q <= 1'b0;
        set_q         <= 1'b0;
        held_q        <= '0;
      end else if (clear_i) begin
        cur_valid_q   <= 1'b0;
        cur_fold_q    <= 1'b0;
        cur_m_q       <= '0;
        cur_p_q       <= '0;
        cur_started_q <= 1'b0;
        set_q         <= 1'b0;
        held_q        <= '0;
      end else begin
        cur_valid_q   <= live_valid && !live_done;
        cur_fold_q    <= live_fold;
        cur_m_q       <= live_m;
        cur_p_q       <= issue ? live_p + 1'b1 : live_p;
        cur_started_q <= live_started || issue;
        if (issue && last_issue) begin
          set_q <= !set_q;
        end
        if (round_start) begin
          held_q[round_set_next_q] <= 1'b0;
        end
        if (hdr_push) begin
          held_q[set_q] <= 1'b1;
        end
      end
    end

    // Header of a folded row, with its exponent terms summed
    hdr_t                                 hdr_in;
    hdr_t                                 hdr;
    logic                                 hdr_valid;
    logic                                 hdr_pop;
    logic        [$clog2(HdrDepth+1)-1:0] hdr_level;
    logic signed [                KW-1:0] live_k;

    assign live_k = wshift_i[live.w.idx][live.occ];

    always_comb begin
      hdr_in = '0;
      hdr_in.bank = live.bank;
      hdr_in.task_idx = live.task_idx;
      hdr_in.layer = LayerW'(live.layer);
      hdr_in.weight = live.info.weight;
      hdr_in.report = live.info.report;
      hdr_in.dead = live.info.dead;
      hdr_in.singular = live.singular;
      hdr_in.floored = live.floored;
      hdr_in.w = live.w;
      hdr_in.occ = live.occ;
      hdr_in.w_last = live.w_last;
      hdr_in.killed = live.killed;
      hdr_in.m = live_m;
      hdr_in.exp_base = BaseW'(live.info.exp) + BaseW'(live_k) +
          BaseW'({1'b0, wfactor_i[live.w.idx].e}) - BaseW'(ExpBias);
    end

    oyx_fifo #(
        .T    (hdr_t),
        .Depth(HdrDepth)
    ) u_hdr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (hdr_push),
        .in_ready_o (hdr_ready),
        .in_data_i  (hdr_in),
        .out_valid_o(hdr_valid),
        .out_ready_i(hdr_pop),
        .out_data_o (hdr),
        .level_o    (hdr_level)
    );

    // Track each issue to its sums
    tag_t [TreeLatency-1:0] tag_q;
    tag_t                   tag_in;

    assign tag_in.valid   = issue;
    assign tag_in.set     = issue && set_q;
    assign tag_in.word    = issue ? live_p : '0;
    assign tag_in.row_end = issue && last_issue;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q <= '0;
      end else if (clear_i) begin
        tag_q <= '0;
      end else begin
        tag_q <= {tag_q[TreeLatency-2:0], tag_in};
      end
    end

    // Capture both sums of each issue and the OR of their length words
    tag_t                     rsp_tag;
    logic                     fold_rsp;
    sf_t                      hi_re_q  [Sets][WWordsPerSlot];
    sf_t                      hi_im_q  [Sets][WWordsPerSlot];
    sf_t                      lo_re_q  [Sets][WWordsPerSlot];
    sf_t                      lo_im_q  [Sets][WWordsPerSlot];
    logic [Sets-1:0][SfW-1:0] or_q;
    logic [ SfW-1:0]          issue_or;
    logic [Sets-1:0]          ready_q;

    assign rsp_tag = tag_q[TreeLatency-1];
    assign fold_rsp = tree_valid_i && (tree_i.client == 2'(ClientFold));

    assign issue_or = length_word(
        SfW'(tree_i.hi.re)
    ) | length_word(
        SfW'(tree_i.hi.im)
    ) | length_word(
        SfW'(tree_i.lo.re)
    ) | length_word(
        SfW'(tree_i.lo.im)
    );

    always_ff @(posedge clk_i) begin
      if (rsp_tag.valid) begin
        or_q[rsp_tag.set] <= (rsp_tag.word == '0) ? issue_or : (or_q[rsp_tag.set] | issue_or);
        hi_re_q[rsp_tag.set][rsp_tag.word] <= SfW'(tree_i.hi.re);
        hi_im_q[rsp_tag.set][rsp_tag.word] <= SfW'(tree_i.hi.im);
        lo_re_q[rsp_tag.set][rsp_tag.word] <= SfW'(tree_i.lo.re);
        lo_im_q[rsp_tag.set][rsp_tag.word] <= SfW'(tree_i.lo.im);
      end
    end

    // Row shift from the largest magnitude, taken when the rounding of the set starts.
    // A short row in the other set can land its sums while this row still rounds, so
    // the shift is held for the rounding and not for the set.
    logic                      zero_q;
    logic                      right_q;
    logic        [RShiftW-1:0] rshift_q;
    logic        [        3:0] lshift_q;
    logic signed [     LenW:0] sh_q;
    logic        [   LenW-1:0] or_len;
    logic signed [     LenW:0] sh;

    assign or_len = bit_length(or_q[round_set_next_q]);
    assign sh = (LenW + 1)'(or_len) - (LenW + 1)'(MantBits);

    always_ff @(posedge clk_i) begin
      if (round_start) begin
        zero_q   <= (or_q[round_set_next_q] == '0);
        right_q  <= (sh > 0);
        rshift_q <= RShiftW'(sh - 1'b1);
        lshift_q <= 4'(-sh);
        sh_q     <= sh;
      end
    end

    // Round the two sums of one issue a cycle into the write register, in issue order
    logic                      round_valid_q;
    logic                      round_set_q;
    logic        [  WordW-1:0] round_p_q;
    logic                      round_last;
    logic                      round_pair;
    logic        [IrcDimW-1:0] round_mirror;
    logic signed [ExpSumW-1:0] exp_sum;
    logic signed [   ExpW-1:0] exp_folded;
    logic                      wr_valid_q;
    fbuf_wr_t                  wr_q;
    logic        [        3:0] part_sat;

    assign round_start = ready_q[round_set_next_q] && (!round_valid_q || round_last);
    assign round_last = round_valid_q && (IrcDimW'(round_p_q) == (hdr.m >> 1));
    assign round_mirror = hdr.m - IrcDimW'(round_p_q);
    assign round_pair = (round_p_q != '0) && (round_mirror != IrcDimW'(round_p_q));
    assign hdr_pop = round_last;
    assign exp_sum = ExpSumW'(hdr.exp_base) + ExpSumW'(sh_q);

    always_comb begin
      if (exp_sum > ExpSumW'(ExpMax)) begin
        exp_folded = ExpW'(ExpMax);
      end else if (exp_sum < ExpSumW'(ExpMin)) begin
        exp_folded = ExpW'(ExpMin);
      end else begin
        exp_folded = ExpW'(exp_sum);
      end
    end

    // Entries that round up to 2^15 and are clamped
    always_comb begin
      part_sat[0] = round_valid_q && right_q &&
          (17'(hi_re_q[round_set_q][round_p_q]   >>> rshift_q) == 17'h0ffff);
      part_sat[1] = round_valid_q && right_q &&
          (17'(hi_im_q[round_set_q][round_p_q]   >>> rshift_q) == 17'h0ffff);
      part_sat[2] = round_valid_q && round_pair && right_q &&
          (17'(lo_re_q[round_set_q][round_p_q]   >>> rshift_q) == 17'h0ffff);
      part_sat[3] = round_valid_q && round_pair && right_q &&
          (17'(lo_im_q[round_set_q][round_p_q]   >>> rshift_q) == 17'h0ffff);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q          <= '0;
        round_valid_q    <= 1'b0;
        round_set_q      <= 1'b0;
        round_set_next_q <= 1'b0;
        round_p_q        <= '0;
        wr_valid_q       <= 1'b0;
      end else if (clear_i) begin
        ready_q          <= '0;
        round_valid_q    <= 1'b0;
        round_set_q      <= 1'b0;
        round_set_next_q <= 1'b0;
        round_p_q        <= '0;
        wr_valid_q       <= 1'b0;
      end else begin
        wr_valid_q <= pass_go || hdr_pop;
        if (rsp_tag.valid && rsp_tag.row_end) begin
          ready_q[rsp_tag.set] <= 1'b1;
        end
        if (round_start) begin
          ready_q[round_set_next_q] <= 1'b0;
          round_valid_q             <= 1'b1;
          round_set_q               <= round_set_next_q;
          round_set_next_q          <= !round_set_next_q;
          round_p_q                 <= '0;
        end else if (round_valid_q) begin
          round_p_q <= round_p_q + 1'b1;
          if (round_last) begin
            round_valid_q <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (pass_go) begin
        wr_q <= live;
      end else if (round_valid_q) begin
        if (round_p_q == '0) begin
          wr_q.row <= '0;
        end
        wr_q.row[EntryW'(round_p_q)].re <= round_part(
            hi_re_q[round_set_q][round_p_q], right_q, rshift_q, lshift_q
        );
        wr_q.row[EntryW'(round_p_q)].im <= round_part(
            hi_im_q[round_set_q][round_p_q], right_q, rshift_q, lshift_q
        );
        if (round_pair) begin
          wr_q.row[EntryW'(round_mirror)].re <= round_part(
              lo_re_q[round_set_q][round_p_q], right_q, rshift_q, lshift_q
          );
          wr_q.row[EntryW'(round_mirror)].im <= round_part(
              lo_im_q[round_set_q][round_p_q], right_q, rshift_q, lshift_q
          );
        end
        if (round_last) begin
          wr_q.bank <= hdr.bank;
          wr_q.task_idx <= hdr.task_idx;
          wr_q.layer <= (DimW - 1)'(hdr.layer);
          wr_q.info.exp <= zero_q ? '0 : exp_folded;
          wr_q.info.weight <= hdr.weight;
          wr_q.info.report <= hdr.report;
          wr_q.info.dead <= hdr.dead;
          wr_q.singular <= hdr.singular;
          wr_q.floored <= hdr.floored;
          wr_q.w <= hdr.w;
          wr_q.occ <= hdr.occ;
          wr_q.w_last <= hdr.w_last;
          wr_q.killed <= hdr.killed;
        end
      end
    end

    assign rows_in_flight = hdr_valid || (tag_q != '0);
    assign rows_idle = !live_valid && !rows_in_flight && !round_valid_q && !wr_valid_q;
    assign row_write = wr_valid_q;
    assign level_unused = ^hdr_level;
    assign mant_sat = |part_sat;
    assign exp_sat_high = round_last && !zero_q && (exp_sum > ExpSumW'(ExpMax));
    assign exp_sat_low = round_last && !zero_q && (exp_sum < ExpSumW'(ExpMin));

    assign fbuf_wr_valid_o = wr_valid_q;
    assign fbuf_wr_o = wr_q;
    assign wslot_free_valid_o = wr_valid_q && wr_q.w.valid && wr_q.w_last;
    assign wslot_free_o = wr_q.w.idx;

    `OYX_ASSERT_NEVER(HeaderOverflow, hdr_push && !hdr_ready)
    `OYX_ASSERT(FoldAfterFactor, (pop_q && head.w.valid) |-> wready_i[head.w.idx])
    `OYX_ASSERT(FoldedRowHasShape, (issue && !live_started) |-> (live_m != '0))
    `OYX_ASSERT(SumsOnTag, fold_rsp == rsp_tag.valid)
    `OYX_ASSERT_NEVER(LaneSumsForFold, mac_rsp_valid_i && (mac_rsp_i.client == 2'(ClientFold)))
    `OYX_ASSERT_NEVER(SumsOverRounding,
                      rsp_tag.valid && round_valid_q && (rsp_tag.set == round_set_q) &&
                      (rsp_tag.word > round_p_q))
    `OYX_ASSERT_NEVER(SumsIntoRoundedSet, rsp_tag.valid && ready_q[rsp_tag.set])
    `OYX_ASSERT_NEVER(IssueIntoHeldSet, hdr_push && held_q[set_q])
    `OYX_ASSERT_NEVER(RoundWithoutRow, round_valid_q && !hdr_valid)
    `OYX_ASSERT_NEVER(WriteCollision, pass_go && round_valid_q)
    `OYX_ASSERT(SlotFreedOnLastRow, wslot_free_valid_o |-> (fbuf_wr_valid_o && fbuf_wr_o.w_last))
    `OYX_ASSERT(PassedRowWhole, pass_go |=> (fbuf_wr_valid_o && (fbuf_wr_o == $past(live))))
    `OYX_ASSERT(FoldedShapeWithinIrcMaxM, (issue && !live_started) |-> (32'(live_m) <= IrcMaxM))
    `OYX_ASSERT(PairIssueOnTree, mac_req_valid_o |-> mac_req_o.tree)
  end

  // Hold each bank done until the rows received before it are written
  // One held done is enough, because filt signals the next one only after oyx_job has
  // received this one and granted another bank
  logic [CountW-1:0] rows_in_q;
  logic [CountW-1:0] rows_out_q;
  logic              done_valid_q;
  logic [CountW-1:0] done_mark_q;
  logic              done_release;
  logic              bank_done_q;
  logic [CountW-1:0] rows_in_now;

  assign rows_in_now  = rows_in_q + CountW'(filt_wr_valid_i);
  assign done_release = done_valid_q && (rows_out_q == done_mark_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_in_q    <= '0;
      rows_out_q   <= '0;
      done_valid_q <= 1'b0;
      done_mark_q  <= '0;
      bank_done_q  <= 1'b0;
    end else if (clear_i) begin
      rows_in_q    <= '0;
      rows_out_q   <= '0;
      done_valid_q <= 1'b0;
      done_mark_q  <= '0;
      bank_done_q  <= 1'b0;
    end else begin
      rows_in_q   <= rows_in_now;
      rows_out_q  <= rows_out_q + CountW'(row_write);
      bank_done_q <= done_release;
      if (done_release) begin
        done_valid_q <= 1'b0;
      end
      if (filt_bank_done_i) begin
        done_valid_q <= 1'b1;
        done_mark_q  <= rows_in_now;
      end
    end
  end

  assign bank_done_o = bank_done_q;
  assign idle_o = (count_q == '0) && rows_idle && !done_valid_q && !bank_done_q;

  logic unused;
  assign unused = ^{mac_rsp_i, tree_valid_i, tree_i, level_unused};

  // Checks

  // Rows written before each released bank done, counted apart from the release
  logic [CountW-1:0] check_mark_q;
  logic [CountW-1:0] check_lag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_mark_q <= '0;
    end else if (clear_i) begin
      check_mark_q <= '0;
    end else if (done_release) begin
      check_mark_q <= done_mark_q;
    end
  end

  assign check_lag = rows_out_q - check_mark_q;

  `OYX_ASSERT_NEVER(RowFifoOverflow, filt_wr_valid_i && (32'(count_q) == RowDepth))
  `OYX_ASSERT_NEVER(DoneWhileHeld, filt_bank_done_i && done_valid_q && !done_release)
  `OYX_ASSERT_NEVER(DoneBeforeLastWrite, bank_done_q && check_lag[CountW-1])
endmodule
