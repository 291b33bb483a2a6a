// Serial stand-in for kh_nvme, used to check the harness
#pragma once

#include <deque>
#include <functional>
#include <map>

#include "bench.h"

namespace kh {

// One command at a time, one bus operation at a time, every rule of the specification kept
class FakeNvme : public DutPort {
 public:
  FakeNvme() = default;

  void add_queue(uint16_t id, uint64_t sq_base, uint16_t sq_size, uint64_t cq_base, uint16_t cq_size,
                 uint16_t vector);
  void set_vector(uint16_t vector, uint64_t address, uint32_t data) { vectors_[vector] = {address, data}; }

  const HostView* host = nullptr;
  const Model* model = nullptr;
  bool corrupt_read = false;  // flip one byte of every Read, which the harness must report
  std::vector<uint8_t>* identify_data = nullptr;  // where the firmware responder keeps Identify data

  void low(Pins& pins) override;
  void high() override;

 private:
  struct Sq {
    uint64_t base;
    uint16_t size;
    uint16_t head = 0;
    uint16_t tail = 0;
    uint16_t cqid = 0;
  };
  struct Cq {
    uint64_t base;
    uint16_t size;
    uint16_t tail = 0;
    uint16_t head = 0;
    bool phase = true;
    uint16_t vector;
  };
  struct HostOp {
    bool write;
    uint8_t id;
    uint64_t address;
    unsigned beats;
    std::vector<uint8_t> data;  // write: bytes from the aligned start
    std::vector<bool> mask;
    std::function<void(const std::vector<uint8_t>&)> done;
    unsigned sent = 0;
    unsigned got = 0;
    bool address_done = false;
  };

  void next_command();
  void run(uint16_t sqid, uint16_t slot, const Command& c);
  void read_stream(const std::vector<Segment>& segments, std::function<void(std::vector<uint8_t>)> done);
  void write_stream(const std::vector<Segment>& segments, uint64_t from, const std::vector<uint8_t>& bytes,
                    std::function<void()> done);
  void media(const MediaRequest& r, std::function<void(uint8_t)> done);
  void complete(uint16_t sqid, uint16_t cid, Status status, bool dnr);
  void host_read(uint8_t id, uint64_t address, unsigned bytes, std::function<void(const std::vector<uint8_t>&)> done);
  void admin(const Command& c, const uint8_t* raw);
  uint32_t bar_value(uint16_t address) const;
  void bar_store(uint16_t address, uint32_t value);

  Pins* pins_ = nullptr;
  std::map<uint16_t, Sq> sqs_;
  std::map<uint16_t, Cq> cqs_;
  std::map<uint16_t, std::pair<uint64_t, uint32_t>> vectors_;
  std::deque<HostOp> host_ops_;
  std::deque<std::pair<MediaRequest, std::function<void(uint8_t)>>> media_ops_;
  std::map<uint16_t, std::function<void(uint8_t)>> media_wait_;
  unsigned media_beat_ = 0;
  std::deque<std::pair<uint64_t, uint32_t>> msix_;
  std::vector<uint8_t> buffer_ = std::vector<uint8_t>(0x82000, 0);
  bool busy_ = false;
  uint32_t completion_dw0_ = 0;
  std::function<void()> pending_completion_;
  uint16_t next_tag_ = 10;
  uint8_t next_slot_ = 0;
  std::deque<std::pair<uint16_t, uint16_t>> doorbells_;  // BAR writes to apply

  // Buffer slave
  struct BufBurst {
    uint8_t id;
    uint32_t address;
    unsigned beats;
    unsigned done;
  };
  std::deque<BufBurst> buf_reads_, buf_writes_;
  std::deque<uint8_t> buf_b_;
  bool bar_b_ = false;
  uint8_t bar_bid_ = 0;
  bool bar_aw_ = false;
  uint16_t bar_address_ = 0;
  bool bar_r_ = false;
  uint8_t bar_rid_ = 0;
  uint64_t bar_rdata_ = 0;
  std::map<uint16_t, uint32_t> regs_;
};

}  // namespace kh
