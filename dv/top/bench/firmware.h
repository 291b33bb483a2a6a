// Firmware responder on APB
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "bench_core.h"
#include "driver.h"
#include "host_mem.h"
#include "kh_tlm.h"
#include "ports.h"

namespace kh {

// Firmware window registers: the window is in address bits 15:12
namespace fwreg {
// kh_regs, window 0
constexpr uint16_t FwIrqStatus = 0x0004;
constexpr uint16_t FwIrqEnable = 0x0008;
constexpr uint16_t CtrlAck = 0x000C;
constexpr uint16_t CtrlStatus = 0x0010;
constexpr uint16_t QopQid = 0x0020;
constexpr uint16_t QopBaseLo = 0x0024;
constexpr uint16_t QopBaseHi = 0x0028;
constexpr uint16_t QopSize = 0x002C;
constexpr uint16_t QopAttr = 0x0030;
constexpr uint16_t QopCmd = 0x0034;
constexpr uint16_t QopStatus = 0x0038;
constexpr uint16_t DbEvt = 0x0040;
constexpr uint16_t DbEvtValue = 0x0044;
constexpr uint16_t DbEvtPop = 0x0048;
// kh_pm, window 7
constexpr uint16_t PmStatus = 0x7000;
constexpr uint16_t PmCtrl = 0x7004;
constexpr uint16_t ResetAck = 0x7008;
constexpr uint16_t TbPrescale = 0x700C;
// kh_cmdctx, window 1
constexpr uint16_t MboxStatus = 0x1000;
constexpr uint16_t MboxHead = 0x1004;
constexpr uint16_t MboxPop = 0x1008;
constexpr uint16_t CtxEpoch = 0x100C;
constexpr uint16_t CplTag = 0x1010;
constexpr uint16_t CplDw0 = 0x1014;
constexpr uint16_t CplStatus = 0x1018;
constexpr uint16_t CplGo = 0x101C;
constexpr uint16_t XferCtrl = 0x1020;
constexpr uint16_t XferLen = 0x1024;
constexpr uint16_t XferGo = 0x1028;
constexpr uint16_t XferEvt = 0x102C;
constexpr uint16_t XferEvtPop = 0x1030;
constexpr uint16_t AbortId = 0x1034;
constexpr uint16_t AbortGo = 0x1038;
constexpr uint16_t AbortResult = 0x103C;
constexpr uint16_t CtxOpStatus = 0x1040;
constexpr uint16_t Mdts = 0x1048;
inline uint16_t ns_size_lo(unsigned n) { return uint16_t(0x1080 + 0x10 * n); }
inline uint16_t ns_size_hi(unsigned n) { return uint16_t(0x1084 + 0x10 * n); }
inline uint16_t ns_fmt(unsigned n) { return uint16_t(0x1088 + 0x10 * n); }
inline uint16_t mbox_entry(unsigned w) { return uint16_t(0x1100 + 4 * w); }
// kh_sqarb, window 2
constexpr uint16_t SqCtrl = 0x2000;
constexpr uint16_t SqArb = 0x2004;
constexpr uint16_t SqStatus = 0x2008;
constexpr uint16_t SqEvent = 0x200C;
constexpr uint16_t SqEventPop = 0x2010;
constexpr uint16_t SqResume = 0x2014;
inline uint16_t sq_inflight(unsigned q) { return uint16_t(0x2400 + 4 * q); }
// kh_buf, window 3
constexpr uint16_t BufEpoch = 0x3000;
constexpr uint16_t SlotOp = 0x3004;
constexpr uint16_t BeatOp = 0x3008;
constexpr uint16_t BufOpStatus = 0x300C;
constexpr uint16_t CntCtrl = 0x301C;
constexpr uint16_t BankSel = 0x3020;
constexpr uint16_t MetaSel = 0x3024;
constexpr uint16_t PayloadWr = 0x3028;
constexpr uint16_t PayloadRd = 0x302C;
inline uint16_t stage(unsigned n) { return uint16_t(0x3040 + 4 * n); }
// kh_cpl, window 5
constexpr uint16_t CplUnitStatus = 0x5000;
constexpr uint16_t CplEvent = 0x5004;
constexpr uint16_t CplEventPop = 0x5008;
constexpr uint16_t CplResume = 0x500C;
// kh_irq, window 6
constexpr uint16_t IrqCoalesce = 0x6000;
constexpr uint16_t IrqMsgCount = 0x6004;
inline uint16_t irq_cd(unsigned word) { return uint16_t(0x6010 + 4 * word); }
constexpr uint16_t IrqStatus = 0x6040;
constexpr uint16_t IrqEvent = 0x6044;
}  // namespace fwreg

struct AdminEntry {
  uint16_t tag = 0;
  std::array<uint32_t, 16> dw{};
};

class Firmware {
 public:
  Firmware(ApbMaster& apb, Driver& driver, HostMemory& host, Model& model)
      : apb_(apb), driver_(driver), host_(host), model_(model) {}

  bool accept_enable = true;
  uint32_t poll_interval = 64;
  // Leave a shutdown event unanswered; the test writes the shutdown complete bit itself
  bool hold_shutdown = false;

  // What firmware has seen and done
  unsigned enable_events = 0;
  unsigned reset_events = 0;
  unsigned doorbell_events = 0;
  unsigned fetch_halts = 0;
  unsigned shutdown_events = 0;
  std::vector<uint32_t> fetch_halt_log;  // EVENT of every fetch halt
  unsigned cq_halts = 0;
  unsigned cq_drops = 0;
  unsigned admin_served = 0;
  unsigned aer_held = 0;
  std::vector<uint8_t> identify_data;  // last Identify data sent to the host
  std::vector<uint32_t> doorbell_event_log;  // DB_EVT of every refused doorbell
  std::vector<uint32_t> xfer_status_log;  // status field of every XFER_EVT

  void step(uint64_t cycle, bool irq);
  void reset();
  bool idle() const { return !serving_ && later_.empty() && apb_.idle(); }
  // Tags of the Asynchronous Event Requests firmware holds
  std::vector<uint16_t> held_aer_tags() const {
    std::vector<uint16_t> tags;
    for (const AdminEntry& entry : aer_) tags.push_back(entry.tag);
    return tags;
  }

  // Settings
  bool set_namespaces();
  void set_arbitration(bool wrr, unsigned burst, unsigned low, unsigned medium, unsigned high);
  void set_coalescing(unsigned threshold_0s_based, unsigned time_ticks);
  void set_coalescing_disabled(const std::vector<bool>& disabled);
  void read_message_count(std::function<void(uint32_t)> done);
  void read_inflight(unsigned sq, std::function<void(uint32_t)> done);
  // Bank selects and the payload minimum (one write and one read per payload beat)
  bool read_bank_counters(std::function<void(uint64_t selects, uint64_t payload)> done);

 private:
  void later(uint64_t delay, std::function<void()> action) { later_.push_back({now_ + delay, std::move(action)}); }
  void poll_until(uint16_t address, std::function<bool(uint32_t)> ready, std::function<void(uint32_t)> then);
  void fetch_entry();
  void serve(const AdminEntry& entry);
  void complete(const AdminEntry& entry, uint32_t dw0, Status status);
  void identify(const AdminEntry& entry);
  void host_to_slot(const AdminEntry& entry);
  void queue_op(const AdminEntry& entry, uint32_t command, uint32_t attributes);
  void report_event(uint32_t dw0);
  void fill_beat(unsigned slot, unsigned beat, const AdminEntry& entry);

  ApbMaster& apb_;
  Driver& driver_;
  HostMemory& host_;
  Model& model_;
  uint64_t now_ = 0;
  uint64_t next_poll_ = 0;
  bool polling_ = false;
  bool serving_ = false;
  bool configured_ = false;
  bool draining_ = false;  // the last PM_STATUS read showed a drain
  std::deque<uint32_t> events_;  // asynchronous events waiting for a held AER
  uint8_t ctx_epoch_ = 0;
  uint8_t buf_epoch_ = 0;
  std::vector<std::pair<uint64_t, std::function<void()>>> later_;
  std::deque<AdminEntry> aer_;
};

}  // namespace kh
