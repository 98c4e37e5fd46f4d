// QR pivot normalization and reciprocal square root

`include "oyx_assert.svh"

module oyx_qrd_chain
  import oyx_pkg::*;
  import oyx_qr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    // End of pass 1 and the lane accumulators
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the end of pass 1 is of interest here
    input  lane_ctl_t                            ctl7_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [  MaxN-1:0][AccumW-1:0] accum_re_i,
    // Contexts
    input  logic        [NumCtx-1:0]             start_i,
    input  slot_t       [NumCtx-1:0]             slot_i,
    // Projection capture in the lanes
    output logic                                 capture_valid_o,
    output logic        [  CtxW-1:0]             capture_ctx_o,
    output logic        [ LaneW-1:0]             capture_pivot_o,
    output logic        [ShiftW-1:0]             capture_shift_o,
    output logic                                 capture_singular_o,
    // Reciprocal unit
    output logic                                 rsq_req_valid_o,
    output rsq_req_t                             rsq_req_o,
    input  logic                                 rsq_req_ready_i,
    input  logic                                 rsq_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The response slot is not needed, the tag names the context
    input  rsq_rsp_t                             rsq_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pivot results
    output logic                                 y_valid_o,
    output logic        [  CtxW-1:0]             y_ctx_o,
    output logic        [ LaneW-1:0]             y_pivot_o,
    output logic        [  RsqW-1:0]             y_o,
    output logic        [NumCtx-1:0]             coef_ready_o,
    output logic        [NumCtx-1:0]             y2_valid_o,
    output logic        [NumCtx-1:0][   Y2W-1:0] y2_o,
    output logic signed [NumCtx-1:0][ShiftW-1:0] shift_o,
    output logic        [NumCtx-1:0]             singular_o
);

  localparam int unsigned MinLength = SingularBits + 1;
  localparam int unsigned MaxLength = NormTopBit + 2;
  localparam int signed FloorExp = 20;
  localparam int unsigned Y2Shift = 22;
  localparam logic [RsqInputW-1:0] SafeInput = RsqInputW'(1) << (RsqInputW - 2);

  // Find the even shift of the pivot norm
  logic [AccumW-1:0] norm;
  logic [BitLengthW-1:0] norm_length;
  logic [BitLengthW-1:0] clamped_length;
  logic norm_singular;
  logic start1_d;
  logic start1_q;
  logic [CtxW-1:0] ctx1_q;
  logic [LaneW-1:0] pivot1_q;
  logic [AccumW-1:0] norm1_q;
  logic signed [ShiftW-1:0] shift1_d;
  logic signed [ShiftW-1:0] shift1_q;
  logic [ShiftW-1:0] capture_shift1_q;
  logic singular1_q;

  assign norm = accum_re_i[ctl7_i.pivot];
  assign norm_length = bit_length(norm);
  assign norm_singular = norm_length < BitLengthW'(MinLength);

  always_comb begin
    clamped_length = norm_length;
    if (norm_length < BitLengthW'(MinLength)) begin
      clamped_length = BitLengthW'(MinLength);
    end else if (norm_length > BitLengthW'(MaxLength)) begin
      clamped_length = BitLengthW'(MaxLength);
    end
  end

  assign shift1_d = ShiftW'((int'(NormTopBit) - int'(clamped_length)) >>> 1);
  assign start1_d = (ctl7_i.op == LANE_P1) && ctl7_i.last && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start1_q <= 1'b0;
    end else begin
      start1_q <= start1_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx1_q      <= ctl7_i.ctx;
    pivot1_q    <= ctl7_i.pivot;
    norm1_q     <= norm;
    shift1_q    <= shift1_d;
    singular1_q <= norm_singular;
  end

  // Register the capture shift, because it fans out to every lane
  always_ff @(posedge clk_i) begin
    capture_shift1_q <= ShiftW'(int'(AFrac) - int'(shift1_d));
  end

  // Scale the norm into the reciprocal square root input
  logic signed [ShiftW:0] scale_exp;
  logic [AccumW-1:0] scaled;
  logic [RsqInputW-1:0] rsq_input;

  assign scale_exp = (ShiftW + 1)'(2 * int'(shift1_q) - FloorExp);
  assign scaled = (scale_exp >= 0) ? (norm1_q << scale_exp) : (norm1_q >> (-scale_exp));
  assign rsq_input = singular1_q ? SafeInput : RsqInputW'(scaled);

  // Context state
  logic signed [NumCtx-1:0][ShiftW-1:0] shift_d;
  logic signed [NumCtx-1:0][ShiftW-1:0] shift_q;
  logic [NumCtx-1:0][LaneW-1:0] pivot_d;
  logic [NumCtx-1:0][LaneW-1:0] pivot_q;
  logic [NumCtx-1:0] singular_d;
  logic [NumCtx-1:0] singular_q;

  always_comb begin
    shift_d    = shift_q;
    pivot_d    = pivot_q;
    singular_d = singular_q & ~start_i;
    if (start1_q) begin
      shift_d[ctx1_q]    = shift1_q;
      pivot_d[ctx1_q]    = pivot1_q;
      singular_d[ctx1_q] = singular_q[ctx1_q] || singular1_q;
    end
    if (clear_i) begin
      singular_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      singular_q <= '0;
    end else begin
      singular_q <= singular_d;
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= shift_d;
    pivot_q <= pivot_d;
  end

  assign shift_o            = shift_q;
  assign singular_o         = singular_q;

  // Capture the projections in the lanes
  assign capture_valid_o    = start1_q;
  assign capture_ctx_o      = ctx1_q;
  assign capture_pivot_o    = pivot1_q;
  assign capture_shift_o    = capture_shift1_q;
  assign capture_singular_o = singular1_q || singular_q[ctx1_q];

  // Request the reciprocal square root
  logic req_valid_d;
  logic req_valid_q;
  rsq_req_t req_d;
  rsq_req_t req_q;

  always_comb begin
    req_valid_d = req_valid_q && !rsq_req_ready_i;
    req_d       = req_q;
    if (start1_q) begin
      req_valid_d = 1'b1;
      req_d.op    = RSQ_OP_RSQRT;
      req_d.slot  = slot_i[ctx1_q];
      req_d.tag   = RsqTagW'(ctx1_q);
      req_d.x     = rsq_input;
    end
    if (clear_i) begin
      req_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      req_q       <= req_d;
    end
  end

  assign rsq_req_valid_o = req_valid_q;
  assign rsq_req_o       = req_q;

  // Take the response
  logic rsp_mine;
  logic rsp_valid_d;
  logic rsp_valid_q;
  logic [CtxW-1:0] rsp_ctx_q;
  logic [RsqW-1:0] rsp_y_q;

  assign rsp_mine    = rsq_rsp_valid_i && (rsq_rsp_i.client == 2'(RsqClientQrd));
  assign rsp_valid_d = rsp_mine && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_ctx_q <= CtxW'(rsq_rsp_i.tag);
    rsp_y_q   <= rsq_rsp_i.y;
  end

  assign y_valid_o    = rsp_valid_q;
  assign y_ctx_o      = rsp_ctx_q;
  assign y_pivot_o    = pivot_q[rsp_ctx_q];
  assign y_o          = rsp_y_q;

  // The coefficient pass may issue now, because its operand stage comes
  // two cycles after the issue, exactly when the rounded square lands.
  assign coef_ready_o = rsp_valid_q ? (NumCtx'(1) << rsp_ctx_q) : '0;

  // Square the reciprocal square root
  logic signed [2*(RsqW+1)-1:0] square;
  logic [1:0] square_valid_d;
  logic [1:0] square_valid_q;
  logic [1:0][CtxW-1:0] square_ctx_q;
  logic [Y2W-1:0] y2_value;
  logic [NumCtx-1:0][Y2W-1:0] y2_d;
  logic [NumCtx-1:0][Y2W-1:0] y2_q;
  logic [NumCtx-1:0] y2_valid_d;
  logic [NumCtx-1:0] y2_valid_q;

  oyx_qrd_mul #(
      .AW(RsqW + 1),
      .BW(RsqW + 1)
  ) u_square (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, rsp_y_q})),
      .b_i  ($signed({1'b0, rsp_y_q})),
      .p_o  (square)
  );

  assign y2_value = Y2W'((square + (2 * (RsqW + 1))'(1 << (Y2Shift - 1))) >>> Y2Shift);
  assign square_valid_d = clear_i ? 2'b00 : {square_valid_q[0], rsp_valid_q};

  always_comb begin
    y2_d       = y2_q;
    y2_valid_d = y2_valid_q;
    if (start1_q) begin
      y2_valid_d[ctx1_q] = 1'b0;
    end
    if (square_valid_q[1]) begin
      y2_d[square_ctx_q[1]]       = y2_value;
      y2_valid_d[square_ctx_q[1]] = 1'b1;
    end
    if (clear_i) begin
      y2_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= '0;
      y2_valid_q     <= '0;
    end else begin
      square_valid_q <= square_valid_d;
      y2_valid_q     <= y2_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    square_ctx_q <= {square_ctx_q[0], rsp_ctx_q};
    y2_q         <= y2_d;
  end

  assign y2_o       = y2_q;
  assign y2_valid_o = y2_valid_q;

  // Outstanding requests, one per context
  logic [NumCtx-1:0] outstanding_d;
  logic [NumCtx-1:0] outstanding_q;

  always_comb begin
    outstanding_d = outstanding_q;
    if (rsp_mine) begin
      outstanding_d[CtxW'(rsq_rsp_i.tag)] = 1'b0;
    end
    if (req_valid_q && rsq_req_ready_i) begin
      outstanding_d[CtxW'(req_q.tag)] = 1'b1;
    end
    if (clear_i) begin
      outstanding_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  `OYX_ASSERT(
      ResponseOutstanding,
      rsp_mine |-> (rsq_rsp_i.tag < RsqTagW'(NumCtx) && outstanding_q[CtxW'(rsq_rsp_i.tag)]))
  `OYX_ASSERT(OneRequestPerContext,
              (req_valid_q && rsq_req_ready_i) |-> !outstanding_q[CtxW'(req_q.tag)])
  `OYX_ASSERT(RequestNotOverrun, start1_q |-> !(req_valid_q && !rsq_req_ready_i))
  `OYX_ASSERT(RequestHeld,
              (req_valid_q && !rsq_req_ready_i && !clear_i) |=> (req_valid_q && $stable(req_q)))
  `OYX_ASSERT(
      NormInScalingRange,
      (start1_q && !singular1_q) |-> (scaled >= AccumW'(SafeInput) && scaled < (AccumW'(1) << RsqInputW)))
  `OYX_ASSERT(NormBelowTop,
              (start1_d && !norm_singular) |-> (norm_length <= BitLengthW'(MaxLength)))
  `OYX_ASSERT(DiagonalPositive, (rsp_valid_q && !singular_q[rsp_ctx_q]) |-> (rsp_y_q != '0))
  `OYX_ASSERT(
      SquareFits,
      (square_valid_q[1] && !singular_q[square_ctx_q[1]]) |-> ((square + (2 * (RsqW + 1))'(1 << (Y2Shift - 1))) >>> Y2Shift) < (2 * (RsqW + 1))'(1 << Y2W))

endmodule
