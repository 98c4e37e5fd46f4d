// DMA read counters proof harness

module oyx_dma_rd_fv
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         clear_i,
    input logic                         hn_cmd_valid_i,
    input rd_cmd_t                      hn_cmd_i,
    input logic                         iq_cmd_valid_i,
    input rd_cmd_t                      iq_cmd_i,
    input logic        [CreditRetW-1:0] hn_credit_i,
    input logic        [CreditRetW-1:0] iq_credit_i,
    input axi_rd_rsp_t                  axi_rsp_i
);

  // Small destination buffers, so that a short trace fills and empties them
  localparam int unsigned HnCredits = 3;
  localparam int unsigned IqCredits = 5;
  localparam int unsigned CountW = 9;
  localparam int unsigned TrackDepth = MaxReadsOutstanding;
  localparam int unsigned TrackPtrW = $clog2(TrackDepth);
  localparam int unsigned TrackLevelW = $clog2(TrackDepth + 1);
  localparam int unsigned CmdPtrW = $clog2(CmdQueueDepth);
  localparam int unsigned CmdLevelW = $clog2(CmdQueueDepth + 1);
  localparam logic [NumStreams-1:0][CountW-1:0] Cap = {CountW'(IqCredits), CountW'(HnCredits)};

  logic                       hn_cmd_ready;
  logic                       iq_cmd_ready;
  logic                       iq_cmd_issued;
  logic                       hn_beat_valid;
  rd_beat_t                   hn_beat;
  logic                       iq_beat_valid;
  rd_beat_t                   iq_beat;
  logic        [NumSlots-1:0] slot_busy;
  logic                       rd_err_valid;
  slot_t                      rd_err_slot;
  addr_t                      rd_err_addr;
  axi_rd_req_t                axi_req;

  oyx_dma_rd #(
      .HnCredits(HnCredits),
      .IqCredits(IqCredits)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .hn_cmd_valid_i (hn_cmd_valid_i),
      .hn_cmd_i       (hn_cmd_i),
      .hn_cmd_ready_o (hn_cmd_ready),
      .iq_cmd_valid_i (iq_cmd_valid_i),
      .iq_cmd_i       (iq_cmd_i),
      .iq_cmd_ready_o (iq_cmd_ready),
      .iq_cmd_issued_o(iq_cmd_issued),
      .hn_beat_valid_o(hn_beat_valid),
      .hn_beat_o      (hn_beat),
      .hn_credit_i    (hn_credit_i),
      .iq_beat_valid_o(iq_beat_valid),
      .iq_beat_o      (iq_beat),
      .iq_credit_i    (iq_credit_i),
      .slot_busy_o    (slot_busy),
      .rd_err_valid_o (rd_err_valid),
      .rd_err_slot_o  (rd_err_slot),
      .rd_err_addr_o  (rd_err_addr),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp_i)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Observe handshakes
  logic                                  ar_fire;
  logic                                  r_fire;
  logic                                  r_iq;
  logic                                  r_end;
  logic                                  idle;
  logic [    RdOutW-1:0]                 out_count;
  logic [NumStreams-1:0]                 beat_valid;
  logic [NumStreams-1:0][CreditRetW-1:0] credit_ret;
  logic [NumStreams-1:0][    AxiIdW-1:0] stream_id;

  assign ar_fire = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire = axi_rsp_i.r_valid && axi_req.r_ready;
  assign r_iq = (axi_rsp_i.r.id == ArIdIq);
  assign r_end = dut.r_burst_end;
  assign idle = (slot_busy == '0);
  assign out_count = dut.out_q;
  assign beat_valid = {iq_beat_valid, hn_beat_valid};
  assign credit_ret = {iq_credit_i, hn_credit_i};
  assign stream_id = {ArIdIq, ArIdHn};

  // Count bursts accepted on AR and not finished, and beats held by the consumer, per stream
  logic [NumStreams-1:0][CountW-1:0] bus_q;
  logic [NumStreams-1:0][CountW-1:0] held_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (!rst_ni || clear_i) begin
        bus_q[s]  <= '0;
        held_q[s] <= '0;
      end else begin
        bus_q[s] <= bus_q[s] + CountW'(ar_fire && (axi_req.ar.id == stream_id[s])) -
            CountW'(r_fire && r_end && (r_iq == (s == StreamIq)));
        held_q[s] <= held_q[s] + CountW'(beat_valid[s]) - CountW'(credit_ret[s]);
      end
    end
  end

  // Environment: commands with beats that fit the buffer, a slave that answers only accepted
  // bursts on known IDs, a consumer that returns only beats it holds, and a clear only with no
  // transfer outstanding
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (hn_cmd_valid_i && !hn_cmd_i.is_noise) begin
      assume ((hn_cmd_i.beats != '0) && (32'(hn_cmd_i.beats) <= HnCredits));
    end
    if (iq_cmd_valid_i && !iq_cmd_i.is_noise) begin
      assume ((iq_cmd_i.beats != '0) && (32'(iq_cmd_i.beats) <= IqCredits));
    end
    if (axi_rsp_i.r_valid) begin
      assume ((axi_rsp_i.r.id == ArIdHn) || (axi_rsp_i.r.id == ArIdIq));
      assume (bus_q[r_iq] != '0);
    end
    assume (CountW'(hn_credit_i) <= held_q[StreamHn]);
    assume (CountW'(iq_credit_i) <= held_q[StreamIq]);
    if (clear_i) assume (idle);
  end

  // Copy the queue and tracker state of both streams
  rd_cmd_t   [NumStreams-1:0][CmdQueueDepth-1:0] cmd_mem;
  logic      [NumStreams-1:0][      CmdPtrW-1:0] cmd_rd_ptr;
  logic      [NumStreams-1:0][      CmdPtrW-1:0] cmd_wr_ptr;
  logic      [NumStreams-1:0][    CmdLevelW-1:0] cmd_level;
  rd_burst_t [NumStreams-1:0][   TrackDepth-1:0] track_mem;
  logic      [NumStreams-1:0][    TrackPtrW-1:0] track_rd_ptr;
  logic      [NumStreams-1:0][    TrackPtrW-1:0] track_wr_ptr;
  logic      [NumStreams-1:0][  TrackLevelW-1:0] track_level;

  for (genvar s = 0; s < NumStreams; s++) begin : g_copy
    for (genvar i = 0; i < CmdQueueDepth; i++) begin : g_cmd
      assign cmd_mem[s][i] = dut.gen_stream[s].u_cmd_queue.mem_q[i];
    end
    for (genvar i = 0; i < TrackDepth; i++) begin : g_track
      assign track_mem[s][i] = dut.gen_stream[s].u_track.mem_q[i];
    end
    assign cmd_rd_ptr[s] = dut.gen_stream[s].u_cmd_queue.rd_ptr_q;
    assign cmd_wr_ptr[s] = dut.gen_stream[s].u_cmd_queue.wr_ptr_q;
    assign cmd_level[s] = dut.gen_stream[s].u_cmd_queue.level_q;
    assign track_rd_ptr[s] = dut.gen_stream[s].u_track.rd_ptr_q;
    assign track_wr_ptr[s] = dut.gen_stream[s].u_track.wr_ptr_q;
    assign track_level[s] = dut.gen_stream[s].u_track.level_q;
  end

  // Mark live entries
  logic [NumStreams-1:0][CmdQueueDepth-1:0] cmd_live;
  logic [NumStreams-1:0][   TrackDepth-1:0] track_live;
  logic [NumStreams-1:0][   TrackDepth-1:0] track_newest;
  logic [NumStreams-1:0][   TrackDepth-1:0] track_followed;

  for (genvar s = 0; s < NumStreams; s++) begin : g_live
    for (genvar i = 0; i < CmdQueueDepth; i++) begin : g_cmd
      assign cmd_live[s][i] = CmdLevelW'(CmdPtrW'(i - 32'(cmd_rd_ptr[s]))) < cmd_level[s];
    end
    for (genvar i = 0; i < TrackDepth; i++) begin : g_track
      assign track_live[s][i] = TrackLevelW'(TrackPtrW'(i - 32'(track_rd_ptr[s]))) < track_level[s];
      assign track_newest[s][i] = (TrackPtrW'(i + 1) == track_wr_ptr[s]);
      assign track_followed[s][i] = track_live[s][(i+1)%TrackDepth] &&
          track_mem[s][(i+1)%TrackDepth].cmd_last;
    end
  end

  // Queue and tracker pointers
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int s = 0; s < NumStreams; s++) begin
        assert (32'(cmd_level[s]) <= CmdQueueDepth);
        assert (cmd_wr_ptr[s] == CmdPtrW'(cmd_rd_ptr[s] + cmd_level[s]));
        assert (32'(track_level[s]) <= TrackDepth);
        assert (track_wr_ptr[s] == TrackPtrW'(track_rd_ptr[s] + track_level[s]));
      end
    end
  end

`ifdef OYX_FV_OUTSTANDING
  // Outstanding bursts: issued, on the bus and tracked agree
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int s = 0; s < NumStreams; s++) begin
        assert (32'(track_level[s]) == 32'(bus_q[s]) +
                32'(axi_req.ar_valid && (axi_req.ar.id == stream_id[s])));
      end
      if (axi_req.ar_valid) assert ((axi_req.ar.id == ArIdHn) || (axi_req.ar.id == ArIdIq));
      assert (32'(out_count) == 32'(track_level[StreamHn]) + 32'(track_level[StreamIq]));
      assert (32'(out_count) <= MaxReadsOutstanding);
      assert (32'(bus_q[StreamHn]) + 32'(bus_q[StreamIq]) <= MaxReadsOutstanding);
      assert (!(r_fire && r_end && (out_count == '0)));
      for (int s = 0; s < NumStreams; s++) begin
        if (dut.grant[s]) assert (dut.credit_q[s] >= CreditW'(dut.burst_beats[s]));
      end
    end
  end
`endif

`ifdef OYX_FV_IDLE
  // Count commands per stream and slot in the queue, and by their final burst in the tracker.
  // Each count is checked against one structure alone, which keeps the induction step small.
  localparam int unsigned SlotCountW = 4;

  logic [NumStreams-1:0][NumSlots-1:0][SlotCountW-1:0] queued_q;
  logic [NumStreams-1:0][NumSlots-1:0][SlotCountW-1:0] tracked_q;
  logic [NumStreams-1:0][NumSlots-1:0][SlotCountW-1:0] queued;
  logic [NumStreams-1:0][NumSlots-1:0][SlotCountW-1:0] tracked;
  logic [NumStreams-1:0]                               track_pop;
  logic                                                order_ok;

  for (genvar s = 0; s < NumStreams; s++) begin : g_track_pop
    assign track_pop[s] = r_fire && r_end && (r_iq == (s == StreamIq));
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStreams; s++) begin
      for (int t = 0; t < NumSlots; t++) begin
        if (!rst_ni || clear_i) begin
          queued_q[s][t]  <= '0;
          tracked_q[s][t] <= '0;
        end else begin
          queued_q[s][t] <= queued_q[s][t] +
              SlotCountW'(dut.cmd_valid[s] && dut.cmd_ready[s] && (dut.cmd[s].slot == slot_t'(t))) -
              SlotCountW'(dut.head_pop[s] && (dut.head[s].slot == slot_t'(t)));
          tracked_q[s][t] <= tracked_q[s][t] +
              SlotCountW'(dut.head_pop[s] && (dut.head[s].slot == slot_t'(t))) -
              SlotCountW'(track_pop[s] && dut.track[s].cmd_last && (dut.track[s].slot == slot_t'(t)));
        end
      end
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      for (int t = 0; t < NumSlots; t++) begin
        queued[s][t]  = '0;
        tracked[s][t] = '0;
        for (int i = 0; i < CmdQueueDepth; i++) begin
          queued[s][t] += SlotCountW'(cmd_live[s][i] && (cmd_mem[s][i].slot == slot_t'(t)));
        end
        for (int i = 0; i < TrackDepth; i++) begin
          tracked[s][t] += SlotCountW'(track_live[s][i] && track_mem[s][i].cmd_last &&
                                       (track_mem[s][i].slot == slot_t'(t)));
        end
      end
      for (int i = 0; i < TrackDepth; i++) begin
        if (track_live[s][i] && !track_mem[s][i].cmd_last) begin
          if (track_newest[s][i] ? !dut.second_q[s] : !track_followed[s][i]) order_ok = 1'b0;
        end
      end
    end
  end

  // Idle slots: nothing queued, issued or tracked
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (order_ok);
      for (int s = 0; s < NumStreams; s++) begin
        if (dut.second_q[s]) assert (cmd_level[s] != '0);
        for (int t = 0; t < NumSlots; t++) begin
          assert (queued_q[s][t] == queued[s][t]);
          assert (tracked_q[s][t] == tracked[s][t]);
        end
      end
      for (int t = 0; t < NumSlots; t++) begin
        assert (32'(dut.u_pending.pend_q[t]) == 32'(queued_q[StreamHn][t]) + 32'(queued_q[StreamIq][t]) +
                32'(tracked_q[StreamHn][t]) + 32'(tracked_q[StreamIq][t]));
      end
      if (idle) assert ((out_count == '0) && !axi_req.ar_valid);
    end
  end
`endif

`ifdef OYX_FV_CREDITS
  // Count the beats of the live tracked bursts
  logic [NumStreams-1:0][31:0] track_beats;
  logic [NumStreams-1:0]       cmd_ok;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      track_beats[s] = '0;
      for (int i = 0; i < TrackDepth; i++) begin
        if (track_live[s][i]) track_beats[s] += 32'(track_mem[s][i].len) + 1;
      end
      cmd_ok[s] = 1'b1;
      for (int i = 0; i < CmdQueueDepth; i++) begin
        if (cmd_live[s][i] && !cmd_mem[s][i].is_noise) begin
          if ((cmd_mem[s][i].beats == '0) || (CountW'(cmd_mem[s][i].beats) > Cap[s]))
            cmd_ok[s] = 1'b0;
        end
      end
    end
  end

  // Credits: free, reserved for beats not yet delivered and held by the consumer add up to the
  // buffer size
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int s = 0; s < NumStreams; s++) begin
        assert (cmd_ok[s]);
        if (dut.second_q[s]) assert ((cmd_level[s] != '0) && (dut.cmd_beats[s] > dut.page_left[s]));
        if (track_level[s] == '0) begin
          assert (dut.beat_cnt_q[s] == '0);
        end else begin
          assert (dut.beat_cnt_q[s] <= track_mem[s][track_rd_ptr[s]].len);
        end
        assert (32'(dut.credit_q[s]) + track_beats[s] - 32'(dut.beat_cnt_q[s]) +
                32'(dut.beat_valid_q[s]) + 32'(held_q[s]) == 32'(Cap[s]));
        assert (CountW'(dut.credit_q[s]) <= Cap[s]);
        if (!clear_i) assert (CountW'(dut.credit_q[s]) + CountW'(credit_ret[s]) <= Cap[s]);
      end
    end
  end
`endif

  // Reach eight bursts outstanding, and fill and drain both buffers
  logic [NumStreams-1:0] filled_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (!rst_ni) begin
        filled_q[s] <= 1'b0;
      end else if (dut.credit_q[s] == '0) begin
        filled_q[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      cover (32'(bus_q[StreamHn]) + 32'(bus_q[StreamIq]) == MaxReadsOutstanding);
      cover (filled_q[StreamHn] && (held_q[StreamHn] == '0) && (32'(dut.credit_q[StreamHn]) == HnCredits));
      cover (filled_q[StreamIq] && (held_q[StreamIq] == '0) && (32'(dut.credit_q[StreamIq]) == IqCredits));
    end
  end

endmodule
