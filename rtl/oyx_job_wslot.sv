// Whitening store slots

`include "oyx_assert.svh"

module oyx_job_wslot
  import oyx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Slots for the PRBs of a starting pair, lowest free first
    input  logic   take_i,
    input  logic   take_two_i,
    output logic   one_free_o,
    output logic   two_free_o,
    output wslot_t first_o,
    output wslot_t second_o,

    // Slots released after the last fold of their PRB
    input logic   free_valid_i,
    input wslot_t free_i,

    output logic idle_o
);

  logic   [NumWSlots-1:0] free_q;
  logic   [NumWSlots-1:0] free_d;
  logic   [NumWSlots-1:0] rest;
  logic   [NumWSlots-1:0] taken;
  logic                   first_any;
  logic                   second_any;
  wslot_t                 first;
  wslot_t                 second;

  // Find the two lowest free slots
  always_comb begin
    first_any = 1'b0;
    first     = '0;
    for (int w = NumWSlots - 1; w >= 0; w--) begin
      if (free_q[w]) begin
        first_any = 1'b1;
        first     = wslot_t'(w);
      end
    end
  end

  always_comb begin
    rest = free_q;
    rest[first] = 1'b0;
    second_any = 1'b0;
    second = '0;
    for (int w = NumWSlots - 1; w >= 0; w--) begin
      if (rest[w]) begin
        second_any = 1'b1;
        second     = wslot_t'(w);
      end
    end
  end

  assign one_free_o = first_any;
  assign two_free_o = first_any && second_any;
  assign first_o    = first;
  assign second_o   = second;

  // Take and release
  always_comb begin
    taken = '0;
    if (take_i) begin
      taken[first] = 1'b1;
      if (take_two_i) begin
        taken[second] = 1'b1;
      end
    end

    free_d = free_q & ~taken;
    if (free_valid_i) begin
      free_d[free_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else if (clear_i) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  assign idle_o = &free_q;

  // A slot alternates between taken and freed
  `OYX_ASSERT_NEVER(take_none_free_a, take_i && !first_any)
  `OYX_ASSERT_NEVER(take_two_one_free_a, take_i && take_two_i && !second_any)
  `OYX_ASSERT_NEVER(take_in_use_a, (taken & ~free_q) != '0)
  `OYX_ASSERT_NEVER(free_while_free_a, free_valid_i && free_q[free_i])
  `OYX_ASSERT_NEVER(take_two_same_a, take_i && take_two_i && (first == second))

endmodule
