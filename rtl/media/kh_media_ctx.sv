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
    input logic                     alloc_out_i,
    input logic       [   CtxW-1:0] alloc_ctx_i,
    input logic                     rsp_i,
    input logic       [  SlotW-1:0] rsp_slot_i,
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
    input logic                     evt_load_i,
    input logic       [   CtxW-1:0] evt_ctx_i,
    input logic                     evt_is_err_i,
    input logic                     evt_is_c0_i,

    // Context state
    output logic [  NumCtx-1:0]                         valid_o,
    output logic [  NumCtx-1:0][   TagW-1:0]            tag_o,
    output logic [  NumCtx-1:0][        1:0]            kind_o,
    output logic [  NumCtx-1:0][ ChunkW-1:0]            chunks_o,
    output logic [  NumCtx-1:0][ ChunkW-1:0]            alloc_next_o,
    output logic [  NumCtx-1:0][ ChunkW-1:0]            deliver_next_o,
    output logic [  NumCtx-1:0]                         bound_o,
    output logic [  NumCtx-1:0][WalkerW-1:0]            walker_o,
    output logic [  NumCtx-1:0][    Win-1:0][      1:0] win_st_o,
    output logic [  NumCtx-1:0][    Win-1:0][SlotW-1:0] win_slot_o,
    output logic [  NumCtx-1:0][ ChunkW-1:0]            issued_o,
    output logic [  NumCtx-1:0][ ChunkW-1:0]            stat_o,
    output logic [  NumCtx-1:0]                         cxl_o,
    output logic [  NumCtx-1:0]                         err_pend_o,
    output logic [  NumCtx-1:0][    StW-1:0]            err_st_o,
    output logic [  NumCtx-1:0]                         c0_pend_o,
    output logic [  NumCtx-1:0]                         done_pend_o,
    output logic [ NumTags-1:0]                         map_valid_o,
    output logic [ NumTags-1:0][   CtxW-1:0]            map_ctx_o,
    output logic [    CtxW-1:0]                         free_ctx_o,
    output logic                                        free_ok_o,
    output logic                                        open_busy_o,
    output logic [ CtxCntW-1:0]                         rd_ctx_cnt_o,
    output logic [ CtxCntW-1:0]                         other_ctx_cnt_o,
    output logic [ CtxCntW-1:0]                         rd_ctx_next_o,
    output logic [ CtxCntW-1:0]                         other_ctx_next_o,
    output logic [SlotCntW-1:0]                         held_o,
    output logic [        31:0]                         outstanding_o,
    output logic                                        busy_o
);

  localparam int unsigned ScanWidth = 4;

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
  logic [NumCtx-1:0][ChunkW-1:0] chunks_q;
  logic [NumCtx-1:0][ChunkW-1:0] alloc_next_q;
  logic [NumCtx-1:0][ChunkW-1:0] deliver_next_q;
  logic [NumCtx-1:0] bound_q;
  logic [NumCtx-1:0][WalkerW-1:0] walker_q;
  logic [NumCtx-1:0][Win-1:0][1:0] win_st_q;
  logic [NumCtx-1:0][Win-1:0][SlotW-1:0] win_slot_q;
  logic [NumCtx-1:0][ChunkW-1:0] issued_q;
  logic [NumCtx-1:0][ChunkW-1:0] stat_q;
  logic [NumCtx-1:0][3:0] pend_q;
  logic [NumCtx-1:0] cxl_q;
  logic [NumCtx-1:0] err_seen_q;
  logic [NumCtx-1:0] err_pend_q;
  logic [NumCtx-1:0][$bits(kh_status_t)-1:0] err_st_q;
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
    logic [ChunkW-1:0] target;
    logic [Win-1:0] held_bits;
    for (genvar e = 0; e < Win; e++) begin : g_held
      assign held_bits[e] = (win_st_q[c][e] != WinEmpty);
    end
    assign held_any[c] = |held_bits;
    assign target = ((kind_q[c] == KindRead) || (kind_q[c] == KindWrite)) ? chunks_q[c] : 16'd1;
    // A Read without an error or a cancel reports chunk 0 before its done
    assign done_now[c] = valid_q[c] && !done_seen_q[c] &&
        ((kind_q[c] != KindRead) || c0_seen_q[c] || err_seen_q[c] || cxl_q[c]) &&
        ((stat_q[c] == target) ||
         (cxl_q[c] && (pend_q[c] == '0) && (issued_q[c] == stat_q[c]) &&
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
      issued_q <= '0;
      stat_q <= '0;
      alloc_next_q <= '0;
      deliver_next_q <= '0;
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
      issued_q <= '0;
      stat_q <= '0;
      alloc_next_q <= '0;
      deliver_next_q <= '0;
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + CtxW'(ScanWidth);
      for (int c = 0; c < NumCtx; c++) begin
        logic [3:0] pend_d;
        pend_d = pend_q[c];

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
          issued_q[c] <= '0;
          stat_q[c] <= '0;
          alloc_next_q[c] <= '0;
          deliver_next_q[c] <= '0;
          pend_d = open_single_q ? 4'd1 : 4'd0;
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
          win_st_q[c][alloc_next_q[alloc_ctx_i][WinW-1:0]] <= WinWait;
          alloc_next_q[c] <= alloc_next_q[c] + 1'b1;
          pend_d = pend_d + 1'b1;
        end
        if (fill_i && (fill_ctx_i == CtxW'(c))) begin
          pend_d = pend_d + 1'b1;
        end

        // Request sent or dropped
        if (sent_i && (built_ctx_i == CtxW'(c))) begin
          issued_q[c] <= issued_q[c] + 1'b1;
          pend_d = pend_d - 1'b1;
        end
        if (drop_i && (built_ctx_i == CtxW'(c))) begin
          pend_d = pend_d - 1'b1;
          if (drop_read_i) win_st_q[c][drop_entry_i] <= WinEmpty;
        end

        // Status
        if (sts_i && (sts_ctx_i == CtxW'(c))) begin
          stat_q[c] <= stat_q[c] + 1'b1;
          if (sts_free_i) win_st_q[c][sts_entry_i] <= WinEmpty;
          if (sts_err_i && !err_seen_q[c]) begin
            err_seen_q[c] <= 1'b1;
            err_pend_q[c] <= 1'b1;
          end
        end
        if (ready_i && (ready_ctx_i == CtxW'(c))) begin
          win_st_q[c][ready_entry_i] <= WinReady;
          if (ready_entry_i == '0 && alloc_next_q[c] <= ChunkW'(Win) && !c0_seen_q[c] &&
              !cxl_q[c]) begin
            c0_seen_q[c] <= 1'b1;
            c0_pend_q[c] <= 1'b1;
          end
        end

        // Scrub and delivery empty their entries
        if (scrub_i && (scrub_ctx_i == CtxW'(c))) begin
          win_st_q[c][scrub_entry_i] <= WinEmpty;
        end
        if (dlv_load_i && (dlv_ctx_i == CtxW'(c))) begin
          win_st_q[c][deliver_next_q[c][WinW-1:0]] <= WinOut;
        end
        if (dlv_done_i && (dlv_done_ctx_i == CtxW'(c))) begin
          win_st_q[c][deliver_next_q[c][WinW-1:0]] <= WinEmpty;
          deliver_next_q[c] <= deliver_next_q[c] + 1'b1;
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
      end
    end
  end

  // Static fields of a context
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (open_valid_q && (open_ctx_q == CtxW'(c))) begin
        tag_q[c] <= open_tag_q;
        kind_q[c] <= open_kind_q;
        chunks_q[c] <= open_chunks_q;
      end
      if (bind_i && (bind_ctx_i == CtxW'(c))) begin
        walker_q[c] <= bind_walker_i;
      end
      if (rsp_i && (alloc_ctx_i == CtxW'(c))) begin
        win_slot_q[c][alloc_next_q[alloc_ctx_i][WinW-1:0]] <= rsp_slot_i;
      end

      // Keep the status out of the reset block, so that neither the reset
      // nor the clear reaches the enable of these flops. It is read only
      // while err_pend_q is set.
      if (sts_i && (sts_ctx_i == CtxW'(c)) && sts_err_i && !err_seen_q[c]) begin
        err_st_q[c] <= sts_status_i;
      end
    end
  end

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
  assign chunks_o = chunks_q;
  assign alloc_next_o = alloc_next_q;
  assign deliver_next_o = deliver_next_q;
  assign bound_o = bound_q;
  assign walker_o = walker_q;
  assign win_st_o = win_st_q;
  assign win_slot_o = win_slot_q;
  assign issued_o = issued_q;
  assign stat_o = stat_q;
  assign cxl_o = cxl_q;
  assign err_pend_o = err_pend_q;
  assign err_st_o = err_st_q;
  assign c0_pend_o = c0_pend_q;
  assign done_pend_o = done_pend_q;
  assign map_valid_o = map_valid_q;
  assign map_ctx_o = map_ctx_q;
  assign free_ctx_o = free_ctx_q;
  assign free_ok_o = free_ctx_ok_q;
  assign open_busy_o = open_valid_q;
  assign rd_ctx_cnt_o = rd_ctx_cnt_q;
  assign other_ctx_cnt_o = other_ctx_cnt_q;
  assign held_o = held_q;
  assign outstanding_o = outstanding_q;
  assign busy_o = open_valid_q || (|release_now) || release_valid_q || (|done_now) ||
      (outstanding_q != '0);

`ifndef SYNTHESIS
  // A command never holds more chunks than the lookahead
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[c] |-> 32'(alloc_next_q[c] - deliver_next_q[c]) <= Win);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[c] |-> issued_q[c] >= stat_q[c]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[c] |-> map_valid_q[tag_q[c]] && map_ctx_q[tag_q[c]] == CtxW'(c));
  end

  // A tag comes back only after its context closed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_q |-> !map_valid_q[open_tag_q] || (release_valid_q && (release_tag_q == open_tag_q)))
  else $error("media job for tag %0d while its context is open", open_tag_q);

  // Read slots held stay under the read cap
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q) <= Cfg.rd_slot_cap);
`endif

endmodule
