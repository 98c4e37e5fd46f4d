// Equalizer multiply-accumulate datapath

`include "oyx_assert.svh"

module oyx_eq_mac
  import oyx_pkg::*;
#(
    parameter int unsigned ShiftW = 6
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cplx16_t [2*MaxM-1:0]             coef_i,
    input  beat_t                            beat_i,
    input  logic    [       2:0]             offset_i,
    input  logic    [  MaxM-1:0]             ant_mask_i,
    input  logic    [       1:0][ShiftW-1:0] shift_i,
    output cplx16_t [       1:0]             x_o
);

  localparam int unsigned Layers = 2;
  localparam int unsigned ProdW = 2 * GW;
  localparam int unsigned TermW = ProdW + 1;
  localparam int unsigned PairW = TermW + 1;
  localparam int unsigned AccW = PairW + 2;
  localparam int unsigned WideW = AccW + 16;
  localparam int unsigned RoundW = XW + 2;
  localparam int unsigned MaxShift = WideW;
  localparam int signed RoundMax = 2 ** (RoundW - 1) - 1;
  localparam int signed RoundMin = -(2 ** (RoundW - 1));
  localparam int signed XMax = 2 ** (XW - 1) - 1;
  localparam int signed XMin = -(2 ** (XW - 1));

  // Stage A: registered RAM outputs and a one-hot sample select per antenna
  cplx16_t     [2*MaxM-1:0]             coef_q;
  beat_t                                beat_q;
  logic        [  MaxM-1:0][  MaxM-1:0] select_d;
  logic        [  MaxM-1:0][  MaxM-1:0] select_q;
  logic        [       1:0][ShiftW-1:0] shift_a_q;

  // Stage B: partial products
  logic signed [ ProdW-1:0]             rr_d       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             ii_d       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             ri_d       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             ir_d       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             rr_q       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             ii_q       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             ri_q       [Layers] [  MaxM];
  logic signed [ ProdW-1:0]             ir_q       [Layers] [  MaxM];
  logic        [       1:0][ShiftW-1:0] shift_b_q;

  // Stage C: antenna pair sums
  logic signed [ PairW-1:0]             pair_re_d  [Layers] [MaxM/2];
  logic signed [ PairW-1:0]             pair_im_d  [Layers] [MaxM/2];
  logic signed [ PairW-1:0]             pair_re_q  [Layers] [MaxM/2];
  logic signed [ PairW-1:0]             pair_im_q  [Layers] [MaxM/2];
  logic        [       1:0][ShiftW-1:0] shift_c_q;

  // Stage D: full sums
  logic signed [  AccW-1:0]             acc_re_d   [Layers];
  logic signed [  AccW-1:0]             acc_im_d   [Layers];
  logic signed [  AccW-1:0]             acc_re_q   [Layers];
  logic signed [  AccW-1:0]             acc_im_q   [Layers];
  logic        [       1:0][ShiftW-1:0] shift_d_q;

  // Stage E: scaled sums with one rounding bit
  logic signed [RoundW-1:0]             scaled_re_d[Layers];
  logic signed [RoundW-1:0]             scaled_im_d[Layers];
  logic signed [RoundW-1:0]             scaled_re_q[Layers];
  logic signed [RoundW-1:0]             scaled_im_q[Layers];

  cplx16_t     [  MaxM-1:0]             sample;
  cplx16_t     [  MaxM-1:0]             y;

  function automatic logic signed [RoundW-1:0] scale(logic signed [AccW-1:0] acc,
                                                     logic [ShiftW-1:0] shift);
    logic signed [WideW-1:0] wide;
    wide = $signed({acc, 16'd0}) >>> shift;
    if (wide > WideW'(RoundMax)) begin
      return RoundW'(RoundMax);
    end
    if (wide < WideW'(RoundMin)) begin
      return RoundW'(RoundMin);
    end
    return wide[RoundW-1:0];
  endfunction

  function automatic logic signed [XW-1:0] round_sat(logic signed [RoundW-1:0] value);
    logic signed [RoundW:0] half;
    half = ((RoundW + 1)'(value) + (RoundW + 1)'(1)) >>> 1;
    if (half > (RoundW + 1)'(XMax)) begin
      return XW'(XMax);
    end
    if (half < (RoundW + 1)'(XMin)) begin
      return XW'(XMin);
    end
    return half[XW-1:0];
  endfunction

  // Decode the sample of each antenna, none beyond M
  always_comb begin
    for (int m = 0; m < MaxM; m++) begin
      for (int i = 0; i < MaxM; i++) begin
        select_d[m][i] = ant_mask_i[m] && (3'(offset_i + 3'(m)) == 3'(i));
      end
    end
  end

  // Capture the RAM outputs
  always_ff @(posedge clk_i) begin
    coef_q    <= coef_i;
    beat_q    <= beat_i;
    select_q  <= select_d;
    shift_a_q <= shift_i;
  end

  // Select the samples of one RE
  assign sample = beat_q;

  always_comb begin
    for (int m = 0; m < MaxM; m++) begin
      y[m] = '0;
      for (int i = 0; i < MaxM; i++) begin
        y[m] = y[m] | (select_q[m][i] ? sample[i] : '0);
      end
    end
  end

  // Multiply
  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      for (int m = 0; m < MaxM; m++) begin
        rr_d[l][m] = coef_q[l*MaxM+m].re * y[m].re;
        ii_d[l][m] = coef_q[l*MaxM+m].im * y[m].im;
        ri_d[l][m] = coef_q[l*MaxM+m].re * y[m].im;
        ir_d[l][m] = coef_q[l*MaxM+m].im * y[m].re;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rr_q      <= rr_d;
    ii_q      <= ii_d;
    ri_q      <= ri_d;
    ir_q      <= ir_d;
    shift_b_q <= shift_a_q;
  end

  // Combine the complex products and add antenna pairs
  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      for (int k = 0; k < MaxM / 2; k++) begin
        pair_re_d[l][k] = PairW'(TermW'(rr_q[l][2*k]) - TermW'(ii_q[l][2*k]))
                        + PairW'(TermW'(rr_q[l][2*k+1]) - TermW'(ii_q[l][2*k+1]));
        pair_im_d[l][k] = PairW'(TermW'(ri_q[l][2*k]) + TermW'(ir_q[l][2*k]))
                        + PairW'(TermW'(ri_q[l][2*k+1]) + TermW'(ir_q[l][2*k+1]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_re_q <= pair_re_d;
    pair_im_q <= pair_im_d;
    shift_c_q <= shift_b_q;
  end

  // Finish the sums
  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      acc_re_d[l] = (AccW'(pair_re_q[l][0]) + AccW'(pair_re_q[l][1]))
                  + (AccW'(pair_re_q[l][2]) + AccW'(pair_re_q[l][3]));
      acc_im_d[l] = (AccW'(pair_im_q[l][0]) + AccW'(pair_im_q[l][1]))
                  + (AccW'(pair_im_q[l][2]) + AccW'(pair_im_q[l][3]));
    end
  end

  always_ff @(posedge clk_i) begin
    acc_re_q  <= acc_re_d;
    acc_im_q  <= acc_im_d;
    shift_d_q <= shift_c_q;
  end

  // Apply the row exponent
  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      scaled_re_d[l] = scale(acc_re_q[l], shift_d_q[l]);
      scaled_im_d[l] = scale(acc_im_q[l], shift_d_q[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_re_q <= scaled_re_d;
    scaled_im_q <= scaled_im_d;
  end

  // Round and saturate
  always_comb begin
    for (int l = 0; l < Layers; l++) begin
      x_o[l].re = round_sat(scaled_re_q[l]);
      x_o[l].im = round_sat(scaled_im_q[l]);
    end
  end

  `OYX_ASSERT(ShiftInRange, (32'(shift_i[0]) <= MaxShift) && (32'(shift_i[1]) <= MaxShift))

endmodule
