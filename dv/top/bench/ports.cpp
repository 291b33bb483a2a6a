// BAR0 master, APB master and MSI-X sink

#include "ports.h"

namespace kh {

void BarMaster::write32(uint16_t address, uint32_t value, std::function<void(uint64_t)> done) {
  BarOp op;
  op.address = address;
  op.size = 2;
  const bool upper = (address & 4) != 0;
  op.data = {upper ? uint64_t(value) << 32 : uint64_t(value)};
  op.strobe = {uint8_t(upper ? 0xF0 : 0x0F)};
  if (done) op.done = [done](uint64_t cycle, const std::vector<uint64_t>&) { done(cycle); };
  queue_.push_back(op);
}

void BarMaster::write64(uint16_t address, uint64_t value, std::function<void(uint64_t)> done) {
  BarOp op;
  op.address = address;
  op.size = 3;
  op.data = {value};
  op.strobe = {0xFF};
  if (done) op.done = [done](uint64_t cycle, const std::vector<uint64_t>&) { done(cycle); };
  queue_.push_back(op);
}

void BarMaster::read32(uint16_t address, std::function<void(uint64_t, uint32_t)> done) {
  BarOp op;
  op.write = false;
  op.address = address;
  op.size = 2;
  op.done = [done, address](uint64_t cycle, const std::vector<uint64_t>& data) {
    done(cycle, uint32_t(data.empty() ? 0 : (address & 4) ? data[0] >> 32 : data[0]));
  };
  queue_.push_back(op);
}

void BarMaster::read_beside(uint16_t trigger, uint16_t address, unsigned beats,
                            std::function<void(uint64_t, const std::vector<uint64_t>&)> done) {
  side_op_ = BarOp{};
  side_op_.write = false;
  side_op_.address = address;
  side_op_.size = 3;
  side_op_.beats = std::max(1u, beats);
  side_op_.done = std::move(done);
  side_trigger_ = trigger;
  side_armed_ = true;
}

void BarMaster::reset() {
  queue_.clear();
  busy_ = false;
  side_armed_ = false;
  side_active_ = false;
  for (Lane& lane : lanes_) lane = Lane{};
  aw_order_.clear();
  w_order_.clear();
  ar_order_.clear();
  b_hold_.reset();
  r_hold_.reset();
}

bool BarMaster::idle() const {
  if (!queue_.empty() || busy_ || side_armed_ || side_active_) return false;
  for (const Lane& lane : lanes_) {
    if (lane.active || !lane.queue.empty()) return false;
  }
  return true;
}

void BarMaster::set_lanes(unsigned lanes) {
  // Bursts still queued move between lane 0 and the serial master; one in flight would be lost
  bool open = busy_ || side_armed_ || side_active_;
  for (const Lane& lane : lanes_) open = open || lane.active || !lane.queue.empty();
  if (open) Checker::get().fail(0, "BAR0 master: lanes changed with a burst in flight");
  lanes_.assign(lanes > 1 ? lanes : 0, Lane{});
  aw_order_.clear();
  w_order_.clear();
  ar_order_.clear();
  b_hold_.reset();
  r_hold_.reset();
}

uint16_t bar_beat_address(const BarOp& op, unsigned beat) {
  const unsigned bytes = 1u << op.size;
  if (op.fixed) return op.address;
  if (op.wrap) {
    const unsigned span = bytes * op.beats;
    const unsigned low = op.address & ~(span - 1);
    return uint16_t(low + (op.address - low + beat * bytes) % span);
  }
  if (beat == 0) return op.address;
  return uint16_t((op.address & ~(bytes - 1)) + beat * bytes);
}

BarMaster::Lane* BarMaster::find_lane(uint8_t id, bool write) {
  for (Lane& lane : lanes_) {
    if (lane.active && lane.id == id && lane.op.write == write) return &lane;
  }
  return nullptr;
}

void BarMaster::complete(Lane& lane) {
  lane.active = false;
  const BarOp op = lane.op;
  const std::vector<uint64_t> data = lane.data;
  if (op.done) op.done(op.response_cycle, data);
  if (on_complete) on_complete(op, data);
}

void BarMaster::drive_lanes(BarPins& pins) {
  // Start the next burst of every idle lane, from a random first lane so that none is favoured
  const unsigned count = unsigned(lanes_.size());
  const unsigned first = rng_.below(count);
  for (unsigned i = 0; i < count; ++i) {
    const unsigned index = (first + i) % count;
    Lane& lane = lanes_[index];
    std::deque<BarOp>& queue = index == 0 ? queue_ : lane.queue;
    if (lane.active || queue.empty()) continue;
    lane.op = queue.front();
    queue.pop_front();
    lane.op.beats = lane.op.write ? unsigned(lane.op.data.size()) : std::max(1u, lane.op.beats);
    lane.op.lane = index;
    lane.op.serial = ++serial_;
    lane.op.beat_cycles.clear();
    lane.op.valid_cycles.clear();
    lane.active = true;
    lane.addr_done = false;
    lane.addr_shown = false;
    lane.w_shown = false;
    lane.sent = 0;
    lane.got = 0;
    lane.data.clear();
    lane.id = uint8_t((lane.op.write ? 0x40 : 0x80) | index);
    lane.w_wait = lane.op.write && rng_.chance(aw_w_skew);
    (lane.op.write ? aw_order_ : ar_order_).push_back(index);
  }

  // AW of the oldest waiting write; its W beats may follow from the same cycle
  pins.awvalid = !aw_order_.empty();
  if (pins.awvalid) {
    Lane& lane = lanes_[aw_order_.front()];
    pins.awid = lane.id;
    pins.awaddr = lane.op.address;
    pins.awlen = uint8_t(lane.op.beats - 1);
    pins.awsize = lane.op.size;
    pins.awburst = lane.op.fixed ? 0 : lane.op.wrap ? 2 : 1;
    if (!lane.addr_shown) {
      lane.addr_shown = true;
      w_order_.push_back(aw_order_.front());
    }
  }

  // W beats in AW order; a beat once presented stays until taken
  pins.wvalid = false;
  pins.wdata = 0;
  pins.wstrb = 0;
  pins.wlast = false;
  if (!w_order_.empty()) {
    Lane& lane = lanes_[w_order_.front()];
    const bool held = lane.w_wait && !lane.addr_done;
    if (!held && (lane.w_shown || !rng_.chance(w_gap))) {
      lane.w_shown = true;
      pins.wvalid = true;
      pins.wdata = lane.op.data[lane.sent];
      pins.wstrb = lane.op.strobe[lane.sent];
      pins.wlast = lane.sent + 1 == lane.op.beats;
    }
  }

  pins.arvalid = !ar_order_.empty();
  if (pins.arvalid) {
    Lane& lane = lanes_[ar_order_.front()];
    pins.arid = lane.id;
    pins.araddr = lane.op.address;
    pins.arlen = uint8_t(lane.op.beats - 1);
    pins.arsize = lane.op.size;
    pins.arburst = lane.op.fixed ? 0 : lane.op.wrap ? 2 : 1;
  }
  pins.bready = rng_.chance(b_ready);
  pins.rready = rng_.chance(r_ready);
}

void BarMaster::sample_lanes(uint64_t cycle, const BarPins& pins) {
  Checker& check = Checker::get();
  b_hold_.sample(cycle, pins.bvalid, pins.bready, {pins.bid, 0, pins.bresp, false});
  r_hold_.sample(cycle, pins.rvalid, pins.rready, {pins.rid, pins.rdata, pins.rresp, pins.rlast});

  // W ready only for the beats of a burst whose AW was accepted in an earlier cycle
  if (pins.wready) {
    bool open = false;
    if (!w_order_.empty()) {
      const Lane& lane = lanes_[w_order_.front()];
      open = lane.addr_done && lane.op.addr_cycle < cycle && lane.sent < lane.op.beats;
    }
    if (!open) check.fail(cycle, "BAR0: s_bar_wready_o high with no write burst whose AW was accepted earlier");
  }

  if (pins.awvalid) {
    Lane& lane = lanes_[aw_order_.front()];
    if (!lane.op.addr_valid_cycle) lane.op.addr_valid_cycle = cycle;
    if (pins.awready) {
      lane.addr_done = true;
      lane.op.addr_cycle = cycle;
      aw_order_.pop_front();
    }
  }
  if (pins.wvalid && pins.wready) {
    Lane& lane = lanes_[w_order_.front()];
    const uint8_t strobe = lane.op.strobe[lane.sent];
    const uint64_t data = lane.op.data[lane.sent];
    uint16_t address = bar_beat_address(lane.op, lane.sent);
    if (lane.op.size >= 3 && !(strobe & 0x0F) && (strobe & 0xF0)) address = uint16_t(address | 4);
    if (on_w) on_w(cycle, address, uint32_t((strobe & 0xF0) ? data >> 32 : data));
    lane.op.beat_cycles.push_back(cycle);
    lane.op.w_cycle = cycle;
    lane.w_shown = false;
    if (++lane.sent == lane.op.beats) w_order_.pop_front();
  }
  if (pins.bvalid && pins.bready) {
    Lane* lane = find_lane(pins.bid, true);
    if (!lane) {
      check.fail(cycle, format("BAR0: B with BID %02x for no open write", pins.bid));
    } else {
      if (lane->sent < lane->op.beats || !lane->addr_done) check.fail(cycle, "BAR0: B before the write was complete");
      if (pins.bresp != 0) check.fail(cycle, format("BAR0: BRESP %u at %04x", pins.bresp, lane->op.address));
      lane->op.response_cycle = cycle;
      complete(*lane);
    }
  }

  if (pins.arvalid) {
    Lane& lane = lanes_[ar_order_.front()];
    if (!lane.op.addr_valid_cycle) lane.op.addr_valid_cycle = cycle;
    if (pins.arready) {
      lane.addr_done = true;
      lane.op.addr_cycle = cycle;
      ar_order_.pop_front();
    }
  }
  if (pins.rvalid) {
    Lane* lane = find_lane(pins.rid, false);
    if (!lane || !lane->addr_done) {
      check.fail(cycle, format("BAR0: R with RID %02x for no accepted read", pins.rid));
    } else {
      if (lane->op.valid_cycles.size() == lane->got) lane->op.valid_cycles.push_back(cycle);
      if (pins.rready) {
        if (pins.rresp != 0) check.fail(cycle, format("BAR0: RRESP %u at %04x", pins.rresp, lane->op.address));
        lane->data.push_back(pins.rdata);
        lane->op.beat_cycles.push_back(cycle);
        ++lane->got;
        if (pins.rlast != (lane->got == lane->op.beats)) check.fail(cycle, "BAR0: RLAST misplaced");
        if (lane->got == lane->op.beats) {
          lane->op.response_cycle = cycle;
          complete(*lane);
        }
      }
    }
  }
}

void BarMaster::drive(BarPins& pins) {
  if (!lanes_.empty()) {
    drive_lanes(pins);
    return;
  }
  // A read beside a write keeps the next access back until its last R beat
  if (!busy_ && !queue_.empty() && !side_active_) {
    op_ = queue_.front();
    queue_.pop_front();
    op_.beats = op_.write ? unsigned(op_.data.size()) : std::max(1u, op_.beats);
    busy_ = true;
    aw_done_ = false;
    w_sent_ = 0;
    r_got_ = 0;
    read_data_.clear();
    ++id_;
  }
  const bool writing = busy_ && op_.write;
  const bool reading = busy_ && !op_.write;
  if (writing && !aw_done_) w_wait_ = rng_.chance(aw_w_skew);
  pins.awvalid = writing && !aw_done_;
  pins.awid = id_;
  pins.awaddr = op_.address;
  pins.awlen = uint8_t(op_.beats - 1);
  pins.awsize = op_.size;
  pins.awburst = op_.fixed ? 0 : 1;
  pins.wvalid = writing && w_sent_ < op_.beats && !(w_wait_ && !aw_done_);
  pins.wdata = writing && w_sent_ < op_.beats ? op_.data[w_sent_] : 0;
  pins.wstrb = writing && w_sent_ < op_.beats ? op_.strobe[w_sent_] : 0;
  pins.wlast = writing && w_sent_ + 1 == op_.beats;
  pins.bready = rng_.chance(b_ready);
  pins.arvalid = reading && !aw_done_;
  pins.arid = id_;
  pins.araddr = op_.address;
  pins.arlen = uint8_t(op_.beats - 1);
  pins.arsize = op_.size;
  pins.arburst = op_.fixed ? 0 : 1;
  pins.rready = rng_.chance(r_ready);

  // Start the read beside in the cycle in which the trigger write first presents its AW
  if (side_armed_ && writing && !aw_done_ && op_.address == side_trigger_) {
    side_armed_ = false;
    side_active_ = true;
    side_ar_done_ = false;
    side_r_got_ = 0;
    side_data_.clear();
    side_id_ = uint8_t(id_ ^ 0x80);
  }
  if (side_active_) {
    pins.arvalid = !side_ar_done_;
    pins.arid = side_id_;
    pins.araddr = side_op_.address;
    pins.arlen = uint8_t(side_op_.beats - 1);
    pins.arsize = side_op_.size;
    pins.arburst = 1;
  }
}

void BarMaster::sample(uint64_t cycle, const BarPins& pins) {
  if (!lanes_.empty()) {
    sample_lanes(cycle, pins);
    return;
  }
  Checker& check = Checker::get();
  const bool side_was_active = side_active_;
  if (side_active_) {
    if (pins.arvalid && pins.arready) side_ar_done_ = true;
    if (pins.rvalid && pins.rready) {
      if (!side_ar_done_) check.fail(cycle, "BAR0: R before the AR of the read beside");
      if (pins.rid != side_id_) check.fail(cycle, format("BAR0: RID %02x, expected %02x", pins.rid, side_id_));
      if (pins.rresp != 0) check.fail(cycle, format("BAR0: RRESP %u at %04x", pins.rresp, side_op_.address));
      side_data_.push_back(pins.rdata);
      ++side_r_got_;
      if (pins.rlast != (side_r_got_ == side_op_.beats)) check.fail(cycle, "BAR0: RLAST misplaced");
      if (side_r_got_ == side_op_.beats) {
        side_active_ = false;
        if (side_op_.done) side_op_.done(cycle, side_data_);
      }
    }
  }
  if (!busy_) {
    if (pins.bvalid || (pins.rvalid && !side_was_active)) check.fail(cycle, "BAR0: response without a request");
    return;
  }
  if (op_.write) {
    if (pins.awvalid && pins.awready) aw_done_ = true;
    if (pins.wvalid && pins.wready) {
      if (on_w) {
        const uint32_t value = uint32_t((op_.strobe[w_sent_] & 0xF0) ? op_.data[w_sent_] >> 32 : op_.data[w_sent_]);
        on_w(cycle, uint16_t(op_.address + 8 * w_sent_), value);
      }
      ++w_sent_;
      op_.w_cycle = cycle;
    }
    if (pins.bvalid && pins.bready) {
      if (w_sent_ < op_.beats || !aw_done_) check.fail(cycle, "BAR0: B before the write was complete");
      if (pins.bid != id_) check.fail(cycle, format("BAR0: BID %02x, expected %02x", pins.bid, id_));
      if (pins.bresp != 0) check.fail(cycle, format("BAR0: BRESP %u at %04x", pins.bresp, op_.address));
      busy_ = false;
      if (op_.done) op_.done(cycle, {});
    }
  } else {
    if (pins.arvalid && pins.arready) aw_done_ = true;
    if (pins.rvalid && pins.rready) {
      if (!aw_done_) check.fail(cycle, "BAR0: R before AR");
      if (pins.rid != id_) check.fail(cycle, format("BAR0: RID %02x, expected %02x", pins.rid, id_));
      if (pins.rresp != 0) check.fail(cycle, format("BAR0: RRESP %u at %04x", pins.rresp, op_.address));
      read_data_.push_back(pins.rdata);
      ++r_got_;
      if (pins.rlast != (r_got_ == op_.beats)) check.fail(cycle, "BAR0: RLAST misplaced");
      if (r_got_ == op_.beats) {
        busy_ = false;
        if (op_.done) op_.done(cycle, read_data_);
      }
    }
  }
}

void ApbMaster::drive(ApbPins& pins) {
  if (phase_ == 0 && !queue_.empty()) {
    op_ = queue_.front();
    queue_.pop_front();
    phase_ = 1;
  } else if (phase_ == 1) {
    phase_ = 2;
  }
  pins.psel = phase_ != 0;
  pins.penable = phase_ == 2;
  pins.paddr = op_.address;
  pins.pwrite = op_.write;
  pins.pwdata = op_.data;
  pins.pstrb = op_.write ? op_.strobe : 0;
  pins.pprot = 0;
}

void ApbMaster::sample(uint64_t cycle, const ApbPins& pins) {
  if (phase_ == 2 && pins.pready) {
    phase_ = 0;
    if (pins.pslverr) ++errors;
    if (op_.done) op_.done(cycle, pins.prdata, pins.pslverr);
  }
}

void MsixSink::sample(uint64_t cycle, const MsixPins& pins) {
  if (pins.valid && hold_.fresh() && (!pins.enable || pins.func_mask))
    Checker::get().fail(cycle, "MSI-X: message offered while the function is masked or MSI-X is off");
  hold_.sample(cycle, pins.valid, pins.ready, {pins.addr, pins.data});
  if (pins.valid && pins.ready) {
    messages.push_back({cycle, pins.addr, pins.data});
    if (on_message) on_message(messages.back());
  }
}

}  // namespace kh
