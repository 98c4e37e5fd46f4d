// Cover points of the filter interpolation stage

module oyx_cover_interp (
    input logic clk_i,
    input logic rst_ni,
    input logic weight_zero,
    input logic weight_one,
    input logic weight_mix,
    input logic align_wide,
    input logic dead_one_task,
    input logic late_fill,
    input logic both_buffers
);

  interp_weight_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) weight_zero);
  interp_weight_one :
  cover property (@(posedge clk_i) disable iff (!rst_ni) weight_one);
  interp_weight_mix :
  cover property (@(posedge clk_i) disable iff (!rst_ni) weight_mix);
  interp_align_wide :
  cover property (@(posedge clk_i) disable iff (!rst_ni) align_wide);
  interp_dead_one_task :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dead_one_task);
  interp_late_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_fill);
  interp_both_buffers :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_buffers);

endmodule

// The weight classes are sampled at the first read of each symbol of an
// INTERP job, the alignment and dead rows in the first lane stage of mixed rows
bind oyx_eq oyx_cover_interp u_cover_interp (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .weight_zero(u_interp.fetch_go && u_interp.interp_q && u_interp.st_lpair_q == '0 &&
                 u_interp.share == '0),
    .weight_one(u_interp.fetch_go && u_interp.interp_q && u_interp.st_lpair_q == '0 &&
                32'(u_interp.share) == oyx_pkg::InterpOne),
    .weight_mix(u_interp.fetch_go && u_interp.fill_mix && u_interp.st_lpair_q == '0),
    .align_wide(u_interp.op_valid_q[0] && u_interp.lane_setup.mix &&
                (32'(u_interp.lane_setup.shift[0]) >= 16 ||
                 32'(u_interp.lane_setup.shift[1]) >= 16)),
    .dead_one_task(u_interp.op_valid_q[0] && u_interp.op_q[0].share != '0 &&
                   u_interp.lane_setup.zero && u_interp.op_q[0].row_first &&
                   (fbuf_info_i[u_interp.hold_bank_q][0][{u_interp.op_q[0].lpair, u_interp.op_q[0].row}].dead
                    != fbuf_info_i[u_interp.hold_bank_q][1][{u_interp.op_q[0].lpair, u_interp.op_q[0].row}].dead)),
    .late_fill(active_q && mac_item && beat_ready && !sym_ready),
    .both_buffers(u_interp.write && u_interp.full_q[!u_interp.done_op.buffer])
);
