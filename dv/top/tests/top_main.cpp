// kh_nvme test program

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vkh_nvme.h"
#ifndef KH_GATES
#include "Vkh_nvme___024root.h"
#endif
#include "bench.h"
#include "fake_nvme.h"
#include "top_cover.h"
#include "top_tests.h"
#include "verilated.h"

namespace kh {

// Pins to and from the Verilated top
class VerilatedDut : public DutPort {
 public:
  // Apply reset before the first clock edge, as a chip's asynchronous reset
  // acts on its level. The model starts from random state, and the
  // synchronized reset may start low, where its falling edge from rst_ni
  // would then be lost and the first edge would clock that state into the
  // assertions. Drop rst_ni through the synchronizer's test bypass so that
  // every unit sees a falling reset edge, then close the bypass with the
  // synchronizer cleared.
  explicit VerilatedDut(VerilatedContext* context) : top(new Vkh_nvme(context)) {
    top->clk_i = 0;
    top->dft_test_en_i = 1;
    top->rst_ni = 1;
    top->eval();
    top->rst_ni = 0;
    top->eval();
    top->dft_test_en_i = 0;
    top->eval();
  }
  ~VerilatedDut() override { top->final(); }

  void low(Pins& p) override {
    Vkh_nvme& t = *top;
    t.clk_i = 0;
    t.rst_ni = p.ctrl.rst_n;

    // BAR0 slave inputs
    t.s_bar_awid_i = p.bar.awid;
    t.s_bar_awaddr_i = p.bar.awaddr;
    t.s_bar_awlen_i = p.bar.awlen;
    t.s_bar_awsize_i = p.bar.awsize;
    t.s_bar_awburst_i = p.bar.awburst;
    t.s_bar_awvalid_i = p.bar.awvalid;
    t.s_bar_wdata_i = p.bar.wdata;
    t.s_bar_wstrb_i = p.bar.wstrb;
    t.s_bar_wlast_i = p.bar.wlast;
    t.s_bar_wvalid_i = p.bar.wvalid;
    t.s_bar_bready_i = p.bar.bready;
    t.s_bar_arid_i = p.bar.arid;
    t.s_bar_araddr_i = p.bar.araddr;
    t.s_bar_arlen_i = p.bar.arlen;
    t.s_bar_arsize_i = p.bar.arsize;
    t.s_bar_arburst_i = p.bar.arburst;
    t.s_bar_arvalid_i = p.bar.arvalid;
    t.s_bar_rready_i = p.bar.rready;

    // Host master inputs
    t.m_host_awready_i = p.host.awready;
    t.m_host_wready_i = p.host.wready;
    t.m_host_bid_i = p.host.bid;
    t.m_host_bresp_i = p.host.bresp;
    t.m_host_bvalid_i = p.host.bvalid;
    t.m_host_arready_i = p.host.arready;
    t.m_host_rid_i = p.host.rid;
    for (int i = 0; i < 8; ++i) t.m_host_rdata_i[i] = p.host.rdata[i];
    t.m_host_rresp_i = p.host.rresp;
    t.m_host_rlast_i = p.host.rlast;
    t.m_host_rvalid_i = p.host.rvalid;

    // MSI-X and function state
    t.msix_ready_i = p.msix.ready;
    t.msix_enable_i = p.msix.enable;
    t.msix_func_mask_i = p.msix.func_mask;
    t.bus_master_en_i = p.ctrl.bus_master_en;
    t.flr_req_i = p.ctrl.flr_req;

    // Media streams
    t.m_mreq_tready_i = p.media.req_ready;
    for (int i = 0; i < 4; ++i) t.s_msts_tdata_i[i] = p.media.sts_data[i];
    t.s_msts_tlast_i = p.media.sts_last;
    t.s_msts_tvalid_i = p.media.sts_valid;

    // Buffer slave inputs
    t.s_buf_awid_i = p.buf.awid;
    t.s_buf_awaddr_i = p.buf.awaddr;
    t.s_buf_awlen_i = p.buf.awlen;
    t.s_buf_awsize_i = p.buf.awsize;
    t.s_buf_awburst_i = p.buf.awburst;
    t.s_buf_awvalid_i = p.buf.awvalid;
    for (int i = 0; i < 8; ++i) t.s_buf_wdata_i[i] = p.buf.wdata[i];
    t.s_buf_wstrb_i = p.buf.wstrb;
    t.s_buf_wlast_i = p.buf.wlast;
    t.s_buf_wvalid_i = p.buf.wvalid;
    t.s_buf_bready_i = p.buf.bready;
    t.s_buf_arid_i = p.buf.arid;
    t.s_buf_araddr_i = p.buf.araddr;
    t.s_buf_arlen_i = p.buf.arlen;
    t.s_buf_arsize_i = p.buf.arsize;
    t.s_buf_arburst_i = p.buf.arburst;
    t.s_buf_arvalid_i = p.buf.arvalid;
    t.s_buf_rready_i = p.buf.rready;

    // APB and power
    t.apb_paddr_i = p.apb.paddr;
    t.apb_psel_i = p.apb.psel;
    t.apb_penable_i = p.apb.penable;
    t.apb_pwrite_i = p.apb.pwrite;
    t.apb_pwdata_i = p.apb.pwdata;
    t.apb_pstrb_i = p.apb.pstrb;
    t.apb_pprot_i = p.apb.pprot;
    t.pm_quiesce_req_i = p.ctrl.quiesce_req;
    t.dft_test_en_i = p.ctrl.dft_test_en;

    t.eval();

    // Outputs
    p.bar.awready = t.s_bar_awready_o;
    p.bar.wready = t.s_bar_wready_o;
    p.bar.bid = t.s_bar_bid_o;
    p.bar.bresp = t.s_bar_bresp_o;
    p.bar.bvalid = t.s_bar_bvalid_o;
    p.bar.arready = t.s_bar_arready_o;
    p.bar.rid = t.s_bar_rid_o;
    p.bar.rdata = t.s_bar_rdata_o;
    p.bar.rresp = t.s_bar_rresp_o;
    p.bar.rlast = t.s_bar_rlast_o;
    p.bar.rvalid = t.s_bar_rvalid_o;

    p.host.awid = t.m_host_awid_o;
    p.host.awaddr = t.m_host_awaddr_o;
    p.host.awlen = t.m_host_awlen_o;
    p.host.awsize = t.m_host_awsize_o;
    p.host.awburst = t.m_host_awburst_o;
    p.host.awcache = t.m_host_awcache_o;
    p.host.awprot = t.m_host_awprot_o;
    p.host.awvalid = t.m_host_awvalid_o;
    for (int i = 0; i < 8; ++i) p.host.wdata[i] = t.m_host_wdata_o[i];
    p.host.wstrb = t.m_host_wstrb_o;
    p.host.wlast = t.m_host_wlast_o;
    p.host.wvalid = t.m_host_wvalid_o;
    p.host.bready = t.m_host_bready_o;
    p.host.arid = t.m_host_arid_o;
    p.host.araddr = t.m_host_araddr_o;
    p.host.arlen = t.m_host_arlen_o;
    p.host.arsize = t.m_host_arsize_o;
    p.host.arburst = t.m_host_arburst_o;
    p.host.arcache = t.m_host_arcache_o;
    p.host.arprot = t.m_host_arprot_o;
    p.host.arvalid = t.m_host_arvalid_o;
    p.host.rready = t.m_host_rready_o;

    p.msix.valid = t.msix_valid_o;
    p.msix.addr = t.msix_addr_o;
    p.msix.data = t.msix_data_o;
    p.ctrl.flr_done = t.flr_done_o;

    for (int i = 0; i < 4; ++i) p.media.req_data[i] = t.m_mreq_tdata_o[i];
    p.media.req_last = t.m_mreq_tlast_o;
    p.media.req_valid = t.m_mreq_tvalid_o;
    p.media.sts_ready = t.s_msts_tready_o;

    p.buf.awready = t.s_buf_awready_o;
    p.buf.wready = t.s_buf_wready_o;
    p.buf.bid = t.s_buf_bid_o;
    p.buf.bresp = t.s_buf_bresp_o;
    p.buf.bvalid = t.s_buf_bvalid_o;
    p.buf.arready = t.s_buf_arready_o;
    p.buf.rid = t.s_buf_rid_o;
    for (int i = 0; i < 8; ++i) p.buf.rdata[i] = t.s_buf_rdata_o[i];
    p.buf.rresp = t.s_buf_rresp_o;
    p.buf.rlast = t.s_buf_rlast_o;
    p.buf.rvalid = t.s_buf_rvalid_o;

    p.apb.pready = t.apb_pready_o;
    p.apb.prdata = t.apb_prdata_o;
    p.apb.pslverr = t.apb_pslverr_o;
    p.apb.fw_irq = t.fw_irq_o;
    p.ctrl.quiesce_ack = t.pm_quiesce_ack_o;
    p.ctrl.clk_en = uint16_t(t.pm_clk_en_o);
  }

  void high() override {
    top->clk_i = 1;
    top->eval();
  }

#ifdef KH_GATES
  // A netlist keeps no probe signals, so the tests that need them fail
  bool probes(Probes&) override { return false; }
#else
  bool probes(Probes& out) override {
    const auto& r = *top->rootp;
    out.ar_cause = uint8_t(r.kh_nvme__DOT__u_probes__DOT__probe_ar_cause);
    out.w_cause = uint8_t(r.kh_nvme__DOT__u_probes__DOT__probe_w_cause);
    out.db_done = r.kh_nvme__DOT__u_probes__DOT__probe_db_done;
    out.db_drop = r.kh_nvme__DOT__u_probes__DOT__probe_db_drop;
    out.db_cycles = uint8_t(r.kh_nvme__DOT__u_probes__DOT__probe_db_cycles);
    out.sq_req = uint64_t(r.kh_nvme__DOT__u_probes__DOT__probe_sq_req);
    return true;
  }
#endif

  std::unique_ptr<Vkh_nvme> top;
};

}  // namespace kh

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string name;
  const char* arg = context->commandArgsPlusMatch("test=");
  if (arg && std::strlen(arg) > 6) name = arg + 6;
  const uint64_t seed = context->randSeed() ? uint64_t(context->randSeed()) : 1;
#ifdef KH_LEAN_BUILD
  const bool lean = true;
#else
  const bool lean = false;
#endif

  const kh::TopTest* test = kh::find_test(name);
  if (!test) test = kh::find_cover_test(name);
  if (!test) {
    std::printf("unknown test '%s'; the tests are:\n", name.c_str());
    kh::list_tests();
    kh::list_cover_tests();
    std::printf("TEST FAILED\n");
    return 1;
  }
  // +fake runs the test against the serial stand-in, to check the test itself
  const bool fake = std::strlen(context->commandArgsPlusMatch("fake")) > 0;
  std::printf("test %s, seed %llu, %s build%s\n", name.c_str(), (unsigned long long)seed, lean ? "lean" : "default",
              fake ? ", serial stand-in in place of kh_nvme" : "");
  std::unique_ptr<kh::DutPort> dut;
  kh::FakeNvme* stand_in = nullptr;
  if (fake) {
    stand_in = new kh::FakeNvme();
    dut.reset(stand_in);
  } else {
    dut.reset(new kh::VerilatedDut(context.get()));
  }
  kh::Bench bench(*dut, seed, lean);
#ifdef KH_SMALL_BUILD
  // Match the namespace count of the layout size
  bench.model.config().namespaces = 2;
  std::printf("layout size: 2 namespaces\n");
#endif
#ifdef KH_GATES
  std::printf("synthesized netlist\n");
#endif
  // Set the progress line interval in cycles
  const char* progress = context->commandArgsPlusMatch("progress=");
  if (progress && std::strlen(progress) > 10) bench.progress_every = std::strtoull(progress + 10, nullptr, 10);
  if (stand_in) {
    stand_in->host = &bench.host;
    stand_in->model = &bench.model;
    stand_in->identify_data = &bench.fw.identify_data;
  }
  test->run(bench);

  const unsigned failures = kh::Checker::get().failures();
  std::printf("[%10llu] %s: %u failures\n", (unsigned long long)bench.cycle, name.c_str(), failures);
  if (failures) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
