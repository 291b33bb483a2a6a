// Fault tests: SQ fetch errors, buffer slave refusals, deleting an SQ with parked entries

#include <algorithm>
#include <map>

#include "top_common.h"

namespace kh {
namespace {

constexpr uint16_t PtrQid = 0x0050;
constexpr uint16_t PtrSq = 0x0054;
constexpr uint16_t SqHalt0 = 0x2020;
constexpr uint16_t BufErrStatus = 0x3014;
constexpr uint16_t BufErrEnable = 0x3018;
constexpr uint16_t BufSlotState = 0x3200;
constexpr unsigned FwIrqWindow3 = 1u << 11;

// First rung slot of an SQ that has not been fetched, as the host sees it
uint16_t first_unfetched(const QueueState& q) {
  uint16_t slot = q.sq_head;
  while (slot != q.sq_db_tail && q.fetched[slot]) slot = uint16_t((slot + 1) % q.sq_size);
  return slot;
}

uint32_t poll_buffer_status(Bench& b) {
  uint32_t status = 1;
  for (int i = 0; i < 100 && (status & 1); ++i) status = apb_read(b, fwreg::BufOpStatus);
  return status;
}

}  // namespace

// SLVERR on an SQ fetch in mid-traffic: the SQ halts, firmware is told, and it fetches the same entries on resume
void test_sq_fetch_error(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}, {3, 64, 64, 3, 2}};
  if (!bring_up(b, s)) return;

  Traffic t;
  t.queues = {1, 2, 3};
  t.depth = 16;
  t.commands = ~0ull;
  t.max_blocks = 32;
  Pump pump(b, t);
  std::map<uint16_t, uint64_t> fetches, completions;
  uint64_t sq2_first_fetch = 0, sq2_fetch_address = 0;
  auto read_observer = b.host.on_read;
  b.host.on_read = [&, read_observer](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    read_observer(c, id, a, n, e);
    if ((id >> 6) != 1) return;
    for (uint16_t q = 1; q <= 3; ++q) {
      const QueueState& state = b.driver.queue(q);
      if (a >= state.sq_base && a < state.sq_base + 64ull * state.sq_size) {
        ++fetches[q];
        if (q == 2 && !sq2_first_fetch) {
          sq2_first_fetch = c;
          sq2_fetch_address = a;
        }
      }
    }
  };
  b.driver.on_completion = [&](uint64_t, const Completion& c) { ++completions[c.sqid]; };

  b.phase("traffic on SQ 1 to 3");
  pump.run(8000);

  b.phase("SLVERR on the next fetch of SQ 2");
  const QueueState& sq2 = b.driver.queue(2);
  const uint64_t errors_before = b.host.injected_errors;
  const unsigned halts_before = b.fw.fetch_halts;
  b.host.errors.push_back({sq2.sq_base, 64ull * sq2.sq_size, true, false});
  bool irq_seen = false;
  if (!pump.run_until([&] { return b.host.injected_errors > errors_before; }, 100000, "a faulted fetch of SQ 2"))
    return;
  b.host.errors.clear();
  if (!pump.run_until([&] {
        irq_seen |= b.pins.apb.fw_irq;
        return b.fw.fetch_halts > halts_before;
      }, 20000, "the fetch halt event"))
    return;
  const uint32_t event = b.fw.fetch_halt_log.back();
  if ((event & 0xFF) != 2) check.fail(b.cycle, format("halt event %08x, expected SQ 2", event));
  if (!irq_seen) check.fail(b.cycle, "fw_irq_o did not rise for the halt event");
  const uint32_t halt = apb_read(b, SqHalt0);
  if (halt != (1u << 2)) check.fail(b.cycle, format("HALT(0) %08x, expected bit 2 only", halt));

  b.phase("SQ 2 halted: no fetch from it, SQ 1 and 3 keep running");
  const uint64_t sq2_fetches = fetches[2];
  const uint64_t others = completions[1] + completions[3];
  pump.run(20000);
  if (fetches[2] != sq2_fetches)
    check.fail(b.cycle, format("%llu fetches of SQ 2 while halted", (unsigned long long)(fetches[2] - sq2_fetches)));
  if (completions[1] + completions[3] <= others) check.fail(b.cycle, "SQ 1 and 3 stopped while SQ 2 was halted");
  apb_write(b, PtrQid, 2);
  const uint32_t pointers = apb_read(b, PtrSq);
  const uint16_t expected_head = first_unfetched(sq2);
  if ((pointers >> 16) != expected_head)
    check.fail(b.cycle, format("SQ 2 head %u in the pointer file after the faulted fetch, expected %u (first entry "
                               "not fetched)", pointers >> 16, expected_head));
  uint32_t inflight = 0;
  b.fw.read_inflight(2, [&](uint32_t n) { inflight = n + 1; });
  b.run_until([&] { return inflight != 0; }, 2000, "INFLIGHT(2)");
  if (b.driver.fetched_outstanding(2) != 0)
    check.fail(b.cycle, format("%zu fetched SQ 2 commands still outstanding 20000 cycles after the halt",
                               b.driver.fetched_outstanding(2)));
  else if (inflight - 1 != 0)
    check.fail(b.cycle, format("INFLIGHT(2) %u with every fetched SQ 2 command done; the faulted entries were not "
                               "consumed", inflight - 1));
  std::printf("[%10llu] SQ 2 halted with head %u and %zu entries waiting; %llu completions on SQ 1 and 3 meanwhile\n",
              (unsigned long long)b.cycle, pointers >> 16, b.driver.outstanding(2),
              (unsigned long long)(completions[1] + completions[3] - others));

  b.phase("RESUME: SQ 2 fetches the same entries again");
  sq2_first_fetch = 0;
  apb_write(b, fwreg::SqResume, 2);
  if (!pump.run_until([&] { return sq2_first_fetch != 0; }, 20000, "a fetch of SQ 2 after RESUME")) return;
  if (sq2_fetch_address != sq2.sq_base + 64ull * expected_head)
    check.fail(b.cycle, format("first fetch after RESUME at slot %llu, expected slot %u",
                               (unsigned long long)((sq2_fetch_address - sq2.sq_base) / 64), expected_head));
  if (apb_read(b, SqHalt0) != 0) check.fail(b.cycle, "HALT(0) still set after RESUME");
  pump.run(20000);
  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "all commands done");
  b.host.on_read = read_observer;
  b.driver.on_completion = nullptr;
  finish(b);
}

// Buffer slave refusals with media traffic running
void test_buf_slverr(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;

  b.phase("a firmware slot with a known beat 0");
  const uint8_t epoch = uint8_t(apb_read(b, fwreg::BufEpoch));
  apb_write(b, fwreg::SlotOp, (uint32_t(epoch) << 24) | (1u << 20) | (0x1FFu << 10));
  uint32_t status = poll_buffer_status(b);
  if (status & 7) {
    check.fail(b.cycle, format("firmware slot allocation refused, OP_STATUS %08x", status));
    return;
  }
  const unsigned slot = (status >> 8) & 0x7F;
  uint32_t pattern[8];
  for (unsigned w = 0; w < 8; ++w) {
    pattern[w] = 0x5A000000u | (slot << 8) | w;
    apb_write(b, fwreg::stage(w), pattern[w]);
  }
  apb_write(b, fwreg::BeatOp, (uint32_t(epoch) << 24) | (1u << 20) | (slot << 7));
  status = poll_buffer_status(b);
  if (status & 7) check.fail(b.cycle, format("beat command refused, OP_STATUS %08x", status));
  apb_write(b, BufErrStatus, 7);
  apb_write(b, BufErrEnable, 1);

  b.phase("refused accesses between the back end's own, with Reads and Writes running");
  Traffic t;
  t.queues = {1, 2};
  t.depth = 16;
  t.commands = 300;
  t.max_blocks = 64;
  Pump pump(b, t);
  const uint64_t answered_before = b.backend.probes_answered;
  b.backend.partial_strobe_probes = 40;
  pump.run(6000);

  struct Case {
    const char* name;
    bool write;
    uint32_t address;
    unsigned beats;
    uint32_t strobe;
  };
  const uint32_t slot_base = slot << 12;
  const Case cases[] = {
      {"read of a firmware slot", false, slot_base, 4, 0},
      {"write of a firmware slot", true, slot_base, 1, 0xFFFFFFFFu},
      {"partial write of a firmware slot", true, slot_base + 32, 1, 0x0000FFFFu},
      {"read past the metadata", false, 0x82000, 1, 0},
      {"write past the metadata", true, 0x82000, 2, 0xFFFFFFFFu},
      {"read at the top of the address space", false, 0xFFFE0, 1, 0},
      {"write in the hole above the metadata", true, 0xC0000, 1, 0xFFFFFFFFu},
  };
  unsigned issued = 0;
  for (const Case& c : cases) {
    BufferProbe p;
    p.write = c.write;
    p.address = c.address;
    p.beats = c.beats;
    p.strobe = c.strobe;
    p.data.fill(0xA5A5A5A5u);
    p.expect_error = true;
    const char* name = c.name;
    p.done = [name](uint64_t cycle, bool error, const std::vector<Beat>&) {
      std::printf("[%10llu] %s: %s\n", (unsigned long long)cycle, name, error ? "SLVERR" : "OKAY");
    };
    b.backend.probe(p);
    ++issued;
    pump.run(500);
  }
  if (!pump.run_until([&] {
        return b.backend.probes_answered >= answered_before + issued + 40 && b.backend.partial_strobe_probes == 0;
      }, 600000, "every probe answered"))
    return;
  std::printf("[%10llu] %u refused accesses and 40 partial-strobe beats into Read slots answered\n",
              (unsigned long long)b.cycle, issued);

  b.phase("error status, and the firmware slot unchanged");
  const uint32_t errors = apb_read(b, BufErrStatus);
  if (!(errors & 1)) check.fail(b.cycle, format("ERR_STATUS %08x, back-end SLVERR bit not set", errors));
  const uint32_t irq_status = apb_read(b, fwreg::FwIrqStatus);
  if (!(irq_status & FwIrqWindow3))
    check.fail(b.cycle, format("FW_IRQ_STATUS %08x, window 3 level not set with ERR_ENABLE bit 0", irq_status));
  apb_write(b, BufErrStatus, 1);
  apb_write(b, BufErrEnable, 0);
  if (apb_read(b, BufErrStatus) & 1) check.fail(b.cycle, "ERR_STATUS bit 0 not cleared by writing 1");
  for (unsigned w = 0; w < 8; ++w) apb_write(b, fwreg::stage(w), 0);
  apb_write(b, fwreg::BeatOp, (uint32_t(epoch) << 24) | (0u << 20) | (slot << 7));
  status = poll_buffer_status(b);
  if (status & 7) check.fail(b.cycle, format("beat read-back refused, OP_STATUS %08x", status));
  for (unsigned w = 0; w < 8; ++w) {
    const uint32_t word = apb_read(b, fwreg::stage(w));
    if (word != pattern[w])
      check.fail(b.cycle, format("slot %u beat 0 word %u is %08x after refused back-end writes, expected %08x", slot,
                                 w, word, pattern[w]));
  }
  b.phase("a free by a tag that does not own the slot, then by the owner");
  apb_write(b, fwreg::SlotOp, (uint32_t(epoch) << 24) | (2u << 20) | (0x1FEu << 10) | slot);
  status = poll_buffer_status(b);
  if ((status & 7) != 2)
    check.fail(b.cycle, format("free of slot %u by tag 0x1FE: OP_STATUS %08x, expected refused", slot, status));
  const uint32_t kept = apb_read(b, uint16_t(BufSlotState + 4 * slot));
  if ((kept & 7) != 5 || ((kept >> 16) & 0x1FF) != 0x1FF)
    check.fail(b.cycle, format("slot %u reads %08x after a refused free, expected FW_OWNED by 0x1FF", slot, kept));
  apb_write(b, fwreg::SlotOp, (uint32_t(epoch) << 24) | (2u << 20) | (0x1FFu << 10) | slot);
  if (poll_buffer_status(b) & 7) check.fail(b.cycle, "firmware slot free refused");
  std::printf("[%10llu] free of slot %u refused for tag 0x1FE and done for its owner\n", (unsigned long long)b.cycle,
              slot);

  b.phase("the rest of the traffic");
  b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "traffic done");
  Traffic rest = t;
  rest.commands = t.commands > pump.submitted() ? t.commands - pump.submitted() : 0;
  if (rest.commands) run_traffic(b, rest);
  finish(b);
}

// Delete SQ while entries of that SQ are fetched and wait for tags (design review case R2-1)
void test_delete_sq_parked(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 4; ++q) s.queues.push_back({q, 256, 256, q, 2});
  s.queues.push_back({5, 64, 64, 5, 2});
  if (!bring_up(b, s)) return;

  std::vector<uint64_t> sq5_completions;
  b.driver.on_completion = [&](uint64_t cycle, const Completion& c) {
    if (c.sqid == 5) sq5_completions.push_back(cycle);
  };
  auto read = [&](uint64_t lba) {
    Pending p;
    p.command.opcode = OpRead;
    p.command.nsid = 1;
    p.command.slba = lba;
    p.command.nlb = 7;
    p.command.cid = b.driver.next_cid();
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::Prp, true);
    b.driver.submit(5, std::move(p), false);
  };

  // With host AW held off no completion and no Read data is posted, so every command keeps its tag
  b.phase("host AW held off; two Reads on SQ 5, then 520 Flushes on SQ 1 to 4");
  b.host.config.aw_ready = 0.0;
  FetchWatch watch(b);
  read(100000);
  read(100008);
  b.driver.ring_sq(5);
  b.run(3000);
  for (uint16_t q = 1; q <= 4; ++q) {
    for (int i = 0; i < 130; ++i) {
      Pending p;
      p.command.opcode = OpFlush;
      p.command.nsid = 1;
      p.command.cid = b.driver.next_cid();
      b.driver.submit(q, std::move(p), false);
    }
    b.driver.ring_sq(q);
  }
  const bool filled = b.run_until([&] { return b.driver.fetched_outstanding() == 522 && watch.quiet(3000); },
                                  60000, "522 I/O entries fetched");
  print_fill(b, {1, 2, 3, 4, 5});
  if (!filled) return;

  b.phase("eight Reads on SQ 5, fetched while no tag is free");
  const uint64_t sq5_fetches = watch.of(5);
  for (int i = 0; i < 8; ++i) read(200000 + 8 * i);
  b.driver.ring_sq(5);
  if (!b.run_until([&] { return watch.of(5) > sq5_fetches && watch.quiet(2000); }, 20000, "the SQ 5 fetch")) return;
  uint32_t inflight = 0;
  b.fw.read_inflight(5, [&](uint32_t n) { inflight = n + 1; });
  b.run_until([&] { return inflight != 0; }, 2000, "INFLIGHT(5)");
  std::printf("[%10llu] SQ 5: %zu fetched and outstanding, INFLIGHT(5) %u; %zu I/O entries fetched, %llu "
              "completed\n", (unsigned long long)b.cycle, b.driver.fetched_outstanding(5), inflight - 1,
              b.driver.fetched_outstanding(), (unsigned long long)b.driver.stats.completed);
  if (b.driver.fetched_outstanding(5) != 10)
    check.fail(b.cycle, "the eight Reads were not fetched behind a full tag pool; the case was not reached");
  if (inflight - 1 != 10)
    check.fail(b.cycle, format("INFLIGHT(5) %u with ten entries fetched, expected 10", inflight - 1));

  b.phase("Delete SQ 5 taken by firmware, then the host takes AWs again");
  bool deleted = false;
  uint64_t delete_cycle = 0;
  Pending del;
  del.admin = true;
  del.command.opcode = AdmDeleteSq;
  del.command.cid = b.driver.next_cid();
  del.sqe.fill(0);
  del.sqe[0] = AdmDeleteSq;
  del.sqe[40] = 5;
  del.done = [&](const Completion& c) {
    deleted = true;
    delete_cycle = b.cycle;
    if (c.status != st::Success) check.fail(b.cycle, format("Delete SQ 5 status %s", c.status.text().c_str()));
  };
  b.driver.submit(0, std::move(del));
  b.run(4000);
  b.host.config.aw_ready = 1.0;
  if (!b.run_until([&] { return deleted; }, 800000, "Delete SQ 5 completion")) return;
  std::printf("[%10llu] Delete SQ 5 completed; %zu SQ 5 completions, the last at %llu\n",
              (unsigned long long)b.cycle, sq5_completions.size(),
              (unsigned long long)(sq5_completions.empty() ? 0 : sq5_completions.back()));
  if (sq5_completions.size() != 10)
    check.fail(b.cycle, format("%zu of the ten SQ 5 commands completed before Delete SQ 5 did",
                               sq5_completions.size()));

  b.phase("after the delete nothing completes on SQ 5 or writes its freed Read buffers");
  const uint64_t writes_before = b.host.write_bursts;
  b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "the Flushes done");
  if (sq5_completions.size() != 10 || (!sq5_completions.empty() && sq5_completions.back() > delete_cycle))
    check.fail(b.cycle, "an SQ 5 completion after Delete SQ 5");
  std::printf("[%10llu] %llu host write bursts after the delete, each checked against its owner\n",
              (unsigned long long)b.cycle, (unsigned long long)(b.host.write_bursts - writes_before));

  b.phase("Delete CQ 5, create queue 5 again and run traffic on every queue");
  b.driver.on_completion = nullptr;
  admin(b, AdmDeleteCq, 0, 5, 0, 0, st::Success);
  create_queue(b, s.queues.back());
  Traffic t;
  t.queues = {1, 2, 3, 4, 5};
  t.commands = 200;
  t.depth = 8;
  run_traffic(b, t);
  finish(b);
}

}  // namespace kh
