// kh_cpl testbench

module tb_cpl;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int NumQ = Cfg.num_queues;
  localparam int NumCq = 8;
  localparam int NumSq = 12;
  localparam int MaxEntries = 512;
  localparam int Watchdog = 600000;
  localparam int StallLimit = 30000;
  localparam logic [PfnW-1:0] BasePfn = 52'h4000;

  // Window offsets
  localparam logic [11:0] RegStatus = 12'h000;
  localparam logic [11:0] RegEvent = 12'h004;
  localparam logic [11:0] RegEventPop = 12'h008;
  localparam logic [11:0] RegResume = 12'h00c;
  localparam logic [11:0] RegHaltBase = 12'h020;
  localparam logic [11:0] RegPendingBase = 12'h400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clr = 1'b0;
  logic busy;
  kh_pm_ctl_t pm_ctl;
  kh_qcfg_t cq_cfg;
  logic cq_cfg_valid;
  logic cq_cfg_ready;
  kh_cpl_req_t cpl_req;
  logic cpl_req_valid;
  logic cpl_req_ready;
  logic [NumQ-1:0] cq_room;
  logic [QidW-1:0] cq_rd_qid;
  logic [QptrW-1:0] cq_rd_head;
  logic [QptrW-1:0] cq_rd_tail;
  kh_ptr_wr_t cq_tail_wr;
  logic [QidW-1:0] sqhd_qid;
  logic [QptrW-1:0] sqhd;
  logic [StampW-1:0] tb_now;
  axi_wr_req_t axi_req;
  axi_wr_rsp_t axi_rsp;
  kh_tag_ret_t tag_ret;
  logic tag_ret_valid;
  logic tag_ret_ready;
  kh_tag_ret_t sq_ret;
  logic sq_ret_valid;
  logic sq_ret_ready;
  kh_cq_post_t cq_post;
  logic cq_post_valid;
  logic cq_post_ready;
  kh_irq_evt_t irq_evt;
  logic irq_evt_valid;
  logic irq_evt_ready;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic irq;

  kh_cpl #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clr_i          (clr),
      .busy_o         (busy),
      .pm_ctl_i       (pm_ctl),
      .cq_cfg_i       (cq_cfg),
      .cq_cfg_valid_i (cq_cfg_valid),
      .cq_cfg_ready_o (cq_cfg_ready),
      .cpl_req_i      (cpl_req),
      .cpl_req_valid_i(cpl_req_valid),
      .cpl_req_ready_o(cpl_req_ready),
      .cq_room_i      (cq_room),
      .cq_rd_qid_o    (cq_rd_qid),
      .cq_rd_head_i   (cq_rd_head),
      .cq_rd_tail_i   (cq_rd_tail),
      .cq_tail_wr_o   (cq_tail_wr),
      .sqhd_qid_o     (sqhd_qid),
      .sqhd_i         (sqhd),
      .tb_now_i       (tb_now),
      .axi_wr_req_o   (axi_req),
      .axi_wr_rsp_i   (axi_rsp),
      .tag_ret_o      (tag_ret),
      .tag_ret_valid_o(tag_ret_valid),
      .tag_ret_ready_i(tag_ret_ready),
      .sq_ret_o       (sq_ret),
      .sq_ret_valid_o (sq_ret_valid),
      .sq_ret_ready_i (sq_ret_ready),
      .cq_post_o      (cq_post),
      .cq_post_valid_o(cq_post_valid),
      .cq_post_ready_i(cq_post_ready),
      .irq_evt_o      (irq_evt),
      .irq_evt_valid_o(irq_evt_valid),
      .irq_evt_ready_i(irq_evt_ready),
      .rb_req_i       (rb_req),
      .rb_rsp_o       (rb_rsp),
      .irq_o          (irq)
  );

  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------

  typedef struct {
    int tag;
    int sqid;
    int cid;
    kh_status_t status;
    logic [31:0] dw0;
    int sqhd_low;
  } cpl_t;

  typedef struct {
    int cq;
    int first;
    int count;
    int beats;
    int beat;
    int stamp;
    int tags[$];
    int sqids[$];
    longint ready_at;
  } burst_t;

  // CQ configuration and pointer file
  int cq_size[NumQ];
  int cq_tail[NumQ];
  int resv_tail[NumQ];
  int resv_base[NumQ][$];
  int tail_log[NumQ][$];
  bit reserved[NumQ][MaxEntries];
  int ptr_lag;
  int cq_head[NumQ];
  bit cq_on[NumQ];
  int cq_vector[NumQ];
  bit cq_ien[NumQ];
  int sq_cq[NumSq];
  int sqhd_val[NumSq];

  // Host memory per CQ slot
  kh_cqe_t mem[NumQ][MaxEntries];
  bit written[NumQ][MaxEntries];
  bit released[NumQ][MaxEntries];
  int host_head[NumQ];
  bit host_phase[NumQ];
  int consumed[NumQ];
  int late_doorbell[NumQ];
  int write_pos[NumQ];
  bit write_phase[NumQ];

  // Completion expectations
  cpl_t pending[NumQ][$];
  int granted[NumQ];
  int posts_expected[$];
  int posts_count_expected[$];
  int posts_seen[$];
  int posts_count_seen[$];
  bit halted[NumQ];
  longint halt_at[NumQ];
  int evt_expect[$];
  int drop_expect[$];
  int drop_tag_ret[$];
  int drop_sq_ret[$];
  int drop_post[$];
  int drops_seen;

  // Bus
  burst_t aw_list[$];
  burst_t b_wait[NumQ][$];
  int exp_ret_tag[$];
  int exp_ret_sqid[$];
  int exp_sq_tag[$];
  int exp_sq_sqid[$];
  int exp_irq_vector[$];
  int exp_irq_count[$];
  int exp_irq_stamp[$];

  // Tags
  bit tag_busy[Cfg.num_tags];
  int tags_in_use;

  // Controls and statistics
  bit traffic_on;
  bit sending;
  int to_send;
  bit slverr_on;
  bit slverr_all;
  bit hold_host;
  bit drive_now;
  longint cycle;
  longint last_progress;
  int entries_written;
  int bursts_done;
  int merged_bursts;
  int max_burst;
  int err_count;
  int dropped;
  int irq_events;
  int tb_div;
  bit aw_hold;
  bit ret_hold;
  bit drain_seen;
  int overflow_seen;

  function automatic bit got_phase(kh_cqe_t e);
    return e.phase;
  endfunction

  function automatic kh_cqe_t expected_cqe(cpl_t c, bit phase, int sqhd_seen);
    kh_cqe_t e;
    e = '0;
    e.status = c.status;
    e.phase = phase;
    e.cid = 16'(c.cid);
    e.sqid = 16'(c.sqid);
    e.sqhd = 16'(sqhd_seen);
    e.dw0 = c.dw0;
    return e;
  endfunction

  // --------------------------------------------------------------------------
  // Pointer file model
  // --------------------------------------------------------------------------

  // Register the reads, as kh_regs does
  always @(posedge clk) begin
    cq_rd_head <= QptrW'(cq_head[cq_rd_qid]);
    cq_rd_tail <= QptrW'(cq_tail[cq_rd_qid]);
    sqhd <= QptrW'(sqhd_val[sqhd_qid]);
  end

  // Reservations are checked against the last reserved tail at once, and the
  // pointer file shows the new tail ptr_lag cycles later
  typedef struct {
    int cq;
    int ptr;
    longint due;
  } tail_upd_t;
  tail_upd_t tail_upd[$];

  always @(posedge clk) begin
    if (rst_n && cq_tail_wr.valid) begin
      int c;
      int n;
      int free;
      tail_upd_t u;
      c = int'(cq_tail_wr.qid);
      n = (int'(cq_tail_wr.ptr) - resv_tail[c] + cq_size[c]) % cq_size[c];
      if (n == 0) n = cq_size[c];
      free = (cq_head[c] - resv_tail[c] - 1 + cq_size[c]) % cq_size[c];
      if (!cq_on[c]) $fatal(1, "tb_cpl: tail write for CQ %0d that is not created", c);
      if (n > free) $fatal(1, "tb_cpl: CQ %0d reserves %0d with %0d free", c, n, free);
      if (n > Cfg.cpl_merge || n > pending[c].size() - granted[c]) begin
        $fatal(1, "tb_cpl: CQ %0d reserves %0d entries, %0d waiting", c, n,
               pending[c].size() - granted[c]);
      end
      if (resv_tail[c] + n > cq_size[c]) $fatal(1, "tb_cpl: CQ %0d burst wraps", c);
      if ((resv_tail[c] % 256) + n > 256) $fatal(1, "tb_cpl: CQ %0d burst crosses 4 KiB", c);
      if (halted[c] && cycle > halt_at[c] + 2) $fatal(1, "tb_cpl: halted CQ %0d granted", c);
      if (pm_ctl.drain && drain_seen) $fatal(1, "tb_cpl: grant during drain");

      // Mark the reserved slots until the host releases them
      for (int k = 0; k < n; k++) begin
        int slot;
        slot = (resv_tail[c] + k) % cq_size[c];
        if (reserved[c][slot])
          $fatal(1, "tb_cpl: CQ %0d slot %0d reserved twice before the host released it", c, slot);
        reserved[c][slot] = 1'b1;
      end
      resv_base[c].push_back(resv_tail[c]);
      tail_log[c].push_back(int'(cq_tail_wr.ptr));
      granted[c] += n;
      resv_tail[c] = int'(cq_tail_wr.ptr);
      posts_expected.push_back(c);
      posts_count_expected.push_back(n);
      u.cq  = c;
      u.ptr = int'(cq_tail_wr.ptr);
      u.due = cycle + ptr_lag;
      tail_upd.push_back(u);
    end

    // Show the tail in the pointer file when it is due
    while (tail_upd.size() != 0 && tail_upd[0].due <= cycle) begin
      cq_tail[tail_upd[0].cq] = tail_upd[0].ptr;
      void'(tail_upd.pop_front());
    end
    for (int c = 0; c < NumQ; c++) begin
      cq_room[c] <= cq_on[c] && ((cq_tail[c] + 1) % cq_size[c] != cq_head[c]);
    end
  end

  // --------------------------------------------------------------------------
  // Completion source
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    for (int s = 0; s < NumSq; s++) begin
      if ($urandom_range(15) == 0) sqhd_val[s]++;
    end
    if (cycle % tb_div == 0) tb_now <= tb_now + 1'b1;
    if (!cpl_req_valid && sending && to_send > 0 && $urandom_range(3) != 0) begin
      int tag;
      int s;
      tag = -1;
      for (int k = 0; k < 8; k++) begin
        int t;
        t = $urandom_range(Cfg.num_tags - 1);
        if (!tag_busy[t]) begin
          tag = t;
          break;
        end
      end
      s = $urandom_range(NumSq - 1);
      if (tag >= 0 && cq_on[sq_cq[s]]) begin
        cpl_req.tag = TagW'(tag);
        cpl_req.sqid = QidW'(s);
        cpl_req.cqid = QidW'(sq_cq[s]);
        cpl_req.cid = CidW'($urandom);
        cpl_req.status = kh_status_t'($urandom);
        cpl_req.dw0 = $urandom;
        cpl_req_valid = 1'b1;
        tag_busy[tag] = 1'b1;
        tags_in_use++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cpl_req_valid && cpl_req_ready) begin
      if (pm_ctl.drain) begin
        tag_busy[cpl_req.tag] = 1'b0;
        tags_in_use--;
        dropped++;
      end else if (!cq_on[int'(cpl_req.cqid)]) begin
        // No CQ: the tag and the SQ count come back and the CQ counts one
        // posting. These may pass the returns of bursts in flight.
        drop_tag_ret.push_back(1024 * int'(cpl_req.tag) + int'(cpl_req.sqid));
        drop_sq_ret.push_back(1024 * int'(cpl_req.tag) + int'(cpl_req.sqid));
        drop_post.push_back(int'(cpl_req.cqid));
        drop_expect.push_back(256 * int'(cpl_req.sqid) + int'(cpl_req.cqid));
      end else begin
        cpl_t c;
        c.tag = int'(cpl_req.tag);
        c.sqid = int'(cpl_req.sqid);
        c.cid = int'(cpl_req.cid);
        c.status = cpl_req.status;
        c.dw0 = cpl_req.dw0;
        c.sqhd_low = sqhd_val[c.sqid];
        pending[int'(cpl_req.cqid)].push_back(c);
      end
      to_send--;
      cpl_req_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Host memory: AW, W and B
  // --------------------------------------------------------------------------

  logic   aw_ready_r;
  logic   w_ready_r;
  logic   b_valid_r;
  axi_b_t b_r;

  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = aw_ready_r;
    axi_rsp.w_ready = w_ready_r;
    axi_rsp.b_valid = b_valid_r;
    axi_rsp.b = b_r;
  end

  always @(negedge clk) begin
    aw_ready_r <= traffic_on && !aw_hold && ($urandom_range(9) < 7);
    w_ready_r  <= traffic_on && (aw_list.size() != 0) && ($urandom_range(9) < 7);
  end

  always @(posedge clk) begin
    if (rst_n && axi_req.aw_valid && aw_ready_r) begin
      burst_t b;
      longint page;
      int off;
      page = longint'(axi_req.aw.addr[HaddrW-1:PageOffW]) - longint'(BasePfn);
      b.cq = int'(page / 8);
      off = int'(page % 8) * 256 + int'(axi_req.aw.addr[PageOffW-1:4]);
      b.first = off;
      b.beats = int'(axi_req.aw.len) + 1;
      b.beat = 0;
      b.count = 0;
      b.stamp = int'(tb_now);
      b.ready_at = 0;
      if (b.cq < 0 || b.cq >= NumCq || !cq_on[b.cq])
        $fatal(1, "tb_cpl: AW for unknown CQ %0d", b.cq);
      if (axi_req.aw.id != HostIdW'({1'b1, 7'(b.cq)}))
        $fatal(1, "tb_cpl: CQ %0d AWID %h", b.cq, axi_req.aw.id);
      if (axi_req.aw.addr[4:0] != 0 || axi_req.aw.size != 3'd5 || axi_req.aw.burst != AxiBurstIncr) begin
        $fatal(1, "tb_cpl: malformed AW %p", axi_req.aw);
      end
      if ((off % 256) + 2 * b.beats > 256) $fatal(1, "tb_cpl: AW crosses 4 KiB");
      if (resv_base[b.cq].size() == 0) $fatal(1, "tb_cpl: CQ %0d AW without a reservation", b.cq);
      if (off - (off % 2) != resv_base[b.cq][0] - (resv_base[b.cq][0] % 2))
        $fatal(1, "tb_cpl: CQ %0d AW at slot %0d, reserved at %0d", b.cq, off, resv_base[b.cq][0]);
      void'(resv_base[b.cq].pop_front());
      aw_list.push_back(b);
    end
  end

  // Take W beats and check every entry
  always @(posedge clk) begin
    if (rst_n && axi_req.w_valid && w_ready_r) begin
      int c;
      c = aw_list[0].cq;
      for (int half = 0; half < 2; half++) begin
        logic [15:0] st;
        st = axi_req.w.strb[16*half+:16];
        if (st != 16'h0000 && st != 16'hffff) $fatal(1, "tb_cpl: partial entry strobe %h", st);
        if (st == 16'hffff) begin
          int slot;
          kh_cqe_t got;
          kh_cqe_t want;
          cpl_t e;
          slot = aw_list[0].first - (aw_list[0].first % 2) + 2 * aw_list[0].beat + half;
          if (slot >= cq_size[c]) $fatal(1, "tb_cpl: CQ %0d write past the queue end", c);
          if (!released[c][slot])
            $fatal(1, "tb_cpl: CQ %0d slot %0d overwritten before the host released it", c, slot);
          if (slot != write_pos[c])
            $fatal(1, "tb_cpl: CQ %0d entry at slot %0d, expected %0d", c, slot, write_pos[c]);
          if (got_phase(axi_req.w.data[128*half+:128]) != write_phase[c])
            $fatal(1, "tb_cpl: CQ %0d slot %0d phase wrong", c, slot);
          write_pos[c] = (write_pos[c] + 1) % cq_size[c];
          if (write_pos[c] == 0) write_phase[c] = !write_phase[c];
          if (pending[c].size() == 0) $fatal(1, "tb_cpl: CQ %0d entry without a completion", c);
          e = pending[c].pop_front();
          granted[c]--;
          got = axi_req.w.data[128*half+:128];
          if (int'(got.sqhd) < e.sqhd_low || int'(got.sqhd) > sqhd_val[e.sqid]) begin
            $fatal(1, "tb_cpl: CQ %0d SQHD %0d outside %0d..%0d", c, got.sqhd, e.sqhd_low,
                   sqhd_val[e.sqid]);
          end
          want = expected_cqe(e, got.phase, int'(got.sqhd));
          if (got != want)
            $fatal(1, "tb_cpl: CQ %0d slot %0d entry %h, expected %h", c, slot, got, want);
          mem[c][slot] = got;
          written[c][slot] = 1'b1;
          released[c][slot] = 1'b0;
          aw_list[0].tags.push_back(e.tag);
          aw_list[0].sqids.push_back(e.sqid);
          aw_list[0].count++;
          entries_written++;
          last_progress = cycle;
        end
      end
      aw_list[0].beat++;
      if (axi_req.w.last != (aw_list[0].beat == aw_list[0].beats))
        $fatal(1, "tb_cpl: WLAST misplaced");
      if (axi_req.w.last) begin
        burst_t b;
        b = aw_list.pop_front();
        b.ready_at = cycle + $urandom_range(4, 80);
        if (b.count > max_burst) max_burst = b.count;
        if (b.count > 1) merged_bursts++;
        b_wait[b.cq].push_back(b);
      end
    end
  end

  // Answer B per AWID in order, IDs in any order
  always @(negedge clk) begin
    if (!traffic_on) begin
      b_valid_r <= 1'b0;
    end else if (!b_valid_r && $urandom_range(2) == 0) begin
      int cands[$];
      cands.delete();
      for (int c = 0; c < NumCq; c++) begin
        if (b_wait[c].size() != 0 && b_wait[c][0].ready_at <= cycle) cands.push_back(c);
      end
      if (cands.size() != 0) begin
        int c;
        bit fail;
        c = cands[$urandom_range(cands.size()-1)];
        b_r.id <= HostIdW'({1'b1, 7'(c)});
        fail = slverr_all || (slverr_on && $urandom_range(29) == 0);
        b_r.resp  <= fail ? AxiRespSlvErr : AxiRespOkay;
        b_valid_r <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && b_valid_r && axi_req.b_ready) begin
      int c;
      burst_t b;
      c = int'(b_r.id[6:0]);
      b = b_wait[c].pop_front();
      foreach (b.tags[i]) begin
        exp_ret_tag.push_back(b.tags[i]);
        exp_ret_sqid.push_back(b.sqids[i]);
        exp_sq_tag.push_back(b.tags[i]);
        exp_sq_sqid.push_back(b.sqids[i]);
      end
      if (b_r.resp != AxiRespOkay) begin
        halted[c]  = 1'b1;
        halt_at[c] = cycle;
        evt_expect.push_back(c);
        err_count++;
      end else if (cq_ien[c]) begin
        exp_irq_vector.push_back(cq_vector[c]);
        exp_irq_count.push_back(b.count);
        exp_irq_stamp.push_back(b.stamp);
      end
      bursts_done++;
      b_valid_r <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Host consumer: reads entries by phase, rings the head doorbell
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (traffic_on && !hold_host) begin
      for (int c = 0; c < NumCq; c++) begin
        if (cq_on[c] && written[c][host_head[c]] && $urandom_range(3) == 0) begin
          int h;
          h = host_head[c];
          if (mem[c][h].phase != host_phase[c]) begin
            $fatal(1, "tb_cpl: CQ %0d slot %0d phase %0d, host expects %0d", c, h, mem[c][h].phase,
                   host_phase[c]);
          end
          written[c][h] = 1'b0;
          host_head[c]  = (h + 1) % cq_size[c];
          if (host_head[c] == 0) host_phase[c] = !host_phase[c];
          consumed[c]++;
        end
        // Ring the doorbell now and then, late on some queues
        if (cq_head[c] != host_head[c] && $urandom_range(late_doorbell[c]) == 0) begin
          while (cq_head[c] != host_head[c]) begin
            released[c][cq_head[c]] = 1'b1;
            reserved[c][cq_head[c]] = 1'b0;
            cq_head[c] = (cq_head[c] + 1) % cq_size[c];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Returns, postings and interrupt events
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    tag_ret_ready <= !ret_hold && $urandom_range(9) < 6;
    sq_ret_ready  <= $urandom_range(9) < 6;
    cq_post_ready <= $urandom_range(9) < 5;
    irq_evt_ready <= $urandom_range(9) < 5;
  end

  // Take a return out of a drop list, if it is there
  function automatic bit take_drop(ref int list[$], input int value);
    foreach (list[i]) begin
      if (list[i] == value) begin
        list.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A return of a dropped completion is taken off its own list, and every
  // other return must be the oldest expected one
  always @(posedge clk) begin
    bit tag_of_drop;
    bit sq_of_drop;
    bit post_of_drop;
    tag_of_drop = rst_n && tag_ret_valid && tag_ret_ready &&
        take_drop(drop_tag_ret, 1024 * int'(tag_ret.tag) + int'(tag_ret.sqid));
    sq_of_drop = rst_n && sq_ret_valid && sq_ret_ready &&
        take_drop(drop_sq_ret, 1024 * int'(sq_ret.tag) + int'(sq_ret.sqid));
    post_of_drop = rst_n && cq_post_valid && cq_post_ready && cq_post.count == 1 &&
        take_drop(drop_post, int'(cq_post.cqid));
    if (tag_of_drop) begin
      tag_busy[tag_ret.tag] = 1'b0;
      tags_in_use--;
    end else if (rst_n && tag_ret_valid && tag_ret_ready) begin
      if (exp_ret_tag.size() == 0) $fatal(1, "tb_cpl: tag return not expected");
      if (int'(tag_ret.tag) != exp_ret_tag[0] || int'(tag_ret.sqid) != exp_ret_sqid[0]) begin
        $fatal(1, "tb_cpl: tag return %0d/%0d, expected %0d/%0d", tag_ret.tag, tag_ret.sqid,
               exp_ret_tag[0], exp_ret_sqid[0]);
      end
      void'(exp_ret_tag.pop_front());
      void'(exp_ret_sqid.pop_front());
      tag_busy[tag_ret.tag] = 1'b0;
      tags_in_use--;
    end
    if (!sq_of_drop && rst_n && sq_ret_valid && sq_ret_ready) begin
      if (exp_sq_tag.size() == 0) $fatal(1, "tb_cpl: SQ return not expected");
      if (int'(sq_ret.tag) != exp_sq_tag[0] || int'(sq_ret.sqid) != exp_sq_sqid[0]) begin
        $fatal(1, "tb_cpl: SQ return %0d/%0d, expected %0d/%0d", sq_ret.tag, sq_ret.sqid,
               exp_sq_tag[0], exp_sq_sqid[0]);
      end
      void'(exp_sq_tag.pop_front());
      void'(exp_sq_sqid.pop_front());
    end
    if (!post_of_drop && rst_n && cq_post_valid && cq_post_ready) begin
      posts_seen.push_back(int'(cq_post.cqid));
      posts_count_seen.push_back(int'(cq_post.count));
    end
    if (rst_n && irq_evt_valid && irq_evt_ready) begin
      if (exp_irq_vector.size() == 0) $fatal(1, "tb_cpl: interrupt event not expected");
      if (int'(irq_evt.vector) != exp_irq_vector[0] || int'(irq_evt.count) != exp_irq_count[0] ||
          int'(irq_evt.stamp) != exp_irq_stamp[0]) begin
        $fatal(1, "tb_cpl: interrupt event %0d/%0d/%0d, expected %0d/%0d/%0d", irq_evt.vector,
               irq_evt.count, irq_evt.stamp, exp_irq_vector[0], exp_irq_count[0], exp_irq_stamp[0]);
      end
      void'(exp_irq_vector.pop_front());
      void'(exp_irq_count.pop_front());
      void'(exp_irq_stamp.pop_front());
      irq_events++;
    end
  end

  // Match postings with tail writes half a cycle later, since both can show
  // in the same cycle
  always @(negedge clk) begin
    while (posts_seen.size() != 0) begin
      if (posts_expected.size() == 0) $fatal(1, "tb_cpl: CQ posting not expected");
      if (posts_seen[0] != posts_expected[0] || posts_count_seen[0] != posts_count_expected[0]) begin
        $fatal(1, "tb_cpl: CQ posting %0d/%0d, expected %0d/%0d", posts_seen[0],
               posts_count_seen[0], posts_expected[0], posts_count_expected[0]);
      end
      void'(posts_expected.pop_front());
      void'(posts_count_expected.pop_front());
      void'(posts_seen.pop_front());
      void'(posts_count_seen.pop_front());
    end
  end

  // The tail write of a grant made just before the drain shows one cycle late
  always @(posedge clk) begin
    drain_seen <= pm_ctl.drain;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_cpl: watchdog at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Firmware window and configuration
  // --------------------------------------------------------------------------

  task automatic rb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output logic err);
    if (!drive_now) @(negedge clk);
    drive_now = 1'b0;
    rb_req.valid = 1'b1;
    rb_req.write = write;
    rb_req.addr = addr;
    rb_req.wdata = wdata;
    rb_req.wstrb = 4'hf;
    @(posedge clk);
    while (!rb_rsp.ready) @(posedge clk);
    @(negedge clk);
    rb_req.valid = 1'b0;
    while (!rb_rsp.rvalid) @(negedge clk);
    rdata = rb_rsp.rdata;
    err   = rb_rsp.err;
  endtask

  task automatic rb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    rb_access(1'b1, addr, wdata, rdata, err);
    if (err) $fatal(1, "tb_cpl: window write %h refused", addr);
  endtask

  task automatic rb_read(input logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    rb_access(1'b0, addr, '0, rdata, err);
    if (err) $fatal(1, "tb_cpl: window read %h refused", addr);
  endtask

  task automatic create_cq(int c, int entries, int vector, bit ien, int late);
    cq_size[c]   = entries;
    cq_tail[c]   = 0;
    resv_tail[c] = 0;
    resv_base[c].delete();
    tail_log[c].delete();
    cq_head[c] = 0;
    cq_vector[c] = vector;
    cq_ien[c] = ien;
    cq_on[c] = 1'b1;
    host_head[c] = 0;
    host_phase[c] = 1'b1;
    write_pos[c] = 0;
    write_phase[c] = 1'b1;
    late_doorbell[c] = late;
    for (int s = 0; s < MaxEntries; s++) begin
      written[c][s]  = 1'b0;
      released[c][s] = 1'b1;
      reserved[c][s] = 1'b0;
    end
    if (!drive_now) @(negedge clk);
    drive_now = 1'b0;
    cq_cfg = '0;
    cq_cfg.create = 1'b1;
    cq_cfg.qid = QidW'(c);
    cq_cfg.base_pfn = BasePfn + PfnW'(8 * c);
    cq_cfg.qsize = QptrW'(entries - 1);
    cq_cfg.vector = VecW'(vector);
    cq_cfg.ien = ien;
    cq_cfg_valid = 1'b1;
    @(posedge clk);
    while (!cq_cfg_ready) @(posedge clk);
    @(negedge clk);
    cq_cfg_valid = 1'b0;
  endtask

  task automatic model_clear();
    aw_list.delete();
    posts_expected.delete();
    posts_count_expected.delete();
    posts_seen.delete();
    posts_count_seen.delete();
    evt_expect.delete();
    drop_expect.delete();
    drop_tag_ret.delete();
    drop_sq_ret.delete();
    drop_post.delete();
    exp_ret_tag.delete();
    exp_ret_sqid.delete();
    exp_sq_tag.delete();
    exp_sq_sqid.delete();
    exp_irq_vector.delete();
    exp_irq_count.delete();
    exp_irq_stamp.delete();
    for (int c = 0; c < NumQ; c++) begin
      pending[c].delete();
      b_wait[c].delete();
      granted[c] = 0;
      halted[c] = 1'b0;
      cq_on[c] = 1'b0;
      cq_size[c] = 2;
      cq_tail[c] = 0;
      resv_tail[c] = 0;
      resv_base[c].delete();
      tail_log[c].delete();
      cq_head[c] = 0;
      for (int s = 0; s < MaxEntries; s++) reserved[c][s] = 1'b0;
    end
    tail_upd.delete();
    for (int t = 0; t < Cfg.num_tags; t++) tag_busy[t] = 1'b0;
    tags_in_use = 0;
    cpl_req_valid = 1'b0;
    b_valid_r = 1'b0;
  endtask

  function automatic bit take_event(int c);
    foreach (evt_expect[i]) begin
      if (evt_expect[i] == c) begin
        evt_expect.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Serve halt events as firmware would, then resume the CQ
  task automatic serve_events();
    logic [31:0] d;
    int c;
    rb_read(RegStatus, d);
    if (d[1]) begin
      // Lost events: scan the halt registers and resume every halted CQ
      $display("tb_cpl: cycle %0d event queue overflow, scanning halt bits", cycle);
      overflow_seen++;
      rb_read(RegHaltBase, d);
      for (int q = 0; q < NumCq; q++) begin
        if (d[q] != halted[q]) $fatal(1, "tb_cpl: halt bit of CQ %0d is %0d", q, d[q]);
        if (d[q]) begin
          while (take_event(
              q
          )) begin
          end
          rb_write(RegResume, 32'(q));
          halted[q] = 1'b0;
        end
      end
      rb_write(RegStatus, 32'h2);
      forever begin
        rb_read(RegEvent, d);
        if (!d[31] && d != '0) $fatal(1, "tb_cpl: EVENT %h while the queue is empty", d);
        if (!d[31]) break;
        void'(take_event(int'(d[7:0])));
        rb_write(RegEventPop, 32'd0);
      end
      return;
    end
    if (!d[0]) return;
    rb_read(RegEvent, d);
    if (d[8]) begin
      int want;
      if (drop_expect.size() == 0) $fatal(1, "tb_cpl: drop event %h not expected", d);
      want = drop_expect.pop_front();
      if (d != {1'b1, 7'd0, 8'(want / 256), 7'd0, 1'b1, 8'(want % 256)})
        $fatal(
            1, "tb_cpl: EVENT %h, expected a drop of SQ %0d for CQ %0d", d, want / 256, want % 256
        );
      rb_write(RegEventPop, 32'd0);
      drops_seen++;
      return;
    end
    c = int'(d[7:0]);
    if (!d[31] || !take_event(c)) $fatal(1, "tb_cpl: event %h not expected", d);
    rb_write(RegEventPop, 32'd0);
    rb_read(RegHaltBase + 12'(4 * (c / 32)), d);
    if (d[c%32] != halted[c]) $fatal(1, "tb_cpl: CQ %0d halt bit %0d", c, d[c%32]);

    // A second failed burst of a CQ that was resumed meanwhile needs nothing
    if (!halted[c]) return;
    repeat ($urandom_range(10, 100)) @(negedge clk);
    rb_write(RegResume, 32'(c));
    halted[c] = 1'b0;
    $display("tb_cpl: cycle %0d CQ %0d resumed after a write error", cycle, c);
  endtask

  function automatic bit all_posted();
    if (to_send > 0 || cpl_req_valid) return 1'b0;
    for (int c = 0; c < NumCq; c++) begin
      if (pending[c].size() != 0 || b_wait[c].size() != 0) return 1'b0;
    end
    return exp_ret_tag.size() == 0 && exp_sq_tag.size() == 0 && exp_irq_vector.size() == 0 &&
        posts_expected.size() == 0 && aw_list.size() == 0 && drop_tag_ret.size() == 0 &&
        drop_sq_ret.size() == 0 && drop_post.size() == 0;
  endfunction

  task automatic run_until_posted(string what);
    last_progress = cycle;
    while (!all_posted()) begin
      if (irq) serve_events();
      else @(negedge clk);
      if (cycle - last_progress > StallLimit) $fatal(1, "tb_cpl: %s stalled", what);
    end
  endtask

  task automatic reset_all();
    @(negedge clk);
    traffic_on = 1'b0;
    sending = 1'b0;
    rst_n = 1'b0;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_now = 1'b1;
  endtask

  task automatic setup_queues(int seed_shift);
    for (int c = 0; c < NumCq; c++) begin
      int sizes[6] = '{2, 4, 16, 64, 300, 512};
      create_cq(c, sizes[(c+seed_shift)%6], 1 + c, (c % 4) != 3, (c % 3 == 0) ? 200 : 3);
    end
    for (int s = 0; s < NumSq; s++) sq_cq[s] = s % NumCq;
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  // Merging after a full CQ: one entry to the wrap, then eight and three
  // Model counterexample cpl_posted_tail_room: a CQ of 3 entries that the host
  // does not release. A is granted slot 0 and its AW is held. B and C retire
  // meanwhile, and D after A's write response. B takes slot 1, and C and D
  // wait for the host.
  task automatic merge_reserved_tail();
    logic [31:0] d;
    $display("tb_cpl: case cpl_merge_reserved_tail");
    create_cq(0, 3, 2, 1'b1, 0);
    for (int s = 0; s < NumSq; s++) sq_cq[s] = 0;
    hold_host = 1'b1;
    aw_hold = 1'b1;
    traffic_on = 1'b1;
    to_send = 1;
    sending = 1'b1;
    while (resv_tail[0] != 1) @(negedge clk);
    to_send = 2;
    while (to_send != 0 || cpl_req_valid) @(negedge clk);
    repeat (30) @(negedge clk);
    aw_hold = 1'b0;
    while (bursts_done == 0 || b_wait[0].size() != 0 || aw_list.size() != 0) @(negedge clk);
    to_send = 1;
    while (to_send != 0 || cpl_req_valid) @(negedge clk);
    repeat (50) @(negedge clk);
    if (resv_tail[0] != 2) $fatal(1, "tb_cpl: reserved tail %0d, expected 2", resv_tail[0]);
    rb_read(RegPendingBase, d);
    if (d != 32'd2) $fatal(1, "tb_cpl: %0d entries pending, expected 2 (C and D)", d);
    host_consume_all(0);
    hold_host = 1'b0;
    run_until_posted("reserved tail case");
  endtask

  // Read k written entries and ring the head doorbell behind them
  // Take the slot at the host head, checking its phase
  function automatic void host_take(int c);
    int h;
    h = host_head[c];
    if (mem[c][h].phase != host_phase[c]) $fatal(1, "tb_cpl: CQ %0d slot %0d phase wrong", c, h);
    written[c][h] = 1'b0;
    host_head[c]  = (h + 1) % cq_size[c];
    if (host_head[c] == 0) host_phase[c] = !host_phase[c];
    consumed[c]++;
  endfunction

  // Release every slot up to the host head to the pointer file
  function automatic void host_ring_head(int c);
    while (cq_head[c] != host_head[c]) begin
      released[c][cq_head[c]] = 1'b1;
      reserved[c][cq_head[c]] = 1'b0;
      cq_head[c] = (cq_head[c] + 1) % cq_size[c];
    end
  endfunction

  task automatic host_release(int c, int k);
    @(negedge clk);
    for (int i = 0; i < k; i++) begin
      if (!written[c][host_head[c]])
        $fatal(1, "tb_cpl: CQ %0d slot %0d not written", c, host_head[c]);
      host_take(c);
    end
    host_ring_head(c);
  endtask

  // Wait until every staged entry of CQ c that has room is written
  task automatic settle(int c, int cycles);
    repeat (cycles) @(negedge clk);
    while (to_send != 0 || cpl_req_valid || aw_list.size() != 0 || b_wait[c].size() != 0)
      @(negedge clk);
    repeat (cycles) @(negedge clk);
  endtask

  // Check the tail writes of CQ c since the last check
  task automatic expect_tails(int c, int want[$], string what);
    if (tail_log[c].size() != want.size())
      $fatal(1, "tb_cpl: %s: %0d tail writes, expected %0d", what, tail_log[c].size(), want.size());
    foreach (want[i]) begin
      if (tail_log[c][i] != want[i])
        $fatal(
            1, "tb_cpl: %s: tail write %0d to %0d, expected %0d", what, i, tail_log[c][i], want[i]
        );
    end
    tail_log[c].delete();
  endtask

  // Staged completions of one CQ whose room opens one entry at a time
  // CQ 1 of 16 entries with head 8 and reserved tail 15 holds five staged
  // completions. The first grant takes slot 15 up to the wrap, and the next
  // must start at slot 0. Then the host releases one entry at a time with
  // four entries staged, and last opens room across the wrap.
  task automatic room_by_one();
    logic [31:0] d;
    int none[$];
    $display("tb_cpl: case cpl_room_by_one, pointer lag %0d", ptr_lag);
    create_cq(1, 16, 3, 1'b1, 0);
    for (int s = 0; s < NumSq; s++) sq_cq[s] = 1;
    hold_host = 1'b1;
    traffic_on = 1'b1;
    sending = 1'b1;

    // Fill slots 0 to 14, then free 0 to 7
    to_send = 15;
    settle(1, 20);
    if (resv_tail[1] != 15) $fatal(1, "tb_cpl: reserved tail %0d, expected 15", resv_tail[1]);
    tail_log[1].delete();
    to_send = 5;
    settle(1, 30);
    rb_read(RegPendingBase + 12'(4 * 1), d);
    if (d != 32'd5) $fatal(1, "tb_cpl: %0d entries pending, expected 5", d);
    host_release(1, 8);
    settle(1, 30);
    expect_tails(1, '{0, 4}, "five staged, head 8, tail 15");

    // Slots 4 to 6 fill the CQ, and four more wait
    to_send = 7;
    settle(1, 30);
    if (resv_tail[1] != 7) $fatal(1, "tb_cpl: reserved tail %0d, expected 7", resv_tail[1]);
    tail_log[1].delete();
    rb_read(RegPendingBase + 12'(4 * 1), d);
    if (d != 32'd4) $fatal(1, "tb_cpl: %0d entries pending, expected 4", d);

    // Open the room one entry at a time
    for (int i = 0; i < 4; i++) begin
      int want[$];
      host_release(1, 1);
      settle(1, 30);
      want = '{8 + i};
      expect_tails(1, want, "room by one");
    end

    // Stage six on the full CQ, then release 15 entries so the head passes
    // the wrap, and the six go to slots 11 to 15 and 0
    to_send = 6;
    settle(1, 30);
    expect_tails(1, none, "full CQ");
    host_release(1, 15);
    if (cq_head[1] != 11) $fatal(1, "tb_cpl: head %0d, expected 11", cq_head[1]);
    settle(1, 30);
    expect_tails(1, '{0, 1}, "room across the wrap");
    host_consume_all(1);
    if (consumed[1] != 33)
      $fatal(1, "tb_cpl: host read %0d entries of CQ 1, expected 33", consumed[1]);
    hold_host = 1'b0;
    run_until_posted("room by one");
  endtask

  // Offer one completion in this cycle, taken at the next edge
  task automatic offer_now(int sqid, int cqid);
    int tag;
    tag = -1;
    while (tag < 0) begin
      int t;
      t = $urandom_range(Cfg.num_tags - 1);
      if (!tag_busy[t]) tag = t;
    end
    cpl_req.tag = TagW'(tag);
    cpl_req.sqid = QidW'(sqid);
    cpl_req.cqid = QidW'(cqid);
    cpl_req.cid = CidW'($urandom);
    cpl_req.status = kh_status_t'($urandom);
    cpl_req.dw0 = $urandom;
    cpl_req_valid = 1'b1;
    tag_busy[tag] = 1'b1;
    tags_in_use++;
    to_send++;
  endtask

  // The returns of a lone burst of CQ 3 are held after its B while the next
  // bursts of CQ 3 are walked and written, so a burst of the AWID starts after
  // the only one before it has been answered but not yet returned
  task automatic return_overlap();
    bit seen;
    $display("tb_cpl: case cpl_return_overlap");
    create_cq(3, 16, 4, 1'b1, 0);
    for (int s = 0; s < NumSq; s++) sq_cq[s] = 3;
    hold_host = 1'b1;
    traffic_on = 1'b1;
    sending = 1'b1;

    // Fill the CQ, stage eight, and let one through to the wrap
    to_send = 15;
    settle(3, 20);
    to_send = 8;
    settle(3, 30);
    host_release(3, 1);
    settle(3, 30);

    // Seven staged entries leave in one burst, whose returns are then held
    ret_hold = 1'b1;
    host_release(3, 14);
    while (b_wait[3].size() == 0 && !(dut.u_post.ret_active_q)) @(negedge clk);
    while (!dut.u_post.ret_active_q) @(negedge clk);
    host_consume_all(3);
    to_send = 8;
    seen = 1'b0;
    repeat (400) begin
      @(negedge clk);
      if (dut.u_post.ret_active_q && dut.u_post.wk_active_q &&
          dut.u_post.bt_cqid_q[dut.u_post.ret_burst_q] == dut.u_post.wk_q.cqid)
        seen = 1'b1;
    end
    if (!seen) $fatal(1, "tb_cpl: no walk of CQ 3 met a held return of CQ 3");
    ret_hold  = 1'b0;
    hold_host = 1'b0;
    run_until_posted("return overlap");
  endtask

  // An intake of the granted CQ fires while its grant is in G1, G2, G3 or G4
  // The intake in G4 waits a cycle. Every entry must still be written once,
  // in order, and the list head must follow.
  task automatic intake_in_grant();
    int hits[5];
    $display("tb_cpl: case cpl_intake_in_grant");
    create_cq(2, 256, 3, 1'b1, 0);
    for (int s = 0; s < NumSq; s++) sq_cq[s] = 2;
    hold_host = 1'b0;
    traffic_on = 1'b1;
    sending = 1'b0;
    for (int k = 0; k < 5; k++) hits[k] = 0;
    for (int round = 0; round < 40; round++) begin
      int k;
      bit offered;
      k = 1 + round % 4;

      // Stage a few entries so that a grant follows
      for (int i = 0; i < 1 + round % 3; i++) begin
        @(negedge clk);
        while (cpl_req_valid) @(negedge clk);
        offer_now(round % NumSq, 2);
      end
      @(negedge clk);
      while (cpl_req_valid) @(negedge clk);

      // Offer one more when the grant is in the stage before k
      offered = 1'b0;
      repeat (200) begin
        bit hit;
        case (k)
          1: hit = dut.grant && dut.arb_idx == 2;
          2: hit = dut.g1_valid_q && dut.g1_cqid_q == 2;
          3: hit = dut.g2_valid_q && dut.g2_cqid_q == 2;
          default: hit = dut.g3_valid_q && dut.g3_cqid_q == 2;
        endcase
        if (hit && !cpl_req_valid && cpl_req_ready) begin
          offer_now(round % NumSq, 2);
          offered = 1'b1;
          break;
        end
        @(negedge clk);
      end
      if (!offered) $fatal(1, "tb_cpl: no grant of CQ 2 for stage %0d", k);
      @(negedge clk);
      case (k)
        1: if (dut.i1_fire && dut.g1_valid_q && dut.g1_cqid_q == 2) hits[1]++;
        2: if (dut.i1_fire && dut.g2_valid_q && dut.g2_cqid_q == 2) hits[2]++;
        3: if (dut.i1_fire && dut.g3_valid_q && dut.g3_cqid_q == 2) hits[3]++;
        default:
        if (dut.i1_valid_q && !dut.i1_fire && dut.g4_valid_q && dut.g4_cqid_q == 2) hits[4]++;
      endcase
      settle(2, 20);
    end
    for (int k = 1; k < 5; k++) begin
      if (hits[k] == 0) $fatal(1, "tb_cpl: no intake met its own grant in G%0d", k);
    end
    $display("tb_cpl: intakes in G1 to G4 of their own grant: %0d %0d %0d %0d", hits[1], hits[2],
             hits[3], hits[4]);
    run_until_posted("intake in grant");
  endtask

  task automatic directed_merge();
    logic [31:0] d;
    int exp[$];
    $display("tb_cpl: directed merge across the wrap");
    create_cq(0, 16, 5, 1'b1, 0);
    for (int s = 0; s < NumSq; s++) sq_cq[s] = 0;
    hold_host = 1'b1;
    traffic_on = 1'b1;
    to_send = 15;
    sending = 1'b1;
    while (host_head[0] != 0 || !written[0][14] || b_wait[0].size() != 0) @(negedge clk);
    to_send = 12;
    while (to_send != 0 || cpl_req_valid) @(negedge clk);
    repeat (20) @(negedge clk);
    rb_read(RegPendingBase, d);
    if (d != 32'd12) $fatal(1, "tb_cpl: %0d entries pending, expected 12", d);
    exp = '{0, 8, 11};
    host_consume_all(0);
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      while (!(cq_tail_wr.valid && cq_tail_wr.qid == 0)) @(posedge clk);
      if (int'(cq_tail_wr.ptr) != exp[i]) begin
        $fatal(1, "tb_cpl: burst %0d moved the tail to %0d, expected %0d", i, cq_tail_wr.ptr,
               exp[i]);
      end
    end
    hold_host = 1'b0;
    run_until_posted("directed merge");
  endtask

  // Fail one burst on each of CQs 0 to 5 while firmware waits
  // The event queue keeps the four oldest halts and sets OVF for the rest.
  task automatic event_overflow();
    logic [31:0] d;
    int failed = 6;
    $display("tb_cpl: event queue overflow with %0d failed bursts", failed);
    hold_host = 1'b0;
    traffic_on = 1'b1;
    sending = 1'b1;
    slverr_all = 1'b1;
    for (int c = 0; c < failed; c++) begin
      create_cq(c, 16, 1 + c, 1'b0, 0);
      for (int s = 0; s < NumSq; s++) sq_cq[s] = c;
      to_send = 1;
      while (!all_posted()) @(negedge clk);
      if (!halted[c]) $fatal(1, "tb_cpl: CQ %0d burst not answered with SLVERR", c);
    end
    slverr_all = 1'b0;
    repeat (10) @(negedge clk);

    // Check the window before any event is taken
    if (!irq) $fatal(1, "tb_cpl: irq low with %0d halt events queued", failed);
    rb_read(RegStatus, d);
    if (d != 32'h3)
      $fatal(1, "tb_cpl: STATUS %h after %0d events, expected EVT and OVF", d, failed);
    rb_read(RegHaltBase, d);
    if (d != 32'h3f) $fatal(1, "tb_cpl: HALT0 %h, expected 3f", d);

    // Pop the four oldest events in order
    for (int i = 0; i < 4; i++) begin
      rb_read(RegEvent, d);
      if (d != {1'b1, 23'd0, 8'(evt_expect[0])}) begin
        $fatal(1, "tb_cpl: EVENT %h, expected CQ %0d", d, evt_expect[0]);
      end
      void'(evt_expect.pop_front());
      rb_write(RegEventPop, 32'd0);
    end
    rb_read(RegEvent, d);
    if (d != 32'd0) $fatal(1, "tb_cpl: EVENT %h after the four kept events", d);
    rb_read(RegStatus, d);
    if (d != 32'h2) $fatal(1, "tb_cpl: STATUS %h with only OVF left", d);
    @(negedge clk);
    if (!irq) $fatal(1, "tb_cpl: irq low while OVF is set");

    // Clear OVF, drop the lost events and resume every CQ
    rb_write(RegStatus, 32'h2);
    rb_read(RegStatus, d);
    if (d != 32'h0) $fatal(1, "tb_cpl: STATUS %h after clearing OVF", d);
    @(negedge clk);
    if (irq) $fatal(1, "tb_cpl: irq high with no event and no overflow");
    evt_expect.delete();
    for (int c = 0; c < failed; c++) begin
      rb_write(RegResume, 32'(c));
      halted[c] = 1'b0;
    end
    rb_read(RegHaltBase, d);
    if (d != 32'h0) $fatal(1, "tb_cpl: HALT0 %h after resume", d);
    overflow_seen++;
  endtask

  // Send one completion from the test, bypassing the random source
  task automatic send_one(int sqid, int cqid, output int tag);
    tag = -1;
    while (tag < 0) begin
      int t;
      t = $urandom_range(Cfg.num_tags - 1);
      if (!tag_busy[t]) tag = t;
    end
    @(negedge clk);
    while (cpl_req_valid) @(negedge clk);
    cpl_req.tag = TagW'(tag);
    cpl_req.sqid = QidW'(sqid);
    cpl_req.cqid = QidW'(cqid);
    cpl_req.cid = CidW'($urandom);
    cpl_req.status = kh_status_t'($urandom);
    cpl_req.dw0 = $urandom;
    cpl_req_valid = 1'b1;
    tag_busy[tag] = 1'b1;
    tags_in_use++;
    while (cpl_req_valid) @(negedge clk);
  endtask

  // Read the oldest event and check that it reports the oldest expected drop
  task automatic check_drop_event();
    logic [31:0] d;
    int want;
    want = drop_expect.pop_front();
    rb_read(RegEvent, d);
    if (d != {1'b1, 7'd0, 8'(want / 256), 7'd0, 1'b1, 8'(want % 256)})
      $fatal(
          1, "tb_cpl: EVENT %h, expected a drop of SQ %0d for CQ %0d", d, want / 256, want % 256
      );
    rb_write(RegEventPop, 32'd0);
    drops_seen++;
  endtask

  // Completions for CQs that were never created
  // Each is dropped with its tag and SQ count returned, one posting reported
  // for the fetch credit and a window event. Created CQs keep working.
  task automatic missing_cq();
    logic [31:0] d;
    int tag;
    $display("tb_cpl: completions for CQs that do not exist");
    create_cq(0, 16, 3, 1'b1, 0);
    for (int s = 0; s < NumSq; s++) sq_cq[s] = 0;
    traffic_on = 1'b1;
    hold_host  = 1'b0;
    for (int i = 0; i < 4; i++) begin
      int cq;
      longint start;
      cq = (i == 3) ? 250 : ((i % 2 == 0) ? 100 : NumQ - 1);
      send_one(i + 1, cq, tag);
      start = cycle;
      while (tag_busy[tag] || !irq) begin
        @(negedge clk);
        if (cycle - start > 200) $fatal(1, "tb_cpl: dropped tag %0d not returned", tag);
      end
      if (cq < NumQ) begin
        rb_read(RegPendingBase + 12'(4 * cq), d);
        if (d != 0) $fatal(1, "tb_cpl: PENDING(%0d) %0d after a drop", cq, d);
      end
      check_drop_event();
      @(negedge clk);
      if (irq) $fatal(1, "tb_cpl: irq high after the drop event was taken");
    end

    // Six drops while firmware waits: four events kept, OVF for the rest
    for (int i = 0; i < 6; i++) send_one(i, 7, tag);
    repeat (20) @(negedge clk);
    rb_read(RegStatus, d);
    if (d != 32'h3) $fatal(1, "tb_cpl: STATUS %h after six drops, expected EVT and OVF", d);
    for (int i = 0; i < 4; i++) check_drop_event();
    drop_expect.delete();
    rb_write(RegStatus, 32'h2);
    rb_read(RegStatus, d);
    if (d != 32'h0) $fatal(1, "tb_cpl: STATUS %h after the drop events", d);
    if (tags_in_use != 0) $fatal(1, "tb_cpl: %0d tags held after the drops", tags_in_use);

    // Mix drops with traffic to the created CQ
    to_send = 40;
    sending = 1'b1;
    while (to_send > 30) @(negedge clk);
    sending = 1'b0;
    send_one(3, 9, tag);
    sending = 1'b1;
    run_until_posted("traffic around a drop");
    repeat (20) @(negedge clk);
    if (irq) serve_events();
    sending = 1'b0;
    if (drop_expect.size() != 0 || drop_tag_ret.size() != 0 || drop_sq_ret.size() != 0 ||
        drop_post.size() != 0) begin
      $fatal(1, "tb_cpl: a drop was not fully reported");
    end
    if (drops_seen != 9) $fatal(1, "tb_cpl: %0d drop events read, expected 9", drops_seen);
  endtask

  // Read every written entry and ring the head doorbell once
  task automatic host_consume_all(int c);
    @(negedge clk);
    while (written[c][host_head[c]]) host_take(c);
    host_ring_head(c);
  endtask

  task automatic random_traffic(int count, int seed_shift);
    $display("tb_cpl: random traffic, %0d completions", count);
    setup_queues(seed_shift);
    traffic_on = 1'b1;
    hold_host = 1'b0;
    to_send = count;
    sending = 1'b1;
    run_until_posted("random traffic");
  endtask

  int   tb_seed;
  logic unmapped_err;

  initial begin
    logic [31:0] d;
    // Pick the random stream, fixed unless +tb_seed is given
    tb_seed = 23;
    void'($value$plusargs("tb_seed=%d", tb_seed));
    $display("tb_cpl: random seed %0d", tb_seed);
    void'($urandom(tb_seed));
    pm_ctl = '0;
    cq_cfg = '0;
    cq_cfg_valid = 1'b0;
    cpl_req = '0;
    cpl_req_valid = 1'b0;
    rb_req = '0;
    tb_now = '0;
    tb_div = 7;
    ptr_lag = 0;
    cycle = 0;
    drive_now = 1'b0;
    traffic_on = 1'b0;
    sending = 1'b0;
    to_send = 0;
    hold_host = 1'b0;
    slverr_on = 1'b0;
    slverr_all = 1'b0;
    for (int s = 0; s < NumSq; s++) sqhd_val[s] = 100 * s;
    model_clear();

    // Start with an edge on the reset so no flop waits for the clock
    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_now = 1'b1;

    // Window access in the first cycle after reset
    rb_read(RegStatus, d);
    if (d != 0) $fatal(1, "tb_cpl: STATUS reset value %h", d);
    rb_access(1'b0, 12'hff0, '0, d, unmapped_err);
    if (!unmapped_err) $fatal(1, "tb_cpl: unmapped window address answered without error");

    void'($value$plusargs("ptr_lag=%d", ptr_lag));
    if ($test$plusargs("return_overlap")) begin
      return_overlap();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("intake_in_grant")) begin
      intake_in_grant();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("room_by_one")) begin
      room_by_one();
      $display("TEST PASSED");
      $finish;
    end
    merge_reserved_tail();
    if ($test$plusargs("case_only")) begin
      $display("TEST PASSED");
      $finish;
    end
    directed_merge();
    event_overflow();
    missing_cq();

    // Random traffic with write errors and late head doorbells
    slverr_on = 1'b1;
    random_traffic(3000, 0);
    $display("tb_cpl: %0d entries in %0d bursts (%0d merged, longest %0d), %0d errors",
             entries_written, bursts_done, merged_bursts, max_burst, err_count);

    // Reset in mid-traffic, then traffic again with the configuration in the
    // first cycle after reset
    to_send = 100000;
    repeat ($urandom_range(300, 1500)) @(negedge clk);
    $display("tb_cpl: reset in mid-traffic at cycle %0d", cycle);
    reset_all();
    random_traffic(3000, 2);

    // Drain in mid-traffic: completions are taken and dropped, bursts finish
    to_send = 100000;
    repeat ($urandom_range(300, 900)) @(negedge clk);
    $display("tb_cpl: drain at cycle %0d", cycle);
    pm_ctl.drain = 1'b1;
    pm_ctl.stop_fetch = 1'b1;
    begin
      longint start;
      start = cycle;
      while (busy || aw_list.size() != 0) begin
        if (irq) serve_events();
        else @(negedge clk);
        if (cycle - start > 5000) $fatal(1, "tb_cpl: busy stays high in drain");
      end
    end
    if (dropped == 0) $fatal(1, "tb_cpl: no completion dropped in the drain");
    sending = 1'b0;
    traffic_on = 1'b0;
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    pm_ctl = '0;
    model_clear();
    repeat (3) @(negedge clk);
    if (busy) $fatal(1, "tb_cpl: busy after clear");

    // Traffic after the clear
    slverr_on = 1'b0;
    random_traffic(2000, 4);
    repeat (20) @(negedge clk);
    if (busy) $fatal(1, "tb_cpl: busy while idle");

    $display(
        "tb_cpl: %0d entries in %0d bursts (%0d merged, longest %0d), %0d errors, %0d interrupt events, %0d dropped, %0d overflows",
        entries_written, bursts_done, merged_bursts, max_burst, err_count, irq_events, dropped,
        overflow_seen);
    if (err_count == 0 || merged_bursts == 0 || max_burst != Cfg.cpl_merge) begin
      $fatal(1, "tb_cpl: traffic did not reach errors or full merges");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
