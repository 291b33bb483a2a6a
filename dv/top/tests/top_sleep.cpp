// Clock gating while a CQ is full

#include <algorithm>

#include "top_common.h"

namespace kh {

// A CQ filled with no head doorbell while its SQ still holds entries: every clock-enable request must fall
// within 32 cycles of the last entry's B, stay low while the CQ is full, and the head doorbell must raise the
// arbiter's request again within 4 cycles
void test_cq_full_sleep(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 8, 1, 2}};
  if (!bring_up(b, s)) return;
  Checker& check = Checker::get();
  // Firmware answers its interrupt only, because a window access wakes the unit behind it
  b.fw.poll_interval = 1u << 30;
  b.driver.hold_cq_doorbells = true;
  constexpr uint64_t FallTarget = 32;
  constexpr uint64_t WakeTarget = 4;
  constexpr uint64_t Hold = 3000;
  constexpr unsigned Commands = 60;

  // Record the enables of every cycle, and the head doorbell handshakes of CQ 1
  std::vector<uint16_t> enables;
  uint64_t enables_from = 0;
  b.on_step = [&] {
    if (enables.empty()) enables_from = b.cycle - 1;
    enables.push_back(b.pins.ctrl.clk_en);
  };
  uint64_t head_doorbell_w = 0;
  auto bar_observer = b.bar.on_w;
  b.bar.on_w = [&, bar_observer](uint64_t c, uint16_t address, uint32_t value) {
    bar_observer(c, address, value);
    if (address == cq_doorbell(1) && !head_doorbell_w) head_doorbell_w = c;
  };
  FetchWatch fetches(b);

  b.phase("60 commands rung on SQ 1, CQ 1 of 8 entries, head doorbells held");
  Traffic t;
  t.max_blocks = 4;
  uint64_t next_lba = 0;
  for (unsigned i = 0; i < Commands; ++i) {
    Pending p;
    if (!make_command(b, t, next_lba, p)) break;
    b.driver.submit(1, std::move(p), false);
  }
  b.driver.ring_sq(1);

  const QueueState& q = b.driver.queue(1);
  auto posted = [&] {
    unsigned n = 0;
    for (uint8_t slot : q.posted) n += slot ? 1 : 0;
    return n;
  };
  uint64_t worst_fall = 0, worst_wake = 0;
  unsigned rounds = 0, late_falls = 0, wakes = 0, slow_wakes = 0;
  uint64_t previous_b = b.last_entry_b;
  while (b.ok() && b.driver.outstanding()) {
    // Wait for the CQ to fill, or for the last commands to finish
    const bool filled = b.run_until([&] { return posted() + 1 >= q.cq_size || !b.driver.outstanding(); }, 400000,
                                    "CQ 1 full");
    if (!filled || !b.driver.outstanding()) break;
    ++rounds;
    enables.clear();
    b.run(Hold);
    const uint64_t last_b = b.last_entry_b;
    const size_t unfetched = b.driver.outstanding(1) - b.driver.fetched_outstanding(1);
    if (last_b == previous_b || last_b < enables_from) {
      check.fail(b.cycle, format("round %u: no completion entry B seen before the hold", rounds));
      break;
    }

    // Find the cycle from which every request stays low to the end of the hold
    size_t low_from = enables.size();
    while (low_from > 0 && enables[low_from - 1] == 0) --low_from;
    uint16_t high_bits = 0;
    unsigned rises = 0;
    for (size_t i = 0; i < enables.size(); ++i) {
      if (enables_from + i <= last_b + FallTarget) continue;
      high_bits |= enables[i];
      if (i > 0 && (enables[i] & 1) && !(enables[i - 1] & 1)) ++rises;
    }
    const uint64_t low_cycle = enables_from + low_from;
    const uint64_t fall = low_cycle > last_b ? low_cycle - last_b : 0;
    std::printf("[%10llu] round %u: CQ 1 full with %zu entries rung and not fetched, %zu fetched and not completed; "
                "last entry B at %llu, %s\n",
                (unsigned long long)b.cycle, rounds, unfetched, b.driver.fetched_outstanding(1),
                (unsigned long long)last_b,
                low_from < enables.size()
                    ? format("every request low from %llu cycles after it", (unsigned long long)fall).c_str()
                    : "requests still high at the end of the hold");
    if (unfetched == 0) check.fail(b.cycle, format("round %u: SQ 1 holds no unfetched entry while CQ 1 is full",
                                                   rounds));
    if (low_from == enables.size() || fall > FallTarget || high_bits) {
      ++late_falls;
      check.fail(b.cycle, format("round %u: clock-enable requests not low within %llu cycles of the last entry B "
                                 "and through the %llu-cycle hold (requests %03x seen after it, kh_sqarb raised "
                                 "%u times)",
                                 rounds, (unsigned long long)FallTarget, (unsigned long long)Hold, high_bits, rises));
    }
    if (low_from < enables.size()) worst_fall = std::max(worst_fall, fall);

    // Free the CQ; the arbiter must wake and fetching resume
    const uint64_t fetches_before = fetches.fetches();
    head_doorbell_w = 0;
    enables.clear();
    b.driver.release_cq_doorbells();
    b.driver.hold_cq_doorbells = true;
    if (!b.run_until([&] { return head_doorbell_w && fetches.fetches() > fetches_before; }, 20000,
                     "fetch after the head doorbell"))
      break;
    // A request already high in the cycle before the doorbell has no rise to measure
    uint64_t wake = ~0ull;
    const bool gated = head_doorbell_w > enables_from && !(enables[head_doorbell_w - 1 - enables_from] & 1);
    for (size_t i = 0; gated && i < enables.size(); ++i) {
      if (enables_from + i >= head_doorbell_w && (enables[i] & 1)) {
        wake = enables_from + i - head_doorbell_w;
        break;
      }
    }
    std::printf("[%10llu] round %u: head doorbell W at %llu, kh_sqarb request %s, next fetch %llu cycles after it\n",
                (unsigned long long)b.cycle, rounds, (unsigned long long)head_doorbell_w,
                !gated ? "already high before it, rise not measured"
                : wake == ~0ull ? "not raised"
                                : format("raised after %llu cycles", (unsigned long long)wake).c_str(),
                (unsigned long long)(fetches.last() - head_doorbell_w));
    if (gated) {
      ++wakes;
      if (wake == ~0ull || wake > WakeTarget) {
        ++slow_wakes;
        check.fail(b.cycle, format("round %u: pm_clk_en_o[0] not raised within %llu cycles of the head doorbell",
                                   rounds, (unsigned long long)WakeTarget));
      } else {
        worst_wake = std::max(worst_wake, wake);
      }
    }
    previous_b = last_b;
  }
  b.on_step = nullptr;
  b.bar.on_w = bar_observer;
  b.driver.release_cq_doorbells();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "all commands complete");

  std::printf("[%10llu] MEASURE CQ full with its SQ not empty: clock-enable requests low and held low within %llu "
              "cycles of the last entry B in %u of %u rounds (worst %llu among them), target 32\n",
              (unsigned long long)b.cycle, (unsigned long long)FallTarget, rounds - late_falls, rounds,
              (unsigned long long)worst_fall);
  std::printf("[%10llu] MEASURE head doorbell W handshake to pm_clk_en_o[0] rise: within %llu cycles in %u of %u "
              "rounds that found kh_sqarb gated (worst %llu among them), %u rounds not gated, target 4\n",
              (unsigned long long)b.cycle, (unsigned long long)WakeTarget, wakes - slow_wakes, wakes,
              (unsigned long long)worst_wake, rounds - wakes);
  if (rounds < 5) check.fail(b.cycle, format("CQ 1 was full in only %u rounds, expected at least 5", rounds));
  if (wakes == 0) check.fail(b.cycle, "no head doorbell found kh_sqarb gated, the wake was not measured");
  finish(b);
}

}  // namespace kh
