// MSI-X aggregation checks
#pragma once

#include <deque>
#include <map>

#include "bench_core.h"

namespace kh {

class IrqCheck {
 public:
  struct Vector {
    uint64_t address = 0;
    uint32_t data = 0;
    bool coalesce = false;
    std::deque<std::pair<uint64_t, uint64_t>> waiting;  // AW cycle, B cycle
    uint64_t entries = 0;
    uint64_t messages = 0;
    uint64_t max_wait = 0;  // AW of an entry to the message that reports it
  };

  // Aggregation settings, in entries and cycles
  unsigned threshold = 1;
  uint64_t time_cycles = 0;
  bool enforce_time = false;
  std::map<uint16_t, Vector> vectors;
  std::map<uint16_t, uint16_t> cq_vector;  // CQs with interrupts enabled

  void entry(uint16_t cq, uint64_t aw_cycle, uint64_t b_cycle) {
    auto it = cq_vector.find(cq);
    if (it == cq_vector.end()) return;
    Vector& v = vectors[it->second];
    v.waiting.push_back({aw_cycle, b_cycle});
    ++v.entries;
  }

  void message(uint64_t cycle, uint64_t address, uint32_t data) {
    for (auto& entry : vectors) {
      Vector& v = entry.second;
      if (v.address != address || v.data != data) continue;
      // A message reports every entry whose B came before it. A second fire may send a message after the entries
      // were counted against the one before, so only a message with no entry ever, or more messages than
      // entries, is wrong.
      ++v.messages;
      while (!v.waiting.empty() && v.waiting.front().second < cycle) {
        v.max_wait = std::max(v.max_wait, cycle - v.waiting.front().first);
        v.waiting.pop_front();
      }
      if (v.entries == 0 || v.messages > v.entries)
        Checker::get().fail(cycle, format("MSI-X vector %u: message %llu with %llu entries posted", entry.first,
                                          (unsigned long long)v.messages, (unsigned long long)v.entries));
      return;
    }
    Checker::get().fail(cycle, format("MSI-X message %llx/%08x matches no vector", (unsigned long long)address, data));
  }

  void step(uint64_t cycle) {
    if (!enforce_time) return;
    for (auto& entry : vectors) {
      Vector& v = entry.second;
      if (!v.coalesce || v.waiting.empty()) continue;
      if (cycle - v.waiting.front().first > time_cycles) {
        Checker::get().fail(cycle, format("MSI-X vector %u: entry from AW at %llu waits past the aggregation time",
                                          entry.first, (unsigned long long)v.waiting.front().first));
        v.waiting.pop_front();
      }
    }
  }

  // Every entry signalled; at most one message per threshold entries
  void final_check(uint64_t cycle, bool check_ratio) {
    for (auto& entry : vectors) {
      Vector& v = entry.second;
      if (!v.waiting.empty())
        Checker::get().fail(cycle, format("MSI-X vector %u: %zu entries never signalled", entry.first,
                                          v.waiting.size()));
      if (check_ratio && v.coalesce && v.messages > (v.entries + threshold - 1) / threshold)
        Checker::get().fail(cycle, format("MSI-X vector %u: %llu messages for %llu entries at threshold %u",
                                          entry.first, (unsigned long long)v.messages,
                                          (unsigned long long)v.entries, threshold));
    }
  }
};

}  // namespace kh
