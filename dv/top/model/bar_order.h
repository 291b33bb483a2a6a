// BAR0 ordering model
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace kh {

// Register state of BAR0 as the ordering rules of doc/interface.rst allow a read to see it. Writes take effect in
// the order in which their W beats are accepted, so every read sees the writes of some prefix of that order. A read
// accepted after the B of a write includes that write, and a read cannot include a beat accepted after its data was
// presented. The slave serves one burst at a time, so R beats, in the order they are presented, see prefixes that
// never shrink. An FLR clear falls at one unknown point of the write order: it resets the tracked dwords, and a read
// that waits at it may return zero.
class BarOrder {
 public:
  // A dword that reads may check, with its value at the start
  void track(uint16_t address, uint32_t initial);
  // A dword that ignores writes (read-only registers, doorbells) and keeps its value at a clear
  void track_constant(uint16_t address, uint32_t value);
  // Value a tracked dword takes at an FLR clear; untouched dwords keep their value at a clear
  void set_cleared(uint16_t address, uint32_t value);
  bool tracked(uint16_t address) const { return dwords_.count(address) != 0; }

  // One W beat accepted at the port, decoded to its 8-byte aligned address
  void write_beat(uint64_t cycle, unsigned burst, uint16_t address, uint64_t data, uint8_t strobe);
  // B handshake of a write burst
  void write_response(uint64_t cycle, unsigned burst);
  // One R beat: its AR handshake, the first cycle its data was valid, and the halves to check (bit 0 low dword)
  void read_beat(uint64_t ar_cycle, uint64_t valid_cycle, uint16_t address, uint64_t data, unsigned halves);
  // An FLR clear in a cycle from the reset acknowledge's APB handshake to the rise of flr_done_o
  void flr_clear(uint64_t ack_cycle, uint64_t done_cycle);

  // Check every read; false with a report of the first read that no order explains
  bool check(std::string* report);
  // Tracked values after every recorded write, for the order that check() found
  const std::map<uint16_t, uint32_t>& final_values() const { return final_; }
  size_t reads() const { return reads_.size(); }
  size_t writes() const { return writes_.size(); }
  // Clear positions that check() tried, and the one that fitted (-1 when none or no clear)
  unsigned clear_candidates() const { return candidates_; }
  long clear_position() const { return clear_position_; }

 private:
  struct Dword {
    uint32_t initial = 0;
    uint32_t cleared = 0;
    bool read_only = false;
  };
  struct Write {
    uint64_t cycle;
    unsigned burst;
    uint16_t address;
    uint64_t data;
    uint8_t strobe;
  };
  struct Read {
    uint64_t ar_cycle;
    uint64_t valid_cycle;
    uint16_t address;
    uint64_t data;
    unsigned halves;
  };
  // Value history of one dword: position in write order and the value from it on
  using History = std::vector<std::pair<size_t, uint32_t>>;

  void build(long clear, std::map<uint16_t, History>* before, std::map<uint16_t, History>* after) const;
  static uint32_t value_at(const History& history, size_t position);
  bool run(long clear, std::string* report, size_t* reached);

  std::map<uint16_t, Dword> dwords_;
  std::vector<Write> writes_;
  std::map<unsigned, uint64_t> responses_;
  std::vector<Read> reads_;
  bool has_clear_ = false;
  uint64_t ack_cycle_ = 0;
  uint64_t done_cycle_ = 0;
  std::map<uint16_t, uint32_t> final_;
  unsigned candidates_ = 0;
  long clear_position_ = -1;
};

}  // namespace kh
