// Buffer-to-host write engine

module kh_dmawr
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type seg_t = kh_pkg::kh_seg_t,
    parameter type rel_t = kh_pkg::kh_walker_rel_t,
    parameter type chunk_rd_t = kh_pkg::kh_chunk_rd_t,
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type axi_req_t = kh_pkg::axi_wr_req_t,
    parameter type axi_rsp_t = kh_pkg::axi_wr_rsp_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter int unsigned NumTrk = 16,
    parameter int unsigned SegDepth = 4,
    parameter int unsigned OrderDepth = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clr_i,
    output logic                          busy_o,
    input  kh_pm_ctl_t                    pm_ctl_i,
    input  logic       [Cfg.num_tags-1:0] cancel_i,
    input  seg_t                          seg_i,
    input  logic                          seg_valid_i,
    output logic                          seg_ready_o,
    output rel_t                          rel_o,
    output logic                          rel_valid_o,
    input  logic                          rel_ready_i,
    output chunk_rd_t                     chunk_rd_o,
    output logic                          chunk_rd_valid_o,
    input  logic                          chunk_rd_ready_i,
    input  beat_t                         beat_i,
    input  logic                          beat_valid_i,
    output logic                          beat_ready_o,
    output axi_req_t                      axi_wr_req_o,
    input  axi_rsp_t                      axi_wr_rsp_i,
    output evt_t                          evt_o,
    output logic                          evt_valid_o,
    input  logic                          evt_ready_i
);

  localparam int unsigned NumWalkers = Cfg.walkers;
  localparam int unsigned TrkW = $clog2(NumTrk);
  localparam int unsigned NburstW = 4;
  localparam int unsigned SegCntW = $clog2(SegDepth + 1);
  localparam int unsigned OrderCntW = $clog2(OrderDepth + 1);
  localparam int unsigned ChunkFifoDepth = 2;
  localparam int unsigned RelDepth = 4;

  // Segment as queued per walker
  typedef struct packed {
    logic [TagW-1:0]        tag;
    logic [TrkW-1:0]        trk;
    logic [PfnW-1:0]        pfn;
    logic [PageOffW-1:0]    offset;
    logic [ChunkBytesW-1:0] len;
    logic [NburstW-1:0]     nburst;
    logic                   bit_bucket;
    logic                   chunk_start;
    logic                   chunk_end;
    logic                   end_mark;
  } ent_t;

  // Chunk in stream order
  typedef struct packed {
    logic [WalkerW-1:0] walker;
    logic               drop;
  } order_t;

  typedef struct packed {
    kh_chunk_hdr_t      hdr;
    logic [WalkerW-1:0] walker;
  } chunk_ent_t;

  // Realigner operation, kinds as listed in kh_dmawr_align
  typedef struct packed {
    logic [1:0]             kind;
    logic [4:0]             lo;
    logic [ChunkBytesW-1:0] n;
    logic                   last;
  } op_t;

  logic                                             ready_q;
  logic                                             drain;

  // Intake
  logic       [        NumWalkers-1:0]              wtrk_valid_q;
  logic       [        NumWalkers-1:0][   TrkW-1:0] wtrk_id_q;
  logic       [           WalkerW-1:0]              seg_w;
  logic                                             seg_need_trk;
  logic       [              TrkW-1:0]              seg_trk;
  logic       [           NburstW-1:0]              seg_nburst;
  logic       [                  13:0]              seg_span;
  logic                                             seg_take;
  logic                                             trk_free;
  logic       [              TrkW-1:0]              trk_free_id;
  ent_t                                             seg_ent;
  logic                                             q_room;

  // Walker queues
  logic       [        NumWalkers-1:0]              q_in_valid;
  logic       [        NumWalkers-1:0]              q_in_ready;
  logic       [        NumWalkers-1:0]              q_out_valid;
  logic       [        NumWalkers-1:0]              q_pop;
  ent_t       [        NumWalkers-1:0]              q_head;
  logic       [        NumWalkers-1:0][SegCntW-1:0] unused_q_count;

  // Chunk reads
  chunk_ent_t                                       chunk_in;
  logic                                             chunk_in_ready;
  chunk_ent_t                                       chunk_head;
  logic                                             chunk_head_valid;
  logic                                             chunk_load;
  logic                                             chunk_drop;
  logic                                             chunk_rd_valid_q;
  chunk_rd_t                                        chunk_rd_q;
  logic       [                   1:0]              unused_chunk_count;
  order_t                                           order_in;
  logic                                             order_in_ready;
  order_t                                           order_head;
  logic                                             order_valid;
  logic                                             order_pop;
  logic       [         OrderCntW-1:0]              unused_order_count;

  // Releases
  rel_t                                             rel_in;
  logic                                             rel_in_ready;
  logic       [$clog2(RelDepth+1)-1:0]              unused_rel_count;

  // Planner, tracker and realigner links
  op_t                                              op_in;
  logic                                             op_push;
  logic                                             op_in_ready;
  op_t                                              op_head;
  logic                                             op_valid;
  logic                                             op_pop;
  logic       [                   2:0]              unused_op_count;
  logic                                             idx_avail;
  logic       [          WrBurstW-1:0]              idx_free;
  logic                                             idx_take;
  logic       [              TrkW-1:0]              idx_trk;
  logic                                             skip_valid;
  logic       [              TrkW-1:0]              skip_trk;
  logic       [           NburstW-1:0]              skip_n;
  logic                                             plan_busy;
  logic                                             align_busy;
  logic                                             trk_busy;
  logic                                             b_ready;
  axi_ax_t                                          aw_in;
  logic                                             aw_push;
  logic                                             aw_in_ready;
  axi_ax_t                                          aw_out;
  logic                                             aw_valid;
  logic       [                   2:0]              unused_aw_count;
  axi_w_t                                           w_out;
  logic                                             w_valid;

  logic                                             unused_pm_ctl;

  assign drain = pm_ctl_i.drain;
  assign unused_pm_ctl = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced};

  // Leave reset before taking anything
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Segment intake
  // --------------------------------------------------------------------------

  // Count the bursts of a segment at 512-byte address boundaries
  assign seg_w = seg_i.walker;
  assign seg_span = 14'(seg_i.offset[8:0]) + 14'(seg_i.len) + 14'd511;
  assign seg_nburst = (seg_i.end_mark || seg_i.bit_bucket) ? '0 : NburstW'(seg_span >> 9);
  assign seg_need_trk = !wtrk_valid_q[seg_w];
  assign seg_trk = seg_need_trk ? trk_free_id : wtrk_id_q[seg_w];

  assign q_room = q_in_ready[seg_w];
  assign seg_ready_o = ready_q && !clr_i && q_room && (!seg_need_trk || trk_free) &&
      (!seg_i.chunk_start || seg_i.end_mark || chunk_in_ready) &&
      (!seg_i.end_mark || rel_in_ready);
  assign seg_take = seg_valid_i && seg_ready_o;

  always_comb begin
    seg_ent             = '0;
    seg_ent.tag         = seg_i.tag;
    seg_ent.trk         = seg_trk;
    seg_ent.pfn         = seg_i.pfn;
    seg_ent.offset      = seg_i.offset;
    seg_ent.len         = seg_i.len;
    seg_ent.nburst      = seg_nburst;
    seg_ent.bit_bucket  = seg_i.bit_bucket;
    seg_ent.chunk_start = seg_i.chunk_start;
    seg_ent.chunk_end   = seg_i.chunk_end;
    seg_ent.end_mark    = seg_i.end_mark;
  end

  // Bind each walker to its command's tracker until the end mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wtrk_valid_q <= '0;
    end else if (clr_i) begin
      wtrk_valid_q <= '0;
    end else if (seg_take) begin
      wtrk_valid_q[seg_w] <= !seg_i.end_mark;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_take && seg_need_trk) begin
      wtrk_id_q[seg_w] <= trk_free_id;
    end
  end

  // Walker queues
  for (genvar w = 0; w < NumWalkers; w++) begin : g_queue
    assign q_in_valid[w] = seg_take && (seg_w == WalkerW'(w));

    kh_fifo #(
        .T    (ent_t),
        .Depth(SegDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i),
        .in_valid_i (q_in_valid[w]),
        .in_ready_o (q_in_ready[w]),
        .in_data_i  (seg_ent),
        .out_valid_o(q_out_valid[w]),
        .out_ready_i(q_pop[w]),
        .out_data_o (q_head[w]),
        .count_o    (unused_q_count[w])
    );
  end

  // --------------------------------------------------------------------------
  // Chunk reads toward the buffer
  // --------------------------------------------------------------------------

  assign chunk_in.hdr = seg_i.hdr;
  assign chunk_in.walker = seg_w;

  kh_fifo #(
      .T    (chunk_ent_t),
      .Depth(ChunkFifoDepth)
  ) u_chunk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (seg_take && seg_i.chunk_start && !seg_i.end_mark),
      .in_ready_o (chunk_in_ready),
      .in_data_i  (chunk_in),
      .out_valid_o(chunk_head_valid),
      .out_ready_i(chunk_load),
      .out_data_o (chunk_head),
      .count_o    (unused_chunk_count)
  );

  // Drop the chunk when its command is already cancelled, so the slot is freed unread
  assign chunk_drop = chunk_head.hdr.drop || cancel_i[chunk_head.hdr.tag] || drain;
  assign chunk_load = chunk_head_valid && (!chunk_rd_valid_q || chunk_rd_ready_i) && order_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_rd_valid_q <= 1'b0;
    end else if (clr_i) begin
      chunk_rd_valid_q <= 1'b0;
    end else if (chunk_load) begin
      chunk_rd_valid_q <= 1'b1;
    end else if (chunk_rd_ready_i) begin
      chunk_rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_load) begin
      chunk_rd_q.hdr      <= chunk_head.hdr;
      chunk_rd_q.hdr.drop <= chunk_drop;
    end
  end

  assign chunk_rd_o = chunk_rd_q;
  assign chunk_rd_valid_o = chunk_rd_valid_q;

  // Keep the stream order of requested chunks
  assign order_in.walker = chunk_head.walker;
  assign order_in.drop = chunk_drop;

  kh_fifo #(
      .T    (order_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (chunk_load),
      .in_ready_o (order_in_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (unused_order_count)
  );

  // --------------------------------------------------------------------------
  // Walker release at the end mark
  // --------------------------------------------------------------------------

  assign rel_in.walker = seg_w;
  assign rel_in.tag = seg_i.tag;

  kh_fifo #(
      .T    (rel_t),
      .Depth(RelDepth)
  ) u_rel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (seg_take && seg_i.end_mark),
      .in_ready_o (rel_in_ready),
      .in_data_i  (rel_in),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    (unused_rel_count)
  );

  // --------------------------------------------------------------------------
  // Trackers, burst table and write responses
  // --------------------------------------------------------------------------

  assign b_ready = ready_q && !clr_i;

  kh_dmawr_trk #(
      .NumTrk (NumTrk),
      .NumIdx (Cfg.wr_bursts),
      .NburstW(NburstW),
      .evt_t  (evt_t)
  ) u_trk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .free_o      (trk_free),
      .free_id_o   (trk_free_id),
      .seg_i       (seg_take),
      .seg_alloc_i (seg_need_trk),
      .seg_trk_i   (seg_trk),
      .seg_tag_i   (seg_i.tag),
      .seg_nburst_i(seg_nburst),
      .seg_end_i   (seg_i.end_mark),
      .skip_i      (skip_valid),
      .skip_trk_i  (skip_trk),
      .skip_n_i    (skip_n),
      .idx_avail_o (idx_avail),
      .idx_o       (idx_free),
      .idx_take_i  (idx_take),
      .idx_trk_i   (idx_trk),
      .b_valid_i   (axi_wr_rsp_i.b_valid && b_ready),
      .b_idx_i     (axi_wr_rsp_i.b.id[WrBurstW-1:0]),
      .b_resp_i    (axi_wr_rsp_i.b.resp),
      .evt_o       (evt_o),
      .evt_valid_o (evt_valid_o),
      .evt_ready_i (evt_ready_i),
      .busy_o      (trk_busy)
  );

  // --------------------------------------------------------------------------
  // Burst planner
  // --------------------------------------------------------------------------

  kh_dmawr_plan #(
      .NumWalkers(NumWalkers),
      .NumTags   (Cfg.num_tags),
      .TrkW      (TrkW),
      .NburstW   (NburstW),
      .ent_t     (ent_t),
      .order_t   (order_t),
      .op_t      (op_t)
  ) u_plan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .cancel_i     (cancel_i),
      .drain_i      (drain),
      .order_valid_i(order_valid),
      .order_i      (order_head),
      .order_pop_o  (order_pop),
      .q_valid_i    (q_out_valid),
      .q_head_i     (q_head),
      .q_pop_o      (q_pop),
      .idx_avail_i  (idx_avail),
      .idx_i        (idx_free),
      .idx_take_o   (idx_take),
      .idx_trk_o    (idx_trk),
      .skip_o       (skip_valid),
      .skip_trk_o   (skip_trk),
      .skip_n_o     (skip_n),
      .aw_o         (aw_in),
      .aw_valid_o   (aw_push),
      .aw_ready_i   (aw_in_ready),
      .op_o         (op_in),
      .op_valid_o   (op_push),
      .op_ready_i   (op_in_ready),
      .busy_o       (plan_busy)
  );

  kh_fifo #(
      .T    (op_t),
      .Depth(4)
  ) u_op (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (op_push),
      .in_ready_o (op_in_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_valid),
      .out_ready_i(op_pop),
      .out_data_o (op_head),
      .count_o    (unused_op_count)
  );

  // Issue the address ahead of the data, so the next burst is granted while the
  // current one still sends its data
  kh_fifo #(
      .T    (axi_ax_t),
      .Depth(4)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(axi_wr_rsp_i.aw_ready),
      .out_data_o (aw_out),
      .count_o    (unused_aw_count)
  );

  // --------------------------------------------------------------------------
  // Realigner and AXI write channels
  // --------------------------------------------------------------------------

  kh_dmawr_align #(
      .beat_t(beat_t),
      .op_t  (op_t)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (clr_i),
      .op_valid_i  (op_valid),
      .op_i        (op_head),
      .op_pop_o    (op_pop),
      .beat_i      (beat_i),
      .beat_valid_i(beat_valid_i && ready_q),
      .beat_ready_o(beat_ready_o),
      .w_o         (w_out),
      .w_valid_o   (w_valid),
      .w_ready_i   (axi_wr_rsp_i.w_ready),
      .busy_o      (align_busy)
  );

  always_comb begin
    axi_wr_req_o          = '0;
    axi_wr_req_o.aw       = aw_out;
    axi_wr_req_o.aw_valid = aw_valid;
    axi_wr_req_o.w        = w_out;
    axi_wr_req_o.w_valid  = w_valid;
    axi_wr_req_o.b_ready  = b_ready;
  end

  assign busy_o = trk_busy || plan_busy || align_busy || (|q_out_valid) || chunk_head_valid ||
      chunk_rd_valid_q || order_valid || rel_valid_o || op_valid || aw_valid;

`ifndef SYNTHESIS
  // Segments are whole and inside one page
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_take && !seg_i.end_mark && !(seg_i.chunk_start && seg_i.hdr.drop) |-> (seg_i.len != '0) &&
    (32'(seg_i.offset) + 32'(seg_i.len) <= PageBytes));

  // A drop segment is a whole chunk without bytes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_take && !seg_i.end_mark && seg_i.chunk_start && seg_i.hdr.drop |-> seg_i.chunk_end &&
    (seg_i.len == '0) && (seg_i.offset == '0) && !seg_i.bit_bucket);

  // A chunk header arrives with the first segment of a chunk only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_take && seg_i.chunk_start && !seg_i.end_mark |-> seg_i.hdr.to_host);

  // A walker keeps one command until its end mark
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_need_trk |-> u_trk.trk_tag_q[wtrk_id_q[seg_w]] == seg_i.tag);

  // Intake held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(
      seg_i
  ));

  // Chunk read held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    chunk_rd_valid_o && !chunk_rd_ready_i |=> chunk_rd_valid_o && $stable(
      chunk_rd_o
  ));

  // AXI address held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    axi_wr_req_o.aw_valid && !axi_wr_rsp_i.aw_ready |=>
    axi_wr_req_o.aw_valid && $stable(
      axi_wr_req_o.aw
  ));

  // Nothing accepted during reset or clear
  assert property (@(posedge clk_i) clr_i |-> !seg_ready_o && !beat_ready_o && !b_ready);
`endif

endmodule
