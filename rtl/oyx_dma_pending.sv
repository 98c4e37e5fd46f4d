// DMA work pending per job slot

`include "oyx_assert.svh"

module oyx_dma_pending
  import oyx_pkg::*;
  import oyx_dma_pkg::*;
#(
    parameter int unsigned Adds = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic  [    Adds-1:0] add_i,
    input  slot_t [    Adds-1:0] add_slot_i,
    input  logic                 done_i,
    input  slot_t                done_slot_i,
    output logic  [NumSlots-1:0] busy_o
);

  logic [NumSlots-1:0][PendW-1:0] pend_d;
  logic [NumSlots-1:0][PendW-1:0] pend_q;

  // Count each slot up per item taken and down when one is done
  always_comb begin
    for (int t = 0; t < NumSlots; t++) begin
      pend_d[t] = pend_q[t];
      for (int a = 0; a < Adds; a++) begin
        if (add_i[a] && (add_slot_i[a] == slot_t'(t))) begin
          pend_d[t] = pend_d[t] + 1'b1;
        end
      end
      if (done_i && (done_slot_i == slot_t'(t))) begin
        pend_d[t] = pend_d[t] - 1'b1;
      end
      if (clear_i) begin
        pend_d[t] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  for (genvar t = 0; t < NumSlots; t++) begin : gen_busy
    assign busy_o[t] = (pend_q[t] != '0);

    `OYX_ASSERT(PendingNoWrap, pend_q[t] != '1)
  end

endmodule
