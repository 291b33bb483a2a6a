// Combinational path check at the ports

#include "comb_paths.h"

namespace kh {

namespace {
const std::vector<std::string> ApbOutputs = {"apb_pready_o", "apb_prdata_o", "apb_pslverr_o"};
}  // namespace

#define KH_FLAG(name, field, ...) \
  Input { name, [](Pins& p) { p.field = !p.field; }, [](const Pins& p) { return bool(p.field); }, {__VA_ARGS__} }
#define KH_LEVEL(name, field, ...) \
  Input { name, [](Pins& p) { p.field = !p.field; }, nullptr, {__VA_ARGS__} }
#define KH_BIT(name, field, bit, ...) \
  Input { name, [](Pins& p) { p.field ^= decltype(p.field)(1ull << (bit)); }, nullptr, {__VA_ARGS__} }
#define KH_WORD(name, field, ...) \
  Input { name, [](Pins& p) { p.field[0] ^= 1u; }, nullptr, {__VA_ARGS__} }
#define KH_OUT(name, field) \
  Output { name, [](const Pins& a, const Pins& b) { return a.field == b.field; } }

CombPaths::CombPaths(DutPort& dut) : dut_(dut) {
  // Handshake inputs
  inputs_ = {
      KH_FLAG("s_bar_awvalid_i", bar.awvalid),
      KH_FLAG("s_bar_wvalid_i", bar.wvalid),
      KH_FLAG("s_bar_bready_i", bar.bready),
      KH_FLAG("s_bar_arvalid_i", bar.arvalid),
      KH_FLAG("s_bar_rready_i", bar.rready),
      KH_FLAG("m_host_awready_i", host.awready),
      KH_FLAG("m_host_wready_i", host.wready),
      KH_FLAG("m_host_bvalid_i", host.bvalid),
      KH_FLAG("m_host_arready_i", host.arready),
      KH_FLAG("m_host_rvalid_i", host.rvalid),
      KH_FLAG("m_mreq_tready_i", media.req_ready),
      KH_FLAG("s_msts_tvalid_i", media.sts_valid),
      KH_FLAG("s_buf_awvalid_i", buf.awvalid),
      KH_FLAG("s_buf_wvalid_i", buf.wvalid),
      KH_FLAG("s_buf_bready_i", buf.bready),
      KH_FLAG("s_buf_arvalid_i", buf.arvalid),
      KH_FLAG("s_buf_rready_i", buf.rready),
      KH_FLAG("msix_ready_i", msix.ready),
      Input{"apb_psel_i", [](Pins& p) { p.apb.psel = !p.apb.psel; }, [](const Pins& p) { return p.apb.psel; },
            ApbOutputs},
      Input{"apb_penable_i", [](Pins& p) { p.apb.penable = !p.apb.penable; },
            [](const Pins& p) { return p.apb.penable; }, ApbOutputs},
  };

  // Level inputs with a stated same-cycle effect, and bus master enable, which has none
  inputs_.push_back(KH_LEVEL("msix_enable_i", msix.enable, "msix_valid_o"));
  inputs_.push_back(KH_LEVEL("msix_func_mask_i", msix.func_mask, "msix_valid_o"));
  inputs_.push_back(KH_LEVEL("bus_master_en_i", ctrl.bus_master_en));

  // Payload inputs, one bit each
  const std::vector<Input> payload = {
      KH_BIT("s_bar_awaddr_i[3]", bar.awaddr, 3),
      KH_BIT("s_bar_awlen_i[0]", bar.awlen, 0),
      KH_BIT("s_bar_wdata_i[0]", bar.wdata, 0),
      KH_BIT("s_bar_wstrb_i[0]", bar.wstrb, 0),
      KH_FLAG("s_bar_wlast_i", bar.wlast),
      KH_BIT("s_bar_araddr_i[3]", bar.araddr, 3),
      KH_BIT("s_bar_arlen_i[0]", bar.arlen, 0),
      KH_BIT("m_host_bid_i[0]", host.bid, 0),
      KH_BIT("m_host_bresp_i[1]", host.bresp, 1),
      KH_BIT("m_host_rid_i[0]", host.rid, 0),
      KH_WORD("m_host_rdata_i[0]", host.rdata),
      KH_BIT("m_host_rresp_i[1]", host.rresp, 1),
      KH_FLAG("m_host_rlast_i", host.rlast),
      KH_WORD("s_msts_tdata_i[0]", media.sts_data),
      KH_FLAG("s_msts_tlast_i", media.sts_last),
      KH_BIT("s_buf_awaddr_i[12]", buf.awaddr, 12),
      KH_BIT("s_buf_awlen_i[0]", buf.awlen, 0),
      KH_WORD("s_buf_wdata_i[0]", buf.wdata),
      KH_BIT("s_buf_wstrb_i[0]", buf.wstrb, 0),
      KH_FLAG("s_buf_wlast_i", buf.wlast),
      KH_BIT("s_buf_araddr_i[12]", buf.araddr, 12),
      KH_BIT("s_buf_arlen_i[0]", buf.arlen, 0),
      Input{"apb_paddr_i[2]", [](Pins& p) { p.apb.paddr ^= 4; }, nullptr, ApbOutputs},
      Input{"apb_pwrite_i", [](Pins& p) { p.apb.pwrite = !p.apb.pwrite; }, nullptr, ApbOutputs},
      Input{"apb_pwdata_i[0]", [](Pins& p) { p.apb.pwdata ^= 1; }, nullptr, ApbOutputs},
      Input{"apb_pstrb_i[0]", [](Pins& p) { p.apb.pstrb ^= 1; }, nullptr, ApbOutputs},
  };
  inputs_.insert(inputs_.end(), payload.begin(), payload.end());

  // Every output of the block
  outputs_ = {
      KH_OUT("s_bar_awready_o", bar.awready),   KH_OUT("s_bar_wready_o", bar.wready),
      KH_OUT("s_bar_bid_o", bar.bid),           KH_OUT("s_bar_bresp_o", bar.bresp),
      KH_OUT("s_bar_bvalid_o", bar.bvalid),     KH_OUT("s_bar_arready_o", bar.arready),
      KH_OUT("s_bar_rid_o", bar.rid),           KH_OUT("s_bar_rdata_o", bar.rdata),
      KH_OUT("s_bar_rresp_o", bar.rresp),       KH_OUT("s_bar_rlast_o", bar.rlast),
      KH_OUT("s_bar_rvalid_o", bar.rvalid),     KH_OUT("m_host_awid_o", host.awid),
      KH_OUT("m_host_awaddr_o", host.awaddr),   KH_OUT("m_host_awlen_o", host.awlen),
      KH_OUT("m_host_awsize_o", host.awsize),   KH_OUT("m_host_awburst_o", host.awburst),
      KH_OUT("m_host_awcache_o", host.awcache), KH_OUT("m_host_awprot_o", host.awprot),
      KH_OUT("m_host_awvalid_o", host.awvalid), KH_OUT("m_host_wdata_o", host.wdata),
      KH_OUT("m_host_wstrb_o", host.wstrb),     KH_OUT("m_host_wlast_o", host.wlast),
      KH_OUT("m_host_wvalid_o", host.wvalid),   KH_OUT("m_host_bready_o", host.bready),
      KH_OUT("m_host_arid_o", host.arid),       KH_OUT("m_host_araddr_o", host.araddr),
      KH_OUT("m_host_arlen_o", host.arlen),     KH_OUT("m_host_arsize_o", host.arsize),
      KH_OUT("m_host_arburst_o", host.arburst), KH_OUT("m_host_arcache_o", host.arcache),
      KH_OUT("m_host_arprot_o", host.arprot),   KH_OUT("m_host_arvalid_o", host.arvalid),
      KH_OUT("m_host_rready_o", host.rready),   KH_OUT("msix_valid_o", msix.valid),
      KH_OUT("msix_addr_o", msix.addr),         KH_OUT("msix_data_o", msix.data),
      KH_OUT("flr_done_o", ctrl.flr_done),      KH_OUT("pm_quiesce_ack_o", ctrl.quiesce_ack),
      KH_OUT("pm_clk_en_o", ctrl.clk_en),       KH_OUT("m_mreq_tdata_o", media.req_data),
      KH_OUT("m_mreq_tlast_o", media.req_last), KH_OUT("m_mreq_tvalid_o", media.req_valid),
      KH_OUT("s_msts_tready_o", media.sts_ready), KH_OUT("s_buf_awready_o", buf.awready),
      KH_OUT("s_buf_wready_o", buf.wready),     KH_OUT("s_buf_bid_o", buf.bid),
      KH_OUT("s_buf_bresp_o", buf.bresp),       KH_OUT("s_buf_bvalid_o", buf.bvalid),
      KH_OUT("s_buf_arready_o", buf.arready),   KH_OUT("s_buf_rid_o", buf.rid),
      KH_OUT("s_buf_rdata_o", buf.rdata),       KH_OUT("s_buf_rresp_o", buf.rresp),
      KH_OUT("s_buf_rlast_o", buf.rlast),       KH_OUT("s_buf_rvalid_o", buf.rvalid),
      KH_OUT("apb_pready_o", apb.pready),       KH_OUT("apb_prdata_o", apb.prdata),
      KH_OUT("apb_pslverr_o", apb.pslverr),     KH_OUT("fw_irq_o", apb.fw_irq),
  };

  // Handshake states met in the window
  auto pair = [this](const char* name, std::function<bool(const Pins&)> valid, std::function<bool(const Pins&)> ready) {
    pairs_.push_back({name, std::move(valid), std::move(ready), {}});
  };
  pair("BAR0 AW", [](const Pins& p) { return p.bar.awvalid; }, [](const Pins& p) { return p.bar.awready; });
  pair("BAR0 W", [](const Pins& p) { return p.bar.wvalid; }, [](const Pins& p) { return p.bar.wready; });
  pair("BAR0 B", [](const Pins& p) { return p.bar.bvalid; }, [](const Pins& p) { return p.bar.bready; });
  pair("BAR0 AR", [](const Pins& p) { return p.bar.arvalid; }, [](const Pins& p) { return p.bar.arready; });
  pair("BAR0 R", [](const Pins& p) { return p.bar.rvalid; }, [](const Pins& p) { return p.bar.rready; });
  pair("host AW", [](const Pins& p) { return p.host.awvalid; }, [](const Pins& p) { return p.host.awready; });
  pair("host W", [](const Pins& p) { return p.host.wvalid; }, [](const Pins& p) { return p.host.wready; });
  pair("host B", [](const Pins& p) { return p.host.bvalid; }, [](const Pins& p) { return p.host.bready; });
  pair("host AR", [](const Pins& p) { return p.host.arvalid; }, [](const Pins& p) { return p.host.arready; });
  pair("host R", [](const Pins& p) { return p.host.rvalid; }, [](const Pins& p) { return p.host.rready; });
  pair("media request", [](const Pins& p) { return p.media.req_valid; }, [](const Pins& p) { return p.media.req_ready; });
  pair("media status", [](const Pins& p) { return p.media.sts_valid; }, [](const Pins& p) { return p.media.sts_ready; });
  pair("buffer AW", [](const Pins& p) { return p.buf.awvalid; }, [](const Pins& p) { return p.buf.awready; });
  pair("buffer W", [](const Pins& p) { return p.buf.wvalid; }, [](const Pins& p) { return p.buf.wready; });
  pair("buffer B", [](const Pins& p) { return p.buf.bvalid; }, [](const Pins& p) { return p.buf.bready; });
  pair("buffer AR", [](const Pins& p) { return p.buf.arvalid; }, [](const Pins& p) { return p.buf.arready; });
  pair("buffer R", [](const Pins& p) { return p.buf.rvalid; }, [](const Pins& p) { return p.buf.rready; });
  pair("MSI-X", [](const Pins& p) { return p.msix.valid; }, [](const Pins& p) { return p.msix.ready; });
  pair("APB access", [](const Pins& p) { return p.apb.psel && p.apb.penable; }, [](const Pins& p) { return p.apb.pready; });
}

#undef KH_FLAG
#undef KH_LEVEL
#undef KH_BIT
#undef KH_WORD
#undef KH_OUT

void CombPaths::compare(uint64_t cycle, const Input& input, const Pins& reference, const Pins& flipped, bool restore) {
  for (const Output& output : outputs_) {
    if (output.same(reference, flipped)) continue;
    if (restore) {
      ++restore_failures_;
      Checker::get().fail(cycle, format("%s -> %s: the output did not return when the input was restored; the "
                                        "flip changed state without a clock edge", input.name, output.name));
      continue;
    }
    bool allowed = false;
    for (const std::string& name : input.allowed) allowed |= name == output.name;
    // The masks may only stop an offer from starting, never withdraw one that is waiting
    if (allowed && std::string(output.name) == "msix_valid_o" && msix_waiting_) allowed = false;
    Finding& f = (allowed ? allowed_ : findings_)[{input.name, output.name}];
    if (f.count++ == 0) {
      f.first = cycle;
      std::printf("[%10llu] %s %s -> %s\n", (unsigned long long)cycle,
                  allowed ? "same-cycle path (allowed):" : "COMBINATIONAL PATH", input.name, output.name);
    }
  }
}

void CombPaths::check(uint64_t cycle, const Pins& pins) {
  ++cycles_;
  if (last_cycle_ + 1 != cycle) msix_waiting_ = false;
  for (Pair& p : pairs_) ++p.states[(p.valid(pins) ? 2 : 0) + (p.ready(pins) ? 1 : 0)];
  for (const Input& input : inputs_) {
    if (input.value) ++seen_[input.name][input.value(pins) ? 1 : 0];

    // Flip alone, evaluate without an edge, compare
    Pins flipped = pins;
    input.flip(flipped);
    dut_.low(flipped);
    compare(cycle, input, pins, flipped, false);

    // Restore and check that every output returns
    Pins restored = pins;
    dut_.low(restored);
    compare(cycle, input, pins, restored, true);
  }
  msix_waiting_ = pins.msix.valid && !pins.msix.ready;
  last_cycle_ = cycle;
}

void CombPaths::report(uint64_t cycle) const {
  std::printf("[%10llu] combinational path check: %zu inputs flipped in each of %llu cycles against %zu outputs\n",
              (unsigned long long)cycle, inputs_.size(), (unsigned long long)cycles_, outputs_.size());
  std::printf("[%10llu]   %-16s %10s %10s %10s %10s\n", (unsigned long long)cycle, "handshake", "idle", "ready",
              "valid", "both");
  for (const Pair& p : pairs_) {
    std::printf("[%10llu]   %-16s %10llu %10llu %10llu %10llu\n", (unsigned long long)cycle, p.name,
                (unsigned long long)p.states[0], (unsigned long long)p.states[1], (unsigned long long)p.states[2],
                (unsigned long long)p.states[3]);
  }

  // An input never seen at both values was flipped in one direction only
  for (const Input& input : inputs_) {
    if (!input.value) continue;
    auto it = seen_.find(input.name);
    const uint64_t low = it == seen_.end() ? 0 : it->second[0];
    const uint64_t high = it == seen_.end() ? 0 : it->second[1];
    if (low == 0 || high == 0)
      Checker::get().fail(cycle, format("%s was %s in every checked cycle, so the window did not meet its handshake "
                                        "states", input.name, low == 0 ? "high" : "low"));
  }
  for (const auto& entry : allowed_) {
    std::printf("[%10llu] same-cycle path allowed by the port rules: %s -> %s, in %llu cycles from %llu\n",
                (unsigned long long)cycle, entry.first.first.c_str(), entry.first.second.c_str(),
                (unsigned long long)entry.second.count, (unsigned long long)entry.second.first);
  }
  for (const auto& entry : findings_) {
    Checker::get().fail(cycle, format("combinational path %s -> %s, in %llu of %llu cycles, first at cycle %llu",
                                      entry.first.first.c_str(), entry.first.second.c_str(),
                                      (unsigned long long)entry.second.count, (unsigned long long)cycles_,
                                      (unsigned long long)entry.second.first));
  }
  if (cycles_ == 0) Checker::get().fail(cycle, "combinational path check: no cycle was checked");
}

}  // namespace kh
