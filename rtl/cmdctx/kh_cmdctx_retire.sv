// Event intake and retire

module kh_cmdctx_retire
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned SetW = 8,
    parameter int unsigned WayW = 2,
    localparam int unsigned AdmTags = Cfg.admin_tags
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clr_i,
    input kh_pm_ctl_t pm_ctl_i,

    // Events
    input  kh_evt_t [NumEvtSrc-1:0] evt_i,
    input  logic    [NumEvtSrc-1:0] evt_valid_i,
    output logic    [NumEvtSrc-1:0] evt_ready_o,

    // Entry commit
    input logic            st_commit_i,
    input logic [TagW-1:0] st_tag_i,
    input logic            st_io_i,
    input logic            st_read_i,
    input logic            st_no_host_i,

    // Stored walk jobs
    input logic         jram_wr_i,
    input kh_walk_job_t jram_job_i,

    // Media job of a command taken by kh_media, or dropped because it was cancelled
    input logic            mj_sent_i,
    input logic [TagW-1:0] mj_sent_tag_i,
    input logic            mj_drop_i,
    input logic [TagW-1:0] mj_drop_tag_i,

    // Walk jobs: Reads on chunk 0, Writes and DSM once their media job is out
    output kh_walk_job_t c0_job_o,
    output logic         c0_valid_o,
    input  logic         c0_ready_i,

    output logic [Cfg.num_tags-1:0] cancel_o,
    output logic                    media_cancel_o,

    // Cancelled Write or DSM retired
    output logic            dirty_o,
    output logic [TagW-1:0] dirty_tag_o,

    // Abort commit
    input  logic            ab_commit_i,
    input  logic [TagW-1:0] ab_tag_i,
    output logic            ab_live_o,
    output logic            ab_err_o,

    // Firmware transfers
    input  logic                     xs_valid_i,
    input  logic       [   TagW-1:0] xs_tag_i,
    output logic                     xd_valid_o,
    output logic       [   TagW-1:0] xd_tag_o,
    output kh_status_t               xd_status_o,
    input  logic                     xd_ready_i,
    output logic       [AdmTags-1:0] xfer_busy_o,

    // Firmware completions
    input  logic                  fc_valid_i,
    input  logic       [TagW-1:0] fc_tag_i,
    input  logic       [    31:0] fc_dw0_i,
    input  kh_status_t            fc_status_i,
    output logic                  fc_ready_o,

    // Context read
    output logic            ctx_req_o,
    output logic [TagW-1:0] ctx_tag_o,
    input  logic            ctx_gnt_i,
    input  logic            ctx_rsp_i,
    input  logic [QidW-1:0] ctx_sqid_i,
    input  logic [QidW-1:0] ctx_cqid_i,
    input  logic [CidW-1:0] ctx_cid_i,
    input  logic            ctx_tracked_i,
    input  logic [SetW-1:0] ctx_set_i,
    input  logic [WayW-1:0] ctx_way_i,

    // CID table free
    output logic            free_o,
    output logic [SetW-1:0] free_set_o,
    output logic [WayW-1:0] free_way_o,

    // Completions
    input  kh_cpl_req_t fail_cpl_i,
    input  logic        fail_valid_i,
    output logic        fail_ready_o,
    output kh_cpl_req_t cpl_req_o,
    output logic        cpl_req_valid_o,
    input  logic        cpl_req_ready_i,

    output logic busy_o
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned AdmIdxW = (AdmTags > 1) ? $clog2(AdmTags) : 1;
  localparam int unsigned SrcW = $clog2(NumEvtSrc);
  localparam int unsigned StatusW = $bits(kh_status_t);

  // Stored walk job, without the fields that are fixed for I/O commands
  typedef struct packed {
    logic              to_host;
    logic              sgl;
    logic [HaddrW-1:0] dptr1;
    logic [HaddrW-1:0] dptr2;
    logic [LenW-1:0]   host_len;
    kh_fmt_t           fmt;
    logic              pract;
    logic [2:0]        prchk;
    logic [31:0]       ref_tag;
    logic [15:0]       app_tag;
    logic [15:0]       app_mask;
    logic [ChunkW-1:0] num_chunks;
  } rd_job_t;

  localparam int unsigned JobW = $bits(rd_job_t);

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic            err;
  } ret_t;

  // Per-tag state
  logic [NumTags-1:0] inflight_q, inflight_d;
  logic [NumTags-1:0] host_done_q, host_done_d;
  logic [NumTags-1:0] media_done_q, media_done_d;
  logic [NumTags-1:0] walk_pend_q, walk_pend_d;
  logic [NumTags-1:0] c0_pend_q, c0_pend_d;
  logic [NumTags-1:0] queued_q, queued_d;
  logic [NumTags-1:0] media_held_q, media_held_d;
  logic [NumTags-1:0] err_seen_q, err_seen_d;
  logic [NumTags-1:0] cancel_q, cancel_d;
  logic [NumTags-1:0] to_buf_q, to_buf_d;
  logic [NumTags-1:0] retire_req_q;
  logic [NumTags-1:0] imply;
  logic [AdmTags-1:0] xbusy_q, xbusy_d;
  logic [AdmTags-1:0] xerr_seen_q, xerr_seen_d;
  kh_status_t                   xerr_q         [AdmTags];

  // Event stage
  logic         [NumEvtSrc-1:0] ev_gnt;
  logic         [     SrcW-1:0] ev_gnt_idx;
  logic                         ev_load;
  logic                         ev_valid_q;
  kh_evt_t                      ev_q;
  logic                         ev_done;
  logic                         ev_adm;
  logic         [  AdmIdxW-1:0] ev_aidx;
  logic                         ev_err_wr;
  logic                         ev_c0_mark;
  logic                         ev_xd_push;

  // Ready walk jobs
  logic                         sent_q;
  logic         [     TagW-1:0] sent_tag_q;
  logic                         wr_mark;
  logic         [  NumTags-1:0] rd_cand;
  logic         [  NumTags-1:0] rd_gnt;
  logic         [     TagW-1:0] rd_idx;
  logic                         issue_ok;
  logic                         pick_write;
  logic                         wr_turn_q;
  logic                         wq_push;
  logic                         wq_head_valid;
  logic         [     TagW-1:0] wq_head;
  logic                         wq_pop;
  logic                         wq_empty;
  logic                         wq_ok;
  logic                         wq_drop;
  logic         [     TagW-1:0] c0_idx;
  logic                         c0_issue;
  logic                         c0_rd_q;
  logic         [     TagW-1:0] c0_tag_q;
  logic                         c0_valid_q;
  kh_walk_job_t                 c0_job_q;
  logic         [     JobW-1:0] jram_rdata;
  rd_job_t                      jram_wjob;
  rd_job_t                      jram_rjob;

  // Error RAM
  logic                         eram_en;
  logic                         eram_we;
  logic         [     TagW-1:0] eram_addr;
  kh_status_t                   eram_wdata;
  logic         [  StatusW-1:0] eram_rdata;

  // Retire
  logic         [  NumTags-1:0] ret_gnt;
  logic         [     TagW-1:0] ret_idx;
  logic                         ret_grant;
  logic                         ret_in_ready;
  ret_t                         ret_in;
  logic                         ret_out_valid;
  ret_t                         ret_out;
  logic                         ret_pop;
  logic         [          1:0] ret_count;

  // Completion pipeline
  logic                         cp_sel_fw;
  logic                         cp_src_valid;
  logic         [     TagW-1:0] cp_src_tag;
  logic                         cp_need_err;
  logic                         cp_can;
  logic                         cp_err_ok;
  logic                         cp_issue;
  logic                         cp1_valid_q;
  logic                         cp1_fw_q;
  logic                         cp1_err_q;
  logic         [     TagW-1:0] cp1_tag_q;
  logic         [         31:0] cp1_dw0_q;
  kh_status_t                   cp1_status_q;
  logic                         cp2_valid_q;
  kh_cpl_req_t                  cp2_q;
  logic                         cp2_free_q;
  logic         [     SetW-1:0] cp2_set_q;
  logic         [     WayW-1:0] cp2_way_q;
  logic                         cp2_push;
  logic                         cfifo_in_valid;
  logic                         cfifo_in_ready;
  kh_cpl_req_t                  cfifo_in;
  logic         [          1:0] cfifo_count;

  kh_status_t                   abort_status;

  assign abort_status = '{
          dnr: 1'b0,
          more: 1'b0,
          crd: 2'b00,
          sct: SctGeneric,
          sc: ScAbortRequested
      };

  // Pick one event source per cycle
  kh_rr_arb #(
      .N(NumEvtSrc)
  ) u_ev_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (evt_valid_i),
      .gnt_o    (ev_gnt),
      .gnt_idx_o(ev_gnt_idx),
      .advance_i(ev_load && (|evt_valid_i))
  );

  assign ev_load = (!ev_valid_q || ev_done) && !clr_i;
  assign evt_ready_o = ev_gnt & {NumEvtSrc{ev_load}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
    end else if (clr_i) begin
      ev_valid_q <= 1'b0;
    end else if (ev_load) begin
      ev_valid_q <= |evt_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_load && (|evt_valid_i)) begin
      ev_q <= evt_i[ev_gnt_idx];
    end
  end

  // Decide what the held event needs
  assign ev_adm  = (32'(ev_q.tag) < AdmTags);
  assign ev_aidx = AdmIdxW'(ev_q.tag);

  always_comb begin
    ev_done    = 1'b1;
    ev_err_wr  = 1'b0;
    ev_c0_mark = 1'b0;
    ev_xd_push = 1'b0;
    if (ev_valid_q) begin
      case (ev_q.kind)
        EvHostDone, EvFwXferDone: begin
          if (ev_adm && xbusy_q[ev_aidx]) begin
            ev_xd_push = 1'b1;
            ev_done    = xd_ready_i;
          end
        end
        EvChunk0Ready: begin
          ev_c0_mark = !ev_adm && walk_pend_q[ev_q.tag] && !cancel_q[ev_q.tag] && !pm_ctl_i.drain;
        end
        EvError: begin
          if (!ev_adm && inflight_q[ev_q.tag] && !err_seen_q[ev_q.tag]) begin
            ev_done   = !ab_commit_i;
            ev_err_wr = ev_done;
          end
        end
        default: ;
      endcase
    end
  end

  // Retire commands whose two phases are done
  kh_rr_arb #(
      .N(NumTags)
  ) u_ret_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (retire_req_q),
      .gnt_o    (ret_gnt),
      .gnt_idx_o(ret_idx),
      .advance_i(ret_grant)
  );

  assign ret_grant = (|retire_req_q) && ret_in_ready;
  assign ret_in = '{tag: ret_idx, err: err_seen_q[ret_idx] || (ev_err_wr && ev_q.tag == ret_idx)};

  kh_fifo #(
      .T    (ret_t),
      .Depth(2)
  ) u_ret_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (ret_grant),
      .in_ready_o (ret_in_ready),
      .in_data_i  (ret_in),
      .out_valid_o(ret_out_valid),
      .out_ready_i(ret_pop),
      .out_data_o (ret_out),
      .count_o    (ret_count)
  );

  // Mark Write and DSM walk jobs ready
  // A Write or DSM is ready once kh_media has taken its media job, so that its
  // fills find a context, and its walk job then keeps the order of the media
  // jobs. A Read is ready when its chunk 0 is in the buffer, and the chunk 0
  // event only marks the tag, so that a Read waiting for a walker never holds
  // the event stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else if (clr_i) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= mj_sent_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mj_sent_i) begin
      sent_tag_q <= mj_sent_tag_i;
    end
  end

  assign wr_mark = sent_q && walk_pend_q[sent_tag_q] && to_buf_q[sent_tag_q] &&
      !cancel_q[sent_tag_q] && !pm_ctl_i.drain;

  // Queue Write and DSM walk jobs in the order they were marked
  // A tag is queued at most once. A mark for a tag whose old entry is still
  // queued reuses that entry, which the head check below accepts.
  assign wq_push = wr_mark && !clr_i && (!queued_q[sent_tag_q] || (wq_pop && wq_head == sent_tag_q));

  kh_cmdctx_tagq #(
      .T    (logic [TagW-1:0]),
      .Depth(NumTags)
  ) u_walk_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (wq_push),
      .push_data_i (sent_tag_q),
      .head_valid_o(wq_head_valid),
      .head_o      (wq_head),
      .pop_i       (wq_pop),
      .empty_o     (wq_empty)
  );

  // Pick Reads round robin among those whose chunk 0 is ready
  // The oldest Reads tend to have the most chunks ready, which a round robin
  // by tag approximates, so they are not served in the order of chunk 0.
  assign rd_cand = c0_pend_q & walk_pend_q & ~cancel_q & ~to_buf_q;

  kh_rr_arb #(
      .N(NumTags)
  ) u_c0_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_cand),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx),
      .advance_i(c0_issue && !pick_write)
  );

  // Issue a walk job, Write queue and Reads in turn
  // The queue head is dropped if its command no longer waits for it.
  assign wq_ok = c0_pend_q[wq_head] && walk_pend_q[wq_head] && to_buf_q[wq_head] &&
      !cancel_q[wq_head];
  assign issue_ok = !c0_rd_q && !c0_valid_q && !jram_wr_i && !pm_ctl_i.drain && !clr_i;
  assign pick_write = wq_head_valid && wq_ok && (!(|rd_cand) || wr_turn_q);
  assign c0_issue = issue_ok && ((wq_head_valid && wq_ok) || (|rd_cand));
  assign c0_idx = pick_write ? wq_head : rd_idx;
  assign wq_drop = wq_head_valid && !wq_ok && !pm_ctl_i.drain && !clr_i;
  assign wq_pop = (c0_issue && pick_write) || wq_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_turn_q <= 1'b0;
    end else if (clr_i) begin
      wr_turn_q <= 1'b0;
    end else if (c0_issue) begin
      wr_turn_q <= !pick_write;
    end
  end

  // Update per-tag state
  // A command that is cancelled or drained before its walk job was sent has no
  // host phase, so its host phase is marked done once its media phase is.
  assign imply = walk_pend_q & media_done_q & (cancel_q | {NumTags{pm_ctl_i.drain}});

  always_comb begin
    inflight_d   = inflight_q;
    host_done_d  = host_done_q | imply;
    media_done_d = media_done_q;
    walk_pend_d  = walk_pend_q & ~imply;
    c0_pend_d    = c0_pend_q & ~imply;
    queued_d     = queued_q;
    media_held_d = media_held_q;
    err_seen_d   = err_seen_q;
    cancel_d     = cancel_q;
    to_buf_d     = to_buf_q;
    xbusy_d      = xbusy_q;
    xerr_seen_d  = xerr_seen_q;

    // Dropped walk entry
    if (wq_drop && to_buf_q[wq_head]) begin
      c0_pend_d[wq_head] = 1'b0;
    end

    // New command
    if (st_commit_i) begin
      cancel_d[st_tag_i]     = 1'b0;
      c0_pend_d[st_tag_i]    = 1'b0;
      media_held_d[st_tag_i] = 1'b0;
      if (st_io_i) begin
        inflight_d[st_tag_i]  = 1'b1;
        host_done_d[st_tag_i] = st_no_host_i;
        walk_pend_d[st_tag_i] = !st_no_host_i;
        to_buf_d[st_tag_i]    = !st_read_i && !st_no_host_i;
      end
    end

    // Event
    if (ev_valid_q && ev_done) begin
      case (ev_q.kind)
        EvHostDone, EvFwXferDone: begin
          if (ev_adm) begin
            xbusy_d[ev_aidx] = 1'b0;
          end else if (inflight_q[ev_q.tag]) begin
            host_done_d[ev_q.tag] = 1'b1;
          end
        end
        EvMediaDone: begin
          if (!ev_adm && inflight_q[ev_q.tag]) begin
            media_done_d[ev_q.tag] = 1'b1;
          end
        end
        EvChunk0Ready: begin
          if (ev_c0_mark) begin
            c0_pend_d[ev_q.tag] = 1'b1;
          end else if (!ev_adm && walk_pend_q[ev_q.tag]) begin
            walk_pend_d[ev_q.tag] = 1'b0;
            c0_pend_d[ev_q.tag]   = 1'b0;
            host_done_d[ev_q.tag] = 1'b1;
          end
        end
        EvError: begin
          if (ev_adm) begin
            if (xbusy_q[ev_aidx]) begin
              cancel_d[ev_q.tag]   = 1'b1;
              xerr_seen_d[ev_aidx] = 1'b1;
            end
          end else if (inflight_q[ev_q.tag]) begin
            cancel_d[ev_q.tag]   = 1'b1;
            err_seen_d[ev_q.tag] = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // Media job taken or dropped
    if (mj_sent_i) begin
      media_held_d[mj_sent_tag_i] = 1'b1;
    end
    if (mj_drop_i && inflight_q[mj_drop_tag_i]) begin
      media_done_d[mj_drop_tag_i] = 1'b1;
    end

    // Walk job ready, and its place in the queue
    if (wr_mark) begin
      c0_pend_d[sent_tag_q] = 1'b1;
    end
    if (wq_pop) begin
      queued_d[wq_head] = 1'b0;
    end
    if (wq_push) begin
      queued_d[sent_tag_q] = 1'b1;
    end

    // Walk job issue
    if (c0_issue) begin
      walk_pend_d[c0_idx] = 1'b0;
      c0_pend_d[c0_idx]   = 1'b0;
    end

    // Abort
    if (ab_commit_i && ab_live_o) begin
      cancel_d[ab_tag_i]   = 1'b1;
      err_seen_d[ab_tag_i] = 1'b1;
    end

    // Firmware transfer start
    if (xs_valid_i) begin
      xbusy_d[AdmIdxW'(xs_tag_i)]     = 1'b1;
      xerr_seen_d[AdmIdxW'(xs_tag_i)] = 1'b0;
      cancel_d[xs_tag_i]              = 1'b0;
    end

    // Retire
    if (ret_grant) begin
      inflight_d[ret_idx]   = 1'b0;
      host_done_d[ret_idx]  = 1'b0;
      media_done_d[ret_idx] = 1'b0;
      walk_pend_d[ret_idx]  = 1'b0;
      c0_pend_d[ret_idx]    = 1'b0;
      err_seen_d[ret_idx]   = 1'b0;
      to_buf_d[ret_idx]     = 1'b0;
    end
  end

  // Chunks of a cancelled Write can still be on their way to kh_media when it retires
  assign dirty_o = ret_grant && to_buf_q[ret_idx] && cancel_q[ret_idx];
  assign dirty_tag_o = ret_idx;

  assign ab_live_o = inflight_q[ab_tag_i] && !(ret_grant && ret_idx == ab_tag_i);
  assign ab_err_o = err_seen_q[ab_tag_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q   <= '0;
      host_done_q  <= '0;
      media_done_q <= '0;
      walk_pend_q  <= '0;
      c0_pend_q    <= '0;
      queued_q     <= '0;
      media_held_q <= '0;
      err_seen_q   <= '0;
      cancel_q     <= '0;
      to_buf_q     <= '0;
      retire_req_q <= '0;
      xbusy_q      <= '0;
      xerr_seen_q  <= '0;
    end else if (clr_i) begin
      inflight_q   <= '0;
      host_done_q  <= '0;
      media_done_q <= '0;
      walk_pend_q  <= '0;
      c0_pend_q    <= '0;
      queued_q     <= '0;
      media_held_q <= '0;
      err_seen_q   <= '0;
      cancel_q     <= '0;
      to_buf_q     <= '0;
      retire_req_q <= '0;
      xbusy_q      <= '0;
      xerr_seen_q  <= '0;
    end else begin
      inflight_q   <= inflight_d;
      host_done_q  <= host_done_d;
      media_done_q <= media_done_d;
      walk_pend_q  <= walk_pend_d;
      c0_pend_q    <= c0_pend_d;
      queued_q     <= queued_d;
      media_held_q <= media_held_d;
      err_seen_q   <= err_seen_d;
      cancel_q     <= cancel_d;
      to_buf_q     <= to_buf_d;
      retire_req_q <= inflight_d & host_done_d & media_done_d;
      xbusy_q      <= xbusy_d;
      xerr_seen_q  <= xerr_seen_d;
    end
  end

  // First error of a firmware transfer
  always_ff @(posedge clk_i) begin
    if (ev_valid_q && ev_done && ev_q.kind == EvError && ev_adm && xbusy_q[ev_aidx] &&
        !xerr_seen_q[ev_aidx]) begin
      xerr_q[ev_aidx] <= ev_q.status;
    end
  end

  assign cancel_o    = cancel_q;
  assign xfer_busy_o = xbusy_q;

  // Flag cancelled commands that still wait for their media phase
  // kh_media reads the cancel bits with a scan that runs only on its own clock, and a
  // Write that has handed it no chunk leaves it with no work, so this level wakes it.
  // A job still parked here has no context there, so it is left out.
  logic media_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      media_cancel_q <= 1'b0;
    end else if (clr_i) begin
      media_cancel_q <= 1'b0;
    end else begin
      media_cancel_q <= |(cancel_q & inflight_q & ~media_done_q & media_held_q);
    end
  end

  assign media_cancel_o = media_cancel_q;

  // Report the end of a firmware transfer
  assign xd_valid_o  = ev_valid_q && ev_xd_push;
  assign xd_tag_o    = ev_q.tag;
  assign xd_status_o = xerr_seen_q[ev_aidx] ? xerr_q[ev_aidx] : StatusOk;

  // Error RAM: abort, then event, then completion read
  always_comb begin
    eram_en    = 1'b0;
    eram_we    = 1'b0;
    eram_addr  = cp_src_tag;
    eram_wdata = ev_q.status;
    if (ab_commit_i && ab_live_o && !err_seen_q[ab_tag_i]) begin
      eram_en    = 1'b1;
      eram_we    = 1'b1;
      eram_addr  = ab_tag_i;
      eram_wdata = abort_status;
    end else if (ev_err_wr) begin
      eram_en   = 1'b1;
      eram_we   = 1'b1;
      eram_addr = ev_q.tag;
    end else if (cp_issue && cp_need_err) begin
      eram_en = 1'b1;
    end
  end

  kh_sram_sp #(
      .Width(StatusW),
      .Depth(NumTags)
  ) u_err_ram (
      .clk_i  (clk_i),
      .en_i   (eram_en),
      .we_i   (eram_we),
      .addr_i (eram_addr),
      .wdata_i(eram_wdata),
      .rdata_o(eram_rdata)
  );

  // Job RAM for walk jobs not yet sent
  assign jram_wjob = '{
          to_host: jram_job_i.to_host,
          sgl: jram_job_i.sgl,
          dptr1: jram_job_i.dptr1,
          dptr2: jram_job_i.dptr2,
          host_len: jram_job_i.host_len,
          fmt: jram_job_i.fmt,
          pract: jram_job_i.pract,
          prchk: jram_job_i.prchk,
          ref_tag: jram_job_i.ref_tag,
          app_tag: jram_job_i.app_tag,
          app_mask: jram_job_i.app_mask,
          num_chunks: jram_job_i.num_chunks
      };

  kh_sram_sp #(
      .Width(JobW),
      .Depth(NumTags)
  ) u_job_ram (
      .clk_i  (clk_i),
      .en_i   (jram_wr_i || c0_issue),
      .we_i   (jram_wr_i),
      .addr_i (jram_wr_i ? jram_job_i.tag : c0_idx),
      .wdata_i(jram_wjob),
      .rdata_o(jram_rdata)
  );

  assign jram_rjob = rd_job_t'(jram_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_rd_q    <= 1'b0;
      c0_valid_q <= 1'b0;
    end else if (clr_i) begin
      c0_rd_q    <= 1'b0;
      c0_valid_q <= 1'b0;
    end else begin
      c0_rd_q <= c0_issue;
      if (c0_rd_q) begin
        c0_valid_q <= 1'b1;
      end else if (c0_ready_i) begin
        c0_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c0_issue) begin
      c0_tag_q <= c0_idx;
    end
    if (c0_rd_q) begin
      c0_job_q <= '{
          tag: c0_tag_q,
          to_host: jram_rjob.to_host,
          sgl: jram_rjob.sgl,
          dptr1: jram_rjob.dptr1,
          dptr2: jram_rjob.dptr2,
          host_len: jram_rjob.host_len,
          fmt: jram_rjob.fmt,
          pract: jram_rjob.pract,
          prchk: jram_rjob.prchk,
          ref_tag: jram_rjob.ref_tag,
          app_tag: jram_rjob.app_tag,
          app_mask: jram_rjob.app_mask,
          fw_slot: 1'b0,
          slot: '0,
          num_chunks: jram_rjob.num_chunks
      };
    end
  end

  assign c0_valid_o = c0_valid_q;
  assign c0_job_o = c0_job_q;

  // Choose the next completion to look up
  assign cp_sel_fw = fc_valid_i;
  assign cp_src_valid = fc_valid_i || ret_out_valid;
  assign cp_src_tag = cp_sel_fw ? fc_tag_i : ret_out.tag;
  assign cp_need_err = !cp_sel_fw && ret_out.err;
  assign cp_can = !cp1_valid_q && (!cp2_valid_q || cp2_push);
  assign cp_err_ok = !cp_need_err ||
      !(ev_err_wr || (ab_commit_i && ab_live_o && !err_seen_q[ab_tag_i]));
  assign ctx_req_o = cp_src_valid && cp_can && cp_err_ok;
  assign ctx_tag_o = cp_src_tag;
  assign cp_issue = ctx_req_o && ctx_gnt_i;
  assign fc_ready_o = cp_issue && cp_sel_fw;
  assign ret_pop = cp_issue && !cp_sel_fw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp1_valid_q <= 1'b0;
      cp2_valid_q <= 1'b0;
    end else if (clr_i) begin
      cp1_valid_q <= 1'b0;
      cp2_valid_q <= 1'b0;
    end else begin
      cp1_valid_q <= cp_issue;
      if (cp1_valid_q) begin
        cp2_valid_q <= 1'b1;
      end else if (cp2_push) begin
        cp2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cp_issue) begin
      cp1_fw_q     <= cp_sel_fw;
      cp1_err_q    <= cp_need_err;
      cp1_tag_q    <= cp_src_tag;
      cp1_dw0_q    <= fc_dw0_i;
      cp1_status_q <= fc_status_i;
    end
    if (cp1_valid_q) begin
      cp2_q.tag    <= cp1_tag_q;
      cp2_q.sqid   <= ctx_sqid_i;
      cp2_q.cqid   <= ctx_cqid_i;
      cp2_q.cid    <= ctx_cid_i;
      cp2_q.dw0    <= cp1_fw_q ? cp1_dw0_q : '0;
      cp2_q.status <= cp1_fw_q ? cp1_status_q :
                      cp1_err_q ? kh_status_t'(eram_rdata) : StatusOk;
      cp2_free_q   <= ctx_tracked_i;
      cp2_set_q    <= ctx_set_i;
      cp2_way_q    <= ctx_way_i;
    end
  end

  // Failed entries have the FIFO first
  assign fail_ready_o = cfifo_in_ready;
  assign cp2_push = cp2_valid_q && cfifo_in_ready && !fail_valid_i;
  assign cfifo_in_valid = fail_valid_i || cp2_push;
  assign cfifo_in = fail_valid_i ? fail_cpl_i : cp2_q;

  kh_fifo #(
      .T    (kh_cpl_req_t),
      .Depth(2)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (cfifo_in_valid),
      .in_ready_o (cfifo_in_ready),
      .in_data_i  (cfifo_in),
      .out_valid_o(cpl_req_valid_o),
      .out_ready_i(cpl_req_ready_i),
      .out_data_o (cpl_req_o),
      .count_o    (cfifo_count)
  );

  // Free the CID entry with the completion
  assign free_o     = cp2_push && cp2_free_q;
  assign free_set_o = cp2_set_q;
  assign free_way_o = cp2_way_q;

  // Sink fields that are fixed for I/O commands
  logic unused_fields;
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, jram_job_i.fw_slot,
                           jram_job_i.slot, ret_gnt, ret_count, cfifo_count, rd_gnt};

  // During a drain kh_ptrwalk takes no walk job, and the phases of commands in
  // flight are the work of the units that hold them, so only work that moves
  // on by itself keeps the unit busy. The clear then drops the rest.
  assign busy_o = (!pm_ctl_i.drain && ((|inflight_q) || (|xbusy_q) || c0_valid_q || sent_q ||
                                        !wq_empty)) ||
      (|retire_req_q) || ev_valid_q || c0_rd_q || ret_out_valid || cp1_valid_q || cp2_valid_q ||
      cpl_req_valid_o;

`ifndef SYNTHESIS
  // The context answers the completion read in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) cp1_valid_q == ctx_rsp_i);

  // Completions are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    cpl_req_valid_o && !cpl_req_ready_i |=> cpl_req_valid_o && $stable(
      cpl_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    c0_valid_o && !c0_ready_i |=> c0_valid_o && $stable(
      c0_job_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    xd_valid_o && !xd_ready_i |=> xd_valid_o && xd_tag_o == $past(
      xd_tag_o
  ));

  // Events are held by their sources until taken
  for (genvar s = 0; s < NumEvtSrc; s++) begin : g_evt_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      evt_valid_i[s] && !evt_ready_o[s] |=> evt_valid_i[s] && $stable(
        evt_i[s]
    ));
  end

  // Retire only commands in flight with both phases done
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_grant |-> inflight_q[ret_idx] && host_done_q[ret_idx] && media_done_q[ret_idx]);

  // A command waiting for its walk job has no host phase done yet
  assert property (@(posedge clk_i) disable iff (!rst_ni) (walk_pend_q & host_done_q) == '0);

  // Only a command waiting for its walk job is marked
  assert property (@(posedge clk_i) disable iff (!rst_ni) (c0_pend_q & ~walk_pend_q) == '0);

  // The media job of a command in flight is taken once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mj_sent_i |-> inflight_q[mj_sent_tag_i] && !media_done_q[mj_sent_tag_i]);

  // Only a cancelled media job of a command in flight is dropped
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mj_drop_i |-> inflight_q[mj_drop_tag_i] && cancel_q[mj_drop_tag_i] &&
    !media_done_q[mj_drop_tag_i] && !media_held_q[mj_drop_tag_i]);

  // A marked Write or DSM walk job has its tag queued
  assert property (@(posedge clk_i) disable iff (!rst_ni) (c0_pend_q & to_buf_q & ~queued_q) == '0);

  // A Write mark never meets the mark of a chunk 0 event on the same tag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_mark && ev_valid_q && ev_c0_mark && ev_q.tag == sent_tag_q));

  // A new command starts on a tag that is idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_commit_i |-> !inflight_q[st_tag_i]);

  // Firmware transfers only on admin tags, one at a time each
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xs_valid_i |-> (32'(xs_tag_i) < AdmTags) && !xbusy_q[AdmIdxW'(xs_tag_i)]);

  // An error reaches the intake before the last done event of its command. A
  // command that already has an error may take more, because only the first counts.
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ev_valid_q && ev_q.kind == EvError && !ev_adm |->
    cancel_q[ev_q.tag] ||
    (inflight_q[ev_q.tag] && !(host_done_q[ev_q.tag] && media_done_q[ev_q.tag])));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ev_valid_q && ev_q.kind == EvError && ev_adm |-> cancel_q[ev_q.tag] || xbusy_q[ev_aidx]);

  // The job RAM is never read and written in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(jram_wr_i && c0_issue));
`endif

endmodule
