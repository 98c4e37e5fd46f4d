// Radix-4 Booth multiplier

module oyx_wht_mul #(
    parameter int unsigned AW = 25,
    parameter int unsigned BW = 17
) (
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic signed [AW+BW-1:0] p_o
);

  localparam int unsigned PW = AW + BW;
  localparam int unsigned Digits = (BW + 1) / 2;
  localparam int unsigned RowW = AW + 1;

  // Each row stands for its signed value plus 2^AW, with its sign bit inverted, so no
  // row needs sign extension. This constant takes the added powers back out.
  function automatic logic [PW-1:0] row_offsets();
    logic [PW-1:0] offsets;
    offsets = '0;
    for (int j = 0; j < Digits; j++) begin
      offsets = offsets - (PW'(1) << (AW + 2 * j));
    end
    return offsets;
  endfunction

  localparam logic [PW-1:0] RowOffsets = row_offsets();

  // Extend b by its sign to whole digits and append the zero below bit 0
  logic [2*Digits:0] b_ext;

  assign b_ext = {{(2 * Digits - BW) {b_i[BW-1]}}, b_i, 1'b0};

  // Select 0, a or 2a per digit, invert for a negative digit, and sum the rows
  always_comb begin
    logic [PW-1:0] sum;
    sum = RowOffsets;
    for (int j = 0; j < Digits; j++) begin
      logic negative;
      logic single;
      logic double;
      logic [RowW-1:0] magnitude;
      logic [RowW-1:0] row;
      negative = b_ext[2*j+2];
      single = b_ext[2*j+1] ^ b_ext[2*j];
      double = (b_ext[2*j+2] & ~b_ext[2*j+1] & ~b_ext[2*j]) |
          (~b_ext[2*j+2] & b_ext[2*j+1] & b_ext[2*j]);
      if (single) begin
        magnitude = {a_i[AW-1], a_i};
      end else if (double) begin
        magnitude = {a_i, 1'b0};
      end else begin
        magnitude = '0;
      end
      row = negative ? ~magnitude : magnitude;
      row[RowW-1] = ~row[RowW-1];
      sum = sum + (PW'(row) << (2 * j)) + (PW'(negative) << (2 * j));
    end
    p_o = sum;
  end

endmodule
