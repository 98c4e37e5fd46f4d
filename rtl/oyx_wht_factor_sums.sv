// Factor sums, roundings and pivots

`include "oyx_assert.svh"

module oyx_wht_factor_sums
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Scaled covariance entry or the held partial pivot, one cycle before the sums
    input logic                 addend_valid_i,
    input logic                 addend_partial_i,
    input logic                 addend_complex_i,
    input logic signed [  31:0] entry_re_i,
    input logic signed [  31:0] entry_im_i,
    input logic        [EW-1:0] e_i,

    // Lane sums of the operation due now
    input logic                sums_valid_i,
    input logic                sums_exact_i,
    input acc_t [MacLanes-1:0] sums_i,

    // Lane products rounded to W words
    input  logic [         3:0] lane_shift_i,
    input  logic                lane_invert_i,
    output wx_t  [MacLanes-1:0] lane_word_o,

    // Exact sums one cycle after their lanes
    output logic       exact_valid_o,
    input  logic [3:0] exact_shift_i,
    output wx_t        exact_word_o,
    input  logic       partial_load_i,
    input  logic       pivot_load_i,

    // Pivot: floored, then its shift and RSQRT input
    input  logic [    25:0] fl_i,
    input  logic            diag_rule_i,
    output logic            pivot_valid_o,
    output logic            pivot_indefinite_o,
    output logic            pivot_floored_o,
    output logic [     3:0] pivot_u_o,
    output logic [RsqW-1:0] pivot_f_o,

    // Magnitude sums of the W words of a row
    input  logic                  row_valid_i,
    input  logic   [MacLanes-1:0] row_lanes_i,
    input  wword_t                row_word_i,
    output logic                  row_sum_valid_o,
    output logic   [        27:0] row_sum_o
);

  localparam int unsigned ExactW = 56;
  localparam int unsigned ChunkW = ExactW / 2;
  localparam int unsigned ScaledW = 32 + 2 * 22;
  localparam int unsigned PivotW = 46;
  localparam int unsigned RowSumW = 28;
  localparam int unsigned LenW = 6;
  localparam int unsigned KeptW = ExactW - HalfShift;
  localparam logic signed [WxW-1:0] WxMax = WxW'((1 << (WxW - 1)) - 1);
  localparam logic signed [WxW-1:0] WxMin = WxW'(1 << (WxW - 1));

  // Largest scaled entry kept exactly; past it every result it reaches saturates
  localparam logic signed [ScaledW-1:0] ScaledMax = (ScaledW'(1) <<< 53) - 1;
  localparam logic signed [ScaledW-1:0] ScaledMin = -(ScaledW'(1) <<< 53);

  typedef logic signed [ExactW-1:0] exact_t;

  typedef struct packed {
    exact_t carry;
    exact_t value;
  } carry_save_t;

  function automatic logic [LenW-1:0] bit_length(logic [PivotW-1:0] value);
    bit_length = '0;
    for (int b = 0; b < PivotW; b++) begin
      if (value[b]) begin
        bit_length = LenW'(b + 1);
      end
    end
  endfunction

  // sat_24(rnd(value, 13 + extra)): drop 12 + extra bits, then round the last one away. The
  // kept value rounds into range when its bits above bit 24 copy bit 24; otherwise, and for
  // 2^24 - 1, it saturates.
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

  // Entry times 2^(2e) for e of 7 to 22, clamped where the clamp cannot change a saturated
  // result
  function automatic exact_t scale_entry(logic signed [31:0] value, logic [EW-1:0] e);
    logic signed [ScaledW-1:0] wide;
    logic [3:0] rest;
    rest = 4'(e - EW'(7));
    wide = (ScaledW'(value) <<< 14) <<< {rest, 1'b0};
    if (wide[ScaledW-1:53] != {(ScaledW - 53) {wide[53]}}) begin
      return wide[ScaledW-1] ? ExactW'(ScaledMin) : ExactW'(ScaledMax);
    end
    return ExactW'(wide);
  endfunction

  function automatic carry_save_t compress(exact_t a, exact_t b, exact_t c);
    carry_save_t result;
    result.value = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Addend minus the four lanes, the odd lanes weighted by 2^12, carry-save
  function automatic carry_save_t reduce(exact_t addend, acc_t [MacLanes-1:0] sums, logic imag);
    exact_t lane[MacLanes];
    carry_save_t first;
    carry_save_t second;
    carry_save_t third;
    for (int l = 0; l < MacLanes; l++) begin
      lane[l] = ~((imag ? ExactW'(sums[l].im) : ExactW'(sums[l].re)) <<< ((l % 2) * HalfShift));
    end
    first  = compress(addend, lane[0], lane[1]);
    second = compress(lane[2], lane[3], ExactW'(MacLanes));
    third  = compress(first.value, first.carry, second.value);
    return compress(third.value, third.carry, second.carry);
  endfunction

  // Addend register
  exact_t addend_re_q;
  exact_t addend_im_q;
  exact_t partial_q;

  always_ff @(posedge clk_i) begin
    if (addend_valid_i) begin
      addend_re_q <= addend_partial_i ? partial_q : scale_entry(entry_re_i, e_i);
      addend_im_q <= addend_complex_i ? scale_entry(entry_im_i, e_i) : '0;
    end
  end

  // Compress, then add in two halves; the upper half is formed with and without the carry
  // of the lower one, so no carry crosses the whole width
  function automatic exact_t add_halves(carry_save_t cs);
    logic [  ChunkW:0] low;
    logic [ChunkW-1:0] high;
    low = (ChunkW + 1)'(cs.value[ChunkW-1:0]) + (ChunkW + 1)'(cs.carry[ChunkW-1:0]);
    high = low[ChunkW] ? cs.value[ExactW-1:ChunkW] + cs.carry[ExactW-1:ChunkW] + 1'b1 :
        cs.value[ExactW-1:ChunkW] + cs.carry[ExactW-1:ChunkW];
    return {high, low[ChunkW-1:0]};
  endfunction

  exact_t exact_re_q;
  exact_t exact_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_valid_o <= 1'b0;
    end else begin
      exact_valid_o <= sums_valid_i && sums_exact_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_valid_i && sums_exact_i) begin
      exact_re_q <= add_halves(reduce(addend_re_q, sums_i, 1'b0));
      exact_im_q <= add_halves(reduce(addend_im_q, sums_i, 1'b1));
    end
    if (exact_valid_o && partial_load_i) begin
      partial_q <= exact_re_q;
    end
  end

  assign exact_word_o.re = round_sat(exact_re_q[ExactW-1:HalfShift], exact_shift_i);
  assign exact_word_o.im = round_sat(exact_im_q[ExactW-1:HalfShift], exact_shift_i);

  // Lane roundings; -rnd(v, s) is rnd(~v, s), so T needs no negation
  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      lane_word_o[l].re = round_sat(
        (lane_invert_i ? ~sums_i[l].re[ExactW-1:HalfShift] : sums_i[l].re[ExactW-1:HalfShift]),
        lane_shift_i
      );
      lane_word_o[l].im = round_sat(
        (lane_invert_i ? ~sums_i[l].im[ExactW-1:HalfShift] : sums_i[l].im[ExactW-1:HalfShift]),
        lane_shift_i
      );
    end
  end

  // Floor the pivot
  exact_t fl_exact;
  logic floor_hit;
  logic pivot_valid_q;
  logic [PivotW-1:0] pivot_d_q;

  assign fl_exact  = ExactW'(fl_i);
  assign floor_hit = (exact_re_q < fl_exact);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pivot_valid_q <= 1'b0;
    end else begin
      pivot_valid_q <= exact_valid_o && pivot_load_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (exact_valid_o && pivot_load_i) begin
      pivot_indefinite_o <= !diag_rule_i && (exact_re_q < -fl_exact);
      pivot_floored_o    <= floor_hit;
      pivot_d_q          <= floor_hit ? PivotW'(fl_i) : PivotW'(exact_re_q);
    end
  end

  // Shift u puts D 2^(2u) in [2^46, 2^48), and F = D 2^(2u - 24)
  logic [LenW-1:0] pivot_len;

  assign pivot_valid_o = pivot_valid_q;
  assign pivot_len = bit_length(pivot_d_q);
  assign pivot_u_o = 4'((7'd48 - 7'(pivot_len)) >> 1);
  assign pivot_f_o = RsqW'(pivot_d_q >> (5'd24 - {pivot_u_o, 1'b0}));

  // Row magnitude sums: register the words, then compress the eight parts
  wword_t row_word_q;
  logic [MacLanes-1:0] row_lanes_q;
  logic row_word_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_word_valid_q <= 1'b0;
      row_sum_valid_o  <= 1'b0;
    end else begin
      row_word_valid_q <= row_valid_i && !clear_i;
      row_sum_valid_o  <= row_word_valid_q && !clear_i;
    end
  end

  logic [RowSumW-1:0] row_sum;

  // Magnitude of a part as its ones' complement plus its sign, summed carry-save
  logic [2*MacLanes-1:0][RowSumW-1:0] part;
  logic [2*MacLanes-1:0] negative;
  logic [2*MacLanes:0][RowSumW-1:0] part_sum;
  logic [2*MacLanes:0][RowSumW-1:0] part_carry;

  always_comb begin
    for (int p = 0; p < 2 * MacLanes; p++) begin
      logic signed [WxW-1:0] value;
      logic [WxW-1:0] flipped;
      value = p[0] ? row_word_q[p/2].im : row_word_q[p/2].re;
      flipped = value[WxW-1] ? ~value : value;
      negative[p] = row_lanes_q[p/2] && value[WxW-1];
      part[p] = row_lanes_q[p/2] ? RowSumW'(flipped) : '0;
    end
  end

  assign part_sum[0]   = '0;
  assign part_carry[0] = '0;

  for (genvar p = 0; p < 2 * MacLanes; p++) begin : gen_part
    assign part_sum[p+1] = part_sum[p] ^ part_carry[p] ^ part[p];
    assign part_carry[p+1] = ((part_sum[p] & part_carry[p]) | (part_sum[p] & part[p]) |
                              (part_carry[p] & part[p])) << 1;
  end

  assign row_sum = part_sum[2*MacLanes] + part_carry[2*MacLanes] + RowSumW'($countones(negative));

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      row_word_q  <= row_word_i;
      row_lanes_q <= row_lanes_i;
    end
    if (row_word_valid_q) begin
      row_sum_o <= row_sum;
    end
  end

  logic unused;

  assign unused = ^exact_im_q[HalfShift-1:0];

  // Lane sums stay below 2^51, which the 56-bit exact sums and the roundings rely on
  logic sums_in_range;

  always_comb begin
    sums_in_range = 1'b1;
    for (int l = 0; l < MacLanes; l++) begin
      sums_in_range &= (sums_i[l].re[AccW-1:FactorSumW-1] ==
                        {(AccW - FactorSumW + 1) {sums_i[l].re[FactorSumW-1]}});
      sums_in_range &= (sums_i[l].im[AccW-1:FactorSumW-1] ==
                        {(AccW - FactorSumW + 1) {sums_i[l].im[FactorSumW-1]}});
    end
  end

  `OYX_ASSERT(SumsInRange, sums_valid_i |-> sums_in_range)
  `OYX_ASSERT(PivotInRange, pivot_valid_o |-> (pivot_f_o >= RsqW'(1 << 22)))

endmodule
