// kh_media clock request on a cancel and at a drain

#include <cstdio>
#include <vector>

#include "top_common.h"

namespace kh {

namespace {

constexpr unsigned MediaUnit = 7;
constexpr uint16_t BufSlotState = 0x3200;
constexpr uint16_t MediaCtxUse = 0x4000;
constexpr uint32_t ChunkBlocks512 = 8;
constexpr uint32_t ShortLatency = 300;
constexpr uint32_t LongLatency = 1500;
constexpr unsigned Phases = 8;

bool media_clock_on(const Bench& b) { return (b.pins.ctrl.clk_en >> MediaUnit) & 1; }

// Count slots that are not FREE
unsigned slots_in_use(Bench& b) {
  unsigned used = 0;
  for (unsigned slot = 0; slot < 128; ++slot) used += (apb_read(b, uint16_t(BufSlotState + 4 * slot)) & 7) != 0;
  return used;
}

Pending read_of(Bench& b, uint64_t slba, uint32_t chunks) {
  Pending p;
  p.command.opcode = OpRead;
  p.command.cid = b.driver.next_cid();
  p.command.nsid = 1;
  p.command.slba = slba;
  p.command.nlb = uint16_t(chunks * ChunkBlocks512 - 1);
  b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::Prp, true);
  return p;
}

// Reads of 4 to 8 chunks whose chunk k fails and returns last, at every scan phase
void failing_chunk_last(Bench& b) {
  Checker& check = Checker::get();
  const uint8_t codes[] = {0x01, 0x02, 0x03, 0x04, 0x3F};
  unsigned cases = 0;
  uint64_t slba = 0;
  for (uint32_t chunks = 4; chunks <= 8 && b.ok(); ++chunks) {
    b.phase(format("Reads of %u chunks, chunk k failing last", chunks));
    for (uint32_t k = 1; k + 1 < chunks && b.ok(); ++k) {
      for (unsigned phase = 0; phase < Phases && b.ok(); ++phase) {
        const uint8_t code = codes[cases % 5];
        const uint64_t first = slba + k * ChunkBlocks512;
        b.backend.errors = {{OpRead, 0, first, first + ChunkBlocks512 - 1, code}};
        b.backend.latency = [k, phase](const MediaRequest& r) {
          return r.chunk == k ? LongLatency + phase : ShortLatency + 7 * r.chunk;
        };
        Pending p = read_of(b, slba, chunks);
        const Status expected = b.model.predict(p.command, false, b.host, b.backend).status;
        Status got{};
        bool done = false;
        p.done = [&](const Completion& c) {
          got = c.status;
          done = true;
        };
        b.driver.submit(1, std::move(p));
        if (!b.run_until([&] { return done; }, 100000, "Read with a failing chunk")) return;
        if (expected == st::Success) check.fail(b.cycle, "the model expects no media error; the case was not built");
        if (got != expected)
          check.fail(b.cycle, format("%u chunks, chunk %u code %02x: status %s, expected %s", chunks, k, code,
                                     got.text().c_str(), expected.text().c_str()));
        ++cases;
        slba += chunks * ChunkBlocks512;
      }
      std::printf("[%10llu] %u chunks, chunk %u failing last: %u phases completed with the model's status\n",
                  (unsigned long long)b.cycle, chunks, k, Phases);
    }
  }
  b.backend.errors.clear();
  b.backend.latency = nullptr;
  b.run(2000);
  const unsigned used = slots_in_use(b);
  std::printf("[%10llu] %u Reads with a failing chunk, %u slots in use afterwards\n", (unsigned long long)b.cycle,
              cases, used);
  if (used) check.fail(b.cycle, format("%u slots still in use after every Read completed", used));
}

// Four long Writes hold every walker while their host reads wait, so a Read keeps its chunk 0 READY with no
// walker. Returns false when the case was not reached.
bool park_ready_read(Bench& b, uint64_t write_lba, uint64_t read_lba) {
  Checker& check = Checker::get();
  b.host.config.read_latency_min = b.host.config.read_latency_max = 480;
  for (int i = 0; i < 4; ++i) {
    Pending w;
    w.command.opcode = OpWrite;
    w.command.cid = b.driver.next_cid();
    w.command.nsid = 1;
    w.command.slba = write_lba + 256 * uint64_t(i);
    w.command.nlb = 255;
    b.driver.build_pointer(w, b.model.stream_bytes(w.command), PtrMode::Prp, false);
    b.driver.fill_write_stream(w);
    b.driver.submit(1, std::move(w), false);
  }
  b.driver.submit(1, read_of(b, read_lba, 4), false);
  b.driver.ring_sq(1);
  if (!b.run_until([&] { return b.driver.fetched_outstanding(1) == 5; }, 20000, "five entries fetched")) return false;
  // Hold the data and list reads of the Writes
  b.host.config.read_latency_min = b.host.config.read_latency_max = 30000;
  const uint64_t statuses = b.backend.statuses;
  if (!b.run_until([&] { return b.backend.statuses > statuses; }, 20000, "chunk 0 status of the Read")) return false;
  if (!b.run_until([&] { return !media_clock_on(b); }, 200, "kh_media clock off")) return false;
  b.run(16);
  if (media_clock_on(b)) {
    check.fail(b.cycle, "kh_media clock on again with its Read chunk READY; the case was not reached");
    return false;
  }
  std::printf("[%10llu] chunk 0 of the Read READY without a walker, kh_media clock off, %zu media requests open\n",
              (unsigned long long)b.cycle, b.backend.in_flight());
  return true;
}

bool enable_again(Bench& b, const Setup& s) {
  bar_write(b, RegCc, CcEnable | CcQueueSizes);
  uint32_t csts = 0;
  for (int i = 0; i < 400 && !(csts & 1); ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  if (!(csts & 1)) {
    Checker::get().fail(b.cycle, "CSTS.RDY did not rise after CC.EN was set again");
    return false;
  }
  for (const QueueSpec& q : s.queues) {
    if (!create_queue(b, q)) return false;
  }
  return true;
}

void traffic_after(Bench& b) {
  Traffic t;
  t.commands = 40;
  t.depth = 8;
  t.max_blocks = 64;
  run_traffic(b, t);
}

// A controller reset, then an FLR, each starting while kh_media is gated with a READY Read chunk
void drain_with_ready_read(Bench& b, const Setup& s) {
  Checker& check = Checker::get();
  // Firmware answers its interrupt only, because a window access wakes the unit behind it
  const uint32_t poll_interval = b.fw.poll_interval;

  b.phase("controller reset with a READY Read chunk and kh_media gated");
  b.fw.poll_interval = 1u << 30;
  if (!park_ready_read(b, 100000, 200000)) return;
  bar_write(b, RegCc, CcQueueSizes);
  b.host.config.read_latency_min = b.host.config.read_latency_max = 480;
  uint32_t csts = 1;
  for (int i = 0; i < 2000 && (csts & 1); ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  if (csts & 1) {
    check.fail(b.cycle, "CSTS.RDY did not fall");
    return;
  }
  b.run(1000);
  if (!b.host.idle()) check.fail(b.cycle, "host bursts still open after the controller reset");
  if (!b.backend.idle()) check.fail(b.cycle, "media requests still open after the controller reset");
  b.driver.discard_all(true);
  b.fw.poll_interval = poll_interval;
  unsigned used = slots_in_use(b);
  const uint32_t contexts = apb_read(b, MediaCtxUse);
  std::printf("[%10llu] controller reset done: %u slots in use, CTX_USE %08x\n", (unsigned long long)b.cycle, used,
              contexts);
  if (used || contexts) check.fail(b.cycle, "slots or media contexts left after the controller reset");
  if (!enable_again(b, s)) return;
  traffic_after(b);

  b.phase("FLR with a READY Read chunk and kh_media gated");
  b.fw.poll_interval = 1u << 30;
  if (!park_ready_read(b, 300000, 400000)) return;
  b.pins.ctrl.flr_req = true;
  b.run(8);
  b.host.config.read_latency_min = b.host.config.read_latency_max = 480;
  if (!b.run_until([&] { return b.pins.ctrl.flr_done; }, 200000, "flr_done_o")) return;
  b.pins.ctrl.flr_req = false;
  b.run(100);
  b.driver.discard_all(false);
  b.fw.poll_interval = poll_interval;
  b.irq.vectors.clear();
  b.irq.cq_vector.clear();
  b.phase("bring up again after the FLR");
  if (!bring_up(b, s)) return;
  used = slots_in_use(b);
  if (used) check.fail(b.cycle, format("%u slots in use after the FLR", used));
  traffic_after(b);
}

}  // namespace

void test_media_busy_clock(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  failing_chunk_last(b);
  if (!b.ok()) return;
  drain_with_ready_read(b, s);
  finish(b);
}

}  // namespace kh
