// Shared steps of the kh_nvme tests
#pragma once

#include <array>
#include <functional>
#include <vector>

#include "bench.h"

namespace kh {

constexpr uint32_t CcEnable = 1;
constexpr uint32_t CcQueueSizes = (6u << 16) | (4u << 20);
constexpr uint32_t CcWrr = 1u << 11;
constexpr uint32_t CapMqesCqr = 0x0001FFFF;  // MQES FFFFh, CQR
constexpr uint32_t MsixAddressBase = 0xFEE00000;
constexpr uint32_t MsixDataBase = 0x4000;
constexpr unsigned CyclesPerMicrosecond = 480;

struct QueueSpec {
  uint16_t id;
  uint16_t sq_size;
  uint16_t cq_size;
  uint16_t vector;
  uint8_t priority;
};

struct Setup {
  uint16_t admin_size = 32;
  std::vector<QueueSpec> queues{{1, 64, 64, 1, 2}};
  bool wrr = false;
  std::array<NsFormat, 8> ns{};
  Setup() {
    ns[0] = {true, 512, 0, 0, 1u << 22};
    ns[1] = {true, 4096, 0, 0, 1u << 19};
  }
};

// Traffic of random commands
struct Traffic {
  std::vector<uint16_t> queues{1};
  unsigned depth = 8;
  uint64_t commands = 100;
  unsigned read = 50, write = 50, flush = 0, zeroes = 0, dsm = 0;
  uint32_t min_blocks = 1;
  uint32_t max_blocks = 16;
  uint32_t nsid = 1;
  bool sequential = false;
  uint64_t lba_base = 0;
  uint64_t lba_span = 1u << 16;
  std::vector<PtrMode> modes{PtrMode::Prp, PtrMode::PrpOffset, PtrMode::PrpChain};
  uint8_t prinfo = 0;
  uint64_t limit = 3000000;
  bool stop_on_full = false;
};

// Blocking accesses
uint32_t bar_read(Bench& b, uint16_t address);
void bar_write(Bench& b, uint16_t address, uint32_t value);
void bar_write64(Bench& b, uint16_t address, uint64_t value);
// APB access, returning the data and the error flag
uint32_t apb_access(Bench& b, bool write, uint16_t address, uint32_t value, uint8_t strobe, bool* error);
uint32_t apb_read(Bench& b, uint16_t address, bool* error = nullptr);
void apb_write(Bench& b, uint16_t address, uint32_t value, bool* error = nullptr);

// Admin command through SQ 0; returns the completion
bool admin(Bench& b, uint8_t opcode, uint32_t nsid, uint32_t cdw10, uint32_t cdw11, uint64_t prp1, Status expected,
           Completion* out = nullptr, uint64_t limit = 400000);
void program_vector(Bench& b, uint16_t vector, bool coalesce);
bool create_queue(Bench& b, const QueueSpec& q);
// An SQ bound to a CQ that another SQ created
bool create_sq_on(Bench& b, uint16_t sqid, uint16_t size, uint16_t cqid);
// Reset, first access, namespaces, MSI-X table, admin queue, enable, I/O queues
bool bring_up(Bench& b, const Setup& s);

bool make_command(Bench& b, const Traffic& t, uint64_t& next_lba, Pending& p);
bool run_traffic(Bench& b, const Traffic& t);
void finish(Bench& b, bool idle = true);
// Clean traffic after the faults of a test, then the final checks, so that a lost tag, slot or walker shows. The
// count, depth and largest size replace those of the given mix.
void clean_traffic(Bench& b, const std::string& what, uint64_t commands, unsigned depth, uint32_t max_blocks,
                   Traffic traffic = Traffic());
// 1 us host latency, light backpressure, back end at 1 to 4 us
void set_perf_host(Bench& b);

// Keeps every queue of a traffic mix at its depth while a test waits for something else
class Pump {
 public:
  Pump(Bench& bench, const Traffic& traffic) : b_(bench), t_(traffic), next_lba_(traffic.lba_base) {}
  // Submit up to the depth of each queue that is not paused, then run one cycle
  void step();
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void run(uint64_t cycles);
  void pause(uint16_t queue, bool paused);
  uint64_t submitted() const { return submitted_; }
  Traffic& traffic() { return t_; }

 private:
  Bench& b_;
  Traffic t_;
  uint64_t next_lba_;
  uint64_t submitted_ = 0;
  std::vector<uint16_t> paused_;
};

// Counts SQ fetch reads. No port shows the tag pool, so a test that needs it full fetches more than 504 I/O
// entries while none completes: fetched entries then wait for tags, and the hand-off waits only when none is free.
class FetchWatch {
 public:
  explicit FetchWatch(Bench& bench);
  ~FetchWatch();
  uint64_t fetches() const { return fetches_; }
  uint64_t entries() const { return entries_; }
  uint64_t last() const { return last_; }
  uint64_t of(uint16_t sqid) const;
  bool quiet(uint64_t cycles) const;

 private:
  Bench& b_;
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned, bool)> observer_;
  uint64_t fetches_ = 0;
  uint64_t entries_ = 0;
  uint64_t last_ = 0;
  std::vector<uint64_t> per_queue_ = std::vector<uint64_t>(129, 0);
};

// Print what the fetch, media and completion units hold, for a test that fills the block
void print_fill(Bench& b, const std::vector<uint16_t>& queues);

// Tests in other files
void test_disable_full(Bench& b);
void test_disable_parked_flush(Bench& b);
void test_disable_parked_flush_reads(Bench& b);
void test_flr_parked_flush(Bench& b);
void test_flr_parked_flush_reads(Bench& b);
void test_disable_reads_inflight(Bench& b);
void test_flr_reads_inflight(Bench& b);
void test_disable_reads_cap(Bench& b);
void test_flr_reads_cap(Bench& b);
void test_shutdown(Bench& b);
void test_stale_epoch(Bench& b);
void test_quiesce_fw(Bench& b);
void test_dft_test_en(Bench& b);
void test_sq_fetch_error(Bench& b);
void test_buf_slverr(Bench& b);
void test_delete_sq_parked(Bench& b);
void test_mixed_full(Bench& b);
void test_arb_wrr(Bench& b);
void test_cmd_rate(Bench& b);
void test_tag_fill_mixed(Bench& b);
void test_reset_storm(Bench& b);
void test_reset_reads(Bench& b);
void test_abort_storm(Bench& b);
void test_disable_ready_reads(Bench& b);
void test_fetch_slots(Bench& b);
void test_arb_rr(Bench& b);
void test_prp_offset_error(Bench& b);
void test_sgl_list_error(Bench& b);
void test_pi_errors(Bench& b);
void test_build_options(Bench& b);
void test_admin_xfer_error(Bench& b);
void test_admin_xfer_slot(Bench& b);
void test_admin_xfer_slot_load(Bench& b);
void test_bar_interleave(Bench& b);
void test_bar_doorbell_busy(Bench& b);
void test_msix_table_disable(Bench& b);
void test_msix_table_flr(Bench& b);
void test_cq_trickle(Bench& b);
void test_cq_full_idle(Bench& b);
void test_sq_refill(Bench& b);
void test_ram_first_use(Bench& b);
void test_pi_chunk_end(Bench& b);
void test_doorbell_collide(Bench& b);
void test_abort_reuse(Bench& b);
void test_small_mixed(Bench& b);
void test_pointer_view(Bench& b);
void test_tag_reuse(Bench& b);
void test_clear_traffic(Bench& b);
void test_cq_full_sleep(Bench& b);
void test_abort_tag_return(Bench& b);
void test_sq_recreate_fetch(Bench& b);

// Admin entries of the admin-tag tests
Pending get_features_entry(Bench& b);
unsigned mailbox_count(Bench& b);
void test_comb_paths(Bench& b);
void test_cpl_after_reads(Bench& b);
void test_quiesce_random(Bench& b);
void test_quiesce_wake(Bench& b);
void test_admin_pass(Bench& b);
void test_admin_burst(Bench& b);
void test_admin_wait_idle(Bench& b);

}  // namespace kh
