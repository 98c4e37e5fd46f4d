// Factor L store and 16-lane issues

`include "oyx_assert.svh"

module oyx_wht_factor_operands
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue: the kind, column c (or W row i) and step (k, pair q or word p)
    input  logic                    cross_lanes_i,
    input  logic                    cross_tree_i,
    input  logic                    product_i,
    input  logic                    square_i,
    input  logic                    forward_i,
    input  logic                    inverse_i,
    input  logic     [ IrcDimW-1:0] m_i,
    input  logic     [ IrcDimW-2:0] col_i,
    input  logic     [ IrcDimW-2:0] step_i,
    input  logic     [    RsqW-1:0] y_i,
    input  wx_t      [MacLanes-1:0] p_word_i,
    input  wx_t      [MacLanes-1:0] s_word_i,
    input  wslot_t                  widx_i,
    output mac_req_t                req_o,

    // Column of L from the product lanes
    input logic                l_we_i,
    input logic [ IrcDimW-2:0] l_col_i,
    input logic [MacLanes-1:0] l_lanes_i,
    input wx_t  [MacLanes-1:0] l_word_i
);

  localparam int unsigned IdxW = IrcDimW - 1;
  localparam int unsigned LEntries = IrcMaxM * (IrcMaxM - 1) / 2;
  localparam int unsigned EntryW = $clog2(LEntries);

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

  // Store, row by row below the diagonal
  wx_t [LEntries-1:0] l_q;

  for (genvar i = 1; i < IrcMaxM; i++) begin : gen_row
    for (genvar k = 0; k < i; k++) begin : gen_col
      always_ff @(posedge clk_i) begin
        if (l_we_i && l_lanes_i[i] && (l_col_i == IdxW'(k))) begin
          l_q[i*(i-1)/2+k] <= l_word_i[i];
        end
      end
    end
  end

  function automatic wx_t l_read(logic [IdxW-1:0] row, logic [IdxW-1:0] k);
    if (k >= row) begin
      return '0;
    end
    return l_q[EntryW'((((2*IdxW)'(row)*((2*IdxW)'(row)-1'b1))>>1)+(2*IdxW)'(k))];
  endfunction

  // Lane map: the entry that each lane reads as sample and as coefficient
  logic [IdxW:0] c1;
  logic [IdxW:0] word_mirror;
  logic two_items;
  logic [IdxW:0] item_first;
  logic [IrcDimW-1:0] items;

  assign c1 = (IdxW + 1)'(col_i) + 1'b1;
  assign word_mirror = (IdxW + 1)'(m_i) - (IdxW + 1)'(step_i);
  assign two_items = ({col_i, 1'b0} <= (IdxW + 1)'(MacLanes));
  assign item_first = two_items ? {step_i, 1'b0} : (IdxW + 1)'(step_i);
  assign items = m_i - IrcDimW'(col_i);

  logic [MacLanes-1:0] lanes;
  logic [MacLanes-1:0][IdxW-1:0] sample_row;
  logic [MacLanes-1:0][IdxW-1:0] sample_k;
  logic [MacLanes-1:0][IdxW-1:0] coef_row;
  logic [MacLanes-1:0][IdxW-1:0] coef_k;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      logic [IdxW:0] lane;
      logic [IdxW:0] item;
      logic [IdxW:0] k;
      lane = (IdxW + 1)'(l);
      item = '0;
      k = '0;
      lanes[l] = 1'b0;
      sample_row[l] = IdxW'(l);
      sample_k[l] = step_i;
      coef_row[l] = col_i;
      coef_k[l] = step_i;
      if (cross_lanes_i) begin
        // Lane i holds row i, lane 0 the partial pivot of row c + 1
        lanes[l] = (l == 0) ? (c1 < (IdxW + 1)'(m_i)) :
            ((lane > (IdxW + 1)'(col_i)) && (lane < (IdxW + 1)'(m_i)));
        if (l == 0) begin
          sample_row[l] = c1[IdxW-1:0];
          coef_row[l]   = c1[IdxW-1:0];
        end
      end else if (cross_tree_i) begin
        // Lanes are k, for item 2q below the split and item 2q + 1 from it
        if (lane < (IdxW + 1)'(col_i)) begin
          item = item_first;
          k = lane;
          lanes[l] = 1'b1;
        end else if (two_items && (lane < {col_i, 1'b0})) begin
          item = item_first + 1'b1;
          k = lane - (IdxW + 1)'(col_i);
          lanes[l] = ((IrcDimW)'(item) < items);
        end
        sample_row[l] = (item == '0) ? c1[IdxW-1:0] : IdxW'((IdxW + 1)'(col_i) + item);
        coef_row[l] = (item == '0) ? c1[IdxW-1:0] : col_i;
        sample_k[l] = k[IdxW-1:0];
        coef_k[l] = k[IdxW-1:0];
      end else if (square_i) begin
        lanes[l] = (l == 0);
        sample_row[l] = c1[IdxW-1:0];
        sample_k[l] = col_i;
        coef_row[l] = c1[IdxW-1:0];
        coef_k[l] = col_i;
      end else if (forward_i) begin
        // Column p from lane p up, column M - p below it (the fold's map)
        if (lane >= (IdxW + 1)'(step_i)) begin
          k = lane;
          lanes[l] = (lane < (IdxW + 1)'(col_i));
        end else begin
          k = lane + word_mirror;
          lanes[l] = (word_mirror > (IdxW + 1)'(step_i)) && (k < (IdxW + 1)'(col_i));
        end
        sample_row[l] = col_i;
        sample_k[l]   = k[IdxW-1:0];
      end else if (product_i) begin
        lanes[l] = (lane > (IdxW + 1)'(col_i)) && (lane < (IdxW + 1)'(m_i));
      end else if (inverse_i) begin
        lanes[l] = (lane < (IdxW + 1)'(col_i));
      end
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
        req_o.sample[l] = sample_of(l_read(sample_row[l], sample_k[l]));
        if (!forward_i) begin
          req_o.coef_imm[l] = conj_coef(l_read(coef_row[l], coef_k[l]));
        end
      end
    end
  end

  logic unused;

  assign unused = ^l_word_i[0];

  `OYX_ASSERT_ONEHOT0(OneKind, {cross_lanes_i, cross_tree_i, product_i, square_i, forward_i,
                                inverse_i})
  `OYX_ASSERT_NEVER(WriteOnDiagonal, l_we_i && l_lanes_i[0])

  if (MacLanes != IrcMaxM) begin : gen_lanes_check
    $error("oyx_wht_factor_operands needs one MAC lane per antenna");
  end

endmodule
