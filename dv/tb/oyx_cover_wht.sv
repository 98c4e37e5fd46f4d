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
    input logic                  row_fifo_full,
    input logic                  fold_vs_factor,
    input logic                  fold_vs_whiten,
    input logic                  factor_vs_whiten
);

  // Written W parts at a limit of the 24-bit range, off the diagonal
  logic wx_sat;

  always_comb begin
    wx_sat = 1'b0;
    for (int l = 0; l < MacLanes; l++) begin
      logic at_limit;
      logic diag;
      at_limit = w_we && w_wmask[l] &&
          ((w_wdata[l].re == {1'b0, {(WxW - 1) {1'b1}}}) || (w_wdata[l].re == {1'b1, {(WxW - 1) {1'b0}}}) ||
           (w_wdata[l].im == {1'b0, {(WxW - 1) {1'b1}}}) || (w_wdata[l].im == {1'b1, {(WxW - 1) {1'b0}}}));
      diag = ({w_waddr[0], 2'(l)} == w_waddr[3:1]);
      wx_sat = wx_sat || (at_limit && !diag);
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

module oyx_cover_wht_factor
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       p_write,
    input logic        [         3:0] exact_shift,
    input logic signed [        55:0] exact_re,
    input logic signed [        55:0] exact_im,
    input logic                       l_write,
    input logic        [MacLanes-1:0] l_lanes,
    input logic                       s_write,
    input logic                       t_write,
    input logic        [MacLanes-1:0] st_lanes,
    input logic        [         3:0] lane_shift,
    input logic                       lane_invert,
    input acc_t        [MacLanes-1:0] sums,
    input logic                       diag_write,
    input logic        [      RsqW:0] diag_rounded
);

  localparam int unsigned KeptW = 56 - HalfShift;

  // Mirror the clamp decision of the factor roundings: bits above the 25-bit
  // kept value that differ from its sign, or a kept value of 2^24 - 1
  function automatic logic clamps(logic signed [KeptW-1:0] value, logic [3:0] extra);
    logic signed [KeptW-1:0] kept;
    kept = value >>> extra;
    return (kept[KeptW-1:WxW] != {(KeptW - WxW) {kept[WxW]}}) ||
        (kept[WxW:0] == {1'b0, {WxW{1'b1}}});
  endfunction

  logic p_sat;
  logic [MacLanes-1:0] lane_sat;
  logic l_sat;
  logic s_sat;
  logic t_sat;

  // Flag the lanes whose rounding clamps, real or imaginary part
  always_comb begin
    p_sat = p_write && (clamps(exact_re[55:HalfShift], exact_shift) ||
                        clamps(exact_im[55:HalfShift], exact_shift));
    for (int l = 0; l < MacLanes; l++) begin
      logic [KeptW-1:0] re;
      logic [KeptW-1:0] im;
      re = sums[l].re[55:HalfShift];
      im = sums[l].im[55:HalfShift];
      lane_sat[l] = lane_invert ? (clamps(~re, lane_shift) || clamps(~im, lane_shift)) :
          (clamps(re, lane_shift) || clamps(im, lane_shift));
    end
    l_sat = l_write && |(lane_sat & l_lanes);
    s_sat = s_write && |(lane_sat & st_lanes);
    t_sat = t_write && |(lane_sat & st_lanes);
  end

  wht_factor_p_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_sat);
  wht_factor_l_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l_sat);
  wht_factor_s_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s_sat);
  wht_factor_wx_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) t_sat);
  wht_wx_diag_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  diag_write && (diag_rounded > (RsqW + 1)'((1 << (WxW - 1)) - 1)));

endmodule

// Saturated W words are read at the W store write port, where a part at either
// limit of the 24-bit range is only reached by saturation. The diagonal word of
// row i sits in lane i of its group and is left out.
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
    .mant_sat(mant_sat),
    .exp_sat_high(exp_sat_high),
    .exp_sat_low(exp_sat_low)
);

// Each clamp of the factor is read where its rounding is used: P on the L
// store write, L on its lane write, S and -T on the W store write of their
// lanes, and the diagonal word on its W store write.
bind oyx_wht_factor oyx_cover_wht_factor u_cover_wht_factor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .p_write     (u_seq.p_write),
    .exact_shift (4'd11 - u_cur_q),
    .exact_re    (u_sums.exact_re_q),
    .exact_im    (u_sums.exact_im_q),
    .l_write     (u_seq.l_write),
    .l_lanes     (u_seq.rsp_tag.lanes),
    .s_write     (u_seq.s_write),
    .t_write     (u_seq.t_write),
    .st_lanes    (w_wmask_o),
    .lane_shift  (u_sums.lane_shift_i),
    .lane_invert (u_sums.lane_invert_i),
    .sums        (u_sums.sums_i),
    .diag_write  (diag_write && (write_row[2] == write_group)),
    .diag_rounded(diag_rounded)
);

// Every W slot held by a PRB, so the next IRC pair waits for one
module oyx_cover_wslot
  import oyx_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumWSlots-1:0] free
);

  wht_w_store_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free == '0);

endmodule

bind oyx_job_wslot oyx_cover_wslot u_cover_wslot (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .free  (free_q)
);
