// Firmware slot allocations beside host traffic

#include "top_common.h"

namespace kh {
namespace {

constexpr uint16_t BufClassCount = 0x3010;
constexpr unsigned Rounds = 300;
constexpr uint32_t OwnerTag = 0x1F0;
constexpr uint32_t SlotStateFwOwned = 5;

inline uint16_t slot_state(unsigned slot) { return uint16_t(0x3200 + 4 * slot); }

// Run one window access while the traffic keeps going
bool window_access(Pump& pump, Bench& b, bool write, uint16_t address, uint32_t value, uint32_t* data) {
  bool done = false;
  bool error = false;
  auto finish = [&](uint64_t, uint32_t v, bool e) {
    if (data) *data = v;
    error = e;
    done = true;
  };
  if (write) {
    b.apb.write(address, value, finish);
  } else {
    b.apb.read(address, finish);
  }
  if (!pump.run_until([&] { return done; }, 20000, "APB access")) return false;
  if (error) {
    Checker::get().fail(b.cycle, format("APB %s of %04x answered PSLVERR", write ? "write" : "read", address));
    return false;
  }
  return true;
}

// Write SLOT_OP and poll OP_STATUS until busy clears
bool slot_command(Pump& pump, Bench& b, uint32_t command, uint32_t* status) {
  if (!window_access(pump, b, true, fwreg::SlotOp, command, nullptr)) return false;
  do {
    if (!window_access(pump, b, false, fwreg::BufOpStatus, 0, status)) return false;
  } while (*status & 1);
  return true;
}

}  // namespace

// Firmware allocates and frees one slot again and again while Reads and Writes take and return slots on the same
// allocator. Every allocation is under the firmware cap, so none may be refused.
void test_fw_slot_alloc(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  Traffic t;
  t.depth = 16;
  t.commands = 1u << 30;
  t.read = 50;
  t.write = 50;
  t.min_blocks = 1;
  t.max_blocks = 4;
  Pump pump(b, t);
  b.phase("Reads and Writes of 1 to 4 blocks on one queue");
  pump.run(3000);

  b.phase(format("firmware allocates and frees a slot %u times", Rounds));
  unsigned accepted = 0;
  unsigned refused = 0;
  for (unsigned round = 0; round < Rounds && b.ok(); ++round) {
    // Allocate with the current epoch
    uint32_t epoch = 0;
    uint32_t status = 0;
    if (!window_access(pump, b, false, fwreg::BufEpoch, 0, &epoch)) break;
    epoch &= 0xFF;
    const uint32_t head = (epoch << 24) | (OwnerTag << 10);
    if (!slot_command(pump, b, head | (1u << 20), &status)) break;
    if (status & 6) {
      uint32_t classes = 0;
      window_access(pump, b, false, BufClassCount, 0, &classes);
      Checker::get().fail(b.cycle, format("allocation %u refused: OP_STATUS %08x, CLASS_COUNT %08x", round + 1,
                                          status, classes));
      ++refused;
      continue;
    }
    ++accepted;

    // Check the slot as firmware's own, then free it
    const unsigned slot = (status >> 8) & 0x7F;
    uint32_t state = 0;
    if (!window_access(pump, b, false, slot_state(slot), 0, &state)) break;
    if ((state & 7) != SlotStateFwOwned || ((state >> 16) & 0x1FF) != OwnerTag)
      Checker::get().fail(b.cycle, format("allocation %u: SLOT_STATE(%u) %08x, expected FW_OWNED by tag %u",
                                          round + 1, slot, state, OwnerTag));
    if (!slot_command(pump, b, head | (2u << 20) | slot, &status)) break;
    if (status & 6)
      Checker::get().fail(b.cycle, format("free of slot %u refused: OP_STATUS %08x", slot, status));

    // Shift the next allocation against the traffic
    pump.run(b.rng.below(8));
  }
  std::printf("[%10llu] %u allocations accepted, %u refused, %llu commands submitted\n",
              (unsigned long long)b.cycle, accepted, refused, (unsigned long long)pump.submitted());
  if (accepted + refused != Rounds)
    Checker::get().fail(b.cycle, format("only %u of %u allocation rounds ran", accepted + refused, Rounds));

  b.phase("drain the traffic");
  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "all commands complete");
  finish(b);
}

}  // namespace kh
