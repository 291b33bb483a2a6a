// Top-level testbench around kh_nvme

#include "bench.h"

namespace kh {

namespace {

// Codes as kh_nvme assigns them in its probe block
const char* const ArCauseNames[IdleBreakdown::NumCauses] = {
    "AR taken (not a cause)",
    "host AR backpressure",
    "AR multiplexer (other client or bus master enable)",
    "burst issued, AR queue not yet valid",
    "no read tag, drain held by kh_pi or kh_buf port 0",
    "no read tag, drain waits for the burst at its head",
    "no read tag, drain moving",
    "kh_dmard intake full",
    "segment in transit to the issue stage",
    "walker waits on a PRP list read",
    "no Write command on a walker",
    "walker busy (size, load, calculate, emit)",
    "segment channel locked to another walker",
    "unused code 13",
    "unused code 14",
    "unused code 15"};

const char* const WCauseNames[IdleBreakdown::NumCauses] = {
    "W taken (not a cause)",
    "W waits for its AW (host AW backpressure)",
    "W multiplexer (completion burst or AW order)",
    "no write burst index (64 outstanding)",
    "AW queue full",
    "planner (segment queued, no burst yet)",
    "kh_dmawr intake full",
    "no ready chunk from kh_media (lookahead)",
    "walker waits on a PRP list read",
    "no Read command on a walker",
    "walker busy (size, load, calculate, emit)",
    "kh_buf port 1 has not taken the chunk read",
    "kh_buf port 1 data not back (bank conflict, latency)",
    "kh_pi read pipeline",
    "realignment bubble",
    "segment in transit to kh_dmawr"};

}  // namespace

void IdleBreakdown::r_idle(uint64_t cycle, uint64_t latency, bool backpressure) {
  if (backpressure) {
    ++r_backpressure;
    return;
  }
  // An AR taken at cycle c is due from cycle c + latency + 1, so an idle R cycle
  // must follow a cycle without any AR; anything else goes to other
  if (latency == 0 || latency + 1 >= RingSize || cycle < latency + 1) {
    ++r_other;
    return;
  }
  const uint8_t cause = ar_ring_[(cycle - latency - 1) % RingSize];
  if (cause == 0 || cause >= NumCauses) {
    ++r_other;
  } else {
    ++r_[cause];
  }
}

void IdleBreakdown::w_idle(uint8_t cause) {
  if (cause == 0 || cause >= NumCauses) {
    ++w_other;
  } else {
    ++w_[cause];
  }
}

void IdleBreakdown::report(uint64_t cycle, bool r_channel, uint64_t open, uint64_t beats) const {
  const std::array<uint64_t, NumCauses>& counts = r_channel ? r_ : w_;
  const char* const* names = r_channel ? ArCauseNames : WCauseNames;
  const uint64_t idle_cycles = open > beats ? open - beats : 0;
  const double scale = open ? 100.0 / double(open) : 0.0;
  std::printf("[%10llu] BREAKDOWN host %s: %llu payload and %llu idle of %llu open cycles (%.1f%% and %.1f%%)\n",
              (unsigned long long)cycle, r_channel ? "R" : "W", (unsigned long long)beats,
              (unsigned long long)idle_cycles, (unsigned long long)open, scale * double(beats),
              scale * double(idle_cycles));
  std::printf("[%10llu]   %-56s %7s  %s\n", (unsigned long long)cycle, "idle cause", "cycles", "share of open cycles");

  // Print every cause with cycles, and keep the largest
  uint64_t sum = 0;
  uint64_t largest = 0;
  const char* largest_name = "none";
  auto line = [&](const char* name, uint64_t n) {
    sum += n;
    if (n > largest) {
      largest = n;
      largest_name = name;
    }
    std::printf("[%10llu]   %-56s %7llu  %5.2f%%\n", (unsigned long long)cycle, name, (unsigned long long)n,
                scale * double(n));
  };
  for (unsigned i = 1; i < NumCauses; ++i) {
    if (counts[i] != 0) line(names[i], counts[i]);
  }
  if (r_channel) line("R backpressure from the design", r_backpressure);
  line("other", r_channel ? r_other : w_other);
  std::printf("[%10llu] BREAKDOWN host %s: largest cause \"%s\", %.2f%% of open cycles\n", (unsigned long long)cycle,
              r_channel ? "R" : "W", largest_name, scale * double(largest));
  if (sum != idle_cycles)
    Checker::get().fail(cycle, format("host %s idle breakdown adds up to %llu, not %llu idle cycles",
                                      r_channel ? "R" : "W", (unsigned long long)sum,
                                      (unsigned long long)idle_cycles));
}

Bench::Bench(DutPort& dut_port, uint64_t seed, bool lean_build)
    : dut(dut_port),
      rng(seed),
      model(CtrlConfig{}),
      host(rng),
      backend(rng, model.config()),
      bar(rng),
      msix(rng),
      driver(rng, host, backend, bar, model),
      fw(apb, driver, host, model),
      lean(lean_build),
      cover(*this) {
  model.config().lean = lean_build;

  // Wire the observers
  host.on_read = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) { driver.host_read(c, id, a, n, e); };
  host.track_read_issue = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n) { driver.read_issued(c, id, a, n); };
  host.track_read_end = [this](uint64_t c, uint8_t id) { driver.read_finished(c, id); };
  host.on_aw = [this](uint64_t c, const WriteBurst& b) { driver.host_aw(c, b); };
  host.on_write = [this](uint64_t c, const WriteBurst& b) { driver.host_write(c, b); };
  host.on_b = [this](uint64_t c, const WriteBurst& b) { driver.host_b(c, b); };
  backend.on_request = [this](uint64_t c, const MediaRequest& r) { driver.media_request(c, r); };
  backend.on_status = [this](uint64_t c, const MediaRequest& r, uint8_t code) { driver.media_status(c, r, code); };
  backend.on_slot_read = [this](uint64_t c, const MediaRequest& r, const std::vector<uint8_t>& d) {
    driver.media_slot_read(c, r, d);
  };
  bar.on_w = [this](uint64_t c, uint16_t address, uint32_t value) {
    driver.bar_w(c, address, value);
    cover.bar_write(address, value);
    if (address >= 0x1000 && address < 0x1000 + 8 * 129 && !(address & 4)) {
      last_sq_doorbell_w = c;
      sq_doorbell_armed = (clk_en_prev & 1) == 0;
    }
  };
  driver.on_entry_visible = [this](uint16_t cq, const Driver::IrqEntry& e) {
    irq.entry(cq, e.aw_cycle, e.b_cycle);
    last_entry_b = e.b_cycle;
  };
  msix.on_message = [this](const MsixMessage& m) { irq.message(m.cycle, m.address, m.data); };
}

void Bench::phase(const std::string& text) {
  phase_ = text;
  std::printf("[%10llu] %s\n", (unsigned long long)cycle, text.c_str());
  std::fflush(stdout);
}

void Bench::step() {
  if (bme_period) pins.ctrl.bus_master_en = cycle % bme_period >= bme_low;
  if (mask_period) pins.msix.func_mask = cycle % mask_period < mask_high;

  // Drive
  host.drive(pins.host);
  backend.drive(pins.media, pins.buf);
  bar.drive(pins.bar);
  apb.drive(pins.apb);
  msix.drive(pins.msix);
  dut.low(pins);
  if (on_low && pins.ctrl.rst_n) on_low();

  // Every ready and valid output stays low while the logic is in reset
  if (!pins.ctrl.rst_n) {
    const HostPins& h = pins.host;
    const BarPins& r = pins.bar;
    const BufPins& f = pins.buf;
    const std::pair<const char*, bool> outputs[] = {
        {"m_host_awvalid_o", h.awvalid}, {"m_host_wvalid_o", h.wvalid},   {"m_host_bready_o", h.bready},
        {"m_host_arvalid_o", h.arvalid}, {"m_host_rready_o", h.rready},   {"s_bar_awready_o", r.awready},
        {"s_bar_wready_o", r.wready},    {"s_bar_bvalid_o", r.bvalid},    {"s_bar_arready_o", r.arready},
        {"s_bar_rvalid_o", r.rvalid},    {"m_mreq_tvalid_o", pins.media.req_valid},
        {"s_msts_tready_o", pins.media.sts_ready}, {"s_buf_awready_o", f.awready}, {"s_buf_wready_o", f.wready},
        {"s_buf_bvalid_o", f.bvalid},    {"s_buf_arready_o", f.arready},  {"s_buf_rvalid_o", f.rvalid},
        {"apb_pready_o", pins.apb.pready}, {"msix_valid_o", pins.msix.valid}};
    std::string high;
    for (const auto& o : outputs) {
      if (o.second) high += std::string(high.empty() ? "" : ", ") + o.first;
    }
    if (!high.empty() && !reset_output_reported) {
      Checker::get().fail(cycle, "high while rst_ni is low: " + high);
      reset_output_reported = true;
    }
  }

  // Probes of this cycle
  Probes probe;
  have_probes = dut.probes(probe);
  probe_now = probe;
  if (have_probes && pins.ctrl.rst_n) {
    idle.note_ar(cycle, probe.ar_cause);
    if (probe.db_done) doorbell_request.push_back(probe.db_cycles);
    if (probe.db_drop) ++doorbell_masked;
    if (host.window_open()) {
      const HostPins& h = pins.host;
      if (!host.r_held_now() && !(h.rvalid && h.rready)) {
        idle.r_idle(cycle, host.config.read_latency_min == host.config.read_latency_max ?
                    host.config.read_latency_min : 0, h.rvalid);
      }
      if (!host.w_held_now() && !(h.wvalid && h.wready)) idle.w_idle(probe.w_cause);
    }
  }

  // Sample the handshakes of this edge
  if (pins.ctrl.rst_n) {
    host.sample(cycle, pins.host, pins.ctrl.bus_master_en);
    backend.sample(cycle, pins.media, pins.buf);
    bar.sample(cycle, pins.bar);
    apb.sample(cycle, pins.apb);
    msix.sample(cycle, pins.msix);
  }
  cover.sample();

  // Clock enables: doorbell to the kh_sqarb request, and all low after the last completion
  const uint16_t clk_en = pins.ctrl.clk_en;
  if (sq_doorbell_armed && (clk_en & 1)) {
    doorbell_latency.push_back(cycle - last_sq_doorbell_w);
    sq_doorbell_armed = false;
  }
  if (clk_en == 0 && clk_en_prev != 0) clk_en_all_low = cycle;
  clk_en_prev = clk_en;

  dut.high();
  if (pins.ctrl.rst_n) {
    driver.step(cycle);
    if (fw_polling) fw.step(cycle, pins.apb.fw_irq);
    irq.step(cycle);
  }
  ++cycle;
  if (on_step) on_step();

  if (progress_every && cycle % progress_every == 0) {
    std::printf("[%10llu] %s: %llu submitted, %llu completed, %zu outstanding, %llu media requests\n",
                (unsigned long long)cycle, phase_.c_str(), (unsigned long long)driver.stats.submitted,
                (unsigned long long)driver.stats.completed, driver.outstanding(),
                (unsigned long long)backend.requests);
    std::fflush(stdout);
  }
  if (cycle == watchdog) Checker::get().fail(cycle, format("watchdog: %llu cycles in %s", (unsigned long long)cycle,
                                                           phase_.c_str()));
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t end = cycle + limit;
  while (!done()) {
    if (cycle >= end || cycle >= watchdog) {
      Checker::get().fail(cycle, format("watchdog: %s not reached within %llu cycles", what, (unsigned long long)limit));
      return false;
    }
    if (Checker::get().failures() > 20) return false;
    step();
  }
  return true;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && Checker::get().failures() <= 20; ++i) step();
}

void Bench::reset(unsigned cycles) {
  pins.ctrl.rst_n = false;
  reset_output_reported = false;
  host.reset();
  driver.forget_reads();
  backend.reset();
  bar.reset();
  apb.reset();
  msix.reset();
  fw.reset();
  for (unsigned i = 0; i < cycles; ++i) step();
  pins.ctrl.rst_n = true;
}

}  // namespace kh
