// Interpolation mixing lane

module oyx_eq_interp_lane
  import oyx_pkg::*;
#(
    // Round filter entries by adding half of the 7 bits they drop. Weights
    // keep the whole sum.
    parameter bit Round = 1'b1
) (
    input  logic                                              clk_i,
    input  logic        [              1:0][ InterpLaneW-1:0] value_i,
    input  logic        [              1:0][InterpAlignW-1:0] shift_i,
    input  logic                                              sel_i,
    input  logic                                              mix_i,
    input  logic                                              zero_i,
    // Share of occasion 1, given one cycle after the values
    input  logic        [InterpWeightW-2:0]                   weight_i,
    output logic signed [   InterpSumW-1:0]                   sum_o
);

  localparam int unsigned ProdW = InterpLaneW + InterpWeightW;
  localparam int unsigned OneW = $clog2(InterpOne);
  localparam logic signed [InterpSumW-1:0] Half = Round ? InterpSumW'(InterpOne / 2) : '0;

  logic                           swap;
  logic        [ InterpLaneW-1:0] to_shift;
  logic        [InterpAlignW-1:0] amount;
  logic signed [ InterpLaneW-1:0] shifted;
  logic signed [ InterpLaneW-1:0] aligned  [2];
  logic signed [ InterpLaneW-1:0] base_d;
  logic signed [ InterpLaneW-1:0] diff_d;
  logic signed [ InterpLaneW-1:0] base_q;
  logic signed [ InterpLaneW-1:0] diff_q;
  logic signed [ InterpLaneW-1:0] base2_q;
  logic signed [       ProdW-1:0] prod_q;
  logic signed [  InterpSumW-1:0] sum_q;

  // Form rnd(v, k) as a shift by k - 1 and a halving with carry. Shifts stop
  // at 17, past which every 17-bit value rounds to zero.
  function automatic logic signed [InterpLaneW-1:0] align(logic signed [InterpLaneW-1:0] value,
                                                          logic [InterpAlignW-1:0] shift);
    logic signed [InterpLaneW:0] part;
    if (shift == '0) begin
      return value;
    end
    part = (InterpLaneW + 1)'(value >>> (shift - 1'b1)) + (InterpLaneW + 1)'(1);
    return InterpLaneW'(part >>> 1);
  endfunction

  // Align the row with the lower exponent and form the difference. At most one
  // of the two shifts is not zero, so one shifter serves both rows.
  assign swap     = (shift_i[0] != '0);
  assign to_shift = swap ? value_i[0] : value_i[1];
  assign amount   = swap ? shift_i[0] : shift_i[1];
  assign shifted  = align($signed(to_shift), amount);

  always_comb begin
    aligned[0] = swap ? shifted : $signed(value_i[0]);
    aligned[1] = swap ? $signed(value_i[1]) : shifted;
    base_d     = sel_i ? aligned[1] : aligned[0];
    diff_d     = mix_i ? (aligned[1] - aligned[0]) : '0;
    if (zero_i) begin
      base_d = '0;
      diff_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    base_q <= base_d;
    diff_q <= diff_d;
  end

  // Multiply the difference by the share of occasion 1
  always_ff @(posedge clk_i) begin
    prod_q  <= ProdW'(diff_q * $signed({1'b0, weight_i}));
    base2_q <= base_q;
  end

  // Add the scaled base row
  always_ff @(posedge clk_i) begin
    sum_q <= (InterpSumW'(base2_q) <<< OneW) + InterpSumW'(prod_q) + Half;
  end

  assign sum_o = sum_q;

endmodule
