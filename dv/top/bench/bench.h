// Top-level testbench around kh_nvme
#pragma once

#include <functional>
#include <memory>
#include <string>

#include "backend.h"
#include "bench_core.h"
#include "cover.h"
#include "driver.h"
#include "firmware.h"
#include "host_mem.h"
#include "irq_check.h"
#include "kh_tlm.h"
#include "ports.h"

namespace kh {

// Probe values of one cycle, as kh_nvme computes them
struct Probes {
  uint8_t ar_cause = 0;
  uint8_t w_cause = 0;
  bool db_done = false;
  bool db_drop = false;
  uint8_t db_cycles = 0;
  uint64_t sq_req = 0;  // request vector of kh_sqarb, SQs 0 to 63
};

// Host data-bus cycles without payload, by cause
class IdleBreakdown {
 public:
  static constexpr unsigned NumCauses = 16;
  static constexpr unsigned RingSize = 4096;
  // Record the AR cause of every cycle, in or out of the window
  void note_ar(uint64_t cycle, uint8_t cause) { ar_ring_[cycle % RingSize] = cause; }
  void start() {
    r_.fill(0);
    w_.fill(0);
    r_other = w_other = r_backpressure = 0;
  }
  // Idle R cycle: the cause of the last AR that could have filled it
  void r_idle(uint64_t cycle, uint64_t latency, bool backpressure);
  void w_idle(uint8_t cause);
  // Print one direction and check that its causes add up to its idle cycles
  void report(uint64_t cycle, bool r_channel, uint64_t open, uint64_t beats) const;

  uint64_t r_other = 0;
  uint64_t w_other = 0;
  uint64_t r_backpressure = 0;

 private:
  std::array<uint8_t, RingSize> ar_ring_{};
  std::array<uint64_t, NumCauses> r_{};
  std::array<uint64_t, NumCauses> w_{};
};

// The design under test, one clock edge at a time
class DutPort {
 public:
  virtual ~DutPort() = default;
  // Apply inputs, evaluate with the clock low and read the outputs
  virtual void low(Pins& pins) = 0;
  // Raise the clock
  virtual void high() = 0;
  // Read the probes of this cycle, after low(); false where the model has none
  virtual bool probes(Probes& out) {
    (void)out;
    return false;
  }
};

constexpr unsigned NumGated = 10;

class Bench {
 public:
  Bench(DutPort& dut, uint64_t seed, bool lean);

  DutPort& dut;
  Rng rng;
  Pins pins;
  Model model;
  HostMemory host;
  Backend backend;
  BarMaster bar;
  ApbMaster apb;
  MsixSink msix;
  Driver driver;
  Firmware fw;
  IrqCheck irq;
  uint64_t cycle = 0;
  uint64_t watchdog = 6000000;
  uint64_t progress_every = 50000;
  bool lean;
  bool fw_polling = true;
  bool reset_output_reported = false;
  // Drop bus_master_en_i, or set the MSI-X function mask, for low cycles out of every period (0 = never)
  uint64_t bme_period = 0, bme_low = 0;
  uint64_t mask_period = 0, mask_high = 0;

  // Clock-enable fall after the last completion
  uint64_t last_entry_b = 0;
  uint64_t clk_en_all_low = 0;
  uint16_t clk_en_prev = 0;
  // Doorbell to kh_sqarb clock-enable rise
  uint64_t last_sq_doorbell_w = 0;
  bool sq_doorbell_armed = false;
  std::vector<uint64_t> doorbell_latency;
  // Doorbell to kh_sqarb's own request for that SQ, and doorbells a mask held off
  std::vector<uint64_t> doorbell_request;
  unsigned doorbell_masked = 0;

  // Idle cause probes; false when the model under test has none
  bool have_probes = false;
  Probes probe_now;
  IdleBreakdown idle;

  // Called at the end of every cycle, for checks of a test that must watch every cycle
  std::function<void()> on_step;
  // Called after the inputs of a cycle are applied and evaluated, before the clock rises
  std::function<void()> on_low;

  // Declared last, so that it writes the coverage file before the models go
  PlanCover cover;

  void step();
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void run(uint64_t cycles);
  void reset(unsigned cycles = 8);
  // Name the step being run, for the progress lines
  void phase(const std::string& text);
  // Keep going until the failure limit; every failure is still reported at the end
  bool ok() const { return Checker::get().failures() < 20; }

 private:
  std::string phase_;
};

}  // namespace kh
