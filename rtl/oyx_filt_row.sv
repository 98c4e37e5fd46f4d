// Filter row rounding and bank writes

`include "oyx_assert.svh"

module oyx_filt_row
  import oyx_pkg::*;
  import oyx_qr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    // Filter entries at full width
    input  logic                          entry_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A row per cycle needs no odd flag
    input  logic                          entry_odd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  LayerSlotW-1:0] entry_slot_i,
    input  logic       [        DimW-2:0] entry_index_i,
    input  cplx_sum_t  [RowsPerCycle-1:0] entry_i,
    // Layer slots
    input  logic       [  LayerSlots-1:0] slot_ready_i,
    input  filt_slot_t [  LayerSlots-1:0] slot_i,
    output logic                          take_o,
    output logic       [  LayerSlotW-1:0] take_slot_o,
    output logic                          free_o,
    output logic       [  LayerSlotW-1:0] free_slot_o,
    // Filter bank
    input  logic                          bank_valid_i,
    input  logic                          bank_i,
    output logic                          bank_ready_o,
    output logic                          bank_done_o,
    output logic                          fbuf_wr_valid_o,
    output fbuf_wr_t                      fbuf_wr_o,
    output logic                          busy_o
);

  localparam int unsigned EntryWordW = DimW - 1 - RowPairShift;
  localparam int unsigned EntryAddrW = LayerSlotW + EntryWordW;
  localparam int unsigned EntryDepth = 2 ** EntryAddrW;
  localparam int unsigned GainW = RsqW + 1;
  localparam int unsigned ProdW = ScaledW + GainW;
  localparam int unsigned GainShift = 32;
  localparam int signed SigmaExpBias = 36;
  localparam int signed RowExpBias = 86;
  localparam logic signed [GW-1:0] GMax = {1'b0, {(GW - 1) {1'b1}}};
  localparam logic signed [GW-1:0] GMin = {1'b1, {(GW - 1) {1'b0}}};
  localparam logic signed [ExpW-1:0] ExpMax = {1'b0, {(ExpW - 1) {1'b1}}};
  localparam logic signed [ExpW-1:0] ExpMin = {1'b1, {(ExpW - 1) {1'b0}}};

  typedef struct packed {
    logic                  valid;
    logic [LayerSlotW-1:0] slot;
    logic [DimW-2:0]       index;
    logic                  first;
    logic                  last;
    logic                  odd;
  } entry_ctl_t;

  // Entry store, even and odd entries apart at two rows per cycle
  logic                         rd_en;
  logic      [  EntryAddrW-1:0] rd_addr;
  cplx_sum_t [RowsPerCycle-1:0] rd_data;
  logic      [RowsPerCycle-1:0] entry_we;
  logic      [  EntryAddrW-1:0] entry_waddr;

  assign entry_waddr = {entry_slot_i, EntryWordW'(entry_index_i >> RowPairShift)};

  for (genvar h = 0; h < RowsPerCycle; h++) begin : gen_entries
    if (h == 0) begin : gen_even
      assign entry_we[h] = entry_valid_i;
    end else begin : gen_odd
      assign entry_we[h] = entry_valid_i && entry_odd_i;

      // Write the odd entry only where the layer has that row
      `OYX_ASSERT(EntryPairWritten,
                  entry_valid_i |-> (entry_we[h] ==
                  ((DimW'(entry_index_i) + DimW'(1)) < slot_i[entry_slot_i].info.m)))
    end

    oyx_ram_1r1w #(
        .Depth(EntryDepth),
        .Width(2 * SumW)
    ) u_entries (
        .clk_i  (clk_i),
        .we_i   (entry_we[h]),
        .waddr_i(entry_waddr),
        .wdata_i(entry_i[h]),
        .re_i   (rd_en),
        .raddr_i(rd_addr),
        .rdata_o(rd_data[h])
    );
  end

  // Walk the layers in slot order
  logic                        active_d;
  logic                        active_q;
  logic       [LayerSlotW-1:0] out_slot_d;
  logic       [LayerSlotW-1:0] out_slot_q;
  logic       [      DimW-2:0] index_d;
  logic       [      DimW-2:0] index_q;
  logic                        bank_held_d;
  logic                        bank_held_q;
  logic                        bank_d;
  logic                        bank_q;
  logic                        closed_d;
  logic                        closed_q;
  logic                        start;
  logic                        issue_last;
  entry_ctl_t                  issue;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk needs only the row count and the pair flag of a layer
  filt_slot_t                  out_layer;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_layer = slot_i[out_slot_q];
  assign start = !active_q && slot_ready_i[out_slot_q] && bank_held_q && !closed_q;
  assign issue_last   = (start || active_q) &&
      (DimW'(index_q) == ((out_layer.info.m - 1'b1) >> RowPairShift));
  assign bank_ready_o = !bank_held_q && slot_ready_i[out_slot_q];
  assign take_o = start;
  assign take_slot_o = out_slot_q;

  assign rd_en = start || active_q;
  assign rd_addr = {out_slot_q, EntryWordW'(index_q)};

  always_comb begin
    issue       = '0;
    issue.valid = rd_en;
    issue.slot  = out_slot_q;
    issue.index = index_q;
    issue.first = (index_q == '0);
    issue.last  = issue_last;
    issue.odd   = (RowsPerCycle > 1) && !(issue_last && out_layer.info.m[0]);
  end

  // Done pulse trails the last write of the pair by one cycle
  logic done1_d;
  logic done1_q;
  logic done2_q;

  always_comb begin
    active_d    = active_q;
    out_slot_d  = out_slot_q;
    index_d     = index_q;
    bank_held_d = bank_held_q;
    bank_d      = bank_q;
    closed_d    = closed_q;

    if (rd_en) begin
      active_d = 1'b1;
      index_d  = index_q + 1'b1;
      if (issue_last) begin
        active_d   = 1'b0;
        index_d    = '0;
        out_slot_d = out_slot_q + 1'b1;
        if (out_layer.info.pair_last) begin
          closed_d = 1'b1;
        end
      end
    end

    if (bank_valid_i && bank_ready_o) begin
      bank_held_d = 1'b1;
      bank_d      = bank_i;
    end

    if (done2_q) begin
      bank_held_d = 1'b0;
      closed_d    = 1'b0;
    end

    if (clear_i) begin
      active_d    = 1'b0;
      out_slot_d  = '0;
      index_d     = '0;
      bank_held_d = 1'b0;
      closed_d    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      out_slot_q  <= '0;
      index_q     <= '0;
      bank_held_q <= 1'b0;
      bank_q      <= 1'b0;
      closed_q    <= 1'b0;
    end else begin
      active_q    <= active_d;
      out_slot_q  <= out_slot_d;
      index_q     <= index_d;
      bank_held_q <= bank_held_d;
      bank_q      <= bank_d;
      closed_q    <= closed_d;
    end
  end

  // Entry pipeline control
  entry_ctl_t [5:1] ctl_d;
  entry_ctl_t [5:1] ctl_q;

  always_comb begin
    ctl_d[1] = issue;
    for (int k = 2; k <= 5; k++) begin
      ctl_d[k] = ctl_q[k-1];
    end
    if (clear_i) begin
      ctl_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  // Register the entries and their row shift
  logic signed [RowShiftW-1:0] row_shift_q;
  logic        [    GainW-1:0] gain_q;

  always_ff @(posedge clk_i) begin
    row_shift_q <= slot_i[ctl_q[1].slot].row_shift;
    gain_q      <= GainW'(slot_i[ctl_q[2].slot].gain_mant);
  end

  // Shift first and round with a narrow add, to keep the wide add out of
  // this stage. 2v >> sh keeps the rounding bit below v >> sh, and a shift
  // of sh <= 0 leaves that bit zero.
  function automatic logic signed [ScaledW-1:0] round_shift(input logic signed [SumW-1:0] value,
                                                            input logic signed [RowShiftW-1:0] sh);
    /* verilator lint_off UNUSEDSIGNAL */
    // The top bits of the shifted value are sign copies
    logic signed [SumW:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (sh > 0) begin
      shifted = $signed({value, 1'b0}) >>> sh;
    end else begin
      shifted = $signed({value, 1'b0}) <<< (-sh);
    end
    return shifted[ScaledW:1] + ScaledW'(shifted[0]);
  endfunction

  function automatic logic signed [GW-1:0] round_gain(input logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] rounded;
    rounded = (value + (ProdW'(1) <<< (GainShift - 1))) >>> GainShift;
    if (rounded > ProdW'(GMax)) begin
      return GMax;
    end
    if (rounded < ProdW'(GMin)) begin
      return GMin;
    end
    return GW'(rounded);
  endfunction

  // Scale each entry by the row shift and the gain mantissa
  cplx16_t [RowsPerCycle-1:0] entry_g;

  for (genvar h = 0; h < RowsPerCycle; h++) begin : gen_entry
    cplx_sum_t                 entry_q;
    logic signed [ScaledW-1:0] scaled_re_d;
    logic signed [ScaledW-1:0] scaled_im_d;
    logic signed [ScaledW-1:0] scaled_re_q;
    logic signed [ScaledW-1:0] scaled_im_q;
    logic signed [  ProdW-1:0] prod_re;
    logic signed [  ProdW-1:0] prod_im;

    always_ff @(posedge clk_i) begin
      entry_q <= rd_data[h];
    end

    assign scaled_re_d = round_shift(entry_q.re, row_shift_q);
    assign scaled_im_d = round_shift(entry_q.im, row_shift_q);

    always_ff @(posedge clk_i) begin
      scaled_re_q <= scaled_re_d;
      scaled_im_q <= scaled_im_d;
    end

    oyx_qrd_mul #(
        .AW(ScaledW),
        .BW(GainW)
    ) u_mul_re (
        .clk_i(clk_i),
        .a_i  (scaled_re_q),
        .b_i  ($signed(gain_q)),
        .p_o  (prod_re)
    );

    oyx_qrd_mul #(
        .AW(ScaledW),
        .BW(GainW)
    ) u_mul_im (
        .clk_i(clk_i),
        .a_i  (scaled_im_q),
        .b_i  ($signed(gain_q)),
        .p_o  (prod_im)
    );

    assign entry_g[h].re = round_gain(prod_re);
    assign entry_g[h].im = round_gain(prod_im);
  end

  // Assemble the row and write it
  /* verilator lint_off UNUSEDSIGNAL */
  // The write stage does not need the shape fields of the layer
  filt_slot_t             done_layer;
  /* verilator lint_on UNUSEDSIGNAL */
  cplx16_t     [MaxM-1:0] row_d;
  cplx16_t     [MaxM-1:0] row_q;
  logic signed [ExpW+1:0] exp_sum;
  logic signed [ExpW-1:0] exponent;
  logic                   wr_valid_d;
  logic                   wr_valid_q;
  fbuf_wr_t               wr_d;
  fbuf_wr_t               wr_q;

  assign done_layer = slot_i[ctl_q[5].slot];
  assign exp_sum = (ExpW + 2)'(int'(done_layer.row_shift) + int'(done_layer.gain_length) +
                               int'(done_layer.gain_shift) + int'(done_layer.info.inv_sigma_exp) +
                               SigmaExpBias - RowExpBias);

  always_comb begin
    if (exp_sum > (ExpW + 2)'(ExpMax)) begin
      exponent = ExpMax;
    end else if (exp_sum < (ExpW + 2)'(ExpMin)) begin
      exponent = ExpMin;
    end else begin
      exponent = ExpW'(exp_sum);
    end
  end

  always_comb begin
    cplx16_t [RowsPerCycle-1:0] entry_out;
    entry_out = entry_g;
    if (done_layer.dead || done_layer.zero_row) begin
      entry_out = '0;
    end
    row_d = ctl_q[5].first ? '0 : row_q;
    if (RowsPerCycle == 1) begin
      row_d[ctl_q[5].index] = entry_out[0];
    end else begin
      // Leave the entry past an odd M at zero
      for (int h = 0; h < RowsPerCycle; h++) begin
        if (h == 0 || ctl_q[5].odd) begin
          row_d[(int'(ctl_q[5].index)<<RowPairShift)+h] = entry_out[h];
        end
      end
    end
  end

  always_comb begin
    wr_d           = '0;
    wr_d.bank      = bank_q;
    wr_d.task_idx  = done_layer.info.task_idx;
    wr_d.layer     = done_layer.info.layer;
    wr_d.row       = row_d;
    wr_d.singular  = done_layer.info.singular;
    wr_d.floored   = done_layer.info.floored;
    wr_d.w         = done_layer.info.w;
    wr_d.occ       = done_layer.info.occ;
    wr_d.w_last    = done_layer.info.w_last;
    wr_d.killed    = done_layer.info.killed;
    wr_d.info.dead = done_layer.dead;
    if (!done_layer.dead) begin
      wr_d.info.weight = done_layer.weight;
      wr_d.info.report = done_layer.report;
      if (!done_layer.zero_row) begin
        wr_d.info.exp = exponent;
      end
    end
  end

  assign wr_valid_d  = ctl_q[5].valid && ctl_q[5].last && !clear_i;
  assign done1_d     = wr_valid_d && done_layer.info.pair_last;
  assign free_o      = wr_valid_d;
  assign free_slot_o = ctl_q[5].slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      done1_q    <= 1'b0;
      done2_q    <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_d;
      done1_q    <= done1_d;
      done2_q    <= done1_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    row_q <= row_d;
    wr_q  <= wr_d;
  end

  assign fbuf_wr_valid_o = wr_valid_q;
  assign fbuf_wr_o       = wr_q;
  assign bank_done_o     = done2_q;
  always_comb begin
    busy_o = active_q || wr_valid_q || done1_q || done2_q;
    for (int k = 1; k <= 5; k++) begin
      busy_o = busy_o || ctl_q[k].valid;
    end
  end

  // Checks
  logic bank_stalled;

  assign bank_stalled = bank_valid_i && !bank_ready_o && !clear_i;

  `OYX_ASSERT(BankHeldWhileWriting, fbuf_wr_valid_o |-> bank_held_q)
  `OYX_ASSERT(BankOfferHeld, bank_stalled |=> (clear_i || (bank_valid_i && $stable(bank_i))))
  `OYX_ASSERT(BankTakenOnce, (bank_valid_i && bank_ready_o) |-> !bank_held_q)
  `OYX_ASSERT(RowsFromReadySlots, ctl_q[5].valid |-> slot_ready_i[ctl_q[5].slot])
  `OYX_ASSERT(
      OddEntryWithinRow,
      (ctl_q[5].valid && ctl_q[5].odd) |-> ((DimW'(ctl_q[5].index) << 1) + 1'b1 < done_layer.info.m))
  `OYX_ASSERT(BankStable, (bank_held_q && !done2_q && !clear_i) |=> (bank_q == $past(bank_q)))

endmodule
