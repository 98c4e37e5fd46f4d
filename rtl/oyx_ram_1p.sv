// Single-port RAM

`include "oyx_assert.svh"

module oyx_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;

  if (!UseMacro) begin : gen_flops

    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // Pick the macro shape
    localparam int unsigned MacroKind =
        (Depth <= 64 && Width > 128) ? 0 :
        (Depth <= 128) ? 1 :
        (Width <= 128) ? 2 : 3;
    localparam int unsigned MacroDepth = (MacroKind == 0) ? 64 : (MacroKind == 1) ? 128 : 256;
    localparam int unsigned MacroWidth =
        (MacroKind == 0) ? 256 : (MacroKind == 1) ? 64 : (MacroKind == 2) ? 32 : 256;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [  PadWidth-1:0]               wdata_pad;
    logic [      Rows-1:0][PadWidth-1:0] rdata_rows;
    logic [MacroAddrW-1:0]               macro_addr;
    logic [      RowW-1:0]               row;

    assign wdata_pad  = PadWidth'(wdata_i);
    assign macro_addr = MacroAddrW'(addr_i);

    // Split the address into row and macro address. Read data is defined only in
    // the cycle after a read, because the macros drive unknown data otherwise.
    if (Rows > 1) begin : gen_row
      logic [RowW-1:0] rd_row_q;

      assign row = addr_i[AddrW-1:MacroAddrW];

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_row_q <= row;
        end
      end

      assign rdata_o = rdata_rows[rd_row_q][Width-1:0];
    end else begin : gen_one_row
      assign row = '0;
      assign rdata_o = rdata_rows[0][Width-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_rows
      logic ce;

      assign ce = en_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_cols
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = rd;

        if (MacroKind == 0) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MacroKind == 1) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (MacroKind == 2) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

  end

  `OYX_ASSERT_AT(AddrInRange, clk_i, 1'b1, en_i |-> (32'(addr_i) < Depth))

endmodule
