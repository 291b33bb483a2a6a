// Media command contexts

module kh_media_ctx
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter int unsigned NumCtx = 32,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned CtxCntW = $clog2(NumCtx + 1),
    localparam int unsigned Win = Cfg.rd_lookahead,
    localparam int unsigned WinW = $clog2(Win),
    localparam int unsigned SlotCntW = $clog2(Cfg.slots + 1),
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned StW = $bits(kh_status_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic [NumTags-1:0] cancel_i,
    input logic               scan_en_i,

    // Context events, at most one of each kind per cycle
    input logic                     job_offer_i,
    input logic                     job_open_i,
    input logic       [   TagW-1:0] job_tag_i,
    input logic       [        1:0] job_kind_i,
    input logic       [ ChunkW-1:0] job_chunks_i,
    input logic                     job_single_i,
    input logic                     bind_i,
    input logic       [   CtxW-1:0] bind_ctx_i,
    input logic       [WalkerW-1:0] bind_walker_i,
    input logic                     alloc_load_i,
    input logic       [   CtxW-1:0] alloc_pick_i,
    input logic                     alloc_out_i,
    input logic       [   CtxW-1:0] alloc_ctx_i,
    input logic                     rsp_i,
    input logic                     fill_i,
    input logic       [   CtxW-1:0] fill_ctx_i,
    input logic       [   CtxW-1:0] built_ctx_i,
    input logic                     sent_i,
    input logic                     drop_i,
    input logic                     drop_read_i,
    input logic       [   WinW-1:0] drop_entry_i,
    input logic                     sts_i,
    input logic       [   CtxW-1:0] sts_ctx_i,
    input logic                     sts_free_i,
    input logic       [   WinW-1:0] sts_entry_i,
    input logic                     sts_last_i,
    input logic                     sts_err_i,
    input kh_status_t               sts_status_i,
    input logic                     ready_i,
    input logic       [   CtxW-1:0] ready_ctx_i,
    input logic       [   WinW-1:0] ready_entry_i,
    input logic                     scrub_i,
    input logic       [   CtxW-1:0] scrub_ctx_i,
    input logic       [   WinW-1:0] scrub_entry_i,
    input logic                     dlv_load_i,
    input logic       [   CtxW-1:0] dlv_ctx_i,
    input logic                     dlv_done_i,
    input logic       [   CtxW-1:0] dlv_done_ctx_i,
    input logic                     dlv_done_last_i,
    input logic                     evt_load_i,
    input logic       [   CtxW-1:0] evt_ctx_i,
    input logic                     evt_is_err_i,
    input logic                     evt_is_c0_i,

    // Context state
    output logic       [  NumCtx-1:0]                   valid_o,
    output logic       [  NumCtx-1:0][   TagW-1:0]      tag_o,
    output logic       [  NumCtx-1:0][        1:0]      kind_o,
    output logic       [  ChunkW-1:0]                   alloc_chunk_o,
    output logic       [  NumCtx-1:0]                   alloc_more_o,
    output logic       [  NumCtx-1:0]                   alloc_first_o,
    output logic       [  NumCtx-1:0]                   alloc_room_o,
    output logic       [  NumCtx-1:0][   WinW-1:0]      deliver_low_o,
    output logic       [  NumCtx-1:0]                   dlv_more_o,
    output logic       [  NumCtx-1:0]                   dlv_first_o,
    output logic       [  NumCtx-1:0]                   bound_o,
    output logic       [  NumCtx-1:0][WalkerW-1:0]      walker_o,
    output logic       [  NumCtx-1:0][    Win-1:0][1:0] win_st_o,
    output logic       [  NumCtx-1:0][    Win-1:0]      win_last_o,
    output logic       [  NumCtx-1:0]                   out_busy_o,
    output logic       [  NumCtx-1:0]                   stat_zero_o,
    output logic       [  NumCtx-1:0]                   cxl_o,
    output logic       [  NumCtx-1:0]                   err_pend_o,
    output kh_status_t                                  err_status_o,
    output logic       [  NumCtx-1:0]                   c0_pend_o,
    output logic       [  NumCtx-1:0]                   done_pend_o,
    output logic       [ NumTags-1:0]                   map_valid_o,
    output logic       [ NumTags-1:0][   CtxW-1:0]      map_ctx_o,
    output logic       [    CtxW-1:0]                   free_ctx_o,
    output logic                                        free_ok_o,
    output logic                                        open_busy_o,
    output logic       [    CtxW-1:0]                   open_ctx_o,
    output logic       [  ChunkW-1:0]                   open_chunks_o,
    output logic       [ CtxCntW-1:0]                   rd_ctx_cnt_o,
    output logic       [ CtxCntW-1:0]                   other_ctx_cnt_o,
    output logic       [ CtxCntW-1:0]                   rd_ctx_next_o,
    output logic       [ CtxCntW-1:0]                   other_ctx_next_o,
    output logic       [SlotCntW-1:0]                   held_o,
    output logic       [        31:0]                   outstanding_o,
    output logic                                        busy_o
);

  localparam int unsigned ScanWidth = 4;
  localparam int unsigned AheadW = $clog2(Win + 1);
  localparam int unsigned OutW = SlotCntW;

  // Context kinds
  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindWrite = 2'd1;

  // Read window entries
  localparam logic [1:0] WinEmpty = 2'd0;
  localparam logic [1:0] WinWait = 2'd1;
  localparam logic [1:0] WinReady = 2'd2;
  localparam logic [1:0] WinOut = 2'd3;

  // Context state
  logic [NumCtx-1:0] valid_q;
  logic [NumCtx-1:0][TagW-1:0] tag_q;
  logic [NumCtx-1:0][1:0] kind_q;
  logic [NumCtx-1:0] alloc_more_q;
  logic [NumCtx-1:0] alloc_first_q;
  logic [NumCtx-1:0] alloc_in_win_q;
  logic [NumCtx-1:0][AheadW-1:0] ahead_q;
  logic [NumCtx-1:0][WinW-1:0] deliver_low_q;
  logic [NumCtx-1:0] dlv_more_q;
  logic [NumCtx-1:0] dlv_first_q;
  logic [NumCtx-1:0] bound_q;
  logic [NumCtx-1:0][WalkerW-1:0] walker_q;
  logic [NumCtx-1:0][Win-1:0][1:0] win_st_q;
  logic [NumCtx-1:0][Win-1:0] win_last_q;
  logic [NumCtx-1:0][OutW-1:0] out_cnt_q;
  logic [NumCtx-1:0] stat_zero_q;
  logic [NumCtx-1:0] stat_all_q;
  logic [NumCtx-1:0][3:0] pend_q;
  logic [NumCtx-1:0] cxl_q;
  logic [NumCtx-1:0] err_seen_q;
  logic [NumCtx-1:0] err_pend_q;
  logic [NumCtx-1:0] c0_seen_q;
  logic [NumCtx-1:0] c0_pend_q;
  logic [NumCtx-1:0] done_seen_q;
  logic [NumCtx-1:0] done_pend_q;

  // Tag to context map
  logic [NumTags-1:0] map_valid_q;
  logic [NumTags-1:0][CtxW-1:0] map_ctx_q;


  logic [CtxW-1:0] free_ctx_q;
  logic free_ctx_ok_q;
  logic [CtxCntW-1:0] rd_ctx_cnt_q;
  logic [CtxCntW-1:0] other_ctx_cnt_q;
  logic [SlotCntW-1:0] held_q;

  // Stage the job of an open
  // The context opens in the cycle after its job is taken, so that the take
  // drives only the counts and a few flops behind the job ready. The fields
  // load while a job is offered.
  logic open_valid_q;
  logic [CtxW-1:0] open_ctx_q;
  logic [TagW-1:0] open_tag_q;
  logic [1:0] open_kind_q;
  logic [ChunkW-1:0] open_chunks_q;
  logic open_single_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
    end else if (clr_i) begin
      open_valid_q <= 1'b0;
    end else begin
      open_valid_q <= job_open_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_offer_i) begin
      open_ctx_q <= free_ctx_q;
      open_tag_q <= job_tag_i;
      open_kind_q <= job_kind_i;
      open_chunks_q <= (job_kind_i == KindRead || job_kind_i == KindWrite) ? job_chunks_i : 16'd1;
      open_single_q <= job_single_i;
    end
  end

  // Pick the next free context from the registered map
  logic [CtxW-1:0] first_free;

  always_comb begin
    first_free = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (!valid_q[c]) first_free = CtxW'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ctx_q <= '0;
      free_ctx_ok_q <= 1'b0;
    end else if (clr_i) begin
      free_ctx_q <= '0;
      free_ctx_ok_q <= 1'b0;
    end else begin
      free_ctx_q <= first_free;
      free_ctx_ok_q <= !(&valid_q);
    end
  end

  // --------------------------------------------------------------------------
  // Allocation tables
  // --------------------------------------------------------------------------

  // Read the next chunk and the chunk count when an allocation is sent
  // The answer comes two cycles later at the earliest, so both are held in
  // registers by then. A context that has not allocated yet reads as chunk 0,
  // because its table entry is written only by answers.
  logic alloc_read_q;
  logic alloc_first_sel_q;
  logic [ChunkW-1:0] alloc_next_rdata;
  logic [ChunkW-1:0] alloc_chunks_rdata;
  logic [ChunkW-1:0] alloc_chunk_q;
  logic [ChunkW-1:0] alloc_chunks_q;
  logic [ChunkW:0] alloc_after;

  assign alloc_after = {1'b0, alloc_chunk_q} + 1'b1;

  kh_rf_1r1w #(
      .Width(ChunkW),
      .Depth(NumCtx)
  ) u_alloc_next_rf (
      .clk_i  (clk_i),
      .re_i   (alloc_load_i),
      .raddr_i(alloc_pick_i),
      .rdata_o(alloc_next_rdata),
      .we_i   (rsp_i),
      .waddr_i(alloc_ctx_i),
      .wdata_i(alloc_after[ChunkW-1:0])
  );

  kh_rf_1r1w #(
      .Width(ChunkW),
      .Depth(NumCtx)
  ) u_chunks_rf (
      .clk_i  (clk_i),
      .re_i   (alloc_load_i),
      .raddr_i(alloc_pick_i),
      .rdata_o(alloc_chunks_rdata),
      .we_i   (open_valid_q),
      .waddr_i(open_ctx_q),
      .wdata_i(open_chunks_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_read_q <= 1'b0;
    end else if (clr_i) begin
      alloc_read_q <= 1'b0;
    end else begin
      alloc_read_q <= alloc_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_load_i) begin
      alloc_first_sel_q <= alloc_first_q[alloc_pick_i];
    end
    if (alloc_read_q) begin
      alloc_chunk_q  <= alloc_first_sel_q ? '0 : alloc_next_rdata;
      alloc_chunks_q <= alloc_chunks_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Context updates
  // --------------------------------------------------------------------------

  logic [CtxW-1:0] scan_q;
  logic [NumCtx-1:0] done_now;
  logic [NumCtx-1:0] release_now;
  logic [NumCtx-1:0] held_any;
  logic release_valid_q;
  logic [CtxW-1:0] release_ctx_q;
  logic release_read_q;
  logic [TagW-1:0] release_tag_q;

  // Watch the cancel bits a few contexts at a time
  // A hit is taken only in a cycle in which the unit requests its clock,
  // because the scrub or done event that it starts makes the unit busy in the
  // next cycle. A hit left in a gated or idle cycle is found on a later pass.
  logic [ScanWidth-1:0][CtxW-1:0] scan_ctx;
  logic [ScanWidth-1:0] scan_hit;

  for (genvar j = 0; j < ScanWidth; j++) begin : g_scan
    assign scan_ctx[j] = scan_q + CtxW'(j);
    assign scan_hit[j] = scan_en_i && valid_q[scan_ctx[j]] && cancel_i[tag_q[scan_ctx[j]]];
  end


  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_cond
    logic [Win-1:0] held_bits;
    for (genvar e = 0; e < Win; e++) begin : g_held
      assign held_bits[e] = (win_st_q[c][e] != WinEmpty);
    end
    assign held_any[c] = |held_bits;
    // A Read without an error or a cancel reports chunk 0 before its done
    assign done_now[c] = valid_q[c] && !done_seen_q[c] &&
        ((kind_q[c] != KindRead) || c0_seen_q[c] || err_seen_q[c] || cxl_q[c]) &&
        (stat_all_q[c] ||
         (cxl_q[c] && (pend_q[c] == '0) && (out_cnt_q[c] == '0) &&
          !(alloc_out_i && (alloc_ctx_i == CtxW'(c)))));
    assign release_now[c] = valid_q[c] && done_seen_q[c] && !done_pend_q[c] && !err_pend_q[c] &&
        !c0_pend_q[c] && !held_any[c] && (pend_q[c] == '0) &&
        !(alloc_out_i && (alloc_ctx_i == CtxW'(c))) && !(evt_load_i && (evt_ctx_i == CtxW'(c))) &&
        !(release_valid_q && (release_ctx_q == CtxW'(c)));
  end

  // Pick one context to release per cycle
  // The pick is registered and the context closes in the next cycle, which
  // keeps the context counts and the room flops off the release terms. A
  // context that qualifies takes no further event, so the extra cycle is
  // safe, and at most one context opens per cycle anyway.
  logic [CtxW-1:0] release_pick;

  always_comb begin
    release_pick = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (release_now[c]) release_pick = CtxW'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else if (clr_i) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= |release_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|release_now) begin
      release_ctx_q  <= release_pick;
      release_read_q <= (kind_q[release_pick] == KindRead);
      release_tag_q  <= tag_q[release_pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      cxl_q <= '0;
      err_seen_q <= '0;
      err_pend_q <= '0;
      c0_seen_q <= '0;
      c0_pend_q <= '0;
      done_seen_q <= '0;
      done_pend_q <= '0;
      bound_q <= '0;
      pend_q <= '0;
      win_st_q <= '0;
      alloc_more_q <= '0;
      alloc_first_q <= '0;
      alloc_in_win_q <= '0;
      ahead_q <= '0;
      deliver_low_q <= '0;
      dlv_more_q <= '0;
      dlv_first_q <= '0;
      out_cnt_q <= '0;
      stat_zero_q <= '0;
      stat_all_q <= '0;
      scan_q <= '0;
    end else if (clr_i) begin
      valid_q <= '0;
      cxl_q <= '0;
      err_seen_q <= '0;
      err_pend_q <= '0;
      c0_seen_q <= '0;
      c0_pend_q <= '0;
      done_seen_q <= '0;
      done_pend_q <= '0;
      bound_q <= '0;
      pend_q <= '0;
      win_st_q <= '0;
      alloc_more_q <= '0;
      alloc_first_q <= '0;
      alloc_in_win_q <= '0;
      ahead_q <= '0;
      deliver_low_q <= '0;
      dlv_more_q <= '0;
      dlv_first_q <= '0;
      out_cnt_q <= '0;
      stat_zero_q <= '0;
      stat_all_q <= '0;
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + CtxW'(ScanWidth);
      for (int c = 0; c < NumCtx; c++) begin
        logic [3:0] pend_d;
        logic [AheadW-1:0] ahead_d;
        logic [OutW-1:0] out_d;
        pend_d  = pend_q[c];
        ahead_d = ahead_q[c];
        out_d   = out_cnt_q[c];

        // Open a context
        if (open_valid_q && (open_ctx_q == CtxW'(c))) begin
          valid_q[c] <= 1'b1;
          cxl_q[c] <= cancel_i[open_tag_q];
          err_seen_q[c] <= 1'b0;
          err_pend_q[c] <= 1'b0;
          c0_seen_q[c] <= 1'b0;
          c0_pend_q[c] <= 1'b0;
          done_seen_q[c] <= 1'b0;
          done_pend_q[c] <= 1'b0;
          bound_q[c] <= 1'b0;
          win_st_q[c] <= '0;
          alloc_more_q[c] <= (open_chunks_q != '0);
          alloc_first_q[c] <= 1'b1;
          alloc_in_win_q[c] <= 1'b1;
          deliver_low_q[c] <= '0;
          dlv_more_q[c] <= (open_chunks_q != '0);
          dlv_first_q[c] <= 1'b1;
          stat_zero_q[c] <= 1'b1;
          stat_all_q[c] <= (open_chunks_q == '0);
          pend_d  = open_single_q ? 4'd1 : 4'd0;
          ahead_d = '0;
          out_d   = '0;
        end

        // Take the cancels that the scan found
        for (int j = 0; j < ScanWidth; j++) begin
          if (scan_hit[j] && (scan_ctx[j] == CtxW'(c))) begin
            cxl_q[c] <= 1'b1;
          end
        end

        if (bind_i && (bind_ctx_i == CtxW'(c))) begin
          bound_q[c] <= 1'b1;
        end

        // Slot answer opens the next window entry
        if (rsp_i && (alloc_ctx_i == CtxW'(c))) begin
          win_st_q[c][alloc_chunk_q[WinW-1:0]] <= WinWait;
          alloc_more_q[c] <= (alloc_after < {1'b0, alloc_chunks_q});
          alloc_first_q[c] <= 1'b0;
          alloc_in_win_q[c] <= (alloc_after <= (ChunkW + 1)'(Win));
          pend_d  = pend_d + 1'b1;
          ahead_d = ahead_d + 1'b1;
        end
        if (fill_i && (fill_ctx_i == CtxW'(c))) begin
          pend_d = pend_d + 1'b1;
        end

        // Request sent or dropped
        if (sent_i && (built_ctx_i == CtxW'(c))) begin
          pend_d = pend_d - 1'b1;
          out_d  = out_d + 1'b1;
        end
        if (drop_i && (built_ctx_i == CtxW'(c))) begin
          pend_d = pend_d - 1'b1;
          if (drop_read_i) win_st_q[c][drop_entry_i] <= WinEmpty;
        end

        // Status
        if (sts_i && (sts_ctx_i == CtxW'(c))) begin
          stat_zero_q[c] <= 1'b0;
          stat_all_q[c]  <= sts_last_i;
          out_d = out_d - 1'b1;
          if (sts_free_i) win_st_q[c][sts_entry_i] <= WinEmpty;
          if (sts_err_i && !err_seen_q[c]) begin
            err_seen_q[c] <= 1'b1;
            err_pend_q[c] <= 1'b1;
          end
        end
        if (ready_i && (ready_ctx_i == CtxW'(c))) begin
          win_st_q[c][ready_entry_i] <= WinReady;
          if (ready_entry_i == '0 && alloc_in_win_q[c] && !c0_seen_q[c] && !cxl_q[c]) begin
            c0_seen_q[c] <= 1'b1;
            c0_pend_q[c] <= 1'b1;
          end
        end

        // Scrub and delivery empty their entries
        if (scrub_i && (scrub_ctx_i == CtxW'(c))) begin
          win_st_q[c][scrub_entry_i] <= WinEmpty;
        end
        if (dlv_load_i && (dlv_ctx_i == CtxW'(c))) begin
          win_st_q[c][deliver_low_q[c]] <= WinOut;
        end
        if (dlv_done_i && (dlv_done_ctx_i == CtxW'(c))) begin
          win_st_q[c][deliver_low_q[c]] <= WinEmpty;
          deliver_low_q[c] <= deliver_low_q[c] + 1'b1;
          dlv_more_q[c] <= !dlv_done_last_i;
          dlv_first_q[c] <= 1'b0;
          ahead_d = ahead_d - 1'b1;
        end

        // Done, events and release
        if (done_now[c]) begin
          done_seen_q[c] <= 1'b1;
          done_pend_q[c] <= 1'b1;
        end
        if (evt_load_i && (evt_ctx_i == CtxW'(c))) begin
          if (evt_is_err_i) err_pend_q[c] <= 1'b0;
          else if (evt_is_c0_i) c0_pend_q[c] <= 1'b0;
          else done_pend_q[c] <= 1'b0;
        end
        if (release_valid_q && (release_ctx_q == CtxW'(c))) begin
          valid_q[c] <= 1'b0;
        end

        pend_q[c] <= pend_d;
        ahead_q[c] <= ahead_d;
        out_cnt_q[c] <= out_d;
      end
    end
  end

  // Static fields of a context
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (open_valid_q && (open_ctx_q == CtxW'(c))) begin
        tag_q[c]  <= open_tag_q;
        kind_q[c] <= open_kind_q;
      end
      if (bind_i && (bind_ctx_i == CtxW'(c))) begin
        walker_q[c] <= bind_walker_i;
      end
      if (rsp_i && (alloc_ctx_i == CtxW'(c))) begin
        win_last_q[c][alloc_chunk_q[WinW-1:0]] <= (alloc_after == {1'b0, alloc_chunks_q});
      end
    end
  end

  // First error status of each context
  // It is written with the first error and read only while err_pend_q is set,
  // from the cycle after the write.
  logic [StW-1:0] err_status_rdata;

  kh_rf_1r1w #(
      .Width(StW),
      .Depth(NumCtx)
  ) u_err_rf (
      .clk_i  (clk_i),
      .re_i   (evt_load_i && evt_is_err_i),
      .raddr_i(evt_ctx_i),
      .rdata_o(err_status_rdata),
      .we_i   (sts_i && sts_err_i && !err_seen_q[sts_ctx_i]),
      .waddr_i(sts_ctx_i),
      .wdata_i(sts_status_i)
  );

  assign err_status_o = kh_status_t'(err_status_rdata);

  // Tag map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= '0;
    end else if (clr_i) begin
      map_valid_q <= '0;
    end else begin
      if (release_valid_q) map_valid_q[release_tag_q] <= 1'b0;
      if (open_valid_q) map_valid_q[open_tag_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_valid_q) map_ctx_q[open_tag_q] <= open_ctx_q;
  end

  // Context counts
  logic [CtxCntW-1:0] rd_open;
  logic [CtxCntW-1:0] other_open;
  logic [CtxCntW-1:0] rd_close;
  logic [CtxCntW-1:0] other_close;

  assign rd_close = CtxCntW'(release_valid_q && release_read_q);
  assign other_close = CtxCntW'(release_valid_q && !release_read_q);
  assign rd_open = CtxCntW'(job_open_i && job_kind_i == KindRead);
  assign other_open = CtxCntW'(job_open_i && job_kind_i != KindRead);

  assign rd_ctx_next_o = rd_ctx_cnt_q + rd_open - rd_close;
  assign other_ctx_next_o = other_ctx_cnt_q + other_open - other_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ctx_cnt_q <= '0;
      other_ctx_cnt_q <= '0;
    end else if (clr_i) begin
      rd_ctx_cnt_q <= '0;
      other_ctx_cnt_q <= '0;
    end else begin
      rd_ctx_cnt_q <= rd_ctx_cnt_q + rd_open - rd_close;
      other_ctx_cnt_q <= other_ctx_cnt_q + other_open - other_close;
    end
  end

  // Read slots held by the chunker
  logic [2:0] held_dec;

  assign held_dec = 3'(drop_read_i) + 3'((sts_i && sts_free_i)) + 3'(scrub_i) + 3'(dlv_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clr_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + SlotCntW'(rsp_i) - SlotCntW'(held_dec);
    end
  end

  // Requests without a status
  logic [31:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (clr_i) begin
      outstanding_q <= '0;
    end else if (sent_i != sts_i) begin
      outstanding_q <= sent_i ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end


  // Outputs
  assign valid_o = valid_q;
  assign tag_o = tag_q;
  assign kind_o = kind_q;
  assign alloc_chunk_o = alloc_chunk_q;
  assign alloc_more_o = alloc_more_q;
  assign alloc_first_o = alloc_first_q;
  assign deliver_low_o = deliver_low_q;
  assign dlv_more_o = dlv_more_q;
  assign dlv_first_o = dlv_first_q;
  assign bound_o = bound_q;
  assign walker_o = walker_q;
  assign win_st_o = win_st_q;
  assign win_last_o = win_last_q;
  assign cxl_o = cxl_q;
  assign err_pend_o = err_pend_q;
  assign c0_pend_o = c0_pend_q;
  assign done_pend_o = done_pend_q;
  assign map_valid_o = map_valid_q;
  assign map_ctx_o = map_ctx_q;
  assign free_ctx_o = free_ctx_q;
  assign free_ok_o = free_ctx_ok_q;
  assign stat_zero_o = stat_zero_q;
  assign open_busy_o = open_valid_q;
  assign open_ctx_o = open_ctx_q;
  assign open_chunks_o = open_chunks_q;
  assign rd_ctx_cnt_o = rd_ctx_cnt_q;
  assign other_ctx_cnt_o = other_ctx_cnt_q;
  assign held_o = held_q;
  assign outstanding_o = outstanding_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_flags
    assign alloc_room_o[c] = (32'(ahead_q[c]) < Win);
    assign out_busy_o[c]   = (out_cnt_q[c] != '0);
  end
  assign busy_o = open_valid_q || (|release_now) || release_valid_q || (|done_now) ||
      (outstanding_q != '0);

`ifndef SYNTHESIS
  // A command never holds more chunks than the lookahead
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[c] |-> 32'(ahead_q[c]) <= Win);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sts_i && (sts_ctx_i == CtxW'(c)) && !(sent_i && (built_ctx_i == CtxW'(c))) |->
      out_cnt_q[c] != '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_i && (built_ctx_i == CtxW'(c)) && !(sts_i && (sts_ctx_i == CtxW'(c))) |->
      out_cnt_q[c] != '1);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sts_i && (sts_ctx_i == CtxW'(c)) |-> !stat_all_q[c]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[c] |-> map_valid_q[tag_q[c]] && map_ctx_q[tag_q[c]] == CtxW'(c));
  end

  // A tag comes back only after its context closed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_q |-> !map_valid_q[open_tag_q] || (release_valid_q && (release_tag_q == open_tag_q)))
  else $error("media job for tag %0d while its context is open", open_tag_q);

  // An answer comes no sooner than two cycles after its allocation is sent
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_i |-> !alloc_read_q);

  // Read slots held stay under the read cap
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q) <= Cfg.rd_slot_cap);
`endif

endmodule
