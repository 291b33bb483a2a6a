// NVMe host driver and the end-to-end checks

#include "driver.h"

#include <algorithm>
#include <cstring>

namespace kh {

namespace {
// Host memory with every fault ignored, for the list entries a whole walk needs
class NoFaultView : public HostView {
 public:
  explicit NoFaultView(const HostView& host) : host_(host) {}
  void read(uint64_t address, size_t length, uint8_t* out) const override { host_.read(address, length, out); }
  bool faulted(uint64_t, size_t, bool) const override { return false; }

 private:
  const HostView& host_;
};

bool contains(const std::vector<std::pair<uint64_t, uint64_t>>& ranges, uint64_t address, uint64_t length) {
  for (const auto& r : ranges) {
    if (address >= r.first && address + length <= r.first + r.second) return true;
  }
  return false;
}
}  // namespace

// Memory
uint64_t Driver::alloc_queue_memory(uint32_t bytes) {
  const uint64_t base = next_queue_memory_;
  next_queue_memory_ += (uint64_t(bytes) + 0xFFF) & ~uint64_t(0xFFF);
  next_queue_memory_ += 0x1000;  // guard page between rings
  return base;
}

uint64_t Driver::alloc_page() {
  if (!free_pages_.empty() && rng_.chance(0.9)) {
    const size_t pick = rng_.below(uint32_t(free_pages_.size()));
    const uint64_t page = free_pages_[pick];
    free_pages_[pick] = free_pages_.back();
    free_pages_.pop_back();
    return page;
  }
  // Leave random holes so that consecutive pages are rarely adjacent
  next_page_ += 0x1000ull * (1 + rng_.below(3));
  return next_page_;
}

std::vector<uint64_t> Driver::alloc_contiguous(unsigned pages) {
  next_page_ += 0x2000;
  std::vector<uint64_t> out;
  for (unsigned i = 0; i < pages; ++i) {
    out.push_back(next_page_);
    next_page_ += 0x1000;
  }
  return out;
}

void Driver::define_queue(uint16_t id, uint16_t sq_size, uint16_t cq_size, uint16_t cqid, uint16_t vector) {
  QueueState& q = queues_[id];
  q.id = id;
  q.live = true;
  q.sq_size = sq_size;
  q.cq_size = cq_size;
  q.cqid = cqid;
  q.vector = vector;
  if (sq_size) {
    q.sq_base = alloc_queue_memory(64u * sq_size);
    q.slot_cid.assign(sq_size, -1);
    q.fetched.assign(sq_size, 0);
  }
  if (cq_size) {
    q.cq_base = alloc_queue_memory(16u * cq_size);
    std::vector<uint8_t> zero(16u * cq_size, 0);
    host_.write_bytes(q.cq_base, zero.data(), zero.size());
    q.posted.assign(cq_size, 0);
  }
  q.sq_tail = q.sq_db_tail = q.sq_head = 0;
  q.cq_head = q.cq_db_head = 0;
  q.cq_phase = true;
  q.write_slot = 0;
  q.write_phase = true;
}

bool Driver::sq_full(uint16_t sqid) const {
  const QueueState& q = queues_.at(sqid);
  return uint16_t((q.sq_tail + 1) % q.sq_size) == q.sq_head;
}

unsigned Driver::sq_free(uint16_t sqid) const {
  const QueueState& q = queues_.at(sqid);
  return (q.sq_head + q.sq_size - q.sq_tail - 1) % q.sq_size;
}

size_t Driver::outstanding(uint16_t sqid) const {
  size_t n = 0;
  for (const auto& entry : pending_) n += entry.first.sqid == sqid;
  for (const auto& entry : conflicts_) n += entry.first.sqid == sqid ? entry.second.size() : 0;
  return n;
}

size_t Driver::fetched_outstanding() const {
  size_t n = 0;
  for (const auto& entry : pending_) n += entry.second.fetched && !(entry.second.admin && entry.second.command.opcode == AdmAer);
  return n;
}

size_t Driver::fetched_outstanding(uint16_t sqid) const {
  size_t n = 0;
  for (const auto& entry : pending_) n += entry.first.sqid == sqid && entry.second.fetched;
  return n;
}

size_t Driver::tagged_outstanding() const {
  size_t n = 0;
  for (const auto& entry : pending_) n += !entry.second.admin && entry.second.tag >= 0;
  return n;
}

bool Driver::lba_free(uint8_t ns, uint64_t lba, uint32_t blocks) const {
  for (const auto& entry : pending_) {
    const Command& c = entry.second.command;
    if (entry.second.admin) continue;
    if (c.opcode != OpRead && c.opcode != OpWrite && c.opcode != OpWriteZeroes) continue;
    if (uint8_t(c.nsid - 1) != ns) continue;
    if (lba < c.slba + c.blocks() && c.slba < lba + blocks) return false;
  }
  return true;
}

// Data pointers
void Driver::build_pointer(Pending& p, uint64_t length, PtrMode mode, bool is_read) {
  Command& c = p.command;
  std::vector<Segment> pieces;

  if (mode == PtrMode::Prp || mode == PtrMode::PrpOffset || mode == PtrMode::PrpChain) {
    c.psdt = 0;
    const uint32_t offset = mode == PtrMode::Prp ? 0 : 4 * rng_.range(1, 1023);
    const uint64_t first_page = alloc_page();
    p.pages.push_back(first_page);
    c.dptr1 = first_page + offset;
    const uint64_t first = std::min<uint64_t>(length, 4096 - offset);
    pieces.push_back({c.dptr1, uint32_t(first), false});
    uint64_t left = length - first;
    std::vector<uint64_t> data_pages;
    while (left) {
      const uint64_t page = alloc_page();
      p.pages.push_back(page);
      data_pages.push_back(page);
      const uint32_t piece = uint32_t(std::min<uint64_t>(left, 4096));
      pieces.push_back({page, piece, false});
      left -= piece;
    }
    c.dptr2 = 0;
    if (data_pages.size() == 1) {
      c.dptr2 = data_pages[0];
    } else if (data_pages.size() > 1) {
      // List placement: a chained list starts near the end of its page
      const size_t n = data_pages.size();
      uint32_t list_offset = 0;
      if (mode == PtrMode::PrpChain) {
        const uint32_t room = rng_.range(2, uint32_t(std::min<size_t>(n > 2 ? n - 1 : 2, 6)));
        list_offset = 4096 - 8 * room;
      } else if (mode == PtrMode::PrpOffset) {
        list_offset = 8 * rng_.below(uint32_t(512 - std::min<size_t>(n, 511)));
      }
      uint64_t list_page = alloc_page();
      p.pages.push_back(list_page);
      uint64_t cursor = list_page + list_offset;
      c.dptr2 = cursor;
      size_t index = 0;
      while (index < n) {
        const size_t room = (4096 - (cursor & 0xFFF)) / 8;
        const size_t left_entries = n - index;
        if (left_entries > room) {
          for (size_t i = 0; i + 1 < room; ++i) host_.write_u64(cursor + 8 * i, data_pages[index++]);
          const uint64_t next = alloc_page();
          p.pages.push_back(next);
          host_.write_u64(cursor + 8 * (room - 1), next);
          cursor = next;
        } else {
          for (size_t i = 0; i < left_entries; ++i) host_.write_u64(cursor + 8 * i, data_pages[index++]);
        }
      }
    }
  } else {
    // SGL: data blocks in contiguous runs, some bit buckets for reads
    c.psdt = 1;
    uint64_t left = length;
    const unsigned count = std::min<unsigned>(rng_.range(1, 6), unsigned(length / 4));
    for (unsigned i = 0; i < count && left; ++i) {
      uint64_t piece = i + 1 == count ? left : 4 * rng_.range(1, uint32_t(std::max<uint64_t>(1, left / 4 / (count - i))));
      piece = std::min(piece, left);
      const bool bucket = mode == PtrMode::SglBucket && is_read && rng_.chance(0.3);
      uint64_t address = 0;
      if (!bucket) {
        const uint32_t offset = 4 * rng_.below(1024);
        const auto run = alloc_contiguous(unsigned((offset + piece + 4095) / 4096));
        for (uint64_t page : run) p.pages.push_back(page);
        address = run[0] + offset;
      }
      pieces.push_back({address, uint32_t(piece), bucket});
      left -= piece;
    }
    auto descriptor = [](const Segment& s) {
      const uint8_t type = s.bucket ? 1 : 0;
      return std::make_pair(s.address, uint64_t(s.length) | (uint64_t(type << 4) << 56));
    };
    if (pieces.size() == 1 && !pieces[0].bucket && rng_.chance(0.5)) {
      const auto d = descriptor(pieces[0]);
      c.dptr1 = d.first;
      c.dptr2 = d.second;
    } else {
      // One segment, or two chained, each in its own page
      const bool chain = pieces.size() > 2 && rng_.chance(0.5);
      const size_t split = chain ? pieces.size() / 2 : pieces.size();
      const uint64_t seg1 = alloc_page();
      p.pages.push_back(seg1);
      const uint64_t seg1_at = seg1 + 16 * rng_.below(64);
      size_t k = 0;
      for (; k < split; ++k) {
        const auto d = descriptor(pieces[k]);
        host_.write_u64(seg1_at + 16 * k, d.first);
        host_.write_u64(seg1_at + 16 * k + 8, d.second);
      }
      uint32_t seg1_len = uint32_t(16 * split);
      if (chain) {
        const uint64_t seg2 = alloc_page();
        p.pages.push_back(seg2);
        const uint32_t rest = uint32_t(pieces.size() - split);
        host_.write_u64(seg1_at + 16 * k, seg2);
        host_.write_u64(seg1_at + 16 * k + 8, uint64_t(16 * rest) | (uint64_t(0x30) << 56));
        seg1_len += 16;
        for (size_t j = 0; j < rest; ++j) {
          const auto d = descriptor(pieces[split + j]);
          host_.write_u64(seg2 + 16 * j, d.first);
          host_.write_u64(seg2 + 16 * j + 8, d.second);
        }
      }
      c.dptr1 = seg1_at;
      c.dptr2 = uint64_t(seg1_len) | (uint64_t(chain ? 0x20 : 0x30) << 56);
    }
  }
  if (is_read) {
    for (const Segment& s : pieces) {
      if (!s.bucket) p.owned.push_back({s.address, s.length});
    }
  }
}

void Driver::fill_write_stream(Pending& p, bool bad_guard_block, uint32_t bad_block) {
  const Command& c = p.command;
  const NsFormat& f = model_.config().ns[(c.nsid - 1) & 7];
  const uint64_t length = model_.stream_bytes(c);
  std::vector<uint8_t> stream(length);
  for (auto& b : stream) b = uint8_t(rng_.next());
  if (c.opcode == OpWrite && f.meta_bytes == 8 && !(c.prinfo & Pract)) {
    const uint32_t unit = f.lba_bytes + 8;
    for (uint32_t i = 0; i < c.blocks(); ++i) {
      uint8_t* block = stream.data() + size_t(i) * unit;
      if (f.has_pi()) {
        auto pi = Model::make_pi(block, f.lba_bytes, c.apptag, Model::block_reftag(f, c.ilbrt, i));
        if (bad_guard_block && i == bad_block) pi[1] ^= 0x01;
        std::memcpy(block + f.lba_bytes, pi.data(), 8);
      }
    }
  }
  if (c.opcode == OpDsm) {
    for (uint32_t r = 0; r <= c.dsm_nr; ++r) {
      uint8_t* range = stream.data() + 16 * r;
      std::memset(range, 0, 4);
      const uint32_t blocks = rng_.range(1, 256);
      const uint64_t lba = rng_.below(1u << 20);
      std::memcpy(range + 4, &blocks, 4);
      std::memcpy(range + 8, &lba, 8);
    }
  }

  // Scatter into the pointer's segments
  const Walk walk = c.psdt == 0 ? walk_prp(host_, c.dptr1, c.dptr2, length)
                                : walk_sgl(host_, c.dptr1, c.dptr2, length, false);
  size_t at = 0;
  for (const Segment& s : walk.segments) {
    if (!s.bucket) host_.write_bytes(s.address, stream.data() + at, s.length);
    at += s.length;
  }
}

// Submission
bool Driver::submit(uint16_t sqid, Pending p, bool ring) {
  QueueState& q = queues_.at(sqid);
  if (sq_full(sqid)) return false;
  if (!p.cid_conflict) {
    while (pending_.count({sqid, p.command.cid}) || conflicts_.count({sqid, p.command.cid}))
      p.command.cid = next_cid();
  }
  p.sqid = sqid;
  p.slot = q.sq_tail;
  p.serial = q.sq_submitted++;
  p.submit_cycle = now_;
  p.uid = next_uid_++;
  if (!p.admin) {
    if (p.command.psdt == 0 && p.command.opcode != OpFlush && p.command.opcode != OpWriteZeroes)
      p.list_needed = walk_prp(NoFaultView(host_), p.command.dptr1, p.command.dptr2, model_.stream_bytes(p.command),
                               false)
                          .list_reads;
    p.expect = model_.predict(p.command, p.cid_conflict, host_, backend_);
    if (!p.expect.status.ok()) ++stats.errors_expected;
  }
  uint8_t sqe[64];
  p.command.to_sqe(sqe);
  if (p.admin) {
    // Admin commands carry their own dwords
    std::memcpy(sqe, p.sqe.data(), 64);
    sqe[2] = uint8_t(p.command.cid);
    sqe[3] = uint8_t(p.command.cid >> 8);
  }
  host_.write_bytes(q.sq_base + 64ull * q.sq_tail, sqe, 64);
  q.slot_cid[q.sq_tail] = p.command.cid;
  q.fetched[q.sq_tail] = 0;
  q.sq_tail = uint16_t((q.sq_tail + 1) % q.sq_size);
  if (p.cid_conflict) {
    conflicts_[{sqid, p.command.cid}].push_back(std::move(p));
  } else {
    pending_[{sqid, p.command.cid}] = std::move(p);
  }
  ++stats.submitted;
  if (ring) ring_sq(sqid);
  return true;
}

void Driver::ring_sq(uint16_t sqid) {
  QueueState& q = queues_.at(sqid);
  if (q.sq_db_tail == q.sq_tail) return;
  q.sq_db_tail = q.sq_tail;
  q.sq_rung = q.sq_submitted;
  bar_.write32(sq_doorbell(sqid), q.sq_tail);
}

Pending* Driver::owner_of(uint64_t address, uint64_t length, Key* key) {
  for (auto& entry : pending_) {
    for (const auto& r : entry.second.owned) {
      if (address < r.first + r.second && r.first < address + length) {
        if (key) *key = entry.first;
        return &entry.second;
      }
    }
  }
  return nullptr;
}

// Completion polling
void Driver::step(uint64_t cycle) {
  now_ = cycle;
  for (auto& entry : queues_) {
    QueueState& q = entry.second;
    if (!q.live || q.cq_size == 0) continue;
    for (int n = 0; n < 8; ++n) {
      uint8_t raw[16];
      host_.read(q.cq_base + 16ull * q.cq_head, 16, raw);
      if (bool(raw[14] & 1) != q.cq_phase) break;
      consume(cycle, q);
    }
  }
  // Release a short batch once the queue has gone quiet
  for (auto& entry : unrung_) {
    if (entry.second && cycle - last_consume_[entry.first] > cq_doorbell_delay + 256) {
      entry.second = 0;
      cq_doorbells_.push_back({cycle, {entry.first, queues_[entry.first].cq_head}});
    }
  }
  for (auto it = cq_doorbells_.begin(); !hold_cq_doorbells && it != cq_doorbells_.end() && it->first <= cycle;) {
    const auto item = it->second;
    if (held_cqs.count(item.first)) {
      ++it;
      continue;
    }
    it = cq_doorbells_.erase(it);
    bar_.write32(cq_doorbell(item.first), item.second);
  }
}

void Driver::release_cq_doorbells() {
  hold_cq_doorbells = false;
  std::map<uint16_t, uint16_t> head;
  for (const auto& item : cq_doorbells_) head[item.second.first] = item.second.second;
  for (auto& entry : unrung_) {
    if (entry.second) head[entry.first] = queues_[entry.first].cq_head;
    entry.second = 0;
  }
  cq_doorbells_.clear();
  for (const auto& entry : head) bar_.write32(cq_doorbell(entry.first), entry.second);
}

void Driver::consume(uint64_t cycle, QueueState& q) {
  Checker& check = Checker::get();
  uint8_t raw[16];
  host_.read(q.cq_base + 16ull * q.cq_head, 16, raw);
  const Completion c = Completion::decode(raw);
  ++stats.cq_entries;
  q.cq_head = uint16_t((q.cq_head + 1) % q.cq_size);
  if (q.cq_head == 0) q.cq_phase = !q.cq_phase;

  // Ring the head doorbell after the configured delay, in batches
  last_consume_[q.id] = cycle;
  if (++unrung_[q.id] >= cq_doorbell_batch) {
    unrung_[q.id] = 0;
    cq_doorbells_.push_back({cycle + cq_doorbell_delay, {q.id, q.cq_head}});
  }

  auto sq = queues_.find(c.sqid);
  if (sq == queues_.end() || !sq->second.live || sq->second.cqid != q.id) {
    check.fail(cycle, format("CQ %u: entry names SQ %u, which does not post here (CID %u)", q.id, c.sqid, c.cid));
    return;
  }
  // A command sent with a CID in flight on purpose matches by its status
  const Key key{c.sqid, c.cid};
  auto it = pending_.find(key);
  auto conflict = conflicts_.find(key);
  const bool take_conflict = conflict != conflicts_.end() &&
                             (it == pending_.end() || c.status == conflict->second.front().expect.status ||
                              c.status != it->second.expect.status);
  if (it == pending_.end() && !take_conflict) {
    check.fail(cycle, format("CQ %u: completion for SQ %u CID %u, which is not outstanding (duplicate or unknown)",
                             q.id, c.sqid, c.cid));
    return;
  }
  Pending& matched = take_conflict ? conflict->second.front() : it->second;
  check_completion(cycle, c, matched);

  // Free SQ slots up to SQHD; each must have been fetched. An older SQHD never moves the head back.
  QueueState& s = sq->second;
  const uint16_t ahead = uint16_t((c.sqhd + s.sq_size - s.sq_head) % s.sq_size);
  const uint16_t rung = uint16_t((s.sq_db_tail + s.sq_size - s.sq_head) % s.sq_size);
  if (ahead <= rung) {
    for (uint16_t slot = s.sq_head; slot != c.sqhd; slot = uint16_t((slot + 1) % s.sq_size)) {
      if (!s.fetched[slot])
        check.fail(cycle, format("SQ %u: SQHD %u passes slot %u, which was never fetched", s.id, c.sqhd, slot));
      s.slot_cid[slot] = -1;
    }
    s.sq_head = c.sqhd;
  }
  Pending done;
  if (take_conflict) {
    done = std::move(conflict->second.front());
    conflict->second.pop_front();
    if (conflict->second.empty()) conflicts_.erase(conflict);
  } else {
    done = std::move(it->second);
    pending_.erase(it);
  }
  if (done.tag >= 0) {
    auto owner = tags_.find(uint16_t(done.tag));
    if (owner != tags_.end() && owner->second.sqid == done.sqid && owner->second.cid == done.command.cid)
      tags_.erase(owner);
  }
  for (uint64_t page : done.pages) free_page(page);
  ++stats.completed;
  if (done.done) done.done(c);
  if (on_completion) on_completion(cycle, c);
}

void Driver::check_completion(uint64_t cycle, const Completion& c, Pending& p) {
  Checker& check = Checker::get();
  const QueueState& s = queues_.at(p.sqid);
  if (!p.fetched) check.fail(cycle, format("SQ %u CID %u: completed but never fetched", p.sqid, p.command.cid));

  // SQHD lies between the entry's own slot + 1 and the tail rung; once the tail has run a whole lap past the
  // entry, every value can be right
  const uint16_t low = uint16_t((p.slot + 1) % s.sq_size);
  const uint16_t d1 = uint16_t((c.sqhd + s.sq_size - low) % s.sq_size);
  const uint64_t span = s.sq_rung - (p.serial + 1);
  if (c.sqhd >= s.sq_size || (span < s.sq_size && d1 > span))
    check.fail(cycle, format("SQ %u CID %u: SQHD %u outside %u..%u", p.sqid, p.command.cid, c.sqhd, low,
                             s.sq_db_tail));
  if (p.admin || p.any_status) return;
  if (p.command.opcode == OpFlush && !p.expect.entry_failure) take_flush(cycle, c, p);

  // Status
  bool allowed = c.status == p.expect.status;
  for (const Status& other : p.also_allowed) allowed |= c.status == other;
  // A host SLVERR on a list read, data read or data write of the command gives Data Transfer Error, or the
  // error of another fault that came first, but never success
  if (p.fault_seen) {
    allowed |= c.status == st::DataTransferError;
    if (c.status.ok()) {
      check.fail(cycle, format("SQ %u CID %u opcode %02x: success although a host SLVERR hit the command", p.sqid,
                               p.command.cid, p.command.opcode));
      return;
    }
  }
  if (!allowed) {
    check.fail(cycle, format("SQ %u CID %u opcode %02x: status %s, expected %s", p.sqid, p.command.cid,
                             p.command.opcode, c.status.text().c_str(), p.expect.status.text().c_str()));
    return;
  }
  if (p.expect.entry_failure && c.status == p.expect.status && !c.dnr)
    check.fail(cycle, format("SQ %u CID %u: entry check failure without DNR", p.sqid, p.command.cid));
  if (c.status.ok() && c.dnr) check.fail(cycle, format("SQ %u CID %u: DNR on success", p.sqid, p.command.cid));

  // Check that a refused data pointer is not retried
  const bool pointer_error = c.status == st::PrpOffsetInvalid || c.status == st::SglSegmentInvalid ||
                             c.status == st::SglLengthInvalid || c.status == st::SglTypeInvalid;
  if (pointer_error && !c.dnr)
    check.fail(cycle, format("SQ %u CID %u: status %s without DNR", p.sqid, p.command.cid, c.status.text().c_str()));
  if (p.expect.entry_failure && p.tag >= 0)
    check.fail(cycle, format("SQ %u CID %u: media request for an entry that failed its checks", p.sqid,
                             p.command.cid));
  if (!c.status.ok() || !check_data) return;
  if (p.tag < 0)
    check.fail(cycle, format("SQ %u CID %u opcode %02x: completed with success but no media request was seen", p.sqid,
                             p.command.cid, p.command.opcode));

  // Data and media
  const Command& cmd = p.command;
  if (cmd.opcode == OpRead || cmd.opcode == OpWrite) {
    if (p.chunks_seen.size() != p.expect.media.size())
      check.fail(cycle, format("SQ %u CID %u: %zu media chunks, expected %zu", p.sqid, cmd.cid, p.chunks_seen.size(),
                               p.expect.media.size()));
  }
  if (cmd.opcode == OpRead) {
    unsigned wrong = 0;
    uint64_t first_wrong = 0;
    for (const auto& entry : p.expect.host_bytes) {
      uint8_t value;
      host_.read(entry.first, 1, &value);
      if (value != entry.second && wrong++ == 0) first_wrong = entry.first;
    }
    if (wrong)
      check.fail(cycle, format("SQ %u CID %u Read LBA %llu: %u host bytes wrong, first at %llx", p.sqid, cmd.cid,
                               (unsigned long long)cmd.slba, wrong, (unsigned long long)first_wrong));
  }
  if (cmd.opcode == OpWrite) {
    const uint8_t ns = uint8_t(cmd.nsid - 1);
    for (const auto& entry : p.expect.blocks) {
      if (backend_.block(ns, entry.first) != entry.second) {
        check.fail(cycle, format("SQ %u CID %u Write: media block %llu differs", p.sqid, cmd.cid,
                                 (unsigned long long)entry.first));
        break;
      }
    }
  }
}

void Driver::take_flush(uint64_t cycle, const Completion& c, Pending& p) {
  const uint8_t ns = uint8_t(p.command.nsid - 1);
  auto pick = flushes_.end();
  for (auto it = flushes_.begin(); it != flushes_.end(); ++it) {
    if (!it->done || it->ns != ns) continue;
    if (pick == flushes_.end()) pick = it;
    if (kh::media_status(it->code) == c.status) {
      pick = it;
      break;
    }
  }
  if (pick == flushes_.end()) {
    if (c.status.ok())
      Checker::get().fail(cycle, format("SQ %u CID %u Flush: completed with success but no Flush request of its "
                                        "namespace has returned its status", p.sqid, p.command.cid));
    return;
  }
  p.tag = pick->tag;
  p.chunks_seen.insert(0);
  if (pick->code) p.also_allowed.push_back(kh::media_status(pick->code));
  flushes_.erase(pick);
}

// Bus observers
void Driver::host_read(uint64_t cycle, uint8_t id, uint64_t address, unsigned beats, bool error) {
  Checker& check = Checker::get();
  const unsigned client = id >> 6;
  const uint64_t start = address;
  const uint64_t end = (address & ~uint64_t(31)) + 32ull * beats;
  if (client == 1) {
    // SQ fetch: every entry read must be submitted, rung and not yet fetched
    for (auto& entry : queues_) {
      QueueState& q = entry.second;
      if (!q.live || !q.sq_size || start < q.sq_base || start >= q.sq_base + 64ull * q.sq_size) continue;
      if ((start & 63) || (beats & 1)) check.fail(cycle, format("SQ %u fetch at %llx, %u beats, not whole entries", q.id,
                                                             (unsigned long long)start, beats));
      const uint16_t first = uint16_t((start - q.sq_base) / 64);
      if (first + beats / 2 > q.sq_size)
        check.fail(cycle, format("SQ %u: fetch of %u entries from slot %u wraps the queue", q.id, beats / 2, first));
      for (unsigned i = 0; i < beats / 2; ++i) {
        const uint16_t slot = uint16_t((first + i) % q.sq_size);
        const uint16_t rung = uint16_t((q.sq_db_tail + q.sq_size - q.sq_head) % q.sq_size);
        const uint16_t at = uint16_t((slot + q.sq_size - q.sq_head) % q.sq_size);
        if (q.slot_cid[slot] < 0 || at >= rung) {
          check.fail(cycle, format("SQ %u: fetch of slot %u, which holds no rung entry", q.id, slot));
          continue;
        }
        if (q.fetched[slot]) check.fail(cycle, format("SQ %u: slot %u fetched twice", q.id, slot));
        if (!error) q.fetched[slot] = 1;
        const Key key{q.id, uint16_t(q.slot_cid[slot])};
        auto it = pending_.find(key);
        if (it != pending_.end() && it->second.slot == slot && !error) it->second.fetched = true;
        auto conflict = conflicts_.find(key);
        if (conflict != conflicts_.end() && !error) {
          for (Pending& p : conflict->second) p.fetched |= p.slot == slot;
        }
      }
      return;
    }
    check.fail(cycle, format("fetch read at %llx is in no SQ", (unsigned long long)start));
    return;
  }
  if (client == 2) {
    // List reads stay inside what the command needs (no speculative prefetch)
    for (auto& entry : pending_) {
      Pending& p = entry.second;
      const auto& needed = p.command.psdt == 0 ? p.list_needed : p.expect.walk.list_reads;
      for (const auto& r : needed) {
        if (start >= r.first && start < r.first + r.second) {
          // The last entry needed in this list page bounds the read, to its 32-byte beat
          uint64_t needed_end = 0;
          for (const auto& other : needed) {
            if ((other.first >> 12) == (start >> 12)) needed_end = std::max(needed_end, other.first + other.second);
          }
          if (p.command.psdt == 0 && end > ((needed_end + 31) & ~uint64_t(31)))
            check.fail(cycle, format("SQ %u CID %u: PRP list read %llx..%llx runs past the entries needed", p.sqid,
                                     p.command.cid, (unsigned long long)start, (unsigned long long)end));
          if (error) p.fault_seen = true;
          return;
        }
      }
    }
    return;
  }
  if (client == 0) {
    Key key{};
    Pending* p = owner_of(start, 1, &key);
    if (!p) {
      // Write data is read from pages the command does not own for writing; find it by its segments
      for (auto& entry : pending_) {
        for (const Segment& s : entry.second.expect.walk.segments) {
          if (!s.bucket && start < s.address + s.length && s.address < end) p = &entry.second;
        }
        if (p) break;
      }
    }
    if (!p) {
      check.fail(cycle, format("data read %llx..%llx belongs to no outstanding command", (unsigned long long)start,
                               (unsigned long long)end));
      return;
    }
    if (p->expect.entry_failure)
      check.fail(cycle, format("SQ %u CID %u: data read for an entry that failed its checks", p->sqid, p->command.cid));
    if (error) p->fault_seen = true;
  }
}

uint64_t Driver::read_owner(uint8_t id, uint64_t address, unsigned beats) {
  const unsigned client = id >> 6;
  const uint64_t end = (address & ~uint64_t(31)) + 32ull * beats;
  if (client == 2) {
    for (auto& entry : pending_) {
      const Pending& p = entry.second;
      const auto& needed = p.command.psdt == 0 ? p.list_needed : p.expect.walk.list_reads;
      for (const auto& r : needed) {
        if (address >= r.first && address < r.first + r.second) return p.uid;
      }
    }
    return 0;
  }
  if (client != 0) return 0;
  Pending* p = owner_of(address, 1, nullptr);
  if (p) return p->uid;
  for (auto& entry : pending_) {
    for (const Segment& s : entry.second.expect.walk.segments) {
      if (!s.bucket && address < s.address + s.length && s.address < end) return entry.second.uid;
    }
  }
  return 0;
}

void Driver::read_issued(uint64_t cycle, uint8_t id, uint64_t address, unsigned beats) {
  // SQ fetches belong to no command
  if ((id >> 6) == 1) {
    reads_by_id_[id].push_back({0, {id, address, cycle, 0}});
    return;
  }
  const uint64_t uid = read_owner(id, address, beats);
  const OpenRead read{id, address, cycle, 0};
  reads_by_id_[id].push_back({uid, read});
  if (uid) {
    ++stats.reads_tied;
    open_reads_[uid].push_back(read);
  } else {
    ++stats.reads_untied;
  }
}

void Driver::read_finished(uint64_t cycle, uint8_t id) {
  auto queue = reads_by_id_.find(id);
  if (queue == reads_by_id_.end() || queue->second.empty()) return;
  const auto done = queue->second.front();
  queue->second.pop_front();
  if (!done.first) return;
  auto open = open_reads_.find(done.first);
  if (open == open_reads_.end()) return;
  auto& list = open->second;
  for (auto it = list.begin(); it != list.end(); ++it) {
    if (it->id == id && it->ar_cycle == done.second.ar_cycle && it->address == done.second.address) {
      list.erase(it);
      break;
    }
  }
  if (list.empty()) open_reads_.erase(open);
  // A read that ends in the cycle of a completion AW is still open for it
  if (ended_cycle_ != cycle) ended_now_.clear();
  ended_cycle_ = cycle;
  OpenRead ended = done.second;
  ended.end_cycle = cycle;
  ended_now_[done.first] = ended;
}

void Driver::forget_reads() {
  open_reads_.clear();
  reads_by_id_.clear();
  ended_now_.clear();
  open_at_aw_.clear();
}

void Driver::host_aw(uint64_t cycle, const WriteBurst& burst) {
  if (burst.id >> 7) {
    cq_bursts_[{cycle, burst.id}] = {uint16_t(burst.id & 0x7F), 0};
    // Note the reads still open, checked against the entries at WLAST
    std::map<uint64_t, OpenRead> open;
    for (const auto& entry : open_reads_) open[entry.first] = entry.second.front();
    if (ended_cycle_ == cycle) {
      for (const auto& entry : ended_now_) open.emplace(entry.first, entry.second);
    }
    if (!open.empty()) open_at_aw_[{cycle, burst.id}] = std::move(open);
    return;
  }
  Key key{};
  Pending* p = owner_of(burst.address, 1, &key);
  if (!p) {
    Checker::get().fail(cycle, format("data write AW %llx belongs to no outstanding Read",
                                      (unsigned long long)burst.address));
    return;
  }
  ++p->writes_open;
  data_bursts_[{cycle, burst.id}] = key;
}

void Driver::host_write(uint64_t cycle, const WriteBurst& burst) {
  Checker& check = Checker::get();
  const uint64_t base = burst.address & ~uint64_t(31);
  if ((burst.id >> 7) == 0) {
    auto it = data_bursts_.find({burst.aw_cycle, burst.id});
    if (it == data_bursts_.end()) return;
    auto p = pending_.find(it->second);
    if (p == pending_.end()) return;
    for (size_t i = 0; i < burst.mask.size(); ++i) {
      if (burst.mask[i] && !contains(p->second.owned, base + i, 1)) {
        check.fail(cycle, format("SQ %u CID %u: data write to %llx, outside its buffer", p->second.sqid,
                                 p->second.command.cid, (unsigned long long)(base + i)));
        break;
      }
    }
    return;
  }

  // Completion entries
  QueueState* q = nullptr;
  for (auto& entry : queues_) {
    QueueState& candidate = entry.second;
    if (candidate.live && candidate.cq_size && burst.address >= candidate.cq_base &&
        burst.address < candidate.cq_base + 16ull * candidate.cq_size)
      q = &candidate;
  }
  if (!q) {
    check.fail(cycle, format("completion write at %llx is in no CQ", (unsigned long long)burst.address));
    open_at_aw_.erase({burst.aw_cycle, burst.id});
    return;
  }
  if ((burst.id & 0x7F) != (q->id & 0x7F))
    check.fail(cycle, format("CQ %u: AWID %02x does not name the queue", q->id, burst.id));
  for (size_t offset = 0; offset < burst.mask.size(); offset += 16) {
    unsigned set = 0;
    for (size_t i = 0; i < 16; ++i) set += burst.mask[offset + i];
    if (set == 0) continue;
    const uint64_t address = base + offset;
    const uint64_t index = (address - q->cq_base) / 16;
    if (index >= q->cq_size) {
      check.fail(cycle, format("CQ %u: completion burst runs past the end of the queue", q->id));
      break;
    }
    const uint16_t slot = uint16_t(index);
    if (set != 16 || (address & 15)) check.fail(cycle, format("CQ %u slot %u: partial entry write", q->id, slot));
    if (slot != q->write_slot)
      check.fail(cycle, format("CQ %u: entry written to slot %u, expected slot %u", q->id, slot, q->write_slot));
    if (q->posted[slot])
      check.fail(cycle, format("CQ %u: slot %u overwritten before the host released it", q->id, slot));
    q->posted[slot] = 1;
    auto counted = cq_bursts_.find({burst.aw_cycle, burst.id});
    if (counted != cq_bursts_.end()) {
      counted->second.first = q->id;
      ++counted->second.second;
    }
    const Completion c = Completion::decode(burst.data.data() + offset);
    if (c.phase != q->write_phase)
      check.fail(cycle, format("CQ %u slot %u: phase %d, expected %d", q->id, slot, c.phase, q->write_phase));
    q->write_slot = uint16_t((slot + 1) % q->cq_size);
    if (q->write_slot == 0) q->write_phase = !q->write_phase;

    const Pending* found = nullptr;
    auto it = pending_.find({c.sqid, c.cid});
    if (it != pending_.end()) found = &it->second;
    auto conflict = conflicts_.find({c.sqid, c.cid});
    if (conflict != conflicts_.end() && !conflict->second.empty() && (!found || found->expect.status != c.status))
      found = &conflict->second.front();
    if (found) {
      // Every host read of the command has ended before its completion AW
      ++stats.order_checks;
      auto open = open_at_aw_.find({burst.aw_cycle, burst.id});
      if (open != open_at_aw_.end()) {
        auto read = open->second.find(found->uid);
        if (read != open->second.end()) {
          ++stats.order_failures;
          const OpenRead& r = read->second;
          check.fail(cycle, format("SQ %u CID %u: completion AW at %llu while its %s read of %llx (ARID %02x, AR at "
                                   "%llu) %s", found->sqid, found->command.cid, (unsigned long long)burst.aw_cycle,
                                   (r.id >> 6) == 2 ? "list" : "data", (unsigned long long)r.address, r.id,
                                   (unsigned long long)r.ar_cycle,
                                   r.end_cycle ? "ended only in that cycle" : "had not ended"));
        }
      }
    }
    if (it == pending_.end()) continue;
    Pending& p = it->second;
    if (p.writes_open)
      check.fail(cycle, format("SQ %u CID %u: completion written while %u data writes wait for B", p.sqid, p.command.cid,
                               p.writes_open));
    else if (p.last_b && p.last_b >= burst.aw_cycle)
      check.fail(cycle, format("SQ %u CID %u: completion AW at %llu, not after the last data B at %llu", p.sqid,
                               p.command.cid, (unsigned long long)burst.aw_cycle, (unsigned long long)p.last_b));
  }
  open_at_aw_.erase({burst.aw_cycle, burst.id});
}

void Driver::host_b(uint64_t cycle, const WriteBurst& burst) {
  if ((burst.id >> 7) == 0) {
    auto it = data_bursts_.find({burst.aw_cycle, burst.id});
    if (it == data_bursts_.end()) return;
    auto p = pending_.find(it->second);
    if (p != pending_.end()) {
      --p->second.writes_open;
      p->second.last_b = cycle;
      if (burst.error) p->second.fault_seen = true;
    }
    data_bursts_.erase(it);
    return;
  }
  auto it = cq_bursts_.find({burst.aw_cycle, burst.id});
  if (it == cq_bursts_.end()) return;
  for (unsigned i = 0; i < it->second.second && !burst.error; ++i) {
    if (on_entry_visible) on_entry_visible(it->second.first, {burst.aw_cycle, cycle});
  }
  cq_bursts_.erase(it);
}

void Driver::bar_w(uint64_t cycle, uint16_t address, uint32_t value) {
  (void)cycle;
  if (address < 0x1000 || address >= 0x1000 + 8 * 129 || !(address & 4)) return;
  const uint16_t qid = uint16_t((address - 0x1004) / 8);
  auto it = queues_.find(qid);
  if (it == queues_.end() || !it->second.live || !it->second.cq_size) return;
  QueueState& q = it->second;
  if (value >= q.cq_size) return;

  // Valid only inside the posted range, else the controller ignores it
  const uint16_t posted = uint16_t((q.write_slot + q.cq_size - q.cq_db_head) % q.cq_size);
  const uint16_t step = uint16_t((value + q.cq_size - q.cq_db_head) % q.cq_size);
  const bool full = q.posted[q.cq_db_head] && posted == 0;
  if (step > (full ? q.cq_size : posted)) return;
  for (uint16_t slot = q.cq_db_head; slot != value; slot = uint16_t((slot + 1) % q.cq_size)) q.posted[slot] = 0;
  q.cq_db_head = uint16_t(value);
}

void Driver::media_request(uint64_t cycle, const MediaRequest& r) {
  Checker& check = Checker::get();
  if (r.opcode == OpDsm) return;  // matched by its slot contents
  if (r.opcode == OpFlush) {
    size_t commands = 0, requests = 0;
    for (const auto& entry : pending_) {
      const Pending& p = entry.second;
      if (!p.admin && p.command.opcode == OpFlush && p.fetched && !p.expect.entry_failure &&
          uint8_t(p.command.nsid - 1) == r.ns)
        ++commands;
    }
    for (const FlushRequest& f : flushes_) {
      requests += f.ns == r.ns;
      if (!f.done && f.tag == r.tag) check.fail(cycle, format("Flush request tag %u while a Flush with that tag is in "
                                                              "flight", r.tag));
    }
    auto used = tags_.find(r.tag);
    if (used != tags_.end())
      check.fail(cycle, format("Flush request tag %u while SQ %u CID %u holds it", r.tag, used->second.sqid,
                               used->second.cid));
    if (requests >= commands)
      check.fail(cycle, format("Flush request tag %u ns %u: %zu fetched Flushes of that namespace already have a "
                               "request", r.tag, r.ns, commands));
    if (!r.last || r.chunk != 0) check.fail(cycle, format("Flush request tag %u: chunk %u last %d", r.tag, r.chunk,
                                                         r.last));
    flushes_.push_back({r.tag, r.ns, false, 0});
    return;
  }
  for (auto& entry : pending_) {
    Pending& p = entry.second;
    const Command& c = p.command;
    if (p.admin || c.opcode != r.opcode) continue;
    const bool broadcast = c.nsid == 0xFFFFFFFFu;
    if (!broadcast && uint8_t(c.nsid - 1) != r.ns) continue;
    if (r.opcode == OpRead || r.opcode == OpWrite) {
      if (r.lba < c.slba || r.lba >= c.slba + c.blocks()) continue;
    } else if (r.opcode == OpWriteZeroes) {
      if (r.lba != c.slba) continue;
    }
    if ((r.opcode == OpFlush || r.opcode == OpWriteZeroes) && p.tag >= 0) continue;

    if (p.expect.entry_failure) check.fail(cycle, format("SQ %u CID %u: media request after a failed entry check",
                                                         p.sqid, c.cid));
    if (p.tag < 0) {
      auto used = tags_.find(r.tag);
      if (used != tags_.end() && !(used->second.sqid == entry.first.sqid && used->second.cid == entry.first.cid))
        check.fail(cycle, format("tag %u named by SQ %u CID %u while SQ %u CID %u holds it", r.tag, p.sqid, c.cid,
                                 used->second.sqid, used->second.cid));
      p.tag = r.tag;
      tags_[r.tag] = entry.first;
    } else if (p.tag != r.tag) {
      check.fail(cycle, format("SQ %u CID %u: chunk %u carries tag %u, earlier chunks tag %d", p.sqid, c.cid, r.chunk,
                               r.tag, p.tag));
    }
    if (r.chunk >= p.expect.media.size()) {
      check.fail(cycle, format("SQ %u CID %u: chunk %u beyond the %zu expected", p.sqid, c.cid, r.chunk,
                               p.expect.media.size()));
      return;
    }
    if (!p.chunks_seen.insert(r.chunk).second)
      check.fail(cycle, format("SQ %u CID %u: chunk %u requested twice", p.sqid, c.cid, r.chunk));
    if (c.opcode == OpWrite && !p.expect.status.ok() && r.chunk >= p.expect.chunks_before_error &&
        (p.expect.status == st::GuardError || p.expect.status == st::AppTagError || p.expect.status == st::RefTagError))
      check.fail(cycle, format("SQ %u CID %u: chunk %u handed to media after its PI check failed", p.sqid, c.cid,
                               r.chunk));
    const MediaRequest& e = p.expect.media[r.chunk];
    bool same = r.lba == e.lba && r.nblocks == e.nblocks && r.last == e.last && r.fua == e.fua && r.pi == e.pi;
    if (!broadcast) same &= r.ns == e.ns;
    if (r.opcode == OpFlush) same = r.last == e.last && (broadcast || r.ns == e.ns);
    if (r.opcode == OpWriteZeroes) {
      same &= r.dealloc == e.dealloc;
      if (e.pi) same &= r.reftag == e.reftag && r.apptag == e.apptag && r.appmask == e.appmask;
    }
    if (!same)
      check.fail(cycle, format("SQ %u CID %u chunk %u: media request lba %llu n %u last %d fua %d pi %d ns %u, expected "
                               "lba %llu n %u last %d fua %d pi %d ns %u",
                               p.sqid, c.cid, r.chunk, (unsigned long long)r.lba, r.nblocks, r.last, r.fua, r.pi, r.ns,
                               (unsigned long long)e.lba, e.nblocks, e.last, e.fua, e.pi, e.ns));
    return;
  }
  check.fail(cycle, format("media request opcode %02x tag %u lba %llu matches no outstanding command", r.opcode, r.tag,
                           (unsigned long long)r.lba));
}

void Driver::media_status(uint64_t cycle, const MediaRequest& r, uint8_t code) {
  (void)cycle;
  if (r.opcode == OpFlush) {
    for (FlushRequest& f : flushes_) {
      if (!f.done && f.tag == r.tag) {
        f.done = true;
        f.code = code;
        break;
      }
    }
    return;
  }
  if (code == 0) return;
  auto it = tags_.find(r.tag);
  if (it == tags_.end()) return;
  auto p = pending_.find(it->second);
  if (p != pending_.end()) p->second.also_allowed.push_back(kh::media_status(code));
}

void Driver::media_slot_read(uint64_t cycle, const MediaRequest& r, const std::vector<uint8_t>& data) {
  Checker& check = Checker::get();
  if (r.opcode == OpDsm) {
    for (auto& entry : pending_) {
      Pending& p = entry.second;
      if (p.admin || p.command.opcode != OpDsm || p.tag >= 0 || uint8_t(p.command.nsid - 1) != r.ns) continue;
      if (!std::equal(p.expect.dsm_ranges.begin(), p.expect.dsm_ranges.end(), data.begin())) continue;
      p.tag = r.tag;
      tags_[r.tag] = entry.first;
      p.chunks_seen.insert(0);
      return;
    }
    check.fail(cycle, format("DSM request tag %u: slot %u holds no outstanding range list", r.tag, r.slot));
    return;
  }
  if (r.opcode != OpWrite || !check_data) return;
  auto it = tags_.find(r.tag);
  if (it == tags_.end()) return;
  auto p = pending_.find(it->second);
  if (p == pending_.end()) return;
  const NsFormat& f = model_.config().ns[r.ns & 7];
  const uint32_t data_bytes = r.nblocks * f.lba_bytes;
  for (uint32_t i = 0; i < r.nblocks; ++i) {
    auto e = p->second.expect.blocks.find(r.lba + i);
    if (e == p->second.expect.blocks.end()) continue;
    const bool data_ok = std::equal(e->second.begin(), e->second.begin() + f.lba_bytes, data.begin() + size_t(i) * f.lba_bytes);
    const bool meta_ok = f.meta_bytes == 0 ||
                         std::equal(e->second.begin() + f.lba_bytes, e->second.end(), data.begin() + data_bytes + 8 * i);
    if (!data_ok || !meta_ok) {
      check.fail(cycle, format("SQ %u CID %u Write chunk %u: slot %u block %u %s differs", p->second.sqid,
                               p->second.command.cid, r.chunk, r.slot, i, data_ok ? "metadata" : "data"));
      return;
    }
  }
}

void Driver::discard_all(bool keep_admin_config) {
  for (auto& entry : pending_) {
    for (uint64_t page : entry.second.pages) free_page(page);
  }
  pending_.clear();
  conflicts_.clear();
  tags_.clear();
  flushes_.clear();
  data_bursts_.clear();
  cq_bursts_.clear();
  cq_doorbells_.clear();
  unrung_.clear();
  for (auto it = queues_.begin(); it != queues_.end();) {
    if (it->first != 0 || !keep_admin_config) {
      it = queues_.erase(it);
    } else {
      // The controller keeps ASQ and ACQ, so the admin rings stay where they are
      QueueState& q = it->second;
      const uint64_t sq_base = q.sq_base;
      const uint64_t cq_base = q.cq_base;
      define_queue(0, q.sq_size, q.cq_size, 0, 0);
      q.sq_base = sq_base;
      q.cq_base = cq_base;
      std::vector<uint8_t> zero(16u * q.cq_size, 0);
      host_.write_bytes(q.cq_base, zero.data(), zero.size());
      ++it;
    }
  }
}

bool Driver::allow_status(uint16_t sqid, uint16_t cid, const Status& status) {
  auto it = pending_.find({sqid, cid});
  if (it == pending_.end()) return false;
  it->second.also_allowed.push_back(status);
  return true;
}

size_t Driver::drop_unfetched(uint16_t sqid) {
  size_t dropped = 0;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->first.sqid == sqid && !it->second.fetched) {
      for (uint64_t page : it->second.pages) free_page(page);
      it = pending_.erase(it);
      ++dropped;
    } else {
      ++it;
    }
  }
  return dropped;
}

size_t Driver::drop_sq(uint16_t sqid) {
  size_t dropped = 0;
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->first.sqid == sqid) {
      // Its pages are not freed, so a data write into them has no owner
      it = pending_.erase(it);
      ++dropped;
    } else {
      ++it;
    }
  }
  return dropped;
}

void Driver::renew_sq(uint16_t sqid) {
  QueueState& q = queues_.at(sqid);
  q.sq_base = alloc_queue_memory(64u * q.sq_size);
  q.slot_cid.assign(q.sq_size, -1);
  q.fetched.assign(q.sq_size, 0);
  q.sq_tail = q.sq_db_tail = q.sq_head = 0;
  q.sq_submitted = q.sq_rung = 0;
}

void Driver::final_check(uint64_t cycle, bool expect_idle) {
  Checker& check = Checker::get();
  for (const FlushRequest& f : flushes_) {
    check.fail(cycle, format("Flush request tag %u ns %u (%s) matched no completion", f.tag, f.ns,
                             f.done ? "status returned" : "no status"));
  }
  for (const auto& entry : conflicts_) {
    for (const Pending& p : entry.second)
      check.fail(cycle, format("SQ %u CID %u: the entry sent with a CID in flight never completed", p.sqid,
                               p.command.cid));
  }
  for (const auto& entry : pending_) {
    const Pending& p = entry.second;
    if (p.admin && p.command.opcode == AdmAer) continue;  // held by firmware on purpose
    if (p.fetched)
      check.fail(cycle, format("SQ %u CID %u opcode %02x: fetched but never completed", p.sqid, p.command.cid,
                               p.command.opcode));
    else if (expect_idle)
      check.fail(cycle, format("SQ %u CID %u opcode %02x: submitted but never fetched", p.sqid, p.command.cid,
                               p.command.opcode));
  }
}

}  // namespace kh
