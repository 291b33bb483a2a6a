// SQ fetch sizes, fetch slots and round-robin arbitration

#include <algorithm>
#include <cstring>
#include <map>
#include <vector>

#include "top_common.h"

namespace kh {
namespace {

// SQ fetch reads as the host memory model sees them: size, queue and how many are open at once
class FetchLog {
 public:
  struct Fetch {
    uint64_t cycle;
    uint16_t queue;
    uint16_t slot;
    unsigned entries;
  };

  explicit FetchLog(Bench& bench)
      : b_(bench), read_observer_(bench.host.on_read), done_observer_(bench.host.on_read_done) {
    b_.host.on_read = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
      read_observer_(c, id, a, n, e);
      if ((id >> 6) != 1) return;
      const int q = queue_of(a);
      if (q < 0) return;
      const QueueState& state = b_.driver.queue(uint16_t(q));
      fetches.push_back({c, uint16_t(q), uint16_t((a - state.sq_base) / 64), n / 2});
      const uint8_t slot = id & 0x3F;
      if (slot >= 16) Checker::get().fail(c, format("SQ fetch ARID %02x names no fetch slot 0 to 15", id));
      if (open_ids_.count(slot))
        Checker::get().fail(c, format("SQ fetch ARID %02x while a fetch with that ID is open", id));
      open_ids_[slot] = uint16_t(q);
      ++open_;
      if (q) ++open_io_;
      if (++open_of_[uint16_t(q)] > 1) {
        Checker::get().fail(c, format("SQ %d: two fetches open at once", q));
      }
      max_open = std::max(max_open, open_);
      max_open_io = std::max(max_open_io, open_io_);
    };
    b_.host.on_read_done = [this](uint64_t c, uint8_t id, uint64_t a) {
      if (done_observer_) done_observer_(c, id, a);
      if ((id >> 6) != 1) return;
      auto it = open_ids_.find(id & 0x3F);
      if (it == open_ids_.end()) return;
      --open_;
      if (it->second) --open_io_;
      --open_of_[it->second];
      open_ids_.erase(it);
    };
  }
  ~FetchLog() {
    b_.host.on_read = read_observer_;
    b_.host.on_read_done = done_observer_;
  }

  unsigned open() const { return open_; }
  unsigned open_io() const { return open_io_; }
  void clear() {
    fetches.clear();
    max_open = open_;
    max_open_io = open_io_;
  }
  // Entry counts of one queue's fetches, in order
  std::vector<unsigned> sizes(uint16_t queue) const {
    std::vector<unsigned> out;
    for (const Fetch& f : fetches) {
      if (f.queue == queue) out.push_back(f.entries);
    }
    return out;
  }

  std::vector<Fetch> fetches;
  unsigned max_open = 0;
  unsigned max_open_io = 0;

 private:
  int queue_of(uint64_t address) const {
    for (const auto& entry : b_.driver.queues()) {
      const QueueState& q = entry.second;
      if (q.sq_size && address >= q.sq_base && address < q.sq_base + 64ull * q.sq_size) return entry.first;
    }
    return -1;
  }

  Bench& b_;
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned, bool)> read_observer_;
  std::function<void(uint64_t, uint8_t, uint64_t)> done_observer_;
  std::map<uint8_t, uint16_t> open_ids_;
  std::map<uint16_t, unsigned> open_of_;
  unsigned open_ = 0;
  unsigned open_io_ = 0;
};

// Submit Flushes on a queue and ring its doorbell once
void submit_flushes(Bench& b, uint16_t queue, unsigned count) {
  Traffic t;
  t.read = 0;
  t.write = 0;
  t.flush = 100;
  uint64_t lba = 0;
  for (unsigned i = 0; i < count; ++i) {
    Pending p;
    if (make_command(b, t, lba, p)) b.driver.submit(queue, std::move(p), false);
  }
}

// Admin command that does not wait for its completion
void submit_admin(Bench& b, uint8_t opcode, uint32_t cdw10, uint32_t cdw11, bool* done) {
  Pending p;
  p.admin = true;
  p.any_status = true;
  p.command.opcode = opcode;
  p.command.cid = b.driver.next_cid();
  std::memset(p.sqe.data(), 0, 64);
  p.sqe[0] = opcode;
  for (int i = 0; i < 4; ++i) {
    p.sqe[40 + i] = uint8_t(cdw10 >> (8 * i));
    p.sqe[44 + i] = uint8_t(cdw11 >> (8 * i));
  }
  p.done = [done](const Completion&) { *done = true; };
  b.driver.submit(0, std::move(p));
}

std::string list(const std::vector<unsigned>& values) {
  std::string text;
  for (unsigned v : values) text += format("%s%u", text.empty() ? "" : " ", v);
  return text;
}

bool wait_all(Bench& b, const char* what) {
  return b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, what);
}

}  // namespace

// Fetch sizes follow the fetch rule: up to 8 entries, limited by the entries rung, the arbitration burst, the end
// of the queue and the 4 KiB page. At most 16 fetches are open, at most one per SQ.
void test_fetch_slots(Bench& b) {
  Checker& check = Checker::get();
  constexpr uint16_t Queues = 20;
  constexpr uint16_t WrapQueue = 21;
  constexpr uint16_t PageQueue = 22;
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= Queues; ++q) s.queues.push_back({q, 64, 64, uint16_t(1 + q % 16), 2});
  s.queues.push_back({WrapQueue, 20, 64, 5, 2});
  s.queues.push_back({PageQueue, 128, 128, 6, 2});
  if (!bring_up(b, s)) return;
  for (const QueueSpec& q : s.queues) {
    if (b.driver.queue(q.id).sq_base & 0xFFF) check.fail(b.cycle, format("SQ %u base not 4 KiB aligned", q.id));
  }
  FetchLog log(b);

  b.phase("16 entries on each of 20 SQs, no burst limit, host read latency 3000 cycles");
  b.fw.set_arbitration(false, 7, 0, 0, 0);
  b.run_until([&] { return b.fw.idle(); }, 20000, "arbitration settings");
  b.host.config.read_latency_min = b.host.config.read_latency_max = 3000;
  log.clear();
  for (uint16_t q = 1; q <= Queues; ++q) submit_flushes(b, q, 16);
  for (uint16_t q = 1; q <= Queues; ++q) b.driver.ring_sq(q);
  b.run_until([&] { return log.open_io() >= 15; }, 4000, "15 I/O fetches open");
  std::printf("[%10llu] %u I/O fetches open\n", (unsigned long long)b.cycle, log.open_io());

  b.phase("an admin command rung while the I/O fetches are open");
  bool admin_done = false;
  submit_admin(b, AdmSetFeatures, 0x07, 0x007F007F, &admin_done);
  b.run_until([&] { return admin_done; }, 100000, "admin completion");
  wait_all(b, "Flushes of 20 SQs");
  std::printf("[%10llu] MEASURE SQ fetches open at once: %u, of them I/O %u (limit 16, one per SQ)\n",
              (unsigned long long)b.cycle, log.max_open, log.max_open_io);
  if (log.max_open > 16) check.fail(b.cycle, format("%u SQ fetches open at once, limit 16", log.max_open));
  if (log.max_open < 16)
    check.fail(b.cycle, format("at most %u SQ fetches open at once with 20 I/O SQs and the admin SQ rung, expected 16",
                               log.max_open));
  for (uint16_t q = 1; q <= Queues; ++q) {
    const std::vector<unsigned> sizes = log.sizes(q);
    if (sizes != std::vector<unsigned>{8, 8})
      check.fail(b.cycle, format("SQ %u: fetches of %s entries for 16 rung, expected 8 8", q, list(sizes).c_str()));
  }

  b.phase("arbitration burst 4: 12 entries on each of 20 SQs");
  b.host.config.read_latency_min = b.host.config.read_latency_max = 600;
  b.fw.set_arbitration(false, 2, 0, 0, 0);
  b.run_until([&] { return b.fw.idle(); }, 20000, "arbitration settings");
  log.clear();
  for (uint16_t q = 1; q <= Queues; ++q) submit_flushes(b, q, 12);
  for (uint16_t q = 1; q <= Queues; ++q) b.driver.ring_sq(q);
  wait_all(b, "Flushes with burst 4");
  for (uint16_t q = 1; q <= Queues; ++q) {
    const std::vector<unsigned> sizes = log.sizes(q);
    if (sizes != std::vector<unsigned>{4, 4, 4})
      check.fail(b.cycle, format("SQ %u: fetches of %s entries at burst 4, expected 4 4 4", q, list(sizes).c_str()));
  }

  b.phase("no burst limit: fetches stop at the end of a 20-entry SQ");
  b.fw.set_arbitration(false, 7, 0, 0, 0);
  b.run_until([&] { return b.fw.idle(); }, 20000, "arbitration settings");
  log.clear();
  submit_flushes(b, WrapQueue, 16);
  b.driver.ring_sq(WrapQueue);
  wait_all(b, "16 Flushes on the 20-entry SQ");
  submit_flushes(b, WrapQueue, 8);
  b.driver.ring_sq(WrapQueue);
  wait_all(b, "8 Flushes across the end of the 20-entry SQ");
  std::vector<unsigned> sizes = log.sizes(WrapQueue);
  if (sizes != std::vector<unsigned>{8, 8, 4, 4})
    check.fail(b.cycle, format("SQ %u: fetches of %s entries for 16 from slot 0 and 8 from slot 16 of 20, expected "
                               "8 8 4 4", WrapQueue, list(sizes).c_str()));

  b.phase("fetches stop at the 4 KiB page boundary of a 128-entry SQ");
  log.clear();
  submit_flushes(b, PageQueue, 60);
  b.driver.ring_sq(PageQueue);
  wait_all(b, "60 Flushes on the 128-entry SQ");
  submit_flushes(b, PageQueue, 8);
  b.driver.ring_sq(PageQueue);
  wait_all(b, "8 Flushes across the page boundary");
  sizes = log.sizes(PageQueue);
  if (sizes != std::vector<unsigned>{8, 8, 8, 8, 8, 8, 8, 4, 4, 4})
    check.fail(b.cycle, format("SQ %u: fetches of %s entries for 60 from slot 0 and 8 from slot 60, expected "
                               "8 8 8 8 8 8 8 4 4 4", PageQueue, list(sizes).c_str()));
  finish(b);
}

// Round robin with SQs of every priority class kept full, one entry per grant, and the fetch slots as the limit:
// every SQ gets the same share of the grants, whatever its class
void test_arb_rr(Bench& b) {
  Checker& check = Checker::get();
  constexpr uint16_t Queues = 24;
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= Queues; ++q) s.queues.push_back({q, 64, 64, uint16_t(1 + q % 16), uint8_t(q % 4)});
  if (!bring_up(b, s)) return;
  b.fw.set_arbitration(false, 0, 0, 0, 0);
  b.run_until([&] { return b.fw.idle(); }, 20000, "arbitration settings");
  b.host.config.read_latency_min = b.host.config.read_latency_max = 2000;
  b.backend.config.latency_min = 100;
  b.backend.config.latency_max = 300;

  FetchLog log(b);
  Traffic t;
  for (uint16_t q = 1; q <= Queues; ++q) t.queues.push_back(q);
  t.depth = 40;
  t.commands = ~0ull;
  t.read = 0;
  t.write = 0;
  t.flush = 100;
  Pump pump(b, t);

  b.phase("24 SQs kept full of Flushes, round robin, burst 1");
  pump.run(20000);
  log.clear();
  const uint64_t start = b.cycle;
  constexpr size_t Grants = 960;
  if (!pump.run_until([&] { return log.fetches.size() >= Grants; }, 400000, "960 grants")) return;
  std::vector<uint64_t> grants(Queues + 1, 0);
  std::vector<uint64_t> last(Queues + 1, start), worst_gap(Queues + 1, 0);
  for (const FetchLog::Fetch& f : log.fetches) {
    if (f.queue < 1 || f.queue > Queues) continue;
    if (f.entries != 1) check.fail(b.cycle, format("SQ %u: fetch of %u entries at burst 1", f.queue, f.entries));
    ++grants[f.queue];
    worst_gap[f.queue] = std::max(worst_gap[f.queue], f.cycle - last[f.queue]);
    last[f.queue] = f.cycle;
  }
  const double mean = double(log.fetches.size()) / Queues;
  uint64_t fewest = ~0ull, most = 0, longest = 0;
  for (uint16_t q = 1; q <= Queues; ++q) {
    fewest = std::min(fewest, grants[q]);
    most = std::max(most, grants[q]);
    longest = std::max(longest, worst_gap[q]);
  }
  std::printf("[%10llu] MEASURE round robin over %zu grants in %llu cycles: %llu to %llu per SQ (mean %.1f), "
              "longest wait between grants of one SQ %llu cycles, %u fetches open at most\n",
              (unsigned long long)b.cycle, log.fetches.size(), (unsigned long long)(b.cycle - start),
              (unsigned long long)fewest, (unsigned long long)most, mean, (unsigned long long)longest, log.max_open);
  // Each SQ's share must be within 10% of an equal share
  constexpr double Tolerance = 0.10;
  for (uint16_t q = 1; q <= Queues; ++q) {
    if (grants[q] < mean * (1 - Tolerance) || grants[q] > mean * (1 + Tolerance))
      check.fail(b.cycle, format("SQ %u (class %u): %llu grants, expected %.1f +-%.0f%%", q, q % 4,
                                 (unsigned long long)grants[q], mean, 100 * Tolerance));
  }

  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "traffic done");
  finish(b);
}

}  // namespace kh
