// Admin entries of one fetch, and admin entries waiting for a tag

#include <algorithm>
#include <map>
#include <vector>

#include "top_common.h"

namespace kh {

namespace {

// Cycles from the last R beat of an admin fetch to its entries in the mailbox, with an admin tag free
constexpr uint64_t MailboxBound = 32;
constexpr unsigned AdminTags = 8;
constexpr uint16_t AdminSize = 64;
// Cycles allowed for every clock-enable request to fall once nothing moves
constexpr uint64_t IdleBound = 32;
constexpr uint64_t QuiesceLimit = 5000;
constexpr uint16_t KhSqarbEnable = 1u << 0;
constexpr uint16_t KhCmdctxEnable = 1u << 1;

struct AdminFetch {
  uint64_t address = 0;
  unsigned entries = 0;
  uint64_t last_beat = 0;
};

// Watch the SQ fetches of the admin SQ: entries and the cycle of the last R beat
class AdminFetchWatch {
 public:
  AdminFetchWatch(Bench& bench, uint64_t base, uint16_t size) : b_(bench), base_(base), size_(size) {
    previous_read_ = b_.host.on_read;
    previous_done_ = b_.host.on_read_done;
    b_.host.on_read = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
      if (previous_read_) previous_read_(c, id, a, n, e);
      if (is_admin(id, a)) fetches_.push_back({a, n / 2, 0});
    };
    b_.host.on_read_done = [this](uint64_t c, uint8_t id, uint64_t a) {
      if (previous_done_) previous_done_(c, id, a);
      if (!is_admin(id, a)) return;
      for (AdminFetch& f : fetches_) {
        if (f.address == a && f.last_beat == 0) {
          f.last_beat = c;
          break;
        }
      }
    };
  }

  ~AdminFetchWatch() {
    b_.host.on_read = previous_read_;
    b_.host.on_read_done = previous_done_;
  }

  const std::vector<AdminFetch>& fetches() const { return fetches_; }

  // Entries whose fetch ended at least MailboxBound cycles before a cycle
  unsigned due_by(uint64_t cycle) const {
    unsigned due = 0;
    for (const AdminFetch& f : fetches_) {
      if (f.last_beat != 0 && f.last_beat + MailboxBound <= cycle) due += f.entries;
    }
    return due;
  }

 private:
  bool is_admin(uint8_t id, uint64_t a) const { return (id >> 6) == 1 && a >= base_ && a < base_ + 64ull * size_; }

  Bench& b_;
  uint64_t base_;
  uint16_t size_;
  std::vector<AdminFetch> fetches_;
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned, bool)> previous_read_;
  std::function<void(uint64_t, uint8_t, uint64_t)> previous_done_;
};

// Submit a Get Features (Number of Queues) on the admin SQ without ringing
void submit_get_features(Bench& b, std::map<uint16_t, bool>& done) {
  Pending p = get_features_entry(b);
  const uint16_t cid = p.command.cid;
  done[cid] = false;
  p.done = [&done, cid](const Completion&) { done[cid] = true; };
  b.driver.submit(0, std::move(p), false);
}

// Pop the oldest mailbox entry and complete it with status 0
bool serve_one(Bench& b, uint32_t epoch) {
  const uint32_t head = apb_read(b, fwreg::MboxHead);
  if (!(head >> 31)) {
    Checker::get().fail(b.cycle, format("MBOX_HEAD %08x not valid", head));
    return false;
  }
  apb_write(b, fwreg::MboxPop, 1);
  apb_write(b, fwreg::CplTag, head & 0x1FF);
  apb_write(b, fwreg::CplDw0, 0);
  apb_write(b, fwreg::CplStatus, 0);
  apb_write(b, fwreg::CplGo, epoch);
  return true;
}

// Answer the mailbox until the admin SQ has nothing outstanding
void serve_all(Bench& b, uint32_t epoch) {
  const uint64_t end = b.cycle + 200000;
  while (b.ok() && b.cycle < end && b.driver.outstanding(0) != 0) {
    if (mailbox_count(b) != 0) {
      if (!serve_one(b, epoch)) return;
    } else {
      b.run(16);
    }
  }
  if (b.driver.outstanding(0) != 0)
    Checker::get().fail(b.cycle, format("%zu admin commands never completed", b.driver.outstanding(0)));
}

bool start(Bench& b, uint32_t& epoch) {
  Setup s;
  s.admin_size = AdminSize;
  if (!bring_up(b, s)) return false;
  b.run_until([&] { return b.fw.idle(); }, 20000, "firmware idle");
  b.fw_polling = false;
  epoch = apb_read(b, fwreg::CtxEpoch) & 0xFF;
  return true;
}

}  // namespace

// Eight admin entries rung with one doorbell, every admin tag free: each entry is in the mailbox within the bound of
// the last R beat of its own fetch. No other fetch runs, so the bound has no allowance.
void test_admin_burst(Bench& b) {
  Checker& check = Checker::get();
  uint32_t epoch = 0;
  if (!start(b, epoch)) return;
  std::map<uint16_t, bool> done;

  b.phase(format("%u Get Features on one doorbell; each in the mailbox within %llu cycles of its fetch", AdminTags,
                 (unsigned long long)MailboxBound));
  // Wait for the tag of the last bring-up command, which kh_sqarb counts until kh_cpl returns it
  const uint64_t settle_end = b.cycle + 20000;
  uint32_t inflight = apb_read(b, fwreg::sq_inflight(0)) & 0x3FF;
  while (b.ok() && inflight != 0 && b.cycle < settle_end) {
    b.run(16);
    inflight = apb_read(b, fwreg::sq_inflight(0)) & 0x3FF;
  }
  if (inflight != 0) {
    check.fail(b.cycle, format("INFLIGHT(0) still %u before the burst", inflight));
    return;
  }
  AdminFetchWatch watch(b, b.driver.queue(0).sq_base, AdminSize);
  for (unsigned i = 0; i < AdminTags; ++i) submit_get_features(b, done);
  b.driver.ring_sq(0);

  // Wait for the last R beat of every admin fetch
  auto fetched = [&] {
    unsigned entries = 0;
    for (const AdminFetch& f : watch.fetches()) {
      if (f.last_beat == 0) return false;
      entries += f.entries;
    }
    return entries == AdminTags;
  };
  if (!b.run_until(fetched, 20000, "every admin fetch ended")) return;
  for (const AdminFetch& f : watch.fetches())
    std::printf("[%10llu] admin fetch at %llx: %u entries, last R beat at %llu\n", (unsigned long long)b.cycle,
                (unsigned long long)f.address, f.entries, (unsigned long long)f.last_beat);

  // Read MBOX_STATUS from the cycle the bound ends. The read samples the count no earlier than the cycle it is
  // issued in, so a count below the entries due by then is a miss.
  uint64_t bound_end = 0;
  for (const AdminFetch& f : watch.fetches()) bound_end = std::max(bound_end, f.last_beat + MailboxBound);
  if (b.cycle < bound_end) b.run(bound_end - b.cycle);
  const uint64_t issued = b.cycle;
  unsigned count = mailbox_count(b);
  const unsigned due = watch.due_by(issued);
  std::printf("[%10llu] MBOX_STATUS shows %u entries, read issued at %llu with %u due\n", (unsigned long long)b.cycle,
              count, (unsigned long long)issued, due);
  if (count < due)
    check.fail(b.cycle, format("a read of MBOX_STATUS issued at cycle %llu found %u admin entries, but %u had "
                               "passed %llu cycles since the last R beat of their fetch",
                               (unsigned long long)issued, count, due, (unsigned long long)MailboxBound));

  // Report when the last entry arrived
  const uint64_t end = b.cycle + 20000;
  while (b.ok() && b.cycle < end && count < AdminTags) count = mailbox_count(b);
  if (count != AdminTags) {
    check.fail(b.cycle, format("only %u of %u admin entries reached the mailbox", count, AdminTags));
    return;
  }
  std::printf("[%10llu] MEASURE all %u admin entries in the mailbox by %llu, bound ended at %llu\n",
              (unsigned long long)b.cycle, AdminTags, (unsigned long long)b.cycle, (unsigned long long)bound_end);

  b.phase("answer every Get Features");
  serve_all(b, epoch);
  b.fw_polling = true;
  finish(b);
}

// Every admin tag held in the mailbox and two more admin entries rung: those two stay in the SQ until firmware
// answers, so every clock-enable request falls and a quiesce request is acknowledged.
void test_admin_wait_idle(Bench& b) {
  Checker& check = Checker::get();
  uint32_t epoch = 0;
  if (!start(b, epoch)) return;
  std::map<uint16_t, bool> done;
  constexpr unsigned Waiting = 2;

  b.phase(format("%u Get Features: %u held in the mailbox, %u wait in the SQ for an admin tag", AdminTags + Waiting,
                 AdminTags, Waiting));
  for (unsigned i = 0; i < AdminTags + Waiting; ++i) submit_get_features(b, done);
  b.driver.ring_sq(0);
  if (!b.run_until([&] { return b.driver.fetched_outstanding(0) == AdminTags; }, 20000,
                   "one Get Features fetched per admin tag"))
    return;
  b.run(500);
  const unsigned in_mailbox = mailbox_count(b);
  const size_t fetched = b.driver.fetched_outstanding(0);
  std::printf("[%10llu] %u admin entries in the mailbox, %zu fetched\n", (unsigned long long)b.cycle, in_mailbox,
              fetched);
  if (in_mailbox != AdminTags)
    check.fail(b.cycle, format("%u entries in the mailbox, expected %u", in_mailbox, AdminTags));
  if (fetched != AdminTags)
    check.fail(b.cycle, format("%zu admin entries fetched with %u admin tags, expected the other %u left in the SQ",
                               fetched, AdminTags, Waiting));
  // Let the wake of that window read pass
  b.run(64);

  // Nothing has moved for 500 cycles but a window read, so every request must be low now
  b.phase(format("every clock-enable request low with only firmware-held work (bound %llu cycles)",
                 (unsigned long long)IdleBound));
  uint16_t seen = 0;
  for (uint64_t i = 0; i < IdleBound; ++i) {
    b.run(1);
    seen |= b.pins.ctrl.clk_en;
  }
  std::printf("[%10llu] pm_clk_en_o over %llu cycles: %03x\n", (unsigned long long)b.cycle,
              (unsigned long long)IdleBound, seen);
  if (seen & (KhSqarbEnable | KhCmdctxEnable))
    check.fail(b.cycle, format("pm_clk_en_o %03x: kh_sqarb or kh_cmdctx still clocked 500 cycles after the last "
                               "fetch, with every admin tag held by firmware and %u admin entries rung",
                               seen, Waiting));

  b.phase("pm_quiesce_req_i with every admin tag held by firmware");
  b.pins.ctrl.quiesce_req = true;
  const uint64_t raised = b.cycle;
  const bool acked = b.run_until([&] { return b.pins.ctrl.quiesce_ack; }, QuiesceLimit, "pm_quiesce_ack_o");
  if (acked)
    std::printf("[%10llu] MEASURE pm_quiesce_ack_o %llu cycles after the request\n", (unsigned long long)b.cycle,
                (unsigned long long)(b.cycle - raised));
  b.pins.ctrl.quiesce_req = false;
  b.run(64);

  b.phase("answer every Get Features");
  serve_all(b, epoch);
  for (const auto& entry : done) {
    if (!entry.second) check.fail(b.cycle, format("Get Features CID %u never completed", entry.first));
  }
  b.fw_polling = true;
  finish(b);
}

}  // namespace kh
