// Command errors and refusals: PRP entry offsets, SGL segment read errors, PI mismatches, options of the build

#include <cstring>
#include <vector>

#include "top_common.h"

namespace kh {
namespace {

// Submit one command alone on SQ 1, wait for it and require the given status
void expect_alone(Bench& b, Pending p, const Status& expected, const char* what) {
  bool done = false;
  Status got{};
  const uint16_t cid = p.command.cid;
  p.done = [&](const Completion& c) {
    got = c.status;
    done = true;
  };
  b.driver.submit(1, std::move(p));
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, what);
  b.host.errors.clear();
  if (!done) {
    Checker::get().fail(b.cycle, format("%s, CID %u: no completion", what, cid));
  } else if (got != expected) {
    Checker::get().fail(b.cycle, format("%s, CID %u: status %s, expected %s", what, cid, got.text().c_str(),
                                        expected.text().c_str()));
  } else {
    std::printf("[%10llu] %s: %s\n", (unsigned long long)b.cycle, what, got.text().c_str());
  }
}

// A Read or Write through PRPs, its Write stream filled
Pending prp_command(Bench& b, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t blocks, PtrMode mode,
                    uint8_t prinfo = 0, uint16_t apptag = 0, uint32_t ilbrt = 0) {
  Pending p;
  Command& c = p.command;
  c.opcode = opcode;
  c.nsid = nsid;
  c.slba = slba;
  c.nlb = uint16_t(blocks - 1);
  c.prinfo = prinfo;
  c.apptag = apptag;
  c.appmask = 0xFFFF;
  c.ilbrt = ilbrt;
  c.cid = b.driver.next_cid();
  b.driver.build_pointer(p, b.model.stream_bytes(c), mode, opcode == OpRead);
  if (opcode == OpWrite) b.driver.fill_write_stream(p);
  return p;
}

// Flip bits of one byte of a command's host stream, before it is submitted
void flip_stream_byte(Bench& b, const Command& c, uint64_t offset, uint8_t bits) {
  const uint64_t length = b.model.stream_bytes(c);
  const Walk walk = c.psdt == 0 ? walk_prp(b.host, c.dptr1, c.dptr2, length)
                                : walk_sgl(b.host, c.dptr1, c.dptr2, length, false);
  uint64_t at = 0;
  for (const Segment& s : walk.segments) {
    if (offset < at + s.length) {
      uint8_t value = 0;
      b.host.read(s.address + (offset - at), 1, &value);
      value ^= bits;
      b.host.write_bytes(s.address + (offset - at), &value, 1);
      return;
    }
    at += s.length;
  }
  Checker::get().fail(b.cycle, format("stream offset %llu beyond the command's data", (unsigned long long)offset));
}

}  // namespace

// PRP entries after PRP1 with a nonzero offset: the second-page PRP2, a list entry and an entry after a chained
// list page, on Reads and Writes, each completing with PRP Offset Invalid and DNR
void test_prp_offset_error(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  for (int i = 0; i < 6 && b.ok(); ++i) {
    const uint8_t opcode = i & 1 ? OpRead : OpWrite;
    const int kind = i / 2;
    if (kind == 0) {
      b.phase(format("%s: PRP2 second page with offset 100h", opcode == OpRead ? "Read" : "Write"));
      Pending p = prp_command(b, opcode, 1, 4000 + 64 * i, 8, PtrMode::PrpOffset);
      p.command.dptr2 |= 0x100;
      expect_alone(b, std::move(p), st::PrpOffsetInvalid, "PRP2 with an offset");
    } else {
      const bool chained = kind == 2;
      b.phase(format("%s: %s with offset 40h", opcode == OpRead ? "Read" : "Write",
                     chained ? "the last entry, after a chained list page" : "list entry 4"));
      Pending p = prp_command(b, opcode, 1, 4000 + 256 * i, chained ? 256 : 64,
                              chained ? PtrMode::PrpChain : PtrMode::PrpOffset);
      const Walk walk = walk_prp(b.host, p.command.dptr1, p.command.dptr2, b.model.stream_bytes(p.command));
      const uint64_t at = chained ? walk.list_reads.back().first : walk.list_reads.at(3).first;
      b.host.write_u64(at, b.host.read_u64(at) | 0x40);
      expect_alone(b, std::move(p), st::PrpOffsetInvalid, chained ? "entry after a chained list page" : "list entry");
    }
  }
  clean_traffic(b, "clean traffic afterwards, no tag, slot or walker lost", 200, 32, 256);
}

// SLVERR on an SGL segment read in mid-transfer: the command completes with Data Transfer Error
void test_sgl_list_error(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  for (int i = 0; i < 8 && b.ok(); ++i) {
    const bool is_read = i & 1;
    const unsigned faulted_segment = 1 + unsigned(i / 2) % 3;
    b.phase(format("%s of 16 KiB in 1 KiB data blocks, four segments, SLVERR on segment %u", is_read ? "Read" : "Write",
                   faulted_segment));
    Pending p;
    Command& c = p.command;
    c.opcode = is_read ? OpRead : OpWrite;
    c.nsid = 1;
    c.slba = 8000 + 64 * uint64_t(i);
    c.nlb = 31;
    c.cid = b.driver.next_cid();
    c.psdt = 1;

    // Sixteen 1 KiB data blocks, four to a segment, each segment in its own page
    constexpr unsigned Pieces = 16, PerSegment = 4, Segments = Pieces / PerSegment;
    std::vector<uint64_t> pieces;
    for (unsigned k = 0; k < Pieces; ++k) {
      const uint64_t page = b.driver.alloc_page();
      p.pages.push_back(page);
      pieces.push_back(page + 4 * b.rng.below(768));
    }
    std::vector<uint64_t> segment(Segments);
    for (unsigned k = 0; k < Segments; ++k) {
      const uint64_t page = b.driver.alloc_page();
      p.pages.push_back(page);
      segment[k] = page + 16 * b.rng.below(200);
    }
    auto link = [&](unsigned k) {
      const uint32_t bytes = 16 * (PerSegment + (k + 1 < Segments ? 1 : 0));
      return uint64_t(bytes) | (uint64_t(k + 1 < Segments ? 0x20 : 0x30) << 56);
    };
    for (unsigned k = 0; k < Segments; ++k) {
      for (unsigned d = 0; d < PerSegment; ++d) {
        b.host.write_u64(segment[k] + 16 * d, pieces[PerSegment * k + d]);
        b.host.write_u64(segment[k] + 16 * d + 8, 1024);
      }
      if (k + 1 < Segments) {
        b.host.write_u64(segment[k] + 16 * PerSegment, segment[k + 1]);
        b.host.write_u64(segment[k] + 16 * PerSegment + 8, link(k + 1));
      }
    }
    c.dptr1 = segment[0];
    c.dptr2 = link(0);
    if (is_read) {
      for (uint64_t address : pieces) p.owned.push_back({address, 1024});
    } else {
      b.driver.fill_write_stream(p);
    }
    b.host.errors.push_back({segment[faulted_segment] + 16, 16, true, false});
    expect_alone(b, std::move(p), st::DataTransferError, "SGL segment read SLVERR");
  }
  Traffic sgl;
  sgl.modes = {PtrMode::Sgl, PtrMode::SglBucket};
  clean_traffic(b, "clean SGL traffic afterwards, no tag, slot or walker lost", 150, 16, 64, sgl);
}

// Guard, application tag and reference tag mismatches on Writes and Reads, on 512+8 and 4096+8 namespaces, with a
// clean PRACT 0 pass first
void test_pi_errors(Bench& b) {
  Setup s;
  s.ns[2] = {true, 512, 8, 1, 1u << 20};
  s.ns[3] = {true, 4096, 8, 2, 1u << 18};
  if (!bring_up(b, s)) return;
  constexpr uint8_t AllChecks = PrchkGuard | PrchkApp | PrchkRef;
  for (uint32_t nsid = 3; nsid <= 4 && b.ok(); ++nsid) {
    const NsFormat f = b.model.config().ns[nsid - 1];
    const uint8_t ns = uint8_t(nsid - 1);
    const uint32_t per_chunk = 4096 / f.lba_bytes;
    const uint32_t blocks = 3 * per_chunk;
    const uint32_t unit = f.lba_bytes + 8;
    const char* name = f.lba_bytes == 512 ? "512+8" : "4096+8";

    b.phase(format("%s PI type %u: PRACT 0 Writes and Reads with the checks on", name, f.pi_type));
    Traffic t;
    t.nsid = nsid;
    t.commands = 60;
    t.max_blocks = blocks;
    t.lba_span = 4096;
    t.prinfo = AllChecks;
    run_traffic(b, t);

    // Writes: block per_chunk + 1 is bad, so chunk 0 may reach media and chunks 1 and 2 must not
    const uint32_t bad = per_chunk + 1;
    struct WriteCase {
      const char* what;
      uint32_t offset;  // in the block's PI
      Status status;
    };
    const WriteCase writes[] = {{"Write with a bad guard", 0, st::GuardError},
                                {"Write with a bad application tag", 2, st::AppTagError},
                                {"Write with a bad reference tag", 7, st::RefTagError}};
    uint64_t slba = 10000;
    for (const WriteCase& w : writes) {
      b.phase(format("%s: %s in block %u", name, w.what, bad));
      Pending p;
      Command& c = p.command;
      c.opcode = OpWrite;
      c.nsid = nsid;
      c.slba = slba;
      c.nlb = uint16_t(blocks - 1);
      c.prinfo = AllChecks;
      c.apptag = 0x1234;
      c.appmask = 0xFFFF;
      c.ilbrt = uint32_t(slba);
      c.cid = b.driver.next_cid();
      b.driver.build_pointer(p, b.model.stream_bytes(c), PtrMode::PrpOffset, false);
      b.driver.fill_write_stream(p);
      flip_stream_byte(b, c, uint64_t(bad) * unit + f.lba_bytes + w.offset, 0x5A);
      expect_alone(b, std::move(p), w.status, w.what);
      slba += 2 * blocks;
    }

    // Reads of blocks never written, whose PI carries application tag 0 and the LBA as reference tag
    b.phase(format("%s: Reads with a bad guard in the media, PRACT 0 and 1", name));
    const uint64_t corrupt = 20000 + per_chunk + 1;
    std::vector<uint8_t> block = b.backend.block(ns, corrupt);
    block[f.lba_bytes] ^= 0x81;
    b.backend.store(ns, corrupt, block);
    for (uint8_t prinfo : {uint8_t(PrchkGuard), uint8_t(Pract | PrchkGuard)}) {
      Pending p = prp_command(b, OpRead, nsid, 20000, blocks, PtrMode::PrpChain, prinfo, 0, 20000);
      expect_alone(b, std::move(p), st::GuardError, prinfo & Pract ? "Read, guard, PRACT 1" : "Read, guard, PRACT 0");
    }
    b.phase(format("%s: Reads with a mismatched application tag and reference tag", name));
    {
      Pending p = prp_command(b, OpRead, nsid, 30000, blocks, PtrMode::PrpOffset, PrchkApp, 0x1234, 30000);
      expect_alone(b, std::move(p), st::AppTagError, "Read, application tag");
    }
    {
      Pending p = prp_command(b, OpRead, nsid, 31000, blocks, PtrMode::PrpOffset, Pract | PrchkRef, 0, 31000 + 5);
      expect_alone(b, std::move(p), st::RefTagError, "Read, reference tag, PRACT 1");
    }
  }
  Traffic pi;
  pi.nsid = 3;
  pi.lba_span = 4096;
  pi.prinfo = Pract | PrchkGuard | PrchkRef;
  clean_traffic(b, "clean PI traffic afterwards", 60, 8, 24, pi);
}

// Namespace formats, SGL and PRINFO as each build takes them: the lean build refuses formats with metadata, SGL
// data pointers and every PRINFO bit, and both builds refuse a PI type without metadata
void test_build_options(Bench& b) {
  Checker& check = Checker::get();
  Setup s;
  if (!bring_up(b, s)) return;
  constexpr uint32_t Refused = 1u << 6;

  // Write one NS_FMT and return whether OP_STATUS shows it refused
  auto set_format = [&](unsigned n, uint32_t bits) {
    apb_write(b, fwreg::CtxOpStatus, Refused);
    apb_write(b, fwreg::ns_size_lo(n), 1u << 20);
    apb_write(b, fwreg::ns_fmt(n), bits);
    return (apb_read(b, fwreg::CtxOpStatus) & Refused) != 0;
  };

  b.phase("namespace 3 as 512+8 PI type 1: taken by the default build, refused by the lean build");
  const uint32_t before = apb_read(b, fwreg::ns_fmt(2));
  const uint32_t pi_format = 1u | (1u << 2) | (1u << 4);
  const bool refused = set_format(2, pi_format);
  const uint32_t after = apb_read(b, fwreg::ns_fmt(2));
  if (refused != b.lean)
    check.fail(b.cycle, format("NS_FMT(2) = %08x %s, expected %s", pi_format, refused ? "refused" : "taken",
                               b.lean ? "refused" : "taken"));
  if ((after & 0x3F) != ((b.lean ? before : pi_format) & 0x3F))
    check.fail(b.cycle, format("NS_FMT(2) reads %08x after the write, expected %08x", after,
                               b.lean ? before : pi_format));
  if (!b.lean) b.model.config().ns[2] = {true, 512, 8, 1, 1u << 20};

  b.phase("namespace 4 as PI type 1 without metadata: refused by both builds");
  const uint32_t before4 = apb_read(b, fwreg::ns_fmt(3));
  if (!set_format(3, 1u | (1u << 2))) check.fail(b.cycle, "NS_FMT(3) with PI type 1 and no metadata was taken");
  if ((apb_read(b, fwreg::ns_fmt(3)) & 0x3F) != (before4 & 0x3F))
    check.fail(b.cycle, "a refused NS_FMT(3) did not keep the old format");

  b.phase("Reads and Writes on namespace 3, SGL data pointers, PRACT alone and PRCHK on namespace 1");
  for (int i = 0; i < 12 && b.ok(); ++i) {
    Pending p;
    Command& c = p.command;
    c.opcode = i & 1 ? OpRead : OpWrite;
    c.cid = b.driver.next_cid();
    c.nsid = i < 4 ? 3 : 1;
    c.slba = 512 * uint64_t(i);
    c.nlb = 15;
    c.appmask = 0xFFFF;
    c.ilbrt = uint32_t(c.slba);
    if (i >= 8) c.prinfo = i < 10 ? Pract : PrchkGuard;
    if (i < 4) c.prinfo = i < 2 ? 0 : Pract | PrchkGuard | PrchkRef;
    const PtrMode mode = i >= 4 && i < 8 ? PtrMode::Sgl : PtrMode::PrpOffset;
    b.driver.build_pointer(p, b.model.stream_bytes(c), mode, c.opcode == OpRead);
    if (c.opcode == OpWrite) b.driver.fill_write_stream(p);
    Status expected = st::Success;
    if (i < 4 && b.lean) expected = st::InvalidNamespace;
    if (i >= 4 && i < 10 && b.lean) expected = st::InvalidField;
    if (i >= 10) expected = st::InvalidField;
    std::printf("[%10llu] %s nsid %u PSDT %u PRINFO %x: expecting %s\n", (unsigned long long)b.cycle,
                c.opcode == OpRead ? "Read" : "Write", c.nsid, c.psdt, c.prinfo, expected.text().c_str());
    expect_alone(b, std::move(p), expected, "build option");
  }
  finish(b);
}

// SLVERR on the host write of an admin transfer: the Identify that firmware sends from its slot ends with Data
// Transfer Error in XFER_EVT, which the firmware responder passes on in the completion; a clean Identify follows
void test_admin_xfer_error(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  for (int i = 0; i < 4 && b.ok(); ++i) {
    b.phase(format("Identify with SLVERR on host bytes %u to %u of its page", 1024 * i + 512, 1024 * i + 543));
    const uint64_t page = b.driver.alloc_page();
    b.host.errors.push_back({page + 1024 * i + 512, 32, false, true});
    const size_t events = b.fw.xfer_status_log.size();
    admin(b, AdmIdentify, 0, 1, 0, page, st::DataTransferError);
    b.host.errors.clear();
    // XFER_EVT carries Data Transfer Error (SCT 0, SC 04h) without DNR
    if (b.fw.xfer_status_log.size() != events + 1 || b.fw.xfer_status_log.back() != 0x0004)
      Checker::get().fail(b.cycle, format("XFER_EVT status %04x, expected 0004h",
                                          b.fw.xfer_status_log.size() > events ? b.fw.xfer_status_log.back() : 0));
    b.driver.free_page(page);
  }
  b.phase("clean Identify, data compared with the firmware slot");
  const uint64_t page = b.driver.alloc_page();
  const size_t events = b.fw.xfer_status_log.size();
  if (admin(b, AdmIdentify, 0, 1, 0, page, st::Success)) {
    if (b.fw.xfer_status_log.size() != events + 1 || b.fw.xfer_status_log.back() != 0)
      Checker::get().fail(b.cycle, "XFER_EVT of the clean Identify does not show success");
    std::vector<uint8_t> got(4096);
    b.host.read(page, 4096, got.data());
    if (got != b.fw.identify_data) Checker::get().fail(b.cycle, "Identify data in host memory differs from the slot");
  }
  clean_traffic(b, "I/O traffic afterwards", 60, 8, 16);
}

// Short transfers from the host into a firmware slot: into a slot that the tag does not own they end with Internal
// Error in XFER_EVT, because kh_buf's check error reaches kh_cmdctx before kh_dmard's host done; into the tag's own
// slot they end with success
void test_admin_xfer_slot(Bench& b) {
  Setup s;
  if (!bring_up(b, s)) return;
  for (int i = 0; i < 6 && b.ok(); ++i) {
    const bool foreign = (i % 2) == 0;
    const uint32_t bytes = 32u << (i / 2);
    b.phase(format("%u bytes from the host into %s", bytes, foreign ? "a slot the tag does not own" : "its own slot"));
    const uint64_t page = b.driver.alloc_page();
    const size_t events = b.fw.xfer_status_log.size();
    admin(b, AdmHostToSlot, 0, bytes, foreign ? 1 : 0, page, foreign ? st::InternalError : st::Success);
    const uint32_t expected = foreign ? 0x0006 : 0;
    if (b.fw.xfer_status_log.size() != events + 1 || b.fw.xfer_status_log.back() != expected)
      Checker::get().fail(b.cycle, format("XFER_EVT status %04x, expected %04x",
                                          b.fw.xfer_status_log.size() > events ? b.fw.xfer_status_log.back() : 0,
                                          expected));
    b.driver.free_page(page);
  }
  clean_traffic(b, "I/O traffic afterwards", 40, 8, 16);
}

// One-beat transfers from the host into a slot that the tag does not own, each started while walkers finish 4 KiB
// Writes and the back end fills Read slots on the same banks. The transfer's host done from kh_dmard can then leave
// right behind an I/O done or while its header waits in kh_pi, and XFER_EVT must still show the Internal Error.
void test_admin_xfer_slot_load(Bench& b) {
  Setup s;
  s.queues = {{1, 64, 64, 1, 2}, {2, 64, 64, 2, 2}};
  if (!bring_up(b, s)) return;
  Traffic t;
  t.queues = {1, 2};
  t.depth = 16;
  t.commands = 1u << 30;
  t.nsid = 2;
  t.min_blocks = 1;
  t.max_blocks = 1;
  t.lba_span = 1u << 12;
  t.read = 40;
  t.write = 60;
  Pump pump(b, t);
  b.phase("4 KiB Reads and Writes on two queues");
  pump.run(4000);
  constexpr int Transfers = 32;
  int wrong = 0;
  for (int i = 0; i < Transfers && b.ok(); ++i) {
    const uint64_t page = b.driver.alloc_page();
    Pending p;
    p.admin = true;
    p.command.opcode = AdmHostToSlot;
    p.command.cid = b.driver.next_cid();
    std::memset(p.sqe.data(), 0, 64);
    p.sqe[0] = AdmHostToSlot;
    p.sqe[40] = 32;
    p.sqe[44] = 1;
    for (int k = 0; k < 8; ++k) p.sqe[24 + k] = uint8_t(page >> (8 * k));
    p.owned.push_back({page, 32});
    bool done = false;
    Status got{};
    p.done = [&](const Completion& c) {
      got = c.status;
      done = true;
    };
    const size_t events = b.fw.xfer_status_log.size();
    if (!b.driver.submit(0, std::move(p))) {
      Checker::get().fail(b.cycle, "admin SQ full");
      break;
    }
    if (!pump.run_until([&] { return done; }, 400000, "admin completion")) break;
    const uint32_t status = b.fw.xfer_status_log.size() > events ? b.fw.xfer_status_log.back() : 0;
    std::printf("[%10llu] transfer %d of %d into a foreign slot: XFER_EVT %04x, completion %s\n",
                (unsigned long long)b.cycle, i + 1, Transfers, status, got.text().c_str());
    if (b.fw.xfer_status_log.size() != events + 1 || status != 0x0006 || got != st::InternalError) {
      Checker::get().fail(b.cycle, format("transfer %d: XFER_EVT %04x and status %s, expected 0006h and %s", i + 1,
                                          status, got.text().c_str(), st::InternalError.text().c_str()));
      ++wrong;
    }
    b.driver.free_page(page);
    pump.run(b.rng.below(400));
  }
  std::printf("[%10llu] %d of %d transfers reported wrongly\n", (unsigned long long)b.cycle, wrong, Transfers);
  b.phase("drain the I/O traffic");
  pump.traffic().commands = pump.submitted();
  b.run_until([&] { return b.driver.outstanding() == 0; }, 400000, "all commands complete");
  finish(b);
}

}  // namespace kh
