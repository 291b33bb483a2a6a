// Tables in RAM, seen from the ports

#include <algorithm>
#include <cstring>
#include <functional>
#include <map>
#include <set>

#include "top_common.h"

namespace kh {

namespace {

// Window registers that fwreg leaves out
constexpr uint16_t PtrQid = 0x0050;
constexpr uint16_t PtrSq = 0x0054;
constexpr uint16_t PtrCq = 0x0058;
constexpr uint16_t PtrSize = 0x005C;
constexpr uint16_t PtrEn = 0x0060;
constexpr uint16_t ClassCount = 0x3010;
constexpr uint32_t CstsRdy = 1;
constexpr uint32_t PmResetPending = 1u << 3;
constexpr unsigned TrainBeats = 256;

struct Key {
  uint16_t sqid;
  uint16_t cid;
  bool operator<(const Key& o) const { return sqid != o.sqid ? sqid < o.sqid : cid < o.cid; }
  bool operator==(const Key& o) const { return sqid == o.sqid && cid == o.cid; }
};

// One-chunk Read or Write of a few blocks at a given LBA
Pending small_command(Bench& b, uint8_t opcode, uint32_t nsid, uint64_t lba, uint32_t blocks,
                      PtrMode mode = PtrMode::Prp) {
  Pending p;
  p.command.opcode = opcode;
  p.command.nsid = nsid;
  p.command.slba = lba;
  p.command.nlb = uint16_t(blocks - 1);
  p.command.cid = b.driver.next_cid();
  b.driver.build_pointer(p, b.model.stream_bytes(p.command), mode, opcode == OpRead);
  if (opcode == OpWrite) b.driver.fill_write_stream(p);
  return p;
}

// A queue pair created again on the rings it had before a clear
bool create_queue_at(Bench& b, const QueueSpec& spec, uint64_t sq_base, uint64_t cq_base) {
  b.driver.define_queue(spec.id, spec.sq_size, spec.cq_size, spec.id, spec.vector);
  QueueState& q = b.driver.queue(spec.id);
  q.sq_base = sq_base;
  q.cq_base = cq_base;
  std::vector<uint8_t> zero(16u * spec.cq_size, 0);
  b.host.write_bytes(cq_base, zero.data(), zero.size());
  const uint32_t cq10 = (uint32_t(spec.cq_size - 1) << 16) | spec.id;
  const uint32_t cq11 = (uint32_t(spec.vector) << 16) | 2 | 1;
  if (!admin(b, AdmCreateCq, 0, cq10, cq11, cq_base, st::Success)) return false;
  const uint32_t sq10 = (uint32_t(spec.sq_size - 1) << 16) | spec.id;
  const uint32_t sq11 = (uint32_t(spec.id) << 16) | (uint32_t(spec.priority & 3) << 1) | 1;
  if (!admin(b, AdmCreateSq, 0, sq10, sq11, sq_base, st::Success)) return false;
  b.irq.cq_vector[spec.id] = spec.vector;
  return true;
}

// Slots in use must be zero once nothing is in flight
void check_no_slots(Bench& b, const char* when) {
  bool error = false;
  const uint32_t count = apb_read(b, ClassCount, &error);
  std::printf("[%10llu] CLASS_COUNT %06x %s\n", (unsigned long long)b.cycle, count & 0xFFFFFF, when);
  if (error) Checker::get().fail(b.cycle, format("PSLVERR on CLASS_COUNT %s", when));
  if (count & 0xFFFFFF)
    Checker::get().fail(b.cycle, format("CLASS_COUNT %06x %s: %u read and %u write slots still in use", count, when,
                                        count & 0xFF, (count >> 8) & 0xFF));
}

void check_no_inflight(Bench& b, const std::vector<uint16_t>& queues, const char* when) {
  for (uint16_t q : queues) {
    const uint32_t n = apb_read(b, fwreg::sq_inflight(q)) & 0x3FF;
    if (n) Checker::get().fail(b.cycle, format("INFLIGHT(%u) %u %s", q, n, when));
  }
}

// Poll CSTS until (CSTS & mask) == value
bool wait_csts(Bench& b, uint32_t mask, uint32_t value, uint64_t limit, const char* what) {
  const uint64_t end = b.cycle + limit;
  while (b.cycle < end && b.ok()) {
    if ((bar_read(b, RegCsts) & mask) == value) return true;
    b.run(16);
  }
  Checker::get().fail(b.cycle, format("CSTS: %s not seen within %llu cycles", what, (unsigned long long)limit));
  return false;
}

// Admin queue and CC.EN again after a clear that kept or lost BAR0
bool enable_again(Bench& b, const Setup& s, bool program) {
  if (program) {
    b.irq.vectors.clear();
    b.irq.cq_vector.clear();
    program_vector(b, 0, false);
    for (const QueueSpec& q : s.queues) program_vector(b, q.vector, true);
    b.driver.define_queue(0, s.admin_size, s.admin_size, 0, 0);
    b.irq.cq_vector[0] = 0;
    const QueueState& admin_queue = b.driver.queue(0);
    bar_write(b, RegAqa, (uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u));
    bar_write64(b, RegAsq, admin_queue.sq_base);
    bar_write64(b, RegAcq, admin_queue.cq_base);
  }
  bar_write(b, RegCc, CcEnable | CcQueueSizes);
  return wait_csts(b, 3, 1, 40000, "RDY after enable");
}

// Drop the entries waiting for a message, which a clear discards
void forget_messages(Bench& b) {
  for (auto& vector : b.irq.vectors) vector.second.waiting.clear();
}

// Raw SQ entries left in a ring, which no doorbell after a clear may fetch
void write_stale_entries(Bench& b, uint64_t sq_base, uint16_t size, uint16_t first, unsigned count) {
  for (unsigned i = 0; i < count; ++i) {
    Command c;
    c.opcode = OpRead;
    c.nsid = 1;
    c.slba = 900000 + 8 * i;
    c.cid = uint16_t(0x7E00 + i);
    c.dptr1 = 0x00000001F0000000ull;
    uint8_t sqe[64];
    c.to_sqe(sqe);
    b.host.write_bytes(sq_base + 64ull * ((first + i) % size), sqe, 64);
  }
}

// FIXED burst that writes one SQ tail value on every beat, one beat per cycle
void push_doorbell_train(Bench& b, uint16_t sqid, uint16_t tail, bool* done) {
  BarOp op;
  op.write = true;
  op.address = sq_doorbell(sqid);
  op.fixed = true;
  op.size = 3;
  op.data.assign(TrainBeats, uint64_t(tail));
  op.strobe.assign(TrainBeats, 0x0F);
  op.done = [done](uint64_t, const std::vector<uint64_t>&) { *done = true; };
  b.bar.push(op);
}

// Largest gap between W handshakes of a train, and the cycle of the beat after it
uint64_t train_gap(const std::vector<uint64_t>& cycles, uint64_t* at = nullptr) {
  uint64_t gap = 0;
  for (size_t i = 1; i < cycles.size(); ++i) {
    if (cycles[i] - cycles[i - 1] > gap) {
      gap = cycles[i] - cycles[i - 1];
      if (at) *at = cycles[i];
    }
  }
  return gap;
}

}  // namespace

// An SQ bound to a CQ that another SQ created
bool create_sq_on(Bench& b, uint16_t sqid, uint16_t size, uint16_t cqid) {
  b.driver.define_queue(sqid, size, 0, cqid, 0);
  const QueueState& q = b.driver.queue(sqid);
  const uint32_t sq10 = (uint32_t(size - 1) << 16) | sqid;
  const uint32_t sq11 = (uint32_t(cqid) << 16) | (2u << 1) | 1;
  return admin(b, AdmCreateSq, 0, sq10, sq11, q.sq_base, st::Success);
}

// Completions staged for one CQ while its room opens one entry at a time
void test_cq_trickle(Bench& b) {
  b.watchdog = 2500000;
  Setup s;
  s.queues = {{1, 64, 16, 1, 2}};
  if (!bring_up(b, s)) return;
  b.phase("SQs 2 and 3 on CQ 1");
  for (uint16_t q = 2; q <= 3; ++q) {
    if (!create_sq_on(b, q, 64, 1)) return;
  }
  b.host.config.read_latency_min = 60;
  b.host.config.read_latency_max = 200;
  b.host.config.write_latency_min = 60;
  b.host.config.write_latency_max = 200;
  b.driver.cq_doorbell_batch = 1;

  // Watch CQ 1: entries posted and not released never exceed size - 1
  const QueueState& cq = b.driver.queue(1);
  unsigned most = 0;
  b.on_step = [&] {
    unsigned posted = 0;
    for (uint8_t p : cq.posted) posted += p ? 1 : 0;
    most = std::max(most, posted);
    if (posted >= cq.cq_size)
      Checker::get().fail(b.cycle, format("CQ 1 holds %u unreleased entries, more than a full CQ of %u", posted,
                                          cq.cq_size - 1));
  };

  // Fetches that CQ 1's room cut short: fewer entries than were rung 24 cycles earlier and fit before the end of
  // the SQ. Entries rung later are left out, because a fetch granted before their doorbell does not take them.
  constexpr uint64_t GrantToAr = 24;
  std::map<uint16_t, std::vector<std::pair<uint64_t, uint16_t>>> rings;
  for (uint16_t sqid = 1; sqid <= 3; ++sqid) rings[sqid].push_back({0, b.driver.queue(sqid).sq_db_tail});
  uint64_t limited = 0, wraps = 0;
  uint16_t last_head = 0;
  auto previous_read = b.host.on_read;
  b.host.on_read = [&](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    if ((id >> 6) == 1) {
      for (uint16_t sqid = 1; sqid <= 3; ++sqid) {
        const QueueState& q = b.driver.queue(sqid);
        if (a < q.sq_base || a >= q.sq_base + 64ull * q.sq_size) continue;
        const uint16_t first = uint16_t((a - q.sq_base) / 64);
        uint16_t tail = 0;
        for (const auto& ring : rings[sqid]) {
          if (ring.first + GrantToAr <= c) tail = ring.second;
        }
        // A tail behind the fetch start means that the fetched entries were all rung later
        unsigned waiting = 0;
        const unsigned to_tail = (tail + q.sq_size - q.sq_head) % q.sq_size;
        const unsigned to_first = (first + q.sq_size - q.sq_head) % q.sq_size;
        for (uint16_t slot = first; to_tail > to_first && slot != tail; slot = uint16_t((slot + 1) % q.sq_size))
          waiting += q.fetched[slot] ? 0 : 1;
        const unsigned fit = std::min({8u, waiting, unsigned(q.sq_size - first)});
        limited += n / 2 < fit;
      }
    }
    previous_read(c, id, a, n, e);
  };
  auto previous_w = b.bar.on_w;
  b.bar.on_w = [&](uint64_t c, uint16_t address, uint32_t value) {
    previous_w(c, address, value);
    for (uint16_t sqid = 1; sqid <= 3; ++sqid) {
      if (address == sq_doorbell(sqid)) rings[sqid].push_back({c, uint16_t(value)});
    }
    if (address != cq_doorbell(1)) return;
    wraps += value < last_head;
    last_head = uint16_t(value);
  };

  struct Phase {
    const char* name;
    uint32_t delay;
    unsigned batch;
    uint32_t media_min, media_max;
  };
  const Phase phases[] = {
      {"head doorbells of one entry, 400 cycles late", 400, 1, 40, 400},
      {"head doorbells of one entry, 250 cycles late, media finishing together", 250, 1, 300, 300},
      {"head doorbells of five entries across the wrap, 300 cycles late", 300, 5, 40, 400},
  };
  for (const Phase& p : phases) {
    if (!b.ok()) break;
    b.phase(p.name);
    b.driver.cq_doorbell_delay = p.delay;
    b.driver.cq_doorbell_batch = p.batch;
    b.backend.config.latency_min = p.media_min;
    b.backend.config.latency_max = p.media_max;
    limited = wraps = 0;
    const uint64_t entries = b.driver.stats.cq_entries;
    Traffic t;
    t.queues = {1, 2, 3};
    t.depth = 16;
    t.commands = 240;
    t.max_blocks = 2;
    run_traffic(b, t);
    std::printf("[%10llu] %llu entries, %llu fetches cut short by the room of CQ 1, %llu head doorbells across the "
                "wrap, at most %u entries unreleased\n",
                (unsigned long long)b.cycle, (unsigned long long)(b.driver.stats.cq_entries - entries),
                (unsigned long long)limited, (unsigned long long)wraps, most);
    if (limited < 20)
      Checker::get().fail(b.cycle, format("only %llu fetches cut short by the CQ room, the room did not open entry by "
                                          "entry",
                                          (unsigned long long)limited));
    if (wraps == 0) Checker::get().fail(b.cycle, "no head doorbell moved across the wrap");
  }
  b.on_step = nullptr;
  b.host.on_read = previous_read;
  b.bar.on_w = previous_w;
  b.driver.cq_doorbell_delay = 0;
  b.driver.cq_doorbell_batch = 1;
  finish(b);
}

// One SQ refilled by exactly one fetch's worth, with the doorbell swept across the previous fetch
void test_sq_refill(Bench& b) {
  b.watchdog = 1500000;
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}};
  if (!bring_up(b, s)) return;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 48;
  b.host.config.write_latency_min = b.host.config.write_latency_max = 48;
  b.backend.config.latency_min = 60;
  b.backend.config.latency_max = 200;

  // Reads of every SQ entry against the doorbells that cover it
  const QueueState& q = b.driver.queue(1);
  std::vector<uint64_t> rung(64, 0), read(64, 0);
  uint64_t last_fetch_ar = 0, fetches = 0;
  uint16_t last_fetched = 0xFFFF;
  auto previous = b.host.on_read;
  b.host.on_read = [&, previous](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    previous(c, id, a, n, e);
    if ((id >> 6) != 1 || a < q.sq_base || a >= q.sq_base + 64ull * 64) return;
    ++fetches;
    last_fetch_ar = c;
    const uint16_t first = uint16_t((a - q.sq_base) / 64);
    if (n != 16) Checker::get().fail(c, format("SQ 1 fetch of %u entries from slot %u, expected 8", n / 2, first));
    for (unsigned i = 0; i < n / 2; ++i) {
      const uint16_t slot = uint16_t((first + i) % 64);
      if (++read[slot] > rung[slot])
        Checker::get().fail(c, format("SQ 1 slot %u read %llu times before the tail passed it %llu times", slot,
                                      (unsigned long long)read[slot], (unsigned long long)rung[slot]));
      last_fetched = slot;
    }
  };

  constexpr unsigned Fills = 192;
  constexpr unsigned Sweep = 96;
  b.phase(format("%u fills of 8 entries, the next doorbell 0 to %u cycles after the previous fetch's AR", Fills,
                 Sweep - 1));
  uint64_t lba = 0;
  for (unsigned fill = 0; fill < Fills && b.ok(); ++fill) {
    // Keep the CQ credit above 8 so that every fetch takes the whole fill
    if (!b.run_until([&] { return b.driver.sq_free(1) >= 8 && b.driver.outstanding(1) <= 24; }, 100000,
                     "8 free SQ entries"))
      break;
    const uint16_t first = q.sq_tail;
    for (int i = 0; i < 8; ++i) {
      const uint8_t opcode = (fill + i) % 3 == 0 ? OpWrite : OpRead;
      b.driver.submit(1, small_command(b, opcode, 1, 4096 + 8 * (lba++ % 8192), 1), false);
    }
    for (int i = 0; i < 8; ++i) ++rung[(first + i) % 64];
    b.driver.ring_sq(1);
    const uint16_t last = uint16_t((first + 7) % 64);
    if (!b.run_until([&] { return last_fetched == last && read[last] == rung[last]; }, 100000, "fetch of the fill"))
      break;
    const uint64_t due = last_fetch_ar + fill % Sweep;
    if (b.cycle < due) b.run(due - b.cycle);
  }
  b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "every command of the fills");
  b.host.on_read = previous;
  for (unsigned slot = 0; slot < 64; ++slot) {
    if (read[slot] != rung[slot])
      Checker::get().fail(b.cycle, format("SQ 1 slot %u read %llu times, rung %llu times", slot,
                                          (unsigned long long)read[slot], (unsigned long long)rung[slot]));
  }
  std::printf("[%10llu] %llu fetches for %u fills\n", (unsigned long long)b.cycle, (unsigned long long)fetches, Fills);
  if (fetches != Fills) Checker::get().fail(b.cycle, format("%llu fetches, expected %u", (unsigned long long)fetches,
                                                            Fills));
  finish(b);
}

// The first doorbell after enable from random state, and a doorbell beside each clear
void test_ram_first_use(Bench& b) {
  b.watchdog = 3000000;
  Setup s;
  s.queues = {{1, 16, 16, 1, 2}};
  const QueueSpec io = s.queues[0];
  Checker& check = Checker::get();

  // Record the W handshakes of a train, whose FIXED beats the master reports at rising addresses
  std::vector<uint64_t> beats;
  bool capture = false, train_done = false;
  auto previous_w = b.bar.on_w;
  b.bar.on_w = [&, previous_w](uint64_t c, uint16_t address, uint32_t value) {
    previous_w(c, address, value);
    if (capture && !train_done && address >= 0x1000) beats.push_back(c);
  };

  b.phase("power-up from random state, reset, admin queue registers");
  b.reset();
  if (bar_read(b, RegVs) != 0x00010400) check.fail(b.cycle, "VS wrong after reset");
  b.model.config().ns = s.ns;
  if (b.lean) {
    for (auto& f : b.model.config().ns) {
      if (f.meta_bytes) f.valid = false;
    }
  }
  b.fw.set_namespaces();
  program_vector(b, 0, false);
  program_vector(b, io.vector, true);
  b.driver.define_queue(0, s.admin_size, s.admin_size, 0, 0);
  b.irq.cq_vector[0] = 0;
  bar_write(b, RegAqa, (uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u));
  bar_write64(b, RegAsq, b.driver.queue(0).sq_base);
  bar_write64(b, RegAcq, b.driver.queue(0).cq_base);

  // Put one admin entry in SQ 0, then ring it on every cycle from CC.EN until well after RDY
  b.phase("CC.EN, then a doorbell of SQ 0 on every cycle across the creation of the admin queues");
  bool admin_done = false;
  Completion admin_completion;
  {
    Pending p;
    p.admin = true;
    p.command.opcode = AdmSetFeatures;
    p.command.cid = b.driver.next_cid();
    std::memset(p.sqe.data(), 0, 64);
    p.sqe[0] = AdmSetFeatures;
    const uint32_t cdw10 = 0x07, cdw11 = 0x007F007F;
    for (int i = 0; i < 4; ++i) {
      p.sqe[40 + i] = uint8_t(cdw10 >> (8 * i));
      p.sqe[44 + i] = uint8_t(cdw11 >> (8 * i));
    }
    p.done = [&](const Completion& c) {
      admin_completion = c;
      admin_done = true;
    };
    b.driver.submit(0, std::move(p), false);
  }
  const unsigned events_before = b.fw.doorbell_events;
  b.bar.write32(RegCc, CcEnable | CcQueueSizes);
  train_done = false;
  push_doorbell_train(b, 0, 1, &train_done);
  b.driver.ring_sq(0);
  beats.clear();
  capture = true;
  b.run_until([&] { return train_done; }, 20000, "doorbell train of SQ 0");
  capture = false;
  if (!(apb_read(b, fwreg::CtrlStatus) & (1u << 9)))
    check.fail(b.cycle, "CSTS.RDY still low after the train, so the first cycle after RDY was not covered");
  b.run_until([&] { return admin_done; }, 200000, "admin command rung across the enable");
  const unsigned refused = b.fw.doorbell_events - events_before;
  uint64_t gap_at = 0;
  const uint64_t gap = train_gap(beats, &gap_at);
  std::printf("[%10llu] train of %zu beats from %llu, largest gap %llu cycles before %llu, %u refused before the "
              "admin SQ existed\n",
              (unsigned long long)b.cycle, beats.size(), (unsigned long long)(beats.empty() ? 0 : beats.front()),
              (unsigned long long)gap, (unsigned long long)gap_at, refused);
  if (beats.size() != TrainBeats) check.fail(b.cycle, format("train took %zu beats", beats.size()));
  if (gap > 1) check.fail(b.cycle, "train beats not on consecutive cycles, first cycle not covered");
  if (refused == 0) check.fail(b.cycle, "no train beat was refused, so the train did not start before the admin SQ");
  if (admin_done && admin_completion.status != st::Success)
    check.fail(b.cycle, format("admin command rung across the enable: status %s",
                               admin_completion.status.text().c_str()));
  if (!wait_csts(b, 3, 1, 20000, "RDY")) return;
  apb_write(b, PtrQid, 0);
  const uint32_t ptr_sq = apb_read(b, PtrSq);
  const uint32_t ptr_size = apb_read(b, PtrSize);
  const uint32_t ptr_en = apb_read(b, PtrEn);
  std::printf("[%10llu] admin PTR_SQ %08x PTR_SIZE %08x PTR_EN %x\n", (unsigned long long)b.cycle, ptr_sq, ptr_size,
              ptr_en);
  if (ptr_sq != 0x00010001) check.fail(b.cycle, format("admin PTR_SQ %08x, expected head 1 tail 1", ptr_sq));
  if (ptr_size != ((uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u)))
    check.fail(b.cycle, format("admin PTR_SIZE %08x", ptr_size));
  if (ptr_en != 3) check.fail(b.cycle, format("admin PTR_EN %x", ptr_en));
  if (!create_queue(b, io)) return;
  Traffic t;
  t.commands = 40;
  t.max_blocks = 8;
  run_traffic(b, t);

  // Three clears, each with a doorbell of SQ 1 over stale entries in the cycles around it
  enum class Clear { Disable, Flr, Reset };
  for (Clear kind : {Clear::Disable, Clear::Flr, Clear::Reset}) {
    if (!b.ok()) break;
    const char* name = kind == Clear::Disable ? "CC.EN clear" : kind == Clear::Flr ? "FLR" : "rst_ni";
    const QueueState& q = b.driver.queue(1);
    const uint64_t sq_base = q.sq_base, cq_base = q.cq_base;
    const uint16_t tail = q.sq_tail;
    b.run_until([&] { return b.driver.outstanding() == 0 && b.fw.idle(); }, 200000, "idle before the clear");
    write_stale_entries(b, sq_base, io.sq_size, tail, 4);
    const uint16_t stale_tail = uint16_t((tail + 4) % io.sq_size);

    if (kind == Clear::Reset) {
      b.phase("a doorbell of SQ 1 over 4 stale entries, rst_ni in the next cycle");
      uint64_t w = 0;
      b.bar.on_w = [&, previous_w](uint64_t c, uint16_t address, uint32_t value) {
        previous_w(c, address, value);
        if (address == sq_doorbell(1)) w = c;
      };
      b.bar.write32(sq_doorbell(1), stale_tail);
      b.run_until([&] { return w != 0; }, 2000, "doorbell W");
      b.reset();
      b.bar.on_w = [&, previous_w](uint64_t c, uint16_t address, uint32_t value) {
        previous_w(c, address, value);
        if (capture && !train_done && address >= 0x1000) beats.push_back(c);
      };
      b.driver.discard_all(false);
      b.irq.vectors.clear();
      b.irq.cq_vector.clear();
      Setup admin_only = s;
      admin_only.queues.clear();
      if (!bring_up(b, admin_only)) return;
      program_vector(b, io.vector, true);
    } else {
      b.phase(format("%s with a doorbell of SQ 1 over 4 stale entries on every cycle around its clear", name));
      const unsigned events = b.fw.doorbell_events;

      // Acknowledge the reset event here, so that the train is already running when the clear comes
      b.fw_polling = false;
      if (kind == Clear::Disable) {
        bar_write(b, RegCc, CcQueueSizes);
      } else {
        b.pins.ctrl.flr_req = true;
      }
      uint32_t pm = 0;
      for (int i = 0; i < 4000 && !(pm & PmResetPending) && b.ok(); ++i) {
        pm = apb_read(b, fwreg::PmStatus);
        if (!(pm & PmResetPending)) b.run(32);
      }
      if (!(pm & PmResetPending)) {
        check.fail(b.cycle, "no reset event pending in PM_STATUS");
        return;
      }
      train_done = false;
      beats.clear();
      capture = true;
      push_doorbell_train(b, 1, stale_tail, &train_done);
      b.run_until([&] { return beats.size() >= 8; }, 2000, "train running");
      apb_write(b, fwreg::ResetAck, 1);
      const uint64_t ack = b.cycle;

      // Send more trains until the clear is seen, so that its cycle falls inside one
      unsigned trains = 0;
      uint64_t gap = 0, gap_at = 0;
      bool cleared = false;
      while (b.ok()) {
        const size_t first = beats.size();
        b.run_until([&] { return train_done; }, 20000, "doorbell train of SQ 1");
        uint64_t at = 0;
        const uint64_t own = train_gap(std::vector<uint64_t>(beats.begin() + long(first), beats.end()), &at);
        if (own > gap) {
          gap = own;
          gap_at = at;
        }
        ++trains;
        if (kind == Clear::Disable) {
          cleared = (apb_read(b, fwreg::CtrlStatus) & (1u << 9)) == 0;
        } else {
          cleared = b.pins.ctrl.flr_done;
        }
        if (cleared || trains == 8) break;
        train_done = false;
        push_doorbell_train(b, 1, stale_tail, &train_done);
      }
      capture = false;
      if (!cleared) check.fail(b.cycle, format("the clear did not come within %u doorbell trains", trains));
      b.fw_polling = true;
      if (kind == Clear::Disable) {
        wait_csts(b, CstsRdy, 0, 40000, "RDY falling");
      } else {
        b.run_until([&] { return b.pins.ctrl.flr_done; }, 40000, "flr_done_o");
        b.pins.ctrl.flr_req = false;
        b.run(4);
        b.fw.reset();
      }
      b.run(2000);
      const unsigned refused = b.fw.doorbell_events - events;
      const uint64_t train_start = beats.empty() ? 0 : beats.front();
      const uint64_t train_end = beats.empty() ? 0 : beats.back();
      std::printf("[%10llu] RESET_ACK at %llu, %u trains of %zu beats from %llu to %llu, largest gap in a train %llu "
                  "before %llu, %u refused after the clear\n",
                  (unsigned long long)b.cycle, (unsigned long long)ack, trains, beats.size(),
                  (unsigned long long)train_start, (unsigned long long)train_end, (unsigned long long)gap,
                  (unsigned long long)gap_at, refused);
      // One cycle without a beat is allowed, for the clear cycle itself, as long as the cycle before it has one
      if (gap > 2) check.fail(b.cycle, "train beats more than one cycle apart around the clear");
      if (refused == 0) check.fail(b.cycle, "no train beat was refused, so the train did not reach past the clear");
      b.driver.discard_all(kind == Clear::Disable);
      forget_messages(b);
      check_no_slots(b, format("after the %s", name).c_str());
      if (!enable_again(b, s, kind == Clear::Flr)) return;
    }

    // The queue starts empty on its old rings: nothing fetched until a new doorbell
    b.phase(format("SQ 1 created again on its old ring after the %s", name));
    if (!create_queue_at(b, io, sq_base, cq_base)) return;
    apb_write(b, PtrQid, 1);
    const uint32_t sq_ptr = apb_read(b, PtrSq), cq_ptr = apb_read(b, PtrCq);
    if (sq_ptr || cq_ptr)
      check.fail(b.cycle, format("after the %s and create: PTR_SQ %08x PTR_CQ %08x, expected zeros", name, sq_ptr,
                                 cq_ptr));
    FetchWatch watch(b);
    b.run(3000);
    if (watch.of(1))
      check.fail(b.cycle, format("SQ 1 fetched %llu times after the %s without a doorbell",
                                 (unsigned long long)watch.of(1), name));
    Traffic again;
    again.commands = 24;
    again.max_blocks = 8;
    run_traffic(b, again);
  }
  b.bar.on_w = previous_w;
  finish(b);
}

// A bad guard on the last sector of a chunk keeps that chunk from the back end
void test_pi_chunk_end(Bench& b) {
  b.watchdog = 2500000;
  Setup s;
  s.ns[2] = {true, 512, 8, 1, 1u << 20};
  s.ns[3] = {true, 4096, 8, 1, 1u << 18};
  if (!bring_up(b, s)) return;
  if (b.lean) {
    Checker::get().fail(b.cycle, "the lean build has no PI, this test runs in the default build only");
    return;
  }
  Checker& check = Checker::get();

  // Media requests of the commands under test, by namespace and LBA range
  struct Case {
    uint8_t ns;
    uint64_t slba;
    uint32_t blocks;
    uint32_t bad_chunk;
    bool completed = false;
  };
  std::vector<Case> cases;
  auto previous = b.backend.on_request;
  b.backend.on_request = [&, previous](uint64_t c, const MediaRequest& r) {
    previous(c, r);
    if (r.opcode != OpWrite) return;
    for (const Case& k : cases) {
      if (r.ns != k.ns || r.lba < k.slba || r.lba >= k.slba + k.blocks) continue;
      if (r.chunk >= k.bad_chunk)
        check.fail(c, format("ns %u Write at LBA %llu: media request for chunk %u, but chunk %u failed its guard",
                             k.ns + 1, (unsigned long long)k.slba, r.chunk, k.bad_chunk));
    }
  };

  const PtrMode modes[] = {PtrMode::Prp, PtrMode::PrpOffset, PtrMode::PrpChain};
  struct Format {
    uint32_t nsid;
    uint32_t blocks;
    uint32_t per_chunk;
    const char* name;
  };
  const Format formats[] = {{3, 32, 8, "512+8"}, {4, 4, 1, "4096+8"}};
  unsigned checked = 0;
  for (const Format& f : formats) {
    b.phase(format("%s Writes of 4 chunks, bad guard on the last sector of chunk 0 to 3", f.name));
    for (unsigned round = 0; round < 3 && b.ok(); ++round) {
      for (uint32_t chunk = 0; chunk < 4; ++chunk) {
        const uint32_t bad_block = chunk * f.per_chunk + f.per_chunk - 1;
        Pending p;
        p.command.opcode = OpWrite;
        p.command.nsid = f.nsid;
        p.command.slba = 2000 + 64 * (12 * round + 3 * chunk);
        p.command.nlb = uint16_t(f.blocks - 1);
        p.command.prinfo = PrchkGuard;
        p.command.ilbrt = uint32_t(p.command.slba);
        p.command.cid = b.driver.next_cid();
        b.driver.build_pointer(p, b.model.stream_bytes(p.command), modes[(round + chunk) % 3], false);
        b.driver.fill_write_stream(p, true, bad_block);

        // The model must agree that the failing block ends chunk k
        const Expectation e = b.model.predict(p.command, false, b.host, b.backend);
        if (e.status != st::GuardError || e.chunks_before_error != chunk)
          check.fail(b.cycle, format("model: %s block %u gives %s with %u chunks before the error, expected guard "
                                     "error after %u",
                                     f.name, bad_block, e.status.text().c_str(), e.chunks_before_error, chunk));
        cases.push_back({uint8_t(f.nsid - 1), p.command.slba, f.blocks, chunk});
        const uint16_t cid = p.command.cid;
        p.done = [&, cid](const Completion& c) {
          if (c.status != st::GuardError)
            check.fail(b.cycle, format("CID %u: status %s, expected End-to-end Guard Check Error", cid,
                                       c.status.text().c_str()));
          ++checked;
        };
        b.driver.submit(1, std::move(p));
      }
      b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "guard errors");
    }
  }
  std::printf("[%10llu] %u guard errors completed\n", (unsigned long long)b.cycle, checked);
  if (checked != 24) check.fail(b.cycle, format("%u of 24 guard-error Writes completed", checked));
  b.run(2000);
  check_no_slots(b, "after the guard errors");

  b.phase("good Writes and Reads on both formats");
  for (uint32_t nsid : {3u, 4u}) {
    Traffic t;
    t.nsid = nsid;
    t.commands = 40;
    t.depth = 16;
    t.max_blocks = nsid == 3 ? 40 : 6;
    t.lba_base = 10000;
    t.prinfo = PrchkGuard | PrchkRef;
    run_traffic(b, t);
  }
  b.backend.on_request = previous;
  finish(b);
}

// Doorbell to kh_sqarb request beside the head write of the same or another SQ
void test_doorbell_collide(Bench& b) {
  b.watchdog = 1500000;
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  b.fw.poll_interval = 1u << 30;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 60;
  b.host.config.write_latency_min = b.host.config.write_latency_max = 60;
  b.backend.config.latency_min = 30;
  b.backend.config.latency_max = 60;
  Checker& check = Checker::get();

  // Fetch AR and last R beat of SQ 1, doorbell W handshakes, probe results with their cycle
  const QueueState& q1 = b.driver.queue(1);
  const QueueState& q2 = b.driver.queue(2);
  uint64_t ar = 0, last_r = 0, next_ar = 0;
  auto previous_read = b.host.on_read;
  b.host.on_read = [&, previous_read](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    previous_read(c, id, a, n, e);
    if ((id >> 6) != 1) return;
    const bool sq1 = a >= q1.sq_base && a < q1.sq_base + 64ull * q1.sq_size;
    const bool sq2 = a >= q2.sq_base && a < q2.sq_base + 64ull * q2.sq_size;
    if (sq1 && !ar) ar = c;
    else if (sq1 || sq2) next_ar = c;
  };
  auto previous_done = b.host.on_read_done;
  b.host.on_read_done = [&, previous_done](uint64_t c, uint8_t id, uint64_t a) {
    if (previous_done) previous_done(c, id, a);
    if ((id >> 6) == 1 && a >= q1.sq_base && a < q1.sq_base + 64ull * q1.sq_size) {
      last_r = c;
    }
  };
  uint64_t w[3] = {0, 0, 0};
  auto previous_w = b.bar.on_w;
  b.bar.on_w = [&, previous_w](uint64_t c, uint16_t address, uint32_t value) {
    previous_w(c, address, value);
    for (uint16_t q = 1; q <= 2; ++q) {
      if (address == sq_doorbell(q)) w[q] = c;
    }
  };
  std::vector<std::pair<uint64_t, uint64_t>> measured;  // request cycle, latency
  size_t seen = b.doorbell_request.size();
  b.on_step = [&] {
    while (seen < b.doorbell_request.size()) measured.push_back({b.cycle - 1, b.doorbell_request[seen++]});
  };

  // Offsets of the second doorbell from the last R beat of the fetch
  constexpr int First = -8, Last = 40;
  struct Class {
    const char* name;
    uint16_t queue;
    unsigned counted = 0, uncounted = 0;
    uint64_t worst = 0;
    int first_counted = 1000;
    // Cycles to the next fetch AR, counted and not
    uint64_t fetch_counted[2] = {~0ull, 0}, fetch_uncounted[2] = {~0ull, 0};
  };
  Class classes[2] = {{"same SQ", 1}, {"other SQ", 2}};
  uint64_t r_delay = 80, w_delay = 3;
  uint64_t lba = 0;
  for (int offset = First; offset <= Last && b.ok(); ++offset) {
    for (Class& k : classes) {
      if (!b.run_until([&] { return b.driver.outstanding() == 0; }, 40000, "idle between trials")) break;
      b.run(100);
      ar = last_r = next_ar = 0;
      w[1] = w[2] = 0;
      for (int i = 0; i < 2; ++i) b.driver.submit(1, small_command(b, OpRead, 1, 8 * (lba++ % 4096), 1), false);
      b.driver.ring_sq(1);
      if (!b.run_until([&] { return ar != 0; }, 4000, "fetch AR of SQ 1")) break;
      const int64_t push_at = int64_t(ar + r_delay) + offset - int64_t(w_delay);
      while (int64_t(b.cycle) < push_at && b.ok()) b.step();
      const uint64_t pushed = b.cycle;
      const uint64_t first_w = w[1];
      b.driver.submit(k.queue, small_command(b, OpRead, 1, 8 * (lba++ % 4096), 1), true);
      if (!b.run_until([&] { return w[k.queue] != 0 && w[k.queue] != first_w; }, 4000, "second doorbell W")) break;
      const uint64_t second = w[k.queue];
      w_delay = second - pushed;
      if (!b.run_until([&] { return last_r != 0; }, 4000, "last R of the fetch")) break;
      r_delay = last_r - ar;
      b.run(40);
      bool found = false;
      for (size_t i = 0; i < measured.size(); ++i) {
        const int64_t from = int64_t(measured[i].first) - int64_t(measured[i].second);
        if (measured[i].first < second || from < int64_t(second) - 1 || from > int64_t(second) + 1) continue;
        found = true;
        k.worst = std::max(k.worst, measured[i].second);
        if (measured[i].second > 4)
          check.fail(b.cycle, format("%s doorbell %lld cycles from the fetch's last R: request after %llu cycles",
                                     k.name, (long long)(int64_t(second) - int64_t(last_r)),
                                     (unsigned long long)measured[i].second));
      }
      // Count from the doorbell for SQ 2, and from the later of it and the last R for SQ 1
      const uint64_t base = k.queue == 1 ? std::max(second, last_r) : second;
      if (next_ar >= base && next_ar) {
        const uint64_t delay = next_ar - base;
        uint64_t* range = found ? k.fetch_counted : k.fetch_uncounted;
        range[0] = std::min(range[0], delay);
        range[1] = std::max(range[1], delay);
      }
      if (found) {
        ++k.counted;
        k.first_counted = std::min(k.first_counted, int(int64_t(second) - int64_t(last_r)));
      } else {
        ++k.uncounted;
      }
    }
  }
  b.on_step = nullptr;
  b.host.on_read = previous_read;
  b.host.on_read_done = previous_done;
  b.bar.on_w = previous_w;
  for (const Class& k : classes) {
    std::printf("[%10llu] MEASURE doorbell to kh_sqarb request, %s beside the head write of SQ 1: worst %llu cycles "
                "over %u doorbells the probe counted (first at %d cycles from the last R), %u not counted (%u held "
                "off by a mask in all), target 4\n",
                (unsigned long long)b.cycle, k.name, (unsigned long long)k.worst, k.counted, k.first_counted,
                k.uncounted, b.doorbell_masked);
    auto range = [](const uint64_t* r) {
      return r[0] == ~0ull ? std::string("none") : format("%llu to %llu", (unsigned long long)r[0],
                                                           (unsigned long long)r[1]);
    };
    std::printf("[%10llu] %s: next fetch AR %s cycles after the doorbell (or the last R of SQ 1, if later, for SQ "
                "1) when counted, %s when not\n",
                (unsigned long long)b.cycle, k.name, range(k.fetch_counted).c_str(), range(k.fetch_uncounted).c_str());
    if (!b.have_probes) check.fail(b.cycle, "no doorbell probe in this model, request not measured");
    else if (k.counted == 0) check.fail(b.cycle, format("no %s doorbell reached the probe", k.name));
  }
  if (classes[1].uncounted)
    check.fail(b.cycle, format("%u doorbells of the empty SQ 2 never raised a counted request",
                               classes[1].uncounted));
  finish(b);
}

// Aborts timed against the retirement of their command and the reuse of its tag
void test_abort_reuse(Bench& b) {
  b.watchdog = 3000000;
  Setup s;
  s.queues = {{1, 256, 256, 1, 2}, {2, 256, 256, 2, 2}, {3, 256, 256, 3, 2}, {4, 256, 256, 4, 2}};
  if (!bring_up(b, s)) return;
  b.fw.poll_interval = 1u << 30;
  b.host.config.read_latency_min = 60;
  b.host.config.read_latency_max = 120;
  b.host.config.write_latency_min = b.host.config.write_latency_max = 96;
  b.backend.config.latency_min = 40;
  b.backend.config.latency_max = 300;
  Checker& check = Checker::get();
  const uint32_t epoch = apb_read(b, fwreg::CtxEpoch) & 0xFF;

  // Tags from the media requests, by the LBA of each one-block command
  std::map<uint64_t, Key> by_lba;
  std::map<Key, int> tag_of;
  std::map<uint16_t, Key> tag_owner;
  std::map<uint16_t, uint64_t> tag_freed;
  std::vector<uint64_t> reuse_gaps;
  auto previous_request = b.backend.on_request;
  b.backend.on_request = [&, previous_request](uint64_t c, const MediaRequest& r) {
    previous_request(c, r);
    auto it = by_lba.find(r.lba);
    if (it == by_lba.end()) return;
    tag_of[it->second] = r.tag;
    tag_owner[r.tag] = it->second;
    auto freed = tag_freed.find(r.tag);
    if (freed != tag_freed.end()) {
      reuse_gaps.push_back(c - freed->second);
      tag_freed.erase(freed);
    }
  };

  // One abort at a time
  struct Abort {
    bool active = false;
    Key target{0, 0};
    uint64_t due = 0;
    bool issued = false;
    bool result_done = false;
    uint32_t result = 0;
    bool target_done = false;
    Status target_status;
    bool entry_mode = false;
    int target_tag = -1;
    uint64_t entry_cycle = 0;  // completion entry of the target written
    uint64_t go_cycle = 0;     // APB handshake of ABORT_GO
  } a;
  unsigned aborted = 0, not_aborted = 0, judged = 0, issued = 0, after_entry = 0;
  unsigned trigger = 0;
  std::map<Key, Status> completed;
  b.driver.on_completion = [&](uint64_t c, const Completion& done) {
    const Key key{done.sqid, done.cid};
    auto t = tag_of.find(key);
    if (t != tag_of.end()) {
      tag_freed[uint16_t(t->second)] = c;
      tag_of.erase(t);
    }
    for (auto it = by_lba.begin(); it != by_lba.end(); ++it) {
      if (it->second == key) {
        by_lba.erase(it);
        break;
      }
    }
    if (a.active && key == a.target) {
      a.target_done = true;
      a.target_status = done.status;
    }
  };

  // Aim at a command whose completion entry has just been written, or whose media status has just returned
  auto aim = [&](const Key& key, uint64_t delay, bool entry_mode) {
    if (a.active) return;
    a = Abort{};
    a.active = true;
    a.target = key;
    a.due = b.cycle + delay;
    a.entry_mode = entry_mode;
    auto t = tag_of.find(key);
    a.target_tag = t == tag_of.end() ? -1 : t->second;
    if (entry_mode) a.entry_cycle = b.cycle;
    a.target_done = !b.driver.allow_status(key.sqid, key.cid, st::AbortRequested);
    if (a.target_done) a.target_status = st::Success;
  };
  auto previous_write = b.host.on_write;
  b.host.on_write = [&, previous_write](uint64_t c, const WriteBurst& burst) {
    previous_write(c, burst);
    if ((burst.id >> 7) == 0) return;
    for (size_t offset = 0; offset + 16 <= burst.data.size(); offset += 16) {
      if (!burst.mask[offset]) continue;
      const Completion entry = Completion::decode(burst.data.data() + offset);
      if (a.active && a.target == Key{entry.sqid, entry.cid} && !a.entry_cycle) a.entry_cycle = c;
      if (a.active || trigger % 2) continue;
      ++trigger;
      aim({entry.sqid, entry.cid}, 60 + (trigger / 2) % 80, true);
      return;
    }
  };
  auto previous_status = b.backend.on_status;
  b.backend.on_status = [&, previous_status](uint64_t c, const MediaRequest& r, uint8_t code) {
    previous_status(c, r, code);
    if (a.active || trigger % 2 == 0) return;
    auto owner = tag_owner.find(r.tag);
    if (owner == tag_owner.end()) return;
    ++trigger;
    aim(owner->second, 8 * ((trigger / 2) % 50), false);
  };

  auto judge = [&] {
    const bool reported_not = (a.result >> 2) & 1;
    const unsigned reason = (a.result >> 4) & 3;
    const unsigned found = (a.result >> 16) & 0x1FF;
    if ((reason == 0 || reason == 3) && a.target_tag >= 0 && int(found) != a.target_tag)
      check.fail(b.cycle, format("abort of SQ %u CID %u found tag %u, but the target holds tag %d", a.target.sqid,
                                 a.target.cid, found, a.target_tag));
    const bool target_aborted = a.target_status == st::AbortRequested;
    // Once the target's entry is on the bus, its status is fixed, and the specification leaves the result open
    const bool entry_first = a.entry_cycle && a.entry_cycle <= a.go_cycle;
    if (entry_first && !reported_not) ++after_entry;
    if (!reported_not && !target_aborted && !entry_first)
      check.fail(b.cycle, format("abort of SQ %u CID %u reported aborted (result %08x), but the command completed "
                                 "with %s",
                                 a.target.sqid, a.target.cid, a.result, a.target_status.text().c_str()));
    if (reported_not && target_aborted)
      check.fail(b.cycle, format("abort of SQ %u CID %u reported not aborted (result %08x), but the command completed "
                                 "with Command Abort Requested",
                                 a.target.sqid, a.target.cid, a.result));
    (reported_not ? not_aborted : aborted) += 1;
    ++judged;
    a.active = false;
  };

  b.phase("one-block commands at full tag depth on 4 SQs, aborts timed against retirement and reuse");
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 130;
  t.commands = 2400;
  t.read = 60;
  t.write = 40;
  t.max_blocks = 1;
  t.modes = {PtrMode::Prp};
  uint64_t submitted = 0, next_lba = 0;
  uint64_t last_done = 0, last_change = b.cycle;
  std::function<void(uint64_t, uint32_t, bool)> poll;
  size_t most_fetched = 0;
  while ((submitted < t.commands || b.driver.outstanding() || a.active) && b.ok()) {
    for (uint16_t q : t.queues) {
      while (submitted < t.commands && b.driver.outstanding(q) < t.depth && !b.driver.sq_full(q)) {
        Pending p = small_command(b, b.rng.chance(0.6) ? OpRead : OpWrite, 1, next_lba, 1);
        next_lba = (next_lba + 1) % 60000;
        by_lba[p.command.slba] = {q, p.command.cid};
        b.driver.submit(q, std::move(p), false);
        ++submitted;
      }
      b.driver.ring_sq(q);
    }
    if (a.active && !a.issued && b.cycle >= a.due) {
      a.issued = true;
      ++issued;
      b.apb.write(fwreg::AbortId, (uint32_t(a.target.cid) << 16) | a.target.sqid);
      b.apb.write(fwreg::AbortGo, epoch, [&](uint64_t c, uint32_t, bool) { a.go_cycle = c; });
      poll = [&](uint64_t, uint32_t value, bool error) {
        if (error) check.fail(b.cycle, "PSLVERR on ABORT_RESULT");
        if (value & 2) {
          b.apb.read(fwreg::AbortResult, poll);
          return;
        }
        a.result = value;
        a.result_done = true;
      };
      b.apb.read(fwreg::AbortResult, poll);
    }
    if (a.active && a.result_done && a.target_done) judge();
    most_fetched = std::max(most_fetched, b.driver.fetched_outstanding());
    b.step();
    if (b.driver.stats.completed != last_done) {
      last_done = b.driver.stats.completed;
      last_change = b.cycle;
    }
    if (b.cycle - last_change > 200000) {
      check.fail(b.cycle, format("watchdog: no completion for 200000 cycles, %zu outstanding, abort %s",
                                 b.driver.outstanding(), a.active ? "open" : "idle"));
      break;
    }
  }
  uint64_t shortest = ~0ull;
  for (uint64_t gap : reuse_gaps) shortest = std::min(shortest, gap);
  std::printf("[%10llu] %u aborts issued, %u judged: %u aborted (%u of them after the target's entry was written), "
              "%u not aborted; %zu tag reuses seen, the shortest %llu cycles from the completion to the new media "
              "request; at most %zu entries fetched and outstanding\n",
              (unsigned long long)b.cycle, issued, judged, aborted, after_entry, not_aborted, reuse_gaps.size(),
              (unsigned long long)shortest, most_fetched);
  if (judged < 40) check.fail(b.cycle, format("only %u aborts judged", judged));
  // With more than 504 I/O entries fetched, entries wait for tags, so a freed tag is taken again at once
  if (most_fetched <= 504) check.fail(b.cycle, format("at most %zu entries fetched, the tag pool never ran out",
                                                      most_fetched));
  b.driver.on_completion = nullptr;
  b.host.on_write = previous_write;
  b.backend.on_status = previous_status;
  b.backend.on_request = previous_request;
  finish(b);
}

// Mixed Reads and Writes at full depth at the layout size
void test_small_mixed(Bench& b) {
  b.watchdog = 4000000;
  Setup s;
  s.queues = {{1, 256, 256, 1, 2}, {2, 256, 256, 2, 2}, {3, 256, 256, 3, 2}, {4, 256, 256, 4, 2}};
  if (!bring_up(b, s)) return;
  b.host.config.read_latency_min = 100;
  b.host.config.read_latency_max = 600;
  b.host.config.interleave = true;
  b.backend.config.latency_min = 200;
  b.backend.config.latency_max = 1200;
  b.phase("512-byte Reads and Writes of 1 to 16 blocks, 126 deep on 4 SQs");
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 126;
  t.commands = 360;
  t.max_blocks = 16;
  run_traffic(b, t);
  b.phase("4096-byte Reads and Writes of 1 to 4 blocks, same depth");
  t.nsid = 2;
  t.commands = 140;
  t.max_blocks = 4;
  t.lba_span = 1u << 14;
  run_traffic(b, t);
  b.run(2000);
  check_no_slots(b, "after the traffic");
  check_no_inflight(b, t.queues, "after the traffic");
  finish(b);
}

// Firmware reads of the pointer view while doorbells move the same queue
void test_pointer_view(Bench& b) {
  b.watchdog = 1500000;
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}};
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  b.host.config.read_latency_min = 40;
  b.host.config.read_latency_max = 200;
  b.host.config.write_latency_min = 40;
  b.host.config.write_latency_max = 200;
  b.backend.config.latency_min = 40;
  b.backend.config.latency_max = 400;
  b.run_until([&] { return b.fw.idle(); }, 20000, "firmware idle");
  apb_write(b, PtrQid, 1);
  const uint32_t size = apb_read(b, PtrSize), enabled = apb_read(b, PtrEn);
  if (size != ((63u << 16) | 63u)) check.fail(b.cycle, format("PTR_SIZE %08x, expected 003F003F", size));
  if (enabled != 3) check.fail(b.cycle, format("PTR_EN %x, expected 3", enabled));

  // Doorbell values with the cycle the pointer view shows them from, the fourth after the W handshake
  constexpr uint64_t ViewLag = 4;
  std::vector<std::pair<uint64_t, uint16_t>> sq_tails{{0, 0}}, cq_heads{{0, 0}};
  auto previous_w = b.bar.on_w;
  b.bar.on_w = [&, previous_w](uint64_t c, uint16_t address, uint32_t value) {
    previous_w(c, address, value);
    if (address == sq_doorbell(1)) sq_tails.push_back({c + ViewLag, uint16_t(value)});
    if (address == cq_doorbell(1)) cq_heads.push_back({c + ViewLag, uint16_t(value)});
  };
  // Values a read may return: the one in effect when it starts, or one that takes effect before it ends
  auto allowed = [](const std::vector<std::pair<uint64_t, uint16_t>>& log, uint64_t start, uint64_t end,
                    uint16_t value) {
    uint16_t at_start = 0;
    for (const auto& entry : log) {
      if (entry.first <= start) at_start = entry.second;
      else if (entry.first <= end && entry.second == value) return true;
    }
    return at_start == value;
  };
  auto in_effect = [](const std::vector<std::pair<uint64_t, uint16_t>>& log, uint64_t at) {
    uint16_t value = 0;
    for (const auto& entry : log) {
      if (entry.first <= at) value = entry.second;
    }
    return value;
  };
  // The doorbells around a read, for the failure message
  auto around = [](const std::vector<std::pair<uint64_t, uint16_t>>& log, uint64_t at) {
    std::string text;
    for (const auto& entry : log) {
      if (entry.first + 40 >= at && entry.first <= at + 40)
        text += format(" %u from %llu", entry.second, (unsigned long long)entry.first);
    }
    return text.empty() ? std::string(" none within 40 cycles") : text;
  };

  b.fw_polling = false;
  b.driver.cq_doorbell_batch = 1;
  b.phase("PTR_SQ and PTR_CQ of SQ 1 read back to back while its doorbells arrive");
  const QueueState& q = b.driver.queue(1);
  bool busy = false;
  uint64_t reads = 0, changed = 0, start = 0;
  uint16_t last_head = 0, last_value = 0;
  size_t outstanding_max = 0;
  unsigned which = 0;
  uint64_t lba = 0;
  const uint64_t end = b.cycle + 40000;
  while (b.cycle < end && b.ok()) {
    if (!busy) {
      busy = true;
      start = b.cycle;
      outstanding_max = b.driver.outstanding();
      const uint16_t write_slot = q.write_slot;
      const bool sq_view = which++ % 2 == 0;
      b.apb.read(sq_view ? PtrSq : PtrCq, [&, sq_view, write_slot](uint64_t c, uint32_t value, bool error) {
        busy = false;
        ++reads;
        if (error) check.fail(c, "PSLVERR on a pointer view read");
        const uint16_t low = uint16_t(value & 0xFFFF), high = uint16_t(value >> 16);
        if (sq_view) {
          // Tail from the doorbells, head moving forward up to the tail
          if (!allowed(sq_tails, start, c, low))
            check.fail(c, format("PTR_SQ tail %u read over cycles %llu to %llu, not a tail in effect then; tails:%s",
                                 low, (unsigned long long)start, (unsigned long long)c, around(sq_tails, c).c_str()));
          const uint16_t tail = in_effect(sq_tails, c);
          const unsigned advance = (high + 64u - last_head) % 64u, room = (tail + 64u - last_head) % 64u;
          if (high >= 64 || advance > room)
            check.fail(c, format("PTR_SQ head %u, after head %u with tail %u", high, last_head, tail));
          else last_head = high;
          changed += low != last_value;
          last_value = low;
        } else {
          if (!allowed(cq_heads, start, c, low))
            check.fail(c, format("PTR_CQ head %u read over cycles %llu to %llu, not a head in effect then; heads:%s",
                                 low, (unsigned long long)start, (unsigned long long)c, around(cq_heads, c).c_str()));
          // Reserved tail at or ahead of the entries written, by no more than the commands in flight
          const unsigned ahead = (high + 64u - write_slot) % 64u;
          if (high >= 64 || ahead > outstanding_max)
            check.fail(c, format("PTR_CQ reserved tail %u with %u entries written and %zu commands in flight", high,
                                 write_slot, outstanding_max));
        }
      });
    }
    outstanding_max = std::max(outstanding_max, b.driver.outstanding());
    if (b.rng.chance(0.02) && b.driver.outstanding(1) < 40) {
      const unsigned count = b.rng.range(1, 3);
      for (unsigned i = 0; i < count && !b.driver.sq_full(1); ++i) {
        const uint8_t opcode = b.rng.chance(0.5) ? OpRead : OpWrite;
        b.driver.submit(1, small_command(b, opcode, 1, 8 * (lba++ % 4096), 1), false);
      }
      b.driver.ring_sq(1);
    }
    b.driver.cq_doorbell_delay = b.rng.below(40);
    b.step();
  }
  b.run_until([&] { return !busy; }, 2000, "last pointer read");
  b.fw_polling = true;
  b.bar.on_w = previous_w;
  std::printf("[%10llu] %llu pointer reads, %zu SQ and %zu CQ doorbells, %llu tail changes seen\n",
              (unsigned long long)b.cycle, (unsigned long long)reads, sq_tails.size() - 1, cq_heads.size() - 1,
              (unsigned long long)changed);
  if (reads < 1000 || changed < 50) check.fail(b.cycle, "too few pointer reads or tail changes to judge the order");
  b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "every command");
  finish(b);
}

// Many tags finishing together on many queues, each reused at once
void test_tag_reuse(Bench& b) {
  b.watchdog = 3000000;
  Setup s;
  s.queues.clear();
  std::vector<uint16_t> queues;
  for (uint16_t q = 1; q <= 16; ++q) {
    s.queues.push_back({q, 64, 64, q, 2});
    queues.push_back(q);
  }
  if (!bring_up(b, s)) return;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 100;
  b.host.config.write_latency_min = b.host.config.write_latency_max = 100;
  b.backend.config.latency_min = b.backend.config.latency_max = 400;

  // Completions per 64-cycle bin
  uint64_t bin = 0, in_bin = 0, busiest = 0;
  b.driver.on_completion = [&](uint64_t c, const Completion&) {
    if (c / 64 != bin) {
      bin = c / 64;
      in_bin = 0;
    }
    busiest = std::max(busiest, ++in_bin);
  };
  b.phase("one-block Reads, Writes and Flushes, 32 deep on 16 SQs, media answering in step");
  Traffic t;
  t.queues = queues;
  t.depth = 32;
  t.commands = 3000;
  t.read = 50;
  t.write = 45;
  t.flush = 5;
  t.max_blocks = 1;
  t.modes = {PtrMode::Prp};
  run_traffic(b, t);
  b.driver.on_completion = nullptr;
  std::printf("[%10llu] at most %llu completions in one 64-cycle bin\n", (unsigned long long)b.cycle,
              (unsigned long long)busiest);
  if (busiest < 4) Checker::get().fail(b.cycle, "completions never bunched, the burst was not reached");
  b.run(2000);
  check_no_slots(b, "after the bursts");
  check_no_inflight(b, queues, "after the bursts");
  finish(b);
}

// CC.EN clear and FLR under heavy doorbell and completion traffic, with accesses right after each
void test_clear_traffic(Bench& b) {
  b.watchdog = 3000000;
  Setup s;
  s.queues = {{1, 128, 128, 1, 2}, {2, 128, 128, 2, 2}, {3, 128, 128, 3, 2}, {4, 128, 128, 4, 2}};
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  b.host.config.read_latency_min = 60;
  b.host.config.read_latency_max = 400;
  b.backend.config.latency_min = 100;
  b.backend.config.latency_max = 800;
  b.driver.cq_doorbell_batch = 1;
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 48;
  t.commands = 1u << 30;
  t.max_blocks = 8;

  for (bool flr : {false, true}) {
    if (!b.ok()) break;
    const char* name = flr ? "FLR" : "CC.EN clear";
    b.phase(format("traffic on 4 SQs, then a %s while doorbells go on", name));
    Pump pump(b, t);
    pump.run(20000);
    b.run_until([&] { return b.fw.idle(); }, 20000, "firmware idle");

    // Read CTRL_STATUS and PM_STATUS in turn, back to back, through the drain
    bool reading = true, busy = false, seen_off = false, seen_drain = false;
    unsigned last_state = 3, reads = 0;
    std::function<void()> next;
    next = [&] {
      busy = true;
      if (reads % 2) {
        b.apb.read(fwreg::PmStatus, [&](uint64_t c, uint32_t value, bool error) {
          busy = false;
          ++reads;
          if (error) check.fail(c, "PSLVERR on PM_STATUS during the drain");
          seen_drain |= (value & 4) != 0 || ((value >> 8) & 7) != 0;
        });
        return;
      }
      b.apb.read(fwreg::CtrlStatus, [&](uint64_t c, uint32_t value, bool error) {
        busy = false;
        ++reads;
        if (error) check.fail(c, "PSLVERR on CTRL_STATUS during the drain");
        const unsigned state = value & 7;
        const bool forward = state == last_state || (last_state == 3 && state == 5) ||
                             (last_state == 5 && state == 0) || (last_state == 3 && state == 0);
        if (!forward) check.fail(c, format("CTRL_STATUS state %u after %u", state, last_state));
        last_state = state;
        seen_drain |= state == 5;
        if (state == 0 && seen_drain) seen_off = true;
      });
    };
    const size_t before = b.driver.outstanding();
    bool first_done = false, vs_done = false, apb_done = false;
    uint32_t vs = 0, ctrl = 0;
    bool apb_error = false;
    auto first_access = [&] {
      first_done = true;
      b.bar.read32(RegVs, [&](uint64_t, uint32_t v) {
        vs = v;
        vs_done = true;
      });
      b.apb.read(fwreg::CtrlStatus, [&](uint64_t, uint32_t v, bool e) {
        ctrl = v;
        apb_error = e;
        apb_done = true;
      });
    };
    if (flr) {
      b.pins.ctrl.flr_req = true;
    } else {
      b.bar.write32(RegCc, CcQueueSizes);
    }
    const uint64_t requested = b.cycle;
    // Submit and ring until the drain shows, so that the BAR0 master is idle when the clear ends
    uint64_t drain_seen = 0;
    while (b.ok() && b.cycle - requested < 400000) {
      if (reading && !busy) next();
      if (seen_drain && !drain_seen) drain_seen = b.cycle;
      const bool ended = flr ? b.pins.ctrl.flr_done : seen_off;
      if (ended && !first_done) {
        reading = false;
        first_access();
      }
      if (first_done && vs_done && apb_done) break;
      if (drain_seen) {
        b.step();
      } else {
        pump.step();
      }
    }
    if (!first_done) {
      check.fail(b.cycle, format("the %s did not end within 400000 cycles", name));
      return;
    }
    std::printf("[%10llu] %s with %zu commands outstanding: drain seen after %llu cycles, %u status reads; "
                "first accesses: VS %08x, CTRL_STATUS %08x\n",
                (unsigned long long)b.cycle, name, before, (unsigned long long)(drain_seen - requested), reads, vs,
                ctrl);
    if (!drain_seen) check.fail(b.cycle, format("neither CTRL_STATUS nor PM_STATUS showed the drain of the %s", name));
    if (vs != 0x00010400) check.fail(b.cycle, format("VS %08x in the first access after the %s", vs, name));
    if (apb_error || (ctrl & 7) != 0)
      check.fail(b.cycle, format("CTRL_STATUS %08x (PSLVERR %d) in the first access after the %s", ctrl, apb_error,
                                 name));
    if (flr) {
      b.pins.ctrl.flr_req = false;
      b.run(4);
      b.fw.reset();
    } else {
      wait_csts(b, CstsRdy, 0, 40000, "RDY falling");
    }
    b.run_until([&] { return !busy; }, 2000, "last CTRL_STATUS read");
    b.run(2000);
    b.driver.discard_all(!flr);
    forget_messages(b);
    check_no_slots(b, format("after the %s", name).c_str());
    check_no_inflight(b, t.queues, format("after the %s", name).c_str());

    b.phase(format("enable again after the %s", name));
    if (!enable_again(b, s, flr)) return;
    for (const QueueSpec& q : s.queues) {
      if (!create_queue(b, q)) return;
    }
    Traffic again = t;
    again.commands = 200;
    run_traffic(b, again);
  }
  finish(b);
}

}  // namespace kh
