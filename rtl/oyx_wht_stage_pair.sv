// Input staging and whitening of H by row pairs

`include "oyx_assert.svh"

module oyx_wht_stage_pair
  import oyx_pkg::*;
  import oyx_wht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input job_shape_t [NumSlots-1:0] shape_i,

    // Beats from the DMA, space reserved by credits
    input  logic           dma_beat_valid_i,
    input  rd_beat_t       dma_beat_i,
    output logic     [5:0] dma_credit_o,

    // Beats to aug against its credits
    output logic           aug_beat_valid_o,
    output rd_beat_t       aug_beat_o,
    input  logic     [5:0] aug_credit_i,

    // Covariance items for the factor contexts, and their reads of the beats. Items are
    // taken in ring order and cov_done_i must follow the same order.
    output logic                                 cov_valid_o,
    output logic     [$clog2(WhtStageBeats)-1:0] cov_ptr_o,
    input  logic                                 cov_take_i,
    input  logic                                 cov_done_i,
    input  logic                                 fread_valid_i,
    input  logic     [$clog2(WhtStageBeats)-1:0] fread_ptr_i,
    output rd_beat_t                             fread_data_o,

    // Factor outcome and task shifts
    input  wfactor_t [NumWSlots-1:0] wfactor_i,
    output logic                     kt_valid_o,
    output wslot_t                   kt_slot_o,
    output logic                     kt_occ_o,
    output logic     [       KW-1:0] kt_o,

    // MAC array
    output logic     mac_req_valid_o,
    output mac_req_t mac_req_o,
    input  logic     mac_req_ready_i,
    input  logic     mac_rsp_valid_i,
    input  mac_rsp_t mac_rsp_i,

    output logic idle_o
);

  localparam int unsigned Depth = WhtStageBeats;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned BankW = $clog2(BankDepth);
  localparam int unsigned AugW = $clog2(HnStageBeats + 1);
  localparam int unsigned ElemW = 2 * DimW;
  localparam int unsigned Group = MacLanes / 2;
  localparam int unsigned TaskBeats = MaxM * MaxN / SamplesPerBeat;
  localparam int unsigned HalfBeats = TaskBeats / 2;
  localparam int unsigned HalfW = $clog2(HalfBeats);
  localparam int unsigned PosW = $clog2(MaxM * MaxN + 1);
  localparam int unsigned TermW = $clog2(MaxM);
  localparam int unsigned PairW = $clog2(MaxM / 2);
  localparam int unsigned WWords = MaxM / 2 + 1;
  localparam int unsigned ClientW = $clog2(MacClients);
  localparam int unsigned HbW = 5;
  localparam int unsigned ZW = 46;
  localparam int signed KMax = 15;
  localparam int signed KBias = 49;
  localparam int signed ZBias = 34;

  // The rounding shift lies in -3 to 30, from e of 7 to 22, k_t of at most 15 and at
  // least 4 - e (wa at most 29, hb at most 16)
  localparam int signed ZShiftMin = -3;
  localparam int signed ZShiftMax = 30;
  localparam int unsigned LeftW = 2;
  localparam int unsigned RightW = 5;

  if (Depth % 2 != 0) begin : gen_bad_depth
    $fatal(1, "The staging ring needs an even depth");
  end

  if (Group < MaxN || TaskBeats % 2 != 0) begin : gen_bad_lanes
    $fatal(1, "Each row group needs MaxN lanes");
  end

  function automatic logic [PtrW-1:0] ring_add(logic [PtrW-1:0] ptr, logic [CountW-1:0] step);
    logic [CountW:0] sum;
    sum = (CountW + 1)'(ptr) + (CountW + 1)'(step);
    if (sum >= (CountW + 1)'(Depth)) begin
      sum = sum - (CountW + 1)'(Depth);
    end
    return sum[PtrW-1:0];
  endfunction

  // Beats of a covariance item, ceil(M (M + 1) / 8)
  function automatic logic [CountW-1:0] cov_beats(logic [DimW-1:0] m);
    logic [ElemW:0] entries;
    entries = (ElemW + 1)'(m) * ((ElemW + 1)'(m) + 1'b1) + (ElemW + 1)'(7);
    return CountW'(entries >> 3);
  endfunction

  // A word with the bit length of the magnitude, found without a negation: the ones'
  // complement of a negative part, one bit longer when the part is minus a power of two
  function automatic logic [15:0] length_word(logic signed [15:0] value);
    logic [15:0] ones;
    ones = value[15] ? ~value : value;
    if (value[15] && (((ones >> 1) & ~ones) == '0)) begin
      return {ones[14:0], 1'b1};
    end
    return ones;
  endfunction

  // Round a whitened sum, whose result fits 16 bits. A right shift takes all but the
  // last bit, then adds the rounding bit, because the bound on the sum keeps the
  // shifted value inside 17 bits.
  function automatic logic signed [15:0] round_z(logic signed [ZW-1:0] value,
                                                 logic signed [KW:0] shift);
    logic signed [16:0] top;
    if (shift <= 0) begin
      return value[15:0] <<< LeftW'(-shift);
    end
    top = 17'(value >>> RightW'(shift - 1));
    return 16'((18'(top) + 18'sd1) >>> 1);
  endfunction

  // Ring of two banks
  logic     [       1:0]            bank_re;
  logic     [       1:0][BankW-1:0] bank_raddr;
  rd_beat_t [       1:0]            bank_rdata;
  logic     [  PtrW-1:0]            wr_ptr_q;
  logic     [  PtrW-1:0]            head_q;
  logic     [CountW-1:0]            count_q;
  logic     [CountW-1:0]            free_beats;
  logic     [ Depth-1:0]            cov_first_q;
  logic     [ Depth-1:0]            irc_q;
  logic                             prev_last_q;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    oyx_ram_1r1w #(
        .Depth(BankDepth),
        .Width($bits(rd_beat_t))
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (dma_beat_valid_i && (wr_ptr_q[0] == b[0])),
        .waddr_i(BankW'(wr_ptr_q >> 1)),
        .wdata_i(dma_beat_i),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Fill the ring and mark where covariance items start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      head_q      <= '0;
      count_q     <= '0;
      prev_last_q <= 1'b1;
      cov_first_q <= '0;
      irc_q       <= '0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      head_q      <= '0;
      count_q     <= '0;
      prev_last_q <= 1'b1;
      cov_first_q <= '0;
      irc_q       <= '0;
    end else begin
      if (dma_beat_valid_i) begin
        wr_ptr_q <= ring_add(wr_ptr_q, CountW'(1));
        prev_last_q <= dma_beat_i.last;
        cov_first_q[wr_ptr_q] <= dma_beat_i.is_cov && prev_last_q;
        irc_q[wr_ptr_q] <= shape_i[dma_beat_i.slot].irc;
      end
      head_q  <= ring_add(head_q, free_beats);
      count_q <= count_q + CountW'(dma_beat_valid_i) - free_beats;
    end
  end

  logic [5:0] dma_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_credit_q <= '0;
    end else begin
      dma_credit_q <= clear_i ? '0 : 6'(free_beats);
    end
  end

  assign dma_credit_o = dma_credit_q;

  // Walk to the next covariance item, which stays at or ahead of the head
  logic [CountW-1:0] walk_q;
  logic [  PtrW-1:0] walk_ptr;
  logic [       5:0] cov_arrived_q;
  logic [       5:0] cov_taken_q;
  logic [       5:0] cov_done_q;
  logic [       5:0] cov_passed_q;
  logic              walk_step;

  assign walk_ptr = ring_add(head_q, walk_q);
  assign cov_valid_o = (walk_q < count_q) && cov_first_q[walk_ptr] && (cov_arrived_q != cov_taken_q);
  assign cov_ptr_o = walk_ptr;
  assign walk_step = (walk_q < count_q) && (!cov_first_q[walk_ptr] || cov_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q        <= '0;
      cov_arrived_q <= '0;
      cov_taken_q   <= '0;
      cov_done_q    <= '0;
    end else if (clear_i) begin
      walk_q        <= '0;
      cov_arrived_q <= '0;
      cov_taken_q   <= '0;
      cov_done_q    <= '0;
    end else begin
      walk_q <= (walk_q + CountW'(walk_step) > free_beats) ? walk_q + CountW'(walk_step) - free_beats : '0;
      cov_arrived_q <= cov_arrived_q + 6'(dma_beat_valid_i && dma_beat_i.is_cov && dma_beat_i.last);
      cov_taken_q <= cov_taken_q + 6'(cov_take_i);
      cov_done_q <= cov_done_q + 6'(cov_done_i);
    end
  end

  // Head of the ring
  typedef enum logic [3:0] {
    HEAD_FWD,
    HEAD_ITEM,
    HEAD_COV,
    HEAD_PASS,
    HEAD_COPY,
    HEAD_SHIFT,
    HEAD_ISSUE,
    HEAD_FLUSH,
    HEAD_NOISE
  } head_state_e;

  head_state_e              state_q;
  rd_beat_t                 item_q;
  logic        [  AugW-1:0] aug_credit_q;
  logic        [  AugW-1:0] aug_take;
  logic        [  AugW-1:0] aug_refund;
  logic                     hread;
  logic        [  PtrW-1:0] hread_ptr;
  logic                     hread_q;
  logic                     hread_odd_q;
  logic                     hread_irc_q;
  logic                     fread_odd_q;
  rd_beat_t                 ret;
  logic        [CountW-1:0] rd_off_q;
  logic        [CountW-1:0] got_q;
  logic                     out_valid_q;
  rd_beat_t                 out_q;
  logic                     out_load;
  rd_beat_t                 out_d;

  // PRB of the H items at the head
  wref_t                    prb_w_q;
  logic                     prb_killed_q;
  logic                     occ_q;

  logic        [  DimW-1:0] item_m;
  logic        [  DimW-1:0] item_n;
  logic        [CountW-1:0] h_beats;
  logic        [CountW-1:0] h_beats_q;
  logic        [ ElemW-1:0] mn;
  logic        [ ElemW-1:0] mn_q;
  wfactor_t                 item_factor;
  logic                     item_plain;
  logic                     ret_fwd;

  assign item_m = shape_i[item_q.slot].m;
  assign item_n = shape_i[item_q.slot].n;
  // Size the item when its first beat is read, to keep the products off the read and
  // credit paths
  logic [CountW-1:0] cov_free_q;

  always_ff @(posedge clk_i) begin
    if (state_q == HEAD_FWD && hread_q && !ret_fwd) begin
      logic [ElemW-1:0] entries;
      entries = ElemW'(shape_i[ret.slot].m) * ElemW'(shape_i[ret.slot].n);
      mn_q <= entries;
      h_beats_q <= CountW'((entries + ElemW'(7)) >> 3);
      cov_free_q <= cov_beats(shape_i[ret.slot].m);
    end
  end

  assign mn = mn_q;
  assign h_beats = h_beats_q;
  assign item_factor = wfactor_i[prb_w_q.idx];
  assign item_plain = prb_killed_q || !prb_w_q.valid || (item_factor.mode == MODE_ZERO);

  // Read both banks, the factor first when both want the same one
  always_comb begin
    bank_re = '0;
    bank_raddr = '0;
    if (hread) begin
      bank_re[hread_ptr[0]] = 1'b1;
      bank_raddr[hread_ptr[0]] = BankW'(hread_ptr >> 1);
    end
    if (fread_valid_i) begin
      bank_re[fread_ptr_i[0]] = 1'b1;
      bank_raddr[fread_ptr_i[0]] = BankW'(fread_ptr_i >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hread_q     <= 1'b0;
      hread_odd_q <= 1'b0;
      hread_irc_q <= 1'b0;
      fread_odd_q <= 1'b0;
    end else begin
      hread_q     <= hread;
      hread_odd_q <= hread_ptr[0];
      hread_irc_q <= irc_q[hread_ptr];
      fread_odd_q <= fread_ptr_i[0];
    end
  end

  assign ret = bank_rdata[hread_odd_q];
  assign fread_data_o = bank_rdata[fread_odd_q];

  // Forward MMSE beats at full rate; a beat of an IRC job stops the stream
  assign ret_fwd = hread_q && !hread_irc_q;

  // Read requests of the head, one beat a cycle
  logic pass_ret;
  logic copy_ret;

  assign pass_ret  = hread_q && (state_q == HEAD_PASS);
  assign copy_ret  = hread_q && (state_q == HEAD_COPY);
  assign hread_ptr = ring_add(head_q, rd_off_q);

  always_comb begin
    unique case (state_q)
      HEAD_FWD: hread = (rd_off_q < count_q) && (aug_credit_q != '0) && !(hread_q && !ret_fwd);
      HEAD_PASS, HEAD_COPY: hread = (got_q + rd_off_q < h_beats) && (rd_off_q < count_q);
      default: hread = 1'b0;
    endcase
    if ((fread_valid_i && (fread_ptr_i[0] == hread_ptr[0])) || clear_i) begin
      hread = 1'b0;
    end
  end

  // Task buffer, even and odd beats apart so that two neighbouring beats are read at once
  beat_t [HalfBeats-1:0] task_even_q;
  beat_t [HalfBeats-1:0] task_odd_q;

  always_ff @(posedge clk_i) begin
    if (copy_ret) begin
      if (got_q[0]) begin
        task_odd_q[HalfW'(got_q>>1)] <= ret.data;
      end else begin
        task_even_q[HalfW'(got_q>>1)] <= ret.data;
      end
    end
  end

  // Bit length of the task's largest part
  logic        [   15:0] hmax_q;
  logic        [   15:0] hmax_d;
  logic        [HbW-1:0] hb;
  logic signed [   KW:0] kt_raw;
  logic signed [ KW-1:0] kt;
  logic signed [ KW-1:0] kt_q;
  logic signed [   KW:0] zshift;

  always_comb begin
    hmax_d = hmax_q;
    for (int l = 0; l < SamplesPerBeat; l++) begin
      cplx16_t elem;
      elem = ret.data[32*l+:32];
      if (ElemW'({got_q, 3'(l)}) < mn) begin
        hmax_d = hmax_d | length_word(elem.re) | length_word(elem.im);
      end
    end
  end

  always_comb begin
    hb = '0;
    for (int b = 0; b < 16; b++) begin
      if (hmax_q[b]) begin
        hb = HbW'(b + 1);
      end
    end
    kt_raw = (KW + 1)'(KBias) - (KW + 1)'({1'b0, item_factor.e}) -
        (KW + 1)'({1'b0, item_factor.wa}) - (KW + 1)'(hb);
    if (hmax_q == '0 || kt_raw > (KW + 1)'(KMax)) begin
      kt = KW'(KMax);
    end else begin
      kt = KW'(kt_raw);
    end
  end

  assign zshift = (KW + 1)'(ZBias) - (KW + 1)'({1'b0, item_factor.e}) - (KW + 1)'(kt_q);

  // Hold the rounding shift in a register, because it is steady through an item
  logic signed [KW:0] zshift_q;

  always_ff @(posedge clk_i) begin
    zshift_q <= zshift;
  end

  // Issue steps: pair q of rows 2q and 2q + 1, term m, element offset s = m N
  logic [PairW-1:0] pair_q;
  logic [TermW-1:0] term_q;
  logic [ PosW-1:0] offset_q;
  logic [PairW-1:0] pair_d;
  logic [TermW-1:0] term_d;
  logic [ PosW-1:0] offset_d;
  logic [ DimW-1:0] odd_row;
  logic [ DimW-1:0] last_term;
  logic             step_last;
  logic             step_granted;
  logic             issue_q;
  logic             issue_start;

  assign odd_row = DimW'({pair_q, 1'b1});
  assign last_term = (odd_row < item_m) ? odd_row : DimW'({pair_q, 1'b0});
  assign step_last = (DimW'(term_q) == last_term) && (odd_row + 1'b1 >= item_m);
  assign step_granted = mac_req_valid_o && mac_req_ready_i;
  assign issue_start = (state_q == HEAD_SHIFT) && (aug_take != '0);

  // Form the step after the current one; the grant only loads it, so it stays off
  // the sample select
  logic [PairW-1:0] pair_next;
  logic [TermW-1:0] term_next;
  logic [ PosW-1:0] offset_next;
  logic             step_load;

  assign step_load = issue_start || step_granted;

  always_comb begin
    pair_next   = pair_q;
    term_next   = term_q + 1'b1;
    offset_next = offset_q + PosW'(item_n);
    if (issue_start) begin
      pair_next   = '0;
      term_next   = '0;
      offset_next = '0;
    end else if (DimW'(term_q) == last_term) begin
      pair_next   = pair_q + 1'b1;
      term_next   = '0;
      offset_next = '0;
    end
  end

  assign pair_d   = step_load ? pair_next : pair_q;
  assign term_d   = step_load ? term_next : term_q;
  assign offset_d = step_load ? offset_next : offset_q;

  // Form the issue of the next step from the task buffer
  mac_req_t req_d;
  mac_req_t req_q;

  always_comb begin
    logic [PosW-4:0] beat;
    logic [HalfW-1:0] lo_index;
    logic [HalfW-1:0] hi_index;
    logic [2*SamplesPerBeat-1:0][31:0] window;
    logic [DimW-1:0] row_odd;
    logic [DimW-1:0] row_even;
    logic [DimW-1:0] last;
    logic [DimW-1:0] word;
    logic fold_back;
    cplx16_t sample;

    beat = offset_next[PosW-1:3];
    lo_index = HalfW'(beat >> 1);
    hi_index = HalfW'((beat + 1'b1) >> 1);
    if (beat[0]) begin
      window = {task_even_q[hi_index], task_odd_q[lo_index]};
    end else begin
      window = {task_odd_q[lo_index], task_even_q[lo_index]};
    end

    row_odd = DimW'({pair_next, 1'b1});
    row_even = DimW'({pair_next, 1'b0});
    last = (row_odd < item_m) ? row_odd : row_even;
    fold_back = ({1'b0, term_next, 1'b0} > (TermW + 2)'(item_m));
    word = fold_back ? item_m - DimW'(term_next) : DimW'(term_next);

    req_d = '0;
    req_d.first = (term_next == '0);
    req_d.last = (DimW'(term_next) == last);
    req_d.coef_src = COEF_PAIR;
    req_d.coef_lane = LaneW'(fold_back ? row_odd - DimW'(term_next) : row_odd);
    req_d.coef_lane2 = LaneW'(fold_back ? row_even - DimW'(term_next) : row_even);
    req_d.waddr = WAddrW'(prb_w_q.idx) * WAddrW'(WWords) + WAddrW'(word);
    for (int n = 0; n < Group; n++) begin
      sample = window[4'(offset_next[2:0])+4'(n)];
      req_d.lanes[n] = (DimW'(n) < item_n) && (row_odd < item_m);
      req_d.lanes[Group+n] = (DimW'(n) < item_n) && (DimW'(term_next) <= row_even);
      req_d.sample[n].re = MacSampleW'(sample.re);
      req_d.sample[n].im = MacSampleW'(sample.im);
      req_d.sample[Group+n].re = MacSampleW'(sample.re);
      req_d.sample[Group+n].im = MacSampleW'(sample.im);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q  <= 1'b0;
      pair_q   <= '0;
      term_q   <= '0;
      offset_q <= '0;
    end else if (clear_i) begin
      issue_q  <= 1'b0;
      pair_q   <= '0;
      term_q   <= '0;
      offset_q <= '0;
    end else begin
      pair_q   <= pair_d;
      term_q   <= term_d;
      offset_q <= offset_d;
      if (issue_start) begin
        issue_q <= 1'b1;
      end else if (step_granted && step_last) begin
        issue_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_load) begin
      req_q <= req_d;
    end
  end

  assign mac_req_valid_o = issue_q;
  assign mac_req_o = req_q;

  // Round the sums of a pair in the cycle they arrive; rows 2q + 1 and 2q are in the
  // lower and upper lanes
  logic                   whiten_sums;
  logic                   wh_rsp;
  logic    [     PairW:0] res_count_q;
  logic    [     PairW:0] pairs;
  logic                   rnd_valid_q;
  logic                   rnd_two_q;
  cplx16_t [MacLanes-1:0] rnd_q;

  assign whiten_sums = mac_rsp_valid_i && (mac_rsp_i.client == ClientW'(ClientWhiten));
  assign wh_rsp = whiten_sums && (state_q == HEAD_ISSUE) && !clear_i;
  assign pairs = (PairW + 1)'((item_m + 1'b1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnd_valid_q <= 1'b0;
    end else begin
      rnd_valid_q <= wh_rsp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wh_rsp) begin
      rnd_two_q <= DimW'({res_count_q, 1'b1}) < item_m;
      for (int l = 0; l < MacLanes; l++) begin
        rnd_q[l].re <= round_z(ZW'(mac_rsp_i.lane_sums[l].re), zshift_q);
        rnd_q[l].im <= round_z(ZW'(mac_rsp_i.lane_sums[l].im), zshift_q);
      end
    end
  end

  // Pack the N or 2N entries of a pair behind the partial beat, row 2q first. Up to two
  // beats fill at once; the second leaves in the next cycle, which is free because a
  // pair takes at least two issues.
  logic     [            PosW-1:0] pos_q;
  cplx16_t  [  SamplesPerBeat-1:0] pack_q;
  logic                            spill_valid_q;
  rd_beat_t                        spill_q;
  cplx16_t  [3*SamplesPerBeat-1:0] packed_d;
  logic     [                 5:0] pair_count;
  logic     [                 5:0] fill_total;
  logic     [            PosW-1:0] pos_d;
  logic                            pack_emit;
  logic     [            PosW-4:0] beat_index;
  rd_beat_t                        pack_beat;
  rd_beat_t                        spill_d;

  always_comb begin
    pair_count = rnd_two_q ? 6'({item_n, 1'b0}) : 6'(item_n);
    fill_total = 6'(pos_q[2:0]) + pair_count;
    for (int k = 0; k < 3 * SamplesPerBeat; k++) begin
      logic [5:0] j;
      j = 6'(k) - 6'(pos_q[2:0]);
      packed_d[k] = '0;
      if (k < SamplesPerBeat && 3'(k) < pos_q[2:0]) begin
        packed_d[k] = pack_q[k];
      end else if (6'(k) >= 6'(pos_q[2:0]) && j < 6'(item_n)) begin
        packed_d[k] = rnd_q[LaneW'(Group)+LaneW'(j)];
      end else if (6'(k) >= 6'(pos_q[2:0]) && j < pair_count) begin
        packed_d[k] = rnd_q[LaneW'(j-6'(item_n))];
      end
    end
    pos_d = pos_q + PosW'(pair_count);
    pack_emit = rnd_valid_q && (fill_total >= 6'(SamplesPerBeat));
    beat_index = pos_q[PosW-1:3];
  end

  always_comb begin
    pack_beat = '0;
    pack_beat.slot = item_q.slot;
    pack_beat.w = prb_w_q;
    pack_beat.killed = item_q.killed;
    pack_beat.last = (CountW'(beat_index) == h_beats - 1'b1);
    spill_d = pack_beat;
    spill_d.last = (CountW'(beat_index) + 1'b1 == h_beats - 1'b1);
    for (int l = 0; l < SamplesPerBeat; l++) begin
      if (state_q == HEAD_FLUSH) begin
        pack_beat.data[32*l+:32] = (3'(l) < pos_q[2:0]) ? pack_q[l] : '0;
      end else begin
        pack_beat.data[32*l+:32] = packed_d[l];
      end
      spill_d.data[32*l+:32] = packed_d[SamplesPerBeat+l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_valid_q <= 1'b0;
    end else begin
      spill_valid_q <= rnd_valid_q && (fill_total >= 6'(2 * SamplesPerBeat)) && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rnd_valid_q) begin
      spill_q <= spill_d;
      for (int l = 0; l < SamplesPerBeat; l++) begin
        if (fill_total >= 6'(2 * SamplesPerBeat)) begin
          pack_q[l] <= packed_d[2*SamplesPerBeat+l];
        end else if (fill_total >= 6'(SamplesPerBeat)) begin
          pack_q[l] <= packed_d[SamplesPerBeat+l];
        end else begin
          pack_q[l] <= packed_d[l];
        end
      end
    end
  end

  // Noise beat that follows each IRC task
  rd_beat_t noise_beat;

  always_comb begin
    noise_beat = '0;
    noise_beat.slot = item_q.slot;
    noise_beat.is_noise = 1'b1;
    noise_beat.w = prb_w_q;
    noise_beat.last = 1'b1;
    noise_beat.killed = item_q.killed || prb_killed_q || !prb_w_q.valid;
    if (!noise_beat.killed && (item_factor.mode != MODE_ZERO) && !kt_q[KW-1]) begin
      noise_beat.data[31:0] = 32'd1 << (2 * kt_q);
    end
  end

  // Step through the items at the head
  logic issue_drained;

  assign issue_drained = (res_count_q == pairs) && !rnd_valid_q && !spill_valid_q;

  always_comb begin
    free_beats = '0;
    aug_take = '0;
    aug_refund = '0;
    out_load = 1'b0;
    out_d = ret;
    if (state_q == HEAD_FWD) begin
      if (ret_fwd) begin
        free_beats = CountW'(1);
        out_load   = 1'b1;
      end else if (hread_q) begin
        aug_refund = AugW'(1);
      end
      if (hread) begin
        aug_take = AugW'(1);
      end
    end
    if (state_q == HEAD_COV && (cov_done_q != cov_passed_q)) begin
      free_beats = cov_free_q;
    end
    if (pass_ret) begin
      free_beats = CountW'(1);
      out_load   = 1'b1;
    end
    if (copy_ret) begin
      free_beats = CountW'(1);
    end
    if (state_q == HEAD_SHIFT && (aug_credit_q >= AugW'(h_beats + 1'b1))) begin
      aug_take = AugW'(h_beats + 1'b1);
    end
    if (state_q == HEAD_ITEM && !item_q.is_cov && item_plain &&
        (aug_credit_q >= AugW'(h_beats + 1'b1))) begin
      aug_take = AugW'(h_beats + 1'b1);
    end
    if (state_q == HEAD_ISSUE && pack_emit) begin
      out_load = 1'b1;
      out_d = pack_beat;
    end
    if (state_q == HEAD_ISSUE && spill_valid_q) begin
      out_load = 1'b1;
      out_d = spill_q;
    end
    if (state_q == HEAD_FLUSH) begin
      out_load = 1'b1;
      out_d = pack_beat;
    end
    if (state_q == HEAD_NOISE) begin
      out_load = 1'b1;
      out_d = noise_beat;
    end
    if (clear_i) begin
      free_beats = '0;
      out_load   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= HEAD_FWD;
      rd_off_q     <= '0;
      got_q        <= '0;
      aug_credit_q <= AugW'(HnStageBeats);
      out_valid_q  <= 1'b0;
      cov_passed_q <= '0;
      prb_w_q      <= '0;
      prb_killed_q <= 1'b0;
      occ_q        <= 1'b0;
      hmax_q       <= '0;
      kt_q         <= '0;
      res_count_q  <= '0;
      pos_q        <= '0;
    end else if (clear_i) begin
      state_q      <= HEAD_FWD;
      rd_off_q     <= '0;
      got_q        <= '0;
      aug_credit_q <= AugW'(HnStageBeats);
      out_valid_q  <= 1'b0;
      cov_passed_q <= '0;
      prb_w_q      <= '0;
      prb_killed_q <= 1'b0;
      occ_q        <= 1'b0;
      hmax_q       <= '0;
      kt_q         <= '0;
      res_count_q  <= '0;
      pos_q        <= '0;
    end else begin
      aug_credit_q <= aug_credit_q + AugW'(aug_credit_i) + aug_refund - aug_take;
      out_valid_q  <= out_load;
      unique case (state_q)
        HEAD_FWD: begin
          if (hread_q && !ret_fwd) begin
            state_q  <= HEAD_ITEM;
            rd_off_q <= '0;
          end else begin
            rd_off_q <= rd_off_q + CountW'(hread) - CountW'(ret_fwd);
          end
        end
        HEAD_ITEM: begin
          rd_off_q <= '0;
          got_q    <= '0;
          hmax_q   <= '0;
          if (item_q.is_cov) begin
            state_q <= HEAD_COV;
          end else if (item_plain) begin
            if (aug_take != '0) begin
              state_q <= HEAD_PASS;
            end
          end else begin
            state_q <= HEAD_COPY;
          end
        end
        HEAD_COV: begin
          if (cov_done_q != cov_passed_q) begin
            cov_passed_q <= cov_passed_q + 1'b1;
            prb_w_q      <= item_q.w;
            prb_killed_q <= item_q.killed;
            occ_q        <= 1'b0;
            state_q      <= HEAD_FWD;
          end
        end
        HEAD_PASS: begin
          rd_off_q <= rd_off_q + CountW'(hread) - CountW'(pass_ret);
          got_q    <= got_q + CountW'(pass_ret);
          if (pass_ret && (got_q + 1'b1 == h_beats)) begin
            state_q <= HEAD_NOISE;
          end
        end
        HEAD_COPY: begin
          rd_off_q <= rd_off_q + CountW'(hread) - CountW'(copy_ret);
          if (copy_ret) begin
            got_q  <= got_q + 1'b1;
            hmax_q <= hmax_d;
            if (got_q + 1'b1 == h_beats) begin
              state_q <= HEAD_SHIFT;
            end
          end
        end
        HEAD_SHIFT: begin
          kt_q <= kt;
          if (issue_start) begin
            state_q     <= HEAD_ISSUE;
            res_count_q <= '0;
            pos_q       <= '0;
          end
        end
        HEAD_ISSUE: begin
          if (wh_rsp) begin
            res_count_q <= res_count_q + 1'b1;
          end
          if (rnd_valid_q) begin
            pos_q <= pos_d;
          end
          if (issue_drained) begin
            state_q <= (pos_q[2:0] != '0) ? HEAD_FLUSH : HEAD_NOISE;
          end
        end
        HEAD_FLUSH: begin
          state_q <= HEAD_NOISE;
        end
        HEAD_NOISE: begin
          occ_q    <= !occ_q;
          state_q  <= HEAD_FWD;
          rd_off_q <= '0;
        end
        default: state_q <= HEAD_FWD;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == HEAD_FWD && hread_q && !ret_fwd) begin
      item_q <= ret;
    end
    if (out_load) begin
      out_q <= out_d;
    end
  end

  assign aug_beat_valid_o = out_valid_q;
  assign aug_beat_o = out_q;

  assign kt_valid_o = issue_start;
  assign kt_slot_o = prb_w_q.idx;
  assign kt_occ_o = occ_q;
  assign kt_o = kt;

  assign idle_o = (count_q == '0) && (state_q == HEAD_FWD) && !hread_q && !out_valid_q;

  logic unused;
  assign unused = ^item_q;

  // Credits taken from aug for beats not yet sent
  logic [AugW:0] aug_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aug_reserved_q <= '0;
    end else if (clear_i) begin
      aug_reserved_q <= '0;
    end else begin
      aug_reserved_q <= aug_reserved_q + (AugW + 1)'(aug_take) - (AugW + 1)'(aug_refund) -
          (AugW + 1)'(out_valid_q);
    end
  end

  // Whitened beats sent for the task at the head
  logic [CountW-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (clear_i || issue_start) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q + CountW'(out_load && (state_q inside {HEAD_ISSUE, HEAD_FLUSH}));
    end
  end

  // Ring and credits
  `OYX_ASSERT(StageWithinCredits, 32'(count_q) <= Depth)
  `OYX_ASSERT(DmaCreditsWithinCap, 32'(count_q) + 32'(dma_credit_q) <= Depth)
  `OYX_ASSERT_NEVER(StageOverflow,
                    dma_beat_valid_i && (32'(count_q) == Depth) && (free_beats == '0))
  `OYX_ASSERT_NEVER(FreeBeyondStage, 32'(free_beats) > 32'(count_q))
  `OYX_ASSERT(CreditReturnFits, 32'(free_beats) < 64)
  `OYX_ASSERT_NEVER(BeatWithoutAugCredit, out_valid_q && (aug_reserved_q == '0))
  `OYX_ASSERT(AugReservedWithinCap, 32'(aug_reserved_q) <= HnStageBeats)
  `OYX_ASSERT(AugCreditsWithinCap, 32'(aug_credit_q) <= HnStageBeats)
  `OYX_ASSERT_NEVER(
      AugCreditsOverflow,
      !clear_i && (32'(aug_credit_q) + 32'(aug_credit_i) + 32'(aug_refund) > HnStageBeats + 32'(aug_take)))
  `OYX_ASSERT_NEVER(AugCreditUnderflow, 32'(aug_credit_q) + 32'(aug_refund) < 32'(aug_take))
  `OYX_ASSERT(
      ForwardWhole,
      ((state_q == HEAD_FWD) && ret_fwd && !clear_i) |=> (aug_beat_valid_o && (aug_beat_o == $past
      (ret))))

  // Covariance items
  `OYX_ASSERT_NEVER(CovItemLost, cov_take_i && !cov_valid_o)
  `OYX_ASSERT(WalkerWithinStage, walk_q <= count_q)
  `OYX_ASSERT_NEVER(CovDoneBeforeTake, cov_done_i && (cov_done_q == cov_taken_q))
  `OYX_ASSERT(CovDoneWithinTaken, 6'(cov_taken_q - cov_done_q) <= 6'd2)

  `OYX_ASSERT_NEVER(BankReadTwice, hread && fread_valid_i && (hread_ptr[0] == fread_ptr_i[0]))

  // Task buffer
  `OYX_ASSERT_NEVER(CopyBeyondBuffer, copy_ret && (32'(got_q) >= TaskBeats))
  `OYX_ASSERT_NEVER(IssueBeforeCopy, mac_req_valid_o && (got_q != h_beats))
  `OYX_ASSERT_NEVER(CopyDuringIssue, copy_ret && issue_q)

  // Issues and sums
  `OYX_ASSERT(
      RequestHeld,
      (mac_req_valid_o && !mac_req_ready_i && !clear_i) |=> (clear_i || (mac_req_valid_o && $stable
      (mac_req_o))))
  `OYX_ASSERT_NEVER(IssueOutsideState, mac_req_valid_o && (state_q != HEAD_ISSUE))
  `OYX_ASSERT_NEVER(
      UpperLanesAtOddTerm,
      mac_req_valid_o && (DimW'(term_q) == odd_row) && (|mac_req_o.lanes[MacLanes-1:Group]))
  `OYX_ASSERT_NEVER(SumsBeyondPairs,
                    whiten_sums && ((state_q != HEAD_ISSUE) || (res_count_q >= pairs)))
  `OYX_ASSERT(WhitenShiftInRange,
              wh_rsp |-> ((32'(zshift_q) >= ZShiftMin) && (32'(zshift_q) <= ZShiftMax)))

  // Packing
  `OYX_ASSERT_NEVER(SpillMeetsPair, spill_valid_q && rnd_valid_q)
  `OYX_ASSERT_NEVER(PackBeyondTask, rnd_valid_q && (32'(pos_d) > 32'(mn)))
  `OYX_ASSERT(WholeTaskSent, (state_q == HEAD_NOISE && !item_plain) |-> (sent_q == h_beats))
  `OYX_ASSERT_NEVER(ItemBeyondMaxM, (state_q != HEAD_FWD) && (32'(item_m) > MaxM))

endmodule
