// Flash back-end model on the media streams and the buffer slave
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "bench_core.h"
#include "kh_tlm.h"

namespace kh {

struct BackendConfig {
  uint32_t latency_min = 480;
  uint32_t latency_max = 1920;
  double req_ready = 1.0;
  double sts_valid = 1.0;   // chance that a waiting status is offered this cycle
  double r_ready = 1.0;
  double b_ready = 1.0;
  unsigned burst_beats = 16;  // beats per buffer burst, up to 128
  double error_chance = 0.0;  // per request, code error_code_random
  uint8_t error_code_random = 0x02;
  unsigned max_read_chunks_per_tag = 8;
};

struct MediaError {
  uint8_t opcode;  // FFh for any
  uint8_t ns;
  uint64_t lba_first;
  uint64_t lba_last;
  uint8_t code;
};

// An access of the buffer slave made on its own, outside any media request
struct BufferProbe {
  bool write = false;
  uint32_t address = 0;
  unsigned beats = 1;
  uint32_t strobe = 0xFFFFFFFFu;
  Beat data{};  // written on every beat
  bool expect_error = true;
  std::function<void(uint64_t cycle, bool error, const std::vector<Beat>& data)> done;
};

class Backend : public MediaView {
 public:
  Backend(Rng& rng, const CtrlConfig& ctrl) : rng_(rng), ctrl_(ctrl) {}

  BackendConfig config;
  std::vector<MediaError> errors;
  // Latency of one request in cycles, in place of the configured range when set
  std::function<uint32_t(const MediaRequest&)> latency;
  // Read slots that get one partial-strobe beat after their data and before their status
  unsigned partial_strobe_probes = 0;
  uint64_t probes_answered = 0;

  void probe(const BufferProbe& p);

  // Observers
  std::function<void(uint64_t, const MediaRequest&)> on_request;
  std::function<void(uint64_t, const MediaRequest&, uint8_t)> on_status;
  std::function<void(uint64_t, const MediaRequest&, const std::vector<uint8_t>&)> on_slot_read;  // Write or DSM data

  // MediaView
  std::vector<uint8_t> block(uint8_t ns, uint64_t lba) const override;
  uint8_t error_code(uint8_t opcode, uint8_t ns, uint64_t lba, uint32_t blocks) const override;
  void store(uint8_t ns, uint64_t lba, const std::vector<uint8_t>& data) { media_[{ns, lba}] = data; }
  bool written(uint8_t ns, uint64_t lba) const { return media_.count({ns, lba}) != 0; }

  void drive(MediaPins& media, BufPins& buf);
  void sample(uint64_t cycle, const MediaPins& media, const BufPins& buf);
  void reset();
  bool idle() const { return jobs_.empty() && !have_first_ && probes_.empty(); }
  size_t in_flight() const { return jobs_.size(); }
  const std::map<uint8_t, uint16_t>& slots_in_flight() const { return slot_owner_; }

  uint64_t requests = 0;
  uint64_t statuses = 0;
  uint64_t buffer_beats = 0;
  uint64_t max_in_flight = 0;

 private:
  enum class Phase { Wait, Data, Done };
  struct Job {
    MediaRequest request;
    Phase phase = Phase::Wait;
    uint64_t due = 0;
    uint8_t code = 0;
    uint32_t data_bytes = 0;
    uint32_t meta_bytes = 0;
    std::vector<uint8_t> data;  // data bytes, then metadata bytes
    unsigned bursts_left = 0;
    unsigned issued = 0;
    unsigned total_bursts = 0;
    unsigned held = 0;  // probes that must be answered before the status
  };
  struct Burst {
    uint64_t job;
    uint32_t address;
    unsigned beats;
    unsigned done;
    uint32_t offset;  // into Job::data
    uint32_t useful;  // bytes of Job::data this burst carries
    int64_t probe = -1;
  };
  struct OpenProbe {
    BufferProbe request;
    int64_t held_job = -1;
    bool error = false;
    std::vector<Beat> data;
  };
  void answer_probe(uint64_t cycle, int64_t index);

  const NsFormat& ns_format(uint8_t ns) const { return ctrl_.ns[ns & 7]; }
  void plan(Job& job);
  std::vector<uint8_t> default_block(uint8_t ns, uint64_t lba) const;

  Rng& rng_;
  const CtrlConfig& ctrl_;
  std::map<std::pair<uint8_t, uint64_t>, std::vector<uint8_t>> media_;
  std::map<uint64_t, Job> jobs_;
  uint64_t next_job_ = 0;
  std::map<uint8_t, uint16_t> slot_owner_;
  std::map<uint16_t, unsigned> read_chunks_;
  std::map<int64_t, OpenProbe> probes_;
  int64_t next_probe_ = 0;

  // Request assembly
  bool have_first_ = false;
  Half first_{};
  bool req_ready_ = false;

  // Buffer channels
  std::deque<Burst> ar_queue_, aw_queue_;
  std::map<uint8_t, std::deque<Burst>> r_wait_;  // by ARID
  std::deque<Burst> w_queue_;
  std::map<uint8_t, std::deque<Burst>> b_wait_;
  uint8_t ar_id_ = 0;
  uint8_t aw_id_ = 0;
  bool ar_valid_ = false, aw_valid_ = false, w_valid_ = false, sts_valid_ = false;
  Burst ar_burst_{}, aw_burst_{};
  unsigned w_beat_ = 0;
  uint64_t sts_job_ = 0;
  uint64_t now_ = 0;

  struct StsPayload {
    Half data;
    bool operator==(const StsPayload& o) const { return data == o.data; }
  };
  struct ReqPayload {
    Half data;
    bool last;
    bool operator==(const ReqPayload& o) const { return data == o.data && last == o.last; }
  };
  HoldCheck<ReqPayload> req_hold_{"media request"};
};

}  // namespace kh
