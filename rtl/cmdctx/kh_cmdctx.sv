// Command context unit

module kh_cmdctx
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type sqe_t = kh_pkg::kh_sqe_t,
    parameter type walk_job_t = kh_pkg::kh_walk_job_t,
    parameter type media_job_t = kh_pkg::kh_media_job_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter type cpl_req_t = kh_pkg::kh_cpl_req_t,
    parameter type tag_ret_t = kh_pkg::kh_tag_ret_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    output logic       busy_o,
    input  kh_pm_ctl_t pm_ctl_i,

    // Fetched entries, one channel per kind
    input  sqe_t [NumSqeKinds-1:0] sqe_i,
    input  logic [NumSqeKinds-1:0] sqe_valid_i,
    output logic [NumSqeKinds-1:0] sqe_ready_o,

    // Arbitration settings and SQ classes
    input kh_arb_set_t                           arb_set_i,
    input logic        [Cfg.num_queues-1:0][1:0] sq_prio_i,

    // Jobs
    output walk_job_t        walk_job_o,
    output logic             walk_job_valid_o,
    input  logic             walk_job_ready_i,
    output media_job_t       media_job_o,
    output logic             media_job_valid_o,
    input  logic             media_job_ready_i,
    input  logic       [2:0] media_room_i,

    // Events
    input  evt_t [NumEvtSrc-1:0] evt_i,
    input  logic [NumEvtSrc-1:0] evt_valid_i,
    output logic [NumEvtSrc-1:0] evt_ready_o,

    // Completions and tag returns
    output cpl_req_t cpl_req_o,
    output logic     cpl_req_valid_o,
    input  logic     cpl_req_ready_i,
    input  tag_ret_t tag_ret_i,
    input  logic     tag_ret_valid_i,
    output logic     tag_ret_ready_o,

    output logic [Cfg.num_tags-1:0] cancel_o,
    output logic                    media_cancel_o,

    // Chunk ends and fills moving on the host-to-media path
    input logic pi_chunk_in_i,
    input logic pi_chunk_out_i,
    input logic buf_chunk_out_i,
    input logic buf_fill_out_i,
    input logic media_fill_out_i,

    // Firmware window
    input  kh_rb_req_t rb_req_i,
    output kh_rb_rsp_t rb_rsp_o,
    output logic       irq_o
);

  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = 256;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned AdmTags = Cfg.admin_tags;
  localparam int unsigned NumNs = Cfg.namespaces;

  // Tags
  logic                            io_tag_valid;
  logic          [ TagW-1:0]       io_tag;
  logic                            io_tag_take;
  logic                            io_next;
  logic                            adm_tag_valid;
  logic          [ TagW-1:0]       adm_tag;
  logic                            adm_tag_take;

  // Settings
  logic          [NumNs-1:0]       ns_valid;
  logic          [NumNs-1:0][63:0] ns_size;
  kh_fmt_t       [NumNs-1:0]       ns_fmt;
  logic          [      3:0]       mdts;

  // CID table
  logic                            lk_req;
  logic          [ QidW-1:0]       lk_sqid;
  logic          [ CidW-1:0]       lk_cid;
  logic          [ SetW-1:0]       lk_set;
  logic                            lk_gnt;
  logic                            lk_hold;
  logic                            lk_cap;
  logic          [ QidW-1:0]       cmp_sqid;
  logic          [ CidW-1:0]       cmp_cid;
  logic          [ SetW-1:0]       cmp_set;
  logic                            cmp_dup;
  logic                            cmp_free;
  logic          [ WayW-1:0]       cmp_way;
  logic                            ins_pend;
  logic                            ins_busy;
  logic                            ins_commit;
  logic          [ SetW-1:0]       ins_set;
  logic          [ WayW-1:0]       ins_way;
  logic          [ QidW-1:0]       ins_sqid;
  logic          [ CidW-1:0]       ins_cid;
  logic          [ TagW-1:0]       ins_tag;
  logic                            cid_free;
  logic          [ SetW-1:0]       cid_free_set;
  logic          [ WayW-1:0]       cid_free_way;
  logic                            cid_ab_req;
  logic          [ QidW-1:0]       cid_ab_sqid;
  logic          [ CidW-1:0]       cid_ab_cid;
  logic                            cid_ab_gnt;
  logic                            cid_ab_rsp;
  logic                            cid_ab_hit;
  logic          [ TagW-1:0]       cid_ab_tag;
  logic                            cid_busy;

  // Context
  logic                            ctx_wr;
  logic          [ TagW-1:0]       ctx_wr_tag;
  logic          [ QidW-1:0]       ctx_wr_sqid;
  logic          [ QidW-1:0]       ctx_wr_cqid;
  logic          [ CidW-1:0]       ctx_wr_cid;
  logic          [      7:0]       ctx_wr_opc;
  logic                            ctx_wr_tracked;
  logic                            ctx_cpl_req;
  logic          [ TagW-1:0]       ctx_cpl_tag;
  logic                            ctx_cpl_gnt;
  logic                            ctx_cpl_rsp;
  logic                            ctx_ab_req;
  logic          [ TagW-1:0]       ctx_ab_tag;
  logic                            ctx_ab_gnt;
  logic                            ctx_ab_rsp;
  logic          [ QidW-1:0]       ctx_rd_sqid;
  logic          [ QidW-1:0]       ctx_rd_cqid;
  logic          [ CidW-1:0]       ctx_rd_cid;
  logic          [      7:0]       ctx_rd_opc;
  logic                            ctx_rd_tracked;
  logic          [ SetW-1:0]       ctx_rd_set;
  logic          [ WayW-1:0]       ctx_rd_way;

  // Admin entries
  logic                            adm_wr;
  logic          [ TagW-1:0]       adm_wr_tag;
  logic          [ SqeW-1:0]       adm_wr_sqe;
  logic                            mbox_push;
  logic          [ TagW-1:0]       mbox_tag;
  logic          [ QidW-1:0]       mbox_sqid;
  logic                            mbox_ready;

  // Dispatch
  kh_media_job_t                   ent_media;
  logic                            ent_media_valid;
  logic                            ent_media_read;
  logic                            ent_media_single;
  kh_walk_job_t                    ent_walk;
  logic                            ent_walk_valid;
  logic                            mj_sent;
  logic          [ TagW-1:0]       mj_sent_tag;
  logic                            mj_drop;
  logic          [ TagW-1:0]       mj_drop_tag;
  logic                            mjob_busy;
  kh_cpl_req_t                     fail_cpl;
  logic                            fail_valid;
  logic                            fail_ready;
  logic                            st_commit;
  logic          [ TagW-1:0]       st_tag;
  logic                            st_io;
  logic                            st_read;
  logic                            st_no_host;
  logic                            entry_busy;

  // Walk job sources
  localparam int unsigned WalkSrc = 2;
  localparam int unsigned SrcStored = 0;
  localparam int unsigned SrcFw = 1;
  kh_walk_job_t [  WalkSrc-1:0] wsrc_job;
  logic         [  WalkSrc-1:0] wsrc_valid;
  logic         [  WalkSrc-1:0] wsrc_ready;
  logic         [  WalkSrc-1:0] wsrc_gnt;
  logic         [          0:0] wsrc_idx;
  logic                         wout_in_ready;
  logic         [          1:0] wout_count;

  // Retire and firmware
  logic                         ab_commit;
  logic         [     TagW-1:0] ab_commit_tag;
  logic                         ab_gnt;
  logic                         ab_ok;
  logic                         ab_done;
  logic                         ab_live;
  logic                         ab_err;
  logic                         mj_hold;
  logic                         mj_full;
  logic                         xs_valid;
  logic         [     TagW-1:0] xs_tag;
  logic                         xd_valid;
  logic         [     TagW-1:0] xd_tag;
  kh_status_t                   xd_status;
  logic                         xd_ready;
  logic         [  AdmTags-1:0] xfer_busy;
  logic                         fc_valid;
  logic         [     TagW-1:0] fc_tag;
  logic         [         31:0] fc_dw0;
  kh_status_t                   fc_status;
  logic                         fc_ready;
  logic                         retire_busy;
  logic                         dirty;
  logic         [     TagW-1:0] dirty_tag;
  logic                         fence_busy;
  logic                         ab_req_valid;
  logic         [     QidW-1:0] ab_req_sqid;
  logic         [     CidW-1:0] ab_req_cid;
  logic                         ab_req_ready;
  logic                         ab_res_valid;
  logic         [          1:0] ab_res_reason;
  logic         [     TagW-1:0] ab_res_tag;
  logic                         abort_busy;
  logic                         fw_busy;

  // Inputs from the unit's neighbours
  // Every input handshake is held off until the first cycle after reset, so no
  // port takes a transfer while the logic behind it is in reset.
  logic                         live_q;
  logic         [NumEvtSrc-1:0] evt_valid;
  logic         [NumEvtSrc-1:0] evt_ready;
  logic                         tag_ret_valid;
  logic                         tag_ret_ready;
  kh_rb_req_t                   rb_req;
  kh_rb_rsp_t                   rb_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Hold entries and events in a register at the port
  // Each port ready is a flop, raised only after a cycle in which the sender
  // offered a transfer and the register will be empty. A port whose clock was
  // gated therefore shows ready low when the clock returns. Entries are refused
  // from the cycle after the drain rises, and kh_pm raises the drain at least
  // two cycles before the clear, so no entry is taken in a clear. An I/O entry
  // is taken only if an I/O tag is there in the next cycle. Only the held entry
  // takes tags, so that tag is still offered when it moves on. An admin entry
  // waits for its tag in its own register, which nothing else uses.
  logic [NumSqeKinds-1:0] sqe_valid;
  logic [NumSqeKinds-1:0] sqe_ready;
  logic [NumSqeKinds-1:0] sqe_room;
  logic [NumSqeKinds-1:0] sqe_held_q;
  logic [NumSqeKinds-1:0] sqe_held_d;
  logic [NumSqeKinds-1:0] sqe_port_ready_q;
  sqe_t [NumSqeKinds-1:0] sqe_q;
  logic [  NumEvtSrc-1:0] evt_held_q;
  logic [  NumEvtSrc-1:0] evt_held_d;
  logic [  NumEvtSrc-1:0] evt_port_ready_q;
  evt_t [  NumEvtSrc-1:0] evt_q;

  assign sqe_held_d = (sqe_valid_i & sqe_port_ready_q) | (sqe_held_q & ~sqe_ready);
  assign sqe_room[SqeIo] = io_next;
  assign sqe_room[SqeAdmin] = 1'b1;
  assign evt_held_d = (evt_valid_i & evt_port_ready_q) | (evt_held_q & ~evt_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sqe_held_q <= '0;
      sqe_port_ready_q <= '0;
      evt_held_q <= '0;
      evt_port_ready_q <= '0;
    end else if (clr_i) begin
      sqe_held_q <= '0;
      sqe_port_ready_q <= '0;
      evt_held_q <= '0;
      evt_port_ready_q <= '0;
    end else begin
      sqe_held_q <= sqe_held_d;
      sqe_port_ready_q <= sqe_valid_i & ~sqe_held_d & sqe_room & {NumSqeKinds{!pm_ctl_i.drain}};
      evt_held_q <= evt_held_d;
      evt_port_ready_q <= evt_valid_i & ~evt_held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSqeKinds; k++) begin
      if (sqe_valid_i[k] && sqe_port_ready_q[k]) begin
        sqe_q[k] <= sqe_i[k];
      end
    end
    for (int s = 0; s < NumEvtSrc; s++) begin
      if (evt_valid_i[s] && evt_port_ready_q[s]) begin
        evt_q[s] <= evt_i[s];
      end
    end
  end

  assign sqe_valid = sqe_held_q;
  assign sqe_ready_o = sqe_port_ready_q;
  assign evt_valid = evt_held_q;
  assign evt_ready_o = evt_port_ready_q;
  assign tag_ret_valid = tag_ret_valid_i && live_q;
  assign tag_ret_ready_o = tag_ret_ready && live_q;

  always_comb begin
    rb_req = rb_req_i;
    rb_req.valid = rb_req_i.valid && live_q;
    rb_rsp_o = rb_rsp;
    rb_rsp_o.ready = rb_rsp.ready && live_q;
  end

  kh_cmdctx_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .io_valid_o     (io_tag_valid),
      .io_tag_o       (io_tag),
      .io_take_i      (io_tag_take),
      .io_next_o      (io_next),
      .adm_valid_o    (adm_tag_valid),
      .adm_tag_o      (adm_tag),
      .adm_take_i     (adm_tag_take),
      .tag_ret_i      (tag_ret_i),
      .tag_ret_valid_i(tag_ret_valid),
      .tag_ret_ready_o(tag_ret_ready),
      .dirty_i        (dirty),
      .dirty_tag_i    (dirty_tag),
      .pi_chunk_in_i   (pi_chunk_in_i),
      .pi_chunk_out_i  (pi_chunk_out_i),
      .buf_chunk_out_i (buf_chunk_out_i),
      .buf_fill_out_i  (buf_fill_out_i),
      .media_fill_out_i(media_fill_out_i),
      .drain_i         (pm_ctl_i.drain),
      .fence_busy_o    (fence_busy)
  );

  kh_cmdctx_entry #(
      .Cfg (Cfg),
      .SetW(SetW),
      .WayW(WayW)
  ) u_entry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .pm_ctl_i       (pm_ctl_i),
      .sqe_i          (sqe_q),
      .sqe_valid_i    (sqe_valid),
      .sqe_ready_o    (sqe_ready),
      .io_tag_valid_i (io_tag_valid),
      .io_tag_i       (io_tag),
      .io_tag_take_o  (io_tag_take),
      .adm_tag_valid_i(adm_tag_valid),
      .adm_tag_i      (adm_tag),
      .adm_tag_take_o (adm_tag_take),
      .ns_valid_i     (ns_valid),
      .ns_size_i      (ns_size),
      .ns_fmt_i       (ns_fmt),
      .mdts_i         (mdts),
      .lk_req_o       (lk_req),
      .lk_sqid_o      (lk_sqid),
      .lk_cid_o       (lk_cid),
      .lk_set_i       (lk_set),
      .lk_gnt_i       (lk_gnt),
      .lk_hold_o      (lk_hold),
      .lk_cap_o       (lk_cap),
      .cmp_sqid_o     (cmp_sqid),
      .cmp_cid_o      (cmp_cid),
      .cmp_set_o      (cmp_set),
      .cmp_dup_i      (cmp_dup),
      .cmp_free_i     (cmp_free),
      .cmp_way_i      (cmp_way),
      .ins_pend_o     (ins_pend),
      .ins_busy_o     (ins_busy),
      .ins_commit_o   (ins_commit),
      .ins_set_o      (ins_set),
      .ins_way_o      (ins_way),
      .ins_sqid_o     (ins_sqid),
      .ins_cid_o      (ins_cid),
      .ins_tag_o      (ins_tag),
      .ctx_wr_o       (ctx_wr),
      .ctx_tag_o      (ctx_wr_tag),
      .ctx_sqid_o     (ctx_wr_sqid),
      .ctx_cqid_o     (ctx_wr_cqid),
      .ctx_cid_o      (ctx_wr_cid),
      .ctx_opc_o      (ctx_wr_opc),
      .ctx_tracked_o  (ctx_wr_tracked),
      .adm_wr_o       (adm_wr),
      .adm_wr_tag_o   (adm_wr_tag),
      .adm_wr_sqe_o   (adm_wr_sqe),
      .mbox_push_o    (mbox_push),
      .mbox_tag_o     (mbox_tag),
      .mbox_sqid_o    (mbox_sqid),
      .mbox_ready_i   (mbox_ready),
      .media_job_o    (ent_media),
      .media_valid_o  (ent_media_valid),
      .media_read_o   (ent_media_read),
      .media_single_o (ent_media_single),
      .walk_job_o     (ent_walk),
      .walk_valid_o   (ent_walk_valid),
      .fail_cpl_o     (fail_cpl),
      .fail_valid_o   (fail_valid),
      .fail_ready_i   (fail_ready),
      .st_commit_o    (st_commit),
      .st_tag_o       (st_tag),
      .st_io_o        (st_io),
      .st_read_o      (st_read),
      .st_no_host_o   (st_no_host),
      .busy_o         (entry_busy)
  );

  kh_cmdctx_cid #(
      .Cfg (Cfg),
      .Ways(Ways),
      .Sets(Sets)
  ) u_cid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .lk_req_i      (lk_req),
      .lk_sqid_i     (lk_sqid),
      .lk_cid_i      (lk_cid),
      .lk_set_o      (lk_set),
      .lk_gnt_o      (lk_gnt),
      .lk_hold_i     (lk_hold),
      .lk_cap_i      (lk_cap),
      .cmp_sqid_i    (cmp_sqid),
      .cmp_cid_i     (cmp_cid),
      .cmp_set_i     (cmp_set),
      .cmp_dup_o     (cmp_dup),
      .cmp_free_o    (cmp_free),
      .cmp_way_o     (cmp_way),
      .ins_pend_i    (ins_pend),
      .ins_busy_i    (ins_busy),
      .ins_commit_i  (ins_commit),
      .ins_set_i     (ins_set),
      .ins_way_i     (ins_way),
      .ins_sqid_i    (ins_sqid),
      .ins_cid_i     (ins_cid),
      .ins_tag_i     (ins_tag),
      .free_i        (cid_free),
      .free_set_i    (cid_free_set),
      .free_way_i    (cid_free_way),
      .ab_req_i      (cid_ab_req),
      .ab_sqid_i     (cid_ab_sqid),
      .ab_cid_i      (cid_ab_cid),
      .ab_gnt_o      (cid_ab_gnt),
      .ab_rsp_valid_o(cid_ab_rsp),
      .ab_hit_o      (cid_ab_hit),
      .ab_tag_o      (cid_ab_tag),
      .busy_o        (cid_busy)
  );

  kh_cmdctx_ctx #(
      .Cfg (Cfg),
      .SetW(SetW),
      .WayW(WayW)
  ) u_ctx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .wr_i        (ctx_wr),
      .wr_tag_i    (ctx_wr_tag),
      .wr_sqid_i   (ctx_wr_sqid),
      .wr_cqid_i   (ctx_wr_cqid),
      .wr_cid_i    (ctx_wr_cid),
      .wr_opc_i    (ctx_wr_opc),
      .wr_tracked_i(ctx_wr_tracked),
      .wr_set_i    (ins_set),
      .wr_way_i    (ins_way),
      .cpl_req_i   (ctx_cpl_req),
      .cpl_tag_i   (ctx_cpl_tag),
      .cpl_gnt_o   (ctx_cpl_gnt),
      .cpl_rsp_o   (ctx_cpl_rsp),
      .ab_req_i    (ctx_ab_req),
      .ab_tag_i    (ctx_ab_tag),
      .ab_gnt_o    (ctx_ab_gnt),
      .ab_rsp_o    (ctx_ab_rsp),
      .rd_sqid_o   (ctx_rd_sqid),
      .rd_cqid_o   (ctx_rd_cqid),
      .rd_cid_o    (ctx_rd_cid),
      .rd_opc_o    (ctx_rd_opc),
      .rd_tracked_o(ctx_rd_tracked),
      .rd_set_o    (ctx_rd_set),
      .rd_way_o    (ctx_rd_way)
  );

  kh_cmdctx_retire #(
      .Cfg (Cfg),
      .SetW(SetW),
      .WayW(WayW)
  ) u_retire (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .pm_ctl_i       (pm_ctl_i),
      .evt_i          (evt_q),
      .evt_valid_i    (evt_valid),
      .evt_ready_o    (evt_ready),
      .st_commit_i    (st_commit),
      .st_tag_i       (st_tag),
      .st_io_i        (st_io),
      .st_read_i      (st_read),
      .st_no_host_i   (st_no_host),
      .jram_wr_i      (ent_walk_valid),
      .jram_job_i     (ent_walk),
      .mj_sent_i      (mj_sent),
      .mj_sent_tag_i  (mj_sent_tag),
      .mj_drop_i      (mj_drop),
      .mj_drop_tag_i  (mj_drop_tag),
      .mj_hold_o      (mj_hold),
      .mj_full_o      (mj_full),
      .c0_job_o       (wsrc_job[SrcStored]),
      .c0_valid_o     (wsrc_valid[SrcStored]),
      .c0_ready_i     (wsrc_ready[SrcStored]),
      .cancel_o       (cancel_o),
      .media_cancel_o (media_cancel_o),
      .dirty_o        (dirty),
      .dirty_tag_o    (dirty_tag),
      .ab_req_i       (ab_commit),
      .ab_tag_i       (ab_commit_tag),
      .ab_gnt_o       (ab_gnt),
      .ab_ok_i        (ab_ok),
      .ab_done_o      (ab_done),
      .ab_live_o      (ab_live),
      .ab_err_o       (ab_err),
      .xs_valid_i     (xs_valid),
      .xs_tag_i       (xs_tag),
      .xd_valid_o     (xd_valid),
      .xd_tag_o       (xd_tag),
      .xd_status_o    (xd_status),
      .xd_ready_i     (xd_ready),
      .xfer_busy_o    (xfer_busy),
      .fc_valid_i     (fc_valid),
      .fc_tag_i       (fc_tag),
      .fc_dw0_i       (fc_dw0),
      .fc_status_i    (fc_status),
      .fc_ready_o     (fc_ready),
      .ctx_req_o      (ctx_cpl_req),
      .ctx_tag_o      (ctx_cpl_tag),
      .ctx_gnt_i      (ctx_cpl_gnt),
      .ctx_rsp_i      (ctx_cpl_rsp),
      .ctx_sqid_i     (ctx_rd_sqid),
      .ctx_cqid_i     (ctx_rd_cqid),
      .ctx_cid_i      (ctx_rd_cid),
      .ctx_tracked_i  (ctx_rd_tracked),
      .ctx_set_i      (ctx_rd_set),
      .ctx_way_i      (ctx_rd_way),
      .free_o         (cid_free),
      .free_set_o     (cid_free_set),
      .free_way_o     (cid_free_way),
      .fail_cpl_i     (fail_cpl),
      .fail_valid_i   (fail_valid),
      .fail_ready_o   (fail_ready),
      .cpl_req_o      (cpl_req_o),
      .cpl_req_valid_o(cpl_req_valid_o),
      .cpl_req_ready_i(cpl_req_ready_i),
      .busy_o         (retire_busy)
  );

  kh_cmdctx_abort #(
      .Cfg(Cfg)
  ) u_abort (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .req_valid_i (ab_req_valid),
      .req_sqid_i  (ab_req_sqid),
      .req_cid_i   (ab_req_cid),
      .req_ready_o (ab_req_ready),
      .cid_req_o   (cid_ab_req),
      .cid_sqid_o  (cid_ab_sqid),
      .cid_cid_o   (cid_ab_cid),
      .cid_gnt_i   (cid_ab_gnt),
      .cid_rsp_i   (cid_ab_rsp),
      .cid_hit_i   (cid_ab_hit),
      .cid_tag_i   (cid_ab_tag),
      .ctx_req_o   (ctx_ab_req),
      .ctx_tag_o   (ctx_ab_tag),
      .ctx_gnt_i   (ctx_ab_gnt),
      .ctx_rsp_i   (ctx_ab_rsp),
      .ctx_sqid_i  (ctx_rd_sqid),
      .ctx_cid_i   (ctx_rd_cid),
      .ctx_wr_i    (ctx_wr),
      .ctx_wr_tag_i(ctx_wr_tag),
      .commit_o    (ab_commit),
      .commit_tag_o(ab_commit_tag),
      .commit_gnt_i(ab_gnt),
      .ok_o        (ab_ok),
      .done_i      (ab_done),
      .live_i      (ab_live),
      .err_i       (ab_err),
      .res_valid_o (ab_res_valid),
      .res_reason_o(ab_res_reason),
      .res_tag_o   (ab_res_tag),
      .busy_o      (abort_busy)
  );

  kh_cmdctx_fw #(
      .Cfg(Cfg)
  ) u_fw (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .drain_i        (pm_ctl_i.drain),
      .rb_req_i       (rb_req),
      .rb_rsp_o       (rb_rsp),
      .irq_o          (irq_o),
      .adm_wr_i       (adm_wr),
      .adm_wr_tag_i   (adm_wr_tag),
      .adm_wr_sqe_i   (adm_wr_sqe),
      .mbox_push_i    (mbox_push),
      .mbox_tag_i     (mbox_tag),
      .mbox_sqid_i    (mbox_sqid),
      .mbox_ready_o   (mbox_ready),
      .ns_valid_o     (ns_valid),
      .ns_size_o      (ns_size),
      .ns_fmt_o       (ns_fmt),
      .mdts_o         (mdts),
      .fc_valid_o     (fc_valid),
      .fc_tag_o       (fc_tag),
      .fc_dw0_o       (fc_dw0),
      .fc_status_o    (fc_status),
      .fc_ready_i     (fc_ready),
      .fw_job_o       (wsrc_job[SrcFw]),
      .fw_job_valid_o (wsrc_valid[SrcFw]),
      .fw_job_ready_i (wsrc_ready[SrcFw]),
      .xs_valid_o     (xs_valid),
      .xs_tag_o       (xs_tag),
      .xfer_busy_i    (xfer_busy),
      .xd_valid_i     (xd_valid),
      .xd_tag_i       (xd_tag),
      .xd_status_i    (xd_status),
      .xd_ready_o     (xd_ready),
      .ab_valid_o     (ab_req_valid),
      .ab_sqid_o      (ab_req_sqid),
      .ab_cid_o       (ab_req_cid),
      .ab_ready_i     (ab_req_ready),
      .ab_res_valid_i (ab_res_valid),
      .ab_res_reason_i(ab_res_reason),
      .ab_res_tag_i   (ab_res_tag),
      .busy_o         (fw_busy)
  );

  // Class of the committing entry's SQ
  // In round-robin mode every SQ is in one class, so jobs of a kind keep fetch order.
  logic [1:0] ent_class;

  assign ent_class = arb_set_i.wrr ? sq_prio_i[ctx_wr_sqid] : 2'd0;

  // Park media jobs in commit order per kind and class until kh_media has room
  kh_cmdctx_mjob #(
      .Cfg  (Cfg),
      .job_t(kh_media_job_t)
  ) u_mjob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .pm_ctl_i   (pm_ctl_i),
      .wr_i       (ent_media_valid),
      .wr_read_i  (ent_media_read),
      .wr_single_i(ent_media_single),
      .wr_class_i (ent_class),
      .arb_set_i  (arb_set_i),
      .wr_job_i   (ent_media),
      .room_i     (media_room_i),
      .cancel_i   (cancel_o),
      .hold_i     (mj_hold),
      .full_i     (mj_full),
      .job_o      (media_job_o),
      .job_valid_o(media_job_valid_o),
      .job_ready_i(media_job_ready_i),
      .sent_o     (mj_sent),
      .sent_tag_o (mj_sent_tag),
      .drop_o     (mj_drop),
      .drop_tag_o (mj_drop_tag),
      .busy_o     (mjob_busy)
  );

  // Merge walk jobs round robin
  // The merge offers a job only when the queue has room, so the choice never
  // changes under an offered job.
  kh_rr_arb #(
      .N(WalkSrc)
  ) u_walk_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wsrc_valid),
      .gnt_o    (wsrc_gnt),
      .gnt_idx_o(wsrc_idx),
      .advance_i(wout_in_ready)
  );

  assign wsrc_ready = wsrc_gnt & {WalkSrc{wout_in_ready}};

  kh_fifo #(
      .T    (kh_walk_job_t),
      .Depth(2)
  ) u_walk_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i ((|wsrc_valid) && wout_in_ready),
      .in_ready_o (wout_in_ready),
      .in_data_i  (wsrc_job[wsrc_idx]),
      .out_valid_o(walk_job_valid_o),
      .out_ready_i(walk_job_ready_i),
      .out_data_o (walk_job_o),
      .count_o    (wout_count)
  );

  // Sink fields kept for visibility only
  logic unused_fields;
  assign unused_fields = ^{ctx_rd_opc, wout_count};

  // Walk and media jobs wait for the clear in a drain, because no walker starts and kh_media takes
  // no job then. The fence keeps the clock on to count the chunk ends on the path, except in a
  // drain, where the clear frees every tag and zeroes the counts.
  assign busy_o = entry_busy || retire_busy || cid_busy || abort_busy || fw_busy || mjob_busy ||
      (|evt_held_q) || (!pm_ctl_i.drain && (walk_job_valid_o || (|wsrc_valid) || fence_busy));

`ifndef SYNTHESIS
  // Outputs held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    walk_job_valid_o && !walk_job_ready_i |=> walk_job_valid_o && $stable(
      walk_job_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    media_job_valid_o && !media_job_ready_i |=> media_job_valid_o && $stable(
      media_job_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    cpl_req_valid_o && !cpl_req_ready_i |=> cpl_req_valid_o && $stable(
      cpl_req_o
  ));

  // Inputs held by their senders until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    tag_ret_valid_i && !tag_ret_ready_o |=> tag_ret_valid_i && $stable(
      tag_ret_i
  ));

  // No port takes a transfer during a clear. An event may find its ready high
  // in a clear only if it was offered in the cycle before, which the drain
  // rules out at the top level.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_i |-> (sqe_ready_o == '0) && !tag_ret_ready_o && ((evt_valid_i & evt_ready_o) == '0));

  // No entry is taken once the drain has been seen for a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_ctl_i.drain && $past(
      pm_ctl_i.drain
  ) |-> (sqe_ready_o == '0));

  // An I/O entry is taken at the port only with an I/O tag to take next
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    sqe_valid_i[SqeIo] && sqe_ready_o[SqeIo] |=> io_tag_valid);

  // Senders hold entries and events until taken
  for (genvar k = 0; k < NumSqeKinds; k++) begin : g_sqe_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      sqe_valid_i[k] && !sqe_ready_o[k] |=> sqe_valid_i[k] && $stable(
        sqe_i[k]
    ));
  end
  for (genvar s = 0; s < NumEvtSrc; s++) begin : g_evt_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      evt_valid_i[s] && !evt_ready_o[s] |=> evt_valid_i[s] && $stable(
        evt_i[s]
    ));
  end
`endif

endmodule
