// Tag return after aborted Writes under load

#include <algorithm>
#include <map>
#include <set>

#include "top_common.h"

namespace kh {

namespace {

struct CommandKey {
  uint16_t sqid;
  uint16_t cid;
  bool operator<(const CommandKey& o) const { return sqid != o.sqid ? sqid < o.sqid : cid < o.cid; }
  bool operator==(const CommandKey& o) const { return sqid == o.sqid && cid == o.cid; }
};

struct AbortRecord {
  CommandKey target{0, 0};
  uint64_t go_cycle = 0;
  bool result_done = false;
  uint32_t result = 0;
  bool target_done = false;
  Status target_status;
  uint64_t entry_cycle = 0;  // completion entry of the target written
  uint64_t b_cycle = 0;      // its B response
  uint64_t returned = 0;     // first cycle at full depth from the B on
};

}  // namespace

// Saturating 4 KiB Writes with more entries rung than tags, so that the block holds every I/O tag and fills its
// fetch slots with entries that wait for one. The commands in flight are counted at the ports as I/O entries
// fetched less the entries whose completion B has arrived, which is when the tag is returned. Full depth is the
// highest count before the aborts start. After each aborted Write's completion B the count must come back to it.
void test_abort_tag_return(Bench& b) {
  constexpr uint16_t Queues = 16;
  constexpr unsigned Depth = 40;
  constexpr unsigned Aborts = 60;
  constexpr uint64_t Warm = 15000, Level = 15000, Reference = 15000, Horizon = 50000;
  constexpr unsigned IoTags = 504;
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= Queues; ++q) s.queues.push_back({q, 64, 64, q, 2});
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  set_perf_host(b);

  // Fetch one entry per grant, so that each fetch slot holds at most one entry waiting for a tag
  b.fw.set_arbitration(false, 0, 0, 0, 0);
  b.run_until([&] { return b.fw.idle(); }, 20000, "arbitration settings");
  b.fw.poll_interval = 1u << 30;
  const uint32_t epoch = apb_read(b, fwreg::CtxEpoch) & 0xFF;

  // I/O entries fetched and released at the ports
  std::map<uint64_t, uint16_t> queue_at;
  for (uint16_t q = 1; q <= Queues; ++q) queue_at[b.driver.queue(q).sq_base] = q;
  auto queue_of = [&](uint64_t address) -> uint16_t {
    auto it = queue_at.upper_bound(address);
    if (it == queue_at.begin()) return 0;
    --it;
    return address < it->first + 64ull * 64 ? it->second : 0;
  };
  uint64_t fetched = 0, released = 0;
  std::map<uint64_t, CommandKey> data_page;
  std::map<CommandKey, uint64_t> data_started;
  auto read_observer = b.host.on_read;
  b.host.on_read = [&, read_observer](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    read_observer(c, id, a, n, e);
    if ((id >> 6) == 1 && queue_of(a)) fetched += n / 2;
    if ((id >> 6) != 0) return;
    auto page = data_page.find(a & ~uint64_t(0xFFF));
    if (page != data_page.end() && !data_started.count(page->second)) data_started[page->second] = c;
  };

  // Completion bursts: their entries, counted when the B arrives
  std::vector<AbortRecord> aborts;
  int open_abort = -1;
  std::map<std::pair<uint64_t, uint8_t>, std::vector<CommandKey>> cq_bursts;
  auto write_observer = b.host.on_write;
  b.host.on_write = [&, write_observer](uint64_t c, const WriteBurst& burst) {
    write_observer(c, burst);
    if ((burst.id >> 7) == 0 || (burst.id & 0x7F) == 0) return;
    std::vector<CommandKey>& keys = cq_bursts[{burst.aw_cycle, burst.id}];
    for (size_t offset = 0; offset + 16 <= burst.data.size(); offset += 16) {
      if (!burst.mask[offset]) continue;
      const Completion entry = Completion::decode(burst.data.data() + offset);
      keys.push_back({entry.sqid, entry.cid});
      for (AbortRecord& a : aborts) {
        if (a.target == keys.back() && !a.entry_cycle) a.entry_cycle = c;
      }
    }
  };
  std::vector<uint64_t> completion_b;
  auto b_observer = b.host.on_b;
  b.host.on_b = [&, b_observer](uint64_t c, const WriteBurst& burst) {
    b_observer(c, burst);
    auto it = cq_bursts.find({burst.aw_cycle, burst.id});
    if (it == cq_bursts.end()) return;
    released += it->second.size();
    for (const CommandKey& key : it->second) {
      completion_b.push_back(c);
      for (AbortRecord& a : aborts) {
        if (a.target == key && !a.b_cycle) a.b_cycle = c;
      }
    }
    cq_bursts.erase(it);
  };
  b.driver.on_completion = [&](uint64_t, const Completion& done) {
    const CommandKey key{done.sqid, done.cid};
    data_started.erase(key);
    if (open_abort >= 0 && aborts[size_t(open_abort)].target == key) {
      aborts[size_t(open_abort)].target_done = true;
      aborts[size_t(open_abort)].target_status = done.status;
    }
  };

  // Commands in flight every cycle, and the cycle at which each aborted command's tag came back
  uint64_t full_depth = 0, peak = 0;
  b.on_step = [&] {
    const uint64_t level = fetched - released;
    peak = std::max(peak, level);
    if (!full_depth || level < full_depth) return;
    for (AbortRecord& a : aborts) {
      if (a.b_cycle && !a.returned) a.returned = b.cycle;
    }
  };

  // Keep every queue at its depth of 4 KiB Writes
  Traffic t;
  t.write = 100;
  t.read = 0;
  t.nsid = 2;
  t.min_blocks = t.max_blocks = 1;
  t.lba_span = 1u << 19;
  t.modes = {PtrMode::Prp};
  uint64_t next_lba = 0;
  bool submitting = true;
  auto step = [&] {
    for (uint16_t q = 1; q <= Queues && submitting; ++q) {
      while (b.driver.outstanding(q) < Depth && !b.driver.sq_full(q)) {
        Pending p;
        if (!make_command(b, t, next_lba, p)) break;
        data_page[p.command.dptr1 & ~uint64_t(0xFFF)] = {q, p.command.cid};
        b.driver.submit(q, std::move(p), false);
      }
      b.driver.ring_sq(q);
    }
    b.step();
  };
  auto run = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && b.ok(); ++i) step();
  };

  b.phase("4 KiB Writes, 40 deep on 16 queues, one entry per fetch");
  run(Warm);
  peak = 0;
  run(Level);
  full_depth = peak;
  std::printf("[%10llu] full depth: at most %llu I/O entries fetched and not released by a completion B\n",
              (unsigned long long)b.cycle, (unsigned long long)full_depth);
  if (full_depth <= IoTags)
    check.fail(b.cycle, format("at most %llu entries in flight, so the %u I/O tags never ran out",
                               (unsigned long long)full_depth, IoTags));

  // Reference: the return to full depth after completions without an abort
  completion_b.clear();
  std::vector<uint64_t> at_full;
  std::function<void()> level_observer = b.on_step;
  b.on_step = [&] {
    level_observer();
    if (fetched - released >= full_depth) at_full.push_back(b.cycle);
  };
  run(Reference);
  uint64_t reference_worst = 0;
  size_t reference_open = 0;
  // A level seen at cycle c + 1 is the first one after a B at c. Leave out the Bs of the last 1,000 cycles.
  const uint64_t reference_end = b.cycle;
  size_t reference_count = 0;
  for (uint64_t c : completion_b) {
    if (c + 1000 > reference_end) continue;
    ++reference_count;
    auto it = std::lower_bound(at_full.begin(), at_full.end(), c + 1);
    if (it == at_full.end()) {
      ++reference_open;
      continue;
    }
    reference_worst = std::max(reference_worst, *it - c);
  }
  std::printf("[%10llu] reference: %zu completion B responses without an abort, full depth again within %llu cycles "
              "of each (%zu not again before the end of the window), full depth in %zu of the %llu cycles\n",
              (unsigned long long)b.cycle, reference_count, (unsigned long long)reference_worst, reference_open,
              at_full.size(), (unsigned long long)Reference);
  b.on_step = level_observer;

  // One abort at a time, aimed at a Write whose data reads have started
  b.phase("aborts of Writes in flight every 200 to 500 cycles");
  uint64_t next_abort = b.cycle;
  std::set<CommandKey> targeted;
  std::function<void(uint64_t, uint32_t, bool)> poll = [&](uint64_t, uint32_t value, bool error) {
    if (error) check.fail(b.cycle, "PSLVERR on ABORT_RESULT");
    if (value & 2) {
      b.apb.read(fwreg::AbortResult, poll);
      return;
    }
    aborts[size_t(open_abort)].result = value;
    aborts[size_t(open_abort)].result_done = true;
  };
  while (aborts.size() < Aborts || open_abort >= 0) {
    if (!b.ok()) break;
    if (open_abort >= 0) {
      AbortRecord& a = aborts[size_t(open_abort)];
      if (a.result_done && a.target_done) {
        open_abort = -1;
        next_abort = b.cycle + b.rng.range(200, 500);
      }
    } else if (b.cycle >= next_abort) {
      std::vector<CommandKey> candidates;
      for (const auto& entry : data_started) {
        if (!targeted.count(entry.first)) candidates.push_back(entry.first);
      }
      if (!candidates.empty()) {
        AbortRecord a;
        a.target = candidates[b.rng.below(uint32_t(candidates.size()))];
        targeted.insert(a.target);
        if (b.driver.allow_status(a.target.sqid, a.target.cid, st::AbortRequested)) {
          aborts.push_back(a);
          open_abort = int(aborts.size() - 1);
          b.apb.write(fwreg::AbortId, (uint32_t(a.target.cid) << 16) | a.target.sqid);
          const size_t index = aborts.size() - 1;
          b.apb.write(fwreg::AbortGo, epoch, [&, index](uint64_t c, uint32_t, bool) { aborts[index].go_cycle = c; });
          b.apb.read(fwreg::AbortResult, poll);
        }
      }
    }
    step();
  }

  b.phase("traffic goes on after the last abort");
  run(Horizon);
  submitting = false;
  b.on_step = nullptr;
  b.run_until([&] { return b.driver.outstanding() == 0; }, 2000000, "all commands complete");

  // Judge each abort against its ABORT_RESULT, and its tag's return
  unsigned cancelled = 0, not_aborted = 0, never_returned = 0;
  uint64_t worst = 0;
  double sum = 0;
  unsigned returned = 0;
  for (const AbortRecord& a : aborts) {
    const bool reported_not = (a.result >> 2) & 1;
    const bool target_aborted = a.target_status == st::AbortRequested;
    const bool entry_first = a.entry_cycle && a.entry_cycle <= a.go_cycle;
    if (!reported_not && !target_aborted && !entry_first)
      check.fail(b.cycle, format("abort of SQ %u CID %u reported aborted (result %08x), but the command completed "
                                 "with %s",
                                 a.target.sqid, a.target.cid, a.result, a.target_status.text().c_str()));
    if (reported_not && target_aborted)
      check.fail(b.cycle, format("abort of SQ %u CID %u reported not aborted (result %08x), but the command completed "
                                 "with Command Abort Requested",
                                 a.target.sqid, a.target.cid, a.result));
    cancelled += target_aborted;
    not_aborted += reported_not;
    if (!a.b_cycle) {
      check.fail(b.cycle, format("abort of SQ %u CID %u: no completion B seen", a.target.sqid, a.target.cid));
      continue;
    }
    if (!a.returned) {
      ++never_returned;
      continue;
    }
    const uint64_t wait = a.returned - a.b_cycle;
    worst = std::max(worst, wait);
    sum += double(wait);
    ++returned;
  }
  std::printf("[%10llu] %zu aborts: %u completed with Command Abort Requested, %u reported not aborted\n",
              (unsigned long long)b.cycle, aborts.size(), cancelled, not_aborted);
  std::printf("[%10llu] MEASURE return to full depth (%llu in flight) after the completion B of an aborted Write: "
              "%u of %zu returned while traffic ran, worst %llu cycles, mean %.0f; %u not returned in the %llu cycles "
              "of traffic after the last abort; no bound is specified\n",
              (unsigned long long)b.cycle, (unsigned long long)full_depth, returned, aborts.size(),
              (unsigned long long)worst, returned ? sum / returned : 0.0, never_returned,
              (unsigned long long)Horizon);
  if (aborts.size() < Aborts) check.fail(b.cycle, format("only %zu aborts issued", aborts.size()));
  if (cancelled < Aborts / 2)
    check.fail(b.cycle, format("only %u of %zu aborts cancelled their Write", cancelled, aborts.size()));
  if (never_returned)
    check.fail(b.cycle, format("%u aborted commands left the block below full depth until the traffic stopped",
                               never_returned));
  b.host.on_read = read_observer;
  b.host.on_write = write_observer;
  b.host.on_b = b_observer;
  b.driver.on_completion = nullptr;
  finish(b);
}

}  // namespace kh
