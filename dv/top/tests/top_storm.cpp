// Reset and abort storms under mixed traffic

#include <algorithm>
#include <map>
#include <set>

#include "top_common.h"

namespace kh {
namespace {

constexpr uint32_t CstsRdy = 1;
constexpr uint32_t ShnNormal = 1u << 14;
constexpr uint32_t ShnAbrupt = 2u << 14;
constexpr uint32_t CtrlAckShutdown = 4;
constexpr uint16_t PmUnitBusy = 0x7014;
constexpr uint16_t MediaCtxUse = 0x4000;
constexpr uint16_t MediaReqCount = 0x4004;
constexpr uint16_t MediaStsCount = 0x4008;
constexpr uint16_t MediaOutstanding = 0x401C;
constexpr uint16_t MediaReadSlots = 0x4020;
constexpr uint16_t BufClassCount = 0x3010;
constexpr uint16_t SlotState = 0x3200;
constexpr Status SqDeletion{0, 0x08};

// CAP.TO allows 10 s, which no simulation reaches. A drain waits only for the host bursts and media requests
// already issued and for the reset event's acknowledge, so these tests require its end within 200 us of the
// request, or of the end of a hold of the back end's request ready that was running at the request.
constexpr uint64_t DrainBound = 200 * CyclesPerMicrosecond;
// Commands outstanding and no completion for this long is a hang
constexpr uint64_t StallBound = 300000;
// Total cycles of one run; the bench fails the test when it is reached. Six reset rounds with back-end holds have
// needed 1,000,105 cycles (reset_reads, lean build, seed 2), so the watchdog sits half as much again above that.
constexpr uint64_t CycleBudget = 1500000;

// A CQ created with interrupts off signals this vector, which no other CQ uses
constexpr uint16_t SilentQueue = 5;
constexpr uint16_t SilentVector = 9;
constexpr uint32_t SpanBlocks = 2048;

struct Key {
  uint16_t sqid;
  uint16_t cid;
  bool operator<(const Key& o) const { return sqid != o.sqid ? sqid < o.sqid : cid < o.cid; }
};

// Contents one LBA may hold: one of the exact blocks, or zero data
struct BlockOptions {
  std::vector<std::vector<uint8_t>> exact;
  bool zeroes = false;
};

struct Issued {
  Command command;
  uint8_t ns = 0;
  std::map<uint64_t, std::vector<uint8_t>> blocks;
  bool abort_target = false;
};

// Abort and its target, checked once both have completed
struct AbortCase {
  bool target_done = false;
  Status target_status;
  bool abort_done = false;
  bool not_aborted = false;
};

enum class ResetKind { Disable, Flr, ShutdownNormal, ShutdownAbrupt };

const char* kind_name(ResetKind kind) {
  switch (kind) {
    case ResetKind::Disable:
      return "CC.EN cleared";
    case ResetKind::Flr:
      return "FLR";
    case ResetKind::ShutdownNormal:
      return "normal shutdown, then CC.EN cleared";
    case ResetKind::ShutdownAbrupt:
      return "abrupt shutdown, then CC.EN cleared";
  }
  return "?";
}

class Storm {
 public:
  explicit Storm(Bench& bench) : b(bench) {
    b.watchdog = CycleBudget;
    b.progress_every = 50000;
    b.fw.hold_shutdown = true;
    b.host.config.interleave = true;
    setup.admin_size = 32;
    setup.queues.clear();
    for (uint16_t q = 1; q <= 4; ++q) setup.queues.push_back({q, 64, 64, q, 2});
    setup.ns[2] = {true, 512, 8, 1, 1u << 20};
    setup.ns[3] = {true, 4096, 8, 2, 1u << 18};
    b.on_step = [this] { after_cycle(); };
    previous_status_ = b.backend.on_status;
    b.backend.on_status = [this](uint64_t c, const MediaRequest& r, uint8_t code) {
      media_stored(c, r, code);
      if (previous_status_) previous_status_(c, r, code);
    };
    previous_message_ = b.msix.on_message;
    b.msix.on_message = [this](const MsixMessage& m) {
      check_message(m);
      if (previous_message_) previous_message_(m);
    };
  }
  ~Storm() {
    b.on_step = nullptr;
    b.backend.on_status = previous_status_;
    b.msix.on_message = previous_message_;
  }

  Bench& b;
  Setup setup;
  std::vector<uint16_t> queues;  // SQs that take traffic
  std::set<uint16_t> stopped;    // SQs being deleted or created
  unsigned depth = 12;
  bool submitting = true;
  bool toggle_masks = false;
  bool holds = false;
  bool fills = true;  // Writes and DSM, whose data fills buffer slots from the host
  std::map<Key, Issued> issued;
  std::map<Key, AbortCase> aborts;
  std::map<std::pair<uint8_t, uint64_t>, BlockOptions> shadow;

  // Counters for the summary
  uint64_t lost = 0;
  uint64_t resets = 0;
  uint64_t worst_drain = 0;
  uint64_t aborted = 0;
  uint64_t not_aborted = 0;
  uint64_t deletions = 0;
  uint64_t dropped_unfetched = 0;
  uint64_t deletion_status = 0;
  uint64_t readbacks = 0;
  uint64_t checked_blocks = 0;
  uint64_t masked_messages_held = 0;

  bool fail(const std::string& what) {
    Checker::get().fail(b.cycle, what);
    return false;
  }

  // Host and back-end rates for the next stretch of traffic
  void shuffle_rates() {
    HostMemConfig& h = b.host.config;
    h.read_latency_min = b.rng.range(20, 600);
    h.read_latency_max = h.read_latency_min + b.rng.range(0, 1500);
    h.write_latency_min = b.rng.range(10, 400);
    h.write_latency_max = h.write_latency_min + b.rng.range(0, 1200);
    h.ar_ready = 0.3 + 0.7 * b.rng.below(101) / 100.0;
    h.aw_ready = 0.3 + 0.7 * b.rng.below(101) / 100.0;
    h.w_ready = 0.4 + 0.6 * b.rng.below(101) / 100.0;
    h.r_stall = 0.4 * b.rng.below(101) / 100.0;
    b.msix.ready = 0.2 + 0.8 * b.rng.below(101) / 100.0;
    b.bar.aw_w_skew = 0.5 * b.rng.below(101) / 100.0;
    b.bar.b_ready = 0.3 + 0.7 * b.rng.below(101) / 100.0;
    b.bar.r_ready = 0.3 + 0.7 * b.rng.below(101) / 100.0;
    BackendConfig& m = b.backend.config;
    m.latency_min = b.rng.range(50, 1000);
    m.latency_max = m.latency_min + b.rng.range(0, 3000);
    req_ready_ = 0.3 + 0.7 * b.rng.below(101) / 100.0;
    m.sts_valid = 0.3 + 0.7 * b.rng.below(101) / 100.0;
    m.r_ready = 0.4 + 0.6 * b.rng.below(101) / 100.0;
    m.b_ready = 0.4 + 0.6 * b.rng.below(101) / 100.0;
    b.bme_period = b.rng.chance(0.5) ? 7000 : 0;
    b.bme_low = b.rng.range(200, 800);
    b.mask_period = b.rng.chance(0.5) ? 20000 : 0;
    b.mask_high = b.rng.range(500, 3000);
    if (!b.bme_period) b.pins.ctrl.bus_master_en = true;
    if (!b.mask_period) b.pins.msix.func_mask = false;
    std::printf("[%10llu] rates: host read %u..%u write %u..%u AR %.2f AW %.2f W %.2f R stall %.2f MSI-X %.2f; back "
                "end %u..%u request %.2f status %.2f; bus master enable %s, function mask %s\n",
                (unsigned long long)b.cycle, h.read_latency_min, h.read_latency_max, h.write_latency_min,
                h.write_latency_max, h.ar_ready, h.aw_ready, h.w_ready, h.r_stall, b.msix.ready, m.latency_min,
                m.latency_max, req_ready_, m.sts_valid, b.bme_period ? "toggled" : "high",
                b.mask_period ? "toggled" : "low");
  }

  // Bring-up, with one more CQ whose interrupts are off
  bool start() {
    if (!bring_up(b, setup)) return false;
    program_vector(b, SilentVector, true);
    if (!create_silent_queue()) return false;
    for (const QueueSpec& q : setup.queues) queues.push_back(q.id);
    queues.push_back(SilentQueue);
    return true;
  }

  bool create_silent_queue() {
    b.driver.define_queue(SilentQueue, 32, 32, SilentQueue, SilentVector);
    QueueState& state = b.driver.queue(SilentQueue);
    state.irq = false;
    const uint32_t cq10 = (31u << 16) | SilentQueue;
    const uint32_t cq11 = (uint32_t(SilentVector) << 16) | 1;
    if (!admin(b, AdmCreateCq, 0, cq10, cq11, state.cq_base, st::Success)) return false;
    const uint32_t sq10 = (31u << 16) | SilentQueue;
    const uint32_t sq11 = (uint32_t(SilentQueue) << 16) | (2u << 1) | 1;
    return admin(b, AdmCreateSq, 0, sq10, sq11, state.sq_base, st::Success);
  }

  // One random I/O command over a small LBA span, so that later Reads meet earlier Writes
  bool make(Pending& p) {
    Traffic t;
    t.read = 40;
    t.write = fills ? 35 : 0;
    t.flush = 5;
    t.zeroes = 10;
    t.dsm = fills ? 10 : 0;
    const unsigned namespaces = b.lean ? 2 : 4;
    t.nsid = 1 + b.rng.below(namespaces);
    const NsFormat& f = b.model.config().ns[t.nsid - 1];
    t.lba_base = 0;
    t.lba_span = SpanBlocks;
    t.min_blocks = 1;
    t.max_blocks = f.lba_bytes == 4096 ? 16 : 64;
    t.modes = {PtrMode::Prp, PtrMode::PrpOffset, PtrMode::PrpChain};
    if (!b.lean) {
      t.modes.push_back(PtrMode::Sgl);
      t.modes.push_back(PtrMode::SglBucket);
    }
    if (f.has_pi()) {
      const uint8_t choices[] = {0, PrchkGuard | PrchkApp | PrchkRef, Pract | PrchkGuard | PrchkRef, Pract};
      t.prinfo = choices[b.rng.below(4)];
    }
    uint64_t next = 0;
    return make_command(b, t, next, p);
  }

  // Give every LBA a command may write an entry that holds what the media has now
  void track(uint8_t ns, uint64_t lba, uint32_t blocks) {
    for (uint32_t i = 0; i < blocks; ++i) {
      auto it = shadow.find({ns, lba + i});
      if (it != shadow.end()) continue;
      BlockOptions options;
      options.exact.push_back(b.backend.block(ns, lba + i));
      shadow[{ns, lba + i}] = options;
    }
  }

  bool submit(uint16_t sqid, Pending&& p, bool ring) {
    Issued record;
    record.command = p.command;
    record.ns = uint8_t(p.command.nsid - 1);
    const uint8_t opcode = p.command.opcode;
    if (opcode == OpWrite || opcode == OpWriteZeroes) track(record.ns, p.command.slba, p.command.blocks());
    if (opcode == OpWrite) record.blocks = b.model.predict(p.command, false, b.host, b.backend).blocks;
    const Key key{sqid, p.command.cid};
    p.done = [this, key](const Completion& c) { completed(key, c); };
    if (issued.count(key)) return fail(format("SQ %u CID %u submitted while a command with that CID is outstanding",
                                              sqid, key.cid));
    const Command c = p.command;
    issued[key] = std::move(record);
    if (!b.driver.submit(sqid, std::move(p), ring)) {
      issued.erase(key);
      return false;
    }
    if (opcode == OpWrite || opcode == OpWriteZeroes)
      note(uint8_t(c.nsid - 1), c.slba, c.blocks(), format("SQ %u CID %u %s of %u blocks from LBA %llu submitted", sqid,
                                                           c.cid, opcode == OpWrite ? "Write" : "Write Zeroes",
                                                           c.blocks(), (unsigned long long)c.slba));
    return true;
  }

  // A Write or Write Zeroes without success may have reached the media in part
  void uncertain(const Issued& r) {
    const Command& c = r.command;
    if (c.opcode != OpWrite && c.opcode != OpWriteZeroes) return;
    for (uint32_t i = 0; i < c.blocks(); ++i) {
      BlockOptions& options = shadow[{r.ns, c.slba + i}];
      if (c.opcode == OpWrite) {
        auto block = r.blocks.find(c.slba + i);
        if (block != r.blocks.end()) options.exact.push_back(block->second);
      } else {
        options.zeroes = true;
      }
    }
  }

  void completed(const Key& key, const Completion& c) {
    auto it = issued.find(key);
    if (it == issued.end()) {
      fail(format("SQ %u CID %u: completion for a command the test does not hold", key.sqid, key.cid));
      return;
    }
    const Issued& r = it->second;
    const uint8_t opcode = r.command.opcode;
    if (opcode == OpWrite || opcode == OpWriteZeroes)
      note(r.ns, r.command.slba, r.command.blocks(), format("SQ %u CID %u completed with %s", key.sqid, key.cid,
                                                            c.status.text().c_str()));
    if (c.status.ok() && opcode == OpWrite) {
      for (const auto& block : r.blocks) {
        BlockOptions options;
        options.exact.push_back(block.second);
        shadow[{r.ns, block.first}] = options;
      }
    } else if (c.status.ok() && opcode == OpWriteZeroes) {
      for (uint32_t i = 0; i < r.command.blocks(); ++i) {
        BlockOptions options;
        options.zeroes = true;
        shadow[{r.ns, r.command.slba + i}] = options;
      }
    } else if (opcode == OpWrite || opcode == OpWriteZeroes) {
      uncertain(r);
    }
    if (c.status == SqDeletion) ++deletion_status;
    auto a = aborts.find(key);
    if (a != aborts.end()) {
      a->second.target_done = true;
      a->second.target_status = c.status;
      judge_abort(key);
    } else if (c.status == st::AbortRequested) {
      fail(format("SQ %u CID %u: Command Abort Requested, but no Abort named it", key.sqid, key.cid));
    }
    issued.erase(it);
  }

  // Events of each LBA, printed when its contents are wrong
  void note(uint8_t ns, uint64_t lba, uint32_t blocks, const std::string& what) {
    for (uint32_t i = 0; i < blocks; ++i) {
      std::vector<std::string>& events = history_[{ns, lba + i}];
      if (events.size() < 24) events.push_back(format("[%llu] %s", (unsigned long long)b.cycle, what.c_str()));
    }
  }

  void print_history(uint8_t ns, uint64_t lba) {
    auto it = history_.find({ns, lba});
    if (it == history_.end()) return;
    for (const std::string& line : it->second)
      std::printf("[%10llu]   namespace %u LBA %llu: %s\n", (unsigned long long)b.cycle, ns + 1,
                  (unsigned long long)lba, line.c_str());
  }

  // A media store must belong to a Write or Write Zeroes of that LBA that has not completed
  void media_stored(uint64_t cycle, const MediaRequest& r, uint8_t code) {
    if (code != 0 || (r.opcode != OpWrite && r.opcode != OpWriteZeroes)) return;
    note(r.ns, r.lba, r.nblocks, format("media store, %s tag %u chunk %u", r.opcode == OpWrite ? "Write" : "Write Zeroes",
                                        r.tag, r.chunk));
    for (uint32_t i = 0; i < r.nblocks; ++i) {
      const uint64_t lba = r.lba + i;
      bool owner = false;
      for (const auto& entry : issued) {
        const Command& c = entry.second.command;
        owner |= c.opcode == r.opcode && entry.second.ns == r.ns && lba >= c.slba && lba < c.slba + c.blocks();
      }
      if (!owner) {
        Checker::get().fail(cycle, format("media store of %s tag %u chunk %u to namespace %u LBA %llu, which no "
                                          "outstanding command writes", r.opcode == OpWrite ? "Write" : "Write Zeroes",
                                          r.tag, r.chunk, r.ns + 1, (unsigned long long)lba));
        print_history(r.ns, lba);
        return;
      }
    }
  }

  // Compare every tracked LBA with the media, once nothing is in flight
  bool checkpoint(const char* where) {
    if (!b.backend.idle()) return fail(format("%s: %zu media requests still open", where, b.backend.in_flight()));
    unsigned wrong = 0;
    for (auto& entry : shadow) {
      const uint8_t ns = entry.first.first;
      const uint64_t lba = entry.first.second;
      const NsFormat& f = b.model.config().ns[ns];
      const std::vector<uint8_t> now = b.backend.block(ns, lba);
      BlockOptions& options = entry.second;
      bool match = std::find(options.exact.begin(), options.exact.end(), now) != options.exact.end();
      if (!match && options.zeroes)
        match = std::all_of(now.begin(), now.begin() + f.lba_bytes, [](uint8_t v) { return v == 0; });
      ++checked_blocks;
      if (!match) {
        if (++wrong <= 4) {
          fail(format("%s: namespace %u LBA %llu holds data that no Write or Write Zeroes of it could leave (%zu "
                      "candidates%s)", where, ns + 1, (unsigned long long)lba, options.exact.size(),
                      options.zeroes ? " and zeroes" : ""));
          print_history(ns, lba);
        }
      }
      options.exact.assign(1, now);
      options.zeroes = false;
    }
    // No block outside the tracked ones was written
    for (uint8_t ns = 0; ns < (b.lean ? 2 : 4); ++ns) {
      for (uint64_t lba = 0; lba < SpanBlocks; ++lba) {
        if (b.backend.written(ns, lba) && !shadow.count({ns, lba})) {
          ++wrong;
          fail(format("%s: namespace %u LBA %llu was written by no command of it", where, ns + 1,
                      (unsigned long long)lba));
          break;
        }
      }
    }
    std::printf("[%10llu] %s: %zu tracked blocks match the media\n", (unsigned long long)b.cycle, where,
                wrong ? 0 : shadow.size());
    return wrong == 0;
  }

  // Reads over LBAs that Writes have touched, checked against the media by the driver
  void read_back(unsigned count) {
    std::vector<std::pair<uint8_t, uint64_t>> written;
    for (const auto& entry : shadow) written.push_back(entry.first);
    if (written.empty()) return;
    for (unsigned i = 0; i < count; ++i) {
      const auto pick = written[b.rng.below(uint32_t(written.size()))];
      const NsFormat& f = b.model.config().ns[pick.first];
      const uint32_t blocks = std::min<uint32_t>(f.lba_bytes == 4096 ? 8 : 32, uint32_t(SpanBlocks - pick.second));
      if (!b.driver.lba_free(pick.first, pick.second, blocks)) continue;
      const uint16_t sqid = queues[b.rng.below(uint32_t(queues.size()))];
      if (stopped.count(sqid) || b.driver.sq_full(sqid)) continue;
      Pending p;
      Command& c = p.command;
      c.opcode = OpRead;
      c.cid = b.driver.next_cid();
      c.nsid = pick.first + 1u;
      c.slba = pick.second;
      c.nlb = uint16_t(blocks - 1);
      if (f.has_pi()) {
        c.prinfo = Pract | PrchkGuard | PrchkRef;
        c.ilbrt = uint32_t(c.slba);
      }
      b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::PrpOffset, true);
      if (submit(sqid, std::move(p), true)) ++readbacks;
    }
  }

  // Keep each SQ at its depth, then run one cycle
  void pump() {
    if (submitting) {
      for (uint16_t q : queues) {
        if (stopped.count(q)) continue;
        unsigned made = 0;
        while (b.driver.outstanding(q) < depth && !b.driver.sq_full(q) && made < 4) {
          Pending p;
          if (!make(p)) break;
          if (!submit(q, std::move(p), false)) break;
          ++made;
        }
        b.driver.ring_sq(q);
      }
    }
    b.step();
  }

  // Restart the hang watch, at the start of a stretch of traffic
  void arm() {
    last_completed_ = b.driver.stats.completed;
    last_change_ = b.cycle;
  }

  // Run traffic for a number of cycles, failing on a hang
  bool traffic(uint64_t cycles) {
    arm();
    const uint64_t end = b.cycle + cycles;
    while (b.cycle < end) {
      if (!b.ok()) return false;
      pump();
      if (!stalled_check()) return false;
    }
    return true;
  }

  bool stalled_check() {
    if (b.driver.stats.completed != last_completed_) {
      last_completed_ = b.driver.stats.completed;
      last_change_ = b.cycle;
    }
    if (b.driver.outstanding() && b.cycle - last_change_ > StallBound) {
      fail(format("hang: no completion for %llu cycles with %zu commands outstanding",
                  (unsigned long long)StallBound, b.driver.outstanding()));
      print_state();
      return false;
    }
    return true;
  }

  // Run until every command has completed
  bool settle(const char* what) {
    submitting = false;
    arm();
    while (b.driver.outstanding() && b.ok()) {
      b.step();
      if (!stalled_check()) return fail(format("%s: commands never completed", what));
    }
    return b.ok();
  }

  void print_state() {
    const uint32_t pm = apb_read(b, fwreg::PmStatus);
    const uint32_t busy = apb_read(b, PmUnitBusy);
    const uint32_t csts = bar_read(b, RegCsts);
    std::printf("[%10llu] PM_STATUS %08x (drain state %u), UNIT_BUSY %03x, CSTS %08x, clock enables %03x, %zu media "
                "requests open at the back end, host %s, request ready %s, request valid %d\n",
                (unsigned long long)b.cycle, pm, (pm >> 8) & 7, busy & 0x3FF, csts, b.pins.ctrl.clk_en,
                b.backend.in_flight(), b.host.idle() ? "idle" : "with open bursts",
                b.cycle < hold_end_ ? "held" : "free", b.pins.media.req_valid);
    const uint32_t contexts = apb_read(b, MediaCtxUse);
    const uint32_t requests = apb_read(b, MediaReqCount);
    const uint32_t statuses = apb_read(b, MediaStsCount);
    const uint32_t open = apb_read(b, MediaOutstanding);
    const uint32_t read_slots = apb_read(b, MediaReadSlots);
    const uint32_t classes = apb_read(b, BufClassCount);
    std::printf("[%10llu] media window: CTX_USE %u Read %u other, REQ_COUNT %u, STS_COUNT %u, OUTSTANDING %u, "
                "READ_SLOTS %u; back end took %llu requests and returned %llu statuses; buffer slots in use: %u "
                "read, %u write, %u firmware\n",
                (unsigned long long)b.cycle, contexts & 0xFF, (contexts >> 8) & 0xFF, requests, statuses, open,
                read_slots, (unsigned long long)b.backend.requests, (unsigned long long)b.backend.statuses,
                classes & 0xFF, (classes >> 8) & 0xFF, (classes >> 16) & 0xFF);
    unsigned states[8] = {};
    for (unsigned slot = 0; slot < 128; ++slot) ++states[apb_read(b, uint16_t(SlotState + 4 * slot)) & 7];
    std::printf("[%10llu] SLOT_STATE: %u FREE, %u HOST_FILL, %u MEDIA, %u READY, %u HOST_DRAIN, %u FW_OWNED\n",
                (unsigned long long)b.cycle, states[0], states[1], states[2], states[3], states[4], states[5]);
  }

  // Commands outstanding by opcode, printed when a reset starts
  std::string mix() const {
    std::map<uint8_t, unsigned> count;
    for (const auto& entry : issued) ++count[entry.second.command.opcode];
    std::string text;
    const std::pair<uint8_t, const char*> names[] = {
        {OpRead, "Read"}, {OpWrite, "Write"}, {OpFlush, "Flush"}, {OpWriteZeroes, "Write Zeroes"}, {OpDsm, "DSM"}};
    for (const auto& name : names) {
      if (count[name.first]) text += format("%s%u %s", text.empty() ? "" : ", ", count[name.first], name.second);
    }
    return text.empty() ? "none" : text;
  }

  // Per cycle: request ready holds, AR and AW while disabled, MSI-X offer start
  void after_cycle() {
    if (holds && b.cycle >= hold_end_ && b.rng.chance(1.0 / 15000)) {
      hold_end_ = b.cycle + b.rng.range(2000, 20000);
      std::printf("[%10llu] back end holds its request ready low for %llu cycles\n", (unsigned long long)b.cycle,
                  (unsigned long long)(hold_end_ - b.cycle));
    }
    b.backend.config.req_ready = b.cycle < hold_end_ ? 0.0 : req_ready_;

    const HostPins& h = b.pins.host;
    if (disabled_ && b.pins.ctrl.rst_n && (h.arvalid || h.awvalid) && !disabled_reported_) {
      disabled_reported_ = true;
      fail(format("host %s %02x at %llx while the controller is disabled (%s)", h.arvalid ? "AR" : "AW",
                  h.arvalid ? h.arid : h.awid, (unsigned long long)(h.arvalid ? h.araddr : h.awaddr),
                  disabled_why_));
    }

    const MsixPins& m = b.pins.msix;
    if (m.valid && !m.ready) {
      if (!offer_open_) {
        offer_open_ = true;
        offer_since_ = b.cycle - 1;
      }
    } else {
      offer_open_ = false;
    }

    if (toggle_masks && b.rng.chance(1.0 / 6000)) toggle_mask();
  }

  // Mask or unmask one I/O vector through its vector control word
  void toggle_mask() {
    const uint16_t vector = uint16_t(1 + b.rng.below(4));
    auto& state = masks_[vector];
    if (state.pending) return;
    state.pending = true;
    const uint16_t control = uint16_t(RegMsixTable + 16 * vector + 12);
    if (!state.masked) {
      b.bar.write32(control, 1, [this, vector](uint64_t c) {
        masks_[vector].masked = true;
        masks_[vector].since = c;
        masks_[vector].pending = false;
      });
    } else {
      // Masked no longer from the moment the write is queued, so that a message the unmask lets out is never
      // taken for one sent while masked
      state.masked = false;
      b.bar.write32(control, 0, [this, vector](uint64_t) { masks_[vector].pending = false; });
    }
  }

  bool mask_writes() const {
    for (const auto& entry : masks_) {
      if (entry.second.pending) return true;
    }
    return false;
  }

  bool unmask_all() {
    for (auto& entry : masks_) {
      if (!entry.second.masked && !entry.second.pending) continue;
      if (!b.run_until([&] { return !entry.second.pending; }, 20000, "vector control write")) return false;
      if (entry.second.masked) {
        entry.second.masked = false;
        bar_write(b, uint16_t(RegMsixTable + 16 * entry.first + 12), 0);
      }
    }
    return true;
  }

  void check_message(const MsixMessage& m) {
    const uint64_t start = offer_open_ ? offer_since_ : m.cycle;
    if (m.data == MsixDataBase + SilentVector)
      fail(format("MSI-X for vector %u, whose only CQ has interrupts disabled", SilentVector));
    for (const auto& entry : masks_) {
      if (m.data != MsixDataBase + entry.first || !entry.second.masked) continue;
      // The mask acts no later than the B of its write, so only an offer that started before that B may be taken
      if (start >= entry.second.since)
        fail(format("MSI-X for vector %u offered at %llu, not before the B of its mask write at %llu", entry.first,
                    (unsigned long long)start, (unsigned long long)entry.second.since));
      else
        ++masked_messages_held;
    }
  }

  // Drop what a clear discards: commands, the entries waiting for a message, and per-SQ state
  void clear_lost() {
    for (const auto& entry : issued) {
      const uint8_t opcode = entry.second.command.opcode;
      if (opcode == OpWrite || opcode == OpWriteZeroes) {
        uncertain(entry.second);
        note(entry.second.ns, entry.second.command.slba, entry.second.command.blocks(),
             format("SQ %u CID %u lost by the reset", entry.first.sqid, entry.first.cid));
      }
      ++lost;
    }
    issued.clear();
    aborts.clear();
    stopped.clear();
    for (auto& vector : b.irq.vectors) vector.second.waiting.clear();
  }

  // Poll CSTS until (CSTS & mask) == value, within a number of cycles
  bool wait_csts(uint32_t mask, uint32_t value, uint64_t limit, const char* what, uint64_t* at = nullptr) {
    const uint64_t end = b.cycle + limit;
    while (b.cycle < end && b.ok()) {
      bool done = false;
      uint32_t csts = 0;
      uint64_t when = 0;
      b.bar.read32(RegCsts, [&](uint64_t c, uint32_t v) {
        csts = v;
        when = c;
        done = true;
      });
      if (!b.run_until([&] { return done; }, 20000, "CSTS read")) return false;
      if ((csts & mask) == value) {
        if (at) *at = when;
        return true;
      }
      b.run(16);
    }
    return fail(format("CSTS: %s not seen within %llu cycles", what, (unsigned long long)limit));
  }

  bool shutdown(bool abrupt) {
    if (!abrupt) {
      // The host stops submitting and lets every rung entry be fetched, because the specification does not say
      // whether fetching goes on after CC.SHN
      submitting = false;
      if (!b.run_until([&] { return b.driver.fetched_outstanding() == b.driver.outstanding(); }, StallBound,
                       "every rung entry fetched before CC.SHN"))
        return false;
    }
    const unsigned events = b.fw.shutdown_events;
    bar_write(b, RegCc, CcEnable | CcQueueSizes | (abrupt ? ShnAbrupt : ShnNormal));
    if (!wait_csts(0xC, 0x4, 20000, "SHST 01b after CC.SHN")) return false;
    if (!b.run_until([&] { return b.fw.shutdown_events > events; }, 20000, "shutdown event to firmware")) return false;
    if (!abrupt && !settle("normal shutdown")) return false;
    apb_write(b, fwreg::CtrlAck, CtrlAckShutdown);
    if (!wait_csts(0xC, 0x8, 20000, "SHST 10b after the shutdown complete bit")) return false;
    std::printf("[%10llu] SHST 10b with %zu commands outstanding\n", (unsigned long long)b.cycle,
                b.driver.outstanding());
    return true;
  }

  // Clear CC.EN, or request an FLR, and wait for the end of the drain
  bool reset(ResetKind kind) {
    ++resets;
    b.phase(format("reset %llu: %s with %zu commands outstanding (%s), %zu fetched", (unsigned long long)resets,
                   kind_name(kind), b.driver.outstanding(), mix().c_str(), b.driver.fetched_outstanding()));
    holds = false;
    toggle_masks = false;
    if (!b.run_until([&] { return b.fw.idle() && !mask_writes(); }, 20000, "firmware and vector control writes idle"))
      return false;
    if (kind == ResetKind::ShutdownNormal || kind == ResetKind::ShutdownAbrupt) {
      if (!shutdown(kind == ResetKind::ShutdownAbrupt)) return false;
    }
    submitting = false;
    const bool flr = kind == ResetKind::Flr;
    const uint64_t request = b.cycle;
    uint64_t ended = 0;
    if (flr) {
      b.pins.ctrl.flr_req = true;
    } else {
      bar_write(b, RegCc, CcQueueSizes);
    }
    const uint64_t from = std::max(request, hold_end_);
    const uint64_t limit = from + DrainBound - b.cycle;
    bool ok;
    if (flr) {
      ok = b.run_until([&] { return b.pins.ctrl.flr_done; }, limit, "flr_done_o within 200 us");
      ended = b.cycle;
    } else {
      ok = wait_csts(CstsRdy, 0, limit, "RDY falling within 200 us of CC.EN cleared", &ended);
    }
    if (!ok) {
      std::printf("[%10llu] drain did not end: requested at %llu, back end hold until %llu\n",
                  (unsigned long long)b.cycle, (unsigned long long)request, (unsigned long long)hold_end_);
      print_state();
      return false;
    }
    const uint64_t took = ended > from ? ended - from : 0;
    worst_drain = std::max(worst_drain, took);
    std::printf("[%10llu] %s %llu cycles after the request%s (bound %llu)\n", (unsigned long long)b.cycle,
                flr ? "flr_done_o rose" : "CSTS.RDY read 0", (unsigned long long)(ended - request),
                from > ended ? ", while the back end still held its request ready" : "",
                (unsigned long long)DrainBound);
    disabled_ = true;
    disabled_reported_ = false;
    disabled_why_ = flr ? "after the FLR" : "after CSTS.RDY fell";
    if (!b.host.idle()) fail("host bursts still open at the end of the drain");
    if (!b.backend.idle()) fail(format("%zu media requests without a status at the end of the drain",
                                       b.backend.in_flight()));

    if (flr) {
      b.pins.ctrl.flr_req = false;
      if (!b.run_until([&] { return !b.pins.ctrl.flr_done; }, 64, "flr_done_o falling after flr_req_i")) return false;
    }
    const size_t before = issued.size();
    clear_lost();
    b.driver.discard_all(!flr);
    std::printf("[%10llu] %zu commands lost by the reset, as a controller reset allows\n", (unsigned long long)b.cycle,
                before);
    if (!checkpoint("after the drain")) return false;
    return flr ? enable_after_flr() : enable();
  }

  bool enable() {
    b.phase("enable again and create the I/O queues");
    disabled_ = false;
    bar_write(b, RegCc, CcEnable | CcQueueSizes);
    if (!wait_csts(CstsRdy, CstsRdy, 40000, "RDY after CC.EN set")) return false;
    for (const QueueSpec& q : setup.queues) {
      if (!create_queue(b, q)) return false;
    }
    return create_silent_queue();
  }

  bool enable_after_flr() {
    b.phase("MSI-X table and admin queue again after the FLR");
    for (uint16_t vector : {uint16_t(0), uint16_t(1), uint16_t(4), SilentVector}) {
      const uint32_t control = bar_read(b, uint16_t(RegMsixTable + 16 * vector + 12));
      if (!(control & 1)) fail(format("MSI-X vector %u control %08x after the FLR, expected the mask set", vector,
                                      control));
    }
    const uint32_t aqa = bar_read(b, RegAqa);
    const uint32_t cc = bar_read(b, RegCc);
    if (aqa || cc) fail(format("after the FLR: AQA %08x CC %08x, expected zeros", aqa, cc));
    for (auto& entry : masks_) entry.second = MaskState{};
    program_vector(b, 0, false);
    for (const QueueSpec& q : setup.queues) program_vector(b, q.vector, true);
    program_vector(b, SilentVector, true);
    b.driver.define_queue(0, setup.admin_size, setup.admin_size, 0, 0);
    const QueueState& admin_queue = b.driver.queue(0);
    bar_write(b, RegAqa, (uint32_t(setup.admin_size - 1) << 16) | (setup.admin_size - 1u));
    bar_write64(b, RegAsq, admin_queue.sq_base);
    bar_write64(b, RegAcq, admin_queue.cq_base);
    return enable();
  }

  // Stop new Writes and DSM and wait until none is outstanding
  bool settle_fills() {
    fills = false;
    arm();
    auto open = [this] {
      for (const auto& entry : issued) {
        const uint8_t opcode = entry.second.command.opcode;
        if (opcode == OpWrite || opcode == OpDsm) return true;
      }
      return false;
    };
    while (open() && b.ok()) {
      pump();
      if (!stalled_check()) return false;
    }
    return b.ok();
  }

  // Final drain and the checks of a quiet block
  void finish_storm() {
    b.phase("final drain, media check and idle check");
    hold_end_ = 0;
    holds = false;
    toggle_masks = false;
    b.bme_period = 0;
    b.mask_period = 0;
    b.pins.ctrl.bus_master_en = true;
    b.pins.msix.func_mask = false;
    if (!settle("final drain")) return;
    if (!unmask_all()) return;
    b.run(4000);
    checkpoint("at the end");
    b.driver.final_check(b.cycle, true);
    b.irq.final_check(b.cycle, false);
    if (!b.host.idle()) fail("host memory model still has open bursts");

    // Stop firmware polling, whose window accesses wake units; then every clock-enable request must fall and
    // stay low. The 32-cycle figure is measured by top_idle_power, so only the fall is required here.
    if (!b.run_until([&] { return b.fw.idle(); }, 20000, "firmware idle")) return;
    b.fw_polling = false;
    const uint64_t quiet = b.cycle;
    if (!b.run_until([&] { return b.pins.ctrl.clk_en == 0; }, 4000, "every clock-enable request low")) {
      print_state();
      return;
    }
    const uint64_t fell = b.cycle;
    b.run(3000);
    if (b.pins.ctrl.clk_en != 0 || b.clk_en_all_low > fell)
      fail(format("clock-enable requests %03x rose again with nothing to do", b.pins.ctrl.clk_en));
    const uint32_t busy = apb_read(b, PmUnitBusy) & 0x3FF;
    if (busy) fail(format("UNIT_BUSY %03x with nothing to do", busy));
    std::printf("[%10llu] clock-enable requests low %llu cycles after firmware polling stopped\n",
                (unsigned long long)b.cycle, (unsigned long long)(fell - quiet));
    std::printf("[%10llu] SUMMARY %llu submitted, %llu completed, %llu resets, %llu commands lost by resets, worst "
                "drain %llu cycles, %llu read-backs, %llu block checks, %llu aborted, %llu not aborted, %llu SQ "
                "deletions, %llu completed as deleted, %llu never fetched, %llu messages held by a mask\n",
                (unsigned long long)b.cycle, (unsigned long long)b.driver.stats.submitted,
                (unsigned long long)b.driver.stats.completed, (unsigned long long)resets, (unsigned long long)lost,
                (unsigned long long)worst_drain, (unsigned long long)readbacks, (unsigned long long)checked_blocks,
                (unsigned long long)aborted, (unsigned long long)not_aborted, (unsigned long long)deletions,
                (unsigned long long)deletion_status, (unsigned long long)dropped_unfetched,
                (unsigned long long)masked_messages_held);
  }

  // Aborts and deletions
  Pending admin_entry(uint8_t opcode, uint32_t cdw10, uint32_t cdw11, uint64_t prp1) {
    Pending p;
    p.admin = true;
    p.command.opcode = opcode;
    p.command.cid = b.driver.next_cid();
    p.sqe.fill(0);
    p.sqe[0] = opcode;
    for (int i = 0; i < 4; ++i) {
      p.sqe[40 + i] = uint8_t(cdw10 >> (8 * i));
      p.sqe[44 + i] = uint8_t(cdw11 >> (8 * i));
    }
    for (int i = 0; i < 8; ++i) p.sqe[24 + i] = uint8_t(prp1 >> (8 * i));
    return p;
  }

  void judge_abort(const Key& key) {
    const AbortCase& a = aborts.at(key);
    if (!a.target_done || !a.abort_done) return;
    const bool target_aborted = a.target_status == st::AbortRequested;
    if (!a.not_aborted && !target_aborted)
      fail(format("Abort of SQ %u CID %u reported aborted, but the command completed with %s", key.sqid, key.cid,
                  a.target_status.text().c_str()));
    if (a.not_aborted && target_aborted)
      fail(format("Abort of SQ %u CID %u reported not aborted, but the command completed with Command Abort "
                  "Requested", key.sqid, key.cid));
    if (a.not_aborted) {
      ++not_aborted;
    } else {
      ++aborted;
    }
  }

  bool send_abort() {
    if (admin_open_ >= 4 || issued.empty()) return false;
    auto it = issued.begin();
    std::advance(it, b.rng.below(uint32_t(issued.size())));
    if (it->second.abort_target) return false;
    const Key target = it->first;
    it->second.abort_target = true;
    note(it->second.ns, it->second.command.slba, it->second.command.blocks(),
         format("Abort of SQ %u CID %u (opcode %02x) submitted", target.sqid, target.cid, it->second.command.opcode));
    b.driver.allow_status(target.sqid, target.cid, st::AbortRequested);
    aborts[target] = AbortCase{};
    Pending p = admin_entry(AdmAbort, target.sqid | (uint32_t(target.cid) << 16), 0, 0);
    p.done = [this, target](const Completion& c) {
      --admin_open_;
      if (c.status != st::Success)
        fail(format("Abort of SQ %u CID %u: status %s", target.sqid, target.cid, c.status.text().c_str()));
      auto a = aborts.find(target);
      if (a == aborts.end()) return;
      a->second.abort_done = true;
      a->second.not_aborted = c.dw0 & 1;
      judge_abort(target);
    };
    ++admin_open_;
    return b.driver.submit(0, std::move(p));
  }

  // Delete an SQ with commands in flight, then create it again
  bool delete_sq(uint16_t sqid) {
    stopped.insert(sqid);
    unsigned named = 0;
    for (const auto& entry : issued) {
      if (entry.first.sqid == sqid) named += b.driver.allow_status(sqid, entry.first.cid, SqDeletion);
    }
    std::printf("[%10llu] Delete SQ %u with %u commands outstanding\n", (unsigned long long)b.cycle, sqid, named);
    ++admin_open_;
    Pending p = admin_entry(AdmDeleteSq, sqid, 0, 0);
    p.done = [this, sqid](const Completion& c) {
      --admin_open_;
      if (c.status != st::Success) fail(format("Delete SQ %u: status %s", sqid, c.status.text().c_str()));
      deleted_ = sqid;
    };
    return b.driver.submit(0, std::move(p));
  }

  // Once a delete has completed: no fetched command of the SQ may still be open
  bool recreate(uint16_t sqid) {
    const uint64_t start = b.cycle;
    while (b.driver.fetched_outstanding(sqid) && b.cycle - start < 2000) pump();
    if (b.driver.fetched_outstanding(sqid))
      fail(format("SQ %u: %zu fetched commands still open after Delete SQ completed", sqid,
                  b.driver.fetched_outstanding(sqid)));
    const size_t dropped = b.driver.drop_unfetched(sqid);
    dropped_unfetched += dropped;
    for (auto it = issued.begin(); it != issued.end();) {
      if (it->first.sqid != sqid) {
        ++it;
        continue;
      }
      uncertain(it->second);
      note(it->second.ns, it->second.command.slba, it->second.command.blocks(),
           format("SQ %u CID %u dropped with its SQ, never fetched", it->first.sqid, it->first.cid));
      aborts.erase(it->first);
      it = issued.erase(it);
    }
    b.driver.renew_sq(sqid);
    const QueueState& q = b.driver.queue(sqid);
    const uint32_t sq10 = (uint32_t(q.sq_size - 1) << 16) | sqid;
    const uint32_t sq11 = (uint32_t(q.cqid) << 16) | (2u << 1) | 1;
    ++admin_open_;
    Pending p = admin_entry(AdmCreateSq, sq10, sq11, q.sq_base);
    p.done = [this, sqid](const Completion& c) {
      --admin_open_;
      if (c.status != st::Success) fail(format("Create SQ %u again: status %s", sqid, c.status.text().c_str()));
      stopped.erase(sqid);
    };
    std::printf("[%10llu] SQ %u deleted, %zu entries never fetched; creating it again\n", (unsigned long long)b.cycle,
                sqid, dropped);
    ++deletions;
    return b.driver.submit(0, std::move(p));
  }

  uint16_t take_deleted() {
    const uint16_t sqid = deleted_;
    deleted_ = 0;
    return sqid;
  }

 private:
  struct MaskState {
    bool masked = false;
    bool pending = false;
    uint64_t since = 0;
  };
  std::map<uint16_t, MaskState> masks_;
  double req_ready_ = 1.0;
  uint64_t hold_end_ = 0;
  bool disabled_ = false;
  bool disabled_reported_ = false;
  const char* disabled_why_ = "";
  bool offer_open_ = false;
  uint64_t offer_since_ = 0;
  uint64_t last_completed_ = 0;
  uint64_t last_change_ = 0;
  unsigned admin_open_ = 0;
  uint16_t deleted_ = 0;
  std::function<void(const MsixMessage&)> previous_message_;
  std::function<void(uint64_t, const MediaRequest&, uint8_t)> previous_status_;
  std::map<std::pair<uint8_t, uint64_t>, std::vector<std::string>> history_;
};

}  // namespace

// Resets of every kind at random points of mixed traffic. With writes_at_reset false, Writes and DSM are held back
// before each reset until none is outstanding, so that only Reads, Flush and Write Zeroes meet the drain.
void reset_storm(Bench& b, bool writes_at_reset) {
  Storm storm(b);
  if (!storm.start()) return;
  const unsigned rounds = 6;
  for (unsigned round = 0; round < rounds && b.ok(); ++round) {
    storm.shuffle_rates();
    storm.submitting = true;
    storm.holds = true;
    storm.toggle_masks = true;
    b.phase(format("round %u: read-back and mixed traffic", round));
    storm.read_back(8);
    if (!storm.traffic(b.rng.range(8000, 50000))) return;
    if (!writes_at_reset) {
      b.phase("Writes and DSM held back until none is outstanding");
      if (!storm.settle_fills()) return;
    }
    const ResetKind kinds[] = {ResetKind::Disable, ResetKind::Flr, ResetKind::ShutdownNormal,
                               ResetKind::ShutdownAbrupt};
    const ResetKind kind = round < 4 ? kinds[(round + b.rng.below(4)) % 4] : kinds[b.rng.below(4)];
    if (!storm.reset(kind)) return;
    storm.fills = true;
  }
  storm.shuffle_rates();
  storm.submitting = true;
  b.phase("read-back and traffic after the last reset");
  storm.read_back(16);
  if (!storm.traffic(30000)) return;
  storm.finish_storm();
}

void test_reset_storm(Bench& b) { reset_storm(b, true); }

// CC.EN cleared while Read chunks wait READY in the buffer for a host write channel that the host holds
void test_disable_ready_reads(Bench& b) {
  Checker& check = Checker::get();
  Storm storm(b);
  storm.setup.queues = {{1, 64, 64, 1, 2}};
  if (!bring_up(b, storm.setup)) return;
  storm.queues = {1};

  b.phase("host W held; 4 Reads of 128 blocks of 4 KiB");
  b.host.config.w_ready = 0.0;
  for (int i = 0; i < 4; ++i) {
    Pending p;
    Command& c = p.command;
    c.opcode = OpRead;
    c.cid = b.driver.next_cid();
    c.nsid = 2;
    c.slba = 1024 * uint64_t(i);
    c.nlb = 127;
    b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::Prp, true);
    if (!storm.submit(1, std::move(p), false)) return;
  }
  b.driver.ring_sq(1);
  b.run(60000);
  unsigned ready = 0;
  for (unsigned slot = 0; slot < 128; ++slot) ready += (apb_read(b, uint16_t(SlotState + 4 * slot)) & 7) == 3;
  const uint32_t contexts = apb_read(b, MediaCtxUse);
  std::printf("[%10llu] %u slots READY, CTX_USE %u Read, %llu media requests, %zu commands outstanding\n",
              (unsigned long long)b.cycle, ready, contexts & 0xFF, (unsigned long long)b.backend.requests,
              b.driver.outstanding());
  if (ready == 0) check.fail(b.cycle, "no slot READY; the case was not reached");
  if (!b.ok()) return;

  b.phase("CC.EN to 0, host W released");
  const uint64_t start = b.cycle;
  bar_write(b, RegCc, CcQueueSizes);
  b.host.config.w_ready = 1.0;
  uint64_t ended = 0;
  if (!storm.wait_csts(CstsRdy, 0, DrainBound, "RDY falling within 200 us of CC.EN cleared", &ended)) {
    storm.print_state();
    return;
  }
  std::printf("[%10llu] CSTS.RDY read 0 %llu cycles after CC.EN was cleared\n", (unsigned long long)b.cycle,
              (unsigned long long)(ended - start));
  if (!b.host.idle()) check.fail(b.cycle, "host bursts still open after the drain");
  if (!b.backend.idle()) check.fail(b.cycle, "media requests still open after the drain");
  storm.clear_lost();
  b.driver.discard_all(true);

  b.phase("enable again and run traffic");
  if (!storm.enable()) return;
  storm.queues.push_back(SilentQueue);
  storm.submitting = true;
  storm.read_back(8);
  if (!storm.traffic(20000)) return;
  storm.finish_storm();
}

void test_reset_reads(Bench& b) { reset_storm(b, false); }

// Aborts aimed at random commands of several SQs, and SQ deletions with commands in flight
void test_abort_storm(Bench& b) {
  Storm storm(b);
  storm.depth = 16;
  b.backend.config.error_chance = 0.003;
  if (!storm.start()) return;
  storm.holds = true;
  storm.toggle_masks = true;
  const unsigned rounds = 4;
  for (unsigned round = 0; round < rounds && b.ok(); ++round) {
    storm.shuffle_rates();
    b.phase(format("round %u: aborts and SQ deletions under mixed traffic", round));
    storm.arm();
    const uint64_t end = b.cycle + 30000;
    bool deleting = false;
    while (b.cycle < end && b.ok()) {
      if (b.rng.chance(1.0 / 250)) storm.send_abort();
      // An SQ still being created again is not deleted, so the host never rings a queue that does not exist
      if (!deleting && b.rng.chance(1.0 / 15000)) {
        const uint16_t sqid = uint16_t(1 + b.rng.below(4));
        if (!storm.stopped.count(sqid)) {
          if (!storm.delete_sq(sqid)) return;
          deleting = true;
        }
      }
      const uint16_t deleted = storm.take_deleted();
      if (deleted) {
        if (!storm.recreate(deleted)) return;
        deleting = false;
      }
      storm.pump();
      if (!storm.stalled_check()) return;
    }
    // Let a deletion in progress end before the next round's rates
    while (deleting && b.ok()) {
      const uint16_t deleted = storm.take_deleted();
      if (deleted) {
        if (!storm.recreate(deleted)) return;
        deleting = false;
        break;
      }
      storm.pump();
      if (!storm.stalled_check()) return;
    }
  }
  storm.finish_storm();
}

}  // namespace kh
