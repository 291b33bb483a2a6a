// Fill tests: how far mixed traffic fills the block while its output is held

#include "top_common.h"

namespace kh {
namespace {

constexpr uint16_t MediaCtxUse = 0x4000;
constexpr uint16_t MediaOutstanding = 0x401C;
constexpr uint16_t MediaReadSlots = 0x4020;
constexpr uint16_t BufClassCount = 0x3010;
constexpr unsigned FillQueues = 8;
constexpr unsigned FillPerQueue = 80;
constexpr unsigned IoTags = 504;
constexpr unsigned ReadContexts = 24;
constexpr unsigned OtherContexts = 24;
constexpr unsigned MediaContexts = 32;
constexpr unsigned FetchQuiet = 6000;

// What the block holds once fetching has stopped
struct FillState {
  size_t fetched = 0;
  unsigned inflight = 0;
  unsigned read_contexts = 0;
  unsigned other_contexts = 0;
  unsigned media_outstanding = 0;
  unsigned media_read_slots = 0;
  unsigned read_slots = 0;
  unsigned write_slots = 0;
  size_t tagged = 0;
};

FillState read_fill(Bench& b) {
  FillState s;
  s.fetched = b.driver.fetched_outstanding();
  for (unsigned q = 1; q <= FillQueues; ++q) s.inflight += apb_read(b, fwreg::sq_inflight(q)) & 0x3FF;
  const uint32_t contexts = apb_read(b, MediaCtxUse);
  s.read_contexts = contexts & 0xFF;
  s.other_contexts = (contexts >> 8) & 0xFF;
  s.media_outstanding = apb_read(b, MediaOutstanding);
  s.media_read_slots = apb_read(b, MediaReadSlots);
  const uint32_t classes = apb_read(b, BufClassCount);
  s.read_slots = classes & 0xFF;
  s.write_slots = (classes >> 8) & 0xFF;
  s.tagged = b.driver.tagged_outstanding();
  std::printf("[%10llu] fetching stopped: %zu I/O entries fetched and outstanding (INFLIGHT sum %u); media "
              "contexts %u Read and %u other, %u requests outstanding, %u read slots held by the media unit; "
              "buffer slots %u read and %u write; %zu commands have named their tag in a media request\n",
              (unsigned long long)b.cycle, s.fetched, s.inflight, s.read_contexts, s.other_contexts,
              s.media_outstanding, s.media_read_slots, s.read_slots, s.write_slots, s.tagged);
  return s;
}

// Submit FillPerQueue 4 KiB Reads and Writes on every queue, ring once per queue and wait until fetching stops
bool fill(Bench& b, uint64_t& lba, FillState& state) {
  Traffic t;
  t.nsid = 2;
  t.read = 50;
  t.write = 50;
  t.min_blocks = t.max_blocks = 1;
  t.commands = 0;
  FetchWatch watch(b);
  for (uint16_t q = 1; q <= FillQueues; ++q) {
    for (unsigned i = 0; i < FillPerQueue; ++i) {
      Pending p;
      if (!make_command(b, t, lba, p)) {
        Checker::get().fail(b.cycle, "no free LBA range for a fill command");
        return false;
      }
      b.driver.submit(q, std::move(p), false);
    }
    b.driver.ring_sq(q);
  }
  if (!b.run_until([&] { return watch.entries() > 0 && watch.quiet(FetchQuiet); }, 200000, "fetching to stop"))
    return false;
  state = read_fill(b);
  return true;
}

// Fetching may stop only with every I/O tag held, and the media contexts stay within their caps
void check_fill(Bench& b, const FillState& s, const char* what) {
  Checker& check = Checker::get();
  if (s.fetched > IoTags) {
    std::printf("[%10llu] %s: every I/O tag is held (%zu entries fetched, the rest wait in the fetch slots)\n",
                (unsigned long long)b.cycle, what, s.fetched);
  } else {
    check.fail(b.cycle, format("%s: fetching stopped with %zu I/O entries fetched, so fewer than %u I/O tags are "
                               "held (media contexts %u Read, %u other)",
                               what, s.fetched, IoTags, s.read_contexts, s.other_contexts));
  }
  if (s.read_contexts > ReadContexts || s.other_contexts > OtherContexts ||
      s.read_contexts + s.other_contexts > MediaContexts)
    check.fail(b.cycle, format("%s: media contexts %u Read and %u other, above %u, %u or %u in all", what,
                               s.read_contexts, s.other_contexts, ReadContexts, OtherContexts, MediaContexts));
}

// Every command completes once the hold is gone, checked against the model by the driver
bool drain_all(Bench& b, const char* what) {
  const bool done = b.run_until([&] { return b.driver.outstanding() == 0; }, 1500000, what);
  std::printf("[%10llu] %llu commands completed so far\n", (unsigned long long)b.cycle,
              (unsigned long long)b.driver.stats.completed);
  return done;
}

}  // namespace

// Mixed 4 KiB Reads and Writes on eight queues, first with the host AW channel held off, then with the back end
// at 120 us
void test_tag_fill_mixed(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= FillQueues; ++q) s.queues.push_back({q, 128, 256, q, 2});
  if (!bring_up(b, s)) return;
  uint64_t lba = 0;

  b.phase("640 Reads and Writes on eight queues with the host AW channel held off");
  b.host.config.aw_ready = 0.0;
  FillState held;
  if (!fill(b, lba, held)) return;
  check_fill(b, held, "host AW held off");
  b.phase("host AW channel released");
  b.host.config.aw_ready = 1.0;
  if (!drain_all(b, "every command of the AW phase complete")) return;

  b.phase("640 Reads and Writes on eight queues with the back end at 120 us");
  const uint32_t slow = 120 * CyclesPerMicrosecond;
  const BackendConfig normal = b.backend.config;
  b.backend.config.latency_min = b.backend.config.latency_max = slow;
  FillState late;
  if (!fill(b, lba, late)) return;
  check_fill(b, late, "back end at 120 us");
  b.phase("back end back at 1 to 4 us for new requests");
  b.backend.config = normal;
  if (!drain_all(b, "every command of the back-end phase complete")) return;
  finish(b);
}

namespace {

#ifdef KH_SMALL_BUILD
constexpr unsigned MixedIoTags = 24;
constexpr unsigned MixedSlots = 16;
#else
constexpr unsigned MixedIoTags = 504;
constexpr unsigned MixedSlots = 128;
#endif
constexpr uint16_t MixedQueues = 4;
constexpr uint64_t MixedSample = 1000;

}  // namespace

// Mixed Reads and Writes on four queues with every I/O tag held and the buffer full, for each block size. The
// driver checks every completion and every data byte against the model; the sampled tag and slot peaks show
// that the run reached full depth.
void test_mixed_full(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= MixedQueues; ++q) s.queues.push_back({q, 64, 64, q, 2});
  if (!bring_up(b, s)) return;
  set_perf_host(b);
  Checker& check = Checker::get();
  uint64_t lba = 0;
  for (uint32_t ns = 1; ns <= 2 && b.ok(); ++ns) {
    b.phase(ns == 1 ? "Reads and Writes of 1 to 64 blocks of 512 B, 16 per queue"
                    : "Reads and Writes of 1 to 16 blocks of 4 KiB, 16 per queue");
    Traffic t;
    t.queues.clear();
    for (uint16_t q = 1; q <= MixedQueues; ++q) t.queues.push_back(q);
    t.depth = 16;
    t.commands = 240;
    t.read = 50;
    t.write = 50;
    t.nsid = ns;
    t.max_blocks = ns == 1 ? 64 : 16;
    t.lba_base = lba;
    t.lba_span = 1u << 16;
    lba += t.lba_span;
    Pump pump(b, t);
    size_t peak_tags = 0;
    unsigned peak_slots = 0;
    unsigned peak_reads = 0;
    unsigned peak_writes = 0;
    uint64_t next_sample = b.cycle + MixedSample;
    const uint64_t completed = b.driver.stats.completed;
    const uint64_t end = b.cycle + 4000000;
    while (b.ok() && (pump.submitted() < t.commands || b.driver.outstanding() != 0)) {
      if (b.cycle >= end) {
        check.fail(b.cycle, "watchdog: mixed traffic did not complete");
        return;
      }
      pump.step();
      peak_tags = std::max(peak_tags, std::min<size_t>(b.driver.fetched_outstanding(), MixedIoTags));
      if (b.cycle >= next_sample) {
        const uint32_t classes = apb_read(b, BufClassCount);
        const unsigned reads = classes & 0xFF;
        const unsigned writes = (classes >> 8) & 0xFF;
        const unsigned fw = (classes >> 16) & 0xFF;
        peak_slots = std::max(peak_slots, reads + writes + fw);
        peak_reads = std::max(peak_reads, reads);
        peak_writes = std::max(peak_writes, writes);
        next_sample = b.cycle + MixedSample;
      }
    }
    if (!b.ok()) return;
    std::printf("[%10llu] %llu commands completed; peaks: %zu of %u I/O tags fetched, %u of %u slots in use (%u read, "
                "%u write)\n",
                (unsigned long long)b.cycle, (unsigned long long)(b.driver.stats.completed - completed), peak_tags,
                MixedIoTags, peak_slots, MixedSlots, peak_reads, peak_writes);
    if (b.driver.stats.completed - completed != t.commands)
      check.fail(b.cycle, format("%llu commands completed of %llu submitted",
                                 (unsigned long long)(b.driver.stats.completed - completed),
                                 (unsigned long long)t.commands));
    if (peak_tags < MixedIoTags)
      check.fail(b.cycle, format("at most %zu I/O entries outstanding, so the %u I/O tags were never all held",
                                 peak_tags, MixedIoTags));
    // The held slot of port 0 is not counted, so a full buffer shows one slot less
    if (peak_slots + 1 < MixedSlots)
      check.fail(b.cycle, format("at most %u slots in use, so the buffer of %u slots never filled", peak_slots,
                                 MixedSlots));
  }
  finish(b);
}

}  // namespace kh
