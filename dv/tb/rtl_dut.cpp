// Verilated RTL behind the pins

#include <memory>
#include <string>

#include "Voyx_top.h"
#include "pins.h"
#include "verilated.h"

#if VM_TRACE
#include "verilated_fst_c.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

class RtlDut : public Dut {
 public:
  explicit RtlDut(const DutOptions& options) : context_(std::make_unique<VerilatedContext>()) {
    // Random initial state from the test seed; assertion failures are
    // collected here instead of ending the process
    context_->randReset(2);
    context_->randSeed(static_cast<int>(options.seed % 0x7FFFFFFF) + 1);
    context_->fatalOnError(false);
    top_ = std::make_unique<Voyx_top>(context_.get(), "top");
#if VM_TRACE
    if (!options.trace_file.empty()) {
      context_->traceEverOn(true);
      trace_ = std::make_unique<VerilatedFstC>();
      top_->trace(trace_.get(), 99);
      trace_->open(options.trace_file.c_str());
    }
#endif
  }

  ~RtlDut() override {
    Verilated::threadContextp(context_.get());
    top_->final();
#if VM_COVERAGE
    // Write the counts of a coverage build to the working directory, one file
    // per model, because a test can build several
    static int written = 0;
    context_->coveragep()->write("coverage_" + std::to_string(written++) + ".dat");
#endif
#if VM_TRACE
    if (trace_) {
      trace_->close();
    }
#endif
  }

  void drive(Pins& p) override {
    // A test can hold several blocks, and assertion messages go to the
    // context of the calling thread
    Verilated::threadContextp(context_.get());
    top_->rst_ni = p.rst_n;
    top_->apb_psel_i = p.psel;
    top_->apb_penable_i = p.penable;
    top_->apb_pwrite_i = p.pwrite;
    top_->apb_paddr_i = p.paddr;
    top_->apb_pwdata_i = p.pwdata;
    top_->apb_pstrb_i = p.pstrb;
    top_->apb_pprot_i = p.pprot;
    top_->m_axi_awready_i = p.awready;
    top_->m_axi_wready_i = p.wready;
    top_->m_axi_bid_i = p.bid;
    top_->m_axi_bresp_i = p.bresp;
    top_->m_axi_bvalid_i = p.bvalid;
    top_->m_axi_arready_i = p.arready;
    top_->m_axi_rid_i = p.rid;
    for (int word = 0; word < kBeatWords; ++word) {
      top_->m_axi_rdata_i[word] = p.rdata[word];
    }
    top_->m_axi_rresp_i = p.rresp;
    top_->m_axi_rlast_i = p.rlast;
    top_->m_axi_rvalid_i = p.rvalid;
    top_->clk_i = 0;
    top_->eval();
    dump();

    p.prdata = top_->apb_prdata_o;
    p.pready = top_->apb_pready_o;
    p.pslverr = top_->apb_pslverr_o;
    p.awid = top_->m_axi_awid_o;
    p.awaddr = top_->m_axi_awaddr_o;
    p.awlen = top_->m_axi_awlen_o;
    p.awsize = top_->m_axi_awsize_o;
    p.awburst = top_->m_axi_awburst_o;
    p.awlock = top_->m_axi_awlock_o;
    p.awcache = top_->m_axi_awcache_o;
    p.awprot = top_->m_axi_awprot_o;
    p.awqos = top_->m_axi_awqos_o;
    p.awvalid = top_->m_axi_awvalid_o;
    for (int word = 0; word < kBeatWords; ++word) {
      p.wdata[word] = top_->m_axi_wdata_o[word];
    }
    p.wstrb = top_->m_axi_wstrb_o;
    p.wlast = top_->m_axi_wlast_o;
    p.wvalid = top_->m_axi_wvalid_o;
    p.bready = top_->m_axi_bready_o;
    p.arid = top_->m_axi_arid_o;
    p.araddr = top_->m_axi_araddr_o;
    p.arlen = top_->m_axi_arlen_o;
    p.arsize = top_->m_axi_arsize_o;
    p.arburst = top_->m_axi_arburst_o;
    p.arlock = top_->m_axi_arlock_o;
    p.arcache = top_->m_axi_arcache_o;
    p.arprot = top_->m_axi_arprot_o;
    p.arqos = top_->m_axi_arqos_o;
    p.arvalid = top_->m_axi_arvalid_o;
    p.rready = top_->m_axi_rready_o;
    p.irq = top_->irq_o;
  }

  void clock(Pins&) override {
    Verilated::threadContextp(context_.get());
    top_->clk_i = 1;
    top_->eval();
    dump();
  }

  bool failed(std::string* why) override {
    if (context_->gotError()) {
      *why = "RTL assertion or $error fired (see the message above)";
      return true;
    }
    if (context_->gotFinish()) {
      *why = "RTL called $finish or $stop";
      return true;
    }
    return false;
  }

  void enable_assertions(bool on) override { context_->assertOn(on); }

  const char* kind() const override { return "RTL"; }

 private:
  void dump() {
    context_->timeInc(1);
#if VM_TRACE
    if (trace_) {
      trace_->dump(context_->time());
    }
#endif
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Voyx_top> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedFstC> trace_;
#endif
};

}  // namespace

std::unique_ptr<Dut> make_dut(const DutOptions& options) {
  return std::make_unique<RtlDut>(options);
}

}  // namespace tb
