// kh_sqarb testbench

module tb_sqarb;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int NumQ = Cfg.num_queues;
  localparam int NumSq = 12;
  localparam int MaxEntries = 256;
  localparam int Watchdog = 400000;
  localparam int StallLimit = 20000;
  localparam logic [PfnW-1:0] BasePfn = 52'h100;

  // Window offsets
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegArb = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegEvent = 12'h00c;
  localparam logic [11:0] RegEventPop = 12'h010;
  localparam logic [11:0] RegResume = 12'h014;
  localparam logic [11:0] RegHaltBase = 12'h020;
  localparam logic [11:0] RegInflightBase = 12'h400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clr = 1'b0;
  logic busy;
  logic ready_wake;
  kh_pm_ctl_t pm_ctl;
  logic fetch_en;
  kh_qcfg_t sq_cfg;
  logic sq_cfg_valid;
  logic sq_cfg_ready;
  logic [NumQ-1:0] sq_nonempty;
  logic [QidW-1:0] sq_rd_qid;
  logic [QptrW-1:0] sq_rd_tail;
  logic [QptrW-1:0] sq_rd_head;
  kh_ptr_wr_t sq_head_wr;
  logic [QidW-1:0] cq_free_qid;
  logic [QptrW-1:0] cq_free;
  kh_ptr_wr_t cq_head_wr;
  logic cq_wait;
  axi_rd_req_t axi_req;
  axi_rd_rsp_t axi_rsp;
  kh_sqe_t [NumSqeKinds-1:0] sqe;
  logic [NumSqeKinds-1:0] sqe_valid;
  logic [NumSqeKinds-1:0] sqe_ready;
  kh_cq_post_t cq_post;
  logic cq_post_valid;
  logic cq_post_ready;
  kh_tag_ret_t sq_ret;
  logic sq_ret_valid;
  logic sq_ret_ready;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic irq;

  kh_sqarb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clr_i          (clr),
      .busy_o         (busy),
      .ready_wake_o   (ready_wake),
      .pm_ctl_i       (pm_ctl),
      .fetch_en_i     (fetch_en),
      .sq_cfg_i       (sq_cfg),
      .sq_cfg_valid_i (sq_cfg_valid),
      .sq_cfg_ready_o (sq_cfg_ready),
      .sq_nonempty_i  (sq_nonempty),
      .sq_rd_qid_o    (sq_rd_qid),
      .sq_rd_tail_i   (sq_rd_tail),
      .sq_rd_head_i   (sq_rd_head),
      .sq_head_wr_o   (sq_head_wr),
      .cq_free_qid_o  (cq_free_qid),
      .cq_free_i      (cq_free),
      .cq_head_wr_i   (cq_head_wr),
      .cq_wait_o      (cq_wait),
      .axi_rd_req_o   (axi_req),
      .axi_rd_rsp_i   (axi_rsp),
      .sqe_o          (sqe),
      .sqe_valid_o    (sqe_valid),
      .sqe_ready_i    (sqe_ready),
      .cq_post_i      (cq_post),
      .cq_post_valid_i(cq_post_valid),
      .cq_post_ready_o(cq_post_ready),
      .sq_ret_i       (sq_ret),
      .sq_ret_valid_i (sq_ret_valid),
      .sq_ret_ready_o (sq_ret_ready),
      .rb_req_i       (rb_req),
      .rb_rsp_o       (rb_rsp),
      .irq_o          (irq)
  );

  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------

  typedef struct {
    int pos;
    int seq;
  } entry_t;

  typedef struct {
    int q;
    int idx;
    int count;
    int slot;
    int beat;
    bit err;
    int err_beat;
    longint ready_at;
    bit stale;
    int cq;
  } fetch_t;

  // Pointer file and host view
  int sq_size[NumQ];
  int sq_tail[NumQ];
  int sq_head[NumQ];
  bit sq_on[NumQ];
  int sq_cq[NumQ];
  int sq_prio[NumQ];
  int seq_mem[NumQ][MaxEntries];
  int next_seq[NumQ];
  int to_submit[NumQ];
  entry_t expect_q[NumQ][$];

  // CQ credit
  int cq_cap[NumQ];
  int cq_used[NumQ];
  int cq_out[NumQ];
  bit cq_hold[NumQ];
  int drop_posts[NumQ];
  int sleep_age[NumQ];
  bit head_now;
  int head_now_cq;
  int force_cq = -1;
  int force_count;
  bit hw_valid[2];
  int hw_cq[2];

  // Fetches and counts
  fetch_t fetches[$];
  bit fetch_out[NumQ];
  int head_due[NumQ];
  bit head_pending[NumQ];
  int inflight[NumQ];
  bit halted[NumQ];
  bit fail_next[NumQ];
  int evt_expect[$];
  int exp_sizes[NumQ][$];
  int burst_limit;

  // Queue creates over fetches in flight
  int ended_entries[NumQ];
  longint end_edge[NumQ];
  fetch_t end_fetch[NumQ];
  bit stale_ar_next[NumQ];
  bit ar_block;
  int stale_count;
  int create_stage;
  int create_head[NumQ];
  longint create_offset;

  // Completion side of the testbench
  int post_list[$];
  int ret_list[$];
  bit hold_ret;
  bit traffic_on;
  bit sink_on;
  bit [NumSqeKinds-1:0] sink_stop;
  bit slverr_on;
  int admin_latency;
  int slow_sq = -1;
  int range_sq = -1;
  int range_next;
  int ar_of_sq[NumQ];
  longint cycle;
  longint last_progress;
  int delivered;
  int ar_count;
  int err_count;
  int first_ar_q;
  bit admin_seen;
  int io_before_admin;
  bit drive_now;
  int overflow_seen;
  bit debug = 0;
  bit nonempty_lag = 1'b0;

  // Fetch whose last beat waits for a release, and the grant stage it meets
  int direct_sq = -1;
  bit direct_release;
  int fail_stage = -1;
  bit partner_short;

  function automatic logic [SqeW-1:0] entry_data(int q, int pos, int seq);
    logic [SqeW-1:0] d;
    for (int w = 0; w < 16; w++) begin
      d[32*w+:32] = {8'(q), 8'(pos), 16'(seq)} ^ (32'(w) * 32'h01010101);
    end
    return d;
  endfunction

  function automatic int space(int q);
    return sq_size[q] - 1 - ((sq_tail[q] - sq_head[q] + sq_size[q]) % sq_size[q]);
  endfunction

  // --------------------------------------------------------------------------
  // Pointer file model
  // --------------------------------------------------------------------------

  // Model the pointer file of kh_regs
  // A head write in cycle t reaches sq_nonempty and every read presented in
  // t + 2 or later, and a CQ tail reservation, made here at its posting,
  // reaches the free count of a CQ named two cycles later or more. cq_free comes two
  // cycles after its CQ is named. The reads are sampled at the falling edge,
  // so that no update of the same rising edge races them.
  logic [QptrW-1:0] sq_rd_tail_now;
  logic [QptrW-1:0] sq_rd_head_now;
  logic [QptrW-1:0] cq_free_now;
  logic [QptrW-1:0] cq_free_pipe;
  int cq_used_last[NumQ];
  int head_delay;
  bit hd_valid[3];
  int hd_qid[3];
  int hd_ptr[3];

  always @(negedge clk) begin
    sq_rd_tail_now = QptrW'(sq_tail[sq_rd_qid]);
    sq_rd_head_now = QptrW'(sq_head[sq_rd_qid]);
    cq_free_now = QptrW'(cq_cap[cq_free_qid] - cq_used_last[cq_free_qid]);
    cq_used_last = cq_used;
  end

  always @(posedge clk) begin
    sq_rd_tail <= sq_rd_tail_now;
    sq_rd_head <= sq_rd_head_now;
    cq_free_pipe <= cq_free_now;
    cq_free <= cq_free_pipe;
  end

  // With +nonempty_lag the pointer file takes one cycle more than the
  // contract allows, to show the margin of the fetch-in-flight bit
  always @(posedge clk) begin
    head_delay = nonempty_lag ? 2 : 1;

    // Model the create of an SQ as the pointer file sees it
    // Head writes of that SQ that have not landed are dropped, as kh_regs
    // kills them in its stages 0 and 1, and a write that already landed is
    // zeroed by the create all the same.
    if (rst_n && !clr && sq_cfg_valid && sq_cfg_ready) begin
      config_taken(int'(sq_cfg.qid), sq_cfg.create);
    end
    if (hd_valid[head_delay-1]) begin
      sq_head[hd_qid[head_delay-1]] = hd_ptr[head_delay-1];
    end
    for (int i = 2; i > 0; i--) begin
      hd_valid[i] = hd_valid[i-1];
      hd_qid[i]   = hd_qid[i-1];
      hd_ptr[i]   = hd_ptr[i-1];
    end
    hd_valid[0] = 1'b0;
    if (sq_head_wr.valid && rst_n) begin
      int q;
      q = int'(sq_head_wr.qid);
      if (!head_pending[q])
        $fatal(1, "tb_sqarb: head write for SQ %0d without a finished fetch", q);
      if (int'(sq_head_wr.ptr) != head_due[q]) begin
        $fatal(1, "tb_sqarb: SQ %0d head %0d, expected %0d", q, sq_head_wr.ptr, head_due[q]);
      end
      hd_valid[0] = !(sq_cfg_valid && sq_cfg_ready && sq_cfg.create && int'(sq_cfg.qid) == q);
      hd_qid[0] = q;
      hd_ptr[0] = int'(sq_head_wr.ptr);
      head_pending[q] = 1'b0;
      fetch_out[q] = 1'b0;
    end
    for (int q = 0; q < NumQ; q++) begin
      sq_nonempty[q] <= sq_on[q] && (sq_tail[q] != sq_head[q]);
    end
  end

  // --------------------------------------------------------------------------
  // Host memory
  // --------------------------------------------------------------------------

  logic ar_ready_r;
  logic r_valid_r;
  axi_r_t r_r;
  int r_index;

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready_r;
    axi_rsp.r_valid = r_valid_r;
    axi_rsp.r = r_r;
  end

  // Check and record each AR
  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && ar_ready_r) begin
      fetch_t f;
      int q;
      int off;
      longint page;
      page = longint'(axi_req.ar.addr[HaddrW-1:PageOffW]) - longint'(BasePfn);
      q = int'(page / 8);
      off = int'(page % 8) * 64 + int'(axi_req.ar.addr[PageOffW-1:6]);
      f.q = q;
      f.idx = off;
      f.count = (int'(axi_req.ar.len) + 1) / 2;
      f.slot = int'(axi_req.ar.id[3:0]);
      f.beat = 0;
      f.err = fail_next[q] || (slverr_on && ($urandom_range(24) == 0));
      fail_next[q] = 1'b0;
      f.err_beat = (q == direct_sq) ? 2 * f.count - 1 : $urandom_range(2 * f.count - 1);
      f.ready_at = cycle +
          ((q == 0) ? admin_latency : (q == slow_sq) ? 300 : $urandom_range(2, 60));
      f.stale = stale_ar_next[q];
      f.cq = sq_cq[q];
      stale_ar_next[q] = 1'b0;
      if (first_ar_q < 0) first_ar_q = q;
      if (q < 0 || q >= NumSq || !sq_on[q]) $fatal(1, "tb_sqarb: AR for unknown SQ %0d", q);
      if (axi_req.ar.addr[5:0] != 0 || axi_req.ar.size != 3'd5 ||
          axi_req.ar.burst != AxiBurstIncr || axi_req.ar.len[0] != 1'b1) begin
        $fatal(1, "tb_sqarb: malformed AR %p", axi_req.ar);
      end
      if (fetch_out[q]) $fatal(1, "tb_sqarb: second fetch for SQ %0d while one is in flight", q);
      if (halted[q]) $fatal(1, "tb_sqarb: fetch for halted SQ %0d", q);
      if (f.stale) begin
        // Issued before its SQ was created again, from the old pointers
        $display("tb_sqarb: cycle %0d SQ %0d AR of %0d entries issued before its create", cycle,
                 q, f.count);
      end else if (off != sq_head[q]) begin
        $fatal(1, "tb_sqarb: SQ %0d fetch at %0d, head %0d", q, off, sq_head[q]);
      end
      if (q == range_sq) begin
        if (off != range_next) begin
          $fatal(1, "tb_sqarb: SQ %0d fetch at %0d, expected %0d, entries fetched twice or skipped",
                 q, off, range_next);
        end
        range_next = (off + f.count) % sq_size[q];
      end
      if (f.count > Cfg.fetch_max || f.count > burst_limit) begin
        $fatal(1, "tb_sqarb: SQ %0d fetch of %0d too long", q, f.count);
      end
      if (off + f.count > sq_size[q]) $fatal(1, "tb_sqarb: SQ %0d fetch wraps", q);
      if ((off % 64) + f.count > 64) $fatal(1, "tb_sqarb: SQ %0d fetch crosses 4 KiB", q);
      if (!f.stale && f.count > (sq_tail[q] - sq_head[q] + sq_size[q]) % sq_size[q]) begin
        $fatal(1, "tb_sqarb: SQ %0d fetch beyond its tail", q);
      end
      if ((f.slot == Cfg.fetch_slots - 1) != (q == 0)) $fatal(1, "tb_sqarb: admin slot misuse");
      foreach (fetches[i]) begin
        if (fetches[i].slot == f.slot) $fatal(1, "tb_sqarb: slot %0d reused while busy", f.slot);
      end
      if (!f.stale && q != 0 &&
          cq_out[sq_cq[q]] + f.count > cq_cap[sq_cq[q]] - cq_used[sq_cq[q]]) begin
        $fatal(1, "tb_sqarb: SQ %0d fetch of %0d exceeds CQ %0d credit (%0d out, %0d free)", q,
               f.count, sq_cq[q], cq_out[sq_cq[q]], cq_cap[sq_cq[q]] - cq_used[sq_cq[q]]);
      end
      if (!f.stale && exp_sizes[q].size() != 0) begin
        int want;
        want = exp_sizes[q].pop_front();
        if (want != f.count)
          $fatal(1, "tb_sqarb: SQ %0d fetch of %0d, expected %0d", q, f.count, want);
      end
      cq_out[sq_cq[q]] += f.count;
      inflight[q] += f.count;
      fetch_out[q] = 1'b1;
      ar_of_sq[q]++;
      fetches.push_back(f);
      ar_count++;
    end
  end

  // Answer with beats of any ready fetch, interleaved
  always @(negedge clk) begin
    ar_ready_r <= traffic_on && !ar_block && ($urandom_range(9) < 7);
    if (!traffic_on) begin
      r_valid_r <= 1'b0;
    end else begin
      int cand[$];
      cand.delete();
      foreach (fetches[i]) begin
        if (fetches[i].q == direct_sq && fetches[i].beat == 2 * fetches[i].count - 1) begin
          if (direct_release) begin
            cand = '{i};
            break;
          end
        end else if (fetches[i].ready_at <= cycle) begin
          cand.push_back(i);
        end
      end
      if (!r_valid_r && cand.size() != 0 && (direct_release || $urandom_range(3) != 0)) begin
        int i;
        int row;
        logic [SqeW-1:0] d;
        direct_release = 1'b0;
        i   = cand[$urandom_range(cand.size()-1)];
        row = fetches[i].idx + fetches[i].beat / 2;
        d   = entry_data(fetches[i].q, row, seq_mem[fetches[i].q][row]);
        r_r.id <= HostIdW'({2'b01, 2'b00, 4'(fetches[i].slot)});
        r_r.data <= d[BeatW*(fetches[i].beat%2)+:BeatW];
        r_r.resp <= (fetches[i].err && fetches[i].beat == fetches[i].err_beat) ? AxiRespSlvErr :
                                                                                AxiRespOkay;
        r_r.last <= (fetches[i].beat == 2 * fetches[i].count - 1);
        r_index <= i;
        r_valid_r <= 1'b1;
      end
    end
  end

  // Take a beat
  always @(posedge clk) begin
    if (rst_n && r_valid_r && axi_req.r_ready) begin
      int i;
      i = r_index;
      fetches[i].beat++;
      if (debug)
        $display(
            "R %0d slot %0d q %0d beat %0d/%0d last %0d",
            cycle,
            fetches[i].slot,
            fetches[i].q,
            fetches[i].beat,
            fetches[i].count,
            r_r.last
        );
      if (fetches[i].beat == 2 * fetches[i].count) begin
        fetch_t f;
        f = fetches[i];
        if (f.stale) begin
          // Superseded by a create: counts back, no head write, no halt
          fetch_gone(f);
        end else if (f.err) begin
          // The SQ halts and its counts are taken back
          cq_out[sq_cq[f.q]] -= f.count;
          inflight[f.q] -= f.count;
          halted[f.q] = 1'b1;
          fetch_out[f.q] = 1'b0;
          evt_expect.push_back(f.q);
          err_count++;
        end else begin
          head_due[f.q] = (f.idx + f.count) % sq_size[f.q];
          head_pending[f.q] = 1'b1;
          ended_entries[f.q] += f.count;
        end
        end_edge[f.q]  = cycle;
        end_fetch[f.q] = f;
        fetches.delete(i);
      end
      r_valid_r <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Host submissions
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (traffic_on) begin
      for (int q = 0; q < NumSq; q++) begin
        if (sq_on[q] && to_submit[q] > 0 && space(q) > 0 && $urandom_range(7) == 0) begin
          entry_t e;
          e.pos = sq_tail[q];
          e.seq = next_seq[q]++;
          seq_mem[q][e.pos] = e.seq;
          expect_q[q].push_back(e);
          sq_tail[q] = (sq_tail[q] + 1) % sq_size[q];
          to_submit[q]--;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry sink, postings and returns
  // --------------------------------------------------------------------------

  // Draw each channel's ready on its own
  always @(negedge clk) begin
    for (int k = 0; k < NumSqeKinds; k++) begin
      sqe_ready[k] <= sink_on && !sink_stop[k] && !pm_ctl.drain && ($urandom_range(9) < 6);
    end
  end

  always @(posedge clk) begin
    for (int k = 0; k < NumSqeKinds; k++) begin
      if (rst_n && sqe_valid[k] && sqe_ready[k]) begin
        int q;
        entry_t e;
        q = int'(sqe[k].sqid);
        if (q >= NumSq || expect_q[q].size() == 0)
          $fatal(1, "tb_sqarb: unexpected entry from SQ %0d", q);
        if ((q == 0) != (k == SqeAdmin))
          $fatal(1, "tb_sqarb: SQ %0d entry on the channel of the other kind", q);
        e = expect_q[q].pop_front();
        ended_entries[q]--;
        if (int'(sqe[k].sq_pos) != e.pos)
          $fatal(1, "tb_sqarb: SQ %0d entry at %0d, expected %0d", q, sqe[k].sq_pos, e.pos);
        if (int'(sqe[k].cqid) != sq_cq[q])
          $fatal(1, "tb_sqarb: SQ %0d entry with CQ %0d", q, sqe[k].cqid);
        if (sqe[k].sqe != entry_data(q, e.pos, e.seq))
          $fatal(1, "tb_sqarb: SQ %0d entry %0d data wrong", q, e.pos);
        post_list.push_back(q);
        if (q == 0) admin_seen = 1'b1;
        else if (!admin_seen) io_before_admin++;
        delivered++;
        last_progress = cycle;
      end
    end
  end

  // Post entries to their CQ, then return them
  always @(negedge clk) begin
    if (!traffic_on) begin
      cq_post_valid <= 1'b0;
      sq_ret_valid  <= 1'b0;
    end else begin
      if (!cq_post_valid && post_list.size() != 0 && $urandom_range(3) == 0) begin
        cq_post.cqid  <= QidW'(sq_cq[post_list[0]]);
        cq_post.count <= 4'd1;
        cq_post_valid <= 1'b1;
      end
      if (!sq_ret_valid && !hold_ret && ret_list.size() != 0 && $urandom_range(3) == 0) begin
        sq_ret.sqid  <= QidW'(ret_list[0]);
        sq_ret.tag   <= TagW'($urandom);
        sq_ret_valid <= 1'b1;
      end
      // Host consumes entries of at most one CQ and rings its head doorbell
      // A directed release of the testbench goes first. It may free no entry,
      // as a doorbell that writes the same head again does.
      if (force_cq >= 0) begin
        cq_used[force_cq] -= force_count;
        head_now = 1'b1;
        head_now_cq = force_cq;
        force_cq = -1;
      end else begin
        int start;
        start = $urandom_range(NumQ - 1);
        for (int i = 0; i < NumQ; i++) begin
          int c;
          c = (start + i) % NumQ;
          if (cq_used[c] > 0 && !cq_hold[c] && $urandom_range(5) == 0) begin
            cq_used[c]--;
            head_now = 1'b1;
            head_now_cq = c;
            break;
          end
        end
      end
    end

    // Report each head write two cycles later, when a free count named then sees it
    cq_head_wr.valid <= traffic_on && hw_valid[1];
    cq_head_wr.qid   <= QidW'(hw_cq[1]);
    cq_head_wr.ptr   <= '0;
    hw_valid[1] = hw_valid[0];
    hw_cq[1]    = hw_cq[0];
    hw_valid[0] = head_now;
    hw_cq[0]    = head_now_cq;
    head_now    = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && cq_post_valid && cq_post_ready) begin
      int q;
      q = post_list.pop_front();
      if (drop_posts[sq_cq[q]] > 0) begin
        drop_posts[sq_cq[q]]--;
      end else begin
        cq_used[sq_cq[q]] += 1;
      end
      cq_out[sq_cq[q]] -= 1;
      ret_list.push_back(q);
      cq_post_valid <= 1'b0;
    end
    if (rst_n && sq_ret_valid && sq_ret_ready) begin
      int q;
      q = ret_list.pop_front();
      inflight[q]--;
      sq_ret_valid <= 1'b0;
    end
  end

  // Check that no port accepts or offers a transfer in reset
  // Sample on the rising edge, half a cycle after the testbench changes rst_n.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_req.r_ready || axi_req.ar_valid || sq_cfg_ready || cq_post_ready || sq_ret_ready ||
          rb_rsp.ready || rb_rsp.rvalid || (|sqe_valid) || sq_head_wr.valid) begin
        $fatal(1, "tb_sqarb: ready or valid output high in reset (r_ready %0d, ar_valid %0d)",
               axi_req.r_ready, axi_req.ar_valid);
      end
    end
  end

  // A sleeping SQ must wake soon after its CQ has credit again
  // The AR of a fetch can wait a few cycles after the design counted it, so a
  // short overlap is allowed.
  always @(posedge clk) begin
    for (int q = 0; q < NumSq; q++) begin
      if (rst_n && !clr && dut.blocked_q[q] &&
          cq_cap[sq_cq[q]] - cq_used[sq_cq[q]] - cq_out[sq_cq[q]] > 0) begin
        sleep_age[q]++;
      end else begin
        sleep_age[q] = 0;
      end
      if (sleep_age[q] > 48)
        $fatal(1, "tb_sqarb: SQ %0d sleeps while CQ %0d has credit %0d", q, sq_cq[q],
               cq_cap[sq_cq[q]] - cq_used[sq_cq[q]] - cq_out[sq_cq[q]]);
    end
  end

  // Record where the grant of the partner SQ stands when a direct fetch fails
  // Stages 0 to 5 are A to F, 6 means asleep and 7 means no grant in flight.
  always @(negedge clk) begin
    if (rst_n && direct_sq >= 0 && dut.done_valid && dut.done_err &&
        int'(dut.done_qid) == direct_sq) begin
      int partner;
      partner = direct_sq + 1;
      fail_stage = 7;
      if (dut.gnt_valid && int'(dut.gnt_qid) == partner) fail_stage = 0;
      if (dut.b_valid_q && int'(dut.b_qid_q) == partner) fail_stage = 1;
      if (dut.c_valid_q && int'(dut.c_qid_q) == partner) fail_stage = 2;
      if (dut.d_valid_q && int'(dut.d_qid_q) == partner) fail_stage = 3;
      if (dut.e_valid_q && int'(dut.e_qid_q) == partner) fail_stage = 4;
      if (dut.f_valid_q && int'(dut.f_qid_q) == partner) fail_stage = 5;
      if (dut.blocked_q[partner]) fail_stage = 6;
    end
    if (rst_n && direct_sq >= 0 && dut.f_valid_q && int'(dut.f_qid_q) == direct_sq + 1 &&
        dut.f_short_q) begin
      partner_short = 1'b1;
    end
  end

  // Count cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_sqarb: watchdog at cycle %0d", cycle);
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
    if (err) $fatal(1, "tb_sqarb: window write %h refused", addr);
  endtask

  task automatic rb_read(input logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    rb_access(1'b0, addr, '0, rdata, err);
    if (err) $fatal(1, "tb_sqarb: window read %h refused", addr);
  endtask

  task automatic create_sq(int q, int entries, int cq, int prio, int head);
    sq_size[q] = entries;
    sq_tail[q] = head;
    sq_head[q] = head;
    create_head[q] = head;
    sq_cq[q]   = cq;
    sq_prio[q] = prio;
    sq_on[q]   = 1'b1;
    if (!drive_now) @(negedge clk);
    drive_now = 1'b0;
    sq_cfg = '0;
    sq_cfg.create = 1'b1;
    sq_cfg.qid = QidW'(q);
    sq_cfg.base_pfn = BasePfn + PfnW'(8 * q);
    sq_cfg.qsize = QptrW'(entries - 1);
    sq_cfg.cqid = QidW'(cq);
    sq_cfg.prio = 2'(prio);
    sq_cfg_valid = 1'b1;
    @(posedge clk);
    while (!sq_cfg_ready) @(posedge clk);
    @(negedge clk);
    sq_cfg_valid = 1'b0;
  endtask

  task automatic delete_sq(int q);
    sq_on[q] = 1'b0;
    if (!drive_now) @(negedge clk);
    drive_now = 1'b0;
    sq_cfg = '0;
    sq_cfg.create = 1'b0;
    sq_cfg.qid = QidW'(q);
    sq_cfg_valid = 1'b1;
    @(posedge clk);
    while (!sq_cfg_ready) @(posedge clk);
    @(negedge clk);
    sq_cfg_valid = 1'b0;
  endtask

  // Take back the counts of a fetch that a create superseded
  function automatic void fetch_gone(fetch_t f);
    cq_out[f.cq] -= f.count;
    inflight[f.q] -= f.count;
    fetch_out[f.q] = 1'b0;
    stale_count++;
  endfunction

  // Follow a create at the edge that takes it
  // Every fetch of the SQ that has not ended is dropped, and so is one whose
  // last beat came at this edge or the one before, since the unit judges the
  // last beat a cycle after it. Only the entries of fetches that ended before
  // are still handed on. A configuration two edges after a last beat is
  // refused by the unit.
  function automatic void config_taken(int q, bit create);
    create_stage = 7;
    create_offset = cycle - end_edge[q];
    if (dut.c_valid_q && int'(dut.c_qid_q) == q) create_stage = 2;
    if (dut.d_valid_q && int'(dut.d_qid_q) == q) create_stage = 3;
    if (dut.e_valid_q && int'(dut.e_qid_q) == q) create_stage = 4;
    if (dut.f_valid_q && int'(dut.f_qid_q) == q) create_stage = 5;
    if (cycle - end_edge[q] == 2) begin
      $fatal(1, "tb_sqarb: configuration taken in the cycle after the end of a fetch of SQ %0d", q);
    end
    if (!create) return;
    for (int i = 0; i < 3; i++) begin
      if (hd_valid[i] && hd_qid[i] == q) hd_valid[i] = 1'b0;
    end
    sq_head[q] = create_head[q];
    sq_tail[q] = create_head[q];
    foreach (fetches[i]) begin
      if (fetches[i].q == q) fetches[i].stale = 1'b1;
    end
    if (cycle - end_edge[q] <= 1 && !end_fetch[q].stale) begin
      fetch_t f;
      f = end_fetch[q];
      if (f.err) begin
        halted[q] = 1'b0;
        for (int i = evt_expect.size() - 1; i >= 0; i--) begin
          if (evt_expect[i] == q) begin
            evt_expect.delete(i);
            break;
          end
        end
        err_count--;
        stale_count++;
      end else begin
        head_pending[q] = 1'b0;
        ended_entries[q] -= f.count;
        fetch_gone(f);
      end
      end_fetch[q].stale = 1'b1;
      $display("tb_sqarb: cycle %0d SQ %0d created %0d cycles after the last beat of its fetch",
               cycle, q, cycle - end_edge[q]);
    end
    while (expect_q[q].size() > ended_entries[q]) void'(expect_q[q].pop_back());
  endfunction

  task automatic model_clear();
    fetches.delete();
    post_list.delete();
    ret_list.delete();
    evt_expect.delete();
    for (int q = 0; q < NumQ; q++) begin
      expect_q[q].delete();
      exp_sizes[q].delete();
      sq_on[q] = 1'b0;
      sq_tail[q] = 0;
      sq_head[q] = 0;
      sq_size[q] = 2;
      sq_cq[q] = 0;
      fetch_out[q] = 1'b0;
      head_pending[q] = 1'b0;
      inflight[q] = 0;
      halted[q] = 1'b0;
      fail_next[q] = 1'b0;
      to_submit[q] = 0;
      cq_cap[q] = 1000;
      cq_used[q] = 0;
      cq_used_last[q] = 0;
      cq_out[q] = 0;
      cq_hold[q] = 1'b0;
      drop_posts[q] = 0;
      sleep_age[q] = 0;
      ended_entries[q] = 0;
      end_edge[q] = -10;
      end_fetch[q].stale = 1'b1;
      stale_ar_next[q] = 1'b0;
    end
    ar_block = 1'b0;
    for (int i = 0; i < 2; i++) hw_valid[i] = 1'b0;
    head_now = 1'b0;
    for (int i = 0; i < 3; i++) hd_valid[i] = 1'b0;
    r_valid_r = 1'b0;
    cq_post_valid = 1'b0;
    sq_ret_valid = 1'b0;
  endtask

  // Serve halt events as firmware would, then resume the SQ
  function automatic bit take_event(int q);
    foreach (evt_expect[i]) begin
      if (evt_expect[i] == q) begin
        evt_expect.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic resume(int q);
    rb_write(RegResume, 32'(q));
    halted[q] = 1'b0;
    $display("tb_sqarb: cycle %0d SQ %0d resumed after a fetch error", cycle, q);
  endtask

  task automatic serve_events();
    logic [31:0] d;
    int q;
    rb_read(RegStatus, d);
    if (d[1]) begin
      // Lost events: scan the halt registers and resume every halted SQ
      $display("tb_sqarb: cycle %0d event queue overflow, scanning halt bits", cycle);
      overflow_seen++;
      for (int w = 0; w < (NumSq + 31) / 32; w++) begin
        rb_read(RegHaltBase + 12'(4 * w), d);
        for (int b = 0; b < 32 && 32 * w + b < NumSq; b++) begin
          if (d[b] != halted[32*w+b])
            $fatal(1, "tb_sqarb: halt bit of SQ %0d is %0d", 32 * w + b, d[b]);
          if (d[b]) begin
            void'(take_event(32 * w + b));
            resume(32 * w + b);
          end
        end
      end
      rb_write(RegStatus, 32'h2);
      forever begin
        rb_read(RegEvent, d);
        if (!d[31] && d != '0) $fatal(1, "tb_sqarb: EVENT %h while the queue is empty", d);
        if (!d[31]) break;
        rb_write(RegEventPop, 32'd0);
      end
      return;
    end
    if (!d[0]) return;
    rb_read(RegEvent, d);
    q = int'(d[7:0]);
    if (!d[31] || !halted[q] || !take_event(q)) $fatal(1, "tb_sqarb: event %h not expected", d);
    rb_write(RegEventPop, 32'd0);
    rb_read(RegHaltBase + 12'(4 * (q / 32)), d);
    if (!d[q%32]) $fatal(1, "tb_sqarb: SQ %0d not shown halted", q);
    repeat ($urandom_range(10, 60)) @(negedge clk);
    resume(q);
  endtask

  task automatic check_inflight();
    logic [31:0] d;
    for (int q = 0; q < NumSq; q++) begin
      rb_read(RegInflightBase + 12'(4 * q), d);
      if (int'(d) != inflight[q]) begin
        $fatal(1, "tb_sqarb: SQ %0d in-flight count %0d, expected %0d", q, d, inflight[q]);
      end
    end
  endtask

  function automatic bit all_delivered();
    for (int q = 0; q < NumSq; q++) begin
      if (expect_q[q].size() != 0 || to_submit[q] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_until_delivered(string what);
    last_progress = cycle;
    while (!all_delivered()) begin
      if (irq) serve_events();
      else @(negedge clk);
      if (cycle - last_progress > StallLimit) $fatal(1, "tb_sqarb: %s stalled", what);
    end
  endtask

  task automatic settle_returns();
    hold_ret = 1'b0;
    while (post_list.size() != 0 || ret_list.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  task automatic reset_all();
    @(negedge clk);
    traffic_on = 1'b0;
    rst_n = 1'b0;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_now = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  // Model counterexample queue_no_grant_mask: one SQ with two new entries and
  // free fetch slots is granted once until its fetch data arrives, although
  // the registered ready set still shows it
  task automatic grant_masks_stale_ready();
    $display("tb_sqarb: case sqarb_grant_masks_stale_ready");
    fetch_en  = 1'b1;
    pm_ctl.stop_fetch = 1'b1;
    sink_on   = 1'b1;
    slverr_on = 1'b0;
    slow_sq   = 1;
    create_sq(1, 16, 1, 2, 0);
    to_submit[1] = 2;
    exp_sizes[1] = '{2};
    traffic_on   = 1'b1;
    while (to_submit[1] != 0) @(negedge clk);
    repeat (5) @(negedge clk);
    if (ready_wake) $fatal(1, "tb_sqarb: ready_wake_o high while fetch is stopped");
    ar_of_sq[1] = 0;
    pm_ctl.stop_fetch = 1'b0;

    // Check the wake of a non-empty SQ that the ready set has not seen
    #0.1;
    if (!ready_wake) $fatal(1, "tb_sqarb: ready_wake_o low as the stop ends with SQ 1 non-empty");
    @(negedge clk);
    if (ready_wake) $fatal(1, "tb_sqarb: ready_wake_o high after the ready set took SQ 1");
    $display("tb_sqarb: ready_wake_o high for the one cycle before the ready set took SQ 1");
    run_until_delivered("stale ready case");
    if (ar_of_sq[1] != 1)
      $fatal(1, "tb_sqarb: SQ 1 fetched %0d times for two entries", ar_of_sq[1]);
    settle_returns();
    slow_sq = -1;
  endtask

  // Ring a tail doorbell for n entries at once
  task automatic submit_now(int q, int n);
    for (int i = 0; i < n; i++) begin
      entry_t e;
      e.pos = sq_tail[q];
      e.seq = next_seq[q]++;
      seq_mem[q][e.pos] = e.seq;
      expect_q[q].push_back(e);
      sq_tail[q] = (sq_tail[q] + 1) % sq_size[q];
    end
  endtask

  // Refill one SQ by exactly one fetch in the cycle after each head write, so
  // that a stale non-empty flag or head would fetch the old entries again
  task automatic refill_back_to_back();
    localparam int Rounds = 12;
    longint start;
    $display("tb_sqarb: case sqarb_refill_back_to_back");
    fetch_en  = 1'b0;
    sink_on   = 1'b1;
    slverr_on = 1'b0;
    create_sq(2, 64, 1, 2, 0);
    traffic_on = 1'b1;
    ar_of_sq[2] = 0;
    range_sq = 2;
    range_next = 0;
    for (int i = 0; i < Rounds; i++) exp_sizes[2].push_back(Cfg.fetch_max);
    @(negedge clk);
    submit_now(2, Cfg.fetch_max);
    fetch_en = 1'b1;
    start = cycle;
    for (int i = 1; i < Rounds; i++) begin
      @(posedge clk);
      while (!(sq_head_wr.valid && sq_head_wr.qid == QidW'(2))) begin
        @(posedge clk);
        if (cycle - start > 20000) $fatal(1, "tb_sqarb: refill case stalled");
      end
      @(negedge clk);
      submit_now(2, Cfg.fetch_max);
    end
    run_until_delivered("refill case");
    if (ar_of_sq[2] != Rounds) begin
      $fatal(1, "tb_sqarb: SQ 2 fetched %0d times for %0d refills", ar_of_sq[2], Rounds);
    end
    if (exp_sizes[2].size() != 0) $fatal(1, "tb_sqarb: refill fetches missing");
    $display("tb_sqarb: %0d refills fetched once each", Rounds);
    range_sq = -1;
    settle_returns();
  endtask

  // Release entries of a CQ with one head write
  task automatic free_cq(int c, int n);
    @(negedge clk);
    force_cq = c;
    force_count = n;
    @(negedge clk);
    while (force_cq >= 0) @(negedge clk);
  endtask

  // Wait until an SQ has n entries left to deliver
  task automatic wait_left(int q, int n);
    longint start;
    start = cycle;
    while (expect_q[q].size() > n) begin
      @(negedge clk);
      if (cycle - start > 5000) $fatal(1, "tb_sqarb: SQ %0d still has %0d entries, expected %0d", q,
                                       expect_q[q].size(), n);
    end
  endtask

  // Wait until every posting and return has landed and the unit is idle
  task automatic wait_asleep(string what);
    longint start;
    start = cycle;
    while (post_list.size() != 0 || ret_list.size() != 0 || fetches.size() != 0 || busy) begin
      @(negedge clk);
      if (cycle - start > 5000) $fatal(1, "tb_sqarb: %s, the unit stays busy", what);
    end
  endtask

  // The unit stays idle and fetches nothing while its SQs sleep
  task automatic check_asleep(string what, int cycles);
    int ars;
    ars = ar_count;
    repeat (cycles) begin
      @(negedge clk);
      if (busy) $fatal(1, "tb_sqarb: %s, busy_o rose while every SQ sleeps", what);
    end
    if (ar_count != ars) $fatal(1, "tb_sqarb: %s, %0d fetches while asleep", what, ar_count - ars);
    if (!cq_wait) $fatal(1, "tb_sqarb: %s, cq_wait_o low while an SQ sleeps", what);
  endtask

  // SQs sleep while their CQ is full and wake on its head write or a credit return
  task automatic cq_sleep();
    localparam int Cq = 20;
    localparam int SharedCq = 21;
    longint start;
    int ars;
    $display("tb_sqarb: case sqarb_cq_sleep");
    fetch_en   = 1'b1;
    sink_on    = 1'b1;
    slverr_on  = 1'b0;
    hold_ret   = 1'b0;
    traffic_on = 1'b1;

    // Fill a CQ of four entries with no head doorbell
    cq_cap[Cq]  = 4;
    cq_hold[Cq] = 1'b1;
    create_sq(7, 64, Cq, 2, 0);
    @(negedge clk);
    submit_now(7, 12);
    exp_sizes[7] = '{4};
    wait_left(7, 8);
    wait_asleep("CQ full");
    if (expect_q[7].size() != 8) $fatal(1, "tb_sqarb: %0d entries of SQ 7 left", expect_q[7].size());
    check_asleep("CQ full", 2000);
    $display("tb_sqarb: SQ 7 sleeps on full CQ %0d, busy_o low for 2000 cycles", Cq);

    // A head write that frees two entries wakes the SQ in the next cycle
    // The loop below sees the head write one negative edge after it was driven,
    // which is the cycle after the unit took it.
    exp_sizes[7] = '{2};
    free_cq(Cq, 2);
    start = cycle;
    while (!cq_head_wr.valid) begin
      @(negedge clk);
      if (cycle - start > 10) $fatal(1, "tb_sqarb: head write not presented");
    end
    if (!dut.req[7]) $fatal(1, "tb_sqarb: SQ 7 not requesting in the cycle after the head write");
    wait_left(7, 6);
    wait_asleep("two entries freed");
    if (exp_sizes[7].size() != 0) $fatal(1, "tb_sqarb: SQ 7 fetch after the head write missing");

    // A posting that frees its entry without a tail write returns one credit
    exp_sizes[7] = '{2, 1};
    drop_posts[Cq] = 1;
    free_cq(Cq, 2);
    wait_left(7, 3);
    wait_asleep("dropped posting");
    if (exp_sizes[7].size() != 0) $fatal(1, "tb_sqarb: SQ 7 fetch after the credit return missing");
    check_asleep("CQ full again", 200);

    // One head write wakes every SQ that sleeps on the CQ
    cq_cap[SharedCq]  = 3;
    cq_hold[SharedCq] = 1'b1;
    for (int q = 8; q <= 10; q++) begin
      create_sq(q, 64, SharedCq, 2, 0);
      @(negedge clk);
      submit_now(q, 4);
    end
    start = cycle;
    while (expect_q[8].size() + expect_q[9].size() + expect_q[10].size() > 9) begin
      @(negedge clk);
      if (cycle - start > 5000) $fatal(1, "tb_sqarb: shared CQ not filled");
    end
    wait_asleep("shared CQ full");
    if (dut.blocked_q[10:8] != 3'b111) $fatal(1, "tb_sqarb: SQs 8 to 10 not all asleep");
    check_asleep("shared CQ full", 500);
    free_cq(SharedCq, 3);
    start = cycle;
    while (!cq_head_wr.valid) begin
      @(negedge clk);
      if (cycle - start > 10) $fatal(1, "tb_sqarb: head write not presented");
    end
    if (dut.blocked_q[10:8] != 3'b000) $fatal(1, "tb_sqarb: one head write did not wake SQs 8 to 10");
    start = cycle;
    while (expect_q[8].size() + expect_q[9].size() + expect_q[10].size() > 6) begin
      @(negedge clk);
      if (cycle - start > 5000) $fatal(1, "tb_sqarb: shared CQ not refilled");
    end
    wait_asleep("shared CQ refilled");
    check_asleep("shared CQ full again", 200);

    // Let a head write land in every stage of a grant that will find no credit
    for (int k = 0; k < 10; k++) begin
      submit_now(7, 1);
      ars = ar_of_sq[7];
      free_cq(Cq, 0);
      repeat (k) @(negedge clk);
      free_cq(Cq, 1);
      if (k == 0 && ar_of_sq[7] != ars) $fatal(1, "tb_sqarb: SQ 7 fetched on a head write that freed nothing");
      start = cycle;
      while (ar_of_sq[7] == ars) begin
        @(negedge clk);
        if (cycle - start > 300) $fatal(1, "tb_sqarb: head write %0d cycles after a wake was lost", k);
      end
      wait_asleep("race sweep");
    end
    $display("tb_sqarb: head writes at offsets 0 to 9 into a grant without credit all woke SQ 7");

    // A deleted SQ stops sleeping, and a new SQ on a new CQ of that id fetches at once
    sq_cfg = '0;
    sq_cfg.qid = QidW'(7);
    sq_cfg_valid = 1'b1;
    @(posedge clk);
    while (!sq_cfg_ready) @(posedge clk);
    @(negedge clk);
    sq_cfg_valid = 1'b0;
    sq_on[7] = 1'b0;
    expect_q[7].delete();
    cq_used[Cq] = 0;
    create_sq(7, 64, Cq, 2, 0);
    @(negedge clk);
    exp_sizes[7] = '{3};
    submit_now(7, 3);
    run_until_delivered_of(7);
    wait_asleep("SQ created again");

    // A clear while SQs sleep ends their sleep
    if (!cq_wait) $fatal(1, "tb_sqarb: SQs 8 to 10 should still sleep");
    traffic_on = 1'b0;
    fetch_en = 1'b0;
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    model_clear();
    @(negedge clk);
    if (cq_wait || busy) $fatal(1, "tb_sqarb: cq_wait_o %0d busy_o %0d after the clear", cq_wait, busy);
    $display("tb_sqarb: case sqarb_cq_sleep done");
  endtask

  // A failed fetch returns the credit that a grant of its CQ sampled as zero
  // SQ 1 takes the whole credit of a CQ with three free entries, and its last
  // beat returns SLVERR k cycles after SQ 2 rings, which puts the grant of SQ
  // 2 in each stage in turn. SQ 2 must be fetched without any head write or
  // posting, since only the failed fetch returns credit. A fetch of SQ 3 on
  // another CQ passes stage F between the two, because a grant that follows
  // one of its own CQ through stage F is cancelled as a conflict instead.
  task automatic sleep_fetch_error();
    localparam int Runs = 8;
    localparam int WakeLimit = 48;
    localparam string StageName[8] = '{
        "in stage A",
        "in stage B",
        "in stage C",
        "in stage D",
        "in stage E",
        "in stage F",
        "asleep",
        "without a grant"
    };
    bit [7:0] stages_seen;
    longint start;
    $display("tb_sqarb: case sqarb_sleep_fetch_error");
    stages_seen = '0;
    for (int k = 0; k < Runs; k++) begin
      int cq;
      int ars;
      cq = 40 + k;

      // Fill the CQ credit with one fetch of SQ 1 and hold its last beat
      fetch_en   = 1'b1;
      sink_on    = 1'b0;
      slverr_on  = 1'b0;
      hold_ret   = 1'b0;
      traffic_on = 1'b1;
      cq_cap[cq]  = 3;
      cq_hold[cq] = 1'b1;
      direct_sq  = 1;
      fail_stage = -1;
      partner_short = 1'b0;
      create_sq(1, 64, cq, 2, 0);
      create_sq(2, 64, cq, 2, 0);
      create_sq(3, 64, cq + 20, 2, 0);
      fail_next[1] = 1'b1;
      exp_sizes[1] = '{3};
      exp_sizes[2] = '{1};
      @(negedge clk);
      submit_now(1, 3);
      start = cycle;
      while (!(fetches.size() == 1 && fetches[0].q == 1 && fetches[0].beat == 5)) begin
        @(negedge clk);
        if (cycle - start > 500) $fatal(1, "tb_sqarb: fetch of SQ 1 did not reach its last beat");
      end
      exp_sizes[3] = '{1};
      submit_now(3, 1);
      start = cycle;
      while (exp_sizes[3].size() != 0 || fetch_out[3]) begin
        @(negedge clk);
        if (cycle - start > 500) $fatal(1, "tb_sqarb: fetch of SQ 3 did not end");
      end

      // Ring SQ 2, then release the failing beat k cycles later
      ars = ar_of_sq[2];
      submit_now(2, 1);
      @(posedge clk);
      repeat (k) @(posedge clk);
      direct_release = 1'b1;
      start = cycle;
      while (fail_stage < 0) begin
        @(negedge clk);
        if (cycle - start > 20) $fatal(1, "tb_sqarb: released beat of SQ 1 not taken");
      end

      // Wait for the fetch of SQ 2 with no head write and no posting
      start = cycle;
      while (ar_of_sq[2] == ars) begin
        @(negedge clk);
        if (cq_head_wr.valid || cq_post_valid) $fatal(1, "tb_sqarb: room event during the wait");
        if (cycle - start > WakeLimit) begin
          $fatal(1,
                 "tb_sqarb: run %0d, SQ 2 not fetched within %0d cycles of the failed fetch (%s)",
                 k, WakeLimit, StageName[fail_stage]);
        end
      end
      $display("tb_sqarb: run %0d, SQ 2 %s at the failed fetch, fetched %0d cycles later", k,
               StageName[fail_stage], cycle - start);
      stages_seen[fail_stage] = 1'b1;
      if (fail_stage >= 3 && fail_stage <= 5 && !partner_short) begin
        $fatal(1, "tb_sqarb: run %0d, SQ 2 %s did not find its credit exhausted", k,
               StageName[fail_stage]);
      end
      if (!halted[1] || !irq) $fatal(1, "tb_sqarb: SQ 1 not halted after its failed fetch");

      // Deliver the entry of SQ 2, then clear
      sink_on = 1'b1;
      run_until_delivered_of(2);
      direct_sq = -1;
      clear_between_runs();
    end
    for (int s = 2; s <= 5; s++) begin
      if (!stages_seen[s])
        $fatal(1, "tb_sqarb: no run failed the fetch with SQ 2 %s", StageName[s]);
    end
    $display("tb_sqarb: case sqarb_sleep_fetch_error done");
  endtask

  task automatic run_until_delivered_of(int q);
    longint start;
    start = cycle;
    while (expect_q[q].size() != 0) begin
      @(negedge clk);
      if (cycle - start > StallLimit) $fatal(1, "tb_sqarb: SQ %0d stalled", q);
    end
  endtask

  task automatic directed_sizes();
    $display("tb_sqarb: directed fetch sizes");
    fetch_en = 1'b0;
    sink_on = 1'b0;
    slverr_on = 1'b0;
    admin_latency = 400;
    create_sq(0, 32, 0, 0, 0);
    create_sq(1, 16, 1, 2, 12);
    create_sq(2, 128, 2, 2, 60);
    create_sq(3, 256, 3, 2, 0);
    create_sq(4, 64, 4, 2, 0);
    cq_cap[4] = 3;
    to_submit[0] = 2;
    to_submit[1] = 7;
    to_submit[2] = 20;
    to_submit[3] = 5;
    to_submit[4] = 10;
    exp_sizes[0] = '{2};
    exp_sizes[1] = '{4, 3};
    exp_sizes[2] = '{4, 8, 8};
    exp_sizes[3] = '{5};
    exp_sizes[4] = '{3};
    traffic_on = 1'b1;
    while (!(to_submit[0] == 0 && to_submit[1] == 0 && to_submit[2] == 0 && to_submit[3] == 0 &&
             to_submit[4] == 0))
      @(negedge clk);
    repeat (5) @(negedge clk);
    first_ar_q = -1;
    fetch_en   = 1'b1;

    // Hold the sink until every fetch has landed, then admin must come first
    while (exp_sizes[1].size() + exp_sizes[2].size() + exp_sizes[3].size() != 0 ||
           fetches.size() != 0 || head_pending[1] || head_pending[2]) begin
      @(negedge clk);
      if (cycle > 20000) $fatal(1, "tb_sqarb: directed fetches stalled");
    end
    if (first_ar_q != 0) $fatal(1, "tb_sqarb: first fetch was SQ %0d, not admin", first_ar_q);
    admin_seen = 1'b0;
    io_before_admin = 0;
    sink_on = 1'b1;
    hold_ret = 1'b1;
    run_until_delivered("directed");

    // Only the fetch being handed off and the output queue may go ahead of admin
    $display("tb_sqarb: %0d I/O entries ahead of the admin fetch", io_before_admin);
    if (io_before_admin > Cfg.fetch_max + 4)
      $fatal(1, "tb_sqarb: admin fetch not handed off first");
    repeat (50) @(negedge clk);
    check_inflight();
    settle_returns();
    check_inflight();

    // Arbitration burst of two entries
    rb_write(RegArb, 32'h0000_0001);
    burst_limit = 2;
    create_sq(5, 64, 1, 2, 0);
    to_submit[5] = 5;
    fetch_en = 1'b0;
    while (to_submit[5] != 0) @(negedge clk);
    repeat (5) @(negedge clk);
    exp_sizes[5] = '{2, 2, 1};
    fetch_en = 1'b1;
    run_until_delivered("burst");
    if (exp_sizes[5].size() != 0) $fatal(1, "tb_sqarb: burst fetches missing");
    rb_write(RegArb, 32'h0000_0007);
    burst_limit = 8;
    settle_returns();
    admin_latency = 30;
  endtask

  // Wait for the entries of one SQ, failing after limit cycles
  task automatic delivered_within(int q, int limit, string what);
    longint start;
    start = cycle;
    while (expect_q[q].size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit)
        $fatal(1, "tb_sqarb: %s not delivered within %0d cycles", what, limit);
    end
    $display("tb_sqarb: %s delivered in %0d cycles", what, cycle - start);
  endtask

  // Hold one channel with more entries than the hand-off buffers, and the
  // entries of the other kind must still be delivered
  task automatic admin_passes_io();
    localparam int IoSqs = 4;
    localparam int IoEntries = 16;
    localparam int AdminEntries = 12;
    localparam int PassLimit = 1000;
    $display("tb_sqarb: case sqarb_admin_passes_io");
    fetch_en  = 1'b1;
    sink_on   = 1'b1;
    slverr_on = 1'b0;
    hold_ret  = 1'b0;
    create_sq(0, 32, 0, 0, 0);
    for (int q = 8; q < 8 + IoSqs; q++) create_sq(q, 64, 1, 2, 0);
    traffic_on = 1'b1;

    // Admin entries pass a held I/O channel
    sink_stop[SqeIo] = 1'b1;
    @(negedge clk);
    for (int q = 8; q < 8 + IoSqs; q++) submit_now(q, IoEntries);
    repeat (2000) @(negedge clk);
    submit_now(0, AdminEntries);
    delivered_within(0, PassLimit, "admin entries beside a held I/O channel");
    for (int q = 8; q < 8 + IoSqs; q++) begin
      if (expect_q[q].size() != IoEntries)
        $fatal(1, "tb_sqarb: SQ %0d delivered on a held channel", q);
    end
    sink_stop[SqeIo] = 1'b0;
    for (int q = 8; q < 8 + IoSqs; q++) run_until_delivered_of(q);

    // I/O entries pass a held admin channel
    sink_stop[SqeAdmin] = 1'b1;
    @(negedge clk);
    submit_now(0, AdminEntries);
    repeat (500) @(negedge clk);
    for (int q = 8; q < 8 + IoSqs; q++) submit_now(q, IoEntries);
    for (int q = 8; q < 8 + IoSqs; q++) begin
      string what;
      what = $sformatf("SQ %0d entries beside a held admin channel", q);
      delivered_within(q, 4 * PassLimit, what);
    end
    if (expect_q[0].size() != AdminEntries)
      $fatal(1, "tb_sqarb: admin entries delivered on a held channel");
    sink_stop[SqeAdmin] = 1'b0;
    run_until_delivered_of(0);
    settle_returns();
    check_inflight();
  endtask

  // Fail six fetches into the four-deep event queue
  task automatic event_overflow();
    logic [31:0] d;
    int fail_sq[$];
    $display("tb_sqarb: event queue overflow");
    fetch_en  = 1'b0;
    sink_on   = 1'b1;
    slverr_on = 1'b0;
    for (int q = 6; q < NumSq; q++) begin
      create_sq(q, 16, 1, 2, 0);
      to_submit[q] = 1;
      fail_next[q] = 1'b1;
    end
    traffic_on = 1'b1;
    for (int q = 6; q < NumSq; q++) begin
      while (to_submit[q] != 0) @(negedge clk);
    end
    repeat (5) @(negedge clk);
    fetch_en = 1'b1;

    // Wait for every failed fetch without serving events
    begin
      longint start;
      start = cycle;
      while (evt_expect.size() != NumSq - 6) begin
        @(negedge clk);
        if (cycle - start > 5000) $fatal(1, "tb_sqarb: failing fetches did not end");
      end
    end
    repeat (30) @(negedge clk);
    fail_sq = evt_expect;
    if (!irq) $fatal(1, "tb_sqarb: irq_o low with queued events");
    rb_read(RegStatus, d);
    if (d != 32'h3) $fatal(1, "tb_sqarb: STATUS %h after six halts, expected 3", d);

    // Pop the four queued events in failure order
    for (int i = 0; i < 4; i++) begin
      rb_read(RegEvent, d);
      if (d != {1'b1, 23'd0, 8'(fail_sq[i])}) begin
        $fatal(1, "tb_sqarb: event %0d is %h, expected SQ %0d", i, d, fail_sq[i]);
      end
      rb_write(RegEventPop, 32'd0);
    end
    rb_read(RegEvent, d);
    if (d != '0) $fatal(1, "tb_sqarb: EVENT %h after four pops", d);
    rb_read(RegStatus, d);
    if (d != 32'h2) $fatal(1, "tb_sqarb: STATUS %h with only OVF left, expected 2", d);
    if (!irq) $fatal(1, "tb_sqarb: irq_o low while OVF is set");

    // Recover through the halt scan
    run_until_delivered("event overflow");
    if (overflow_seen != 1) $fatal(1, "tb_sqarb: overflow served %0d times", overflow_seen);
    rb_read(RegStatus, d);
    if (d != '0) $fatal(1, "tb_sqarb: STATUS %h after the halt scan", d);
    if (irq) $fatal(1, "tb_sqarb: irq_o high after the halt scan");
    settle_returns();
    check_inflight();
  endtask

  // Wait until the held last beat of a fetch of SQ q is the only one left
  task automatic wait_last_beat(int q);
    longint start;
    start = cycle;
    while (!(fetches.size() == 1 && fetches[0].q == q && fetches[0].beat == 2 * fetches[0].count - 1))
    begin
      @(negedge clk);
      if (cycle - start > 2000) $fatal(1, "tb_sqarb: fetch of SQ %0d did not reach its last beat", q);
    end
  endtask

  // Release the held last beat and wait until no fetch is left
  task automatic release_last_beat();
    longint start;
    direct_release = 1'b1;
    start = cycle;
    while (fetches.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 100) $fatal(1, "tb_sqarb: released last beat not taken");
    end
    direct_sq = -1;
  endtask

  // Clear the unit between runs of a case
  task automatic clear_between_runs();
    traffic_on = 1'b0;
    fetch_en   = 1'b0;
    repeat (5) @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    model_clear();
    @(negedge clk);
  endtask

  // An SQ deleted and created again while its fetch waits for host data, or
  // created while its grant is in the pipeline: the old fetch writes no head,
  // its entries are not handed on, its counts are taken back and the new
  // queue is fetched from its own head
  task automatic recreate_in_flight();
    localparam int Sq = 5;
    localparam int Cq = 7;
    localparam int Sweep = 12;
    localparam int Offsets = 7;
    int drops;
    bit [7:0] stages_seen;
    int edges_seen[$];
    $display("tb_sqarb: case sqarb_recreate");
    sink_on    = 1'b1;
    slverr_on  = 1'b0;
    hold_ret   = 1'b0;

    // Delete and create while the last beat waits, with an OKAY and an SLVERR beat
    for (int run = 0; run < 2; run++) begin
      fetch_en   = 1'b1;
      traffic_on = 1'b1;
      direct_sq  = Sq;
      drops = stale_count;
      create_sq(Sq, 16, Cq, 2, 0);
      fail_next[Sq] = (run == 1);
      @(negedge clk);
      submit_now(Sq, 4);
      wait_last_beat(Sq);
      delete_sq(Sq);
      repeat (3) @(negedge clk);
      create_sq(Sq, 16, Cq, 2, 0);
      @(negedge clk);
      submit_now(Sq, 2);
      exp_sizes[Sq] = '{2};
      repeat (40) @(negedge clk);
      if (fetches.size() != 1)
        $fatal(1, "tb_sqarb: new SQ %0d fetched while its old fetch waits", Sq);
      release_last_beat();
      run_until_delivered_of(Sq);
      if (stale_count != drops + 1) $fatal(1, "tb_sqarb: old fetch of SQ %0d not dropped", Sq);
      if (exp_sizes[Sq].size() != 0) $fatal(1, "tb_sqarb: new SQ %0d not fetched", Sq);
      settle_returns();
      check_inflight();
      if (irq || halted[Sq]) $fatal(1, "tb_sqarb: dropped fetch halted the new SQ %0d", Sq);
      $display("tb_sqarb: run %0d, old fetch%s dropped, new SQ %0d fetched from its head", run,
               run ? " with SLVERR" : "", Sq);
      clear_between_runs();
    end

    // Delete alone: the fetch ends, writes its head and hands its entries on
    fetch_en   = 1'b1;
    traffic_on = 1'b1;
    direct_sq  = Sq;
    create_sq(Sq, 16, Cq, 2, 0);
    @(negedge clk);
    submit_now(Sq, 4);
    wait_last_beat(Sq);
    delete_sq(Sq);
    repeat (10) @(negedge clk);
    release_last_beat();
    run_until_delivered_of(Sq);
    while (head_pending[Sq]) @(negedge clk);
    settle_returns();
    check_inflight();
    $display("tb_sqarb: fetch of a deleted SQ handed on with its head write");
    clear_between_runs();

    // Create at each offset from the last beat
    for (int j = 0; j < Offsets; j++) begin
      fetch_en   = 1'b1;
      traffic_on = 1'b1;
      direct_sq  = Sq;
      create_sq(Sq, 16, Cq, 2, 0);
      @(negedge clk);
      submit_now(Sq, 4);
      wait_last_beat(Sq);
      delete_sq(Sq);
      direct_release = 1'b1;
      repeat (j) @(negedge clk);
      create_sq(Sq, 16, Cq, 2, 0);
      edges_seen.push_back(int'(create_offset));
      direct_sq = -1;
      @(negedge clk);
      submit_now(Sq, 3);
      run_until_delivered_of(Sq);
      settle_returns();
      check_inflight();
      clear_between_runs();
    end
    $display("tb_sqarb: creates taken %p cycles after the last beat", edges_seen);
    begin
      bit judged;
      judged = 1'b0;
      foreach (edges_seen[i]) judged |= (edges_seen[i] == 1);
      if (!judged) $fatal(1, "tb_sqarb: no create met the judged last beat");
    end

    // Create while the grant of the SQ moves through the pipeline
    stages_seen = '0;
    for (int k = 0; k < Sweep; k++) begin
      fetch_en   = 1'b1;
      traffic_on = 1'b1;
      create_sq(Sq, 16, Cq, 2, 0);
      ar_block = 1'b1;
      @(negedge clk);
      submit_now(Sq, 4);
      repeat (k) @(negedge clk);
      create_sq(Sq, 16, Cq, 2, 0);
      repeat (10) @(negedge clk);
      if (axi_req.ar_valid) begin
        stale_ar_next[Sq] = 1'b1;
        create_stage = 6;
      end
      stages_seen[create_stage] = 1'b1;
      $display("tb_sqarb: create %0d cycles after the doorbell, at point %0d", k, create_stage);
      ar_block = 1'b0;
      while (fetches.size() != 0 || stale_ar_next[Sq]) @(negedge clk);
      submit_now(Sq, 2);
      run_until_delivered_of(Sq);
      settle_returns();
      check_inflight();
      clear_between_runs();
    end
    $display("tb_sqarb: creates met the grant in stages %b (bit 2 C to 5 F, 6 issued)", stages_seen);
    for (int st = 2; st <= 6; st++) begin
      if (!stages_seen[st]) $fatal(1, "tb_sqarb: no create met the grant at point %0d", st);
    end
    $display("tb_sqarb: case sqarb_recreate done, %0d fetches dropped", stale_count);
  endtask

  task automatic random_traffic(int entries, bit wrr, int cq_room);
    logic [31:0] d;
    $display("tb_sqarb: random traffic, %0d entries per SQ, wrr %0d", entries, wrr);
    rb_write(RegCtrl, 32'(wrr));
    rb_write(RegArb, 32'h0301_0207);
    for (int q = 0; q < NumSq; q++) begin
      create_sq(q, (q == 0) ? 16 : (8 << (q % 5)), (q == 0) ? 0 : 1 + q % 3, $urandom_range(3),
                $urandom_range(3));
      to_submit[q] = entries;
    end
    for (int c = 1; c <= 3; c++) cq_cap[c] = cq_room;
    fetch_en = 1'b1;
    sink_on = 1'b1;
    traffic_on = 1'b1;
    hold_ret = 1'b0;
    run_until_delivered("random traffic");
    rb_read(RegStatus, d);
  endtask

  int   tb_seed;
  logic unmapped_err;

  initial begin
    logic [31:0] d;
    // Pick the random stream, fixed unless +tb_seed is given
    tb_seed = 11;
    void'($value$plusargs("tb_seed=%d", tb_seed));
    nonempty_lag = $test$plusargs("nonempty_lag");
    if (nonempty_lag) $display("tb_sqarb: sq_nonempty lags the head write by one more cycle");
    $display("tb_sqarb: random seed %0d", tb_seed);
    void'($urandom(tb_seed));
    pm_ctl = '0;
    fetch_en = 1'b0;
    sq_cfg = '0;
    sq_cfg_valid = 1'b0;
    rb_req = '0;
    cq_head_wr = '0;
    cq_post = '0;
    sq_ret = '0;
    cycle = 0;
    drive_now = 1'b0;
    burst_limit = 8;
    traffic_on = 1'b0;
    sink_on = 1'b0;
    sink_stop = '0;
    hold_ret = 1'b0;
    admin_latency = 30;
    model_clear();

    // Start with an edge on the reset so no flop waits for the clock
    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_now = 1'b1;

    // Window access in the first cycle after reset
    rb_read(RegArb, d);
    if (d != 32'h0000_0007) $fatal(1, "tb_sqarb: ARB reset value %h", d);
    rb_access(1'b0, 12'hff0, '0, d, unmapped_err);
    if (!unmapped_err) $fatal(1, "tb_sqarb: unmapped window address answered without error");
    rb_read(RegEvent, d);
    if (d != '0) $fatal(1, "tb_sqarb: EVENT %h after reset", d);

    if ($test$plusargs("sleep_only")) begin
      cq_sleep();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("fetch_error_only")) begin
      sleep_fetch_error();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("recreate_only")) begin
      recreate_in_flight();
      $display("TEST PASSED");
      $finish;
    end
    grant_masks_stale_ready();
    refill_back_to_back();
    if ($test$plusargs("case_only")) begin
      $display("TEST PASSED");
      $finish;
    end
    directed_sizes();
    cq_sleep();
    sleep_fetch_error();
    event_overflow();
    admin_passes_io();
    recreate_in_flight();

    // Random traffic with fetch errors, then a reset in mid-traffic
    slverr_on = 1'b1;
    random_traffic(300, 1'b0, 20);
    $display("tb_sqarb: %0d entries, %0d fetches, %0d fetch errors so far", delivered, ar_count,
             err_count);
    for (int q = 0; q < NumSq; q++) to_submit[q] = 200;
    repeat ($urandom_range(500, 2000)) @(negedge clk);
    $display("tb_sqarb: reset in mid-traffic at cycle %0d", cycle);
    reset_all();

    // Configuration in the first cycle after reset, then weighted mode
    random_traffic(300, 1'b1, 12);
    hold_ret = 1'b1;
    repeat (100) @(negedge clk);
    check_inflight();
    settle_returns();
    check_inflight();

    // Drain in mid-traffic, then the clear
    for (int q = 0; q < NumSq; q++) to_submit[q] = 200;
    repeat ($urandom_range(300, 900)) @(negedge clk);
    $display("tb_sqarb: drain at cycle %0d", cycle);
    pm_ctl.stop_fetch = 1'b1;
    pm_ctl.drain = 1'b1;
    traffic_on = 1'b1;
    begin
      longint start;
      start = cycle;
      while (busy || fetches.size() != 0) begin
        @(negedge clk);
        if (cycle - start > 5000) $fatal(1, "tb_sqarb: busy stays high in drain");
      end
    end
    traffic_on = 1'b0;
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    pm_ctl = '0;
    model_clear();
    repeat (2) @(negedge clk);
    check_inflight();
    repeat (2) @(negedge clk);
    if (busy) begin
      $display("req %0h blk %0h b%0d c%0d d%0d e%0d fb %0d slots %0h rv %0d rd %0d sv %0d dv %0d",
               dut.req, dut.blocked_q, dut.b_valid_q, dut.c_valid_q, dut.d_valid_q, dut.e_valid_q,
               dut.fetch_busy, dut.u_fetch.busy_q, dut.u_fetch.r_valid_q, dut.u_fetch.rd_pend_q,
               dut.sqe_valid_o, dut.u_fetch.done_valid_o);
      $fatal(1, "tb_sqarb: busy after clear");
    end

    // Traffic again after the clear
    slverr_on = 1'b0;
    random_traffic(100, 1'b1, 30);
    settle_returns();
    check_inflight();
    fetch_en = 1'b0;
    repeat (100) @(negedge clk);
    if (busy) $fatal(1, "tb_sqarb: busy while idle");

    $display("tb_sqarb: %0d entries delivered, %0d fetches, %0d fetch errors, %0d overflows",
             delivered, ar_count, err_count, overflow_seen);
    if (err_count == 0) $fatal(1, "tb_sqarb: no fetch error was injected");
    $display("TEST PASSED");
    $finish;
  end

endmodule
