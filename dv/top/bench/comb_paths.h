// Combinational path check at the ports
#pragma once

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

namespace kh {

// Flips inputs between the clock edges, evaluates the design without an edge and compares every output, then
// restores the input and checks that the outputs return. Call check() after the inputs of a cycle have been
// evaluated.
class CombPaths {
 public:
  explicit CombPaths(DutPort& dut);
  void check(uint64_t cycle, const Pins& pins);
  // Print the findings and the input coverage, and fail on every path that is not allowed
  void report(uint64_t cycle) const;
  uint64_t cycles() const { return cycles_; }
  uint64_t paths() const { return findings_.size(); }

 private:
  // What an input may reach in the same cycle
  enum class Reach {
    Listed,      // only the listed outputs
    Unheld,      // the listed outputs, unless they belong to an offer that was already waiting
    AllButHeld,  // every output except the listed ones and those of an offer that was already waiting
  };
  struct Input {
    std::string name;
    unsigned width;  // payload inputs flip one bit per cycle, in turn
    std::function<void(Pins&, unsigned)> flip;
    std::function<bool(const Pins&)> value;  // handshake inputs, which must be seen at both values
    std::function<bool(const Pins&)> skip;   // not flipped in a cycle where this holds
    Reach reach;
    std::vector<std::string> listed;
  };
  struct Output {
    const char* name;
    std::function<bool(const Pins&, const Pins&)> same;
  };
  struct Finding {
    uint64_t first = 0;
    uint64_t count = 0;
    std::vector<bool> bits;  // payload bits that reached the output
  };
  struct Pair {
    const char* name;
    std::function<bool(const Pins&)> valid;
    std::function<bool(const Pins&)> ready;
    std::array<uint64_t, 4> states{};  // index valid * 2 + ready
  };
  // A valid output of the block with its payload, which must hold while the offer waits
  struct Offer {
    const char* name;
    std::function<bool(const Pins&)> valid;
    std::function<bool(const Pins&)> ready;
    std::vector<std::string> outputs;
    bool waiting = false;  // offered and not taken in the cycle before
    uint64_t held_cycles = 0;
  };

  bool allowed(const Input& input, const std::string& output) const;
  void compare(uint64_t cycle, const Input& input, unsigned bit, const Pins& reference, const Pins& flipped,
               bool restore);

  DutPort& dut_;
  std::vector<Input> inputs_;
  std::vector<Output> outputs_;
  std::vector<Pair> pairs_;
  std::vector<Offer> offers_;
  std::map<std::pair<std::string, std::string>, Finding> findings_;
  std::map<std::pair<std::string, std::string>, Finding> allowed_;
  std::map<std::string, std::array<uint64_t, 2>> seen_;
  std::map<std::string, std::vector<uint64_t>> bit_flips_;
  std::map<std::string, uint64_t> flips_;
  uint64_t cycles_ = 0;
  uint64_t restore_failures_ = 0;
  uint64_t last_cycle_ = 0;
};

}  // namespace kh
