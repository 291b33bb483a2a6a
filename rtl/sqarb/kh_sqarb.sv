// SQ arbiter and fetch

module kh_sqarb
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type qcfg_t = kh_pkg::kh_qcfg_t,
    parameter type rd_req_t = kh_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = kh_pkg::axi_rd_rsp_t,
    parameter type sqe_t = kh_pkg::kh_sqe_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    output logic       busy_o,
    output logic       ready_wake_o,
    input  kh_pm_ctl_t pm_ctl_i,
    input  logic       fetch_en_i,

    // Queue configuration
    input  qcfg_t sq_cfg_i,
    input  logic  sq_cfg_valid_i,
    output logic  sq_cfg_ready_o,

    // Pointer file
    input  logic       [Cfg.num_queues-1:0] sq_nonempty_i,
    output logic       [          QidW-1:0] sq_rd_qid_o,
    input  logic       [         QptrW-1:0] sq_rd_tail_i,
    input  logic       [         QptrW-1:0] sq_rd_head_i,
    output kh_ptr_wr_t                      sq_head_wr_o,
    output logic       [          QidW-1:0] cq_free_qid_o,
    input  logic       [         QptrW-1:0] cq_free_i,
    input  kh_ptr_wr_t                      cq_head_wr_i,
    output logic                            cq_wait_o,

    // Host read client
    output rd_req_t axi_rd_req_o,
    input  rd_rsp_t axi_rd_rsp_i,

    // Entries to kh_cmdctx, one channel per kind
    output sqe_t [NumSqeKinds-1:0] sqe_o,
    output logic [NumSqeKinds-1:0] sqe_valid_o,
    input  logic [NumSqeKinds-1:0] sqe_ready_i,

    // Arbitration settings and SQ classes, for the dispatch order of kh_cmdctx
    output kh_arb_set_t                           arb_set_o,
    output logic        [Cfg.num_queues-1:0][1:0] sq_prio_o,

    // Count updates from kh_cpl
    input  kh_cq_post_t cq_post_i,
    input  logic        cq_post_valid_i,
    output logic        cq_post_ready_o,
    input  kh_tag_ret_t sq_ret_i,
    input  logic        sq_ret_valid_i,
    output logic        sq_ret_ready_o,

    // Firmware window
    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned Slots = Cfg.fetch_slots;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned AdminSlot = Slots - 1;
  localparam int unsigned AdmTags = Cfg.admin_tags;
  localparam int unsigned SizeW = $clog2(Cfg.fetch_max + 1);
  localparam int unsigned CntW = $clog2(Cfg.num_tags + Cfg.fetch_slots * Cfg.fetch_max + 1);
  localparam int unsigned EntriesW = QptrW + 1;
  localparam int unsigned PfnLowW = 26;
  localparam int unsigned PfnHighW = PfnW - PfnLowW;
  localparam int unsigned HeadPageW = QptrW - 6;
  localparam int unsigned EvtDepth = 4;

  // Cycles from a pointer write to its flag and every register file copy
  localparam int unsigned PtrLatency = 2;

  // Cycles from a head write to the fall of fetch-in-flight, one of margin
  localparam int unsigned SettleCycles = PtrLatency + 1;
  localparam int unsigned HaltWords = (NumQ + 31) / 32;

  // Window offsets
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegArb = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegEvent = 12'h00c;
  localparam logic [11:0] RegEventPop = 12'h010;
  localparam logic [11:0] RegResume = 12'h014;
  localparam logic [11:0] RegHaltBase = 12'h020;
  localparam logic [11:0] RegInflightBase = 12'h400;

  // Per-SQ configuration kept in RAM
  typedef struct packed {
    logic [PfnW-1:0]  base_pfn;
    logic [QptrW-1:0] qsize;
    logic [QidW-1:0]  cqid;
  } sq_rec_t;

  logic alive_q;
  logic run;
  logic unseen_q;

  // Per-SQ state
  logic [NumQ-1:0] enabled_q;
  logic [NumQ-1:0] halted_q;
  logic [NumQ-1:0] fetching_q;
  logic [NumQ-1:0] blocked_q;
  logic [NumQ-1:0] ready_q;
  logic [NumQ-1:0] req;
  logic [NumQ-1:0] tags_out;
  logic [NumQ-1:0][1:0] prio_q;
  logic [NumQ-1:0][QidW-1:0] sq_cqid_q;
  logic [NumQ-1:0][CntW-1:0] inflight_q;
  logic [NumQ-1:0][CntW-1:0] outstanding_q;

  // Settings
  logic wrr_q;
  logic [2:0] burst_q;
  logic [7:0] lpw_q;
  logic [7:0] mpw_q;
  logic [7:0] hpw_q;

  assign arb_set_o = '{wrr: wrr_q, hpw: hpw_q, mpw: mpw_q, lpw: lpw_q};
  assign sq_prio_o = prio_q;

  // Configuration port
  logic cfg_take;
  logic cfg_create;
  logic cfg_delete;
  logic ram_en;
  logic ram_we;
  logic [QidW-1:0] ram_addr;
  sq_rec_t ram_wdata;
  sq_rec_t ram_rdata;

  // Arbitration
  logic [Slots-1:0] slot_busy;
  logic admin_en;
  logic io_en;
  logic io_slot_found;
  logic [SlotIdxW-1:0] io_slot;
  logic gnt_valid;
  logic [QidW-1:0] gnt_qid;
  logic [SlotIdxW-1:0] gnt_slot;
  logic grant_allowed;

  // Grant pipeline, stages B to E
  logic b_valid_q;
  logic [QidW-1:0] b_qid_q;
  logic [SlotIdxW-1:0] b_slot_q;

  logic c_valid_q;
  logic [QidW-1:0] c_qid_q;
  logic [SlotIdxW-1:0] c_slot_q;

  logic d_valid_q;
  logic [QidW-1:0] d_qid_q;
  logic [SlotIdxW-1:0] d_slot_q;
  logic [QptrW-1:0] d_head_q;
  logic [QptrW-1:0] d_tail_q;
  sq_rec_t d_rec_q;

  logic e_valid_q;
  logic [QidW-1:0] e_qid_q;
  logic [QidW-1:0] e_cqid_q;
  logic [SlotIdxW-1:0] e_slot_q;
  logic [QptrW-1:0] e_head_q;
  logic [EntriesW-1:0] e_entries_q;
  logic [SizeW-1:0] e_pre_q;
  logic [CntW-1:0] e_out_q;
  logic [CntW-1:0] e_tag_room_q;
  logic [PfnLowW:0] e_pfn_low_q;
  logic [PfnHighW-1:0] e_pfn_high_q;

  // Stage D arithmetic
  logic [EntriesW-1:0] d_entries;
  logic [EntriesW-1:0] d_diff;
  logic [EntriesW-1:0] d_avail;
  logic [EntriesW-1:0] d_to_wrap;
  logic [6:0] d_to_page;
  logic [7:0] d_burst_entries;
  logic [SizeW-1:0] d_burst;
  logic [SizeW-1:0] d_pre;

  // Stage E decision
  logic [QptrW+1:0] e_credit;
  logic [SizeW-1:0] e_size;
  logic e_credit_short;
  logic e_conflict;
  logic e_go;

  // Room events seen by a grant after it sampled the credit
  logic d_woken_q;
  logic d_woken;
  logic e_woken_q;
  logic e_woken;
  logic f_woken_q;
  logic f_woken;
  logic park;

  // Grants whose SQ was configured after its pointers were read
  logic d_stale_q;
  logic d_stale;
  logic e_stale_q;
  logic e_stale;
  logic f_stale_q;
  logic f_stale;

  // Stage F issue, stage G history
  logic f_valid_q;
  logic f_go_q;
  logic f_short_q;
  logic [QidW-1:0] f_qid_q;
  logic [QidW-1:0] f_cqid_q;
  logic [SlotIdxW-1:0] f_slot_q;
  logic [QptrW-1:0] f_head_q;
  logic [EntriesW-1:0] f_entries_q;
  logic [SizeW-1:0] f_size_q;
  logic [PfnLowW:0] f_pfn_low_q;
  logic [PfnHighW-1:0] f_pfn_high_q;
  logic f_issue;
  logic f_cancel;
  logic [EntriesW-1:0] f_head_sum;
  logic [QptrW-1:0] f_head_next;
  logic [PfnW-1:0] f_pfn;
  logic g_issue_q;
  logic [QidW-1:0] g_cqid_q;

  // Fetch completion
  logic done_valid;
  logic done_err;
  logic done_drop;
  logic done_stale;
  logic done_undo;
  logic [QidW-1:0] done_qid;
  logic [QidW-1:0] done_cqid;
  logic [SizeW-1:0] done_count;
  logic [QptrW-1:0] done_head_next;
  logic head_wr_valid_q;
  logic [QidW-1:0] head_wr_qid_q;
  logic [QptrW-1:0] head_wr_ptr_q;
  logic [SettleCycles-1:0] settle_valid_q;
  logic [SettleCycles-1:0][QidW-1:0] settle_qid_q;
  logic unfetch_valid;
  logic [QidW-1:0] unfetch_qid;
  logic fetch_busy;

  // CQ room events
  logic head_wake;
  logic post_wake;
  logic [QidW-1:0] post_wake_cqid;
  logic fail_wake;

  function automatic logic room_event(input logic [QidW-1:0] cqid);
    return (head_wake && cq_head_wr_i.qid == cqid) || (post_wake && post_wake_cqid == cqid) ||
        fail_wake;
  endfunction

  // Count updates
  logic post_take;
  logic ret_take;
  logic [PtrLatency-1:0] post_dly_valid_q;
  kh_cq_post_t [PtrLatency-1:0] post_dly_q;

  // Window
  logic rb_take;
  logic rb_busy;
  logic [31:0] rb_rdata;
  logic rb_err;
  logic evt_push;
  logic evt_valid;
  logic [QidW-1:0] evt_qid;
  logic evt_overflow;
  logic [$clog2(EvtDepth+1)-1:0] evt_count;
  logic resume_valid;
  logic [QidW-1:0] resume_qid;
  logic [HaltWords*32-1:0] halted_words;

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign run = fetch_en_i && !pm_ctl_i.stop_fetch && !pm_ctl_i.drain;

  // --------------------------------------------------------------------------
  // Queue configuration
  // --------------------------------------------------------------------------

  // Stage B owns the RAM port, so a configuration write waits for a free cycle
  // It also waits out the cycle after a fetch's last beat. A create then
  // either meets the fetch before its end, which drops it, or meets its head
  // write inside the pointer file, which kills it there.
  assign sq_cfg_ready_o = alive_q && !clr_i && !b_valid_q && !done_valid;
  assign cfg_take = sq_cfg_valid_i && sq_cfg_ready_o;
  assign cfg_create = cfg_take && sq_cfg_i.create;
  assign cfg_delete = cfg_take && !sq_cfg_i.create;

  assign ram_en = cfg_create || b_valid_q;
  assign ram_we = !b_valid_q;
  assign ram_addr = b_valid_q ? b_qid_q : sq_cfg_i.qid;
  assign ram_wdata = '{base_pfn: sq_cfg_i.base_pfn, qsize: sq_cfg_i.qsize, cqid: sq_cfg_i.cqid};

  kh_sram_sp #(
      .Width($bits(sq_rec_t)),
      .Depth(NumQ)
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
      sq_cqid_q <= '0;
    end else if (cfg_create) begin
      prio_q[sq_cfg_i.qid] <= sq_cfg_i.prio;
      sq_cqid_q[sq_cfg_i.qid] <= sq_cfg_i.cqid;
    end
  end

  // --------------------------------------------------------------------------
  // Ready set and arbitration
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (clr_i) begin
      ready_q <= '0;
    end else begin
      ready_q <= sq_nonempty_i & {NumQ{run}};
    end
  end

  // Hold the admin SQ while every admin tag is spoken for
  // Its in-flight count holds every admin entry from issue to tag return, so an
  // admin entry is fetched only when a tag is there for it. The tag return that
  // lowers the count arrives on sq_ret_i, which also wakes the unit.
  assign tags_out = NumQ'(inflight_q[0] >= CntW'(AdmTags));

  // Mask with live state
  // The fetch-in-flight bit is set by the grant itself, so the SQ drops out of
  // the request vector in the very next cycle although ready_q lags.
  assign req = ready_q & enabled_q & ~halted_q & ~fetching_q & ~blocked_q & ~tags_out;

  // Find a free I/O slot
  always_comb begin
    io_slot_found = 1'b0;
    io_slot = '0;
    for (int s = int'(AdminSlot) - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        io_slot_found = 1'b1;
        io_slot = SlotIdxW'(s);
      end
    end
  end

  assign grant_allowed = alive_q && !clr_i && run && !sq_cfg_valid_i;
  assign admin_en = grant_allowed && !slot_busy[AdminSlot];
  assign io_en = grant_allowed && io_slot_found;

  kh_sqarb_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .req_i      (req),
      .prio_i     (prio_q),
      .wrr_i      (wrr_q),
      .hpw_i      (hpw_q),
      .mpw_i      (mpw_q),
      .lpw_i      (lpw_q),
      .admin_en_i (admin_en),
      .io_en_i    (io_en),
      .gnt_valid_o(gnt_valid),
      .gnt_qid_o  (gnt_qid)
  );

  assign gnt_slot = (gnt_qid == '0) ? SlotIdxW'(AdminSlot) : io_slot;

  // --------------------------------------------------------------------------
  // Grant pipeline
  // --------------------------------------------------------------------------

  // Stage B: read the SQ record and pointers
  // Both reads are registered, the pointers in a register file of kh_regs, so
  // stage C sees them.
  assign sq_rd_qid_o = b_qid_q;

  // Stage C: name the CQ for its free count
  // The count is a register file read followed by a registered sum in kh_regs,
  // so the CQ is named straight from the record RAM, two cycles ahead of
  // stage E. The qid is only an address here.
  assign cq_free_qid_o = ram_rdata.cqid;

  // Stage D: size limits other than the CQ
  assign d_entries = EntriesW'(d_rec_q.qsize) + 1'b1;
  assign d_diff = EntriesW'(d_tail_q) - EntriesW'(d_head_q);
  assign d_avail = d_diff[EntriesW-1] ? d_diff + d_entries : d_diff;
  assign d_to_wrap = d_entries - EntriesW'(d_head_q);
  assign d_to_page = 7'd64 - 7'(d_head_q[5:0]);
  assign d_burst_entries = 8'd1 << burst_q;
  assign d_burst = (d_burst_entries >= 8'(Cfg.fetch_max)) ? SizeW'(Cfg.fetch_max) :
                                                             SizeW'(d_burst_entries);

  always_comb begin
    d_pre = SizeW'(Cfg.fetch_max);
    if (d_burst < d_pre) d_pre = d_burst;
    if (d_avail < EntriesW'(d_pre)) d_pre = SizeW'(d_avail);
    if (d_to_wrap < EntriesW'(d_pre)) d_pre = SizeW'(d_to_wrap);
    if (d_to_page < 7'(d_pre)) d_pre = SizeW'(d_to_page);
  end


  // Stage E: CQ credit, or admin tags for the admin SQ
  // kh_regs gives the free count of the CQ named in stage C, so the count and
  // the outstanding count sampled in D arrive together in stage E.
  // The counts are raised in stage F, so the outstanding count sampled in D
  // misses the issues of the two stages ahead. A grant for the same CQ as
  // either of them is cancelled and the SQ simply requests again.
  assign e_credit = (QptrW + 2)'(cq_free_i) - (QptrW + 2)'(e_out_q);
  assign e_conflict = (e_qid_q != '0) &&
      ((f_valid_q && f_go_q && f_cqid_q == e_cqid_q) || (g_issue_q && g_cqid_q == e_cqid_q));

  always_comb begin
    e_size = e_pre_q;
    e_credit_short = 1'b0;
    if (e_qid_q != '0) begin
      if (e_credit[QptrW+1]) begin
        e_size = '0;
        e_credit_short = 1'b1;
      end else if (e_credit < (QptrW + 2)'(e_pre_q)) begin
        e_size = SizeW'(e_credit);
        e_credit_short = (e_credit == '0);
      end
    end else if (e_tag_room_q < CntW'(e_pre_q)) begin
      e_size = SizeW'(e_tag_room_q);
    end
  end

  assign e_go = (e_size != '0) && !e_conflict && !halted_q[e_qid_q];

  // Mark a grant that a room event overtook
  // A CQ head write or a lowered outstanding count that lands after the credit
  // was sampled would be lost if the SQ then went to sleep, so such a grant is
  // only cancelled and its SQ requests again. A queue configuration marks every
  // grant in flight, because the CQ of the SQ may have changed under it.
  assign d_woken = d_woken_q || cfg_take || room_event(d_rec_q.cqid);
  assign e_woken = e_woken_q || cfg_take || room_event(e_cqid_q);
  assign f_woken = f_woken_q || cfg_take || room_event(f_cqid_q);

  // Mark a grant whose SQ was deleted or created after stage B
  // Its head, tail and record belong to the queue as it was, so it is
  // cancelled. No configuration is taken while stage B is valid.
  assign d_stale = d_stale_q || (cfg_take && sq_cfg_i.qid == d_qid_q);
  assign e_stale = e_stale_q || (cfg_take && sq_cfg_i.qid == e_qid_q);
  assign f_stale = f_stale_q || (cfg_take && sq_cfg_i.qid == f_qid_q);

  // Stage F: issue or cancel, checking configuration and stop once more
  assign f_issue = f_valid_q && f_go_q && !f_stale && run;
  assign f_cancel = f_valid_q && !f_issue;
  assign park = f_valid_q && f_short_q && !f_woken;
  assign f_head_sum = EntriesW'(f_head_q) + EntriesW'(f_size_q);
  assign f_head_next = (f_head_sum == f_entries_q) ? '0 : QptrW'(f_head_sum);
  assign f_pfn = {f_pfn_high_q + PfnHighW'(f_pfn_low_q[PfnLowW]), f_pfn_low_q[PfnLowW-1:0]};

  // Move valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
      g_issue_q <= 1'b0;
    end else if (clr_i) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
      g_issue_q <= 1'b0;
    end else begin
      b_valid_q <= gnt_valid;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
      g_issue_q <= f_issue;
    end
  end

  // Move stage data
  always_ff @(posedge clk_i) begin
    if (gnt_valid) begin
      b_qid_q  <= gnt_qid;
      b_slot_q <= gnt_slot;
    end
    if (b_valid_q) begin
      c_qid_q  <= b_qid_q;
      c_slot_q <= b_slot_q;
    end
    if (c_valid_q) begin
      d_qid_q   <= c_qid_q;
      d_slot_q  <= c_slot_q;
      d_woken_q <= cfg_take;
      d_stale_q <= cfg_take && sq_cfg_i.qid == c_qid_q;
      d_head_q  <= sq_rd_head_i;
      d_tail_q  <= sq_rd_tail_i;
      d_rec_q   <= ram_rdata;
    end
    if (d_valid_q) begin
      e_qid_q <= d_qid_q;
      e_cqid_q <= d_rec_q.cqid;
      e_slot_q <= d_slot_q;
      e_woken_q <= d_woken;
      e_stale_q <= d_stale;
      e_head_q <= d_head_q;
      e_entries_q <= d_entries;
      e_pre_q <= d_pre;
      e_out_q <= outstanding_q[d_rec_q.cqid];
      e_tag_room_q <= CntW'(AdmTags) - inflight_q[0];
      e_pfn_low_q  <= (PfnLowW + 1)'(d_rec_q.base_pfn[PfnLowW-1:0]) +
                      (PfnLowW + 1)'(d_head_q[QptrW-1-:HeadPageW]);
      e_pfn_high_q <= d_rec_q.base_pfn[PfnW-1-:PfnHighW];
    end
    if (e_valid_q) begin
      f_go_q       <= e_go;
      f_short_q    <= e_credit_short && !e_conflict;
      f_qid_q      <= e_qid_q;
      f_cqid_q     <= e_cqid_q;
      f_slot_q     <= e_slot_q;
      f_woken_q    <= e_woken;
      f_stale_q    <= e_stale;
      f_head_q     <= e_head_q;
      f_entries_q  <= e_entries_q;
      f_size_q     <= e_size;
      f_pfn_low_q  <= e_pfn_low_q;
      f_pfn_high_q <= e_pfn_high_q;
    end
    if (f_valid_q) begin
      g_cqid_q <= f_cqid_q;
    end
  end

  // --------------------------------------------------------------------------
  // Fetch slots, buffer and hand-off
  // --------------------------------------------------------------------------

  kh_sqarb_fetch #(
      .Cfg     (Cfg),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t),
      .sqe_t   (sqe_t)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .drain_i          (pm_ctl_i.drain),
      .alloc_valid_i    (gnt_valid),
      .alloc_slot_i     (gnt_slot),
      .cancel_valid_i   (f_cancel),
      .cancel_slot_i    (f_slot_q),
      .slot_busy_o      (slot_busy),
      .issue_valid_i    (f_issue),
      .issue_slot_i     (f_slot_q),
      .issue_qid_i      (f_qid_q),
      .issue_cqid_i     (f_cqid_q),
      .issue_pos_i      (f_head_q),
      .issue_count_i    (f_size_q),
      .issue_head_next_i(f_head_next),
      .issue_pfn_i      (f_pfn),
      .issue_offset_i   ({f_head_q[5:0], 6'd0}),
      .create_valid_i   (cfg_create),
      .create_qid_i     (sq_cfg_i.qid),
      .done_valid_o     (done_valid),
      .done_err_o       (done_err),
      .done_drop_o      (done_drop),
      .done_stale_o     (done_stale),
      .done_qid_o       (done_qid),
      .done_cqid_o      (done_cqid),
      .done_count_o     (done_count),
      .done_head_next_o (done_head_next),
      .axi_rd_req_o     (axi_rd_req_o),
      .axi_rd_rsp_i     (axi_rd_rsp_i),
      .sqe_o            (sqe_o),
      .sqe_valid_o      (sqe_valid_o),
      .sqe_ready_i      (sqe_ready_i),
      .busy_o           (fetch_busy)
  );

  // Take back the counts of a failed or superseded fetch
  assign done_undo = done_valid && (done_err || done_stale);

  // Write the SQ head after the last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wr_valid_q <= 1'b0;
    end else if (clr_i) begin
      head_wr_valid_q <= 1'b0;
    end else begin
      head_wr_valid_q <= done_valid && !done_err && !done_drop && !done_stale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid) begin
      head_wr_qid_q <= done_qid;
      head_wr_ptr_q <= done_head_next;
    end
  end

  assign sq_head_wr_o = '{valid: head_wr_valid_q, qid: head_wr_qid_q, ptr: head_wr_ptr_q};

  // Clear fetch-in-flight SettleCycles cycles after the head write
  // The pointer file writes the new head into sq_nonempty_i and every register
  // file copy PtrLatency - 1 cycles after the write. ready_q has the new flag
  // one cycle later, and the extra cycle keeps the SQ masked even if the
  // pointer file takes one cycle more, so the next grant reads the new head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_valid_q <= '0;
    end else if (clr_i) begin
      settle_valid_q <= '0;
    end else begin
      settle_valid_q <= {settle_valid_q[SettleCycles-2:0], head_wr_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    settle_qid_q <= {settle_qid_q[SettleCycles-2:0], head_wr_qid_q};
  end

  assign unfetch_valid = settle_valid_q[SettleCycles-1];
  assign unfetch_qid = settle_qid_q[SettleCycles-1];

  // --------------------------------------------------------------------------
  // Per-SQ state
  // --------------------------------------------------------------------------

  // Room events of this cycle
  // A head write is reported by kh_regs in the cycle after it, when a free
  // count named now already sees it. A posting lowers the outstanding count at
  // the end of this cycle. A failed or superseded fetch returns credit to a CQ
  // that is not compared here, so it wakes every sleeping SQ.
  assign head_wake = cq_head_wr_i.valid;
  assign post_wake = post_dly_valid_q[PtrLatency-1];
  assign post_wake_cqid = post_dly_q[PtrLatency-1].cqid;
  assign fail_wake = done_undo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q  <= '0;
      halted_q   <= '0;
      fetching_q <= '0;
      blocked_q  <= '0;
    end else if (clr_i) begin
      enabled_q  <= '0;
      halted_q   <= '0;
      fetching_q <= '0;
      blocked_q  <= '0;
    end else begin
      // Create and delete
      if (cfg_create) begin
        enabled_q[sq_cfg_i.qid] <= 1'b1;
        halted_q[sq_cfg_i.qid]  <= 1'b0;
        blocked_q[sq_cfg_i.qid] <= 1'b0;
      end
      if (cfg_delete) begin
        enabled_q[sq_cfg_i.qid] <= 1'b0;
        blocked_q[sq_cfg_i.qid] <= 1'b0;
      end

      // Fetch in flight
      if (gnt_valid) begin
        fetching_q[gnt_qid] <= 1'b1;
      end
      if (f_cancel) begin
        fetching_q[f_qid_q] <= 1'b0;
      end
      if (done_valid && (done_err || done_drop || done_stale)) begin
        fetching_q[done_qid] <= 1'b0;
      end
      if (unfetch_valid) begin
        fetching_q[unfetch_qid] <= 1'b0;
      end

      // Sleep while the CQ has no credit, wake on a room event of that CQ
      for (int q = 0; q < NumQ; q++) begin
        if (room_event(sq_cqid_q[q])) begin
          blocked_q[q] <= 1'b0;
        end
      end
      if (park) begin
        blocked_q[f_qid_q] <= 1'b1;
      end

      // Halt on a failed fetch, resume from firmware
      if (evt_push) begin
        halted_q[done_qid] <= 1'b1;
      end
      if (resume_valid) begin
        halted_q[resume_qid] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // In-flight and outstanding counts
  // --------------------------------------------------------------------------

  assign cq_post_ready_o = alive_q && !clr_i;
  assign sq_ret_ready_o = alive_q && !clr_i;
  assign post_take = cq_post_valid_i && cq_post_ready_o;
  assign ret_take = sq_ret_valid_i && sq_ret_ready_o;

  // Delay each posting until its tail write shows in the free count
  // kh_cpl reports a posting no earlier than its tail write, and the free count
  // of a CQ named in stage C misses tail writes of the two cycles before, so a
  // posting that lowered the outstanding count at once could make the credit
  // too large.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_dly_valid_q <= '0;
    end else if (clr_i) begin
      post_dly_valid_q <= '0;
    end else begin
      post_dly_valid_q <= {post_dly_valid_q[PtrLatency-2:0], post_take};
    end
  end

  always_ff @(posedge clk_i) begin
    post_dly_q <= {post_dly_q[PtrLatency-2:0], cq_post_i};
  end

  for (genvar q = 0; q < NumQ; q++) begin : g_count
    logic [CntW-1:0] inflight_up;
    logic [CntW-1:0] inflight_down;
    logic [CntW-1:0] out_up;
    logic [CntW-1:0] out_down;

    // A failed or superseded fetch takes back what its grant added
    always_comb begin
      inflight_up = '0;
      inflight_down = '0;
      out_up = '0;
      out_down = '0;
      if (f_issue && f_qid_q == QidW'(q)) begin
        inflight_up = CntW'(f_size_q);
      end
      if (f_issue && f_cqid_q == QidW'(q)) begin
        out_up = CntW'(f_size_q);
      end
      if (done_undo && done_qid == QidW'(q)) begin
        inflight_down = CntW'(done_count);
      end
      if (done_undo && done_cqid == QidW'(q)) begin
        out_down = CntW'(done_count);
      end
      if (ret_take && sq_ret_i.sqid == QidW'(q)) begin
        inflight_down = inflight_down + 1'b1;
      end
      if (post_dly_valid_q[PtrLatency-1] && post_dly_q[PtrLatency-1].cqid == QidW'(q)) begin
        out_down = out_down + CntW'(post_dly_q[PtrLatency-1].count);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inflight_q[q]    <= '0;
        outstanding_q[q] <= '0;
      end else if (clr_i) begin
        inflight_q[q]    <= '0;
        outstanding_q[q] <= '0;
      end else begin
        inflight_q[q]    <= inflight_q[q] + inflight_up - inflight_down;
        outstanding_q[q] <= outstanding_q[q] + out_up - out_down;
      end
    end

`ifndef SYNTHESIS
    // Counts never go below zero
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clr_i |-> inflight_q[q] + inflight_up >= inflight_down);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clr_i |-> outstanding_q[q] + out_up >= out_down);
`endif
  end

  // --------------------------------------------------------------------------
  // Firmware window
  // --------------------------------------------------------------------------

  // An event that finds the queue full only sets the overflow bit. The
  // halted SQs stay visible in the halt registers. A superseded fetch halts
  // nothing, because its SQ is a new queue.
  assign evt_push = done_valid && done_err && !done_drop && !done_stale;
  assign resume_valid = rb_take && rb_req_i.write && rb_req_i.addr == RegResume;
  assign resume_qid = rb_req_i.wdata[QidW-1:0];

  kh_fw_window #(
      .evt_t     (logic [QidW-1:0]),
      .rb_req_t  (rb_req_t),
      .rb_rsp_t  (rb_rsp_t),
      .EvtDepth  (EvtDepth),
      .StatusAddr(RegStatus),
      .PopAddr   (RegEventPop)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .rb_req_i   (rb_req_i),
      .rb_take_o  (rb_take),
      .rb_rdata_i (rb_rdata),
      .rb_err_i   (rb_err),
      .rb_rsp_o   (rb_rsp_o),
      .rb_busy_o  (rb_busy),
      .evt_valid_i(evt_push),
      .evt_i      (done_qid),
      .evt_valid_o(evt_valid),
      .evt_o      (evt_qid),
      .evt_count_o(evt_count),
      .overflow_o (evt_overflow),
      .irq_o      (irq_o)
  );

  assign halted_words = (HaltWords * 32)'(halted_q);

  // Decode reads
  always_comb begin
    rb_rdata = '0;
    rb_err   = 1'b0;
    if (rb_req_i.addr >= RegInflightBase &&
        rb_req_i.addr < RegInflightBase + 12'(4 * NumQ) && rb_req_i.addr[1:0] == 2'b00) begin
      if (!rb_req_i.write) begin
        rb_rdata = 32'(inflight_q[8'(rb_req_i.addr[9:2])]);
      end else begin
        rb_err = 1'b1;
      end
    end else if (rb_req_i.addr >= RegHaltBase &&
                 rb_req_i.addr < RegHaltBase + 12'(4 * HaltWords)) begin
      rb_rdata = halted_words[32*rb_req_i.addr[4:2]+:32];
      rb_err   = rb_req_i.write;
    end else begin
      unique case (rb_req_i.addr)
        RegCtrl: rb_rdata = {31'd0, wrr_q};
        RegArb: rb_rdata = {hpw_q, mpw_q, lpw_q, 5'd0, burst_q};
        RegStatus: rb_rdata = {30'd0, evt_overflow, evt_valid};
        RegEvent: begin
          rb_rdata = {evt_valid, 23'd0, evt_valid ? evt_qid : '0};
          rb_err   = rb_req_i.write;
        end
        RegEventPop, RegResume: rb_rdata = '0;
        default: rb_err = 1'b1;
      endcase
    end
  end

  // Write settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrr_q   <= 1'b0;
      burst_q <= 3'd7;
      lpw_q   <= '0;
      mpw_q   <= '0;
      hpw_q   <= '0;
    end else if (rb_take && rb_req_i.write) begin
      if (rb_req_i.addr == RegCtrl && rb_req_i.wstrb[0]) begin
        wrr_q <= rb_req_i.wdata[0];
      end
      if (rb_req_i.addr == RegArb) begin
        if (rb_req_i.wstrb[0]) burst_q <= rb_req_i.wdata[2:0];
        if (rb_req_i.wstrb[1]) lpw_q <= rb_req_i.wdata[15:8];
        if (rb_req_i.wstrb[2]) mpw_q <= rb_req_i.wdata[23:16];
        if (rb_req_i.wstrb[3]) hpw_q <= rb_req_i.wdata[31:24];
      end
    end
  end

  // Ask for a clock on CQ head doorbells only while an SQ sleeps
  assign cq_wait_o = |blocked_q;

  // Fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{pm_ctl_i.flr, pm_ctl_i.quiesced, sq_ret_i.tag, evt_count,
                           cq_head_wr_i.ptr};

  // --------------------------------------------------------------------------
  // Busy
  // --------------------------------------------------------------------------

  assign busy_o = (|req) || b_valid_q || c_valid_q || d_valid_q || e_valid_q ||
      f_valid_q ||
      fetch_busy || head_wr_valid_q || (|settle_valid_q) || (|post_dly_valid_q) || rb_busy;

  // Note a non-empty SQ that a stop of kh_pm keeps out of the ready set
  // The ready set is loaded only in clocked cycles and holds zeros while fetch
  // is stopped, and a stop can end with the clock off. The compare of all SQs
  // is registered here, because a path from sq_nonempty_i to ready_wake_o has
  // no time at the even port split. The rise of fetch_en_i raises no wake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unseen_q <= 1'b0;
    end else if (clr_i) begin
      unseen_q <= 1'b0;
    end else begin
      unseen_q <= fetch_en_i && !run && (|sq_nonempty_i);
    end
  end

  // Ask for a clock once the stop ends
  assign ready_wake_o = unseen_q && !pm_ctl_i.stop_fetch && !pm_ctl_i.drain;

`ifndef SYNTHESIS
  // One fetch per SQ
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid |-> !fetching_q[gnt_qid]);

  // No grant while fetch is stopped
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run |-> !gnt_valid);

  // A granted SQ leaves the request vector at once
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid && !clr_i |=> !req[$past(
      gnt_qid
  )]);

  // An issued fetch moves at least one entry and stays inside the queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue |-> f_size_q != '0 && EntriesW'(f_size_q) <= f_entries_q - EntriesW'(f_head_q));

  // Admin entries in flight never outnumber the admin tags
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q[0] <= CntW'(AdmTags));

  // Only an enabled I/O SQ sleeps
  assert property (@(posedge clk_i) disable iff (!rst_ni) !blocked_q[0] && (blocked_q & ~enabled_q) == '0);

  // The CQ copy of each SQ matches its record, unless a configuration overtook the grant
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_valid_q && !f_woken |-> sq_cqid_q[f_qid_q] == f_cqid_q);

  // The admin slot serves only the admin SQ
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_valid |-> (gnt_slot == SlotIdxW'(AdminSlot)) == (gnt_qid == '0));

  // Configuration channel holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_cfg_valid_i && !sq_cfg_ready_o && !clr_i |=> sq_cfg_valid_i && $stable(
      sq_cfg_i
  ));

  // Stage E never holds, so the registered free count belongs to its CQ
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_valid_q && !$past(
      clr_i
  ) && !$past(
      clr_i, 2
  ) |-> $past(
      cq_free_qid_o, 2
  ) == e_cqid_q);

  // Pointer reads belong to the SQ named a cycle before
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_valid_q && !$past(
      clr_i
  ) |-> $past(
      sq_rd_qid_o
  ) == c_qid_q);

  // Track the last head written for every SQ since its create
  logic [NumQ-1:0][QptrW-1:0] last_head_q;
  logic [NumQ-1:0] last_head_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_head_q <= '0;
      last_head_valid_q <= '0;
    end else if (clr_i) begin
      last_head_q <= '0;
      last_head_valid_q <= '0;
    end else begin
      if (sq_head_wr_o.valid) begin
        last_head_q[sq_head_wr_o.qid] <= sq_head_wr_o.ptr;
        last_head_valid_q[sq_head_wr_o.qid] <= 1'b1;
      end
      if (cfg_create) begin
        last_head_valid_q[sq_cfg_i.qid] <= 1'b0;
      end
    end
  end

  // Every fetch starts at the last head written, so no entry is fetched twice
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_issue && last_head_valid_q[f_qid_q] |-> f_head_q == last_head_q[f_qid_q]);

  // Only a created SQ is fetched
  assert property (@(posedge clk_i) disable iff (!rst_ni) f_issue |-> enabled_q[f_qid_q]);

  // Track SQs created while a fetch of theirs was granted or in flight
  logic [NumQ-1:0] renewed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renewed_q <= '0;
    end else if (clr_i) begin
      renewed_q <= '0;
    end else begin
      renewed_q <= renewed_q & fetching_q;
      if (cfg_create && fetching_q[sq_cfg_i.qid]) begin
        renewed_q[sq_cfg_i.qid] <= 1'b1;
      end
    end
  end

  // The old fetch of a queue created again never writes its head
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_head_wr_o.valid |-> !renewed_q[sq_head_wr_o.qid]);

  // No configuration lands in the cycle after a fetch's last beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> !cfg_take);
`endif

endmodule
