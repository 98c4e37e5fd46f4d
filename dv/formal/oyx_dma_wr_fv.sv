// DMA write counters proof harness

module oyx_dma_wr_fv
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        clear_i,
    input logic        wr_valid_i,
    input wr_beat_t    wr_i,
    input axi_wr_rsp_t axi_rsp_i
);

  // A small buffer, so that a short trace fills and empties it
  localparam int unsigned BufBeats = 4;
  localparam int unsigned BufAddrW = $clog2(BufBeats);
  localparam int unsigned CountW = 5;
  localparam int unsigned QueueDepth = MaxWritesOutstanding;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);
  localparam int unsigned BlockW = $clog2(BufBeats + 1);
  localparam int unsigned NumQueues = 3;
  localparam int unsigned QueueReady = 0;
  localparam int unsigned QueueResp = 1;
  localparam int unsigned QueueData = 2;

  logic                       wr_ready;
  logic        [NumSlots-1:0] slot_busy;
  logic                       wr_err_valid;
  slot_t                      wr_err_slot;
  addr_t                      wr_err_addr;
  axi_wr_req_t                axi_req;

  oyx_dma_wr #(
      .BufBeats(BufBeats)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .wr_valid_i    (wr_valid_i),
      .wr_i          (wr_i),
      .wr_ready_o    (wr_ready),
      .slot_busy_o   (slot_busy),
      .wr_err_valid_o(wr_err_valid),
      .wr_err_slot_o (wr_err_slot),
      .wr_err_addr_o (wr_err_addr),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp_i)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Observe handshakes
  logic                    in_fire;
  beat_addr_t              in_addr;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    b_fire;
  logic                    idle;
  logic       [WrOutW-1:0] out_count;

  assign in_fire = wr_valid_i && wr_ready;
  assign in_addr = wr_i.addr[AxiAddrW-1:BeatBytesW];
  assign aw_fire = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req.w_valid && axi_rsp_i.w_ready;
  assign b_fire = axi_rsp_i.b_valid && axi_req.b_ready;
  assign idle = (slot_busy == '0);
  assign out_count = dut.out_q;

  // Follow blocks, bursts accepted on AW and not answered, and bursts whose data has all been sent
  logic                    in_block_q;
  beat_addr_t              next_addr_q;
  slot_t                   block_slot_q;
  logic       [BlockW-1:0] block_beats_q;
  logic       [CountW-1:0] bus_q;
  logic       [CountW-1:0] sent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      in_block_q    <= 1'b0;
      block_beats_q <= '0;
      bus_q         <= '0;
      sent_q        <= '0;
    end else begin
      if (in_fire) begin
        in_block_q    <= !wr_i.last;
        next_addr_q   <= in_addr + 1'b1;
        block_slot_q  <= wr_i.slot;
        block_beats_q <= wr_i.last ? '0 : block_beats_q + 1'b1;
      end
      bus_q  <= bus_q + CountW'(aw_fire) - CountW'(b_fire);
      sent_q <= sent_q + CountW'(w_fire && axi_req.w.last) - CountW'(b_fire);
    end
  end

  // Environment: blocks of consecutive beats of one slot that fit the buffer, a slave that
  // answers only bursts whose data it has taken, and a clear only with no transfer outstanding
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (wr_valid_i && wr_ready) begin
      if (!in_block_q) begin
        assume (wr_i.first);
      end else begin
        assume (!wr_i.first);
        assume (in_addr == next_addr_q);
        assume (wr_i.slot == block_slot_q);
      end
      if (32'(block_beats_q) == BufBeats - 1) assume (wr_i.last);
    end
    if (axi_rsp_i.b_valid) assume ((sent_q != '0) && (axi_rsp_i.b.id == AwIdLlr));
    if (clear_i) assume (idle);
  end

  // Copy the burst, response and data queues
  logic      [ NumQueues-1:0][       PtrW-1:0] rd_ptr;
  logic      [ NumQueues-1:0][       PtrW-1:0] wr_ptr;
  logic      [ NumQueues-1:0][QueueLevelW-1:0] level;
  logic      [ NumQueues-1:0][ QueueDepth-1:0] live;
  wr_burst_t [QueueDepth-1:0]                  ready_mem;
  wr_resp_t  [QueueDepth-1:0]                  resp_mem;
  logic      [QueueDepth-1:0][    AxiLenW-1:0] data_mem;

  assign rd_ptr[QueueReady] = dut.u_ready.rd_ptr_q;
  assign wr_ptr[QueueReady] = dut.u_ready.wr_ptr_q;
  assign level[QueueReady]  = dut.u_ready.level_q;
  assign rd_ptr[QueueResp]  = dut.u_resp.rd_ptr_q;
  assign wr_ptr[QueueResp]  = dut.u_resp.wr_ptr_q;
  assign level[QueueResp]   = dut.u_resp.level_q;
  assign rd_ptr[QueueData]  = dut.u_wq.rd_ptr_q;
  assign wr_ptr[QueueData]  = dut.u_wq.wr_ptr_q;
  assign level[QueueData]   = dut.u_wq.level_q;

  for (genvar i = 0; i < QueueDepth; i++) begin : g_copy
    assign ready_mem[i] = dut.u_ready.mem_q[i];
    assign resp_mem[i]  = dut.u_resp.mem_q[i];
    assign data_mem[i]  = dut.u_wq.mem_q[i].len;
    for (genvar q = 0; q < NumQueues; q++) begin : g_live
      assign live[q][i] = QueueLevelW'(PtrW'(i - 32'(rd_ptr[q]))) < level[q];
    end
  end

  // Last beats read from the buffer and not yet sent
  logic [1:0] lasts_pending;

  assign lasts_pending = 2'(dut.inflight_q && dut.inflight_last_q) +
      2'(dut.skid_valid_q && dut.skid_last_q) + 2'(dut.wvalid_q && dut.wlast_q);

  // Queue pointers and the data pipeline
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int q = 0; q < NumQueues; q++) begin
        assert (32'(level[q]) <= QueueDepth);
        assert (wr_ptr[q] == PtrW'(rd_ptr[q] + level[q]));
      end
      assert (!(dut.inflight_q && dut.skid_valid_q));
      assert (32'(block_beats_q) < BufBeats);
      assert (32'(dut.open_cnt_q) <= 32'(block_beats_q));
      assert ((dut.open_cnt_q != '0) == (in_block_q && (next_addr_q[PageBeatW-1:0] != '0)));
      if (level[QueueData] == '0)
        assert (dut.w_cnt_q == '0);
        else assert (dut.w_cnt_q <= data_mem[rd_ptr[QueueData]]);
    end
  end

`ifdef OYX_FV_OUTSTANDING
  // Outstanding bursts: issued, on the bus, waiting for data and waiting for a response agree
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(out_count) <= MaxWritesOutstanding);
      assert (32'(bus_q) <= MaxWritesOutstanding);
      assert (32'(out_count) == 32'(level[QueueResp]));
      assert (32'(out_count) == 32'(bus_q) + 32'(axi_req.aw_valid));
      assert (32'(bus_q) == 32'(level[QueueData]) + 32'(lasts_pending) + 32'(sent_q));
      assert (!(b_fire && (out_count == '0)));
    end
  end
`endif

`ifdef OYX_FV_IDLE
  // Count bursts per slot in the burst and response queues, each checked against its queue alone
  localparam int unsigned SlotCountW = 4;

  logic [NumSlots-1:0][SlotCountW-1:0] ready_q;
  logic [NumSlots-1:0][SlotCountW-1:0] resp_q;
  logic [NumSlots-1:0][SlotCountW-1:0] ready_count;
  logic [NumSlots-1:0][SlotCountW-1:0] resp_count;
  logic                                open;

  assign open = (dut.open_cnt_q != '0);

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumSlots; t++) begin
      if (!rst_ni || clear_i) begin
        ready_q[t] <= '0;
        resp_q[t]  <= '0;
      end else begin
        ready_q[t] <= ready_q[t] +
            SlotCountW'(in_fire && dut.in_ends && (dut.closed.slot == slot_t'(t))) -
            SlotCountW'(dut.aw_load && (dut.ready_burst.slot == slot_t'(t)));
        resp_q[t] <= resp_q[t] +
            SlotCountW'(dut.aw_load && (dut.ready_burst.slot == slot_t'(t))) -
            SlotCountW'(b_fire && (dut.resp_head.slot == slot_t'(t)));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumSlots; t++) begin
      ready_count[t] = '0;
      resp_count[t]  = '0;
      for (int i = 0; i < QueueDepth; i++) begin
        ready_count[t] += SlotCountW'(live[QueueReady][i] && (ready_mem[i].slot == slot_t'(t)));
        resp_count[t] += SlotCountW'(live[QueueResp][i] && (resp_mem[i].slot == slot_t'(t)));
      end
    end
  end

  // Idle slots: no burst open, queued, issued or being sent. W never leads its AW.
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (32'(out_count) == 32'(level[QueueResp]));
      assert (32'(out_count) == 32'(bus_q) + 32'(axi_req.aw_valid));
      assert (32'(bus_q) == 32'(level[QueueData]) + 32'(lasts_pending) + 32'(sent_q));
      for (int t = 0; t < NumSlots; t++) begin
        assert (ready_q[t] == ready_count[t]);
        assert (resp_q[t] == resp_count[t]);
        assert (32'(dut.u_pending.pend_q[t]) == 32'(open && (block_slot_q == slot_t'(t))) +
                32'(ready_q[t]) + 32'(resp_q[t]));
      end
      if (dut.inflight_q && !dut.inflight_last_q) assert (level[QueueData] != '0);
      if (dut.skid_valid_q && !dut.skid_last_q) begin
        assert ((level[QueueData] != '0) || (dut.inflight_q && dut.inflight_last_q));
      end
      if (dut.wvalid_q && !dut.wlast_q) begin
        assert ((level[QueueData] != '0) || (dut.inflight_q && dut.inflight_last_q) ||
                (dut.skid_valid_q && dut.skid_last_q));
      end
      if (axi_req.w_valid) assert (bus_q > sent_q);
      if (idle) assert ((out_count == '0) && !axi_req.aw_valid && !axi_req.w_valid);
    end
  end
`endif

`ifdef OYX_FV_BUFFER
  // Count the beats of complete bursts in the burst queue and in the data queue, each checked
  // against its queue alone, which keeps the induction step small. Every burst fits the buffer,
  // so the counts stay narrow.
  localparam int unsigned SumW = 8;

  logic [SumW-1:0] ready_beats_q;
  logic [SumW-1:0] data_beats_q;
  logic [SumW-1:0] ready_beats;
  logic [SumW-1:0] data_beats;
  logic [SumW-1:0] aw_beats;
  logic            lengths_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      ready_beats_q <= '0;
      data_beats_q  <= '0;
    end else begin
      ready_beats_q <= ready_beats_q +
          ((in_fire && dut.in_ends) ? SumW'(dut.closed.len) + 1'b1 : '0) -
          (dut.aw_load ? SumW'(dut.ready_burst.len) + 1'b1 : '0);
      data_beats_q <= data_beats_q + (aw_fire ? SumW'(axi_req.aw.len) + 1'b1 : '0) -
          ((dut.w_issue && dut.w_burst_end) ? SumW'(dut.wq_head.len) + 1'b1 : '0);
    end
  end

  always_comb begin
    ready_beats = '0;
    data_beats = '0;
    aw_beats = axi_req.aw_valid ? SumW'(axi_req.aw.len) + 1'b1 : '0;
    lengths_ok = !axi_req.aw_valid || (32'(axi_req.aw.len) < BufBeats);
    for (int i = 0; i < QueueDepth; i++) begin
      if (live[QueueReady][i]) begin
        ready_beats += SumW'(ready_mem[i].len) + 1'b1;
        if (32'(ready_mem[i].len) >= BufBeats) lengths_ok = 1'b0;
      end
      if (live[QueueData][i]) begin
        data_beats += SumW'(data_mem[i]) + 1'b1;
        if (32'(data_mem[i]) >= BufBeats) lengths_ok = 1'b0;
      end
    end
  end

  // Buffer level: the open burst and every complete burst not yet read out
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (lengths_ok);
      assert (ready_beats_q == ready_beats);
      assert (data_beats_q == data_beats);
      assert (SumW'(dut.level_q) ==
              SumW'(dut.open_cnt_q) + ready_beats_q + aw_beats + data_beats_q - SumW'(dut.w_cnt_q));
      assert (32'(dut.level_q) <= BufBeats);
      assert (dut.wptr_q == BufAddrW'(dut.rptr_q + dut.level_q));
`ifdef OYX_FV_IDLE
      if (idle) assert (dut.level_q == '0);
`endif
      if (in_fire && !dut.in_starts) assert (32'(dut.open_cnt_q) < BufBeats);
    end
  end
`endif

  // Reach eight bursts outstanding, and fill and drain the buffer
  logic filled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filled_q <= 1'b0;
    end else if (32'(dut.level_q) == BufBeats) begin
      filled_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      cover (32'(bus_q) == MaxWritesOutstanding);
      cover (filled_q && (dut.level_q == '0));
    end
  end

endmodule
