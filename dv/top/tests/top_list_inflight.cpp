// Errors and aborts while a PRP list or SGL segment read is out

#include <algorithm>
#include <vector>

#include "top_common.h"

namespace kh {
namespace {

// Host reads of one command, data (ARID 00b) and list (ARID 10b), against the AW of its completion entry. The
// command runs alone, so every such read in its window is its own.
class ReadOrder {
 public:
  struct Read {
    uint8_t id;
    uint64_t address;
    unsigned beats;
    uint64_t ar_cycle;
    uint64_t done_cycle;
  };

  explicit ReadOrder(Bench& bench) : b_(bench) {
    previous_read_ = b_.host.on_read;
    previous_done_ = b_.host.on_read_done;
    previous_write_ = b_.host.on_write;
    b_.host.on_read = [this](uint64_t c, uint8_t id, uint64_t a, unsigned n, bool e) {
      if (previous_read_) previous_read_(c, id, a, n, e);
      if (watching_ && (id >> 6) != 1) reads_.push_back({id, a, n, c, 0});
    };
    b_.host.on_read_done = [this](uint64_t c, uint8_t id, uint64_t a) {
      if (previous_done_) previous_done_(c, id, a);
      for (Read& r : reads_) {
        if (r.id == id && r.address == a && r.done_cycle == 0) {
          r.done_cycle = c;
          break;
        }
      }
    };
    b_.host.on_write = [this](uint64_t c, const WriteBurst& burst) {
      if (previous_write_) previous_write_(c, burst);
      if (!watching_ || (burst.id >> 7) == 0) return;
      for (size_t offset = 0; offset + 16 <= burst.data.size(); offset += 16) {
        if (!burst.mask[offset]) continue;
        const Completion entry = Completion::decode(burst.data.data() + offset);
        if (entry.sqid == sqid_ && entry.cid == cid_ && entry_aw_ == 0) entry_aw_ = burst.aw_cycle;
      }
    };
  }

  ~ReadOrder() {
    b_.host.on_read = previous_read_;
    b_.host.on_read_done = previous_done_;
    b_.host.on_write = previous_write_;
  }

  void start(uint16_t sqid, uint16_t cid) {
    reads_.clear();
    sqid_ = sqid;
    cid_ = cid;
    entry_aw_ = 0;
    watching_ = true;
  }

  void stop() { watching_ = false; }

  const std::vector<Read>& reads() const { return reads_; }
  uint64_t entry_aw() const { return entry_aw_; }

  // The first list read of the command, or null
  const Read* first_list() const {
    for (const Read& r : reads_) {
      if ((r.id >> 6) == 2) return &r;
    }
    return nullptr;
  }

  // Wait for every read to end, then require each to have ended before the entry's AW
  void check(const char* what) {
    Checker& check = Checker::get();
    b_.run_until(
        [&] {
          for (const Read& r : reads_) {
            if (r.done_cycle == 0) return false;
          }
          return true;
        },
        20000, "last beats of the command's reads");
    watching_ = false;
    if (entry_aw_ == 0) {
      check.fail(b_.cycle, format("%s: no completion entry of CID %u seen on the bus", what, cid_));
      return;
    }
    unsigned lists = 0;
    uint64_t last_beat = 0;
    for (const Read& r : reads_) {
      lists += (r.id >> 6) == 2;
      last_beat = std::max(last_beat, r.done_cycle);
      if (r.done_cycle == 0 || r.done_cycle >= entry_aw_) {
        check.fail(b_.cycle, format("%s: %s read id %02x at %llx (AR at %llu) ended at %llu, after the completion "
                                    "AW at %llu",
                                    what, (r.id >> 6) == 2 ? "list" : "data", r.id, (unsigned long long)r.address,
                                    (unsigned long long)r.ar_cycle, (unsigned long long)r.done_cycle,
                                    (unsigned long long)entry_aw_));
      }
    }
    if (lists == 0) check.fail(b_.cycle, format("%s: the command issued no list read", what));
    std::printf("[%10llu] %s: %zu reads (%u list), last R beat at %llu, completion AW at %llu\n",
                (unsigned long long)b_.cycle, what, reads_.size(), lists, (unsigned long long)last_beat,
                (unsigned long long)entry_aw_);
  }

 private:
  Bench& b_;
  std::function<void(uint64_t, uint8_t, uint64_t, unsigned, bool)> previous_read_;
  std::function<void(uint64_t, uint8_t, uint64_t)> previous_done_;
  std::function<void(uint64_t, const WriteBurst&)> previous_write_;
  std::vector<Read> reads_;
  bool watching_ = false;
  uint16_t sqid_ = 0;
  uint16_t cid_ = 0;
  uint64_t entry_aw_ = 0;
};

// A Read or Write of 512-byte blocks on namespace 1 through PRPs: PRP1 page aligned and PRP2 a list at the start
// of its page
Pending list_command(Bench& b, uint8_t opcode, uint64_t slba, uint32_t blocks) {
  Pending p;
  Command& c = p.command;
  c.opcode = opcode;
  c.nsid = 1;
  c.slba = slba;
  c.nlb = uint16_t(blocks - 1);
  c.cid = b.driver.next_cid();
  b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::Prp, opcode == OpRead);
  if (opcode == OpWrite) b.driver.fill_write_stream(p);
  return p;
}

// A Read through two SGL segments: the first holds a 4 KiB data block and a Last Segment descriptor, the second
// the remaining data blocks of 4 KiB. Returns the page of the second segment.
uint64_t sgl_command(Bench& b, Pending& p, uint64_t slba, uint32_t blocks) {
  Command& c = p.command;
  c.opcode = OpRead;
  c.nsid = 1;
  c.slba = slba;
  c.nlb = uint16_t(blocks - 1);
  c.cid = b.driver.next_cid();
  c.psdt = 1;
  const uint32_t pieces = blocks * 512 / 4096;
  std::vector<uint64_t> data;
  for (uint32_t k = 0; k < pieces; ++k) {
    data.push_back(b.driver.alloc_page());
    p.pages.push_back(data.back());
    p.owned.push_back({data.back(), 4096});
  }
  const uint64_t first = b.driver.alloc_page();
  const uint64_t second = b.driver.alloc_page();
  p.pages.push_back(first);
  p.pages.push_back(second);
  constexpr uint64_t DataBlock = 0, Segment = 0x20ull << 56, LastSegment = 0x30ull << 56;
  b.host.write_u64(first, data[0]);
  b.host.write_u64(first + 8, 4096 | DataBlock);
  b.host.write_u64(first + 16, second);
  b.host.write_u64(first + 24, uint64_t(16 * (pieces - 1)) | LastSegment);
  for (uint32_t k = 1; k < pieces; ++k) {
    b.host.write_u64(second + 16 * (k - 1), data[k]);
    b.host.write_u64(second + 16 * (k - 1) + 8, 4096 | DataBlock);
  }
  c.dptr1 = first;
  c.dptr2 = 32 | Segment;
  return second;
}

// Submit on SQ 1, wait for the completion and require its status, and DNR clear where the specification says so
void run_alone(Bench& b, Pending p, const Status& expected, bool dnr_clear, const char* what) {
  bool done = false;
  Completion got{};
  const uint16_t cid = p.command.cid;
  p.done = [&](const Completion& c) {
    got = c;
    done = true;
  };
  b.driver.submit(1, std::move(p));
  b.run_until([&] { return done; }, 200000, what);
  Checker& check = Checker::get();
  if (!done) {
    check.fail(b.cycle, format("%s, CID %u: no completion", what, cid));
  } else if (got.status != expected || (dnr_clear && got.dnr)) {
    check.fail(b.cycle, format("%s, CID %u: status %s DNR %d, expected %s%s", what, cid, got.status.text().c_str(),
                               got.dnr, expected.text().c_str(), dnr_clear ? " DNR 0" : ""));
  } else {
    std::printf("[%10llu] %s: %s, DNR %d\n", (unsigned long long)b.cycle, what, got.status.text().c_str(), got.dnr);
  }
}

// Media latency by chunk: chunk 0 first, the failing chunk once the list read is out
void time_media(Bench& b, uint64_t slba, unsigned failing) {
  b.backend.latency = [slba, failing](const MediaRequest& r) -> uint32_t {
    if (r.lba < slba) return 200;
    const uint64_t chunk = (r.lba - slba) / 8;
    if (chunk == 0) return 150;
    return chunk == failing ? 700 : 300;
  };
}

// Clean PRP list traffic on the same walkers afterwards
void clean_list_traffic(Bench& b) {
  b.host.shape_read = nullptr;
  b.backend.latency = nullptr;
  b.backend.errors.clear();
  b.host.errors.clear();
  Traffic lists;
  lists.min_blocks = 24;
  lists.modes = {PtrMode::Prp, PtrMode::PrpOffset, PtrMode::PrpChain};
  clean_traffic(b, "clean PRP list traffic afterwards, no walker, tag or slot lost", 40, 8, 96, lists);
}

// Read through a list or a segment whose read is slow, with a media error on chunk 1, 2 or 3
void media_error_cases(Bench& b, bool sgl) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 100;
  ReadOrder order(b);
  Checker& check = Checker::get();
  for (unsigned failing = 1; failing <= 3 && b.ok(); ++failing) {
    const uint64_t slba = 20000 + 1000 * failing;
    b.phase(format("Read of 80 blocks, %s read of 1500 cycles, unrecovered read error on chunk %u",
                   sgl ? "SGL segment" : "PRP list", failing));
    Pending p;
    uint64_t slow_page = 0;
    if (sgl) {
      slow_page = sgl_command(b, p, slba, 80);
    } else {
      p = list_command(b, OpRead, slba, 80);
      slow_page = p.command.dptr2 & ~uint64_t(0xFFF);
    }
    b.host.shape_read = [slow_page](uint8_t id, uint64_t address, unsigned, ReadShape& shape) {
      if ((id >> 6) == 2 && (address & ~uint64_t(0xFFF)) == slow_page) shape.delay = 1400;
    };
    time_media(b, slba, failing);
    b.backend.errors = {{OpRead, 0, slba + 8 * failing, slba + 8 * failing + 7, 0x02}};

    // Note whether the failing status came back while a slow read was out
    bool status_inside = false;
    auto previous_status = b.backend.on_status;
    b.backend.on_status = [&, previous_status](uint64_t c, const MediaRequest& r, uint8_t code) {
      previous_status(c, r, code);
      if (code == 0) return;
      for (const ReadOrder::Read& read : order.reads()) {
        if ((read.id >> 6) == 2 && (read.address & ~uint64_t(0xFFF)) == slow_page && read.done_cycle == 0)
          status_inside = true;
      }
    };
    order.start(1, p.command.cid);
    run_alone(b, std::move(p), st::UnrecoveredRead, false, "media error");
    order.check("media error");
    b.backend.on_status = previous_status;
    if (!status_inside)
      check.fail(b.cycle, format("chunk %u: the media error did not return while the slow read was out", failing));
  }
  clean_list_traffic(b);
}

}  // namespace

// A 32 KiB Write whose 2-beat PRP list read answers SLVERR on beat 0 and holds beat 1 back for 300 cycles, and one
// whose first data read does the same on its last beat
void test_list_slverr_late(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 40;
  b.host.config.interleave = true;
  ReadOrder order(b);
  for (int round = 0; round < 2 && b.ok(); ++round) {
    b.phase(format("Write of 64 blocks, list read SLVERR on beat 0, beat 1 held 300 cycles (round %d)", round));
    Pending p = list_command(b, OpWrite, 4000 + 128 * round, 64);
    const uint64_t list = p.command.dptr2;
    b.host.errors = {{list, 32, true, false}};
    // Data reads return after the failed beat, so chunk 0 is dropped before it reaches the back end
    b.host.shape_read = [list](uint8_t id, uint64_t address, unsigned beats, ReadShape& shape) {
      if ((id >> 6) == 0) shape.delay = 100;
      if ((id >> 6) == 2 && address == list && beats == 2) {
        shape.hold_beat = int(beats) - 1;
        shape.hold_cycles = 300;
        shape.error_beats = 1;
      }
    };
    order.start(1, p.command.cid);
    run_alone(b, std::move(p), st::DataTransferError, true, "list read SLVERR");
    order.check("list read SLVERR");
    const ReadOrder::Read* first = order.first_list();
    if (first && first->beats != 2)
      Checker::get().fail(b.cycle, format("list read of %u beats, expected 2", first->beats));
    b.host.errors.clear();
  }

  // The same hold on a data read of kh_dmard, whose host done must follow its last beat too
  if (b.ok()) {
    b.phase("Write of 64 blocks, first data read SLVERR on beat 0, its last beat held 300 cycles");
    Pending p = list_command(b, OpWrite, 4400, 64);
    const uint64_t first_data = p.command.dptr1;
    b.host.errors = {{first_data, 32, true, false}};
    b.host.shape_read = [first_data](uint8_t id, uint64_t address, unsigned beats, ReadShape& shape) {
      if ((id >> 6) == 0 && address == first_data) {
        shape.hold_beat = int(beats) - 1;
        shape.hold_cycles = 300;
        shape.error_beats = 1;
      }
    };
    order.start(1, p.command.cid);
    run_alone(b, std::move(p), st::DataTransferError, true, "data read SLVERR");
    order.check("data read SLVERR");
    b.host.errors.clear();
  }
  clean_list_traffic(b);
}

void test_list_media_error(Bench& b) { media_error_cases(b, false); }

void test_sgl_segment_media_error(Bench& b) { media_error_cases(b, true); }

// A Read aborted by firmware while its 2-beat list read is out, then a CC.EN drain at the same point
void test_list_abort(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  b.host.config.read_latency_min = b.host.config.read_latency_max = 100;
  b.fw.poll_interval = 1u << 30;
  const uint32_t epoch = apb_read(b, fwreg::CtxEpoch) & 0xFF;
  Checker& check = Checker::get();
  ReadOrder order(b);
  for (int round = 0; round < 2 && b.ok(); ++round) {
    b.phase(format("Read of 80 blocks aborted while its list read is out (round %d)", round));
    Pending p = list_command(b, OpRead, 30000 + 256 * round, 80);
    const uint64_t list = p.command.dptr2;
    const uint16_t cid = p.command.cid;
    b.host.shape_read = [list](uint8_t id, uint64_t address, unsigned, ReadShape& shape) {
      if ((id >> 6) == 2 && address == list) shape.delay = 2400;
    };
    time_media(b, 30000 + 256 * round, 99);
    bool done = false;
    Completion got{};
    p.done = [&](const Completion& c) {
      got = c;
      done = true;
    };
    order.start(1, cid);
    b.driver.submit(1, std::move(p));
    if (!b.driver.allow_status(1, cid, st::AbortRequested))
      check.fail(b.cycle, format("CID %u unknown to the driver", cid));

    // Abort once the list read has been out for 200 cycles
    b.run_until(
        [&] {
          const ReadOrder::Read* r = order.first_list();
          return r && b.cycle >= r->ar_cycle + 200;
        },
        100000, "list read of the Read");
    const ReadOrder::Read* r = order.first_list();
    if (!r) break;
    if (r->beats != 2) check.fail(b.cycle, format("list read of %u beats, expected 2", r->beats));
    uint64_t go_cycle = 0;
    bool result_done = false;
    uint32_t result = 0;
    b.apb.write(fwreg::AbortId, (uint32_t(cid) << 16) | 1u);
    b.apb.write(fwreg::AbortGo, epoch, [&](uint64_t c, uint32_t, bool) { go_cycle = c; });
    std::function<void(uint64_t, uint32_t, bool)> poll = [&](uint64_t, uint32_t value, bool error) {
      if (error) check.fail(b.cycle, "PSLVERR on ABORT_RESULT");
      if (value & 2) {
        b.apb.read(fwreg::AbortResult, poll);
        return;
      }
      result = value;
      result_done = true;
    };
    b.apb.read(fwreg::AbortResult, poll);
    b.run_until([&] { return done && result_done; }, 200000, "aborted Read");
    if (!done) {
      check.fail(b.cycle, format("aborted Read CID %u: no completion", cid));
      break;
    }
    r = order.first_list();
    if (go_cycle == 0 || (r->done_cycle != 0 && r->done_cycle <= go_cycle))
      check.fail(b.cycle, "the abort did not land while the list read was out");
    if ((result >> 2) & 1) check.fail(b.cycle, format("abort reported not aborted (result %08x)", result));
    if (got.status != st::AbortRequested)
      check.fail(b.cycle, format("aborted Read CID %u: status %s, expected %s", cid, got.status.text().c_str(),
                                 st::AbortRequested.text().c_str()));
    else
      std::printf("[%10llu] aborted Read: %s, abort at %llu\n", (unsigned long long)b.cycle,
                  got.status.text().c_str(), (unsigned long long)go_cycle);
    order.check("aborted Read");
  }

  // A drain stops the walker the same way, and must still end once the list read is back
  if (b.ok()) {
    b.phase("CC.EN to 0 while the list read of a Read is out");
    b.fw.poll_interval = 64;
    Pending p = list_command(b, OpRead, 31000, 80);
    const uint64_t list = p.command.dptr2;
    b.host.shape_read = [list](uint8_t id, uint64_t address, unsigned, ReadShape& shape) {
      if ((id >> 6) == 2 && address == list) shape.delay = 2400;
    };
    time_media(b, 31000, 99);
    order.start(1, p.command.cid);
    b.driver.submit(1, std::move(p));
    b.run_until(
        [&] {
          const ReadOrder::Read* r = order.first_list();
          return r && b.cycle >= r->ar_cycle + 200;
        },
        100000, "list read of the Read");
    bar_write(b, RegCc, CcQueueSizes);
    uint32_t csts = 1;
    for (int i = 0; i < 20000 && (csts & 1); ++i) csts = bar_read(b, RegCsts);
    const ReadOrder::Read* r = order.first_list();
    if (csts & 1) {
      check.fail(b.cycle, "CSTS.RDY did not fall");
    } else if (!r || r->done_cycle == 0) {
      check.fail(b.cycle, "CSTS.RDY fell while the list read was out");
    } else {
      std::printf("[%10llu] CSTS.RDY low, list read ended at %llu\n", (unsigned long long)b.cycle,
                  (unsigned long long)r->done_cycle);
    }
    order.stop();
    b.run(2000);
    if (!b.host.idle()) check.fail(b.cycle, "host bursts still open after CSTS.RDY fell");
    b.driver.discard_all(true);

    b.phase("enable again");
    bar_write(b, RegCc, CcEnable | CcQueueSizes);
    csts = 0;
    for (int i = 0; i < 400 && !(csts & 1); ++i) {
      b.run(64);
      csts = bar_read(b, RegCsts);
    }
    if (!(csts & 1)) check.fail(b.cycle, "CSTS.RDY did not rise again");
    for (const QueueSpec& q : s.queues) create_queue(b, q);
  }
  clean_list_traffic(b);
}

}  // namespace kh
