// Host memory model on the 256-bit host master
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <unordered_map>
#include <vector>

#include "bench_core.h"
#include "kh_tlm.h"

namespace kh {

struct HostMemConfig {
  uint32_t read_latency_min = 480;
  uint32_t read_latency_max = 480;
  uint32_t write_latency_min = 480;
  uint32_t write_latency_max = 480;
  double ar_ready = 1.0;  // chance per cycle
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double r_stall = 0.0;   // chance that a ready beat is held back
  bool interleave = false;
  double read_error = 0.0;   // chance per data read burst
  double write_error = 0.0;  // chance per data write burst
};

struct ErrorRange {
  uint64_t address;
  uint64_t length;
  bool on_read;
  bool on_write;
};

// Per-burst shape of a read, chosen by a test when its AR is taken
struct ReadShape {
  uint32_t latency = 0;      // in place of the drawn latency when nonzero
  uint32_t delay = 0;        // cycles added to the latency
  uint32_t error_beats = 0;  // SLVERR on these beats only, bit n for beat n
  int hold_beat = -1;        // this beat follows the one before it by hold_cycles at the earliest
  uint32_t hold_cycles = 0;
};

struct WriteBurst {
  uint8_t id = 0;
  uint64_t address = 0;
  unsigned beats = 0;
  unsigned received = 0;
  uint64_t aw_cycle = 0;
  uint64_t first_w_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t due = 0;
  bool error = false;
  std::vector<uint8_t> data;
  std::vector<bool> mask;
};

class HostMemory : public HostView {
 public:
  explicit HostMemory(Rng& rng) : rng_(rng) {}

  HostMemConfig config;
  std::vector<ErrorRange> errors;

  // Observers
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned, bool)> on_read;  // cycle, id, address, beats, error
  std::function<void(uint64_t, uint8_t, uint64_t)> on_read_done;  // cycle, id, address at the last R beat
  std::function<void(uint64_t, const WriteBurst&)> on_aw;
  std::function<void(uint64_t, const WriteBurst&)> on_write;  // after WLAST, before memory is updated
  std::function<void(uint64_t, const WriteBurst&)> on_b;
  std::function<void(uint8_t id, uint64_t address, unsigned beats, ReadShape& shape)> shape_read;
  // The bench's own accounting of every read burst; tests leave these alone
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned)> track_read_issue;  // cycle, id, address, beats
  std::function<void(uint64_t, uint8_t)> track_read_end;                       // cycle, id at the last R beat

  // Memory access for the driver and the model
  void write_bytes(uint64_t address, const uint8_t* data, size_t length);
  void write_u64(uint64_t address, uint64_t value);
  void read(uint64_t address, size_t length, uint8_t* out) const override;
  bool faulted(uint64_t address, size_t length, bool write) const override;
  uint64_t read_u64(uint64_t address) const;

  void drive(HostPins& pins);
  void sample(uint64_t cycle, const HostPins& pins, bool bus_master_en);
  void reset();
  bool idle() const;

  // Payload measure over a window
  void start_window() { window_ = true; window_cycles_ = r_beats_ = w_beats_ = r_held_ = w_held_ = 0; }
  void stop_window() { window_ = false; }
  uint64_t window_cycles() const { return window_cycles_; }
  uint64_t r_beats() const { return r_beats_; }
  uint64_t w_beats() const { return w_beats_; }
  uint64_t r_held() const { return r_held_; }
  uint64_t w_held() const { return w_held_; }
  bool window_open() const { return window_; }
  bool r_held_now() const { return r_held_now_; }
  bool w_held_now() const { return w_held_now_; }

  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t injected_errors = 0;

 private:
  struct ReadBurst {
    uint8_t id;
    uint64_t address;
    unsigned beats;
    unsigned sent;
    uint64_t due;
    bool error;
    uint32_t error_beats;
    int hold_beat;
    uint32_t hold_cycles;
    uint64_t hold_until;
    bool waiting(uint64_t now) const { return due > now || (int(sent) == hold_beat && now < hold_until); }
  };

  uint8_t* page(uint64_t address);
  const uint8_t* page_or_null(uint64_t address) const;
  bool range_fault(uint64_t address, uint64_t length, bool write) const;
  void check_burst(uint64_t cycle, const char* channel, uint8_t id, uint64_t address, uint8_t len, uint8_t size,
                   uint8_t burst, uint8_t cache, uint8_t prot, bool data_read);

  Rng& rng_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::map<uint8_t, std::deque<ReadBurst>> reads_;
  std::deque<WriteBurst> writes_;  // AW accepted, data incomplete
  std::deque<WriteBurst> responses_;
  int current_read_ = -1;
  uint64_t now_ = 0;

  // Driven values, kept while stalled
  bool r_valid_ = false;
  uint8_t r_id_ = 0;
  Beat r_data_{};
  bool r_last_ = false;
  uint8_t r_resp_ = 0;
  bool r_held_now_ = false;
  bool b_valid_ = false;
  size_t b_index_ = 0;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool w_held_now_ = false;

  struct ArPayload {
    uint8_t id;
    uint64_t address;
    uint8_t len;
    bool operator==(const ArPayload& o) const { return id == o.id && address == o.address && len == o.len; }
  };
  struct WPayload {
    Beat data;
    uint32_t strb;
    bool last;
    bool operator==(const WPayload& o) const { return data == o.data && strb == o.strb && last == o.last; }
  };
  HoldCheck<ArPayload> ar_hold_{"host AR"};
  HoldCheck<ArPayload> aw_hold_{"host AW"};
  bool bme_prev_ = true;
  HoldCheck<WPayload> w_hold_{"host W"};

  bool attribute_reported_[2] = {false, false};
  bool window_ = false;
  uint64_t window_cycles_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t w_beats_ = 0;
  uint64_t r_held_ = 0;
  uint64_t w_held_ = 0;
};

}  // namespace kh
