// Cover points of the whitening unit

module oyx_cover_wht
  import oyx_wht_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  floored_prb,
    input logic                  diagonal_prb,
    input logic                  zero_prb,
    input logic                  w_we,
    input logic   [MacLanes-1:0] w_wmask,
    input logic   [  WAddrW-1:0] w_waddr,
    input wword_t                w_wdata,
    input logic                  w_store_full,
    input logic                  row_fifo_full,
    input logic                  fold_vs_factor,
    input logic                  fold_vs_whiten,
    input logic                  factor_vs_whiten
);

  // Written W parts at a limit of the 24-bit range, off the diagonal and on it
  logic wx_sat;
  logic wx_diag_sat;

  always_comb begin
    wx_sat = 1'b0;
    wx_diag_sat = 1'b0;
    for (int l = 0; l < MacLanes; l++) begin
      logic at_limit;
      logic diag;
      at_limit = w_we && w_wmask[l] &&
          ((w_wdata[l].re == {1'b0, {(WxW - 1) {1'b1}}}) || (w_wdata[l].re == {1'b1, {(WxW - 1) {1'b0}}}) ||
           (w_wdata[l].im == {1'b0, {(WxW - 1) {1'b1}}}) || (w_wdata[l].im == {1'b1, {(WxW - 1) {1'b0}}}));
      diag = ({w_waddr[0], 2'(l)} == w_waddr[3:1]);
      wx_sat = wx_sat || (at_limit && !diag);
      wx_diag_sat = wx_diag_sat || (at_limit && diag);
    end
  end

  wht_floored_prb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) floored_prb);
  wht_diagonal_prb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) diagonal_prb);
  wht_zero_prb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zero_prb);
  wht_wx_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wx_sat);
  wht_wx_diag_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wx_diag_sat);
  wht_w_store_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_store_full);
  wht_row_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_fifo_full);
  wht_fold_vs_factor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fold_vs_factor);
  wht_fold_vs_whiten :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fold_vs_whiten);
  wht_factor_vs_whiten :
  cover property (@(posedge clk_i) disable iff (!rst_ni) factor_vs_whiten);

endmodule

module oyx_cover_wht_fold (
    input logic clk_i,
    input logic rst_ni,
    input logic mant_sat,
    input logic exp_sat_high,
    input logic exp_sat_low
);

  wht_fold_mant_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mant_sat);
  wht_fold_exp_sat_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) exp_sat_high);
  wht_fold_exp_sat_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) exp_sat_low);

endmodule

// Saturated W words are read at the W store write port, where a part at either
// limit of the 24-bit range is only reached by saturation. The diagonal word of
// row i sits in lane i of its group.
bind oyx_wht oyx_cover_wht u_cover_wht (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .floored_prb(stat_valid_o && stat_o.floored),
    .diagonal_prb(stat_valid_o && stat_o.diag),
    .zero_prb(stat_valid_o && (done_factor.mode == oyx_wht_pkg::MODE_ZERO)),
    .w_we(w_we),
    .w_wmask(w_wmask),
    .w_waddr(w_waddr),
    .w_wdata(w_wdata),
    .w_store_full(&wready_q),
    .row_fifo_full(32'(fold_level) == 2 * oyx_pkg::MaxN),
    .fold_vs_factor(mac_req_valid[oyx_wht_pkg::ClientFold] &&
                    mac_req_valid[oyx_wht_pkg::ClientFactor]),
    .fold_vs_whiten(mac_req_valid[oyx_wht_pkg::ClientFold] &&
                    mac_req_valid[oyx_wht_pkg::ClientWhiten]),
    .factor_vs_whiten(mac_req_valid[oyx_wht_pkg::ClientFactor] &&
                      mac_req_valid[oyx_wht_pkg::ClientWhiten])
);

bind oyx_wht_fold oyx_cover_wht_fold u_cover_wht_fold (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mant_sat(|part_sat),
    .exp_sat_high(round_valid_q && round_last && !zero_q && (exp_sum > ExpSumW'(ExpMax))),
    .exp_sat_low(round_valid_q && round_last && !zero_q && (exp_sum < ExpSumW'(ExpMin)))
);
