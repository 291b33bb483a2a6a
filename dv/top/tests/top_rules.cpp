// Port, completion order and power rules at the top level

#include <algorithm>
#include <cstring>

#include "comb_paths.h"
#include "top_common.h"

namespace kh {

namespace {

// Admin command through SQ 0 that does not wait for its completion
void submit_admin(Bench& b, uint8_t opcode, uint32_t cdw10, uint64_t prp1, Status expected, unsigned* done) {
  Pending p;
  p.admin = true;
  p.command.opcode = opcode;
  p.command.cid = b.driver.next_cid();
  std::memset(p.sqe.data(), 0, 64);
  p.sqe[0] = opcode;
  for (int i = 0; i < 4; ++i) p.sqe[40 + i] = uint8_t(cdw10 >> (8 * i));
  for (int i = 0; i < 8; ++i) p.sqe[24 + i] = uint8_t(prp1 >> (8 * i));
  if (opcode == AdmIdentify) p.owned.push_back({prp1, 4096});
  Bench* bench = &b;
  p.done = [bench, opcode, expected, done](const Completion& c) {
    if (c.status != expected)
      Checker::get().fail(bench->cycle, format("admin opcode %02x: status %s, expected %s", opcode,
                                               c.status.text().c_str(), expected.text().c_str()));
    ++*done;
  };
  if (!b.driver.submit(0, std::move(p))) Checker::get().fail(b.cycle, "admin SQ full");
}

// AW cycle of a command's completion entry
class EntryWatch {
 public:
  explicit EntryWatch(Bench& bench) : b_(bench), previous_(bench.host.on_write) {
    b_.host.on_write = [this](uint64_t c, const WriteBurst& burst) {
      if (previous_) previous_(c, burst);
      if ((burst.id >> 7) == 0) return;
      for (size_t offset = 0; offset + 16 <= burst.data.size(); offset += 16) {
        if (!burst.mask[offset]) continue;
        const Completion entry = Completion::decode(burst.data.data() + offset);
        if (entry.cid == cid && entry.sqid == sqid && aw_cycle == 0) aw_cycle = burst.aw_cycle;
      }
    };
  }
  ~EntryWatch() { b_.host.on_write = previous_; }
  void arm(uint16_t queue, uint16_t command) {
    sqid = queue;
    cid = command;
    aw_cycle = 0;
  }
  uint16_t sqid = 0;
  uint16_t cid = 0;
  uint64_t aw_cycle = 0;

 private:
  Bench& b_;
  std::function<void(uint64_t, const WriteBurst&)> previous_;
};

// Submit one I/O command on SQ 1 and wait for its completion; returns its status
bool run_one(Bench& b, Pending& p, Status* status) {
  bool done = false;
  p.done = [&](const Completion& c) {
    *status = c.status;
    done = true;
  };
  b.driver.submit(1, std::move(p));
  return b.run_until([&] { return done; }, 400000, "completion");
}

}  // namespace

// Flip every input but the clock and reset alone between the clock edges, with mixed traffic running
void test_comb_paths(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;

  // Set short latencies and backpressure on every port, so that the window meets every handshake state
  HostMemConfig& h = b.host.config;
  h.read_latency_min = h.write_latency_min = 40;
  h.read_latency_max = h.write_latency_max = 200;
  h.interleave = true;
  h.ar_ready = 0.7;
  h.aw_ready = 0.7;
  h.w_ready = 0.8;
  h.r_stall = 0.2;
  BackendConfig& m = b.backend.config;
  m.latency_min = 100;
  m.latency_max = 400;
  m.req_ready = 0.7;
  m.sts_valid = 0.7;
  m.r_ready = 0.8;
  m.b_ready = 0.8;
  m.error_chance = 0.03;
  b.bar.r_ready = 0.7;
  b.bar.b_ready = 0.7;
  b.msix.ready = 0.6;
  b.bme_period = 1009;
  b.bme_low = 12;
  b.mask_period = 1499;
  b.mask_high = 40;

  Traffic t;
  t.queues = {1, 2};
  t.depth = 8;
  t.commands = ~0ull;
  t.max_blocks = 24;
  t.flush = 5;
  Pump pump(b, t);
  b.phase("warm-up traffic");
  pump.run(3000);

  // Check every cycle of the window
  b.phase("traffic with every input flipped in every cycle, one bit of each payload input in turn");
  CombPaths comb(b.dut);
  b.on_low = [&] { comb.check(b.cycle, b.pins); };
  unsigned admin_done = 0, admin_sent = 0, bar_reads = 0;
  constexpr uint64_t Window = 3000;
  const uint64_t start = b.cycle;
  while (b.cycle - start < Window && b.ok()) {
    const uint64_t at = b.cycle - start;
    // Read CSTS and rewrite an MSI-X table word with its own value
    if (at % 150 == 0) b.bar.read32(RegCsts, [&](uint64_t, uint32_t) { ++bar_reads; });
    if (at % 400 == 200) b.bar.write32(uint16_t(RegMsixTable + 16 * 1 + 8), MsixDataBase + 1);
    // Send admin commands with and without data
    if (at % 700 == 100) {
      submit_admin(b, AdmSetFeatures, 0x07, 0, st::Success, &admin_done);
      ++admin_sent;
    }
    if (at % 1000 == 500) {
      submit_admin(b, AdmIdentify, 1, b.driver.alloc_page(), st::Success, &admin_done);
      ++admin_sent;
    }
    pump.step();
  }
  b.on_low = nullptr;
  std::printf("[%10llu] window: %u BAR0 reads ended, %u admin commands sent, %llu media requests, %llu MSI-X "
              "messages so far\n", (unsigned long long)b.cycle, bar_reads, admin_sent,
              (unsigned long long)b.backend.requests, (unsigned long long)b.msix.messages.size());

  b.phase("traffic stops");
  b.bme_period = b.mask_period = 0;
  b.pins.ctrl.bus_master_en = true;
  b.pins.msix.func_mask = false;
  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "traffic done");
  if (admin_done != admin_sent)
    Checker::get().fail(b.cycle, format("%u of %u admin commands completed", admin_done, admin_sent));
  comb.report(b.cycle);
  finish(b);
}

// Completion only after every host read of the command has ended
void test_cpl_after_reads(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  if (!bring_up(b, s)) return;
  EntryWatch entry(b);
  b.host.config.interleave = true;

  // Shape the list reads of one page
  uint64_t list_page = 0;
  ReadShape shape{};
  bool shaped = false;
  uint64_t list_ar = 0, list_end = 0;
  b.host.shape_read = [&](uint8_t id, uint64_t address, unsigned beats, ReadShape& out) {
    if ((id >> 6) != 2 || (address & ~uint64_t(0xFFF)) != list_page || list_page == 0) return;
    if (shape.error_beats && (shaped || beats != 2)) return;
    out = shape;
    shaped = true;
    if (!list_ar) list_ar = b.cycle;
  };
  // Take the end of the last list read of the page
  auto previous_done = b.host.on_read_done;
  b.host.on_read_done = [&](uint64_t c, uint8_t id, uint64_t address) {
    if (previous_done) previous_done(c, id, address);
    if (shaped && (id >> 6) == 2 && (address & ~uint64_t(0xFFF)) == list_page) list_end = c;
  };

  // SLVERR on beat 0 of a 2-beat list read, beat 1 held back
  for (int kind = 0; kind < 2 && b.ok(); ++kind) {
    const bool is_read = kind == 0;
    b.phase(format("%s: SLVERR on beat 0 of a 2-beat PRP list read, beat 1 held 300 cycles", is_read ? "Read" :
                   "Write"));
    Pending p;
    p.command.opcode = is_read ? OpRead : OpWrite;
    p.command.nsid = 1;
    p.command.slba = 2000 + 200 * kind;
    p.command.nlb = 79;  // 40 KiB: PRP1 and a list of 9 entries
    p.command.cid = b.driver.next_cid();
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::Prp, is_read);
    if (!is_read) b.driver.fill_write_stream(p);
    list_page = p.command.dptr2 & ~uint64_t(0xFFF);
    shape = ReadShape{};
    shape.error_beats = 1;
    shape.hold_beat = 1;
    shape.hold_cycles = 300;
    shaped = false;
    list_ar = list_end = 0;
    entry.arm(1, p.command.cid);
    Status status{};
    if (!run_one(b, p, &status)) return;
    b.run(200);
    std::printf("[%10llu] list read AR at %llu, last beat at %llu, completion AW at %llu, status %s\n",
                (unsigned long long)b.cycle, (unsigned long long)list_ar, (unsigned long long)list_end,
                (unsigned long long)entry.aw_cycle, status.text().c_str());
    if (!shaped) {
      check.fail(b.cycle, "no 2-beat list read was issued from the list page, so the case was not reached");
      continue;
    }
    if (status != st::DataTransferError)
      check.fail(b.cycle, format("status %s, expected %s", status.text().c_str(), st::DataTransferError.text().c_str()));
    if (list_end == 0 || entry.aw_cycle <= list_end)
      check.fail(b.cycle, format("completion AW at %llu, not after the held last beat of the list read at %llu",
                                 (unsigned long long)entry.aw_cycle, (unsigned long long)list_end));
  }

  // Media error on a Read whose list read takes about 1,500 cycles
  b.phase("Read with a media error while its list read takes 1,500 cycles");
  uint64_t error_cycle = 0;
  auto previous_status = b.backend.on_status;
  b.backend.on_status = [&](uint64_t c, const MediaRequest& r, uint8_t code) {
    if (previous_status) previous_status(c, r, code);
    if (code && !error_cycle) error_cycle = c;
  };
  Pending p;
  p.command.opcode = OpRead;
  p.command.nsid = 1;
  p.command.slba = 4096;
  p.command.nlb = 127;  // 64 KiB: PRP1 and a list of 15 entries
  p.command.cid = b.driver.next_cid();
  b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::Prp, true);
  list_page = p.command.dptr2 & ~uint64_t(0xFFF);
  shape = ReadShape{};
  shape.latency = 1500;
  shaped = false;
  list_ar = list_end = 0;
  // Chunk 0 returns early so that the walk starts, chunk 1 fails later
  b.backend.errors.push_back({OpRead, 0, p.command.slba + 8, p.command.slba + 15, 0x02});
  b.backend.latency = [](const MediaRequest& r) { return r.chunk == 0 ? 300u : 1200u; };
  entry.arm(1, p.command.cid);
  Status status{};
  const bool completed = run_one(b, p, &status);
  b.run(200);
  b.backend.latency = nullptr;
  b.backend.errors.clear();
  b.backend.on_status = previous_status;
  if (!completed) return;
  std::printf("[%10llu] list read AR at %llu, ended at %llu, media error at %llu, completion AW at %llu, status %s\n",
              (unsigned long long)b.cycle, (unsigned long long)list_ar, (unsigned long long)list_end,
              (unsigned long long)error_cycle, (unsigned long long)entry.aw_cycle, status.text().c_str());
  if (status != st::UnrecoveredRead)
    check.fail(b.cycle, format("status %s, expected %s", status.text().c_str(), st::UnrecoveredRead.text().c_str()));
  if (!shaped || !error_cycle || error_cycle < list_ar || (list_end && error_cycle >= list_end))
    check.fail(b.cycle, "the media error did not arrive while the list read was open, so the case was not reached");
  if (list_end == 0 || entry.aw_cycle <= list_end)
    check.fail(b.cycle, format("completion AW at %llu, not after the end of the list read at %llu",
                               (unsigned long long)entry.aw_cycle, (unsigned long long)list_end));

  // Data read SLVERR on a Write whose list reads take about 1,500 cycles
  b.phase("Write with a data read SLVERR while its list read takes 1,500 cycles");
  Pending w;
  w.command.opcode = OpWrite;
  w.command.nsid = 1;
  w.command.slba = 6000;
  w.command.nlb = 127;
  w.command.cid = b.driver.next_cid();
  b.driver.build_pointer(w, b.model.stream_bytes(w.command), PtrMode::Prp, false);
  b.driver.fill_write_stream(w);
  list_page = w.command.dptr2 & ~uint64_t(0xFFF);
  shape = ReadShape{};
  shape.latency = 1500;
  shaped = false;
  list_ar = list_end = 0;
  const uint64_t first_page = w.command.dptr1 & ~uint64_t(0xFFF);
  b.host.errors.push_back({first_page + 2048, 32, true, false});
  uint64_t data_error = 0;
  auto before_error = b.host.on_read_done;
  b.host.on_read_done = [&](uint64_t c, uint8_t id, uint64_t address) {
    if (before_error) before_error(c, id, address);
    if ((id >> 6) == 0 && address <= first_page + 2048 && address + 512 > first_page + 2048 && !data_error)
      data_error = c;
  };
  entry.arm(1, w.command.cid);
  const bool write_completed = run_one(b, w, &status);
  b.run_until([&] { return list_end != 0; }, 4000, "end of the list read");
  b.host.errors.clear();
  b.host.on_read_done = before_error;
  if (!write_completed) return;
  std::printf("[%10llu] list read AR at %llu, ended at %llu, data SLVERR at %llu, completion AW at %llu, status %s\n",
              (unsigned long long)b.cycle, (unsigned long long)list_ar, (unsigned long long)list_end,
              (unsigned long long)data_error, (unsigned long long)entry.aw_cycle, status.text().c_str());
  if (status != st::DataTransferError)
    check.fail(b.cycle, format("status %s, expected %s", status.text().c_str(), st::DataTransferError.text().c_str()));
  if (!shaped || !data_error || data_error < list_ar || (list_end && data_error >= list_end))
    check.fail(b.cycle, "the data read SLVERR did not arrive while the list read was open, so the case was not reached");
  if (list_end == 0 || entry.aw_cycle <= list_end)
    check.fail(b.cycle, format("completion AW at %llu, not after the end of the list read at %llu",
                               (unsigned long long)entry.aw_cycle, (unsigned long long)list_end));

  b.host.shape_read = nullptr;
  b.host.on_read_done = previous_done;
  clean_traffic(b, "clean traffic afterwards", 40, 8, 128);
}

// Quiesce requests from the port and from firmware at random points, with doorbells around their edges
void test_quiesce_random(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  s.queues = {{1, 32, 16, 1, 2}, {2, 32, 16, 2, 2}, {3, 32, 32, 3, 2}, {4, 32, 32, 4, 2}};
  if (!bring_up(b, s)) return;
  HostMemConfig& h = b.host.config;
  h.read_latency_min = h.write_latency_min = 100;
  h.read_latency_max = h.write_latency_max = 600;
  h.interleave = true;
  h.ar_ready = h.aw_ready = 0.9;
  b.backend.config.latency_min = 200;
  b.backend.config.latency_max = 1500;

  // Count open host bursts by class
  unsigned reads_open = 0, data_writes_open = 0, io_entries_open = 0;
  uint64_t busy_while_quiesced = 0;
  auto busy = [&](const char* what, uint8_t id) {
    if (!b.pins.ctrl.quiesce_ack) return;
    if (busy_while_quiesced++ < 10) check.fail(b.cycle, format("%s (id %02x) taken while pm_quiesce_ack_o is high",
                                                               what, id));
  };
  auto previous_read = b.host.on_read;
  auto previous_read_done = b.host.on_read_done;
  auto previous_aw = b.host.on_aw;
  auto previous_b = b.host.on_b;
  auto previous_request = b.backend.on_request;
  b.host.on_read = [&](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    previous_read(c, id, a, n, e);
    ++reads_open;
    busy("host AR", id);
  };
  b.host.on_read_done = [&](uint64_t c, uint8_t id, uint64_t a) {
    if (previous_read_done) previous_read_done(c, id, a);
    --reads_open;
  };
  b.host.on_aw = [&](uint64_t c, const WriteBurst& burst) {
    previous_aw(c, burst);
    if ((burst.id >> 7) == 0) {
      ++data_writes_open;
      busy("host data AW", burst.id);
    } else if ((burst.id & 0x7F) != 0) {
      ++io_entries_open;
      busy("host I/O completion AW", burst.id);
    }
  };
  b.host.on_b = [&](uint64_t c, const WriteBurst& burst) {
    previous_b(c, burst);
    if ((burst.id >> 7) == 0) --data_writes_open;
    else if ((burst.id & 0x7F) != 0) --io_entries_open;
  };
  b.backend.on_request = [&](uint64_t c, const MediaRequest& r) {
    previous_request(c, r);
    busy("media request", uint8_t(r.tag));
  };

  // Check the acknowledge against the requests
  bool fw_request = false;
  bool request_before = false;
  bool ack_before = false;
  unsigned acks = 0, acks_with_full_cq = 0;
  uint64_t request_fall = 0, ack_fall_worst = 0, full_cq_cycles = 0;
  // Judge a CQ full from the host side: entries written and not released
  auto cq_full = [&](uint16_t q) {
    const QueueState& state = b.driver.queue(q);
    const long posted = std::count(state.posted.begin(), state.posted.end(), uint8_t(1));
    return posted + 1 >= long(state.cq_size);
  };
  auto full_cqs = [&] {
    unsigned full = 0;
    for (uint16_t q = 1; q <= 2; ++q) full += cq_full(q);
    return full;
  };
  b.on_step = [&] {
    if (full_cqs()) ++full_cq_cycles;
    const bool request = b.pins.ctrl.quiesce_req || fw_request;
    const bool ack = b.pins.ctrl.quiesce_ack;
    if (ack && !ack_before) {
      ++acks;
      if (full_cqs()) ++acks_with_full_cq;
      if (!request && !request_before) check.fail(b.cycle, "pm_quiesce_ack_o rose with no quiesce request");
      size_t fetched = 0;
      for (uint16_t q = 1; q <= 4; ++q) fetched += b.driver.fetched_outstanding(q);
      if (fetched || reads_open || data_writes_open || io_entries_open || !b.backend.idle())
        check.fail(b.cycle, format("pm_quiesce_ack_o rose with %zu fetched I/O commands outstanding, %u host reads, "
                                   "%u data writes and %u I/O completion writes open, back end %s", fetched,
                                   reads_open, data_writes_open, io_entries_open,
                                   b.backend.idle() ? "idle" : "busy"));
    }
    if (!ack && ack_before && (request && request_before))
      check.fail(b.cycle, "pm_quiesce_ack_o fell while the quiesce request was held");
    if (!request && request_before) request_fall = b.cycle;
    if (!ack && ack_before && !request) ack_fall_worst = std::max(ack_fall_worst, b.cycle - request_fall);
    request_before = request;
    ack_before = ack;
  };

  // Submit at once, ring at scheduled cycles
  const std::vector<uint16_t> queues = {1, 2, 3, 4};
  Traffic t;
  t.queues = queues;
  t.depth = 12;
  t.max_blocks = 16;
  t.flush = 4;
  uint64_t next_lba = 0;
  bool submitting = true;
  std::vector<uint64_t> rings;
  unsigned admin_done = 0, admin_sent = 0;
  uint16_t filling = 0;  // SQ kept deeper than its CQ, rung as it grows
  auto step = [&] {
    for (uint16_t q : queues) {
      const unsigned depth = q == filling ? b.driver.queue(q).cq_size + 4u : t.depth;
      while (submitting && b.driver.outstanding(q) < depth && !b.driver.sq_full(q)) {
        Pending p;
        if (!make_command(b, t, next_lba, p)) break;
        b.driver.submit(q, std::move(p), false);
      }
    }
    if (filling) b.driver.ring_sq(filling);
    const bool due = std::any_of(rings.begin(), rings.end(), [&](uint64_t at) { return at <= b.cycle; });
    if (due || b.rng.chance(1.0 / 300)) {
      for (uint16_t q : queues) b.driver.ring_sq(q);
      rings.erase(std::remove_if(rings.begin(), rings.end(), [&](uint64_t at) { return at <= b.cycle; }),
                  rings.end());
    }
    if (submitting && b.rng.chance(1.0 / 2500)) {
      // Set Features (Number of Queues) succeeds, and Get Log Page is not served by the firmware model
      const bool set = b.rng.chance(0.5);
      submit_admin(b, set ? AdmSetFeatures : 0x02, 0x07, 0, set ? st::Success : st::InvalidOpcode, &admin_done);
      ++admin_sent;
    }
    b.step();
  };
  auto run = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && b.ok(); ++i) step();
  };
  // Ring every SQ and release CQ heads at random offsets around an edge 24 cycles ahead
  auto around_edge = [&] {
    for (int i = 0; i < 3; ++i) rings.push_back(b.cycle + b.rng.range(0, 48));
  };
  auto set_fw = [&](bool on) {
    b.apb.write(fwreg::PmCtrl, on ? 1 : 0, [&, on](uint64_t, uint32_t, bool error) {
      fw_request = on;
      if (error) check.fail(b.cycle, "PM_CTRL write answered PSLVERR");
    });
  };

  constexpr unsigned Episodes = 16;
  constexpr uint64_t AckLimit = 400000;
  constexpr uint64_t FillLimit = 100000;
  unsigned full_episode_acks = 0;
  for (unsigned episode = 0; episode < Episodes && b.ok(); ++episode) {
    // Fill CQ 1 in episode 4 and CQ 2 in episode 11 before the request, from the port and from PM_CTRL in turn.
    // The SQ is kept deeper than the room of its CQ and the head doorbells stay held past the acknowledge, so the
    // acknowledge must come with that CQ full.
    const uint16_t fill_queue = episode == 4 ? 1 : episode == 11 ? 2 : 0;
    if (fill_queue) {
      run(1000);
      b.driver.held_cqs = {fill_queue};
      b.phase(format("episode %u: CQ %u head doorbells held and SQ %u submitted past its room until the CQ is full, "
                     "then quiesce by %s", episode, fill_queue, fill_queue,
                     fill_queue == 1 ? "the port" : "PM_CTRL"));
      filling = fill_queue;
      const uint64_t fill_start = b.cycle;
      while (!cq_full(fill_queue) && b.cycle - fill_start < FillLimit && b.ok()) step();
      filling = 0;
      if (!cq_full(fill_queue)) {
        check.fail(b.cycle, format("CQ %u not full within %llu cycles with its head doorbells held", fill_queue,
                                   (unsigned long long)FillLimit));
        break;
      }
      std::printf("[%10llu] CQ %u full after %llu cycles, %zu commands of SQ %u outstanding\n",
                  (unsigned long long)b.cycle, fill_queue, (unsigned long long)(b.cycle - fill_start),
                  b.driver.outstanding(fill_queue), fill_queue);

      // Raise with the CQ full
      if (fill_queue == 1) b.pins.ctrl.quiesce_req = true;
      else set_fw(true);
      const uint64_t start = b.cycle;
      while (!b.pins.ctrl.quiesce_ack && b.cycle - start < AckLimit && b.ok()) step();
      if (!b.pins.ctrl.quiesce_ack) {
        check.fail(b.cycle, format("watchdog: no pm_quiesce_ack_o within %llu cycles with CQ %u full",
                                   (unsigned long long)AckLimit, fill_queue));
        break;
      }
      if (!cq_full(fill_queue)) {
        check.fail(b.cycle, format("CQ %u no longer full at the acknowledge", fill_queue));
      } else {
        ++full_episode_acks;
        std::printf("[%10llu] acknowledged %llu cycles after the request, with CQ %u full\n",
                    (unsigned long long)b.cycle, (unsigned long long)(b.cycle - start), fill_queue);
      }

      // Release the CQ while quiesced, then lower
      run(500);
      b.driver.held_cqs.clear();
      run(500);
      b.pins.ctrl.quiesce_req = false;
      if (fill_queue == 2) {
        set_fw(false);
        b.run_until([&] { return !fw_request; }, 20000, "PM_CTRL write");
      }
      continue;
    }

    run(b.rng.range(300, 4000));

    // Hold the head doorbells of CQs 1 and 2 back at random
    for (uint16_t q = 1; q <= 2; ++q) {
      if (b.rng.chance(0.5)) b.driver.held_cqs.insert(q);
      else b.driver.held_cqs.erase(q);
    }
    const unsigned source = b.rng.below(3);  // 0 port, 1 firmware, 2 both
    const bool abandon = b.rng.chance(0.3);
    b.phase(format("episode %u: quiesce by %s%s, CQ heads held:%s%s", episode,
                   source == 0 ? "the port" : source == 1 ? "PM_CTRL" : "the port and PM_CTRL",
                   abandon ? ", lowered at a random point" : "", b.driver.held_cqs.count(1) ? " 1" : "",
                   b.driver.held_cqs.count(2) ? " 2" : ""));

    // Raise
    around_edge();
    run(24);
    if (source != 1) b.pins.ctrl.quiesce_req = true;
    if (source != 0) set_fw(true);
    if (source == 2) {
      run(b.rng.range(0, 500));
      b.pins.ctrl.quiesce_req = false;
    }
    if (abandon) {
      run(b.rng.range(1, 1500));
    } else {
      const uint64_t start = b.cycle;
      while (!b.pins.ctrl.quiesce_ack && b.cycle - start < AckLimit && b.ok()) step();
      if (!b.pins.ctrl.quiesce_ack) {
        check.fail(b.cycle, format("watchdog: no pm_quiesce_ack_o within %llu cycles", (unsigned long long)AckLimit));
        break;
      }
      if (b.rng.chance(0.5)) b.driver.held_cqs.clear();
      run(b.rng.range(0, 3000));
    }

    // Lower
    around_edge();
    run(24);
    b.pins.ctrl.quiesce_req = false;
    if (source != 0) {
      set_fw(false);
      b.run_until([&] { return !fw_request; }, 20000, "PM_CTRL write");
    }
  }

  // Drain within the bound
  constexpr uint64_t FinishBound = 200000;
  b.phase(format("last quiesce ended: every command must complete within %llu cycles",
                 (unsigned long long)FinishBound));
  b.driver.held_cqs.clear();
  submitting = false;
  for (uint16_t q : queues) b.driver.ring_sq(q);
  const uint64_t end = b.cycle;
  while (b.driver.outstanding() && b.cycle - end < FinishBound && b.ok()) step();
  if (b.driver.outstanding())
    check.fail(b.cycle, format("%zu commands outstanding %llu cycles after the last quiesce ended",
                               b.driver.outstanding(), (unsigned long long)FinishBound));
  if (b.pins.ctrl.quiesce_ack) check.fail(b.cycle, "pm_quiesce_ack_o still high after the last quiesce ended");
  if (admin_done != admin_sent)
    check.fail(b.cycle, format("%u of %u admin commands completed", admin_done, admin_sent));
  std::printf("[%10llu] %u acknowledges, %llu bursts or requests taken while quiesced, acknowledge fell at most %llu "
              "cycles after its request\n", (unsigned long long)b.cycle, acks,
              (unsigned long long)busy_while_quiesced, (unsigned long long)ack_fall_worst);
  std::printf("[%10llu] CQ 1 or 2 full in %llu cycles, and at %u of the acknowledges (%u of them in the filled "
              "episodes)\n", (unsigned long long)b.cycle, (unsigned long long)full_cq_cycles, acks_with_full_cq,
              full_episode_acks);
  if (acks == 0) check.fail(b.cycle, "no quiesce was acknowledged, so the rules were not exercised");
  if (acks_with_full_cq == 0) check.fail(b.cycle, "no acknowledge came with a full CQ, so that case was not reached");

  b.on_step = nullptr;
  b.host.on_read = previous_read;
  b.host.on_read_done = previous_read_done;
  b.host.on_aw = previous_aw;
  b.host.on_b = previous_b;
  b.backend.on_request = previous_request;
  finish(b);
}

}  // namespace kh
