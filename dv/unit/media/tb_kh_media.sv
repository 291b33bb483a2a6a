// kh_media unit testbench

module tb_kh_media;
  import kh_pkg::*;

  localparam kh_cfg_t Cfg = kh_pkg::KhCfg;
  localparam int unsigned Slots = Cfg.slots;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned OpenCap = Cfg.rd_slot_cap - Cfg.walker_reserve;
  localparam int unsigned Walkers = Cfg.walkers;
  localparam int unsigned RdCtxCap = 24;
  // Chunks that kh_media counts as taken by port 1 and not yet freed
  localparam int HostReadSlack = 4;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic clr_i = 1'b0;
  always #1 clk_i = ~clk_i;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic busy;
  logic cancel_wake;
  kh_pm_ctl_t pm_ctl;
  logic [Cfg.num_tags-1:0] cancel;
  kh_media_job_t job;
  logic job_valid;
  logic job_ready;
  logic [2:0] job_room;
  kh_walker_bind_t wbind;
  logic bind_valid;
  logic bind_ready;
  kh_rd_chunk_t rd_chunk;
  logic rd_chunk_valid;
  logic rd_chunk_ready;
  logic host_read;
  kh_slot_fill_t fill;
  logic fill_valid;
  logic fill_ready;
  kh_slot_req_t slot_req;
  logic slot_req_valid;
  logic slot_req_ready;
  kh_slot_rsp_t slot_rsp;
  logic slot_rsp_valid;
  logic slot_rsp_ready;
  logic [MediaW-1:0] mreq_tdata;
  logic mreq_tlast;
  logic mreq_tvalid;
  logic mreq_tready;
  logic [MediaW-1:0] msts_tdata;
  logic msts_tlast;
  logic msts_tvalid;
  logic msts_tready;
  kh_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  kh_rb_req_t rb_req;
  kh_rb_rsp_t rb_rsp;
  logic irq;
  logic fill_idle;

  kh_media #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clr_i              (clr_i),
      .busy_o             (busy),
      .wake_i             (cancel_wake),
      .pm_ctl_i           (pm_ctl),
      .cancel_i           (cancel),
      .media_job_i        (job),
      .media_job_valid_i  (job_valid),
      .media_job_ready_o  (job_ready),
      .media_room_o       (job_room),
      .walker_bind_i      (wbind),
      .walker_bind_valid_i(bind_valid),
      .walker_bind_ready_o(bind_ready),
      .rd_chunk_o         (rd_chunk),
      .rd_chunk_valid_o   (rd_chunk_valid),
      .rd_chunk_ready_i   (rd_chunk_ready),
      .rd_chunk_room_i    ('1),
      .host_read_i        (host_read),
      .fill_i             (fill),
      .fill_valid_i       (fill_valid),
      .fill_ready_o       (fill_ready),
      .slot_req_o         (slot_req),
      .slot_req_valid_o   (slot_req_valid),
      .slot_req_ready_i   (slot_req_ready),
      .slot_rsp_i         (slot_rsp),
      .slot_rsp_valid_i   (slot_rsp_valid),
      .slot_rsp_ready_o   (slot_rsp_ready),
      .mreq_tdata_o       (mreq_tdata),
      .mreq_tlast_o       (mreq_tlast),
      .mreq_tvalid_o      (mreq_tvalid),
      .mreq_tready_i      (mreq_tready),
      .msts_tdata_i       (msts_tdata),
      .msts_tlast_i       (msts_tlast),
      .msts_tvalid_i      (msts_tvalid),
      .msts_tready_o      (msts_tready),
      .evt_o              (evt),
      .evt_valid_o        (evt_valid),
      .evt_ready_i        (evt_ready),
      .rb_req_i           (rb_req),
      .rb_rsp_o           (rb_rsp),
      .irq_o              (irq),
      .fill_idle_o        (fill_idle)
  );

  longint cycle;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // --------------------------------------------------------------------------
  // Reference model of the commands
  // --------------------------------------------------------------------------

  typedef struct {
    bit active;
    kh_media_job_t job;
    int chunks;
    bit bound;
    int walker;
    bit cancelled;
    int req_seen;
    int sts_seen;
    int next_deliver;
    bit c0_seen;
    bit err_seen;
    bit err_any;
    kh_status_t first_err;
    bit done_seen;
    int slot_of[int];
    bit ready_of[int];
    bit chunk_req[int];
    int allocs;
    int delivered;
    int fills_sent;
  } cmd_t;

  cmd_t cmds[Cfg.num_tags];

  // Wake the unit as kh_nvme does: while a cancelled command waits for its media
  // phase, and for one full cancel scan after each cancel
  longint last_cancel = -100;

  always_comb begin
    cancel_wake = (cycle - last_cancel) <= 9;
    for (int t = 0; t < Cfg.num_tags; t++) begin
      if (cmds[t].active && cmds[t].cancelled && !cmds[t].done_seen) cancel_wake = 1'b1;
    end
  end

  function automatic void clear_cmd(int t);
    cmds[t].active = 1'b0;
    cmds[t].job = '0;
    cmds[t].chunks = 0;
    cmds[t].bound = 1'b0;
    cmds[t].walker = 0;
    cmds[t].cancelled = 1'b0;
    cmds[t].req_seen = 0;
    cmds[t].sts_seen = 0;
    cmds[t].next_deliver = 0;
    cmds[t].c0_seen = 1'b0;
    cmds[t].err_seen = 1'b0;
    cmds[t].err_any = 1'b0;
    cmds[t].first_err = '0;
    cmds[t].done_seen = 1'b0;
    cmds[t].slot_of.delete();
    cmds[t].ready_of.delete();
    cmds[t].chunk_req.delete();
    cmds[t].allocs = 0;
    cmds[t].delivered = 0;
    cmds[t].fills_sent = 0;
  endfunction

  // Slot pool standing in for kh_buf
  typedef enum int {
    PFree,
    PRdMedia,
    PRdReady,
    PWr,
    PDelivered
  } pstate_e;

  pstate_e pool[Slots];
  int pool_tag[Slots];
  int rd_count;
  int wr_count;

  function automatic int pool_take(pstate_e st, int tag);
    for (int s = 0; s < Slots; s++) begin
      int k;
      k = (s * 37 + 11) % Slots;
      if (pool[k] == PFree) begin
        pool[k] = st;
        pool_tag[k] = tag;
        if (st == PRdMedia) rd_count++;
        if (st == PWr) wr_count++;
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int free_count();
    int n;
    n = 0;
    for (int s = 0; s < Slots; s++) if (pool[s] == PFree) n++;
    return n;
  endfunction

  function automatic void pool_free(int s);
    if (pool[s] == PRdMedia || pool[s] == PRdReady || pool[s] == PDelivered) rd_count--;
    if (pool[s] == PWr) wr_count--;
    pool[s] = PFree;
  endfunction

  function automatic kh_status_t expect_status(kh_media_code_e code);
    kh_status_t st;
    st = '0;
    case (code)
      MediaWriteFault: begin
        st.sct = 3'h2;
        st.sc  = 8'h80;
      end
      MediaUnrecoveredRead: begin
        st.sct = 3'h2;
        st.sc  = 8'h81;
      end
      MediaDeallocated: begin
        st.sct = 3'h2;
        st.sc  = 8'h87;
      end
      MediaAccessDenied: begin
        st.sct = 3'h2;
        st.sc  = 8'h86;
      end
      default: begin
        st.sct = 3'h0;
        st.sc  = 8'h06;
      end
    endcase
    return st;
  endfunction

  // --------------------------------------------------------------------------
  // Backpressure and knobs
  // --------------------------------------------------------------------------

  int rd_chunk_pct = 100;

  // Rate mode: the host side takes one 4 KiB chunk per 128 cycles, and a
  // delivered slot drains for 128 cycles before it is freed
  bit rate_mode;
  longint host_free_at;
  longint drain_done_at[Slots];
  int evt_pct = 100;
  int mreq_pct = 100;
  int slot_req_pct = 100;
  int err_pct = 0;
  int lat_min = 20;
  int lat_max = 200;
  bit hold_rsp;
  int allocs_seen;
  int alloc_log[$];

  // Walker model: a stopped walker takes no more chunks, as the real one after its drop phase
  bit walker_stop;

  always @(negedge clk_i) begin
    rd_chunk_ready <= !walker_stop && (rate_mode ? (cycle >= host_free_at) : ($urandom_range(
        99
    ) < rd_chunk_pct));
    evt_ready <= ($urandom_range(99) < evt_pct);
    mreq_tready <= ($urandom_range(99) < mreq_pct);
    slot_req_ready <= ($urandom_range(99) < slot_req_pct);
  end

  // --------------------------------------------------------------------------
  // kh_buf stand-in: slot operations
  // --------------------------------------------------------------------------

  typedef struct {
    int tag;
    bit walker;
  } alloc_t;

  alloc_t alloc_q[$];
  int set_ready_log[$];

  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && slot_req_valid && slot_req_ready) begin
      int s;
      int t;
      s = int'(slot_req.slot);
      t = int'(slot_req.tag);
      case (slot_req.op)
        SlotAllocRead: begin
          if (!cmds[t].active) $fatal(1, "allocation for tag %0d without a command", t);
          if (slot_req.has_walker && !cmds[t].bound)
            $fatal(1, "allocation for tag %0d claims a walker it does not hold", t);
          if (!slot_req.has_walker && cmds[t].allocs != 0)
            $fatal(1, "allocation %0d of tag %0d without a walker, only chunk 0 may be", cmds[t].allocs,
                   t);
          if (!slot_req.has_walker && rd_count >= int'(OpenCap))
            $fatal(1, "allocation of tag %0d without a walker sent with %0d read slots in use", t,
                   rd_count);
          alloc_q.push_back('{tag: t, walker: slot_req.has_walker});
          alloc_log.push_back(t);
          cmds[t].allocs++;
          allocs_seen++;
        end
        SlotSetReady: begin
          if (pool[s] != PRdMedia) $fatal(1, "set-ready of slot %0d in state %0d", s, pool[s]);
          pool[s] = PRdReady;
          set_ready_log.push_back(s);
        end
        default: begin
          if (pool[s] == PFree || pool[s] == PDelivered)
            $fatal(1, "free of slot %0d in state %s", s, pool[s].name());
          if (pool_tag[s] != t)
            $fatal(1, "free of slot %0d names tag %0d, owner %0d", s, t, pool_tag[s]);
          pool_free(s);
        end
      endcase
    end
  end

  // Answer allocations in order under the class caps
  initial begin
    forever begin
      alloc_t a;
      int s;
      @(negedge clk_i);
      slot_rsp_valid = 1'b0;
      if (!rst_ni || clr_i || alloc_q.size() == 0 || hold_rsp) continue;
      a = alloc_q[0];
      // kh_media offers a Read without a walker only when the buffer can grant it
      if (!a.walker && (rd_count >= int'(OpenCap) || free_count() == 0))
        $fatal(1, "allocation of tag %0d without a walker waits: %0d read slots, %0d free", a.tag,
               rd_count, free_count());
      if (rd_count >= Cfg.rd_slot_cap) continue;
      if (!rate_mode && $urandom_range(99) < 30) continue;
      s = pool_take(PRdMedia, a.tag);
      if (s < 0) continue;
      void'(alloc_q.pop_front());
      slot_rsp.slot  = SlotW'(s);
      slot_rsp_valid = 1'b1;
      @(posedge clk_i);
      while (!slot_rsp_ready && rst_ni && !clr_i) @(posedge clk_i);
    end
  end

  // --------------------------------------------------------------------------
  // Back-end model: request stream in, status out of order
  // --------------------------------------------------------------------------

  typedef struct {
    longint due;
    kh_media_sts_t sts;
  } pending_t;

  pending_t pending[$];
  logic [MediaW-1:0] beat0;
  bit have_beat0;
  int reqs_seen;
  bit offered;

  function automatic void check_request(kh_media_req_t r);
    int t;
    int k;
    int bpc;
    int total;
    longint exp_lba;
    int exp_nb;
    t = int'(r.tag);
    if (r.tag >= 16'(Cfg.num_tags) || !cmds[t].active) $fatal(1, "request for idle tag %0d", t);
    if (cmds[t].done_seen) $fatal(1, "request for tag %0d after its done event", t);
    if (r.opcode != cmds[t].job.opcode) $fatal(1, "request opcode %02h for tag %0d", r.opcode, t);
    if (r.ns != 8'(cmds[t].job.ns)) $fatal(1, "request namespace");
    if (r.flags.fua != cmds[t].job.fua || r.flags.dealloc != cmds[t].job.dealloc)
      $fatal(1, "request flags for tag %0d", t);
    bpc = cmds[t].job.fmt.lbads_4k ? 1 : 8;
    total = int'(cmds[t].job.nlb) + 1;
    k = int'(r.chunk);
    case (r.opcode)
      OpcRead, OpcWrite: begin
        if (k >= cmds[t].chunks) $fatal(1, "chunk %0d beyond the command", k);
        if (cmds[t].chunk_req.exists(k)) $fatal(1, "chunk %0d of tag %0d issued twice", k, t);
        cmds[t].chunk_req[k] = 1'b1;
        exp_lba = longint'(cmds[t].job.slba) + longint'(k * bpc);
        exp_nb = (total - k * bpc < bpc) ? total - k * bpc : bpc;
        if (r.flags.last_chunk != (k == cmds[t].chunks - 1)) $fatal(1, "last-chunk flag");
        if (r.opcode == OpcRead) begin
          if (pool[r.slot] != PRdMedia || pool_tag[r.slot] != t)
            $fatal(1, "read request names slot %0d not allocated to tag %0d", r.slot, t);
          cmds[t].slot_of[k] = int'(r.slot);
        end else if (pool[r.slot] != PWr || pool_tag[r.slot] != t) begin
          $fatal(1, "write request names slot %0d not filled for tag %0d", r.slot, t);
        end
        if (Cfg.pi_en && (cmds[t].job.fmt.pi_type == 2'd1 || cmds[t].job.fmt.pi_type == 2'd2)) begin
          if (r.ref_tag != cmds[t].job.ref_tag + 32'(k * bpc)) $fatal(1, "chunk reference tag");
        end
      end
      default: begin
        if (cmds[t].req_seen != 0) $fatal(1, "second request for a one-request command");
        exp_lba = longint'(cmds[t].job.slba);
        exp_nb  = (r.opcode == OpcFlush) ? 0 : total;
        if (!r.flags.last_chunk) $fatal(1, "last-chunk flag on a one-request command");
        if (r.opcode == OpcDsm && (pool[r.slot] != PWr || pool_tag[r.slot] != t))
          $fatal(1, "DSM request names slot %0d not filled for tag %0d", r.slot, t);
        if (Cfg.pi_en && r.opcode == OpcWriteZeroes) begin
          if (r.ref_tag != cmds[t].job.ref_tag || r.app_tag != cmds[t].job.app_tag ||
              r.app_mask != cmds[t].job.app_mask ||
              r.flags.pi_check != (cmds[t].job.fmt.pi_type != 0))
            $fatal(1, "Write Zeroes PI seeds");
        end
      end
    endcase
    if (r.lba != 64'(exp_lba) || r.nblocks != 32'(exp_nb))
      $fatal(
          1,
          "tag %0d chunk %0d: lba %0h nblocks %0d, expected %0h %0d",
          t,
          k,
          r.lba,
          r.nblocks,
          exp_lba,
          exp_nb
      );
    cmds[t].req_seen++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && mreq_tvalid && !mreq_tlast && !offered) begin
      kh_media_req_t peek;
      peek[MediaW-1:0] = mreq_tdata;
      if (cancel[peek.tag[TagW-1:0]]) $fatal(1, "request offered for cancelled tag %0d", peek.tag);
      if (pm_ctl.drain) $fatal(1, "request offered during a drain");
    end
    if (rst_ni && !clr_i) offered <= mreq_tvalid && !mreq_tready && !mreq_tlast;
    if (rst_ni && !clr_i && mreq_tvalid && mreq_tready) begin
      if (!have_beat0) begin
        if (mreq_tlast) $fatal(1, "tlast on the first request beat");
        beat0 = mreq_tdata;
        have_beat0 = 1'b1;
      end else begin
        kh_media_req_t  r;
        kh_media_sts_t  s;
        kh_media_code_e code;
        if (!mreq_tlast) $fatal(1, "no tlast on the second request beat");
        r = {mreq_tdata, beat0};
        have_beat0 = 1'b0;
        check_request(r);
        reqs_seen++;
        code = MediaOk;
        if ($urandom_range(99) < err_pct) begin
          code = kh_media_code_e'($urandom_range(1, 6) == 6 ? 8'h77 : 8'($urandom_range(1, 5)));
        end
        s = '0;
        s.tag = r.tag;
        s.chunk = r.chunk;
        s.slot = r.slot;
        s.code = code;
        pending.push_back('{due: cycle + longint'($urandom_range(lat_min, lat_max)), sts: s});
      end
    end
  end

  // Return statuses when due, in any order
  initial begin
    forever begin
      int pick;
      @(negedge clk_i);
      msts_tvalid = 1'b0;
      if (!rst_ni || clr_i || pending.size() == 0) continue;
      pick = -1;
      foreach (pending[i]) begin
        if (pending[i].due <= cycle && (pick < 0 || $urandom_range(1) == 1)) pick = i;
      end
      if (pick < 0) continue;
      msts_tdata  = pending[pick].sts;
      msts_tlast  = 1'b1;
      msts_tvalid = 1'b1;
      pending.delete(pick);
      @(posedge clk_i);
      while (!msts_tready && rst_ni && !clr_i) @(posedge clk_i);
    end
  end

  // Statuses as the DUT takes them
  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && msts_tvalid && msts_tready) begin
      kh_media_sts_t s;
      int t;
      s = kh_media_sts_t'(msts_tdata);
      t = int'(s.tag);
      cmds[t].sts_seen++;
      if (s.code != MediaOk && !cmds[t].err_any) begin
        cmds[t].err_any   = 1'b1;
        cmds[t].err_seen  = 1'b1;
        cmds[t].first_err = expect_status(s.code);
      end
      if (cmds[t].job.opcode == OpcRead && s.code == MediaOk)
        cmds[t].ready_of[int'(s.chunk)] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Chunk delivery and events
  // --------------------------------------------------------------------------

  int delivered_total;

  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && rd_chunk_valid && rd_chunk_ready) begin
      int t;
      int k;
      int s;
      t = int'(rd_chunk.tag);
      k = int'(rd_chunk.chunk);
      s = int'(rd_chunk.slot);
      if (!cmds[t].active || !cmds[t].bound) $fatal(1, "chunk for tag %0d without a walker", t);
      if (int'(rd_chunk.walker) != cmds[t].walker) $fatal(1, "chunk to the wrong walker");
      if (k != cmds[t].next_deliver)
        $fatal(1, "tag %0d: chunk %0d delivered, expected %0d", t, k, cmds[t].next_deliver);
      if (!cmds[t].slot_of.exists(k) || cmds[t].slot_of[k] != s)
        $fatal(1, "tag %0d chunk %0d delivered with slot %0d", t, k, s);
      if (!cmds[t].ready_of.exists(k) || pool[s] != PRdReady)
        $fatal(1, "tag %0d chunk %0d delivered before it was ready", t, k);
      if (rd_chunk.last_chunk != (k == cmds[t].chunks - 1)) $fatal(1, "delivery last flag");
      pool[s] = PDelivered;
      drain_done_at[s] = cycle + 128;
      host_free_at = cycle + 128;
      cmds[t].next_deliver++;
      cmds[t].delivered++;
      delivered_total++;
    end
  end

  // Chunks handed to the walker are read and freed later, one per cycle, as port 1 would. The
  // chunk read is reported to kh_media in the cycle after the slot is freed. A held port 1 takes
  // nothing, so that the slots delivered to walkers stay in the read class.
  bit port1_hold;

  initial begin
    host_read = 1'b0;
    forever begin
      bit freed;
      @(posedge clk_i);
      freed = 1'b0;
      if (rst_ni && !clr_i && !port1_hold) begin
        for (int s = 0; s < Slots; s++) begin
          if (!freed && pool[s] == PDelivered && (rate_mode ? cycle >= drain_done_at[s] :
                                                     $urandom_range(99) < 5)) begin
            pool[s] = PRdReady;
            pool_free(s);
            freed = 1'b1;
          end
        end
      end
      host_read <= freed;
    end
  end

  int done_total;

  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && evt_valid && evt_ready) begin
      int t;
      t = int'(evt.tag);
      if (!cmds[t].active) $fatal(1, "event for idle tag %0d", t);
      case (evt.kind)
        EvChunk0Ready: begin
          if (cmds[t].job.opcode != OpcRead || cmds[t].c0_seen)
            $fatal(1, "chunk-0 event for tag %0d", t);
          if (!cmds[t].ready_of.exists(0)) $fatal(1, "chunk-0 event before chunk 0 was ready");
          cmds[t].c0_seen = 1'b1;
        end
        EvError: begin
          if (!cmds[t].err_seen) $fatal(1, "error event for tag %0d without a media error", t);
          if (evt.status != cmds[t].first_err)
            $fatal(1, "tag %0d error status %0h, expected %0h", t, evt.status, cmds[t].first_err);
          cmds[t].err_seen = 1'b0;
        end
        EvMediaDone: begin
          if (cmds[t].done_seen) $fatal(1, "second done event for tag %0d", t);
          if (cmds[t].err_seen) $fatal(1, "done event for tag %0d before its error event", t);
          if (cmds[t].job.opcode == OpcRead && !cmds[t].cancelled && !cmds[t].err_any &&
              !cmds[t].c0_seen)
            $fatal(1, "done event for read tag %0d before its chunk-0 event", t);
          if (cmds[t].sts_seen != cmds[t].req_seen)
            $fatal(
                1,
                "done for tag %0d with %0d requests and %0d statuses",
                t,
                cmds[t].req_seen,
                cmds[t].sts_seen
            );
          if (!cmds[t].cancelled && cmds[t].req_seen != expected_requests(t))
            $fatal(
                1,
                "done for tag %0d after %0d of %0d requests",
                t,
                cmds[t].req_seen,
                expected_requests(
                    t
                )
            );
          cmds[t].done_seen = 1'b1;
          done_total++;
        end
        default: $fatal(1, "unexpected event kind %0d", evt.kind);
      endcase
    end
  end

  function automatic int expected_requests(int t);
    if (cmds[t].job.opcode == OpcRead || cmds[t].job.opcode == OpcWrite) return cmds[t].chunks;
    return 1;
  endfunction

  // Lookahead: a read command holds at most the lookahead in slots
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int t = 0; t < Cfg.num_tags; t++) begin
        if (cmds[t].active && cmds[t].job.opcode == OpcRead &&
            cmds[t].allocs - cmds[t].delivered > int'(Cfg.rd_lookahead) && !cmds[t].cancelled)
          $fatal(1, "tag %0d holds %0d undelivered chunks", t, cmds[t].allocs - cmds[t].delivered);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  semaphore sem_job;
  bit job_cancelled;

  // Cancel bits change at the falling edge, like every other input
  task automatic set_cancel(int tag);
    @(negedge clk_i);
    cancel[tag] = 1'b1;
    cmds[tag].cancelled = 1'b1;
    last_cancel = cycle;
  endtask

  semaphore sem_bind;
  semaphore sem_fill;

  task automatic send_job(int tag, logic [7:0] opc, int nlb, bit lb4k, int pi_type);
    kh_media_job_t j;
    j = '0;
    j.tag = TagW'(tag);
    j.opcode = opc;
    j.ns = NsW'($urandom_range(0, 7));
    j.slba = {32'($urandom()), 32'($urandom())};
    j.nlb = NlbW'(nlb);
    j.fmt.lbads_4k = lb4k;
    j.fmt.ms8 = (pi_type != 0);
    j.fmt.pi_type = 2'(pi_type);
    j.fua = 1'($urandom_range(1));
    j.dealloc = (opc == OpcWriteZeroes) ? 1'($urandom_range(1)) : 1'b0;
    j.pract = 1'($urandom_range(1));
    j.ref_tag = $urandom();
    j.app_tag = 16'($urandom());
    j.app_mask = 16'($urandom());
    j.num_chunks = (opc == OpcRead || opc == OpcWrite) ?
        ChunkW'(lb4k ? nlb + 1 : (nlb + 8) / 8) : '0;
    clear_cmd(tag);
    cmds[tag].active = 1'b1;
    cmds[tag].job = j;
    cmds[tag].chunks = int'(j.num_chunks);
    cmds[tag].cancelled = job_cancelled;
    sem_job.get(1);
    @(negedge clk_i);
    cancel[tag] = job_cancelled;
    job = j;
    job_valid = 1'b1;
    @(posedge clk_i);
    while (!job_ready) @(posedge clk_i);
    @(negedge clk_i);
    job_valid = 1'b0;
    sem_job.put(1);
  endtask

  task automatic send_bind(int tag, int walker);
    cmds[tag].bound  = 1'b1;
    cmds[tag].walker = walker;
    sem_bind.get(1);
    @(negedge clk_i);
    wbind.tag = TagW'(tag);
    wbind.walker = WalkerW'(walker);
    bind_valid = 1'b1;
    @(posedge clk_i);
    while (!bind_ready) @(posedge clk_i);
    @(negedge clk_i);
    bind_valid = 1'b0;
    sem_bind.put(1);
  endtask

  // Fill a write slot as port 0 would, waiting for a slot under the cap. Only the
  // fill on the port holds a slot that kh_media has not seen, as in kh_buf.
  task automatic send_fill(int tag, int chunk);
    int s;
    sem_fill.get(1);
    s = -1;
    while (s < 0) begin
      if (wr_count < Cfg.wr_slot_cap) s = pool_take(PWr, tag);
      if (s < 0) @(posedge clk_i);
    end
    @(negedge clk_i);
    fill.tag = TagW'(tag);
    fill.chunk = ChunkW'(chunk);
    fill.slot = SlotW'(s);
    fill.last_chunk = (chunk == cmds[tag].chunks - 1);
    fill_valid = 1'b1;
    @(posedge clk_i);
    while (!fill_ready) @(posedge clk_i);
    cmds[tag].fills_sent++;
    @(negedge clk_i);
    fill_valid = 1'b0;
    sem_fill.put(1);
  endtask

  task automatic rb_read(logic [11:0] addr, output logic [31:0] rdata);
    @(negedge clk_i);
    rb_req.valid = 1'b1;
    rb_req.write = 1'b0;
    rb_req.addr  = addr;
    @(posedge clk_i);
    while (!rb_rsp.ready) @(posedge clk_i);
    @(negedge clk_i);
    rb_req.valid = 1'b0;
    @(posedge clk_i);
    while (!rb_rsp.rvalid) @(posedge clk_i);
    rdata = rb_rsp.rdata;
    if (rb_rsp.err) $fatal(1, "window read of %03h refused", addr);
  endtask

  // Wait until a command has its done event
  task automatic wait_done(int tag);
    int n;
    n = 0;
    while (!cmds[tag].done_seen) begin
      @(posedge clk_i);
      n++;
      if (n > 50000) $fatal(1, "tag %0d never reported done", tag);
    end
  endtask

  // Whole read: bind on chunk 0 ready, as kh_cmdctx and a walker would
  task automatic run_read(int tag, int nlb, bit lb4k, int walker, bit bind_early);
    send_job(tag, OpcRead, nlb, lb4k, $urandom_range(0, 3));
    if (bind_early) begin
      send_bind(tag, walker);
    end else begin
      while (!cmds[tag].c0_seen && cmds[tag].first_err == '0 && !cmds[tag].cancelled)
      @(posedge clk_i);
      if (cmds[tag].c0_seen) send_bind(tag, walker);
    end
  endtask

  task automatic run_write(int tag, int nlb, bit lb4k);
    int order[$];
    send_job(tag, OpcWrite, nlb, lb4k, $urandom_range(0, 3));
    for (int k = 0; k < cmds[tag].chunks; k++) order.push_back(k);
    order.shuffle();
    foreach (order[i]) send_fill(tag, order[i]);
  endtask

  task automatic run_dsm(int tag);
    send_job(tag, OpcDsm, $urandom_range(0, 255), 1'b0, 0);
    repeat ($urandom_range(5, 50)) @(posedge clk_i);
    send_fill(tag, 0);
  endtask

  // --------------------------------------------------------------------------
  // Reset and checks
  // --------------------------------------------------------------------------

  task automatic drive_idle();
    job_valid = 1'b0;
    job = '0;
    bind_valid = 1'b0;
    wbind = '0;
    fill_valid = 1'b0;
    fill = '0;
    slot_rsp_valid = 1'b0;
    slot_rsp = '0;
    msts_tvalid = 1'b0;
    msts_tdata = '0;
    msts_tlast = 1'b0;
    rb_req = '0;
    pm_ctl = '0;
    cancel = '0;
    rate_mode = 1'b0;
  endtask

  task automatic model_reset();
    for (int t = 0; t < Cfg.num_tags; t++) clear_cmd(t);
    for (int s = 0; s < Slots; s++) pool[s] = PFree;
    rd_count = 0;
    wr_count = 0;
    pending = {};
    alloc_q = {};
    alloc_log = {};
    have_beat0 = 1'b0;
    hold_rsp = 1'b0;
    walker_stop = 1'b0;
    port1_hold = 1'b0;
    job_cancelled = 1'b0;
    sem_job = new(1);
    sem_bind = new(1);
    sem_fill = new(1);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    model_reset();
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Every command done, every slot back, the unit idle
  task automatic check_quiet(string where);
    int n;
    n = 0;
    forever begin
      bit open;
      open = 1'b0;
      for (int t = 0; t < Cfg.num_tags; t++) begin
        if (cmds[t].active && !cmds[t].done_seen) open = 1'b1;
      end
      for (int s = 0; s < Slots; s++) begin
        if (pool[s] != PFree) open = 1'b1;
      end
      if (!open && pending.size() == 0) break;
      @(posedge clk_i);
      n++;
      if (n > 60000) begin
        for (int t = 0; t < Cfg.num_tags; t++) begin
          if (cmds[t].active && !cmds[t].done_seen)
            $display(
                "  tag %0d opc %0h: %0d req %0d sts %0d delivered of %0d, cancel %0d",
                t,
                cmds[t].job.opcode,
                cmds[t].req_seen,
                cmds[t].sts_seen,
                cmds[t].delivered,
                cmds[t].chunks,
                cmds[t].cancelled
            );
        end
        for (int s = 0; s < Slots; s++) begin
          if (pool[s] != PFree)
            $display("  slot %0d held in %s by %0d", s, pool[s].name(), pool_tag[s]);
        end
        $fatal(1, "%s: commands or slots left over", where);
      end
    end
    repeat (40) @(posedge clk_i);
    if (busy) $fatal(1, "%s: busy_o high with nothing to do", where);
    if (!fill_idle) $fatal(1, "%s: fill_idle_o low with no fill queued", where);
    for (int t = 0; t < Cfg.num_tags; t++) cmds[t].active = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_basic();
    logic [31:0] v;
    run_read(1, 63, 1'b0, 2, 1'b0);
    run_read(2, 7, 1'b1, 1, 1'b1);
    run_write(3, 100, 1'b0);
    send_job(4, OpcFlush, 0, 1'b0, 0);
    send_job(5, OpcWriteZeroes, 3000, 1'b0, 1);
    run_dsm(6);
    check_quiet("basic");
    rb_read(12'h004, v);
    if (v != 32'(reqs_seen)) $fatal(1, "request counter %0d, testbench saw %0d", v, reqs_seen);
    $display("[%0d] read, write, Flush, Write Zeroes and DSM: ok", cycle);
  endtask

  // Chunk order is kept although statuses return in any order
  task automatic test_lookahead_order();
    lat_min = 50;
    lat_max = 900;
    fork
      run_read(10, 32 * 8 - 1, 1'b0, 0, 1'b1);
      run_read(11, 20, 1'b1, 1, 1'b0);
      run_read(12, 8 * 8 - 5, 1'b0, 3, 1'b0);
    join
    check_quiet("lookahead");
    lat_min = 20;
    lat_max = 200;
    $display("[%0d] lookahead and in-order delivery with out-of-order status: ok", cycle);
  endtask

  // A command holding a walker gets slots first
  task automatic test_walker_priority();
    int got_b;
    hold_rsp = 1'b1;
    send_job(20, OpcRead, 16 * 8 - 1, 1'b0, 0);
    send_job(21, OpcRead, 16 * 8 - 1, 1'b0, 0);
    send_bind(21, 2);
    repeat (50) @(posedge clk_i);
    alloc_log = {};
    hold_rsp  = 1'b0;
    while (alloc_log.size() < 9) @(posedge clk_i);
    got_b = 0;
    foreach (alloc_log[i]) if (i < 9 && alloc_log[i] == 21) got_b++;
    if (got_b < 7) $fatal(1, "walker command got %0d of the first 9 allocations", got_b);
    while (!cmds[20].c0_seen) @(posedge clk_i);
    send_bind(20, 1);
    check_quiet("walker priority");
    $display("[%0d] walker priority: %0d of 9 allocations went to the bound command", cycle, got_b);
  endtask

  // Errors map to NVMe status, first one reported, done still follows
  task automatic test_errors();
    err_pct = 30;
    for (int i = 0; i < 12; i++) begin
      fork
        run_read(30 + i, 8 * $urandom_range(1, 6) - 1, 1'b0, i % 4, 1'b1);
        run_write(50 + i, $urandom_range(0, 40), 1'b0);
      join
    end
    repeat (2000) @(posedge clk_i);
    // A read with an error never delivers past it, so cancel it as kh_cmdctx would
    for (int t = 30; t < 42; t++) begin
      if (!cmds[t].done_seen || cmds[t].delivered < cmds[t].chunks) set_cancel(t);
    end
    check_quiet("errors");
    err_pct = 0;
    $display("[%0d] error mapping and first-error events: ok", cycle);
  endtask

  // A cancelled Write frees slots waiting behind a held request stream
  task automatic test_cancel_backpressure();
    logic [31:0] v;
    mreq_pct = 0;
    send_job(70, OpcWrite, 8 * 6 - 1, 1'b0, 0);
    for (int k = 0; k < 6; k++) send_fill(70, k);
    repeat (40) @(posedge clk_i);
    if (wr_count != 6) $fatal(1, "write slots held %0d", wr_count);
    set_cancel(70);
    repeat (40) @(posedge clk_i);
    mreq_pct = 100;
    wait_done(70);
    if (cmds[70].req_seen > 1) $fatal(1, "%0d requests issued after the cancel", cmds[70].req_seen);
    check_quiet("cancel with backpressure");

    // A cancelled Read frees its READY slots and allocates no more
    send_job(71, OpcRead, 8 * 20 - 1, 1'b0, 0);
    while (!cmds[71].c0_seen) @(posedge clk_i);
    repeat (400) @(posedge clk_i);
    set_cancel(71);
    wait_done(71);
    if (cmds[71].allocs > int'(Cfg.rd_lookahead) + 1)
      $fatal(1, "cancelled read allocated %0d slots", cmds[71].allocs);
    check_quiet("cancel read");

    // Cancel before any slot and before the job itself
    job_cancelled = 1'b1;
    send_job(72, OpcRead, 8 * 4 - 1, 1'b0, 0);
    job_cancelled = 1'b0;
    wait_done(72);
    if (cmds[72].req_seen != 0) $fatal(1, "request for a command cancelled from the start");
    check_quiet("cancel early");
    rb_read(12'h01c, v);
    if (v != 0) $fatal(1, "outstanding counter %0d at rest", v);
    $display("[%0d] cancel drain frees unissued and READY slots: ok", cycle);
  endtask

  // A drain offers no new request and lets busy fall once sent requests
  // have their status, then the clear from kh_pm empties the unit
  task automatic test_drain();
    int n;
    lat_min = 200;
    lat_max = 600;
    send_job(80, OpcRead, 8 * 30 - 1, 1'b0, 0);
    run_write(81, 8 * 10 - 1, 1'b0);
    while (!cmds[80].c0_seen) @(posedge clk_i);
    @(negedge clk_i);
    pm_ctl.drain = 1'b1;
    n = 0;
    while (busy || pending.size() != 0) begin
      @(posedge clk_i);
      n++;
      if (n > 5000) $fatal(1, "busy_o stays high in a drain");
    end
    if (dut.outstanding_q != 0) $fatal(1, "busy_o fell with requests outstanding");
    @(negedge clk_i);
    clr_i = 1'b1;
    model_reset();
    @(negedge clk_i);
    clr_i = 1'b0;
    pm_ctl.drain = 1'b0;
    lat_min = 20;
    lat_max = 200;
    send_job(82, OpcFlush, 0, 1'b0, 0);
    check_quiet("drain");
    $display("[%0d] drain and clear: ok", cycle);
  endtask

  // Drain with the request stream held: the issue queue is full of slot
  // answers and fills, the fill queue is full, more fills wait, a cancelled
  // Write sits in the issue queue and a Write sends fills without its job.
  // Every fill must still be taken and freed, and busy must fall.
  task automatic test_drain_fills();
    int n;
    int reqs_before;
    int fills_total;
    logic [31:0] stray_before;
    logic [31:0] stray_after;
    lat_min  = 100;
    lat_max  = 300;
    mreq_pct = 0;
    send_job(85, OpcWrite, 8 * 3 - 1, 1'b0, 0);
    for (int k = 0; k < 3; k++) send_fill(85, k);
    send_job(86, OpcRead, 8 * 10 - 1, 1'b0, 0);
    send_job(87, OpcWrite, 8 * 12 - 1, 1'b0, 0);
    fork
      for (int k = 0; k < 12; k++) send_fill(87, k);
    join_none
    repeat (400) @(posedge clk_i);
    if (dut.u_fill.fill_count != 3'd4 || cmds[87].fills_sent == 12)
      $fatal(
          1,
          "fill queue holds %0d with %0d of 12 fills taken, so the case was not reached",
          dut.u_fill.fill_count,
          cmds[87].fills_sent
      );
    rb_read(12'h010, stray_before);

    // Fills of a Write whose job never arrives
    cmds[88].chunks = 6;
    fork
      for (int k = 0; k < 6; k++) send_fill(88, k);
    join_none

    @(negedge clk_i);
    cancel[85] = 1'b1;
    cmds[85].cancelled = 1'b1;
    pm_ctl.drain = 1'b1;
    reqs_before = reqs_seen;
    repeat (300) @(posedge clk_i);
    if (!mreq_tvalid || mreq_tlast) $fatal(1, "the request offered before the drain was withdrawn");
    mreq_pct = 100;
    n = 0;
    fills_total = 0;
    while (busy || pending.size() != 0 || fills_total != 3 + 12 + 6) begin
      @(posedge clk_i);
      n++;
      fills_total = cmds[85].fills_sent + cmds[87].fills_sent + cmds[88].fills_sent;
      if (n > 5000)
        $fatal(
            1,
            "drain with fills held: %0d of 21 fills taken, busy_o %0d, %0d statuses due",
            fills_total,
            busy,
            pending.size()
        );
    end
    $display("[%0d] drain with fills held ended %0d cycles after it began", cycle, n + 300);
    if (reqs_seen - reqs_before > 1)
      $fatal(
          1, "%0d requests sent in a drain, only the offered one may go", reqs_seen - reqs_before
      );
    if (dut.outstanding_q != 0) $fatal(1, "busy_o fell with requests outstanding");
    if (wr_count != 0) $fatal(1, "%0d write slots left after the drain", wr_count);
    for (int s = 0; s < Slots; s++) begin
      if (pool[s] == PRdMedia) $fatal(1, "read slot %0d left in MEDIA after the drain", s);
    end
    if (!cmds[85].done_seen) $fatal(1, "no done event for the cancelled Write in the drain");
    rb_read(12'h010, stray_after);
    if (stray_after != stray_before)
      $fatal(1, "STRAY moved from %08h to %08h in a drain", stray_before, stray_after);

    @(negedge clk_i);
    clr_i  = 1'b1;
    cancel = '0;
    model_reset();
    @(negedge clk_i);
    clr_i = 1'b0;
    pm_ctl.drain = 1'b0;
    lat_min = 20;
    lat_max = 200;
    run_write(89, 8 * 4 - 1, 1'b0);
    run_read(90, 8 * 4 - 1, 1'b0, 1, 1'b1);
    check_quiet("drain with fills held");
    $display("[%0d] drain with fills held and a cancelled Write queued: ok", cycle);
  endtask

  // A request offered before a drain and held by the back end is the only
  // work left, and busy must stay high until it is sent and has its status
  task automatic test_drain_offered();
    int n;
    mreq_pct = 0;
    send_job(91, OpcWrite, 8 * 2 - 1, 1'b0, 0);
    for (int k = 0; k < 2; k++) send_fill(91, k);
    repeat (100) @(posedge clk_i);
    if (!mreq_tvalid) $fatal(1, "no request offered before the drain");
    @(negedge clk_i);
    pm_ctl.drain = 1'b1;
    repeat (300) @(posedge clk_i);
    if (!mreq_tvalid || mreq_tlast || !busy)
      $fatal(
          1,
          "offered request in a drain: tvalid %0d, tlast %0d, busy_o %0d",
          mreq_tvalid,
          mreq_tlast,
          busy
      );
    mreq_pct = 100;
    n = 0;
    while (busy || pending.size() != 0) begin
      @(posedge clk_i);
      n++;
      if (n > 5000) $fatal(1, "busy_o stays high after the offered request was released");
    end
    if (cmds[91].req_seen != 1 || cmds[91].sts_seen != 1)
      $fatal(
          1,
          "%0d requests and %0d statuses in the drain, expected 1 each",
          cmds[91].req_seen,
          cmds[91].sts_seen
      );
    if (wr_count != 0) $fatal(1, "%0d write slots left after the drain", wr_count);
    @(negedge clk_i);
    clr_i = 1'b1;
    model_reset();
    @(negedge clk_i);
    clr_i = 1'b0;
    pm_ctl.drain = 1'b0;
    send_job(92, OpcFlush, 0, 1'b0, 0);
    check_quiet("drain with a request offered");
    $display("[%0d] drain waits for the request offered before it: ok", cycle);
  endtask

  // Start a drain, and stop the walker model a few cycles later as a real walker
  // leaves its drop phase. Wait for busy to fall with every read slot freed.
  task automatic drain_walkers_stop(string where, int stop_after);
    int n;
    @(negedge clk_i);
    pm_ctl.drain = 1'b1;
    repeat (stop_after) @(posedge clk_i);
    @(negedge clk_i);
    walker_stop = 1'b1;
    n = 0;
    while (busy || pending.size() != 0 || alloc_q.size() != 0) begin
      @(posedge clk_i);
      n++;
      if (n > 20000) begin
        logic [31:0] held;
        rb_read(12'h020, held);
        $fatal(
            1,
            "%s: busy_o %0d, chunk offered %0d, %0d allocations waiting, %0d read slots in the pool, READ_SLOTS %0d",
            where, busy, rd_chunk_valid, alloc_q.size(), rd_count, held);
      end
    end
    $display("[%0d] %s: drain ended %0d cycles after the walkers stopped", cycle, where, n);
    if (rd_chunk_valid) $fatal(1, "%s: chunk still offered after the drain", where);
    if (dut.outstanding_q != 0) $fatal(1, "%s: busy_o fell with requests outstanding", where);
    for (int s = 0; s < Slots; s++) begin
      if (pool[s] == PRdMedia || pool[s] == PRdReady)
        $fatal(1, "%s: read slot %0d left in state %s after the drain", where, s, pool[s].name());
    end
    @(negedge clk_i);
    clr_i  = 1'b1;
    cancel = '0;
    model_reset();
    @(negedge clk_i);
    clr_i = 1'b0;
    pm_ctl.drain = 1'b0;
    lat_min = 20;
    lat_max = 200;
  endtask

  // Reads hold walkers with chunk statuses due when the drain begins. The walker
  // model stops taking chunks 8 cycles into the drain, and statuses that return
  // later must not leave a chunk offered or a READY slot behind.
  task automatic test_drain_walker_stop();
    int due;
    lat_min = 400;
    lat_max = 1200;
    rd_chunk_pct = 100;
    fork
      run_read(100, 8 * 40 - 1, 1'b0, 0, 1'b0);
      run_read(101, 8 * 40 - 1, 1'b0, 1, 1'b0);
      run_read(102, 8 * 40 - 1, 1'b0, 2, 1'b0);
    join
    while (cmds[100].delivered < 10) @(posedge clk_i);
    due = 0;
    foreach (pending[i])
      if (pending[i].sts.code == MediaOk && cmds[int'(pending[i].sts.tag)].bound) due++;
    if (due == 0) $fatal(1, "no chunk status due for a bound read, so the case was not reached");
    $display("[%0d] drain with %0d chunk statuses of bound reads due", cycle, due);
    drain_walkers_stop("drain with the walkers stopped", 8);
    run_read(103, 8 * 4 - 1, 1'b0, 1, 1'b0);
    check_quiet("drain with the walkers stopped");
    $display("[%0d] drain with chunks ready after the walkers stopped: ok", cycle);
  endtask

  // The read class is at its cap and an allocation of a command with a walker
  // waits there when the drain begins. A Read without a walker holds only its
  // chunk 0, so kh_media holds at most 4 x 8 + 20 = 52 read slots, and the cap of
  // 96 is reached only with chunks that walkers took and port 1 has not yet
  // freed. Port 1 is held here so that those stay in the class. The drain must
  // free the READY slots of every Read, the waiting chunk 0 slots among them, to
  // answer the allocation.
  task automatic test_drain_read_cap();
    logic [31:0] held;
    int max_held;
    int base;
    int n;
    lat_min = 20;
    lat_max = 60;
    rd_chunk_pct = 100;
    port1_hold = 1'b1;
    for (int t = 110; t < 110 + RdCtxCap - Walkers; t++) send_job(t, OpcRead, 8 * 16 - 1, 1'b0, 0);
    for (int t = 110; t < 110 + RdCtxCap - Walkers; t++) while (!cmds[t].c0_seen) @(posedge clk_i);
    for (int w = 0; w < Walkers; w++) begin
      send_job(140 + w, OpcRead, 8 * 64 - 1, 1'b0, 0);
      send_bind(140 + w, w);
    end
    // Leave the walker commands one chunk short of full windows at the cap
    base = delivered_total;
    while (delivered_total - base < int'(Cfg.rd_slot_cap) - int'(Cfg.rd_lookahead) * Walkers -
                                    (RdCtxCap - Walkers) + 1)
    @(posedge clk_i);
    rd_chunk_pct = 0;
    n = 0;
    while (!(rd_count == int'(Cfg.rd_slot_cap) && alloc_q.size() == 1 && alloc_q[0].walker)) begin
      @(posedge clk_i);
      n++;
      if (n > 20000)
        $fatal(1, "%0d read slots in the pool, %0d allocations waiting, so the case was not reached",
               rd_count, alloc_q.size());
    end
    repeat (100) @(posedge clk_i);
    rb_read(12'h020, held);
    max_held = int'(Cfg.rd_lookahead) * Walkers + RdCtxCap - Walkers;
    if (rd_count != int'(Cfg.rd_slot_cap) || int'(held) > max_held || alloc_q.size() != 1 ||
        !alloc_q[0].walker)
      $fatal(
          1,
          "%0d read slots in the pool, READ_SLOTS %0d (at most %0d), %0d allocations waiting",
          rd_count,
          held,
          max_held,
          alloc_q.size()
      );
    $display("[%0d] drain with %0d read slots in use, %0d held by kh_media, and an allocation waiting at the cap",
             cycle, rd_count, held);
    // A stopping walker still takes the chunk that was loaded before the drain.
    // Port 1 goes on only once the allocation is answered, so that only the
    // slots that kh_media frees in the drain can answer it.
    rd_chunk_pct = 100;
    fork
      begin
        while (!pm_ctl.drain) @(posedge clk_i);
        while (alloc_q.size() != 0) @(posedge clk_i);
        port1_hold = 1'b0;
      end
    join_none
    drain_walkers_stop("drain at the read cap", 8);
    send_job(123, OpcFlush, 0, 1'b0, 0);
    check_quiet("drain at the read cap");
    $display("[%0d] drain with an allocation waiting at the read cap: ok", cycle);
  endtask

  // A Read without a walker asks for its chunk 0 only while kh_buf's read class
  // is sure to be below the open limit, counting the chunks that a walker took
  // and port 1 has not yet read. Port 1 is held until a walker command has 84
  // chunks out, so that no such allocation may go, and a new Read must then wait
  // while the walker command still gets its allocations below the cap.
  task automatic test_unbound_hold();
    int allocs_before;
    int n;
    lat_min = 20;
    lat_max = 60;
    rd_chunk_pct = 100;
    port1_hold = 1'b1;
    send_job(150, OpcRead, 8 * 120 - 1, 1'b0, 0);
    send_bind(150, 0);
    while (cmds[150].delivered < int'(OpenCap) - HostReadSlack) @(posedge clk_i);
    send_job(151, OpcRead, 8 * 4 - 1, 1'b0, 0);
    allocs_before = cmds[150].allocs;
    repeat (400) @(posedge clk_i);
    if (cmds[151].allocs != 0)
      $fatal(1, "Read without a walker allocated with %0d chunks out at the walker", cmds[150].delivered);
    if (cmds[150].allocs == allocs_before) $fatal(1, "walker command got no allocation while the other Read waited");
    $display("[%0d] Read without a walker held back with %0d chunks out, walker command allocated %0d more",
             cycle, cmds[150].delivered, cmds[150].allocs - allocs_before);
    port1_hold = 1'b0;
    n = 0;
    while (!cmds[151].c0_seen) begin
      @(posedge clk_i);
      n++;
      if (n > 20000) $fatal(1, "Read without a walker never allocated after port 1 went on");
    end
    send_bind(151, 1);
    check_quiet("Read without a walker held back");
    $display("[%0d] chunk 0 allocation held back while walker chunks are out: ok", cycle);
  endtask

  // Write slots at their cap and four walker Reads with full windows take every
  // slot, so no allocation is waiting. The read class is far below the open
  // limit, but a Read without a walker must still not be offered, because it
  // would wait in kh_buf until a write status frees a slot, and the walker
  // allocations that follow would wait behind it.
  task automatic test_free_slots();
    int n;
    lat_min = 3000;
    lat_max = 3000;
    rd_chunk_pct = 0;
    for (int t = 160; t < 172; t++) begin
      fork
        automatic int tt = t;
        run_write(tt, 8 * 8 - 1, 1'b0);
      join_none
    end
    while (wr_count < int'(Cfg.wr_slot_cap)) @(posedge clk_i);
    for (int w = 0; w < Walkers; w++) begin
      send_job(172 + w, OpcRead, 8 * 20 - 1, 1'b0, 0);
      send_bind(172 + w, w);
    end
    n = 0;
    while (!(free_count() == 0 && alloc_q.size() == 0)) begin
      @(posedge clk_i);
      n++;
      if (n > 2000)
        $fatal(1, "%0d free slots, %0d allocations waiting, so the case was not reached",
               free_count(), alloc_q.size());
    end
    send_job(176, OpcRead, 7, 1'b0, 0);
    repeat (200) @(posedge clk_i);
    if (cmds[176].allocs != 0) $fatal(1, "Read without a walker offered with no free slot");
    $display("[%0d] no free slot, %0d read and %0d write slots, Read without a walker held back",
             cycle, rd_count, wr_count);
    while (cmds[176].allocs == 0) @(posedge clk_i);
    $display("[%0d] Read without a walker allocated after the writes freed slots", cycle);
    lat_min = 20;
    lat_max = 200;
    rd_chunk_pct = 100;
    while (!cmds[176].c0_seen) @(posedge clk_i);
    send_bind(176, 0);
    check_quiet("no free slot");
    $display("[%0d] Read without a walker held back while no slot is free: ok", cycle);
  endtask

  // A fill whose job has not arrived goes round the fill queue, so a fill of
  // another Write behind it is issued first
  task automatic test_fill_pass();
    int n;
    cmds[95].chunks = 1;
    send_job(96, OpcWrite, 7, 1'b0, 0);
    send_fill(95, 0);
    send_fill(96, 0);
    n = 0;
    while (cmds[96].req_seen == 0) begin
      @(posedge clk_i);
      n++;
      if (n > 2000) $fatal(1, "fill of tag 96 never passed the fill of tag 95 without its job");
    end
    if (dut.u_fill.fill_count != 3'd1)
      $fatal(1, "fill queue holds %0d, expected the fill of tag 95 alone", dut.u_fill.fill_count);
    $display("[%0d] fill of tag 96 issued past a fill whose job has not arrived", cycle);
    send_job(95, OpcWrite, 7, 1'b0, 0);
    wait_done(95);
    wait_done(96);
    check_quiet("fill pass");
    $display("[%0d] fill queue passes a fill without its job: ok", cycle);
  endtask

  // Random mix with backpressure everywhere
  int rnd_next_tag;

  task automatic random_mix(int cmds_n, int pct);
    rd_chunk_pct = pct;
    evt_pct = pct;
    mreq_pct = pct;
    slot_req_pct = pct;
    err_pct = 5;
    for (int i = 0; i < cmds_n; i++) begin
      int t;
      int kind;
      t = 100 + (rnd_next_tag++ % 300);
      kind = $urandom_range(0, 9);
      fork
        automatic int tt = t;
        automatic int kk = kind;
        begin
          if (kk < 5)
            run_read(tt, $urandom_range(0, 8 * 20), 1'($urandom_range(1)), $urandom_range(0, 3),
                     1'($urandom_range(1)));
          else if (kk < 8) run_write(tt, $urandom_range(0, 8 * 12), 1'($urandom_range(1)));
          else if (kk == 8)
            send_job(tt, (i % 2) ? OpcFlush : OpcWriteZeroes, $urandom_range(0, 60000), 1'b0,
                     $urandom_range(0, 3));
          else run_dsm(tt);
          // An errored read is cancelled as kh_cmdctx would
          if (cmds[tt].job.opcode == OpcRead) begin
            int n;
            n = 0;
            while (!cmds[tt].done_seen || cmds[tt].delivered < cmds[tt].chunks) begin
              @(posedge clk_i);
              n++;
              if (cmds[tt].first_err != '0 || n > 20000) begin
                set_cancel(tt);
                break;
              end
            end
          end
        end
      join_none
      repeat ($urandom_range(10, 120)) @(posedge clk_i);
    end
    wait fork;
    rd_chunk_pct = 100;
    evt_pct = 100;
    mreq_pct = 100;
    slot_req_pct = 100;
    err_pct = 0;
  endtask

  // Delivery rate against the host bus, with back-end latency of 1 to 4 us.
  // Commands bind one of four walkers after chunk 0 and hold it until their
  // last chunk is delivered.
  int walker_owner[4];

  task automatic rate_command(int tag, int nlb);
    int w;
    send_job(tag, OpcRead, nlb, 1'b0, 0);
    while (!cmds[tag].c0_seen) @(posedge clk_i);
    w = -1;
    while (w < 0) begin
      for (int i = 0; i < 4; i++) begin
        if (w < 0 && walker_owner[i] < 0) w = i;
      end
      if (w < 0) @(posedge clk_i);
    end
    walker_owner[w] = tag;
    send_bind(tag, w);
    while (cmds[tag].delivered < cmds[tag].chunks) @(posedge clk_i);
    walker_owner[w] = -1;
    wait_done(tag);
    while (cmds[tag].done_seen && cmds[tag].active) begin
      bit held;
      held = 1'b0;
      for (int s = 0; s < Slots; s++) if (pool[s] != PFree && pool_tag[s] == tag) held = 1'b1;
      if (!held) break;
      @(posedge clk_i);
    end
    cmds[tag].active = 1'b0;
  endtask

  task automatic test_rate(string name, int qd, int nlb, int target_pct);
    longint start;
    int base;
    int got;
    int window;
    int next;
    int inflight;
    real pct;
    window = 20000;
    rate_mode = 1'b1;
    host_free_at = 0;
    lat_min = 480;
    lat_max = 1920;
    for (int i = 0; i < 4; i++) walker_owner[i] = -1;
    next = 0;
    inflight = 0;
    start = -1;
    base = 0;
    fork
      begin
        forever begin
          int active_n;
          active_n = 0;
          for (int t = 200; t < 200 + qd; t++) if (cmds[t].active) active_n++;
          if (active_n < qd) begin
            int t;
            t = -1;
            for (int k = 200; k < 200 + qd; k++) if (t < 0 && !cmds[k].active) t = k;
            cmds[t].active = 1'b1;
            fork
              automatic int tt = t;
              rate_command(tt, nlb);
            join_none
          end
          @(posedge clk_i);
        end
      end
      begin
        repeat (8000) @(posedge clk_i);
        base  = delivered_total;
        start = cycle;
        repeat (window) @(posedge clk_i);
        got = delivered_total - base;
      end
    join_any
    disable fork;
    @(negedge clk_i);
    pct = 100.0 * real'(got) * 128.0 / real'(window);
    $display("[%0d] rate %s: %0d chunks in %0d cycles, host bus %.1f%% (target %0d%%)", cycle,
             name, got, window, pct, target_pct);
    if (pct < real'(target_pct)) $fatal(1, "rate %s below its target", name);
    apply_reset(3);
    rate_mode = 1'b0;
    lat_min   = 20;
    lat_max   = 200;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    rnd_next_tag = 0;
    drive_idle();
    model_reset();
    $display("tb_kh_media: pi_en %0d, seed %0d", Cfg.pi_en, seed);
    apply_reset(5);

    test_basic();
    test_lookahead_order();
    test_walker_priority();
    test_errors();
    test_cancel_backpressure();
    test_drain();
    test_drain_fills();
    test_drain_offered();
    test_drain_walker_stop();
    test_drain_read_cap();
    test_unbound_hold();
    test_free_slots();
    test_fill_pass();
    if ($test$plusargs("rate")) begin
      test_rate("sequential 128 KiB QD 32", 32, 255, 90);
      test_rate("random 4 KiB QD 128", 128, 7, 85);
    end

    random_mix(60, 70);
    check_quiet("random");
    $display("[%0d] random mix with backpressure: ok", cycle);

    // Reset in mid-traffic, then an access in the first cycle after it
    fork
      random_mix(200, 80);
      repeat (4000) @(posedge clk_i);
    join_any
    disable fork;
    apply_reset(3);
    begin
      logic [31:0] v;
      rb_read(12'h000, v);
      if (v != 0) $fatal(1, "contexts in use after reset: %08h", v);
    end
    send_job(7, OpcFlush, 0, 1'b0, 0);
    check_quiet("after reset");
    random_mix(30, 60);
    check_quiet("random after reset");
    $display("[%0d] reset in mid-traffic: ok", cycle);

    // Clear in mid-traffic
    fork
      random_mix(200, 80);
      repeat (3000) @(posedge clk_i);
    join_any
    disable fork;
    @(negedge clk_i);
    drive_idle();
    clr_i = 1'b1;
    model_reset();
    @(negedge clk_i);
    clr_i = 1'b0;
    random_mix(20, 90);
    check_quiet("after clear");
    $display("[%0d] clear in mid-traffic: ok", cycle);

    $display("tb_kh_media: %0d requests, %0d chunks delivered, %0d done events", reqs_seen,
             delivered_total, done_total);
    $display("TEST PASSED");
    $finish;
  end

endmodule
