// BAR0 ordering model

#include "bar_order.h"

#include <algorithm>
#include <cstdio>

namespace kh {

namespace {

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

uint32_t merge(uint32_t old, uint32_t data, unsigned bytes) {
  uint32_t mask = 0;
  for (unsigned i = 0; i < 4; ++i) {
    if (bytes & (1u << i)) mask |= 0xFFu << (8 * i);
  }
  return (old & ~mask) | (data & mask);
}

}  // namespace

void BarOrder::track(uint16_t address, uint32_t initial) {
  Dword& d = dwords_[address];
  d.initial = initial;
}

void BarOrder::track_constant(uint16_t address, uint32_t value) {
  Dword& d = dwords_[address];
  d.initial = value;
  d.cleared = value;
  d.read_only = true;
}

void BarOrder::set_cleared(uint16_t address, uint32_t value) { dwords_[address].cleared = value; }

void BarOrder::write_beat(uint64_t cycle, unsigned burst, uint16_t address, uint64_t data, uint8_t strobe) {
  writes_.push_back({cycle, burst, uint16_t(address & ~7u), data, strobe});
}

void BarOrder::write_response(uint64_t cycle, unsigned burst) { responses_[burst] = cycle; }

void BarOrder::read_beat(uint64_t ar_cycle, uint64_t valid_cycle, uint16_t address, uint64_t data, unsigned halves) {
  reads_.push_back({ar_cycle, valid_cycle, uint16_t(address & ~7u), data, halves});
}

void BarOrder::flr_clear(uint64_t ack_cycle, uint64_t done_cycle) {
  has_clear_ = true;
  ack_cycle_ = ack_cycle;
  done_cycle_ = done_cycle;
}

uint32_t BarOrder::value_at(const History& history, size_t position) {
  // Last entry at or before the position; the first entry is the start value
  auto it = std::upper_bound(history.begin(), history.end(), position,
                             [](size_t p, const std::pair<size_t, uint32_t>& e) { return p < e.first; });
  return it == history.begin() ? history.front().second : std::prev(it)->second;
}

// Histories of every tracked dword. Without a clear, before holds the whole order. With a clear after position
// clear, before ends there, and after starts from the cleared value and takes the later writes.
void BarOrder::build(long clear, std::map<uint16_t, History>* before, std::map<uint16_t, History>* after) const {
  std::map<uint16_t, uint32_t> now;
  for (const auto& entry : dwords_) {
    (*before)[entry.first] = {{0, entry.second.initial}};
    now[entry.first] = entry.second.initial;
  }
  for (size_t i = 0; i < writes_.size(); ++i) {
    const size_t position = i + 1;
    if (clear >= 0 && long(position) == clear + 1) {
      for (const auto& entry : dwords_) {
        (*after)[entry.first] = {{size_t(clear), entry.second.cleared}};
        now[entry.first] = entry.second.cleared;
      }
    }
    const Write& w = writes_[i];
    for (unsigned half = 0; half < 2; ++half) {
      const uint16_t address = uint16_t(w.address + 4 * half);
      const unsigned bytes = (w.strobe >> (4 * half)) & 0xF;
      auto dword = dwords_.find(address);
      if (!bytes || dword == dwords_.end() || dword->second.read_only) continue;
      now[address] = merge(now[address], uint32_t(w.data >> (32 * half)), bytes);
      History& history = (clear >= 0 && long(position) > clear) ? (*after)[address] : (*before)[address];
      history.push_back({position, now[address]});
    }
  }
  if (clear >= 0 && size_t(clear) >= writes_.size()) {
    for (const auto& entry : dwords_) (*after)[entry.first] = {{size_t(clear), entry.second.cleared}};
  }
}

// Assign every read the smallest position that fits, in the order in which the reads were presented
bool BarOrder::run(long clear, std::string* report, size_t* reached) {
  std::map<uint16_t, History> before, after;
  build(clear, &before, &after);
  const size_t total = writes_.size();
  const bool cleared = clear >= 0;
  const size_t last = cleared ? total + 1 : total;

  // Value of a dword at position k of the order, the clear counted as one step
  auto value = [&](uint16_t address, size_t k) {
    if (!cleared || long(k) <= clear) return value_at(before.at(address), k);
    return value_at(after.at(address), k - 1);
  };

  // Highest write position of each answered burst, by B cycle
  std::map<unsigned, size_t> burst_last;
  for (size_t i = 0; i < total; ++i) burst_last[writes_[i].burst] = i + 1;
  std::vector<std::pair<uint64_t, size_t>> answered;
  for (const auto& entry : responses_) {
    auto it = burst_last.find(entry.first);
    if (it != burst_last.end()) answered.push_back({entry.second, it->second});
  }
  std::sort(answered.begin(), answered.end());
  for (size_t i = 1; i < answered.size(); ++i) answered[i].second = std::max(answered[i].second, answered[i - 1].second);
  std::vector<uint64_t> write_cycles;
  for (const Write& w : writes_) write_cycles.push_back(w.cycle);

  size_t floor = 0;
  *reached = 0;
  for (size_t r = 0; r < reads_.size(); ++r) {
    const Read& read = reads_[r];
    if (cleared && read.valid_cycle >= ack_cycle_ && read.ar_cycle < done_cycle_) {
      bool zero = true;
      for (unsigned half = 0; half < 2; ++half) {
        if ((read.halves >> half) & 1) zero = zero && uint32_t(read.data >> (32 * half)) == 0;
      }
      if (zero) {
        *reached = r + 1;
        continue;
      }
    }

    // Lower bound: every write whose B came before the AR
    auto b_it = std::lower_bound(answered.begin(), answered.end(), std::make_pair(read.ar_cycle, size_t(0)));
    size_t lower = b_it == answered.begin() ? 0 : std::prev(b_it)->second;
    if (cleared && long(lower) > clear) ++lower;
    if (cleared && read.ar_cycle > done_cycle_) lower = std::max(lower, size_t(clear + 1));

    // Upper bound: beats accepted before the data was presented
    size_t upper = size_t(std::lower_bound(write_cycles.begin(), write_cycles.end(), read.valid_cycle) -
                          write_cycles.begin());
    if (cleared && long(upper) > clear) ++upper;
    else if (cleared && long(upper) == clear && read.valid_cycle >= ack_cycle_) ++upper;

    const size_t from = std::max(floor, lower);
    bool found = false;
    for (size_t k = from; k <= upper && !found; ++k) {
      bool match = true;
      for (unsigned half = 0; half < 2 && match; ++half) {
        if (!((read.halves >> half) & 1)) continue;
        const uint16_t address = uint16_t(read.address + 4 * half);
        match = dwords_.count(address) && value(address, k) == uint32_t(read.data >> (32 * half));
      }
      if (match) {
        floor = k;
        found = true;
      }
    }
    if (!found) {
      if (report) {
        std::string text = "R beat presented at cycle " + std::to_string(read.valid_cycle) + " (AR at " +
                           std::to_string(read.ar_cycle) + ") of " + hex32(read.address).substr(4) + ":";
        for (unsigned half = 0; half < 2; ++half) {
          if (!((read.halves >> half) & 1)) continue;
          const uint16_t address = uint16_t(read.address + 4 * half);
          text += " dword " + hex32(address).substr(4) + " read " + hex32(uint32_t(read.data >> (32 * half)));
          if (!dwords_.count(address)) {
            text += " (not tracked)";
            continue;
          }
          text += ", held";
          uint32_t previous = 0;
          unsigned listed = 0;
          for (size_t k = std::min(lower, from); k <= upper && k <= last && listed < 8; ++k) {
            const uint32_t v = value(address, k);
            if (listed && v == previous) continue;
            text += " " + hex32(v) + "@" + std::to_string(k);
            // Cycle of the W beat that set the value, or the clear
            if (k > 0 && !(cleared && long(k) == clear + 1)) {
              const size_t position = (cleared && long(k) > clear) ? k - 1 : k;
              text += "(W " + std::to_string(writes_[position - 1].cycle) + ")";
            }
            previous = v;
            ++listed;
          }
          // The last writes to the dword before the data, with their strobes
          std::string beats;
          unsigned shown = 0;
          for (size_t i = writes_.size(); i > 0 && shown < 4; --i) {
            const Write& w = writes_[i - 1];
            if (w.cycle >= read.valid_cycle || uint16_t(w.address + 4 * half) != address) continue;
            const unsigned bytes = (w.strobe >> (4 * half)) & 0xF;
            if (!bytes) continue;
            beats = " " + hex32(uint32_t(w.data >> (32 * half))) + "/" + std::to_string(bytes) + " at W " +
                    std::to_string(i) + " cycle " + std::to_string(w.cycle) + beats;
            ++shown;
          }
          text += "; written (value/byte strobes)" + beats + ";";
        }
        text += " positions " + std::to_string(lower) + " (B order) and " + std::to_string(floor) +
                " (earlier reads) to " + std::to_string(upper) + " (W beats before the data)";
        if (cleared) text += ", clear after position " + std::to_string(clear);
        *report = text;
      }
      return false;
    }
    *reached = r + 1;
  }

  final_.clear();
  for (const auto& entry : dwords_) final_[entry.first] = value(entry.first, last);
  return true;
}

bool BarOrder::check(std::string* report) {
  std::stable_sort(writes_.begin(), writes_.end(), [](const Write& a, const Write& b) { return a.cycle < b.cycle; });
  std::stable_sort(reads_.begin(), reads_.end(),
                   [](const Read& a, const Read& b) { return a.valid_cycle < b.valid_cycle; });
  candidates_ = 0;
  clear_position_ = -1;
  size_t reached = 0;
  if (!has_clear_) {
    candidates_ = 1;
    return run(-1, report, &reached);
  }

  // The clear comes no earlier than the acknowledge and before flr_done_o; a beat accepted in its cycle is kept
  size_t first = 0, end = 0;
  for (const Write& w : writes_) {
    if (w.cycle < ack_cycle_) ++first;
    if (w.cycle < done_cycle_) ++end;
  }
  size_t best = 0;
  std::string best_report;
  for (size_t c = first; c <= end; ++c) {
    ++candidates_;
    std::string text;
    if (run(long(c), &text, &reached)) {
      clear_position_ = long(c);
      return true;
    }
    if (reached >= best) {
      best = reached;
      best_report = text;
    }
  }
  if (report) *report = best_report;
  return false;
}

}  // namespace kh
