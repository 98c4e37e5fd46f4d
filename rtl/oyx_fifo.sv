// Flop FIFO

`include "oyx_assert.svh"

module oyx_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(Depth+1)-1:0] level_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  T                  mem_q    [Depth];
  logic [  PtrW-1:0] wr_ptr_d;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_d;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] level_d;
  logic [LevelW-1:0] level_q;
  logic              push;
  logic              pop;

  assign in_ready_o = (level_q != FullLevel);
  assign out_valid_o = (level_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign level_o = level_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Advance pointers and level
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    level_d  = level_q;

    if (push) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end

    if (clear_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      level_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      level_q  <= level_d;
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Handshake checks, relaxed by a clear
  logic in_stalled;
  logic out_stalled;

  assign in_stalled  = in_valid_i && !in_ready_o && !clear_i;
  assign out_stalled = out_valid_o && !out_ready_i && !clear_i;

  `OYX_ASSERT(LevelInRange, 32'(level_q) <= Depth)
  `OYX_ASSERT(PointerInRange, (32'(wr_ptr_q) < Depth) && (32'(rd_ptr_q) < Depth))
  `OYX_ASSERT(PointersMatchLevel, 32'(wr_ptr_q) == (32'(rd_ptr_q) + 32'(level_q)) % Depth)
  `OYX_ASSERT(InputHeld, in_stalled |=> in_valid_i && $stable(in_data_i))
  `OYX_ASSERT(OutputHeld, out_stalled |=> out_valid_o && $stable(out_data_o))
  `OYX_ASSERT(ClearEmpties, clear_i |=> !out_valid_o)

endmodule
