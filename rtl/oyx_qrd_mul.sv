// Two-stage signed multiplier

module oyx_qrd_mul #(
    parameter int unsigned AW = 26,
    parameter int unsigned BW = 26
) (
    input  logic                    clk_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic signed [AW+BW-1:0] p_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;
  localparam int unsigned PW = AW + BW;

  logic signed [AW+LowW:0] low_d;
  logic signed [AW+LowW:0] low_q;
  logic signed [AW+HighW-1:0] high_d;
  logic signed [AW+HighW-1:0] high_q;
  logic signed [PW-1:0] p_d;
  logic signed [PW-1:0] p_q;

  // Form the partial products of the two halves of b
  assign low_d = a_i * $signed({1'b0, b_i[LowW-1:0]});
  assign high_d = a_i * $signed(b_i[BW-1:LowW]);

  // Add the partial products
  assign p_d = (PW'(high_q) <<< LowW) + PW'(low_q);

  always_ff @(posedge clk_i) begin
    low_q  <= low_d;
    high_q <= high_d;
    p_q    <= p_d;
  end

  assign p_o = p_q;

endmodule
