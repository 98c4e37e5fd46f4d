// Two-port RAM, one read and one write port

`include "oyx_assert.svh"

module oyx_ram_1r1w #(
    parameter int unsigned Depth   = 64,
    parameter int unsigned Width   = 64,
    parameter int unsigned Slices  = 1,
    // Map an array of at most 32 words to fakeregfile_32x46
    parameter bit          Shallow = 1'b0
) (
    input  logic                     clk_i,
    input  logic [       Slices-1:0] we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned SliceW = Width / Slices;
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = ((Depth * Width) > FlopMaxBits) || (Shallow && (Depth <= 32));

  if (Width % Slices != 0) begin : gen_bad_slices
    $fatal(1, "Width must be a multiple of Slices");
  end

  if (!UseMacro) begin : gen_flops

    logic [Slices-1:0][SliceW-1:0] mem_q   [Depth];
    logic [ Width-1:0]             rdata_q;

    always_ff @(posedge clk_i) begin
      for (int s = 0; s < Slices; s++) begin
        if (we_i[s]) begin
          mem_q[waddr_i][s] <= wdata_i[s*SliceW+:SliceW];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // Pick the register file shape
    localparam bit UseShallow = Shallow && (Depth <= 32);
    localparam int unsigned MacroDepth = UseShallow ? 32 : (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = UseShallow ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = Cols * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [     Width-1:0]               bit_we;
    logic [  PadWidth-1:0]               wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the masked mapping reads it, and only for slices narrower than a macro
    logic [  PadWidth-1:0]               wmask_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      Rows-1:0][PadWidth-1:0] rdata_rows;
    logic [MacroAddrW-1:0]               macro_waddr;
    logic [MacroAddrW-1:0]               macro_raddr;
    logic [      RowW-1:0]               wr_row;
    logic [      RowW-1:0]               rd_row;

    // Expand slice enables to bit masks
    for (genvar s = 0; s < Slices; s++) begin : gen_bit_we
      assign bit_we[s*SliceW+:SliceW] = {SliceW{we_i[s]}};
    end

    assign wdata_pad   = PadWidth'(wdata_i);
    assign wmask_pad   = PadWidth'(bit_we);
    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);

    // Split the addresses into row and macro address. Read data is defined only in
    // the cycle after a read, because the macros drive unknown data otherwise.
    if (Rows > 1) begin : gen_row
      logic [RowW-1:0] rd_row_q;

      assign wr_row = waddr_i[AddrW-1:MacroAddrW];
      assign rd_row = raddr_i[AddrW-1:MacroAddrW];

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rdata_o = rdata_rows[rd_row_q][Width-1:0];
    end else begin : gen_one_row
      assign wr_row  = '0;
      assign rd_row  = '0;
      assign rdata_o = rdata_rows[0][Width-1:0];
    end

    // Slices that cover whole macros switch the macro write enables and tie
    // the bit masks high, to avoid fanning one enable out to every mask pin
    localparam bit WholeMacroSlices = (Slices == 1) || ((SliceW % MacroWidth) == 0);

    for (genvar r = 0; r < Rows; r++) begin : gen_rows
      logic ren;

      assign ren = re_i && (rd_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_cols
        logic [MacroWidth-1:0] rd;
        logic                  wen;
        logic [MacroWidth-1:0] wmask;

        if (WholeMacroSlices) begin : gen_macro_we
          localparam int unsigned Slice = (c * MacroWidth) / SliceW;

          assign wen   = we_i[Slice] && (wr_row == RowW'(r));
          assign wmask = '1;
        end else begin : gen_bit_mask
          assign wen   = (|we_i) && (wr_row == RowW'(r));
          assign wmask = wmask_pad[c*MacroWidth+:MacroWidth];
        end

        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = rd;

        if (MacroDepth == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else if (MacroDepth == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd)
          );
        end
      end
    end

  end

  `OYX_ASSERT_AT(WriteAddrInRange, clk_i, 1'b1, (|we_i) |-> (32'(waddr_i) < Depth))
  `OYX_ASSERT_AT(ReadAddrInRange, clk_i, 1'b1, re_i |-> (32'(raddr_i) < Depth))

endmodule
