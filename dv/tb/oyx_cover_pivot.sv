// Cover points of the pivot normalization

module oyx_cover_pivot (
    input logic clk_i,
    input logic rst_ni,
    input logic shift_lowest,
    input logic singular_pivot,
    input logic norm_above_top
);

  qrd_pivot_shift_lowest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shift_lowest);
  qrd_pivot_singular :
  cover property (@(posedge clk_i) disable iff (!rst_ni) singular_pivot);
  qrd_pivot_norm_above_top :
  cover property (@(posedge clk_i) disable iff (!rst_ni) norm_above_top);

endmodule

// The norm length is clamped at both ends, at 9 bits (shift 17) below and at
// 46 bits (shift -1) above
bind oyx_qrd_chain oyx_cover_pivot u_cover_pivot (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shift_lowest  (start1_q && !capture_singular_o && shift1_q == -ShiftW'(1)),
    .singular_pivot(start1_q && singular1_q),
    .norm_above_top(start1_d && norm_length > BitLengthW'(MaxLength))
);
