// Arbitration and command-rate tests

#include <algorithm>
#include <map>

#include "top_common.h"

namespace kh {
namespace {

constexpr unsigned Classes = 4;
const char* const ClassName[Classes] = {"urgent", "high", "medium", "low"};

}  // namespace

// Urgent ahead of the weighted classes, and the weights as grant ratios
void test_arb_wrr(Bench& b) {
  Checker& check = Checker::get();
  // Queues 1-4 urgent, 5-20 high, 21-32 medium, 33-40 low
  constexpr uint16_t Queues = 40;
  auto class_of = [](uint16_t q) -> unsigned { return q <= 4 ? 0 : q <= 20 ? 1 : q <= 32 ? 2 : 3; };
  Setup s;
  s.wrr = true;
  s.queues.clear();
  for (uint16_t q = 1; q <= Queues; ++q) s.queues.push_back({q, 16, 64, uint16_t(1 + q % 16), uint8_t(class_of(q))});
  if (!bring_up(b, s)) return;

  // One entry per grant, so that a grant and a command are the same count
  constexpr unsigned Low = 1, Medium = 3, High = 7;
  b.fw.set_arbitration(true, 0, Low, Medium, High);
  b.run_until([&] { return b.fw.idle(); }, 20000, "arbitration settings");

  // Grants seen as SQ fetch reads, and when each fetch's data has returned
  std::map<uint64_t, uint16_t> queue_at;
  for (uint16_t q = 1; q <= Queues; ++q) queue_at[b.driver.queue(q).sq_base] = q;
  auto queue_of = [&](uint64_t address) -> uint16_t {
    auto it = queue_at.upper_bound(address);
    if (it == queue_at.begin()) return 0;
    --it;
    return address < it->first + 64ull * 16 ? it->second : 0;
  };
  std::array<uint64_t, Classes> grants{};
  std::array<uint64_t, Queues + 1> waiting_since{};
  uint64_t urgent_waits = 0, urgent_wait_sum = 0, urgent_wait_max = 0, passed_over = 0;
  constexpr uint64_t Allowance = 256;
  auto read_observer = b.host.on_read;
  b.host.on_read = [&, read_observer](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
    read_observer(c, id, a, n, e);
    const uint16_t q = (id >> 6) == 1 ? queue_of(a) : 0;
    if (!q) return;
    const unsigned cls = class_of(q);
    ++grants[cls];
    if (cls == 0 && waiting_since[q]) {
      const uint64_t wait = c - waiting_since[q];
      ++urgent_waits;
      urgent_wait_sum += wait;
      urgent_wait_max = std::max(urgent_wait_max, wait);
    }
    waiting_since[q] = 0;
    if (cls == 0) return;
    for (uint16_t u = 1; u <= 4; ++u) {
      if (waiting_since[u] && c - waiting_since[u] > Allowance) ++passed_over;
    }
  };
  b.host.on_read_done = [&](uint64_t c, uint8_t id, uint64_t a) {
    const uint16_t q = (id >> 6) == 1 ? queue_of(a) : 0;
    if (q) waiting_since[q] = c;
  };

  Traffic t;
  for (uint16_t q = 1; q <= Queues; ++q) t.queues.push_back(q);
  t.depth = 8;
  t.commands = ~0ull;
  t.read = 0;
  t.write = 0;
  t.flush = 100;
  Pump pump(b, t);

  b.phase("urgent and weighted queues all full, fetch slots the limit");
  pump.run(5000);
  grants.fill(0);
  urgent_waits = urgent_wait_sum = urgent_wait_max = passed_over = 0;
  if (!pump.run_until([&] { return grants[0] + grants[1] + grants[2] + grants[3] >= 1500; }, 400000,
                      "1500 grants"))
    return;
  const uint64_t total = grants[0] + grants[1] + grants[2] + grants[3];
  for (unsigned c = 0; c < Classes; ++c)
    std::printf("[%10llu] MEASURE %s grants %llu of %llu (%.1f%%)\n", (unsigned long long)b.cycle, ClassName[c],
                (unsigned long long)grants[c], (unsigned long long)total, 100.0 * double(grants[c]) / double(total));
  std::printf("[%10llu] MEASURE urgent SQ wait from its fetch data to its next grant: mean %.1f, worst %llu cycles "
              "over %llu grants; weighted grants while an urgent SQ waited past %llu cycles: %llu\n",
              (unsigned long long)b.cycle, urgent_waits ? double(urgent_wait_sum) / double(urgent_waits) : 0.0,
              (unsigned long long)urgent_wait_max, (unsigned long long)urgent_waits, (unsigned long long)Allowance,
              (unsigned long long)passed_over);
  if (urgent_waits == 0) check.fail(b.cycle, "no urgent SQ was fetched twice; nothing was measured");
  if (passed_over)
    check.fail(b.cycle, format("%llu weighted grants went ahead of an urgent SQ that had waited more than %llu cycles",
                               (unsigned long long)passed_over, (unsigned long long)Allowance));

  b.phase("urgent queues drained; weighted round robin over at least 2000 grants");
  for (uint16_t q = 1; q <= 4; ++q) pump.pause(q, true);
  pump.run_until([&] {
    size_t left = 0;
    for (uint16_t q = 1; q <= 4; ++q) left += b.driver.outstanding(q);
    return left == 0;
  }, 100000, "urgent queues empty");
  pump.run(2000);
  grants.fill(0);
  if (!pump.run_until([&] { return grants[1] + grants[2] + grants[3] >= 2400; }, 600000, "2400 weighted grants"))
    return;
  const double weighted = double(grants[1] + grants[2] + grants[3]);
  const double weights[Classes] = {0, High + 1.0, Medium + 1.0, Low + 1.0};
  const double weight_sum = weights[1] + weights[2] + weights[3];
  // Each class's share must be within 10% of its weight's share
  constexpr double Tolerance = 0.10;
  for (unsigned c = 1; c < Classes; ++c) {
    const double share = double(grants[c]) / weighted;
    const double expected = weights[c] / weight_sum;
    std::printf("[%10llu] MEASURE %s grants %llu of %.0f: %.1f%%, weight share %.1f%%, tolerance +-%.0f%% of it\n",
                (unsigned long long)b.cycle, ClassName[c], (unsigned long long)grants[c], weighted, 100 * share,
                100 * expected, 100 * Tolerance);
    if (share < expected * (1 - Tolerance) || share > expected * (1 + Tolerance))
      check.fail(b.cycle, format("%s share %.1f%%, expected %.1f%% +-%.0f%% of it", ClassName[c], 100 * share,
                                 100 * expected, 100 * Tolerance));
  }
  std::printf("[%10llu] MEASURE grant ratios high:medium:low %.2f : %.2f : 1, weights %u : %u : %u\n",
              (unsigned long long)b.cycle, grants[3] ? double(grants[1]) / double(grants[3]) : 0.0,
              grants[3] ? double(grants[2]) / double(grants[3]) : 0.0, High + 1, Medium + 1, Low + 1);
  if (grants[0]) check.fail(b.cycle, "an urgent SQ was fetched with nothing rung");

  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "traffic done");
  b.host.on_read = read_observer;
  b.host.on_read_done = nullptr;
  finish(b);
}

// Command rate with 1 us host latency at QD 128 over 16 queues
void test_cmd_rate(Bench& b) {
  Setup s;
  s.queues.clear();
  for (uint16_t q = 1; q <= 16; ++q) s.queues.push_back({q, 32, 32, q, 2});
  if (!bring_up(b, s)) return;
  set_perf_host(b);

  // Host channel whose held cycles leave the measure
  enum class Held { None, R, W };
  struct Pass {
    const char* name;
    unsigned read, write;
    uint32_t nsid;
    Held held;
  };
  const Pass passes[] = {
      {"4 KiB Writes", 0, 100, 2, Held::R},
      {"512-byte Reads and Writes", 50, 50, 1, Held::None},
      {"4 KiB Reads", 100, 0, 2, Held::W},
  };

  // Count W beats of completion bursts in the window, which share the W channel with Read payload
  uint64_t cq_beats = 0;
  auto write_observer = b.host.on_write;
  b.host.on_write = [&, write_observer](uint64_t c, const WriteBurst& burst) {
    write_observer(c, burst);
    if (b.host.window_open() && (burst.id >> 7) == 1) cq_beats += burst.beats;
  };

  for (const Pass& pass : passes) {
    if (!b.ok()) break;
    b.phase(format("%s, QD 128 over 16 queues", pass.name));
    Traffic t;
    for (uint16_t q = 1; q <= 16; ++q) t.queues.push_back(q);
    t.depth = 8;
    t.read = pass.read;
    t.write = pass.write;
    t.nsid = pass.nsid;
    t.min_blocks = t.max_blocks = 1;
    t.lba_span = 1u << 18;
    t.modes = {PtrMode::Prp};
    t.commands = ~0ull;
    Pump pump(b, t);
    pump.run(10000);

    const uint64_t completed = b.driver.stats.completed;
    cq_beats = 0;
    b.host.start_window();
    b.idle.start();
    pump.run(20000);
    b.host.stop_window();
    const uint64_t commands = b.driver.stats.completed - completed;
    // The host data bus of a Write is the R channel, and of a Read the W channel
    const uint64_t held = pass.held == Held::R ? b.host.r_held() : pass.held == Held::W ? b.host.w_held() : 0;
    const uint64_t cycles = b.host.window_cycles() - held;
    const double per_command = commands ? double(cycles) / double(commands) : 1e9;
    if (pass.held == Held::W) {
      std::printf("[%10llu] MEASURE command rate, %s: %llu completions over %llu %s, one per %.1f cycles, target 128 "
                  "(W beats %llu, of them %llu in completion bursts; R beats %llu)\n",
                  (unsigned long long)b.cycle, pass.name, (unsigned long long)commands, (unsigned long long)cycles,
                  "cycles not held back by the host", per_command, (unsigned long long)b.host.w_beats(),
                  (unsigned long long)cq_beats, (unsigned long long)b.host.r_beats());
    } else {
      std::printf("[%10llu] MEASURE command rate, %s: %llu completions over %llu %s, one per %.1f cycles, target 128 "
                  "(R beats %llu)\n",
                  (unsigned long long)b.cycle, pass.name, (unsigned long long)commands, (unsigned long long)cycles,
                  pass.held == Held::R ? "cycles not held back by the host" : "cycles", per_command,
                  (unsigned long long)b.host.r_beats());
    }
    // Say where the idle cycles of the measured channel went
    if (pass.held != Held::None) {
      const bool r_channel = pass.held == Held::R;
      if (b.have_probes)
        b.idle.report(b.cycle, r_channel, cycles, r_channel ? b.host.r_beats() : b.host.w_beats());
      else
        Checker::get().fail(b.cycle, "no idle cause probes in this model, breakdown not measured");
    }
    if (per_command > 128.0)
      Checker::get().fail(b.cycle, format("%s: one command per %.1f cycles, slower than one per 128", pass.name,
                                          per_command));
    pump.traffic().commands = pump.submitted();
    b.run_until([&] { return b.driver.outstanding() == 0; }, 2000000, "drain");
  }
  b.host.on_write = write_observer;
  finish(b);
}

}  // namespace kh
