// kh_ptrwalk testbench

module tb_kh_ptrwalk;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int unsigned NumWalkers = Cfg.walkers;
  localparam longint unsigned MaxCycles = 3000000;
  localparam longint unsigned StallLimit = 20000;
  localparam longint unsigned EventLimit = 1000;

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
  kh_walk_job_t job;
  logic job_valid;
  logic job_ready;
  kh_walker_bind_t bind_o;
  logic bind_valid;
  logic bind_ready;
  kh_rd_chunk_t chunk;
  logic chunk_valid;
  logic chunk_ready;
  kh_seg_t seg_rd;
  logic seg_rd_valid;
  logic seg_rd_ready;
  kh_seg_t seg_wr;
  logic seg_wr_valid;
  logic seg_wr_ready;
  kh_walker_rel_t rel_rd;
  logic rel_rd_valid;
  logic rel_rd_ready;
  kh_walker_rel_t rel_wr;
  logic rel_wr_valid;
  logic rel_wr_ready;
  axi_rd_req_t rd_req;
  axi_rd_rsp_t rd_rsp;
  kh_evt_t evt;
  logic evt_valid;
  logic evt_ready;

  kh_ptrwalk #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clr_i              (clr),
      .busy_o             (busy),
      .pm_ctl_i           (pm_ctl),
      .cancel_i           (cancel),
      .walk_job_i         (job),
      .walk_job_valid_i   (job_valid),
      .walk_job_ready_o   (job_ready),
      .walker_bind_o      (bind_o),
      .walker_bind_valid_o(bind_valid),
      .walker_bind_ready_i(bind_ready),
      .rd_chunk_i         (chunk),
      .rd_chunk_valid_i   (chunk_valid),
      .rd_chunk_ready_o   (chunk_ready),
      .seg_rd_o           (seg_rd),
      .seg_rd_valid_o     (seg_rd_valid),
      .seg_rd_ready_i     (seg_rd_ready),
      .seg_wr_o           (seg_wr),
      .seg_wr_valid_o     (seg_wr_valid),
      .seg_wr_ready_i     (seg_wr_ready),
      .rel_rd_i           (rel_rd),
      .rel_rd_valid_i     (rel_rd_valid),
      .rel_rd_ready_o     (rel_rd_ready),
      .rel_wr_i           (rel_wr),
      .rel_wr_valid_i     (rel_wr_valid),
      .rel_wr_ready_o     (rel_wr_ready),
      .axi_rd_req_o       (rd_req),
      .axi_rd_rsp_i       (rd_rsp),
      .evt_o              (evt),
      .evt_valid_o        (evt_valid),
      .evt_ready_i        (evt_ready)
  );

  // --------------------------------------------------------------------------
  // Host memory with PRP lists and SGL segments
  // --------------------------------------------------------------------------

  logic [63:0] hmem[longint unsigned];
  longint unsigned next_page;

  // Segment offsets and the wait for a read's first chunk
  bit sgl_odd;
  int unsigned media_first_delay;

  // Data block sizes and a first segment offset that a phase sets for its next
  // SGL command (an offset below 0 means a random one)
  int unsigned block_sizes[$];
  int first_seg_off = -1;

  function automatic longint unsigned alloc_page();
    next_page += 1 + $urandom % 3;
    return next_page << 12;
  endfunction

  function automatic void put64(longint unsigned addr, logic [63:0] value);
    hmem[addr&~64'h7] = value;
  endfunction

  function automatic logic [63:0] get64(longint unsigned addr);
    if (hmem.exists(addr & ~64'h7)) return hmem[addr&~64'h7];
    return {$urandom, $urandom};
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  class Piece;
    longint unsigned addr;
    longint unsigned len;
    bit bucket;
  endclass

  class Region;
    longint unsigned lo;
    longint unsigned hi;
    int unsigned unit;
  endclass

  class Cmd;
    kh_walk_job_t job;
    Piece pieces[$];
    kh_seg_t exp[$];
    int unsigned exp_piece[$];
    int unsigned got;
    int unsigned entries_asked;
    int unsigned pieces_started;
    bit err_expected;
    logic [7:0] err_sc;
    bit list_err;
    bit err_seen;
    bit cancel_pending;
    longint unsigned cancel_at;
    bit cancelled;
    bit drained;
    longint unsigned stop_cycle;
    longint unsigned start_cycle;
    int unsigned after_stop;
    bit ended;
    int walker;
    Region regions[$];
    int unsigned chunks_sent;
    int unsigned slots_used[$];
    int unsigned slots_given[$];
    bit bound;
    longint unsigned bound_cycle;
    bit done;
    longint unsigned done_cycle;
  endclass

  function automatic int unsigned chunk_host(kh_walk_job_t j);
    bit carry;
    if (!Cfg.pi_en) return 4096;
    carry = j.fmt.ms8 && !(j.pract && j.fmt.pi_type != 0);
    if (!carry) return 4096;
    return j.fmt.lbads_4k ? 4104 : 4160;
  endfunction

  // Expected segments: split at pieces, pages and chunk ends
  function automatic void expect_segments(Cmd c, longint unsigned stop_bytes);
    longint unsigned pos;
    int unsigned chunk_idx;
    int unsigned chunk_pos;
    int unsigned h;
    longint unsigned total;
    logic [31:0] ref_tag;
    int unsigned step;
    kh_chunk_hdr_t hdr;
    total = c.job.host_len;
    h = chunk_host(c.job);
    pos = 0;
    chunk_idx = 0;
    chunk_pos = 0;
    ref_tag = c.job.ref_tag;
    step = (Cfg.pi_en && (c.job.fmt.pi_type == 1 || c.job.fmt.pi_type == 2)) ?
           (c.job.fmt.lbads_4k ? 1 : 8) : 0;
    foreach (c.pieces[i]) begin
      longint unsigned a;
      longint unsigned left;
      a = c.pieces[i].addr;
      left = c.pieces[i].len;
      while (left > 0 && pos < total && pos < stop_bytes) begin
        kh_seg_t s;
        longint unsigned n;
        int unsigned chunk_len;
        chunk_len = (total - longint'(chunk_idx) * h < h) ? total - longint'(chunk_idx) * h : h;
        n = left;
        if (total - pos < n) n = total - pos;
        if (chunk_len - chunk_pos < n) n = chunk_len - chunk_pos;
        if (!c.pieces[i].bucket && 4096 - (a % 4096) < n) n = 4096 - (a % 4096);
        if (c.pieces[i].bucket && n > 4096) n = 4096;
        s = '0;
        s.tag = c.job.tag;
        s.pfn = c.pieces[i].bucket ? '0 : PfnW'(a >> 12);
        s.offset = c.pieces[i].bucket ? '0 : PageOffW'(a);
        s.len = ChunkBytesW'(n);
        s.bit_bucket = c.pieces[i].bucket;
        s.chunk_start = (chunk_pos == 0);
        s.chunk_end = (chunk_pos + n == chunk_len);
        s.last = (pos + n == total);
        if (s.chunk_start) begin
          int unsigned blocks;
          hdr = '0;
          hdr.tag = c.job.tag;
          hdr.chunk = ChunkW'(chunk_idx);
          hdr.last_chunk = (longint'(chunk_idx + 1) * h >= total);
          hdr.slot = c.job.fw_slot ? c.job.slot : '0;
          hdr.fw_slot = c.job.fw_slot;
          hdr.to_host = c.job.to_host;
          hdr.host_bytes = ChunkBytesW'(chunk_len);
          blocks = c.job.fmt.lbads_4k ? 1 : chunk_len / 520;
          hdr.data_bytes = ChunkBytesW'((h == 4096) ? chunk_len : chunk_len - 8 * blocks);
          hdr.fmt = c.job.fmt;
          hdr.pract = c.job.pract;
          hdr.prchk = c.job.prchk;
          hdr.ref_tag = ref_tag + chunk_idx * step;
          hdr.app_tag = c.job.app_tag;
          hdr.app_mask = c.job.app_mask;
        end
        s.hdr = hdr;
        c.exp.push_back(s);
        c.exp_piece.push_back(i);
        pos += n;
        left -= n;
        a += n;
        chunk_pos += n;
        if (chunk_pos == chunk_len) begin
          chunk_pos = 0;
          chunk_idx++;
        end
      end
    end
  endfunction

  function automatic Piece piece(longint unsigned addr, longint unsigned len, bit bucket);
    Piece p;
    p = new();
    p.addr = addr;
    p.len = len;
    p.bucket = bucket;
    return p;
  endfunction

  function automatic Region region(longint unsigned lo, longint unsigned hi, int unsigned unit);
    Region r;
    r = new();
    r.lo = lo;
    r.hi = hi;
    r.unit = unit;
    return r;
  endfunction

  function automatic kh_walk_job_t base_job(int unsigned tag, bit to_host, int unsigned len,
                                            int unsigned fmt_kind);
    kh_walk_job_t j;
    j = '0;
    j.tag = TagW'(tag);
    j.to_host = to_host;
    j.host_len = len;
    j.ref_tag = $urandom;
    j.app_tag = 16'($urandom);
    j.app_mask = 16'($urandom);
    j.prchk = 3'($urandom);
    // 0: 4096-byte chunks, 1: 4 KiB blocks with PI, 2: 512-byte blocks with PI
    j.fmt.lbads_4k = (fmt_kind != 2);
    j.fmt.ms8 = (fmt_kind != 0);
    j.fmt.pi_type = (fmt_kind != 0) ? 2'(1 + $urandom % 3) : 2'd0;
    j.pract = 1'b0;
    j.num_chunks = ChunkW'((len + chunk_host(j) - 1) / chunk_host(j));
    return j;
  endfunction

  // Build a PRP command. Error kinds: 0 none, 1 PRP1 not dword aligned, 2 PRP2 page
  // with an offset, 3 list pointer not qword aligned, 4 list entry with an offset,
  // 5 chain pointer with an offset
  function automatic Cmd build_prp(int unsigned tag, bit to_host, int unsigned len,
                                   int unsigned fmt_kind, int unsigned off1, int unsigned list_off,
                                   int unsigned err_kind);
    Cmd c;
    longint unsigned first_len;
    longint unsigned pages;
    longint unsigned stop;
    c = new();
    c.job = base_job(tag, to_host, len, fmt_kind);
    c.job.dptr1 = alloc_page() + off1;
    first_len = 4096 - off1;
    stop = 64'hffff_ffff_ffff;
    if (err_kind == 1) begin
      c.job.dptr1 = c.job.dptr1 | 64'h2;
      stop = 0;
    end
    c.pieces.push_back(piece(c.job.dptr1, first_len, 1'b0));
    pages = (len > first_len) ? (len - first_len + 4095) / 4096 : 0;
    if (pages == 1) begin
      c.job.dptr2 = alloc_page();
      if (err_kind == 2) begin
        c.job.dptr2 = c.job.dptr2 + 64'h100;
        stop = first_len;
      end
      c.pieces.push_back(piece(c.job.dptr2, 4096, 1'b0));
    end else if (pages > 1) begin
      longint unsigned list;
      int unsigned bad_entry;
      list = alloc_page() + list_off;
      c.job.dptr2 = list;
      bad_entry = $urandom % pages;
      if (err_kind == 3) begin
        c.job.dptr2 = c.job.dptr2 + 4;
        stop = first_len;
      end
      c.regions.push_back(region(list, (list | 64'hfff) + 1, 8));
      for (longint unsigned k = 0; k < pages; k++) begin
        longint unsigned page;
        // The last slot of a list page points to the next page when more entries remain
        if ((list % 4096) == 4088 && pages - k > 1) begin
          longint unsigned next;
          next = alloc_page();
          put64(list, (err_kind == 5) ? next + 64'h40 : next);
          if (err_kind == 5 && stop == 64'hffff_ffff_ffff) stop = first_len + k * 4096;
          list = next;
          c.regions.push_back(region(list, list + 4096, 8));
        end
        page = alloc_page();
        if (err_kind == 4 && k == bad_entry) begin
          put64(list, page + 64'h200);
          if (stop == 64'hffff_ffff_ffff) stop = first_len + k * 4096;
        end else begin
          put64(list, page);
        end
        c.pieces.push_back(piece(page, 4096, 1'b0));
        list += 8;
      end
      // Trim the regions to the entries the command needs
      c.regions[c.regions.size()-1].hi = list;
    end
    c.err_expected = (stop != 64'hffff_ffff_ffff);
    c.err_sc = ScPrpOffsetInvalid;
    expect_segments(c, stop);
    return c;
  endfunction

  // Build an SGL command from a list of data pieces. Error kinds: 0 none, 1 type
  // invalid, 2 bit bucket on a write, 3 segment descriptor in the middle, 4 SGL too
  // short, 5 segment length not a multiple of 16
  function automatic Cmd build_sgl(int unsigned tag, bit to_host, int unsigned len,
                                   int unsigned fmt_kind, int unsigned per_segment,
                                   int unsigned err_kind, int unsigned piece_max = 6000,
                                   int unsigned piece_fixed = 0);
    Cmd c;
    longint unsigned described;
    Piece data[$];
    longint unsigned stop;
    int unsigned bad_at;
    c = new();
    if (err_kind == 4 && len < 2) err_kind = 0;
    c.job = base_job(tag, to_host, len, fmt_kind);
    c.job.sgl = 1'b1;
    described = 0;
    while (described < len) begin
      Piece p;
      longint unsigned n;
      n = 1 + $urandom % ((len - described < piece_max) ? len - described : piece_max);
      if ($urandom % 4 == 0) n = 1 + $urandom % 64;
      if (piece_fixed != 0) n = piece_fixed;
      if (block_sizes.size() > 0) n = block_sizes.pop_front();
      if (described + n > len) n = len - described;
      p = piece(alloc_page() + $urandom % 4096, n, to_host && ($urandom % 5 == 0));
      data.push_back(p);
      described += n;
    end
    // Only a descriptor that the transfer needs can be the bad one
    bad_at = $urandom % data.size();
    if (err_kind == 4) begin
      data[data.size()-1].len = data[data.size()-1].len - 1;
      if (data[data.size()-1].len == 0) void'(data.pop_back());
    end else if ($urandom % 3 == 0) begin
      // Describe more than needed, which is allowed
      data.push_back(piece(alloc_page(), 100, 1'b0));
    end
    stop = 64'hffff_ffff_ffff;
    if (bad_at >= data.size()) bad_at = data.size() - 1;
    if (data.size() == 1 && per_segment == 0 && err_kind != 5 && err_kind != 3) begin
      // One data block in the command
      sgl_put_desc_cmd(c, data[0], err_kind);
      if (err_kind == 1 || (err_kind == 2 && !to_host)) stop = 0;
    end else begin
      longint unsigned seg_addr;
      int unsigned i;
      int unsigned per;
      per = (per_segment == 0) ? 3 : per_segment;
      seg_addr = alloc_page() + 16 * (sgl_odd ? 2 * ($urandom % 100) + 1 : $urandom % 200);
      if (first_seg_off >= 0) seg_addr = (seg_addr & ~64'hfff) + longint'(first_seg_off);
      i = 0;
      // Command descriptor points at the first segment
      begin
        int unsigned n_desc;
        n_desc = (data.size() - i <= per) ? data.size() - i : per + 1;
        c.job.dptr1 = seg_addr;
        c.job.dptr2 = {
          (data.size() - i <= per) ? SglLastSegment : SglSegment, 4'h0, 24'h0, 32'(16 * n_desc)
        };
        if (err_kind == 5) begin
          c.job.dptr2[31:0] = 32'(16 * n_desc + 4);
          stop = 0;
        end
      end
      while (i < data.size()) begin
        int unsigned n_data;
        bit last_seg;
        longint unsigned a;
        last_seg = (data.size() - i <= per);
        n_data   = last_seg ? data.size() - i : per;
        c.regions.push_back(region(seg_addr, seg_addr + 16 * (n_data + (last_seg ? 0 : 1)), 16));
        a = seg_addr;
        for (int unsigned k = 0; k < n_data; k++) begin
          Piece p;
          logic [3:0] dtype;
          p = data[i+k];
          dtype = p.bucket ? SglBitBucket : SglDataBlock;
          if (err_kind == 1 && i + k == bad_at) begin
            dtype = 4'hf;
            if (stop == 64'hffff_ffff_ffff) stop = prefix_len(data, i + k);
          end
          if (err_kind == 2 && i + k == bad_at && !to_host) begin
            dtype = SglBitBucket;
            if (stop == 64'hffff_ffff_ffff) stop = prefix_len(data, i + k);
          end
          if (err_kind == 3 && i + k == bad_at && !(last_seg && k == n_data - 1)) begin
            dtype = SglSegment;
            if (stop == 64'hffff_ffff_ffff) stop = prefix_len(data, i + k);
          end
          put64(a, p.bucket ? 64'h0 : p.addr);
          put64(a + 8, {dtype, 4'h0, 24'h0, 32'(p.len)});
          a += 16;
        end
        i += n_data;
        // Keep later pages off a segment that runs past its first page
        if ((a >> 12) >= next_page) next_page = (a >> 12) + 1;
        if (!last_seg) begin
          longint unsigned next;
          int unsigned n_next;
          next   = alloc_page() + 16 * (sgl_odd ? 2 * ($urandom % 100) + 1 : $urandom % 200);
          n_next = (data.size() - i <= per) ? data.size() - i : per + 1;
          put64(a, next);
          put64(
              a + 8, {
              (data.size() - i <= per) ? SglLastSegment : SglSegment, 4'h0, 24'h0, 32'(16 * n_next)
              });
          seg_addr = next;
        end
      end
    end
    foreach (data[k]) c.pieces.push_back(data[k]);
    if (err_kind == 4 && stop == 64'hffff_ffff_ffff) begin
      stop = 64'hffff_fff0_0000;
      c.err_sc = ScSglDataLenInvalid;
    end
    c.err_expected = (stop != 64'hffff_ffff_ffff);
    if (err_kind == 1 || err_kind == 2) c.err_sc = ScSglTypeInvalid;
    if (err_kind == 3 || err_kind == 5) c.err_sc = ScSglSegInvalid;
    expect_segments(c, stop);
    return c;
  endfunction

  function automatic longint unsigned prefix_len(Piece data[$], int unsigned upto);
    longint unsigned n;
    n = 0;
    for (int unsigned k = 0; k < upto; k++) n += data[k].len;
    return n;
  endfunction

  function automatic void sgl_put_desc_cmd(Cmd c, Piece p, int unsigned err_kind);
    logic [3:0] dtype;
    dtype = p.bucket ? SglBitBucket : SglDataBlock;
    if (err_kind == 1) dtype = 4'he;
    if (err_kind == 2 && !c.job.to_host) dtype = SglBitBucket;
    c.job.dptr1 = p.bucket ? 64'h0 : p.addr;
    c.job.dptr2 = {dtype, 4'h0, 24'h0, 32'(p.len)};
  endfunction

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------

  class Fetch;
    Cmd cmd;
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
    bit err;
  endclass

  longint unsigned cycle;
  longint unsigned last_progress;
  logic [Cfg.num_tags-1:0] cancel_next;
  bit tb_reset = 1'b0;
  Cmd jobs[$];
  Cmd live[int unsigned];
  Cmd walker_cmd[NumWalkers];
  Fetch fq[$];
  Fetch r_cur;
  int unsigned grp_out[NumWalkers];
  int unsigned cmds_done;
  int unsigned errors_seen;
  int unsigned drops_seen;
  int unsigned max_groups;
  int unsigned fetches;
  int unsigned max_ahead;
  int wr_lock;
  int rd_lock;
  bit wr_sent[NumWalkers];
  longint unsigned end_passed;

  // Release queue
  kh_walker_rel_t rel_queue_rd[$];
  kh_walker_rel_t rel_queue_wr[$];
  longint unsigned rel_at_rd[$];
  longint unsigned rel_at_wr[$];

  // Media model
  Cmd media_cmd[NumWalkers];
  int unsigned media_next[NumWalkers];
  longint unsigned media_at[NumWalkers];
  int media_owner;
  int unsigned slot_seq;

  // Knobs
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ready_percent;
  int unsigned job_gap_percent;
  int unsigned slverr_percent;
  int unsigned evt_stall_percent;
  int unsigned evt_stall_left;
  bit evt_hold;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void clear_model();
    jobs.delete();
    live.delete();
    fq.delete();
    r_cur = null;
    rel_queue_rd.delete();
    rel_queue_wr.delete();
    rel_at_rd.delete();
    rel_at_wr.delete();
    for (int w = 0; w < NumWalkers; w++) begin
      walker_cmd[w] = null;
      media_cmd[w] = null;
      grp_out[w] = 0;
    end
    media_owner = -1;
    wr_lock = -1;
    rd_lock = -1;
    foreach (wr_sent[w]) wr_sent[w] = 1'b0;
  endfunction

  // Check one segment against the reference
  function automatic void check_seg(kh_seg_t s, bit to_host);
    Cmd c;
    if (!live.exists(int'(s.tag))) $fatal(1, "segment for unknown tag %0d", s.tag);
    c = live[int'(s.tag)];
    if (c.ended) $fatal(1, "tag %0d: segment after the end mark", s.tag);
    if (to_host != c.job.to_host) $fatal(1, "tag %0d: segment on the wrong channel", s.tag);
    if (c.walker < 0) c.walker = int'(s.walker);
    if (int'(s.walker) != c.walker) $fatal(1, "tag %0d: walker changed", s.tag);
    if (s.end_mark) begin
      if (s.hdr.drop || s.len != 0) $fatal(1, "tag %0d: bad end mark", s.tag);
      if (c.got != c.exp.size() && !c.cancelled && !c.drained && !c.err_seen && !c.list_err &&
          !c.err_expected)
        $fatal(1, "tag %0d: end mark after %0d of %0d segments", s.tag, c.got, c.exp.size());
      if (c.err_expected && !c.cancelled && !c.drained && !c.list_err && c.got != c.exp.size())
        $fatal(1, "tag %0d: error after %0d of %0d segments", s.tag, c.got, c.exp.size());
      // The error event of a stopped walker must have been taken first
      if ((c.err_expected || c.list_err) && !c.err_seen && !c.cancelled && !c.drained)
        $fatal(1, "tag %0d: end mark before the error event", s.tag);
      // The end mark may wait while another walker holds the channel toward the
      // host inside a chunk, so only data after the stop is limited, not time
      c.ended = 1'b1;
      if (to_host) begin
        kh_walker_rel_t r;
        r.walker = s.walker;
        r.tag = s.tag;
        rel_queue_wr.push_back(r);
        rel_at_wr.push_back(cycle + $urandom % 30);
      end else begin
        kh_walker_rel_t r;
        r.walker = s.walker;
        r.tag = s.tag;
        rel_queue_rd.push_back(r);
        rel_at_rd.push_back(cycle + $urandom % 30);
      end
      return;
    end
    if (s.hdr.drop) begin
      int found;
      if (!to_host || !s.chunk_start || s.len != 0) $fatal(1, "tag %0d: bad drop segment", s.tag);
      if (!c.cancelled && !c.err_seen && !c.drained)
        $fatal(1, "tag %0d: drop without a stop", s.tag);
      found = -1;
      foreach (c.slots_given[k]) if (c.slots_given[k] == s.hdr.slot) found = k;
      if (found < 0) $fatal(1, "tag %0d: dropped slot %0d was never given", s.tag, s.hdr.slot);
      c.slots_used.push_back(s.hdr.slot);
      drops_seen++;
      return;
    end
    if (c.got >= c.exp.size()) $fatal(1, "tag %0d: too many segments", s.tag);
    if (c.cancelled && cycle > ((c.stop_cycle > c.start_cycle) ? c.stop_cycle : c.start_cycle) + 10) begin
      c.after_stop++;
      if (c.after_stop > 2)
        $fatal(1, "tag %0d: %0d segments after the cancel", s.tag, c.after_stop);
    end
    begin
      kh_seg_t e;
      kh_seg_t g;
      e = c.exp[c.got];
      g = s;
      // Read slots come from the media model and the walker field from the design
      if (e.chunk_start && c.job.to_host && !c.job.fw_slot) begin
        if (c.chunks_sent >= c.slots_given.size())
          $fatal(1, "tag %0d: chunk %0d started before its slot was ready", s.tag, c.chunks_sent);
        e.hdr.slot = SlotW'(c.slots_given[c.chunks_sent]);
      end
      e.walker = s.walker;
      e.hdr.walker = s.walker;
      if (!e.chunk_start) begin
        e.hdr = '0;
        g.hdr = '0;
      end
      if (g !== e)
        $fatal(
            1,
            "tag %0d segment %0d: got pfn %x off %x len %0d cs %0d ce %0d last %0d bb %0d, expected pfn %x off %x len %0d cs %0d ce %0d last %0d bb %0d%s",
            s.tag,
            c.got,
            g.pfn,
            g.offset,
            g.len,
            g.chunk_start,
            g.chunk_end,
            g.last,
            g.bit_bucket,
            e.pfn,
            e.offset,
            e.len,
            e.chunk_start,
            e.chunk_end,
            e.last,
            e.bit_bucket,
            (g.hdr !== e.hdr) ? " (header differs)" : ""
        );
      if (e.chunk_start) begin
        if (c.job.to_host && !c.job.fw_slot) c.slots_used.push_back(s.hdr.slot);
        c.chunks_sent++;
      end
      c.pieces_started = c.exp_piece[c.got];
      c.got++;
    end
  endfunction

  // A list read must stay inside the lists the command needs
  function automatic void check_ar(axi_ax_t ar);
    Fetch f;
    Cmd found;
    int unsigned w;
    w = int'(ar.id[2:1]);
    if (ar.id[7:6] != 2'b00) $fatal(1, "ARID code bits set");
    if (ar.size != 3'd5 || ar.burst != AxiBurstIncr) $fatal(1, "bad list AR size or burst");
    found = null;
    foreach (live[t]) begin
      foreach (live[t].regions[k]) begin
        Region r;
        r = live[t].regions[k];
        if (ar.addr >= r.lo && ar.addr < r.hi) begin
          longint unsigned window;
          found  = live[t];
          window = 8 * r.unit;
          if (ar.addr % r.unit != 0) $fatal(1, "list AR %x not on an entry", ar.addr);
          // Groups stay inside 64 bytes of PRP entries or 128 bytes of descriptors
          if (32 * (ar.len + 1) > window ||
              ((ar.addr & ~64'h1f) + 32 * (ar.len + 1) - 1) / window != ar.addr / window)
            $fatal(1, "list AR %x len %0d crosses a group window", ar.addr, ar.len);
        end
      end
    end
    // PRP lists are read ahead by at most one group past four entries in hand. The
    // bound allows for the entry being cut, two segments in flight and a chain slot.
    if (found != null && !found.job.sgl) begin
      int unsigned ahead;
      longint unsigned room;
      longint unsigned hi;
      hi = 0;
      foreach (found.regions[k])
      if (ar.addr >= found.regions[k].lo && ar.addr < found.regions[k].hi) hi = found.regions[k].hi;
      ahead = found.entries_asked - found.pieces_started;
      if (ahead > 8)
        $fatal(1, "tag %0d: list read with %0d entries ahead of the walk", found.job.tag, ahead);
      room = (64 - ar.addr % 64) / 8;
      if ((hi - ar.addr) / 8 < room) room = (hi - ar.addr) / 8;
      found.entries_asked += int'(room);
      if (ahead > max_ahead) max_ahead = ahead;
    end
    if (found == null) begin
      foreach (live[t]) begin
        $display("tag %0d walker %0d len %0d dptr1 %x dptr2 %x", live[t].job.tag, live[t].walker,
                 live[t].job.host_len, live[t].job.dptr1, live[t].job.dptr2);
        foreach (live[t].regions[k])
        $display("  region %x..%x", live[t].regions[k].lo, live[t].regions[k].hi);
      end
      $fatal(1, "list AR %x id %0d outside every needed list", ar.addr, ar.id);
    end
    if (found.walker >= 0 && found.walker != int'(w))
      $fatal(1, "list AR id %0d for a command on walker %0d", ar.id, found.walker);
    f = new();
    f.cmd = found;
    f.id = int'(ar.id[2:0]);
    f.addr = ar.addr;
    f.beats = ar.len + 1;
    f.sent = 0;
    f.ready_at = cycle + lat_min + ((lat_max > lat_min) ? $urandom % (lat_max - lat_min + 1) : 0);
    f.err = chance(slverr_percent);
    foreach (fq[k]) if (fq[k].id == f.id) $fatal(1, "list ARID %0d reused while outstanding", f.id);
    fq.push_back(f);
    grp_out[w]++;
    if (grp_out[w] > max_groups) max_groups = grp_out[w];
    if (grp_out[w] > 2) $fatal(1, "walker %0d has %0d list reads outstanding", w, grp_out[w]);
    fetches++;
  endfunction

  function automatic axi_r_t make_r(Fetch f);
    axi_r_t r;
    longint unsigned word;
    r = '0;
    r.id = HostIdW'(f.id) | (HostIdW'(RdIdList) << 6);
    word = (f.addr & ~64'h1f) + 32 * f.sent;
    for (int unsigned i = 0; i < 4; i++) r.data[64*i+:64] = get64(word + 8 * i);
    r.resp = (f.err && f.sent == f.beats - 1) ? AxiRespSlvErr : AxiRespOkay;
    r.last = (f.sent == f.beats - 1);
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Drivers and monitors
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n || tb_reset) begin
      job_valid <= 1'b0;
      chunk_valid <= 1'b0;
      rel_rd_valid <= 1'b0;
      rel_wr_valid <= 1'b0;
      rd_rsp.r_valid <= 1'b0;
    end else begin
      cycle++;

      // Jobs taken
      if (job_valid && job_ready) begin
        jobs[0].walker = -1;
        jobs[0].start_cycle = cycle;
        void'(jobs.pop_front());
        last_progress = cycle;
      end

      // Binds
      if (bind_valid && bind_ready) begin
        Cmd c;
        int w;
        w = int'(bind_o.walker);
        if (!live.exists(int'(bind_o.tag))) $fatal(1, "bind for unknown tag %0d", bind_o.tag);
        c = live[int'(bind_o.tag)];
        if (!c.job.to_host || c.job.fw_slot) $fatal(1, "bind for a job that is not a read");
        if (c.bound) $fatal(1, "tag %0d bound twice", c.job.tag);
        if (media_cmd[w] != null) $fatal(1, "walker %0d bound while busy", w);
        c.bound = 1'b1;
        if (c.walker < 0) c.walker = w;
        media_cmd[w]  = c;
        media_next[w] = 0;
        media_at[w]   = cycle + media_first_delay + $urandom % 40;
      end

      if ($test$plusargs("trace") && chunk_valid && chunk_ready)
        $display(
            "[%0d] CHUNK tag %0d w %0d chunk %0d slot %0d",
            cycle,
            chunk.tag,
            chunk.walker,
            chunk.chunk,
            chunk.slot
        );
      if ($test$plusargs("trace") && bind_valid && bind_ready)
        $display("[%0d] BIND tag %0d w %0d", cycle, bind_o.tag, bind_o.walker);
      // Ready chunks taken
      if (chunk_valid && chunk_ready) begin
        Cmd c;
        c = media_cmd[media_owner];
        c.slots_given.push_back(int'(chunk.slot));
        media_next[media_owner]++;
        media_at[media_owner] = cycle + $urandom % 60;
        media_owner = -1;
        last_progress = cycle;
      end

      // Segments
      if (seg_rd_valid && seg_rd_ready) begin
        // A chunk toward the buffer comes without anything of other walkers inside it
        if (rd_lock >= 0 && int'(seg_rd.walker) != rd_lock)
          $fatal(
              1, "walker %0d item inside a buffer-bound chunk of walker %0d", seg_rd.walker, rd_lock
          );
        if (seg_rd.end_mark || seg_rd.chunk_end) rd_lock = -1;
        else if (seg_rd.chunk_start) rd_lock = int'(seg_rd.walker);
        check_seg(seg_rd, 1'b0);
        last_progress = cycle;
      end
      if (seg_wr_valid && seg_wr_ready) begin
        // A chunk toward the host comes without segments of other walkers inside it, except
        // end marks of walkers that have sent a segment of their command
        if (wr_lock >= 0 && int'(seg_wr.walker) != wr_lock) begin
          if (!seg_wr.end_mark || !wr_sent[seg_wr.walker])
            $fatal(1, "walker %0d segment inside a chunk of walker %0d", seg_wr.walker, wr_lock);
          end_passed++;
        end else if (seg_wr.end_mark || seg_wr.chunk_end) begin
          wr_lock = -1;
        end else if (seg_wr.chunk_start) begin
          wr_lock = int'(seg_wr.walker);
        end
        wr_sent[seg_wr.walker] = !seg_wr.end_mark;
        check_seg(seg_wr, 1'b1);
        last_progress = cycle;
      end

      // Releases taken: the walker is then free
      if (rel_rd_valid && rel_rd_ready) begin
        void'(rel_queue_rd.pop_front());
        void'(rel_at_rd.pop_front());
      end
      if (rel_wr_valid && rel_wr_ready) begin
        void'(rel_queue_wr.pop_front());
        void'(rel_at_wr.pop_front());
      end

      if ($test$plusargs("trace") && rd_req.ar_valid && rd_rsp.ar_ready)
        $display("[%0d] AR %x len %0d id %0d", cycle, rd_req.ar.addr, rd_req.ar.len, rd_req.ar.id);
      if ($test$plusargs("trace") && seg_rd_valid && seg_rd_ready)
        $display(
            "[%0d] SEGRD tag %0d w %0d len %0d end %0d",
            cycle,
            seg_rd.tag,
            seg_rd.walker,
            seg_rd.len,
            seg_rd.end_mark
        );
      if ($test$plusargs("trace") && seg_wr_valid && seg_wr_ready)
        $display(
            "[%0d] SEGWR tag %0d w %0d len %0d end %0d drop %0d",
            cycle,
            seg_wr.tag,
            seg_wr.walker,
            seg_wr.len,
            seg_wr.end_mark,
            seg_wr.hdr.drop
        );
      if ($test$plusargs("trace") && evt_valid && evt_ready)
        $display("[%0d] EVT tag %0d sc %x", cycle, evt.tag, evt.status.sc);
      // List reads
      if (rd_req.ar_valid && rd_rsp.ar_ready) begin
        check_ar(rd_req.ar);
        last_progress = cycle;
      end
      if (rd_rsp.r_valid && rd_req.r_ready) begin
        r_cur.sent++;
        if (r_cur.sent == r_cur.beats) begin
          int found;
          if (r_cur.err) r_cur.cmd.list_err = 1'b1;
          grp_out[r_cur.id/2]--;
          found = -1;
          for (int i = 0; i < fq.size(); i++) if (found < 0 && fq[i] == r_cur) found = i;
          fq.delete(found);
        end
        r_cur = null;
      end

      // Events
      if (evt_valid && evt_ready) begin
        Cmd c;
        if (!live.exists(int'(evt.tag))) $fatal(1, "event for unknown tag %0d", evt.tag);
        c = live[int'(evt.tag)];
        if (evt.kind != EvError) $fatal(1, "unexpected event kind %0d", evt.kind);
        if (c.err_seen) $fatal(1, "tag %0d: second error", c.job.tag);
        if (c.ended) $fatal(1, "tag %0d: error event after the end mark", c.job.tag);
        if (evt.status.sc == ScDataXferError) begin
          if (!c.list_err) $fatal(1, "tag %0d: transfer error without a slave error", c.job.tag);
        end else begin
          if (!c.err_expected)
            $fatal(1, "tag %0d: unexpected error %02x", c.job.tag, evt.status.sc);
          if (evt.status.sc != c.err_sc)
            $fatal(1, "tag %0d: error %02x, expected %02x", c.job.tag, evt.status.sc, c.err_sc);
        end
        c.err_seen = 1'b1;
        c.stop_cycle = cycle;
        cancel_next[c.job.tag] = 1'b1;
        errors_seen++;
        last_progress = cycle;
      end

      // Retire a command once its walker has been released and the walker is idle again
      foreach (live[t]) begin
        Cmd c;
        c = live[t];
        if (c.ended && !c.done) begin
          bit released;
          released = 1'b1;
          foreach (rel_queue_rd[k]) if (rel_queue_rd[k].tag == c.job.tag) released = 1'b0;
          foreach (rel_queue_wr[k]) if (rel_queue_wr[k].tag == c.job.tag) released = 1'b0;
          if (released) begin
            c.done = 1'b1;
            c.done_cycle = cycle;
          end
        end
      end
      foreach (live[t]) begin
        Cmd c;
        bit event_owed;
        c = live[t];
        // A list read with a slave error stops the command with Data Transfer Error as
        // surely as an error built into its pointers, so its event is owed as well
        event_owed = (c.err_expected || c.list_err) && !c.err_seen && !c.cancelled;
        if (c.done && event_owed && cycle - c.done_cycle > EventLimit)
          $fatal(1, "tag %0d: error event never came", c.job.tag);
        if (c.done && (c.walker < 0 || media_cmd[c.walker] != c) && !event_owed) begin
          // Every slot the media model handed over is used or dropped
          if (c.slots_used.size() != c.slots_given.size())
            $fatal(
                1,
                "tag %0d: %0d slots given, %0d used or dropped",
                c.job.tag,
                c.slots_given.size(),
                c.slots_used.size()
            );
          if (!c.cancelled && !c.drained && !c.err_seen && c.got != c.exp.size())
            $fatal(1, "tag %0d: %0d of %0d segments", c.job.tag, c.got, c.exp.size());
          cancel_next[c.job.tag] = 1'b0;
          live.delete(t);
          cmds_done++;
        end
      end

      // Cancels on schedule
      foreach (live[t]) begin
        Cmd c;
        c = live[t];
        if (c.cancel_pending && !c.cancelled && !c.ended && c.cancel_at != 0 &&
            cycle >= c.cancel_at) begin
          c.cancelled = 1'b1;
          c.stop_cycle = cycle;
          cancel_next[c.job.tag] = 1'b1;
          if ($test$plusargs("trace")) $display("[%0d] CANCEL tag %0d", cycle, c.job.tag);
        end
      end

      // Media: deliver ready chunks in order, none for a stopped command
      for (int w = 0; w < NumWalkers; w++) begin
        Cmd c;
        c = media_cmd[w];
        if (c != null && (c.ended || media_next[w] == c.job.num_chunks) && media_owner != w)
          media_cmd[w] = null;
      end
      if (media_owner < 0) begin
        for (int w = 0; w < NumWalkers; w++) begin
          Cmd c;
          c = media_cmd[w];
          if (media_owner < 0 && c != null && !c.cancelled && !c.drained && !c.err_seen &&
              cancel_next[c.job.tag] == 0 &&
              media_next[w] < c.job.num_chunks && cycle >= media_at[w] &&
              c.slots_given.size() - c.chunks_sent < 3) begin
            kh_rd_chunk_t k;
            media_owner = w;
            k.walker = WalkerW'(w);
            k.tag = c.job.tag;
            k.chunk = ChunkW'(media_next[w]);
            k.slot = SlotW'(slot_seq++);
            k.last_chunk = (media_next[w] == c.job.num_chunks - 1);
            chunk <= k;
          end
        end
      end
      chunk_valid <= (media_owner >= 0);

      // Present the next job
      if (!job_valid || job_ready) begin
        if (jobs.size() > 0 && !chance(job_gap_percent)) begin
          Cmd c;
          c = jobs[0];
          if (!live.exists(int'(c.job.tag))) begin
            live[int'(c.job.tag)] = c;
            c.walker = -1;
            if (c.cancel_pending) c.cancel_at = cycle + 5 + $urandom % 800;
          end
          job <= c.job;
          job_valid <= 1'b1;
        end else begin
          job_valid <= 1'b0;
        end
      end

      // Releases after a delay
      if (!rel_rd_valid || rel_rd_ready) begin
        if (rel_queue_rd.size() > 0 && cycle >= rel_at_rd[0]) begin
          rel_rd <= rel_queue_rd[0];
          rel_rd_valid <= 1'b1;
        end else begin
          rel_rd_valid <= 1'b0;
        end
      end
      if (!rel_wr_valid || rel_wr_ready) begin
        if (rel_queue_wr.size() > 0 && cycle >= rel_at_wr[0]) begin
          rel_wr <= rel_queue_wr[0];
          rel_wr_valid <= 1'b1;
        end else begin
          rel_wr_valid <= 1'b0;
        end
      end

      // List data, interleaved between reads in any order
      if (r_cur == null && chance(80)) begin
        Fetch ready_list[$];
        ready_list.delete();
        foreach (fq[k]) if (fq[k].ready_at <= cycle) ready_list.push_back(fq[k]);
        if (ready_list.size() > 0) r_cur = ready_list[$urandom%ready_list.size()];
      end
      rd_rsp.r_valid <= (r_cur != null);
      if (r_cur != null) rd_rsp.r <= make_r(r_cur);

      cancel <= cancel_next;
      rd_rsp.ar_ready <= chance(ready_percent);
      seg_rd_ready <= chance(ready_percent);
      seg_wr_ready <= chance(ready_percent);
      bind_ready <= chance(ready_percent);
      // Stall the event channel now and then for a long stretch
      if (evt_hold) begin
        evt_ready <= 1'b0;
      end else if (evt_stall_left > 0) begin
        evt_stall_left--;
        evt_ready <= 1'b0;
      end else if (chance(evt_stall_percent)) begin
        evt_stall_left = 10 + $urandom % 90;
        evt_ready <= 1'b0;
      end else begin
        evt_ready <= chance(ready_percent);
      end

      if (cycle > MaxCycles) $fatal(1, "watchdog: cycle limit");
      if ((live.size() > 0 || jobs.size() > 0) && cycle - last_progress > StallLimit)
        $fatal(1, "watchdog: no progress for %0d cycles", StallLimit);
    end
  end

  // Count the cycles in which a walker's rows are written and read at once
  int unsigned row_same_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_rows.r_take && dut.u_rows.rd_take &&
        dut.u_rows.r_walker == dut.u_rows.rd_idx)
      row_same_cycle++;
  end

  // A walker inside a chunk that opened with all its entries never waits for host
  // memory: whenever it waits for an entry there, the entry is already on its way
  // through the rows, the decode or the queue. Chunks that opened short are counted.
  int unsigned short_chunks = 0;
  int unsigned entry_waits = 0;

  for (genvar w = 0; w < NumWalkers; w++) begin : g_entry_wait
    bit short_seen = 1'b0;

    always @(posedge clk) begin
      if (rst_n && !clr && dut.g_walker[w].u_walker.in_chunk_q &&
          !dut.g_walker[w].u_walker.short_q && dut.g_walker[w].u_walker.state_q == 4 &&
          dut.g_walker[w].u_walker.rd_en && !dut.g_walker[w].u_walker.head_valid) begin
        entry_waits++;
        if (dut.u_queue.count_q[w] == 0 && !dut.u_queue.busy_o[w] &&
            dut.g_walker[w].u_walker.u_list.inflight_q == 0 &&
            !dut.g_walker[w].u_walker.u_list.rec_arrived_q[dut.g_walker[w].u_walker.u_list.rd_row_q])
          $fatal(1, "walker %0d waits inside its chunk for an entry that has not arrived", w);
      end
      if (rst_n && dut.g_walker[w].u_walker.short_q && !short_seen) short_chunks++;
      short_seen = rst_n && dut.g_walker[w].u_walker.short_q;
    end
  end

  // Note the most list rows that one walker had in use
  int unsigned rows_peak = 0;

  for (genvar w = 0; w < NumWalkers; w++) begin : g_rows_peak
    always @(posedge clk) begin
      if (rst_n && 32'(dut.g_walker[w].u_walker.u_list.rows_used_q) > rows_peak)
        rows_peak = 32'(dut.g_walker[w].u_walker.u_list.rows_used_q);
    end
  end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  int unsigned tag_seq;

  function automatic int unsigned new_tag();
    int unsigned t;
    do begin
      t = tag_seq % Cfg.num_tags;
      tag_seq++;
    end while (live.exists(
        t
    ));
    foreach (jobs[k]) if (int'(jobs[k].job.tag) == t) return new_tag();
    return t;
  endfunction

  task automatic wait_idle(string name);
    longint unsigned start;
    start = cycle;
    while (live.size() > 0 || jobs.size() > 0 || busy) begin
      @(posedge clk);
      if (cycle - start > 1000000) $fatal(1, "%s: did not finish", name);
    end
    repeat (5) @(posedge clk);
    $display("[%0d] %s: done, %0d commands, %0d errors, %0d drops so far", cycle, name, cmds_done,
             errors_seen, drops_seen);
  endtask

  function automatic void add(Cmd c, bit do_cancel);
    c.cancel_pending = do_cancel;
    jobs.push_back(c);
  endfunction

  // Two commands per direction that stop on a PRP error, one inside its first
  // chunk and one before its first segment, enough to hold every walker
  function automatic void stopping_jobs();
    for (int d = 0; d < 2; d++) begin
      add(build_prp(new_tag(), d, 6000, 0, 12'h100, 0, 2), 0);
      add(build_prp(new_tag(), d, 3000, 0, 12'h000, 0, 1), 0);
    end
  endfunction

  // Run PRP walks, beside one SGL walk if one is given, and return their mean latency
  // from the job handshake to the walker's release
  task automatic prp_latency(bit to_host, Cmd sgl, int unsigned count, output real mean);
    Cmd prp[$];
    longint unsigned sum;
    if (sgl != null) add(sgl, 0);
    for (int k = 0; k < count; k++) begin
      Cmd c;
      c = build_prp(new_tag(), to_host, 16384, 0, 12'h000, 12'h000, 0);
      prp.push_back(c);
      add(c, 0);
    end
    wait_idle(sgl != null ? "PRP walks beside the SGL walk" : "PRP walks alone");
    sum = 0;
    foreach (prp[k]) sum += prp[k].done_cycle - prp[k].start_cycle;
    mean = real'(sum) / real'(prp.size());
    if (sgl != null && sgl.start_cycle > prp[0].start_cycle)
      $fatal(1, "the SGL walk started after the PRP walks, so they did not run beside it");
  endtask

  // Wait until every open command has sent all its segments before the stop
  task automatic wait_stopped(string name);
    int unsigned waiting;
    longint unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
      waiting = 0;
      foreach (live[t]) if (live[t].got == live[t].exp.size() && !live[t].ended) waiting++;
      if (cycle - start > 20000) $fatal(1, "%s: walkers did not reach their stop", name);
    end while (jobs.size() > 0 || waiting != live.size());
    repeat (300) @(posedge clk);
    waiting = 0;
    foreach (live[t]) if (!live[t].ended && !live[t].err_seen) waiting++;
    if (waiting != NumWalkers)
      $fatal(1, "%s: %0d of %0d walkers wait on their event", name, waiting, NumWalkers);
    $display("[%0d] %s: %0d walkers hold their end marks behind their events", cycle, name,
             waiting);
  endtask

  function automatic int unsigned fmt_pick();
    return Cfg.pi_en ? $urandom % 3 : 0;
  endfunction

  function automatic void random_jobs(int unsigned count, int unsigned err_percent,
                                      int unsigned cancel_percent);
    for (int unsigned i = 0; i < count; i++) begin
      Cmd c;
      bit to_host;
      int unsigned len;
      int unsigned err;
      to_host = chance(50);
      len = chance(30) ? 1 + $urandom % 9000 : 1 + $urandom % 70000;
      if (Cfg.sgl_en && chance(40)) begin
        err = chance(err_percent) ? 1 + $urandom % 5 : 0;
        c   = build_sgl(new_tag(), to_host, len, fmt_pick(), $urandom % 5, err);
      end else begin
        err = chance(err_percent) ? 1 + $urandom % 5 : 0;
        c = build_prp(new_tag(), to_host, len, fmt_pick(), ($urandom % 1024) * 4,
                      ($urandom % 512) * 8, err);
      end
      add(c, chance(cancel_percent));
    end
  endfunction

  initial begin
    clr = 1'b0;
    pm_ctl = '0;
    cancel = '0;
    cancel_next = '0;
    job = '0;
    job_valid = 1'b0;
    chunk = '0;
    chunk_valid = 1'b0;
    rel_rd = '0;
    rel_rd_valid = 1'b0;
    rel_wr = '0;
    rel_wr_valid = 1'b0;
    rd_rsp = '0;
    seg_rd_ready = 1'b0;
    seg_wr_ready = 1'b0;
    bind_ready = 1'b0;
    evt_ready = 1'b0;
    next_page = 16;
    cycle = 0;
    last_progress = 0;
    cmds_done = 0;
    errors_seen = 0;
    drops_seen = 0;
    max_groups = 0;
    max_ahead = 0;
    fetches = 0;
    slot_seq = 0;
    tag_seq = 0;
    clear_model();
    lat_min = 10;
    lat_max = 80;
    ready_percent = 70;
    job_gap_percent = 20;
    slverr_percent = 0;
    evt_stall_percent = 0;
    evt_stall_left = 0;
    evt_hold = 1'b0;
    sgl_odd = 1'b0;
    media_first_delay = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // PRP layouts and every chunk size, both directions
    $display("[%0d] directed PRP", cycle);
    for (int d = 0; d < 2; d++) begin
      for (int f = 0; f < (Cfg.pi_en ? 3 : 1); f++) begin
        add(build_prp(new_tag(), d, 512, f, 12'h200, 0, 0), 0);
        add(build_prp(new_tag(), d, 4096, f, 0, 0, 0), 0);
        add(build_prp(new_tag(), d, 6000, f, 12'h804, 0, 0), 0);
        add(build_prp(new_tag(), d, 3 * 4160 + 100, f, 12'hffc, 0, 0), 0);
        add(build_prp(new_tag(), d, 40000, f, 12'h010, 12'h000, 0), 0);
        // Chained lists with a nonzero first offset
        add(build_prp(new_tag(), d, 300000, f, 12'h100, 12'hfe0, 0), 0);
        add(build_prp(new_tag(), d, 2200000, f, 12'h000, 12'h808, 0), 0);
      end
    end
    wait_idle("directed PRP");

    $display("[%0d] PRP offset errors", cycle);
    for (int e = 1; e <= 5; e++) begin
      add(build_prp(new_tag(), 0, 5000, 0, 12'h100, 12'h008, (e == 2) ? 2 : (e == 1) ? 1 : 0), 0);
      add(build_prp(new_tag(), 1, 60000, 0, 12'h100, 12'hfd0, e), 0);
      add(build_prp(new_tag(), 0, 90000, 0, 12'h000, 12'hff0, e), 0);
    end
    wait_idle("PRP offset errors");

    if (Cfg.sgl_en) begin
      $display("[%0d] directed SGL", cycle);
      for (int d = 0; d < 2; d++) begin
        for (int per = 0; per < 5; per++) begin
          add(build_sgl(new_tag(), d, 5000, 0, per, 0), 0);
          add(build_sgl(new_tag(), d, 20000, fmt_pick(), per, 0), 0);
        end
        for (int e = 1; e <= 5; e++) begin
          add(build_sgl(new_tag(), d, 9000, 0, 2, e), 0);
          add(build_sgl(new_tag(), d, 300, 0, 0, e), 0);
        end
      end
      wait_idle("directed SGL");
    end else begin
      $display("[%0d] SGL cases skipped: this build has no SGL", cycle);
    end

    // Four walkers at once on short lists and short descriptors, with list data that
    // returns within a few cycles, so that beats land while a walker uses its last
    // entries and every walker asks for its next entry in the same cycles
    $display("[%0d] four walkers on short entries", cycle);
    lat_min = 1;
    lat_max = 6;
    ready_percent = 100;
    job_gap_percent = 0;
    for (int round = 0; round < 6; round++) begin
      for (int w = 0; w < NumWalkers; w++) begin
        if (Cfg.sgl_en && (round % 2 == 0)) begin
          add(build_sgl(new_tag(), w % 2, 600 + $urandom % 1500, 0, 1 + $urandom % 4, 0, 40), 0);
        end else begin
          add(build_prp(
              new_tag(), w % 2, 40000 + $urandom % 60000, 0, 12'h000, ($urandom % 512) * 8, 0), 0);
        end
      end
    end
    wait_idle("four walkers on short entries");
    if (Cfg.sgl_en) begin
      $display("[%0d] short entries with cancels and list errors", cycle);
      slverr_percent = 5;
      ready_percent  = 80;
      for (int k = 0; k < 24; k++) begin
        add(build_sgl(
            new_tag(),
            k % 2,
            300 + $urandom % 3000,
            0,
            1 + $urandom % 4,
            (k % 3 == 0) ? 1 + $urandom % 5 : 0,
            40
            ), chance(30));
      end
      wait_idle("short entries with cancels and list errors");
      slverr_percent = 0;
    end
    job_gap_percent = 20;

    // SGL Reads whose segments hold one data descriptor and a segment descriptor at
    // odd 16-byte offsets, so the link sits alone in the next beat, while the first
    // ready chunk comes late and the walkers keep fetching at their chunk gates
    if (Cfg.sgl_en) begin
      $display("[%0d] SGL segments of one descriptor behind a late chunk", cycle);
      sgl_odd = 1'b1;
      media_first_delay = 3000;
      for (int k = 0; k < 8; k++) begin
        add(build_sgl(new_tag(), 1, 3000 + $urandom % 6000, 0, 1, 0, 200), 0);
      end
      wait_idle("SGL segments of one descriptor behind a late chunk");
      sgl_odd = 1'b0;
      media_first_delay = 0;
    end
    // One SGL walk of one 64-byte data block per segment beside three PRP walks, with
    // list data after 480 cycles. Every block of the SGL chunk needs its own list read,
    // and the PRP walks on the same channel must not wait for them.
    if (Cfg.sgl_en) begin
      lat_min = 480;
      lat_max = 480;
      ready_percent = 100;
      job_gap_percent = 0;
      for (int d = 0; d < 2; d++) begin
        real alone;
        real beside;
        Cmd sgl;
        string dir;
        dir = d ? "toward the host" : "toward the buffer";
        $display("[%0d] SGL walk of 64-byte blocks beside PRP walks, %s", cycle, dir);
        prp_latency(d, null, 24, alone);
        sgl = build_sgl(new_tag(), d, 8192, 0, 1, 0, 64, 64);
        prp_latency(d, sgl, 24, beside);
        $display("[%0d] mean PRP latency %0.1f cycles alone and %0.1f beside the SGL walk", cycle,
                 alone, beside);
        if (beside - alone >= 480.0)
          $fatal(
              1,
              "PRP walks waited %0.1f cycles more beside the SGL walk, a list read or more",
              beside - alone
          );
      end
      lat_min = 10;
      lat_max = 80;
      ready_percent = 70;
      job_gap_percent = 20;

      // Chunks that need as many entries as a walker can reserve, or more: 64-byte
      // blocks in one segment whose list starts 10h into a 128-byte block, the same
      // with 4160-byte chunks from an aligned list, a 4104-byte chunk of 66 entries on
      // every walker, and 1-byte blocks
      $display("[%0d] SGL chunks at and past the reservation limit", cycle);
      for (int d = 0; d < 2; d++) begin
        first_seg_off = 'h10;
        add(build_sgl(new_tag(), d, 32768, 0, 1024, 0, 64, 64), 0);
        first_seg_off = 0;
        if (Cfg.pi_en) add(build_sgl(new_tag(), d, 4 * 4160, 2, 1024, 0, 64, 64), 0);
        first_seg_off = -1;
      end
      if (Cfg.pi_en) begin
        for (int w = 0; w < NumWalkers; w++) begin
          block_sizes.push_back(4105);
          repeat (65) block_sizes.push_back(64);
          add(build_sgl(new_tag(), w % 2, 8208, 1, 1024, 0), 0);
          block_sizes.delete();
        end
      end
      begin
        int unsigned short_before;
        short_before = short_chunks;
        wait_idle("SGL chunks at the reservation limit");
        if (short_chunks != short_before)
          $fatal(
              1, "%0d chunks of 64-byte blocks opened short of entries", short_chunks - short_before
          );
        add(build_sgl(new_tag(), 0, 2000, 0, 1024, 0, 1, 1), 0);
        add(build_sgl(new_tag(), 1, 3000, 0, 1, 0, 1, 1), 0);
        wait_idle("SGL chunks of 1-byte blocks");
        if (short_chunks < short_before + 2)
          $fatal(1, "chunks of 1-byte blocks did not open short of entries");
      end
      $display(
          "[%0d] %0d chunks opened short of entries so far, %0d cycles of entry wait inside a chunk",
          cycle, short_chunks, entry_waits);

      // Link errors decoded long before the walker reaches them, while it waits at
      // its gate for a late ready chunk: every PRP error with the list at FC0h, so
      // the chain slot at FF8h comes in the first group, and every SGL error with one
      // descriptor per segment
      $display("[%0d] list errors behind a waiting gate", cycle);
      media_first_delay = 3000;
      for (int e = 1; e <= 5; e++) begin
        add(build_prp(new_tag(), 1, 130000, 0, 12'h100, 12'hfc0, e), 0);
        add(build_sgl(new_tag(), 1, 9000, 0, 1, e, 64), 0);
      end
      wait_idle("list errors behind a waiting gate");
      media_first_delay = 0;
    end
    if (row_same_cycle == 0) $fatal(1, "no list beat was written while its walker read a row");
    $display("[%0d] %0d cycles wrote and read the rows of one walker, at most %0d rows in use",
             cycle, row_same_cycle, rows_peak);

    // Drain and clear while walkers are inside their lists, with entries on their way
    // from the list rows to the walkers
    $display("[%0d] drain and clear in mid-walk", cycle);
    lat_min = 1;
    lat_max = 8;
    ready_percent = 90;
    for (int k = 0; k < 8; k++) begin
      if (Cfg.sgl_en && (k % 2 == 1)) begin
        add(build_sgl(new_tag(), k % 2, 20000, 0, 1 + $urandom % 4, 0, 40), 0);
      end else begin
        add(build_prp(new_tag(), k % 2, 200000, 0, 12'h000, 12'h000, 0), 0);
      end
    end
    repeat (300 + $urandom % 200) @(posedge clk);
    @(negedge clk);
    foreach (live[t]) live[t].drained = 1'b1;
    jobs.delete();
    pm_ctl.drain = 1'b1;
    while (fq.size() != 0 || r_cur != null) @(posedge clk);
    repeat ($urandom % 4) @(posedge clk);
    @(negedge clk);
    clr = 1'b1;
    tb_reset = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    pm_ctl.drain = 1'b0;
    clear_model();
    cancel_next = '0;
    cancel = '0;
    tb_reset = 1'b0;
    if (busy) $fatal(1, "busy after the clear in mid-walk");
    random_jobs(30, 10, 10);
    wait_idle("traffic after the clear in mid-walk");

    $display("[%0d] random traffic with cancels and list errors", cycle);
    lat_min = 5;
    lat_max = 500;
    ready_percent = 60;
    slverr_percent = 3;
    evt_stall_percent = 1;
    random_jobs(150, 15, 15);
    wait_idle("random traffic");
    evt_stall_percent = 0;

    // Stopped walkers whose error events cannot leave
    $display("[%0d] error events held while the end marks wait", cycle);
    lat_min = 10;
    lat_max = 80;
    ready_percent = 70;
    slverr_percent = 0;
    evt_hold = 1'b1;
    stopping_jobs();
    wait_stopped("held events");
    evt_hold = 1'b0;
    wait_idle("held events");

    // Drain and then clear while the stopped walkers still wait for their events
    $display("[%0d] drain and clear in mid-stop", cycle);
    evt_hold = 1'b1;
    stopping_jobs();
    wait_stopped("drain in mid-stop");
    @(negedge clk);
    foreach (live[t]) live[t].drained = 1'b1;
    pm_ctl.drain = 1'b1;
    repeat (200) @(posedge clk);
    if (fq.size() != 0 || r_cur != null) $fatal(1, "list reads open at the clear");
    foreach (live[t]) if (live[t].ended) $fatal(1, "tag %0d: end mark before its event", t);
    @(negedge clk);
    clr = 1'b1;
    tb_reset = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    pm_ctl.drain = 1'b0;
    clear_model();
    cancel_next = '0;
    cancel = '0;
    evt_hold = 1'b0;
    tb_reset = 1'b0;
    if (busy) $fatal(1, "busy after the clear");
    random_jobs(30, 10, 10);
    wait_idle("traffic after the clear");
    lat_min = 5;
    lat_max = 500;
    ready_percent = 60;

    // Reset in mid-traffic, then a job in the first cycle after reset
    $display("[%0d] reset in mid-traffic", cycle);
    random_jobs(40, 10, 10);
    repeat (2000) @(posedge clk);
    $display("[%0d] reset with %0d commands open", cycle, live.size());
    @(negedge clk);
    rst_n = 1'b0;
    tb_reset = 1'b1;
    cancel_next = '0;
    cancel = '0;
    repeat (3) @(negedge clk);
    clear_model();
    begin
      Cmd c;
      c = build_prp(new_tag(), 0, 8192, 0, 12'h040, 0, 0);
      live[int'(c.job.tag)] = c;
      c.walker = -1;
      job = c.job;
      job_valid = 1'b1;
      jobs.push_back(c);
      rst_n = 1'b1;
      tb_reset = 1'b0;
    end
    @(posedge clk);
    @(negedge clk);
    if (jobs.size() != 0) $fatal(1, "job not taken in the first cycle after reset");
    wait_idle("after reset");
    slverr_percent = 3;
    random_jobs(60, 10, 10);
    wait_idle("traffic after reset");

    $display("[%0d] %0d list reads, at most %0d outstanding per walker, %0d entries ahead", cycle,
             fetches, max_groups, max_ahead);
    $display("[%0d] %0d end marks passed a host-bound chunk of another walker", cycle, end_passed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
