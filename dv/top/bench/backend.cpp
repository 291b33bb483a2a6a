// Flash back-end model

#include "backend.h"

#include <algorithm>

namespace kh {

std::vector<uint8_t> Backend::default_block(uint8_t ns, uint64_t lba) const {
  const NsFormat& f = ns_format(ns);
  std::vector<uint8_t> block(f.lba_bytes + f.meta_bytes);
  uint64_t x = (uint64_t(ns) << 56) ^ (lba * 0x9E3779B97F4A7C15ull) ^ 0xA5A5;
  for (uint32_t i = 0; i < f.lba_bytes; ++i) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    block[i] = uint8_t(x);
  }
  if (f.meta_bytes == 8) {
    if (f.has_pi()) {
      const auto pi = Model::make_pi(block.data(), f.lba_bytes, 0, uint32_t(lba));
      std::copy(pi.begin(), pi.end(), block.begin() + f.lba_bytes);
    } else {
      for (uint32_t i = 0; i < 8; ++i) block[f.lba_bytes + i] = uint8_t(lba * 3 + i);
    }
  }
  return block;
}

std::vector<uint8_t> Backend::block(uint8_t ns, uint64_t lba) const {
  auto it = media_.find({ns, lba});
  return it == media_.end() ? default_block(ns, lba) : it->second;
}

uint8_t Backend::error_code(uint8_t opcode, uint8_t ns, uint64_t lba, uint32_t blocks) const {
  for (const MediaError& e : errors) {
    if (e.opcode != 0xFF && e.opcode != opcode) continue;
    if (e.ns != ns) continue;
    if (opcode == OpFlush || opcode == OpDsm) return e.code;
    if (lba <= e.lba_last && e.lba_first < lba + blocks) return e.code;
  }
  return 0;
}

void Backend::probe(const BufferProbe& p) {
  OpenProbe open;
  open.request = p;
  probes_[next_probe_] = open;
  Burst burst{0, p.address, p.beats, 0, 0, 0, next_probe_};
  (p.write ? aw_queue_ : ar_queue_).push_back(burst);
  ++next_probe_;
}

void Backend::answer_probe(uint64_t cycle, int64_t index) {
  auto it = probes_.find(index);
  OpenProbe& open = it->second;
  const BufferProbe& p = open.request;
  ++probes_answered;
  if (open.error != p.expect_error)
    Checker::get().fail(cycle, format("buffer probe %s %05x: %s, expected %s", p.write ? "write" : "read", p.address,
                                      open.error ? "SLVERR" : "OKAY", p.expect_error ? "SLVERR" : "OKAY"));
  if (open.held_job >= 0) {
    auto job = jobs_.find(uint64_t(open.held_job));
    if (job != jobs_.end() && job->second.held) --job->second.held;
  }
  if (p.done) p.done(cycle, open.error, open.data);
  probes_.erase(it);
}

void Backend::reset() {
  jobs_.clear();
  probes_.clear();
  slot_owner_.clear();
  read_chunks_.clear();
  have_first_ = false;
  ar_queue_.clear();
  aw_queue_.clear();
  r_wait_.clear();
  w_queue_.clear();
  b_wait_.clear();
  ar_valid_ = aw_valid_ = w_valid_ = sts_valid_ = false;
  w_beat_ = 0;
  req_hold_.reset();
}

// Cut the slot data and metadata into bursts
void Backend::plan(Job& job) {
  const MediaRequest& r = job.request;
  const NsFormat& f = ns_format(r.ns);
  const bool to_slot = r.opcode == OpRead;
  job.data_bytes = r.opcode == OpDsm ? 4096 : r.nblocks * f.lba_bytes;
  job.meta_bytes = (r.opcode == OpDsm || f.meta_bytes == 0) ? 0 : r.nblocks * 8;
  const uint32_t meta_padded = (job.meta_bytes + 31) & ~31u;
  if (to_slot) {
    job.data.assign(job.data_bytes + meta_padded, 0);
    for (uint32_t i = 0; i < r.nblocks; ++i) {
      const std::vector<uint8_t> b = block(r.ns, r.lba + i);
      std::copy(b.begin(), b.begin() + f.lba_bytes, job.data.begin() + size_t(i) * f.lba_bytes);
      if (job.meta_bytes) std::copy(b.begin() + f.lba_bytes, b.end(), job.data.begin() + job.data_bytes + 8 * i);
    }
  } else {
    job.data.assign(job.data_bytes + meta_padded, 0);
  }

  auto cut = [&](uint32_t base, uint32_t offset, uint32_t bytes, uint32_t useful) {
    uint32_t done = 0;
    while (done < bytes) {
      const uint32_t beats = std::min<uint32_t>(config.burst_beats, (bytes - done) / 32);
      Burst b{0, base + done, beats, 0, offset + done, std::min(useful - std::min(useful, done), beats * 32)};
      (to_slot ? aw_queue_ : ar_queue_).push_back(b);
      ++job.total_bursts;
      done += beats * 32;
    }
  };
  const uint32_t slot_base = uint32_t(r.slot) << 12;
  const uint32_t meta_base = 0x80000u + uint32_t(r.slot) * 0x40u;
  cut(slot_base, 0, (job.data_bytes + 31) & ~31u, job.data_bytes);
  if (meta_padded) cut(meta_base, job.data_bytes, meta_padded, job.meta_bytes);
  job.bursts_left = job.total_bursts;
}

void Backend::drive(MediaPins& media, BufPins& buf) {
  req_ready_ = rng_.chance(config.req_ready);
  media.req_ready = req_ready_;

  // Start jobs that are due
  for (auto& entry : jobs_) {
    Job& job = entry.second;
    if (job.phase != Phase::Wait || job.due > now_) continue;
    if (job.request.opcode == OpRead || job.request.opcode == OpWrite || job.request.opcode == OpDsm) {
      job.phase = Phase::Data;
      const size_t ar_before = ar_queue_.size();
      const size_t aw_before = aw_queue_.size();
      plan(job);
      for (size_t i = ar_before; i < ar_queue_.size(); ++i) ar_queue_[i].job = entry.first;
      for (size_t i = aw_before; i < aw_queue_.size(); ++i) aw_queue_[i].job = entry.first;
      if (job.total_bursts == 0) job.phase = Phase::Done;
    } else {
      job.phase = Phase::Done;
    }
  }

  // Buffer read address
  if (!ar_valid_ && !ar_queue_.empty()) {
    ar_burst_ = ar_queue_.front();
    ar_queue_.pop_front();
    ar_valid_ = true;
  }
  buf.arvalid = ar_valid_;
  buf.araddr = ar_burst_.address;
  buf.arlen = uint8_t(ar_burst_.beats - 1);
  buf.arsize = 5;
  buf.arburst = 1;
  buf.arid = ar_id_;
  buf.rready = rng_.chance(config.r_ready);

  // Buffer write address and data
  if (!aw_valid_ && !aw_queue_.empty()) {
    aw_burst_ = aw_queue_.front();
    aw_queue_.pop_front();
    aw_valid_ = true;
  }
  buf.awvalid = aw_valid_;
  buf.awaddr = aw_burst_.address;
  buf.awlen = uint8_t(aw_burst_.beats - 1);
  buf.awsize = 5;
  buf.awburst = 1;
  buf.awid = uint8_t(aw_id_ | 0x20);
  w_valid_ = !w_queue_.empty();
  buf.wstrb = 0xFFFFFFFFu;
  if (w_valid_) {
    const Burst& b = w_queue_.front();
    if (b.probe >= 0) {
      const BufferProbe& p = probes_.at(b.probe).request;
      buf.wdata = p.data;
      buf.wstrb = p.strobe;
    } else {
      const Job& job = jobs_.at(b.job);
      const uint32_t offset = b.offset + 32 * w_beat_;
      for (unsigned i = 0; i < 32; ++i) set_beat_byte(buf.wdata, i, job.data[offset + i]);
    }
    buf.wlast = w_beat_ + 1 == b.beats;
  }
  buf.wvalid = w_valid_;
  buf.bready = rng_.chance(config.b_ready);

  // Status
  if (!sts_valid_) {
    std::vector<uint64_t> done;
    for (auto& entry : jobs_) {
      if (entry.second.phase == Phase::Done && !entry.second.held) done.push_back(entry.first);
    }
    if (!done.empty() && rng_.chance(config.sts_valid)) {
      sts_job_ = done[rng_.below(uint32_t(done.size()))];
      sts_valid_ = true;
    }
  }
  media.sts_valid = sts_valid_;
  media.sts_last = sts_valid_;
  media.sts_data.fill(0);
  if (sts_valid_) {
    const Job& job = jobs_.at(sts_job_);
    media.sts_data[0] = job.request.tag | (uint32_t(job.request.chunk) << 16);
    media.sts_data[1] = job.request.slot | (uint32_t(job.code) << 8);
  }
}

void Backend::sample(uint64_t cycle, const MediaPins& media, const BufPins& buf) {
  now_ = cycle;
  Checker& check = Checker::get();

  // Requests
  req_hold_.sample(cycle, media.req_valid, media.req_ready, {media.req_data, media.req_last});
  if (media.req_valid && media.req_ready) {
    if (!have_first_) {
      if (media.req_last) check.fail(cycle, "media request: TLAST on the first beat");
      first_ = media.req_data;
      have_first_ = true;
    } else {
      if (!media.req_last) check.fail(cycle, "media request: no TLAST on the second beat");
      have_first_ = false;
      std::array<uint32_t, 8> words{};
      for (int i = 0; i < 4; ++i) {
        words[i] = first_[i];
        words[4 + i] = media.req_data[i];
      }
      MediaRequest r = MediaRequest::from_beats(words);
      if (!r.fields_zero_ok(words)) check.fail(cycle, format("media request tag %u: reserved bits set", r.tag));
      const bool known = r.opcode == OpRead || r.opcode == OpWrite || r.opcode == OpFlush ||
                         r.opcode == OpWriteZeroes || r.opcode == OpDsm;
      if (!known) check.fail(cycle, format("media request tag %u: opcode %02x", r.tag, r.opcode));
      const bool has_slot = r.opcode == OpRead || r.opcode == OpWrite || r.opcode == OpDsm;
      if (has_slot) {
        if (r.slot >= 128) check.fail(cycle, format("media request tag %u: slot %u out of range", r.tag, r.slot));
        auto owner = slot_owner_.find(r.slot);
        if (owner != slot_owner_.end())
          check.fail(cycle, format("media request tag %u chunk %u: slot %u is still held by tag %u", r.tag, r.chunk,
                                   r.slot, owner->second));
        slot_owner_[r.slot] = r.tag;
      }
      if (r.opcode == OpRead && ++read_chunks_[r.tag] > config.max_read_chunks_per_tag)
        check.fail(cycle, format("media request tag %u: more than %u read chunks in flight", r.tag,
                                 config.max_read_chunks_per_tag));
      for (const auto& entry : jobs_) {
        if (entry.second.request.tag == r.tag && entry.second.request.chunk == r.chunk && r.opcode != OpFlush)
          check.fail(cycle, format("media request tag %u chunk %u is already in flight", r.tag, r.chunk));
      }
      Job job;
      job.request = r;
      job.due = cycle + (latency ? latency(r) : rng_.range(config.latency_min, config.latency_max));
      job.code = error_code(r.opcode, r.ns, r.lba, r.nblocks);
      if (!job.code && rng_.chance(config.error_chance)) job.code = config.error_code_random;
      jobs_[next_job_++] = job;
      ++requests;
      max_in_flight = std::max<uint64_t>(max_in_flight, jobs_.size());
      if (on_request) on_request(cycle, r);
    }
  }

  // Buffer reads
  if (ar_valid_ && buf.arready) {
    r_wait_[ar_id_].push_back(ar_burst_);
    ar_id_ = uint8_t((ar_id_ + 1) & 0x1F);
    ar_valid_ = false;
  }
  if (buf.rvalid && buf.rready) {
    auto it = r_wait_.find(buf.rid);
    if (it == r_wait_.end() || it->second.empty()) {
      check.fail(cycle, format("buffer R: id %u has no burst", buf.rid));
    } else {
      Burst& b = it->second.front();
      if (b.probe >= 0) {
        OpenProbe& open = probes_.at(b.probe);
        open.error |= buf.rresp != 0;
        open.data.push_back(buf.rdata);
        if (buf.rresp != 0 && buf.rdata != Beat{})
          check.fail(cycle, format("buffer probe read %05x: SLVERR beat with nonzero data", open.request.address));
        const bool last = ++b.done == b.beats;
        if (buf.rlast != last) check.fail(cycle, format("buffer R: RLAST %d on probe beat %u of %u", buf.rlast, b.done,
                                                        b.beats));
        if (last) {
          const int64_t index = b.probe;
          it->second.pop_front();
          answer_probe(cycle, index);
        }
      } else {
        Job& job = jobs_.at(b.job);
        if (buf.rresp != 0)
          check.fail(cycle, format("buffer R: response %u for slot %u tag %u", buf.rresp, job.request.slot,
                                   job.request.tag));
        for (unsigned i = 0; i < 32; ++i) job.data[b.offset + 32 * b.done + i] = uint8_t(beat_byte(buf.rdata, i));
        ++b.done;
        ++buffer_beats;
        const bool last = b.done == b.beats;
        if (buf.rlast != last) check.fail(cycle, format("buffer R: RLAST %d on beat %u of %u", buf.rlast, b.done,
                                                        b.beats));
        if (last) {
          it->second.pop_front();
          if (--job.bursts_left == 0) {
            job.phase = Phase::Done;
            std::vector<uint8_t> content(job.data.begin(), job.data.begin() + job.data_bytes + job.meta_bytes);
            if (on_slot_read) on_slot_read(cycle, job.request, content);
          }
        }
      }
    }
  }

  // Buffer writes
  if (aw_valid_ && buf.awready) {
    w_queue_.push_back(aw_burst_);
    b_wait_[uint8_t(aw_id_ | 0x20)].push_back(aw_burst_);
    aw_id_ = uint8_t((aw_id_ + 1) & 0x1F);
    aw_valid_ = false;
  }
  if (w_valid_ && buf.wready) {
    if (w_queue_.front().probe < 0) ++buffer_beats;
    if (++w_beat_ == w_queue_.front().beats) {
      w_queue_.pop_front();
      w_beat_ = 0;
    }
  }
  if (buf.bvalid && buf.bready) {
    auto it = b_wait_.find(buf.bid);
    if (it == b_wait_.end() || it->second.empty()) {
      check.fail(cycle, format("buffer B: id %u has no burst", buf.bid));
    } else if (it->second.front().probe >= 0) {
      const int64_t index = it->second.front().probe;
      it->second.pop_front();
      probes_.at(index).error = buf.bresp != 0;
      answer_probe(cycle, index);
    } else {
      const uint64_t job_id = it->second.front().job;
      Job& job = jobs_.at(job_id);
      it->second.pop_front();
      if (buf.bresp != 0)
        check.fail(cycle, format("buffer B: response %u for slot %u tag %u", buf.bresp, job.request.slot,
                                 job.request.tag));
      if (--job.bursts_left == 0) {
        job.phase = Phase::Done;
        // Write one partial-strobe beat of garbage into the filled slot; the status waits for its SLVERR
        if (job.request.opcode == OpRead && partial_strobe_probes) {
          --partial_strobe_probes;
          BufferProbe p;
          p.write = true;
          p.address = (uint32_t(job.request.slot) << 12) + 32 * rng_.below(std::max(1u, job.data_bytes / 32));
          p.strobe = 0xFFFFFFFFu >> (1 + rng_.below(31));
          for (auto& word : p.data) word = uint32_t(rng_.next());
          probe(p);
          probes_.at(next_probe_ - 1).held_job = int64_t(job_id);
          ++job.held;
        }
      }
    }
  }

  // Status
  if (sts_valid_ && media.sts_ready) {
    Job job = jobs_.at(sts_job_);
    jobs_.erase(sts_job_);
    sts_valid_ = false;
    ++statuses;
    const MediaRequest& r = job.request;
    if (r.opcode == OpRead || r.opcode == OpWrite || r.opcode == OpDsm) slot_owner_.erase(r.slot);
    if (r.opcode == OpRead) --read_chunks_[r.tag];
    const NsFormat& f = ns_format(r.ns);
    if (job.code == 0 && r.opcode == OpWrite) {
      for (uint32_t i = 0; i < r.nblocks; ++i) {
        std::vector<uint8_t> b(job.data.begin() + size_t(i) * f.lba_bytes,
                               job.data.begin() + size_t(i + 1) * f.lba_bytes);
        if (job.meta_bytes) b.insert(b.end(), job.data.begin() + job.data_bytes + 8 * i,
                                     job.data.begin() + job.data_bytes + 8 * i + 8);
        media_[{r.ns, r.lba + i}] = b;
      }
    }
    if (job.code == 0 && r.opcode == OpWriteZeroes) {
      for (uint32_t i = 0; i < r.nblocks; ++i) {
        std::vector<uint8_t> b(f.lba_bytes + f.meta_bytes, 0);
        if (f.has_pi() && r.pi) {
          const auto pi = Model::make_pi(b.data(), f.lba_bytes, r.apptag, Model::block_reftag(f, r.reftag, i));
          std::copy(pi.begin(), pi.end(), b.begin() + f.lba_bytes);
        }
        media_[{r.ns, r.lba + i}] = b;
      }
    }
    if (on_status) on_status(cycle, r, job.code);
  }
}

}  // namespace kh
