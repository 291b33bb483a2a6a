// Test plan cover points

#include "cover.h"

#include <cstring>

#include "bench.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace kh {

namespace {

// ID classes of the host master
constexpr unsigned ReadData = 0;
constexpr unsigned ReadFetch = 1;
constexpr unsigned ReadList = 2;
constexpr unsigned WriteData = 0;
constexpr unsigned WriteEntries = 1;
constexpr uint8_t RespSlverr = 2;

uint64_t little(const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= uint64_t(bytes[i]) << (8 * i);
  return value;
}

void beat_bytes(const Beat& beat, uint8_t* out) {
  for (unsigned i = 0; i < 32; ++i) out[i] = uint8_t(beat_byte(beat, i));
}

const char* const ResetPhases[] = {"idle", "fetch", "data", "media", "completion"};

struct StatusBin {
  uint8_t sct;
  uint8_t sc;
  const char* bin;
  bool full_only;
};

const StatusBin StatusBins[] = {
    {0, 0x01, "error.invalid_opcode", false},   {0, 0x02, "error.invalid_field", false},
    {0, 0x03, "error.cid_conflict", false},     {0, 0x04, "error.data_transfer", false},
    {0, 0x06, "error.internal", false},         {0, 0x07, "error.abort_requested", false},
    {0, 0x0B, "error.invalid_namespace", false}, {0, 0x13, "error.prp_offset", false},
    {0, 0x80, "error.lba_range", false},        {2, 0x80, "error.write_fault", false},
    {2, 0x81, "error.unrecovered_read", false}, {2, 0x86, "error.access_denied", false},
    {2, 0x87, "error.deallocated", false},      {0, 0x0D, "error.sgl_segment", true},
    {0, 0x0F, "error.sgl_length", true},        {0, 0x11, "error.sgl_type", true},
    {2, 0x82, "error.guard", true},             {2, 0x83, "error.apptag", true},
    {2, 0x84, "error.reftag", true},
};

const char* const SglTypes[] = {"sgl.data_block", "sgl.bit_bucket", "sgl.segment", "sgl.last_segment"};

}  // namespace

PlanCover::PlanCover(Bench& bench) : bench_(bench) {
  // Queue states
  for (const char* bin : {"queue.sq_wrap", "queue.sq_full", "queue.cq_wrap", "queue.cq_full", "queue.fetch_1",
                          "queue.fetch_8"})
    declare(bin);

  // Errors
  for (const StatusBin& s : StatusBins) {
    if (!s.full_only || !bench.lean) declare(s.bin);
  }
  for (const char* bin : {"error.fetch_slverr", "error.cq_write_slverr", "error.data_read_slverr",
                          "error.list_read_slverr", "error.data_write_slverr", "error.doorbell"})
    declare(bin);

  // Resets in each phase
  for (const char* kind : {"rst", "flr", "disable"}) {
    for (const char* phase : ResetPhases) declare(std::string("reset.") + kind + "." + phase);
  }

  // Completion merging and interrupt aggregation
  for (unsigned n = 1; n <= 8; ++n) declare("cpl.merge_" + std::to_string(n));
  declare("irq.threshold");
  declare("irq.time");

  // SGL descriptors, PI types and PRINFO
  if (!bench.lean) {
    for (const char* bin : SglTypes) declare(bin);
    for (unsigned type = 1; type <= 3; ++type) {
      for (unsigned prinfo = 0; prinfo < 16; ++prinfo)
        declare(format("pi.type%u.prinfo_%x", type, prinfo));
    }
    declare("pi.none.prchk");
    declare("pi.none.pract");
  }
}

PlanCover::~PlanCover() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}

// The counters live as long as the process, because the coverage context keeps their addresses
std::map<std::string, uint32_t>& PlanCover::registry() {
  static std::map<std::string, uint32_t> bins;
  return bins;
}

void PlanCover::declare(const std::string& bin) {
  auto& bins = registry();
  if (bins.count(bin)) return;
  uint32_t& counter = bins[bin];
#if VM_COVERAGE
  VL_COVER_INSERT(Verilated::threadContextp()->coveragep(), "plan", &counter, "page", "v_user/plan", "comment",
                  bin.c_str());
#endif
}

void PlanCover::hit(const std::string& bin) {
  auto& bins = registry();
  auto it = bins.find(bin);
  if (it == bins.end()) {
    Checker::get().fail(bench_.cycle, "cover point " + bin + " is not declared");
    return;
  }
  ++it->second;
}

uint32_t PlanCover::count(const std::string& bin) const {
  const auto& bins = registry();
  auto it = bins.find(bin);
  return it == bins.end() ? 0 : it->second;
}

void PlanCover::clear() {
  reads_.clear();
  open_reads_.fill(0);
  write_order_.clear();
  writes_.clear();
  open_writes_.fill(0);
  open_media_ = 0;
  entry_parts_.clear();
  segments_.clear();
  sq_tails_.clear();
  vector_entries_.clear();
  enabled_ = false;
}

bool PlanCover::phase_open(const std::string& phase) const {
  const bool data = open_reads_[ReadData] || open_reads_[ReadList] || open_writes_[WriteData];
  if (phase == "fetch") return open_reads_[ReadFetch];
  if (phase == "data") return data;
  if (phase == "media") return open_media_;
  if (phase == "completion") return open_writes_[WriteEntries];
  return phase == "idle" && bench_.driver.outstanding() == 0 && !open_reads_[ReadFetch] && !data && !open_media_ &&
         !open_writes_[WriteEntries];
}

// Record every phase that is in progress when a reset or clear starts
void PlanCover::reset_event(const char* kind) {
  for (const char* phase : ResetPhases) {
    if (phase_open(phase)) hit(std::string("reset.") + kind + "." + phase);
  }
}

void PlanCover::bar_write(uint16_t address, uint32_t value) {
  // Controller enable and disable
  if (address == RegCc) {
    const bool enable = value & 1;
    if (enabled_ && !enable) reset_event("disable");
    enabled_ = enable;
    return;
  }

  // Doorbells
  if (address < 0x1000 || address >= 0x1000 + 8 * 129) return;
  const uint16_t qid = uint16_t((address - 0x1000) / 8);
  const bool head = address & 4;
  const auto& queues = bench_.driver.queues();
  auto it = queues.find(qid);
  if (it == queues.end() || !it->second.live) {
    hit("error.doorbell");
    return;
  }
  const QueueState& q = it->second;
  const uint16_t size = head ? q.cq_size : q.sq_size;
  if (value >= size) {
    hit("error.doorbell");
    return;
  }
  if (head) return;
  auto tail = sq_tails_.find(qid);
  if (tail != sq_tails_.end() && value < tail->second) hit("queue.sq_wrap");
  sq_tails_[qid] = uint16_t(value);
  if ((value + 1) % size == q.sq_head) hit("queue.sq_full");
}

bool PlanCover::is_admin_sq(uint64_t address) const {
  const auto& queues = bench_.driver.queues();
  auto it = queues.find(0);
  if (it == queues.end()) return false;
  return address >= it->second.sq_base && address < it->second.sq_base + 64ull * it->second.sq_size;
}

void PlanCover::descriptor(const uint8_t* bytes) {
  const unsigned type = bytes[15] >> 4;
  if (type < 4) hit(SglTypes[type]);
  if (type == 2 || type == 3) {
    const uint64_t address = little(bytes, 8);
    const uint32_t length = uint32_t(little(bytes + 8, 4));
    if (length) segments_[address] = address + length;
  }
}

void PlanCover::fetched_entry(uint64_t address, const uint8_t* entry) {
  if (is_admin_sq(address)) return;
  const uint8_t opcode = entry[0];
  const unsigned psdt = (entry[1] >> 6) & 3;
  const uint32_t nsid = uint32_t(little(entry + 4, 4));
  const unsigned prinfo = unsigned(little(entry + 48, 4) >> 26) & 0xF;
  const bool transfer = opcode == OpRead || opcode == OpWrite;

  // PI type and PRINFO of Reads and Writes on a defined namespace
  if (!bench_.lean && transfer && nsid >= 1 && nsid <= 8) {
    const NsFormat& f = bench_.model.config().ns[nsid - 1];
    if (f.valid && f.has_pi()) {
      hit(format("pi.type%u.prinfo_%x", unsigned(f.pi_type), prinfo));
    } else if (f.valid && (prinfo & 7)) {
      hit("pi.none.prchk");
    } else if (f.valid && prinfo == Pract) {
      hit("pi.none.pract");
    }
  }

  // First SGL descriptor, in the entry
  if (!bench_.lean && psdt != 0 && (transfer || opcode == OpDsm)) descriptor(entry + 24);
}

void PlanCover::read_beat(const HostPins& pins) {
  auto& queue = reads_[pins.rid];
  if (queue.empty()) return;
  Read& burst = queue.front();
  const unsigned kind = pins.rid >> 6;
  const uint64_t address = burst.address + 32ull * burst.received;
  ++burst.received;
  uint8_t bytes[32];
  beat_bytes(pins.rdata, bytes);

  if (pins.rresp == RespSlverr) {
    const char* bins[] = {"error.data_read_slverr", "error.fetch_slverr", "error.list_read_slverr", nullptr};
    if (bins[kind]) hit(bins[kind]);
  } else if (kind == ReadFetch) {
    // Two beats make one 64-byte entry
    auto& part = entry_parts_[pins.rid];
    const unsigned half = (address / 32) % 2;
    std::memcpy(part.data() + 32 * half, bytes, 32);
    if (half == 1) fetched_entry(address - 32, part.data());
  } else if (kind == ReadList && !bench_.lean) {
    // Descriptors of a known SGL segment; a segment is forgotten once read to its end
    auto it = segments_.upper_bound(address);
    if (it != segments_.begin()) {
      --it;
      const uint64_t end = it->second;
      if (address < end) {
        for (unsigned k = 0; k < 2 && address + 16 * k < end; ++k) descriptor(bytes + 16 * k);
        if (address + 32 >= end) segments_.erase(it);
      }
    }
  }

  if (pins.rlast) {
    if (kind == ReadFetch) {
      if (burst.beats == 2) hit("queue.fetch_1");
      if (burst.beats == 16) hit("queue.fetch_8");
    }
    queue.pop_front();
    if (open_reads_[kind]) --open_reads_[kind];
  }
}

void PlanCover::cq_entry(const uint8_t* entry) {
  const uint32_t dw3 = uint32_t(little(entry + 12, 4));
  const bool phase = (dw3 >> 16) & 1;
  const uint8_t sc = uint8_t(dw3 >> 17);
  const uint8_t sct = uint8_t((dw3 >> 25) & 7);
  if (!phase) hit("queue.cq_wrap");
  for (const StatusBin& s : StatusBins) {
    if (s.sct == sct && s.sc == sc && (!s.full_only || !bench_.lean)) hit(s.bin);
  }
}

void PlanCover::cq_burst_done(const Write& burst) {
  const auto& queues = bench_.driver.queues();
  for (const auto& entry : queues) {
    const QueueState& q = entry.second;
    if (!q.live || burst.address < q.cq_base || burst.address >= q.cq_base + 16ull * q.cq_size) continue;

    // Full: every slot but one written and not released
    unsigned posted = 0;
    for (uint8_t p : q.posted) posted += p ? 1 : 0;
    if (q.cq_size > 1 && posted + 1 >= q.cq_size) hit("queue.cq_full");

    // Entries that the vector's next message reports
    auto vector = bench_.irq.cq_vector.find(q.id);
    if (vector != bench_.irq.cq_vector.end()) vector_entries_[vector->second] += burst.entries;
    break;
  }
}

void PlanCover::sample() {
  const Pins& pins = bench_.pins;

  // Resets
  const bool rst_n = pins.ctrl.rst_n;
  if (rst_n_prev_ && !rst_n) {
    reset_event("rst");
    clear();
  }
  rst_n_prev_ = rst_n;
  if (!rst_n) {
    flr_prev_ = pins.ctrl.flr_req;
    return;
  }
  if (pins.ctrl.flr_req && !flr_prev_) {
    reset_event("flr");
    enabled_ = false;
  }
  flr_prev_ = pins.ctrl.flr_req;

  // Host reads
  const HostPins& h = pins.host;
  if (h.arvalid && h.arready) {
    reads_[h.arid].push_back({h.araddr, unsigned(h.arlen) + 1, 0});
    ++open_reads_[h.arid >> 6];
  }
  if (h.rvalid && h.rready) read_beat(h);

  // Host writes; W follows the order of AW
  if (h.awvalid && h.awready) {
    write_order_.push_back({h.awid, h.awaddr, unsigned(h.awlen) + 1, 0, 0});
    ++open_writes_[h.awid >> 7];
  }
  if (h.wvalid && h.wready && !write_order_.empty()) {
    Write& burst = write_order_.front();
    if (burst.id >> 7 == WriteEntries) {
      beat_bytes(h.wdata, write_beat_.data());
      for (unsigned half = 0; half < 2; ++half) {
        if (((h.wstrb >> (16 * half)) & 0xFFFF) != 0xFFFF) continue;
        ++burst.entries;
        cq_entry(write_beat_.data() + 16 * half);
      }
    }
    ++burst.received;
    if (h.wlast) {
      if (burst.id >> 7 == WriteEntries && burst.entries >= 1 && burst.entries <= 8)
        hit("cpl.merge_" + std::to_string(burst.entries));
      writes_[burst.id].push_back(burst);
      write_order_.pop_front();
    }
  }
  if (h.bvalid && h.bready) {
    auto& queue = writes_[h.bid];
    if (!queue.empty()) {
      const Write burst = queue.front();
      queue.pop_front();
      const unsigned kind = burst.id >> 7;
      if (open_writes_[kind]) --open_writes_[kind];
      if (h.bresp == RespSlverr) {
        hit(kind == WriteEntries ? "error.cq_write_slverr" : "error.data_write_slverr");
      } else if (kind == WriteEntries) {
        cq_burst_done(burst);
      }
    }
  }

  // Media requests and their status
  if (pins.media.req_valid && pins.media.req_ready && pins.media.req_last) ++open_media_;
  if (pins.media.sts_valid && pins.media.sts_ready && open_media_) --open_media_;

  // MSI-X messages of aggregating vectors, by threshold or by time
  if (pins.msix.valid && pins.msix.ready && bench_.irq.threshold > 1) {
    for (const auto& entry : bench_.irq.vectors) {
      const IrqCheck::Vector& v = entry.second;
      if (v.address != pins.msix.addr || v.data != pins.msix.data) continue;
      if (v.coalesce) {
        unsigned& waiting = vector_entries_[entry.first];
        hit(waiting >= bench_.irq.threshold ? "irq.threshold" : "irq.time");
        waiting = 0;
      }
      break;
    }
  }
}

}  // namespace kh
