// Cross-lane adder tree

module oyx_filt_tree
  import oyx_pkg::*;
  import oyx_qr_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  beat_valid_i,
    input  filt_beat_t            beat_i,
    output logic                  sum_valid_o,
    output logic                  sum_hold_o,
    output logic                  sum_last_o,
    output logic       [DimW-2:0] sum_index_o,
    output cplx_sum_t             sum_o
);

  localparam int unsigned HalfW = ProductW + 2;
  localparam int unsigned Half = MaxN / 2;

  // Add four lanes per half
  logic signed [1:0][HalfW-1:0] half_re_d;
  logic signed [1:0][HalfW-1:0] half_im_d;
  logic signed [1:0][HalfW-1:0] half_re_q;
  logic signed [1:0][HalfW-1:0] half_im_q;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_re_d[h] = '0;
      half_im_d[h] = '0;
      for (int j = 0; j < Half; j++) begin
        half_re_d[h] = half_re_d[h] + HalfW'($signed(beat_i.prod[h*Half+j].re));
        half_im_d[h] = half_im_d[h] + HalfW'($signed(beat_i.prod[h*Half+j].im));
      end
    end
  end

  // Add the halves
  cplx_sum_t sum_d;
  cplx_sum_t sum_q;

  assign sum_d.re = SumW'($signed(half_re_q[0])) + SumW'($signed(half_re_q[1]));
  assign sum_d.im = SumW'($signed(half_im_q[0])) + SumW'($signed(half_im_q[1]));

  always_ff @(posedge clk_i) begin
    half_re_q <= half_re_d;
    half_im_q <= half_im_d;
    sum_q     <= sum_d;
  end

  // Carry the beat flags alongside
  logic [1:0] valid_d;
  logic [1:0] valid_q;
  logic [1:0] hold_q;
  logic [1:0] last_q;
  logic [1:0][DimW-2:0] index_q;

  assign valid_d = clear_i ? 2'b00 : {valid_q[0], beat_valid_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q  <= {hold_q[0], beat_i.hold};
    last_q  <= {last_q[0], beat_i.last};
    index_q <= {index_q[0], beat_i.index};
  end

  assign sum_valid_o = valid_q[1];
  assign sum_hold_o  = hold_q[1];
  assign sum_last_o  = last_q[1];
  assign sum_index_o = index_q[1];
  assign sum_o       = sum_q;

endmodule
