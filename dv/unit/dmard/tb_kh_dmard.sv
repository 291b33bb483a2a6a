// kh_dmard testbench

module tb_kh_dmard;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int unsigned NumStreams = 8;
  localparam int unsigned NumWalkers = 4;
  // The layout size keeps 8 tags, so its latency-bound phases run several times longer
  localparam bit FewTags = (Cfg.rd_tags < 64);
  localparam longint unsigned MaxCycles = FewTags ? 6000000 : 2000000;
  localparam longint unsigned PhaseLimit = FewTags ? 1200000 : 300000;
  localparam longint unsigned StallLimit = 20000;
  localparam int unsigned Reserve = Cfg.rd_tags_per_walker;
  localparam bit ReserveFits = (Reserve * NumStreams <= Cfg.rd_tags);
  // Tags kept for the locked chunk where the per-stream reserve does not fit
  localparam int unsigned LockReserve = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and the design
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic clr;
  logic busy;
  kh_pm_ctl_t pm_ctl;
  logic [Cfg.num_tags-1:0] cancel;
  kh_seg_t seg;
  logic seg_valid;
  logic seg_ready;
  kh_walker_rel_t rel;
  logic rel_valid;
  logic rel_ready;
  axi_rd_req_t rd_req;
  axi_rd_rsp_t rd_rsp;
  kh_beat_t beat;
  logic beat_valid;
  logic beat_ready;
  kh_evt_t evt;
  logic evt_valid;
  logic evt_ready;

  kh_dmard #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clr_i       (clr),
      .busy_o      (busy),
      .pm_ctl_i    (pm_ctl),
      .cancel_i    (cancel),
      .seg_i       (seg),
      .seg_valid_i (seg_valid),
      .seg_ready_o (seg_ready),
      .rel_o       (rel),
      .rel_valid_o (rel_valid),
      .rel_ready_i (rel_ready),
      .axi_rd_req_o(rd_req),
      .axi_rd_rsp_i(rd_rsp),
      .beat_o      (beat),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .evt_o       (evt),
      .evt_valid_o (evt_valid),
      .evt_ready_i (evt_ready)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // Host memory content is a hash of the byte address
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned h;
    h = (addr + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return h[47:40] ^ h[63:56];
  endfunction

  class Burst;
    longint unsigned addr;
    int unsigned bytes;
    int unsigned beats;
    int unsigned stream_pos;
    int unsigned chunk;
  endclass

  class Spec;
    longint unsigned base;
    int unsigned off0;
    int unsigned total;
    int unsigned chunk_size;
    int unsigned split_percent;
    int unsigned seg_max;
    bit seg_random;
    bit err_inj;
    bit do_cancel;
    bit silent_stop;
    bit stop_on_start;
    int pause_at = -1;
  endclass

  class Cmd;
    int unsigned tag;
    int unsigned walker;
    kh_seg_t segs[$];
    Burst bursts[$];
    Burst plan[$];
    int unsigned issue_seen;
    int unsigned hdr_pops;
    int pause_at = -1;
    int unsigned bursts_total;
    int unsigned bursts_issued;
    int unsigned bursts_back;
    logic [7:0] data[$];
    int unsigned chunk_len[$];
    kh_chunk_hdr_t chunk_hdr[$];
    int unsigned next_chunk;
    int unsigned chunk_pos;
    int unsigned stream_pos;
    int unsigned chunk_base;
    bit err_inj;
    int unsigned err_burst;
    int unsigned err_pos;
    bit err_seen;
    bit cancel_pending;
    longint unsigned cancel_at;
    bit cancelled;
    bit silent_stop;
    bit stop_on_start;
    int unsigned starts_taken;
    longint unsigned stop_cycle;
    bit released;
    bit aborted;
    bit end_taken;
  endclass

  // Cut a segment at 512-byte host boundaries
  function automatic void add_bursts(Cmd c, longint unsigned addr, int unsigned len,
                                     int unsigned stream_pos, int unsigned chunk);
    while (len > 0) begin
      Burst b;
      int unsigned room;
      b = new();
      room = 512 - int'(addr % 512);
      b.addr = addr;
      b.bytes = (len < room) ? len : room;
      b.beats = (int'(addr % 32) + b.bytes + 31) / 32;
      b.stream_pos = stream_pos;
      b.chunk = chunk;
      c.bursts.push_back(b);
      c.plan.push_back(b);
      addr += b.bytes;
      len -= b.bytes;
      stream_pos += b.bytes;
    end
  endfunction

  // Build the segments of one command the way a walker would
  function automatic void build_cmd(Cmd c, Spec p);
    int unsigned pos;
    int unsigned page;
    int unsigned page_off;
    int unsigned chunk_pos;
    int unsigned chunk_idx;
    int unsigned chunks;
    kh_fmt_t fmt;
    logic [31:0] ref_tag;
    pos = 0;
    page = 0;
    page_off = p.off0;
    chunk_pos = 0;
    chunk_idx = 0;
    chunks = (p.total + p.chunk_size - 1) / p.chunk_size;
    fmt = kh_fmt_t'($urandom);
    ref_tag = $urandom;
    for (int unsigned k = 0; k < chunks; k++) begin
      kh_chunk_hdr_t h;
      int unsigned   len;
      len = (p.total - k * p.chunk_size < p.chunk_size) ? p.total - k * p.chunk_size : p.chunk_size;
      h = '0;
      h.tag = TagW'(c.tag);
      h.walker = WalkerW'(c.walker);
      h.chunk = ChunkW'(k);
      h.last_chunk = (k == chunks - 1);
      h.slot = SlotW'($urandom);
      h.data_bytes = ChunkBytesW'(len);
      h.host_bytes = ChunkBytesW'(len);
      h.fmt = fmt;
      h.ref_tag = ref_tag + k;
      h.app_tag = 16'($urandom);
      h.app_mask = 16'($urandom);
      c.chunk_len.push_back(len);
      c.chunk_hdr.push_back(h);
    end
    while (pos < p.total) begin
      kh_seg_t s;
      longint unsigned page_addr;
      int unsigned n;
      int unsigned room_page;
      int unsigned room_chunk;
      page_addr = p.base + longint'(page) * 8192;
      room_page = 4096 - page_off;
      room_chunk = c.chunk_len[chunk_idx] - chunk_pos;
      n = room_page;
      if (room_chunk < n) n = room_chunk;
      if (p.total - pos < n) n = p.total - pos;
      if (n > 1 && ($urandom % 100) < p.split_percent) n = 1 + $urandom % n;
      if (p.seg_max != 0) begin
        int unsigned cap;
        cap = p.seg_random ? 1 + $urandom % p.seg_max : p.seg_max;
        if (n > cap) n = cap;
      end
      s = '0;
      s.tag = TagW'(c.tag);
      s.walker = WalkerW'(c.walker);
      s.pfn = PfnW'((page_addr + page_off) >> 12);
      s.offset = PageOffW'(page_off);
      s.len = ChunkBytesW'(n);
      s.chunk_start = (chunk_pos == 0);
      s.chunk_end = (n == room_chunk);
      s.last = (n == p.total - pos);
      if (s.chunk_start) s.hdr = c.chunk_hdr[chunk_idx];
      c.segs.push_back(s);
      add_bursts(c, page_addr + page_off, n, pos, chunk_idx);
      for (int unsigned i = 0; i < n; i++) c.data.push_back(mem_byte(page_addr + page_off + i));
      pos += n;
      chunk_pos += n;
      page_off += n;
      if (page_off == 4096) begin
        page_off = 0;
        page++;
      end
      if (chunk_pos == c.chunk_len[chunk_idx]) begin
        chunk_pos = 0;
        chunk_idx++;
      end
    end
    begin
      kh_seg_t m;
      m = '0;
      m.tag = TagW'(c.tag);
      m.walker = WalkerW'(c.walker);
      m.end_mark = 1'b1;
      c.segs.push_back(m);
    end
    c.bursts_total = c.bursts.size();
    c.err_inj = p.err_inj;
    c.err_burst = $urandom % c.bursts_total;
    c.err_pos = c.bursts[c.err_burst].stream_pos;
    c.cancel_pending = p.do_cancel | p.silent_stop;
    c.silent_stop = p.silent_stop | p.stop_on_start;
    c.stop_on_start = p.stop_on_start;
    c.pause_at = p.pause_at;
  endfunction

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------

  class RBurst;
    Cmd cmd;
    int unsigned tag;
    longint unsigned addr;
    int unsigned bytes;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
    int err_beat;
  endclass

  longint unsigned cycle;
  bit tb_reset = 1'b0;
  logic [Cfg.num_tags-1:0] cancel_next;
  longint unsigned base_seq;
  longint unsigned release_cycle;
  longint unsigned first_take;
  longint unsigned last_progress;
  Spec specs[$];
  Cmd live[int unsigned];
  Cmd walker_cmd[NumWalkers];
  int unsigned walker_seg[NumWalkers];
  bit walker_wait_rel[NumWalkers];
  longint unsigned walker_end_cycle[NumWalkers];
  int seg_owner;
  int chunk_lock;
  int unsigned seg_rr;
  RBurst rq[$];
  RBurst r_cur;
  RBurst tag_burst[64];
  Cmd chunk_owner;
  Cmd stream_cmd[NumStreams];
  bit pause_hold;
  int unsigned cmds_done;
  int unsigned cmds_started;

  // Knobs
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned r_gap_percent;
  int unsigned ar_ready_percent;
  int unsigned beat_ready_percent;
  int unsigned evt_ready_percent;
  int unsigned rel_ready_percent;
  int unsigned seg_gap_percent;
  bit beat_hold;

  // Measurements
  longint unsigned r_beats;
  longint unsigned data_beats;
  int unsigned released_open;
  int unsigned max_released_open;
  longint unsigned max_rel_wait;
  int unsigned max_tags_out;
  int unsigned silent_mid_chunk;
  int unsigned tags_out;
  longint unsigned r_last_cycle;
  int unsigned cancel_mid_burst;
  int unsigned kept_issues;
  int unsigned lock_waits;
  int unsigned lock_kept;
  int unsigned lock_sticky;
  bit lock_wait_open;
  bit lock_wait_sticky;
  int unsigned lock_wait_stream;

  function automatic void clear_model();
    specs.delete();
    live.delete();
    rq.delete();
    r_cur = null;
    chunk_owner = null;
    for (int w = 0; w < NumWalkers; w++) begin
      walker_cmd[w] = null;
      walker_wait_rel[w] = 1'b0;
    end
    for (int t = 0; t < 64; t++) tag_burst[t] = null;
    for (int s = 0; s < NumStreams; s++) stream_cmd[s] = null;
    lock_wait_open = 1'b0;
    seg_owner = -1;
    chunk_lock = -1;
    released_open = 0;
    tags_out = 0;
  endfunction

  function automatic void add_spec(longint unsigned base, int unsigned off0, int unsigned total,
                                   int unsigned chunk_size, int unsigned split_percent, bit err_inj,
                                   bit do_cancel);
    Spec p;
    p = new();
    p.base = base;
    p.off0 = off0;
    p.total = total;
    p.chunk_size = chunk_size;
    p.split_percent = split_percent;
    p.seg_max = 0;
    p.seg_random = 1'b0;
    p.err_inj = err_inj;
    p.do_cancel = do_cancel;
    p.silent_stop = 1'b0;
    specs.push_back(p);
  endfunction

  // A command cut into short segments, each at most seg_max bytes
  function automatic void add_short_spec(longint unsigned base, int unsigned off0,
                                         int unsigned total, int unsigned seg_max, bit seg_random);
    add_spec(base, off0, total, 4096, 0, 0, 0);
    specs[$].seg_max = seg_max;
    specs[$].seg_random = seg_random;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned pick_tag();
    int unsigned t;
    do begin
      t = $urandom % Cfg.num_tags;
    end while (live.exists(
        t
    ));
    return t;
  endfunction

  // Finish a command when its done event arrives
  function automatic void check_done(Cmd c);
    if (!c.end_taken) $fatal(1, "tag %0d: host done before its end mark", c.tag);
    if (c.bursts_back != c.bursts_issued)
      $fatal(
          1, "tag %0d: host done with %0d of %0d bursts back", c.tag, c.bursts_back, c.bursts_issued
      );
    if (!c.cancelled && !c.err_seen) begin
      if (c.next_chunk != c.chunk_len.size() || chunk_owner == c)
        $fatal(
            1, "tag %0d: host done after %0d of %0d chunks", c.tag, c.next_chunk, c.chunk_len.size()
        );
      if (c.bursts_issued != c.bursts_total)
        $fatal(1, "tag %0d: %0d of %0d bursts issued", c.tag, c.bursts_issued, c.bursts_total);
    end
    if (chunk_owner == c) $fatal(1, "tag %0d: host done inside an open chunk", c.tag);
    if (c.err_inj && !c.err_seen && c.bursts_issued > c.err_burst)
      $fatal(1, "tag %0d: slave error never reported", c.tag);
    if (c.released && released_open > 0) released_open--;
    live.delete(c.tag);
    cancel_next[c.tag] = 1'b0;
    cmds_done++;
  endfunction

  // Check one beat of the host stream
  function automatic void check_beat(kh_beat_t b);
    data_beats += (b.kind == BeatData) ? 1 : 0;
    if (b.kind == BeatHdr) begin
      kh_chunk_hdr_t h;
      Cmd c;
      h = b.data[$bits(kh_chunk_hdr_t)-1:0];
      if (chunk_owner != null) $fatal(1, "header inside an open chunk");
      if (b.data[BeatW-1:$bits(kh_chunk_hdr_t)] != '0) $fatal(1, "header beat has stray bits");
      if (!live.exists(int'(h.tag))) $fatal(1, "header for unknown tag %0d", h.tag);
      c = live[int'(h.tag)];
      if (c.aborted) $fatal(1, "tag %0d: chunk after an aborted chunk", c.tag);
      if (c.next_chunk >= c.chunk_len.size()) $fatal(1, "tag %0d: too many chunks", c.tag);
      if (h !== c.chunk_hdr[c.next_chunk])
        $fatal(1, "tag %0d chunk %0d: header mismatch", c.tag, c.next_chunk);
      chunk_owner  = c;
      c.chunk_pos  = 0;
      c.chunk_base = c.stream_pos;
    end else begin
      Cmd c;
      c = chunk_owner;
      if (c == null) $fatal(1, "data beat outside a chunk");
      if (b.kind != BeatData) $fatal(1, "unexpected beat kind %0d", b.kind);
      if (b.err) begin
        if (!b.last) $fatal(1, "error beat without last");
        if (!c.cancelled && !c.err_inj) $fatal(1, "tag %0d: error beat without cause", c.tag);
        c.aborted = 1'b1;
        c.next_chunk++;
        c.stream_pos = c.chunk_base + c.chunk_len[c.next_chunk-1];
        chunk_owner  = null;
        return;
      end
      if (b.bytes == 0 || b.bytes > 32) $fatal(1, "bad beat size %0d", b.bytes);
      if (b.bytes != 32 && !b.last) $fatal(1, "short beat inside a chunk");
      for (int unsigned i = 0; i < b.bytes; i++) begin
        if (c.stream_pos >= c.data.size()) $fatal(1, "tag %0d: data past the end", c.tag);
        if (c.err_inj && c.stream_pos >= c.err_pos)
          $fatal(1, "tag %0d: data of a failed burst passed on", c.tag);
        if (b.data[8*i+:8] !== c.data[c.stream_pos])
          $fatal(
              1,
              "tag %0d chunk %0d byte %0d: got %02x expected %02x",
              c.tag,
              c.next_chunk,
              c.chunk_pos,
              b.data[8*i+:8],
              c.data[c.stream_pos]
          );
        c.stream_pos++;
        c.chunk_pos++;
      end
      if (c.chunk_pos > c.chunk_len[c.next_chunk]) $fatal(1, "tag %0d: chunk too long", c.tag);
      if (b.last != (c.chunk_pos == c.chunk_len[c.next_chunk]))
        $fatal(
            1,
            "tag %0d chunk %0d: last at %0d of %0d",
            c.tag,
            c.next_chunk,
            c.chunk_pos,
            c.chunk_len[c.next_chunk]
        );
      if (b.last) begin
        c.next_chunk++;
        chunk_owner = null;
      end
    end
  endfunction

  // Match an AR against the expected bursts
  function automatic void check_ar(axi_ax_t ar);
    RBurst rb;
    Cmd found;
    int unsigned tag;
    tag = int'(ar.id[5:0]);
    if (ar.id[7:6] != 2'b00) $fatal(1, "ARID code bits set");
    if (tag_burst[tag] != null) $fatal(1, "tag %0d reused while outstanding", tag);
    if (ar.size != 3'd5 || ar.burst != AxiBurstIncr) $fatal(1, "bad AR size or burst");
    if (ar.len > 15) $fatal(1, "AR longer than 16 beats");
    if ((int'(ar.addr % 512) / 32 + int'(ar.len)) >= 16) $fatal(1, "AR crosses 512 bytes");
    found = null;
    foreach (live[t]) begin
      Cmd c;
      c = live[t];
      if (found == null && c.bursts.size() > 0 && c.bursts[0].addr == ar.addr) found = c;
    end
    if (found == null) $fatal(1, "AR %016x matches no expected burst", ar.addr);
    if (found.bursts[0].beats != int'(ar.len) + 1)
      $fatal(1, "AR %016x has %0d beats, expected %0d", ar.addr, ar.len + 1, found.bursts[0].beats);
    if ((found.cancelled || found.err_seen) && cycle > found.stop_cycle + 50)
      $fatal(
          1,
          "tag %0d: bursts still issued long after cancel at %0d (err %0d cxl %0d)",
          found.tag,
          found.stop_cycle,
          found.err_seen,
          found.cancelled
      );
    rb = new();
    rb.cmd = found;
    rb.tag = tag;
    rb.addr = ar.addr;
    rb.bytes = found.bursts[0].bytes;
    rb.beats = found.bursts[0].beats;
    rb.sent = 0;
    rb.ready_at = cycle + lat_min + ((lat_max > lat_min) ? $urandom % (lat_max - lat_min + 1) : 0);
    rb.err_beat = (found.err_inj && found.bursts_issued == found.err_burst) ?
                  int'($urandom % rb.beats) : -1;
    void'(found.bursts.pop_front());
    found.bursts_issued++;
    tag_burst[tag] = rb;
    rq.push_back(rb);
    tags_out++;
    if (tags_out > max_tags_out) max_tags_out = tags_out;
  endfunction

  function automatic int unsigned streams_open();
    return $countones(dut.active_q);
  endfunction

  function automatic bit walkers_idle();
    for (int w = 0; w < NumWalkers; w++) if (walker_cmd[w] != null) return 1'b0;
    return 1'b1;
  endfunction

  // The command whose walker holds back its next segment
  function automatic Cmd paused_cmd();
    for (int w = 0; w < NumWalkers; w++) begin
      Cmd c;
      c = walker_cmd[w];
      if (c != null && c.pause_at >= 0 && walker_seg[w] == c.pause_at) return c;
    end
    return null;
  endfunction

  // At the layout size only a burst of the chunk that the drain is locked on
  // may take one of the last 2 tags. The chunk of each burst comes from the
  // testbench's own cut, and the locked chunk from the drain's chunk starts.
  function automatic void check_lock_rule();
    int unsigned tags_free;
    int unsigned lock_stream;
    bit lock_wait;
    Cmd lock_cmd;
    tags_free = Cfg.rd_tags - $countones(dut.u_issue.tag_used_q);
    lock_stream = int'(dut.lock_stream_q);
    lock_cmd = dut.lock_q ? stream_cmd[lock_stream] : null;

    // Count the chunks that the drain starts on each stream
    for (int s = 0; s < NumStreams; s++) begin
      if (dut.hdr_pop[s]) begin
        if (stream_cmd[s] == null) $fatal(1, "stream %0d starts a chunk before any burst", s);
        stream_cmd[s].hdr_pops++;
      end
    end

    // Look for the drain waiting on a burst of its chunk whose segment is at the head
    lock_wait = lock_cmd != null && lock_cmd.hdr_pops > 0 &&
                lock_cmd.issue_seen < lock_cmd.plan.size() &&
                lock_cmd.plan[lock_cmd.issue_seen].chunk == lock_cmd.hdr_pops - 1 &&
                dut.u_issue.list_count_q[lock_stream] == 0 && !dut.dropping[lock_stream] &&
                dut.u_issue.seg_head_valid_i[lock_stream] &&
                !dut.u_issue.seg_head_i[lock_stream].end_mark;
    if (lock_wait && !lock_wait_open) begin
      int unsigned held;
      held = int'(dut.u_issue.hold_stream_q);
      lock_wait_open = 1'b1;
      lock_wait_stream = lock_stream;
      lock_wait_sticky = (tags_free <= LockReserve) && dut.u_issue.hold_q && held != lock_stream &&
                         dut.u_issue.seg_head_valid_i[held] && !dut.dropping[held];
      lock_waits++;
    end

    // Match the issued burst to its command and chunk
    if (dut.u_issue.issue_o) begin
      Cmd c;
      longint unsigned addr;
      int unsigned s;
      addr = dut.u_issue.ar_entry.addr;
      s = int'(dut.u_issue.issue_stream_o);
      c = null;
      foreach (live[t]) begin
        if (c == null && live[t].issue_seen < live[t].plan.size() &&
            live[t].plan[live[t].issue_seen].addr == addr)
          c = live[t];
      end
      if (c == null) $fatal(1, "issued burst %016x matches no expected burst", addr);
      stream_cmd[s] = c;
      if (tags_free <= LockReserve) begin
        if (c != lock_cmd || c.hdr_pops == 0 || c.plan[c.issue_seen].chunk != c.hdr_pops - 1)
          $fatal(
              1,
              "tag %0d chunk %0d took a tag with %0d free outside the locked chunk",
              c.tag,
              c.plan[c.issue_seen].chunk,
              tags_free
          );
        kept_issues++;
      end
      c.issue_seen++;
    end

    // The waited-for burst leaves in the first cycle with AR room
    if (lock_wait_open) begin
      if (dut.u_issue.issue_o && int'(dut.u_issue.issue_stream_o) == lock_wait_stream) begin
        if (tags_free <= LockReserve) lock_kept++;
        if (lock_wait_sticky) lock_sticky++;
        lock_wait_open = 1'b0;
      end else if (!lock_wait) begin
        lock_wait_open = 1'b0;
      end else if (dut.u_issue.ar_room) begin
        $fatal(1, "stream %0d: burst of the locked chunk not issued with AR room", lock_stream);
      end
    end
  endfunction

  // Form one R beat
  function automatic axi_r_t make_r(RBurst rb);
    axi_r_t r;
    longint unsigned word;
    r = '0;
    r.id = HostIdW'(rb.tag);
    word = (rb.addr & ~64'h1f) + 32 * rb.sent;
    for (int unsigned i = 0; i < 32; i++) begin
      longint unsigned a;
      a = word + i;
      r.data[8*i+:8] = (a >= rb.addr && a < rb.addr + rb.bytes) ? mem_byte(a) : 8'($urandom);
    end
    r.resp = (int'(rb.sent) == rb.err_beat) ? AxiRespSlvErr : AxiRespOkay;
    r.last = (rb.sent == rb.beats - 1);
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Drivers and monitors
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n || tb_reset) begin
      rd_rsp.r_valid <= 1'b0;
      seg_valid <= 1'b0;
    end else begin
      cycle++;

      // Segments taken
      if (seg_valid && seg_ready) begin
        Cmd c;
        c = walker_cmd[seg_owner];
        if (seg.end_mark) begin
          // A walker that stopped inside a chunk stops its stream with the end mark, and the
          // cancel never comes. Segments taken before the end mark may still issue bursts until
          // it reaches the intake. One that stopped between chunks gets its cancel now.
          if (c.silent_stop && c.cancelled) begin
            if (chunk_lock == seg_owner) begin
              silent_mid_chunk++;
            end else begin
              c.stop_cycle = cycle;
              cancel_next[c.tag] = 1'b1;
            end
          end
          c.end_taken = 1'b1;
          walker_wait_rel[seg_owner] = 1'b1;
          walker_end_cycle[seg_owner] = cycle;
          walker_cmd[seg_owner] = null;
        end else begin
          walker_seg[seg_owner]++;
          // Stop at once after the first segment of the second chunk, without a cancel. The
          // first chunk opens the stream, which takes another path.
          if (seg.chunk_start) c.starts_taken++;
          if (c.stop_on_start && !c.cancelled && seg.chunk_start && !seg.chunk_end &&
              c.starts_taken == 2) begin
            c.cancelled  = 1'b1;
            c.stop_cycle = MaxCycles;
          end
        end
        // The walkers' channel carries one chunk at a time
        if (seg.end_mark || seg.chunk_end) begin
          if (chunk_lock == seg_owner) chunk_lock = -1;
        end else if (seg.chunk_start) begin
          if (chunk_lock >= 0)
            $fatal(1, "tb: chunk start inside the chunk of walker %0d", chunk_lock);
          chunk_lock = seg_owner;
        end
        if (first_take == 0) first_take = cycle;
        seg_owner = -1;
        last_progress = cycle;
      end

      // Releases
      if (rel_valid && rel_ready) begin
        int w;
        w = int'(rel.walker);
        if (!walker_wait_rel[w]) $fatal(1, "release of walker %0d without end mark", w);
        if (cycle - walker_end_cycle[w] > max_rel_wait) max_rel_wait = cycle - walker_end_cycle[w];
        walker_wait_rel[w] = 1'b0;
        if (live.exists(int'(rel.tag))) begin
          live[int'(rel.tag)].released = 1'b1;
          released_open++;
          if (released_open > max_released_open) max_released_open = released_open;
        end
      end

      if ($test$plusargs("trace") && rd_rsp.r_valid && rd_req.r_ready)
        $display(
            "[%0d] R tag %0d sent %0d/%0d last %0d",
            cycle,
            r_cur.tag,
            r_cur.sent,
            r_cur.beats,
            rd_rsp.r.last
        );
      if ($test$plusargs("trace") && rd_req.ar_valid && rd_rsp.ar_ready)
        $display("[%0d] AR %x len %0d id %0d", cycle, rd_req.ar.addr, rd_req.ar.len, rd_req.ar.id);
      // Check the layout-size tag rule and time the bursts that the drain waits for
      if (!ReserveFits) check_lock_rule();

      // AR taken
      if (rd_req.ar_valid && rd_rsp.ar_ready) begin
        check_ar(rd_req.ar);
        last_progress = cycle;
      end

      // R beat taken
      if (rd_rsp.r_valid && rd_req.r_ready) begin
        r_cur.sent++;
        r_beats++;
        if (r_cur.sent == r_cur.beats) begin
          r_last_cycle = cycle;
          r_cur.cmd.bursts_back++;
          tag_burst[r_cur.tag] = null;
          tags_out--;
          begin
            int found;
            found = -1;
            for (int i = 0; i < rq.size(); i++) if (found < 0 && rq[i] == r_cur) found = i;
            if (found < 0) $fatal(1, "R burst lost from the queue");
            rq.delete(found);
          end
        end
        r_cur = null;
        last_progress = cycle;
      end

      if ($test$plusargs("trace") && beat_valid && beat_ready)
        $display(
            "[%0d] BEAT kind %0d bytes %0d last %0d err %0d tag %0d",
            cycle,
            beat.kind,
            beat.bytes,
            beat.last,
            beat.err,
            beat.data[TagW-1+$bits(
                kh_chunk_hdr_t
            )-TagW:$bits(
                kh_chunk_hdr_t
            )-TagW]
        );
      if ($test$plusargs("trace") && evt_valid && evt_ready)
        $display("[%0d] EVT kind %0d tag %0d", cycle, evt.kind, evt.tag);
      if ($test$plusargs("trace") && seg_valid && seg_ready)
        $display(
            "[%0d] SEG tag %0d w %0d off %x len %0d cs %0d ce %0d end %0d",
            cycle,
            seg.tag,
            seg.walker,
            seg.offset,
            seg.len,
            seg.chunk_start,
            seg.chunk_end,
            seg.end_mark
        );
      // Host stream
      if (beat_valid && beat_ready) begin
        check_beat(beat);
        last_progress = cycle;
      end

      // Events
      if (evt_valid && evt_ready) begin
        Cmd c;
        if (!live.exists(int'(evt.tag))) $fatal(1, "event for unknown tag %0d", evt.tag);
        c = live[int'(evt.tag)];
        if (evt.kind == EvError) begin
          if (!c.err_inj) $fatal(1, "tag %0d: unexpected error event", c.tag);
          if (c.err_seen) $fatal(1, "tag %0d: second error event", c.tag);
          if (evt.status.sc != ScDataXferError || evt.status.sct != SctGeneric)
            $fatal(1, "tag %0d: wrong error status", c.tag);
          c.err_seen = 1'b1;
          c.stop_cycle = cycle;
          // The command context cancels the tag on an error
          cancel_next[c.tag] = 1'b1;
        end else if (evt.kind == EvHostDone) begin
          check_done(c);
        end else begin
          $fatal(1, "unexpected event kind %0d", evt.kind);
        end
        last_progress = cycle;
      end

      // Cancel commands on schedule
      foreach (live[t]) begin
        Cmd c;
        c = live[t];
        if (c.cancel_pending && !c.cancelled && cycle >= c.cancel_at) begin
          foreach (rq[i])
          if (rq[i].cmd == c && rq[i].sent > 0 && rq[i].sent < rq[i].beats) cancel_mid_burst++;
          c.cancelled  = 1'b1;
          c.stop_cycle = cycle;
          if (c.silent_stop) c.stop_cycle = MaxCycles;
          else cancel_next[c.tag] = 1'b1;
        end
      end

      // A cancelled walker skips to its end mark
      for (int w = 0; w < NumWalkers; w++) begin
        Cmd c;
        c = walker_cmd[w];
        if (c != null && (c.cancelled || c.err_seen) && seg_owner != w)
          walker_seg[w] = c.segs.size() - 1;
      end

      // Give free walkers new commands
      for (int w = 0; w < NumWalkers; w++) begin
        if (walker_cmd[w] == null && !walker_wait_rel[w] && specs.size() > 0) begin
          Cmd  c;
          Spec p;
          p = specs.pop_front();
          c = new();
          c.tag = pick_tag();
          c.walker = w;
          build_cmd(c, p);
          c.cancel_at   = cycle + 20 + $urandom % 1500;
          live[c.tag]   = c;
          walker_cmd[w] = c;
          walker_seg[w] = 0;
          cmds_started++;
        end
      end

      // Present the next segment
      if (seg_owner < 0 && !chance(seg_gap_percent)) begin
        for (int k = 0; k < NumWalkers; k++) begin
          int w;
          w = (seg_rr + k) % NumWalkers;
          if (seg_owner < 0 && walker_cmd[w] != null && (chunk_lock < 0 || chunk_lock == w) &&
              !(pause_hold && walker_cmd[w].pause_at >= 0 &&
                walker_seg[w] == walker_cmd[w].pause_at)) begin
            seg_owner = w;
            seg_rr = w + 1;
          end
        end
      end
      seg_valid <= (seg_owner >= 0);
      if (seg_owner >= 0) seg <= walker_cmd[seg_owner].segs[walker_seg[seg_owner]];

      // Present the next R beat, bursts interleaved in any order
      if (r_cur == null && !chance(r_gap_percent)) begin
        RBurst ready_list[$];
        ready_list.delete();
        foreach (rq[i]) if (rq[i].ready_at <= cycle) ready_list.push_back(rq[i]);
        if (ready_list.size() > 0) r_cur = ready_list[$urandom%ready_list.size()];
      end
      rd_rsp.r_valid <= (r_cur != null);
      if (r_cur != null) rd_rsp.r <= make_r(r_cur);

      cancel <= cancel_next;

      // Ready signals
      rd_rsp.ar_ready <= chance(ar_ready_percent);
      beat_ready <= !beat_hold && chance(beat_ready_percent);
      evt_ready <= chance(evt_ready_percent);
      rel_ready <= chance(rel_ready_percent);

      // Watchdog
      if (cycle > MaxCycles) $fatal(1, "watchdog: cycle limit");
      if ((live.size() > 0 || specs.size() > 0) && !beat_hold && cycle - last_progress > StallLimit)
        $fatal(1, "watchdog: no progress for %0d cycles", StallLimit);
    end
  end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  task automatic wait_idle(string name);
    longint unsigned start;
    start = cycle;
    while (live.size() > 0 || specs.size() > 0 || busy) begin
      @(posedge clk);
      if (cycle - start > PhaseLimit) $fatal(1, "%s: did not finish", name);
    end
    repeat (5) @(posedge clk);
    $display("[%0d] %s: done, %0d commands so far", cycle, name, cmds_done);
    if (!ReserveFits)
      $display(
          "[%0d] %s: %0d waits on the locked chunk, %0d took a kept tag, %0d behind a held stream",
          cycle,
          name,
          lock_waits,
          lock_kept,
          lock_sticky
      );
  endtask

  task automatic set_knobs(int unsigned lmin, int unsigned lmax, int unsigned rgap,
                           int unsigned ar_r, int unsigned beat_r, int unsigned evt_r,
                           int unsigned rel_r, int unsigned seg_gap);
    lat_min = lmin;
    lat_max = lmax;
    r_gap_percent = rgap;
    ar_ready_percent = ar_r;
    beat_ready_percent = beat_r;
    evt_ready_percent = evt_r;
    rel_ready_percent = rel_r;
    seg_gap_percent = seg_gap;
  endtask

  function automatic int unsigned pick_chunk();
    int unsigned k;
    k = $urandom % 3;
    return (k == 0) ? 4096 : (k == 1) ? 4104 : 4160;
  endfunction

  function automatic void random_specs(int unsigned count, int unsigned err_percent,
                                       int unsigned cancel_percent);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned total;
      int unsigned off0;
      bit err;
      bit cxl;
      total = chance(30) ? 1 + $urandom % 600 : 1 + $urandom % 20000;
      off0  = chance(50) ? ($urandom % 1024) * 4 : $urandom % 4096;
      err   = chance(err_percent);
      cxl   = !err && chance(cancel_percent);
      base_seq++;
      add_spec(base_seq << 24, off0, total, pick_chunk(), chance(30) ? 20 : 0, err, cxl);
    end
  endfunction

  // Offer the first segment of a new command on walker 0 at once
  task automatic offer_first(int unsigned tag, longint unsigned base);
    Cmd  c;
    Spec p;
    p = new();
    p.base = base;
    p.off0 = 16;
    p.total = 3000;
    p.chunk_size = 4096;
    c = new();
    c.tag = tag;
    c.walker = 0;
    build_cmd(c, p);
    live[c.tag] = c;
    walker_cmd[0] = c;
    walker_seg[0] = 0;
    seg_owner = 0;
    seg = c.segs[0];
    seg_valid = 1'b1;
  endtask

  initial begin
    clr = 1'b0;
    pm_ctl = '0;
    cancel = '0;
    seg_valid = 1'b0;
    seg = '0;
    rd_rsp = '0;
    beat_ready = 1'b0;
    evt_ready = 1'b0;
    rel_ready = 1'b0;
    beat_hold = 1'b0;
    cycle = 0;
    last_progress = 0;
    cmds_done = 0;
    cmds_started = 0;
    seg_rr = 0;
    max_rel_wait = 0;
    max_released_open = 0;
    max_tags_out = 0;
    r_last_cycle = 0;
    cancel_next = '0;
    base_seq = 16;
    first_take = 1;
    clear_model();
    pause_hold  = 1'b0;
    kept_issues = 0;
    lock_waits  = 0;
    lock_kept   = 0;
    lock_sticky = 0;
    set_knobs(20, 60, 20, 70, 70, 70, 70, 20);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed cuts: dword offsets such as 0x1004, odd bytes and 512-byte edges
    $display("[%0d] directed burst cuts", cycle);
    add_spec(64'h1000_0000, 12'h004, 4096, 4096, 0, 0, 0);
    add_spec(64'h1100_0000, 12'h1fc, 700, 4096, 0, 0, 0);
    add_spec(64'h1200_0000, 12'hff8, 8320, 4160, 0, 0, 0);
    add_spec(64'h1300_0000, 12'h001, 33, 4096, 0, 0, 0);
    add_spec(64'h1400_0000, 12'h000, 4104 * 3, 4104, 0, 0, 0);
    add_spec(64'h1500_0000, 12'h3e1, 9000, 4096, 60, 0, 0);
    wait_idle("directed cuts");

    // Chunks of many short segments on every walker: 64-byte pieces, then
    // 1-byte and odd lengths, more segments than a stream queues and tags
    $display("[%0d] chunks of many short segments", cycle);
    for (int i = 0; i < 4; i++) add_short_spec(longint'(i + 100) << 24, 0, 4096, 64, 0);
    for (int i = 0; i < 4; i++) add_short_spec(longint'(i + 104) << 24, 64 * i, 8192, 64, 0);
    wait_idle("64-byte segments");
    for (int i = 0; i < 8; i++)
    add_short_spec(longint'(i + 108) << 24, 1 + 7 * i, 4096 + 1000 * i, 9, 1);
    for (int i = 0; i < 4; i++) add_short_spec(longint'(i + 116) << 24, 3, 2500, 1, 0);
    wait_idle("1-byte and odd segments");
    set_knobs(10, 600, 30, 60, 60, 50, 50, 30);
    for (int i = 0; i < 12; i++)
    add_short_spec(longint'(i + 120) << 24, $urandom % 4096, 1 + $urandom % 12000,
                   1 + $urandom % 100, 1);
    wait_idle("short segments with backpressure");

    // Walkers that stop inside a chunk while the cancel has not reached kh_dmard
    $display("[%0d] walkers stopping inside a chunk without a cancel", cycle);
    silent_mid_chunk = 0;
    for (int i = 0; i < 16; i++) begin
      add_short_spec(longint'(i + 140) << 24, 4 * i, 16384, 64, 0);
      specs[$].silent_stop = 1'b1;
    end
    wait_idle("stops inside a chunk");
    $display("[%0d] %0d walkers stopped inside a chunk", cycle, silent_mid_chunk);
    if (silent_mid_chunk == 0) $fatal(1, "no walker stopped inside a chunk");

    // Walkers that stop right after the first segment of their second chunk
    $display("[%0d] walkers stopping after the first segment of a chunk", cycle);
    silent_mid_chunk = 0;
    for (int i = 0; i < 8; i++) begin
      add_short_spec(longint'(i + 160) << 24, 4 * i, 8192, 64, 0);
      specs[$].stop_on_start = 1'b1;
    end
    wait_idle("stops after a chunk start");
    $display("[%0d] %0d walkers stopped after a chunk start", cycle, silent_mid_chunk);
    if (silent_mid_chunk != 8)
      $fatal(1, "%0d of 8 walkers stopped after a chunk start", silent_mid_chunk);
    set_knobs(20, 60, 20, 70, 70, 70, 70, 20);

    // Random traffic with interleaved R, latency and backpressure everywhere
    $display("[%0d] random traffic", cycle);
    set_knobs(10, 600, 30, 60, 60, 50, 50, 30);
    random_specs(120, 0, 0);
    wait_idle("random traffic");

    // Slave errors and cancels
    $display("[%0d] errors and cancels", cycle);
    set_knobs(10, 400, 20, 70, 70, 60, 60, 20);
    random_specs(80, 20, 25);
    wait_idle("errors and cancels");

    // Reset in mid-traffic, then a segment in the first cycle after reset
    $display("[%0d] reset in mid-traffic", cycle);
    random_specs(40, 10, 10);
    repeat (3000) @(posedge clk);
    $display("[%0d] reset with %0d commands open", cycle, live.size());
    @(negedge clk);
    rst_n = 1'b0;
    tb_reset = 1'b1;
    cancel_next = '0;
    cancel = '0;
    repeat (3) @(negedge clk);
    clear_model();
    @(negedge clk);
    begin
      Cmd  c;
      Spec p;
      p = new();
      p.base = 64'h7700_0000;
      p.off0 = 16;
      p.total = 3000;
      p.chunk_size = 4096;
      c = new();
      c.tag = 5;
      c.walker = 0;
      build_cmd(c, p);
      live[c.tag] = c;
      walker_cmd[0] = c;
      walker_seg[0] = 0;
      seg_owner = 0;
      seg = c.segs[0];
      seg_valid = 1'b1;
      rst_n = 1'b1;
      tb_reset = 1'b0;
      release_cycle = cycle;
      first_take = 0;
    end
    wait_idle("after reset");
    // Ready comes from the intake skid buffer, which rises one cycle after reset
    if (first_take != release_cycle + 2)
      $fatal(
          1, "first segment after reset taken at %0d, reset ended at %0d", first_take, release_cycle
      );
    set_knobs(10, 400, 20, 70, 70, 60, 60, 20);
    random_specs(40, 10, 10);
    wait_idle("traffic after reset");

    // Clear in the cycles after a burst's last beat, while beats sit in the
    // intake stage, the bank queues and the done queue, then a command offered
    // in the first cycle after the clear reuses the same tags
    $display("[%0d] clear in mid-update", cycle);
    for (int k = 0; k < 8; k++) begin
      longint unsigned seen;
      set_knobs(10, 80, 0, 100, 100, 100, 100, 0);
      repeat (200 + 37 * k) @(posedge clk);
      random_specs(6, 0, 0);
      for (int j = 0; j <= k % 3; j++) begin
        seen = r_last_cycle;
        while (r_last_cycle == seen) @(posedge clk);
      end
      repeat (k % 4) @(posedge clk);
      @(negedge clk);
      tb_reset = 1'b1;
      clr = 1'b1;
      cancel_next = '0;
      cancel = '0;
      @(negedge clk);
      clr = 1'b0;
      clear_model();
      offer_first(k + 3, 64'h7800_0000 + (longint'(k) << 16));
      tb_reset = 1'b0;
      wait_idle("after clear");
    end
    set_knobs(10, 400, 20, 70, 70, 60, 60, 20);
    random_specs(40, 10, 10);
    wait_idle("traffic after clears");

    // Cancels that land while a burst of the command is half arrived. The tag
    // of that burst must not be given again before its last beat is in.
    $display("[%0d] cancels inside a burst", cycle);
    cancel_mid_burst = 0;
    set_knobs(10, 100, 85, 100, 100, 100, 100, 0);
    for (int i = 0; i < 24; i++) add_spec(longint'(i + 700) << 24, 0, 8192, 4096, 0, 0, 1);
    wait_idle("cancels inside a burst");
    $display("[%0d] %0d cancels inside a burst", cycle, cancel_mid_burst);
    if (cancel_mid_burst == 0) $fatal(1, "no cancel landed inside a burst");

    // Stream contexts: stall the drain so walkers are released on their end marks
    $display("[%0d] stream contexts with the drain stalled", cycle);
    set_knobs(50, 50, 0, 100, 100, 100, 100, 0);
    beat_hold = 1'b1;
    max_released_open = 0;
    for (int i = 0; i < 12; i++) add_spec(longint'(i + 200) << 24, 0, 4096, 4096, 0, 0, 0);
    repeat (3000) @(posedge clk);
    if (max_released_open != NumStreams)
      $fatal(
          1, "released %0d walkers with open commands, expected %0d", max_released_open, NumStreams
      );
    beat_hold = 1'b0;
    wait_idle("stream contexts");

    // Tag reserve: long commands on every stream while the drain is stalled
    $display("[%0d] tag reserve with the drain stalled", cycle);
    set_knobs(20, 200, 10, 90, 90, 100, 100, 0);
    beat_hold = 1'b1;
    max_tags_out = 0;
    for (int i = 0; i < 8; i++) add_spec(longint'(i + 300) << 24, 4 * i, 40000, 4160, 0, 0, 0);
    repeat (4000) @(posedge clk);
    // Four streams hold tags, so the other four keep their two each in reserve
    begin
      int unsigned held;
      int unsigned open_streams;
      held = $countones(dut.u_issue.tag_used_q);
      open_streams = $countones(dut.active_q);
      $display("[%0d] %0d streams open, %0d tags held while stalled", cycle, open_streams, held);
      // The layout size keeps its 2 tags for the locked chunk instead, which
      // the rule check follows at every issue
      if (!ReserveFits)
        $display(
            "[%0d] %0d bursts so far took one of the last %0d tags, each in the locked chunk",
            cycle,
            kept_issues,
            LockReserve
        );
      else if (held != Cfg.rd_tags - (NumStreams - open_streams) * Reserve)
        $fatal(
            1,
            "%0d tags held, expected %0d",
            held,
            Cfg.rd_tags - (NumStreams - open_streams) * Reserve
        );
    end
    beat_hold = 1'b0;
    wait_idle("tag reserve");

    // Kept tags: the drain stalled with 8 streams open, then released onto a
    // chunk whose walker holds back its next segment until the other streams
    // have taken every tag they may
    if (!ReserveFits) begin
      $display("[%0d] kept tags of the locked chunk", cycle);
      set_knobs(300, 600, 0, 100, 100, 100, 100, 0);
      lock_waits  = 0;
      lock_kept   = 0;
      lock_sticky = 0;
      for (int round = 0; round < 16 && (lock_kept == 0 || lock_sticky == 0); round++) begin
        longint unsigned start;
        Cmd held_back;
        string lock_state;
        beat_hold  = 1'b1;
        pause_hold = 1'b1;

        // Queue seven whole chunks, then open the eighth stream on a chunk that stops
        for (int i = 0; i < 7; i++) begin
          add_spec(longint'(800 + 8 * round + i) << 24, 0, 8192, 4096, 0, 0, 0);
        end
        start = cycle;
        while (streams_open() != NumStreams - 1 || specs.size() > 0 || !walkers_idle()) begin
          @(posedge clk);
          if (cycle - start > 20000) $fatal(1, "kept tags: seven streams not queued");
        end
        add_short_spec(longint'(807 + 8 * round) << 24, 0, 8192, 512, 0);
        specs[$].pause_at = 3;
        start = cycle;
        while (streams_open() != NumStreams || paused_cmd() == null) begin
          @(posedge clk);
          if (cycle - start > 20000) $fatal(1, "kept tags: eighth stream not open");
        end
        held_back = paused_cmd();
        repeat (500) @(posedge clk);
        $display("[%0d] round %0d: %0d streams open, %0d tags held, drain stalled", cycle, round,
                 streams_open(), $countones(dut.u_issue.tag_used_q));

        // Release the drain and wait for it to run dry on the held-back chunk
        beat_hold = 1'b0;
        start = cycle;
        while (!(dut.lock_q && stream_cmd[int'(dut.lock_stream_q)] == held_back &&
                 dut.u_issue.list_count_q[dut.lock_stream_q] == 0) && cycle - start < 20000) begin
          @(posedge clk);
        end
        repeat (300) @(posedge clk);
        if (dut.lock_q && stream_cmd[int'(dut.lock_stream_q)] == held_back) lock_state = "waits on";
        else lock_state = "is not on";
        $display("[%0d] round %0d: the drain %s the held-back chunk, %0d tags free", cycle, round,
                 lock_state, Cfg.rd_tags - $countones(dut.u_issue.tag_used_q));
        pause_hold = 1'b0;
        wait_idle("kept tags round");
      end
      $display(
          "[%0d] kept tags: %0d waits on the locked chunk, %0d took a kept tag, %0d behind a held stream",
          cycle, lock_waits, lock_kept, lock_sticky);
      if (lock_kept == 0) $fatal(1, "kept tags: no waited-for burst took a kept tag");
      if (lock_sticky == 0)
        $fatal(1, "kept tags: no waited-for burst behind a stream holding the issue slot");
    end

    // Rate: 4 KiB commands on four walkers, 480 cycles of latency, no backpressure.
    // The layout size keeps 8 tags, 4 KiB in flight, which cannot cover the latency.
    if (FewTags) begin
      $display("[%0d] rate check not run: %0d read tags", cycle, Cfg.rd_tags);
      $display("[%0d] %0d bursts took one of the last %0d tags, each in the locked chunk", cycle,
               kept_issues, LockReserve);
      $display("[%0d] %0d commands checked", cycle, cmds_done);
      $display("TEST PASSED");
      $finish;
    end
    $display("[%0d] rate check", cycle);
    set_knobs(480, 480, 0, 100, 100, 100, 100, 0);
    max_rel_wait = 0;
    for (int i = 0; i < 240; i++) add_spec(longint'(i + 400) << 24, 0, 4096, 4096, 0, 0, 0);
    repeat (4000) @(posedge clk);
    begin
      longint unsigned r0;
      longint unsigned window;
      real rate;
      r0 = r_beats;
      window = 20000;
      repeat (window) @(posedge clk);
      rate = real'(r_beats - r0) / real'(window);
      $display("[%0d] rate: %0d R beats in %0d cycles (%0.3f), walker release within %0d cycles",
               cycle, r_beats - r0, window, rate, max_rel_wait);
      if (rate < 0.90) $fatal(1, "rate %0.3f below 0.90", rate);
    end
    wait_idle("rate check");

    $display("[%0d] %0d commands checked", cycle, cmds_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
