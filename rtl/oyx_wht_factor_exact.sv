// Factor exact sums of two contexts

`include "oyx_assert.svh"

module oyx_wht_factor_exact
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Sum of one context, its ring entry read in the same cycle
    input logic                      req_valid_i,
    input logic                      req_ctx_i,
    input logic                      req_cross_i,
    input logic                      req_pivot_i,
    input logic                      req_use_partial_i,
    input logic                      req_diag_i,
    input logic        [IrcDimW-2:0] req_row_i,
    input logic        [        1:0] req_pos_i,
    input logic        [        3:0] req_u_i,
    input logic        [     EW-1:0] req_e_i,
    input logic        [       25:0] req_fl_i,
    input acc_t                      req_value_i,
    input logic signed [   AccW-1:0] req_partial_i,
    input rd_beat_t                  fread_data_i,

    // P rounded by its pivot shift, or the partial pivot of the next row
    output logic                      res_valid_o,
    output logic                      res_ctx_o,
    output logic                      res_cross_o,
    output logic        [IrcDimW-2:0] res_row_o,
    output wx_t                       res_word_o,
    output logic signed [   AccW-1:0] res_exact_o,

    // Pivot after the floor
    output logic               piv_valid_o,
    output logic               piv_ctx_o,
    output logic [IrcDimW-2:0] piv_row_o,
    output logic               piv_indefinite_o,
    output logic               piv_floored_o,
    output logic [        3:0] piv_u_o,
    output logic [   RsqW-1:0] piv_f_o
);

  localparam int unsigned IdxW = IrcDimW - 1;
  localparam int unsigned FloorW = 26;
  localparam int unsigned ScaledW = 32 + 2 * 22;
  localparam int unsigned PivotW = 46;
  localparam int unsigned LenW = 6;
  localparam int unsigned KeptW = AccW - HalfShift;
  localparam logic signed [WxW-1:0] WxMax = WxW'((1 << (WxW - 1)) - 1);
  localparam logic signed [WxW-1:0] WxMin = WxW'(1 << (WxW - 1));
  localparam logic signed [ScaledW-1:0] ScaledMax = (ScaledW'(1) <<< 53) - 1;
  localparam logic signed [ScaledW-1:0] ScaledMin = -(ScaledW'(1) <<< 53);

  typedef logic signed [AccW-1:0] exact_t;

  typedef struct packed {
    logic ctx;
    logic complex_entry;
    logic pivot;
    logic use_partial;
    logic diag;
    logic [IdxW-1:0] row;
    logic [1:0] pos;
    logic [3:0] u;
    logic [EW-1:0] e;
    logic [FloorW-1:0] fl;
  } item_t;

  function automatic logic [LenW-1:0] bit_length(logic [PivotW-1:0] value);
    bit_length = '0;
    for (int b = 0; b < PivotW; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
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

  // Entry times 2^(2e), clamped where the clamp cannot change a saturated result
  function automatic exact_t scale_entry(logic signed [31:0] value, logic [EW-1:0] e);
    logic signed [ScaledW-1:0] wide;
    logic [3:0] rest;
    rest = 4'(e - EW'(7));
    wide = (ScaledW'(value) <<< 14) <<< {rest, 1'b0};
    if (wide[ScaledW-1:53] != {(ScaledW - 53) {wide[53]}}) begin
      return wide[ScaledW-1] ? AccW'(ScaledMin) : AccW'(ScaledMax);
    end
    return AccW'(wide);
  endfunction

  // Stage 1: ring entry in, addend out
  logic   valid_1_q;
  item_t  item_1_q;
  acc_t   value_1_q;
  exact_t partial_1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= req_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      item_1_q.ctx <= req_ctx_i;
      item_1_q.complex_entry <= req_cross_i;
      item_1_q.pivot <= req_pivot_i;
      item_1_q.use_partial <= req_use_partial_i;
      item_1_q.diag <= req_diag_i;
      item_1_q.row <= req_row_i;
      item_1_q.pos <= req_pos_i;
      item_1_q.u <= req_u_i;
      item_1_q.e <= req_e_i;
      item_1_q.fl <= req_fl_i;
      value_1_q <= req_value_i;
      partial_1_q <= req_partial_i;
    end
  end

  logic signed [31:0] entry_re;
  logic signed [31:0] entry_im;

  assign entry_re = fread_data_i.data[64*item_1_q.pos+:32];
  assign entry_im = fread_data_i.data[64*item_1_q.pos+32+:32];

  // Stage 2: addend minus the sum
  logic   valid_2_q;
  item_t  item_2_q;
  exact_t addend_re_q;
  exact_t addend_im_q;
  acc_t   value_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_1_q) begin
      item_2_q <= item_1_q;
      value_2_q <= value_1_q;
      addend_re_q <= item_1_q.use_partial ? partial_1_q : scale_entry(entry_re, item_1_q.e);
      addend_im_q <= item_1_q.complex_entry ? scale_entry(entry_im, item_1_q.e) : '0;
    end
  end

  // Stage 3: exact sum
  logic   valid_3_q;
  item_t  item_3_q;
  exact_t exact_re_q;
  exact_t exact_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_2_q) begin
      item_3_q   <= item_2_q;
      exact_re_q <= addend_re_q - value_2_q.re;
      exact_im_q <= addend_im_q - value_2_q.im;
    end
  end

  assign res_valid_o = valid_3_q && !item_3_q.pivot;
  assign res_ctx_o = item_3_q.ctx;
  assign res_cross_o = item_3_q.complex_entry;
  assign res_row_o = item_3_q.row;
  assign res_word_o.re = round_sat(exact_re_q[AccW-1:HalfShift], 4'd11 - item_3_q.u);
  assign res_word_o.im = round_sat(exact_im_q[AccW-1:HalfShift], 4'd11 - item_3_q.u);
  assign res_exact_o = exact_re_q;

  // Stage 4: floored pivot, then its shift and RSQRT input
  exact_t fl_exact;
  logic floor_hit;
  logic valid_4_q;
  logic ctx_4_q;
  logic [IdxW-1:0] row_4_q;
  logic [PivotW-1:0] pivot_d_q;

  assign fl_exact  = AccW'(item_3_q.fl);
  assign floor_hit = (exact_re_q < fl_exact);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_4_q <= 1'b0;
    end else begin
      valid_4_q <= valid_3_q && item_3_q.pivot && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_3_q && item_3_q.pivot) begin
      ctx_4_q <= item_3_q.ctx;
      row_4_q <= item_3_q.row;
      piv_indefinite_o <= !item_3_q.diag && (exact_re_q < -fl_exact);
      piv_floored_o <= floor_hit;
      pivot_d_q <= floor_hit ? PivotW'(item_3_q.fl) : PivotW'(exact_re_q);
    end
  end

  // u puts D 2^(2u) in [2^46, 2^48), and F = D 2^(2u - 24)
  logic [LenW-1:0] pivot_len;

  assign pivot_len = bit_length(pivot_d_q);
  assign piv_valid_o = valid_4_q;
  assign piv_ctx_o = ctx_4_q;
  assign piv_row_o = row_4_q;
  assign piv_u_o = 4'((7'd48 - 7'(pivot_len)) >> 1);
  assign piv_f_o = RsqW'(pivot_d_q >> (5'd24 - {piv_u_o, 1'b0}));

  logic unused;

  assign unused = ^{exact_im_q[HalfShift-1:0], exact_re_q[HalfShift-1:0], fread_data_i, item_3_q};

  // The sums stay below 2^51. The held partial is left out, because a negative
  // diagonal entry takes it down to about -2^53.
  `OYX_ASSERT(
      SumInRange,
      req_valid_i |-> ((req_value_i.re[AccW-1:FactorSumW-1] == {(AccW - FactorSumW + 1) {req_value_i.re[FactorSumW-1]}}) && (req_value_i.im[AccW-1:FactorSumW-1] == {(AccW - FactorSumW + 1) {req_value_i.im[FactorSumW-1]}})))
  `OYX_ASSERT(PivotInRange, piv_valid_o |-> (piv_f_o >= RsqW'(1 << 22)))
  `OYX_ASSERT(PivotIsReal, (req_valid_i && req_pivot_i) |-> !req_cross_i)

endmodule
