// SQs asleep on a full CQ

#include <algorithm>
#include <vector>

#include "top_common.h"

namespace kh {

// Two SQs share a CQ of three usable entries whose head doorbell is held back
void test_cq_full_idle(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 4, 1, 2}};
  if (!bring_up(b, s)) return;
  if (!create_sq_on(b, 2, 64, 1)) return;
  // Firmware answers its interrupt only, because a window access wakes the unit behind it
  b.fw.poll_interval = 1u << 30;
  Checker& check = Checker::get();
  const std::vector<uint16_t> sqs{1, 2};
  constexpr unsigned Rounds = 4;
  constexpr uint64_t Quiet = 2000;

  // Watch the clock enables and the doorbell of CQ 1
  uint64_t doorbell_w = 0;
  bool armed = false;
  auto previous_w = b.bar.on_w;
  b.bar.on_w = [&](uint64_t c, uint16_t address, uint32_t value) {
    previous_w(c, address, value);
    if (address == cq_doorbell(1) && !armed) {
      doorbell_w = c;
      armed = true;
    }
  };
  // A rise counts only after every enable has fallen once
  bool watching = false, fallen = false, rose = false;
  b.on_step = [&] {
    if (!watching) return;
    if (b.pins.ctrl.clk_en == 0) fallen = true;
    else if (fallen) rose = true;
  };

  uint64_t worst_fall = 0, worst_clock = 0, worst_request = 0;
  unsigned requests = 0, quiet_rounds = 0;
  uint64_t next_lba = 0;
  for (unsigned round = 0; round < Rounds && b.ok(); ++round) {
    b.phase(format("round %u: CQ 1 full with its head doorbell held", round));
    b.driver.cq_doorbell_delay = 1u << 30;
    b.driver.cq_doorbell_batch = 1u << 30;
    const uint64_t entries = b.driver.stats.cq_entries;
    Traffic t;
    t.max_blocks = 4;
    for (uint16_t q : sqs) {
      for (int i = 0; i < 5; ++i) {
        Pending p;
        if (!make_command(b, t, next_lba, p)) break;
        b.driver.submit(q, std::move(p), false);
      }
      b.driver.ring_sq(q);
    }
    if (!b.run_until([&] { return b.driver.stats.cq_entries >= entries + 3; }, 200000, "CQ 1 full")) return;

    // Every clock-enable request falls within 32 cycles of the last B and stays low
    watching = true;
    fallen = false;
    rose = false;
    b.run(Quiet);
    watching = false;
    // A failed round still releases the CQ, so that the later rounds run
    if (b.pins.ctrl.clk_en != 0 || rose) {
      check.fail(b.cycle, format("pm_clk_en_o %03x, or rose, with CQ 1 full and no head doorbell for %llu cycles",
                                 b.pins.ctrl.clk_en, (unsigned long long)Quiet));
    } else {
      const uint64_t fall = b.clk_en_all_low > b.last_entry_b ? b.clk_en_all_low - b.last_entry_b : 0;
      worst_fall = std::max(worst_fall, fall);
      ++quiet_rounds;
      std::printf("[%10llu] clock enables low %llu cycles after the last completion B, none rose in %llu cycles\n",
                  (unsigned long long)b.cycle, (unsigned long long)fall, (unsigned long long)Quiet);
    }

    // The head doorbell raises the clock of kh_sqarb and the request of every SQ with entries left
    std::vector<uint16_t> waiting;
    for (uint16_t q : sqs) {
      if (b.driver.outstanding(q) > b.driver.fetched_outstanding(q)) waiting.push_back(q);
    }
    if (waiting.empty()) check.fail(b.cycle, "no SQ has entries left with CQ 1 full");
    armed = false;
    b.driver.cq_doorbell_delay = 0;
    b.driver.cq_doorbell_batch = 1;
    if (!b.run_until([&] { return armed; }, 2000, "CQ 1 head doorbell")) return;
    uint64_t clock_at = 0;
    std::vector<uint64_t> request_at(waiting.size(), 0);
    // The pins and probes after a step are those of the cycle before b.cycle
    for (int i = 0; i < 16; ++i) {
      const uint64_t now = b.cycle - 1;
      if (!clock_at && (b.pins.ctrl.clk_en & 1)) clock_at = now;
      for (size_t k = 0; k < waiting.size(); ++k) {
        if (!request_at[k] && (b.probe_now.sq_req >> waiting[k]) & 1) request_at[k] = now;
      }
      b.step();
    }
    if (!b.have_probes) check.fail(b.cycle, "no probes in this model, request not measured");
    if (!clock_at) check.fail(b.cycle, "kh_sqarb clock enable did not rise within 16 cycles of the head doorbell");
    worst_clock = std::max(worst_clock, clock_at - doorbell_w);
    for (size_t k = 0; k < waiting.size(); ++k) {
      if (!request_at[k]) {
        check.fail(b.cycle, format("SQ %u did not request within 16 cycles of the head doorbell", waiting[k]));
        continue;
      }
      worst_request = std::max(worst_request, request_at[k] - doorbell_w);
      ++requests;
    }
    b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "every command of the round");
  }
  b.on_step = nullptr;

  std::printf("[%10llu] MEASURE clock-enable fall with CQ 1 full: worst %llu cycles from the last completion B over "
              "%u of %u rounds, target 32\n",
              (unsigned long long)b.cycle, (unsigned long long)worst_fall, quiet_rounds, Rounds);
  std::printf("[%10llu] MEASURE CQ head doorbell W handshake to pm_clk_en_o[0] rise: worst %llu cycles, target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)worst_clock);
  std::printf("[%10llu] MEASURE CQ head doorbell W handshake to kh_sqarb request: worst %llu cycles over %u "
              "requests, target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)worst_request, requests);
  if (worst_fall > 32)
    check.fail(b.cycle, format("clock enables fell %llu cycles after the last B", (unsigned long long)worst_fall));
  if (worst_clock > 4)
    check.fail(b.cycle, format("CQ head doorbell to clock enable %llu cycles", (unsigned long long)worst_clock));
  if (worst_request > 4)
    check.fail(b.cycle, format("CQ head doorbell to request %llu cycles", (unsigned long long)worst_request));
  if (requests == 0) check.fail(b.cycle, "no request measured after a CQ head doorbell");
  if (quiet_rounds == 0) check.fail(b.cycle, "no round with every clock enable low, fall not measured");
  finish(b);
}

}  // namespace kh
