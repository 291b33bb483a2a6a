// Media request and status engine

module kh_media
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type job_t = kh_pkg::kh_media_job_t,
    parameter type bind_t = kh_pkg::kh_walker_bind_t,
    parameter type rd_chunk_t = kh_pkg::kh_rd_chunk_t,
    parameter type fill_t = kh_pkg::kh_slot_fill_t,
    parameter type slot_req_t = kh_pkg::kh_slot_req_t,
    parameter type slot_rsp_t = kh_pkg::kh_slot_rsp_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    output logic       busy_o,
    input  logic       wake_i,
    input  kh_pm_ctl_t pm_ctl_i,

    input logic [Cfg.num_tags-1:0] cancel_i,

    // Jobs, walker binds and ready read chunks
    input  job_t            media_job_i,
    input  logic            media_job_valid_i,
    output logic            media_job_ready_o,
    output logic      [2:0] media_room_o,
    input  bind_t           walker_bind_i,
    input  logic            walker_bind_valid_i,
    output logic            walker_bind_ready_o,
    output rd_chunk_t       rd_chunk_o,
    output logic            rd_chunk_valid_o,
    input  logic            rd_chunk_ready_i,
    input  logic [(1<<kh_pkg::WalkerW)-1:0] rd_chunk_room_i,
    input  logic            host_read_i,

    // Slots
    input  fill_t     fill_i,
    input  logic      fill_valid_i,
    output logic      fill_ready_o,
    output slot_req_t slot_req_o,
    output logic      slot_req_valid_o,
    input  logic      slot_req_ready_i,
    input  slot_rsp_t slot_rsp_i,
    input  logic      slot_rsp_valid_i,
    output logic      slot_rsp_ready_o,

    // Media streams
    output logic [MediaW-1:0] mreq_tdata_o,
    output logic              mreq_tlast_o,
    output logic              mreq_tvalid_o,
    input  logic              mreq_tready_i,
    input  logic [MediaW-1:0] msts_tdata_i,
    input  logic              msts_tlast_i,
    input  logic              msts_tvalid_i,
    output logic              msts_tready_o,

    // Events
    output evt_t evt_o,
    output logic evt_valid_o,
    input  logic evt_ready_i,

    // Firmware window
    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o,

    // Fill queue empty, for the tag fence of kh_cmdctx
    output logic fill_idle_o,
    output logic fill_out_o
);

  // Command contexts, split between reads and the other opcodes so that
  // neither kind can starve the other of contexts
  localparam int unsigned NumCtx = 32;
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned RdCtxCap = 24;
  localparam int unsigned OtherCtxCap = 24;
  localparam int unsigned CtxCntW = $clog2(NumCtx + 1);
  localparam int unsigned Win = Cfg.rd_lookahead;
  localparam int unsigned WinW = $clog2(Win);
  localparam int unsigned SlotCntW = $clog2(Cfg.slots + 1);
  localparam int unsigned NumTags = Cfg.num_tags;

  // Context kinds
  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindWrite = 2'd1;
  localparam logic [1:0] KindDsm = 2'd2;
  localparam logic [1:0] KindSingle = 2'd3;

  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    logic [ChunkW-1:0] chunk;
    logic [SlotW-1:0]  slot;
  } issue_t;

  // --------------------------------------------------------------------------
  // Context table
  // --------------------------------------------------------------------------

  logic [NumCtx-1:0] valid_q;
  logic [NumCtx-1:0][TagW-1:0] tag_q;
  logic [NumCtx-1:0][1:0] kind_q;
  logic [ChunkW-1:0] alloc_chunk;
  logic [NumCtx-1:0] alloc_more_q;
  logic [NumCtx-1:0] alloc_first_q;
  logic [NumCtx-1:0] alloc_room_q;
  logic [NumCtx-1:0][WinW-1:0] deliver_low_q;
  logic [NumCtx-1:0] dlv_more_q;
  logic [NumCtx-1:0] dlv_first_q;
  logic [NumCtx-1:0] bound_q;
  logic [NumCtx-1:0][WalkerW-1:0] walker_q;
  logic [NumCtx-1:0][Win-1:0][1:0] win_st_q;
  logic [NumCtx-1:0][Win-1:0] win_last_q;
  logic [NumCtx-1:0] out_busy_q;
  logic [NumCtx-1:0] stat_zero_q;
  logic [CtxW-1:0] open_ctx;
  logic [ChunkW-1:0] open_chunks;
  logic slot_we;
  logic [CtxW+WinW-1:0] slot_waddr;
  logic [NumCtx-1:0] cxl_q;
  logic [NumCtx-1:0] err_pend_q;
  kh_status_t err_status;
  logic [NumCtx-1:0] c0_pend_q;
  logic [NumCtx-1:0] done_pend_q;
  logic [NumTags-1:0] map_valid_q;
  logic [NumTags-1:0][CtxW-1:0] map_ctx_q;
  logic [CtxW-1:0] free_ctx_q;
  logic free_ctx_ok_q;
  logic open_busy;
  logic [CtxCntW-1:0] rd_ctx_cnt_q;
  logic [CtxCntW-1:0] other_ctx_cnt_q;
  logic [CtxCntW-1:0] rd_ctx_next;
  logic [CtxCntW-1:0] other_ctx_next;
  logic [SlotCntW-1:0] held_q;
  logic [31:0] outstanding_q;
  logic ctx_busy;
  logic drain;
  logic [NumCtx-1:0] ctx_read;
  logic [NumCtx-1:0] ctx_single;

  assign drain = pm_ctl_i.drain;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_kind
    assign ctx_read[c]   = (kind_q[c] == KindRead);
    assign ctx_single[c] = (kind_q[c] == KindSingle);
  end

  // --------------------------------------------------------------------------
  // Job intake
  // --------------------------------------------------------------------------

  logic [1:0] job_kind;
  logic job_room;
  logic job_take;
  logic job_issue;
  logic issue_gnt_job;

  always_comb begin
    unique case (media_job_i.opcode)
      OpcRead:  job_kind = KindRead;
      OpcWrite: job_kind = KindWrite;
      OpcDsm:   job_kind = KindDsm;
      default:  job_kind = KindSingle;
    endcase
  end

  assign job_room = free_ctx_ok_q && !valid_q[free_ctx_q] && !open_busy &&
      ((job_kind == KindRead) ? (32'(rd_ctx_cnt_q) < RdCtxCap) :
                                (32'(other_ctx_cnt_q) < OtherCtxCap));
  assign job_issue = (job_kind == KindSingle);
  // Take no job in a drain, because kh_cmdctx may stop its clock with one offered
  // A Flush or Write Zeroes waits in its own register for the issue queue, so
  // that the job port is never held by it.
  logic single_valid_q;
  logic single_valid_d;
  logic [CtxW-1:0] single_ctx_q;
  logic single_push;

  assign job_take = media_job_valid_i && job_room && !clr_i && !drain &&
      (!job_issue || !single_valid_q);
  assign media_job_ready_o = job_take;

  assign single_valid_d = (single_valid_q && !single_push) || (job_take && job_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_valid_q <= 1'b0;
    end else if (clr_i) begin
      single_valid_q <= 1'b0;
    end else begin
      single_valid_q <= single_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take && job_issue) begin
      single_ctx_q <= free_ctx_q;
    end
  end

  // Room by kind for the job store of kh_cmdctx
  // The flops load the next-state counts, so a job taken in this cycle is
  // already counted when the store picks again. They reset to room, as the
  // empty counts give, because the unit may be gated until a job is offered.
  logic [2:0] room_q;
  logic [CtxCntW:0] ctx_next_total;

  assign ctx_next_total = {1'b0, rd_ctx_next} + {1'b0, other_ctx_next};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '1;
    end else if (clr_i) begin
      room_q <= '1;
    end else begin
      room_q[0] <= (32'(rd_ctx_next) < RdCtxCap) && (32'(ctx_next_total) < NumCtx);
      room_q[1] <= (32'(other_ctx_next) < OtherCtxCap) && (32'(ctx_next_total) < NumCtx);
      room_q[2] <= !single_valid_d;
    end
  end

  assign media_room_o = room_q;

  // --------------------------------------------------------------------------
  // Walker binds
  // --------------------------------------------------------------------------

  logic bind_take;
  logic bind_hit;
  logic [CtxW-1:0] bind_ctx;

  assign bind_ctx = map_ctx_q[walker_bind_i.tag];
  assign bind_hit = map_valid_q[walker_bind_i.tag] && (kind_q[bind_ctx] == KindRead);
  assign bind_take = walker_bind_valid_i && !clr_i;
  assign walker_bind_ready_o = bind_take;

  // --------------------------------------------------------------------------
  // Slot operations toward kh_buf
  // --------------------------------------------------------------------------

  // Every operation but the allocation waits in the op FIFO. Sources push in
  // a fixed order and a source that loses waits.
  localparam int unsigned NumOpSrc = 5;
  localparam int unsigned SrcRsp = 0;
  localparam int unsigned SrcSts = 1;
  localparam int unsigned SrcDrop = 2;
  localparam int unsigned SrcFill = 3;
  localparam int unsigned SrcScrub = 4;

  logic [NumOpSrc-1:0] op_want;
  logic [NumOpSrc-1:0] op_gnt;
  kh_slot_op_e [NumOpSrc-1:0] op_code;
  logic [NumOpSrc-1:0][SlotW-1:0] op_slot;
  logic [NumOpSrc-1:0][TagW-1:0] op_tag;
  logic [NumOpSrc-1:0][CtxW-1:0] op_ctx;
  logic [NumOpSrc-1:0][WinW-1:0] op_entry;
  logic alloc_any;
  logic [CtxW-1:0] alloc_ctx;
  logic alloc_load;
  logic alloc_out_q;
  logic [CtxW-1:0] alloc_ctx_q;
  logic rsp_take;
  logic setready_done;
  logic [CtxW-1:0] ready_ctx;
  logic [WinW-1:0] ready_entry;
  logic ops_open;
  logic ops_busy;

  kh_media_ops #(
      .slot_req_t(slot_req_t),
      .NumSrc    (NumOpSrc),
      .CtxW      (CtxW),
      .WinW      (WinW)
  ) u_ops (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .want_i          (op_want),
      .gnt_o           (op_gnt),
      .code_i          (op_code),
      .slot_i          (op_slot),
      .tag_i           (op_tag),
      .ctx_i           (op_ctx),
      .entry_i         (op_entry),
      .alloc_any_i     (alloc_any),
      .alloc_ctx_i     (alloc_ctx),
      .alloc_tag_i     (tag_q[alloc_ctx]),
      .alloc_walker_i  (bound_q[alloc_ctx]),
      .alloc_load_o    (alloc_load),
      .alloc_out_o     (alloc_out_q),
      .alloc_ctx_o     (alloc_ctx_q),
      .rsp_take_i      (rsp_take),
      .slot_req_o      (slot_req_o),
      .slot_req_valid_o(slot_req_valid_o),
      .slot_req_ready_i(slot_req_ready_i),
      .ready_done_o    (setready_done),
      .ready_ctx_o     (ready_ctx),
      .ready_entry_o   (ready_entry),
      .ops_open_o      (ops_open),
      .busy_o          (ops_busy)
  );

  // --------------------------------------------------------------------------
  // Read slot allocation
  // --------------------------------------------------------------------------

  // A write slot goes back to kh_buf from the fill queue, as a dropped request
  // or on its status. One slot operation is granted per cycle.
  logic wr_free;
  logic alloc_busy;
  logic dlv_done;
  logic [CtxW-1:0] built_ctx;
  logic sts_read;

  assign wr_free = op_gnt[SrcFill] || (op_gnt[SrcDrop] && !ctx_read[built_ctx]) ||
      (op_gnt[SrcSts] && !sts_read);

  kh_media_alloc #(
      .Cfg   (Cfg),
      .NumCtx(NumCtx)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (clr_i),
      .drain_i       (drain),
      .valid_i       (valid_q),
      .read_i        (ctx_read),
      .cxl_i         (cxl_q),
      .bound_i       (bound_q),
      .more_i        (alloc_more_q),
      .first_i       (alloc_first_q),
      .room_i        (alloc_room_q),
      .held_i        (held_q),
      .dlv_done_i    (dlv_done),
      .host_read_i   (host_read_i),
      .fill_take_i   (fill_valid_i && fill_ready_o),
      .wr_free_i     (wr_free),
      .busy_o        (alloc_busy),
      .any_o         (alloc_any),
      .ctx_o         (alloc_ctx),
      .load_i        (alloc_load)
  );

  // Answer: a slot for the next chunk, or back to the buffer after a cancel
  logic rsp_keep;
  logic issue_gnt_rsp;
  logic [ChunkW-1:0] rsp_chunk;

  assign rsp_keep = !cxl_q[alloc_ctx_q];
  assign rsp_chunk = alloc_chunk;

  // Window slot of the answered chunk, written into each reader's copy
  assign slot_we = rsp_take && rsp_keep;
  assign slot_waddr = {alloc_ctx_q, alloc_chunk[WinW-1:0]};

  assign op_want[SrcRsp] = slot_rsp_valid_i && alloc_out_q && !rsp_keep;
  assign op_code[SrcRsp] = SlotFree;
  assign op_slot[SrcRsp] = slot_rsp_i.slot;
  assign op_tag[SrcRsp] = tag_q[alloc_ctx_q];
  assign op_ctx[SrcRsp] = alloc_ctx_q;
  assign op_entry[SrcRsp] = '0;
  assign slot_rsp_ready_o = alloc_out_q && !clr_i && (rsp_keep ? issue_gnt_rsp : op_gnt[SrcRsp]);
  assign rsp_take = slot_rsp_valid_i && slot_rsp_ready_o;

  // --------------------------------------------------------------------------
  // Filled slots
  // --------------------------------------------------------------------------

  fill_t fill_head;
  logic fill_head_valid;
  logic [CtxW-1:0] fill_ctx;
  logic fill_hit;
  logic fill_cxl;
  logic fill_issue;
  logic issue_gnt_fill;
  logic [NumCtx-1:0] ctx_write;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_write
    assign ctx_write[c] = (kind_q[c] == KindWrite) || (kind_q[c] == KindDsm);
  end

  kh_media_fill #(
      .fill_t (fill_t),
      .NumCtx (NumCtx),
      .NumTags(NumTags)
  ) u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .drain_i     (drain),
      .cancel_i    (cancel_i),
      .fill_i      (fill_i),
      .fill_valid_i(fill_valid_i),
      .fill_ready_o(fill_ready_o),
      .map_valid_i (map_valid_q),
      .map_ctx_i   (map_ctx_q),
      .write_i     (ctx_write),
      .cxl_i       (cxl_q),
      .head_o      (fill_head),
      .head_valid_o(fill_head_valid),
      .ctx_o       (fill_ctx),
      .hit_o       (fill_hit),
      .cxl_o       (fill_cxl),
      .issue_o     (fill_issue),
      .issue_gnt_i (issue_gnt_fill),
      .free_o      (op_want[SrcFill]),
      .free_gnt_i  (op_gnt[SrcFill]),
      .out_o       (fill_out_o)
  );

  assign op_code[SrcFill]  = SlotFree;
  assign op_slot[SrcFill]  = fill_head.slot;
  assign op_tag[SrcFill]   = fill_head.tag;
  assign op_ctx[SrcFill]   = fill_ctx;
  assign op_entry[SrcFill] = '0;

  // --------------------------------------------------------------------------
  // Requests to build
  // --------------------------------------------------------------------------

  issue_t issue_in;
  logic   issue_in_ready;
  logic   issue_push;

  // Allocation answers first, then fills, then single-request jobs
  assign issue_gnt_rsp  = issue_in_ready;
  assign issue_gnt_fill = issue_in_ready && !(rsp_keep && slot_rsp_valid_i && alloc_out_q);
  assign issue_gnt_job  = issue_gnt_fill && !fill_issue;
  assign single_push    = single_valid_q && issue_gnt_job && !clr_i;

  always_comb begin
    issue_push = 1'b0;
    issue_in   = '{ctx: single_ctx_q, chunk: '0, slot: '0};
    if (rsp_take && rsp_keep) begin
      issue_push = 1'b1;
      issue_in   = '{ctx: alloc_ctx_q, chunk: rsp_chunk, slot: slot_rsp_i.slot};
    end else if (fill_issue && issue_gnt_fill) begin
      issue_push = 1'b1;
      issue_in   = '{ctx: fill_ctx, chunk: fill_head.chunk, slot: fill_head.slot};
    end else if (single_push) begin
      issue_push = 1'b1;
    end
  end

  logic [TagW-1:0] built_tag;
  logic [WinW-1:0] built_entry;
  logic [SlotW-1:0] built_slot;
  logic issue_busy;
  logic req_sent;
  logic drop_done;

  kh_media_issue #(
      .Cfg   (Cfg),
      .job_t (job_t),
      .NumCtx(NumCtx)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .drain_i         (drain),
      .cancel_i        (cancel_i),
      .cxl_i           (cxl_q),
      .job_we_i        (job_take),
      .job_ctx_i       (free_ctx_q),
      .job_i           (media_job_i),
      .in_valid_i      (issue_push),
      .in_ready_o      (issue_in_ready),
      .in_ctx_i        (issue_in.ctx),
      .in_chunk_i      (issue_in.chunk),
      .in_slot_i       (issue_in.slot),
      .out_ctx_o       (built_ctx),
      .out_tag_o       (built_tag),
      .out_entry_o     (built_entry),
      .out_slot_o      (built_slot),
      .drop_want_o     (op_want[SrcDrop]),
      .drop_gnt_i      (op_gnt[SrcDrop]),
      .drop_done_o     (drop_done),
      .mreq_tdata_o    (mreq_tdata_o),
      .mreq_tlast_o    (mreq_tlast_o),
      .mreq_tvalid_o   (mreq_tvalid_o),
      .mreq_tready_i   (mreq_tready_i),
      .sent_o          (req_sent),
      .busy_o          (issue_busy)
  );

  assign op_code[SrcDrop]  = SlotFree;
  assign op_slot[SrcDrop]  = built_slot;
  assign op_tag[SrcDrop]   = built_tag;
  assign op_ctx[SrcDrop]   = built_ctx;
  assign op_entry[SrcDrop] = built_entry;

  // --------------------------------------------------------------------------
  // Status intake and READY scrub
  // --------------------------------------------------------------------------

  logic sts_head_valid;
  logic [CtxW-1:0] sts_ctx;
  logic [WinW-1:0] sts_entry;
  logic sts_ok;
  logic sts_set_ready;
  logic sts_take;
  logic sts_stray;
  kh_status_t sts_status;
  logic scrub_want;
  logic scrub_busy;
  logic sts_last;
  logic [CtxW-1:0] scrub_ctx;
  logic [WinW-1:0] scrub_entry;

  kh_media_sts #(
      .NumCtx (NumCtx),
      .Win    (Win),
      .NumTags(NumTags)
  ) u_sts (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .drain_i        (drain),
      .msts_tdata_i   (msts_tdata_i),
      .msts_tvalid_i  (msts_tvalid_i),
      .msts_tready_o  (msts_tready_o),
      .map_valid_i    (map_valid_q),
      .map_ctx_i      (map_ctx_q),
      .valid_i        (valid_q),
      .read_i         (ctx_read),
      .single_i       (ctx_single),
      .cxl_i          (cxl_q),
      .out_busy_i     (out_busy_q),
      .stat_zero_i    (stat_zero_q),
      .win_st_i       (win_st_q),
      .slot_we_i      (slot_we),
      .slot_waddr_i   (slot_waddr),
      .slot_wdata_i   (slot_rsp_i.slot),
      .open_we_i      (open_busy),
      .open_ctx_i     (open_ctx),
      .open_chunks_i  (open_chunks),
      .sts_valid_o    (sts_head_valid),
      .sts_want_o     (op_want[SrcSts]),
      .sts_op_o       (op_code[SrcSts]),
      .sts_slot_o     (op_slot[SrcSts]),
      .sts_tag_o      (op_tag[SrcSts]),
      .sts_ctx_o      (sts_ctx),
      .sts_entry_o    (sts_entry),
      .sts_gnt_i      (op_gnt[SrcSts]),
      .sts_take_o     (sts_take),
      .sts_stray_o    (sts_stray),
      .sts_read_o     (sts_read),
      .sts_set_ready_o(sts_set_ready),
      .sts_last_o     (sts_last),
      .sts_ok_o       (sts_ok),
      .sts_status_o   (sts_status),
      .scrub_busy_o   (scrub_busy),
      .scrub_want_o   (scrub_want),
      .scrub_gnt_i    (op_gnt[SrcScrub]),
      .scrub_slot_o   (op_slot[SrcScrub]),
      .scrub_ctx_o    (scrub_ctx),
      .scrub_entry_o  (scrub_entry)
  );

  assign op_ctx[SrcSts]     = sts_ctx;
  assign op_entry[SrcSts]   = sts_entry;
  assign op_want[SrcScrub]  = scrub_want;
  assign op_code[SrcScrub]  = SlotFree;
  assign op_tag[SrcScrub]   = tag_q[scrub_ctx];
  assign op_ctx[SrcScrub]   = scrub_ctx;
  assign op_entry[SrcScrub] = scrub_entry;

  // --------------------------------------------------------------------------
  // Delivery to the walkers and events
  // --------------------------------------------------------------------------

  logic dlv_load;
  logic [CtxW-1:0] dlv_ctx;
  logic [CtxW-1:0] dlv_ctx_q;
  logic dlv_any;
  logic dlv_last;
  logic evt_load;
  logic [CtxW-1:0] evt_ctx;
  logic evt_is_err;
  logic evt_is_c0;
  logic [NumCtx-1:0] evt_cand;

  assign evt_cand = err_pend_q | c0_pend_q | done_pend_q;

  kh_media_out #(
      .rd_chunk_t(rd_chunk_t),
      .evt_t     (evt_t),
      .NumCtx    (NumCtx),
      .Win       (Win),
      .NumTags   (Cfg.num_tags)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .drain_i         (drain),
      .cancel_i        (cancel_i),
      .valid_i         (valid_q),
      .bound_i         (bound_q),
      .cxl_i           (cxl_q),
      .deliver_low_i   (deliver_low_q),
      .dlv_more_i      (dlv_more_q),
      .dlv_first_i     (dlv_first_q),
      .win_st_i        (win_st_q),
      .win_last_i      (win_last_q),
      .slot_we_i       (slot_we),
      .slot_waddr_i    (slot_waddr),
      .slot_wdata_i    (slot_rsp_i.slot),
      .walker_i        (walker_q),
      .tag_i           (tag_q),
      .err_pend_i      (err_pend_q),
      .c0_pend_i       (c0_pend_q),
      // Hold done events while kh_buf has not answered a set-ready or free,
      // because a refused one is reported by kh_buf and must come first
      .done_pend_i     (done_pend_q & ~{NumCtx{ops_open}}),
      .err_status_i    (err_status),
      .rd_chunk_o      (rd_chunk_o),
      .rd_chunk_valid_o(rd_chunk_valid_o),
      .rd_chunk_ready_i(rd_chunk_ready_i),
      .rd_chunk_room_i (rd_chunk_room_i),
      .dlv_load_o      (dlv_load),
      .dlv_ctx_o       (dlv_ctx),
      .dlv_done_o      (dlv_done),
      .dlv_done_ctx_o  (dlv_ctx_q),
      .dlv_done_last_o (dlv_last),
      .dlv_any_o       (dlv_any),
      .evt_o           (evt_o),
      .evt_valid_o     (evt_valid_o),
      .evt_ready_i     (evt_ready_i),
      .evt_load_o      (evt_load),
      .evt_ctx_o       (evt_ctx),
      .evt_is_err_o    (evt_is_err),
      .evt_is_c0_o     (evt_is_c0)
  );

  // Update the contexts
  logic drop_read;
  logic scan_en;

  assign drop_read = drop_done && (kind_q[built_ctx] == KindRead);
  // Take cancels in the cycles in which kh_pm sees a request, busy or wake
  assign scan_en = busy_o || wake_i;

  kh_media_ctx #(
      .Cfg   (Cfg),
      .NumCtx(NumCtx)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .cancel_i        (cancel_i),
      .scan_en_i       (scan_en),
      .job_offer_i     (media_job_valid_i),
      .job_open_i      (job_take),
      .job_tag_i       (media_job_i.tag),
      .job_kind_i      (job_kind),
      .job_chunks_i    (media_job_i.num_chunks),
      .job_single_i    (job_issue),
      .bind_i          (bind_take && bind_hit),
      .bind_ctx_i      (bind_ctx),
      .bind_walker_i   (walker_bind_i.walker),
      .alloc_load_i    (alloc_load),
      .alloc_pick_i    (alloc_ctx),
      .alloc_out_i     (alloc_out_q),
      .alloc_ctx_i     (alloc_ctx_q),
      .rsp_i           (rsp_take && rsp_keep),
      .fill_i          (fill_issue && issue_gnt_fill && !(rsp_take && rsp_keep)),
      .fill_ctx_i      (fill_ctx),
      .built_ctx_i     (built_ctx),
      .sent_i          (req_sent),
      .drop_i          (drop_done),
      .drop_read_i     (drop_read),
      .drop_entry_i    (built_entry),
      .sts_i           (sts_take),
      .sts_ctx_i       (sts_ctx),
      .sts_free_i      (sts_read && !sts_set_ready),
      .sts_entry_i     (sts_entry),
      .sts_last_i      (sts_last),
      .sts_err_i       (!sts_ok),
      .sts_status_i    (sts_status),
      .ready_i         (setready_done),
      .ready_ctx_i     (ready_ctx),
      .ready_entry_i   (ready_entry),
      .scrub_i         (op_gnt[SrcScrub]),
      .scrub_ctx_i     (scrub_ctx),
      .scrub_entry_i   (scrub_entry),
      .dlv_load_i      (dlv_load),
      .dlv_ctx_i       (dlv_ctx),
      .dlv_done_i      (dlv_done),
      .dlv_done_ctx_i  (dlv_ctx_q),
      .dlv_done_last_i (dlv_last),
      .evt_load_i      (evt_load),
      .evt_ctx_i       (evt_ctx),
      .evt_is_err_i    (evt_is_err),
      .evt_is_c0_i     (evt_is_c0),
      .valid_o         (valid_q),
      .tag_o           (tag_q),
      .kind_o          (kind_q),
      .alloc_chunk_o   (alloc_chunk),
      .alloc_more_o    (alloc_more_q),
      .alloc_first_o   (alloc_first_q),
      .alloc_room_o    (alloc_room_q),
      .deliver_low_o   (deliver_low_q),
      .dlv_more_o      (dlv_more_q),
      .dlv_first_o     (dlv_first_q),
      .bound_o         (bound_q),
      .walker_o        (walker_q),
      .win_st_o        (win_st_q),
      .win_last_o      (win_last_q),
      .out_busy_o      (out_busy_q),
      .stat_zero_o     (stat_zero_q),
      .cxl_o           (cxl_q),
      .err_pend_o      (err_pend_q),
      .err_status_o    (err_status),
      .c0_pend_o       (c0_pend_q),
      .done_pend_o     (done_pend_q),
      .map_valid_o     (map_valid_q),
      .map_ctx_o       (map_ctx_q),
      .free_ctx_o      (free_ctx_q),
      .free_ok_o       (free_ctx_ok_q),
      .open_busy_o     (open_busy),
      .open_ctx_o      (open_ctx),
      .open_chunks_o   (open_chunks),
      .rd_ctx_cnt_o    (rd_ctx_cnt_q),
      .other_ctx_cnt_o (other_ctx_cnt_q),
      .rd_ctx_next_o   (rd_ctx_next),
      .other_ctx_next_o(other_ctx_next),
      .held_o          (held_q),
      .outstanding_o   (outstanding_q),
      .busy_o          (ctx_busy)
  );

  // --------------------------------------------------------------------------
  // Firmware window and busy
  // --------------------------------------------------------------------------

  kh_media_regs #(
      .rb_req_t(rb_req_t),
      .rb_rsp_t(rb_rsp_t),
      .CtxCntW (CtxCntW),
      .SlotCntW(SlotCntW)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .rb_req_i     (rb_req_i),
      .rb_rsp_o     (rb_rsp_o),
      .irq_o        (irq_o),
      .rd_ctx_i     (rd_ctx_cnt_q),
      .other_ctx_i  (other_ctx_cnt_q),
      .read_slots_i (held_q),
      .outstanding_i(outstanding_q),
      .req_issued_i (req_sent),
      .sts_taken_i  (sts_take),
      .sts_error_i  (sts_take && !sts_ok),
      .stray_sts_i  (sts_stray),
      .stray_other_i(fill_head_valid && !fill_hit && fill_cxl && op_gnt[SrcFill])
  );

  // Work that moves on without new input keeps the clock on. In a drain the
  // fill and issue queues empty by themselves, and a request whose first beat
  // was offered is still sent, so the drain waits for both.
  logic busy_q;
  logic work;

  assign work = (outstanding_q != '0) || ops_busy || evt_valid_o || (|evt_cand) ||
      rd_chunk_valid_o || sts_head_valid || scrub_busy ||
      ctx_busy || rb_rsp_o.rvalid || issue_busy || single_valid_q ||
      fill_head_valid || alloc_any || alloc_busy || (!drain && dlv_any);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= work;
    end
  end

  assign busy_o = busy_q || work;
  assign fill_idle_o = !fill_head_valid;


  logic unused_sts;
  assign unused_sts = msts_tlast_i ^ (^pm_ctl_i.stop_fetch) ^ pm_ctl_i.flr ^ pm_ctl_i.quiesced ^
      fill_head.last_chunk;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A done event waits for every slot operation of its statuses
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_load && !evt_is_err && !evt_is_c0 |->
      !ops_open && !(op_gnt[SrcSts] && (op_ctx[SrcSts] == evt_ctx)))
  else $error("done event of context %0d loaded with a slot operation open", evt_ctx);

  // The counts hold every open context and the one being opened
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_ctx_cnt_q) + 32'(other_ctx_cnt_q) == 32'($countones(
      valid_q
  )) + 32'(open_busy));

  // Room bits follow the counts and the single-job register in every cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    media_room_o[0] == ((32'(rd_ctx_cnt_q) < RdCtxCap) &&
                        (32'(rd_ctx_cnt_q) + 32'(other_ctx_cnt_q) < NumCtx)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    media_room_o[1] == ((32'(other_ctx_cnt_q) < OtherCtxCap) &&
                        (32'(rd_ctx_cnt_q) + 32'(other_ctx_cnt_q) < NumCtx)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) media_room_o[2] == !single_valid_q);

  // A job of a kind with room is taken within two cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i || drain)
    media_job_valid_i && ((job_kind == KindRead) ? media_room_o[0] :
                          (media_room_o[1] && (!job_issue || media_room_o[2]))) |->
    ##[0:2] media_job_ready_o);

  // The single-job register is pushed only while it holds a job
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_push |-> single_valid_q);

  // One allocation outstanding, answered for a live context
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_rsp_valid_i |-> alloc_out_q && valid_q[alloc_ctx_q])
  else $error("slot answer without an allocation");

  // Stream and channel handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    mreq_tvalid_o && !mreq_tready_i |=> mreq_tvalid_o && $stable(
      mreq_tdata_o
  ) && $stable(
      mreq_tlast_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    slot_req_valid_o && !slot_req_ready_i |=> slot_req_valid_o && $stable(
      slot_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rd_chunk_valid_o && !rd_chunk_ready_i |=> rd_chunk_valid_o && $stable(
      rd_chunk_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    media_job_valid_i && !media_job_ready_o |=> media_job_valid_i && $stable(
      media_job_i
  ));

  // Status beats are single
  assert property (@(posedge clk_i) disable iff (!rst_ni) msts_tvalid_i |-> msts_tlast_i);

  // Count the fills each context takes. A fill of an earlier use of the tag would show as a chunk
  // beyond the command or one fill too many, because every chunk of a use brings at most one fill.
  logic [NumCtx-1:0][ChunkW:0] fills_taken_q;
  logic [NumCtx-1:0][ChunkW-1:0] fill_chunks_q;
  logic fill_taken;

  assign fill_taken = fill_head_valid && fill_hit &&
      ((fill_issue && issue_gnt_fill && !(rsp_take && rsp_keep)) || op_gnt[SrcFill]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fills_taken_q <= '0;
    end else if (clr_i) begin
      fills_taken_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (job_take && (free_ctx_q == CtxW'(c))) begin
          fills_taken_q[c] <= '0;
          fill_chunks_q[c] <= ((job_kind == KindRead) || (job_kind == KindWrite)) ?
              media_job_i.num_chunks : ChunkW'(1);
        end else if (fill_taken && (fill_ctx == CtxW'(c))) begin
          fills_taken_q[c] <= fills_taken_q[c] + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    fill_taken |-> (fill_head.chunk < fill_chunks_q[fill_ctx]) &&
                   (32'(fills_taken_q[fill_ctx]) < 32'(fill_chunks_q[fill_ctx])))
  else
    $error(
        "fill of tag %0d chunk %0d is not a chunk of its command", fill_head.tag, fill_head.chunk
    );
`endif

endmodule
