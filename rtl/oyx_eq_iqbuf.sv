// Equalizer IQ buffer

`include "oyx_assert.svh"

module oyx_eq_iqbuf
  import oyx_pkg::*;
#(
    parameter int unsigned IndexW = 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    // IQ beats in arrival order
    input  logic                                    iq_beat_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the data of an IQ beat is stored, the other fields feed checks only
    input  rd_beat_t                                iq_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Block of the pair in progress
    input  logic                                    free_i,
    input  logic     [$clog2(IqBlockBeats + 1)-1:0] free_beats_i,
    input  slot_t                                   pair_slot_i,
    // Beats of the current RE
    input  logic     [                  IndexW-1:0] index_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // An RE takes one beat below 9 antennas
    input  logic                                    two_beats_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    ready_o,
    input  logic                                    rd_en_i,
    output logic                                    rd_swap_o,
    output cplx16_t  [                    MaxM-1:0] rd_data_o
);

  localparam int unsigned IqAddrW = $clog2(IqBufBeats);
  localparam int unsigned IqLevelW = $clog2(IqBufBeats + 1);

  // An RE of more than 8 antennas takes two beats, read in one cycle from the
  // even and the odd half of the buffer
  localparam bit TwoBeatRe = (MaxM > SamplesPerBeat);

  logic [ IqAddrW-1:0] wr_ptr_d;
  logic [ IqAddrW-1:0] wr_ptr_q;
  logic [ IqAddrW-1:0] block_base_d;
  logic [ IqAddrW-1:0] block_base_q;
  logic [IqLevelW-1:0] avail_d;
  logic [IqLevelW-1:0] avail_q;
  logic [ IqAddrW-1:0] rd_addr;

  // Track beats written and blocks finished
  always_comb begin
    wr_ptr_d     = wr_ptr_q;
    block_base_d = block_base_q;
    avail_d      = avail_q;

    if (iq_beat_valid_i) begin
      wr_ptr_d = wr_ptr_q + 1'b1;
    end
    if (free_i) begin
      block_base_d = block_base_q + IqAddrW'(free_beats_i);
    end
    avail_d = avail_q + IqLevelW'(iq_beat_valid_i)
            - (free_i ? IqLevelW'(free_beats_i) : IqLevelW'(0));

    if (clear_i) begin
      wr_ptr_d     = '0;
      block_base_d = '0;
      avail_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      block_base_q <= '0;
      avail_q      <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_d;
      block_base_q <= block_base_d;
      avail_q      <= avail_d;
    end
  end

  // Wait for the beat of the RE, and its second beat at a pitch of 16
  if (TwoBeatRe) begin : gen_two_beat_ready
    assign ready_o = ((IqLevelW'(index_i) + IqLevelW'(two_beats_i)) < avail_q);
  end else begin : gen_one_beat_ready
    assign ready_o = (IqLevelW'(index_i) < avail_q);
  end

  assign rd_addr   = block_base_q + IqAddrW'(index_i);
  assign rd_swap_o = rd_addr[0];

  if (TwoBeatRe) begin : gen_two_arrays
    localparam int unsigned HalfAddrW = IqAddrW - 1;

    logic                  even_we;
    logic                  odd_we;
    logic  [HalfAddrW-1:0] even_raddr;
    logic  [HalfAddrW-1:0] odd_raddr;
    beat_t                 even_data;
    beat_t                 odd_data;

    // Write each beat into the array of its address parity
    assign even_we = iq_beat_valid_i && !wr_ptr_q[0];
    assign odd_we = iq_beat_valid_i && wr_ptr_q[0];

    // Read the beat at the RE's address and the one after it. The MAC array
    // puts them back in order from the parity of the first.
    assign odd_raddr = rd_addr[IqAddrW-1:1];
    assign even_raddr = rd_addr[IqAddrW-1:1] + HalfAddrW'(rd_addr[0]);

    oyx_ram_1r1w #(
        .Depth (IqBufBeats / 2),
        .Width (AxiDataW),
        .Slices(1)
    ) u_iq_even (
        .clk_i  (clk_i),
        .we_i   (even_we),
        .waddr_i(wr_ptr_q[IqAddrW-1:1]),
        .wdata_i(iq_beat_i.data),
        .re_i   (rd_en_i),
        .raddr_i(even_raddr),
        .rdata_o(even_data)
    );

    oyx_ram_1r1w #(
        .Depth (IqBufBeats / 2),
        .Width (AxiDataW),
        .Slices(1)
    ) u_iq_odd (
        .clk_i  (clk_i),
        .we_i   (odd_we),
        .waddr_i(wr_ptr_q[IqAddrW-1:1]),
        .wdata_i(iq_beat_i.data),
        .re_i   (rd_en_i),
        .raddr_i(odd_raddr),
        .rdata_o(odd_data)
    );

    assign rd_data_o = {odd_data, even_data};
  end else begin : gen_one_array
    oyx_ram_1r1w #(
        .Depth (IqBufBeats),
        .Width (AxiDataW),
        .Slices(1)
    ) u_iq_buf (
        .clk_i  (clk_i),
        .we_i   (iq_beat_valid_i),
        .waddr_i(wr_ptr_q),
        .wdata_i(iq_beat_i.data),
        .re_i   (rd_en_i),
        .raddr_i(rd_addr),
        .rdata_o(rd_data_o)
    );
  end

  // Keep the slot of every beat, for the checks only
`ifndef SYNTHESIS
  slot_t beat_slot_q[IqBufBeats];

  always_ff @(posedge clk_i) begin
    if (iq_beat_valid_i) begin
      beat_slot_q[wr_ptr_q] <= iq_beat_i.slot;
    end
  end
`endif

  `OYX_ASSERT(IqBeatNotNoise, iq_beat_valid_i |-> !iq_beat_i.is_noise)
  `OYX_ASSERT(AvailNotNegative, 32'(avail_q) <= IqBufBeats)
  `OYX_ASSERT(BlockOfPairSlot, free_i |-> (beat_slot_q[block_base_q] == pair_slot_i))

  // Both beats of a wide RE belong to the pair's job
  if (TwoBeatRe) begin : gen_two_beat_checks
    `OYX_ASSERT(SecondBeatOfPairSlot,
                (rd_en_i && two_beats_i) |-> (beat_slot_q[rd_addr+1'b1] == pair_slot_i))
  end

endmodule
