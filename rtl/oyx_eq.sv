// Equalizer

`include "oyx_assert.svh"

module oyx_eq
  import oyx_pkg::*;
#(
    // Layers the MAC array serves per cycle, 2 for the product and 1 for a
    // half-size array that takes two cycles per layer pair
    parameter int unsigned LayersPerCycle = 2
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  job_shape_t      [NumSlots-1:0]                shape_i,
    input  interp_weights_t [NumSlots-1:0]                weights_i,
    input  logic                                          pair_valid_i,
    input  eq_pair_t                                      pair_i,
    output logic                                          pair_ready_o,
    output logic                                          bank_release_o,
    output logic                                          fbuf_rd_en_o,
    output fbuf_rd_addr_t                                 fbuf_rd_addr_o,
    input  cplx16_t         [  2*MaxM-1:0]                fbuf_rd_data_i,
    input  layer_info_t     [NumBanks-1:0][1:0][MaxN-1:0] fbuf_info_i,
    input  logic            [NumBanks-1:0][1:0]           fbuf_singular_i,
    input  logic            [NumBanks-1:0][1:0]           fbuf_floored_i,
    input  logic                                          iq_beat_valid_i,
    input  rd_beat_t                                      iq_beat_i,
    output logic            [         5:0]                iq_credit_o,
    output logic                                          item_valid_o,
    output eq_item_t                                      item_o,
    input  logic                                          item_ready_i,
    output logic                                          busy_o
);

  localparam int unsigned IqLevelW = $clog2(IqBufBeats + 1);
  localparam int unsigned SamplePosW = $clog2(RePerPrb * MaxM);
  localparam int unsigned BlockBeatsW = $clog2(IqBlockBeats + 1);
  localparam int unsigned PitchW = DimW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned CreditW = 6;
  localparam int unsigned MacStages = 6;

  // Give every item in flight its own output FIFO entry, one for the read
  // stage and each MAC stage and one more for the cycle a credit takes back
  localparam int unsigned OutDepth = MacStages + 3;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);
  localparam logic [ReW-1:0] LastRe = ReW'(RePerPrb - 1);

  // An RE of more than 8 antennas takes two beats
  localparam bit TwoBeatRe = (MaxM > SamplesPerBeat);

  // Shift of the equalizer sum for a row exponent X is 15 - X, limited to
  // the range in which the result still changes
  localparam int signed ShiftBias = 15;
  localparam int signed ShiftMax = 52;

  typedef enum logic {
    PHASE_SINR   = 1'b0,
    PHASE_SYMBOL = 1'b1
  } phase_e;

  // Item fields that travel with the datapath, the symbols still zero
  typedef struct packed {
    eq_item_t item;
    logic     mac;
    logic     half;
    logic     hold;
  } meta_t;

  // Fields needed only while the RAM reads are in flight
  typedef struct packed {
    logic [2:0]                            offset;
    logic                                  swap;
    logic [MaxM-1:0]                       ant_mask;
    logic                                  half;
    logic [LayersPerCycle-1:0][ShiftW-1:0] shift;
    logic [BlockBeatsW-1:0]                free_beats;
    logic                                  pair_last;
  } read_t;

  // Pair in progress and its shape
  logic                                       active_d;
  logic                                       active_q;
  eq_pair_t                                   pair_d;
  eq_pair_t                                   pair_q;
  phase_e                                     phase_d;
  phase_e                                     phase_q;
  logic                                       task_d;
  logic                                       task_q;
  logic        [               1:0]           lpair_d;
  logic        [               1:0]           lpair_q;
  logic        [          SymW-1:0]           sym_d;
  logic        [          SymW-1:0]           sym_q;
  logic        [           ReW-1:0]           re_d;
  logic        [           ReW-1:0]           re_q;
  logic        [    SamplePosW-1:0]           sample_pos_d;
  logic        [    SamplePosW-1:0]           sample_pos_q;
  logic        [          MaxM-1:0]           ant_mask_d;
  logic        [          MaxM-1:0]           ant_mask_q;
  logic        [               1:0]           lpair_last_d;
  logic        [               1:0]           lpair_last_q;
  logic                                       odd_layers_d;
  logic                                       odd_layers_q;
  logic        [          SymW-1:0]           sym_last_d;
  logic        [          SymW-1:0]           sym_last_q;
  logic                                       two_occ_d;
  logic                                       two_occ_q;
  logic                                       interp_d;
  logic                                       interp_q;
  logic        [          SymW-1:0]           split_d;
  logic        [          SymW-1:0]           split_q;
  logic        [        PitchW-1:0]           pitch_d;
  logic        [        PitchW-1:0]           pitch_q;
  logic        [   BlockBeatsW-1:0]           block_beats_d;
  logic        [   BlockBeatsW-1:0]           block_beats_q;
  logic                                       half_d;
  logic                                       half_q;

  // Pipeline
  logic                                       read_valid_d;
  logic                                       read_valid_q;
  meta_t                                      read_meta_d;
  meta_t                                      read_meta_q;
  read_t                                      read_ctl_d;
  read_t                                      read_ctl_q;
  logic        [     MacStages-1:0]           pipe_valid_d;
  logic        [     MacStages-1:0]           pipe_valid_q;
  meta_t       [     MacStages-1:0]           pipe_meta_d;
  meta_t       [     MacStages-1:0]           pipe_meta_q;
  logic        [     OutLevelW-1:0]           pending_d;
  logic        [     OutLevelW-1:0]           pending_q;
  logic        [       CreditW-1:0]           credit_d;
  logic        [       CreditW-1:0]           credit_q;
  logic                                       release_d;
  logic                                       release_q;
  logic                                       busy_d;
  logic                                       busy_q;

  // Issue stage signals
  job_shape_t                                 shape;
  logic                                       unused;
  logic                                       accept;
  logic                                       issue;
  logic                                       can_issue;
  logic                                       split_item;
  logic                                       last_beat;
  logic                                       step;
  logic                                       lpair_done;
  logic                                       re_done;
  logic                                       sym_done;
  logic                                       task_done;
  logic                                       prb_done;
  logic                                       block_end;
  logic                                       block_free;
  logic                                       two_layers;
  logic                                       cur_task;
  logic        [    SamplePosW-4:0]           beat_index;
  logic                                       two_beats;
  logic                                       iq_rd_en;
  logic                                       iq_rd_swap;
  cplx16_t     [          MaxM-1:0]           iq_rd_data;
  logic                                       beat_ready;
  logic                                       mac_item;
  logic                                       sym_ready;
  logic                                       sym_release;
  logic                                       pair_accept;
  logic        [          MaxN-1:0][ExpW-1:0] sym_exp;
  cplx16_t     [        2*MaxM-1:0]           sym_rd_data;
  weight_t     [               1:0]           sym_rd_weight;
  layer_info_t [               1:0]           info;
  logic        [LayersPerCycle-1:0][ExpW-1:0] mac_exp;
  meta_t                                      issue_meta;
  read_t                                      issue_ctl;
  cplx16_t     [LayersPerCycle-1:0]           mac_x;
  cplx16_t                                    hold_x_q;
  meta_t                                      last_meta;
  logic                                       out_push;
  logic                                       out_ready;
  eq_item_t                                   out_item;
  logic                                       out_pop;
  logic        [     OutLevelW-1:0]           out_level;

  // Shape of the job of the offered pair
  assign shape = shape_i[pair_i.pair.slot];
  assign unused = ^{shape.qm, shape.irc};

  assign pair_ready_o = !active_q;
  assign accept = pair_valid_i && pair_ready_o;
  assign pair_accept = accept && !clear_i;

  // Position in the pair
  assign lpair_done = (lpair_q == lpair_last_q);
  assign re_done = (re_q == LastRe);
  assign sym_done = (sym_q == sym_last_q);
  assign task_done = task_q || !pair_q.pair.two_tasks;
  assign prb_done = task_done || two_occ_q;
  assign block_end = (phase_q == PHASE_SYMBOL) && lpair_done && re_done;

  // A killed pair carries no IQ blocks, so it neither waits for nor frees beats
  assign block_free = block_end && !pair_q.pair.killed;
  assign two_layers = !lpair_done || !odd_layers_q;

  // Occasion used by the current item
  always_comb begin
    if (phase_q == PHASE_SINR || !two_occ_q) begin
      cur_task = task_q;
    end else begin
      cur_task = (sym_q >= split_q);
    end
  end

  // Find the beat of the current RE, and its second beat at a pitch of 16
  assign beat_index = sample_pos_q[SamplePosW-1:3];
  assign two_beats  = TwoBeatRe && (pitch_q > PitchW'(SamplesPerBeat));

  // Wait for the beat of the current RE and the filter of its symbol
  assign mac_item   = (phase_q == PHASE_SYMBOL) && !pair_q.pair.killed;

  always_comb begin
    can_issue = active_q;
    if (mac_item && (!beat_ready || !sym_ready)) begin
      can_issue = 1'b0;
    end
  end

  // Issue only with a free entry in the output FIFO, so nothing behind the
  // issue stage ever waits. The second beat of a split item already owns one.
  assign issue = can_issue && ((pending_q < OutLevelW'(OutDepth)) || half_q) && !clear_i;

  // Split a layer pair with MAC work over two beats on a one-layer array
  assign split_item = (LayersPerCycle == 1) && (phase_q == PHASE_SYMBOL) &&
                      two_layers && !pair_q.pair.killed;
  assign last_beat = !split_item || half_q;
  assign step = issue && last_beat;

  // Look up the reports of the current layer pair in the bank, and the row
  // exponents in the symbol filter
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      info[j] = fbuf_info_i[pair_q.bank][cur_task][{lpair_q, 1'(j)}];
    end
    for (int j = 0; j < LayersPerCycle; j++) begin
      mac_exp[j] = sym_exp[{lpair_q, 1'((LayersPerCycle==1&&half_q)?1 : j)}];
    end
  end

  // Build the item fields
  always_comb begin
    issue_meta                        = '0;
    issue_meta.item.header.slot       = pair_q.pair.slot;
    issue_meta.item.header.prb        = pair_q.pair.prb + PrbW'(task_q && !two_occ_q);
    issue_meta.item.header.lpair      = lpair_q;
    issue_meta.item.header.two_layers = two_layers;

    if (phase_q == PHASE_SINR) begin
      issue_meta.item.header.kind     = ITEM_SINR;
      issue_meta.item.header.occ      = two_occ_q && cur_task;
      issue_meta.item.header.blk_last = lpair_done;
      issue_meta.item.header.singular = fbuf_singular_i[pair_q.bank][task_q];
      issue_meta.item.header.floored  = fbuf_floored_i[pair_q.bank][task_q];
      if (!pair_q.pair.killed) begin
        issue_meta.item.header.report[0] = info[0].report;
        if (two_layers) begin
          issue_meta.item.header.report[1] = info[1].report;
        end
      end
    end else begin
      issue_meta.item.header.kind     = ITEM_SYMBOL;
      issue_meta.item.header.occ      = two_occ_q && !interp_q && cur_task;
      issue_meta.item.header.sym      = sym_q;
      issue_meta.item.header.re       = re_q;
      issue_meta.item.header.re_last  = lpair_done;
      issue_meta.item.header.blk_last = block_end;
      issue_meta.item.header.eoj      = block_end && sym_done && prb_done && pair_q.pair.eoj;
      issue_meta.mac                  = !pair_q.pair.killed;
      issue_meta.half                 = half_q;
      issue_meta.hold                 = !last_beat;
    end
  end

  // Address the filter rows, the RE's beat and the row exponents
  always_comb begin
    issue_ctl            = '0;
    issue_ctl.offset     = sample_pos_q[2:0];
    issue_ctl.swap       = iq_rd_swap;
    issue_ctl.ant_mask   = ant_mask_q;
    issue_ctl.pair_last  = last_beat && block_end && sym_done && prb_done;
    issue_ctl.free_beats = (last_beat && block_free) ? block_beats_q : '0;
    issue_ctl.half       = half_q;
    for (int j = 0; j < LayersPerCycle; j++) begin
      logic signed [ExpW+1:0] shift;
      shift = (ExpW + 2)'(ShiftBias) - (ExpW + 2)'($signed(mac_exp[j]));
      if (shift < 0) begin
        issue_ctl.shift[j] = '0;
      end else if (shift > (ExpW + 2)'(ShiftMax)) begin
        issue_ctl.shift[j] = ShiftW'(ShiftMax);
      end else begin
        issue_ctl.shift[j] = shift[ShiftW-1:0];
      end
    end
  end

  // Step through SINR items, then symbols, REs and layer pairs
  always_comb begin
    active_d      = active_q;
    pair_d        = pair_q;
    phase_d       = phase_q;
    task_d        = task_q;
    lpair_d       = lpair_q;
    sym_d         = sym_q;
    re_d          = re_q;
    sample_pos_d  = sample_pos_q;
    ant_mask_d    = ant_mask_q;
    lpair_last_d  = lpair_last_q;
    odd_layers_d  = odd_layers_q;
    sym_last_d    = sym_last_q;
    two_occ_d     = two_occ_q;
    interp_d      = interp_q;
    split_d       = split_q;
    pitch_d       = pitch_q;
    block_beats_d = block_beats_q;
    half_d        = issue && !last_beat;

    if (accept) begin
      active_d     = 1'b1;
      pair_d       = pair_i;
      phase_d      = PHASE_SINR;
      task_d       = 1'b0;
      lpair_d      = '0;
      sym_d        = '0;
      re_d         = '0;
      sample_pos_d = '0;
      for (int m = 0; m < MaxM; m++) begin
        ant_mask_d[m] = (m < 32'(shape.m));
      end
      lpair_last_d = 2'((shape.n - 1'b1) >> 1);
      odd_layers_d = shape.n[0];
      sym_last_d   = shape.s - 1'b1;
      two_occ_d    = shape.two_occ;
      interp_d     = shape.interp;
      split_d      = shape.split;

      // Pad each RE to 1, 2, 4, 8 or 16 samples
      if (shape.m <= DimW'(1)) begin
        pitch_d       = PitchW'(1);
        block_beats_d = BlockBeatsW'(iq_block_beats(1));
      end else if (shape.m <= DimW'(2)) begin
        pitch_d       = PitchW'(2);
        block_beats_d = BlockBeatsW'(iq_block_beats(2));
      end else if (shape.m <= DimW'(4)) begin
        pitch_d       = PitchW'(4);
        block_beats_d = BlockBeatsW'(iq_block_beats(4));
      end else if (!TwoBeatRe || (shape.m <= DimW'(SamplesPerBeat))) begin
        pitch_d       = PitchW'(SamplesPerBeat);
        block_beats_d = BlockBeatsW'(iq_block_beats(SamplesPerBeat));
      end else begin
        pitch_d       = PitchW'(2 * SamplesPerBeat);
        block_beats_d = BlockBeatsW'(iq_block_beats(2 * SamplesPerBeat));
      end
    end else if (step) begin
      if (!lpair_done) begin
        lpair_d = lpair_q + 1'b1;
      end else begin
        lpair_d = '0;
        if (phase_q == PHASE_SINR) begin
          if (!task_done) begin
            task_d = 1'b1;
          end else begin
            phase_d = PHASE_SYMBOL;
            task_d  = 1'b0;
          end
        end else if (!re_done) begin
          re_d         = re_q + 1'b1;
          sample_pos_d = sample_pos_q + SamplePosW'(pitch_q);
        end else begin
          re_d         = '0;
          sample_pos_d = '0;
          if (!sym_done) begin
            sym_d = sym_q + 1'b1;
          end else begin
            sym_d = '0;
            if (!prb_done) begin
              task_d = 1'b1;
            end else begin
              active_d = 1'b0;
            end
          end
        end
      end
    end

    if (clear_i) begin
      active_d = 1'b0;
      half_d   = 1'b0;
    end
  end

  // Move every item one stage per cycle. The weights of a symbol item come
  // with its filter rows, from the read of the symbol filter.
  always_comb begin
    read_valid_d = issue;
    read_meta_d  = issue_meta;
    read_ctl_d   = issue_ctl;
    pipe_valid_d = {pipe_valid_q[MacStages-2:0], read_valid_q};
    pipe_meta_d  = {pipe_meta_q[MacStages-2:0], read_meta_q};
    if (read_meta_q.mac) begin
      pipe_meta_d[0].item.weight[0] = sym_rd_weight[0];
      if (read_meta_q.item.header.two_layers) begin
        pipe_meta_d[0].item.weight[1] = sym_rd_weight[1];
      end
    end

    if (clear_i) begin
      read_valid_d = 1'b0;
      pipe_valid_d = '0;
    end
  end

  // Fill in the symbols of the finished item
  assign last_meta = pipe_meta_q[MacStages-1];
  assign out_push  = pipe_valid_q[MacStages-1] && !last_meta.hold;

  always_comb begin
    out_item = last_meta.item;
    if (last_meta.mac) begin
      if (LayersPerCycle == 1) begin
        out_item.x[0] = last_meta.half ? hold_x_q : mac_x[0];
        out_item.x[1] = last_meta.half ? mac_x[0] : '0;
      end else begin
        out_item.x[0] = mac_x[0];
        out_item.x[1] = last_meta.item.header.two_layers ? mac_x[LayersPerCycle-1] : '0;
      end
    end
  end

  // Keep the first layer of a split item until its second arrives
  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[MacStages-1] && last_meta.hold) begin
      hold_x_q <= mac_x[0];
    end
  end

  oyx_fifo #(
      .T    (eq_item_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_item),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .level_o    (out_level)
  );

  assign out_pop = item_valid_o && item_ready_i;

  // Count the items that hold a FIFO entry
  always_comb begin
    pending_d = pending_q + OutLevelW'(issue && !half_q) - OutLevelW'(out_pop);
    if (clear_i) begin
      pending_d = '0;
    end
  end

  // Free the beats and the bank once their last read is captured
  always_comb begin
    credit_d  = '0;
    release_d = 1'b0;
    if (read_valid_q && !clear_i) begin
      credit_d  = CreditW'(read_ctl_q.free_beats);
      release_d = read_ctl_q.pair_last;
    end
  end

  assign busy_d = issue && (phase_q == PHASE_SYMBOL) && !pair_q.pair.killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      phase_q      <= PHASE_SINR;
      task_q       <= 1'b0;
      lpair_q      <= '0;
      sym_q        <= '0;
      re_q         <= '0;
      sample_pos_q <= '0;
      half_q       <= 1'b0;
      read_valid_q <= 1'b0;
      pipe_valid_q <= '0;
      pending_q    <= '0;
      credit_q     <= '0;
      release_q    <= 1'b0;
      busy_q       <= 1'b0;
    end else begin
      active_q     <= active_d;
      phase_q      <= phase_d;
      task_q       <= task_d;
      lpair_q      <= lpair_d;
      sym_q        <= sym_d;
      re_q         <= re_d;
      sample_pos_q <= sample_pos_d;
      half_q       <= half_d;
      read_valid_q <= read_valid_d;
      pipe_valid_q <= pipe_valid_d;
      pending_q    <= pending_d;
      credit_q     <= credit_d;
      release_q    <= release_d;
      busy_q       <= busy_d;
    end
  end

  // Shape and item fields are only used under the valid bits above
  always_ff @(posedge clk_i) begin
    pair_q        <= pair_d;
    ant_mask_q    <= ant_mask_d;
    lpair_last_q  <= lpair_last_d;
    odd_layers_q  <= odd_layers_d;
    sym_last_q    <= sym_last_d;
    two_occ_q     <= two_occ_d;
    interp_q      <= interp_d;
    split_q       <= split_d;
    pitch_q       <= pitch_d;
    block_beats_q <= block_beats_d;
    read_meta_q   <= read_meta_d;
    read_ctl_q    <= read_ctl_d;
    pipe_meta_q   <= pipe_meta_d;
  end

  // Fill the symbol filters from the bank
  logic sym_rd_en;

  oyx_eq_interp u_interp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .shape_i        (shape_i),
      .weights_i      (weights_i),
      .pair_valid_i   (pair_valid_i),
      .pair_i         (pair_i),
      .pair_accept_i  (pair_accept),
      .fbuf_rd_en_o   (fbuf_rd_en_o),
      .fbuf_rd_addr_o (fbuf_rd_addr_o),
      .fbuf_rd_data_i (fbuf_rd_data_i),
      .fbuf_info_i    (fbuf_info_i),
      .sym_ready_o    (sym_ready),
      .sym_exp_o      (sym_exp),
      .sym_rd_en_i    (sym_rd_en),
      .sym_rd_lpair_i (lpair_q),
      .sym_rd_data_o  (sym_rd_data),
      .sym_rd_weight_o(sym_rd_weight),
      .sym_release_i  (sym_release)
  );

  // Read the symbol filter rows and the IQ beat once, at issue, and free the
  // symbol filter after the last item of its symbol

  assign sym_rd_en   = issue && issue_meta.mac;
  assign sym_release = step && block_end && !pair_q.pair.killed;
  assign iq_rd_en    = sym_rd_en;

  oyx_eq_iqbuf #(
      .IndexW(SamplePosW - 3)
  ) u_iqbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .iq_beat_valid_i(iq_beat_valid_i),
      .iq_beat_i      (iq_beat_i),
      .free_i         (step && block_free),
      .free_beats_i   (block_beats_q),
      .pair_slot_i    (pair_q.pair.slot),
      .index_i        (beat_index),
      .two_beats_i    (two_beats),
      .ready_o        (beat_ready),
      .rd_en_i        (iq_rd_en),
      .rd_swap_o      (iq_rd_swap),
      .rd_data_o      (iq_rd_data)
  );

  oyx_eq_mac #(
      .ShiftW(ShiftW),
      .Stages(MacStages),
      .Layers(LayersPerCycle)
  ) u_mac (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .coef_i    (sym_rd_data),
      .samples_i (iq_rd_data),
      .swap_i    (read_ctl_q.swap),
      .offset_i  (read_ctl_q.offset),
      .ant_mask_i(read_ctl_q.ant_mask),
      .half_i    (read_ctl_q.half),
      .shift_i   (read_ctl_q.shift),
      .x_o       (mac_x)
  );

  assign iq_credit_o    = credit_q;
  assign bank_release_o = release_q;
  assign busy_o         = busy_q;

  // Count beats held in the buffer and pairs not yet released, for the
  // checks only
`ifndef SYNTHESIS
  logic [IqLevelW:0] held_q;
  logic              hold_open_q;
  logic [       3:0] first_beats;
  logic [       1:0] open_pairs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      open_pairs_q <= '0;
      hold_open_q  <= 1'b0;
    end else if (clear_i) begin
      held_q       <= '0;
      open_pairs_q <= '0;
      hold_open_q  <= 1'b0;
    end else begin
      if (pipe_valid_q[MacStages-1]) begin
        hold_open_q <= last_meta.hold;
      end
      held_q       <= held_q + (IqLevelW + 1)'(iq_beat_valid_i) - (IqLevelW + 1)'(credit_d);
      open_pairs_q <= open_pairs_q + 2'(accept) - 2'(release_q);
    end
  end

  // Count items in flight by their first beat
  always_comb begin
    first_beats = 4'(read_valid_q && !read_meta_q.half);
    for (int i = 0; i < MacStages; i++) begin
      first_beats = first_beats + 4'(pipe_valid_q[i] && !pipe_meta_q[i].half);
    end
  end

  // Shape of the job of the symbol item at the output
  /* verilator lint_off UNUSEDSIGNAL */
  job_shape_t out_shape;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       out_symbol;
  logic       out_split_occ;

  assign out_shape = shape_i[item_o.header.slot];
  assign out_symbol = item_valid_o && (item_o.header.kind == ITEM_SYMBOL);
  assign out_split_occ = out_shape.two_occ && (item_o.header.sym >= out_shape.split);

  // Time the symbol filter that the MAC array waits for. Its fill of W lane
  // cycles, W = N ceil(M/L) + 2 (ceil(N/2) - 1) with L = InterpLanes (2, or
  // 4 in the 16-antenna build), ends at most W + 5 cycles
  // after the release of its buffer and W + 7 cycles after its pair was first
  // offered, so a longer wait with the IQ beat in place is a MAC bubble.
  localparam int unsigned FreedFill = 5;
  localparam int unsigned OfferedFill = 7;

  logic [31:0] cycle_q;
  logic [31:0] freed_q       [2];
  logic        offer_open_q;
  logic [31:0] offer_cycle_q;
  logic [31:0] offered_q;
  logic [31:0] offer_cycle;
  logic [31:0] layers;
  logic [31:0] lane_cycles;
  logic [31:0] fill_end;
  logic        mac_waits;

  assign offer_cycle = offer_open_q ? offer_cycle_q : cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      freed_q       <= '{default: '0};
      offer_open_q  <= 1'b0;
      offer_cycle_q <= '0;
      offered_q     <= '0;
    end else begin
      cycle_q       <= cycle_q + 1;
      offer_open_q  <= pair_valid_i && !pair_accept && !clear_i;
      offer_cycle_q <= offer_cycle;
      if (pair_accept) begin
        offered_q <= offer_cycle;
      end
      if (sym_release) begin
        freed_q[u_interp.rd_buf_q] <= cycle_q;
      end
      if (clear_i) begin
        freed_q <= '{default: cycle_q};
      end
    end
  end

  // Find the end of the fill from the shape of the pair in progress
  always_comb begin
    layers = 2 * 32'(lpair_last_q) + 2 - 32'(odd_layers_q);
    lane_cycles = layers * ((32'($countones(ant_mask_q)) + InterpLanes - 1) / InterpLanes) +
        2 * 32'(lpair_last_q);
    fill_end = freed_q[u_interp.rd_buf_q] + lane_cycles + FreedFill;
    if (offered_q + lane_cycles + OfferedFill > fill_end) begin
      fill_end = offered_q + lane_cycles + OfferedFill;
    end
  end

  assign mac_waits = active_q && mac_item && beat_ready && !sym_ready && !clear_i;
`endif

  // Handshake checks, relaxed by a clear
  logic pair_stalled;
  logic item_stalled;

  assign pair_stalled = pair_valid_i && !pair_ready_o && !clear_i;
  assign item_stalled = item_valid_o && !item_ready_i && !clear_i;

  `OYX_ASSERT(PairHeld, pair_stalled |=> clear_i || (pair_valid_i && $stable(pair_i)))
  `OYX_ASSERT(ItemHeld, item_stalled |=> clear_i || (item_valid_o && $stable(item_o)))
  `OYX_ASSERT_NEVER(OutputOverflow, out_push && !out_ready)
  `OYX_ASSERT(PendingInRange, 32'(pending_q) <= OutDepth)
  `OYX_ASSERT(PendingMatchesItems,
              32'(pending_q) == 32'(out_level) + 32'(first_beats) + 32'(hold_open_q))
  `OYX_ASSERT(SecondHalfFollows, (pipe_valid_q[MacStages-1] && hold_open_q) |-> last_meta.half)
  `OYX_ASSERT(SecondHalfOpen, (pipe_valid_q[MacStages-1] && last_meta.half) |-> hold_open_q)
  `OYX_ASSERT(SymbolItemOccasion, (out_symbol && out_shape.interp) |-> !item_o.header.occ)
  `OYX_ASSERT(SymbolItemSplitOccasion,
              (out_symbol && !out_shape.interp) |-> (item_o.header.occ == out_split_occ))
  `OYX_ASSERT(MacFedInTime, mac_waits |-> (cycle_q < fill_end))
  `OYX_ASSERT(ReadOnlyAtIssue, sym_rd_en |-> issue)
  `OYX_ASSERT(SymbolFilterReady, sym_rd_en |-> sym_ready)

  // The stage reads only the bank of the pair in progress or of the pair on
  // offer, which is FULL until it is accepted
  `OYX_ASSERT(
      StageReadsHeldBank,
      fbuf_rd_en_o |-> ((active_q && (fbuf_rd_addr_o.bank == pair_q.bank)) || (pair_valid_i && (fbuf_rd_addr_o.bank == pair_i.bank))))
  `OYX_ASSERT(IqBufferNotOverrun, 32'(held_q) <= IqBufBeats)
  `OYX_ASSERT(ReleaseOnlyOpenPair, release_q |-> (open_pairs_q != '0))
  `OYX_ASSERT(AtMostTwoBanks, 32'(open_pairs_q) <= NumBanks)
  `OYX_ASSERT(PairShapeValid, accept |-> (shape.n != '0) && (shape.n <= shape.m) && (shape.s != '0))

endmodule
