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
  logic [NumTags-1:0] rd_ready_q, rd_ready_d;
  logic [NumTags-1:0] wr_ready_q, wr_ready_d;
  logic [NumTags-1:0] queued_q, queued_d;
  logic [NumTags-1:0] rd_queued_q, rd_queued_d;
  logic [AdmTags-1:0] xbusy_q, xbusy_d;
  logic [AdmTags-1:0] xerr_seen_q, xerr_seen_d;
  kh_status_t                   xerr_q          [AdmTags];
  logic         [   CountW-1:0] mcan_q;
  logic         [   CountW-1:0] mcan_d;

  // Event register
  logic         [NumEvtSrc-1:0] ev_gnt;
  logic         [     SrcW-1:0] ev_gnt_idx;
  logic                         ev_load;
  logic                         ev_valid_q;
  kh_evt_t                      ev_q;
  logic                         ev_done;
  logic                         ev_adm;
  logic                         ev_io;
  logic         [  AdmIdxW-1:0] ev_aidx;
  logic                         ev_xd_push;
  logic                         ev_late_q;

  // Media job holding registers
  logic                         sent_hold_q;
  logic         [     TagW-1:0] sent_tag_q;
  logic                         sent_in_ready;
  logic         [          1:0] sent_count;
  logic                         drop_hold_q;
  logic         [     TagW-1:0] drop_tag_q;

  // Abort wait
  logic         [          2:0] ab_wait_q;
  logic                         ab_late;

  // Walk job pick
  logic                         rq_head_valid;
  logic         [     TagW-1:0] rq_head;
  logic                         rq_empty;
  logic                         rq_ok;
  logic                         rq_drop;
  logic                         rq_pop;
  logic                         rq_push;
  logic                         rd_pick;
  logic                         wq_head_valid;
  logic         [     TagW-1:0] wq_head;
  logic                         wq_empty;
  logic                         wq_ok;
  logic                         wq_drop;
  logic                         wq_pop;
  logic                         wq_push;
  logic                         wr_turn_q;
  logic                         iss_busy;
  logic                         iss_want;
  logic                         check_want;
  logic                         pick_write;
  logic                         iss_write;
  logic         [     TagW-1:0] c0_idx;
  logic                         c0_valid_q;
  kh_walk_job_t                 c0_job_q;
  logic         [     JobW-1:0] jram_rdata;
  rd_job_t                      jram_wjob;
  rd_job_t                      jram_rjob;

  // S0 choice
  logic                         take_commit;
  logic                         take_ev_late;
  logic                         take_drop;
  logic                         take_sent;
  logic                         take_ab_late;
  logic                         take_issue;
  logic                         take_ev;
  logic                         take_ab;
  logic                         s0_valid;
  op_t                          s0_op;

  // Pipeline registers
  logic                         s1_valid_q;
  op_t                          s1_op_q;
  logic                         s1_fwd_q;
  ent_t                         s1_fwd_ent_q;
  ent_t                         s1_ent;
  logic                         s2_valid_q;
  op_t                          s2_op_q;
  ent_t                         s2_ent_q;
  logic         [     EntW-1:0] st_rdata;

  // S2 results
  logic                         s2_live;
  logic                         s2_cancel_old;
  logic                         s2_cancel_new;
  logic                         s2_set_cancel;
  logic                         s2_we;
  ent_t                         s2_ent_new;
  logic                         s2_err_wr;
  kh_status_t                   s2_err_status;
  logic                         s2_rd_mark;
  logic                         s2_wr_mark;
  logic                         s2_send;
  logic                         s2_retire;
  logic                         s2_inflight_new;
  logic                         s2_cond_old;
  logic                         s2_cond_new;

  // Retire queue
  ret_t                         ret_in;
  logic                         ret_out_valid;
  ret_t                         ret_out;
  logic                         ret_pop;
  logic                         ret_empty;

  // Error RAM
  logic         [  StatusW-1:0] eram_rdata;

  // Completion pipeline
  logic                         cp_sel_fw;
  logic                         cp_src_valid;
  logic         [     TagW-1:0] cp_src_tag;
  logic                         cp_need_err;
  logic                         cp_can;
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

  // --------------------------------------------------------------------------
  // Event register
  // --------------------------------------------------------------------------

  // Pick the oldest waiting event
  // Events of one command can come from several sources, and the first error
  // is the first one taken at the ports, so the sources are served in arrival
  // order. An event waits in its port register while the pipeline is busy,
  // and a later one from another source must not pass it. Events that arrive
  // in one cycle go in source order.
  logic [NumEvtSrc-1:0]                waiting_q;
  logic [NumEvtSrc-1:0]                arriving;
  logic [NumEvtSrc-1:0][NumEvtSrc-1:0] older_q;
  logic [NumEvtSrc-1:0][NumEvtSrc-1:0] ahead;

  assign arriving = evt_valid_i & ~waiting_q;

  always_comb begin
    for (int unsigned a = 0; a < NumEvtSrc; a++) begin
      for (int unsigned b = 0; b < NumEvtSrc; b++) begin
        // Source a is ahead of source b
        if (a == b) begin
          ahead[a][b] = 1'b0;
        end else if (waiting_q[a] && waiting_q[b]) begin
          ahead[a][b] = older_q[a][b];
        end else begin
          ahead[a][b] = waiting_q[a] || (arriving[a] && arriving[b] && (a < b));
        end
      end
    end
    for (int unsigned b = 0; b < NumEvtSrc; b++) begin
      ev_gnt[b] = evt_valid_i[b];
      for (int unsigned a = 0; a < NumEvtSrc; a++) begin
        if (evt_valid_i[a] && ahead[a][b]) begin
          ev_gnt[b] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    ev_gnt_idx = '0;
    for (int unsigned b = 0; b < NumEvtSrc; b++) begin
      if (ev_gnt[b]) begin
        ev_gnt_idx = SrcW'(b);
      end
    end
  end

  // Remember the order of the waiting events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      older_q   <= '0;
    end else if (clr_i) begin
      waiting_q <= '0;
      older_q   <= '0;
    end else begin
      waiting_q <= evt_valid_i & ~evt_ready_o;
      for (int unsigned a = 0; a < NumEvtSrc; a++) begin
        for (int unsigned b = 0; b < NumEvtSrc; b++) begin
          if (arriving[a] || arriving[b]) begin
            older_q[a][b] <= ahead[a][b];
          end
        end
      end
    end
  end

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

  // Queue Write and DSM walk jobs in the order they were marked
  // A tag is queued at most once. A mark for a tag whose old entry is still
  // queued reuses that entry, which the head check below accepts. The marks
  // come from the S2 operation, which is held after its pass, so the push also
  // needs the stage valid.
  assign wq_push = s2_valid_q && s2_wr_mark && !clr_i &&
      (!queued_q[s2_op_q.tag] || (wq_pop && wq_head == s2_op_q.tag));

  kh_cmdctx_tagq #(
      .T    (logic [TagW-1:0]),
      .Depth(NumTags)
  ) u_walk_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (wq_push),
      .push_data_i (s2_op_q.tag),
      .head_valid_o(wq_head_valid),
      .head_o      (wq_head),
      .pop_i       (wq_pop),
      .empty_o     (wq_empty)
  );

  // Queue Reads in the order their chunk 0 became ready
  // As in the Write queue, a tag is queued at most once, and a stale entry
  // left by a cancelled Read serves the tag's next Read once it is ready.
  assign rq_push = s2_valid_q && s2_rd_mark && !clr_i &&
      (!rd_queued_q[s2_op_q.tag] || (rq_pop && rq_head == s2_op_q.tag));

  kh_cmdctx_tagq #(
      .T    (logic [TagW-1:0]),
      .Depth(NumTags)
  ) u_read_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (rq_push),
      .push_data_i (s2_op_q.tag),
      .head_valid_o(rq_head_valid),
      .head_o      (rq_head),
      .pop_i       (rq_pop),
      .empty_o     (rq_empty)
  );

  // Issue a walk job, Write queue and Reads in turn
  // A queue head whose command no longer waits for it, because it was
  // cancelled or its tag was reused, is dropped without a slot. In a drain no
  // job is sent, and each ready Read is handed to the pipeline once so that
  // the imply rule can end its host phase.
  assign wq_ok = wr_ready_q[wq_head] && !cancel_q[wq_head];
  assign rq_ok = rd_ready_q[rq_head] && !cancel_q[rq_head];
  assign rd_pick = rq_head_valid && rq_ok;
  assign iss_busy = (s1_valid_q && s1_op_q.kind == OpIssue) ||
      (s2_valid_q && s2_op_q.kind == OpIssue);
  assign iss_want = !iss_busy && !c0_valid_q && !pm_ctl_i.drain && !clr_i &&
      ((wq_head_valid && wq_ok) || rd_pick);
  assign check_want = !iss_busy && pm_ctl_i.drain && !clr_i && rd_pick;
  assign pick_write = wq_head_valid && wq_ok && (!rd_pick || wr_turn_q);
  assign iss_write = pick_write && !pm_ctl_i.drain;
  assign c0_idx = iss_write ? wq_head : rq_head;
  assign wq_drop = wq_head_valid && !wq_ok && !pm_ctl_i.drain && !clr_i;
  assign wq_pop = (take_issue && iss_write) || wq_drop;

  // Drop a Read queue head that was cancelled or whose tag moved on, drain or not
  assign rq_drop = rq_head_valid && !rq_ok && !clr_i;
  assign rq_pop = (take_issue && !iss_write) || rq_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_turn_q <= 1'b0;
    end else if (clr_i) begin
      wr_turn_q <= 1'b0;
    end else if (take_issue && !pm_ctl_i.drain) begin
      wr_turn_q <= !pick_write;
    end
  end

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
      !sent_hold_q && (iss_want || check_want);
  assign take_ev = !take_commit && !take_ab_late && !take_ev_late && !drop_hold_q &&
      !sent_hold_q && !(iss_want || check_want) && ev_io && !clr_i;
  assign take_ab = !take_commit && !take_ab_late && !take_ev_late && !drop_hold_q &&
      !sent_hold_q && !(iss_want || check_want) && !ev_io && ab_req_i && !ab_late && !clr_i;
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
    rd_ready_d  = rd_ready_q;
    wr_ready_d  = wr_ready_q;
    queued_d    = queued_q;
    rd_queued_d = rd_queued_q;
    xbusy_d     = xbusy_q;
    xerr_seen_d = xerr_seen_q;

    // New command
    if (st_commit_i) begin
      cancel_d[st_tag_i]   = 1'b0;
      rd_ready_d[st_tag_i] = 1'b0;
      wr_ready_d[st_tag_i] = 1'b0;
    end

    // Picked or dropped walk jobs
    if (take_issue && !iss_write) begin
      rd_ready_d[rq_head] = 1'b0;
    end
    if (rq_pop) begin
      rd_queued_d[rq_head] = 1'b0;
    end
    if (wq_pop) begin
      wr_ready_d[wq_head] = 1'b0;
      queued_d[wq_head]   = 1'b0;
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
      if (s2_rd_mark) begin
        rd_ready_d[s2_op_q.tag] = 1'b1;
      end
      if (s2_wr_mark) begin
        wr_ready_d[s2_op_q.tag] = 1'b1;
      end
    end
    if (wq_push) begin
      queued_d[s2_op_q.tag] = 1'b1;
    end
    if (rq_push) begin
      rd_queued_d[s2_op_q.tag] = 1'b1;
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
      rd_ready_q  <= '0;
      wr_ready_q  <= '0;
      queued_q    <= '0;
      rd_queued_q <= '0;
      xbusy_q     <= '0;
      xerr_seen_q <= '0;
      mcan_q      <= '0;
    end else if (clr_i) begin
      inflight_q  <= '0;
      cancel_q    <= '0;
      rd_ready_q  <= '0;
      wr_ready_q  <= '0;
      queued_q    <= '0;
      rd_queued_q <= '0;
      xbusy_q     <= '0;
      xerr_seen_q <= '0;
      mcan_q      <= '0;
    end else begin
      inflight_q  <= inflight_d;
      cancel_q    <= cancel_d;
      rd_ready_q  <= rd_ready_d;
      wr_ready_q  <= wr_ready_d;
      queued_q    <= queued_d;
      rd_queued_q <= rd_queued_d;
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
  // Retire queue
  // --------------------------------------------------------------------------

  // Each retire is one S2 and clears the in-flight bit, so a tag is queued at
  // most once and a queue of one entry per tag never fills
  assign ret_in = '{tag: s2_op_q.tag, err: s2_ent_new.err_seen};

  kh_cmdctx_tagq #(
      .T    (ret_t),
      .Depth(NumTags)
  ) u_ret_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .push_i      (s2_retire),
      .push_data_i (ret_in),
      .head_valid_o(ret_out_valid),
      .head_o      (ret_out),
      .pop_i       (ret_pop),
      .empty_o     (ret_empty)
  );

  // First error of each I/O command
  kh_rf_1r1w #(
      .Width(StatusW),
      .Depth(NumTags)
  ) u_err_ram (
      .clk_i  (clk_i),
      .re_i   (cp_issue && cp_need_err),
      .raddr_i(TagAddrW'(cp_src_tag)),
      .rdata_o(eram_rdata),
      .we_i   (s2_valid_q && s2_err_wr && !clr_i),
      .waddr_i(TagAddrW'(s2_op_q.tag)),
      .wdata_i(s2_err_status)
  );

  // --------------------------------------------------------------------------
  // Walk job RAM
  // --------------------------------------------------------------------------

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

  // The entry commit owns S0 in its cycle, so a pick never meets the write
  kh_sram_sp #(
      .Width(JobW),
      .Depth(NumTags)
  ) u_job_ram (
      .clk_i  (clk_i),
      .en_i   (jram_wr_i || (take_issue && !pm_ctl_i.drain)),
      .we_i   (jram_wr_i),
      .addr_i (jram_wr_i ? jram_job_i.tag : c0_idx),
      .wdata_i(jram_wjob),
      .rdata_o(jram_rdata)
  );

  assign jram_rjob = rd_job_t'(jram_rdata);

  // Take the job at S1 and offer it if S2 still finds it wanted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_valid_q <= 1'b0;
    end else if (clr_i) begin
      c0_valid_q <= 1'b0;
    end else begin
      if (s2_valid_q && s2_send) begin
        c0_valid_q <= 1'b1;
      end else if (c0_ready_i) begin
        c0_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && s1_op_q.kind == OpIssue && !s1_op_q.check_only) begin
      c0_job_q <= '{
          tag: s1_op_q.tag,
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

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------

  // Choose the next completion to look up
  assign cp_sel_fw = fc_valid_i;
  assign cp_src_valid = fc_valid_i || ret_out_valid;
  assign cp_src_tag = cp_sel_fw ? fc_tag_i : ret_out.tag;
  assign cp_need_err = !cp_sel_fw && ret_out.err;
  assign cp_can = !cp1_valid_q && (!cp2_valid_q || cp2_push);
  assign ctx_req_o = cp_src_valid && cp_can;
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
                           jram_job_i.slot, cfifo_count, sent_in_ready};

  // During a drain kh_ptrwalk takes no walk job, and the phases of commands in
  // flight are the work of the units that hold them, so only work that moves
  // on by itself keeps the unit busy. The clear then drops the rest. The Read
  // queue empties in a drain too, because each ready Read is handed over once.
  assign busy_o = (!pm_ctl_i.drain && ((|inflight_q) || (|xbusy_q) || c0_valid_q || !wq_empty)) ||
      !rq_empty || ev_valid_q || sent_hold_q || drop_hold_q || s1_valid_q ||
      s2_valid_q || !ret_empty || cp1_valid_q || cp2_valid_q || cpl_req_valid_o;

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

  // One event source at a time, and no event passes an older one
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ev_gnt));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|evt_valid_i) |-> (|ev_gnt));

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

  // A marked Write or DSM walk job has its tag queued
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_ready_q & ~queued_q) == '0);

  // A ready Read that is not cancelled has its tag queued
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_ready_q & ~cancel_q & ~rd_queued_q) == '0);

  // Reads and Writes are marked on their own vectors
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_ready_q & wr_ready_q) == '0);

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

  // The job RAM is never read and written in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(jram_wr_i && take_issue && !pm_ctl_i.drain));

  // The cancelled-media count matches the flops and the RAM
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mcan_q) <= NumTags);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q == '0 |-> mcan_q == '0);

  // A Write walk queue head that cannot go is dropped within a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    wq_head_valid && !wq_ok && !pm_ctl_i.drain |-> wq_pop);

  // A Read queue head that cannot go is dropped, drain or not
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rq_head_valid && !rq_ok |-> rq_pop);
`endif

endmodule
