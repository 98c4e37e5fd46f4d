// First PRB address of a stream

`include "oyx_assert.svh"

module oyx_job_offset
  import oyx_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             start_i,
    input  addr_t            base_i,
    input  addr_t            stride_i,
    input  logic  [PrbW-1:0] index_i,
    output logic             busy_o,
    output addr_t            addr_o
);

  // The start PRB is absolute, so base + index x stride is formed by shift and add, one index bit
  // per cycle, to keep a multiplier out of the address path.
  addr_t sum_q;
  addr_t step_q;
  logic [PrbW-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (clear_i) begin
      index_q <= '0;
    end else if (start_i) begin
      index_q <= index_i;
    end else begin
      index_q <= index_q >> 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sum_q  <= base_i;
      step_q <= stride_i;
    end else if (index_q != '0) begin
      if (index_q[0]) begin
        sum_q <= sum_q + step_q;
      end
      step_q <= step_q << 1;
    end
  end

  assign busy_o = start_i || (index_q != '0);
  assign addr_o = sum_q;

  `OYX_ASSERT_NEVER(start_while_busy_a, start_i && (index_q != '0))

endmodule
