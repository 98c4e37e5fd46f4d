// Reciprocal and reciprocal square root unit

`include "oyx_assert.svh"

module oyx_rsqrt
  import oyx_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic     [RsqClients-1:0] req_valid_i,
    input  rsq_req_t [RsqClients-1:0] req_i,
    output logic     [RsqClients-1:0] req_ready_o,
    output logic                      rsp_valid_o,
    output rsq_rsp_t                  rsp_o
);

  // Answer exactly 14 cycles after the grant: one request stage, one seed
  // stage and six stages for each of the two Newton steps.
  localparam int unsigned Latency = 14;
  localparam int unsigned Steps = 2;
  localparam int unsigned ClientW = 2;
  localparam int unsigned IndexW = 7;
  localparam int unsigned QW = RsqW + 1;
  localparam int unsigned LowW = 12;
  localparam int unsigned QLowW = 13;
  localparam int unsigned PartW = RsqW + QLowW;
  localparam int unsigned SumW = RsqW + QW;
  localparam int unsigned QShift = 22;
  localparam int unsigned PShift = 24;
  localparam int unsigned RsqrtYShift = 23;
  localparam int unsigned RecipYShift = 22;
  localparam logic [RsqW-1:0] RsqrtNewtonConst = RsqW'(3 << 22);
  localparam logic [RsqW-1:0] RecipNewtonConst = RsqW'(1 << 23);

  typedef struct packed {
    rsq_op_e            op;
    logic [ClientW-1:0] client;
    slot_t              slot;
    logic [RsqTagW-1:0] tag;
    logic [RsqW-1:0]    x;
  } meta_t;

  // Fixed priority grant, qrd first
  logic  [RsqClients-1:0] grant;
  meta_t                  in_meta_d;

  always_comb begin
    logic blocked;
    blocked = clear_i;
    for (int c = 0; c < RsqClients; c++) begin
      req_ready_o[c] = !blocked;
      blocked = blocked || req_valid_i[c];
    end
  end

  assign grant = req_valid_i & req_ready_o;

  always_comb begin
    in_meta_d = '0;
    for (int c = 0; c < RsqClients; c++) begin
      if (grant[c]) begin
        in_meta_d.op     = req_i[c].op;
        in_meta_d.client = ClientW'(c);
        in_meta_d.slot   = req_i[c].slot;
        in_meta_d.tag    = req_i[c].tag;
        in_meta_d.x      = req_i[c].x;
      end
    end
  end

  // Request stage
  logic  in_valid_d;
  logic  in_valid_q;
  meta_t in_meta_q;

  assign in_valid_d = |grant;

  // Seed stage
  logic  [RsqW-1:0] seed;
  logic             seed_valid_d;
  logic             seed_valid_q;
  meta_t            seed_meta_q;
  logic  [RsqW-1:0] seed_y_q;

  oyx_rsqrt_table #(
      .IndexW(IndexW)
  ) u_table (
      .op_i   (in_meta_q.op),
      .index_i(in_meta_q.x[RsqW-1-:IndexW]),
      .seed_o (seed)
  );

  assign seed_valid_d = in_valid_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      seed_valid_q <= 1'b0;
    end else begin
      in_valid_q   <= in_valid_d && !clear_i;
      seed_valid_q <= seed_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    in_meta_q   <= in_meta_d;
    seed_meta_q <= in_meta_q;
    seed_y_q    <= seed;
  end

  // Newton steps; index 0 is the seed, index k + 1 the result of step k
  logic  [Steps:0]           est_valid;
  meta_t [Steps:0]           est_meta;
  logic  [Steps:0][RsqW-1:0] est_y;

  assign est_valid[0] = seed_valid_q;
  assign est_meta[0]  = seed_meta_q;
  assign est_y[0]     = seed_y_q;

  for (genvar k = 0; k < Steps; k++) begin : gen_step
    logic              is_rsqrt;

    // Square of the estimate, rsqrt only
    logic              sq_valid_d;
    logic              sq_valid_q;
    meta_t             sq_meta_q;
    logic  [ RsqW-1:0] sq_y_q;
    logic  [PartW-1:0] sq_low_d;
    logic  [PartW-1:0] sq_low_q;
    logic  [PartW-1:0] sq_high_d;
    logic  [PartW-1:0] sq_high_q;

    // Rounded square, or the estimate itself for recip
    logic              q_valid_d;
    logic              q_valid_q;
    meta_t             q_meta_q;
    logic  [ RsqW-1:0] q_y_q;
    logic  [ SumW-1:0] sq_sum;
    logic  [   QW-1:0] q_d;
    logic  [   QW-1:0] q_q;

    // Product with the input
    logic              px_valid_d;
    logic              px_valid_q;
    meta_t             px_meta_q;
    logic  [ RsqW-1:0] px_y_q;
    logic  [PartW-1:0] px_low_d;
    logic  [PartW-1:0] px_low_q;
    logic  [PartW-1:0] px_high_d;
    logic  [PartW-1:0] px_high_q;

    // Newton correction
    logic              d_valid_d;
    logic              d_valid_q;
    meta_t             d_meta_q;
    logic  [ RsqW-1:0] d_y_q;
    logic  [ SumW-1:0] px_sum;
    logic  [ RsqW-1:0] p_round;
    logic  [ RsqW-1:0] d_d;
    logic  [ RsqW-1:0] d_q;

    // Product with the correction
    logic              py_valid_d;
    logic              py_valid_q;
    meta_t             py_meta_q;
    logic  [PartW-1:0] py_low_d;
    logic  [PartW-1:0] py_low_q;
    logic  [PartW-1:0] py_high_d;
    logic  [PartW-1:0] py_high_q;

    // New estimate
    logic              y_valid_d;
    logic              y_valid_q;
    meta_t             y_meta_q;
    logic  [ SumW-1:0] py_sum;
    logic  [ RsqW-1:0] y_d;
    logic  [ RsqW-1:0] y_q;

    assign is_rsqrt = (sq_meta_q.op == RSQ_OP_RSQRT);

    // Split each 24x24 multiply over two stages; the low partial product
    // also takes the rounding constant.
    assign sq_valid_d = est_valid[k] && !clear_i;
    assign sq_low_d = PartW'(est_y[k]) * PartW'(est_y[k][LowW-1:0]) + PartW'(1 << (QShift - 1));
    assign sq_high_d = PartW'(est_y[k]) * PartW'(est_y[k][RsqW-1:LowW]);

    assign q_valid_d = sq_valid_q && !clear_i;
    assign sq_sum = (SumW'(sq_high_q) << LowW) + SumW'(sq_low_q);
    assign q_d = is_rsqrt ? QW'(sq_sum >> QShift) : QW'(sq_y_q);

    assign px_valid_d = q_valid_q && !clear_i;
    assign px_low_d = PartW'(q_meta_q.x) * PartW'(q_q[QLowW-1:0]) + PartW'(1 << (PShift - 1));
    assign px_high_d = PartW'(q_meta_q.x) * PartW'(q_q[QW-1:QLowW]);

    assign d_valid_d = px_valid_q && !clear_i;
    assign px_sum = (SumW'(px_high_q) << QLowW) + SumW'(px_low_q);
    assign p_round = RsqW'(px_sum >> PShift);
    assign d_d = ((px_meta_q.op == RSQ_OP_RSQRT) ? RsqrtNewtonConst : RecipNewtonConst) - p_round;

    assign py_valid_d = d_valid_q && !clear_i;
    assign py_low_d = PartW'(d_y_q) * PartW'(d_q[LowW-1:0]) +
        ((d_meta_q.op == RSQ_OP_RSQRT) ? PartW'(1 << (RsqrtYShift - 1)) :
                                         PartW'(1 << (RecipYShift - 1)));
    assign py_high_d = PartW'(d_y_q) * PartW'(d_q[RsqW-1:LowW]);

    assign y_valid_d = py_valid_q && !clear_i;
    assign py_sum = (SumW'(py_high_q) << LowW) + SumW'(py_low_q);
    assign y_d = (py_meta_q.op == RSQ_OP_RSQRT) ? RsqW'(py_sum >> RsqrtYShift) :
                                                   RsqW'(py_sum >> RecipYShift);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_valid_q <= 1'b0;
        q_valid_q  <= 1'b0;
        px_valid_q <= 1'b0;
        d_valid_q  <= 1'b0;
        py_valid_q <= 1'b0;
        y_valid_q  <= 1'b0;
      end else begin
        sq_valid_q <= sq_valid_d;
        q_valid_q  <= q_valid_d;
        px_valid_q <= px_valid_d;
        d_valid_q  <= d_valid_d;
        py_valid_q <= py_valid_d;
        y_valid_q  <= y_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      sq_meta_q <= est_meta[k];
      sq_y_q    <= est_y[k];
      sq_low_q  <= sq_low_d;
      sq_high_q <= sq_high_d;
      q_meta_q  <= sq_meta_q;
      q_y_q     <= sq_y_q;
      q_q       <= q_d;
      px_meta_q <= q_meta_q;
      px_y_q    <= q_y_q;
      px_low_q  <= px_low_d;
      px_high_q <= px_high_d;
      d_meta_q  <= px_meta_q;
      d_y_q     <= px_y_q;
      d_q       <= d_d;
      py_meta_q <= d_meta_q;
      py_low_q  <= py_low_d;
      py_high_q <= py_high_d;
      y_meta_q  <= py_meta_q;
      y_q       <= y_d;
    end

    assign est_valid[k+1] = y_valid_q;
    assign est_meta[k+1]  = y_meta_q;
    assign est_y[k+1]     = y_q;
  end

  // Response
  assign rsp_valid_o  = est_valid[Steps];
  assign rsp_o.client = est_meta[Steps].client;
  assign rsp_o.slot   = est_meta[Steps].slot;
  assign rsp_o.tag    = est_meta[Steps].tag;
  assign rsp_o.y      = est_y[Steps];

  // Checks
`ifndef SYNTHESIS
  logic [Latency-1:0] grant_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_history_q <= '0;
    end else if (clear_i) begin
      grant_history_q <= '0;
    end else begin
      grant_history_q <= {grant_history_q[Latency-2:0], |grant};
    end
  end

  `OYX_ASSERT_ONEHOT0(OneGrant, grant)
  `OYX_ASSERT(FixedLatency, rsp_valid_o == grant_history_q[Latency-1])

  for (genvar c = 0; c < RsqClients; c++) begin : gen_client_checks
    logic stalled;

    assign stalled = req_valid_i[c] && !req_ready_o[c] && !clear_i;

    `OYX_ASSERT(RsqrtInRange,
                (req_valid_i[c] && req_i[c].op == RSQ_OP_RSQRT) |-> (req_i[c].x[RsqW-1-:2] != '0))
    `OYX_ASSERT(RecipInRange,
                (req_valid_i[c] && req_i[c].op == RSQ_OP_RECIP) |-> req_i[c].x[RsqW-1])
    `OYX_ASSERT(RequestHeld, stalled |=> req_valid_i[c] && $stable(req_i[c]))
  end

`endif

endmodule
