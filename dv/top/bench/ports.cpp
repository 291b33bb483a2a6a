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
}

void BarMaster::drive(BarPins& pins) {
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
