// Khanka-NVMe transaction-level model

#include "kh_tlm.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace kh {

uint16_t crc16_t10dif(const uint8_t* data, size_t length, uint16_t crc) {
  for (size_t i = 0; i < length; ++i) {
    for (int bit = 7; bit >= 0; --bit) {
      const bool in = ((data[i] >> bit) & 1) != 0;
      const bool top = (crc & 0x8000) != 0;
      crc = uint16_t(crc << 1);
      if (in != top) crc ^= 0x8BB7;
    }
  }
  return crc;
}

std::string Status::text() const {
  char buffer[16];
  std::snprintf(buffer, sizeof(buffer), "%xh/%02xh", sct, sc);
  return buffer;
}

Status media_status(uint8_t code) {
  switch (code) {
    case 0x00: return st::Success;
    case 0x01: return st::WriteFault;
    case 0x02: return st::UnrecoveredRead;
    case 0x03: return st::Deallocated;
    case 0x04: return st::AccessDenied;
    default: return st::InternalError;
  }
}

// Little-endian field access
static void put(uint8_t* base, unsigned offset, uint64_t value, unsigned bytes) {
  for (unsigned i = 0; i < bytes; ++i) base[offset + i] = uint8_t(value >> (8 * i));
}

static uint64_t get(const uint8_t* base, unsigned offset, unsigned bytes) {
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; ++i) value |= uint64_t(base[offset + i]) << (8 * i);
  return value;
}

void Command::to_sqe(uint8_t out[64]) const {
  std::memset(out, 0, 64);
  put(out, 0, opcode | (uint32_t(fuse & 3) << 8) | (uint32_t(psdt & 3) << 14) | (uint32_t(cid) << 16), 4);
  put(out, 4, nsid, 4);
  put(out, 24, dptr1, 8);
  put(out, 32, dptr2, 8);
  if (opcode == OpDsm) {
    put(out, 40, dsm_nr, 4);
    put(out, 44, dsm_attr, 4);
    return;
  }
  put(out, 40, slba, 8);
  const uint32_t cdw12 = nlb | (uint32_t(deac) << 25) | (uint32_t(prinfo & 0xF) << 26) | (uint32_t(fua) << 30);
  put(out, 48, cdw12, 4);
  put(out, 56, ilbrt, 4);
  put(out, 60, apptag | (uint32_t(appmask) << 16), 4);
}

Command Command::from_sqe(const uint8_t in[64]) {
  Command c;
  const uint32_t dw0 = uint32_t(get(in, 0, 4));
  c.opcode = uint8_t(dw0);
  c.fuse = (dw0 >> 8) & 3;
  c.psdt = (dw0 >> 14) & 3;
  c.cid = uint16_t(dw0 >> 16);
  c.nsid = uint32_t(get(in, 4, 4));
  c.dptr1 = get(in, 24, 8);
  c.dptr2 = get(in, 32, 8);
  if (c.opcode == OpDsm) {
    c.dsm_nr = uint8_t(get(in, 40, 1));
    c.dsm_attr = uint32_t(get(in, 44, 4));
    return c;
  }
  c.slba = get(in, 40, 8);
  const uint32_t cdw12 = uint32_t(get(in, 48, 4));
  c.nlb = uint16_t(cdw12);
  c.deac = (cdw12 >> 25) & 1;
  c.prinfo = (cdw12 >> 26) & 0xF;
  c.fua = (cdw12 >> 30) & 1;
  c.ilbrt = uint32_t(get(in, 56, 4));
  c.apptag = uint16_t(get(in, 60, 2));
  c.appmask = uint16_t(get(in, 62, 2));
  return c;
}

void MediaRequest::to_beats(std::array<uint32_t, 8>& w) const {
  w.fill(0);
  w[0] = opcode | (uint32_t(fua) << 8) | (uint32_t(dealloc) << 9) | (uint32_t(last) << 10) | (uint32_t(pi) << 11) |
         (uint32_t(tag) << 16);
  w[1] = chunk | (uint32_t(slot) << 16) | (uint32_t(ns) << 24);
  w[2] = uint32_t(lba);
  w[3] = uint32_t(lba >> 32);
  w[4] = nblocks;
  w[5] = reftag;
  w[6] = apptag | (uint32_t(appmask) << 16);
}

MediaRequest MediaRequest::from_beats(const std::array<uint32_t, 8>& w) {
  MediaRequest r;
  r.opcode = uint8_t(w[0]);
  r.fua = (w[0] >> 8) & 1;
  r.dealloc = (w[0] >> 9) & 1;
  r.last = (w[0] >> 10) & 1;
  r.pi = (w[0] >> 11) & 1;
  r.tag = uint16_t(w[0] >> 16);
  r.chunk = uint16_t(w[1]);
  r.slot = uint8_t(w[1] >> 16);
  r.ns = uint8_t(w[1] >> 24);
  r.lba = w[2] | (uint64_t(w[3]) << 32);
  r.nblocks = w[4];
  r.reftag = w[5];
  r.apptag = uint16_t(w[6]);
  r.appmask = uint16_t(w[6] >> 16);
  return r;
}

bool MediaRequest::fields_zero_ok(const std::array<uint32_t, 8>& w) const {
  return ((w[0] >> 12) & 0xF) == 0 && w[7] == 0 && tag < 512;
}

Completion Completion::decode(const uint8_t e[16]) {
  Completion c;
  c.dw0 = uint32_t(get(e, 0, 4));
  c.sqhd = uint16_t(get(e, 8, 2));
  c.sqid = uint16_t(get(e, 10, 2));
  c.cid = uint16_t(get(e, 12, 2));
  const uint16_t word = uint16_t(get(e, 14, 2));
  c.phase = word & 1;
  c.status.sc = uint8_t(word >> 1);
  c.status.sct = (word >> 9) & 7;
  c.more = (word >> 14) & 1;
  c.dnr = (word >> 15) & 1;
  return c;
}

void Completion::encode(uint8_t e[16]) const {
  std::memset(e, 0, 16);
  put(e, 0, dw0, 4);
  put(e, 8, sqhd, 2);
  put(e, 10, sqid, 2);
  put(e, 12, cid, 2);
  const uint16_t word = uint16_t(phase | (status.sc << 1) | ((status.sct & 7) << 9) | (more << 14) | (dnr << 15));
  put(e, 14, word, 2);
}

// PRP
Walk walk_prp(const HostView& host, uint64_t prp1, uint64_t prp2, uint64_t length, bool check_offsets) {
  Walk walk;
  const uint64_t first = std::min<uint64_t>(length, 4096 - (prp1 & 0xFFF));
  walk.segments.push_back({prp1, uint32_t(first), false});
  uint64_t left = length - first;
  if (left == 0) return walk;
  if (left <= 4096) {
    if (prp2 & 0xFFF) {
      walk.status = st::PrpOffsetInvalid;
      return walk;
    }
    walk.segments.push_back({prp2, uint32_t(left), false});
    return walk;
  }

  // Walk the list, chaining on the last entry of a page
  uint64_t entries = (left + 4095) / 4096;
  uint64_t cursor = prp2;
  while (entries > 0) {
    const uint64_t room = (4096 - (cursor & 0xFFF)) / 8;
    const bool chain = entries > room;
    const uint64_t data_entries = chain ? room - 1 : entries;
    for (uint64_t i = 0; i < data_entries; ++i) {
      const uint64_t at = cursor + 8 * i;
      walk.list_reads.push_back({at, 8});
      if (host.faulted(at, 8, false)) {
        walk.status = st::DataTransferError;
        return walk;
      }
      uint8_t raw[8];
      host.read(at, 8, raw);
      const uint64_t entry = get(raw, 0, 8);
      if (check_offsets && (entry & 0xFFF)) {
        walk.status = st::PrpOffsetInvalid;
        return walk;
      }
      const uint32_t piece = uint32_t(std::min<uint64_t>(left, 4096));
      walk.segments.push_back({entry, piece, false});
      left -= piece;
      --entries;
    }
    if (chain) {
      const uint64_t at = cursor + 8 * data_entries;
      walk.list_reads.push_back({at, 8});
      if (host.faulted(at, 8, false)) {
        walk.status = st::DataTransferError;
        return walk;
      }
      uint8_t raw[8];
      host.read(at, 8, raw);
      cursor = get(raw, 0, 8);
    }
  }
  return walk;
}

// SGL
Walk walk_sgl(const HostView& host, uint64_t dptr1, uint64_t dptr2, uint64_t length, bool is_read) {
  Walk walk;
  uint64_t left = length;

  struct Desc {
    uint64_t address;
    uint32_t length;
    uint8_t type;
    uint8_t subtype;
  };
  auto make = [](uint64_t a, uint64_t b) {
    return Desc{a, uint32_t(b), uint8_t(b >> 60), uint8_t((b >> 56) & 0xF)};
  };

  // Take one data or bit bucket descriptor; false on error
  auto take = [&](const Desc& d) {
    if (d.subtype != 0 || (d.type == 1 && !is_read)) {
      walk.status = st::SglTypeInvalid;
      return false;
    }
    const uint32_t piece = uint32_t(std::min<uint64_t>(left, d.length));
    if (piece) walk.segments.push_back({d.address, piece, d.type == 1});
    left -= piece;
    return true;
  };

  Desc current = make(dptr1, dptr2);
  bool in_last_segment = false;
  while (true) {
    if (current.type == 0 || current.type == 1) {
      if (!take(current)) return walk;
      if (left) walk.status = st::SglLengthInvalid;
      return walk;
    }
    if (current.type != 2 && current.type != 3) {
      walk.status = st::SglTypeInvalid;
      return walk;
    }
    if (in_last_segment || current.subtype != 0 || current.length == 0 || (current.length % 16) != 0) {
      walk.status = st::SglSegmentInvalid;
      return walk;
    }
    in_last_segment = current.type == 3;

    // Read the segment descriptor by descriptor
    const uint32_t count = current.length / 16;
    bool next_found = false;
    Desc next{};
    for (uint32_t i = 0; i < count && left; ++i) {
      const uint64_t at = current.address + 16ull * i;
      walk.list_reads.push_back({at, 16});
      if (host.faulted(at, 16, false)) {
        walk.status = st::DataTransferError;
        return walk;
      }
      uint8_t raw[16];
      host.read(at, 16, raw);
      const Desc d = make(get(raw, 0, 8), get(raw, 8, 8));
      if (d.type == 2 || d.type == 3) {
        if (in_last_segment || i != count - 1) {
          walk.status = st::SglSegmentInvalid;
          return walk;
        }
        next = d;
        next_found = true;
        break;
      }
      if (d.type > 3) {
        walk.status = st::SglTypeInvalid;
        return walk;
      }
      if (!take(d)) return walk;
    }
    if (left == 0) return walk;
    if (!next_found) {
      walk.status = st::SglLengthInvalid;
      return walk;
    }
    current = next;
  }
}

// Model
uint64_t Model::stream_bytes(const Command& command) const {
  if (command.opcode == OpDsm) return 16ull * (uint32_t(command.dsm_nr) + 1);
  if (command.opcode != OpRead && command.opcode != OpWrite) return 0;
  const NsFormat& format = config_.ns[(command.nsid - 1) & 7];
  const bool strip = (command.prinfo & Pract) && format.has_pi();
  const uint32_t unit = format.lba_bytes + (strip ? 0 : format.meta_bytes);
  return uint64_t(unit) * command.blocks();
}

Status Model::check_entry(const Command& c, bool cid_conflict) const {
  const bool io_known =
      c.opcode == OpRead || c.opcode == OpWrite || c.opcode == OpFlush || c.opcode == OpWriteZeroes || c.opcode == OpDsm;
  if (!io_known) return st::InvalidOpcode;
  if (c.fuse != 0 || c.psdt == 3 || (c.psdt != 0 && config_.lean)) return st::InvalidField;

  // Flush of every namespace is not supported, so FFFFFFFFh is refused like any other NSID
  if (c.nsid == 0 || c.nsid > config_.namespaces || !config_.ns[c.nsid - 1].valid) return st::InvalidNamespace;

  const bool has_lba = c.opcode == OpRead || c.opcode == OpWrite || c.opcode == OpWriteZeroes;
  const NsFormat& format = config_.ns[c.nsid - 1];
  // PRACT alone on a namespace without PI is ignored, a PRCHK bit is refused
  if (has_lba && ((config_.lean && c.prinfo != 0) || (!format.has_pi() && (c.prinfo & 7) != 0))) {
    return st::InvalidField;
  }

  const bool has_data = c.opcode == OpRead || c.opcode == OpWrite || c.opcode == OpDsm;
  if (has_data && c.psdt == 0 && (c.dptr1 & 3)) return st::PrpOffsetInvalid;
  if (cid_conflict) return st::CidConflict;

  if (has_lba) {
    if (c.slba + c.blocks() > format.size_blocks || c.slba + c.blocks() < c.slba) return st::LbaOutOfRange;
    if (c.opcode != OpWriteZeroes && stream_bytes(c) > config_.mdts_bytes) return st::InvalidField;
  }
  return st::Success;
}

std::array<uint8_t, 8> Model::make_pi(const uint8_t* data, uint32_t length, uint16_t apptag, uint32_t reftag) {
  const uint16_t guard = crc16_t10dif(data, length);
  return {uint8_t(guard >> 8), uint8_t(guard), uint8_t(apptag >> 8), uint8_t(apptag),
          uint8_t(reftag >> 24), uint8_t(reftag >> 16), uint8_t(reftag >> 8), uint8_t(reftag)};
}

uint32_t Model::block_reftag(const NsFormat& format, uint32_t ilbrt, uint32_t index) {
  return format.pi_type == 3 ? ilbrt : ilbrt + index;
}

Status Model::check_pi(const NsFormat& format, const uint8_t* data, const uint8_t* pi, uint8_t prinfo, uint16_t apptag,
                       uint16_t appmask, uint32_t reftag) {
  const uint16_t guard = uint16_t((pi[0] << 8) | pi[1]);
  const uint16_t app = uint16_t((pi[2] << 8) | pi[3]);
  const uint32_t ref = (uint32_t(pi[4]) << 24) | (uint32_t(pi[5]) << 16) | (uint32_t(pi[6]) << 8) | pi[7];
  // Escape values turn every check of the block off
  if (format.pi_type != 3 && app == 0xFFFF) return st::Success;
  if (format.pi_type == 3 && app == 0xFFFF && ref == 0xFFFFFFFFu) return st::Success;
  if ((prinfo & PrchkGuard) && guard != crc16_t10dif(data, format.lba_bytes)) return st::GuardError;
  if ((prinfo & PrchkApp) && ((app ^ apptag) & appmask) != 0) return st::AppTagError;
  if ((prinfo & PrchkRef) && format.pi_type != 3 && ref != reftag) return st::RefTagError;
  return st::Success;
}

Expectation Model::predict(const Command& c, bool cid_conflict, const HostView& host, const MediaView& media) const {
  Expectation e;
  e.status = check_entry(c, cid_conflict);
  if (!e.status.ok()) {
    e.entry_failure = true;
    e.dnr = true;
    return e;
  }

  const bool broadcast = c.nsid == 0xFFFFFFFFu;
  const uint8_t ns = broadcast ? 0 : uint8_t(c.nsid - 1);
  const NsFormat format = broadcast ? NsFormat{} : config_.ns[ns];

  // Single-request commands
  if (c.opcode == OpFlush || c.opcode == OpWriteZeroes) {
    MediaRequest r;
    r.opcode = c.opcode;
    r.ns = ns;
    r.last = true;
    if (c.opcode == OpWriteZeroes) {
      r.fua = c.fua;
      r.dealloc = c.deac;
      r.lba = c.slba;
      r.nblocks = c.blocks();
      r.pi = format.has_pi();
      r.reftag = c.ilbrt;
      r.apptag = c.apptag;
      r.appmask = c.appmask;
    }
    e.media_ns_any = broadcast;
    e.media.push_back(r);
    e.status = media_status(media.error_code(c.opcode, ns, r.lba, r.nblocks));
    return e;
  }

  // Chunks, known before the pointers are walked because a Read asks for media at once
  const uint32_t per_chunk = 4096 / format.lba_bytes;
  const uint32_t blocks = c.blocks();
  const uint32_t chunks = (blocks + per_chunk - 1) / per_chunk;
  for (uint32_t k = 0; k < chunks && c.opcode != OpDsm; ++k) {
    MediaRequest r;
    r.opcode = c.opcode;
    r.fua = c.fua;
    r.ns = ns;
    r.chunk = uint16_t(k);
    r.lba = c.slba + uint64_t(k) * per_chunk;
    r.nblocks = std::min(per_chunk, blocks - k * per_chunk);
    r.last = k + 1 == chunks;
    r.pi = format.has_pi();
    e.media.push_back(r);
  }

  // Pointers
  e.stream_bytes = stream_bytes(c);
  e.data_moves = true;
  const bool is_read = c.opcode == OpRead;
  e.walk = c.psdt == 0 ? walk_prp(host, c.dptr1, c.dptr2, e.stream_bytes)
                       : walk_sgl(host, c.dptr1, c.dptr2, e.stream_bytes, is_read);
  if (!e.walk.status.ok()) {
    e.status = e.walk.status;
    e.chunks_before_error = chunks;
    return e;
  }

  if (c.opcode == OpDsm) {
    for (const Segment& s : e.walk.segments) {
      if (host.faulted(s.address, s.length, false)) {
        e.status = st::DataTransferError;
        return e;
      }
      std::vector<uint8_t> bytes(s.length);
      host.read(s.address, s.length, bytes.data());
      e.dsm_ranges.insert(e.dsm_ranges.end(), bytes.begin(), bytes.end());
    }
    MediaRequest r;
    r.opcode = OpDsm;
    r.ns = ns;
    r.last = true;
    e.media.push_back(r);
    e.status = media_status(media.error_code(OpDsm, ns, 0, 0));
    return e;
  }

  const bool strip = (c.prinfo & Pract) && format.has_pi();
  const uint32_t host_meta = strip ? 0 : format.meta_bytes;
  const uint32_t unit = format.lba_bytes + host_meta;
  const uint32_t stored = format.lba_bytes + format.meta_bytes;

  if (!is_read) {
    // Gather the host stream
    std::vector<uint8_t> stream;
    stream.reserve(e.stream_bytes);
    for (const Segment& s : e.walk.segments) {
      if (host.faulted(s.address, s.length, false)) {
        e.status = st::DataTransferError;
        return e;
      }
      const size_t at = stream.size();
      stream.resize(at + s.length);
      host.read(s.address, s.length, stream.data() + at);
    }

    // Form the media blocks, checking PI as the command asks
    for (uint32_t i = 0; i < blocks; ++i) {
      const uint8_t* data = stream.data() + size_t(i) * unit;
      std::vector<uint8_t> block(data, data + format.lba_bytes);
      if (format.meta_bytes) {
        if (strip) {
          const auto pi = make_pi(data, format.lba_bytes, c.apptag, block_reftag(format, c.ilbrt, i));
          block.insert(block.end(), pi.begin(), pi.end());
        } else {
          const uint8_t* meta = data + format.lba_bytes;
          if (format.has_pi() && !(c.prinfo & Pract)) {
            const Status check = check_pi(format, data, meta, c.prinfo, c.apptag, c.appmask,
                                          block_reftag(format, c.ilbrt, i));
            if (!check.ok()) {
              e.status = check;
              e.chunks_before_error = i / per_chunk;
              return e;
            }
          }
          block.insert(block.end(), meta, meta + format.meta_bytes);
        }
      }
      e.blocks[c.slba + i] = std::move(block);
    }
    e.chunks_before_error = chunks;
    for (const MediaRequest& r : e.media) {
      const uint8_t code = media.error_code(OpWrite, ns, r.lba, r.nblocks);
      if (code) {
        e.status = media_status(code);
        break;
      }
    }
    return e;
  }

  // Read: media first, then PI, then the host stream
  for (const MediaRequest& r : e.media) {
    const uint8_t code = media.error_code(OpRead, ns, r.lba, r.nblocks);
    if (code) {
      e.status = media_status(code);
      return e;
    }
  }
  std::vector<uint8_t> stream;
  stream.reserve(e.stream_bytes);
  for (uint32_t i = 0; i < blocks; ++i) {
    const std::vector<uint8_t> block = media.block(ns, c.slba + i);
    if (block.size() != stored) {
      e.status = st::InternalError;
      return e;
    }
    if (format.has_pi()) {
      const Status check = check_pi(format, block.data(), block.data() + format.lba_bytes, c.prinfo, c.apptag,
                                    c.appmask, block_reftag(format, c.ilbrt, i));
      if (!check.ok()) {
        e.status = check;
        return e;
      }
    }
    stream.insert(stream.end(), block.begin(), block.begin() + unit);
  }
  size_t at = 0;
  for (const Segment& s : e.walk.segments) {
    if (!s.bucket) {
      if (host.faulted(s.address, s.length, true)) {
        e.status = st::DataTransferError;
        e.host_bytes.clear();
        return e;
      }
      for (uint32_t i = 0; i < s.length; ++i) e.host_bytes[s.address + i] = stream[at + i];
    }
    at += s.length;
  }
  return e;
}

}  // namespace kh
