// DMA write side

`include "oyx_assert.svh"

module oyx_dma_wr
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
#(
    parameter int unsigned BufBeats = WrBufBeats
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Write beats
    input  logic     wr_valid_i,
    input  wr_beat_t wr_i,
    output logic     wr_ready_o,

    // Status
    output logic  [NumSlots-1:0] slot_busy_o,
    output logic                 wr_err_valid_o,
    output slot_t                wr_err_slot_o,
    output addr_t                wr_err_addr_o,

    // AXI write channels
    output axi_wr_req_t axi_req_o,
    input  axi_wr_rsp_t axi_rsp_i
);

  localparam int unsigned BufAddrW = $clog2(BufBeats);
  localparam int unsigned BufLevelW = $clog2(BufBeats + 1);
  localparam logic [BufLevelW-1:0] BufFull = BufLevelW'(BufBeats);
  localparam logic [PageBeatW-1:0] PageLastBeat = '1;

  // The buffer pointers wrap by overflow
  if (BufBeats != (1 << BufAddrW)) begin : gen_bad_depth
    $fatal(1, "BufBeats must be a power of two");
  end

  // Beat intake
  logic                       in_fire;
  logic                       in_starts;
  logic                       in_ends;
  beat_addr_t                 in_addr;
  logic       [  AxiLenW-1:0] open_cnt_d;
  logic       [  AxiLenW-1:0] open_cnt_q;
  beat_addr_t                 open_addr_d;
  beat_addr_t                 open_addr_q;
  byte_sel_t                  in_first_byte;
  byte_sel_t                  in_last_byte;
  byte_sel_t                  open_first_d;
  byte_sel_t                  open_first_q;
  wr_burst_t                  closed;
  logic                       closed_ready;

  // Write buffer
  logic       [ BufAddrW-1:0] wptr_q;
  logic       [ BufAddrW-1:0] rptr_q;
  logic       [BufLevelW-1:0] level_d;
  logic       [BufLevelW-1:0] level_q;
  beat_t                      ram_data;

  // Address channel
  logic                       ready_valid;
  wr_burst_t                  ready_burst;
  logic                       aw_load;
  logic                       aw_fire;
  logic                       awvalid_d;
  logic                       awvalid_q;
  addr_t                      awaddr_d;
  addr_t                      awaddr_q;
  logic       [  AxiLenW-1:0] awlen_d;
  logic       [  AxiLenW-1:0] awlen_q;
  byte_sel_t                  aw_first_byte_q;
  byte_sel_t                  aw_last_byte_q;
  logic       [   WrOutW-1:0] out_d;
  logic       [   WrOutW-1:0] out_q;
  logic                       resp_ready;
  logic                       resp_valid;
  wr_resp_t                   resp_head;
  logic       [   WrOutW-1:0] resp_level;

  // Data channel
  logic                       wq_ready;
  logic                       wq_valid;
  wr_data_t                   wq_head;
  logic                       w_issue;
  logic                       w_burst_end;
  logic                       w_pop;
  logic       [          1:0] w_occ;
  logic       [  AxiLenW-1:0] w_cnt_q;
  logic                       inflight_q;
  logic                       inflight_last_q;
  strb_t                      issue_strb;
  strb_t                      inflight_strb_q;
  logic                       wvalid_d;
  logic                       wvalid_q;
  logic                       wlast_d;
  logic                       wlast_q;
  beat_t                      wdata_d;
  beat_t                      wdata_q;
  strb_t                      wstrb_d;
  strb_t                      wstrb_q;
  logic                       skid_valid_d;
  logic                       skid_valid_q;
  logic                       skid_last_q;
  beat_t                      skid_data_q;
  strb_t                      skid_strb_q;
  logic                       skid_load;

  // Responses and slot activity
  logic                       bready_q;
  logic                       b_fire;
  logic                       b_err;
  logic                       err_valid_q;
  slot_t                      err_slot_q;
  addr_t                      err_addr_q;
  logic                       burst_taken;

  // Take a beat only when the buffer and the burst queue have room
  assign wr_ready_o = (level_q != BufFull) && closed_ready;
  assign in_fire = wr_valid_i && wr_ready_o;
  assign in_addr = wr_i.addr[AxiAddrW-1:BeatBytesW];
  assign in_starts = wr_i.first || (in_addr[PageBeatW-1:0] == '0);
  assign in_ends = wr_i.last || (in_addr[PageBeatW-1:0] == PageLastBeat);

  // Find the byte range of the beat; strobes are contiguous within a block
  always_comb begin
    in_first_byte = '0;
    in_last_byte  = '0;
    for (int i = AxiStrbW - 1; i >= 0; i--) begin
      if (wr_i.strb[i]) begin
        in_first_byte = byte_sel_t'(i);
      end
    end
    for (int i = 0; i < AxiStrbW; i++) begin
      if (wr_i.strb[i]) begin
        in_last_byte = byte_sel_t'(i);
      end
    end
  end

  // Follow the burst being filled
  always_comb begin
    open_addr_d  = open_addr_q;
    open_first_d = open_first_q;
    open_cnt_d   = open_cnt_q;
    if (in_fire) begin
      if (in_starts) begin
        open_addr_d  = in_addr;
        open_first_d = in_first_byte;
      end
      if (in_ends) begin
        open_cnt_d = '0;
      end else if (in_starts) begin
        open_cnt_d = AxiLenW'(1);
      end else begin
        open_cnt_d = open_cnt_q + 1'b1;
      end
    end
    if (clear_i) begin
      open_cnt_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_addr_q  <= '0;
      open_first_q <= '0;
      open_cnt_q   <= '0;
    end else begin
      open_addr_q  <= open_addr_d;
      open_first_q <= open_first_d;
      open_cnt_q   <= open_cnt_d;
    end
  end

  assign closed = '{
          slot: wr_i.slot,
          len: in_starts ? '0 : open_cnt_q,
          addr: in_starts ? in_addr : open_addr_q,
          first_byte: in_starts ? in_first_byte : open_first_q,
          last_byte: in_last_byte
      };

  // Queue bursts whose data is complete; the level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  oyx_fifo #(
      .T    (wr_burst_t),
      .Depth(WrBurstDepth)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_fire && in_ends),
      .in_ready_o (closed_ready),
      .in_data_i  (closed),
      .out_valid_o(ready_valid),
      .out_ready_i(aw_load),
      .out_data_o (ready_burst),
      .level_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Store beats in arrival order. The strobes are rebuilt from the byte range of the burst, which
  // saves a fifth macro column.
  oyx_ram_1r1w #(
      .Depth(BufBeats),
      .Width(AxiDataW)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (in_fire),
      .waddr_i(wptr_q),
      .wdata_i(wr_i.data),
      .re_i   (w_issue),
      .raddr_i(rptr_q),
      .rdata_o(ram_data)
  );

  always_comb begin
    level_d = level_q;
    if (in_fire && !w_issue) begin
      level_d = level_q + 1'b1;
    end else if (w_issue && !in_fire) begin
      level_d = level_q - 1'b1;
    end
    if (clear_i) begin
      level_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      level_q <= '0;
    end else if (clear_i) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      level_q <= '0;
    end else begin
      wptr_q  <= wptr_q + BufAddrW'(in_fire);
      rptr_q  <= rptr_q + BufAddrW'(w_issue);
      level_q <= level_d;
    end
  end

  // Issue AW for a complete burst while fewer than eight are outstanding
  assign aw_load = ready_valid && (!awvalid_q || axi_rsp_i.aw_ready) &&
      (out_q != WrOutW'(MaxWritesOutstanding)) && !clear_i;
  assign aw_fire = awvalid_q && axi_rsp_i.aw_ready;

  always_comb begin
    awvalid_d = awvalid_q;
    awaddr_d  = awaddr_q;
    awlen_d   = awlen_q;
    if (axi_rsp_i.aw_ready) begin
      awvalid_d = 1'b0;
    end
    if (aw_load) begin
      awvalid_d = 1'b1;
      awaddr_d  = {ready_burst.addr, BeatBytesW'(0)};
      awlen_d   = ready_burst.len;
    end
    if (clear_i) begin
      awvalid_d = 1'b0;
    end
  end

  // Count bursts from AW to B
  always_comb begin
    out_d = out_q;
    if (aw_load) begin
      out_d = out_d + 1'b1;
    end
    if (b_fire) begin
      out_d = out_d - 1'b1;
    end
    if (clear_i) begin
      out_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awaddr_q  <= '0;
      awlen_q   <= '0;
      out_q     <= '0;
    end else begin
      awvalid_q <= awvalid_d;
      awaddr_q  <= awaddr_d;
      awlen_q   <= awlen_d;
      out_q     <= out_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_first_byte_q <= ready_burst.first_byte;
      aw_last_byte_q  <= ready_burst.last_byte;
    end
  end

  assign axi_req_o.aw_valid = awvalid_q;
  assign axi_req_o.aw       = axi_burst(AwIdLlr, awaddr_q, awlen_q);

  // Keep each burst for its response
  oyx_fifo #(
      .T    (wr_resp_t),
      .Depth(MaxWritesOutstanding)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_load),
      .in_ready_o (resp_ready),
      .in_data_i  ('{slot: ready_burst.slot, addr: ready_burst.addr}),
      .out_valid_o(resp_valid),
      .out_ready_i(b_fire),
      .out_data_o (resp_head),
      .level_o    (resp_level)
  );

  // Release W only after its AW has been accepted; the level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  oyx_fifo #(
      .T    (wr_data_t),
      .Depth(MaxWritesOutstanding)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_fire),
      .in_ready_o (wq_ready),
      .in_data_i  ('{len: awlen_q, first_byte: aw_first_byte_q, last_byte: aw_last_byte_q}),
      .out_valid_o(wq_valid),
      .out_ready_i(w_issue && w_burst_end),
      .out_data_o (wq_head),
      .level_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read ahead while the output and skid registers can take the data, so the
  // skid register is never full when RAM data arrives
  assign w_pop = wvalid_q && axi_rsp_i.w_ready;
  assign w_occ = 2'(wvalid_q) + 2'(skid_valid_q) + 2'(inflight_q);
  assign w_issue = wq_valid && ((w_occ - 2'(w_pop)) <= 2'd1) && !clear_i;
  assign w_burst_end = (w_cnt_q == wq_head.len);

  // Rebuild the strobes, full except in the first and last beat of the burst
  always_comb begin
    issue_strb = '1;
    if (w_cnt_q == '0) begin
      issue_strb = issue_strb & (strb_t'('1) << wq_head.first_byte);
    end
    if (w_burst_end) begin
      issue_strb = issue_strb & (strb_t'('1) >> (byte_sel_t'(AxiStrbW - 1) - wq_head.last_byte));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_cnt_q         <= '0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
    end else if (clear_i) begin
      w_cnt_q         <= '0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q <= w_issue;
      if (w_issue) begin
        w_cnt_q         <= w_burst_end ? '0 : w_cnt_q + 1'b1;
        inflight_last_q <= w_burst_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_issue) begin
      inflight_strb_q <= issue_strb;
    end
  end

  // Fill the output register from the skid register or the RAM
  always_comb begin
    wvalid_d     = wvalid_q;
    wlast_d      = wlast_q;
    wdata_d      = wdata_q;
    wstrb_d      = wstrb_q;
    skid_valid_d = skid_valid_q;
    skid_load    = 1'b0;
    if (!wvalid_q || w_pop) begin
      if (skid_valid_q) begin
        wvalid_d     = 1'b1;
        wlast_d      = skid_last_q;
        wdata_d      = skid_data_q;
        wstrb_d      = skid_strb_q;
        skid_valid_d = 1'b0;
      end else begin
        wvalid_d = inflight_q;
        wlast_d  = inflight_last_q;
        wdata_d  = ram_data;
        wstrb_d  = inflight_strb_q;
      end
    end else if (inflight_q) begin
      skid_valid_d = 1'b1;
      skid_load    = 1'b1;
    end
    if (clear_i) begin
      wvalid_d     = 1'b0;
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q     <= 1'b0;
      wlast_q      <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_last_q  <= 1'b0;
    end else begin
      wvalid_q     <= wvalid_d;
      wlast_q      <= wlast_d;
      skid_valid_q <= skid_valid_d;
      if (skid_load) begin
        skid_last_q <= inflight_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wdata_q <= wdata_d;
    wstrb_q <= wstrb_d;
    if (skid_load) begin
      skid_data_q <= ram_data;
      skid_strb_q <= inflight_strb_q;
    end
  end

  assign axi_req_o.w_valid = wvalid_q;
  assign axi_req_o.w.last = wlast_q;
  assign axi_req_o.w.data = wdata_q;
  assign axi_req_o.w.strb = wstrb_q;

  // Take every response and report errors with the burst address
  assign b_fire = axi_rsp_i.b_valid && bready_q;
  assign b_err = (axi_rsp_i.b.resp == AxiRespSlverr) || (axi_rsp_i.b.resp == AxiRespDecerr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q    <= 1'b0;
      err_valid_q <= 1'b0;
      err_slot_q  <= '0;
      err_addr_q  <= '0;
    end else begin
      bready_q    <= 1'b1;
      err_valid_q <= b_fire && b_err && !clear_i;
      if (b_fire && b_err) begin
        err_slot_q <= resp_head.slot;
        err_addr_q <= {resp_head.addr, BeatBytesW'(0)};
      end
    end
  end

  assign axi_req_o.b_ready = bready_q;
  assign wr_err_valid_o = err_valid_q;
  assign wr_err_slot_o = err_slot_q;
  assign wr_err_addr_o = err_addr_q;

  // Count bursts per slot from their first beat to their response
  assign burst_taken = in_fire && in_starts;

  oyx_dma_pending #(
      .Adds(1)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .add_i      (burst_taken),
      .add_slot_i (wr_i.slot),
      .done_i     (b_fire),
      .done_slot_i(resp_head.slot),
      .busy_o     (slot_busy_o)
  );

  // Outstanding count and buffer
  `OYX_ASSERT(WritesOutstandingMax, 32'(out_q) <= MaxWritesOutstanding)
  `OYX_ASSERT_NEVER(WritesOutstandingUnderflow, b_fire && (out_q == '0))
  `OYX_ASSERT(WritesZeroWhenIdle,
              (slot_busy_o == '0) |-> ((out_q == '0) && (level_q == '0) && !awvalid_q && !wvalid_q))
  `OYX_ASSERT(BufferLevelMax, level_q <= BufFull)
  `OYX_ASSERT_NEVER(ResponseQueueFull, aw_load && !resp_ready)
  `OYX_ASSERT(ResponseQueueMatchesCount, resp_level == out_q)
  `OYX_ASSERT_NEVER(DataQueueFull, aw_fire && !wq_ready)
  `OYX_ASSERT_NEVER(SkidOverrun, inflight_q && skid_valid_q)

  // A burst must fit in the buffer, or it would never be issued
  `OYX_ASSERT(BurstFitsBuffer, (in_fire && !in_starts) |-> (32'(open_cnt_q) < BufBeats))

  // Beat intake
  `OYX_ASSERT_STABLE(BeatHeld, wr_valid_i, wr_ready_o, wr_i)


  // Write channels
  `OYX_ASSERT_STABLE(AwHeld, axi_req_o.aw_valid, axi_rsp_i.aw_ready, axi_req_o.aw)
  `OYX_ASSERT_STABLE(WHeld, axi_req_o.w_valid, axi_rsp_i.w_ready, axi_req_o.w)
  `OYX_ASSERT(
      AwWithinPage,
      axi_req_o.aw_valid |-> ((32'(axi_req_o.aw.addr[PageBytesW-1:BeatBytesW]) + 32'(axi_req_o.aw.len)) < PageBeats))
  `OYX_ASSERT(BidKnown, b_fire |-> (resp_valid && (axi_rsp_i.b.id == AwIdLlr)))

`ifndef SYNTHESIS
  // Blocks arrive as runs of consecutive beats of one slot
  logic                     in_block_q;
  beat_addr_t               next_addr_q;
  slot_t                    block_slot_q;
  logic       [BufLevelW:0] block_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block_q    <= 1'b0;
      next_addr_q   <= '0;
      block_slot_q  <= '0;
      block_beats_q <= '0;
    end else if (clear_i) begin
      in_block_q    <= 1'b0;
      block_beats_q <= '0;
    end else if (in_fire) begin
      in_block_q    <= !wr_i.last;
      next_addr_q   <= in_addr + 1'b1;
      block_slot_q  <= wr_i.slot;
      block_beats_q <= wr_i.last ? '0 : block_beats_q + 1'b1;
    end
  end

  // Keep only the byte range of a burst, so the strobes of a block must be one run of bytes
  byte_sel_t in_run_first;
  byte_sel_t in_run_last;
  strb_t     in_run_strb;

  assign in_run_first = in_starts ? in_first_byte : '0;
  assign in_run_last = in_ends ? in_last_byte : byte_sel_t'(AxiStrbW - 1);
  assign in_run_strb = (strb_t'('1) << in_run_first) &
      (strb_t'('1) >> (byte_sel_t'(AxiStrbW - 1) - in_run_last));

  `OYX_ASSERT(StrobesInOneRun, in_fire |-> ((wr_i.strb != '0) && (wr_i.strb == in_run_strb)))
  `OYX_ASSERT(FirstStartsBlock, (in_fire && wr_i.first) |-> !in_block_q)
  `OYX_ASSERT(
      BlockContinues,
      (in_fire && !wr_i.first) |-> (in_block_q && (in_addr == next_addr_q) && (wr_i.slot == block_slot_q)))
  `OYX_ASSERT(BlockFitsBuffer, (in_fire && (32'(block_beats_q) == BufBeats - 1)) |-> wr_i.last)
  `OYX_ASSERT(BlockWithinBuffer, 32'(block_beats_q) < BufBeats)
  `OYX_ASSERT(OpenWithinBlock, 32'(open_cnt_q) <= 32'(block_beats_q))
  `OYX_ASSERT(OpenMatchesBlock,
              (open_cnt_q != '0) == (in_block_q && (next_addr_q[PageBeatW-1:0] != '0)))

  // Count bursts accepted on AW and not answered, bursts sent and not answered, beats of
  // complete bursts not yet read from the buffer, and bursts per slot in the queues
  logic [  WrOutW-1:0]            bus_q;
  logic [  WrOutW-1:0]            sent_q;
  logic [        31:0]            closed_beats_q;
  logic [NumSlots-1:0][PendW-1:0] ready_q;
  logic [NumSlots-1:0][PendW-1:0] resp_q;
  logic [NumSlots-1:0][PendW-1:0] ready_live;
  logic [NumSlots-1:0][PendW-1:0] resp_live;
  logic [         1:0]            lasts_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q          <= '0;
      sent_q         <= '0;
      closed_beats_q <= '0;
      ready_q        <= '0;
      resp_q         <= '0;
    end else if (clear_i) begin
      bus_q          <= '0;
      sent_q         <= '0;
      closed_beats_q <= '0;
      ready_q        <= '0;
      resp_q         <= '0;
    end else begin
      bus_q <= bus_q + WrOutW'(aw_fire) - WrOutW'(b_fire);
      sent_q <= sent_q + WrOutW'(w_pop && wlast_q) - WrOutW'(b_fire);
      closed_beats_q <= closed_beats_q + ((in_fire && in_ends) ? 32'(closed.len) + 1 : 32'd0) -
          32'(w_issue);
      for (int t = 0; t < NumSlots; t++) begin
        ready_q[t] <= ready_q[t] + PendW'(in_fire && in_ends && (closed.slot == slot_t'(t))) -
            PendW'(aw_load && (ready_burst.slot == slot_t'(t)));
        resp_q[t] <= resp_q[t] + PendW'(aw_load && (ready_burst.slot == slot_t'(t))) -
            PendW'(b_fire && (resp_head.slot == slot_t'(t)));
      end
    end
  end

  // Count the live entries of each slot in the burst and response queues
  always_comb begin
    logic [$clog2(WrBurstDepth)-1:0] ready_index;
    logic [$clog2(MaxWritesOutstanding)-1:0] resp_index;

    for (int t = 0; t < NumSlots; t++) begin
      ready_live[t] = '0;
      resp_live[t]  = '0;
      for (int i = 0; i < WrBurstDepth; i++) begin
        ready_index = $bits(ready_index)'((32'(u_ready.rd_ptr_q) + 32'(i)) % WrBurstDepth);
        if ((32'(i) < 32'(u_ready.level_q)) && (u_ready.mem_q[ready_index].slot == slot_t'(t))) begin
          ready_live[t] += 1'b1;
        end
      end
      for (int i = 0; i < MaxWritesOutstanding; i++) begin
        resp_index = $bits(resp_index)'((32'(u_resp.rd_ptr_q) + 32'(i)) % MaxWritesOutstanding);
        if ((32'(i) < 32'(resp_level)) && (u_resp.mem_q[resp_index].slot == slot_t'(t))) begin
          resp_live[t] += 1'b1;
        end
      end
    end
  end

  assign lasts_pending = 2'(inflight_q && inflight_last_q) + 2'(skid_valid_q && skid_last_q) +
      2'(wvalid_q && wlast_q);

  // Bursts on the bus and W after AW
  `OYX_ASSERT(WritesOnBusMax, 32'(bus_q) <= MaxWritesOutstanding)
  `OYX_ASSERT(OutstandingMatchesBus, 32'(out_q) == 32'(bus_q) + 32'(awvalid_q))
  `OYX_ASSERT(BusMatchesData, 32'(bus_q) == 32'(u_wq.level_q) + 32'(lasts_pending) + 32'(sent_q))
  `OYX_ASSERT(WNeverLeadsAw, axi_req_o.w_valid |-> (bus_q > sent_q))
  `OYX_ASSERT(WCountInBurst, wq_valid ? (w_cnt_q <= wq_head.len) : (w_cnt_q == '0))
  `OYX_ASSERT(InflightHasBurst, (inflight_q && !inflight_last_q) |-> wq_valid)
  `OYX_ASSERT(SkidHasBurst,
              (skid_valid_q && !skid_last_q) |-> (wq_valid || (inflight_q && inflight_last_q)))
  `OYX_ASSERT(
      OutputHasBurst,
      (wvalid_q && !wlast_q) |-> (wq_valid || (inflight_q && inflight_last_q) || (skid_valid_q && skid_last_q)))

  // Buffer contents and slot counts
  `OYX_ASSERT(BufferMatchesBursts, 32'(level_q) == 32'(open_cnt_q) + closed_beats_q)
  `OYX_ASSERT(BufferPointers, wptr_q == BufAddrW'(32'(rptr_q) + 32'(level_q)))
  `OYX_ASSERT(ReadyMatchesQueue, ready_q == ready_live)
  `OYX_ASSERT(ResponsesMatchQueue, resp_q == resp_live)
  for (genvar t = 0; t < NumSlots; t++) begin : gen_pend_sum_checks
    `OYX_ASSERT(PendingMatchesQueues,
                32'(u_pending.pend_q[t]) == 32'((open_cnt_q != '0) && (block_slot_q == slot_t'(t))) +
                32'(ready_q[t]) + 32'(resp_q[t]))
  end
`endif

endmodule
