// Combinational path check at the ports
#pragma once

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

namespace kh {

// Flips one input at a time between the clock edges, evaluates the design without an edge and compares every
// output, then restores the input and checks that the outputs return. Call check() after the inputs of a cycle
// have been evaluated.
class CombPaths {
 public:
  explicit CombPaths(DutPort& dut);
  void check(uint64_t cycle, const Pins& pins);
  // Print the findings and the input coverage, and fail on every path that is not allowed
  void report(uint64_t cycle) const;
  uint64_t cycles() const { return cycles_; }
  uint64_t paths() const { return findings_.size(); }

 private:
  struct Input {
    const char* name;
    std::function<void(Pins&)> flip;
    std::function<bool(const Pins&)> value;  // empty for multi-bit payload inputs
    std::vector<std::string> allowed;        // outputs that may follow this input in the same cycle
  };
  struct Output {
    const char* name;
    std::function<bool(const Pins&, const Pins&)> same;
  };
  struct Finding {
    uint64_t first = 0;
    uint64_t count = 0;
  };
  struct Pair {
    const char* name;
    std::function<bool(const Pins&)> valid;
    std::function<bool(const Pins&)> ready;
    std::array<uint64_t, 4> states{};  // index valid * 2 + ready
  };

  void compare(uint64_t cycle, const Input& input, const Pins& reference, const Pins& flipped, bool restore);

  DutPort& dut_;
  std::vector<Input> inputs_;
  std::vector<Output> outputs_;
  std::vector<Pair> pairs_;
  std::map<std::pair<std::string, std::string>, Finding> findings_;
  std::map<std::pair<std::string, std::string>, Finding> allowed_;
  std::map<std::string, std::array<uint64_t, 2>> seen_;
  uint64_t cycles_ = 0;
  uint64_t restore_failures_ = 0;
  bool msix_waiting_ = false;  // an offer was waiting in the cycle before
  uint64_t last_cycle_ = 0;
};

}  // namespace kh
