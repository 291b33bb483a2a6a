// kh_nvme tests that close coverage

#include "top_cover.h"

#include "top_common.h"

#include <cstring>

namespace kh {
namespace {

constexpr uint16_t AdminSize = 32;

// Reset, namespaces, admin queue, enable and I/O queue pair 1 (256 entries, vector 1)
bool bring_up(Bench& b, const std::array<NsFormat, 8>& ns) {
  b.phase("reset and bring-up");
  b.irq.vectors.clear();
  b.irq.cq_vector.clear();
  b.reset();
  b.model.config().ns = ns;
  if (b.lean) {
    for (auto& f : b.model.config().ns) {
      if (f.meta_bytes) f.valid = false;
    }
  }
  if (!b.fw.set_namespaces()) {
    Checker::get().fail(b.cycle, "firmware could not set the namespaces");
    return false;
  }
  program_vector(b, 0, false);
  program_vector(b, 1, false);
  b.driver.define_queue(0, AdminSize, AdminSize, 0, 0);
  b.irq.cq_vector[0] = 0;
  const QueueState& admin_queue = b.driver.queue(0);
  bar_write(b, RegAqa, (uint32_t(AdminSize - 1) << 16) | (AdminSize - 1u));
  bar_write64(b, RegAsq, admin_queue.sq_base);
  bar_write64(b, RegAcq, admin_queue.cq_base);
  bar_write(b, RegCc, CcEnable | CcQueueSizes);
  uint32_t csts = 0;
  for (int i = 0; i < 400 && !(csts & 3); ++i) {
    b.run(64);
    csts = bar_read(b, RegCsts);
  }
  if (!(csts & 1) || (csts & 2)) {
    Checker::get().fail(b.cycle, format("CSTS %08x after enable", csts));
    return false;
  }
  constexpr uint16_t Size = 256;
  b.driver.define_queue(1, Size, Size, 1, 1);
  const QueueState& q = b.driver.queue(1);
  if (!admin(b, AdmCreateCq, 0, (uint32_t(Size - 1) << 16) | 1, (1u << 16) | 3, q.cq_base, st::Success)) return false;
  if (!admin(b, AdmCreateSq, 0, (uint32_t(Size - 1) << 16) | 1, (1u << 16) | 1, q.sq_base, st::Success)) return false;
  b.irq.cq_vector[1] = 1;
  return true;
}

std::array<NsFormat, 8> formats() {
  std::array<NsFormat, 8> ns{};
  ns[0] = {true, 512, 0, 0, 1u << 22};
  ns[1] = {true, 4096, 0, 0, 1u << 19};
  ns[2] = {true, 512, 8, 1, 1u << 20};
  ns[3] = {true, 512, 8, 2, 1u << 20};
  ns[4] = {true, 512, 8, 3, 1u << 20};
  ns[5] = {true, 512, 8, 0, 1u << 20};
  return ns;
}

// Read or Write through PRPs; the model predicts its status
Pending transfer(Bench& b, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t blocks, uint8_t prinfo,
                 uint16_t apptag, uint32_t ilbrt) {
  Pending p;
  Command& c = p.command;
  c.opcode = opcode;
  c.cid = b.driver.next_cid();
  c.nsid = nsid;
  c.slba = slba;
  c.nlb = uint16_t(blocks - 1);
  c.prinfo = prinfo;
  c.apptag = apptag;
  c.appmask = 0xFFFF;
  c.ilbrt = ilbrt;
  b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::PrpOffset, opcode == OpRead);
  if (opcode == OpWrite) b.driver.fill_write_stream(p);
  return p;
}

bool drain(Bench& b, const char* what, uint64_t limit = 600000) {
  b.driver.ring_sq(1);
  return b.run_until([&] { return b.driver.outstanding() == 0; }, limit, what);
}

// Every PI type with every PRINFO value, then tag mismatches
void test_cover_pi(Bench& b) {
  if (!bring_up(b, formats())) return;
  for (uint32_t nsid = 3; nsid <= 6 && b.ok(); ++nsid) {
    b.phase(format("namespace %u, PI type %u, every PRINFO value", nsid, b.model.config().ns[nsid - 1].pi_type));
    const uint64_t base = 4096 * nsid;
    for (uint8_t prinfo = 0; prinfo < 16; ++prinfo) {
      const uint64_t slba = base + 16 * prinfo;
      b.driver.submit(1, transfer(b, OpWrite, nsid, slba, 9, prinfo, uint16_t(0x1000 + prinfo), uint32_t(slba)),
                      false);
    }
    drain(b, "Writes of every PRINFO");
    for (uint8_t prinfo = 0; prinfo < 16; ++prinfo) {
      const uint64_t slba = base + 16 * prinfo;
      b.driver.submit(1, transfer(b, OpRead, nsid, slba, 9, prinfo, uint16_t(0x1000 + prinfo), uint32_t(slba)),
                      false);
    }
    drain(b, "Reads of every PRINFO");
  }

  b.phase("application and reference tag mismatches on Reads");
  for (uint32_t nsid = 3; nsid <= 5 && b.ok(); ++nsid) {
    const uint64_t slba = 4096 * nsid;
    b.driver.submit(1, transfer(b, OpRead, nsid, slba, 4, PrchkApp, 0x2222, uint32_t(slba)), false);
    b.driver.submit(1, transfer(b, OpRead, nsid, slba + 16, 4, PrchkRef, 0x1001, uint32_t(slba + 99)), false);
    drain(b, "tag mismatches");
  }
  finish(b);
}

// One SQE data pointer that breaks the SGL rules, as a Write or a Read of 8 blocks
struct SglCase {
  const char* what;
  uint8_t type_byte;
  uint32_t length_bytes;
  bool read;
};

void run_sgl_case(Bench& b, const SglCase& k) {
  b.phase(k.what);
  Pending p;
  Command& c = p.command;
  c.opcode = k.read ? OpRead : OpWrite;
  c.cid = b.driver.next_cid();
  c.nsid = 1;
  c.slba = 300;
  c.nlb = 7;
  c.psdt = 1;
  const uint64_t page = b.driver.alloc_page();
  p.pages.push_back(page);
  c.dptr1 = page;
  c.dptr2 = uint64_t(k.length_bytes) | (uint64_t(k.type_byte) << 56);
  if (!k.read) b.driver.fill_write_stream(p);
  b.driver.submit(1, std::move(p), false);

  // Eight blocks complete within 20,000 cycles, so a shorter limit keeps a hang from eating the time-out
  drain(b, k.what, 150000);
}

// Each case starts from reset, so that a case that hangs leaves the next one a clean controller
void test_cover_sgl(Bench& b) {
  const SglCase cases[] = {
      {"data block with a nonzero subtype", 0x01, 4096, false},
      {"bit bucket on a Write", 0x10, 4096, false},
      {"data block shorter than the transfer", 0x00, 2048, false},
      {"last segment of length 0", 0x30, 0, false},
      {"segment of a length that is not a multiple of 16", 0x20, 24, true},
  };
  for (const SglCase& k : cases) {
    b.driver.discard_all(false);
    if (!b.ok() || !bring_up(b, formats())) return;
    run_sgl_case(b, k);
  }
  finish(b);
}

// A descriptor type that the specification reserves, on its own because it
// has been seen to hang the command
void test_cover_sgl_reserved(Bench& b) {
  if (!bring_up(b, formats())) return;
  run_sgl_case(b, {"reserved descriptor type 5 in the entry", 0x50, 4096, false});
  finish(b);
}

// Each reset kind started while each phase of a command is in progress
void test_cover_resets(Bench& b) {
  const char* const kinds[] = {"rst", "flr", "disable"};
  const char* const phases[] = {"idle", "fetch", "data", "media", "completion"};
  for (const char* kind : kinds) {
    for (const char* phase : phases) {
      if (!b.ok()) return;
      if (!bring_up(b, formats())) return;
      const std::string bin = std::string("reset.") + kind + "." + phase;
      b.phase(format("%s while %s", kind, phase));
      const uint32_t before = b.cover.count(bin);
      if (std::strcmp(phase, "idle") != 0) {
        for (int i = 0; i < 48; ++i) {
          const uint8_t opcode = i % 2 ? OpRead : OpWrite;
          b.driver.submit(1, transfer(b, opcode, 1, 2048 * uint64_t(i), 64, 0, 0, 0), false);
        }
        b.driver.ring_sq(1);
      }

      // Start the reset in the first cycle that the phase is open
      const bool open = b.run_until([&] { return b.cover.phase_open(phase); }, 200000, bin.c_str());
      if (!open) continue;
      if (std::strcmp(kind, "rst") == 0) {
        b.driver.discard_all(false);
        b.reset();
      } else if (std::strcmp(kind, "flr") == 0) {
        b.pins.ctrl.flr_req = true;
        b.step();
        b.run_until([&] { return b.pins.ctrl.flr_done; }, 400000, "flr_done_o");
        b.pins.ctrl.flr_req = false;
        b.run(16);
        b.driver.discard_all(false);
      } else {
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
      }
      if (b.cover.count(bin) == before) std::printf("[%10llu] note: %s closed before the reset started\n",
                                                    (unsigned long long)b.cycle, phase);
    }
  }

  b.phase("traffic after the last reset");
  if (!bring_up(b, formats())) return;
  for (int i = 0; i < 32; ++i) {
    const uint8_t opcode = i % 2 ? OpRead : OpWrite;
    b.driver.submit(1, transfer(b, opcode, 1, 64 * uint64_t(i), 16, 0, 0, 0), false);
  }
  drain(b, "traffic after resets");
  finish(b);
}

// Bursts that kh_cpl keeps granted and not yet returned
constexpr unsigned CplBursts = 16;
// Write response latency of the held bursts, far longer than staging takes
constexpr uint32_t HoldLatency = 60000;
constexpr uint16_t MergeCqSize = 64;
constexpr unsigned MergeBurst = 6;

// Post one entry per burst until every burst kh_cpl may hold waits for its write response
bool hold_bursts(Bench& b, const Traffic& t, uint64_t& next_lba, uint64_t* first_burst) {
  // Start with every burst returned, so that each of the next ones goes out alone
  if (!b.run_until([&] { return b.host.idle(); }, HoldLatency + 20000, "write responses of earlier bursts"))
    return false;
  b.run(100);
  b.host.config.write_latency_min = b.host.config.write_latency_max = HoldLatency;
  for (unsigned i = 0; i < CplBursts && b.ok(); ++i) {
    const uint64_t seen = b.driver.stats.cq_entries;
    Pending p;
    if (!make_command(b, t, next_lba, p)) return false;
    b.driver.submit(1, std::move(p));
    if (!b.run_until([&] { return b.driver.stats.cq_entries > seen; }, 20000, "a burst of one entry")) return false;
    if (i == 0) *first_burst = b.cycle;
  }
  return b.ok();
}

// Stage commands behind the held bursts; none may be posted until a burst returns
bool stage_behind(Bench& b, const Traffic& t, uint64_t& next_lba, unsigned count, uint64_t first_burst) {
  const uint64_t seen = b.driver.stats.cq_entries;
  const uint64_t requests = b.backend.requests + count;
  for (unsigned i = 0; i < count; ++i) {
    Pending p;
    if (!make_command(b, t, next_lba, p)) return false;
    b.driver.submit(1, std::move(p), false);
  }
  b.driver.ring_sq(1);
  if (!b.run_until([&] { return b.backend.requests >= requests && b.backend.idle(); }, 30000,
                   "media status of the staged commands"))
    return false;

  // Give retire and the kh_cpl intake time to stage the last completion
  b.run(1000);
  if (b.driver.stats.cq_entries != seen)
    Checker::get().fail(b.cycle, format("%llu entries posted while %u bursts waited for their write response",
                                        (unsigned long long)(b.driver.stats.cq_entries - seen), CplBursts));
  if (b.cycle >= first_burst + HoldLatency)
    Checker::get().fail(b.cycle, "staging outlasted the held write responses, so the test proves nothing");
  return b.ok();
}

// Release the held bursts and check that the staged entries went out as one burst of six
void release_and_check(Bench& b, const char* what) {
  const uint32_t before = b.cover.count("cpl.merge_6");
  b.host.config.write_latency_min = b.host.config.write_latency_max = CyclesPerMicrosecond;
  b.run_until([&] { return b.driver.outstanding() == 0 && b.host.idle(); }, HoldLatency + 100000, what);
  const uint32_t bursts = b.cover.count("cpl.merge_6") - before;
  std::printf("[%10llu] %s: %u bursts of %u entries\n", (unsigned long long)b.cycle, what, bursts, MergeBurst);
  if (bursts != 1)
    Checker::get().fail(b.cycle, format("%s: %u bursts of %u entries, expected 1", what, bursts, MergeBurst));
}

// Six entries of CQ 1 in one burst, bounded first by the staged entries and then by the end of the queue.
// Holding 16 bursts open on their write responses stops every grant, so the completions that follow are staged
// together, in place of being posted as they arrive.
void test_cpl_merge6(Bench& b) {
  Setup s;
  s.queues = {{1, 64, MergeCqSize, 1, 2}};
  if (!kh::bring_up(b, s)) return;
  b.backend.config.latency_min = b.backend.config.latency_max = CyclesPerMicrosecond;

  // Flushes for single bursts, Flushes and short Writes to stage, no Reads, whose data writes would be held too
  Traffic single;
  single.read = single.write = 0;
  single.flush = 1;
  Traffic staged;
  staged.read = 0;
  staged.write = 50;
  staged.flush = 50;
  staged.max_blocks = 8;
  uint64_t next_lba = 0;
  uint64_t first_burst = 0;

  b.phase("six entries staged behind 16 held bursts, far from the end of the CQ");
  if (!hold_bursts(b, single, next_lba, &first_burst)) return;
  if (!stage_behind(b, staged, next_lba, MergeBurst, first_burst)) return;
  release_and_check(b, "six staged entries");

  b.phase("move the CQ tail so that the held bursts end six entries before the end");
  const QueueState& q = b.driver.queue(1);
  Traffic lead = staged;
  lead.depth = 8;
  lead.commands = (2u * MergeCqSize - MergeBurst - CplBursts - q.cq_head) % MergeCqSize;
  if (lead.commands && !run_traffic(b, lead)) return;
  if (q.cq_head != MergeCqSize - MergeBurst - CplBursts)
    Checker::get().fail(b.cycle, format("CQ 1 head %u, expected %u", q.cq_head, MergeCqSize - MergeBurst - CplBursts));

  b.phase("eight entries staged behind 16 held bursts, six entries before the end of the CQ");
  if (!hold_bursts(b, single, next_lba, &first_burst)) return;
  if (!stage_behind(b, staged, next_lba, 8, first_burst)) return;
  release_and_check(b, "eight staged entries at the end of the CQ");
  finish(b);
}

// Ten entries staged far from the end of CQ 1 go out as one burst of eight, the limit, and one of two
void test_cpl_merge8(Bench& b) {
  Setup s;
  s.queues = {{1, 64, MergeCqSize, 1, 2}};
  if (!kh::bring_up(b, s)) return;
  b.backend.config.latency_min = b.backend.config.latency_max = CyclesPerMicrosecond;
  Traffic single;
  single.read = single.write = 0;
  single.flush = 1;
  Traffic staged;
  staged.read = 0;
  staged.write = 50;
  staged.flush = 50;
  staged.max_blocks = 8;
  uint64_t next_lba = 0;
  uint64_t first_burst = 0;

  for (int round = 0; round < 2 && b.ok(); ++round) {
    b.phase(format("round %d: ten entries staged behind 16 held bursts", round));
    if (!hold_bursts(b, single, next_lba, &first_burst)) return;
    const uint16_t tail = b.driver.queue(1).write_slot;
    if (tail + 10 > MergeCqSize) {
      std::printf("[%10llu] CQ 1 tail %u too near the end for ten entries, round skipped\n",
                  (unsigned long long)b.cycle, tail);
      continue;
    }
    if (!stage_behind(b, staged, next_lba, 10, first_burst)) return;
    const uint32_t eights = b.cover.count("cpl.merge_8"), twos = b.cover.count("cpl.merge_2");
    b.host.config.write_latency_min = b.host.config.write_latency_max = CyclesPerMicrosecond;
    b.run_until([&] { return b.driver.outstanding() == 0 && b.host.idle(); }, HoldLatency + 100000,
                "ten staged entries");
    const uint32_t got8 = b.cover.count("cpl.merge_8") - eights, got2 = b.cover.count("cpl.merge_2") - twos;
    std::printf("[%10llu] ten staged entries: %u bursts of 8 and %u of 2\n", (unsigned long long)b.cycle, got8, got2);
    if (got8 != 1 || got2 != 1)
      Checker::get().fail(b.cycle, format("ten staged entries went out as %u bursts of 8 and %u of 2, expected one "
                                          "of each", got8, got2));
  }
  finish(b);
}

const TopTest tests[] = {
    {"cover_pi", test_cover_pi},
    {"cover_sgl", test_cover_sgl},
    {"cover_sgl_reserved", test_cover_sgl_reserved},
    {"cover_resets", test_cover_resets},
    {"cpl_merge6", test_cpl_merge6},
    {"cpl_merge8", test_cpl_merge8},
};

}  // namespace

const TopTest* find_cover_test(const std::string& name) {
  for (const TopTest& t : tests) {
    if (name == t.name) return &t;
  }
  return nullptr;
}

void list_cover_tests() {
  for (const TopTest& t : tests) std::printf("  %s\n", t.name);
}

}  // namespace kh
