// Buffer host write port

module kh_buf_wport
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type fill_t = kh_pkg::kh_slot_fill_t,
    parameter int unsigned SideW = 16,
    localparam int unsigned BeatIdxW = $clog2(kh_pkg::BeatsPerSlot)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    input logic [Cfg.num_tags-1:0] cancel_i,

    // Stream from kh_pi
    input  beat_t beat_i,
    input  logic  beat_valid_i,
    output logic  beat_ready_o,

    // Filled slots to kh_media
    output fill_t fill_o,
    output logic  fill_valid_o,
    input  logic  fill_ready_i,

    // Crossbar write port
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output logic                req_null_o,
    output logic                req_meta_o,
    output logic [   SlotW-1:0] req_slot_o,
    output logic [BeatIdxW-1:0] req_beat_o,
    output logic [   BeatW-1:0] req_data_o,
    output logic                req_evt_o,
    output logic [   SideW-1:0] req_side_o,
    input  logic                gnt_evt_i,

    // Allocator client
    output logic             op_valid_o,
    input  logic             op_ready_i,
    output logic [      3:0] op_code_o,
    output logic [SlotW-1:0] op_slot_o,
    output logic [ TagW-1:0] op_tag_o,
    input  logic             rsp_valid_i,
    input  logic             rsp_ok_i,

    // Write slot held by the allocator
    input  logic             resv_valid_i,
    input  logic [SlotW-1:0] resv_slot_i,
    output logic             claim_o,
    output logic [ TagW-1:0] claim_tag_o,

    // Check failures and activity
    output logic            err_valid_o,
    input  logic            err_ready_i,
    output logic [TagW-1:0] err_tag_o,
    output logic            payload_o,
    output logic            fw_open_o,
    output logic            end_pop_o,
    output logic            end_fill_o,
    output logic            busy_o
);

  localparam logic [3:0] OpHandoff = 4'd3;
  localparam logic [3:0] OpFree = 4'd6;
  localparam logic [3:0] OpCheckFw = 4'd7;
  localparam int unsigned EndDepth = 2;
  localparam int unsigned MetaBeatsPerSlot = MetaBytesPerSlot / BeatBytes;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [ChunkW-1:0] chunk;
    logic [SlotW-1:0]  slot;
    logic              last_chunk;
    logic              fw_slot;
    logic              discard;
    logic              err;
  } end_t;

  kh_chunk_hdr_t hdr_in;
  assign hdr_in = kh_chunk_hdr_t'(beat_i.data[$bits(kh_chunk_hdr_t)-1:0]);

  // Only the routing fields of the header matter here
  logic unused_hdr;
  assign unused_hdr = ^{hdr_in.walker, hdr_in.to_host, hdr_in.data_bytes, hdr_in.host_bytes,
                        hdr_in.fmt, hdr_in.pract, hdr_in.prchk, hdr_in.ref_tag, hdr_in.app_tag,
                        hdr_in.app_mask, hdr_in.drop};

  // --------------------------------------------------------------------------
  // Chunk start
  // --------------------------------------------------------------------------

  logic in_chunk_q;
  logic check_q;
  logic [TagW-1:0] tag_q;
  logic [ChunkW-1:0] chunk_q;
  logic last_chunk_q;
  logic fw_slot_q;
  logic discard_q;
  logic [SlotW-1:0] slot_q;
  logic [7:0] data_idx_q;
  logic [1:0] meta_idx_q;
  logic err_valid_q;
  logic [TagW-1:0] err_tag_q;
  logic hdr_ready;
  logic hdr_take;
  logic check_op;
  logic check_done;
  logic check_fail;
  logic end_op;
  logic op_wait_q;
  logic wait_check_q;
  logic wait_handoff_q;

  // Take a header only with a write slot in hand, so the ready waits for no
  // allocator operation. A firmware chunk also needs one, and then checks its
  // named slot before its first body beat.
  assign hdr_ready = !in_chunk_q && !check_q && !err_valid_q && resv_valid_i && !clr_i;
  assign hdr_take = beat_valid_i && hdr_ready;
  assign claim_o = hdr_take && !hdr_in.fw_slot;
  assign claim_tag_o = hdr_in.tag;

  // Check a firmware slot when no chunk end needs the allocator, and open the
  // chunk only with the answer
  assign check_op = check_q && !end_op && !op_wait_q;
  assign check_done = rsp_valid_i && wait_check_q;
  assign check_fail = check_done && !rsp_ok_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else if (clr_i) begin
      check_q <= 1'b0;
    end else if (hdr_take && hdr_in.fw_slot) begin
      check_q <= 1'b1;
    end else if (check_done) begin
      check_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (clr_i) begin
      err_valid_q <= 1'b0;
    end else if (check_fail) begin
      err_valid_q <= 1'b1;
    end else if (err_ready_i) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_fail) begin
      err_tag_q <= tag_q;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_tag_o   = err_tag_q;

  // --------------------------------------------------------------------------
  // Beats into the crossbar
  // --------------------------------------------------------------------------

  logic is_body;
  logic is_last;
  logic end_ready;
  logic body_ok;
  logic body_take;
  logic in_range;
  logic is_meta;

  // Ask for room at the chunk end for every body beat, so that the ready
  // does not depend on the offered beat
  assign is_body   = beat_valid_i && in_chunk_q;
  assign is_last   = is_body && beat_i.last;
  assign is_meta   = (beat_i.kind == BeatMeta);
  assign body_ok   = in_chunk_q && req_ready_i && end_ready;
  assign body_take = is_body && body_ok;

  if (Cfg.pi_en) begin : g_meta
    assign in_range = is_meta ? (32'(meta_idx_q) < MetaBeatsPerSlot) : !data_idx_q[7];
  end else begin : g_no_meta
    assign in_range = !is_meta && !data_idx_q[7];
  end

  assign req_valid_o = is_body && end_ready;
  // A beat without bytes (the end of a chunk cut short) writes no bank
  assign req_null_o = discard_q || !in_range || (beat_i.kind == BeatHdr) || (beat_i.bytes == '0);
  assign req_meta_o = is_meta;
  assign req_slot_o = slot_q;
  assign req_beat_o = is_meta ? BeatIdxW'(meta_idx_q[0]) : data_idx_q[BeatIdxW-1:0];
  assign req_data_o = beat_i.data;
  assign req_evt_o = beat_i.last;
  assign req_side_o = '0;

  assign beat_ready_o = body_ok || hdr_ready;
  assign payload_o = body_take && (beat_i.kind == BeatData);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_chunk_q <= 1'b0;
      data_idx_q <= '0;
      meta_idx_q <= '0;
    end else if (clr_i) begin
      in_chunk_q <= 1'b0;
      data_idx_q <= '0;
      meta_idx_q <= '0;
    end else if (claim_o || check_done) begin
      in_chunk_q <= 1'b1;
      data_idx_q <= '0;
      meta_idx_q <= '0;
    end else if (body_take) begin
      in_chunk_q <= !beat_i.last;
      if (beat_i.kind == BeatData && !data_idx_q[7]) begin
        data_idx_q <= data_idx_q + 1'b1;
      end
      if (is_meta && !meta_idx_q[1]) begin
        meta_idx_q <= meta_idx_q + 1'b1;
      end
    end
  end

  // Latch the chunk header
  always_ff @(posedge clk_i) begin
    if (hdr_take) begin
      tag_q        <= hdr_in.tag;
      chunk_q      <= hdr_in.chunk;
      last_chunk_q <= hdr_in.last_chunk;
      fw_slot_q    <= hdr_in.fw_slot;
      discard_q    <= 1'b0;
      slot_q       <= hdr_in.fw_slot ? hdr_in.slot : resv_slot_i;
    end else if (check_fail) begin
      discard_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Chunk end
  // --------------------------------------------------------------------------

  end_t end_in;
  end_t end_head;
  logic end_valid;
  logic end_pop;
  logic end_push;
  logic [1:0] granted_q;
  logic end_granted;
  logic fill_in_ready;
  logic fill_push;

  assign end_in = '{
          tag: tag_q,
          chunk: chunk_q,
          slot: slot_q,
          last_chunk: last_chunk_q,
          fw_slot: fw_slot_q,
          discard: discard_q,
          err: beat_i.err
      };
  assign end_push = is_last && body_ok;

  kh_fifo #(
      .T    (end_t),
      .Depth(EndDepth)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (end_push),
      .in_ready_o (end_ready),
      .in_data_i  (end_in),
      .out_valid_o(end_valid),
      .out_ready_i(end_pop),
      .out_data_o (end_head),
      .count_o    ()
  );

  // Count final beats granted at their bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else if (clr_i) begin
      granted_q <= '0;
    end else if (gnt_evt_i != end_pop) begin
      granted_q <= gnt_evt_i ? granted_q + 1'b1 : granted_q - 1'b1;
    end
  end

  // Look up the cancel bit of the head a cycle ahead
  // The 512-way select is registered, so a new head waits one cycle before
  // it can end. A cancel that arrives in that cycle is seen as one that came
  // just after the end, which kh_media already handles.
  logic end_fresh_q;
  logic end_cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_fresh_q <= 1'b0;
    end else if (clr_i) begin
      end_fresh_q <= 1'b0;
    end else begin
      end_fresh_q <= end_valid && !end_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_valid) begin
      end_cancel_q <= cancel_i[end_head.tag];
    end
  end

  assign end_granted = end_valid && end_fresh_q && (granted_q != '0);

  // Hand the slot on, or free it after an error or a cancel. The fill goes to
  // kh_media with the answer, once the slot is MEDIA.
  logic  end_free;
  logic  end_cancel;
  fill_t fill_q;

  assign end_cancel = end_cancel_q;
  assign end_free = end_head.err || end_head.discard || end_cancel;
  assign end_op = end_granted && !end_head.fw_slot && !op_wait_q && (end_free || fill_in_ready);
  assign fill_push = rsp_valid_i && wait_handoff_q;
  assign end_pop = end_granted && (end_head.fw_slot || (end_op && op_ready_i));

  // Report each chunk end that leaves, and whether it hands its slot on
  assign end_pop_o = end_pop;
  assign end_fill_o = end_pop && !end_head.fw_slot && !end_free;

  always_ff @(posedge clk_i) begin
    if (end_op && op_ready_i) begin
      fill_q <= '{
          tag: end_head.tag,
          chunk: end_head.chunk,
          slot: end_head.slot,
          last_chunk: end_head.last_chunk
      };
    end
  end

  // Track the one operation in the execute stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_wait_q <= 1'b0;
      wait_check_q <= 1'b0;
      wait_handoff_q <= 1'b0;
    end else if (clr_i) begin
      op_wait_q <= 1'b0;
      wait_check_q <= 1'b0;
      wait_handoff_q <= 1'b0;
    end else if (op_valid_o && op_ready_i) begin
      op_wait_q <= 1'b1;
      wait_check_q <= !end_op;
      wait_handoff_q <= end_op && !end_free;
    end else if (rsp_valid_i) begin
      op_wait_q <= 1'b0;
      wait_check_q <= 1'b0;
      wait_handoff_q <= 1'b0;
    end
  end

  kh_fifo #(
      .T    (fill_t),
      .Depth(2)
  ) u_fill_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clr_i(clr_i),
      .in_valid_i(fill_push),
      .in_ready_o(fill_in_ready),
      .in_data_i(fill_q),
      .out_valid_o(fill_valid_o),
      .out_ready_i(fill_ready_i),
      .out_data_o(fill_o),
      .count_o()
  );

  // --------------------------------------------------------------------------
  // Firmware chunks in flight
  // --------------------------------------------------------------------------

  // Count firmware chunks from the header to the grant of their final beat.
  // The offered header counts as well, because the beats behind it may already
  // have left kh_dmard, which then reports the transfer done.
  logic [1:0] fw_chunks_q;
  logic fw_in;
  logic fw_out;

  assign fw_in  = hdr_take && hdr_in.fw_slot;
  assign fw_out = end_pop && end_head.fw_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_chunks_q <= '0;
    end else if (clr_i) begin
      fw_chunks_q <= '0;
    end else if (fw_in != fw_out) begin
      fw_chunks_q <= fw_in ? fw_chunks_q + 1'b1 : fw_chunks_q - 1'b1;
    end
  end

  assign fw_open_o = (beat_valid_i && (beat_i.kind == BeatHdr) && hdr_in.fw_slot) ||
      (fw_chunks_q != '0) || err_valid_q;

  // --------------------------------------------------------------------------
  // Allocator requests
  // --------------------------------------------------------------------------

  // The chunk end goes first, because it frees or hands on a slot
  always_comb begin
    op_valid_o = 1'b0;
    op_code_o  = OpCheckFw;
    op_slot_o  = end_head.slot;
    op_tag_o   = end_head.tag;
    if (end_op) begin
      op_valid_o = 1'b1;
      op_code_o  = end_free ? OpFree : OpHandoff;
    end else if (check_op) begin
      op_valid_o = 1'b1;
      op_slot_o  = slot_q;
      op_tag_o   = tag_q;
    end
  end

  assign busy_o = in_chunk_q || check_q || end_valid || fill_valid_o || err_valid_q || op_wait_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The stream opens each chunk with a header and never closes on it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !in_chunk_q && !check_q |-> beat_i.kind == BeatHdr)
  else $error("port 0 chunk without a header");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && beat_i.kind == BeatHdr |-> !beat_i.last);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && in_chunk_q |-> beat_i.kind != BeatHdr);

  // Firmware chunks in flight fit the chunk-end FIFO and the open chunk
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fw_chunks_q) <= EndDepth + 1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_out |-> fw_chunks_q != '0);

  // A final beat is granted only after it was queued
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_q <= 2'(EndDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_evt_i |-> end_valid);

  // A claim names a held slot and never meets a clear
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |-> resv_valid_i && !clr_i);

  // Chunk ends are never refused by the allocator, and an answer comes only
  // for the operation in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && op_wait_q && !wait_check_q |-> rsp_ok_i)
  else $error("port 0 chunk end refused for slot %0d", fill_q.slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) rsp_valid_i |-> op_wait_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_wait_q |-> !op_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_push |-> fill_in_ready);

  // Stream and fill handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_tag_o
  ));
`endif

endmodule
