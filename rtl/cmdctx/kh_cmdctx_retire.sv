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
    input  logic            mj_sent_i,
    input  logic [TagW-1:0] mj_sent_tag_i,
    input  logic            mj_drop_i,
    input  logic [TagW-1:0] mj_drop_tag_i,
    output logic            mj_hold_o,
    output logic            mj_full_o,

    // Walk jobs: Reads on chunk 0, Writes and DSM once their media job is out
    output kh_walk_job_t c0_job_o,
    output logic         c0_valid_o,
    input  logic         c0_ready_i,

    output logic [Cfg.num_tags-1:0] cancel_o,
    output logic                    media_cancel_o,

    // Cancelled Write or DSM retired
    output logic            dirty_o,
    output logic [TagW-1:0] dirty_tag_o,

    // Abort pass: taken at S0, decided at S2 with the abort's own check
    input  logic            ab_req_i,
    input  logic [TagW-1:0] ab_tag_i,
    output logic            ab_gnt_o,
    input  logic            ab_ok_i,
    output logic            ab_done_o,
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

  // Tag state RAM entry
  typedef struct packed {
    logic host_done;
    logic media_done;
    logic walk_pend;
    logic to_buf;
    logic err_seen;
    logic media_held;
  } ent_t;

  localparam int unsigned EntW = $bits(ent_t);
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned TagAddrW = (NumTags > 1) ? $clog2(NumTags) : 1;

  typedef enum logic [2:0] {
    OpCommit,
    OpMjSent,
    OpMjDrop,
    OpIssue,
    OpEvent,
    OpAbort
  } op_e;

  typedef struct packed {
    op_e             kind;
    logic [TagW-1:0] tag;
    kh_evt_kind_e    ev_kind;
    kh_status_t      status;
    logic            read;
    logic            no_host;
    logic            check_only;
  } op_t;

  // Flops that stay per tag
  logic [NumTags-1:0] inflight_q, inflight_d;
  logic [NumTags-1:0] cancel_q, cancel_d;
  logic [AdmTags-1:0] xbusy_q, xbusy_d;
  logic [AdmTags-1:0] xerr_seen_q, xerr_seen_d;
  kh_status_t               xerr_q          [AdmTags];
  logic       [ CountW-1:0] mcan_q;
  logic       [ CountW-1:0] mcan_d;

  // Event register
  logic                     ev_valid_q;
  kh_evt_t                  ev_q;
  logic                     ev_done;
  logic                     ev_adm;
  logic                     ev_io;
  logic       [AdmIdxW-1:0] ev_aidx;
  logic                     ev_xd_push;
  logic                     ev_late_q;

  // Media job holding registers
  logic                     sent_hold_q;
  logic       [   TagW-1:0] sent_tag_q;
  logic                     sent_in_ready;
  logic       [        1:0] sent_count;
  logic                     drop_hold_q;
  logic       [   TagW-1:0] drop_tag_q;

  // Abort wait
  logic       [        2:0] ab_wait_q;
  logic                     ab_late;

  // Walk job pick
  logic                     iss_busy;
  logic                     walk_want;
  logic       [   TagW-1:0] c0_idx;
  logic                     walk_load;
  logic                     walk_send;
  logic                     walk_busy;
  logic                     walk_rd_busy;

  // S0 choice
  logic                     take_commit;
  logic                     take_ev_late;
  logic                     take_drop;
  logic                     take_sent;
  logic                     take_ab_late;
  logic                     take_issue;
  logic                     take_ev;
  logic                     take_ab;
  logic                     s0_valid;
  op_t                      s0_op;

  // Pipeline registers
  logic                     s1_valid_q;
  op_t                      s1_op_q;
  logic                     s1_fwd_q;
  ent_t                     s1_fwd_ent_q;
  ent_t                     s1_ent;
  logic                     s2_valid_q;
  op_t                      s2_op_q;
  ent_t                     s2_ent_q;
  logic       [   EntW-1:0] st_rdata;

  // S2 results
  logic                     s2_live;
  logic                     s2_cancel_old;
  logic                     s2_cancel_new;
  logic                     s2_set_cancel;
  logic                     s2_we;
  ent_t                     s2_ent_new;
  logic                     s2_err_wr;
  kh_status_t               s2_err_status;
  logic                     s2_rd_mark;
  logic                     s2_wr_mark;
  logic                     s2_send;
  logic                     s2_retire;
  logic                     s2_inflight_new;
  logic                     s2_cond_old;
  logic                     s2_cond_new;

  // Completion path
  logic                     err_we;
  logic                     cpl_busy;

  kh_status_t               abort_status;

  assign abort_status = '{
          dnr: 1'b0,
          more: 1'b0,
          crd: 2'b00,
          sct: SctGeneric,
          sc: ScAbortRequested
      };

  // --------------------------------------------------------------------------
  // Event register
  // --------------------------------------------------------------------------

  kh_cmdctx_event u_event (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .evt_i      (evt_i),
      .evt_valid_i(evt_valid_i),
      .evt_ready_o(evt_ready_o),
      .ev_valid_o (ev_valid_q),
      .ev_o       (ev_q),
      .ev_done_i  (ev_done)
  );

  // Serve admin events here, and send I/O events down the pipeline
  assign ev_adm = (32'(ev_q.tag) < AdmTags);
  assign ev_aidx = AdmIdxW'(ev_q.tag);
  assign ev_io = ev_valid_q && !ev_adm;
  assign ev_xd_push = ev_valid_q && ev_adm && xbusy_q[ev_aidx] &&
      (ev_q.kind == EvHostDone || ev_q.kind == EvFwXferDone);

  always_comb begin
    ev_done = 1'b1;
    if (ev_io) begin
      ev_done = take_ev_late || take_ev;
    end else if (ev_xd_push) begin
      ev_done = xd_ready_i;
    end
  end

  // --------------------------------------------------------------------------
  // Media job holding registers
  // --------------------------------------------------------------------------

  // kh_cmdctx_mjob picks and drops nothing while one is held
  // A committed job sent straight to kh_media can follow a job that is still
  // held, so taken jobs wait in a queue of two, and mjob sends nothing
  // straight while it is full.
  kh_fifo #(
      .T    (logic [TagW-1:0]),
      .Depth(2)
  ) u_sent_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (mj_sent_i),
      .in_ready_o (sent_in_ready),
      .in_data_i  (mj_sent_tag_i),
      .out_valid_o(sent_hold_q),
      .out_ready_i(take_sent),
      .out_data_o (sent_tag_q),
      .count_o    (sent_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_hold_q <= 1'b0;
    end else if (clr_i) begin
      drop_hold_q <= 1'b0;
    end else begin
      if (mj_drop_i) begin
        drop_hold_q <= 1'b1;
      end else if (take_drop) begin
        drop_hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mj_drop_i) begin
      drop_tag_q <= mj_drop_tag_i;
    end
  end

  assign mj_hold_o = sent_hold_q || drop_hold_q;
  assign mj_full_o = (sent_count == 2'd2);

  // --------------------------------------------------------------------------
  // Walk job pick
  // --------------------------------------------------------------------------

  // Queue, pick and store the walk jobs
  assign iss_busy = (s1_valid_q && s1_op_q.kind == OpIssue) ||
      (s2_valid_q && s2_op_q.kind == OpIssue);
  assign walk_load = s1_valid_q && s1_op_q.kind == OpIssue && !s1_op_q.check_only;
  assign walk_send = s2_valid_q && s2_send;

  kh_cmdctx_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .drain_i     (pm_ctl_i.drain),
      .commit_i    (st_commit_i),
      .commit_tag_i(st_tag_i),
      .jram_wr_i   (jram_wr_i),
      .jram_job_i  (jram_job_i),
      .mark_valid_i(s2_valid_q),
      .rd_mark_i   (s2_rd_mark),
      .wr_mark_i   (s2_wr_mark),
      .mark_tag_i  (s2_op_q.tag),
      .cancel_i    (cancel_q),
      .pipe_busy_i (iss_busy),
      .want_o      (walk_want),
      .pick_tag_o  (c0_idx),
      .take_i      (take_issue),
      .load_i      (walk_load),
      .load_tag_i  (s1_op_q.tag),
      .send_i      (walk_send),
      .job_o       (c0_job_o),
      .valid_o     (c0_valid_o),
      .ready_i     (c0_ready_i),
      .busy_o      (walk_busy),
      .rd_busy_o   (walk_rd_busy)
  );

  // --------------------------------------------------------------------------
  // S0: one op per cycle
  // --------------------------------------------------------------------------

  // An abort that waited four cycles goes ahead of everything but a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_wait_q <= '0;
      ev_late_q <= 1'b0;
    end else if (clr_i) begin
      ab_wait_q <= '0;
      ev_late_q <= 1'b0;
    end else begin
      if (!ab_req_i || ab_gnt_o) begin
        ab_wait_q <= '0;
      end else if (!ab_late) begin
        ab_wait_q <= ab_wait_q + 1'b1;
      end
      ev_late_q <= ev_io && !ev_done;
    end
  end

  assign ab_late = (ab_wait_q == 3'd4);

  // Commit, late abort, late event, drop, sent, walk job, event, abort
  assign take_commit = st_commit_i && st_io_i && !clr_i;
  assign take_ab_late = !take_commit && ab_req_i && ab_late && !clr_i;
  assign take_ev_late = !take_commit && !take_ab_late && ev_io && ev_late_q && !clr_i;
  assign take_drop = !take_commit && !take_ab_late && !take_ev_late && drop_hold_q && !clr_i;
  assign take_sent = !take_commit && !take_ab_late && !take_ev_late && !drop_hold_q &&
      sent_hold_q && !clr_i;
  assign take_issue = !take_commit && !take_ab_late && !take_ev_late && !drop_hold_q &&
      !sent_hold_q && walk_want;
  assign take_ev = !take_commit && !take_ab_late && !take_ev_late && !drop_hold_q &&
      !sent_hold_q && !walk_want && ev_io && !clr_i;
  assign take_ab = !take_commit && !take_ab_late && !take_ev_late && !drop_hold_q &&
      !sent_hold_q && !walk_want && !ev_io && ab_req_i && !ab_late && !clr_i;
  assign ab_gnt_o = take_ab_late || take_ab;

  always_comb begin
    s0_op            = '0;
    s0_op.kind       = OpEvent;
    s0_op.tag        = ev_q.tag;
    s0_op.ev_kind    = ev_q.kind;
    s0_op.status     = ev_q.status;
    s0_op.check_only = pm_ctl_i.drain;
    if (take_commit) begin
      s0_op.kind    = OpCommit;
      s0_op.tag     = st_tag_i;
      s0_op.read    = st_read_i;
      s0_op.no_host = st_no_host_i;
    end else if (take_drop) begin
      s0_op.kind = OpMjDrop;
      s0_op.tag  = drop_tag_q;
    end else if (take_sent) begin
      s0_op.kind = OpMjSent;
      s0_op.tag  = sent_tag_q;
    end else if (take_ab_late || take_ab) begin
      s0_op.kind = OpAbort;
      s0_op.tag  = ab_tag_i;
    end else if (take_issue) begin
      s0_op.kind = OpIssue;
      s0_op.tag  = c0_idx;
    end
  end

  assign s0_valid = take_commit || take_ev_late || take_drop || take_sent || take_ab_late ||
      take_issue || take_ev || take_ab;

  // --------------------------------------------------------------------------
  // Tag state RAM and its pipeline
  // --------------------------------------------------------------------------

  kh_rf_1r1w #(
      .Width(EntW),
      .Depth(NumTags)
  ) u_state_ram (
      .clk_i  (clk_i),
      .re_i   (s0_valid),
      .raddr_i(TagAddrW'(s0_op.tag)),
      .rdata_o(st_rdata),
      .we_i   (s2_we),
      .waddr_i(TagAddrW'(s2_op_q.tag)),
      .wdata_i(s2_ent_new)
  );

  // S0 to S1: keep the S2 write that the read misses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (clr_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid) begin
      s1_op_q      <= s0_op;
      s1_fwd_q     <= s2_we && (s2_op_q.tag == s0_op.tag);
      s1_fwd_ent_q <= s2_ent_new;
    end
    if (s1_valid_q) begin
      s2_op_q  <= s1_op_q;
      s2_ent_q <= s1_ent;
    end
  end

  // S1: the newest write of the tag wins over the RAM data
  always_comb begin
    if (s2_we && (s2_op_q.tag == s1_op_q.tag)) begin
      s1_ent = s2_ent_new;
    end else if (s1_fwd_q) begin
      s1_ent = s1_fwd_ent_q;
    end else begin
      s1_ent = ent_t'(st_rdata);
    end
  end

  // S2: apply the op
  // Every effect but the commit needs the tag in flight, which the commit's
  // own S2 sets after writing the whole entry, so the RAM is never read
  // before it was written for the current command.
  assign s2_live = inflight_q[s2_op_q.tag];
  assign s2_cancel_old = cancel_q[s2_op_q.tag];

  always_comb begin
    s2_ent_new    = s2_ent_q;
    s2_set_cancel = 1'b0;
    s2_err_wr     = 1'b0;
    s2_err_status = s2_op_q.status;
    s2_rd_mark    = 1'b0;
    s2_wr_mark    = 1'b0;
    s2_send       = 1'b0;
    case (s2_op_q.kind)
      OpCommit: begin
        s2_ent_new = '{
            host_done: s2_op_q.no_host,
            media_done: 1'b0,
            walk_pend: !s2_op_q.no_host,
            to_buf: !s2_op_q.read && !s2_op_q.no_host,
            err_seen: 1'b0,
            media_held: 1'b0
        };
      end
      OpMjSent: begin
        s2_ent_new.media_held = 1'b1;
        s2_wr_mark = s2_live && s2_ent_q.walk_pend && s2_ent_q.to_buf && !s2_cancel_old &&
            !pm_ctl_i.drain;
      end
      OpMjDrop: begin
        s2_ent_new.media_done = 1'b1;
      end
      OpIssue: begin
        s2_send = s2_live && s2_ent_q.walk_pend && !s2_cancel_old && !pm_ctl_i.drain &&
            !s2_op_q.check_only;
        if (s2_send) begin
          s2_ent_new.walk_pend = 1'b0;
        end
      end
      OpEvent: begin
        case (s2_op_q.ev_kind)
          EvHostDone, EvFwXferDone: s2_ent_new.host_done = 1'b1;
          EvMediaDone: s2_ent_new.media_done = 1'b1;
          EvChunk0Ready: begin
            if (s2_ent_q.walk_pend && !s2_ent_q.to_buf && !s2_cancel_old && !pm_ctl_i.drain) begin
              s2_rd_mark = s2_live;
            end else if (s2_ent_q.walk_pend && (s2_cancel_old || pm_ctl_i.drain)) begin
              s2_ent_new.walk_pend = 1'b0;
              s2_ent_new.host_done = 1'b1;
            end
          end
          EvError: begin
            s2_set_cancel = s2_live;
            if (!s2_ent_q.err_seen) begin
              s2_err_wr = s2_live;
              s2_ent_new.err_seen = 1'b1;
            end
          end
          default: ;
        endcase
      end
      OpAbort: begin
        s2_set_cancel = s2_live && ab_ok_i;
        s2_err_status = abort_status;
        if (!s2_ent_q.err_seen && ab_ok_i) begin
          s2_err_wr = s2_live;
          s2_ent_new.err_seen = 1'b1;
        end
      end
      default: ;
    endcase

    // A command cancelled or drained before its walk job was sent has no host
    // phase, so its host phase is done once its media phase is
    s2_cancel_new = s2_cancel_old || s2_set_cancel;
    if (s2_ent_new.walk_pend && s2_ent_new.media_done && (s2_cancel_new || pm_ctl_i.drain)) begin
      s2_ent_new.walk_pend = 1'b0;
      s2_ent_new.host_done = 1'b1;
    end
  end

  assign s2_we = s2_valid_q && !clr_i && ((s2_op_q.kind == OpCommit) || s2_live);
  assign s2_retire = s2_valid_q && !clr_i && (s2_op_q.kind != OpCommit) && s2_live &&
      s2_ent_new.host_done && s2_ent_new.media_done;
  assign s2_inflight_new = (s2_op_q.kind == OpCommit) || (s2_live && !s2_retire);

  // Count cancelled commands in flight whose media job kh_media holds
  assign s2_cond_old = s2_live && s2_cancel_old && s2_ent_q.media_held && !s2_ent_q.media_done &&
      (s2_op_q.kind != OpCommit);
  assign s2_cond_new = s2_inflight_new && s2_cancel_new && s2_ent_new.media_held &&
      !s2_ent_new.media_done;

  always_comb begin
    mcan_d = mcan_q;
    if (s2_valid_q && s2_cond_new && !s2_cond_old) begin
      mcan_d = mcan_q + 1'b1;
    end else if (s2_valid_q && !s2_cond_new && s2_cond_old) begin
      mcan_d = mcan_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Per-tag flops
  // --------------------------------------------------------------------------

  always_comb begin
    inflight_d  = inflight_q;
    cancel_d    = cancel_q;
    xbusy_d     = xbusy_q;
    xerr_seen_d = xerr_seen_q;

    // New command
    if (st_commit_i) begin
      cancel_d[st_tag_i] = 1'b0;
    end

    // Admin events
    if (ev_valid_q && ev_adm && ev_done && xbusy_q[ev_aidx]) begin
      if (ev_q.kind == EvHostDone || ev_q.kind == EvFwXferDone) begin
        xbusy_d[ev_aidx] = 1'b0;
      end
      if (ev_q.kind == EvError) begin
        cancel_d[ev_q.tag]   = 1'b1;
        xerr_seen_d[ev_aidx] = 1'b1;
      end
    end

    // S2 effects
    if (s2_valid_q) begin
      inflight_d[s2_op_q.tag] = s2_inflight_new;
      if (s2_set_cancel) begin
        cancel_d[s2_op_q.tag] = 1'b1;
      end
    end

    // Firmware transfer start
    if (xs_valid_i) begin
      xbusy_d[AdmIdxW'(xs_tag_i)]     = 1'b1;
      xerr_seen_d[AdmIdxW'(xs_tag_i)] = 1'b0;
      cancel_d[xs_tag_i]              = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q  <= '0;
      cancel_q    <= '0;
      xbusy_q     <= '0;
      xerr_seen_q <= '0;
      mcan_q      <= '0;
    end else if (clr_i) begin
      inflight_q  <= '0;
      cancel_q    <= '0;
      xbusy_q     <= '0;
      xerr_seen_q <= '0;
      mcan_q      <= '0;
    end else begin
      inflight_q  <= inflight_d;
      cancel_q    <= cancel_d;
      xbusy_q     <= xbusy_d;
      xerr_seen_q <= xerr_seen_d;
      mcan_q      <= mcan_d;
    end
  end

  // First error of a firmware transfer
  always_ff @(posedge clk_i) begin
    if (ev_valid_q && ev_adm && ev_q.kind == EvError && xbusy_q[ev_aidx] && !xerr_seen_q[ev_aidx]) begin
      xerr_q[ev_aidx] <= ev_q.status;
    end
  end

  assign cancel_o    = cancel_q;
  assign xfer_busy_o = xbusy_q;

  // Flag cancelled commands that still wait for their media phase
  // kh_media reads the cancel bits with a scan that runs only on its own clock, and a
  // Write that has handed it no chunk leaves it with no work, so this level wakes it.
  // A job still parked here has no context there, so it is left out. Every cancel of a
  // job that kh_media holds also raises the level for one cycle, because after the
  // media phase its context may still hold READY slots that only the scrub frees.
  logic media_cancel_q;
  logic media_cancel_set;

  assign media_cancel_set = s2_valid_q && s2_set_cancel && s2_ent_q.media_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      media_cancel_q <= 1'b0;
    end else if (clr_i) begin
      media_cancel_q <= 1'b0;
    end else begin
      media_cancel_q <= (mcan_d != '0) || media_cancel_set;
    end
  end

  assign media_cancel_o = media_cancel_q;

  // Report the end of a firmware transfer
  assign xd_valid_o  = ev_xd_push;
  assign xd_tag_o    = ev_q.tag;
  assign xd_status_o = xerr_seen_q[ev_aidx] ? xerr_q[ev_aidx] : StatusOk;

  // Abort result, in the S2 cycle that sets the cancel bit
  assign ab_done_o = s2_valid_q && (s2_op_q.kind == OpAbort) && !clr_i;
  assign ab_live_o = s2_live;
  assign ab_err_o  = s2_ent_q.err_seen;

  // Chunks of a cancelled Write can still be on their way to kh_media when it retires
  assign dirty_o = s2_retire && s2_ent_new.to_buf && s2_cancel_new;
  assign dirty_tag_o = s2_op_q.tag;

  // --------------------------------------------------------------------------
  // Retire queue and completions
  // --------------------------------------------------------------------------

  assign err_we = s2_valid_q && s2_err_wr && !clr_i;

  kh_cmdctx_cpl #(
      .Cfg (Cfg),
      .SetW(SetW),
      .WayW(WayW)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .ret_valid_i    (s2_retire),
      .ret_tag_i      (s2_op_q.tag),
      .ret_err_i      (s2_ent_new.err_seen),
      .err_we_i       (err_we),
      .err_tag_i      (s2_op_q.tag),
      .err_status_i   (s2_err_status),
      .fc_valid_i     (fc_valid_i),
      .fc_tag_i       (fc_tag_i),
      .fc_dw0_i       (fc_dw0_i),
      .fc_status_i    (fc_status_i),
      .fc_ready_o     (fc_ready_o),
      .ctx_req_o      (ctx_req_o),
      .ctx_tag_o      (ctx_tag_o),
      .ctx_gnt_i      (ctx_gnt_i),
      .ctx_rsp_i      (ctx_rsp_i),
      .ctx_sqid_i     (ctx_sqid_i),
      .ctx_cqid_i     (ctx_cqid_i),
      .ctx_cid_i      (ctx_cid_i),
      .ctx_tracked_i  (ctx_tracked_i),
      .ctx_set_i      (ctx_set_i),
      .ctx_way_i      (ctx_way_i),
      .free_o         (free_o),
      .free_set_o     (free_set_o),
      .free_way_o     (free_way_o),
      .fail_cpl_i     (fail_cpl_i),
      .fail_valid_i   (fail_valid_i),
      .fail_ready_o   (fail_ready_o),
      .cpl_req_o      (cpl_req_o),
      .cpl_req_valid_o(cpl_req_valid_o),
      .cpl_req_ready_i(cpl_req_ready_i),
      .busy_o         (cpl_busy)
  );

  // Sink fields that this stage does not use
  logic unused_fields;
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, sent_in_ready};

  // During a drain kh_ptrwalk takes no walk job, and the phases of commands in
  // flight are the work of the units that hold them, so only work that moves
  // on by itself keeps the unit busy. The clear then drops the rest. The Read
  // queue empties in a drain too, because each ready Read is handed over once.
  assign busy_o = (!pm_ctl_i.drain && ((|inflight_q) || (|xbusy_q) || walk_busy)) || walk_rd_busy ||
      ev_valid_q || sent_hold_q || drop_hold_q || s1_valid_q || s2_valid_q || cpl_busy;
`ifndef SYNTHESIS
  // Firmware transfer ends are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    xd_valid_o && !xd_ready_i |=> xd_valid_o && xd_tag_o == $past(
      xd_tag_o
  ));

  // One op per cycle at S0
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_commit, take_ev_late, take_drop, take_sent, take_ab_late, take_issue, take_ev, take_ab}
  ));

  // A held media job is never overwritten, and mjob waits while one is held
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) mj_drop_i |-> !drop_hold_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) mj_sent_i |-> sent_in_ready);

  // Waits are bounded: a late event goes in its next cycle without a commit
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ev_io && ev_late_q && !take_commit && !take_ab_late |-> take_ev_late);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) ab_req_i |-> ##[0:40] ab_gnt_o);

  // Retire only commands in flight with both phases done
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_retire |-> inflight_q[s2_op_q.tag] && s2_ent_new.host_done && s2_ent_new.media_done);

  // A commit starts on a tag that is idle, and its S2 finds it idle too
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_commit_i |-> !inflight_q[st_tag_i]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_op_q.kind == OpCommit |-> !s2_live);

  // A command waiting for its walk job has no host phase done yet
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_we && s2_op_q.kind != OpCommit |-> !(s2_ent_new.walk_pend && s2_ent_new.host_done));

  // Only a command waiting for its walk job is marked ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_rd_mark || s2_wr_mark |-> s2_ent_q.walk_pend);

  // The media job of a command in flight is taken once
  // Its op can reach S2 after a done event that passed it at S0, so only a
  // second take is an error.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_op_q.kind == OpMjSent && s2_live |-> !s2_ent_q.media_held);

  // Only a cancelled media job of a command in flight is dropped
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_op_q.kind == OpMjDrop |-> s2_live && s2_cancel_old &&
    !s2_ent_q.media_done && !s2_ent_q.media_held);

  // Firmware transfers only on admin tags, one at a time each
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xs_valid_i |-> (32'(xs_tag_i) < AdmTags) && !xbusy_q[AdmIdxW'(xs_tag_i)]);

  // An error reaches the pipeline before the last done event of its command. A
  // command that already has an error may take more, because only the first counts.
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    s2_valid_q && s2_op_q.kind == OpEvent && s2_op_q.ev_kind == EvError |->
    s2_cancel_old || (s2_live && !(s2_ent_q.host_done && s2_ent_q.media_done)));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    ev_valid_q && ev_q.kind == EvError && ev_adm |-> cancel_q[ev_q.tag] || xbusy_q[ev_aidx]);

  // The cancelled-media count matches the flops and the RAM
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mcan_q) <= NumTags);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q == '0 |-> mcan_q == '0);
`endif

endmodule
