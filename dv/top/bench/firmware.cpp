// Firmware responder on APB

#include "firmware.h"

#include <algorithm>

namespace kh {

void Firmware::reset() {
  polling_ = false;
  serving_ = false;
  configured_ = false;
  events_.clear();
  next_poll_ = 0;
  later_.clear();
  aer_.clear();
  draining_ = false;
}

void Firmware::poll_until(uint16_t address, std::function<bool(uint32_t)> ready, std::function<void(uint32_t)> then) {
  apb_.read(address, [this, address, ready, then](uint64_t, uint32_t value, bool) {
    if (ready(value)) {
      then(value);
    } else {
      later(16, [this, address, ready, then] { poll_until(address, ready, then); });
    }
  });
}

void Firmware::step(uint64_t cycle, bool irq) {
  now_ = cycle;
  for (size_t i = 0; i < later_.size();) {
    if (later_[i].first <= cycle) {
      auto action = std::move(later_[i].second);
      later_.erase(later_.begin() + long(i));
      action();
    } else {
      ++i;
    }
  }
  if (polling_ || serving_ || !apb_.idle()) return;

  // Report a queued event on a held Asynchronous Event Request
  if (!events_.empty() && !aer_.empty()) {
    serving_ = true;
    const AdminEntry entry = aer_.front();
    aer_.pop_front();
    const uint32_t dw0 = events_.front();
    events_.pop_front();
    complete(entry, dw0, st::Success);
    return;
  }
  if (!irq && cycle < next_poll_) return;
  next_poll_ = cycle + poll_interval;
  polling_ = true;

  if (!configured_) {
    configured_ = true;
    apb_.write(fwreg::FwIrqEnable, 0xFE0F);
  }

  // Controller events: enable, shutdown, refused doorbells
  apb_.read(fwreg::FwIrqStatus, [this](uint64_t c, uint32_t value, bool error) {
    if (error) Checker::get().fail(c, "firmware: PSLVERR on FW_IRQ_STATUS");
    if (value & 1) {
      ++enable_events;
      apb_.write(fwreg::FwIrqStatus, 1);
      apb_.write(fwreg::CtrlAck, accept_enable ? 1 : 2);
    }
    if (value & 2) {
      ++shutdown_events;
      apb_.write(fwreg::FwIrqStatus, 2);
      if (!hold_shutdown) apb_.write(fwreg::CtrlAck, 4);
    }
    if (value & 4) {
      apb_.read(fwreg::DbEvt, [this](uint64_t, uint32_t event, bool) {
        if (!(event >> 31)) return;
        ++doorbell_events;
        doorbell_event_log.push_back(event);
        apb_.write(fwreg::DbEvtPop, 1);
        // Error status event: 00h invalid doorbell register, 01h invalid doorbell value
        const unsigned kind = std::max((event >> 8) & 3, (event >> 10) & 3);
        report_event((kind == 1 ? 0x00u : 0x01u) << 8 | (0x01u << 16));
      });
    }
    if (value & 8) apb_.write(fwreg::FwIrqStatus, 8);
  });

  // Reset events from kh_pm
  apb_.read(fwreg::PmStatus, [this](uint64_t, uint32_t value, bool) {
    draining_ = (value & 0x0C) != 0 || ((value >> 8) & 7) != 0;
    if ((value >> 3) & 1) {
      ++reset_events;
      apb_.write(fwreg::ResetAck, 1);
      aer_.clear();
      events_.clear();
    }
  });

  // Halt events of the fetch and completion units
  apb_.read(fwreg::SqEvent, [this](uint64_t c, uint32_t value, bool error) {
    // A clear that meets the read ends it with PSLVERR, and the next poll repeats it
    if (error && !draining_) Checker::get().fail(c, "firmware: PSLVERR on the kh_sqarb EVENT register");
    if (error) return;
    if (value >> 31) {
      ++fetch_halts;
      fetch_halt_log.push_back(value);
      apb_.write(fwreg::SqEventPop, 1);
    }
  });
  apb_.read(fwreg::CplEvent, [this](uint64_t c, uint32_t value, bool error) {
    if (error && !draining_) Checker::get().fail(c, "firmware: PSLVERR on the kh_cpl EVENT register");
    if (error) return;
    if (value >> 31) {
      // Bit 8: a completion dropped for a CQ that does not exist, else a write error halt
      if (value & 0x100)
        ++cq_drops;
      else
        ++cq_halts;
      apb_.write(fwreg::CplEventPop, 1);
    }
  });

  // Admin mailbox
  apb_.read(fwreg::MboxStatus, [this](uint64_t, uint32_t value, bool) {
    polling_ = false;
    if (value & 1) {
      serving_ = true;
      fetch_entry();
    }
  });
}

void Firmware::fetch_entry() {
  auto entry = std::make_shared<AdminEntry>();
  apb_.read(fwreg::CtxEpoch, [this](uint64_t, uint32_t value, bool) { ctx_epoch_ = uint8_t(value); });
  apb_.read(fwreg::MboxHead, [entry](uint64_t c, uint32_t value, bool) {
    if (!(value >> 31)) Checker::get().fail(c, "firmware: MBOX_HEAD not valid while MBOX_STATUS shows an entry");
    entry->tag = value & 0x1FF;
    if (((value >> 16) & 0xFF) != 0) Checker::get().fail(c, format("firmware: admin entry from SQ %u", (value >> 16) & 0xFF));
  });
  for (unsigned w = 0; w < 16; ++w) {
    apb_.read(fwreg::mbox_entry(w), [entry, w](uint64_t, uint32_t value, bool) { entry->dw[w] = value; });
  }
  apb_.write(fwreg::MboxPop, 1, [this, entry](uint64_t, uint32_t, bool) {
    ++admin_served;
    serve(*entry);
  });
}

void Firmware::complete(const AdminEntry& entry, uint32_t dw0, Status status) {
  apb_.write(fwreg::CplTag, entry.tag);
  apb_.write(fwreg::CplDw0, dw0);
  apb_.write(fwreg::CplStatus, status.sc | (uint32_t(status.sct & 7) << 8));
  apb_.write(fwreg::CplGo, ctx_epoch_);
  apb_.read(fwreg::CtxOpStatus, [this, entry](uint64_t c, uint32_t value, bool) {
    if (value & 0x09) {
      Checker::get().fail(c, format("firmware: completion of admin tag %u refused, OP_STATUS %02x", entry.tag, value));
      apb_.write(fwreg::CtxOpStatus, value);
    }
    serving_ = false;
  });
}

void Firmware::serve(const AdminEntry& entry) {
  const uint8_t opcode = uint8_t(entry.dw[0]);
  const uint32_t cdw10 = entry.dw[10];
  const uint32_t cdw11 = entry.dw[11];
  switch (opcode) {
    case AdmIdentify:
      identify(entry);
      return;
    case AdmHostToSlot:
      host_to_slot(entry);
      return;
    case AdmSetFeatures: {
      const uint8_t fid = uint8_t(cdw10);
      if (fid == 0x01) {
        apb_.write(fwreg::SqArb, cdw11);
      } else if (fid == 0x07) {
        complete(entry, (127u << 16) | 127u, st::Success);
        return;
      } else if (fid == 0x08) {
        set_coalescing(cdw11 & 0xFF, ((cdw11 >> 8) & 0xFF) * 100);
      } else if (fid == 0x09) {
        const unsigned vector = cdw11 & 0xFFFF;
        const bool disable = (cdw11 >> 16) & 1;
        apb_.read(fwreg::irq_cd(vector / 32), [this, vector, disable](uint64_t, uint32_t value, bool) {
          const uint32_t bit = 1u << (vector % 32);
          apb_.write(fwreg::irq_cd(vector / 32), disable ? value | bit : value & ~bit);
        });
      } else {
        complete(entry, 0, st::InvalidField);
        return;
      }
      complete(entry, 0, st::Success);
      return;
    }
    case AdmAbort:
      apb_.write(fwreg::AbortId, (cdw10 & 0xFF) | (cdw10 & 0xFFFF0000u));
      apb_.write(fwreg::AbortGo, ctx_epoch_);
      poll_until(fwreg::AbortResult, [](uint32_t v) { return (v & 1) && !(v & 2); },
                 [this, entry](uint32_t v) { complete(entry, (v >> 2) & 1, st::Success); });
      return;
    case AdmAer:
      // Held until an event is to be reported
      ++aer_held;
      if (!events_.empty()) {
        const uint32_t dw0 = events_.front();
        events_.pop_front();
        complete(entry, dw0, st::Success);
      } else {
        aer_.push_back(entry);
        serving_ = false;
      }
      return;
    case AdmCreateCq:
      // QOP_ATTR carries 8 bits of the vector, so a larger one is refused here
      if ((cdw11 >> 16) > 0xFF) {
        complete(entry, 0, Status{1, 0x08});
        return;
      }
      queue_op(entry, 3, ((cdw11 >> 16) & 0xFF) << 8 | ((cdw11 >> 1) & 1) << 16);
      return;
    case AdmCreateSq:
      queue_op(entry, 1, ((cdw11 >> 16) & 0xFF) | ((cdw11 >> 1) & 3) << 17);
      return;
    case AdmDeleteCq:
      queue_op(entry, 4, 0);
      return;
    case AdmDeleteSq:
      queue_op(entry, 2, 0);
      return;
    default:
      complete(entry, 0, st::InvalidOpcode);
      return;
  }
}

// Queue create and delete through the kh_regs queue operations
void Firmware::queue_op(const AdminEntry& entry, uint32_t command, uint32_t attributes) {
  const uint32_t qid = entry.dw[10] & 0xFFFF;
  const uint32_t size = entry.dw[10] >> 16;
  if (qid == 0 || qid > 128) {
    complete(entry, 0, Status{1, 0x01});
    return;
  }
  apb_.write(fwreg::QopQid, qid);
  apb_.write(fwreg::QopBaseLo, entry.dw[6] & ~0xFFFu);
  apb_.write(fwreg::QopBaseHi, entry.dw[7]);
  apb_.write(fwreg::QopSize, size);
  apb_.write(fwreg::QopAttr, attributes);
  apb_.write(fwreg::QopCmd, command);
  poll_until(fwreg::QopStatus, [](uint32_t v) { return !(v & 1); }, [this, entry, command, qid](uint32_t v) {
    if (v & 2) {
      // QOP_STATUS reason: 1 busy, 2 queue identifier, 3 CQ missing, 4 interrupt vector, 5 SQ still bound
      const uint32_t reason = (v >> 4) & 7;
      const Status refused[] = {Status{1, 0x01}, st::InternalError, Status{1, 0x01}, Status{1, 0x00},
                                Status{1, 0x08}, Status{1, 0x0C}, st::InternalError, st::InternalError};
      complete(entry, 0, refused[reason]);
      return;
    }
    if (command != 2) {
      complete(entry, 0, st::Success);
      return;
    }
    // Delete SQ completes when no command of the SQ is in flight
    poll_until(fwreg::sq_inflight(qid), [](uint32_t n) { return (n & 0x3FF) == 0; },
               [this, entry](uint32_t) { complete(entry, 0, st::Success); });
  });
}

void Firmware::report_event(uint32_t dw0) { events_.push_back(dw0); }

// Identify: fill a firmware slot through the staging register and move it to the host
void Firmware::identify(const AdminEntry& entry) {
  const uint8_t cns = uint8_t(entry.dw[10]);
  const uint32_t nsid = entry.dw[1];
  identify_data.assign(4096, 0);
  for (unsigned i = 0; i < 4096; ++i) identify_data[i] = uint8_t(i * 7 + cns * 13 + nsid);
  if (cns == 0 && nsid >= 1 && nsid <= 8) {
    const NsFormat& f = model_.config().ns[nsid - 1];
    for (int i = 0; i < 8; ++i) {
      identify_data[i] = uint8_t(f.size_blocks >> (8 * i));
      identify_data[8 + i] = uint8_t(f.size_blocks >> (8 * i));
      identify_data[16 + i] = uint8_t(f.size_blocks >> (8 * i));
    }
  }
  if (cns == 1) identify_data[77] = 7;  // MDTS, 512 KiB

  auto allocate = std::make_shared<std::function<void()>>();
  *allocate = [this, entry, allocate] {
    apb_.write(fwreg::SlotOp, (uint32_t(buf_epoch_) << 24) | (1u << 20) | (uint32_t(entry.tag) << 10));
    poll_until(fwreg::BufOpStatus, [](uint32_t v) { return !(v & 1); }, [this, entry, allocate](uint32_t v) {
      if (v & 2) {
        later(200, *allocate);
        return;
      }
      fill_beat((v >> 8) & 0x7F, 0, entry);
    });
  };
  apb_.read(fwreg::BufEpoch, [this, allocate](uint64_t, uint32_t value, bool) {
    buf_epoch_ = uint8_t(value);
    (*allocate)();
  });
}

// Vendor command C1h: move CDW10 bytes from the host into a firmware slot, or with CDW11 bit 0 set into the slot
// next to it, which this tag does not own. The completion carries the status of XFER_EVT.
void Firmware::host_to_slot(const AdminEntry& entry) {
  const uint32_t bytes = entry.dw[10];
  const bool foreign = entry.dw[11] & 1;
  auto allocate = std::make_shared<std::function<void()>>();
  *allocate = [this, entry, allocate, bytes, foreign] {
    apb_.write(fwreg::SlotOp, (uint32_t(buf_epoch_) << 24) | (1u << 20) | (uint32_t(entry.tag) << 10));
    poll_until(fwreg::BufOpStatus, [](uint32_t v) { return !(v & 1); },
               [this, entry, allocate, bytes, foreign](uint32_t v) {
                 if (v & 2) {
                   later(200, *allocate);
                   return;
                 }
                 const unsigned slot = (v >> 8) & 0x7F;
                 const unsigned target = foreign ? (slot ^ 1u) : slot;
                 apb_.write(fwreg::XferCtrl, entry.tag | (uint32_t(target) << 16));
                 apb_.write(fwreg::XferLen, bytes);
                 apb_.write(fwreg::XferGo, ctx_epoch_);
                 poll_until(fwreg::XferEvt, [](uint32_t e) { return (e >> 31) != 0; },
                            [this, entry, slot](uint32_t e) {
                              apb_.write(fwreg::XferEvtPop, 1);
                              const uint32_t status = (e >> 16) & 0x7FFF;
                              xfer_status_log.push_back(status);
                              apb_.write(fwreg::SlotOp, (uint32_t(buf_epoch_) << 24) | (2u << 20) |
                                                            (uint32_t(entry.tag) << 10) | slot);
                              complete(entry, 0, Status{uint8_t((status >> 8) & 7), uint8_t(status & 0xFF)});
                            });
               });
  };
  apb_.read(fwreg::BufEpoch, [this, allocate](uint64_t, uint32_t value, bool) {
    buf_epoch_ = uint8_t(value);
    (*allocate)();
  });
}

void Firmware::fill_beat(unsigned slot, unsigned beat, const AdminEntry& entry) {
  if (beat == 128) {
    // Transfer to the host against the command's own pointers
    apb_.write(fwreg::XferCtrl, entry.tag | (uint32_t(slot) << 16) | (1u << 24));
    apb_.write(fwreg::XferLen, 4096);
    apb_.write(fwreg::XferGo, ctx_epoch_);
    poll_until(fwreg::XferEvt, [](uint32_t v) { return (v >> 31) != 0; }, [this, slot, entry](uint32_t v) {
      apb_.write(fwreg::XferEvtPop, 1);
      const uint32_t status = (v >> 16) & 0x7FFF;
      xfer_status_log.push_back(status);
      if ((v & 0x1FF) != entry.tag)
        Checker::get().fail(now_, format("firmware: transfer event for tag %u, expected %u", v & 0x1FF, entry.tag));
      apb_.write(fwreg::SlotOp, (uint32_t(buf_epoch_) << 24) | (2u << 20) | (uint32_t(entry.tag) << 10) | slot);
      complete(entry, 0, status ? st::DataTransferError : st::Success);
    });
    return;
  }
  for (unsigned w = 0; w < 8; ++w) {
    uint32_t word = 0;
    for (unsigned i = 0; i < 4; ++i) word |= uint32_t(identify_data[32 * beat + 4 * w + i]) << (8 * i);
    apb_.write(fwreg::stage(w), word);
  }
  apb_.write(fwreg::BeatOp, (uint32_t(buf_epoch_) << 24) | (1u << 20) | (uint32_t(slot) << 7) | beat);
  poll_until(fwreg::BufOpStatus, [](uint32_t v) { return !(v & 1); }, [this, slot, beat, entry](uint32_t v) {
    if (v & 2) Checker::get().fail(now_, format("firmware: beat %u of slot %u refused", beat, slot));
    fill_beat(slot, beat + 1, entry);
  });
}

bool Firmware::set_namespaces() {
  for (unsigned n = 0; n < model_.config().namespaces; ++n) {
    const NsFormat& f = model_.config().ns[n];
    apb_.write(fwreg::ns_size_lo(n), uint32_t(f.size_blocks));
    apb_.write(fwreg::ns_size_hi(n), uint32_t(f.size_blocks >> 32));
    // NS_FMT: 0 valid, 1 PI first, 3:2 PI type, 4 eight bytes of metadata, 5 4096-byte blocks
    const uint32_t format_bits = uint32_t(f.valid) | (uint32_t(f.pi_type & 3) << 2) |
                                 (uint32_t(f.meta_bytes == 8) << 4) | (uint32_t(f.lba_bytes == 4096) << 5);
    apb_.write(fwreg::ns_fmt(n), format_bits);
    apb_.read(fwreg::CtxOpStatus, [n, format_bits](uint64_t c, uint32_t value, bool) {
      if (value & 0x40)
        Checker::get().fail(c, format("firmware: NS_FMT(%u) = %08x refused (OP_STATUS %02x)", n, format_bits, value));
    });
    apb_.write(fwreg::CtxOpStatus, 0x40);
  }
  apb_.write(fwreg::Mdts, 7);
  return true;
}

void Firmware::set_arbitration(bool wrr, unsigned burst, unsigned low, unsigned medium, unsigned high) {
  apb_.write(fwreg::SqCtrl, wrr ? 1 : 0);
  apb_.write(fwreg::SqArb, (burst & 7) | ((low & 0xFF) << 8) | ((medium & 0xFF) << 16) | ((high & 0xFF) << 24));
}

void Firmware::set_coalescing(unsigned threshold_0s_based, unsigned time_ticks) {
  apb_.write(fwreg::IrqCoalesce, (threshold_0s_based & 0xFF) | ((time_ticks & 0x7FFF) << 16));
}

void Firmware::set_coalescing_disabled(const std::vector<bool>& disabled) {
  for (unsigned word = 0; word < 5; ++word) {
    uint32_t value = 0;
    for (unsigned bit = 0; bit < 32; ++bit) {
      const unsigned v = 32 * word + bit;
      if (v < disabled.size() && disabled[v]) value |= 1u << bit;
    }
    apb_.write(fwreg::irq_cd(word), value);
  }
}

void Firmware::read_message_count(std::function<void(uint32_t)> done) {
  apb_.read(fwreg::IrqMsgCount, [done](uint64_t, uint32_t value, bool) { done(value); });
}

void Firmware::read_inflight(unsigned sq, std::function<void(uint32_t)> done) {
  apb_.read(fwreg::sq_inflight(sq), [done](uint64_t, uint32_t value, bool) { done(value & 0x3FF); });
}

bool Firmware::read_bank_counters(std::function<void(uint64_t, uint64_t)> done) {
  auto values = std::make_shared<std::array<uint32_t, 4>>();
  const uint16_t addresses[4] = {fwreg::BankSel, fwreg::MetaSel, fwreg::PayloadWr, fwreg::PayloadRd};
  for (int i = 0; i < 4; ++i) {
    apb_.read(addresses[i], [values, i, done](uint64_t, uint32_t value, bool) {
      (*values)[i] = value;
      if (i == 3) done(uint64_t((*values)[0]) + (*values)[1], 2 * (uint64_t((*values)[2]) + (*values)[3]));
    });
  }
  return true;
}

}  // namespace kh
