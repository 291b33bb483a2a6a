// Media status intake and READY scrub

module kh_media_sts
  import kh_pkg::*;
#(
    parameter int unsigned NumCtx = 32,
    parameter int unsigned Win = 8,
    parameter int unsigned NumTags = 512,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned WinW = $clog2(Win)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,
    input logic drain_i,

    // Status stream
    input  logic [MediaW-1:0] msts_tdata_i,
    input  logic              msts_tvalid_i,
    output logic              msts_tready_o,

    // Context state
    input logic [NumTags-1:0]                map_valid_i,
    input logic [NumTags-1:0][CtxW-1:0]      map_ctx_i,
    input logic [ NumCtx-1:0]                valid_i,
    input logic [ NumCtx-1:0]                read_i,
    input logic [ NumCtx-1:0]                single_i,
    input logic [ NumCtx-1:0]                cxl_i,
    input logic [ NumCtx-1:0]                out_busy_i,
    input logic [ NumCtx-1:0]                stat_zero_i,
    input logic [ NumCtx-1:0][ Win-1:0][1:0] win_st_i,

    // Writes of the window slots and the chunk counts
    input logic                 slot_we_i,
    input logic [CtxW+WinW-1:0] slot_waddr_i,
    input logic [    SlotW-1:0] slot_wdata_i,
    input logic                 open_we_i,
    input logic [     CtxW-1:0] open_ctx_i,
    input logic [   ChunkW-1:0] open_chunks_i,

    // Status head and its slot operation
    output logic                    sts_valid_o,
    output logic                    sts_want_o,
    output kh_slot_op_e             sts_op_o,
    output logic        [SlotW-1:0] sts_slot_o,
    output logic        [ TagW-1:0] sts_tag_o,
    output logic        [ CtxW-1:0] sts_ctx_o,
    output logic        [ WinW-1:0] sts_entry_o,
    input  logic                    sts_gnt_i,
    output logic                    sts_take_o,
    output logic                    sts_stray_o,
    output logic                    sts_read_o,
    output logic                    sts_set_ready_o,
    output logic                    sts_last_o,
    output logic                    sts_ok_o,
    output kh_status_t              sts_status_o,

    // Scrub of READY slots of cancelled Reads, and of every Read in a drain
    output logic             scrub_busy_o,
    output logic             scrub_want_o,
    input  logic             scrub_gnt_i,
    output logic [SlotW-1:0] scrub_slot_o,
    output logic [ CtxW-1:0] scrub_ctx_o,
    output logic [ WinW-1:0] scrub_entry_o
);

  localparam logic [1:0] WinWait = 2'd1;
  localparam logic [1:0] WinReady = 2'd2;

  // Map a back-end status to NVMe status
  function automatic kh_status_t map_status(kh_media_code_e code);
    kh_status_t st;
    st = '0;
    unique case (code)
      MediaOk: st = StatusOk;
      MediaWriteFault: begin
        st.sct = SctMedia;
        st.sc  = ScWriteFault;
      end
      MediaUnrecoveredRead: begin
        st.sct = SctMedia;
        st.sc  = ScUnrecoveredRead;
      end
      MediaDeallocated: begin
        st.sct = SctMedia;
        st.sc  = ScDeallocated;
      end
      MediaAccessDenied: begin
        st.sct = SctMedia;
        st.sc  = ScAccessDenied;
      end
      default: begin
        st.sct = SctGeneric;
        st.sc  = ScInternalError;
      end
    endcase
    return st;
  endfunction

  // Status FIFO
  kh_media_sts_t sts_head;
  logic sts_head_valid;
  logic sts_pop;
  logic [TagW-1:0] sts_tag;
  logic [CtxW-1:0] sts_ctx;
  logic sts_hit;
  logic sts_read;
  logic [WinW-1:0] sts_entry;
  logic sts_ok;
  logic sts_need_op;
  logic sts_set_ready;

  kh_fifo #(
      .T    (kh_media_sts_t),
      .Depth(4)
  ) u_sts_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (msts_tvalid_i),
      .in_ready_o (msts_tready_o),
      .in_data_i  (kh_media_sts_t'(msts_tdata_i)),
      .out_valid_o(sts_head_valid),
      .out_ready_i(sts_pop),
      .out_data_o (sts_head),
      .count_o    ()
  );

  // Only the window index of the chunk number is needed to find the entry
  logic unused_sts_fields;
  assign unused_sts_fields = ^{sts_head.rsvd, sts_head.chunk[ChunkW-1:WinW],
                               sts_head.slot[7:SlotW]};

  // Look up the head's tables
  // The status count, the chunk count and the window slot of the head are
  // read once it reaches the head and held in registers, so the head is
  // matched from its third cycle on. A write to one of them from the cycle of
  // the read on, seen a cycle late from registers, or a new context for its
  // tag, starts the look-up again. A write in the cycle of the match changes
  // nothing, because it finds the entry empty and the context open.
  logic look;
  logic look_q;
  logic look_fresh_q;
  logic look_ready;
  logic look_stale;
  logic slot_we_q;
  logic [CtxW+WinW-1:0] slot_waddr_q;
  logic open_we_q;
  logic [CtxW-1:0] open_ctx_q;
  logic [CtxW-1:0] look_ctx;
  logic [CtxW-1:0] look_ctx_q;
  logic [ChunkW-1:0] stat_rdata;
  logic [ChunkW-1:0] total_rdata;
  logic [SlotW-1:0] slot_rdata;
  logic [ChunkW-1:0] stat_q;
  logic [ChunkW-1:0] total_q;
  logic [SlotW-1:0] slot_q;
  logic [ChunkW-1:0] stat_now;
  logic [ChunkW:0] stat_after;

  assign sts_tag = sts_head.tag[TagW-1:0];
  assign sts_entry = sts_head.chunk[WinW-1:0];
  assign look_ctx = map_ctx_i[sts_tag];
  assign look = sts_head_valid && !look_q && !clr_i;
  assign look_stale = (open_we_q && (open_ctx_q == look_ctx_q)) ||
      (slot_we_q && (slot_waddr_q == {look_ctx_q, sts_entry})) || (look_ctx != look_ctx_q);
  assign look_ready = look_q && !look_fresh_q && !look_stale;

  kh_rf_1r1w #(
      .Width(ChunkW),
      .Depth(NumCtx)
  ) u_stat_rf (
      .clk_i  (clk_i),
      .re_i   (look),
      .raddr_i(look_ctx),
      .rdata_o(stat_rdata),
      .we_i   (sts_take_o),
      .waddr_i(sts_ctx),
      .wdata_i(stat_after[ChunkW-1:0])
  );

  kh_rf_1r1w #(
      .Width(ChunkW),
      .Depth(NumCtx)
  ) u_chunks_rf (
      .clk_i  (clk_i),
      .re_i   (look),
      .raddr_i(look_ctx),
      .rdata_o(total_rdata),
      .we_i   (open_we_i),
      .waddr_i(open_ctx_i),
      .wdata_i(open_chunks_i)
  );

  kh_rf_1r1w #(
      .Width(SlotW),
      .Depth(NumCtx * Win)
  ) u_slot_rf (
      .clk_i  (clk_i),
      .re_i   (look),
      .raddr_i({look_ctx, sts_entry}),
      .rdata_o(slot_rdata),
      .we_i   (slot_we_i),
      .waddr_i(slot_waddr_i),
      .wdata_i(slot_wdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= 1'b0;
      look_fresh_q <= 1'b0;
      slot_we_q <= 1'b0;
      open_we_q <= 1'b0;
    end else if (clr_i) begin
      look_q <= 1'b0;
      look_fresh_q <= 1'b0;
      slot_we_q <= 1'b0;
      open_we_q <= 1'b0;
    end else begin
      look_fresh_q <= look;
      slot_we_q <= slot_we_i;
      open_we_q <= open_we_i;
      if (look) begin
        look_q <= 1'b1;
      end else if (sts_pop || look_stale) begin
        look_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (look) begin
      look_ctx_q <= look_ctx;
    end
    if (slot_we_i) begin
      slot_waddr_q <= slot_waddr_i;
    end
    if (open_we_i) begin
      open_ctx_q <= open_ctx_i;
    end
    if (look_fresh_q) begin
      stat_q  <= stat_rdata;
      total_q <= total_rdata;
      slot_q  <= slot_rdata;
    end
  end

  // Match the head to its context and window entry
  assign sts_ctx = look_ctx_q;
  assign sts_read = read_i[sts_ctx];
  assign sts_hit = (sts_head.tag[15:TagW] == '0) && map_valid_i[sts_tag] &&
      out_busy_i[sts_ctx] &&
      (!sts_read || ((win_st_i[sts_ctx][sts_entry] == WinWait) &&
                     (slot_q == sts_head.slot[SlotW-1:0])));
  assign sts_ok = (sts_head.code == MediaOk);
  assign sts_need_op = sts_hit && !single_i[sts_ctx];
  assign sts_set_ready = sts_read && sts_ok && !cxl_i[sts_ctx];
  assign sts_pop = sts_head_valid && look_ready && (!sts_need_op || sts_gnt_i);

  // Count the status and tell whether it is the command's last
  assign stat_now = stat_zero_i[sts_ctx] ? '0 : stat_q;
  assign stat_after = {1'b0, stat_now} + 1'b1;
  assign sts_last_o = (stat_after == {1'b0, total_q});

  assign sts_valid_o = sts_head_valid;
  assign sts_want_o = sts_head_valid && look_ready && sts_need_op;
  assign sts_op_o = sts_set_ready ? SlotSetReady : SlotFree;
  assign sts_slot_o = sts_head.slot[SlotW-1:0];
  assign sts_tag_o = sts_tag;
  assign sts_ctx_o = sts_ctx;
  assign sts_entry_o = sts_entry;
  assign sts_take_o = sts_pop && sts_hit;
  assign sts_stray_o = sts_pop && !sts_hit;
  assign sts_read_o = sts_read;
  assign sts_set_ready_o = sts_set_ready;
  assign sts_ok_o = sts_ok;
  assign sts_status_o = map_status(sts_head.code);

  // In a drain the READY slots of every Read go back to the buffer, because no
  // walker takes them and an allocation may be waiting at the read cap for one.
  // Delivery loads nothing in a drain, so the scrub never meets a slot that is
  // being handed to a walker.
  logic [NumCtx-1:0] scrub_cand;
  logic [CtxW-1:0] scrub_ctx;
  logic [WinW-1:0] scrub_entry;
  logic scrub_pick;
  logic scrub_valid_q;
  logic scrub_fresh_q;
  logic [CtxW-1:0] scrub_ctx_q;
  logic [WinW-1:0] scrub_entry_q;
  logic [SlotW-1:0] scrub_rdata;
  logic [SlotW-1:0] scrub_slot;
  logic [SlotW-1:0] scrub_slot_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_scrub_cand
    logic [Win-1:0] ready_bits;
    for (genvar e = 0; e < Win; e++) begin : g_bits
      assign ready_bits[e] = (win_st_i[c][e] == WinReady);
    end
    assign scrub_cand[c] = valid_i[c] && (cxl_i[c] || drain_i) && (|ready_bits);
  end

  always_comb begin
    scrub_ctx   = '0;
    scrub_entry = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (scrub_cand[c]) scrub_ctx = CtxW'(c);
    end
    for (int e = Win - 1; e >= 0; e--) begin
      if (win_st_i[scrub_ctx][e] == WinReady) scrub_entry = WinW'(e);
    end
  end

  // Hold one scrub while its slot is read
  // The entry stays READY until the free is granted, and nothing else takes
  // a READY entry of a cancelled Read or of any Read in a drain.
  assign scrub_pick = (|scrub_cand) && !scrub_valid_q && !clr_i;
  assign scrub_slot = scrub_fresh_q ? scrub_rdata : scrub_slot_q;

  kh_rf_1r1w #(
      .Width(SlotW),
      .Depth(NumCtx * Win)
  ) u_scrub_rf (
      .clk_i  (clk_i),
      .re_i   (scrub_pick),
      .raddr_i({scrub_ctx, scrub_entry}),
      .rdata_o(scrub_rdata),
      .we_i   (slot_we_i),
      .waddr_i(slot_waddr_i),
      .wdata_i(slot_wdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_valid_q <= 1'b0;
      scrub_fresh_q <= 1'b0;
    end else if (clr_i) begin
      scrub_valid_q <= 1'b0;
      scrub_fresh_q <= 1'b0;
    end else begin
      scrub_fresh_q <= scrub_pick;
      if (scrub_pick) begin
        scrub_valid_q <= 1'b1;
      end else if (scrub_gnt_i) begin
        scrub_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_pick) begin
      scrub_ctx_q   <= scrub_ctx;
      scrub_entry_q <= scrub_entry;
    end
    if (scrub_fresh_q) begin
      scrub_slot_q <= scrub_slot;
    end
  end

  assign scrub_busy_o  = (|scrub_cand) || scrub_valid_q;
  assign scrub_want_o  = scrub_valid_q;
  assign scrub_slot_o  = scrub_slot;
  assign scrub_ctx_o   = scrub_ctx_q;
  assign scrub_entry_o = scrub_entry_q;

`ifndef SYNTHESIS
  // The status FIFO holds a beat until it is matched or dropped
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    sts_head_valid && !sts_pop |=> sts_head_valid && $stable(
      sts_head
  ));

  // A scrub names a READY entry of a live context
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_want_o |-> valid_i[scrub_ctx_q] && (win_st_i[scrub_ctx_q][scrub_entry_q] == WinReady));

  // A status is matched only with its tables read
  assert property (@(posedge clk_i) disable iff (!rst_ni) sts_pop |-> look_q && !look_fresh_q);
`endif

endmodule
