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
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned SegDepth = 8;
  localparam int unsigned HdrDepth = 4;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned LaneW = 5;

  localparam logic [1:0] OpHdr = 2'd0;
  localparam logic [1:0] OpData = 2'd1;
  localparam logic [1:0] OpFlush = 2'd2;
  localparam logic [1:0] OpErrEnd = 2'd3;

  typedef struct packed {
    logic [PfnW-1:0]        pfn;
    logic [PageOffW-1:0]    offset;
    logic [ChunkBytesW-1:0] len;
    logic                   chunk_end;
    logic                   end_mark;
  } seg_entry_t;


  // --------------------------------------------------------------------------
  // Stream state
  // --------------------------------------------------------------------------

  logic          [NumStreams-1:0]                 active_q;
  logic          [NumStreams-1:0][      TagW-1:0] stream_tag_q;
  logic          [NumStreams-1:0]                 end_seen_q;
  logic          [NumStreams-1:0]                 err_q;
  logic          [NumStreams-1:0]                 open_q;
  logic          [NumStreams-1:0]                 stop_q;
  logic          [NumStreams-1:0]                 cancel_q;
  logic          [NumStreams-1:0]                 err_evt_q;
  logic          [NumStreams-1:0]                 done_evt_q;
  logic          [NumStreams-1:0]                 dropping;

  logic          [MaxWalkers-1:0]                 bound_q;
  logic          [MaxWalkers-1:0][   StreamW-1:0] bound_stream_q;

  seg_entry_t                                     seg_entry;
  logic          [NumStreams-1:0]                 seg_push;
  logic          [NumStreams-1:0]                 stream_open;
  logic          [NumStreams-1:0]                 stop_seen;
  logic          [NumStreams-1:0]                 seg_room;
  logic          [NumStreams-1:0]                 seg_head_valid;
  seg_entry_t    [NumStreams-1:0]                 seg_head;
  logic          [NumStreams-1:0]                 seg_pop;
  logic          [NumStreams-1:0]                 hdr_push;
  logic          [NumStreams-1:0]                 hdr_room;
  logic          [NumStreams-1:0]                 seg_refill;
  logic          [NumStreams-1:0]                 hdr_valid;
  logic          [NumStreams-1:0]                 hdr_pop;
  kh_chunk_hdr_t                                  hdr_rdata;
  logic          [   StreamW-1:0]                 start_idx;
  logic          [NumStreams-1:0]                 stream_free;
  logic          [NumStreams-1:0]                 lock_issuing;

  // Bursts
  logic                                           pop_valid;
  logic          [   StreamW-1:0]                 pop_stream;
  logic                                           issue_burst;
  logic          [    TagIdW-1:0]                 new_tag;
  logic          [   StreamW-1:0]                 issue_idx;
  logic          [  BeatIdxW-1:0]                 issue_last_beat;
  logic                                           issue_chunk_end;
  logic          [NumStreams-1:0]                 end_take;
  logic          [NumStreams-1:0][    CountW-1:0] list_count;
  logic          [NumStreams-1:0][    TagIdW-1:0] list_head;
  logic          [NumStreams-1:0]                 pop_ok;
  logic          [NumStreams-1:0][  BeatIdxW-1:0] head_last_beat;
  logic          [NumStreams-1:0][     LaneW-1:0] head_lane;
  logic          [NumStreams-1:0][BeatBytesW-1:0] head_first_bytes;
  logic          [NumStreams-1:0][BeatBytesW-1:0] head_last_bytes;
  logic          [NumStreams-1:0]                 head_chunk_end;
  logic          [   NumTags-1:0]                 tag_used;
  logic          [   NumTags-1:0]                 tag_done;
  axi_ax_t                                        ar;
  logic                                           ar_valid;

  // --------------------------------------------------------------------------
  // Segment intake
  // --------------------------------------------------------------------------

  seg_t                                           in_seg;
  logic                                           in_valid;
  logic                                           in_ready;
  logic          [   WalkerW-1:0]                 in_walker;
  logic          [   StreamW-1:0]                 in_stream;
  logic          [   StreamW-1:0]                 free_stream;
  logic                                           free_any;
  logic                                           in_new;
  logic                                           in_take;
  logic                                           rel_room;
  logic                                           rel_push;
  rel_t                                           rel_entry;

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

  // Take segments through a skid buffer so that seg_ready_o comes from a flop
  kh_skid #(
      .T(seg_t)
  ) u_seg_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (seg_valid_i),
      .in_ready_o (seg_ready_o),
      .in_data_i  (seg_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_seg)
  );

  assign in_walker = in_seg.walker;
  assign in_new = ~bound_q[in_walker];
  assign in_stream = in_new ? free_stream : bound_stream_q[in_walker];

  assign in_ready = ~clr_i & (~in_new | free_any) & seg_room[in_stream] &
                       (~in_seg.chunk_start | in_seg.end_mark | hdr_room[in_stream] |
                        (~in_new & dropping[in_stream])) &
                       (~in_seg.end_mark | rel_room);
  assign in_take = in_valid & in_ready;

  assign seg_entry.pfn = in_seg.pfn;
  assign seg_entry.offset = in_seg.offset;
  assign seg_entry.len = in_seg.len;
  assign seg_entry.chunk_end = in_seg.chunk_end & ~in_seg.end_mark;
  assign seg_entry.end_mark = in_seg.end_mark;

  for (genvar s = 0; s < NumStreams; s++) begin : g_intake
    assign seg_push[s] = in_take & (in_stream == StreamW'(s));
    assign stop_seen[s] = in_valid & in_seg.end_mark & ~in_new & (in_stream == StreamW'(s)) &
                          open_q[s];
    assign stream_open[s] = seg_push[s] & in_new;
    // A dropped stream never starts another chunk, so its headers are not kept
    assign hdr_push[s] = seg_push[s] & in_seg.chunk_start & ~in_seg.end_mark &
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
      bound_q[in_walker] <= ~in_seg.end_mark;
      bound_stream_q[in_walker] <= in_stream;
    end
  end

  // Release the walker as soon as its end mark is queued
  assign rel_push = in_take & in_seg.end_mark;
  assign rel_entry.walker = in_seg.walker;
  assign rel_entry.tag = in_seg.tag;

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

  // Segment queues of all streams in one file
  kh_dmard_segq #(
      .T         (seg_entry_t),
      .NumStreams(NumStreams),
      .Depth     (SegDepth)
  ) u_segq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .stream_clr_i (stream_free),
      .push_i       (in_take),
      .push_stream_i(in_stream),
      .push_data_i  (seg_entry),
      .room_o       (seg_room),
      .head_valid_o (seg_head_valid),
      .head_o       (seg_head),
      .pop_i        (seg_pop),
      .refill_o     (seg_refill)
  );

  // Header queues of all streams in one file, read as the drain starts a chunk
  localparam int unsigned HdrPtrW = $clog2(HdrDepth);
  localparam int unsigned HdrCountW = $clog2(HdrDepth + 1);

  logic [NumStreams-1:0][  HdrPtrW-1:0] hdr_wr_ptr_q;
  logic [NumStreams-1:0][  HdrPtrW-1:0] hdr_rd_ptr_q;
  logic [NumStreams-1:0][HdrCountW-1:0] hdr_count_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_hdr_state
    assign hdr_room[s]  = (hdr_count_q[s] < HdrCountW'(HdrDepth)) & ~clr_i;
    assign hdr_valid[s] = (hdr_count_q[s] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wr_ptr_q <= '0;
      hdr_rd_ptr_q <= '0;
      hdr_count_q  <= '0;
    end else if (clr_i) begin
      hdr_wr_ptr_q <= '0;
      hdr_rd_ptr_q <= '0;
      hdr_count_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (stream_free[s]) begin
          hdr_wr_ptr_q[s] <= '0;
          hdr_rd_ptr_q[s] <= '0;
          hdr_count_q[s]  <= '0;
        end else begin
          if (hdr_push[s]) begin
            hdr_wr_ptr_q[s] <= hdr_wr_ptr_q[s] + 1'b1;
          end
          if (hdr_pop[s]) begin
            hdr_rd_ptr_q[s] <= hdr_rd_ptr_q[s] + 1'b1;
          end
          hdr_count_q[s] <= hdr_count_q[s] + HdrCountW'(hdr_push[s]) - HdrCountW'(hdr_pop[s]);
        end
      end
    end
  end

  kh_rf_1r1w #(
      .Width($bits(kh_chunk_hdr_t)),
      .Depth(NumStreams * HdrDepth)
  ) u_hdr_rf (
      .clk_i  (clk_i),
      .re_i   (|hdr_pop),
      .raddr_i({start_idx, hdr_rd_ptr_q[start_idx]}),
      .rdata_o(hdr_rdata),
      .we_i   (|hdr_push),
      .waddr_i({in_stream, hdr_wr_ptr_q[in_stream]}),
      .wdata_i(in_seg.hdr)
  );

  // --------------------------------------------------------------------------
  // Burst issue
  // --------------------------------------------------------------------------

  kh_dmard_issue #(
      .Cfg        (Cfg),
      .seg_entry_t(seg_entry_t),
      .NumStreams (NumStreams)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clr_i             (clr_i),
      .active_i          (active_q),
      .open_i            (stream_open),
      .dropping_i        (dropping),
      .lock_issuing_i    (lock_issuing),
      .seg_head_valid_i  (seg_head_valid),
      .seg_refill_i      (seg_refill),
      .seg_head_i        (seg_head),
      .seg_pop_o         (seg_pop),
      .end_take_o        (end_take),
      .pop_valid_i       (pop_valid),
      .pop_stream_i      (pop_stream),
      .issue_o           (issue_burst),
      .issue_tag_o       (new_tag),
      .issue_stream_o    (issue_idx),
      .issue_last_beat_o (issue_last_beat),
      .issue_chunk_end_o (issue_chunk_end),
      .ar_o              (ar),
      .ar_valid_o        (ar_valid),
      .ar_ready_i        (axi_rd_rsp_i.ar_ready),
      .list_count_o      (list_count),
      .list_head_o       (list_head),
      .pop_ok_o          (pop_ok),
      .head_last_beat_o  (head_last_beat),
      .head_lane_o       (head_lane),
      .head_first_bytes_o(head_first_bytes),
      .head_last_bytes_o (head_last_bytes),
      .head_chunk_end_o  (head_chunk_end),
      .tag_used_o        (tag_used)
  );

  // --------------------------------------------------------------------------
  // Reorder RAM
  // --------------------------------------------------------------------------

  logic                err_valid;
  logic [  TagIdW-1:0] err_tag;
  logic [ StreamW-1:0] err_stream;
  logic [         3:0] rd_ok;
  logic                rd_en;
  logic [  TagIdW-1:0] rd_tag;
  logic [BeatIdxW-1:0] rd_beat;
  logic [   BeatW-1:0] rd_data;
  logic                r_ready;
  logic                reorder_busy;

  kh_dmard_reorder #(
      .NumTags(NumTags),
      .StreamW(StreamW)
  ) u_reorder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clr_i            (clr_i),
      .alloc_i          (issue_burst),
      .alloc_tag_i      (new_tag),
      .alloc_stream_i   (issue_idx),
      .alloc_last_beat_i(issue_last_beat),
      .r_valid_i        (axi_rd_rsp_i.r_valid),
      .r_ready_o        (r_ready),
      .r_tag_i          (axi_rd_rsp_i.r.id[TagIdW-1:0]),
      .r_data_i         (axi_rd_rsp_i.r.data),
      .r_err_i          (axi_rd_rsp_i.r.resp[1]),
      .r_last_i         (axi_rd_rsp_i.r.last),
      .done_o           (tag_done),
      .err_valid_o      (err_valid),
      .err_tag_o        (err_tag),
      .err_stream_o     (err_stream),
      .rd_ok_o          (rd_ok),
      .rd_i             (rd_en),
      .rd_tag_i         (rd_tag),
      .rd_beat_i        (rd_beat),
      .rd_data_o        (rd_data),
      .busy_o           (reorder_busy)
  );

  always_comb begin
    axi_rd_req_o = '0;
    axi_rd_req_o.ar = ar;
    axi_rd_req_o.ar_valid = ar_valid;
    axi_rd_req_o.r_ready = r_ready;
  end

  // --------------------------------------------------------------------------
  // Drain scheduler
  // --------------------------------------------------------------------------

  logic                       lock_q;
  logic [   StreamW-1:0]      lock_stream_q;
  logic [  BeatIdxW-1:0]      beat_q;
  logic [     LaneW-1:0]      res_q;
  logic                       flush_q;
  logic                       credit;
  logic [NumStreams-1:0]      head_ready;
  logic [NumStreams-1:0]      start_req;
  logic [NumStreams-1:0]      start_pref;
  logic [NumStreams-1:0]      start_pick;
  logic [NumStreams-1:0][2:0] issued_ends_q;
  logic [NumStreams-1:0]      start_gnt;
  logic                       start_any;
  logic                       op_valid;
  logic [           1:0]      op_kind;
  logic [     LaneW-1:0]      op_lane;
  logic [BeatBytesW-1:0]      op_bytes;
  logic                       op_last;
  logic [    TagIdW-1:0]      lock_tag;
  logic                       lock_final_beat;
  logic                       lock_chunk_end;
  logic [BeatBytesW-1:0]      lock_bytes;
  logic [BeatBytesW-1:0]      lock_total;
  logic                       lock_step;
  logic                       align_busy;
  logic [   StreamW-1:0]      beat_stream;
  logic [NumStreams-1:0][2:0] finals_q;
  logic                       final_issue;
  logic                       final_out;

  for (genvar s = 0; s < NumStreams; s++) begin : g_head
    assign head_ready[s] = (list_count[s] != '0) & tag_done[list_head[s]];
    // Start a chunk on its first complete burst. The segment channel carries
    // one chunk at a time, so only the chunk it is locked to can be incomplete.
    // A finished burst of a dropped stream is thrown away instead.
    assign start_req[s] = active_q[s] & head_ready[s] &
                          ((dropping[s] & pop_ok[s]) | (~dropping[s] & hdr_valid[s] & credit));
    // Prefer a head chunk whose last burst is issued, so that a chunk still
    // issuing is started only when no other can be
    assign start_pref[s] = start_req[s] & (dropping[s] | (issued_ends_q[s] != '0));
  end

  assign start_pick = (|start_pref) ? start_pref : start_req;

  // The locked chunk is still issuing while its chunk-end burst is not issued.
  // In the flush cycle that burst is already drained and a zero count belongs
  // to the next chunk, which must not take a kept tag.
  for (genvar s = 0; s < NumStreams; s++) begin : g_lock_issuing
    assign lock_issuing[s] = lock_q & ~flush_q & (lock_stream_q == StreamW'(s)) &
                             (issued_ends_q[s] == '0);
  end

  kh_rr_arb #(
      .N(NumStreams)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (start_pick & {NumStreams{~lock_q}}),
      .gnt_o    (start_gnt),
      .gnt_idx_o(start_idx),
      .advance_i(start_any)
  );

  assign start_any = ~lock_q & (|start_req);

  // Locked stream
  assign lock_tag = list_head[lock_stream_q];
  assign lock_final_beat = (beat_q == head_last_beat[lock_stream_q]);
  assign lock_chunk_end = lock_final_beat & head_chunk_end[lock_stream_q];
  assign lock_bytes = (beat_q == '0) ? head_first_bytes[lock_stream_q] :
                      lock_final_beat ? head_last_bytes[lock_stream_q] : BeatBytesW'(BeatBytes);
  assign lock_total = BeatBytesW'(res_q) + lock_bytes;
  // A final beat waits for the list's second burst to be refilled
  assign lock_step = lock_q & ~dropping[lock_stream_q] & ~flush_q & credit &
                     head_ready[lock_stream_q] & rd_ok[beat_q[1:0]] &
                     (~lock_final_beat | pop_ok[lock_stream_q]);

  always_comb begin
    op_valid = 1'b0;
    op_kind = OpData;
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
      op_lane = (beat_q == '0) ? head_lane[lock_stream_q] : '0;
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

  // Count the chunk-end bursts of each stream that are issued and not yet
  // drained. Bursts drain in issue order, so a nonzero count means that the
  // head chunk is fully issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_ends_q <= '0;
    end else if (clr_i) begin
      issued_ends_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        logic inc;
        logic dec;
        inc = issue_burst && issue_chunk_end && (issue_idx == StreamW'(s));
        dec = pop_valid && (pop_stream == StreamW'(s)) && head_chunk_end[s];
        if (inc && !dec) begin
          issued_ends_q[s] <= issued_ends_q[s] + 1'b1;
        end else if (dec && !inc) begin
          issued_ends_q[s] <= issued_ends_q[s] - 1'b1;
        end
      end
    end
  end

  // Keep 4 beats in the output queue. An operation's space is taken as it
  // enters the drain and comes back in the cycle after its beat leaves, 4
  // cycles later at full rate, so 4 entries keep one beat per cycle flowing.
  kh_dmard_align #(
      .OutDepth(4),
      .StreamW (StreamW)
  ) u_align (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_i        (clr_i),
      .op_valid_i   (op_valid),
      .op_kind_i    (op_kind),
      .op_lane_i    (op_lane),
      .op_bytes_i   (op_bytes),
      .op_res_i     (res_q),
      .op_last_i    (op_last),
      .op_stream_i  (lock_stream_q),
      .ram_data_i   (rd_data),
      .hdr_i        (hdr_rdata),
      .credit_o     (credit),
      .beat_o       (beat_o),
      .beat_stream_o(beat_stream),
      .beat_valid_o (beat_valid_o),
      .beat_ready_i (beat_ready_i),
      .busy_o       (align_busy)
  );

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
    assign dropping[s] = cancel_q[s] | err_q[s] | stop_q[s] | pm_ctl_i.drain;
    assign finished[s] = active_q[s] & end_seen_q[s] & (list_count[s] == '0) &
                         ~(lock_q & (lock_stream_q == StreamW'(s))) & ~seg_head_valid[s] &
                         (finals_q[s] == '0);
    assign err_set[s] = err_valid & (err_stream == StreamW'(s)) & ~err_q[s];
    assign evt_req[s] = err_evt_q[s] | (done_evt_q[s] & ~err_evt_q[s]);
    assign stream_free[s] = evt_load & evt_gnt[s] & ~err_evt_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      stream_tag_q <= '0;
      end_seen_q <= '0;
      err_q <= '0;
      open_q <= '0;
      stop_q <= '0;
      cancel_q <= '0;
      err_evt_q <= '0;
      done_evt_q <= '0;
    end else if (clr_i) begin
      active_q <= '0;
      stream_tag_q <= '0;
      end_seen_q <= '0;
      err_q <= '0;
      open_q <= '0;
      stop_q <= '0;
      cancel_q <= '0;
      err_evt_q <= '0;
      done_evt_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        // Open a stream on the first segment of a command
        if (stream_open[s]) begin
          active_q[s] <= 1'b1;
          stream_tag_q[s] <= in_seg.tag;
          end_seen_q[s] <= 1'b0;
          err_q[s] <= 1'b0;
          open_q[s] <= in_seg.chunk_start & ~in_seg.chunk_end & ~in_seg.end_mark;
          stop_q[s] <= 1'b0;
          cancel_q[s] <= cancel_i[in_seg.tag];
          err_evt_q[s] <= 1'b0;
          done_evt_q[s] <= 1'b0;
        end else begin
          cancel_q[s] <= active_q[s] & cancel_i[stream_tag_q[s]];
          // Drop the stream as soon as its walker's end mark shows up inside a chunk. The
          // walker stops there only on a cancel or its own error, and the cancel bit may
          // reach kh_dmard later. The end mark itself may wait for room in the queue.
          if (stop_seen[s]) begin
            stop_q[s] <= 1'b1;
          end
          if (seg_push[s]) begin
            if (in_seg.end_mark) begin
              open_q[s] <= 1'b0;
            end else if (in_seg.chunk_end) begin
              open_q[s] <= 1'b0;
            end else if (in_seg.chunk_start) begin
              open_q[s] <= 1'b1;
            end
          end
          if (end_take[s]) begin
            end_seen_q[s] <= 1'b1;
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
  assign unused_fields = ^{pm_ctl_i.stop_fetch, pm_ctl_i.flr, pm_ctl_i.quiesced, start_gnt, err_tag,
                           in_seg.bit_bucket, in_seg.last};

  assign busy_o = (|active_q) | (|tag_used) | ar_valid | align_busy | reorder_busy |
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
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(
      seg_i
  ));

  // Release, event and beat channels hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(
      evt_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    axi_rd_req_o.ar_valid && !axi_rd_rsp_i.ar_ready |=>
    axi_rd_req_o.ar_valid && $stable(
      axi_rd_req_o.ar
  ));

  // R only for a tag in use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rd_rsp_i.r_valid |-> tag_used[axi_rd_rsp_i.r.id[TagIdW-1:0]]);

  // No tag is held without an open stream
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|active_q) |-> (tag_used == '0));

  // Note the bursts that open a chunk, the first of a stream and each after a chunk end
  logic [NumStreams-1:0] sva_next_start_q;
  logic [   NumTags-1:0] sva_chunk_start_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_next_start_q <= '1;
    end else if (clr_i) begin
      sva_next_start_q <= '1;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (stream_open[s]) begin
          sva_next_start_q[s] <= 1'b1;
        end else if (issue_burst && issue_idx == StreamW'(s)) begin
          sva_next_start_q[s] <= issue_chunk_end;
        end
      end
    end
  end
  always_ff @(posedge clk_i) begin
    if (issue_burst) begin
      sva_chunk_start_q[new_tag] <= sva_next_start_q[issue_idx];
    end
  end

  // A header is read only after the cycle of its write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|hdr_pop) && (|hdr_push) |->
    {start_idx, hdr_rd_ptr_q[start_idx]} != {in_stream, hdr_wr_ptr_q[in_stream]});

  // Every pop, a drain or a throw-away, takes a finished burst, so no beat of
  // it is still due when its tag is given again
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid |-> list_count[pop_stream] != '0 && tag_done[list_head[pop_stream]]);

  // The chunk-end count never wraps, and a stream is freed with none left
  for (genvar s = 0; s < NumStreams; s++) begin : g_ends_asrt
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      pop_valid && (pop_stream == StreamW'(s)) && head_chunk_end[s] |-> issued_ends_q[s] != '0)
    else $error("stream %0d drained a chunk end that was not counted", s);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      issue_burst && issue_chunk_end && (issue_idx == StreamW'(s)) |-> issued_ends_q[s] != 3'd7);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      stream_free[s] |-> issued_ends_q[s] == '0);
  end

  // A chunk starts with its first burst
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_any && !dropping[start_idx] |-> sva_chunk_start_q[list_head[start_idx]]);

  // The segment channel carries one chunk at a time, so at most one stream has an open chunk
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(open_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && in_seg.chunk_start && !in_seg.end_mark |-> open_q == '0);

  // A stream is only freed when it holds nothing
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_free[s] |-> list_count[s] == '0 && !seg_head_valid[s]);
  end
  // A slave error only names a stream that is open and has not sent its done
  // event, so the error always leaves ahead of the done event on evt_o
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    err_valid |-> active_q[err_stream] && !done_evt_q[err_stream]);
`endif

endmodule
