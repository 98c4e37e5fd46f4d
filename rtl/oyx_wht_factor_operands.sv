// Factor issues of the 16-lane unit

`include "oyx_assert.svh"

module oyx_wht_factor_operands
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue: the kind, column c (or W row i) and step (k, pair q or word p)
    input  logic                                 cross_lanes_i,
    input  logic                                 cross_tree_i,
    input  logic                                 product_i,
    input  logic                                 square_i,
    input  logic                                 forward_i,
    input  logic                                 inverse_i,
    input  logic     [              IrcDimW-1:0] m_i,
    input  logic     [              IrcDimW-2:0] col_i,
    input  logic     [              IrcDimW-2:0] step_i,
    input  logic     [                 RsqW-1:0] y_i,
    input  wx_t      [             MacLanes-1:0] p_word_i,
    input  wx_t      [             MacLanes-1:0] s_word_i,
    input  wslot_t                               widx_i,
    input  wx_t      [IrcMaxM*(IrcMaxM-1)/2-1:0] l_store_i,
    output mac_req_t                             req_o
);

  localparam int unsigned IdxW = IrcDimW - 1;
  localparam int unsigned LEntries = IrcMaxM * (IrcMaxM - 1) / 2;

  function automatic coef_t conj_coef(wx_t value);
    coef_t result;
    result.re = CoefW'(value.re);
    result.im = -CoefW'(value.im);
    return result;
  endfunction

  function automatic mac_sample_t sample_of(wx_t value);
    mac_sample_t result;
    result.re = MacSampleW'(value.re);
    result.im = MacSampleW'(value.im);
    return result;
  endfunction

  // Rows of the store, zero past the diagonal
  function automatic wx_t [IrcMaxM-1:0] row_read(wx_t [LEntries-1:0] store, logic [IdxW-1:0] row);
    row_read = '0;
    for (int r = 1; r < IrcMaxM; r++) begin
      if (row == IdxW'(r)) begin
        for (int k = 0; k < r; k++) begin
          row_read[k] = store[r*(r-1)/2+k];
        end
      end
    end
  endfunction

  // Lane map. Lanes read three rows of L, row A at a lane's own column, row B shifted
  // down by c and row D (row c) either way, or each lane its own row at column k.
  logic [IdxW:0] c1;
  logic [IdxW:0] word_mirror;
  logic two_items;
  logic [IdxW:0] item_first;
  logic [IrcDimW-1:0] items;
  logic [IdxW-1:0] row_a;
  logic [IdxW-1:0] row_b;

  assign c1 = (IdxW + 1)'(col_i) + 1'b1;
  assign word_mirror = (IdxW + 1)'(m_i) - (IdxW + 1)'(step_i);
  assign two_items = ({col_i, 1'b0} <= (IdxW + 1)'(MacLanes));
  assign item_first = two_items ? {step_i, 1'b0} : (IdxW + 1)'(step_i);
  assign items = m_i - IrcDimW'(col_i);

  always_comb begin
    row_a = c1[IdxW-1:0];
    if (forward_i) begin
      row_a = col_i;
    end else if (cross_tree_i && (item_first != '0)) begin
      row_a = IdxW'((IdxW + 1)'(col_i) + item_first);
    end
    row_b = IdxW'((IdxW + 1)'(col_i) + item_first + 1'b1);
  end

  wx_t [IrcMaxM-1:0] l_row_a;
  wx_t [IrcMaxM-1:0] l_row_b;
  wx_t [IrcMaxM-1:0] l_row_d;
  wx_t [IrcMaxM-1:0] l_own;

  assign l_row_a = row_read(l_store_i, row_a);
  assign l_row_b = row_read(l_store_i, row_b);
  assign l_row_d = row_read(l_store_i, col_i);

  // Column k of every row, for the sums that give lane i row i
  always_comb begin
    l_own = '0;
    for (int r = 1; r < IrcMaxM; r++) begin
      for (int k = 0; k < r; k++) begin
        if (step_i == IdxW'(k)) begin
          l_own[r] = l_store_i[r*(r-1)/2+k];
        end
      end
    end
  end

  // Shift a row across the lanes by up to MacLanes - 1, in log steps
  function automatic wx_t [MacLanes-1:0] lanes_down(wx_t [MacLanes-1:0] row, logic [IdxW:0] amount);
    lanes_down = row;
    for (int b = 0; b < IdxW; b++) begin
      if (amount[b]) begin
        for (int l = 0; l < MacLanes; l++) begin
          lanes_down[l] = (l + (1 << b) < MacLanes) ? lanes_down[l+(1<<b)] : '0;
        end
      end
    end
  endfunction

  function automatic wx_t [MacLanes-1:0] lanes_up(wx_t [MacLanes-1:0] row, logic [IdxW-1:0] amount);
    lanes_up = row;
    for (int b = 0; b < IdxW; b++) begin
      if (amount[b]) begin
        for (int l = MacLanes - 1; l >= 0; l--) begin
          lanes_up[l] = (l >= (1 << b)) ? lanes_up[l-(1<<b)] : '0;
        end
      end
    end
  endfunction

  // Row A at the lane's own column, or at column l + M - p below word p's split, or one
  // entry for every lane; row B and row D shifted up by c, and row D at column k
  wx_t [MacLanes-1:0] a_down;
  wx_t [MacLanes-1:0] b_up;
  wx_t [MacLanes-1:0] d_up;
  wx_t a_one;
  wx_t d_one;

  assign a_down = lanes_down(l_row_a, word_mirror);
  assign b_up   = lanes_up(l_row_b, col_i);
  assign d_up   = lanes_up(l_row_d, col_i);
  assign a_one  = l_row_a[square_i?col_i : step_i];
  assign d_one  = l_row_d[step_i];

  logic [MacLanes-1:0] lanes;
  logic [MacLanes-1:0] from_own;
  logic [MacLanes-1:0] from_b;
  logic [MacLanes-1:0] coef_a;
  logic [MacLanes-1:0] a_shifted;
  logic [MacLanes-1:0] d_shifted;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      logic [IdxW:0] lane;
      logic [IdxW:0] k;
      lane = (IdxW + 1)'(l);
      k = '0;
      lanes[l] = 1'b0;
      from_own[l] = 1'b0;
      from_b[l] = 1'b0;
      coef_a[l] = 1'b0;
      a_shifted[l] = 1'b0;
      d_shifted[l] = 1'b0;
      if (cross_lanes_i) begin
        // Lane i holds row i against row c, lane 0 the partial pivot of row c + 1
        lanes[l] = (l == 0) ? (c1 < (IdxW + 1)'(m_i)) :
            ((lane > (IdxW + 1)'(col_i)) && (lane < (IdxW + 1)'(m_i)));
        from_own[l] = (l != 0);
        coef_a[l] = (l == 0);
      end else if (cross_tree_i) begin
        // Lanes are k, for item 2q below the split and item 2q + 1 from it
        if (lane < (IdxW + 1)'(col_i)) begin
          lanes[l]  = 1'b1;
          coef_a[l] = (item_first == '0);
        end else if (two_items && (lane < {col_i, 1'b0})) begin
          lanes[l] = (IrcDimW'(item_first + 1'b1) < items);
          from_b[l] = 1'b1;
          d_shifted[l] = 1'b1;
        end
      end else if (square_i) begin
        lanes[l]  = (l == 0);
        coef_a[l] = 1'b1;
      end else if (forward_i) begin
        // Column p from lane p up, column M - p below it (the fold's map)
        if (lane >= (IdxW + 1)'(step_i)) begin
          lanes[l] = (lane < (IdxW + 1)'(col_i));
        end else begin
          k = lane + word_mirror;
          lanes[l] = (word_mirror > (IdxW + 1)'(step_i)) && (k < (IdxW + 1)'(col_i));
          a_shifted[l] = 1'b1;
        end
      end else if (product_i) begin
        lanes[l] = (lane > (IdxW + 1)'(col_i)) && (lane < (IdxW + 1)'(m_i));
      end else if (inverse_i) begin
        lanes[l] = (lane < (IdxW + 1)'(col_i));
      end
    end
  end

  wx_t [MacLanes-1:0] sample_l;
  wx_t [MacLanes-1:0] coef_l;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      wx_t entry_a;
      wx_t entry_d;
      if (cross_lanes_i || square_i) begin
        entry_a = a_one;
      end else begin
        entry_a = a_shifted[l] ? a_down[l] : l_row_a[l];
      end
      if (cross_lanes_i) begin
        entry_d = d_one;
      end else begin
        entry_d = d_shifted[l] ? d_up[l] : l_row_d[l];
      end
      if (from_own[l]) begin
        sample_l[l] = l_own[l];
      end else if (from_b[l]) begin
        sample_l[l] = b_up[l];
      end else begin
        sample_l[l] = entry_a;
      end
      coef_l[l] = coef_a[l] ? entry_a : entry_d;
    end
  end

  // Issue fields
  always_comb begin
    req_o = '0;
    req_o.first = !cross_lanes_i || (step_i == '0);
    req_o.last = !cross_lanes_i || (step_i == col_i - 1'b1);
    req_o.tree = cross_tree_i || forward_i;
    req_o.split = (LaneW + 1)'(forward_i ? step_i : col_i);
    req_o.lanes = lanes;
    req_o.coef_src = forward_i ? COEF_LANES : COEF_IMM;
    req_o.waddr = wword_addr(widx_i, WWordW'(step_i));
    for (int l = 0; l < MacLanes; l++) begin
      if (product_i) begin
        req_o.sample[l] = sample_of(p_word_i[l]);
        req_o.coef_imm[l].re = CoefW'({1'b0, y_i});
      end else if (inverse_i) begin
        req_o.sample[l] = sample_of(s_word_i[l]);
        req_o.coef_imm[l].re = CoefW'({1'b0, y_i});
      end else begin
        req_o.sample[l] = sample_of(sample_l[l]);
        if (!forward_i) begin
          req_o.coef_imm[l] = conj_coef(coef_l[l]);
        end
      end
    end
  end

  `OYX_ASSERT_ONEHOT0(OneKind, {cross_lanes_i, cross_tree_i, product_i, square_i, forward_i,
                                inverse_i})

  if (MacLanes != IrcMaxM) begin : gen_lanes_check
    $error("oyx_wht_factor_operands needs one MAC lane per antenna");
  end

endmodule
