// Reset synchronizer

`include "oyx_assert.svh"

module oyx_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is the asynchronous reset of the block by design
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert asynchronously, release on the second edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  `OYX_ASSERT_AT(FirstStageLeads, clk_i, 1'b1, rst_no |-> sync_q[0])

endmodule
