// Buffer host read port

module kh_buf_rport
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type chunk_rd_t = kh_pkg::kh_chunk_rd_t,
    parameter int unsigned SideW = 16,
    localparam int unsigned BeatIdxW = $clog2(kh_pkg::BeatsPerSlot)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Chunk requests from kh_dmawr
    input  chunk_rd_t chunk_rd_i,
    input  logic      chunk_rd_valid_i,
    output logic      chunk_rd_ready_o,

    // Stream to kh_pi
    output beat_t beat_o,
    output logic  beat_valid_o,
    input  logic  beat_ready_i,

    // Crossbar read port
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output logic                req_meta_o,
    output logic [   SlotW-1:0] req_slot_o,
    output logic [BeatIdxW-1:0] req_beat_o,
    output logic                req_evt_o,
    output logic [   SideW-1:0] req_side_o,
    input  logic                gnt_evt_i,
    input  logic                ret_valid_i,
    output logic                ret_ready_o,
    input  logic [   BeatW-1:0] ret_data_i,
    input  logic [   SideW-1:0] ret_side_i,

    // Allocator client
    output logic             op_valid_o,
    input  logic             op_ready_i,
    output logic [      3:0] op_code_o,
    output logic [SlotW-1:0] op_slot_o,
    output logic [ TagW-1:0] op_tag_o,
    input  logic             rsp_valid_i,
    input  logic             rsp_ok_i,

    // Check failures and activity
    output logic            err_valid_o,
    input  logic            err_ready_i,
    output logic [TagW-1:0] err_tag_o,
    input  logic            err_held_i,
    output logic            payload_o,
    output logic            busy_o
);

  localparam logic [3:0] OpDrain = 4'd5;
  localparam logic [3:0] OpFree = 4'd6;
  localparam logic [3:0] OpCheckFw = 4'd7;
  localparam int unsigned HdrDepth = 2;
  localparam int unsigned EndDepth = 2;

  // Return side band
  typedef struct packed {
    logic [SideW-11:0]     rsvd;
    logic                  first;
    logic                  last;
    kh_beat_kind_e         kind;
    logic [BeatBytesW-1:0] bytes;
  } side_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [TagW-1:0]  tag;
    logic             release_slot;
  } end_t;

  kh_chunk_hdr_t hdr;
  assign hdr = chunk_rd_i.hdr;

  // --------------------------------------------------------------------------
  // Beat counts of the chunk
  // --------------------------------------------------------------------------

  logic [7:0] data_beats;
  logic [BeatBytesW-1:0] data_tail;
  logic [1:0] meta_beats;
  logic [BeatBytesW-1:0] meta_tail;

  // Blocks are whole, so the chunk is a multiple of 32 bytes
  assign data_beats = 8'((hdr.data_bytes + ChunkBytesW'(BeatBytes - 1)) >> 5);
  assign data_tail  = (hdr.data_bytes[4:0] == '0) ? BeatBytesW'(BeatBytes) :
                                                    BeatBytesW'(hdr.data_bytes[4:0]);

  if (Cfg.pi_en) begin : g_meta_count
    logic [3:0] records;
    logic [6:0] meta_bytes;
    assign records = hdr.fmt.lbads_4k ? 4'(hdr.data_bytes >> 12) : 4'(hdr.data_bytes >> 9);
    assign meta_bytes = hdr.fmt.ms8 ? {records, 3'b000} : '0;
    assign meta_beats = 2'((meta_bytes + 7'd31) >> 5);
    assign meta_tail = (meta_bytes[4:0] == '0) ? BeatBytesW'(BeatBytes) :
                                                 BeatBytesW'(meta_bytes[4:0]);
  end else begin : g_no_meta_count
    assign meta_beats = '0;
    assign meta_tail  = '0;
  end

  // --------------------------------------------------------------------------
  // Chunk start
  // --------------------------------------------------------------------------

  logic issuing_q;
  logic [SlotW-1:0] slot_q;
  logic [TagW-1:0] tag_q;
  logic release_q;
  logic [7:0] data_beats_q;
  logic [BeatBytesW-1:0] data_tail_q;
  logic [1:0] meta_beats_q;
  logic [BeatBytesW-1:0] meta_tail_q;
  logic [7:0] data_idx_q;
  logic [1:0] meta_idx_q;
  logic next_valid_q;
  logic [SlotW-1:0] next_slot_q;
  logic [TagW-1:0] next_tag_q;
  logic next_release_q;
  logic [7:0] next_data_beats_q;
  logic [BeatBytesW-1:0] next_data_tail_q;
  logic [1:0] next_meta_beats_q;
  logic [BeatBytesW-1:0] next_meta_tail_q;
  logic hdr_ready;
  logic err_valid_q;
  logic [TagW-1:0] err_tag_q;
  logic op_wait_q;
  logic wait_start_q;
  logic start_op;
  logic start_done;
  logic start_take;
  logic start_drop;
  logic start_read;
  logic launch;
  logic end_op;

  // A dropped chunk only frees its slot, a read chunk claims it first. The
  // next chunk's claim runs while the current chunk is still read, and waits
  // in the next registers, so chunks follow each other without a gap.
  assign start_op = chunk_rd_valid_i && !op_wait_q && !next_valid_q && !err_valid_q &&
      (hdr.drop || hdr_ready) && !(hdr.drop && hdr.fw_slot) && !end_op;
  assign start_drop = chunk_rd_valid_i && !op_wait_q && !next_valid_q && hdr.drop && hdr.fw_slot;
  assign start_done = rsp_valid_i && wait_start_q;
  assign start_take = start_done || start_drop;
  assign start_read = start_done && !hdr.drop;
  assign chunk_rd_ready_o = start_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else if (clr_i) begin
      err_valid_q <= 1'b0;
    end else if (start_done && !rsp_ok_i) begin
      err_valid_q <= 1'b1;
    end else if (err_ready_i) begin
      err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_done && !rsp_ok_i) begin
      err_tag_q <= hdr.tag;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_tag_o   = err_tag_q;

  // Track the one operation in the execute stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_wait_q <= 1'b0;
      wait_start_q <= 1'b0;
    end else if (clr_i) begin
      op_wait_q <= 1'b0;
      wait_start_q <= 1'b0;
    end else if (op_valid_o && op_ready_i) begin
      op_wait_q <= 1'b1;
      wait_start_q <= !end_op;
    end else if (rsp_valid_i) begin
      op_wait_q <= 1'b0;
      wait_start_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  logic  in_meta;
  logic  req_last;
  logic  end_ready;
  logic  req_take;
  side_t side;

  assign in_meta = (meta_idx_q != meta_beats_q);
  assign req_last = !in_meta && (data_idx_q == data_beats_q - 8'd1);
  // Read nothing of a chunk that failed its check until its event has left
  // kh_buf, so that kh_cmdctx takes the error before the host done that the
  // chunk's data leads to
  assign req_valid_o = issuing_q && !err_valid_q && !err_held_i && (end_ready || !req_last);
  assign req_take = req_valid_o && req_ready_i;
  assign req_meta_o = in_meta;
  assign req_slot_o = slot_q;
  assign req_beat_o = in_meta ? BeatIdxW'(meta_idx_q[0]) : data_idx_q[BeatIdxW-1:0];
  assign req_evt_o = req_last;

  always_comb begin
    side = '0;
    side.first = in_meta ? (meta_idx_q == '0) : (data_idx_q == '0) && (meta_beats_q == '0);
    side.last = req_last;
    side.kind = in_meta ? BeatMeta : BeatData;
    if (in_meta) begin
      side.bytes = (meta_idx_q == meta_beats_q - 2'd1) ? meta_tail_q : BeatBytesW'(BeatBytes);
    end else begin
      side.bytes = req_last ? data_tail_q : BeatBytesW'(BeatBytes);
    end
  end

  assign req_side_o = side;

  // Start the waiting chunk when the current one has issued its last read
  assign launch = next_valid_q && (!issuing_q || (req_take && req_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q  <= 1'b0;
      data_idx_q <= '0;
      meta_idx_q <= '0;
    end else if (clr_i) begin
      issuing_q  <= 1'b0;
      data_idx_q <= '0;
      meta_idx_q <= '0;
    end else if (launch) begin
      issuing_q  <= 1'b1;
      data_idx_q <= '0;
      meta_idx_q <= '0;
    end else if (req_take) begin
      issuing_q <= !req_last;
      if (in_meta) begin
        meta_idx_q <= meta_idx_q + 1'b1;
      end else begin
        data_idx_q <= data_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (clr_i) begin
      next_valid_q <= 1'b0;
    end else if (start_read) begin
      next_valid_q <= 1'b1;
    end else if (launch) begin
      next_valid_q <= 1'b0;
    end
  end

  // Latch the accepted chunk, then move it on at its launch
  always_ff @(posedge clk_i) begin
    if (start_read) begin
      next_slot_q       <= hdr.slot;
      next_tag_q        <= hdr.tag;
      next_release_q    <= rsp_ok_i && !hdr.fw_slot;
      next_data_beats_q <= data_beats;
      next_data_tail_q  <= data_tail;
      next_meta_beats_q <= meta_beats;
      next_meta_tail_q  <= meta_tail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) begin
      slot_q       <= next_slot_q;
      tag_q        <= next_tag_q;
      release_q    <= next_release_q;
      data_beats_q <= next_data_beats_q;
      data_tail_q  <= next_data_tail_q;
      meta_beats_q <= next_meta_beats_q;
      meta_tail_q  <= next_meta_tail_q;
    end
  end

  // --------------------------------------------------------------------------
  // Headers wait beside the data
  // --------------------------------------------------------------------------

  kh_chunk_hdr_t hdr_head;
  logic hdr_valid;
  logic hdr_pop;
  logic hdr_sent_q;
  side_t ret_side;

  kh_fifo #(
      .T    (kh_chunk_hdr_t),
      .Depth(HdrDepth)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (start_read),
      .in_ready_o (hdr_ready),
      .in_data_i  (hdr),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_pop),
      .out_data_o (hdr_head),
      .count_o    ()
  );

  // --------------------------------------------------------------------------
  // Output stream
  // --------------------------------------------------------------------------

  logic send_hdr;

  assign ret_side = side_t'(ret_side_i);
  assign send_hdr = ret_valid_i && ret_side.first && !hdr_sent_q;

  always_comb begin
    beat_o = '0;
    if (send_hdr) begin
      beat_o.kind  = BeatHdr;
      beat_o.data  = BeatW'(hdr_head);
      beat_o.bytes = '0;
    end else begin
      beat_o.kind  = ret_side.kind;
      beat_o.data  = ret_data_i;
      beat_o.bytes = ret_side.bytes;
      beat_o.last  = ret_side.last;
    end
  end

  assign beat_valid_o = ret_valid_i && (!send_hdr || hdr_valid);

  logic unused_side;
  assign unused_side = ^ret_side.rsvd;
  assign hdr_pop = send_hdr && hdr_valid && beat_ready_i;
  assign ret_ready_o = !send_hdr && beat_ready_i;
  assign payload_o = ret_valid_i && ret_ready_o && (ret_side.kind == BeatData);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_sent_q <= 1'b0;
    end else if (clr_i) begin
      hdr_sent_q <= 1'b0;
    end else if (hdr_pop) begin
      hdr_sent_q <= 1'b1;
    end else if (ret_valid_i && ret_ready_o && ret_side.first) begin
      hdr_sent_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Chunk end
  // --------------------------------------------------------------------------

  end_t end_head;
  logic end_valid;
  logic end_pop;
  logic [1:0] granted_q;

  kh_fifo #(
      .T    (end_t),
      .Depth(EndDepth)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (req_take && req_last),
      .in_ready_o (end_ready),
      .in_data_i  ('{slot: slot_q, tag: tag_q, release_slot: release_q}),
      .out_valid_o(end_valid),
      .out_ready_i(end_pop),
      .out_data_o (end_head),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else if (clr_i) begin
      granted_q <= '0;
    end else if (gnt_evt_i != end_pop) begin
      granted_q <= gnt_evt_i ? granted_q + 1'b1 : granted_q - 1'b1;
    end
  end

  // Free the slot once its last bank read is granted
  assign end_op = end_valid && (granted_q != '0) && end_head.release_slot && !op_wait_q;
  assign end_pop = end_valid && (granted_q != '0) && (!end_head.release_slot || (end_op && op_ready_i));

  // --------------------------------------------------------------------------
  // Allocator requests
  // --------------------------------------------------------------------------

  always_comb begin
    op_valid_o = 1'b0;
    op_code_o  = OpFree;
    op_slot_o  = end_head.slot;
    op_tag_o   = end_head.tag;
    if (end_op) begin
      op_valid_o = 1'b1;
    end else if (start_op) begin
      op_valid_o = 1'b1;
      op_code_o  = hdr.drop ? OpFree : (hdr.fw_slot ? OpCheckFw : OpDrain);
      op_slot_o  = hdr.slot;
      op_tag_o   = hdr.tag;
    end
  end

  assign busy_o = issuing_q || next_valid_q || op_wait_q || hdr_valid || end_valid || err_valid_q ||
      ret_valid_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Chunks hold data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_rd_valid_i && !hdr.drop |-> hdr.data_bytes != '0 && hdr.data_bytes <= 13'd4096);

  // A header is waiting whenever its chunk returns
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_hdr |-> hdr_valid)
  else $error("port 1 data returned before its header");

  // Final frees are never refused, and answers come only for the operation in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && op_wait_q && !wait_start_q |-> rsp_ok_i)
  else $error("port 1 free refused");
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i) rsp_valid_i |-> op_wait_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_wait_q |-> !op_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_read |-> hdr_ready);

  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_q <= 2'(EndDepth));

  // Handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    chunk_rd_valid_i && !chunk_rd_ready_o |=> chunk_rd_valid_i && $stable(
      chunk_rd_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_tag_o
  ));
`endif

endmodule
