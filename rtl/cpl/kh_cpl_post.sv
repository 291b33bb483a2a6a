// Completion bursts and returns

module kh_cpl_post
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type wr_req_t = kh_pkg::axi_wr_req_t,
    parameter type wr_rsp_t = kh_pkg::axi_wr_rsp_t,
    parameter int unsigned Bursts = 16,
    localparam int unsigned BurstIdxW = $clog2(Bursts),
    localparam int unsigned BurstCntW = $clog2(Bursts + 1),
    localparam int unsigned MergeW = $clog2(Cfg.cpl_merge + 1),
    localparam int unsigned TagIdxW = $clog2(Cfg.num_tags),
    localparam int unsigned PfnLowW = 26,
    localparam int unsigned PfnHighW = PfnW - PfnLowW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Granted burst
    input  logic                 desc_valid_i,
    output logic                 desc_ready_o,
    output logic [BurstCntW-1:0] desc_free_o,
    input  logic [BurstIdxW-1:0] desc_burst_i,
    input  logic [     QidW-1:0] desc_cqid_i,
    input  logic [   MergeW-1:0] desc_count_i,
    input  logic [  TagIdxW-1:0] desc_first_tag_i,
    input  logic                 desc_more_i,
    input  logic [    QptrW-1:0] desc_tail_i,
    input  logic                 desc_phase_i,
    input  logic [    PfnLowW:0] desc_pfn_low_i,
    input  logic [ PfnHighW-1:0] desc_pfn_high_i,
    input  logic [     VecW-1:0] desc_vector_i,
    input  logic                 desc_ien_i,

    // Staging and link RAM reads; the walk has the port whenever it asks
    output logic                     walk_rd_o,
    output logic       [TagIdxW-1:0] walk_tag_o,
    input  logic       [TagIdxW-1:0] next_rdata_i,
    input  logic       [       31:0] stage_dw0_i,
    input  logic       [  QptrW-1:0] stage_sqhd_i,
    input  logic       [   QidW-1:0] stage_sqid_i,
    input  logic       [   CidW-1:0] stage_cid_i,
    input  kh_status_t               stage_status_i,

    // Walk finished: the CQ's new list head when entries remain
    output logic               walk_done_o,
    output logic [   QidW-1:0] walk_cqid_o,
    output logic               walk_more_o,
    output logic [TagIdxW-1:0] walk_head_o,

    // Burst released after its returns
    output logic                 release_o,
    output logic [BurstIdxW-1:0] release_burst_o,

    // Write response error
    output logic            halt_o,
    output logic [QidW-1:0] halt_cqid_o,

    // Host write client
    output wr_req_t axi_wr_req_o,
    input  wr_rsp_t axi_wr_rsp_i,

    input logic [StampW-1:0] tb_now_i,

    // Returns
    output kh_tag_ret_t tag_ret_o,
    output logic        tag_ret_valid_o,
    input  logic        tag_ret_ready_i,
    output kh_tag_ret_t sq_ret_o,
    output logic        sq_ret_valid_o,
    input  logic        sq_ret_ready_i,
    output kh_irq_evt_t irq_evt_o,
    output logic        irq_evt_valid_o,
    input  logic        irq_evt_ready_i,

    // Return of a completion dropped at intake
    input  logic            drop_valid_i,
    output logic            drop_ready_o,
    input  logic [TagW-1:0] drop_tag_i,
    input  logic [QidW-1:0] drop_sqid_i,

    output logic busy_o
);

  localparam int unsigned Merge = Cfg.cpl_merge;
  localparam int unsigned IdW = 7;
  localparam int unsigned WDepth = 8;
  localparam int unsigned MaxBeats = Merge / 2 + 1;
  localparam int unsigned RetDepth = 3;
  localparam int unsigned RetCountW = $clog2(RetDepth + 1);
  localparam int unsigned DescDepth = (Bursts > 8) ? 8 : Bursts;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned EntryW = $clog2(Merge);
  localparam int unsigned EntryDepth = Bursts * Merge;
  localparam int unsigned IrqDepth = 2;
  localparam int unsigned CqeW = $bits(kh_cqe_t);
  localparam logic [2:0] BeatSize32 = 3'd5;

  typedef struct packed {
    logic [BurstIdxW-1:0] burst;
    logic [QidW-1:0]      cqid;
    logic [MergeW-1:0]    count;
    logic [TagIdxW-1:0]   first_tag;
    logic                 more;
    logic [QptrW-1:0]     tail;
    logic                 phase;
    logic [PfnLowW:0]     pfn_low;
    logic [PfnHighW-1:0]  pfn_high;
    logic [VecW-1:0]      vector;
    logic                 ien;
  } desc_t;

  typedef struct packed {
    logic [BurstIdxW-1:0] burst;
    logic [QidW-1:0]      cqid;
    logic [MergeW-1:0]    count;
    logic [TagIdxW-1:0]   first_tag;
    logic                 more;
    logic                 odd;
    logic                 phase;
  } walk_t;

  typedef struct packed {
    axi_ax_t              ax;
    logic [BurstIdxW-1:0] burst;
  } aw_entry_t;

  // W beat with one strobe bit per entry half
  typedef struct packed {
    logic [BeatW-1:0] data;
    logic             high;
    logic             low;
    logic             last;
  } beat_t;

  // Tag and SQ of one burst entry
  typedef struct packed {
    logic [TagIdxW-1:0] tag;
    logic [QidW-1:0]    sqid;
  } entry_t;

  logic alive_q;

  // Descriptor queue
  desc_t desc_in;
  desc_t desc;
  logic desc_valid;
  logic desc_pop;
  logic desc_in_ready;
  logic [$clog2(DescDepth+1)-1:0] desc_count;

  // Walk
  logic wk_active_q;
  walk_t wk_q;
  logic [MergeW-1:0] wk_issued_q;
  logic wk_start;
  logic rd_pend_q;
  logic [EntryW-1:0] rd_index_q;
  logic rd_last_q;
  logic rd_half_q;
  logic [QidW-1:0] rd_cqid_q;
  logic rd_more_q;
  logic rd_phase_q;
  logic [BurstIdxW-1:0] rd_burst_q;
  logic [TagIdxW-1:0] rd_tag_q;
  logic wk_half;

  // Beats
  kh_cqe_t cqe;
  logic [CqeW-1:0] low_q;
  logic low_valid_q;
  logic w_push;
  beat_t w_in;
  logic w_in_ready;
  logic w_valid;
  beat_t w_out;
  logic [$clog2(WDepth+1)-1:0] w_count;

  // AW
  aw_entry_t aw_in;
  logic aw_in_ready;
  logic aw_valid;
  aw_entry_t aw_out;
  logic aw_take;
  logic [$clog2(AwDepth+1)-1:0] aw_count;
  logic [MergeW:0] beat_ends;
  logic [MergeW-1:0] beats;

  // Burst table
  logic [Bursts-1:0][QidW-1:0] bt_cqid_q;
  logic [Bursts-1:0][MergeW-1:0] bt_count_q;
  logic [Bursts-1:0][VecW-1:0] bt_vector_q;
  logic [Bursts-1:0] bt_ien_q;
  logic [Bursts-1:0][StampW-1:0] bt_stamp_q;

  // Burst entries in RAM
  logic entry_we;
  logic [$clog2(EntryDepth)-1:0] entry_waddr;
  entry_t entry_wdata;
  logic entry_re;
  logic [$clog2(EntryDepth)-1:0] entry_raddr;
  entry_t entry_rdata;

  // B order per AWID, kept per burst
  logic [Bursts-1:0] ord_live_q;
  logic [Bursts-1:0] ord_first_q;
  logic [Bursts-1:0] ord_last_q;
  logic [Bursts-1:0][BurstIdxW-1:0] link_q;
  logic [Bursts-1:0] b_match;
  logic [Bursts-1:0] tail_match;
  logic tail_found;
  logic [BurstIdxW-1:0] tail_burst;
  logic id_append;
  logic [IdW-1:0] append_id;
  logic b_take;
  logic [IdW-1:0] b_id;
  logic [BurstIdxW-1:0] b_burst;
  logic b_err;

  // Returns
  logic ret_active_q;
  logic [BurstIdxW-1:0] ret_burst_q;
  logic [MergeW-1:0] ret_index_q;
  logic ret_room;
  logic ret_rd;
  logic ret2_valid_q;
  logic ret_push;
  logic ret_last;
  logic drop_push;
  logic ret_in_valid;
  kh_tag_ret_t ret_in;
  logic tag_in_ready;
  logic sq_in_ready;
  kh_tag_ret_t ret_entry;
  logic irq_push;
  logic irq_in_ready;
  kh_irq_evt_t irq_in;
  logic [$clog2(IrqDepth+1)-1:0] irq_count;
  logic [RetCountW-1:0] tag_count;
  logic [RetCountW-1:0] sq_count;

  // Track reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor queue
  // --------------------------------------------------------------------------

  assign desc_in = '{
          burst: desc_burst_i,
          cqid: desc_cqid_i,
          count: desc_count_i,
          first_tag: desc_first_tag_i,
          more: desc_more_i,
          tail: desc_tail_i,
          phase: desc_phase_i,
          pfn_low: desc_pfn_low_i,
          pfn_high: desc_pfn_high_i,
          vector: desc_vector_i,
          ien: desc_ien_i
      };

  kh_fifo #(
      .T    (desc_t),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_in_ready),
      .in_data_i  (desc_in),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc),
      .count_o    (desc_count)
  );

  assign desc_ready_o = desc_in_ready;
  assign desc_free_o = BurstCntW'(DescDepth) - BurstCntW'(desc_count);

  // --------------------------------------------------------------------------
  // Walk the CQ list
  // --------------------------------------------------------------------------

  // Start a burst only when the W queue can take all of it and the AW queue one
  // The walk then reads one entry per cycle without a stall, because the next
  // link comes straight from the RAM output of the previous read.
  assign wk_start = desc_valid && !wk_active_q && aw_in_ready && (w_count <= ($clog2(
      WDepth + 1
  ))'(WDepth - MaxBeats - 1));
  assign desc_pop = wk_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk_active_q <= 1'b0;
      wk_issued_q <= '0;
    end else if (clr_i) begin
      wk_active_q <= 1'b0;
      wk_issued_q <= '0;
    end else if (wk_start) begin
      wk_active_q <= 1'b1;
      wk_issued_q <= '0;
    end else if (wk_active_q) begin
      wk_issued_q <= wk_issued_q + 1'b1;
      if (wk_issued_q == wk_q.count - 1'b1) begin
        wk_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wk_start) begin
      wk_q <= '{
          burst: desc.burst,
          cqid: desc.cqid,
          count: desc.count,
          first_tag: desc.first_tag,
          more: desc.more,
          odd: desc.tail[0],
          phase: desc.phase
      };
    end
  end

  assign walk_rd_o  = wk_active_q;
  assign walk_tag_o = (wk_issued_q == '0) ? wk_q.first_tag : next_rdata_i;

  // Follow each read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
    end else if (clr_i) begin
      rd_pend_q <= 1'b0;
    end else begin
      rd_pend_q <= wk_active_q;
    end
  end

  assign wk_half = wk_q.odd ^ wk_issued_q[0];

  always_ff @(posedge clk_i) begin
    if (wk_active_q) begin
      rd_index_q <= EntryW'(wk_issued_q);
      rd_last_q  <= (wk_issued_q == wk_q.count - 1'b1);
      rd_half_q  <= wk_half;
      rd_cqid_q  <= wk_q.cqid;
      rd_more_q  <= wk_q.more;
      rd_phase_q <= wk_q.phase;
      rd_burst_q <= wk_q.burst;
      rd_tag_q   <= walk_tag_o;
    end
  end

  // Report the walk end with the new list head
  assign walk_done_o = rd_pend_q && rd_last_q;
  assign walk_cqid_o = rd_cqid_q;
  assign walk_more_o = rd_more_q;
  assign walk_head_o = next_rdata_i;

  // --------------------------------------------------------------------------
  // Completion entries into beats
  // --------------------------------------------------------------------------

  always_comb begin
    cqe        = '0;
    cqe.status = stage_status_i;
    cqe.phase  = rd_phase_q;
    cqe.cid    = stage_cid_i;
    cqe.sqid   = 16'(stage_sqid_i);
    cqe.sqhd   = stage_sqhd_i;
    cqe.dw1    = '0;
    cqe.dw0    = stage_dw0_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else if (clr_i) begin
      low_valid_q <= 1'b0;
    end else if (rd_pend_q) begin
      low_valid_q <= !rd_half_q && !rd_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pend_q && !rd_half_q) begin
      low_q <= cqe;
    end
  end

  // Emit a beat on the upper half or the last entry
  assign w_push = rd_pend_q && (rd_half_q || rd_last_q);

  always_comb begin
    w_in = '0;
    w_in.last = rd_last_q;
    if (rd_half_q) begin
      w_in.data = {cqe, low_valid_q ? low_q : CqeW'(0)};
      w_in.high = 1'b1;
      w_in.low  = low_valid_q;
    end else begin
      w_in.data = {CqeW'(0), cqe};
      w_in.low  = 1'b1;
    end
  end

  kh_fifo #(
      .T    (beat_t),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (w_push),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(axi_wr_rsp_i.w_ready),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  // --------------------------------------------------------------------------
  // AW and burst table
  // --------------------------------------------------------------------------

  // Build the AW at walk start, aligned to a 32-byte beat
  // Every burst of one CQ carries the same AWID, so its write responses come
  // back in issue order.
  assign beat_ends = (MergeW + 1)'(desc.tail[0]) + (MergeW + 1)'(desc.count) + 1'b1;
  assign beats = beat_ends[MergeW:1];

  always_comb begin
    aw_in = '0;
    aw_in.ax.id = HostIdW'({1'b1, desc.cqid[IdW-1:0]});
    aw_in.ax.addr = {
      desc.pfn_high + PfnHighW'(desc.pfn_low[PfnLowW]),
      desc.pfn_low[PfnLowW-1:0],
      desc.tail[7:1],
      5'd0
    };
    aw_in.ax.len = 8'(beats - 1'b1);
    aw_in.ax.size = BeatSize32;
    aw_in.ax.burst = AxiBurstIncr;
    aw_in.burst = desc.burst;
  end

  kh_fifo #(
      .T    (aw_entry_t),
      .Depth(AwDepth)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (wk_start),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(axi_wr_rsp_i.aw_ready),
      .out_data_o (aw_out),
      .count_o    (aw_count)
  );

  assign aw_take = aw_valid && axi_wr_rsp_i.aw_ready;

  always_comb begin
    axi_wr_req_o          = '0;
    axi_wr_req_o.aw       = aw_out.ax;
    axi_wr_req_o.aw_valid = aw_valid;
    axi_wr_req_o.w.data   = w_out.data;
    axi_wr_req_o.w.strb   = {{(BeatBytes / 2) {w_out.high}}, {(BeatBytes / 2) {w_out.low}}};
    axi_wr_req_o.w.last   = w_out.last;
    axi_wr_req_o.w_valid  = w_valid;
    axi_wr_req_o.b_ready  = alive_q && !clr_i && !ret_active_q && irq_in_ready;
  end

  // Fill the burst table
  always_ff @(posedge clk_i) begin
    if (wk_start) begin
      bt_cqid_q[desc.burst]   <= desc.cqid;
      bt_count_q[desc.burst]  <= desc.count;
      bt_vector_q[desc.burst] <= desc.vector;
      bt_ien_q[desc.burst]    <= desc.ien;
    end
    if (aw_take) begin
      bt_stamp_q[aw_out.burst] <= tb_now_i;
    end
  end

  // Write the tag and SQ of each walked entry
  assign entry_we = rd_pend_q;
  assign entry_waddr = {rd_burst_q, rd_index_q};
  assign entry_wdata = '{tag: rd_tag_q, sqid: stage_sqid_i};

  kh_rf_1r1w #(
      .Width($bits(entry_t)),
      .Depth(EntryDepth)
  ) u_entry_rf (
      .clk_i  (clk_i),
      .re_i   (entry_re),
      .raddr_i(entry_raddr),
      .rdata_o(entry_rdata),
      .we_i   (entry_we),
      .waddr_i(entry_waddr),
      .wdata_i(entry_wdata)
  );

  // --------------------------------------------------------------------------
  // Write responses in order per AWID
  // --------------------------------------------------------------------------

  assign id_append = wk_start;
  assign append_id = desc.cqid[IdW-1:0];
  assign b_take = axi_wr_rsp_i.b_valid && axi_wr_req_o.b_ready;
  assign b_id = axi_wr_rsp_i.b.id[IdW-1:0];
  assign b_err = axi_wr_rsp_i.b.resp != AxiRespOkay;

  // Find the oldest unanswered burst of the B's AWID, and the youngest of the
  // appended AWID
  // A burst that leaves at this B is not a tail, so an append to a list that
  // the same B empties starts it afresh.
  always_comb begin
    b_match = '0;
    tail_match = '0;
    for (int unsigned b = 0; b < Bursts; b++) begin
      b_match[b] = ord_live_q[b] && ord_first_q[b] && bt_cqid_q[b][IdW-1:0] == b_id;
      tail_match[b] = ord_live_q[b] && ord_last_q[b] && bt_cqid_q[b][IdW-1:0] == append_id &&
          !(b_take && b_match[b]);
    end
  end

  always_comb begin
    b_burst = '0;
    tail_burst = '0;
    for (int unsigned b = 0; b < Bursts; b++) begin
      if (b_match[b]) begin
        b_burst = b_burst | BurstIdxW'(b);
      end
      if (tail_match[b]) begin
        tail_burst = tail_burst | BurstIdxW'(b);
      end
    end
  end

  assign tail_found = |tail_match;

  // Keep the bursts of each AWID in issue order
  // A B takes its burst out of the order, and the next burst of the AWID
  // becomes the oldest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_live_q  <= '0;
      ord_first_q <= '0;
      ord_last_q  <= '0;
    end else if (clr_i) begin
      ord_live_q  <= '0;
      ord_first_q <= '0;
      ord_last_q  <= '0;
    end else begin
      if (b_take) begin
        ord_live_q[b_burst]  <= 1'b0;
        ord_first_q[b_burst] <= 1'b0;
        ord_last_q[b_burst]  <= 1'b0;
        if (!ord_last_q[b_burst]) begin
          ord_first_q[link_q[b_burst]] <= 1'b1;
        end
      end
      if (id_append) begin
        ord_live_q[desc.burst]  <= 1'b1;
        ord_first_q[desc.burst] <= !tail_found;
        ord_last_q[desc.burst]  <= 1'b1;
        if (tail_found) begin
          ord_last_q[tail_burst] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (id_append && tail_found) begin
      link_q[tail_burst] <= desc.burst;
    end
  end

  // --------------------------------------------------------------------------
  // Returns and interrupt events
  // --------------------------------------------------------------------------

  // Read an entry only when both return queues have room for it and for the
  // one read in the cycle before
  assign ret_room = (RetCountW + 1)'(tag_count) + (RetCountW + 1)'(ret2_valid_q) <
      (RetCountW + 1)'(RetDepth) &&
      (RetCountW + 1)'(sq_count) + (RetCountW + 1)'(ret2_valid_q) < (RetCountW + 1)'(RetDepth);
  assign ret_rd = ret_active_q && ret_room;
  assign ret_last = ret_index_q == bt_count_q[ret_burst_q] - 1'b1;
  assign entry_re = ret_rd;
  assign entry_raddr = {ret_burst_q, ret_index_q[EntryW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_active_q <= 1'b0;
      ret_burst_q  <= '0;
      ret_index_q  <= '0;
    end else if (clr_i) begin
      ret_active_q <= 1'b0;
      ret_burst_q  <= '0;
      ret_index_q  <= '0;
    end else if (b_take) begin
      ret_active_q <= 1'b1;
      ret_burst_q  <= b_burst;
      ret_index_q  <= '0;
    end else if (ret_rd) begin
      ret_index_q <= ret_index_q + 1'b1;
      if (ret_last) begin
        ret_active_q <= 1'b0;
      end
    end
  end

  // Push the entry read in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret2_valid_q <= 1'b0;
    end else if (clr_i) begin
      ret2_valid_q <= 1'b0;
    end else begin
      ret2_valid_q <= ret_rd;
    end
  end

  assign ret_push = ret2_valid_q;

  // Release the burst at the read of its last entry
  assign release_o = ret_rd && ret_last;
  assign release_burst_o = ret_burst_q;

  // Tell the owner of a CQ write error
  assign halt_o = b_take && b_err;
  assign halt_cqid_o = bt_cqid_q[b_burst];

  assign ret_entry = '{tag: TagW'(entry_rdata.tag), sqid: entry_rdata.sqid};

  // Return a dropped completion between bursts
  assign drop_ready_o = alive_q && !clr_i && !ret_active_q && !ret2_valid_q && tag_in_ready &&
      sq_in_ready;
  assign drop_push = drop_valid_i && drop_ready_o;
  assign ret_in_valid = ret_push || drop_push;
  assign ret_in = ret2_valid_q ? ret_entry : '{tag: drop_tag_i, sqid: drop_sqid_i};

  kh_fifo #(
      .T    (kh_tag_ret_t),
      .Depth(RetDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (ret_in_valid),
      .in_ready_o (tag_in_ready),
      .in_data_i  (ret_in),
      .out_valid_o(tag_ret_valid_o),
      .out_ready_i(tag_ret_ready_i),
      .out_data_o (tag_ret_o),
      .count_o    (tag_count)
  );

  kh_fifo #(
      .T    (kh_tag_ret_t),
      .Depth(RetDepth)
  ) u_sq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (ret_in_valid),
      .in_ready_o (sq_in_ready),
      .in_data_i  (ret_in),
      .out_valid_o(sq_ret_valid_o),
      .out_ready_i(sq_ret_ready_i),
      .out_data_o (sq_ret_o),
      .count_o    (sq_count)
  );

  // Send one interrupt event per good burst of a CQ with interrupts enabled
  // The event leaves only after the write response, because the message port
  // is not ordered with the AXI write channel.
  assign irq_push = b_take && !b_err && bt_ien_q[b_burst];
  assign irq_in = '{
          vector: bt_vector_q[b_burst],
          count: 4'(bt_count_q[b_burst]),
          stamp: bt_stamp_q[b_burst]
      };

  kh_fifo #(
      .T    (kh_irq_evt_t),
      .Depth(IrqDepth)
  ) u_irq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (irq_push),
      .in_ready_o (irq_in_ready),
      .in_data_i  (irq_in),
      .out_valid_o(irq_evt_valid_o),
      .out_ready_i(irq_evt_ready_i),
      .out_data_o (irq_evt_o),
      .count_o    (irq_count)
  );

  assign busy_o = desc_valid || wk_active_q || rd_pend_q || w_valid || aw_valid ||
      (|ord_live_q) || ret_active_q || ret2_valid_q || tag_ret_valid_o || sq_ret_valid_o ||
      irq_evt_valid_o;

  // Levels bounded by construction
  logic unused_levels;
  assign unused_levels = ^{aw_count, irq_count, beat_ends[0]};

`ifndef SYNTHESIS
  // The sender keeps within the free descriptor entries, and the other queues
  // are sized by the burst count or checked before the walk starts
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wk_start |-> aw_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> w_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_push |-> irq_in_ready);

  // A dropped completion never meets a burst return, and a return always fits
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ret_push && drop_push));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_push |-> tag_in_ready && sq_in_ready);

  // A write response belongs to exactly one unanswered burst of its AWID, and
  // an append finds at most one tail
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> $onehot(b_match));
  assert property (@(posedge clk_i) disable iff (!rst_ni) id_append |-> $onehot0(tail_match));
  assert property (@(posedge clk_i) disable iff (!rst_ni) id_append |-> !ord_live_q[desc.burst]);

  // The walk never writes the entries of a burst being returned
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_we && entry_re |-> entry_waddr[EntryW+:BurstIdxW] != entry_raddr[EntryW+:BurstIdxW]);

  // A walk never runs past its burst
  assert property (@(posedge clk_i) disable iff (!rst_ni) wk_active_q |-> wk_issued_q < wk_q.count);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wk_start |-> desc.count != '0 && desc.count <= MergeW'(Merge));

  // Bursts never cross 4 KiB
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wk_start |-> 32'(desc.tail[7:0]) + 32'(desc.count) <= 256);

  // AW and W hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid && !axi_wr_rsp_i.aw_ready && !clr_i |=> aw_valid && $stable(
      aw_out
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid && !axi_wr_rsp_i.w_ready && !clr_i |=> w_valid && $stable(
      w_out
  ));
`endif

`ifndef SYNTHESIS
  // Every AWID with unanswered bursts has exactly one oldest
  logic order_ok;

  always_comb begin
    int unsigned firsts;
    order_ok = 1'b1;
    firsts   = 0;
    for (int unsigned b = 0; b < Bursts; b++) begin
      firsts = 0;
      for (int unsigned o = 0; o < Bursts; o++) begin
        if (ord_live_q[o] && ord_first_q[o] && bt_cqid_q[o][IdW-1:0] == bt_cqid_q[b][IdW-1:0]) begin
          firsts++;
        end
      end
      if (ord_live_q[b] && firsts != 1) begin
        order_ok = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
`endif

  // The burst entry index is the burst and the entry side by side
  if ((1 << EntryW) != Merge) begin : g_merge_check
    $error("kh_cpl_post: Cfg.cpl_merge must be a power of two");
  end

  // --------------------------------------------------------------------------
  // Drain bound twin of the formal proof
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Count the cycles since the last burst, B or dropped completion in which
  // nothing waited on a neighbour: no refused AW, W or output, and no open
  // burst while the host presents no B
  // Restart the count on every B taken, because one B starts the return of at
  // most Merge entries while up to Bursts others may still wait for theirs.
  // A B that the unit refuses counts as quiet, so a unit that stops taking B
  // still fails the bound.
  localparam int unsigned DrainBound = 20;

  logic drain_stall;
  logic [5:0] drain_quiet_q;

  assign drain_stall = (aw_valid && !axi_wr_rsp_i.aw_ready) || (w_valid && !axi_wr_rsp_i.w_ready) ||
      (tag_ret_valid_o && !tag_ret_ready_i) || (sq_ret_valid_o && !sq_ret_ready_i) ||
      (irq_evt_valid_o && !irq_evt_ready_i) || ((|ord_live_q) && !axi_wr_rsp_i.b_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_quiet_q <= '0;
    end else if (clr_i || desc_valid_i || drop_valid_i || b_take) begin
      drain_quiet_q <= '0;
    end else if (!drain_stall && drain_quiet_q != '1) begin
      drain_quiet_q <= drain_quiet_q + 1'b1;
    end
  end

  // A burst is written, answered and returned within the bound
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(drain_quiet_q) >= DrainBound |-> !busy_o);
`endif

endmodule
