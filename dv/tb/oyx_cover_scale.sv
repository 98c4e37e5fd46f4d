// Cover point inside the scaling stage

module oyx_cover_scale (
    input logic clk_i,
    input logic rst_ni,
    input logic sq_advance,
    input logic sq_noise_q,
    input logic sq_killed_q,
    input logic [oyx_aug_pkg::NoiseVarW-1:0] sq_s2_q
);

  zero_noise :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sq_advance && sq_noise_q && !sq_killed_q && sq_s2_q == '0);

endmodule

bind oyx_aug_scale oyx_cover_scale u_cover_scale (.*);
