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
  bool wrap = false;
  uint8_t size = 3;
  std::vector<uint64_t> data;   // one per beat
  std::vector<uint8_t> strobe;  // one per beat
  unsigned beats = 1;
  std::function<void(uint64_t cycle, const std::vector<uint64_t>&)> done;
  uint64_t w_cycle = 0;  // last W handshake
  // Filled in by a master with lanes
  unsigned lane = 0;
  unsigned serial = 0;            // numbers every burst of the master
  uint64_t addr_valid_cycle = 0;  // first cycle of AWVALID or ARVALID
  uint64_t addr_cycle = 0;        // AW or AR handshake
  std::vector<uint64_t> beat_cycles;   // W or R handshakes
  std::vector<uint64_t> valid_cycles;  // first cycle of each R beat's valid
  uint64_t response_cycle = 0;    // B handshake
};

// Address of one beat of a burst, as AXI computes it for FIXED, INCR and WRAP
uint16_t bar_beat_address(const BarOp& op, unsigned beat);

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

  // Several issuers, each with one burst in flight at a time, sharing the channels. Lane 0 takes the queue above,
  // so the driver's doorbells and the blocking accesses of the tests keep working. One lane gives the serial
  // master.
  void set_lanes(unsigned lanes);
  unsigned lanes() const { return lanes_.empty() ? 1 : unsigned(lanes_.size()); }
  void push_lane(unsigned lane, const BarOp& op) { (lane == 0 ? queue_ : lanes_.at(lane).queue).push_back(op); }
  // Bursts of a lane that have not ended
  size_t lane_open(unsigned lane) const {
    return (lane == 0 ? queue_ : lanes_.at(lane).queue).size() + (lanes_.at(lane).active ? 1 : 0);
  }
  // Chance per cycle that W stays low before a beat is first presented, with lanes
  double w_gap = 0.0;
  // Every burst that ends, with its data, when lanes are in use
  std::function<void(const BarOp&, const std::vector<uint64_t>&)> on_complete;

  void drive(BarPins& pins);
  void sample(uint64_t cycle, const BarPins& pins);
  void reset();
  bool idle() const;

 private:
  struct Lane {
    std::deque<BarOp> queue;
    bool active = false;
    BarOp op;
    uint8_t id = 0;
    bool addr_done = false;
    bool addr_shown = false;
    bool w_wait = false;
    bool w_shown = false;
    unsigned sent = 0;
    unsigned got = 0;
    std::vector<uint64_t> data;
  };
  struct Response {
    uint8_t id;
    uint64_t data;
    uint8_t resp;
    bool last;
    bool operator==(const Response& o) const {
      return id == o.id && data == o.data && resp == o.resp && last == o.last;
    }
  };
  Lane* find_lane(uint8_t id, bool write);
  void drive_lanes(BarPins& pins);
  void sample_lanes(uint64_t cycle, const BarPins& pins);
  void complete(Lane& lane);

  std::vector<Lane> lanes_;
  std::deque<unsigned> aw_order_;  // writes waiting for their AW handshake
  std::deque<unsigned> w_order_;   // writes whose AW was presented, with W beats to send
  std::deque<unsigned> ar_order_;  // reads waiting for their AR handshake
  unsigned serial_ = 0;
  HoldCheck<Response> b_hold_{"BAR0 B"};
  HoldCheck<Response> r_hold_{"BAR0 R"};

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
