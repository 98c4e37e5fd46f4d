// QR decomposition engine

`include "oyx_assert.svh"

module oyx_qrd
  import oyx_pkg::*;
  import oyx_qr_pkg::*;
#(
    // A layout at reduced size places fewer lanes, which limits N to Lanes
    parameter int unsigned Lanes = MaxN
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  job_shape_t  [NumSlots-1:0] shape_i,
    // Augmented rows
    input  logic                       row_valid_i,
    input  aug_row_t                   row_i,
    output logic                       row_ready_o,
    // Reciprocal unit
    output logic                       rsq_req_valid_o,
    output rsq_req_t                   rsq_req_o,
    input  logic                       rsq_req_ready_i,
    input  logic                       rsq_rsp_valid_i,
    input  rsq_rsp_t                   rsq_rsp_i,
    // Filter formation
    output logic                       layer_valid_o,
    output filt_layer_t                layer_o,
    input  logic                       layer_ready_i,
    output logic                       beat_valid_o,
    output filt_beat_t                 beat_o,
    output logic                       busy_o
);

  // Sequencer
  logic                                  load_we;
  logic        [CtxRowW-1:0]             load_addr;
  logic        [   MaxN-1:0]             load_cols;
  logic                                  rd_en;
  logic        [CtxRowW-1:0]             rd_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write tracker needs only the op, context and row
  lane_ctl_t                             ctl1;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_ctl_t                             ctl2;
  lane_ctl_t                             ctl6;
  lane_ctl_t                             ctl7;
  logic        [     AW-1:0]             diag2;
  logic        [ NumCtx-1:0]             coef_ready;
  logic signed [ NumCtx-1:0][ShiftW-1:0] shift;
  logic        [ NumCtx-1:0]             chain_singular;
  logic        [ NumCtx-1:0]             ctx_start;
  slot_t       [ NumCtx-1:0]             ctx_slot;

  oyx_qrd_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .shape_i      (shape_i),
      .row_valid_i  (row_valid_i),
      .row_i        (row_i),
      .row_ready_o  (row_ready_o),
      .load_we_o    (load_we),
      .load_addr_o  (load_addr),
      .load_cols_o  (load_cols),
      .rd_en_o      (rd_en),
      .rd_addr_o    (rd_addr),
      .ctl1_o       (ctl1),
      .ctl2_o       (ctl2),
      .ctl6_o       (ctl6),
      .ctl7_o       (ctl7),
      .diag2_o      (diag2),
      .coef_ready_i (coef_ready),
      .shift_i      (shift),
      .singular_i   (chain_singular),
      .start_o      (ctx_start),
      .slot_o       (ctx_slot),
      .layer_valid_o(layer_valid_o),
      .layer_o      (layer_o),
      .layer_ready_i(layer_ready_i),
      .busy_o       (busy_o)
  );

  // Store the matrix rows
  localparam int unsigned StoredW = Lanes * 2 * AW;

  cplx_a_t  [        MaxN-1:0][RowsPerCycle-1:0] wb_data;
  cplx_a_t  [        MaxN-1:0][RowsPerCycle-1:0] lane_own;
  cplx_op_t [RowsPerCycle-1:0]                   broadcast;
  logic                                          wb_we;
  logic     [      NumCtx-1:0][         Y2W-1:0] y2;
  logic     [      NumCtx-1:0]                   y2_valid;
  cplx_a_t  [        MaxN-1:0]                   load_data;

  assign wb_we = (ctl7.op == LANE_P2);

  // Clear the columns beyond N of a new row
  always_comb begin
    for (int j = 0; j < MaxN; j++) begin
      load_data[j] = load_cols[j] ? row_i.row[j] : '0;
    end
  end

  if (RowsPerCycle == 1) begin : gen_one_row
    cplx_a_t [      MaxN-1:0] store_wdata;
    cplx_a_t [      MaxN-1:0] store_rdata;
    logic    [   StoredW-1:0] stored_rdata;
    logic    [StoreAddrW-1:0] store_waddr;

    assign store_waddr = load_we ? load_addr : {ctl7.ctx, ctl7.row};
    always_comb begin
      for (int j = 0; j < MaxN; j++) begin
        store_wdata[j] = load_we ? load_data[j] : wb_data[j][0];
      end
    end

    oyx_ram_1r1w #(
        .Depth(StoreDepth),
        .Width(StoredW)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (load_we || wb_we),
        .waddr_i(store_waddr),
        .wdata_i(store_wdata[Lanes-1:0]),
        .re_i   (rd_en),
        .raddr_i(rd_addr),
        .rdata_o(stored_rdata)
    );

    assign store_rdata = StoreW'(stored_rdata);

    // Register the row
    cplx_a_t [MaxN-1:0] row_q;

    always_ff @(posedge clk_i) begin
      row_q <= store_rdata;
    end

    // Substitute the unstored identity row
    cplx_a_t [MaxN-1:0] own;
    cplx_a_t            pivot_entry;

    always_comb begin
      for (int j = 0; j < MaxN; j++) begin
        own[j] = row_q[j];
        if (ctl2.generated) begin
          own[j] = '0;
          if (LaneW'(j) == ctl2.pivot) begin
            own[j].re = diag2;
          end
        end
        lane_own[j][0] = own[j];
      end
    end

    assign pivot_entry = own[ctl2.pivot];

    // Form the broadcast operand
    always_comb begin
      broadcast[0] = '0;
      unique case (ctl2.op)
        LANE_P1: begin
          broadcast[0].re = OperandW'(pivot_entry.re);
          broadcast[0].im = -OperandW'(pivot_entry.im);
        end
        LANE_P2: begin
          if (ctl2.shift >= 0) begin
            broadcast[0].re = OperandW'(pivot_entry.re) <<< ctl2.shift;
            broadcast[0].im = OperandW'(pivot_entry.im) <<< ctl2.shift;
          end else begin
            broadcast[0].re = (OperandW'(pivot_entry.re) + OperandW'(1)) >>> 1;
            broadcast[0].im = (OperandW'(pivot_entry.im) + OperandW'(1)) >>> 1;
          end
        end
        LANE_COEF: begin
          broadcast[0].re = OperandW'(y2[ctl2.ctx]);
        end
        default: begin
          broadcast[0] = '0;
        end
      endcase
    end
  end else begin : gen_two_rows
    // Even rows in one array and odd rows in the other, a word per row pair
    logic                                         load_odd;
    logic    [  StoreAddrW-1:0]                   load_word;
    logic    [  StoreAddrW-1:0]                   wb_word;
    logic    [  StoreAddrW-1:0]                   rd_word;
    logic    [RowsPerCycle-1:0]                   store_we;
    logic    [RowsPerCycle-1:0]                   generated;
    logic                                         hold_odd;
    cplx_a_t [RowsPerCycle-1:0][        MaxN-1:0] row_q;
    cplx_a_t [        MaxN-1:0][RowsPerCycle-1:0] own;

    assign load_odd = load_addr[0];
    assign load_word = load_addr[CtxRowW-1:1];
    assign wb_word = {ctl7.ctx, ctl7.row[RowW-1:1]};
    assign rd_word = rd_addr[CtxRowW-1:1];

    // Write back the odd row only where the lane cycle has one
    assign store_we[0] = (load_we && !load_odd) || wb_we;
    assign store_we[1] = (load_we && load_odd) || (wb_we && ctl7.odd);

    for (genvar h = 0; h < RowsPerCycle; h++) begin : gen_array
      cplx_a_t [   MaxN-1:0] store_wdata;
      cplx_a_t [   MaxN-1:0] store_rdata;
      logic    [StoredW-1:0] stored_rdata;

      always_comb begin
        for (int j = 0; j < MaxN; j++) begin
          store_wdata[j] = load_we ? load_data[j] : wb_data[j][h];
        end
      end

      oyx_ram_1r1w #(
          .Depth(StoreDepth),
          .Width(StoredW)
      ) u_store (
          .clk_i  (clk_i),
          .we_i   (store_we[h]),
          .waddr_i(load_we ? load_word : wb_word),
          .wdata_i(store_wdata[Lanes-1:0]),
          .re_i   (rd_en),
          .raddr_i(rd_word),
          .rdata_o(stored_rdata)
      );

      assign store_rdata = StoreW'(stored_rdata);

      // Register the row
      always_ff @(posedge clk_i) begin
        row_q[h] <= store_rdata;
      end
    end

    `OYX_ASSERT(OneStoreWriter, !(load_we && wb_we))
    `OYX_ASSERT(OddWriteBackInPair, (wb_we && !ctl7.odd) |-> !store_we[1])

    // The generated identity row is the last row of its lane cycle
    assign generated[0] = ctl2.generated && !ctl2.odd;
    assign generated[1] = ctl2.generated && ctl2.odd;

    // A hold row of either parity goes to the even multipliers
    assign hold_odd = (ctl2.op == LANE_HOLD) && ctl2.row[0];

    // Zero the odd row of a lane cycle without one. The odd array may not have
    // been read for it, and its product is dropped anyway.
    always_comb begin
      for (int j = 0; j < MaxN; j++) begin
        own[j][0] = hold_odd ? row_q[1][j] : row_q[0][j];
        own[j][1] = ctl2.odd ? row_q[1][j] : '0;
        for (int h = 0; h < RowsPerCycle; h++) begin
          if (generated[h]) begin
            own[j][h] = '0;
            if (LaneW'(j) == ctl2.pivot) begin
              own[j][h].re = diag2;
            end
          end
        end
      end
    end

    assign lane_own = own;

    // Form the broadcast operand of each row, zero for a missing odd row in pass 1
    for (genvar h = 0; h < RowsPerCycle; h++) begin : gen_broadcast
      cplx_a_t pivot_entry;

      assign pivot_entry = own[ctl2.pivot][h];

      always_comb begin
        broadcast[h] = '0;
        unique case (ctl2.op)
          LANE_P1: begin
            if (h == 0 || ctl2.odd) begin
              broadcast[h].re = OperandW'(pivot_entry.re);
              broadcast[h].im = -OperandW'(pivot_entry.im);
            end
          end
          LANE_P2: begin
            if (ctl2.shift >= 0) begin
              broadcast[h].re = OperandW'(pivot_entry.re) <<< ctl2.shift;
              broadcast[h].im = OperandW'(pivot_entry.im) <<< ctl2.shift;
            end else begin
              broadcast[h].re = (OperandW'(pivot_entry.re) + OperandW'(1)) >>> 1;
              broadcast[h].im = (OperandW'(pivot_entry.im) + OperandW'(1)) >>> 1;
            end
          end
          LANE_COEF: begin
            broadcast[h].re = OperandW'(y2[ctl2.ctx]);
          end
          default: begin
            broadcast[h] = '0;
          end
        endcase
      end
    end
  end

  // Run the pivot chain
  logic signed [  MaxN-1:0][AccumW-1:0] accum_re;
  logic                                 capture_valid;
  logic        [  CtxW-1:0]             capture_ctx;
  logic        [ LaneW-1:0]             capture_pivot;
  logic        [ShiftW-1:0]             capture_shift;
  logic                                 capture_singular;
  logic                                 y_valid;
  logic        [  CtxW-1:0]             y_ctx;
  logic        [ LaneW-1:0]             y_pivot;
  logic        [  RsqW-1:0]             y;

  oyx_qrd_chain u_chain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .ctl7_i            (ctl7),
      .accum_re_i        (accum_re),
      .start_i           (ctx_start),
      .slot_i            (ctx_slot),
      .capture_valid_o   (capture_valid),
      .capture_ctx_o     (capture_ctx),
      .capture_pivot_o   (capture_pivot),
      .capture_shift_o   (capture_shift),
      .capture_singular_o(capture_singular),
      .rsq_req_valid_o   (rsq_req_valid_o),
      .rsq_req_o         (rsq_req_o),
      .rsq_req_ready_i   (rsq_req_ready_i),
      .rsq_rsp_valid_i   (rsq_rsp_valid_i),
      .rsq_rsp_i         (rsq_rsp_i),
      .y_valid_o         (y_valid),
      .y_ctx_o           (y_ctx),
      .y_pivot_o         (y_pivot),
      .y_o               (y),
      .coef_ready_o      (coef_ready),
      .y2_valid_o        (y2_valid),
      .y2_o              (y2),
      .shift_o           (shift),
      .singular_o        (chain_singular)
  );

  // Place one lane per column
  cplx_prod_t [MaxN-1:0][RowsPerCycle-1:0] prod;

  for (genvar j = 0; j < Lanes; j++) begin : gen_lane
    oyx_qrd_lane #(
        .Index(j)
    ) u_lane (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ctl2_i            (ctl2),
        .own_i             (lane_own[j]),
        .broadcast_i       (broadcast),
        .ctl6_i            (ctl6),
        .capture_valid_i   (capture_valid),
        .capture_ctx_i     (capture_ctx),
        .capture_pivot_i   (capture_pivot),
        .capture_shift_i   (capture_shift),
        .capture_singular_i(capture_singular),
        .singular_i        (chain_singular),
        .y_valid_i         (y_valid),
        .y_ctx_i           (y_ctx),
        .y_pivot_i         (y_pivot),
        .y_i               (y),
        .accum_re_o        (accum_re[j]),
        .prod_o            (prod[j]),
        .wdata_o           (wb_data[j])
    );
  end

  // Tie off the columns without a lane
  for (genvar j = Lanes; j < MaxN; j++) begin : gen_no_lane
    assign accum_re[j] = '0;
    assign prod[j]     = '0;
    assign wb_data[j]  = '0;
  end

  // Send the filter row products
  assign beat_valid_o = (ctl6.op == LANE_HOLD) || (ctl6.op == LANE_STREAM);
  assign beat_o.hold  = (ctl6.op == LANE_HOLD);
  assign beat_o.last  = ctl6.last;
  assign beat_o.odd   = ctl6.odd;
  assign beat_o.index = ctl6.row[DimW-2:0];

  for (genvar h = 0; h < RowsPerCycle; h++) begin : gen_beat_row
    for (genvar j = 0; j < MaxN; j++) begin : gen_beat_lane
      assign beat_o.prod[h][j] = prod[j][h];
    end
  end

`ifndef SYNTHESIS
  // Track store words with a pass 2 write in flight, apart from the sequencer. A word holds
  // one row, or one row pair at two rows per lane cycle.
  function automatic logic [StoreAddrW-1:0] store_word(input logic [CtxRowW-1:0] addr);
    return StoreAddrW'(addr >> RowPairShift);
  endfunction

  logic [StoreDepth-1:0] pending_d;
  logic [StoreDepth-1:0] pending_q;
  logic [StoreAddrW-1:0] wb_pending_word;
  logic [StoreAddrW-1:0] issued_word;
  logic [StoreAddrW-1:0] read_word;

  assign wb_pending_word = store_word({ctl7.ctx, ctl7.row});
  assign issued_word = store_word({ctl1.ctx, ctl1.row});
  assign read_word = store_word(rd_addr);

  always_comb begin
    pending_d = pending_q;
    if (wb_we) begin
      pending_d[wb_pending_word] = 1'b0;
    end
    if (ctl1.op == LANE_P2) begin
      pending_d[issued_word] = 1'b1;
    end
    if (clear_i) begin
      pending_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  logic row_stalled;

  assign row_stalled = row_valid_i && !row_ready_o && !clear_i;

  `OYX_ASSERT(RowReadyBeforeRead,
              rd_en |-> !(pending_q[read_word] || (ctl1.op == LANE_P2 && issued_word == read_word)))
  `OYX_ASSERT(RowHeld, row_stalled |=> (clear_i || (row_valid_i && $stable(row_i))))
  `OYX_ASSERT(CoefAfterSquare, (ctl2.op == LANE_COEF) |-> y2_valid[ctl2.ctx])
  `OYX_ASSERT(BeatsOnlyFromStoredRows, beat_valid_o |-> !ctl6.generated)
  `OYX_ASSERT(OddRowsOnlyInPairs, ctl1.odd |-> !ctl1.row[0])
  `OYX_ASSERT(HoldIsOneRow, (ctl1.op inside {LANE_HOLD, LANE_COEF}) |-> !ctl1.odd)
  `OYX_ASSERT(OnlyLastCycleGenerated, ctl1.generated |-> ctl1.last)
  `OYX_ASSERT(
      LayersWithinLanes,
      (row_valid_i && row_ready_o && row_i.is_diag) |-> (shape_i[row_i.hdr.slot].n <= DimW'(Lanes)))
`endif

endmodule
