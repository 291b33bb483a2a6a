// Completion posting

module kh_cpl
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type qcfg_t = kh_pkg::kh_qcfg_t,
    parameter type cpl_req_t = kh_pkg::kh_cpl_req_t,
    parameter type wr_req_t = kh_pkg::axi_wr_req_t,
    parameter type wr_rsp_t = kh_pkg::axi_wr_rsp_t,
    parameter type rb_req_t = kh_pkg::kh_rb_req_t,
    parameter type rb_rsp_t = kh_pkg::kh_rb_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clr_i,
    output logic       busy_o,
    input  kh_pm_ctl_t pm_ctl_i,

    // Queue configuration
    input  qcfg_t cq_cfg_i,
    input  logic  cq_cfg_valid_i,
    output logic  cq_cfg_ready_o,

    // Completions from kh_cmdctx
    input  cpl_req_t cpl_req_i,
    input  logic     cpl_req_valid_i,
    output logic     cpl_req_ready_o,

    // Pointer file
    input  logic       [Cfg.num_queues-1:0] cq_room_i,
    output logic       [          QidW-1:0] cq_rd_qid_o,
    input  logic       [         QptrW-1:0] cq_rd_head_i,
    input  logic       [         QptrW-1:0] cq_rd_tail_i,
    output kh_ptr_wr_t                      cq_tail_wr_o,
    output logic       [          QidW-1:0] sqhd_qid_o,
    input  logic       [         QptrW-1:0] sqhd_i,
    input  logic       [        StampW-1:0] tb_now_i,

    // Host write client
    output wr_req_t axi_wr_req_o,
    input  wr_rsp_t axi_wr_rsp_i,

    // Returns and events
    output kh_tag_ret_t tag_ret_o,
    output logic        tag_ret_valid_o,
    input  logic        tag_ret_ready_i,
    output kh_tag_ret_t sq_ret_o,
    output logic        sq_ret_valid_o,
    input  logic        sq_ret_ready_i,
    output kh_cq_post_t cq_post_o,
    output logic        cq_post_valid_o,
    input  logic        cq_post_ready_i,
    output kh_irq_evt_t irq_evt_o,
    output logic        irq_evt_valid_o,
    input  logic        irq_evt_ready_i,

    // Firmware window
    input  rb_req_t rb_req_i,
    output rb_rsp_t rb_rsp_o,
    output logic    irq_o
);

  localparam int unsigned NumQ = Cfg.num_queues;
  localparam int unsigned Bursts = 16;
  localparam int unsigned BurstIdxW = $clog2(Bursts);
  localparam int unsigned MergeW = $clog2(Cfg.cpl_merge + 1);
  localparam int unsigned TagIdxW = $clog2(Cfg.num_tags);
  localparam int unsigned PendW = $clog2(Cfg.num_tags + 1);
  localparam int unsigned EntriesW = QptrW + 1;
  localparam int unsigned PfnLowW = 26;
  localparam int unsigned PfnHighW = PfnW - PfnLowW;
  localparam int unsigned PostDepth = Bursts;
  localparam int unsigned PipeGrants = 4;
  localparam int unsigned EvtDepth = 4;
  localparam int unsigned HaltWords = (NumQ + 31) / 32;
  localparam int unsigned QAddrW = (NumQ > 1) ? $clog2(NumQ) : 1;
  localparam int unsigned BurstCntW = $clog2(Bursts + 1);

  // Window offsets
  localparam logic [11:0] RegStatus = 12'h000;
  localparam logic [11:0] RegEvent = 12'h004;
  localparam logic [11:0] RegEventPop = 12'h008;
  localparam logic [11:0] RegResume = 12'h00c;
  localparam logic [11:0] RegHaltBase = 12'h020;
  localparam logic [11:0] RegPendingBase = 12'h400;

  // Per-CQ configuration kept in RAM
  typedef struct packed {
    logic [PfnW-1:0]  base_pfn;
    logic [QptrW-1:0] qsize;
    logic [VecW-1:0]  vector;
    logic             ien;
  } cq_rec_t;

  // Window event: a write error halt, or a completion dropped for a missing CQ
  typedef struct packed {
    logic            dropped;
    logic [QidW-1:0] sqid;
    logic [QidW-1:0] cqid;
  } evt_t;

  // Staged completion, by tag
  typedef struct packed {
    logic [31:0]      dw0;
    logic [QptrW-1:0] sqhd;
    logic [QidW-1:0]  sqid;
    logic [CidW-1:0]  cid;
    kh_status_t       status;
  } stage_t;

  logic alive_q;
  logic drain;

  // Per-CQ state needed for every CQ at once
  logic [NumQ-1:0] enabled_q;
  logic [NumQ-1:0] halted_q;
  logic [NumQ-1:0] mask_q;
  logic [NumQ-1:0] req_q;
  logic [NumQ-1:0][PendW-1:0] pending_q;

  // Per-CQ list ends and phase in register files
  logic tail_re;
  logic [TagIdxW-1:0] tail_rdata;
  logic i1_first_q;
  logic i1_fwd_q;
  logic [TagIdxW-1:0] i1_fwd_tag_q;
  logic [TagIdxW-1:0] i1_tail_q;
  logic [TagIdxW-1:0] i1_tail;
  logic head_walk;
  logic head_we;
  logic [QAddrW-1:0] head_waddr;
  logic [TagIdxW-1:0] head_wdata;
  logic [TagIdxW-1:0] head_rdata;
  logic phase_we;
  logic [QAddrW-1:0] phase_waddr;
  logic phase_wdata;
  logic phase_rdata;

  // Configuration
  logic cfg_take;
  logic cfg_create;
  logic cfg_delete;
  logic cfg_en;
  logic cfg_we;
  logic [QidW-1:0] cfg_addr;
  cq_rec_t cfg_wdata;
  cq_rec_t cfg_rdata;

  // Intake
  logic req_take;
  logic i1_valid_q;
  cpl_req_t i1_q;
  logic i1_fire;
  logic i1_missing;
  logic i1_drop;
  logic drop_ready;
  logic i1_link;
  logic [QidW-1:0] i1_cqid;
  stage_t stage_wdata;

  // Staging and link RAMs
  logic walk_rd;
  logic [TagIdxW-1:0] walk_tag;
  stage_t stage_rdata;
  logic next_we;
  logic [TagIdxW-1:0] next_rdata;

  // Arbitration
  logic [NumQ-1:0] arb_req;
  logic [NumQ-1:0] arb_gnt;
  logic [QidW-1:0] arb_idx;
  logic grant;
  logic grant_allowed;
  logic [Bursts-1:0] burst_busy_q;
  logic [Bursts-1:0] burst_busy_d;
  logic burst_found;
  logic [BurstIdxW-1:0] burst_free;
  logic [$clog2(PostDepth+1)-1:0] post_count;

  // Grant pipeline
  logic g1_valid_q;
  logic [QidW-1:0] g1_cqid_q;
  logic [BurstIdxW-1:0] g1_burst_q;
  logic g2_valid_q;
  logic [QidW-1:0] g2_cqid_q;
  logic [BurstIdxW-1:0] g2_burst_q;
  logic [QptrW-1:0] g2_head_q;
  logic [QptrW-1:0] g2_tail_q;
  logic g3_valid_q;
  logic [QidW-1:0] g3_cqid_q;
  logic [BurstIdxW-1:0] g3_burst_q;
  logic [QptrW-1:0] g3_head_q;
  logic [QptrW-1:0] g3_tail_q;
  cq_rec_t g3_rec_q;

  logic [EntriesW-1:0] g3_entries;
  logic [EntriesW-1:0] g3_diff;
  logic [EntriesW-1:0] g3_free;
  logic [EntriesW-1:0] g3_to_wrap;
  logic [8:0] g3_to_page;
  logic [MergeW-1:0] g3_limit;
  logic [PfnLowW:0] g3_pfn_low;

  logic g4_valid_q;
  logic [QidW-1:0] g4_cqid_q;
  logic [BurstIdxW-1:0] g4_burst_q;
  logic [QptrW-1:0] g4_tail_q;
  logic [EntriesW-1:0] g4_entries_q;
  logic [MergeW-1:0] g4_limit_q;
  logic [PfnLowW:0] g4_pfn_low_q;
  logic [PfnHighW-1:0] g4_pfn_high_q;
  logic [VecW-1:0] g4_vector_q;
  logic g4_ien_q;
  logic [PendW-1:0] g4_pending;
  logic [MergeW-1:0] g4_count;
  logic g4_cancel;
  logic g4_issue;
  logic [EntriesW-1:0] g4_tail_sum;
  logic g4_wrap;
  logic tail_wr_valid_q;
  logic [QidW-1:0] tail_wr_qid_q;
  logic [QptrW-1:0] tail_wr_ptr_q;

  // Posting engine
  logic desc_ready;
  logic [BurstCntW-1:0] desc_free;
  logic desc_room;
  logic walk_done;
  logic [QidW-1:0] walk_cqid;
  logic walk_more;
  logic [TagIdxW-1:0] walk_head;
  logic release_valid;
  logic [BurstIdxW-1:0] release_burst;
  logic halt_valid;
  logic [QidW-1:0] halt_cqid;
  logic post_busy;
  logic drop_ret_ready;
  logic [1:0] unmask_valid_q;
  logic [1:0][QidW-1:0] unmask_cqid_q;

  // CQ postings to kh_sqarb
  kh_cq_post_t post_in;
  logic post_in_valid;
  logic post_in_ready;
  logic post_room;

  // Window
  logic rb_take;
  logic rb_busy;
  logic [31:0] rb_rdata;
  logic rb_err;
  logic halt_evt_valid_q;
  logic [QidW-1:0] halt_evt_cqid_q;
  logic evt_push;
  evt_t evt_in;
  logic evt_valid;
  evt_t evt;
  logic [$clog2(EvtDepth+1)-1:0] evt_count;
  logic evt_overflow;
  logic resume_valid;
  logic [QidW-1:0] resume_cqid;
  logic [HaltWords*32-1:0] halted_words;

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign drain = pm_ctl_i.drain;

  // --------------------------------------------------------------------------
  // Queue configuration
  // --------------------------------------------------------------------------

  // Stage G1 owns the RAM port and G3 reads the phase that a create writes, so
  // a configuration waits until the grant stages are empty
  assign cq_cfg_ready_o = alive_q && !clr_i && !g1_valid_q && !g2_valid_q && !g3_valid_q &&
      !g4_valid_q;
  assign cfg_take = cq_cfg_valid_i && cq_cfg_ready_o;
  assign cfg_create = cfg_take && cq_cfg_i.create;
  assign cfg_delete = cfg_take && !cq_cfg_i.create;

  assign cfg_en = cfg_create || g1_valid_q;
  assign cfg_we = !g1_valid_q;
  assign cfg_addr = g1_valid_q ? g1_cqid_q : cq_cfg_i.qid;
  assign cfg_wdata = '{
          base_pfn: cq_cfg_i.base_pfn,
          qsize: cq_cfg_i.qsize,
          vector: cq_cfg_i.vector,
          ien: cq_cfg_i.ien
      };

  kh_sram_sp #(
      .Width($bits(cq_rec_t)),
      .Depth(NumQ)
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .en_i   (cfg_en),
      .we_i   (cfg_we),
      .addr_i (cfg_addr),
      .wdata_i(cfg_wdata),
      .rdata_o(cfg_rdata)
  );

  // --------------------------------------------------------------------------
  // Intake: stage by tag and append to the CQ list
  // --------------------------------------------------------------------------

  // Completions that arrive during a drain are taken and dropped
  // An entry waits while its own CQ is being sized in G4, so the pending count
  // it reads is settled, and while a walk end writes a list head. The second
  // wait does not look at the entry's own list, which keeps the pending
  // select out of the intake ready.
  assign i1_cqid = i1_q.cqid;
  assign i1_missing = (32'(i1_cqid) >= NumQ) || !enabled_q[i1_cqid];
  assign i1_link = pending_q[i1_cqid] != '0;
  assign head_walk = walk_done && walk_more;
  assign i1_fire = i1_valid_q && !i1_missing && !(g4_valid_q && g4_cqid_q == i1_cqid) && !head_walk;

  // Drop a completion for a CQ that does not exist
  // Its tag goes back as if its entry had been written, it counts as posted
  // for the fetch credit, and firmware gets an event. The drop waits for a
  // cycle without a G4 posting or a halt event, because both share its queues.
  assign drop_ready = post_room && !g4_valid_q && !halt_evt_valid_q;
  assign i1_drop = i1_valid_q && i1_missing && drop_ready && drop_ret_ready;

  assign cpl_req_ready_o = alive_q && !clr_i && (drain || !i1_valid_q || i1_fire || i1_drop);
  assign req_take = cpl_req_valid_i && cpl_req_ready_o && !drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q <= 1'b0;
    end else if (clr_i) begin
      i1_valid_q <= 1'b0;
    end else if (req_take) begin
      i1_valid_q <= 1'b1;
    end else if (i1_fire || i1_drop) begin
      i1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      i1_q <= cpl_req_i;
    end
  end

  // Take SQHD when the entry is formed
  // The SQ head is a registered read, so the qid goes out with the request and
  // is read again in every cycle that the entry waits in I1.
  assign sqhd_qid_o = req_take ? cpl_req_i.sqid : i1_q.sqid;

  assign stage_wdata = '{
          dw0: i1_q.dw0,
          sqhd: sqhd_i,
          sqid: i1_q.sqid,
          cid: i1_q.cid,
          status: i1_q.status
      };

  // Read the list tail of the CQ at intake
  // The entry in I1 is the only writer of a list tail, so a tail read in the
  // cycle in which the entry before fires for the same CQ takes that entry's
  // tag instead of the old RAM data.
  assign tail_re = req_take && (32'(cpl_req_i.cqid) < NumQ);

  kh_rf_1r1w #(
      .Width(TagIdxW),
      .Depth(NumQ)
  ) u_tail_rf (
      .clk_i  (clk_i),
      .re_i   (tail_re),
      .raddr_i(QAddrW'(cpl_req_i.cqid)),
      .rdata_o(tail_rdata),
      .we_i   (i1_fire),
      .waddr_i(QAddrW'(i1_cqid)),
      .wdata_i(TagIdxW'(i1_q.tag))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_first_q <= 1'b0;
    end else if (clr_i) begin
      i1_first_q <= 1'b0;
    end else begin
      i1_first_q <= req_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      i1_fwd_q     <= i1_fire && i1_cqid == cpl_req_i.cqid;
      i1_fwd_tag_q <= TagIdxW'(i1_q.tag);
    end
    if (i1_first_q) begin
      i1_tail_q <= i1_tail;
    end
  end

  assign i1_tail = !i1_first_q ? i1_tail_q : i1_fwd_q ? i1_fwd_tag_q : tail_rdata;

  // Stage the entry and link it behind the list tail
  // The walk reads only staged tags and the links of its own burst, which an
  // intake never writes, so the two ports never meet on one entry.
  assign next_we = i1_fire && i1_link;

  kh_rf_1r1w #(
      .Width($bits(stage_t)),
      .Depth(Cfg.num_tags)
  ) u_stage_rf (
      .clk_i  (clk_i),
      .re_i   (walk_rd),
      .raddr_i(walk_tag),
      .rdata_o(stage_rdata),
      .we_i   (i1_fire),
      .waddr_i(TagIdxW'(i1_q.tag)),
      .wdata_i(stage_wdata)
  );

  kh_rf_1r1w #(
      .Width(TagIdxW),
      .Depth(Cfg.num_tags)
  ) u_link_rf (
      .clk_i  (clk_i),
      .re_i   (walk_rd),
      .raddr_i(walk_tag),
      .rdata_o(next_rdata),
      .we_i   (next_we),
      .waddr_i(i1_tail),
      .wdata_i(TagIdxW'(i1_q.tag))
  );

  // Write the list head from an intake into an empty list or a walk end
  // A granted CQ has pending entries from G0 to G4 and stays masked until two
  // cycles after its walk end, so neither writer meets the G3 read of its CQ.
  assign head_we = (i1_fire && !i1_link) || head_walk;
  assign head_waddr = head_walk ? QAddrW'(walk_cqid) : QAddrW'(i1_cqid);
  assign head_wdata = head_walk ? walk_head : TagIdxW'(i1_q.tag);

  kh_rf_1r1w #(
      .Width(TagIdxW),
      .Depth(NumQ)
  ) u_head_rf (
      .clk_i  (clk_i),
      .re_i   (g3_valid_q),
      .raddr_i(QAddrW'(g3_cqid_q)),
      .rdata_o(head_rdata),
      .we_i   (head_we),
      .waddr_i(head_waddr),
      .wdata_i(head_wdata)
  );

  // Write the phase at create and when a reservation wraps
  assign phase_we = (cfg_create && 32'(cq_cfg_i.qid) < NumQ) || (g4_issue && g4_wrap);
  assign phase_waddr = g4_issue ? QAddrW'(g4_cqid_q) : QAddrW'(cq_cfg_i.qid);
  assign phase_wdata = g4_issue ? !phase_rdata : 1'b1;

  kh_rf_1r1w #(
      .Width(1),
      .Depth(NumQ)
  ) u_phase_rf (
      .clk_i  (clk_i),
      .re_i   (g3_valid_q),
      .raddr_i(QAddrW'(g3_cqid_q)),
      .rdata_o(phase_rdata),
      .we_i   (phase_we),
      .waddr_i(phase_waddr),
      .wdata_i(phase_wdata)
  );

  // --------------------------------------------------------------------------
  // Arbitration over CQs with pending entries and room
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (clr_i) begin
      req_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        req_q[q] <= (pending_q[q] != '0) && cq_room_i[q] && enabled_q[q] && !halted_q[q] && !drain;
      end
    end
  end

  // Mask a granted CQ until its reserved tail shows in cq_room_i
  assign arb_req = req_q & ~mask_q;

  always_comb begin
    burst_found = 1'b0;
    burst_free  = '0;
    for (int b = Bursts - 1; b >= 0; b--) begin
      if (!burst_busy_q[b]) begin
        burst_found = 1'b1;
        burst_free  = BurstIdxW'(b);
      end
    end
  end

  // Leave room in the posting and descriptor queues for every grant in the
  // pipeline
  assign post_room = post_count <= ($clog2(PostDepth + 1))'(PostDepth - PipeGrants - 1);
  assign desc_room = desc_free > BurstCntW'(PipeGrants);
  assign grant_allowed = alive_q && !clr_i && !drain && !cq_cfg_valid_i && burst_found &&
      post_room && desc_room;
  assign grant = grant_allowed && (|arb_req);

  kh_rr_arb #(
      .N(NumQ)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .advance_i(grant)
  );

  // --------------------------------------------------------------------------
  // Grant pipeline
  // --------------------------------------------------------------------------

  // G1: read the CQ record and pointers
  // The pointers are a registered read, so they are named with the grant.
  assign cq_rd_qid_o = arb_idx;

  // G3: limits from the queue, the wrap and the 4 KiB page
  assign g3_entries = EntriesW'(g3_rec_q.qsize) + 1'b1;
  assign g3_diff = EntriesW'(g3_head_q) - EntriesW'(g3_tail_q) - 1'b1;
  assign g3_free = g3_diff[EntriesW-1] ? g3_diff + g3_entries : g3_diff;
  assign g3_to_wrap = g3_entries - EntriesW'(g3_tail_q);
  assign g3_to_page = 9'd256 - 9'(g3_tail_q[7:0]);

  always_comb begin
    g3_limit = MergeW'(Cfg.cpl_merge);
    if (g3_free < EntriesW'(g3_limit)) g3_limit = MergeW'(g3_free);
    if (g3_to_wrap < EntriesW'(g3_limit)) g3_limit = MergeW'(g3_to_wrap);
    if (g3_to_page < 9'(g3_limit)) g3_limit = MergeW'(g3_to_page);
  end

  assign g3_pfn_low = (PfnLowW + 1)'(g3_rec_q.base_pfn[PfnLowW-1:0]) +
      (PfnLowW + 1)'(g3_tail_q[QptrW-1:8]);

  // G4: take the pending entries, then issue or cancel
  assign g4_pending = pending_q[g4_cqid_q];
  assign g4_count = (g4_pending < PendW'(g4_limit_q)) ? MergeW'(g4_pending) : g4_limit_q;
  assign g4_cancel = g4_valid_q && ((g4_count == '0) || drain || halted_q[g4_cqid_q] ||
                                    !enabled_q[g4_cqid_q]);
  assign g4_issue = g4_valid_q && !g4_cancel;
  assign g4_tail_sum = EntriesW'(g4_tail_q) + EntriesW'(g4_count);
  assign g4_wrap = g4_tail_sum == g4_entries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
      g3_valid_q <= 1'b0;
      g4_valid_q <= 1'b0;
    end else if (clr_i) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
      g3_valid_q <= 1'b0;
      g4_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= grant;
      g2_valid_q <= g1_valid_q;
      g3_valid_q <= g2_valid_q;
      g4_valid_q <= g3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      g1_cqid_q  <= arb_idx;
      g1_burst_q <= burst_free;
    end
    if (g1_valid_q) begin
      g2_cqid_q  <= g1_cqid_q;
      g2_burst_q <= g1_burst_q;
      g2_head_q  <= cq_rd_head_i;
      g2_tail_q  <= cq_rd_tail_i;
    end
    if (g2_valid_q) begin
      g3_cqid_q  <= g2_cqid_q;
      g3_burst_q <= g2_burst_q;
      g3_head_q  <= g2_head_q;
      g3_tail_q  <= g2_tail_q;
      g3_rec_q   <= cfg_rdata;
    end
    if (g3_valid_q) begin
      g4_cqid_q     <= g3_cqid_q;
      g4_burst_q    <= g3_burst_q;
      g4_tail_q     <= g3_tail_q;
      g4_entries_q  <= g3_entries;
      g4_limit_q    <= g3_limit;
      g4_pfn_low_q  <= g3_pfn_low;
      g4_pfn_high_q <= g3_rec_q.base_pfn[PfnW-1-:PfnHighW];
      g4_vector_q   <= g3_rec_q.vector;
      g4_ien_q      <= g3_rec_q.ien;
    end
  end

  // Reserve the entries by writing the tail at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_wr_valid_q <= 1'b0;
    end else if (clr_i) begin
      tail_wr_valid_q <= 1'b0;
    end else begin
      tail_wr_valid_q <= g4_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g4_issue) begin
      tail_wr_qid_q <= g4_cqid_q;
      tail_wr_ptr_q <= g4_wrap ? '0 : QptrW'(g4_tail_sum);
    end
  end

  assign cq_tail_wr_o = '{valid: tail_wr_valid_q, qid: tail_wr_qid_q, ptr: tail_wr_ptr_q};

  // Report the postings to kh_sqarb, a dropped completion as one entry
  assign post_in_valid = g4_issue || i1_drop;
  assign post_in = g4_valid_q ?
      '{cqid: g4_cqid_q, count: 4'(g4_count)} :
      '{cqid: i1_cqid, count: 4'd1};

  kh_fifo #(
      .T    (kh_cq_post_t),
      .Depth(PostDepth)
  ) u_post_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (post_in_valid),
      .in_ready_o (post_in_ready),
      .in_data_i  (post_in),
      .out_valid_o(cq_post_valid_o),
      .out_ready_i(cq_post_ready_i),
      .out_data_o (cq_post_o),
      .count_o    (post_count)
  );

  // --------------------------------------------------------------------------
  // Posting engine
  // --------------------------------------------------------------------------

  kh_cpl_post #(
      .Cfg     (Cfg),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t),
      .Bursts  (Bursts)
  ) u_post (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clr_i           (clr_i),
      .desc_valid_i    (g4_issue),
      .desc_ready_o    (desc_ready),
      .desc_free_o     (desc_free),
      .desc_burst_i    (g4_burst_q),
      .desc_cqid_i     (g4_cqid_q),
      .desc_count_i    (g4_count),
      .desc_first_tag_i(head_rdata),
      .desc_more_i     (g4_pending != PendW'(g4_count)),
      .desc_tail_i     (g4_tail_q),
      .desc_phase_i    (phase_rdata),
      .desc_pfn_low_i  (g4_pfn_low_q),
      .desc_pfn_high_i (g4_pfn_high_q),
      .desc_vector_i   (g4_vector_q),
      .desc_ien_i      (g4_ien_q),
      .walk_rd_o       (walk_rd),
      .walk_tag_o      (walk_tag),
      .next_rdata_i    (next_rdata),
      .stage_dw0_i     (stage_rdata.dw0),
      .stage_sqhd_i    (stage_rdata.sqhd),
      .stage_sqid_i    (stage_rdata.sqid),
      .stage_cid_i     (stage_rdata.cid),
      .stage_status_i  (stage_rdata.status),
      .walk_done_o     (walk_done),
      .walk_cqid_o     (walk_cqid),
      .walk_more_o     (walk_more),
      .walk_head_o     (walk_head),
      .release_o       (release_valid),
      .release_burst_o (release_burst),
      .halt_o          (halt_valid),
      .halt_cqid_o     (halt_cqid),
      .axi_wr_req_o    (axi_wr_req_o),
      .axi_wr_rsp_i    (axi_wr_rsp_i),
      .tb_now_i        (tb_now_i),
      .tag_ret_o       (tag_ret_o),
      .tag_ret_valid_o (tag_ret_valid_o),
      .tag_ret_ready_i (tag_ret_ready_i),
      .sq_ret_o        (sq_ret_o),
      .sq_ret_valid_o  (sq_ret_valid_o),
      .sq_ret_ready_i  (sq_ret_ready_i),
      .irq_evt_o       (irq_evt_o),
      .irq_evt_valid_o (irq_evt_valid_o),
      .irq_evt_ready_i (irq_evt_ready_i),
      .drop_valid_i    (i1_valid_q && i1_missing && drop_ready),
      .drop_ready_o    (drop_ret_ready),
      .drop_tag_i      (i1_q.tag),
      .drop_sqid_i     (i1_q.sqid),
      .busy_o          (post_busy)
  );

  // Unmask two cycles after the walk, which itself ends after the tail write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmask_valid_q <= '0;
    end else if (clr_i) begin
      unmask_valid_q <= '0;
    end else begin
      unmask_valid_q <= {unmask_valid_q[0], walk_done};
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_done) begin
      unmask_cqid_q[0] <= walk_cqid;
    end
    if (unmask_valid_q[0]) begin
      unmask_cqid_q[1] <= unmask_cqid_q[0];
    end
  end

  // Burst entries, taken at grant and given back after the returns
  always_comb begin
    burst_busy_d = burst_busy_q;
    if (grant) begin
      burst_busy_d[burst_free] = 1'b1;
    end
    if (g4_cancel) begin
      burst_busy_d[g4_burst_q] = 1'b0;
    end
    if (release_valid) begin
      burst_busy_d[release_burst] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_busy_q <= '0;
    end else if (clr_i) begin
      burst_busy_q <= '0;
    end else begin
      burst_busy_q <= burst_busy_d;
    end
  end

  // --------------------------------------------------------------------------
  // Per-CQ state and lists
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= '0;
      halted_q  <= '0;
      mask_q    <= '0;
    end else if (clr_i) begin
      enabled_q <= '0;
      halted_q  <= '0;
      mask_q    <= '0;
    end else begin
      if (cfg_create) begin
        enabled_q[cq_cfg_i.qid] <= 1'b1;
        halted_q[cq_cfg_i.qid]  <= 1'b0;
      end
      if (cfg_delete) begin
        enabled_q[cq_cfg_i.qid] <= 1'b0;
      end

      // Mask from grant to two cycles after the walk
      if (grant) begin
        mask_q[arb_idx] <= 1'b1;
      end
      if (g4_cancel) begin
        mask_q[g4_cqid_q] <= 1'b0;
      end
      if (unmask_valid_q[1]) begin
        mask_q[unmask_cqid_q[1]] <= 1'b0;
      end

      // Halt on a write error, resume from firmware
      if (halt_valid) begin
        halted_q[halt_cqid] <= 1'b1;
      end
      if (resume_valid) begin
        halted_q[resume_cqid] <= 1'b0;
      end
    end
  end

  // Pending counts: appended at intake, taken at grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clr_i) begin
      pending_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        pending_q[q] <= pending_q[q] + PendW'(i1_fire && i1_cqid == QidW'(q)) -
            ((g4_issue && g4_cqid_q == QidW'(q)) ? PendW'(g4_count) : '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Firmware window
  // --------------------------------------------------------------------------

  assign resume_valid = rb_take && rb_req_i.write && rb_req_i.addr == RegResume;
  assign resume_cqid  = rb_req_i.wdata[QidW-1:0];

  // Register the halt event
  // This keeps the B channel out of the intake ready path, since a drop
  // event takes the queue only in a cycle without a halt event.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      halt_evt_valid_q <= 1'b0;
    end else begin
      halt_evt_valid_q <= halt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (halt_valid) begin
      halt_evt_cqid_q <= halt_cqid;
    end
  end

  assign evt_push = halt_evt_valid_q || i1_drop;
  assign evt_in = halt_evt_valid_q ?
      '{dropped: 1'b0, sqid: '0, cqid: halt_evt_cqid_q} :
      '{dropped: 1'b1, sqid: i1_q.sqid, cqid: i1_cqid};

  kh_fw_window #(
      .evt_t     (evt_t),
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
      .evt_i      (evt_in),
      .evt_valid_o(evt_valid),
      .evt_o      (evt),
      .evt_count_o(evt_count),
      .overflow_o (evt_overflow),
      .irq_o      (irq_o)
  );

  assign halted_words = (HaltWords * 32)'(halted_q);

  // Decode reads
  always_comb begin
    rb_rdata = '0;
    rb_err   = 1'b0;
    if (rb_req_i.addr >= RegPendingBase &&
        rb_req_i.addr < RegPendingBase + 12'(4 * NumQ) && rb_req_i.addr[1:0] == 2'b00) begin
      rb_rdata = 32'(pending_q[8'(rb_req_i.addr[9:2])]);
      rb_err   = rb_req_i.write;
    end else if (rb_req_i.addr >= RegHaltBase &&
                 rb_req_i.addr < RegHaltBase + 12'(4 * HaltWords)) begin
      rb_rdata = halted_words[32*rb_req_i.addr[4:2]+:32];
      rb_err   = rb_req_i.write;
    end else begin
      unique case (rb_req_i.addr)
        RegStatus: rb_rdata = {30'd0, evt_overflow, evt_valid};
        RegEvent: begin
          if (evt_valid) begin
            rb_rdata = {1'b1, 7'd0, evt.sqid, 7'd0, evt.dropped, evt.cqid};
          end
          rb_err = rb_req_i.write;
        end
        RegEventPop, RegResume: rb_rdata = '0;
        default: rb_err = 1'b1;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Busy
  // --------------------------------------------------------------------------

  // Entries of a CQ without room do not keep the clock on. The head doorbell
  // that makes room wakes the unit, and req_q picks the room up.
  assign busy_o = (|req_q) || (|mask_q) || i1_valid_q || g1_valid_q || g2_valid_q ||
      g3_valid_q || g4_valid_q || post_busy || cq_post_valid_o || tail_wr_valid_q || rb_busy ||
      halt_evt_valid_q;

  // Fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, evt_count,
                           arb_gnt, cq_cfg_i.cqid, cq_cfg_i.prio, rb_req_i.wstrb};

`ifndef SYNTHESIS
  // Queues sized for the grants in flight never refuse a push
  assert property (@(posedge clk_i) disable iff (!rst_ni) g4_issue |-> post_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) g4_issue |-> desc_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) i1_drop |-> post_in_ready);

  // A completion is either staged or dropped, never both
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(i1_fire && i1_drop));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(g4_issue && i1_drop));

  // A granted CQ stays out of arbitration until its walk is over
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> !mask_q[arb_idx]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) g4_valid_q |-> mask_q[g4_cqid_q]);

  // A burst takes at least one entry, within the free entries, the wrap and
  // the 4 KiB page
  assert property (@(posedge clk_i) disable iff (!rst_ni) g3_valid_q |-> g3_limit != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g4_issue |-> g4_count != '0 && g4_count <= g4_limit_q &&
    EntriesW'(g4_tail_q) + EntriesW'(g4_count) <= g4_entries_q);

  // Nothing is granted during a drain
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> !grant && !g4_issue);

  // Bursts are taken only when free
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> !burst_busy_q[burst_free]);

  // No register file is read and written at one entry in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rd && i1_fire |-> walk_tag != TagIdxW'(i1_q.tag));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rd && next_we |-> walk_tag != i1_tail);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g3_valid_q && head_we |-> head_waddr != QAddrW'(g3_cqid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g3_valid_q && phase_we |-> phase_waddr != QAddrW'(g3_cqid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_create && g4_issue));

  // A posting reaches kh_sqarb no earlier than its tail write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g4_issue && !clr_i |=> cq_tail_wr_o.valid && cq_tail_wr_o.qid == $past(
      g4_cqid_q
  ));

  // A CQ is created with no staged entries
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_create && 32'(cq_cfg_i.qid) < NumQ |-> pending_q[cq_cfg_i.qid] == '0);

  // Configuration and completion channels hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq_cfg_valid_i && !cq_cfg_ready_o && !clr_i |=> cq_cfg_valid_i && $stable(
      cq_cfg_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i && !cpl_req_ready_o && !clr_i |=> cpl_req_valid_i && $stable(
      cpl_req_i
  ));
`endif

  // --------------------------------------------------------------------------
  // Staging and CQ space twins of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Track the staged tags, the staged entries of every SQ and the last
  // reserved tail of every CQ. A tag can be staged again while the SQ return
  // of its last use still waits, so SQ returns are counted per SQ.
  logic [Cfg.num_tags-1:0] staged_tag_q;
  logic [MaxQueues-1:0][PendW-1:0] staged_sq_q;
  logic [NumQ-1:0][QptrW-1:0] resv_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_tag_q <= '0;
      staged_sq_q  <= '0;
      resv_tail_q  <= '0;
    end else if (clr_i) begin
      staged_tag_q <= '0;
      staged_sq_q  <= '0;
      resv_tail_q  <= '0;
    end else begin
      if (tag_ret_valid_o && tag_ret_ready_i) begin
        staged_tag_q[TagIdxW'(tag_ret_o.tag)] <= 1'b0;
      end
      for (int unsigned q = 0; q < MaxQueues; q++) begin
        staged_sq_q[q] <= staged_sq_q[q] + PendW'(req_take && cpl_req_i.sqid == QidW'(q)) -
            PendW'(sq_ret_valid_o && sq_ret_ready_i && sq_ret_o.sqid == QidW'(q));
      end
      if (req_take) begin
        staged_tag_q[TagIdxW'(cpl_req_i.tag)] <= 1'b1;
      end
      if (cq_tail_wr_o.valid) begin
        resv_tail_q[cq_tail_wr_o.qid] <= cq_tail_wr_o.ptr;
      end
      if (cfg_create) begin
        resv_tail_q[cq_cfg_i.qid] <= '0;
      end
    end
  end

  // Each staged tag is returned once, and each staged entry once to its SQ
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_ret_valid_o && tag_ret_ready_i |-> staged_tag_q[TagIdxW'(tag_ret_o.tag)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_ret_valid_o && sq_ret_ready_i |->
    32'(sq_ret_o.sqid) < MaxQueues && staged_sq_q[sq_ret_o.sqid] != '0);

  // Pointer reads belong to the queue named a cycle before
  assert property (@(posedge clk_i) disable iff (!rst_ni) g1_valid_q |-> $past(
      cq_rd_qid_o
  ) == g1_cqid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) i1_fire |-> $past(
      sqhd_qid_o
  ) == i1_q.sqid);

  // A burst is sized against the last reserved tail of its CQ
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    g4_issue |-> g4_tail_q == resv_tail_q[g4_cqid_q]);

  // Track list heads written by the intake since the last grant of the CQ
  // A walk end moves the head exactly when its grant left entries behind.
  // Without that, the list is empty or an intake has written a new head.
  logic [NumQ-1:0] head_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q <= '0;
    end else if (clr_i) begin
      head_fresh_q <= '0;
    end else begin
      if (g4_issue) begin
        head_fresh_q[g4_cqid_q] <= 1'b0;
      end
      if (i1_fire && !i1_link) begin
        head_fresh_q[i1_cqid] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_done && walk_more |-> !head_fresh_q[walk_cqid] && pending_q[walk_cqid] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_done && !walk_more |-> pending_q[walk_cqid] == '0 || head_fresh_q[walk_cqid]);
`endif

endmodule
