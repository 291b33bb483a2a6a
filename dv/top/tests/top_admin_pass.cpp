// Admin and I/O entries passing each other

#include <map>

#include "top_common.h"

namespace kh {

// Build a Get Features (Number of Queues) entry with a new CID
Pending get_features_entry(Bench& b) {
  Pending p;
  p.admin = true;
  p.command.opcode = AdmGetFeatures;
  p.command.cid = b.driver.next_cid();
  const uint16_t cid = p.command.cid;
  p.sqe.fill(0);
  p.sqe[0] = AdmGetFeatures;
  p.sqe[2] = uint8_t(cid);
  p.sqe[3] = uint8_t(cid >> 8);
  p.sqe[40] = 0x07;
  return p;
}

unsigned mailbox_count(Bench& b) { return (apb_read(b, fwreg::MboxStatus) >> 8) & 0xFF; }

namespace {

constexpr uint16_t AdmState = 0x104C;

// Cycles from the last R beat of an admin fetch to fw_irq_o, with an admin tag free
constexpr uint64_t MailboxBound = 32;

constexpr uint16_t Queues = 4;
constexpr unsigned ReadsPerQueue = 130;
constexpr unsigned IoTags = 504;
constexpr unsigned AdminTags = 8;
constexpr unsigned AdminWaiting = 3;
constexpr unsigned PassingReads = 16;
constexpr uint64_t PassingLimit = 60000;

struct AdminRecord {
  std::array<uint32_t, 16> dw{};
  bool done = false;
  Completion completion;
};

// Submit a Get Features (Number of Queues) and keep the words that the mailbox must show
void submit_get_features(Bench& b, std::map<uint16_t, AdminRecord>& admins) {
  Pending p = get_features_entry(b);
  const uint16_t cid = p.command.cid;
  AdminRecord& record = admins[cid];
  for (unsigned w = 0; w < 16; ++w) {
    for (unsigned i = 0; i < 4; ++i) record.dw[w] |= uint32_t(p.sqe[4 * w + i]) << (8 * i);
  }
  p.done = [&admins, cid](const Completion& c) {
    admins[cid].done = true;
    admins[cid].completion = c;
  };
  b.driver.submit(0, std::move(p), false);
}

// Pop the oldest mailbox entry, compare it with what was submitted, and complete it with dw0 = CID
bool serve_one(Bench& b, std::map<uint16_t, AdminRecord>& admins, uint32_t epoch) {
  Checker& check = Checker::get();
  const uint32_t head = apb_read(b, fwreg::MboxHead);
  if (!(head >> 31)) {
    check.fail(b.cycle, format("MBOX_HEAD %08x not valid", head));
    return false;
  }
  std::array<uint32_t, 16> dw{};
  for (unsigned w = 0; w < 16; ++w) dw[w] = apb_read(b, fwreg::mbox_entry(w));
  apb_write(b, fwreg::MboxPop, 1);
  const uint16_t tag = uint16_t(head & 0x1FF);
  const uint16_t cid = uint16_t(dw[0] >> 16);
  auto it = admins.find(cid);
  if (((head >> 16) & 0xFF) != 0 || tag >= AdminTags || it == admins.end() || it->second.dw != dw) {
    check.fail(b.cycle, format("mailbox entry with MBOX_HEAD %08x and word 0 %08x does not match a submitted "
                               "Get Features", head, dw[0]));
    return false;
  }
  apb_write(b, fwreg::CplTag, tag);
  apb_write(b, fwreg::CplDw0, 0x00A00000u | cid);
  apb_write(b, fwreg::CplStatus, 0);
  apb_write(b, fwreg::CplGo, epoch);
  const uint32_t op_status = apb_read(b, fwreg::CtxOpStatus);
  if (op_status & 0x09) {
    check.fail(b.cycle, format("completion of admin tag %u refused, OP_STATUS %02x", tag, op_status));
    return false;
  }
  return true;
}

// Every admin command completed with the status and dw0 the test posted
void check_admins(Bench& b, const std::map<uint16_t, AdminRecord>& admins) {
  for (const auto& entry : admins) {
    const AdminRecord& r = entry.second;
    if (!r.done) {
      Checker::get().fail(b.cycle, format("Get Features CID %u never completed", entry.first));
    } else if (!r.completion.status.ok() || r.completion.dw0 != (0x00A00000u | entry.first)) {
      Checker::get().fail(b.cycle, format("Get Features CID %u completed with %s and dw0 %08x", entry.first,
                                          r.completion.status.text().c_str(), r.completion.dw0));
    }
  }
}

// Poll MBOX_STATUS until it shows an entry
bool wait_mailbox(Bench& b, uint64_t limit, const char* what) {
  const uint64_t end = b.cycle + limit;
  while (b.ok() && b.cycle < end) {
    if (mailbox_count(b) != 0) return true;
    b.run(16);
  }
  Checker::get().fail(b.cycle, format("time-out after %llu cycles: %s", (unsigned long long)limit, what));
  return false;
}

// Ring one-block Reads on I/O queues 1 to queues, each at the next 4 KiB of namespace 1
void submit_reads(Bench& b, uint16_t queues, unsigned per_queue, uint64_t& lba) {
  for (uint16_t q = 1; q <= queues; ++q) {
    for (unsigned i = 0; i < per_queue; ++i) {
      Pending p;
      p.command.opcode = OpRead;
      p.command.nsid = 1;
      p.command.slba = 8 * lba++;
      p.command.nlb = 0;
      p.command.cid = b.driver.next_cid();
      b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::Prp, true);
      b.driver.submit(q, std::move(p), false);
    }
    b.driver.ring_sq(q);
  }
}

}  // namespace

// An admin entry taken while every I/O tag is held, and I/O entries taken while every admin tag is held. The test
// serves the mailbox itself, so admin commands stay there until it answers them.
void test_admin_pass(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= Queues; ++q) s.queues.push_back({q, 256, 256, q, 2});
  if (!bring_up(b, s)) return;
  b.run_until([&] { return b.fw.idle(); }, 20000, "firmware idle");
  b.fw_polling = false;
  const uint32_t epoch = apb_read(b, fwreg::CtxEpoch) & 0xFF;
  std::map<uint16_t, AdminRecord> admins;

  // Fill the I/O tag pool
  b.phase(format("%u one-block Reads on %u queues, every media status held", Queues * ReadsPerQueue, Queues));
  b.backend.config.sts_valid = 0.0;
  FetchWatch watch(b);
  const uint64_t completed_before = b.driver.stats.completed;
  uint64_t lba = 0;
  submit_reads(b, Queues, ReadsPerQueue, lba);
  const bool filled =
      b.run_until([&] { return b.driver.fetched_outstanding() == Queues * ReadsPerQueue && watch.quiet(3000); },
                  60000, "every Read fetched");
  print_fill(b, {1, 2, 3, 4});
  if (!filled) return;
  std::printf("[%10llu] %zu I/O entries fetched, none completed: %u I/O tags held, %zu entries wait for one\n",
              (unsigned long long)b.cycle, b.driver.fetched_outstanding(), IoTags,
              b.driver.fetched_outstanding() - IoTags);
  if (b.driver.stats.completed != completed_before)
    check.fail(b.cycle, "a Read completed with every media status held; the full tag pool is not shown");
  if (b.pins.apb.fw_irq) check.fail(b.cycle, "fw_irq_o high before the admin command");

  // Time the admin entry from its fetch to the mailbox interrupt
  b.phase(format("Get Features with every I/O tag held; mailbox within %llu cycles of its fetch",
                 (unsigned long long)MailboxBound));
  const uint64_t admin_base = b.driver.queue(0).sq_base;
  uint64_t fetch_end = 0, irq_at = 0;
  auto done_observer = b.host.on_read_done;
  b.host.on_read_done = [&, done_observer](uint64_t c, uint8_t id, uint64_t a) {
    if (done_observer) done_observer(c, id, a);
    if ((id >> 6) == 1 && a >= admin_base && a < admin_base + 64ull * s.admin_size) fetch_end = c;
  };
  b.on_step = [&] {
    if (fetch_end && !irq_at && b.pins.apb.fw_irq) irq_at = b.cycle;
  };
  submit_get_features(b, admins);
  b.driver.ring_sq(0);
  b.run_until([&] { return irq_at != 0; }, 20000, "admin entry in the mailbox with every I/O tag held");
  if (irq_at) {
    std::printf("[%10llu] MEASURE admin fetch's last R beat at %llu, fw_irq_o at %llu: %llu cycles (bound %llu)\n",
                (unsigned long long)b.cycle, (unsigned long long)fetch_end, (unsigned long long)irq_at,
                (unsigned long long)(irq_at - fetch_end), (unsigned long long)MailboxBound);
    if (irq_at - fetch_end > MailboxBound)
      check.fail(b.cycle, format("admin entry reached the mailbox %llu cycles after its fetch, bound %llu",
                                 (unsigned long long)(irq_at - fetch_end), (unsigned long long)MailboxBound));
  }
  if (b.driver.stats.completed != completed_before)
    check.fail(b.cycle, "a Read completed while the admin entry was timed");

  // Release the statuses; an admin entry held back by the Reads reaches the mailbox now
  b.phase("media statuses released; every Read and the Get Features complete");
  b.backend.config.sts_valid = 1.0;
  if (!wait_mailbox(b, 200000, "admin entry in the mailbox")) return;
  b.on_step = nullptr;
  b.host.on_read_done = done_observer;
  if (!serve_one(b, admins, epoch)) return;
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "every Read and the Get Features");
  check_admins(b, admins);

  // Hold every admin tag in the mailbox, with more admin entries waiting in the SQ
  b.phase(format("%u Get Features: %u held in the mailbox, %u wait in the SQ for an admin tag",
                 AdminTags + AdminWaiting, AdminTags, AdminWaiting));
  for (unsigned i = 0; i < AdminTags + AdminWaiting; ++i) submit_get_features(b, admins);
  b.driver.ring_sq(0);
  const bool held = b.run_until(
      [&] { return b.driver.fetched_outstanding(0) == AdminTags && watch.quiet(2000); }, 20000,
      "one Get Features fetched per admin tag");
  const unsigned in_mailbox = mailbox_count(b);
  if (b.driver.fetched_outstanding(0) != AdminTags)
    check.fail(b.cycle, format("%zu admin entries fetched with %u admin tags, expected the other %u left in the SQ",
                               b.driver.fetched_outstanding(0), AdminTags, AdminWaiting));
  const uint32_t admin_state = apb_read(b, AdmState);
  std::printf("[%10llu] %u admin entries in the mailbox, ADM_STATE %08x\n", (unsigned long long)b.cycle, in_mailbox,
              admin_state);
  if (!held) return;
  // The mailbox holds one entry per admin tag, and firmware has popped none of them
  if (in_mailbox != AdminTags || (admin_state & 0xFF) != 0)
    check.fail(b.cycle, format("%u entries in the mailbox and ADM_STATE %08x, expected %u entries and none popped",
                               in_mailbox, admin_state, AdminTags));

  // I/O entries must still be fetched and complete while the admin SQ waits
  b.phase(format("%u Reads on each queue while admin entries wait for a tag", PassingReads / Queues));
  submit_reads(b, Queues, PassingReads / Queues, lba);
  const uint64_t reads_start = b.cycle;
  auto io_open = [&] {
    size_t open = 0;
    for (uint16_t q = 1; q <= Queues; ++q) open += b.driver.outstanding(q);
    return open;
  };
  if (b.run_until([&] { return io_open() == 0; }, PassingLimit, "Reads while every admin tag is held")) {
    std::printf("[%10llu] MEASURE %u Reads completed in %llu cycles with every admin tag held (limit %llu)\n",
                (unsigned long long)b.cycle, PassingReads, (unsigned long long)(b.cycle - reads_start),
                (unsigned long long)PassingLimit);
  }
  if (mailbox_count(b) != AdminTags)
    check.fail(b.cycle, "the mailbox changed while the Reads ran, although no admin command was answered");
  if (b.driver.outstanding(0) != AdminTags + AdminWaiting)
    check.fail(b.cycle, "an admin command completed before the test answered it");

  // Answer the mailbox until every admin command is done
  b.phase("answer every Get Features");
  for (unsigned i = 0; i < AdminTags + AdminWaiting && b.ok(); ++i) {
    if (!wait_mailbox(b, 20000, "next admin entry in the mailbox")) break;
    if (!serve_one(b, admins, epoch)) break;
  }
  b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "every command");
  check_admins(b, admins);
  b.fw_polling = true;
  finish(b);
}

}  // namespace kh
