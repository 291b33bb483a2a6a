// Self-test of the reference model and the bus models

#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>

#include "Vkh_dv_selftest.h"
#include "backend.h"
#include "bar_order.h"
#include "bench.h"
#include "fake_nvme.h"
#include "host_mem.h"
#include "kh_tlm.h"
#include "ports.h"
#include "verilated.h"

using namespace kh;

namespace {

unsigned g_checks = 0;

void expect(bool condition, const std::string& what) {
  ++g_checks;
  if (!condition) Checker::get().fail(0, "self-test: " + what);
}

uint64_t number(const std::string& text) { return std::stoull(text, nullptr, 0); }

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> out;
  if (text == "-") return out;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, separator)) out.push_back(item);
  return out;
}

// CRC against the published check value and an all-zero block
void test_crc() {
  std::printf("crc: check values\n");
  const char* digits = "123456789";
  expect(crc16_t10dif(reinterpret_cast<const uint8_t*>(digits), 9) == 0xD0DB, "CRC-16/T10-DIF of 123456789 is D0DBh");
  std::vector<uint8_t> zero(512, 0);
  expect(crc16_t10dif(zero.data(), zero.size()) == 0, "CRC of zeros is zero");
  const uint8_t one[2] = {0x00, 0x01};
  expect(crc16_t10dif(one, 2) == 0x8BB7, "CRC of 0001h is the polynomial");
}

// Walk cases from the case file
void test_walks() {
  const char* path = "dv/tests/cases/tlm_walk_cases.txt";
  std::ifstream file(path);
  expect(bool(file), std::string("case file ") + path + " opens");
  std::string line;
  unsigned cases = 0;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::stringstream in(line);
    std::string name, mode, d1, d2, length, mem, fault, status, segs;
    in >> name >> mode >> d1 >> d2 >> length >> mem >> fault >> status >> segs;
    if (segs.rfind("segs=", 0) != 0) {
      expect(false, "case line parses: " + line);
      continue;
    }
    Rng rng(1);
    HostMemory host(rng);
    for (const std::string& item : split(mem.substr(4), ',')) {
      const size_t colon = item.find(':');
      host.write_u64(number(item.substr(0, colon)), number(item.substr(colon + 1)));
    }
    for (const std::string& item : split(fault.substr(6), ',')) {
      const size_t plus = item.find('+');
      host.errors.push_back({number(item.substr(0, plus)), number(item.substr(plus + 1)), true, true});
    }
    Walk walk = mode == "prp" ? walk_prp(host, number(d1), number(d2), number(length))
                              : walk_sgl(host, number(d1), number(d2), number(length), mode == "sgl_read");
    const std::string want_status = status.substr(7);
    const std::string got_status = format("%x/%02x", walk.status.sct, walk.status.sc);
    expect(got_status == want_status, name + ": status " + got_status + ", expected " + want_status);
    const auto want = split(segs.substr(5), ',');
    expect(walk.segments.size() == want.size(), name + ": segment count");
    for (size_t i = 0; i < want.size() && i < walk.segments.size(); ++i) {
      const size_t colon = want[i].find(':');
      const std::string where = want[i].substr(0, colon);
      const Segment& s = walk.segments[i];
      const bool bucket = where == "b";
      const bool same = s.bucket == bucket && (bucket || s.address == number(where)) &&
                        s.length == number(want[i].substr(colon + 1));
      expect(same, name + format(": segment %zu is %llx:%u%s", i, (unsigned long long)s.address, s.length,
                                 s.bucket ? " bucket" : ""));
    }
    ++cases;
  }
  std::printf("model: %u walk cases from %s\n", cases, path);
  expect(cases >= 10, "walk cases were read");
}

class EmptyMedia : public MediaView {
 public:
  explicit EmptyMedia(const CtrlConfig& c) : config_(c) {}
  std::vector<uint8_t> block(uint8_t ns, uint64_t lba) const override {
    const NsFormat& f = config_.ns[ns];
    std::vector<uint8_t> b(f.lba_bytes + f.meta_bytes);
    for (size_t i = 0; i < f.lba_bytes; ++i) b[i] = uint8_t(lba + i);
    if (f.has_pi()) {
      const auto pi = Model::make_pi(b.data(), f.lba_bytes, 0x1234, uint32_t(lba));
      std::memcpy(b.data() + f.lba_bytes, pi.data(), 8);
    }
    return b;
  }
  uint8_t error_code(uint8_t, uint8_t, uint64_t lba, uint32_t blocks) const override {
    return (lba <= 5000 && 5000 < lba + blocks) ? 0x02 : 0;
  }

 private:
  const CtrlConfig& config_;
};

CtrlConfig sample_config(bool lean) {
  CtrlConfig c;
  c.lean = lean;
  c.ns[0] = {true, 512, 0, 0, 1u << 20};
  c.ns[1] = {true, 512, 8, 1, 1u << 20};
  c.ns[2] = {true, 4096, 8, 3, 1u << 18};
  c.ns[3] = {true, 4096, 0, 0, 1u << 18};
  return c;
}

void test_entry_checks() {
  std::printf("model: entry checks\n");
  const Model model(sample_config(false));
  const Model lean(sample_config(true));
  Command c;
  c.opcode = OpRead;
  c.nsid = 1;
  c.dptr1 = 0x1000;
  c.nlb = 7;
  expect(model.check_entry(c, false) == st::Success, "plain Read passes");
  Command bad = c;
  bad.opcode = 0x7F;
  bad.fuse = 1;
  expect(model.check_entry(bad, false) == st::InvalidOpcode, "opcode checked first");
  bad = c;
  bad.fuse = 1;
  bad.nsid = 0;
  expect(model.check_entry(bad, false) == st::InvalidField, "FUSE before NSID");
  bad = c;
  bad.psdt = 1;
  expect(lean.check_entry(bad, false) == st::InvalidField, "SGL refused in the lean build");
  expect(model.check_entry(bad, false) == st::Success, "SGL taken in the default build");
  bad = c;
  bad.nsid = 0xFFFFFFFF;
  expect(model.check_entry(bad, false) == st::InvalidNamespace, "broadcast NSID refused for Read");
  bad.opcode = OpFlush;
  expect(model.check_entry(bad, false) == st::InvalidNamespace, "broadcast NSID refused for Flush");
  bad = c;
  bad.nsid = 5;
  expect(model.check_entry(bad, false) == st::InvalidNamespace, "namespace 5 does not exist");
  bad = c;
  bad.prinfo = PrchkGuard;
  expect(model.check_entry(bad, false) == st::InvalidField, "PRCHK on a namespace without PI");
  bad.prinfo = Pract;
  expect(model.check_entry(bad, false) == st::Success, "PRACT alone on a namespace without PI is ignored");
  bad.nsid = 2;
  bad.prinfo = Pract | PrchkGuard;
  expect(model.check_entry(bad, false) == st::Success, "PRINFO on a PI namespace");
  expect(lean.check_entry(bad, false) == st::InvalidField, "PRINFO refused in the lean build");
  bad = c;
  bad.nlb = 1024;  // 1025 x 512 B > 512 KiB
  expect(model.check_entry(bad, false) == st::InvalidField, "MDTS");
  bad.opcode = OpWriteZeroes;
  expect(model.check_entry(bad, false) == st::Success, "MDTS does not limit Write Zeroes");
  bad = c;
  bad.slba = (1u << 20) - 4;
  expect(model.check_entry(bad, false) == st::LbaOutOfRange, "LBA range");
  expect(model.check_entry(c, true) == st::CidConflict, "CID conflict");
  bad = c;
  bad.dptr1 = 0x1002;
  expect(model.check_entry(bad, false) == st::PrpOffsetInvalid, "PRP1 dword alignment");
  bad.slba = (1u << 20);
  expect(model.check_entry(bad, false) == st::PrpOffsetInvalid, "PRP offset before LBA range");
}

void test_pi_and_predict() {
  std::printf("model: PI and predictions\n");
  CtrlConfig config = sample_config(false);
  const Model model(config);
  const NsFormat& f = config.ns[1];

  // One block by hand: data of zeros, guard 0
  std::vector<uint8_t> zero(512, 0);
  const auto pi = Model::make_pi(zero.data(), 512, 0xBEEF, 0x01020304);
  const std::array<uint8_t, 8> want = {0x00, 0x00, 0xBE, 0xEF, 0x01, 0x02, 0x03, 0x04};
  expect(pi == want, "PI layout: guard, application tag, reference tag, big-endian");
  expect(Model::check_pi(f, zero.data(), pi.data(), 7, 0xBEEF, 0xFFFF, 0x01020304).ok(), "good PI passes");
  auto broken = pi;
  broken[1] ^= 1;
  expect(Model::check_pi(f, zero.data(), broken.data(), 7, 0xBEEF, 0xFFFF, 0x01020304) == st::GuardError, "guard");
  expect(Model::check_pi(f, zero.data(), broken.data(), 3, 0xBEEF, 0xFFFF, 0x01020304).ok(), "guard unchecked");
  expect(Model::check_pi(f, zero.data(), pi.data(), 7, 0xBEE0, 0xFFFF, 0x01020304) == st::AppTagError, "app tag");
  expect(Model::check_pi(f, zero.data(), pi.data(), 7, 0xBEE0, 0xFFF0, 0x01020304).ok(), "app tag mask");
  expect(Model::check_pi(f, zero.data(), pi.data(), 7, 0xBEEF, 0xFFFF, 0x01020305) == st::RefTagError, "ref tag");
  expect(Model::check_pi(config.ns[2], zero.data(), pi.data(), 1, 0, 0, 9).ok(), "type 3 leaves the ref tag");
  const std::array<uint8_t, 8> escape = {0x12, 0x34, 0xFF, 0xFF, 0, 0, 0, 1};
  expect(Model::check_pi(f, zero.data(), escape.data(), 7, 0, 0xFFFF, 5).ok(), "application tag FFFFh escapes type 1");
  expect(Model::check_pi(config.ns[2], zero.data(), escape.data(), 7, 0, 0xFFFF, 5) == st::GuardError,
         "type 3 needs the reference tag escape too");
  expect(Model::block_reftag(f, 10, 3) == 13 && Model::block_reftag(config.ns[2], 10, 3) == 10, "ref tag steps");

  // Write of 9 blocks with PRACT on 512+8: 9 x 512 host bytes, two chunks, PI inserted
  Rng rng(3);
  HostMemory host(rng);
  EmptyMedia media(config);
  Command w;
  w.opcode = OpWrite;
  w.nsid = 2;
  w.slba = 64;
  w.nlb = 8;
  w.prinfo = Pract | PrchkGuard;
  w.apptag = 0x55AA;
  w.ilbrt = 64;
  w.dptr1 = 0x100000;
  w.dptr2 = 0x200000;
  expect(model.stream_bytes(w) == 9 * 512, "PRACT write carries data only");
  Expectation e = model.predict(w, false, host, media);
  expect(e.status.ok() && e.media.size() == 2, "two chunks");
  expect(e.media[0].lba == 64 && e.media[0].nblocks == 8 && !e.media[0].last && e.media[1].lba == 72 &&
             e.media[1].nblocks == 1 && e.media[1].last && e.media[1].chunk == 1 && e.media[0].pi,
         "chunk LBAs, counts and last flags");
  uint8_t block[512];
  host.read(0x100000 + 512, 512, block);
  const auto inserted = Model::make_pi(block, 512, 0x55AA, 65);
  expect(std::equal(inserted.begin(), inserted.end(), e.blocks[65].begin() + 512), "inserted PI of block 65");

  // Without PRACT the host carries 520-byte units, so PI straddles the first page end
  w.prinfo = PrchkGuard | PrchkRef;
  w.dptr1 = 0x100000 + 1024;
  expect(model.stream_bytes(w) == 9 * 520, "extended stream");
  e = model.predict(w, false, host, media);
  expect(e.status == st::GuardError && e.chunks_before_error == 0, "host PI of random bytes fails its guard");

  // Read with strip and a media error
  Command r = w;
  r.opcode = OpRead;
  r.prinfo = Pract | PrchkGuard | PrchkApp | PrchkRef;
  r.apptag = 0x1234;
  r.appmask = 0xFFFF;
  r.ilbrt = 64;
  r.dptr1 = 0x100000;
  e = model.predict(r, false, host, media);
  expect(e.status.ok() && e.host_bytes.size() == 9 * 512, "stripped read fills data only");
  expect(e.host_bytes.at(0x100000 + 4096 - 1) == uint8_t(64 + 7 + 511) && e.host_bytes.at(0x200000) == uint8_t(72),
         "read bytes from the media blocks, across the page");
  r.slba = 4998;
  r.ilbrt = 4998;
  e = model.predict(r, false, host, media);
  expect(e.status == st::UnrecoveredRead, "media code 02h maps to 2h/81h");
  expect(media_status(0x01) == st::WriteFault && media_status(0x03) == st::Deallocated &&
             media_status(0x04) == st::AccessDenied && media_status(0x77) == st::InternalError,
         "media status table");
}

void test_layouts() {
  std::printf("model: entry, completion and media layouts\n");
  Command c;
  c.opcode = OpRead;
  c.cid = 0x1234;
  c.nsid = 1;
  c.slba = 0x100;
  c.nlb = 7;
  c.prinfo = Pract | PrchkGuard;
  uint8_t sqe[64];
  c.to_sqe(sqe);
  expect(sqe[0] == 0x02 && sqe[2] == 0x34 && sqe[3] == 0x12 && sqe[4] == 1, "SQE DW0 and NSID");
  expect(sqe[48] == 7 && sqe[51] == 0x30 && sqe[40] == 0x00 && sqe[41] == 0x01, "SQE CDW12 is 3000_0007h, SLBA");
  const Command back = Command::from_sqe(sqe);
  expect(back.cid == c.cid && back.nlb == 7 && back.prinfo == c.prinfo && back.slba == 0x100, "SQE round trip");

  Completion q;
  q.sqhd = 0x0005;
  q.sqid = 0x0003;
  q.cid = 0xABCD;
  q.phase = true;
  q.status = st::GuardError;
  q.dnr = true;
  uint8_t entry[16];
  q.encode(entry);
  expect(entry[8] == 5 && entry[10] == 3 && entry[12] == 0xCD && entry[13] == 0xAB, "CQE SQHD, SQID, CID");
  expect(entry[14] == 0x05 && entry[15] == 0x85, "CQE status word 8505h");
  const Completion d = Completion::decode(entry);
  expect(d.status == st::GuardError && d.dnr && d.phase && d.cid == 0xABCD, "CQE round trip");

  MediaRequest m;
  m.opcode = OpWriteZeroes;
  m.dealloc = true;
  m.last = true;
  m.pi = true;
  m.tag = 0x1FF;
  m.chunk = 2;
  m.slot = 0x7F;
  m.ns = 7;
  m.lba = 0x123456789ull;
  m.nblocks = 16;
  m.reftag = 0xCAFEF00D;
  m.apptag = 0x1111;
  m.appmask = 0xFFFF;
  std::array<uint32_t, 8> words;
  m.to_beats(words);
  expect(words[0] == 0x01FF0E08u && words[1] == 0x077F0002u && words[2] == 0x23456789u && words[3] == 1 &&
             words[4] == 16 && words[5] == 0xCAFEF00Du && words[6] == 0xFFFF1111u && words[7] == 0,
         "media request words");
  const MediaRequest n = MediaRequest::from_beats(words);
  expect(n.tag == 0x1FF && n.slot == 0x7F && n.lba == m.lba && n.dealloc && n.pi, "media request round trip");
}

// A small AXI master that drives the host memory model
void test_host_memory() {
  std::printf("host memory: out of order, interleaved, latency, strobes, SLVERR\n");
  Checker& check = Checker::get();
  const unsigned before = check.failures();
  Rng rng(11);
  HostMemory host(rng);
  host.config.read_latency_min = 40;
  host.config.read_latency_max = 200;
  host.config.write_latency_min = 10;
  host.config.write_latency_max = 90;
  host.config.ar_ready = 0.7;
  host.config.aw_ready = 0.7;
  host.config.w_ready = 0.6;
  host.config.r_stall = 0.2;
  host.config.interleave = true;
  host.errors.push_back({0x9000, 0x200, true, true});

  std::vector<uint8_t> fill(0x10000);
  for (auto& b : fill) b = uint8_t(rng.next());
  host.write_bytes(0, fill.data(), fill.size());
  std::vector<uint8_t> shadow = fill;

  struct Read {
    uint8_t id;
    uint64_t address;
    unsigned beats;
    unsigned got;
    uint64_t issued;
  };
  std::deque<Read> to_issue;
  for (int i = 0; i < 300; ++i) {
    const uint8_t id = uint8_t((rng.below(3) << 6) | rng.below(6));
    const unsigned beats = rng.range(1, 16);
    const uint64_t block = rng.below(0x10000 / 512);
    uint64_t address = block * 512 + 32 * rng.below(16 - beats + 1);
    if (address >= 0x8E00 && address < 0x9400) address = 0x9000;
    to_issue.push_back({id, address, beats, 0, 0});
  }
  std::map<uint8_t, std::deque<Read>> open;
  unsigned done = 0, interleaved = 0, reordered = 0, errors_seen = 0;
  uint64_t min_latency = ~0ull;
  int last_id = -1;
  unsigned issued_seq = 0, done_seq = 0;
  std::map<uint8_t, std::deque<unsigned>> order;

  // Writes, issued after the reads
  struct WriteJob {
    uint64_t address;
    unsigned beats;
    std::vector<uint32_t> strobes;
    Beat data;
  };
  std::deque<WriteJob> writes;
  for (int i = 0; i < 80; ++i) {
    WriteJob w;
    w.beats = rng.range(1, 16);
    w.address = 0x4000 + uint64_t(rng.below(16)) * 512;
    for (unsigned b = 0; b < w.beats; ++b) w.strobes.push_back(uint32_t(rng.next()));
    for (auto& word : w.data) word = uint32_t(rng.next());
    writes.push_back(w);
  }
  std::deque<WriteJob> w_queue;
  unsigned w_beat = 0, b_total = 0, b_error = 0;
  bool fault_write_sent = false;

  HostPins pins;
  bool aw_pending = false;
  WriteJob aw_job;
  for (uint64_t cycle = 1; cycle < 60000 && (done < 300 || b_total < 81); ++cycle) {
    host.drive(pins);
    pins.arvalid = !to_issue.empty();
    if (pins.arvalid) {
      pins.arid = to_issue.front().id;
      pins.araddr = to_issue.front().address;
      pins.arlen = uint8_t(to_issue.front().beats - 1);
    }
    pins.arsize = 5;
    pins.arburst = 1;
    pins.rready = rng.chance(0.8);
    if (!aw_pending && !writes.empty() && done == 300) {
      aw_job = writes.front();
      writes.pop_front();
      aw_pending = true;
    }
    if (!aw_pending && writes.empty() && done == 300 && b_total == 80 && !fault_write_sent) {
      // One write into the fault range
      aw_job = WriteJob{0x9000, 1, {0xFFFFFFFFu}, {}};
      aw_pending = true;
      fault_write_sent = true;
    }
    pins.awvalid = aw_pending;
    pins.awaddr = aw_job.address;
    pins.awlen = uint8_t(aw_job.beats - 1);
    pins.awsize = 5;
    pins.awburst = 1;
    pins.awid = 0x80 | uint8_t(aw_job.address >> 9 & 7);
    pins.wvalid = !w_queue.empty();
    if (pins.wvalid) {
      const WriteJob& w = w_queue.front();
      pins.wdata = w.data;
      pins.wdata[0] = w_beat;
      pins.wstrb = w.strobes[w_beat];
      pins.wlast = w_beat + 1 == w.beats;
    }
    pins.bready = rng.chance(0.7);
    const HostPins seen = pins;
    host.sample(cycle, seen, true);

    if (seen.arvalid && seen.arready) {
      Read r = to_issue.front();
      to_issue.pop_front();
      r.issued = cycle;
      order[r.id].push_back(issued_seq++);
      open[r.id].push_back(r);
    }
    if (seen.rvalid && seen.rready) {
      auto& queue = open[seen.rid];
      expect(!queue.empty(), "R for an ID with a read open");
      if (!queue.empty()) {
        Read& r = queue.front();
        if (r.got == 0) min_latency = std::min(min_latency, cycle - r.issued);
        if (last_id >= 0 && last_id != seen.rid && r.got > 0) ++interleaved;
        const bool faulty = r.address < 0x9200 && 0x9000 < r.address + 32ull * r.beats;
        if (faulty) {
          ++errors_seen;
          expect(seen.rresp == 2, "SLVERR inside the fault range");
        } else {
          expect(seen.rresp == 0, "OKAY outside the fault range");
          bool same = true;
          for (unsigned i = 0; i < 32; ++i) same &= beat_byte(seen.rdata, i) == fill[r.address + 32 * r.got + i];
          expect(same, format("read data id %02x address %llx beat %u", seen.rid, (unsigned long long)r.address, r.got));
        }
        ++r.got;
        expect(seen.rlast == (r.got == r.beats), "RLAST on the last beat only");
        if (r.got == r.beats) {
          const unsigned seq = order[seen.rid].front();
          order[seen.rid].pop_front();
          if (seq != done_seq) ++reordered;
          ++done_seq;
          queue.pop_front();
          ++done;
        }
        last_id = seen.rid;
      }
    }
    if (seen.awvalid && seen.awready) {
      w_queue.push_back(aw_job);
      aw_pending = false;
    }
    if (seen.wvalid && seen.wready) {
      const WriteJob& w = w_queue.front();
      for (unsigned i = 0; i < 32; ++i) {
        if ((seen.wstrb >> i) & 1) {
          const uint64_t at = w.address + 32 * w_beat + i;
          if (!(at >= 0x9000 && at < 0x9200)) shadow[at] = uint8_t(beat_byte(seen.wdata, i));
        }
      }
      if (++w_beat == w.beats) {
        w_queue.pop_front();
        w_beat = 0;
      }
    }
    if (seen.bvalid && seen.bready) {
      if (seen.bresp == 2) ++b_error;
      ++b_total;
    }
  }
  expect(done == 300, format("all reads answered (%u)", done));
  expect(b_total == 81, "all writes answered");
  expect(b_error == 1, "one write SLVERR in the fault range");
  expect(interleaved > 0, format("read data interleaved between IDs (%u)", interleaved));
  expect(reordered > 0, format("bursts completed out of issue order (%u)", reordered));
  expect(errors_seen > 0, "reads hit the fault range");
  expect(min_latency >= 40, format("no data before the minimum latency (%llu)", (unsigned long long)min_latency));
  std::vector<uint8_t> now(0x10000);
  host.read(0, now.size(), now.data());
  expect(now == shadow, "memory after strobed writes");
  expect(check.failures() == before, "no protocol error reported on legal traffic");

  // The rule checks must fire
  check.expect_violations(true);
  const unsigned legal = check.failures();
  HostPins bad;
  host.reset();
  host.config.ar_ready = 1.0;
  host.drive(bad);
  bad.arvalid = true;
  bad.arid = 0x00;
  bad.araddr = 0xFE0;
  bad.arlen = 1;
  bad.arsize = 5;
  bad.arburst = 1;
  host.sample(70000, bad, true);
  expect(check.failures() > legal, "a 4 KiB crossing is reported");
  const unsigned after_cross = check.failures();
  host.drive(bad);
  HostPins idle;
  host.sample(70001, idle, false);
  bad.araddr = 0x1E0;
  bad.arlen = 1;
  host.sample(70002, bad, false);
  expect(check.failures() >= after_cross + 2, "a 512-byte crossing data read with bus master enable low is reported");
  std::printf("host memory: %u deliberate rule violations reported, as required\n", check.failures() - legal);
  check.expect_violations(false);
  check.reset();
  for (unsigned i = 0; i < before; ++i) check.fail(0, "earlier self-test failure");
}

// A buffer slave for the back-end model
class BufSlave {
 public:
  explicit BufSlave(Rng& rng) : rng_(rng), memory_(0x82000, 0) {}
  std::vector<uint8_t>& memory() { return memory_; }
  void drive(BufPins& p) {
    p.arready = rng_.chance(0.8);
    p.awready = rng_.chance(0.8);
    p.wready = !aw_.empty() && rng_.chance(0.8);
    p.rvalid = !ar_.empty();
    if (p.rvalid) {
      const auto& r = ar_.front();
      for (unsigned i = 0; i < 32; ++i) set_beat_byte(p.rdata, i, memory_[r.address + 32 * r.sent + i]);
      p.rid = r.id;
      p.rlast = r.sent + 1 == r.beats;
      p.rresp = 0;
    }
    p.bvalid = !b_.empty();
    p.bid = p.bvalid ? b_.front() : 0;
    p.bresp = 0;
  }
  void sample(const BufPins& p) {
    if (p.arvalid && p.arready) ar_.push_back({p.arid, p.araddr, p.arlen + 1u, 0});
    if (p.rvalid && p.rready && ++ar_.front().sent == ar_.front().beats) ar_.pop_front();
    if (p.awvalid && p.awready) aw_.push_back({p.awid, p.awaddr, p.awlen + 1u, 0});
    if (p.wvalid && p.wready) {
      auto& w = aw_.front();
      for (unsigned i = 0; i < 32; ++i) memory_[w.address + 32 * w.sent + i] = uint8_t(beat_byte(p.wdata, i));
      if (++w.sent == w.beats) {
        b_.push_back(w.id);
        aw_.pop_front();
      }
    }
    if (p.bvalid && p.bready) b_.pop_front();
  }

 private:
  struct Burst {
    uint8_t id;
    uint32_t address;
    unsigned beats;
    unsigned sent;
  };
  Rng& rng_;
  std::vector<uint8_t> memory_;
  std::deque<Burst> ar_, aw_;
  std::deque<uint8_t> b_;
};

void test_backend() {
  std::printf("back end: write, read, PI records, errors, Write Zeroes, slot ownership\n");
  Checker& check = Checker::get();
  const unsigned before = check.failures();
  Rng rng(21);
  CtrlConfig config = sample_config(false);
  Backend backend(rng, config);
  backend.config.req_ready = 0.7;
  backend.config.r_ready = 0.8;
  backend.config.b_ready = 0.8;
  backend.errors.push_back({0xFF, 1, 200, 200, 0x02});
  BufSlave slave(rng);

  // Chunk data in slot 5: 8 blocks of 512 with PI records
  std::vector<uint8_t> data(4096);
  for (auto& b : data) b = uint8_t(rng.next());
  std::copy(data.begin(), data.end(), slave.memory().begin() + 5 * 0x1000);
  std::vector<uint8_t> records(64);
  for (int i = 0; i < 8; ++i) {
    const auto pi = Model::make_pi(data.data() + 512 * i, 512, 0x0A0A, 100 + i);
    std::copy(pi.begin(), pi.end(), records.begin() + 8 * i);
  }
  std::copy(records.begin(), records.end(), slave.memory().begin() + 0x80000 + 5 * 0x40);

  std::deque<MediaRequest> to_send;
  auto request = [&](uint8_t op, uint16_t tag, uint8_t slot, uint8_t ns, uint64_t lba, uint32_t n) {
    MediaRequest r;
    r.opcode = op;
    r.tag = tag;
    r.slot = slot;
    r.ns = ns;
    r.lba = lba;
    r.nblocks = n;
    r.last = true;
    r.pi = config.ns[ns].has_pi();
    r.apptag = 0x7777;
    r.reftag = 300;
    to_send.push_back(r);
  };
  std::vector<std::pair<MediaRequest, uint8_t>> statuses;
  std::map<uint16_t, uint64_t> sent_at;
  std::vector<uint64_t> latency;
  backend.on_status = [&](uint64_t cycle, const MediaRequest& r, uint8_t code) {
    statuses.push_back({r, code});
    latency.push_back(cycle - sent_at[r.tag]);
  };

  MediaPins media;
  BufPins buf;
  unsigned beat = 0;
  auto run = [&](size_t want, uint64_t limit) {
    for (uint64_t cycle = 1; cycle < limit && statuses.size() < want; ++cycle) {
      backend.drive(media, buf);
      slave.drive(buf);
      media.req_valid = !to_send.empty();
      if (media.req_valid) {
        std::array<uint32_t, 8> words;
        to_send.front().to_beats(words);
        for (int i = 0; i < 4; ++i) media.req_data[i] = words[4 * beat + i];
        media.req_last = beat == 1;
      }
      media.sts_ready = rng.chance(0.6);
      backend.sample(cycle, media, buf);
      slave.sample(buf);
      if (media.req_valid && media.req_ready) {
        if (beat == 1) {
          sent_at[to_send.front().tag] = cycle;
          to_send.pop_front();
        }
        beat ^= 1;
      }
    }
  };

  request(OpWrite, 1, 5, 1, 100, 8);
  run(1, 20000);
  expect(statuses.size() == 1 && statuses[0].second == 0 && statuses[0].first.tag == 1, "write status");
  bool stored = true;
  for (int i = 0; i < 8; ++i) {
    const auto b = backend.block(1, 100 + i);
    stored &= std::equal(data.begin() + 512 * i, data.begin() + 512 * (i + 1), b.begin()) &&
              std::equal(records.begin() + 8 * i, records.begin() + 8 * (i + 1), b.begin() + 512);
  }
  expect(stored, "written blocks and PI records reach the media store");

  request(OpRead, 2, 6, 1, 100, 8);
  request(OpRead, 3, 7, 1, 200, 1);
  request(OpRead, 4, 8, 2, 9, 1);
  request(OpWriteZeroes, 5, 0, 2, 40, 3);
  run(5, 40000);
  expect(statuses.size() == 5, "four more statuses");
  expect(std::equal(data.begin(), data.end(), slave.memory().begin() + 6 * 0x1000), "read data lands in slot 6");
  expect(std::equal(records.begin(), records.end(), slave.memory().begin() + 0x80000 + 6 * 0x40),
         "read PI records land in the slot metadata");
  for (const auto& s : statuses) {
    if (s.first.tag == 3) expect(s.second == 0x02, "injected media error on LBA 200");
    if (s.first.tag != 3) expect(s.second == 0x00, "success elsewhere");
  }
  const auto unwritten = backend.block(2, 9);
  expect(Model::check_pi(config.ns[2], unwritten.data(), unwritten.data() + 4096, 7, 0, 0, 9).ok(),
         "unwritten blocks carry valid PI");
  expect(std::equal(unwritten.begin(), unwritten.begin() + 4096, slave.memory().begin() + 8 * 0x1000),
         "unwritten 4 KiB block in slot 8");
  const auto zeroed = backend.block(2, 41);
  const auto zero_pi = Model::make_pi(std::vector<uint8_t>(4096, 0).data(), 4096, 0x7777, 300);
  expect(std::all_of(zeroed.begin(), zeroed.begin() + 4096, [](uint8_t b) { return b == 0; }) &&
             std::equal(zero_pi.begin(), zero_pi.end(), zeroed.begin() + 4096),
         "Write Zeroes with type 3 PI seeds");
  for (uint64_t l : latency) expect(l >= 480 && l <= 1920 + 400, format("media latency %llu cycles", (unsigned long long)l));
  expect(check.failures() == before, "no error on legal media traffic");

  // Two requests naming one slot must be reported
  check.expect_violations(true);
  request(OpRead, 6, 9, 0, 500, 8);
  request(OpRead, 7, 9, 0, 600, 8);
  run(7, 40000);
  const unsigned provoked = check.failures() - before;
  check.expect_violations(false);
  expect(provoked == 1, "a slot named by two requests in flight is reported");
  check.reset();
  for (unsigned i = 0; i < before; ++i) check.fail(0, "earlier self-test failure");
  std::printf("back end: the deliberate double slot use was reported, as required\n");
}

// APB master against a slave with wait states and an error address
void test_apb() {
  std::printf("APB master: wait states and PSLVERR\n");
  ApbMaster apb;
  ApbPins pins;
  std::map<uint16_t, uint32_t> regs;
  uint32_t got = 0;
  bool error = false;
  unsigned waits = 0;
  apb.write(0x2004, 0x12345678);
  apb.read(0x2004, [&](uint64_t, uint32_t value, bool err) { got = value; error = err; });
  apb.read(0x7FF0, [&](uint64_t, uint32_t, bool err) { error = err; });
  for (uint64_t cycle = 0; cycle < 100; ++cycle) {
    apb.drive(pins);
    pins.pready = pins.psel && pins.penable && (++waits % 3 == 0);
    pins.pslverr = pins.pready && pins.paddr == 0x7FF0;
    if (pins.pready && pins.pwrite) regs[pins.paddr] = pins.pwdata;
    pins.prdata = pins.pready && !pins.pwrite ? regs[pins.paddr] : 0;
    if (pins.pready && !pins.pwrite && pins.paddr == 0x2004) expect(!pins.pslverr, "no error on a mapped read");
    apb.sample(cycle, pins);
  }
  expect(got == 0x12345678, "APB write then read back");
  expect(error && apb.errors == 1, "PSLVERR reported");
  expect(apb.idle(), "APB queue drained");
}

// BAR0 ordering model on hand-made orders, explained and not
void test_bar_order() {
  std::printf("BAR0 order model: B order, data timing, monotone reads, FLR clear\n");
  auto base = [] {
    BarOrder m;
    m.track(0x2008, 1);
    m.track(0x200C, 0);
    m.set_cleared(0x200C, 1);
    m.track_constant(0x1000, 0);
    m.write_beat(10, 1, 0x2008, 2, 0x0F);
    m.write_response(12, 1);
    m.write_beat(20, 2, 0x2008, 3, 0x0F);
    m.write_response(22, 2);
    return m;
  };
  std::string report;
  BarOrder m = base();
  m.read_beat(15, 16, 0x2008, 2, 1);
  m.read_beat(18, 21, 0x2008, 2, 1);
  m.read_beat(25, 26, 0x2008, 3, 1);
  m.write_beat(30, 3, 0x1000, 7, 0x0F);
  m.read_beat(31, 32, 0x1000, 0, 1);
  expect(m.check(&report), "reads in order are explained: " + report);
  expect(m.final_values().at(0x2008) == 3, "final value is the last write");

  m = base();
  m.read_beat(23, 24, 0x2008, 2, 1);
  expect(!m.check(&report), "a read accepted after a B that misses that write is reported");
  m = base();
  m.read_beat(5, 8, 0x2008, 2, 1);
  expect(!m.check(&report), "a read whose data shows a write accepted later is reported");
  m = base();
  m.read_beat(21, 24, 0x2008, 3, 1);
  m.read_beat(21, 25, 0x2008, 2, 1);
  expect(!m.check(&report), "a later read that sees an older value is reported");
  m = base();
  m.write_beat(40, 4, 0x2008, 0x0000AB00, 0x02);
  m.write_response(42, 4);
  m.read_beat(43, 44, 0x2008, 0x0000AB03, 1);
  expect(m.check(&report), "strobed bytes merge into the dword: " + report);

  // An FLR clear acknowledged at cycle 15 with flr_done_o at 50: the write at 10 is lost, the one at 20 kept
  m = base();
  m.write_beat(30, 5, 0x2008, 0, 0xF0);
  m.flr_clear(15, 50);
  m.read_beat(16, 18, 0x2008, 0, 3);
  m.read_beat(60, 61, 0x2008, 0x0000000100000003ull, 3);
  expect(m.check(&report), "an FLR clear between the two writes explains the reads: " + report);
  expect(m.clear_position() == 1, "the clear is placed after the first write");
  m = base();
  m.flr_clear(15, 50);
  m.read_beat(60, 61, 0x2008, 0x0000000000000003ull, 3);
  expect(!m.check(&report), "a control dword left unmasked by an FLR is reported");
  m = base();
  m.flr_clear(25, 50);
  m.read_beat(60, 61, 0x2008, 0x0000000100000003ull, 3);
  expect(!m.check(&report), "a write accepted before the acknowledge that survives the FLR is reported");
}

// The whole harness against a serial stand-in for the controller
void test_loopback(bool corrupt) {
  std::printf("loopback: driver, host memory, back end and invariant checks against a serial stand-in%s\n",
              corrupt ? ", Read data corrupted on purpose" : "");
  Checker& check = Checker::get();
  const unsigned before = check.failures();
  CtrlConfig config;
  config.ns[0] = {true, 512, 0, 0, 1u << 20};
  config.ns[1] = {true, 4096, 0, 0, 1u << 18};
  FakeNvme fake;
  Bench b(fake, corrupt ? 9 : 5, false);
  b.model.config() = config;
  fake.host = &b.host;
  fake.model = &b.model;
  fake.corrupt_read = corrupt;
  b.fw_polling = false;
  b.progress_every = 0;
  HostMemConfig& h = b.host.config;
  h.read_latency_min = 20;
  h.read_latency_max = 200;
  h.write_latency_min = 10;
  h.write_latency_max = 100;
  h.interleave = true;
  h.ar_ready = h.aw_ready = h.w_ready = 0.8;
  h.r_stall = 0.1;
  b.backend.config.latency_min = 50;
  b.backend.config.latency_max = 300;
  b.driver.cq_doorbell_delay = 300;
  b.driver.cq_doorbell_batch = 2;
  b.reset();
  b.driver.define_queue(1, 16, 8, 1, 1);
  const QueueState& q = b.driver.queue(1);
  fake.add_queue(1, q.sq_base, 16, q.cq_base, 8, 1);
  fake.set_vector(1, 0xFEE00010, 0x4001);
  IrqCheck::Vector& v = b.irq.vectors[1];
  v.address = 0xFEE00010;
  v.data = 0x4001;
  b.irq.cq_vector[1] = 1;

  const unsigned total = corrupt ? 20 : 150;
  unsigned submitted = 0;
  const PtrMode modes[] = {PtrMode::Prp, PtrMode::PrpOffset, PtrMode::PrpChain, PtrMode::Sgl, PtrMode::SglBucket};
  const uint8_t opcodes[] = {OpRead, OpRead, OpWrite, OpWrite, OpFlush, OpWriteZeroes, OpDsm};
  while ((submitted < total || b.driver.outstanding()) && b.cycle < 3000000 && check.failures() < before + 5) {
    while (submitted < total && b.driver.outstanding(1) < 6 && !b.driver.sq_full(1)) {
      Pending p;
      Command& c = p.command;
      c.opcode = corrupt ? OpRead : opcodes[b.rng.below(7)];
      c.cid = b.driver.next_cid();
      c.nsid = 1 + b.rng.below(2);
      c.nlb = uint16_t(b.rng.below(40));
      c.slba = b.rng.below(5000);
      if (!b.driver.lba_free(uint8_t(c.nsid - 1), c.slba, c.blocks())) continue;
      if (c.opcode == OpDsm) c.dsm_nr = uint8_t(b.rng.below(4));
      if (submitted % 37 == 5) c.nsid = 6;  // an entry check failure now and then
      if (c.opcode == OpRead || c.opcode == OpWrite || c.opcode == OpDsm) {
        b.driver.build_pointer(p, b.model.stream_bytes(c), modes[b.rng.below(5)], c.opcode == OpRead);
        if (c.opcode != OpRead) b.driver.fill_write_stream(p);
      }
      b.driver.submit(1, std::move(p), false);
      ++submitted;
    }
    b.driver.ring_sq(1);
    b.step();
  }
  b.run(3000);
  b.driver.final_check(b.cycle, true);
  b.irq.final_check(b.cycle, false);
  const unsigned found = check.failures() - before;
  std::printf("loopback: %llu submitted, %llu completed, %llu media requests, %llu MSI-X messages, %u errors in %llu "
              "cycles\n",
              (unsigned long long)b.driver.stats.submitted, (unsigned long long)b.driver.stats.completed,
              (unsigned long long)b.backend.requests, (unsigned long long)b.msix.messages.size(), found,
              (unsigned long long)b.cycle);
  if (corrupt) {
    check.reset();
    for (unsigned i = 0; i < before; ++i) check.fail(0, "earlier self-test failure");
    expect(found > 0, "corrupted Read data is reported");
  } else {
    expect(found == 0 && b.driver.stats.completed == total, "loopback runs clean");
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vkh_dv_selftest>(context.get());

  // The clock runs through the stub top
  top->rst_ni = 1;
  top->clk_i = 0;
  top->eval();
  top->rst_ni = 0;
  top->eval();
  top->rst_ni = 1;
  top->eval();
  for (int i = 0; i < 4; ++i) {
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
  }
  expect(top->count_o == 4, "stub top counts edges");

  test_crc();
  test_walks();
  test_entry_checks();
  test_pi_and_predict();
  test_layouts();
  test_host_memory();
  test_backend();
  test_apb();
  test_bar_order();
  test_loopback(false);
  Checker::get().expect_violations(true);
  test_loopback(true);
  Checker::get().expect_violations(false);
  top->final();

  std::printf("%u checks, %u failures\n", g_checks, Checker::get().failures());
  if (Checker::get().failures()) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
