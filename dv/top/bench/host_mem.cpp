// Host memory model

#include "host_mem.h"

#include <cstdarg>
#include <cstring>

namespace kh {

std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

// Untouched pages hold a pattern of their address, so stray reads and writes show
uint8_t* HostMemory::page(uint64_t address) {
  const uint64_t frame = address >> 12;
  auto it = pages_.find(frame);
  if (it == pages_.end()) {
    std::vector<uint8_t> fresh(4096);
    for (unsigned i = 0; i < 4096; ++i) fresh[i] = uint8_t((frame * 131 + i * 7 + (i >> 8)) ^ 0x5A);
    it = pages_.emplace(frame, std::move(fresh)).first;
  }
  return it->second.data();
}

const uint8_t* HostMemory::page_or_null(uint64_t address) const {
  auto it = pages_.find(address >> 12);
  return it == pages_.end() ? nullptr : it->second.data();
}

void HostMemory::write_bytes(uint64_t address, const uint8_t* data, size_t length) {
  for (size_t i = 0; i < length; ++i) page(address + i)[(address + i) & 0xFFF] = data[i];
}

void HostMemory::write_u64(uint64_t address, uint64_t value) {
  uint8_t raw[8];
  for (int i = 0; i < 8; ++i) raw[i] = uint8_t(value >> (8 * i));
  write_bytes(address, raw, 8);
}

void HostMemory::read(uint64_t address, size_t length, uint8_t* out) const {
  for (size_t i = 0; i < length; ++i) {
    const uint64_t at = address + i;
    const uint8_t* p = page_or_null(at);
    if (p) {
      out[i] = p[at & 0xFFF];
    } else {
      const uint64_t frame = at >> 12;
      const unsigned offset = at & 0xFFF;
      out[i] = uint8_t((frame * 131 + offset * 7 + (offset >> 8)) ^ 0x5A);
    }
  }
}

uint64_t HostMemory::read_u64(uint64_t address) const {
  uint8_t raw[8];
  read(address, 8, raw);
  uint64_t value = 0;
  for (int i = 0; i < 8; ++i) value |= uint64_t(raw[i]) << (8 * i);
  return value;
}

bool HostMemory::range_fault(uint64_t address, uint64_t length, bool write) const {
  for (const ErrorRange& e : errors) {
    if ((write ? e.on_write : e.on_read) && address < e.address + e.length && e.address < address + length) return true;
  }
  return false;
}

bool HostMemory::faulted(uint64_t address, size_t length, bool write) const {
  return range_fault(address, length, write);
}

void HostMemory::reset() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  current_read_ = -1;
  r_valid_ = b_valid_ = false;
  ar_hold_.reset();
  aw_hold_.reset();
  w_hold_.reset();
  bme_prev_ = true;
}

bool HostMemory::idle() const {
  for (const auto& entry : reads_) {
    if (!entry.second.empty()) return false;
  }
  return writes_.empty() && responses_.empty();
}

void HostMemory::check_burst(uint64_t cycle, const char* channel, uint8_t id, uint64_t address, uint8_t len,
                             uint8_t size, uint8_t burst, uint8_t cache, uint8_t prot, bool data_read) {
  Checker& check = Checker::get();
  if (burst != 1) check.fail(cycle, format("host %s id %02x: burst type %u, not INCR", channel, id, burst));
  if (size != 5) check.fail(cycle, format("host %s id %02x: size %u, not 32 bytes", channel, id, size));
  if (len > 15) check.fail(cycle, format("host %s id %02x: %u beats, more than 16", channel, id, len + 1u));
  // Reported once per channel, so that the test goes on to its other checks
  if ((cache != 0 || prot != 0) && !attribute_reported_[channel[1] == 'W']) {
    attribute_reported_[channel[1] == 'W'] = true;
    check.fail(cycle, format("host %s id %02x: AxCACHE %x AxPROT %x, expected 0 and 0 (reported once)", channel, id,
                             cache, prot));
  }
  const uint64_t base = address & ~uint64_t(31);
  if ((base & 0xFFF) + (len + 1ull) * 32 > 4096)
    check.fail(cycle, format("host %s id %02x: %llx + %u beats crosses 4 KiB", channel, id,
                             (unsigned long long)address, len + 1u));
  if (data_read && (base & 0x1FF) + (len + 1ull) * 32 > 512)
    check.fail(cycle, format("host %s id %02x: data read %llx + %u beats crosses 512 bytes", channel, id,
                             (unsigned long long)address, len + 1u));
}

void HostMemory::drive(HostPins& pins) {
  // Address and data ready
  ar_ready_ = rng_.chance(config.ar_ready);
  aw_ready_ = rng_.chance(config.aw_ready);
  const bool w_open = !writes_.empty();
  const bool w_draw = rng_.chance(config.w_ready);
  w_ready_ = w_open && w_draw;
  w_held_now_ = !w_draw;
  pins.arready = ar_ready_;
  pins.awready = aw_ready_;
  pins.wready = w_ready_;

  // Read data: keep a stalled beat, else pick a burst that is due
  if (!r_valid_) {
    std::vector<uint8_t> due;
    for (auto& entry : reads_) {
      if (!entry.second.empty() && !entry.second.front().waiting(now_)) due.push_back(entry.first);
    }
    int pick = -1;
    if (!config.interleave && current_read_ >= 0) {
      pick = reads_[uint8_t(current_read_)].front().waiting(now_) ? -1 : current_read_;
    } else if (!due.empty()) {
      pick = due[rng_.below(uint32_t(due.size()))];
    }
    r_held_now_ = false;
    if (pick >= 0 && rng_.chance(config.r_stall)) {
      r_held_now_ = true;
      pick = -1;
    }
    if (pick >= 0) {
      ReadBurst& burst = reads_[uint8_t(pick)].front();
      const uint64_t beat_address = (burst.address & ~uint64_t(31)) + 32ull * burst.sent;
      uint8_t bytes[32];
      read(beat_address, 32, bytes);
      for (unsigned i = 0; i < 8; ++i) {
        r_data_[i] = uint32_t(bytes[4 * i]) | (uint32_t(bytes[4 * i + 1]) << 8) | (uint32_t(bytes[4 * i + 2]) << 16) |
                     (uint32_t(bytes[4 * i + 3]) << 24);
      }
      const bool beat_error = burst.error_beats ? ((burst.error_beats >> burst.sent) & 1) != 0 : burst.error;
      if (beat_error) r_data_.fill(0xDEADBEEF);
      r_id_ = burst.id;
      r_last_ = burst.sent + 1 == burst.beats;
      r_resp_ = beat_error ? 2 : 0;
      r_valid_ = true;
      current_read_ = r_last_ ? -1 : pick;
    }
  }
  pins.rvalid = r_valid_;
  pins.rid = r_id_;
  pins.rdata = r_data_;
  pins.rlast = r_last_;
  pins.rresp = r_resp_;

  // Write responses: any ID whose oldest burst is due
  if (!b_valid_) {
    std::vector<size_t> candidates;
    std::vector<uint8_t> seen;
    for (size_t i = 0; i < responses_.size(); ++i) {
      const uint8_t id = responses_[i].id;
      bool older = false;
      for (uint8_t s : seen) older |= s == id;
      if (older) continue;
      seen.push_back(id);
      if (responses_[i].due <= now_) candidates.push_back(i);
    }
    if (!candidates.empty()) {
      b_index_ = candidates[rng_.below(uint32_t(candidates.size()))];
      b_valid_ = true;
    }
  }
  pins.bvalid = b_valid_;
  pins.bid = b_valid_ ? responses_[b_index_].id : 0;
  pins.bresp = b_valid_ && responses_[b_index_].error ? 2 : 0;
}

void HostMemory::sample(uint64_t cycle, const HostPins& pins, bool bus_master_en) {
  now_ = cycle;
  Checker& check = Checker::get();
  if (window_) {
    ++window_cycles_;
    if (r_held_now_) ++r_held_;
    if (w_held_now_) ++w_held_;
  }

  // AR
  // An AR or AW first presented in this cycle was issued at the edge before it, so the enable of the
  // previous cycle decides
  if (pins.arvalid && ar_hold_.fresh() && !bme_prev_)
    check.fail(cycle, format("host AR id %02x issued while bus master enable is low", pins.arid));
  ar_hold_.sample(cycle, pins.arvalid, pins.arready, {pins.arid, pins.araddr, pins.arlen});
  if (pins.arvalid && pins.arready) {
    const bool data_read = (pins.arid >> 6) == 0;
    check_burst(cycle, "AR", pins.arid, pins.araddr, pins.arlen, pins.arsize, pins.arburst, pins.arcache,
                pins.arprot, data_read);
    if ((pins.arid >> 6) == 3) check.fail(cycle, format("host AR id %02x: client 11b does not exist", pins.arid));
    const uint64_t length = 32ull * (pins.arlen + 1u) - (pins.araddr & 31);
    bool error = range_fault(pins.araddr, length, false);
    if (!error && data_read && rng_.chance(config.read_error)) error = true;
    uint32_t latency = rng_.range(config.read_latency_min, config.read_latency_max);
    ReadShape shape;
    if (shape_read) shape_read(pins.arid, pins.araddr, pins.arlen + 1u, shape);
    if (shape.latency) latency = shape.latency;
    latency += shape.delay;
    if (shape.error_beats) error = true;
    if (error) ++injected_errors;
    ++read_bursts;
    reads_[pins.arid].push_back({pins.arid, pins.araddr, pins.arlen + 1u, 0, cycle + latency, error, shape.error_beats,
                                 shape.hold_beat, shape.hold_cycles, 0});
    if (on_read) on_read(cycle, pins.arid, pins.araddr, pins.arlen + 1u, error);
    if (track_read_issue) track_read_issue(cycle, pins.arid, pins.araddr, pins.arlen + 1u);
  }

  // R
  if (r_valid_ && pins.rready) {
    ReadBurst& burst = reads_[r_id_].front();
    ++burst.sent;
    if (int(burst.sent) == burst.hold_beat) burst.hold_until = cycle + burst.hold_cycles;
    if (window_) ++r_beats_;
    if (burst.sent == burst.beats) {
      if (on_read_done) on_read_done(cycle, burst.id, burst.address);
      if (track_read_end) track_read_end(cycle, burst.id);
      reads_[r_id_].pop_front();
    }
    r_valid_ = false;
  }

  // AW
  if (pins.awvalid && aw_hold_.fresh() && !bme_prev_)
    check.fail(cycle, format("host AW id %02x issued while bus master enable is low", pins.awid));
  aw_hold_.sample(cycle, pins.awvalid, pins.awready, {pins.awid, pins.awaddr, pins.awlen});
  if (pins.awvalid && pins.awready) {
    check_burst(cycle, "AW", pins.awid, pins.awaddr, pins.awlen, pins.awsize, pins.awburst, pins.awcache,
                pins.awprot, false);
    WriteBurst burst;
    burst.id = pins.awid;
    burst.address = pins.awaddr;
    burst.beats = pins.awlen + 1u;
    burst.aw_cycle = cycle;
    burst.data.assign(32ull * burst.beats, 0);
    burst.mask.assign(32ull * burst.beats, false);
    writes_.push_back(burst);
    ++write_bursts;
    if (on_aw) on_aw(cycle, writes_.back());
  }

  // W, in AW order; wready is only offered after an AW was taken
  w_hold_.sample(cycle, pins.wvalid, pins.wready, {pins.wdata, pins.wstrb, pins.wlast});
  if (pins.wvalid && pins.wready) {
    if (window_) ++w_beats_;
    WriteBurst& burst = writes_.front();
    if (burst.received == 0) burst.first_w_cycle = cycle;
    const bool last = burst.received + 1 == burst.beats;
    if (pins.wlast != last)
      check.fail(cycle, format("host W id %02x: WLAST %d on beat %u of %u", burst.id, pins.wlast,
                               burst.received + 1, burst.beats));
    for (unsigned i = 0; i < 32; ++i) {
      if ((pins.wstrb >> i) & 1) {
        burst.data[32 * burst.received + i] = uint8_t(beat_byte(pins.wdata, i));
        burst.mask[32 * burst.received + i] = true;
      }
    }
    if (burst.received == 0 && (pins.wstrb & ((1u << (burst.address & 31)) - 1)) != 0)
      check.fail(cycle, format("host W id %02x: strobe below the start address %llx", burst.id,
                               (unsigned long long)burst.address));
    ++burst.received;
    if (last) {
      const uint64_t base = burst.address & ~uint64_t(31);
      bool error = false;
      for (size_t i = 0; i < burst.data.size(); ++i) {
        if (burst.mask[i] && range_fault(base + i, 1, true)) error = true;
      }
      if (!error && (burst.id >> 7) == 0 && rng_.chance(config.write_error)) error = true;
      if (error) ++injected_errors;
      burst.error = error;
      burst.done_cycle = cycle;
      if (on_write) on_write(cycle, burst);
      if (!error) {
        for (size_t i = 0; i < burst.data.size(); ++i) {
          if (burst.mask[i]) page(base + i)[(base + i) & 0xFFF] = burst.data[i];
        }
      }
      burst.due = cycle + rng_.range(config.write_latency_min, config.write_latency_max);
      burst.data.clear();
      burst.mask.clear();
      responses_.push_back(burst);
      writes_.pop_front();
    }
  }

  // B
  if (b_valid_ && pins.bready) {
    const WriteBurst done = responses_[b_index_];
    responses_.erase(responses_.begin() + long(b_index_));
    b_valid_ = false;
    if (on_b) on_b(cycle, done);
  }
  bme_prev_ = bus_master_en;
}

}  // namespace kh
