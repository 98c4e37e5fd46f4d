// Cover points of the per-layer values

module oyx_cover_filt (
    input logic clk_i,
    input logic rst_ni,
    input logic dead_layer,
    input logic mse_floor,
    input logic zero_row,
    input logic sinr_clamp_high,
    input logic sinr_clamp_low
);

  filt_dead_layer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dead_layer);
  filt_mse_floor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mse_floor);
  filt_zero_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zero_row);
  filt_sinr_clamp_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sinr_clamp_high);
  filt_sinr_clamp_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sinr_clamp_low);

endmodule

// The SINR terms are read in the cycle that sinr8 is formed from sinr_wide_q,
// on the first response of a layer that is not dead
bind oyx_filt oyx_cover_filt u_cover_filt (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dead_layer(mse_valid_q && mse_dead_q && !slot_q[mse_slot_q].info.singular),
    .mse_floor(mse_valid_q && !mse_dead_q && mse_q == '0),
    .zero_row(largest_valid_q && largest_q == '0 && !slot_q[largest_slot_q].dead),
    .sinr_clamp_high(pre_valid_q && !pre_second_q && !slot_q[pre_slot_q].dead &&
                     sinr_wide_q >= WideSinrW'(SinrBias) + (WideSinrW'(1) << SinrW)),
    .sinr_clamp_low(pre_valid_q && !pre_second_q && !slot_q[pre_slot_q].dead &&
                    sinr_wide_q < WideSinrW'(SinrBias))
);
