// NVMe host driver and the end-to-end checks
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "backend.h"
#include "bench_core.h"
#include "host_mem.h"
#include "kh_tlm.h"
#include "ports.h"

namespace kh {

// BAR0 offsets
constexpr uint16_t RegCap = 0x0000;
constexpr uint16_t RegVs = 0x0008;
constexpr uint16_t RegCc = 0x0014;
constexpr uint16_t RegCsts = 0x001C;
constexpr uint16_t RegAqa = 0x0024;
constexpr uint16_t RegAsq = 0x0028;
constexpr uint16_t RegAcq = 0x0030;
constexpr uint16_t RegMsixTable = 0x2000;
constexpr uint16_t RegMsixPba = 0x3000;
inline uint16_t sq_doorbell(unsigned qid) { return uint16_t(0x1000 + 8 * qid); }
inline uint16_t cq_doorbell(unsigned qid) { return uint16_t(0x1004 + 8 * qid); }

// Admin opcodes
enum AdminOpcode : uint8_t {
  AdmDeleteSq = 0x00,
  AdmCreateSq = 0x01,
  AdmDeleteCq = 0x04,
  AdmCreateCq = 0x05,
  AdmIdentify = 0x06,
  AdmAbort = 0x08,
  AdmSetFeatures = 0x09,
  AdmGetFeatures = 0x0A,
  AdmAer = 0x0C,
  AdmHostToSlot = 0xC1,  // vendor specific, served by the firmware model only
};

// How a command's data pointer is laid out in host memory
enum class PtrMode { Prp, PrpOffset, PrpChain, Sgl, SglBucket };

struct QueueState {
  uint16_t id = 0;
  bool live = false;
  uint64_t sq_base = 0;
  uint64_t cq_base = 0;
  uint16_t sq_size = 0;
  uint16_t cq_size = 0;
  uint16_t cqid = 0;  // CQ of this SQ
  uint16_t vector = 0;
  bool irq = true;
  uint8_t priority = 0;

  // Host side of the SQ
  uint16_t sq_tail = 0;
  uint16_t sq_db_tail = 0;  // last tail rung
  uint64_t sq_submitted = 0;  // entries ever submitted, to tell laps apart
  uint64_t sq_rung = 0;       // entries ever rung
  uint16_t sq_head = 0;     // from SQHD
  std::vector<int> slot_cid;     // -1 when free
  std::vector<uint8_t> fetched;  // entry read by the controller

  // Host side of the CQ
  uint16_t cq_head = 0;
  bool cq_phase = true;
  uint16_t cq_db_head = 0;  // last head doorbell accepted
  std::vector<uint8_t> posted;  // written and not released

  // Controller writes seen on the bus
  uint16_t write_slot = 0;
  bool write_phase = true;
};

struct Pending {
  uint16_t sqid = 0;
  uint16_t slot = 0;
  uint64_t serial = 0;  // position in the SQ counted over every lap
  uint64_t uid = 0;     // unique over the test, ties host reads to the command
  Command command;
  Expectation expect;
  std::vector<Status> also_allowed;  // statuses a random fault may cause
  bool admin = false;
  bool cid_conflict = false;  // submitted with the CID of a command in flight, on purpose
  std::array<uint8_t, 64> sqe{};  // admin entries, as built by the caller
  bool any_status = false;
  uint64_t submit_cycle = 0;
  bool fetched = false;
  int tag = -1;
  std::vector<uint64_t> pages;  // host pages to free
  std::vector<std::pair<uint64_t, uint64_t>> owned;  // host ranges the command may write
  std::vector<std::pair<uint64_t, uint32_t>> list_needed;  // PRP list entries of the whole walk, faults and entry offsets ignored
  unsigned writes_open = 0;
  uint64_t last_b = 0;
  std::set<uint16_t> chunks_seen;
  bool fault_seen = false;
  std::function<void(const Completion&)> done;
};

struct DriverStats {
  uint64_t submitted = 0;
  uint64_t completed = 0;
  uint64_t errors_expected = 0;
  uint64_t cq_entries = 0;
  // Completion order against the command's own host reads
  uint64_t reads_tied = 0;
  uint64_t reads_untied = 0;
  uint64_t order_checks = 0;
  uint64_t order_failures = 0;
};

class Driver {
 public:
  Driver(Rng& rng, HostMemory& host, Backend& backend, BarMaster& bar, Model& model)
      : rng_(rng), host_(host), backend_(backend), bar_(bar), model_(model) {}

  uint32_t cq_doorbell_delay = 0;    // cycles between consuming entries and the head doorbell
  unsigned cq_doorbell_batch = 1;    // consume this many entries before ringing
  bool check_data = true;
  // Keep every head doorbell back until release_cq_doorbells
  bool hold_cq_doorbells = false;
  // Keep the head doorbells of these CQs back; they ring in order once the CQ leaves the set
  std::set<uint16_t> held_cqs;
  DriverStats stats;

  // Called by the bench every cycle after the models sample
  void step(uint64_t cycle);

  // Queues
  QueueState& queue(uint16_t id) { return queues_[id]; }
  const std::map<uint16_t, QueueState>& queues() const { return queues_; }
  const QueueState* find_queue(uint16_t id) const {
    auto it = queues_.find(id);
    return it == queues_.end() ? nullptr : &it->second;
  }
  void define_queue(uint16_t id, uint16_t sq_size, uint16_t cq_size, uint16_t cqid, uint16_t vector);
  uint64_t alloc_queue_memory(uint32_t bytes);

  // Host pages, physically scattered
  uint64_t alloc_page();
  void free_page(uint64_t page) { free_pages_.push_back(page); }
  std::vector<uint64_t> alloc_contiguous(unsigned pages);

  // Build a data pointer for a stream of the given length; fills command.psdt, dptr1, dptr2
  void build_pointer(Pending& p, uint64_t length, PtrMode mode, bool is_read);
  // Fill the host stream of a Write (PI included where the host carries it)
  void fill_write_stream(Pending& p, bool bad_guard_block = false, uint32_t bad_block = 0);

  // Submit; predicts the outcome with the model. Returns false when the SQ is full.
  bool submit(uint16_t sqid, Pending p, bool ring = true);
  bool sq_full(uint16_t sqid) const;
  unsigned sq_free(uint16_t sqid) const;
  void ring_sq(uint16_t sqid);
  // Ring one head doorbell per CQ with the entries consumed so far, and stop holding them
  void release_cq_doorbells();
  size_t outstanding() const {
    size_t n = pending_.size();
    for (const auto& entry : conflicts_) n += entry.second.size();
    return n;
  }
  size_t outstanding(uint16_t sqid) const;
  size_t fetched_outstanding() const;
  size_t fetched_outstanding(uint16_t sqid) const;
  // I/O commands that have named their tag in a media request
  size_t tagged_outstanding() const;
  bool lba_free(uint8_t ns, uint64_t lba, uint32_t blocks) const;

  // Observer hooks wired by the bench
  void host_read(uint64_t cycle, uint8_t id, uint64_t address, unsigned beats, bool error);
  void host_aw(uint64_t cycle, const WriteBurst& burst);
  void host_write(uint64_t cycle, const WriteBurst& burst);
  void host_b(uint64_t cycle, const WriteBurst& burst);
  void bar_w(uint64_t cycle, uint16_t address, uint32_t value);
  // Every host read burst, tied to its command where its address names one
  void read_issued(uint64_t cycle, uint8_t id, uint64_t address, unsigned beats);
  void read_finished(uint64_t cycle, uint8_t id);
  void forget_reads();
  // Open reads of a command, by its uid
  size_t reads_open(uint64_t uid) const {
    auto it = open_reads_.find(uid);
    return it == open_reads_.end() ? 0 : it->second.size();
  }
  void media_request(uint64_t cycle, const MediaRequest& request);
  void media_status(uint64_t cycle, const MediaRequest& request, uint8_t code);
  void media_slot_read(uint64_t cycle, const MediaRequest& request, const std::vector<uint8_t>& data);

  // After a controller clear: drop every command and the I/O queues
  void discard_all(bool keep_admin_config);
  // Add a status that a command may complete with, for an abort or an SQ deletion aimed at it
  bool allow_status(uint16_t sqid, uint16_t cid, const Status& status);
  // After an SQ is deleted: drop its entries that were never fetched, and return how many
  size_t drop_unfetched(uint16_t sqid);
  // Drop every command of an SQ, fetched or not, for a test that takes the SQ away behind firmware's rule.
  // A later completion of one of them is then reported as unknown, and a data write into its pages as unowned.
  size_t drop_sq(uint16_t sqid);
  // Give a deleted SQ a new ring before it is created again; its CQ is left as it is
  void renew_sq(uint16_t sqid);
  // End-of-test checks: nothing outstanding that was fetched
  void final_check(uint64_t cycle, bool expect_idle);

  // Entries posted per vector, with the AW and B cycles (for the MSI-X checks)
  struct IrqEntry {
    uint64_t aw_cycle;
    uint64_t b_cycle;
  };
  std::function<void(uint16_t cqid, const IrqEntry&)> on_entry_visible;
  std::function<void(uint64_t cycle, const Completion&)> on_completion;

 private:
  struct Key {
    uint16_t sqid;
    uint16_t cid;
    bool operator<(const Key& o) const { return sqid != o.sqid ? sqid < o.sqid : cid < o.cid; }
  };
  Pending* owner_of(uint64_t address, uint64_t length, Key* key);
  uint64_t read_owner(uint8_t id, uint64_t address, unsigned beats);
  struct OpenRead {
    uint8_t id;
    uint64_t address;
    uint64_t ar_cycle;
    uint64_t end_cycle;  // 0 while open
  };
  std::map<uint64_t, std::vector<OpenRead>> open_reads_;  // by uid
  std::map<uint8_t, std::deque<std::pair<uint64_t, OpenRead>>> reads_by_id_;  // uid (0 for none), in AR order
  std::map<uint64_t, OpenRead> ended_now_;  // uid to its read that ended in the cycle of ended_cycle_
  uint64_t ended_cycle_ = 0;
  // Reads open at each completion AW, by (AW cycle, AWID), then uid
  std::map<std::pair<uint64_t, uint8_t>, std::map<uint64_t, OpenRead>> open_at_aw_;
  uint64_t next_uid_ = 1;
  void consume(uint64_t cycle, QueueState& q);
  void check_completion(uint64_t cycle, const Completion& c, Pending& p);

  Rng& rng_;
  HostMemory& host_;
  Backend& backend_;
  BarMaster& bar_;
  Model& model_;
  std::map<uint16_t, QueueState> queues_;
  std::map<Key, Pending> pending_;
  std::map<Key, std::deque<Pending>> conflicts_;
  std::map<uint16_t, Key> tags_;
  // A Flush request names no LBA, so with several Flushes of one namespace in flight it cannot be tied to one
  // command. Requests are pooled per namespace, and each successful Flush completion takes one whose status has
  // returned.
  struct FlushRequest {
    uint16_t tag;
    uint8_t ns;
    bool done;
    uint8_t code;
  };
  std::deque<FlushRequest> flushes_;
  void take_flush(uint64_t cycle, const Completion& c, Pending& p);
  std::map<std::pair<uint64_t, uint8_t>, Key> data_bursts_;  // (AW cycle, id) to command
  std::map<std::pair<uint64_t, uint8_t>, std::pair<uint16_t, unsigned>> cq_bursts_;  // CQ and entries
  std::vector<uint64_t> free_pages_;
  uint64_t next_page_ = 0x0000000180000000ull;
  uint64_t next_queue_memory_ = 0x0000000010000000ull;
  uint16_t next_cid_ = 1;
  std::deque<std::pair<uint64_t, std::pair<uint16_t, uint16_t>>> cq_doorbells_;  // due cycle, cq, head
  std::map<uint16_t, unsigned> unrung_;
  std::map<uint16_t, uint64_t> last_consume_;
  uint64_t now_ = 0;

 public:
  uint16_t next_cid() {
    next_cid_ = uint16_t(next_cid_ + 1);
    if (next_cid_ == 0xFFFF) next_cid_ = 1;
    return next_cid_;
  }
};

}  // namespace kh
