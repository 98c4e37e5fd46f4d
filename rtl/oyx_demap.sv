// Demapper

`include "oyx_assert.svh"

module oyx_demap
  import oyx_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  job_ctx_t  [NumSlots-1:0] ctx_i,
    input  logic                     item_valid_i,
    input  eq_item_t                 item_i,
    output logic                     item_ready_o,
    output logic                     llr_valid_o,
    output llr_item_t                llr_o,
    input  logic                     llr_ready_i
);

  localparam int unsigned Layers = 2;
  localparam int unsigned Dims = 2;
  localparam int unsigned DimBits = MaxQm / 2;
  localparam int unsigned Orders = 4;
  localparam int unsigned OrderW = 2;
  localparam int unsigned Bins = 16;
  localparam int unsigned BinW = 4;
  localparam int unsigned BinShift = 8;
  localparam int unsigned ScaleW = 16;
  localparam int unsigned ProdW = XW + ScaleW;
  localparam int unsigned ZShift = 11;
  localparam int unsigned ZW = ProdW - ZShift + 1;
  localparam int unsigned DiffW = 20;
  localparam int unsigned WProdW = WeightW + 1 + DiffW;
  localparam int unsigned DiffLowW = DiffW / 2;
  localparam int unsigned DiffHighW = DiffW - DiffLowW;
  localparam int unsigned PartLowW = WeightW + DiffLowW + 2;
  localparam int unsigned PartHighW = WeightW + 1 + DiffHighW;
  localparam int unsigned SpanW = 4;
  localparam int unsigned SumW = WProdW + SpanW;
  localparam int unsigned LlrShift = 14;
  localparam int unsigned PreW = SumW - LlrShift;
  localparam int unsigned SatCountW = 5;
  localparam int signed LlrMax = 127;

  // Nearest levels of one bit for one bin of |z|, in units of 256 per bin
  typedef struct packed {
    logic             flip;
    logic [SpanW-1:0] span;
    logic [SpanW-1:0] mid;
  } rule_t;

  typedef rule_t [Orders-1:0][DimBits-1:0][Bins-1:0] rule_table_t;

  // Item fields that pass through
  typedef struct packed {
    item_kind_e              kind;
    slot_t                   slot;
    logic                    eoj;
    logic                    blk_last;
    logic                    re_last;
    logic [PrbW-1:0]         prb;
    logic [SymW-1:0]         sym;
    logic                    occ;
    logic [ReW-1:0]          re;
    logic [1:0]              lpair;
    logic                    two_layers;
    logic [1:0][ReportW-1:0] report;
    logic                    singular;
    logic                    floored;
  } meta_t;

  // Magnitude of the PAM level whose bits c1, c2, ... are bits 1 and up of
  // code, with the given number of bits per dimension
  function automatic int pam_magnitude(int bits, int code);
    int value;
    value = 1;
    for (int j = bits - 1; j >= 1; j--) begin
      if (((code >> j) & 1) != 0) begin
        value = (1 << (bits - j)) + value;
      end else begin
        value = (1 << (bits - j)) - value;
      end
    end
    return value;
  endfunction

  // Tabulate the nearest magnitude with each bit value at the centre of
  // every bin. Every decision threshold lies on a multiple of 256, so the
  // whole bin shares the centre's levels, and a tie gives equal distances.
  function automatic rule_table_t build_rules();
    rule_table_t rules;
    rules = '0;
    for (int order = 0; order < Orders; order++) begin
      int bits;
      bits = order + 1;
      for (int i = 0; i < bits; i++) begin
        for (int bin = 0; bin < Bins; bin++) begin
          int u;
          int best0;
          int best1;
          int near0;
          int near1;
          u     = 256 * bin + 128;
          best0 = -1;
          best1 = -1;
          near0 = 0;
          near1 = 0;
          for (int code = 0; code < (1 << bits); code += 2) begin
            int mag;
            int energy;
            mag = pam_magnitude(bits, code);
            energy = (u - 256 * mag) * (u - 256 * mag);
            if (i == 0 || ((code >> i) & 1) == 0) begin
              if (best0 < 0 || energy < best0) begin
                best0 = energy;
                near0 = mag;
              end
            end else begin
              if (best1 < 0 || energy < best1) begin
                best1 = energy;
                near1 = mag;
              end
            end
          end

          // The sign bit pairs the nearest level with -1
          if (i == 0) begin
            near1 = -1;
          end
          rules[order][i][bin].flip = (near0 < near1);
          rules[order][i][bin].span = SpanW'((near0 > near1) ? (near0 - near1) / 2 : (near1 - near0) / 2);
          rules[order][i][bin].mid = SpanW'((near0 + near1) / 2);
        end
      end
    end
    return rules;
  endfunction

  localparam rule_table_t Rules = build_rules();

  // 1/A in units of 2^-11 for QPSK, 16-QAM, 64-QAM and 256-QAM
  localparam logic [Orders-1:0][ScaleW-1:0] ScaleKq = {16'd26703, 16'd13273, 16'd6476, 16'd2896};

  // Input buffer
  logic                                     in_valid;
  logic                                     in_ready;
  eq_item_t                                 in_item;

  // Pipeline
  logic                                     advance;
  logic        [          4:0]              valid_d;
  logic        [          4:0]              valid_q;
  meta_t       [          4:0]              meta_d;
  meta_t       [          4:0]              meta_q;
  logic                                     out_valid_d;
  logic                                     out_valid_q;
  llr_item_t                                out_d;
  llr_item_t                                out_q;

  // Stage 1: scaled symbol
  logic signed [    ProdW-1:0]              prod_d      [Layers][Dims];
  logic signed [    ProdW-1:0]              prod_q      [Layers][Dims];
  logic        [          1:0][WeightW-1:0] weight1_d;
  logic        [          1:0][WeightW-1:0] weight1_q;
  logic        [   OrderW-1:0]              order_d;
  logic        [   OrderW-1:0]              order_q;

  // Stage 2: distance terms per bit
  logic signed [    DiffW-1:0]              diff_d      [Layers][Dims] [DimBits];
  logic signed [    DiffW-1:0]              diff_q      [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]              span2_d     [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]              span2_q     [Layers][Dims] [DimBits];
  logic        [          1:0][WeightW-1:0] weight2_q;

  // Stage 3: partial products of the weighted terms
  logic signed [ PartLowW-1:0]              part_low_d  [Layers][Dims] [DimBits];
  logic signed [ PartLowW-1:0]              part_low_q  [Layers][Dims] [DimBits];
  logic signed [PartHighW-1:0]              part_high_d [Layers][Dims] [DimBits];
  logic signed [PartHighW-1:0]              part_high_q [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]              span3_q     [Layers][Dims] [DimBits];

  // Stage 4: weighted terms
  logic signed [   WProdW-1:0]              wprod_d     [Layers][Dims] [DimBits];
  logic signed [   WProdW-1:0]              wprod_q     [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]              span4_q     [Layers][Dims] [DimBits];

  // Stage 5: clamped LLRs
  logic        [     LlrW-1:0]              llr_d       [Layers][Dims] [DimBits];
  logic        [     LlrW-1:0]              llr_q       [Layers][Dims] [DimBits];
  logic                                     sat_d       [Layers][Dims] [DimBits];
  logic                                     sat_q       [Layers][Dims] [DimBits];

  oyx_fifo #(
      .T    (eq_item_t),
      .Depth(2)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (item_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (item_i),
      .out_valid_o(in_valid),
      .out_ready_i(advance),
      .out_data_o (in_item),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed here
      .level_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign item_ready_o = in_ready;
  assign advance = !out_valid_q || llr_ready_i;

  // Advance the valid bits and the pass-through fields
  always_comb begin
    valid_d     = valid_q;
    meta_d      = meta_q;
    out_valid_d = out_valid_q;

    if (advance) begin
      valid_d              = {valid_q[3:0], in_valid};

      meta_d[0].kind       = in_item.kind;
      meta_d[0].slot       = in_item.slot;
      meta_d[0].eoj        = in_item.eoj;
      meta_d[0].blk_last   = in_item.blk_last;
      meta_d[0].re_last    = in_item.re_last;
      meta_d[0].prb        = in_item.prb;
      meta_d[0].sym        = in_item.sym;
      meta_d[0].occ        = in_item.occ;
      meta_d[0].re         = in_item.re;
      meta_d[0].lpair      = in_item.lpair;
      meta_d[0].two_layers = in_item.two_layers;
      meta_d[0].report     = in_item.report;
      meta_d[0].singular   = in_item.singular;
      meta_d[0].floored    = in_item.floored;
      meta_d[4:1]          = meta_q[3:0];

      out_valid_d          = valid_q[4];
    end

    if (clear_i) begin
      valid_d     = '0;
      out_valid_d = 1'b0;
    end
  end

  // Scale the symbol to units of 2^-8 A
  always_comb begin
    logic [ScaleW-1:0] scale;
    order_d   = OrderW'(ctx_i[in_item.slot].qm[DimW-1:1] - 1'b1);
    scale     = ScaleKq[order_d];
    weight1_d = in_item.weight;
    for (int j = 0; j < Layers; j++) begin
      prod_d[j][0] = in_item.x[j].re * $signed(scale);
      prod_d[j][1] = in_item.x[j].im * $signed(scale);
    end
  end

  // Form each bit's distance term from the rule of its bin
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      for (int d = 0; d < Dims; d++) begin
        logic signed [  ZW-1:0] z;
        logic                   neg;
        logic        [  ZW-1:0] folded;
        logic        [BinW-1:0] bin;

        // Round z and fold it, one below |z| when negative
        z = ZW'(prod_q[j][d] >>> ZShift) + ZW'(prod_q[j][d][ZShift-1]);
        neg = z[ZW-1];
        folded = neg ? ~z : z;
        bin = (|folded[ZW-1:BinShift+BinW]) ? BinW'(Bins - 1) : folded[BinShift+:BinW];

        for (int i = 0; i < DimBits; i++) begin
          rule_t                   rule;
          logic                    positive;
          logic signed [DiffW-1:0] level;
          logic signed [DiffW-1:0] sum;
          logic                    enable;

          rule = Rules[order_q][i][bin];
          positive = (i == 0) ? !neg : !rule.flip;

          // Add the midpoint with the sign that gives s (|z| - 256 mid), in
          // the width of the result because |z| stays below 2^19
          level = DiffW'({rule.mid, BinShift'(0)});
          if (positive) begin
            sum = folded[DiffW-1:0] - level + DiffW'(neg);
          end else begin
            sum = ~folded[DiffW-1:0] + level + DiffW'(!neg);
          end

          enable = valid_q[0] && (meta_q[0].kind == ITEM_SYMBOL) && (i <= 32'(order_q))
                && (j == 0 || meta_q[0].two_layers);
          diff_d[j][d][i] = enable ? sum : '0;
          span2_d[j][d][i] = rule.span;
        end
      end
    end
  end

  // Weight each term over two stages, by the low and high halves of the term
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      for (int d = 0; d < Dims; d++) begin
        for (int i = 0; i < DimBits; i++) begin
          part_low_d[j][d][i] = $signed({1'b0, weight2_q[j]}) *
              $signed({1'b0, diff_q[j][d][i][DiffLowW-1:0]});
          part_high_d[j][d][i] = $signed({1'b0, weight2_q[j]}) *
              $signed(diff_q[j][d][i][DiffW-1:DiffLowW]);
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      for (int d = 0; d < Dims; d++) begin
        for (int i = 0; i < DimBits; i++) begin
          wprod_d[j][d][i] = (WProdW'(part_high_q[j][d][i]) <<< DiffLowW) +
              WProdW'(part_low_q[j][d][i]);
        end
      end
    end
  end

  // Scale by the level distance, round and clamp
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      for (int d = 0; d < Dims; d++) begin
        for (int i = 0; i < DimBits; i++) begin
          logic signed [SumW-1:0] sum;
          logic signed [PreW-1:0] pre;
          sum = wprod_q[j][d][i] * $signed({1'b0, span4_q[j][d][i]}) + SumW'(2 ** (LlrShift - 1));
          pre = PreW'(sum >>> LlrShift);
          if (pre > PreW'(LlrMax)) begin
            llr_d[j][d][i] = LlrW'(LlrMax);
            sat_d[j][d][i] = 1'b1;
          end else if (pre < -PreW'(LlrMax)) begin
            llr_d[j][d][i] = LlrW'(-LlrMax);
            sat_d[j][d][i] = 1'b1;
          end else begin
            llr_d[j][d][i] = pre[LlrW-1:0];
            sat_d[j][d][i] = 1'b0;
          end
        end
      end
    end
  end

  // Order the LLRs as b(0), b(1), ... and count saturations
  always_comb begin
    logic [SatCountW-1:0] count;
    out_d = out_q;
    count = '0;
    if (advance) begin
      out_d            = '0;
      out_d.kind       = meta_q[4].kind;
      out_d.slot       = meta_q[4].slot;
      out_d.eoj        = meta_q[4].eoj;
      out_d.blk_last   = meta_q[4].blk_last;
      out_d.re_last    = meta_q[4].re_last;
      out_d.prb        = meta_q[4].prb;
      out_d.sym        = meta_q[4].sym;
      out_d.occ        = meta_q[4].occ;
      out_d.re         = meta_q[4].re;
      out_d.lpair      = meta_q[4].lpair;
      out_d.two_layers = meta_q[4].two_layers;
      out_d.report     = meta_q[4].report;
      out_d.singular   = meta_q[4].singular;
      out_d.floored    = meta_q[4].floored;
      for (int j = 0; j < Layers; j++) begin
        for (int i = 0; i < DimBits; i++) begin
          for (int d = 0; d < Dims; d++) begin
            out_d.llr[j][2*i+d] = llr_q[j][d][i];
            count = count + SatCountW'(sat_q[j][d][i]);
          end
        end
      end
      out_d.sat_count = count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q     <= valid_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q <= meta_d;
    out_q  <= out_d;
    if (advance) begin
      prod_q      <= prod_d;
      weight1_q   <= weight1_d;
      order_q     <= order_d;
      diff_q      <= diff_d;
      span2_q     <= span2_d;
      weight2_q   <= weight1_q;
      part_low_q  <= part_low_d;
      part_high_q <= part_high_d;
      span3_q     <= span2_q;
      wprod_q     <= wprod_d;
      span4_q     <= span3_q;
      llr_q       <= llr_d;
      sat_q       <= sat_d;
    end
  end

  assign llr_valid_o = out_valid_q;
  assign llr_o       = out_q;

  // Handshake checks, relaxed by a clear
  logic item_stalled;
  logic llr_stalled;

  assign item_stalled = item_valid_i && !item_ready_o && !clear_i;
  assign llr_stalled  = llr_valid_o && !llr_ready_i && !clear_i;

  `OYX_ASSERT(ItemHeld, item_stalled |=> clear_i || (item_valid_i && $stable(item_i)))
  `OYX_ASSERT(LlrHeld, llr_stalled |=> clear_i || (llr_valid_o && $stable(llr_o)))
  `OYX_ASSERT(QmValid, in_valid |-> (ctx_i[in_item.slot].qm inside {4'd2, 4'd4, 4'd6, 4'd8}))

endmodule
