// kh_nvme tests

#include "top_tests.h"

#include "top_common.h"

#include <algorithm>
#include <cstring>
#include <functional>
#include <map>

namespace kh {

// Blocking accesses
uint32_t bar_read(Bench& b, uint16_t address) {
  uint32_t value = 0;
  bool done = false;
  b.bar.read32(address, [&](uint64_t, uint32_t v) {
    value = v;
    done = true;
  });
  b.run_until([&] { return done; }, 20000, "BAR0 read");
  return value;
}

void bar_write(Bench& b, uint16_t address, uint32_t value) {
  bool done = false;
  b.bar.write32(address, value, [&](uint64_t) { done = true; });
  b.run_until([&] { return done; }, 20000, "BAR0 write");
}

void bar_write64(Bench& b, uint16_t address, uint64_t value) {
  bool done = false;
  b.bar.write64(address, value, [&](uint64_t) { done = true; });
  b.run_until([&] { return done; }, 20000, "BAR0 write");
}

// APB access, returning the data and the error flag
uint32_t apb_access(Bench& b, bool write, uint16_t address, uint32_t value, uint8_t strobe, bool* error) {
  uint32_t data = 0;
  bool done = false;
  auto finish = [&](uint64_t, uint32_t v, bool e) {
    data = v;
    *error = e;
    done = true;
  };
  if (write) {
    b.apb.write_strobed(address, value, strobe, finish);
  } else {
    b.apb.read(address, finish);
  }
  b.run_until([&] { return done; }, 20000, "APB access");
  return data;
}

// One 16-byte SGL descriptor in host memory
void host_write_descriptor(Bench& b, uint64_t address, uint64_t low, uint64_t high) {
  b.host.write_u64(address, low);
  b.host.write_u64(address + 8, high);
}

uint32_t apb_read(Bench& b, uint16_t address, bool* error) {
  bool flag = false;
  const uint32_t value = apb_access(b, false, address, 0, 0, &flag);
  if (error) *error = flag;
  return value;
}

void apb_write(Bench& b, uint16_t address, uint32_t value, bool* error) {
  bool flag = false;
  apb_access(b, true, address, value, 0xF, &flag);
  if (error) *error = flag;
}

// Admin command through SQ 0; returns the completion
bool admin(Bench& b, uint8_t opcode, uint32_t nsid, uint32_t cdw10, uint32_t cdw11, uint64_t prp1, Status expected,
           Completion* out, uint64_t limit) {
  Pending p;
  p.admin = true;
  p.command.opcode = opcode;
  p.command.cid = b.driver.next_cid();
  std::memset(p.sqe.data(), 0, 64);
  p.sqe[0] = opcode;
  for (int i = 0; i < 4; ++i) {
    p.sqe[4 + i] = uint8_t(nsid >> (8 * i));
    p.sqe[40 + i] = uint8_t(cdw10 >> (8 * i));
    p.sqe[44 + i] = uint8_t(cdw11 >> (8 * i));
  }
  for (int i = 0; i < 8; ++i) p.sqe[24 + i] = uint8_t(prp1 >> (8 * i));
  if (opcode == AdmIdentify) p.owned.push_back({prp1, 4096 - (prp1 & 0xFFF)});
  if (opcode == AdmHostToSlot) p.owned.push_back({prp1, cdw10});
  bool done = false;
  Completion got;
  p.done = [&](const Completion& c) {
    got = c;
    done = true;
  };
  if (!b.driver.submit(0, std::move(p))) {
    Checker::get().fail(b.cycle, "admin SQ full");
    return false;
  }
  if (!b.run_until([&] { return done; }, limit, "admin completion")) return false;
  if (got.status != expected) {
    Checker::get().fail(b.cycle, format("admin opcode %02x: status %s, expected %s", opcode, got.status.text().c_str(),
                                        expected.text().c_str()));
    return false;
  }
  if (out) *out = got;
  return true;
}

void program_vector(Bench& b, uint16_t vector, bool coalesce) {
  const uint16_t entry = uint16_t(RegMsixTable + 16 * vector);
  bar_write(b, entry, MsixAddressBase + 0x10 * vector);
  bar_write(b, uint16_t(entry + 4), 0);
  bar_write(b, uint16_t(entry + 8), MsixDataBase + vector);
  bar_write(b, uint16_t(entry + 12), 0);
  IrqCheck::Vector& v = b.irq.vectors[vector];
  v.address = MsixAddressBase + 0x10 * vector;
  v.data = MsixDataBase + vector;
  v.coalesce = coalesce && vector != 0;
}

bool create_queue(Bench& b, const QueueSpec& q) {
  b.driver.define_queue(q.id, q.sq_size, q.cq_size, q.id, q.vector);
  const QueueState& state = b.driver.queue(q.id);
  const uint32_t cq10 = (uint32_t(q.cq_size - 1) << 16) | q.id;
  const uint32_t cq11 = (uint32_t(q.vector) << 16) | 2 | 1;
  if (!admin(b, AdmCreateCq, 0, cq10, cq11, state.cq_base, st::Success)) return false;
  const uint32_t sq10 = (uint32_t(q.sq_size - 1) << 16) | q.id;
  const uint32_t sq11 = (uint32_t(q.id) << 16) | (uint32_t(q.priority & 3) << 1) | 1;
  if (!admin(b, AdmCreateSq, 0, sq10, sq11, state.sq_base, st::Success)) return false;
  b.irq.cq_vector[q.id] = q.vector;
  return true;
}

// Reset, first access, namespaces, MSI-X table, admin queue, enable, I/O queues
bool bring_up(Bench& b, const Setup& s) {
  b.phase("reset and first access");
  b.reset();
  const uint32_t vs = bar_read(b, RegVs);
  if (vs != 0x00010400) Checker::get().fail(b.cycle, format("VS %08x, expected 00010400", vs));
  const uint32_t cap = bar_read(b, RegCap);
  if ((cap & 0x0001FFFF) != CapMqesCqr) Checker::get().fail(b.cycle, format("CAP low %08x", cap));

  b.phase("namespaces");
  b.model.config().ns = s.ns;
  if (b.lean) {
    for (auto& f : b.model.config().ns) {
      if (f.meta_bytes) f.valid = false;
    }
  }
  if (!b.fw.set_namespaces()) {
    Checker::get().fail(b.cycle, "firmware: the window 1 namespace registers are not specified yet (doc/units)");
    return false;
  }

  b.phase("MSI-X table and admin queue");
  program_vector(b, 0, false);
  for (const QueueSpec& q : s.queues) program_vector(b, q.vector, true);
  b.driver.define_queue(0, s.admin_size, s.admin_size, 0, 0);
  b.irq.cq_vector[0] = 0;
  const QueueState& admin_queue = b.driver.queue(0);
  bar_write(b, RegAqa, (uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u));
  bar_write64(b, RegAsq, admin_queue.sq_base);
  bar_write64(b, RegAcq, admin_queue.cq_base);

  b.phase("enable");
  bar_write(b, RegCc, CcEnable | CcQueueSizes | (s.wrr ? CcWrr : 0));
  uint32_t csts = 0;
  for (int i = 0; i < 400 && !(csts & 3); ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  if (!(csts & 1) || (csts & 2)) {
    Checker::get().fail(b.cycle, format("CSTS %08x after enable", csts));
    return false;
  }

  b.phase("I/O queues");
  for (const QueueSpec& q : s.queues) {
    if (!create_queue(b, q)) return false;
  }
  return true;
}

bool make_command(Bench& b, const Traffic& t, uint64_t& next_lba, Pending& p) {
  const NsFormat& f = b.model.config().ns[t.nsid - 1];
  const unsigned total = t.read + t.write + t.flush + t.zeroes + t.dsm;
  unsigned pick = b.rng.below(total);
  uint8_t opcode = OpRead;
  if (pick < t.read) opcode = OpRead;
  else if ((pick -= t.read) < t.write) opcode = OpWrite;
  else if ((pick -= t.write) < t.flush) opcode = OpFlush;
  else if ((pick -= t.flush) < t.zeroes) opcode = OpWriteZeroes;
  else opcode = OpDsm;

  Command& c = p.command;
  c.opcode = opcode;
  c.cid = b.driver.next_cid();
  c.nsid = t.nsid;
  const uint32_t blocks = b.rng.range(t.min_blocks, t.max_blocks);
  c.nlb = uint16_t(blocks - 1);
  bool placed = false;
  for (int attempt = 0; attempt < 16 && !placed; ++attempt) {
    c.slba = t.sequential ? next_lba : t.lba_base + b.rng.below(uint32_t(t.lba_span - blocks));
    placed = b.driver.lba_free(uint8_t(t.nsid - 1), c.slba, blocks);
  }
  if (!placed) return false;
  if (t.sequential) next_lba = t.lba_base + ((next_lba - t.lba_base + blocks) % (t.lba_span - t.max_blocks));
  if (f.has_pi()) {
    c.prinfo = t.prinfo;
    c.ilbrt = uint32_t(c.slba);
    c.apptag = uint16_t(b.rng.below(0xFFFE));
    c.appmask = 0xFFFF;
    if (opcode == OpRead && !(c.prinfo & Pract)) c.prinfo &= uint8_t(~PrchkApp);
  }
  if (opcode == OpRead) {
    // Blocks never written carry application tag 0
    c.apptag = 0;
  }
  if (opcode == OpDsm) c.dsm_nr = uint8_t(b.rng.below(8));
  if (opcode == OpWriteZeroes) c.deac = b.rng.chance(0.3);
  c.fua = (opcode == OpRead || opcode == OpWrite) && b.rng.chance(0.1);
  if (opcode == OpRead || opcode == OpWrite || opcode == OpDsm) {
    const PtrMode mode = t.modes[b.rng.below(uint32_t(t.modes.size()))];
    b.driver.build_pointer(p, b.model.stream_bytes(c), mode, opcode == OpRead);
    if (opcode != OpRead) b.driver.fill_write_stream(p);
  }
  return true;
}

bool run_traffic(Bench& b, const Traffic& t) {
  uint64_t submitted = 0;
  uint64_t next_lba = t.lba_base;
  const uint64_t start = b.cycle;
  // A run with commands outstanding and no completion for this long has hung
  constexpr uint64_t Stall = 200000;
  uint64_t last_done = b.driver.stats.completed;
  uint64_t last_change = b.cycle;
  auto stalled = [&] {
    if (b.driver.stats.completed != last_done) {
      last_done = b.driver.stats.completed;
      last_change = b.cycle;
    }
    if (b.driver.outstanding() && b.cycle - last_change > Stall) {
      Checker::get().fail(b.cycle, format("watchdog: no completion for %llu cycles with %zu commands outstanding",
                                          (unsigned long long)Stall, b.driver.outstanding()));
      return true;
    }
    return false;
  };
  while (submitted < t.commands && b.ok()) {
    if (stalled()) return false;
    for (uint16_t q : t.queues) {
      while (submitted < t.commands && b.driver.outstanding(q) < t.depth && !b.driver.sq_full(q)) {
        Pending p;
        if (!make_command(b, t, next_lba, p)) break;
        b.driver.submit(q, std::move(p), false);
        ++submitted;
      }
      b.driver.ring_sq(q);
    }
    b.step();
    if (b.cycle - start > t.limit) {
      Checker::get().fail(b.cycle, "watchdog: traffic did not finish");
      return false;
    }
  }
  return b.run_until([&] { return b.driver.outstanding() == 0 || stalled(); }, t.limit, "all commands complete") &&
         b.driver.outstanding() == 0;
}

void Pump::step() {
  for (uint16_t q : t_.queues) {
    if (std::find(paused_.begin(), paused_.end(), q) != paused_.end()) continue;
    while (submitted_ < t_.commands && b_.driver.outstanding(q) < t_.depth && !b_.driver.sq_full(q)) {
      Pending p;
      if (!make_command(b_, t_, next_lba_, p)) break;
      b_.driver.submit(q, std::move(p), false);
      ++submitted_;
    }
    b_.driver.ring_sq(q);
  }
  b_.step();
}

bool Pump::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t end = b_.cycle + limit;
  while (!done()) {
    if (b_.cycle >= end || b_.cycle >= b_.watchdog) {
      Checker::get().fail(b_.cycle, format("watchdog: %s not reached within %llu cycles", what,
                                           (unsigned long long)limit));
      return false;
    }
    if (!b_.ok()) return false;
    step();
  }
  return true;
}

void Pump::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && b_.ok(); ++i) step();
}

void Pump::pause(uint16_t queue, bool paused) {
  auto it = std::find(paused_.begin(), paused_.end(), queue);
  if (paused && it == paused_.end()) paused_.push_back(queue);
  if (!paused && it != paused_.end()) paused_.erase(it);
}

FetchWatch::FetchWatch(Bench& bench) : b_(bench), observer_(bench.host.on_read), last_(bench.cycle) {
  b_.host.on_read = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    observer_(c, id, a, n, e);
    if ((id >> 6) != 1) return;
    ++fetches_;
    entries_ += n / 2;
    last_ = c;
    for (uint16_t q = 0; q <= 128; ++q) {
      const QueueState* state = b_.driver.find_queue(q);
      if (state && state->live && state->sq_size && a >= state->sq_base && a < state->sq_base + 64ull * state->sq_size)
        ++per_queue_[q];
    }
  };
}

FetchWatch::~FetchWatch() { b_.host.on_read = observer_; }

uint64_t FetchWatch::of(uint16_t sqid) const { return per_queue_.at(sqid); }

bool FetchWatch::quiet(uint64_t cycles) const { return b_.cycle - last_ >= cycles; }

void print_fill(Bench& b, const std::vector<uint16_t>& queues) {
  std::string inflight;
  unsigned sum = 0;
  for (uint16_t q : queues) {
    const uint32_t n = apb_read(b, fwreg::sq_inflight(q)) & 0x3FF;
    sum += n;
    inflight += format(" %u", n);
  }
  const uint32_t contexts = apb_read(b, 0x4000);
  const uint32_t outstanding = apb_read(b, 0x401C);
  const uint32_t admin_state = apb_read(b, 0x104C);
  std::printf("[%10llu] %zu I/O entries fetched and outstanding, %llu completed; INFLIGHT%s (sum %u); media "
              "contexts %u read, %u other, %u requests outstanding; ADM_STATE %08x\n",
              (unsigned long long)b.cycle, b.driver.fetched_outstanding(),
              (unsigned long long)b.driver.stats.completed, inflight.c_str(), sum, contexts & 0xFF,
              (contexts >> 8) & 0xFF, outstanding, admin_state);
}

void finish(Bench& b, bool idle) {
  b.phase("drain and final checks");
  b.run(4000);
  b.driver.final_check(b.cycle, idle);
  b.irq.final_check(b.cycle, false);
  if (!b.host.idle()) Checker::get().fail(b.cycle, "host memory model still has open bursts");
  if (!b.backend.idle()) Checker::get().fail(b.cycle, "back end still has requests in flight");
  std::printf("[%10llu] %llu submitted, %llu completed, %llu CQ entries, %llu media requests, %llu host bursts\n",
              (unsigned long long)b.cycle, (unsigned long long)b.driver.stats.submitted,
              (unsigned long long)b.driver.stats.completed, (unsigned long long)b.driver.stats.cq_entries,
              (unsigned long long)b.backend.requests,
              (unsigned long long)(b.host.read_bursts + b.host.write_bursts));
  const DriverStats& d = b.driver.stats;
  std::printf("[%10llu] completion order: %llu entries checked against %llu host reads tied to their commands "
              "(%llu data and list reads tied to none), %llu entries written before a read of their command ended\n",
              (unsigned long long)b.cycle, (unsigned long long)d.order_checks, (unsigned long long)d.reads_tied,
              (unsigned long long)d.reads_untied, (unsigned long long)d.order_failures);
}

void clean_traffic(Bench& b, const std::string& what, uint64_t commands, unsigned depth, uint32_t max_blocks,
                   Traffic traffic) {
  b.phase(what);
  traffic.commands = commands;
  traffic.depth = depth;
  traffic.max_blocks = max_blocks;
  run_traffic(b, traffic);
  finish(b);
}

void set_perf_host(Bench& b) {
  HostMemConfig& h = b.host.config;
  h.read_latency_min = h.read_latency_max = CyclesPerMicrosecond;
  h.write_latency_min = h.write_latency_max = CyclesPerMicrosecond;
  h.interleave = true;
  h.ar_ready = 0.9;
  h.aw_ready = 0.9;
  h.w_ready = 0.95;
  h.r_stall = 0.05;
  b.backend.config.latency_min = CyclesPerMicrosecond;
  b.backend.config.latency_max = 4 * CyclesPerMicrosecond;
  b.driver.check_data = true;
  b.progress_every = 20000;
}

// Tests in top_list_inflight.cpp
void test_list_slverr_late(Bench& b);
void test_list_media_error(Bench& b);
void test_sgl_segment_media_error(Bench& b);
void test_list_abort(Bench& b);
void test_fw_slot_alloc(Bench& b);
void test_media_busy_clock(Bench& b);

namespace {

// Tests

void test_first_cycle(Bench& b) {
  b.fw_polling = false;
  for (int round = 0; round < 3; ++round) {
    b.phase(format("reset %d, BAR0 and APB access in the first cycle after it", round));
    b.reset(3 + round);
    bool vs_done = false, apb_done = false;
    uint32_t vs = 0, arb = 0;
    bool apb_error = true;
    b.bar.read32(RegVs, [&](uint64_t, uint32_t v) {
      vs = v;
      vs_done = true;
    });
    b.apb.read(fwreg::SqArb, [&](uint64_t, uint32_t v, bool e) {
      arb = v;
      apb_error = e;
      apb_done = true;
    });
    b.run_until([&] { return vs_done && apb_done; }, 2000, "first accesses");
    if (vs != 0x00010400) Checker::get().fail(b.cycle, format("VS %08x after reset", vs));
    if (apb_error || arb != 0x7) Checker::get().fail(b.cycle, format("kh_sqarb ARB %08x (error %d) after reset", arb,
                                                                     apb_error));
    const uint32_t cc = bar_read(b, RegCc);
    const uint32_t csts = bar_read(b, RegCsts);
    if (cc != 0 || (csts & 1)) Checker::get().fail(b.cycle, format("CC %08x CSTS %08x after reset", cc, csts));
    bar_write(b, RegAqa, 0x001F001F);
    const uint32_t aqa = bar_read(b, RegAqa);
    if (aqa != 0x001F001F) Checker::get().fail(b.cycle, format("AQA %08x after write", aqa));
    if (b.pins.host.arvalid || b.pins.host.awvalid || b.pins.media.req_valid || b.pins.msix.valid)
      Checker::get().fail(b.cycle, "an output is valid while idle after reset");
  }
  b.run(200);
  if (b.pins.ctrl.clk_en != 0) Checker::get().fail(b.cycle, format("pm_clk_en_o %03x while idle", b.pins.ctrl.clk_en));
}

// Register behaviour that needs no firmware
void test_registers(Bench& b) {
  Checker& check = Checker::get();
  b.fw_polling = false;
  b.reset();
  b.phase("BAR0 controller registers");
  const uint32_t cap_low = bar_read(b, RegCap);
  const uint32_t cap_high = bar_read(b, RegCap + 4);
  if (cap_low != 0x1403FFFF) check.fail(b.cycle, format("CAP[31:0] %08x, expected 1403FFFFh", cap_low));
  if (cap_high != 0x00000020) check.fail(b.cycle, format("CAP[63:32] %08x, expected 00000020h", cap_high));
  if (bar_read(b, RegVs) != 0x00010400) check.fail(b.cycle, "VS");
  if (bar_read(b, 0x000C) || bar_read(b, 0x0010)) check.fail(b.cycle, "INTMS or INTMC not zero");
  for (uint16_t unlisted : {uint16_t(0x0020), uint16_t(0x0038), uint16_t(0x0E00), uint16_t(0x0FFC)}) {
    if (bar_read(b, unlisted)) check.fail(b.cycle, format("unlisted register %04x does not read zero", unlisted));
  }
  bar_write(b, RegCc, CcQueueSizes | (1u << 11));
  const uint32_t cc = bar_read(b, RegCc);
  if (cc != (CcQueueSizes | (1u << 11))) check.fail(b.cycle, format("CC %08x after write", cc));
  if (bar_read(b, RegCsts) & 1) check.fail(b.cycle, "CSTS.RDY while disabled");
  bar_write(b, RegAqa, 0x0ABC0123);
  if (bar_read(b, RegAqa) != 0x0ABC0123) check.fail(b.cycle, "AQA read back");
  bar_write64(b, RegAsq, 0x0000001234567000ull);
  bar_write64(b, RegAcq, 0x0000004321ABC000ull);
  if (bar_read(b, RegAsq) != 0x34567000 || bar_read(b, RegAsq + 4) != 0x12) check.fail(b.cycle, "ASQ read back");
  if (bar_read(b, RegAcq) != 0x21ABC000 || bar_read(b, RegAcq + 4) != 0x43) check.fail(b.cycle, "ACQ read back");

  b.phase("BAR0 bursts and strobes");
  BarOp burst;
  burst.address = RegAsq;
  burst.data = {0x0000000000555000ull, 0x0000000000777000ull};
  burst.strobe = {0xFF, 0x0F};
  bool done = false;
  burst.done = [&](uint64_t, const std::vector<uint64_t>&) { done = true; };
  b.bar.push(burst);
  b.run_until([&] { return done; }, 20000, "burst write");
  if (bar_read(b, RegAsq) != 0x00555000 || bar_read(b, RegAsq + 4) != 0) check.fail(b.cycle, "ASQ after burst");
  if (bar_read(b, RegAcq) != 0x00777000 || bar_read(b, RegAcq + 4) != 0x43)
    check.fail(b.cycle, "ACQ after a burst beat with the upper half unstrobed");
  BarOp fixed;
  fixed.address = RegAqa & ~7;
  fixed.fixed = true;
  fixed.data = {0x0001000200000000ull, 0x0003000400000000ull};
  fixed.strobe = {0xF0, 0xF0};
  done = false;
  fixed.done = [&](uint64_t, const std::vector<uint64_t>&) { done = true; };
  b.bar.push(fixed);
  b.run_until([&] { return done; }, 20000, "FIXED burst write");
  if (bar_read(b, RegAqa) != 0x00030004) check.fail(b.cycle, "AQA after a FIXED burst: the last beat wins");

  b.phase("MSI-X table and PBA");
  for (uint16_t v : {uint16_t(0), uint16_t(1), uint16_t(64), uint16_t(128)}) {
    const uint16_t entry = uint16_t(RegMsixTable + 16 * v);
    if (bar_read(b, uint16_t(entry + 12)) != 1) check.fail(b.cycle, format("vector %u is not masked after reset", v));
    bar_write(b, entry, 0xFEE01003u + v);
    bar_write(b, uint16_t(entry + 4), 0x1);
    bar_write(b, uint16_t(entry + 8), 0xA5000000u + v);
    bar_write(b, uint16_t(entry + 12), 0);
    if (bar_read(b, entry) != ((0xFEE01003u + v) & ~3u)) check.fail(b.cycle, format("vector %u address", v));
    if (bar_read(b, uint16_t(entry + 4)) != 1) check.fail(b.cycle, format("vector %u upper address", v));
    if (bar_read(b, uint16_t(entry + 8)) != 0xA5000000u + v) check.fail(b.cycle, format("vector %u data", v));
    if (bar_read(b, uint16_t(entry + 12)) != 0) check.fail(b.cycle, format("vector %u mask not cleared", v));
  }
  bar_write(b, uint16_t(RegMsixTable + 16 * 129 + 8), 0x1234);
  if (bar_read(b, uint16_t(RegMsixTable + 16 * 129 + 8))) check.fail(b.cycle, "entry 129 does not read zero");
  bar_write(b, RegMsixPba, 0xFFFFFFFF);
  for (uint16_t w = 0; w < 5; ++w) {
    if (bar_read(b, uint16_t(RegMsixPba + 4 * w))) check.fail(b.cycle, format("PBA word %u not zero", w));
  }
  if (b.pins.msix.valid) check.fail(b.cycle, "MSI-X message with no completion");

  b.phase("firmware windows 2, 5 and 6");
  bool error = false;
  struct Reg {
    uint16_t address;
    uint32_t reset;
  };
  for (const Reg& r : {Reg{fwreg::SqCtrl, 0}, Reg{fwreg::SqArb, 7}, Reg{fwreg::SqStatus, 0}, Reg{fwreg::SqEvent, 0},
                       Reg{0x2020, 0}, Reg{fwreg::sq_inflight(128), 0}, Reg{fwreg::CplStatus, 0},
                       Reg{fwreg::CplEvent, 0}, Reg{0x5030, 0}, Reg{0x5400 + 4 * 77, 0}, Reg{fwreg::IrqCoalesce, 0},
                       Reg{fwreg::IrqMsgCount, 0}, Reg{fwreg::irq_cd(4), 0}}) {
    const uint32_t value = apb_access(b, false, r.address, 0, 0, &error);
    if (error || value != r.reset)
      check.fail(b.cycle, format("APB %04x reads %08x (error %d), expected %08x", r.address, value, error, r.reset));
  }
  apb_access(b, true, fwreg::SqArb, 0x07030102, 0xF, &error);
  if (error || apb_access(b, false, fwreg::SqArb, 0, 0, &error) != 0x07030102) check.fail(b.cycle, "ARB read back");
  apb_access(b, true, fwreg::IrqCoalesce, 0x7FFF0007, 0xF, &error);
  if (apb_access(b, false, fwreg::IrqCoalesce, 0, 0, &error) != 0x7FFF0007) check.fail(b.cycle, "COALESCE read back");
  apb_access(b, true, fwreg::IrqCoalesce, 0x00640009, 0x5, &error);
  if (apb_access(b, false, fwreg::IrqCoalesce, 0, 0, &error) != 0x7FFF0009)
    check.fail(b.cycle, "COALESCE TIME changed without bytes 2 and 3 both strobed");
  apb_access(b, true, fwreg::irq_cd(2), 0x80000001, 0xF, &error);
  if (apb_access(b, false, fwreg::irq_cd(2), 0, 0, &error) != 0x80000001) check.fail(b.cycle, "CD2 read back");
  for (uint16_t ro : {fwreg::SqEvent, fwreg::IrqMsgCount, fwreg::CplEvent}) {
    apb_access(b, true, ro, 1, 0xF, &error);
    if (!error) check.fail(b.cycle, format("APB write to read-only %04x without PSLVERR", ro));
  }
  for (uint16_t unmapped : {uint16_t(0x2100), uint16_t(0x5100), uint16_t(0x6008), uint16_t(0x6FFC)}) {
    apb_access(b, false, unmapped, 0, 0, &error);
    if (!error) check.fail(b.cycle, format("APB read of unmapped %04x without PSLVERR", unmapped));
  }
  if (b.pins.apb.fw_irq) check.fail(b.cycle, "fw_irq_o high with no event");
  b.run(200);
  if (b.pins.ctrl.clk_en != 0) check.fail(b.cycle, format("pm_clk_en_o %03x while idle", b.pins.ctrl.clk_en));
}

void test_enable(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("Identify and Set Features");
  const uint64_t page = b.driver.alloc_page();
  if (admin(b, AdmIdentify, 0, 1, 0, page, st::Success)) {
    std::vector<uint8_t> got(4096);
    b.host.read(page, 4096, got.data());
    if (got != b.fw.identify_data) Checker::get().fail(b.cycle, "Identify data in host memory differs from the slot");
  }
  Completion c;
  admin(b, AdmSetFeatures, 0, 0x07, 0x007F007F, 0, st::Success, &c);
  admin(b, 0xFF, 0, 0, 0, 0, st::InvalidOpcode);
  b.phase("delete and create the I/O queue pair");
  admin(b, AdmDeleteSq, 0, 1, 0, 0, st::Success);
  admin(b, AdmDeleteCq, 0, 1, 0, 0, st::Success);
  create_queue(b, s.queues[0]);
  Traffic t;
  t.commands = 20;
  run_traffic(b, t);
  finish(b);
}

void test_io_basic(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("one command of each kind");
  Traffic one;
  one.depth = 1;
  one.modes = {PtrMode::Prp};
  for (unsigned kind = 0; kind < 5 && b.ok(); ++kind) {
    one.read = kind == 0;
    one.write = kind == 1;
    one.flush = kind == 2;
    one.zeroes = kind == 3;
    one.dsm = kind == 4;
    one.commands = 4;
    run_traffic(b, one);
  }

  b.phase("write, then read the same blocks back");
  for (int i = 0; i < 8 && b.ok(); ++i) {
    Pending w;
    w.command.opcode = OpWrite;
    w.command.nsid = 1;
    w.command.slba = 1000 + 64 * i;
    w.command.nlb = uint16_t(8 * i + 7);
    w.command.cid = b.driver.next_cid();
    b.driver.build_pointer(w, b.model.stream_bytes(w.command), PtrMode::PrpOffset, false);
    b.driver.fill_write_stream(w);
    b.driver.submit(1, std::move(w));
    b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "write");
    Pending r;
    r.command.opcode = OpRead;
    r.command.nsid = 1;
    r.command.slba = 1000 + 64 * i;
    r.command.nlb = uint16_t(8 * i + 7);
    r.command.cid = b.driver.next_cid();
    b.driver.build_pointer(r, b.model.stream_bytes(r.command), PtrMode::PrpChain, true);
    b.driver.submit(1, std::move(r));
    b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "read back");
  }

  b.phase("entry checks");
  auto bad = [&](auto edit) {
    Pending p;
    p.command.opcode = OpRead;
    p.command.nsid = 1;
    p.command.nlb = 7;
    p.command.cid = b.driver.next_cid();
    b.driver.build_pointer(p, 4096, PtrMode::Prp, true);
    edit(p.command);
    b.driver.submit(1, std::move(p));
  };
  bad([](Command& c) { c.opcode = 0x7E; });
  bad([](Command& c) { c.fuse = 1; });
  bad([](Command& c) { c.nsid = 0; });
  bad([](Command& c) { c.nsid = 7; });
  bad([](Command& c) { c.prinfo = Pract; });
  bad([](Command& c) { c.nlb = 2000; });
  bad([](Command& c) { c.slba = (1u << 22) - 4; });
  bad([](Command& c) { c.dptr1 |= 2; });
  bad([](Command& c) { c.psdt = 3; });
  b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "entry check failures");

  b.phase("entry checks that fail together, reported in the order of the specification");
  bad([](Command& c) {
    c.nlb = 2000;
    c.slba = (1u << 22) - 100;
  });
  bad([](Command& c) {
    c.slba = (1u << 22) - 4;
    c.dptr1 |= 2;
  });
  b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "combined entry check failures");
  for (int which = 0; which < 2 && b.ok(); ++which) {
    Pending first;
    first.command.opcode = OpRead;
    first.command.nsid = 1;
    first.command.slba = 7000;
    first.command.nlb = 1023;
    first.command.cid = b.driver.next_cid();
    const uint16_t cid = first.command.cid;
    b.driver.build_pointer(first, b.model.stream_bytes(first.command), PtrMode::Prp, true);
    b.driver.submit(1, std::move(first), false);
    Pending second;
    second.cid_conflict = true;
    second.command.opcode = OpRead;
    second.command.nsid = 1;
    second.command.nlb = 7;
    second.command.cid = cid;
    b.driver.build_pointer(second, 4096, PtrMode::Prp, true);
    if (which == 0) second.command.dptr1 |= 2;
    if (which == 1) second.command.slba = (1u << 22) - 4;
    b.driver.submit(1, std::move(second));
    b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "CID conflict");
  }

  b.phase("Flush with NSID FFFFFFFFh, refused");
  Pending flush;
  flush.command.opcode = OpFlush;
  flush.command.nsid = 0xFFFFFFFF;
  flush.command.cid = b.driver.next_cid();
  b.driver.submit(1, std::move(flush));
  b.run_until([&] { return b.driver.outstanding() == 0; }, 200000, "broadcast Flush");
  finish(b);
}

void test_queue_wrap(Bench& b) {
  Setup s;
  s.admin_size = 4;
  s.queues = {{1, 5, 3, 1, 2}};
  if (!bring_up(b, s)) return;
  b.phase("both rings wrap many times");
  Traffic t;
  t.depth = 4;
  t.commands = 120;
  t.max_blocks = 8;
  run_traffic(b, t);
  for (int i = 0; i < 6 && b.ok(); ++i) admin(b, AdmSetFeatures, 0, 0x07, 0x007F007F, 0, st::Success);
  finish(b);
}

void test_cq_full_late(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 4, 1, 2}, {2, 16, 16, 2, 2}};
  if (!bring_up(b, s)) return;
  b.phase("CQ 1 of 4 entries full while its head doorbells come 3000 cycles late");
  b.driver.cq_doorbell_delay = 3000;
  b.driver.cq_doorbell_batch = 2;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 24;
  t.commands = 160;
  t.max_blocks = 4;

  // Count the cycles in which CQ 1 is full, and the CQ 2 completions taken meanwhile
  uint64_t full_cycles = 0, cq2_while_full = 0;
  bool cq1_full = false;
  b.on_step = [&] {
    unsigned posted = 0;
    for (uint8_t p : b.driver.queue(1).posted) posted += p ? 1 : 0;
    cq1_full = posted + 1 >= b.driver.queue(1).cq_size;
    full_cycles += cq1_full;
  };
  b.driver.on_completion = [&](uint64_t, const Completion& c) { cq2_while_full += c.sqid == 2 && cq1_full; };
  run_traffic(b, t);
  b.on_step = nullptr;
  b.driver.on_completion = nullptr;
  std::printf("[%10llu] CQ 1 full for %llu cycles, %llu CQ 2 completions meanwhile\n", (unsigned long long)b.cycle,
              (unsigned long long)full_cycles, (unsigned long long)cq2_while_full);
  if (full_cycles == 0) Checker::get().fail(b.cycle, "CQ 1 never became full");
  if (cq2_while_full == 0) Checker::get().fail(b.cycle, "no CQ 2 completion while CQ 1 was full");
  finish(b);
}

void test_bad_doorbell(Bench& b) {
  Setup s;
  s.queues = {{1, 16, 16, 1, 2}};
  if (!bring_up(b, s)) return;
  b.phase("invalid doorbell registers and values, with an Asynchronous Event Request held");
  bool aer_done = false;
  Completion aer_completion;
  Pending aer;
  aer.admin = true;
  aer.command.cid = b.driver.next_cid();
  aer.command.opcode = AdmAer;
  aer.sqe.fill(0);
  aer.sqe[0] = AdmAer;
  aer.done = [&](const Completion& c) {
    aer_completion = c;
    aer_done = true;
  };
  b.driver.submit(0, std::move(aer));
  b.run(2000);
  bar_write(b, sq_doorbell(77), 3);    // queue does not exist
  bar_write(b, cq_doorbell(77), 3);
  bar_write(b, sq_doorbell(1), 16);    // not below the size
  bar_write(b, cq_doorbell(1), 40);
  bar_write(b, cq_doorbell(1), 5);     // nothing posted
  bar_write(b, sq_doorbell(128), 1);
  b.run_until([&] { return b.fw.doorbell_events >= 6 && aer_done; }, 40000, "doorbell events and the AER");
  // Queue and kind of each refused write, as the firmware window reports them
  const uint32_t expected[6][3] = {{77, 1, 0}, {77, 0, 1}, {1, 2, 0}, {1, 0, 2}, {1, 0, 2}, {128, 1, 0}};
  for (size_t i = 0; i < 6 && i < b.fw.doorbell_event_log.size(); ++i) {
    const uint32_t e = b.fw.doorbell_event_log[i];
    if ((e & 0xFF) != expected[i][0] || ((e >> 8) & 3) != expected[i][1] || ((e >> 10) & 3) != expected[i][2])
      Checker::get().fail(b.cycle, format("doorbell event %zu is %08x, expected queue %u SQ kind %u CQ kind %u", i, e,
                                          expected[i][0], expected[i][1], expected[i][2]));
  }
  if (aer_done && (aer_completion.status != st::Success || (aer_completion.dw0 & 7) != 0 ||
                   ((aer_completion.dw0 >> 16) & 0xFF) != 0x01))
    Checker::get().fail(b.cycle, format("AER completion dw0 %08x status %s", aer_completion.dw0,
                                        aer_completion.status.text().c_str()));
  b.phase("the queues still work");
  Traffic t;
  t.commands = 40;
  run_traffic(b, t);
  finish(b);
}

void test_random_prp(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}, {3, 32, 32, 3, 2}, {4, 128, 128, 4, 2}};
  if (!bring_up(b, s)) return;
  b.phase("random Reads and Writes, PRP1, PRP2, lists and chained lists");
  b.host.config.read_latency_min = 200;
  b.host.config.read_latency_max = 900;
  Traffic t;
  t.queues = {1, 2, 3, 4};
  t.depth = 12;
  t.commands = 400;
  t.max_blocks = 300;
  t.nsid = 1;
  run_traffic(b, t);
  t.nsid = 2;
  t.max_blocks = 40;
  t.commands = 200;
  run_traffic(b, t);
  finish(b);
}

void test_host_ooo(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  b.phase("host memory out of order, interleaved, random latency and backpressure");
  HostMemConfig& h = b.host.config;
  h.interleave = true;
  h.read_latency_min = 50;
  h.read_latency_max = 2000;
  h.write_latency_min = 20;
  h.write_latency_max = 1500;
  h.ar_ready = 0.6;
  h.aw_ready = 0.6;
  h.w_ready = 0.7;
  h.r_stall = 0.3;
  b.backend.config.req_ready = 0.5;
  b.backend.config.sts_valid = 0.5;
  b.msix.ready = 0.3;
  b.bar.aw_w_skew = 0.5;
  b.bme_period = 7000;
  b.bme_low = 600;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 16;
  t.commands = 400;
  t.max_blocks = 64;
  t.read = 40;
  t.write = 40;
  t.flush = 5;
  t.zeroes = 10;
  t.dsm = 5;
  run_traffic(b, t);
  b.bme_period = 0;
  b.pins.ctrl.bus_master_en = true;
  finish(b);
}

// Two Flushes of one namespace on SQ 1 and SQ 2. The one on SQ 2 is fetched, sends its media request and
// completes while the one on SQ 1 waits unrung, as SQ 2 CID 316 did in top_host_ooo: a Flush request
// names no LBA, so the harness must not give it to the Flush that was not fetched yet.
Pending flush_command(Bench& b, bool* done) {
  Pending p;
  p.command.opcode = OpFlush;
  p.command.nsid = 1;
  p.command.cid = b.driver.next_cid();
  p.done = [done](const Completion&) { *done = true; };
  return p;
}

void test_flush_two_sq(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  for (int round = 0; round < 4 && b.ok(); ++round) {
    b.phase(format("round %d: Flush on SQ 1 unrung, Flush on SQ 2 completes", round));
    bool done1 = false, done2 = false;
    b.driver.submit(1, flush_command(b, &done1), false);
    b.driver.submit(2, flush_command(b, &done2), true);
    b.run_until([&] { return done2; }, 200000, "Flush on SQ 2");
    if (done1) Checker::get().fail(b.cycle, "the unrung Flush on SQ 1 completed");
    b.run(500 * round);
    b.driver.ring_sq(1);
    b.run_until([&] { return done1; }, 200000, "Flush on SQ 1");
  }
  b.phase("Flushes fetched on both queues at once, statuses in any order");
  b.backend.config.latency_min = 100;
  b.backend.config.latency_max = 3000;
  for (int round = 0; round < 8 && b.ok(); ++round) {
    bool done[6] = {};
    for (int i = 0; i < 6; ++i) b.driver.submit(uint16_t(1 + i % 2), flush_command(b, &done[i]), false);
    b.driver.ring_sq(2);
    b.run(b.rng.below(200));
    b.driver.ring_sq(1);
    b.run_until([&] { return std::all_of(std::begin(done), std::end(done), [](bool d) { return d; }); }, 200000,
                "six Flushes");
  }
  finish(b);
}

// A Write of 4 KiB blocks on namespace 2, PRP pointers
Pending write_command(Bench& b, uint64_t slba, uint32_t blocks) {
  Pending p;
  Command& c = p.command;
  c.opcode = OpWrite;
  c.nsid = 2;
  c.slba = slba;
  c.nlb = uint16_t(blocks - 1);
  c.cid = b.driver.next_cid();
  b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::Prp, false);
  b.driver.fill_write_stream(p);
  return p;
}

// A Write is aborted while its one chunk waits as a fill behind the fills of a longer Write, which wait
// for the held media request stream. Failing entries then use every other I/O tag once, so the next
// commands, one-chunk Writes, reach the aborted Write's tag while its fill is still on its way to
// kh_media. That fill must never be sent for the new command.
void test_stale_fill(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  // Its first 6 fills take the request path of kh_media (issue queue and builder), the other 2 wait in
  // the fill queue, so the next Write's fill is handed on from kh_buf before the abort
  b.phase("media requests held, an 8-chunk Write fills the request path");
  b.backend.config.req_ready = 0.0;
  b.driver.submit(1, write_command(b, 0, 8));
  b.run(20000);

  b.phase("a one-chunk Write behind it, aborted");
  bool aborted = false;
  Pending victim = write_command(b, 100, 1);
  const uint16_t cid = victim.command.cid;
  victim.also_allowed.push_back(st::AbortRequested);
  victim.done = [&](const Completion& c) { aborted = c.status == st::AbortRequested; };
  b.driver.submit(1, std::move(victim));
  b.run(10000);
  Completion result;
  admin(b, AdmAbort, 0, 1u | (uint32_t(cid) << 16), 0, 0, st::Success, &result);
  b.run_until([&] { return b.driver.outstanding() == 1; }, 200000, "aborted Write");
  if (!aborted) Checker::get().fail(b.cycle, "the one-chunk Write did not complete as aborted");

  b.phase("490 failing entries, each on the next I/O tag");
  const uint64_t start = b.cycle;
  unsigned sent = 0;
  while (sent < 490 && b.ok() && b.cycle - start < 400000) {
    while (sent < 490 && !b.driver.sq_full(1) && b.driver.outstanding(1) < 32) {
      Pending bad;
      bad.command.opcode = 0x7F;
      bad.command.nsid = 1;
      bad.command.cid = b.driver.next_cid();
      b.driver.submit(1, std::move(bad), false);
      ++sent;
    }
    b.driver.ring_sq(1);
    b.step();
  }
  b.run_until([&] { return b.driver.outstanding() == 1; }, 400000, "failing entries");

  b.phase("20 one-chunk Writes, one of them on the aborted Write's tag");
  for (unsigned i = 0; i < 20; ++i) b.driver.submit(1, write_command(b, 200 + 4 * i, 1));
  b.run(20000);

  b.phase("media requests released");
  b.backend.config.req_ready = 1.0;
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "all Writes");
  finish(b);
}

// Writes keep the host-to-media path busy while some of them are aborted. The fence of kh_cmdctx
// must give every aborted Write's tag back within its bound in exits, which kh_cmdctx_tags asserts,
// and never to a new command while a chunk end of the old use is on the path, which kh_nvme asserts.
void test_fence_bound(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("4-chunk Writes at QD 32 with one of the last 32 aborted every 400 cycles");
  std::vector<uint16_t> recent;
  unsigned sent = 0, aborts = 0, hits = 0, next_report = 100;
  const unsigned total = 600;
  const uint64_t start = b.cycle;
  while (sent < total && b.ok() && b.cycle - start < 3000000) {
    while (sent < total && b.driver.outstanding(1) < 32 && !b.driver.sq_full(1)) {
      Pending p = write_command(b, 4 * (sent % 1000), 4);
      p.also_allowed.push_back(st::AbortRequested);
      recent.push_back(p.command.cid);
      if (recent.size() > 32) recent.erase(recent.begin());
      b.driver.submit(1, std::move(p));
      ++sent;
    }
    b.run(400);
    Completion result;
    const uint16_t cid = recent[b.rng.below(uint32_t(recent.size()))];
    if (admin(b, AdmAbort, 0, 1u | (uint32_t(cid) << 16), 0, 0, st::Success, &result)) {
      ++aborts;
      if (!(result.dw0 & 1)) ++hits;
    }
    if (sent >= next_report) {
      b.phase(format("%u Writes sent, %u aborts, %u of them hit", sent, aborts, hits));
      next_report += 100;
    }
  }
  b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "all Writes");
  if (hits < 20) Checker::get().fail(b.cycle, format("only %u aborts hit a Write in flight", hits));
  finish(b);
}

void test_media_errors(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("media errors of every code");
  const uint8_t codes[] = {0x01, 0x02, 0x03, 0x04, 0x3F};
  for (int i = 0; i < 5; ++i) b.backend.errors.push_back({0xFF, 0, uint64_t(5000 + 1000 * i), uint64_t(5000 + 1000 * i), codes[i]});
  Traffic t;
  t.commands = 300;
  t.max_blocks = 64;
  t.lba_base = 4800;
  t.lba_span = 5200;
  t.zeroes = 10;
  run_traffic(b, t);
  b.backend.errors.clear();
  clean_traffic(b, "clean traffic afterwards, no slot lost", 100, 16, 256);
}

// Submit a faulted command alone, wait for it and require exactly the given status
static void expect_status(Bench& b, Pending& p, const Status& expected, const char* what) {
  bool done = false;
  Status got{};
  const uint16_t cid = p.command.cid;
  p.done = [&](const Completion& c) {
    got = c.status;
    done = true;
  };
  b.driver.submit(1, std::move(p));
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "faulted command");
  b.host.errors.clear();
  if (!done) {
    Checker::get().fail(b.cycle, format("%s, CID %u: no completion", what, cid));
  } else if (got != expected) {
    Checker::get().fail(b.cycle, format("%s, CID %u: status %s, expected %s", what, cid, got.text().c_str(),
                                        expected.text().c_str()));
  }
}

void test_prp_list_error(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("SLVERR on a PRP list fetch in mid-transfer");
  for (int i = 0; i < 16 && b.ok(); ++i) {
    Pending p;
    p.command.opcode = i & 1 ? OpWrite : OpRead;
    p.command.nsid = 1;
    p.command.slba = 64 * i;
    p.command.nlb = 255;  // 128 KiB, 32 list entries
    p.command.cid = b.driver.next_cid();
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), i & 2 ? PtrMode::PrpChain : PtrMode::PrpOffset,
                           p.command.opcode == OpRead);
    if (p.command.opcode == OpWrite) b.driver.fill_write_stream(p);
    // Fault the list entry of page 20
    const Walk walk = walk_prp(b.host, p.command.dptr1, p.command.dptr2, b.model.stream_bytes(p.command));
    const auto entry = walk.list_reads.at(19);
    b.host.errors.push_back({entry.first, 8, true, false});
    expect_status(b, p, st::DataTransferError, "PRP list SLVERR");
  }
  clean_traffic(b, "clean traffic afterwards, no slot or walker lost", 200, 32, 1024);
}

// SLVERR on a data read of a Write and on a data write of a Read, in mid-transfer
void test_data_errors(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("SLVERR on data reads of Writes and data writes of Reads");
  for (int i = 0; i < 16 && b.ok(); ++i) {
    Pending p;
    const bool is_read = i & 1;
    p.command.opcode = is_read ? OpRead : OpWrite;
    p.command.nsid = 1;
    p.command.slba = 64 * i;
    p.command.nlb = 63;  // 32 KiB
    p.command.cid = b.driver.next_cid();
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), i & 2 ? PtrMode::PrpChain : PtrMode::PrpOffset,
                           is_read);
    if (!is_read) b.driver.fill_write_stream(p);
    // Fault 32 bytes in the middle of the transfer
    const Walk walk = walk_prp(b.host, p.command.dptr1, p.command.dptr2, b.model.stream_bytes(p.command));
    const Segment& middle = walk.segments.at(walk.segments.size() / 2);
    b.host.errors.push_back({middle.address, 32, !is_read, is_read});
    expect_status(b, p, st::DataTransferError, is_read ? "data write SLVERR" : "data read SLVERR");
  }
  clean_traffic(b, "clean traffic afterwards, no slot, tag or walker lost", 200, 32, 256);
}

void test_write_fill_slots(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  b.phase("512 KiB Writes that need every write-class slot, media slowed");
  b.backend.config.latency_min = 4 * CyclesPerMicrosecond;
  b.backend.config.latency_max = 4 * CyclesPerMicrosecond;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 3;
  t.commands = 12;
  t.read = 20;
  t.write = 80;
  t.min_blocks = 1024;
  t.max_blocks = 1024;
  t.modes = {PtrMode::Prp, PtrMode::PrpChain};
  run_traffic(b, t);
  finish(b);
}

void test_qd512(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 64; ++q) s.queues.push_back({q, 16, 16, uint16_t(1 + q % 16), uint8_t(q % 4)});
  s.wrr = true;
  if (!bring_up(b, s)) return;
  b.fw.set_arbitration(true, 3, 1, 3, 7);
  b.phase("512 in flight over 64 queues with weighted round robin");
  Traffic t;
  for (uint16_t q = 1; q <= 64; ++q) t.queues.push_back(q);
  t.depth = 8;
  t.commands = 3000;
  t.max_blocks = 8;
  t.read = 70;
  t.write = 30;
  run_traffic(b, t);
  finish(b);
}

void test_sgl(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("SGL data blocks, bit buckets, chained segments");
  Traffic t;
  t.commands = 300;
  t.max_blocks = 64;
  t.modes = {PtrMode::Sgl, PtrMode::SglBucket};
  t.dsm = 5;
  run_traffic(b, t);
  finish(b);
}

void test_pi(Bench& b) {
  Setup s;
  s.ns[2] = {true, 512, 8, 1, 1u << 20};
  s.ns[3] = {true, 4096, 8, 2, 1u << 18};
  if (!bring_up(b, s)) return;
  b.phase("512+8 type 1, PRACT 0, PI straddling 4 KiB pages");
  Traffic t;
  t.nsid = 3;
  t.commands = 150;
  t.max_blocks = 40;
  t.prinfo = PrchkGuard | PrchkApp | PrchkRef;
  run_traffic(b, t);
  b.phase("PRACT 1, insert and strip");
  t.prinfo = Pract | PrchkGuard | PrchkRef;
  run_traffic(b, t);
  t.nsid = 4;
  run_traffic(b, t);
  b.phase("bad guard on a Write: the failing chunk never reaches media");
  for (int i = 0; i < 4 && b.ok(); ++i) {
    Pending p;
    p.command.opcode = OpWrite;
    p.command.nsid = 3;
    p.command.slba = 50000 + 64 * i;
    p.command.nlb = 31;
    p.command.prinfo = PrchkGuard;
    p.command.ilbrt = uint32_t(p.command.slba);
    p.command.cid = b.driver.next_cid();
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::PrpOffset, false);
    b.driver.fill_write_stream(p, true, 9 + 5 * i);
    b.driver.submit(1, std::move(p));
    b.run_until([&] { return b.driver.outstanding() == 0; }, 300000, "guard error");
  }
  finish(b);
}

// Abort by SQID and CID through the firmware window
void test_abort(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  for (int i = 0; i < 6 && b.ok(); ++i) {
    b.phase(format("abort %d of a long Read in flight", i));
    Pending p;
    p.command.opcode = OpRead;
    p.command.nsid = 1;
    p.command.slba = 20000 + 2048 * i;
    p.command.nlb = 1023;
    p.command.cid = b.driver.next_cid();
    p.also_allowed.push_back(st::AbortRequested);
    const uint16_t cid = p.command.cid;
    b.driver.build_pointer(p, b.model.stream_bytes(p.command), PtrMode::PrpChain, true);
    b.driver.submit(1, std::move(p));
    b.run(200 + 3000 * i);
    Completion c;
    admin(b, AdmAbort, 0, 1u | (uint32_t(cid) << 16), 0, 0, st::Success, &c);
    b.run_until([&] { return b.driver.outstanding() == 0; }, 600000, "aborted Read");
  }
  b.phase("abort of a CID that is not in flight reports not aborted");
  Completion c;
  if (admin(b, AdmAbort, 0, 1u | (0xBEEFu << 16), 0, 0, st::Success, &c) && !(c.dw0 & 1))
    Checker::get().fail(b.cycle, "Abort of an unknown CID reported aborted");
  finish(b);
}

// Controller disable with commands in flight
void test_disable(Bench& b) {
  Setup s;
  s.queues = {{1, 256, 256, 1, 2}, {2, 256, 256, 2, 2}};
  if (!bring_up(b, s)) return;
  b.phase("CC.EN to 0 with commands in flight");
  for (uint16_t q = 1; q <= 2; ++q) {
    for (int i = 0; i < 200; ++i) {
      Pending p;
      Traffic t;
      uint64_t lba = 0;
      t.max_blocks = 64;
      if (make_command(b, t, lba, p)) b.driver.submit(q, std::move(p), false);
    }
    b.driver.ring_sq(q);
  }
  b.run(3000);
  bar_write(b, RegCc, CcQueueSizes);
  uint32_t csts = 1;
  for (int i = 0; i < 2000 && (csts & 1); ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  if (csts & 1) Checker::get().fail(b.cycle, "CSTS.RDY did not fall");
  b.run(2000);
  if (!b.host.idle()) Checker::get().fail(b.cycle, "host bursts still open after CSTS.RDY fell");
  if (!b.backend.idle()) Checker::get().fail(b.cycle, "media requests still open after CSTS.RDY fell");
  b.driver.discard_all(true);
  const uint32_t aqa = bar_read(b, RegAqa);
  if (aqa != ((uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u)))
    Checker::get().fail(b.cycle, format("AQA %08x not kept over the disable", aqa));

  b.phase("enable again and run traffic");
  bar_write(b, RegCc, CcEnable | CcQueueSizes);
  csts = 0;
  for (int i = 0; i < 400 && !(csts & 1); ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  for (const QueueSpec& q : s.queues) create_queue(b, q);
  Traffic t;
  t.queues = {1, 2};
  t.commands = 200;
  t.depth = 32;
  run_traffic(b, t);
  finish(b);
}

void test_flr(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("FLR with commands in flight");
  Traffic t;
  t.commands = 0;
  for (int i = 0; i < 40; ++i) {
    Pending p;
    uint64_t lba = 0;
    if (make_command(b, t, lba, p)) b.driver.submit(1, std::move(p), false);
  }
  b.driver.ring_sq(1);
  b.run(2500);
  b.pins.ctrl.flr_req = true;
  b.run_until([&] { return b.pins.ctrl.flr_done; }, 400000, "flr_done_o");
  b.pins.ctrl.flr_req = false;
  b.phase("BAR0 and APB access in the first cycle after the FLR ends");
  bool vs_done = false, apb_done = false;
  uint32_t vs = 0;
  b.bar.read32(RegVs, [&](uint64_t, uint32_t v) {
    vs = v;
    vs_done = true;
  });
  b.apb.read(fwreg::SqArb, [&](uint64_t, uint32_t, bool e) {
    if (e) Checker::get().fail(b.cycle, "PSLVERR on the first APB access after the FLR");
    apb_done = true;
  });
  b.run_until([&] { return vs_done && apb_done; }, 2000, "first accesses after the FLR");
  if (vs != 0x00010400) Checker::get().fail(b.cycle, format("VS %08x after the FLR", vs));
  if (b.pins.ctrl.flr_done) Checker::get().fail(b.cycle, "flr_done_o still high after flr_req_i fell");
  b.driver.discard_all(false);
  const uint32_t aqa = bar_read(b, RegAqa);
  const uint32_t cc = bar_read(b, RegCc);
  const uint32_t vector_data = bar_read(b, uint16_t(RegMsixTable + 16 + 8));
  if (aqa || cc || vector_data)
    Checker::get().fail(b.cycle, format("after FLR: AQA %08x CC %08x MSI-X data %08x, expected zeros", aqa, cc,
                                        vector_data));
  b.phase("bring up again after the FLR");
  b.irq.vectors.clear();
  b.irq.cq_vector.clear();
  if (!bring_up(b, s)) return;
  Traffic again;
  again.commands = 100;
  run_traffic(b, again);
  finish(b);
}

void test_quiesce(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("quiesce with traffic and an Asynchronous Event Request held by firmware");
  Pending aer;
  aer.admin = true;
  aer.any_status = true;
  aer.command.cid = b.driver.next_cid();
  aer.command.opcode = AdmAer;
  aer.sqe.fill(0);
  aer.sqe[0] = AdmAer;
  b.driver.submit(0, std::move(aer));
  Traffic t;
  t.commands = 60;
  t.depth = 16;
  uint64_t lba = 0;
  for (int i = 0; i < 30; ++i) {
    Pending p;
    if (make_command(b, t, lba, p)) b.driver.submit(1, std::move(p), false);
  }
  b.driver.ring_sq(1);
  b.run(1500);
  b.pins.ctrl.quiesce_req = true;
  b.run_until([&] { return b.pins.ctrl.quiesce_ack; }, 600000, "pm_quiesce_ack_o");
  if (b.driver.fetched_outstanding() > 0)
    Checker::get().fail(b.cycle, format("quiesce acknowledged with %zu fetched commands outstanding",
                                        b.driver.fetched_outstanding()));
  b.phase("doorbells recorded while quiesced");
  for (int i = 0; i < 10; ++i) {
    Pending p;
    if (make_command(b, t, lba, p)) b.driver.submit(1, std::move(p), false);
  }
  b.driver.ring_sq(1);
  b.run(3000);
  if (b.host.read_bursts && b.pins.host.arvalid) Checker::get().fail(b.cycle, "fetch while quiesced");
  b.pins.ctrl.quiesce_req = false;
  b.run_until([&] { return b.driver.outstanding() <= 1; }, 400000, "resume after quiesce");
  finish(b, false);
}

void test_reset_mid(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("rst_ni in mid-traffic");
  Traffic t;
  t.commands = 0;
  uint64_t lba = 0;
  for (int i = 0; i < 40; ++i) {
    Pending p;
    if (make_command(b, t, lba, p)) b.driver.submit(1, std::move(p), false);
  }
  b.driver.ring_sq(1);
  b.run(3000);
  b.driver.discard_all(false);
  b.irq.vectors.clear();
  b.irq.cq_vector.clear();
  b.phase("bring up again, first access in the first cycle after reset");
  if (!bring_up(b, s)) return;
  Traffic again;
  again.commands = 100;
  run_traffic(b, again);
  finish(b);
}

// Measurements


// Print where the idle cycles of one host data channel went
void report_idle(Bench& b, bool r_channel, uint64_t open, uint64_t beats) {
  if (!b.have_probes) {
    Checker::get().fail(b.cycle, "no idle cause probes in this model, breakdown not measured");
    return;
  }
  b.idle.report(b.cycle, r_channel, open, beats);
}

void test_perf_seq(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}, {3, 64, 64, 3, 2}, {4, 64, 64, 4, 2}};
  if (!bring_up(b, s)) return;
  set_perf_host(b);
  for (int pass = 0; pass < 2 && b.ok(); ++pass) {
    const bool reads = pass == 0;
    b.phase(reads ? "128 KiB sequential Reads, QD 32 over 4 queues" : "128 KiB sequential Writes, QD 32 over 4 queues");
    Traffic t;
    t.queues = {1, 2, 3, 4};
    t.depth = 8;
    t.read = reads ? 100 : 0;
    t.write = reads ? 0 : 100;
    t.min_blocks = t.max_blocks = 256;
    t.sequential = true;
    t.lba_span = 1u << 21;
    t.modes = {PtrMode::Prp};
    t.commands = ~0ull;
    // Keep the queues full while the window runs
    uint64_t next_lba = 0;
    const uint64_t warm_end = b.cycle + 10000;
    bool measured = false;
    while (b.ok() && !measured) {
      for (uint16_t q : t.queues) {
        while (b.driver.outstanding(q) < t.depth && !b.driver.sq_full(q)) {
          Pending p;
          if (!make_command(b, t, next_lba, p)) break;
          b.driver.submit(q, std::move(p), false);
        }
        b.driver.ring_sq(q);
      }
      b.step();
      if (b.cycle >= warm_end) {
        b.host.start_window();
        b.idle.start();
        for (int i = 0; i < 20000 && b.ok(); ++i) {
          for (uint16_t q : t.queues) {
            while (b.driver.outstanding(q) < t.depth && !b.driver.sq_full(q)) {
              Pending p;
              if (!make_command(b, t, next_lba, p)) break;
              b.driver.submit(q, std::move(p), false);
            }
            b.driver.ring_sq(q);
          }
          b.step();
        }
        b.host.stop_window();
        measured = true;
      }
    }
    const uint64_t held = reads ? b.host.w_held() : b.host.r_held();
    const uint64_t beats = reads ? b.host.w_beats() : b.host.r_beats();
    const uint64_t open = b.host.window_cycles() - held;
    const double share = open ? double(beats) / double(open) : 0.0;
    std::printf("[%10llu] MEASURE sequential %s: %llu payload beats over %llu cycles not held back, %.1f%%, target 90%%\n",
                (unsigned long long)b.cycle, reads ? "Read (host W)" : "Write (host R)", (unsigned long long)beats,
                (unsigned long long)open, 100.0 * share);
    report_idle(b, !reads, open, beats);
    if (share < 0.90) Checker::get().fail(b.cycle, format("sequential payload %.1f%% below 90%%", 100 * share));
    b.run_until([&] { return b.driver.outstanding() == 0; }, 2000000, "drain");
  }
  finish(b);
}

void test_perf_rand(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 16; ++q) s.queues.push_back({q, 32, 32, q, 2});
  if (!bring_up(b, s)) return;
  set_perf_host(b);
  b.phase("4 KiB random Reads, QD 128 over 16 queues");
  Traffic t;
  for (uint16_t q = 1; q <= 16; ++q) t.queues.push_back(q);
  t.depth = 8;
  t.read = 100;
  t.write = 0;
  t.nsid = 2;
  t.min_blocks = t.max_blocks = 1;
  t.lba_span = 1u << 19;
  t.modes = {PtrMode::Prp};
  uint64_t next_lba = 0;
  const uint64_t warm_end = b.cycle + 10000;
  bool window = false;
  uint64_t window_end = 0;
  while (b.ok()) {
    for (uint16_t q : t.queues) {
      while (b.driver.outstanding(q) < t.depth && !b.driver.sq_full(q)) {
        Pending p;
        if (!make_command(b, t, next_lba, p)) break;
        b.driver.submit(q, std::move(p), false);
      }
      b.driver.ring_sq(q);
    }
    b.step();
    if (!window && b.cycle >= warm_end) {
      b.host.start_window();
      b.idle.start();
      window = true;
      window_end = b.cycle + 20000;
    }
    if (window && b.cycle >= window_end) break;
  }
  b.host.stop_window();
  const uint64_t open = b.host.window_cycles() - b.host.w_held();
  const double share = open ? double(b.host.w_beats()) / double(open) : 0.0;
  std::printf("[%10llu] MEASURE random 4 KiB Read (host W): %llu payload beats over %llu cycles not held back, %.1f%%, "
              "target 85%%\n",
              (unsigned long long)b.cycle, (unsigned long long)b.host.w_beats(), (unsigned long long)open,
              100.0 * share);
  report_idle(b, false, open, b.host.w_beats());
  if (share < 0.85) Checker::get().fail(b.cycle, format("random read payload %.1f%% below 85%%", 100 * share));
  b.run_until([&] { return b.driver.outstanding() == 0; }, 2000000, "drain");
  finish(b);
}

void test_idle_power(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("single commands with idle gaps: doorbell to request, clock-enable fall");
  // Firmware answers its interrupt only, because a window access wakes the unit behind it
  b.fw.poll_interval = 1u << 30;
  uint64_t worst_fall = 0;
  unsigned falls = 0;
  for (int i = 0; i < 30 && b.ok(); ++i) {
    Traffic t;
    t.commands = 1;
    t.depth = 1;
    t.max_blocks = 8;
    run_traffic(b, t);
    b.run(600);
    if (b.pins.ctrl.clk_en != 0) {
      Checker::get().fail(b.cycle, format("pm_clk_en_o %03x 600 cycles after the last completion",
                                          b.pins.ctrl.clk_en));
      continue;
    }
    const uint64_t fall = b.clk_en_all_low > b.last_entry_b ? b.clk_en_all_low - b.last_entry_b : 0;
    worst_fall = std::max(worst_fall, fall);
    ++falls;
  }
  std::printf("[%10llu] MEASURE clock-enable fall: worst %llu cycles from the last completion B over %u commands, "
              "target 32\n",
              (unsigned long long)b.cycle, (unsigned long long)worst_fall, falls);
  if (worst_fall > 32) Checker::get().fail(b.cycle, format("clock enables fell %llu cycles after the last B",
                                                           (unsigned long long)worst_fall));
  uint64_t worst = 0;
  for (uint64_t l : b.doorbell_latency) worst = std::max(worst, l);
  std::printf("[%10llu] MEASURE doorbell W handshake to pm_clk_en_o[0] rise: worst %llu cycles over %zu doorbells, "
              "target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)worst, b.doorbell_latency.size());
  if (b.doorbell_latency.empty()) Checker::get().fail(b.cycle, "no doorbell found kh_sqarb gated, nothing measured");
  if (worst > 4) Checker::get().fail(b.cycle, format("doorbell to clock enable %llu cycles", (unsigned long long)worst));
  uint64_t worst_request = 0;
  for (uint64_t l : b.doorbell_request) worst_request = std::max(worst_request, l);
  std::printf("[%10llu] MEASURE doorbell W handshake to kh_sqarb request: worst %llu cycles over %zu doorbells "
              "(%u held off by a mask), target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)worst_request, b.doorbell_request.size(),
              b.doorbell_masked);
  if (!b.have_probes) Checker::get().fail(b.cycle, "no doorbell probe in this model, request not measured");
  else if (b.doorbell_request.empty()) Checker::get().fail(b.cycle, "no doorbell reached kh_sqarb's request");
  if (worst_request > 4)
    Checker::get().fail(b.cycle, format("doorbell to kh_sqarb request %llu cycles", (unsigned long long)worst_request));
  finish(b);
}

// A BAR0 read presented in the same cycle as an SQ tail doorbell. The previous access is a write, so the
// burst engine serves the read first, while the doorbell's W beat is already accepted at the port. The
// request of kh_sqarb must still rise within 4 cycles of that W handshake.
void test_doorbell_read_beside(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("SQ tail doorbells with a 4-beat BAR0 read of CAP to CSTS in the same cycle");
  const size_t first = b.doorbell_request.size();
  unsigned reads = 0;
  for (int i = 0; i < 10 && b.ok(); ++i) {
    // Make a write the last burst, so that the read wins the turn in the engine
    bar_write(b, 0x0040, 0);
    b.bar.read_beside(sq_doorbell(1), 0x0000, 4, [&](uint64_t cycle, const std::vector<uint64_t>& data) {
      if (data.size() != 4 || data[1] != 0x0000000000010400ull) {
        Checker::get().fail(cycle, format("BAR0 read beside the doorbell returned VS %016llx",
                                          (unsigned long long)(data.size() > 1 ? data[1] : 0)));
      }
      ++reads;
    });
    Traffic t;
    t.commands = 1;
    t.depth = 1;
    t.max_blocks = 8;
    run_traffic(b, t);
    b.run(200);
  }
  if (reads != 10) Checker::get().fail(b.cycle, format("%u of 10 reads beside a doorbell ended", reads));
  uint64_t worst = 0;
  for (size_t i = first; i < b.doorbell_request.size(); ++i) worst = std::max(worst, b.doorbell_request[i]);
  std::printf("[%10llu] MEASURE doorbell W handshake to kh_sqarb request beside a 4-beat read: worst %llu cycles "
              "over %zu doorbells, target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)worst, b.doorbell_request.size() - first);
  if (!b.have_probes) Checker::get().fail(b.cycle, "no doorbell probe in this model, request not measured");
  else if (b.doorbell_request.size() == first) Checker::get().fail(b.cycle, "no doorbell reached kh_sqarb's request");
  if (worst > 4)
    Checker::get().fail(b.cycle, format("doorbell to kh_sqarb request %llu cycles", (unsigned long long)worst));

  // A single-beat read of an MSI-X vector control dword, answered by kh_irq
  b.phase("SQ tail doorbells with a single-beat read of an MSI-X table entry in the same cycle");
  const size_t second = b.doorbell_request.size();
  reads = 0;
  for (int i = 0; i < 10 && b.ok(); ++i) {
    bar_write(b, 0x0040, 0);
    b.bar.read_beside(sq_doorbell(1), uint16_t(0x2000 + 16 * 5 + 8), 1,
                      [&](uint64_t, const std::vector<uint64_t>&) { ++reads; });
    Traffic t;
    t.commands = 1;
    t.depth = 1;
    t.max_blocks = 8;
    run_traffic(b, t);
    b.run(200);
  }
  if (reads != 10) Checker::get().fail(b.cycle, format("%u of 10 MSI-X reads beside a doorbell ended", reads));
  worst = 0;
  for (size_t i = second; i < b.doorbell_request.size(); ++i) worst = std::max(worst, b.doorbell_request[i]);
  std::printf("[%10llu] MEASURE doorbell W handshake to kh_sqarb request beside a single-beat MSI-X read: worst %llu "
              "cycles over %zu doorbells, target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)worst, b.doorbell_request.size() - second);
  if (b.doorbell_request.size() == second) Checker::get().fail(b.cycle, "no doorbell reached kh_sqarb's request");
  if (worst > 4)
    Checker::get().fail(b.cycle, format("doorbell to kh_sqarb request %llu cycles", (unsigned long long)worst));
  finish(b);
}

// An MSI-X table write whose B has been returned must survive the clear of a CC.EN drain, which keeps the table.
// The table write and the reset acknowledge are issued at a range of cycle offsets, so that kh_irq takes the
// write in each of the cycles before the clear.
void test_msix_write_at_clear(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("MSI-X message data writes timed against the clear of CC.EN drains");
  const uint16_t entry = uint16_t(0x2000 + 16 * 5 + 8);  // message data of vector 5, no queue uses it
  unsigned lost = 0;
  unsigned rounds = 0;
  for (int k = -12; k <= 2 && b.ok(); ++k) {
    const uint32_t before = 0x5A000000u | uint32_t(k + 100);
    const uint32_t value = 0xA5000000u | uint32_t(k + 100);
    bar_write(b, entry, before);

    // Disable, and answer the reset event from the test rather than the firmware model
    b.fw_polling = false;
    b.run_until([&] { return b.apb.idle(); }, 10000, "firmware poll");
    bar_write(b, RegCc, CcQueueSizes);
    bool error = false;
    uint32_t pm = 0;
    for (int i = 0; i < 400 && !((pm >> 3) & 1) && b.ok(); ++i) {
      b.run(16);
      pm = apb_read(b, fwreg::PmStatus, &error);
    }
    if (!((pm >> 3) & 1)) {
      Checker::get().fail(b.cycle, format("no reset event, PM_STATUS %08x", pm));
      return;
    }
    bool w_done = false;
    bool ack_done = false;
    uint64_t b_cycle = 0;
    uint64_t ack_cycle = 0;
    auto table_write = [&] {
      b.bar.write32(entry, value, [&](uint64_t c) {
        w_done = true;
        b_cycle = c;
      });
    };
    auto ack = [&] {
      b.apb.write(fwreg::ResetAck, 1, [&](uint64_t c, uint32_t, bool) {
        ack_done = true;
        ack_cycle = c;
      });
    };
    if (k < 0) {
      table_write();
      b.run(unsigned(-k));
      ack();
    } else {
      ack();
      b.run(unsigned(k));
      table_write();
    }
    b.run_until([&] { return w_done && ack_done; }, 10000, "table write and reset acknowledge");
    b.fw_polling = true;
    uint32_t csts = 1;
    for (int i = 0; i < 200 && (csts & 1); ++i) {
      b.run(32);
      csts = bar_read(b, RegCsts);
    }
    if (csts & 1) {
      Checker::get().fail(b.cycle, "CSTS.RDY did not fall");
      return;
    }
    b.driver.discard_all(true);
    const uint32_t got = bar_read(b, entry);
    ++rounds;
    if (got != value) {
      ++lost;
      Checker::get().fail(b.cycle, format("offset %d: message data %08x after the drain, written %08x with its B at "
                                          "cycle %llu, reset acknowledge at cycle %llu",
                                          k, got, value, (unsigned long long)b_cycle,
                                          (unsigned long long)ack_cycle));
    }

    // Enable again for the next round
    bar_write(b, RegCc, CcEnable | CcQueueSizes);
    csts = 0;
    for (int i = 0; i < 400 && !(csts & 1); ++i) {
      b.run(64);
      csts = bar_read(b, RegCsts);
    }
    if (!(csts & 1)) {
      Checker::get().fail(b.cycle, "CSTS.RDY did not rise after the enable");
      return;
    }
  }
  std::printf("[%10llu] MEASURE MSI-X table writes lost at a CC.EN clear: %u of %u\n", (unsigned long long)b.cycle,
              lost, rounds);
  finish(b);
}

// An MSI-X table write whose W beat is accepted before the clear of an FLR, or in the clear cycle, is lost with the
// rest of the table, and one accepted after the clear cycle is kept. The table write and the reset acknowledge are
// issued at a range of cycle offsets. The clear is the cycle in which every clock-enable request is high, which kh_pm
// forces for the clear alone while the drained units are idle.
void test_msix_write_at_flr(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("MSI-X message data writes timed against the clear of FLR drains");
  const uint16_t entry = uint16_t(RegMsixTable + 16 * 5 + 8);  // message data of vector 5, no queue uses it
  unsigned wrong = 0;
  unsigned before = 0;
  unsigned rounds = 0;
  for (int k = -12; k <= 2 && b.ok(); ++k) {
    const uint32_t value = 0xA5000000u | uint32_t(k + 100);

    // Request the FLR, and answer the reset event from the test rather than the firmware model
    b.fw_polling = false;
    b.run_until([&] { return b.apb.idle(); }, 10000, "firmware poll");
    b.pins.ctrl.flr_req = true;
    bool error = false;
    uint32_t pm = 0;
    for (int i = 0; i < 400 && !((pm >> 3) & 1) && b.ok(); ++i) {
      b.run(16);
      pm = apb_read(b, fwreg::PmStatus, &error);
    }
    if (!((pm >> 3) & 1)) {
      Checker::get().fail(b.cycle, format("no reset event in the FLR drain, PM_STATUS %08x", pm));
      return;
    }

    // Record the W handshake of the table write beside the bench's own use of it
    uint64_t w_cycle = 0;
    bool w_seen = false;
    const auto bench_on_w = b.bar.on_w;
    b.bar.on_w = [&](uint64_t c, uint16_t address, uint32_t v) {
      if (bench_on_w) bench_on_w(c, address, v);
      if (address == entry) {
        w_cycle = c;
        w_seen = true;
      }
    };
    bool w_done = false;
    bool ack_done = false;
    auto table_write = [&] { b.bar.write32(entry, value, [&](uint64_t) { w_done = true; }); };
    auto ack = [&] { b.apb.write(fwreg::ResetAck, 1, [&](uint64_t, uint32_t, bool) { ack_done = true; }); };
    uint64_t clear_cycle = 0;
    auto note_clear = [&] {
      if (clear_cycle == 0 && b.clk_en_prev == 0x3FF) clear_cycle = b.cycle - 1;
    };
    auto run_noting = [&](unsigned cycles) {
      for (unsigned i = 0; i < cycles; ++i) {
        b.run(1);
        note_clear();
      }
    };
    if (k < 0) {
      table_write();
      run_noting(unsigned(-k));
      ack();
    } else {
      ack();
      run_noting(unsigned(k));
      table_write();
    }

    // Find the clear cycle while both finish and the FLR ends
    b.run_until(
        [&] {
          note_clear();
          return w_done && ack_done && b.pins.ctrl.flr_done;
        },
        10000, "table write, reset acknowledge and flr_done_o");
    b.bar.on_w = bench_on_w;
    b.fw_polling = true;
    b.pins.ctrl.flr_req = false;
    b.run(16);
    if (!w_seen || clear_cycle == 0) {
      Checker::get().fail(b.cycle, format("offset %d: W handshake %s, clear %s", k, w_seen ? "seen" : "not seen",
                                          clear_cycle ? "seen" : "not seen"));
      return;
    }
    b.driver.discard_all(false);
    const uint32_t got = bar_read(b, entry);
    const bool lost_expected = w_cycle <= clear_cycle;
    const uint32_t want = lost_expected ? 0 : value;
    ++rounds;
    if (lost_expected) ++before;
    std::printf("[%10llu] offset %d: W handshake at cycle %llu, clear at cycle %llu, message data %08x after the "
                "FLR, expected %08x\n",
                (unsigned long long)b.cycle, k, (unsigned long long)w_cycle, (unsigned long long)clear_cycle, got,
                want);
    if (got != want) {
      ++wrong;
      Checker::get().fail(b.cycle, format("offset %d: message data %08x after the FLR, expected %08x (W handshake "
                                          "%lld cycles from the clear)",
                                          k, got, want, (long long)w_cycle - (long long)clear_cycle));
    }

    // Bring the controller up again for the next round
    b.phase("bring up again after the FLR");
    b.irq.vectors.clear();
    b.irq.cq_vector.clear();
    if (!bring_up(b, s)) return;
  }
  std::printf("[%10llu] MEASURE MSI-X table writes against an FLR clear: %u of %u wrong, %u accepted before or in "
              "the clear cycle\n",
              (unsigned long long)b.cycle, wrong, rounds, before);
  if (before == 0 || before == rounds)
    Checker::get().fail(b.cycle, "the offsets did not put table writes on both sides of the clear");
  finish(b);
}

void test_msix_agg(Bench& b) {
  Setup s;
  s.queues = {{1, 128, 128, 1, 2}, {2, 128, 128, 2, 2}};
  if (!bring_up(b, s)) return;
  b.phase("aggregation threshold 8, time 100 ticks");
  b.fw.set_coalescing(7, 100);
  b.irq.threshold = 8;
  b.irq.time_cycles = 100 * CyclesPerMicrosecond;
  b.irq.enforce_time = true;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 32;
  t.commands = 800;
  t.max_blocks = 8;
  run_traffic(b, t);
  b.phase("function mask set for part of the traffic, pending messages after it clears");
  b.irq.enforce_time = false;
  b.mask_period = 30000;
  b.mask_high = 10000;
  t.commands = 400;
  run_traffic(b, t);
  b.mask_period = 0;
  b.pins.msix.func_mask = false;
  b.run(100 * CyclesPerMicrosecond + 2000);
  for (const auto& entry : b.irq.vectors) {
    std::printf("[%10llu] MEASURE MSI-X vector %u: %llu entries, %llu messages, longest wait %llu cycles\n",
                (unsigned long long)b.cycle, entry.first, (unsigned long long)entry.second.entries,
                (unsigned long long)entry.second.messages, (unsigned long long)entry.second.max_wait);
  }
  b.irq.final_check(b.cycle, true);
  finish(b);
}

void test_bank_ratio(Bench& b) {
  Setup s;
  s.ns[2] = {true, 512, 8, 1, 1u << 20};
  if (!bring_up(b, s)) return;
  b.phase("bank accesses against the payload minimum");
  uint64_t base_selects = 0, base_payload = 0;
  bool ready = false;
  if (!b.fw.read_bank_counters([&](uint64_t selects, uint64_t payload) {
        base_selects = selects;
        base_payload = payload;
        ready = true;
      })) {
    Checker::get().fail(b.cycle, "firmware: the window 3 bank counters are not specified yet (doc/units)");
    return;
  }
  b.run_until([&] { return ready; }, 10000, "bank counters");
  Traffic t;
  t.commands = 200;
  t.min_blocks = 64;
  t.max_blocks = 256;
  run_traffic(b, t);
  ready = false;
  uint64_t selects = 0, payload = 0;
  b.fw.read_bank_counters([&](uint64_t s2, uint64_t p2) {
    selects = s2 - base_selects;
    payload = p2 - base_payload;
    ready = true;
  });
  b.run_until([&] { return ready; }, 10000, "bank counters");
  const double ratio = payload ? double(selects) / double(payload) : 0.0;
  std::printf("[%10llu] MEASURE bank selects %llu against a payload minimum of %llu: %.3fx, target 1.05x\n",
              (unsigned long long)b.cycle, (unsigned long long)selects, (unsigned long long)payload, ratio);
  if (payload == 0 || ratio > 1.05) Checker::get().fail(b.cycle, format("bank access ratio %.3f", ratio));
  if (!b.lean) {
    b.phase("the same on 512+8 blocks with PI");
    ready = false;
    b.fw.read_bank_counters([&](uint64_t s1, uint64_t p1) {
      base_selects = s1;
      base_payload = p1;
      ready = true;
    });
    b.run_until([&] { return ready; }, 10000, "bank counters");
    Traffic pi = t;
    pi.nsid = 3;
    pi.prinfo = PrchkGuard;
    run_traffic(b, pi);
    ready = false;
    b.fw.read_bank_counters([&](uint64_t s2, uint64_t p2) {
      selects = s2 - base_selects;
      payload = p2 - base_payload;
      ready = true;
    });
    b.run_until([&] { return ready; }, 10000, "bank counters");
    const double pi_ratio = payload ? double(selects) / double(payload) : 0.0;
    std::printf("[%10llu] MEASURE bank selects %llu against a payload minimum of %llu with PI: %.3fx, target 1.05x\n",
                (unsigned long long)b.cycle, (unsigned long long)selects, (unsigned long long)payload, pi_ratio);
    if (payload == 0 || pi_ratio > 1.05) Checker::get().fail(b.cycle, format("bank access ratio with PI %.3f", pi_ratio));
  }
  finish(b);
}

// Wait for CSTS.RDY to reach the given value
bool wait_ready(Bench& b, bool ready, int polls) {
  uint32_t csts = ready ? 0 : 1;
  for (int i = 0; i < polls && bool(csts & 1) != ready; ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  return bool(csts & 1) == ready;
}

// Submit commands on a queue without waiting for them
void submit_batch(Bench& b, uint16_t q, unsigned count, uint64_t lba_base) {
  Traffic t;
  t.max_blocks = 16;
  t.lba_base = lba_base;
  uint64_t lba = lba_base;
  for (unsigned i = 0; i < count; ++i) {
    Pending p;
    if (make_command(b, t, lba, p)) b.driver.submit(q, std::move(p), false);
  }
  b.driver.ring_sq(q);
}

// CQ write SLVERR in mid-traffic, then a controller disable that must drain
void test_cq_write_error(Bench& b) {
  Setup s;
  s.queues = {{1, 128, 128, 1, 2}, {2, 128, 128, 2, 2}};
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  b.phase("traffic on both queues, then every CQ 1 write answered with SLVERR");
  submit_batch(b, 1, 60, 0);
  submit_batch(b, 2, 60, 30000);
  b.run_until([&] { return b.driver.stats.completed >= 20; }, 400000, "first completions");
  const uint64_t cq1_base = b.driver.queue(1).cq_base;
  b.host.errors.push_back({cq1_base, 16ull * 128, false, true});
  if (!b.run_until([&] { return b.fw.cq_halts >= 1; }, 400000, "CQ write error event")) return;
  std::printf("[%10llu] CQ 1 halted after %llu completions\n", (unsigned long long)b.cycle,
              (unsigned long long)b.driver.stats.completed);

  b.phase("the halted CQ shows in HALT0 and keeps entries staged, CQ 2 still completes");
  bool error = false;
  const uint32_t halt0 = apb_access(b, false, 0x5020, 0, 0, &error);
  if (error || !(halt0 & 2))
    check.fail(b.cycle, format("kh_cpl HALT0 %08x (error %d), expected CQ 1 halted", halt0, error));
  b.run_until([&] { return b.driver.outstanding(2) == 0; }, 600000, "CQ 2 completions while CQ 1 is halted");
  if (b.driver.outstanding(1) == 0) check.fail(b.cycle, "no command of SQ 1 left behind the halted CQ");
  const uint32_t pending1 = apb_access(b, false, uint16_t(0x5400 + 4), 0, 0, &error);
  // The failed entries stay reserved: the reserved tail is ahead of every entry the host could release
  apb_access(b, true, 0x0050, 1, 0xF, &error);
  const uint32_t ptr_cq = apb_access(b, false, 0x0058, 0, 0, &error);
  const QueueState& cq1 = b.driver.queue(1);
  if ((ptr_cq >> 16) != cq1.write_slot)
    check.fail(b.cycle, format("CQ 1 reserved tail %u, expected %u with the failed entries", ptr_cq >> 16,
                               cq1.write_slot));
  std::printf("[%10llu] %zu commands of SQ 1 open, PENDING(1) = %u, CQ 1 head %u, reserved tail %u\n",
              (unsigned long long)b.cycle, b.driver.outstanding(1), pending1 & 0x3FF, ptr_cq & 0xFFFF, ptr_cq >> 16);
  b.host.errors.clear();

  b.phase("CC.EN 1 to 0 drains with CQ 1 halted");
  bar_write(b, RegCc, CcQueueSizes);
  if (!wait_ready(b, false, 2000)) {
    check.fail(b.cycle, "CSTS.RDY did not fall: the drain hangs behind the halted CQ");
    return;
  }
  b.run(2000);
  if (!b.host.idle()) check.fail(b.cycle, "host bursts still open after CSTS.RDY fell");
  if (!b.backend.idle()) check.fail(b.cycle, "media requests still open after CSTS.RDY fell");
  const uint32_t halt_after = apb_access(b, false, 0x5020, 0, 0, &error);
  const uint32_t pending_after = apb_access(b, false, uint16_t(0x5400 + 4), 0, 0, &error);
  const uint32_t ptr_after = apb_access(b, false, 0x0058, 0, 0, &error);
  if (halt_after || pending_after || ptr_after)
    check.fail(b.cycle, format("after the clear HALT0 %08x PENDING(1) %u PTR_CQ(1) %08x, expected zeros", halt_after,
                               pending_after, ptr_after));
  if (b.fw.cq_drops) check.fail(b.cycle, format("%u completions dropped for a missing CQ", b.fw.cq_drops));
  b.driver.discard_all(true);

  b.phase("enable again, both queues run");
  bar_write(b, RegCc, CcEnable | CcQueueSizes);
  if (!wait_ready(b, true, 400)) {
    check.fail(b.cycle, "CSTS.RDY did not rise after the second enable");
    return;
  }
  for (const QueueSpec& q : s.queues) create_queue(b, q);
  Traffic t;
  t.queues = {1, 2};
  t.commands = 200;
  t.depth = 32;
  run_traffic(b, t);

  b.phase("CQ 2 write error, then an FLR drains with CQ 2 halted");
  const unsigned halts = b.fw.cq_halts;
  submit_batch(b, 1, 40, 0);
  submit_batch(b, 2, 40, 30000);
  b.run_until([&] { return b.driver.stats.completed >= 10; }, 400000, "first completions");
  b.host.errors.push_back({b.driver.queue(2).cq_base, 16ull * 128, false, true});
  if (!b.run_until([&] { return b.fw.cq_halts > halts; }, 400000, "CQ 2 write error event")) return;
  b.run_until([&] { return b.driver.outstanding(1) == 0; }, 600000, "CQ 1 completions while CQ 2 is halted");
  b.host.errors.clear();
  b.pins.ctrl.flr_req = true;
  if (!b.run_until([&] { return b.pins.ctrl.flr_done; }, 400000, "flr_done_o with CQ 2 halted")) return;
  b.pins.ctrl.flr_req = false;
  b.run(10);
  b.driver.discard_all(false);
  b.irq.vectors.clear();
  b.irq.cq_vector.clear();

  // Without rst_ni: the FLR clear alone must leave the block ready to run
  b.phase("MSI-X table, admin queue and enable after the FLR, both queues run");
  program_vector(b, 0, false);
  for (const QueueSpec& q : s.queues) program_vector(b, q.vector, true);
  b.driver.define_queue(0, s.admin_size, s.admin_size, 0, 0);
  b.irq.cq_vector[0] = 0;
  bar_write(b, RegAqa, (uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u));
  bar_write64(b, RegAsq, b.driver.queue(0).sq_base);
  bar_write64(b, RegAcq, b.driver.queue(0).cq_base);
  bar_write(b, RegCc, CcEnable | CcQueueSizes);
  if (!wait_ready(b, true, 400)) {
    check.fail(b.cycle, "CSTS.RDY did not rise after the FLR");
    return;
  }
  for (const QueueSpec& q : s.queues) create_queue(b, q);
  run_traffic(b, t);
  finish(b);
}

// Delete I/O CQ while its SQ is still bound is refused, and the pair keeps working
void test_delete_cq_bound(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("Delete I/O CQ 1 with SQ 1 bound: Invalid Queue Deletion");
  admin(b, AdmDeleteCq, 0, 1, 0, 0, Status{1, 0x0C});
  b.phase("the pair still runs");
  Traffic t;
  t.commands = 40;
  run_traffic(b, t);
  b.phase("Delete SQ 1, then CQ 1, then create the pair again");
  admin(b, AdmDeleteSq, 0, 1, 0, 0, st::Success);
  admin(b, AdmDeleteCq, 0, 1, 0, 0, st::Success);
  create_queue(b, s.queues[0]);
  run_traffic(b, t);
  finish(b);
}

// Create I/O CQ with an interrupt vector beyond the 129 of the table is refused
void test_cq_vector_range(Bench& b) {
  Setup s;
  s.queues.clear();
  if (!bring_up(b, s)) return;
  b.phase("Create I/O CQ 1 with IV 129: Invalid Interrupt Vector");
  b.driver.define_queue(1, 64, 64, 1, 129);
  const uint64_t cq_base = b.driver.queue(1).cq_base;
  admin(b, AdmCreateCq, 0, (63u << 16) | 1u, (129u << 16) | 2 | 1, cq_base, Status{1, 0x08});
  admin(b, AdmCreateCq, 0, (63u << 16) | 1u, (255u << 16) | 2 | 1, cq_base, Status{1, 0x08});
  admin(b, AdmCreateCq, 0, (63u << 16) | 1u, (256u << 16) | 2 | 1, cq_base, Status{1, 0x08});
  b.phase("IV 128 is accepted, and the pair runs on it");
  program_vector(b, 128, true);
  if (!create_queue(b, {1, 64, 64, 128, 2})) return;
  Traffic t;
  t.commands = 40;
  run_traffic(b, t);
  bool error = false;
  const uint32_t irq_status = apb_access(b, false, fwreg::IrqStatus, 0, 0, &error);
  if (error || irq_status)
    Checker::get().fail(b.cycle, format("kh_irq STATUS %08x (error %d): an event for a vector beyond the table",
                                        irq_status, error));
  if (b.irq.vectors[128].messages == 0) Checker::get().fail(b.cycle, "no MSI-X message on vector 128");
  finish(b);
}

// Count the MSI-X messages of one vector
size_t vector_messages(Bench& b, uint16_t vector) {
  const IrqCheck::Vector& v = b.irq.vectors[vector];
  size_t n = 0;
  for (const MsixMessage& m : b.msix.messages) n += (m.address == v.address && m.data == v.data);
  return n;
}

// Read the PBA bits of vectors 0 to 63
uint64_t read_pba(Bench& b) { return bar_read(b, RegMsixPba) | uint64_t(bar_read(b, RegMsixPba + 4)) << 32; }

// Per-vector mask, function mask and MSI-X disable: the PBA holds the message until unmask
void test_msix_mask(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  Traffic t;
  t.queues = {1};
  t.commands = 12;
  t.depth = 4;
  t.max_blocks = 4;

  b.phase("vector 1 masked: pending bit set, no message");
  const uint16_t control1 = uint16_t(RegMsixTable + 16 * 1 + 12);
  bar_write(b, control1, 1);
  if (bar_read(b, control1) != 1) check.fail(b.cycle, "vector 1 mask bit does not read back");
  size_t before1 = vector_messages(b, 1);
  const size_t before2 = vector_messages(b, 2);
  run_traffic(b, t);
  t.queues = {2};
  run_traffic(b, t);
  b.run(500);
  if (vector_messages(b, 1) != before1) check.fail(b.cycle, "MSI-X message sent for masked vector 1");
  if (vector_messages(b, 2) == before2) check.fail(b.cycle, "no MSI-X message for unmasked vector 2");
  uint64_t pba = read_pba(b);
  if ((pba & 0x6) != 0x2) check.fail(b.cycle, format("PBA %016llx with vector 1 masked, expected bit 1 only",
                                                     (unsigned long long)pba));

  b.phase("vector 1 unmasked: one message, pending bit clear");
  bar_write(b, control1, 0);
  b.run(300);
  if (vector_messages(b, 1) != before1 + 1)
    check.fail(b.cycle, format("%zu messages for vector 1 on unmask, expected 1", vector_messages(b, 1) - before1));
  pba = read_pba(b);
  if (pba & 0x2) check.fail(b.cycle, format("PBA %016llx after unmask", (unsigned long long)pba));

  b.phase("function mask: both vectors pending, no message");
  b.pins.msix.func_mask = true;
  before1 = vector_messages(b, 1);
  const size_t masked2 = vector_messages(b, 2);
  t.queues = {1, 2};
  run_traffic(b, t);
  b.run(500);
  if (vector_messages(b, 1) != before1 || vector_messages(b, 2) != masked2)
    check.fail(b.cycle, "MSI-X message sent under the function mask");
  pba = read_pba(b);
  if ((pba & 0x6) != 0x6) check.fail(b.cycle, format("PBA %016llx under the function mask, expected bits 1 and 2",
                                                     (unsigned long long)pba));
  if (bar_read(b, control1) != 0) check.fail(b.cycle, "the function mask changed the vector control bit");

  b.phase("function mask cleared: one message per pending vector");
  b.pins.msix.func_mask = false;
  b.run(300);
  if (vector_messages(b, 1) != before1 + 1 || vector_messages(b, 2) != masked2 + 1)
    check.fail(b.cycle, format("%zu and %zu messages on function unmask, expected 1 and 1",
                               vector_messages(b, 1) - before1, vector_messages(b, 2) - masked2));
  if (read_pba(b) & 0x6) check.fail(b.cycle, "PBA bits still set after the function mask cleared");

  b.phase("MSI-X disabled: pending, then sent when enabled");
  b.pins.msix.enable = false;
  before1 = vector_messages(b, 1);
  t.queues = {1};
  run_traffic(b, t);
  b.run(500);
  if (vector_messages(b, 1) != before1) check.fail(b.cycle, "MSI-X message sent while MSI-X is disabled");
  if (!(read_pba(b) & 0x2)) check.fail(b.cycle, "vector 1 not pending while MSI-X is disabled");
  b.pins.msix.enable = true;
  b.run(300);
  if (vector_messages(b, 1) != before1 + 1) check.fail(b.cycle, "no single message when MSI-X was enabled");
  b.irq.final_check(b.cycle, false);
  finish(b);
}

// Function mask, then MSI-X disable, cleared while kh_irq has its clock stopped and a pending bit set
void test_msix_unmask_gated(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  Traffic t;
  t.queues = {1};
  t.commands = 4;
  t.depth = 2;
  t.max_blocks = 2;
  constexpr uint16_t IrqClock = 1u << 9;

  for (int pass = 0; pass < 2; ++pass) {
    const bool by_enable = pass == 1;
    const char* cause = by_enable ? "MSI-X disable" : "function mask";
    b.phase(format("%s: vector 1 pending", cause));
    if (by_enable)
      b.pins.msix.enable = false;
    else
      b.pins.msix.func_mask = true;
    const size_t before = vector_messages(b, 1);
    run_traffic(b, t);
    b.run(500);
    if (vector_messages(b, 1) != before) check.fail(b.cycle, format("MSI-X message sent under the %s", cause));
    if (!(read_pba(b) & 0x2)) check.fail(b.cycle, format("vector 1 not pending under the %s", cause));

    // Wait for the clock of kh_irq to stop
    uint64_t waited = 0;
    while ((b.pins.ctrl.clk_en & IrqClock) && waited < 2000) {
      b.run(1);
      ++waited;
    }
    if (b.pins.ctrl.clk_en & IrqClock) check.fail(b.cycle, "kh_irq clock still on 2,000 cycles after the PBA read");
    b.run(100);
    std::printf("  kh_irq clock enable %s at cycle %llu, vector 1 pending\n",
                (b.pins.ctrl.clk_en & IrqClock) ? "high" : "low", (unsigned long long)b.cycle);

    // Open the function and give the message time to leave
    b.phase(format("%s lifted with the clock of kh_irq stopped", cause));
    if (by_enable)
      b.pins.msix.enable = true;
    else
      b.pins.msix.func_mask = false;
    const uint64_t lifted = b.cycle;
    b.run(1000);
    const size_t sent = vector_messages(b, 1) - before;
    const IrqCheck::Vector& vector1 = b.irq.vectors[1];
    for (const MsixMessage& m : b.msix.messages) {
      if (m.cycle >= lifted && m.address == vector1.address && m.data == vector1.data) {
        std::printf("  vector 1 message %llu cycles after the %s was lifted\n",
                    (unsigned long long)(m.cycle - lifted), cause);
        break;
      }
    }
    if (sent != 1)
      check.fail(b.cycle, format("%zu messages for pending vector 1 within 1,000 cycles after the %s was lifted, "
                                 "expected 1",
                                 sent, cause));

    // Wake the unit by a PBA read, so the next pass starts with nothing pending
    read_pba(b);
    b.run(300);
    if (vector_messages(b, 1) - before != 1)
      check.fail(b.cycle, format("%zu messages for vector 1 after the PBA read, expected 1",
                                 vector_messages(b, 1) - before));
  }
  finish(b);
}

// SGL data made of many short pieces
enum class SglPieces { Blocks64, OddWithBuckets, Blocks1K, Mixed };

// Lay out the pieces, per_segment descriptors to a segment, segments chained
void build_short_sgl(Bench& b, Pending& p, uint64_t length, SglPieces shape, unsigned per_segment, bool is_read) {
  Command& c = p.command;
  c.psdt = 1;
  if (shape == SglPieces::Mixed) {
    const SglPieces pick[] = {SglPieces::Blocks64, SglPieces::OddWithBuckets, SglPieces::Blocks1K};
    shape = pick[b.rng.below(3)];
  }
  std::vector<Segment> pieces;
  uint64_t page = 0;
  uint32_t cursor = 4096;
  uint64_t left = length;
  while (left) {
    uint32_t piece = shape == SglPieces::Blocks1K ? 1024 : 64;
    bool bucket = false;
    uint32_t gap = 0;
    if (shape == SglPieces::OddWithBuckets) {
      piece = b.rng.chance(0.4) ? 1 : 2 * b.rng.below(40) + 1;
      bucket = is_read && b.rng.chance(0.25);
      gap = b.rng.below(8);
    }
    piece = uint32_t(std::min<uint64_t>(piece, left));
    uint64_t address = 0;
    if (!bucket) {
      if (cursor + gap + piece > 4096) {
        page = b.driver.alloc_page();
        p.pages.push_back(page);
        cursor = 0;
      }
      cursor += gap;
      address = page + cursor;
      cursor += piece;
    }
    pieces.push_back({address, piece, bucket});
    left -= piece;
  }

  // Write the segments, each in its own page, the last one without a link
  const size_t count = pieces.size();
  const size_t segments = (count + per_segment - 1) / per_segment;
  std::vector<uint64_t> at(segments);
  std::vector<uint32_t> bytes(segments);
  for (size_t k = 0; k < segments; ++k) {
    const size_t first = k * per_segment;
    const size_t n = std::min<size_t>(per_segment, count - first);
    bytes[k] = uint32_t(16 * (n + (k + 1 < segments ? 1 : 0)));
    const uint64_t seg_page = b.driver.alloc_page();
    p.pages.push_back(seg_page);
    at[k] = seg_page + 16 * b.rng.below((4096 - bytes[k]) / 16 + 1);
  }
  auto link_type = [&](size_t k) { return uint64_t(k + 1 == segments ? 0x30 : 0x20) << 56; };
  for (size_t k = 0; k < segments; ++k) {
    const size_t first = k * per_segment;
    const size_t n = std::min<size_t>(per_segment, count - first);
    for (size_t i = 0; i < n; ++i) {
      const Segment& s = pieces[first + i];
      host_write_descriptor(b, at[k] + 16 * i, s.address, uint64_t(s.length) | (uint64_t(s.bucket ? 0x10 : 0) << 56));
    }
    if (k + 1 < segments) host_write_descriptor(b, at[k] + 16 * n, at[k + 1], uint64_t(bytes[k + 1]) | link_type(k + 1));
  }
  c.dptr1 = at[0];
  c.dptr2 = uint64_t(bytes[0]) | link_type(0);
  if (is_read) {
    for (const Segment& s : pieces) {
      if (!s.bucket) p.owned.push_back({s.address, s.length});
    }
  }
}

// A Read or Write with an SGL of short pieces, or with PRPs when shape is null
bool make_short_sgl(Bench& b, unsigned read_percent, const SglPieces* shape, unsigned per_segment,
                    uint32_t min_blocks, uint32_t max_blocks, Pending& p) {
  Command& c = p.command;
  c.opcode = b.rng.below(100) < read_percent ? OpRead : OpWrite;
  c.cid = b.driver.next_cid();
  c.nsid = 1;
  const uint32_t blocks = b.rng.range(min_blocks, max_blocks);
  c.nlb = uint16_t(blocks - 1);
  bool placed = false;
  for (int attempt = 0; attempt < 16 && !placed; ++attempt) {
    c.slba = b.rng.below((1u << 16) - blocks);
    placed = b.driver.lba_free(0, c.slba, blocks);
  }
  if (!placed) return false;
  if (c.opcode == OpRead) c.apptag = 0;
  if (shape) {
    build_short_sgl(b, p, b.model.stream_bytes(c), *shape, per_segment, c.opcode == OpRead);
  } else {
    b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::Prp, c.opcode == OpRead);
  }
  if (c.opcode != OpRead) b.driver.fill_write_stream(p);
  return true;
}

// Keep each queue at its depth with commands from make until count are submitted
bool run_made(Bench& b, const std::vector<uint16_t>& queues, unsigned depth, uint64_t count,
              const std::function<bool(Pending&)>& make, uint64_t limit) {
  uint64_t submitted = 0;
  const uint64_t start = b.cycle;
  while (submitted < count && b.ok()) {
    for (uint16_t q : queues) {
      while (submitted < count && b.driver.outstanding(q) < depth && !b.driver.sq_full(q)) {
        Pending p;
        if (!make(p)) break;
        b.driver.submit(q, std::move(p), false);
        ++submitted;
      }
      b.driver.ring_sq(q);
    }
    b.step();
    if (b.cycle - start > limit) {
      Checker::get().fail(b.cycle, "watchdog: commands did not finish");
      return false;
    }
  }
  return b.run_until([&] { return b.driver.outstanding() == 0; }, limit, "all commands complete");
}

// SGL chunks of more descriptors than kh_dmard queues for a stream
void test_sgl_short(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 4; ++q) s.queues.push_back({q, 32, 32, q, 0});
  if (!bring_up(b, s)) return;

  b.phase("4 KiB chunks of 64-byte SGL data blocks, one command at a time");
  SglPieces shape = SglPieces::Blocks64;
  run_made(b, {1}, 1, 16, [&](Pending& p) { return make_short_sgl(b, 50, &shape, 100, 8, 24, p); }, 2000000);

  b.phase("1-byte and odd-length SGL data blocks with bit buckets, one command at a time");
  shape = SglPieces::OddWithBuckets;
  run_made(b, {1}, 1, 16, [&](Pending& p) { return make_short_sgl(b, 50, &shape, 60, 1, 12, p); }, 4000000);

  b.phase("four walkers at once on short SGL data blocks");
  shape = SglPieces::Mixed;
  run_made(b, {1, 2, 3, 4}, 2, 64,
           [&](Pending& p) { return make_short_sgl(b, 50, &shape, 1 + b.rng.below(80), 1, 16, p); }, 8000000);
  finish(b);
}

// PRP Read latency with and without an SGL Read of one descriptor per segment,
// each descriptor a block of the given shape, sgl_blocks 512-byte blocks long
void sgl_walk_latency(Bench& b, SglPieces sgl_shape, uint32_t sgl_blocks, const char* label) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 4; ++q) s.queues.push_back({q, 32, 32, q, 0});
  if (!bring_up(b, s)) return;
  b.backend.config.latency_min = 960;
  b.backend.config.latency_max = 960;
  const uint64_t list_read = b.host.config.read_latency_max;
  const std::vector<uint16_t> prp_queues{2, 3, 4};
  constexpr unsigned PrpPerQueue = 30;

  // Run the PRP Reads to the end, and the SGL Read beside them when asked
  auto measure = [&](bool with_sgl, double* mean, uint64_t* worst) {
    std::vector<uint64_t> latency;
    std::map<uint16_t, unsigned> made;
    const SglPieces shape = sgl_shape;
    auto make_prp = [&](uint16_t q, Pending& p) {
      if (!make_short_sgl(b, 100, nullptr, 0, 8, 8, p)) return false;
      const uint64_t start = b.cycle;
      p.done = [&latency, &b, start](const Completion&) { latency.push_back(b.cycle - start); };
      ++made[q];
      return true;
    };
    const uint64_t begin = b.cycle;
    while (b.ok() && latency.size() < prp_queues.size() * PrpPerQueue) {
      for (uint16_t q : prp_queues) {
        if (made[q] < PrpPerQueue && b.driver.outstanding(q) == 0 && !b.driver.sq_full(q)) {
          Pending p;
          if (make_prp(q, p)) b.driver.submit(q, std::move(p), true);
        }
      }
      if (with_sgl && b.driver.outstanding(1) == 0 && !b.driver.sq_full(1)) {
        Pending p;
        if (make_short_sgl(b, 100, &shape, 1, sgl_blocks, sgl_blocks, p)) b.driver.submit(1, std::move(p), true);
      }
      b.step();
      if (b.cycle - begin > 4000000) {
        Checker::get().fail(b.cycle, "watchdog: PRP Reads did not finish");
        return;
      }
    }
    b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "all commands complete");
    uint64_t sum = 0;
    *worst = 0;
    for (uint64_t l : latency) {
      sum += l;
      *worst = std::max(*worst, l);
    }
    *mean = latency.empty() ? 0.0 : double(sum) / double(latency.size());
  };

  b.phase("4 KiB PRP Reads on three queues alone");
  double alone = 0, beside = 0;
  uint64_t alone_worst = 0, beside_worst = 0;
  measure(false, &alone, &alone_worst);
  b.phase(format("the same PRP Reads beside %s", label));
  measure(true, &beside, &beside_worst);
  std::printf("[%10llu] MEASURE PRP Read completion latency: %.0f cycles mean (%llu worst) alone, %.0f mean (%llu "
              "worst) beside the SGL walk, growth %.0f, bound %llu (one list read)\n",
              (unsigned long long)b.cycle, alone, (unsigned long long)alone_worst, beside,
              (unsigned long long)beside_worst, beside - alone, (unsigned long long)list_read);
  if (beside - alone >= double(list_read))
    Checker::get().fail(b.cycle, format("PRP Read latency grew by %.0f cycles beside the SGL walk", beside - alone));
  finish(b);
}

// PRP latency beside an SGL walk that needs one list read for every 64-byte data block
void test_sgl_list_stall(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 4; ++q) s.queues.push_back({q, 32, 32, q, 0});
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  b.backend.config.latency_min = 960;
  b.backend.config.latency_max = 960;
  // Fixed host latency, so that one list read costs exactly this much
  const uint64_t list_read = b.host.config.read_latency_max;
  if (b.host.config.read_latency_min != list_read)
    check.fail(b.cycle, "host read latency is not fixed, the list read bound is not defined");
  const std::vector<uint16_t> prp_queues{2, 3, 4};
  constexpr unsigned Rounds = 10;

  // Doorbell W handshakes of the PRP queues, and list reads
  std::map<uint16_t, uint64_t> doorbell_at;
  auto bar_observer = b.bar.on_w;
  b.bar.on_w = [&, bar_observer](uint64_t c, uint16_t address, uint32_t value) {
    bar_observer(c, address, value);
    for (uint16_t q : prp_queues) {
      if (address == sq_doorbell(q) && !doorbell_at[q]) doorbell_at[q] = c;
    }
  };
  uint64_t list_reads = 0;
  auto read_observer = b.host.on_read;
  b.host.on_read = [&, read_observer](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    read_observer(c, id, a, n, e);
    list_reads += (id >> 6) == 2;
  };

  struct Result {
    double mean = 0;
    uint64_t worst = 0;
    size_t count = 0;
  };
  // Rounds of one 4 KiB PRP command on each of SQ 2 to 4, with an SGL command kept on SQ 1 when asked
  std::vector<uint64_t> latency;
  unsigned open = 0;
  auto measure = [&](bool read, bool with_sgl) {
    Result r;
    latency.clear();
    const SglPieces shape = SglPieces::Blocks64;
    const unsigned read_percent = read ? 100 : 0;
    auto top_up_sgl = [&] {
      if (!with_sgl || b.driver.outstanding(1) || b.driver.sq_full(1)) return;
      Pending p;
      if (make_short_sgl(b, read_percent, &shape, 1, 32, 32, p)) b.driver.submit(1, std::move(p), true);
    };
    if (with_sgl) {
      const uint64_t before = list_reads;
      top_up_sgl();
      if (!b.run_until([&] { return list_reads >= before + 4; }, 200000, "SGL list reads")) return r;
    }
    for (unsigned round = 0; round < Rounds && b.ok(); ++round) {
      open = 0;
      for (uint16_t q : prp_queues) {
        Pending p;
        if (!make_short_sgl(b, read_percent, nullptr, 0, 8, 8, p)) continue;
        doorbell_at[q] = 0;
        p.done = [&latency, &b, &doorbell_at, &open, q](const Completion&) {
          latency.push_back(b.cycle - doorbell_at[q]);
          --open;
        };
        ++open;
        b.driver.submit(q, std::move(p), true);
      }
      const uint64_t limit = b.cycle + 400000;
      while (open && b.ok()) {
        top_up_sgl();
        b.step();
        if (b.cycle > limit) {
          check.fail(b.cycle, "watchdog: PRP commands did not complete within 400000 cycles");
          return r;
        }
      }
      for (int i = 0; i < 200; ++i) {
        top_up_sgl();
        b.step();
      }
    }
    b.run_until([&] { return b.driver.outstanding() == 0; }, 2000000, "all commands complete");
    uint64_t sum = 0;
    for (uint64_t l : latency) {
      sum += l;
      r.worst = std::max(r.worst, l);
    }
    r.count = latency.size();
    r.mean = latency.empty() ? 0.0 : double(sum) / double(latency.size());
    return r;
  };

  for (const bool read : {true, false}) {
    const char* kind = read ? "Reads" : "Writes";
    b.phase(format("4 KiB PRP %s on three queues alone", kind));
    const Result alone = measure(read, false);
    b.phase(format("the same PRP %s beside 16 KiB SGL %s of one 64-byte data block per segment", kind, kind));
    const uint64_t before = list_reads;
    const Result beside = measure(read, true);
    std::printf("[%10llu] MEASURE PRP %s doorbell to completion: %.0f cycles mean (%llu worst) over %zu alone, %.0f "
                "mean (%llu worst) over %zu beside the SGL walk (%llu list reads), growth %.0f mean and %lld worst, "
                "bound %llu (one host read latency)\n",
                (unsigned long long)b.cycle, kind, alone.mean, (unsigned long long)alone.worst, alone.count,
                beside.mean, (unsigned long long)beside.worst, beside.count,
                (unsigned long long)(list_reads - before), beside.mean - alone.mean,
                (long long)beside.worst - (long long)alone.worst, (unsigned long long)list_read);
    if (alone.count != prp_queues.size() * Rounds || beside.count != prp_queues.size() * Rounds)
      check.fail(b.cycle, format("PRP %s: %zu and %zu latencies measured, expected %zu each", kind, alone.count,
                                 beside.count, prp_queues.size() * Rounds));
    if (beside.mean - alone.mean >= double(list_read))
      check.fail(b.cycle, format("PRP %s mean latency grew by %.0f cycles beside the SGL walk, not less than one list "
                                 "read (%llu)",
                                 kind, beside.mean - alone.mean, (unsigned long long)list_read));
    if (beside.worst >= alone.worst + list_read)
      check.fail(b.cycle, format("PRP %s worst latency grew by %llu cycles beside the SGL walk, not less than one "
                                 "list read (%llu)",
                                 kind, (unsigned long long)(beside.worst - alone.worst),
                                 (unsigned long long)list_read));
  }
  b.bar.on_w = bar_observer;
  b.host.on_read = read_observer;
  finish(b);
}

void test_sgl_walk_latency(Bench& b) {
  sgl_walk_latency(b, SglPieces::Blocks1K, 32, "16 KiB SGL Reads of one 1 KiB descriptor per segment");
}

// Every block of a chunk needs its own list read here, 64 per chunk
void test_sgl_walk_latency_64(Bench& b) {
  sgl_walk_latency(b, SglPieces::Blocks64, 16, "8 KiB SGL Reads of one 64-byte descriptor per segment");
}

const TopTest tests[] = {
    {"first_cycle", test_first_cycle},
    {"registers", test_registers},
    {"enable", test_enable},
    {"io_basic", test_io_basic},
    {"queue_wrap", test_queue_wrap},
    {"cq_full_late", test_cq_full_late},
    {"cq_full_idle", test_cq_full_idle},
    {"bad_doorbell", test_bad_doorbell},
    {"random_prp", test_random_prp},
    {"host_ooo", test_host_ooo},
    {"flush_two_sq", test_flush_two_sq},
    {"stale_fill", test_stale_fill},
    {"fence_bound", test_fence_bound},
    {"media_errors", test_media_errors},
    {"prp_list_error", test_prp_list_error},
    {"data_errors", test_data_errors},
    {"write_fill_slots", test_write_fill_slots},
    {"qd512", test_qd512},
    {"sgl", test_sgl},
    {"pi", test_pi},
    {"abort", test_abort},
    {"disable", test_disable},
    {"flr", test_flr},
    {"quiesce", test_quiesce},
    {"reset_mid", test_reset_mid},
    {"perf_seq", test_perf_seq},
    {"perf_rand", test_perf_rand},
    {"idle_power", test_idle_power},
    {"doorbell_read_beside", test_doorbell_read_beside},
    {"msix_write_at_clear", test_msix_write_at_clear},
    {"msix_write_at_flr", test_msix_write_at_flr},
    {"msix_agg", test_msix_agg},
    {"bank_ratio", test_bank_ratio},
    {"cq_write_error", test_cq_write_error},
    {"delete_cq_bound", test_delete_cq_bound},
    {"cq_vector_range", test_cq_vector_range},
    {"msix_mask", test_msix_mask},
    {"msix_unmask_gated", test_msix_unmask_gated},
    {"sgl_short", test_sgl_short},
    {"sgl_walk_latency", test_sgl_walk_latency},
    {"sgl_walk_latency_64", test_sgl_walk_latency_64},
    {"sgl_list_stall", test_sgl_list_stall},
    {"disable_full", test_disable_full},
    {"disable_parked_flush", test_disable_parked_flush},
    {"disable_parked_flush_reads", test_disable_parked_flush_reads},
    {"flr_parked_flush", test_flr_parked_flush},
    {"flr_parked_flush_reads", test_flr_parked_flush_reads},
    {"disable_reads_inflight", test_disable_reads_inflight},
    {"flr_reads_inflight", test_flr_reads_inflight},
    {"disable_reads_cap", test_disable_reads_cap},
    {"flr_reads_cap", test_flr_reads_cap},
    {"shutdown", test_shutdown},
    {"stale_epoch", test_stale_epoch},
    {"quiesce_fw", test_quiesce_fw},
    {"dft_test_en", test_dft_test_en},
    {"sq_fetch_error", test_sq_fetch_error},
    {"buf_slverr", test_buf_slverr},
    {"delete_sq_parked", test_delete_sq_parked},
    {"arb_wrr", test_arb_wrr},
    {"cmd_rate", test_cmd_rate},
    {"tag_fill_mixed", test_tag_fill_mixed},
    {"mixed_full", test_mixed_full},
    {"reset_storm", test_reset_storm},
    {"reset_reads", test_reset_reads},
    {"abort_storm", test_abort_storm},
    {"disable_ready_reads", test_disable_ready_reads},
    {"fetch_slots", test_fetch_slots},
    {"arb_rr", test_arb_rr},
    {"prp_offset_error", test_prp_offset_error},
    {"sgl_list_error", test_sgl_list_error},
    {"pi_errors", test_pi_errors},
    {"build_options", test_build_options},
    {"admin_xfer_error", test_admin_xfer_error},
    {"admin_xfer_slot", test_admin_xfer_slot},
    {"admin_xfer_slot_load", test_admin_xfer_slot_load},
    {"bar_interleave", test_bar_interleave},
    {"bar_doorbell_busy", test_bar_doorbell_busy},
    {"msix_table_disable", test_msix_table_disable},
    {"msix_table_flr", test_msix_table_flr},
    {"cq_trickle", test_cq_trickle},
    {"sq_refill", test_sq_refill},
    {"ram_first_use", test_ram_first_use},
    {"pi_chunk_end", test_pi_chunk_end},
    {"doorbell_collide", test_doorbell_collide},
    {"abort_reuse", test_abort_reuse},
    {"small_mixed", test_small_mixed},
    {"pointer_view", test_pointer_view},
    {"tag_reuse", test_tag_reuse},
    {"clear_traffic", test_clear_traffic},
    {"cq_full_sleep", test_cq_full_sleep},
    {"abort_tag_return", test_abort_tag_return},
    {"comb_paths", test_comb_paths},
    {"cpl_after_reads", test_cpl_after_reads},
    {"quiesce_random", test_quiesce_random},
    {"quiesce_wake", test_quiesce_wake},
    {"list_slverr_late", test_list_slverr_late},
    {"list_media_error", test_list_media_error},
    {"sgl_segment_media_error", test_sgl_segment_media_error},
    {"list_abort", test_list_abort},
    {"fw_slot_alloc", test_fw_slot_alloc},
    {"admin_pass", test_admin_pass},
    {"media_busy_clock", test_media_busy_clock},
    {"admin_burst", test_admin_burst},
    {"admin_wait_idle", test_admin_wait_idle},
    {"sq_recreate_fetch", test_sq_recreate_fetch},
};

}  // namespace

const TopTest* find_test(const std::string& name) {
  for (const TopTest& t : tests) {
    if (name == t.name) return &t;
  }
  return nullptr;
}

void list_tests() {
  for (const TopTest& t : tests) std::printf("  %s\n", t.name);
}

}  // namespace kh
