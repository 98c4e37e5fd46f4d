// Two-port RAM stand-in for proofs

// The read data is left undriven, so the proof treats it as a free input in every cycle. No
// property depends on stored words, and the macro models would only add state.
module oyx_ram_1r1w #(
    parameter int unsigned Depth   = 64,
    parameter int unsigned Width   = 64,
    parameter int unsigned Slices  = 1,
    parameter bit          Shallow = 1'b0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk_i,
    input  logic [       Slices-1:0] we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNDRIVEN */
    output logic [        Width-1:0] rdata_o
    /* verilator lint_on UNDRIVEN */
);
endmodule
