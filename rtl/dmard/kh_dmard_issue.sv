// Host read burst issue

module kh_dmard_issue
  import kh_pkg::*;
#(
    parameter kh_cfg_t Cfg = kh_pkg::KhCfg,
    parameter type seg_entry_t = logic,
    parameter int unsigned NumStreams = 8,
    localparam int unsigned NumTags = Cfg.rd_tags,
    localparam int unsigned TagIdW = $clog2(NumTags),
    localparam int unsigned StreamW = $clog2(NumStreams),
    localparam int unsigned CountW = $clog2(NumTags + 1),
    localparam int unsigned BeatIdxW = 4,
    localparam int unsigned LaneW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clr_i,

    // Stream state
    input logic [NumStreams-1:0] active_i,
    input logic [NumStreams-1:0] open_i,
    input logic [NumStreams-1:0] dropping_i,
    input logic [NumStreams-1:0] lock_issuing_i,

    // Segment queue heads
    input  logic       [NumStreams-1:0] seg_head_valid_i,
    input  logic       [NumStreams-1:0] seg_refill_i,
    input  seg_entry_t [NumStreams-1:0] seg_head_i,
    output logic       [NumStreams-1:0] seg_pop_o,
    output logic       [NumStreams-1:0] end_take_o,

    // Bursts drained
    input logic               pop_valid_i,
    input logic [StreamW-1:0] pop_stream_i,

    // Burst issued
    output logic                issue_o,
    output logic [  TagIdW-1:0] issue_tag_o,
    output logic [ StreamW-1:0] issue_stream_o,
    output logic [BeatIdxW-1:0] issue_last_beat_o,
    output logic                issue_chunk_end_o,

    // Host reads
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,

    // Burst lists and the head burst of each stream
    output logic [NumStreams-1:0][    CountW-1:0] list_count_o,
    output logic [NumStreams-1:0][    TagIdW-1:0] list_head_o,
    output logic [NumStreams-1:0]                 pop_ok_o,
    output logic [NumStreams-1:0][  BeatIdxW-1:0] head_last_beat_o,
    output logic [NumStreams-1:0][     LaneW-1:0] head_lane_o,
    output logic [NumStreams-1:0][BeatBytesW-1:0] head_first_bytes_o,
    output logic [NumStreams-1:0][BeatBytesW-1:0] head_last_bytes_o,
    output logic [NumStreams-1:0]                 head_chunk_end_o,
    output logic [   NumTags-1:0]                 tag_used_o
);

  // The layout size has fewer tags than the reserves of all streams. There 2
  // tags are kept for the chunk that the drain is locked on instead.
  localparam int unsigned Reserve = Cfg.rd_tags_per_walker;
  localparam int unsigned LockReserve = 2;
  localparam bit ReserveFits = (NumStreams * Reserve <= NumTags);
  localparam int unsigned SharedTags = ReserveFits ? NumTags - NumStreams * Reserve : NumTags;
  localparam int unsigned BurstBytes = 512;
  localparam int unsigned BurstOffW = 9;

  typedef struct packed {
    logic [PageOffW-1:0]   offset;
    logic [BurstOffW:0]    len;
    logic [BeatIdxW-1:0]   last_beat;
    logic [LaneW-1:0]      lane;
    logic [BeatBytesW-1:0] first_bytes;
    logic [BeatBytesW-1:0] last_bytes;
    logic                  whole;
    logic                  chunk_end;
  } burst_t;

  // What the drain needs of a burst
  typedef struct packed {
    logic [BeatIdxW-1:0]   last_beat;
    logic [LaneW-1:0]      lane;
    logic [BeatBytesW-1:0] first_bytes;
    logic [BeatBytesW-1:0] last_bytes;
    logic                  chunk_end;
  } rec_t;

  typedef struct packed {
    logic [TagIdW-1:0] tag;
    rec_t              rec;
  } link_t;

  logic       [NumStreams-1:0]                  seg_pop;
  logic       [NumStreams-1:0]                  cut_started_q;
  logic       [NumStreams-1:0][   PageOffW-1:0] cut_offset_q;
  logic       [NumStreams-1:0][ChunkBytesW-1:0] cut_rem_q;
  logic       [NumStreams-1:0][     TagIdW-1:0] list_tail_q;
  logic       [NumStreams-1:0][     CountW-1:0] list_count_q;
  link_t      [NumStreams-1:0]                  head_q;
  link_t      [NumStreams-1:0]                  second_q;
  logic       [NumStreams-1:0]                  second_valid_q;
  logic                                         refill_q;
  logic       [   StreamW-1:0]                  refill_stream_q;
  link_t                                        link_rdata;
  link_t                                        issue_link;
  logic                                         link_we;
  logic                                         link_re;
  logic       [   NumTags-1:0]                  tag_used_q;
  logic       [    CountW-1:0]                  shared_used_q;

  burst_t     [NumStreams-1:0]                  burst;
  logic       [NumStreams-1:0]                  tag_ok;
  logic                                         lock_room;
  logic       [NumStreams-1:0]                  issue_req;
  logic       [NumStreams-1:0]                  arb_req;
  logic       [NumStreams-1:0]                  lock_first;
  logic                                         hold_q;
  logic       [   StreamW-1:0]                  hold_stream_q;
  logic       [NumStreams-1:0]                  issue_gnt;
  logic       [   StreamW-1:0]                  issue_idx;
  logic                                         issue_any;
  logic                                         issue_burst;
  burst_t                                       issue_info;
  seg_entry_t                                   issue_seg;
  logic       [    TagIdW-1:0]                  new_tag;
  logic                                         tag_avail;
  logic                                         ar_room;
  logic                                         ar_push;
  axi_ax_t                                      ar_entry;
  axi_ax_t                                      ar_head;
  logic                                         ar_head_valid;

  // Cut the head segment at 512-byte host boundaries
  logic       [NumStreams-1:0]                  unused_end_lane;

  for (genvar s = 0; s < NumStreams; s++) begin : g_cut
    logic [   PageOffW-1:0] offset;
    logic [ChunkBytesW-1:0] rem;
    logic [    BurstOffW:0] room;
    logic [    BurstOffW:0] end_lane;

    assign offset = cut_started_q[s] ? cut_offset_q[s] : seg_head_i[s].offset;
    assign rem = cut_started_q[s] ? cut_rem_q[s] : seg_head_i[s].len;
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
      burst[s].chunk_end = seg_head_i[s].chunk_end & burst[s].whole;
    end

    // Two tags per stream are kept back so the stream the drain waits on can always issue
    assign tag_ok[s] = ReserveFits ? ((list_count_q[s] < CountW'(Reserve)) |
                                      (shared_used_q < CountW'(SharedTags))) :
                                     (lock_room | lock_issuing_i[s]);
    assign issue_req[s] = active_i[s] & seg_head_valid_i[s] &
                          (seg_head_i[s].end_mark | dropping_i[s] | (tag_ok[s] & ar_room & tag_avail));
  end

  // Put the locked chunk first at the layout size. Behind a held stream, which
  // moves the round robin past it on every grant, the burst that the drain
  // waits for could be passed over for as long as AR backpressure lasts.
  assign lock_first = ReserveFits ? '0 : (issue_req & lock_issuing_i);

  // Stay on a stream until its chunk is fully issued, while it can issue. The
  // drain takes a chunk's bursts in order, so spreading them between other
  // streams' bursts leaves it waiting on late ones while finished bursts hold
  // their tags. A stream that may not take a tag has no request and gives up
  // the slot in the same cycle.
  // Wait out the refill of the held stream's segment head rather than give its slot away
  always_comb begin
    if (lock_first != '0) begin
      arb_req = lock_first;
    end else if (hold_q && issue_req[hold_stream_q]) begin
      arb_req = NumStreams'(1) << hold_stream_q;
    end else if (hold_q && seg_refill_i[hold_stream_q]) begin
      arb_req = '0;
    end else begin
      arb_req = issue_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_stream_q <= '0;
    end else if (clr_i) begin
      hold_q <= 1'b0;
      hold_stream_q <= '0;
    end else if (issue_burst) begin
      hold_q <= ~issue_info.chunk_end;
      hold_stream_q <= issue_idx;
    end else if (issue_any && issue_idx == hold_stream_q) begin
      hold_q <= 1'b0;
    end
  end

  kh_rr_arb #(
      .N(NumStreams)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(issue_idx),
      .advance_i(issue_any)
  );

  assign issue_any   = |arb_req;
  assign issue_seg   = seg_head_i[issue_idx];
  assign issue_info  = burst[issue_idx];
  assign issue_burst = issue_any & ~issue_seg.end_mark & ~dropping_i[issue_idx];

  for (genvar s = 0; s < NumStreams; s++) begin : g_seg_pop
    assign seg_pop[s] = issue_gnt[s] & (seg_head_i[s].end_mark | dropping_i[s] | burst[s].whole);
  end

  // Count the free tags where the lock reserve applies. Only bursts of the
  // locked chunk may take the last 2, so when the drain waits for a burst of
  // that chunk, every earlier one is drained and 2 tags are free for it.

  if (!ReserveFits) begin : g_lock_room
    logic [TagIdW:0] tags_free;

    always_comb begin
      tags_free = '0;
      for (int t = 0; t < NumTags; t++) tags_free = tags_free + (TagIdW + 1)'(!tag_used_q[t]);
    end

    assign lock_room = (32'(tags_free) > LockReserve);
  end else begin : g_no_lock_room
    logic unused_lock;
    assign unused_lock = ^lock_issuing_i;
    assign lock_room   = 1'b0;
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
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_head),
      .count_o    ()
  );

  // Link the burst behind its stream's tail, with what the drain needs of it
  assign issue_link.tag = new_tag;
  assign issue_link.rec.last_beat = issue_info.last_beat;
  assign issue_link.rec.lane = issue_info.lane;
  assign issue_link.rec.first_bytes = issue_info.first_bytes;
  assign issue_link.rec.last_bytes = issue_info.last_bytes;
  assign issue_link.rec.chunk_end = issue_info.chunk_end;
  assign link_we = issue_burst & (list_count_q[issue_idx] != '0);

  kh_rf_1r1w #(
      .Width($bits(link_t)),
      .Depth(NumTags)
  ) u_link_rf (
      .clk_i  (clk_i),
      .re_i   (link_re),
      .raddr_i(second_q[pop_stream_i].tag),
      .rdata_o(link_rdata),
      .we_i   (link_we),
      .waddr_i(list_tail_q[issue_idx]),
      .wdata_i(issue_link)
  );

  // Follow the cut through a segment that takes more than one burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_started_q <= '0;
      cut_offset_q <= '0;
      cut_rem_q <= '0;
    end else if (clr_i) begin
      cut_started_q <= '0;
      cut_offset_q <= '0;
      cut_rem_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (open_i[s]) begin
          cut_started_q[s] <= 1'b0;
        end else if (issue_gnt[s] && !seg_head_i[s].end_mark && !dropping_i[s] && !burst[s].whole) begin
          cut_started_q[s] <= 1'b1;
          cut_offset_q[s] <= burst[s].offset + PageOffW'(burst[s].len);
          cut_rem_q[s] <= cut_started_q[s] ? cut_rem_q[s] - ChunkBytesW'(burst[s].len) :
                                             seg_head_i[s].len - ChunkBytesW'(burst[s].len);
        end else if (seg_pop[s]) begin
          cut_started_q[s] <= 1'b0;
        end
      end
    end
  end

  logic [TagIdW-1:0] pop_tag;
  logic              shared_inc;
  logic              shared_dec;

  assign pop_tag = head_q[pop_stream_i].tag;
  assign shared_inc = issue_burst & (list_count_q[issue_idx] >= CountW'(Reserve)) &
                      ~(pop_valid_i & (pop_stream_i == issue_idx));
  assign shared_dec = pop_valid_i & (list_count_q[pop_stream_i] > CountW'(Reserve)) &
                      ~(issue_burst & (pop_stream_i == issue_idx));

  // Refill the second burst of a list of three or more from the link file
  assign link_re = pop_valid_i & (list_count_q[pop_stream_i] > CountW'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_used_q <= '0;
      shared_used_q <= '0;
      list_tail_q <= '0;
      list_count_q <= '0;
      second_valid_q <= '0;
      refill_q <= 1'b0;
      refill_stream_q <= '0;
    end else if (clr_i) begin
      tag_used_q <= '0;
      shared_used_q <= '0;
      list_tail_q <= '0;
      list_count_q <= '0;
      second_valid_q <= '0;
      refill_q <= 1'b0;
      refill_stream_q <= '0;
    end else begin
      if (issue_burst) begin
        tag_used_q[new_tag] <= 1'b1;
      end
      if (pop_valid_i) begin
        tag_used_q[pop_tag] <= 1'b0;
      end
      if (shared_inc && !shared_dec) begin
        shared_used_q <= shared_used_q + 1'b1;
      end else if (shared_dec && !shared_inc) begin
        shared_used_q <= shared_used_q - 1'b1;
      end
      refill_q <= link_re;
      if (link_re) begin
        refill_stream_q <= pop_stream_i;
      end
      for (int unsigned s = 0; s < NumStreams; s++) begin
        logic app;
        logic pop;
        app = issue_burst && (issue_idx == StreamW'(s));
        pop = pop_valid_i && (pop_stream_i == StreamW'(s));
        if (app) begin
          list_tail_q[s] <= new_tag;
        end
        if (app && !pop) begin
          list_count_q[s] <= list_count_q[s] + 1'b1;
        end else if (pop && !app) begin
          list_count_q[s] <= list_count_q[s] - 1'b1;
        end
        if (refill_q && refill_stream_q == StreamW'(s)) begin
          second_valid_q[s] <= 1'b1;
        end else if (pop) begin
          second_valid_q[s] <= app && (list_count_q[s] == CountW'(2));
        end else if (app && list_count_q[s] == CountW'(1)) begin
          second_valid_q[s] <= 1'b1;
        end
      end
    end
  end

  // Head and second burst of each list
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      logic app;
      logic pop;
      app = issue_burst && (issue_idx == StreamW'(s));
      pop = pop_valid_i && (pop_stream_i == StreamW'(s));
      if (pop) begin
        if (list_count_q[s] == CountW'(1)) begin
          head_q[s] <= issue_link;
        end else begin
          head_q[s] <= second_q[s];
        end
        if (app && list_count_q[s] == CountW'(2)) begin
          second_q[s] <= issue_link;
        end
      end else if (app && list_count_q[s] == '0) begin
        head_q[s] <= issue_link;
      end else if (app && list_count_q[s] == CountW'(1)) begin
        second_q[s] <= issue_link;
      end
      if (refill_q && refill_stream_q == StreamW'(s)) begin
        second_q[s] <= link_rdata;
      end
    end
  end

  // Outputs
  for (genvar s = 0; s < NumStreams; s++) begin : g_end_take
    assign end_take_o[s] = issue_gnt[s] & seg_head_i[s].end_mark;
  end

  assign seg_pop_o = seg_pop;
  assign issue_o = issue_burst;
  assign issue_tag_o = new_tag;
  assign issue_stream_o = issue_idx;
  assign issue_last_beat_o = issue_info.last_beat;
  assign issue_chunk_end_o = issue_info.chunk_end;
  assign ar_o = ar_head;
  assign ar_valid_o = ar_head_valid;
  assign list_count_o = list_count_q;
  assign tag_used_o = tag_used_q;

  for (genvar s = 0; s < NumStreams; s++) begin : g_head_out
    assign list_head_o[s] = head_q[s].tag;
    assign pop_ok_o[s] = (list_count_q[s] < CountW'(2)) | second_valid_q[s];
    assign head_last_beat_o[s] = head_q[s].rec.last_beat;
    assign head_lane_o[s] = head_q[s].rec.lane;
    assign head_first_bytes_o[s] = head_q[s].rec.first_bytes;
    assign head_last_bytes_o[s] = head_q[s].rec.last_bytes;
    assign head_chunk_end_o[s] = head_q[s].rec.chunk_end;
  end

  // Fields that the burst path reads from elsewhere
  logic unused_fields;
  assign unused_fields = ^{issue_info.whole, issue_seg.offset, issue_seg.len, issue_seg.chunk_end};

`ifndef SYNTHESIS
  // AR held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  // Bursts stay inside one 512-byte window
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_burst |-> (32'(issue_info.offset[BurstOffW-1:0]) + 32'(issue_info.len)) <= BurstBytes);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_burst |-> issue_info.len != '0 && tag_avail);

  // A drained burst is the head of a list, and its second is in place
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_i |-> list_count_q[pop_stream_i] != '0 && pop_ok_o[pop_stream_i]);

  // The link file is never read and written at one entry in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_re && link_we |-> second_q[pop_stream_i].tag != list_tail_q[issue_idx]);

  // A refill lands on a list that still needs it
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    refill_q |-> list_count_q[refill_stream_q] >= CountW'(2) && !second_valid_q[refill_stream_q]);

  // Only one refill at a time for one stream
  assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
    refill_q && link_re |-> refill_stream_q != pop_stream_i);



  // Shared pool count matches the lists, and no tag leaks
  logic        [CountW-1:0] shared_check;
  int unsigned              listed;
  always_comb begin
    shared_check = '0;
    listed = 0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      listed += int'(list_count_q[s]);
      if (list_count_q[s] > CountW'(Reserve)) begin
        shared_check = shared_check + list_count_q[s] - CountW'(Reserve);
      end
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) shared_used_q == shared_check);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(tag_used_q) == listed);
  if (ReserveFits) begin : g_shared_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) shared_used_q <= CountW'(SharedTags));
  end else begin : g_lock_sva
    // The drain waits for a burst of its locked chunk that is not issued yet,
    // and the burst's segment is at the head or being refilled into it
    logic [NumStreams-1:0] lock_wait;
    logic                  lock_wait_any;
    logic                  lock_issue;
    logic                  lock_missed_q;

    for (genvar s = 0; s < NumStreams; s++) begin : g_wait
      assign lock_wait[s] = lock_issuing_i[s] & (list_count_q[s] == '0) & ~dropping_i[s] &
                            ((seg_head_valid_i[s] & ~seg_head_i[s].end_mark) | seg_refill_i[s]);
    end

    assign lock_wait_any = |lock_wait;
    assign lock_issue = issue_burst & lock_wait[issue_idx];

    // Note a cycle with AR room that passed without the burst
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_missed_q <= 1'b0;
      end else if (clr_i || !lock_wait_any || lock_issue) begin
        lock_missed_q <= 1'b0;
      end else if (ar_room) begin
        lock_missed_q <= 1'b1;
      end
    end

    // At most one refill cycle, then the burst takes one of the 2 kept tags
    assert property (@(posedge clk_i) disable iff (!rst_ni || clr_i)
      lock_wait_any && ar_room && lock_missed_q |-> lock_issue);

  end
`endif

endmodule
