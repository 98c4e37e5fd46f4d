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
  localparam int unsigned MantW = WeightMantW + 1;
  localparam int unsigned WProdW = MantW + 1 + DiffW;
  localparam int unsigned DiffLowW = DiffW / 2;
  localparam int unsigned DiffHighW = DiffW - DiffLowW;
  localparam int unsigned PartLowW = MantW + DiffLowW + 2;
  localparam int unsigned PartHighW = MantW + 1 + DiffHighW;
  localparam int unsigned SpanW = 4;
  localparam int unsigned SumW = WProdW + SpanW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned LlrShiftBase = 38;
  localparam int unsigned SatCountW = 5;
  localparam int signed LlrMax = 127;
  localparam int unsigned Stages = 6;
  localparam int unsigned BufferDepth = Stages + 2;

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

  // Result of the datapath for one item
  typedef struct packed {
    logic [1:0][MaxQm-1:0][LlrW-1:0] llr;
    logic [SatCountW-1:0]            sat_count;
  } result_t;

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

  // Item fields held in the output buffer
  logic                                    meta_ready;
  logic                                    meta_valid;
  meta_t                                   meta_in;
  meta_t                                   meta_out;

  // Results in item order
  logic                                    result_valid;
  logic                                    result_ready;
  result_t                                 result_in;
  result_t                                 result_out;
  logic                                    pop;

  // Pipeline valid bits
  logic                                    take;
  logic        [   Stages-1:0]             valid_d;
  logic        [   Stages-1:0]             valid_q;

  // Stage 1: scaled symbol
  logic signed [    ProdW-1:0]             prod_d       [Layers][Dims];
  logic signed [    ProdW-1:0]             prod_q       [Layers][Dims];
  logic        [          1:0][ MantW-1:0] mant1_d;
  logic        [          1:0][ MantW-1:0] mant1_q;
  logic        [          1:0][ShiftW-1:0] shift1_d;
  logic        [          1:0][ShiftW-1:0] shift1_q;
  logic        [   OrderW-1:0]             order_d;
  logic        [   OrderW-1:0]             order_q;
  logic                                    symbol_q;
  logic                                    two_layers_q;

  // Stage 2: distance terms per bit
  logic signed [    DiffW-1:0]             diff_d       [Layers][Dims] [DimBits];
  logic signed [    DiffW-1:0]             diff_q       [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]             span2_d      [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]             span2_q      [Layers][Dims] [DimBits];
  logic        [          1:0][ MantW-1:0] mant2_q;
  logic        [          1:0][ShiftW-1:0] shift2_q;

  // Stage 3: partial products of the weighted terms
  logic signed [ PartLowW-1:0]             part_low_d   [Layers][Dims] [DimBits];
  logic signed [ PartLowW-1:0]             part_low_q   [Layers][Dims] [DimBits];
  logic signed [PartHighW-1:0]             part_high_d  [Layers][Dims] [DimBits];
  logic signed [PartHighW-1:0]             part_high_q  [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]             span3_q      [Layers][Dims] [DimBits];
  logic        [          1:0][ShiftW-1:0] shift3_q;

  // Stage 4: weighted terms
  logic signed [   WProdW-1:0]             wprod_d      [Layers][Dims] [DimBits];
  logic signed [   WProdW-1:0]             wprod_q      [Layers][Dims] [DimBits];
  logic        [    SpanW-1:0]             span4_q      [Layers][Dims] [DimBits];
  logic        [          1:0][ShiftW-1:0] shift4_q;

  // Stage 5: weighted terms times the level distance
  logic signed [     SumW-1:0]             scaled_d     [Layers][Dims] [DimBits];
  logic signed [     SumW-1:0]             scaled_q     [Layers][Dims] [DimBits];
  logic        [          1:0][ShiftW-1:0] shift5_q;

  // Stage 6: clamped LLRs
  logic        [     LlrW-1:0]             llr_d        [Layers][Dims] [DimBits];
  logic        [     LlrW-1:0]             llr_q        [Layers][Dims] [DimBits];
  logic                                    sat_d        [Layers][Dims] [DimBits];
  logic                                    sat_q        [Layers][Dims] [DimBits];

  // Reserve an output entry for every item taken, because the pipeline never
  // stalls. An entry is held for Stages + 1 cycles at full rate and the free
  // count is seen one cycle late, so BufferDepth is Stages + 2.
  assign meta_in = '{
          kind: item_i.kind,
          slot: item_i.slot,
          eoj: item_i.eoj,
          blk_last: item_i.blk_last,
          re_last: item_i.re_last,
          prb: item_i.prb,
          sym: item_i.sym,
          occ: item_i.occ,
          re: item_i.re,
          lpair: item_i.lpair,
          two_layers: item_i.two_layers,
          report: item_i.report,
          singular: item_i.singular,
          floored: item_i.floored
      };

  oyx_fifo #(
      .T    (meta_t),
      .Depth(BufferDepth)
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (item_valid_i),
      .in_ready_o (meta_ready),
      .in_data_i  (meta_in),
      .out_valid_o(meta_valid),
      .out_ready_i(pop),
      .out_data_o (meta_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed here
      .level_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign item_ready_o = meta_ready;
  assign take = item_valid_i && meta_ready;

  // Advance the valid bits
  assign valid_d = clear_i ? '0 : {valid_q[Stages-2:0], take};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Scale the symbol to units of 2^-8 A
  always_comb begin
    logic [ScaleW-1:0] scale;
    order_d = OrderW'(ctx_i[item_i.slot].qm[DimW-1:1] - 1'b1);
    scale   = ScaleKq[order_d];
    for (int j = 0; j < Layers; j++) begin
      prod_d[j][0] = item_i.x[j].re * $signed(scale);
      prod_d[j][1] = item_i.x[j].im * $signed(scale);
    end
  end

  // Restore the leading one of each weight mantissa and turn its exponent
  // into a shift, one less than the rounding shift
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      mant1_d[j]  = {item_i.weight[j].exp != '0, item_i.weight[j].mant};
      shift1_d[j] = ShiftW'(LlrShiftBase) - ShiftW'(item_i.weight[j].exp);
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

          enable = symbol_q && (i <= 32'(order_q)) && (j == 0 || two_layers_q);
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
          part_low_d[j][d][i] = $signed({1'b0, mant2_q[j]}) *
              $signed({1'b0, diff_q[j][d][i][DiffLowW-1:0]});
          part_high_d[j][d][i] = $signed({1'b0, mant2_q[j]}) *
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

  // Scale by the level distance
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      for (int d = 0; d < Dims; d++) begin
        for (int i = 0; i < DimBits; i++) begin
          scaled_d[j][d][i] = SumW'(wprod_q[j][d][i] * $signed({1'b0, span4_q[j][d][i]}));
        end
      end
    end
  end

  // Shift by the weight exponent, round and clamp
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      for (int d = 0; d < Dims; d++) begin
        for (int i = 0; i < DimBits; i++) begin
          logic signed [SumW-1:0] shifted;
          logic signed [SumW-1:0] pre;
          shifted = scaled_q[j][d][i] >>> shift5_q[j];
          pre = (shifted + SumW'(1)) >>> 1;
          if (pre > SumW'(LlrMax)) begin
            llr_d[j][d][i] = LlrW'(LlrMax);
            sat_d[j][d][i] = 1'b1;
          end else if (pre < -SumW'(LlrMax)) begin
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
    result_in = '0;
    count     = '0;
    for (int j = 0; j < Layers; j++) begin
      for (int i = 0; i < DimBits; i++) begin
        for (int d = 0; d < Dims; d++) begin
          result_in.llr[j][2*i+d] = llr_q[j][d][i];
          count = count + SatCountW'(sat_q[j][d][i]);
        end
      end
    end
    result_in.sat_count = count;
  end

  // Load every stage each cycle, its valid bit tells whether it holds an item
  always_ff @(posedge clk_i) begin
    prod_q       <= prod_d;
    mant1_q      <= mant1_d;
    shift1_q     <= shift1_d;
    order_q      <= order_d;
    symbol_q     <= (item_i.kind == ITEM_SYMBOL);
    two_layers_q <= item_i.two_layers;
    diff_q       <= diff_d;
    span2_q      <= span2_d;
    mant2_q      <= mant1_q;
    shift2_q     <= shift1_q;
    part_low_q   <= part_low_d;
    part_high_q  <= part_high_d;
    span3_q      <= span2_q;
    shift3_q     <= shift2_q;
    wprod_q      <= wprod_d;
    span4_q      <= span3_q;
    shift4_q     <= shift3_q;
    scaled_q     <= scaled_d;
    shift5_q     <= shift4_q;
    llr_q        <= llr_d;
    sat_q        <= sat_d;
  end

  oyx_fifo #(
      .T    (result_t),
      .Depth(BufferDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (valid_q[Stages-1]),
      .in_ready_o (result_ready),
      .in_data_i  (result_in),
      .out_valid_o(result_valid),
      .out_ready_i(pop),
      .out_data_o (result_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed here
      .level_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Join the item fields with their result
  assign pop         = result_valid && llr_ready_i;
  assign llr_valid_o = result_valid;

  always_comb begin
    llr_o            = '0;
    llr_o.kind       = meta_out.kind;
    llr_o.slot       = meta_out.slot;
    llr_o.eoj        = meta_out.eoj;
    llr_o.blk_last   = meta_out.blk_last;
    llr_o.re_last    = meta_out.re_last;
    llr_o.prb        = meta_out.prb;
    llr_o.sym        = meta_out.sym;
    llr_o.occ        = meta_out.occ;
    llr_o.re         = meta_out.re;
    llr_o.lpair      = meta_out.lpair;
    llr_o.two_layers = meta_out.two_layers;
    llr_o.report     = meta_out.report;
    llr_o.singular   = meta_out.singular;
    llr_o.floored    = meta_out.floored;
    llr_o.llr        = result_out.llr;
    llr_o.sat_count  = result_out.sat_count;
  end

  // Handshake checks, relaxed by a clear
  logic item_stalled;
  logic llr_stalled;

  assign item_stalled = item_valid_i && !item_ready_o && !clear_i;
  assign llr_stalled  = llr_valid_o && !llr_ready_i && !clear_i;

  `OYX_ASSERT(ItemHeld, item_stalled |=> clear_i || (item_valid_i && $stable(item_i)))
  `OYX_ASSERT(LlrHeld, llr_stalled |=> clear_i || (llr_valid_o && $stable(llr_o)))
  `OYX_ASSERT(QmValid, take |-> (ctx_i[item_i.slot].qm inside {4'd2, 4'd4, 4'd6, 4'd8}))

  // Buffer space checks
  `OYX_ASSERT(ResultFifoNoOverflow, valid_q[Stages-1] |-> result_ready)
  `OYX_ASSERT(ResultHasItem, result_valid |-> meta_valid)

endmodule
