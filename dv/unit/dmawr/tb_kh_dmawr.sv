// kh_dmawr unit testbench

module tb_kh_dmawr;
  import kh_pkg::*;

  localparam int unsigned NumWalkers = KhCfg.walkers;
  localparam int unsigned NumTags = KhCfg.num_tags;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned StallCycles = 30_000;
  localparam int unsigned HdrW = $bits(kh_chunk_hdr_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clr = 1'b0;
  logic busy;
  kh_pm_ctl_t pm_ctl = '0;
  logic [NumTags-1:0] cancel = '0;

  kh_seg_t seg;
  logic seg_valid = 1'b0, seg_ready;
  kh_walker_rel_t rel;
  logic rel_valid, rel_ready = 1'b0;
  kh_chunk_rd_t chunk_rd;
  logic chunk_rd_valid, chunk_rd_ready = 1'b0;
  kh_beat_t beat;
  logic beat_valid = 1'b0, beat_ready;
  axi_wr_req_t axi_req;
  axi_wr_rsp_t axi_rsp;
  kh_evt_t evt;
  logic evt_valid, evt_ready = 1'b0;

  always #1 clk = ~clk;

  kh_dmawr #(
      .Cfg(KhCfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clr_i           (clr),
      .busy_o          (busy),
      .pm_ctl_i        (pm_ctl),
      .cancel_i        (cancel),
      .seg_i           (seg),
      .seg_valid_i     (seg_valid),
      .seg_ready_o     (seg_ready),
      .rel_o           (rel),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready),
      .chunk_rd_o      (chunk_rd),
      .chunk_rd_valid_o(chunk_rd_valid),
      .chunk_rd_ready_i(chunk_rd_ready),
      .beat_i          (beat),
      .beat_valid_i    (beat_valid),
      .beat_ready_o    (beat_ready),
      .axi_wr_req_o    (axi_req),
      .axi_wr_rsp_i    (axi_rsp),
      .evt_o           (evt),
      .evt_valid_o     (evt_valid),
      .evt_ready_i     (evt_ready)
  );

  // --------------------------------------------------------------------------
  // Test knobs
  // --------------------------------------------------------------------------

  int unsigned seg_gap_pct = 0;
  int unsigned beat_gap_pct = 0;
  int unsigned aw_bp_pct = 0;
  int unsigned w_bp_pct = 0;
  int unsigned misc_bp_pct = 0;
  int unsigned b_lat_min = 1;
  int unsigned b_lat_max = 40;
  int unsigned slverr_pct = 0;
  bit b_in_order = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  bit flush = 1'b0;

  // Statistics
  int unsigned n_cmds = 0;
  int unsigned n_done = 0;
  int unsigned n_bursts = 0;
  int unsigned n_wbeats = 0;
  int unsigned n_cancel = 0;
  int unsigned n_slverr = 0;
  int unsigned max_outstanding = 0;
  int unsigned outstanding = 0;
  int unsigned n_bb = 0;
  int unsigned n_drop = 0;
  int unsigned n_trunc = 0;
  int unsigned n_stale = 0;
  int unsigned n_sweep = 0;
  int unsigned n_cancel_mid = 0;

  // --------------------------------------------------------------------------
  // Reference model: commands, host memory and responses
  // --------------------------------------------------------------------------

  typedef byte unsigned bytes_t[$];

  typedef struct {
    longint unsigned soff;
    longint unsigned haddr;
    int len;
    bit bb;
  } extent_t;

  // Per tag state
  bit tag_live[NumTags];
  bytes_t cmd_stream[NumTags];
  int cmd_chunk_host[NumTags];
  int cmd_walker[NumTags];
  bit cmd_end_taken[NumTags];
  bit cmd_cancelled[NumTags];
  bit cmd_err_expected[NumTags];
  bit cmd_err_seen[NumTags];
  int cmd_outstanding[NumTags];
  int cmd_aw_after_cancel[NumTags];
  longint unsigned cmd_bytes_left[NumTags];
  extent_t cmd_ext[NumTags][$];
  int free_tags[$];

  // Expected host bytes and their owners
  byte unsigned exp_mem[longint unsigned];
  int exp_owner[longint unsigned];
  bit got_mem[longint unsigned];
  longint unsigned next_pfn = 64'h100;

  // Walker emulation
  kh_seg_t walker_q[NumWalkers][$];
  bit walker_busy[NumWalkers];
  int walker_tag[NumWalkers];
  int lock_walker = -1;
  int cur_walker = -1;

  // Stream source
  kh_beat_t stream_q[$];

  // AXI slave
  typedef struct {
    logic [HostIdW-1:0] id;
    longint unsigned addr;
    int beats;
    int done;
    int tag;
  } aw_rec_t;

  typedef struct {
    logic [HostIdW-1:0] id;
    longint unsigned due;
    bit err;
    int tag;
  } b_rec_t;

  aw_rec_t aw_q[$];
  b_rec_t b_pend[$];
  bit id_busy[64];
  bit b_valid_q = 1'b0;
  b_rec_t b_cur;
  logic aw_ready_q = 1'b0;
  logic w_ready_q = 1'b0;

  function automatic void init_tags();
    free_tags.delete();
    for (int t = 0; t < NumTags; t++) begin
      tag_live[t] = 0;
      free_tags.push_back(t);
    end
    free_tags.shuffle();
  endfunction

  // Build one command's host layout and segments for a walker
  function automatic void new_cmd(int w, int chunk_host, int nchunks, int last_len, bit sgl,
                                  bit aligned, int page_off);
    int tag;
    longint unsigned total;
    extent_t ext[$];
    longint unsigned s;
    kh_seg_t segs[$];
    tag = free_tags.pop_front();
    tag_live[tag] = 1;
    cancel[tag] = 1'b0;
    cmd_walker[tag] = w;
    cmd_chunk_host[tag] = chunk_host;
    cmd_end_taken[tag] = 0;
    cmd_cancelled[tag] = 0;
    cmd_err_expected[tag] = 0;
    cmd_err_seen[tag] = 0;
    cmd_outstanding[tag] = 0;
    cmd_aw_after_cancel[tag] = 0;
    total = longint'(chunk_host) * (nchunks - 1) + last_len;
    cmd_stream[tag].delete();
    for (longint unsigned i = 0; i < total; i++) cmd_stream[tag].push_back(8'($urandom));

    // Lay the stream out in host memory
    s = 0;
    while (s < total) begin
      extent_t e;
      e.soff = s;
      if (sgl && ($urandom_range(9) == 0)) begin
        e.bb = 1;
        e.haddr = 0;
        e.len = $urandom_range(600, 1);
      end else if (sgl) begin
        e.bb = 0;
        e.haddr = (next_pfn << 12) + $urandom_range(4095);
        e.len = $urandom_range(9000, 1);
        // Keep every extent on pages of its own
        next_pfn += ((e.haddr % 4096) + e.len + 4095) / 4096 + 1;
      end else begin
        e.bb = 0;
        if (s == 0) begin
          e.haddr = (next_pfn << 12) + (aligned ? 0 : page_off);
          e.len   = 4096 - (aligned ? 0 : page_off);
        end else begin
          e.haddr = next_pfn << 12;
          e.len   = 4096;
        end
        next_pfn += 1 + $urandom_range(2);
      end
      if (longint'(e.len) > total - s) e.len = int'(total - s);
      ext.push_back(e);
      s += e.len;
    end

    // Cut extents at pages and chunk ends
    cmd_bytes_left[tag] = 0;
    cmd_ext[tag].delete();
    foreach (ext[x]) begin
      longint unsigned pos = 0;
      while (pos < ext[x].len) begin
        kh_seg_t sg;
        longint unsigned so = ext[x].soff + pos;
        longint unsigned ha = ext[x].haddr + pos;
        longint unsigned to_chunk = chunk_host - (so % chunk_host);
        longint unsigned to_page = ext[x].bb ? 64'hffff : 4096 - (ha % 4096);
        longint unsigned n = ext[x].len - pos;
        if (n > to_chunk) n = to_chunk;
        if (n > to_page) n = to_page;
        sg = '0;
        sg.tag = TagW'(tag);
        sg.walker = WalkerW'(w);
        sg.pfn = PfnW'(ha >> 12);
        sg.offset = PageOffW'(ha);
        sg.len = ChunkBytesW'(n);
        sg.bit_bucket = ext[x].bb;
        sg.chunk_start = (so % chunk_host) == 0;
        sg.chunk_end = ((so + n) % chunk_host == 0) || (so + n == total);
        sg.last = (so + n == total);
        if (sg.chunk_start) begin
          kh_chunk_hdr_t h;
          h = kh_chunk_hdr_t'({$urandom, $urandom, $urandom, $urandom});
          h.tag = TagW'(tag);
          h.walker = WalkerW'(w);
          h.chunk = ChunkW'(so / chunk_host);
          h.last_chunk = (so / chunk_host) == (nchunks - 1);
          h.to_host = 1'b1;
          h.host_bytes = ChunkBytesW'((total - so < chunk_host) ? total - so : chunk_host);
          h.drop = 1'b0;
          sg.hdr = h;
        end
        if (!ext[x].bb) begin
          for (longint unsigned k = 0; k < n; k++) begin
            exp_mem[ha+k]   = cmd_stream[tag][so+k];
            exp_owner[ha+k] = tag;
            got_mem.delete(ha + k);
          end
          cmd_bytes_left[tag] += n;
          begin
            extent_t d;
            d.haddr = ha;
            d.len = int'(n);
            d.soff = so;
            d.bb = 0;
            cmd_ext[tag].push_back(d);
          end
        end else begin
          n_bb++;
        end
        segs.push_back(sg);
        pos += n;
      end
    end
    begin
      kh_seg_t em = '0;
      em.tag = TagW'(tag);
      em.walker = WalkerW'(w);
      em.end_mark = 1'b1;
      segs.push_back(em);
    end
    walker_q[w] = segs;
    walker_busy[w] = 1;
    walker_tag[w] = tag;
    n_cmds++;
  endfunction

  // A command cancelled before its first segment: the walker sends only its end mark
  function automatic void new_empty_cmd(int w);
    new_cmd(w, 4096, 1, 4096, 1'b0, 1'b1, 0);
    begin
      int t = walker_tag[w];
      kh_seg_t em = walker_q[w][walker_q[w].size()-1];
      walker_q[w].delete();
      walker_q[w].push_back(em);
      cancel[t] = 1'b1;
      cmd_cancelled[t] = 1;
      n_cancel++;
    end
  endfunction

  // Cancel a command: the walker ends at once with its end mark
  function automatic void cancel_cmd(int tag);
    int w = cmd_walker[tag];
    cancel[tag] = 1'b1;
    cmd_cancelled[tag] = 1;
    n_cancel++;
    if (walker_busy[w] && walker_tag[w] == tag && walker_q[w].size() > 1) begin
      kh_seg_t em = walker_q[w][walker_q[w].size()-1];
      kh_seg_t head = walker_q[w][0];
      walker_q[w].delete();
      // A segment already offered stays offered
      if (seg_valid && cur_walker == w) walker_q[w].push_back(head);
      walker_q[w].push_back(em);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Segment channel: walkers take turns at chunk boundaries
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seg_valid   <= 1'b0;
      cur_walker  <= -1;
      lock_walker <= -1;
    end else begin
      bit took;
      took = seg_valid && seg_ready;
      if (took) begin
        automatic kh_seg_t sg = walker_q[cur_walker].pop_front();
        last_progress <= cycle;
        if (sg.end_mark) begin
          if (cmd_end_taken[sg.tag]) $fatal(1, "end mark twice for tag %0d", sg.tag);
          cmd_end_taken[sg.tag] = 1;
          if (lock_walker == cur_walker) lock_walker <= -1;
        end else if (sg.chunk_end) begin
          lock_walker <= -1;
        end else begin
          lock_walker <= cur_walker;
        end
      end
      if (!seg_valid || took) begin
        automatic int pick = -1;
        automatic int lw;
        if (!took) lw = lock_walker;
        else if (seg.end_mark) lw = (lock_walker == cur_walker) ? -1 : lock_walker;
        else if (seg.chunk_end) lw = -1;
        else lw = cur_walker;
        if (lw >= 0) begin
          // Inside a chunk only that walker may send, apart from other walkers' end marks
          automatic int cands[$];
          if (walker_q[lw].size() > 0) cands.push_back(lw);
          for (int w = 0; w < NumWalkers; w++) begin
            if (w != lw && walker_q[w].size() > 0 && walker_q[w][0].end_mark) cands.push_back(w);
          end
          if (cands.size() > 0) pick = cands[$urandom_range(cands.size()-1)];
        end else begin
          automatic int cands[$];
          for (int w = 0; w < NumWalkers; w++) if (walker_q[w].size() > 0) cands.push_back(w);
          if (cands.size() > 0) pick = cands[$urandom_range(cands.size()-1)];
        end
        if (pick >= 0 && $urandom_range(99) >= seg_gap_pct) begin
          seg_valid <= 1'b1;
          seg <= walker_q[pick][0];
          cur_walker <= pick;
        end else begin
          seg_valid <= 1'b0;
        end
      end
    end
  end


  // Walker release
  always @(posedge clk) begin
    if (rst_n && rel_valid && rel_ready) begin
      automatic int w = int'(rel.walker);
      if (!walker_busy[w] || walker_tag[w] != int'(rel.tag) || !cmd_end_taken[rel.tag] ||
          walker_q[w].size() != 0) begin
        $fatal(1, "release for walker %0d tag %0d before its end mark", w, rel.tag);
      end
      walker_busy[w] = 0;
      last_progress <= cycle;
    end
    rel_ready <= $urandom_range(99) >= misc_bp_pct;
  end

  // --------------------------------------------------------------------------
  // Buffer and PI stream model
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && chunk_rd_valid && chunk_rd_ready) begin
      automatic kh_chunk_hdr_t h = chunk_rd.hdr;
      automatic int t = int'(h.tag);
      automatic longint unsigned base = longint'(h.chunk) * cmd_chunk_host[t];
      longint unsigned n;
      if (!tag_live[t]) $fatal(1, "chunk read for idle tag %0d", t);
      n = cmd_stream[t].size() - base;
      if (n > longint'(cmd_chunk_host[t])) n = cmd_chunk_host[t];
      if (int'(h.host_bytes) != int'(n)) $fatal(1, "chunk read header changed for tag %0d", t);
      if (h.drop) begin
        if (!cancel[t] && !pm_ctl.drain) $fatal(1, "chunk of live tag %0d dropped", t);
        n_drop++;
      end else begin
        kh_beat_t b;
        b = '0;
        b.kind = BeatHdr;
        b.data[HdrW-1:0] = h;
        stream_q.push_back(b);
        for (longint unsigned off = 0; off < n; off += 32) begin
          b = '0;
          b.kind = BeatData;
          for (int i = 0; i < 8; i++) b.data[32*i+:32] = $urandom;
          for (int i = 0; i < 32 && off + i < n; i++) b.data[8*i+:8] = cmd_stream[t][base+off+i];
          b.bytes = BeatBytesW'((n - off > 32) ? 32 : n - off);
          b.last  = (off + 32 >= n);
          stream_q.push_back(b);
        end
      end
      last_progress <= cycle;
    end
    chunk_rd_ready <= $urandom_range(99) >= misc_bp_pct;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid <= 1'b0;
    end else begin
      if (beat_valid && beat_ready) begin
        void'(stream_q.pop_front());
        last_progress <= cycle;
      end
      if (!beat_valid || beat_ready) begin
        if (stream_q.size() > 0 && $urandom_range(99) >= beat_gap_pct) begin
          beat_valid <= 1'b1;
          beat <= stream_q[0];
        end else begin
          beat_valid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Host memory: AXI write slave
  // --------------------------------------------------------------------------

  assign axi_rsp.aw_ready = aw_ready_q;
  assign axi_rsp.w_ready = w_ready_q;
  assign axi_rsp.b_valid = b_valid_q;
  assign axi_rsp.b.id = b_cur.id;
  assign axi_rsp.b.resp = b_cur.err ? AxiRespSlvErr : AxiRespOkay;

  function automatic int w_open();
    foreach (aw_q[i]) if (aw_q[i].done < aw_q[i].beats) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      b_valid_q  <= 1'b0;
    end else begin
      // Address
      if (axi_req.aw_valid && aw_ready_q) begin
        aw_rec_t a;
        longint unsigned start;
        automatic int idx = int'(axi_req.aw.id[5:0]);
        a.id = axi_req.aw.id;
        a.addr = axi_req.aw.addr;
        a.beats = int'(axi_req.aw.len) + 1;
        a.done = 0;
        start = a.addr & ~64'h1f;
        if (axi_req.aw.size != 3'd5 || axi_req.aw.burst != AxiBurstIncr)
          $fatal(1, "AW size or burst");
        if (a.beats > 16) $fatal(1, "AW longer than 512 bytes");
        if ((start >> 12) != ((start + 32 * a.beats - 1) >> 12)) $fatal(1, "AW crosses 4 KiB");
        if ((start >> 9) != ((start + 32 * a.beats - 1) >> 9))
          $fatal(1, "AW crosses a 512-byte window");
        if (axi_req.aw.id[7:6] != 2'b00) $fatal(1, "AWID code bits");
        if (id_busy[idx]) $fatal(1, "AWID %0d reused before its B", idx);
        if (!exp_owner.exists(a.addr)) $fatal(1, "AW to unexpected address %0h", a.addr);
        a.tag = exp_owner[a.addr];
        if (cmd_cancelled[a.tag]) begin
          cmd_aw_after_cancel[a.tag]++;
          // Up to four addresses may wait in the AW FIFO, plus one planned in the cancel cycle
          if (cmd_aw_after_cancel[a.tag] > 5)
            $fatal(1, "bursts keep coming after cancel of tag %0d", a.tag);
        end
        id_busy[idx] = 1;
        cmd_outstanding[a.tag]++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > 64) $fatal(1, "more than 64 bursts outstanding");
        aw_q.push_back(a);
        n_bursts++;
        last_progress <= cycle;
      end
      // Data, only behind an accepted address as the write multiplexer does
      if (axi_req.w_valid && w_ready_q) begin
        automatic int i = w_open();
        longint unsigned beat_addr;
        if (i < 0) $fatal(1, "W without AW");
        beat_addr = (aw_q[i].addr & ~64'h1f) + 32 * aw_q[i].done;
        for (int l = 0; l < 32; l++) begin
          if (axi_req.w.strb[l]) begin
            automatic longint unsigned a = beat_addr + l;
            if (!exp_mem.exists(a)) $fatal(1, "write to unexpected byte %0h", a);
            if (exp_owner[a] != aw_q[i].tag)
              $fatal(1, "burst of tag %0d writes tag %0d bytes", aw_q[i].tag, exp_owner[a]);
            if (axi_req.w.data[8*l+:8] != exp_mem[a]) begin
              $fatal(1, "byte %0h: got %02x want %02x", a, axi_req.w.data[8*l+:8], exp_mem[a]);
            end
            if (got_mem.exists(a)) $fatal(1, "byte %0h written twice", a);
            got_mem[a] = 1;
            cmd_bytes_left[aw_q[i].tag]--;
          end
        end
        if (i == 0 && aw_q[i].done == 0 && !axi_req.w.strb[aw_q[i].addr[4:0]]) begin
          $fatal(1, "first beat does not start at the burst address");
        end
        aw_q[i].done++;
        if (axi_req.w.last != (aw_q[i].done == aw_q[i].beats)) $fatal(1, "WLAST misplaced");
        if (aw_q[i].done == aw_q[i].beats) begin
          b_rec_t b;
          b.id  = aw_q[i].id;
          b.due = cycle + $urandom_range(b_lat_max, b_lat_min);
          b.err = ($urandom_range(99) < slverr_pct) && !cmd_cancelled[aw_q[i].tag];
          b.tag = aw_q[i].tag;
          if (b.err) begin
            cmd_err_expected[b.tag] = 1;
            n_slverr++;
          end
          b_pend.push_back(b);
          aw_q.delete(i);
        end
        n_wbeats++;
        last_progress <= cycle;
      end
      // Responses in any order once due
      if (b_valid_q && axi_req.b_ready) begin
        id_busy[b_cur.id[5:0]] = 0;
        cmd_outstanding[b_cur.tag]--;
        outstanding--;
        b_valid_q <= 1'b0;
        last_progress <= cycle;
      end
      if (!b_valid_q || axi_req.b_ready) begin
        automatic int due[$];
        foreach (b_pend[i]) if (b_pend[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          automatic int k = b_in_order ? due[0] : due[$urandom_range(due.size()-1)];
          b_cur <= b_pend[k];
          b_valid_q <= 1'b1;
          b_pend.delete(k);
        end else begin
          b_valid_q <= 1'b0;
        end
      end
      aw_ready_q <= $urandom_range(99) >= aw_bp_pct;
      w_ready_q  <= ($urandom_range(99) >= w_bp_pct) && (w_open() >= 0);
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_ready) begin
      automatic int t = int'(evt.tag);
      if (!tag_live[t]) $fatal(1, "event for idle tag %0d", t);
      if (evt.kind == EvError) begin
        if (!cmd_err_expected[t] || cmd_err_seen[t])
          $fatal(1, "unexpected error event for tag %0d", t);
        if (evt.status.sct != SctGeneric || evt.status.sc != ScDataXferError)
          $fatal(1, "error status");
        cmd_err_seen[t] = 1;
      end else if (evt.kind == EvHostDone) begin
        // Done only after the end mark and every response of the command
        if (!cmd_end_taken[t]) $fatal(1, "host done for tag %0d before its end mark", t);
        if (cmd_outstanding[t] != 0)
          $fatal(1, "host done for tag %0d with %0d bursts open", t, cmd_outstanding[t]);
        foreach (aw_q[i])
        if (aw_q[i].tag == t) $fatal(1, "host done for tag %0d with data unsent", t);
        foreach (b_pend[i])
        if (b_pend[i].tag == t) $fatal(1, "host done for tag %0d before its B", t);
        if (cmd_err_expected[t] && !cmd_err_seen[t])
          $fatal(1, "host done for tag %0d before its error", t);
        if (!cmd_cancelled[t] && !pm_ctl.drain && cmd_bytes_left[t] != 0) begin
          $fatal(1, "host done for tag %0d with %0d bytes unwritten", t, cmd_bytes_left[t]);
        end
        // Forget the command's bytes, so a late write to them is caught
        foreach (cmd_ext[t][x]) begin
          for (int k = 0; k < cmd_ext[t][x].len; k++) begin
            exp_mem.delete(cmd_ext[t][x].haddr + k);
            exp_owner.delete(cmd_ext[t][x].haddr + k);
            got_mem.delete(cmd_ext[t][x].haddr + k);
          end
        end
        tag_live[t] = 0;
        free_tags.push_back(t);
        n_done++;
      end else begin
        $fatal(1, "unexpected event kind %0d", evt.kind);
      end
      last_progress <= cycle;
    end
    evt_ready <= $urandom_range(99) >= misc_bp_pct;
  end

  // Count the planner cases the sequences are meant to reach
  always @(posedge clk) begin
    if (rst_n) begin
      n_trunc <= n_trunc + 32'(dut.u_plan.do_trunc);
      n_stale <= n_stale + 32'(dut.u_plan.do_stale);
      n_sweep <= n_sweep + 32'(|dut.u_plan.sweep);
      n_cancel_mid <= n_cancel_mid + 32'(dut.u_plan.do_cancel_act);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && cycle - last_progress > StallCycles) begin
      $fatal(1, "watchdog: stalled (walkers %0d %0d %0d %0d, stream %0d, aw %0d, b %0d)",
             walker_q[0].size(), walker_q[1].size(), walker_q[2].size(), walker_q[3].size(),
             stream_q.size(), aw_q.size(), b_pend.size());
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------

  function automatic int idle_walker();
    int c[$];
    for (int w = 0; w < NumWalkers; w++) if (!walker_busy[w]) c.push_back(w);
    if (c.size() == 0) return -1;
    return c[$urandom_range(c.size()-1)];
  endfunction

  // Start commands on free walkers until count commands have started
  task automatic run_cmds(int count, int kind, int cancel_pct);
    int started = 0;
    while (started < count) begin
      int w = idle_walker();
      if (w >= 0 && free_tags.size() > 0) begin
        int ch = (kind == 1) ? 4096 : ((kind == 2) ? 512 : ($urandom_range(
            2
        ) == 0 ? 4096 : ($urandom_range(
            1
        ) ? 4104 : 4160)));
        int nch = (kind == 1) ? 8 : ((kind == 2) ? 1 : $urandom_range(4, 1));
        int last = (kind == 1 || kind == 2) ? ch : $urandom_range(ch, 1);
        bit sgl = (kind == 3);
        bit aligned = (kind == 1 || kind == 2) || ($urandom_range(3) == 0);
        int off = $urandom_range(4095);
        new_cmd(w, ch, nch, last, sgl, aligned, off);
        started++;
        if ($urandom_range(99) < cancel_pct) begin
          int t = walker_tag[w];
          fork
            begin
              repeat ($urandom_range(300)) @(posedge clk);
              // The cancel may come after the walker was released, while bursts are issued
              if (tag_live[t] && !cmd_cancelled[t]) cancel_cmd(t);
            end
          join_none
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_idle(string name);
    int live;
    do begin
      @(posedge clk);
      live = 0;
      for (int t = 0; t < NumTags; t++) live += tag_live[t];
    end while (live != 0 || stream_q.size() != 0);
    repeat (30) @(posedge clk);
    if (busy) $fatal(1, "%s: busy after all commands finished", name);
    if (axi_req.aw_valid || axi_req.w_valid || rel_valid || chunk_rd_valid || evt_valid) begin
      $fatal(1, "%s: output left after all commands finished", name);
    end
    $display(
        "[%0t] %s done: %0d commands, %0d bursts, %0d W beats, %0d cancels, %0d SLVERR, max %0d outstanding",
        $time, name, n_done, n_bursts, n_wbeats, n_cancel, n_slverr, max_outstanding);
  endtask

  task automatic reset_tb_state();
    for (int w = 0; w < NumWalkers; w++) begin
      walker_q[w].delete();
      walker_busy[w] = 0;
    end
    stream_q.delete();
    aw_q.delete();
    b_pend.delete();
    for (int i = 0; i < 64; i++) id_busy[i] = 0;
    outstanding = 0;
    cancel = '0;
    exp_mem.delete();
    exp_owner.delete();
    got_mem.delete();
    init_tags();
  endtask

  task automatic set_knobs(int level);
    seg_gap_pct = 10 * level;
    beat_gap_pct = 10 * level;
    aw_bp_pct = 15 * level;
    w_bp_pct = 15 * level;
    misc_bp_pct = 20 * level;
  endtask

  initial begin
    int unsigned window_beats;
    longint unsigned t0;
    init_tags();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("kh_dmawr test, walkers=%0d", NumWalkers);

    // Byte alignments of every kind, one command at a time
    for (int off = 0; off < 64; off++) begin
      int w = idle_walker();
      new_cmd(w, 4160, 2, $urandom_range(4160, 1), 1'b0, 1'b0,
              (off < 32) ? off : 4096 - (off - 31));
      wait_idle($sformatf("alignment %0d", off));
    end

    // Sequential 4 KiB commands, aligned
    run_cmds(40, 1, 0);
    wait_idle("aligned 4 KiB");

    // 512-byte chunks and mixed formats with random offsets
    run_cmds(60, 2, 0);
    run_cmds(80, 0, 0);
    wait_idle("512 B and mixed");

    // Bit buckets and byte-granular extents
    run_cmds(80, 3, 0);
    wait_idle("bit buckets");

    // Backpressure on every channel, out-of-order B with random latency
    for (int level = 1; level <= 4; level++) begin
      set_knobs(level);
      b_lat_min = 1;
      b_lat_max = 100 * level;
      run_cmds(60, 0, 0);
      run_cmds(20, 3, 0);
      wait_idle($sformatf("backpressure %0d", level));
    end

    // Host done waits for the last B although segments and end mark came long before
    set_knobs(0);
    beat_gap_pct = 95;
    b_lat_min = 300;
    b_lat_max = 600;
    run_cmds(8, 2, 0);
    wait_idle("late data and late B");

    // End marks of finished commands queued behind a long chunk of the same walker.
    // The stream runs at full rate, so the planner has room to start the next chunk
    // in the cycle in which the first end mark is swept.
    set_knobs(0);
    b_lat_min = 1;
    b_lat_max = 40;
    for (int i = 0; i < 12; i++) begin
      int w = i % NumWalkers;
      new_cmd(w, 4160, 4, 4160, 1'b0, 1'b0, $urandom_range(4095));
      for (int k = 0; k < 1 + i % 3; k++) begin
        while (walker_busy[w]) @(posedge clk);
        new_empty_cmd(w);
      end
      while (walker_busy[w]) @(posedge clk);
      new_cmd(w, 4160, 2, $urandom_range(4160, 1), 1'b0, 1'b0, $urandom_range(4095));
      wait_idle($sformatf("stale end marks %0d", i));
    end

    // SLVERR on write responses
    set_knobs(2);
    b_lat_min  = 1;
    b_lat_max  = 200;
    slverr_pct = 10;
    run_cmds(60, 0, 0);
    wait_idle("SLVERR");
    slverr_pct = 0;

    // Cancel with drop
    set_knobs(2);
    run_cmds(120, 0, 40);
    run_cmds(30, 3, 40);
    wait_idle("cancel");

    // Cancel inside long segments, with W held back
    set_knobs(0);
    w_bp_pct = 60;
    run_cmds(16, 1, 100);
    wait_idle("cancel inside segments");

    // Every burst index in flight
    set_knobs(0);
    b_lat_min = 3000;
    b_lat_max = 3000;
    b_in_order = 1'b1;
    max_outstanding = 0;
    run_cmds(16, 1, 0);
    wait_idle("64 outstanding");
    if (max_outstanding != 64)
      $fatal(1, "only %0d bursts were outstanding at once", max_outstanding);
    b_in_order = 1'b0;

    // Rate: aligned 32 KiB commands, 1 us of B latency, no backpressure
    set_knobs(0);
    b_lat_min = 480;
    b_lat_max = 480;
    fork
      run_cmds(60, 1, 0);
    join_none
    repeat (2000) @(posedge clk);
    window_beats = n_wbeats;
    t0 = cycle;
    repeat (20000) @(posedge clk);
    window_beats = n_wbeats - window_beats;
    $display("rate: %0d W beats in %0d cycles (%0d.%0d%%)", window_beats, cycle - t0,
             window_beats * 100 / (cycle - t0), (window_beats * 1000 / (cycle - t0)) % 10);
    if (window_beats * 100 < 90 * (cycle - t0)) $fatal(1, "write rate below 90%% of the bus");
    wait fork;
    wait_idle("rate");

    // Reset in mid-traffic, then traffic from the first cycle after reset
    set_knobs(1);
    b_lat_max = 100;
    fork
      run_cmds(40, 0, 10);
    join_none
    repeat (1500) @(posedge clk);
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    flush = 1'b1;
    repeat (3) @(negedge clk);
    reset_tb_state();
    flush = 1'b0;
    rst_n = 1'b1;
    run_cmds(40, 0, 10);
    wait_idle("reset in traffic");

    // Clear after a drain: stop issue, let issued bursts finish, then clear
    fork
      run_cmds(30, 0, 0);
    join_none
    repeat (800) @(posedge clk);
    disable fork;
    for (int w = 0; w < NumWalkers; w++) begin
      // Walkers stop and end their commands as on a drain
      if (walker_busy[w] && walker_q[w].size() > 1) cancel_cmd(walker_tag[w]);
    end
    pm_ctl.drain = 1'b1;
    begin
      int live;
      do begin
        @(posedge clk);
        live = 0;
        for (int t = 0; t < NumTags; t++) live += tag_live[t];
      end while (live != 0 || stream_q.size() != 0);
    end
    repeat (30) @(posedge clk);
    if (busy) $fatal(1, "busy after drain");
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    pm_ctl.drain = 1'b0;
    reset_tb_state();
    run_cmds(30, 0, 0);
    wait_idle("drain and clear");

    $display("%0d commands, %0d bursts, %0d W beats, %0d cancels, %0d SLVERR, %0d bit buckets",
             n_cmds, n_bursts, n_wbeats, n_cancel, n_slverr, n_bb);
    $display(
        "%0d dropped chunk reads, %0d cut chunks, %0d stale and %0d swept end marks, %0d cancels inside a segment",
        n_drop, n_trunc, n_stale, n_sweep, n_cancel_mid);
    if (n_cancel == 0 || n_slverr == 0 || n_bb == 0 || n_drop == 0 || n_trunc == 0 ||
        n_stale == 0 || n_sweep == 0 || n_cancel_mid == 0) begin
      $fatal(1, "a test feature was not exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
