// Fetch after a quiesce ends

#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "top_common.h"

namespace kh {

namespace {

// Bounds of this test from the fall of the request, because the specification gives no figure for the resume
constexpr uint64_t FetchBound = 32;
constexpr uint64_t CompleteBound = 3000;
// Cycles held quiesced before the request falls, enough for every clock enable to fall
constexpr uint64_t Hold = 200;
constexpr unsigned KhSqarbEnable = 1;

class QuiesceWake {
 public:
  explicit QuiesceWake(Bench& bench) : b_(bench), check_(Checker::get()) {
    previous_read_ = b_.host.on_read;
    b_.host.on_read = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
      previous_read_(c, id, a, n, e);
      if ((id >> 6) == 1) fetches_.push_back(c);
    };
    previous_w_ = b_.bar.on_w;
    b_.bar.on_w = [this](uint64_t c, uint16_t address, uint32_t value) {
      previous_w_(c, address, value);
      last_w_[address] = c;
    };
    requests_from_ = b_.doorbell_request.size();
  }

  ~QuiesceWake() {
    b_.host.on_read = previous_read_;
    b_.bar.on_w = previous_w_;
  }

  // W handshake cycle of the last write to a BAR0 address, 0 if none since the mark
  uint64_t w_of(uint16_t address) const {
    auto it = last_w_.find(address);
    return it == last_w_.end() ? 0 : it->second;
  }
  void forget_w() { last_w_.clear(); }

  // SQ fetch ARs from a cycle on
  size_t fetches_since(uint64_t from) const {
    return size_t(std::count_if(fetches_.begin(), fetches_.end(), [&](uint64_t c) { return c >= from; }));
  }
  uint64_t first_fetch_since(uint64_t from) const {
    for (uint64_t c : fetches_) {
      if (c >= from) return c;
    }
    return 0;
  }

  // Raise or lower the request, blocking until it is applied; returns the cycle it reads high or low from
  uint64_t set_request(bool firmware, bool level) {
    if (!firmware) {
      b_.pins.ctrl.quiesce_req = level;
      return b_.cycle;
    }
    uint64_t handshake = 0;
    b_.apb.write(fwreg::PmCtrl, level ? 1 : 0, [&](uint64_t c, uint32_t, bool) { handshake = c; });
    b_.run_until([&] { return handshake != 0; }, 2000, "PM_CTRL write");
    return handshake;
  }

  bool wait_ack() { return b_.run_until([&] { return b_.pins.ctrl.quiesce_ack; }, 20000, "pm_quiesce_ack_o"); }

  // Hold the quiesce and check that nothing is fetched and that kh_sqarb's clock has stopped
  bool hold(const std::string& what, uint64_t ack) {
    b_.run(Hold);
    if (fetches_since(ack)) {
      check_.fail(b_.cycle, format("%s: %zu SQ fetches while quiesced", what.c_str(), fetches_since(ack)));
      return false;
    }
    if (b_.pins.ctrl.clk_en & KhSqarbEnable) {
      check_.fail(b_.cycle, format("%s: kh_sqarb clock enable still high %llu cycles into the quiesce, case not "
                                   "reached", what.c_str(), (unsigned long long)Hold));
      return false;
    }
    return true;
  }

  // Step until done or for at most limit cycles, without a failure on the limit
  bool wait_for(const std::function<bool()>& done, uint64_t limit) {
    const uint64_t end = b_.cycle + limit;
    while (!done() && b_.cycle < end) b_.step();
    return done();
  }

  // Lower the request and check the fetch of the entries left and every completion against the bounds. A missed
  // fetch is reported and the SQ is rung again with its tail, so that later cases still run.
  void release(const std::string& what, bool firmware, uint16_t sqid) {
    const bool unfetched = b_.driver.outstanding() > b_.driver.fetched_outstanding();
    const uint64_t fall = set_request(firmware, false);
    if (unfetched) {
      if (wait_for([&] { return fetches_since(fall) != 0; }, FetchBound + 1)) {
        worst_fetch_ = std::max(worst_fetch_, first_fetch_since(fall) - fall);
        ++fetched_;
      } else {
        check_.fail(b_.cycle, format("%s: no SQ fetch within %llu cycles of the request falling", what.c_str(),
                                     (unsigned long long)FetchBound));
        missed_.push_back(what);
        bar_write(b_, sq_doorbell(sqid), b_.driver.queue(sqid).sq_db_tail);
      }
    }
    if (wait_for([&] { return b_.driver.outstanding() == 0; }, CompleteBound)) {
      worst_complete_ = std::max(worst_complete_, b_.cycle - fall);
    } else {
      check_.fail(b_.cycle, format("%s: %zu commands not completed within %llu cycles of the request falling",
                                   what.c_str(), b_.driver.outstanding(), (unsigned long long)CompleteBound));
      b_.run_until([&] { return b_.driver.outstanding() == 0; }, 40000, "completions after a miss");
    }
    b_.run_until([&] { return !b_.pins.ctrl.quiesce_ack; }, 2000, "pm_quiesce_ack_o fall");
  }

  // Every doorbell that the probe saw reach the request did so within 4 cycles
  void report() {
    uint64_t worst_request = 0;
    const size_t count = b_.doorbell_request.size() - requests_from_;
    for (size_t i = requests_from_; i < b_.doorbell_request.size(); ++i)
      worst_request = std::max(worst_request, b_.doorbell_request[i]);
    std::printf("[%10llu] MEASURE request fall to SQ fetch AR: worst %llu cycles over %u fetches, bound %llu\n",
                (unsigned long long)b_.cycle, (unsigned long long)worst_fetch_, fetched_,
                (unsigned long long)FetchBound);
    std::printf("[%10llu] MEASURE request fall to the last completion: worst %llu cycles, bound %llu\n",
                (unsigned long long)b_.cycle, (unsigned long long)worst_complete_, (unsigned long long)CompleteBound);
    std::printf("[%10llu] MEASURE doorbell W handshake to kh_sqarb request: worst %llu cycles over %zu doorbells "
                "(%u held off by a mask in all), target 4\n",
                (unsigned long long)b_.cycle, (unsigned long long)worst_request, count, b_.doorbell_masked);
    if (!b_.have_probes) check_.fail(b_.cycle, "no doorbell probe in this model, request not measured");
    else if (count == 0) check_.fail(b_.cycle, "no doorbell reached kh_sqarb's request");
    if (worst_request > 4)
      check_.fail(b_.cycle, format("doorbell to kh_sqarb request %llu cycles", (unsigned long long)worst_request));
    if (!missed_.empty()) {
      std::string list;
      for (const std::string& m : missed_) list += "\n    " + m;
      std::printf("[%10llu] fetch missed after the request fell in %zu cases:%s\n", (unsigned long long)b_.cycle,
                  missed_.size(), list.c_str());
    }
  }

 private:
  Bench& b_;
  Checker& check_;
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned, bool)> previous_read_;
  std::function<void(uint64_t, uint16_t, uint32_t)> previous_w_;
  std::vector<uint64_t> fetches_;
  std::map<uint16_t, uint64_t> last_w_;
  size_t requests_from_ = 0;
  uint64_t worst_fetch_ = 0;
  uint64_t worst_complete_ = 0;
  unsigned fetched_ = 0;
  std::vector<std::string> missed_;
};

const char* request_name(bool firmware) { return firmware ? "PM_CTRL.QUIESCE" : "pm_quiesce_req_i"; }

bool submit_commands(Bench& b, uint16_t sqid, unsigned count, uint64_t& lba, bool ring) {
  Traffic t;
  t.max_blocks = 8;
  for (unsigned i = 0; i < count; ++i) {
    Pending p;
    if (!make_command(b, t, lba, p)) {
      Checker::get().fail(b.cycle, "no free LBA range for a command");
      return false;
    }
    b.driver.submit(sqid, std::move(p), false);
  }
  if (ring) b.driver.ring_sq(sqid);
  return true;
}

}  // namespace

// Doorbells written while quiesced, just before the request rises, and a CQ head doorbell that wakes a sleeping SQ
// while quiesced: every entry is fetched once the request falls
void test_quiesce_wake(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 4, 2, 2}};
  if (!bring_up(b, s)) return;
  // Firmware answers its interrupt only, because a window access wakes the unit behind it
  b.fw.poll_interval = 1u << 30;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 60;
  b.host.config.write_latency_min = b.host.config.write_latency_max = 60;
  b.backend.config.latency_min = 30;
  b.backend.config.latency_max = 60;
  Checker& check = Checker::get();
  QuiesceWake watch(b);
  uint64_t lba = 0;

  auto settle = [&] {
    b.run_until([&] { return b.driver.outstanding() == 0; }, 40000, "idle between cases");
    b.run(100);
  };

  // Doorbell while quiesced
  for (const bool firmware : {false, true}) {
    const std::string what = format("doorbell while quiesced by %s", request_name(firmware));
    b.phase(what);
    settle();
    watch.set_request(firmware, true);
    if (!watch.wait_ack()) return;
    const uint64_t ack = b.cycle;
    b.run(64);
    if (!submit_commands(b, 1, 3, lba, true)) return;
    if (!watch.hold(what, ack)) return;
    watch.release(what, firmware, 1);
  }

  // Doorbells in the cycles before the request rises. The PM_CTRL write may take effect in a wait state before
  // its handshake, so one more cycle is covered for it.
  for (const bool firmware : {false, true}) {
    const int last = firmware ? 12 : 11;
    b.phase(format("doorbells 0 to %d cycles before %s rises", last, request_name(firmware)));
    // Cycles from ringing to the W handshake, and from the PM_CTRL write to its handshake
    uint64_t ring_delay = 3, apb_delay = 4;
    std::vector<int> fetched_before;
    for (int offset = 0; offset <= last && b.ok(); ++offset) {
      const std::string what = format("doorbell %d cycles before %s", offset, request_name(firmware));
      bool placed = false;
      for (int attempt = 0; attempt < 4 && !placed && b.ok(); ++attempt) {
        settle();
        watch.forget_w();
        if (!submit_commands(b, 1, 1, lba, false)) return;
        const uint64_t doorbell_at = b.cycle + 20;
        const uint64_t rise_at = doorbell_at + uint64_t(offset);
        const uint64_t ring_cycle = doorbell_at - ring_delay;
        const uint64_t write_cycle = firmware ? rise_at - apb_delay : rise_at;
        bool rung = false, written = false;
        uint64_t rise = 0;
        const uint64_t from = b.cycle;
        while (!(rung && written) && b.ok()) {
          if (!rung && b.cycle == ring_cycle) {
            b.driver.ring_sq(1);
            rung = true;
          }
          if (!written && b.cycle == write_cycle) {
            if (firmware) {
              b.apb.write(fwreg::PmCtrl, 1, [&](uint64_t c, uint32_t, bool) { rise = c; });
            } else {
              b.pins.ctrl.quiesce_req = true;
              rise = b.cycle;
            }
            written = true;
          }
          b.step();
        }
        if (!b.run_until([&] { return rise != 0 && watch.w_of(sq_doorbell(1)) != 0; }, 2000, "doorbell and request"))
          return;
        const uint64_t w = watch.w_of(sq_doorbell(1));
        ring_delay = std::min<uint64_t>(w - ring_cycle, 16);
        if (firmware) apb_delay = std::min<uint64_t>(rise - write_cycle, 16);
        placed = int64_t(rise) - int64_t(w) == offset;
        if (!watch.wait_ack()) return;
        const bool early = watch.fetches_since(from) != 0;
        if (!placed) {
          // Complete the command before the next attempt
          std::printf("[%10llu] %s: W handshake at %llu, request at %llu, placed again\n", (unsigned long long)b.cycle,
                      what.c_str(), (unsigned long long)w, (unsigned long long)rise);
          watch.release(what + " (misplaced, repeated)", firmware, 1);
          continue;
        }
        if (early) fetched_before.push_back(offset);
        std::printf("[%10llu] %s: W handshake at %llu, request at %llu, %s\n", (unsigned long long)b.cycle,
                    what.c_str(), (unsigned long long)w, (unsigned long long)rise,
                    early ? "fetched before the quiesce" : "not fetched before the quiesce");
        if (!early && !watch.hold(what, b.cycle)) return;
        watch.release(what, firmware, 1);
      }
      if (!placed) check.fail(b.cycle, format("%s: doorbell not placed at its offset in 4 attempts", what.c_str()));
    }
    std::string list;
    for (int o : fetched_before) list += format(" %d", o);
    std::printf("[%10llu] offsets fetched before the quiesce:%s\n", (unsigned long long)b.cycle,
                list.empty() ? " none" : list.c_str());
    if (fetched_before.size() >= size_t(last + 1))
      check.fail(b.cycle, "every doorbell was fetched before the quiesce, the case was not reached");
  }

  // CQ head doorbell while quiesced, SQ 2 asleep on its full CQ of three usable entries
  for (const bool firmware : {false, true}) {
    const std::string what = format("CQ head doorbell while quiesced by %s", request_name(firmware));
    b.phase(what);
    settle();
    const QueueState& q2 = b.driver.queue(2);
    auto posted = [&] {
      unsigned n = 0;
      for (uint8_t slot : q2.posted) n += slot ? 1 : 0;
      return n;
    };
    b.driver.hold_cq_doorbells = true;
    if (!submit_commands(b, 2, 6, lba, true)) return;
    if (!b.run_until([&] { return posted() + 1 >= q2.cq_size && b.driver.fetched_outstanding(2) == 0; }, 20000,
                     "CQ 2 full"))
      return;
    b.run(200);
    if (b.driver.outstanding(2) == 0 || b.pins.ctrl.clk_en != 0) {
      check.fail(b.cycle, format("%s: %zu entries left on SQ 2, pm_clk_en_o %03x with CQ 2 full, case not reached",
                                 what.c_str(), b.driver.outstanding(2), b.pins.ctrl.clk_en));
      b.driver.release_cq_doorbells();
      continue;
    }
    watch.set_request(firmware, true);
    if (!watch.wait_ack()) return;
    const uint64_t ack = b.cycle;
    b.run(64);
    watch.forget_w();
    b.driver.release_cq_doorbells();
    if (!b.run_until([&] { return watch.w_of(cq_doorbell(2)) != 0; }, 2000, "CQ 2 head doorbell")) return;
    if (!watch.hold(what, ack)) return;
    watch.release(what, firmware, 2);
  }

  watch.report();
  finish(b);
}

}  // namespace kh
