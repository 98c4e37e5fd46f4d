// Top-level pins and the device under test

#pragma once

#include <cstdint>
#include <memory>
#include <string>

namespace tb {

constexpr int kBeatBytes = 32;
constexpr int kBeatWords = kBeatBytes / 4;

struct Pins {
  // Driven by the testbench
  uint8_t rst_n = 0;
  uint8_t psel = 0;
  uint8_t penable = 0;
  uint8_t pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  uint8_t awready = 0;
  uint8_t wready = 0;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  uint8_t bvalid = 0;
  uint8_t arready = 0;
  uint8_t rid = 0;
  uint32_t rdata[kBeatWords] = {};
  uint8_t rresp = 0;
  uint8_t rlast = 0;
  uint8_t rvalid = 0;

  // Driven by the block
  uint32_t prdata = 0;
  uint8_t pready = 0;
  uint8_t pslverr = 0;
  uint8_t awid = 0;
  uint32_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awlock = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  uint8_t awqos = 0;
  uint8_t awvalid = 0;
  uint32_t wdata[kBeatWords] = {};
  uint32_t wstrb = 0;
  uint8_t wlast = 0;
  uint8_t wvalid = 0;
  uint8_t bready = 0;
  uint8_t arid = 0;
  uint32_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arlock = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  uint8_t arqos = 0;
  uint8_t arvalid = 0;
  uint8_t rready = 0;
  uint8_t irq = 0;
};

// One clock cycle is drive() with the clock low, then clock() for the rising
// edge. Inputs must not change between the two calls.
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void drive(Pins& pins) = 0;
  virtual void clock(Pins& pins) = 0;
  virtual bool failed(std::string* why) = 0;
  virtual void enable_assertions(bool on) = 0;
  virtual const char* kind() const = 0;
};

struct DutOptions {
  uint64_t seed = 1;
  std::string trace_file;
  std::string fault;
};

// Provided by the RTL build or by the model build
std::unique_ptr<Dut> make_dut(const DutOptions& options);

}  // namespace tb
