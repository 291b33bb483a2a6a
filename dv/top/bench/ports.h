// BAR0 master, APB master and MSI-X sink
#pragma once

#include <deque>
#include <functional>
#include <vector>

#include "bench_core.h"

namespace kh {

struct BarOp {
  bool write = true;
  uint16_t address = 0;
  bool fixed = false;
  uint8_t size = 3;
  std::vector<uint64_t> data;   // one per beat
  std::vector<uint8_t> strobe;  // one per beat
  unsigned beats = 1;
  std::function<void(uint64_t cycle, const std::vector<uint64_t>&)> done;
  uint64_t w_cycle = 0;  // last W handshake
};

class BarMaster {
 public:
  explicit BarMaster(Rng& rng) : rng_(rng) {}

  double aw_w_skew = 0.0;  // chance per cycle that W waits after AW
  double r_ready = 1.0;
  double b_ready = 1.0;

  // One 32-bit register write or read
  void write32(uint16_t address, uint32_t value, std::function<void(uint64_t)> done = nullptr);
  void write64(uint16_t address, uint64_t value, std::function<void(uint64_t)> done = nullptr);
  void read32(uint16_t address, std::function<void(uint64_t, uint32_t)> done);
  void push(const BarOp& op) { queue_.push_back(op); }
  // A read presented on AR in the same cycle as the AW of the next write to trigger, and run beside that write
  void read_beside(uint16_t trigger, uint16_t address, unsigned beats,
                   std::function<void(uint64_t cycle, const std::vector<uint64_t>&)> done);
  // Cycle of the W handshake of the last doorbell or register write
  std::function<void(uint64_t cycle, uint16_t address, uint32_t value)> on_w;

  void drive(BarPins& pins);
  void sample(uint64_t cycle, const BarPins& pins);
  void reset();
  bool idle() const { return queue_.empty() && !busy_ && !side_armed_ && !side_active_; }

 private:
  Rng& rng_;
  std::deque<BarOp> queue_;
  bool busy_ = false;
  BarOp op_;
  bool aw_done_ = false;
  unsigned w_sent_ = 0;
  unsigned r_got_ = 0;
  std::vector<uint64_t> read_data_;
  bool w_wait_ = false;
  uint8_t id_ = 0;
  // Read beside a write
  BarOp side_op_;
  uint16_t side_trigger_ = 0;
  bool side_armed_ = false;
  bool side_active_ = false;
  bool side_ar_done_ = false;
  unsigned side_r_got_ = 0;
  uint8_t side_id_ = 0;
  std::vector<uint64_t> side_data_;
};

struct ApbOp {
  bool write = false;
  uint16_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  std::function<void(uint64_t cycle, uint32_t rdata, bool error)> done;
};

class ApbMaster {
 public:
  void write(uint16_t address, uint32_t value, std::function<void(uint64_t, uint32_t, bool)> done = nullptr) {
    queue_.push_back({true, address, value, 0xF, std::move(done)});
  }
  void write_strobed(uint16_t address, uint32_t value, uint8_t strobe,
                     std::function<void(uint64_t, uint32_t, bool)> done = nullptr) {
    queue_.push_back({true, address, value, strobe, std::move(done)});
  }
  void read(uint16_t address, std::function<void(uint64_t, uint32_t, bool)> done) {
    queue_.push_back({false, address, 0, 0, std::move(done)});
  }
  void drive(ApbPins& pins);
  void sample(uint64_t cycle, const ApbPins& pins);
  void reset() {
    queue_.clear();
    phase_ = 0;
  }
  bool idle() const { return queue_.empty() && phase_ == 0; }
  uint64_t errors = 0;

 private:
  std::deque<ApbOp> queue_;
  ApbOp op_;
  int phase_ = 0;  // 0 idle, 1 setup, 2 access
};

struct MsixMessage {
  uint64_t cycle;
  uint64_t address;
  uint32_t data;
};

class MsixSink {
 public:
  explicit MsixSink(Rng& rng) : rng_(rng) {}
  double ready = 1.0;
  std::vector<MsixMessage> messages;
  std::function<void(const MsixMessage&)> on_message;

  void drive(MsixPins& pins) { pins.ready = rng_.chance(ready); }
  void sample(uint64_t cycle, const MsixPins& pins);
  void reset() { hold_.reset(); }

 private:
  struct Payload {
    uint64_t address;
    uint32_t data;
    bool operator==(const Payload& o) const { return address == o.address && data == o.data; }
  };
  Rng& rng_;
  HoldCheck<Payload> hold_{"MSI-X"};
};

}  // namespace kh
