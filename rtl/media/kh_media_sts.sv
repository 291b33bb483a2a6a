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
    input logic [NumTags-1:0]                         map_valid_i,
    input logic [NumTags-1:0][   CtxW-1:0]            map_ctx_i,
    input logic [ NumCtx-1:0]                         valid_i,
    input logic [ NumCtx-1:0]                         read_i,
    input logic [ NumCtx-1:0]                         single_i,
    input logic [ NumCtx-1:0]                         cxl_i,
    input logic [ NumCtx-1:0]                         out_busy_i,
    input logic [ NumCtx-1:0][    Win-1:0][     1:0] win_st_i,
    input logic [ NumCtx-1:0][    Win-1:0][SlotW-1:0] win_slot_i,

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
    output logic                    sts_ok_o,
    output kh_status_t              sts_status_o,

    // Scrub of READY slots of cancelled Reads, and of every Read in a drain
    output logic             scrub_want_o,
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

  // Match the head to its context and window entry
  assign sts_tag = sts_head.tag[TagW-1:0];
  assign sts_ctx = map_ctx_i[sts_tag];
  assign sts_read = read_i[sts_ctx];
  assign sts_entry = sts_head.chunk[WinW-1:0];
  assign sts_hit = (sts_head.tag[15:TagW] == '0) && map_valid_i[sts_tag] &&
      out_busy_i[sts_ctx] &&
      (!sts_read || ((win_st_i[sts_ctx][sts_entry] == WinWait) &&
                     (win_slot_i[sts_ctx][sts_entry] == sts_head.slot[SlotW-1:0])));
  assign sts_ok = (sts_head.code == MediaOk);
  assign sts_need_op = sts_hit && !single_i[sts_ctx];
  assign sts_set_ready = sts_read && sts_ok && !cxl_i[sts_ctx];
  assign sts_pop = sts_head_valid && (!sts_need_op || sts_gnt_i);

  assign sts_valid_o = sts_head_valid;
  assign sts_want_o = sts_head_valid && sts_need_op;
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

  assign scrub_want_o  = |scrub_cand;
  assign scrub_slot_o  = win_slot_i[scrub_ctx][scrub_entry];
  assign scrub_ctx_o   = scrub_ctx;
  assign scrub_entry_o = scrub_entry;

`ifndef SYNTHESIS
  // The status FIFO holds a beat until it is matched or dropped
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    sts_head_valid && !sts_pop |=> sts_head_valid && $stable(
      sts_head
  ));

  // A scrub names a READY entry of a live context
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_want_o |-> valid_i[scrub_ctx] && (win_st_i[scrub_ctx][scrub_entry] == WinReady));
`endif

endmodule
