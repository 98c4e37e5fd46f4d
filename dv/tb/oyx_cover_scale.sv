// Cover points inside the scaling stage

module oyx_cover_scale
  import oyx_pkg::*;
  import oyx_aug_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       sq_advance,
    input logic                       sq_noise_q,
    input logic                       sq_killed_q,
    input logic       [NoiseVarW-1:0] sq_s2_q,
    input logic                       scale_valid_o,
    input aug_scale_t                 scale_o,
    input logic       [     DimW-1:0] n_q
);

  // Column shifts b_n run from 4 (a full-scale column of 8 rows) to 31
  localparam logic [ColShiftW-1:0] ColShiftLowest = ColShiftW'(4);
  localparam logic [ColShiftW-1:0] ColShiftHighest = ColShiftW'(31);

  logic shift_lowest;
  logic shift_highest;

  always_comb begin
    shift_lowest  = 1'b0;
    shift_highest = 1'b0;
    for (int n = 0; n < MaxN; n++) begin
      if (scale_valid_o && !scale_o.singular && !scale_o.killed && n < int'(n_q)) begin
        shift_lowest |= scale_o.col_shift[n] == ColShiftLowest;
        shift_highest |= scale_o.col_shift[n] == ColShiftHighest;
      end
    end
  end

  zero_noise :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sq_advance && sq_noise_q && !sq_killed_q && sq_s2_q == '0);
  aug_column_shift_lowest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shift_lowest);
  aug_column_shift_highest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shift_highest);

endmodule

bind oyx_aug_scale oyx_cover_scale u_cover_scale (.*);
