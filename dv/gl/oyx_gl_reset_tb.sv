// Netlist reset from unknown state

`timescale 1ns / 1ps

module oyx_gl_reset_tb;

  localparam int ResetCycles = 4;
  localparam int SyncCycles = 2;
  localparam int IdleCycles = 100;
  localparam int ApbAddrW = 12;
  localparam int ApbDataW = 32;
  localparam int AxiAddrW = 32;
  localparam int AxiDataW = 256;
  localparam int AxiIdW = 4;
  localparam int AxiLenW = 8;

  logic                  clk;
  logic                  rst_n;
  logic                  checking;
  int                    cycle;
  int                    checked;
  int                    errors;

  // APB
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [  ApbAddrW-1:0] apb_paddr;
  logic [  ApbDataW-1:0] apb_pwdata;
  wire  [  ApbDataW-1:0] apb_prdata;
  wire                   apb_pready;
  wire                   apb_pslverr;

  // AXI outputs
  wire  [    AxiIdW-1:0] awid;
  wire  [  AxiAddrW-1:0] awaddr;
  wire  [   AxiLenW-1:0] awlen;
  wire  [           2:0] awsize;
  wire  [           1:0] awburst;
  wire                   awlock;
  wire  [           3:0] awcache;
  wire  [           2:0] awprot;
  wire  [           3:0] awqos;
  wire                   awvalid;
  wire  [  AxiDataW-1:0] wdata;
  wire  [AxiDataW/8-1:0] wstrb;
  wire                   wlast;
  wire                   wvalid;
  wire                   bready;
  wire  [    AxiIdW-1:0] arid;
  wire  [  AxiAddrW-1:0] araddr;
  wire  [   AxiLenW-1:0] arlen;
  wire  [           2:0] arsize;
  wire  [           1:0] arburst;
  wire                   arlock;
  wire  [           3:0] arcache;
  wire  [           2:0] arprot;
  wire  [           3:0] arqos;
  wire                   arvalid;
  wire                   rready;
  wire                   irq;

  oyx_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_psel_i     (apb_psel),
      .apb_penable_i  (apb_penable),
      .apb_pwrite_i   (apb_pwrite),
      .apb_paddr_i    (apb_paddr),
      .apb_pwdata_i   (apb_pwdata),
      .apb_pstrb_i    (4'hf),
      .apb_pprot_i    (3'd0),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    ({AxiIdW{1'b0}}),
      .m_axi_bresp_i  (2'd0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (arlock),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arqos_o  (arqos),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i    ({AxiIdW{1'b0}}),
      .m_axi_rdata_i  ({AxiDataW{1'b0}}),
      .m_axi_rresp_i  (2'd0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (rready),
      .irq_o          (irq)
  );

  // Clock at 2604 ps
  initial begin
    clk = 1'b0;
    forever #1.302 clk = ~clk;
  end

  // Check the control outputs before every rising edge
  task automatic check(input string name, input logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      errors++;
      if (errors <= 20) begin
        $display("gl_reset: cycle %0d %s is %b", cycle, name, value);
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check("m_axi_awvalid_o", awvalid);
      check("m_axi_wvalid_o", wvalid);
      check("m_axi_arvalid_o", arvalid);
      check("m_axi_rready_o", rready);
      check("m_axi_bready_o", bready);
      check("apb_pready_o", apb_pready);
      check("apb_pslverr_o", apb_pslverr);
      check("irq_o", irq);
      checked++;
    end
    cycle++;
  end

  // Read one register over APB
  task automatic apb_read(input logic [ApbAddrW-1:0] addr);
    @(posedge clk);
    #0.2 apb_psel = 1'b1;
    apb_paddr = addr;
    @(posedge clk);
    #0.2 apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1 && cycle < 1000);
    #0.2 apb_psel = 1'b0;
    apb_penable = 1'b0;
    $display("gl_reset: read 0x%03h returned 0x%08h, pslverr %b", addr, apb_prdata, apb_pslverr);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    checked = 0;
    checking = 1'b0;
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;

    // Hold reset, then release it between edges
    $display("gl_reset: reset held for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    #0.6 rst_n = 1'b1;

    // Check from the edge that releases the synchronized reset
    repeat (SyncCycles) @(posedge clk);
    checking = 1'b1;
    $display("gl_reset: synchronized reset released, checking %0d idle cycles", IdleCycles);
    repeat (IdleCycles) @(posedge clk);

    // Read the identification register, then idle again
    apb_read('0);
    repeat (IdleCycles) @(posedge clk);

    if (errors > 0) begin
      $display("gl_reset: FAIL, %0d unknown control output samples", errors);
    end else begin
      $display("gl_reset: PASS, control outputs known in %0d cycles after reset", checked);
    end
    $finish;
  end

endmodule
