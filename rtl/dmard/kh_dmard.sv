// Host-to-buffer DMA engine

module kh_dmard
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type seg_t = kh_pkg::kh_seg_t,
    parameter type beat_t = kh_pkg::kh_beat_t,
    parameter type rel_t = kh_pkg::kh_walker_rel_t,
    parameter type evt_t = kh_pkg::kh_evt_t,
    parameter type rd_req_t = kh_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = kh_pkg::axi_rd_rsp_t,
    parameter int unsigned NumStreams = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clr_i,
    output logic                          busy_o,
    input  kh_pm_ctl_t                    pm_ctl_i,
    input  logic       [Cfg.num_tags-1:0] cancel_i,

    // Segments from the walkers
    input  seg_t seg_i,
    input  logic seg_valid_i,
    output logic seg_ready_o,

    // Walker release
    output rel_t rel_o,
    output logic rel_valid_o,
    input  logic rel_ready_i,

    // Host reads
    output rd_req_t axi_rd_req_o,
    input  rd_rsp_t axi_rd_rsp_i,

    // Host stream to kh_pi
    output beat_t beat_o,
    output logic  beat_valid_o,
    input  logic  beat_ready_i,

    // Events
    output evt_t evt_o,
    output logic evt_valid_o,
    input  logic evt_ready_i
);

  localparam int unsigned NumTags = Cfg.rd_tags;
  localparam int unsigned TagIdW = $clog2(NumTags);
  localparam int unsigned Reserve = Cfg.rd_tags_per_walker;
  localparam int unsigned SharedTags = NumTags - NumStreams * Reserve;
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned SegDepth = 8;
  localparam int unsigned HdrDepth = 4;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned LaneW = 5;
  localparam int unsigned BurstBytes = 512;
  localparam int unsigned BurstOffW = 9;

  localparam logic [1:0] OpHdr = 2'd0;
  localparam logic [1:0] OpData = 2'd1;
  localparam logic [1:0] OpFlush = 2'd2;
  localparam logic [1:0] OpErrEnd = 2'd3;

  typedef struct packed {
    logic [PfnW-1:0]        pfn;
    logic [PageOffW-1:0]    offset;
    logic [ChunkBytesW-1:0] len;
    logic                   chunk_start;
    logic                   chunk_end;
    logic                   end_mark;
  } seg_entry_t;

  typedef struct packed {
    logic [PageOffW-1:0]   offset;
    logic [BurstOffW:0]    len;
    logic [BeatIdxW-1:0]   last_beat;
    logic [LaneW-1:0]      lane;
    logic [BeatBytesW-1:0] first_bytes;
    logic [BeatBytesW-1:0] last_bytes;
    logic                  whole;
    logic                  chunk_start;
    logic                  chunk_end;
  } burst_t;

  // --------------------------------------------------------------------------
  // Stream state
  // --------------------------------------------------------------------------

  logic          [NumStreams-1:0]                  active_q;
  logic          [NumStreams-1:0][       TagW-1:0] stream_tag_q;
  logic          [NumStreams-1:0]                  end_seen_q;
  logic          [NumStreams-1:0]                  err_q;
  logic          [NumStreams-1:0]                  cancel_q;
  logic          [NumStreams-1:0]                  err_evt_q;
  logic          [NumStreams-1:0]                  done_evt_q;
  logic          [NumStreams-1:0]                  dropping;
  logic          [NumStreams-1:0]                  cut_started_q;
  logic          [NumStreams-1:0][   PageOffW-1:0] cut_offset_q;
  logic          [NumStreams-1:0][ChunkBytesW-1:0] cut_rem_q;
  logic          [NumStreams-1:0][     TagIdW-1:0] list_head_q;
  logic          [NumStreams-1:0][     TagIdW-1:0] list_tail_q;
  logic          [NumStreams-1:0][     CountW-1:0] list_count_q;

  logic          [MaxWalkers-1:0]                  bound_q;
  logic          [MaxWalkers-1:0][    StreamW-1:0] bound_stream_q;

  seg_entry_t                                      seg_entry;
  logic          [NumStreams-1:0]                  seg_push;
  logic          [NumStreams-1:0]                  seg_room;
  logic          [NumStreams-1:0]                  seg_head_valid;
  seg_entry_t    [NumStreams-1:0]                  seg_head;
  logic          [NumStreams-1:0]                  seg_pop;
  logic          [NumStreams-1:0]                  hdr_push;
  logic          [NumStreams-1:0]                  hdr_room;
  logic          [NumStreams-1:0]                  hdr_valid;
  kh_chunk_hdr_t [NumStreams-1:0]                  hdr_head;
  logic          [NumStreams-1:0]                  hdr_pop;
  logic          [NumStreams-1:0]                  stream_free;
  logic          [NumStreams-1:0][            2:0] chunks_in_q;

  // Tags
  logic          [   NumTags-1:0]                  tag_used_q;
  logic          [   NumTags-1:0][    StreamW-1:0] tag_stream_q;
  logic          [   NumTags-1:0][     TagIdW-1:0] tag_next_q;
  logic          [   NumTags-1:0][   BeatIdxW-1:0] tag_last_beat_q;
  logic          [   NumTags-1:0][      LaneW-1:0] tag_lane_q;
  logic          [   NumTags-1:0][ BeatBytesW-1:0] tag_first_bytes_q;
  logic          [   NumTags-1:0][ BeatBytesW-1:0] tag_last_bytes_q;
  logic          [   NumTags-1:0]                  tag_chunk_start_q;
  logic          [   NumTags-1:0]                  tag_chunk_end_q;
  logic          [   NumTags-1:0]                  tag_done;
  logic          [    CountW-1:0]                  shared_used_q;

  // --------------------------------------------------------------------------
  // Segment intake
  // --------------------------------------------------------------------------

  logic          [   WalkerW-1:0]                  in_walker;
  logic          [   StreamW-1:0]                  in_stream;
  logic          [   StreamW-1:0]                  free_stream;
  logic                                            free_any;
  logic                                            in_new;
  logic                                            in_take;
  logic                                            rel_room;
  logic                                            rel_push;
  rel_t                                            rel_entry;

  // Pick the lowest idle stream
  always_comb begin
    free_stream = '0;
    free_any = 1'b0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (!active_q[s]) begin
        free_stream = StreamW'(s);
        free_any = 1'b1;
      end
    end
  end

  assign in_walker = seg_i.walker;
  assign in_new = ~bound_q[in_walker];
  assign in_stream = in_new ? free_stream : bound_stream_q[in_walker];

  assign seg_ready_o = ~clr_i & (~in_new | free_any) & seg_room[in_stream] &
                       (~seg_i.chunk_start | seg_i.end_mark | hdr_room[in_stream] |
                        (~in_new & dropping[in_stream])) &
                       (~seg_i.end_mark | rel_room);
  assign in_take = seg_valid_i & seg_ready_o;

  assign seg_entry.pfn = seg_i.pfn;
  assign seg_entry.offset = seg_i.offset;
  assign seg_entry.len = seg_i.len;
  assign seg_entry.chunk_start = seg_i.chunk_start & ~seg_i.end_mark;
  assign seg_entry.chunk_end = seg_i.chunk_end & ~seg_i.end_mark;
  assign seg_entry.end_mark = seg_i.end_mark;

  for (genvar s = 0; s < NumStreams; s++) begin : g_intake
    assign seg_push[s] = in_take & (in_stream == StreamW'(s));
    // A dropped stream never starts another chunk, so its headers are not kept
    assign hdr_push[s] = seg_push[s] & seg_i.chunk_start & ~seg_i.end_mark &
                         (in_new | ~dropping[s]);
  end

  // Bind the walker to its stream until the end mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
      bound_stream_q <= '0;
    end else if (clr_i) begin
      bound_q <= '0;
      bound_stream_q <= '0;
    end else if (in_take) begin
      bound_q[in_walker] <= ~seg_i.end_mark;
      bound_stream_q[in_walker] <= in_stream;
    end
  end

  // Release the walker as soon as its end mark is queued
  assign rel_push = in_take & seg_i.end_mark;
  assign rel_entry.walker = seg_i.walker;
  assign rel_entry.tag = seg_i.tag;

  kh_fifo #(
      .T    (rel_t),
      .Depth(MaxWalkers)
  ) u_rel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (rel_push),
      .in_ready_o (rel_room),
      .in_data_i  (rel_entry),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    ()
  );

  // Per-stream segment and header queues
  for (genvar s = 0; s < NumStreams; s++) begin : g_queues
    kh_fifo #(
        .T    (seg_entry_t),
        .Depth(SegDepth)
    ) u_seg (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i | stream_free[s]),
        .in_valid_i (seg_push[s]),
        .in_ready_o (seg_room[s]),
        .in_data_i  (seg_entry),
        .out_valid_o(seg_head_valid[s]),
        .out_ready_i(seg_pop[s]),
        .out_data_o (seg_head[s]),
        .count_o    ()
    );

    kh_fifo #(
        .T    (kh_chunk_hdr_t),
        .Depth(HdrDepth)
    ) u_hdr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clr_i      (clr_i | stream_free[s]),
        .in_valid_i (hdr_push[s]),
        .in_ready_o (hdr_room[s]),
        .in_data_i  (seg_i.hdr),
        .out_valid_o(hdr_valid[s]),
        .out_ready_i(hdr_pop[s]),
        .out_data_o (hdr_head[s]),
        .count_o    ()
    );
  end

  // --------------------------------------------------------------------------
  // Burst issue
  // --------------------------------------------------------------------------

  burst_t     [NumStreams-1:0] burst;
  logic       [NumStreams-1:0] tag_ok;
  logic       [NumStreams-1:0] issue_req;
  logic       [NumStreams-1:0] issue_gnt;
  logic       [   StreamW-1:0] issue_idx;
  logic                        issue_any;
  logic                        issue_burst;
  burst_t                      issue_info;
  seg_entry_t                  issue_seg;
  logic       [    TagIdW-1:0] new_tag;
  logic                        tag_avail;
  logic                        ar_room;
  logic                        ar_push;
  axi_ax_t                     ar_entry;
  axi_ax_t                     ar_head;
  logic                        ar_head_valid;

  // Cut the head segment at 512-byte host boundaries
  logic       [NumStreams-1:0] unused_end_lane;

  for (genvar s = 0; s < NumStreams; s++) begin : g_cut
    logic [   PageOffW-1:0] offset;
    logic [ChunkBytesW-1:0] rem;
    logic [    BurstOffW:0] room;
    logic [    BurstOffW:0] end_lane;

    assign offset = cut_started_q[s] ? cut_offset_q[s] : seg_head[s].offset;
    assign rem = cut_started_q[s] ? cut_rem_q[s] : seg_head[s].len;
    assign room = (BurstOffW + 1)'(BurstBytes) - (BurstOffW + 1)'(offset[BurstOffW-1:0]);

    always_comb begin
      burst[s].offset = offset;
      burst[s].whole = (rem <= ChunkBytesW'(room));
      burst[s].len = burst[s].whole ? (BurstOffW + 1)'(rem) : room;
      burst[s].lane = offset[LaneW-1:0];
      end_lane = (BurstOffW + 1)'(offset[LaneW-1:0]) + burst[s].len - 1'b1;
      burst[s].last_beat = end_lane[BurstOffW-1:LaneW];
      unused_end_lane[s] = end_lane[BurstOffW];
      burst[s].last_bytes = BeatBytesW'(end_lane[LaneW-1:0]) + 1'b1;
      burst[s].first_bytes = (burst[s].last_beat == '0) ? BeatBytesW'(burst[s].len) :
                             BeatBytesW'(BeatBytes) - BeatBytesW'(offset[LaneW-1:0]);
      burst[s].chunk_start = seg_head[s].chunk_start & ~cut_started_q[s];
      burst[s].chunk_end = seg_head[s].chunk_end & burst[s].whole;
    end

    // Two tags per stream are kept back so the stream the drain waits on can always issue
    assign tag_ok[s] = (list_count_q[s] < CountW'(Reserve)) | (shared_used_q < CountW'(SharedTags));
    assign issue_req[s] = active_q[s] & seg_head_valid[s] &
                          (seg_head[s].end_mark | dropping[s] | (tag_ok[s] & ar_room & tag_avail));
  end

  kh_rr_arb #(
      .N(NumStreams)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (issue_req),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(issue_idx),
      .advance_i(issue_any)
  );

  assign issue_any   = |issue_req;
  assign issue_seg   = seg_head[issue_idx];
  assign issue_info  = burst[issue_idx];
  assign issue_burst = issue_any & ~issue_seg.end_mark & ~dropping[issue_idx];

  for (genvar s = 0; s < NumStreams; s++) begin : g_seg_pop
    assign seg_pop[s] = issue_gnt[s] & (seg_head[s].end_mark | dropping[s] | burst[s].whole);
  end

  // Pick the lowest free tag
  always_comb begin
    new_tag   = '0;
    tag_avail = 1'b0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (!tag_used_q[t]) begin
        new_tag   = TagIdW'(t);
        tag_avail = 1'b1;
      end
    end
  end

  // Queue the AR
  always_comb begin
    ar_entry = '0;
    ar_entry.id = HostIdW'(new_tag);
    ar_entry.addr = {issue_seg.pfn, issue_info.offset};
    ar_entry.len = 8'(issue_info.last_beat);
    ar_entry.size = 3'd5;
    ar_entry.burst = AxiBurstIncr;
    ar_entry.cache = 4'b0000;
  end

  assign ar_push = issue_burst;

  kh_fifo #(
      .T    (axi_ax_t),
      .Depth(2)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (ar_push),
      .in_ready_o (ar_room),
      .in_data_i  (ar_entry),
      .out_valid_o(ar_head_valid),
      .out_ready_i(axi_rd_rsp_i.ar_ready),
      .out_data_o (ar_head),
      .count_o    ()
  );

  // Record the burst
  always_ff @(posedge clk_i) begin
    if (issue_burst) begin
      tag_stream_q[new_tag] <= issue_idx;
      tag_last_beat_q[new_tag] <= issue_info.last_beat;
      tag_lane_q[new_tag] <= issue_info.lane;
      tag_first_bytes_q[new_tag] <= issue_info.first_bytes;
      tag_last_bytes_q[new_tag] <= issue_info.last_bytes;
      tag_chunk_start_q[new_tag] <= issue_info.chunk_start;
      tag_chunk_end_q[new_tag] <= issue_info.chunk_end;
    end
  end

  // Link behind the stream's last burst; an empty list has no valid tail
  always_ff @(posedge clk_i) begin
    if (issue_burst && list_count_q[issue_idx] != '0) begin
      tag_next_q[list_tail_q[issue_idx]] <= new_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Reorder RAM
  // --------------------------------------------------------------------------

  logic                err_valid;
  logic [  TagIdW-1:0] err_tag;
  logic [         3:0] rd_ok;
  logic                rd_en;
  logic [  TagIdW-1:0] rd_tag;
  logic [BeatIdxW-1:0] rd_beat;
  logic [   BeatW-1:0] rd_data;
  logic                r_ready;
  logic                reorder_busy;

  kh_dmard_reorder #(
      .NumTags(NumTags)
  ) u_reorder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .alloc_i          (issue_burst),
      .alloc_tag_i      (new_tag),
      .alloc_last_beat_i(issue_info.last_beat),
      .r_valid_i        (axi_rd_rsp_i.r_valid),
      .r_ready_o        (r_ready),
      .r_tag_i          (axi_rd_rsp_i.r.id[TagIdW-1:0]),
      .r_data_i         (axi_rd_rsp_i.r.data),
      .r_err_i          (axi_rd_rsp_i.r.resp[1]),
      .r_last_i         (axi_rd_rsp_i.r.last),
      .done_o           (tag_done),
      .err_valid_o      (err_valid),
      .err_tag_o        (err_tag),
      .rd_ok_o          (rd_ok),
      .rd_i             (rd_en),
      .rd_tag_i         (rd_tag),
      .rd_beat_i        (rd_beat),
      .rd_data_o        (rd_data),
      .busy_o           (reorder_busy)
  );

  always_comb begin
    axi_rd_req_o = '0;
    axi_rd_req_o.ar = ar_head;
    axi_rd_req_o.ar_valid = ar_head_valid;
    axi_rd_req_o.r_ready = r_ready;
  end

  // --------------------------------------------------------------------------
  // Drain scheduler
  // --------------------------------------------------------------------------

  logic                                lock_q;
  logic          [   StreamW-1:0]      lock_stream_q;
  logic          [  BeatIdxW-1:0]      beat_q;
  logic          [     LaneW-1:0]      res_q;
  logic                                flush_q;
  logic                                credit;
  logic          [NumStreams-1:0]      head_ready;
  logic          [NumStreams-1:0]      start_req;
  logic          [NumStreams-1:0]      start_gnt;
  logic          [   StreamW-1:0]      start_idx;
  logic                                start_any;
  logic                                op_valid;
  logic          [           1:0]      op_kind;
  kh_chunk_hdr_t                       op_hdr;
  logic          [     LaneW-1:0]      op_lane;
  logic          [BeatBytesW-1:0]      op_bytes;
  logic                                op_last;
  logic                                pop_valid;
  logic          [   StreamW-1:0]      pop_stream;
  logic          [    TagIdW-1:0]      lock_tag;
  logic                                lock_final_beat;
  logic                                lock_chunk_end;
  logic          [BeatBytesW-1:0]      lock_bytes;
  logic          [BeatBytesW-1:0]      lock_total;
  logic                                lock_step;
  logic                                align_busy;
  logic          [   StreamW-1:0]      beat_stream;
  logic          [NumStreams-1:0][2:0] finals_q;
  logic                                final_issue;
  logic                                final_out;

  for (genvar s = 0; s < NumStreams; s++) begin : g_head
    assign head_ready[s] = (list_count_q[s] != '0) & tag_done[list_head_q[s]];
    // Start a chunk only once all of its segments are here, so that the locked
    // drain never waits on the segment channel, which other walkers may hold.
    // A finished burst of a dropped stream is thrown away instead.
    assign start_req[s] = active_q[s] & head_ready[s] &
                          (dropping[s] | (hdr_valid[s] & (chunks_in_q[s] != '0) & credit));
  end

  kh_rr_arb #(
      .N(NumStreams)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (start_req & {NumStreams{~lock_q}}),
      .gnt_o    (start_gnt),
      .gnt_idx_o(start_idx),
      .advance_i(start_any)
  );

  assign start_any = ~lock_q & (|start_req);

  // Locked stream
  assign lock_tag = list_head_q[lock_stream_q];
  assign lock_final_beat = (beat_q == tag_last_beat_q[lock_tag]);
  assign lock_chunk_end = lock_final_beat & tag_chunk_end_q[lock_tag];
  assign lock_bytes = (beat_q == '0) ? tag_first_bytes_q[lock_tag] :
                      lock_final_beat ? tag_last_bytes_q[lock_tag] : BeatBytesW'(BeatBytes);
  assign lock_total = BeatBytesW'(res_q) + lock_bytes;
  assign lock_step = lock_q & ~dropping[lock_stream_q] & ~flush_q & credit &
                     head_ready[lock_stream_q] & rd_ok[beat_q[1:0]];

  always_comb begin
    op_valid = 1'b0;
    op_kind = OpData;
    op_hdr = hdr_head[start_idx];
    op_lane = '0;
    op_bytes = lock_bytes;
    op_last = 1'b0;
    pop_valid = 1'b0;
    pop_stream = lock_stream_q;
    hdr_pop = '0;
    rd_en = 1'b0;
    rd_tag = lock_tag;
    rd_beat = beat_q;
    if (!lock_q) begin
      if (start_any) begin
        if (dropping[start_idx]) begin
          pop_valid  = 1'b1;
          pop_stream = start_idx;
        end else begin
          op_valid = 1'b1;
          op_kind = OpHdr;
          hdr_pop[start_idx] = 1'b1;
        end
      end
    end else if (dropping[lock_stream_q]) begin
      // End the open chunk with an error so that kh_buf frees its slot
      op_valid = credit;
      op_kind  = OpErrEnd;
    end else if (flush_q) begin
      op_valid = credit;
      op_kind  = OpFlush;
    end else if (lock_step) begin
      op_valid = 1'b1;
      op_kind = OpData;
      op_lane = (beat_q == '0) ? tag_lane_q[lock_tag] : '0;
      op_last = lock_chunk_end & (lock_total <= BeatBytesW'(BeatBytes));
      rd_en = 1'b1;
      pop_valid = lock_final_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_stream_q <= '0;
      beat_q <= '0;
      res_q <= '0;
      flush_q <= 1'b0;
    end else if (clr_i) begin
      lock_q <= 1'b0;
      lock_stream_q <= '0;
      beat_q <= '0;
      res_q <= '0;
      flush_q <= 1'b0;
    end else if (!lock_q) begin
      if (start_any && !dropping[start_idx]) begin
        lock_q <= 1'b1;
        lock_stream_q <= start_idx;
        beat_q <= '0;
        res_q <= '0;
        flush_q <= 1'b0;
      end
    end else if (dropping[lock_stream_q] || flush_q) begin
      if (credit) begin
        lock_q  <= 1'b0;
        flush_q <= 1'b0;
      end
    end else if (lock_step) begin
      beat_q <= lock_final_beat ? '0 : beat_q + 1'b1;
      res_q  <= lock_total[LaneW-1:0];
      if (lock_chunk_end) begin
        if (lock_total <= BeatBytesW'(BeatBytes)) begin
          lock_q <= 1'b0;
        end else begin
          flush_q <= 1'b1;
        end
      end
    end
  end

  kh_dmard_align #(
      .OutDepth(8),
      .StreamW (StreamW)
  ) u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .op_valid_i   (op_valid),
      .op_kind_i    (op_kind),
      .op_hdr_i     (op_hdr),
      .op_lane_i    (op_lane),
      .op_bytes_i   (op_bytes),
      .op_res_i     (res_q),
      .op_last_i    (op_last),
      .op_stream_i  (lock_stream_q),
      .ram_data_i   (rd_data),
      .credit_o     (credit),
      .beat_o       (beat_o),
      .beat_stream_o(beat_stream),
      .beat_valid_o (beat_valid_o),
      .beat_ready_i (beat_ready_i),
      .busy_o       (align_busy)
  );

  // Count chunks whose last segment has arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunks_in_q <= '0;
    end else if (clr_i) begin
      chunks_in_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        logic inc;
        logic dec;
        inc = seg_push[s] && seg_entry.chunk_end;
        dec = hdr_pop[s];
        if (seg_push[s] && in_new) begin
          chunks_in_q[s] <= 3'(inc);
        end else if (inc && !dec) begin
          chunks_in_q[s] <= chunks_in_q[s] + 1'b1;
        end else if (dec && !inc) begin
          chunks_in_q[s] <= chunks_in_q[s] - 1'b1;
        end
      end
    end
  end

  // Count chunk ends still on their way out, so host done follows the last beat
  assign final_issue = op_valid & (op_kind != OpHdr) & ((op_kind != OpData) | op_last);
  assign final_out   = beat_valid_o & beat_ready_i & beat_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finals_q <= '0;
    end else if (clr_i) begin
      finals_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        logic inc;
        logic dec;
        inc = final_issue && (lock_stream_q == StreamW'(s));
        dec = final_out && (beat_stream == StreamW'(s));
        if (inc && !dec) begin
          finals_q[s] <= finals_q[s] + 1'b1;
        end else if (dec && !inc) begin
          finals_q[s] <= finals_q[s] - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst lists and tag accounting
  // --------------------------------------------------------------------------

  logic [TagIdW-1:0] pop_tag;
  logic              shared_inc;
  logic              shared_dec;

  assign pop_tag = list_head_q[pop_stream];
  assign shared_inc = issue_burst & (list_count_q[issue_idx] >= CountW'(Reserve)) &
                      ~(pop_valid & (pop_stream == issue_idx));
  assign shared_dec = pop_valid & (list_count_q[pop_stream] > CountW'(Reserve)) &
                      ~(issue_burst & (pop_stream == issue_idx));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_used_q <= '0;
      shared_used_q <= '0;
      list_head_q <= '0;
      list_tail_q <= '0;
      list_count_q <= '0;
    end else if (clr_i) begin
      tag_used_q <= '0;
      shared_used_q <= '0;
      list_head_q <= '0;
      list_tail_q <= '0;
      list_count_q <= '0;
    end else begin
      if (issue_burst) begin
        tag_used_q[new_tag] <= 1'b1;
      end
      if (pop_valid) begin
        tag_used_q[pop_tag] <= 1'b0;
      end
      if (shared_inc && !shared_dec) begin
        shared_used_q <= shared_used_q + 1'b1;
      end else if (shared_dec && !shared_inc) begin
        shared_used_q <= shared_used_q - 1'b1;
      end
      for (int unsigned s = 0; s < NumStreams; s++) begin
        logic app;
        logic pop;
        app = issue_burst && (issue_idx == StreamW'(s));
        pop = pop_valid && (pop_stream == StreamW'(s));
        if (app) begin
          list_tail_q[s] <= new_tag;
        end
        if (pop) begin
          list_head_q[s] <= (list_count_q[s] == CountW'(1)) ? new_tag : tag_next_q[list_head_q[s]];
        end else if (app && list_count_q[s] == '0) begin
          list_head_q[s] <= new_tag;
        end
        if (app && !pop) begin
          list_count_q[s] <= list_count_q[s] + 1'b1;
        end else if (pop && !app) begin
          list_count_q[s] <= list_count_q[s] - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream lifetime and events
  // --------------------------------------------------------------------------

  logic [NumStreams-1:0] evt_req;
  logic [NumStreams-1:0] evt_gnt;
  logic [   StreamW-1:0] evt_idx;
  logic                  evt_load;
  logic                  evt_valid_q;
  evt_t                  evt_q;
  logic [NumStreams-1:0] finished;
  logic [NumStreams-1:0] err_set;

  for (genvar s = 0; s < NumStreams; s++) begin : g_life
    assign dropping[s] = cancel_q[s] | err_q[s] | pm_ctl_i.drain;
    assign finished[s] = active_q[s] & end_seen_q[s] & (list_count_q[s] == '0) &
                         ~(lock_q & (lock_stream_q == StreamW'(s))) & ~seg_head_valid[s] &
                         (finals_q[s] == '0);
    assign err_set[s] = err_valid & (tag_stream_q[err_tag] == StreamW'(s)) & ~err_q[s];
    assign evt_req[s] = err_evt_q[s] | (done_evt_q[s] & ~err_evt_q[s]);
    assign stream_free[s] = evt_load & evt_gnt[s] & ~err_evt_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      stream_tag_q <= '0;
      end_seen_q <= '0;
      err_q <= '0;
      cancel_q <= '0;
      err_evt_q <= '0;
      done_evt_q <= '0;
      cut_started_q <= '0;
      cut_offset_q <= '0;
      cut_rem_q <= '0;
    end else if (clr_i) begin
      active_q <= '0;
      stream_tag_q <= '0;
      end_seen_q <= '0;
      err_q <= '0;
      cancel_q <= '0;
      err_evt_q <= '0;
      done_evt_q <= '0;
      cut_started_q <= '0;
      cut_offset_q <= '0;
      cut_rem_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        // Open a stream on the first segment of a command
        if (seg_push[s] && in_new) begin
          active_q[s] <= 1'b1;
          stream_tag_q[s] <= seg_i.tag;
          end_seen_q[s] <= 1'b0;
          err_q[s] <= 1'b0;
          cancel_q[s] <= cancel_i[seg_i.tag];
          err_evt_q[s] <= 1'b0;
          done_evt_q[s] <= 1'b0;
          cut_started_q[s] <= 1'b0;
        end else begin
          cancel_q[s] <= active_q[s] & cancel_i[stream_tag_q[s]];
          if (issue_gnt[s] && seg_head[s].end_mark) begin
            end_seen_q[s] <= 1'b1;
          end
          if (issue_gnt[s] && !seg_head[s].end_mark && !dropping[s] && !burst[s].whole) begin
            cut_started_q[s] <= 1'b1;
            cut_offset_q[s] <= burst[s].offset + PageOffW'(burst[s].len);
            cut_rem_q[s] <= cut_started_q[s] ? cut_rem_q[s] - ChunkBytesW'(burst[s].len) :
                                               seg_head[s].len - ChunkBytesW'(burst[s].len);
          end else if (seg_pop[s]) begin
            cut_started_q[s] <= 1'b0;
          end
          if (err_set[s]) begin
            err_q[s] <= 1'b1;
            err_evt_q[s] <= 1'b1;
          end else if (evt_load && evt_gnt[s] && err_evt_q[s]) begin
            err_evt_q[s] <= 1'b0;
          end
          if (finished[s] && !done_evt_q[s]) begin
            done_evt_q[s] <= 1'b1;
          end
          if (stream_free[s]) begin
            active_q[s]   <= 1'b0;
            done_evt_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  kh_rr_arb #(
      .N(NumStreams)
  ) u_evt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (evt_req),
      .gnt_o    (evt_gnt),
      .gnt_idx_o(evt_idx),
      .advance_i(evt_load)
  );

  assign evt_load = (~evt_valid_q | evt_ready_i) & (|evt_req);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (clr_i) begin
      evt_valid_q <= 1'b0;
    end else if (!evt_valid_q || evt_ready_i) begin
      evt_valid_q <= |evt_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_load) begin
      evt_q.tag <= stream_tag_q[evt_idx];
      if (err_evt_q[evt_idx]) begin
        evt_q.kind   <= EvError;
        evt_q.status <= '{dnr: 1'b0, more: 1'b0, crd: 2'b00, sct: SctGeneric, sc: ScDataXferError};
      end else begin
        evt_q.kind   <= EvHostDone;
        evt_q.status <= StatusOk;
      end
    end
  end

  assign evt_o = evt_q;
  assign evt_valid_o = evt_valid_q;

  // Fields that the burst path reads from elsewhere
  logic unused_fields;
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, issue_info.whole,
                           issue_seg.offset, issue_seg.len, issue_seg.chunk_start,
                           issue_seg.chunk_end, start_gnt};

  assign busy_o = (|active_q) | (|tag_used_q) | ar_head_valid | align_busy | reorder_busy |
                  evt_valid_q | rel_valid_o;

`ifndef SYNTHESIS
  // Only host-to-buffer segments arrive
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> !seg_i.hdr.to_host || seg_i.end_mark);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_i.end_mark |-> seg_i.len != '0 && !seg_i.bit_bucket);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_i.end_mark |->
    (32'(seg_i.offset) + 32'(seg_i.len)) <= PageBytes);

  // Segment channel held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(
      seg_i
  ));

  // Release, event and beat channels hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_req_o.ar_valid && !axi_rd_rsp_i.ar_ready |=>
    axi_rd_req_o.ar_valid && $stable(
      axi_rd_req_o.ar
  ));

  // Bursts stay inside one 512-byte window
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_burst |-> (32'(issue_info.offset[BurstOffW-1:0]) + 32'(issue_info.len)) <= BurstBytes);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_burst |-> issue_info.len != '0 && tag_avail);

  // R only for a tag in use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_rsp_i.r_valid |-> tag_used_q[axi_rd_rsp_i.r.id[TagIdW-1:0]]);

  // Shared pool count matches the lists, and no tag leaks
  logic [CountW-1:0] shared_check;
  always_comb begin
    shared_check = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (list_count_q[s] > CountW'(Reserve)) begin
        shared_check = shared_check + list_count_q[s] - CountW'(Reserve);
      end
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) shared_used_q == shared_check);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      tag_used_q
  ) == int'(list_count_q[0]) + int'(list_count_q[1]) + int'(list_count_q[2]) +
      int'(list_count_q[3]) + int'(list_count_q[4]) + int'(list_count_q[5]) +
      int'(list_count_q[6]) + int'(list_count_q[7]));

  assert property (@(posedge clk_i) disable iff (!rst_ni) shared_used_q <= CountW'(SharedTags));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|active_q) |-> (tag_used_q == '0));

  // A chunk starts with its first burst and every chunk has a header
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_any && !dropping[start_idx] |-> tag_chunk_start_q[list_head_q[start_idx]]);

  // A stream is only freed when it holds nothing
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_free[s] |-> list_count_q[s] == '0 && !seg_head_valid[s]);
  end
`endif

endmodule
