// Testbench pins, checker and random source
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

namespace kh {

using Beat = std::array<uint32_t, 8>;
using Half = std::array<uint32_t, 4>;

// Host memory master, seen from the host model
struct HostPins {
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  bool awvalid = false;
  bool awready = false;
  Beat wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool wready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool bready = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  bool arvalid = false;
  bool arready = false;
  uint8_t rid = 0;
  Beat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
  bool rvalid = false;
  bool rready = false;
};

// BAR0 slave, seen from the BAR master model
struct BarPins {
  uint8_t awid = 0;
  uint16_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool awvalid = false;
  bool awready = false;
  uint64_t wdata = 0;
  uint8_t wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool wready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool bready = false;
  uint8_t arid = 0;
  uint16_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool arvalid = false;
  bool arready = false;
  uint8_t rid = 0;
  uint64_t rdata = 0;
  uint8_t rresp = 0;
  bool rlast = false;
  bool rvalid = false;
  bool rready = false;
};

// Buffer slave, seen from the back-end model
struct BufPins {
  uint8_t awid = 0;
  uint32_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool awvalid = false;
  bool awready = false;
  Beat wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool wready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool bready = false;
  uint8_t arid = 0;
  uint32_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool arvalid = false;
  bool arready = false;
  uint8_t rid = 0;
  Beat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
  bool rvalid = false;
  bool rready = false;
};

struct MediaPins {
  Half req_data{};
  bool req_last = false;
  bool req_valid = false;
  bool req_ready = false;
  Half sts_data{};
  bool sts_last = false;
  bool sts_valid = false;
  bool sts_ready = false;
};

struct ApbPins {
  uint16_t paddr = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool fw_irq = false;
};

struct MsixPins {
  bool valid = false;
  uint64_t addr = 0;
  uint32_t data = 0;
  bool ready = false;
  bool enable = true;
  bool func_mask = false;
};

struct CtrlPins {
  bool rst_n = false;
  bool bus_master_en = true;
  bool flr_req = false;
  bool flr_done = false;
  bool quiesce_req = false;
  bool quiesce_ack = false;
  uint16_t clk_en = 0;
  bool dft_test_en = false;
};

struct Pins {
  HostPins host;
  BarPins bar;
  BufPins buf;
  MediaPins media;
  ApbPins apb;
  MsixPins msix;
  CtrlPins ctrl;
};

// First failure wins; later ones are counted
class Checker {
 public:
  static Checker& get() {
    static Checker instance;
    return instance;
  }
  void fail(uint64_t cycle, const std::string& what) {
    ++failures_;
    if (failures_ <= 20) {
      std::printf("[%10llu] %s: %s\n", (unsigned long long)cycle, expected_ ? "reported as it should be" : "ERROR",
                  what.c_str());
    }
    std::fflush(stdout);
  }
  // Violations provoked on purpose are printed as such
  void expect_violations(bool on) { expected_ = on; }
  unsigned failures() const { return failures_; }
  void reset() { failures_ = 0; }

 private:
  unsigned failures_ = 0;
  bool expected_ = false;
};

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// xorshift64*, seeded per test
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }
  void reseed(uint64_t seed) { state_ = seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull; next(); }
  uint64_t next() {
    state_ ^= state_ >> 12;
    state_ ^= state_ << 25;
    state_ ^= state_ >> 27;
    return state_ * 0x2545F4914F6CDD1Dull;
  }
  uint32_t below(uint32_t bound) { return bound ? uint32_t(next() % bound) : 0; }
  uint32_t range(uint32_t low, uint32_t high) { return low + below(high - low + 1); }
  bool chance(double p) { return p > 0 && (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_ = 1;
};

// Valid must hold, and the payload stay, until the handshake
template <class Payload>
class HoldCheck {
 public:
  explicit HoldCheck(const char* name) : name_(name) {}
  void sample(uint64_t cycle, bool valid, bool ready, const Payload& payload) {
    if (pending_) {
      if (!valid) Checker::get().fail(cycle, format("%s: valid dropped before its handshake", name_));
      else if (!(payload == held_)) Checker::get().fail(cycle, format("%s: payload changed while stalled", name_));
    }
    pending_ = valid && !ready;
    if (pending_) held_ = payload;
  }
  void reset() { pending_ = false; }
  // True when this valid is not the continuation of a stalled one
  bool fresh() const { return !pending_; }

 private:
  const char* name_;
  bool pending_ = false;
  Payload held_{};
};

inline uint64_t beat_byte(const Beat& beat, unsigned index) { return (beat[index / 4] >> (8 * (index % 4))) & 0xFF; }
inline void set_beat_byte(Beat& beat, unsigned index, uint8_t value) {
  const unsigned shift = 8 * (index % 4);
  beat[index / 4] = (beat[index / 4] & ~(0xFFu << shift)) | (uint32_t(value) << shift);
}

}  // namespace kh
