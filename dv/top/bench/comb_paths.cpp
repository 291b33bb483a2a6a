// Combinational path check at the ports

#include "comb_paths.h"

#include <algorithm>

namespace kh {

namespace {
const std::vector<std::string> ApbOutputs = {"apb_pready_o", "apb_prdata_o", "apb_pslverr_o"};
}  // namespace

#define KH_FLAG(name, field, reach, ...)                                                                  \
  Input {                                                                                                 \
    name, 1, [](Pins& p, unsigned) { p.field = !p.field; }, [](const Pins& p) { return bool(p.field); }, \
        nullptr, reach, {__VA_ARGS__}                                                                      \
  }
#define KH_LEVEL(name, field, skip, reach, ...) \
  Input { name, 1, [](Pins& p, unsigned) { p.field = !p.field; }, nullptr, skip, reach, {__VA_ARGS__} }
#define KH_FIELD(name, field, width, ...)                                                                   \
  Input {                                                                                                   \
    name, width, [](Pins& p, unsigned bit) { p.field ^= decltype(p.field)(1ull << bit); }, nullptr, nullptr, \
        Reach::Listed, {__VA_ARGS__}                                                                        \
  }
#define KH_WORDS(name, field, width)                                                                            \
  Input {                                                                                                       \
    name, width, [](Pins& p, unsigned bit) { p.field[bit / 32] ^= 1u << (bit % 32); }, nullptr, nullptr, \
        Reach::Listed, {}                                                                                        \
  }
#define KH_ADDRESS(port, group, channel, id_width, address_width)           \
  KH_FIELD(port #channel "id_i", group.channel##id, id_width),              \
      KH_FIELD(port #channel "addr_i", group.channel##addr, address_width), \
      KH_FIELD(port #channel "len_i", group.channel##len, 8),               \
      KH_FIELD(port #channel "size_i", group.channel##size, 3),             \
      KH_FIELD(port #channel "burst_i", group.channel##burst, 2)
#define KH_OUT(name, field) \
  Output { name, [](const Pins& a, const Pins& b) { return a.field == b.field; } }

CombPaths::CombPaths(DutPort& dut) : dut_(dut) {
  // Handshake inputs
  inputs_ = {
      KH_FLAG("s_bar_awvalid_i", bar.awvalid, Reach::Listed),
      KH_FLAG("s_bar_wvalid_i", bar.wvalid, Reach::Listed),
      KH_FLAG("s_bar_bready_i", bar.bready, Reach::Listed),
      KH_FLAG("s_bar_arvalid_i", bar.arvalid, Reach::Listed),
      KH_FLAG("s_bar_rready_i", bar.rready, Reach::Listed),
      KH_FLAG("m_host_awready_i", host.awready, Reach::Listed),
      KH_FLAG("m_host_wready_i", host.wready, Reach::Listed),
      KH_FLAG("m_host_bvalid_i", host.bvalid, Reach::Listed),
      KH_FLAG("m_host_arready_i", host.arready, Reach::Listed),
      KH_FLAG("m_host_rvalid_i", host.rvalid, Reach::Listed),
      KH_FLAG("m_mreq_tready_i", media.req_ready, Reach::Listed),
      KH_FLAG("s_msts_tvalid_i", media.sts_valid, Reach::Listed),
      KH_FLAG("s_buf_awvalid_i", buf.awvalid, Reach::Listed),
      KH_FLAG("s_buf_wvalid_i", buf.wvalid, Reach::Listed),
      KH_FLAG("s_buf_bready_i", buf.bready, Reach::Listed),
      KH_FLAG("s_buf_arvalid_i", buf.arvalid, Reach::Listed),
      KH_FLAG("s_buf_rready_i", buf.rready, Reach::Listed),
      KH_FLAG("msix_ready_i", msix.ready, Reach::Listed),
  };
  Input psel = KH_FLAG("apb_psel_i", apb.psel, Reach::Listed);
  Input penable = KH_FLAG("apb_penable_i", apb.penable, Reach::Listed);
  psel.listed = penable.listed = ApbOutputs;
  inputs_.push_back(psel);
  inputs_.push_back(penable);

  // Level inputs. The masks may stop a new offer in the cycle they change. FLR, quiesce and test enable must
  // leave a waiting offer alone, and test enable reaches the clock-enable requests only from the next cycle.
  inputs_.push_back(KH_LEVEL("msix_enable_i", msix.enable, nullptr, Reach::Unheld, "msix_valid_o"));
  inputs_.push_back(KH_LEVEL("msix_func_mask_i", msix.func_mask, nullptr, Reach::Unheld, "msix_valid_o"));
  inputs_.push_back(KH_LEVEL("bus_master_en_i", ctrl.bus_master_en, nullptr, Reach::Listed));
  inputs_.push_back(KH_LEVEL("flr_req_i", ctrl.flr_req, [](const Pins& p) { return p.ctrl.flr_req; },
                             Reach::AllButHeld));
  inputs_.push_back(KH_LEVEL("pm_quiesce_req_i", ctrl.quiesce_req, nullptr, Reach::AllButHeld));
  inputs_.push_back(KH_LEVEL("dft_test_en_i", ctrl.dft_test_en, [](const Pins& p) { return p.ctrl.dft_test_en; },
                             Reach::AllButHeld, "pm_clk_en_o"));

  // Payload inputs, every bit in turn
  const std::vector<Input> payload = {
      KH_ADDRESS("s_bar_", bar, aw, 8, 16),
      KH_FIELD("s_bar_wdata_i", bar.wdata, 64),
      KH_FIELD("s_bar_wstrb_i", bar.wstrb, 8),
      KH_FLAG("s_bar_wlast_i", bar.wlast, Reach::Listed),
      KH_ADDRESS("s_bar_", bar, ar, 8, 16),
      KH_FIELD("m_host_bid_i", host.bid, 8),
      KH_FIELD("m_host_bresp_i", host.bresp, 2),
      KH_FIELD("m_host_rid_i", host.rid, 8),
      KH_WORDS("m_host_rdata_i", host.rdata, 256),
      KH_FIELD("m_host_rresp_i", host.rresp, 2),
      KH_FLAG("m_host_rlast_i", host.rlast, Reach::Listed),
      KH_WORDS("s_msts_tdata_i", media.sts_data, 128),
      KH_FLAG("s_msts_tlast_i", media.sts_last, Reach::Listed),
      KH_ADDRESS("s_buf_", buf, aw, 6, 20),
      KH_WORDS("s_buf_wdata_i", buf.wdata, 256),
      KH_FIELD("s_buf_wstrb_i", buf.wstrb, 32),
      KH_FLAG("s_buf_wlast_i", buf.wlast, Reach::Listed),
      KH_ADDRESS("s_buf_", buf, ar, 6, 20),
      KH_FIELD("apb_paddr_i", apb.paddr, 16, ApbOutputs),
      KH_LEVEL("apb_pwrite_i", apb.pwrite, nullptr, Reach::Listed, ApbOutputs),
      KH_FIELD("apb_pwdata_i", apb.pwdata, 32, ApbOutputs),
      KH_FIELD("apb_pstrb_i", apb.pstrb, 4, ApbOutputs),
      KH_FIELD("apb_pprot_i", apb.pprot, 3, ApbOutputs),
  };
  inputs_.insert(inputs_.end(), payload.begin(), payload.end());
  for (const Input& input : inputs_) {
    if (input.width > 1) bit_flips_[input.name].assign(input.width, 0);
  }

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

  // Offers of the block, whose valid and payload must hold while they wait
  auto offer = [this](const char* name, std::function<bool(const Pins&)> valid, std::function<bool(const Pins&)> ready,
                      std::vector<std::string> outputs) {
    offers_.push_back({name, std::move(valid), std::move(ready), std::move(outputs)});
  };
  offer("BAR0 B", [](const Pins& p) { return p.bar.bvalid; }, [](const Pins& p) { return p.bar.bready; },
        {"s_bar_bvalid_o", "s_bar_bid_o", "s_bar_bresp_o"});
  offer("BAR0 R", [](const Pins& p) { return p.bar.rvalid; }, [](const Pins& p) { return p.bar.rready; },
        {"s_bar_rvalid_o", "s_bar_rid_o", "s_bar_rdata_o", "s_bar_rresp_o", "s_bar_rlast_o"});
  offer("host AW", [](const Pins& p) { return p.host.awvalid; }, [](const Pins& p) { return p.host.awready; },
        {"m_host_awvalid_o", "m_host_awid_o", "m_host_awaddr_o", "m_host_awlen_o", "m_host_awsize_o",
         "m_host_awburst_o", "m_host_awcache_o", "m_host_awprot_o"});
  offer("host W", [](const Pins& p) { return p.host.wvalid; }, [](const Pins& p) { return p.host.wready; },
        {"m_host_wvalid_o", "m_host_wdata_o", "m_host_wstrb_o", "m_host_wlast_o"});
  offer("host AR", [](const Pins& p) { return p.host.arvalid; }, [](const Pins& p) { return p.host.arready; },
        {"m_host_arvalid_o", "m_host_arid_o", "m_host_araddr_o", "m_host_arlen_o", "m_host_arsize_o",
         "m_host_arburst_o", "m_host_arcache_o", "m_host_arprot_o"});
  offer("media request", [](const Pins& p) { return p.media.req_valid; },
        [](const Pins& p) { return p.media.req_ready; }, {"m_mreq_tvalid_o", "m_mreq_tdata_o", "m_mreq_tlast_o"});
  offer("buffer B", [](const Pins& p) { return p.buf.bvalid; }, [](const Pins& p) { return p.buf.bready; },
        {"s_buf_bvalid_o", "s_buf_bid_o", "s_buf_bresp_o"});
  offer("buffer R", [](const Pins& p) { return p.buf.rvalid; }, [](const Pins& p) { return p.buf.rready; },
        {"s_buf_rvalid_o", "s_buf_rid_o", "s_buf_rdata_o", "s_buf_rresp_o", "s_buf_rlast_o"});
  offer("MSI-X", [](const Pins& p) { return p.msix.valid; }, [](const Pins& p) { return p.msix.ready; },
        {"msix_valid_o", "msix_addr_o", "msix_data_o"});
}

#undef KH_FLAG
#undef KH_LEVEL
#undef KH_FIELD
#undef KH_WORDS
#undef KH_ADDRESS
#undef KH_OUT

bool CombPaths::allowed(const Input& input, const std::string& output) const {
  const bool listed = std::find(input.listed.begin(), input.listed.end(), output) != input.listed.end();
  bool held = false;
  for (const Offer& o : offers_) {
    if (o.waiting && std::find(o.outputs.begin(), o.outputs.end(), output) != o.outputs.end()) held = true;
  }
  switch (input.reach) {
    case Reach::Listed:
      return listed;
    case Reach::Unheld:
      return listed && !held;
    case Reach::AllButHeld:
      return !listed && !held;
  }
  return false;
}

void CombPaths::compare(uint64_t cycle, const Input& input, unsigned bit, const Pins& reference, const Pins& flipped,
                        bool restore) {
  const std::string name = input.width > 1 ? format("%s[%u]", input.name.c_str(), bit) : input.name;
  for (const Output& output : outputs_) {
    if (output.same(reference, flipped)) continue;
    if (restore) {
      ++restore_failures_;
      Checker::get().fail(cycle, format("%s -> %s: the output did not return when the input was restored; the "
                                        "flip changed state without a clock edge", name.c_str(), output.name));
      continue;
    }
    const bool ok = allowed(input, output.name);
    Finding& f = (ok ? allowed_ : findings_)[{input.name, output.name}];
    if (f.count++ == 0) {
      f.first = cycle;
      f.bits.assign(input.width, false);
      std::printf("[%10llu] %s %s -> %s\n", (unsigned long long)cycle,
                  ok ? "same-cycle path (allowed):" : "COMBINATIONAL PATH", name.c_str(), output.name);
    }
    f.bits[bit] = true;
  }
}

void CombPaths::check(uint64_t cycle, const Pins& pins) {
  if (last_cycle_ + 1 != cycle) {
    for (Offer& o : offers_) o.waiting = false;
  }
  for (Offer& o : offers_) o.held_cycles += o.waiting ? 1 : 0;
  for (Pair& p : pairs_) ++p.states[(p.valid(pins) ? 2 : 0) + (p.ready(pins) ? 1 : 0)];
  for (const Input& input : inputs_) {
    if (input.value) ++seen_[input.name][input.value(pins) ? 1 : 0];
    if (input.skip && input.skip(pins)) continue;
    const unsigned bit = unsigned(cycles_ % input.width);
    ++flips_[input.name];
    if (input.width > 1) ++bit_flips_[input.name][bit];

    // Flip alone, evaluate without an edge, compare
    Pins flipped = pins;
    input.flip(flipped, bit);
    dut_.low(flipped);
    compare(cycle, input, bit, pins, flipped, false);

    // Restore and check that every output returns
    Pins restored = pins;
    dut_.low(restored);
    compare(cycle, input, bit, pins, restored, true);
  }
  for (Offer& o : offers_) o.waiting = o.valid(pins) && !o.ready(pins);
  ++cycles_;
  last_cycle_ = cycle;
}

void CombPaths::report(uint64_t cycle) const {
  unsigned width = 0;
  for (const Input& input : inputs_) width += input.width;
  std::printf("[%10llu] combinational path check: %zu inputs of %u bits, one bit of each flipped in each of %llu "
              "cycles, against %zu outputs\n", (unsigned long long)cycle, inputs_.size(), width,
              (unsigned long long)cycles_, outputs_.size());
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
                                        "states", input.name.c_str(), low == 0 ? "high" : "low"));
  }

  // Every input and every bit of a payload input must have been flipped
  for (const Input& input : inputs_) {
    auto it = flips_.find(input.name);
    const uint64_t flips = it == flips_.end() ? 0 : it->second;
    if (flips == 0) Checker::get().fail(cycle, format("%s was never flipped", input.name.c_str()));
    if (input.width == 1) continue;
    const std::vector<uint64_t>& per_bit = bit_flips_.at(input.name);
    const auto fewest = std::min_element(per_bit.begin(), per_bit.end());
    if (*fewest == 0)
      Checker::get().fail(cycle, format("bit %u of %s was never flipped", unsigned(fewest - per_bit.begin()),
                                        input.name.c_str()));
  }
  for (const Input& input : inputs_) {
    if (input.reach != Reach::AllButHeld) continue;
    auto it = flips_.find(input.name);
    std::printf("[%10llu] %s flipped%s in %llu cycles\n", (unsigned long long)cycle, input.name.c_str(),
                input.skip ? " from low" : "", (unsigned long long)(it == flips_.end() ? 0 : it->second));
  }

  // The level inputs are checked against waiting offers, so each offer must have waited
  for (const Offer& o : offers_) {
    std::printf("[%10llu] %-16s offer waiting in %llu checked cycles\n", (unsigned long long)cycle, o.name,
                (unsigned long long)o.held_cycles);
    if (o.held_cycles == 0)
      Checker::get().fail(cycle, format("the %s offer never waited in the window, so no input was flipped against "
                                        "a held offer", o.name));
  }

  // Name the bits of a payload input that reached an output
  auto bits = [](const Finding& f) {
    if (f.bits.size() < 2) return std::string();
    std::string text;
    unsigned count = 0;
    for (unsigned i = 0; i < f.bits.size(); ++i) {
      if (!f.bits[i]) continue;
      if (++count <= 8) text += format("%s%u", text.empty() ? "" : ",", i);
    }
    if (count > 8) text += format(" and %u more", count - 8);
    return format(" (bits %s)", text.c_str());
  };
  for (const auto& entry : allowed_) {
    std::printf("[%10llu] same-cycle path allowed by the port rules: %s%s -> %s, in %llu cycles from %llu\n",
                (unsigned long long)cycle, entry.first.first.c_str(), bits(entry.second).c_str(),
                entry.first.second.c_str(), (unsigned long long)entry.second.count,
                (unsigned long long)entry.second.first);
  }
  for (const auto& entry : findings_) {
    Checker::get().fail(cycle, format("combinational path %s%s -> %s, in %llu of %llu cycles, first at cycle %llu",
                                      entry.first.first.c_str(), bits(entry.second).c_str(),
                                      entry.first.second.c_str(), (unsigned long long)entry.second.count,
                                      (unsigned long long)cycles_, (unsigned long long)entry.second.first));
  }
  if (cycles_ == 0) Checker::get().fail(cycle, "combinational path check: no cycle was checked");
}

}  // namespace kh
