// IQ stream checks at the equalizer

`include "oyx_assert.svh"

module oyx_check_iq
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  iq_beat_valid_i,
    input logic [CreditRetW-1:0] iq_credit_o
);

  localparam int unsigned HeldW = $clog2(IqBufBeats + 1) + 1;

  // Beats taken and not yet returned as credits
  logic [HeldW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldW'(iq_beat_valid_i) - HeldW'(iq_credit_o);
    end
  end

  // The stream has no ready, so a beat is taken in the one cycle its valid is
  // high and the data can change in the next. The beat must therefore find a
  // free place in the IQ buffer on arrival.
  `OYX_ASSERT(IqBeatHasPlace, iq_beat_valid_i |-> 32'(held_q) < IqBufBeats)

  // Return credits only for beats already taken
  `OYX_ASSERT(IqCreditTaken, 32'(iq_credit_o) <= 32'(held_q))

endmodule

bind oyx_eq oyx_check_iq u_check_iq (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(clear_i),
    .iq_beat_valid_i(iq_beat_valid_i),
    .iq_credit_o(iq_credit_o)
);
