// Top-level probes and cross-unit checks

module kh_nvme_probes
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg
) (
    input logic clk_i
);

  localparam int unsigned NumQ = Cfg.num_queues;

  // Keep the probes out of coverage, because they measure the design and are not part of it
  // verilator coverage_off

  // Chunk headers into port 0 and fills into kh_media never name an I/O tag that kh_cmdctx holds
  // free, so no tag is handed out again while data of its last use is still on the way
  kh_chunk_hdr_t p0_hdr;

  assign p0_hdr = kh_chunk_hdr_t'(kh_nvme.p0_beat.data[$bits(kh_chunk_hdr_t)-1:0]);

  assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n || kh_nvme.unit_clr)
    kh_nvme.slot_fill_valid && (32'(kh_nvme.slot_fill.tag) >= Cfg.admin_tags) |->
      !kh_nvme.u_cmdctx.u_tags.io_free_q[32'(kh_nvme.slot_fill.tag)-Cfg.admin_tags])
  else $error("fill of tag %0d while the tag is free", kh_nvme.slot_fill.tag);
  assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n || kh_nvme.unit_clr)
    kh_nvme.p0_beat_valid && (kh_nvme.p0_beat.kind == BeatHdr) && !p0_hdr.fw_slot &&
      (32'(p0_hdr.tag) >= Cfg.admin_tags) |->
      !kh_nvme.u_cmdctx.u_tags.io_free_q[32'(p0_hdr.tag)-Cfg.admin_tags])
  else $error("port 0 chunk of tag %0d while the tag is free", p0_hdr.tag);

  // Track the firmware chunk of each admin tag
  // A chunk is open from its header leaving kh_dmard until port 0 pops its
  // chunk end, which follows the grant of its final beat. A check error waits
  // from the check answer until kh_cmdctx takes the event.
  localparam int unsigned AdmW = $clog2(Cfg.admin_tags);

  logic [Cfg.admin_tags-1:0] fw_open_q;
  logic [Cfg.admin_tags-1:0] fw_err_q;
  logic fw_check_fail;
  logic [TagW-1:0] fw_check_tag;
  logic [AdmW-1:0] dmard_evt_slot;

  assign fw_check_fail = kh_nvme.u_buf.u_wport.check_fail && kh_nvme.port_en[UnitBuf];
  assign fw_check_tag = kh_nvme.u_buf.u_wport.tag_q;
  assign dmard_evt_slot = AdmW'(kh_nvme.evt[EvSrcDmard].tag);

  for (genvar t = 0; t < Cfg.admin_tags; t++) begin : g_fw_chunk
    always_ff @(posedge clk_i or negedge kh_nvme.rst_n) begin
      if (!kh_nvme.rst_n) begin
        fw_open_q[t] <= 1'b0;
        fw_err_q[t]  <= 1'b0;
      end else if (kh_nvme.unit_clr) begin
        fw_open_q[t] <= 1'b0;
        fw_err_q[t]  <= 1'b0;
      end else begin
        if (kh_nvme.fw_hdr_in && (32'(kh_nvme.dmard_hdr.tag) == t)) begin
          fw_open_q[t] <= 1'b1;
        end else if (kh_nvme.p0_end && kh_nvme.u_buf.u_wport.end_head.fw_slot &&
                     (32'(kh_nvme.u_buf.u_wport.end_head.tag) == t)) begin
          fw_open_q[t] <= 1'b0;
        end
        if (fw_check_fail && (32'(fw_check_tag) == t)) begin
          fw_err_q[t] <= 1'b1;
        end else if (kh_nvme.evt_valid[EvSrcBuf] && kh_nvme.evt_ready[EvSrcBuf] &&
                     (kh_nvme.evt[EvSrcBuf].kind == EvError) && (32'(kh_nvme.evt[EvSrcBuf].tag) == t)) begin
          fw_err_q[t] <= 1'b0;
        end
      end
    end
  end

  // No done of an admin tag reaches kh_cmdctx ahead of its firmware chunk
  assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n || kh_nvme.unit_clr)
    kh_nvme.evt_valid[EvSrcDmard] && kh_nvme.evt_ready[EvSrcDmard] &&
      (kh_nvme.evt[EvSrcDmard].kind inside {EvHostDone, EvFwXferDone}) &&
      (32'(kh_nvme.evt[EvSrcDmard].tag) < Cfg.admin_tags) |->
      !fw_open_q[dmard_evt_slot] && !fw_err_q[dmard_evt_slot])
  else $error("done of admin tag %0d taken before its firmware chunk is in the slot", kh_nvme.evt[EvSrcDmard].tag);

  // Stamp doorbell W beats
  // A beat waits in the BAR0 intake skid before kh_regs takes it, so each port
  // handshake is stamped, and the stamp of the beat that kh_regs takes gives
  // its wait. The stamps measure the design and are not part of it.
  logic [31:0] db_cycle_q;
  logic [31:0] db_w_stamps[$];
  logic [31:0] db_take_stamp;
  logic [31:0] db_wait;

  always @(posedge clk_i or negedge kh_nvme.rst_n) begin
    if (!kh_nvme.rst_n) begin
      db_cycle_q <= '0;
      db_w_stamps.delete();
    end else begin
      db_cycle_q <= db_cycle_q + 1'b1;
      if (kh_nvme.u_regs.u_bar.w_hs) begin
        void'(db_w_stamps.pop_front());
      end
      if (kh_nvme.bar_req.w_valid && kh_nvme.bar_rsp.w_ready) begin
        db_w_stamps.push_back(db_cycle_q);
      end
    end
  end

  always_comb begin
    db_take_stamp = (db_w_stamps.size() != 0) ? db_w_stamps[0] : db_cycle_q;
    db_wait = db_cycle_q - db_take_stamp;
  end

  // Doorbell to arbiter request
  // A tail doorbell that makes an empty SQ non-empty must raise kh_sqarb's request
  // within 4 cycles of its W handshake at the port. kh_regs writes the tail when
  // it takes the beat from its intake, db_wait cycles after the handshake, so the
  // window left after the write shrinks by that wait. Fetch stopped (quiesce,
  // drain, disable), a clear, a disabled or halted SQ, a fetch in flight,
  // missing CQ credit and, for the admin SQ, no admin tag to spare all hold the
  // request off.
  logic [NumQ-1:0] db_fill;
  logic [NumQ-1:0] db_mask;

  assign db_mask = {NumQ{kh_nvme.unit_clr | ~kh_nvme.u_sqarb.run}} | ~kh_nvme.u_sqarb.enabled_q | kh_nvme.u_sqarb.halted_q |
                   kh_nvme.u_sqarb.fetching_q | kh_nvme.u_sqarb.blocked_q |
                   kh_nvme.u_sqarb.tags_out;

  for (genvar q = 0; q < NumQ; q++) begin : g_db_asrt
    assign db_fill[q] = kh_nvme.sq_db & (kh_nvme.u_regs.db_qid == QidW'(q)) & ~kh_nvme.sq_nonempty[q];

    assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n)
      db_fill[q] && db_wait <= 32'd1 ##1 kh_nvme.sq_nonempty[q] |-> ##[0:2] (kh_nvme.u_sqarb.req[q] || db_mask[q]))
    else $error("SQ %0d doorbell raised no arbiter request within 4 cycles", q);
    assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n)
      db_fill[q] && db_wait == 32'd2 ##1 kh_nvme.sq_nonempty[q] |-> ##[0:1] (kh_nvme.u_sqarb.req[q] || db_mask[q]))
    else $error("SQ %0d doorbell raised no arbiter request within 4 cycles", q);
    assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n)
      db_fill[q] && db_wait == 32'd3 ##1 kh_nvme.sq_nonempty[q] |-> kh_nvme.u_sqarb.req[q] || db_mask[q])
    else $error("SQ %0d doorbell raised no arbiter request within 4 cycles", q);
    assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n)
      db_fill[q] && db_wait >= 32'd4 ##1 kh_nvme.sq_nonempty[q] |-> db_mask[q])
    else $error("SQ %0d doorbell waited %0d cycles in the BAR0 intake", q, $past(db_wait));
  end

  cover property (@(posedge clk_i) disable iff (!kh_nvme.rst_n) |db_fill);

  // SQs that fetch could serve keep the arbiter clocked
  // While fetch runs, an SQ with entries that is enabled and neither halted,
  // asleep, fetching nor short of admin tags must find kh_sqarb clocked in the
  // next cycle, however long fetch was stopped before and whatever stopped it.
  assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n || kh_nvme.unit_clr)
    |(kh_nvme.sq_nonempty & ~db_mask) |=> kh_nvme.clk_en[UnitSqarb] || kh_nvme.dft_test_en_i)
  else $error("SQ with entries that fetch could serve, with the clock of kh_sqarb off");

  // Requests of the first 64 SQs, for the latency of a CQ head doorbell
  logic [63:0] probe_sq_req  /*verilator public_flat_rd*/;

  assign probe_sq_req = 64'(kh_nvme.u_sqarb.req);

  // Doorbell latency probe
  logic            probe_db_armed_q;
  logic [QidW-1:0] probe_db_qid_q;
  logic [     7:0] probe_db_age_q;
  logic            probe_db_done  /*verilator public_flat_rd*/;
  logic            probe_db_drop  /*verilator public_flat_rd*/;
  logic [     7:0] probe_db_cycles  /*verilator public_flat_rd*/;

  assign probe_db_done = probe_db_armed_q & kh_nvme.u_sqarb.req[probe_db_qid_q];
  assign probe_db_drop = probe_db_armed_q & ~probe_db_done &
                         (db_mask[probe_db_qid_q] | (probe_db_age_q == 8'hff));
  assign probe_db_cycles = probe_db_age_q;

  always_ff @(posedge clk_i or negedge kh_nvme.rst_n) begin
    if (!kh_nvme.rst_n) begin
      probe_db_armed_q <= 1'b0;
      probe_db_qid_q   <= '0;
      probe_db_age_q   <= '0;
    end else if (probe_db_done || probe_db_drop) begin
      probe_db_armed_q <= 1'b0;
    end else if (probe_db_armed_q) begin
      probe_db_age_q <= probe_db_age_q + 1'b1;
    end else if (kh_nvme.sq_db && !kh_nvme.sq_nonempty[kh_nvme.u_regs.db_qid]) begin
      probe_db_armed_q <= 1'b1;
      probe_db_qid_q   <= kh_nvme.u_regs.db_qid;
      probe_db_age_q   <= (db_wait < 32'd254) ? 8'(db_wait + 1'b1) : 8'hfe;
    end
  end

  // Host bus idle cause probes
  // Each cycle gets exactly one code per direction, by the priority written
  // below. The testbench maps an idle R cycle to the AR cause of the cycle one
  // host latency earlier, because that is the last AR that could have filled it.
  localparam int unsigned NumWalkers = Cfg.walkers;
  localparam int unsigned DmardStreams = 8;
  localparam logic [3:0] WalkIdle = 4'd0;
  localparam logic [3:0] WalkLoad = 4'd4;
  localparam logic [3:0] WalkChunk = 4'd5;

  localparam logic [3:0] ArTaken = 4'd0;
  localparam logic [3:0] ArHostStall = 4'd1;
  localparam logic [3:0] ArMux = 4'd2;
  localparam logic [3:0] ArIssue = 4'd3;
  localparam logic [3:0] ArTagDrainHeld = 4'd4;
  localparam logic [3:0] ArTagDrainWait = 4'd5;
  localparam logic [3:0] ArTagDrainMoving = 4'd6;
  localparam logic [3:0] ArIntakeFull = 4'd7;
  localparam logic [3:0] ArSegTransit = 4'd8;
  localparam logic [3:0] ArWalkList = 4'd9;
  localparam logic [3:0] ArWalkNoCmd = 4'd10;
  localparam logic [3:0] ArWalkBusy = 4'd11;
  localparam logic [3:0] ArWalkLocked = 4'd12;

  localparam logic [3:0] WTaken = 4'd0;
  localparam logic [3:0] WAwWait = 4'd1;
  localparam logic [3:0] WMux = 4'd2;
  localparam logic [3:0] WNoIndex = 4'd3;
  localparam logic [3:0] WAwFull = 4'd4;
  localparam logic [3:0] WPlan = 4'd5;
  localparam logic [3:0] WIntakeFull = 4'd6;
  localparam logic [3:0] WWalkChunk = 4'd7;
  localparam logic [3:0] WWalkList = 4'd8;
  localparam logic [3:0] WWalkNoCmd = 4'd9;
  localparam logic [3:0] WWalkBusy = 4'd10;
  localparam logic [3:0] WBufStart = 4'd11;
  localparam logic [3:0] WBufData = 4'd12;
  localparam logic [3:0] WPiPipe = 4'd13;
  localparam logic [3:0] WAlign = 4'd14;
  localparam logic [3:0] WSegTransit = 4'd15;

  logic [NumWalkers-1:0] probe_walk_dir;
  logic [NumWalkers-1:0] probe_walk_busy;
  logic [NumWalkers-1:0] probe_walk_list;
  logic [NumWalkers-1:0] probe_walk_chunk;
  logic [NumWalkers-1:0] probe_walk_seg;

  for (genvar w = 0; w < NumWalkers; w++) begin : g_probe_walker
    logic [3:0] state;

    assign state = 4'(kh_nvme.u_ptrwalk.g_walker[w].u_walker.state_q);
    assign probe_walk_dir[w] = kh_nvme.u_ptrwalk.g_walker[w].u_walker.job_q.to_host;
    assign probe_walk_busy[w] = state != WalkIdle;
    assign probe_walk_list[w] = (state == WalkLoad && !kh_nvme.u_ptrwalk.g_walker[w].u_walker.head_valid) ||
        (state == WalkChunk && !kh_nvme.u_ptrwalk.g_walker[w].u_walker.chunk_go);
    assign probe_walk_chunk[w] = state == WalkChunk && kh_nvme.u_ptrwalk.g_walker[w].u_walker.read_chunks &&
        !kh_nvme.u_ptrwalk.g_walker[w].u_walker.hold_valid;
    assign probe_walk_seg[w] = kh_nvme.u_ptrwalk.seg_valid[w];
  end

  // Classify the walkers of one direction
  function automatic logic [1:0] walk_state(input logic [NumWalkers-1:0] mine,
                                            input logic [NumWalkers-1:0] chunk_wait,
                                            input logic [NumWalkers-1:0] list_wait);
    if ((mine & chunk_wait) != '0) return 2'd3;
    if ((mine & list_wait) != '0) return 2'd2;
    if (mine != '0) return 2'd1;
    return 2'd0;
  endfunction

  logic [  NumWalkers-1:0] probe_to_buf;
  logic [  NumWalkers-1:0] probe_to_host;
  logic [  NumWalkers-1:0] probe_rd_owner;
  logic [  NumWalkers-1:0] probe_wr_owner;
  logic [             1:0] probe_rd_walk;
  logic [             1:0] probe_wr_walk;
  logic [DmardStreams-1:0] probe_stream_seg;
  logic                    probe_no_tag;

  assign probe_to_buf = probe_walk_busy & ~probe_walk_dir;
  assign probe_to_host = probe_walk_busy & probe_walk_dir;
  assign probe_rd_owner = kh_nvme.u_ptrwalk.lock_q[0] ? NumWalkers'(1) << kh_nvme.u_ptrwalk.lock_walker_q[0] :
                          probe_to_buf;
  assign probe_wr_owner = kh_nvme.u_ptrwalk.lock_q[1] ? NumWalkers'(1) << kh_nvme.u_ptrwalk.lock_walker_q[1] :
                          probe_to_host;
  assign probe_rd_walk = walk_state(probe_rd_owner, '0, probe_walk_list);
  assign probe_wr_walk = walk_state(probe_wr_owner, probe_walk_chunk, probe_walk_list);

  for (genvar s = 0; s < DmardStreams; s++) begin : g_probe_stream
    assign probe_stream_seg[s] = kh_nvme.u_dmard.active_q[s] & kh_nvme.u_dmard.seg_head_valid[s] &
                                 ~kh_nvme.u_dmard.seg_head[s].end_mark & ~kh_nvme.u_dmard.dropping[s];
  end

  assign probe_no_tag = probe_stream_seg != '0;

  logic [3:0] probe_ar_cause  /*verilator public_flat_rd*/;
  logic [3:0] probe_w_cause  /*verilator public_flat_rd*/;

  always_comb begin
    if (kh_nvme.host_rd_req.ar_valid && kh_nvme.host_rd_rsp.ar_ready) begin
      probe_ar_cause = ArTaken;
    end else if (kh_nvme.host_rd_req.ar_valid) begin
      probe_ar_cause = ArHostStall;
    end else if (kh_nvme.rd_client_req[kh_nvme.RdIdDmard].ar_valid) begin
      probe_ar_cause = ArMux;
    end else if (kh_nvme.u_dmard.issue_burst) begin
      probe_ar_cause = ArIssue;
    end else if (probe_no_tag) begin
      if (!kh_nvme.u_dmard.credit || (kh_nvme.dmard_beat_valid && !kh_nvme.dmard_beat_ready)) begin
        probe_ar_cause = ArTagDrainHeld;
      end else if (kh_nvme.u_dmard.op_valid) begin
        probe_ar_cause = ArTagDrainMoving;
      end else begin
        probe_ar_cause = ArTagDrainWait;
      end
    end else if (kh_nvme.seg_rd_valid && !kh_nvme.seg_rd_ready) begin
      probe_ar_cause = ArIntakeFull;
    end else if (kh_nvme.seg_rd_valid || kh_nvme.u_dmard.in_valid || (kh_nvme.u_dmard.seg_head_valid != '0)) begin
      probe_ar_cause = ArSegTransit;
    end else if (probe_rd_walk == 2'd2) begin
      probe_ar_cause = ArWalkList;
    end else if (probe_rd_walk == 2'd0) begin
      probe_ar_cause = ArWalkNoCmd;
    end else if (kh_nvme.u_ptrwalk.lock_q[0] && ((probe_walk_seg & ~probe_rd_owner) != '0)) begin
      probe_ar_cause = ArWalkLocked;
    end else begin
      probe_ar_cause = ArWalkBusy;
    end
  end

  always_comb begin
    if (kh_nvme.host_wr_req.w_valid && kh_nvme.host_wr_rsp.w_ready) begin
      probe_w_cause = WTaken;
    end else if (kh_nvme.host_wr_req.w_valid) begin
      probe_w_cause = WAwWait;
    end else if (kh_nvme.u_dmawr.w_valid) begin
      probe_w_cause = WMux;
    end else if (!kh_nvme.u_dmawr.op_valid) begin
      if (!kh_nvme.u_dmawr.idx_avail) begin
        probe_w_cause = WNoIndex;
      end else if (!kh_nvme.u_dmawr.aw_in_ready) begin
        probe_w_cause = WAwFull;
      end else if (kh_nvme.u_dmawr.q_out_valid != '0) begin
        probe_w_cause = WPlan;
      end else if (kh_nvme.seg_wr_valid && !kh_nvme.seg_wr_ready) begin
        probe_w_cause = WIntakeFull;
      end else if (kh_nvme.seg_wr_valid) begin
        probe_w_cause = WSegTransit;
      end else if (probe_wr_walk == 2'd3) begin
        probe_w_cause = WWalkChunk;
      end else if (probe_wr_walk == 2'd2) begin
        probe_w_cause = WWalkList;
      end else if (probe_wr_walk == 2'd0) begin
        probe_w_cause = WWalkNoCmd;
      end else begin
        probe_w_cause = WWalkBusy;
      end
    end else if (!kh_nvme.dmawr_beat_valid) begin
      if (kh_nvme.p1_beat_valid) begin
        probe_w_cause = WPiPipe;
      end else if (kh_nvme.chunk_rd_valid && !kh_nvme.chunk_rd_ready) begin
        probe_w_cause = WBufStart;
      end else begin
        probe_w_cause = WBufData;
      end
    end else begin
      probe_w_cause = WAlign;
    end
  end
  // kh_media sees the cancel of each of its commands within a bound, whatever its clock did
  localparam int unsigned MediaCancelBound = 16;
  localparam int unsigned MediaContexts = 32;

  initial assert ($bits(kh_nvme.u_media.u_ctx.valid_q) == MediaContexts);

  for (genvar c = 0; c < MediaContexts; c++) begin : g_media_cancel_asrt
    logic seen;
    logic pending;

    assign seen = kh_nvme.u_media.u_ctx.cxl_q[c];
    assign pending = kh_nvme.u_media.u_ctx.valid_q[c] && kh_nvme.cancel[kh_nvme.u_media.u_ctx.tag_q[c]];

    assert property (@(posedge clk_i) disable iff (!kh_nvme.rst_n || kh_nvme.unit_clr)
      pending && !seen |-> ##[1:MediaCancelBound] seen || !pending)
    else
      $error(
          "kh_media context %0d missed the cancel of tag %0d",
          c,
          kh_nvme.u_media.u_ctx.tag_q[c]
      );
  end

  // Count admin done events of kh_dmard offered before their firmware chunk is in the slot
  // These are the cases that the hold of admin events exists for. The report splits off those offered right
  // behind another event of kh_dmard and those whose firmware header was still in kh_pi.

  logic probe_dmard_wait_q;
  logic probe_dmard_valid_q;
  logic probe_fw_early;
  logic [AdmW-1:0] probe_fw_tag;
  int unsigned probe_fw_early_count = 0;
  int unsigned probe_fw_behind_count = 0;
  int unsigned probe_fw_in_pi_count = 0;

  assign probe_fw_tag = AdmW'(kh_nvme.evt[EvSrcDmard].tag);
  assign probe_fw_early = kh_nvme.dmard_evt_valid && !probe_dmard_wait_q &&
      (kh_nvme.evt[EvSrcDmard].kind == EvHostDone) && (32'(kh_nvme.evt[EvSrcDmard].tag) < Cfg.admin_tags) &&
      (fw_open_q[probe_fw_tag] || fw_err_q[probe_fw_tag]);

  always_ff @(posedge clk_i) begin
    probe_dmard_wait_q  <= kh_nvme.rst_n && kh_nvme.dmard_evt_valid && !kh_nvme.dmard_evt_ready;
    probe_dmard_valid_q <= kh_nvme.rst_n && kh_nvme.dmard_evt_valid;
    if (kh_nvme.rst_n && probe_fw_early) begin
      probe_fw_early_count <= probe_fw_early_count + 1;
      if (probe_dmard_valid_q) probe_fw_behind_count <= probe_fw_behind_count + 1;
      if (kh_nvme.fw_hdr_count_q != '0) probe_fw_in_pi_count <= probe_fw_in_pi_count + 1;
    end
  end

  final
    $display(
        "probes: %0d admin host done events offered before their firmware chunk was in the slot, %0d of them %s, %0d %s",
        probe_fw_early_count,
        probe_fw_behind_count,
        "right behind another event",
        probe_fw_in_pi_count,
        "with the header still in kh_pi"
    );

  // verilator coverage_on

endmodule

// Attach the probes to every top-level build
bind kh_nvme kh_nvme_probes #(.Cfg(Cfg)) u_probes (.clk_i(clk_i));
