// Completion staging and CQ space

module fv_cpl
  import kh_pkg::*;
#(
    localparam kh_cfg_t Cfg = fv_pkg::fv_cfg(
        .num_tags(4),
        .admin_tags(1),
        .walkers(2),
        .walker_reserve(1)
    ),
    localparam int unsigned NumQ = Cfg.num_queues,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned MaxEntries = 4,
    localparam int unsigned PosW = 2,
    localparam int unsigned OrderDepth = 8,
    localparam int unsigned ResvDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    input logic            cq_cfg_valid_i,
    input logic [QidW-1:0] cq_cfg_qid_i,
    input logic [     1:0] cq_cfg_qsize_i,
    input logic            cq_cfg_ien_i,

    input logic            cpl_req_valid_i,
    input logic [TagW-1:0] cpl_req_tag_i,
    input logic [QidW-1:0] cpl_req_cqid_i,
    input logic [QidW-1:0] cpl_req_sqid_i,

    // Host head doorbells
    input logic             head_wr_i,
    input logic [ QidW-1:0] head_qid_i,
    input logic [QptrW-1:0] head_ptr_i,

    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       b_valid_i,
    input logic [0:0] b_cq_i,
    input logic [1:0] b_resp_i,

    input logic tag_ret_ready_i,
    input logic sq_ret_ready_i,
    input logic cq_post_ready_i,
    input logic irq_evt_ready_i,

    input logic       resume_i,
    input logic [0:0] resume_cq_i
);

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------

  kh_pm_ctl_t              pm_ctl;
  logic                    cq_cfg_ready;
  logic                    cpl_req_ready;
  logic                    busy;
  logic        [ NumQ-1:0] cq_room;
  logic        [ QidW-1:0] cq_rd_qid;
  logic        [QptrW-1:0] cq_rd_head;
  logic        [QptrW-1:0] cq_rd_tail;
  kh_ptr_wr_t              cq_tail_wr;
  logic        [ QidW-1:0] sqhd_qid;
  axi_wr_req_t             axi_wr_req;
  axi_wr_rsp_t             axi_wr_rsp;
  kh_tag_ret_t             tag_ret;
  logic                    tag_ret_valid;
  kh_tag_ret_t             sq_ret;
  logic                    sq_ret_valid;
  kh_cq_post_t             cq_post;
  logic                    cq_post_valid;
  kh_irq_evt_t             irq_evt;
  logic                    irq_evt_valid;
  kh_rb_rsp_t              rb_rsp;
  logic                    irq;

  kh_qcfg_t                cq_cfg;
  kh_cpl_req_t             cpl_req;
  kh_rb_req_t              rb_req;

  assign pm_ctl = '{stop_fetch: drain_i, drain: drain_i, flr: 1'b0, quiesced: 1'b0};

  // Tie the payload fields, which no property reads, to keep the solver small
  always_comb begin
    cq_cfg        = '0;
    cq_cfg.create = 1'b1;
    cq_cfg.qid    = cq_cfg_qid_i;
    cq_cfg.qsize  = QptrW'(cq_cfg_qsize_i);
    cq_cfg.ien    = cq_cfg_ien_i;
    cpl_req       = '0;
    cpl_req.tag   = cpl_req_tag_i;
    cpl_req.cqid  = cpl_req_cqid_i;
    cpl_req.sqid  = cpl_req_sqid_i;
    rb_req        = '0;
    rb_req.valid  = resume_i;
    rb_req.write  = 1'b1;
    rb_req.addr   = 12'h00c;
    rb_req.wdata  = 32'(resume_cq_i);
  end

  kh_cpl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clr_i          (clr_i),
      .busy_o         (busy),
      .pm_ctl_i       (pm_ctl),
      .cq_cfg_i       (cq_cfg),
      .cq_cfg_valid_i (cq_cfg_valid_i),
      .cq_cfg_ready_o (cq_cfg_ready),
      .cpl_req_i      (cpl_req),
      .cpl_req_valid_i(cpl_req_valid_i),
      .cpl_req_ready_o(cpl_req_ready),
      .cq_room_i      (cq_room),
      .cq_rd_qid_o    (cq_rd_qid),
      .cq_rd_head_i   (cq_rd_head),
      .cq_rd_tail_i   (cq_rd_tail),
      .cq_tail_wr_o   (cq_tail_wr),
      .sqhd_qid_o     (sqhd_qid),
      .sqhd_i         ('0),
      .tb_now_i       ('0),
      .axi_wr_req_o   (axi_wr_req),
      .axi_wr_rsp_i   (axi_wr_rsp),
      .tag_ret_o      (tag_ret),
      .tag_ret_valid_o(tag_ret_valid),
      .tag_ret_ready_i(tag_ret_ready_i),
      .sq_ret_o       (sq_ret),
      .sq_ret_valid_o (sq_ret_valid),
      .sq_ret_ready_i (sq_ret_ready_i),
      .cq_post_o      (cq_post),
      .cq_post_valid_o(cq_post_valid),
      .cq_post_ready_i(cq_post_ready_i),
      .irq_evt_o      (irq_evt),
      .irq_evt_valid_o(irq_evt_valid),
      .irq_evt_ready_i(irq_evt_ready_i),
      .rb_req_i       (rb_req),
      .rb_rsp_o       (rb_rsp),
      .irq_o          (irq)
  );

  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Pointer file and host
  // --------------------------------------------------------------------------

  logic [NumQ-1:0] created_q;
  logic [NumQ-1:0][PosW:0] entries_q;
  logic [NumQ-1:0][PosW-1:0] head_q;
  logic [NumQ-1:0][PosW-1:0] tail_q;
  logic [NumQ-1:0] room_q;
  logic cfg_take;
  logic [0:0] cfg_q;
  logic [0:0] head_q_sel;
  logic [0:0] tail_q_sel;

  assign cfg_take = cq_cfg_valid_i && cq_cfg_ready;
  assign cfg_q = cq_cfg.qid[0];
  assign head_q_sel = head_qid_i[0];
  assign tail_q_sel = cq_tail_wr.qid[0];

  // Distance from a to b around a queue of n entries
  function automatic logic [PosW:0] ring_gap(logic [PosW-1:0] a, logic [PosW-1:0] b,
                                             logic [PosW:0] n);
    logic [PosW+1:0] diff;
    diff = (PosW + 2)'(b) - (PosW + 2)'(a);
    if (diff[PosW+1]) diff = diff + (PosW + 2)'(n);
    return diff[PosW:0];
  endfunction

  // Step a position around a queue of n entries
  function automatic logic [PosW:0] ring_add(logic [PosW-1:0] a, logic [1:0] step,
                                             logic [PosW:0] n);
    logic [PosW+1:0] sum;
    sum = (PosW + 2)'(a) + (PosW + 2)'(step);
    if (sum >= (PosW + 2)'(n)) sum = sum - (PosW + 2)'(n);
    return sum[PosW:0];
  endfunction

  // Read the pointers of the named queue one cycle later, as kh_regs does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_rd_head <= '0;
      cq_rd_tail <= '0;
    end else begin
      cq_rd_head <= QptrW'(head_q[cq_rd_qid[0]]);
      cq_rd_tail <= QptrW'(tail_q[cq_rd_qid[0]]);
    end
  end

  assign cq_room = room_q;

  // Queues are created once per clear with at most four entries in page 0.
  // The host moves a head only over entries that are reserved, as the
  // doorbell check in kh_regs requires.
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (cq_cfg_valid_i) begin
      assume (cq_cfg.create && 32'(cq_cfg.qid) < NumQ && !created_q[cfg_q] &&
              32'(cq_cfg.qsize) < MaxEntries && cq_cfg.qsize != '0 && cq_cfg.base_pfn == '0);
    end
    if (head_wr_i) begin
      assume (32'(head_qid_i) < NumQ && created_q[head_q_sel] &&
              32'(head_ptr_i) < 32'(entries_q[head_q_sel]) &&
              ring_gap(head_q[head_q_sel], PosW'(head_ptr_i), entries_q[head_q_sel]) <=
          ring_gap(head_q[head_q_sel], tail_q[head_q_sel], entries_q[head_q_sel]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      created_q <= '0;
      entries_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
    end else if (clr_i) begin
      created_q <= '0;
      entries_q <= '0;
      head_q    <= '0;
      tail_q    <= '0;
    end else begin
      if (head_wr_i) begin
        head_q[head_q_sel] <= PosW'(head_ptr_i);
      end
      if (cq_tail_wr.valid) begin
        tail_q[tail_q_sel] <= PosW'(cq_tail_wr.ptr);
      end
      if (cfg_take) begin
        created_q[cfg_q] <= 1'b1;
        entries_q[cfg_q] <= (PosW + 1)'(cq_cfg.qsize) + 1'b1;
        head_q[cfg_q]    <= '0;
        tail_q[cfg_q]    <= '0;
      end
    end
  end

  // Room is registered from the next pointers, as in kh_regs
  for (genvar q = 0; q < NumQ; q++) begin : g_room
    logic [PosW-1:0] head_d;
    logic [PosW-1:0] tail_d;
    logic [PosW:0] entries_d;
    logic created_d;

    always_comb begin
      head_d = head_q[q];
      tail_d = tail_q[q];
      entries_d = entries_q[q];
      created_d = created_q[q];
      if (head_wr_i && head_q_sel == q) head_d = PosW'(head_ptr_i);
      if (cq_tail_wr.valid && tail_q_sel == q) tail_d = PosW'(cq_tail_wr.ptr);
      if (cfg_take && cfg_q == q) begin
        head_d = '0;
        tail_d = '0;
        entries_d = (PosW + 1)'(cq_cfg.qsize) + 1'b1;
        created_d = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        room_q[q] <= 1'b0;
      end else if (clr_i) begin
        room_q[q] <= 1'b0;
      end else begin
        room_q[q] <= created_d && (ring_gap(tail_d, head_d, entries_d) != 1'b1) &&
            !(head_d == tail_d && entries_d == 1'b1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Host write channel
  // --------------------------------------------------------------------------

  logic aw_take;
  logic w_take;
  logic wlast_take;
  logic b_take;
  logic [0:0] aw_cq;
  logic [OrderDepth-1:0] order_q;
  logic [$clog2(OrderDepth+1)-1:0] order_count_q;
  logic [$clog2(OrderDepth+1)-1:0] wlast_ahead_q;
  logic [NumQ-1:0][4:0] b_owed_q;

  assign aw_take = axi_wr_req.aw_valid && aw_ready_i;
  assign w_take = axi_wr_req.w_valid && w_ready_i;
  assign wlast_take = w_take && axi_wr_req.w.last;
  assign b_take = b_valid_i && axi_wr_req.b_ready;
  assign aw_cq = axi_wr_req.aw.id[0];

  always_comb begin
    axi_wr_rsp = '0;
    axi_wr_rsp.aw_ready = aw_ready_i;
    axi_wr_rsp.w_ready = w_ready_i;
    axi_wr_rsp.b_valid = b_valid_i;
    axi_wr_rsp.b.id = {1'b1, 6'd0, b_cq_i};
    axi_wr_rsp.b.resp = b_resp_i;
  end

  // The host answers a burst only after its AW and its last W, in AW order
  // per ID. The AW order record is kept short by holding AW ready low.
  always_comb begin
    if (b_valid_i) assume (b_owed_q[b_cq_i] != '0);
    if (order_count_q == OrderDepth) assume (!aw_ready_i);
  end

  // Pair each last W with its AW in AW order
  logic [OrderDepth-1:0] order_d;
  logic [$clog2(OrderDepth+1)-1:0] order_count_d;
  logic [$clog2(OrderDepth+1)-1:0] wlast_ahead_d;
  logic [NumQ-1:0][4:0] b_owed_d;

  always_comb begin
    order_d = order_q;
    order_count_d = order_count_q;
    wlast_ahead_d = wlast_ahead_q;
    b_owed_d = b_owed_q;
    if (b_take) b_owed_d[b_cq_i] = b_owed_d[b_cq_i] - 1'b1;
    if (aw_take) begin
      if (wlast_ahead_d != '0) begin
        wlast_ahead_d   = wlast_ahead_d - 1'b1;
        b_owed_d[aw_cq] = b_owed_d[aw_cq] + 1'b1;
      end else begin
        order_d[order_count_d[$clog2(OrderDepth)-1:0]] = aw_cq;
        order_count_d = order_count_d + 1'b1;
      end
    end
    if (wlast_take) begin
      if (order_count_d != '0) begin
        b_owed_d[order_d[0]] = b_owed_d[order_d[0]] + 1'b1;
        order_d = order_d >> 1;
        order_count_d = order_count_d - 1'b1;
      end else begin
        wlast_ahead_d = wlast_ahead_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
      wlast_ahead_q <= '0;
      b_owed_q      <= '0;
    end else if (clr_i) begin
      order_q       <= '0;
      order_count_q <= '0;
      wlast_ahead_q <= '0;
      b_owed_q      <= '0;
    end else begin
      order_q       <= order_d;
      order_count_q <= order_count_d;
      wlast_ahead_q <= wlast_ahead_d;
      b_owed_q      <= b_owed_d;
    end
  end

  // --------------------------------------------------------------------------
  // Staged tags
  // --------------------------------------------------------------------------

  logic req_take;
  logic [NumTags-1:0] staged_q;
  logic [NumQ-1:0][3:0] sq_staged_q;

  assign req_take = cpl_req_valid_i && cpl_req_ready && !drain_i;

  // kh_cmdctx sends a tag again only after kh_cpl has returned it on
  // tag_ret_o, whatever the SQ return of its last use, and only for a created CQ
  always_comb begin
    if (cpl_req_valid_i) begin
      assume (32'(cpl_req.tag) < NumTags && !staged_q[cpl_req.tag[1:0]] &&
              32'(cpl_req.cqid) < NumQ && created_q[cpl_req.cqid[0]] &&
              32'(cpl_req.sqid) < NumQ);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q    <= '0;
      sq_staged_q <= '0;
    end else if (clr_i) begin
      staged_q    <= '0;
      sq_staged_q <= '0;
    end else begin
      if (tag_ret_valid && tag_ret_ready_i) begin
        staged_q[tag_ret.tag[1:0]] <= 1'b0;
      end
      for (int q = 0; q < NumQ; q++) begin
        sq_staged_q[q] <= sq_staged_q[q] + 4'(req_take && cpl_req.sqid[0] == q) -
            4'(sq_ret_valid && sq_ret_ready_i && sq_ret.sqid[0] == q);
      end
      if (req_take) begin
        staged_q[cpl_req.tag[1:0]] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reservations in tail order, matched against the AWs
  // --------------------------------------------------------------------------

  logic [NumQ-1:0][ResvDepth-1:0][1:0] resv_q;
  logic [NumQ-1:0][$clog2(ResvDepth+1)-1:0] resv_count_q;
  logic [NumQ-1:0][PosW-1:0] written_q;
  logic [PosW:0] tail_adv;
  logic [PosW:0] tail_free;
  logic [1:0] aw_count;
  logic [2:0] aw_beats;

  assign tail_adv = ring_gap(tail_q[tail_q_sel], PosW'(cq_tail_wr.ptr), entries_q[tail_q_sel]);
  assign tail_free = ring_gap(tail_q[tail_q_sel], head_q[tail_q_sel], entries_q[tail_q_sel]) - 1'b1;
  assign aw_count = resv_q[aw_cq][0];
  assign aw_beats = 3'((4'(written_q[aw_cq][0]) + 4'(aw_count) + 4'd1) >> 1);

  // Queue each reservation and retire it at the AW of its CQ
  logic [NumQ-1:0][ResvDepth-1:0][1:0] resv_d;
  logic [NumQ-1:0][$clog2(ResvDepth+1)-1:0] resv_count_d;
  logic [NumQ-1:0][PosW-1:0] written_d;

  always_comb begin
    resv_d = resv_q;
    resv_count_d = resv_count_q;
    written_d = written_q;
    for (int q = 0; q < NumQ; q++) begin
      if (aw_take && aw_cq == q && resv_count_d[q] != '0) begin
        written_d[q] = PosW'(ring_add(written_q[q], resv_q[q][0], entries_q[q]));
        resv_d[q] = resv_d[q] >> 2;
        resv_count_d[q] = resv_count_d[q] - 1'b1;
      end
      if (cq_tail_wr.valid && tail_q_sel == q && resv_count_d[q] != ResvDepth) begin
        resv_d[q][resv_count_d[q][$clog2(ResvDepth)-1:0]] = tail_adv[1:0];
        resv_count_d[q] = resv_count_d[q] + 1'b1;
      end
      if (cfg_take && cfg_q == q) begin
        written_d[q] = '0;
        resv_count_d[q] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q       <= '0;
      resv_count_q <= '0;
      written_q    <= '0;
    end else if (clr_i) begin
      resv_q       <= '0;
      resv_count_q <= '0;
      written_q    <= '0;
    end else begin
      resv_q       <= resv_d;
      resv_count_q <= resv_count_d;
      written_q    <= written_d;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Every returned tag was staged and is returned once, and every staged
      // entry is returned once to its SQ
      tag_once :
      assert (!(tag_ret_valid && tag_ret_ready_i) ||
                         (32'(tag_ret.tag) < NumTags && staged_q[tag_ret.tag[1:0]]));
      sq_once :
      assert (!(sq_ret_valid && sq_ret_ready_i) ||
                        (32'(sq_ret.sqid) < NumQ && sq_staged_q[sq_ret.sqid[0]] != '0));

      // A tail reservation takes only entries the host has released
      cq_space :
      assert (!cq_tail_wr.valid || (32'(cq_tail_wr.qid) < NumQ &&
                         created_q[tail_q_sel] && tail_adv != '0 && tail_adv <= tail_free &&
                         resv_count_q[tail_q_sel] != ResvDepth));

      // Each AW writes exactly the next reservation of its CQ
      aw_resv :
      assert (!aw_take || (axi_wr_req.aw.id[7] && 32'(axi_wr_req.aw.id[6:0]) < NumQ &&
                        resv_count_q[aw_cq] != '0 &&
                        axi_wr_req.aw.addr == {57'd0, 2'(written_q[aw_cq] >> 1), 5'd0} &&
                        axi_wr_req.aw.len == 8'(aw_beats - 1'b1)));
    end
  end

  logic unused;
  assign unused = ^{busy, sqhd_qid, cq_post, cq_post_valid, irq_evt, irq_evt_valid, rb_rsp, irq,
                    axi_wr_req.w.data, axi_wr_req.w.strb, w_take};

endmodule
