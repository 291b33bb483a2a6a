// Test plan cover points
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "bench_core.h"

namespace kh {

class Bench;

// Each bin is a Verilator user coverage point on page v_user/plan, so that
// verilator_coverage merges it with the RTL points of the same run.
class PlanCover {
 public:
  explicit PlanCover(Bench& bench);
  ~PlanCover();

  // Once per cycle, after the inputs and outputs of the edge are settled
  void sample();
  void bar_write(uint16_t address, uint32_t value);

  uint32_t count(const std::string& bin) const;
  // True while a phase of the reset bins is in progress: idle, fetch, data, media or completion
  bool phase_open(const std::string& phase) const;

 private:
  struct Read {
    uint64_t address;
    unsigned beats;
    unsigned received;
  };
  struct Write {
    uint8_t id;
    uint64_t address;
    unsigned beats;
    unsigned received;
    unsigned entries;
  };

  void declare(const std::string& bin);
  void hit(const std::string& bin);
  void reset_event(const char* kind);
  void clear();
  void read_beat(const HostPins& pins);
  void fetched_entry(uint64_t address, const uint8_t* entry);
  void descriptor(const uint8_t* bytes);
  void cq_entry(const uint8_t* entry);
  void cq_burst_done(const Write& burst);
  bool is_admin_sq(uint64_t address) const;

  static std::map<std::string, uint32_t>& registry();

  Bench& bench_;

  // Open transfers, seen at the pins
  std::map<uint8_t, std::deque<Read>> reads_;
  std::array<unsigned, 4> open_reads_{};
  std::deque<Write> write_order_;
  std::map<uint8_t, std::deque<Write>> writes_;
  std::array<unsigned, 2> open_writes_{};
  unsigned open_media_ = 0;
  std::map<uint8_t, std::array<uint8_t, 64>> entry_parts_;
  std::map<uint64_t, uint64_t> segments_;  // SGL segments in host memory, start to end
  std::array<uint8_t, 32> write_beat_{};

  // Control state seen by the harness
  bool rst_n_prev_ = false;
  bool flr_prev_ = false;
  bool enabled_ = false;
  std::map<uint16_t, uint16_t> sq_tails_;
  std::map<uint16_t, unsigned> vector_entries_;
};

}  // namespace kh
