// Whitening unit definitions

package oyx_wht_pkg;

  import oyx_pkg::*;

  // IRC shapes, which stop at IrcMaxM in both builds
  localparam int unsigned IrcDimW = $clog2(IrcMaxM + 1);

  // The 16-antenna schemes (16 lanes, adder tree, column-pair W words) serve IRC past
  // 8 antennas
  localparam bit WideUnit = (IrcMaxM > 8);

  // MAC array
  localparam int unsigned MacLanes = WideUnit ? 16 : 4;
  localparam int unsigned MacSampleW = WideUnit ? 24 : 16;
  localparam int unsigned CoefW = 25;
  localparam int unsigned WxW = 24;
  localparam int unsigned ProdW = CoefW + MacSampleW + 2;
  localparam int unsigned AccW = 56;
  // Signed width of the factor sums, whose magnitude stays below 2^51 with L
  // saturated and up to 15 cross terms of 2^47 in a row
  localparam int unsigned FactorSumW = 52;
  // Accumulator bits that the fold and the whitening read
  localparam int unsigned ShortAccW = 46;
  localparam int unsigned HalfShift = 12;
  localparam int unsigned LaneW = $clog2(MacLanes);

  // Cycles from the grant of an issue to the sums of the operation it closes
  localparam int unsigned MacLatency = 4;

  // Cycles from the grant of a tree issue to its two sums
  localparam int unsigned TreeLatency = 6;

  // Tree sums are exact modulo 2^AccW, so a client that keeps fewer bits reads the
  // low ones
  localparam int unsigned TreeSumW = AccW;

  // Clients in priority order
  localparam int unsigned MacClients = 3;
  localparam int unsigned ClientFold = 0;
  localparam int unsigned ClientFactor = 1;
  localparam int unsigned ClientWhiten = 2;

  // W store. The 4-lane unit keeps one word per slot, row and group of four columns.
  // The 16-lane unit keeps floor(M/2) + 1 words per slot, each holding column p in
  // lanes p up and column M - p in the lanes below p.
  localparam int unsigned WGroups = WideUnit ? 1 : IrcMaxM / MacLanes;
  localparam int unsigned WWordsPerSlot = WideUnit ? IrcMaxM / 2 + 1 : IrcMaxM * WGroups;
  localparam int unsigned WDepth = NumWSlots * WWordsPerSlot;
  localparam int unsigned WAddrW = $clog2(WDepth);
  localparam int unsigned WWordW = $clog2(WWordsPerSlot);

  typedef struct packed {
    logic signed [WxW-1:0] im;
    logic signed [WxW-1:0] re;
  } wx_t;

  typedef wx_t [MacLanes-1:0] wword_t;

  // Sample operand of a lane, bitwise a cplx16_t in the 4-lane unit
  typedef struct packed {
    logic signed [MacSampleW-1:0] im;
    logic signed [MacSampleW-1:0] re;
  } mac_sample_t;

  typedef struct packed {
    logic signed [CoefW-1:0] im;
    logic signed [CoefW-1:0] re;
  } coef_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  // Factor outcome
  typedef enum logic [1:0] {
    MODE_ZERO = 2'd0,
    MODE_CHOLESKY = 2'd1,
    MODE_DIAGONAL = 2'd2
  } wmode_e;

  localparam int unsigned EW = 5;
  localparam int unsigned WaW = 6;
  localparam int unsigned KW = 7;

  typedef struct packed {
    wmode_e mode;
    logic [EW-1:0] e;
    logic [WaW-1:0] wa;
  } wfactor_t;

  // Coefficient source of an issue
  // COEF_PAIR gives lanes below MacLanes / 2 the W word lane coef_lane and the others
  // lane coef_lane2. Only the 16-lane unit decodes it.
  typedef enum logic [1:0] {
    COEF_IMM = 2'd0,
    COEF_LANES = 2'd1,
    COEF_BROADCAST = 2'd2,
    COEF_PAIR = 2'd3
  } coef_src_e;

  // One issue of up to MacLanes complex products. Lanes accumulate from first to last,
  // and hi shifts the products by HalfShift bits in the 4-lane unit. A tree issue
  // sums its own products across the lanes below split and from split up, and leaves
  // the lane accumulators alone. The 4-lane unit ignores tree, split and coef_lane2,
  // and its clients drive them to zero.
  typedef struct packed {
    logic first;
    logic last;
    logic hi;
    logic tree;
    logic [LaneW:0] split;
    logic [MacLanes-1:0] lanes;
    mac_sample_t [MacLanes-1:0] sample;
    coef_src_e coef_src;
    logic [LaneW-1:0] coef_lane;
    logic [LaneW-1:0] coef_lane2;
    coef_t [MacLanes-1:0] coef_imm;
    logic [WAddrW-1:0] waddr;
  } mac_req_t;

  typedef struct packed {
    logic [$clog2(MacClients)-1:0] client;
    acc_t [MacLanes-1:0] lane_sums;
  } mac_rsp_t;

  typedef struct packed {
    logic signed [TreeSumW-1:0] im;
    logic signed [TreeSumW-1:0] re;
  } tree_sum_t;

  // Sums of a tree issue: lo over the lanes below split, hi over the rest
  typedef struct packed {
    logic [$clog2(MacClients)-1:0] client;
    tree_sum_t lo;
    tree_sum_t hi;
  } tree_rsp_t;

  // W word p of slot s in the 16-lane unit, at 9 s + p for MaxM = 16
  function automatic logic [WAddrW-1:0] wword_addr(wslot_t slot, logic [WWordW-1:0] word);
    return WAddrW'(WAddrW'(slot) * WAddrW'(WWordsPerSlot)) + WAddrW'(word);
  endfunction

  // Slot of a W store address, for the checks
  function automatic wslot_t wword_slot(logic [WAddrW-1:0] addr);
    wslot_t slot;
    slot = '0;
    for (int s = 1; s < NumWSlots; s++) begin
      if (32'(addr) >= s * WWordsPerSlot) begin
        slot = wslot_t'(s);
      end
    end
    return slot;
  endfunction

  // Split a 24-bit part into the halves that the 16-bit sample side takes
  function automatic logic signed [15:0] half_lo(logic [HalfShift-1:0] value);
    return 16'({4'd0, value});
  endfunction

  function automatic logic signed [15:0] half_hi(logic signed [WxW-HalfShift-1:0] value);
    return 16'(value);
  endfunction

endpackage
