// SQ created again while its old fetch waits for host data

#include <map>
#include <set>
#include <vector>

#include "top_common.h"

namespace kh {

namespace {

constexpr uint16_t PtrQid = 0x0050;
constexpr uint16_t PtrSq = 0x0054;
constexpr uint32_t QopCreateSq = 1;
constexpr uint32_t QopDeleteSq = 2;

// Queue operation straight through window 0, as firmware that breaks the INFLIGHT rule would do it
bool queue_op(Bench& b, uint32_t command, uint16_t qid, uint64_t base, uint16_t size, uint32_t attributes) {
  apb_write(b, fwreg::QopQid, qid);
  apb_write(b, fwreg::QopBaseLo, uint32_t(base) & ~0xFFFu);
  apb_write(b, fwreg::QopBaseHi, uint32_t(base >> 32));
  apb_write(b, fwreg::QopSize, uint32_t(size - 1));
  apb_write(b, fwreg::QopAttr, attributes);
  apb_write(b, fwreg::QopCmd, command);
  uint32_t status = 1;
  for (int i = 0; i < 100 && (status & 1); ++i) status = apb_read(b, fwreg::QopStatus);
  if (status & 3) {
    Checker::get().fail(b.cycle, format("queue operation %u of queue %u: QOP_STATUS %08x", command, qid, status));
    return false;
  }
  return true;
}

uint32_t sq_pointers(Bench& b, uint16_t qid) {
  apb_write(b, PtrQid, qid);
  return apb_read(b, PtrSq);
}

}  // namespace

// Design review RG-3: SQ 4 is deleted while its fetch waits for host read data and is created again at once
void test_sq_recreate_fetch(Bench& b) {
  Checker& check = Checker::get();
  constexpr uint16_t Sq = 4;
  constexpr uint16_t Entries = 16;
  constexpr uint32_t SlowRead = 6000;
  Setup s;
  s.queues = {{Sq, Entries, 64, Sq, 2}};
  if (!bring_up(b, s)) return;

  auto read = [&](uint64_t lba) {
    Pending p;
    p.command.opcode = OpRead;
    p.command.nsid = 1;
    p.command.slba = lba;
    p.command.nlb = 7;
    p.command.cid = b.driver.next_cid();
    const uint16_t cid = p.command.cid;
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::Prp, true);
    if (!b.driver.submit(Sq, std::move(p), false)) check.fail(b.cycle, "SQ 4 full");
    return cid;
  };

  // Hold the fetch data of the old ring back, and watch every fetch of SQ 4
  const uint64_t old_base = b.driver.queue(Sq).sq_base;
  const uint64_t old_end = old_base + 64ull * Entries;
  uint64_t new_base = 0;
  uint64_t old_ar = 0, old_done = 0;
  unsigned old_entries = 0;
  std::vector<std::pair<uint64_t, uint64_t>> new_fetches;  // cycle, address
  b.host.shape_read = [&](uint8_t id, uint64_t address, unsigned beats, ReadShape& shape) {
    if ((id >> 6) != 1 || address < old_base || address >= old_end) return;
    shape.latency = SlowRead;
    old_ar = b.cycle;
    old_entries += beats / 2;
  };
  auto previous_read = b.host.on_read;
  b.host.on_read = [&](uint64_t c, uint8_t id, uint64_t address, unsigned n, bool e) {
    previous_read(c, id, address, n, e);
    if ((id >> 6) == 1 && new_base && address >= new_base && address < new_base + 64ull * Entries)
      new_fetches.push_back({c, address});
  };
  auto previous_done = b.host.on_read_done;
  b.host.on_read_done = [&](uint64_t c, uint8_t id, uint64_t address) {
    if (previous_done) previous_done(c, id, address);
    if ((id >> 6) == 1 && address >= old_base && address < old_end) old_done = c;
  };
  std::map<uint16_t, unsigned> completions;
  b.driver.on_completion = [&](uint64_t, const Completion& c) {
    if (c.sqid == Sq) ++completions[c.cid];
  };

  b.phase("eight Reads on SQ 4, whose fetch waits 6000 cycles for host data");
  std::set<uint16_t> old_cids;
  for (unsigned i = 0; i < 8; ++i) old_cids.insert(read(1000 + 8 * i));
  b.driver.ring_sq(Sq);
  if (!b.run_until([&] { return old_entries == 8; }, 4000, "the fetch of the eight Reads")) return;
  std::printf("[%10llu] SQ 4 fetch of 8 entries issued at %llu, data due at %llu\n", (unsigned long long)b.cycle,
              (unsigned long long)old_ar, (unsigned long long)(old_ar + SlowRead));

  b.phase("Delete SQ 4 and create it again on a new ring, with INFLIGHT(4) still 8");
  uint32_t inflight = 0;
  b.fw.read_inflight(Sq, [&](uint32_t n) { inflight = n + 1; });
  b.run_until([&] { return inflight != 0; }, 2000, "INFLIGHT(4)");
  if (inflight - 1 != 8) check.fail(b.cycle, format("INFLIGHT(4) %u before the delete, expected 8", inflight - 1));
  if (!queue_op(b, QopDeleteSq, Sq, 0, Entries, 0)) return;
  const size_t dropped = b.driver.drop_sq(Sq);
  b.driver.renew_sq(Sq);
  new_base = b.driver.queue(Sq).sq_base;
  if (!queue_op(b, QopCreateSq, Sq, new_base, Entries, Sq | (2u << 17))) return;
  std::printf("[%10llu] SQ 4 deleted and created again at %llx; %zu old commands dropped by the host\n",
              (unsigned long long)b.cycle, (unsigned long long)new_base, dropped);
  if (old_done != 0) {
    check.fail(b.cycle, "the old fetch data arrived before the create; the case was not reached");
    return;
  }

  b.phase("three fresh Reads rung on the new ring at once");
  std::set<uint16_t> fresh_cids;
  for (unsigned i = 0; i < 3; ++i) fresh_cids.insert(read(5000 + 8 * i));
  b.driver.ring_sq(Sq);
  b.run(200);
  const uint32_t rung = sq_pointers(b, Sq);
  if (rung != 3) check.fail(b.cycle, format("PTR_SQ %08x after the ring, expected head 0 and tail 3", rung));
  if (!b.run_until([&] { return old_done != 0; }, 2 * SlowRead, "the old fetch data")) return;
  std::printf("[%10llu] old fetch data returned at %llu\n", (unsigned long long)b.cycle,
              (unsigned long long)old_done);

  b.phase("exactly the fresh Reads complete, from head 0 of the new queue");
  if (!b.run_until([&] { return b.driver.outstanding(Sq) == 0; }, 60000, "the fresh Reads")) return;
  b.run(4000);
  for (uint16_t cid : fresh_cids) {
    if (completions[cid] != 1) check.fail(b.cycle, format("fresh CID %u completed %u times", cid, completions[cid]));
  }
  for (const auto& entry : completions) {
    if (old_cids.count(entry.first))
      check.fail(b.cycle, format("old CID %u of the deleted queue completed on the new SQ 4", entry.first));
    else if (!fresh_cids.count(entry.first))
      check.fail(b.cycle, format("SQ 4 completion with CID %u, which was never submitted", entry.first));
  }
  if (new_fetches.empty() || new_fetches.front().second != new_base)
    check.fail(b.cycle, format("first fetch of the new SQ 4 at slot %lld, expected slot 0",
                               new_fetches.empty() ? -1ll : (long long)((new_fetches.front().second - new_base) / 64)));
  if (!new_fetches.empty() && new_fetches.front().first < old_done)
    check.fail(b.cycle, "the new SQ 4 was fetched while the old fetch was still open");
  const uint32_t pointers = sq_pointers(b, Sq);
  if (pointers != ((3u << 16) | 3u))
    check.fail(b.cycle, format("PTR_SQ %08x after the fresh Reads, expected head 3 and tail 3", pointers));
  inflight = 0;
  b.fw.read_inflight(Sq, [&](uint32_t n) { inflight = n + 1; });
  b.run_until([&] { return inflight != 0; }, 2000, "INFLIGHT(4)");
  if (inflight - 1 != 0) check.fail(b.cycle, format("INFLIGHT(4) %u with every fresh Read done", inflight - 1));
  std::printf("[%10llu] %zu fetches of the new ring, %zu CIDs completed on SQ 4, PTR_SQ %08x\n",
              (unsigned long long)b.cycle, new_fetches.size(), completions.size(), pointers);

  b.phase("traffic on the new SQ 4");
  b.host.shape_read = nullptr;
  b.host.on_read = previous_read;
  b.host.on_read_done = previous_done;
  b.driver.on_completion = nullptr;
  Traffic t;
  t.queues = {Sq};
  t.commands = 40;
  t.depth = 8;
  run_traffic(b, t);
  finish(b);
}

}  // namespace kh
