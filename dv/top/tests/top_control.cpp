// Controller state tests: disable, shutdown, epochs, quiesce, test enable

#include <algorithm>

#include "top_common.h"

namespace kh {
namespace {

constexpr uint32_t CstsRdy = 1;
constexpr uint32_t ShnNormal = 1u << 14;
constexpr uint32_t ShnAbrupt = 2u << 14;
constexpr uint16_t AdmState = 0x104C;
constexpr uint16_t CtxOpStatusStale = 0x07;
constexpr uint16_t PtrQid = 0x0050;
constexpr uint16_t PtrSq = 0x0054;
constexpr uint16_t FwId = 0x0000;
constexpr uint16_t CtrlAckShutdown = 4;
constexpr uint16_t SlotState = 0x3200;

uint32_t shst(uint32_t csts) { return (csts >> 2) & 3; }

// Poll CSTS until (CSTS & mask) == value
bool wait_csts(Bench& b, uint32_t mask, uint32_t value, unsigned polls, const char* what) {
  for (unsigned i = 0; i < polls; ++i) {
    if ((bar_read(b, RegCsts) & mask) == value) return true;
    b.run(32);
  }
  Checker::get().fail(b.cycle, format("CSTS: %s not seen", what));
  return false;
}

void submit_aer(Bench& b) {
  Pending aer;
  aer.admin = true;
  aer.any_status = true;
  aer.command.cid = b.driver.next_cid();
  aer.command.opcode = AdmAer;
  aer.sqe.fill(0);
  aer.sqe[0] = AdmAer;
  b.driver.submit(0, std::move(aer));
}

// Clear CC.EN and wait for CSTS.RDY to fall; the firmware responder acknowledges the reset event
bool disable(Bench& b) {
  bar_write(b, RegCc, CcQueueSizes);
  const bool fell = wait_csts(b, CstsRdy, 0, 4000, "RDY falling after CC.EN cleared");
  b.driver.discard_all(true);
  return fell;
}

bool enable_again(Bench& b, const Setup& s) {
  bar_write(b, RegCc, CcEnable | CcQueueSizes | (s.wrr ? CcWrr : 0));
  if (!wait_csts(b, CstsRdy, CstsRdy, 400, "RDY after CC.EN set")) return false;
  for (const QueueSpec& q : s.queues) {
    if (!create_queue(b, q)) return false;
  }
  return true;
}

// Firmware slot allocation through window 3; returns the slot or -1
int allocate_slot(Bench& b, uint8_t epoch, uint16_t owner) {
  apb_write(b, fwreg::SlotOp, (uint32_t(epoch) << 24) | (1u << 20) | (uint32_t(owner & 0x1FF) << 10));
  uint32_t status = 1;
  for (int i = 0; i < 100 && (status & 1); ++i) status = apb_read(b, fwreg::BufOpStatus);
  if (status & 7) {
    Checker::get().fail(b.cycle, format("firmware slot allocation refused, OP_STATUS %08x", status));
    return -1;
  }
  return int((status >> 8) & 0x7F);
}

// Write a window 3 slot or beat command and return OP_STATUS once it is no longer busy
uint32_t buffer_command(Bench& b, uint16_t address, uint32_t value) {
  apb_write(b, address, value);
  uint32_t status = 1;
  for (int i = 0; i < 100 && (status & 1); ++i) status = apb_read(b, fwreg::BufOpStatus);
  return status;
}

// Every window operation carrying the epoch from before a clear must be refused as stale
void check_stale(Bench& b, uint8_t old_ctx, uint8_t old_buf, uint16_t tag, int slot) {
  Checker& check = Checker::get();
  apb_write(b, fwreg::CtxOpStatus, 0xFF);

  struct Go {
    const char* name;
    uint16_t address;
    uint32_t stale_bit;
  };
  apb_write(b, fwreg::CplTag, tag);
  apb_write(b, fwreg::CplDw0, 0);
  apb_write(b, fwreg::CplStatus, 0);
  apb_write(b, fwreg::XferCtrl, tag | (uint32_t(std::max(slot, 0)) << 16) | (1u << 24));
  apb_write(b, fwreg::XferLen, 512);
  apb_write(b, fwreg::AbortId, 1u | (0x1234u << 16));
  for (const Go& go : {Go{"CPL_GO", fwreg::CplGo, 1u << 0}, Go{"XFER_GO", fwreg::XferGo, 1u << 1},
                       Go{"ABORT_GO", fwreg::AbortGo, 1u << 2}}) {
    apb_write(b, go.address, old_ctx);
    b.run(64);
    const uint32_t status = apb_read(b, fwreg::CtxOpStatus);
    std::printf("[%10llu] %s with epoch %u: OP_STATUS %02x\n", (unsigned long long)b.cycle, go.name, old_ctx, status);
    if (!(status & go.stale_bit))
      check.fail(b.cycle, format("%s with the stale epoch %u: OP_STATUS %02x, stale bit %x not set", go.name, old_ctx,
                                 status, go.stale_bit));
    apb_write(b, fwreg::CtxOpStatus, 0xFF);
  }

  // Slot free, allocation and beat command in window 3
  struct BufferOp {
    const char* name;
    uint16_t address;
    uint32_t value;
  };
  const uint32_t epoch = uint32_t(old_buf) << 24;
  const uint32_t slot_bits = uint32_t(std::max(slot, 0));
  for (const BufferOp& op : {BufferOp{"slot free", fwreg::SlotOp, epoch | (2u << 20) | slot_bits},
                             BufferOp{"slot allocation", fwreg::SlotOp, epoch | (1u << 20) | (uint32_t(tag) << 10)},
                             BufferOp{"beat command", fwreg::BeatOp, epoch | (1u << 20) | (slot_bits << 7)}}) {
    const uint32_t status = buffer_command(b, op.address, op.value);
    std::printf("[%10llu] window 3 %s with epoch %u: OP_STATUS %08x\n", (unsigned long long)b.cycle, op.name, old_buf,
                status);
    if ((status & 7) != 6)
      check.fail(b.cycle, format("window 3 %s with the stale epoch %u: OP_STATUS %08x, expected refused as stale",
                                 op.name, old_buf, status));
  }
  if (slot >= 0) {
    const uint32_t state = apb_read(b, uint16_t(SlotState + 4 * slot));
    if (state & 7) check.fail(b.cycle, format("slot %d state %u after the clear, expected FREE", slot, state & 7));
  }
}

}  // namespace

// Disable with every I/O tag and every admin tag held
void test_disable_full(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 4; ++q) s.queues.push_back({q, 256, 256, q, 2});
  if (!bring_up(b, s)) return;

  b.phase("eight Asynchronous Event Requests parked with firmware");
  for (int i = 0; i < 8; ++i) submit_aer(b);
  b.run_until([&] { return b.fw.held_aer_tags().size() == 8; }, 60000, "eight held admin commands");
  const uint32_t admin_state = apb_read(b, AdmState);
  if ((admin_state & 0xFF) != 0xFF)
    check.fail(b.cycle, format("ADM_STATE %08x with eight admin commands held, expected bits 7:0 all set",
                               admin_state));

  // Commands with host data stop the block from taking entries well before its tags run out, so the pool is
  // filled with Flush and Write Zeroes, whose completions wait for the held-off AW
  b.phase("560 Flush and Write Zeroes commands on four queues with host AW held off, so that no completion is posted");
  b.host.config.aw_ready = 0.0;
  FetchWatch watch(b);
  Traffic t;
  t.read = 0;
  t.write = 0;
  t.flush = 50;
  t.zeroes = 50;
  t.max_blocks = 64;
  t.commands = 0;
  uint64_t lba = 0;
  const uint64_t completed_before = b.driver.stats.completed;
  for (uint16_t q = 1; q <= 4; ++q) {
    for (int i = 0; i < 140; ++i) {
      Pending p;
      if (make_command(b, t, lba, p)) b.driver.submit(q, std::move(p), false);
    }
    b.driver.ring_sq(q);
  }
  const bool filled = b.run_until([&] { return b.driver.fetched_outstanding() > 504 && watch.quiet(3000); }, 60000,
                                  "more than 504 I/O entries fetched");
  print_fill(b, {1, 2, 3, 4});
  if (!filled) return;
  std::printf("[%10llu] %zu I/O entries fetched, none completed; with more than 504 fetched every I/O tag is held, "
              "and 8 admin tags are held\n", (unsigned long long)b.cycle, b.driver.fetched_outstanding());
  if (b.driver.stats.completed != completed_before)
    check.fail(b.cycle, "a command completed before the disable; the full tag pool is not shown");

  b.phase("CC.EN to 0 with 512 commands in flight; the test answers the reset event");
  b.run_until([&] { return b.fw.idle(); }, 20000, "firmware idle");
  b.fw_polling = false;
  bar_write(b, RegCc, CcQueueSizes);
  const uint64_t disable_cycle = b.cycle;
  // A presented AW stays valid until taken, so the host must take it for the drain to end
  b.host.config.aw_ready = 1.0;
  const uint64_t cq_writes_before = b.host.write_bursts;

  // Poll CSTS and the drain state together until the reset event waits for its acknowledge
  bool acknowledge_state = false;
  uint64_t polls = 0;
  while (!acknowledge_state && b.ok()) {
    bool csts_done = false, pm_done = false;
    uint32_t csts = 0, pm = 0;
    b.bar.read32(RegCsts, [&](uint64_t, uint32_t v) {
      csts = v;
      csts_done = true;
    });
    b.apb.read(fwreg::PmStatus, [&](uint64_t, uint32_t v, bool) {
      pm = v;
      pm_done = true;
    });
    if (!b.run_until([&] { return csts_done && pm_done; }, 2000, "CSTS and PM_STATUS")) return;
    if (!(csts & CstsRdy)) {
      check.fail(b.cycle, format("CSTS.RDY fell before the reset event was acknowledged (PM_STATUS %08x)", pm));
      break;
    }
    acknowledge_state = ((pm >> 8) & 7) == 2;
    if (++polls > 40000) {
      check.fail(b.cycle, format("drain did not reach its acknowledge state, PM_STATUS %08x", pm));
      return;
    }
  }
  std::printf("[%10llu] drain waits for its acknowledge after %llu cycles; %llu host write bursts since CC.EN fell\n",
              (unsigned long long)b.cycle, (unsigned long long)(b.cycle - disable_cycle),
              (unsigned long long)(b.host.write_bursts - cq_writes_before));
  if (!b.backend.idle())
    check.fail(b.cycle, format("%zu media requests without a status at the drain's acknowledge",
                               b.backend.in_flight()));
  if (!b.host.idle()) check.fail(b.cycle, "host bursts still open at the drain's acknowledge");

  b.phase("acknowledge, then BAR0 and APB in the first cycle after it, CSTS polled back to back");
  bool ack_done = false;
  b.apb.write(fwreg::ResetAck, 1, [&](uint64_t, uint32_t, bool) { ack_done = true; });
  b.run_until([&] { return ack_done; }, 2000, "RESET_ACK write");
  bool id_done = false, vs_done = false;
  uint32_t id = 0, vs = 0;
  bool id_error = true;
  b.apb.read(FwId, [&](uint64_t, uint32_t v, bool e) {
    id = v;
    id_error = e;
    id_done = true;
  });
  b.bar.read32(RegVs, [&](uint64_t, uint32_t v) {
    vs = v;
    vs_done = true;
  });
  b.run_until([&] { return id_done && vs_done; }, 2000, "accesses in the first cycle after the acknowledge");
  if (vs != 0x00010400) check.fail(b.cycle, format("VS %08x in the first cycle after the acknowledge", vs));
  if (id_error || id != 0x4B480100)
    check.fail(b.cycle, format("window 0 ID %08x (PSLVERR %d) in the first cycle after the acknowledge", id, id_error));

  uint64_t fell_at = 0;
  for (int i = 0; i < 4000 && !fell_at && b.ok(); ++i) {
    bool done = false;
    b.bar.read32(RegCsts, [&](uint64_t c, uint32_t v) {
      if (!(v & CstsRdy)) fell_at = c;
      done = true;
    });
    b.run_until([&] { return done; }, 2000, "CSTS read");
  }
  if (!fell_at) {
    check.fail(b.cycle, "CSTS.RDY did not fall after the acknowledge");
    return;
  }

  b.phase("first access after CSTS.RDY fell, and no host access afterwards");
  const uint64_t reads_at_fall = b.host.read_bursts;
  const uint64_t writes_at_fall = b.host.write_bursts;
  vs_done = id_done = false;
  b.bar.read32(RegCsts, [&](uint64_t, uint32_t v) {
    vs = v;
    vs_done = true;
  });
  b.apb.read(fwreg::PmStatus, [&](uint64_t, uint32_t, bool e) {
    id_error = e;
    id_done = true;
  });
  b.run_until([&] { return id_done && vs_done; }, 2000, "accesses after CSTS.RDY fell");
  if (id_error) check.fail(b.cycle, "PSLVERR on PM_STATUS after CSTS.RDY fell");
  for (int i = 0; i < 6000 && b.ok(); ++i) {
    b.step();
    if (b.pins.host.awvalid || b.pins.host.arvalid) {
      check.fail(b.cycle, format("host %s %llu cycles after CSTS.RDY fell", b.pins.host.awvalid ? "AW" : "AR",
                                 (unsigned long long)(b.cycle - fell_at)));
      break;
    }
  }
  if (b.host.read_bursts != reads_at_fall || b.host.write_bursts != writes_at_fall)
    check.fail(b.cycle, "host bursts issued after CSTS.RDY fell");
  std::printf("[%10llu] CSTS.RDY fell %llu cycles after CC.EN was cleared\n", (unsigned long long)b.cycle,
              (unsigned long long)(fell_at - disable_cycle));

  b.phase("enable again and run traffic");
  b.driver.discard_all(true);
  b.fw.reset();
  b.fw_polling = true;
  if (!enable_again(b, s)) return;
  Traffic again;
  again.queues = {1, 2, 3, 4};
  again.commands = 200;
  again.depth = 16;
  run_traffic(b, again);
  finish(b);
}

namespace {

constexpr uint16_t MediaCtxUse = 0x4000;
constexpr uint16_t MediaReqCount = 0x4004;
constexpr uint16_t PmUnitBusy = 0x7014;
constexpr unsigned ParkedReadWrite = 4;
constexpr unsigned ParkedSingle = 4;
constexpr uint32_t ParkedBlocks = 8;
// CAP.TO allows 10 s, which no simulation reaches. The drain here waits for one media request and the reset
// event's acknowledge, so the test requires the end within 100 us of the disable or the FLR request.
constexpr uint64_t DrainBound = 100 * CyclesPerMicrosecond;

// Submit count commands of one mix on a queue and ring once
bool submit_mix(Bench& b, uint16_t queue, const Traffic& t, unsigned count, uint64_t& lba) {
  for (unsigned i = 0; i < count; ++i) {
    Pending p;
    if (!make_command(b, t, lba, p)) {
      Checker::get().fail(b.cycle, "no free LBA range for a command");
      return false;
    }
    b.driver.submit(queue, std::move(p), false);
  }
  b.driver.ring_sq(queue);
  return true;
}

void print_drain_state(Bench& b) {
  const uint32_t pm = apb_read(b, fwreg::PmStatus);
  const uint32_t busy = apb_read(b, PmUnitBusy);
  std::printf("[%10llu] PM_STATUS %08x (drain state %u), UNIT_BUSY %03x, CSTS %08x, %zu media requests open\n",
              (unsigned long long)b.cycle, pm, (pm >> 8) & 7, busy & 0x3FF, bar_read(b, RegCsts),
              b.backend.in_flight());
}

// Release the FLR or re-enable after a drain, and create the I/O queues again
bool restart_after_drain(Bench& b, const Setup& s, bool flr) {
  if (flr) {
    b.pins.ctrl.flr_req = false;
    b.run(16);
    b.driver.discard_all(false);
    b.phase("bring up again after the FLR");
    b.irq.vectors.clear();
    b.irq.cq_vector.clear();
    return bring_up(b, s);
  }
  b.driver.discard_all(true);
  b.phase("enable again and create the I/O queues");
  return enable_again(b, s);
}

// CC.EN to 0 (or an FLR) while Flush and Write Zeroes jobs wait in kh_cmdctx. The back end holds its request
// ready low, so kh_media's issue queue fills with the slot answers of Reads and the fills of Writes. kh_media
// can then take one Flush or Write Zeroes job into its single-job register, and no more. The drain must still
// end.
void test_parked_flush(Bench& b, bool flr, bool writes) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  uint64_t lba = 0;

  b.phase(writes ? "media request ready held low, 4 Reads and 4 Writes of 8 blocks of 4 KiB on SQ 1"
                 : "media request ready held low, 8 Reads of 8 blocks of 4 KiB on SQ 1");
  b.backend.config.req_ready = 0.0;
  Traffic t;
  t.nsid = 2;
  t.min_blocks = t.max_blocks = ParkedBlocks;
  t.commands = 0;
  t.read = 100;
  t.write = 0;
  if (!submit_mix(b, 1, t, ParkedReadWrite, lba)) return;
  if (writes) {
    t.read = 0;
    t.write = 100;
  }
  if (!submit_mix(b, 1, t, ParkedReadWrite, lba)) return;
  const unsigned reads = writes ? ParkedReadWrite : 2 * ParkedReadWrite;
  const unsigned others = writes ? ParkedReadWrite : 0;
  if (!b.run_until([&] { return b.driver.fetched_outstanding() == 2 * ParkedReadWrite; }, 40000,
                   "Reads and Writes fetched"))
    return;
  // Wait for the Write data, so the fills back up behind the held request
  b.run(20000);
  const uint32_t contexts = apb_read(b, MediaCtxUse);
  std::printf("[%10llu] CTX_USE %08x, %llu media requests taken by the back end\n", (unsigned long long)b.cycle,
              contexts, (unsigned long long)b.backend.requests);
  if ((contexts & 0xFF) != reads || ((contexts >> 8) & 0xFF) != others)
    check.fail(b.cycle, format("CTX_USE %08x, expected %u Read and %u other contexts", contexts, reads, others));

  b.phase("4 Flush and 4 Write Zeroes on SQ 2 behind the full issue queue");
  t.nsid = 1;
  t.min_blocks = 1;
  t.max_blocks = 16;
  t.read = 0;
  t.write = 0;
  t.flush = 50;
  t.zeroes = 50;
  if (!submit_mix(b, 2, t, 2 * ParkedSingle, lba)) return;
  if (!b.run_until([&] { return b.driver.fetched_outstanding() == 2 * (ParkedReadWrite + ParkedSingle); }, 40000,
                   "Flush and Write Zeroes fetched"))
    return;
  b.run(5000);

  // Check that kh_media took at most one of them, into its single-job register, and that the others wait in
  // kh_cmdctx. Each job taken opens an other-class context.
  const uint32_t held = apb_read(b, MediaCtxUse);
  const uint32_t sent = apb_read(b, MediaReqCount);
  std::printf("[%10llu] %zu commands fetched, CTX_USE %08x, REQ_COUNT %u\n", (unsigned long long)b.cycle,
              b.driver.fetched_outstanding(), held, sent);
  if (((held >> 8) & 0xFF) > others + 1)
    check.fail(b.cycle, format("CTX_USE %08x: more than one Flush or Write Zeroes job was taken, so the issue "
                               "queue was not full and the case was not reached", held));
  if (sent != 0 || b.backend.requests != 0)
    check.fail(b.cycle, format("%u media requests sent while the request ready was low", sent));
  if (!b.ok()) return;

  b.phase(flr ? "FLR with a Flush or Write Zeroes job offered to kh_media"
              : "CC.EN to 0 with a Flush or Write Zeroes job offered to kh_media");
  const uint64_t start = b.cycle;
  uint64_t took = 0;
  if (flr) {
    b.pins.ctrl.flr_req = true;
    b.backend.config.req_ready = 1.0;
    if (b.run_until([&] { return b.pins.ctrl.flr_done; }, DrainBound, "flr_done_o within 100 us"))
      took = b.cycle - start;
  } else {
    bar_write(b, RegCc, CcQueueSizes);
    // The request already offered must be taken for the drain to end
    b.backend.config.req_ready = 1.0;
    while (b.cycle - start < DrainBound && b.ok()) {
      if (!(bar_read(b, RegCsts) & CstsRdy)) {
        took = b.cycle - start;
        break;
      }
    }
    if (!took) check.fail(b.cycle, "CSTS.RDY did not fall within 100 us of CC.EN being cleared");
  }
  if (!took) {
    print_drain_state(b);
    return;
  }
  std::printf("[%10llu] %s %llu cycles after the %s, bound %llu; %llu media requests taken in all\n",
              (unsigned long long)b.cycle, flr ? "flr_done_o rose" : "CSTS.RDY read 0",
              (unsigned long long)took, flr ? "FLR request" : "disable", (unsigned long long)DrainBound,
              (unsigned long long)b.backend.requests);
  if (!b.backend.idle())
    check.fail(b.cycle, format("%zu media requests without a status after the drain", b.backend.in_flight()));
  if (!b.host.idle()) check.fail(b.cycle, "host bursts still open after the drain");

  if (!restart_after_drain(b, s, flr)) return;

  b.phase("Reads, Writes, Flush and Write Zeroes to completion");
  Traffic again;
  again.queues = {1, 2};
  again.commands = 80;
  again.depth = 8;
  again.flush = 10;
  again.zeroes = 10;
  run_traffic(b, again);
  finish(b);
}

constexpr uint16_t MediaOutstanding = 0x401C;
constexpr uint16_t MediaReadSlots = 0x4020;
constexpr uint16_t BufClassCount = 0x3010;
// A Read without a walker allocates only its chunk 0, so kh_media holds at most 4 walker commands with their
// lookahead and 20 more Read contexts with one chunk each
#ifdef KH_SMALL_BUILD
constexpr uint32_t MediaReadMax = 4 * 2 + 20;
constexpr uint32_t ReadClassCap = 12;
#else
constexpr uint32_t MediaReadMax = 4 * 8 + 20;
constexpr uint32_t ReadClassCap = 96;
#endif

// CC.EN to 0 (or an FLR) in the middle of 128 KiB sequential Reads at QD 32 over 4 queues, with the back end at
// several microseconds. The walkers carry Reads when the drain begins, the chunks they wait for are still at the
// back end, and their statuses return after the walkers have stopped. With cap set, the drain begins only once
// kh_media holds the most read slots that it can hold (MediaReadMax, 52), with a request outstanding. The read
// class of kh_buf can no longer reach its cap of 96 through kh_media alone, so this is the nearest state to the
// cap that the default size reaches. At the layout size the walker commands alone reach the cap of 12, and there
// the drain begins once the read class is at its cap with a request outstanding. kh_media must then free every
// READY slot of every Read in the drain, the waiting Reads' chunk 0 among them, so that an allocation waiting at
// the cap is answered, and the statuses that return in the drain must not leave a slot behind.
void test_drain_reads(Bench& b, bool flr, bool cap) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}, {3, 64, 64, 3, 2}, {4, 64, 64, 4, 2}};
  if (!bring_up(b, s)) return;
  set_perf_host(b);
  b.backend.config.latency_min = (cap ? 4 : 3) * CyclesPerMicrosecond;
  b.backend.config.latency_max = (cap ? 8 : 6) * CyclesPerMicrosecond;

  b.phase(cap ? "128 KiB sequential Reads, QD 32 over 4 queues, back end at 4 to 8 us, until the read slots are at their limit"
              : "128 KiB sequential Reads, QD 32 over 4 queues, back end at 3 to 6 us");
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 8;
  t.read = 100;
  t.write = 0;
  t.min_blocks = t.max_blocks = 256;
  t.sequential = true;
  t.lba_span = 1u << 21;
  t.modes = {PtrMode::Prp};
  t.commands = ~0ull;
  Pump pump(b, t);
  pump.run(30 * CyclesPerMicrosecond);
  if (!b.ok()) return;

  // Wait for the state of the case, read at the registers and the ports
  const uint64_t limit = b.cycle + 600 * CyclesPerMicrosecond;
  uint32_t slots = 0;
  uint32_t classes = 0;
  uint32_t outstanding = 0;
  uint64_t bursts_before = 0;
  bool reached = false;
  while (b.ok() && b.cycle < limit && !reached) {
    bursts_before = b.host.write_bursts;
    pump.run(cap ? 16 : 2 * CyclesPerMicrosecond);
    classes = apb_read(b, BufClassCount);
    slots = apb_read(b, MediaReadSlots);
    outstanding = apb_read(b, MediaOutstanding);
    const bool moving = b.host.write_bursts > bursts_before;
    if (slots > MediaReadMax) check.fail(b.cycle, format("kh_media holds %u read slots, above %u", slots, MediaReadMax));
    if (cap) {
#ifdef KH_SMALL_BUILD
      reached = (classes & 0xFF) == ReadClassCap && outstanding != 0;
#else
      reached = slots == MediaReadMax && outstanding != 0;
#endif
    }
    else
      reached = moving && slots != 0 && outstanding >= 8 && b.backend.in_flight() >= 8;
  }
  std::printf("[%10llu] READ_SLOTS %u, CLASS_COUNT %06x, OUTSTANDING %u, %zu media requests at the back end, "
              "%llu host write bursts in the last poll\n",
              (unsigned long long)b.cycle, slots, classes, outstanding, b.backend.in_flight(),
              (unsigned long long)(b.host.write_bursts - bursts_before));
  if (!reached) {
    check.fail(b.cycle, cap ? "kh_media never held its most read slots with a request outstanding"
                            : "no point with Read data moving and chunk requests at the back end");
    return;
  }

  b.phase(flr ? "FLR with Reads on the walkers and chunk statuses due"
              : "CC.EN to 0 with Reads on the walkers and chunk statuses due");
  const uint64_t start = b.cycle;
  const uint64_t statuses_before = b.backend.statuses;
  const size_t due = b.backend.in_flight();
  uint64_t took = 0;
  if (flr) {
    b.pins.ctrl.flr_req = true;
    if (b.run_until([&] { return b.pins.ctrl.flr_done; }, DrainBound, "flr_done_o within 100 us"))
      took = b.cycle - start;
  } else {
    bar_write(b, RegCc, CcQueueSizes);
    while (b.cycle - start < DrainBound && b.ok()) {
      if (!(bar_read(b, RegCsts) & CstsRdy)) {
        took = b.cycle - start;
        break;
      }
    }
    if (!took) check.fail(b.cycle, "CSTS.RDY did not fall within 100 us of CC.EN being cleared");
  }
  const uint64_t late = b.backend.statuses - statuses_before;
  if (!took) {
    print_drain_state(b);
    std::printf("[%10llu] READ_SLOTS %u, CLASS_COUNT %06x, %llu of %zu statuses returned in the drain\n",
                (unsigned long long)b.cycle, apb_read(b, MediaReadSlots), apb_read(b, BufClassCount),
                (unsigned long long)late, due);
    return;
  }
  std::printf("[%10llu] %s %llu cycles after the %s, bound %llu; %llu statuses returned in the drain\n",
              (unsigned long long)b.cycle, flr ? "flr_done_o rose" : "CSTS.RDY read 0",
              (unsigned long long)took, flr ? "FLR request" : "disable", (unsigned long long)DrainBound,
              (unsigned long long)late);
  if (late == 0) check.fail(b.cycle, "no chunk status returned in the drain, so the case was not reached");
  if (!b.backend.idle())
    check.fail(b.cycle, format("%zu media requests without a status after the drain", b.backend.in_flight()));
  if (!b.host.idle()) check.fail(b.cycle, "host bursts still open after the drain");

  b.backend.config.latency_min = 480;
  b.backend.config.latency_max = 1920;
  if (!restart_after_drain(b, s, flr)) return;

  b.phase("Reads and Writes to completion");
  Traffic again;
  again.queues = {1, 2, 3, 4};
  again.commands = 80;
  again.depth = 8;
  run_traffic(b, again);
  finish(b);
}

}  // namespace

void test_disable_reads_inflight(Bench& b) { test_drain_reads(b, false, false); }

void test_flr_reads_inflight(Bench& b) { test_drain_reads(b, true, false); }

void test_disable_reads_cap(Bench& b) { test_drain_reads(b, false, true); }

void test_flr_reads_cap(Bench& b) { test_drain_reads(b, true, true); }

void test_disable_parked_flush(Bench& b) { test_parked_flush(b, false, true); }

void test_disable_parked_flush_reads(Bench& b) { test_parked_flush(b, false, false); }

void test_flr_parked_flush(Bench& b) { test_parked_flush(b, true, true); }

void test_flr_parked_flush_reads(Bench& b) { test_parked_flush(b, true, false); }

// Normal shutdown once all commands are done, then abrupt shutdown with commands in flight
void test_shutdown(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};

  for (int round = 0; round < 2 && b.ok(); ++round) {
    const bool abrupt = round == 1;
    // Start each round from rst_ni, because the specification does not say what a controller reset does to SHST
    b.driver.discard_all(false);
    b.irq.vectors.clear();
    b.irq.cq_vector.clear();
    if (!bring_up(b, s)) return;
    b.fw.hold_shutdown = true;

    b.phase(abrupt ? "abrupt shutdown (CC.SHN 10b) with commands in flight"
                   : "normal shutdown (CC.SHN 01b) with commands in flight");
    Traffic t;
    t.commands = 0;
    t.max_blocks = 128;
    t.flush = 10;
    t.zeroes = 10;
    uint64_t lba = 0;
    for (uint16_t q = 1; q <= 2; ++q) {
      for (int i = 0; i < 40; ++i) {
        Pending p;
        if (make_command(b, t, lba, p)) b.driver.submit(q, std::move(p), false);
      }
      b.driver.ring_sq(q);
    }
    // Shut down only once every rung entry has been fetched, because the specification does not say whether
    // fetching continues after CC.SHN
    b.run_until([&] { return b.driver.fetched_outstanding() == b.driver.outstanding(); }, 100000,
                "every entry fetched");
    const uint64_t completed_before = b.driver.stats.completed;
    const unsigned events_before = b.fw.shutdown_events;
    bar_write(b, RegCc, CcEnable | CcQueueSizes | (abrupt ? ShnAbrupt : ShnNormal));
    if (!wait_csts(b, 0xC, 0x4, 200, "SHST 01b after CC.SHN")) return;
    const size_t in_flight = b.driver.outstanding();
    std::printf("[%10llu] SHST 01b with %zu commands in flight\n", (unsigned long long)b.cycle, in_flight);
    if (in_flight == 0) check.fail(b.cycle, "no command was in flight at CC.SHN; the case was not reached");
    b.run_until([&] { return b.fw.shutdown_events > events_before; }, 20000, "shutdown event to firmware");

    if (!abrupt) {
      // Firmware finishes only when the commands are done, so SHST stays 01b until then
      b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "commands done during shutdown");
      const uint32_t csts = bar_read(b, RegCsts);
      if (shst(csts) != 1) check.fail(b.cycle, format("CSTS %08x before firmware finished, expected SHST 01b", csts));
      apb_write(b, fwreg::CtrlAck, CtrlAckShutdown);
      if (!wait_csts(b, 0xC, 0x8, 200, "SHST 10b after the shutdown complete bit")) return;
    } else {
      apb_write(b, fwreg::CtrlAck, CtrlAckShutdown);
      if (!wait_csts(b, 0xC, 0x8, 200, "SHST 10b after the shutdown complete bit")) return;
      std::printf("[%10llu] SHST 10b with %zu commands still in flight\n", (unsigned long long)b.cycle,
                  b.driver.outstanding());
      b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "commands done after an abrupt shutdown");
    }
    const uint32_t status = apb_read(b, fwreg::CtrlStatus);
    if (((status >> 11) & 3) != 2)
      check.fail(b.cycle, format("CTRL_STATUS %08x, expected SHST 10b in bits 12:11", status));
    std::printf("[%10llu] %llu commands completed during the shutdown, none lost or twice\n",
                (unsigned long long)b.cycle, (unsigned long long)(b.driver.stats.completed - completed_before));
    b.driver.final_check(b.cycle, true);

    b.phase("reset the controller, enable it again and run traffic");
    if (!disable(b)) return;
    if (!enable_again(b, s)) return;
    std::printf("[%10llu] CSTS %08x after the controller reset\n", (unsigned long long)b.cycle,
                bar_read(b, RegCsts));
    Traffic again;
    again.queues = {1, 2};
    again.commands = 60;
    run_traffic(b, again);
    b.driver.final_check(b.cycle, true);
    b.fw.hold_shutdown = false;
  }
  finish(b);
}

// Window operations carrying the epoch from before a controller reset or an FLR are refused
void test_stale_epoch(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  if (!bring_up(b, s)) return;

  for (int round = 0; round < 2 && b.ok(); ++round) {
    const bool flr = round == 1;
    b.phase(flr ? "an admin command held and a firmware slot owned before an FLR"
                : "an admin command held and a firmware slot owned before CC.EN falls");
    submit_aer(b);
    if (!b.run_until([&] { return b.fw.held_aer_tags().size() == 1; }, 60000, "held admin command")) return;
    const uint16_t tag = b.fw.held_aer_tags().front();
    const uint8_t ctx_epoch = uint8_t(apb_read(b, fwreg::CtxEpoch));
    const uint8_t buf_epoch = uint8_t(apb_read(b, fwreg::BufEpoch));
    const int slot = allocate_slot(b, buf_epoch, tag);
    std::printf("[%10llu] admin tag %u held, slot %d owned, epochs %u and %u\n", (unsigned long long)b.cycle, tag,
                slot, ctx_epoch, buf_epoch);

    if (!flr) {
      b.phase("CC.EN to 0");
      if (!disable(b)) return;
    } else {
      b.phase("FLR");
      b.pins.ctrl.flr_req = true;
      if (!b.run_until([&] { return b.pins.ctrl.flr_done; }, 400000, "flr_done_o")) return;
      b.pins.ctrl.flr_req = false;
      b.run(16);
      b.driver.discard_all(false);
    }
    const uint8_t ctx_now = uint8_t(apb_read(b, fwreg::CtxEpoch));
    const uint8_t buf_now = uint8_t(apb_read(b, fwreg::BufEpoch));
    if (ctx_now != uint8_t(ctx_epoch + 1) || buf_now != uint8_t(buf_epoch + 1))
      check.fail(b.cycle, format("epochs %u and %u after one clear, expected %u and %u", ctx_now, buf_now,
                                 uint8_t(ctx_epoch + 1), uint8_t(buf_epoch + 1)));

    b.phase("operations with the epoch from before the clear are refused as stale");
    check_stale(b, ctx_epoch, buf_epoch, tag, slot);

    b.phase("a completion with the current epoch for a tag released by the clear is refused");
    apb_write(b, fwreg::CtxOpStatus, 0xFF);
    apb_write(b, fwreg::CplGo, ctx_now);
    b.run(64);
    const uint32_t status = apb_read(b, fwreg::CtxOpStatus);
    if (!(status & 0x08) || (status & CtxOpStatusStale))
      check.fail(b.cycle, format("CPL_GO with the current epoch for a released tag: OP_STATUS %02x, expected bad "
                                 "completion only", status));
    apb_write(b, fwreg::CtxOpStatus, 0xFF);
    b.run(2000);

    if (!flr) {
      b.phase("enable again");
      if (!enable_again(b, s)) return;
      Traffic t;
      t.commands = 40;
      run_traffic(b, t);
    }
  }

  b.phase("bring up after the FLR and run traffic");
  b.irq.vectors.clear();
  b.irq.cq_vector.clear();
  if (!bring_up(b, s)) return;
  Traffic t;
  t.commands = 60;
  run_traffic(b, t);
  finish(b);
}

// Quiesce through the firmware bit and through the port, with doorbells while quiesced
void test_quiesce_fw(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  submit_aer(b);

  Traffic t;
  t.queues = {1, 2};
  t.depth = 12;
  t.commands = ~0ull;
  t.max_blocks = 32;
  Pump pump(b, t);
  uint64_t fetches = 0;
  auto observer = b.host.on_read;
  b.host.on_read = [&, observer](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    observer(c, id, a, n, e);
    if ((id >> 6) == 1) ++fetches;
  };

  for (int round = 0; round < 4 && b.ok(); ++round) {
    const bool by_firmware = round % 2 == 0;
    b.phase(format("round %d: quiesce requested through %s with traffic running", round,
                   by_firmware ? "PM_CTRL.QUIESCE" : "pm_quiesce_req_i"));
    pump.run(3000 + 1000 * round);
    if (by_firmware) {
      b.apb.write(fwreg::PmCtrl, 1);
    } else {
      b.pins.ctrl.quiesce_req = true;
    }
    if (!pump.run_until([&] { return b.pins.ctrl.quiesce_ack; }, 600000, "pm_quiesce_ack_o")) return;
    if (b.driver.fetched_outstanding() > 0)
      check.fail(b.cycle, format("quiesce acknowledged with %zu fetched commands outstanding",
                                 b.driver.fetched_outstanding()));
    const uint32_t pm = apb_read(b, fwreg::PmStatus);
    if (!(pm & 2)) check.fail(b.cycle, format("PM_STATUS %08x while pm_quiesce_ack_o is high", pm));

    b.phase("doorbells while quiesced are recorded and fetch nothing");
    const uint64_t fetches_at_ack = fetches;
    const uint64_t completed_at_ack = b.driver.stats.completed;
    pump.run(4000);
    for (uint16_t q = 1; q <= 2; ++q) {
      apb_write(b, PtrQid, q);
      const uint32_t pointers = apb_read(b, PtrSq);
      const QueueState& state = b.driver.queue(q);
      if ((pointers & 0xFFFF) != state.sq_db_tail)
        check.fail(b.cycle, format("SQ %u: PTR_SQ tail %u while quiesced, the last doorbell rang %u", q,
                                   pointers & 0xFFFF, state.sq_db_tail));
    }
    if (fetches != fetches_at_ack)
      check.fail(b.cycle, format("%llu SQ fetches while quiesced", (unsigned long long)(fetches - fetches_at_ack)));
    if (b.driver.stats.completed != completed_at_ack) check.fail(b.cycle, "a command completed while quiesced");
    if (!b.pins.ctrl.quiesce_ack) check.fail(b.cycle, "pm_quiesce_ack_o fell while the request was held");
    if (b.driver.outstanding() <= 1) check.fail(b.cycle, "no command waits on a doorbell; the case was not reached");

    b.phase("request released: the entries rung while quiesced are fetched");
    if (by_firmware) {
      b.apb.write(fwreg::PmCtrl, 0);
    } else {
      b.pins.ctrl.quiesce_req = false;
    }
    if (!pump.run_until([&] { return fetches > fetches_at_ack && !b.pins.ctrl.quiesce_ack; }, 20000,
                        "fetch after the quiesce")) return;
  }
  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() <= 1; }, 400000, "traffic done");
  b.host.on_read = observer;
  finish(b, false);
}

// dft_test_en_i: reset synchronizer bypassed, clock gates and requests forced open
void test_dft_test_en(Bench& b) {
  Checker& check = Checker::get();
  b.fw_polling = false;
  unsigned first[2] = {0, 0};
  for (int dft = 0; dft < 2; ++dft) {
    b.phase(format("rst_ni released with dft_test_en_i %d, BAR0 read offered from the first cycle", dft));
    b.pins.ctrl.dft_test_en = dft;
    b.reset(6);
    bool done = false;
    b.bar.read32(RegVs, [&](uint64_t, uint32_t) { done = true; });
    unsigned edge = 0;
    bool taken = false;
    for (; edge < 16 && !taken; ++edge) {
      b.step();
      taken = b.pins.bar.arvalid && b.pins.bar.arready;
      if (taken) first[dft] = edge;
    }
    if (!taken) check.fail(b.cycle, "BAR0 AR not taken within 16 edges of reset release");
    b.run_until([&] { return done; }, 2000, "BAR0 read");
    std::printf("[%10llu] dft_test_en_i %d: first AR handshake on edge %u after rst_ni rose\n",
                (unsigned long long)b.cycle, dft, first[dft]);
  }
  if (first[1] >= first[0])
    check.fail(b.cycle, format("AR taken on edge %u with the synchronizer bypassed and on edge %u without", first[1],
                               first[0]));

  b.phase("traffic with dft_test_en_i high");
  b.fw_polling = true;
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  Traffic t;
  t.queues = {1, 2};
  t.commands = 200;
  t.depth = 16;
  t.max_blocks = 64;
  t.flush = 5;
  t.zeroes = 5;
  t.dsm = 5;
  run_traffic(b, t);

  b.phase("every request held high while the test enable is high, even when idle");
  b.fw.poll_interval = 1u << 30;
  for (int i = 0; i < 4 && b.ok(); ++i) {
    Traffic one;
    one.commands = 1;
    one.depth = 1;
    run_traffic(b, one);
    b.run(600);
    if (b.pins.ctrl.clk_en != 0x3FF)
      check.fail(b.cycle, format("pm_clk_en_o %03x with dft_test_en_i high, expected 3ff", b.pins.ctrl.clk_en));
  }

  b.phase("test enable low: requests fall when idle, single commands with gaps");
  b.pins.ctrl.dft_test_en = false;
  b.run(8);
  uint64_t worst = 0;
  for (int i = 0; i < 10 && b.ok(); ++i) {
    Traffic one;
    one.commands = 1;
    one.depth = 1;
    run_traffic(b, one);
    b.run(600);
    if (b.pins.ctrl.clk_en != 0) {
      check.fail(b.cycle, format("pm_clk_en_o %03x 600 cycles after the last completion", b.pins.ctrl.clk_en));
      continue;
    }
    worst = std::max(worst, b.clk_en_all_low > b.last_entry_b ? b.clk_en_all_low - b.last_entry_b : 0);
  }
  std::printf("[%10llu] MEASURE clock-enable requests after dft_test_en_i fell: low %llu cycles after the last "
              "completion B, target 32\n", (unsigned long long)b.cycle, (unsigned long long)worst);
  if (worst > 32) check.fail(b.cycle, format("requests fell %llu cycles after the last B", (unsigned long long)worst));
  b.fw.poll_interval = 64;
  finish(b);
  b.pins.ctrl.dft_test_en = false;
}

}  // namespace kh
