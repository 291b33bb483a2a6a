// Serial stand-in for kh_nvme, used to check the harness

#include "fake_nvme.h"

#include <algorithm>

namespace kh {

void FakeNvme::add_queue(uint16_t id, uint64_t sq_base, uint16_t sq_size, uint64_t cq_base, uint16_t cq_size,
                         uint16_t vector) {
  sqs_[id] = Sq{sq_base, sq_size, 0, 0, id};
  cqs_[id] = Cq{cq_base, cq_size, 0, 0, true, vector};
}

uint32_t FakeNvme::bar_value(uint16_t address) const {
  switch (address) {
    case 0x0000: return 0x1403FFFF;
    case 0x0004: return 0x00000020;
    case 0x0008: return 0x00010400;
    case 0x001C: {
      auto cc = regs_.find(0x0014);
      return cc != regs_.end() ? (cc->second & 1) : 0;
    }
    default: {
      auto it = regs_.find(address);
      return it == regs_.end() ? 0 : it->second;
    }
  }
}

void FakeNvme::bar_store(uint16_t address, uint32_t value) {
  if (address >= 0x1000 && address < 0x1000 + 8 * 129) {
    const uint16_t qid = uint16_t((address - 0x1000) / 8);
    // Refuse values not below the size, and heads outside the posted range
    if ((address & 4) == 0 && sqs_.count(qid) && value < sqs_[qid].size) sqs_[qid].tail = uint16_t(value);
    if ((address & 4) != 0 && cqs_.count(qid) && value < cqs_[qid].size) {
      Cq& cq = cqs_[qid];
      const uint16_t posted = uint16_t((cq.tail + cq.size - cq.head) % cq.size);
      const uint16_t step = uint16_t((value + cq.size - cq.head) % cq.size);
      if (step <= posted) cq.head = uint16_t(value);
    }
    return;
  }
  const uint32_t old_cc = bar_value(0x0014);
  regs_[address] = value;
  if (address == 0x0014 && (value & 1) && !(old_cc & 1)) {
    // Enable: the admin queue pair from AQA, ASQ and ACQ
    const uint32_t aqa = bar_value(0x0024);
    const uint64_t asq = bar_value(0x0028) | (uint64_t(bar_value(0x002C)) << 32);
    const uint64_t acq = bar_value(0x0030) | (uint64_t(bar_value(0x0034)) << 32);
    sqs_[0] = Sq{asq, uint16_t((aqa & 0xFFF) + 1), 0, 0, 0};
    cqs_[0] = Cq{acq, uint16_t(((aqa >> 16) & 0xFFF) + 1), 0, 0, true, 0};
  }
  if (address >= 0x2000 && address < 0x2000 + 16 * 129) {
    const uint16_t v = uint16_t((address - 0x2000) / 16);
    if ((address & 15) == 0) vectors_[v].first = (vectors_[v].first & ~0xFFFFFFFFull) | (value & ~3u);
    if ((address & 15) == 4) vectors_[v].first = (vectors_[v].first & 0xFFFFFFFFull) | (uint64_t(value) << 32);
    if ((address & 15) == 8) vectors_[v].second = value;
  }
}

// Admin commands handled in place of the firmware
void FakeNvme::admin(const Command& c, const uint8_t* raw) {
  auto dword = [raw](unsigned n) {
    return uint32_t(raw[4 * n]) | (uint32_t(raw[4 * n + 1]) << 8) | (uint32_t(raw[4 * n + 2]) << 16) |
           (uint32_t(raw[4 * n + 3]) << 24);
  };
  const uint32_t cdw10 = dword(10);
  const uint32_t cdw11 = dword(11);
  const uint16_t qid = uint16_t(cdw10);
  const uint16_t size = uint16_t((cdw10 >> 16) + 1);
  switch (c.opcode) {
    case 0x05:
      cqs_[qid] = Cq{c.dptr1, size, 0, 0, true, uint16_t(cdw11 >> 16)};
      break;
    case 0x01:
      sqs_[qid] = Sq{c.dptr1, size, 0, 0, uint16_t(cdw11 >> 16)};
      break;
    case 0x00:
      sqs_.erase(qid);
      break;
    case 0x04:
      cqs_.erase(qid);
      break;
    case 0x06: {
      std::vector<uint8_t> data(4096);
      for (unsigned i = 0; i < 4096; ++i) data[i] = uint8_t(i * 7 + 13 * (cdw10 & 0xFF) + c.nsid);
      if (identify_data) *identify_data = data;
      write_stream({{c.dptr1, 4096, false}}, 0, data, [this, c] { complete(0, c.cid, st::Success, false); });
      return;
    }
    case 0x09:
      if ((cdw10 & 0xFF) == 0x07) {
        completion_dw0_ = (127u << 16) | 127u;
      } else if ((cdw10 & 0xFF) > 0x09) {
        complete(0, c.cid, st::InvalidField, false);
        return;
      }
      break;
    case 0x08:
      completion_dw0_ = 1;
      break;
    case 0x0C:
      busy_ = false;  // held
      return;
    default:
      complete(0, c.cid, st::InvalidOpcode, false);
      return;
  }
  complete(0, c.cid, st::Success, false);
}

void FakeNvme::low(Pins& p) {
  pins_ = &p;
  const bool run = p.ctrl.rst_n;

  // BAR0: one write at a time
  p.bar.awready = run && !bar_aw_ && !bar_b_;
  p.bar.wready = run && bar_aw_;
  p.bar.bvalid = bar_b_;
  p.bar.bid = bar_bid_;
  p.bar.bresp = 0;
  p.bar.arready = run && !bar_r_;
  p.bar.rvalid = bar_r_;
  p.bar.rid = bar_rid_;
  p.bar.rdata = bar_rdata_;
  p.bar.rresp = 0;
  p.bar.rlast = true;

  // Host master: the operation at the front
  p.host.arvalid = p.host.awvalid = p.host.wvalid = false;
  p.host.bready = p.host.rready = run;
  p.host.arsize = p.host.awsize = 5;
  p.host.arburst = p.host.awburst = 1;
  p.host.arcache = p.host.awcache = p.host.arprot = p.host.awprot = 0;
  if (run && !host_ops_.empty()) {
    const HostOp& op = host_ops_.front();
    if (op.write) {
      p.host.awvalid = !op.address_done;
      p.host.awid = op.id;
      p.host.awaddr = op.address;
      p.host.awlen = uint8_t(op.beats - 1);
      p.host.wvalid = op.sent < op.beats;
      if (p.host.wvalid) {
        p.host.wstrb = 0;
        for (unsigned i = 0; i < 32; ++i) {
          set_beat_byte(p.host.wdata, i, op.data[32 * op.sent + i]);
          if (op.mask[32 * op.sent + i]) p.host.wstrb |= 1u << i;
        }
        p.host.wlast = op.sent + 1 == op.beats;
      }
    } else {
      p.host.arvalid = !op.address_done;
      p.host.arid = op.id;
      p.host.araddr = op.address;
      p.host.arlen = uint8_t(op.beats - 1);
    }
  }

  // Media request, two beats
  p.media.req_valid = run && !media_ops_.empty();
  if (p.media.req_valid) {
    std::array<uint32_t, 8> words;
    media_ops_.front().first.to_beats(words);
    for (int i = 0; i < 4; ++i) p.media.req_data[i] = words[4 * media_beat_ + i];
    p.media.req_last = media_beat_ == 1;
  }
  p.media.sts_ready = run;

  // Buffer slave
  p.buf.arready = p.buf.awready = run;
  p.buf.wready = run && !buf_writes_.empty();
  p.buf.rvalid = run && !buf_reads_.empty();
  if (p.buf.rvalid) {
    const BufBurst& r = buf_reads_.front();
    for (unsigned i = 0; i < 32; ++i) set_beat_byte(p.buf.rdata, i, buffer_[r.address + 32 * r.done + i]);
    p.buf.rid = r.id;
    p.buf.rlast = r.done + 1 == r.beats;
    p.buf.rresp = 0;
  }
  p.buf.bvalid = run && !buf_b_.empty();
  p.buf.bid = p.buf.bvalid ? buf_b_.front() : 0;
  p.buf.bresp = 0;

  // APB answers at once with zero, MSI-X from the queue
  p.apb.pready = run && p.apb.psel && p.apb.penable;
  p.apb.prdata = 0;
  p.apb.pslverr = false;
  p.apb.fw_irq = false;
  p.msix.valid = run && !msix_.empty();
  if (p.msix.valid) {
    p.msix.addr = msix_.front().first;
    p.msix.data = msix_.front().second;
  }
  p.ctrl.clk_en = busy_ ? 1 : 0;
  p.ctrl.flr_done = false;
  p.ctrl.quiesce_ack = false;
}

void FakeNvme::high() {
  Pins& p = *pins_;
  if (!p.ctrl.rst_n) return;

  // BAR0 doorbells
  if (p.bar.awvalid && p.bar.awready) {
    bar_aw_ = true;
    bar_address_ = p.bar.awaddr;
    bar_bid_ = p.bar.awid;
  }
  if (p.bar.wvalid && p.bar.wready) {
    const uint16_t base = uint16_t(bar_address_ & ~7);
    if (p.bar.wstrb & 0x0F) bar_store(base, uint32_t(p.bar.wdata));
    if (p.bar.wstrb & 0xF0) bar_store(uint16_t(base + 4), uint32_t(p.bar.wdata >> 32));
    if (p.bar.wlast) {
      bar_aw_ = false;
      bar_b_ = true;
    } else {
      bar_address_ = uint16_t(bar_address_ + 8);
    }
  }
  if (p.bar.bvalid && p.bar.bready) bar_b_ = false;
  if (p.bar.rvalid && p.bar.rready) bar_r_ = false;
  if (p.bar.arvalid && p.bar.arready) {
    const uint16_t base = uint16_t(p.bar.araddr & ~7);
    bar_rdata_ = bar_value(base) | (uint64_t(bar_value(uint16_t(base + 4))) << 32);
    bar_rid_ = p.bar.arid;
    bar_r_ = true;
  }

  // Host master
  if (!host_ops_.empty()) {
    HostOp& op = host_ops_.front();
    if ((op.write ? p.host.awvalid && p.host.awready : p.host.arvalid && p.host.arready)) op.address_done = true;
    if (op.write && p.host.wvalid && p.host.wready) ++op.sent;
    if (!op.write && p.host.rvalid && p.host.rready) {
      for (unsigned i = 0; i < 32; ++i) op.data.push_back(uint8_t(beat_byte(p.host.rdata, i)));
      if (++op.got == op.beats) {
        HostOp done = std::move(host_ops_.front());
        host_ops_.pop_front();
        if (done.done) done.done(done.data);
      }
    } else if (op.write && p.host.bvalid && p.host.bready) {
      HostOp done = std::move(host_ops_.front());
      host_ops_.pop_front();
      if (done.done) done.done({});
    }
  }

  // Media
  if (p.media.req_valid && p.media.req_ready) {
    if (++media_beat_ == 2) {
      media_beat_ = 0;
      media_wait_[media_ops_.front().first.tag] = media_ops_.front().second;
      media_ops_.pop_front();
    }
  }
  if (p.media.sts_valid && p.media.sts_ready) {
    const uint16_t tag = uint16_t(p.media.sts_data[0]);
    const uint8_t code = uint8_t(p.media.sts_data[1] >> 8);
    auto it = media_wait_.find(tag);
    if (it != media_wait_.end()) {
      auto done = it->second;
      media_wait_.erase(it);
      done(code);
    }
  }

  // Buffer slave
  if (p.buf.arvalid && p.buf.arready) buf_reads_.push_back({p.buf.arid, p.buf.araddr, p.buf.arlen + 1u, 0});
  if (p.buf.rvalid && p.buf.rready && ++buf_reads_.front().done == buf_reads_.front().beats) buf_reads_.pop_front();
  if (p.buf.awvalid && p.buf.awready) buf_writes_.push_back({p.buf.awid, p.buf.awaddr, p.buf.awlen + 1u, 0});
  if (p.buf.wvalid && p.buf.wready) {
    BufBurst& w = buf_writes_.front();
    for (unsigned i = 0; i < 32; ++i) buffer_[w.address + 32 * w.done + i] = uint8_t(beat_byte(p.buf.wdata, i));
    if (++w.done == w.beats) {
      buf_b_.push_back(w.id);
      buf_writes_.pop_front();
    }
  }
  if (p.buf.bvalid && p.buf.bready) buf_b_.pop_front();
  if (p.msix.valid && p.msix.ready) msix_.pop_front();

  if (pending_completion_) {
    auto retry = std::move(pending_completion_);
    pending_completion_ = nullptr;
    retry();
  }
  if (!busy_) next_command();
}

void FakeNvme::host_read(uint8_t id, uint64_t address, unsigned bytes,
                         std::function<void(const std::vector<uint8_t>&)> done) {
  HostOp op;
  op.write = false;
  op.id = id;
  op.address = address;
  op.beats = unsigned(((address & 31) + bytes + 31) / 32);
  const unsigned skip = address & 31;
  op.done = [done, skip, bytes](const std::vector<uint8_t>& data) {
    done(std::vector<uint8_t>(data.begin() + skip, data.begin() + skip + bytes));
  };
  host_ops_.push_back(op);
}

void FakeNvme::next_command() {
  for (auto& entry : sqs_) {
    Sq& q = entry.second;
    if (q.head == q.tail) continue;
    busy_ = true;
    const uint16_t sqid = entry.first;
    const uint16_t slot = q.head;
    host_read(0x40, q.base + 64ull * slot, 64, [this, sqid, slot](const std::vector<uint8_t>& raw) {
      Sq& sq = sqs_[sqid];
      sq.head = uint16_t((sq.head + 1) % sq.size);
      if (sqid == 0) {
        admin(Command::from_sqe(raw.data()), raw.data());
      } else {
        run(sqid, slot, Command::from_sqe(raw.data()));
      }
    });
    return;
  }
}

void FakeNvme::read_stream(const std::vector<Segment>& segments, std::function<void(std::vector<uint8_t>)> done) {
  auto stream = std::make_shared<std::vector<uint8_t>>();
  auto pieces = std::make_shared<std::deque<Segment>>();
  for (const Segment& s : segments) {
    uint64_t at = s.address;
    uint32_t left = s.length;
    while (left) {
      const uint32_t room = 512 - uint32_t(at & 511);
      const uint32_t piece = std::min(left, room);
      pieces->push_back({at, piece, false});
      at += piece;
      left -= piece;
    }
  }
  auto step = std::make_shared<std::function<void()>>();
  *step = [this, stream, pieces, step, done] {
    if (pieces->empty()) {
      done(*stream);
      return;
    }
    const Segment s = pieces->front();
    pieces->pop_front();
    host_read(0x00, s.address, s.length, [stream, step](const std::vector<uint8_t>& bytes) {
      stream->insert(stream->end(), bytes.begin(), bytes.end());
      (*step)();
    });
  };
  (*step)();
}

void FakeNvme::write_stream(const std::vector<Segment>& segments, uint64_t from, const std::vector<uint8_t>& bytes,
                            std::function<void()> done) {
  uint64_t position = 0;
  uint8_t id = 0;
  for (const Segment& s : segments) {
    const uint64_t begin = std::max(position, from);
    const uint64_t end = std::min(position + s.length, from + bytes.size());
    if (begin < end && !s.bucket) {
      uint64_t at = s.address + (begin - position);
      uint64_t left = end - begin;
      uint64_t offset = begin - from;
      while (left) {
        const uint64_t piece = std::min<uint64_t>(left, 512 - (at & 511));
        HostOp op;
        op.write = true;
        op.id = uint8_t(id++ & 0x3F);
        op.address = at;
        op.beats = unsigned(((at & 31) + piece + 31) / 32);
        op.data.assign(32 * op.beats, 0);
        op.mask.assign(32 * op.beats, false);
        for (uint64_t i = 0; i < piece; ++i) {
          op.data[(at & 31) + i] = bytes[offset + i];
          op.mask[(at & 31) + i] = true;
        }
        host_ops_.push_back(op);
        at += piece;
        offset += piece;
        left -= piece;
      }
    }
    position += s.length;
  }
  // The last B of the stream ends it
  if (host_ops_.empty() || !host_ops_.back().write || host_ops_.back().done) {
    done();
    return;
  }
  host_ops_.back().done = [done](const std::vector<uint8_t>&) { done(); };
}

void FakeNvme::media(const MediaRequest& r, std::function<void(uint8_t)> done) {
  media_ops_.push_back({r, std::move(done)});
}

void FakeNvme::complete(uint16_t sqid, uint16_t cid, Status status, bool dnr) {
  Cq& cq = cqs_[sqs_.count(sqid) ? sqs_[sqid].cqid : sqid];
  if (uint16_t((cq.tail + 1) % cq.size) == cq.head) {
    // Full: try again on a later edge
    pending_completion_ = [this, sqid, cid, status, dnr] { complete(sqid, cid, status, dnr); };
    return;
  }
  Completion c;
  c.dw0 = completion_dw0_;
  completion_dw0_ = 0;
  c.sqhd = sqs_.count(sqid) ? sqs_[sqid].head : 0;
  c.sqid = sqid;
  c.cid = cid;
  c.phase = cq.phase;
  c.status = status;
  c.dnr = dnr;
  uint8_t entry[16];
  c.encode(entry);
  const uint64_t address = cq.base + 16ull * cq.tail;
  HostOp op;
  op.write = true;
  op.id = uint8_t(0x80 | ((sqs_.count(sqid) ? sqs_[sqid].cqid : sqid) & 0x7F));
  op.address = address & ~uint64_t(31);
  op.beats = 1;
  op.data.assign(32, 0);
  op.mask.assign(32, false);
  for (int i = 0; i < 16; ++i) {
    op.data[(address & 16) + i] = entry[i];
    op.mask[(address & 16) + i] = true;
  }
  cq.tail = uint16_t((cq.tail + 1) % cq.size);
  if (cq.tail == 0) cq.phase = !cq.phase;
  const uint16_t vector = cq.vector;
  op.done = [this, vector](const std::vector<uint8_t>&) {
    msix_.push_back(vectors_[vector]);
    busy_ = false;
  };
  host_ops_.push_back(op);
}

void FakeNvme::run(uint16_t sqid, uint16_t slot, const Command& c) {
  (void)slot;
  const Status entry = model->check_entry(c, false);
  if (!entry.ok()) {
    complete(sqid, c.cid, entry, true);
    return;
  }
  const uint8_t ns = uint8_t(c.nsid - 1);
  const NsFormat& f = model->config().ns[ns];
  MediaRequest base;
  base.opcode = c.opcode;
  base.tag = next_tag_ = uint16_t(10 + (next_tag_ + 1) % 500);
  base.ns = ns;
  base.fua = c.fua;
  if (c.opcode == OpFlush || c.opcode == OpWriteZeroes) {
    base.last = true;
    if (c.opcode == OpWriteZeroes) {
      base.lba = c.slba;
      base.nblocks = c.blocks();
      base.dealloc = c.deac;
    }
    media(base, [this, sqid, c](uint8_t code) { complete(sqid, c.cid, media_status(code), false); });
    return;
  }

  // Pointers: list reads go over the bus, their values come from the model's view
  const uint64_t length = model->stream_bytes(c);
  const Walk walk = c.psdt == 0 ? walk_prp(*host, c.dptr1, c.dptr2, length)
                                : walk_sgl(*host, c.dptr1, c.dptr2, length, c.opcode == OpRead);
  for (const auto& r : walk.list_reads) host_read(0x80, r.first, r.second, [](const std::vector<uint8_t>&) {});
  if (!walk.status.ok()) {
    complete(sqid, c.cid, walk.status, false);
    return;
  }
  const uint32_t per_chunk = 4096 / f.lba_bytes;
  const uint32_t chunks = c.opcode == OpDsm ? 1 : (c.blocks() + per_chunk - 1) / per_chunk;

  if (c.opcode == OpRead) {
    auto chunk = std::make_shared<std::function<void(uint32_t)>>();
    *chunk = [this, sqid, c, walk, base, per_chunk, chunks, chunk, f](uint32_t k) {
      if (k == chunks) {
        complete(sqid, c.cid, st::Success, false);
        return;
      }
      MediaRequest r = base;
      r.chunk = uint16_t(k);
      r.slot = next_slot_++ & 0x7F;
      r.lba = c.slba + uint64_t(k) * per_chunk;
      r.nblocks = std::min(per_chunk, c.blocks() - k * per_chunk);
      r.last = k + 1 == chunks;
      media(r, [this, sqid, c, walk, r, k, chunk, f](uint8_t code) {
        if (code) {
          complete(sqid, c.cid, media_status(code), false);
          return;
        }
        const auto begin = buffer_.begin() + (size_t(r.slot) << 12);
        std::vector<uint8_t> bytes(begin, begin + size_t(r.nblocks) * f.lba_bytes);
        if (corrupt_read) bytes[0] ^= 1;
        write_stream(walk.segments, uint64_t(k) * 4096, bytes, [chunk, k] { (*chunk)(k + 1); });
      });
    };
    (*chunk)(0);
    return;
  }

  // Write and DSM: gather the host stream, then one request per chunk
  read_stream(walk.segments, [this, sqid, c, base, per_chunk, chunks, f](std::vector<uint8_t> stream) {
    auto chunk = std::make_shared<std::function<void(uint32_t)>>();
    *chunk = [this, sqid, c, base, per_chunk, chunks, chunk, stream, f](uint32_t k) {
      if (k == chunks) {
        complete(sqid, c.cid, st::Success, false);
        return;
      }
      MediaRequest r = base;
      r.chunk = uint16_t(k);
      r.slot = next_slot_++ & 0x7F;
      r.last = k + 1 == chunks;
      size_t bytes = stream.size();
      if (c.opcode == OpWrite) {
        r.lba = c.slba + uint64_t(k) * per_chunk;
        r.nblocks = std::min(per_chunk, c.blocks() - k * per_chunk);
        bytes = size_t(r.nblocks) * f.lba_bytes;
      }
      std::copy(stream.begin() + size_t(k) * 4096, stream.begin() + size_t(k) * 4096 + bytes,
                buffer_.begin() + (size_t(r.slot) << 12));
      media(r, [this, sqid, c, chunk, k](uint8_t code) {
        if (code) {
          complete(sqid, c.cid, media_status(code), false);
          return;
        }
        (*chunk)(k + 1);
      });
    };
    (*chunk)(0);
  });
}

}  // namespace kh
