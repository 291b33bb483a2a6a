// BAR0 ordering, burst turns and MSI-X table clears

#include <algorithm>
#include <map>
#include <memory>

#include "bar_order.h"
#include "top_common.h"

namespace kh {
namespace {

constexpr unsigned ScratchFirst = 8;  // MSI-X vectors that no queue uses
constexpr unsigned ScratchCount = 8;
constexpr uint32_t CstsReady = 1;

enum Field : unsigned { AddressLow = 0, AddressHigh = 1, MessageData = 2, VectorControl = 3 };

uint16_t table_dword(unsigned vector, unsigned field) { return uint16_t(RegMsixTable + 16 * vector + 4 * field); }
bool in_table(uint16_t address) { return address >= RegMsixTable && address < RegMsixTable + 16 * 129; }
unsigned field_of(uint16_t address) { return (address >> 2) & 3; }

// How the random bursts and the model treat a dword
enum class Policy {
  Scratch,   // written by the bursts
  ReadOnly,  // written by the bursts, which the register ignores
  Held,      // read by the bursts, written only by the test's own set-up
  Zero,      // read by the bursts and always zero (doorbells)
};

struct Turns {
  unsigned reads = 0;
  unsigned writes = 0;
  unsigned worst_read = 0;   // write bursts served while one read waited
  unsigned worst_write = 0;  // read bursts served while one write waited
  std::string read_case;
  std::string write_case;
};

// Count, from the port, how many bursts of the other kind each burst waited for. A read waits from its AR
// handshake, or from the last R beat of the read before it, to its first R valid; a write burst counts when it
// has a beat in that time and is complete before the read's data. A write waits from its AW handshake, or from
// the last W beat of the write before it, to its first W beat; a read counts when it has an R beat in that time,
// not counting the cycle after the handshake, because R data leaves a cycle after the slave reads it. The write
// side needs R ready held high, because R beats of reads served earlier would otherwise fall into it.
constexpr uint64_t RLag = 1;

Turns count_turns(const std::vector<BarOp>& ops) {
  std::vector<const BarOp*> reads, writes;
  for (const BarOp& op : ops) {
    if (op.write && !op.beat_cycles.empty()) writes.push_back(&op);
    if (!op.write && !op.valid_cycles.empty()) reads.push_back(&op);
  }
  std::sort(reads.begin(), reads.end(),
            [](const BarOp* a, const BarOp* b) { return a->valid_cycles.front() < b->valid_cycles.front(); });
  std::sort(writes.begin(), writes.end(),
            [](const BarOp* a, const BarOp* b) { return a->beat_cycles.front() < b->beat_cycles.front(); });
  Turns t;
  t.reads = unsigned(reads.size());
  t.writes = unsigned(writes.size());

  uint64_t previous = 0;
  for (const BarOp* r : reads) {
    const uint64_t from = std::max(r->addr_cycle, previous);
    const uint64_t to = r->valid_cycles.front();
    unsigned served = 0;
    std::string which;
    for (const BarOp* w : writes) {
      if (w->beat_cycles.back() >= to) continue;
      const bool inside = std::any_of(w->beat_cycles.begin(), w->beat_cycles.end(),
                                      [&](uint64_t c) { return c > from && c < to; });
      if (!inside) continue;
      ++served;
      which += format(" %04x(W %llu to %llu)", w->address, (unsigned long long)w->beat_cycles.front(),
                      (unsigned long long)w->beat_cycles.back());
    }
    if (served > t.worst_read) {
      t.worst_read = served;
      t.read_case = format("read of %04x, AR at %llu, waiting from %llu, data at %llu, behind%s", r->address,
                           (unsigned long long)r->addr_cycle, (unsigned long long)from, (unsigned long long)to,
                           which.c_str());
    }
    previous = r->beat_cycles.back();
  }

  previous = 0;
  for (const BarOp* w : writes) {
    const uint64_t from = std::max(w->addr_cycle, previous);
    const uint64_t to = w->beat_cycles.front();
    unsigned served = 0;
    std::string which;
    for (const BarOp* r : reads) {
      const bool inside = std::any_of(r->beat_cycles.begin(), r->beat_cycles.end(),
                                      [&](uint64_t c) { return c > from + RLag && c < to; });
      if (!inside) continue;
      ++served;
      which += format(" %04x(R %llu to %llu)", r->address, (unsigned long long)r->beat_cycles.front(),
                      (unsigned long long)r->beat_cycles.back());
    }
    if (served > t.worst_write) {
      t.worst_write = served;
      t.write_case = format("write of %04x, AW at %llu, waiting from %llu, first W at %llu, behind%s", w->address,
                            (unsigned long long)w->addr_cycle, (unsigned long long)from, (unsigned long long)to,
                            which.c_str());
    }
    previous = w->beat_cycles.back();
  }
  return t;
}

// Random bursts on lanes 1 and up of the BAR0 master, over a set of tracked dwords, with every ended burst fed to
// the ordering model. Lane 0 keeps the driver's doorbells and the blocking accesses of the test.
class BarChurn {
 public:
  BarChurn(Bench& bench, unsigned lanes) : b_(bench), lanes_(lanes) {
    b_.bar.set_lanes(lanes);
    b_.bar.on_complete = [this](const BarOp& op, const std::vector<uint64_t>& data) { record(op, data); };
    b_.on_step = [this] { feed(); };
  }
  ~BarChurn() {
    b_.on_step = nullptr;
    b_.bar.on_complete = nullptr;
    if (b_.bar.idle()) b_.bar.set_lanes(1);
  }

  double read_share = 0.5;
  unsigned max_beats = 8;
  // Long reads, for the doorbell test: this share of reads is 16 beats over a whole range
  double long_reads = 0.0;

  void add(uint16_t address, Policy policy, uint32_t value, uint32_t cleared = 0) {
    policy_[address] = policy;
    known_[address] = value;
    cleared_[address] = (policy == Policy::ReadOnly || policy == Policy::Zero) ? value : cleared;
  }
  // A range of qwords that bursts may cover; every dword in it must have been added
  void add_range(uint16_t first, unsigned qwords) { ranges_.push_back({first, qwords}); }

  // Controller registers 0000h to 007Fh with their values while enabled
  void add_registers(const Setup& s) {
    const QueueState& admin_queue = b_.driver.queue(0);
    for (uint16_t a = 0; a < 0x80; a = uint16_t(a + 4)) add(a, Policy::ReadOnly, 0);
    add(0x0000, Policy::ReadOnly, 0x1403FFFF);
    add(0x0004, Policy::ReadOnly, 0x00000020);
    add(RegVs, Policy::ReadOnly, 0x00010400);
    add(RegCc, Policy::Held, CcEnable | CcQueueSizes | (s.wrr ? CcWrr : 0));
    add(RegCsts, Policy::Held, CstsReady);
    add_admin_registers(s, admin_queue);
    add_range(0x0000, 16);
  }
  void add_admin_registers(const Setup& s, const QueueState& admin_queue) {
    add(RegAqa, Policy::Held, (uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u));
    add(RegAsq, Policy::Held, uint32_t(admin_queue.sq_base));
    add(RegAsq + 4, Policy::Held, uint32_t(admin_queue.sq_base >> 32));
    add(RegAcq, Policy::Held, uint32_t(admin_queue.cq_base));
    add(RegAcq + 4, Policy::Held, uint32_t(admin_queue.cq_base >> 32));
  }
  // SQ tail and CQ head doorbells of queues 0 to 15, which read as zero
  void add_doorbells() {
    for (uint16_t a = 0x1000; a < 0x1080; a = uint16_t(a + 4)) add(a, Policy::Zero, 0);
    add_range(0x1000, 16);
  }
  // MSI-X entries; a vector a queue uses keeps its control dword, which the bursts only read
  void add_vector(unsigned vector, bool scratch_control, uint64_t address, uint32_t data, uint32_t control) {
    add(table_dword(vector, AddressLow), Policy::Scratch, uint32_t(address), 0);
    add(table_dword(vector, AddressHigh), Policy::Scratch, uint32_t(address >> 32), 0);
    add(table_dword(vector, MessageData), Policy::Scratch, data, 0);
    add(table_dword(vector, VectorControl), scratch_control ? Policy::Scratch : Policy::Held, control, 1);
  }

  // Give every scratch dword a first value with the serial lane, then start the model
  bool start() {
    for (auto& entry : policy_) {
      if (entry.second != Policy::Scratch) continue;
      const uint32_t value = next_value(entry.first);
      bar_write(b_, entry.first, value);
      known_[entry.first] = value;
    }
    if (!b_.run_until([&] { return b_.bar.idle(); }, 20000, "BAR0 set-up writes")) return false;
    new_model();
    recording_ = true;
    return true;
  }

  // Keep every lane busy with one burst after another, this many bursts per lane
  void run_bursts(unsigned per_lane) {
    for (unsigned lane = 1; lane < lanes_; ++lane) remaining_[lane] = per_lane;
  }
  void stop() { remaining_.clear(); }
  bool busy() const {
    for (const auto& entry : remaining_) {
      if (entry.second) return true;
    }
    for (unsigned lane = 1; lane < lanes_; ++lane) {
      if (b_.bar.lane_open(lane)) return true;
    }
    return false;
  }

  // Read every tracked dword once more, after every write has its B
  bool read_back() {
    if (!b_.run_until([&] { return !busy() && b_.bar.idle(); }, 40000, "BAR0 lanes idle before the read-back"))
      return false;
    unsigned lane = 1;
    for (const auto& range : ranges_) {
      for (unsigned q = 0; q < range.second; ++q) {
        BarOp op;
        op.write = false;
        op.address = uint16_t(range.first + 8 * q);
        op.size = 3;
        op.beats = 1;
        op.done = [this, address = op.address](uint64_t, const std::vector<uint64_t>& data) {
          if (data.empty()) return;
          read_back_[address] = uint32_t(data[0]);
          read_back_[uint16_t(address + 4)] = uint32_t(data[0] >> 32);
        };
        b_.bar.push_lane(lane, op);
        lane = lane + 1 < lanes_ ? lane + 1 : 1;
      }
    }
    return b_.run_until([&] { return b_.bar.idle(); }, 40000, "BAR0 read-back");
  }

  // Check the recorded bursts against the model. The next model starts from the values the model found, or from
  // the values read back when no order explains the reads, so that later rounds still run.
  bool check(const char* what, uint64_t* reads_checked = nullptr) {
    std::string report;
    const bool ok = model_->check(&report);
    std::printf("[%10llu] MEASURE BAR0 order, %s: %zu R beats against %zu W beats, %s", (unsigned long long)b_.cycle,
                what, model_->reads(), model_->writes(), ok ? "every read explained" : "a read unexplained");
    if (model_->clear_candidates() > 1 || model_->clear_position() >= 0)
      std::printf(", FLR clear placed after W beat %ld of %u positions tried", model_->clear_position(),
                  model_->clear_candidates());
    std::printf("\n");
    if (reads_checked) *reads_checked += model_->reads();
    if (model_->reads() == 0) Checker::get().fail(b_.cycle, format("BAR0 order, %s: no read recorded", what));
    if (ok) {
      for (const auto& entry : model_->final_values()) known_[entry.first] = entry.second;
    } else {
      Checker::get().fail(b_.cycle, format("BAR0 order, %s: %s", what, report.c_str()));
      for (auto& entry : known_) {
        auto it = read_back_.find(entry.first);
        if (it != read_back_.end() && policy_[entry.first] != Policy::ReadOnly && policy_[entry.first] != Policy::Zero)
          entry.second = it->second;
      }
    }
    read_back_.clear();
    new_model();
    return ok;
  }
  void flr_clear(uint64_t ack_cycle, uint64_t done_cycle) { model_->flr_clear(ack_cycle, done_cycle); }

  uint32_t known(uint16_t address) const { return known_.at(address); }
  // Bursts that ended since the last call
  std::vector<BarOp> take_ops() {
    std::vector<BarOp> out;
    out.swap(ops_);
    return out;
  }

 private:
  void new_model() {
    model_.reset(new BarOrder);
    for (const auto& entry : policy_) {
      const uint16_t address = entry.first;
      if (entry.second == Policy::ReadOnly || entry.second == Policy::Zero) {
        model_->track_constant(address, known_[address]);
      } else {
        model_->track(address, known_[address]);
        model_->set_cleared(address, cleared_[address]);
      }
    }
  }

  uint32_t next_value(uint16_t address) {
    ++counter_;
    if (!in_table(address)) return 0xA0000000u | (counter_ & 0x0FFFFFFF);
    switch (field_of(address)) {
      case AddressLow:
        return 0xF0000000u | ((counter_ << 2) & 0x0FFFFFFC);
      case AddressHigh:
        return counter_ & 0x0000FFFF;
      case MessageData:
        return 0xD0000000u | (counter_ & 0x0FFFFFFF);
      default:
        return counter_ & 1;
    }
  }

  bool writable(uint16_t address) const {
    auto it = policy_.find(address);
    return it != policy_.end() && (it->second == Policy::Scratch || it->second == Policy::ReadOnly);
  }

  // Strobe of one 32-bit half: nothing, some bytes, or all four
  uint8_t half_strobe() {
    const uint32_t pick = b_.rng.below(100);
    if (pick < 10) return 0;
    if (pick < 25) return uint8_t(b_.rng.range(1, 14));
    return 0xF;
  }

  BarOp make_op(bool write) {
    Rng& rng = b_.rng;
    // A write goes to a range with a dword it may write, so no doorbell is ever written
    std::vector<size_t> choices;
    for (size_t i = 0; i < ranges_.size(); ++i) {
      bool any = !write;
      for (unsigned d = 0; d < 2 * ranges_[i].second && !any; ++d) any = writable(uint16_t(ranges_[i].first + 4 * d));
      if (any) choices.push_back(i);
    }
    const auto& range = ranges_[choices[rng.below(uint32_t(choices.size()))]];
    BarOp op;
    op.write = write;
    const unsigned kind = rng.below(100);
    if (!write && rng.chance(long_reads)) {
      op.address = range.first;
      op.beats = std::min(16u, range.second);
    } else if (kind < 25) {
      // One dword with a 4-byte beat
      std::vector<uint16_t> dwords;
      for (unsigned i = 0; i < 2 * range.second; ++i) {
        const uint16_t a = uint16_t(range.first + 4 * i);
        if (!write || writable(a)) dwords.push_back(a);
      }
      op.address = dwords[rng.below(uint32_t(dwords.size()))];
      op.size = 2;
      op.beats = 1;
    } else if (kind < 65) {
      const unsigned start = rng.below(range.second);
      op.address = uint16_t(range.first + 8 * start);
      op.beats = rng.range(1, std::min(max_beats, range.second - start));
    } else if (kind < 85) {
      // A WRAP window of 2, 4 or 8 beats, aligned to its size and inside the range
      const unsigned beats = 2u << rng.below(3);
      const unsigned span = 8 * beats;
      std::vector<uint16_t> bases;
      for (unsigned a = (range.first + span - 1) / span * span; a + span <= range.first + 8u * range.second; a += span)
        bases.push_back(uint16_t(a));
      if (bases.empty()) {
        op.address = range.first;
        op.beats = 1;
      } else {
        op.wrap = true;
        op.beats = beats;
        op.address = uint16_t(bases[rng.below(uint32_t(bases.size()))] + 8 * rng.below(beats));
      }
    } else {
      op.fixed = true;
      op.address = uint16_t(range.first + 8 * rng.below(range.second));
      op.beats = rng.range(1, 4);
    }
    if (!write) return op;

    // Data and strobes per beat; a dword that the bursts may not write gets no strobe
    for (unsigned i = 0; i < op.beats; ++i) {
      const uint16_t beat = bar_beat_address(op, i);
      uint64_t data = 0;
      uint8_t strobe = 0;
      for (unsigned half = 0; half < 2; ++half) {
        const uint16_t dword = uint16_t((beat & ~7u) + 4 * half);
        if (op.size == 2 && dword != beat) continue;
        if (!writable(dword)) continue;
        data |= uint64_t(next_value(dword)) << (32 * half);
        strobe = uint8_t(strobe | (half_strobe() << (4 * half)));
      }
      op.data.push_back(data);
      op.strobe.push_back(strobe);
    }
    return op;
  }

  void feed() {
    for (auto& entry : remaining_) {
      if (!entry.second || b_.bar.lane_open(entry.first)) continue;
      b_.bar.push_lane(entry.first, make_op(!b_.rng.chance(read_share)));
      --entry.second;
    }
  }

  void record(const BarOp& op, const std::vector<uint64_t>& data) {
    if (!recording_) return;
    ops_.push_back(op);
    if (op.write) {
      for (unsigned i = 0; i < op.beat_cycles.size(); ++i)
        model_->write_beat(op.beat_cycles[i], op.serial, bar_beat_address(op, i), op.data[i], op.strobe[i]);
      model_->write_response(op.response_cycle, op.serial);
      return;
    }
    for (unsigned i = 0; i < data.size() && i < op.valid_cycles.size(); ++i) {
      const uint16_t address = bar_beat_address(op, i);
      const uint16_t base = uint16_t(address & ~7u);
      unsigned halves = op.size >= 3 ? 3u : ((address & 4) ? 2u : 1u);
      for (unsigned half = 0; half < 2; ++half) {
        if (!model_->tracked(uint16_t(base + 4 * half))) halves &= ~(1u << half);
      }
      if (halves) model_->read_beat(op.addr_cycle, op.valid_cycles[i], address, data[i], halves);
    }
  }

  Bench& b_;
  unsigned lanes_;
  std::map<uint16_t, Policy> policy_;
  std::map<uint16_t, uint32_t> known_;
  std::map<uint16_t, uint32_t> cleared_;
  std::map<uint16_t, uint32_t> read_back_;
  std::vector<std::pair<uint16_t, unsigned>> ranges_;
  std::map<unsigned, unsigned> remaining_;
  std::unique_ptr<BarOrder> model_;
  std::vector<BarOp> ops_;
  bool recording_ = false;
  uint32_t counter_ = 0;
};

// Run bursts on every lane beside I/O traffic until each lane has issued its share
bool run_churn(BarChurn& churn, Pump& pump, unsigned per_lane, const char* what) {
  churn.run_bursts(per_lane);
  return pump.run_until([&] { return !churn.busy(); }, 400000, what);
}

void report_turns(Bench& b, const Turns& t, bool write_side, const char* what) {
  std::printf("[%10llu] MEASURE BAR0 turns, %s: a read waited for at most %u write bursts (%u reads), a write for at "
              "most %u read bursts (%u writes)%s\n",
              (unsigned long long)b.cycle, what, t.worst_read, t.reads, t.worst_write, t.writes,
              write_side ? "" : ", write side not checked under R backpressure");
  if (t.reads == 0 || t.writes == 0)
    Checker::get().fail(b.cycle, format("BAR0 turns, %s: %u reads and %u writes recorded", what, t.reads, t.writes));
  if (t.worst_read > 1)
    Checker::get().fail(b.cycle, format("BAR0 turns, %s: %s", what, t.read_case.c_str()));
  if (write_side && t.worst_write > 1)
    Checker::get().fail(b.cycle, format("BAR0 turns, %s: %s", what, t.write_case.c_str()));
}

void report_doorbells(Bench& b, size_t first, const char* what, size_t minimum) {
  uint64_t worst = 0;
  for (size_t i = first; i < b.doorbell_request.size(); ++i) worst = std::max(worst, b.doorbell_request[i]);
  const size_t count = b.doorbell_request.size() - first;
  std::printf("[%10llu] MEASURE doorbell W handshake to kh_sqarb request, %s: worst %llu cycles over %zu doorbells "
              "(%u held off by a mask in the whole test), target 4\n",
              (unsigned long long)b.cycle, what, (unsigned long long)worst, count, b.doorbell_masked);
  if (!b.have_probes) Checker::get().fail(b.cycle, "no doorbell probe in this model, request not measured");
  else if (count < minimum)
    Checker::get().fail(b.cycle, format("only %zu doorbells reached kh_sqarb's request, %zu needed", count, minimum));
  if (worst > 4)
    Checker::get().fail(b.cycle, format("doorbell to kh_sqarb request %llu cycles", (unsigned long long)worst));
}

// Wait until every entry posted so far has its MSI-X message
bool wait_messages(Bench& b) {
  return b.run_until(
      [&] {
        for (const auto& entry : b.irq.vectors) {
          if (!entry.second.waiting.empty()) return false;
        }
        return true;
      },
      100000, "MSI-X messages of every posted entry");
}

// Point the MSI-X check at the table values of vectors 1 and 2, as the model found them, and program a vector
// again only if its values cannot be told apart from another vector's
void expect_vectors(Bench& b, BarChurn& churn) {
  for (unsigned v : {1u, 2u}) {
    const uint64_t address = (uint64_t(churn.known(table_dword(v, AddressHigh))) << 32) |
                             churn.known(table_dword(v, AddressLow));
    const uint32_t data = churn.known(table_dword(v, MessageData));
    bool clash = false;
    for (const auto& entry : b.irq.vectors) {
      if (entry.first != v && entry.second.address == address && entry.second.data == data) clash = true;
    }
    IrqCheck::Vector& vector = b.irq.vectors[v];
    vector.coalesce = true;
    if (clash) {
      std::printf("[%10llu] vector %u holds %llx/%08x like another vector, programmed again\n",
                  (unsigned long long)b.cycle, v, (unsigned long long)address, data);
      program_vector(b, uint16_t(v), true);
      continue;
    }
    vector.address = address;
    vector.data = data;
  }
}

// Commands on both queues, and every message checked against the table
bool traffic_with_messages(Bench& b, uint64_t commands) {
  Traffic t;
  t.queues = {1, 2};
  t.commands = commands;
  t.depth = 4;
  t.max_blocks = 8;
  const size_t before = b.msix.messages.size();
  if (!run_traffic(b, t) || !wait_messages(b)) return false;
  std::printf("[%10llu] %zu MSI-X messages matched the table\n", (unsigned long long)b.cycle,
              b.msix.messages.size() - before);
  if (b.msix.messages.size() == before) {
    Checker::get().fail(b.cycle, "no MSI-X message after the traffic");
    return false;
  }
  return true;
}

// Wait for the reset event of a drain, with firmware's own polling stopped, so that the test acknowledges it
bool wait_reset_event(Bench& b) {
  uint32_t pm = 0;
  for (int i = 0; i < 400 && !((pm >> 3) & 1) && b.ok(); ++i) {
    b.run(16);
    pm = apb_read(b, fwreg::PmStatus);
  }
  if (!((pm >> 3) & 1)) {
    Checker::get().fail(b.cycle, format("no reset event, PM_STATUS %08x", pm));
    return false;
  }
  return true;
}

// Count the table reads and writes that were open at the reset acknowledge: accepted at or before it, and with
// their last R beat or their B after it
void count_open(const std::vector<BarOp>& ops, uint64_t ack, unsigned* reads, unsigned* writes) {
  for (const BarOp& op : ops) {
    if (op.lane == 0 || !in_table(op.address) || !op.addr_cycle || op.addr_cycle > ack || op.response_cycle <= ack)
      continue;
    ++*(op.write ? writes : reads);
  }
}

// Bursts on every lane while the test acknowledges the reset event at a random point among them. Returns the
// cycle of the acknowledge's APB handshake.
bool churn_across_ack(Bench& b, BarChurn& churn, unsigned lead, unsigned tail, const std::function<bool()>& ended,
                      uint64_t* ack_cycle) {
  churn.run_bursts(1u << 30);
  b.run(lead);
  bool acked = false;
  b.apb.write(fwreg::ResetAck, 1, [&](uint64_t c, uint32_t, bool) {
    acked = true;
    *ack_cycle = c;
  });
  if (!b.run_until([&] { return acked && ended(); }, 100000, "reset acknowledge and the end of the drain")) return false;
  b.run(tail);
  churn.stop();
  return b.run_until([&] { return !churn.busy(); }, 40000, "BAR0 lanes idle after the clear");
}

// Start BAR0 churn over the table entries of vectors 1 and 2, the scratch vectors and the admin registers
bool start_table_churn(Bench& b, const Setup& s, BarChurn& churn) {
  for (unsigned v : {1u, 2u}) churn.add_vector(v, false, MsixAddressBase + 0x10 * v, MsixDataBase + v, 0);
  for (unsigned v = ScratchFirst; v < ScratchFirst + ScratchCount; ++v) churn.add_vector(v, true, 0, 0, 1);
  churn.add_range(table_dword(1, 0), 4);
  churn.add_range(table_dword(ScratchFirst, 0), 2 * ScratchCount);
  churn.add_admin_registers(s, b.driver.queue(0));
  churn.add_range(RegAqa & ~7u, 3);
  churn.add(0x0020, Policy::ReadOnly, 0);
  churn.read_share = 0.4;
  return churn.start();
}

// Wait for CSTS.RDY after an enable, then create the queues and check messages from the table
bool enable_with_queues(Bench& b, const Setup& s, BarChurn& churn) {
  bool ready = false;
  for (int i = 0; i < 400 && !ready && b.ok(); ++i) {
    ready = bar_read(b, RegCsts) & CstsReady;
    if (!ready) b.run(64);
  }
  if (!ready) {
    Checker::get().fail(b.cycle, "CSTS.RDY did not rise after the enable");
    return false;
  }
  for (const QueueSpec& q : s.queues) {
    if (!create_queue(b, q)) return false;
  }
  expect_vectors(b, churn);
  return traffic_with_messages(b, 24);
}

}  // namespace

// Reads and writes of BAR0 from four lanes at once, beside I/O traffic whose doorbells use lane 0. Every read is
// checked against the ordering model, and every burst against the turn rule.
void test_bar_interleave(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("BAR0 lanes: tracked registers and MSI-X scratch vectors");
  BarChurn churn(b, 5);
  churn.add_registers(s);
  for (unsigned v = ScratchFirst; v < ScratchFirst + ScratchCount; ++v) churn.add_vector(v, true, 0, 0, 1);
  churn.add_range(table_dword(ScratchFirst, 0), 2 * ScratchCount);
  if (!churn.start()) return;
  Traffic t;
  t.commands = 1u << 30;
  t.depth = 4;
  t.max_blocks = 8;
  Pump pump(b, t);
  const size_t doorbells = b.doorbell_request.size();

  b.phase("bursts from four lanes, R ready high, B ready 60%, W late after AW and with gaps");
  b.bar.r_ready = 1.0;
  b.bar.b_ready = 0.6;
  b.bar.aw_w_skew = 0.3;
  b.bar.w_gap = 0.2;
  if (!run_churn(churn, pump, 400, "bursts with R ready high")) return;
  report_turns(b, count_turns(churn.take_ops()), true, "R ready high");

  b.phase("bursts from four lanes, R and B ready 50%");
  b.bar.r_ready = 0.5;
  b.bar.b_ready = 0.5;
  if (!run_churn(churn, pump, 400, "bursts with R backpressure")) return;
  report_turns(b, count_turns(churn.take_ops()), false, "R ready 50%");

  b.phase("single-beat bursts only, R and B ready 50%");
  churn.max_beats = 1;
  if (!run_churn(churn, pump, 400, "single-beat bursts")) return;
  report_turns(b, count_turns(churn.take_ops()), false, "single beats, R ready 50%");

  b.phase("traffic drained, read-back and order check");
  pump.traffic().commands = pump.submitted();
  if (!b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "commands complete")) return;
  b.bar.r_ready = 1.0;
  b.bar.b_ready = 1.0;
  if (!churn.read_back()) return;
  churn.take_ops();
  churn.check("lanes beside I/O traffic");
  report_doorbells(b, doorbells, "beside the BAR0 lanes", 10);
  finish(b);
}

// SQ tail doorbells while long reads of registers, doorbells and the MSI-X table, and table writes, keep the BAR0
// slave busy under R backpressure
void test_bar_doorbell_busy(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.phase("BAR0 lanes with long reads");
  BarChurn churn(b, 4);
  churn.add_registers(s);
  churn.add_doorbells();
  for (unsigned v = ScratchFirst; v < ScratchFirst + ScratchCount; ++v) churn.add_vector(v, true, 0, 0, 1);
  churn.add_range(table_dword(ScratchFirst, 0), 2 * ScratchCount);
  churn.read_share = 0.8;
  churn.long_reads = 0.5;
  churn.max_beats = 16;
  if (!churn.start()) return;
  const size_t doorbells = b.doorbell_request.size();

  b.phase("single commands with idle gaps, each doorbell beside reads in flight");
  b.bar.r_ready = 0.4;
  b.bar.b_ready = 0.7;
  churn.run_bursts(1u << 30);
  uint64_t worst_wait = 0;
  for (int i = 0; i < 60 && b.ok(); ++i) {
    Traffic t;
    t.commands = 1;
    t.depth = 1;
    t.max_blocks = 8;
    if (!run_traffic(b, t)) return;
    b.run(b.rng.range(100, 400));
  }
  churn.stop();
  if (!b.run_until([&] { return !churn.busy(); }, 40000, "BAR0 lanes idle")) return;
  // A doorbell counts as beside a read when another lane's read was accepted and not finished at its AWVALID
  const std::vector<BarOp> ops = churn.take_ops();
  unsigned rung = 0, beside = 0;
  for (const BarOp& op : ops) {
    if (!op.write || op.lane != 0 || op.address < 0x1000 || op.address >= 0x1000 + 8 * 129 || (op.address & 4) ||
        op.beat_cycles.empty())
      continue;
    ++rung;
    worst_wait = std::max(worst_wait, op.beat_cycles.front() - op.addr_valid_cycle);
    beside += std::any_of(ops.begin(), ops.end(), [&](const BarOp& r) {
      return !r.write && r.lane != 0 && r.addr_cycle <= op.addr_valid_cycle && r.response_cycle > op.addr_valid_cycle;
    });
  }
  std::printf("[%10llu] %u of %u SQ tail doorbells presented while another lane's read was open; longest wait from "
              "AWVALID to the W handshake %llu cycles\n",
              (unsigned long long)b.cycle, beside, rung, (unsigned long long)worst_wait);
  if (2 * beside < rung) Checker::get().fail(b.cycle, "fewer than half of the doorbells met an open read");
  report_doorbells(b, doorbells, "beside long BAR0 reads", 40);

  b.phase("read-back and order check");
  b.bar.r_ready = 1.0;
  b.bar.b_ready = 1.0;
  if (!churn.read_back()) return;
  churn.check("long reads beside doorbells");
  finish(b);
}

// MSI-X table writes and reads from four lanes across the clear of CC.EN drains, at a random point against the
// reset acknowledge. The table is kept, so every read must follow the ordering model straight through the clear,
// and the messages after the enable must carry the values the table holds.
void test_msix_table_disable(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  BarChurn churn(b, 5);
  if (!start_table_churn(b, s, churn)) return;

  uint64_t reads = 0;
  unsigned failed = 0;
  unsigned open_reads = 0, open_writes = 0;
  for (int round = 0; round < 10 && b.ok(); ++round) {
    const unsigned lead = b.rng.range(0, 60);
    const unsigned tail = b.rng.range(0, 200);
    b.phase(format("round %d: CC.EN to 0, table bursts from %u cycles before the reset acknowledge", round, lead));
    b.fw_polling = false;
    if (!b.run_until([&] { return b.apb.idle(); }, 10000, "firmware poll")) return;
    bar_write(b, RegCc, CcQueueSizes);
    if (!wait_reset_event(b)) return;
    uint64_t ack = 0;
    if (!churn_across_ack(b, churn, lead, tail, [] { return true; }, &ack)) return;
    b.fw_polling = true;
    bool fell = false;
    for (int i = 0; i < 200 && !fell && b.ok(); ++i) {
      fell = !(bar_read(b, RegCsts) & CstsReady);
      if (!fell) b.run(32);
    }
    if (!fell) {
      Checker::get().fail(b.cycle, "CSTS.RDY did not fall");
      return;
    }
    b.driver.discard_all(true);
    if (!churn.read_back()) return;
    count_open(churn.take_ops(), ack, &open_reads, &open_writes);
    if (!churn.check(format("CC.EN clear %d, acknowledge at %llu", round, (unsigned long long)ack).c_str(), &reads))
      ++failed;

    b.phase(format("round %d: enable, queues and messages from the table", round));
    bar_write(b, RegCc, CcEnable | CcQueueSizes);
    if (!enable_with_queues(b, s, churn)) return;
  }
  std::printf("[%10llu] MEASURE MSI-X table across CC.EN clears: %llu R beats checked in 10 rounds, %u rounds "
              "unexplained; %u table reads and %u table writes open at a reset acknowledge\n",
              (unsigned long long)b.cycle, (unsigned long long)reads, failed, open_reads, open_writes);
  if (!open_reads || !open_writes) Checker::get().fail(b.cycle, "no table read or no table write met an acknowledge");
  finish(b);
}

// The same across FLR clears, which empty the table: a write accepted before the clear is lost, a read waiting
// at the clear may return zero, and after it every control dword that was not written again reads masked. The
// clear's place in the write order is searched between the reset acknowledge and flr_done_o.
void test_msix_table_flr(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  BarChurn churn(b, 5);
  if (!start_table_churn(b, s, churn)) return;

  uint64_t reads = 0;
  unsigned failed = 0;
  unsigned open_reads = 0, open_writes = 0;
  for (int round = 0; round < 8 && b.ok(); ++round) {
    const unsigned lead = b.rng.range(0, 60);
    const unsigned tail = b.rng.range(0, 200);
    b.phase(format("round %d: FLR, table bursts from %u cycles before the reset acknowledge", round, lead));
    b.fw_polling = false;
    if (!b.run_until([&] { return b.apb.idle(); }, 10000, "firmware poll")) return;
    b.pins.ctrl.flr_req = true;
    if (!wait_reset_event(b)) return;
    uint64_t ack = 0;
    uint64_t done = 0;
    auto ended = [&] {
      if (!done && b.pins.ctrl.flr_done) done = b.cycle - 1;
      return done != 0;
    };
    if (!churn_across_ack(b, churn, lead, tail, ended, &ack)) return;
    b.pins.ctrl.flr_req = false;
    if (!b.run_until([&] { return !b.pins.ctrl.flr_done; }, 64, "flr_done_o falling after flr_req_i")) return;
    b.fw_polling = true;
    b.driver.discard_all(false);
    churn.flr_clear(ack, done);
    if (!churn.read_back()) return;
    count_open(churn.take_ops(), ack, &open_reads, &open_writes);
    if (!churn.check(format("FLR clear %d, acknowledge at %llu, flr_done_o at %llu", round, (unsigned long long)ack,
                            (unsigned long long)done)
                         .c_str(),
                     &reads))
      ++failed;

    b.phase(format("round %d: vector 0, unmask, admin queue, enable, queues and messages from the table", round));
    b.irq.vectors.clear();
    b.irq.cq_vector.clear();
    program_vector(b, 0, false);
    for (unsigned v : {1u, 2u}) bar_write(b, table_dword(v, VectorControl), 0);
    b.driver.define_queue(0, s.admin_size, s.admin_size, 0, 0);
    b.irq.cq_vector[0] = 0;
    const QueueState& admin_queue = b.driver.queue(0);
    bar_write(b, RegAqa, (uint32_t(s.admin_size - 1) << 16) | (s.admin_size - 1u));
    bar_write64(b, RegAsq, admin_queue.sq_base);
    bar_write64(b, RegAcq, admin_queue.cq_base);
    bar_write(b, RegCc, CcEnable | CcQueueSizes);
    if (!enable_with_queues(b, s, churn)) return;
  }
  std::printf("[%10llu] MEASURE MSI-X table across FLR clears: %llu R beats checked in 8 rounds, %u rounds "
              "unexplained; %u table reads and %u table writes open at a reset acknowledge\n",
              (unsigned long long)b.cycle, (unsigned long long)reads, failed, open_reads, open_writes);
  if (!open_reads || !open_writes) Checker::get().fail(b.cycle, "no table read or no table write met an acknowledge");
  finish(b);
}

}  // namespace kh
